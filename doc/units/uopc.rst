Micro-op cache unit
===================

The micro-op cache is ``clw_uopc`` with eleven modules inside it, and
``clw_uopc_writer`` beside it, which holds the staging buffer and writes the
queue in FTQ order. ``clw_uopc`` itself keeps the skip tracking of the
previous block and takes the lookup decision. The
parts are split by function so that synthesis maps each one alone. The rules
they follow are given in the Microarchitecture notes (Micro-op cache). This
page gives their ports, storage and checks.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - module
     - contents
     - storage
   * - ``clw_uopc``
     - skip tracking, lookup decision, wiring
     - none
   * - ``clw_uopc_tags``
     - four ``clw_uopc_tag_bank`` of 16 sets each, and the bank select of
       the two row reads (look-ahead and line queue)
     - none
   * - ``clw_uopc_tag_bank``
     - tags, valid bits, way links, re-reference values and bypass bits of
       the lines of 16 sets, the two row reads, the row update and the
       clearing of lines on an eviction. Synthesis maps each bank alone
     - flops
   * - ``clw_uopc_ahead``
     - look-ahead stage: candidate select, tag row read, matches for the
       keys with and without the skip and for the window keys at halfwords
       0 and 1, their correction for line writes and evictions, the choice
       of the window copy, the entry of each key into it, and the ways the
       data macros read
     - flops
   * - ``clw_uopc_match``
     - own and shared matches of one key on one tag row. Instanced four
       times in the look-ahead, and twice in the line queue for the check of
       a queued block and for the copy at halfword 0 of its window
     - none
   * - ``clw_uopc_lookup``
     - prefix check and hit rule on the matching ways, and the lines a hit
       reads, from the entry line for a block that enters the window copy.
       Instanced twice, for the decision on the look-ahead's registered
       matches and for the check of a queued block against the start's
       copy, which stays combinational and never enters
     - none
   * - ``clw_uopc_fill``
     - fill buffer that collects decoder micro-ops into blocks, and the
       held lanes of the blocks that end behind another in one writer
       cycle, offered one a cycle
     - flops, 1,526 of them in the held lanes
   * - ``clw_uopc_links``
     - way links, fill permission, successor-hit bit and successor-take
       bit of each FTQ entry
     - flops
   * - ``clw_uopc_queue``
     - line queue of two blocks, the set of the next row read, and the line
       decision: sharing, transfer records, entry points, hidden lines,
       removal of the older copy and of the lines that a whole window copy
       takes over, victim choice
     - flops
   * - ``clw_uopc_row``
     - registered tag row of the set of the next line decision, its
       corrections for the changes of the set at its edge and in the
       decision cycle
     - flops
   * - ``clw_uopc_write``
     - write stage registers of the decided line, the eviction and flush
       check of the written line, and the data macros with their enable,
       write enable and address flops
     - 8 ways of 10 ``clw_ram_1p`` (9 of 64 x 112 and one of 64 x 144)
   * - ``clw_uopc_hit``
     - u1 registers of a hit, the three lines laid end to end and shifted
       by the owner count of a shared line or the slot of the entry
       micro-op, rebuilt micro-op fields
     - flops
   * - ``clw_uopc_writer``
     - staging buffer of two blocks, decoder remainder, queue writer
     - flops

``clw_uopc_pkg`` holds the tag, link and queued block types, the fields of
a line that the hit rule reads (``clw_uopc_end_t``, which the look-ahead
registers), and the helper functions that more than one of these modules
uses (key, window key, entry slot, transfer records and their compare
with a taken end, same start, spill, eviction and link resolution).

Shared types
------------

``clw_pkg`` holds the record of a hit block, and the stored micro-op
(``clw_uopc_entry_t``) and line (``clw_uopc_line_t``) of the data ways,
whose fields are listed under Data macros.

.. list-table::
   :header-rows: 1
   :widths: 30 16 54

   * - field
     - width
     - meaning
   * - ``clw_uopc_block_t.ftq_idx``
     - 6
     - FTQ entry of the hit block
   * - ``clw_uopc_block_t.wait_valid``
     - 1
     - a block that went to the decoders was taken from the FTQ just
       before this one, since the last kill or redirect
   * - ``clw_uopc_block_t.wait_idx``
     - 6
     - FTQ entry of that block
   * - ``clw_uopc_block_t.count``
     - 5
     - micro-ops in the block, 1 to 16
   * - ``clw_uopc_block_t.uops``
     - 16 x ``clw_uop_t``
     - micro-ops in program order from entry 0, fields rebuilt as the
       Microarchitecture notes say. Entries from ``count`` on are zero

