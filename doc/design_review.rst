Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and worked only from the requirements and the plan. Rows 1 to 12 are the
failing cases they showed, each with the fix now in the specification and the
run that covers it. Runs are named as in the top-level run list. A finding
whose unit is not built yet has no run that can fail on it, and says so.

Rows 13 to 18 come from a second reading of the plan, for which nothing was
run.

The last column gives the outcome, in one ``make test``, of every top-level
run and unit testbench that its row names, and a row passes when all of them
pass. That run was the ``make test`` of ``.ci/run`` on a clean clone of
this tree with the staged line write, which passed 269 steps and failed
none, with no failing test left in the known issues. ``make coverage`` ran
the top-level runs of the list on the design of release 1.0, on its
instrumented harness.

.. list-table::
   :header-rows: 1
   :widths: 4 26 8 26 24 12

   * - #
     - failing case
     - severity
     - fix
     - covered by
     - today
   * - 1
     - Block N hits in the micro-op cache and ends with a 32-bit instruction
       at window offset 30. Block N+1 misses and goes to the decoders, which
       start at offset 0 and decode the upper half as an instruction, giving
       a garbage micro-op or a lost instruction.
     - high
     - An instruction belongs to the block that holds its first halfword.
       Every delivered block reports its straddle, and the next block skips
       the halfword that was already used.
     - ``uopc_straddle`` and ``uopc_straddle_stress`` switch from a cached
       block to a decoded one across an instruction at offset 30, and back,
       by evicting chosen I-cache lines in every round. ``rvc`` covers the
       same straddles through the decoders alone.
     - passes
   * - 2
     - A loop block is filled while its back-edge is predicted taken (3
       micro-ops). At the loop exit s2 extends the block to the window end,
       the tag still matches, and the instructions after the back-edge are
       lost.
     - high
     - Tags record the offset just past the last instruction covered, and a
       hit needs coverage up to the s2 end. A fill replaces a line with the
       same key.
     - ``uopc_loop_exit`` and ``uopc_loop_exit_stress`` refill three loop
       blocks after every fourth fence.i while their back-edges are
       predicted taken. The case arises only where s2 predicts the exit,
       so it depends on the loop predictor or the tagged tables learning
       the fixed trip counts. ``loop_exit`` runs 400 exits of varying trip
       count. ``test_uopc`` looks up blocks filled short with a not-taken
       prediction, and the reverse.
     - passes, with ``test_uopc``
   * - 3
     - Blocks of 10 micro-ops take two writer cycles each (8, then 2), so
       RVC loops run at 5 micro-ops a cycle.
     - high
     - The cache path reads every line of a block in one access into a
       staging buffer of two blocks, and the queue writer packs 8 lanes
       across block boundaries.
     - ``rvc_loop`` (9 to 12 micro-ops per block) with a floor of 7.2
       micro-ops a cycle, and ``rvc_loop_uopc_hit_rate``.
     - passes
   * - 4
     - A hot loop of 40 taken blocks thrashes a 32-entry micro-BTB under LRU,
       so every block pays a 2-bubble override (2.7 micro-ops a cycle).
       Every loop exit is also an override.
     - high
     - Micro-BTB replacement resists thrashing (useful counters with a
       round-robin decrement). The budget needs a micro-BTB hit rate of 94%
       for blocks of 8 micro-ops and charges 2 bubbles per exit. No exit
       predictor is added at s0.
     - ``ubtb16``, ``ubtb32`` and ``ubtb40``, each reporting micro-ops per
       cycle. The first two carry the 7.2 floor.
     - passes (``ubtb40`` reports only)
   * - 5
     - A 3,000 micro-op RVC kernel needs about 560 one-block lines against
       512, so the hit rate is at most about 88% with ideal placement and
       72% to 82% under LRU.
     - high
     - The last, partly filled line of a block may continue with the head
       of the next sequential block. Replacement resists thrashing.
     - ``uop3k_uopc_hit_rate``, a floor of 90% on ``uop3k`` (272 RVC
       windows of 11 micro-ops, 30 passes), and the same floor on every
       other loop kernel of up to 3,000 micro-ops, counted on retired
       micro-ops (row 21). Per lookup ``uop3k`` stays at 86.51%, which
       Known issues lists as a weakness.
     - passes, ``uop3k_uopc_hit_rate`` with 92.25% and
       ``sort_uopc_hit_rate`` with 94.00% of retired micro-ops
   * - 6
     - A branch retires in cycle t and its resolution arrives at t+2. The
       block commits, trains on the predicted outcome, is freed and reused,
       and the late mispredict restores from the wrong checkpoint.
     - high
     - Port rule: a resolution arrives no later than its branch's
       retirement, and the IFU applies it first in that cycle. A testbench
       assertion fires on a late resolution.
     - ``resolve_at_retire``, where every micro-op completes one cycle
       after rename, so a branch at the head of the back end resolves in
       the cycle it retires. ``resolve_at_retire_calls``,
       ``resolve_at_retire_indirect`` and ``resolve_at_retire_loop_exit``
       resolve every branch in the cycle it retires, and the
       ``mispredict_retire_flush`` runs add an interrupt flush to that
       cycle.
     - passes
   * - 7
     - A flush names the FTQ index of the last retired micro-op. That entry
       was already committed, freed and reused by the youngest wrong-path
       block, so the wrong-path blocks survive. After reset there is no
       retired micro-op to name.
     - high
     - The flush names no FTQ entry. The IFU tracks the last retired
       micro-op from the retire lanes and cuts and drops from there.
     - ``flush_ftq_full`` and ``fault_first_after_reset``. The
       ``ftq_full_interrupt`` runs hold retirement until the FTQ must be
       full before each interrupt flush, and the ``reset_first_access``
       runs keep every ready input high from reset until each port's first
       transfer.
     - passes
   * - 8
     - Stale micro-ops sit in the micro-op cache fill buffer when fence.i
       invalidates both caches. They are written a cycle later, and the
       restart hits on bytes that predate the fence.i.
     - high
     - fence.i, sfence.vma, satp writes and evictions empty or cancel the
       fill buffer, and any flush drops fills of the blocks it discards.
     - ``uopc_smc``, ``uopc_smc_fast`` (one-cycle execution, so the flush
       follows the fetch closely) and ``uopc_smc_stress``. The patched
       routines are held in the micro-op cache when the store comes, and
       one loop decodes the block holding the stale word while the blocks
       behind it hit, which holds off its fill until the flush. ``smc`` and
       ``fence_i_slow_fill`` cover the I-cache fill buffers.
     - passes
   * - 9
     - Under Sv39 a jalr to 0x0000_0040_0000_0000 (not canonical) was planned
       as an access fault. The privileged spec and Spike give an instruction
       page fault.
     - medium
     - A non-canonical PC gives a page fault while translation is on. Access
       faults are kept for the physical range, AXI errors and a PC above the
       physical range in M-mode or Bare mode.
     - ``noncanonical`` and ``noncanonical_slow_walk``: jumps and
       fall-through under Sv39 and Sv48, and PCs above 2^48 in M-mode and
       Bare mode.
     - passes
   * - 10
     - fence.i drops a prefetch buffer whose AXI read is still outstanding.
       The buffer is reused with the same ID, and the old line's beats land
       in the new prefetch.
     - medium
     - Prefetch buffers are poisoned like fill buffers, and no buffer is
       reused before its last beat returns.
     - ``prefetch_fence_i_flight``, where fence.i finds a prefetch read of
       a changed line still outstanding (41 times with seed 42), with the
       L2 model's latency at 100 to 300 cycles. The I-cache testbench case
       ``icache_prefetch_fence_flight`` holds two new prefetches until the
       poisoned reads return. ``fence_i_slow_fill`` covers the fill buffers.
     - passes, with ``test_icache``
   * - 11
     - The cache path's queue write fell in the same cycle as s2, adding
       trim, count and an 8-lane rotate after the corrector sum.
     - medium
     - The queue write comes one cycle after s2. The redirect budget on a
       micro-op cache hit becomes 6 of 8 cycles.
     - ``uopc_redirect`` (about 1,500 mispredicts into cached blocks) and
       ``loop_exit_uopc_redirect`` check 8 cycles on every restart that hits
       in the micro-op cache, and fail when none hits. Every such restart
       took 7 cycles.
     - passes
   * - 12
     - Micro-op cache tags of about 57 bits for 512 lines (29 Kbit) held in
       flops push ``clw_uopc`` past its cell budget.
     - low
     - Only the fields needed for a same-cycle invalidation sit in flops.
       VA tags may sit in macros.
     - The cell count of ``clw_uopc`` in the synthesis report. No run
       fails on it.
     - not met. ``make sta`` maps ``clw_uopc`` to 547,025 cells, the largest
       unit, of which the four tag banks in flops take 71% (Known issues)
   * - 13
     - After a satp write changes the code at an address, a micro-op cache
       hit on a block predicted taken skips the check for a false taken
       branch.
     - high
     - Open until the micro-op cache is built. A hit on a predicted-taken
       block will also require a control-transfer micro-op of the predicted
       kind that ends exactly at the predicted end.
     - ``uopc_satp`` and ``uopc_satp_stress`` call 0x1000_5000 16 times
       after each of 16 satp writes between two roots that hold its return
       at offsets 4 and 8, so the page's block is refilled and looked up
       again while the BTB still predicts the other root's return.
       ``sv39`` and ``sv48`` reach the false-slot early redirect through
       the decoders.
     - passes
   * - 14
     - A completed prefetch buffer survives fence.i and later supplies stale
       code.
     - high
     - Specified in Interface, Flush. fence.i empties every completed fill
       or prefetch buffer as well as poisoning those in flight, including
       one that writes its line into the cache in that cycle.
     - ``prefetch_fence_i_done``, where fence.i finds a completed prefetch
       buffer that holds a line changed after its read and not taken by
       demand (8 times with seed 41). The I-cache testbench cases
       ``icache_prefetch_fence_done`` and the random phases (fence.i during
       a line write from a prefetch buffer) cover it at the unit. ``smc``
       covers completed fill buffers.
     - passes, with ``test_icache``
   * - 15
     - After a redirect nothing separated wrong-path from correct-path
       micro-ops at rename.
     - high
     - Fixed in Interface, Rename lanes. Valid is low from the cycle after
       the mispredict or flush, and the back end discards the lanes of the
       request cycle.
     - Every run with a redirect, and most often ``calls_backpressure`` and
       ``rvc_backpressure``, where lanes wait at rename.
     - passes
   * - 16
     - The fusion rule ignored the source register of the second
       instruction.
     - high
     - Fixed. The rs1 of the second instruction must equal the rd of the
       first.
     - The decoder unit testbench and ``fusion``, which checks the values
       of pairs with another rs1 and another rd.
     - passes, with ``test_decode``
   * - 17
     - The resolution offset could not locate a fused call or give its
       return address.
     - medium
     - Fixed. The offset is the last halfword of the micro-op's last
       instruction, and the return address is the window base plus
       2 * (offset + 1), carried in the resolution and the BTB.
     - ``fusion`` (auipc and jalr calls), ``calls`` and
       ``fused_call_interrupt``.
     - passes
   * - 18
     - A back-end flush had no correct source for restoring the histories
       and the return stack.
     - high
     - Fixed. A flush is applied after that cycle's resolutions and
       retirements. It restores the kept block's checkpoint plus that
       block's final end when the block has not committed yet, and the
       committed copies, advanced at commit, when no block is kept.
     - ``indirect_interrupts``, ``loops_short_interrupts``,
       ``fused_call_interrupt`` and ``main_call_interrupt`` (an interrupt
       right after a fused call), the ``mispredict_retire_flush`` runs, and
       every trap in ``page_fault``, ``noncanonical`` and ``illegal``.
     - passes

