SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := test
MAKEFLAGS += --no-builtin-rules

# LOCATIONS
# The mutants script points RTL and BUILD at a mutated copy, so fragments
# must name sources and outputs through these variables only.
BUILD ?= build
RTL ?= rtl
TOP := clw_ifu
RTL_F := $(RTL)/clw_ifu.f
CHECKERS := $(sort $(wildcard dv/checkers/*.sv))

# TOOLS AND FLAGS
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
SEED ?= 1
JOBS ?= 2
TEST_TIMEOUT ?= 1800
TEST_JOBS ?= 2
# Generated functions are split at 2,000 statements, because the compiler
# spends tens of minutes on the harness's one function of 20,000 lines.
VERILATOR_FLAGS := --assert --x-assign unique --x-initial unique --build-jobs $(JOBS) \
  --output-split-cfuncs 2000
SIM_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# TEST LIST
UNIT_TESTS := $(sort $(patsubst dv/tb/%/run.mk,test_%,$(wildcard dv/tb/*/run.mk)))
TEST_STEPS := programs $(UNIT_TESTS) test_model test_top
KNOWN_ISSUES := doc/known_issues.rst

.PHONY: all lint lint-verilator lint-slang elab test test-logs formal mutants mutants-ci synth pnr sta \
  netlist_test netlist_reset clean tools

all: lint elab test

tools:
	@for tool in $(VERILATOR) $(SLANG) $(YOSYS) $(PYTHON) timeout; do \
	  command -v $$tool > /dev/null || { echo "error: $$tool not found on PATH"; exit 1; }; \
	done

# LINT
lint: lint-verilator lint-slang

lint-verilator: tools
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -F $(RTL_F) $(CHECKERS)
	@echo "lint: verilator clean"

lint-slang: tools
	$(SLANG) -q -Werror --top $(TOP) -F $(RTL_F) $(CHECKERS)
	@echo "lint: slang clean"

# ELABORATION
# check -assert finds loops, multiple drivers and used nets without a driver.
# Latches and undriven outputs only warn in Yosys, so they are selected and
# asserted absent. Internal nets left undriven are found by lint.
ELAB_SCRIPT := read_slang -F $(RTL_F) --top $(TOP); \
  hierarchy -check -top $(TOP); \
  proc; \
  flatten; \
  opt_clean; \
  check -assert; \
  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr; \
  setundef -undriven -anyseq; \
  opt_clean; \
  select -assert-none t:$$anyseq %co o:* %i

elab: tools
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/elab.log -p '$(ELAB_SCRIPT)'
	@echo "elab: no latch, loop, undriven or multiply driven net in $(TOP)"

# TESTS
# $(call sv_bench,TOP,DIR,SOURCES) builds a SystemVerilog bench into DIR and
# prints its build log only when the build fails.
define sv_bench
@mkdir -p $(2)
$(VERILATOR) --binary --timing $(VERILATOR_FLAGS) -Wno-fatal --top-module $(1) \
  -Mdir $(2) $(3) > $(2).build.log 2>&1 || \
  { cat $(2).build.log; exit 1; }
endef

