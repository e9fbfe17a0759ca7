Verification
============

The top-level testbench runs ``clw_ifu`` under Verilator with a C++ harness
around it. The harness loads a program into a memory model behind the AXI4
read port, answers L2 TLB requests with page walks over the same memory, and
plays the core's back end from the program's Spike commit trace. Every run
checks itself against the trace and the reference model, prints its
figures, and ends with a ``PASS`` or ``FAIL`` line.

The harness is written from the Interface, Prediction, Predecode and decode
and Microarchitecture notes. It reads no RTL below the top-level ports and
the observation points.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - file
     - contents
   * - ``dv/harness/clw_tb_top.sv``
     - Verilator top with one port per struct field, so the C++ side never
       depends on struct packing. Rename micro-ops stay packed and are
       unpacked by the decoder model's ``clw_uop_unpack``
   * - ``dv/harness/harness_main.cc``
     - options, the cycle loop, DPI functions and figures
   * - ``dv/harness/backend_model.cc``
     - back-end model and the stream, state and latency checks
   * - ``dv/harness/trace_data.cc``
     - commit records (read by the model library) and the stores, register
       and CSR writes of each record
   * - ``dv/harness/memory_model.cc``
     - sparse RAM, ELF loader and the code versions since the last fence.i
   * - ``dv/harness/axi_model.cc``
     - AXI4 read slave
   * - ``dv/harness/tlb_model.cc``
     - L2 TLB and page walker
   * - ``dv/checkers/clw_port_checker.sv``
     - back-end port rules and top-level handshakes, bound into ``clw_ifu``
   * - ``dv/checkers/clw_state_checker.sv``
     - reports the observation points to the harness through DPI, bound into
       ``clw_bp``, ``clw_ras`` and ``clw_loop``
   * - ``dv/checkers/clw_ftq_observer.sv``
     - reports every cycle with ``ftq_bp_room`` at 0 and the blocks the FTQ
       commits in each cycle to the harness through DPI, bound into
       ``clw_ftq``

Every checker under ``dv/checkers/`` is compiled in, so the unit checkers
also run at the top level. The build uses the project's Verilator flags
(``--assert``, ``--x-assign unique``, ``--x-initial unique``). The harness
sets random reset values and the Verilator seed from ``--seed``.

Each cycle runs in a fixed order. The back-end, AXI and L2 TLB models drive
their inputs, the design is evaluated with the clock low, the transfers of
the coming edge are taken from the outputs, and the clock rises. DPI reports
of that edge are checked last. Reset is released once at time zero and then
asserted, so every asynchronous reset sees an edge.

Running
-------

``make harness`` builds ``build/clw_harness`` and ``make test_top`` runs the
top-level test list. ``make harness BUILD=DIR`` builds elsewhere. A single
run looks like this::

   build/clw_harness --elf sw/loops.elf --commits sw/loops.commits --seed 7

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - option
     - effect
   * - ``--elf FILE``, ``--commits FILE``
     - program and its Spike commit log (``-l --log-commits``), required
   * - ``--seed N``
     - seed of every random choice and of Verilator's initial state
   * - ``--model-only``
     - runs the reference model over the trace and prints its figures
   * - ``--name NAME``
     - name on the result line, ``top_PROGRAM_SEED`` by default
   * - ``--rename-backpressure``
     - ``rename_ready`` high in 60% of cycles instead of always
   * - ``--execute-delay MIN:MAX``
     - cycles from rename to completion or resolution, 1:6 by default
   * - ``--retire-random``
     - retires 1 to 8 micro-ops a cycle instead of up to 8
   * - ``--wrong-path-resolve``
     - also resolves wrong-path control transfers, with outcomes of their
       own, before the real redirect
   * - ``--double-mispredict``
     - with ``--wrong-path-resolve``, sends a wrong-path mispredict beside
       each correct-path mispredict that has a wrong-path control transfer
       behind it
   * - ``--resolve-at-retire``
     - resolves every control transfer in the cycle it retires
   * - ``--flush-at-mispredict-retire N``
     - resolves every mispredict in the cycle it retires, and sends an
       interrupt flush to the next instruction with every Nth
   * - ``--interrupt-ftq-full``
     - holds the retirement of each interrupted instruction until the FTQ
       must be full
   * - ``--axi-latency MIN:MAX``
     - cycles from AR to the first beat, 4 by default
   * - ``--axi-random``
     - ``axi_arready`` high in half the cycles, and gaps between beats
   * - ``--axi-interleave``
     - beats of different IDs interleave
   * - ``--rresp-error ADDR[:N]``
     - SLVERR on one random beat of the first N demand reads (IDs 0 to 3)
       of the line at ADDR
   * - ``--rresp-error-prefetch ADDR[:N]``
     - SLVERR on one random beat of the first N prefetch reads (IDs 4 and
       5) of the line at ADDR. An access fault on that line fails the run,
       and so does a run in which no prefetch read took the error
   * - ``--tlb-latency MIN:MAX``, ``--tlb-random``
     - L2 TLB response latency, 5 by default, and random request ready
   * - ``--tlb-access-fault VA[:N]``
     - access fault instead of a translation on the first N walks of the
       page at VA (1 by default). The run fails unless one of them ends in
       a restart
   * - ``--interrupts N``
     - interrupt flushes after N instructions chosen at random
   * - ``--straddle-interrupts N``
     - N more interrupt flushes, each after an instruction that the trace
       follows with a 32-bit instruction in halfword 15 of a lower window,
       chosen at random among them, so that each restart is at such an
       instruction
   * - ``--reset-at CYCLE``
     - reset in mid-traffic at CYCLE, or with ``random`` up to 20 cycles
       after a random record from 10% to 60% of the trace retires. A run
       that ends before its reset fails
   * - ``--ready-after-reset``
     - keeps ``rename_ready``, ``axi_arready`` and ``ptw_req_ready`` high
       from each reset until that port's first transfer
   * - ``--watchdog N``
     - fails after N cycles without a retirement, 20,000 by default
   * - ``--max-cycles N``
     - fails after N cycles, 20,000,000 by default
   * - ``--port-log FILE``
     - writes every top-level port, inputs then outputs, in hex once a cycle
       with the clock low, for the netlist replay (Build and test flow,
       Netlist simulation)
   * - ``--min-uops-per-cycle X``
     - fails when the run delivers fewer micro-ops per cycle
   * - ``--min-uopc-hit-rate P``
     - fails when the micro-op cache hit rate of record (see Figures) is
       below P percent or cannot be measured
   * - ``--uopc-window PC:N``
     - fails when a micro-op whose pc lies in the aligned window at PC
       retires without ``from_uopc`` after the first N passes through the
       window, or when none retires after them. A pass starts when a
       micro-op of the window retires after one outside it
   * - ``--uopc-window-cold PC:N``
     - fails when a pass through the aligned window at PC begins with a
       micro-op from the micro-op cache, or when fewer than N passes were
       checked. A pass starts as for ``--uopc-window``
   * - ``--uopc-fused-entry PC:N``
     - PC is the first instruction of a fused pair. Fails when a block that
       starts at the pair's second instruction comes from the micro-op
       cache while no block that starts there has come from the decoders
       since the last fence.i, sfence.vma or satp write, and when fewer
       than N such blocks came from the decoders after an entry at PC into
       the window copy. The option may be given more than once
   * - ``--min-uopc-switches N``
     - fails when fewer than N micro-op cache lookups differ in outcome from
       the lookup before them, or when the events cannot be measured
   * - ``--check-uopc-redirect``
     - fails when no restart hits in the micro-op cache
   * - ``--min-count EVENT:N``
     - fails when an event was counted fewer than N times, so that a run
       whose case never occurred cannot pass. The events are the pulses of
       ``perf_uopc_hit``, ``perf_uopc_miss``, ``perf_icache_miss``,
       ``perf_early_redirect``, ``perf_override`` and ``perf_mispredict``
       (``uopc_hit``, ``uopc_miss``, ``icache_miss``, ``early_redirect``,
       ``override``, ``mispredict``), the micro-op cache mode switches
       (``uopc_switch``), restarts that hit (``uopc_restart_hit``), restarts
       through the decoders with an I-cache hit (``decoder_restart_hit``),
       restarts held at rename (``restart_held``), decoder restarts with an
       I-cache hit at a 32-bit instruction in halfword 15 of a lower window
       by a mispredict (``straddle_mispredict``) and by an interrupt
       (``straddle_interrupt``), decoder restarts with an I-cache hit while
       reads of other lines are in flight (``restart_beside_fill``), access
       faults from injected
       AXI read errors that the back end retries (``access_fault_restart``),
       restart blocks whose state was compared with the model
       (``restart_checked``), exact loop overlay slots compared after them
       (``loop_slot_checked``), cycles with the FTQ full (``ftq_full``, see
       Figures), and three miss causes of the
       observer (``uopc_miss_bypassed``, ``uopc_miss_replaced``,
       ``uopc_miss_removed``, see Microarchitecture, Micro-op cache, Miss
       causes). The option may be given more than once
   * - ``--check-restart-held``
     - fails when no restart's first correct-path micro-op waits at rename
       (see Invariants)
   * - ``--no-uopc-redirect-limit``
     - does not hold restarts that hit in the micro-op cache to 8 cycles.
       A run that names it gives its reason in the run list
   * - ``--useful-reset-period N``
     - fails unless the harness was built for a useful reset every N
       allocations (see Run list), when no useful reset sweep runs, or when
       an update waits for a sweep
   * - ``--max-mpki-gap P``
     - fails when the run's conditional MPKI is more than P percent above
       the model's
   * - ``--early-redirect-once PC``
     - counts the early redirects that predecode raises for the block at
       PC (or PC + 2 after a straddle), by pass through its window, and
       fails on one after the first pass or when there is none. A pass
       starts when a micro-op of the window retires after one outside it.
       ``clw_early_redirect_observer``, bound into ``clw_predecode``,
       reports each redirect with the start PC of its block

The process exits with 0 on ``PASS`` and 1 on ``FAIL``. The first 20 errors
are printed as ``error: cycle N: TEXT`` in the order they were found. The
count of errors and the first one follow on one line, and the last line
names the run.

Back-end model
--------------

The harness reads the commit log that ``make programs`` writes: Spike's
``-l --log-commits`` output from the ELF entry to the store to ``tohost``,
with commit lines and exception lines only. A trap appears as an exception
line with its epc after the last retired instruction, and a privilege change
as a new privilege field on the next commit line. Stores, register writes
and CSR writes are read from the commit lines.

The trace is turned into the stream that rename must deliver: every
retired instruction in order, and after a trap the instruction at the
trap's epc, which is delivered but never retires. Each micro-op taken at
rename is matched against the next stream entry.

- The pc must be the entry's pc. A fused micro-op (``inst_count`` 2) covers
  two entries, and the second half of a cracked AMO (``inst_count`` 0)
  follows its first half with the same pc.
- Every field is compared with the decoder model's micro-op for the same
  instructions (``clw_decode_group``), with the delivered ``ftq_idx``,
  ``eob`` and predictions. Where the next instruction is in the same block,
  it is decoded in the same group, so a missed fusion is found.
- ``ftq_idx`` stays the same until ``eob``, and the block after ``eob`` has
  the next FTQ index.
- A control transfer gets its real direction and target from the trace
  (``clw_model_outcome``). The misprediction is decided from ``pred_taken``
  and ``pred_target``.

A micro-op that mispredicts, traps, or precedes a flush ends the path.
Every micro-op taken after it is discarded until its redirect is sent, and
so is every lane taken in the cycle of any mispredict or flush (Interface,
Rename lanes).

With ``--wrong-path-resolve``, control transfers taken behind a path end
are held too and resolved with a random direction and target, as a back end
running ahead on the wrong path would. They never retire. A wrong-path
mispredict redirects the front end to another wrong path, and no younger
wrong-path resolution follows it. None is sent in the cycle of a
correct-path mispredict, and all are dropped at the real redirect.

Each micro-op completes a random number of cycles after rename. Control
transfers are resolved in random order, at most two a cycle, no later than
the cycle of their retirement. Port 0 takes the oldest ready one in half the
cycles, so the retirement head does not starve. Retirement is in order, up to 8 lanes a cycle,
and takes both halves of a cracked AMO together. Stores of a retired
instruction are written to memory from the trace.

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - trace event
     - flush kind
     - when, and restart pc
   * - trap (exception line in the log)
     - exception, or privilege change when the handler runs at another
       privilege
     - when the trapping instruction reaches the head, to the handler. The
       instruction does not retire
   * - ``mret``, ``sret`` and other breaks without a trap
     - privilege change
     - after it retires, to the next instruction
   * - ``fence.i``
     - fence.i
     - after it retires, to the next instruction
   * - ``sfence.vma``
     - sfence.vma, with ``rs1`` and ``rs2`` values tracked from the log's
       register writes
     - after it retires, to the next instruction
   * - CSR write to ``satp``
     - satp write
     - after it retires, to the next instruction
   * - ``--interrupts``
     - interrupt
     - after the chosen instruction retires, to the next instruction
   * - access fault on a line given to ``--rresp-error`` or a page given
       to ``--tlb-access-fault``
     - exception
     - when the exception micro-op reaches the head, to its own pc

``csr_priv`` and ``csr_satp`` change in the cycle of the flush that names
them. Interrupts are never placed after the head of a fusion pair or on an
instruction that already flushes. They are marked on the commit records
(``trap``, with ``trap_epc`` the next pc) before the run, so the model sees
the same break in the stream.

The access-fault restart stands for a handler that returns at once. It
keeps the architectural stream equal to Spike's while the error path is
exercised. An exception micro-op anywhere else, where Spike retired the
instruction, is an error.

``--reset-at`` holds ``rst_n`` low for 4 cycles in mid-traffic. The memory
keeps every retired store, the AXI and L2 TLB models drop what they hold,
and the back end drops every micro-op it holds. ``boot_pc`` is the next
instruction to retire, and the lockstep model is reset there, because the
front end restarts with cleared history and swept tables. In every reset
cycle and in the first cycle after release, ``rename_ready``,
``axi_arready`` and ``ptw_req_ready`` are high, so any transfer the front
end offered would be taken and flagged.

Directed back-end cases
-----------------------

Five options place cases from the design review and the Interface notes
(Meeting requests) at the top level. Each run that uses one fails when the
case never occurred.

- ``--resolve-at-retire`` keeps every control transfer unresolved until it
  reaches the head of the back end, then sends its resolution on a free
  port in the cycle it retires. With ``--flush-at-mispredict-retire`` only
  mispredicts wait, and every Nth of them retires together with an
  interrupt flush. That flush has the same restart pc and expected state as
  the mispredict, so the state check covers history, path history and the
  return stack after it. These flushes are not marked on the commit
  records, which only changes the block boundaries of the model, never its
  history or return stack.
- ``--interrupt-ftq-full`` stops retirement at an interrupted instruction.
  The harness cannot see the FTQ, so it counts delivered blocks instead.
  Once a block 47 entries after the head's block has been delivered, while
  the head block is unretired, all 48 entries are allocated. The
  instruction then retires and the interrupt flush follows. Rename is not
  limited by the reorder buffer while it waits, and it gives up after
  4,000 cycles, which is counted and printed.
- ``--double-mispredict`` resolves the oldest wrong-path control transfer
  held, with an outcome chosen to mispredict, in the cycle of a
  correct-path mispredict. The older must win, so the stream and state
  checks fail if the design follows the younger. The Interface notes allow
  a wrong-path resolution beside a mispredict in one cycle (Resolutions).
- ``--ready-after-reset`` holds every ready input high through reset and
  the init sweep, so the first transfer offered on each port after a reset
  is taken in that cycle. The back end holds nothing after a reset, so no
  resolution, retirement or flush is sent then. The harness fails a run
  when anything is offered while ``rst_n`` is low, and the port checker
  fails one that offers before the sweep ends. The cycle of each port's
  first transfer after the last reset is printed.

Memory, AXI and L2 TLB models
-----------------------------

The RAM is 256 MiB at 0x80000000, the size given to Spike. Reads outside it
answer DECERR on every beat, and page walks that touch it give an access
fault.

The AXI model checks each AR against the Interface notes (``arlen`` 3,
``arsize`` 4, WRAP, 16-byte aligned address, ID not outstanding). It copies
the line when AR is accepted and returns the four beats from the requested
beat, wrapping, after the chosen latency. A beat with an error carries
``0xdead....`` data, so a design that used it would fail the byte check.

The L2 TLB model takes one request at a time, holding its ready low while
busy. It walks the page table of the privileged spec for Sv39 or Sv48 from
the root PPN that ``csr_satp`` held at acceptance. Like Spike it faults on
reserved bits 63 to 54, on ``W`` without ``R``, on a misaligned superpage
and on ``D``, ``A`` or ``U`` set in a pointer. ``X``, ``U`` and ``A`` of the
leaf are returned for the ITLB to check.

Invariants
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - invariant
     - how it is checked
   * - retired stream equals Spike's
     - every micro-op taken on the correct path matches the next stream
       entry, and the run passes only when the last record has retired
   * - state after a redirect
     - each mispredict and flush records the model's state after the
       redirecting instruction, or after the last retired one for a flush.
       When ``clw_bp.bp_obs_restart_s0`` shows a block at that pc, two or
       more cycles later, ``bp_obs_ghist_s0``, ``bp_obs_path_s0``,
       ``clw_ras.ras_obs_tos`` and ``ras_obs_stack`` must equal it. No such
       block within 1,000 cycles is an error
   * - loop overlay after a redirect
     - one cycle after that block, every valid and exact slot of
       ``clw_loop.loop_obs_overlay`` whose entry the model holds valid, with
       the same tag and a confidence of 1 or more, must hold the model's
       iteration. The model's loop entries for this check include the
       executed slots of the block still open in the model, because the
       model trains a block only when it closes
   * - no stale bytes
     - every micro-op taken at rename, wrong path included, must carry an
       ``inst`` that memory held at its physical address at some point since
       the last fence.i. With translation on, the harness walks the page
       table itself and also requires an exception micro-op where the fetch
       must fault. Translated fetches are not checked between a store to a
       page-table page and the next sfence.vma or satp write
   * - redirect latency
     - from the cycle a mispredict or flush is sent to the first cycle in
       which the first correct-path micro-op is valid at rename, that is the
       first micro-op that matches the trace. The restart block is the first
       block looked up in the micro-op cache two or more cycles after the
       request, and its outcome sorts the redirect. A restart that hit must
       show that micro-op within 8 cycles, unless the run names
       ``--no-uopc-redirect-limit``. A restart that missed must show it
       within 12 cycles unless a line it needs is missing from the I-cache
       or the ITLB (see Decoder restarts and the I-cache). Restarts that
       the back end delays are counted under their own heading, as given
       below
   * - progress
     - a retirement at least every ``--watchdog`` cycles
   * - mispredict events
     - in a run without a reset, ``perf_mispredict`` pulses once for every
       cycle with a mispredict and no flush, wrong-path ones included
   * - fetch events
     - in a run without a reset, ``perf_icache_miss`` pulses once for every
       demand read (AXI IDs 0 to 3), up to 4 more for fill buffers whose
       read had not been sent when the run ended, and ``perf_prefetch_hit``
       pulses no more often than prefetch reads (IDs 4 and 5) were sent

The lockstep model is stepped when an instruction is first delivered, and
keeps the state after every record that is delivered and not yet retired.

A lane that rename does not take holds its micro-op until it is taken or a
mispredict or flush is sent, so the harness keeps, for each lane, the first
cycle of its micro-op and ends the latency there. The back end can delay the
first correct-path micro-op in three ways, and the run prints each count on
the line ``restarts the back end delayed``:

- held at rename. The micro-op was valid with ``rename_ready`` low and was
  taken later. The latency still ends in its first valid cycle and is
  checked.
- dropped at rename. A newer mispredict or flush was sent in a cycle in
  which lane 0 held the restart pc, so the back end dropped the lane as the
  Interface notes require. The latency ends in that lane's first valid
  cycle and is checked.
- overtaken. A newer mispredict or flush was sent before the micro-op was
  valid at rename. The run fails if the restart's limit had already passed
  by then.

Decoder restarts and the I-cache
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A restart through the decoders has its 12-cycle limit only with an I-cache
and ITLB hit. The harness cannot see the arrays, so it keeps what the ports
show. A restart block needs the line of the restart pc. It also needs the
next line when its window is the upper half of the line and the traced
path from the restart pc reaches a 32-bit instruction at halfword 15 of
that window without a taken transfer. After a reset, when the trace has no
record at the restart pc, the bytes in memory decide as if nothing were
taken.

The restart is exempt from the limit when, for any line it needs, one of
these holds in the redirect cycle, after the fence.i or sfence.vma of that
cycle has acted:

- translation is on and no entry that the harness keeps covers the page.
  An entry is added for every L2 TLB response without a fault, unless an
  sfence.vma or satp write came between the cycle before the request was
  first offered and the response (Fetch, ITLB). sfence.vma removes the
  entries that match its operands, and a reset removes all.
- the line's newest AXI read since the last fence.i or reset is still in
  flight, took an error, was poisoned by a fence.i, or returned its last
  beat less than 2 cycles before, so the line is still in its buffer.
- the line's newest read was a prefetch and no micro-op from the decoders
  with a pc in that line has been taken at rename since the read was
  accepted, so no demand access is known to have taken the prefetch
  buffer. A line taken this way counts as cached 2 cycles after that
  micro-op, or after the last beat when that is later.

Replacement is the one thing the harness cannot follow, because the
pseudo-LRU state and the ITLB's round-robin pointer depend on hits that
the ports do not show. A set that has taken more than 8 clean reads since
the last fence.i or reset may have replaced a line, and an ITLB that has
taken more than 48 fills since its entries were last removed may have
replaced a page. In those cases only, a restart is also exempt when, from
the redirect cycle to the 12th cycle after it, a read of a needed line is
in flight or offered on AR, or a walk of its page is in progress or
offered. That read or walk is the restart block's own miss. Because one
walk runs at a time, every cycle in which the L2 TLB port holds or offers
a walk of another page moves the end of the walk window to 12 cycles after
that cycle. Likewise the AR register holds one read until ``axi_arready``,
so every cycle in which AR offers a read of another line moves the end of
the read window to 12 cycles after that cycle. Nothing else exempts a restart, so reads and walks of other
lines and pages, demand or prefetch, leave it its limit.

Where the harness cannot be sure, the rule counts a line or page as
present, so that a real hit is held to the limit. Two cases lean the
other way, and both are noted below.

- A replaced line or page counts as present until its read or walk is
  seen. A line that hits is touched in the pseudo-LRU, and no line write
  is chosen in the six cycles after the redirect (Fetch, Arrays), so a
  read that the hit itself leaves behind comes after the 12th cycle and
  is not counted. The restart of a replaced line whose own read waits
  past the 12th cycle for a fill buffer is held to the limit and fails. For the ITLB this argument is weaker.
  A walk already in flight at the redirect can fill the entry that the
  restart block has just used, and a younger block on the same page then
  walks it again within the walk window. This can exempt a real hit, and
  only in a run past 48 fills.
- A complete fill is counted as written at the earliest cycle the line
  write allows. A later write leaves the block reading the fill buffer,
  which the Fetch notes give the latency of a hit.
- A prefetch that a demand access took counts from a micro-op of its
  line seen at rename, which comes a few cycles after the take. A take
  whose micro-ops are all killed before rename leaves the line counted
  as a miss until the next one. This case is lenient.

Port checker
------------

``clw_port_checker`` keeps a list of the micro-ops that the back end holds:
every lane taken outside a kill cycle, until it retires, a mispredict older
than it is sent, or a flush.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - assertion
     - rule
   * - ``rename_contiguous``
     - valid lanes are contiguous from lane 0
   * - ``rename_hold``
     - a valid lane not taken stays valid and unchanged, unless a mispredict
       or flush is sent
   * - ``rename_quiet_after_kill``
     - no valid lane in the cycle after a mispredict or flush
   * - ``exception_last_lane``, ``exception_ends_path``
     - no valid lane above an exception micro-op, and none from the cycle
       after one is taken until a flush or a mispredict older than it is
       sent, that cycle included (Interface, Exceptions)
   * - ``rename_after_init``, ``ar_after_init``, ``ptw_after_init``
     - nothing offered before the init sweep ends
   * - ``backend_after_init``
     - no resolution, retirement or flush during the sweep
   * - ``resolve_held``
     - a resolution names a held control transfer, so it arrives no later
       than its retirement and never for a dropped micro-op
   * - ``resolve_not_younger``
     - no resolution younger than a mispredict on the other port
   * - ``retire_in_order``, ``retire_resolved``, ``retire_not_younger``
     - retirements follow delivery order, every control transfer was
       resolved first, and nothing younger than a mispredict retires
   * - ``ar_stable``, ``ar_wrap_line``, ``ar_id_free``
     - AR holds until ready, is a wrapping line burst, and reuses no ID
       before its last beat
   * - ``r_ready_high``, ``r_expected``, ``r_last_fourth``, ``r_resp_known``
     - R channel rules, which also check the AXI model
   * - ``ptw_stable``, ``ptw_one_outstanding``, ``ptw_resp_expected``
     - L2 TLB request holds until ready, one outstanding, one response each

The rule that a flush follows the retirement of the last micro-op it
follows needs the trace, so the back-end model keeps it by construction.

Figures
-------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - figure
     - meaning
   * - micro-ops per cycle
     - micro-ops retired over the cycles from the first rename transfer to
       the last retirement
   * - blocks per cycle
     - blocks predicted a cycle, counted as the FTQ blocks that retire at
       least one micro-op, over the same cycles. The harness starts a block
       at every retired micro-op whose ``ftq_idx`` differs from that of the
       micro-op retired before it, because consecutive blocks never share
       an index. Blocks on a wrong path and blocks dropped before any
       micro-op retired are not counted, so in a loop without mispredicts
       the figure equals the FTQ allocations a cycle. The micro-ops a block
       are printed beside it
   * - FTQ full
     - cycles in which ``clw_ftq.ftq_bp_room`` is 0 after the init sweep,
       as reported by ``clw_ftq_observer``. The FTQ also gives no room in the
       cycle of a restart, so every redirect adds at most one cycle
   * - conditional MPKI
     - retired conditional branches whose delivered ``pred_taken`` was
       wrong, per 1,000 retired instructions, beside the model's over the
       whole trace
   * - redirect latency
     - worst and mean for the decoder path with an I-cache hit, with a
       miss, and for micro-op cache hits, ending at the first correct-path
       micro-op at rename (see Invariants)
   * - override bubbles
     - two per ``perf_override`` pulse
   * - FTQ commits per cycle
     - blocks committed over the same cycles as micro-ops per cycle, and
       the cycles with two commits, reported by ``clw_ftq_observer``
       through DPI
   * - micro-op cache hit rate
     - the figure of record: the share of retired micro-ops that carry
       ``from_uopc``, from reset to the end of the run, first pass
       included. The back-end model keeps each micro-op's bit and counts it
       by source only when the micro-op retires against the trace, so
       wrong-path micro-ops and micro-ops written into the queue and then
       flushed are not counted. The run fails when the instructions that the
       counted micro-ops complete differ from the trace's. Nothing is left
       out as warm-up
   * - micro-op cache rate per lookup
     - from ``perf_uopc_hit`` and ``perf_uopc_miss``, one pulse per block
       taken from the FTQ, killed blocks included. Both pulsing in one cycle
       means they are not driven, and the harness says so. This was the
       figure of record before the count at retirement
   * - micro-op cache share at rename
     - the share of micro-ops taken at rename that carry ``from_uopc``,
       wrong path and kill cycles included
   * - micro-op cache mode switches
     - lookups whose outcome differs from the lookup before them. Lookups
       pulse in FTQ order, and those of killed blocks can only add switches
   * - micro-BTB hit rate
     - not observable at the ports or observation points
   * - I-cache misses
     - ``perf_icache_miss`` and ``perf_prefetch_hit`` pulses, with the AXI
       reads of each kind and those that took an error

