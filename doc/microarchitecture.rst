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
     - base table and ten tagged tables
   * - ``clw_loop``
     - 64-entry loop predictor with a checkpointed overlay of loops in
       flight
   * - ``clw_ittage``
     - indirect predictor, four tables of 512 targets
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
   * - ``clw_uopc``
     - micro-op cache, lookup filter in front of the I-cache, fill buffer
   * - ``clw_uopc_writer``
     - staging buffer and queue writer in FTQ order
   * - ``clw_uopq``
     - 64-entry micro-op queue and rename lanes

``clw_npc``, ``clw_btb``, ``clw_tage`` and the other predictor tables
(``clw_sc``, ``clw_loop``, ``clw_ittage``) are instantiated inside
``clw_bp`` rather than in ``clw_ifu``. Every link between them is internal to
one predictor stage, and keeping them in one module keeps the stage timing in
one place. ``clw_bp`` passes the BTB and TAGE init-done outputs up to the top
level. The corrector sweep is shorter than the BTB sweep, and its checker
asserts that no read comes before it ends. The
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
     - ``clw_uopc``
     - next predicted block at the fetch pointer
   * - ``ftq_fetch_alloc``, ``ftq_fetch_next_valid``, ``ftq_fetch_next_pc``
     - 1, 1, ``clw_pc_t``
     - ``clw_ftq``
     - ``clw_uopc``
     - the entry at the fetch pointer is allocated, and the entry after it
       is allocated with this start PC, for the look-ahead
   * - ``ftq_icache_prefetch_valid``, ``ftq_icache_prefetch_pc``,
       ``ftq_icache_prefetch_idx``, ``icache_ftq_prefetch_ready``
     - 1, ``clw_pc_t``, ``clw_ftq_idx_t``, 1
     - ``clw_ftq``
     - ``clw_icache``
     - final block at the prefetch pointer
   * - ``uopc_icache_valid``, ``uopc_icache_block``, ``icache_uopc_ready``
     - ``clw_ftq_fetch_t``
     - ``clw_uopc``
     - ``clw_icache``
     - block that missed in the micro-op cache
   * - ``ftq_icache_served``, ``ftq_icache_served_idx``
     - 1, ``clw_ftq_idx_t``
     - ``clw_ifu``
     - ``clw_icache``
     - fetch takes the block at the fetch pointer, for either source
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
     - ``clw_uopc_writer``
     - up to 8 micro-ops a cycle, packed from lane 0
   * - ``wr_uopq_valid``, ``wr_uopq_uop``, ``uopq_wr_ready``
     - ``logic [8]``, ``clw_uop_t [8]``
     - ``clw_uopc_writer``
     - ``clw_uopq``
     - up to 8 micro-ops a cycle in FTQ order, packed from lane 0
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
  (``icache_uopc_evict_*``), predecode reports the straddle state it leaves
  after each block (``pd_uopc_*``), and the micro-op cache hands hit blocks
  to the writer, which returns the decoder micro-ops it writes for filling
  (``uopc_wr_*``, ``wr_uopc_*``), see Micro-op cache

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
budget through the decoders. The micro-op cache is looked up at the same
point, in the cycle the FTQ presents the block, and its path reaches rename
in c7 (see Micro-op cache, Timing), which meets the 8-cycle budget without a
lookup at s0.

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
     - decode run selection
   * - c9
     - decoders and lane packing
   * - c10
     - micro-op queue write
   * - c11
     - ``rename_valid`` with the first correct-path micro-op

Predecode registers the fetched window at its input, so f1 and the
alignment sit in separate cycles. Decode selects a run in one cycle and
decodes it in the next, to keep the loop through the buffer head pointer
inside the clock. The first micro-op shows at rename in c11 or c12. The
budget is 12 cycles through the decoders.

A restart onto a 32-bit instruction at position 15 needs the first halfword
of the next window as well. In the lower half of a line the I-cache delivers
it with the window, so the restart keeps the timing above. In the upper half
the halfword comes one f0 cycle later, from the next block or from the extra
access of a taken block when the next line hits, so predecode works in c8
and the first micro-op shows at rename in c12. A restart into the middle of
a window whose BTB entry is missing keeps an unconditional micro-BTB block
(Prediction, Block formation), so a right one costs no override.

The restart block can also be predicted taken at 15 when its BTB entry
aliases that of a 16-bit transfer at halfword 15 of another window. In
``fuzz_uopc_260`` and ``fuzz_uopc_279`` a ``ret`` at 0x8000_b27e and at
0x8000_31be gives the restarts at 0x8000_325e and 0x8000_b19e a taken
slot at 15, in front of a 32-bit instruction. The I-cache used to bring the
next halfword only with blocks that were not taken, so predecode carried the
instruction and raised the early redirect for a missing halfword, to the
next window (Decode, Early redirect). The micro-op cache then passed the
next block to the decoders as the first one after an early redirect (Micro-op
cache, Skip and carry), and the restart's micro-op completed only with that
block, in 20 cycles. The I-cache now brings the halfword with every block in
the lower half of a line, and with a taken block that ends at 15 in the
upper half from an extra access to the next line when that line hits
(Fetch, I-cache and ITLB, Next halfword). Predecode completes the
instruction in c7, or in c8 in the upper half, cuts the block after it and
corrects the slot, and the early redirect follows the restart's micro-op
instead of holding it. In
``restart_alias_upper`` such restarts at 0x8005_007e, behind the ``ret`` at
0x8004_003e, take at most 12 cycles with an I-cache hit (seed 1, 76
restarts, mean 11.92). When the next line misses, the restart still takes
the early redirect (Known issues).

