# Clewiston-IFU

Clewiston-IFU is the instruction front end of an 8-wide out-of-order RV64GC
core. It predicts one 32-byte fetch block a cycle, queues the blocks in a
48-entry fetch target queue, and fetches, predecodes and decodes them into the
core's own micro-ops, which it hands to rename on eight lanes. It is written in
SystemVerilog, with a C++ Verilator harness and a C++ transaction-level
reference model.

```
                 resolve x2, retire x8, flush
                              |
             +----------------v-----------------+
             |  clw_recover        clw_ras       |
             +----+------------------------^----+
                  | restart                | push/pop
   +--------------v-------------------+    |
   | clw_bp  s0: clw_npc (uBTB)       |----+
   |         s1: clw_btb, clw_tage,   |
   |             clw_sc, clw_loop,    |
   |             clw_ittage           |
   |         s2: block, override      |
   +--------------+-------------------+
                  | one block a cycle
           +------v------+   update, commit
           |   clw_ftq   |----------------> predictor training
           +--+-------+--+
   prefetch   |       | fetch pointer
   pointer    |  +----v-----------+
              |  |    clw_uopc    |--------- hit blocks ---------+
              |  +----+-----------+                              |
              |       | miss                                     |
           +--v-------v------------------+   AXI4 read, L2 TLB   |
           | clw_icache f0/f1, clw_itlb  |<------------> L2      |
           | fill and prefetch buffers   |                       |
           +----------+------------------+                       |
                      | 32-byte window                           |
               +------v--------+                                 |
               | clw_predecode |--- early redirect               |
               +------+--------+                                 |
               +------v--------+       decode path     +---------v--------+
               | clw_decode x6 |---------------------->| clw_uopc_writer  |
               +---------------+                       +---------+--------+
                                                                 | 8 lanes, FTQ order
                                                       +---------v--------+
                                                       |    clw_uopq      |==> rename
                                                       +------------------+
```

## Release 1.1

Release 1.0 has every unit of the plan built, integrated and tested at the
top level. Since then the line write of the micro-op cache runs in stages
that each start at flops, a micro-op cache line serves a taken end at every
control transfer it holds, every block that ends is offered to the fill
queue, a restart at a 32-bit instruction in the last halfword of a window
completes from the I-cache's next halfword, unit layout times the ports
against the unit's own clock insertion delay, and the synthesized netlist
is simulated in groups of units. Nothing is delivered after an exception
micro-op until a flush or an older mispredict, the last line of a whole
window copy removes the lines of later starts that can enter it, and a
restart block that ends at halfword 15 of an upper window takes the next
line's first halfword with it. `make test` holds every decoder restart to
12 cycles unless a line or page that it needs is missing, and counts a
listed failing run as known only when it fails with the error its row
names. `make sta` times the release of `rst_n` and every performance
output. For the later work, two taken branches a
cycle is specified and reviewed, and its first steps are built with the
predictor still allocating one block a cycle: the FTQ takes allocation
pairs, two s2 records and update pairs and commits up to two blocks a
cycle, the return stack takes two s2 ops, the loop predictor carries two
blocks in every stage, the micro-BTB is searched twice a cycle, and the BTB
and indirect tables are held twice. The figures below are what the make
targets measured. Release 1.1 is not reached:

- Timing at 2.6 ns is missed. The last `make sta` gives -240.3 ps at the
  slow corner and +583.5 ps at the fast corner. Three paths fail: the FTQ
  update take into the FTQ payload macro (-240.3 ps), which came with the
  FTQ banks and update pairs, the overlay write of `clw_loop` (-235.0 ps),
  and the kill from `resolve` through the micro-op cache's hit stage and
  the writer's cache run to `perf_uopc_hit` (-198.0 ps, and -101.2 ps at
  the look-ahead's registers). The release of
  `rst_n` meets recovery by 1,827 ps and misses removal at the slow corner
  by 2.8 ps at 67 flops with an asynchronous set. Other hold paths pass at
  both corners before layout.
