Reference model
===============

The reference model is a C++17 library that follows the committed
instruction stream one instruction at a time. It forms fetch blocks the way
the predictor does, predicts them from its own BTB, base table and return
stack, and trains every table as each block retires, with no delay. It also
decodes instructions into micro-ops with the rules of the decode notes. The
model is written from the Interface, Prediction and Predecode and decode
notes alone. It has no timing, no FTQ and no speculative state, so it shows
what the front end would predict with perfect update. Directions come from
the base table, the ten tagged tables, the statistical corrector and the loop
predictor, and indirect targets from the indirect predictor.

The library is built by ``dv/model/model.mk``:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - target
     - result
   * - ``build/model/libclw_model.a``
     - the static library, also reached as ``model_lib``
   * - ``test_model``
     - builds and runs the self-test, which prints ``PASS`` or ``FAIL``
       and exits non-zero on a failure

The build directory follows ``$(BUILD)``, so ``make -f dv/model/model.mk
test_model`` works from the repository root, and the file can be included by
other makefiles. Everything compiles with ``-O2 -Wall -Wextra``.

Predictor model
---------------

``clw_model.h`` holds the API used by the harness.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - name
     - meaning
   * - ``ClwCommit``
     - one retired instruction: ``pc``, raw ``inst`` (RVC in bits 15:0),
       ``next_pc`` (pc of the next retired instruction), ``priv``, and
       ``trap`` with ``trap_epc`` when an exception or interrupt came
       between the two
   * - ``ClwModel::reset()``
     - the state after the init sweep: zero history, zero return stack,
       empty BTB, base counters at 1
   * - ``ClwModel::retire(commit)``
     - advances the model by one instruction and returns a
       ``ClwRetireInfo`` with the outcome, the block prediction for the
       instruction and its micro-op count
   * - ``ClwModel::state()``
     - ``ClwState`` after the last retired instruction: newest 640 bits of
       global history (bit 0 of word 0 is ``h[0]``), path history, ``tos``,
       the 32 stack entries, the folded histories of the ten tables and the
       64 loop entries
   * - ``ClwModel::stats()``
     - ``ClwStats`` counts and the figures ``cond_mpki()`` and
       ``uops_per_inst()``
   * - ``clw_model_outcome(commit)``
     - the kind, direction and target that the model reads from one
       record, so the back-end model resolves branches the same way
   * - ``clw_read_commit_log()``
     - reads a Spike ``-l --log-commits`` log into ``ClwCommit`` records
       (``clw_commit_log.h``)

The model depends only on the committed stream, so the harness can step it
ahead of the RTL's retirement up to a mispredicted instruction and read the
state that the RTL must show after the redirect.

A conditional branch is taken when the next pc is its target and not its
sequential successor. ``jal`` is always taken to its computed target, and
``jalr`` is taken to the next pc. Any other difference between the
successor and the next pc, or a record with ``trap`` set, is a redirect. The
block is then cut after the instruction and the next block starts at the
next pc. With ``trap`` set, ``trap_epc`` stands in for the successor,
because the instruction at the epc never retires. The log reader sets it
from Spike's exception lines, keeping the first epc when a second trap
follows before any retirement. For an injected interrupt the harness sets it
to the next pc.

Blocks
~~~~~~

A block starts at the first instruction after a cut, or at the next window
base after a block that ran to position 15. An instruction belongs to the
open block while its first halfword is inside the block's window. The model
decides the prediction for each instruction from the block's BTB entry:

- the slot whose offset is the instruction's last halfword gives the
  prediction, taken only for the block's first taken slot
- every other instruction is predicted not taken
- a return takes its predicted target from the stack top

The block closes after the first of these: a taken transfer, a redirect, the
instruction that reaches the predicted-taken slot's offset, or the
instruction that reaches position 15. When the predicted-taken slot holds
no control transfer, the block is cut after the last instruction that
starts at or before the slot, and the next block starts at its successor.
When the slot lies below the first instruction, which can only happen after
a straddle, the block holds no instruction. It is dropped, and a new block
starts at the first instruction. Before the next block is predicted, the
predicted-taken slot is removed from the entry of the block's start, the
other slot moves to slot 0, and an entry left with no valid slot is
invalidated (Prediction, Branch target buffer, Slot corrections). No other
table trains on the dropped block. The RTL makes the same correction for
slots that it finds on wrong paths, which the model never sees.