The harness measures every redirect from the cycle of the request to the
first cycle in which the first correct-path micro-op is valid at rename. The micro-op cache path is
given under Micro-op cache, Timing.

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

``clw_prefetch_observer`` is bound into ``clw_icache`` and reports to the
harness, in every fence.i cycle, each prefetch buffer that is neither
poisoned nor failed, with its line and whether its read is complete and
taken by a demand access. It reads these signals.

.. list-table::
   :header-rows: 1
   :widths: 30 16 54

   * - signal
     - width
     - meaning
   * - ``clw_icache.fence_i``
     - 1
     - fence.i flush in this cycle
   * - ``clw_icache.fb_valid``, ``fb_done``, ``fb_poison``, ``fb_error``
     - 6 each
     - buffer state by AXI ID, prefetch buffers at 4 and 5
   * - ``clw_icache.fb_line``
     - 6 x 42
     - physical line address of each buffer
   * - ``clw_icache.prefetch_taken``
     - 2
     - a demand access has taken prefetch buffer 4 or 5

Micro-op record
---------------

The rename port carries the micro-op format of the Interface notes, 346 bits
a micro-op. The queue writer and the micro-op queue hold a shorter record
instead, ``clw_uop_rec_t``, which is defined once in ``clw_pkg`` together
with ``clw_uop_pack`` and ``clw_uop_unpack``, the functions that convert it
from and to ``clw_uop_t``. The record keeps what cannot be rebuilt from the
other fields, 252 bits:

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - field at the port
     - held in the record
     - rebuilt at the queue read
   * - ``imm``, 64 bits
     - ``body.imm``, the low 33 bits
     - sign extension of the 33 bits
   * - ``exc_tval``, 64 bits
     - ``exc_second``, set for a fetch fault whose trap value is ``pc + 2``
     - zero without an exception, ``inst`` zero-extended for
       ``EXC_ILLEGAL_INST``, otherwise ``pc`` or ``pc + 2``
   * - every other field
     - as it is, the fields that every micro-op of a hit block holds on its
       own grouped as ``clw_uop_body_t``
     - none

The writer packs each decoder lane as it arrives. A fetch fault's trap
value is ``pc`` or ``pc + 2``, and the two differ in bit 1, so the pack
compares one bit and needs no adder. The queue keeps ``pc`` and
``pred_target`` whole in every entry. Rename reads eight lanes from any
entry, so a table of targets by block would need eight read ports and
rotation of its own, which costs about what the field does.

A staged hit block holds its FTQ entry, wait fields, window (``pc`` bits 63
to 5), taken flag and target once. Each of its 16 slots holds the halfword
position (``pc`` bits 4 to 1) and a ``clw_uop_body_t``. ``eob``,
``pred_taken`` and ``pred_target`` go to the last micro-op as the block is
written, and a hit micro-op carries no exception. The block's slots hold
only the micro-ops not yet written, from slot 0. Its count drops by what a
write used, and its slots move down by the same amount at the staging
register, so the run of a cycle is formed by one lane rotation per source
(see Micro-op cache unit, Queue writer).

The decoders and the micro-op cache still hand ``clw_uop_t`` to the writer,
and the writer returns ``clw_uop_t`` on the fill lanes, so neither unit
holds the record. The cost of each field is given in Build and test flow
(Micro-op record).

Micro-op cache
--------------

The micro-op cache (``clw_uopc``) sits between the FTQ fetch pointer and the
I-cache. The tag row of a block is read and its keys compared one cycle
ahead, in a look-ahead stage, and every block leaving the FTQ is decided in
the cycle it is presented from those registered matches (u0). A hit is taken
from the FTQ by the cache alone and never reaches the I-cache. A miss is
passed on to the I-cache in the same cycle, so the decoder path gains no
cycle. The queue writer (``clw_uopc_writer``) merges
the cache path and the decoder path in FTQ order into ``clw_uopq``. Fills
are taken from the decoder micro-ops that the writer hands to the queue.
Ports and module split are given in the unit notes (Micro-op cache unit).

Organisation
~~~~~~~~~~~~

There are 64 sets of 8 ways, and a line holds 8 micro-ops. The set index is
bits 11 to 6 of the block's key, the I-cache set index. Every line of a
block sits in the set of the block's key. A block of up to 8 micro-ops takes
one line, and a block of 9 to 16 takes two, unless its head sits in the
shared last line of the block before it (see Line sharing). A block of 17 or
more micro-ops is never filled.

A start keeps one copy at most, and that copy serves every block that
starts there and ends at a control transfer it holds or, when it runs to the
window end, at the window end. A loop block filled at the loop exit
therefore also serves the passes that take the back edge, from the same
lines. The copy of a block that starts at halfword 0 of its window also
serves blocks that start at a later instruction inside it and have no copy
of their own (see Entry at a later start).

The key of a block is the address of its first decoded halfword:

- the FTQ start PC, for a block that does not begin with a skip
- the start PC plus 2, for a block whose first halfword belongs to the
  previous block's last instruction (see Skip and carry below)

A block decoded with the skip therefore never shares a key with one decoded
without it. The key is compared on bits 47 to 12 and 5 to 1. Bits 63 to 48
need no compare, because a block is looked up or filled only when they equal
bit 47 (a key outside that range always misses and is never filled).

Line fields
~~~~~~~~~~~