Micro-op cache range change
---------------------------

A later change lets one copy of a start serve every block that ends at a
transfer it holds. One reviewer read the requirements, the Micro-op cache
notes and the plan of that change. Rows 19 to 23 are the failing cases shown.
Row 21 is a fault of the harness's count, and the other four are faults of
the micro-op cache itself. The last column gives the outcome of ``make test_uopc`` and of the
named top-level runs on the harness alone.

.. list-table::
   :header-rows: 1
   :widths: 4 26 8 26 24 12

   * - #
     - failing case
     - severity
     - fix
     - covered by
     - today
   * - 19
     - A short copy (taken at a back edge) and a long copy (falling
       through) of one start, missed back to back, are both written. Both
       match every later lookup, and the hit merges their data.
     - high
     - A start has one visible copy. Before its first line a queued block
       is looked up against the start's copy in its set and dropped when
       covered. A block that replaces a copy writes hidden lines, and its
       last line shows them and removes the older copy and any head that
       another line holds for it.
     - ``test_uopc``: blocks queued behind a shorter and behind a longer
       block of their start (11 to 32 a seed each), with every outcome
       compared with the bench's model, and the checker assertion that a
       lookup never matches two lines at one position of a copy.
     - passes
   * - 20
     - The short copy is removed at the long copy's first line, and the
       long copy's tail line is then bypassed, chosen as victim, or removed
       with its spilled next line, so the hot prefix misses every pass.
     - high
     - The older copy goes only with the new copy's last line. Every line
       records its last own micro-op and two other transfers, so the leading
       lines of a copy serve the ends they hold.
     - ``test_uopc``: prefix hits after a bypassed tail (6 to 26 a seed)
       and after a spill eviction of the tail (14 to 103 a seed).
     - passes
   * - 21
     - A hit rate counted per micro-op at the writer or at rename counts
       wrong-path and flushed micro-ops, so it depends on prediction and on
       the timing of the back-end model.
     - high
     - Every micro-op carries ``from_uopc`` to its rename lane. The back-end
       model keeps the bit with the micro-op and counts by source only when
       it retires against the commit stream, and the run fails if the
       counted micro-ops differ from the trace. The rate per lookup and the
       share at rename are printed beside it.
     - ``uop3k_uopc_hit_rate``, ``sort_uopc_hit_rate`` and every other
       hit-rate run, each with the total check, and ``uopc_ends``, which
       fails on any micro-op of its window that retires from the decoders
       after warm-up.
     - passes on every hit-rate run and in ``uopc_ends``
   * - 22
     - A lookup stage after the hit decision delays every miss by a cycle
       (decoder restarts at 12 of 12 go to 13).
     - medium
     - No stage is added after the lookup. If the lookup misses 2.6 ns it
       is pipelined ahead, with the tag row of the next block read and
       compared a cycle early.
     - ``make sta`` for the lookup path (Build and test flow,
       Whole-design timing), and the redirect and throughput runs
       ``loops``, ``ubtb16``, ``ubtb32``, ``rvc_loop`` and
       ``uopc_redirect``.
     - runs pass. ``make synth UNIT=clw_uopc`` gave -2,363.2 ps on the
       lookup path to a data macro address, so the tag row read and key
       compares were moved a cycle ahead. With that, ``make sta`` finds no
       lookup path among its 2,000 worst, which now lie on the line write
       (Known issues). Entry at a later start and the late-start rule came
       after that run and have not been timed
   * - 23
     - A prefix rule accepts ends that predecode rejects: an empty range
       after a straddle, a stale slot that ends on an instruction that is
       no transfer, and entry at the second half of a fused pair.
     - high
     - A taken end hits only on a recorded transfer of the copy with the
       FTQ offset and kind. A not-taken end needs the copy's last line at
       the window end. A block enters a copy at its start, or enters its
       window copy at an entry point, which is the first instruction of a
       fused pair, never its second (Microarchitecture, Micro-op cache,
       Entry at a later start).
     - ``test_uopc``: lookups with an empty range and lookups ending on a
       plain instruction (389 to 487 a seed each), which the model has
       miss, and entered blocks whose taken end lies before the entry,
       which it refuses. The bench's code model fuses no instructions, so
       no test enters a window copy at a fused pair.
     - passes, with entry at a fused pair untested

