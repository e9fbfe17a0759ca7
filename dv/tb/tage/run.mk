include dv/model/model.mk

TAGE_TB_DIR := $(BUILD)/tb/tage
TAGE_TB_RTL := $(RTL)/clw_pkg.sv $(RTL)/clw_ram_1p.sv $(wildcard $(RTL)/fakeram7_*.sv) \
  $(RTL)/clw_init_sweep.sv $(RTL)/clw_tage_table.sv $(RTL)/clw_tage_select.sv $(RTL)/clw_tage_base.sv \
  $(RTL)/clw_tage_update.sv $(RTL)/clw_tage.sv $(wildcard dv/checkers/clw_tage*_checker.sv)
TAGE_TB_SOURCES := $(TAGE_TB_RTL) dv/tb/common/tb_update_record.sv \
  dv/tb/tage/tb_tage_top.sv dv/tb/tage/tb_tage.cc

# A short useful reset period puts many sweeps beside the random updates.
TAGE_TB_USEFUL_PERIOD := 256

.PHONY: test_tage

# The testbench links the reference model's tagged tables and base table.
$(TAGE_TB_DIR)/Vtb_tage_top: $(TAGE_TB_SOURCES) dv/tb/common/clw_bench.h $(MODEL_LIB)
	@mkdir -p $(TAGE_TB_DIR)
	@rm -f $(TAGE_TB_DIR)/Vtb_tage_top
	$(VERILATOR) --cc --exe --build $(VERILATOR_FLAGS) -Wno-fatal --top-module tb_tage_top \
	  -GUSEFUL_RESET_PERIOD=$(TAGE_TB_USEFUL_PERIOD) \
	  -CFLAGS "-std=c++17 -I$(abspath $(MODEL_SRC_DIR)) -I$(abspath dv/tb/common) \
	    -DTAGE_TB_USEFUL_PERIOD=$(TAGE_TB_USEFUL_PERIOD)" -Mdir $(TAGE_TB_DIR) \
	  $(TAGE_TB_SOURCES) $(abspath $(MODEL_LIB)) > $(TAGE_TB_DIR).build.log 2>&1 || \
	  { cat $(TAGE_TB_DIR).build.log; exit 1; }

test_tage: $(TAGE_TB_DIR)/Vtb_tage_top
	$(TAGE_TB_DIR)/Vtb_tage_top $(SIM_FLAGS) +seed=$(SEED)
