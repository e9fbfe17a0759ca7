[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang clw_pkg.sv clw_ram_1r1w.sv clw_ftq_bank_ram.sv clw_ftq_entries.sv clw_ftq.sv clw_ftq_order_formal.sv --top clw_ftq -G ENTRIES=4
prep -top clw_ftq

[files]
../../../rtl/clw_pkg.sv
../../../rtl/clw_ram_1r1w.sv
../../../rtl/clw_ftq_bank_ram.sv
../../../rtl/clw_ftq_entries.sv
../../../rtl/clw_ftq.sv
clw_ftq_order_formal.sv
