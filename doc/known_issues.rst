Known issues
=====
This is the one list of failing tests, missed targets, features not built yet
and weaknesses found so far. ``make test`` reads the rows of kind
``failing test``: those tests still run and print ``KNOWN`` with the reason
when they fail, and they do not fail the target. Every other failure does.

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - item
     - kind
     - reason
   * - ``uop3k_uopc_hit_rate``
     - failing test
     - 86.50% against the floor of 90%. Of 1,177 misses, 432 are blocks
       that missed before and were never written, 379 are bypasses in the
       eight sets that hold three I-cache lines of the kernel, and 363 come
       from the first pass (Microarchitecture, Micro-op cache, Miss causes)
   * - ``sort_uopc_hit_rate``
     - failing test
     - 86.00% against the floor of 90% (86.36% before the next halfword of
       not-taken blocks). Of the 2,967 misses before that change, 2,314 are
       bypasses and replacements in the sets of the partition loops, and
       429 are blocks that missed before and were never written
   * - corrector gain behind the model's
     - weakness
     - local history is read at prediction and written at commit, so the
       corrector gains less than in the model on ``search`` and ``tree``
       and adds about half a point to the suite gap (Predictor, Statistical
       corrector)
   * - end of the redirect latency window
     - weakness
     - the harness ends the window at the first valid rename lane after
       the redirect, which may be a lane that the back end then drops.
       ``flush_ftq_full`` has one interrupt restart that hit in the
       micro-op cache and passed the 8-cycle check, but whose first
       correct-path micro-op was taken 19 cycles after the flush. Found
       by reading the figures of ``make test_top``, not yet traced
   * - tagged table timing
     - weakness
     - met before placement only. With ``make synth UNIT=clw_bp`` the path
       from the registered hit bits (``u_tage.hit_s2``) through provider
       selection, the corrector and the loop predictor has 820 ps of slack
       to ``perf_override`` and 788 ps to ``bp_ftq_pred_s2``, both with
       520 ps of output delay. Placement and wire load are not in these
       figures, and ``clw_bp`` has not been through ``make pnr``
   * - 6 micro-ops a cycle from the decoders
     - missed target
     - the decoder testbench measured 5.91 on 32-bit code and 5.96 on RVC
       code. The loss is the fill and drain of the run (seven cycles in
       each). From the first to the last micro-op it measured 5.99 and
       6.00, the most that six a cycle allows for those counts. Run
       ``straight`` now runs mostly from the micro-op cache, so the top
       level no longer measures the decoder path alone
   * - 90% micro-op cache hit rate
     - missed target
     - 86.50% (run ``uop3k_uopc_hit_rate``) and 86.00% (run
       ``sort_uopc_hit_rate``), each measured with the harness alone. Every
       other hit-rate run of the suite reaches 90%. No change of the hit
       rule, fill or replacement was tried against these two runs. Their
       misses show that ``uop3k`` cannot pass 88.6% as the harness counts
       it (Microarchitecture, Micro-op cache, Miss causes)
   * - micro-op cache tags in flops
     - weakness
     - every field the hit decision reads sits in flops, about 62 bits for
       each of the 512 lines, and the way links add 9 more, so the lookup
       needs no RAM cycle before the filter decision
   * - micro-op cache lookup timing
     - not measured
     - found by reading: u0 runs from the FTQ read through the 64-set tag
       mux, 8 key compares and the hit rule into ``fetch_ftq_ready`` and
       ``uopc_icache_valid``, and a lookup that waits uses the predecode
       straddle report in its own cycle. It has no timing figure, because
       ``clw_uopc`` has none
   * - ``clw_uopc`` synthesis
     - not measured
     - ``make synth UNIT=clw_uopc`` gives no figure after two attempts. A
       run of the unit before the hit block was split out and its
       selections fixed at slot positions was stopped after 106 minutes in
       ABC on ``clw_uopc``. A run of the current unit mapped the data ways
       and was still in ABC on
       ``clw_uopc`` after 50 minutes, with about 25,000 coarse cells there
       (37,500 flop bits, most of them the tags). The stored micro-op
       still holds 64 bits of immediate where the internal record of the
       queue holds 33
   * - aliased BTB slot before a straddle's next block
     - weakness
     - a block that starts at a window base after a straddle and is
       predicted taken at a slot below its first instruction is dropped
       without training (FTQ, return stack and recovery, Empty blocks). The
       slot, usually from another block that aliases in the BTB, therefore
       stays, and every pass that falls through into that window pays the
       early redirect again. In seed 119 of ``make fuzz`` the block at
       0x8001_2280 hits the entry of the block at 0x8000_22c0 (same set and
       tag), whose ``c.j`` sits at offset 0. Not measured
   * - instruction buffer record
     - weakness
     - ``clw_decode_buffer`` holds each predecode record whole, 194 bits, of
       which ``pc`` and ``pred_target`` take 128. A target is set on at most
       one record of a block and could be held once per block, which needs
       flow control of its own towards predecode. The unit stays at 77,693
       cells (Build and test flow, Micro-op record)
   * - loop overlay of four slots
     - weakness
     - a fifth loop in flight pushes the oldest out of the overlay. That loop
       predicts from its trained iteration, which lags by the blocks in
       flight, until its next exit
   * - indirect update from prediction-time entries
     - weakness
     - blocks in flight that share an indirect entry all update from the
       counter and target read at their prediction, so some steps are lost
       where the model would take each one
   * - coverage in CI
     - not built
     - ``make coverage`` meets the threshold (99.7% of lines and 98.6% of
       branches, Verification, Results, Coverage), but on a clean build it
       took 47 min 25 s with ``JOBS=2 HARNESS_JOBS=2`` at a load of 23 to
       35, of which 14 min 30 s went to the instrumented harness and
       28 min 55 s to a second pass over the top-level list. That alone is
       past the half hour that CI aims at, before the rest of ``.ci/run``,
       so coverage stays outside CI. The test plan's cover points are named
       in the run list, and no tool counts them
   * - proofs of the queue writer and the instruction buffer
     - not built
     - SymbiYosys does not finish on ``clw_uopc_writer`` or
       ``clw_decode_buffer`` at their full record widths (Verification,
       Formal proofs), so their order and conservation properties run only
       as concurrent assertions in Verilator under ``make formal``
   * - bounded proofs
     - weakness
     - ``clw_icache_fill_data`` holds to depth 12 and ``clw_itlb_walk`` to
       depth 24 only, and every proof but ``clw_icache_prefetch_alloc``
       holds at a reduced size only
   * - timing at 2.6 ns
     - not measured
     - the flat and the hierarchical ``make synth`` runs of the whole
       design did not finish mapping in hours. ``make sta`` times the whole
       design from netlists of each unit mapped alone, but no run of it has
       finished either. On a machine shared at a load average of 25 to 30,
       ``clw_uopc`` was still in ABC after 65 minutes and ``clw_predecode``
       after 60, and ``clw_decode``, ``clw_ftq``, ``clw_bp`` and
       ``clw_uopc_writer`` were not reached (Build and test flow,
       Whole-design timing). A run of ``syn/sta.tcl`` by hand on the six
       netlists that were mapped (``clw_uopq`` on its earlier record), with
       the other units left as black boxes,
       found no path that misses 2.6 ns: 587.6 ps of setup slack at WC and
       3.0 ps of hold slack at BC. The best figures for the rest are those
       of the units alone under ``make synth UNIT=`` (Build and test flow,
       Unit figures): every unit meets 2.6 ns with 520 ps on each port, the
       closest being ``clw_bp`` with 159.8 ps and ``clw_uopc_writer`` with
       256.5 ps, except ``clw_uopc``, which has no figure (see ``clw_uopc``
       synthesis). Paths through the
       FTQ, the predictor and the decoders are still only added up from the
       unit netlists, with at least 518.6 ps (Build and test flow, Paths
       through several units). ``clw_ftq`` alone has -2.8 ps of hold slack
       into its checkpoint macro before clock tree synthesis, and ``make
       pnr`` has not been run on it yet
   * - area of history reads
     - weakness
     - the folded-history rebuild reads the 1,024-bit circular buffer
       through 40 multiplexers of 512 inputs. They take about 70% of the
       cells of ``clw_ghist`` and meet 2.6 ns (Build and test flow,
       Synthesis and timing)
   * - hold at the loop checkpoint macro
     - weakness
     - ``make synth UNIT=clw_loop`` and ``UNIT=clw_bp`` fail hold by 1.9 ps
       at the write data of the loop checkpoint register file, with an
       ideal clock (Build and test flow, Synthesis and timing). In ``make
       pnr UNIT=clw_loop PNR_STOP=cts`` hold repair after the clock tree
       ended at +0.001 ps by its own count, but the summary, timed again
       with placement parasitics, gives -0.8 ps of hold slack at BC (Build
       and test flow, Layout figures). The flow legalizes the placement
       again after that repair, which is the likely cause, but the path was
       not read. It is not checked after routing or in ``clw_bp``
   * - layout of the units
     - not measured
     - ``make pnr`` has routed ``clw_rvc_expand``, ``clw_decoder`` and
       ``clw_recover`` only, and all three pass. ``clw_loop`` has been
       taken to the clock tree and hold repair only. ``clw_icache_fill``
       was stopped in detailed route, with no negative slack after global
       route, and no other unit has been run. ``clw_ftq`` waits for its changed RTL, so its hold miss at
       the checkpoint macro is not yet checked after repair. ``clw_uopq``,
       ``clw_bp``, ``clw_icache`` and the whole of ``clw_ifu`` will not
       route on a machine with 23 GB (Build and test flow, Layout figures)
   * - minimum input delay in layout
     - weakness
     - ``syn/unit.sdc`` gives unit inputs 40 ps of minimum delay against the
       ideal clock, while the capturing flops see the latency of the unit's
       own clock tree after clock tree synthesis. Every input path of a unit
       in ``make pnr`` then fails hold by about that latency (worst
       -277.3 ps in ``clw_loop``), and hold repair pads it with buffers that
       the same path inside ``clw_ifu`` would not need (1,138 buffers and
       1.4% of the area in ``clw_loop``, 2,523 buffers and 7.9% in
       ``clw_icache_fill``, 55 buffers and 1.3% in ``clw_recover``)
   * - one ITLB walk at a time
     - weakness
     - blocks on other pages wait for an outstanding walk, and a completed
       line write takes one f0 cycle per miss
   * - fence.i runs and completed prefetch buffers
     - weakness
     - a copy of the RTL that did not poison completed prefetch buffers at
       fence.i passed ``prefetch_fence_i_done`` (seed 41), because no fetch
       took the stale buffer before it was reused. ``test_icache`` caught
       the same fault in ``icache_prefetch_fence_done``
   * - waived mutants ``m020`` and ``m030``
     - weakness
     - both are waived as equivalent from reading the RTL (Build and test
       flow, Mutants). An eqy proof of ``m030`` did not finish, and none was
       tried for ``m020``
   * - fetch after s2
     - deviation
     - fetch starts a block after its s2, which costs two cycles of redirect
       latency (Microarchitecture, Fetch start)