Ports of clw_uopc
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 6 22 42

   * - port
     - dir
     - type or width
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock, asynchronous active-low reset
   * - ``csr_priv``
     - in
     - ``clw_priv_e``
     - compared with ``priv`` at lookup, stored at fill
   * - ``flush``
     - in
     - ``clw_flush_t``
     - kinds ``FLUSH_FENCE_I``, ``FLUSH_SFENCE_VMA`` and ``FLUSH_SATP``
       clear every line at the clock edge
   * - ``rec_ifu_kill``
     - in
     - 1
     - clears u0 state, u1 and the fill buffer. Queued blocks stay and are
       written alone
   * - ``rec_ifu_redirect``
     - in
     - ``clw_redirect_t``
     - clears u1. With source ``REDIRECT_EARLY`` the next block taken is not
       looked up
   * - ``ftq_fetch_valid``
     - in
     - 1
     - FTQ block at the fetch pointer
   * - ``ftq_fetch_block``
     - in
     - ``clw_ftq_fetch_t``
     - the block, valid as the look-ahead candidate whenever
       ``ftq_fetch_alloc`` is set
   * - ``ftq_fetch_alloc``
     - in
     - 1
     - the entry at the fetch pointer is allocated, its start PC is written
   * - ``ftq_fetch_next_valid``, ``ftq_fetch_next_pc``
     - in
     - 1, ``clw_pc_t``
     - the entry after the fetch pointer is allocated, with its start PC
   * - ``fetch_ftq_ready``
     - out
     - 1
     - block taken this cycle (u0). Set on a hit when ``wr_uopc_ready`` is
       set, and on a miss when ``icache_uopc_ready`` is set
   * - ``uopc_icache_valid``
     - out
     - 1
     - a block that missed, offered to the I-cache in its u0 cycle
   * - ``uopc_icache_block``
     - out
     - ``clw_ftq_fetch_t``
     - the FTQ record, with ``start_pc`` 2 bytes further in after a hit
       whose last instruction runs into the window
   * - ``icache_uopc_ready``
     - in
     - 1
     - the I-cache takes the block, independent of ``uopc_icache_valid``
   * - ``pd_uopc_valid``
     - in
     - 1
     - predecode processed a block from its input register this cycle. A
       waiting lookup uses the report in the same cycle
   * - ``pd_uopc_ftq_idx``
     - in
     - 6
     - that block's FTQ entry
   * - ``pd_uopc_skip``, ``pd_uopc_carry``
     - in
     - 1 each
     - straddle state predecode keeps for the next block
   * - ``icache_uopc_evict_valid``
     - in
     - 1
     - the I-cache replaces a valid line this cycle
   * - ``icache_uopc_evict_set``, ``icache_uopc_evict_way``
     - in
     - 6, 3
     - set and way of the I-cache line write, valid with either
       ``icache_uopc_evict_valid`` or ``icache_uopc_write_valid``
   * - ``icache_uopc_write_valid``
     - in
     - 1
     - the I-cache writes a buffer into that set and way this cycle
   * - ``icache_uopc_write_buffer``
     - in
     - 3
     - the buffer written, fill buffers 0 to 3 and prefetch buffers 4 and 5
   * - ``icache_uopc_link_valid``
     - in
     - 1
     - f1 read the bytes of a block from a way or a buffer
   * - ``icache_uopc_link_idx``
     - in
     - 6
     - its FTQ entry
   * - ``icache_uopc_link_next``
     - in
     - 1
     - the read is the block's extra access to the next window
   * - ``icache_uopc_link_set``
     - in
     - 6
     - set of the line read
   * - ``icache_uopc_link_pending``, ``icache_uopc_link_id``
     - in
     - 1, 3
     - the way of an I-cache hit, or with ``pending`` the buffer that holds
       the line
   * - ``uopc_wr_valid``
     - out
     - 1
     - a hit block in u1, pushed into the staging buffer at the clock edge
   * - ``uopc_wr_block``
     - out
     - ``clw_uopc_block_t``
     - the hit block
   * - ``uopc_wr_fetch_idx``
     - out
     - 6
     - FTQ entry after the youngest block taken from the FTQ, the age
       reference for dropping staged blocks at an early redirect
   * - ``wr_uopc_ready``
     - in
     - 1
     - the staging buffer has room for a hit taken this cycle
   * - ``wr_uopc_fill_valid``
     - in
     - 8
     - decoder micro-ops written to the queue this cycle, from lane 0
   * - ``wr_uopc_fill_uop``
     - in
     - ``clw_uop_t [8]``
     - those micro-ops
   * - ``perf_uopc_hit``, ``perf_uopc_miss``
     - out
     - 1 each
     - one pulse in the cycle each block is taken from the FTQ