The fields of a line that the hit decision or an invalidation reads are held
in flops. The micro-ops are held in single-port macros, one set of them per
way, so every line of a block is read in one access.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - field
     - bits
     - meaning
   * - ``valid``
     - 1
     - line holds micro-ops
   * - ``key``
     - 41
     - bits 47 to 12 and 5 to 1 of the block's key
   * - ``priv``
     - 2
     - ``csr_priv`` at the fill
   * - ``base``
     - 4
     - index in the block of the micro-op in slot 0
   * - ``count``
     - 4
     - micro-ops of the block in the line, 1 to 8, from slot 0
   * - ``cont``
     - 1
     - slots ``count`` to 7 hold the first micro-ops of the next block
       (see Line sharing)
   * - ``last``
     - 1
     - the line holds the copy's last micro-op
   * - ``hidden``
     - 1
     - written while an older copy of the start is in place. A hidden line
       never matches (see Fill)
   * - ``end``
     - 5
     - ``offset`` of the line's last own micro-op (0 to 16)
   * - ``kind``
     - 3
     - ``cti_kind`` of that micro-op
   * - ``starts``
     - 16
     - entry points of the line by halfword position (see Entry at a later
       start)
   * - ``transfer``
     - 8 x 7
     - for each slot 0 to 7, own or shared, the ``cti_kind`` of its
       micro-op and bits 3 to 0 of its ``offset``. The kind is
       ``CTI_NONE`` for an empty slot, for a micro-op that is no control
       transfer and for one at ``offset`` 16
   * - ``rrpv``
     - 2
     - re-reference value for replacement
   * - ``link``
     - 4
     - I-cache way of the line's bytes, or the I-cache buffer that holds
       them while ``pending`` is set (see Way links)
   * - ``next_link``
     - 5
     - the same for the next window, with a valid bit. It is read only for
       a spilling line

A line whose ``last`` is set, whose ``end`` is 16 and whose key bit 5 is set
spills: its last instruction ends in the next I-cache line, in set index
plus 1 (modulo 64).

Every control transfer of a line is recorded, so a copy serves a taken end
at each transfer it holds. Only the last instruction of a window ends at
``offset`` 16, and it is the last micro-op of its block. When it is a
line's last own micro-op, ``end`` and ``kind`` serve it. A shared line
never holds it, because the next block does not end inside the shared
line. ``transfer`` therefore needs 4 bits of offset. Over the 512 lines it
holds 28,672 flops, 16,384 more than the two transfer records of 12 bits
it replaced, and the look-ahead's registered fields grow by 256 flops.

A stored micro-op keeps every field of ``clw_uop_t`` except those that the
hit rebuilds: ``pc`` bits 4 to 1 are stored and the rest comes from the
key, and ``ftq_idx``, ``eob``, ``pred_taken``, ``pred_target`` and the
exception fields come from the FTQ record. A filled block never holds an
exception micro-op.

Look-ahead
~~~~~~~~~~

The look-ahead stage reads the tag row of one block, computes the way
matches below for its key, and registers them with the fields the hit rule
reads (``base``, ``count``, ``last``, ``end``, ``kind``, ``branch``,
``starts``), the way links, the set, and the FTQ index and start PC of the
block. Whether a block begins with a skip is known only once the block
before it is decided, so the stage compares both keys, the start PC and the
start PC with bit 1 set, and the decision picks one. It also compares the
window key (the start PC with bits 4 to 1 clear) and registers, for each of
the two keys, whether the block enters the window copy and its entry line
(see Entry at a later start). All three keys share a set.

The stage reads, in every cycle:

- the entry after the head (``ftq_fetch_next_pc``) when the registered
  matches are those of the head, read by FTQ index. They are loaded only
  when the head is taken, and kept otherwise
- the head block itself (``ftq_fetch_block.start_pc``, allocated when
  ``ftq_fetch_alloc`` is set) in any other cycle

The registered matches belong to the head when their FTQ index and start
PC both equal the head's. The PC compare catches an entry that an
override reallocated after it was read. The candidate is chosen by index
alone, so such a block is read only after the entry behind it, and waits
two cycles. The stage holds nothing when its candidate is not allocated.

A start PC is written at allocation, at least two cycles before the entry
turns final, so the head is always read in time after a redirect, and the
block after the head is allocated when the head is taken in a stream of
blocks. The restart PC of a redirect is therefore not read directly, which
keeps the recovery path off the tag row read.

The matches are registered as the set will be after the clock edge, and
while they are held they are corrected in the same way at every edge. A
way leaves them when a line write of the same set chooses it as victim or
clears it (``clear_own``, and ``clear_cont`` for a shared line), and when
an eviction removes it. A written line that is not hidden joins them when
it matches one of the two keys, together with the lines that it shows,
and its fields and way links replace those of the victim. The entry of
each key is formed again from the corrected matches and fields at every
edge. The registered matches therefore equal a read of the set in the next
cycle.

The entry line is chosen twice, once from the row read in the cycle and
once from the held matches, and the load select picks one of the two in
front of the flops. That select depends on the take of the head block,
which comes at the end of the hit rule. The entry slot and the entry index
are not registered. They are counted in the decision cycle from the
registered ``starts`` and ``base`` of the entry line and the registered
start PC, beside the prefix sums of the hit rule, so neither the FTQ start
PC nor the tag row read reaches the slot count and index add.
``rec_ifu_kill``, ``rec_ifu_redirect`` and every flush drop the stage.

