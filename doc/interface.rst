Interface
=========

Clewiston-IFU sits between the L2 memory system and the rename stage of the
core. It has one clock domain and one reset. Every port below is sampled or
driven on the rising edge of ``clk``. Types are those of ``clw_pkg``.

Software sees no register of this block, so there is no register header.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 22 42

   * - port
     - dir
     - type or width
     - meaning
   * - ``clk``
     - in
     - 1
     - core clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous assert, synchronous release by the SoC
   * - ``boot_pc``
     - in
     - ``clw_pc_t``
     - first fetch address after reset, held stable while ``rst_n`` is low
       and for the whole init sweep
   * - ``csr_priv``
     - in
     - ``clw_priv_e``
     - current privilege mode
   * - ``csr_satp``
     - in
     - ``clw_satp_t``
     - satp (mode, ASID, root PPN)
   * - ``rename_valid``
     - out
     - 8
     - lane valid, lanes filled from lane 0 without holes
   * - ``rename_uop``
     - out
     - ``clw_uop_t [8]``
     - micro-op per lane
   * - ``rename_ready``
     - in
     - 1
     - takes every valid lane
   * - ``resolve``
     - in
     - ``clw_resolve_t [2]``
     - branch resolutions, port 0 and port 1
   * - ``retire``
     - in
     - ``clw_retire_t [8]``
     - retirements, lane 0 oldest
   * - ``flush``
     - in
     - ``clw_flush_t``
     - back-end flush with kind and restart PC
   * - ``axi_arvalid`` ... ``axi_arburst``
     - out
     - AXI4 AR
     - ``arid`` 3, ``araddr`` 48, ``arlen`` 8, ``arsize`` 3, ``arburst`` 2
   * - ``axi_arready``
     - in
     - 1
     - AR ready
   * - ``axi_rvalid``, ``axi_rid``, ``axi_rdata``, ``axi_rresp``, ``axi_rlast``
     - in
     - AXI4 R
     - ``rid`` 3, ``rdata`` 128, ``rresp`` 2
   * - ``axi_rready``
     - out
     - 1
     - R ready
   * - ``ptw_req_valid``
     - out
     - 1
     - L2 TLB request
   * - ``ptw_req``
     - out
     - ``clw_ptw_req_t``
     - VPN, ASID and satp mode of the miss
   * - ``ptw_req_ready``
     - in
     - 1
     - request accepted
   * - ``ptw_resp_valid``
     - in
     - 1
     - L2 TLB response, one cycle
   * - ``ptw_resp``
     - in
     - ``clw_ptw_resp_t``
     - leaf PPN, level, permissions, page fault, access fault
   * - ``perf_uopc_hit``, ``perf_uopc_miss``, ``perf_icache_miss``,
       ``perf_itlb_miss``, ``perf_mispredict``, ``perf_override``,
       ``perf_early_redirect``, ``perf_prefetch_hit``
     - out
     - 1 each
     - one-cycle event pulses for the core's counters, see Performance
       events

Performance events
------------------

Each event is a one-cycle pulse. ``perf_uopc_hit`` or ``perf_uopc_miss``
pulses once for every fetch block taken from the FTQ, in the cycle it is
taken, and never both. A miss includes a block that is sent to the
decoders without a lookup (the first block after an early redirect, and a
block whose first halfword predecode holds as a carried half). The other
events are described with the units that raise them.

Reset and init sweep
--------------------

``rst_n`` low clears every control register of the block and aborts every
operation in flight, including an AXI read that has been issued and an L2 TLB
request that has been accepted. The SoC must reset the L2 model and the
back end together with the IFU, so no R beat or TLB response of an earlier
life arrives after reset. After release the block runs its init sweep, which
writes every SRAM row that holds valid bits or counters. The sweep ends
within 4,096 cycles of release. While reset is asserted and during the sweep:

- ``rename_valid``, ``axi_arvalid`` and ``ptw_req_valid`` are low, so no
  port accepts or starts a transfer.
- ``axi_rready`` is low during reset and in the first cycle after release,
  and high in every later cycle.
- resolutions, retirements and flushes are ignored. The back end must send
  none, because it holds no micro-op of the IFU.

