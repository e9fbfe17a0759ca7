Predecode and decode
====================

Predecode takes one fetched window a cycle from the I-cache, finds the
instructions of the block in it, expands RVC, scans for control transfers
and raises early redirects. It writes up to 16 instruction records a cycle
into a 32-entry instruction buffer. Decode reads up to six records a cycle
from the buffer head and writes up to 8 micro-ops (``clw_uop_t``) to the
micro-op queue. A block spends one cycle in predecode and two in decode, the
run selection and then the decoders, and its micro-ops are written to the
queue in the cycle after the decoders.

Decode groups
-------------

A decode group is the set of instructions that one fetch block delivers,
oldest first. A carried straddling instruction (see Alignment) belongs to the
group of the block that holds its first halfword. Fusion pairs two adjacent
instructions of one group and never pairs across groups.

Decode may split a group over several cycles and may take instructions of
several groups in one cycle. The split never changes the micro-ops, because
decode holds back an instruction that could head a fusion pair until the
next instruction of its group is in the same cycle. The result of a group is
therefore a function of its instructions alone, and the model decodes one
group at a time.

In each cycle decode takes the longest run of at most six instructions from
the buffer head whose micro-ops fit into 8 lanes. An instruction whose record
marks it as a fusion head (``fuse_head``, see Implementation) and that is
not the last instruction of its group ends the run when its successor is not
among the six instructions at the buffer head. The micro-ops of a cycle are
packed from lane 0 in program order.

Common fields
-------------

Every micro-op carries these fields. ``pc``, ``ftq_idx``, ``offset`` and
``eob`` come from predecode.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - field
     - value
   * - ``pc``
     - address of the first byte of the (first) instruction
   * - ``ftq_idx``
     - FTQ entry of the block that holds the first halfword
   * - ``offset``
     - halfword position of the last halfword of the (last) instruction in
       the block's aligned window, 16 for an instruction that ends in the
       next window
   * - ``eob``
     - set on the last micro-op delivered for the block
   * - ``inst_count``
     - 1, except 2 for a fused pair and 0 for the second half of an AMO
   * - ``inst``
     - the 32-bit encoding of the (first) instruction, with RVC expanded as
       listed below
   * - ``fusion``
     - ``FUSE_NONE`` unless fused
   * - ``rs3``
     - clear except for the fused multiply-add group
   * - ``exc_valid``, ``exc_cause``, ``exc_tval``
     - zero unless the micro-op is an exception micro-op

Registers
~~~~~~~~~

A register field is ``{valid, fp, index}``. A field that the format does not
use is all zero. An integer field that names x0 is reported with ``valid``
clear and ``index`` 0, as a destination and as a source. The back end reads
such a source as zero and writes no such destination. Floating-point fields
always have ``valid`` and ``fp`` set, f0 included.

Immediates
~~~~~~~~~~

