[options]
mode cover
depth 12

[engines]
smtbmc yices

[script]
read_slang clw_pkg.sv clw_ram_1r1w.sv clw_ras.sv clw_ras_repair_formal.sv --top clw_ras_repair_formal -G ENTRIES=2
prep -top clw_ras_repair_formal

[files]
../../../rtl/clw_pkg.sv
../../../rtl/clw_ram_1r1w.sv
../../../rtl/clw_ras.sv
clw_ras_repair_formal.sv