The first fetch after the sweep starts at ``boot_pc`` with the privilege and
satp on the CSR inputs, and its block has ``ftq_idx`` 0. The return stack is cleared to zero with its pointer
at zero, and global and path history are cleared to zero.

Rename lanes
------------

A transfer happens in every cycle in which ``rename_ready`` is high. Every
lane with ``rename_valid`` set is then taken. Valid lanes are contiguous from
lane 0. Lane 0 holds the oldest micro-op. While ``rename_ready`` is low the
valid lanes keep their micro-ops and more lanes may become valid, until a
mispredict or flush.

From the cycle after the back end sends a mispredict or a flush,
``rename_valid`` stays low until the first micro-op of the new path. Every
micro-op held by the IFU is younger than anything the back end holds, so any
mispredict or flush, even one that is dropped as the younger of two, empties
the micro-op queue and the fetch pipeline. Lanes
presented in the same cycle as the mispredict or flush are from the old path.
The back end must discard what it accepts in that cycle.

Each micro-op names the source that delivered it in ``from_uopc``. Every
micro-op of a block comes from one source, because a block hits in the
micro-op cache only when its lines cover the whole block. The hit rate of
record is the share of retired micro-ops that carry ``from_uopc``, counted
from reset to the end of the run, with the first pass over cold code
included. The target holds over a run of 30 passes of the kernel, as in
``uop3k``. Micro-ops that are dropped on a wrong path or by a flush never
retire and are not counted.

Micro-op format
---------------

.. list-table::
   :header-rows: 1
   :widths: 18 16 66

   * - field
     - width
     - meaning
   * - ``pc``
     - 64
     - address of the first byte of the micro-op's first instruction
   * - ``ftq_idx``
     - 6
     - FTQ entry of the block that holds the instruction's first halfword
   * - ``offset``
     - 5
     - halfword position, inside the block's aligned 32-byte window, of the
       last halfword of the micro-op's last instruction (0 to 16, where 16 is
       the first halfword of the next window)
   * - ``eob``
     - 1
     - last micro-op delivered for the block
   * - ``inst_count``
     - 2
     - instructions this micro-op retires: 2 for a fused pair, 1 for a plain
       micro-op and the first half of a cracked AMO, 0 for the second half
   * - ``inst``
     - 32
     - expanded encoding of the first instruction (the 32-bit equivalent of
       an RVC instruction, from the RVC expansion table of the unprivileged
       ISA)
   * - ``uop_class``
     - 4
     - ``clw_uop_class_e``
   * - ``fusion``
     - 2
     - ``clw_fusion_e``
   * - ``rd``, ``rs1``, ``rs2``, ``rs3``
     - 7 each
     - valid, floating-point file, index
   * - ``imm``
     - 64
     - sign-extended immediate of the instruction format, or the fused value
   * - ``cti_kind``
     - 3
     - ``clw_cti_kind_e``, ``CTI_NONE`` for a micro-op that is not a control
       transfer
   * - ``pred_taken``
     - 1
     - predicted direction of a control transfer
   * - ``pred_target``
     - 64
     - predicted target, meaningful when ``pred_taken`` is set
   * - ``exc_valid``, ``exc_cause``, ``exc_tval``
     - 1, 4, 64
     - exception micro-op with cause and tval
   * - ``from_uopc``
     - 1
     - set when the micro-op cache delivered the micro-op, clear when the
       decoders did (the least significant bit of ``clw_uop_t``)

Blocks are delivered in FTQ order. Until the next mispredict or flush, each
block ends with exactly one micro-op with ``eob`` set, and the block after
it carries the next ``ftq_idx`` modulo 48. No index is skipped, because an
FTQ entry that would hold no instruction is dropped before delivery (see
Decode, Early redirect).