-include $(wildcard dv/tb/*/run.mk)
include dv/model/model.mk
-include dv/harness/harness.mk
-include sw/sw.mk
-include sw/fuzz.mk
-include dv/coverage/coverage.mk

test: tools
	@rm -rf $(BUILD)/tests
	@mkdir -p $(BUILD)/tests
	@$(MAKE) --no-print-directory -k -j$(TEST_JOBS) test-logs
	$(PYTHON) scripts/test_summary --logs $(BUILD)/tests --known $(KNOWN_ISSUES) $(TEST_STEPS) \
	  | tee $(BUILD)/tests/summary.txt

# The top-level runs take longest, so they are started first.
test-logs: $(BUILD)/tests/programs.log $(BUILD)/tests/test_top.log $(TEST_STEPS:%=$(BUILD)/tests/%.log)

$(BUILD)/tests/test_top.log: $(BUILD)/tests/programs.log

# A failing step must not stop the others, so its exit code goes to a file
# for the summary instead of failing this rule.
$(BUILD)/tests/%.log:
	@echo "running $*"
	@rc=0; timeout $(TEST_TIMEOUT) $(MAKE) --no-print-directory $* > $@ 2>&1 || rc=$$?; \
	  echo $$rc > $(BUILD)/tests/$*.rc

# FORMAL
# Each task reads its sources relative to its own folder. A proof that is
# undecided or runs past FORMAL_TIMEOUT seconds fails, and so does a cover
# task with a cover point it does not reach. A proof module that also holds
# a random environment (a module named *_sim) runs its concurrent assertions
# in Verilator as well.
FORMAL_TASKS := $(sort $(wildcard dv/formal/*/*.sby))
FORMAL_SIM_SOURCES := $(sort $(shell grep -l '^module [a-z0-9_]*_sim;' dv/formal/*/*_formal.sv))
FORMAL_SIM_RESULTS := $(FORMAL_SIM_SOURCES:dv/formal/%.sv=$(BUILD)/formal/%.sim.result)
FORMAL_TIMEOUT ?= 600
FORMAL_RESULTS := $(FORMAL_TASKS:dv/formal/%.sby=$(BUILD)/formal/%.result) $(FORMAL_SIM_RESULTS)

formal: tools
	@rm -rf $(BUILD)/formal
	@$(MAKE) --no-print-directory -k $(FORMAL_RESULTS) || true
	@status=0; \
	for result in $(FORMAL_RESULTS); do \
	  if [ -s $$result ]; then cat $$result; else echo "FAIL $$result: did not run"; status=1; fi; \
	  grep -q '^PASS' $$result 2> /dev/null || status=1; \
	done; \
	exit $$status

$(BUILD)/formal/%.result: dv/formal/%.sby
	@mkdir -p $(@D)
	@scripts/formal_task $< $(abspath $(@D)) $(FORMAL_TIMEOUT) > $@

$(BUILD)/formal/%.sim.result: dv/formal/%.sv $(RTL_F)
	@mkdir -p $(@D)
	@top=$$(awk '/^module [a-z0-9_]*_sim;/ { sub(/;/, "", $$2); print $$2 }' $<); \
	if $(VERILATOR) --binary --timing $(VERILATOR_FLAGS) -Wno-fatal --top-module $$top \
	      -Mdir $(BUILD)/formal/$*.sim -F $(RTL_F) $< > $(BUILD)/formal/$*.sim.log 2>&1 \
	    && timeout $(FORMAL_TIMEOUT) $(BUILD)/formal/$*.sim/V$$top $(SIM_FLAGS) \
	      >> $(BUILD)/formal/$*.sim.log 2>&1; then \
	  grep -m1 -E '^(PASS|FAIL)' $(BUILD)/formal/$*.sim.log > $@ || echo "FAIL $$top: no result line" > $@; \
	else \
	  echo "FAIL $$top: see $(BUILD)/formal/$*.sim.log" > $@; \
	fi

# MUTANTS
mutants: tools
	$(PYTHON) scripts/mutants run --build $(BUILD)

mutants-ci: tools
	$(PYTHON) scripts/mutants run --ci --build $(BUILD)

# SYNTHESIS
# The stock OpenROAD flow synthesizes clw_ifu at the slow corner, and the
# netlist is timed before placement. FLOW_HOME names the flow scripts.
# UNIT=clw_name synthesizes one unit instead, with the unit constraints.
UNIT ?=
SYNTH_TOP := $(or $(UNIT),$(TOP))
SYNTH_DIR := $(BUILD)/synth$(if $(UNIT),_$(UNIT))
SYNTH_FLOW = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(abspath $(SYNTH_DIR)) CLW_UNIT=$(UNIT)
SYNTH_REPORTS := $(SYNTH_DIR)/reports/asap7/$(SYNTH_TOP)/base

synth: tools
	@test -f "$(FLOW_HOME)/Makefile" || { echo "error: FLOW_HOME does not name the OpenROAD flow"; exit 1; }
	rm -rf $(SYNTH_DIR)
	$(SYNTH_FLOW) synth
	$(SYNTH_FLOW) run RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=1_3_timing
	$(PYTHON) scripts/synth_report $(SYNTH_REPORTS) | tee $(SYNTH_DIR)/summary.txt

# LAYOUT
# make pnr takes one unit through the flow with the synthesis config and
# SDC, times the last stage reached at both corners and prints a summary.
# A unit too large to route here can be ended earlier with PNR_STOP=grt or
# PNR_STOP=cts. Such a run never passes, and its summary says where it ended.
# Ports are timed against a virtual clock whose source latency is the unit's
# expected clock insertion delay, from the table in syn/config.mk. A first
# run of a unit gives PNR_LATENCY=0 and PNR_STOP=cts to measure it.
PNR_STOP ?= finish
PNR_THREADS ?= 2
PNR_LATENCY ?= $(shell sed -n 's/^CLW_LATENCY_$(UNIT) *= *//p' syn/config.mk)
PNR_DIR := $(BUILD)/pnr$(if $(UNIT),_$(UNIT))
PNR_FLOW = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(abspath $(PNR_DIR)) CLW_UNIT=$(UNIT) NUM_CORES=$(PNR_THREADS) \
  CLW_PORT_LATENCY=$(PNR_LATENCY)

pnr: tools
	@test -f "$(FLOW_HOME)/Makefile" || { echo "error: FLOW_HOME does not name the OpenROAD flow"; exit 1; }
	@test -n "$(UNIT)" || { echo "error: make pnr takes one unit, UNIT=clw_name"; exit 1; }
	@test -n "$(PNR_LATENCY)" || { echo "error: syn/config.mk gives no clock insertion delay for $(UNIT)"; exit 1; }
	rm -rf $(PNR_DIR)
	@mkdir -p $(PNR_DIR)
	@echo $(PNR_STOP) > $(PNR_DIR)/stop
	@rc=0; $(PNR_FLOW) $(PNR_STOP) > $(PNR_DIR)/flow.log 2>&1 || rc=$$?; echo $$rc > $(PNR_DIR)/flow.rc
	@$(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/pnr_timing.tcl) RUN_LOG_NAME_STEM=7_timing \
	  > $(PNR_DIR)/timing.log 2>&1 || echo "error: the timing step failed, see $(PNR_DIR)/timing.log"
	$(PYTHON) scripts/pnr_report $(PNR_DIR) $(SYNTH_TOP) | tee $(PNR_DIR)/summary.txt

# WHOLE-DESIGN TIMING
# Every unit under clw_ifu is mapped alone into a folder named by a hash of
# its sources and the synthesis setup (syn/config.mk above its floorplan
# section), so an unchanged unit is not mapped again. clw_ifu is mapped with the units as black boxes, and OpenSTA then
# times all the netlists together under syn/constraints.sdc. The units are
# listed longest first, so a parallel make keeps its slots busy.
STA_UNITS := clw_uopc clw_uopq clw_uopc_writer clw_icache clw_bp clw_ftq clw_decode clw_predecode \
  clw_itlb clw_ras clw_recover
STA_DIR := $(BUILD)/sta
# A failed step names the folder <unit>-failed, which the netlist rule refuses.
STA_HASH = $(shell set -o pipefail; { mkdir -p $(STA_DIR) && cd rtl && $(SLANG) -q --top $(1) -F clw_ifu.f \
  --depfile-trim --Mmodule $(abspath $(STA_DIR))/$(1).dep && sed '/^\# FLOORPLAN/,$$d' ../syn/config.mk | \
  cat $$(< $(abspath $(STA_DIR))/$(1).dep) - ../syn/$(if $(filter $(TOP),$(1)),constraints,unit).sdc | \
  sha1sum | cut -c1-10; } 2>/dev/null || echo failed)
ifneq ($(filter sta,$(MAKECMDGOALS)),)
STA_NETLISTS := $(foreach unit,$(TOP) $(STA_UNITS),$(STA_DIR)/$(unit)-$(call STA_HASH,$(unit))/netlist.v)
endif
STA_UNIT = $(firstword $(subst -, ,$*))
STA_RESULTS = $(@D)/results/asap7/$(STA_UNIT)/base

# OpenSTA reads no parameter list on an instance, so the lists that Yosys
# writes on the black boxes are stripped.
$(STA_DIR)/%/netlist.v:
	@case "$*" in *-failed) echo "error: the source hash of $(STA_UNIT) could not be made"; exit 1;; esac
	nice -n 5 $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) \
	  WORK_HOME=$(abspath $(@D)) $(abspath $(STA_RESULTS))/1_2_yosys.v \
	  $(if $(filter $(TOP),$(STA_UNIT)),SYNTH_BLACKBOXES="$(STA_UNITS)" SYNTH_HIERARCHICAL=0,CLW_UNIT=$(STA_UNIT))
	cp $(@D)/reports/asap7/$(STA_UNIT)/base/synth_stat.txt $(@D)/stat.txt
	perl -0pe 's/ #\(\n(\s+\.\w+\([^()]*\),?\n)+\s+\)//g' $(STA_RESULTS)/1_2_yosys.v > $@

