Fetch, I-cache and ITLB
=======================

Fetch takes the final FTQ blocks in order and hands each one to predecode as
a ``clw_fetch_block_t``: the whole aligned 32-byte window, its fault, and,
for the blocks listed under Next halfword, the first halfword of the next
window with its own fault. Beside it, a prefetch probe reads ahead the lines of the
blocks that the FTQ prefetch pointer offers. Four modules do the work.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - module
     - contents
   * - ``clw_itlb``
     - 48-entry fully associative ITLB, permission and range checks, L2 TLB
       port
   * - ``clw_icache``
     - f0 and f1, tag and data arrays, valid bits, pseudo-LRU, return queue
   * - ``clw_icache_fill``
     - 4 fill buffers and the AXI4 read master
   * - ``clw_icache_prefetch``
     - 2 prefetch buffers, their AXI requests and reuse

``clw_itlb`` is instantiated at the top level next to ``clw_icache``, as the
unit table of the Microarchitecture notes shows, so there is no deviation to
record for its placement.

Pipeline
--------

Every access goes through two stages.

- **f0.** The access is chosen, the ITLB compares the virtual address with
  its 48 entries, and the tag and data arrays get the set index
  ``va[11:6]``. The ITLB result is registered at the end of f0.
- **f1.** The 8 tags are compared with the physical page number from the
  ITLB, and the hitting way's half is selected. A miss looks for a fill
  buffer that already holds or fetches the line, or allocates a free one.

A block accepted from the FTQ gets a return queue entry in f0. The f1 result
is written into that entry, and the oldest entry is offered to predecode as
soon as it is complete. When the oldest entry completes in f1 itself, f1
drives predecode directly, so a hit is delivered in the cycle after f0 and
hits flow at one block a cycle. Younger blocks keep going through f0 and f1
while older ones wait for fills, and delivery stays in FTQ order because
only the head of the queue is offered.

f0 takes one access a cycle, chosen in this order:

1. a completed fill, or a prefetch buffer taken by a demand miss, writing
   its line (the arrays are one-port and f0 reads every way)
2. the extra access of the block accepted in the previous cycle
3. a replay of the oldest return queue entry that is waiting for the ITLB
   or for a free fill buffer
4. a new block from the FTQ

``fetch_ftq_ready`` is high only when the new block would win, the return
queue has a free entry, ``ifu_init_done`` is set, fetch is not halted after
a fault or by ``dec_icache_stop``, and neither ``rec_ifu_kill`` nor
``rec_ifu_redirect.valid`` is set.
A line write therefore costs one f0 cycle per miss.

Return queue
------------

The queue has 8 entries. Each entry holds the FTQ block and two parts, the
window and the next halfword. The next-halfword part is used only when the
next window lies in the next line.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - part state
     - meaning
   * - ``PART_BUSY``
     - in f0 or f1
   * - ``PART_TLB``
     - the ITLB missed, replays once the ITLB has no walk in progress
   * - ``PART_NOFB``
     - the line missed and all 4 fill buffers were busy, replays once one
       is free
   * - ``PART_FILL``
     - waits for its fill buffer, and copies the data when the buffer has
       its last beat
   * - ``PART_DONE``
     - data or fault present

A block is complete when both parts are done. ``rec_ifu_kill`` and
``rec_ifu_redirect.valid`` clear f1, the pending extra access and every
entry at the clock edge, whatever the redirect source. After a block with a
fault on the window, or with ``end_offset`` 16 and a fault on the next
halfword, is taken by predecode, every younger entry is cleared and f0 takes
nothing until the next kill or redirect (see Faults on the next window).
Decode stops the same way after an illegal instruction, which the I-cache
cannot see. While ``dec_icache_stop`` is set, every entry is cleared
and f0 takes nothing.

Next halfword
-------------

A block carries ``next_valid`` and the first halfword of the next window
when its ``end_offset`` is 16, when it starts in the lower half of a line,
or when its ``end_offset`` is 15 and it is either predicted taken or the
first block that fetch takes after a kill or redirect (the restart block).