``--model-only`` prints the model's instruction, micro-op, block and
mispredict counts, its conditional MPKI and its fusion and cracking counts.

Test list
---------

``make test_top`` runs every line of the run list described under Programs
(``dv/tests/cases/top.list``), each as its own result, and keeps each run's
output in ``build/harness/runs/``. A run that exits without its own result
line gets a ``FAIL`` line. The runs with default traffic, with or without
``--min-uops-per-cycle``, then form the suite for ``top_target_mpki``,
which passes when the suite's conditional MPKI is within 3% of the model's
over the same runs.

Known failures
~~~~~~~~~~~~~~

A failing run or bench result is known only when a row of kind
``failing test`` in the Known issues names it and its reason gives the
expected error as ``fails with`` followed by a literal in double back
quotes. ``scripts/test_summary`` then collects the error lines printed
for that result since the previous result or run heading (lines that
start with ``error:`` or ``ERROR`` or hold Verilator's ``%Error``). The
result prints ``KNOWN`` when every one of them, the first included,
contains the literal, and when the harness's error count equals the
number printed. A row without the literal, a result without an error
line, or any error that lacks the literal fails the target as usual.
The literal can hold the figure, so a moved figure fails as well.

Programs
--------

The top-level runs execute small bare-metal RV64GC programs from ``sw/``.
``make programs`` assembles and links each one with riscv64-unknown-elf-gcc
and runs it on Spike to make the commit trace that the back-end model
replays. Every program checks its own results and ends through the HTIF
``tohost`` word, so a wrong result already fails in Spike. The target fails
when a program writes a failure code, when Spike fails, or when the trace
never reaches ``tohost``.

Build
~~~~~

- Flags are ``-march=rv64gc_zba_zbb_zbs -mabi=lp64d -mcmodel=medany``, with
  linker relaxation off, so every instruction sits at the window offset that
  the source gives it.
- ``sw/link.ld`` links the image at 0x8000_0000, where ``_start`` is the
  entry. ``tohost`` is at 0x8000_1000 in every program.
- ``sw/start.S`` points ``mtvec`` at a handler that fails the run, opens
  PMP region 0 over all memory for S and U, enables the FPU, sets the stack
  and calls ``main``, which returns 0 for a pass.
- A program ends by storing ``code * 2 + 1`` to ``tohost``, so 1 is a pass.
- Spike runs as ``spike -l --log-commits --isa=rv64gc_zba_zbb_zbs
  -m0x80000000:0x10000000 NAME.elf``. Spike needs ``dtc`` (Debian package
  device-tree-compiler) on the path.
- The outputs are ``sw/NAME.elf``, ``sw/NAME.commits`` and the listing
  ``sw/NAME.dump``, all git-ignored.

Trace format
~~~~~~~~~~~~

``sw/commits.awk`` reduces Spike's log to commit lines and trap lines. The
trace starts at the first commit at ``_start`` and ends with the store to
``tohost``. Spike's boot ROM at 0x1000 (five instructions), the disassembly
lines of ``-l``, the symbol lines (``>>>>``) and the spin loop after the
final store are dropped.

A commit line reads ``core   0: P 0xPC (0xINST)`` followed by the writes of
the instruction:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - field
     - meaning
   * - ``P``
     - privilege of the instruction, 0 for U, 1 for S, 3 for M
   * - ``0xPC``
     - virtual address, 16 hex digits
   * - ``0xINST``
     - raw encoding, 4 hex digits for RVC (not expanded) and 8 otherwise
   * - ``xN 0xV``, ``fN 0xV``
     - integer or floating-point register write
   * - ``cNNN_name 0xV``
     - CSR write, with the CSR number in decimal (``c384_satp``)
   * - ``mem 0xA``
     - load from virtual address ``A``
   * - ``mem 0xA 0xV``
     - store to ``A``, 2, 4, 8 or 16 hex digits for 1, 2, 4 or 8 bytes

A trap adds ``core   0: exception trap_NAME, epc 0xEPC``, followed by
``core   0:           tval 0xT`` when the trap writes tval (every fault, but
not ecall). An instruction that faults on fetch or decode has no commit
line, and the next commit line is the first instruction of the handler.
Lines from the ``page_fault``, ``sv39`` and ``smc`` traces (a page fault
and the first two instructions of its handler, the second a load, a satp
write, an sfence.vma with operands, and a store to code followed by
fence.i):

.. code-block:: text

   core   0: 1 0xffffffc080002026 (0x8282)
   core   0: exception trap_instruction_page_fault, epc 0x0000000010008000
   core   0:           tval 0x0000000010008000
   core   0: 3 0x00000000800020f4 (0x0000e297) x5  0x00000000800100f4
   core   0: 3 0x00000000800020f8 (0x2742b283) x5  0x0000000080010000 mem 0x0000000080010368
   core   0: 3 0x0000000080002140 (0x18039073) c384_satp 0x8000100000080011
   core   0: 1 0xffffffc080002098 (0x13de0073)
   core   0: 3 0x000000008000202c (0x00732023) mem 0x0000000080002180 0x00200513
   core   0: 3 0x0000000080002030 (0x0000100f)

The traces hold no interrupts. Every store that writes code or a page table
is made in M-mode, so its address in the trace is physical. The paged
programs build their page tables at run time, so the L2 TLB model walks
tables that exist only through the stores of the trace.

Program list
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 66 18

   * - program
     - content
     - instructions
   * - ``loops``
     - 8 windows of 8 instructions, each ending in a taken jump or branch
       to the window 3 places on, repeated 14,000 times
     - 896,034
   * - ``loops_short``
     - the same loop, 300 times
     - 19,233
   * - ``ubtb16``, ``ubtb32``, ``ubtb40``
     - the same loop over 16, 32 and 40 windows
     - 192,033 each
   * - ``rvc_loop``
     - 16 mostly compressed windows of 9 to 12 instructions, each ending in
       a taken transfer
     - 201,629
   * - ``uop3k``
     - a loop of 272 windows of 11 instructions (2,992 in all), every
       fourth window ending in a taken jump, 30 times
     - 89,877
   * - ``uop3k_alternate``
     - a loop of 2,994 instructions at ``0x8001_0000``, 70% compressed, in
       runs of 6 to 30 that each end in a forward branch over 0 to 3
       instructions, taken on odd passes and not taken on even ones, 25
       times. ``sw/uop3k_alternate.py`` writes it from seed 3000
     - 72,002
   * - ``uop3k_alternate_1`` to ``_3``
     - kernels of the same shape from generator seeds 1 to 3, 30 times
     - 86,260, 86,020 and 86,125
   * - ``straight``
     - 64 windows of eight 32-bit instructions with only the loop branch
     - 102,428
   * - ``loop_exit``
     - a three-instruction loop whose exit path continues in the same
       window, 400 exits
     - 10,231
   * - ``calls``
     - recursion to depths of 1 to 64, mutual recursion, calls through x5,
       ``c.jalr`` and ``c.jr``, and a coroutine swap of x1 and x5
     - 65,453
   * - ``indirect``
     - a dispatch loop through a table of 8 handlers, and indirect calls
       with an offset and with a link in a3
     - 75,943
   * - ``rvc``
     - compressed code with 32-bit instructions at window offset 30:
       straight-line inside a line and across a line end, a taken jump and
       a taken back-edge that straddle, and a jump target at offset 30
     - 7,304
   * - ``fusion``
     - lui and addi, auipc and jalr, the same pairs with another rd or
       another rs1, addiw after lui, and pairs at each word offset of a
       window
     - 205
   * - ``fusion_carry``
     - 49 lines, each ending its upper window in a pair whose second
       instruction starts at halfword 15 and runs into the next line:
       lui and addi, c.lui and addi, auipc and jalr, the same with another
       rd, lui and addi with another rs1, lui and addiw, auipc and addi.
       A line is entered straight, by a jump to halfword 8 of the window,
       by a random branch to the head, by a random branch just before the
       head whose taken path jumps back to it, or by a call that returns to
       the head, with 32-bit or compressed filler. 32 passes, with fence.i
       every eighth pass and a call to each line of 32 KiB of returns four
       passes later
     - 62,840
   * - ``smc``
     - stores to code that already ran, then fence.i: a routine, a loop
       body, the instruction right after the fence.i, a compressed
       instruction and a 32-bit instruction across a window end
     - 317
   * - ``sv39``, ``sv48``
     - S-mode and U-mode code under page tables built in M-mode: 512 GiB,
       1 GiB and 2 MiB pages, a straddle onto a page missing from the ITLB,
       a taken jump that straddles a page, sfence.vma with operands, and
       satp writes between two ASIDs
     - 2,630 and 3,171
   * - ``page_fault``
     - fetch from an unmapped page, a page without X, a U page from S, an S
       page from U, a page with A clear, fall-through into an unmapped page,
       a straddle into an unmapped page, a PPN at 2^36 and a return to an
       unmapped page
     - 2,391, 9 traps
   * - ``noncanonical``
     - jumps to non-canonical PCs and fall-through into the hole under Sv39
       and Sv48, and PCs at or above 2^48 in M-mode and under Bare
     - 4,834, 10 traps
   * - ``itlb_sweep``
     - S-mode calls to one function on each of 64 pages mapped by 4 KiB
       leaves, twice over, so the 48-entry ITLB must replace entries
     - 1,227
   * - ``illegal``
     - reserved 32-bit and RVC encodings, Zbc and Q instructions, an illegal
       word across a line end and one at a branch target
     - 367, 11 traps
   * - ``amo``
     - every AMO as word and double with its result checked, rd equal to rs1
       or rs2, rd x0, six AMOs in a row, an AMO last in its window and
       before a taken branch, and an LR and SC loop
     - 261
   * - ``isa``
     - every RV64IMAFD, Zba, Zbb and Zbs instruction and every RVC form
       that is legal in M-mode except c.ebreak, each with its result
       checked, csrrw to csrrci on mscratch, the fences, and ecall and
       ebreak through a handler of its own
     - 1,605, 2 traps
   * - ``uopc_straddle``
     - two pairs of windows joined by a 32-bit instruction at offset 30,
       48 rounds. Before the first pair runs, 16 chunks 4 KiB apart evict
       the line that its second window spills into, so a cached window
       hands over to a decoded one. Before the second pair, 16 chunks
       evict the first window's own line, so a decoded window hands over
       to a cached one
     - 5,651
   * - ``uopc_loop_exit``
     - loops of 3, 4 and 2 passes (32-bit, RVC, and a head in mid-window
       whose exit path straddles), 256 times, with fence.i on every fourth
       pass so that each loop block is filled again while its back-edge is
       predicted taken
     - 14,948
   * - ``uopc_smc``
     - stores to a 32-bit word, an RVC halfword and a straddling word of
       routines that ran 8 times since the last patch, 16 patches. A loop
       that patches the word right after its fence.i while the blocks
       behind it hit, and one whose fence.i ends the window so that the
       restart block starts with the patched word, 48 passes each
     - 4,257
   * - ``uopc_satp``
     - 8 rounds of 16 S-mode calls to 0x1000_5000 under root A (return at
       offset 4) and then root B (return at offset 8), with a satp write
       before each
     - 3,894
   * - ``uopc_redirect``
     - 3,000 passes of a loop that takes one of two paths on a xorshift
       bit, so about half its branches mispredict into cached blocks
     - 46,508
   * - ``uopc_evict``
     - 1,500 passes of a loop in I-cache set 9 that calls one of nine
       routines 4 KiB apart in the same set, so every pass evicts a line of
       that set while the loop's own micro-op lines must keep hitting. The
       run requires a hit rate of 50%, which the whole-set clear of an
       eviction would not reach (25.65%)
     - 16,532
   * - ``uopc_ends``
     - 1,500 passes through one window whose block ends at a taken
       branch at halfword 1, at a taken branch at halfword 7 or at the
       window end. The first 8 passes run to the window end, and the
       later ones take the three ends in turn
     - 30,075
   * - ``uopc_set_churn``
     - a loop of five short blocks in one line (micro-op cache set 19),
       one of them behind a 32-bit instruction at offset 30, that calls a
       routine on one of 12 pages at the same page offset on every pass,
       entered at each of the 16 halfwords of its first window in turn,
       768 passes
     - 20,515
   * - ``uopc_fall_churn``
     - 512 passes of a loop that calls a routine on one of 4 pages at the
       page offset of set 19, entered at each halfword of its first
       window in turn, which falls through into its second window
     - 12,835
   * - ``uopc_evict_hot``
     - 1,200 passes of a loop of short blocks in one line (set 28), whose
       every fourth pass calls a chain of 10 jumps at the same page offset
       on other pages, so the loop's own I-cache line is evicted
     - 24,637
   * - ``uopc_redirect_set``
     - 3,000 passes that branch twice on random bits into one of four
       paths, all in set 12, one ending in a straddling instruction
     - 122,331
   * - ``uopc_smc_hot``
     - 300 passes that call a routine in set 23 three times, patch its
       ``addi`` immediate, run fence.i and call it three times more
     - 14,738
   * - ``uopc_priv``
     - 400 rounds that mret into one VA in S-mode and then in M-mode, where
       an Sv39 leaf maps the S-mode view of that page to another page
       holding other code with the same block starts
     - 18,463, 800 traps
   * - ``restart_straddle``
     - 400 passes, each after an ``sfence.vma``, of two rounds of visits to
       five lines, each entered at halfword 12 with a branch on a random
       bit to a 32-bit instruction at halfword 15 of the lower window. Two
       of those instructions share their BTB entry with a block 64 KiB on
       that is taken at halfword 15
     - 58,384
   * - ``uopc_inclusion``
     - 300 passes, each of which writes eight lines of one I-cache set that
       the set does not hold and then runs a window of that set from its
       start, every step entered by an ``mret``
     - 97,097
   * - ``restart_beside_fill``
     - 500 passes, each after an ``sfence.vma``, that call eight lines of
       one I-cache set and visit four lines ending in a branch on a random
       bit to a far line of that set, followed by a 32-bit instruction at
       halfword 15 of the upper window
     - 38,034
   * - ``restart_override``
     - 400 passes, each of which enters a 32-bit branch at halfword 15 of
       an upper window by an ``mret`` to M-mode and another by an ``mret``
       to U-mode, each after an ``sfence.vma``, with both branches taken on
       odd passes
     - 13,638
   * - ``uopc_fused_entry``
     - 300 passes, each after an ``sfence.vma``, over three windows with
       ``lui`` + ``addi``, ``auipc`` + ``jalr`` and ``c.lui`` + ``c.addi``
       at halfword 2, each run from halfword 0 and entered by ``mret`` at
       both instructions of its pair
     - 30,333
   * - ``fusion_window_end``
     - 200 passes over eight routines, each with a window that ends in a
       ``lui`` or ``auipc`` pair that the window end splits, or in a
       ``lui`` pair that fuses and ends in the next window
     - 39,851
   * - ``uopc_exception_illegal``, ``uopc_exception_access``,
       ``uopc_exception_page``
     - a loop at 0x8000_1000 whose branch is taken 6 to 15 times a pass into
       a window that hits in the micro-op cache, and whose 300 exits run
       into an illegal word, into a line whose reads fail, or in S-mode into
       a page whose execute permission an ``sfence.vma`` removed after 8
       exits
     - 44,660, 300 traps; 37,775; 46,454, 301 traps
   * - ``uopc_kill_evict``
     - 300 passes of six calls through a table to one of ten chunks chosen
       at random, each in I-cache set 13 of its own page and spilling into
       set 14, with a branch on the pass parity and two on random bits, a
       32-bit ``add`` that straddles into the upper window and one that
       spills into the next line
     - 71,030
   * - ``uopc_kill_smc``
     - 300 passes that call five of ten lines in the two I-cache sets of a
       routine, patch the immediate of its spilling ``addi`` and run fence.i behind
       a branch on a random bit, then call the routine three times
     - 46,835
   * - ``uopc_skip_entry``
     - 400 passes over eight upper windows that begin with the tail of a
       straddling ``addi``, entered in turn at halfwords 1, 6, 0 and 2, with
       a fence.i every fourth pass
     - 64,531
   * - ``sort``
     - quicksort of 600 keys with insertion sort below 8 keys, checked for
       order and against the sum and exclusive or of the keys
     - 64,620
   * - ``search``
     - 1,500 binary searches over 512 sorted keys and 1,500 lookups in a
       1,024-slot linear-probing hash table, about half of each missing,
       checked against the expected hit count
     - 221,614
   * - ``interp``
     - a stack bytecode interpreter with switch dispatch running Collatz
       step counts and gcd by subtraction, checked against the same
       results computed in C
     - 252,929
   * - ``runs``
     - run-length encoding of 6,000 skewed bytes, decoded and compared,
       with the run count checked against the byte changes
     - 255,133
   * - ``tree``
     - a binary search tree of 400 keys, 1,000 lookups checked against a
       bitmap, and an in-order walk that threads the nodes into a list,
       which is then walked
     - 130,445
   * - ``correlate``
     - 300 passes at each of four distances (8, 40, 100 and 200). A pass
       branches twice on one random bit, with that many taken back-edges of
       a counted loop in between
     - 240,963
   * - ``trips``
     - 120 passes over counted loops of 24, 37 and 53 iterations, whose
       bodies take a branch on fresh random data in about one iteration of
       16
     - 208,487
   * - ``dispatch``
     - a threaded accumulator machine, each handler ending in its own
       jump through the handler table, running a dot product and a count
       below a threshold over 96 random elements, 16 rounds, checked
       against the same results computed in C
     - 261,712
   * - ``bias``
     - 3,000 passes over three branches taken with probabilities 230/256,
       192/256 and 166/256 on fresh random bytes
     - 80,252
   * - ``taken3``, ``taken4``, ``taken5``, ``taken6``
     - 16 windows, each holding one block of 3, 4, 5 or 6 instructions that
       ends in a taken jump or branch to the window 5 places on, repeated
       16,700, 12,500, 10,000 and 8,400 times
     - 801,633, 800,033, 800,033 and 806,433
   * - ``taken_single``
     - one block of 5 instructions that branches to itself, 160,000 times
     - 800,033
   * - ``taken5_fence_i``
     - the ``taken5`` loop 100 times, a fence.i, and the loop 10,000 times
     - 808,039
   * - ``trip9``, ``trip10``
     - 3,000 passes, each taking a branch on fresh random data in about one
       pass of 8 and calling a loop of one block of 5 instructions with 9
       or 10 iterations
     - 195,415 and 210,415
   * - ``trip_nested``
     - 1,000 of the same passes, each calling the loop of 9 iterations
       inside a loop of 10, whose back-edge follows the inner exit in the
       same window
     - 497,170

The branch-heavy kernels from ``sort`` to ``tree`` are ordinary C over data
from a fixed-seed xorshift generator (``sw/random.h``), so the suite MPKI
also measures the predictor on data-dependent branches rather than only on
loop kernels and set-up code. Each one checks its result a second way before
it writes ``tohost``.

The last four programs each need one part of the predictor:

- ``correlate`` needs the long tagged tables. Its second branch repeats the
  first, and 8, 40, 100 or 200 taken transfers (16 to 400 history bits)
  lie between them, so only a table whose history reaches back past the
  first branch predicts it.
- ``trips`` needs the loop predictor. Random taken branches in the bodies
  leave no history pattern at the exits, but the trip counts never change.
- ``dispatch`` needs the indirect predictor. In the dot product the
  ``OP_STORE`` handler jumps to three different opcodes in turn, and the
  ``OP_IF_ZERO`` handler jumps to one of two after a data-dependent
  branch, so those targets follow the path and not the last target.
- ``bias`` needs the corrector. Its branches are random, so the best a
  predictor can do is to follow each one's bias, and tagged entries
  allocated on random histories only add noise.

Every one of them counts its branch outcomes a second time without a branch
and compares the two counts.

``sv39``, ``sv48``, ``page_fault`` and ``noncanonical`` run their cases as
phases. M-mode enters each phase with mret and checks the trap that ends it
(cause, tval, epc and a0). The kernel runs at the high-half alias of its
physical address (``0xffff_ffc0_0000_0000 + PA`` under Sv39 and
``0xffff_8000_0000_0000 + PA`` under Sv48). The test pages are:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - virtual address
     - mapping
   * - 0x1000_0000, 0x1000_1000
     - a 32-bit addi straddles the two pages, whose physical pages are
       not adjacent
   * - 0x1000_2000, 0x1000_3000
     - a loop closed by a jal that straddles the two pages
   * - 0x1000_4000
     - user code (U set)
   * - 0x1000_5000
     - three versions under root A, root A after a PTE rewrite, and root B
   * - 0x1000_6000
     - readable, not executable
   * - 0x1000_9000
     - A clear
   * - 0x1000_a000
     - code that falls off the page into unmapped 0x1000_b000
   * - 0x1000_c000
     - a 32-bit instruction at 0xffe straddling into unmapped 0x1000_d000
   * - 0x1000_e000
     - PPN 2^36 (physical 2^48)
   * - 0x4020_0000, 0xc000_0000
     - 2 MiB and 1 GiB aliases of the image
   * - 0x3f_ffff_f000 (Sv39), 0x7fff_ffff_f000 (Sv48)
     - the last page below the canonical hole, as 0x1000_c000 and
       0x1000_a000

``itlb_sweep`` builds its own Sv39 table instead. Its kernel runs at its
physical address under one global 1 GiB page, and page i of the sweep is
mapped at ``0x4000_0000 + i * 0x1000``, with its function at offset
``i * 64``. In ``itlb_sweep_walk_fault`` the first two walks of
0x4000_5000 answer with an access fault, so the exception micro-op must
come at 0x4000_5140 with that tval, and the back end restarts there as for
an AXI error. ``sv39_walk_fault_straddle`` does the same for the second page
of the ``sv39`` straddle (0x1000_1000), where tval is pc + 2.

A wrong-path fetch can take one of the N faults. In the first pass the
``ret`` of each sweep page mispredicts, and with seed 9 the walk of page 60
was accepted in the cycle that the ``ret`` of page 59 mispredicted, before
any correct-path fetch of page 60. A single fault on pages 60 to 63, whose
functions lie within 256 bytes of the page end, was spent on the wrong path
in every run tried, so such a run must name a larger N.

Run list
~~~~~~~~

``dv/tests/cases/top.list`` holds the top-level runs over these programs,
one per line: a name, a program, a seed and ``clw_harness`` options (see
Running). Blank lines and lines starting with ``#`` are skipped. A
``# covers:`` line names the cover points that the runs below it are meant
to hit. The runs fall into three groups:

- every program with default traffic. These runs form the suite for the
  conditional MPKI target, and ``loops``, ``ubtb16``, ``ubtb32`` and
  ``rvc_loop`` carry the floor of 7.2 micro-ops a cycle
- random traffic on fixed seeds: backpressure on rename, AR, R and the L2
  TLB, interleaved R beats, random retire width and execute delay,
  interrupts, error responses on chosen lines and resets in mid-traffic
- one run for each design review finding that the built units can show,
  named after the finding, and interrupts right after a fused call
- micro-op cache runs: the ``uopc_`` programs, each with the least number
  of mode switches that its structure makes, the redirect latency check on
  cache hits, and a hit-rate run with a floor of 90% for every loop kernel
  of up to 3,000 micro-ops (``PROGRAM_uopc_hit_rate``). These duplicate
  runs with default traffic, so they are left out of the MPKI suite
- runs for two taken blocks a cycle: the ``taken`` loops with rename
  always ready, ``taken5`` with the floor of 7.2 micro-ops a cycle, the
  ``trip`` loops with their MPKI held to 3% above the model's, and loops
  under rename backpressure that must keep the FTQ full (see Two taken
  blocks a cycle)
- useful reset runs, which take a second harness build (``make
  build/clw_harness_reset``) whose design and model reset the useful
  counters every 256 allocations (``HARNESS_RESET_PERIOD``), name that
  period with ``--useful-reset-period`` and fail when an update waits for a
  sweep. Runs with default traffic also hold their conditional MPKI to 3%
  above the model's (``--max-mpki-gap 3``). ``make coverage`` leaves them
  out, because its build keeps the period of 4,096

``uopc_ends`` checks that the micro-op cache serves every block inside the
range of one copy from that copy (Microarchitecture, Micro-op cache). The
first 8 passes run its window to the end, which decodes and fills the
window's longest block. The later passes end at the branch at halfword 1,
the branch at halfword 7 and the window end in turn, and the predictor
learns the order, so the blocks looked up for the window end at all three
places. Mispredicts while it learns also restart blocks in the middle of
the window. Every such block lies inside the longest block's range, so
``--uopc-window 0x80002080:8`` fails the run on the first micro-op of the
window that retires without ``from_uopc`` after the 8th pass. The check is
exact because nothing else can make those blocks miss. The program fits in
a few I-cache lines, so no line of the window is evicted, replaced or
bypassed, and the window holds only conditional branches, so it takes no
early redirect once the loop's jumps are in the BTB. A micro-op cache that
keeps one copy for each end class misses once for every new end and fails.

``fusion_carry`` and ``fusion_carry_wrong_path`` aim at fusion heads whose
next instruction is carried into the next block (Predecode and decode,
Implementation). Each pair sits at the end of the upper window of a line,
so the I-cache delivers no next halfword for it. The random branches
restart fetch at the head itself, the case of ``fuzz_3245_wrong_path``, and
the jumps and returns start blocks in the middle of the window and at the
head. fence.i and the sweep of the I-cache remove the micro-op cache lines,
so restarts go through the decoders with and without an I-cache hit as well
as through the micro-op cache. The back-end model holds every restart to
its limit of 8 or 12 cycles. ``--min-count`` asks for 500 mispredicts, 100
decoder restarts with an I-cache hit, 200 restarts that hit and 200 misses
on removed lines, each under a third of what a run counts. The second run
adds the options of the ``wrong_path`` set of ``make fuzz``, and
``fusion_carry_10_wrong_path`` runs the same with seed 10, whose restart
at 0x8000_2efc took 13 cycles before the late-start rule (Microarchitecture,
Micro-op cache, Skip and carry). The program does not check where its heads lie, so the
offsets (0x3a, 0x3c for ``c.lui``) were checked once in its symbol table.

``restart_alias_lower`` and ``restart_alias_upper`` come from
``sw/restart_alias.S``. A call to a lone ``ret`` at halfword 15 of a window
gives the BTB entry of that start a taken slot at 15. A random branch then
restarts fetch, about every other pass, at a 32-bit ``add`` at halfword 15
of a window 0x10040 higher, whose start has the same BTB set and tag
(Prediction, Branch target buffer). The restart block is therefore predicted
taken at 15, in front of an instruction that runs into the next window. The
two programs place both windows in the lower and in the upper half of their
line. Each run asks for 25 decoder restarts with an I-cache hit and 45 early
redirects, about a third of what it counts. The lower one checks that the
restart completes its instruction from the I-cache's next halfword within 12
cycles, and ``restart_alias_lower_wrong_path`` adds the options of the
``wrong_path`` set. The upper one checks the same with the halfword from
the I-cache's extra access to the next line, and
``restart_alias_upper_wrong_path`` adds the same options.
``restart_alias_upper_next_error`` makes the first 8 demand reads of the
line after the restart window fail. While that line misses, the restart
block comes without the next halfword, predecode carries the ``add``, and
the add takes the access fault of its second half from the next block,
which the back end retries. The run asks for 3 such retries.

``restart_override`` and ``restart_override_wrong_path`` restart at a
32-bit ``bnez`` at 0x8000_503e by an ``mret`` to M-mode and at one at
0x8000_a27e by an ``mret`` to U-mode, both at halfword 15 of an upper
window. The branches are taken on odd passes, and a branch on the pass
parity before each ``mret`` puts the parity into global history. The main
predictor then predicts each branch right, while the micro-BTB holds the
taken block of the pass before. On even passes s2 overrides the restart
block with a fall-through that ends at 15, and the first micro-op needs
the next line's first halfword (Microarchitecture, Redirect timing). Every
pass starts each restart with ``sfence.vma``, so the restarts miss the
micro-op cache and find their lines in the I-cache. The first run asks for
1,600 decoder restarts with an I-cache hit and 1,600 overrides of about
2,400 each, and the second, which adds the options of the ``wrong_path``
set, for 900 restarts of about 1,300.

``uopc_two_transfers`` and ``uopc_three_transfers`` measure the transfer
records of a line (Microarchitecture, Micro-op cache, Line fields). Both
come from ``sw/uopc_transfers.S``. The first 8 passes run the window at
0x8000_2080 to its end, and the later passes end at the ``c.beqz`` at
halfword 7 and at the window end in turn. That branch is micro-op 5 of the
window's first line. Before it stand one branch that is never taken in
``uopc_two_transfers`` and two in ``uopc_three_transfers``. A line that
kept only two other transfers recorded the branch in the first and not in
the second, and the second failed for that reason.
``--uopc-window 0x80002080:32`` fails the run on the first micro-op of the
window that retires from the decoders after 32 passes, which leaves the
predictor time to learn the order.

``restart_straddle`` and its four siblings restart at 32-bit instructions
in halfword 15 of lower windows, the case of ``fuzz_uopc_260_interrupts``
and ``fuzz_uopc_279_interrupts``, under the five option sets of ``make
fuzz`` (Random programs). ``sw/restart_straddle.S`` holds five such
instructions, each in a line that is entered only at halfword 12, so no
block starts at halfword 0 and the line has no window copy
(Microarchitecture, Micro-op cache, Entry at a later start). A branch on a
random bit at halfword 13 goes to the instruction when taken and falls
through to it otherwise, so about one visit in four mispredicts into it,
and ``--straddle-interrupts 200`` places interrupts in front of it. Every
pass starts with ``sfence.vma``, which clears the micro-op cache and keeps
the I-cache lines, so the first restart of a pass at each line goes through
the decoders with an I-cache hit. The five instructions are:

- a ``clz``, and a 32-bit ``bnez`` whose target lies in the upper window
- a ``lui`` whose ``addi`` opens the upper window, so the block boundary
  splits the pair
- a ``srai`` and a ``clz`` whose start shares its BTB set and tag with a
  block 64 KiB on (start bits 16 and 6 flipped) that starts at halfword 15
  and is taken there, by a ``ret`` and by a ``c.j``. The program calls that
  block before each visit, so a restart at the instruction reads a taken
  slot at halfword 15 where no transfer is. The BTB entries of the two
  random programs aliased in the same way

Each run asks for 200 mispredict and 30 interrupt restarts of this kind
with ``--min-count``, under a third of what a run counts, and the back-end
model holds each to 12 cycles. All five runs fail on this release, and
every error they print is at one of the two aliased instructions (Results,
Straddle restarts, fused pairs and restarts beside fills).

``fusion_window_end`` and its two siblings run ``lui`` + ``addi`` pairs
at every way of ending a window. In ``sw/fusion_window_end.S`` each pair
ends a window of its own routine: a ``lui`` at halfwords 14 and 15 and a
``c.lui`` at halfword 15, each with a 32-bit ``addi`` at halfwords 0 and 1
of the next window, which the window end splits (Predecode and decode,
Fusion), a ``lui`` at 13 and 14 and a ``c.lui`` at 14, each with an
``addi`` that straddles from halfword 15 and fuses with it, a ``lui`` that
straddles from halfword 15, an ``auipc`` + ``jalr`` split like the first
pair, and a split and a fused ``lui`` pair at the end of an upper window,
which cross into the next line. The routines run 200 times, so from the
second pass on the first block of each routine hits and the next block is
looked up behind that hit, with a skip only after a straddle or a fused
pair that ends in the next window. A block that skipped into the middle of
a split ``addi`` would deliver a wrong micro-op, which the stream check
finds. The runs ask for 1,500 hits of about 5,600.

``restart_beside_fill`` and ``restart_beside_fill_slow`` restart through
the decoders while an I-cache fill of another line completes. In
``sw/restart_beside_fill.S`` four lines end their upper window with a
branch on a random bit at halfword 13 and a 32-bit instruction at halfword
15, which needs the next line. The branch goes to a far line when taken.
The four far lines share an I-cache set with eight lines that every pass
calls first, so a far line is evicted again by the next pass. When the
branch is predicted taken and falls through, the wrong path has started a
read of the far line, and the restart goes to the 32-bit instruction with
its own lines in the I-cache. Such restarts are held to 12 cycles, and
the random AXI latency (2 to 40 and 20 to 60 cycles) moves the end of the
read across the cycles of the restart. Every
pass starts with ``sfence.vma``, so the restarts miss the micro-op cache.
The runs ask for 180 such restarts of about 560 and 660.

``uopc_inclusion`` and ``uopc_inclusion_slow`` check from the stream that
an I-cache eviction removes the micro-op cache lines built from the
evicted line (Microarchitecture, Micro-op cache, Invalidation and
inclusion). In ``sw/uopc_inclusion.S`` a window fills a whole line of
I-cache set 48. Before every pass through it the program calls eight
lines of that set on other pages that the set does not hold, one after
the other, with no other access to the set between them. Each of their
line writes takes the victim of the set's pseudo-LRU tree and touches it
(Fetch, I-cache and ITLB, Arrays), so the eight writes go to the eight
ways and the
window's line is evicted, together with every micro-op cache line built
from it. Two groups of eight take turns, so a group is gone again when its
turn comes. Each step (the eight calls, the window, the next group) is
entered by an ``mret`` after a delay loop, so the window's own line write
never falls among the eight, no block of the window is looked up before
its line is evicted, and no predicted path reaches the window. Every pass
therefore reads the window from a fill buffer, and its first micro-op
must come from the decoders, which ``--uopc-window-cold`` checks on all
300 passes (200 asked for). A line that an eviction failed to remove shows
as a pass that begins from the cache. Only a fault whose line survives
the eviction of its own I-cache line shows, because every event that
changes code bytes or their mapping clears the whole micro-op cache.
Interrupts and wrong-path resolutions are left out, because a restart or
a random wrong-path target inside a group's line touches the set between
the eight writes. Earlier versions of the program failed this check. In
the one traced with ``+uopc_miss_trace``, the window's own fill completed
among the eight writes, which the ``mret`` before each step now prevents.

``uopc_exception_illegal`` and its two siblings, ``uopc_exception_access``
and ``uopc_exception_page`` check that nothing
follows an exception micro-op at rename (Interface, Exceptions). In
``sw/uopc_exception.S`` the exit path of a cached loop runs into the
exception, and the block predicted after it is a hit:

- the illegal word 0x0000_707f at 0x8000_100c, before the window at
  0x8000_1020
- the line at 0x8000_1000, whose first 40 demand reads fail
  (``--rresp-error``), before the head at 0x8000_1040. All 40 faults come
  at the first exit, because the access-fault restart retries the line
- the last line of the page at 0x8000_1000 in S-mode, whose execute
  permission the M-mode handler removes with ``sfence.vma`` after 8 exits,
  before the head at 0x8000_2000. The loop runs again from the micro-op
  cache before each later exit

The back end retires 1 to 8 micro-ops a cycle and resolves 1 to 20 cycles
after delivery, so the hit block would wait many cycles for the flush. The
port checker's ``exception_ends_path`` fails the run on any valid lane
before it. In ``uopc_exception_illegal_wrong_path`` the back end also
resolves wrong-path branches, so a mispredict older than the exception
micro-op can end the wait.
``uopc_exception_access`` asks for 20 access-fault restarts.

``uopc_kill_evict``, ``uopc_kill_smc`` and ``uopc_skip_entry`` and their
siblings drive the line queue and the entry rules of the micro-op cache
with kills, evictions and code changes (Microarchitecture, Micro-op cache,
Fill, Entry at a later start and Invalidation and inclusion).

- ``sw/uopc_kill_evict.S`` keeps eleven lines of the loop in each of
  I-cache sets 13 and 14, so a pass evicts lines while the blocks decoded
  from them wait to be written. Most calls mispredict their target and
  about half of the random branches mispredict, so kills come one or two blocks
  after a spilling or straddling block. The upper window's branch restarts
  fetch in the line at 0x380 of another page, in the set that the chunk
  spills into. ``uopc_kill_evict`` resolves within 2 cycles, so a kill
  meets the blocks in the line queue, and the second run adds the options
  of the ``wrong_path`` and ``backpressure`` sets with interrupts.
- ``sw/uopc_kill_smc.S`` patches the upper half of an ``addi`` at
  0x8000_337e, which lies in the line that the routine spills into. Both
  ways of the branch in front of the fence.i call the routine, so a
  mispredict there decodes it on the wrong path, often from a line that
  the sweep evicted and that can be read before the store retires. A line of
  those bytes that outlives the fence.i fails the byte check and the
  stream check. ``uopc_kill_smc_retire`` resolves every branch as it
  retires, one instruction before the fence.i, so the kill and the flush
  come a few cycles apart.
- ``sw/uopc_skip_entry.S`` gives each upper window three halfwords that
  decode two ways: ``addi t5, t1, 233`` of the lower window ends in
  halfword 0 (0x0e93), ``addi t3, a0, 120`` of the sequential block covers
  halfwords 1 and 2, and a jump to halfword 0 decodes ``addi t4, t1, 225``
  and ``c.addi a5, 1`` (0x0785) at halfword 2 instead. The copies at
  halfwords 0 and 1 therefore hold different micro-op counts before
  halfword 3, and halfword 2 is an entry point of the first only. Odd
  passes enter at halfword 6, passes 2 modulo 4 at halfword 0 and passes 4
  modulo 8 at halfword 2, and a branch in the window goes to halfword 12 on
  half the passes. The fence.i after passes 3 modulo 4 leaves the next
  passes with the copy at halfword 1 alone until one enters at halfword
  0. A block that enters a copy at a halfword that is no entry point of
  that copy, or reads lines of both copies, delivers a wrong micro-op,
  which the stream check finds, and the program counts the ``c.addi a5``
  it runs.

Every code change in these programs passes a fence.i, which clears the
whole micro-op cache, so a line that survives the eviction of its I-cache
line or of its spilled next line holds bytes that memory still holds and
does not fail a byte check. Such a fault shows only in the miss causes and
the hit rate. The eight runs pass, with these shares of retired micro-ops
from the micro-op cache: 40.15% and 39.76% (``uopc_kill_evict``), 38.64%,
44.94% and 39.38% (``uopc_kill_smc``) and 46.09%, 57.19% and 42.25%
(``uopc_skip_entry``). On the design that emptied the line queue at a kill
and entered only copies at halfword 0 they gave 37.28%, 39.84%, 30.28%,
38.42%, 30.35%, 37.40%, 46.71% and 32.03%. Each run asks with
``--min-count`` for less than half of the mispredicts, I-cache misses,
removed lines or hits that it counted.

``uopc_fused_entry`` and its two siblings enter a window copy at both
instructions of a fused pair (Microarchitecture, Micro-op cache, Entry at a
later start, and Predecode and decode, Fusion). ``sw/uopc_fused_entry.S``
has three windows with a pair at halfword 2: ``lui`` + ``addi``, ``auipc``
+ ``jalr`` (a call) and ``c.lui`` + ``c.addi``. Every pass runs
``sfence.vma``, runs each window from halfword 0, which fills its window
copy, and then enters each window at the pair's first and at its second
instruction, each time by an ``mret`` to it. The ``mret`` retires after the
window copy is written, and no predicted path leads to a second
instruction, so no wrong path can leave a copy of it that the harness does
not see. The window copy has no entry point at the second instruction, so
a block there must miss and is decoded alone. ``--uopc-fused-entry`` checks
this for each pair and asks for 100 checked blocks of about 300 a run. The
first instruction may enter the window copy, and does so from the second
pass on. The second and third runs add the options of the ``backpressure``
set with interrupts and of the ``wrong_path`` set.

Eight runs drive the hazards of a lookup that reads the tag row and compares
the keys a cycle before the hit is decided. Each one names the events that
show its case with ``--min-count``, at a count well under what the
program's structure makes (about one a pass), and fails without them.

- ``uopc_set_churn`` and ``uopc_set_churn_stall`` keep five short blocks
  of one set hitting while every pass misses a pool line of the same
  I-cache set, evicts another and fills a new key into the micro-op cache
  set. One loop block starts at halfword 1 behind a straddling ``neg``, so
  its key depends on the hit before it. The first round meets every pool
  entry's jump for the first time, so predecode redirects early. The
  second run adds rename backpressure, a random retire width, an execute
  delay of up to 40 cycles and random AXI timing, so the head block waits
  while the set changes.
- ``uopc_fall_churn`` enters a routine at a new halfword of its first
  window on most passes. That block misses and is predicted not taken, so
  the second window's block is looked up without a skip, and a hit there
  waits for the predecode report while the missed block's line is written
  into the same set.
- ``uopc_evict_hot`` and ``uopc_evict_hot_slow`` evict the loop's own line
  every fourth pass. The blocks behind the chain's return are looked up
  while the chain's misses are outstanding, and a hit waits in the writer
  behind them, so the evicting fill can land between a lookup and its
  delivery. The second run spreads the AXI latency over 20 to 80 cycles
  and adds rename backpressure.
- ``uopc_redirect_set`` restarts into cached blocks of one set on about
  one pass in two, and its random branches also give s2 overrides of
  blocks already looked up.
- ``uopc_priv_stall`` restarts at one VA after every mret, alternately in
  S-mode and M-mode, and the two modes see different code there. The
  restart block is looked up in the cycle that ``csr_priv`` changes, and a
  hit on the other mode's copy would deliver the other routine's ``addi``.
  Rename backpressure holds blocks meanwhile.
- ``uopc_smc_hot_stall`` patches a routine that the three calls before the
  store hit, so the calls fetched behind the fence.i hit its stale copy
  before the flush. Rename backpressure holds the head block at the same
  time. The no-stale-bytes invariant and the program's own sum check each
  patch.

The error lines are physical line addresses from the program listings
(``sw/NAME.dump``). ``0x80000000`` holds ``_start``, so an error there
faults the first instruction after reset. ``0x80003000`` in ``sv39`` is the
second page of the page straddle, and ``0x80002080`` in ``rvc`` holds the
second half of a straddle across a line end. ``make test_top`` runs the
list side by side, one run per core (``HARNESS_JOBS``). The 130 runs took
100 seconds with ``HARNESS_JOBS=2``, after a harness build of about 4
minutes, on a machine shared with other builds.

Random programs
~~~~~~~~~~~~~~~

Every program above was written for one case. ``sw/fuzz.py`` writes
programs that mix those cases, one RV64GC assembly file per seed, and the
same seed always gives the same file. The files are build outputs in
``build/fuzz/`` and are not committed. A program contains:

- blocks of 1 to 16 instructions (integer, Zba, Zbb, Zbs, M, loads and
  stores, AMOs, double-precision moves and arithmetic) with RVC switched on
  and off between blocks
- 32-bit instructions at offset 30 of a window, 62 of a line and 4,094 of a
  page, reached by falling through compressed code or by a jump, and some of
  them taken branches, jumps or the head of a ``lui`` + ``addi`` pair
- forward branches on data or on a xorshift state in ``s10``, and loops
  nested three deep with fixed or state-derived trip counts, some with an
  early exit
- a call graph of 4 to 14 functions with ``call``, ``jal``, ``jalr`` and
  calls through tables, leaves that return through ``t0``, and a recursion
  of 0 to 63 levels that overflows the return stack
- jump tables of 2, 4 or 8 cases, and fused and non-fused ``lui`` pairs
- code rewritten by a store and a ``fence.i``: the 32-bit instruction right
  after the ``fence.i``, a straddling instruction written in two halves, and
  a ``c.li`` in a called routine
- in about 40% of the seeds, a last phase in S-mode under Sv39 or Sv48 that
  switches satp between the two roots of ``sw/pagetable.c``, calls the page
  that the roots map differently and runs ``sfence.vma`` with and without
  an address

The programs check nothing themselves. Spike's trace is the reference, and
the harness compares the micro-op stream with it. Tables hold offsets from
the table rather than addresses, so the same code runs at the kernel alias.
Code is only rewritten in M-mode, because a store in S-mode appears in the
trace at its virtual address.

``make fuzz`` builds the programs of the seeds from ``FUZZ_FIRST`` (1 by
default) for ``FUZZ_COUNT`` seeds (20), or of the list ``FUZZ_SEEDS``, and
runs each under every option set in ``FUZZ_SETS``. The harness seed is the
program seed. It prints ``PASS fuzz_N`` or ``FAIL fuzz_N`` with the sets that
failed, and fails when any seed fails or any program does not build. Logs
are kept in ``build/fuzz/runs/``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - set
     - harness options
   * - ``plain``
     - none
   * - ``backpressure``
     - ``--rename-backpressure --retire-random --axi-random
       --axi-interleave --axi-latency 2:40 --tlb-random --tlb-latency 2:30``
   * - ``slow_l2``
     - ``--axi-latency 40:120 --tlb-latency 20:60``
   * - ``interrupts``
     - ``--interrupts 40 --execute-delay 1:12``
   * - ``wrong_path``
     - ``--wrong-path-resolve --execute-delay 1:20 --rename-backpressure``,
       not in the default list

Seeds on the run list are named in ``SW_FUZZ_SEEDS`` of ``sw/sw.mk``, so
``make programs`` builds them as ``sw/fuzz_N.elf``. Their runs always carry
options, which keeps them out of the MPKI suite.

``fuzz_119_early_redirect`` runs seed 119 with ``--early-redirect-once
0x80012280``. The block at 0x8001_2280 follows a straddling ``auipc`` and
reads the BTB entry of the block at 0x8000_22c0 (same set and tag), whose
``c.j`` slot at halfword 0 lies below the block's first instruction. The
early redirect of the first pass must remove that slot (Prediction, Branch
target buffer, Slot corrections), so no later pass through the window
redirects again. The window is entered 4 times on the retired stream,
because ``vm_build`` runs twice and each time calls ``pt_slot`` from the
window and returns into it, so passes 1 and 3 are the two runs of the
empty block. No other block that shares the entry runs after 0x8000_22c0.
Before the slot corrections, and with them but without the micro-BTB clear
of a corrected block (Prediction, Micro-BTB), the run counted one redirect
in pass 1 and one in pass 3, each dropping the block (fetched 2 bytes in,
at 0x8001_2282), and failed at cycle 3,048 and 3,045. With both it counts
one redirect, in pass 1, and passes.

Seeds 1 to 640 gave programs of 168 to 177,004 instructions (median
6,918), and 278 of them have the S-mode phase. ``make fuzz FUZZ_COUNT=40
HARNESS_JOBS=2`` (160 runs) took 82 seconds after the harness build, and
200 seeds under five sets took about 19 minutes on the shared machine. We
ran seeds 1 to 240 with the four default sets and seeds 241 to 640 with
``wrong_path`` added, and 617 seeds passed. Seeds 641 to 840 ran with five
sets on the design after the later override, history and f0 changes, and
195 passed. The 28 failures point at three faults, each handed over with
its smallest seed and kept on the run list as a failing test until fixed:

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - seeds
     - sets
     - first error
   * - 32, 64, 227, 235, 270, 729, 784
     - ``interrupts``
     - redirect latency of 13 or 14 cycles through the decoders with an
       I-cache hit, on a restart at a 32-bit instruction that straddles the
       window end, or at the ``auipc`` of a call whose ``jalr`` does
   * - 229, 394, 534, 609
     - every set, or ``wrong_path`` only (609)
     - the same after a mispredict, 13 or 14 cycles
   * - 99, 119, 240, 279, 294, 322, 455, 494, 503
     - every set
     - writer checker, FTQ order broken. An FTQ entry that holds only the
       second half of a 32-bit instruction at window offset 30 gets no
       micro-op after an early redirect. Such an entry is dropped (FTQ,
       return stack and recovery, Empty blocks), and all nine seeds pass
       every set and are on the run list
   * - 68, 283, 287, 444, 458, 674, 721, 739
     - some sets of each
     - micro-op cache checker, two ways of a set match one block. Every
       one of these seeds passes ``plain``, ``slow_l2`` and ``interrupts``
       since the micro-op cache stopped sharing an owner's last line with
       a block of another set

Seeds 841 to 2260 and 2341 to 2590 ran under all five sets, 1,670 seeds
and 8,350 runs, in batches of 100 or 50 seeds with ``make fuzz``. Three runs
went at a time up to seed 1860, and six after that from two ``make fuzz``
with their own ``FUZZ_DIR``. A batch of 100 seeds took 8 to 14 minutes at
three runs on the shared machine. The last 330 seeds (2261 to 2340 and 2591
to 2840, 1,650 runs) ran in one ``make fuzz`` with ``HARNESS_JOBS=4`` in
about 12 minutes, after the restart and return-stack fixes, which brings
the campaign to 2,000 new seeds. The harness was rebuilt from the main
branch about once an hour, so the seeds ran on these designs:

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - seeds
     - harness from main at
     - seeds
     - failed
   * - 841 to 1560
     - ``fa16c16``
     - 720
     - 8
   * - 1561 to 1660
     - ``dc6eac9``
     - 100
     - 0
   * - 1661 to 1960, 2341 to 2540
     - ``e1c595b``
     - 500
     - 4
   * - 1961 to 2260, 2541 to 2590
     - ``c077229``
     - 350
     - 4
   * - 2261 to 2340, 2591 to 2840
     - ``139c6f4``
     - 330
     - 0

Seeds 2841 to 3000 ran under all five sets on the RTL of the micro-op
cache range change and the BTB slot corrections (``f2f4696``), 800 runs in
two ``make fuzz`` with ``HARNESS_JOBS=3`` and ``4`` that took about 10 and
13 minutes. Every program built and every run passed. The set counts below
are those of the 2,000 seeds before them.

Seeds 3001 to 3556 ran under all five sets on the design of ``626b791``,
2,780 runs in four ``make fuzz`` with ``JOBS=1 HARNESS_JOBS=1`` beside other
runs (seeds 3001 to 3100 in 7 min 36 s, 3101 to 3300 in 19 min 55 s, 3301
to 3500 in 27 min 49 s, and a batch from 3501 that we stopped after seed
3556 to free the machine). Every program built and reached ``tohost`` in
Spike, and 555 seeds passed. Seed 3245 failed under ``wrong_path`` only,
with a restart that reached rename after 13 cycles through the decoders.
It is on the run list as ``fuzz_3245_wrong_path``. The restart was a
``lui`` whose ``jalr`` was carried into the next block, and decode held the
``lui`` for it as a possible fusion head. Since predecode drops the head's
role when the carried halfword cannot be its tail (Predecode and decode,
Implementation), the run passes with a worst decoder restart of 11 cycles
(Results, Fusion head before a carried instruction).

Seeds 3557 to 4826 ran under all five sets on the design with the micro-op
cache look-ahead (``94122c3``, RTL last changed at ``94f7b58``), 1,270
seeds and 6,350 runs. They went in 26 ``make fuzz`` of 30 to 50 seeds with
``JOBS=1 HARNESS_JOBS=1``, one after another, beside two layout runs and
other harness runs, at a load average of 5.6 to 10.7 on the 8 cores. A
batch of 50 seeds took 204 to 641 seconds, program builds included, and
the batches about two hours in all. The programs have 112 to 181,598 instructions
(median 5,407), and 467 of them have the S-mode phase. Every program built
and reached ``tohost`` in Spike, and every run passed. No restart took more
than 12 cycles through the decoders with an I-cache hit or 7 cycles on a
micro-op cache hit, and 2,041 runs had a decoder restart of exactly 12
cycles. We then ran the 42 seeds of the run list (``SW_FUZZ_SEEDS``) once
under all five sets, 210 runs in 4 min 17 s. All passed except
``fuzz_3245`` under ``wrong_path``, which gave the known 13-cycle restart
at cycle 17,378.

Every program built and reached ``tohost`` in Spike. A seed fails when any
set fails, and the runs of each set were:

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - set
     - runs
     - failed
   * - ``plain``
     - 2,000
     - 7
   * - ``backpressure``
     - 2,000
     - 6
   * - ``slow_l2``
     - 2,000
     - 6
   * - ``interrupts``
     - 2,000
     - 13
   * - ``wrong_path``
     - 2,000
     - 9

The failures have three causes, one of them new:

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - seeds
     - sets
     - first error and cause
   * - 1006, 1051, 1197, 1221, 1895, 2075, 2425
     - ``interrupts``
     - an interrupt restart reaches rename after 13 or 14 cycles through
       the decoders with an I-cache hit. The restart is at a 32-bit
       instruction at window offset 30 (1006, 1895, 2425), or at offset 26
       on the head of a ``lui`` + ``addi`` (1051, 1197) or ``auipc`` +
       ``jalr`` (1221, 2075) pair whose second instruction straddles the
       window end. This is the fault of ``fuzz_32_interrupts``, not fixed
       while the batches ran
   * - 1431, 2022, 2081, 2461
     - every set but ``interrupts`` (1431), ``wrong_path`` (2022, 2081),
       ``plain``, ``interrupts`` and ``wrong_path`` (2461)
     - the same after a mispredict, 13 or 14 cycles, on an ``andi`` (1431),
       a ``lui`` (2081) and a ``j`` (2461) at offset 30 and a ``lui`` +
       ``addi`` pair at offset 26 (2022)
   * - 1047, 1255, 1311
     - every set
     - writer checker, FTQ order broken (the lost FTQ entry). The
       instruction at offset 30 whose second halfword is left alone in the
       next FTQ entry is an ``auipc`` (1047), a ``beqz`` (1255) or a
       ``lui`` (1311), each in ``vm_build`` (``sw/pagetable.c``). Fixed on
       the main branch at ``7a9945b``. All three pass every set on the
       harness built at ``e1c595b`` and joined the run list, each with one
       set
   * - 1897, 2239
     - every set
     - new. After a mispredict the return stack holds one entry more than
       the model (``tos`` 26 against 25). The ``ret`` at 0x8001_4088 hits
       the BTB entry of the block at 0x8000_40c0, whose slot at the same
       halfword is a ``jalr ra, 0(t0)`` of kind ``CTI_RET_CALL``. The pop
       gives the right target, so nothing repairs the push. Seed 2239
       shows the same extra entry 0x8001_408a at the same ``ret``. The
       block it aliases with was not looked for. Fixed by an early
       redirect for a taken slot whose return-stack action differs from
       its transfer's (Predecode and decode, Early redirect). Both seeds
       then passed every set and are on the run list

The eleven seeds of the first two rows still failed the same way on the
harness built at ``c077229``, before the restart changes described below.

With empty blocks dropped at their early redirect, ``make fuzz
FUZZ_FIRST=1 FUZZ_COUNT=300`` with all five sets in ``FUZZ_SETS`` (``JOBS=2
HARNESS_JOBS=2``) ran 1,500 runs in 58 minutes, including the harness
build, on the shared machine. 294 seeds passed. The six that failed (32,
64, 227, 235 and 270 under ``interrupts``, and 229 under every set but
``backpressure``) all fail the 12-cycle redirect check with 13 or 14
cycles, the fault of the first two rows of the first table. Seeds 99, 119,
240, 279 and 294 of its third row pass every set.

The restarts of the first two rows of the first table lost two cycles to an
s2 override of a right micro-BTB block on a BTB miss, and one cycle to
predecode carrying the straddling instruction to the next block. The BTB missed because the blocks
that start at different halfwords of one window (seed 32 had six, after
restarts into a recursive function) all fell into one set of four ways and
evicted each other. The BTB set now depends on the start offset, an
unconditional micro-BTB block stands on a BTB miss (Prediction, Block
formation), and a not-taken block in the lower half of a line brings the
next halfword (Fetch, I-cache and ITLB, Next halfword). Seeds 32, 64, 227,
229, 235, 270, 394, 534, 609, 729 and 784, and seeds 1006, 1051, 1197, 1221
and 1431 of the second table, then passed ``make fuzz`` under all five sets,
and each is on the run list under a set in which it failed. Seeds 1895,
2022, 2075, 2081, 2425 and 2461, which failed the same way later in the
campaign, passed all five sets on the main branch with these changes and
joined the run list too.

Micro-op cache profile
^^^^^^^^^^^^^^^^^^^^^^

``sw/fuzz.py --profile uopc`` writes programs aimed at the micro-op cache
(Microarchitecture, Micro-op cache) instead of the mix above, and ``make
fuzz FUZZ_PROFILE=uopc`` builds and runs them as ``fuzz_uopc_N`` under the
same option sets. The profile has a generator class of its own, so every
seed without it gives the same file as before. A program contains:

- 3 to 14 pages of code, each with one packed line in the same 1 to 3
  I-cache sets, so a set holds 4 to 15 lines of the program and more than 8
  of them take turns in the I-cache while the micro-op cache holds their
  blocks
- packed lines of 64 to 128 bytes with short blocks of 16-bit and 32-bit
  instructions and 3 to 6 forward branches and jumps per 64 bytes. The
  branches test two selectors (``a5`` and ``s1``) that no other operation
  writes, and ``c.srli a5, 1`` between them brings the next bit, so one
  line ends at different transfers from pass to pass
- calls into a line at its start and at 0 to 3 other instruction
  boundaries, and lines that end in a jump into an earlier line
- a routine whose 8 bytes at line offset 28 or 60 (across the window or
  the line end) are rewritten in M-mode between passes, every 2, 4 or 8
  passes, by two ``sw`` and a ``fence.i``. The 2 or 4 versions have
  different instruction lengths (4+4, 2+4+2, 2+2+2+2, 4+2+2 or 2+2+4
  bytes), and the routine is called before and after the rewrite
- a pass body, entered by ``mret`` in M-, S- or U-mode after a fixed
  pattern of 4 passes and left by ``ecall``, so the same code is looked up
  under two or three privilege keys. Paging stays off, so every mode
  fetches the same addresses
- a repeated group of calls, a longer call sequence and a call through a
  table indexed by the pass count or the xorshift state

The selectors come from the pass count in about 70% of the seeds and from
the xorshift state in the others. The trap handler takes only the
``ecall`` of the three modes and ends the run on any other trap. As in the
mixed programs, the program checks nothing itself and the harness compares
it with the Spike trace. Counted with a script over the Spike traces of
seeds 1 to 40 (outside any make target), 1,195 windows of the packed pages
ran, 137 of them ended at three or more different taken transfers and
1,065 ran in two or three privilege modes.

We ran seeds 1 to 200 of the profile under all five sets, 1,000 runs, in
batches of 20 seeds with ``make fuzz FUZZ_PROFILE=uopc JOBS=1
HARNESS_JOBS=1``, ``wrong_path`` added to ``FUZZ_SETS`` and a ``FUZZ_DIR``
for each batch. The harness was built from the design of ``94122c3``, and
the machine also ran two layout runs and other builds. A batch
took 9 to 12 minutes, and the 200 seeds took 108 minutes. The programs ran
55,391 to 158,846 instructions (median 94,313). Every program built and
reached ``tohost`` in Spike, and every run passed, so no seed of the
profile fails and none is on the run list as a failing test. Over the
1,000 runs, 31.8% of the lookups hit (30.7% to 32.5% by set) and 36.5% of
the retired micro-ops came from the cache. The misses were mostly
replacements (4.36 million), bypasses (4.06 million), blocks not filled
(1.97 million) and lines removed by an eviction or a flush (1.87 million),
with 247,731 lookups that found no copy for their end. The runs took
152,840 privilege flushes and 25,375 fence.i flushes, 191,061 restarts
that hit reached rename in at most 7 cycles, and 297,007 decoder restarts
with an I-cache hit in at most 12.

Seeds of the profile on the run list are named in ``SW_FUZZ_UOPC_SEEDS`` of
``sw/sw.mk`` and built as ``sw/fuzz_uopc_N.elf``. Seed 7 runs there under
the ``backpressure`` set (``fuzz_uopc_7_backpressure``), chosen for its
many privilege changes and lookups with no copy for their end.

After entry at a later start and the late-start rule (Microarchitecture,
Micro-op cache, Entry at a later start and Skip and carry) and the
fusion-head rule for a carried instruction (Predecode and decode), we ran seeds 4827 to 4926 of
the mixed programs and seeds 201 to 300 of the profile under all five
sets, 1,000 runs, on the harness built from ``01d1f05`` (RTL last changed
at ``03b2287``). Batches of 20 seeds alternated between ``make fuzz`` and
``make fuzz FUZZ_PROFILE=uopc``, each with ``JOBS=2 HARNESS_JOBS=2``, for
28 minutes, beside two layout runs and other builds at a load
average of 4.4 to 13.7 on the 8 cores. A batch took 45 to 58 seconds for
the mixed programs and 247 to 313 seconds for the profile. Every program
built and every mixed seed passed. Seeds 260 (``interrupts``) and 279
(``plain``, ``interrupts`` and ``wrong_path``) of the profile failed, both
with a restart at a 32-bit instruction at halfword 15 of a lower window
that reached rename after 20 cycles through the decoders with an I-cache
hit, and they are on the run list as ``fuzz_uopc_260_interrupts`` and
``fuzz_uopc_279_interrupts`` (Known issues). No other run had a decoder
restart over 12 cycles or a micro-op cache restart over 7, and 324 runs
had a decoder restart of exactly 12 cycles.

After the per-slot transfer records and held block ends of the fill buffer
(Microarchitecture, Micro-op cache, Fill), the next halfword of every
lower-half block (Fetch, I-cache and ITLB, Next halfword) and the one-hot
update row of the FTQ (FTQ, return stack and recovery, Queue entries), we
ran seeds 4927 to 5046 of the mixed programs and seeds 301 to 420 of the
profile under all five sets, 1,200 runs (240 of each set), on the harness
built from ``9a33933``. Batches of 20 seeds alternated between ``make fuzz``
and ``make fuzz FUZZ_PROFILE=uopc``, each with ``JOBS=1 HARNESS_JOBS=2``
under ``nice`` and a ``FUZZ_DIR`` of its own, for 45 minutes beside a timing
run, a layout run and other harness builds, at sampled load averages of 5.9
to 11.9 on the 8 cores. A batch took 54 to 88 seconds for the mixed programs
and 352 to 475 seconds for the profile. The mixed programs ran 161 to
110,478 instructions (median 4,821) and the profile's 58,393 to 164,264
(median 93,839). Every program built and reached ``tohost`` in Spike, and
every run passed, so no new seed joined the run list. No run had a decoder
restart with an I-cache hit over 12 cycles or a restart that hit over 7, and
163 mixed and 180 profile runs had a decoder restart of exactly 12 cycles.
Over the profile's runs 37.4% of the retired micro-ops came from the cache
and 33.7% of the lookups hit.

After the staged line write of the micro-op cache and the I-cache
(Microarchitecture, Micro-op cache, Line write), the I-cache write hold
after a redirect and the hit-only extra access of taken blocks that end at
15 (Fetch, I-cache and ITLB, Next halfword), we ran seeds 5047 to 5166 of
the mixed programs and seeds 421 to 540 of the profile under all five sets,
1,200 runs (240 of each set), on the harness built from ``9e048f9``. Six
``make fuzz`` of 40 seeds went one after another, alternating between the
mixed programs and the profile, each with ``JOBS=1 HARNESS_JOBS=2`` under
``nice`` and a ``FUZZ_DIR`` of its own, beside a timing run, a layout run
and other builds at sampled load averages of 6.6 to 13.3 on the 8 cores. A
batch took 175 to 233 seconds for the mixed programs and 884 to 1,076
seconds for the profile, 59 minutes in all. The mixed programs ran 198 to
89,336 instructions (median 6,092), and 48 of them have the S-mode phase.
The profile's programs ran 60,160 to 152,546 (median 93,838). Every program
built and reached ``tohost`` in Spike, and every run passed, so no new seed
joined the run list. No run had a decoder restart with an I-cache hit over
12 cycles or a restart that hit over 7, and 207 mixed and 472 profile runs
had a decoder restart of exactly 12 cycles. Over the profile's runs 40.7%
of the retired micro-ops came from the cache and 35.9% of the lookups hit.

Corner cases and targets
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - requirement
     - runs
   * - 32-bit instruction across a page boundary, ITLB miss on the second
       page
     - ``sv39``, ``sv48``, ``straddle_itlb_miss``, ``sv39_axi_errors``
   * - fence.i after a store to a line that the micro-op cache holds
     - ``uopc_smc``, ``uopc_smc_fast`` and ``uopc_smc_stress``, and
       ``smc``, ``fence_i_slow_fill`` and ``smc_random``
   * - flush while an I-cache fill is in flight, fill returning afterwards
     - ``flush_fill_in_flight``, and ``flush_reads_in_flight`` for fill and
       prefetch reads that return after one and after two flushes
   * - corrector sum exactly at threshold while the threshold counter
       saturates
     - ``test_sc`` alone (see Predictor unit benches)
   * - return stack overflow under mispredicted nesting
     - ``calls``, ``calls_backpressure``, ``resolve_at_retire``
   * - 7.2 micro-ops a cycle on loop kernels of up to 32 taken blocks,
       which the micro-BTB holds. A longer loop pays two cycles for each
       block that the micro-BTB misses
     - ``loops``, ``ubtb16``, ``ubtb32``, ``rvc_loop``
   * - conditional MPKI within 3% of the model
     - the runs with default traffic
   * - redirect latency of 8 and 12 cycles
     - 12 through the decoders and 8 on a micro-op cache hit on every run,
       except the runs that name ``--no-uopc-redirect-limit``
   * - micro-op cache hit rate of 90% up to 3,000 micro-ops
     - ``uop3k_uopc_hit_rate``, ``uop3k_alternate_uopc_hit_rate`` and the
       other ``PROGRAM_uopc_hit_rate`` runs

Cover points
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - cover point
     - event
   * - ``ubtb_hit_taken``, ``ubtb_full``, ``ubtb_thrash``
     - a taken micro-BTB hit, all 32 entries valid, an allocation that finds
       no entry with a zero useful count
   * - ``override_loop_exit``
     - an s2 override of a micro-BTB taken prediction to not taken
   * - ``block_extend_after_exit``
     - a block predicted to end at a taken branch runs to the window end
   * - ``uopq_full_lanes``, ``pack_across_blocks``
     - 8 valid rename lanes, and lanes of two blocks in one transfer
   * - ``rvc_expand_all_quadrants``, ``decode_six_wide``
     - RVC from quadrants 0, 1 and 2 in one window, six instructions decoded
       in one cycle
   * - ``ras_overflow``, ``ras_ret_call``, ``ras_alternate_link``,
       ``ras_repair_wrong_path``
     - a push onto 32 live entries, a pop and push in one jalr, a call or
       return through x5, a restore after wrong-path pushes or pops
   * - ``cti_ind``, ``cti_ind_call``, ``ind_offset_target``
     - an indirect jump, an indirect call, a jalr with a nonzero offset
   * - ``straddle_window``, ``straddle_line``, ``straddle_taken``,
       ``straddle_target``, ``smc_straddle``
     - a 32-bit instruction at offset 30 in straight-line code, across a
       line end, as the taken transfer, at a branch target, and patched by
       smc
   * - ``straddle_page_itlb_miss``
     - a straddle whose second page misses in the ITLB
   * - ``fuse_lui_addi``, ``fuse_auipc_jalr``, ``fuse_rejected_rd``,
       ``fuse_rejected_rs1``, ``fuse_across_window``
     - the two fusions, the pairs refused for rd and for rs1, and a pair
       split by a window end
   * - ``amo_crack``, ``amo_lane_limit``, ``amo_window_end``
     - a cracked AMO, a decode cycle cut by the 8-lane limit, an AMO whose
       second half ends its block
   * - ``itlb_superpage``, ``itlb_asid_switch``, ``itlb_global``
     - a hit on a 2 MiB, 1 GiB or 512 GiB page, a satp write to another
       ASID, a hit on a global entry under a second ASID
   * - ``itlb_replace``
     - an ITLB fill that replaces a valid entry of a full ITLB
   * - ``early_redirect_false_slot``
     - a predicted-taken slot that holds no control transfer
   * - ``early_redirect_empty_block``
     - a block after a straddle whose predicted-taken slot lies below its
       first instruction, dropped at its early redirect
   * - ``exc_page_fault``, ``exc_access_fault``, ``exc_illegal``,
       ``exc_illegal_rvc``, ``exc_illegal_straddle``
     - exception micro-ops of each cause, an illegal RVC, an illegal word
       across a line end
   * - ``exc_fault_second_part``, ``exc_fault_sequential``
     - a fault on the second page of a straddle (tval is pc + 2), a fault
       reached by falling off a page
   * - ``exc_first_after_reset``
     - a fault on the first instruction after reset
   * - ``noncanonical_sv39``, ``noncanonical_sv48``, ``pa_above_range_m``,
       ``pa_above_range_bare``
     - a non-canonical PC under each mode, a PC at or above 2^48 in M-mode
       and under Bare
   * - ``flush_fence_i``, ``flush_sfence_vma``, ``flush_satp``,
       ``flush_priv``, ``flush_interrupt``
     - a flush of each kind
   * - ``smc_next_instruction``
     - a patch of the instruction right after fence.i
   * - ``flush_restores_committed_history``
     - a flush after a block with a taken transfer has committed
   * - ``flush_ftq_full``
     - a flush while the FTQ is full
   * - ``flush_fill_in_flight``, ``fence_i_fill_in_flight``
     - a flush while a fill is outstanding, whose beats return after it,
       and the same for fence.i
   * - ``flush_prefetch_in_flight``
     - a fill read and a prefetch read that each return after two flushes
   * - ``fence_i_prefetch_done``, ``fence_i_prefetch_in_flight``
     - fence.i while a prefetch buffer holds a completed line that a
       store changed after its read and no demand access took, and while
       such a read is still outstanding (reported by
       ``clw_prefetch_observer``)
   * - ``prefetch_hit``, ``prefetch_join``
     - a demand miss served by a completed prefetch buffer, and one that
       waits on a prefetch read in flight
   * - ``prefetch_error_unreported``
     - a prefetch read with an error response, whose line is read again by
       demand without a fault
   * - ``resolve_at_retire``
     - a resolution and the retirement of its micro-op in one cycle
   * - ``rename_backpressure``, ``arready_backpressure``,
       ``ptw_backpressure``, ``axi_interleave``
     - valid lanes held by a low ready, an AR or L2 TLB request held, R
       beats of two IDs interleaved
   * - ``axi_error_fault``, ``exc_walk_access_fault``
     - an access fault from an R beat with an error response, and from an
       L2 TLB response
   * - ``reset_mid_traffic``, ``reset_fill_in_flight``,
       ``access_first_cycle_after_reset``
     - reset with micro-ops in flight, reset with an AXI read outstanding,
       every ready input high in the first cycle after release
   * - ``uopc_straddle_cache_to_decode``, ``uopc_straddle_decode_to_cache``
     - a cached block ending in a 32-bit instruction at offset 30 followed
       by a decoded block, and the reverse
   * - ``uopc_evict_spill``
     - an I-cache eviction of the line that a cached block's last
       instruction spills into
   * - ``uopc_extend_short_fill``
     - a block that was filled while its loop back-edge was predicted taken,
       looked up after s2 predicts the exit
   * - ``uopc_fence_i_held_line``, ``uopc_fence_i_fill_pending``
     - fence.i after a store to code held in the micro-op cache, and
       fence.i while the fill buffer holds a block with the old bytes
   * - ``uopc_satp_stale_btb``
     - a lookup after a satp write while the BTB holds the other root's
       return in that block
   * - ``uopc_redirect_hit``
     - a restart block that hits in the micro-op cache
   * - ``restart_held_at_rename``
     - a restart whose first correct-path micro-op waits at rename while
       the back-end model's reorder buffer is full
   * - ``useful_reset_beside_updates``
     - a useful reset sweep of the tagged tables while blocks update them
       (counted by ``clw_tage_reset_observer``)
   * - ``uopc_evict_by_way``
     - I-cache evictions in a set whose other lines the micro-op cache
       keeps hitting
   * - ``uopc_one_copy_range``
     - blocks of one window that end at different taken branches, served
       from the copy of the window's longest block
   * - ``uopc_transfer_records``
     - taken ends at the second and at the third other transfer of a line,
       looked up in turn with the line's longest block
   * - ``uopc_fill_beside_hits``
     - line writes, I-cache evictions and early redirects in the set of a
       loop whose blocks keep hitting
   * - ``uopc_straddle_skip``
     - a block that starts at halfword 1 behind a cached block ending in a
       32-bit instruction at offset 30
   * - ``uopc_hit_waits_beside_fill``
     - a hit behind a missed block that is predicted not taken, waiting
       for the predecode report while the missed block is filled into the
       same set
   * - ``uopc_evict_behind_miss``
     - an I-cache eviction of the line of cached blocks that wait to be
       taken behind older misses
   * - ``uopc_redirect_same_set``
     - mispredicts that restart into cached blocks of one set every pass
   * - ``uopc_priv_same_key``
     - a restart at a key whose copy under the other privilege mode holds
       other micro-ops
   * - ``uopc_fence_i_hot``
     - fence.i while the blocks fetched behind it have hit on the copy that
       the store made stale
   * - ``restart_straddle_lower``
     - a mispredict and an interrupt restart at a 32-bit instruction in
       halfword 15 of a lower window, through the decoders with an I-cache
       hit, with and without a taken slot at halfword 15 in the BTB entry
       that the restart block reads
   * - ``uopc_enter_fused_pair``
     - blocks that enter a window copy at the first instruction of a fused
       pair, and blocks at its second instruction while that copy is valid
   * - ``fuse_across_window_end``
     - a cached block that ends in a ``lui`` or ``c.lui`` whose ``addi``
       starts in the next window, and one whose fused pair ends in it, each
       followed by a lookup of the next block
   * - ``restart_beside_fill``
     - a decoder restart at a 32-bit instruction in halfword 15 of an upper
       window, with an I-cache hit, while a read of another line completes
   * - ``uopc_inclusion_cold_window``
     - a window whose I-cache line eight fresh line writes of its set have
       evicted, entered again and read from a fill buffer
   * - ``uopc_hit_after_exception``
     - a hit block predicted after a decoder block that ends in an exception
       micro-op (illegal instruction, failed line read, and a page whose
       execute permission an sfence.vma removed), waiting for the flush

Predictor unit benches
----------------------

``test_sc`` drives ``clw_sc`` alone through a thin wrapper with flat ports
(``dv/tb/sc/tb_sc_top.sv``) from a C++ testbench that links the model's
``ClwCorrector``. Every prediction that the bench compares must give the
model's sum (``centered_sum`` of the metadata) and reverse bit for both
slots. Table effects show up in the sums and reverse bits of later
predictions, because every block is predicted against the model's tables.
The local history of the metadata (``local_hist``) must equal the model's
in every read that reaches s2, compared or not, because only updates write
that table.

- Random batches. Up to four blocks are predicted back to back, from pools
  of 48 start PCs, 12 paths and 24 histories, with random TAGE directions
  and confidences. They are then updated in order with random valid,
  conditional, executed and taken bits, while random reads compete for the
  tables in two cycles of three. Blocks of a batch use different buckets,
  so no threshold moves between a prediction and its update, and the
  competing reads are not compared. After each batch the tables stay idle
  for 24 cycles.
- Upper corner. One bucket is brought to an odd threshold. A small pool of
  lookups is trained towards taken until one of them sums exactly to the
  threshold with the corrector against TAGE, and the bucket counter is then
  moved to 63 with wrong outcomes on fresh histories. That lookup must keep
  TAGE's direction, and its wrong outcome must raise the threshold and
  clear the counter. The bench then moves the threshold on to an odd value
  and reads a sum equal to it, which a design that missed the raise would
  reverse.
- Lower corner. The same with the counter at -64 and a right outcome, which
  must lower the threshold. The probe reads a sum one above the new
  threshold, which only the lowered threshold reverses.
- Local history back to back. A fresh block is trained taken until its sum
  clears the threshold, then predicted twice from the same history. The
  first update is wrong and starts a job, the second is right and needs
  none, so they are accepted in consecutive cycles. The block is read in the
  cycle of the second update and in the next one, where each read and the
  second update meet a history write that has not yet reached the table.
  Eight blocks must reach this case, or the run fails.

We add no top-level run for this corner. The harness sees neither the sum
nor the threshold, and it compares the front end with the model only
through the MPKI figures, so one wrong threshold step would change a few
predictions among thousands. The model counts such updates
(``threshold corners`` in ``clw_harness --model-only``). It meets one or
two in ``trips``, ``sort``, ``search`` and ``tree``, and none in the
other programs.

``test_tage`` drives ``clw_tage`` the same way (``dv/tb/tage/tb_tage_top.sv``)
and links the model's ``ClwTage`` and base table. A lookup is compared only
when no update was accepted and ``tage_bp_busy`` stayed low from its s0 to
its s2, the condition under which the predictor notes promise the model's
values. It must then give ``taken``, ``ctr``, ``weak`` and ``conf`` of the
hand-over for both slots, the index, tag, TAGE direction and base counters
of the metadata, and the useful counter of the entry of every table and
slot, which the bench top reads from the s2 registers. Checkpoints come from a pool of 12 random ones,
so the same folds and path recur and the tables fill with hits.

- Random batches of up to four blocks, as for the corrector, whose updates
  touch different base counters and different row pairs of every tagged
  table, so the update order alone decides the outcome. The tables are
  idle (``tage_bp_busy`` low) before each batch.
- Each update record is a retired block: slots run in offset order until
  one is taken or the block is cut, and a block that runs past both slots
  can end with a taken branch that the BTB inserts into a free slot
  (``btb_bp_insert``), conditional in three of four cases.
- The bench builds the design and the model with a useful reset every 256
  allocations (``TAGE_TB_USEFUL_PERIOD``), so that many sweeps run beside
  the batches. Lookups during a sweep are compared like any other, because
  the halving comes first for every row the sweep has not reached.
- A run must see a useful reset, a forced cycle, a new provider handing
  over the alternate's direction, an update accepted during a sweep and an
  exact lookup read during a sweep, or it fails. The sweep is seen through
  the bench top (``sweeping``), for these counts only. An allocation that
  finds no free entry is counted but not required, because random traffic
  rarely makes every entry above the provider useful.

The ``clw_npc`` bench of ``test_bp`` (``dv/tb/bp/tb_npc.sv``) checks the
two searches and the two training records of a cycle against a model of the
micro-BTB, written from Prediction, Micro-BTB and Microarchitecture, Two
blocks a cycle. The model applies the two training records of a cycle one
after the other, and a search in the training cycle takes the youngest
record of its tag.
After every cycle with training records the bench compares the valid bits,
tags, useful counts and round-robin pointer of the table with the model's,
because the replacement rule fixes where each block is placed. The pair
cases are:

- pair searches. 6,000 cycles of two random records from a pool of 40
  blocks, a quarter of them with both records of one tag, beside a search
  at one record's start or at a random block. Both searches are checked,
  B at the model's next PC of A, and the PC register must then hold A's
  start, A's next PC or B's next PC for an advance of 0, 1 or 2
- a one-block loop over a full micro-BTB. Every entry is brought to a
  useful count of 3, and the loop block then sends both records of every
  cycle with its own tag for 48 cycles. Both searches must hit through the
  forward, the records count entries down until the older's count-down
  leaves an entry at zero, the younger then takes that entry, and the loop
  block must end up in exactly one entry
- two records of different tags on a full micro-BTB for 96 cycles, each
  counting an entry down in turn, with the pointer moving by two a cycle,
  until entries reach zero and both records allocate
- an older override. The older record arrives with the override, and the
  younger record is not valid while its fields hold a new taken block or a
  present block trained not taken. The table must show the older record
  alone

``clw_npc_checker`` is bound into ``clw_npc`` in this bench, in ``tb_bp``
and in the harness. It asserts that no two valid entries hold one tag, that
both searches and both training lookups match at most one entry, that B
starts at A's next PC, that the PC register follows the advance count, that
each search takes the younger record when both carry its tag, and that a
younger record in an override cycle belongs to the overriding block.

``make test_sc SEED=1`` gave:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - result
     - count
   * - predictions compared
     - 7,803
   * - updates, and slots trained
     - 7,803 and 9,597
   * - reverse bits seen set
     - 450
   * - threshold moves in the model
     - 6
   * - cycles with a read held off by ``sc_bp_force``
     - 3
   * - local histories compared
     - 25,868
   * - back-to-back local history blocks
     - 8 of 8
   * - upper corner (sum 35 at threshold 35, counter 63), probe at 37
     - reached, threshold raised to 36
   * - lower corner (sum 33 at threshold 33, counter -64), probe at 33
     - reached, threshold lowered to 32

``make test_tage SEED=1`` gave:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - result
     - count
   * - lookups compared (not exact, skipped)
     - 19,952 (46,617)
   * - slots whose provider is a tagged table
     - 34,852
   * - slots where a new provider handed over the alternate
     - 10,355
   * - updates, and slots trained
     - 19,952 and 20,341
   * - base insertions of a conditional
     - 293
   * - useful resets, and allocations with no free entry
     - 18 and 0
   * - updates accepted during a sweep
     - 5,459
   * - lookups compared during a sweep
     - 5,456
   * - cycles with a read held off by ``tage_bp_force``
     - 11

Micro-op cache unit bench
-------------------------

``test_uopc`` drives ``clw_uopc`` alone with random fetch, fill, eviction,
flush and kill traffic and keeps its own model of the tags. The model
follows the Microarchitecture notes (Micro-op cache): one visible copy per
start, the transfers each line records, the check of a queued block against
the start's copy, hidden lines shown and the older copy removed by the last
line, lines written with ``rrpv`` 1, the victim order among the way numbers
that the look-ahead does not hold, the line decided one cycle after the row
of the head's set is read and written at the edge after its decision, the
look-ahead itself, the miss of a lookup whose matching line an eviction of
its cycle removes and the wait of a hit whose way is written in its cycle, bypassed writes with ageing on every second bypass of a
set, the shared last line of a lower-half block, entry into the window
copy at a later start, and way links that an eviction of one I-cache way
follows. As in the design, the fill lanes reach the model's fill buffer a
cycle after the writer hands them over, and a kill in either cycle drops
them. The model keeps the entry points of each line from the micro-ops
it writes there. The model decides a hit by marking
every block index that a visible line of the start holds and requiring all
of them up to the end, not by the sums the design uses. Every lookup
outcome, every hit block and every handshake is compared.

One FTQ block in fifty is predicted taken at an end that predecode
rejects: before the block's first instruction (an empty range) or on an
instruction that is no transfer. One block in ten that starts past
halfword 0 also gets an empty range, which ends at a transfer that the
window from halfword 0 holds before the block's start, as do half the
other empty ranges where the window has such a transfer. A window copy
that holds the end must then refuse the entry. Half the entry points drawn
in a window that the window before runs into, which is decoded from
halfword 1 on the sequential path, are instruction starts of that decode,
so later starts enter window copies at halfword 1. One random eviction in eight takes the
next window of a two-line copy that spills, and turns the copy's start hot,
so that its first line is looked up after the tail is gone. One random
eviction in four takes the way that the head of the line queue or the copy
of the FTQ head block is linked to. A straddling
micro-op that has not reached the fill lanes takes the bytes of the next
line as they are after an eviction, because predecode completes it from the
next block's fetch.

A seed runs 100,000 cycles in about 20 seconds. ``make test_uopc`` runs
seeds 1 to 10, and each seed reports a result of its own
(``test_uopc_seed1`` and so on). ``make test_uopc SEED=N`` runs seed N
alone, and ``SIM_FLAGS`` given on the command line replaces the seed's
flags, for example to add ``+trace_set=N``, which prints the model's ways
of set N at each lookup, block end and line write of that set.

At the end of a seed the bench prints how often each event below occurred,
and the seed fails when one of them never did.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - event
     - counted when
   * - lookups, hits, misses
     - a block is taken from the FTQ. A block that is not looked up counts
       as a miss
   * - blocks filled, blocks dropped at a full line queue
     - the model queues a block that ended in the fill lanes, or drops it
   * - blocks queued after ending behind another, held blocks given up at
       the next end
     - a block that ended behind the first end of its writer cycle is
       queued in a later cycle, or is still held when the next block ends
   * - hits at the third or later transfer record of a line
     - a taken end hits at a transfer of a line that holds two others
       before it
   * - valid lines replaced, bypassed line writes
     - a line write finds a valid victim, or no victim
   * - lines written invalid after an eviction in their write cycle
     - an eviction in the write stage of a line names its links
   * - hits that wait on a line write of their way
     - the block at the FTQ head would hit, but a line is written into one
       of its ways in that cycle
   * - line writes in a kill cycle, line writes in an invalidating flush
     - a line decided in the cycle before meets a kill, or a fence.i,
       sfence.vma or satp write
   * - lines decided as the buffer of their bytes is written
     - the I-cache writes the buffer that a decided line's link names in
       the cycle of the decision
   * - link reports that meet the eviction of their way
     - a next-window link report arrives in the cycle that evicts the way
       it names, which clears the fill permission of its FTQ entry
   * - line decisions held by an eviction of their set
     - the row of the head's set is in place, but an eviction of the cycle
       names that set or the set after it
   * - shared line writes, hits through a shared line
     - an owner writes its last line shared, or a hit reads a block head in
       ``cont`` slots
   * - hits after a predecode report, hits that a predecode report turns
       into misses, misses after a late start without a report, skips
       after a hit, blocks decoded after a straddle
     - the cases of Skip and carry
   * - copies refused for their end, their kind or a jump at the window end
     - the start's copy is in the set but holds no transfer at the end, or
       one of another kind, or ends at the window end with a jump or call
   * - hits on a longer copy
     - a hit whose copy holds the micro-op after the end
   * - hits entering the window copy at a later start, hits entering a
       window copy at halfword 1
     - a hit of a block without a line of its own, served from its window
       copy, and the same where that copy starts at halfword 1
   * - misses on a window copy ending before the entry
     - a miss of such a block whose window copy holds its taken end, before
       the entry micro-op
   * - prefix hits after a bypassed tail, prefix hits after a spill
       eviction of the tail
     - a hit on a copy without its last line, whose last line was bypassed,
       or removed by the eviction of its next window
   * - blocks queued behind a shorter block of their start, blocks queued
       behind a longer block of their start
     - two misses of one start reach the line queue back to back, short
       then long and long then short. The checker's single-copy assertion
       and the model's outcomes then show one copy
   * - queued blocks dropped as covered, older copies removed by a last
       line, lines of later starts removed by a window copy, lines removed
       by a window copy at halfword 1, lines of later starts taken as
       victims by a window copy, last lines of a hidden block in a way not
       hit since its write, bypasses after a first line
     - the cases of Fill and Replacement
   * - lookups with an empty range, lookups ending on a plain instruction
     - a taken end before the first instruction of the key, or on an
       instruction that is no transfer. The model has both miss
   * - out-of-range keys
     - a block key whose bits 63 to 48 differ from bit 47
   * - evictions, spilling lines cleared by way
     - the I-cache reports an eviction, and it clears a spilling line of the
       set below through its next-window link
   * - lines kept by an eviction of their set, spilling lines kept by an
       eviction of the next set
     - a valid line of the evicted set, or a spilling line of the set below,
       is linked to another way and stays
   * - queued blocks dropped by an eviction
     - a queued block linked to the evicted way reaches the queue head and
       leaves without a write
   * - lines written from a buffer, buffer writes
     - a line is written while its link names a buffer, or the I-cache
       writes a buffer into a way
   * - spills linked through the next entry, spills refused as the next
       entry was taken again, spills linked by their own access
     - a spilling block that ends in the fill lanes takes the next-window
       link of the next FTQ entry, finds that entry taken again after a
       kill or redirect, or takes the link of its own extra access
   * - evictions, fence.i, sfence.vma and satp writes in mid-fill
     - the fill buffer holds part of a block or the line queue holds a
       block in the cycle of the event
   * - evictions, fence.i, sfence.vma and satp writes in mid-delivery
     - a hit block is in u1 in the cycle of the event
   * - evictions of the set in mid-delivery
     - the evicted set is that of the hit block in u1
   * - lookups that lose their hit to an eviction
     - the block at the FTQ head would hit in the model but for the
       eviction in its cycle
   * - invalidating flushes with a line queued
     - any of the three flush kinds above finds a block in the line queue
   * - kills in mid-fill, kills that leave blocks queued, blocks queued in
       a kill cycle
     - a kill finds a missed block on its way to the fill buffer, or blocks
       in the line queue, which it keeps, or a block offered in its cycle
   * - early redirects, resets
     - predecode redirects after a report, or ``rst_n`` is asserted in
       mid-traffic
   * - blocks presented in the first cycle after a reset
     - the FTQ presents a block in the cycle ``rst_n`` rises, and its
       lookup is judged as in any other cycle

In ``make test_uopc`` the rarest of these are the hits that a predecode
report turns into misses (5 to 14 a seed) and the three flush kinds in
mid-delivery (8 to 26 each a seed).

The model takes the owner's taken transfer (Line sharing) to be
``pred_taken`` on the owner's last micro-op, and it leaves the lines written
earlier for the head block out of its victims, as Replacement says.

The bench cannot see the following:

- After the first lookup that differs, the model and the design hold
  different sets, so later errors of a seed may follow from the first and
  are not judged on their own.
- Victim choice, ``rrpv``, the bypass bit and the clearing of older copies
  are seen only through later lookup outcomes. A wrong way or age that no
  later lookup of the set reaches before the set is cleared goes unseen.
- ``clw_uopc_writer`` is not in the bench. The testbench plays it, so the
  staging buffer, the merge of the two paths in FTQ order and
  ``uopc_wr_fetch_idx`` are checked only by the top-level runs and the
  writer's bound checker.
- No miss is taken in an eviction cycle, because the notes do not say
  whether such a block was passed before the eviction. Only next-window
  link reports meet an eviction of their way.
- Evictions name random sets, not the sets of lines the I-cache holds, and
  ``csr_priv`` changes only with a ``FLUSH_PRIV`` flush.
- The unit has one clock and one reset, and only a lookup is judged in the
  first cycle after reset, because no fill or report can be pending then.

Queue writer unit bench
-----------------------

``test_uopc_writer`` drives ``clw_uopc_writer`` alone. The bench plays the
FTQ, the micro-op cache and the decoders, and keeps the expected stream
itself: every micro-op of every block taken from the FTQ, in FTQ order,
with its block and source. Each written lane must be the record of the
next micro-op of that stream, which the bench forms itself from the
Microarchitecture notes (Micro-op record), and each fill lane must be that
micro-op whole. Nothing may be left in the stream at the end of the run, so
a lost, repeated, reordered or altered micro-op fails the seed.

The environment follows the Microarchitecture notes:

- the FTQ hands out at most one block a cycle and holds at most 24 blocks
  that are not yet written in full
- a hit is taken only while ``wr_uopc_ready`` is set and is presented in
  the next cycle for one cycle, with ``wait_valid`` and ``wait_idx`` naming
  the block before it when that block went to the decoders
- a decoded block reaches the decoder lanes two to five cycles after it
  was taken, 0 to 8 micro-ops a cycle across block ends, and the lanes
  hold until ``uopq_dec_ready``
- an early redirect is raised for the youngest decoded block while some of
  its micro-ops have not reached a lane, and ``rec_ifu_redirect`` follows in
  the next cycle. Hits taken after that block leave the stream, the hit in
  u1 is not presented in the redirect cycle, and the next block goes to the
  decoders
- a decoded block may end in an exception micro-op. After it the FTQ side
  takes only hit blocks, as the micro-op cache does while decode holds
  ``dec_pd_stop``, and the first of them waits for the exception's block.
  These blocks never join the expected stream, so writing one fails the
  seed. A kill follows once the stream is empty
- kills, resets in mid-traffic and queue backpressure come at random rates
  that change every 500 cycles

Micro-op fields are random within the micro-op format and its rules at the
rename port (Interface, Micro-op format), from ``dv/tb/common/tb_uop_pkg.sv``,
which ``test_uopq`` shares. A hit block shares
one window and carries a target only on a predicted-taken last micro-op, as
the micro-op cache builds it. Per cycle the bench also checks that the write
lanes are packed from lane 0, that one write never mixes the two sources,
and that the fill lanes equal the decoded write lanes. A write must come
within 64 cycles of a ready queue while micro-ops are due.

A seed runs 60,000 cycles and a drain of 400 in about a second. ``make
test_uopc_writer`` runs seeds 1 to 4, each with a result of its own
(``test_uopc_writer_seed1`` and so on), and ``SEED=N`` runs seed N alone.
``+trace`` in ``SIM_FLAGS`` prints the inputs and lanes of every cycle. A
seed fails when it saw no hit behind a decoded block, no dropped hit, no
kill, reset or exception, no hit after an exception, no full write or no
write across a block end.

The bench cannot see the cycle in which a micro-op is written, only its
order, so a writer that holds a block longer than it must passes as long
as the 64-cycle watchdog does not fire. Throughput and redirect latency are
measured by the top-level runs.

Formal proofs
-------------

``make formal`` runs every SymbiYosys task in ``dv/formal/<unit>/`` and CI
runs it beside lint and elab. Each task proves one unit inside a wrapper
module, at a reduced size where the unit has size parameters. The wrapper drives the unit's ports from free
inputs, shapes them so that every value it passes is legal (an R beat only
for an outstanding ID, a hit only when the staging buffer has room), and
keeps the model state the properties need. The properties read only ports.

Every property of a task is written twice in its wrapper: as an immediate
assertion under ``FORMAL`` for SymbiYosys, and as a concurrent assertion for
Verilator.
A wrapper that also holds a module named ``*_sim`` is built by Verilator with
the project flags and runs 200,000 cycles of random input with its
concurrent assertions on. That run counts the events its properties are
about and fails when one of them never happened. The FTQ, return stack and
micro-op queue proofs have their concurrent forms in the bound checkers
instead (``clw_ftq_checker``, ``clw_ras_checker``, ``clw_uopq_checker``),
which run at full size in every test.

A task fails when its proof fails, is undecided, or runs past
``FORMAL_TIMEOUT`` (600 s by default). A cover task fails when one of its
cover points is not reached within its depth. The result line of a bounded
run or a cover task gives its depth.

.. list-table::
   :header-rows: 1
   :widths: 26 22 20 32

   * - task
     - unit and size
     - engine
     - result
   * - ``clw_ftq_order``
     - ``clw_ftq``, 4 entries
     - smtbmc yices, k-induction at depth 8
     - proved
   * - ``clw_ras_repair``
     - ``clw_ras``, 2 FTQ entries, 2 stack entries, two s2 ops and two
       commits a cycle
     - abc pdr
     - proved
   * - ``clw_ras_repair_cover``
     - the same wrapper and size
     - smtbmc yices, cover to depth 12
     - all 8 cover points reached
   * - ``clw_uopq_conservation``
     - ``clw_uopq``, 4 entries, 2 lanes
     - abc pdr
     - proved
   * - ``clw_icache_fill_ids``
     - ``clw_icache_fill``, 3 buffers, line data left out
     - abc pdr
     - proved
   * - ``clw_icache_fill_data``
     - ``clw_icache_fill``, 2 buffers
     - abc bmc3
     - no failure to depth 12
   * - ``clw_icache_prefetch_alloc``
     - ``clw_icache_prefetch``, full size
     - abc pdr
     - proved
   * - ``clw_itlb_walk``
     - ``clw_itlb``, 2 entries
     - abc bmc3
     - no failure to depth 24

One ``make -j4 formal JOBS=2`` run on an 8-core machine at a load of about
20 took 4 min 2 s of wall time and 4 min 14 s of processor time, most of it
in the five Verilator builds. The proofs themselves took 121 s of processor
time, 49 s of it in ``clw_uopq_conservation`` and 34 s in
``clw_ras_repair``. We have not timed the stage on an idle machine. The
Verilator runs print these counts:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - run
     - events in 200,000 cycles (seed 1)
   * - ``clw_icache_fill_ids_sim``
     - 27,762 reads, 6,407 fence.i with a read in flight, 3,769 reuses of a
       done buffer, 4,900 reads with an error
   * - ``clw_icache_prefetch_alloc_sim``
     - 15,903 allocations, 304 reuses of a done buffer
   * - ``clw_decode_buffer_order_sim``
     - 632,822 records written, 119,823 cycles without room for 16 more,
       3,033 clears of a buffer that held records
   * - ``clw_itlb_walk_sim``
     - 12,651 walks, 3,164 responses that may not fill, 2,685 hits and
       9,146 misses checked
   * - ``clw_uopc_writer_order_sim``
     - 606,994 micro-ops written, 34,566 hit blocks, 22,944 of them behind
       a decoded block, 8,728 early redirects, 3,973 of them dropping hits

Fill buffers and AXI IDs
~~~~~~~~~~~~~~~~~~~~~~~~

The wrapper plays the I-cache and an AXI slave. The I-cache allocates a
buffer that is free, or done without poison or error, never in a fence.i
cycle, and frees a done buffer outside fence.i. Lines differ in their two
low bits. The slave takes AR when its free ``arready`` is high and returns
four beats of any accepted ID in any interleaving, with an occasional error
response. Beat data repeats one nibble, so that each beat of a line is told
apart. The properties are:

- every AR is a wrapping burst of four 16-byte beats with an ID below the
  buffer count, and holds until ``arready``
- the AR register is never idle for two cycles in a row while a buffer
  waits to issue
- no AR uses an ID whose last beat has not arrived, and every allocation
  issues exactly one AR, for its own line and first beat
- a buffer is valid and not done from its allocation to its last beat, and
  done in the cycle after that beat. It becomes valid only by an allocation,
  without poison or error, and is freed only when done
- fence.i poisons every valid buffer, and the poison stays until the
  buffer is allocated again
- a done buffer reports an error exactly when one of its beats had one, and
  holds every beat at its place in the line (``clw_icache_fill_data`` only,
  because the line data makes the unbounded proof too slow)

Prefetch buffer allocation
~~~~~~~~~~~~~~~~~~~~~~~~~~

The fill buffer proof takes as given that a buffer is allocated only when
free, or when done, clean and not taken. For the demand buffers this is the
I-cache's own choice, and for the prefetch buffers ``clw_icache_prefetch``
makes it, so a second proof checks that module at full size. Its wrapper
drives every input freely, except that the init sweep ends once, a buffer is
done only while valid and clean only while done, and lines differ in two
page and two set bits. The properties are:

- ``icache_ftq_prefetch_ready`` and every allocation come only after the
  init sweep and outside a kill or redirect cycle
- at most one prefetch buffer is allocated in a cycle
- a buffer is allocated only when free, or when done, clean, not taken and
  not matched by f1 in that cycle, and a free buffer is chosen before one
  that holds a line, the lower number first
- the allocated line is the one p1 probed, with the probe's PPN, after a
  probe hit, and no live buffer holds it and no fill buffer takes it in the
  same cycle

The release rule and the tag match are not checked, because they depend on
state that the ports do not show.

ITLB walks
~~~~~~~~~~

The wrapper plays the I-cache, the back end and the L2 TLB. Lookups and
probes use four 4 KiB pages at the bottom of the address space. satp and the
privilege level change only in the cycle of a flush that names them, as at
the top-level ports. The L2 TLB takes a request when its free
``ptw_req_ready`` is high and answers it after any delay with a 4 KiB leaf,
free permission bits and an occasional fault. The properties are:

- at most one request is outstanding. A request holds until accepted,
  comes only after the init sweep and in Sv39 or Sv48, and names a page
  that a lookup missed, so a probe never starts a walk
- ``itlb_icache_busy`` is set while a request waits or is outstanding
- a lookup that misses with no walk in progress and no kill, in both its f0
  and f1 cycles, shows its request in the next cycle
- after an sfence.vma of every entry, no lookup gets a translation until a
  response arrives that may fill
- after a response that fills, a lookup of its page with the permissions
  granted hits with the response PPN, until the next sfence.vma, satp write
  or walk (a walk may take the filled entry as its victim)

The Fetch notes let a response fill only if no sfence.vma or satp write was
seen from the request up to the response, and leave open where the request
begins. The design also counts a flush of either kind in the cycle before
the request first shows, which is the f0 cycle of the lookup that missed.
We take a response as one that may fill when the window from acceptance saw
neither kind, and as one that must fill when the window from the cycle
before the request saw neither.

Queue writer order
~~~~~~~~~~~~~~~~~~

``dv/formal/uopc/clw_uopc_writer_order_formal.sv`` plays the FTQ, the
micro-op cache, the decoders and the queue around ``clw_uopc_writer``. The
FTQ hands out one block a cycle outside a kill, and each block goes to the
cache or to the decoders at random. A hit is taken only while
``wr_uopc_ready`` is set and reaches the writer in the next cycle, with
``wait_valid`` and ``wait_idx`` naming the block before it when that block
went to the decoders. Up to three decoded blocks are in flight. Their
micro-ops reach the decoder lanes two cycles or more after the block was
taken, up to eight a cycle across block ends, and stay until
``uopq_dec_ready``. Blocks hold 1 to 16 micro-ops. An early redirect is
raised on ``pd_rec_early_valid`` for the youngest decoded block still in
flight, and ``rec_ifu_redirect`` with ``REDIRECT_EARLY`` and that block's
FTQ index follows in the next cycle unless a kill comes first. Every hit
taken after the redirecting block is then dropped, while that block's own
micro-ops still arrive, and the FTQ restarts behind it with a decoded block.
Each micro-op carries its place in the stream in ``inst`` and its block,
end and source in ``imm``, and ``pc`` is zero so that a hit block shares
one window. The properties are:

- the queue write lanes are packed from lane 0
- every written micro-op is the next one of the stream, skipping the hits
  that an early redirect dropped, so no micro-op or block is lost, repeated
  or written out of FTQ order
- the lanes of one cycle come from one source
- the fill lanes equal the write lanes in a cycle with decoder micro-ops
  and a ready queue, and are empty otherwise
- the queue is written at least once in every 48 cycles while a block taken
  from the FTQ is not yet written. The random lanes and queue readiness
  leave gaps, and the longest seen with seed 1 is 10 cycles

These properties run only as concurrent assertions in Verilator. At the
writer's full micro-op width SymbiYosys builds a model of about 14,500 flops
and 11,000 inputs, on which abc ``bmc3`` needed a minute to reach depth 5 and
had not finished depth 6 after three more minutes, and abc ``pdr`` made no
progress in five minutes. A copy of the wrapper that never sets ``wait_valid``
makes the run fail at cycle 12, and one that expects the dropped hits fails
at cycle 61, so the order check is not vacuous. The
missing proof is listed in the Known issues.

Instruction buffer order
~~~~~~~~~~~~~~~~~~~~~~~~

``dv/formal/decode/clw_decode_buffer_order_formal.sv`` plays predecode and
the run selection around ``clw_decode_buffer``. Predecode writes 0 to 16
records in a cycle while 16 more fit, the selection takes 0 to 6 of those
held from the head, and a clear comes in a cycle of its own. Every field of
a record follows from its place in the stream. The properties are:

- ``buf_count`` equals the records written and not yet taken or cleared
- every head slot below that count holds the next record of the stream in
  ``buf_head_inst``, and its hint, ``eob`` and ``exc_valid`` in
  ``buf_head_select``

These too run only as concurrent assertions in Verilator, because
SymbiYosys meets the same limit as on the writer: the 32 full records give a
model of about 6,300 flops, and abc ``bmc3`` needed 55 s for depth 5.

Results
-------

Merged design
~~~~~~~~~~~~~

With the fusion-head rule, the ``fusion_carry`` runs, entry at a later
start and the late-start rule merged (``03b2287``), we ran ``make lint`` and
``make test JOBS=2 TEST_JOBS=2`` on a clean clone beside layout runs and
other builds, at a load of 7 to 14, which took 19 min 18 s together. Lint
passed, and ``make test`` passed 243 steps and failed none, with no known
failing test left in that tree. In ``make test_top`` all 190 runs and ``top_target_mpki``
passed (8.441 against 8.236, +2.5%). The throughput runs gave 7.977
(``loops``), 7.850 (``ubtb16``), 7.778 (``ubtb32``) and 7.905
(``rvc_loop``) micro-ops a cycle, ``uop3k_uopc_hit_rate`` 92.25% (86.51%
per lookup) and ``sort_uopc_hit_rate`` 97.09% (95.30% per lookup) of
retired micro-ops. Every restart that hit reached rename in at most 7
cycles, and every decoder restart with an I-cache hit in at most 12 (34
runs at 12). ``fuzz_3245_wrong_path``, ``uopc_ends`` and
``fusion_carry_10_wrong_path`` pass. The runs ``uopc_two_transfers``,
``uopc_three_transfers`` and ``fuzz_uopc_7_backpressure`` joined the list
after this run.

With them on the list (``34d2639``), ``.ci/run`` on a clean clone with an
empty ``HOME``, beside one layout run at the lowest scheduling priority,
passed in 21 min 15 s. Lint, elab and the formal checks passed,
``mutants-ci`` killed 60 rows and the two waived rows survived, and
``make test`` passed 245 steps and failed none, with
``uopc_three_transfers``, ``fuzz_uopc_260_interrupts`` and
``fuzz_uopc_279_interrupts`` failing as known issues. Its suite MPKI was
8.441 against 8.236 of the model.

On the tree with the staged line write, the per-slot transfer records,
the held block ends, the next halfword of lower-half blocks and the one-hot
update row of the FTQ (``5e214f1``), ``.ci/run`` on a clean clone with an
empty ``HOME`` passed lint, elab, the formal checks and ``make test`` (269
steps passed, none failed, no failing test left in the known issues, suite
MPKI 8.453 against 8.236), but failed ``mutants-ci``: the ``tb_uopc`` build
of ``m064`` took 5 min 14 s beside the proofs and four other mutant builds,
past the limit of 300 s. ``.ci/run`` now runs the mutants after lint, elab
and the proofs. With that change (``d061c77``) it passed in 27 min 5 s, with
60 rows killed, the two waived rows surviving, and ``make test`` 269 passed,
0 failed.

Fusion head before a carried instruction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the head's role dropped before a carried instruction that cannot be
its tail (Predecode and decode, Implementation), built on ``94122c3``, we
ran the predecode bench and the top-level runs that straddles and fusion
reach. The top-level runs went one at a time with ``build/clw_harness`` of
``make harness``, each with its line of the run list as ``make test_top``
starts it. ``make test_top`` as a whole and ``make test`` were not run, and
the change was not synthesized.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - run
     - result
   * - ``make test_predecode``, seeds 1 to 5
     - all pass. Heads before a carried instruction with the role dropped
       450, 209, 554, 872 and 135, kept 1,010, 1,111, 292, 411 and 479
   * - ``make test_decode``, seed 1
     - passes, with decode and its bench unchanged
   * - ``fuzz_3245_wrong_path``
     - passes, worst decoder restart with an I-cache hit 11 cycles. The RTL
       before the change, built apart the same way, fails it at cycle
       17,378 with 13 cycles, as listed before
   * - the 56 runs named ``rvc*``, ``fusion*``, ``fused*``,
       ``straddle*``, ``uopc_straddle*``, ``sv39_walk_fault_straddle`` and
       ``fuzz_*``
     - all pass, worst decoder restart with an I-cache hit 12 cycles in 24
       runs and 11 in the other 32
   * - ``make lint``, ``make elab``
     - clean, passes
   * - ``scripts/mutants run m021 m024 m032``, the rows on
       ``clw_predecode``, whose lines did not change
     - all killed by ``test_predecode``

``test_predecode`` also failed on four copies of the RTL: the one before the
change, one that drops the role whatever the carried halfword, one that
compares the kind alone and one that compares rd alone.

Fusion heads and carried instructions in decode and at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On ``b00f7a6`` we gave ``test_decode`` heads before a carried instruction
(Predecode and decode, Verification) and added ``fusion_carry`` with its
runs. The RTL did not change. The harness runs went one at a time with
``build/clw_harness`` and the four ``--min-count`` options of the run list,
those of seeds 11 to 40 with ``wrong_path`` and of seed 11 with the other
sets with an uncommitted copy of the harness that also prints every
restart. The three rows of the run list also went through
``make test_top`` with a run list of those rows alone, which gave ``PASS``
for the first two, ``KNOWN`` for ``fusion_carry_10_wrong_path`` in the
summary of ``make test``, and a failing ``top_target_mpki``, because no
row of that list has default traffic. ``make test``, ``make test_top`` as
a whole and ``make fuzz`` were not run.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - run
     - result
   * - ``make test_decode``, seeds 1 to 20
     - all pass. Heads whose role was dropped 706 to 777 a seed, the
       longest wait 8 cycles (9 with seeds 2, 17 and 18), kept and fused
       540 to 681, kept without fusing 155 to 211
   * - two copies of the testbench, one writing the head's role where the
       rule drops it and one dropping it always
     - both fail, the first with dropped heads not delivered within 20
       cycles, the second with fused micro-ops that differ
   * - ``fusion_carry``, harness seeds 1 to 10, each with the options of
       ``plain``, ``backpressure``, ``slow_l2``, ``interrupts`` and
       ``wrong_path``
     - 49 of 50 pass. Seed 10 with ``wrong_path`` fails with a 13-cycle
       decoder restart (Blocks after a late start). Every other run has a
       worst decoder restart with an I-cache hit of 12 cycles (303 to 736
       of them a run) and a worst restart that hit of 7
   * - ``fusion_carry``, seeds 11 to 40 with ``wrong_path``
     - all pass, worst decoder restart with an I-cache hit 12 cycles
   * - ``fusion_carry``, seeds 11 to 20 with ``plain``, ``backpressure``,
       ``slow_l2`` and ``interrupts``
     - all 40 pass, worst decoder restart with an I-cache hit 12 cycles,
       worst restart that hit 7
   * - decoder restarts with an I-cache hit at the heads, from the prints
       of seeds 1, 2 and 10 to 40 with ``wrong_path``
     - 12 cycles at every kept head (``lui``+``addi``, ``c.lui``+``addi``,
       ``lui``+``addi`` of another rs1, ``auipc``+``jalr``), once 13, and
       11 at every head whose role was dropped (``lui``+``addi`` of another
       rd, ``lui``+``addiw``, ``c.lui``+``addi`` of another rd,
       ``auipc``+``addi``), 2,265 restarts in all. ``auipc``+``jalr`` of
       another rd, whose role is dropped too, took 12 in 118 of 136, so the
       carried ``jalr`` costs a cycle there for a reason not traced

The ``decoder_restart_hit`` count covers every decoder restart with an
I-cache hit, not only those at a head. The run list therefore relies on
the program's structure for restarts at heads, and the prints above are
our only measure of them.

Blocks after a late start
~~~~~~~~~~~~~~~~~~~~~~~~~

``fusion_carry_10_wrong_path`` restarted once in 13 cycles, at the
``c.lui`` head at 0x8000_2efc (mispredict in cycle 96,879). We printed the
front end cycle by cycle in an uncommitted copy of the harness. The restart
block went to f0 in c5 as planned. The next block (0x8000_2f00) would have
hit a copy keyed at 0x8000_2f00, which a wrong-path mispredict to that
halfword had filled in cycle 96,825, so it waited in u0 for the predecode
report of the restart block. The report came in c7 with a carry, the block
missed and went to f0 in c7 rather than c6, and the head, which waits for
its carried ``addi``, reached rename in c13. The restart at the same kind of
head at 0x8000_2a7c in cycle 96,632 took 12 cycles because the lookup of
its next block missed at once. The late-start rule (Microarchitecture,
Micro-op cache, Skip and carry) removes that wait.

With the rule in the unit bench's model, ``test_uopc`` also failed on
seeds 6, 8, 9 and 10: the lookup took the report of an older block, which
predecode sent while the block after the restart block was presented, for
the report of the block before it, and its skip turned the lookup into a
miss before the look-ahead read. The lookup now reads the report only when
it belongs to the block before it, as Skip and carry says.

All runs below used ``build/clw_harness`` one at a time with the options of
the run list, and hit rates are compared with the same runs on the commit
before the change.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - run
     - result
   * - ``make test_uopc``, seeds 1 to 10
     - all pass, 737 to 1,000 misses after a late start a seed. The same
       bench on the RTL before the change fails seed 1 with blocks that
       wait where the model has a miss
   * - the 35 runs of the run list named ``rvc*``, ``fusion*``,
       ``fused*``, ``straddle*``, ``uopc*`` and ``fuzz_3245_wrong_path``
     - 34 pass. ``uopc_ends`` fails as before, first at 0x8000_2084 in
       pass 16 (Known issues). The worst decoder restart with an I-cache
       hit is 12 cycles in every run (``fusion_carry_10_wrong_path`` 12,
       461 restarts) and the worst restart that hit 7
   * - ``fusion_carry_10_wrong_path``, per lookup
     - 52.67% against 52.84%, 482 misses waiting on predecode against 838
   * - hit-rate runs, per lookup
     - ``uop3k`` 86.51% (unchanged), ``sort`` 92.34% (92.09%), ``interp``
       99.64% (unchanged), ``dispatch`` 99.49% (99.50%), ``search`` 99.13%
       (unchanged), ``tree`` 98.32% (98.20%), ``calls`` 97.36%
       (unchanged), ``indirect`` 98.92% (98.93%), ``rvc_loop`` 99.54%
       (unchanged). All pass their 90% of retired micro-ops

``make lint`` passed. ``make test``, ``make test_top`` as a whole,
``make fuzz``, ``test_predecode`` and ``test_decode`` were not run, as
predecode and decode did not change.

Look-ahead lookup and held corrector write
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We ran ``.ci/run`` on a clean clone of ``94f7b58``, with the micro-op cache
look-ahead, the held local history write of the corrector and the lookup
hazard runs merged. ``make test`` passed 238 steps and failed none, with
``uopc_ends`` and ``fuzz_3245_wrong_path`` failing as known issues. In
``make test_top`` 185 of the 187 runs and ``top_target_mpki`` passed (8.450
against 8.236, +2.6%). The throughput runs gave 7.977 (``loops``), 7.850
(``ubtb16``), 7.778 (``ubtb32``) and 7.905 (``rvc_loop``) micro-ops a cycle,
``uop3k_uopc_hit_rate`` 92.25% and ``sort_uopc_hit_rate`` 94.00% of retired
micro-ops. Every restart that hit reached rename in at most 7 cycles, and
every decoder restart with an I-cache hit in at most 12, except the one of
``fuzz_3245_wrong_path`` at 13, which passes since the fusion-head rule
(Fusion head before a carried instruction). Lint, elab and the formal checks
passed.

That ``.ci/run`` failed, because ``mutants-ci`` gave no result for ``m011``
and ``m012`` within 300 s. Both build the predictor bench, and the run
shared the machine with ``make sta`` and two layout runs at a load of 10 to
13. Run again alone with ``scripts/mutants run m011 m012`` on the same
tree, both were killed within 81 s. The other 58 rows were killed and the
two waived rows survived as before. A second ``.ci/run`` on a clean clone
of ``3b6602d``, which differs only in documents, ran on a machine with
nothing else running and passed in 25 min 49 s: all 60 rows killed, the two
waived rows surviving, and ``make test`` 238 passed, 0 failed, with the
same two known failing tests.

Hit rate of record and corrected redirect checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the micro-op cache's one copy per start merged as well, we ran
``make test_top HARNESS_JOBS=4`` once more on the whole design. 178 of its
179 runs and ``top_target_mpki`` passed (8.449 against 8.236, +2.6%). The
one failure is the known failing test ``uopc_ends``, with 13 decoded
micro-ops of its window after warm-up against 21 before. Every hit-rate
run now meets 90% of retired micro-ops:

.. list-table::
   :header-rows: 1
   :widths: 34 20 20 16 10

   * - run
     - retired micro-ops from the cache
     - per lookup
     - at rename
     - result
   * - ``uop3k_uopc_hit_rate``
     - 92.25%
     - 86.51%
     - 92.24%
     - passes
   * - ``sort_uopc_hit_rate``
     - 94.39%
     - 93.13%
     - 92.74%
     - passes
   * - ``tree_uopc_hit_rate``
     - 98.97%
     - 98.26%
     - 97.39%
     - passes
   * - the other 17 hit-rate runs
     - 99.48% to 99.99%
     - 96.98% to 99.93%
     - 99.15% to 99.99%
     - pass
   * - ``uopc_evict`` (floor 50%)
     - 84.76%
     - 80.00%
     - 90.49%
     - passes

Throughput was 7.977 (``loops``), 7.850 (``ubtb16``), 7.778 (``ubtb32``)
and 7.905 (``rvc_loop``) micro-ops a cycle, with 5.364 on ``ubtb40``.
Every restart met its limit, the worst being 7 cycles on a micro-op cache
hit and 12 through the decoders with an I-cache hit. The list counted 4,108
restarts held at rename, 4 dropped at rename and 149 overtaken, none past
its limit. The figures below come from the run before the merge.

We ran ``make test_top JOBS=1 HARNESS_JOBS=1`` on the design with
``from_uopc`` at the rename port, the slot corrections of the BTB and the
micro-BTB clear of a corrected block, with the harness that counts the hit
rate at retirement and ends every redirect check at the first correct-path
micro-op. 175 of the 177 runs passed. The two that failed are the known
failing tests ``sort_uopc_hit_rate`` and ``uopc_ends``. ``top_target_mpki``
passed with 8.461 against 8.236 (+2.7%).

Every restart met its limit. Over the 133 runs with rename always ready
the worst micro-op cache restart took 7 cycles over 87,949 restarts that
hit, and the worst decoder restart with an I-cache hit took 12 cycles over
9,116. Over the whole list the figures are 7 over 93,946 and 12 over
11,631. On the line ``restarts the back end delayed`` the list counted
3,991 restarts held at rename, all in runs with ``--rename-backpressure``,
and 9 dropped at rename for a newer redirect and 135 overtaken before
rename, all in runs with interrupts or a wrong path. None of them passed
its limit. The 19-cycle restart found earlier in ``flush_ftq_full`` was
traced on the design of that time. Its first correct-path micro-op reached
lane 0 after 7 cycles and was held there while the back-end model's
192-entry reorder buffer was full under ``--execute-delay 200:400``, so the
check now ends it after 7 cycles and counts it as held at rename. On this
design the run gives a worst of 7 over its 20 restarts that hit and holds
none. ``restart_held_rob_full`` (``calls`` with ``--execute-delay 200:400``
and no rename backpressure) gives the same case on this design, one restart
held at rename by the full reorder buffer, and fails if none is held. It
joined the list after the full run above and passed when run alone.

.. list-table::
   :header-rows: 1
   :widths: 34 20 20 16 10

   * - run
     - retired micro-ops from the cache
     - per lookup
     - at rename
     - result
   * - ``uop3k_uopc_hit_rate``
     - 92.25%
     - 86.50%
     - 92.23%
     - passes
   * - ``sort_uopc_hit_rate``
     - 87.81%
     - 86.00%
     - 85.93%
     - fails, known
   * - ``search_uopc_hit_rate``
     - 94.75%
     - 94.08%
     - 94.08%
     - passes
   * - ``tree_uopc_hit_rate``
     - 98.61%
     - 97.43%
     - 96.81%
     - passes
   * - ``loops_short_uopc_hit_rate``
     - 99.53%
     - 96.98%
     - 99.41%
     - passes
   * - ``loop_exit_uopc_hit_rate``
     - 99.50%
     - 97.14%
     - 99.31%
     - passes
   * - ``calls_uopc_hit_rate``
     - 99.57%
     - 97.12%
     - 99.05%
     - passes
   * - the other 13 hit-rate runs
     - 99.36% to 99.99%
     - 98.89% to 99.93%
     - 99.20% to 99.99%
     - pass
   * - ``uopc_evict`` (floor 50%)
     - 79.23%
     - 70.54%
     - 86.84%
     - passes

The per-lookup rate counts blocks rather than micro-ops, and it counts
every lookup, including those of blocks that a redirect kills and of blocks
looked up again after an early redirect. In ``uop3k`` 409 of the first
pass's misses are lookups of blocks not yet filled (Microarchitecture,
Micro-op cache, Miss causes), which the share at retirement does not see
unless the block's micro-ops retire from the decoders.

