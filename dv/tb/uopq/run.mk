UOPQ_TB_DIR := $(BUILD)/tb/uopq
UOPQ_TB_SOURCES := $(RTL)/clw_pkg.sv $(RTL)/clw_uopq.sv dv/checkers/clw_uopq_checker.sv \
  dv/tb/uopq/tb_uopq.sv

.PHONY: test_uopq

$(UOPQ_TB_DIR)/Vtb_uopq: $(UOPQ_TB_SOURCES)
	@mkdir -p $(UOPQ_TB_DIR)
	$(VERILATOR) --binary --timing $(VERILATOR_FLAGS) -Wno-fatal --top-module tb_uopq \
	  -Mdir $(UOPQ_TB_DIR) $(UOPQ_TB_SOURCES) > $(UOPQ_TB_DIR).build.log 2>&1 || \
	  { cat $(UOPQ_TB_DIR).build.log; exit 1; }

test_uopq: $(UOPQ_TB_DIR)/Vtb_uopq
	$(UOPQ_TB_DIR)/Vtb_uopq $(SIM_FLAGS)
