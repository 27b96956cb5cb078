==========================
Mudminnow-FTL architecture
==========================

Mudminnow-FTL keeps the logical-to-physical map of the drive in hardware. Host
commands arrive as descriptors, each 4 KiB logical page is translated through a
map cache held in DRAM, writes are placed into open superblocks, and
die-addressed flash work is sent to the channel controllers. Host data does not
pass through the block. It handles buffer addresses and map entries only.

The translation scheme follows *FMMU: A Hardware-Automated Flash Map Management
Unit for Scalable Performance of NAND Flash-Based SSDs* (Section 4), which
translates in hardware, serves host and GC requests without blocking and merges
requests to one map page behind one flash read. The NAND figures of the flash
model (35 us read, 390 us program, 4 ms erase, 667 MB/s transfer, 256 pages per
block) come from Table 1 in Section 2.1 of the same paper. Spare-block
remapping of bad blocks, greedy victim choice and the threshold wear-leveling
swap follow *Chameleon: A High Performance Flash/FRAM Hybrid Solid Disk
Architecture* (Sections II.B and II.C). Its hybrid write buffers and FRAM
metadata are not used.

The block runs on one clock (``clk``, 425 MHz on ASAP7) with one active-low
asynchronous reset (``rst_n``). There is no clock crossing inside it.

Geometry and formats
====================

The default build is the full 7.68 TB drive. Each size below is a parameter of
``mm_top``, and tests also run reduced values. Channels, ways, planes, pages per
block, superblocks and map-cache slots must be powers of two.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Item
     - Default
     - Range
   * - Dies
     - 16 channels x 8 ways = 128
     - channels 4 to 32, ways 1 to 8
   * - Planes per die
     - 4
     - 1, 2 or 4
   * - Flash page
     - 16 KiB per plane, 4 slots of 4 KiB
     -
   * - Pages per block
     - 256
     - up to 256
   * - Superblock
     - one block from each of the 512 planes, 2^19 slots
     -
   * - Superblocks
     - 4,096, giving 2^31 physical slots
     - up to 4,096
   * - Logical pages
     - 1,875,000,000 (14.5% over-provisioning)
     - see below
   * - Map page
     - 16 KiB holding 4,096 entries, 457,764 map pages
     -
   * - Map cache
     - 65,536 slots of one map page, 16-way, 4,096 sets
     - 1K to 64K slots
   * - Map misses in flight
     - 256
     -
   * - Host commands in flight
     - 1,024
     -

The logical pages must fit the reserve argument (see `Free-pool reserves`_).
With host streams held at the lowest critical watermark, 10 + 2 x
``MAP_VICTIM_MIN`` + ``REBUILD_FLOOR`` superblocks hold no closed data: the
critical watermark itself (``MAP_VICTIM_MIN`` + 2), the rebuild floor below it
(see `Room for the swaps`_), the GC and map reserves, two checkpoint
superblocks, ``MAP_VICTIM_MIN`` closed map superblocks and the four open
superblocks of the streams. Every logical page must fit in the remaining
superblocks with one program unit of each left for the pads of a victim, so

  ``LOGICAL_PAGES`` <= (``SUPERBLOCKS`` - 2 x ``MAP_VICTIM_MIN`` - 10 -
  ``REBUILD_FLOOR``) x (data slots - program-unit slots)

which is 2,120,180,480 at the default geometry.

A higher ``FREE_CRITICAL`` is legal. Each superblock by which it is raised
above its lowest value also holds no closed data, and the argument then needs
only the LPNs that hold data (written and not trimmed since the format) to
fit:

  LPNs holding data <= (``SUPERBLOCKS`` - ``FREE_CRITICAL`` -
  ``MAP_VICTIM_MIN`` - 8 - ``REBUILD_FLOOR``) x (data slots - program-unit
  slots)

Past this bound GC cannot always lift the pool above the critical watermark,
and host writes can then stay held while reads go on. The table in
`Free-pool reserves`_ gives for each built geometry the highest
``FREE_CRITICAL`` at which every logical page can hold data. The reset value
of 6 lies above it for ``top_gc``, ``top_small`` and ``top_wide``.

Physical address
----------------

A physical slot address (PPA) is 31 bits wide. Its fields are, from the most
significant down: superblock, page, die, plane and slot. Each field is as wide as
the base-2 logarithm of its count, which gives 12, 8, 7, 2 and 2 bits at the
default geometry. The channel sits in the low bits of the die number (die = way x
channels + channel), so consecutive dies are on different channels.

A superblock is filled in increasing PPA order. One program unit is one page of
one die across all its planes, which is 16 slots at the default geometry. Page 0
is programmed on all dies, then page 1, and so on.

The last program units of a superblock hold its summary, which has one 4-byte
entry per slot (the LPN, the map page number, or 0xFFFF_FFFF for a pad). At the
default geometry the summary takes 32 program units (page 255 of dies 96 to 127),
which is 512 slots or 1/1,024 of the superblock, and leaves 523,776 data slots.

Map entry
---------

A map entry is 32 bits.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Meaning
   * - 31 = 0
     - bits 30:0 hold a PPA
   * - 31 = 1
     - bits 30:0 hold the index of a 4 KiB slot of the power-protected DRAM
       write buffer, used until the program of that data completes

Two PPA values are reserved. 0x7FFF_FFFF means unmapped, and a read of it
returns zeros. 0x7FFF_FFFE means the data was lost to an uncorrectable error,
and a read of it completes with uncorrectable status. In the directory the same
value marks a map page lost during map-superblock relocation. At the default geometry
these are the last two slots of the drive, which lie in a summary and cannot
hold data. At a geometry with fewer than 2^31 slots they lie above the last
slot.

Spare-area token
----------------

Each programmed slot carries a token in its spare area. It holds a kind (data,
map page, summary or pad), an identifier (the LPN, or the map page number) and a
48-bit version. mm_xlt takes the version from a counter when it applies a host
write or trim to the map, so version order is the order in which the map saw
them. The counter starts at 1 after reset and advances by one for each applied
write, trim and swap to the uncorrectable value. A relocated slot keeps the
version of the data it carries. A map page copy carries in the same field its
stamp, the last version stamped when its write-back started (mm_xlt hands it on
with the write-back), and a relocated copy keeps it. Since a page has at most
one write-back in flight, a newer copy of a page never carries a lower stamp
(DR-15). Two copies can carry the same stamp when only swaps, which take no
version (a program completion or a relocation), changed the page between them. The stamp survives a cut,
because the counter does (DR-22).

A write-back during a rebuild takes a version of its own as its stamp instead
(see `Write-backs during the swaps`_).

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Unit
     - Job
   * - mm_cmd
     - Accepts commands, keeps 1,024 command contexts, splits commands into page
       operations, orders flushes and emits all descriptors of the completion port
   * - mm_xlt
     - Translation pipeline with the hashed 16-way tags and pin counts, DRAM
       entry reads, the update engine for writes, trims and compare-and-swap,
       the version counter and the write-buffer release fence
   * - mm_mshr
     - 256 miss entries with waiter lists, coalescing, victim choice, dirty
       write-back, fill and replay
   * - mm_gtd
     - Map-page directory lookups and updates, with an on-chip cache
   * - mm_alloc
     - Open superblocks of the host-hot, host-cold, GC and map streams, packing
       into multi-plane programs, summaries, and the compare-and-swap that moves
       an entry from the write buffer to its PPA
   * - mm_blk
     - Superblock and block state, valid and erase counts, invalidation of old
       locations, free pool and reserves, bucket lists, bad-block remapping and
       the erase fence
   * - mm_gc
     - Victim choice, validity check, relocation, erase and the wear-leveling
       swap (second release)
   * - mm_sched
     - Per-die queues, read priority, GC throttling, descriptor build and issue,
       status routing
   * - mm_fail
     - Spares, remaps and retires for program and erase fails (see `Failure
       handling`_). The uncorrectable GC read is handled in mm_gc
   * - mm_ckpt
     - Journal, checkpoints and rebuild (third release)
   * - mm_csr
     - AXI4 DRAM arbiter, APB registers, interrupts and statistics

``mm_top`` instantiates the units and contains no logic. The shared types (map
entry, PPA, token, descriptors, request and result structs, opcodes and status
codes) are placed in one package, ``mm_pkg``.

The first release connects the units as follows.

.. list-table::
   :header-rows: 1
   :widths: 18 18 64

   * - From
     - To
     - What passes
   * - mm_cmd
     - mm_xlt
     - lookups, writes and trims of page operations, within 384 credits
   * - mm_xlt
     - mm_cmd
     - one result per request (entry, old entry, version), and write-buffer
       slots cleared for release
   * - mm_cmd
     - mm_xlt
     - the slot of each read-page-from-write-buffer descriptor once it is sent
   * - mm_cmd
     - mm_sched
     - one-slot host reads, with their status and token returned
   * - mm_cmd
     - mm_alloc
     - applied host pages (LPN, version, write-buffer slot, stream, ring
       epoch), within 32 credits, the page count and ring epoch of each
       accepted write, and a pulse for each flush
   * - mm_alloc
     - mm_cmd
     - the current ring epoch
   * - mm_alloc
     - mm_xlt
     - compare-and-swaps after a program succeeds, then slot releases with
       their fence, within 64 credits
   * - mm_alloc
     - mm_sched
     - program requests, then slot beats fetched by mm_sched, with program
       status returned
   * - mm_alloc
     - mm_blk
     - superblock takes and grants, superblock closes
   * - mm_alloc
     - mm_gtd
     - new map-page locations after a write-back program
   * - mm_xlt
     - mm_mshr
     - misses, tag-state writes and replays into the pipeline
   * - mm_mshr
     - mm_gtd
     - directory lookups for loads, with the location returned
   * - mm_mshr
     - mm_sched
     - whole-plane-page map loads into a map-cache slot
   * - mm_mshr
     - mm_alloc
     - dirty map pages to write back
   * - mm_gtd
     - mm_mshr
     - write-back done, after the DRAM write of the directory entry has been
       acknowledged
   * - mm_xlt
     - mm_mshr
     - the dirty and WRITING ways of each set a flush visits, and the way of
       each write-back completion, in tag order
   * - mm_ckpt
     - mm_mshr
     - write-back on request through ``mm_ckpt_writeback``, answered by a done
       pulse
   * - mm_cmd, mm_mshr, mm_alloc, mm_gc, mm_gtd, mm_fail
     - mm_ckpt
     - journal events, each answered by an acknowledge after its DRAM write
       response
   * - mm_cmd
     - mm_ckpt
     - flush requests, each answered by a done pulse once the records accepted
       before it are acknowledged
   * - mm_xlt, mm_gtd
     - mm_blk
     - valid-count changes (1 for a data slot, 4 for a map page)
   * - mm_sched
     - mm_blk
     - physical block lookups, and the free-pool count read back
   * - mm_csr
     - all units
     - configuration, DRAM arbitration for six clients, statistics,
       interrupt events and sweep-done flags

Where the state lives
=====================

.. list-table::
   :header-rows: 1
   :widths: 34 22 24 20

   * - Structure
     - Where
     - Size at default
     - Owner
   * - Map-cache pages
     - DRAM
     - 64K x 16 KiB = 1 GiB
     - mm_xlt, mm_mshr
   * - Map-cache tags (map page number, state, dirty, pin count)
     - SRAM macros
     - 4,096 sets x 16 ways
     - mm_xlt
   * - Outstanding-lookup ring (issue order, retired out of order)
     - flops
     - 128 entries, up to 96 entry reads at DRAM
     - mm_xlt
   * - Miss entries and waiter lists
     - SRAM macros, the valid bits of the miss-list heads and the 16 retry-list
       heads in flops
     - 256 entries, waiters for all request credits
     - mm_mshr
   * - Free miss ids
     - SRAM macro with a four-entry flop buffer
     - 256 x 8 bits
     - mm_mshr
   * - Map-page directory
     - DRAM, on-chip cache
     - 457,764 x 32 bits
     - mm_gtd
   * - Directory cache lines and their tags (the tag in bit 31 of the eight
       entries of a line, which the directory holds at zero)
     - SRAM macros, valid bits in flops
     - 256 lines
     - mm_gtd
   * - Directory retry queue (requests parked on a line being fetched)
     - SRAM macros with a four-entry flop buffer
     - 16 requests
     - mm_gtd
   * - What each map-cache way owes a write-back on request, and the sets
       waiting for a revisit
     - SRAM macros
     - one row of 33 bits per set, a queue of 4,096 sets
     - mm_mshr
   * - Block table (physical block, spare, switch page, state, erase count,
       valid count)
     - DRAM
     - 2^21 blocks x 64 bits
     - mm_blk
   * - Spares used per plane
     - SRAM macro
     - 512 x 13 bits
     - mm_fail
   * - Remapped-block bitmap
     - SRAM macros
     - 2^21 bits
     - mm_blk
   * - Superblock table (state, stream, valid count, erase count, bucket links)
     - SRAM macros
     - 4,096 entries
     - mm_blk
   * - Location epochs (outstanding reads per epoch)
     - flops
     - four counters
     - mm_blk
   * - Ring epochs (unreleased write-buffer slots per epoch)
     - flops
     - four counters
     - mm_alloc
   * - Valid-count buckets (list heads, non-empty flags)
     - SRAM macros and flops
     -
     - mm_blk, read by mm_gc
   * - Erase-count buckets of the free pool and of closed data superblocks
       (head, tail, lowest and highest count of each bucket)
     - SRAM macros, the non-empty flags in flops
     - 2 x 64 buckets
     - mm_blk
   * - Per-die queues
     - SRAM pool with linked lists
     -
     - mm_sched
   * - Command and page-operation tables
     - SRAM
     - 1,024 commands
     - mm_cmd
   * - Summary buffers of the open superblocks
     - DRAM
     - 4 x 2 MiB
     - mm_alloc
   * - GC buffer
     - DRAM
     - set by CSR
     - mm_gc
   * - Journal and checkpoint roots
     - power-protected DRAM
     - set by CSR
     - mm_ckpt
   * - Full checkpoint images (directory, block table)
     - checkpoint superblocks
     - about 18 MiB per image
     - mm_ckpt

The RAM wrappers build an array of up to 4,096 bits from flops unless the
instance sets ``MACRO``, which the free miss ids, the heads of the waiter lists,
the erase-count buckets and the directory retry queue do. A free miss id is counted from the second
cycle after its return, because it takes three cycles to reach the flop buffer
and mm_xlt checks the count a cycle before it takes an id.

DRAM region bases are registers. The DRAM layouts are part of the interface
specification (``interface.rst``), because firmware sets them up and the
testbench audits them.

Main flows
==========

Read page
---------

mm_cmd sends a lookup to mm_xlt. On a tag hit the 32-bit entry is read from
DRAM, and the result decides the page:

- An unmapped entry gives a read-page-zero descriptor.
- A write-buffer index gives a read-page-from-write-buffer descriptor.
- A PPA gives a one-slot flash read into the read buffer of the command.
- The uncorrectable value completes the page with uncorrectable status.

The command completes once all its pages are done, with the worst page status.

Write page
----------

mm_xlt applies the update (new entry = the write-buffer slot) as one atomic
read-modify-write, and returns the old entry and a new version. If the old
entry was a PPA, mm_blk decrements the valid counts of its block and
superblock. mm_cmd hands the slot (LPN, version, buffer slot, stream) to
mm_alloc only after the update has been applied, because the later
compare-and-swap expects to find the write-buffer value. A write command
completes once all its pages have been applied to the map. A command goes to
the host-cold stream when it is at least ``COLD_PAGES`` long or its hint says
cold, and to the host-hot stream otherwise.

Trim page
---------

The entry is set to unmapped through the same update path, and the old PPA, if
any, is invalidated.

Program
-------

mm_alloc fills the open program unit of each stream and hands it to mm_sched
when all its slots are present. A partly filled unit is padded and programmed
when ``PAD_TIMEOUT`` expires, on a flush, and when the oldest unreleased slot of
the write buffer is in it, so the ring of the front end keeps draining. A flush
does not pad the GC stream, because its slots hold no write-buffer slot.

A partial GC unit is padded on ``PAD_TIMEOUT`` only while no relocation of the
data victim is on its way to mm_alloc, and the same holds for the map stream,
for its timeout and its flush pad, while a map victim is relocated. mm_gc
reports a relocation as on its way from the summary read of the victim until
its slot has been handed to mm_alloc. Frames held in the partial unit are freed
by its program alone, so each lane must be able to use more frames than that
unit holds. The data lane has at least 64 - 4 x ``PLANES`` of the 64 frames,
and the map lane has the top ``PLANES`` groups of four (see `GC unit
structure`_). A victim therefore ends with at most one padded unit at any
``PAD_TIMEOUT``, and GC writes for it at most its valid slots and the pads of
one program unit less one slot (15 at the default geometry, 12 for a map
victim).

The front end frees slots in ring order, so one slot left in a partial unit
holds back every later release. mm_alloc finds the oldest unreleased slot with
ring epochs rather than a search:

- mm_alloc keeps four epoch counters and a current epoch, which it offers to
  mm_cmd. mm_cmd tags each write command with the offered epoch when it accepts
  it, and reports the tag with the page count. mm_alloc adds the count to the
  counter of that epoch.
- The tag travels with each page of the write into mm_alloc and its program.
  The counter is decremented when mm_alloc sends the release of the slot to
  mm_xlt, because from then on the release waits only for the fence and the
  lookup records, which clear without a pad.
- On each accepted write the current epoch moves on if the next one has
  drained. Epochs therefore age in order from the one after the current one,
  and writes that the front end sent in ring order are counted in epochs of
  the same order. The oldest epoch with a count holds the oldest unreleased
  slot.
- mm_alloc also counts, per epoch, the slots sitting in the partial host-hot
  and host-cold units. When the count of the oldest epoch equals its slots in
  those units, nothing but a pad can release them. Each partial host unit that
  holds a slot of that epoch is then padded, once it has been open for 64
  cycles, which lets a write that follows closely share the unit.

The release, the counters and the comparison are registered, so the pad follows
the condition by a few cycles. A pad is never issued while a slot older than the padded
ones is still on its way through the block. When both host units hold slots of
the oldest epoch, both are padded, because the release of one unit would leave
the ring waiting on the other. While all four epochs hold slots, new writes join
the current epoch, and the oldest epoch can then also contain later slots that
are still being programmed. The pad then waits for those programs as well. A
write that arrives out of ring order can only delay the pad, and
``PAD_TIMEOUT`` still bounds every wait. No RAM is searched, and the cost is four
32-bit counters, eight 5-bit slot counts and two epoch bits per page in the
command ring, the page table of mm_cmd, the input queue, the slot table and the
reorder buffer of mm_alloc.

When the program succeeds, each slot gets a compare-and-swap in mm_xlt from its
expected old entry to its new PPA. A host slot expects its write-buffer value
and a GC slot expects its old PPA. A swap that succeeds increments the valid
counts of the new location. A swap that fails means a newer update won, and the
new slot is dead from birth. After its swap a host slot is released to the
front end, whether or not the swap won.

Descriptor build
----------------

mm_sched asks mm_blk for the physical block of each plane a descriptor touches,
naming the planes it addresses (the plane of a read, the plane mask of a program
or erase). A block whose bit in the remapped-block bitmap is clear is its own
physical block, and only an operation that addresses a remapped block costs a
block-table read. At the usual factory rate of bad blocks this adds a DRAM read
to about 2% of flash operations.

mm_blk_pblock keeps 16 contexts for lookups of remapped blocks. A context holds
the request from its bitmap read until its answer leaves, so the fast path
keeps flowing while up to 16 remapped lookups wait. Their reads share the DRAM
read budget of mm_blk (8) with the delta lines and the erase step, and we did
not raise the budget, because the budgets of the clients add up to the 128
reads of the port. Eight reads in flight at 80 to 100 cycles each cover a
remapped lookup in about every eleventh cycle, which is over four times the
rate at 2% remapped blocks and one lookup per cycle.

Lookups answer out of order, because a block-table read takes longer than a
bitmap read and the reads themselves can return in any order. Program slots are
filled in answer order, so a die dequeues its next program only once the lookup
of its previous program has answered. The pages of a block therefore reach the
flash in the order the stream handed them out. Reads of the die are not held,
and an erase waits like a program because it is picked as one. The wait costs a
few cycles per program on a block without a remap and one DRAM read on a
remapped one.

Flush
-----

A flush completes once every write and trim accepted before it has completed
and every journal record made for them, and for the directory and block-table
changes they caused, is acknowledged. The write-ahead rule puts those changes
in the journal before they are made, so the flush waits only for the journal
writer. mm_cmd gives every accepted write and trim the next sequence number,
and a head moves past each number once its command has completed. A flush notes
the next number when it is accepted, asks mm_ckpt once the head has reached that
number, and completes on ``ckpt_cmd_flush_done``. A flush programs no map page
and no image and erases nothing. Commands that arrive after a flush are not
held back by it.

The flush queue holds one entry per tag in a RAM, so every command in flight can
be a flush. The sequence numbers wrap at 1,024 with one extra bit, and the head
stops one number short of a full lap past the oldest waiting flush, so that the
wrap bit still tells a reached flush from one that is not. A write or trim waits
at the tag check while all 1,024 numbers are between the head and the tail.

Map miss
--------

A tag miss passes the request to mm_mshr without stalling the pipeline. If the
map page is already loading, the request joins the waiter list of that miss
entry, so one flash read serves all of them. Otherwise mm_mshr takes a way of
the set that is invalid, or clean, not WRITING and unpinned. It writes the tag
as LOADING with the new map page number and asks mm_gtd for the flash location
of the page.

The fill must not touch the DRAM slot before every entry read issued before the
way was taken has returned (rule 3). A page that was never written is filled by
writing unmapped entries through the AXI port. Any other page is read from flash
into the slot. When the fill is done the tag becomes RESIDENT, pinned until the
last waiter has been replayed, and the waiters re-enter the pipeline ahead of
new requests. If no way of the set can be taken, the request is parked on a
retry list of that set and a write-back of a dirty way is started.

A parked request is replayed by the event it waits for:

- a busy way of its set leaving LOADING, WRITING or its pins, which retries
  the list of that set,
- a free miss id, when the set had a way but no id was left,
- a write-back credit coming free, or the fall of ``ckpt_mshr_reserve``, when
  no way of the set is busy and no write-back could start.

The last two kinds wait on a shared list that every unpark, every freed miss
id, every write-back done and the end of the reserve retry. These retries are
delayed by four cycles, so that a request that saw the old state has been
inserted before its list is taken.

Waiters are pushed at the head of their list, one per cycle, so they replay
newest first. The heads of the 256 miss lists are in an SRAM macro and their
valid bits in flops. An insertion reads the head in its first cycle and writes
the node and the new head in its second. When two waiters of one miss arrive
back to back, the second takes the node of the first from the write stage,
because the RAM still holds the older head. The walker that replays a miss
reads its head in one extra cycle and then follows the nodes at the old rate. It
starts in a cycle without a miss insertion, since the insertion owns the read
port. No waiter joins a miss once its replay has been requested, and mm_xlt
sends the fill acknowledge from the stage that sends misses, so the last
waiter of a miss was inserted at least two cycles before the walker reads the
head, and its write has reached the RAM. The checker of mm_mshr asserts this.
The 16 retry-list heads stay in flops.

Write-back
----------