Transfer records and block ends
-------------------------------

A later change records every control transfer of a line and offers every
block that ends to the line queue (Microarchitecture, Micro-op cache, Line
fields and Fill). One reviewer read the requirements, the Micro-op cache
notes and the plan of this change, together with the plan of the pipelined
line write, and worked cases through both. It showed no failing case in
this change. It checked that at most one slot of one way matches a taken
end, that the end index of a shared slot is right, that only a line's last
own slot can hold offset 16, and the cost of 16,384 tag flops. It also
checked that held blocks reach the queue in FTQ order, that checking their
fill permission at the offer is never weaker than at their end, and that a
waiting owner waits at most one cycle for a held successor. The runs that
cover the change are ``uopc_three_transfers`` and ``test_uopc`` (Verification,
Micro-op cache unit bench).

Micro-op cache line write pipeline
----------------------------------

The line write was rebuilt as stages that each start at flops (Fetch, I-cache
and ITLB, and Microarchitecture, Micro-op cache, Line write). One reviewer
who had not read the RTL read the requirements, the Micro-op cache notes and
the plan of the pipeline. Rows 24 to 26 are the faults of the pipeline that
it showed. Row 27 is a fault
it showed outside the line write, in the skip after a hit. The last column
gives the outcome of ``make test_uopc``, ``make test_icache`` and the named
top-level runs on the harness alone.

