Prediction
==========

The predictor works on fetch blocks. A block starts at any halfword of an
aligned 32-byte window and ends at the window's last halfword (position 15),
or at the last halfword of the first branch predicted taken. A taken 32-bit
branch that starts at position 15 ends at position 16. The reference model
uses the rules on this page exactly, and updates every table as each block
retires, with no delay.

In the formulas below ``a`` is the block's start PC, ``b`` is the address of
the last halfword of a control transfer and ``t`` its target. ``x[i:j]`` is a
bit range and ``^`` is exclusive or.

Update
------

The RTL trains its tables from the FTQ one block at a time, in commit order.
Take the cycle in which the last micro-op of a block is on a retire lane as
cycle 0. The block commits in cycle 1, and its update is accepted in cycle 2
when no older update or BTB slot correction is still in progress and the
tagged engine is not held for a useful reset. Every block in s0 from cycle
38 on is then predicted from the tables as this update left them, and every
block in s0 from cycle 6 on when s0 leaves the banks free from cycle 3.

Predictions read BTB copy A only. A prediction read wins every bank, and an
update step that has waited 16 cycles holds s0 for one cycle (Predictor,
Bank arbitration). The BTB and the corrector counters take two such steps,
a read and a write, so their write lands in cycle 37 at the latest. The
tagged engine can also take two, when it writes dirty rows back before it
reads new ones, and s1 takes its cached rows for blocks in s0 from cycle 37.
The base lanes and the indirect tables take at most one step and are seen
from cycle 20. The loop predictor, the local histories and the thresholds
are seen from cycle 3. The committed return stack takes the block in cycle 1
with the addresses that the speculative view already holds, so it changes no
prediction.

At most one update is accepted a cycle, so when blocks retire faster than
that, an update waits for the ones ahead of it and is accepted after cycle 2.

Block formation
---------------

The predicted block is formed from the BTB entry of ``a`` as follows.

- Slots of the entry with an offset below ``a[4:1]`` are ignored.
- The remaining valid slots are taken in offset order. A conditional slot is
  taken when its direction (Tagged tables, Direction of a slot) is taken.
  Every other kind is taken.
- The first taken slot ends the block. Its target is the RAS top for a return
  (``CTI_RET`` and ``CTI_RET_CALL``) and the slot's target otherwise.