Only clean pages are evicted. A dirty page is written back while it stays
resident. mm_mshr waits until the pin count of the slot is zero, so that no
update is pending, marks the way WRITING and hands the slot to the map stream,
which packs one map page per plane into a multi-plane program. The dirty bit is
cleared when the way enters WRITING. When the program succeeds, mm_gtd records
the new location and invalidates the old copy. It answers mm_mshr once the DRAM
has acknowledged the entry write, and only then does the way leave WRITING. An
update that arrives while the page is WRITING is applied as usual and sets the
dirty bit again, so the page leaves WRITING dirty and can be written back again
later.

A page has at most one write-back in flight. A WRITING way is not chosen for
another write-back, and a checkpoint that needs a WRITING page waits for it and
starts another write-back if the page is dirty again. A later miss on an evicted
page therefore always finds its newest flash copy in the directory. Write-backs
start when a miss finds no clean way, when a set holds more than ``DIRTY_WAYS``
dirty ways, and on a checkpoint. The dirty-way count of a set is checked when a
request passes its tag row, so a set that sees no traffic is not scanned and
keeps its dirty ways until the next request to it.

Write-back on request
~~~~~~~~~~~~~~~~~~~~~

A checkpoint asks mm_mshr to write back every page that is dirty at that moment
(``ckpt_mshr_flush_valid``). mm_mshr then sweeps the tag sets in order, sending
one visit op of its own into the tag pipeline every four cycles at most, behind
its fills, write-back completions and replays. Hits and misses therefore keep
at least three cycles in four. A visit starts a write-back of one dirty,
unpinned RESIDENT way when a credit is free, like the dirty-way threshold does,
and mm_xlt reports the row it saw. Because the report leaves the pipeline at the
same stage as every write-back start and every write-back completion, mm_mshr
sees all three in tag order.

mm_mshr keeps two bits per way in a RAM of one row per set, saying what the way
still owes the request:

- A way that is dirty at the first visit owes a start and then a completion.
- A WRITING way that is clean owes the completion of the write-back in flight.
- A WRITING way that is dirty again owes that completion, then a start and a
  second completion, because the write-back in flight may have read the page
  before the last update.

A way that owes a start puts its set on a revisit queue in SRAM. Revisits go
before new sets, each starts one more write-back, and a set goes back on the
queue while a way still owes a start (a way pinned by an update, or no credit).
Write-backs started by the threshold or by a park also pay what a way owes. A
counter holds the number of ways that still owe anything. Once every set has
been visited, no visit is in flight, the revisit queue is empty and the counter
is zero, mm_mshr pulses ``mshr_ckpt_flush_done_valid``. Every row is then clear
again for the next request, which is not taken before the pulse. Pages that are
dirtied after the first visit of their set are not waited for.

The completions that the request counts come from mm_gtd after the DRAM write of
the directory entry, so the DRAM directory names the new copy of every page by
the time of the pulse. Only a checkpoint sends the request, never a flush.

While the journal room is down to its reserve, mm_ckpt holds
``ckpt_mshr_reserve`` high, and only the visits of the running request then
start write-backs. A miss that finds no clean way, and a set past
``DIRTY_WAYS``, wait until the level falls (DR-19). A visit may still pick a
dirty way that the request does not owe (see `Producers at the top level`_).

Superblock summary
------------------

mm_alloc writes the LPN or map page number of each programmed slot into the
summary buffer of its open superblock in DRAM. When the data slots of the
superblock are full, the summary is programmed into the last program units and
the superblock is closed. Capacity accounting leaves the summary slots out.

A summary page can be lost. Its program can fail, or a fail elsewhere can leave
its plane without a spare, so that the plane is skipped and the summary unit of a
die with no plane left is passed over. A summary page is never programmed
again. mm_fail marks the superblock in mm_blk instead, and GC then rebuilds the
summary from the spare-area tokens of the slots (see `Lost summaries`_). A
summary page whose GC read is uncorrectable is rebuilt in the same way.

Garbage collection
------------------

mm_gc works on one victim at a time. It takes a victim while the free pool is
below ``FREE_LOW`` and also while it is at or below ``FREE_CRITICAL``, where
host streams are held, so GC runs whatever the order of the two watermarks. It
takes a wear-leveling victim when the pool is not low and the wear-leveling
condition below holds.

mm_blk keeps every closed superblock in one of 256 valid-count buckets, with
separate buckets for data and map superblocks. The bucket is the valid count
shifted right so that a full superblock lands in the top bucket. Each bucket is
a doubly linked list through two link RAMs, and a non-empty flag per bucket sits
in flops, so the lowest non-empty bucket comes from a priority encoder. A
valid-count change that moves a closed superblock across a bucket boundary
relinks it. A victim request takes the head of the lowest non-empty bucket,
unlinks it and marks the superblock VICTIM. Closed data superblocks are also
linked into erase-count buckets (64, modulo 64 above the lowest), which give
the lowest erase count among them and the wear-leveling victim.

Inside mm_blk one in-order pipeline owns the valid count and the tracking state
of every superblock (closed or victim, stream, erase count). Deltas, closes,
victim marks, clears and the count reset of an erase all pass through it, so
they take effect in one order. The bucket lists are kept by a sequencer behind a
small event queue:

- A close links the superblock at the tail of its valid-count bucket, and for a
  data superblock also at the tail of its erase-count bucket.
- A change of a closed superblock that crosses a bucket boundary queues a move.
  Moves are rare (one per bucket width of changes), so the sequencer spends a
  few cycles on each. The pipeline stops taking deltas while the event queue is
  almost full, and the delta FIFOs then fill and raise their almost-full.
- A victim request first lets the closes that arrived before it into the
  pipeline, so a superblock closed ahead of the request is a candidate. It then
  holds every pipeline input except the victim mark. Once the
  pipeline and the event queue are empty, the sequencer reads the head of the
  lowest bucket and sends the mark through the pipeline. The mark returns the
  count of that moment, so every later decrement is counted after it and the
  zero report matches the count that mm_gc was given. The sequencer then
  unlinks the superblock from both its lists and answers. A victim request
  stalls deltas for about fifteen cycles.
- A clear records how many deltas sit in each input FIFO when it is accepted
  and enters the pipeline once those have been issued, ahead of later deltas.
- mm_blk reports zero when a decrement or a clear takes a VICTIM count from
  nonzero to zero. A victim picked with a count of zero gets no zero report.

The bucket shift is the base-2 logarithm of the slots of a superblock minus 8,
and a count beyond bucket 255 is clamped into it. At the default geometry a
full superblock is in bucket 255. At reduced geometries the summary takes a
larger share, so a full superblock lands one or two buckets lower.

The free pool and the closed data superblocks use the same erase-count bucket
scheme. Bucket b holds the counts at offset b minus the base bucket, modulo 64,
and the base is the bucket of the lowest count. A count below the lowest moves
the base down when the highest bucket still fits within 64 of it. When the
counts span more than 64, they are clamped: a count too high for the window goes
into the top bucket and one too low into the base bucket. The lists stay sound,
picks are then exact only to within those two buckets, and the reported lowest
and highest counts become bounds (each bucket keeps the lowest and highest count
linked into it since it was last empty). We chose clamping over wider buckets
because wear leveling keeps the spread near ``WEAR_THRESHOLD``, and at the
reset value of 64 only the extremes are affected.

The heads and tails of the 64 buckets share one SRAM word, and the lowest and
highest counts sit in two more macros, while the non-empty flags stay in flops
for the priority encoders. The owner of the lists looks up a bucket one cycle
before it uses the ends, and before it changes one end of a bucket or links a
superblock into it. The bound RAMs read the lowest and the highest bucket in
every cycle without a lookup, so the reported counts keep the timing of the flop version,
one cycle behind the lists. A lookup takes their read ports for the bounds that
the following link widens, and the reported counts hold for that cycle. This is
safe because no bucket is filled or emptied in the cycle before a lookup, which
the checker of mm_blk_wear asserts against a flop model. A close of a data
superblock, the unlink of a data victim and the return of an erased superblock
to the pool each take one cycle more for the lookup.

The erase step runs in this order. The count reset (count zero, erase count plus
one, tracking cleared) passes through the pipeline. The step then waits until
every block-table operation queued before that reset has reached the delta line
table and no line of the superblock is held there. It rewrites every
block-table entry of the superblock with read-modify-write (erase count into
52:37, zero into 63:53, other fields kept), with two of the four delta line
reads lent to it while it runs. A delta of the same superblock waits at the head
of the operation queue until the last write is acknowledged. Last, the
superblock goes into the free pool with its new erase count, and a reserve that
is empty is refilled from the pool before any take, GC first.

A superblock is closed, and so becomes a candidate, only after every slot
allocated into it has finished its compare-and-swap (DR-16) and its summary
programs have completed. In mm_alloc a data program retires once the answers to
all its compare-and-swaps have returned, a map program once mm_gtd has accepted
its directory updates, and a summary program at its status. mm_gtd pulses
``gtd_alloc_update_done_valid`` for each accepted update when it has finished
it, in order, and mm_alloc counts the updates still open. A superblock is
closed when all its programs have retired, every program fail that its stream
reported has been answered by mm_fail, and, for the map stream, no update is
open. mm_fail sets the summary mark of a failed summary page before it answers,
so a superblock whose summary program failed is marked before it can be picked
(GC-2).

A stream takes its next superblock only after the close. The summary buffer of
a stream is reused by its next superblock, so the stream must wait in any case
until its summary programs have read the buffer.

For a data victim, mm_gc reads the summary program units as whole-page reads
into the summary area of the GC buffer, and then reads the summary words from
DRAM. Each slot that holds an LPN is looked up through mm_xlt with the GC
credits, sharing the pipeline with host requests. The slot is valid when the
entry equals its PPA. A valid slot is read into a free relocation frame of the
GC buffer with a one-slot read, which returns its token and so its version. The
slot then goes to mm_alloc with its LPN, version, frame and old PPA. mm_alloc
places it in the GC stream, packed into program units like host slots, and when
the program has succeeded it sends the compare-and-swap from the old PPA to the
new one, within its own 64 credits. The slot keeps its version, and its summary
word is its LPN. It is never released to the front end. A swap that loses to a
newer host write or trim leaves the new slot dead (rule 5). mm_alloc reports each
finished swap to mm_gc, which then frees the frame. Up to 64 lookups and 64
relocation frames are in flight, so relocation runs at flash speed.

A map victim is handled the same way, except that a map page fills one plane
page (four slots) and its liveness comes from the directory. For slot 0 of each
plane page, mm_gc looks up the map page number in mm_gtd, and the page is live
when the directory holds that PPA. A live page is read whole into four
consecutive frames and handed to mm_alloc, which places it in the map stream
like a write-back, sourced from the four frames and with the version of the
copy it replaces. After the program, mm_alloc sends the directory update with
``relocate`` set, the old PPA and the first frame. mm_gtd swaps the directory
entry from the old PPA to the new one only if it still holds the old PPA, moves
the valid counts by four, and reports to mm_gc. A write-back that finished in the meantime wins, and the
relocated copy is dead. The relocation needs no map-cache slot, load or
write-back.

Once every slot has been checked and every swap has finished, the valid count
of the victim should be zero. If it is not, the remaining slots belong to
entries that an uncorrectable map page replaced, and mm_gc sends a clear. mm_blk
applies the clear in order behind every valid-count change queued before it.
mm_blk reports when the count of a VICTIM superblock reaches zero. mm_gc then
asks mm_blk for the erase fence (rule 6) and, once it is met, sends one erase per
die for all planes of the superblock. When every erase has returned, mm_blk
increments the erase count of the superblock, writes it into each block-table
entry of the superblock with a valid count of zero, and returns the superblock
to the free pool. Reserves are refilled from the pool before anything else.

Location epochs implement rule 6. mm_blk keeps four epoch counters and the
current epoch. mm_xlt counts each lookup of mm_cmd in the current epoch when it
issues its entry read, and mm_cmd takes it out when the flash read it caused has
completed, or at once when the result needs no flash read. A lookup that misses
or is parked has issued no entry read, so it is counted only when its replay
hits. mm_gtd counts each directory lookup of a map load, and mm_mshr takes it
out when the load has completed, or at once when the page was never written. A
fence request records the current epoch and moves to the next one as soon as
that one has drained. The fence is met when the recorded epoch is no longer
current and every epoch other than the current one has drained. Lookups and
reads of mm_gc are not counted, because mm_gc reads only its own victim and
erases it after its own reads.

An increment must reach mm_blk within two cycles of the cycle in which its
epoch was read from ``blk_epoch``. mm_blk registers the events, and judges an
epoch drained only four cycles after it stopped being current, so a late
increment of the old epoch is still seen. Each counter is 12 bits wide, and all
six event lanes (two increments, four decrements) may pulse in one cycle. One
fence is handled at a time.

The map stream reclaims its own space (DR-06). When mm_blk reports that the map
stream has opened its reserve and at least ``MAP_VICTIM_MIN`` map superblocks
are closed, mm_gc stops issuing slots of its data victim, relocates the emptiest
map superblock, and then resumes the data victim. ``MAP_VICTIM_MIN`` is 4 at the
default geometry (see `Free-pool reserves`_). While a map victim is relocated,
mm_alloc takes no write-back from mm_mshr, so only the relocation writes into
the map stream.

Wear leveling swaps cold data onto worn blocks. When the lowest erase count
among closed data superblocks trails the highest among free superblocks by more
than ``WEAR_THRESHOLD``, and the pool is not low, mm_gc takes the
closed data superblock with the lowest erase count as a victim. The GC stream
and its reserve take the free superblock with the highest erase count, so the
cold data is moved into the most-worn free blocks, while the host and map
streams take the free superblock with the lowest erase count.

The rule bounds the spread of the free and closed data superblocks only. An
open superblock is no candidate and keeps the erase count it had when it was
opened, so a stream that fills slowly falls behind the others for as long as
its superblock stays open. The map stream does this when checkpoint
write-backs are its only traffic, because each one adds four slots. Once
closed, a map superblock is reclaimed as a map victim and never by a swap, so
its count can stay behind after the close as well. The spread over every
programmed superblock therefore has no bound. ``top_gc/wear_leveling`` checks
the spread of the free and closed data superblocks against
``WEAR_THRESHOLD`` and its margin, and only reports the spread over every
programmed superblock.

mm_sched shares the program and erase slots of each die between host programs
and GC work (GC-stream programs and erases) in eighths. Above ``FREE_LOW`` GC
gets two of eight, down to the midpoint of ``FREE_LOW`` and ``FREE_CRITICAL``
four, above ``FREE_CRITICAL`` six, and at or below it all eight. The midpoint is
the sum of the two watermarks shifted right by one, and a free count equal to it
still gives four. The share applies only while both kinds wait on the die, so a
kind that waits alone takes every slot. Reads of all kinds, map-page loads and
map-stream programs are not throttled, because both host and GC work wait on
them (DR-03).

Each die counts the slots it gave while both kinds waited, modulo eight, and
slot k goes to GC when k with its three bits reversed is below the share. The
GC slots are therefore spread over the eight (slots 0 and 4 at a share of two).
Among GC work an erase goes ahead of a GC-stream program. Host reads and GC
reads of one die take turns while both wait, and map-page loads go ahead of
both. An erase is one descriptor beat for all planes of its mask. Each plane takes the
block that mm_blk gives for the last page, which is the spare whenever the
block has one, because the spare serves the whole block after the erase. The
status returns to mm_gc with the fail mask. An erase fail also raises the
erase-fail interrupt.

GC unit structure
-----------------

mm_gc keeps two victim lanes, one for a data or wear-leveling victim and one for
a map victim, so a map victim can preempt a data victim without losing its
place. Each lane runs through the same steps: summary reads, scan, drain, clear
if needed, fence, erase of every die, and the erased report. The lanes share one
scan engine, one pool of 64 lookup contexts and the 64 relocation frames.

- The summary is read with whole-page reads into the lane's area of the GC
  buffer, one plane page per read. Each area is rounded up to whole plane pages,
  so a summary of fewer than four slots is read the same way. A victim with a
  lost summary reads no summary page, and a summary page whose read fails is
  rebuilt before the scan starts (see `Lost summaries`_).
- The scan reads one 32-byte line per DRAM read, all with one id per lane so
  the lines return in order, and keeps at most ``MM_READS_GC`` lines between
  the read and the lookups. It looks up one word per cycle and skips pads, the
  summary's own slots, map-victim slots other than slot 0 of a plane page, and
  words outside the logical range (or the map) without a lookup.
- A lookup holds its context until the slot is found dead or gets a frame, so
  at most 64 lookups and uncorrectable marks are outstanding toward mm_xlt, and
  the queues of live slots cannot overflow. A map page waits for a free aligned
  group of four frames, and data slots wait behind it.
- mm_blk refills the map reserve from the pool a few cycles after the map
  stream opens it, so mm_gc keeps the request for a map victim from the opening
  until it picks one.
- Data lookups and swaps that are in flight when a map victim is picked can
  wait in mm_xlt for the write-back that the hold stops, and they keep their
  contexts and frames until the map victim is erased. From the request of a map
  victim until its erase, a data lookup is therefore issued only while another
  context is free, and a data slot takes no frame of the top ``PLANES`` groups
  of four, which hold the map pages of one program unit.
- Map pages and data slots wait for mm_alloc in separate queues, and a map page
  is handed over first. The GC stream cannot take a data slot while it waits for
  swaps behind the held write-back, so no data slot is handed over from the pick
  of a map victim until its erase. The map victim is picked once those groups
  and a context are free and no data slot waits at mm_alloc.
- When a map victim is picked, the scan drops the lines it holds and the data
  lane keeps its word position. The data victim's lookups, reads and
  relocations already in flight still finish. The scan returns to the data
  lane when every slot of the map victim has been looked up.
- A drained lane waits 64 cycles for its zero report before it sends a clear,
  because the report of the last relocation trails its done by the valid-count
  queue of mm_blk. A clear is therefore sent only for a stale count. A victim
  with a failed token read is parked at that point instead (see
  `Lost summaries`_).
- Uncorrectable slot reads and map-page reads are marked one at a time of
  each kind (see `Uncorrectable GC reads`_). The frames of a mark stay taken until its swap
  has lost or its journal record has been acknowledged, so the lane cannot
  reach its erase before that.
- Once the fence is met, the lane hands ``JR_SB_ERASE_START`` to the journal
  and sends the first erase descriptor only after its acknowledge. A cut
  during the erase then leaves a record that the victim's slots may be gone
  (RB-11). The record carries the stream of the lane, map for the map lane
  and hot for the data lane.
- When every erase of a lane has returned, the lane hands ``JR_SB_ERASE`` to
  the journal and sends the erased report to mm_blk once the record is
  acknowledged, so the erase record comes before any open record of the
  superblock. The record carries the erase count after the erase, which is
  the count of the victim answer plus one, since a closed superblock is not
  erased in between.
- Erase records and ``JR_UNC`` marks leave mm_gc through a register and a port
  each (``gc_ckpt_event`` and ``gc_ckpt_mark``). A mark can wait at the
  journal reserve, and on a shared port it would hold back the erase record
  that the checkpoint freeing the reserve may need (DR-19). The map lane goes
  ahead of the data lane on the erase port.
- New victims are requested only while ``CTRL.enable`` is set. After an answer
  with ``found`` clear, mm_gc waits 255 cycles before it asks again.

The ``GC_VICTIMS`` statistic counts every victim taken, map victims included,
and ``MAP_VICTIMS`` and ``WEAR_SWAPS`` count the two special kinds again.

Lost summaries
--------------

mm_blk keeps one summary mark per superblock next to its retire marks. mm_fail
sets the mark when it answers a failed program plane as skipped and that plane
holds a summary page, which is on the last page of every plane from die
``DIES`` minus the summary units on. A failed summary program is always
answered so, because no switch page is left after it. The mark is also set when
the skip comes after the summary was programmed, which costs only a needless
rebuild. The erase step clears the mark while it rewrites the block table, and a
format clears all marks. Every superblock that mm_fail marks also carries a
retire mark, so it is retired at the erase that follows its collection. The
load after a rebuild marks the superblocks open at the cut, whose summary was
never programmed, and sets no retire mark for them (see `Load of mm_blk`_).

mm_blk answers a victim request one cycle later than the bucket sequencer, with
the mark of the victim in ``gc_victim_t.summary_lost``. A lane then proceeds as
follows:

- A marked victim skips the summary reads and treats every summary page as
  lost. Otherwise, a summary read that returns a status other than ok marks its
  own page as lost.
- Once the summary reads are done, the token engine (mm_gc_token) rebuilds the
  words of each lost page. It reads every slot that the page covers with a
  one-slot read into the token frame of the GC buffer, at most 16 at a time. For
  a map victim it reads only slot 0 of each plane page. The word of a slot is
  the identifier of the returned token when the status is ok and the kind is
  data or map page, and a pad otherwise, so failed slots, pads and summary
  slots are never looked up.
- Each word is written into the lane's summary area as a single-beat write with
  one word enabled. The scan starts when every read has returned and every
  write has been acknowledged, and then checks each word against the map as for
  a programmed summary.
- The engine serves one lane at a time, the map lane first. Token reads go to
  the scheduler after slot reads and ahead of the summary reads of the data
  lane. While the map lane rebuilds, the scan waits for it as during its
  summary reads.

A slot is live only when the map names its own PPA for the identifier in its
token, so a stale token, or the token of an erased slot read with status ok,
cannot make a dead slot look live. A live slot is missed only when its token
read fails, because its LPN is then unknown.

The lane therefore notes every token read whose status is neither ok nor
erased. If such a victim still has a count above zero once it has drained and
waited its 64 cycles of grace, the lane parks it instead of sending a clear
(GC-1). No unit can learn the LPN, so the slot is resolved only when the host
writes or trims that LPN. A parked victim keeps its VICTIM state and its count,
and an LPN whose entry names the unreadable slot reads that slot, uncorrectable
while the fault persists. mm_gc notes up to four parked victims. When mm_blk
reports the count of one at zero, it takes the data lane like a released
checkpoint superblock and goes straight to its fence and erase. A victim parked
while the four places are taken, or one whose LPN is never written again,
stays out of service until a format or a rebuild. A rebuild loads it as
closed, and GC takes it again from there.

The rebuild costs one flash read per covered slot, which is 523,776 reads for a
data victim at the default geometry, against 128 summary reads. Lost summaries
are expected only on superblocks that are retired afterwards, so the cost is
paid once per retired superblock.

Uncorrectable GC reads
----------------------

A GC read that fails loses the data it was meant to move. mm_gc records the
loss in the map, so that the victim can still reach zero, and in the journal,
so that the loss survives a power cut. Data slots and map pages are marked by
two engines, each one mark at a time, because marks are rare and each waits
for a swap and a journal write. The engines are separate because a data swap
can wait in mm_xlt for a write-back that a map victim holds, and that map
victim can only finish once its own marks are done.

When the one-slot read of a live data slot P of LPN X is uncorrectable, mm_gc
keeps the frame and sends mm_xlt an ``XOP_CAS`` of X from P to the
uncorrectable value (DR-07). A swap to the uncorrectable value that wins is
stamped with the next version, like a trim, and the response carries that
version. It decrements the valid counts of P and increments nothing, since the
uncorrectable value names no slot. For a swap that wins, mm_gc then:

- sets ``UNC_LPN`` to X and raises the uncorrectable-read interrupt, as a host
  read does,
- hands ``JR_UNC`` with the map flag clear, X and the version of the swap to
  the journal,
- frees the frame once the record has been acknowledged.

