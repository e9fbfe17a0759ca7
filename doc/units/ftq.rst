FTQ, return stack and recovery
==============================

The fetch target queue (``clw_ftq``) holds every predicted block from its s0
allocation until the predictor has trained on it. Fetch reads it in order,
the back end retires against it, and it sends each committed block to the
predictor once. The return stack (``clw_ras``) keeps a committed copy and
the speculative pushes of blocks in flight, and it restores the exact view
of any block. The recovery unit (``clw_recover``) picks one request per
cycle from the flush, the two resolution ports and predecode, changes the
FTQ at that clock edge, and restarts the predictor one cycle later.

.. list-table::
   :header-rows: 1
   :widths: 20 44 36

   * - module
     - contents
     - storage
   * - ``clw_ftq``
     - pointers, commit tracking, update pair
     - flops
   * - ``clw_ftq_entries``
     - entry fields held in flops, with their allocation, s2 and cut writes
     - flops
   * - ``clw_ftq_bank_ram``
     - checkpoint or update payload RAM, banked by entry parity
     - 2 ``clw_ram_1r1w`` of 24 rows each
   * - ``clw_ras``
     - committed stack, speculative pushes, stack map, checkpoints
     - flops, 2 ``clw_ram_1r1w`` of 24 rows
   * - ``clw_recover``
     - arbitration, pending request, restart and redirect records
     - flops

Queue entries
-------------

Each of the 48 entries holds the fields below. Both RAMs are banked by
entry parity, entry ``i`` in bank ``i[0]`` at row ``i[5:1]``, so two
consecutive entries never meet on one bank, also across the wrap from 47
to 0. Each bank of the update payload RAM reads its entry of the next
update pair in every cycle, so the rows of the update pointer and of the
entry after it are always on the outputs. The end fields and slot outcomes
of both are read through a one-hot copy of the update pointer and the same
row rotated by one, because the predictor's update take depends on them in
the same cycle (Build and test flow, Paths inside the FTQ and the I-cache).
A bank of 24 rows maps to ``fakeregfile_32x46`` macros, 2 x 9 for the
checkpoint and 2 x 15 for the update fields. The return stack and the loop predictor keep their
own checkpoints by FTQ index (Return stack below, and Predictor, Loop
predictor, Overlay).
In the same way, the start PC, end offset, taken bit, kind and final bit
of the fetch entry, and the start PC of the entry after it, are read
through a one-hot copy of the fetch pointer, because the micro-op cache
decides its hit and ``fetch_ftq_ready`` from them in the same cycle. A
flush or drop loads the copy from the new allocation pointer. The target
stays on the binary index.

.. list-table::
   :header-rows: 1
   :widths: 26 14 60

   * - field
     - storage
     - written by
   * - start PC
     - flops
     - allocation at s0, A's and B's in the search cycle
   * - history checkpoint
     - RAM, 406 bits
     - A's row with its allocation, B's one cycle later, read by recovery
   * - end offset, taken, kind, target
     - flops
     - s2, then a mispredict, early redirect or flush cut
   * - slot valid and offset
     - flops
     - s2, used to match resolutions to slots
   * - slots, metadata, BTB hit and way
     - RAM, 651 bits
     - s2, read by the update
   * - final
     - flops
     - set at s2, cleared at allocation
   * - cut
     - flops
     - set by a mispredict or flush cut, the block then completes when its
       end offset retires
   * - slot executed, taken, false
     - flops
     - resolutions, early redirects, cleared by cuts

Pointers
--------

Every pointer is an entry index with a wrap bit above it. They stay in the
order below, oldest first, and the allocation pointer is never more than 48
entries past the update pointer.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - pointer
     - moves
   * - update
     - by 0, 1 or 2, the blocks of the update pair that
       ``bp_ftq_update_take`` accepts
   * - commit
     - by one or two, the number of set ``ftq_bp_commit[i].valid``
   * - fetch
     - by one when ``fetch_ftq_ready`` takes the block, and back to the
       allocation pointer at a drop
   * - prefetch
     - by one when ``icache_ftq_prefetch_ready`` takes the block, by one
       with the fetch pointer when both point at the block fetch takes, and
       to the allocation pointer at a drop
   * - allocation
     - by the entries granted at an s0 allocation, to ``ftq_idx + 1`` of
       the winning s2 record at an override, to the kept block plus one at
       a mispredict, early redirect or flush, and to the block itself at an
       early redirect of an empty block