- With no taken slot the block ends at position 15 and the next block starts
  at ``{a[63:5], 5'b0} + 32``.

When the BTB misses, the block carries no prediction of the BTB's own. If
the micro-BTB (below) hit with an unconditional kind, its block stands: it
ends at the micro-BTB's end offset with its kind, and its target is the RAS
top for a return, the indirect predictor's target for an indirect jump or
call when a table hits, and the micro-BTB's target otherwise. Every other
BTB miss gives a block that ends at position 15, as above. A conditional
micro-BTB block is not kept, because a not-taken outcome inserts nothing into
the BTB, so nothing would ever correct the micro-BTB entry.

The next sequential block always starts at the window base, even when the
previous block's last instruction runs into the window. That instruction is
owned by the previous block, and fetch skips its second halfword. When such
a block is predicted taken at a slot below its first instruction, it holds
no instruction. It is dropped without training any table, apart from the
BTB slot correction of its early redirect (Branch target buffer, Slot
corrections), and the next block starts at its first instruction.

On the correct path a block is cut at the first control transfer whose
resolution differs from the prediction, and the next block starts where
execution continues. The model forms its blocks the same way from the commit
trace.

Global and path history
-----------------------

Global history is a sequence of bits ``h[0]``, ``h[1]``, and so on, where
``h[0]`` is the newest. It changes only at a taken control transfer, of any
kind. For a taken transfer from ``b`` to ``t``:

- ``x = b[16:1] ^ t[16:1]``
- ``g0`` is the exclusive or of the even bits of ``x``, ``g1`` of the odd bits
- the new history is ``h'[0] = g0``, ``h'[1] = g1`` and ``h'[k] = h[k-2]``
  for ``k`` of 2 or more

Path history ``p`` is 16 bits and changes at the same events:
``p' = ((p << 1) ^ b[16:1]) mod 2^16``.

Both start at zero after reset. Not-taken branches change neither, so a
conditional branch that falls through never needs a history repair. A taken
conditional branch whose target is its own sequential successor cannot be told
from a not-taken one in a commit trace, so the testbench resolves it as not
taken and the model leaves history unchanged.

The RTL holds global history in a 1,024-bit circular buffer, of which 640
bits are used by the longest table.

Folded histories
----------------

For a history length ``L`` and width ``W``, the folded history is

``F(h, L, W) = XOR over k in 0 .. L-1 of (h[k] << (k mod W))``

as a ``W``-bit value. Each tagged table ``i`` keeps three folds:
``F(h, L_i, 11)`` for the index, and ``F(h, L_i, T_i)`` and
``F(h, L_i, T_i - 1)`` for the tag.

.. list-table::
   :header-rows: 1

   * - table
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
   * - history length ``L_i``
     - 5
     - 9
     - 15
     - 25
     - 43
     - 74
     - 127
     - 218
     - 373
     - 640
   * - tag width ``T_i``
     - 8
     - 8
     - 9
     - 9
     - 10
     - 10
     - 11
     - 11
     - 12
     - 12

The RTL updates the folds incrementally. Shifting two bits in gives
``F' = (g1 << 1) ^ g0 ^ rotl2(F ^ (h[L-1] << ((L-1) mod W)) ^ (h[L-2] << ((L-2) mod W))``,
where ``rotl2`` rotates left by two within ``W`` bits.

Base predictor
--------------

The base table holds 8,192 two-bit counters. Slot ``s`` (0 or 1) of the BTB
entry of ``a`` uses the counter at index ``{a[12:1] ^ a[24:13], s}``.
Counters start at 1 (weakly not taken) after the init sweep.

When a block retires, each valid predicted slot whose conditional branch was
resolved moves its counter one step towards the outcome, saturating at 0 and
3. A conditional branch newly inserted into slot ``s`` sets counter ``s`` to
2 (weakly taken). Counters belong to the slot position, so a branch that moves
from slot 0 to slot 1 does not take its counter along.

Tagged tables
-------------

Ten tagged tables sit above the base table. Table ``i`` (1 to 10) uses the
history length ``L_i`` and tag width ``T_i`` of the folded history table
above and holds 2,048 entries. An entry has three fields:

- ``tag``, ``T_i`` bits
- ``ctr``, a signed 3-bit counter (-4 to 3), predicting taken when it is 0
  or more
- ``u``, a 2-bit useful counter (0 to 3)

The init sweep clears every entry to ``tag = 0``, ``ctr = 0`` and ``u = 0``.
Note that such an entry hits a block whose tag is zero, and the model
keeps this.

**Index and tag.** A block is looked up with its start ``a`` and the history
and path before it, as kept in its checkpoint. With ``FI_i = F(h, L_i, 11)``,
``FT0_i = F(h, L_i, T_i)`` and ``FT1_i = F(h, L_i, T_i - 1)``:

- ``m_i = min(L_i, 16)`` and ``q_i = p mod 2^m_i``
- path term ``Q_i = (q_i ^ (q_i >> 11)) mod 2^11``
- block index ``H_i = a[11:1] ^ a[22:12] ^ FI_i ^ Q_i``, 11 bits
- tag ``G_i = (a[12:1] ^ FT0_i ^ (FT1_i << 1)) mod 2^T_i``

Slot ``s`` of the block uses entry ``I_i,s = H_i ^ s`` of table ``i``, and
both slots compare against the same tag ``G_i``. Bit 0 of the index is the
bank, so the two slots of a block always read different banks of a table.

**Provider and alternate.** For each slot separately, table ``i`` hits when
the tag of entry ``I_i,s`` equals ``G_i``. The provider ``P`` is the highest
table that hits and the alternate ``A`` the highest table below ``P`` that
hits. Either is 0 when there is none, and 0 stands for the base table. Let
``c`` be the slot's base counter. Then

- the provider prediction ``pp`` is ``ctr_P >= 0``, or ``c >= 2`` when ``P``
  is 0
- the alternate prediction ``ap`` is ``ctr_A >= 0``, or ``c >= 2`` when ``A``
  is 0
- the provider is new when ``P`` is above 0, ``u_P`` is 0 and ``ctr_P`` is
  -1 or 0
- the TAGE prediction ``tp`` is ``ap`` when the provider is new and the
  use-alternate counter is 0 or more, and ``pp`` otherwise

The use-alternate counter is one signed 4-bit counter (-8 to 7) for the
whole predictor, zero after reset. It is read as it stands when the block is
predicted and serves both slots.

**Hand-over to the corrector.** Each slot passes four values on:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - value
     - meaning
   * - ``taken``
     - ``tp``
   * - ``ctr``
     - ``ctr_P`` when ``P`` is above 0, else ``c - 2`` (-2 to 1), signed
       3 bits
   * - ``weak_ctr``
     - ``ctr`` is -1 or 0
   * - ``conf``
     - 0 when ``P`` is 0, 1 when ``ctr_P`` is -1 or 0, 2 when it is -3,
       -2, 1 or 2, and 3 when it is -4 or 3

Note that ``conf`` and ``weak_ctr`` describe the provider even when a new
provider hands over the alternate's direction.

**Update.** When a block retires, each valid predicted slot whose
conditional branch was resolved is updated with its outcome ``t``, slot 0 before slot 1. The
values in the rules are the ones read for the block's prediction (entries,
base counter and use-alternate counter), which the model keeps from the
prediction to the retirement. The two slots of a block touch different
entries, so only the use-alternate counter and the allocation count carry
from slot 0 to slot 1. The steps below all apply.

