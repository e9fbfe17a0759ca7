include dv/model/model.mk

SC_TB_DIR := $(BUILD)/tb/sc
SC_TB_RTL := $(RTL)/clw_pkg.sv $(RTL)/clw_ram_1p.sv $(wildcard $(RTL)/fakeram7_*.sv) \
  $(RTL)/clw_init_sweep.sv $(RTL)/clw_sc_table.sv $(RTL)/clw_sc.sv dv/checkers/clw_sc_checker.sv
SC_TB_SOURCES := $(SC_TB_RTL) dv/tb/common/tb_update_record.sv \
  dv/tb/sc/tb_sc_top.sv dv/tb/sc/tb_sc.cc

.PHONY: test_sc

# The testbench links the reference model's corrector.
$(SC_TB_DIR)/Vtb_sc_top: $(SC_TB_SOURCES) dv/tb/common/clw_bench.h $(MODEL_LIB)
	@mkdir -p $(SC_TB_DIR)
	@rm -f $(SC_TB_DIR)/Vtb_sc_top
	$(VERILATOR) --cc --exe --build $(VERILATOR_FLAGS) -Wno-fatal --top-module tb_sc_top \
	  -CFLAGS "-std=c++17 -I$(abspath $(MODEL_SRC_DIR)) -I$(abspath dv/tb/common)" -Mdir $(SC_TB_DIR) \
	  $(SC_TB_SOURCES) $(abspath $(MODEL_LIB)) > $(SC_TB_DIR).build.log 2>&1 || \
	  { cat $(SC_TB_DIR).build.log; exit 1; }

test_sc: $(SC_TB_DIR)/Vtb_sc_top
	$(SC_TB_DIR)/Vtb_sc_top $(SIM_FLAGS) +seed=$(SEED)