The prefetch pointer lies between the fetch and allocation pointers. It
offers its block on ``ftq_icache_prefetch_valid`` when the block is final,
with the block's start PC and index. It passes no block that is not yet
final, so an override, which drops only entries younger than its s2 block,
never drops an entry behind the prefetch pointer. The prefetch port has no
effect on any other pointer or on fetch. When fetch and prefetch take the
same block in one cycle, both pointers move by one.

For the look-ahead of the micro-op cache the FTQ also gives the start PC of
the entry after the fetch pointer (``ftq_fetch_next_pc``), with
``ftq_fetch_next_valid`` set when that entry lies before the allocation
pointer, and ``ftq_fetch_alloc`` when the fetch entry itself does. Start PCs
are written at allocation, so both hold before the entry is final.

Allocation
----------

``ftq_bp_room`` gives the entries a search may take. It is 2 with two or
more entries free, 1 with one free, and 0 when 48 entries are held, in a
restart cycle and before ``ifu_init_done``. A search takes
``bp_ftq_alloc_s0.count`` entries at the allocation pointer, A first, and
B only when the room is 2. With one entry free a pair is granted A alone.
Both start PCs are written in the search cycle, so every entry before the
allocation pointer holds its start PC.

Two checkpoint rows come a cycle, each with the entry it names. The row of
A (``ckpt[1]``) is written with A's allocation. The row of the previous
search's B (``ckpt[0]``) is written when its entry lies before the
allocation pointer. A B whose entry was dropped since its allocation, or
whose allocation an override or redirect discarded, lies past the pointer,
and its row is ignored. It would otherwise land on the bank that a new A of
the same parity writes in that cycle.

Two s2 records come a cycle, the older at index 0, for consecutive entries.
Each is written only to an entry between the fetch and allocation pointers
that is not yet final. A record that fails this test comes from a predictor
pipeline killed by a restart and is ignored. The younger record is not
written when the older carries ``drop_younger``. The older override wins,
and the allocation pointer moves to the entry after the winning block,
which also discards an allocation of the same cycle.

Commit and update
-----------------

We track the last retired micro-op (entry, offset, end-of-block flag) from
the highest valid retire lane, together with a flag that its block has not
committed yet. The block at the commit pointer commits when that micro-op
belongs to a younger block, carries ``eob``, or sits at or past the end
offset of a cut block. The block after it commits in the same cycle when
the micro-op lies in a younger block than the first, and then by the same
rule applied to the second block. The decision uses registered state, so a
block commits at the earliest one cycle after its last retirement, and the
commit pointer takes up to two blocks a cycle. The predictor still
allocates one block a cycle, so two commits in a cycle only catch up where
retirement has run behind, for example after a mispredict or a long execute
delay. In ``ubtb16`` one cycle has two commits, and in ``sort`` 1,941.

The flag clears when either commit takes the block of the tracked micro-op.
If only the first commit cleared it, a second commit of that block would
leave it set, and the block after it would commit in the next cycle before
any micro-op of it retired (Design review, row 46).

Note that the offset rule applies only to cut blocks. Both halves of a
cracked AMO carry one offset, and only the second carries ``eob``, so the
first half must not complete a block whose end was predicted.

A commit drives ``ftq_bp_commit`` with the block's end transfer
(``branch_pc`` is the last halfword of the end) and the push or pop of that
transfer to the committed return stack. Both ports carry two blocks, the
older at index 0, and index 1 is valid only with index 0. The update pair
holds the block at the update pointer and, when it has committed too, the
block after it. ``bp_ftq_update_take`` accepts 0, 1 or 2 of them, never the
second without the first. Each update record is filled as the package
comments say. ``slot_exec`` and ``slot_taken`` come
from the resolutions of the slot's offset, and ``slot_false`` from an early
redirect of kind ``CTI_NONE`` at the predicted taken slot. The end fields
are those of the (possibly cut) block. A cut that is not taken leaves
``end_kind`` as the resolution gave it, and a flush cut sets it to
``CTI_NONE``.

Recovery
--------

``rec_ifu_kill`` is the OR of the flush and both mispredict flags at the
ports, gated by ``ifu_init_done``. Only one request is applied per cycle:

1. a flush
2. the older mispredict, by distance from the commit pointer and then by
   offset
3. an early redirect from predecode, for a fetched entry, when there is no
   kill and no request from the previous cycle