sta: tools
	@test -f "$(FLOW_HOME)/Makefile" || { echo "error: FLOW_HOME does not name the OpenROAD flow"; exit 1; }
	$(MAKE) --no-print-directory $(STA_NETLISTS)
	rm -f $(STA_DIR)/timing.txt
	STA_NETLISTS="$(abspath $(STA_NETLISTS))" STA_PATHS=2000 STA_REPORT=$(abspath $(STA_DIR))/timing.txt \
	  STA_WORST_PATHS=$(abspath $(STA_DIR))/worst_paths.txt nice -n 5 $(MAKE) --no-print-directory \
	  -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(STA_DIR))/run \
	  OPENROAD_EXE=$$(command -v sta) NUM_CORES=2 RUN_SCRIPT=$(abspath syn/sta.tcl) RUN_LOG_NAME_STEM=sta run
	$(PYTHON) scripts/sta_report $(STA_DIR)/timing.txt $(dir $(STA_NETLISTS)) | tee $(STA_DIR)/summary.txt

# NETLIST SIMULATION
# Icarus runs clw_ifu on the netlists of make sta with the platform's cell
# models and the macro models. The whole design does not fit in memory at
# once, so each group of NETLIST_GROUPS is one run with those units as
# netlists and every other unit as RTL. Icarus does not read the RTL
# sources, so Yosys writes each unit out as Verilog after proc. A netlist
# missing for the current sources stops the target, and make sta writes it.
IVERILOG ?= iverilog
VVP ?= vvp
NETLIST_DIR := $(BUILD)/netlist
NETLIST_GROUPS ?= clw_uopc clw_icache,clw_itlb,clw_recover,clw_uopq clw_bp,clw_ras,clw_predecode \
  clw_ftq,clw_decode,clw_uopc_writer