A swap that loses found a newer write or trim of X, which already invalidated
P, so nothing is logged or journaled and the frame is freed at once. Reads of X
complete with uncorrectable status until X is written or trimmed.

The record must be acknowledged before the victim is erased. After a power cut
the checkpointed map can still name P, and once P has been erased and
programmed again it holds another LPN, so without the mark the rebuild could
leave X pointing at that data.

When the whole-page read of a live map page M at L in a map victim S is
uncorrectable, M is lost (DR-17). mm_gc keeps the four frames and sends mm_gtd
a lost swap of M from L to 0x7FFF_FFFE, the lost-page marker, on
``gc_gtd_lost``. mm_gtd serves it on the directory line in acceptance order,
like a relocation:

- If the entry still holds L, mm_gtd hands ``JR_MAP_LOST`` with M and L to
  the journal and writes the marker once the record is acknowledged. The
  valid counts of L are decremented by four and nothing is incremented. mm_gc
  then counts the page in ``MAP_LOST``, raises the map-page uncorrectable
  interrupt and frees the frames at the answer.
- If the entry no longer holds L, a write-back has already named a newer copy
  of M, nothing is written or recorded, and the frames are freed at once.

Either way mm_gtd answers on ``gtd_gc_done`` once the DRAM has acknowledged the
entry write, so the record is in the journal before the victim can be erased,
and the lost swap takes none of the 16 update places, so
``gtd_alloc_update_done_valid`` does not pulse for it. S then reaches zero as
for any map victim. The data slots that the entries of M pointed to stay
counted as valid, and their victims are cleared once fully checked, as for an
uncorrectable map page (R2-5).

A miss of M that finds the marker in the directory reads no flash. mm_mshr
fills the map-cache slot like an uncorrectable map page: every entry takes the
uncorrectable value, the page is installed dirty, the waiters complete with
uncorrectable status and the map-page uncorrectable interrupt is raised. The
load leaves its location epoch at once, on lane 0, as for a page never written.
Writes and trims of the LPNs of M then work as usual, and the first write-back
of M replaces the marker with a real copy. The miss handling is not built yet
(see ``known_issues.rst``).

A copy of M in the map cache is not used by the mark. If it is dirty, or is
dirtied before it is evicted, its write-back replaces the marker and no entry
is lost. A clean copy is dropped when it is evicted, and the LPNs of M read
uncorrectable from then on. We chose this over a copy from the map cache,
because that needs mm_gc to find and pin a map-cache slot while a flash error
is handled. Because a write-back can meet the marker, mm_gtd decrements the old
location of an update only when it holds a PPA, and neither the unmapped value
nor the marker does.

Map cache and directory under GC
--------------------------------

The location epochs are counted and taken out at these points. Each event is a
one-cycle pulse of ``{valid, epoch}`` toward mm_blk, which always accepts it.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Port
     - Unit
     - Pulse
   * - ``xlt_blk_epoch_inc``
     - mm_xlt
     - A lookup of mm_cmd takes its entry in the last pipeline stage, from a
       DRAM entry read or from the update table. At most one per cycle.
   * - ``cmd_blk_epoch_dec``
     - mm_cmd
     - Lane 0 for a result that needs no flash read (unmapped, write buffer,
       uncorrectable), lane 1 when the flash read of the page has completed.
   * - ``gtd_blk_epoch_inc``
     - mm_gtd
     - A directory lookup of mm_mshr reads the directory entry.
   * - ``mshr_blk_epoch_dec``
     - mm_mshr
     - Lane 0 when the directory says the page was never written, lane 1 when
       the flash read of the load has completed, uncorrectable or not.

Each counting unit takes the current epoch (``blk_epoch``) in the cycle the
location is read and returns it with the result (``xlt_rsp_t.epoch``,
``gtd_loc_t.epoch``). The unit that takes the location out keeps that epoch per
page operation or per miss entry, because the flash read completion does not
carry it. A host lookup that hits an update in flight takes the new entry from
the update table instead of DRAM, and it is counted in the same way, because
mm_cmd takes every lookup result out. Lookups of the other requesters and of
mm_gc are not counted.

mm_gtd relocates a map page with a compare on the directory line at the point
where a write-back would update it. Requests to one directory line are served in
acceptance order, also when they wait for a line fetch, so a write-back and a
relocation of the same page are linearizable. A relocation that finds the
expected PPA writes the new one and sends the change of four at both
locations. One that does not writes nothing and sends no change. Either way it
answers mm_gc on ``gtd_gc_done`` and never mm_mshr. Every served update keeps
its answer in one of 16 answer slots, in the order the updates were served,
until the DRAM has acknowledged its entry write (a lost swap needs no write).
The entry writes of one line keep the AXI ID of the line, so the DRAM applies
them in order and answers them in order, and a response acknowledges the oldest
waiting answer of its line. The answers leave from the oldest slot. Updates finish out of order
when one waits for its line, so each update takes one of 16 places in
acceptance order, and ``gtd_alloc_update_done_valid`` pulses from the oldest
place once its update has been answered and its change sent. A new update is
not accepted while all 16 places are taken.

Directory changes are journaled ahead of their entry writes. A write-back
update sends ``JR_DIR_DELTA`` with the map page and its new entry, and a lost
swap that won sends ``JR_MAP_LOST`` with the map page and the entry it
replaced. Both records leave in the cycle the update is served, in serving
order, through a queue of 16 toward mm_ckpt (``gtd_ckpt_event``). The entry
write waits in the write queue, also 16 deep, until the acknowledge of its
record has returned. Acknowledges come in record order, so a count of
acknowledges not yet used is enough to release the head. A relocation swap of
GC writes no record, because the rebuild finds the new copy by the map-page
tokens of the map superblock it lies in (DR-13), and it waits in the same queue
only behind the records ahead of it. The answer of an update waits for the
DRAM response as before, so a write-back is answered only after its record is
in the journal.

The unit is split along these stages. ``mm_gtd`` holds the issue, the two
pipeline stages, the pending lines and the retry queue. ``mm_gtd_cache``
holds the line RAM with its tags and picks the pending line to install.
``mm_gtd_write`` holds the entry writes, the records and their acknowledges,
the format and the DRAM write port. ``mm_gtd_answer`` holds the 16 answer
slots and the 16 update places.

mm_gc looks up the directory through the issue slot of mm_mshr's lookups. When
both wait, the two alternate, so neither waits behind more than one lookup of
the other.

``CACHE_LIMIT`` shrinks the map cache for tests. mm_xlt registers the limit,
masks the set index of every map page with it and lets a miss take only ways
below ``cache_ways``. A page that already sits outside the limit when the
register changes can still be hit and written back, but its way is not taken
again once the page leaves it. mm_mshr gets its cache slots from mm_xlt and
computes no set of its own.

Ordering rules
==============

These rules hold at all geometries. The Murphi models (see `Protocol model
findings`_) check them against the map-cache protocol and the mm_xlt pipeline.

1. The tag pipeline is in order. A tag write by a fill, an eviction or a state
   change is forwarded to all later requests of the same set already in the
   pipeline. Two ways therefore do not hold the same map page, and no request
   hits a way that is being taken.
2. Reads and updates of one map entry are linearizable. mm_xlt keeps a small
   table of the DRAM lines with an update in flight (read issued, or write not
   yet acknowledged). A later lookup of such a line takes its value from the
   table or waits, and a later update of the same entry waits. AXI gives no
   order between reads and writes, so this table is the only ordering of entry
   accesses that the design relies on.
3. A lookup does not pin its slot, so lookups cause no pin-count traffic. The
   outstanding entry reads of mm_xlt sit in a ring in issue order and retire
   out of order, and the head of the ring is the oldest read still outstanding.
   The fill of a taken way waits until the head has passed the sequence number
   at which the way was taken. An update pins its slot from its tag hit until
   its DRAM write is acknowledged, and a fill pins its slot until its waiters
   have been replayed. A pinned slot is not chosen as a victim, and a
   write-back starts only on an unpinned slot. Pin counts change at most twice
   per update and are kept in the tag rows.
4. A write-buffer slot is released only after its program succeeded, its
   compare-and-swap finished, and each read that saw the slot in the map has
   sent its read-page-from-write-buffer descriptor. mm_xlt records each slot
   that a host lookup (from mm_cmd) returns until mm_cmd reports that
   descriptor as sent. Lookups of other requesters set no record, because they
   never send that descriptor. A
   release first waits until the ring head has passed the point at which the
   compare-and-swap finished (its write acknowledged, or its compare failed),
   because a lookup issued earlier can still return the write-buffer value. It
   then waits while the slot is recorded. This holds whether or not the swap
   won.
5. A compare-and-swap loses to any update applied to the entry before it. A
   host overwrite beats a GC relocation of the same page this way, and a stale
   buffered write loses to a newer one.
6. An erase of superblock S is issued only after S holds no valid slot and
   every flash read that could target S has completed. Locations come from
   mm_xlt lookups and from mm_gtd lookups for map loads. Each such request is
   counted in the location epoch current when it is tagged, and it finishes
   when its flash read completes or when its result needs no flash read. Once S
   has reached zero, mm_blk records the current epoch for S and opens a new one.
   S is erased once every epoch up to the recorded one has drained. A lookup is
   tagged only when it issues its entry read, so a lookup that misses or is
   parked holds no epoch, and its replay is tagged with the current epoch when
   it hits and issues its entry read. A map load is tagged when its directory
   lookup is issued. Four epochs are kept in flops, and no counter is kept per
   superblock.
7. Requests that meet on one LPN while both are in flight have no defined
   order. The page ends as exactly one of the writes or trims, a read returns
   one of the values the entry held while the read was in flight, and a read
   that arrives after a write or trim completed sees it.

Flow control and credits
========================

A result or response channel is always accepted, because its receiver reserved
room when it issued the request. Only request channels apply backpressure. The
requesters of mm_xlt hold fixed credits (384 for mm_cmd, 64 each for mm_alloc
and mm_gc, 16 for mm_ckpt), and the waiter and retry storage of mm_mshr is sized
to their sum of 528. A request that has entered the pipeline therefore never
stalls it. Fills, tag-state changes and replays enter the pipeline ahead of new
requests.

mm_cmd holds 32 credits toward mm_alloc and sends the update of a write page
only while it holds one, so an applied page can always be handed over at once.
Updates and compare-and-swaps are not admitted while the valid-count queue of
mm_blk is almost full, with room left for what is already in the pipeline.

The AXI read data and write response channels are always ready. The DRAM read
budget of 128 is split between the clients (96 for mm_xlt, 8 each for mm_mshr,
mm_gtd, mm_blk and mm_gc). mm_alloc reads no DRAM and has no read budget.
mm_xlt counts only the reads still at DRAM against its 96. Returned entries that
wait to retire in order take the remaining entries of its 128-entry ring, and
admission stops when either is used up.

Flash status is always accepted, because mm_sched keeps a context for each
operation it issued.

Free-pool reserves
==================

One dependency can close a cycle between resources. Host writes need free
superblocks, GC frees them, GC needs map loads, a load may need a write-back,
and a write-back needs space in the map stream. We break it with reserves:

- The GC stream and the map stream each hold one erased superblock that host
  streams cannot take. A stream that opens its reserve has it refilled from the
  next erased superblock before the free pool gets any, GC first.
- The lowest ``REBUILD_FLOOR`` superblocks of the pool are the rebuild floor,
  which only the map stream of a rebuild takes (see `Room for the swaps`_).
  ``FREE_COUNT`` and both watermarks count the pool above the floor, and
  wherever the rules below let a stream take at any level or until the pool is
  empty, they mean down to the floor.
- Host streams stop taking superblocks when the free pool is at or below
  ``FREE_CRITICAL``, and their writes wait. GC and map streams may take from
  the pool at any level.
- GC considers map superblocks as well as data superblocks. The valid count of
  a map superblock counts its live map-page slots. A map superblock is
  relocated by copying each live map page through the GC buffer into the map
  stream, with a compare-and-swap on its directory entry, so it needs no
  map-cache slot, map load or write-back.
- When the map stream opens its reserve while it owns at least four closed
  superblocks, mm_gc suspends its data victim between two slots and relocates
  the emptiest map superblock. Until that superblock is erased, only its
  relocation writes into the map stream, and misses that need a dirty way wait.
  The erase refills the map reserve.
- The map stream may take from the free pool below the critical watermark until
  it owns four closed superblocks.
- Between a format write and its request the floor and the critical
  watermark are lifted (see `Reset and initialization`_).
- A checkpoint takes its superblock from the pool at any level above zero,
  after the GC and map streams, and never from a reserve. Checkpoints hold
  two superblocks, and up to five after image fails, and return each closed one
  after the next root, so they consume none over time. A checkpoint that finds the pool empty waits
  for the next erase, which GC makes without it.

The argument that this breaks the cycle, with the default numbers:

1. With host streams stopped, only GC and map streams consume superblocks, so
   it is enough to show that each of them gains space over its work.
2. A greedy data victim holds at most 523,760 valid slots, the 523,776 data
   slots of a superblock less one program unit, because the logical pages
   are within the bound of `Geometry and formats`_ and so fill no more than
   that share of the closed data superblocks. Its relocation, with at most 15
   pads in its last unit (see `Program`_), writes fewer slots than the
   victim frees. It fits in the open GC superblock and the GC reserve, and
   its erase refills the GC reserve. The GC stream gains space with each data
   victim.
3. The map stream is not bounded per data victim. Each relocation's
   compare-and-swap can dirty a different map page, and each write-back takes
   four slots, so one victim can cause up to four times its valid count in
   map-stream slots. The map stream must reclaim its own space.
4. A write-back invalidates the previous copy of its page. All map superblocks
   together hold at most 4 x 457,764 = 1,831,056 live slots, which is just under
   3.5 superblocks.
5. When the map stream owns at least four closed superblocks, the emptiest holds
   at most 1,831,056 / 4 = 457,764 live slots. That is 0.874 of its data slots,
   under 0.88 of a superblock.
6. Relocating that superblock writes its live slots and at most 12 pads in its
   last unit (see `Program`_) into the map stream, under 0.88 of a superblock.
   That fits in the map reserve, and its erase returns a whole one. No
   write-back competes for the space meanwhile. The map stream gains more than
   0.12 of a superblock for each map victim, and its reserve is refilled.
7. Until it owns four closed superblocks, the map stream takes superblocks from
   the pool below the critical watermark. It may need four closed superblocks
   and one open superblock, and the GC stream may need one more to open after
   its reserve. The critical watermark is therefore at least six (the reset
   value of ``FREE_CRITICAL``).
8. At a reduced geometry, four becomes one more than the number of live map
   slots divided by the data slots of a superblock, rounded down. mm_gc
   computes this number as ``MAP_VICTIM_MIN`` from its parameters, and the
   critical watermark must be at least that number plus two.
9. Each step above ends in an erase that refills the reserve it used, so
   neither stream waits on the other forever, and host writes resume once GC
   lifts the pool above the critical watermark.
10. The rebuild floor takes no part in these steps. Outside a rebuild the
    floor is never drawn, so the pool above it behaves as the whole pool did
    without it, and the argument holds with the floor in place of an empty
    pool.

The figures for the geometries that are built and tested follow. A map page
takes four slots, and the data slots of a superblock are its slots less the
whole program units that its summary of four bytes per slot fills. Largest
``LOGICAL_PAGES`` is the bound of `Geometry and formats`_ at the lowest
critical watermark. The last column is the highest ``FREE_CRITICAL`` at which
every logical page of the build can hold data.

.. list-table::
   :header-rows: 1
   :widths: 14 11 9 11 10 10 8 15 12

   * - Geometry
     - Data slots per superblock
     - Map pages
     - Live map slots in superblocks
     - ``MAP_VICTIM_MIN``
     - Lowest ``FREE_CRITICAL``
     - ``REBUILD_FLOOR``
     - Largest ``LOGICAL_PAGES``
     - Highest ``FREE_CRITICAL``
   * - default
     - 523,776
     - 457,764
     - 3.50
     - 4
     - 6
     - 30
     - 2,120,180,480
     - 474
   * - ``top``
     - 8,176
     - 3,475
     - 1.70
     - 2
     - 4
     - 16
     - 16,466,880
     - 277
   * - ``top_large_map``
     - 8,176
     - 6,950
     - 3.40
     - 4
     - 6
     - 30
     - 33,031,680
     - 565
   * - ``top_mid``
     - 16,368
     - 870
     - 0.21
     - 1
     - 3
     - 3
     - 3,942,760
     - 26
   * - ``top_gc``
     - 252
     - 7
     - 0.11
     - 1
     - 3
     - 3
     - 28,024
     - 5
   * - ``top_small``
     - 252
     - 2
     - 0.03
     - 1
     - 3
     - 3
     - 4,216
     - 3
   * - ``top_wide``
     - 65,472
     - 16
     - 0.00
     - 1
     - 3
     - 3
     - 65,456
     - 3

A top-level test at a small geometry, with a map cache much smaller than the
map, runs random overwrite on a full drive until all superblocks have been
reclaimed several times, under a cycle watchdog.

Errors
======

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Event
     - Action
   * - LPN range past the logical capacity, bad opcode, zero page count, tag
       already in flight
     - The command completes with an error status and no page is touched.
   * - Uncorrectable host read
     - The page completes with uncorrectable status and the command completes
       with it. The LPN is logged in ``UNC_LPN`` and an interrupt is raised.
   * - Uncorrectable map-page read
     - The miss entry fills the map-cache slot with the uncorrectable value in
       all 4,096 entries and installs the page dirty, so it is written back and
       persisted. The event is journaled (third release) and an interrupt is
       raised. Each waiter replays and completes with uncorrectable status.
       Later writes and trims of those LPNs work as usual.
   * - Uncorrectable GC read of a data slot
     - The entry is swapped from the PPA of the failed slot to the uncorrectable
       value, which invalidates the slot, and the swap is journaled as
       ``JR_UNC``. The LPN is logged in ``UNC_LPN`` and an interrupt is raised.
       Later reads of it complete with uncorrectable status until it is written
       or trimmed. The victim still reaches zero (DR-07, see `Uncorrectable GC
       reads`_).
   * - Uncorrectable read of a live map page during map-superblock relocation
     - The directory entry is swapped from the old PPA to the lost-page marker,
       which invalidates its four slots, so the victim reaches zero. The loss
       is journaled as ``JR_MAP_LOST``, counted and raised as an interrupt. A
       miss that finds the marker reads no flash and is filled like an
       uncorrectable map page (DR-17, see `Uncorrectable GC reads`_).
   * - Program fail
     - The slots of the failed planes are programmed again from their buffers
       at the next position of their stream, and no compare-and-swap is sent
       for the failed position. The failed block takes a spare of its plane
       from the switch page on, and earlier pages still read from the old
       block. Without a spare, the stream skips that plane for the rest of the
       superblock, and the superblock is retired at its next erase (see
       `Failure handling`_).
   * - Erase fail
     - The block is replaced by a spare from page 0 before the superblock
       returns to the free pool. Without a spare the superblock is retired and
       never returns to the pool.
   * - Free pool exhausted
     - Host writes wait and an interrupt is raised.

An uncorrectable map page costs at most the 4,096 logical pages it maps. The
slots those entries pointed to stay counted as valid in their superblocks. From
the second release, GC may therefore clear the remaining valid count of a victim
once every slot of the victim has been checked against the map and all its
swaps have finished.

Failure handling
================

Program and erase fails are handled by mm_fail together with hooks in
mm_alloc, mm_gc and mm_blk. mm_fail owns the spare numbers and every decision.
mm_alloc and mm_gc report the fails, mm_blk writes the block table and retires
superblocks, and mm_alloc programs the failed slots again.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Unit
     - Part in failure handling
   * - mm_alloc
     - Reports each failed program with its superblock, page, die, fail mask
       and switch page. Programs the slots of the failed planes again, holds
       their releases and compare-and-swaps, and skips a plane that has no
       spare.
   * - mm_gc
     - Reports each failed erase with its superblock, die and fail mask.
   * - mm_fail
     - Keeps the spares used in each plane, chooses a spare or a retire for
       every failed plane, and sends the remaps, retire marks and summary marks
       to mm_blk. Answers mm_alloc, counts the events, raises the interrupt and
       emits the journal events.
   * - mm_blk
     - Writes a remap into the block-table entry and the remapped-block
       bitmap, records retire and summary marks, and keeps a retired superblock
       out of the pool at its erase.

Spares
------

The spares of a plane are the physical blocks from ``SUPERBLOCKS`` up. Spare k
of a plane is block ``SUPERBLOCKS`` + k, and factory bad blocks and run-time
fails take them from one count per plane. mm_fail keeps the count of spares
used in each (die, plane) in a RAM of DIES x PLANES entries. The counts are
cleared when a format starts, and mm_blk reports every spare that the format
keeps or gives to a listed block. mm_fail raises the count of the plane to one
above the reported spare and never lowers it, so the count continues after the
highest spare in the table whatever the order of the reports. A spare is
available while the count is below ``SPARE_LIMIT`` and
``SUPERBLOCKS`` + count is below 0x1FFF. The reset value of ``SPARE_LIMIT``
allows the whole range, and tests lower it to run a plane out of spares.

mm_fail handles one failed plane at a time, in the order the fails arrive. A
program fail and an erase fail that arrive in the same cycle are taken program
first. A program status reaches mm_fail one cycle later than an erase status,
so this rule keeps the order of the flash statuses, and the spares of a plane
go out in that order. The program fails wait in one queue and the erase fails
in another. Each erase fail carries the count of program fails that arrived
before it, and the oldest erase fail waits in a register until that many
program fails have started.

For each failed plane, mm_fail reads the count and asks mm_blk for the remap. mm_blk reads the
entry, works out the entry that results, and hands it back before writing
anything. mm_fail sends the ``JR_REMAP`` record with that entry, and once the
journal has acknowledged it, lets mm_blk write the entry and its bitmap bit.
The count advances, and mm_alloc gets its answer, only after that write. A
remap that finds no spare takes the same path with the retired bit (bit 36) set
in the entry and every other field kept, so its ``JR_REMAP`` is acknowledged
before the retire mark is set. An entry that already holds the bit is not
written again. The handshakes are:

.. list-table::
   :header-rows: 1
   :widths: 30 16 54

   * - Signals
     - Direction
     - Content
   * - ``alloc_fail_prog_valid``, ``alloc_fail_prog``
     - mm_alloc to mm_fail
     - a failed program (``fail_prog_t``), accepted in every cycle
   * - ``fail_alloc_answer_valid``, ``fail_alloc_answer``
     - mm_fail to mm_alloc
     - per failed program, the planes that got a spare and the planes that are
       skipped (``fail_answer_t``)
   * - ``gc_fail_erase_valid``, ``gc_fail_erase``
     - mm_gc to mm_fail
     - a failed erase (``fail_erase_t``), accepted in every cycle
   * - ``fail_blk_remap_valid``, ``_ready``, ``fail_blk_remap``
     - mm_fail to mm_blk
     - one remap (``fail_remap_t``): superblock, die, plane, spare, switch
       page and failed page
   * - ``blk_fail_remap_entry_valid``, ``blk_fail_remap_map``
     - mm_blk to mm_fail
     - held while a remap or a retired bit that will be written waits for its
       record, with bits 36:0 of the resulting entry (``blk_map_t``), which
       ``JR_REMAP`` carries
   * - ``fail_blk_remap_write``
     - mm_fail to mm_blk
     - one-cycle pulse after the ``JR_REMAP`` of the waiting remap is
       acknowledged. mm_blk writes the entry only after it.
   * - ``blk_fail_remap_done_valid``, ``blk_fail_remap_done``
     - mm_blk to mm_fail
     - the remap is written (remapped), was not needed (covered), or cannot be
       placed (refused)
   * - ``fail_blk_retire_valid``, ``fail_blk_retire``
     - mm_fail to mm_blk
     - mark a superblock for retirement at its next erase
   * - ``fail_blk_summary_valid``, ``fail_blk_summary``
     - mm_fail to mm_blk
     - mark a superblock whose summary has a lost page
   * - ``fail_blk_busy``
     - mm_fail to mm_blk
     - fails are queued or being handled, so the erase step must not yet
       decide about the pool
   * - ``blk_fail_factory_valid``, ``blk_fail_factory``
     - mm_blk to mm_fail
     - the format gave a block of this die and plane a spare, kept from the old
       table or taken for the factory table (``blk_spare_t``)
   * - ``blk_fail_retired_valid``, ``blk_fail_retired``
     - mm_blk to mm_fail
     - one-cycle pulse when the erase step of a marked superblock is about to
       retire it
   * - ``fail_blk_retired_ack``
     - mm_fail to mm_blk
     - one-cycle pulse after the ``JR_SB_RETIRE`` of that superblock is
       acknowledged
   * - ``fail_ckpt_event_valid``, ``_ready``, ``fail_ckpt_event``
     - mm_fail to the journal
     - ``JR_REMAP`` with the resulting entry that mm_blk computed, and
       ``JR_SB_RETIRE`` with the superblock
   * - ``ckpt_fail_event_ack``
     - journal to mm_fail
     - one pulse per record, in the order the records were accepted

mm_fail queues the kind of every record the journal accepts and pops one at
each acknowledge, so it knows whether an acknowledge belongs to a remap or a
retire. Only one record waits at a time, because the erase step of mm_blk runs
one remap or one erase step at a time and holds it until the acknowledge. The
checker of mm_fail asserts this. Fails are therefore serialized as before, and
each written remap now also waits one journal round trip.

While a remap waits for its acknowledge, mm_blk keeps the guard on the
superblock, so the delta lines of that superblock wait too. The
read-modify-write covers the whole 64-bit entry, valid count included, and a
delta written in between would be lost.

Block-table entry
-----------------

The entry keeps its layout (see ``interface.rst``). A remap writes the spare
and the switch page and sets the state to remapped. The physical block field
keeps the block that serves the pages before the switch page. mm_blk writes the
entry with a read-modify-write behind the delta and erase traffic of the same
line, and then sets the bit of the block in the remapped-block bitmap. The
physical block lookup already takes the spare for pages at or above the switch
page, so reads of earlier pages still go to the old block.

At its erase the superblock rewrites every entry, and an entry with a spare then
takes switch page 0, so the spare serves the whole block from then on. A remap
of an entry whose switch page is 0 moves the old spare into the physical block
field first. An entry can therefore take one remap in each erase cycle with a
switch page above 0, and mm_blk answers a second one as follows:

- A failed page below the current switch page lies on the old block, which is
  already being left. The answer is covered and no spare is taken.
- A failed page at or above the switch page is a fail of the spare itself. The
  answer is refused and the plane is handled as out of spares.

A refused answer writes the retired bit into the entry as described in
`Spares`_.

An erase fail writes switch page 0 with the new spare, and replaces any spare
the entry held.

Format of the block table
-------------------------

mm_blk_format writes the table in two passes. The first writes every entry fresh
with ``mm_burst_fill`` while the subunits sweep their own state. It also clears
a RAM of DIES x PLANES counts of spares used, one per plane.

The second pass walks the factory bad-block table. Its reads are issued as
two-beat bursts with one id while an eight-beat buffer has room for them, so
up to four bursts are in flight and the walk rarely waits on DRAM. The walk
handles one entry at a time, one step per cycle, so a mapped entry takes three
cycles and a passed-over entry two:

1. Take the entry, check that it lies inside the geometry, and read the spare
   count of its plane.
2. Form the spare from the count. If the plane still has a spare number, write
   the count back one higher and report the block to mm_fail.
3. Write the remapped entry as a single masked beat, and set the bitmap bit.

An entry outside the geometry, or one of a plane with no spare number left,
skips step 3. The entry writes are not waited for one by one. They share one
write id, so they complete in order and a block listed twice ends on its later
spare, and the format is done once every write has its response and the last
bitmap bit is set. mm_fail takes a factory report in two cycles and holds a
queue of two, which the spacing of three cycles respects.

A format with ``CTRL`` bit 2 set keeps the grown bad blocks. It does not start
the fill. Once the other subunits have swept, it reads the old table through
the beat buffer of the factory walk, one line at a time:

1. The line is taken, and each entry is rewritten. A remapped entry keeps its
   spare with switch page 0 and physical block = superblock, the retired bit is
   kept, and everything else is written as in the fill.
2. Each kept spare takes three cycles. The count of its plane is raised to one
   above the spare, the spare is reported to mm_fail, and the bitmap bit is
   set.
3. The line is written back as a single beat with the format id.

With the last line of a superblock the walk writes one bit into a RAM of
mm_blk_pool, set when any entry of the superblock holds the retired bit.
Only then does the pool sweep run, and it links the superblocks without the bit
into the free list, in superblock order, and leaves the others in state
victim. The factory walk follows and takes its spares from the counts the keep
walk left. With four bursts of two beats in flight the walk reads about eight
lines per DRAM round trip, so it takes several times as long as the fill.

Program fail
------------

mm_sched passes the status of every program to mm_alloc in ``prog_done_t``,
and status 1 carries the failed planes in ``fail_mask``. mm_alloc then:

1. Sends no compare-and-swap and no directory update for the slots of the
   failed planes. A write-buffer slot is not released, and its map entry keeps
   the write-buffer value, so reads keep returning the buffered data.
2. Places those slots again at the next position of their stream, sourced from
   the same buffer as before (write buffer for host data, map-cache slot for a
   write-back, GC buffer frame for a relocation, summary buffer for a summary).
   They keep their LPN, version and ring epoch. The slots of the planes that
   did not fail finish as usual.
3. Reports the fail to mm_fail with the switch page, which is the first page
   of that die that the stream has not yet handed to mm_sched in that
   superblock. The stream hands no new program of the superblock to mm_sched
   until mm_fail has answered.

When the repeated program succeeds, its compare-and-swaps run as for any
program. The write-buffer slot is then released, and reads find the data at its
new location. The slot at the failed position is never swapped in, so it is dead
and GC skips it.

Programs to the same block at later pages can already be in flight when the
fail returns, up to ``DIE_CAP`` per die. The switch page is placed after all of
them, so they stay on the old block, and a read of them goes to the old block
whether it looks up the table before or after the remap. If one of them fails
too, its slots are programmed again in the same way, and mm_blk answers covered
because its page is below the switch page. The stream holds its next program of
the superblock until the remap and its bitmap bit are written, so no program at
or above the switch page is built with the old block.

When a plane has no spare, mm_fail marks the superblock for retirement and
answers the plane as skipped. mm_alloc then treats the plane as absent for the
rest of the superblock: its slots in later program units are not filled, it is
left out of the plane mask, and the summary word of each of its slots is a
pad. If the stream has already handed out the last page of that die (the fail
came back after the superblock was fully handed out), no switch page is left
and the block is handled as out of spares as well. A die with no plane left
gets no program in its later units. Those units are passed over, and their
summary words are pads.

Repeated program in mm_alloc
----------------------------

The completion engine of mm_alloc reads every slot of a finished program. A
slot of a failed plane gets no compare-and-swap or directory update. It takes a
quiet entry in the reorder buffer or the update queue instead, which releases
nothing and only retires the program when it is the last, and the slot itself
(LPN or map page number, version, buffer, GC flag, old PPA and ring epoch) goes
into the replay queue of its stream. While a stream has a slot in its queue,
the queue goes ahead of the new slots of that stream, and the slot is placed
like any of them. It keeps its write-buffer slot, cache slot or GC frame, and
its ring epoch still counts it as unreleased. The completion of the repeated
program then swaps and releases it as usual.

Each stream has its own queue, as deep as the slots of the program table
(``MM_PROGRAMS`` times the slots of a unit, 4,096 at full size). We need that
depth because a queue can wait a long time. A stream closes its superblock only
after every program of it has retired, and its queue drains only once the next
superblock is open. The bound holds for the following reasons:

- a stream takes a new slot only while its queue is empty
- after that take, the slots of the stream sit either in its queue or in
  programs not yet read by the engine, and only move between the two or leave
- programs hold at most the slots of the table

A push therefore always finds room, so the engine reads failed slots without
waiting. A queue whose stream waits for its next superblock holds back neither
the engine nor the queues of the other streams. The engine can then complete
the programs that the close of that stream needs.

The four queues are regions of one single-port RAM (``mm_alloc_replay``). A
push writes the RAM in its own cycle, and a read for a head buffer takes a
cycle without a push. Every stream has a head buffer of two entries in flops,
and a slot goes straight into it while nothing of its stream waits in the RAM.
One head at a time is offered to the placement. The offer stays on a stream
while that stream places, and otherwise moves in each cycle to the next stream
that has slots, is open and is not held. The order of the repeated slots
within a stream is the order in which the engine read them.

mm_alloc_fail reads the stream and the position of the failed program in the
cycle after the status and registers the report in the next. All streams are
held in those two cycles, and from then on the stream of the failed program is
held until mm_fail answers. A held stream places, pads and finalizes nothing,
so every unit it finalized before the report lies below the switch page.
mm_fail answers the fails in the order they were reported, and mm_alloc keeps
the stream, superblock and die of each report in a queue of 256 entries until
its answer. The entry read from that queue is registered before its superblock
is compared, so an answer releases the stream and leaves out its planes two
cycles after it arrives.

An open unit on the failed die that already holds slots is counted as handed
out, and the switch page is placed after it. Its slots may lie in the plane
that the answer leaves out, so the unit keeps its planes and is programmed on
the old block below the switch page once the stream is released.

Each stream keeps the planes present in every die of its superblock, and a
copy for the die of its open unit. A placement takes the next slot of a present
plane, and the unit completes at the last slot of its last present plane.

Summary programs are not repeated. A failed plane of a summary program leaves
its summary words unwritten on flash, and the superblock is marked so that GC
rebuilds them (see `Lost summaries`_).

Erase fail
----------

mm_gc reports every erase status with status 2 to mm_fail, with the die taken
from the erase context. mm_fail takes a spare for each failed plane and asks
mm_blk to write it with switch page 0, or marks the superblock for retirement.
The erased report of mm_gc reaches mm_blk at least two cycles after the last
erase status, and the erase step of mm_blk does not accept it while
``fail_blk_busy`` is high. The remaps are therefore written before the step
rewrites the entries of the superblock, and the retire mark is known when the
step decides about the pool.

Retire rule
-----------

A superblock is retired at the end of its next erase step if a retire mark was
set for it since its previous erase, or if an entry that the step reads holds
the retired bit. The bit covers a mark that a reset or power cut has cleared,
because the refused remap wrote it before the mark was set. The entries are
rewritten as usual, but the superblock is not returned to the free pool and no
reserve takes it. mm_blk reports the
superblock to mm_fail and holds the step. mm_fail sends ``JR_SB_RETIRE``,
counts the superblock in ``STAT_RETIRED`` and raises the interrupt. After the
acknowledge of the record, mm_blk clears the mark and ends the step. mm_fail
sends the retire record outside its fail engine, because the engine can be
waiting for the erase step with a remap at that moment. A superblock marked
while it is open is filled to its end with the skipped planes left out, closed
and collected as usual, because its other blocks still hold data.

Counters and interrupt
----------------------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Counter or bit
     - Counts
   * - ``STAT_PROG_FAILS``
     - program statuses with status 1
   * - ``STAT_ERASE_FAILS``
     - erase statuses with status 2
   * - ``STAT_REMAPS``
     - block-table remaps written at run time (factory remaps not counted)
   * - ``STAT_RETIRED``
     - superblocks retired
   * - ``IRQ_STATUS`` bit 5
     - a failed plane got no spare
   * - ``IRQ_STATUS`` bit 9
     - a superblock was retired

Bits 3 and 4 of ``IRQ_STATUS`` stay with mm_sched, which raises them for every
failed program or erase status. Bit 9 is taken from the retired event of the
statistics, so mm_fail drives its interrupt output for refusals only. mm_fail also reports ``SPARES_LEFT``. It keeps
the highest spare count written to any plane since the last format, next to
the per-plane counts, so no search of the count RAM is needed. The level is
the spare room in use (``SPARE_LIMIT`` or the spare numbers of a plane,
whichever is smaller) less that count.

Statistics and interrupts
=========================

Each unit raises its statistics events from a flop, as fields of its own
``stat_t`` or of a struct of its kind (``gc_stat_t``, ``ckpt_stat_t``,
``fail_stat_t``), and mm_csr sums them. The counters are kept in
mm_csr_stats. We register the events once more on arrival, so the 32-bit adds
see only short paths, and each counter adds at most 16 in a cycle. A counter
takes several cycles from the event in its unit, which software never sees
because the counts are exact once the block is idle.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Events
   * - mm_cmd
     - commands accepted, and by kind those without an error status. Pages
       issued to the map, in total and by kind. Uncorrectable host pages
   * - mm_xlt
     - tag hits, tag misses and coalesced misses
   * - mm_mshr
     - write-backs started and uncorrectable map-page fills
   * - mm_alloc
     - programs and slots by stream
   * - mm_sched
     - read descriptors, and the program and erase fail interrupts
   * - mm_gc
     - victims, erases, swaps, lost map pages and uncorrectable GC reads
   * - mm_fail
     - program and erase fails, remaps, retires and the spares left
   * - mm_ckpt
     - checkpoints, journal records, the journal fill and journal full
   * - mm_rebuild
     - busy, done and the result, from which mm_csr takes the rebuild
       interrupts at the fall of busy
   * - mm_csr
     - error responses (SLVERR or DECERR) on the DRAM read data and write
       response channels, registered in the arbiter

The snapshot copies sit next to the counters, one 32-bit register each. A
snapshot write loads every copy from the counters in the access cycle. When
the write also clears, each counter is loaded with its incoming add instead
of 0, so an event in that cycle is counted after the snapshot and none is
lost. A write to a single counter keeps the simpler rule of a clear to 0.

The read decode of the statistics is a mux on offset bits 7:2 for the live
page (0x100) and the copy page (0x200). Unmapped slots and writes to read-only
registers are flagged in the setup phase, together with unmapped offsets, and
answered with ``pslverr``.

Reset and initialization
========================

``rst_n`` is the only reset and it resets all control flops. SRAM contents are
not reset. After reset each unit sweeps its own tables (tags, miss entries,
queues, superblock table), and the command port stays not ready until all
sweeps are done, no format is running and software has set ``enable``. A format
(started by a register write) writes the directory and the block table in DRAM,
and maps the factory bad blocks, which software lists in a table in DRAM, onto
spares of their planes. With ``CTRL`` bit 2 set it also keeps the grown bad
blocks and retired superblocks of the old table. The same request makes
mm_xlt run its tag sweep again, mm_alloc drop the open superblocks and write
pointers of its streams, and mm_gc drop a pending map victim, so a format
after traffic needs no reset. Format done waits for the tag sweep as it does
for the journal clear of mm_ckpt. A rebuild (third release) recovers the map
after a power cut.

GC can still hold a victim when software clears ``enable``, and its erase
shows nothing at the ports while the dies are busy. mm_csr therefore sets
format busy at the write but holds the request back until mm_gc reports that
it has no victim, pick or unaccepted output left. While format busy is set,
mm_gc starts no victim and takes no released checkpoint superblock, so the
report stays true until the request arrives. A victim erased after the pool
sweep would otherwise go back into the new pool, which already holds it as
free.

mm_alloc and mm_ckpt hold the request back in the same way. The completion of a
program that the format dropped from the program table would otherwise be
applied to the tables of the new drive, and a checkpoint kept across the format
would later write a root that names a start record of the old journal.

- mm_alloc reports settled once no stream holds a placed slot, every program
  entry is free, no replay, fail report or summary write is left, and every
  open and close record is acknowledged. None of this needs ``enable``, and a
  partly filled unit is padded within ``PAD_TIMEOUT``.
- mm_ckpt reports settled once the write-back it asked of mm_mshr has ended and
  its image has no superblock take or unit outstanding. The image takes a
  superblock and sends units only while ``enable`` is set, so with ``enable``
  clear the write-back is the only step that goes on. No start record is
  offered while format busy is set, and the holds on open and erase records
  of a running checkpoint are lifted.

While the format waits no checkpoint starts, and a running one writes its
root only if its image was already programmed, so no root can be relied on to
free journal room. GC starts no victim that would return a superblock to the
pool. The work above must therefore end without either, so two rules change
from the format write to the request:

- mm_ckpt acknowledges without a slot every record of a producer that would
  otherwise wait, whether for room (a trim or mark at the reserve, any other
  record in the last 272 slots) or behind a full open set. From the first
  such record on, every later producer record up to the request is
  acknowledged without a slot as well, so the journal ends at the first
  dropped record and no written record follows a gap. The start, root and
  checkpoint superblock records keep their rules.
- mm_blk serves every take down to an empty pool, the rebuild floor included,
  and host takes pass ``FREE_CRITICAL``. Reserve refills and the GC and map
  takes still come first.

``mm_ckpt_chk`` asserts that no producer record waits for room or behind a
hold while the format waits. We drop the records rather than write them past
the room, since a write there would land on slots at or after the tail of the
old journal. The journal clear of the format removes the rest.

A take that meets an empty pool with its reserve used still waits, and the
format with it. During the wait only the held victim, the checkpoint
write-back and the host pages already applied to the map take superblocks.
The victim fits in the open GC superblock and the GC reserve (see `Free-pool
reserves`_), and the host pages are bounded by the write buffer, so the pool
must fall below what the map stream needs for the write-back before this
happens.

A power cut during the format wait leaves a journal that can miss changes the
flash already holds, such as the erase of the victim or the open of a
superblock that was then programmed. A rebuild from it can give a map that does
not match the flash. The format gave up the old drive at its write, so after
such a cut software formats again and starts no rebuild. The same holds for a
cut during the journal clear.

From the request to the end of the journal clear, mm_ckpt holds its sequence
and image idle, which drops a running checkpoint with its start sequence, root
list and image position. The clear starts only once every record taken before
the request is acknowledged, so no late root moves the tail of the new
journal.

The directory format of mm_gtd, the block-table format of mm_blk and the fill
of a never-written map page in mm_mshr share one writer, ``mm_burst_fill``. It
writes a run of consecutive DRAM lines in bursts of 16 beats, starting at a
512-byte boundary so that no burst crosses one, with only the last burst
shorter. Its address and data channels run independently, and it reports done
once every burst has its write response. The user supplies the data of each
beat from the line number the writer offers.

No port takes a transfer at the first edge after reset. In mm_csr the APB
``pready`` and the DRAM ``rready`` and ``bready`` come from flops that are set
one cycle after ``rst_n`` rises. The APB slave gates its register writes with
the same flop and also prepares its response in that cycle, so an access phase
held across a reset completes once, one cycle later, with the value after
reset. The command and flash status readies wait for the sweeps, and every
valid that the block drives comes from a queue or flop that is empty or clear
after reset. The top checker asserts all of this during reset and at the
first edge after it.

A reset in mid-traffic drops all commands in flight. The front end, the DRAM
interconnect and the channel controllers are reset with the block. Dirty
map-cache pages are lost, so the map in DRAM and flash is trusted again only
after a format or, from the third release, a rebuild.

Power-cut recovery (third release)
==================================

A power cut keeps the flash contents, the power-protected write buffer and the
power-protected journal region, and loses everything else. A program in flight
at the cut leaves its pages unreadable.

Journal
-------

The journal records every change of the directory and of the block table before
the change is made, together with trims, uncorrectable marks and the start and
root of each checkpoint. A record is written, with its write response received,
before its change reaches the DRAM table or is acted on, and before the command
or event that needs it completes. Every record carries a sequence number.

- mm_gtd sends a ``JR_DIR_DELTA`` (map page, new directory entry) for the
  directory update of every write-back, and a ``JR_MAP_LOST`` (map page, last
  version stamped) for the lost-page marker. Every write of the lost copy is at
  or below that version and every later write above it, so a rebuild can mark
  the page without the copy.
- The relocation swap of a map page by GC is not journaled. The new copy lies
  in a map superblock that the root lists or that opened after it, so the
  rebuild finds it by its map-page token (DR-13). It holds the same entries
  and stamp as the copy that the directory names, which keeps the entry on
  the tie while it still reads as a copy of its page.
- The write-backs of a rebuild are not journaled either, and neither is the
  ``JR_MAP_LOST`` of a map fill during a rebuild. While ``rebuild_busy`` is
  high, mm_ckpt acknowledges these records in order with the others but gives
  them no slot. A copy written back during a rebuild lies in a map superblock
  opened after the head, whose ``JR_SB_OPEN`` is journaled, so the next
  rebuild scans it as it scans a relocated copy.
- The ``JR_UNC`` of a map fill during a rebuild takes a slot, under the rule of
  the other records of the rebuild (room above the last 16 slots) rather than
  at the reserve. The next rebuild replays it as a mark of its page, so the
  LPNs stay uncorrectable when the copy reads again or a copy written after
  the fill is found by the scan.
- Block-table changes travel in the records of the events that cause them
  (``JR_SB_OPEN``, ``JR_SB_CLOSE``, ``JR_SB_ERASE``, ``JR_REMAP`` and
  ``JR_SB_RETIRE``). No unit tracks changed entries, and no block-table delta
  is written.
- An erase is journaled twice. ``JR_SB_ERASE_START`` is acknowledged before
  the first erase descriptor of the superblock is sent, and changes no table
  entry. ``JR_SB_ERASE`` follows once every block has answered and carries
  the block-table change. A superblock whose last record is the start may
  hold blocks that are erased, unreadable or still programmed, so the rebuild
  never takes it as free.
- Valid counts are never journaled and never taken from an image. The rebuild
  recounts them from the rebuilt map (DR-14).

A record carries the new value of each field it changes, never an increment.
``JR_SB_ERASE`` carries the erase count after the erase, and ``JR_REMAP``
carries the whole resulting entry (physical block, spare block, switch page and
state), because a program fail on a block that already serves from a spare also
moves that spare into the physical block field (DR-21). The replay writes these
values and derives nothing from the entry it finds, so a record replayed over a
table that already holds its change leaves the table unchanged.

The version counter survives a cut. ``JR_CKPT_START`` carries its value, and
before the command port opens the rebuild sets the counter one above the
highest of that value, every replayed version and every token and map-page
stamp it scanned (DR-22). The token rule, DR-13 and DR-15 all rely on versions
that keep rising across cuts. During a rebuild each write-back takes a version
of its own (see `Write-backs during the swaps`_).

Checkpoints
-----------

A checkpoint writes the directory and the block table to flash, so that the
journal before it can be dropped. It starts when the fill reaches
``JOURNAL_HIGH``, when ``CKPT_CLOSES`` superblock closes have been accepted
since the previous start record, or when a trim or mark waits at the reserve.
A flush starts no checkpoint. The steps are:

1. The start record is written.
2. Every map page dirty at the start is written back, each with its
   ``JR_DIR_DELTA``. A page that is WRITING is waited for and written back
   again if it is dirty.