Within the request cycle the FTQ applies retirements, then the outcomes of
every resolution, then the cut of every mispredict (the lowest offset wins
within an entry), then the flush cut, then the drop. Each mispredict cuts its block at the
branch with the resolution's direction, kind and target and clears the
outcomes of younger slots. A younger mispredict in another block is cut and
then dropped with that block.

The restart record follows one cycle later, in the cycle the checkpoint read
returns. By then the cut at the request edge has fixed the end of the kept
block, so every source replays that end on the block's history checkpoint.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - field
     - value
   * - ``pc``
     - ``flush.pc`` for a flush, ``pd_rec_early.target`` for an early
       redirect, and for a mispredict the end target if taken, else
       ``window + 2 * (end + 1)``
   * - ``use_committed``
     - set only for a flush that keeps no uncommitted block
   * - ``ckpt``
     - history checkpoint of the kept block
   * - ``apply_taken``
     - end taken flag of the kept block, clear for an empty block
   * - ``drop_block``
     - set only for an empty block
   * - ``branch_pc``, ``target``
     - ``window + 2 * end`` and the end target of the kept block

With ``use_committed`` set, the checkpoint fields are zero.
``rec_ifu_redirect`` carries the same PC, the source and the kept entry in the
same cycle. ``rec_bp_hold`` is set and ``ftq_bp_room`` is 0 in that cycle, so the
predictor allocates nothing for a block it is about to drop.
``perf_mispredict`` and ``perf_early_redirect`` pulse with the restart.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - cycle
     - any request
   * - c0
     - kill, arbitration, checkpoint reads, cut and drop at the edge
   * - c1
     - restart and redirect, return stack restore at the edge
   * - c2
     - s0 of the new path, ``bp_obs_restart_s0`` and the observation points

Empty blocks
------------

After a straddle, the next block can be predicted taken at a slot below its
first instruction, usually a slot of another block that aliases in the BTB.
The block then holds no instruction of its own, and predecode raises its
early redirect with ``empty`` set (Decode, Early redirect). We drop such a
block rather than keep it, so every entry that fetch delivers ends with an
``eob`` micro-op and the queue writer sees the FTQ indices without a gap.

- At the request edge the allocation, fetch and prefetch pointers move back
  to the empty block itself. Its end is not cut and no slot is marked false.
- The restart reads the empty block's own checkpoint and applies nothing of
  it. ``apply_taken`` is clear, the return stack takes no op, and
  ``drop_block`` makes the loop predictor restore its overlay checkpoint
  without replaying a slot. A checkpoint holds the state before its block,
  so this is the state after the block before it, also when that block has
  already committed.
- ``rec_ifu_redirect.ftq_idx`` names the entry before the empty one, the
  youngest block kept.
- The block never commits and never trains a predictor. The redirect
  corrects its slot in the BTB instead, through ``ftq_bp_fix`` (Prediction,
  Branch target buffer, Slot corrections).

The empty block cannot hold a retired micro-op, so it is always younger than
the last retired one. ``clw_ftq_checker`` asserts this, and the pointer
proof assumes it.

Flush
-----

A flush names no entry. At the flush edge the FTQ takes the last retired
micro-op including the retirements of that cycle. If its block has not
committed and neither commit of that cycle takes it, the block is kept. It
is cut after that micro-op unless the micro-op carries ``eob``, is past the
end of a cut block, or is a branch that mispredicts in the same cycle, whose
resolution then sets the end. The cut is not taken, targets the sequential
successor and clears the outcomes of younger slots. Every younger entry is
dropped. With no retired micro-op left uncommitted, every entry from the
commit pointer is dropped and the redirect reports ``keep_none``.

A flush that keeps a block restarts from that block's checkpoint and its
end, exactly like a mispredict, and the return stack restores the block's
view plus the op of its end. We deviate here from a restart from the
committed state. A branch that mispredicts and retires in the flush cycle
changes the end to a taken transfer that the predictor never saw, so its
committed copy moves past history buffer bits that nobody wrote. The
checkpoint restart writes them. It also needs no wait for the commit
pointer, so every flush restarts at c1. A flush that keeps no uncommitted
block restarts from the committed state, which then holds every retired
block because the tracked block has committed, at the latest by one of the
two commits of the flush cycle.

Return stack
------------