1. When ``P`` is above 0, ``ctr_P`` moves one step towards ``t`` (up when
   taken, down when not), saturating at -4 and 3.
2. When ``P`` is above 0 and ``pp`` differs from ``ap``, ``u_P`` counts up
   when ``pp`` equals ``t`` and down otherwise, saturating at 0 and 3.
3. When the provider is new and ``pp`` differs from ``ap``, the
   use-alternate counter counts up when ``ap`` equals ``t`` and down
   otherwise, saturating at -8 and 7.
4. When ``P`` and ``A`` are both above 0 and ``u_P`` is 0, ``ctr_A`` moves
   one step towards ``t``.
5. When ``tp`` differs from ``t`` and ``P`` is below 10, one allocation is
   made. The lowest table ``j`` above ``P`` whose entry ``I_j,s`` has
   ``u_j = 0`` receives ``tag = G_j``, ``ctr = 0`` when ``t`` is taken and
   -1 when not, and ``u = 0``. When no table above ``P`` has ``u = 0``, the
   ``u`` of entry ``I_j,s`` is decreased by one in every table ``j`` above
   ``P`` instead.

The base counters follow their own rule (Base predictor) whatever the
tagged tables do.

**Useful reset.** A 12-bit allocation count, zero after reset, counts the
allocations of step 5, including those that only decreased ``u``. When a
block's update carries the count past a multiple of 4,096 (it wraps), every
``u`` of every table is halved (``u = u >> 1``) after that block's update
and before the next block is predicted.

The RTL halves the rows with a sweep that runs beside later updates, and the
result must be the same as a halving of every row at once. Where an update
and the sweep meet on one row, the halving comes first: an update or a
lookup that reaches a row before the sweep sees its counters halved, and the
sweep then leaves that row alone. The model halves every table at the end of
the block. The period of 4,096 is the parameter ``USEFUL_RESET_PERIOD`` of
``clw_ifu`` (a power of two), and the count has as many bits as the period
needs. Tests may build the design and the model with a shorter period.

The RTL update engine reads and writes the rows of a block over three
cycles, so it skips every block whose update cannot change an entry. That is
a block that trains no slot, or one whose trained slots, by the entries
read for its prediction, change nothing for their outcomes, when none of its
rows has been written since that read. The engine keeps the rows of its last
eight writes for this check. A block read before more than eight writes, or
before a useful reset, goes through the engine.