3. An image of the directory and the block table is appended into a checkpoint
   superblock. The image is read while the drive runs, but it must hold every
   change journaled before the start record, so the on-chip copies in mm_gtd and
   mm_blk reach DRAM first or the image reads through them. A change made after
   the start can also be in the image. Its record lies after the start record
   and the replay sets the same value again.
4. The root is written. It names the image and lists every superblock open at
   the start or opened since (R2-3).

Once the root is acknowledged, the tail moves to the start record of this
checkpoint and every older record is dropped, trims and marks included. A trim
is needed only until a checkpoint that started after it has completed (DR-15).
That checkpoint writes back every page dirty at its start, so the copy of the
trimmed LPN's map page that the directory names carries a stamp newer than the
trim, and the token rule never applies a token older than that stamp.

A rebuild scans the superblocks that the latest complete root lists and those
opened after it. With C = ``CKPT_CLOSES`` that is at most C + 69 superblocks:

- 16 open at the start of the checkpoint that wrote the root,
- 16 opened while it ran, because further opens wait for its root,
- one per close until the next start record, which is C plus at most 16
  accepted in the trigger latency, and one more for each of the 5 streams,
- 16 opened by the next checkpoint before the cut.

At the default geometry and C = 16 that is 85 superblocks, about 17 s of token
reads at the full channel rate. The recount adds at least 141 s (see
`Rebuild time`_).
``CKPT_CLOSES`` of 0 would leave the scan unbounded, so it is taken as 1.

Checkpoint superblocks
~~~~~~~~~~~~~~~~~~~~~~

A checkpoint superblock holds images and nothing else. Images are appended
from page 0 up in whole program units, and the superblock carries no summary.
An image takes consecutive PPAs, the directory first and then the block table
twice (see `Second copy of the block table`_), 8,640 slots at the default
geometry, so one superblock holds 60 images.
``mm_ckpt_image`` writes the image of each checkpoint after its write-back step
as follows.

1. When no checkpoint superblock is open, or the units left in the open one
   cannot hold the whole image, the open one is closed with a ``JR_SB_CLOSE``
   record and a new one is taken from mm_blk. The take is served like a host
   take (the free superblock with the lowest erase count), after the reserve
   refills and the GC and map takes and ahead of host takes. It is served at
   any pool level above zero, since the root that frees the journal waits for
   it, and never from the reserves.
2. The new superblock is opened with a ``JR_SB_OPEN`` record, and no unit is
   sent to it before that record is acknowledged.
3. The units of the image go to mm_alloc one at a time, each with its
   superblock, page, die and the image slot of its first beat. mm_alloc takes
   a program entry of kind image for each (leaving the map stream its reserved
   entries), places the unit ahead of every stream placement and issues it
   through the program queue like any unit. ``mm_alloc_image`` answers the
   slot beats of image programs in step with the other beats, from the DRAM
   frame of each slot. Image programs retire at the completion engine without a
   slot pass and count as no stream's programs in flight.
4. Once every unit has answered, ``mm_ckpt_image`` reads back the block-table
   entries of its checkpoint superblock that serve the own-table slots (see
   below), one DRAM beat each on client 6, and works out the physical block
   that holds each of those slots. The PPA of image slot 0 and those blocks go
   to root part 0.

The own-table slots of an image are the one or two block-table slots that hold
the entries of its own checkpoint superblock, image slot D + (sb x DIES x
PLANES x 8) / 4,096 and, when a superblock has 1,024 entries, the slot after
it. A rebuild has no block table when it reads the image, and an image unit
can lie on a spare. It therefore reads the own-table slots first, from the
blocks that the root names, and looks up every other image read in the entries
they bring (see `Image load`_). The only remaps of an open checkpoint
superblock come from failed image programs, and a failed image is written
again only after mm_fail has written the remap, so the entries read back after
the last unit are those that every unit of the image was programmed under.
Every page of one die and plane that the image uses therefore lies in one
physical block.

Each image slot carries the checkpoint number of its start record in its token,
so a slot of an earlier image at the same place reads as lost. The original
block of a failed erase keeps its pages, and the first image of each use of a
checkpoint superblock starts at unit 0. mm_alloc keeps one number for every
image program in flight, because the root, and with it the next image, waits
until every unit of an image has answered. ``mm_ckpt_chk`` asserts that no unit
of a new checkpoint is issued while a unit of the last one is in flight.
Checkpoint numbers start again at 0 after a reset, so an image written after a
reset and a format can carry the number of an older image in the same place.

The open and close records carry the checkpoint flag and stream 0. They belong
to the checkpoint's own records: they are accepted down to the last slot, they
are not held by the open limit of a running checkpoint, and they do not enter
the open set or the root list. A checkpoint superblock holds no token that a
rebuild scans, and part 0 of the root already names the image in it. Its close
counts toward ``CKPT_CLOSES`` like any close.

A checkpoint superblock stays open in mm_blk from its take until it is
released. It therefore never enters the closed buckets and is never picked as
a GC victim, in particular while it holds the live image or the one before it.
A closed checkpoint superblock is released once the next root is acknowledged,
because that root names an image in the open one. mm_blk then marks it as a
victim and offers it to mm_gc with no valid slot. mm_gc takes it on its data
lane ahead of any victim pick and erases it like an empty victim (erase fence,
``JR_SB_ERASE_START``, erase, ``JR_SB_ERASE``, erased report), which returns
it to the pool or retires it. Up to four released superblocks wait in
``mm_ckpt_image``.

Without program fails, checkpoints hold at most two superblocks, the open one
and a closed one that still holds the live image, and a closed one is erased
after the next root. Image fails that find no spare can close more within one
checkpoint, up to the four that ``mm_ckpt_image`` queues.

A program fail of an image unit goes through mm_fail like that of any stream.
mm_alloc reports the failed program with the position of the image for the
switch page, and does not hold a stream for it. ``mm_ckpt_image`` waits until
every unit of the image has answered and mm_fail has answered every failed
one, so that the remap is written before a later program reaches the die. It
then writes the whole image again from its first slot, at the next program
unit, or in a new checkpoint superblock when the units left cannot hold it or
mm_fail found no spare for the failed plane. The root names the copy that
completed. A fail in the last unit of a superblock has no switch page left and
is reported as outside the superblock, which leaves the plane without a spare.
An erase fail of a released checkpoint superblock is handled by the erase path
of mm_gc and mm_fail, as for a victim.

We chose to let these changes reach DRAM before the image is read, rather than
read through the on-chip copies. The copies hold the following changes that
may not yet be in DRAM:

- mm_gtd holds the entry writes of ``JR_MAP_LOST`` records and of relocation
  swaps in its write queue, each behind its acknowledge. A write-back is
  finished only after its entry write has been answered, so the write-back
  step itself leaves none behind.
- mm_blk holds the entry writes of an erase step, behind the acknowledge of
  ``JR_SB_ERASE``, and of a remap, behind the acknowledge of ``JR_REMAP``.
- Valid counts wait in the delta queues of mm_blk, but an image carries no
  valid count that a rebuild uses.

After the write-back step the image waits at a write fence. Every record
journaled before the start record is acknowledged before it, so the fence opens
at the acknowledge of the start record and closes once the following three
conditions have each been met. Each is latched on its own, so they need not
hold in the same cycle, and none rests on a count of cycles.

- One cycle after that acknowledge, mm_ckpt pulses ``ckpt_gtd_fence``. mm_gtd
  answers with a pulse on ``gtd_ckpt_fenced`` once every entry write of a
  record acknowledged to it before the fence has been answered. The
  acknowledged records still queued are the first record writes to leave the
  write queue, and the answers of one AXI id return in order. mm_gtd therefore
  keeps, for each id, the number of writes issued up to the last of those
  records or already out at the fence, and answers when every such number has
  counted down to zero. Writes issued later do not hold the answer back.
- mm_ckpt counts each ``JR_SB_ERASE`` of mm_gc from its acknowledge until
  mm_blk takes its erased report (``gc_blk_erased_valid`` and
  ``gc_blk_erased_ready``). mm_gc hands a report over only after the
  acknowledge, and its two lanes and report register hold at most three. The
  count must reach zero after the fence opens.
- In a cycle in which that count is zero, ``blk_ckpt_settled`` must be seen,
  that is the erase step of mm_blk idle and mm_fail holding no fail. The step
  takes one erased report or remap at a time and answers all its line writes
  before it goes idle, and a remap holds it from before its ``JR_REMAP`` is
  offered until its line write is answered. An idle step has therefore written
  every erase and remap whose record was acknowledged earlier.

The next checkpoint waits for the acknowledge of its own start record, which
also keeps an image from starting before its start record is in the journal
when the write-back step is short. The image then reads DRAM while the drive
runs, so it can also hold changes made after the start record, whose records
the replay applies again.

The third condition needs an idle erase step, which a remap occupies until its
record is acknowledged. A remap record that waits in the last 16 slots of the
journal (see `Journal room`_) therefore also stops the image, and with it the
root that would free the journal.

Second copy of the block table
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With B block-table slots, D directory slots and a superblock page of DIES x
PLANES x 4 slots, slot D + i of an image is written again at D + K + i, where
K is B rounded up to a whole number of superblock pages (4,096 at the default
geometry, 16 at ``top_gc``). The slots between the two copies are pads. Both
copies are read from the same DRAM frames and carry the image token of their
own index.

Nothing else in the drive holds the block table of the image. The remap bitmap
and the spare counts of mm_fail are loaded from it, the ``JR_REMAP`` records
before the start record have been dropped, and the factory table gives neither
the spares that a format handed out in table order nor anything of the grown
fails. A lost block-table slot therefore cannot be rebuilt from other sources,
and a block that served from a spare would be read from its own block, which
after an erase fail can still hold old pages with a good ECC. We keep two
copies for this reason rather than let the LPNs of such blocks read
uncorrectable, which at ``top_gc`` would cost the whole drive for one slot.

Because K is a whole number of superblock pages, the copy of each slot lies on
the die and plane of the first, a few pages later. For an own-table slot this
is the block that root part 0 names, since all pages of one die and plane of
an image lie in one block, so the root keeps its layout. A page that turns
unreadable costs one copy only. A die that fails loses both copies of its
slots, but then it loses its directory slots as well. At the default geometry
the copy adds 4,096 slots (256 program units) to each image. A rebuild reads a
copy only when its first copy is lost, so a clean load takes no longer.

Journal room
~~~~~~~~~~~~

The journal keeps a reserve of R records that holds everything one checkpoint
can cause while it runs, so a started checkpoint always finishes, and within
it a rebuild room of 256 records for a rebuild and the first checkpoint after
it (see `Rebuild room`_). With W the number of map-cache ways within
``CACHE_LIMIT`` (the ways field times the sets in use),

    R = W + 256 + 256

The checkpoint's own write-back takes up to W directory records, because every
dirty page sits in a way within the limit. ``DIRTY_WAYS`` does not cap this,
since hits keep dirtying ways while write-backs are held and uncorrectable
fills are installed dirty. The first 256 cover the rest:

.. list-table::
   :header-rows: 1
   :widths: 36 10 54

   * - Records
     - Bound
     - Reason
   * - ``JR_DIR_DELTA`` of write-backs already in flight
     - 64
     - write-back credits of mm_mshr
   * - ``JR_SB_OPEN``
     - 16
     - opens after a start wait for the root once 16 have been accepted
   * - ``JR_SB_CLOSE``
     - 32
     - only a superblock open at the start or opened since can close
   * - ``JR_SB_ERASE_START``, ``JR_SB_ERASE``
     - 32
     - an erase record of either kind waits for the root once 32 of them have
       been accepted since the start
   * - ``JR_SB_RETIRE``
     - 32
     - one at most per erase
   * - ``JR_REMAP``, ``JR_MAP_LOST``
     - 64
     - allowance for failed planes of programs and erases, whether they get a
       spare or the retired bit, and lost map pages
   * - ``JR_CKPT_START``, ``JR_CKPT_ROOT``, and ``JR_SB_OPEN`` and
       ``JR_SB_CLOSE`` of checkpoint superblocks
     - 16
     - one start record, up to eight root parts, and an open and a close for
       each of up to two changes of checkpoint superblock

The remaps that a rebuild needs to read an image on a spare travel in root
part 0 as the blocks of the own-table slots (see `Checkpoint superblocks`_),
so they add no record to the reserve.

At the default geometry W is 65,536 and R is 66,048 records (1,056,768 bytes),
which is why ``JOURNAL_SIZE`` resets to 2 MiB. The register rules that keep the
journal larger than the reserve are in ``interface.rst``.

An erase takes two records, so about 16 erases finish while one checkpoint
runs before GC waits for its root. We kept the bound of 32 for both kinds
together rather than add 32 records to R, which would move the register
clamps and every journal size derived from them.

The writer accepts records by class, so the reserve is used only by what a
checkpoint needs:

- ``JR_TRIM`` and ``JR_UNC`` are accepted only while the room is above R. A
  trim or mark that waits there starts a checkpoint.
- ``JR_DIR_DELTA``, ``JR_MAP_LOST`` and the superblock and remap records never
  wait at the reserve. They are accepted while the room is above 16 plus the
  rebuild room.
- The start and root records, and the open and close records of checkpoint
  superblocks, are accepted while the room is above the rebuild room.
- From the hand-over of a rebuild until the first root after it, the rebuild
  room is open to every record, and the two limits above become 16 and 0.

While the room is at or below R, mm_mshr starts only the write-backs that a way
owes the running checkpoint. An eviction or threshold write-back waits at its
source rather than inside mm_gtd, where it would hold back the answers that
the checkpoint needs (DR-19). mm_gc keeps one record register for each of its
record classes (erase, lost map page, data mark), so a mark that waits at the
reserve never holds back an erase record.

The bounds hold only if the checkpoint's own write-back fits into the opens
that the map stream is sure to get. The other streams stop offering opens from
the 10th on, so 4 x (min(W, MAP_PAGES) + 64) slots must fit in four map
superblocks.
At the default geometry they fill about half of one. More than 64 fails and
lost map pages within one checkpoint can use up the reserve. The superblock and
remap records then wait in the last 16 slots with the journal-full interrupt
raised. If the map stream is among them, or a waiting ``JR_REMAP`` holds the
erase step that the image fence needs idle, the checkpoint does not finish. We
take that as the end of the drive's life.

An earlier writer without these bounds deadlocked. With a journal of 128
records, trims stopped at a fixed reserve, but opens, closes and erases had no
limit while a checkpoint ran and filled the journal up to the slots kept for
the start and root. The map stream then could not journal the open of the
superblock its write-back needed, so the write-back that would have freed the
journal never programmed a page, and commands stopped completing.
``top_gc/journal_trim_storm`` hung at its CI seed on that writer and passes
with the rules above. A journal of 512 records did not hang at that seed, and
which of the rules alone would end it was not tested.

Rebuild room
~~~~~~~~~~~~

A cut can fall in a checkpoint that has used up its reserve. The records from
the tail to the head then stay in the journal through the rebuild and until
the first root after ``CTRL.enable``, and the rebuild and that first checkpoint
must both fit in the room the cut left. In normal operation only the records of
a rebuild and of its first checkpoint may use the last 256 slots above the 16
of the start and root records, so the room at a cut is at least 256 whenever
the running checkpoint kept within its own part of R. The 256 records hold:

.. list-table::
   :header-rows: 1
   :widths: 40 10 50

   * - Records
     - Bound
     - Reason
   * - ``JR_SB_OPEN``, ``JR_SB_CLOSE`` of the swaps
     - 64
     - one open and one close for each of at most 32 map superblocks (see
       `Room for the swaps`_)
   * - ``JR_SB_OPEN``, ``JR_SB_CLOSE``, ``JR_SB_ERASE_START``, ``JR_SB_ERASE``
       and ``JR_SB_RETIRE`` of the first checkpoint
     - 112
     - the open and erase limits and the closes and retires of the table
       above
   * - ``JR_REMAP``, ``JR_MAP_LOST``
     - 64
     - fails of the rebuild and of its first checkpoint together
   * - ``JR_CKPT_START``, ``JR_CKPT_ROOT`` and the checkpoint superblock
       records of the first checkpoint
     - 16
     - as in the table above

The first checkpoint needs no ``JR_DIR_DELTA``, because it owes no write-back:

- The rebuild ends with a write-back request to mm_mshr, after the swaps, so
  every map page is clean at rebuild done. These write-backs take no slot, like
  every write-back of a rebuild.
- mm_ckpt raises ``ckpt_enable_hold`` at the hand-over. While it is high,
  mm_top holds the command port and mm_gc picks no victim, so no update
  dirties a page before the visits of the first checkpoint. It falls once that
  checkpoint has finished its write-back step, or in the first cycle after
  ``CTRL.enable`` in which no checkpoint starts. In that case the fill is below
  ``JOURNAL_HIGH``, and the next checkpoint starts with its whole reserve.
- While the room is below R, mm_mshr starts only the write-backs that the
  running checkpoint owes, and after its write-back step no visit is left to
  pick a dirty way.

The write-back step of that checkpoint then only visits the sets, about four
cycles per set (16,384 at the default geometry), which is how long the command
port stays closed after ``CTRL.enable``. While the rebuild room is open to every
record, ``mm_top_chk`` asserts that no record other than a trim or mark waits
for room.

Journal unit structure
----------------------

mm_ckpt holds the journal writer and the checkpoint sequence. The record layout,
the head and tail rule and the room rules are in ``interface.rst`` under
"Journal". Seven producers and the checkpoint sequence itself hand it
``journal_event_t`` events, each with its own valid, ready and acknowledge.

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Producer
     - Port prefix
     - Kinds
   * - mm_cmd
     - ``cmd_ckpt_event``
     - ``JR_TRIM`` with the version the map applied
   * - mm_mshr
     - ``mshr_ckpt_event``
     - ``JR_UNC`` for an uncorrectable map-page fill
   * - mm_gc
     - ``gc_ckpt_event``
     - ``JR_SB_ERASE_START`` before the first erase descriptor, and
       ``JR_SB_ERASE`` with the erase count after the erase
   * - mm_gc
     - ``gc_ckpt_mark``
     - ``JR_UNC`` for the DR-07 swap
   * - mm_alloc
     - ``alloc_ckpt_event``
     - ``JR_SB_OPEN``, ``JR_SB_CLOSE``
   * - mm_gtd
     - ``gtd_ckpt_event``
     - ``JR_DIR_DELTA`` for each write-back, ``JR_MAP_LOST`` for a lost swap
       that won, each before its entry write
   * - mm_fail
     - ``fail_ckpt_event``
     - ``JR_REMAP`` with the whole resulting entry, ``JR_SB_RETIRE``

mm_blk sends no record. Every block-table change other than a valid count
travels in the event record that causes it, and valid counts are never
journaled. ``JR_BLK_DELTA`` (kind 9) is kept as a reserved code and never
written. The version counter of mm_xlt is available to the start record on
``xlt_ckpt_version``.

Every retire passes through mm_fail, which writes its record, so mm_blk sends
no retire record of its own.

The writer works as follows.

- A round-robin arbiter takes at most one record per cycle. The accepted record
  gets the next sequence number and slot and is registered for one cycle.
- An even slot waits one cycle for the odd slot of its beat. Two records go out
  as one beat with all strobes set, and a lone record goes out with the strobes
  of its own half. Each beat is a single-beat write with AXI id 0 on DRAM
  client 6, and at most 16 beats are in flight.
- Write responses of one id return in order, so the records of each answered
  beat are acknowledged in journal order, one per cycle, on the acknowledge
  output of their producer. A producer that needs the record before it
  completes its own work waits for that pulse, and it pairs acknowledges with
  its events in order.
- The fill counts records from the tail to the newest record accepted, and
  each record class is accepted down to its own limit (`Journal room`_).
- A format writes zeros over the whole journal once earlier records have been
  answered and acknowledged, and records are accepted again after the last zero
  beat is answered.

The checkpoint sequence runs one checkpoint at a time, and a trigger that
holds while one runs starts the next one after its root.

1. The start record is written with the cause, the checkpoint number and the
   version counter of mm_xlt. Its sequence number becomes the tail once the
   root is acknowledged.
2. ``ckpt_mshr_writeback`` pulses, and mm_mshr writes back every page dirty at
   that moment. It pulses ``mshr_ckpt_writeback_done`` when they are all
   written and their ``JR_DIR_DELTA`` records acknowledged and their directory
   entries updated.
3. The image is written (see `Checkpoint superblocks`_).
4. The root parts are written, the image part first and then five superblocks
   in each part.

mm_ckpt keeps the open superblocks itself, from the open, close and retire
records it accepts, leaving out those of checkpoint superblocks. It holds up to 16, and up to 16 more that open while a
checkpoint runs. The start record copies the open set into the root list, and
each open accepted after the start is appended. An open record is held back
while either list could be full, and a root part is held back for one cycle
while an open record sits in the accepted stage, so an open that precedes the
root in the journal is always listed in it. mm_ckpt also counts the erase and
erase-start records accepted since the start and holds back a record of either
kind once 32 have been accepted, until the root is acknowledged.

An open held back in the writer would stall every record of mm_alloc behind
it, the map stream's open included, and the write-back that the checkpoint
waits for needs the map stream. We therefore hold the opens of the other
streams at their source. Once 10 opens have been taken since the start record
(``EXTRA_SBS`` less ``MAP_OPENS`` of 4, less a margin of two for an open taken
in that cycle and one already offered), mm_ckpt raises
``ckpt_alloc_open_hold``, and mm_alloc offers no new open of a host, cold or
GC stream until the root is acknowledged. Map-stream opens wait in a queue of
their own in mm_alloc and pass the held ones, so the map stream has at least
4 opens left in every checkpoint. The writer still refuses any open past the
16th. The counted holds are lifted while format busy is set (see `Reset and
initialization`_).

A flush does not go through the checkpoint sequence. mm_cmd raises
``cmd_ckpt_flush_valid`` once the writes and trims before the flush have
completed, mm_ckpt notes the
sequence number of the newest record accepted up to that cycle, and it pulses
``ckpt_cmd_flush_done`` once that record has been acknowledged (at once when
every accepted record is). A record that a producer other than mm_cmd is
offering in that cycle may belong to the flushed commands, so mm_ckpt
(``mm_ckpt_flush``) also waits for it to be accepted and moves the target past
it. mm_cmd needs no such wait, because a trim page finishes only at the
acknowledge of its record. mm_ckpt takes one flush at a time, and mm_cmd
queues the others, so flushes are answered in the order they are taken.

Producers at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~

A producer that must not go on before its record is safe waits for the
acknowledge. The producers behave as follows once connected to mm_ckpt.

- mm_cmd queues a ``JR_TRIM`` record for each trim page when the map result
  returns, with the LPN and the version the map applied. The page counts as
  finished only at the acknowledge of its record, so a trim command completes
  after all its records are in the journal.
- mm_mshr queues a ``JR_UNC`` record with the map flag set for each map-page
  read that returns uncorrectable, with the last version stamped at that
  point. The uncorrectable fill of the slot starts only at the acknowledge, so
  no request sees the marked entries before the mark is safe, and every write
  of the page that follows the mark carries a higher version.
- mm_gtd sends a ``JR_DIR_DELTA`` for each write-back once the new location is
  known and writes the directory entry only after its acknowledge. A
  relocation swap of mm_gc writes no record.