The committed stack is 32 entries of 64 bits with a 5-bit pointer and
follows the architectural rules at every commit. With two commits in a cycle
it applies the first block's pop and push and then the second's, and when
both push to one position the second address is kept. The speculative state
keeps one pushed address per FTQ entry, a map of the 32 stack positions and
a speculative ``tos``. A map position either reads the committed stack or
names the FTQ entry whose push wrote it. An s2 op pops by moving ``tos`` and
pushes by writing its address into its own entry's slot and pointing the map
position above ``tos`` at that entry.

The map and ``tos`` are written to the checkpoint RAM at the s2 of every
block, before its own op. A restore reads that row at c0 and applies the
redirecting branch's push or pop at c1. The RAM is two banks of 24 rows, and
entry ``i`` sits in bank ``i[0]`` at row ``i[5:1]``, so the two s2 blocks of
a cycle, which hold consecutive entries, write different banks. The restore
reads the bank of its index parity and selects that bank's output with the
parity registered at c0. Positions that name an entry older
than the commit pointer are turned back into committed positions, and
positions that name either entry committing in the same cycle are turned
back as well. A committed position holds the same address as the push it
replaces, because no newer committed push can have written that position
while the checkpoint still named it.

The view is exact under overflow and wrong-path pushes because a pushed
address is never overwritten while any live map names it. An entry's
address slot is rewritten only when that FTQ entry is reused, and by then
every map that named it has either committed the push or been dropped. A
restore from the committed state points every position at the committed
stack and takes the committed ``tos`` after both commits of the same cycle.

Up to two s2 ops are applied a cycle, the older block's and then the
younger's, whose valid ``clw_bp`` clears when the older block overrides. A
restore in the same cycle wins over both. The two pushes of a cycle name
consecutive entries, so the address slots take two writes a cycle at
different entries. The younger block's checkpoint row is the map and
``tos`` after the older block's assumed op (``bp_ras_assumed_s2``), whose
push points the map position above ``tos`` at the older block's entry. The
older block is kept with the younger only when its op equals that
assumption, so the row equals the view after the older's real op.

``ras_bp_top[0]`` is read from the registered map and ``tos``, so it
includes every op up to the previous cycle. ``ras_bp_top[1]`` is the
assumed return address after an assumed push, the view at ``tos - 1``
after an assumed pop only, read through a second port of the map, and
``ras_bp_top[0]`` otherwise. ``ras_obs_tos`` and ``ras_obs_stack`` show
the speculative view. Nothing reads ``ras_obs_stack`` outside the checker,
so synthesis removes its 32 multiplexers.

Links between the three units
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 32 10 58

   * - signal
     - cycle
     - meaning
   * - ``rec_ftq_flush``
     - c0
     - flush at the ports, after ``ifu_init_done``
   * - ``rec_ftq_drop_valid``, ``rec_ftq_drop_idx``
     - c0
     - winning mispredict or early redirect, keep entries up to the index
   * - ``rec_ftq_early``
     - c0
     - accepted early redirect, cuts its entry or, with ``empty``, drops it
   * - ``ftq_bp_fix``
     - c1
     - BTB slot correction of an accepted early redirect with ``fix_slot``,
       whose block was predicted taken
   * - ``rec_ftq_ckpt_read``, ``rec_ftq_ckpt_idx``
     - c0
     - history checkpoint read, also latches the index for ``ftq_rec_window``
   * - ``rec_ras_ckpt_read``, ``rec_ras_ckpt_idx``
     - c0
     - return stack checkpoint read
   * - ``ftq_rec_flush_keep``, ``ftq_rec_flush_idx``
     - c0
     - block of the last retired micro-op, with this cycle's retirements,
       and whether it is still uncommitted after this cycle's commits
   * - ``ftq_rec_ckpt``, ``ftq_rec_window``, ``ftq_rec_end_*``
     - c1
     - checkpoint, aligned window and end of the read entry after the cut
   * - ``ftq_rec_commit_idx``, ``ftq_rec_fetched``
     - any
     - base of the age compare and the number of fetched blocks
   * - ``rec_ftq_hold``
     - c1
     - no allocation, no s2 write
   * - ``rec_ras_restore_*``
     - restart
     - restore from the checkpoint plus one op, or from the committed stack
   * - ``ftq_ras_commit_*``, ``ftq_ras_oldest_idx``
     - any
     - ops of up to two committed blocks, in order, and the commit pointer

We rely on the predictor killing its s1 and s2 blocks at
``rec_bp_restart.valid``. ``bp_ftq_pred_s2[0].valid`` and ``ftq_idx`` also
write the return stack checkpoint, as the older block's row, and the
younger row stays idle while the predictor allocates one block a cycle.