- The block is laid out unit by unit (`make pnr UNIT=`). `clw_rvc_expand`,
  `clw_decoder`, `clw_recover`, `clw_ram_1p` and `clw_ram_1r1w` route and
  pass. With the port clock, `clw_ittage` routes with no DRC violation and
  positive setup at both corners, and fails hold at the fast corner by
  40.6 ps at its output ports, because its virtual clock keeps one latency
  at both corners. `clw_icache_fill` routes the same way (setup +1,256.2 ps
  at the slow corner, hold -24.7 ps at the fast corner on five output
  ports). `clw_btb` passes its clock tree and global route, and its
  detailed route did not finish here. `clw_itlb` has its port clock
  latency, and every other unit still needs a run to its clock tree to
  give its own. The largest units
  (`clw_uopc`, `clw_uopq`, `clw_bp`, `clw_icache`) and the whole of
  `clw_ifu` will not route in 23 GB.
- The netlist checks run on groups of unit netlists beside the RTL of the
  other units, because the whole netlist does not fit Icarus here. On the
  netlists of the staged line write, the groups of `clw_bp`, `clw_ras`
  and `clw_predecode` and of `clw_ftq`, `clw_decode` and
  `clw_uopc_writer` leave reset with every control output known
  (`make netlist_reset`), and the first passes `amo` of the run list
  (`make netlist_test NETLIST_RUN=amo`). The first group leaves reset the
  same way on the netlists of the last `make sta`. The others have not
  run on them. The group of `clw_icache`,
  `clw_itlb`, `clw_recover` and `clw_uopq` left reset the same way on the
  netlists before the staged write. The `clw_uopc` group, which needs
  about 9 GB in Icarus, has not run.
- Two taken branches a cycle is not built past its first steps. The
  predictor allocates one block a cycle, so `taken5` gives 4.98 micro-ops
  a cycle against the feature's 7.2.
- Counted per lookup, `uop3k` stays at 86.52%. The decoders give 6
  micro-ops a cycle from the first to the last micro-op, but 5.91 and 5.96
  over whole decoder testbench runs. Restarts through the decoders meet 12
  cycles, often exactly, and a restart block that ends at halfword 15 of
  an upper window always takes 12, so they have no margin.
- Coverage meets its threshold but runs outside CI, because with it
  `.ci/run` would pass the half hour that CI aims at. It has not been run
  since release 1.0.

Each of these, and every deviation and weakness found so far, is a row of
[Known issues](doc/known_issues.rst) with its reason.

## Features

Built and running at the top level:

- Three-stage block predictor with a 32-entry micro-BTB for zero-bubble taken
  blocks, a 4,096-entry 4-way block BTB with two branch slots per block, an
  8K-entry bimodal base table and ten tagged TAGE tables of 2K entries over
  histories of 5 to 640 bits, with 1,024-bit taken-only global history,
  16-bit path history and folded histories.
- 32-entry return stack with a committed copy and exact repair from per-block
  checkpoints.
- 48-entry FTQ with allocation at s0, commit of up to two blocks a cycle
  from the retire lanes, predictor training once per block in commit order,
  and a prefetch pointer that runs ahead of fetch.
- Recovery from two resolution ports, early redirects from predecode and every
  flush kind (exception, interrupt, privilege change, fence.i, sfence.vma,
  satp write).
- 48-entry fully associative ITLB for Sv39 and Sv48 with four page sizes,
  ASIDs and an L2 TLB port.
- 32 KiB 8-way VIPT I-cache with four fill buffers and two prefetch buffers
  on a 128-bit AXI4 read port. Prefetch probes use their own tag copy and
  ITLB port and never walk or fault.
- Predecode with RVC expansion and blocks and pages crossed by 32-bit
  instructions, six RV64GC decoders with Zba, Zbb and Zbs, AMO cracking and
  lui+addi and auipc+jalr fusion.