``fetch_ftq_ready`` and ``uopc_icache_valid`` are low while a block that
must be looked up waits for the look-ahead, while a hit waits for a
predecode report, during ``rec_ifu_kill`` and in the cycle
``rec_ifu_redirect`` is valid. ``uopc_icache_valid`` is set only in a cycle
in which the block misses, so a hit is never offered to the I-cache. A miss
offered while the I-cache is not ready is looked up again in the next
cycle.

Ports of clw_uopc_writer
------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 6 22 42

   * - port
     - dir
     - type or width
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock, asynchronous active-low reset
   * - ``rec_ifu_kill``
     - in
     - 1
     - empties the staging buffer and the remainder, and ends the exception
       stop
   * - ``rec_ifu_redirect``
     - in
     - ``clw_redirect_t``
     - with source ``REDIRECT_EARLY``, drops staged blocks younger than its
       ``ftq_idx``
   * - ``pd_rec_early_valid``
     - in
     - 1
     - an early redirect request, no staged block is written this cycle
   * - ``uopc_wr_valid``, ``uopc_wr_block``, ``uopc_wr_fetch_idx``
     - in
     - as above
     - hit block from ``clw_uopc``
   * - ``wr_uopc_ready``
     - out
     - 1
     - fewer than two blocks, counting the one arriving from u1, are left
       unwritten at the end of the cycle
   * - ``dec_uopq_valid``, ``dec_uopq_uop``
     - in
     - 8, ``clw_uop_t [8]``
     - decoder lanes
   * - ``uopq_dec_ready``
     - out
     - 1
     - the remainder is empty, every decoder lane is taken
   * - ``wr_uopq_valid``, ``wr_uopq_uop``
     - out
     - 8, ``clw_uop_rec_t [8]``
     - queue write lanes, from lane 0, all from one source
   * - ``uopq_wr_ready``
     - in
     - 1
     - the queue takes every valid lane
   * - ``wr_uopc_fill_valid``, ``wr_uopc_fill_uop``
     - out
     - 8, ``clw_uop_t [8]``
     - the write lanes of a cycle whose source is the decoder path and
       in which the queue is ready, zero otherwise

Queue writer
------------

Each cycle the writer forms a run from up to three sources, oldest first:
the two staged blocks and the block arriving from u1. A source joins the
run while no decoder block sits before it, and the first 8 micro-ops of the
run are written. Every source starts at slot 0, so lane ``l`` reads slot
``l - s`` of the source whose run starts at ``s``. Each source rotates its
first 8 slots by ``s`` modulo 8 (three stages of 2-to-1 multiplexers), and
each lane then picks one of the three rotated sources, so no lane has more
than three sources. The block left part written becomes the head, and its
slots move down by the micro-ops it gave, by four 2-to-1 stages at the
register input. Decoder lanes that the queue did not take move down by the
written count into the remainder the same way.

Once an exception micro-op has been written from the decoder lanes, the
writer writes nothing from either path until ``rec_ifu_kill``. The micro-op
cache goes on taking blocks from the FTQ while decode holds ``dec_pd_stop``,
and the first hit block after the exception waits for the exception's block,
whose ``eob`` would otherwise release it. Those blocks wait in the staging
buffer, and once it is full ``wr_uopc_ready`` stays low until the kill
empties it. The stop is a flop set from the fill lanes, so it only gates
the turn.

Data macros
-----------

Each way holds 64 rows, one row per set, of 8 stored micro-ops of 144 bits.
A way is built from 10 ``clw_ram_1p`` of 64 rows, nine of 112 bits and one
of 144 bits, which the wrapper maps to four and six 64 x 28 macros, 42 in
all as before. Each of the 80 RAMs has its own enable, write enable and
address flops, loaded in the cycle before from the write decision and the
look-ahead's next set, so a flop drives at most six macros and the
replicas are kept apart in synthesis. The write data register of the line
drives the same bit of every way. A way is written in the write stage of a
line and read otherwise, whenever the look-ahead may hold a block in that
cycle. A hit that needs the way being written waits a cycle. The macros need
no init sweep, because ``valid`` sits in flops and is cleared by reset.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - stored field
     - bits
     - source
   * - ``position``
     - 4
     - ``pc`` bits 4 to 1
   * - ``offset``
     - 5
     - as delivered
   * - ``inst_count``
     - 2
     - as delivered
   * - ``inst``
     - 32
     - as delivered
   * - ``uop_class``, ``fusion``
     - 4, 2
     - as delivered
   * - ``rd``, ``rs1``, ``rs2``, ``rs3``
     - 7 each
     - as delivered
   * - ``imm``
     - 64
     - as delivered
   * - ``cti_kind``
     - 3
     - as delivered

