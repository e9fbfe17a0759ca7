ICACHE_TB_DIR := $(BUILD)/tb/icache
ICACHE_TB_SOURCES := $(RTL)/clw_pkg.sv $(RTL)/clw_ram_1p.sv $(wildcard $(RTL)/fakeram7_*.sv) \
  $(wildcard $(RTL)/fakeregfile_*.sv) \
  $(RTL)/clw_ram_1r1w.sv $(RTL)/clw_itlb.sv $(RTL)/clw_icache_fill.sv $(RTL)/clw_icache_prefetch.sv \
  $(RTL)/clw_icache.sv \
  dv/checkers/clw_axi_checker.sv dv/checkers/clw_ptw_checker.sv \
  dv/tb/icache/tb_icache_pkg.sv dv/tb/icache/tb_icache.sv

.PHONY: test_icache

$(ICACHE_TB_DIR)/Vtb_icache: $(ICACHE_TB_SOURCES)
	$(call sv_bench,tb_icache,$(ICACHE_TB_DIR),$(ICACHE_TB_SOURCES))

test_icache: $(ICACHE_TB_DIR)/Vtb_icache
	$(ICACHE_TB_DIR)/Vtb_icache $(SIM_FLAGS)
