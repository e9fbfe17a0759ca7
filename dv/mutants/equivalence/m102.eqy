[gold]
read_slang ../../../../rtl/clw_pkg.sv ../../../../rtl/clw_npc.sv ../clw_npc_idle_younger.sv --top clw_npc_idle_younger -G YOUNGER_TAKEN=0
prep -top clw_npc_idle_younger
flatten
async2sync
opt -full
opt_dff -sat
opt -full
opt_clean -purge

[gate]
read_slang ../../../../rtl/clw_pkg.sv ../../../../rtl/clw_npc.sv ../clw_npc_idle_younger.sv --top clw_npc_idle_younger -G YOUNGER_TAKEN=1
prep -top clw_npc_idle_younger
flatten
async2sync
opt -full
opt_dff -sat
opt -full
opt_clean -purge

[strategy sby]
use sby
depth 2
engine smtbmc yices
