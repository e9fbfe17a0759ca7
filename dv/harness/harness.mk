HARNESS_BUILD_DIR := $(BUILD)/harness/obj
HARNESS_BIN := $(BUILD)/clw_harness
HARNESS_SOURCES := $(wildcard dv/harness/*.cc)
HARNESS_HEADERS := $(wildcard dv/harness/*.h)
HARNESS_SV := dv/harness/clw_tb_top.sv
HARNESS_RTL := $(addprefix $(RTL)/,$(shell cat $(RTL_F)))
HARNESS_CXXFLAGS := -std=c++17 -O2 -Wall -I$(abspath dv/model) -I$(abspath dv/harness)

# A second build resets the useful counters every HARNESS_RESET_PERIOD
# allocations, for the runs that name that period.
HARNESS_RESET_PERIOD := 256
HARNESS_RESET_BUILD_DIR := $(BUILD)/harness/obj_reset
HARNESS_RESET_BIN := $(BUILD)/clw_harness_reset

.PHONY: harness test_top

harness: $(HARNESS_BIN)

# Lint runs on its own in make lint, so this build reports errors only.
# Verilator's own makefile does not relink for a new model library, so the
# old binary is removed first.
$(HARNESS_BIN): $(HARNESS_SOURCES) $(HARNESS_HEADERS) $(HARNESS_SV) $(CHECKERS) $(HARNESS_RTL) $(RTL_F) $(MODEL_LIB)
	@mkdir -p $(HARNESS_BUILD_DIR)
	@rm -f $(HARNESS_BIN)
	$(VERILATOR) --cc --exe --build $(VERILATOR_FLAGS) -Wno-fatal -Wno-lint -Wno-style \
	  --top-module clw_tb_top -Mdir $(HARNESS_BUILD_DIR) \
	  -F $(RTL_F) $(CHECKERS) $(HARNESS_SV) $(abspath $(HARNESS_SOURCES)) \
	  -CFLAGS "$(HARNESS_CXXFLAGS)" -LDFLAGS "$(abspath $(MODEL_LIB))" \
	  -o $(abspath $(HARNESS_BIN)) > $(BUILD)/harness/build.log 2>&1 || \
	  { tail -50 $(BUILD)/harness/build.log; exit 1; }

$(HARNESS_RESET_BIN): $(HARNESS_SOURCES) $(HARNESS_HEADERS) $(HARNESS_SV) $(CHECKERS) $(HARNESS_RTL) $(RTL_F) $(MODEL_LIB)
	@mkdir -p $(HARNESS_RESET_BUILD_DIR)
	@rm -f $(HARNESS_RESET_BIN)
	$(VERILATOR) --cc --exe --build $(VERILATOR_FLAGS) -Wno-fatal -Wno-lint -Wno-style \
	  --top-module clw_tb_top -GUSEFUL_RESET_PERIOD=$(HARNESS_RESET_PERIOD) -Mdir $(HARNESS_RESET_BUILD_DIR) \
	  -F $(RTL_F) $(CHECKERS) $(HARNESS_SV) $(abspath $(HARNESS_SOURCES)) \
	  -CFLAGS "$(HARNESS_CXXFLAGS) -DCLW_USEFUL_RESET_PERIOD=$(HARNESS_RESET_PERIOD)" \
	  -LDFLAGS "$(abspath $(MODEL_LIB))" \
	  -o $(abspath $(HARNESS_RESET_BIN)) > $(BUILD)/harness/build_reset.log 2>&1 || \
	  { tail -50 $(BUILD)/harness/build_reset.log; exit 1; }

# TOP-LEVEL RUNS
# Each line of the run list is a name, a program, a seed and harness options.
# Every run prints its own PASS or FAIL line. Runs with default traffic form
# the suite whose conditional MPKI must be within 3% of the model's.
HARNESS_LIST := dv/tests/cases/top.list
HARNESS_RUNS_DIR := $(BUILD)/harness/runs
HARNESS_MPKI_TOLERANCE := 3

# Runs go side by side, one per core, and their logs are printed in list order.
# A run that names a useful reset period takes the second build.
HARNESS_JOBS ?= $(shell nproc)

test_top: $(HARNESS_BIN) $(HARNESS_RESET_BIN) $(HARNESS_LIST)
	@rm -rf $(HARNESS_RUNS_DIR)
	@mkdir -p $(HARNESS_RUNS_DIR)
	@grep -v -e '^[[:space:]]*#' -e '^[[:space:]]*$$' $(HARNESS_LIST) | \
	  xargs -P $(HARNESS_JOBS) -L 1 sh -c 'name=$$0 program=$$1 seed=$$2; shift 2; \
	    binary=$(HARNESS_BIN); case " $$* " in *" --useful-reset-period "*) binary=$(HARNESS_RESET_BIN) ;; esac; \
	    $$binary --name $$name --elf sw/$$program.elf --commits sw/$$program.commits \
	      --seed $$seed "$$@" < /dev/null > $(HARNESS_RUNS_DIR)/$$name.log 2>&1; \
	    echo $$? > $(HARNESS_RUNS_DIR)/$$name.rc' || true
	@failed=0; suite=""; \
	while read -r name program seed options; do \
	  case "$$name" in ''|\#*) continue ;; esac; \
	  echo "== $$name"; \
	  if [ ! -f $(HARNESS_RUNS_DIR)/$$name.rc ]; then echo "FAIL $$name: the run did not finish"; failed=1; continue; fi; \
	  cat $(HARNESS_RUNS_DIR)/$$name.log; \
	  [ "$$(cat $(HARNESS_RUNS_DIR)/$$name.rc)" = 0 ] || failed=1; \
	  grep -qE "^(PASS|FAIL) $$name$$" $(HARNESS_RUNS_DIR)/$$name.log || \
	    { echo "FAIL $$name: exit $$(cat $(HARNESS_RUNS_DIR)/$$name.rc) without a result line"; failed=1; }; \
	  if [ -z "$$options" ] || [[ "$$options" =~ ^--min-uops-per-cycle\ [0-9.]+$$ ]]; then \
	    suite="$$suite $(HARNESS_RUNS_DIR)/$$name.log"; \
	  fi; \
	done < $(HARNESS_LIST); \
	printf "%-30s %9s %9s\n" "conditional MPKI, suite run" design model; \
	awk -v limit=$(HARNESS_MPKI_TOLERANCE) ' \
	  /^conditional counts/ { name = FILENAME; sub(/.*\//, "", name); sub(/\.log$$/, "", name); \
	    if ($$8 > 0) printf "  %-28s %9.3f %9.3f\n", name, 1000 * $$4 / $$8, 1000 * $$6 / $$8; \
	    rtl += $$4; model += $$6; insts += $$8 } \
	  END { if (insts == 0) { print "FAIL top_target_mpki: no suite run reported its counts"; exit 1 } \
	    rtl_mpki = 1000 * rtl / insts; model_mpki = 1000 * model / insts; \
	    gap = model_mpki > 0 ? 100 * (rtl_mpki - model_mpki) / model_mpki : 0; \
	    printf "suite conditional MPKI %.3f, model %.3f, gap %.1f%%\n", rtl_mpki, model_mpki, gap; \
	    result = (gap <= limit && gap >= -limit) ? "PASS" : "FAIL"; \
	    printf "%s top_target_mpki\n", result; exit result == "FAIL" }' $$suite < /dev/null || failed=1; \
	exit $$failed
