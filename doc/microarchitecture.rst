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
     - ``clw_ftq_alloc_pair_t``
     - predictor
     - ``clw_ftq``
     - allocate the entries at the allocation pointer, with the history
       checkpoint rows before the blocks
   * - ``ftq_bp_alloc_idx``
     - ``clw_ftq_idx_t``
     - ``clw_ftq``
     - predictor
     - index the s0 block receives
   * - ``ftq_bp_room``
     - ``clw_block_count_t``
     - ``clw_ftq``
     - predictor
     - entries s0 may take, 0 when none is free and s0 holds
   * - ``bp_ftq_pred_s2``
     - ``clw_ftq_pred_t [2]``
     - predictor
     - ``clw_ftq``
     - final prediction of the s2 blocks, and the drop of younger entries on
       an override
   * - ``bp_ras_op_s2``
     - ``clw_ras_op_t [2]``
     - predictor
     - ``clw_ras``
     - push or pop of the older and the younger s2 block
   * - ``bp_ras_assumed_s2``
     - ``clw_assumed_end_t``
     - predictor
     - ``clw_ras``
     - the older s2 block as its s0 assumed it
   * - ``ras_bp_top``
     - ``clw_pc_t [2]``
     - ``clw_ras``
     - predictor
     - speculative top, including the ops of the previous cycle, and for
       the younger block after the older's assumed op
   * - ``ftq_bp_update_valid``, ``ftq_bp_update``, ``bp_ftq_update_take``
     - ``clw_bp_update_t [2]``
     - ``clw_ftq``
     - predictor
     - up to two committed blocks, in order, for training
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
     - the applied redirect, one cycle after the request. The cycle after
       every kill carries one with a flush or mispredict source, and no
       other cycle does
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
budget is 12 cycles through the decoders with an I-cache hit, which means
that every line the restart block needs, with the next line when its last
instruction runs into it, is in the I-cache array and its pages are in the
ITLB. A line still in a fill or prefetch buffer counts as a miss.

A restart onto a 32-bit instruction at position 15 needs the first halfword
of the next window as well. In the lower half of a line the I-cache delivers
it with the window, so the restart keeps the timing above. In the upper half
the restart block takes an extra access to the next line in c6, whether it
is predicted taken or not, and uses it when that line hits (Fetch, I-cache
and ITLB, Next halfword). Predecode works in c8 and the first micro-op
shows at rename in c12. The I-cache does not know where instructions
start, so every restart block in the upper half that ends at 15 is
delivered with its extra access and takes c12, even when its last
instruction is complete. The halfword does not wait for the next block,
because an s2 override of the restart block in c4 moves that block's f0
from c6 to c8. An override of the block after the restart block delays
only the blocks behind it. A restart into the middle of a window whose BTB
entry is missing keeps an unconditional micro-BTB block (Prediction, Block
formation), so a right one costs no override.

``restart_override`` enters 32-bit branches at 0x8000_503e and 0x8000_a27e
by ``mret`` to M-mode and to U-mode, where the micro-BTB still holds the
taken block of the pass before and the main predictor overrides it with a
fall-through that ends at 15. Its results are given in Verification,
Results.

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
the lower half of a line, and with a taken block or a restart block that
ends at 15 in the upper half from an extra access to the next line when
that line hits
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
the cache path and the decoder path in FTQ order into ``clw_uopq``, and
after an exception micro-op it writes nothing from either path until
``rec_ifu_kill`` (see Micro-op cache unit, Queue writer). Fills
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
lines. The window copy, the copy at halfword 0 of a window or, in a window
that has none, the copy at halfword 1, also serves blocks that start at a
later instruction inside it and have no copy of their own (see Entry at a
later start).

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
two window keys (the start PC with bits 4 to 1 clear, and the same with
bit 1 set), chooses the window copy from their matches, and registers, for
each of the two keys, whether the block enters the window copy and its
entry line (see Entry at a later start). All four keys share a set.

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
it matches one of the four keys, together with the lines that it shows,
and its fields and way links replace those of the victim. A line that an
eviction or flush of its write cycle removes does not join, but the lines
that it shows still do, as they do in the tags. The choice of
the window copy and the entry of each key are formed again from the
corrected matches and fields at every edge. A held block therefore moves
to the copy at halfword 0 at the edge that makes a first line of that copy
visible, and back to the copy at halfword 1 at the edge that removes the
last one. The registered matches equal a read of the set in the next
cycle.

The window copy and the entry line are chosen twice, once from the row
read in the cycle and once from the held matches, and the load select
picks one of the two in front of the flops. That select depends on the
take of the head block, which comes at the end of the hit rule, so the
choice adds no logic behind it. The entry slot and the entry index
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

A window can hold two copies that later starts enter, both in the set of
its keys: the copy at halfword 0 (the key with bits 4 to 1 clear) and the
copy at halfword 1 (the same key with bit 1 set). The copy at halfword 1
is mostly the skip copy of a window whose first halfword is the tail of a
32-bit instruction from the window before. Such a window is entered at
halfword 1 on the sequential path, so it has no copy at halfword 0.

The window copy of a block is the copy at halfword 0 when any line of that
copy matches, own or shared, and the copy at halfword 1 otherwise. A block
whose key lies at halfword h of its window (key bits 4 to 1, skip
included, h not 0) and that has no matching line of its own, neither an
own line nor a shared one, is looked up in the window copy instead. For h
equal to 1 that can only be the copy at halfword 0, because the copy at
halfword 1 is the block's own. The lines of the two copies are never
counted together, because they can begin their instructions at different
halfwords, and a prefix check over both would add up micro-ops of two
decodes. Either copy can serve an entry, because decoding from an
instruction start onward gives the same micro-ops whichever copy holds
them.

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
window copy, even when its own copy misses. The last line of a whole window
copy removes such lines (see Fill). A block inside a copy that the window
copy is not (the copy of a restart, or the copy at halfword 1 while the
window has one at halfword 0) needs a copy of its own, and so does a block
whose window copy holds it only in the shared slots of another block's
line.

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
block that ends to the line queue, one block a cycle. The writer's lanes
(``wr_uopc_fill_valid`` and ``wr_uopc_fill_uop``) are registered at the
input of the fill buffer, and the buffer collects the lanes of the cycle
before. The writer's lane assignment depends on the kill, and without the
register the kill from the resolve port ran through the writer, the
collector, the line queue and the way links into the queue's head in one
cycle, which does not close at 2.6 ns. A kill in the writer cycle clears the
registered valid bits, and a kill in the next cycle drops the registered
lanes with the block being collected. That second kill is applied only at
the flops of the fill buffer and not to the lanes themselves, because the
kill arrives from the resolve port late in the cycle and the collector's
logic is long. A block may therefore be offered in a kill cycle, and it is
queued like any other (see Line write). A writer cycle below is the cycle
in which its lanes leave the register:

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
the one that gives way. A kill empties the registered lanes, the held lanes
and the block being collected, and the line queue keeps its blocks (see
Line write). The held lanes take the kill a cycle late, from the flush or
mispredict redirect that the recovery registers for it
(``rec_ifu_redirect`` with a source other than an early redirect), and read
as empty in that cycle. Their flops then load only that registered redirect
and not the kill, whose net starts the hit stage's path into the writer. An
offered block is filled when all of these hold in the cycle it is offered:

- the I-cache lines its bytes were read from have not been evicted since
  (see Way links)
- none of its micro-ops is an exception micro-op
- it has 1 to 16 micro-ops
- its key bits 63 to 48 equal bit 47
- no flush comes in that cycle, because ``csr_priv`` may change in the
  cycle of a flush

The key of a filled block is the ``pc`` of its first micro-op, its end is
the ``offset`` of its last micro-op, and ``priv`` is ``csr_priv`` in the
offer cycle. That is the privilege the block was fetched under, because
``csr_priv`` changes only in the cycle of a flush, which empties the fill
buffer and queues nothing. Complete blocks wait in a queue of two blocks, and their lines are written
in order, one a cycle. A block that finds the queue full when it is offered
is not filled, and it is not offered again. Every block, held or
not, reads its way links, fill permission and eviction check in its offer
cycle, which is at least a cycle after the writer wrote its last micro-op.
Those can only have been withdrawn since then, by an eviction, by the FTQ
taking its entry or the entry before it again, or by a kill or redirect
before the entry after it is taken again (see Way links), so the later
check is never weaker.

A start has one visible copy at most. Before the first line of a queued
block (the head) is written, its end is looked up in its set under the hit
rule, with the head's ``priv`` for ``csr_priv``:

- when the start's copy serves that end, the block is already covered. The
  head leaves the queue without writing a line, like a bypass that does
  not age the set. Entry into the window copy is not checked here, so a
  block that it would serve is written when its start has no copy, and its
  own copy then takes its lookups until a whole window copy is written
  (below)