**Direction of a slot.** The TAGE prediction of a conditional slot is
passed to the statistical corrector, which may reverse it. A confident loop
predictor entry then overrides both. The result is the direction used for
block formation.


Statistical corrector
---------------------

The corrector sums nine signed counters for each conditional slot and may
reverse the direction that TAGE gives. Every counter is 6 bits, from -32 to
31, and enters the sum centered as ``2c + 1``, so no counter is ever neutral
and the sum ``S`` is always odd. Counters start at 0 after the init sweep.

The nine counters of slot ``s`` (0 or 1) of the block at ``a`` come from the
tables below. ``d`` and ``k`` are the ``taken`` and ``conf`` values that the
tagged tables hand over for the slot (Tagged tables, hand-over to the
corrector).

With ``q = a[9:1] ^ a[18:10]`` and ``l`` the local history of the block
(below), the indices are:

.. list-table::
   :header-rows: 1
   :widths: 14 20 66

   * - table
     - entries
     - entry of slot ``s``
   * - bias 0
     - 256 x 2 x 8
     - row ``a[8:1]``, slot ``s``, column ``{d, k}``
   * - bias 1
     - 256 x 2 x 8
     - row ``a[8:1] ^ p[7:0]``, slot ``s``, column ``{d, k}``
   * - global 1 to 4
     - 512 x 2 each
     - ``q ^ F(h, L, 9)``, slot ``s``, with ``L`` of 6, 11, 22 and 40
   * - local 1 to 3
     - 512 x 2 each
     - ``q ^ F(l, M, 9)``, slot ``s``, with ``M`` of 5, 10 and 16

``F`` is the fold of the folded-history rules, applied to ``l`` in the same
way as to ``h`` (``l[0]`` is the newest outcome). Both slots of a block use
the same index and differ only in the slot, so a block reads one row of each
table.

Direction
~~~~~~~~~

Each bucket ``u`` of 16 has a threshold ``T[u]`` of 8 bits (0 to 255) and a
7-bit signed counter ``C[u]`` (-64 to 63). Slot ``s`` of the block at ``a``
uses bucket ``u = {a[7:5] ^ a[4:2], s}``, so the two slots of a block never
share a bucket. After reset ``T`` is 35 and ``C`` is 0 in every bucket.

The corrector direction is taken when ``S >= 0``. The sum clears the
threshold when ``|S| > T[u]``, strictly greater. The slot's direction is then:

- TAGE's direction ``d``, when the sum does not clear the threshold or the
  corrector direction equals ``d``
- the reverse of ``d``, when the sum clears the threshold and the corrector
  direction differs from ``d``

A sum exactly at the threshold never reverses TAGE. The loop predictor, when
confident, overrides the result.

Update
~~~~~~

When a block retires, each valid slot predicted as conditional whose branch
was resolved trains the corrector, slot 0 before slot 1, with its outcome
``t``. ``S``, ``d``, ``k`` and the indices are those of the
prediction. The corrector was wrong when its direction (``S >= 0``) differs
from ``t``. The sum was under threshold when ``|S| <= T[u]``, so a sum exactly
at the threshold counts as under. When the corrector was wrong or the sum was
under threshold:

- each of the nine counters moves one step towards ``t`` (up when taken),
  saturating at -32 and 31
- ``C[u]`` counts up when the corrector was wrong and down otherwise

``C[u]`` does not saturate. At 63, a count up sets it to 0 and raises
``T[u]`` by one, unless ``T[u]`` is 255. At -64, a count down sets it to 0 and
lowers ``T[u]`` by one, unless ``T[u]`` is 0. At either end ``C[u]`` returns
to 0 even when ``T[u]`` cannot move. When the corrector was right and the sum
cleared the threshold, nothing changes.

Take a sum exactly at the threshold, ``|S| = T[u]``, in a bucket with ``C[u]``
at one end of its range. The slot keeps TAGE's direction. If the corrector was
wrong and ``C[u]`` is 63, the counters are trained, ``C[u]`` becomes 0 and
``T[u]`` rises by one. If it was right and ``C[u]`` is -64, the counters are
trained, ``C[u]`` becomes 0 and ``T[u]`` falls by one.

