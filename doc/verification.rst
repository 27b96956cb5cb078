============
Verification
============

The top-level testbench drives ``mm_top`` only through its ports. It is written
from the interface specification and the architecture, without reference to the
unit RTL, and its expected values come from a transaction-level reference model
of the specification. The unit benches below test one unit or a pair of units
against models of their neighbours. The ``xlt_mshr_ref`` bench is a second,
independent bench of the map cache, written from the specification and the port
lists only.

Every bench runs in Verilator with assertions on, from random initial state
(``+verilator+rand+reset+2``), on fixed seeds, with a cycle watchdog. A test
passes only if it prints ``TEST PASSED`` and exits with status 0.
``scripts/run_tests.py`` builds each bench and runs the lines of its
``tests.txt``.

Benches
=======

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Bench
     - Scope
   * - ``top``
     - ``mm_top`` end to end at the main reduced geometry, with the bus-functional
       models, the reference model and the port checkers. Holds the functional
       tests and the two measured targets.
   * - ``top_small``
     - Same sources at the smallest geometry, where the drive can be filled and
       read back in full.
   * - ``top_wide``
     - Same sources at the largest channel, way, plane and map-cache counts.
   * - ``top_default``
     - Same sources at the default parameters, range checks only.
   * - ``xlt_mshr``
     - mm_xlt with mm_mshr: tag pipeline, misses, coalescing, write-back,
       eviction races, release fence, uncorrectable map pages.
   * - ``xlt_mshr_ref``
     - mm_xlt with mm_mshr against a reference model of the map: every protocol
       model case, DR-01, DR-04, coalescing, eviction races, uncorrectable map
       pages, random traffic at the small and default cache sizes.
   * - ``gtd_blk``
     - mm_gtd with mm_blk: directory lookups and updates, format, valid counts,
       free pool, reserves and remapping, and the GC side of mm_blk (buckets,
       victims, zero reports, clears, fences, epochs, erase step).
   * - ``alloc``
     - mm_alloc: program packing, summaries, padding, compare-and-swap and
       release order.
   * - ``sched``
     - mm_sched: per-die queues, read priority, die cap, descriptor build and
       status routing.
   * - ``cmd``
     - mm_cmd: command split, credits, completion descriptors, errors and flush
       order.
   * - ``csr``
     - mm_csr: registers, interrupts, statistics and the DRAM arbiter.
   * - ``common_blocks``
     - FIFO, skid buffer, arbiter, credit counter, priority encoder and the two
       RAM wrappers.

Top-level bench
===============

``dv/top/tb_top.sv`` instantiates ``mm_top`` with the geometry given by the
``-G`` options of the bench file, so each geometry is its own build that shares
the sources. The models are modules with tasks, connected to the ports of
``mm_top``. They share one sparse DRAM image, so that the front end, the DRAM
slave and the flash back end see the same bytes.

Models
------

- **NVMe front end.** Drives commands with up to 1,024 tags in flight and keeps
  the write-buffer ring of ``WB_SLOTS`` slots. Before a write it writes a data
  word into each slot it uses (a unique data id, the LPN and a marker), and it
  frees slots in ring order as release descriptors arrive. Before a read it
  writes a poison word into each frame of the read buffer. It takes the page of
  each read-page-from-write-buffer descriptor from the slot and the page of each
  read-page-zero descriptor as zeros, and at the command done it takes every
  remaining page from its frame. The completion port sees random
  backpressure.
- **AXI4 DRAM slave.** A sparse memory of 32-byte lines. Each read and write
  burst gets a random latency around a set mean, and every channel (AR, R, AW,
  W, B) stalls at random. Reads and writes are served in no order with respect
  to each other, and reads of one ID return in order. A latency skew can be set
  per client, which the fence test uses.
