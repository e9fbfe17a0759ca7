SW_CC ?= riscv64-unknown-elf-gcc
SW_NM ?= riscv64-unknown-elf-nm
SW_OBJDUMP ?= riscv64-unknown-elf-objdump
SW_SPIKE ?= $(shell python3 -c "import riscv, os; print(os.path.dirname(riscv.__file__))")/data/bin/spike

SW_ISA := rv64gc_zba_zbb_zbs
SW_CFLAGS := -march=$(SW_ISA) -mabi=lp64d -mcmodel=medany -mno-relax -O2 -Wall -Werror \
	-ffreestanding -fno-builtin -fno-pic -nostdlib -nostartfiles -static -Isw
SW_LDFLAGS := -T sw/link.ld -Wl,--no-relax -Wl,--no-warn-rwx-segments

# 256 MiB of RAM at 0x80000000, the memory the harness models
SW_SPIKE_FLAGS := -l --log-commits --isa=$(SW_ISA) -m0x80000000:0x10000000

SW_PROGRAMS := loops loops_short ubtb16 ubtb32 ubtb40 rvc_loop calls indirect rvc smc \
	sv39 sv48 page_fault noncanonical illegal fusion fusion_carry uop3k uop3k_alternate uop3k_alternate_1 uop3k_alternate_2 uop3k_alternate_3 straight loop_exit amo \
	sort search interp runs tree itlb_sweep isa correlate trips dispatch bias \
	uopc_straddle uopc_loop_exit uopc_smc uopc_satp uopc_redirect uopc_evict uopc_ends prefetch_smc footprint \
	uopc_set_churn uopc_evict_hot uopc_redirect_set uopc_smc_hot uopc_priv uopc_fall_churn \
	uopc_two_transfers uopc_three_transfers restart_straddle uopc_fused_entry fusion_window_end restart_beside_fill uopc_inclusion \
	restart_alias_lower restart_alias_upper restart_override uopc_exception_illegal uopc_exception_access \
	uopc_exception_page uopc_kill_evict uopc_kill_smc uopc_skip_entry \
	taken3 taken4 taken5 taken6 taken_single taken5_fence_i trip9 trip10 trip_nested

# Generated programs of the run list, see sw/fuzz.mk
SW_FUZZ_SEEDS := 12 21 29 32 37 68 119 99 240 279 294 322 455 494 503 1047 1255 1311 1897 64 227 229 235 270 394 534 609 729 784 1006 1051 1197 1221 1431 1895 2022 2075 2081 2425 2461 2239 3245
SW_PROGRAMS += $(SW_FUZZ_SEEDS:%=fuzz_%)
SW_FUZZ_UOPC_SEEDS := 7 260 279
SW_PROGRAMS += $(SW_FUZZ_UOPC_SEEDS:%=fuzz_uopc_%)

SW_START := sw/start.S
SW_VM := sw/runner.S sw/vm_pages.S sw/pagetable.c