Local history
~~~~~~~~~~~~~

The local history table holds 256 histories of 16 bits, one per block start,
selected by ``a[8:1] ^ a[16:9]``. Every history starts at 0 after the init
sweep. The prediction uses the history as it stands. When a block retires,
each slot that trains the corrector shifts its outcome into the block's
history, slot 0 first: ``l' = ((l << 1) | t) mod 2^16``. This happens whether
or not the counters were trained. Global and path history are those of the
previous sections, before the block.

The RTL writes the history when the FTQ's update of the block is accepted.
The new history is held in a register for one cycle and written to the table
in the next, so the update handshake drives one flop and not the write
enables of all 256 rows, which had put it on a path that missed 2.6 ns. A
prediction or an update that reads the same entry while the write is held
takes the held history, so every read sees the table as if the write had
been made at once.

Loop predictor
--------------

The loop predictor learns conditional branches that are taken a fixed number
of times in a row and then fall through once. Taken continues the loop and
not taken leaves it. We only track a conditional branch that sits in a BTB
slot, so a branch is named by the block that holds it and its slot offset.

The table has 64 entries in 16 sets of 4 ways, and entry ``e`` is
``4 * set + way``. For a slot with offset ``o`` in the block that starts at
``a``:

- set: ``a[8:5]``
- tag: ``{o, a[20:9] ^ a[32:21]}``, 17 bits with ``o`` on top

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - field
     - bits
     - meaning
   * - valid
     - 1
     - the entry holds a branch
   * - tag
     - 17
     - as above
   * - trip
     - 10
     - taken outcomes between two exits, as last seen
   * - iteration
     - 10
     - taken outcomes since the last exit or the allocation
   * - confidence
     - 2
     - exits in a row that matched ``trip``, saturating at 3
   * - age
     - 3
     - replacement protection

After the init sweep every entry is invalid.

Prediction
~~~~~~~~~~

A slot is tracked when it is considered for the block (valid, offset at least
``a[4:1]``) and its kind is ``CTI_COND``. It hits entry ``e`` when ``e`` is
in the slot's set, valid, and holds the slot's tag. The entry is confident
when its confidence is 3. A confident entry predicts not taken when the
speculative iteration equals ``trip`` and taken otherwise, and this direction
replaces the one from the tagged tables and the corrector for that slot. An
entry that is not confident leaves the direction alone.

The model predicts from its own table, in which the iteration already counts
every older branch. The RTL takes the speculative iteration from the overlay
described below, or from the trained table when the overlay does not hold the
entry.

Update at retire
~~~~~~~~~~~~~~~~

A tracked slot whose branch was executed in the retired part of the block
updates the table. When both slots of a block do, slot updates are applied
one after the other in offset order, both in the same set. For a hit:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - outcome
     - new state
   * - taken, iteration 1023
     - the entry becomes invalid
   * - taken
     - iteration + 1
   * - not taken, iteration equal to ``trip``, ``trip`` above 0
     - confidence + 1 (saturating at 3), age 7, iteration 0
   * - not taken, otherwise
     - ``trip`` takes the iteration, confidence 0, iteration 0

An entry with ``trip`` 0 never gains confidence, because a branch that falls
through every time is no loop and one that is taken once in a while would
then be predicted taken after each taken outcome.

A miss allocates only when the branch was not taken and its final prediction
was taken, which is a loop exit predicted as one more pass. The victim is the
lowest invalid way of the set, or else the lowest way with age 0. The new
entry holds the tag, ``trip`` 0, iteration 0, confidence 0 and age 7. When
there is no victim, the age of every way in the set goes down by one
(saturating at 0) and nothing is allocated. A mispredict cuts its block, so a
block allocates at most once.

Speculative overlay
~~~~~~~~~~~~~~~~~~~