- **Flash back end.** Keeps, per physical slot, the spare-area token and the
  first data line of the slot, and for a map page the 16 KiB image. A program
  copies each slot from the DRAM frame named in its slot beat. A whole-page read
  of a map page writes the stored image into the DRAM frames at ``dest`` before
  the status is sent. A one-slot host read writes the stored data line, with its
  token, into the frame at ``dest``. The status returns the token of the first
  slot read. Timing is per die and per channel (see `Flash timing`_), and a fast
  mode replaces it with a fixed delay. It flags a program into a slot that was
  programmed since its last erase, a program out of page order within a block, a
  read of an erased slot, an op id reused while in flight, and a tdest that is
  not the die's channel. Hooks fail the next program or erase, the next load of
  a chosen map page, or the next host read of a chosen LPN.
- **APB master.** Read and write tasks, and the start-up sequence: a read of
  ``ID``, the region bases, ``WB_SLOTS`` and the other settings, a poll of
  ``STATUS.init_done``, ``CTRL.format``, a poll of ``STATUS.format_done``, then
  ``CTRL.enable`` and a poll of ``STATUS.ready``.
- **Port checkers** (``dv/checkers/mm_top_chk.sv``, bound to ``mm_top``). On
  every handshake: valid held and payload stable until accepted. No valid output
  and no ready during reset. Flash work: ``tlast`` on the last beat (one beat for
  a read or erase, PLANES x 4 + 1 for a program) and ``tdest`` constant within a
  descriptor. AXI: size 5, INCR bursts, ``wlast`` on the last beat of the burst
  in AW order, at most 128 reads outstanding and at most the read budget of each
  client. Completion port: no descriptor for a tag that is not in flight, and
  exactly one command done per accepted command.

The unit checkers in ``dv/checkers`` are bound in the top-level builds too, so
their assertions also run under end-to-end traffic.

Reference model
---------------

The model keeps, for every LPN that a test touched, the list of writes and trims
of it that may still matter, each with its value (the data id of a write, zero
for a trim), the cycle it was accepted and the cycle its command done was
accepted. An untouched LPN reads zero after a format.

A write or trim A precedes B when the command done of A was accepted before B was
accepted. For a read R, a value is expected when it comes from a write or trim W
of its LPN that was accepted before the command done of R, and no other write or
trim W2 of the LPN has W preceding W2 and W2 completed before R was accepted. This
is the rule of the specification that a read returns a value the entry held
while it was in flight and sees any write or trim that completed before it was
accepted. When no write or trim overlaps, it leaves exactly one expected value.

The value of a page is what the front end ends up with: the data line copied
from the write-buffer slot, zeros, or the line the flash model wrote into the
frame. A frame that still holds the poison word at the command done is an
uncorrectable page, and the command done must then carry ``ST_UNCORRECTABLE``
(and must not when no page is poisoned). A line read from flash must carry a
data token whose LPN is the page's LPN and whose version is the one recorded
when that data id was programmed.

Versions are stamped inside the block, so the model does not predict them. The
flash model records the version of each data id at its program. The model then
checks that two writes of one LPN where one precedes the other have increasing
versions, and that no version is used by two data ids.

Commands with an error status are predicted exactly from opcode, count, range
and tag, in the order of the specification. A release is checked against the
front end's ring: the slot must be in use, and it must not be released before a
read-page-from-write-buffer descriptor of a read that saw it.

End-of-test audit
-----------------

Once a test is quiet (every command done, every slot of the ring released, and
the flash model idle for 3,000 cycles), the audit runs:

- A read-back pass through the command port of every LPN that the test touched,
  or of the whole drive at the ``top_small`` geometry, checked by the model. The
  flash model logs the PPA of each host read, and no PPA may be read for two
  LPNs.
- The directory in DRAM: each entry that is not 0x7FFF_FFFF must point to slot 0
  of a plane page holding a map token of that map page, and to the newest copy
  that the map stream programmed for it.
- The block table in DRAM: the valid slots of all blocks must sum to the number
  of LPNs that the read-back found in flash plus four for each map page that has
  a flash copy. The slots that the entries of an uncorrectable map page pointed
  to stay counted as valid, so the model adds them.

