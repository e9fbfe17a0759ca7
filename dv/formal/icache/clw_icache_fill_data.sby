[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang -D FORMAL clw_pkg.sv clw_icache_fill.sv clw_icache_fill_ids_formal.sv --top clw_icache_fill_ids_formal -G BUFFERS=2
prep -top clw_icache_fill_ids_formal

[files]
../../../rtl/clw_pkg.sv
../../../rtl/clw_icache_fill.sv
clw_icache_fill_ids_formal.sv
