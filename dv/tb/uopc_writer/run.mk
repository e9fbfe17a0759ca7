UOPC_WRITER_TB_DIR := $(BUILD)/tb/uopc_writer
UOPC_WRITER_TB_SOURCES := $(RTL)/clw_pkg.sv $(RTL)/clw_uopc_writer.sv \
  dv/checkers/clw_uopc_writer_checker.sv dv/tb/common/tb_uop_pkg.sv \
  dv/tb/uopc_writer/tb_uopc_writer.sv

# SEED LIST
# A SEED or SIM_FLAGS given on the command line runs that one seed alone.
UOPC_WRITER_SEEDS := 1 2 3 4
UOPC_WRITER_SIM_FLAGS = +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed
ifneq ($(filter command line,$(origin SEED) $(origin SIM_FLAGS)),)
UOPC_WRITER_SEEDS := $(SEED)
UOPC_WRITER_SIM_FLAGS = $(SIM_FLAGS) +seed=$(SEED)
endif

.PHONY: test_uopc_writer

$(UOPC_WRITER_TB_DIR)/Vtb_uopc_writer: $(UOPC_WRITER_TB_SOURCES)
	$(call sv_bench,tb_uopc_writer,$(UOPC_WRITER_TB_DIR),$(UOPC_WRITER_TB_SOURCES))

# A seed that stops on an assertion prints no result line of its own, so
# one is added for it.
test_uopc_writer: $(UOPC_WRITER_TB_DIR)/Vtb_uopc_writer
	@status=0; \
	for seed in $(UOPC_WRITER_SEEDS); do \
	  echo "test_uopc_writer: seed $$seed"; \
	  log=$(UOPC_WRITER_TB_DIR)/seed$$seed.log; \
	  $(UOPC_WRITER_TB_DIR)/Vtb_uopc_writer $(UOPC_WRITER_SIM_FLAGS) 2>&1 | tee $$log || status=1; \
	  grep -q "^\(PASS\|FAIL\) test_uopc_writer_seed$$seed\b" $$log || \
	    echo "FAIL test_uopc_writer_seed$$seed: stopped before the end of the run"; \
	done; \
	exit $$status