Which map-cache slot holds a map page is internal to the block, so the audit
reads the entries of resident pages through the command port and not from the
cache image.

Geometries
----------

.. list-table::
   :header-rows: 1
   :widths: 16 10 8 8 10 12 10 26

   * - Bench
     - Channels
     - Ways
     - Planes
     - Pages per block
     - Superblocks
     - Cache slots
     - Logical pages
   * - ``top``
     - 4
     - 2
     - 4
     - 64
     - 2,048
     - 1,024
     - 14,232,780 (3,475 map pages)
   * - ``top_small``
     - 4
     - 1
     - 1
     - 16
     - 32
     - 1,024
     - 6,854 (2 map pages)
   * - ``top_wide``
     - 32
     - 8
     - 4
     - 16
     - 16
     - 65,536
     - 890,419 (218 map pages)
   * - ``top_default``
     - 16
     - 8
     - 4
     - 256
     - 4,096
     - 65,536
     - 1,875,000,000

Logical pages are 85% of the data slots (superblock slots less the summary
units), rounded down. The ``top`` map of 3,475 pages is more than three times
the map cache, so random traffic evicts and writes back all the time.

Flash timing
------------

One cycle is 2.35 ns. The NAND figures converted to cycles, and the scaled mode
that the tests use, which divides every time by 100:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Operation
     - NAND time
     - Cycles
     - Scaled cycles
   * - Array read of a page
     - 35 us
     - 14,894
     - 149
   * - Array program of a page
     - 390 us
     - 165,957
     - 1,660
   * - Block erase
     - 4 ms
     - 1,702,128
     - 17,021
   * - Transfer of one 4 KiB slot at 667 MB/s
     - 6.1 us
     - 2,613
     - 26

A die works on one operation at a time, and a channel does one transfer at a
time. A read does the array read and then moves one slot (four for a whole page)
over its channel. A program moves all its slots over its channel and then does
the array program. An erase uses its die only. A die stays busy until its
operation has finished. The model queues operations per die without limit, so
the only cap is ``DIE_CAP`` in the block.
In fast mode a read's status follows its header by a fixed 20 cycles, programs
and erases by 40 cycles, and no die or channel is held.

Tests
=====