Verification
------------

Both unit testbenches run under Verilator with ``--assert``, random initial
state and the two bound checkers.

``make test_ras`` drives ``clw_ras`` alone against an architectural stack
model. The expected view is the committed model stack with the op of every
block in flight replayed on top, compared in full (32 entries and ``tos``)
in every cycle outside a recovery. Its phases mix ops, build call chains
deeper than 32, pop past the bottom and alternate nesting, with redirects of
any block in flight (including the one committing in the restore cycle),
stale s2 ops in the restore cycle and flushes that drain before the
committed restore. A reset is applied in mid-traffic. Commits take zero,
one or two of the oldest blocks a cycle, never a block younger than a
pending restore. The run fails unless it has 100 cycles with two commits,
five of them in a restore cycle, one in which the restoring block is the
second commit, and one while a flush drains.

Half of the new s2 blocks come with a younger block in the same cycle,
driven as the older block assumed it. One block alone comes with a random
assumed end or its own, so that an older block whose op differs from its
assumption is seen with the younger dropped. In the alternating phase half
of the pairs are a call in the older block and a return in the younger.
Stale pairs are driven in restore cycles and while a flush drains, and half
of the redirects pick the youngest block that was the younger of a pair.
``ras_bp_top[1]`` is compared in every checked cycle with the expected view
after the assumed op. The run fails unless it has 100 cycles with two ops,
20 call and return pairs, a stale pair, an older op that differs from its
assumption, 20 restores at a younger block's row, one of them behind an
older push, and 100 checks of the younger top after an assumed push and
after an assumed pop.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - case of ``make test_ras`` (seed 1)
     - count
     - result
   * - cycles with two commits
     - 5,827
     - pass
   * - of those, in a restore cycle
     - 249
     - pass
   * - cycles with two s2 ops
     - 10,223
     - pass
   * - of those, a call in the older block and a return in the younger
     - 2,232
     - pass
   * - stale pairs that lose to a restore
     - 184
     - pass
   * - older op that differs from its assumption, younger dropped
     - 4,074
     - pass
   * - restores at a younger block's row
     - 1,009
     - pass
   * - of those, behind an older push
     - 508
     - pass
   * - younger top after an assumed push, and after a pop only
     - 10,341 and 6,810
     - pass

``make test_ftq`` drives ``clw_ftq``, ``clw_ras`` and ``clw_recover`` with a
predictor, fetch, predecode and back end written in the testbench. A block
model from the interface and prediction notes predicts every fetch block,
update record, commit, restart and redirect, ``rec_ifu_kill`` in the request
cycle, the allocation index and the room. A block must commit in the
first cycle in which the model's retirements allow it, and never earlier. It also predicts the return
stack view in every cycle outside recovery. Eight phases of 6,000 cycles
cover mixed traffic, call-heavy and return-heavy code (return stack overflow
under mispredicted nesting), an update port held low for hundreds of cycles
(FTQ full, flushes under a full FTQ), two mispredicts in one cycle, frequent
flushes of every kind, pairs, and a reset in mid-traffic followed by an
init sweep.