At close, conditional slots that were executed train their base counters,
slots found holding no control transfer inside the retired part of the
block are removed, and the taken transfer is rewritten into its slot or
inserted by the rules of Prediction, Branch target buffer.

Directions and targets
~~~~~~~~~~~~~~~~~~~~~~

When a block opens with a considered conditional slot, the model looks up
the tagged tables with the block start and the history as it stands, which
is the history before the block. The corrector then takes each slot's TAGE
direction, and a confident loop entry replaces the result. The indirect
tables are read for every block, and an end slot of kind ``CTI_IND`` or
``CTI_IND_CALL`` takes the provider's target when a table hits.

Each predictor is a class of its own, so the unit testbenches can drive it
without the block logic:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - class
     - contents
   * - ``ClwTage`` (``clw_tagged.h``)
     - ten tables of 2,048 entries, the use-alternate counter and the
       12-bit allocation count. ``lookup`` takes ``a``, a ``ClwTageHistory``
       (path and the 30 folds) and both base counters, and returns the
       indices, tags, entries as read and the hand-over of each slot.
       ``update`` applies steps 1 to 5 to one slot and ``end_block`` does
       the useful reset
   * - ``ClwCorrector`` (``clw_corrector.h``)
     - the nine counter tables, 16 thresholds and their counters, and the
       256 local histories. ``lookup`` takes ``a``, the TAGE ``taken`` and
       ``conf`` of each slot, path history and ``F(h, L, 9)`` for the four
       global lengths
   * - ``ClwLoopPredictor`` (``clw_loop.h``)
     - 64 entries. ``lookup`` takes ``a`` and the slot offset, and
       ``update`` takes the outcome and the slot's final direction
   * - ``ClwIndirect`` (``clw_indirect.h``)
     - four tables of 512 targets, looked up with the same
       ``ClwTageHistory``

The loop entries in ``ClwState`` already count the executed slots of the
block that is still open, so they show the state after the last retired
instruction, as the overlay check after a redirect needs. An entry is also
marked when its branch retired outside every BTB slot of its block since
its last exit. Its count then depends on which blocks held the slot, and
the check leaves it out.

Every class keeps what its lookup read in the block until the block closes,
because the history has moved on by then. At close the slots train in slot
order (base counter, tagged tables, corrector with its local history), the
useful reset follows if the block wrapped the allocation count, the loop
entries train in offset order, and a block whose retired part ends with a
taken indirect jump or call trains the indirect tables.

Counters are reported for the harness:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - counter
     - meaning
   * - ``cond_branches``, ``cond_mispredicts``
     - retired conditional branches, and those whose predicted direction
       was wrong
   * - ``ctis``, ``taken_ctis``
     - retired control transfers, and those taken
   * - ``mispredicts``
     - control transfers with a wrong direction or a wrong taken target
   * - ``blocks``
     - blocks formed
   * - ``false_slots``
     - predicted-taken slots that held no control transfer
   * - ``redirects``
     - traps and other breaks in the stream
   * - ``uops``, ``fused_pairs``, ``cracked``
     - micro-ops, fused pairs and cracked AMOs, with one decode group per
       block
   * - ``tage_wrong``, ``corrector_wrong``
     - trained slots whose TAGE direction, and whose direction after the
       corrector, was wrong
   * - ``corrector_reversals``, ``loop_overrides``
     - slots whose TAGE direction the corrector reversed, and whose
       direction a confident loop entry changed
   * - ``indirect_provided``
     - indirect end slots whose target came from the indirect tables

Decoder model
-------------

``clw_decode_model.h`` declares ``clw_decode_group``, which appends the
micro-ops of one decode group to a vector, as the decoder testbench expects.
``ClwUop`` has one member per field of ``clw_uop_t`` under the same name,
and ``ClwReg`` mirrors ``clw_reg_t``. ``clw_uop_pack`` and
``clw_uop_unpack`` convert to the packed 346-bit layout in 32-bit words,
word 0 holding bit 0, which is how Verilator presents the struct.
``clw_uop_diff`` names the fields that differ.

``from_uopc``, the struct's bit 0, names the source of a delivered micro-op.
The group decoder leaves it clear, and the harness copies it from the
delivered micro-op before the compare, because both sources must give the
same micro-op. The micro-op cache hit rate of record is counted from this
bit: the share of retired micro-ops that carry it, from reset to the end of
the run with the first pass included. A micro-op is counted only when it
retires against the commit stream, so wrong-path and flushed micro-ops are
not in the figure (Verification, Figures).

