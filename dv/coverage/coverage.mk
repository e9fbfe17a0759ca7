COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_BIN := $(COVERAGE_DIR)/clw_harness
COVERAGE_LIST ?= $(HARNESS_LIST)

# Runs on the model alone never build the design, so they are left out, and
# so are runs that need the harness built with another useful reset period.
COVERAGE_RUNS := $(shell awk '$$1 ~ /^[a-z]/ && !/--model-only/ && !/--useful-reset-period/ { print $$1 }' \
  $(COVERAGE_LIST))
COVERAGE_SOURCES := dv/coverage/clw_coverage_dump.sv dv/coverage/clw_coverage_write.cc
COVERAGE_THRESHOLD := 90
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt

.PHONY: coverage coverage-data

# Line coverage in Verilator places a point on every branch of an if or case,
# so one figure covers lines and branches. Toggle coverage is left off. The
# target fails when either figure is below the threshold. Each range in the
# exclusions file gives its reason.
coverage: tools programs
	@rm -rf $(COVERAGE_DIR)/data $(COVERAGE_DIR)/annotated
	@$(MAKE) --no-print-directory -j$(JOBS) coverage-data
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_RUNS:%=$(COVERAGE_DIR)/data/%.dat)
	verilator_coverage --annotate $(COVERAGE_DIR)/annotated --annotate-min 1 $(COVERAGE_DIR)/merged.dat \
	  > $(COVERAGE_DIR)/annotate.log
	verilator_coverage --write-info $(COVERAGE_DIR)/merged.info $(COVERAGE_DIR)/merged.dat
	@awk '$$1 != "0" { failed = failed " " FILENAME } END { if (failed != "") \
	  print "runs that failed their own checks (see make test):" failed }' $(COVERAGE_DIR)/data/*.rc \
	  | sed 's|$(COVERAGE_DIR)/data/||g; s|\.rc||g' | tee $(COVERAGE_DIR)/summary.txt
	@scripts/coverage_summary -v threshold=$(COVERAGE_THRESHOLD) -v exclusions=$(COVERAGE_EXCLUSIONS) \
	  $(COVERAGE_DIR)/merged.info \
	  | tee -a $(COVERAGE_DIR)/summary.txt

coverage-data: $(COVERAGE_RUNS:%=$(COVERAGE_DIR)/data/%.dat)

# BUILD
$(COVERAGE_BIN): $(HARNESS_SOURCES) $(HARNESS_HEADERS) $(HARNESS_SV) $(CHECKERS) $(HARNESS_RTL) $(RTL_F) \
    $(MODEL_LIB) $(COVERAGE_SOURCES)
	@mkdir -p $(COVERAGE_DIR)/obj
	$(VERILATOR) --cc --exe --build $(VERILATOR_FLAGS) --coverage-line --coverage-user \
	  -Wno-fatal -Wno-lint -Wno-style --top-module clw_tb_top -Mdir $(COVERAGE_DIR)/obj \
	  -F $(RTL_F) $(CHECKERS) $(HARNESS_SV) $(filter %.sv,$(COVERAGE_SOURCES)) \
	  $(abspath $(HARNESS_SOURCES) $(filter %.cc,$(COVERAGE_SOURCES))) \
	  -CFLAGS "$(HARNESS_CXXFLAGS)" -LDFLAGS "$(abspath $(MODEL_LIB))" \
	  -o $(abspath $@) > $(COVERAGE_DIR)/build.log 2>&1 || \
	  { tail -50 $(COVERAGE_DIR)/build.log; exit 1; }

# RUNS
# A run that fails its own checks still counts, but a run without data fails
# the target, because its share of the coverage would be missing.
$(COVERAGE_DIR)/data/%.dat: $(COVERAGE_BIN)
	@mkdir -p $(@D)
	@read -r name program seed options <<< "$$(awk -v name=$* '$$1 == name' $(COVERAGE_LIST))"; \
	  rc=0; timeout $(TEST_TIMEOUT) $(COVERAGE_BIN) --name $$name --elf sw/$$program.elf \
	    --commits sw/$$program.commits --seed $$seed $$options +verilator+coverage+file+$@ \
	    < /dev/null > $(@D)/$*.log 2>&1 || rc=$$?; \
	  echo $$rc > $(@D)/$*.rc; \
	  tail -1 $(@D)/$*.log; \
	  test -s $@ || { echo "FAIL coverage_$*: no coverage data, exit code $$rc"; exit 1; }
