Predictor
=========

The predictor turns one start PC a cycle into a fetch block for the FTQ. It
runs three stages. In s0 the PC register is looked up in the micro-BTB, the
FTQ entry is allocated with the history checkpoint before the block, and the
BTB and base table addresses are set up. In s1 the SRAM data returns and the
BTB tags are compared. In s2 the block is formed from the BTB entry, the base
counters and the RAS top, written to the FTQ, and compared with what s0
assumed. A difference overrides s0 in the same cycle, so the block in s1 and
the one that s0 would have sent are lost (two bubbles).

``clw_bp`` holds the pipeline and instantiates its table units. We put
``clw_npc``, ``clw_btb`` and ``clw_tage`` inside ``clw_bp`` rather than in
``clw_ifu``, because every link between them is stage-internal (s0
addresses, s1 data, an update port shared in one cycle) and none is seen by
another unit. The observation points keep their names in ``clw_bp``.

.. list-table::
   :header-rows: 1
   :widths: 24 36 40

   * - module
     - contents
     - storage
   * - ``clw_bp``
     - stage registers, block formation, override, update handshake
     - flops
   * - ``clw_npc``
     - PC register, next-PC priority, 32-entry micro-BTB
     - flops
   * - ``clw_ghist``
     - speculative and committed history, 1,024-bit buffer
     - flops
   * - ``clw_hist_shift``, ``clw_fold``
     - one taken transfer applied to a checkpoint
     - none
   * - ``clw_btb``
     - 4,096-entry BTB, update state machine, init sweep
     - 8 ``clw_ram_1p`` of 512 x 130
   * - ``clw_tage``
     - s0 hashes, s1 tag compare, s2 provider selection, metadata
     - flops
   * - ``clw_tage_base``
     - 8K base counters, two update lanes, init sweep
     - 2 ``clw_ram_1p`` of 256 x 32
   * - ``clw_tage_table``
     - one tagged table in two banks, bank request multiplexer
     - 2 ``clw_ram_1p`` of 512 x 34
   * - ``clw_tage_select``
     - provider, alternate and hand-over of one slot
     - none
   * - ``clw_tage_update``
     - tagged update engine, use-alternate counter, useful reset sweep
     - flops, with a mark per row of every table (10 x 512)
   * - ``clw_loop``
     - 64-entry loop predictor, overlay and its checkpoints
     - flops, 2 ``clw_ram_1r1w`` of 24 x 176
   * - ``clw_ittage``
     - indirect predictor hashes, provider, update and useful bits
     - flops
   * - ``clw_ittage_table``
     - one indirect table in two banks with a waiting write
     - 2 ``clw_ram_1p`` of 256 x 59
   * - ``clw_sc``
     - statistical corrector, local history, 16 threshold buckets, update
       job, init sweep
     - 2 ``clw_ram_1p`` of 256 x 96, 7 of 256 x 24, 256 x 16 local history
       in flops
   * - ``clw_sc_table``
     - one corrector table and its port multiplexer
     - one ``clw_ram_1p``

Ports
-----

``clw_bp`` uses the link names of the microarchitecture notes. Beyond those
it has the following ports.

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - port
     - dir
     - meaning
   * - ``boot_pc``
     - in
     - start of the first block, loaded into s0 until ``ifu_init_done``
   * - ``btb_ifu_init_done``
     - out
     - the BTB sweep has ended (512 cycles after reset)
   * - ``tage_ifu_init_done``
     - out
     - the base and tagged table sweeps have ended (512 cycles after reset)
   * - ``perf_override``
     - out
     - one-cycle pulse with each s2 override

Next PC
-------

The PC register takes, in priority order:

1. ``boot_pc`` while ``ifu_init_done`` is low
2. ``rec_bp_restart.pc``
3. the s2 target on an override
4. the micro-BTB target on a hit, when s0 allocates
5. the next aligned window, when s0 allocates

s0 allocates one entry when ``ifu_init_done`` is set, ``ftq_bp_room`` is not
0, and ``rec_bp_hold``, a forced update, ``rec_bp_restart.valid`` and an
override are all clear. The block goes out as A of the allocation pair, with
its checkpoint row in ``ckpt[1]`` and ``ckpt[0]`` idle, and its s2 record at
index 0 of ``bp_ftq_pred_s2``. The SRAM reads wait for every term but the override, which comes
late in the cycle. A read whose block is overridden is simply dropped.

Note that s0 allocates nothing in an override cycle. The FTQ then drops only
the s1 block, and it may equally give the drop priority over an allocation.

Block formation
---------------

The rules of the prediction notes apply as written. A slot is seen when the
BTB hit, the slot is valid and its offset is at least ``a[4:1]``. A
conditional slot is taken when ``tage_bp_pred_s2[s].taken`` is set, after
the corrector and the loop predictor have had their say. Every other seen
slot is taken. The first taken slot by offset ends the block, and a return
takes ``ras_bp_top`` as its target.

The s2 block overrides when its direction differs from the s0 assumption,
or when both are taken and the end offset or the target differs. A micro-BTB
miss assumes a not-taken block that ends at position 15.

On a BTB miss the s2 block is the micro-BTB block when s0 followed an
unconditional micro-BTB hit (``keep_s2``), as the prediction notes say. Its
target is picked from the return stack, the indirect predictor or the s0
assumption by the kind carried from s0, and it overrides only when that
target differs from the assumption. A restart into the middle of a window
whose BTB entry has been evicted therefore keeps its zero-bubble prediction.
``keep_s2`` depends on registers only, so it adds one multiplexer level to
the end, target and override outputs and nothing to the direction path.

