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
       ``clw_bp`` and ``clw_ras``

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
   * - ``--axi-latency MIN:MAX``
     - cycles from AR to the first beat, 4 by default
   * - ``--axi-random``
     - ``axi_arready`` high in half the cycles, and gaps between beats
   * - ``--axi-interleave``
     - beats of different IDs interleave
   * - ``--rresp-error ADDR[:N]``
     - SLVERR on one random beat of the first N reads of the line at ADDR
   * - ``--tlb-latency MIN:MAX``, ``--tlb-random``
     - L2 TLB response latency, 5 by default, and random request ready
   * - ``--interrupts N``
     - interrupt flushes after N instructions chosen at random
   * - ``--reset-at CYCLE``
     - reset in mid-traffic at CYCLE, or at a random cycle from 6,000 to
       12,000 with ``random``
   * - ``--watchdog N``
     - fails after N cycles without a retirement, 20,000 by default
   * - ``--max-cycles N``
     - fails after N cycles, 20,000,000 by default
   * - ``--min-uops-per-cycle X``
     - fails when the run delivers fewer micro-ops per cycle

The process exits with 0 on ``PASS`` and 1 on ``FAIL``. The first 20 errors
are printed with their cycle, and the last line names the run.

Back-end model
--------------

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

Each micro-op completes a random number of cycles after rename. Control
transfers are resolved in random order, at most two a cycle, no later than
the cycle of their retirement. Retirement is in order, up to 8 lanes a cycle,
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
   * - access fault on a line given to ``--rresp-error``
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
   * - no stale bytes
     - every micro-op taken at rename, wrong path included, must carry an
       ``inst`` that memory held at its pc at some point since the last
       fence.i (checked while translation is off)
   * - redirect latency
     - from the cycle a mispredict or flush is sent to the first micro-op of
       the new path at rename. A decoder-path redirect with no I-cache or
       ITLB miss, AXI read in flight or L2 TLB request in its window must
       show that micro-op within 12 cycles
   * - progress
     - a retirement at least every ``--watchdog`` cycles

The lockstep model is stepped when an instruction is first delivered, and
keeps the state after every record that is delivered and not yet retired.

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
   * - conditional MPKI
     - retired conditional branches whose delivered ``pred_taken`` was
       wrong, per 1,000 retired instructions, beside the model's over the
       whole trace
   * - redirect latency
     - worst and mean for the decoder path with an I-cache hit, with a
       miss, and for micro-op cache hits
   * - override bubbles
     - two per ``perf_override`` pulse
   * - micro-op cache hit rate
     - from ``perf_uopc_hit`` and ``perf_uopc_miss``. Both pulsing in one
       cycle means they are not driven, and the harness says so
   * - micro-BTB hit rate
     - not observable at the ports or observation points

``--model-only`` prints the model's instruction, micro-op, block and
mispredict counts, its conditional MPKI and its fusion and cracking counts.

Test list
---------

``make test_top`` runs these, each as its own result. The programs are
described with their sources.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - run
     - setting
   * - ``top_PROGRAM_1``
     - every program with default settings: ``loops_short``, ``calls``,
       ``indirect``, ``rvc``, ``rvc_loop``, ``fusion``, ``illegal``,
       ``smc``, ``sv39``, ``sv48``, ``page_fault``, ``noncanonical``,
       ``loop_exit``, ``straight``, ``uop3k``, ``ubtb16``, ``ubtb32``,
       ``ubtb40``
   * - ``top_stress_*``
     - rename backpressure, random retire width and execute delay, random
       and interleaved AXI with latency up to 60, random L2 TLB latency and
       interrupts, on ``calls``, ``indirect``, ``smc``, ``sv39``, ``sv48``
       and ``page_fault``
   * - ``top_interrupt_indirect_1``
     - 40 interrupts on ``indirect``
   * - ``top_rresp_entry_1``
     - two AXI errors on the boot line of ``calls``
   * - ``top_rresp_interleave_8``
     - AXI errors on two lines of ``loops_short`` with interleaving
   * - ``top_reset_*``
     - reset in mid-traffic on ``loops_short`` and ``calls``
   * - ``top_target_upc_loops_7``
     - ``loops`` over about 150,000 cycles with rename always ready, at
       least 7.2 micro-ops per cycle
   * - ``top_target_mpki``
     - suite conditional MPKI of the ``top_PROGRAM_1`` runs within 3% of
       the model's

Open points
-----------

- The Interface notes give two orders for a resolution, the retirement of
  the same micro-op and a flush in one cycle. Retirements says the
  resolution is applied first, Flush says retirements come first. The
  harness sends all three together. The model's state after the flush
  includes the resolved target.