The RTL trains its table at commit, so the iterations of loops in flight are
kept in a small overlay of 4 slots. Each slot holds a valid bit, an exact bit,
the entry number, its tag and an iteration. Slots are kept in recency order,
the newest first.

Every block in s2 applies each tracked slot that hits and lies on the
predicted path (no slot before it is predicted taken), in offset order:

1. The base is the iteration of the overlay slot that names the entry, or
   the trained iteration when none does.
2. The new iteration is ``min(base + 1, 1023)`` for a taken prediction and 0
   for a not-taken one.
3. The overlay slot that names the entry, or else the first invalid slot,
   or else the last slot, is removed, the slots in front of it move back by
   one place, and the entry takes the front slot with the new iteration. The
   exact bit is set by a not-taken prediction and otherwise kept. A new slot
   starts with it clear.

The overlay as it stood before the block, together with the block's tracked
hits (entry, tag and offset), is checkpointed under the block's FTQ index. A
mispredict, an early redirect or a flush that keeps a block X rebuilds the
overlay from X's checkpoint:

1. Slots whose entry is no longer valid with the same tag become invalid
   where they stand.
2. X's tracked hits with an offset up to X's end after the cut are applied
   as in s2. The hit at the end offset takes the block's end direction and
   the others are not taken. An end at position 15 that is not taken also
   covers a hit at offset 16.

A block also clears the exact bit of every overlay slot whose branch lies
in the block's own window (same set and hash) at an offset that the block
covers, from ``a[4:1]`` to its end as above, and that the block did not
apply. The branch has then run in a block whose BTB entry did not hold it,
so the overlay missed an outcome that the model counts. This is applied in
s2 after the advance, with the predicted end (a block with no taken slot
covers offset 16), and in a rebuild after step 2, with the end after the
cut.

A flush that keeps no uncommitted block empties the overlay. A trained entry
that is allocated or invalidated makes the overlay slots naming it invalid. The
overlay only steers predictions, so a loop that drops out of it predicts
from the trained iteration, which costs accuracy but nothing else.

An exact slot has counted every taken prediction of its branch since a
not-taken one, so it holds the iteration that the model has for the same
branch. After every restart the check compares each overlay slot that is
valid and exact, naming entry ``e`` with tag ``T`` and iteration ``i``, with
the model's state after the redirecting branch. When the model's entry ``e``
is valid, holds ``T`` and has a confidence of 1 or more, its iteration must
be ``i``. Other slots are not compared, because the two tables can allocate
at different times. The comparison also assumes that the model found the
branch in a BTB slot of every block that ran it since its last exit. The
RTL side of that assumption is kept by the exact bit.

Indirect predictor
------------------

The indirect predictor gives the target of an indirect jump (``CTI_IND``)
or an indirect call (``CTI_IND_CALL``). Returns keep the return stack. It has
four tagged tables of 512 entries, looked up with the block's start PC ``a``
and the history before the block. Table ``i`` (1 to 4) uses the folds of
tagged table ``j = 2i``, so its history lengths are 9, 25, 74 and 218. With
``FI``, ``FT0`` and ``FT1`` the index and tag folds of table ``j`` and ``p``
the path history:

- index: ``a[9:1] ^ a[18:10] ^ FI[8:0] ^ FI[10:9] ^ p[i+7:i-1]``, 9 bits
- tag: ``(a[18:10] ^ FT0 ^ (FT1 << 1)) mod 2^9``, 9 bits

Narrower values are zero-extended before the exclusive or, and wider ones
are cut to 9 bits.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - field
     - bits
     - meaning
   * - valid
     - 1
     - the entry holds a target
   * - tag
     - 9
     - as above
   * - target
     - 47
     - bits 47 to 1, sign-extended from bit 47 as in the BTB
   * - counter
     - 2
     - confidence in the target, saturating at 3
   * - useful
     - 1
     - the entry gave a correct target

After the init sweep every entry is invalid.

Prediction
~~~~~~~~~~

An entry hits when it is valid and holds the table's tag. The provider is
the hitting table with the highest number. When the first taken slot of a
block has kind ``CTI_IND`` or ``CTI_IND_CALL``, the block's target is the
provider's target, or the slot's BTB target when no table hits. The counter
does not gate the provider.