Each slot's target (BTB, indirect or RAS) and its compare with the s0
assumption are formed before the directions are known. The TAGE provider,
the corrector and the loop predictor then only pick the first taken slot and
its precomputed override bit, so the 64-bit compare is off the s2 direction
path.

``bp_ftq_pred_s2.slots`` carries the BTB slots as read, with ``taken`` set
for seen slots predicted taken. ``bp_ras_op_s2`` is valid with every s2 block
and pushes ``window + 2 * (end + 1)``. ``bp_ftq_pred_s2.meta`` holds one
record per predictor, and the FTQ returns it with the update without looking
into it.

History
-------

Global history lives in a 1,024-bit circular buffer with a pointer to the
newest bit. A taken transfer writes ``g1`` at ``ptr + 1`` and ``g0`` at
``ptr + 2`` and moves the pointer by two. The checkpoint
(``clw_hist_ckpt_t``) holds the pointer, path history and the 30 folds, but
no buffer bits. The bits behind a checkpoint stay valid because wrong-path
writes only land ahead of its pointer and fewer than 384 bits are ever in
flight.

The folds are updated with the incremental formula of the prediction notes.
Each update needs ``h[L-1]`` and ``h[L-2]`` of every table, which are 20 reads
of the buffer at fixed distances behind a pointer. We keep three sets of
these reads:

- s0 and restart share one set, because a restart cycle never advances s0.
  The bits read for the s0 block travel with it to s2.
- an override uses the bits carried with the s2 block, so it needs no reads
  of its own
- the committed copy has two sets, at its pointer and one step past it,
  for the two commits of a cycle

The speculative state takes, in priority order:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - event
     - new state
   * - restart, ``use_committed``
     - the committed copy, including both commits of the same cycle.
       ``apply_taken`` is ignored
   * - restart
     - ``rec_bp_restart.ckpt``, with one transfer from ``branch_pc`` to
       ``target`` when ``apply_taken`` is set
   * - override
     - the s2 block checkpoint, with its taken transfer if any
   * - s0 allocates on a micro-BTB hit
     - the s0 state with the assumed transfer

The committed copy (pointer, path and folds) takes the transfer of every
committed block with ``taken`` set, that of ``ftq_bp_commit[0]`` first and
then that of ``ftq_bp_commit[1]``. The second transfer drops the bits read
one step past the pointer when the first block was taken, and those at the
pointer otherwise, so neither read waits for the first shift. The recovery
unit sets ``use_committed`` for a flush that keeps no uncommitted block, and
the committed copy then equals the state after the last retired micro-op.
Other flushes come with the checkpoint and end of the last kept block.

Micro-BTB
---------

Each of the 32 entries holds a valid bit, a 2-bit useful counter, the tag
``a[23:1]``, the end offset, the kind, target bits 63 to 1, and ``b[16:1]``
of the taken transfer, so s0 forms the history update without an adder. The
kind travels with the s0 block to s2, which needs it on a BTB miss.
Training allocates only on a miss, so at most one tag matches, and s0 reads
the hit entry through an AND-OR tree without a priority encoder. The checker
asserts that the match is one-hot.

Training runs one cycle after s2, from a register, to keep the CAM compare
off the s2 path. It looks the block up again, so an entry changed by an older
block in the meantime is seen. The replacement follows the prediction notes,
with invalid entries taken before unused ones. The table is written at the
end of the training cycle, so the training record is also forwarded to the
s0 lookup of that cycle. A lookup whose tag equals the record's takes the
record's direction, end, kind and target instead of the table's. A one-block loop
therefore hits after one override, and longer loops take one per block. A
taken record that finds no free entry is forwarded all the same, so its
block hits once and then misses.

Branch target buffer
--------------------

The 1,024 sets are split by set bit 0 into two banks of 512 rows. Each bank
has one ``clw_ram_1p`` per way, so a write touches one way and leaves the
other three as they are. An entry is 130 bits.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - field
     - bits
     - meaning
   * - tag
     - 18
     - ``{a[4:1], a[38:25]}``
   * - slot 1, slot 0
     - 56 each
     - valid, offset (5), kind (3), target bits 47 to 1

An entry is valid when either slot is. Invalid slots are stored as zero,
so the sweep writes zero everywhere.

We read "slots are kept in offset order" as valid slots first, so after
false slots are removed a lone slot moves to slot 0. Base counters stay with
their slot index.

The rewrite of the entry as predicted is computed from ``ftq_bp_update`` as
it is accepted. When it changes nothing, the update is done in that cycle
and takes no bank cycle. Otherwise the set is read and the rewrite is applied
again, to the entry that holds the block's tag as read. Slots that predecode
found false are then matched by offset. Blocks that were in flight together
all predict from the same entry, so without this second rewrite the update
of a later block would undo a slot that an earlier one inserted. The model
updates with no delay and never sees this case. The entry is written

- into the way that holds the tag, unless the rewrite leaves it unchanged
- into its own way for a hit whose tag has gone since
- for a miss, into the lowest invalid way or else the round-robin way, which
  alone advances the round-robin counter

Finding the tag first also keeps a missed block that an older update has
just allocated from taking a second way, so a set never holds a tag twice.
A changed entry therefore costs a read and a write.