The last ``make test_top`` run before these changes passed 76 of the 82 runs of the list and
``top_target_mpki``. The throughput targets (``loops``, ``ubtb16``,
``ubtb32`` and ``rvc_loop``) failed. The two double-mispredict runs failed
on a port rule that the Interface notes have since dropped, and pass with
the checker that follows them. Redirect latencies below are for the decoder
path with an I-cache hit, in cycles, with rename always ready.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - run
     - micro-ops per cycle
     - conditional MPKI
     - model MPKI
     - redirect worst / mean
   * - ``loops``
     - 5.992
     - 0.008
     - 0.007
     - 10 / 10.0
   * - ``loops_short``
     - 5.661
     - 0.364
     - 0.312
     - 10 / 10.0
   * - ``rvc_loop``
     - 5.960
     - 0.030
     - 0.030
     - 10 / 10.0
   * - ``ubtb40``
     - 5.405
     - 0.161
     - 0.146
     - 10 / 10.0
   * - ``calls``
     - 2.675
     - 2.521
     - 2.521
     - 10 / 10.0
   * - ``indirect``
     - 1.059
     - 0.092
     - 0.079
     - 10 / 10.0
   * - ``amo``
     - 1.482
     - 26.820
     - 19.157
     - 10 / 10.0
   * - ``sv48``
     - 1.156
     - 22.706
     - 23.967
     - 10 / 10.0

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - target
     - result
     - note
   * - 7.2 micro-ops per cycle on ``loops``, ``ubtb16``, ``ubtb32`` and
       ``rvc_loop``
     - 5.9 to 6.0, fails
     - the decoders deliver at most 6 a cycle without the micro-op cache
   * - suite conditional MPKI within 3% of the model
     - 8.514 against 8.257 (+3.1%), fails
     - with the tagged tables, the corrector and the loop and indirect
       predictors in the RTL. ``correlate`` and ``interp`` have the largest
       relative gaps
   * - decoder redirect with an I-cache hit in at most 12 cycles
     - worst 11, passes
     - under rename backpressure the first micro-op is still shown within
       12 cycles, and accepted within 20