- when a line of the start is in the set but does not serve the end (a
  shorter copy, or one that lost a line), the head replaces that copy. Its
  lines before the last are written with ``hidden`` set, and its last line
  clears ``hidden`` of those lines, clears ``valid`` of every other own
  line of the start and clears ``cont`` of every line that holds the
  start's head, all in one write. A lookup therefore sees the old copy up
  to that edge and the new one after it, never both
- otherwise its lines are written visible, one a cycle

The older copy is removed at the new copy's last line and not before, so
when the new copy loses a line to a bypass or an eviction before its last
line, the older copy stays and keeps serving its ends. Its hidden
lines are then left behind and count as invalid for replacement. The check
at the first line compares every way of the set, because a copy can be
written, lose a line or be removed between the lookup that missed and the
fill, so a mask taken at lookup time would be stale.

A whole window copy is a block that runs to the window end (``end`` 15 or
16) without a taken end and starts at halfword 0 of its window, or at
halfword 1 when no line of the window's copy at halfword 0 with the same
``priv`` matches in the row of its last line's decision. That row does not
yet hold the line's own write, so a line of the copy at halfword 0 that the
write takes as its victim still counts. The last line of a whole window
copy also clears, in the same write, every own line with the same
``priv`` of a start of the window past its own at which the copy can be
entered.
The entry points counted are the halfwords at which the block's own
micro-ops begin an instruction, up to the second micro-op of its first
crack, so each of them is set in the ``starts`` of one of the copy's lines.
Those starts were filled while the window had no window copy, often on
a pass that took a branch into the window. After the write their blocks
enter the window copy, which holds every end they can have, so their own
lines would only take ways of the set. A line cleared this way that holds
the head of the next block in its shared slots takes that head with it,
and the next block misses once. Any line of the copy may take such a line
as its victim (see Replacement).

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

In a cycle with an invalidating flush no line is decided and the queue is
emptied. A line decided in the cycle before is still written, because its
macro enables are already in flops. It holds a correct decode of bytes that
are still in the I-cache.

A kill (``rec_ifu_kill``) leaves the queue and its decisions alone, and the
block offered in its cycle is queued unless a flush comes with it. The
blocks of a mispredicted branch and of those before it reach the queue only
a few cycles ahead of its resolution, so emptying the queue would drop them
on every pass while the branch mispredicts. Keeping them is safe, whether
they were on the correct path or not:

- a queued block holds its own copy of its links, and an eviction of them
  marks it, so it never writes bytes that the I-cache has given up
- its ``priv`` was taken when it was queued, before any flush that changes
  ``csr_priv``
- its fill permission and successor link were read when it was offered, in
  the kill cycle at the latest, before the FTQ can take any of its entries
  again

The kill releases every queued block from the wait of Line sharing, because
the block that a waiting last line expects may never come. The release
takes effect in the cycle after the kill, from the same registered redirect
as the held lanes' clear, and covers a block queued in the kill cycle as
well. The held lanes are not kept. Their blocks would be offered after the
kill and read their per-entry records then, when the FTQ may already have
taken their entries again.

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
3. for a whole window copy, the lowest-numbered line that its last line
   removes as the own line of a later start (see Fill)
4. otherwise the lowest-numbered way with ``rrpv`` 3
5. for the last line of a head whose earlier line was written hidden, the
   lowest-numbered way with ``rrpv`` 1 or 2

A written line gets ``rrpv`` 1, and a hit sets its ways to 0. A line
written earlier for the head block is never chosen.

Rule 3 breaks a circle in full sets. The lines of later starts hit on
every pass while their window has no copy, so their ``rrpv`` never
reaches 3. Without the rule the window copy is bypassed on every pass and
the lines that it would remove stay. Rule 5 is reached mostly by a head
that replaces a copy of one line. Its first line takes that line, and a
bypass of its last line would leave the start with no visible copy and a
hidden line that nothing shows. The way given up instead has not hit
since it was written or last aged.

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
     - fill buffer emptied, queued blocks kept and released from the wait
       of Line sharing, lookup pipeline and look-ahead cleared. A line in
       its write stage is written. The held lanes and the release take
       effect from the redirect of the next cycle, with the same outcome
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
access (a block that ends at offset 16, or a taken block or a restart
block that ends at 15 and finds the next line in the cache, in the upper
half of a line) gets a second report for that window. A restart block that
is not taken also reports a next line that it finds in a complete buffer.
When the I-cache writes a buffer into a way (``icache_uopc_write_*``),
every pending link to that buffer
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
  for that line. It takes the link of its own extra access, or, when it
  is not taken and has none, the link of the next FTQ entry, which read
  that line to complete the instruction. The next entry must hold a
  permission, must have been taken straight after the block, with no kill
  or redirect between the two takes, and its set must be the set after the
  block. Otherwise the block is not filled. A redirect that keeps the block
  (an early redirect of its own, or a mispredict of its last branch)
  reallocates the next entry, and the new fetch of that entry can read
  another line of the same set, whose link would leave the line in place
  when the spilled bytes are evicted. A bit per FTQ entry, written when
  the entry after it is taken, records the straight take.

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
  after the owner was queued or in the cycle it is queued, or a kill
  comes. The line is written alone.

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

``uop3k_alternate`` alternates the ends of its blocks by pass. On the design
that emptied the line queue at a kill, entered only copies at halfword 0 and
gave later starts' lines no rank as victims, it gave 76.76% of retired
micro-ops from the cache (3,248 misses: cold 466, no copy for this end 328,
not filled 1,676, set full and bypassed 653, waiting on predecode 117). The
block of a branch that mispredicted was dropped from the line queue at the
kill on every pass while the predictor trained, about the first six passes,
and about 60 windows that begin with the tail of a straddling instruction
had only a copy at halfword 1, so the targets of branches into them kept
copies of their own and overfilled 13 sets. With the queue kept through a
kill, entry into the copy at halfword 1 and the victim ranks of
Replacement it gives 95.11% (1,199 misses: cold 321, no copy for this end
30, not filled 755, set full and bypassed 49, replaced 18, forced 4,
waiting on predecode 22), 1,039 of them in the first 2,500 of its 20,842
cycles, while the first two passes run cold through both sets of ends.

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

Two blocks a cycle
------------------

This section specifies two taken branches a cycle, the first item of the
later work. Only its two commits a cycle, the FTQ's allocation pair, s2
records and update pairs and the two s2 blocks of the return stack (Build
order, step 2), the two blocks a stage of the loop predictor (step 3), the
table copies and update pairs of the BTB and the indirect predictor (part of
step 5) and the two micro-BTB searches (step 6) are built, and the
predictor and fetch still take one block a cycle. The rest of this page
describes the design as built.

With one block a cycle, a loop whose taken blocks hold 5 micro-ops feeds
rename 5 micro-ops a cycle. The predictor therefore searches a pair of
blocks a cycle: block A at the PC register, and block B at A's predicted next
PC, whether A ends taken or falls through. Both get consecutive FTQ entries
in the cycle of the search. B's tables are read one cycle after A's, so B
runs one stage behind A. The FTQ commits and updates up to two blocks a
cycle, and the micro-op cache takes up to two blocks a cycle from the fetch
pointer and hands those that hit to a staging buffer of three blocks. The
I-cache and decoder path keeps one block a cycle. Everything downstream of
the FTQ still sees blocks in FTQ order.

The fixes of the Design review (Two taken branches a cycle, rows 28 to 48)
are all part of this specification. Where it departs from the plan, the
reason is given in Departures from the plan below.

Shared types
~~~~~~~~~~~~

Every port that carries two blocks is an array indexed by age, with the
older block at index 0. ``clw_pkg`` gains the following. The FTQ index
type, the redirect record (``clw_redirect_t``), the restart record
(``clw_bp_restart_t``), the micro-op format (``clw_uop_t`` and
``clw_uop_rec_t``) and the hit block record (``clw_uopc_block_t``) do not
change.