Lookup and hit rule
~~~~~~~~~~~~~~~~~~~

A block is decided in the cycle it is presented and taken (u0). A block
that must be looked up waits a cycle when the look-ahead does not yet hold
its matches. A way of the set matches when it is valid, not hidden and its
``priv`` equals ``csr_priv`` at the look-ahead read, it has not been removed
since, and either

- its key equals the block's key (an own line, holding block micro-ops
  ``base`` to ``base`` plus ``count`` minus 1), or
- it holds the block's head in its ``cont`` slots (a shared line, holding
  block micro-ops 0 to 7 minus ``count``)

A matching line is complete when the matching lines that start below it hold
as many micro-ops as its first index, which holds exactly when every
micro-op before it is present, because the lines of one copy never overlap.
The block hits on a complete line that holds its end, unless an eviction
report in its u0 cycle removes any matching line (one linked to the evicted
way in the block's set, or a spilling one whose next window is linked to it
in the next set). That block misses, even when the removed line lies past
its end. The rule keeps the I-cache report out of the prefix sums and costs
a hit only when an eviction meets a lookup of a block whose bytes it
mostly removes anyway.


- predicted taken: an own line whose ``end`` and ``kind`` equal the FTQ
  ``end_offset`` and ``taken_kind`` (``kind`` not ``CTI_NONE``), or a
  ``transfer`` slot whose kind is ``taken_kind`` and whose offset is
  ``end_offset``, among the line's own slots (own line, slots 0 to
  ``count`` minus 1, block index ``base`` plus the slot) or its shared
  slots (shared line, slots ``count`` to 7, block index the slot minus
  ``count``). The block ends at that micro-op
- predicted not taken: an own line with ``last`` set, ``end`` 15 or 16 and
  a ``kind`` that is neither ``CTI_JUMP`` nor ``CTI_CALL`` (predecode would
  raise an early redirect for that jump). The block ends at the copy's end