.. list-table::
   :header-rows: 1
   :widths: 4 26 8 26 24 12

   * - #
     - failing case
     - severity
     - fix
     - covered by
     - today
   * - 24
     - A block read from fill buffer 2 is decided in the cycle in which the
       I-cache writes buffer 2 into a way. The write stage keeps the link
       pending on buffer 2, and once buffer 2 is reused the stored line
       follows the way of another line, so the eviction of its own bytes
       leaves it valid.
     - high
     - The decision hands its links to the write stage already moved by the
       buffer write of its own cycle, as the queue moves its own. The write
       stage moves them again by the buffer write of the write cycle before
       it stores them, and checks the eviction of that cycle on the links
       before that move, as a pending link is never evicted.
     - ``test_uopc``: lines decided as the buffer of their bytes is
       written (9 to 20 a seed), with every outcome compared with the
       bench's model. The checker compares a row read in two cycles in a
       row, links included. ``uopc_evict``, ``uopc_evict_hot`` and
       ``uopc_evict_hot_slow``.
     - passes
   * - 25
     - A fill completes just before a restart through the decoders. The
       I-cache write, chosen a cycle later than before, takes f0 in the
       cycle in which the block after a late start needs it, and the
       restart takes 13 cycles against 12.
     - medium
     - No line write is chosen in the cycle of a kill or redirect or in the
       five cycles after it, so no write takes f0 in c5 to c7 of the
       redirect timing. A block that waits on the buffer takes its data
       from the buffer, so the hold delays no fetch. It lowers the hit rate
       of ``sort`` by about 1.2 points (Microarchitecture, Micro-op cache,
       Miss causes).
     - ``test_icache`` fails on a line write in the six cycles after a
       kill or redirect, and counts the cycles in which the rule holds a
       complete buffer (27,077 in its run). The redirect runs
       ``fusion_carry`` and ``uopc_redirect``, and the fuzz entries
       ``fuzz_12_backpressure``, ``fuzz_119_early_redirect``,
       ``fuzz_227_interrupts``, ``fuzz_609_wrong_path``,
       ``fuzz_1431_slow_l2`` and ``fuzz_uopc_7_backpressure``.
     - passes
   * - 26
     - The I-cache chooses a way in one cycle, an f0 of the same cycle hits
       the old line in that way, and its f1 link report comes in the write
       cycle that evicts the way. If the report granted the fill
       permission, the block would be filled from the old bytes and linked
       to the new line.
     - medium
     - None needed. A link report that names a way evicted in its own
       cycle clears the fill permission of its FTQ entry, for the own line
       and for the next window. The notes now state it (Microarchitecture,
       Micro-op cache, Way links).
     - ``test_uopc``: next-window link reports in the cycle that evicts
       their way (74 to 156 a seed), after which the model allows no fill.
       ``uopc_evict_hot`` and ``uopc_evict_hot_slow``.
     - passes
   * - 27
     - A ``lui`` at halfwords 14 and 15 of a lower window and a 32-bit
       ``addi`` of the same rd at halfwords 0 and 1 of the upper window are
       fused into the last micro-op of the first block, whose line then
       ends at 16. When that block hits, the next block skips one halfword
       and starts in the middle of the ``addi``.
     - high
     - None needed. A pair split by a block boundary never fuses, so the
       last micro-op of a window reaches at most the first halfword of the
       next window, through an instruction that straddles from halfword 15 (Predecode and decode, Fusion).
     - ``fusion_window_end``, ``fusion_window_end_stress`` and
       ``fusion_window_end_wrong_path``, which place such pairs at every
       way of ending a window and retire the model's stream with its
       fused pairs.
     - passes