- mm_alloc sends ``JR_SB_OPEN`` when mm_blk grants a superblock and
  ``JR_SB_CLOSE`` when a stream closes one, both with the stream. A stream
  starts to fill its superblock only after the acknowledge of the open record,
  so no program reaches a superblock whose open is not in the journal. The
  close reaches mm_blk only after the acknowledge of its record, so a
  superblock becomes a GC candidate only once its close is safe. The map
  stream also asks mm_blk for its next superblock only after that close has
  reached mm_blk. mm_gc counts the closed map superblocks at the moment the
  map stream opens its reserve, and a take sent ahead of the close would leave
  the superblock just closed out of that count. The opening would then pass
  without a map victim whenever the count fell short of ``MAP_VICTIM_MIN``,
  and from then on each map victim would be the superblock closed one round
  earlier, which by then often holds no live page.
- mm_fail sends its remap and retire records. A remap record carries the entry
  that mm_blk has worked out and not yet written, and mm_blk writes it only
  after the acknowledge. A retired superblock leaves the erase step only after
  the acknowledge of its retire record.
- ``mm_ckpt_writeback`` turns the ``ckpt_mshr_writeback`` pulse into the
  ``ckpt_mshr_flush_valid`` request of mm_mshr, held until
  ``ckpt_mshr_flush_ready``, and returns ``mshr_ckpt_flush_done_valid``
  one cycle later as ``mshr_ckpt_writeback_done``.
- mm_gtd sends ``JR_DIR_DELTA`` and ``JR_MAP_LOST`` and holds each entry
  write until its acknowledge. Neither mm_gtd nor mm_blk tracks changed
  entries, and the checkpoint has no delta step.
- mm_gc sends ``JR_SB_ERASE_START`` for each victim before its first erase
  descriptor and ``JR_SB_ERASE`` for each erased victim before its erased
  report on ``gc_ckpt_event``, and ``JR_UNC`` for the DR-07 mark of a data
  slot on ``gc_ckpt_mark``, and waits for each acknowledge.

Every producer is connected to mm_ckpt in ``mm_top``, with the write-back
bridge and the flush. While only the reserve is left, mm_ckpt raises
``ckpt_mshr_reserve``, and mm_mshr passes it on to the tag compare of mm_xlt as
``mshr_xlt_sweep_only``. Write-backs are then started only by the visits of the
running write-back on request, and the threshold and a parked miss start none.

A visit starts a write-back of any dirty way of its set, not only of a way
that the checkpoint is owed, because the tag compare does not see the owed
bits of mm_mshr. Such a write-back still counts in the reserve, since every
way is counted there once, but a way dirtied again after its visit can be
written back a second time in the same checkpoint.

Rebuild
-------

1. The latest complete root is read, and the image it names is loaded into the
   directory and the block table in DRAM.
2. The journal is replayed from the start record of that checkpoint, each
   record setting the values it carries.
3. The tokens of all programmed pages of each superblock listed in the root,
   and of each superblock whose open record follows the root in the journal,
   are read into a rebuild region in DRAM.
4. The map-page tokens among them are applied to the directory first (DR-13).
   For each map page the copy with the highest stamp wins, and the copy the
   directory names wins a tie.
5. The version counter is set one above the highest of the start record's
   value, every replayed version and every token and stamp scanned (DR-22).
6. The valid counts of every superblock and block are recomputed from the map
   that steps 1 to 4 left (DR-14). Each entry that holds a PPA counts one slot
   of its block, unless the token rule takes its slot as a slot of another LPN
   in a superblock erased in the replay (see `Recount`_), and each directory
   entry counts four. The counts of one
   window of blocks are kept on chip, so the map is read once per window (see
   `Recount`_).
7. Each data token is checked against the map by the token rule below. A
   token that wins is applied as a compare-and-swap, which moves the valid
   counts from the old slot to the new one like any other, so the counts stay
   those of the rebuilt map.
8. The front end replays the trims and ring slots it kept, in order (see
   `Trims and the write buffer`_).

Every map page that a miss loads is checked against its token. A page whose
token is not a map token of that map page number is handled as an uncorrectable
map page, so a stale directory entry can never install host data or an erased
page as map entries.

A token (LPN, version) found at slot P of the scanned set is applied, so that the
entry points at P, in three cases:

- The entry is unmapped, the token is newer than the stamp of the map-page copy
  that the replay names for its page, and the journal holds no trim record of
  that LPN newer than the token.
- The entry points to a slot outside the scanned set, and the token is newer
  than that stamp. The slot is not read.
- The entry points to a slot of a different LPN or a lower version, judged by
  the token read from that slot inside or outside the scanned set.

An entry whose slot reads erased, or lies in a superblock that the replay saw
erased after the start record and not opened again, counts as pointing to a
slot of a different LPN (DR-20). Without this, a slot that GC relocated after
the last checkpoint, and whose victim was then erased, would be lost: the
stale map page still names the old slot, and the relocated token carries the
same version. A data
superblock whose last replayed record is ``JR_SB_ERASE_START`` counts as
erased in the same way, whatever its slots read, because a cut during the erase
leaves them erased, unreadable or still programmed (RB-11). GC moved every live
slot before that record, so the relocated copy, a newer write or a trim of
each LPN lies in the scanned set or the replay.

A superblock that the replay saw erased and then opened again also holds the
slots of its new fill, which only their tokens can tell from the old ones. An
entry that names a slot of such a superblock is therefore judged by the token
of that slot when it can be read. When the slot reads uncorrectable, the rule
depends on the last record of the superblock in the replay.

- After a stream open, the slot counts as pointing to a slot of a different
  LPN (RB-25). The cut stops only programs of an open superblock, and a
  map-page copy can name a slot whose program the cut stopped only from the
  fill before the erase, because such a program never had its
  compare-and-swap.
- After a close, every program of the new fill had finished, because a
  superblock is closed only once every slot allocated into it has had its
  compare-and-swap. The slot is then judged as any other unreadable slot
  below (RB-27). A newer write of the LPN still wins, and an older one or a
  kept trim no longer does, so the LPN reads uncorrectable.

Any other entry whose slot is uncorrectable is kept, unless the token is newer
than the stamp of the copy that the map-page step chose, because every write
that copy names is at or below its stamp.

A superblock outside the scanned set closed before the start record of the
root, so every write it holds was stamped before that record. Such a write
reached the copy that the replay names, because a page dirty at the start is
written back by the checkpoint with a replayed ``JR_DIR_DELTA``, or the replay
marks the page lost and it takes the start-record stamp (see below). Its
version is therefore at or below the stamp, and a token or trim above the stamp
is the newer change whatever the slot reads. This keeps an unreadable slot
outside the scan from holding off a newer write or trim.

We judge against the copy that the replay names, not the newest copy, because
a copy written without a directory record can hold only part of what the swaps
of an earlier rebuild applied. Every trim newer than the replayed copy is still
in the journal, so a lower stamp only lets in tokens that the trims then remove
again. A page that the replay leaves unmapped takes stamp 0. A lost page, and a
copy that cannot be read as a copy of its page, take the last version stamped
before the start record of the root, because the image and the replay hold
every write stamped before that record.

An entry that holds the uncorrectable value is handled as unmapped, with
uncorrectable marks taking the part of trim records. An entry that holds a
write-buffer index lets every token of its LPN in. A copy can hold the index
of a write at or below its stamp whose slot was programmed and freed after the
copy was taken, and a slot that was not freed is replayed by the front end
after the rebuild.

Rebuild unit structure
----------------------

The rebuild is its own unit, mm_rebuild. It runs while no command, GC or
checkpoint runs, so it borrows paths that already exist instead of adding its
own.

- Every DRAM read of the rebuild uses DRAM client 6, the client of mm_ckpt,
  which reads only the own-table entries of an image while a checkpoint runs.
  Client 6 has a read budget of 16, which the steps share.
- The DRAM writes of steps 1 to 4 also use client 6, because mm_ckpt writes
  nothing until the journal head is handed over. After the hand-over the
  recount writes through the write channel of the GC client (client 5), which
  mm_gc leaves idle while ``CTRL.enable`` is clear.
- Image and token reads go out on the GC read path of mm_sched
  (``gc_sched_read``) as one-slot reads. The token comes back in the flash
  status. mm_gc asks for no victim while ``CTRL.enable`` is clear, so the path
  is free.
- The token rule and the trims are applied through the translation pipeline
  with the lookup contexts that mm_gc uses (requester ``REQ_GC``). A token is
  applied as an ``XOP_CAS`` from the entry it was judged against to its slot.
  A lost swap means another token of the LPN got there first, so the token is
  judged again against the new entry.

.. list-table::
   :header-rows: 1
   :widths: 34 8 18 40

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``cfg``
     - in
     - ``cfg_t``
     - region bases and journal size
   * - ``rebuild_base``
     - in
     - 40
     - rebuild region base (``REBUILD_BASE``)
   * - ``csr_rebuild_start``
     - in
     - pulse
     - ``REBUILD.start`` written with 1
   * - ``rebuild_csr_busy``, ``rebuild_csr_done``
     - out
     - 1, 1
     - ``STATUS`` bits 4 and 5
   * - ``rebuild_csr_result``
     - out
     - ``rebuild_result_t``
     - ``REBUILD_RESULT``
   * - ``rebuild_dram_ar_*``, ``dram_rebuild_r_*``
     - out, in
     - ``dram_a_t``, ``dram_r_t``
     - journal and rebuild-region reads, client 6
   * - ``rebuild_dram_aw_*``, ``rebuild_dram_w_*``, ``dram_rebuild_b_*``
     - out, in
     - ``dram_a_t``, ``dram_w_t``, ``dram_b_t``
     - directory, block-table and rebuild-region writes, client 6
   * - ``rebuild_sched_read_*``, ``sched_rebuild_read_done_*``
     - out, in
     - ``flash_read_t``, ``flash_read_done_t``
     - token reads, shared with ``gc_sched_read``
   * - ``rebuild_xlt_req_*``, ``xlt_rebuild_rsp_*``
     - out, in
     - ``xlt_req_t``, ``xlt_rsp_t``
     - lookups and swaps, shared with ``gc_xlt_req``
   * - ``rebuild_gtd_format``, ``gtd_rebuild_format_done``
     - out, in
     - pulse, pulse
     - directory format when no root exists
   * - ``rebuild_blk_format``, ``blk_rebuild_format_done``
     - out, in
     - pulse, pulse
     - block-table format when no root exists
   * - ``rebuild_busy``
     - out
     - 1
     - selects the shared paths and holds the command port
   * - ``rebuild_ckpt_lent``
     - out
     - 1
     - the write channel of client 6 serves the rebuild, from the start to the
       hand-over
   * - ``rebuild_mshr_hold``
     - out
     - 1
     - no write-back may start, from the start until mm_blk has loaded
   * - ``blk_rebuild_sb_read_valid``, ``blk_rebuild_sb_read``,
       ``rebuild_blk_sb_state``, ``rebuild_blk_sb_erased``
     - in, in, out, out
     - 1, ``sb_t``, ``rebuild_sb_t``, 1
     - state of a superblock after the replay, with its scan mark, its
       checkpoint flag and its image mark, and the probe mark, one cycle
       after the read, for the load of mm_blk's superblock table
   * - ``rebuild_blk_load``, ``blk_rebuild_load_done``
     - out, in
     - pulse, pulse
     - mm_blk loads its tables from the rebuilt block table, after the recount
   * - ``rebuild_ckpt_head_set``, ``rebuild_ckpt_head``
     - out
     - pulse, ``rebuild_head_t``
     - slot and sequence number of the next record, the tail, the next
       checkpoint number and the superblock of the root's image, from which
       mm_ckpt resumes the journal
   * - ``rebuild_xlt_version_set``, ``rebuild_xlt_version``
     - out
     - pulse, ``version_t``
     - next version that mm_xlt hands out (DR-22)
   * - ``rebuild_xlt_wb_versions``
     - out
     - 1
     - each write-back takes a version of its own, from the start until done
   * - ``rebuild_sched_table``
     - out
     - 1
     - block lookups read the block table in DRAM, from the start of the
       replay until mm_blk has loaded

mm_rebuild takes the geometry parameters of mm_top (``CHANNELS``, ``WAYS``,
``PLANES``, ``PAGES_PER_BLOCK``, ``SUPERBLOCKS`` and ``LOGICAL_PAGES``). The
three pulses toward mm_blk, mm_ckpt and mm_xlt come once per rebuild. The head
and version pulses come together at the hand-over after the map-page step, and
the load after the recount. Their values are held until the next start. A
rebuild that ends on an inconsistent journal sends no pulse.

The unit contains the sequence itself, the muxing of its shared ports by step
(``mm_rebuild_ports``), the journal side (``mm_rebuild_journal``), the image
load (``mm_rebuild_image``), the replay applier (``mm_rebuild_apply``), the
token scan (``mm_rebuild_scan``), the map-page step (``mm_rebuild_maps``), the
directory copy (``mm_rebuild_copy``), the recount (``mm_rebuild_count``), the
probe of the superblocks that nothing names (``mm_rebuild_probe``) and the
token and trim swaps (``mm_rebuild_swap``, which holds the token rule
``mm_rebuild_token``). The steps run in this order.

1. The journal side reads the journal and finds the head and the latest
   complete root (see below). It replays the records from the start record of
   that checkpoint to the head as a stream of events in journal order, and it
   sends the list of superblocks to scan.
2. The image named by the root is loaded before the first event is applied,
   and the replay applier writes the directory, block-table, remap and erase events of
   the replay into DRAM. The trims, uncorrectable marks and lost map pages of
   the replay are kept in a trim list in the rebuild region, and the open,
   close, erase and retire events give the state of every superblock (see
   `Replay applier`_).
3. Every slot of each listed superblock is read, and its token is written into
   the rebuild region in PPA order, the superblocks in ascending number. A
   superblock that appears twice in the list is read once.
4. The directory that the replay left is copied into the rebuild region (see
   `Directory copy`_).
5. The map-page tokens are applied to the directory, the highest stamp winning
   (DR-13). A token whose page number lies past the directory is dropped.
6. At the hand-over ``rebuild_ckpt_head_set`` and ``rebuild_xlt_version_set``
   are pulsed together, and the write channel of client 6 goes back to
   mm_ckpt. The journal writer then goes on after the head, and every stamp
   that mm_xlt hands out from here lies above the versions the rebuild saw
   (DR-22).
7. The valid counts are recomputed from the map that steps 1 to 4 left (DR-14)
   and written into the block table, and mm_blk loads its superblock table
   from it. Write-backs are held until the load is done, so no map program
   asks mm_blk for a superblock before its pool is loaded. The only directory
   change in that time is the lost-page marker of a map fill that reads
   uncorrectable (see `Lost map pages during the recount`_), and the recount
   reads the directory after its lookups. Once the recount has read the
   superblock states, the probe reads the first page of every block of the
   superblocks that neither the replay nor the scan names (see `Load of
   mm_blk`_).
8. The data tokens are judged by the token rule (R2-1) and applied as swaps.
   A token whose LPN lies past the map is dropped without a lookup.
   The rule takes the stamp of the map-page copy that the directory copy
   names, and the token of the slot the entry points to from the rebuild
   region. When that slot lies outside the scanned set, a token newer than the
   stamp wins without a read, and any other token is judged by a flash read of
   the slot.
9. The kept trims, marks and lost map pages that are newer than the stamp of
   their map-page copy are applied in journal order. Each is a swap that wins
   when the entry holds no PPA, points to a slot outside the scanned set, or
   points to a slot whose token is older than the trim. This
   has the same effect as the trim condition of the token rule, because a
   token never overrides a trim that is applied after it, so step 8 can leave
   the trim input of the rule unused. A trim or mark whose entry already
   holds its value is dropped, so that it dirties no map page. The marks of
   the map fills that read uncorrectable during this rebuild follow, read
   back from the journal slots after the head.
10. ``STATUS.rebuild_done`` is set. Software then sets ``CTRL.enable`` and the
    front end replays its kept trims and ring slots (R2-6) as ordinary
    commands.

During steps 8 and 9 the block runs as it does for host traffic, except that
GC and checkpoints stay off because ``CTRL.enable`` is clear. Each swap dirties
its map page, and mm_mshr writes a dirty page back when a miss finds no clean
way in its set. mm_alloc and mm_blk journal the opens and closes of the map
stream, and mm_ckpt takes the ``JR_DIR_DELTA`` of each write-back without a
slot (see `Journal`_). No checkpoint can free the journal before
``CTRL.enable`` is set, so a rebuild that started with the journal at its
reserve would otherwise stop at the first write-back or uncorrectable map
fill. For the same reason mm_ckpt does not raise its reserve toward mm_mshr
while ``rebuild_busy`` is high. mm_top hands mm_xlt a ``DIRTY_WAYS`` of 31
while ``rebuild_busy`` is high, above the ways of any set, and the threshold
starts no write-back. The swaps run in passes that bound their write-backs, and
with them the map superblocks and the open and close records they need (see
`Room for the swaps`_). mm_blk
moves the valid counts for every swap and every write-back through its usual
deltas. The counts it loaded in step 7 left out exactly the entries whose slot
the token rule takes as a slot of another LPN in a superblock erased in the
replay, and a swap that replaces such an entry sends no decrement for it (see
`Recount`_). The counts therefore stay those of the map without the stale
entries, no count passes the slot count of its block, and none falls below
zero.

We recount before the swaps rather than after them. A recount after the swaps
would need every dirty page written back first, so that no write-back changes
the map under it, and a second load of the counts into an mm_blk that already
serves map programs and holds an open map superblock. The order above needs
neither, and mm_blk loads once, as after a rebuild without swaps.

``rebuild_busy`` is high from the start pulse until done. ``STATUS.ready``, and
with it the command port, stays low while it is high, in the same way as during
a format. Software starts a rebuild with ``REBUILD.start`` while
``CTRL.enable`` is clear, after the region bases and the factory bad blocks are
written, and polls ``STATUS`` for bit 5 (see ``interface.rst``). A start while
``CTRL.enable`` is set or a format runs is ignored.

When the journal holds no complete root, the drive was formatted and no
checkpoint finished since. The rebuild then starts from an empty map. It runs
the directory and block-table formats of mm_gtd and mm_blk (without the
journal clear of a format, which would erase the records it needs), replays the
journal from its first record, and scans every superblock opened in it. A
journal with no acknowledged record gives an empty map and nothing to scan.

The sequence in ``mm_rebuild`` starts the journal side and the clear of the
applier's RAMs together. The journal side tells, before its first event,
whether the replay starts from a root and which image that root names. The
applier takes no event until its RAMs are clear and either the image is loaded
or, for a replay without a root or from a root that names no image (part 0 of
0x7FFF_FFFF), ``rebuild_gtd_format`` and ``rebuild_blk_format`` have both been
answered. A journal with no acknowledged record runs the two formats, an empty
scan and the hand-over, and an inconsistent journal ends the rebuild after the
journal side with no other step. The replay ends when the journal side is done
and the applier has every write response.

The token scan, the directory copy and the map-page step follow the replay.
The hand-over takes one cycle, and the recount starts in the next. Once the
recount has every write response ``rebuild_blk_load`` is pulsed, and
``blk_rebuild_load_done`` starts the swaps. Done is set when the swap step is
no longer busy. Each step after the hand-over is started by a one-cycle pulse.
The swap step reads the superblock states through the applier's read port and
takes the applier's trim count as the length of the trim list. A start while
``CTRL.enable`` is set or a rebuild runs is ignored. mm_csr ignores a start
during a format, because the unit does not see the format.

Each step owns the GC read path, the lookup port and the DRAM read address
and write channels alone, and has every answer before the next step starts,
so no read context is shared between them. Responses are routed by id, and
every step has ids of its own. The probe is the exception, since it runs
during the recount and shares the read address channel with it. An address
offered and not yet taken keeps the channel, and the recount wins a tie.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Step
     - DRAM read id
     - DRAM write id
   * - Journal side
     - 0
     - none
   * - Image load
     - none
     - 5
   * - Replay applier
     - 64
     - 0
   * - Token scan
     - none
     - 1
   * - Map-page step
     - 65
     - 2
   * - Directory copy
     - 69
     - 4
   * - Recount
     - 68
     - 3, on client 5
   * - Probe, during the recount
     - 70
     - none
   * - Swaps (trim and token stream, slot facts)
     - 66, 67
     - none

Rebuild in mm_top
~~~~~~~~~~~~~~~~~

mm_top steers the lent paths as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Path
     - Lent while
     - Owner otherwise
   * - DRAM client 6, read address and data
     - ``rebuild_busy``
     - mm_ckpt (own-table entries of an image)
   * - DRAM client 6, write address, data and response
     - ``rebuild_ckpt_lent``
     - mm_ckpt
   * - DRAM client 5, write address, data and response
     - ``rebuild_busy`` and not ``rebuild_ckpt_lent``
     - mm_gc
   * - GC read path to mm_sched, requests and answers
     - ``rebuild_busy``
     - mm_gc
   * - GC lookup path to mm_xlt, requests and answers
     - ``rebuild_busy``
     - mm_gc

Steering the answers by the same signal as the requests is safe because the
rebuild holds every answer it waits for before the signal falls, and the
owners of the paths ask for nothing while it is high. mm_gc picks no victim
while ``CTRL.enable`` is clear, and before the hand-over mm_ckpt accepts no
record because no producer runs. The top checker asserts both, together with
a closed command port.

The write-back request at the end of the rebuild (``rebuild_mshr_writeback``)
is ORed into the request of mm_ckpt toward ``mm_ckpt_writeback``, and its done
pulse goes to both. No checkpoint runs during a rebuild, so the two never meet.

mm_top raises the ``DIRTY_WAYS`` of mm_xlt to 31 while the rebuild is busy
(see the order above), and it ORs ``rebuild_mshr_hold`` into the reserve input
of mm_mshr (``ckpt_mshr_reserve``). With no write-back on request running,
that starts no write-back at all. A miss that finds no clean way then waits
like a miss at the journal reserve, until a way of its set is unpinned. Every
page is installed clean until the load, so such a wait always ends.

While ``rebuild_busy`` is high, mm_top also gives the lost-page port of mm_gtd
(``gc_gtd_lost``, answered on ``gtd_gc_done``) to mm_mshr, and it drops the
valid-count change that mm_gtd sends for a swap made before the load of
mm_blk. The top checker asserts that mm_gc asks for no swap while the rebuild
runs.

Lost map pages during the recount
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An uncorrectable map fill is normally installed dirty, so that its write-back
replaces the copy that cannot be read. Before the load of mm_blk no write-back
can start, and a set whose ways all held such pages would stop every later
miss of the recount in that set. While ``rebuild_mshr_hold`` is high, mm_mshr
therefore handles the fill as follows:

1. The ``JR_UNC`` of the page is offered and acknowledged as usual.
2. mm_mshr swaps the directory entry from the PPA it read to the lost-page
   marker through the lost-page port of mm_gtd, one swap at a time. mm_gtd
   writes the ``JR_MAP_LOST`` (without a slot) and answers once the DRAM has
   acknowledged the entry.
3. The page is filled with the uncorrectable value in every entry and
   installed clean.

A later miss of the page finds the marker and fills it uncorrectable without a
flash read, clean while the hold lasts and dirty after it. Nothing else
changes the directory during the hold, so the swap always finds the PPA it
expects, which the top checker asserts. The recount looks up every LPN before
it reads the directory, and a lookup of the page is answered only after the
swap, so the recount counts neither the entries nor the lost copy. For that
reason the valid-count change of the swap is dropped. The mm_mshr checker
asserts that no swap is pending once the hold falls.

