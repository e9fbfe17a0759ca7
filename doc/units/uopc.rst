Micro-op cache unit
===================

The micro-op cache is built from two modules. ``clw_uopc`` holds the tags,
the data macros, the lookup filter in front of the I-cache and the fill
buffer. ``clw_uopc_writer`` holds the staging buffer and writes the queue in
FTQ order. The rules they follow are given in the Microarchitecture notes
(Micro-op cache). This page gives their ports, storage and checks.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - module
     - contents
     - storage
   * - ``clw_uopc``
     - tags, lookup and hit rule, skip tracking, fill buffer and line
       queue, replacement, invalidation
     - tags in flops, 8 ``clw_ram_1p`` of 64 x 1,152
   * - ``clw_uopc_writer``
     - staging buffer of two blocks, decoder remainder, queue writer
     - flops

Shared types
------------

``clw_pkg`` holds the record of a hit block.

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
     - clears u0 state, u1, the fill buffer and the line queue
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
     - the block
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
   * - ``icache_uopc_evict_set``
     - in
     - 6
     - its set. The way input is not used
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

``fetch_ftq_ready`` and ``uopc_icache_valid`` are low while a hit waits for
a predecode report, during ``rec_ifu_kill`` and in the cycle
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
     - empties the staging buffer and the remainder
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
     - 8, ``clw_uop_t [8]``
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

Data macros
-----------

Each way has one ``clw_ram_1p`` of 64 rows, one row per set, holding 8
stored micro-ops of 144 bits. The wrapper maps it to five 64 x 256 macros. A
hit reads only the ways it uses. A line write goes to a way that no hit reads
in its cycle, so reads and fills never wait for each other. The macros need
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
- a set never holds two copies of one key and privilege in a lookup
- the fill queue never overflows and never holds a second block without a
  head, and a line write never lands on a way that a hit reads in the same
  cycle
- the staging buffer never has to keep more than two blocks, never holds a
  second block without a head, and a hit block arrives only after
  ``wr_uopc_ready`` in its u0 cycle
- the queue write lanes and the decoder lanes are packed from lane 0
- every written micro-op continues the block that is open or starts the
  FTQ entry after the last block that ended, until a kill. Each block is
  therefore written once, in FTQ order