A slot correction from an early redirect (``ftq_bp_fix``, Prediction,
Branch target buffer, Slot corrections) waits in one register and takes the
update engine ahead of the next commit update, with ``btb_bp_update_ready``
low while it waits. It reads the set like an update, finds the entry by its
tag and writes it only if a slot at the corrected offset is still there. It
never allocates, so it takes no victim. The micro-BTB clears the entry of
the same start that ends at that offset in the cycle the correction arrives.

The BTB is held twice (Microarchitecture, Two blocks a cycle, Table
copies), 16 RAMs and 160 macros in all. Copy A is read through
``bp_btb_req_s0`` and copy B through ``bp_btb_copy_b_req_s0``, each with its
own bank select and tag compare. The update engine reads copy A only. Its
write goes to copy A and, at the same edge, into the lag register of that
bank of copy B, which writes copy B in the first later cycle in which the
copy B read leaves the bank free. A write of copy A waits while the lag
register of its bank is full. A waiting engine step and a lag write that
have waited 16 cycles both assert ``btb_bp_force``. The engine's wait count
stops at 16, so the force stays up until its step goes.

Of an update pair, the BTB takes the second block with the first only when
the second's rewrite as predicted changes nothing, so the engine still works
on one block at a time. ``btb_bp_update_take`` is 0 when the first block
cannot be taken, which is the ready of a single update, 2 when the second is
offered and can go with it, and 1 otherwise. ``btb_bp_insert`` and
``btb_bp_insert_slot`` are given for both blocks.

Base table
----------

Bank ``s`` holds the counters of slot ``s``, 16 to a row, so index
``{a[12:1] ^ a[24:13], s}`` selects bank ``s``, row ``idx[11:4]`` and column
``idx[3:0]``. Both banks are read by every prediction, so an update gets a
bank only in a cycle that s0 leaves free or takes by force. Each bank has an
update lane built to need as few of those cycles as it can.

- The lane keeps the last row it read or wrote, with its changes. Only the
  lane writes its bank, so this copy is exact. An update of that row is
  applied to the copy in the cycle it is accepted, and the row is written
  back once for all of them.
- An update of another row starts only when the counter in the metadata
  would change, so a trained loop costs no bank cycles. The lane then writes
  back its dirty row, if any, and reads the new one. A prediction read of the
  same row serves as that read.
- A prediction of the lane row takes the counter from the lane copy, and a
  prediction of a counter whose new value is known while its row is being
  read takes that value. A new conditional thus predicts from its new
  counter at once, as it does in the model.

An insertion of a conditional into slot ``p`` sets counter ``p`` to 2 and
wins over training of the same slot.

The counter in the metadata can be stale. In a loop, every block in flight
reads the counter at 3, the exit moves it to 2, and the updates of the
iterations after the exit would then skip the step back to 3, because their
metadata still says 3. Each lane therefore counts its counter changes and
keeps the last 8 counters changed. The metadata carries the count seen by the
read. The counter is trusted only if no change since then (counted modulo
256, which is more than the blocks in flight) names it. Otherwise the lane
reads the row, which it also does when more than 8 changes have passed. An
update of a counter that a waiting update has not changed yet is held back
until that one is done.

Tagged tables
-------------

Each tagged table is two banks of 1,024 entries, one ``clw_ram_1p`` of
512 rows by 34 bits each, which maps to two ``fakeram7_256x34`` macros. An
entry is 17 bits, ``{tag, ctr, u}`` with the tag in 12 bits whatever the
table's width (the unused high bits stay zero). Entry ``I`` sits in bank
``I[0]``, row ``I[10:2]``, bits ``17 * I[1]`` upwards. The two slots of a
block therefore read the same row in both banks of a table, and bank
``H_i[0] ^ s`` serves slot ``s``.

- **s0.** ``H_i`` and ``G_i`` of all ten tables are formed from the PC
  register and the s0 checkpoint, and row ``H_i[10:2]`` is read in all 20
  banks. These are XORs of registered values, so the banks see their address
  after three gate levels.
- **s1.** Each table picks the entry of each slot by ``H_i[1:0]`` and
  compares its tag. A row that the update engine holds (Update engine) is
  taken from there instead of the bank. The hit bits, counters and useful
  counters are registered.
- **s2.** ``clw_tage_select`` finds provider and alternate of each slot with
  two priority encoders over the ten hit bits, and muxes counters by one-hot
  AND-OR trees. The same module computes, for either outcome, whether the
  update would change anything (the ``quiet`` bits below).

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - port
     - dir
     - meaning
   * - ``tage_ifu_init_done``
     - out
     - both sweeps have ended
   * - ``bp_tage_req_s0``
     - in
     - s0 reads every bank this cycle
   * - ``bp_tage_pc_s0``
     - in
     - block start ``a``
   * - ``bp_tage_hist_s0``
     - in
     - checkpoint before the block (path and folds are used)
   * - ``bp_tage_valid_s1``
     - in
     - the s1 block moves to s2 (s2 register enable)
   * - ``tage_bp_pred_s2``
     - out
     - per slot ``taken``, ``ctr``, ``weak_ctr`` and ``conf`` as the prediction
       notes hand them to the corrector
   * - ``tage_bp_meta_s2``
     - out
     - ``clw_tage_meta_t`` of the s2 block
   * - ``bp_tage_update``
     - in
     - ``ftq_bp_update`` is accepted this cycle. Asserted only while
       ``tage_bp_update_ready`` is high
   * - ``ftq_bp_update``
     - in
     - update record with the metadata as given at s2
   * - ``btb_bp_insert``, ``btb_bp_insert_slot``
     - in
     - the BTB inserts a branch, for the base counter rule
   * - ``tage_bp_update_ready``
     - out
     - the update offered now can be accepted. It depends on
       ``ftq_bp_update`` and ``btb_bp_insert``, so both must already carry
       the offered update
   * - ``tage_bp_force``
     - out
     - an update has waited 16 cycles for a bank
   * - ``tage_bp_busy``
     - out
     - a base lane waits for a row read, the tagged engine has a block in
       progress, or a wrap of the allocation count waits for the sweep
       before it

