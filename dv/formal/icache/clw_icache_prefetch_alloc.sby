[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL clw_pkg.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv clw_ram_1r1w.sv clw_icache_prefetch.sv clw_icache_prefetch_alloc_formal.sv --top clw_icache_prefetch_alloc_formal
prep -top clw_icache_prefetch_alloc_formal

[files]
../../../rtl/clw_pkg.sv
../../../rtl/fakeregfile_32x46.sv
../../../rtl/fakeregfile_64x64.sv
../../../rtl/fakeregfile_128x64.sv
../../../rtl/clw_ram_1r1w.sv
../../../rtl/clw_icache_prefetch.sv
clw_icache_prefetch_alloc_formal.sv
