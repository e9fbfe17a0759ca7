RAS_TB_DIR := $(BUILD)/tb/ras
RAS_TB_SOURCES := $(RTL)/clw_pkg.sv $(RTL)/clw_ram_1r1w.sv $(wildcard $(RTL)/fakeregfile_*.sv) \
  $(RTL)/clw_ras.sv dv/checkers/clw_ras_checker.sv dv/tb/ras/tb_ras.sv

.PHONY: test_ras

$(RAS_TB_DIR)/Vtb_ras: $(RAS_TB_SOURCES)
	@mkdir -p $(RAS_TB_DIR)
	$(VERILATOR) --binary --timing $(VERILATOR_FLAGS) -Wno-fatal --top-module tb_ras \
	  -Mdir $(RAS_TB_DIR) $(RAS_TB_SOURCES) > $(RAS_TB_DIR).build.log 2>&1 || \
	  { cat $(RAS_TB_DIR).build.log; exit 1; }

test_ras: $(RAS_TB_DIR)/Vtb_ras
	$(RAS_TB_DIR)/Vtb_ras $(SIM_FLAGS)