# SOURCES AND DEFINES
sw/loops.elf sw/loops_short.elf sw/ubtb16.elf sw/ubtb32.elf sw/ubtb40.elf: sw/loops.S
sw/loops.elf: SW_DEFINES := -DBLOCKS=8 -DSTRIDE=3 -DITERATIONS=14000
sw/loops_short.elf: SW_DEFINES := -DBLOCKS=8 -DSTRIDE=3 -DITERATIONS=300
sw/ubtb16.elf: SW_DEFINES := -DBLOCKS=16 -DSTRIDE=5 -DITERATIONS=1500
sw/ubtb32.elf: SW_DEFINES := -DBLOCKS=32 -DSTRIDE=7 -DITERATIONS=750
sw/ubtb40.elf: SW_DEFINES := -DBLOCKS=40 -DSTRIDE=7 -DITERATIONS=600
sw/taken3.elf sw/taken4.elf sw/taken5.elf sw/taken6.elf sw/taken_single.elf sw/taken5_fence_i.elf: sw/taken.S
sw/taken3.elf: SW_DEFINES := -DBLOCKS=16 -DSTRIDE=5 -DSIZE=3 -DITERATIONS=16700
sw/taken4.elf: SW_DEFINES := -DBLOCKS=16 -DSTRIDE=5 -DSIZE=4 -DITERATIONS=12500
sw/taken5.elf: SW_DEFINES := -DBLOCKS=16 -DSTRIDE=5 -DSIZE=5 -DITERATIONS=10000
sw/taken6.elf: SW_DEFINES := -DBLOCKS=16 -DSTRIDE=5 -DSIZE=6 -DITERATIONS=8400
sw/taken_single.elf: SW_DEFINES := -DBLOCKS=1 -DSTRIDE=1 -DSIZE=5 -DITERATIONS=160000
sw/taken5_fence_i.elf: SW_DEFINES := -DBLOCKS=16 -DSTRIDE=5 -DSIZE=5 -DITERATIONS=10000 -DWARMUP=100
sw/trip9.elf sw/trip10.elf sw/trip_nested.elf: sw/trip.S
sw/trip9.elf: SW_DEFINES := -DTRIPS=9
sw/trip10.elf: SW_DEFINES := -DTRIPS=10
sw/trip_nested.elf: SW_DEFINES := -DTRIPS=9 -DOUTER=10 -DPASSES=1000
sw/rvc_loop.elf: sw/rvc_loop.S
sw/calls.elf: sw/calls.S
sw/indirect.elf: sw/indirect.S
sw/rvc.elf: sw/rvc.S
sw/smc.elf: sw/smc.S
sw/sv39.elf sw/sv48.elf: sw/sv.S $(SW_VM)
sw/sv39.elf: SW_DEFINES := -DLEVELS=3
sw/sv48.elf: SW_DEFINES := -DLEVELS=4
sw/page_fault.elf: sw/page_fault.S $(SW_VM)
sw/noncanonical.elf: sw/noncanonical.S $(SW_VM)
sw/itlb_sweep.elf: sw/itlb_sweep.S sw/runner.S
sw/illegal.elf: sw/illegal.S
sw/fusion.elf: sw/fusion.S
sw/fusion_carry.elf: sw/fusion_carry.S
sw/uop3k.elf: sw/uop3k.S
sw/uop3k_alternate.elf: sw/uop3k_alternate.S
sw/uop3k_alternate_1.elf: sw/uop3k_alternate_1.S
sw/uop3k_alternate_2.elf: sw/uop3k_alternate_2.S
sw/uop3k_alternate_3.elf: sw/uop3k_alternate_3.S
sw/straight.elf: sw/straight.S
sw/loop_exit.elf: sw/loop_exit.S
sw/amo.elf: sw/amo.S
sw/isa.elf: sw/isa.S
sw/sort.elf: sw/sort.c sw/random.h
sw/search.elf: sw/search.c sw/random.h
sw/interp.elf: sw/interp.c sw/random.h
sw/runs.elf: sw/runs.c sw/random.h
sw/tree.elf: sw/tree.c sw/random.h
sw/correlate.elf: sw/correlate.S
sw/trips.elf: sw/trips.S
sw/dispatch.elf: sw/dispatch.c sw/random.h
sw/bias.elf: sw/bias.S
sw/uopc_straddle.elf: sw/uopc_straddle.S
sw/uopc_loop_exit.elf: sw/uopc_loop_exit.S
sw/uopc_smc.elf: sw/uopc_smc.S
sw/uopc_satp.elf: sw/uopc_satp.S $(SW_VM)
sw/uopc_satp.elf: SW_DEFINES := -DLEVELS=3
sw/uopc_redirect.elf: sw/uopc_redirect.S
sw/uopc_ends.elf: sw/uopc_ends.S
sw/uopc_evict.elf: sw/uopc_evict.S
sw/prefetch_smc.elf: sw/prefetch_smc.S
sw/footprint.elf: sw/footprint.S
sw/uopc_set_churn.elf: sw/uopc_set_churn.S
sw/uopc_evict_hot.elf: sw/uopc_evict_hot.S
sw/uopc_redirect_set.elf: sw/uopc_redirect_set.S
sw/uopc_smc_hot.elf: sw/uopc_smc_hot.S
sw/uopc_priv.elf: sw/uopc_priv.S
sw/uopc_fall_churn.elf: sw/uopc_fall_churn.S
sw/uopc_two_transfers.elf sw/uopc_three_transfers.elf: sw/uopc_transfers.S
sw/uopc_two_transfers.elf: SW_DEFINES := -DOTHERS=2
sw/uopc_three_transfers.elf: SW_DEFINES := -DOTHERS=3
sw/restart_straddle.elf: sw/restart_straddle.S
sw/uopc_fused_entry.elf: sw/uopc_fused_entry.S
sw/fusion_window_end.elf: sw/fusion_window_end.S
sw/restart_beside_fill.elf: sw/restart_beside_fill.S
sw/uopc_inclusion.elf: sw/uopc_inclusion.S
sw/restart_alias_lower.elf sw/restart_alias_upper.elf: sw/restart_alias.S
sw/restart_alias_lower.elf: SW_DEFINES := -DHALF=0
sw/restart_alias_upper.elf: SW_DEFINES := -DHALF=1
sw/uopc_exception_illegal.elf sw/uopc_exception_access.elf sw/uopc_exception_page.elf: sw/uopc_exception.S
sw/uopc_exception_illegal.elf: SW_DEFINES := -DILLEGAL
sw/uopc_exception_page.elf: SW_DEFINES := -DPAGE
sw/restart_override.elf: sw/restart_override.S
sw/uopc_kill_evict.elf: sw/uopc_kill_evict.S
sw/uopc_kill_smc.elf: sw/uopc_kill_smc.S
sw/uopc_skip_entry.elf: sw/uopc_skip_entry.S

.PHONY: programs
programs: $(foreach p,$(SW_PROGRAMS),sw/$(p).elf sw/$(p).commits)
	@echo "PASS programs ($(words $(SW_PROGRAMS)) traces reach tohost)"

# $(call sw_link,ELF,SOURCES) links a program and writes its disassembly beside it.
define sw_link
$(SW_CC) $(SW_CFLAGS) $(SW_DEFINES) $(SW_LDFLAGS) -o $(1) $(SW_START) $(filter-out $(SW_START),$(2))
$(SW_OBJDUMP) -d $(1) > $(basename $(1)).dump
endef

# $(call sw_trace,ELF,COMMITS) runs Spike. Its exit code travels on the last
# line, so commits.awk can fail the trace.
define sw_trace
@command -v dtc > /dev/null || { echo "error: Spike needs dtc (Debian package device-tree-compiler)"; exit 1; }
{ rc=0; timeout 300 $(SW_SPIKE) $(SW_SPIKE_FLAGS) $(1) 2>&1 >/dev/null || rc=$$?; echo "spike-exit $$rc"; } | \
  awk -v entry=0x$$($(SW_NM) $(1) | awk '$$3 == "_start" { print $$1 }') \
      -v tohost=0x$$($(SW_NM) $(1) | awk '$$3 == "tohost" { print $$1 }') \
      -f sw/commits.awk > $(2) || { rm -f $(2); exit 1; }
endef

sw/%.elf: $(SW_START) sw/common.h sw/link.ld sw/sw.mk
	$(call sw_link,$@,$(filter %.S %.c,$^))

sw/%.commits: sw/%.elf sw/commits.awk
	$(call sw_trace,$<,$@)