NETLIST_RUN ?= loops_short
NETLIST_BENCH := dv/netlist/tb_netlist.sv
NETLIST_CELLS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v))
NETLIST_MACROS := $(sort $(wildcard $(RTL)/fakeram7_*.sv $(RTL)/fakeregfile_*.sv))
ifneq ($(filter netlist_%,$(MAKECMDGOALS)),)
NETLIST_NAMES := $(foreach unit,$(TOP) $(STA_UNITS),$(unit)-$(call STA_HASH,$(unit)))
endif
NETLIST_RTL = $(patsubst %,$(NETLIST_DIR)/rtl/%.v,$(filter-out $(TOP)-%,$(NETLIST_NAMES)))
NETLIST_RECORD := $(NETLIST_DIR)/test/$(NETLIST_RUN).ports
# The don't-care branches that proc leaves as X constants are folded or set
# to zero, as synthesis would, so that they do not show up as unknown outputs.
NETLIST_RTL_SCRIPT = read_slang -F $(RTL_F) --top $(STA_UNIT); hierarchy -top $(STA_UNIT); \
  proc; flatten; memory_collect; bwmuxmap; opt_expr -mux_undef; setundef -zero; opt_clean; \
  write_verilog -noattr $@.tmp

$(NETLIST_DIR)/rtl/%.v:
	@case "$*" in *-failed) echo "error: the source hash of $(STA_UNIT) could not be made"; exit 1;; esac
	@mkdir -p $(@D)
	$(YOSYS) -q -l $(@:.v=.log) -p '$(NETLIST_RTL_SCRIPT)'
	mv $@.tmp $@