Client 6 has a read budget of 16. It lies outside the total of 128 that the
other budgets share, because the other clients read little during a rebuild.
The port still takes at most 128 reads, so during the swaps the reads of the
rebuild can only delay the fills and write-backs of the other clients.

mm_gtd and mm_blk run the same format for ``rebuild_gtd_format`` and
``rebuild_blk_format`` as for the register, and answer each requester with a
done pulse of its own. The journal clear of mm_ckpt follows the register
request only.

The pulses of the hand-over and the load are taken as follows.

- ``rebuild_ckpt_head_set`` loads the head sequence number, the head slot and
  the tail of the journal writer in mm_ckpt, and the fill becomes their
  distance. The next start record takes the number of the newest replayed
  start record plus one, or 0 when none was replayed. The superblock of the
  root's image goes into the release queue of ``mm_ckpt_image`` (see `Load of
  mm_blk`_). Before it takes its first record, the writer clears the slots
  after the head as described in `Journal side`_.
- ``rebuild_xlt_version_set`` loads the version counter of mm_xlt so that the
  next stamp it hands out is ``rebuild_xlt_version``.
- ``rebuild_blk_load`` starts the load of mm_blk described below, which
  answers with ``blk_rebuild_load_done``. The top checker fails a test in
  which a load is asked for while one runs, or a done comes without a request.

Load of mm_blk
~~~~~~~~~~~~~~

``mm_blk_load`` sets each superblock from its replayed state, the scan list,
the image that the root names, the rebuilt directory and the entries of the
rebuilt block table. The
state of every superblock after a rebuild comes from the first row of the
table below that applies to it.

.. list-table::
   :header-rows: 1
   :widths: 36 22 42

   * - Superblock
     - State in mm_blk
     - Source
   * - Holds the image that the root names
     - checkpoint image, held open
     - root part 0
   * - Erased last in the replay, no entry retired
     - free
     - ``JR_SB_ERASE``
   * - Erased last in the replay, some entry retired
     - retired
     - ``JR_SB_ERASE`` and bit 36 of the entries
   * - Retired in the replay
     - retired
     - ``JR_SB_RETIRE``
   * - Erase started last in the replay
     - closed, stream of the record
     - ``JR_SB_ERASE_START``
   * - Opened or closed last in the replay, stream superblock
     - closed, stream of the record
     - ``JR_SB_OPEN``, ``JR_SB_CLOSE``
   * - Opened or closed last in the replay, checkpoint superblock
     - closed, hot stream
     - the checkpoint flag of the record
   * - Not in the replay, off the scan list, no valid slot, some entry retired
     - retired
     - bit 36 and the valid counts of the entries
   * - Not in the replay, off the scan list, no valid slot, page 0 of every
       block reads erased
     - free
     - the probe and the valid counts of the entries
   * - Not in the replay, otherwise
     - closed, map stream when a directory entry names one of its slots, hot
       stream otherwise
     - the directory, the scan list and the valid counts of the entries

A superblock that the replay does not name was last changed before the start
record, and neither the image nor the journal tells a free superblock from one
that holds pages whose slots are all dead, or from a checkpoint superblock
waiting for its erase. The flash tells them apart, because every superblock
that holds a page has page 0 of one of its blocks programmed, since units are
placed from page 0 up and images too. While the recount runs,
``mm_rebuild_probe`` therefore walks the superblocks that the replay does not
name and the scan did not read. It first reads the block-table lines of such a
superblock from DRAM (read id 70, up to four lines in flight) and passes over a
superblock with the retired bit in any entry, because the load takes it as
retired or closed whatever its pages hold, and a block whose fail found no
spare must not be read again. Otherwise it reads slot 0 of page 0 of every
block, one read per block, through the block lookup of mm_sched. A superblock
whose reads all answer erased (status 4) is marked, and the load takes it as
free when its entries also count no valid slot. A superblock whose erase the
cut stopped between two dies still has a programmed block, so it is not
marked. The probe relies on a block whose own erase the cut stopped reading
uncorrectable rather than erased at page 0, as a page whose program the cut
stopped does.
Every other such superblock is loaded as closed, and GC takes it as an empty
victim (no summary read, ``JR_SB_ERASE_START``, erase, ``JR_SB_ERASE``) before
it is used again. The pool after a rebuild therefore holds every superblock that was free at the cut,
and the write-backs of the swaps take their map superblocks from it before GC
runs (see `Room for the swaps`_). A superblock
open at the cut lost its write point, and a program in flight at the cut left
its unit unreadable, so it is loaded as closed too and GC later moves its live
pages and erases it. Its summary was most likely never programmed, so the load
sets its summary mark, and GC rebuilds the summary from tokens without reading
it (see `Lost summaries`_). The close record follows the last swap and not the
summary program (DR-16), so a cut between the two also leaves a superblock with
a good summary marked, and GC then reads its tokens all the same. A superblock counts as open at the cut when its last
replayed record is a stream open, or when it is on the scan list with no
record in the replay. A checkpoint superblock holds no valid slot, so it is also
erased as an empty victim. A superblock with the retired bit and no valid slot
that the replay does not name is already retired, or is due to be retired at
its next erase, so it stays out of the pool at once.

A superblock whose last replayed record is ``JR_SB_ERASE_START`` was cut
during its erase, or its erase record was not acknowledged. It is loaded as
closed with the stream of the record and is never probed, because page 0 of a
block whose erase the cut stopped may read erased. The recount can still find
entries that stale map-page copies hold into it, and the token swaps move
each of them to the scanned copy (see `Rebuild`_), so its count reaches zero
and GC erases it again as an empty victim.

The stream of a superblock that the replay does not name is not kept anywhere.
It matters for a map superblock, whose pages only the map lane of GC can move,
so the load marks every superblock that holds a map-page copy named by the
rebuilt directory and loads it with the map stream. Other such superblocks are
loaded with the hot stream, which only affects where wear leveling places
them.

The superblock of the root's image must survive until another root names an
image elsewhere, because a second cut before that root uses the same image.
It is loaded as open, which keeps it out of the pool and the buckets, and
mm_rebuild hands its number to mm_ckpt with the head. ``mm_ckpt_image`` keeps
it as the only superblock waiting for release, so the next acknowledged root
releases it and mm_gc erases it like any released checkpoint superblock. The
next image goes into a new checkpoint superblock.

The probe marks sit in a RAM of one bit per superblock, which the walk writes
once for every superblock and a non-erased answer clears. The load reads a mark
with the replayed state of the superblock. At the default geometry the probe
reads at most 4,096 x 512 slots, 16,384 on each die, about 0.6 s at a 35 us
read, and the recount takes longer.

The load runs in four steps.

1. Once mm_blk is quiet, the count pipeline, the bucket lists and the pool are
   swept as after reset. In this sweep the pool links no superblock and leaves
   each in state victim. The remap bitmap, the spare counts of mm_fail and the
   erase step keep their state. A RAM of one map mark per superblock is
   cleared at the same time.
2. The directory is read with the same bursts and buffer, and each entry that
   holds a PPA marks the superblock of that PPA, one entry per cycle.
3. The block table is read in order with bursts of 8 lines (read id 33)
   through a buffer of 16 beats. Each line adds the valid counts (bits 63:53)
   of its four entries in one cycle, and the sum of the superblock is
   accumulated in the next, together with the retired bits (bit 36). The erase
   count (bits 52:37) is taken from the first entry of the superblock, and its
   replayed state and its map mark are read with its first line.
4. With its last line each superblock becomes a record in a queue of 4. The
   record is sent to the pool and, as a load operation, through the count
   pipeline, which writes the count word and links a closed superblock into
   its valid-count bucket and, for data, its erase-count bucket. A free
   superblock goes through the same steps as an erased one returning to the
   pool, with the erase count of its entries.

Each entry with the remapped bit (bit 34) sets its bit in the remap bitmap of
``mm_blk_pblock`` and, when it names a spare, reports that spare to mm_fail
on the port of the format. mm_fail raises the count of the plane past it, so a
fail after the rebuild takes a spare above every spare in the table. The
entries of a line are sent one every three cycles, which the report queue of
mm_fail needs, and the walk waits meanwhile. A bitmap bit is only ever set,
which is safe because a set bit with an entry that is not remapped still
answers with the physical block of the entry.

Done is pulsed when the last record has been taken, every bitmap set has been
written and the pool, the count pipeline and the bucket sequencer are idle.
The pool then refills its reserves from the loaded superblocks, and GC refills
the pool from the empty closed superblocks as it does for any empty victim.

At the default geometry the walk reads 524,288 lines (128 per superblock), at
up to one line per cycle once the DRAM latency is covered, plus three cycles
for each remapped entry.

Journal side
~~~~~~~~~~~~

``mm_rebuild_journal`` reads the journal in four passes. Each pass reads a run
of slots in journal order with bursts of up to 16 beats that never cross a
512-byte boundary or the end of the journal. The reader (``mm_rebuild_jread``)
takes room for a whole burst in a buffer RAM of 128 beats before it asks for
the burst, so up to eight bursts are in flight and ``m_axi_rready`` can stay
high. Both records of a beat are checked in the same cycle (kind 1 to 13 and
the CRC-8 of ``interface.rst``), and a queue of four checked beats after the
buffer covers the loop from a buffer read to its credit. Passes 1 and 3 take
both slots of a beat per cycle, so they read one beat per cycle while the DRAM
keeps up. A root part in the odd slot of a beat waits for the next cycle, and
passes 2 and 4 take one slot per cycle. The reserved kind 9 passes the check
and is replayed as an event that the applier ignores. The journal side reads
no payload other than those of the root parts and the open records, so the
payload layouts of the other kinds do not concern it.

1. All N slots are read and the newest valid record is found by serial
   comparison of the sequence numbers. The pass also notes whether any valid
   record lies after the newest one in slot order, and it follows the run and
   the root parts of pass 3 from slot 0.
2. The 32 slots before the newest record are read. Each must hold a valid
   record whose sequence number is the newest one minus its distance. The head
   is the record just older than the oldest slot that fails, or the newest
   record if none fails. When no valid record lies after the newest one, the journal is in its
   first lap since a format, and the slots before slot 0 are not part of the
   walk. If even slot 0 fails there, no record was acknowledged.
3. Slots 0 to the head are read again, and the run and root parts that pass 1
   left are carried on to the head. A head in slot N - 1 needs no read. The
   pass finds the run of consecutive sequence numbers that ends at the head
   and the root parts in it. A root is complete when its parts are numbered
   from 0 without a gap, carry one start sequence number and end with the last
   bit, other records between parts being allowed. The latest complete root
   is kept, and a break in the run drops it. Its start record must lie in the
   run, or the error bit is set and nothing is replayed.
4. The slots from the start record (or, with no root, from the first record of
   the run) to the head are read again, and each record goes out as one event.
   The superblocks of the root parts, and of each open record after the last
   part, go out on the scan list.

The result of pass 3 is the one that a read from the slot after the head around
to the head would give. A run of consecutive sequence numbers cannot hold one
slot twice, so the last break before the head in the order of passes 1 and 3
lies after the head slot of the first lap, and what comes before that break
does not count.

The comparison with the sequence that the newest record implies, rather than
with the neighbouring slot, keeps a stale record of the previous lap in a hole
from breaking the walk twice. A start record that is not where the root says
sets the error bit of the result, and the replay then sends no events.

With no root, the run must begin at slot 0 with sequence 0, since the writer
cannot have wrapped past a tail that never left slot 0. Otherwise the error bit
is set and nothing is replayed. A ``JOURNAL_SIZE`` below 16 bytes sets the
error bit at once, with no read.

Records that were in flight at the cut can lie past the hole that ends the
run, up to 32 slots after the head, and each carries the sequence number that
the writer gives its slot next. Once the writer has filled the hole, a second
cut would make them part of the run, and they would be replayed after newer
records. mm_ckpt therefore writes zeros into the 32 slots after the head slot,
one slot at a time with the strobes of its half of the beat, and takes no
record until every one of those writes is answered. Slots of live records are
never cleared, so when fewer than 33 slots are free it clears all free slots
but the head slot, which the first record overwrites. Every stale record lies
in a free slot, since it was accepted with room for it. The head also carries
the number of the newest replayed start record plus one, from which mm_ckpt
numbers its next start record.

``mm_rebuild_token`` decides the token rule in two pipeline stages, the version
compares and then the verdict. Its inputs are the found token and its slot,
the entry, the token of the slot the entry points to (with a bit that says it
could be read), the stamp of the map-page copy and the newest trim or mark of
the LPN. The verdict is keep, apply to an empty entry (case one) or apply over
an older slot (case two), and it returns the entry it was judged against as the
expected value of the swap. A token of another kind, and an entry whose slot
is uncorrectable, are kept. The unit has no input of its own for DR-20. The
swap step hands it a pad token as the target when the slot reads erased, or
when its superblock was erased in the replay or is a data superblock whose
erase started. A pad token is never a write of the LPN, so the entry counts
as pointing to a different LPN.

Image load
~~~~~~~~~~

``mm_rebuild_image`` reads the image slots with one-slot reads, each straight
into its 4 KiB of the directory or the block table (see "Checkpoint image" in
``interface.rst``). Every block lookup reads the block table in DRAM during the
load (see `Block lookups during the rebuild`_), and the load proceeds as
follows.

1. For each own-table slot, the entry of the block that holds the slot is
   written with the block that root part 0 names, no spare and switch page 0.
   The reads wait for the write responses.
2. The own-table slots are read. No other slot is read until they have been
   answered and, when lost, read from their copies or filled.
3. The other slots of the directory and the first copy of the block table are
   read in slot order, and each finds the entry of its block in the own-table
   slots.

The load keeps up to 64 reads in flight and uses the image slot index as read
context. Every answer is checked for status 0 and for the image token of its
slot, whose version holds the checkpoint number of the start record that the
replay begins with. The load is started by that start record, the first event
of a replay from a root that names an image, and events are held until the
last slot has been answered and every lost slot has been filled. Since a
controller makes its DMA visible before it sends the status, the later lookups
and the applier's read-modify-writes see the image.

A slot that fails the check is bad. Its 4 KiB may hold whatever DRAM held
after the cut, or data that is not this image, so none of it is used, and the
slot index goes into a lost queue of 64 entries. A read is only sent while the
reads in flight and the queue together hold fewer than 64 slots, so every
answer finds room. A block-table slot at the head of the queue is read again
from its copy into the same frame, ahead of the slot order, which moves it
from the queue to the reads in flight. A copy is checked like any slot, and a
bad copy goes into the queue in turn.

A bad own-table slot waits until every own-table read has answered. Its frame
may then hold another image, and the entry that the read of its copy looks up
lies in it, so the hints are written again first. A hint is written again only
where its entry lies in a bad own-table slot, because a slot that read well
already holds the true entry, and the copies are read once those writes have
answered. No other slot is read before the copies have answered.

A directory slot, and a block-table slot whose copy is bad as well, are lost.
The filler takes one lost slot at a time and writes its 128 lines with
single-beat writes of id 5 on client 6, at most 32 without a response, as
follows.

- Every entry of a directory slot takes the lost-page marker 0x7FFF_FFFE, and
  bit 3 of the result is set.
- Every entry of a block-table slot takes the value a format gives it without
  the bad-block table. That is physical block = superblock, no spare, switch
  page 0, state 0, erase count 0 and valid count 0. Bits 3 and 5 of the
  result are set.

A block-table slot lost in both copies cannot be made safe from what the
rebuild holds (see `Second copy of the block table`_). Bit 5 therefore tells
software that the map must not be used and that the drive must be formatted,
as after bit 2. When that slot is an own-table slot, the image slots on a
spare are read from their original blocks and are lost too. Since every
block-table slot has its copy, the rebuild loses a block-table entry only
together with bit 5, so a drive that software enables after a result without
bit 5 reads no data of another write through the table.

The replay then runs over the filled tables as over any image, so a
``JR_DIR_DELTA``, ``JR_REMAP`` or ``JR_SB_ERASE`` after the start record sets
its fields again. The filler owns the write channel of client 6 while the
load is busy, and the applier writes nothing before its first event. A lost
slot costs 128 writes and delays the reads of the load by as many answers as
wait in the queue.

Token scan
~~~~~~~~~~

``mm_rebuild_scan`` works in two walks over the superblock numbers. The first
reads the scan mark of every superblock from the applier and writes a scan
index RAM (``SUPERBLOCKS`` entries of a mark and an index), giving each marked
superblock the next index. The base of the map-token list follows from the
count. The second walk reads the index RAM and, for each marked superblock,
sends one read per slot in PPA order. A superblock listed twice holds one mark,
so it is read once. The index RAM keeps its content after the scan and has a
read port for the later steps, which find the token-table entry of any PPA
with a shift and two adds.

We read the four tokens of a plane page with four one-slot reads, because the
flash status carries the token of the first slot only. The channel time is
the same as that of a whole-page read, since the data of all four slots
crosses the channel either way. The data goes to frame 0 of the read frames
and is never used.

Each read takes one of 256 tags, which also serves as read context. The
answer is written into a result RAM by its tag and the tag is queued, so the
flash status is always taken. A writer takes the queued tags one at a time,
writes the token-table entry and, for slot 0 of a map-page copy, a map-token
list entry, and then returns the tag. The scan ends when every read has been
answered and every write has its response. It also keeps the highest data
version and map stamp it has read for the version counter.

Map-page tokens
~~~~~~~~~~~~~~~

``mm_rebuild_maps`` takes the map-token list entries one at a time. For each
copy it reads the directory entry of its map page and then the token of the
copy that entry names, from the token table when that superblock was scanned
and from flash otherwise. The directory entry is rewritten with the scanned
copy unless the named copy is a map-page copy of the same page with a higher
stamp. The following rules apply.

- A lost entry (0x7FFF_FFFE) is kept.
- An unmapped entry takes the copy.
- A named copy that reads uncorrectable, erased or as anything other than
  this map page loses to the scanned copy.
- A tie goes to the named copy. Two write-backs of a page carry the same
  stamp when only swaps, which take no version, changed it in between, and
  the later one is the one the directory names. Between scanned copies of one
  stamp, the first in list order is kept.

Copies are taken one at a time, so a later copy of a page always sees the
entry that an earlier one wrote. The cost is about four DRAM round trips per
copy, and about one flash read more when the named copy lies outside the scan.

The step also keeps the token of the copy it chose for each page, in the
chosen copies of the rebuild region (see "Rebuild region" in
``interface.rst``). It first writes zeros over all of them, one beat per write with up to
16 writes unanswered, and each directory write is followed by a write of the token of the new
copy into the entry of its page. A page whose entry stays zero keeps the copy
that the replay names. The trim step needs this stamp for slots that cannot be
read (see `Token and trim swaps`_).

Directory copy
~~~~~~~~~~~~~~

``mm_rebuild_copy`` copies the directory that the replay left into the rebuild
region, after the map-token list (see "Rebuild region" in ``interface.rst``).
It runs between the token scan and the map-page step. It reads one burst
of up to 16 beats into a buffer, writes it out and waits for the response
before the next. At the default geometry that is 3,577 bursts of two DRAM
round trips each, about 2 ms.

The swaps judge each page against the copy that the replay names (see the token
rule above). The map-page step can point the live directory at a newer copy
written without a directory record, and once the swaps run, their write-backs
point it at copies written during the rebuild. The swap step therefore reads
its directory words from the copy.

Token and trim swaps
~~~~~~~~~~~~~~~~~~~~

``mm_rebuild_swap`` runs steps 8 and 9 above. It first reads the state and the
erase mark of every superblock from the applier and writes a RAM of
``SUPERBLOCKS`` entries with the scan mark, the scan index, an erased bit and a
reused bit. The erased bit is set for a superblock whose last event in the
replay left it free or retired, or started the erase of a data superblock. A
map superblock whose erase started keeps the bit clear, because its copies only
matter as stamps, and the map-page step has already replaced a named copy that
no longer reads as its page. A copy that still reads gives its own stamp. The
reused bit is set for a superblock with the erase mark and a clear erased bit,
that is one opened again after a replayed ``JR_SB_ERASE``, and the closed bit
for a reused superblock whose last event is a close. The rule for these facts
is one function in ``mm_pkg`` (``mm_rebuild_facts``), which the recount uses
too. A second RAM maps each scan index back to its superblock. ``mm_rebuild_feed`` then streams the
token table front to back in bursts and hands on every entry of status 0 whose
token is a data token, with its PPA, except those of a superblock with the
erased bit. GC moved every live slot of such a superblock before its erase, so
its tokens never need to win, and a swap to one of its slots would add a count
that no later swap takes back. Once every token has been applied it
streams the trim list in the same way, and hands on each ``JR_TRIM``, each
``JR_UNC`` of a data slot, and for a ``JR_UNC`` with the map flag or a
``JR_MAP_LOST`` a mark of every LPN of that map page in turn.

The feed hands on each stream in passes over windows of map pages. With b
the set-index bits of the map cache in use (``CACHE_LIMIT`` bits 12:8, at
most the set-index width of the build), a window is an aligned run of 2^b map
pages. The set of a map page is the XOR of the fields of its number, masked
to b bits, so the pages of one window fall into different sets. A pass hands
on only the items whose map page lies in its window (a map-page mark by the
page it names), and an item past the last window goes with the last pass. The
next pass starts once every context is free. A miss of a pass therefore never
evicts a page that the same pass dirtied, and each map page is written back at
most once for the token swaps and at most once for the trims. Items keep their
order within a step, so the trims of one LPN are still applied in journal
order, after its tokens.

Each swap runs in one of 32 contexts, which keep the item, the entry, the
stamp and the target token. A context moves through these steps:

1. The entry of the LPN is looked up through mm_xlt (``XOP_LOOKUP``,
   requester ``REQ_GC``, the context number as ``ctx``).
2. An entry that holds a PPA needs the token of that slot. The slot's
   superblock is looked up in the RAM above. An erased superblock gives a pad
   token at once (DR-20), a scanned one a read of its token-table entry, and
   any other a one-slot flash read into read frame 0. A read of status 4 also
   gives a pad token, and so does status 3 in a reused superblock without the
   closed bit. After
   status 3 elsewhere the context reads the chosen entry of the page (and the
   stamp of step 3 first if it has none), and a token newer than the chosen
   copy takes a pad token as target. Otherwise the target stays unreadable.
3. An entry without a PPA needs the stamp instead. The word of the map page in
   the directory copy is read, and the token of the copy it names is found as
   in step 2. A directory entry that is unmapped or lost, and a copy that
   cannot be read as a map token, give stamp 0.
4. The judge is ``mm_rebuild_token`` with the trim input unused.
5. A verdict other than keep is applied as an ``XOP_CAS`` from the entry the
   token was judged against to its slot. A lost swap takes the entry that beat
   it and goes back to step 2.

A swap whose expected entry names a slot that the recount left out carries
``uncounted`` in its request, and mm_xlt then sends the increment of the new
slot and no decrement of the old one. The context sets the flag with the
target of step 2, by ``mm_rebuild_uncounted`` in ``mm_pkg``, the function that
the recount uses. A slot of a superblock with the erased bit is left out, and
so is a slot of a reused superblock unless it holds a token of the LPN, or
reads uncorrectable and the superblock has the closed bit. A trim or mark sets
the flag in the same way.

Any number of contexts can work on one LPN. The compare-and-swap makes their
order irrelevant, because every applied token only lets newer tokens of the
LPN in after it, so the newest token that the first entry lets in always ends
in the map. The lookup and swap requests, the DRAM reads, the flash reads and
the judge each have a round-robin arbiter over the contexts and a registered
output. The DRAM and flash reads sit in ``mm_rebuild_fetch``. The DRAM reads
of the contexts use id 67 and the streams id 66, and the answers of id 67
return in order and are matched with a tag queue of 16. The base of a read is
added in the cycle after its grant.

Trims and marks run one at a time in context 0, in journal order. A trim first
gets its stamp and is dropped unless it is newer. It is then looked up and wins
unless the entry already holds its value or the entry's slot holds a newer
write of the LPN, in which case it is dropped. A trim writes 0x7FFF_FFFF and a
mark 0x7FFF_FFFE, with the same compare-and-swap and retry as a token. The
token of the entry's slot is found as for a token swap, from the token table
for a scanned slot. A slot outside the scan needs no read, because its write
is no newer than the stamp that the trim has already passed.

A scanned slot whose token cannot be read may hold a write newer than the
trim. The entry came from the copy that the map-page step chose, because a
token swap only brings in a slot that reads, and every write in that copy is
at or below its stamp. The trim therefore reads the chosen entry of its page
and wins when it is newer than that stamp, or newer than the stamp of the
replayed copy when the entry is zero. Otherwise it keeps the entry, and a read
of the LPN reports the slot uncorrectable. A copy written during an earlier
rebuild carries a stamp above every trim, so over such a copy the trim keeps
the entry.

A mark of a map page carries the last version stamped before it, so it is
applied also when it equals the stamp, and a write of the same version came
before it and loses. The mark is applied even when the copy it was made for
reads without error on a later load. A ``JR_MAP_LOST`` is applied as a mark of
its map page with the version it carries, so that every LPN of a lost page
that was not written afterwards reads uncorrectable, whichever copy of the page
the directory names. At 4,096 swaps a map-page mark takes about as long as
4,096 trims, and such marks are rare.

A map fill of the recount or the swaps that reads uncorrectable writes its
``JR_UNC`` into the journal after the head. Its version is the last one
stamped, which lies above every token and trim of the rebuild. Once the last
trim has finished, the feed reads the journal from the slot of the head on,
one slot per read, and hands on the ``JR_UNC`` records it finds as map-page
marks, until a slot holds no record, a record of another sequence number or
one whose check fails. The slot at the head is not cleared after a cut, so it
can hold a torn record with the next sequence number. Every
such record was acknowledged before the lookup that caused it was answered, so
none is missed. The tokens that reached the page after the fill are thereby
turned uncorrectable again, and the page ends as the next rebuild leaves it
when it replays the same record.

Write-backs during the swaps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A map page written back before the rebuild ends holds only part of what the
swaps will write into it, and its ``JR_DIR_DELTA`` takes no journal slot. If
the power fails before the rebuild ends, the next rebuild finds the copy only
by the scan of the map superblock it lies in, and the replayed directory still
names the copy that the page was judged against. Two rules make such copies
safe:

- While ``rebuild_xlt_wb_versions`` is high, from the start of a rebuild until
  done, mm_xlt gives each write-back a version of its own and stamps the copy
  with it. Every copy written during a rebuild then carries a stamp above
  every version the rebuild saw and above every earlier copy of the rebuild,
  so the map-page step of the next rebuild takes the newest one without a
  directory record. A write-back that starts in the cycle of a stamping update
  takes the version after it.
- The swaps judge a page against the copy that the replay names, which the
  directory copy holds (see `Directory copy`_), so the newer stamp of a
  partial copy keeps no token or trim out. Tokens and trims newer than the
  replayed copy are applied again over the newest copy, and the swaps give the
  same map as the rebuild that was cut.

Write-backs during the trims are covered the same way, because the trims they
do not hold are still in the journal and newer than the replayed copy.

A page whose map fill reads uncorrectable during the swaps can be written back
with tokens in it that came in after the fill, before its mark is applied at
the end of the trim step. The lower stamp of the replayed copy lets those
tokens in again, and the ``JR_UNC`` of the fill, which the next rebuild
replays, turns them uncorrectable in its trim step. A cut before the page is
written back leaves the replayed copy, which may read again, and the same
record marks its LPNs.

Room for the swaps
~~~~~~~~~~~~~~~~~~

Neither GC nor a checkpoint runs before ``CTRL.enable``, so every map
superblock that the write-backs of the swaps fill comes from the pool, and its
``JR_SB_OPEN`` and ``JR_SB_CLOSE`` take journal slots that stay in use until
the first root after the rebuild. The passes bound both. With P map pages and
T entries in the trim list, a page is written back at most once for the
tokens, and once more only when a kept trim or mark names it, so the swaps
write at most 4 x (P + min(P, T)) map slots. A unit that waits
``PAD_TIMEOUT`` for its next write-back is padded, so the slots can grow by up
to ``PLANES`` times when every unit is padded. A page that the swaps leave
dirty is written back by the write-back request at the end of the rebuild,
which is the one write-back the page owes for its last pass. With T at most P,
which holds for every journal size, the swaps take at most 8 x P x
``PLANES`` map slots, 28 superblocks at the default geometry and one at
``top_gc``, so their records stay within the 64 of the rebuild room at every
built geometry. mm_ckpt stops the elaboration of a geometry where they would
not.

Each map fill of the rebuild that reads uncorrectable also takes one record.
A page is loaded once per pass of the recount, at most once per step of the
swaps and once more for each mark of it, and any of these loads can fail. The
table leaves these records out.

The table gives the map superblocks that the swaps can need, with T at most
the records of a journal of the reset ``JOURNAL_SIZE``. The map stream starts
the swaps with no open superblock, because a superblock open at the cut is
loaded as closed. The records are one open and one close for each superblock.

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 20 20 20

   * - Geometry
     - Map pages
     - Passes
     - Superblocks, units full
     - Superblocks, every unit padded
     - Records
   * - default
     - 457,764
     - 112
     - 5
     - 18
     - 10 to 36
   * - ``top``
     - 3,475
     - 55
     - 4
     - 14
     - 8 to 28
   * - ``top_gc``
     - 7
     - 1
     - 1
     - 1
     - 2
   * - ``top_wide``
     - 64
     - 1
     - 1
     - 1
     - 2

The pool must hold these superblocks at the cut, and the journal must have
that many records of room above its last 16 slots when the rebuild starts.
The rebuild room gives the journal its share (see `Rebuild room`_), and the
rebuild floor gives the pool its share. The watermarks cannot, because the
reserve rules let GC, the map stream and a checkpoint draw the pool below
``FREE_CRITICAL``.

The floor holds ``REBUILD_FLOOR`` superblocks, which is the bound of 8 x P x
``PLANES`` map slots in whole superblocks and one more for each reserve (30 at
the default geometry, 16 at ``top`` and 3 at the other built geometries).
mm_blk sizes it at elaboration from its parameters. The pool keeps it by these
rules:

- The floor is held from the moment the pool holds ``REBUILD_FLOOR``
  superblocks with both reserves full. While it is held, no GC, map or
  checkpoint take and no refill of a reserve takes the pool below it. Only a
  map-stream take while ``rebuild_busy`` is high goes below it.
- ``FREE_COUNT``, the host streams and the watermarks see only the pool above
  the floor.
- Once a rebuild has drawn the floor, erased superblocks refill the GC
  reserve, the map reserve, the floor and then the usable pool, in that order.
  Until the floor is complete again, GC, map and checkpoint takes and the
  refills take from what is left of it, as they took from the whole pool
  before the floor existed. ``FREE_COUNT`` stays at 0 meanwhile, so host
  writes wait until GC has refilled the floor and lifted the pool above
  ``FREE_CRITICAL``.

We argue that the pool at a cut holds what the swaps need as follows.

1. The floor is held from the first format on. Outside a rebuild nothing takes
   it, so the pool at a cut holds at least ``REBUILD_FLOOR`` superblocks.
2. Each of them is free in the replay. mm_gc returns a superblock to the pool
   only after its erase record is acknowledged, and a stream or a checkpoint
   journals its open only after the superblock has left the pool. The
   superblocks in the reserves are free in the replay as well, so the load of
   mm_blk finds at least ``REBUILD_FLOOR`` free superblocks.
3. The load refills the GC and map reserves from them first, which leaves at
   least ``REBUILD_FLOOR`` - 2 in the pool. With the map reserve the swaps have
   ``REBUILD_FLOOR`` - 1 superblocks, one more than their bound. The map stream
   starts the swaps with no open superblock, because a superblock open at the
   cut is loaded as closed, and nothing else takes from the pool before
   ``CTRL.enable``.
4. The swaps take at most their bound, so at least one superblock is left to
   refill the map reserve. Both reserves are full when GC starts, which is the
   state from which the reserve argument of `Free-pool reserves`_ runs with an
   empty pool, and GC then restores the floor before host writes resume.

The argument needs the floor to be held at the cut. A cut during a rebuild, or
after it and before GC has restored the floor, can find fewer superblocks,
because the map superblocks of the first rebuild are no longer free (see
``known_issues.rst``).

While ``rebuild_busy`` is high the top checker asserts that no map page is
written back more than twice, that no map-stream take waits with the map
reserve and the pool empty, and ``mm_ckpt_chk`` that no record of a rebuild
waits for room. ``mm_blk_pool_chk`` asserts that no take other than a
map-stream take of a rebuild goes below a held floor, that a complete floor is
held, and that no map-stream take of a rebuild waits with the floor empty.

Block lookups during the rebuild
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The remap bitmap of mm_blk holds what mm_blk had at the start of the rebuild
until its load. From the start of the replay until the load is done, mm_rebuild
raises ``rebuild_sched_table`` and mm_sched sets ``from_table`` in every block
lookup, so mm_blk_pblock reads the entry of every addressed plane from the
block table in DRAM, whatever the bitmap holds. The image reads find the
entries of the image's own superblock that the image load writes first, and
the token scan, the map-page step and the map loads of the recount read the
block that the replay left. After the load the bitmap serves again. Every
lookup in that window costs a block-table read within the read budget of
mm_blk.

Recount
~~~~~~~

``mm_rebuild_count`` runs the recount (step 7 above). It holds the valid counts
of a window of 65,536 blocks in a counter RAM, four 11-bit counts per word, so
one word matches one 32-byte line of the block table. Each pass covers the next
window and works in three phases:

1. Every LPN from 0 to ``LOGICAL_PAGES`` - 1 is looked up through mm_xlt with
   up to 64 lookups in flight, and every entry that holds a PPA adds one to
   its block. Entries of other windows are ignored.
2. Once every lookup is answered, the directory is read in bursts, and every
   entry that holds a PPA adds four to its block.
3. Every block-table line of the window is read, takes the four counts in bits
   63:53 of its entries and is written back whole. The counter word is cleared
   as it is read out.

An increment takes five cycles in the counter pipeline:

1. The word address is registered.
2. The counter word is read.
3. The word is registered as it leaves the RAM.
4. The count is added and the sum is registered.
5. The registered sum is written.

An entry looked up in phase 1 is checked before it adds its one. The recount
first reads the state and the erase mark of every superblock from the applier
and keeps the erased, reused and closed bits and the scan index in a facts RAM
of ``SUPERBLOCKS`` entries. The probe starts only after this walk, because it
reads the same port. An entry of the window then reads the facts of its
superblock.

- An entry in a superblock with the erased bit is dropped.
- An entry in a reused superblock reads the token-table entry of its slot, with
  up to 16 reads in flight. It counts when that entry holds a data token of its
  LPN, or reads uncorrectable and the superblock has the closed bit. Any other
  is dropped.
- Every other entry counts.

The checked entries leave a queue of 64 in lookup order, each once its token
is back, and a lookup keeps its credit until its entry has left, so the queue
never fills. A map-page copy of the root names the old slot of every LPN that
was overwritten, moved or trimmed after the start record until its page is
written back. Without the check, such an entry in a superblock that GC erased
and a stream opened again would count in the new fill, and the swaps would add
the slots of the new fill before the newer tokens moved the stale entries out,
so the counts would pass the slot count (RB-26). With it, every count stays in
range, since each slot is counted for at most the one LPN whose token it
holds. The uncorrectable slot of a closed reused superblock is the exception,
where a stale entry and the entry of the new fill can both count the slot, and
only as often as such slots occur.

Every input of the counter RAM comes straight from a register, because its
address and data nets fan out across the whole macro array, and the read data
is registered before the add. The macro output, the add and such a net do not
fit in one cycle at 425 MHz. A read of the word being written returns the old
word, so an increment does not see the writes made in the cycle of its read
and the two cycles after. Those three writes are forwarded to an increment of
the same word, the newest first. The clear and the line merge go through the
same registers. The counter RAM is cleared once at the start. Reads use id 68
and writes id 3. The token-table reads use id 68 as well, in phase 1 only.

We look the entries up through mm_xlt, rather than read the map pages, because
mm_xlt already checks every page it loads against its map-page token and takes
a page that fails as uncorrectable. The recount runs before the swaps, so it
counts the map that steps 1 to 4 left. A window of 65,536 blocks takes a
counter RAM of 720 Kbit. The default geometry has 2,097,152 blocks, so the
recount takes 32 passes, and every map page is read once per pass.

Rebuild time
~~~~~~~~~~~~

The table gives computed times at the default geometry, with ``JOURNAL_SIZE``
of 2 MiB and ``CKPT_CLOSES`` of 16 (at most 85 scanned superblocks), a 35 us
read and 667 MB/s per channel. They have not been measured.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Step
     - Time
     - Bound by
   * - journal side, four passes
     - about 0.6 ms
     - one beat per cycle in passes 1 and 3, one record per cycle in the
       replay
   * - image load, 4,544 slots
     - 3 ms
     - 64 reads in flight
   * - token scan, 44.6 million slots
     - 17.1 s
     - channel rate (182 GB)
   * - map-page tokens
     - 1 us to 40 us per copy
     - DRAM latency, or a flash read when the named copy is not scanned
   * - token swaps, 44.6 million tokens
     - 1.4 s to 49 s
     - four DRAM round trips of 250 ns per token over 32 contexts, or a flash
       read when the entry's slot lies outside the scan and the token is not
       newer than the stamp
   * - passes of the token table, 112 of 44.6 million entries
     - 12 s to 39 s
     - one entry per cycle, or 16 beats per DRAM round trip
   * - directory copy, 57,221 beats
     - about 2 ms
     - one burst of 16 beats at a time, two DRAM round trips per burst
   * - recount, 32 passes
     - at least 141 s
     - one lookup per cycle, 1.875 billion per pass
   * - probe, at most 2.1 million one-slot reads
     - about 0.6 s, during the recount
     - 16,384 reads on each die
   * - trim swaps
     - up to 40 us per trim
     - one trim at a time, with a flash read for a stamp outside the scan
   * - write-backs of the swaps, up to 588,836 map pages
     - up to 3.6 s
     - 64 write-backs in flight and a 390 us program

At the ``top_gc`` geometry with a journal of 1 MiB (65,536 slots), the
rebuild of ``top_gc/power_cut_r2_1_stale_token`` takes 84,912 cycles in
``make test``, against 364,905 cycles at the same seed with the earlier reader,
which kept one burst of 16 beats in flight and took one slot per cycle. The
top-level bench prints the length of each step and pass as ``COVER rebuild
step`` and ``COVER rebuild journal pass`` lines.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Step of ``top_gc/power_cut_r2_1_stale_token``
     - Cycles
     - Share
   * - journal side (pass 1 alone 36,429)
     - 36,794
     - 43%
   * - recount
     - 36,119
     - 43%
   * - token scan
     - 7,922
     - 9%
   * - swaps
     - 2,063
     - 2%
   * - map-page step, directory copy and load of mm_blk
     - 2,005
     - 2%

Pass 1 reads 32,768 beats in about 1.1 cycles each, the bench DRAM holding
back 6% of the read beats. The recount makes one lookup per cycle for the
27,417 LPNs. In ``top_gc/rebuild_after_flush`` (264,813 cycles, 544,836 with
the earlier reader) the swaps (107,885) and the token scan (73,652) lead
instead.

A scanned map superblock holds up to 131,072 copies, so the map-page step
adds between 0.13 s and 5 s for each one (see ``known_issues.rst``). The
recount dominates. With it and the passes the rebuild takes at least 170 s,
plus the share of the map-page step and of the swaps. The write-backs overlap
the swaps, and their bound is that of `Room for the swaps`_.

Replay applier
~~~~~~~~~~~~~~

``mm_rebuild_apply`` takes the replayed events in journal order, at up to one
per cycle, and applies each to the state left by the events before it. The base
is the directory and block table in DRAM when the replay starts, which is the
loaded image or, with no root, the format. Each record is replayed by value. The
applier writes the fields the record carries and keeps the others, and it
derives nothing from the entry it finds. The effect of each kind is as
follows.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Kind
     - Effect
   * - ``JR_DIR_DELTA``
     - The directory entry of the map page is written with the PPA of the
       record.
   * - ``JR_MAP_LOST``
     - The directory entry of the map page is written with 0x7FFF_FFFE, and
       the record is then appended to the trim list. The record is written
       only for a swap that won (DR-17), so the entry is not compared first.
   * - ``JR_REMAP``
     - Read-modify-write of the block-table entry. Bits 36:0 (physical block,
       spare, switch page and state) take the entry of the record, and the
       erase and valid counts are kept.
   * - ``JR_SB_ERASE``
     - Read-modify-write of every block-table entry of the superblock: the
       erase count of the record, a valid count of 0, and switch page 0 where
       a spare is named. The superblock becomes free.
   * - ``JR_SB_OPEN``, ``JR_SB_CLOSE``
     - The superblock becomes open or closed, with the stream and the
       checkpoint flag of the record.
   * - ``JR_SB_RETIRE``
     - The superblock becomes retired.
   * - ``JR_SB_ERASE_START``
     - The superblock becomes erasing, with the stream of the record. No
       table entry changes.
   * - ``JR_TRIM``, ``JR_UNC``
     - The record is appended to the trim list.
   * - ``JR_CKPT_START``, ``JR_CKPT_ROOT``, ``JR_BLK_DELTA``
     - None. Kind 9 is reserved and never written.

The erase fail flag of ``JR_SB_ERASE`` is not used, because the spares of a
failed erase come as ``JR_REMAP`` records of their own.

Because every write is a value, a record replayed over a table that already
holds its change leaves the table as it is, and an image read while the drive
runs can hold any change journaled after its start record. The switch page 0
of an erase is the one field set from the entry found, and it is set again by
any later remap of the block, which carries the whole entry. For example, block
B serves from spare s1 when its superblock is erased after the start record,
the superblock is reopened and page 100 of B fails, so B becomes (s1, s2, 100).
An image that already holds (s1, s2, 100) goes to (s1, s2, 0) at the erase and
back to (s1, s2, 100) at the remap (DR-21).

Replaying in journal order is exact only if every record lies in the journal
in the order its change was made to the directory, the block table or the
state of the superblock. mm_gtd sends its records in the order it serves the
updates, and each entry write follows the acknowledge of its own record. The
erase-start record is acknowledged before the first erase descriptor, and the
erase record before mm_blk rewrites the entries of the superblock. A retire
follows the erase of its step. A remap record is acknowledged before its entry
is written. The remaps of a failed erase are
written before the erase step of the superblock, but their records can lie on
either side of its erase record. Both orders give the same entry, because both
leave switch page 0.

The state of each superblock sits in a RAM of ``SUPERBLOCKS`` entries behind
``mm_ram_1r1w``, with the values none (no event in the replay), open, closed,
free, retired and erasing, and the stream and checkpoint flag of the latest
record of the superblock (0 after an erase or a retire). A second RAM of one
bit per superblock marks the superblocks of the scan list, so a superblock
listed twice is marked once. A third marks every superblock with a replayed
``JR_SB_ERASE``, and a later open or close leaves the mark set. The RAMs are
cleared at the start of the rebuild, one entry per cycle, while the journal
side makes its first pass, and they are read by the later steps through a read
port of the applier. The read also returns an image mark, set for the
superblock of the image that the root names, which the applier compares at the
read rather than stores.

DRAM writes are single beats with AXI id 0 on client 6, each with the strobes
of the words it changes only, so two writes to different words of one line
never undo each other. Writes of one id are taken to reach DRAM in order, as
elsewhere in the block. Reads of the read-modify-writes use id 64 (the journal
side uses id 0), return in order and are matched in order with their
operations. The applier works in three stages.

1. Each event becomes one line operation, except an erase, which becomes one
   per line of the superblock (DIES x PLANES / 4 lines, 128 at the default
   geometry), one per cycle.
2. An operation enters a queue of 16 in order. A read-modify-write sends its
   line read on entry, but only when no write of the same line is queued or
   unanswered. Every operation counts in one of 64 buckets, picked by the
   XOR of three 6-bit fields of its line number, from its entry until its
   write response, and up to 128 writes can be unanswered. A read waits while
   its bucket is not empty, and so does every later event. It therefore waits
   for every earlier write of its own line, and at worst for writes of other
   lines of the same bucket.
3. The head of the queue leaves as a write once its read data, if it needs
   any, has returned. The modification is made on the read data in that cycle.

A replay of directory records therefore runs at one event per cycle. At most 16 line reads are in flight, so a read-modify-write line takes
about L / 16 cycles at a DRAM read latency of L cycles, and an erase at the
default geometry about 128 x L / 16 cycles. The trim list takes one write per
record.

Trims and the write buffer
--------------------------

The front end keeps each completed trim in power-protected memory, in order with
the ring slots, until all earlier ring slots have been freed. After a power cut
it replays the kept trims and the unfreed ring slots together in that order. A
trim that completed after a buffered write of the same LPN therefore also wins
after the write is replayed.

Pipelining and timing
=====================

The clock period is 2.35 ns. At the slow corner a 32-bit add takes about 1.1 ns,
so a stage holds one add, or one SRAM read followed by a compare. The tag lookup
takes one stage each for the hash, the tag read, the 16-way compare with way
select, and the DRAM request.

- No unit searches a RAM with a loop. Minimum and maximum choices use buckets
  with non-empty flags and priority encoders, or tournament trees updated one
  level per cycle.
- No signal is divided.
- Each RAM sits behind ``mm_ram_1p`` or ``mm_ram_1r1w``. Arrays over 4,096 bits
  map to ASAP7 fakeram macros, tiled where one macro is too small.
- A RAM that needs a read-modify-write each cycle is pipelined with forwarding,
  or banked so that the two accesses of a cycle go to different banks.
- A lookup at one per cycle touches no RAM that is also written per lookup.

Releases
========

.. list-table::
   :header-rows: 1
   :widths: 12 50 38

   * - Release
     - Content
     - Proof
   * - First
     - Reads, writes, trims and flushes end to end, non-blocking misses with
       coalescing, write-back, allocation until the drive fills
     - 200,000 mixed commands checked against the reference model
   * - Second
     - GC, wear leveling and the reserves
     - a simulated week of random overwrite on a small geometry, and write
       amplification within 3% of the greedy reference
   * - Third
     - Failure handling, checkpoints, journal and rebuild
     - power cuts at random cycles, each followed by a rebuild and a full
       read-back

Work planned after the third release covers zoned namespaces, a 16 KiB
indirection mode for QLC, an SLC cache with folding, read-disturb and retention
scrubbing, and per-namespace QoS isolation.

Protocol model findings
=======================

.. include:: protocol_models.rst
