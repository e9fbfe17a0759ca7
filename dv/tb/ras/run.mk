RAS_TB_DIR := $(BUILD)/tb/ras
RAS_TB_SOURCES := $(RTL)/clw_pkg.sv $(RTL)/clw_ram_1r1w.sv $(wildcard $(RTL)/fakeregfile_*.sv) \
  $(RTL)/clw_ras.sv dv/checkers/clw_ras_checker.sv dv/tb/ras/tb_ras.sv

.PHONY: test_ras

$(RAS_TB_DIR)/Vtb_ras: $(RAS_TB_SOURCES)
	$(call sv_bench,tb_ras,$(RAS_TB_DIR),$(RAS_TB_SOURCES))

test_ras: $(RAS_TB_DIR)/Vtb_ras
	$(RAS_TB_DIR)/Vtb_ras $(SIM_FLAGS)