Two taken branches a cycle
--------------------------

Two taken branches a cycle is the first item of the later work and is not
built. Its plan predicts a pair of blocks a cycle, block A at the PC
register and block B at A's predicted next PC, and carries the pair through
the FTQ and the micro-op cache. The plan was reviewed twice before any RTL.
A first reviewer read the requirements and the plan, and rows 28 to 30 are
the failing cases it showed, whose fixes the plan carries. A second reviewer
read the plan and those rows against the design as it is now specified: the
Microarchitecture, Prediction and Interface notes, Known issues, this
review, the FTQ, micro-op cache and predictor unit notes, the unit figures
of Build and test flow, and the port lists of four units. Rows 31 to 41 are
the cases it showed. No RTL was built and no test, simulation or synthesis
was run for either review. The timing figures of row 32 are worked out
from the unit figures and were not measured. The runs of rows 28 to 30 were
written afterwards and ran on the one-block design, whose outcome the last
column gives beside ``not built``. The other rows name runs and benches
that do not exist yet. The specification written with those
fixes (Microarchitecture, Two blocks a cycle, with its departures from the
plan and its build order) was then read a second time against rows 28 to
41, together with the rest of the Microarchitecture notes, the Prediction
and Interface notes, the FTQ, predictor and micro-op cache unit notes,
``clw_pkg`` and the commit and look-ahead logic of ``clw_ftq``. Nothing was
built, simulated or synthesized for that reading.

The second reviewer also worked these cases and found them sound once the
rows below are fixed:

- a call in A and a return in B
- B at A's fall-through in the same 64-byte line
- a mispredict in B
- overrides of A and of B in one cycle
- the one-free-entry split
- update pairs on one BTB or TAGE entry
- A hitting and B missing in the micro-op cache, and the reverse
- B's lookup meeting a line write or an eviction of its set
- entry at a later start for both blocks
- fused pairs at a block boundary
- the three-block staging buffer
- FTQ pointer wrap with two allocations
- a flush in the cycle of a pair allocation
- an early redirect on A while B is in flight
- an I-cache fetch of B after A missed

A count of writer lanes gives 8.0 micro-ops a cycle for blocks of 4, 5 and 6
micro-ops with three staged blocks, 7.5 for 5 with two, and 6.0 for blocks
of 3, which two blocks a cycle cannot exceed.

The specification closes each of rows 28 to 41. Rows 42 to 47 are the
cases that the second reading of it showed. That reading also worked these
cases and found them sound once rows 42 to 47 are fixed:

- a restart in the cycle after a pair allocation, with B's record written
  to an entry that the request edge dropped
- an override of the older block while a write waits in a lag register of
  copy B
- a flush in a cycle of two commits
- the one-free-entry split followed by an override of A and by a restart
- two micro-BTB training records of one tag forwarded to a pair search
- a return or a return and call in the younger block behind a call, a
  return and a stale micro-BTB kind in the older
- a single-block loop whose line is evicted while two levels of the
  look-ahead hold it
- the refill of a loop of 15 taken blocks in 15 sets after fence.i

The specification was then changed to carry the fixes of rows 42 to 47,
each as its row gives it. Nothing was built or run for that change either.

Row 48 came from the second ``make sta`` run after step 3 of the build
order, not from a review.