# $(call netlist_runs,NAME,PLUSARGS) runs the bench once for each group,
# with outputs in $(NETLIST_DIR)/NAME, and prints each run's result. A
# group's simulation is built once and kept for the other target, because
# the build takes longer than the run.
define netlist_runs
@for name in $(NETLIST_NAMES); do \
  case "$$name" in *-failed) echo "error: the source hash of $${name%%-*} could not be made"; exit 1;; esac; \
done
@for group in $(NETLIST_GROUPS); do \
  for name in $(NETLIST_NAMES); do \
    unit=$${name%-*}; \
    if [ $$unit = $(TOP) ] || [[ ",$$group," == *",$$unit,"* ]]; then \
      test -f $(STA_DIR)/$$name/netlist.v || \
        { echo "error: no netlist of $$unit for these sources in $(STA_DIR), make sta writes it"; exit 1; }; \
    fi; \
  done; \
done
@mkdir -p $(NETLIST_DIR)/$(1)
@status=0; \
for group in $(NETLIST_GROUPS); do \
  sources="$(NETLIST_CELLS) $(NETLIST_MACROS)"; \
  for name in $(NETLIST_NAMES); do \
    unit=$${name%-*}; \
    if [ $$unit = $(TOP) ] || [[ ",$$group," == *",$$unit,"* ]]; then sources="$$sources $(STA_DIR)/$$name/netlist.v"; \
    else sources="$$sources $(NETLIST_DIR)/rtl/$$name.v"; fi; \
  done; \
  sim=$(NETLIST_DIR)/$${group//,/+}.vvp; \
  run=$(NETLIST_DIR)/$(1)/$${group//,/+}; \
  echo "$(1): netlists of $$group, other units as RTL"; \
  start=$$(date +%s); \
  if [ ! -f $$sim ] || [ -n "$$(find -L $$sources $(NETLIST_BENCH) -newer $$sim)" ]; then \
    rm -f $$sim; \
    nice -n 10 $(IVERILOG) -g2012 -o $$sim.tmp -s tb_netlist $$sources $(NETLIST_BENCH) > $$sim.log 2>&1 || \
      { grep -v 'sorry: ifnone' $$sim.log | tail -20; echo "FAIL $(1) $$group: build"; status=1; continue; }; \
    mv $$sim.tmp $$sim; \
  fi; \
  built=$$(date +%s); \
  nice -n 10 $(VVP) -n $$sim $(2) > $$run.log 2>&1 || status=1; \
  grep -E '^(PASS|FAIL|cycle |first )' $$run.log | head -12 || true; \
  grep -q '^PASS' $$run.log || { echo "FAIL $(1) $$group: see $$run.log"; status=1; }; \
  echo "build $$((built - start)) s, run $$(($$(date +%s) - built)) s"; \
done; \
exit $$status
endef

# The run is recorded on the RTL under the harness, which checks it against
# the reference model, and then replayed on each group.
$(NETLIST_RECORD): $(HARNESS_BIN) $(HARNESS_LIST)
	@mkdir -p $(@D)
	@line=$$(awk -v name=$(NETLIST_RUN) '$$1 == name' $(HARNESS_LIST)); \
	test -n "$$line" || { echo "error: $(NETLIST_RUN) is not in $(HARNESS_LIST)"; exit 1; }; \
	set -- $$line; name=$$1 program=$$2 seed=$$3; shift 3; \
	$(MAKE) --no-print-directory sw/$$program.elf sw/$$program.commits > /dev/null; \
	$(HARNESS_BIN) --name $$name --elf sw/$$program.elf --commits sw/$$program.commits --seed $$seed "$$@" \
	  --port-log $@.tmp > $(@D)/$(NETLIST_RUN).rtl.log 2>&1 || { tail -5 $(@D)/$(NETLIST_RUN).rtl.log; exit 1; }
	@grep '^PASS' $(@D)/$(NETLIST_RUN).rtl.log
	@mv $@.tmp $@

netlist_test: tools $(NETLIST_RTL) $(NETLIST_RECORD)
	$(call netlist_runs,test,+log=$(NETLIST_RECORD))

netlist_reset: tools $(NETLIST_RTL)
	$(call netlist_runs,reset,)

clean:
	rm -rf $(BUILD)
