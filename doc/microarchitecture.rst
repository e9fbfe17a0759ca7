Microarchitecture
=================

The predictor writes one fetch block a cycle into the fetch target queue
(FTQ). Fetch reads the FTQ in order, translates and reads the I-cache,
aligns and predecodes the window, decodes up to six instructions a cycle and
writes the micro-op queue, which feeds the eight rename lanes. Resolutions,
retirements and flushes come back into the FTQ and the recovery unit, which
restart the predictor and train every table in commit order.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - module
     - job
   * - ``clw_ifu``
     - top level, wiring only
   * - ``clw_npc``
     - next-PC mux, redirect priority, micro-BTB
   * - ``clw_bp``
     - predictor pipeline s0 to s2, override, global and path history,
       folded histories, checkpoints
   * - ``clw_btb``
     - 4,096-entry block BTB
   * - ``clw_tage``
     - base table (tagged tables not built yet)
   * - ``clw_ras``
     - return stack with committed copy and per-block checkpoints
   * - ``clw_ftq``
     - 48-entry fetch target queue
   * - ``clw_recover``
     - redirect and flush arbitration, restart of the predictor
   * - ``clw_itlb``
     - 48-entry ITLB and L2 TLB port
   * - ``clw_icache``
     - fetch pipeline f0 and f1, prefetch probe p0 and p1, 32 KiB I-cache,
       fill and prefetch buffers, AXI4 master
   * - ``clw_predecode``
     - aligner, straddle, RVC expansion, control-transfer scan, early
       redirect
   * - ``clw_decode``
     - six decoders, cracking and fusion
   * - ``clw_uopq``
     - 64-entry micro-op queue and rename lanes

The statistical corrector, loop predictor, indirect predictor and micro-op
cache are not built yet.

``clw_npc``, ``clw_btb`` and ``clw_tage`` are instantiated inside
``clw_bp`` rather than in ``clw_ifu``. Every link between them is internal to
one predictor stage, and keeping them in one module keeps the stage timing in
one place. ``clw_bp`` passes their init-done outputs up to the top level. The
other units sit in ``clw_ifu`` as planned.

Links between units
-------------------

Signal names follow ``source_destination_meaning`` with a stage suffix.
``rec`` is ``clw_recover``, ``pd`` is ``clw_predecode``, ``dec`` is
``clw_decode``, ``ifu`` means every unit that listens.