- 4,096-micro-op cache (64 sets, 8 ways, 8 micro-ops a line) in front of the
  I-cache, filled from the decoders, inclusive of the I-cache, with a queue
  writer that packs 8 lanes across blocks in FTQ order.
- 64-entry micro-op queue feeding eight rename lanes.
- Statistical corrector after TAGE, with two bias tables, four global and
  three local GEHL tables, a 256-entry local history table and 16 adaptive
  threshold buckets.
- 64-entry loop predictor whose confident entries override the direction,
  with the iterations of loops in flight kept in a small overlay that is
  checkpointed per block and rebuilt on every redirect.
- Indirect predictor of four tables of 512 targets, indexed by global and
  path history, for indirect jumps and calls.

What is missed or still weak is listed in [Known issues](doc/known_issues.rst).

## Build and test

```
make test        # every self-checking test, closing with "N passed, N failed"
make lint        # Verilator -Wall and slang
make elab        # Yosys: no latch, loop, undriven or multiply driven net
make formal      # SymbiYosys proofs at reduced sizes, with their Verilator runs
make mutants     # planted faults against their tests
```

`.ci/run` installs what the flow needs and runs lint, elab, the proofs, the
mutants of units whose tests pass, and `make test`. One program through the front end:

```
make programs harness
build/clw_harness --elf sw/loops.elf --commits sw/loops.commits --seed 7
build/clw_harness --model-only --elf sw/loops.elf --commits sw/loops.commits
```

The programs are built with `gcc-riscv64-unknown-elf` from Debian. Their
commit traces come from Spike, which is taken from the PyPI package `spike`
(the simulator binary ships inside the package). Spike also needs `dtc` from
Debian's `device-tree-compiler`.

Documents: [interface](doc/interface.rst),
[microarchitecture](doc/microarchitecture.rst),
[prediction](doc/prediction.rst), [decode](doc/decode.rst),
[verification](doc/verification.rst), [design review](doc/design_review.rst),
[flow](doc/flow.rst).

## Measured results