A lookup gives exactly the model's values when no update is accepted and
``tage_bp_busy`` stays low from its s0 cycle to its s2 cycle. Otherwise it
may see tables that the model has already updated.

Metadata
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - field of ``clw_tage_meta_t``
     - contents
   * - ``base_ctr``, ``base_writes``
     - base counters as read and the base lane change counts (Base table)
   * - ``index``
     - ``H_i`` of each table
   * - ``tag``
     - ``G_i`` of each table, zero-extended to 12 bits
   * - ``writes``
     - tagged entry changes made before the read, modulo 256
   * - ``taken``
     - ``tp`` of each slot
   * - ``provider``
     - provider ``P`` of each slot, one-hot over the ten tables, zero for the
       base table
   * - ``quiet``
     - per slot and outcome, set when update steps 1 to 5 change nothing

Update engine
~~~~~~~~~~~~~

``clw_tage_update`` takes one block at a time and accepts a new one only
when it is idle. A block whose trained slots all have their ``quiet`` bit
set for the outcome, and whose ``writes`` equals the current change count,
is done in the cycle it is accepted. A trained loop therefore costs no bank
cycles.

The engine keeps one row of each table (both banks) in flops, with a dirty
bit per bank. This row is newer than the banks, so an s1 read of the same
row takes it instead of the bank data. Any other block goes through these
steps:

1. When every table's row is cached, the engine goes straight to step 3.
2. Otherwise, when a cached row that the block replaces holds changes, it
   writes the dirty cached rows back, all banks in one cycle. It then reads
   the rows of both slots in all 20 banks in one cycle. Both need cycles
   that s0 leaves free.
3. In one cycle it compares the tags in the metadata against the rows, finds
   provider and alternate again and applies the update rules to the entries
   as they stand. ``tp`` comes from the metadata, and so does the provider
   above which step 5 allocates. The use-alternate counter
   and the allocation count move here, and the new rows replace the cached
   ones, dirty where they changed.

Dirty rows also go back in any idle cycle without a prediction read. A
block of a loop that keeps training the same entries thus costs two cycles
and no bank access.

Every step 3 that changes an entry adds one to the change count. When the
count shows no change since the prediction, the entries as they stand are
the ones the prediction saw, so the update equals the model's. Otherwise an
entry may have been replaced or trained in the meantime. Finding the
provider again keeps the update off an entry that another branch now owns.
Allocation still starts above the provider as predicted. Otherwise, when
several blocks of one mispredicted branch are in flight, each finds the
entry that the previous one allocated and allocates one table higher,
which evicts entries of other branches.

Useful reset
~~~~~~~~~~~~

When the allocation count wraps in step 3, the useful counters of every
table are halved by a sweep over the 512 rows, and the engine goes on taking
blocks. The sweep reads a row in all 20 banks, halves the counters in the
next cycle and writes the row back in a third, skipping the write when every
counter was already 0. Blocks keep priority on the banks. The sweep takes
only cycles that s0 and the engine leave free and never raises
``tage_bp_force``, because a forced cycle just after a restart would delay
the restart block by a cycle.

Each table keeps a mark per row, cleared when a sweep starts and set once
the row holds halved counters. The rows in the engine cache are halved in
place and marked when the sweep starts. Until a row is marked, its bank copy
is stale, and every reader halves it on the way:

- an s1 lookup that reads it from the bank (``update_table_halve_s1``)
- step 3, which then caches the halved and updated row, dirty against the
  bank, and marks it

The sweep skips a marked row, and it drops its write for a table whose row
step 3 decides in the same cycle, because the engine cache then holds the
newer copy. A lookup or an update thus sees exactly the counters of a
halving at once, whatever the sweep has reached, as the prediction notes
require. The change count moves when a sweep starts.

A sweep needs 512 to 1,024 free bank cycles. If the count wraps again
before the sweep ends, the engine holds its next block
(``tage_bp_update_ready`` low) until the sweep ends and starts the next
one. With the period of 4,096 allocations this needs at least 2,048 blocks
during one sweep. The useful reset runs of ``make test_top`` check that no
update is ever held this way (Verification, Run list).

Statistical corrector
---------------------

``clw_sc`` holds the nine corrector tables, one ``clw_ram_1p`` each, with
both slots of an index in one row. A bias row of 96 bits holds the 8 columns
of both slots, and a GEHL row of 24 bits holds two adjacent indices of both
slots (row ``i[8:1]``, column ``i[0]``). Every table has 256 rows, so one
sweep of 256 cycles clears the tables and the local history together.

The corrector follows the predictor stages:

- s0 reads the local history of the block from flops, forms the nine row
  addresses and reads every table
- s1 sums the seven GEHL counters of each slot and, for each of the eight
  bias columns, the two bias counters. The bucket thresholds are read here
- s2 finishes the sum of all eight columns and compares each with the
  threshold while TAGE selects its provider. TAGE's direction and confidence
  then only pick one of eight results