Micro-op cache
~~~~~~~~~~~~~~

With the way links in place we ran 84 of the 146 runs of ``make test_top``
(the micro-op cache, hit-rate, throughput, prefetch, footprint and
generated program runs), two at a time, on a harness built before the
useful reset sweep and the prefetch buffer release joined the main
branch. Every run passed but the known failing tests
``uop3k_uopc_hit_rate``, ``sort_uopc_hit_rate`` and
``fuzz_32_interrupts``. Every ``uopc_redirect`` restart that hit reached
rename in 7 cycles (1,539 restarts, and 40 in
``loop_exit_uopc_redirect``). The hit rates were as follows, and the
misses of the two failing hit-rate runs are broken down in
Microarchitecture, Micro-op cache, Miss causes.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - run
     - hit rate
     - result
   * - ``uop3k_uopc_hit_rate``
     - 86.50%
     - fails, known
   * - ``sort_uopc_hit_rate``
     - 86.36%
     - fails, known
   * - ``indirect_uopc_hit_rate``, ``search_uopc_hit_rate``
     - 92.54%, 94.58%
     - pass
   * - the other 16 hit-rate runs
     - 96.98% to 99.93%
     - pass
   * - ``uopc_evict``
     - 68.87%
     - passes its floor of 50%

With one copy per start (Microarchitecture, Micro-op cache) we ran, on
the harness alone, one at a time, the 20 hit-rate runs and the 22 runs of
the list that use the micro-op cache most: ``loops``, ``ubtb16``,
``ubtb32``, ``rvc_loop``, ``uop3k``, ``sort``, ``rvc_loop_backpressure``,
``flush_fill_in_flight`` and every ``uopc_`` run. Every one passed but
``uop3k_uopc_hit_rate`` (86.51%, known). ``sort_uopc_hit_rate`` passed with
93.13% and ``indirect_uopc_hit_rate`` rose to 98.95%. The other hit-rate
runs gave 96.98% to 99.93%. The throughput runs gave 7.98 (``loops``),
7.85 (``ubtb16``), 7.78 (``ubtb32``) and 7.91 (``rvc_loop``) micro-ops a
cycle. In the runs with rename always ready every restart that hit reached
rename in at most 7 cycles (1,525 in ``uopc_redirect``, 2,830 in ``sort``),
and the runs with rename backpressure passed their own checks with worst
figures of 8 to 13 cycles, as before the change. ``make test_top`` with one job
then passed 174 of its 175 runs, all but ``uop3k_uopc_hit_rate``, and
``top_target_mpki`` with a suite gap of 2.6% (8.449 against 8.236).