.. list-table::
   :header-rows: 1
   :widths: 28 22 14 14 22

   * - signal
     - type
     - from
     - to
     - meaning
   * - ``bp_ftq_alloc_s0``
     - ``clw_ftq_alloc_t``
     - predictor
     - ``clw_ftq``
     - allocate the entry at the allocation pointer, with the history
       checkpoint before the block
   * - ``ftq_bp_alloc_idx``
     - ``clw_ftq_idx_t``
     - ``clw_ftq``
     - predictor
     - index the s0 block receives
   * - ``ftq_bp_full``
     - 1
     - ``clw_ftq``
     - predictor
     - no free entry, s0 holds
   * - ``bp_ftq_pred_s2``
     - ``clw_ftq_pred_t``
     - predictor
     - ``clw_ftq``
     - final prediction of the s2 block, and the drop of younger entries on
       an override
   * - ``bp_ras_op_s2``
     - ``clw_ras_op_t``
     - predictor
     - ``clw_ras``
     - push or pop of the s2 block
   * - ``ras_bp_top``
     - ``clw_pc_t``
     - ``clw_ras``
     - predictor
     - speculative top, including the op of the previous cycle
   * - ``ftq_bp_update_valid``, ``ftq_bp_update``, ``bp_ftq_update_ready``
     - ``clw_bp_update_t``
     - ``clw_ftq``
     - predictor
     - one committed block, in order, for training
   * - ``ftq_bp_commit``
     - ``clw_bp_commit_t``
     - ``clw_ftq``
     - predictor
     - committed block, advances the committed history, never stalls
   * - ``rec_bp_restart``
     - ``clw_bp_restart_t``
     - ``clw_recover``
     - predictor
     - restart s0 at ``pc`` in the next cycle with the given history
   * - ``rec_bp_hold``
     - 1
     - ``clw_recover``
     - predictor
     - s0 allocates nothing while set
   * - ``ftq_fetch_valid``, ``ftq_fetch_block``, ``fetch_ftq_ready``
     - ``clw_ftq_fetch_t``
     - ``clw_ftq``
     - ``clw_icache``
     - next predicted block at the fetch pointer
   * - ``ftq_icache_prefetch_valid``, ``ftq_icache_prefetch_pc``,
       ``ftq_icache_prefetch_idx``, ``icache_ftq_prefetch_ready``
     - 1, ``clw_pc_t``, ``clw_ftq_idx_t``, 1
     - ``clw_ftq``
     - ``clw_icache``
     - final block at the prefetch pointer
   * - ``icache_pd_valid``, ``icache_pd_block``, ``pd_icache_ready``
     - ``clw_fetch_block_t``
     - ``clw_icache``
     - ``clw_predecode``
     - fetched window with its block and faults
   * - ``pd_rec_early``
     - ``clw_early_redirect_t``
     - ``clw_predecode``
     - ``clw_recover``
     - early redirect request
   * - ``dec_pd_stop`` (``dec_icache_stop`` at the I-cache)
     - 1
     - ``clw_decode``
     - ``clw_predecode``, ``clw_icache``
     - decode sent an exception micro-op, set until ``rec_ifu_kill``
   * - ``dec_pd_drained``
     - 1
     - ``clw_decode``
     - ``clw_predecode``
     - decode takes its last buffered record this cycle without an exception
       micro-op
   * - ``dec_uopq_valid``, ``dec_uopq_uop``, ``uopq_dec_ready``
     - ``logic [8]``, ``clw_uop_t [8]``
     - ``clw_decode``
     - ``clw_uopq``
     - up to 8 micro-ops a cycle, packed from lane 0
   * - ``rec_ifu_kill``
     - 1
     - ``clw_recover``
     - fetch units
     - a mispredict or flush at the ports this cycle, empties the fetch
       pipeline, decode and the micro-op queue at this clock edge
   * - ``rec_ifu_redirect``
     - ``clw_redirect_t``
     - ``clw_recover``
     - ``ifu``
     - the applied redirect, one cycle after the request
   * - ``<unit>_ifu_init_done``
     - 1
     - units with swept RAMs
     - ``clw_ifu``
     - the unit's init sweep has ended
   * - ``ifu_init_done``
     - 1
     - ``clw_ifu``
     - every unit
     - every sweep has ended

The units also have links inside their own area, declared in the section of
``clw_ifu`` that instantiates them and described in the unit notes:

- the FTQ, return stack and recovery unit exchange the checkpoint read, the
  cut and drop of blocks, and the commit of return-stack operations
  (``rec_ftq_*``, ``ftq_rec_*``, ``ftq_ras_*``, ``rec_ras_*``), see FTQ,
  return stack and recovery
- the I-cache looks up the ITLB in f0 and receives the PPN or the fault in f1
  (``icache_itlb_*_f0``, ``itlb_icache_*_f1``, ``itlb_icache_busy``), and
  probes it for prefetch in p0 and p1 (``icache_itlb_probe_*``,
  ``itlb_icache_probe_*``), see Fetch, I-cache and ITLB
- predecode hands up to six aligned instructions a cycle to decode
  (``pd_dec_count``, ``pd_dec_inst``, ``dec_pd_ready``), see Predecode and
  decode
- the I-cache reports every eviction with its set and way
  (``icache_uopc_evict_*``) for the micro-op cache, which is not built yet, so
  the report is left unconnected

An early redirect is killed by a mispredict or flush in the same cycle. After
raising one, predecode drops every younger block it receives until
``rec_ifu_redirect`` arrives, so decode never sees a block behind it.
``rec_ifu_redirect`` with source ``REDIRECT_EARLY`` clears f0 and f1.

Fetch start
-----------

The FTQ allocates an entry at s0, so the allocation pointer and full stall
are decided there, and an override drops the two younger entries by moving
the allocation pointer back. Fetch, however, starts a block only after its s2
has written the final end and target. We deviate from the plan here, which
starts fetch at s0, to avoid a kill path from the s2 override into f0 and
f1. The cost is two cycles of redirect latency, which still fits the 12-cycle
budget through the decoders. The micro-op cache path will need the s2 result
bypassed to fetch to meet its 8-cycle budget.