Any other block misses and goes through predecode, which raises its early
redirect where one is due and corrects the slot. This covers an empty range
(a taken end before the block's first instruction, as after a straddle), a
taken end on an instruction that is no transfer or on a transfer that the
line does not record, and a taken end past the copy's lines that are left.
Transfers of one window have distinct offsets, because a cracked
instruction is never a transfer and a fused pair is one micro-op. A copy
therefore holds one transfer at an offset, and at most one slot of one way
holds the end. A block that is not looked up at all (below) also counts as
a miss.
``perf_uopc_hit`` or ``perf_uopc_miss`` pulses once for every block taken
from the FTQ, in the cycle it is taken.

The leading lines of a copy serve the ends they hold by themselves, so a
copy that has lost its last line (bypassed, chosen as a victim, or removed
with the eviction of a spilled next line) still serves every taken end in
the lines before it.

The predicted target of a direct transfer is not compared with the
instruction. A hit on a block whose BTB target is wrong delivers the BTB
target in ``pred_target``, and the back end corrects it as a mispredict,
where predecode would have raised an early redirect.

The data macros of every way are read in the cycle of the decision, at the
set that the look-ahead holds, in every cycle in which the look-ahead may
hold a block. Their address and enable are loaded into flops in the cycle
before, from the look-ahead's next set. A way whose macro the line write of
the cycle takes is not read (see Fill). A hit uses the matching lines that
hold a micro-op up to the end and sets their ``rrpv`` to 0. A hit that
needs a line in the way being written, in any set, waits one cycle. The
look-ahead takes the write at that edge, so the block is then decided on
the new contents. The micro-ops of a hit are read in u0 and
sit in the
writer's staging buffer at the end of u1, with these fields rebuilt: ``pc``
from the key's window and the stored halfword position, ``ftq_idx`` from
the FTQ record, ``eob`` on the micro-op at the predicted end, and
``pred_taken`` and ``pred_target`` (the FTQ target) on that micro-op of a
block predicted taken. Every other micro-op has both clear, and micro-ops of
the copy past the end, or before the entry micro-op, are not delivered.

Entry at a later start
~~~~~~~~~~~~~~~~~~~~~~

The window copy of a block is the copy of its window's first halfword, the
key with bits 4 to 1 clear, in the same set. A block whose key lies at
halfword h of its window (key bits 4 to 1, skip included, h not 0) and that
has no matching line of its own, neither an own line nor a shared one, is
looked up in the window copy instead.

The ``starts`` field gives the entry points of a line. Bit p is set when an
own micro-op of the line sits at halfword p and begins its instruction
(``inst_count`` not 0), and no own micro-op before it in the line is the
second micro-op of a cracked instruction. The micro-op at p is then in slot
s, the number of ``starts`` bits below p. A fused pair can be entered at its
first instruction only, and the shared slots of a line are never entry
points.

The own line of the window copy whose ``starts`` bit h is set is the entry
line. Its micro-op at h is the entry micro-op, with block index e, the
line's ``base`` plus s. Without an entry line the block misses. With one,
the hit rule above is applied to the lines of the window copy, with these
changes:

- a taken end hits only when the FTQ ``end_offset`` is h or more, so it is
  never before the entry micro-op
- the block delivers copy micro-ops e to the end, so its count is the end
  index plus 1 minus e
- its micro-ops are read from the entry line, from slot s on, and from the
  lines of the copy after it

Completeness is unchanged, so every line of the window copy up to the end
must be present, including those before the entry line. So are the end
rules of the copy: a block that is not predicted taken needs the copy's last
line at the window end. A hit sets ``rrpv`` to 0 on every line of the window
copy up to the end. A block that has a line of its own never enters the
window copy, even when its own copy misses. A block inside a copy that
starts at another halfword (a skip copy at halfword 1, or the copy of a
restart) needs a copy of its own, and so does a block whose window copy
holds it only in the shared slots of another block's line.

Skip and carry
~~~~~~~~~~~~~~

Whether a block begins with a skip depends on the block before it in fetch
order (the previous block). The key is formed as follows.

- After ``rec_ifu_kill``, or for a block whose previous block was predicted
  taken, there is no skip.
- The first block after an early redirect is not looked up. It goes to the
  decoders, because predecode may hold a carried half instruction for it.
- When the previous block hit, the block skips if the previous block was
  predicted not taken and its last line has ``end`` 16.
- When the previous block missed and was predicted not taken, the block is
  looked up without a skip. If that lookup hits, the block waits in u0
  until predecode reports the straddle state it leaves after the previous
  block (``pd_uopc_*``), and uses the report in the cycle it arrives. With
  no straddle the hit stands. With a skip or a carry state the block misses
  and goes to the decoders, where predecode applies that state itself. A
  lookup that misses does not wait.
- When that missed block starts in halfword 13, 14 or 15 of the upper half
  of a line, the block after it does not wait. Without the report in the
  cycle it is presented, it misses. The first instruction of such a block
  can need the next window, as a straddling instruction or as a fusion head
  whose tail is carried, and a wait would put the next window's f0 one cycle
  later. On a restart that cycle is the last one of the 12-cycle budget.

Predecode therefore never holds a skip or carry state when a hit block
passes it by. A block that misses after a hit whose last instruction runs
into its window is passed to the I-cache with its start PC moved 2 bytes in,
so predecode starts at the second halfword without any state of its own.

Fill
~~~~

The fill buffer takes the micro-ops that the writer hands to the queue from
the decoder path, in order, collects them into blocks and offers every
block that ends to the line queue, one block a cycle:

- the first block to end in a writer cycle is offered in that cycle
- blocks that start and end behind it in the same cycle (up to seven, of at
  most seven micro-ops each) wait in the held lanes, and the first of them
  is offered in each later cycle whose lanes end no block
- a writer cycle that ends a block while held blocks are left gives them
  up, and they are not filled. The held lanes then take that cycle's own
  blocks behind its first

Blocks therefore reach the queue in FTQ order, and the held lanes never
need more than one writer cycle's worth of micro-ops. The fill buffer
cannot stall the writer, so a block that is still held at the next end is
the one that gives way. A kill empties the held lanes together with the
fill buffer and the queue. An offered block is filled when all of these
hold in the cycle it is offered:

- the I-cache lines its bytes were read from have not been evicted since
  (see Way links)
- none of its micro-ops is an exception micro-op
- it has 1 to 16 micro-ops
- its key bits 63 to 48 equal bit 47

The key of a filled block is the ``pc`` of its first micro-op, its end is
the ``offset`` of its last micro-op, and ``priv`` is ``csr_priv``.
Complete blocks wait in a queue of two blocks, and their lines are written
in order, one a cycle. A block that finds the queue full when it is offered
is not filled, and it is not offered again. A held block reads its way
links, fill permission and eviction check in its offer cycle. Those can
only have been withdrawn since its end, by an eviction or by the FTQ
taking its entry or the entry before it again, so the later check is never
weaker.

A start has one visible copy at most. Before the first line of a queued
block (the head) is written, its end is looked up in its set under the hit
rule, with the head's ``priv`` for ``csr_priv``:

- when the start's copy serves that end, the block is already covered. The
  head leaves the queue without writing a line, like a bypass that does
  not age the set. Entry into the window copy is not checked here, so a
  block that it would serve is written when its start has no copy, and its
  own copy then takes its lookups
- when a line of the start is in the set but does not serve the end (a
  shorter copy, or one that lost a line), the head replaces that copy. Its
  lines before the last are written with ``hidden`` set, and its last line
  clears ``hidden`` of those lines, clears ``valid`` of every other own
  line of the start and clears ``cont`` of every line that holds the
  start's head, all in one write. A lookup therefore sees the old copy up
  to that edge and the new one after it, never both
- otherwise its lines are written visible, one a cycle

The older copy is removed at the new copy's last line and not before, so
when the new copy loses a line to a bypass, a kill or an eviction before
its last line, the older copy stays and keeps serving its ends. Its hidden
lines are then left behind and count as invalid for replacement. The check
at the first line compares every way of the set, because a copy can be
written, lose a line or be removed between the lookup that missed and the
fill, so a mask taken at lookup time would be stale.

A block is queued at the clock edge of the cycle in which it is offered, if
the queue then holds fewer than two blocks or its head decides its last line
in that cycle. A last line that
may be shared waits as Line sharing says.

Line write
~~~~~~~~~~

A line goes through three stages, each of which starts at flops.

- Row read. In every cycle in which the queue holds a block, the tag row of
  one set is read and registered with its set number: the tags, ``valid``,
  way links and ``rrpv`` of the 8 ways and the set's bypass bit. The set is
  that of the second queued block when the head decides its last line in
  that cycle, and the head's set otherwise.
- Decision. The head is decided only in a cycle in which the registered row
  is of its set and no eviction report names its set or the set after it.
  A block queued into an empty queue is therefore decided from its second
  cycle in the queue, and a block behind the head's last line from its
  first. The decision applies every rule of this section and of
  Replacement, Line sharing and Way links to the head: the check against
  the start's copy, hidden lines, the victim, the lines to clear and show,
  and a bypass. The queue moves on at the edge of the decision, one line a
  cycle as before.
- Write. The tags, ``valid``, links, ``rrpv`` and the bypass bit of the set
  change at the edge of the cycle after the decision, and the data macro of
  the victim way is written in that cycle, all from the registers of this
  stage.

The registered row is corrected at its edge, and again in the decision
cycle, so that the decision sees the set exactly as the edge that ends the
decision cycle leaves it, apart from its own line:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - change of the set
     - where it is applied
   * - line write or bypass
     - at the row's edge, for the write of the row read cycle, and in the
       decision cycle, for the write in flight
   * - eviction
     - at the row's edge. The decision waits out an eviction of its own
       cycle, so the report stays off its path
   * - I-cache buffer write
     - at the row's edge (pending links move to the way)
   * - invalidating flush
     - at the row's edge. A flush in the decision cycle empties the queue
   * - hit
     - in the decision cycle, for the hit of the row read cycle. A hit of
       the decision cycle reads ways that the look-ahead holds, which the
       victim rule passes over, so its ``rrpv`` cannot change the decision

A lookup in the write cycle sees the set as it was before the write. It can
still hit a line that the write clears, because that line holds the same
start and privilege, and its own links keep its bytes in the I-cache. It
never reads the victim's old line, because its macro is being written (see
Lookup and hit rule).