The result reverses the TAGE direction of a conditional slot before the loop
predictor's override. The metadata (``clw_sc_meta_t``) keeps the sum of the
picked column, the column itself, the four global indices, the row of bias
table 1 and the local history as read. The update recomputes the other
indices from the start PC.

At update, the local history and the bucket counters and thresholds change
in the cycle the block is accepted. When a slot needs training, the block
also starts a job that reads the nine rows, steps the counters of both slots
and writes back the rows that changed. One job runs at a time, so jobs keep
the commit order. A block that needs a job is not accepted while another job
is running, except in the cycle that job writes. Blocks that need none are
accepted at any time.

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - port
     - dir
     - meaning
   * - ``sc_ifu_init_done``
     - out
     - the sweep has ended, 256 cycles after reset. Prediction and update
       must wait for it
   * - ``bp_sc_req_s0``
     - in
     - s0 reads the tables with ``bp_sc_pc_s0`` and ``bp_sc_ckpt_s0``
       (only ``recent`` and ``path`` are used)
   * - ``bp_sc_advance_s1``
     - in
     - the block read in the previous cycle moves to s2
   * - ``tage_sc_dir_s2``, ``tage_sc_conf_s2``
     - in
     - TAGE direction and confidence of each slot, in s2
   * - ``sc_bp_reverse_s2``
     - out
     - per slot, the sum clears the threshold against the TAGE direction
   * - ``sc_bp_meta_s2``
     - out
     - metadata of the s2 block, valid in the same cycle
   * - ``bp_sc_update``, ``ftq_bp_update``
     - in
     - a block accepted for update, with ``meta.sc`` as given at s2
   * - ``sc_bp_update_ready``
     - out
     - the offered block can be accepted. It depends on the block
   * - ``sc_bp_force``
     - out
     - a job has waited 16 cycles for a free table cycle, and s0 must not
       read in this cycle

A prediction read wins every table cycle, so a job moves only in cycles
with ``bp_sc_req_s0`` low. Without prediction reads a job writes in the
third cycle after its block is accepted, so a prediction made four cycles
after the update sees it. The local history and thresholds are seen by the
next cycle's read. A testbench that checks against the model can therefore
predict one block, update it, and leave ``bp_sc_req_s0`` low for three
cycles before the next prediction.

Thresholds are compared with the sum in the metadata when the block is
accepted. The model compares at once, and the threshold may have moved in
between. This can only change which blocks train, never the counter rule.

We measured what the corrector gains with ``clw_harness`` on the 32 suite
runs, once as built and once from local builds, not committed, in which
neither the RTL nor the model lets the corrector reverse TAGE. The corrector
took the suite from 9.067 to 8.678 MPKI in the RTL and from 8.839 to 8.416
in the model, so it widens the gap from +2.6% to +3.1%. Nearly all of the
difference is in ``search`` (140 fewer mispredicts against 261 in the model)
and ``tree`` (208 against 289). Both walk data structures whose branches are
predicted many blocks before the previous outcome of the same block commits,
so the local history they read is older than the model's.

Loop predictor
--------------

``clw_loop`` keeps the 64 trained entries in flops, 43 bits each, with the
fields and rules of the prediction notes. Every stage holds two blocks, the
older at index 0, which in the paired predictor are B of one search and A of
the next (Microarchitecture, Two blocks a cycle). Each block takes the path
below on its own registers:

- **s0.** The four ways of set ``a[8:5]`` are read and their hash part of
  the tag (``a[20:9] ^ a[32:21]``) is compared, so s1 only compares offsets.
- **s1.** Each way's offset is compared with the offset of each BTB slot as
  it comes out of the BTB, for tracked slots only. The hit way and its trip
  count, iteration and confidence are registered per slot.
- **s2.** The overlay is searched for the hit entry (four 6-bit compares),
  the speculative iteration is compared with the trip count, and
  ``loop_bp_pred_s2`` gives ``confident`` and ``taken`` per slot. The slot
  direction mux in ``clw_bp`` then takes the loop direction when
  ``confident`` is set. The overlay advance takes the final taken bit of
  every slot (``bp_loop_taken_s2``) and is written at the clock edge.

Fields read in s0 may be trained before the block reaches s2. That only
changes the prediction. Before an overlay advance, s2 checks that the entry
still holds the branch, so the overlay never counts a branch under an entry
that was reallocated in the meantime.

Until the predictor searches pairs, ``clw_bp`` drives its one block a cycle
as the younger block of every stage and as the first block of an update
pair, and the older index stays idle. With no older block the younger reads
the overlay as it stands, so the unit behaves as it did with one block.

Younger block
~~~~~~~~~~~~~

The older block of s2 reads the registered overlay. The younger reads it
after the older's assumed step, which applies the older's tracked hits with
the end and direction that s0 assumed for it (``bp_loop_assumed_s2``):

- a slot that the BTB gave the block (valid, at or after ``a[4:1]``) and
  that sits at an assumed taken end is taken
- every other tracked slot up to that end, and every slot of a block assumed
  not taken, is not taken
- exact bits are cleared as for the older block's own step, so a block
  assumed taken at an end where the BTB gave no slot covers offset 16, as
  its final step would

The older block overrides whenever its final end or direction differs from
the assumption, so the assumed step equals its final step whenever the
younger block is live. One overlay write at the clock edge takes both steps,
the younger's on top of the assumed step. When only the older block is live
the write takes its final step alone. A single-block loop that fills both
blocks therefore counts two iterations a cycle, and an exit that falls in
the younger block is predicted from the older's iteration plus one.

