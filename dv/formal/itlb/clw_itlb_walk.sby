[options]
mode bmc
depth 24

[engines]
abc bmc3

[script]
read_slang -D FORMAL clw_pkg.sv clw_itlb.sv clw_itlb_walk_formal.sv --top clw_itlb_walk_formal
prep -top clw_itlb_walk_formal

[files]
../../../rtl/clw_pkg.sv
../../../rtl/clw_itlb.sv
clw_itlb_walk_formal.sv