``imm`` is 64 bits. ``sext`` sign-extends to 64 bits and ``zext``
zero-extends. ``i`` is the 32-bit encoding in ``inst``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - format
     - ``imm``
   * - I
     - ``sext(i[31:20])``
   * - S
     - ``sext({i[31:25], i[11:7]})``
   * - B
     - ``sext({i[31], i[7], i[30:25], i[11:8], 1'b0})``
   * - U
     - ``sext({i[31:12], 12'b0})``
   * - J
     - ``sext({i[31], i[19:12], i[20], i[30:21], 1'b0})``
   * - SH6
     - ``zext(i[25:20])``, the 6-bit shift amount or bit index
   * - SH5
     - ``zext(i[24:20])``, the 5-bit shift amount of a word shift
   * - CSR
     - ``zext(i[31:20])``, the CSR address
   * - CSRI
     - ``zext({i[19:15], i[31:20]})``, uimm in bits 16 to 12 and the CSR
       address in bits 11 to 0
   * - none
     - 0, for R-type, R4-type, unary and every other form not listed

Instructions
------------

``X`` is an integer field, ``F`` a floating-point field and ``-`` an unused
field, each taken from ``rd`` (``i[11:7]``), ``rs1`` (``i[19:15]``), ``rs2``
(``i[24:20]``) and ``rs3`` (``i[31:27]``) of the expanded encoding.

.. list-table::
   :header-rows: 1
   :widths: 34 14 6 6 6 6 8 20

   * - instructions
     - class
     - rd
     - rs1
     - rs2
     - rs3
     - imm
     - cti_kind
   * - ``lui``
     - ``UC_INT``
     - X
     - -
     - -
     - -
     - U
     - none
   * - ``auipc``
     - ``UC_INT``
     - X
     - -
     - -
     - -
     - U
     - none
   * - ``addi slti sltiu xori ori andi addiw``
     - ``UC_INT``
     - X
     - X
     - -
     - -
     - I
     - none
   * - ``slli srli srai rori bclri bseti binvi bexti slli.uw``
     - ``UC_INT``
     - X
     - X
     - -
     - -
     - SH6
     - none
   * - ``slliw srliw sraiw roriw``
     - ``UC_INT``
     - X
     - X
     - -
     - -
     - SH5
     - none
   * - ``clz ctz cpop clzw ctzw cpopw sext.b sext.h zext.h orc.b rev8``
     - ``UC_INT``
     - X
     - X
     - -
     - -
     - none
     - none
   * - RV64I register-register (``add`` ... ``sraw``), Zba, Zbb and Zbs
       register forms
     - ``UC_INT``
     - X
     - X
     - X
     - -
     - none
     - none
   * - ``mul mulh mulhsu mulhu mulw``
     - ``UC_MUL``
     - X
     - X
     - X
     - -
     - none
     - none
   * - ``div divu rem remu divw divuw remw remuw``
     - ``UC_DIV``
     - X
     - X
     - X
     - -
     - none
     - none
   * - ``lb lh lw ld lbu lhu lwu``
     - ``UC_LOAD``
     - X
     - X
     - -
     - -
     - I
     - none
   * - ``flw fld``
     - ``UC_LOAD``
     - F
     - X
     - -
     - -
     - I
     - none
   * - ``sb sh sw sd``
     - ``UC_STORE``
     - -
     - X
     - X
     - -
     - S
     - none
   * - ``fsw fsd``
     - ``UC_STORE``
     - -
     - X
     - F
     - -
     - S
     - none
   * - ``lr.w lr.d``
     - ``UC_LOAD``
     - X
     - X
     - -
     - -
     - none
     - none
   * - ``sc.w sc.d``
     - ``UC_STORE``
     - X
     - X
     - X
     - -
     - none
     - none
   * - AMOs
     - see AMO cracking
     -
     -
     -
     -
     -
     -
   * - ``beq bne blt bge bltu bgeu``
     - ``UC_BRANCH``
     - -
     - X
     - X
     - -
     - B
     - ``CTI_COND``
   * - ``jal``
     - ``UC_JUMP``
     - X
     - -
     - -
     - -
     - J
     - return stack rules
   * - ``jalr``
     - ``UC_JUMP``
     - X
     - X
     - -
     - -
     - I
     - return stack rules
   * - ``fadd fsub fmul fdiv fsgnj fsgnjn fsgnjx fmin fmax`` (.s, .d)
     - ``UC_FP``
     - F
     - F
     - F
     - -
     - none
     - none
   * - ``fsqrt``, ``fcvt.s.d``, ``fcvt.d.s``
     - ``UC_FP``
     - F
     - F
     - -
     - -
     - none
     - none
   * - ``fmadd fmsub fnmsub fnmadd`` (.s, .d)
     - ``UC_FP``
     - F
     - F
     - F
     - F
     - none
     - none
   * - ``feq flt fle`` (.s, .d)
     - ``UC_FP``
     - X
     - F
     - F
     - -
     - none
     - none
   * - ``fcvt.w fcvt.wu fcvt.l fcvt.lu`` from .s or .d, ``fmv.x.w``,
       ``fmv.x.d``, ``fclass``
     - ``UC_FP``
     - X
     - F
     - -
     - -
     - none
     - none
   * - ``fcvt.s fcvt.d`` from ``w wu l lu``, ``fmv.w.x``, ``fmv.d.x``
     - ``UC_FP``
     - F
     - X
     - -
     - -
     - none
     - none
   * - ``csrrw csrrs csrrc``
     - ``UC_CSR``
     - X
     - X
     - -
     - -
     - CSR
     - none
   * - ``csrrwi csrrsi csrrci``
     - ``UC_CSR``
     - X
     - -
     - -
     - -
     - CSRI
     - none
   * - ``fence``, ``fence.i``
     - ``UC_FENCE``
     - -
     - -
     - -
     - -
     - none
     - none
   * - ``ecall ebreak sret mret wfi``
     - ``UC_SYSTEM``
     - -
     - -
     - -
     - -
     - none
     - none
   * - ``sfence.vma``
     - ``UC_SYSTEM``
     - -
     - X
     - X
     - -
     - none
     - none

The Zba register forms are ``sh1add sh2add sh3add add.uw sh1add.uw sh2add.uw
sh3add.uw``. The Zbb register forms are ``andn orn xnor max maxu min minu rol
ror rolw rorw``. The Zbs register forms are ``bclr bext binv bset``.

A ``jal`` whose rd is x1 or x5 is ``CTI_CALL``, any other ``jal`` is
``CTI_JUMP``. For ``jalr``, with link meaning x1 or x5:

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - rd
     - rs1
     - ``cti_kind``
   * - not link
     - not link
     - ``CTI_IND``
   * - not link
     - link
     - ``CTI_RET``
   * - link
     - not link
     - ``CTI_IND_CALL``
   * - link
     - same link register
     - ``CTI_IND_CALL``
   * - link
     - the other link register
     - ``CTI_RET_CALL``

Predicted fields
~~~~~~~~~~~~~~~~

Predecode sets ``pred_taken`` and ``pred_target`` on each instruction, and
decode copies them only to a micro-op whose ``cti_kind`` is not ``CTI_NONE``.
Every other micro-op has both fields zero, and ``pred_target`` is zero
whenever ``pred_taken`` is clear. A fused micro-op takes the fields of its
second instruction.

Predecode sets ``pred_taken`` on the control transfer that ends the block at
its predicted-taken slot, with the block's target, and on a jump or branch
that it redirected early, with the computed target. Every other control
transfer gets ``pred_taken`` clear.

RVC expansion
-------------

An RVC instruction is decoded as its 32-bit expansion, which also goes into
``inst``. ``rd'``, ``rs1'`` and ``rs2'`` are ``x8 + field``. The expansions
are those of the RVC tables of the unprivileged ISA for RV64:

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - RVC
     - expansion
   * - ``c.addi4spn``
     - ``addi rd', x2, nzuimm``
   * - ``c.fld``, ``c.lw``, ``c.ld``
     - ``fld``, ``lw``, ``ld`` ``rd', off(rs1')``
   * - ``c.fsd``, ``c.sw``, ``c.sd``
     - ``fsd``, ``sw``, ``sd`` ``rs2', off(rs1')``
   * - ``c.nop``, ``c.addi``
     - ``addi rd, rd, imm`` (``c.nop`` is ``addi x0, x0, imm``)
   * - ``c.addiw``
     - ``addiw rd, rd, imm``
   * - ``c.li``
     - ``addi rd, x0, imm``
   * - ``c.addi16sp``
     - ``addi x2, x2, nzimm``
   * - ``c.lui``
     - ``lui rd, nzimm``
   * - ``c.srli``, ``c.srai``, ``c.andi``
     - ``srli``, ``srai``, ``andi`` ``rd', rd', imm``
   * - ``c.sub``, ``c.xor``, ``c.or``, ``c.and``, ``c.subw``, ``c.addw``
     - ``sub``, ``xor``, ``or``, ``and``, ``subw``, ``addw``
       ``rd', rd', rs2'``
   * - ``c.j``
     - ``jal x0, off``
   * - ``c.beqz``, ``c.bnez``
     - ``beq``, ``bne`` ``rs1', x0, off``
   * - ``c.slli``
     - ``slli rd, rd, shamt``
   * - ``c.fldsp``, ``c.lwsp``, ``c.ldsp``
     - ``fld``, ``lw``, ``ld`` ``rd, off(x2)``
   * - ``c.fsdsp``, ``c.swsp``, ``c.sdsp``
     - ``fsd``, ``sw``, ``sd`` ``rs2, off(x2)``
   * - ``c.jr``
     - ``jalr x0, 0(rs1)``
   * - ``c.jalr``
     - ``jalr x1, 0(rs1)``
   * - ``c.mv``
     - ``add rd, x0, rs2``
   * - ``c.add``
     - ``add rd, rd, rs2``
   * - ``c.ebreak``
     - ``ebreak``

RV32-only forms do not exist on RV64. The encodings of ``c.jal``, ``c.flw``,
``c.fsw``, ``c.flwsp`` and ``c.fswsp`` decode as ``c.addiw``, ``c.ld``,
``c.sd``, ``c.ldsp`` and ``c.sdsp``. The shift forms take a 6-bit shift
amount, and every HINT encoding is legal and expands as above.

Illegal encodings
-----------------

An encoding with ``bits[1:0]`` not ``11`` is a 16-bit instruction, every
other encoding is 32 bits long. These are illegal:

- the 16-bit encoding 0 and every ``c.addi4spn`` with ``nzuimm`` 0
- quadrant 0 funct3 ``100``
- ``c.addiw`` with rd x0, ``c.lwsp`` and ``c.ldsp`` with rd x0, ``c.jr``
  with rs1 x0
- ``c.addi16sp`` with ``nzimm`` 0 and ``c.lui`` (rd not x2) with ``nzimm`` 0
- quadrant 1 funct3 ``100`` with ``bits[12]`` set and ``bits[6:5]`` of
  ``10`` or ``11``
- a 32-bit encoding with ``bits[4:2]`` of ``111``
- every major opcode not named in the instruction table
- every funct3, funct7, funct5, fmt or fixed-field value that names no
  instruction of the table, in particular a load funct3 of ``111``, a store
  or FP load or store funct3 other than the listed widths, branch funct3
  ``010`` and ``011``, ``jalr`` funct3 other than ``000``, OP-IMM-32 funct3
  ``001`` or ``101`` with an upper field not listed, and any FP fmt other
  than S (``00``) and D (``01``)
- ``slliw``, ``srliw``, ``sraiw`` and ``roriw`` with ``bits[25]`` set
- ``zext.h`` and the unary Zbb forms, ``fsqrt``, ``fcvt``, ``fmv`` and
  ``fclass`` with a fixed ``rs2`` field of another value
- ``lr.w`` and ``lr.d`` with ``rs2`` not 0, and any AMO funct3 other than
  ``010`` and ``011``
- an FP instruction with a rounding-mode field whose value is ``101`` or
  ``110``
- SYSTEM funct3 ``000`` other than exactly ``ecall`` (``0x00000073``),
  ``ebreak`` (``0x00100073``), ``sret`` (``0x10200073``), ``mret``
  (``0x30200073``), ``wfi`` (``0x10500073``) and ``sfence.vma`` (funct7
  ``0001001``, rd 0), and SYSTEM funct3 ``100``
- MISC-MEM funct3 other than ``000`` and ``001``

The fields of ``fence`` and ``fence.i`` other than opcode and funct3 are not
checked, and neither is the CSR address. Privilege and ``mstatus.FS`` are
checked by the back end.

Exception micro-ops
-------------------

An illegal instruction, and an instruction that fetch marked with a fault,
becomes one exception micro-op:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - field
     - value
   * - ``uop_class``
     - ``UC_EXCEPTION``
   * - ``exc_valid``
     - 1
   * - ``exc_cause``
     - 2 for an illegal instruction, the fetch cause (1 or 12) for a fault
   * - ``exc_tval``
     - illegal: the instruction bits zero-extended, 16 bits for RVC. Fault:
       ``pc``, or ``pc + 2`` when the fault is on the second halfword of a
       straddling instruction
   * - ``inst``
     - illegal: the low 32 bits of ``exc_tval``. Fault: 0
   * - ``eob``
     - 1
   * - ``inst_count``
     - 1
   * - ``pc``, ``ftq_idx``, ``offset``
     - as delivered by predecode
   * - everything else
     - zero (registers invalid, ``imm`` 0, ``CTI_NONE``, ``FUSE_NONE``,
       ``pred_taken`` and ``pred_target`` zero)

Nothing after an exception micro-op is delivered. The rest of its group is
dropped, and decode delivers nothing more until a flush or mispredict
(``rec_ifu_kill``).

AMO cracking
------------

Each AMO (``amoswap amoadd amoxor amoand amoor amomin amomax amominu
amomaxu``, ``.w`` and ``.d``) becomes two adjacent micro-ops. LR and SC are
not cracked.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - field
     - first
     - second
   * - ``uop_class``
     - ``UC_AMO_LOAD``
     - ``UC_AMO_STORE``
   * - ``inst_count``
     - 1
     - 0
   * - ``rd``
     - invalid
     - X (the AMO's rd)
   * - ``rs1``
     - X
     - X
   * - ``rs2``
     - invalid
     - X
   * - ``eob``
     - 0
     - the instruction's ``eob``

The load half writes no register. The back end passes the loaded value to the
store half, which writes rd. This keeps both sources intact when rd equals
rs1 or rs2 (``amoswap.w a0, a0, (a1)``). Both halves carry the same ``pc``,
``ftq_idx``, ``offset`` and ``inst``, ``imm`` 0, ``CTI_NONE`` and
``FUSE_NONE``.

Fusion
------

Two adjacent instructions A then B of one decode group fuse into one micro-op
when neither is an exception and:

- ``lui`` + ``addi`` (``FUSE_LUI_ADDI``): A is ``lui`` (or ``c.lui``) with
  rd not x0, and B is ``addi`` in any form whose expansion is ``addi``
  (``c.addi``, ``c.addi16sp``) with rd equal to A's rd and rs1 equal to A's
  rd
- ``auipc`` + ``jalr`` (``FUSE_AUIPC_JALR``): A is ``auipc`` with rd not x0,
  and B is ``jalr`` (or ``c.jalr``) with rd equal to A's rd and rs1 equal to
  A's rd

So ``lui a0, X`` followed by ``addi a0, a1, 4`` does not fuse, and ``auipc
t1, X`` followed by ``jalr x0, Y(t1)`` does not fuse either. A pair split
by a block boundary never fuses. Scanning goes in order, and an instruction
that is B of a pair cannot be A of another.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - field
     - ``lui`` + ``addi``
     - ``auipc`` + ``jalr``
   * - ``uop_class``
     - ``UC_INT``
     - ``UC_JUMP``
   * - ``pc``, ``inst``
     - of A
     - of A
   * - ``offset``, ``eob``
     - of B
     - of B
   * - ``inst_count``
     - 2
     - 2
   * - ``rd``
     - A's rd
     - A's rd
   * - ``rs1``, ``rs2``, ``rs3``
     - invalid
     - invalid
   * - ``imm``
     - ``U(A) + I(B)``, modulo 2^64
     - ``U(A) + I(B)``, modulo 2^64
   * - ``cti_kind``
     - ``CTI_NONE``
     - B's kind (``CTI_IND_CALL`` for rd x1 or x5, else ``CTI_IND``)
   * - ``pred_taken``, ``pred_target``
     - zero
     - of B

The lui pair writes ``imm`` to rd. The auipc pair jumps to
``(pc + imm) & ~1`` and writes the return address, the sequential successor
of the micro-op, to rd.

Alignment
---------

The I-cache delivers a whole aligned 32-byte window per block, as 16
halfwords, with the block's start PC, end offset, predicted direction and
target, and the first halfword of the next window when it was fetched. The
first instruction of a block starts at ``start_pc[4:1]``. An instruction
whose low two bits are ``11`` takes two halfwords, every other instruction
takes one. Instructions are taken in order up to the last one that starts at
or before the block's end offset (at most 15).

An instruction belongs to the block that holds its first halfword. When the
last instruction of a not-taken block starts at halfword 15 and is 32 bits
long, it completes from the next window's first halfword. If the I-cache
delivered that halfword with the block, predecode uses it at once. If not,
predecode keeps the first half and finishes the instruction when the next
block arrives, which is the sequential block starting at the next window
base. That block's own instructions then start at halfword 1, and the
carried instruction is delivered first, with its own block's ``ftq_idx``,
``offset`` 16 and ``eob``. The earlier instructions of its block are
delivered a cycle before it with ``eob`` clear.

A predicted-taken 32-bit branch at halfword 15 takes its second halfword from
the I-cache's next-window field, which must be present.

Fetch faults
~~~~~~~~~~~~

A fault on the window gives one exception micro-op at the block's first
instruction with ``exc_tval = pc`` and ``offset`` equal to the position of
its first halfword. A fault on the next window's first halfword, with the
straddling instruction kept in the block, gives that instruction an
exception with ``exc_tval = pc + 2`` and ``offset`` 16. When a carried
instruction meets a fault on the next block's window, the carried
instruction takes the exception and the next block delivers nothing. After
an exception micro-op predecode delivers nothing more until
``rec_ifu_kill``.

Illegal instructions are found only by the decoders. Once decode has sent
an exception micro-op it holds ``dec_pd_stop`` until ``rec_ifu_kill``.
While it is set, predecode takes no block and delivers nothing, and the
I-cache clears its return queue and starts no access. Blocks that predecode
took before decode reached the illegal instruction are dropped by decode.

Early redirect
--------------

Predecode checks the kept instructions of each block in order and raises at
most one early redirect on ``pd_rec_early``, for the first of these cases:

.. list-table::
   :header-rows: 1
   :widths: 34 16 12 38

   * - case
     - ``kind``
     - ``taken``
     - block cut after, restart at
   * - a ``jal`` (``c.j`` included) that is not at the predicted-taken slot
     - ``CTI_JUMP`` or ``CTI_CALL``
     - 1
     - the ``jal``, its target
   * - a predicted-taken slot below the block's first instruction, which
       can only follow a straddle
     - ``CTI_NONE``
     - 0
     - nothing, and the block's entry is dropped (``empty`` set), the
       first instruction
   * - a predicted-taken block whose last kept instruction needs the next
       window's halfword and the I-cache did not deliver it
     - ``CTI_NONE``
     - 0
     - the instruction (``offset`` 16), the next window base
   * - the predicted-taken slot's ``offset`` is not the last halfword of a
       control transfer
     - ``CTI_NONE``
     - 0
     - the last instruction that starts at or before the slot, its
       sequential successor
   * - a predicted-taken ``jal`` or branch whose block target differs from
       its computed target
     - its kind
     - 1
     - the transfer, the computed target
   * - a predicted-taken transfer whose return-stack action (push, pop,
       both or none) differs from that of the slot's ``taken_kind``
     - its kind
     - 1
     - the transfer, the block target

The record carries the block's ``ftq_idx`` and, in ``offset``, the new last
halfword of the block. ``fix_slot`` is set in the second, fourth and sixth
cases, where the predicted-taken slot itself is wrong, so that the BTB
corrects it (Prediction, Branch target buffer, Slot corrections). A carried ``jal`` raises the redirect for its own
block, and the block that completed it delivers nothing.

A block whose predicted-taken slot lies below its first instruction holds
only the second half of the previous block's last instruction, which that
block delivers (carried or completed from its next-halfword field). The
slot usually belongs to another block that aliases in the BTB. Such a block
would leave an FTQ entry with no micro-op and no ``eob``, so predecode sets
``empty`` in the record instead of cutting it. Recovery then drops the entry
together with every younger one, and the restart at the first instruction
allocates a new entry in its place (FTQ, return stack and recovery, Empty
blocks). ``offset`` is then one below the first instruction and has no
effect. Every entry that predecode passes to decode therefore delivers at
least one micro-op, the last with ``eob``.

A slot read from an aliased BTB entry can hold a transfer of another kind
at the same halfword with the right target, for example a ``ret`` whose
slot says ``CTI_RET_CALL`` (``make fuzz`` seed 1897). The back end then sees
no mispredict, and the return stack would keep the wrong push or pop until
the next flush, so predecode redirects for the transfer with its own kind.
Recovery restores the block's checkpoint and applies the stack action of
that kind, and fetch restarts at the block target. A kind that differs
only in direction or indirection (``CTI_JUMP`` for ``CTI_IND``, say) leaves
the stack alone and is fixed by the BTB update at commit.

The third case needs a taken slot at 15 whose halfword starts a 32-bit
instruction, which only an aliased BTB entry gives. The I-cache delivers the
next halfword with every taken block that ends at 15, from the same read in
the lower half of a line and from an extra access in the upper half when
the next line hits (Fetch, I-cache and ITLB, Next halfword), so the block
falls under the fourth case instead. It is cut after the instruction, fetch
restarts at its sequential successor, and the slot is corrected. When the
next window faults, the instruction takes the exception instead (Fetch
faults). The third case is left to an upper-half block whose next line
misses. Its instruction is carried as for a not-taken block, and the carry
survives the redirect, so the next block completes it. We do not restart at
the instruction itself, because a block that starts there would look up the
same BTB entry, get the same prediction and redirect again without end. A
restart at such an instruction waits for the early redirect and the next
block, which puts it past the 12-cycle budget (Known issues).

An instruction that becomes an exception micro-op ends the scan, so no
redirect is raised at or after it. For a fetch fault predecode knows this
from the block. For an illegal instruction it does not, so an early redirect
is held in predecode until decode reports on ``dec_pd_drained`` that it has
taken every buffered record without an exception micro-op. Predecode writes
nothing to the buffer while the redirect is held, so these are exactly the
records up to the redirect point. If decode stops instead, the held
redirect is discarded. The redirect is then raised on ``pd_rec_early``, which
is registered, and from then on predecode drops every block it receives up
to and including the cycle of ``rec_ifu_redirect``.

We chose this over a legality check in predecode for three reasons:

- Only an exact copy of the decoders' legality rules would do. A coarser
  check by major opcode flags nearly every class, because almost every class
  has illegal funct3 or funct7 values.
- The illegal instruction can sit in an older block that is still in the
  instruction buffer, which a check on the current block cannot see.
- The cost is small. When the buffer is empty and the block fits in one
  decode group, the redirect is raised two cycles after the block is
  written, once the block's records have passed the decoders. Early
  redirects are not part of the 12-cycle redirect budget, which counts from
  a mispredict or flush at the back-end ports.

A ``lui`` or ``auipc`` left alone at the end of the buffer waiting for its
fusion partner counts as drained, because it can never be an exception
micro-op and its partner only arrives with the next block.

Flow control and kill
---------------------

``pd_icache_ready`` is set when the instruction buffer holds at most 16
records, and whenever predecode drops blocks. It is clear while an early
redirect is held and while ``dec_pd_stop`` is set. Decode loads a new set of
micro-ops into its output only when ``dec_uopq_valid`` is empty or
``uopq_dec_ready`` is set, and holds its output while ``uopq_dec_ready`` is
clear. ``rec_ifu_kill`` empties the carry, the instruction buffer, the
output lanes, the held and pending early redirects and every stop state at
that clock edge.

Implementation
--------------

Both units sit in the ``PREDECODE AND DECODE`` section of ``clw_ifu``. The
I-cache hands over a window in the cycle of its f1 tag compare, so predecode
registers the window first and works on it in the next cycle. This keeps the
SRAM read and the aligner in separate cycles and matches the redirect timing
of the microarchitecture notes (predecode in c7, run selection in c8, the
decoders in c9, queue write in c10). The instruction buffer is the pipeline register between predecode and
decode. The input register takes a new window whenever it is empty or its
window leaves in the same cycle, so one window a cycle flows through. It
takes nothing in a cycle of ``rec_ifu_redirect``, because f0 and f1 still
hold the old path then.

.. list-table:: ``clw_predecode`` ports
   :header-rows: 1
   :widths: 28 8 26 38

   * - port
     - dir
     - type
     - meaning
   * - ``icache_pd_valid``, ``icache_pd_block``
     - in
     - 1, ``clw_fetch_block_t``
     - fetched window with its block, faults and next halfword
   * - ``pd_icache_ready``
     - out
     - 1
     - block taken this cycle
   * - ``pd_dec_count``
     - out
     - 5
     - records written to the buffer this cycle, 0 to 16
   * - ``pd_dec_inst``
     - out
     - ``clw_pd_inst_t [16]``
     - records, packed from slot 0, oldest first
   * - ``dec_pd_ready``
     - in
     - 1
     - the buffer has room for 16 records
   * - ``dec_pd_stop``
     - in
     - 1
     - decode sent an exception micro-op, set until ``rec_ifu_kill``
   * - ``dec_pd_drained``
     - in
     - 1
     - decode takes its last buffered record this cycle without an
       exception micro-op
   * - ``pd_rec_early``
     - out
     - ``clw_early_redirect_t``
     - early redirect, registered, valid for one cycle
   * - ``rec_ifu_kill``
     - in
     - 1
     - empties predecode at this edge
   * - ``rec_ifu_redirect_valid``
     - in
     - 1
     - ``rec_ifu_redirect.valid``, ends the drop after an early redirect

.. list-table:: ``clw_decode`` ports
   :header-rows: 1
   :widths: 28 8 26 38

   * - port
     - dir
     - type
     - meaning
   * - ``pd_dec_count``, ``pd_dec_inst``, ``dec_pd_ready``
     - in, in, out
     - as above
     - buffer write port
   * - ``dec_pd_stop``, ``dec_pd_drained``
     - out
     - 1, 1
     - as above, ``dec_pd_stop`` also halts the I-cache
   * - ``dec_uopq_valid``, ``dec_uopq_uop``
     - out
     - 8, ``clw_uop_t [8]``
     - registered micro-op lanes, packed from lane 0
   * - ``uopq_dec_ready``
     - in
     - 1
     - the queue takes every valid lane
   * - ``rec_ifu_kill``
     - in
     - 1
     - empties the buffer and the lanes at this edge

A record (``clw_pd_inst_t`` in ``clw_decode_pkg``) carries ``pc``,
``ftq_idx``, ``offset``, ``eob``, the raw bits, ``pred_taken``,
``pred_target``, the fetch fault with a flag for a fault on the second
halfword, and the selection hint. Decode expands RVC itself, so predecode
scans the raw bits for control transfers with a small decoder of its own.
Both follow the same kind rules.

The hint (``clw_pd_hint_t``) holds what the run selection needs from each
instruction, so that the selection does not wait for the decoders.
Predecode finds it per halfword position with ``clw_decode_hint``, in
parallel with the start scan. Decode ignores it when ``exc_valid`` is set.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - field
     - value
   * - ``cracked``
     - set for an AMO that the decoders crack (legal funct5 and funct3)
   * - ``fuse_head``
     - ``FUSE_LUI_ADDI`` for ``lui`` and ``FUSE_AUIPC_JALR`` for ``auipc``,
       legal with rd not x0, RVC forms included, except ``FUSE_NONE`` for
       the instruction delivered just before a carried instruction whose
       first halfword cannot be its tail. The halfword can be the tail when
       its opcode and funct3 are those of ``addi`` for a ``lui`` head or of
       ``jalr`` for an ``auipc`` head, and its rd equals the head's rd
   * - ``fuse_tail``
     - ``FUSE_LUI_ADDI`` for ``addi`` and ``FUSE_AUIPC_JALR`` for ``jalr``,
       legal, RVC forms included (``c.addi``, ``c.li``, ``c.addi16sp``,
       ``c.addi4spn``, ``c.jr``, ``c.jalr``)
   * - ``rd``
     - rd of the expanded encoding when either role is set, else 0
   * - ``rs1``
     - rs1 of the expanded encoding when ``fuse_tail`` is set, else 0

A carried instruction reaches the buffer a block later than the records
before it, so a head that waited for it would hold decode until the next
block is written. On a restart at that head this cost a cycle of the
redirect budget (``make fuzz`` seed 3245). The carried first halfword
already gives the tail's kind and rd, so predecode drops the head's role
when the two cannot fuse, and decode takes the head at once. A carried
instruction that can be the tail still makes the head wait. The role is
never dropped from a pair that fuses, because decode pairs by the same
kind and rd and the tail's rs1 can only forbid a pair.

Decode works in two stages:

- The run selection reads the hint, ``eob`` and ``exc_valid`` of the six
  records at the buffer head, pairs fusion candidates, picks the run, counts
  the output lanes of each instruction and moves the head pointer. It
  registers the six full records with the run.
- The decoders decode the registered records, build the fused micro-ops and
  pack the lanes into the output register. An exception micro-op cuts the
  run there, and the buffer is cleared in the same cycle.

Because illegal instructions are found only in the second stage, the
selection can take records behind one. They are dropped with the rest of
the buffer. ``dec_pd_drained`` is set only when the buffer holds nothing
(or a lone fusion head), nothing is selected in that cycle, and the decoder
stage is empty or sends its micro-ops without an exception.

The instruction buffer (``clw_decode_buffer``) holds 32 records in 16 banks
of 2 rows. Record ``e`` sits in bank ``e % 16``. A write rotates the 16 slots
by the tail's bank and a read rotates the banks by the head's bank, both
through 4-stage shifters, so no entry needs a 16-way or 32-way mux. The
selection fields take another path: a one-hot copy of the head pointer
picks them from all 32 entries through one AND-OR level, so the loop from
the head pointer through the selection and back stays short.
Predecode writes at most 16 records per cycle, so ``dec_pd_ready`` needs
only the registered count. With six reads a cycle and a write whenever 16
records fit, the buffer never runs dry on straight-line code, and decode
delivers six micro-ops a cycle.

Notes on timing:

- Instruction starts come from a log-depth scan of the parity of wide
  halfwords, not a 16-stage ripple. The 16 target adders and the compares
  against the predicted target run in parallel with it, and only the
  selections of the first jump and of the last instruction wait for it.
- The head's role before a carried instruction is masked by the carry
  decision (``carry_hold``). That signal already clears ``eob`` of the same
  record through the delivered mask, so the one gate level it adds on the
  way to the hint leaves that path shorter than the one to ``eob``. The
  comparison with the carried halfword runs in parallel with the start
  scan.
- ``pd_rec_early`` is registered to keep the recovery arbitration off the
  predecode path. Predecode holds every block from the cycle after the
  redirecting block is written, so the register costs no wrong-path
  micro-op.
- ``dec_pd_drained`` is combinational from the run selection and the
  decoders' exception flags and only loads the ``pd_rec_early`` register.
  ``dec_pd_stop`` is a flop.
- The micro-op lanes are registered and load only when the queue is ready.
  ``uopq_dec_ready`` reaches the head pointer through the selection, which
  runs only when the decoder stage can take a new run.
- ``make synth UNIT=clw_decode`` meets the clock with 980.5 ps of slack
  (114,214 cells), its worst path running from ``uopq_dec_ready`` through
  the selection into the buffer count. ``make synth UNIT=clw_predecode``
  meets it with 503.3 ps (44,538 cells), its worst path running from the
  fetch register through the scan and compaction to the records. The
  buffer's write rotation follows the records in decode, and the two
  together leave 717.1 ps (Build and test flow, Paths through several
  units).

Verification
------------

Two unit testbenches run under ``make test``. Both are C++ programs around
the Verilated unit, with assertions on and random initial state.

``test_decode`` drives the buffer input of ``clw_decode`` and compares every
micro-op with the reference model's group decoder, declared in
``dv/model/clw_decode_model.h``:

.. code-block:: c++

   // Appends the micro-ops of one decode group to out, in program order.
   void clw_decode_group(const ClwDecodeInst *insts, size_t count,
                         std::vector<ClwUop> &out);

``ClwDecodeInst`` holds one instruction of a group as predecode delivers it
(raw bits, ``pc``, ``ftq_idx``, ``offset``, ``eob``, the prediction and any
fetch fault), and ``ClwUop`` has one member per field of ``clw_uop_t``.

- Directed fusion cases: ``lui``+``addi`` and ``auipc``+``jalr`` with the
  same rd, with another rs1, with another rd, with rd x0, split across two
  groups, at decoder lanes 5 and 6, written by predecode in two cycles, and
  the RVC forms.
- Directed groups of AMOs up to the lane limit, and RVC encodings that random
  halfwords seldom hit (reserved forms, HINTs, ``c.ebreak``).
- Throughput on straight-line code with the queue always ready, which must
  reach 5.8 micro-ops a cycle including the pipeline fill.
- 20,000 random groups with back-pressure, random write splits and kills.
  Instructions come from a table of every RV64GC, Zba, Zbb, Zbs and system
  encoding with the free fields random, from random halfwords and from random
  words. Every micro-op class must be checked at least once, and every class
  that RVC can encode also from RVC. After an exception micro-op the
  testbench sends nothing until it has killed decode, so every group is
  checked (108,405 micro-ops with seed 1, against 27,081 when groups were
  still sent to a stopped decode).
- Every eighth random group ends in a ``lui``, ``auipc`` or ``c.lui`` head
  and a 32-bit instruction at halfword 15, carried into the next block.
  The carried instruction is the head's tail, a tail with another rs1, a
  near miss of the rule (another rd, the other kind, another funct3) or a
  random 32-bit instruction. The testbench gives the head the hint of the
  hint table from its own copy of the rule and holds the carried record
  back, with the queue ready, until the micro-ops before it have left. A
  head whose role was dropped must leave within 20 cycles of its write,
  before the carried record is written. Before a kept head every micro-op
  must leave, the head must not, and the carried record follows 2 to 8
  cycles later, followed by the next block from halfword 1. The kept
  head then fuses with it or, for another rs1, leaves beside it. With seed
  1 the testbench checks 768 heads whose role was dropped (the longest
  wait 8 cycles), 612 kept and fused and 155 kept without fusing. It fails
  when either of the first two counts is zero.

``test_predecode`` drives ``clw_predecode`` with blocks cut from random code
and compares the records and the early redirect with a C++ reference of the
Alignment, Fetch faults and Early redirect rules above, which takes control
transfer kinds from the model decoder. Each path of blocks follows the
redirects, sends wrong-path blocks that must be dropped, and ends in an
exception or a kill. Every early redirect case, a carried straddle and an
exception must each be reached. The block's ``taken_kind`` is drawn at
random, so a slot whose stack action differs from its transfer's is common
(745 redirects with seed 1). With seed 1 the testbench checks 2,458
redirects of empty blocks, each of which must carry ``empty``. The
testbench stands in for decode on ``dec_pd_drained``, which it holds low for
0 to 2 cycles before each early redirect.

It also checks the hint of every record without a fault against one
computed from the model decoder's classification
(``dv/tb/decode/decode_hint.h``), with the head's role dropped before a
carried instruction by the rule of the hint table. The reference decodes the
carried first halfword with a zero upper halfword for that rule. About 3% of
the random instructions are ``lui``, ``auipc`` or ``c.lui`` heads followed
by an ``addi`` or ``jalr``, half of them able to fuse, and every eighth window
ends in such a pair whose tail straddles. With seed 1 the testbench sees
450 heads before a carried instruction whose role is dropped and 1,010
whose role is kept, and it fails when either count is zero.
``test_decode`` receives such heads (above).

A directed case runs first: an illegal word (``0x1234500b``) at
``0x80000000``, then ``c.nop``, then a ``c.j`` that the block did not
predict, followed by the next window. Decode reports its stop one cycle
after the block is written. No early redirect may be raised, and no later
block may be taken or delivered until the kill.

Two directed cases run last, each on a block that starts at position 15 in
front of a ``clz``, with a taken slot at 15 of kind ``CTI_RET``, as a
restart meets an aliased BTB entry. With the next halfword the ``clz`` must
be delivered at once, followed by the early redirect for a slot without a
transfer. Without it the ``clz`` must be carried, the redirect go to the
next window, and that window's block deliver the ``clz`` first.

Results
~~~~~~~

Measured with seed 1 under ``make test`` and with the top-level harness on
the team's programs.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - measurement
     - result
     - target
   * - decode throughput, straight-line 32-bit code, queue always ready
     - 5.91 micro-ops a cycle
     - 6
   * - decode throughput, straight-line RVC code, queue always ready
     - 5.96 micro-ops a cycle
     - 6
   * - same, 32-bit code, first to last micro-op
     - 5.99 micro-ops a cycle (534 of 541 cycles)
     - 6
   * - same, RVC code, first to last micro-op
     - 6.00 micro-ops a cycle (1,067 of 1,074 cycles)
     - 6
   * - ``straight`` program at the top level
     - 5.95 micro-ops a cycle
     - 6
   * - redirect to rename through the decoders, I-cache hit, worst case
     - 12 cycles (``indirect``, ``illegal``)
     - 12

The unit throughput includes the pipeline fill and drain of each run. Both
runs lose the same seven cycles, three before the first micro-op leaves the
decoders and four that the testbench steps after the last one. Between the
first and the last micro-op no cycle is lost, because 3,200 micro-ops need
534 cycles at six a cycle and 6,400 need 1,067.

