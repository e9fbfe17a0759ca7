TAGE_SOURCES := $(RTL)/clw_tage_base.sv $(RTL)/clw_tage_table.sv $(RTL)/clw_tage_select.sv \
  $(RTL)/clw_tage_update.sv $(RTL)/clw_tage.sv

BP_TB_DIR := $(BUILD)/tb/bp
BP_TB_SOURCES := $(RTL)/clw_pkg.sv $(RTL)/clw_ram_1p.sv $(wildcard $(RTL)/fakeram7_*.sv) \
  $(wildcard $(RTL)/fakeregfile_*.sv) \
  $(RTL)/clw_fold.sv $(RTL)/clw_hist_shift.sv $(RTL)/clw_ghist.sv $(RTL)/clw_npc.sv \
  $(RTL)/clw_btb.sv $(TAGE_SOURCES) $(RTL)/clw_loop.sv $(RTL)/clw_init_sweep.sv $(RTL)/clw_ittage_table.sv \
  $(RTL)/clw_ittage.sv $(RTL)/clw_ram_1r1w.sv $(RTL)/clw_sc_table.sv $(RTL)/clw_sc.sv \
  $(RTL)/clw_bp.sv dv/checkers/clw_bp_checker.sv dv/checkers/clw_npc_checker.sv dv/checkers/clw_sc_checker.sv \
  dv/checkers/clw_loop_checker.sv dv/checkers/clw_ittage_checker.sv dv/checkers/clw_tage_checker.sv \
  dv/checkers/clw_btb_checker.sv \
  dv/tb/bp/tb_bp.sv

BTB_TB_SOURCES := $(RTL)/clw_pkg.sv $(RTL)/clw_ram_1p.sv $(wildcard $(RTL)/fakeram7_*.sv) \
  $(RTL)/clw_btb.sv $(RTL)/clw_init_sweep.sv $(RTL)/clw_tage_base.sv dv/checkers/clw_btb_checker.sv \
  dv/tb/bp/tb_btb.sv

NPC_TB_SOURCES := $(RTL)/clw_pkg.sv $(RTL)/clw_npc.sv dv/checkers/clw_npc_checker.sv dv/tb/bp/tb_npc.sv

.PHONY: test_bp

$(BP_TB_DIR)/Vtb_bp: $(BP_TB_SOURCES)
	$(call sv_bench,tb_bp,$(BP_TB_DIR),$(BP_TB_SOURCES))

$(BP_TB_DIR)/btb/Vtb_btb: $(BTB_TB_SOURCES)
	$(call sv_bench,tb_btb,$(BP_TB_DIR)/btb,$(BTB_TB_SOURCES))

$(BP_TB_DIR)/npc/Vtb_npc: $(NPC_TB_SOURCES)
	$(call sv_bench,tb_npc,$(BP_TB_DIR)/npc,$(NPC_TB_SOURCES))

# Every bench runs even when an earlier one fails, and any failure fails the target.
test_bp: $(BP_TB_DIR)/Vtb_bp $(BP_TB_DIR)/btb/Vtb_btb $(BP_TB_DIR)/npc/Vtb_npc
	@rc=0; $(BP_TB_DIR)/Vtb_bp $(SIM_FLAGS) || rc=1; \
	  $(BP_TB_DIR)/btb/Vtb_btb $(SIM_FLAGS) || rc=1; \
	  $(BP_TB_DIR)/npc/Vtb_npc $(SIM_FLAGS) || rc=1; exit $$rc