The directed runs are not held to a hit rate. Their mode switches, which
the runs require as a floor, were 898 (``uopc_straddle``, floor 90), 586
(``uopc_loop_exit``, 64), 172 (``uopc_smc``, 48), 72 (``uopc_smc_fast``,
48) and 918 (``uopc_satp``, 16).

The 8-cycle check now runs on every run. Before that, ``search`` (no
options) had one restart that hit in the micro-op cache and reached rename
after 1,306 cycles, a mispredict sent in cycle 85,033 to ``0x8000_2230``.
We printed the tagged update engine's states in a local build that was not
committed: the first useful reset sweep ran from cycle 85,023 to 86,333.
The engine took no update for those 1,310 cycles, the FTQ filled with
committed blocks that waited for their update, and the restart block could
not be allocated until the sweep ended. With the sweep beside the updates
(Predictor, Useful reset) ``make test_top`` passed every run under the
8-cycle check except the known failing tests. ``search`` gave a worst of 7
over 9,767 restarts that hit, and the useful reset runs gave:

.. list-table::
   :header-rows: 1
   :widths: 30 14 20 20 16

   * - run
     - sweeps
     - conditional MPKI
     - model MPKI
     - updates held
   * - ``search_useful_reset``
     - 41
     - 47.533
     - 47.249 (+0.6%)
     - 0 cycles
   * - ``tree_useful_reset``
     - 27
     - 55.686
     - 55.242 (+0.8%)
     - 0 cycles
   * - ``sort_useful_reset_stress``
     - 11
     - 47.803
     - 46.162
     - 0 cycles

