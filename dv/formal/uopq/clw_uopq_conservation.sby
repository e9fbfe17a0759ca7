[options]
mode prove

[engines]
abc pdr

[script]
read_slang clw_pkg.sv clw_uopq.sv clw_uopq_conservation_formal.sv --top clw_uopq_conservation_formal
prep -top clw_uopq_conservation_formal

[files]
../../../rtl/clw_pkg.sv
../../../rtl/clw_uopq.sv
clw_uopq_conservation_formal.sv