Update at retire
~~~~~~~~~~~~~~~~

A block whose retired part ends with a taken ``CTI_IND`` or ``CTI_IND_CALL``
transfer to ``t`` updates the tables. Provider and entries are those read
at the block's prediction, and useful bits are read at the update. The model
predicts and updates at retire, so for it the two are the same. The
predicted target of the transfer is the block's target when the block was
predicted to end taken at the transfer's offset, and there is none otherwise.

1. With a provider whose target is ``t``, its counter goes up by one
   (saturating at 3) and its useful bit is set. With a provider whose target
   differs and a counter of 0, the target becomes ``t``. With a provider
   whose target differs and a higher counter, the counter goes down by one.
2. When the predicted target is not ``t``, or there is none, one entry is
   allocated in a table above the provider (any table without one). A table
   qualifies when its entry is invalid or has a useful bit of 0. The entry
   goes to the lowest qualifying table, or to the second lowest when the
   skip bit is set and two or more tables qualify. It holds the tag, target
   ``t``, counter 0 and useful bit 0, and the skip bit flips. When no table
   qualifies, the useful bits of the tables above the provider are cleared
   instead.

The skip bit is one bit for the whole predictor, zero after reset. Without
it, two blocks whose contexts share an index in the lowest free table evict
each other there on every miss and never reach the tables above.

The RTL skips a write that would not change an entry.

Branch target buffer
--------------------

The BTB holds 4,096 entries in 1,024 sets of 4 ways, one entry per block
start PC. The start offset ``a[4:1]`` is in both the set and the tag. Blocks
that start at different halfwords of one window (after restarts into the
middle of it) therefore fall into sets 64 apart and do not evict each other.

- set: ``a[14:5] ^ a[24:15] ^ (a[4:1] << 6)``
- tag: ``{a[4:1], a[38:25]}``, 18 bits
- slot: valid, offset of the branch's last halfword (0 to 16), kind, and
  target bits 47 to 1. A predicted target is sign-extended from bit 47.

Valid slots come first and are kept in increasing offset order, so a lone
slot sits in slot 0. When a block retires its entry is rewritten from the
entry as predicted:

1. A slot that predecode found holding no such branch is removed.
2. If the block ended with a taken transfer whose offset matches a slot, that
   slot takes the transfer's kind and target.
3. If it ended with a taken transfer that matches no slot, the transfer is
   inserted. It takes a free slot if there is one. Otherwise it replaces slot
   1 when its offset is above slot 0's, and it becomes slot 0 (slot 0 moving
   to slot 1) when it is below.
4. Slots are kept in offset order.

Only the retired part of a block counts. A slot past the point where a
mispredict cut the block is kept as it is, and so is a slot whose branch has
another kind than recorded, unless the block ends with a taken transfer at
its offset (rule 2).

An entry that hit is written back in its own way, and skipped when nothing
changed. An entry that missed is allocated only when a transfer is inserted,
into the lowest invalid way of the set, or else into the way named by a 2-bit
round-robin counter shared by all sets, which starts at zero after reset and
advances after every such replacement. An entry left with no valid slot is invalidated.

Slot corrections
~~~~~~~~~~~~~~~~

An early redirect that finds the predicted-taken slot wrong corrects that
slot in the BTB when it is raised, whether its block is then kept or
dropped. Predecode finds three such cases (Decode, Early redirect):

- the slot lies below the block's first instruction, so the block is empty
- the slot's offset is not the last halfword of a control transfer
- the slot's transfer has another return-stack action than the slot's kind

The correction acts on the entry of the block's start ``a`` and on its slot
at the block's predicted end offset. In the first two cases that slot is
removed, a valid slot 1 moves to slot 0, and an entry left with no valid
slot is invalidated. In the third case the slot takes the transfer's kind
and the block's predicted target. An entry changes only if it holds the tag
of ``a`` and a valid slot at that offset when the correction is written.
A correction allocates no entry, leaves the other slot and the round-robin
counter alone, and trains no other table of the model. In the RTL it also
clears the matching micro-BTB entry (Micro-BTB).