In the pairs phase the bench's predictor asks for a pair in 60% of its
allocations, gives B's checkpoint row in the next cycle, and writes both
s2 records of a pair in one cycle, each with a 5% chance of an override.
An older override comes with the younger record still valid, which the FTQ
must ignore. The search of an override cycle sometimes allocates too, so
that the row of a B the override discarded arrives beside a new A. In
every phase a pair is asked for in half the cycles with one entry free, and
the update take is 0, 1 or 2 at random, up to the blocks offered. The model
checks the room and both update records in every cycle. ``clw_ras`` still
takes one s2 block a cycle, so the bench gives it the younger block's row
and op in the cycle after the pair, keeps that cycle free of s2 blocks, and
skips the return stack compare in it.
About one early redirect in five drops an empty block, which delivers no
micro-op. Up to two blocks commit a cycle, and the model checks both
records and both return-stack ops. When the model expects two commits
whose second takes the last retired micro-op, the back end retires nothing
in that cycle half of the time and flushes in it a quarter of the time, so
a flag left set by the second commit would commit the next block early.
The run fails unless each directed case below was reached. Every flush
restart is checked against the kept block's checkpoint and end, or the
committed state when nothing is kept.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - case (seed 1)
     - count
     - result
   * - two mispredicts in one cycle, the older applied
     - 87
     - pass
   * - of those, the older one on port 1
     - 39
     - pass
   * - mispredict clearing an executed younger slot
     - 152
     - pass
   * - resolution and retirement in one cycle
     - 11,889
     - pass
   * - cycles with 48 entries held and the update stalled
     - 4,315
     - pass
   * - flush with 48 entries held
     - 39
     - pass
   * - flush with a mispredicted branch retiring in the same cycle
     - 18
     - pass
   * - flushes of all six kinds
     - all
     - pass
   * - committed return stack overflows
     - 77
     - pass
   * - early redirects of empty blocks
     - 94
     - pass
   * - of those, with every older block committed
     - 27
     - pass
   * - two commits in one cycle
     - 1,973
     - pass
   * - of those, in a flush cycle
     - 125
     - pass
   * - two commits whose second takes the last retired micro-op
     - 1,394
     - pass
   * - of those, with no retirement in the commit cycle
     - 740
     - pass
   * - of those, with a flush in the commit cycle
     - 122
     - pass
   * - pair allocations
     - 1,805
     - pass
   * - of those, A in entry 47 and B in entry 0
     - 37
     - pass
   * - a pair asked for with one entry free, A granted alone
     - 34
     - pass
   * - B rows of dropped or discarded entries
     - 153
     - pass
   * - two s2 records written in one cycle
     - 1,489
     - pass
   * - of those, the older in entry 47 and the younger in entry 0
     - 33
     - pass
   * - an older s2 override beside a younger record, which is dropped
     - 64
     - pass
   * - a younger s2 override
     - 77
     - pass
   * - update takes of 0, 1 and 2
     - 8,441, 10,450, 1,824
     - pass
   * - the next fetch entry is B of a pair allocated in the cycle before
     - 227
     - pass

Seeds 1 to 16 of ``test_ftq`` and 1 to 4 of ``test_ras`` pass. On copies
of the design with pairs, writing the row of a B whose entry lies past the
allocation pointer made seed 1 of ``test_ftq`` fail on the restart
checkpoint at cycle 36,628, writing the younger s2 record beside an older
override stopped it on ``a_pred_drop_younger``, and granting B with one
entry free stopped it on ``a_alloc_pair_free``. One-line
faults in the flush cut, the age compare, the port choice, the slot clearing
and the ``eob`` commit rule each made ``test_ftq`` fail, and faults in the restore
range check and the commit cleanup each made ``test_ras`` fail, and so did writing the
younger checkpoint row with the map before the older block's assumed op and
giving the younger block the top at ``tos`` after an assumed pop. Keeping an
empty block (allocation at the block plus one) and replaying its predicted
end at the restart each made ``test_ftq`` fail, at cycles 1,724 and 1,722
of seed 1. On copies of the design with two commits, clearing the tracked
block's flag on the first commit alone (the case of Design review, row 46)
stopped seed 1 of ``test_ftq`` on ``a_last_retired_fetched``
and made the FTQ proof fail at step 7, and turning back only the stack
positions that name the first committing entry made the return-stack proof
fail at step 7.

The checkers assert the pointer order, that the one-hot update and fetch
rows match their pointers, that no entry is allocated while 48 are held and
B only with a second free entry, that the room matches the free entries,
that the update pointer moves by exactly the blocks taken and the commit
pointer by exactly its commits, that an update take never passes the
blocks offered, that the update pair is the update entry and the one after
it, that the two checkpoint rows and the two s2 records of a cycle meet on
different banks, that the younger s2 record is not written beside an older
override, that a second commit comes only with a
first, that fetch and update records stay stable until taken, that
nothing moves before ``ifu_init_done``, and that every return stack restore
equals the view recorded at the block's checkpoint plus its op. For the
younger s2 block that view is taken after the older block's assumed op, and
its top must equal that view's top. A younger checkpoint comes only with an
older one at the entry before it, and a younger op only behind an older op
that equals its assumption. An entry is
marked when a micro-op of it retires and unmarked when it is allocated, and
each committing block must be marked or have a marked block younger than
it before the commit pointer reaches allocation.

Formal proof
------------