Figures from the `make test_top` of one `.ci/run` on this tree, each naming
the run of the top-level list that measured it (`build/tests/test_top.log`
holds every run's figures under `make test`). Targets are those of the requirements.

| figure | target | measured | run |
| --- | --- | --- | --- |
| micro-ops per cycle, loop kernel, rename always ready | 7.2 | 7.98 | `loops` |
| micro-ops per cycle, loops of 16, 32 and 40 taken blocks | 7.2 | 7.84, 7.77, 5.39 (40 reported only) | `ubtb16`, `ubtb32`, `ubtb40` |
| micro-ops per cycle, 16 taken blocks of 5 micro-ops, two taken branches a cycle | 7.2 | 4.99 at 0.997 blocks a cycle, missed (not built) | `taken5` |
| micro-ops per cycle, 16 taken blocks of 3, 4 and 6 micro-ops, one block, 5 micro-ops after fence.i | reported | 3.00, 3.99, 5.98, 4.99, 4.98 | `taken3`, `taken4`, `taken6`, `taken_single`, `taken5_fence_i` |
| micro-ops per cycle, RVC loop of 9 to 12 micro-ops a block | 7.2 | 7.90 | `rvc_loop` |
| micro-ops per cycle from the decoders, straight-line code | 6 | 5.91 (32-bit) and 5.96 (RVC), missed | decoder testbench |
| conditional MPKI over the program suite against the model | within 3% | 3.748 against 3.667 (+2.2%) | `top_target_mpki` |
| redirect to first correct-path micro-op, decoders, I-cache hit, rename always ready | 12 cycles | worst 12 (44,538 restarts) | every run of the top-level list |
| redirect to first correct-path micro-op, micro-op cache hit, rename always ready | 8 cycles | worst 7 | every run with rename always ready |
| micro-op cache hit rate, 3,000 micro-op RVC kernel, retired micro-ops | 90% | 92.25% (86.52% per lookup) | `uop3k_uopc_hit_rate` |
| micro-op cache hit rate, `sort` kernel, retired micro-ops | 90% | 99.57% (98.39% per lookup) | `sort_uopc_hit_rate` |
| micro-op cache hit rate, 2,994 micro-op kernel with branches alternating by pass, 25 passes, retired micro-ops | 90% | 95.11% (85.90% per lookup) | `uop3k_alternate_uopc_hit_rate` |
| micro-op cache hit rate, three more such kernels, 30 passes, retired micro-ops | 90% | 95.28%, 93.44%, 96.19% | `uop3k_alternate_1_uopc_hit_rate` to `_3` |
| worst setup slack at 2.6 ns, whole design, slow corner | 0 ps | -240.3 ps, missed | `make sta` |
| worst setup slack at 2.6 ns, `clw_uopc` alone | 0 ps | +198.4 ps | `make synth UNIT=clw_uopc` |
| worst hold slack, whole design, fast corner, before layout | 0 ps | +7.3 ps | `make sta` |
| worst hold slack, whole design, slow corner, before layout | 0 ps | -2.8 ps, missed (removal of `rst_n`) | `make sta` |

The suite of `top_target_mpki` is every run with default traffic, so it now
includes the loop kernels of two taken branches a cycle, whose conditional
branches the predictor and the model both predict almost always, and its
MPKI fell from 8.453 (model 8.236) to 3.748. The hit rate of record is the share of retired micro-ops that came from the
micro-op cache (Verification, Figures). The renamer is fed by micro-ops, so
blocks looked up and then dropped before decode no longer count against the
cache, as they did when the rate was counted per lookup. Per lookup `uop3k`
gives 86.52%, because its first pass runs with a cold BTB and its busiest
sets hold more lines than a set has ways (miss causes in
[microarchitecture](doc/microarchitecture.rst)). The redirect figures end
at the first cycle in which the first correct-path micro-op is valid at
rename. An I-cache hit means that every line the restart block needs, with
the next line when its last instruction runs into it, is in the I-cache
array and its pages are in the ITLB. A line still in a fill or prefetch
buffer counts as a miss, and the harness holds every other decoder restart
to 12 cycles (Verification, Decoder restarts and the I-cache). The 7.2
micro-ops a cycle target covers loops of up to 32 taken blocks, which the
micro-BTB holds, and a longer loop pays two cycles for each block that the
micro-BTB misses. `make coverage` reached 99.7% of RTL lines and 98.6% of branches over
the top-level list on this design, against a threshold of 90% for both, with
the RAM wrappers' sizing functions excluded because they run only at
elaboration. `make fuzz` ran seeds 841 to 5166 under all five option sets, and every
seed that failed was fixed and is on the run list (Verification, Random
programs). Seeds 5047 to 5166 and seeds 421 to 540 of the micro-op cache
profile (`make fuzz FUZZ_PROFILE=uopc`), 1,200 runs, ran on the design with
the staged line write, and all passed. The coverage figure predates
the work after release 1.0.

### Synthesis

`make sta` gives the whole-design figure. It maps each unit alone once,
maps `clw_ifu` with the units as black boxes, and times all the netlists
together under the top-level constraints at the ASAP7 slow and fast corners
(see [flow](doc/flow.rst)). Its last run fails with -240.3 ps of setup
slack at the slow corner, on the FTQ update take, the kill path into
`perf_uopc_hit` and the overlay write of the loop predictor, and by 2.8 ps
of removal of `rst_n` at the slow corner. The design holds 2,173,627 cells
and 665 macros in 401,789 µm² before layout. `make synth UNIT=clw_name` synthesizes one unit with 520 ps of
delay on every port. `make synth UNIT=clw_uopc` meets 2.6 ns with +198.4 ps
(902,882 cells), and no
unit run has been repeated with the two-block stages of `clw_loop`. Both misses are listed in
[Known issues](doc/known_issues.rst).