The correction is not the block's update. A kept block still updates every
predictor exactly once, at commit and in commit order, and its rewrite by
rules 1 and 2 gives the same slot again. A dropped block updates no
predictor, so the correction is all that it leaves behind.

The model applies the rule on the correct path. When it drops an empty
block, it removes the predicted-taken slot from the entry of the block's
start as above, before it predicts the next block. A kept block needs
nothing new in the model, because the rewrite at close gives the same
entry. The RTL also corrects slots that it finds on wrong paths and for
blocks that are dropped later, which the model never sees, so the two BTBs
can differ after such a path.

In the RTL the FTQ registers the correction (start, predicted end offset,
kind and target of the redirect) at the request edge, and the BTB holds one
correction, which it writes ahead of the next commit update. A correction
that arrives while another one waits is dropped, which at worst costs that
slot one more early redirect.

Micro-BTB
---------

The micro-BTB gives the next block's start in the same cycle as ``a``. It
holds 32 entries, fully associative, each with a tag ``a[23:1]``, the end
offset, the kind and the target of a taken block, and a 2-bit useful counter.
A miss assumes the block is not taken.

Every block that reaches s2 updates it:

- final prediction taken and the entry hit with the same end, kind and
  target: the useful counter counts up, saturating at 3
- final prediction taken and the entry hit with another end, kind or target:
  the end, kind and target are rewritten
- final prediction taken and no hit: the lowest invalid entry, or with none
  invalid the lowest entry with a useful count of 0, is allocated with a count
  of 0. If there is none, the entry named by a 5-bit round-robin pointer
  counts down by one and the pointer advances. Invalid entries go first
  because a new entry starts at 0, so each allocation would otherwise evict
  the one made just before it
- final prediction not taken and the entry hit: the entry is invalidated

A BTB slot correction (Branch target buffer, Slot corrections) also
invalidates the entry of the block's start whose end offset is the corrected
slot's. Such a block is kept on a BTB miss when its kind is unconditional, so
without this it would predict the removed slot again.

A loop of up to 32 taken blocks therefore stays resident, and a larger loop
keeps most of its blocks rather than evicting all of them in turn.

The model does not keep a micro-BTB, because its contents depend on the
timing of s2. Where the RTL keeps a right micro-BTB block on a BTB miss, the
model predicts a fall-through and is redirected by the transfer, so it starts
its next block at the same target and both form the same blocks. Neither
considers a conditional slot in such a block.

Return stack
------------

The architectural return stack has 32 entries of 64 bits and a 5-bit pointer
``tos``, circular by depth, with no overflow or underflow detection. After
reset every entry and ``tos`` are zero. With return address ``r = b + 2``:

.. list-table::
   :header-rows: 1

   * - kind
     - action
   * - ``CTI_CALL``, ``CTI_IND_CALL``
     - push: ``tos = tos + 1``, then ``stack[tos] = r``
   * - ``CTI_RET``
     - pop: the prediction is ``stack[tos]``, then ``tos = tos - 1``
   * - ``CTI_RET_CALL``
     - pop, then push
   * - others
     - none

A ``jal`` or ``jalr`` whose rd is x1 or x5 is a call. A ``jalr`` whose rs1 is
x1 or x5 and whose rd is not a link register is a return. A ``jalr`` whose rd
and rs1 are both link registers is a return and call when they differ, and a
call when they are the same. Every other ``jalr`` is ``CTI_IND`` and every
other ``jal`` is ``CTI_JUMP``.

The RTL keeps a committed copy advanced at commit and the speculative pushes
of blocks in flight, and restores the exact view of a redirecting block,
including after overflow and wrong-path pops and pushes.

State after a redirect
----------------------

The state at a control transfer or retired micro-op X is global history,
path history and the return stack after every instruction up to and including
X. After a mispredict of X, or a flush whose last retired micro-op is X, the
RTL shows exactly this state when the first block of the new path is in s0.
The loop overlay is compared with the model as given under Loop predictor.