``clw_ftq`` takes an ``ENTRIES`` parameter so that the pointer order can be
proved at four entries. ``dv/formal/ftq/clw_ftq_order.sby`` binds a module
that assumes the back-end port rules (retirements name fetched blocks in
order and never a block in a cycle it commits, a redirect names a fetched
block no older than the last retired micro-op and an empty block a younger
one, s2 records and checkpoint rows name real entries). The allocation
count, both s2 records and the update take are free inputs, so the proof
covers two allocations, two s2 records and update takes of two a cycle. It
asserts as immediate assertions:

- every pointer index is below ``ENTRIES``
- update, commit, fetch, prefetch and allocation stay in that order, at
  most ``ENTRIES`` apart
- every block from the fetch pointer up to the prefetch pointer is final
- in the cycle after a mispredict, early redirect or flush, the fetch and
  prefetch pointers both equal the allocation pointer, which names the
  restart block
- no allocation while ``ENTRIES`` blocks are held, and no B while
  ``ENTRIES - 1`` are
- the last retired block, while uncommitted, lies between the commit and
  fetch pointers, and a micro-op of it has retired since its allocation
- a second commit comes only with a first, and each committing block, or
  a block younger than it, has a micro-op retired since its allocation
- the one-hot fetch row has exactly the bit of the fetch pointer's index set

SymbiYosys with smtbmc and yices proves all of them by k-induction at depth
8, so the proof is unbounded. The final blocks behind the prefetch pointer
are what keep an override from moving the allocation pointer behind it, and
without that property the induction fails. ``make formal`` runs it with the
other proofs. The same properties are concurrent assertions in
``clw_ftq_checker`` and run at 48 entries in both testbenches. Allowing an
allocation at 49 held blocks, a commit without a retired micro-op, or a
drop that leaves the prefetch pointer in place makes the proof fail.

``clw_ras`` takes ``ENTRIES`` and ``RAS_DEPTH`` parameters for the repair
proof in ``dv/formal/ras/clw_ras_repair.sby``. Its entry references are
``$clog2(ENTRIES)`` bits wide, which is the FTQ index width at 48 entries.
Its top drives the stack from a free environment that pushes and pops for
up to two new blocks a cycle, commits the oldest one or two, redirects any
block in flight with a new op (including one committing in the restore
cycle, first or second) and restores the committed stack when nothing is in
flight. A younger block comes only with an older one whose op equals the
free assumed op, and a second commit never takes a block younger than a
pending restore. In every cycle it asserts that ``ras_obs_tos``,
``ras_obs_stack`` and ``ras_bp_top[0]`` equal an architectural stack that
commits every retired op and replays the ops in flight, and that
``ras_bp_top[1]`` equals the top of that stack after the assumed op.
Return addresses differ in their low four bits only, and the address slots,
which have no reset, start with their upper bits at zero. A read of a slot
that was never written is still caught through its free low bits.

The proof runs with 2 FTQ entries and 2 stack entries. Each checkpoint bank
then holds one row, which ``clw_ras`` builds as a two-row RAM with a one-bit
row address, because the RAM wrapper needs at least two rows. The design
at 48 entries is unchanged. Two is still an even count, so the two blocks
of a cycle always write different banks. The abc ``pdr`` engine proves every
assertion for all reachable states well within the time limit of
``make formal`` (Verification, Return stack proof at 2 FTQ entries). At 4
FTQ entries the same proof ran past that limit. The proof replaced a bounded run of ``bmc3`` to a depth of
12 cycles, which took three minutes. Dropping the range check of the
restore makes the bounded run fail at step 5.

A second task, ``clw_ras_repair_cover``, runs the same wrapper at the same
size in cover mode (smtbmc, depth 12), and it fails unless every cover
point is reached. The cover points are:

- two ops in one cycle, a call in the older block with a return in the
  younger, and the reverse
- a younger top that differs from the older top after an assumed return
- two commits in one cycle, a push and then a pop
- in each bank, a restore from a row written by the younger op
- in each bank, two commits in a restore cycle, the second of them the
  redirecting block

The restore and top assertions of ``clw_ras_checker`` are the concurrent
form and run at full size in both testbenches.

Known limitations
-----------------

- The return stack proof holds at a reduced size (2 FTQ entries, 2 stack
  entries) only. Each checkpoint bank then has one row in use, so the row
  address of a bank is checked only by ``test_ras`` and
  ``clw_ras_checker`` at 48 entries.
- The FTQ trusts the back-end port rules. A resolution that arrives after
  its block committed, or a retirement of a block the FTQ dropped, corrupts
  the commit tracking. The back-end checker of the harness asserts these
  rules.
