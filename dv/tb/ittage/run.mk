ITTAGE_TB_DIR := $(BUILD)/tb/ittage
ITTAGE_TB_SOURCES := $(RTL)/clw_pkg.sv $(RTL)/clw_ram_1p.sv $(wildcard $(RTL)/fakeram7_*.sv) \
  $(RTL)/clw_init_sweep.sv $(RTL)/clw_ittage_table.sv $(RTL)/clw_ittage.sv \
  dv/checkers/clw_ittage_checker.sv dv/tb/ittage/tb_ittage.sv

.PHONY: test_ittage

$(ITTAGE_TB_DIR)/Vtb_ittage: $(ITTAGE_TB_SOURCES)
	$(call sv_bench,tb_ittage,$(ITTAGE_TB_DIR),$(ITTAGE_TB_SOURCES))

test_ittage: $(ITTAGE_TB_DIR)/Vtb_ittage
	$(ITTAGE_TB_DIR)/Vtb_ittage $(SIM_FLAGS)