The group decoder expands RVC, checks every encoding against the decode
notes, cracks AMOs, fuses ``lui`` + ``addi`` and ``auipc`` + ``jalr`` inside
the group, copies predictions only to control transfers, and turns an
illegal encoding or a fetch fault into an exception micro-op that ends the
group.

Self-test
---------

``test_model`` checks hand-worked cases:

- history and path after two known transfers, and bits leaving at 1,024
- history, path and stack after each of 20,000 random instructions against
  a direct recomputation from the taken transfers
- the incremental fold against ``F(h, L, W)`` over random histories, for
  all ten tables and the three widths
- return stack wrap after 33 pushes, pops below zero, and return-and-call
- BTB insertion into a free slot, above and below slot 0, false-slot
  removal, invalidation of an empty entry, and round-robin replacement
- conditional mispredicts of a ten-iteration loop over three passes
- the block after a straddling instruction starting at the window base, and
  the empty block when its taken slot lies below the first instruction, which
  removes that slot, keeps the entry's other slot, and is not dropped again
  on a second pass
- outcomes read from records with and without a trap, stack kinds of
  ``jalr``, the base table index, and the commit log reader
- tagged table index and tag of a known start and history, allocation
  above the provider, a new provider handing over the base direction, the
  use-alternate counter, useful counters dropping when no entry is free, and
  the halving after the 4,096th allocation
- the corrector's threshold corner at both ends of the threshold counter:
  a sum exactly at ``T[u]`` keeps TAGE's direction and trains, a wrong one
  with the counter at 63 raises ``T[u]``, a right one at -64 lowers it, and
  ``T[u]`` stays at 255 and falls to 0 at its own ends. A sum one above the
  threshold reverses TAGE and, when right, trains nothing
- loop entry set and tag, allocation on a missed exit only, a trip of 30
  confirmed three times and predicted, a trip of 0 that gains no
  confidence, ageing of a full set, and a 300-trip loop whose exit only the
  loop entry gets right
- indirect index and tag, allocation above the provider, the skip bit
  passing over the lowest free table, target replacement at counter 0 and
  a useful provider
- fusion cases, including ``lui a0, X`` then ``addi a0, a1, 4``, which must
  not fuse, AMO cracking, register and immediate fields, exception
  micro-ops and packing

The RVC expansion of every compressed form and the legality of 58,798
random 32-bit words and all 49,152 16-bit words were also compared once
against the GNU assembler and disassembler for ``rv64gc_zba_zbb_zbs``. The
only differences were those the decode notes require: ``fence`` fields and
the CSR address are not checked, rounding modes 101 and 110 are illegal,
``c.unimp`` and ``c.addi16sp`` with zero immediate are illegal, and
``fcvt.d.s`` and ``fcvt.d.w`` accept any other rounding mode.

A second, separately written version of the block rules in Python was run
once on the commit traces of 19 of the team's programs (all but indirect,
which is too long for it) and gave the same conditional mispredict and
block counts as the library on every one.

``make test_decode`` (seed 1) compared 28,691 micro-ops of the RTL decoder
with the group decoder and found no difference.

Open points
-----------

Each point gives the question and what the model assumes until the
specification settles it.

- When an entry is rewritten, do base counters move with their slots? The
  model keeps counters at their slot index. A branch that moves from slot 0
  to slot 1 therefore uses counter 1 from then on, and only a newly
  inserted conditional sets its final slot's counter to 2.
- "Slots are kept in offset order" is read as valid slots first, in
  increasing offset, so a lone valid slot always sits in slot 0. The
  predictor notes read this point and the one above the same way, but the
  Prediction notes should state both.
- Which slots can predecode find false? The model removes a slot when no
  control transfer ends at its offset within the retired part of the block.
  Slots past a mispredict cut are kept.
- A slot whose offset holds a control transfer of another kind (BTB
  aliasing) is not false. Its kind changes only when it ends the block
  taken, and its counter trains only while its kind is conditional.
- A conditional branch whose target is its own sequential successor looks
  not taken in a commit trace. The model counts it not taken and leaves
  history alone.
- A ``jalr`` followed by a trap at its target is resolved from
  ``trap_epc``. Without the exception line the model would take the
  handler as its target.
- Predecode drops the taken prediction of a block whose last instruction
  straddles into a window that the I-cache did not deliver, and restarts at
  the next window base. That depends on fetch timing, so the model does not
  follow it, and the RTL can count mispredicts there that the model does
  not.
- The round-robin BTB counter is assumed to be zero after reset.
