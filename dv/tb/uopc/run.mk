UOPC_TB_DIR := $(BUILD)/tb/uopc
UOPC_TB_SOURCES := $(RTL)/clw_pkg.sv $(RTL)/clw_ram_1p.sv $(wildcard $(RTL)/fakeram7_*.sv) \
  $(RTL)/clw_uopc_pkg.sv $(RTL)/clw_uopc_match.sv $(RTL)/clw_uopc_lookup.sv $(RTL)/clw_uopc_ahead.sv \
  $(RTL)/clw_uopc_tag_bank.sv $(RTL)/clw_uopc_tags.sv \
  $(RTL)/clw_uopc_fill.sv $(RTL)/clw_uopc_links.sv $(RTL)/clw_uopc_queue.sv $(RTL)/clw_uopc_row.sv \
  $(RTL)/clw_uopc_write.sv $(RTL)/clw_uopc_hit.sv \
  $(RTL)/clw_uopc.sv dv/checkers/clw_uopc_checker.sv dv/checkers/clw_uopc_fill_checker.sv \
  dv/tb/icache/tb_icache_pkg.sv \
  dv/tb/uopc/tb_uopc.sv

# SEED LIST
# A SEED or SIM_FLAGS given on the command line runs that one seed alone.
UOPC_SEEDS := 1 2 3 4 5 6 7 8 9 10
UOPC_SIM_FLAGS = +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed
ifneq ($(filter command line,$(origin SEED) $(origin SIM_FLAGS)),)
UOPC_SEEDS := $(SEED)
UOPC_SIM_FLAGS = $(SIM_FLAGS) +seed=$(SEED)
endif

.PHONY: test_uopc

$(UOPC_TB_DIR)/Vtb_uopc: $(UOPC_TB_SOURCES)
	$(call sv_bench,tb_uopc,$(UOPC_TB_DIR),$(UOPC_TB_SOURCES))

# A seed that stops on an assertion prints no result line of its own, so
# one is added for it.
test_uopc: $(UOPC_TB_DIR)/Vtb_uopc
	@status=0; \
	for seed in $(UOPC_SEEDS); do \
	  echo "test_uopc: seed $$seed"; \
	  log=$(UOPC_TB_DIR)/seed$$seed.log; \
	  $(UOPC_TB_DIR)/Vtb_uopc $(UOPC_SIM_FLAGS) 2>&1 | tee $$log || status=1; \
	  grep -q "^\(PASS\|FAIL\) test_uopc_seed$$seed\b" $$log || \
	    echo "FAIL test_uopc_seed$$seed: stopped before the end of the run"; \
	done; \
	exit $$status