All tests below are in ``dv/top/tests.txt`` unless the bench is named. Each test
ends with the audit unless stated. Every port sees random backpressure unless
the set-up says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 22 46 32

   * - Test
     - What it checks
     - Cover points
   * - ``smoke``
     - Write a few pages, read them back, trim them, read zeros, flush.
     - read from write buffer, read from flash, read zero, flush done
   * - ``errors``
     - Bad opcode, zero count, range (last LPN, first beyond, overflow of lpn +
       count), busy tag. Each completes with its status and touches no page.
     - each error status, busy tag while the first is in flight
   * - ``mixed_random``
     - 4,000 random reads, writes, trims and flushes of 1 to 256 pages over the
       first 200,000 LPNs, up to 64 commands in flight, backpressure on every
       port.
     - overlapping commands on one LPN, read of an LPN in flight, release after
       a read from write buffer, command done with action
   * - ``fresh_drive_misses``
     - Reads and writes spread so that every first access of a map page misses.
     - miss on a never-written page, miss on a written-back page
   * - ``cache_churn``
     - Random writes and reads over the whole map with ``DIRTY_WAYS`` = 2, so
       write-backs and evictions run all the time.
     - write-back started, eviction, miss on an evicted page
   * - ``coalescing``
     - Sixteen map pages get a written LPN and are pushed out of the cache
       (``DIRTY_WAYS`` = 0, then 1,500 other pages are loaded). Then 24 reads go
       to each of them back to back. There may be at most one flash load per
       page.
     - several waiters on one miss, loads seen
   * - ``trim_loading_page``
     - Trims and reads across a map page that is still loading.
     - trim waiting on a miss
   * - ``reset_midtraffic``
     - Reset during mixed traffic, then a command in the first cycle that the
       command port is ready after the new start-up. Checks that no port accepts
       during reset and nothing from before the reset comes back.
     - reset with commands, reads and programs in flight
   * - ``host_read_uncorrectable``
     - An injected uncorrectable host read completes the command with
       ``ST_UNCORRECTABLE``, sets ``UNC_LPN`` and the interrupt.
     - uncorrectable host read
   * - ``map_read_uncorrectable``
     - An injected uncorrectable map-page read. Every waiter completes
       uncorrectable, later reads of the page's LPNs do too, and writes and
       trims of them then work.
     - uncorrectable map read, write after it
   * - ``program_fail``
     - An injected program fail raises the program-fail interrupt, and the data
       of the failed program reads back, as the first release specifies.
     - program fail
   * - ``release_fence_skew``
     - DR-01. Reads of an LPN in the write buffer run while its program
       completes, with the DRAM read latency of mm_xlt set far above the write
       latency, so the swap overtakes the read. No slot may be released before
       the read that saw it, and no read may return another LPN's data.
     - release held by the fence
   * - ``writeback_redirty``
     - DR-04. Updates to a page during its write-back, more write-backs forced
       by ``DIRTY_WAYS`` = 0, then eviction and read-back.
     - update during write-back
   * - ``translation_throughput``
     - The throughput target (see `Targets`_).
     - measured figure
   * - ``hit_latency``
     - The hit-latency target (see `Targets`_).
     - measured figures
   * - ``mixed_200k``
     - The release proof: 200,000 mixed commands of 1 to 256 pages over the
       first 2,000,000 LPNs against the model, up to 256 in flight, with
       backpressure on every port. Nine in ten commands have 1 to 8 pages and
       one in fifty may reach 256. The flash model runs in fast mode, because
       at scaled NAND timing the page reads alone would take hours of
       simulation.
     - all of the above
   * - ``top_small/smoke``
     - Smoke at the smallest geometry.
     -
   * - ``top_small/fill_drive``
     - Writes until the pool reaches the critical watermark. Later writes wait,
       pool empty is raised, reads still complete, and the full read-back passes.
     - pool empty interrupt, write waiting for a superblock
   * - ``top_small/mixed_random``
     - 800 mixed commands of 1 to 16 pages, few enough that the drive does not
       fill, then the full read-back of the drive.
     -
   * - ``top_wide/smoke``
     - Smoke at 32 channels, 8 ways, 4 planes, 64K cache slots.
     -
   * - ``top_default/range_default_geometry``
     - DR-10. At the default parameters, a read of LPN 1,874,999,999 completes
       OK with zeros, and LPN 1,875,000,000 and a two-page read from the last LPN
       complete with ``ST_RANGE``. The directory is written by backdoor in place
       of a format to keep the run short.
     - last LPN, first beyond

Targets
=======

Both targets are measured at the mm_xlt request and result interfaces of
``mm_top``, which the bench reads by hierarchical reference to the nets
``cmd_xlt_req_valid``, ``cmd_xlt_req_ready`` and ``xlt_cmd_rsp_valid``. The test
prints each figure as ``MEASURE <name> <value>`` and fails when the target is
missed. The set-ups below were fixed before any measurement.

Translation throughput
----------------------

Target: at least 0.85 translations per cycle.

- Preparation: 8,192 LPNs in 256 map pages are written and programmed, and the
  test waits until every ring slot is released, so every entry holds a PPA and
  the 256 pages are resident.
- Measured set: 100,000 one-page reads of LPNs drawn at random from those 8,192.
- DRAM: 80 cycles mean latency (uniform from 60 to 100), random stalls on AR and
  R on 6% of cycles, none on AW, W and B.
- Completion port and flash work port: ready withheld at random on 6% of cycles.
- Flash in fast mode: status 20 cycles after each read header, no die or
  channel limit. ``DIE_CAP`` is 15, so the die cap of the block is not what is
  measured.
- Figure: responses on ``xlt_cmd_rsp_valid`` divided by the cycles from the
  first to the last response of the measured set, inclusive.

Hit latency under misses
------------------------