.. list-table::
   :header-rows: 1
   :widths: 4 26 8 26 24 12

   * - #
     - failing case
     - severity
     - fix
     - covered by
     - today
   * - 28
     - A loop of 5-micro-op blocks through a staging buffer of two blocks
       writes 8, 7, 8, 7 lanes (7.5 at most). Refills after fence.i put
       lone lines in the lowest invalid way, so the two blocks of a pair
       share a way in different sets and go one a cycle (5.0). In a
       single-block loop A and B read the same line, so B always waits
       (5.0).
     - high
     - The staging buffer holds at least three blocks. A pair that uses the
       same lines is served from one read. A fill chooses a way away from
       the ways of the blocks next to it in the FTQ. The tag rows of both
       blocks are read in one cycle.
     - ``taken3``, ``taken4``, ``taken5``, ``taken6``, ``taken_single``
       and ``taken5_fence_i``, with a floor of 7.2 on ``taken5``.
     - not built. ``taken5`` fails at 4.983 on the one-block design, the
       other five pass
   * - 29
     - A single-block loop of 10 iterations has iteration 9 in A and the
       exit in B. B reads the loop state beside A, sees 8 iterations and
       predicts taken, so every exit that falls in B is a full mispredict
       that the model does not make.
     - high
     - The loop overlay is chained like the return stack. B reads the
       state as A leaves it, one overlay write takes both steps, and B's
       checkpoint is taken after A.
     - ``trip9``, ``trip10`` and ``trip_nested``, held to 3% of the
       model's MPKI, with history, return stack and loop overlay compared
       with the model at every restart.
     - not built. ``trip_nested`` fails at +11% on the one-block design,
       the other two pass
   * - 30
     - With one free FTQ entry only A is allocated, but history has
       advanced by both blocks, so B's transfer is recorded again when B is
       predicted as A in the next cycle.
     - medium
     - History, return stack and loop overlay advance only by the blocks
       allocated. The state after A that s0 formed for B is taken.
     - ``taken6_ftq_full`` and ``trip10_ftq_full``, under rename
       backpressure with a least count of cycles with the FTQ full and of
       restarts compared with the model.
     - not built. Both pass on the one-block design
   * - 31
     - In a loop of 16 taken blocks of 5 micro-ops, 1.6 blocks retire a
       cycle, but the commit pointer moves by one block a cycle (FTQ,
       return stack and recovery, Commit and update). Entries are freed
       only behind commit and update. With two allocations a cycle the
       48 entries fill within 48 cycles, and s0 then allocates one block
       a cycle, which gives 5.0 micro-ops a cycle against 7.2. The plan
       moves only the update pointer by two.
     - high
     - Up to two blocks commit a cycle. The second block commits in the
       same cycle when the last retired micro-op lies past it, is its
       ``eob`` or passes its cut end. The commit ports carry two blocks in
       order. The committed history takes two transfers, and the committed
       stack applies A's op and then B's. Stack positions that name either
       committing entry are turned back.
     - The 5-micro-op throughput run, with commits per cycle printed. An
       FTQ bench case of two commits in one cycle, also in a flush cycle.
       The return-stack proof with two commits a cycle.
     - not built
   * - 32
     - B's SRAM addresses sit behind two micro-BTB searches. By the unit
       figures, the first search ends at about 827 ps, the second at about
       1,600 ps, and the BTB needs up to 1,521 ps from a start PC to a macro
       address. B's address therefore arrives at about 3,100 ps, some 500 ps
       past the clock before placement. The TAGE, corrector and indirect
       indices of B come from the same start.
     - high
     - B's start, histories and kind are registered at the end of s0, and
       B's copy of every table is read one cycle later, so that B runs one
       stage behind A on A's own paths. A's override drops B before B's s2,
       and B's s2 takes A's return-stack and overlay steps from registers.
       B's override then costs three bubbles, which the budget must state.
     - ``make synth UNIT=clw_npc`` and ``UNIT=clw_bp`` with B's address
       paths reported. The 5-micro-op loop with its override count.
     - not built
   * - 33
     - The look-ahead holds the matches of one block (Microarchitecture,
       Micro-op cache, Look-ahead). In a loop that hits throughout, A is
       decided in u0 from the held matches, and B's matches are registered
       only at the end of that cycle. B is decided a cycle later, so blocks
       leave at one a cycle (5.0 micro-ops). B's key also depends on A's
       decision through the skip, which puts A's hit rule in front of B's
       key, B's hit rule and the look-ahead load. That path misses 2.6 ns
       today (Known issues).
     - high
     - The look-ahead holds two blocks and reads two tag rows a cycle,
       those of the two entries after the held pair, and it shifts by the
       number of blocks taken. Both match sets are corrected at every edge.
       B's key comes from A's registered fields (A not taken and the copy's
       last line ending at 16), so B's hit rule runs beside A's. Each tag
       bank gets a third row read, whose cells must be counted. The known
       look-ahead and fetch-read paths are closed first.
     - ``test_uopc`` pair cases that take 0, 1 and 2 blocks a cycle,
       against the bench's model. ``make synth UNIT=clw_uopc``. The loop
       runs of row 28.
     - not built
   * - 34
     - A at 0x8000_1000 (set 0, way 2) and B at 0x8000_2840 (set 33, way 5)
       must read each way at its own set. The data macro addresses are
       loaded in the look-ahead cycle with one set for every way. A set per
       way depends on the way matches of the rows read in that same cycle,
       which puts the key compares in front of 80 address flop groups on
       the path of row 33.
     - medium
     - The matches are registered one more cycle ahead, so the set of each
       way is chosen from flops. A pair whose matches come late, as after a
       restart, reads at A's set, and B goes a cycle later unless it lies in
       A's set.
     - ``make synth UNIT=clw_uopc``. A loop of 16 taken blocks in 16 sets,
       with blocks per cycle.
     - not built
   * - 35
     - A in entry 6 calls 0x8000_2000, and B in entry 7 mispredicts a
       conditional branch at 0x8000_2002. The return stack and the loop
       predictor keep their checkpoints in one-write RAMs of 48 rows,
       written at s2, and only row 6 is written in the pair's s2. The
       restart at B reads the row of entry 7's previous use, so the stack
       lacks A's push and differs from the model's. B's overlay checkpoint
       is lost the same way.
     - medium
     - The return-stack and loop checkpoint RAMs are banked by entry parity
       like the FTQ's own, or get two write ports. B's rows hold the state
       after A.
     - A mispredict in B after a call in A, with the invariant checked at
       the redirect. ``clw_ras`` and ``clw_loop`` bench cases with two s2
       blocks a cycle.
     - not built
   * - 36
     - A one-block loop at 0x8000_3000 starts while every micro-BTB entry
       is useful. Its training record is forwarded without an entry, A and
       B both hit through the forward, and one cycle after s2 both records
       find no entry. When the two records are applied side by side with two
       victims, the tag is written twice and the one-hot read merges two
       entries.
     - medium
     - B's record is trained on the table as A's record leaves it, so a
       record with A's tag rewrites or counts up A's entry. Both records are
       forwarded to both searches.
     - A ``clw_npc`` bench case of a one-block loop over a full micro-BTB,
       with two records of one tag in a cycle, under the one-hot checker.
       ``ubtb40``.
     - not built
   * - 37
     - Set 12 holds 8 valid lines, with ways 0 to 3 at ``rrpv`` 3. A miss
       of set 12 is decided while the look-ahead holds A (set 3, ways 0 and
       1) and B (set 40, ways 2 and 3). The victim rule passes over held
       ways in any set, so no way qualifies and the line is bypassed, where
       with A alone way 2 would be taken.
     - medium
     - Only the held ways of the line's own set are passed over. A hit on
       the way being written in another set waits a cycle, as it does now.
       The decision stays exact, because a hit in another set does not
       touch the decided set.
     - ``uop3k_uopc_hit_rate`` and ``sort_uopc_hit_rate`` on the paired
       design, with bypasses counted beside today's. A ``test_uopc`` victim
       case with two held blocks.
     - not built
   * - 38
     - ``perf_uopc_hit`` pulses at most once a cycle (Interface,
       Performance events), so a cycle that takes two hit blocks counts
       one.
     - low
     - ``perf_uopc_hit`` and ``perf_uopc_miss`` become 2-bit counts.
     - The 5-micro-op loop run, with hits and misses checked against the
       blocks taken.
     - not built
   * - 39
     - Advancing the folds by both blocks at the end of s0 needs
       ``h[L-3]`` and ``h[L-4]`` of every table as well as ``h[L-1]`` and
       ``h[L-2]``. That is 20 more reads of the 1,024-bit buffer, and the
       committed copy needs 20 more for two commits a cycle. The plan
       counts only A's two history bits.
     - low
     - The reads and their cells go into the budget, and the s0 reads also
       serve B's override.
     - The cell count of ``clw_ghist`` in ``make synth UNIT=clw_bp``. The
       history invariant in the run of row 30.
     - not built
   * - 40
     - The owner at 0x8000_1000 holds 8 micro-ops in way 0 and 3 in way 1.
       Way 1 also holds 5 of the head of the block at 0x8000_1020, which
       has 6 more in way 2, all in set 0. The two blocks share way 1 but not
       all their lines, so by the plan's rule B waits a cycle, although one
       read of set 0 serves both.
     - low
     - One access serves a pair when no way is needed at two sets. A pair
       within one set is always read at once.
     - A ``test_uopc`` same-set pair with a shared line. ``rvc_loop``.
     - not built
   * - 41
     - The fill way rule of row 28 needs the ways of the blocks next to the
       filled one, but the decision holds neither. After fence.i a loop of
       15 taken blocks in 15 sets is refilled with ways 0, 1, 0 and so on
       to 0, so blocks 15 and 1 share way 0 and that pair splits once a
       pass.
     - low
     - The ways of each block are recorded by FTQ entry at its hit or line
       decision, beside the way links. A fill avoids those of the entry
       before and, where recorded, the entry after.
     - The fence.i loop run of row 28, with a 15-block loop reported.
     - not built
   * - 42
     - A pair in two sets is decided in u0. The older block at 0x8000_1000
       (set 0) hits in way 0, and the younger at 0x8000_2A40 (set 41) has
       no line yet. In the cycle before u0 the only line of the younger's
       fill is written into set 41, way 5, and the look-ahead adds way 5 to
       the younger's matches at that edge. The set of each way was chosen
       in that cycle from the registered matches, which did not hold way 5,
       so way 5 reads at the older's set. In u0 no way is used by both
       blocks at two sets, so both are taken, and the younger delivers the
       micro-ops of set 0, way 5. A line that a last-line write shows, and
       a line of the older's set written into a way that the younger's
       matches hold, fail the same way.
     - high
     - A block is taken only when every way its held matches name reads at
       the block's own set. The compare is between the address flops of
       each way and the held set, both registers, so it adds one term to
       the take and nothing in front of the address flops. A block that
       fails it waits a cycle, in which the corrected matches set the way.
       The checker asserts that every way a hit uses was read at its
       block's set.
     - A ``test_uopc`` case with a line write and a shown line in the cycle
       before u0 of a pair in two sets, for the older and for the younger
       block. The 5-micro-op loop after fence.i and ``make fuzz`` on the
       paired design.
     - not built
   * - 43
     - A restart at 0x8000_3000 allocates A in entry 20 and B in entry 21
       in c2. B's start PC is written in c3, but entry 21 already lies
       before the allocation pointer in c3, so the look port marks it valid
       and the look-ahead reads its tag row with the start PC of the
       entry's last use. When entry 21 is presented, its start PC differs
       from the held one, and it is dropped and read again with every block
       behind it. Whenever the look-ahead has caught up with allocation, as
       in loops of 3 and 4 micro-ops a block and after every restart, each
       B entry is read this way.
     - medium
     - B's start PC is written into its entry in the search cycle, from A's
       next PC, which the first search gives at about 827 ps. Only B's
       checkpoint row waits for the next cycle. An entry before the
       allocation pointer then holds its start PC, as the look port
       assumes today.
     - A ``test_ftq`` case that reads the look port in the cycle after a
       pair allocation. Loops of 16 taken blocks of 3 and 4 micro-ops with
       the look-ahead's drops counted, and the second block after a restart
       in the redirect runs.
     - not built
   * - 44
     - The useful reset sweep writes row 100 of tagged table 4 into copy A
       in a cycle that s0 leaves free, and marks the row as halved. In that
       cycle the older block of s0 reads row 100 from copy B, which takes
       the write one cycle later. Its s1 finds the row marked and does not
       halve it, so a provider with ``u`` 1 and counter 3 and an alternate
       with counter 1 are handed on. For a taken outcome the block is quiet
       and its ``writes`` equals the change count, so its update is
       skipped. After a halving at once ``u`` is 0, and update step 4 moves
       the alternate's counter. The lag therefore changes more than a
       prediction where a change count vouches for the read.
     - low
     - A read of copy B whose row a lag register holds takes the row from
       that register in s1, beside the update engine's row. Copy B with its
       lag registers then reads exactly as copy A, and the marks stay
       shared.
     - A ``test_tage`` case in which the older block reads the row that the
       sweep writes in the same cycle, with its update compared with the
       reference applied in order. The useful reset runs of
       ``make test_top`` on the paired design.
     - not built
   * - 45
     - A of the search of cycle t-2 overrides in t. Besides B of its own
       search in s1 and the search of cycle t, the younger blocks are A of
       the search of t-1 in s1 and its B in s0. The list of drops under
       Pair prediction leaves out the search of t-1, and this override
       loses five blocks, two and a half searches, where the specification
       gives two bubbles.
     - low
     - The list names both blocks of the search before the override cycle,
       and the override of A costs two and a half searches. The budget
       figures, which count every override at three, stand.
     - ``test_bp`` overrides of the younger block with every dropped block
       checked in s1 and s0. The 5-micro-op loop with overrides of each
       kind counted.
     - not built
   * - 46
     - The eob of block 12 retires in cycle t, and in t+1 blocks 11 and 12
       commit, 12 as the second. The flag that the tracked block has not
       committed clears today only when the block at the commit pointer
       holds the tracked micro-op, so it stays set for entry 12. In t+2 the
       commit pointer is at 13, the tracked entry differs from it, and
       block 13 commits before any micro-op of it has retired. A flush in
       t+1 keeps block 12 as uncommitted although it commits at that edge,
       and the first block after the restart commits at once.
     - medium
     - The flag clears when either committing block holds the tracked
       micro-op, and a flush keeps a block only when neither commit of its
       cycle takes it. The Commit section states both.
     - A ``test_ftq`` case of two commits whose second block holds the last
       retired micro-op, with no retirement in the cycles after it and with
       a flush in the commit cycle. A checker assertion that a block
       commits only after a micro-op of it or of a younger block has
       retired.
     - not built
   * - 47
     - The older block of s2 overrides and drops the younger, whose start
       was the older's assumed next PC. Micro-BTB training lets both s2
       blocks train, so the younger's record, from a wrong-path start,
       allocates an entry over a useful one or, when not taken, invalidates
       the entry it hit. Today every block that reaches s2 is live.
     - low
     - The younger block trains only when the older does not override,
       like its FTQ record, return-stack op and overlay step.
     - A ``clw_npc`` case in the bench of ``test_bp`` with an older
       override, in which the younger's record is not applied.
     - not built
   * - 48
     - The younger block of s2 reads the loop overlay after the older's
       assumed step, so its prediction passes the older's overlay search,
       increment and reorder, then its own search, the override logic of
       ``clw_bp`` and its own step into the overlay write. In the second
       ``make sta`` run, with the one block in the younger index, that path
       took 70 to 74 levels and -770.5 ps at the slow corner.
     - high
     - The younger block searches the registered overlay and corrects the
       count of an entry that the assumed step applies or pushes out, both
       from s2 registers, and the assumed step is formed beside the
       override (Microarchitecture, Two blocks a cycle, Loop overlay).
       Until the pair is predicted, the one block is driven into the older
       index.
     - ``test_loop`` against its reference with both blocks live, and
       ``make sta`` after step 7.
     - not built. With the older index driven, the third ``make sta`` run
       gives -124.3 ps on the assumed step followed by the younger block's
       own step, a path this fix leaves in place