The written line is valid after the write only if no eviction in the write
cycle names its links and no invalidating flush comes in that cycle. The
macro is written in either case, so the victim's old line is removed as
well. An eviction of its links in the decision cycle or earlier stops the
head before it decides a line (see Way links). The decision takes the line
in flight as valid, because an eviction that could remove it names the set
of the decision or the set after it, and the decision then waits.

In a cycle with ``rec_ifu_kill`` or an invalidating flush no line is
decided and the queue is emptied. A line decided in the cycle before is
still written, because its macro enables are already in flops. It holds a
correct decode of bytes that are still in the I-cache.

Replacement
~~~~~~~~~~~

Each line has a 2-bit re-reference value (``rrpv``) and each set a bypass
bit. The victim of a line is chosen in its decision cycle among the ways of
its set whose number the held look-ahead does not match in that cycle, for
either key or the window copy, whatever set it holds. Those lines are the
likely next hits. The victim is

1. the lowest-numbered way that is invalid or hidden and not written for the
   head block, if any
2. for a head that replaces an older copy, a line of that copy, the one
   with base 9 to 15 first, then 1 to 8, then 0, so the older copy keeps its
   leading lines as long as it can
3. otherwise the lowest-numbered way with ``rrpv`` 3

A written line gets ``rrpv`` 1, and a hit sets its ways to 0. A line
written earlier for the head block is never chosen.

When no way qualifies, the line and the rest of its block are not written
(a bypass). The head leaves the queue at the clock edge of the decision,
which counts as deciding its last line for the queue rule in Fill, and the
set ages at the edge of the write stage. A bypass
removes no older copy. Visible lines written before a bypass keep serving
the ends they hold.

Each bypass toggles the bypass bit of its set. A bypass that finds the bit
set also raises the ``rrpv`` of every way of the set by one, up to 3, at
the edge of its write stage. A hit in that cycle sets its ways to 0 after
the raise. The bypass bit is
cleared only by reset. A loop larger than a set therefore keeps the blocks
that hit and bypasses the others, and lines that stop hitting age out
after a few bypasses.

Invalidation and inclusion
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - event
     - action, at the clock edge of its cycle
   * - I-cache eviction of set s, way w
     - ``valid`` cleared for every line of set s linked to way w and for
       every spilling line of set s minus 1 whose next window is linked to
       way w. Blocks linked to (s, w) are not filled, whether they wait in
       the line queue or are still on their way to the fill buffer. A line
       in its write stage that is linked to (s, w) is written invalid
   * - fence.i, sfence.vma, satp write
     - ``valid`` cleared for every line, fill buffer and queue emptied, a
       line in its write stage written invalid
   * - any ``rec_ifu_kill``
     - fill buffer and queue emptied, lookup pipeline and look-ahead
       cleared. A line in its write stage is written
   * - early redirect applied
     - lookup pipeline and look-ahead cleared, staged hit blocks younger
       than the redirecting block dropped

A lookup in the cycle of an invalidation does not hit the lines it clears.
The I-cache chooses its victim a cycle before it writes the new line, and
reports the eviction from registers in the write cycle, in which the old
bytes are still in place (Fetch, I-cache and ITLB). The report is applied in
its own cycle to the lookup, the look-ahead, the row and decision of the
line write, and the line in its write stage, so no micro-op is delivered or
written from a line whose bytes the I-cache has given up.

Way links
~~~~~~~~~

Every line records where the I-cache holds its bytes, so an eviction
removes the lines built from that way and no others. The set needs no
record, because a line sits in the set of its key.

The I-cache reports a link for every block it reads in f1
(``icache_uopc_link_*``), with the FTQ entry, the set and either the hit
way or, when the bytes come from a fill or prefetch buffer, the buffer
with ``pending`` set. A block that reads the next window in an extra
access (a block that ends at offset 16, or a taken block that ends at 15
and hits on the next line, in the upper half of a line) gets a second
report for that window. When the I-cache writes a buffer
into a way (``icache_uopc_write_*``), every pending link to that buffer
moves to the way in the same cycle, in the lines, the line queue, the
registered row and write stage of the line write, and the records of the
FTQ entries. A line decided in that cycle hands the moved link to its write
stage. A buffer is never reused before its line is
written, so a pending link always names the right line.