The sequential successor of a micro-op is at
``{pc[63:5], 5'b0} + 2 * (offset + 1)``. A control transfer's return address
is the same value. The field rules of each class, of fusion and of cracking
are given in :doc:`decode`.

Every micro-op at the port also keeps these rules, which the design relies
on to hold a shorter record inside (Microarchitecture, Micro-op record):

- ``imm`` is the sign extension of its low 33 bits. Every single format
  sign-extends from 32 bits or fewer, and a fused sum needs one bit more.
- ``exc_tval`` is zero without an exception, ``inst`` zero-extended for an
  illegal instruction, and ``pc`` or ``pc + 2`` for a fetch fault.
- ``pred_target`` is zero unless ``pred_taken`` is set.

Resolutions
-----------

The back end sends a resolution for every control-transfer micro-op it
executes, carrying the micro-op's ``ftq_idx`` and ``offset``, its kind, the
real direction and target, and ``mispredict`` set when the direction differs
from ``pred_taken`` or, for a taken transfer, the target differs from
``pred_target``. The target of a not-taken resolution is ignored. Both ports
can carry a resolution in one cycle, in either age order.

The back end must keep these rules, which the testbench checks with
assertions:

- A resolution arrives no later than the cycle in which its micro-op retires.
- No resolution arrives for a micro-op younger than a mispredict or flush
  sent in an earlier cycle.

The two ports of one cycle may carry a mispredict together with a resolution
of a younger micro-op on its wrong path, itself a mispredict or not. The
older mispredict is applied and the younger resolution is dropped. Age is judged by FTQ distance from the
oldest retained block, then by offset. A mispredict restores global history,
path history and the return stack to their state after the branch, cuts the
branch's block after it, drops every younger block and restarts at the real
target (taken) or at the sequential successor (not taken).

Retirements
-----------

Up to 8 lanes a cycle, lane 0 oldest, each carrying the ``ftq_idx``,
``offset`` and ``eob`` of the retired micro-op as delivered. The second half
of a cracked AMO retires as its own lane. The block tracks the last retired
micro-op from these lanes.

A resolution and the retirement of the same micro-op in one cycle are legal.
The resolution is applied first.

Flush
-----

A flush carries its kind and the restart PC. It must arrive after, or in the
same cycle as, the retirement of the last micro-op it follows. Resolutions
of that cycle are applied first, then its retirements, then the flush. The flush has priority over both resolution ports, so a mispredict in
the same cycle only updates the FTQ outcome before the flush drops every
younger block.

A flush keeps every block up to the last retired micro-op, cuts that block
after it, and drops the rest. Global history, path history and the return
stack are set to their committed values, that is, the state after the last
retired micro-op. The loop predictor's overlay is rebuilt from the kept
block, or emptied when no uncommitted block is kept.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - kind
     - extra action
   * - exception
     - none
   * - interrupt
     - none
   * - privilege change
     - the new ``csr_priv`` applies from the flush cycle on
   * - fence.i
     - every I-cache line and every micro-op cache line is invalidated,
       every completed fill or prefetch buffer is emptied (including one
       writing its line into the cache in that cycle, whose write is
       dropped), and every fill or prefetch buffer still in flight is
       poisoned so its data is never used and its ID is reused only after
       its last beat
   * - sfence.vma
     - ITLB entries matching the optional VA and ASID are invalidated, as for
       sfence.vma with those operands. The micro-op cache is invalidated
   * - satp write
     - the new ``csr_satp`` applies from the flush cycle on. The ITLB keeps
       its entries, which are tagged by ASID. The micro-op cache is
       invalidated

``csr_priv`` and ``csr_satp`` change only in the cycle of a flush whose kind
names them.

A flush never cancels an AXI read or an L2 TLB request. An AXI fill in
flight completes and writes the I-cache unless fence.i poisoned it. A
prefetch read in flight completes into its prefetch buffer, where a later
demand miss can take it, unless fence.i poisoned it. The FTQ prefetch
pointer restarts at the restart block with the fetch pointer. An L2 TLB
response that arrives after a flush is accepted and fills the ITLB only if no
sfence.vma or satp write came in between.

AXI4 read port
--------------

Every read is a wrapping burst of 4 beats of 16 bytes (``arlen`` 3,
``arsize`` 4, ``arburst`` WRAP) for one 64-byte line, with the needed beat
first. ``arid`` names the buffer: 0 to 3 are the demand fill buffers and 4
and 5 the prefetch buffers, which always start at beat 0. IDs 6 and 7 are
never used. An ID is never reused before the last beat of its previous read,
and at most one read per ID is outstanding. Beats of different IDs can
interleave. ``axi_rready`` is low during reset and in the first cycle after
release, and high in every later cycle.

An ``rresp`` other than OKAY on any beat of a demand read gives an
instruction access fault on the line, and the line is not cached. An error on
a prefetch read is never reported. The line is dropped, and a demand fetch of
it reads the line again and faults only if that read fails.

Performance events
------------------

Each event is a one-cycle pulse, at most one per cycle per output. The fetch
events are counted as below. The predictor and recovery events are described
with their units.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - output
     - pulses once for
   * - ``perf_icache_miss``
     - every demand read, that is every fill buffer allocated
   * - ``perf_prefetch_hit``
     - every prefetched line that a demand miss takes, at the first demand
       access that finds it, whether the prefetch read is complete or still
       in flight
   * - ``perf_itlb_miss``
     - every L2 TLB walk started by demand fetch

A demand access that misses in the I-cache and finds its line in a fill
buffer already allocated pulses neither ``perf_icache_miss`` nor
``perf_prefetch_hit``. Demand misses that needed a read are the sum of the
first two rows.

L2 TLB port
-----------

At most one request is outstanding. A request is accepted in a cycle with
``ptw_req_valid`` and ``ptw_req_ready``, and is answered by exactly one
``ptw_resp_valid`` cycle some time later. The response carries the leaf PPN,
the level of the leaf (0 for a 4 KiB page up to 3 for a 512 GiB page), the
PTE permission bits, and a page fault or an access fault of the walk.
``ptw_req.vpn`` is bits 47 to 12 of the address, so under Sv39 its bits 35
to 27 repeat bit 38.

Exceptions
----------

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - cause
     - condition
     - tval
   * - instruction page fault (12)
     - L2 TLB page fault, X clear, U clear in U-mode, U set in S-mode, A
       clear, or a PC that is not canonical while translation is on (Sv39:
       bits 63 to 39 equal bit 38, Sv48: bits 63 to 48 equal bit 47)
     - the virtual address of the first byte of the faulting access
   * - instruction access fault (1)
     - AXI error, L2 TLB access fault, a PPN at or above 2^36 (a physical
       address at or above 2^48), or a PC at or above 2^48 in M-mode or with
       satp mode Bare
     - the virtual address of the first byte of the faulting access
   * - illegal instruction (2)
     - the decoders find no valid encoding
     - the instruction bits, zero-extended (16 bits for RVC)

A fault is delivered as one exception micro-op at the first instruction that
touches the faulting page or line. For a 32-bit instruction that straddles a
page or line boundary, a fault on the second part gives the instruction's
``pc`` in the micro-op and the address of the second part (``pc + 2``) in
tval. After an exception micro-op the IFU delivers nothing more on that path
and waits for a flush or a mispredict older than it. Until then demand fetch
takes no new block, but fetch-directed prefetch may still read lines of that
path into its two buffers.

Meeting requests
----------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - requests in one cycle
     - outcome
   * - two mispredicts
     - the older is applied, the younger dropped
   * - mispredict and a retirement of the same or an older micro-op
     - the resolution is applied first, then the retirement
   * - flush, retirements and resolutions
     - resolutions (outcomes only), then retirements, then the flush
   * - flush while an AXI fill is in flight
     - the fill completes and writes the I-cache (not after fence.i)
   * - flush while a prefetch read is in flight
     - the read completes into its prefetch buffer (dropped after fence.i)
   * - demand miss on a line whose prefetch read is in flight
     - the demand waits for that read, and no second read is issued
   * - demand miss and prefetch probe on one line in one cycle
     - the demand read is issued, the prefetch is dropped
   * - AXI error on a prefetch read
     - not reported. A demand fetch of the line reads it again
   * - flush while an L2 TLB request is outstanding
     - the response is taken, and fills the ITLB unless sfence.vma or satp
       write intervened
   * - rename transfer and a mispredict or flush
     - the back end discards the micro-ops of that transfer
   * - early redirect from predecode and a mispredict or flush
     - the early redirect is dropped
   * - reset with traffic in flight
     - everything is aborted, see reset above