The assumed step sits in front of the younger block's overlay search, so
the younger's s2 path is one overlay step longer than the older's.

Training reads the set of each block of the update pair when it is
accepted (``bp_loop_update`` gives 0, 1 or 2 blocks) and applies slot 0 and
then slot 1 of the first block and then of the second, all in one cycle.
The second block reads the ways that the first block's training leaves when
both name one set. The loop predictor is always ready, keeps no metadata in
the FTQ, and trains on the table as it stands at the update, which is what
the model does at retire.

Overlay
~~~~~~~

The overlay has four slots of 35 bits (valid, exact, entry, tag,
iteration). Its checkpoint (the overlay before the block, the set, hash
and start offset, and per slot the hit, way and offset) is 176 bits. The
checkpoints sit in two ``clw_ram_1r1w`` banks of 24 rows, entry ``i`` in
bank ``i[0]`` at row ``i[5:1]``, and each maps to four
``fakeregfile_32x46`` macros. The two s2 blocks hold consecutive FTQ
entries, so each live block writes its own bank in the same cycle. The
older block's row holds the overlay before its step and the younger's the
overlay after the older's assumed step.

A restart reads the checkpoint of ``rec_bp_restart.ftq_idx`` from the bank
of its parity in the restart cycle and rebuilds the overlay in the next
one. The first block of the new path is in s0 in that cycle and reaches s2
two cycles later, so it always sees the rebuilt overlay. A restart with
``use_committed`` empties the overlay at once. ``clw_recover`` passes the
kept block's FTQ index and its end after the cut in ``rec_bp_restart``,
next to ``apply_taken``. When an early redirect drops an empty block, it
passes that block's index with ``drop_block`` set, and the overlay is
rebuilt from the checkpoint alone, with no slot advanced and no exact bit
cleared.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - event in a cycle
     - next overlay
   * - restart with ``use_committed``
     - empty
   * - restart
     - unchanged, checkpoint read
   * - cycle after a restart
     - the checkpoint, filtered and advanced by the kept block (only
       filtered with ``drop_block``)
   * - younger s2 block live
     - advanced by the older block's assumed step, if an older block is
       there, and then by the younger's tracked hits on its predicted path
   * - older s2 block live alone
     - advanced by its tracked hits on the predicted path

A training step that allocates or invalidates an entry drops the overlay
slots naming it in the same cycle, whichever row of the table applies and
whichever block of the update pair makes it.

``clw_loop_checker`` asserts that the two live s2 blocks write different
banks, that a younger block is live beside an older one only when the older
is live too, that the older block's final step equals its assumed step
whenever both are live, and that an update pair holds at most two blocks.

For the harness, ``loop_obs_overlay`` in ``clw_loop`` shows the overlay.
After a restart it holds the rebuilt overlay from the second cycle after
``rec_bp_restart.valid``.

Indirect predictor
------------------

``clw_ittage`` holds four tables. Each table (``clw_ittage_table``) is two
banks of 256 rows selected by index bit 0, one ``clw_ram_1p`` of 256 x 59
each, which maps to two ``fakeram7_256x32`` macros. An entry is
``{valid, tag, target, ctr}``. The useful bits (4 x 512) sit in flops, so an
allocation that clears them needs no table read.

- **s0.** Index and tag of every table are formed from the PC register and
  the s0 checkpoint, and each table reads the bank of its index bit 0. The
  other bank is free for a write in the same cycle.
- **s1.** Tags are compared and the highest hit gives the provider. The
  metadata (``clw_ittage_meta_t``) is complete here and registered.
- **s2.** ``ittage_bp_hit_s2`` and the sign-extended target come from that
  register, so s2 adds one input to the target mux of ``clw_bp``.

The update is computed from the metadata in the cycle the block is
accepted. The useful bits and the skip bit are read there too. The provider's write and an allocation always fall into
different tables, so every table takes at most one write per block, and a
write that changes nothing is skipped. Each table keeps one waiting write.
It goes out in the first cycle in which s0 reads the other bank or reads
nothing, and after 16 cycles it raises ``ittage_bp_force``, which holds s0
for one cycle. ``ittage_bp_update_take`` is 0 while any write waits and
during the init sweep, which clears all 256 rows of every bank in 256
cycles. Reads during the sweep report no hit.

Every table is held twice, four RAMs and 8 macros a table. Copy B has its
own index and tag hash, provider choice and s2 register. A write goes to
copy A only when the lag register of its bank of copy B is empty, and moves
into that register at the same edge. The lag register writes copy B in the
first later cycle in which the copy B read leaves the bank free, and after
16 cycles it also raises ``ittage_bp_force``. Of an update pair, the second
block is taken only when it writes no table. It reads the useful bits and
the skip bit as the first block leaves them, and its useful bit changes are
applied after the first's at the same edge.

The provider fields in the metadata are those of the prediction, so
updates of several blocks in flight that share an entry each start from the
same counter. The model sees every update before the next prediction.

Loop and indirect benches
~~~~~~~~~~~~~~~~~~~~~~~~~

``make test_loop`` drives ``clw_loop`` alone against a reference of the loop
rules written from the prediction notes. A program of 16 blocks, eight of
them in one set, holds conditional branches with fixed trip counts of 0 to
14, a few random ones, and one loop of 1,030 passes that runs past the
iteration limit. Blocks are predicted back to back in bursts, mostly two a
cycle as a pair and otherwise one at either index. In one burst of three all
blocks are the same block with a counted loop, as a single-block loop, so
its exits fall in the older and in the younger block. The bench checks
``confident`` and ``taken`` of every hit slot at s2, the younger block's
against the reference overlay after the older block's assumed step, then
picks the final directions (the loop's when confident, else mostly the
truth) and restarts on the first slot whose truth differs.