The link records are kept by FTQ entry and travel with the block into the
line queue and the line. A block may be filled only under these rules:

- The report of its own line arrived after it was taken, and no eviction
  of a linked way came since. Taking a block clears the permission of its
  entry and of the entry after it. A report, of the own line or of the next
  window, that names a way the I-cache evicts in the same cycle clears the
  permission. f1 can hit the old line of a way in the cycle in which the
  I-cache replaces it, because the victim is chosen a cycle before.
- A block whose last instruction spills into the next line needs a link
  for that line. It takes its own extra access, or, when it is not taken,
  the link of the next FTQ entry, which read that line to complete the
  instruction. The next entry must hold a permission and its set must be
  the set after the block. Otherwise the block is not filled.

A queued block whose link an eviction names is marked, and it leaves the
queue without writing when it reaches the head, like a bypass without
ageing. It never shares a line. An owner shares its last line only with a
block whose own-line link is equal to its own.

Line sharing
~~~~~~~~~~~~

The last, partly filled line of a block may continue with the head of the
next sequential block, so RVC code with about 11 micro-ops a window does not
leave five slots empty in every second line. The owner must start in the
lower half of its I-cache line, end at 15 or 16 without a taken transfer,
and have a partly filled last line. The next block must be its sequential
successor in the upper half of the same I-cache line (key bits 47 to 6
equal, bit 5 set, bits 4 to 1 equal to 1 when the owner ends at 16 and 0
otherwise), have the same ``priv``, end at 15 or 16 whether predicted taken
or not, and not end inside the shared line.

When the owner's last line is at the head of the fill queue, it waits for
one of the following events and is written in the cycle after it, or later
if the head is still busy with an earlier line:

- the next block is queued. The line is written shared when that block
  qualifies. The line's ``cont`` is then set, its slots from ``count`` on
  hold the next block's first 8 minus ``count`` micro-ops, and the next
  block's own lines start at that index (``base``). Otherwise the line is
  written alone.
- the block after the owner in fetch order is taken as a hit. This is
  recorded per FTQ entry in the cycle the hit is taken, and the record of
  an entry is cleared when the entry is taken again. The line is written
  alone.
- a block is offered without being queued, or held blocks are given up,
  after the owner was queued or in the cycle it is queued. The line is
  written alone.

The last two events hold for the owner from then on, so its line is
written alone even if a qualifying block is queued later.

The shared line write also removes every older line of the next block's
start and every other line that holds its head, so the next block's own
lines are written visible and remove nothing. The next block is not checked
for cover, and its older copy goes at the shared write rather than at its
own last line. When the shared line is bypassed, the next block is written
as if the owner had been written alone. Its lines start at micro-op 0, and
it goes through the check of Fill. A shared line never spills, because the
owner starts in the lower half.

Miss causes
~~~~~~~~~~~

The harness names a cause for every block that misses, from an observer
bound into ``clw_uopc`` that tracks the copy of each start (privilege, set
and key) through its writes, bypasses and removals. It prints the counts on
the line ``micro-op cache miss causes``, and ``+uopc_miss_trace`` prints
every miss, line write, bypass and block end.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - cause
     - the block, or the copy of its start
   * - cold
     - the start was never looked up or written before
   * - no copy for this end
     - the start's copy is in place as last written but does not hold the
       end (a shorter copy, or a taken end it does not record)
   * - not filled
     - the start was looked up and missed before, and never written or
       bypassed
   * - set full and bypassed
     - the last write of the start's copy was bypassed
   * - replaced
     - a line of the copy was the victim of another block's line
   * - removed by eviction or flush
     - an eviction or an invalidating flush cleared a line of the copy
   * - forced after an early redirect
     - the first block after an early redirect, which is not looked up
   * - waiting on predecode
     - the lookup would hit, but the predecode report gives a skip or a
       carry, or the block after a late start (Skip and carry) missed
       without the report
   * - other
     - a key out of range

Figures are per lookup, as the harness prints them, from runs
``uop3k_uopc_hit_rate`` and ``sort_uopc_hit_rate`` of the harness alone.
Before is the design with one copy per end class, after is the design
described above.

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 16 16

   * - figure
     - ``uop3k`` before
     - ``uop3k`` after
     - ``sort`` before
     - ``sort`` after
   * - lookups
     - 8,716
     - 8,715
     - 22,029
     - 21,093
   * - hit rate
     - 86.50%
     - 86.51%
     - 86.00%
     - 93.13%
   * - cold
     - 291
     - 291
     - not recorded
     - 64
   * - no copy for this end
     - 0
     - 0
     - not recorded
     - 272
   * - not filled
     - 432
     - 432
     - not recorded
     - 375
   * - set full and bypassed
     - 379
     - 379
     - not recorded
     - 622
   * - replaced
     - 1
     - 0
     - not recorded
     - 54
   * - forced after an early redirect
     - 72
     - 72
     - not recorded
     - 16
   * - waiting on predecode
     - 2
     - 2
     - not recorded
     - 47

The ``sort`` breakdown before this change was last printed at 86.36%
(21,756 lookups, 1,608 bypasses, 706 replacements, 429 not filled, 26 with
no copy for the end). Its 86.00% run gave the rate only. A first version of
this design, which did not take the older copy's lines as victims, measured
83.16% on ``uop3k`` (603 bypasses) and 92.54% on ``sort``.