Assertions
----------

``clw_uopc_checker`` is bound into ``clw_uopc`` and
``clw_uopc_writer_checker`` into ``clw_uopc_writer``.

- a block taken from the FTQ pulses exactly one of the two events, a block
  passed to the I-cache is a taken miss, and a hit is never offered to the
  I-cache
- a lookup never matches two lines at one position of a copy (the head,
  base 1 to 8, base 9 to 15), so it never sees two copies of one start
- the fill queue never overflows, never holds a second block without a
  head, and marks no empty entry as released. It loses a block only by
  writing it or at an invalidating flush, releases every queued block at a
  kill, and queues no block in a flush cycle. A queued block has 1 to 16
  micro-ops, the head never writes past its last micro-op, and a line is
  decided only for a head block and never in a cycle that empties the queue
- a line is decided only on the registered row of the head's set, and
  written in exactly the next cycle. A row read again in the next cycle
  equals the registered row with the hit of its cycle, which checks every
  correction, and the written line is valid after its edge exactly when no
  eviction or flush of the write cycle took it
- the macro of the way being written is not read, a hit never uses that
  way, every way that the look-ahead holds is otherwise read at the
  look-ahead's set, and a hit is taken only on the look-ahead's matches of
  its own block
- a hit that enters the window copy has exactly one entry line, among the
  lines it reads, and delivers at least one micro-op. A key that the
  look-ahead enters holds exactly the lines of one window copy, and those
  of the copy at halfword 1 only while no line of the copy at halfword 0
  matches
- the fill lanes are packed from lane 0, and a block that the fill buffer
  collects past 16 micro-ops is marked so that it is not filled
- ``clw_uopc_fill_checker``, bound into ``clw_uopc_fill``, counts the
  block ends of each writer cycle after its first and requires the held
  lanes to hold exactly that many until they are offered or given up. The
  held lanes are packed from lane 0 and end with an ``eob``, a held block
  is offered only in a cycle whose lanes end no block, and it is offered
  in every cycle in which the writer hands no micro-op
- the staging buffer never has to keep more than two blocks, never holds a
  second block without a head, and a hit block arrives only after
  ``wr_uopc_ready`` in its u0 cycle, with 1 to 16 micro-ops. A staged
  block always has 1 to 16 micro-ops left
- the queue write lanes and the decoder lanes are packed from lane 0. Fill
  lanes are a subset of the written decoder lanes, and none is set while
  the queue is not ready or the cache path writes
- every written micro-op continues the block that is open or starts the
  FTQ entry after the last block that ended, until a kill. Each block is
  therefore written once, in FTQ order
- every decoder micro-op and every micro-op of a hit block keeps the rules
  of the Interface notes (Micro-op format) that the internal record relies
  on, and the micro-ops of a hit block share one window, carry no exception
  and have ``pred_taken`` on the last one only
- a hit block enters the staging buffer once and leaves it once, with its
  ``eob`` micro-op, unless a kill or an early redirect drops it. The
  checker keeps the FTQ entries in flight and requires them to match the
  staged blocks

Testbench
---------

``make test_uopc`` drives ``clw_uopc`` alone, with its bound checker,
assertions on and random initial state. The testbench plays the FTQ, the
I-cache, predecode, the decoders and the writer, and keeps a model of the
tags, the fill queue and replacement written from the Micro-op cache notes.
It reads no RTL below the ports.

Code comes from hashes, so no program is needed:

- Every halfword has a fixed length, control-transfer kind and cracking,
  so the instruction boundaries of a window follow from the halfword where
  decoding starts. In half the windows an instruction that starts at the
  last halfword runs across the window end, so whether a window straddles
  depends on the path into it. One instruction in ten without a control
  transfer cracks into two micro-ops, as an AMO does.
- A window whose predecessor, decoded from halfword 0, ends across the
  window end is decoded from halfword 1 on the sequential path. Of the
  entry points drawn in such a window, half are instruction starts of that
  decode, so later starts meet windows whose only window copy is the copy at
  halfword 1, a quarter are halfword 0 itself, so that the copies at
  halfwords 0 and 1 meet in one set, and a quarter are other starts of the
  decode from halfword 0.