The older block's assumption is mostly its final end. In one pair of six
it differs, in direction or in end, and the older block overrides, so the
younger and the blocks in s1 are dropped. Half the blocks that miss the BTB
are assumed taken at a random end and stand, as a micro-BTB block does.
The bench adds random restarts on blocks in flight, older and younger, a
third of which drop that block with ``drop_block`` while driving its end
fields unchanged, and, less often, restarts from the committed state.

Between bursts the oldest blocks are updated in order, zero, one or two a
cycle, and some stay in flight into the next burst. The records of the two
oldest blocks are offered in every update cycle, also when fewer are
taken. One block shares the
window of another and misses the BTB, so it covers that block's loop
branch without a hit. ``loop_obs_overlay`` is compared with the reference
overlay in every cycle. No update is made while a block is between s0 and
s2, so the fields read in s0 are the reference's.

``make test_ittage`` drives ``clw_ittage`` alone against a reference of the
indirect rules. Each transaction predicts one block from 8 PCs and 12
random checkpoints, compares hit, target and every metadata field with the
reference lookup, and updates it with a target that mostly follows the PC
and checkpoint. Blocks whose first taken slot is a conditional check the
case with no predicted target. In one transaction of four, reads that meet
the waiting writes on their bank are made until the writes land, and the
bench holds s0 while ``ittage_bp_force`` is set, as ``clw_bp`` does. The
bench also checks that ``ittage_bp_update_take`` stays 0 for the 256
cycles of the sweep. After every update ``ittage_bp_force`` must stay low
for 16 cycles, because each write of the update joins its table at the
update's edge and the writes of the update before have left both copies by
then. A lag write that is not held by a copy B read leaves at once and
never raises it.

In those transactions copy B reads a block that meets the waiting writes
in every cycle but the one after a force, for 20 cycles after the last write
reached copy A, and copy A does so in half of them, so that lag writes wait
for their force. Every other prediction reads copy B beside copy A, after
the last update's writes have passed the lag registers, and copy B's hit,
target and metadata must equal copy A's. A second phase offers 1,500
update pairs, two outcomes of one prediction, whose second block is not
taken, repeats the first's target or takes a random one. The reference
applies both in order, and the take must be 2 exactly when it writes no
table for the second block. In one pair of three the bench picks a block
whose provider holds a saturated counter below valid, useful entries in
every table above it. Its first block is wrong and clears those useful
bits, and its second has the provider's target behind a taken conditional,
so it writes no provider entry and allocates only if it sees the cleared
bits. At the end every block is read from both
copies.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - ``make test_loop SEED=1``
     - count
   * - hit slots checked at s2, of them confident
     - 27,005 and 17,785
   * - of them in a younger block
     - 13,435
   * - cycles with two blocks in s2
     - 14,390
   * - overrides of the older block, of them in direction
     - 1,645 and 1,140
   * - blocks that missed the BTB and stood with a taken assumption
     - 467
   * - single-block loop exits predicted in the older and in the younger
       block
     - 485 and 453
   * - restarts, of them from the committed state and with ``drop_block``
     - 2,770, 96 and 81
   * - restarts at a younger block's checkpoint
     - 1,038
   * - updates, allocations, allocations with no victim
     - 27,586, 17 and 78
   * - update pairs, of them in one set and of one block
     - 8,748, 3,777 and 2,878
   * - iteration overflows
     - 3
   * - exact bits cleared by a block that covered its branch without a hit
     - 263
   * - cycles with the overlay compared
     - 63,854

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - ``make test_ittage SEED=1``
     - count
   * - predictions checked, of them with a provider
     - 5,596 and 5,475
   * - allocations, useful clears, replaced targets
     - 392, 122 and 232
   * - allocations that passed over the lowest qualifying table
     - 106
   * - cycles with a write waiting, cycles forced
     - 5,738 and 548
   * - copy B reads beside waiting writes, cycles with a lag write at its
       limit
     - 22,589 and 378
   * - predictions compared between the copies
     - 3,643
   * - update pairs taken two and one at a time
     - 812 and 688
   * - pairs whose first block clears the useful bits above a saturated
       provider
     - 38

Bank arbitration
----------------

The init sweep owns every bank after reset. Then a prediction read wins over
an update. An update read or write that has waited 16 cycles asserts a
force, which holds s0 for one cycle and frees every bank. The BTB, the base
lanes, the tagged engine, the corrector and the indirect tables all use this
one mechanism.
``bp_ftq_update_take`` is 1 when the first block of the update pair is
offered and the BTB state machine, both lanes, the tagged engine, the
corrector and the indirect tables can take it. The second block is never taken yet. A waiting BTB write accepts the next update in the cycle it
finishes. A lane with a dirty row accepts updates of that row, and updates
that need no bank, at any time. Note that the ready of a lane depends on
the update it is offered.

Verification
------------