- In the lower half of a line, the next window is the upper half of the
  same line. f0 reads both data halves of every way in one access, so the
  halfword comes with the window, from the same tag compare or fill buffer.
- In the upper half of a line, the next window is in the next line, and at
  offset ``0xfe0`` of a page it is also in the next page. A block whose
  ``end_offset`` is 16 then takes an extra access in the following f0
  cycle, with its own ITLB lookup of ``{start_pc[63:5] + 1, 5'b0}``. It can
  miss in the ITLB or the cache and wait like any other access.
- A taken block or a restart block in the upper half whose ``end_offset``
  is 15 takes the same extra access, but uses it only on an ITLB hit
  together with a cache hit, or on a fault that the ITLB reports at once.
  A restart block that is not taken also uses a complete clean buffer.
  On an ITLB miss (whose walk still starts) or on a line that is missing
  or still being read it waits for nothing, allocates no fill buffer,
  sends no link report and leaves the halfword out (``next_valid``
  clear).

The halfword lets predecode finish a 32-bit instruction at position 15 with
the block itself. A restart at such an instruction then reaches the decoders
without waiting for the next block. A taken block that ends at 15 can hold
such an instruction only when its slot is wrong (an aliased BTB entry), and
with the halfword predecode cuts the block after the instruction rather than
carry it (Decode, Early redirect). In the lower half the halfword costs
nothing. In the upper half the extra access takes one f0 cycle, and the
block is delivered one cycle after its window. We do not let such a block
wait for a walk or a fill, because a right transfer at 15 does not need the
halfword. Without it a wrong slot falls back to the carry and the early
redirect for a missing halfword, so a restart of this kind meets its budget
only when the next line hits as well.

A restart block that falls through at 15 would otherwise wait for the next
block to bring the halfword. That block reaches f0 in the cycle after the
restart block, except when s2 overrides the restart block, which delays it
by three cycles (Microarchitecture, Redirect timing). The restart block
therefore takes the extra access whatever its prediction. When it is not
taken, a complete buffer counts as a hit, because no line is written in
the first cycles after a kill or redirect (see Arrays) and the next block
would take the line from the buffer. A taken block leaves the buffers
alone, because its next line is off the predicted path and taking a
prefetch buffer would write that line into the cache. The flag that marks the restart block is set by
``rec_ifu_kill`` and ``rec_ifu_redirect.valid`` and cleared by the next
block taken from the FTQ, and reset clears it.

``next_valid`` is clear for a later not-taken block in the upper half, so
predecode carries a straddling instruction of such a block itself. We take
no extra access for it, because the next block is the sequential one and
brings the same halfword, and an extra f0 cycle for every such block would
slow straight-line code through the decoders.

Faults on the next window
~~~~~~~~~~~~~~~~~~~~~~~~~

A fault on the next window belongs to a block's instruction only when that
instruction is 32 bits long and starts at position 15 (Interface,
Exceptions). The I-cache does not find instruction boundaries, so the halt
after a fault depends on the block's end.

- A block with ``end_offset`` 16 is predicted to end in the next window.
  A fault on its next halfword halts fetch like a fault on its window. When
  no 32-bit instruction starts at 15, the slot is wrong and predecode
  raises an early redirect, which ends the halt.
- A taken block or a restart block with ``end_offset`` 15 halts fetch only
  for a fault on its own window. A fault on the next halfword, which its
  extra access takes only from the ITLB at once (an entry without execute
  permission, say), is passed to predecode in ``next_exc_valid``, and
  fetch goes on at the block target, or with the next window after a
  restart block that is not taken.

For the second kind of block, predecode decides by the instruction that
holds position 15. These are the outcomes with the next window faulting.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - block
     - outcome
   * - 16-bit instruction at 15, or the end of a 32-bit one at 14
     - the fault is not used. Fetch goes on unless predecode redirects for
       a wrong slot, target or kind (Decode, Early redirect), and the next
       fetch from the faulting page takes the fault itself
   * - 32-bit instruction at 15
     - exception micro-op at the instruction, with the cause of the next
       window and ``exc_tval = pc + 2``. Decode then raises
       ``dec_icache_stop``, which clears the return queue and stops f0
   * - an unpredicted ``jal`` before position 15
     - early redirect for the ``jal``, the fault is not used

Between the delivery of such a block and ``dec_icache_stop``, f0 can take
younger blocks of the same path, and predecode drops them. When the
halfword is left out, predecode carries a 32-bit instruction at 15, and the
fault of the next window reaches it with the next block (Decode, Fetch
faults). Note that a walk that faults fills no ITLB entry, so a block of
this kind at the end of a page before an unmapped page starts a walk at
every fetch from the I-cache, and other ITLB misses wait behind it.

Arrays
------

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - array
     - shape
     - notes
   * - data
     - 16 x ``clw_ram_1p`` 64 x 256
     - one RAM per way and half line, so a window and the next half are
       read together
   * - tags
     - 8 x ``clw_ram_1p`` 64 x 36
     - physical address bits 47 to 12, one RAM per way
   * - valid bits
     - 64 x 8 flops
     - cleared by reset and by fence.i in its cycle
   * - pseudo-LRU
     - 64 x 7 flops
     - tree per set, touched on every hit and every line write

The cache is virtually indexed and physically tagged. The index bits 11 to 6
lie inside the 4 KiB page offset, so a line has one possible set and there
are no aliases. A line write goes to the lowest invalid way of the set, or
else to the pseudo-LRU victim.

A line write takes two cycles, so that the write and its report to the
micro-op cache start at flops:

- In the choice cycle the first complete, clean buffer (a prefetch buffer
  only once a demand miss has taken it) is chosen with its set, its victim
  way and whether that way holds a valid line, and these are registered.
  No choice is made while a write is registered or fence.i is asserted,
  nor in the cycle of ``rec_ifu_kill`` or ``rec_ifu_redirect.valid`` and
  the five cycles after it. A write then never takes the f0 cycle of a
  restart block, of its extra access or of the block after it (c5 to c7 of
  Microarchitecture, Redirect timing). A block that waits on a complete
  buffer takes its data from the buffer, so the hold delays no fetch.
- In the write cycle the tag and data arrays, the valid bit, the
  pseudo-LRU state, the buffer release and the prefetch tag copy are written
  from those registers. ``icache_uopc_evict_valid`` is asserted in this
  cycle with ``icache_uopc_evict_set`` and ``icache_uopc_evict_way`` when
  the victim was valid, together with ``icache_uopc_write_valid`` and the
  buffer number. f0 takes no access in this cycle.

The old line stays valid, and can be hit, until the edge of the write cycle,
so the report comes in the cycle in which the bytes are replaced. Writes
come at most every second cycle, which a line of four AXI beats never
reaches, and a way chosen for a set cannot go stale through another write
in between.

Fill buffers and AXI
--------------------

Buffers are numbered by their AXI ID. The 4 fill buffers are 0 to 3 and the
2 prefetch buffers are 4 and 5 (see Prefetch). A return queue part that waits
on a buffer holds this number. A fill buffer is allocated in f1 for a line
that no other live buffer holds, and issues one wrapping burst of 4 beats of
16 bytes (``arlen`` 3, ``arsize`` 4, ``arburst`` WRAP) starting at the beat
that holds the block's first halfword (beat 0 for an extra access). The AR
channel is a register that holds its request until ``axi_arready``. When it
is free it takes the lowest fill buffer waiting to issue, and a prefetch
buffer only when no fill buffer waits.
``axi_rready`` comes from a flop that reset clears, so it is low during reset
and in the first cycle after release, and high in every later cycle.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - buffer state
     - meaning
   * - ``FB_FREE``
     - can be allocated
   * - ``FB_REQ``
     - waiting for the AR register
   * - ``FB_RESP``
     - burst issued, beats arriving in any interleaving with other IDs
   * - ``FB_DONE``
     - every beat in. Waiting entries copy the data in the first cycle of
       this state. A clean buffer then writes its line and is freed. A
       buffer with an error or poison is freed without a write

A block that waits on a buffer is completed when the buffer's last beat has
arrived, not when its own beats arrive. We do this because an error on any
beat faults the whole line, and that is known only at the last beat. An f1
access that finds a buffer in ``FB_DONE`` takes the data from the buffer,
which covers the cycle in which the line is written.

A buffer is freed only from ``FB_DONE``, so an ID is never reused before its
last beat. Freeing clears its poison and error flags. A buffer with an ``rresp`` error on any beat gives an instruction
access fault to every block waiting on it and is never written into the
cache.

Flushes and fence.i
-------------------

A flush never cancels a fill. The fill completes and writes the cache, so a
block fetched again after the flush hits. fence.i (``FLUSH_FENCE_I``) acts
in its own cycle:

- every valid bit is cleared, a line write in its write cycle is dropped and
  no write is chosen
- every allocated buffer is poisoned, whether its beats are still arriving
  or it is complete and not yet written. A poisoned buffer is never matched
  by f1 and never written, and is freed after its last beat
- the kill of the same cycle empties f1 and the return queue

A fetch after fence.i therefore misses and allocates a new buffer, with a new
ID if the poisoned one is still in flight, and sees only bytes read after the
fence.i.

Prefetch
--------

The FTQ offers the block at its prefetch pointer on
``ftq_icache_prefetch_valid`` with ``ftq_icache_prefetch_pc`` and
``ftq_icache_prefetch_idx``, and the I-cache takes it with
``icache_ftq_prefetch_ready``. The probe runs in two stages of its own.

- **p0.** The block is taken. If its line (``pc[63:6]``) equals the line of
  the last block taken since the last redirect, it is dropped here.
  Otherwise the ITLB probe port compares the address with the 48 entries,
  and the second copy of the tags is read at ``pc[11:6]``.
- **p1.** The 8 tags and valid bits are compared with the probed PPN, and the
  line is compared with every live fill and prefetch buffer. A line that
  misses everywhere allocates a prefetch buffer, which issues one wrapping
  burst of 4 beats starting at beat 0.

The tag copy is a ``clw_ram_1r1w`` per way, written by every line write
together with the main tags, so the probe never takes an f0 cycle. The
valid bits are shared with f0. ``icache_ftq_prefetch_ready`` is high when
``ifu_init_done`` is set, there is no kill or redirect in the cycle, and
more prefetch buffers can be allocated than p1 may take in the same cycle
(one if p1 holds a block, else none).

A block is dropped without a read in p1 when any of these holds:

- the ITLB probe has no allowed translation (see ITLB, probe port)
- a valid tag in the set matches
- a live fill buffer or prefetch buffer holds the line (live means allocated
  and not poisoned, and for a prefetch buffer also without an error)
- f1 allocates a fill buffer for the same line in the same cycle
- the line was written into the cache in the previous cycle, whose tag copy
  write the p0 read did not see
- no prefetch buffer can be allocated, because f1 took the last one
- a kill or redirect is in the cycle

Prefetch buffers share ``clw_icache_fill`` and its states with the fill
buffers. They differ in ``FB_DONE``, where a clean prefetch buffer keeps its
line until a demand miss takes it or the buffer is reused. A poisoned buffer
or one with an error is freed at the end of its first cycle in ``FB_DONE``,
without a write. The probe logic, the flags below and the choice of buffer
sit in ``clw_icache_prefetch``.

Besides poison (fence.i) and error (an ``rresp`` error on any beat), each
prefetch buffer keeps two flags: taken (a demand miss has used the line) and
released (the line may be dropped for a new prefetch). A buffer is allocated
in p1 when it is ``FB_FREE``, or when it is ``FB_DONE``, clean, not taken and
released and f1 does not match it in that cycle. A free buffer is chosen
before one that holds a line, and the lower number first. A buffer is
released when fetch takes the block that allocated it from the FTQ
(``ftq_icache_served`` with its FTQ index), when f0 takes that block, or at
any kill or redirect. Until then a completed line waits for the demand fetch
that the prefetch ran ahead of. A block that hits in the micro-op cache never
reaches f0, so we release its buffer as it leaves the FTQ. Its line then
stays available to a later demand miss until the buffer is reused, and a
taken buffer is freed once its line is written into the cache.

A demand access that misses in the cache looks for its line in the fill
buffers first and then in the live prefetch buffers. The first demand access
that finds a prefetch buffer sets its taken flag and pulses
``perf_prefetch_hit`` in the next cycle.

- A buffer in ``FB_DONE`` serves the access in f1 like a finished fill
  buffer. Once taken, the buffer writes its line into the cache by the same
  path and rules as a fill buffer, with eviction report, and is then freed.
- A buffer still in flight holds the access in ``PART_FILL`` with the
  buffer's number, and no second read is issued. At the last beat a clean
  buffer completes the part with its data and is then written into the
  cache. A buffer with an error sends the part back to ``PART_NOFB``, so it
  replays, misses, allocates a fill buffer and reads the line again. Only an
  error on that demand read gives the instruction access fault.

``perf_icache_miss`` pulses for every fill buffer allocation, so the demand
misses of a run are the sum of ``perf_icache_miss`` and
``perf_prefetch_hit``.

A redirect or flush never cancels a prefetch read. A read for a dropped
block completes into its buffer, which is released, and its line can still
serve a later demand miss until the buffer is reused. fence.i treats
prefetch buffers like fill buffers. Every allocated buffer is poisoned in
the fence.i cycle, whether its beats are still arriving, it is complete, or
it is taken and writing its line in that cycle (the write is dropped). A
poisoned buffer is never matched and never written, and is freed only after
its last beat, so its ID is not reused while beats of the old read can
still arrive.

Results
~~~~~~~

``footprint`` calls 24 functions of 2 KiB of straight-line code in turn, six
times, so every pass sweeps 48 KiB through the 32 KiB cache and every line
misses. These figures come from its two runs in ``make test_top``.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - run
     - L2 latency
     - demand reads
     - prefetch hits
     - micro-ops per cycle
   * - ``footprint``
     - 4
     - 2,601
     - 2,025
     - 2.94
   * - ``footprint_slow_l2``
     - 20 to 40
     - 2,442
     - 2,172
     - 1.45

Prefetch served 44% and 47% of the line misses. Note that the read port
carries one line of 16 instructions in four cycles, so straight-line code
that misses on every line cannot pass four micro-ops a cycle.

The harness also counts how often prefetch stopped for want of a buffer,
that is, the FTQ offered a block and neither prefetch buffer could be
allocated (``prefetch buffer waits``, counted by
``clw_prefetch_wait_observer``). Before and after the release by
``ftq_icache_served`` the two runs gave the same figures:

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - run
     - stops
     - cycles stopped
     - of which a completed line was held for its block
   * - ``footprint``
     - 2,892
     - 12,921
     - 162 (after)
   * - ``footprint_slow_l2``
     - 3,578
     - 40,800
     - 156 (after)

``footprint`` never hits in the micro-op cache, so every block reaches f0
and released its buffer there before the change too. A prefetch is only
made for a line that the I-cache lacks, and the micro-op cache holds no
block of such a line, because it is inclusive of the I-cache. The stops in
these runs are therefore reads in flight, or a last free buffer kept for
the block in p1, and a buffer held for a block that the micro-op cache
serves is rare. The release makes sure that it
cannot last until the next redirect.

Meeting cases
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - demand fetch and prefetch in one cycle or on one line
     - outcome
   * - p1 and f1 miss on the same line in one cycle
     - f1 allocates the fill buffer, p1 drops the block
   * - p1 finds the line in a fill buffer, or f1 finds it in a prefetch
       buffer
     - no second read. f1 waits on or takes the prefetch buffer
   * - f1 takes a prefetch buffer that p1 would reuse in that cycle
     - the buffer is not reused, p1 takes another or drops the block
   * - a fill buffer and a taken prefetch buffer both wait to write
     - the lower buffer number writes first, one line per cycle
   * - prefetch buffer in flight gets an error while a demand access waits
       on it
     - no fault, the access replays and reads the line again
   * - prefetch buffer completes with an error and no demand waits
     - freed, nothing reported
   * - fence.i with a prefetch read outstanding
     - poisoned, beats dropped, freed after the last beat, the ID then
       reused
   * - fence.i with a completed prefetch buffer, taken or not, or one
       writing its line in that cycle
     - poisoned and freed, the write is dropped
   * - flush or mispredict with a prefetch read outstanding
     - the read completes into its buffer and can serve later demand misses
   * - a prefetch and a demand access both need the AR register
     - the fill buffer goes first

ITLB
----

An entry holds the VPN, ASID, satp mode, level, PPN and the G, U, X and A
bits. It matches when it is valid, its mode equals ``csr_satp.mode``, it is
global or its ASID equals ``csr_satp.asid``, and the VPN bits above the
page size are equal. Entries are tagged by mode as well as ASID, so a satp
write that changes the mode never hits an entry of the other mode. A miss
allocates the lowest invalid entry, or else the entry named by a
round-robin pointer.

The lookup result follows the Exceptions table of the Interface notes.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - case
     - result
   * - M-mode or satp mode Bare
     - PA equals VA, access fault when ``va[63:48]`` is not zero
   * - not canonical for the mode
     - page fault
   * - hit, with X clear, A clear, U clear in U-mode or U set in S-mode
     - page fault
   * - hit, PPN bits 43 to 36 not zero
     - access fault
   * - hit
     - PPN with the VPN bits below the page size filled in
   * - miss
     - the access replays after a walk

Only one walk is in progress at a time. A lookup that misses while no walk
is in progress starts one and pulses ``perf_itlb_miss``. The request is held
until ``ptw_req_ready``. The response fills an entry only if no sfence.vma or
satp write was seen from the f0 cycle of the missing lookup up to and
including the response cycle. That window begins one cycle before
``ptw_req_valid`` first rises, because the lookup that misses already
samples the flush.
A response with a page fault or access fault fills nothing. Its cause is
kept in a one-entry fault record that the replaying access hits, and the
record is cleared by any redirect or flush.

Probe port
~~~~~~~~~~

The probe port compares its address with the same 48 entries in the same
way, with its own comparators. It reports a hit only where a demand lookup
would give a PPN without a fault or a miss: translation off with
``va[63:48]`` zero, or a canonical address that hits an entry with every
check passed and the PPN in range. Everything else, including a hit on the
fault record, is a probe miss. A probe never starts a walk, never touches
the fault record or the replacement pointer, and never pulses
``perf_itlb_miss``. Its result is registered like the demand result.

sfence.vma invalidates, in its cycle, every entry that matches both of its
operands. Without ``vaddr_valid`` every address matches. With ``asid_valid``
only non-global entries of that ASID match. A satp write keeps every entry,
and a privilege change needs no action because the checks use ``csr_priv``
at lookup.

Links between the ITLB and the I-cache
--------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 34 14 52

   * - signal
     - width
     - meaning
   * - ``icache_itlb_valid_f0``
     - 1
     - lookup in this cycle
   * - ``icache_itlb_vaddr_f0``
     - 64
     - virtual address of the access
   * - ``itlb_icache_miss_f1``
     - 1
     - no translation, the access replays
   * - ``itlb_icache_ppn_f1``
     - 36
     - physical address bits 47 to 12
   * - ``itlb_icache_exc_valid_f1``, ``itlb_icache_exc_cause_f1``
     - 1, 4
     - page fault or access fault of the access
   * - ``itlb_icache_busy``
     - 1
     - a walk is in progress, accesses waiting for the ITLB do not replay
   * - ``icache_itlb_probe_valid_p0``
     - 1
     - prefetch probe lookup in this cycle
   * - ``icache_itlb_probe_vaddr_p0``
     - 64
     - virtual address of the probe
   * - ``itlb_icache_probe_hit_p1``
     - 1
     - the probe has an allowed translation
   * - ``itlb_icache_probe_ppn_p1``
     - 36
     - physical address bits 47 to 12 of the probe

Assertions
----------

Two checker modules are bound into the design.

- ``clw_axi_checker`` (in ``clw_icache``): AR stable until accepted, burst
  constants and alignment, ARID below 6 and prefetch reads from beat 0, no
  ID reused before its last beat, no ARVALID before ``ifu_init_done``, R
  beats only for outstanding IDs, RLAST on the fourth beat, RREADY high
  after reset, every outstanding ID owned by a live buffer, no poison or
  error flag on a free buffer, allocation of free buffers only (or of a
  finished prefetch buffer that no demand access took), no two live buffers
  on one line, and line writes only from clean buffers outside a fence.i
  cycle, and from a prefetch buffer only once a demand access took it.
- ``clw_ptw_checker`` (in ``clw_itlb``): at most one request outstanding,
  responses only when one is outstanding, request stable until accepted,
  no request before ``ifu_init_done``, and requests only in Sv39 or Sv48.

Verification
------------

The I-cache testbench (``make test_icache``) drives ``clw_icache`` and
``clw_itlb`` wired as at the top level. Its AXI model returns beats after a
random delay, interleaves IDs, and gives an error on one random beat of
every line in a fixed pseudo-random set. Its L2 TLB model answers from page
tables that are either listed by a case or derived from a hash of the page.
Expected values come from the testbench's own translation rules, written
from the Interface notes, and from a memory image in which every halfword is
a hash of its address and a generation number. The testbench moves to a new
generation in the fence.i cycle, so every byte delivered after a fence.i is
checked to be new. The ITLB cases also keep a model of the entries the ITLB
may hold and check the number of walks after every block.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - case
     - what it checks
   * - ``icache_hit_throughput``
     - 400 hit blocks delivered in 401 cycles
   * - ``icache_fill_buffer_serve``
     - a second block on a missing line, sent after a swept gap, reaches f1
       in the cycle the buffer completes and takes the window and the next
       halfword from the buffer
   * - ``icache_flush_during_fill``
     - a flush while a fill is in flight, the fill returning afterwards and
       the line then hitting without a new burst
   * - ``icache_fence_i_during_fill``
     - fence.i with a fill in flight, a refetch before the old beats return
       taking a new burst and new bytes
   * - ``icache_next_halfword``
     - end offset 16 in the lower half, at the top of a line and at the end
       of a page, an ITLB miss on the second page, faults on the second
       page, not-taken blocks in both halves of a line, and taken blocks
       that end at 15 or below in both halves
   * - ``icache_restart_at_15``
     - not-taken blocks that end at 15 in the upper half of a line, each
       sent as the first block after a mispredict. With the next line a hit
       the halfword comes at most 2 cycles after f0, and the same block sent
       again behind it gets none. With the next line missing it is left
       out without a read, and with the line complete in a fill buffer whose
       write the mispredicts hold back it comes from the buffer. At the end
       of a page the halfword comes from a page in the ITLB, and with the
       next page missing from the ITLB it is left out, fetch goes on, and
       the one walk serves the next block as well
   * - ``icache_taken_at_15``
     - taken blocks that end at 15 in the upper half of a line, with the
       next line a hit (halfword delivered at most 2 cycles after f0) and a
       miss (no read, halfword left out, at most 2 cycles), and at the end
       of a page. With the next page missing in the ITLB the halfword is
       left out and fetch goes on. With the next page in the ITLB without
       execute permission, a 16-bit instruction at 15 must not halt fetch
       and its target block must follow. For a 32-bit one the testbench
       stands in for decode and raises ``dec_icache_stop`` 1 to 4 cycles
       after the delivery, and f0 must take nothing while it is set
   * - ``itlb_canonical_and_range``
     - non-canonical and out-of-range PCs in M-mode, Bare, Sv39 and Sv48
   * - ``itlb_page_sizes``
     - 4 KiB, 2 MiB and 1 GiB pages in Sv39, 512 GiB pages in Sv48, one walk
       per page, and a PPN above the physical range
   * - ``itlb_asid_and_global``
     - ASID matching, global pages across ASIDs, and a privilege change
   * - ``itlb_sfence_vma``
     - sfence.vma with and without each operand after the page tables
       change, checked against the entries that must survive
   * - ``itlb_replacement_after_reset``
     - after a reset, 48 pages fill every entry and the walk of a 49th page
       is kept
   * - ``itlb_fault_dropped_by_redirect``
     - a faulting walk answered in the cycle of a mispredict leaves no fault
       record, so the next fetch of the page walks again
   * - ``itlb_response_after_flush``
     - a walk answered after an exception flush fills the ITLB, and one
       answered after sfence.vma or a satp write does not
   * - ``icache_prefetch_hit``
     - six lines sent while fetch waits get exactly two prefetch reads. No
       line is read twice, every prefetched line is taken, and a second pass
       hits in the cache
   * - ``icache_prefetch_join``
     - demand accesses sent 0 to 24 cycles after a prefetch read was issued
       wait for it and issue no read of their own
   * - ``icache_prefetch_error``
     - a prefetch read that fails, once complete and once in flight under a
       waiting access, is not reported, and the line is read again
   * - ``icache_prefetch_fence_done``
     - fence.i with two completed prefetch buffers, after which both lines
       are read again with new bytes (design review row 14)
   * - ``icache_prefetch_fence_flight``
     - fence.i with both prefetch reads outstanding and new prefetches
       waiting for their IDs, then new bytes (design review row 10)
   * - ``icache_prefetch_flush``
     - one and two flushes while a prefetch read is in flight, the read
       returning afterwards and serving the line without a new read
   * - ``icache_prefetch_probe``
     - no walk and no prefetch read for a page missing from the ITLB or
       without execute permission, and prefetch reads for a page present
   * - ``icache_random_bare``, ``_sv39``, ``_sv48``
     - 15,000 random blocks each with random backpressure, mispredicts,
       early redirects, fence.i, sfence.vma, satp writes and flushes, with
       the FTQ model also offering its blocks for prefetch and holding
       fetch back at random. A quarter of the blocks that end at 15 are
       taken, and the decode stand-in above stops fetch after a fault on
       the next window under a 32-bit instruction at 15
   * - ``icache_random_reset``
     - the same traffic with resets in mid-traffic and fetch in the first
       cycle after reset

Every accepted block must be delivered within 400 cycles unless a kill or
redirect drops it first. Without this bound a block that never completes
would be hidden by the next kill. In phases without a reset, the number of
``perf_icache_miss`` pulses must equal the number of demand bursts (IDs 0 to
3) and the number of
``perf_itlb_miss`` pulses the number of walks. The random phases also count
cover points (buffer hits, joins of a fill in flight, all buffers busy, ITLB
replays, extra accesses, fence.i and kills with fills in flight, a full
return queue, and for prefetch buffers serves, joins, a failed read under a
waiting access, reuse of a released buffer, a probe and a demand miss on one
line in one cycle, and fence.i with a prefetch read due or complete) and fail
if any stays at zero. A run of every case also fails when no next halfword
was left out and when no next-window fault met a 16-bit or a 32-bit
instruction at 15. In the random phases some lines fail on prefetch reads
only, so a fault on them can only come from a reported prefetch error, and
the AXI model fails any AR whose ID still has beats due.

Every case passed with seeds 1 to 4. Seeds 5 to 8 and 11 to 14 passed
before the two ITLB replacement and fault-record cases were added. Ten
one-line faults were
put into copies of the RTL by hand (no poison at fence.i, line write in the
fence.i cycle, ASID ignored in the match, global bit ignored by sfence.vma,
stale walk response filled, poisoned buffer matched, U check dropped in
S-mode, wrong Sv39 canonical bit, wrong next halfword from a finished
buffer, replay issued behind an extra access) and each made seed 1 fail.
