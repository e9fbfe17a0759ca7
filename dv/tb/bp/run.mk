BP_TB_DIR := $(BUILD)/tb/bp
BP_TB_SOURCES := $(RTL)/clw_pkg.sv $(RTL)/clw_ram_1p.sv $(wildcard $(RTL)/fakeram7_*.sv) \
  $(RTL)/clw_fold.sv $(RTL)/clw_hist_shift.sv $(RTL)/clw_ghist.sv $(RTL)/clw_npc.sv \
  $(RTL)/clw_btb.sv $(RTL)/clw_tage.sv $(RTL)/clw_bp.sv dv/checkers/clw_bp_checker.sv \
  dv/tb/bp/tb_bp.sv

.PHONY: test_bp

$(BP_TB_DIR)/Vtb_bp: $(BP_TB_SOURCES)
	@mkdir -p $(BP_TB_DIR)
	$(VERILATOR) --binary --timing $(VERILATOR_FLAGS) -Wno-fatal --top-module tb_bp \
	  -Mdir $(BP_TB_DIR) $(BP_TB_SOURCES) > $(BP_TB_DIR).build.log 2>&1 || \
	  { cat $(BP_TB_DIR).build.log; exit 1; }

test_bp: $(BP_TB_DIR)/Vtb_bp
	$(BP_TB_DIR)/Vtb_bp $(SIM_FLAGS)