Target: the median hit latency with misses is at most 1.2 times the miss-free
median, with at least 200 misses in flight.

- Preparation: ``DIRTY_WAYS`` is 0, so each dirty page is written back at once.
  600 miss pages get one written LPN each. Then 1,600 other pages are read
  once, so that the miss pages are evicted, and finally the 128 hit pages are
  read so they are resident. The first run used the reset value of
  ``DIRTY_WAYS``, and most miss pages then stayed resident and dirty, so only 86
  of the 600 planned misses reached flash. ``DIRTY_WAYS`` = 0 was added to the
  preparation for that reason, and nothing else in the set-up changed.
- Miss-free run: 1,200 one-page reads of random LPNs in the hit pages.
- Run with misses: 1,200 one-page reads, alternating between a random LPN of a
  hit page and the written LPN of a miss page not used before, so half of the
  requests miss on distinct map pages.
- DRAM at 80 cycles mean latency, backpressure as for the throughput test, and
  the flash model at scaled NAND timing with ``DIE_CAP`` at its reset value of 2.
- Latency is the cycles from the request accepted at mm_xlt
  (``cmd_xlt_req_valid`` and ``cmd_xlt_req_ready``) to its result
  (``xlt_cmd_rsp_valid``). Requests and results are matched by the ``ctx`` field
  that mm_cmd puts in the request and mm_xlt returns, together with the LPN.
- Misses in flight: at each cycle, the number of miss-page requests accepted and
  not yet answered whose latency ends above twice the miss-free median. The
  figure is the peak over the run. The test also prints the number of whole-page
  map reads the flash model served during the run.

Block unit GC tests
===================

The GC tests of ``dv/gtd_blk`` drive the GC, fence and epoch ports of mm_blk
from the harness. The harness keeps its own model of every superblock (stream,
live slots, valid count, erase count, state) and of the free pool and reserves
as erase-count multisets, and predicts each answer from it. Takes, deltas and
closes go through the ordinary ports. Block lookups, directory lookups, epoch
traffic and changing DRAM backpressure run alongside.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it checks
   * - ``gc_small``, ``gc_two_planes``
     - Rounds of: open superblocks of random streams, write up to 96 slots,
       close, pick a data, map or cold victim, empty it with decrements mixed
       with decrements of other closed superblocks, sometimes send a clear
       behind queued decrements, fence, erase. With the delta path quiet, the
       victim must be in the lowest non-empty bucket of its kind with the
       model's count, and the cold victim must have the lowest erase count.
       Half the picks run with decrements flowing, where the reported count
       must not be below the model. Every victim gets exactly one zero report
       (none if it was empty when picked), each take must get the erase count
       the model predicts (GC the highest, host and map the lowest), and each
       erased superblock must show its new erase count and a zero valid count
       in every block-table entry with its other fields kept. The test fails
       unless it saw relinks, concurrent picks, a zero report caused by a clear
       and takes that chose between different erase counts.
   * - ``gc_fence_small``
     - A read counted before the fence is held for 3,000 cycles, and the fence
       must not be met meanwhile. Once the read retires the fence must be met.
       Then twelve fences under random epoch traffic. At every fence done, no
       read of an epoch other than the current one, and none counted before the
       fence, may be outstanding.
   * - ``gc_reserve_small``, ``gc_reserve_two_planes``
     - The pool and both reserves are used up by GC and map takes. The first
       erased superblock refills the GC reserve, the second the map reserve,
       and only the third reaches the pool. GC and map takes then get them.
   * - ``gc_reset_small``
     - Reset at a random cycle in the middle of GC rounds, then format and
       further rounds with the full state check.

The bound checkers (``mm_blk_bucket_chk``, ``mm_blk_count_chk``,
``mm_blk_epoch_chk``) keep a shadow of every list membership. They flag a
superblock linked into a second list, an unlink from a list it is not in, a
neighbour pointer that leaves its list, a non-empty flag that disagrees with the
membership, any count operation other than the victim mark during a pick, a
valid count outside its range, and an epoch counter that underflows.