In ``uop3k`` the first pass over the kernel costs 763 of the 1,176 misses,
as before. From the second pass on, nine sets (0 to 8) each miss one
bypassed window a pass (261 misses over 29 passes), which is what a set
that needs nine lines for eight ways leaves with the kernel's order. In
sets 2, 4, 6 and 8 a second window misses every pass as well (116 misses),
and its fill is bypassed too. One of these 13 windows, the block at
``0x8000_4220`` in set 8, ends at offset 3 in the same writer cycle as the
block before it, which ends at 15. Until the fill buffer offered every
block that ends, it was never queued after the first pass, and the harness
counted its misses as bypassed from that first bypass. It is now queued
every pass and bypassed, so these misses come from set capacity and not
from the fill buffer. Replacement therefore stands at its floor on this
kernel, and the first pass and that floor leave at most 86.9% as the
harness counts it.

In ``sort`` set 1, which holds the partition loops at ``0x8000_2040`` to
``0x8000_207f``, gave 780 of the 1,450 misses of the design without entry
at a later start. The starts at window halfwords 2, 8 and 14 of the lower
half and 6 and 12 of the upper half gave about 330 of them, because each
kept a copy of its own. The 272 misses with no copy for the end were mostly
not-taken lookups at ``0x8000_2040``, ``0x8000_2044``, ``0x8000_2060`` and
``0x8000_21e0`` whose start held a copy filled at a taken end, and whose
longer fill was bypassed in the same set.

The table is of the design before the look-ahead stage. With it, ``uop3k``
is unchanged and ``sort`` gives 92.09% per lookup, with 738 misses of a
bypassed copy and 119 of a replaced one, because a line write also passes
over the ways that the look-ahead holds while the head block waits.

With entry at a later start (``uop3k_uopc_hit_rate`` and
``sort_uopc_hit_rate`` of the harness alone), ``uop3k`` is unchanged and
``sort`` rises as follows. Those later starts now take the window copy once
their own copy is lost, and are not filled again, so set 1 keeps fewer
copies. The last column adds the late-start rule (Skip and carry), as
measured in a ``make test`` of the merged design. Misses that wait on
predecode fell and bypassed fills rose. Why the bypasses rose was not
traced.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - ``sort`` figure
     - without entry
     - with entry
     - with entry and the late-start rule
   * - retired micro-ops from the cache
     - 94.00%
     - 97.99%
     - 97.09%
   * - hit rate per lookup
     - 92.09% of 21,212
     - 95.91% of 20,480
     - 95.30% of 20,683
   * - cold
     - 63
     - 57
     - 59
   * - no copy for this end
     - 311
     - 142
     - 168
   * - not filled
     - 380
     - 363
     - 394
   * - set full and bypassed
     - 738
     - 197
     - 303
   * - replaced
     - 119
     - 18
     - 28
   * - forced after an early redirect
     - 16
     - 17
     - 17
   * - waiting on predecode
     - 51
     - 43
     - 4

With every transfer of a line recorded and every block end offered to the
line queue (Line fields, Fill), the runs of the harness alone give the
figures below. Before is the design with two transfer records a line and
the first block end of a writer cycle offered. A build with the transfer
records alone gave the same figures in all three runs, so the gain comes
from the records. In ``sort`` the copies of starts whose blocks end at
different transfers stop replacing each other, which also ends most of the
bypasses in set 1. ``uopc_three_transfers`` passes, with none of its
window's 8,228 micro-ops from the decoders after warm-up, against 4,223
before.

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 16 16

   * - figure
     - ``uop3k`` before
     - ``uop3k`` after
     - ``sort`` before
     - ``sort`` after
   * - retired micro-ops from the cache
     - 92.25%
     - 92.25%
     - 97.09%
     - 99.47%
   * - hit rate per lookup
     - 86.51% of 8,715
     - 86.51% of 8,715
     - 95.30% of 20,683
     - 97.43% of 20,240
   * - cold
     - 292
     - 292
     - 59
     - 57
   * - no copy for this end
     - 0
     - 0
     - 168
     - 55
   * - not filled
     - 433
     - 433
     - 394
     - 386
   * - set full and bypassed
     - 379
     - 379
     - 303
     - 2
   * - replaced
     - 0
     - 0
     - 28
     - 0
   * - forced after an early redirect
     - 72
     - 72
     - 17
     - 18
   * - waiting on predecode
     - 0
     - 0
     - 4
     - 3

The staged line write (Line write) was measured on the design before the
per-slot transfer records. There ``uop3k`` is unchanged at 92.25%
of retired micro-ops and 86.48% per lookup (cold 292, not filled 436, set
full and bypassed 379, forced after an early redirect 72). ``sort`` gives
96.24% of retired micro-ops and 94.24% of 20,864 lookups (cold 62, no copy
for this end 155, not filled 450, set full and bypassed 453, replaced 35,
forced 16, waiting on predecode 30), against 97.09% and 95.30% in the before
column above. A copy of the RTL without the I-cache's hold of line writes
after a redirect (Fetch, I-cache and ITLB) gave 97.43% and 95.56% of 20,724
lookups (set full and bypassed 263, waiting on predecode 7), so the staged
write itself costs ``sort`` nothing and the hold costs it about 1.2 points.
How the hold raises the bypassed fills was not traced.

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
