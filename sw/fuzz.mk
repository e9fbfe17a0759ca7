FUZZ_DIR := $(BUILD)/fuzz
FUZZ_FIRST ?= 1
FUZZ_COUNT ?= 20
FUZZ_SEEDS ?= $(shell seq $(FUZZ_FIRST) $$(($(FUZZ_FIRST) + $(FUZZ_COUNT) - 1)))
FUZZ_SETS ?= plain backpressure slow_l2 interrupts
FUZZ_TIMEOUT ?= 600
# FUZZ_PROFILE=uopc writes the micro-op cache programs, named fuzz_uopc_N.
FUZZ_PROFILE ?=
FUZZ_STEM := fuzz$(if $(FUZZ_PROFILE),_$(FUZZ_PROFILE))

# HARNESS OPTION SETS
FUZZ_OPTIONS_plain :=
FUZZ_OPTIONS_backpressure := --rename-backpressure --retire-random --axi-random --axi-interleave \
  --axi-latency 2:40 --tlb-random --tlb-latency 2:30
FUZZ_OPTIONS_slow_l2 := --axi-latency 40:120 --tlb-latency 20:60
FUZZ_OPTIONS_interrupts := --interrupts 40 --execute-delay 1:12
FUZZ_OPTIONS_wrong_path := --wrong-path-resolve --execute-delay 1:20 --rename-backpressure

.PHONY: fuzz
.PRECIOUS: $(FUZZ_DIR)/fuzz_%.S $(FUZZ_DIR)/fuzz_%.elf $(FUZZ_DIR)/fuzz_uopc_%.S

# GENERATED PROGRAMS
# Every program links the paging runner, which only the programs with a
# kernel phase call.
$(FUZZ_DIR)/fuzz_%.S: sw/fuzz.py
	@mkdir -p $(FUZZ_DIR)
	$(PYTHON) sw/fuzz.py --seed $* --output $@

$(FUZZ_DIR)/fuzz_uopc_%.S: sw/fuzz.py
	@mkdir -p $(FUZZ_DIR)
	$(PYTHON) sw/fuzz.py --profile uopc --seed $* --output $@

$(FUZZ_DIR)/fuzz_%.elf: $(FUZZ_DIR)/fuzz_%.S $(SW_START) sw/common.h sw/link.ld sw/sw.mk $(SW_VM)
	$(call sw_link,$@,$(filter %.S %.c,$^))

$(FUZZ_DIR)/fuzz_%.commits: $(FUZZ_DIR)/fuzz_%.elf sw/commits.awk
	$(call sw_trace,$<,$@)

# Seeds on the run list are copied into sw/, where the run list finds them.
# The rule is static, because make would otherwise link sw/fuzz_N.elf from
# sw/start.S alone by the general rule of sw.mk.
$(SW_FUZZ_SEEDS:%=sw/fuzz_%.elf): sw/fuzz_%.elf: $(FUZZ_DIR)/fuzz_%.elf
	cp $< $@
	cp $(FUZZ_DIR)/fuzz_$*.dump sw/fuzz_$*.dump

$(SW_FUZZ_UOPC_SEEDS:%=sw/fuzz_uopc_%.elf): sw/fuzz_uopc_%.elf: $(FUZZ_DIR)/fuzz_uopc_%.elf
	cp $< $@
	cp $(FUZZ_DIR)/fuzz_uopc_$*.dump sw/fuzz_uopc_$*.dump

# SEED RUNS
# A seed passes when its program builds and every option set passes.
fuzz: $(HARNESS_BIN)
	@rm -rf $(FUZZ_DIR)/runs
	@mkdir -p $(FUZZ_DIR)/runs
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(FUZZ_SEEDS:%=$(FUZZ_DIR)/$(FUZZ_STEM)_%.commits) \
	  > $(FUZZ_DIR)/programs.log 2>&1 || true
	@printf '%s\n' $(foreach seed,$(FUZZ_SEEDS),$(foreach set,$(FUZZ_SETS),"$(seed) $(set) $(FUZZ_OPTIONS_$(set))")) | \
	  xargs -d '\n' -P $(HARNESS_JOBS) -n 1 sh -c 'set -- $$0; seed=$$1 set=$$2; shift 2; \
	    name=$(FUZZ_STEM)_$${seed}_$$set; program=$(FUZZ_DIR)/$(FUZZ_STEM)_$$seed; \
	    [ -f $$program.commits ] || exit 0; \
	    timeout $(FUZZ_TIMEOUT) $(HARNESS_BIN) --name $$name --elf $$program.elf --commits $$program.commits \
	      --seed $$seed "$$@" < /dev/null > $(FUZZ_DIR)/runs/$$name.log 2>&1; \
	    echo $$? > $(FUZZ_DIR)/runs/$$name.rc' || true
	@failed=0; \
	for seed in $(FUZZ_SEEDS); do \
	  if [ ! -f $(FUZZ_DIR)/$(FUZZ_STEM)_$$seed.commits ]; then \
	    echo "FAIL $(FUZZ_STEM)_$$seed: the program or its trace did not build, see $(FUZZ_DIR)/programs.log"; \
	    failed=1; continue; \
	  fi; \
	  bad=""; \
	  for set in $(FUZZ_SETS); do \
	    rc=$$(cat $(FUZZ_DIR)/runs/$(FUZZ_STEM)_$${seed}_$$set.rc 2>/dev/null || echo none); \
	    [ "$$rc" = 0 ] || bad="$$bad $$set"; \
	  done; \
	  if [ -z "$$bad" ]; then echo "PASS $(FUZZ_STEM)_$$seed"; \
	  else echo "FAIL $(FUZZ_STEM)_$$seed:$$bad, see $(FUZZ_DIR)/runs/$(FUZZ_STEM)_$${seed}_SET.log"; failed=1; fi; \
	done; \
	exit $$failed