Design-review findings
======================

.. list-table::
   :header-rows: 1
   :widths: 10 46 44

   * - ID
     - Test
     - Release
   * - DR-01
     - ``top/release_fence_skew``
     - first
   * - DR-02
     - ``top/gc_map_superblock_load_race`` (planned)
     - second
   * - DR-03
     - ``top/gc_critical_watermark_misses`` (planned)
     - second
   * - DR-04
     - ``top/writeback_redirty``, ``xlt_mshr/writeback_redirty_evict``
     - first
   * - DR-05
     - ``top/translation_throughput``
     - first
   * - DR-06
     - ``top/reserve_full_drive_overwrite`` (planned)
     - second
   * - DR-07
     - ``top/gc_read_uncorrectable`` (planned)
     - third
   * - DR-08
     - ``top/power_cut_random``, ``top/power_cut_open_superblock``,
       ``top/power_cut_gc_reused_superblock`` (planned)
     - third
   * - DR-09
     - ``top/checkpoint_map_superblock_gc`` (planned)
     - third
   * - DR-10
     - ``top_default/range_default_geometry``
     - first
   * - DR-11
     - ``top/translation_throughput_badblocks`` (planned, factory bad blocks
       come with the format of a later release)
     - later
   * - DR-12
     - ``top/translation_throughput``
     - first
   * - R2-1
     - ``top/power_cut_stale_token``, ``top/power_cut_trim_record`` (planned)
     - third
   * - R2-2
     - ``top/checkpoint_flush_storm`` (planned)
     - third
   * - R2-3
     - ``top/power_cut_during_checkpoint`` (planned)
     - third
   * - R2-4
     - ``top/erase_fence_parked_miss`` (planned)
     - second
   * - R2-5
     - ``top/map_read_uncorrectable``, ``top/gc_victim_after_map_unc``
       (planned, GC part)
     - first, GC part second
   * - R2-6
     - ``top/power_cut_trim_after_buffered_write`` (planned)
     - third

The write-amplification test and the week of random overwrite come with GC in
the second release.

Results of the current landing
==============================

Every test listed in the ``tests.txt`` files was run by ``make test`` on the RTL
of this landing, with the seeds that ``scripts/run_tests.py`` derives from the
test names: 138 passed and none failed. The release proof ``top/mixed_200k``
was run by ``make proof`` on the same RTL and passed in 12,778,166 cycles. It
accepted 281,738 commands (640,541 pages written, 226,590 trimmed, 16,045
flushes) and read back every LPN through the command port. Its 489 map pages fit
in the map cache, so this run has no eviction or write-back. Those paths are
covered by ``top/cache_churn``, ``top/fresh_drive_misses`` and
``top/writeback_redirty``.

.. list-table::
   :header-rows: 1
   :widths: 40 18 22 20

   * - Figure
     - Measured
     - Target
     - Test
   * - Translation throughput
     - 0.8712 per cycle (100,000 results in 114,782 cycles)
     - at least 0.85
     - ``top/translation_throughput``
   * - Median hit latency, no misses
     - 95 cycles
     -
     - ``top/hit_latency``
   * - Median hit latency, half misses
     - 94 cycles (0.989 times)
     - at most 1.2 times
     - ``top/hit_latency``
   * - Peak misses in flight
     - 240
     - at least 200
     - ``top/hit_latency``

The first throughput runs measured 0.0555 per cycle. The DRAM arbiter counted a
read against its client whenever the client held the grant, also in a cycle in
which ``arready`` was low, so the count of the translation pipeline crept up to
its budget of 96 while only a few reads were outstanding. The arbiter now counts
a read only when it is pushed, and the ``mm_csr`` checker compares each count
with the reads outstanding at the AXI port, which catches the old fault in
``csr/csr_saturate`` and ``csr/csr_reset``.

The throughput margin is small. The remaining stalls come from the admission
limit of mm_xlt, which keeps the ring of outstanding lookups at most 96 entries
including returned entries that wait for in-order retirement at the head.
