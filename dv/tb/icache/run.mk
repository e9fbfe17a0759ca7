ICACHE_TB_DIR := $(BUILD)/tb/icache
ICACHE_TB_SOURCES := $(RTL)/clw_pkg.sv $(RTL)/clw_ram_1p.sv $(wildcard $(RTL)/fakeram7_*.sv) \
  $(RTL)/clw_itlb.sv $(RTL)/clw_icache_fill.sv $(RTL)/clw_icache.sv \
  dv/checkers/clw_axi_checker.sv dv/checkers/clw_ptw_checker.sv \
  dv/tb/icache/tb_icache_pkg.sv dv/tb/icache/tb_icache.sv

.PHONY: test_icache

$(ICACHE_TB_DIR)/Vtb_icache: $(ICACHE_TB_SOURCES)
	@mkdir -p $(ICACHE_TB_DIR)
	$(VERILATOR) --binary --timing $(VERILATOR_FLAGS) -Wno-fatal --top-module tb_icache \
	  -Mdir $(ICACHE_TB_DIR) $(ICACHE_TB_SOURCES) > $(ICACHE_TB_DIR).build.log 2>&1 || \
	  { cat $(ICACHE_TB_DIR).build.log; exit 1; }

test_icache: $(ICACHE_TB_DIR)/Vtb_icache
	$(ICACHE_TB_DIR)/Vtb_icache $(SIM_FLAGS)