- The content of a micro-op (encoding, class, registers, immediate) is a
  hash of its address, of a global version that fence.i, sfence.vma and
  satp writes advance, and of a version for each I-cache line that holds
  one of its halfwords, which an eviction of that line advances. A micro-op
  delivered from evicted bytes therefore differs from the expected one.
- The bench keeps the I-cache's ways and six buffers. A missed block is
  linked to the way that holds its line, or to a buffer that is taken for
  it, in the cycle it is taken, and a block that reads the next line links
  that line in the next cycle. Buffers are written into a way at random,
  the lowest invalid way first, and an eviction names a way that holds a
  line.
- The FTQ walks a list of entry points that each phase draws from 1, 2, 4
  or 32 sets, at low, high canonical and out-of-range addresses. A block is
  predicted taken at one of its control transfers or runs to the window
  end. It never runs past a jump or call, except one that ends its window,
  which is left not taken in half the cases so that the hit rule must
  refuse it. One taken block in twenty carries a wrong kind, and one block
  in fifty is predicted taken before its first instruction or on an
  instruction that is no transfer. The FTQ stops 40 entries past the oldest
  block in the decoders.
- A missed block is decoded in the cycle the I-cache takes it. Predecode
  reports 1 to 6 cycles later, with a carry or a skip when a not-taken block
  ends across the window, and the micro-ops reach the fill lanes in FTQ
  order in random groups, often several blocks in one cycle. One missed
  block in thirty ends in an exception micro-op.
- One random eviction in four takes the I-cache way that the head of the
  line queue or the copy of the FTQ head block is linked to, so that
  queued blocks and lookups meet evictions of their own bytes.
- Evictions, mispredict kills, flushes of every kind (a kill in the request
  cycle and the redirect in the next), early redirects after a predecode
  report, privilege changes and resets arrive at random. A third of the
  phases are quiet, with no kill, flush or random eviction, so that sets
  fill past their ways. No miss is taken in an eviction or buffer write
  cycle, because the notes do not say whether such a block is passed
  before the eviction, nor in the cycle of a next-line report.

In every cycle the testbench checks the following:

- a block taken pulses exactly one event, a hit is never offered to the
  I-cache, and a miss offered carries the FTQ record, with ``start_pc`` 2
  bytes in after a hit that ran into the window
- no block is taken in a kill or redirect cycle, before the look-ahead has
  read it, or before the predecode report that its hit waits for, and a
  block is taken when the model gives its outcome and that path is ready.
  The model keeps the look-ahead as the Micro-op cache notes describe it
  (which block is read, when it is loaded, kept and dropped) and drives
  the head and the entry after it on the FTQ ports in every cycle
- the outcome of every lookup is the model's. The model decides one line
  a cycle from a queue of two blocks, in a cycle in which the set read in
  the cycle before is the head's, and writes it at the edge after. It
  applies the check against the start's copy, hidden lines, the victim
  rule with the ways the look-ahead holds, ageing, the removal of the older
  copy and of the lines of later starts that a whole window copy takes
  over at the last line, the hits of the same cycle, and the entry of a
  block without lines of its own into its window copy. Its lines record
  every transfer of their slots. Its fill offers the first block to end in
  a cycle at once, holds the others and offers one in each cycle without an
  end, and gives up those left at the next end. It decides nothing
  in a cycle whose eviction names the head's set or the set after it. A
  lookup misses when an eviction in its cycle removes any line that matches
  its key, or of the window copy that it enters, and a hit waits when one
  of its ways is written in its cycle. The model decides no line in a cycle
  with an invalidating flush and still writes the line decided before. A
  kill keeps the queued blocks, queues the block offered in its cycle
  unless a flush comes with it, and writes their last lines alone. A
  spilling block takes the link of the next entry only when that entry was
  taken straight after it. The model writes a line invalid when an
  eviction of its cycle takes its bytes, and an eviction removes only the
  lines and queued blocks linked to its way
- a hit block in u1 equals the decoded block at lookup time in every field,
  ``wait_valid`` and ``wait_idx`` included, with zero entries past
  ``count``

``uopc_wr_fetch_idx`` is not checked. A seed fails when one of the cases
counted in Verification (Micro-op cache unit bench) was never reached.

The outcome differences that remain are listed in Known issues.
``+trace_set=N`` prints the model's ways of set N at each of its lookups
and line writes.
