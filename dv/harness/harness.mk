HARNESS_BUILD_DIR := $(BUILD)/harness/obj
HARNESS_BIN := $(BUILD)/clw_harness
HARNESS_SOURCES := $(wildcard dv/harness/*.cc)
HARNESS_HEADERS := $(wildcard dv/harness/*.h)
HARNESS_SV := dv/harness/clw_tb_top.sv
HARNESS_RTL := $(addprefix $(RTL)/,$(shell cat $(RTL_F)))
HARNESS_CXXFLAGS := -std=c++17 -O2 -Wall -I$(abspath dv/model) -I$(abspath dv/harness)

.PHONY: harness test_top

harness: $(HARNESS_BIN)

# Lint runs on its own in make lint, so this build reports errors only
$(HARNESS_BIN): $(HARNESS_SOURCES) $(HARNESS_HEADERS) $(HARNESS_SV) $(CHECKERS) $(HARNESS_RTL) $(RTL_F) $(MODEL_LIB)
	@mkdir -p $(HARNESS_BUILD_DIR)
	$(VERILATOR) --cc --exe --build $(VERILATOR_FLAGS) -Wno-fatal -Wno-lint -Wno-style \
	  --top-module clw_tb_top -Mdir $(HARNESS_BUILD_DIR) \
	  -F $(RTL_F) $(CHECKERS) $(HARNESS_SV) $(abspath $(HARNESS_SOURCES)) \
	  -CFLAGS "$(HARNESS_CXXFLAGS)" -LDFLAGS "$(abspath $(MODEL_LIB))" \
	  -o $(abspath $(HARNESS_BIN)) > $(BUILD)/harness/build.log 2>&1 || \
	  { tail -50 $(BUILD)/harness/build.log; exit 1; }

# TOP-LEVEL TEST LIST
# One run per line as name:program:options, with ~ for the spaces between
# options. Every run prints its own PASS or FAIL line, and the target fails
# when any run fails.
# Every program of the suite runs once with default settings. The long loops
# kernel runs only as the throughput target.
HARNESS_PROGRAM_RUNS = $(foreach program,$(filter-out loops,$(SW_PROGRAMS)),top_$(program)_1:$(program):--seed~1)

HARNESS_TESTS = $(HARNESS_PROGRAM_RUNS) \
  top_stress_calls_2:calls:--seed~2~--wrong-path-resolve~--rename-backpressure~--retire-random~--execute-delay~1:20~--axi-random~--axi-interleave~--axi-latency~2:40~--interrupts~40 \
  top_stress_indirect_3:indirect:--seed~3~--wrong-path-resolve~--rename-backpressure~--retire-random~--execute-delay~1:20~--axi-random~--axi-interleave~--axi-latency~2:40~--interrupts~40 \
  top_stress_smc_4:smc:--seed~4~--rename-backpressure~--retire-random~--execute-delay~1:12~--axi-random~--axi-interleave~--axi-latency~2:60~--interrupts~10 \
  top_stress_sv39_5:sv39:--seed~5~--wrong-path-resolve~--rename-backpressure~--axi-random~--axi-interleave~--axi-latency~2:40~--tlb-random~--tlb-latency~1:30~--interrupts~20 \
  top_stress_sv48_6:sv48:--seed~6~--rename-backpressure~--axi-random~--axi-interleave~--axi-latency~2:40~--tlb-random~--tlb-latency~1:30~--interrupts~20 \
  top_stress_page_fault_7:page_fault:--seed~7~--wrong-path-resolve~--rename-backpressure~--retire-random~--axi-random~--axi-interleave~--tlb-random~--tlb-latency~1:30 \
  top_interrupt_indirect_1:indirect:--seed~1~--interrupts~40 \
  model_calls_1:calls:--model-only \
  top_target_upc_loops_7:loops:--seed~7~--min-uops-per-cycle~7.2 \
  top_rresp_entry_1:calls:--seed~1~--rresp-error~0x80000000:2 \
  top_rresp_interleave_8:loops_short:--seed~8~--axi-interleave~--axi-latency~2:30~--rresp-error~0x80002000~--rresp-error~0x80002040 \
  top_reset_loops_short_9:loops_short:--seed~9~--reset-at~random \
  top_reset_calls_10:calls:--seed~10~--reset-at~random~--axi-latency~2:40~--axi-interleave~--interrupts~10 \
  top_reset_sweep_calls_11:calls:--seed~11~--reset-at~300

# Programs whose conditional mispredicts count towards the suite's MPKI
HARNESS_MPKI_RUNS = $(foreach test,$(HARNESS_PROGRAM_RUNS),$(firstword $(subst :, ,$(test))))
HARNESS_MPKI_TOLERANCE := 3

test_top: $(HARNESS_BIN)
	@mkdir -p $(BUILD)/harness/runs
	@failed=0; \
	for test in $(HARNESS_TESTS); do \
	  name=$${test%%:*}; rest=$${test#*:}; program=$${rest%%:*}; options=$${rest#*:}; \
	  echo "== $$name"; \
	  $(HARNESS_BIN) --name $$name --elf sw/$$program.elf --commits sw/$$program.commits \
	    $${options//\~/ } > $(BUILD)/harness/runs/$$name.log 2>&1 || failed=1; \
	  cat $(BUILD)/harness/runs/$$name.log; \
	done; \
	cd $(BUILD)/harness/runs && cat $(addsuffix .log,$(HARNESS_MPKI_RUNS)) | awk -v limit=$(HARNESS_MPKI_TOLERANCE) ' \
	  /^conditional counts/ { rtl += $$4; model += $$6; insts += $$8 } \
	  END { rtl_mpki = 1000 * rtl / insts; model_mpki = 1000 * model / insts; \
	    gap = model_mpki > 0 ? 100 * (rtl_mpki - model_mpki) / model_mpki : 0; \
	    printf "suite conditional MPKI %.3f, model %.3f, gap %.1f%%\n", rtl_mpki, model_mpki, gap; \
	    result = (gap <= limit && gap >= -limit) ? "PASS" : "FAIL"; \
	    printf "%s top_target_mpki\n", result; exit result == "FAIL" }' || failed=1; \
	exit $$failed