.. code-block:: systemverilog

   // TWO BLOCKS A CYCLE
   localparam int unsigned BLOCKS_PER_CYCLE = 2;  // index 0 is the older block

   typedef logic [1:0] clw_block_count_t;  // 0 to 2 blocks

   // 48 is even, so two consecutive entries, 47 and 0 included, never
   // share a parity bank.
   function automatic clw_ftq_idx_t clw_ftq_idx_next(input clw_ftq_idx_t idx);
     return (idx == clw_ftq_idx_t'(FTQ_ENTRIES - 1)) ? '0 : idx + 1'b1;
   endfunction

   typedef struct packed {
     logic valid;
     clw_ftq_idx_t ftq_idx;  // entry whose checkpoint row is written
     clw_hist_ckpt_t ckpt;  // history before the block
   } clw_ftq_ckpt_rec_t;

   typedef struct packed {
     clw_block_count_t count;  // entries taken at the allocation pointer, A's first
     clw_pc_t [BLOCKS_PER_CYCLE-1:0] start_pc;  // A and B of this search
     clw_ftq_ckpt_rec_t [BLOCKS_PER_CYCLE-1:0] ckpt;  // B of the last search, A of this one
   } clw_ftq_alloc_pair_t;

   // What an s2 block assumed in s0, for the younger block beside it
   typedef struct packed {
     logic valid;
     logic taken;
     clw_offset_t end_offset;
     clw_cti_kind_e kind;
     clw_pc_t ret_addr;  // window + 2 * (end_offset + 1)
   } clw_assumed_end_t;

``clw_ftq_alloc_pair_t`` replaces ``clw_ftq_alloc_t`` on the allocation
port, and ``clw_ftq_alloc_t`` leaves the package. Both start PCs of a search
are written in the search cycle, while B's checkpoint row is written one
cycle later from B's registers, so each checkpoint row carries its own entry
index (see FTQ). The other two-block ports use arrays of the existing
records: ``clw_ftq_pred_t``, ``clw_ras_op_t``, ``clw_bp_update_t``,
``clw_bp_commit_t``, ``clw_ftq_fetch_t``, ``clw_uopc_block_t`` and
``clw_loop_pred_t``.

Pair prediction
~~~~~~~~~~~~~~~

In the search cycle the micro-BTB is searched twice in series, at the PC
register for A and at A's next PC for B. B's next PC goes to the PC
register. Worked out from the unit figures (Build and test flow, Unit
figures), and not measured, the first search ends at about 827 ps and the
second at about 1,600 ps, while the BTB needs up to 1,521 ps from a start PC
to a macro address. B's table addresses therefore cannot be formed in the
search cycle. B's start, its history after A's assumed transfer and its
micro-BTB result (hit, end, kind, target and ``b[16:1]``) are registered at
the end of the search, and B's s0 is the next cycle, in which B's copy of
every table is read from those registers. B then takes the same paths
through s0, s1 and s2 that A takes.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - cycle
     - A of search n
     - B of search n
   * - t
     - s0, with the search, the read of table copy A, the allocation of
       both entries and the write of both start PCs
     - searched at A's next PC and registered
   * - t+1
     - s1
     - s0, with the read of table copy B and the write of B's checkpoint
       row
   * - t+2
     - s2, override of A
     - s1
   * - t+3
     - done
     - s2, override of B

In every cycle the blocks side by side in s0, s1 and s2 are B of one search
and A of the next, so B is always the older of the two. We call them the
older and the younger block of a stage. The pipeline registers of ``clw_bp``
and of every table unit hold both, and each stage works on them as the
present stage works on one block, with the chains below where the younger
needs the older's result.

An override at s2 redirects the PC register to the overriding block's final
next PC and drops every younger block:

- an override of A of search n, in cycle t+2, drops B of its own search in
  s1, both blocks of search n+1 (A in s1, B in s0) and search n+2, which is
  the search of the override cycle. It loses five blocks, two and a half
  searches
- an override of B of search n, in cycle t+3, also drops A of search n+1
  beside it in s2, so searches n+1 to n+3 are lost, six blocks or three
  searches
- when both override in one cycle, the older one wins

The FTQ moves the allocation pointer to the entry after the winning block,
and the younger block's s2 record is not written.

The PC register takes, in priority order, ``boot_pc`` before
``ifu_init_done``, ``rec_bp_restart.pc``, the s2 target of the winning
override, B's next PC when the search allocates two entries, A's next PC
(B's start) when it allocates one, and otherwise holds. A search allocates
under the present rules, and it allocates B as well when the FTQ has two
free entries.

Table copies
~~~~~~~~~~~~

Every predictor SRAM table is held twice. Copy A is read by the younger
block of s0 and copy B by the older, so each copy sees one prediction read a
cycle, as a table does today, and the bank rules within a copy stay as they
are. Counts follow the RAM wrapper rules (Build and test flow, RAM
wrappers).

.. list-table::
   :header-rows: 1
   :widths: 34 36 15 15

   * - table
     - RAMs of one copy
     - macros
     - added
   * - BTB
     - 8 of 512 x 130
     - 80
     - 80
   * - TAGE base table
     - 2 of 256 x 32
     - 2
     - 2
   * - TAGE tagged tables
     - 20 of 512 x 34
     - 40
     - 40
   * - corrector
     - 2 of 256 x 96, 7 of 256 x 24
     - 13
     - 13
   * - indirect tables
     - 8 of 256 x 59
     - 16
     - 16

The copies add 151 macros. Each copy has its own s0 index and hash logic,
whose cells are to be measured with ``make synth UNIT=clw_bp``.

Flop tables keep one array and get a second read port. The micro-BTB gets
it for the second search and the return stack for the younger block's top
(see Return stack). The loop table, the corrector's local history, the row
that each base table lane and the tagged update engine hold, and the
engine's marks of halved rows get it for the older block of a stage.

The corrector's local history also gets a second write port and a second
held-write register, because an update pair writes two histories in one
cycle (see Update pairs). Both held histories go into the table in the next
cycle. When both blocks of a pair name one entry, only the second's history
is held, because it is formed from the first's. Both prediction reads and
both update reads take a held history of their entry in place of the
table's, so every read still sees the table as if the writes had been made
at once.

Every write goes to copy A first, and to copy B in the first cycle after it
in which the older block leaves that bank of copy B free. A forced
update holds the search for one cycle, which leaves copy A free in that
cycle and copy B free in the next, because B's read lags A's by exactly one
cycle. Each bank of copy B keeps one lag register. A write waits there while
the older block reads that bank, and the next write of the bank in copy A
waits until the lag register is empty. A lag write that has waited 16 cycles
raises the force like any other waiting write. The copies therefore take the
same writes in the same order.

A prediction read of copy B can miss a write that copy A already holds for
as long as the lag lasts. In most tables that changes a prediction only, as
an update that lands a cycle later would. The tagged tables are the
exception, because their useful reset marks are kept once for both copies
and a change count can vouch for what a block read. A sweep write that copy
A takes in the cycle in which the older block reads the same row from copy B
marks the row at that edge. The older block's s1 would then find the row
marked, skip the halving and hand on counters that were never halved, and a
quiet update whose ``writes`` equals the change count would skip a write
that the model makes. In the tagged tables a read of copy B whose row the
bank's lag register holds therefore takes the row from that register in s1,
beside the update engine's row, which still comes first. Copy B with its
lag registers then reads exactly as copy A, at a row compare and a 34-bit
multiplexer input per bank, and the marks stay shared.

Update reads (the BTB set read, the row reads of the base lanes and the
tagged engine, the corrector job, the useful reset sweep) read copy A only,
and only a prediction read of copy A can stand in for a lane's row read. The
init sweep writes both copies in the same cycles.

Global and path history
~~~~~~~~~~~~~~~~~~~~~~~

The speculative state in ``clw_ghist`` holds the history before A. In the
search cycle we form B's checkpoint, which is that state after A's assumed
transfer, and the next state, which is B's checkpoint after B's assumed
transfer. B's checkpoint needs ``h[L-1]`` and ``h[L-2]`` of every table, the
reads that s0 already makes. The next state needs ``h[L-3]`` and ``h[L-4]``
as well when A is assumed taken, because A's two bits have moved the window.
These are 20 more reads of the 1,024-bit buffer, each a multiplexer of 512
inputs, and up to four buffer bits are written a cycle. Each block carries
the bits that leave its own window to s2, A the ``h[L-1]`` and ``h[L-2]``
reads and B the reads that follow A's transfer, so an override rebuilds the
folds from the overriding block's checkpoint and final outcome without reads
of its own.

The committed copy takes two commits a cycle, in order, and needs the same
20 reads again. The 40 new multiplexers are about 21,700 cells, scaled from
the 40 that take about 70% of ``clw_ghist`` (Build and test flow, Unit
figures) and not measured. A restart still shifts in at most one transfer,
and a restart with ``use_committed`` takes the committed copy after both
commits of its cycle.

Return stack
~~~~~~~~~~~~

The map and ``tos`` are registered and include every op up to the previous
cycle, as today, so the older block of s2 reads its top from them
(``ras_bp_top[0]``). The younger block needs the top after the older's op,
which the older decides only at the end of s2. We take it from what the
older block assumed in s0 instead (``bp_ras_assumed_s2``):

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - older block assumed
     - ``ras_bp_top[1]``
   * - a push (call, or return and call)
     - the older block's assumed return address
   * - a pop only
     - the view at ``tos - 1``, a second read of the map
   * - no transfer, or one that neither pushes nor pops
     - the view at ``tos``, as ``ras_bp_top[0]``

The assumed transfer pushes or pops only when ``valid`` and ``taken`` are
both set, and then as ``clw_cti_push`` and ``clw_cti_pop`` give for its
kind.

The older block overrides when its final end, direction or target differs
from its assumption, and with this rule also when both are taken at the same
end and the push or pop of the final kind differs from that of the assumed
kind. A younger block that is not dropped therefore read the top after the
older's real op. The present override does not compare kinds, and without
this rule a micro-BTB entry with a stale kind would give the younger block a
wrong top.

At the clock edge the older block's op is applied and then the younger's,
unless the older block overrides.
The checkpoint rows are written at s2 into the bank of each block's index
parity. The older block's row holds the registered map and ``tos``, and the
younger's holds them after the older's assumed op. Two commits a cycle apply
the first block's op to the committed stack and then the second's, and a
restore turns back the positions that name either committing entry.

Loop overlay
~~~~~~~~~~~~

The older block of s2 advances the overlay as today. The younger block reads
the overlay after the older's assumed step, which applies the older's
tracked hits (registered in s1) with its assumed end and direction. The
slot at an assumed taken end is taken, and every tracked slot before it, or
every slot of a block assumed not taken, is not taken. Exact bits are cleared for
the older block as s2 clears them. Because the older block overrides
whenever its final end or direction differs from the assumption, this step
equals its final step whenever the younger block is kept.

One overlay write at the clock edge takes both steps, the older block's
final step and, when the older does not override, the younger's on top of
the assumed step. A single-block loop that runs in both blocks therefore counts
two iterations a cycle, and an exit that falls in the younger block is
predicted from the older's iteration plus one, as the model predicts it.
Checkpoint rows are written into the bank of each index parity, the older
block's before its step and the younger's after the older's assumed step.

The younger block's prediction does not wait for the assumed step. It
searches the registered overlay beside the older block and then corrects
its count in parallel:

- an entry that the older block's assumed step applies takes the count
  that step gives, the older's own count stepped by its assumed direction
- an entry that the assumed step pushes out of the overlay takes its
  trained count
- every other entry takes the registered overlay's count

Each correction compares entry numbers held in s2 registers and in the
overlay register beside the search, so it adds a select after the search.
The assumed step itself is formed beside the
predictions and the override, and only the younger block's own step follows
the override into the overlay write. The path into the overlay register is
then the one-block path with that select added. With the assumed step in
front of the younger block's search, the second ``make sta`` run gave
-770.5 ps on that path (Design review, row 48).

Micro-BTB training
~~~~~~~~~~~~~~~~~~

Both s2 blocks train the micro-BTB in the cycle after s2, from registers,
the older first. The younger block trains only when the older does not
override, like its FTQ record, return-stack op and overlay step. A younger
block that the older drops started at a wrong next PC, and its record would
allocate an entry over a useful one or, when not taken, invalidate the entry
it hit. The younger block's record is looked up on the table as the
older's record leaves it, so a record with the older's tag finds the entry
that the older rewrote or allocated and rewrites it or counts it up, and its
victim is chosen after the older's allocation. Two records of one tag
therefore never take two entries, and the match stays one-hot. Both records
are forwarded to both searches of the training cycle, and when both carry a
search's tag the younger record's outcome is taken.

One free entry
~~~~~~~~~~~~~~

When the FTQ has one free entry, the search allocates A alone. The PC
register takes A's next PC, so B becomes the next search's A. The history
takes B's checkpoint, which is the state after A, and B's registers are
dropped. The return stack and the overlay advance at s2, which B never
reaches, so every piece of speculative state advances by A alone and B's
transfer is recorded once, when it is searched again.

FTQ
~~~

A search takes up to two entries at the allocation pointer
(``bp_ftq_alloc_s0.count``), A's first, and writes the start PC of every
entry it takes in the same cycle, A's from the PC register
(``start_pc[0]``) and B's from A's next PC (``start_pc[1]``). A's next PC
comes from the first search at about 827 ps (Pair prediction) and the start
PCs sit in flops, so the write fits the search cycle. Every entry before the
allocation pointer therefore holds its start PC, as the look port assumes.

Two checkpoint rows are written a cycle, B of the previous search
(``ckpt[0]``) and A of this search (``ckpt[1]``), each into the entry its
``ftq_idx`` names. B's row is written one cycle after its entry is
allocated, and nothing reads it earlier, because a recovery reads the
checkpoint of a fetched entry only and fetch takes no entry before its s2.
A B row whose entry was dropped in the meantime lies past the allocation
pointer and is ignored. ``ftq_bp_room`` gives the entries a search may
take, 2, 1 or 0, and is 0 wherever ``ftq_bp_full`` is set today.

Two s2 records are written a cycle, to consecutive entries. Each passes the
present test (an entry between the fetch and allocation pointers that is not
yet final). When the older record overrides, the younger is not written, and
the allocation pointer moves to the entry after the winning block.

Storage in RAMs is banked by entry parity, with entry ``i`` in bank ``i[0]``
at row ``i[5:1]``. Consecutive entries fall in different banks, also across
the wrap from 47 to 0, so the two records of a cycle never meet on one RAM.
A bank of 24 rows maps to ``fakeregfile_32x46`` macros. The checkpoint RAMs
of the return stack and the loop predictor are written at s2 by FTQ index
and are banked the same way.

.. list-table::
   :header-rows: 1
   :widths: 34 14 24 14 14

   * - RAM
     - width
     - today
     - banked
     - added
   * - FTQ history checkpoint
     - 406
     - 7 of 64 x 64
     - 2 x 9
     - 11
   * - FTQ update payload
     - 651
     - 11 of 64 x 64
     - 2 x 15
     - 19
   * - return stack checkpoint
     - 229
     - 4 of 64 x 64
     - 2 x 5
     - 6
   * - loop checkpoint
     - 176
     - 3 of 64 x 64
     - 2 x 4
     - 5

Banking adds 41 macros. Each bank of 24 rows still holds more than 4,096
bits, so every bank stays a macro. Flop fields (start PC, end, slots, final,
outcomes) get a second write port.

The fetch port presents the blocks at the fetch pointer and after it
(``ftq_fetch_valid[1]`` only with ``ftq_fetch_valid[0]``), and
``fetch_ftq_take`` moves the fetch pointer by 0, 1 or 2. For the look-ahead,
``fetch_ftq_look_offset`` names an entry 0 to 4 past the fetch pointer, and
the FTQ returns the start PCs of that entry and the one after it, each valid
when the entry lies before the allocation pointer. The prefetch pointer
moves by one a probe as today. It never lies behind the fetch pointer, so it
moves with the fetch pointer when a take passes it.

Commit
~~~~~~

The block at the commit pointer commits under the present rule. The block
after it commits in the same cycle when the tracked last retired micro-op
lies in a younger block than it, is its ``eob``, or sits at or past its end
offset when it is cut. The decision still uses registered state.
``ftq_bp_commit`` and the return-stack commit ports carry both blocks, the
older at index 0. In a loop of 5-micro-op blocks 1.6 blocks retire a cycle,
so with one commit a cycle the 48 entries would fill and hold the predictor
to one block a cycle.

The flag that the tracked block has not committed clears when either
committing block holds the tracked micro-op, unless a retirement of the same
cycle names a new one. Today it clears only with the block at the commit
pointer. Kept that way, a tracked block that commits second would leave the
flag set, and in the next cycle the block after it would commit before any
micro-op of it had retired. A flush likewise keeps the tracked block
(``ftq_rec_flush_keep``) only when neither commit of its cycle takes it.
When the second commit takes it and nothing retires in the flush cycle, the
flush keeps no uncommitted block and restarts from the committed state after
both commits. ``clw_ftq_checker`` asserts that a block commits only after a
micro-op of it or of a younger block has retired.

Update pairs
~~~~~~~~~~~~

Each bank of the update payload RAM reads its next row in every cycle, so
the rows of the update pointer and of the entry after it are on the outputs.
The end fields and outcomes are read through the one-hot update row and the
same row rotated by one. The FTQ offers the block at the update pointer,
and the one after it when that has committed too. ``bp_ftq_update_take``
takes 0, 1 or 2 of them, never the second without the first, and the update
pointer moves by that number. A unit's take may depend on the offered
blocks, as ``bp_ftq_update_ready`` does today.

Writes that would not change an entry are still skipped. Units that change
state at acceptance apply the first block and then the second, so when both
blocks of a pair write one entry, the second write is computed from the
first's result, as two updates in consecutive cycles would do it.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - unit
     - second block of an update pair
   * - BTB
     - taken when its rewrite as predicted changes nothing. A second block
       that needs a write waits, because the update engine reads and writes
       one block at a time
   * - base table lanes
     - both apply to the lane row in order. The second block's check of
       the counter in its metadata counts the change the first makes in the
       same cycle
   * - tagged update engine
     - taken when both blocks can skip the engine (Prediction, Tagged
       tables). Otherwise the second waits for the engine
   * - corrector
     - local history and thresholds take both blocks in order, the second
       from the first's result, and both histories are written through the
       two held-write registers (Table copies). A second block that needs a
       job waits while a job runs or the first starts one
   * - loop predictor
     - always taken. The slots of the first block and then of the second
       are applied in one cycle, the second on the table as the first leaves
       it
   * - indirect predictor
     - taken when it needs no table write

In a trained loop every update is quiet, so two blocks are taken every
cycle. The worst path of ``clw_bp`` today runs from the update record to
``bp_ftq_update_ready`` with 159.8 ps of slack (Build and test flow, Unit
figures). The second block's terms are formed beside the first's, so the
take adds one AND level to that path.

Micro-op cache
~~~~~~~~~~~~~~

The look-ahead holds the matches of up to four blocks in two levels. The
held pair, the head and the entry after it, is decided in u0. The next pair
holds the two entries after it, registered one cycle earlier, so that the
data macro address of every way can be chosen from flops (see Data read).
Each held block keeps what the present stage keeps for one: the matches of
its four keys, the fields the hit rule reads, the way links, the set, the
FTQ index and start PC, and its entries into the window copy. Both levels
are corrected at every edge for line writes, evictions and shown lines, as
Look-ahead describes.

Two tag rows are read a cycle, those of the two entries after the last block
held, from ``ftq_fetch_look_pc``. Each tag bank therefore gets a third row
read, beside the look-ahead's present one and the line queue's. In the
last run that reported the modules of ``clw_uopc`` the four tag banks held
about 390,000 of its 546,392 cells (Build and test flow, Unit figures), so
the cells of the third read must be measured. At
every edge the held blocks move forward by the number taken, and the free
places fill from the rows read, in order. A row read that finds no free
place is read again. A held block whose start PC differs from the FTQ's when
it is presented was reallocated by an override. It is dropped together with
every block behind it, and the stage reads again from it.

After ``rec_ifu_kill``, ``rec_ifu_redirect`` or an invalidating flush the
stage is empty, and its first rows are those of the head and the entry
after it. They load the held pair directly, one cycle deep as today, so the
restart block keeps its present timing.

Both blocks of the held pair are decided in u0 with their hit rules side by
side. The younger block's key does not wait for the older's decision. It
skips when the older block is predicted not taken and the last line of the
older block's copy, under the older's key, has ``end`` 16, both known from
registers. The younger block is taken only in a cycle in which the older is
taken:

.. list-table::
   :header-rows: 1
   :widths: 24 24 52

   * - older block
     - younger block
     - taken in u0
   * - hit
     - hit
     - both, when the writer has room for two and one access reads both
   * - hit
     - miss
     - both when the I-cache is ready, the younger going to the I-cache in
       the same cycle
   * - miss, predicted taken
     - hit
     - both, the younger waits in the staging buffer behind the older's
       decoder micro-ops
   * - miss, predicted not taken
     - any
     - the older only, the younger then waits for predecode's report as
       Skip and carry says
   * - miss
     - miss
     - the older only, since the I-cache takes one block a cycle
   * - any
     - waits for the look-ahead, for the way being written or for a way
       read at another set (Data read)
     - the older only

The skip tracking, the fill permission of each taken entry and of the entry
after it, and the successor-hit records of Line sharing are updated for
every block taken, in order. Two hit blocks are registered in u1 and handed
to the writer together (``uopc_wr_valid[1:0]``), so ``clw_uopc_hit`` is
instanced twice (42,274 cells each in that same run).

Data read
~~~~~~~~~

Each of the 80 data RAMs keeps its own address and enable flops (Micro-op
cache unit, Data macros). In the cycle before u0, the address of each way is
set for the pair that the held level will hold. A way reads at the older
block's set when any of the older block's matches (own or shared, for any of
its keys or the window copy) uses it, else at the younger block's set when
the younger's matches use it, and else at the older's set. The choice is formed from the registered matches of both
levels for each take count, 0, 1 or 2, and the take count of the cycle
selects one at the edge, as the load select of Look-ahead does today.

One access reads both blocks when no way is used by both at different sets.
A pair within one set is always read at once, whether its blocks share a
line (a ``cont`` line of the older block that holds the younger's head) or
use the same lines (a single-block loop), and each block picks and shifts
its own lines in u1. Otherwise the younger block waits a cycle and becomes
the older block of the next pair. A block loaded straight from the row
read, as after a restart or when the next level is short, has no registered
matches in the cycle before its u0. When it is the older block, every way
reads at its set, and when it is the younger, the ways are set for the older
alone. Either way the younger block is then taken only when it lies in the
older's set. The way being written is not read, and a block that needs it
waits a cycle, as Lookup and hit rule says.

The set of each way is chosen before the edge that corrects the held
matches, so a way that joins a block's matches at that edge can be read at
the other block's set. In a pair in two sets, the older block at
0x8000_1000 (set 0) hits in way 0, and in the cycle before u0 the only line
of the younger block's fill (0x8000_2A40, set 41) is written into way 5.
Way 5 joins the younger's matches at the edge but reads at the older's set,
so the younger would deliver the micro-ops of set 0, way 5. A shown line,
and a line of the older's set written into a way that the younger's matches
hold, do the same. Each way therefore keeps a copy of the set its address
flops were loaded with, and a block is taken in u0 only when every way its
held matches name reads at its own set. Both sides of the compare are
flops, so it adds one term to the take and nothing in front of the address
flops. A block that fails waits a cycle, in which the corrected matches set
its ways. The compare also holds back the younger blocks that the rules
above hold back, a way needed at two sets and a late pair in two sets.
``clw_uopc_checker`` asserts that every way a hit uses was read at its
block's set, in place of the present assertion that every way the
look-ahead holds is read at the look-ahead's set.

Fill way and replacement
~~~~~~~~~~~~~~~~~~~~~~~~

``clw_uopc_links`` records, for each FTQ entry, the ways its block uses: the
ways a hit reads, in the cycle it is taken, and the way of each line decided
for the block's fill, 8 bits beside the links of each of the 48 entries.
The record is cleared when the entry is taken again.
When a line of a queued block is decided, steps 1 and 3 of Replacement take,
among the ways that qualify, the lowest-numbered way outside the ways
recorded for the entry before the block and, where a record is there, for
the entry after it. With no such way they take the lowest, as today. The
entry after a filled block is usually not decided yet, which is why the
entry before is the one that counts. Refills after fence.i then spread a
loop's lines over the ways, so consecutive blocks do not meet on one way at
two sets.

The victim rule passes over the ways that the blocks held by the look-ahead
match in the line's own set only, for every key and window copy of both
levels. A hit on the way being written in another set waits a cycle, as
today. A decision therefore stays exact, because a hit in another set does
not touch the decided set. Two hits a cycle set ``rrpv`` to 0 on their ways,
possibly in two sets, so the re-reference update of the tag banks and the
hit correction of the line write's registered row take both.

Staging buffer and writer
~~~~~~~~~~~~~~~~~~~~~~~~~

The staging buffer holds three blocks, counting those that arrive from u1 in
the cycle. ``wr_uopc_room`` gives the hit blocks that u0 may take, the
smaller of 2 and 3 less the blocks left unwritten at the end of the cycle,
counting the arrivals. A run still joins at most three sources, oldest
first, so each write lane keeps at most three inputs and the writer its
present structure. The decoder path keeps one block a cycle.

Performance events
~~~~~~~~~~~~~~~~~~

``perf_uopc_hit`` becomes a 2-bit count of the hit blocks taken in the
cycle. ``perf_uopc_miss`` stays a pulse, because only one block a cycle goes
to the I-cache, so at most one can miss. Every block taken is counted by
exactly one of them. ``perf_override`` pulses once for the override that is
applied. Interface, Performance events changes with the RTL.

The harness prints blocks predicted per cycle and commits per cycle beside
micro-ops per cycle, and checks in each run that hits plus misses equal the
blocks taken. The reference model does not change. It predicts every branch
at retire with no delay, so the MPKI gap still measures what the pipeline
costs.

Recovery
~~~~~~~~

A resolution, early redirect or flush names an entry, and B is the younger
of two consecutive entries, so the recovery rules and ``clw_recover`` do not
change. A restart kills both blocks of every stage and B's registers of the
search, and the first search after it has A at the restart PC. A redirect
at B restores B's checkpoint, which holds the state after A, and applies
B's end. The return-stack and loop checkpoint reads go to the bank of the
index parity. The observation points keep their meaning, because the first
block after a restart is A at the PC register. An early redirect on A drops
a staged B as a younger block,
and predecode drops a B in f0, f1 or predecode. An empty block is dropped
with every block after it, so an empty A takes B with it.

Cycle budget
~~~~~~~~~~~~

The budgets below are worked out, not measured. A search gives two blocks
in a cycle, and an override that loses ``b`` searches costs ``b`` cycles, so
with ``m`` overrides per block the predictor gives ``1 / (0.5 + b * m)``
blocks a cycle. An override of A loses two and a half searches and one of B
loses three (Pair prediction). The figures take every override as B's, at
three.

.. list-table::
   :header-rows: 1
   :widths: 32 22 46

   * - figure
     - budget
     - path or rule
   * - override of A
     - 2.5 searches, five blocks
     - B of its own search and the two searches after it are dropped
   * - override of B
     - 3 searches, six blocks
     - B's s0 comes one cycle after its search
   * - B's start PC into its FTQ entry
     - search cycle
     - from A's next PC at about 827 ps into flops, so the look port never
       gives a start PC before it is written
   * - way set compare in u0
     - one term of the take
     - the copy of each way's set and the held set are both flops
   * - redirect, micro-op cache hit
     - 8 cycles, unchanged
     - the restart block is A, and the look-ahead loads it one deep
   * - redirect, decoders with an I-cache hit
     - 12 cycles, unchanged
     - the I-cache path keeps one block a cycle
   * - 7.2 on blocks of 5 micro-ops
     - 1.44 blocks a cycle
     - at most 6.4% of blocks overridden, so the micro-BTB must be right
       on at least 93.6% of them
   * - 7.2 on blocks of 4 micro-ops
     - 1.8 blocks a cycle
     - at most 1.8% of blocks overridden
   * - 7.2 on blocks of 6 micro-ops
     - 1.2 blocks a cycle
     - at most 11.1% of blocks overridden
   * - blocks of 3 micro-ops
     - 6.0 at most, reported
     - two blocks a cycle
   * - writer lanes
     - 8.0 for blocks of 4 to 6
     - three staged blocks. Two would give 7.5 for blocks of 5 (Design
       review, Two taken branches a cycle)
   * - commit and update
     - 2 blocks a cycle
     - 8 retirements a cycle retire at most two blocks of 4 or more
       micro-ops
   * - FTQ entries
     - 33 cycles
     - at 1.44 blocks a cycle the 48 entries hold the predictor back once
       blocks stay longer than this from allocation to update
   * - history reads
     - 40 more
     - 20 for the second transfer of a search, 20 for the second commit

Ports
~~~~~

Only ports that change width or count are listed. Arrays of two are indexed
by age, the older block at index 0. ``clw_recover`` keeps its ports, and so
does ``clw_ifu`` apart from ``perf_uopc_hit``.

.. list-table:: ``clw_npc``
   :header-rows: 1
   :widths: 36 6 22 36

   * - port
     - dir
     - type
     - meaning
   * - ``bp_npc_advance_s0``
     - in
     - ``clw_block_count_t``
     - entries the search takes. At 1 the PC register takes A's next PC,
       at 2 B's
   * - ``npc_bp_pc_s0``
     - out
     - ``clw_pc_t [2]``
     - start of A (the PC register) and of B (A's next PC)
   * - ``npc_bp_hit_s0``, ``npc_bp_end_s0``, ``npc_bp_kind_s0``,
       ``npc_bp_target_s0``, ``npc_bp_branch_s0``
     - out
     - 2 of each
     - micro-BTB result of A and of B
   * - ``bp_npc_train_s2``, ``bp_npc_train_pc_s2``,
       ``bp_npc_train_taken_s2``, ``bp_npc_train_end_s2``,
       ``bp_npc_train_kind_s2``, ``bp_npc_train_target_s2``
     - in
     - 2 of each
     - training records of the older and the younger s2 block, applied in
       that order. The younger's is valid only when the older does not
       override

.. list-table:: ``clw_bp``
   :header-rows: 1
   :widths: 36 6 22 36

   * - port
     - dir
     - type
     - meaning
   * - ``bp_ftq_alloc_s0``
     - out
     - ``clw_ftq_alloc_pair_t``
     - entries taken by the search, their start PCs and the two checkpoint
       rows written
   * - ``ftq_bp_room``
     - in
     - ``clw_block_count_t``
     - entries a search may take, replaces ``ftq_bp_full``
   * - ``bp_ftq_pred_s2``
     - out
     - ``clw_ftq_pred_t [2]``
     - both s2 blocks. ``drop_younger`` of the older block also drops the
       younger
   * - ``bp_ras_op_s2``
     - out
     - ``clw_ras_op_t [2]``
     - ops of both s2 blocks, applied in order
   * - ``bp_ras_assumed_s2``
     - out
     - ``clw_assumed_end_t``
     - the older s2 block as its s0 assumed it
   * - ``ras_bp_top``
     - in
     - ``clw_pc_t [2]``
     - top seen by each s2 block
   * - ``ftq_bp_update_valid``, ``ftq_bp_update``
     - in
     - ``logic [2]``, ``clw_bp_update_t [2]``
     - update pair, in commit order
   * - ``bp_ftq_update_take``
     - out
     - ``clw_block_count_t``
     - blocks of the pair accepted, replaces ``bp_ftq_update_ready``
   * - ``ftq_bp_commit``
     - in
     - ``clw_bp_commit_t [2]``
     - committed blocks, in order

``ftq_bp_alloc_idx`` keeps its type and names A's entry. B's entry is
``clw_ftq_idx_next`` of it.

.. list-table:: ``clw_ras``
   :header-rows: 1
   :widths: 36 6 22 36

   * - port
     - dir
     - type
     - meaning
   * - ``bp_ras_ckpt_valid_s2``, ``bp_ras_ckpt_idx_s2``
     - in
     - ``logic [2]``, ``clw_ftq_idx_t [2]``
     - checkpoint rows of both s2 blocks, one in each parity bank
   * - ``bp_ras_op_s2``
     - in
     - ``clw_ras_op_t [2]``
     - ops of both s2 blocks
   * - ``bp_ras_assumed_s2``
     - in
     - ``clw_assumed_end_t``
     - the older block's assumed op, for ``ras_bp_top[1]``
   * - ``ras_bp_top``
     - out
     - ``clw_pc_t [2]``
     - top for the older block, and for the younger after the older's
       assumed op
   * - ``ftq_ras_commit_valid``, ``ftq_ras_commit_idx``,
       ``ftq_ras_commit_push``, ``ftq_ras_commit_pop``,
       ``ftq_ras_commit_ret_addr``
     - in
     - 2 of each
     - committed blocks' ops, in order

.. list-table:: ``clw_loop``
   :header-rows: 1
   :widths: 36 6 22 36

   * - port
     - dir
     - type
     - meaning
   * - ``bp_loop_valid_s0``, ``bp_loop_pc_s0``
     - in
     - ``logic [2]``, ``clw_pc_t [2]``
     - both s0 blocks, the older from B's registers
   * - ``bp_loop_valid_s1``, ``btb_bp_hit_s1``, ``btb_bp_slots_s1``
     - in
     - 2 of each
     - both s1 blocks and their BTB slots
   * - ``loop_bp_pred_s2``
     - out
     - ``clw_loop_pred_t [2][BTB_SLOTS]``
     - both s2 blocks, the younger after the older's assumed step
   * - ``bp_loop_assumed_s2``
     - in
     - ``clw_assumed_end_t``
     - the older s2 block as its s0 assumed it
   * - ``bp_loop_live_s2``, ``bp_loop_ftq_idx_s2``, ``bp_loop_taken_s2``
     - in
     - 2 of each
     - final prediction of both s2 blocks
   * - ``bp_loop_update``
     - in
     - ``clw_block_count_t``
     - blocks of the update pair accepted
   * - ``ftq_bp_update``
     - in
     - ``clw_bp_update_t [2]``
     - the update pair

.. list-table:: ``clw_ftq``
   :header-rows: 1
   :widths: 36 6 22 36

   * - port
     - dir
     - type
     - meaning
   * - ``bp_ftq_alloc_s0``
     - in
     - ``clw_ftq_alloc_pair_t``
     - entries taken, their start PCs and checkpoint rows
   * - ``ftq_bp_room``
     - out
     - ``clw_block_count_t``
     - replaces ``ftq_bp_full``
   * - ``bp_ftq_pred_s2``
     - in
     - ``clw_ftq_pred_t [2]``
     - both s2 records
   * - ``ftq_bp_update_valid``, ``ftq_bp_update``
     - out
     - ``logic [2]``, ``clw_bp_update_t [2]``
     - blocks at the update pointer and after it
   * - ``bp_ftq_update_take``
     - in
     - ``clw_block_count_t``
     - update pointer step
   * - ``ftq_bp_commit``
     - out
     - ``clw_bp_commit_t [2]``
     - committed blocks
   * - ``ftq_fetch_valid``, ``ftq_fetch_block``
     - out
     - ``logic [2]``, ``clw_ftq_fetch_t [2]``
     - final blocks at the fetch pointer and after it
   * - ``fetch_ftq_take``
     - in
     - ``clw_block_count_t``
     - fetch pointer step, replaces ``fetch_ftq_ready``
   * - ``fetch_ftq_look_offset``
     - in
     - ``logic [2:0]``
     - first entry the look-ahead reads, 0 to 4 past the fetch pointer
   * - ``ftq_fetch_look_valid``, ``ftq_fetch_look_pc``
     - out
     - ``logic [2]``, ``clw_pc_t [2]``
     - start PCs of that entry and the next, replace ``ftq_fetch_alloc``,
       ``ftq_fetch_next_valid`` and ``ftq_fetch_next_pc``
   * - ``ftq_ras_commit_valid`` and the other commit ports of the return
       stack
     - out
     - 2 of each
     - as at ``clw_ras``

.. list-table:: ``clw_uopc``, ``clw_uopc_writer`` and ``clw_icache``
   :header-rows: 1
   :widths: 36 6 22 36

   * - port
     - dir
     - type
     - meaning
   * - ``ftq_fetch_valid``, ``ftq_fetch_block``
     - in
     - ``logic [2]``, ``clw_ftq_fetch_t [2]``
     - the held pair's blocks
   * - ``fetch_ftq_take``
     - out
     - ``clw_block_count_t``
     - blocks taken in u0
   * - ``fetch_ftq_look_offset``, ``ftq_fetch_look_valid``,
       ``ftq_fetch_look_pc``
     - out, in
     - as at ``clw_ftq``
     - the look-ahead's two rows
   * - ``uopc_wr_valid``, ``uopc_wr_block``
     - out, in
     - ``logic [2]``, ``clw_uopc_block_t [2]``
     - hit blocks of u1, at ``clw_uopc`` and ``clw_uopc_writer``
   * - ``wr_uopc_room``
     - in, out
     - ``clw_block_count_t``
     - hit blocks u0 may take, replaces ``wr_uopc_ready``
   * - ``perf_uopc_hit``
     - out
     - ``clw_block_count_t``
     - hit blocks taken, also at ``clw_ifu``
   * - ``ftq_icache_served``, ``ftq_icache_served_idx``
     - in
     - ``logic [2]``, ``clw_ftq_idx_t [2]``
     - at ``clw_icache``, blocks fetch takes from either source, for the
       owners of the prefetch buffers

Departures from the plan
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 32 40

   * - the plan
     - this specification
     - reason
   * - B's index hashes and SRAM addresses are formed in s0, behind the
       second search
     - B's tables are read one cycle later, from registers
     - B's BTB address would arrive about 500 ps after the clock edge
       (Pair prediction, and Design review, row 32)
   * - the override costs stay two bubbles
     - an override of A loses two and a half searches, and an override of
       B three
     - B's s2 comes one cycle after A's, so the blocks behind an override
       in s1 and s0 belong to two searches (Design review, row 45)
   * - every write goes to both copies in the same cycle
     - copy B takes each write at the earliest one cycle after copy A, and
       a copy-B read of a tagged table takes a row that waits in the lag
       register from there
     - B's read lags A's by one cycle, so one held search frees copy A and
       then copy B. A write to both in one cycle would need two held
       searches. The useful reset marks are shared by the copies (Design
       review, row 44)
   * - B reads the return stack top and the loop overlay as A leaves them
     - the younger block of s2, which is B of one search beside A of the
       next, reads them as the older block's assumed op leaves them, and
       the older block also overrides on a push or pop that differs from
       its assumption
     - with B one stage behind A, the two blocks in s2 are B of one search
       and A of the next. Taking the older block's final op would put its
       direction in front of the younger block's target compare
   * - entry storage in macros is banked by entry parity
     - the checkpoint RAMs of the return stack and the loop predictor are
       banked as well
     - both are written at s2 by FTQ index, two rows a cycle (Design review, row 35)
   * - the update pointer moves by two, the commit pointer is not changed
     - the commit pointer moves by two as well
     - with one commit a cycle the FTQ fills and holds the predictor to one
       block a cycle (Design review, row 31)
   * - the micro-op cache looks up two blocks a cycle, with both tag rows
       read from flops
     - the look-ahead holds two levels of two blocks and reads two tag rows
       a cycle, and each way's set is chosen from flops
     - the lookup in u0 that the plan assumed has become the look-ahead,
       whose path already misses 2.6 ns, and a set per way cannot be chosen
       from the rows read in the same cycle (Design review, rows 33 and 34)
   * - both blocks are read in one access when their ways differ
     - one access serves both when no way is needed at two sets
     - a pair in one set that shares a line would wait otherwise (Design review, row 40)
   * - a fill chooses its way away from the blocks before and after it
     - the ways are recorded by FTQ entry, and the entry after counts only
       where it is recorded
     - the block after a filled one is usually not decided yet (Design review, row
       41)
   * - the performance events are one-cycle pulses
     - ``perf_uopc_hit`` is a 2-bit count and ``perf_uopc_miss`` stays a
       pulse
     - two hit blocks can be taken in a cycle. The Design review (row 38)
       made both counts, but at most one block a cycle can miss

Build order
~~~~~~~~~~~

The units change in the order below. Each step lands with its unit benches
and proofs passing and with every top-level run of the list passing, while
the units not yet changed drive or accept one block a cycle on their new
ports. Until step 7 the FTQ allocates one block a cycle, so no parameter
or second version of a unit is kept. New mutant rows are drawn on the
changed lines of each step once its tests pass.

0. Timing. The pair is built after the whole design meets 2.6 ns, as the
   plan requires. In particular the look-ahead entry path of ``clw_uopc``
   and the FTQ fetch read into the lookup are closed first, because the
   take count and the second hit rule add to both (Known issues), and
   ``make sta`` is run on the staged line write.
1. ``clw_pkg``. The shared types above, not yet used.
   ``clw_ftq_alloc_t`` leaves in step 2.
2. ``clw_ftq``, ``clw_ras`` and the committed history of ``clw_ghist``.
   Parity banks, the allocation pair with both start PCs written in the
   search cycle, ``ftq_bp_room``, two s2 records, two commits with the
   tracked-block flag and the flush keep of either commit, update pairs, the
   fetch pair and the look port. ``clw_bp`` takes one entry and one update,
   drives A's start PC and the younger checkpoint row of the allocation
   pair and the younger index of every other two-block port except those
   of ``clw_ras``, and ``clw_uopc`` takes one block with the look offset 0
   or 1 of its present candidate. At ``clw_ras`` the one block is the older,
   index 0, so that its top and op never sit behind the idle block's
   assumed op in timing. The harness prints commits per cycle.

   - ``test_ftq``: two commits in one cycle, also in a flush cycle. Two
     commits whose second block holds the last retired micro-op, with no
     retirement in the cycles after it and with a flush in the commit
     cycle, under the checker's assertion that a block commits only after
     a micro-op of it or of a younger block has retired. Two records a
     cycle across the wrap from 47 to 0. The look port read in the cycle
     after a pair allocation, which must give B's start PC. One entry
     granted with one free. An older s2 record that overrides and drops
     the younger. Update pairs taken 0, 1 and 2. Fetch takes of 2 and look
     offsets 0 to 4.
   - ``test_ras``: two s2 ops a cycle, a call in the older block and a
     return in the younger, two commits in a restore cycle, and restores at
     the younger block's row.
   - ``test_bp``: two commits a cycle from the bench's FTQ, with the
     committed history checked at every flush restart.
   - Proofs: ``clw_ftq_order`` with two allocations, two commits and takes
     of two a cycle at 4 entries, and ``clw_ras_repair`` with two ops and
     two commits a cycle at 2 entries, where each bank holds one row.

   The two commits of this step are built, with the predictor still
   allocating one block a cycle: the commit rule and both commit ports of
   ``clw_ftq``, two commits into the committed stack of ``clw_ras`` and two
   transfers into the committed history of ``clw_ghist``. ``clw_bp`` passes
   both commits to ``clw_ghist``. ``test_ftq``, ``test_ras`` and ``test_bp``
   run their two-commit cases, and both proofs take two commits a cycle at
   their present sizes. The harness prints commits per cycle.

   The FTQ side of the allocation, the s2 records and the update is built
   as well. ``clw_pkg`` holds ``clw_ftq_idx_next``, ``clw_ftq_ckpt_rec_t``
   and ``clw_ftq_alloc_pair_t``, and ``clw_ftq_alloc_t`` has left it.
   ``clw_ftq`` takes the allocation pair, writes both start PCs in the
   search cycle and each checkpoint row into the entry it names, ignores a
   B row whose entry lies past the allocation pointer, and gives
   ``ftq_bp_room``. It writes two s2 records a cycle, drops the younger
   beside an older override, offers the update pair and steps by
   ``bp_ftq_update_take``. The checkpoint and update payload RAMs are
   banked by entry parity in ``clw_ftq_bank_ram``, and the fields held in
   flops sit in ``clw_ftq_entries`` with a second write port. ``clw_bp``
   takes one entry a search as A, with its row in ``ckpt[1]``, writes its
   one s2 record at index 0 with index 1 idle, and takes at most one
   update, so the front end behaves as before. ``test_ftq`` runs the cases
   above that these parts cover, ``test_bp`` drives the new ports from its
   FTQ model, and the ``clw_ftq_order`` proof takes two allocations, two s2
   records and update takes of two a cycle at 4 entries. The fetch pair and
   the look port are not built yet, so ``test_ftq`` has no fetch take of 2
   and reads the next entry's start PC on the present port (Known issues).

   The two s2 blocks of ``clw_ras`` are built as well. It applies both ops
   of a cycle, the older first, gives ``ras_bp_top[1]`` after the older
   block's assumed op, writes both checkpoint rows into the bank of each
   index parity, the younger's after the older's assumed op, and restores
   from either bank. ``clw_bp`` drives its one block as the older block,
   with index 1 not valid and ``bp_ras_assumed_s2`` at zero, so the top
   level behaves as before. ``test_ras`` runs the cases above against its
   reference, ``clw_ras_checker`` asserts the younger block's top and
   checkpoint, and ``clw_ras_repair`` proves two ops and two commits a
   cycle at 2 entries within the time limit of ``make formal``, with
   ``clw_ras_repair_cover`` showing those cases reached. No synthesis was
   run on the two banks.

3. ``clw_loop``. Banks, two blocks in every stage, the assumed step and
   update pairs.

   - ``test_loop``: two s2 blocks a cycle from the reference, single-block
     loops whose exits fall in the older and in the younger block, a
     restart at the younger block's checkpoint, an older block whose final
     direction differs from its assumption, and update pairs in one set.

   This step is built. ``clw_loop`` holds two blocks in every stage, reads
   the overlay for the younger block after the older's assumed step, takes
   both steps in one overlay write, checkpoints each block into the bank
   of its index parity and restores from either bank, and trains update
   pairs. It takes ``clw_block_count_t`` and ``clw_assumed_end_t`` from
   ``clw_pkg``, the only types of step 1 that were built when it landed. ``clw_bp`` drives
   its one block a cycle as the older block of every stage and as the
   first block of an update pair, with the younger index idle and
   ``bp_loop_assumed_s2`` at zero, so the top level behaves as before. It
   first drove the younger index, as A of a search sits there, but the real
   block then sat behind the idle block's assumed step, the worst path of
   the second ``make sta`` run.
   ``test_loop`` runs every case above against its reference, and
   ``clw_loop_checker`` asserts the bank, liveness and assumed-step rules of
   the Predictor notes (Loop predictor). The older block's drive from
   ``clw_bp``, its assumed end and the push or pop override rule come with
   step 7. No synthesis was run on the two banks.

4. ``clw_uopc`` and ``clw_uopc_writer``. The look-ahead of two levels, the
   third tag row read, the set of each way and its compare in the take,
   take counts, two u1 blocks, the way records and fill rule, the victim
   rule, the hit count and a staging buffer of three, and the two served
   blocks at ``clw_icache``. With one block a cycle from the predictor,
   pairs come from the FTQ's backlog after a miss or under rename
   backpressure.

   - ``test_uopc``: every row of the take table against the bench's model,
     a pair that needs one way at two sets, a same-set pair that shares a
     line, a single-block loop served from one read, late pairs after a
     restart in one set and in two, a held block reallocated by an
     override, corrections of both levels, a victim decision with held
     blocks in other sets, and refills after fence.i away from the
     neighbours' ways. A line write and a shown line in the cycle before
     u0 of a pair in two sets, each for the older and for the younger
     block, under the checker's assertion that every way a hit uses was
     read at its block's set.
   - ``test_uopc_writer``: two arrivals a cycle, three staged blocks, and
     blocks of 3 to 6 micro-ops. The writer order properties run in
     Verilator under ``make formal`` with two arrivals.
   - ``test_icache``: a prefetch buffer whose owner is served as the
     younger block of a pair.
   - ``make synth UNIT=clw_uopc``, with the cells of the tag banks.
   - The harness reads ``perf_uopc_hit`` as a count and checks hits plus
     misses against the blocks taken.

5. Table copies in ``clw_btb``, ``clw_tage_base``, ``clw_tage_table``,
   ``clw_tage_update``, ``clw_sc`` and ``clw_ittage``. Copy B gets its own
   s0 port, idle until step 7, and its lag registers, which the tagged
   tables also forward in s1. Every unit takes update pairs, and the
   corrector's local history gets its second write port.

   - The BTB and base table bench of ``test_bp``, ``test_tage``,
     ``test_sc`` and ``test_ittage``: copy B read on random cycles and
     compared with copy A once the lag has passed, forced writes while both
     copies are read, and update pairs on one entry against the reference
     applied in order.
   - ``test_tage``: a copy-B read of the row that the useful reset sweep
     writes into copy A in the same cycle, with the block's update compared
     with the reference applied in order.
   - ``test_sc``: update pairs on one local history entry and on two, each
     followed at once by prediction reads of both entries.

   This step is built for ``clw_btb`` and ``clw_ittage`` (with
   ``clw_ittage_table``). Each holds every SRAM table twice, which adds 80
   macros to the BTB and 16 to the indirect tables, 160 and 32 in all by the
   RAM wrapper rules. Copy B has its own read port (``bp_btb_copy_b_req_s0``
   and ``bp_ittage_copy_b_req_s0`` with their PCs, the indirect
   predictor's history and its valid bits), its own tag compare and
   provider choice, and its own s1 results of the BTB and s2 results of the
   indirect predictor. Each bank of copy B has a lag register with its own
   wait count, and the sweep writes both copies. Both units take update
   pairs and give ``btb_bp_update_take`` and ``ittage_bp_update_take``,
   counted as if the first block were offered, so a take above 0 is the
   present ready. The indirect predictor's second block reads the useful
   bits and the skip bit as the first leaves them. ``clw_bp`` drives copy B
   idle and offers no second block, so the top level behaves as before.
   ``test_bp`` and ``test_ittage`` run the cases above.
   ``clw_btb_checker`` and ``clw_ittage_checker`` assert the bank and lag
   rules, and the first also the BTB's take. ``clw_bp_checker`` asserts
   that copy B is not read in the cycle after a forced cycle. The copies of the base table, the tagged tables and
   the corrector, their update pairs and the corrector's second write port
   are not built, and no synthesis was run on the copies.

6. ``clw_npc``. The second search and two training records.

   - The ``clw_npc`` bench of ``test_bp``: pair searches against the
     micro-BTB model, a one-block loop over a full micro-BTB with two
     records of one tag in a cycle under the one-hot checker, two records
     of different tags with no free entry, and an older override whose
     younger record is not applied.

   This step is built. ``clw_npc`` searches the micro-BTB at the PC
   register and at A's next PC in series, forwards both training records to
   both searches with the younger one first, and applies the older record
   and then the younger one on the table as the older leaves it, each with
   its own allocation and count-down. Its ports are the arrays of the
   ``clw_npc`` table below, and ``clw_npc_checker`` asserts one entry per
   tag, the B start and the advance of the PC register. ``clw_bp`` reads
   index 0 of every output, advances by 0 or 1 and sends record 1 as not
   valid, so the six top-level runs we compared (``loops``, ``ubtb16``,
   ``ubtb32``, ``ubtb40``, ``taken5`` and ``sort``) give the same logs as
   before. ``test_bp`` runs the cases above with seeds 1 to 8, and ``make
   synth UNIT=clw_npc`` meets 2.6 ns with 555.3 ps of slack on the path
   through the second search (Build and test flow, Unit figures).
   ``UNIT=clw_bp`` was not run, since its B paths come with step 7.

7. ``clw_bp``. The pair search, B's start PC in the search cycle, B's
   registers, two blocks in every stage, overrides, two transfers of
   history, and the return-stack and overlay chains. The FTQ allocates two
   blocks a cycle from here, and the harness prints blocks predicted per
   cycle.

   - ``test_bp``: the folds of both blocks at every allocation, overrides
     of the older block, of the younger and of both in one cycle, with
     every dropped block checked in s1 and s0, the push or pop override of
     a stale micro-BTB kind, and the one-free-entry split with the history
     checked at the next restart.
   - ``make synth UNIT=clw_npc`` and ``UNIT=clw_bp`` meet 2.6 ns, with the
     second search and B's address paths reported, and with the cells and
     macros of the copies.

8. Top level. Loops of 16 taken blocks of 3, 4, 5 and 6 micro-ops, a
   single-block loop, the 5-micro-op loop after fence.i with a 15-block
   variant, and 16 taken blocks in 16 sets, with the look-ahead's drops
   counted on the loops of 3 and 4 micro-ops and the overrides of each kind
   on the loop of 5. The runs of Design review rows 28 to 47, the useful
   reset runs of ``make test_top``, every earlier target, ``make fuzz`` on
   a new seed range under all five option sets, and ``make sta``. The
   README, the Interface notes and the known issues follow.
