[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL clw_pkg.sv clw_icache_fill.sv clw_icache_fill_ids_formal.sv --top clw_icache_fill_ids_formal -G CHECK_DATA=0
prep -top clw_icache_fill_ids_formal

[files]
../../../rtl/clw_pkg.sv
../../../rtl/clw_icache_fill.sv
clw_icache_fill_ids_formal.sv