``make test_bp`` builds ``dv/tb/bp`` with Verilator and runs it with
assertions on and random initial state. The testbench plays a fake FTQ and
recovery unit against a five-block loop with a call, a return, a fall-through
block, a branch at position 16 and an indirect jump. From the second phase
on, the indirect jump goes to the handler block on one pass of four, so the
indirect predictor keeps writing while later updates are offered. It
resolves every block against the program and restarts on each mispredict.
Its history comes from the formulas of the prediction notes, with folds
computed from their definition.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - check
     - when
   * - path history and all 30 folds of the checkpoint equal the
       reference history
     - every block resolved on the correct path
   * - all 30 folds equal the folds of ``bp_obs_ghist_s0``
     - every allocation
   * - ``bp_obs_start_pc_s0``, ``bp_obs_ghist_s0`` and ``bp_obs_path_s0``
       equal the reference
     - every restart, after mispredicts and flushes
   * - the trained loop allocates in every cycle of a 400-cycle window with
       no override and no restart
     - cycles 2,000 to 2,400
   * - every table unit takes at least as many blocks as
       ``bp_ftq_update_take``, because a unit never sees a taken block again
     - every update
   * - ``clw_bp_checker`` assertions
     - every cycle

The run has three phases: the loop always taken, the loop branch falling
through every fourth pass with random ``rec_bp_hold`` and slow resolution so
the FTQ fills, and random flushes from the committed history, half of them
in the cycle of their last commit. From the second phase on, commits pause
in one cycle of four, and the bench's FTQ then commits two blocks a cycle
while two are ready. A flush after two commits always restarts in their
cycle, so the committed history is checked after both transfers. The run
fails unless 100 cycles have two commits and two such restarts happen (10
in seed 1, 5 in seed 4). A reset in the middle of a cycle during the last
phase is followed by a second sweep, and the first block after each reset
must start at ``boot_pc`` with zero history.

A second bench in the same target drives ``clw_btb`` and ``clw_tage_base``
directly. It predicts one block at a time from a pool of 24 start PCs, 14 of
them in one set, applies a random outcome as an update, and waits until both
units are idle. A reference of the update rules, written from the
prediction notes, must then give the same hit, way, slots and counters at
the next prediction of every block. In the middle third every fourth update
runs against a prediction read of its own bank in every cycle, so that only
the 16-cycle force lets it through. In the last third the bench predicts
three blocks, often the same one, before their three updates, so updates
meet state written after their prediction.

Copy B is read in one cycle of two, and during those stalled updates in
every cycle at the block being updated, so that its lag register waits for
the force. As ``clw_bp`` will, the bench leaves copy A free in a forced
cycle and copy B in the cycle after it. Once an update has drained, copy B
is left alone for a cycle and the block and a random one are read from both
copies in the same cycle. Copy B must give copy A's hit, way and slots and
the reference's. A last phase offers 800 update pairs, two outcomes of one
prediction of a block, and half of the second blocks leave the entry as
predicted. The take must be 2 exactly when the reference's rewrite of the
second block as predicted changes nothing, the second block's insertion
must match the reference, and the reference applies both blocks in order.
The second block trains no counter, because the base table still takes
one block a cycle.

A watchdog stops the bench when the two units stay busy for 200 cycles
after the sweep. An update waits for its set read, its write to copy A and
the lag register of its bank, and the force ends each wait after 16
cycles, so the longest stretch of a working design is far shorter (85
cycles in seed 2).

A third bench drives ``clw_npc`` alone against a model of the micro-BTB
table and its replacement, with the end, kind and target of every hit
checked. Seven of its lookups fall in the cycle in which the block's training
record sits in the training stage (new blocks, a changed target, a changed
kind and a block trained not taken), and must show the record's outcome.
It also searches two blocks a cycle and trains two records a cycle, as
Verification, Predictor unit benches describes.

All three benches hold ``rst_n`` high at time zero and lower it 1 ns later.
A reset that starts low has no edge, so the asynchronous reset of a flop
would act only at the first clock edge, and the checkers would sample
random state at that edge (Interface, Reset and init sweep).

``make test_bp SEED=1`` gave the following counts. The first five are the
same on the design before the table copies.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - result
     - count
   * - correct-path blocks checked
     - 9,122
   * - allocations checked
     - 10,916
   * - restarts checked (mispredicts and flushes)
     - 185
   * - blocks after reset checked at ``boot_pc``
     - 2
   * - allocations in the 400-cycle trained window
     - 400, with no override
   * - BTB and base table updates checked
     - 4,000, of which 1,369 round-robin replacements
   * - counters read during an update and checked
     - 3,456
   * - cycles with an update forced
     - 400
   * - copy B reads, and cycles with a lag write at its limit
     - 25,481 and 209
   * - reads compared between the copies
     - 7,750
   * - update pairs taken two and one at a time
     - 543 and 257

With the whole front end and all four direction and target predictors,
``make test_top`` gave a suite conditional MPKI of 8.514 against 8.257 for
the model (+3.1%), just outside the target. A run before prefetch was
added gave 8.654 against 8.416 (+2.8%). The largest relative gaps are in
``correlate`` (3.332 against 2.797) and ``interp`` (2.886 against 2.629). With the model's corrector and loop override switched off in a local build
that was not committed, the tagged tables alone gave 9.298 against 9.104
(+2.1%).

Before the tagged update engine kept a row of each table, every block
predicted before an earlier block's change had to read the banks again, and
the base table lanes show the same effect. Before those lanes kept their row
and bypassed pending writes, updates waited so long that the base-only gap
was +4.7%.

Known limits
------------

- The buffer reads take 40 multiplexers of 512 inputs, which is most of the
  area of ``clw_ghist``. They use 512 because the pointer is always even,
  which the checker asserts for every allocation and restart checkpoint.
- ``bp_obs_ghist_s0`` is a full rotation of the buffer. Nothing outside the
  checker reads it, so synthesis removes it.