Redirect timing
---------------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - cycle
     - action, mispredict at the ports with an I-cache hit
   * - c0
     - resolution at the ports, fetch pipeline and micro-op queue emptied at
       the edge
   * - c1
     - recovery reads the block's checkpoint, drives ``rec_bp_restart`` and
       ``rec_ifu_redirect``
   * - c2
     - s0 at the restart PC, FTQ allocation
   * - c3
     - s1
   * - c4
     - s2, FTQ entry final
   * - c5
     - f0, ITLB lookup and I-cache index
   * - c6
     - f1, data and tag compare
   * - c7
     - predecode and alignment
   * - c8
     - decode
   * - c9
     - micro-op queue write
   * - c10
     - ``rename_valid`` with the first correct-path micro-op

Predecode registers the fetched window at its input, so f1 and the
alignment sit in separate cycles and the first micro-op shows at rename in
c10 or c11. The budget is 12 cycles through the decoders. The harness measures every
redirect from the cycle of the request to the first correct-path micro-op
accepted at rename.

Observation points
------------------

The testbench reads the restored state through a checker bound into the
predictor units. These internal signals carry fixed names.

.. list-table::
   :header-rows: 1
   :widths: 30 16 54

   * - signal
     - width
     - meaning
   * - ``clw_bp.bp_obs_restart_s0``
     - 1
     - s0 holds the first block after ``rec_bp_restart``
   * - ``clw_bp.bp_obs_start_pc_s0``
     - 64
     - start PC of the s0 block
   * - ``clw_bp.bp_obs_ghist_s0``
     - 640
     - newest 640 bits of global history seen by the s0 block, bit 0 newest
   * - ``clw_bp.bp_obs_path_s0``
     - 16
     - path history seen by the s0 block
   * - ``clw_ras.ras_obs_tos``
     - 5
     - speculative ``tos`` seen by the s0 block
   * - ``clw_ras.ras_obs_stack``
     - 32 x 64
     - speculative stack seen by the s0 block, entry 0 first

In the cycle ``bp_obs_restart_s0`` is set, these values must equal the
model's state after the redirecting instruction.

Micro-op cache
--------------

Not built yet.

Prefetch
--------

Prefetch is driven by the FTQ. A prefetch pointer runs over the final blocks
between the fetch and allocation pointers, and the I-cache probes the line of
each block it is offered. A line that is not in the cache, a fill buffer or a
prefetch buffer is read over AXI into one of two prefetch buffers. The line
stays there until a demand miss takes it, which moves it into the cache, or
until the buffer is reused.

- The pointer only moves forward over final blocks. It never falls behind the
  fetch pointer, and a redirect or flush moves it with the fetch pointer to
  the restart block.
- The probe has its own pipeline (p0 and p1) beside f0 and f1. It reads a
  second copy of the tags and looks up the ITLB through a probe port, so it
  never takes an f0 cycle from demand fetch.
- The ITLB probe only reports a translation that is present and allowed. It
  never starts a walk and never raises a fault. Anything else drops the
  prefetch.
- A prefetch is speculative. Its AXI error is never reported, and a fence.i
  poisons it like a fill. A demand miss on a line whose prefetch is still in
  flight waits for that read instead of issuing a second one.

The rules, the buffer states and the outcome of every case in which demand
fetch and prefetch meet on one line or buffer are given in Fetch, I-cache and
ITLB (Prefetch). The pointer is described in FTQ, return stack and recovery
(Pointers).

Rules for units not built yet
-----------------------------

These rules hold for the micro-op cache when it is built, and its tests join
the run list then.

- A predicted-taken block hits in the micro-op cache only if its cached
  micro-ops end with a control transfer of the predicted kind whose last
  halfword is exactly the predicted end. Otherwise the lookup counts as a
  miss and the block goes through predecode, which raises the early redirect.
  Without this check a stale BTB slot over code that changed under the same
  address (after a satp write, for example) would deliver a non-branch
  followed by the wrong path, and the back end would see no control transfer
  to resolve.
