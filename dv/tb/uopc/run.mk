UOPC_TB_DIR := $(BUILD)/tb/uopc
UOPC_TB_SOURCES := $(RTL)/clw_pkg.sv $(RTL)/clw_ram_1p.sv $(wildcard $(RTL)/fakeram7_*.sv) \
  $(RTL)/clw_uopc.sv dv/checkers/clw_uopc_checker.sv dv/tb/icache/tb_icache_pkg.sv \
  dv/tb/uopc/tb_uopc.sv

.PHONY: test_uopc

$(UOPC_TB_DIR)/Vtb_uopc: $(UOPC_TB_SOURCES)
	$(call sv_bench,tb_uopc,$(UOPC_TB_DIR),$(UOPC_TB_SOURCES))

test_uopc: $(UOPC_TB_DIR)/Vtb_uopc
	$(UOPC_TB_DIR)/Vtb_uopc $(SIM_FLAGS)
