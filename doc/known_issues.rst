Known issues
============

This is the one list of failing tests, missed targets, features not built yet
and weaknesses found so far. ``make test`` reads the rows of kind
``failing test``, each of which gives the error its test fails with. Such a
test still runs, and when every error it prints holds that text it prints
``KNOWN`` with the reason and does not fail the target. Every other
failure does (Verification, Known failures).

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - item
     - kind
     - reason
   * - aliased upper-window restart with the next line missing
     - weakness
     - a restart at a 32-bit instruction at halfword 15 of an upper window
       behind an aliased slot that is predicted taken there still takes
       the carry and the early redirect, about 20 cycles, when the next
       line misses in the ITLB or the I-cache, because the extra access of
       such a block uses the next line on a hit only (Fetch, Next
       halfword). No run measures this case
   * - walks for the extra access at 15
     - weakness
     - the extra access of a taken block or of a restart block that ends
       at 15 in the upper half of a line starts an ITLB walk when it
       misses, although it waits for nothing. For a restart block that is
       not taken this is the walk the next block needs anyway. At the end
       of a page before an unmapped page every fetch of a taken such block
       starts a walk that other ITLB misses wait behind
   * - next-window fault under a taken slot at 15
     - weakness
     - a fault on the next window of a taken block that ends at 15 is
       tested only in ``test_icache``. No top-level program puts such a
       block at the end of a page before a page without execute permission
   * - fill of a block with a next-line link it does not need
     - weakness
     - found by reading and not measured: a taken block or a restart block
       that ends at 15 in the upper half of a line and does not spill
       carries a link to
       the next line. If that line is evicted before the fill, the fill is
       dropped, because the eviction check of the fill buffer does not ask
       whether the block spills. This costs a fill, never a wrong micro-op
   * - decoder restarts at their limit
     - weakness
     - a restart through the decoders with an I-cache hit takes exactly 12
       cycles, the limit, in many runs. A restart block that ends at 15 in
       the upper half of a line waits for its extra access to the next
       line, so its restart takes 12 cycles whatever instruction ends it.
       It could go with its own window when halfword 15 cannot start a
       32-bit instruction, which puts window data on the path to the
       predecode valid and was not timed. In ``make fuzz`` seeds 3557 to 4826
       2,041 of the 6,350 runs had such a restart, and on the merged design
       324 of the 1,000 runs of seeds 4827 to 4926 and profile seeds 201 to
       300. On the staged line write 207 of the 600 runs of seeds 5047 to
       5166 and 472 of the 600 runs of profile seeds 421 to 540 had one.
       A restart at a fusion
       head whose tail is carried into the next block takes 12 cycles, as
       decode holds the head until the tail is in its buffer, and one that
       restarts at an ``auipc`` + ``jalr`` pair of different ``rd`` took 12
       cycles in 118 of 136 cases in ``fusion_carry``, which was not traced
       (Verification, Results). In ``make test_top`` 233 of the 234 runs
       with decoder restarts held to the limit have one of exactly 12
       cycles. Any further cycle on
       these paths fails the limit
   * - decoder restart rule of the harness
     - weakness
     - the harness judges I-cache and ITLB contents from the ports
       (Verification, Decoder restarts and the I-cache). It can exempt a
       real hit when a prefetched line was taken by a fetch whose
       micro-ops were all killed before rename and, in runs past 48 ITLB
       fills, when a walk in flight replaces the page that the restart
       block has just used. A replaced line whose own read waits past
       the 12th cycle for a fill buffer is held to the limit and fails
       the run
   * - fusion decisions in assertions
     - weakness
     - no assertion checks that decode fuses exactly the pairs that a full
       decode of both instructions would fuse. A wrong fusion hint shows
       only as a micro-op stream that differs from the trace at the top
       level, or in ``test_decode`` and ``test_predecode`` against their
       models
   * - stale lookups seen at the top level
     - weakness
     - the lookup hazard runs (Verification, Run list) see a hit on a line
       that an eviction or a copy replacement removed only when its way
       holds other micro-ops by the time it is read, or when the bytes
       changed. A removed line whose way still holds the same micro-ops
       delivers the right stream, so the trace and byte checks pass, and
       only the assertions of ``clw_uopc_checker`` would catch it. A
       wrong hit shows in the stream in ``uopc_priv_stall``, whose two
       copies of one key hold different code, and in
       ``uopc_smc_hot_stall``, whose routine changes at every fence.i
   * - corrector gain behind the model's
     - weakness
     - local history is read at prediction and written at commit, so the
       corrector gains less than in the model on ``search`` and ``tree``
       and adds about half a point to the suite gap (Predictor, Statistical
       corrector)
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
   * - hit rate per lookup
     - weakness
     - the figure of record counts retired micro-ops and meets 90% on every
       hit-rate run (``uop3k_uopc_hit_rate`` 92.25%,
       ``uop3k_alternate_uopc_hit_rate`` 95.11%). Counted per lookup,
       ``uop3k`` gives 86.52% and the four alternating kernels 84.83% to
       87.26%, because their cold passes miss block by block. The first
       pass of ``uop3k`` and its nine over-full sets keep it below 88.6% per
       lookup (Microarchitecture, Micro-op cache, Miss causes)
   * - micro-op cache tags in flops
     - weakness
     - every field the hit decision reads sits in flops, 102 bits for each
       of the 512 lines with the transfer records and the entry points, and
       the way links add 9 more, so the lookup needs no RAM cycle before the
       filter decision. The transfer record of every slot (56 bits in place
       of the two 12-bit records) adds 16,384 flops over the 512 lines and
       256 to the look-ahead, and has not been synthesized. The four tag banks took 71% of the cells of
       ``clw_uopc`` at 86 bits a line, before the entry points
   * - micro-op cache line write timing
     - missed target
     - the line write now runs in stages that each start at flops: the
       I-cache chooses its line write a cycle before it writes and reports
       it, and the micro-op cache reads the head's tag row, decides the
       line and writes it in three cycles, with the macro enables in
       replicated flops (Microarchitecture, Micro-op cache, Line write).
       ``make synth UNIT=clw_uopc`` gives positive slack on every line
       write path (+89.6 ps on the decision, +191.0 ps to the macro
       address flops, +2,266.0 ps at the macro pins). The first attempt
       missed 2.6 ns by 474.0 ps in the entry of the look-ahead, from the
       hit of the previous block through the block take and the load
       select to the entry index flops. The second formed the entry before
       that select and missed by 89.5 ps (TNS -249.9 ps, six endpoints),
       all entry index flops of ``clw_uopc_ahead`` on a path from the
       ``ftq_fetch_block`` port through the tag row read of the read
       candidate. The third counts the entry slot and index in the
       decision cycle from the registered row, and the unit meets 2.6 ns,
       now at +198.4 ps, its worst path on the line write from the write
       stage's set to the line queue (Build and test flow, Unit figures).
       The first ``make sta`` on the staged write fails on a path from the
       ``resolve`` port into the fill queue (see timing at 2.6 ns)
   * - ways held by the look-ahead
     - weakness
     - a line write passes over every way that the look-ahead holds, for
       both keys, in every cycle, also while the head block waits or is
       about to miss, where it passed over only the ways a hit read. The
       data macros of every way are read whenever the look-ahead may hold
       a block, and a hit whose lines include the way being written waits
       a cycle. For a key that enters its window copy the held ways are
       those of the window copy
   * - ``clw_uopc`` synthesis time
     - weakness
     - ``make synth UNIT=clw_uopc`` took 29, 32, 34 and 35 minutes for the
       staged line write on a machine at a load of about 8 to 12, and 17
       minutes for the last design beside other runs, against a goal of
       about 30 minutes
   * - I-cache write hold after a redirect
     - weakness
     - no I-cache line write is chosen in the cycle of a kill or redirect
       or in the five cycles after it, so no write takes f0 from a
       restart. On the design before the per-slot transfer records it
       lowered ``sort_uopc_hit_rate`` from 97.43% to 96.24% of retired
       micro-ops, through more bypassed fills, which was not traced. A run
       of redirects less than six cycles apart holds every line write
       until fetch waits for a free fill buffer
   * - kill term of the registered fill lanes
     - weakness
     - the registered valid bits of the writer's lanes are cleared by a
       kill in the cycle they are written, but the writer already drops its
       lanes in a kill cycle, so a copy of the design without that term
       passed ``test_uopc`` seeds 1 to 3. The term cannot be seen at the
       ports of ``clw_uopc``. The cost of the extra fill cycle and of lanes
       dropped by a kill in the next cycle was measured only by the hit
       rate runs (``sort_uopc_hit_rate`` 99.29%, ``uop3k_uopc_hit_rate``
       92.25%)
   * - block ends given up by the fill buffer
     - weakness
     - the fill buffer registers the writer's lanes, offers the first block
       to end in a writer cycle in the cycle after, drops the lanes on a
       kill in that cycle, and holds the others, one offered a cycle in cycles that end no
       block. Held blocks still waiting when the next block ends are given
       up, and a block offered into a full line queue is not offered again.
       The 116 ``uop3k`` misses once blamed on unoffered blocks come from
       full sets, and the one block of ``uop3k`` that ends behind another
       (0x8000_4220, set 8) is now offered every pass and bypassed
   * - entry at a later start
     - weakness
     - a block without a line of its own enters only its window copy (the
       copy at halfword 0, or at halfword 1 in a window without one), and
       only where no second micro-op of a cracked instruction comes before
       the entry in its line (Microarchitecture, Micro-op cache, Entry at a
       later start). A block with a copy of its own uses that copy, and a
       block that missed is filled with its own copy even when the window
       copy would serve it, because the fill check does not apply entry.
       The last line of a whole window copy then removes the own lines of
       later starts that it can be entered at, and a start behind the copy
       of a restart keeps a copy of its own.
       In ``sort_uopc_hit_rate`` the misses fell from 1,678 to 837, and how
       many of the rest are later starts was not traced. The entry points
       add 16 bits to each of the 512 lines, and the entry choice adds
       logic levels to the look-ahead path (Build and test flow, Unit
       figures), and the entry choice holds the worst path of
       ``make synth UNIT=clw_uopc`` (see micro-op cache line write
       timing). A design review worked cases through entry at a later
       start and showed no fault (Design review, Micro-op cache line write
       pipeline). The fix that the Design review gives for a prefix rule that accepts ends predecode rejects relied on entry at a copy's
       start alone and has not been taken up again. The unit bench's code
       model fuses no instructions. The top-level runs ``uopc_fused_entry``,
       ``uopc_fused_entry_stress`` and ``uopc_fused_entry_wrong_path`` enter
       three window copies at both instructions of a fused pair and check
       that no block entered at the second instruction comes from the
       micro-op cache
   * - copy at halfword 0 ahead of the copy at halfword 1
     - weakness
     - the window copy is the copy at halfword 0 whenever any line of it
       matches, so a stray or partial copy at halfword 0 without the entry
       point or the end hides a copy at halfword 1 that would serve a later
       start, and that start misses and keeps lines of its own. Choosing
       per key the copy that holds an entry point at its halfword would
       avoid it and is not built
   * - window copy at halfword 1 beside one at halfword 0
     - weakness
     - a whole copy at halfword 1 removes the own lines of later starts
       only while the set holds no line of the copy at halfword 0. Before
       the unit bench drew a quarter of its entries behind a straddle at
       halfword 0 it met that case about once in ten seeds, and a copy of
       the design without the halfword-0 term passed seeds 1 to 3. No run
       has been made with that copy since
   * - victims taken for a window copy
     - weakness
     - a whole window copy may take the lines of later starts that its
       last line removes, and the last line of a head whose earlier line
       is hidden may take a way with ``rrpv`` 1 or 2 (Microarchitecture,
       Micro-op cache, Replacement). When the window copy is then bypassed
       or meets an eviction before its last line, the later start has lost
       its line with no window copy in its place, and the second rule gives
       up a recent line in an over-full set
   * - read past the held lanes
     - weakness
     - found by an equivalence run and not changed: when a held block is
       offered, the shift of ``clw_uopc_fill`` reads lane 7 of the seven
       held lanes for the last lane's fields. Its valid bit is cleared in
       that case, and the undefined fields reach the offered block's
       fields only in cycles without an offer, but the value of the read
       is left to the tools, and the equivalence proof of the fill buffer
       holds only with it set to zero
   * - MPKI of ``uopc_skip_entry``
     - weakness
     - found by the new runs and not traced: ``uopc_skip_entry``, whose
       upper windows decode two ways (from halfword 1 on the sequential
       path and from halfword 0 after a jump), gives a conditional MPKI of
       47.6 against the model's 16.6, and its two siblings 41.3 and 46.1
       against 17.0 and 16.7. The runs carry options and are outside the
       MPKI suite, so no check fails. The predictor may see the two decodes
       of one window as aliases in the BTB
   * - BTB slot corrections on aliased entries
     - weakness
     - an early redirect removes a wrong predicted-taken slot from the
       entry of its block's start (Prediction, Branch target buffer, Slot
       corrections). That entry may belong to another block that aliases
       in the BTB, which then pays an early redirect of its own and inserts
       the slot again at its commit, so two such blocks in one loop would
       take turns. Corrections are also made on wrong paths, which the
       model never sees. In seed 119 of ``make fuzz`` the block at
       0x8001_2280 (aliasing the entry of 0x8000_22c0) now redirects once,
       on its first pass, in each of the four option sets, against 2, 4, 2
       and 3 times before (plain, interrupts, backpressure, slow_l2). The
       correct path reaches that window twice. Run
       ``fuzz_119_early_redirect`` checks the plain set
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
     - ``make coverage`` met the threshold on the design of release 1.0
       (99.7% of lines and 98.6% of branches, Verification, Results,
       Coverage), and has not been run on the changes after it. It took
       20 min 5 s with ``JOBS=3`` at a load of 9 to 14, and 9 min 11 s with
       ``JOBS=6`` on an earlier design on a machine with little else
       running. ``.ci/run`` without it took 25 min 49 s on a quiet machine,
       so together they would pass the half hour that CI aims at. Coverage
       stays outside CI. The test plan's cover points are named in the run
       list, and no tool counts them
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
     - missed target
     - ``make sta`` on the design as it stands gives -240.3 ps of setup
       slack at WC, with 1,322 of the 4,000 worst endpoints failing, and
       +583.5 ps at BC (Build and test flow, Whole-design timing). Three
       paths fail. The update take of the FTQ's update pair runs from
       the end fields of ``clw_ftq`` through the update-ready terms of the
       BTB and TAGE into the read address of the FTQ payload macro
       (-240.3 ps), which the banked FTQ and the update pairs brought and
       no run timed before. The overlay write of ``clw_loop`` fails at
       -235.0 ps from the TAGE provider through the corrector (Design
       review, row 48, leaves it). The kill from the ``resolve`` port
       through the hit stage of ``clw_uopc`` and the cache run of
       ``clw_uopc_writer`` ends at -198.0 ps at ``perf_uopc_hit`` and at
       -101.2 ps at the look-ahead's registers, the tag banks' hit update
       and the per-entry records that a take writes. A flop in front
       of ``perf_uopc_hit`` would end the port path and has not been
       added. Found by reading and not timed: the take and the
       look-ahead's drop, both behind the kill, also load flops that the
       hit-rate changes added (the look-ahead's window copy at halfword 1
       and the follow bits of ``clw_uopc_links``), and whether their
       enables can do without those terms has not been checked. Hold
       fails at WC by 2.8 ps on the removal of ``rst_n`` at 67 flops with
       an asynchronous set, against its minimum input delay of 40 ps
       through an ideal reset tree. Recovery has +1,827.0 ps and
       BC hold +7.3 ps. Eleven runs on the staged line write gave -924.9,
       -770.5, -124.3, -240.3, -240.3, -246.4 (not kept), -240.3, -240.9,
       -240.3, -240.3 and -240.3 ps
   * - FTQ fetch read into the micro-op cache lookup
     - missed target
     - a path that is not on the line write ended in ``clw_uopc`` at
       -363.8 ps over 64 levels in the ``make sta`` run before the staged
       line write, from the FTQ fetch index through the end offset of the
       fetch block (``ftq_fetch_block``, out of the FTQ at 775 ps), the hit
       rule of ``clw_uopc_lookup`` and ``fetch_ftq_ready`` to the entry
       index flops of ``clw_uopc_ahead``. The entry is now formed ahead of
       the load select and counted in the decision cycle, so that path
       ends in a 2 to 1 select after ``fetch_ftq_ready``, and the FTQ reads
       the fetch block through a one-hot fetch row. In
       ``make synth UNIT=clw_ftq`` the fields the hit rule reads leave the
       unit at 482.2 ps or earlier, and in ``make synth UNIT=clw_uopc``
       every lookup and hit path has more than 161.2 ps with 520 ps of
       input delay (Build and test flow, Paths inside the FTQ and the
       I-cache). The whole-design path has not been timed with both
       changes. In the second ``make sta`` run ``clw_uopc`` has +45.0 ps, so
       no path into it fails there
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
       not read. It is not checked after routing or in ``clw_bp``. These
       figures are for the single checkpoint RAM of 48 rows (3 macros of
       64 x 64). The checkpoint is now two banks by entry parity (8 macros
       of 32 x 46), for which neither run was repeated
   * - timing of the younger block in ``clw_loop``
     - missed target
     - the younger block's overlay search in s2 sits behind the older
       block's assumed step (Microarchitecture, Two blocks a cycle, Loop
       overlay). It is the worst path of the second ``make sta`` run,
       -770.5 ps (see timing at 2.6 ns), and the third run, with the one
       block in the older index, still fails by -124.3 ps on the assumed
       step followed by the younger block's step. The specification now forms the
       younger block's prediction beside the assumed step (Design review,
       row 48), which is not built. No unit synthesis of ``clw_loop`` or
       ``clw_bp`` was run with the two-block stages
   * - idle second block of the loop predictor
     - weakness
     - until the predictor allocates two blocks a cycle, ``clw_bp`` drives
       its one block into the older index of every ``clw_loop`` stage, and
       the younger index, the assumed step and the second update are idle at
       the top level. Only ``test_loop`` exercises them, and ``make
       coverage`` will show their branches missed
   * - idle copy B of the BTB and the indirect tables
     - weakness
     - until the predictor searches pairs, ``clw_bp`` drives the copy B
       ports of ``clw_btb`` and ``clw_ittage`` idle and offers no second
       update block, so copy B is written through its lag registers but
       never read at the top level. Only ``test_bp`` and ``test_ittage``
       read it and take update pairs, and ``make coverage`` will show those
       branches missed. No synthesis has been run on the copies, which add
       96 macros to ``clw_bp``
   * - idle younger block of the return stack
     - weakness
     - until the predictor allocates two blocks a cycle, ``clw_bp`` drives
       its one block into the older index of ``clw_ras``, and the younger
       op, the younger checkpoint row, ``ras_bp_top[1]`` and the assumed op
       are idle at the top level. Only ``test_ras`` and ``clw_ras_repair``
       exercise them, and ``make coverage`` will show their branches
       missed. The two checkpoint banks and the second map read have not
       been synthesized
   * - idle second search of the micro-BTB
     - weakness
     - until the predictor allocates two blocks a cycle, ``clw_bp`` reads
       only A's search of ``clw_npc``, advances the PC register by 0 or 1
       and sends the older training record alone. B's search, the advance
       of 2 and the younger record run only in the ``clw_npc`` bench of
       ``test_bp``, and ``make coverage`` will show them missed at the top
       level. The rule that the younger record is sent only when the older
       block does not override belongs to ``clw_bp`` and is not built
   * - layout of the units
     - not measured
     - ``make pnr`` has routed ``clw_rvc_expand``, ``clw_decoder``,
       ``clw_recover``, ``clw_ram_1p`` and ``clw_ram_1r1w`` only, and all
       five pass. ``clw_loop`` and ``clw_ftq`` have been taken to the clock
       tree and hold repair only. ``clw_itlb``,
       ``clw_npc``, ``clw_ras`` and ``clw_ghist`` were stopped in detailed
       route, with no negative slack after global route, so none has a DRC
       figure. ``clw_btb`` now passes its clock tree and global route with
       the port clock (see below) and was stopped in detailed route, for
       memory, with +10.8 ps of setup at WC and -5.3 ps of hold at BC after
       global route. ``clw_ittage`` routes with the port clock and no DRC
       violation, with every setup and WC hold figure positive, and fails
       hold at BC by 40.6 ps at its output ports (``ittage_bp_force`` the
       worst), because the virtual clock keeps one latency at both
       corners while the unit's tree is faster at BC. This is its second
       attempt, and the miss stands. ``clw_icache_fill`` routes with the
       port clock (171 ps) and no DRC violation, with +1,256.2 ps of setup
       at WC, and fails hold at BC by 24.7 ps at five output ports of fill
       data for the same reason. It was its second attempt, and the miss
       stands. ``clw_tage`` ends in the clock tree
       step on one clock buffer that detailed placement could not place.
       Only ``clw_btb``, ``clw_ittage`` and ``clw_icache_fill`` have been
       run with the port clock, ``clw_itlb`` has its latency (243 ps), and
       the other units named in Build and test flow, Layout
       figures still need a run to their clock tree for their latency. ``clw_uopc_writer`` stops at pin
       placement, with more ports than its die has pin places. ``clw_sc``
       has not been run, ``clw_predecode`` was stopped in the flow's
       synthesis, and ``clw_decode_buffer``, ``clw_icache_prefetch`` and
       ``clw_decode`` have not been run to global route. ``clw_uopq``,
       ``clw_uopc``, ``clw_bp``, ``clw_icache`` and the whole of ``clw_ifu``
       will not route on a machine with 23 GB (Build and test flow, Layout
       figures). The exception stop of ``clw_uopc_writer``, the window
       copy removal of ``clw_uopc_queue`` and the restart block's extra
       access of ``clw_icache`` are therefore timed by ``make sta`` only,
       and none of the three units has been laid out with them
   * - minimum input delay in layout
     - weakness
     - the unit constraints gave unit inputs 40 ps of minimum delay against
       the ideal clock, while the capturing flops see the latency of the
       unit's own clock tree, so every input path failed hold by about that
       latency and repair padded it with buffers that the same path inside
       ``clw_ifu`` would not need (``clw_btb`` stopped at its buffer limit,
       ``clw_ittage`` could not place its buffers, ``clw_ftq`` took 14,024
       and kept -363.1 ps). ``make pnr`` now times ports against a virtual
       clock with the unit's expected insertion delay (Build and test flow,
       Port clock in layout). ``clw_btb`` has a latency of 670 ps, the
       midpoint of a tree that spans 311.2 ps to 1,037.9 ps, because the
       macro and register trees are not balanced. ``clw_ittage``,
       ``clw_icache_fill`` and ``clw_itlb`` have theirs too, and the other
       units need a run to their clock tree each before they can be laid
       out again. With one value for a tree of that spread, hold repair still
       adds buffers at the ends of the tree (1,406 in ``clw_btb`` after its
       clock tree, against 3,818)
   * - netlist checks
     - not measured
     - ``make netlist_reset`` and ``make netlist_test`` run the ``clw_ifu``
       netlist of ``make sta`` with the netlists of one group of units and
       the RTL of the others in Icarus, because the whole netlist needs
       about 18 GB to compile (Build and test flow, Netlist checks). On the
       netlists of the staged line write (``9e048f9``) the groups of
       ``clw_bp``, ``clw_ras`` and ``clw_predecode`` and of ``clw_ftq``,
       ``clw_decode`` and ``clw_uopc_writer`` left reset with every control
       output known, and the first passed ``amo`` (764 of 764 cycles). The
       group of ``clw_icache``, ``clw_itlb``, ``clw_recover`` and
       ``clw_uopq`` left reset the same way on the netlists before the
       staged write, and its replay of ``loops_short`` was stopped after
       2,090 of 3,259 cycles. The ``clw_uopc`` group needs about 9 GB and
       was started once, and stopped in its compile when the disk of the
       machine filled, so ``perf_uopc_hit`` and ``perf_uopc_miss`` have not
       been seen from a netlist. No group has run on the netlists of the
       second ``make sta`` run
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
   * - waived mutants ``m020`` and ``m092``
     - weakness
     - both are waived as equivalent from reading the RTL (Build and test
       flow, Mutants), and no eqy proof was tried. ``m092`` changes a
       tie-off of the BTB's idle copy B port and stays equivalent only
       until the predictor searches pairs. The earlier waived row ``m030``
       left the table when its line was rewritten, and ``m102`` is waived
       on an eqy proof
   * - fetch after s2
     - deviation
     - fetch starts a block after its s2, which costs two cycles of redirect
       latency (Microarchitecture, Fetch start)
   * - two taken branches a cycle
     - not built
     - the first item of the later work, a pair of blocks predicted,
       queued and fetched a cycle, is not built. A loop whose taken blocks
       hold fewer than 8 micro-ops therefore feeds rename no more than one
       block of micro-ops a cycle. Its specification is written, with the
       fixes of the Design review (Microarchitecture, Two blocks a cycle).
       Of its build order, two FTQ commits a cycle (with the committed
       return stack and history), the FTQ's allocation pair, room count,
       two s2 records and update pairs, the two s2 blocks of ``clw_ras``,
       the two blocks a stage of ``clw_loop``, the table copies and update
       pairs of ``clw_btb`` and ``clw_ittage`` and the two micro-BTB
       searches and training records of ``clw_npc`` are built. The
       predictor still allocates one block a cycle, and the parts in the
       rows below are not built. ``taken5`` gives 4.985 micro-ops and 0.997 blocks a cycle
       against the feature's floor of 7.2
   * - FTQ fetch pair and look port
     - not built
     - ``clw_ftq`` still presents one fetch block on
       ``fetch_ftq_ready`` with ``ftq_fetch_alloc``,
       ``ftq_fetch_next_valid`` and ``ftq_fetch_next_pc``, in place of the
       fetch pair, ``fetch_ftq_take`` and the look port of
       ``fetch_ftq_look_offset`` (Microarchitecture, Two blocks a cycle,
       Build order, step 2). ``test_ftq`` therefore has no fetch take of 2
       and no look offset past 1, and the ``clw_ftq_order`` proof has no
       fetch take of 2
   * - micro-op cache pair lookup
     - not built
     - ``clw_uopc`` looks up one block a cycle at the fetch pointer. The
       look-ahead, the two blocks in u1, the service of a pair from one
       read or one access and the fill way chosen away from the
       neighbouring blocks' ways are not built (Microarchitecture, Two
       blocks a cycle, Build order, step 4). ``test_uopc`` runs no pair case
   * - staging buffer and writer for pairs
     - not built
     - the staging buffer holds two blocks and ``clw_uopc_writer`` takes
       one hit block a cycle. ``test_uopc_writer`` has no three-block or
       two-arrival case
   * - table copies of TAGE and the corrector
     - not built
     - the TAGE base and tagged tables and the corrector's tables hold one
       copy and take one update a cycle (Microarchitecture, Two blocks a
       cycle, Build order, step 5). ``test_tage`` and ``test_sc`` have no
       copy cases
   * - pair prediction in ``clw_bp``
     - not built
     - ``clw_bp`` neither searches pairs nor runs two blocks in its stages,
       so history, the return stack and the loop overlay advance by one
       block a cycle and the FTQ allocates one block a cycle (step 7). The
       harness does not print blocks predicted per cycle
   * - top-level runs and figures of the pair
     - not measured
     - the pair kernels run on the one-block design only, ``make fuzz``
       has no seed range on a paired design, ``make synth UNIT=clw_bp``
       has not run with the second search, ``make sta`` has not run on a
       paired design, and no synthesis gives the cells and macros that the
       table copies add
   * - return stack beside two s2 records in ``test_ftq``
     - weakness
     - ``clw_ras`` takes two s2 ops a cycle, but ``test_ftq`` drives only
       its older op and row. In the pairs phase the bench gives it the younger
       block's row and op in the cycle after the pair, which it keeps free
       of s2 blocks, and skips its return stack compare in that cycle. Two
       s2 pairs in consecutive cycles are therefore not run
   * - FTQ macro counts and timing after banking
     - weakness
     - the parity banks of the FTQ RAMs take 18 and 30 macros of
       ``fakeregfile_32x46`` in place of 7 and 11 of 64 x 64, and the
       update pair adds a second read of the end fields and a rotated
       update row. ``make synth UNIT=clw_ftq`` was not run on it, so the
       FTQ unit figures in Build and test flow predate it. ``make sta``
       has timed it, and the update take fails there (see timing at 2.6 ns)
   * - taken5
     - failing test
     - a loop of 16 taken blocks of 5 micro-ops gives 4.985 micro-ops a
       cycle (0.997 blocks) with rename always ready, seed 1, against 7.2.
       One block a cycle gives at most 5, and two taken branches a cycle
       is not built. The run fails with ``micro-ops per cycle, below the
       target of 7.20``
   * - trip_nested
     - failing test
     - a loop of 9 iterations inside one of 10 gives a conditional MPKI of
       0.318 against the model's 0.286 (+11%, 158 mispredicts against
       142), seeds 1 and 2. A copy with 3,000 passes gave 403 against 387,
       so the extra 16 all come in the first passes while the loop
       predictor trains. Not traced. The run fails with ``over 3.0% above
       it``, after the two MPKI figures
   * - full FTQ in loops with a sometimes-taken back edge
     - weakness
     - the tagged update engine spends three cycles on each block it
       handles, one block at a time. A block skips it only when it trains
       no slot, or when its metadata shows no change and none of its rows
       is among the last eight writes since its prediction read. ``trips``
       runs at 0.436 blocks a cycle with rename always ready, its FTQ is
       full in 51.3% of its cycles and waits for the engine in 66% of
       those. ``trip9``, ``trip10`` and ``loop_exit`` give 0.658, 0.682
       and 0.487 blocks a cycle, with the FTQ full in 17%, 13% and 20% of
       their cycles (Verification, Full FTQ in trip loops). The compare of
       the eight logged rows has not been synthesized
   * - trip10_ftq_full
     - failing test
     - since the tagged update keeps pace, rename backpressure no longer
       fills the FTQ of ``trip10``. Seed 4 gives 9,451 cycles with the FTQ
       full against the 50,000 that the run asks for (9,452 since the
       restart block's extra access). The run passed before
       only because the update engine held the FTQ full.
       ``trip10_ftq_full_slow`` keeps the FTQ near full with a slow execute
       and passes. The run fails with ``times, below the 50000 the run
       needs``, after the count of ``ftq_full``