A first version let the sweep raise ``tage_bp_force`` after 16 cycles
without a free bank cycle. ``tree_useful_reset`` then failed with one
restart at 9 cycles, because a forced cycle fell just after the restart,
and the sweep has since taken free cycles only.

With the look-ahead stage (Microarchitecture, Micro-op cache, Look-ahead)
we ran, on the harness alone and one at a time, the 20 hit-rate runs, every
``uopc_`` run, ``loops``, ``ubtb16``, ``ubtb32``, ``rvc_loop``,
``loop_exit_uopc_redirect`` and ``fuzz_119_early_redirect``. Every run
passed but the known failing test ``uopc_ends``, which failed as before on
the micro-op at ``0x8000_2084`` with 13 decoded micro-ops after warm-up.
Every restart that hit reached rename in 7 cycles (1,525 in
``uopc_redirect``, 40 in ``loop_exit_uopc_redirect``, 2,780 in ``sort``),
and every decoder restart with an I-cache hit in at most 12.
``search_uopc_hit_rate`` gave the same redirect figures on a harness of the
design before the change (worst 12 over 32 decoder restarts, 7 over 10,504
that hit). The
throughput runs gave 7.98 (``loops``), 7.85 (``ubtb16``), 7.78
(``ubtb32``) and 7.91 (``rvc_loop``) micro-ops a cycle, as before.
``uop3k_uopc_hit_rate`` gave 92.25% of retired micro-ops and 86.51% per
lookup, unchanged. ``sort_uopc_hit_rate`` fell from 94.39% to 94.00%
(92.09% per lookup, with 738 misses of a bypassed copy and 119 of a
replaced one against 622 and 54), because a line write now also passes
over the ways that the look-ahead holds while the head block waits. The
other hit-rate runs gave 98.91% to 99.99%. ``make test_top`` as a whole
was not run on this design.

With entry at a later start (Microarchitecture, Micro-op cache, Entry at a
later start) we ran ``make test_uopc`` (seeds 1 to 10, from 287 to 806 hits
that enter a window copy and 13 to 78 misses on a window copy that ends
before the entry in a seed). A copy of the RTL outside the repository
without that end check failed seed 1 at cycle 8,411 with a hit that the
model misses, and one that reads an entered block from slot 0 of its entry
line failed seed 1 at cycle 240 on the delivered micro-ops. On the harness alone and one at a time we ran every run of
the list whose name starts with ``uopc``, ``uop3k`` or ``sort``, the 20
hit-rate runs and ``loop_exit_uopc_redirect``, 45 runs with the eight
lookup hazard runs among them. Every one passed, and
``uopc_ends`` passes now, with no micro-op of its window from the decoders
after warm-up (99.74% of retired micro-ops from the cache, against 99.70%
and 13 decoded micro-ops before). ``uop3k_uopc_hit_rate`` is unchanged
(92.25%, 86.51% per lookup), and ``sort_uopc_hit_rate`` rose from 94.00%
to 97.99% (92.09% to 95.91% per lookup). The other hit-rate runs gave
99.07% to 99.99%. Every restart that hit reached rename in 7 cycles (1,525
in ``uopc_redirect``, 2,960 in ``sort``), and every decoder restart with
an I-cache hit in at most 12. The six mutant rows on the changed files
(``m057``, ``m061``, ``m065``, ``m073``, ``m075`` and ``m076``) were run
again against ``test_uopc`` and all were killed, and ``make lint`` and
``make elab`` passed. ``make test_top`` as a whole was not run on this
design.

We ran ``uopc_two_transfers`` and ``uopc_three_transfers`` of the run list
on the harness alone, on the design of ``94122c3``. The first passed with
all 8,228 micro-ops of its window after the 32 warm-up passes from the
micro-op cache, 97.08% of its lookups hitting (3,557 hits, 107 misses) and
7 misses with no copy for the end. The second failed as listed in Known
issues, with 4,223 of the 8,228 from the decoders, 83.91% of its lookups
hitting (3,081 hits, 591 misses) and 501 misses with no copy for the end.
A run of only those two rows, ``fuzz_uopc_7_backpressure`` and
``loops_short`` through ``make test_top`` and ``scripts/test_summary``
printed ``PASS`` for three runs and ``KNOWN`` for ``uopc_three_transfers``.
Its ``top_target_mpki`` failed, because the suite of that run held only
``loops_short`` (16.7% above the model). The whole list was not run.

With every transfer of a line recorded and every block end offered to the
line queue, we ran ``make test_uopc`` (seeds 1 to 10) and
``make test_uopc_writer`` (seeds 1 to 4), which passed, and on the harness
alone every run of the top-level list whose name begins with ``fuzz_``,
``uopc_``, ``ubtb``, ``rvc``, ``loop``, ``sort``, ``uop3k`` or ``fusion``,
and ``flush_fill_in_flight``, 100 runs in all, with
``sort_useful_reset_stress`` on the build with its useful reset period. All
passed but the two known failing tests named below, and so did
``search_useful_reset`` and ``tree_useful_reset``. ``uopc_three_transfers`` passed
with none of the 8,228 micro-ops of its window from the decoders after
warm-up, 97.59% of its lookups hitting (3,560 hits, 88 misses).
``uopc_two_transfers`` passed with 97.15% (3,551 hits, 104 misses). The
hit rates are broken down in Microarchitecture, Micro-op cache, Miss
causes. The throughput runs gave 7.977 (``loops``), 7.850 (``ubtb16``),
7.778 (``ubtb32``) and 7.905 (``rvc_loop``) micro-ops a cycle, as before.
Every restart that hit reached rename in at most 7 cycles and every decoder
restart with an I-cache hit in at most 12, except in
``fuzz_uopc_260_interrupts`` and ``fuzz_uopc_279_interrupts``, which still
fail with restarts of 20 cycles (Known issues). The nine mutant rows on the
changed files (``m057``, ``m059``, ``m061``, ``m064``, ``m065``, ``m066``,
``m073``, ``m075`` and ``m076``) were run again against ``test_uopc`` and
all were killed. Two planted faults on copies of the design were run
against ``test_uopc``: transfers recorded in slots 0 to 3 only, which the
bench's model catches on every seed run, and held blocks never offered,
which ``clw_uopc_fill_checker`` stops at its first idle writer cycle.
``make lint`` and ``make elab`` passed.

With the fill lanes registered at the input of the fill buffer
(Microarchitecture, Micro-op cache, Fill) we ran ``make test_uopc`` (seeds 1
to 10), ``make lint`` and ``make elab``, which passed, and on the harness
alone every run of the top-level list whose name begins with ``uopc``,
``sort``, ``uop3k``, ``loops``, ``restart``, ``fusion``, ``taken`` or
``ubtb``, 72 runs, with ``sort_useful_reset_stress`` on the build with its
useful reset period. All passed but ``taken5``, a known failing test, which
gave 4.983 micro-ops a cycle as before. ``uop3k_uopc_hit_rate`` gave 92.25%
of retired micro-ops and 86.48% per lookup, with the same miss causes as
before (cold 292, not filled 436, set full and bypassed 379, forced after an
early redirect 72). ``sort_uopc_hit_rate`` gave 99.17% and 96.94% per
lookup. The throughput runs gave 7.977 (``loops``), 7.850 (``ubtb16``) and
7.775 (``ubtb32``) micro-ops a cycle. A planted fault on a copy of the
design, a kill in the writer cycle that leaves the registered valid bits
set, passed ``test_uopc`` on seeds 1 to 3. The writer already drops its
lanes in a kill cycle, so the fault cannot show at the ports of
``clw_uopc``, and the kill term at the register only guards the fill buffer
on its own. ``make sta`` was not run on this change.

With the lines of later starts removed at the last line of a whole window
copy (Microarchitecture, Micro-op cache, Fill) we ran ``make test_uopc``
(seeds 1 to 10) and ``make lint``, which passed, and on the harness alone
``loops``, ``ubtb16``, ``rvc_loop``, ``uop3k_uopc_hit_rate``,
``sort_uopc_hit_rate``, ``uop3k_alternate_uopc_hit_rate`` and every run
whose name begins with ``uopc_``, 34 runs. All passed but
``uop3k_alternate_uopc_hit_rate``. The unit bench's model with the design
before the removal fails seed 1 on lookups that the model enters into the
window copy. Before is the design without the removal.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - ``uop3k_alternate_uopc_hit_rate``
     - before
     - after
     - floor
   * - retired micro-ops from the cache
     - 70.43%
     - 74.99%
     - 90%
   * - the same over the last five passes
     - 82.50%
     - 87.93%
     -
   * - misses that were cold, had no copy for their end, were not filled,
       or found their set full and bypassed
     - 466, 362, 1,764, 910
     - 466, 338, 1,716, 669
     -

``uop3k_uopc_hit_rate`` stayed at 92.25% and ``sort_uopc_hit_rate`` at
99.29%, and ``loops``, ``ubtb16`` and ``rvc_loop`` gave 7.977, 7.850 and
7.907 micro-ops a cycle. In the steady state of the alternating kernel the
odd passes, which take every branch, hit on about 93% of their micro-ops
and the even passes on about 81%. Most of those misses are line writes
bypassed at full sets. With only the window copies, 20 of the kernel's 64
sets need all 8 ways even with every last line shared and 26 need 7, so a
pass that fills a shorter copy or a copy of a start that cannot enter its
window copy (one behind a skip at halfword 1) leaves a window copy
bypassed. The early passes lose most to blocks that are never filled,
because every mispredicted branch of a pass that the predictor has not yet
learned empties the line queue with the blocks before it. A copy of the
design that keeps the line queue through a kill gave 83.40% over the run
and 89.95% over the last five passes, but ``test_uopc`` seeds 5 and 10
then delivered a spilled micro-op from an evicted line, so it was not kept.
``make sta`` was not run on this change.

That stale micro-op did not come from the kept queue. An early redirect at a
spilling block that was not taken reallocated the entry after it, and the
new entry was taken at another line of the next set before the block was
offered, so the block took a link to the wrong line. The unit bench's model,
with a probe added to its fill on a copy of the design before the change,
gave a link to a line other than the one holding the spilled bytes on 15 of
seeds 1 to 40 (19 blocks, at most 2 a seed), and all 40 seeds passed, so no
stale micro-op was delivered. With the successor link limited to an entry
taken straight after the block, the queue kept through a kill and the block
offered in a kill cycle queued (Microarchitecture, Micro-op cache, Line
write and Way links) we ran ``make test_uopc`` (seeds 1 to 10), seeds 11 to
30 alone, ``make lint`` and, on the harness alone, the 79 runs of the run
list whose names begin with ``uopc_``, ``fuzz_uopc_``, ``restart_`` or
``fusion_`` or end in ``_uopc_hit_rate``. Seeds 1 to 26 and 28 to 30 passed.
Seed 27 fails on a lookup that the design misses and the model hits. The
last line of a copy that replaces an older one was evicted in its write
cycle, and the look-ahead, which takes such a line as hidden, also left out
the lines it shows, which the tags show. That logic is not changed here. All
the harness runs passed but ``uop3k_alternate_uopc_hit_rate``, which went
from 76.76% to 89.84% of retired micro-ops (80.33% per lookup, with not
filled 764 and set full and bypassed 442 against 1,676 and 653). Of the
misses left as not filled, 706 fall in the first 2,500 cycles, and every
block offered to the line queue in the run was queued. The held lanes never
held a block at a kill in this run, so keeping them would not change it.
``sort_uopc_hit_rate`` went from 98.75% to 99.44% and
``uop3k_uopc_hit_rate`` stayed at 92.25%. ``make sta`` was not run on this
change.

With entry into a window copy at halfword 1 (Microarchitecture, Micro-op
cache, Entry at a later start) we ran ``make test_uopc`` on seeds 1 to 20,
``make lint`` and ``make elab``, which passed, and on the harness alone
``uop3k_uopc_hit_rate``, ``sort_uopc_hit_rate``,
``uop3k_alternate_uopc_hit_rate``, ``uopc_two_transfers``,
``uopc_three_transfers`` and every run whose name begins with
``uopc_fused_entry``, ``fusion_window_end``, ``uopc_straddle``,
``restart_straddle`` or ``fuzz_uopc_``, 21 runs. All passed but
``uop3k_alternate_uopc_hit_rate``. The unit bench with the design before
the change fails seed 1 from cycle 141 on, with lookups that the model
enters into a copy at halfword 1. Before is the design without the change.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - ``uop3k_alternate_uopc_hit_rate``
     - before
     - after
     - floor
   * - retired micro-ops from the cache
     - 76.76%
     - 77.93%
     - 90%
   * - hits per lookup
     - 64.08%
     - 65.47%
     -
   * - misses that were cold, had no copy for their end, were not filled,
       or found their set full and bypassed
     - 466, 328, 1,676, 653
     - 466, 358, 1,692, 489
     -
   * - misses from cycle 17,600 to the end, of them bypassed
     - 191, 135
     - 153, 89
     -

``uop3k_uopc_hit_rate`` stayed at 92.25% and ``sort_uopc_hit_rate`` went
from 98.75% to 98.80%. In the alternating kernel 59 windows got a copy at
halfword 1 and none at halfword 0. The later starts in them missed 7 times
after cycle 11,000 before the change, all bypassed, and not at all after
it. The misses left are mostly blocks lost to kills in the early
passes and window copies bypassed at full sets in the steady state.
``make sta`` was not run on this change.

The three changes together, with the look-ahead's join of the lines that an
evicted last line shows (``cab22e3``), ran ``make test_top`` on the whole run
list, ``test_uopc`` on seeds 1 to 40 one by one, and ``make mutants-ci``. Every
run of the list passed but ``taken5``, ``trip_nested`` and
``trip10_ftq_full`` (known issues), the 40 seeds passed, and the mutants gave
86 killed with none surviving without a waiver. ``uop3k_alternate_uopc_hit_rate``
gives 95.11% of retired micro-ops (85.90% per lookup) and the three 30-pass
kernels 95.28%, 93.44% and 96.19%. Every other hit-rate run gives 92.25%
(``uop3k``) or more, ``sort_uopc_hit_rate`` 99.57%. The worst restart through
the decoders with an I-cache hit stays at 12 cycles (44,538 restarts) and on
a micro-op cache hit at 7, and the suite MPKI is 3.748 against the model's
3.667 (+2.2%). ``make sta`` on this RTL is the eighth run of Build and test
flow, Whole-design timing. After the look-ahead's entry function was
rewritten (``288c2e3``, proved equivalent), ``make test_top`` gave logs equal
line for line to those of that run and ``test_uopc`` seeds 1 to 20 passed.

Lookup hazard runs
~~~~~~~~~~~~~~~~~~

We ran the eight lookup hazard runs of the run list one at a time on the
harness built from ``626b791`` of the main branch, whose lookup is not
pipelined. All eight passed, with these counts:

.. list-table::
   :header-rows: 1
   :widths: 24 44 32

   * - run
     - events held to a least count
     - hits, per lookup and retired
   * - ``uopc_set_churn``
     - 6,699 hits, 6,145 misses, 998 I-cache misses, 629 early redirects
     - 52.16%, 40.99%
   * - ``uopc_set_churn_stall``
     - 18,849 hits, 6,431 misses, 1,054 I-cache misses, 608 early
       redirects, 328 restarts held at rename
     - 74.56%, 43.07%
   * - ``uopc_fall_churn``
     - 3,854 hits, 750 misses
     - 83.71%, 65.29%
   * - ``uopc_evict_hot``
     - 2,756 hits, 1,328 I-cache misses, 1,575 misses removed by
       eviction or flush
     - 22.07%, 39.27%
   * - ``uopc_evict_hot_slow``
     - 2,918 hits, 1,181 I-cache misses, 1,829 misses removed by
       eviction or flush
     - 24.92%, 42.07%
   * - ``uopc_redirect_set``
     - 3,090 mispredicts, 3,075 restarts that hit, 4,003 overrides
     - 99.45%, 99.89%
   * - ``uopc_priv_stall``
     - 1,600 restarts that hit
     - 59.49%, 99.39%
   * - ``uopc_smc_hot_stall``
     - 4,541 hits, 4,493 misses removed by eviction or flush, 127
       restarts held at rename
     - 49.57%, 9.25%

In ``uopc_smc_hot_stall`` most hits are of blocks behind a fence.i, which
the flush drops, so few micro-ops retire from the cache.

Beside the list, we ran the programs under seven option sets, the five of
``make fuzz``, ``--execute-delay 200:400`` (a full reorder buffer) and
rename backpressure with a random retire width and an execute delay of up
to 40 cycles, each with seeds 1 to 3. On the main branch's design
``uopc_set_churn``, ``uopc_evict_hot``, ``uopc_redirect_set``,
``uopc_smc_hot`` and ``uopc_fall_churn`` passed all 105 runs, and
``uopc_priv`` passed 12 runs under four of the sets and 16 more with seeds
4 to 6. These runs only count their events, without a least count.

We also ran them on three versions of the look-ahead lookup of the
micro-op cache before its merge, each built apart with these runs merged
in: ``ff19f5d`` (registered matches corrected for line writes and
evictions), ``aaa8cf5`` (with the line write of the read cycle bypassed
into the matches) and ``d42de06`` (the same RTL with the key range check
named once, unchanged in RTL at ``b0a0c11``). On each of them the eight
runs passed, the whole run list but the three useful reset runs passed
except the two known failing tests, and ``make fuzz`` seeds 3001 to 3100
passed all five sets. ``uopc_ends`` gave 13 decoded micro-ops after
warm-up and ``fuzz_3245_wrong_path`` the same 13-cycle restart at cycle
17,378, both as on the main branch. The 126 option-set runs of the programs
above passed on ``ff19f5d``, and 17 of them (``uopc_set_churn``) on
``aaa8cf5`` before we stopped them for the later version.

Straddle restarts, fused pairs and restarts beside fills
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We ran the eight straddle and fused-pair entry runs of the run list one at a time with
``build/clw_harness`` on the RTL of ``278a4a1``, which this work did not
change. ``make test_top`` and ``make test`` were not run.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - run
     - result
   * - ``restart_straddle``
     - fails. First error at cycle 989: the mispredict sent at 969 to the
       ``srai`` at 0x8000_31de reaches rename after 20 cycles through the
       decoders with an I-cache hit, against 12. The first interrupt
       restart to fail is at the ``clz`` at 0x8000_325e, sent at 1,724.
       721 mispredict and 141 interrupt restarts of the case, 446 errors
   * - ``restart_straddle_backpressure``
     - fails at cycle 1,144 (mispredict at 1,123 to 0x8000_31de), 20
       cycles. 728 and 143 restarts of the case, 467 errors
   * - ``restart_straddle_slow_l2``
     - fails at cycle 1,771 (mispredict at 1,751 to 0x8000_325e), 20
       cycles. 750 and 144 restarts of the case, 466 errors
   * - ``restart_straddle_interrupts``
     - fails at cycle 1,064 (mispredict at 1,044 to 0x8000_31de), 20
       cycles. 697 and 127 restarts of the case, 452 errors
   * - ``restart_straddle_wrong_path``
     - fails at cycle 1,147 (mispredict at 1,126 to 0x8000_31de), 20
       cycles. 662 and 99 restarts of the case, 445 errors
   * - ``uopc_fused_entry``, ``_stress``, ``_wrong_path``
     - all pass. Of each pair's 300 blocks at the second instruction, 299
       or 300 came from the decoders after an entry into the window copy
       at the first instruction, and none came from the cache. Worst
       decoder restart with an I-cache hit 11 cycles, worst restart that
       hit 7

The first 20 errors of each failing run, which the harness prints, are
all at one of the two aliased instructions. A copy of the program without the calls to the aliasing
blocks, built outside the make targets, passes the ``plain`` options with a
worst decoder restart of 11 cycles over 617 mispredict and 121 interrupt
restarts of the case, so the ``clz``, the ``bnez`` and the split ``lui``
meet the limit. With ``+uopc_miss_trace`` the failing restarts look like
those of the two random programs: the block before the mispredict was
looked up at 0x8000_31de with a taken end at halfword 15, no lookup of the
restart block follows, the block at 0x8000_31e0 misses as forced after an
early redirect, and the restart's one micro-op leaves the writer 12 cycles
after the mispredict. A block predicted taken at halfword 15 gets no next
halfword from the I-cache (Fetch, I-cache and ITLB, Next halfword), so
predecode carries the instruction and redirects to the next window
(Predecode and decode, Early redirect), which matches these traces. The
RTL was not read.

The two random programs hold the same alias. By the set and tag rule of
Prediction (Branch target buffer), the restart at 0x8000_b19e of seed 279
shares its BTB entry with the start 0x8000_31be, and the restart at
0x8000_325e of seed 260 with 0x8000_b27e. Both are a ``ret`` at halfword 15
that the program calls directly, as an entry into its line, 104 and 102
times on the trace.

``fusion_window_end`` and ``restart_beside_fill`` ran the same way, with
their lines of the run list:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - run
     - result
   * - ``fusion_window_end``, ``_stress``, ``_wrong_path``
     - all pass, with 5,568, 6,675 and 5,600 hits and 99.22%, 99.41% and
       99.35% of retired micro-ops from the cache. Each retires the 37,650
       micro-ops that the model forms, with its 2,201 fused pairs, so the
       decoders fuse no pair that the window end splits. With
       ``+uopc_miss_trace`` no block of the routines missed after cycle
       936 of the first run
   * - ``restart_beside_fill``
     - fails. First error at cycle 2,291: the mispredict sent at 2,278 to
       the ``xor`` at 0x8000_32be reaches rename after 13 cycles through
       the decoders with an I-cache hit, against 12. 37 of the 559
       restarts beside reads of other lines take 13 cycles
   * - ``restart_beside_fill_slow``
     - fails at cycle 14,088 (mispredict at 14,075 to the ``addi`` at
       0x8000_323e), 13 cycles. 14 of 665 restarts beside reads take 13
       cycles

Without ``--restart-beside-fills`` the first run passes, with a worst of
12 cycles over the 155 decoder restarts that had no read in flight, so
every 13-cycle restart had a read of another line outstanding. A copy of
the program with the four lines moved to lower windows, so that the
32-bit instruction completes from its own line, built outside the make
targets, passes with ``--restart-beside-fills`` and seed 1, with a worst of
12 cycles over 569 restarts beside reads. The lost cycle therefore comes
with the access of the next line, whose f0 is the last cycle of the budget
(Microarchitecture, Micro-op cache, Skip and carry). What takes that f0
cycle was not traced. Known issues lists a completed line write as taking
an f0 cycle (one ITLB walk at a time), which would fit.

``uopc_inclusion`` passes, and so does ``uopc_inclusion_slow``: all 300
passes of each begin from the decoders. The program also passed with
seeds 3 to 6 under the options of the ``backpressure`` and ``slow_l2``
sets and two other AXI settings, run by hand.

A harness option that names the first instruction of a plain window
(``--uopc-fused-entry 0x80003100:1``) fails at the first entry at
0x8000_3104, which the window copy serves, so the check does see a block
served from a copy it may not use.

Restart blocks that end at 15 in the upper half
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the restart block taking the extra access to the next line (Fetch,
I-cache and ITLB, Next halfword), we ran ``make test_icache JOBS=1`` with
seed 1 and the bench binary with seeds 2 to 4, ``make lint``, ``make
elab``, and runs of the run list one at a time with ``build/clw_harness``
of ``make harness``, two side by side. The same runs and the new bench case
were repeated on the design before the change. ``make test`` was not run,
and the change was not synthesized.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - run
     - before
     - after
   * - ``restart_override``
     - fails, 385 errors. The first: the ``mret`` at cycle 1,175 to
       0x8000_503e reaches rename after 14 cycles. 0x8000_a27e also takes
       14. Worst 14, mean 11.69 over 2,041 decoder restarts with an I-cache
       hit
     - passes, worst 12, mean 11.50 over 2,411
   * - ``restart_override_wrong_path``
     - fails, 232 errors, the first at 0x8000_503e after 14 cycles. Worst
       14, mean 11.75 over 1,281
     - passes, worst 12, mean 11.59 over 1,302
   * - ``icache_restart_at_15`` (``test_icache``)
     - fails, 4 errors: no halfword with the next line a hit, from a
       complete buffer, or from the next page in the ITLB
     - passes, and every other case passes with seeds 1 to 4

The whole run list but the three runs of the reset build (226 runs) ran
before and on a first version of the change, in which a taken block also
took the next line from a complete buffer. Before, every run passed except
``taken5``, ``trip_nested`` and ``trip10_ftq_full`` (known issues) and the
two new runs. After, the same three failed and ``prefetch_fence_i_done``
failed as well (below). The final version ran 38 runs: the restart runs
(``restart_alias_*``, ``restart_straddle*``, ``restart_beside_fill*``,
``restart_held_rob_full``, ``restart_override*``), the three
``fusion_carry`` runs, ``loops``, ``rvc_loop``, ``straight``,
``straight_uopc_hit_rate``, ``footprint``, ``footprint_slow_l2``, ``smc``,
``smc_random``, ``fence_i_slow_fill``, ``prefetch_axi_errors``, the two
``prefetch_fence_i`` runs, ``uop3k_uopc_hit_rate``,
``sort_uopc_hit_rate``, ``page_fault``, ``page_fault_random`` and the four
``sv39`` runs. All of them passed but
``prefetch_fence_i_done``.

The worst decoder restart with an I-cache hit was 11 cycles in 171 runs and
12 in 47 before, and 11 in 6 runs and 12 in 215 after. A restart block in
the upper half that ends at 15 is delivered with its extra access, one
cycle after its window, whatever instruction ends it. The throughput runs
gave 7.977 (``loops``), 7.901 (``rvc_loop``) and 7.852 (``straight``)
micro-ops a cycle, against 7.977, 7.907 and 7.860 before.
``uop3k_uopc_hit_rate`` kept 92.25% of retired micro-ops from the micro-op
cache. ``sort_uopc_hit_rate`` fell from 99.29% to 98.75%, with 45 misses
for want of a copy for the block end (14 before) and 59 bypassed at a full
set (4 before). A restart block that completes a 32-bit instruction at 15
now makes the next block skip its first halfword instead of taking a
carry. Whether that causes the new misses was not traced.

``prefetch_fence_i_done`` (seed 41) asks for a fence.i that finds a
modified line complete in a prefetch buffer. Before the change 2 of its
149 fence.i did, and after it none did, with 26 finding the read still
due. Over seeds 41 to 46 such a fence.i came 7 times before and 3 times
after (seeds 44 and 45), so the case is still reached but more rarely.
A copy of the design whose extra access never takes the line from a
buffer gives the same figures at seeds 41 to 43, so the shift comes with
the restart block's extra access itself. It was not traced further. A
variant that knew the restart block by its FTQ
entry, so that a restart served by the micro-op cache marked no I-cache
block, gave the same figures in the 38 runs, this one included, and was
not kept.

The cause lay in the program. Its ``fence.i`` was followed by a jump in
the last slot of the loop line, in the upper half, so every restart after
a ``fence.i`` took the extra access to the next line, demand reached the
first cold lines late and the two prefetch buffers took cold lines 1 and 2
instead of the fourth cold line and ``patch_site``. ``prefetch_smc`` now
puts the patch block first in the loop line, so the restarts after
``fence.i`` and after the mispredict fall in the lower half, and it runs
300 iterations. With the options of ``prefetch_fence_i_done`` the case
now comes 8 times on seed 41 and 5 to 11 times on each of seeds 42 to 50,
against 4 times in all over seeds 41 to 50 before, and every one of those
seeds passes. ``prefetch_fence_i_flight`` (seed 42) meets a changed line
with its read still due 50 times, and 48 to 60 times on seeds 41 to 50.

Two taken blocks a cycle
~~~~~~~~~~~~~~~~~~~~~~~~

The runs for two taken blocks a cycle come ahead of the paired predictor,
so on this design they measure one block a cycle. In these loops every
block retires, so blocks per cycle (Figures) is the FTQ allocation rate.

- ``taken3`` to ``taken6`` hold 16 taken blocks, each in its own window,
  which the micro-BTB holds, and ``taken_single`` holds one. Each runs more
  than 100,000 cycles even at 8 micro-ops a cycle, with rename always
  ready. ``taken5_fence_i`` refills its lines after a fence.i. Only
  ``taken5`` carries the floor of 7.2 micro-ops a cycle, and the others are
  reported.
- ``trip9``, ``trip10`` and ``trip_nested`` call a loop of one block after a
  random branch. The number of blocks before the loop changes from pass to
  pass, so whatever the trip count the exit falls in the first block of a
  pair in some passes and in the second in others. Each run holds its
  conditional MPKI to 3% above the model's.
- At every restart the harness already compares global history, path
  history, the return stack and every exact loop overlay slot with the
  model (Invariants). These runs hold the restarts and overlay slots
  checked to a least count, so the comparison cannot pass without its case.
- ``taken6_ftq_full`` offers 6 micro-ops a block against the 4.8 a cycle
  that rename takes on average under backpressure, so the FTQ fills, and
  its interrupts add restarts. In ``trip10_ftq_full`` the FTQ is full in
  most cycles anyway. Both hold the cycles with no FTQ room to a
  least count.

We ran these runs, and ``loops``, ``loops_short``, ``ubtb16``, ``ubtb32``,
``ubtb40``, ``rvc_loop``, ``loop_exit``, ``trips``,
``loops_short_interrupts``, ``rvc_loop_backpressure``,
``loop_exit_uopc_redirect`` and ``trips_uopc_hit_rate``, on the harness
alone with their lines of the run list, two at a time. The whole list,
``make test_top`` and the unit benches were not run.

.. list-table::
   :header-rows: 1
   :widths: 22 16 14 26 22

   * - run
     - micro-ops a cycle
     - blocks a cycle
     - conditional MPKI, design and model
     - result
   * - ``taken3``
     - 2.995
     - 0.998
     - 0.016, 0.015
     - passes
   * - ``taken4``
     - 3.991
     - 0.998
     - 0.016, 0.015
     - passes
   * - ``taken5``
     - 4.983
     - 0.997
     - 0.016, 0.015
     - fails, under 7.2
   * - ``taken6``
     - 5.979
     - 0.997
     - 0.016, 0.015
     - passes
   * - ``taken_single``
     - 4.991
     - 0.998
     - 0.004, 0.002
     - passes
   * - ``taken5_fence_i``
     - 4.974
     - 0.995
     - 0.017, 0.016
     - passes
   * - ``trip9``
     - 1.194
     - 0.279
     - 1.991, 1.960 (+1.6%)
     - passes, 397 restarts and 399 overlay slots checked
   * - ``trip10``
     - 1.244
     - 0.288
     - 1.858, 1.815 (+2.4%)
     - passes, 399 and 400
   * - ``trip_nested``
     - 2.825
     - 0.547
     - 0.318, 0.286 (+11%)
     - fails on MPKI, 163 and 284
   * - ``taken6_ftq_full``
     - 4.723
     - 0.788
     - 0.062, 0.061
     - passes, FTQ full in 30,942 cycles (18.1%), 153 restarts
   * - ``trip10_ftq_full``
     - 1.241
     - 0.287
     - 1.901, 1.853 (+2.6%)
     - passes, FTQ full in 114,853 cycles (68.7%), 448 restarts and 440 overlay slots

``taken5`` gives 4.98 micro-ops a cycle, under its floor of 7.2, because one
block a cycle of 5 micro-ops allows at most 5. The other loops of 16 blocks
and ``taken_single`` likewise run at one block a cycle. ``trip_nested``
mispredicts 16 conditional branches more than the model over 1,000 passes
(158 against 142), with seeds 1 and 2 alike. A copy built outside the make
targets with 3,000 passes also mispredicts 16 more (403 against 387,
+4.1%), so the whole gap comes in the first 1,000 passes. Both failures
are listed in Known issues.

The earlier throughput runs passed with 7.977 micro-ops a cycle in
``loops``, 7.851 in ``ubtb16``, 7.779 in ``ubtb32``, 5.364 in ``ubtb40``
and 7.908 in ``rvc_loop``, at 0.997, 0.982, 0.973, 0.671 and 0.753 blocks
a cycle, and the other earlier runs above passed too.

``trip9`` and ``trip10`` ran at 0.28 and 0.29 blocks a cycle with rename
always ready, and the FTQ was full in 70.1% and 68.9% of their cycles,
against 0.2% in ``taken5``. ``trips`` (0.250 blocks a cycle, 73.8%) and
``loop_exit`` (0.249, 73.0%) showed the same. ``trip10`` run by hand with
``--execute-delay 1:1`` gave the same 0.288 blocks a cycle with the FTQ full
in 69.1% of its cycles, so the back end did not hold the entries.

Full FTQ in trip loops
~~~~~~~~~~~~~~~~~~~~~~

We traced ``trip10`` (seed 1) in a local harness build that printed the FTQ
pointers, the update handshake and the states of the update engines in
every cycle. The build was not committed. Over cycles 20,000 to 167,207 an
entry spent these times on average:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - from, to
     - mean cycles
     - median
   * - allocation, s2 write
     - 2.0
     - 2
   * - allocation, fetch
     - 3.0
     - 3
   * - fetch, last micro-op retired
     - 7.1
     - 8
   * - last retirement, commit
     - 1.1
     - 1
   * - commit, predictor update
     - 150.8
     - 177
   * - allocation, predictor update
     - 162.1
     - 189

The FTQ was full in 68.5% of these cycles. In 65.2% of the full cycles the
block at the update pointer waited for the tagged update engine, in 33.5%
an update was taken in that cycle, and in 1.2% it waited for a base table
lane. It never waited for commit. The engine ran for 80% of the blocks, at
three cycles each (row read, decide, idle), which passes about 0.3 blocks a
cycle. A block skipped the engine only when no tagged row at all had been
written since its prediction read, about 160 cycles earlier, and in a loop
of about 15 blocks a pass that mispredicts or overrides writes often enough
that few blocks found none.

The mispredictions do not explain the rate. ``trip10`` has 399 of them, each
costing about 13 cycles from the fetch of the branch to the first
correct-path micro-op at rename (about 6 to the resolution and 7 of
redirect on a micro-op cache hit), about 5,200 cycles in all. Its 6,013
overrides (loop exits and returns) cost 12,026 bubble cycles. One block a
cycle for its 48,015 blocks with these losses gives about 65,000 cycles,
against 167,207 measured. It is a fault of the design, so the engine now
checks a block's rows against the rows of its last eight writes (Prediction,
Tagged tables). ``test_tage`` gained 200 rounds in which a block that shares
no row with an older block's allocation must be taken with the engine
idle, and one that reads the other bank of the allocated rows must go
through it, both followed by lookups checked against the model.

``test_tage`` also failed at seeds 2, 3 and 5 before the change, with a
useful counter of table 1 one below the model. The bench applied each
update with the useful bits of its lookup, so a useful reset between the
two was lost in the model only. It now takes them from the tables at the
update, and seeds 1, 2, 3 and 5 pass.

We ran the runs of the run list whose names begin with ``trip``, ``loop``,
``ubtb`` and ``taken`` on the harness alone, two at a time, before and after
the change. The other runs moved by less than 0.01 micro-ops a cycle and
kept their results, apart from ``ubtb40`` (5.364 and 5.394 micro-ops a
cycle).

.. list-table::
   :header-rows: 1
   :widths: 20 18 18 22 22

   * - run
     - blocks a cycle, before and after
     - FTQ full, before and after
     - conditional mispredicts, before and after, model
     - result after
   * - ``trip9``
     - 0.279, 0.658
     - 70.1%, 17.3%
     - 389, 388, 383
     - passes
   * - ``trip10``
     - 0.288, 0.682
     - 68.9%, 13.3%
     - 391, 390, 382
     - passes
   * - ``trip10_ftq_full``
     - 0.287, 0.671
     - 68.7%, 13.2%
     - 400, 400, 390
     - fails, FTQ full in 9,451 cycles against the 50,000 it needs
   * - ``trip_nested``
     - 0.547, 0.666
     - 22.5%, 1.1%
     - 158, 158, 142
     - fails on MPKI, as before
   * - ``trips``
     - 0.250, 0.436
     - 73.8%, 51.3%
     - 949, 939, 907
     - passes
   * - ``loop_exit``
     - 0.249, 0.487
     - 73.0%, 19.6%
     - 41, 42, 35
     - passes

``trip10_ftq_full`` held the FTQ near full only through this fault. Rename
backpressure alone no longer fills it, so the run fails its least count.
The new run ``trip10_ftq_full_slow`` adds ``--execute-delay 90:110``, which
holds the entries at commit instead. It gives 0.299 blocks a cycle, the FTQ
full in 82,589 cycles (51.5%), 391 mispredicts against the model's 390,
and 439 restarts and 438 overlay slots checked, and passes.

A first version kept four writes. It gave ``trip10`` 394 mispredicts, 3.1%
above the model, which fails the run (seeds 2, 3 and 4 gave 392), and
``trips`` 0.361 blocks a cycle. With eight, ``trip10`` traced again shows
44 cycles on average from commit to update, and in its full cycles the
block at the update pointer waits for a base table lane (30%) or the engine
(26%), or is taken (44%). In ``trips`` the engine still runs for 38% of the
blocks, and the FTQ waits for it in 66% of its full cycles. Whether those
blocks change entries or were read before more than eight writes was not
traced. The engine and its compare were not synthesized.

Two commits a cycle
~~~~~~~~~~~~~~~~~~~

With two FTQ commits a cycle (Microarchitecture, Two blocks a cycle, Build
order, step 2) we ran the unit benches of the changed units, both proofs
that they touch, lint, elab and 84 runs of the top-level list, each run
alone on ``build/clw_harness`` as ``make test_top`` starts it, two at a
time under ``nice`` at a load of about 10. ``make test``, ``make test_top``
as a whole, ``make fuzz``, ``make coverage`` and the synthesis of the
changed units were not run.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - run
     - result
   * - ``make test_ftq``, seeds 1 to 16
     - all pass, seed 1 with 1,694 cycles of two commits, 110 of them in a
       flush cycle
   * - ``make test_ras``, seeds 1 to 4
     - all pass, 3,266 to 3,321 cycles of two commits a seed
   * - ``make test_bp``, seeds 1 to 4
     - seeds 1 and 4 pass, with 769 and 771 cycles of two commits and 10
       and 5 flush restarts from the committed history in such a cycle.
       Seeds 2 and 3 stop in their first cycles on ``a_wait_bounded`` of
       ``clw_sc_checker``, and so does the bench of the design before this
       change, built apart
   * - ``clw_ftq_order`` and ``clw_ras_repair``
     - proved, in 10 s and 52 s
   * - ``make lint``, ``make elab``
     - clean, passes
   * - the 40 runs whose names start with ``loops``, ``ubtb``,
       ``rvc_loop``, ``sort``, ``call``, ``fuzz_1`` and
       ``restart_straddle``
     - all pass, ``sort_useful_reset_stress`` on the second harness build
       (``build/clw_harness_reset``) with 2,565 cycles of two commits.
       ``ubtb16`` gives 7.851 micro-ops a cycle
       and 0.981 commits a cycle, one cycle with two, and ``loops``,
       ``ubtb32`` and ``rvc_loop`` give 7.977, 7.779 and 7.908 micro-ops a
       cycle
   * - 42 runs with flushes, resets, resolution at retirement and a full
       FTQ (``flush_*``, ``ftq_full_interrupt_*``,
       ``mispredict_retire_flush_*``, ``resolve_at_retire*``,
       ``double_mispredict_*``, ``top_stress_*``, ``reset_*``,
       ``top_reset_*``, ``wrong_path_*``, ``isa*``,
       ``restart_held_rob_full``, ``indirect_interrupts``,
       ``top_interrupt_indirect_1``, ``fused_call_interrupt``,
       ``main_call_interrupt`` and the ``random`` runs of ``page_fault``,
       ``smc``, ``fusion`` and ``amo``)
     - all pass, with 1 to 8,094 cycles of two commits a run
   * - ``search_useful_reset`` and ``tree_useful_reset``
     - pass
   * - ``scripts/mutants run`` of ``m077`` to ``m084``
     - all killed (Build and test flow, Mutants)

Loop predictor with two blocks a stage
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With two blocks in every stage of ``clw_loop`` (Microarchitecture, Two
blocks a cycle, Build order, step 3) we ran the loop bench, the predictor
bench, lint, elab and the 43 runs of the top-level list whose names start
with ``loop``, ``trip``, ``taken``, ``ubtb``, ``sort`` and ``fuzz_1``, two
at a time under ``nice`` at a load of about 7. ``clw_bp`` still drives one
block a cycle, so the top-level runs check that nothing changed. Every
figure we compared (cycles, micro-ops and blocks a cycle, MPKI, restarts
and overlay slots checked, FTQ full cycles) equals the one given above for
the design before this change. ``make test``, ``make test_top`` as a whole,
``make fuzz``, ``make coverage`` and the synthesis of ``clw_loop`` and
``clw_bp`` were not run.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - run
     - result
   * - ``make test_loop``, seeds 1 to 12
     - all pass. Seed 1 is given in the Predictor notes (Loop predictor)
   * - ``make test_bp``, seeds 1 to 4
     - seeds 1 and 4 pass. Seeds 2 and 3 stop in their first cycles on
       ``a_wait_bounded`` of ``clw_sc_checker``, as before this change
   * - ``make lint``, ``make elab``
     - clean, passes
   * - the 43 runs above
     - 41 pass. ``taken5`` (4.983 micro-ops a cycle) and ``trip_nested``
       (MPKI 0.318 against 0.286) fail as listed in Known issues.
       ``sort_useful_reset_stress`` ran on ``build/clw_harness_reset``
       with 2,565 cycles of two commits
   * - ``scripts/mutants run`` of ``m085`` to ``m088``, and of ``m033`` to
       ``m035`` again
     - all killed (Build and test flow, Mutants)

Reset edge in the predictor benches
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make test_bp`` with seeds 2 and 3 stopped at the first clock edge (5 ns,
with ``rst_n`` still low) on ``a_wait_bounded`` of ``clw_sc_checker``. The
bench started with ``rst_n`` low and gave it no edge, so no asynchronous
reset had acted by that edge. The checker's flopped copy of reset and
``job_wait_q`` of ``clw_sc`` still held their random initial values, and a
copy of the checker that printed them showed ``active_q`` set and
``job_wait_q`` at 20 in seed 2 and 27 in seed 3, against the bound of 16.
Seeds 5 and 8 stopped the same way (29 and 28). No job had started, and
neither ``clw_sc`` nor the bound of the checker is at fault. The bound is
the one given in Predictor, Statistical corrector, where a job that has
waited 16 cycles forces a free table cycle.

The three benches of ``make test_bp`` now hold ``rst_n`` high at time zero
and lower it 1 ns later, like the other unit benches, so reset clears
every control register before the first edge (Interface, Reset and init
sweep). ``tb_bp`` prints the same figures as before the change with seeds
1, 4, 6 and 7. The RTL and the checkers were not changed, and no top-level
run was made.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - run
     - result
   * - ``make test_bp``, seeds 1 to 8
     - all three benches pass in every seed. ``tb_bp`` checked 7,302 to
       7,544 blocks with 726 to 786 cycles of two commits, 5 to 23 of them
       with a flush restart
   * - ``make test_sc``, seeds 1 to 3
     - all pass with no mismatch, seed 1 with 7,803 predictions checked,
       450 reversals and 3 forced cycles
   * - ``make lint``
     - clean

Table copies of the BTB and the indirect predictor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With copy B, its lag registers and update pairs in ``clw_btb`` and
``clw_ittage`` (Microarchitecture, Two blocks a cycle, Build order, step 5)
we ran both benches, lint, elab and the 15 runs of the top-level list named
``loops``, ``sort``, ``uop3k`` and ``taken5`` or running ``indirect``, two
at a time under ``nice``. ``clw_bp`` drives copy B idle and offers no second
update block, so these runs check that nothing changed. Each printed exactly
what the design before the change printed, built apart from the same tree
and run on the same programs. Those 15 runs were made before the last
assertion of ``clw_bp_checker`` and a blank line of ``clw_btb`` were added,
and ``make test_top`` ran after both. The bench cases are described in the
Predictor notes (Branch target buffer, Indirect predictor, and their
benches). ``make test``, ``make fuzz``, ``make coverage`` and the
synthesis of ``clw_btb``, ``clw_ittage`` and ``clw_bp`` were not run.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - run
     - result
   * - ``make test_bp``, seeds 1 to 4
     - all three benches pass. ``tb_bp`` prints the same counts as on the
       design before the change in seed 1. ``tb_btb`` seed 1 compared the
       copies 7,750 times, saw a lag write at its limit in 209 cycles and
       took 543 update pairs whole and 257 one block at a time
   * - ``make test_ittage``, seeds 1 to 4
     - all pass. Seed 1 compared 3,643 predictions between the copies,
       saw a lag write at its limit in 378 cycles and took 812 pairs
       whole and 688 one block at a time, 38 of them below crowded tables
   * - ``make lint``, ``make elab``
     - clean, passes
   * - macros, read with Yosys (``read_slang`` and ``stat`` of each unit,
       not a make target)
     - 160 arrays of 256 x 32 in ``clw_btb`` and 32 in ``clw_ittage``
   * - the 15 top-level runs above
     - 14 pass. ``taken5`` fails as listed in Known issues, with 4.986
       micro-ops a cycle on both designs (an earlier tree gave 4.983).
       ``loops`` gives 7.977 and ``uop3k`` 7.139
   * - ``make test_top``, once on the final tree
     - 224 of the 227 runs pass. ``taken5``, ``trip_nested`` and
       ``trip10_ftq_full`` fail as listed in Known issues, with their
       figures there. The suite conditional MPKI is 3.743 against the
       model's 3.667 (+2.1%), as in the README, and ``top_target_mpki``
       passes
   * - a copy of the RTL in which the lag register never writes copy B of
       the BTB
     - ``tb_btb`` seed 1 fails at its first copy compare after a write
   * - a copy of the RTL in which the second block of an indirect pair
       reads the useful bits without the first block's changes
     - passed ``tb_ittage`` seeds 1 and 2 before the bench looked for
       crowded tables, and fails seeds 1 to 3 with them, first at pair 0

Three rows drawn on these lines outlived their tests, and we added a check
for each from the update handshake and the wait limit. ``clw_bp_checker``
now asserts that every table unit takes at least the blocks that
``bp_ftq_update_take`` takes, and the indirect jump of ``tb_bp`` goes to the
handler on one pass of four after the first phase, so the indirect
predictor still writes while later updates are offered. This kills
``m089``, which let ``clw_bp`` take an update that ``clw_ittage`` had not
taken. ``tb_ittage`` fails when ``ittage_bp_force`` rises within 16 cycles
of an update, which kills ``m095``, whose lag register forced at once.
``tb_btb`` stops when its units stay busy for 200 cycles after the sweep.
Under ``m090`` the lag register of the BTB never emptied, ``tb_btb`` waited
forever and the row gave no result in 1,200 s. With the watchdog it fails
after 200 busy cycles, and ``tb_bp`` fails as well because allocation
stops. The three rows were run with ``scripts/mutants run --timeout 900``
and all were killed. ``make test_bp`` and ``make test_ittage``, seeds 1 to
4, pass on the unchanged design, with no early force and at most 85 busy
cycles in ``tb_btb``. ``make lint`` is clean. Because ``clw_bp_checker``
is also bound at the top level, we built the harness and ran the list lines
``indirect``, ``top_interrupt_indirect_1`` and ``loops``, which pass.
``make test_top`` was not run.

Two s2 blocks in the return stack
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With two s2 blocks a cycle in ``clw_ras`` (Microarchitecture, Two blocks a
cycle, Build order, step 2) we ran the return stack, FTQ and predictor
benches, the repair proof alone with the command of ``make formal``, lint
and the 35 runs of the top-level list on the programs ``loops``, ``calls``,
``sort``, ``taken5`` and the four ``restart_*`` programs, apart from
``sort_useful_reset_stress``, which needs the second harness build. The
runs went two at a time under ``nice`` at a load of about 12. ``clw_bp``
drives its one block as the older block, so the top-level runs check that
nothing changed. We ran the same 35 runs on a harness built from the
design before this change, and every line that each run prints, apart from
the program line, is the same in both. ``make test``, ``make test_top`` as
a whole, ``make elab``, ``make fuzz``, ``make coverage`` and the synthesis
of ``clw_ras`` were not run.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - run
     - result
   * - ``make test_ras``, seeds 1 to 8
     - all pass. Seed 1 is given in FTQ, return stack and recovery
       (Verification)
   * - ``make test_ftq``, seeds 1 to 4
     - all pass, seed 1 with the same counts as before this change, 1,694
       cycles of two commits among them
   * - ``make test_bp``, seed 1
     - all three benches pass
   * - ``clw_ras_repair`` at 4 FTQ entries
     - fails, timed out after 600 s (the proof now runs at 2 entries, see
       Return stack proof at 2 FTQ entries). The same task run by SymbiYosys
       without a time limit was proved by abc ``pdr`` in 13 min 29 s of
       wall time and 11 min 44 s of processor time. Without the zero start
       of the upper address bits it had not finished after 25 min
   * - ``make lint``
     - clean
   * - the 35 runs above
     - 34 pass. ``taken5`` fails as listed in Known issues, at 4.986
       micro-ops a cycle before and after this change (an earlier design
       gave 4.983). ``loops`` gives
       7.977 micro-ops a cycle, ``calls`` 2.024 and ``sort`` 1.115

A first version of the bench drove its stale s2 ops at entries counted
from the allocation point, which can wrap onto a live entry when 48 blocks
are in flight. Seed 3 then wrote a stale checkpoint row over that of the
oldest block and failed at its restore. The stale ops now name entries
after the redirecting block or after the kept blocks of a flush, as the
predictor's own stale blocks do, and skip any entry that stays in flight.

Two micro-BTB searches
~~~~~~~~~~~~~~~~~~~~~~

With the two searches and two training records of ``clw_npc``
(Microarchitecture, Two blocks a cycle, Build order, step 6) we ran the
benches of ``make test_bp``, lint, elab, six runs of the top-level list, each alone
on ``build/clw_harness`` as ``make test_top`` starts it, the same six runs
on a harness built from the tree before this change, and then ``make
test_top`` as a whole. ``clw_bp`` still reads A's search alone and sends the
older record alone, so the top-level runs check that nothing changed, and
every log of the six is identical to the one from the earlier tree. The
synthesis of ``clw_npc`` is given in Build and test flow, Unit figures.
``make test`` as a whole, ``make fuzz``, ``make coverage``, the mutants and
``make synth UNIT=clw_bp`` were not run.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - run
     - result
   * - ``make test_bp``, seeds 1 to 8
     - all three benches pass in every seed. ``tb_npc`` ran 6,098 pair
       searches with 4,263 to 4,339 cycles of two records, 1,082 to 1,179
       of them of one tag, and 1,567 to 1,646 searches that took the
       younger record. In the one-block loop the loop block took its entry
       after 65 count-downs, in the cycle in which the older record's
       count-down left an entry at zero
   * - ``make lint``, ``make elab``
     - clean, passes
   * - ``loops``, ``ubtb16``, ``ubtb32``, ``ubtb40``, ``sort``
     - pass, with 7.977, 7.850, 7.775, 5.392 and 1.115 micro-ops a cycle,
       as before this change
   * - ``taken5``
     - fails at 4.986 micro-ops a cycle as before this change (Known
       issues)
   * - ``make test_top``
     - every run passes except ``taken5``, ``trip_nested`` and
       ``trip10_ftq_full``, the three failing tests of Known issues. The
       suite gives a conditional MPKI of 3.743 against 3.667 for the model
   * - copies of ``clw_npc`` with one fault each, built with the bench
     - four faults caught, each by the table compare, the forward check or
       the checker: the younger record looked up on the registered table,
       the older record winning the forward, the younger's free entry
       taken from the registered table, and the younger ignoring an entry
       the older wrote. The copies were not kept

FTQ allocation pair, s2 pairs and update pairs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the allocation pair, ``ftq_bp_room``, two s2 records and update pairs
in ``clw_ftq`` (Microarchitecture, Two blocks a cycle, Build order, step
2) we ran the FTQ and predictor benches, the FTQ proof, lint, elab and
``make test_top JOBS=1 HARNESS_JOBS=2``, on a machine shared with other
builds. ``clw_bp`` still takes one block a cycle, so the top-level runs
check that nothing changed. For 12 runs we built the design before this
change apart and compared whole logs. The early redirect cut of each entry
then moved from ``clw_ftq_entries`` into ``clw_ftq``, after which we ran
``test_ftq`` (seed 1, the same figures), the proof, lint, the mutants
``m027``, ``m053`` and ``m077`` to ``m080`` (all killed), the 12 runs
(the same logs) and ``make test_top`` again, whose log equals the first
apart from the build lines. ``make test``, ``make
coverage``, ``make mutants`` and the synthesis of ``clw_ftq`` were not run.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - run
     - result
   * - ``make test_ftq``, seeds 1 to 16
     - all pass, seed 1 as given in the FTQ notes (Verification)
   * - ``make test_bp``, seeds 1 and 4
     - both pass, with the figures of the bench on the design before this
       change (9,122 and 9,171 blocks checked, 1,264 and 1,231 cycles of
       two commits)
   * - ``clw_ftq_order``
     - proved, in 14 s
   * - ``make lint``, ``make elab``
     - clean, passes
   * - ``make test_top``
     - 224 of 227 runs pass. ``taken5``, ``trip_nested`` and
       ``trip10_ftq_full`` fail as listed in Known issues, the last with
       the 9,451 full cycles given there. The suite's conditional MPKI is
       3.743 against the model's 3.667, a gap of 2.1%, and
       ``top_target_mpki`` passes
   * - ``loops``, ``loops_short``, ``ubtb16``, ``taken6_ftq_full``,
       ``trip10_ftq_full``, ``sort``, ``trips``, ``sv39``, ``amo``,
       ``loops_short_interrupts``, ``amo_random`` and
       ``sv39_backpressure`` on both designs
     - the logs are identical. ``loops`` gives 7.977 micro-ops a cycle and
       ``ubtb16`` 7.850

Return stack proof at 2 FTQ entries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The checkpoint banks of ``clw_ras`` now build at 2 FTQ entries, where each
bank holds one row, and ``clw_ras_repair`` runs at that size with the cover
task ``clw_ras_repair_cover`` beside it (FTQ, return stack and recovery).
We ran both tasks with the command of ``make formal`` (``scripts/formal_task``
with a limit of 600 s) under ``/usr/bin/time`` at a load of about 11 on 8
cores, together with the return stack and FTQ benches, lint and elab. To
show that the 48-entry ``clw_ras`` is unchanged, a Yosys equivalence
check, run by hand, compared it with the design before this change. We also
ran the proof on five copies of ``clw_ras``, each with one planted fault.
``make formal`` as a whole, ``make test``, the top-level runs and the
synthesis of ``clw_ras`` were not run.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - run
     - result
   * - ``clw_ras_repair``
     - proved by abc ``pdr`` in 8.2 s of wall time and 8.2 s of processor
       time. A second run took 14.1 s and 13.7 s
   * - ``clw_ras_repair_cover``
     - all 8 cover points reached by step 5, in 3.7 s of wall time and
       3.5 s of processor time
   * - ``make test_ras``, seeds 1 to 4
     - all pass, seed 1 with the same counts as before this change
   * - ``make test_ftq``, seed 1
     - passes, with 1,694 cycles of two commits as before
   * - ``make lint``, ``make elab``
     - clean, passes
   * - equivalence of ``clw_ras`` at 48 entries
     - with 4 stack entries, where the banks are flops, Yosys proves every
       one of 5,409 ``$equiv`` cells (``equiv_make``, ``equiv_simple``,
       ``equiv_induct``) in 9 min. At the full 32 stack entries, with the
       register-file macro models, ``equiv_induct`` had not finished after
       25 min. There both designs give the same cell and memory counts
       after ``opt -full``
   * - planted faults
     - the proof fails with the younger checkpoint row written from the
       older op's view, with the second commit clearing the references of
       the first, with the younger top after an assumed pop taken from the
       older top, and with the range check of the restore dropped. A copy
       that reads both banks on every restore is still proved, as it
       should be, because the registered parity picks the bank afterwards

Exception stop in the queue writer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We ran the writer bench and the exception loops on the writer without and
with its exception stop (Micro-op cache unit, Queue writer), with the new
port checker assertions and the bench's hits after an exception in both.
``make coverage``, ``make formal``, ``make test`` and the timing flow were
not run.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - run
     - without the stop
     - with the stop
   * - ``make test_uopc_writer``, seeds 1 to 4
     - fail with 138, 155, 83 and 151 errors, each a hit block written
       after the exception micro-op while nothing was due
     - pass
   * - ``uopc_exception_illegal``
     - fails at cycle 726, where the 8 lanes after the exception micro-op
       at 0x8000_100c hold hit micro-ops of the window at 0x8000_1020
     - passes
   * - ``uopc_exception_illegal_stall``
     - fails at cycle 743
     - passes
   * - ``uopc_exception_illegal_wrong_path``
     - fails at cycle 756
     - passes
   * - ``uopc_exception_access``
     - fails at cycle 734
     - passes, 39 access-fault restarts
   * - ``uopc_exception_page``
     - fails at cycle 2281, where the head block at 0x8000_2000 follows
       the page fault at 0x8000_1fe0
     - passes

With the stop we ran all 232 runs of the run list on ``build/clw_harness``
(the useful-reset runs on ``build/clw_harness_reset``), two at a time. All
passed except the known failing tests ``taken5``, ``trip_nested`` and
``trip10_ftq_full``, which failed as listed. The six mutants of
``clw_uopc_writer`` are still killed by ``test_uopc_writer``.

Decoder restarts judged by line and page
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the rule of Decoder restarts and the I-cache we ran ``make test_top
JOBS=1 HARNESS_JOBS=2`` twice. In the first run ``itlb_sweep_stress`` and
``itlb_sweep_walk_fault`` failed, with decoder restarts of 27 to 41 cycles
to pages that the ITLB had replaced. Each restart's own walk was offered
after the 12th cycle, behind a walk of another page, so the walk window now
moves on with such walks. In the second run every run passed its redirect
checks, and only ``taken5``, ``trip_nested`` and ``trip10_ftq_full``
failed, each with its one listed error. Over the 227 runs 34,344 decoder
restarts were held to 12 cycles and 10,215 were exempt as misses. The worst
held restart took 12 cycles, and 58 runs had one of exactly 12.

For comparison we ran the 223 runs that take the main harness build with a
harness built from the tree before this rule, outside the make targets. It
held 27,614 restarts to the limit and exempted 16,753, where the new rule
holds 34,161 and exempts 10,206 on the same runs. Its runs with a decoder
restart of exactly 12 cycles were 47 against 56. ``make test`` as a whole,
the unit benches and ``make fuzz`` were not run.

Coverage
~~~~~~~~

We ran ``make coverage JOBS=3`` on the design with the fusion-head rule,
entry at a later start and the late-start rule, after removing its build
folder, beside layout runs and other builds at a load of 9 to 14. It took
20 min 5 s of wall time for the instrumented harness and the 188 runs of
the top-level list that build the design, and every run passed its own
checks. The run list has since gained ``uopc_two_transfers``,
``uopc_three_transfers`` and ``fuzz_uopc_7_backpressure``, which that run
did not include. Earlier runs gave 99.7% of lines and 98.5% of branches
in 9 min 11 s with ``JOBS=6`` on a machine with little else running, and
99.7% and 98.6% in 47 min 25 s at a load of 23 to 35.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - figure
     - hit
     - points
     - result
   * - lines
     - 3,935
     - 3,948
     - 99.7%
   * - branches
     - 2,159
     - 2,189
     - 98.6%

Both clear the 90% threshold. The exclusions take out 21 lines and 257
branches, all of them in the macro sizing functions of ``clw_ram_1p`` and
``clw_ram_1r1w``. The points still missed are mostly these:

- ``clw_loop``: a free way found after the first way of a set
- ``clw_predecode``: the ``jalr`` kind table, a function that Verilator does
  not count, and a straddle at a page end whose next page has no fault
- ``clw_rvc_expand``: ``c.ebreak``, which no program runs
- ``clw_tage_update``: the default arm of the update state machine
- ``clw_uopc_links``: one line and one branch
- single branches in ``clw_ftq``, ``clw_sc``, ``clw_tage_base``,
  ``clw_decoder``, ``clw_ras`` and ``clw_recover``, most of them in
  functions that end in ``return``
- one branch in ``clw_btb`` and one line and branch in ``clw_uopc_links``,
  new with this design, whose annotated points were not read

Open points
-----------

None at present. The order of a resolution, the retirement of the same
micro-op and a flush in one cycle is settled in the Interface notes
(Flush): resolutions, then retirements, then the flush.
