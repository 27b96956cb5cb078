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
       read back in full. Built by ``make proof`` only.
   * - ``top_wide``
     - Same sources at the largest channel, way, plane and map-cache counts.
   * - ``top_mid``
     - Same sources in the middle of the parameter ranges. Built by ``make
       proof`` only.
   * - ``top_default``
     - Same sources at the default parameters, range checks only.
   * - ``top_gc``
     - Same sources at 128 superblocks, where the drive can be filled and
       overwritten many times. Holds the garbage-collection, reserve and
       wear-leveling tests, the write-amplification target and the week of
       overwrite.
   * - ``top_large_map``
     - Same sources at the ``top`` geometry with 4,096 superblocks, so that the
       map is almost seven times the map cache. Holds only the release proof
       with evictions, which runs outside CI.
   * - ``xlt_mshr``
     - mm_xlt with mm_mshr: tag pipeline, misses, coalescing, write-back,
       eviction races, release fence, uncorrectable map pages, GC lookups and
       swaps, location epochs and the cache limit.
   * - ``xlt_mshr_ref``
     - mm_xlt with mm_mshr against a reference model of the map: every protocol
       model case, DR-01, DR-04, coalescing, eviction races, uncorrectable map
       pages, random traffic at the small and default cache sizes.
   * - ``gtd_blk``
     - mm_gtd with mm_blk: directory lookups and updates, format, valid counts,
       free pool, reserves and remapping, map-page relocations, GC lookups,
       update done order, load epochs, and the GC side of mm_blk (buckets,
       victims, zero reports, clears, fences, epochs, erase step).
   * - ``fail``
     - mm_fail with mm_blk and the block-table DRAM model of ``gtd_blk``:
       spare choice per plane after the factory spares, remaps with a switch
       page, covered and refused second fails, ``SPARE_LIMIT``, erase fails,
       retire at the next erase, statistics, interrupt and journal events.
   * - ``alloc``
     - mm_alloc: program packing, summaries, padding, compare-and-swap and
       release order, GC slot and map-page relocation with the map hold, the
       superblock close after the last swap, the pad of the oldest
       unreleased slot, and the repeated program of failed slots with the
       stream hold and the planes left out.
   * - ``sched``
     - mm_sched: per-die queues, read priority, turns of host and GC reads, die
       cap, the GC throttle, descriptor build for reads, programs and erases,
       and status routing. The block lookup model answers in random order, and
       every program must reach the flash in the order its die and queue
       accepted it.
   * - ``gc``
     - mm_gc: data, map and wear-leveling victims, preemption, stale counts,
       uncorrectable GC reads, erase order and reset.
   * - ``cmd``
     - mm_cmd: command split, credits, completion descriptors, errors, flush
       order, location epochs, the ring epoch of each accepted write, trim
       records and the checkpoint of each flush.
   * - ``csr``
     - mm_csr: registers, interrupts, statistics and the DRAM arbiter with its
       seven clients, including the zero read budgets of mm_alloc and mm_ckpt.
   * - ``ckpt``
     - mm_ckpt: the journal writer and the checkpoint sequence, with seven
       producers, a DRAM model and a model of the record format (see `Journal
       unit bench`_).
   * - ``rebuild``
     - mm_rebuild_journal with mm_rebuild_jread: head, root and replay of
       journals built by a writer model, with a DRAM model (see `Rebuild unit
       benches`_).
   * - ``rebuild_token``
     - mm_rebuild_token: the token rule against a model, and rebuilt histories
       of one LPN (see `Rebuild unit benches`_).
   * - ``rebuild_apply``, ``rebuild_apply_full``
     - mm_rebuild_apply at a small and at the default geometry: random
       replayed events against a model of their effect on the directory, the
       block table, the trim list and the superblock states (see `Rebuild
       unit benches`_).
   * - ``rebuild_seq``, ``rebuild_seq_full``
     - mm_rebuild at 9 and at 64 map pages: random journals and flash
       contents through every step from the image load to the recount, with a
       model of mm_xlt (see `Rebuild unit benches`_).
   * - ``rebuild_swap``
     - mm_rebuild_swap with mm_rebuild_feed and mm_rebuild_token: scanned
       tokens and trim lists applied through a model of mm_xlt, with the final
       map checked against a model of the token and trim swaps (see `Rebuild
       unit benches`_).
   * - ``rebuild_count``
     - mm_rebuild_count in four passes and in one: random maps and
       directories, with the block-table counts checked against a tally of
       the map (see `Rebuild unit benches`_).
   * - ``common_blocks``
     - FIFO, skid buffer, arbiter, credit counter, priority encoder, the two
       RAM wrappers and the burst-fill writer (jobs of 1 to 7 and 1 to 40
       beats with random stalls, late write responses and responses for other
       IDs, checked for burst addresses and lengths, last beats and the done
       after the final response).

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
  a chosen map page, or the next host read of a chosen LPN. A setting adds a
  fixed delay to every program, in both modes, for a slow flash.
- **Erases and garbage collection in the flash model.** An erase (one beat)
  erases the block of each plane in its mask on its die, so every slot of it
  reads as erased and its page order starts again at page 0. An erase with an
  empty mask, a mask bit for a plane the geometry lacks, or a block field for
  a plane outside its mask is flagged. Before it erases, the model checks each
  slot. A data slot may not be the last programmed copy of its data id while
  the reference model says that the data id is the only value a read of its
  LPN may return (no write or trim of the LPN in flight, and the last one to
  complete wrote that data id). Slot 0 of a map plane page may not be the
  location that the directory in DRAM holds for its map page. Because the
  directory in DRAM may trail the on-chip copy of mm_gtd, such a slot counts
  as live only if the directory still names it 1,000 cycles after the erase
  and no copy of the same map page has been programmed there since. Erases are
  counted per physical block, and the erase count of a superblock is that of
  its least-erased block. The erase-count spread is taken over the superblocks
  that have been programmed at least once, since a reserve that has been held
  since the format is never worn. The wear-leveling spread is taken over those
  of them that are free (erased since their last program) or closed data
  superblocks (every die page programmed, opened by a data stream). A read
  whose ``dest`` lies in the GC buffer (``GC_BASE`` up to 2 x S + 256 KiB, see
  ``interface.rst``) is a GC read. A one-slot GC read copies the slot's data
  line unchanged into the frame, and a whole-page GC read may target a summary
  as well as a map page, because the model keeps the image of every summary
  slot it programs. A map page programmed from a GC buffer frame is a
  relocated copy and keeps the name of the image it was read from, while a
  write-back names a new image by the count of write-backs programmed so far,
  because two write-backs can carry the same stamp.
- **Faults in the flash model.** A fault rule fails the chosen planes of a
  program or erase that matches its stream, superblock, die and page, or of
  any match at a rate given in thousandths, for a set number of operations.
  The stream of a program is read from its slots: a data version that has been
  programmed successfully before is a relocation (GC stream), other data goes
  to the stream its write command chose, and map, summary and pad tokens name
  the rest. The slots of a failed plane are not written and are marked failed,
  so any later read of them is flagged. A block turns bad when the block
  accepts the status of its fail, and the model hands out spares in the order
  of those statuses, as mm_fail does. It expects a spare (block
  ``SUPERBLOCKS`` + k, the next unused one of the plane, factory spares
  counted) while the plane is below ``SPARE_LIMIT``, and otherwise the retire
  of the superblock (at once for an erase fail, at its next erase for a
  program fail). A program fail on the last page of a block, or on a spare
  that a program fail placed since the last erase of the superblock, is
  refused and counts as out of spares. A later fail of a block already left
  behind changes nothing. It flags a spare out of order or beyond the limit,
  any program into a retired superblock, any read or program of a block whose
  erase failed, and any read or program of a program-failed block after its
  superblock has been erased. The switch point of a program-failed block is
  the first page of its die and superblock that a program after the report
  puts on the spare or leaves the plane out of. A program of the old block at
  or above it is flagged, and so is an old block already holding such a page
  when the point is set. Programs below it may still arrive, because up to
  ``DIE_CAP`` programs per die can be in flight when the fail returns. A hook
  fails the next one-slot GC read of any LPN of a chosen set and then drops
  the set. Every later read of that slot is uncorrectable. Another fails the
  next whole-page GC read of any map page of a chosen set (DR-17), marks that
  map page lost in the reference model, and leaves the page unreadable, so a
  later load of the old copy also completes uncorrectable. A rule can be
  limited to pages below a given page, which keeps a random fail away from the
  end of a block where the switch page depends on how far the stream had
  handed out. A third hook fails the next whole-page GC read of the summary of
  a data superblock and leaves that page unreadable. A superblock whose
  summary page failed to program, was left out with its plane, or read
  uncorrectable has no summary, and GC must read the tokens of its slots
  instead. One-slot GC reads of such a superblock may therefore reach pads,
  erased slots and slots of failed programs, and the last two read
  uncorrectable. The first-release hooks, which fail the status of the next
  program or erase but let it take effect, are kept for ``top/program_fail``.
- **Power cut.** At the chosen cycle the flash model keeps its contents, marks
  every slot of a program that has arrived and not finished as failed, and
  drops its queued work and statuses. The DRAM image keeps the write buffer and
  the journal region and turns every other line into noise that differs from
  run to run. The front end keeps its ring slots that are not freed and its
  kept trims, drops every command in flight, and ``rst_n`` is asserted. The
  front end keeps a completed trim, with the count of ring slots allocated
  before it, until that many slots have been freed. The DRAM model notes the
  cycle of the write response of each 16-byte record slot of the journal.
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
  exactly one command done per accepted command. While ``rebuild_busy`` is
  high, no map page may be written back more than twice, and no map-stream take
  may wait 64 cycles with the map reserve and the free pool empty.

The front end flags a release of a write-buffer slot whose data has not been
programmed successfully (rule 4).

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

Allocation and greedy GC are modelled separately, at transaction level, from
the architecture (``dv/top/tb_top_gc_model.sv``). The model has the geometry of
the bench, with the summary slots left out of each superblock, and the front end
feeds it every write and trim page in the order the commands were accepted.

- The GC and map reserves are taken at format. A reserve that is used is
  refilled from the next erased superblock, GC first.
- The host-hot and host-cold streams take the free superblock with the lowest
  erase count, and stop when ``FREE_COUNT`` is at or below ``FREE_CRITICAL``.
  The GC stream takes the free superblock with the highest erase count at any
  level and opens its reserve only when the pool is empty.
- Whenever ``FREE_COUNT`` is below ``FREE_LOW``, GC takes the closed data
  superblock with the fewest valid slots. Otherwise, when the lowest erase
  count among closed data superblocks trails the highest among free ones by more
  than ``WEAR_THRESHOLD``, it takes the closed data superblock with the lowest
  erase count.
- A victim's live slots are relocated into the GC stream in slot order, and the
  victim is erased and returned to the pool.
- GC runs to completion after each host page, so the model never waits.

The map stream is not modelled, because the tests that compare with the model
keep every map page resident. The model counts host slots, GC slots, erases per
superblock, victims and wear-leveling swaps.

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
  of a plane page holding a map token of that map page, and to the newest image
  written back for it, either where the write-back put it or where GC moved
  it. The lost marker 0x7FFF_FFFE is accepted only for a map page whose
  relocation read the flash model failed.
- The block table in DRAM: the valid slots of all blocks must sum to the number
  of LPNs that the read-back found in flash plus four for each map page that has
  a flash copy. The slots that the entries of an uncorrectable map page pointed
  to stay counted as valid until GC clears and erases their superblock, so the
  model adds those of them that are still in flash.

Each LPN read back from flash, and each directory entry, must name a slot
that was programmed successfully, whose GC read did not fail, and that does not
lie on a block left behind by a fail.

Which map-cache slot holds a map page is internal to the block, so the audit
reads the entries of resident pages through the command port and not from the
cache image.

Outcome of a fault test
-----------------------

Before its audit, every test with fault rules compares the block with what the
flash model injected and reported:

- ``STAT_PROG_FAILS`` and ``STAT_ERASE_FAILS`` against the failed statuses
  sent, ``STAT_REMAPS`` against the failed blocks that had a spare left at
  their report, and ``STAT_RETIRED`` against the superblocks the model retired.
- ``IRQ_STATUS`` bits 3 and 4 against the failed statuses reported since the
  bits were last cleared, and bit 5 against the failed blocks left without a
  spare.
- The data of every failed plane, including a second fail of a block already
  left behind, must have been programmed again.
- ``irq`` must equal the OR of ``IRQ_STATUS`` AND ``IRQ_ENABLE``, with the
  test's enable and with bit 3, 4 or 5 enabled alone, and must be low with
  ``IRQ_ENABLE`` at 0. A write of 1 must clear bits 3 to 5, and a write to
  each of the four failure counters must clear it.

Journal check
-------------

After a power cut the test reads every record slot of the journal and sets it
against the journal monitor (see `Journal monitor`_), which saw every record
written since the format. A slot is valid when its kind is 1 to 13 and its
CRC-8 matches. The head is found as the interface specification describes,
including the first-lap rule. The tail is the start record of the latest
checkpoint whose last root part lies at or before the head. Then:

- Every record acknowledged before the cut must lie at or before the head, and
  every slot from the tail to the head must hold exactly the record that the
  monitor saw written there.
- Every trim page whose command done was accepted needs a ``JR_TRIM`` record of
  its LPN acknowledged by a write response before the command done was first
  offered. When an LPN was trimmed n times, the n-th trim, ordered by that
  cycle, needs n such records. A record older than the tail was dropped by a
  completed checkpoint, and the test counts it apart.
- Every directory and block-table change is judged against its record when
  it reaches DRAM, as in the journal tests, so every such change after the
  tail has its record in the region that survives.
- The superblock events seen at the flash port must appear, in order, among
  the ``JR_SB_OPEN``, ``JR_SB_CLOSE`` and ``JR_SB_ERASE`` records of the
  superblock acknowledged before the cut: each open (the first program since
  an erase, with the stream the port shows when the program holds data or a
  map page), each close (implied by a GC read of its summary), and each erase
  that was followed by another open.

Journal monitor
---------------

The journal and checkpoint tests follow the journal while it is written. The
DRAM model hands each write beat to the monitor in ``tb_top_journal_pkg`` when
it applies the beat, and each write response when it sends it, so the monitor
knows the cycle at which every record reached DRAM and the cycle at which its
response became visible to the block. Records are numbered from the format on,
and record n must lie in slot n mod N with sequence n mod 2^20. The monitor
decodes every field from the bit positions of ``interface.rst`` and takes no
type of ``mm_pkg`` for it. It derives the journal in use from the register
values the test wrote, with the clamp rules of the interface (R = W + 512, at
least R + 256 records, ``JOURNAL_HIGH`` at most N - R, ``CKPT_CLOSES`` of 0 as
1). It checks every record as it arrives:

- The format zeroes every slot of the journal in use before the first record,
  and no zero slot is written after it.
- A written record half has all 16 strobes set, a kind from 1 to 13 other than
  9, the CRC-8 of the interface, and no payload bit set above the fields of
  its kind.
- The fill counts from the tail, which is the start record of the latest
  checkpoint whose last root part was acknowledged. A trim or mark may not take
  it above N - R, other records except start and root not above N - 272, and
  start and root records not above N - 256. The monitor stops at the first cut,
  so it never sees the rebuild room in use.
- One checkpoint runs at a time, from its start record to the response of its
  last root part. Checkpoint numbers count from 0. Root part 0 lists no
  superblock and names an image, and later parts list five superblocks in every part but the last, with zeros past
  the count, at most eight parts in all.
- A root lists exactly the superblocks that the open, close and retire records
  show open at its start, plus those opened before its part 0. An open between
  two root parts may be listed or not. At most 16 opens, and 32 erase and
  erase-start records together, lie between a start record and the response
  of its root.
- A start names at least one cause, and each cause must hold: bit 0 a fill
  past N - R before it, bit 1 a fill at ``JOURNAL_HIGH``, bit 2 at least
  ``CKPT_CLOSES`` closes since the previous start record. Its version counter
  must lie above the version of every trim and mark written before it. When no
  checkpoint runs (or its root has just been acknowledged) and the fill is at
  ``JOURNAL_HIGH`` or ``CKPT_CLOSES`` closes have been written since the last
  start, a start must follow within 50 written records, which is the 16 of the
  interface plus the 34 that can be on their way to DRAM.
- Each ``JR_SB_ERASE`` carries the erase count of its superblock's previous
  erase record plus one, counting from 0 at the format.

The write-ahead rule is checked on DRAM. The monitor keeps the value of every
directory and block-table entry from the end of the format, and judges each
change when the DRAM model applies it:

- A directory entry that changes to a PPA needs a ``JR_DIR_DELTA`` of its map
  page with that PPA, and one that changes to the lost marker a
  ``JR_MAP_LOST`` with the old entry, acknowledged at or before that cycle.
  The bench exempts a relocation by GC: the flash slots of the old and the new
  entry both hold map tokens of the page with the same stamp. While a rebuild
  runs it also exempts a change to a PPA, and a change to the lost marker
  from a copy whose load the flash model answered uncorrectable.
- A block-table entry whose erase count changes needs a ``JR_SB_ERASE`` of its
  superblock with that count, and its bits 36:0 may then only lose the switch
  page of a named spare. Any other change of bits 52:0 needs a ``JR_REMAP`` of
  the block with the new bits 36:0. Valid counts are not checked.
- An erase descriptor that mm_gc sends to mm_sched needs a
  ``JR_SB_ERASE_START`` of its superblock acknowledged at or before that
  cycle and written after the last ``JR_SB_ERASE`` of it.
  ``top_gc/journal_write_ahead`` fails when it checks no descriptor.

Each flush is checked when its command done arrives: every record written
before the flush was accepted must have been acknowledged by the cycle the
done was first offered. Erase descriptors that arrive between the accept and
that offer are counted.

At the end of a test the journal must go quiet (no record for 3,000 cycles,
every record acknowledged and no checkpoint running), and then:

- ``JOURNAL_FILL``, ``STAT_CHECKPOINTS`` and ``STAT_JOURNAL_RECORDS`` must equal
  the fill, the acknowledged roots and the acknowledged records of the monitor,
  no trigger may be left without its start, every root must be acknowledged,
  and ``IRQ_STATUS`` bit 6 must be clear.
- The n-th trim page of an LPN, ordered by the cycle its command done was
  offered, needs n trim records of the LPN acknowledged before that cycle.
  Each LPN must have exactly as many trim records as completed trim pages, and
  no trim version may repeat or equal the version of a data slot.
- Every run of programs of a superblock after an erase must have an open
  record written after that erase and acknowledged before its first program
  reached the flash port.
- R2-3 against the flash model. A superblock whose first program since its
  erase arrived before part 0 of a root was written, and which had not yet
  received all DIES x PAGES_PER_BLOCK programs when the start record was
  written, must be listed in that root, unless its open record follows the root
  in the journal.
- A root that names an image must point at a slot holding image slot 0.

The monitor has its own bench, ``journal_monitor/self_test``, which feeds it
hand-made streams with a CRC computed byte-wise from a table. A well-formed
stream (open, trim, close, a start on closes, an erase and a remap each
acknowledged before its block-table write, and a two-part root) and trims up
to N - R must pass without a failure. Each of 15 faulty streams must be
flagged: a block-table erase count with no erase record or ahead of its
acknowledge, a remap written with another spare than its record, a wrong
erase count, a stream in an erase record, starts that name JOURNAL_HIGH or
the reserve below them, a start version not above a trim, a first checkpoint
numbered 1, a root part 0 with a count, 17 opens in one checkpoint, no start
52 records after a close trigger, a trim past N - R, a ``JR_BLK_DELTA`` and a
wrong check. The register rules are compared with the figures of
``interface.rst``. The directory judge and the flush check sit in the
top-level bench and are not covered by it. The self-test runs in
``make proof`` and not in CI, because its bench takes about 150 CPU seconds to
build for a run of under a second, and the monitor changes only with the
journal format.

With the journal wiring and the value-carrying records merged (before the
directory records of mm_gtd), ``checkpoint_flush_storm`` and
``journal_monitor/self_test`` pass. The other journal tests fail as listed in
``dv/known_failures.txt``, each on the missing ``JR_DIR_DELTA`` records and
most also on the position of the erase count in ``JR_SB_ERASE``. Each ran
under 30 CPU-seconds.

Image monitor
-------------

``dv/top/tb_top_image_monitor.sv`` follows the checkpoint images. It watches
the flash work and status ports and takes the records of the journal monitor,
so a test turns it on together with ``journal_watch``. The journal monitor
also hands it every change of a directory or block-table entry in DRAM, with
its cycle, and the monitor keeps that history from the format on.

A checkpoint superblock is one whose latest ``JR_SB_OPEN`` carries the
checkpoint flag, until its ``JR_SB_ERASE``. At the flash ports the monitor
checks the following:

- Every slot programmed into a checkpoint superblock carries token kind 3,
  with id 0x7FFF_FFFF (image slot) or 0 (pad). A token of kind 3 outside a
  checkpoint superblock must be a pad, and every pad, wherever it lies, must
  carry id 0, version 0 and source frame 0.
- The monitor copies the 4 KiB source frame of each image slot when the
  program arrives, which is the earliest moment a channel controller may read
  it.
- No read reaches a checkpoint superblock, so it is never read as a GC
  victim, neither for its summary nor for a relocation.
- No erase reaches a checkpoint superblock that holds the live image (named
  by the latest acknowledged root) or an image slot programmed since the
  start record of the running checkpoint. The image before the live one is
  therefore kept until the root of the newer image is acknowledged.

In the journal, a close record of a checkpoint superblock must carry the
checkpoint flag, and no other close record may carry it. At the acknowledge of
every root the monitor checks the image that part 0 names:

- Part 0 names an image (0x7FFF_FFFF fails), at the first slot of a program
  unit, and all D + B slots of the image lie in one checkpoint superblock that
  has not been erased since.
- Image slot i lies at the named PPA plus i, carries version i and was
  sourced from ``DIR_BASE`` + i x 4,096 for i below D and from ``BLK_BASE`` +
  (i - D) x 4,096 after that. It arrived after the start record was written,
  and its program status was accepted without a fail before root part 0 was
  written. The slots after the image in its last unit are pads.
- Each directory entry and each block-table entry (bits 52:0, since valid
  counts are never taken from an image) in the copied frame is judged against
  the history. The last record written before the start record that sets the
  entry (``JR_DIR_DELTA``, ``JR_MAP_LOST``, ``JR_SB_ERASE`` or ``JR_REMAP``)
  must have reached DRAM before the slot arrived. From the later of that cycle
  and the start record, any value the entry held up to the arrival is
  accepted, because J4 lets a change journaled after the start be in the
  image. A map-page relocation by GC, which has no record, is accepted the
  same way.

At the end of a test, once the journal is quiet, every acknowledged root must
have been judged, the test must have seen its least number of good images, and
every checkpoint superblock other than the one that holds the live image must
have been erased (R2-2).

For the tests of grown bad blocks, a test hands the monitor the blocks and
superblocks that the specification calls bad after a format that keeps them.
Any program or erase of one of them is then flagged.

Image and kept-bad-block tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests run on ``top_gc`` in fast flash mode with the journal monitor and the
image monitor on. At this geometry an image is one directory slot and one
block-table slot, and a program unit holds four slots, so a checkpoint
superblock takes 64 images. A ``JOURNAL_HIGH`` of 8 lets a few trims start the
next checkpoint, and the checkpoints stop when the traffic does. Fault rules on
the pads stream of the flash model, limited to the checkpoint superblock,
reach the image programs only.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``image_mixed_traffic``
     - Random reads, writes, trims and flushes over ten superblocks of LPNs
       with the raised GC watermarks and ``CKPT_CLOSES`` = 2. At least four
       good images, then the journal end checks and the audit. In CI the
       traffic is 1,500 commands (``+commands=1500``), and the 3,000 of the
       full run are ``image_mixed_traffic_full`` in ``suite=long``. The CI run
       took 10 checkpoints, printed as ``EVENT checkpoints`` (need 4), in
       164,000 cycles (12 CPU s), against 243,000 cycles (21 CPU s).
   * - ``image_rollover``
     - Trims and writes until 68 roots are acknowledged, so the images fill a
       checkpoint superblock. The image that finds no unit left starts a new
       superblock, and the old one must be erased. ``image_rollover_twice``
       in ``suite=long`` fills two (``+rollovers=2``). At ``top_gc`` an image
       fills one unit exactly, so the image that does not fit finds no unit
       left at all.
   * - ``image_check_program_fail``
     - One plane of an image program fails once the first checkpoint
       superblock is open. The image must be written again and a later root
       must name the copy that completed. The fail outcome is compared with
       the counters.
   * - ``image_check_program_fail_no_spare``
     - The same with ``SPARE_LIMIT`` = 0, so the image goes to a new
       checkpoint superblock and the old one must be marked for retirement.
   * - ``image_check_erase_fail``
     - One plane of the first checkpoint superblock fails its erase, which
       comes after 64 images. The fail outcome is compared with the counters.
   * - ``image_check_gc_pressure``
     - Writes, trims and checkpoints at the raised GC watermarks. A checkpoint
       superblock holds no valid slot, so it would be the first victim of a
       greedy choice. At least 20 victims and one closed checkpoint superblock
       are needed.
   * - ``keep_bad_format``
     - Eight factory bad blocks, then a program fail with a spare, an erase
       fail with a spare and a program fail on the last page (a refused remap
       that marks the superblock) under traffic. A reset follows, and a
       start-up whose format sets ``CTRL`` bits 1 and 2 with
       ``BAD_TABLE_COUNT`` = 0. The block table must hold every block the
       bench knows to be served by a spare as remapped with that spare at
       switch page 0, every other entry fresh, and the retired bit in at least
       one entry of each retired superblock. ``FREE_COUNT`` must be its value
       after the first format less the retired superblocks. After it, a
       program fail must take the next spare above the kept ones, no program
       or erase may reach a failed block or a retired superblock, no retired
       superblock may be opened, and a full read-back ends the test.
   * - ``keep_bad_then_plain_format``
     - As ``keep_bad_format``, then a reset and a format with ``CTRL`` bit 2
       clear and the factory table listed again. The grown bad blocks are
       forgotten, so the table must hold the factory spares only and
       ``FREE_COUNT`` must be back at its first value. A new program fail must
       take the first spare after the factory ones, which an earlier fail may
       have used. A full read-back ends the test.

The last two tests turn off the judging of roots and pad tokens, so that they
fail on the keeping of bad blocks only. Every ``JR_REMAP`` of them must name
the spare that the flash model handed out for that position, which it takes in
the order of the fail statuses and keeps counting across a kept format. A
``JR_REMAP`` with the retired bit names no new spare and is accepted for a
superblock that the flash model holds marked or retired. The reset before each
later format clears the retire marks of mm_blk and the spare counts of mm_fail,
so the format must find both in the old table. The bench takes the flash as
erased by software before each format and keeps what it knows of bad blocks
only across a kept format.

Results of the image and kept-bad-block tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We ran the tests with ``scripts/run_tests.py`` on the ``top_gc`` build of this
branch, with the images and the kept bad blocks of the designers merged. The
CPU seconds are those of the run.

.. list-table::
   :header-rows: 1
   :widths: 34 50 16

   * - Test
     - Result
     - CPU s
   * - ``image_mixed_traffic``
     - 12 good images, 6,228 entries judged, fails on pad tokens
     - 21
   * - ``image_rollover``
     - 70 good images, one checkpoint superblock closed and erased, fails on
       pad tokens
     - 13
   * - ``image_check_program_fail``
     - one failed image unit, the image written again in the same superblock
       on the spare, 9 good images, fails on pad tokens
     - 3.0
   * - ``image_check_program_fail_no_spare``
     - the image moved to a new checkpoint superblock, the old one erased and
       retired, 9 good images, fails on pad tokens
     - 3.2
   * - ``image_check_erase_fail``
     - the erase of checkpoint superblock 4 failed on die 1 and took spare
       128, 73 good images, fails on pad tokens
     - 15
   * - ``image_check_gc_pressure``
     - 26 GC victims, none of them a checkpoint superblock, 70 good images,
       fails on pad tokens
     - 20
   * - ``keep_bad_format``
     - passed, 9 remapped entries and one retired superblock kept
     - 24
   * - ``keep_bad_then_plain_format``
     - passed, 8 factory entries after the plain format, 4 remaps in order and
       one retired bit
     - 44

Against the RTL without images, every root named no image and the three fault
tests found no checkpoint superblock, as expected. The ``top`` geometry was not
run.

To see that the content check can fail, we ran ``image_rollover`` once on a
copy of the bench whose monitor flipped the lowest erase-count bit of block 0
in the copied frame of checkpoint 5 and bit 3 of the directory entry of map
page 0 in that of checkpoint 9. The monitor flagged both images and judged the
other 68 good.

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
     - 4,216 (2 map pages)
   * - ``top_wide``
     - 32
     - 8
     - 4
     - 16
     - 16
     - 65,536
     - 65,456 (16 map pages)
   * - ``top_mid``
     - 8
     - 4
     - 2
     - 64
     - 256
     - 4,096
     - 3,561,676 (870 map pages)
   * - ``top_default``
     - 16
     - 8
     - 4
     - 256
     - 4,096
     - 65,536
     - 1,875,000,000
   * - ``top_gc``
     - 4
     - 1
     - 1
     - 16
     - 128
     - 1,024
     - 27,417 (7 map pages)
   * - ``top_large_map``
     - 4
     - 2
     - 4
     - 64
     - 4,096
     - 1,024
     - 28,465,561 (6,950 map pages)

Logical pages are 85% of the data slots (superblock slots less the summary
units), rounded down. At ``top_small`` and ``top_gc`` a superblock has 256 slots,
of which one program unit of four slots holds the summary, which leaves 252 data
slots. The ``top`` map of 3,475 pages is more than three times the map cache, so
random traffic evicts and writes back all the time. The ``top_large_map`` map of
6,950 pages is 6.8 times the map cache.

CI builds four of these geometries: ``top``, ``top_gc``, ``top_wide`` and
``top_default``. ``scripts/run_tests.py`` builds only the benches that the
selected suite runs, so ``top_small``, ``top_mid`` and ``top_large_map``, whose
tests are all in ``suite=long``, are built by ``make proof`` alone. The four
builds cover the range as follows:

- Channels 4 (``top``, ``top_gc``), 16 (``top_default``) and 32 (``top_wide``).
- Ways 1 (``top_gc``), 2 (``top``) and 8 (``top_wide``, ``top_default``).
- Planes 1 (``top_gc``) and 4 (``top``, ``top_wide``, ``top_default``).
- Map-cache slots 1,024 (``top``, ``top_gc``) and 65,536 (``top_wide``,
  ``top_default``).

Every parameter is thus simulated at both ends of its range, and the field
widths that follow from it take their smallest and largest values. The middle
values of ``top_mid`` (8 channels, 4 ways, 2 planes, 4,096 slots) are not
simulated at the top level in CI. ``make lint`` and ``make elab`` still process
the ``top_mid`` and ``top_small`` parameter sets of ``syn/builds.txt``, and the
``gtd_blk`` tests at ``+geometry=two_planes`` run the block table with two
planes in CI.

``top_small`` was the bench where the whole drive is filled and read back. Its
geometry differs from ``top_gc`` only in the superblock count (32 against
128), so its two tests with a whole-drive check run in ``top_gc`` instead:
``top_gc/mixed_small`` is the same test, and ``top_gc/fill_drive`` raises
``FREE_LOW`` to 120 and ``FREE_CRITICAL`` to 119 (``+free_low``,
``+free_critical``), so that the pool reaches the critical watermark after
1,792 pages (7 superblocks) rather than after the whole drive.
``top_gc/fill_drive_full`` in ``suite=long`` keeps the earlier watermarks of
105 and 104, which reach it after 5,040 pages (20 superblocks).
``top_small/smoke`` adds no check that ``top_gc`` lacks.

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

Two delays can be added to programs in either mode: ``program_extra`` to every
program, and ``map_program_extra`` to the programs of the map stream only. In
fast mode the map programs with an added delay complete on a queue of their
own, so they do not hold back the programs of other streams.

Garbage-collection bench
------------------------

``top_gc`` has 128 superblocks of 252 data slots and 7 map pages. By the
reserve argument of the architecture, ``MAP_VICTIM_MIN`` is 1 at this geometry
(28 live map slots are fewer than the 252 data slots of a superblock), so the
critical watermark must be at least 3. The tests set ``FREE_CRITICAL`` to 3 and
``FREE_LOW`` to 5 by register writes. Several directed tests raise the
watermarks instead, to 104 and 105, or raise ``FREE_LOW`` alone to 105, so
that a drive of a few thousand LPNs already runs GC and the test stays short. The bench
computes both floors from its parameters and fails a test whose watermarks
break them.

Tests that shrink the map cache do so with ``CACHE_LIMIT`` (0x0001 for one
slot, 0x0002 for two), and say so below. All GC tests use the fast flash mode
except where a phase at scaled NAND timing is named.

Write amplification
~~~~~~~~~~~~~~~~~~~

Write amplification is (H + G) / H over a window of host writes, where H counts
the data slots programmed by the host streams and G the data slots programmed by
GC. Pads, summaries and map-stream slots are left out. For the RTL both are
counted from the slot beats of programs on the flash work port. A data token
whose version has not been programmed before is a host slot, and one whose
version has is a relocated slot, because a relocation keeps the version of the
data it carries. For the model they are its host and GC placements.

The window opens when the host slot count reaches a mark and closes at a second
mark, the same two marks for the RTL and for the model.

``gc_write_amplification`` writes half of the data slots (16,128 LPNs) in
order, then random one-page writes, 80% of them to the first fifth of those
LPNs, with at most 64 commands in flight. ``PAD_TIMEOUT`` is 65,535 and
``WEAR_THRESHOLD`` 65,535, so no pads and no wear-leveling swaps enter the
window. With the whole warm-up the window opens at host slot 44,352, about
14,000 host slots after GC first runs. In CI the warm-up is 18,144 host slots
(``+warm_up_slots=18144``), so the window opens at host slot 34,272, about
4,000 host slots after GC first runs, and closes 8,064 host slots later
(``+window_slots=8064``). ``gc_write_amplification_full_window`` in
``suite=long`` keeps the earlier CI length, a warm-up of 22,176 host slots and a
window of 12,096, and ``gc_write_amplification_full`` runs the whole warm-up
and a window of 24,192 host slots to host slot 68,544. The figure over 12,096
host slots that the README quotes is measured by ``make proof`` with
``gc_write_amplification_full_window``.
The test
prints ``MEASURE write_amplification_rtl``, ``MEASURE
write_amplification_model`` and their ratio, and fails when the ratio is
outside 0.97 to 1.03.

Half of the data slots are used because at that fill the figure hardly depends
on how many superblocks sit in the pool, which the RTL, running GC alongside the
host, and the model may differ on by one. Near a full drive one superblock more
or less moves the figure by several percent. The skew makes the greedy choice
matter, since under uniform writes an oldest-first choice gives nearly the same
figure.

Simulated week
~~~~~~~~~~~~~~

A simulated day is one overwrite of the whole logical capacity (27,417 pages
written), and a week is seven days after the drive has been filled once.
``gc_week`` writes random commands of 1 to 8 pages, with 20% reads, over the
whole drive. After each day it waits for the drive to be quiet and runs the
audit over the whole drive. ``WEAR_THRESHOLD`` is 8. It prints the write
amplification of the RTL and of the model over the whole run, and fails when
the erase-count spread passes 8 plus the margin of 2.

Erase-count margin
~~~~~~~~~~~~~~~~~~

The erase-count spread may pass ``WEAR_THRESHOLD`` by at most 2. A swap is
taken only when the pool is not low, and it moves one cold superblock at a
time, so the reference model, which runs GC at once, already reaches the
threshold plus one on the ``wear_leveling`` workload. One more erase is allowed
for a swap still in progress in the RTL. On a drive whose cold data fills most
superblocks the swaps cannot keep up, which is why ``wear_leveling`` fills only
half of the data slots with cold data.

Run times
~~~~~~~~~

On the RTL without GC, the fill phase of ``gc_write_amplification`` wrote
31,028 pages in 500,000 cycles and ran about 14,000 cycles per CPU second. From
that rate and the slot counts of the reference model, the CI tests of
``top_gc`` need between 0.3 and 2.5 million cycles each, which is up to 3
CPU-minutes, and their watchdogs allow about twice that.
``reserve_full_drive_overwrite`` needs about 450 superblock erases with map
traffic on top, and ``gc_week`` about 1.5 million programmed slots, so both are
in ``suite=long`` and run by ``make proof``. These figures are estimates until
the tests run on the GC RTL.

Several tests of ``top_gc`` run shortened in CI and keep their full run in
``suite=long`` as ``<name>_full``. The CI line keeps the test's name, and with
it the run seed that ``scripts/run_tests.py`` derives from the name, so up to
its stop the short run repeats the run that passed before the cut. A
``_full`` line runs on another seed. A shortened test prints a line ``EVENT
<name> <count> need <minimum>`` for each event it must meet, and fails when a
count is below its minimum. With ``+event_stop`` a test ends its traffic once
its event has been met, and then drains and audits as usual. The Tests table
gives the length and event of each shortened run, measured with
``scripts/run_tests.py --name`` on the RTL of this landing. The CPU seconds of
one run varied by about a tenth with the load of the machine, so the cycles
are the figure to compare.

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
     - 2,000 random reads, writes, trims and flushes of 1 to 256 pages over the
       first 200,000 LPNs, up to 64 commands in flight, backpressure on every
       port (``+commands=2000``, 4,000 without it).
     - overlapping commands on one LPN, read of an LPN in flight, release after
       a read from write buffer, command done with action
   * - ``fresh_drive_misses``
     - Reads and writes spread so that every first access of a map page misses,
       over 200 map pages (``+rounds=200``), then reads of the same pages.
       ``STAT_MAP_MISSES`` must reach the round count, and at least 50 map
       loads of written-back pages must come before the audit. In CI the map
       cache is one set of 16 ways (``+small_cache``), so the first pass
       writes pages back after 16 pages instead of after 1,024, and the
       second pass ends at the 50th such load (``+event_stop``).
       ``fresh_drive_misses_full`` in ``suite=long`` uses the whole cache,
       1,500 rounds and both whole passes.
     - miss on a never-written page, miss on a written-back page
   * - ``cache_churn``
     - 1,600 random writes and reads (``+commands=1600``) over the whole map
       with ``DIRTY_WAYS`` = 2, so write-backs and evictions run all the time.
       At least 200 write-backs and 10 map loads of written-back pages must
       come before the audit. In CI the map cache is one set of 16 ways
       (``+small_cache``), and the commands are sent in parts of 50 and stop
       once both counts are met (``+event_stop``). ``cache_churn_full`` in
       ``suite=long`` runs 3,000 commands with the whole cache.
     - write-back started, eviction, miss on an evicted page
   * - ``coalescing``
     - Sixteen map pages get a written LPN and are pushed out of the cache
       (``DIRTY_WAYS`` = 0, then other pages are loaded). Then 24 reads go to
       each of them back to back. There may be at most one flash load per
       page, and at least 12 of the 16 must be loaded. In CI the cache is one
       set of 16 ways (``+small_cache``) and 200 other pages are loaded
       (``+evict_pages=200``). ``coalescing_full`` in ``suite=long`` keeps the
       whole cache and loads 1,500.
     - several waiters on one miss, loads seen
   * - ``trim_loading_page``
     - Trims and reads across a map page that is still loading, with the
       set-up and the load count of ``coalescing``, and ``trim_loading_page_full``
       in ``suite=long`` in the same way.
     - trim waiting on a miss
   * - ``reset_midtraffic``
     - Reset during mixed traffic, then a command in the first cycle that the
       command port is ready after the new start-up. Checks that no port accepts
       during reset and nothing from before the reset comes back. After the
       reset, 1,000 mixed commands (``+commands=1000``) run before the audit,
       and ``reset_midtraffic_full`` in ``suite=long`` runs 2,000.
     - reset with commands, reads and programs in flight
   * - ``host_read_uncorrectable``
     - An injected uncorrectable host read completes the command with
       ``ST_UNCORRECTABLE``, sets ``UNC_LPN`` and the interrupt.
     - uncorrectable host read
   * - ``map_read_uncorrectable``
     - An injected uncorrectable map-page read. Every waiter completes
       uncorrectable, later reads of the page's LPNs do too, and writes and
       trims of them then work. ``CACHE_LIMIT`` leaves one set of 16 ways, so
       the 200 eviction reads (``+evict_pages=200``) push the page out whatever
       way the replacement picks. The specification fixes no replacement order,
       and with the whole cache the page survived about half of the runs.
       ``map_read_uncorrectable_full`` in ``suite=long`` makes 1,500 eviction
       reads.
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
       by ``DIRTY_WAYS`` = 0 (at least 8), then eviction, and a read of each
       of the four pages, of which at least one must load from flash. CI uses
       ``+small_cache`` and 200 eviction reads as ``coalescing`` does, and
       ``writeback_redirty_full`` in ``suite=long`` the whole cache and 1,500.
     - update during write-back
   * - ``oldest_slot_pad``
     - ``PAD_TIMEOUT`` is 65,535. A one-page hot write is sent into an idle
       drive, and then another while cold writes of 32 pages keep arriving. Its
       slot holds the oldest place in the ring from a partial unit, and its
       release must come within 16,384 cycles (a quarter of the timeout) of the write. Both pages are read
       back.
     - release of the oldest slot, cycles printed as ``MEASURE``
   * - ``map_victim_pads``
     - ``FREE_LOW`` = ``SUPERBLOCKS`` - 2, so GC relocates full superblocks
       from the first take on, with ``DIRTY_WAYS`` = 0, ``PAD_TIMEOUT`` = 64
       and one-page writes over 16,352 LPNs spread over the map until two map
       victims have been picked. Data relocations then hold a frame in every
       group below the map groups while a map victim runs. The map-stream
       programs that hold a relocated map page may carry at most 12 pads for
       each map victim, and every LPN must read back.
     - map victim beside a busy data lane, printed as ``EVENT map_victims``
       (need 2) and ``EVENT map_lane_crowded_cycles`` (need 1)
   * - ``translation_throughput``
     - The throughput target (see `Targets`_).
     - measured figure
   * - ``translation_throughput_badblocks``
     - The set-up of ``translation_throughput`` with one factory bad block in
       each of superblocks 0 to 7 (one block in 32, above the usual factory
       rate), listed before the format, so part of the measured data sits in
       spares. It must reach 0.85 per cycle, and some measured reads must reach
       a spare.
     - remapped lookups under load, figure printed as ``MEASURE``
   * - ``factory_bad_blocks``
     - 32 bad blocks, four in each of superblocks 0 to 7 over different dies
       and planes with up to four in one plane, placed in the bad-block table
       before the format. Then 1,000 mixed commands of 1 to 256 pages over the
       first 200,000 LPNs (``+commands=1000``) and an audit. The flash model
       fails any read, program or erase of a listed bad block, and of a block
       past the superblocks that is not the spare the bench expects for it. At
       least 32 flash operations must reach a spare. ``factory_bad_blocks_full``
       in ``suite=long`` runs 2,000 commands.
     - spare accesses, audit with remapped PPAs
   * - ``bad_table_2pct``
     - A bad-block table of 2% of the blocks (1,311 of 65,536), drawn at random
       over the whole drive in random order, then two entries that repeat
       earlier ones and two outside the geometry. After the format every
       block-table entry is compared with the spares the bench expects, and
       1,200 mixed commands of 1 to 64 pages over the first 200,000 LPNs
       follow, with an audit. GC does not start at this geometry in a CI run,
       so ``top_gc/gc_bad_table_2pct`` covers it.
     - format over a DRAM table, spare accesses, audit
   * - ``translation_throughput_badblocks_2pct``
     - The set-up of ``translation_throughput`` with one bad block in every
       superblock (3.1% of the blocks), in random order. It must reach 0.85
       per cycle, and at least 2% of the measured reads must reach a spare.
     - remapped lookups under load, figure printed as ``MEASURE``
   * - ``hit_latency``
     - The hit-latency target (see `Targets`_).
     - measured figures
   * - ``writeback_pass_reads``
     - One LPN written in each of 900 map pages, so that most of the 1,024
       cache ways are dirty, then reads of those LPNs with up to 64 in flight.
       After a window of 40,000 cycles of reads alone, ``JOURNAL_HIGH`` is
       written 0 and back, which starts one checkpoint. The pass must write
       back at least one page and answer translations while it runs, and
       every page must read back.
     - pass cycles and translation rates printed as ``MEASURE``
   * - ``mixed_200k``
     - The release proof: 200,000 mixed commands of 1 to 256 pages over the
       first 2,000,000 LPNs against the model, up to 256 in flight, with
       backpressure on every port. Nine in ten commands have 1 to 8 pages and
       one in fifty may reach 256. The flash model runs in fast mode, because
       at scaled NAND timing the page reads alone would take hours of
       simulation.
     - all of the above
   * - ``top_large_map/mixed_evictions``
     - The release proof with evictions: 200,000 mixed commands of 1 to 256
       pages over the whole drive, with the other settings of ``mixed_200k``.
       The test counts the map pages that the commands touched, which must be
       at least four times ``CACHE_SLOTS``. After the traffic it prints
       ``STAT_MAP_MISSES``, ``STAT_WRITEBACKS`` and the whole-page map loads
       that the flash model served, and fails if any of them is zero. Then the
       audit runs. ``+commands`` sets a shorter run.
     - miss, eviction, write-back and reload under mixed traffic
   * - ``top_small/smoke``
     - Smoke at the smallest geometry, in ``suite=long``.
     -
   * - ``top_small/fill_drive``, ``top_gc/fill_drive``
     - Writes until the pool reaches the critical watermark. Later writes wait,
       pool empty is raised, reads still complete, and the full read-back
       passes. The ``top_small`` line is in ``suite=long``. The ``top_gc``
       line raises the watermarks to 120 and 119, and ``fill_drive_full`` in
       ``suite=long`` to 105 and 104. The status bit is printed as ``EVENT
       pool_empty_status`` (need 1).
     - pool empty interrupt, write waiting for a superblock
   * - ``top_small/mixed_random``, ``top_gc/mixed_small``
     - 800 mixed commands of 1 to 16 pages, few enough that the drive does not
       fill, then the full read-back of the drive. The ``top_small`` line is in
       ``suite=long``.
     -
   * - ``top_wide/smoke``
     - Smoke at 32 channels, 8 ways, 4 planes, 64K cache slots.
     -
   * - ``top_gc/gc_write_amplification``
     - The write-amplification target (see `Write amplification`_) over a
       window of 8,064 host slots, after a warm-up shortened to 18,144 host
       slots (``+warm_up_slots=18144 +window_slots=8064``). It ran 3,023,000
       cycles (188 CPU s) and gave 1.1786 against the model's 1.1657 (ratio
       1.0111), with 1,440 relocations in the window.
     - relocations in the window, printed as ``EVENT window_relocations``
       (need 1)
   * - ``top_gc/gc_write_amplification_full_window``
     - ``gc_write_amplification`` with a warm-up of 22,176 host slots and a
       window of 12,096, in ``suite=long``. It was the CI line of the landing
       before, which ran 5,434,000 cycles (402 CPU s) and gave 1.1954 against
       the model's 1.1802 (ratio 1.0128).
     - as ``gc_write_amplification``
   * - ``top_gc/gc_write_amplification_full_warm_up``
     - The window of 12,096 host slots after the whole warm-up, in
       ``suite=long``. It gave 1.2006 against 1.1884 (1.0103) in 7,129,000
       cycles (512 CPU s).
     - as ``gc_write_amplification``
   * - ``top_gc/gc_write_amplification_full``
     - ``gc_write_amplification`` over the window of 24,192 host slots after
       the whole warm-up, in ``suite=long``.
     - as ``gc_write_amplification``
   * - ``top_gc/gc_overwrite``
     - The drive is written in full, then random writes of 1 to 8 pages over
       the whole drive, with 30% reads, until 64 superblock erases have been
       counted (``+superblock_erases=64``). ``STAT_ERASES`` must match the
       erases the flash model saw, and the audit reads back the whole drive.
       It ran 879,000 cycles (73 CPU s) and counted 89 superblock erases,
       where erasing every superblock once took 3,745,000 cycles (285 CPU s).
     - victim, relocation, erase, superblock reuse, printed as ``EVENT
       superblock_erases`` (need 64), ``victims`` and ``relocated`` (need 1)
   * - ``top_gc/gc_overwrite_full``, ``top_gc/gc_overwrite_twice``
     - ``gc_overwrite`` until every superblock has been erased at least once
       (``+erase_rounds=1``) or twice (``+erase_rounds=2``), in
       ``suite=long``.
     - as ``gc_overwrite``, with ``EVENT least_erased``
   * - ``top_gc/gc_host_overwrite_during_copy``
     - ``FREE_LOW`` raised, 3,024 LPNs. Each one-slot GC read seen on the flash
       work port is answered at once by a host write of its LPN, 600 times. The
       host write must win, and ``STAT_LOST_SWAPS`` must not be zero.
     - relocation swap lost to a host write
   * - ``top_gc/gc_bad_table_2pct``
     - A bad-block table of 2% of the blocks (11 of 512) with the repeated and
       out-of-range entries of ``top/bad_table_2pct``, checked after the format
       in the same way. ``FREE_LOW`` raised, 3,024 LPNs written and then 6,000
       random commands of 1 to 4 pages with 20% reads. Victims and relocations
       must be counted, ``STAT_ERASES`` must match the flash model, some
       operations must reach a spare, and the audit reads back every LPN.
     - GC, erases and relocations over factory spares
   * - ``top_gc/gc_flush_critical``
     - Raised watermarks, 3,780 LPNs under random writes. Five times, when
       ``FREE_COUNT`` reads at or below ``FREE_CRITICAL``, a flush is sent and
       must complete.
     - flush with writes waiting for a superblock
   * - ``top_gc/gc_equal_watermarks``
     - ``FREE_LOW`` and ``FREE_CRITICAL`` both 104. Writes of 8 pages at
       random LPNs below 1,512, at most 32 in flight, until 7,560 pages (30
       superblocks) have been written. No command may wait 200,000 cycles
       without a completion, ``STAT_GC_VICTIMS`` must not be zero, and every
       LPN must read back.
     - GC while host streams are held with equal watermarks, printed as
       ``EVENT gc_victims`` (need 1)
   * - ``top_gc/gc_pad_timeout_zero``
     - ``PAD_TIMEOUT`` = 0, raised watermarks, writes of 1 to 8 pages over
       3,528 LPNs until GC has taken 24 victims. Once every written page has
       been programmed, 150,000 cycles follow without a host command. In that
       window GC must write fewer slots (moved and pads) than the data slots
       of its victims, with at most three pads for each victim and one more
       victim (image slots, which carry a pad token, are not counted),
       ``FREE_COUNT`` must end at or above ``FREE_LOW``, and no victim may be
       taken in the last third.
     - relocation with the shortest pad timeout, printed as ``EVENT
       idle_victims`` (need 1)
   * - ``top_gc/gc_critical_watermark_misses``
     - DR-03. Raised watermarks, a one-slot map cache (``CACHE_LIMIT``),
       ``DIRTY_WAYS`` = 0 and a working set of 3,024 LPNs spread over all map
       pages, so that nearly every access misses and every write leads to a
       write-back. After the
       pool is low, the flash changes to scaled NAND timing and 500 more
       commands run with 40% reads and up to 128 in flight. ``FREE_COUNT`` must
       be read at or below the critical watermark, and misses and erases must
       have happened meanwhile. In CI the commands stop within 50 of the first
       such read (``+event_stop``), and once they have completed the flash
       returns to the fast mode for the drain and the audit. The batches of
       500, drained at NAND timing, run as ``gc_critical_watermark_misses_full``
       in ``suite=long``. The CI run passed at 576,038 cycles (44 CPU s),
       against 792,711 (74 CPU s) when it drained at NAND timing.
     - map misses at the critical watermark, printed as ``EVENT
       critical_polls``, ``misses`` and ``erases`` (need 1 each)
   * - ``top_gc/gc_map_superblock_load_race``
     - DR-02. As above with 30% reads in the fast mode and 900 cycles added
       to every program (``+program_extra``, 1,500 when not given), so that a
       map page of a victim stays long between its GC read and its directory
       swap, in batches of 500 commands until a map load has been sent to a
       map superblock whose pages GC has started to read and which is not
       erased yet (at least 4 and at most 30 batches), then 300 commands at
       scaled NAND timing, where loads wait behind erases on their die. The
       flash model counts the map loads that it queues behind an erase on
       their die as ``loads_behind_erase``. ``STAT_MAP_VICTIMS`` and the count
       of loads from a map victim must not be zero, and every page must read
       back correctly. In CI (``+event_stop``) the batches end within 50
       commands of the first such load, with no least number of batches, and
       once the tail has completed the flash returns to the fast mode for the
       drain and the audit. The full run is
       ``gc_map_superblock_load_race_full`` in ``suite=long``. Run alone with
       ``scripts/run_tests.py``, the CI run ended its batches at cycle 657,862
       and its tail at 781,356, with no load queued behind an erase, and
       passed at 917,422 cycles (81 CPU s), against 1,107,436 (88 CPU s) with
       the drain at NAND timing. The full run passed at 4,630,866 cycles.
     - map load from a map victim, printed as ``EVENT loads_from_map_victim``
       and ``map_victims`` (need 1 each), and ``EVENT loads_behind_erase``
       (need 0)
   * - ``top_gc/erase_fence_parked_miss``
     - R2-4. The same set-up with 70% reads and up to 256 commands in flight, so
       that misses on the one-slot cache are parked while map superblocks are
       relocated and erased. It stops as above in CI, and the full run is
       ``erase_fence_parked_miss_full``. The CI run adds 1,000 cycles to
       each program (``+program_extra=1000``), and its tail must queue a map
       load behind an erase. In CI the tail ends within 50 commands of the
       first, and the flash returns to the fast mode at once. Run alone with
       ``scripts/run_tests.py``, it ended its batches at cycle 884,731 and its
       tail at 956,383, and passed at 1,055,378 cycles (88 CPU s), against
       1,611,471 (131 CPU s) with the whole tail at NAND timing. The full run
       passed at 3,482,983 cycles.
     - parked misses during a map victim, with the events above and ``EVENT
       loads_behind_erase`` (need 1)
   * - ``top_gc/gc_victim_after_map_unc``
     - R2-5, GC part. Raised watermarks, a two-slot map cache
       (``CACHE_LIMIT``) and ``DIRTY_WAYS`` = 0. One LPN in three of 3,024
       belongs to map page 1, which is then evicted and lost to an injected
       uncorrectable load. ``WEAR_THRESHOLD`` is 2.
       Writes to other LPNs continue until every superblock that held slots of
       the lost page has been erased. The lost LPNs then take writes and trims.
     - victim cleared with slots of a lost map page
   * - ``top_gc/gc_closed_superblock_programs_queued``
     - DR-16. ``FREE_LOW`` raised, 2,520 LPNs. Every program takes 3,000
       cycles more and ``DIE_CAP`` is 8, so
       superblocks close with programs and swaps still queued. Random writes run
       until 60 superblocks have been erased. In CI they stop at 20
       (``+superblock_erases=20``), and the run to 60 is
       ``gc_closed_superblock_programs_queued_full`` in ``suite=long``. The CI
       run counted 26 superblock erases in 368,000 cycles (33 CPU s), against
       669,000 cycles (51 CPU s).
     - erase of a superblock closed with programs queued, printed as ``EVENT
       superblock_erases``
   * - ``top_gc/wear_leveling``
     - ``WEAR_THRESHOLD`` = 1 and the default ``CKPT_CLOSES``. Half of the
       data slots are written once, then one-page writes go to 1,024 hot LPNs
       until every free and closed data superblock has been erased. The
       wear-leveling spread must stay within 1 plus the margin of 2 at every
       sample, and ``STAT_WEAR_SWAPS`` must not be zero. The spread over all
       programmed superblocks is printed and not checked. In CI
       (``+event_stop``) the writes stop at the first sample with at least 16
       swaps (``+wear_swaps=16``), and the run until every superblock has
       been erased is ``wear_leveling_full`` in ``suite=long``. The spread
       first reached 2 between cycles 600,000 and 800,000. The CI run counted
       21 swaps and a peak spread of 2 in 932,000 cycles (84 CPU s), against
       1,358,000 cycles (107 CPU s).
     - wear-leveling swap, printed as ``EVENT wear_swaps`` (need 16 in CI and
       1 in the full run)
   * - ``top_gc/reserve_full_drive_overwrite``
     - DR-06, ``suite=long``. The drive is written in full with a map cache of
       two slots (``CACHE_LIMIT``), then random writes of 1 to 4 pages over the
       whole drive until every superblock has been erased three times. It prints
       ``STAT_MAP_VICTIMS``, ``STAT_MAP_RESERVE_OPENS`` and the lowest
       ``FREE_COUNT`` read, and fails when either counter is zero or no read of
       ``FREE_COUNT`` was at or below the critical watermark. At this geometry
       7 map pages against 2 slots is the largest ratio the capacity allows.
     - map reserve opened, map victims at the critical watermark
   * - ``top_gc/gc_week``
     - The second release proof, ``suite=long`` (see `Simulated week`_).
     - all of the above
   * - ``program_fail_hot``, ``program_fail_cold``, ``program_fail_map``
     - One plane of page 1 of die 2 fails in the host-hot, host-cold or map
       stream, and the stream writes on to page 3 of every die. The failed
       slots must be programmed again, the block must take the next spare of
       its plane, and ``STAT_PROG_FAILS``, ``STAT_REMAPS``, ``STAT_RETIRED``
       and ``IRQ_STATUS`` bits 3 to 5 must match the model. The map test sets
       ``DIRTY_WAYS`` to 0 and evicts the pages before the audit, and a read of
       each map page of the failed plane must then load at least one of them
       from flash. In CI the map tests use ``+small_cache`` and 200 eviction
       reads as ``coalescing`` does, and the ``_full`` lines in ``suite=long``
       keep the whole cache and 1,500.
     - program fail with a spare in each stream
   * - ``program_fail_hot_no_spare``, ``program_fail_cold_no_spare``,
       ``program_fail_map_no_spare``
     - The same with ``SPARE_LIMIT`` = 0. No spare may be taken, the stream
       must leave the plane out, and bit 5 must be raised.
     - program fail out of spares in each stream
   * - ``program_fail_spare_fails``
     - ``SPARE_LIMIT`` = 1. Page 1 and then page 3 of the same plane of die 2
       fail in the host-hot stream, so the second fail hits the spare and the
       plane runs out. Exactly one spare may be used.
     - fail of a spare
   * - ``program_fail_in_flight``
     - ``DIE_CAP`` = 8 and 3,000 cycles more per program. Fails on three dies
       of the host-hot stream (one of them on two planes) and one of the
       host-cold stream are outstanding together while reads run.
     - several fails in flight, two planes of one program
   * - ``program_fail_random``
     - 1,000 mixed commands (``+commands=1000``) with up to 12 program fails
       injected at a rate of 3% of programs of any stream, of which at least 6
       must occur. ``program_fail_random_full`` in ``suite=long`` runs 2,000
       commands.
     - random fails, summary and pad programs
   * - ``program_fail_buffered_reads``
     - Programs take 6,000 cycles more. The first host program (all planes of
       page 0 of die 0) fails while reads hit its 16 LPNs. Reads after the fail
       must be served from the write buffer, reads after the repeated program
       from flash, and no release may come before the repeated program.
     - reads of buffered data across a program fail
   * - ``top_gc/gc_program_fail``, ``top_gc/gc_program_fail_no_spare``
     - Raised ``FREE_LOW``, 3,024 LPNs of which one in eight stays cold. The
       first GC-stream program on page 1 of die 1 fails, with a spare, or with
       ``SPARE_LIMIT`` = 0, when the superblock must be retired at its next
       erase and never be programmed again. Writes continue after it.
     - GC-stream program fail, retire at erase, printed as ``EVENT
       program_fails`` and, without a spare, ``retired_superblocks`` (need 1
       each)
   * - ``top_gc/gc_erase_fail``, ``top_gc/gc_erase_fail_no_spare``
     - The same traffic. The first erase of die 1 fails. With a spare, the
       superblock must come back and program page 0 of the spare. With
       ``SPARE_LIMIT`` = 0 it must be retired and never programmed again.
       ``STAT_ERASES`` must match the erases the flash saw.
     - erase fail with and without a spare
   * - ``top_gc/gc_read_uncorrectable``
     - DR-07. The same traffic, and the first GC read of a cold LPN is
       uncorrectable. The victim must still be erased, ``UNC_LPN`` must name
       the LPN, the journal must hold a valid ``JR_UNC`` record with map flag 0
       and that LPN, a read of it must complete with ``ST_UNCORRECTABLE``, and a
       write and a trim of it then work.
     - uncorrectable GC read of a data slot
   * - ``program_fail_same_block``
     - ``DIE_CAP`` = 8 and 3,000 cycles more per program. Pages 1 and 2 of one
       plane of die 2 fail in the host-hot stream while both are in flight, so
       the second fail lies on the block already being left, below its switch
       page. Exactly one spare may be used, and the slots of both fails must
       be programmed again.
     - second fail of the same block (covered)
   * - ``program_fail_two_planes``
     - A factory bad block in plane 1 of die 2 and ``SPARE_LIMIT`` = 1. Planes
       1 and 2 of page 1 of die 2 fail in one host-hot program. Plane 2 must
       take the next spare of its plane, plane 1 must be left out, and
       ``STAT_REMAPS`` must read 1 with bit 5 set.
     - fails on two planes of one program, one of them out of spares
   * - ``top_gc/gc_program_fail_last_page``
     - The traffic of ``gc_program_fail``. A host-hot program on the last page
       of die 1 fails, so no switch page is left. No spare may be taken, and
       the superblock must be retired at its next erase and never be
       programmed again.
     - fail with the switch page past the last page
   * - ``top_gc/gc_summary_program_fail``
     - The same traffic. The first summary program fails. It lies on the last
       page, so the superblock must be retired at its next erase with no
       spare, and no read may reach the failed summary page. The superblock
       must hold live slots when GC first reads it, and none of them may be
       erased before it is moved.
     - summary-page program fail
   * - ``top_gc/gc_summary_read_uncorrectable``
     - The same traffic. The whole-page read of the summary of the first data
       victim is uncorrectable. The victim must hold live slots at that read,
       must be erased, and none of its live slots may be erased before it is
       moved.
     - uncorrectable summary read
   * - ``top_gc/gc_summary_die_no_plane``
     - The same traffic with ``SPARE_LIMIT`` = 0. A host-hot program on page 1
       of the last die fails on every plane, so that die, which holds the
       summary unit, has no plane left and the unit is passed over. The
       superblock must hold live slots when GC first reads it, none of them
       may be erased before it is moved, and it must be retired at its erase.
     - summary unit on a die with no plane left
   * - ``top_gc/gc_erase_fail_spare_fails``
     - The same traffic with ``SPARE_LIMIT`` = 1. The first erase of die 1
       fails and the superblock comes back on the spare. Random overwrites of
       all 3,024 LPNs follow, so that the superblock is collected again even
       if GC filled it with cold LPNs. Its next erase fails on the spare, and
       the superblock must be retired. Exactly one spare may be used.
     - second erase fail of one block position, on its spare
   * - ``top_gc/gc_fail_mixed_random``
     - The same traffic with ``SPARE_LIMIT`` = 2 and ``IRQ_ENABLE`` at bits 3
       to 5. Eight program fails of any stream at 1.5% of programs on the first
       half of a block, and three erase fails at 6% of erases. Every 4,000
       cycles the bench reads ``IRQ_STATUS``, checks bits 3 and 4 against the
       statuses the flash model reported since its last clear (200 cycles of
       slack either way), checks that ``irq`` is high when an enabled bit is
       set, and clears the bits it saw.
     - random program and erase fails under GC, interrupt while traffic runs
   * - ``top_gc/gc_fail_data_then_summary_die``
     - The sequence that ``gc_fail_mixed_random`` reached. The same traffic with
       ``SPARE_LIMIT`` = 0. A host-hot program on page 2 of die 0 fails, and
       then the next host-hot program of the same superblock on the last die,
       so that die has no plane left and its summary unit is passed over. GC
       must read the tokens of the slots (at least one token read), no read
       may reach the erased summary page, the audit must find every LPN, and
       the superblock must be retired at its next erase.
     - a data plane and then the summary die lost in one superblock
   * - ``top_gc/keep_bad_blocks``
     - The traffic of ``gc_fail_mixed_random`` until a superblock is retired.
       After a reset, a format with ``CTRL`` bit 2 and an empty factory table
       must keep every spare that the flash model handed out, with switch page
       0, set the retired bit in a superblock retired or marked before, leave
       ``FREE_COUNT`` two reserves and those superblocks short, and zero every
       count. The flash model treats each kept spare like a factory spare, so
       any access to a failed block is an error. GC traffic with three program
       and two erase fails follows. Every new spare must lie above the highest
       spare of its plane before the format and be the one the entry names, no
       retired superblock may be programmed or erased, and the whole drive is
       read back. A format with bit 2 clear must then leave every entry good
       and the pool full.
     - grown bad blocks and retired superblocks across a format
   * - ``top_gc/gc_map_read_uncorrectable``
     - DR-17. A map cache of one slot and ``DIRTY_WAYS`` = 0, writes spread
       over the 7 map pages, and then traffic only on map pages 3 to 6. The
       first relocation read of map page 0, 1 or 2 fails. The map victim must
       still be erased and the directory may no longer name it. The journal
       must hold a valid ``JR_MAP_LOST`` record of the page, and reads of its
       LPNs, written before or not, must complete with ``ST_UNCORRECTABLE``.
       After four LPNs of the page are written and two trimmed, one-page reads
       of its first 16 LPNs must return the new data or zeros for those five
       and ``ST_UNCORRECTABLE`` for the others. Which of the lost-page marker
       and a later copy of the page the directory holds is not checked.
     - uncorrectable read of a live map page during map-superblock relocation
   * - ``top_gc/power_cut_journal``
     - A journal of 1 MiB with ``CKPT_CLOSES`` = 4, ``DIRTY_WAYS`` = 0, raised
       ``FREE_LOW`` and writes, trims and reads over 3,024 LPNs with no flush.
       After 12 superblock erases and a random delay of up to 20,000 cycles,
       the power is cut once a completed trim has its record after the latest
       start record, and the journal is checked (see `Journal check`_). The
       test needs a trim record in the surviving region, a directory change
       made after its record and a completed checkpoint. The map is not read
       back, because rebuild is not built. In CI the cut follows 6 superblock
       erases (``+superblock_erases=6``), and the run after 12 is
       ``power_cut_journal_full`` in ``suite=long``. The CI run cut after 7
       erases and 5 checkpoints at cycle 250,746 and ran 251,000 cycles (19
       CPU s), against 282,000 cycles (22 CPU s).
     - cut with programs, trims, checkpoints and GC in flight, printed as
       ``EVENT superblock_erases``
   * - ``top_gc/power_cut_flush``
     - The same traffic with ``CKPT_CLOSES`` and ``JOURNAL_HIGH`` at their
       largest, so checkpoints start only at the reserve, and one flush sent
       after four superblock erases. The cut comes within 20,000 cycles after
       the flush completes, and the journal is checked as above. Every record
       written before the flush was accepted must have been acknowledged when
       it completed, and every trim page offered complete before it was
       accepted needs its record. At least one trim record and one directory
       record acknowledged before the flush must lie in the surviving region.
     - cut after a completed flush with trims, programs and GC in flight
   * - ``top_gc/rebuild_registers``
     - ``REBUILD`` reads 0, ``REBUILD_BASE`` reads back and reaches the unit,
       and ``REBUILD_RESULT`` reads 0 before any rebuild. A start with
       ``CTRL.enable`` set and one written while a format is busy must leave
       ``STATUS`` bits 4 and 5 clear and start no rebuild. A read sent before a
       start with the block disabled must wait on the port through the whole
       rebuild and be accepted only after ``CTRL.enable``. The rebuild of the
       freshly formatted journal must report bit 1 alone in bits 2:0, and
       rebuild done must stay set after the enable.
     - rebuild start rules, status bits and the closed command port
   * - ``top_gc/rebuild_fresh_drive``
     - A 1 MiB journal, a format and 16 reads, then a cut. ``REBUILD_RESULT``
       is checked against the journal region as the monitor reads it (empty
       bit when no record was acknowledged, otherwise the root bit and the
       head sequence number), and every directory entry must read as the
       format left it or as the last directory record of the replay. After
       the enable, 64 reads of 8 pages must return zeros with no flash read,
       the audit of the whole drive must pass, and 400 random commands over 4
       superblocks of LPNs must pass the usual audit.
     - rebuild of a formatted drive, and the drive after it, with ``EVENT
       pages_written_after_rebuild``
   * - ``top_gc/rebuild_after_flush``
     - A 1 MiB journal with checkpoints only at the reserve and ``DIRTY_WAYS``
       = 0, random writes, trims and reads over every LPN, one flush after
       60,000 cycles and a cut within 5,000 cycles of its
       completion while the traffic goes on. The journal region must pass the
       journal check, ``REBUILD_RESULT`` must match the head and root that the
       check found, and the directory in DRAM must match the last directory
       record of each map page from the replay start to the head (and the
       format elsewhere when there is no root). At least one directory record
       must lie in the replay. The enable, the replay of the front end and
       the audit of the whole drive follow, with the model of a cut.
     - replay of the directory after a cut that follows a flush, and the
       read-back
   * - ``top_gc/rebuild_clean_stop``
     - The settings of ``rebuild_after_flush`` and 1,500 random commands over
       every LPN, a flush, a settle, and three rounds of one-page reads of
       every map page, each round followed by a settle, so that the reads
       write back the dirty pages. The cut comes with the block quiet. After
       the rebuild, the enable and the replay the audit of the whole drive
       must pass, and at least one page must come from flash.
     - map rebuilt by the replay alone after a clean stop
   * - ``top_gc/rebuild_flush_readback``
     - The traffic of ``rebuild_after_flush`` at the reset ``DIRTY_WAYS``,
       stopped and drained after the flush, then a cut and a rebuild. Every LPN of the span is read back and
       must return its last write or trim. The entries still dirty in the
       cache at the cut come back through the token swaps.
       stopped and drained after the flush, then a cut and a rebuild. The
       enable, the replay and the audit of the whole drive follow, with the
       model of a cut. In CI the flush is sent after 30,000 cycles of traffic
       (``+traffic_cycles=30000``), and ``rebuild_flush_readback_full`` in
       ``suite=long`` keeps the 60,000. The CI run wrote 1,699 pages before
       the flush and left 445 records to replay, and its rebuild took 427,000
       cycles against 490,000 with 822 records. It ran 638,000 cycles (49 CPU
       s), against 732,000 cycles (54 CPU s).
     - read-back promised for a flush, which needs the whole rebuild, with
       ``EVENT pages_written_before_flush``
   * - ``top_gc/rebuild_map_stamp_after_reset``
     - The power-cut watermarks, so GC erases before the first cut,
       ``CKPT_CLOSES`` and ``JOURNAL_HIGH`` at their largest and
       ``DIRTY_WAYS`` = 0. 3,000 one-page commands (one in ten a read) over
       six superblocks of LPNs spread over every map page, a trim in each
       page, three
       rounds of one-page reads of every map page so that every dirty page is
       written back, a flush and a cut, then a rebuild with GC idle and the
       audit of the whole drive. Then two writes and a trim in every map page,
       the same rounds of reads, a flush, a second cut, a rebuild and the
       audit again. With no root the second rebuild scans the copies from
       before the first cut next to the newer ones, and the directory must
       name the newest copy of every page.
     - map-page stamps across a reset (RB-1)
   * - ``top_gc/rebuild_cut_during_swaps``
     - The settings and traffic of ``rebuild_map_stamp_after_reset`` with
       3,000 commands (``+commands=3000``), so that GC erases superblocks for
       the pool that the rebuild loads, at the reset ``DIRTY_WAYS``, so no map page is written
       back before the cut
       and the token swaps carry the whole map. The block settles before the
       cut, so no ring slot is left to replay. The rebuild runs with GC idle
       and ``CACHE_LIMIT`` = 1 (one way, so one map page per pass) and is cut
       once 3 write-backs of the token swaps have reached the directory. It fails unless token swaps
       are still left at the cut. A rebuild with the whole cache, the enable,
       the replay and the audit of the whole drive follow.
       ``rebuild_cut_during_swaps_full`` in ``suite=long`` sends 9,000
       commands.
     - power cut during the swaps (RB-2, RB-13)
   * - ``top_gc/rebuild_cut_during_trims``
     - Power-cut settings with ``CKPT_CLOSES`` and ``JOURNAL_HIGH`` at their
       largest. 40 one-page writes in each of map pages 0 to 3, then a trim of
       each. The rebuild runs with ``CACHE_LIMIT`` = 1, so its trim step runs
       one pass per map page and writes each page back once, and it is cut
       once 2 of those 4 write-backs have reached the directory. A rebuild with the whole
       cache and the audit of the whole drive follow.
     - power cut during the trims (RB-13)
   * - ``top_gc/rebuild_trim_unreadable_slot``
     - Power-cut settings with ``CKPT_CLOSES`` = 1. 16 writes in map pages 0
       to 3, then two superblocks of sequential writes, so that their
       superblock closes before the last checkpoint and the image names
       copies that point at them. ``CKPT_CLOSES`` then goes to its largest and
       ``DIRTY_WAYS`` to 16, the 16 slots turn unreadable in the flash model,
       and every LPN is trimmed. A flush, a cut, a rebuild and the audit
       follow, and each LPN must read as trimmed.
     - trims over slots outside the scan (RB-15)
   * - ``top_gc/rebuild_trim_unreadable_scanned``
     - Power-cut settings with ``CKPT_CLOSES`` and ``JOURNAL_HIGH`` at their
       largest, so no root is written and every superblock is scanned. 40
       one-page writes in each of map pages 0 to 3, a flush, and three rounds
       of reads at ``DIRTY_WAYS`` = 0 so that every map page is written back.
       ``DIRTY_WAYS`` then goes to 16, the slots of 16 of the LPNs turn
       unreadable and each of them is trimmed, with no map page written back
       after the trims. A flush, a cut and a rebuild follow. Each of the 16
       LPNs must complete its read with status 0, and the audit of the whole
       drive follows.
     - trims over scanned slots that cannot be read (RB-17)
   * - ``top_gc/rebuild_swap_map_unc``
     - The writes and write-backs of ``rebuild_trim_unreadable_scanned``, then
       every second of the 40 LPNs of each page written again, a flush and a
       cut. The rebuild runs with GC idle and ``CACHE_LIMIT`` = 1, and the
       first load of map page 2 after the recount reads uncorrectable. After
       the rebuild every LPN of page 2 must read uncorrectable, and the audit
       of the whole drive follows.
     - uncorrectable map fill during the swaps (RB-18)
   * - ``top_gc/rebuild_swap_map_unc_cut_before``
     - As ``rebuild_swap_map_unc``, with a cut once the ``JR_UNC`` of the
       fill is acknowledged and before page 2 is written back, which the test
       checks. A rebuild with the whole cache and the audit of the whole drive
       follow. The copy of page 2 reads without error in that rebuild.
     - power cut before the write-back of a marked page (RB-18)
   * - ``top_gc/rebuild_swap_map_unc_cut_after``
     - As ``rebuild_swap_map_unc_cut_before``, with the cut once page 2 has
       been written back after its mark.
     - power cut after the write-back of a marked page (RB-18)
   * - ``top_gc/checkpoint_flush_storm``
     - J5 and R2-2. Start-up watermarks, so GC stays idle, ``CKPT_CLOSES`` and
       ``JOURNAL_HIGH`` at their largest, 3,024 LPNs written, then 2,500
       random commands over them with one in ten a flush and up to 48 in
       flight. All seven map pages of the geometry fit in the cache below
       ``DIRTY_WAYS``, so nothing but a flush could write one back. Every flush
       is checked (see `Journal monitor`_), at least 100 must complete, and in
       the whole test no checkpoint may start, no map-page slot may be
       programmed and no erase may reach the flash port. ``FREE_COUNT`` must
       stay above ``FREE_LOW``.
     - flush without write-back, image or erase
   * - ``top_gc/checkpoint_root_open_superblocks``
     - R2-3. ``CKPT_CLOSES`` = 1, raised ``FREE_LOW``, ``DIE_CAP`` = 8 and
       3,000 cycles more per program, so the write-backs of a checkpoint wait
       behind host programs. Batches of 300 hot one-page writes and reads and
       six cold writes of 32 pages, each batch ended by a flush, run until at
       least three superblocks have had their first program while a checkpoint
       ran (at most 24 batches). The root of every checkpoint is then checked
       against the flash model.
     - superblock opened and filled while a checkpoint runs
   * - ``top_gc/journal_trim_storm``
     - DR-15. ``CACHE_LIMIT`` of 8 ways in one set, ``JOURNAL_SIZE`` = 2,048,
       clamped to 520 records with a reserve of 264, no other trigger and
       raised ``FREE_LOW``. 2,000 trims of 1 to 8 pages of LPNs that hold
       nothing run alongside 2,400 sequential writes of four pages, which keep
       GC and the host stream busy. Trims wait while the fill is at N - R with
       a trim page outstanding, and a checkpoint must then start within 5,000
       cycles. There must be cycles with trims waiting, and among them a
       checkpoint start, a superblock record, and a GC relocation or erase, and
       a start record must name the reserve.
     - trims held at the reserve while GC relocates
   * - ``top_gc/journal_watermark_closes``
     - ``CACHE_LIMIT`` of two ways, a 514-record journal (``JOURNAL_SIZE`` =
       8,192 clamped), ``JOURNAL_HIGH`` = 200, ``CKPT_CLOSES`` = 3 and raised
       ``FREE_LOW``. Three rounds of 500 commands with 70% trims and then 400
       commands with 90% writes, each round followed by a quiet journal and
       the register check. ``JOURNAL_FILL`` is read every 2,000 cycles during
       traffic and must lie between the monitor's fill less 4 and plus 34.
       Starts on the high watermark and on closes must both be seen, and the
       journal must wrap twice.
     - both triggers, journal wrap
   * - ``top_gc/checkpoint_deltas``
     - J1 under map traffic. Raised watermarks, a two-slot map cache
       (``CACHE_LIMIT``), ``DIRTY_WAYS`` = 0 and ``CKPT_CLOSES`` = 2, so
       write-backs, evictions and map relocations change the directory and GC
       changes the block table. 3,024 LPNs spread over all map pages are
       written, then eight batches of 500 commands, each ended by a trim and a
       flush. At least 10 checkpoints must run, and a directory change after a
       ``JR_DIR_DELTA``, a block-table change after a ``JR_SB_ERASE`` and a map
       relocation must all be seen. The name is kept from the delta records it
       checked before. In CI (``+event_stop``) the batches end once all four
       have been seen, and the eight batches run as
       ``checkpoint_deltas_full`` in ``suite=long``. The CI run took 12
       checkpoints and 11 map victims in 182,000 cycles (16 CPU s), against
       332,000 cycles (24 CPU s).
     - write-ahead of write-backs, relocation exemption, printed as ``EVENT
       checkpoints`` (need 10) and ``map_victims`` (need 1)
   * - ``top_gc/journal_write_ahead``
     - J1 and J3 with fails. Raised ``FREE_LOW``, a two-slot map cache,
       ``CKPT_CLOSES`` = 2 and ``SPARE_LIMIT`` = 4. Up to four program fails
       (2% of programs, below half the block) and two erase fails (6%) are
       injected under random writes, reads and trims. At least one of each
       must occur, a block-table change must follow a ``JR_REMAP`` and one a
       ``JR_SB_ERASE``, an erase descriptor must be checked against its
       ``JR_SB_ERASE_START``, and a start record must follow a trim, so that
       its version counter is checked. Once every fail has been injected, 1,000
       more commands run, 300 in CI (``+tail_commands=300``), and the full
       run is ``journal_write_ahead_full`` in ``suite=long``. The CI run took
       4 program fails and 2 erase fails in 216,000 cycles (22 CPU s),
       against 242,000 cycles (27 CPU s).
     - remap and erase records before the block table, start version, printed
       as ``EVENT program_fails`` and ``erase_fails`` (need 1 each)
   * - ``top_gc/checkpoint_full_cache_small_journal``
     - DR-18. ``CACHE_LIMIT`` of seven ways in one set, which holds all seven
       map pages, ``DIRTY_WAYS`` = 16, and ``JOURNAL_SIZE`` = 32, clamped to
       the smallest legal journal (520 records, reserve 263). 3,024 LPNs
       spread over every map page are written, then 3,000 one-page writes
       and trims (a quarter trims) over them push the fill to the reserve. A
       watchdog fails any checkpoint whose root is not acknowledged 200,000
       cycles after its start, and at least one checkpoint must write back
       all seven pages.
     - every way dirty at the smallest journal, under a cycle watchdog
   * - ``top_gc/checkpoint_reserve_trim_storm``
     - DR-19. ``CACHE_LIMIT`` holds all seven map pages, ``DIRTY_WAYS`` = 7
       and ``JOURNAL_SIZE`` = 32 (520 records, reserve 263) at the raised
       watermarks. After 3,024 LPNs spread over every map page are written,
       batches of 400 one-page writes and reads (a tenth reads) run beside 400
       one-page trims until GC takes a map superblock while a checkpoint runs
       with trims waiting at the reserve (at most 12 batches). No threshold
       write-back starts, so map superblocks fill only in checkpoint
       write-backs. The checkpoint watchdog of 200,000 cycles runs throughout.
     - map relocation during a checkpoint at the reserve, under a cycle
       watchdog
   * - ``top_gc/journal_register_clamps``
     - J6 registers. The reset values of ``JOURNAL_SIZE``, ``JOURNAL_HIGH``,
       ``CKPT_CLOSES`` and ``CACHE_LIMIT``, a write of 0 to ``CKPT_CLOSES``
       (reads 1), a ``JOURNAL_SIZE`` of 2,048 and a ``JOURNAL_HIGH`` of
       0xF_FFFF read back clamped, both again after ``CACHE_LIMIT`` = 1, and an
       8 MiB journal kept as written. The bench then formats with the clamped
       journal, which must be cleared in full, and runs 600 commands with
       ``CKPT_CLOSES`` = 0, which must start a checkpoint on a close.
     - reset values, clamps and their read-back
   * - ``top_gc/checkpoint_opens_during_writeback``
     - The hold of opens during a write-back. A checkpoint after every
       close, programs of the map stream held 100,000 cycles by the flash
       model, and six rounds of 16-page sequential writes over 12
       superblocks, with a write to a random map page every 32 commands. At
       least 10 opens must be taken during one checkpoint, so that the other
       streams wait in mm_alloc for its root, every command must complete,
       and every page must read back. It also passed on the RTL before the
       hold moved to mm_alloc (17 opens in one checkpoint, no hang), so it does
       not reproduce the hang of ``power_cut_flush`` there. In CI the writes
       stop at the tenth open (``+event_stop``), and the six rounds run as
       ``checkpoint_opens_during_writeback_full`` in ``suite=long``. The CI
       run took 11 opens in 141,000 cycles (10 CPU s), against 1,145,000
       cycles (81 CPU s).
     - opens held during a write-back, printed as ``EVENT
       opens_during_checkpoint`` (need 10)
   * - ``top_gc/image_checkpoints``
     - J4 step 3. ``JOURNAL_HIGH`` = 0, so checkpoints run back to back,
       under light traffic (70% reads, 25% writes, 5% trims over four
       superblocks of LPNs) until one superblock that held an image has been
       erased. At the acknowledge of every root its image is checked against
       the flash model: it lies in a superblock opened with the checkpoint
       flag, starts at a program unit, and image slot i holds token kind 3,
       id 0x7FFF_FFFF and version i, read from ``DIR_BASE`` + i x 4,096 below D
       and from the block table after it, with pads (kind 3, id 0, version 0,
       no source) to the end of the unit. No superblock that the last root
       names may be erased, and at the end every other superblock that held
       an image must have been erased. At least one superblock of images
       (64 at this geometry) must be written. ``top/image_checkpoints`` runs the
       same test at the ``top`` geometry, whose nine-unit image has the end of
       the directory inside its first unit and pads in its last.
     - image layout, tokens and sources, root naming the image, previous
       superblock erased
   * - ``top_gc/image_gc_pressure``
     - R2-2 under GC. Raised ``FREE_LOW`` and back-to-back checkpoints while
       churn keeps GC picking victims. Every image is checked as above, and no
       GC victim may be a superblock opened with the checkpoint flag and not
       yet erased. At least 30 images and 4 GC victims.
     - checkpoint superblock never a GC victim
   * - ``top_gc/image_program_fail``
     - The first two programs whose slots are all kind 3 fail in every plane.
       At least one failed program must lie in a checkpoint superblock, and
       every root must name an image whose slots all read back as above.
     - image written again after a program fail, root names the copy
   * - ``top_gc/image_erase_fail``
     - Once the first image is acknowledged, one plane of the erase of its
       superblock is set to fail. Traffic runs until that superblock is
       erased, which must happen, and the journal and audit checks hold.
     - erase fail of a checkpoint superblock through mm_fail
   * - ``top_mid/smoke``
     - Smoke at 8 channels, 4 ways, 2 planes, 4K cache slots, in
       ``suite=long``.
     -
   * - ``top_mid/mixed_random``
     - ``mixed_random`` at the middle geometry, shortened to 2,000 commands
       with ``+commands``, in ``suite=long``.
     -
   * - ``top_default/range_default_geometry``
     - DR-10. At the default parameters, a read of LPN 1,874,999,999 completes
       OK with zeros, and LPN 1,875,000,000 and a two-page read from the last LPN
       complete with ``ST_RANGE``. The directory is written by backdoor in place
       of a format to keep the run short.
     - last LPN, first beyond

Port rules and formats without a reset
---------------------------------------

These tests hold the block to rules of ``interface.rst`` at the ports. The
tests of the ``top_small`` cases run at the ``top_gc`` geometry, whose
superblocks have the same size, and a test that needs planes runs at the
``top`` geometry. Each test has a watchdog near its passing length.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Sequence and checks
   * - ``top_gc/port_duplicate_tag``
     - With the completion port always ready, a flush, a one-page read or a
       one-page trim with tag T is followed by a flush with tag T, back to back
       and then at gaps of 0 to 39 cycles after the first is accepted. A
       monitor of the two ports holds a tag in flight from the cycle its
       command is accepted to the cycle its command done is accepted, both
       included. A command accepted while its tag is in flight must complete
       with ``ST_TAG_BUSY``, so a tag with more command dones of another status
       than commands accepted with the tag free fails. At least 30 duplicates
       must meet their tag in flight. A later duplicate finds the tag free and
       runs as a plain flush.
   * - ``top/tag_refused_held``
     - With the completion port held, a command with opcode 9 and tag T is
       followed by a one-page read, a one-page trim and a flush with tag T.
       After 200 cycles the port is released. Exactly three command dones
       must carry ``ST_TAG_BUSY``, and the read and trimmed LPNs must read
       back their earlier writes.
   * - ``cmd/cmd_tag_held``
     - The bench lets completions through one beat at a time. A command
       refused by the opcode, count or range check is held at the port while
       a read, a write, a trim and a flush of its tag arrive, and each must
       complete with ``ST_TAG_BUSY``. The completion of a refused command is
       then let through in the cycle a read of its tag is accepted and in
       each of the five cycles after it. A command refused for a tag in
       flight, by any of the four checks, is held after the command it met
       has completed, and the same four commands must meet ``ST_TAG_BUSY``
       again. Last, such a command completes while the command it met still
       runs, and later commands of the tag must still be refused.
   * - ``top_gc/port_parked_miss_reserve``
     - ``CACHE_LIMIT`` = 1 (one way in one set), ``JOURNAL_SIZE`` = 0 (the
       smallest journal in use), and after each map load the next load of one
       of map pages 0 and 1 reads uncorrectable with a chance of 10 per cent.
       Each round sends 1 to 64 commands at once (40 per cent reads, 30 writes,
       20 trims of 1 to 8 pages over both map pages, 10 flushes) and nothing
       more, for 40 rounds (``+rounds=40``) at the normal flash timing. Every
       command of the round must complete within 200,000 cycles of the last
       accept. The LPNs of both map pages are read back at the end in place of
       the audit.
   * - ``top_gc/port_flushes_in_flight``
     - The completion port is held low while 1,024 commands with tags 0 to
       1,023 are sent, 8 per cent flushes and the rest reads, writes and trims
       of 1 to 8 pages. All 1,024 must be accepted within 200,000 cycles, and
       no completion may be accepted meanwhile.
   * - ``top/port_block_fields``
     - ``SPARE_LIMIT`` = 0 and ``CACHE_LIMIT`` = 1. Host reads and map loads of
       four map pages, then a program fail on plane 1 of page 1 of die 2 in the
       host-hot stream, which leaves that plane out of the later programs of
       the superblock on that die. On every flash work header the block field
       of each plane outside the read plane or the ``plane_mask`` must be zero.
       At least one map load and one program with a partial plane mask.
   * - ``top_gc/port_summary_sources``
     - Sequential host-hot writes close two superblocks, and with one
       map-cache way writes that alternate over the map pages close a map
       superblock. ``JOURNAL_HIGH`` = 512 keeps the checkpoints far below the
       journal reserve. In a program that holds a summary token, each slot
       must be either a summary token sourced from a frame inside the buffer of its
       superblock's stream (``SUMMARY_BASE`` + k x S, S bytes) or a pad
       (kind 3, id 0, version 0) with source 0. The stream of a superblock is
       taken from the data and map slots programmed into it since its erase.
       At least one host-hot and one map summary.
   * - ``top_gc/format_without_reset``
     - ``FREE_LOW`` and ``FREE_CRITICAL`` 6 and 10 below the pool, 1,500
       random commands of 1 to 6 pages over LPNs 0 to 699, with at least one
       GC victim. Once the front end is quiet and no flash, DRAM or completion
       transfer has happened for 4,000 cycles, ``CTRL`` = 0, every block of
       the flash model is erased, ``CTRL`` = 2 until format busy falls, and
       ``CTRL`` = 1. The model starts from an empty drive, 500 more commands
       run, and every LPN of the span is read back before the audit. At its
       seed a GC erase is still on the flash when ``CTRL`` = 2 is written, and
       ``mm_gc_chk`` asserts that the format request reaches mm_gc with no
       victim, victim request, erase or erase record in progress.
   * - ``top_gc/format_after_image_loss``
     - Power-cut set-up with ``CKPT_CLOSES`` = 1 and a span of LPNs that fits
       in one superblock less a program unit (248 at ``top_gc``).
       ``FREE_LOW`` leaves out of the superblock count the two reserves, the
       four open streams, two checkpoint superblocks, ``MAP_VICTIM_MIN``
       closed map superblocks and one closed data superblock (118 at
       ``top_gc``), so that GC can bring the pool back to it, and
       ``FREE_CRITICAL`` is 4 below it. 900 random commands and a flush run,
       then rounds of 100 commands and a flush until a root names an image,
       with at least one GC victim. The first slot of the image that the
       latest root names reads uncorrectable, the power is cut, and the
       rebuild must end with ``REBUILD_RESULT`` bit 3. The front end drops
       its ring, and with no reset the drive is formatted as in
       ``format_without_reset``, 400 commands run and the span is read back
       before the audit.
   * - ``top_gc/format_during_checkpoint``, ``top_small/format_during_checkpoint``
     - ``FREE_LOW`` and ``FREE_CRITICAL`` 13 and 17 below the pool (19 and 15
       at ``top_small``), ``CKPT_CLOSES`` = 2 and ``PAD_TIMEOUT`` drawn from
       200 to 3,200. Random commands of 1 to 6 pages over LPNs 0 to 699, up to
       32 in flight, stop within 64 cycles of a checkpoint start. Once every
       command has completed, ``CTRL`` = 0 is written, and a round that finds
       no checkpoint running then enables the block and tries again. After
       200 quiet cycles at the ports (4,000 with ``+quiet`` at ``top_gc``,
       so that no program is left on the flash) ``CTRL`` = 2 is written.
       When format busy falls the flash must be idle, and the flash model is
       erased. After ``CTRL`` = 1, rounds of 300 commands run until a
       complete root is found. The journal is read from DRAM after each
       round. Record i must lie in slot i with sequence i and no record past
       the first zero slot, every root must name a start record in an earlier
       slot, and ``JOURNAL_FILL`` must equal the records from the start that
       the last complete root names. The span is read back before the audit.
   * - ``top_gc/format_programs_in_flight``
     - ``PAD_TIMEOUT`` = 200 and 300 writes of 1 to 6 pages over LPNs 0 to
       699. Once every command has completed, ``CTRL`` = 0 is written, and
       after 400 cycles without flash work at least one program must still
       be on the flash when ``CTRL`` = 2 is written. When format busy falls
       the flash must be idle and every write-buffer slot released. The flash
       is erased then, and 300 mixed commands run before the span is read back
       and audited.

Tag rule and formats checked against the specification
-------------------------------------------------------

The ``format_check`` tests of ``top_gc`` (``dv/top/tb_top_format_check_tests.svh``)
hold the block to the tag rule of the command port and to the format without a
reset of "Reset and initialization". They were written from ``interface.rst``
and the ports of ``mm_top`` alone.

We added these parts to the bench for them:

- The front end can take an exact number of completion beats
  (``cpl_allow``), so that one command done is accepted while the next stays
  on the port. A busy-tag probe holds its tag in the front-end model until its
  command done is accepted, like any other command. A read probe writes poison
  into frames of its own and a write probe names a free ring slot, so that a
  probe that ran leaves a mark.
- In the fast mode the flash model can hold programs of a chosen kind (summary,
  pad, map write-back, image, GC) or erases, and lets them finish when the
  test releases them. A later program or erase of a block with a held
  operation waits behind it, so that the pages of a block still finish in
  order. Reads are never held.
- The DRAM model can hold the write response of a beat that carries a root
  record. The responses of every later write wait behind it.
- The journal monitor starts again at the first zero slot that a later format
  writes, counts the record halves of the old drive written before it and
  ignores their write responses.

Software follows every rule of the interface before a format: the traffic is
stopped and no command is in flight, ``CTRL`` is written 0, and no setting
changes. The held work is released 20,000 cycles after ``CTRL`` = 2 or at the
end of the format, whichever comes first, so a format that waits for the old
drive takes at least that long. The flash is taken as erased by software once
format busy clears, which is the first point at which software can know that
the old drive has no flash work left. At that point:

- No program or erase of the old drive may still be at the flash, because the
  pool sweep takes every superblock as erased. An operation still there
  finishes with status 0 and leaves the erased flash alone.
- Every journal slot must read zero, ``JOURNAL_FILL`` 0, ``FREE_COUNT``
  ``SUPERBLOCKS`` - 2, ``SPARES_LEFT`` its value after reset and ``STATUS``
  0x5. Every RW register must read as before the format.
- No flash work may arrive before ``CTRL`` = 1.

After the format the front end drops its ring, the model starts from an empty
drive, and the journal monitor checks every record from the clear on: record
n in slot n mod N with sequence n mod 2^20, checkpoint numbers from 0, every root naming a
start record written since the format, and ``JOURNAL_FILL``,
``STAT_CHECKPOINTS`` and ``STAT_JOURNAL_RECORDS`` against the records since
the format. Then 600 random commands over four map pages run against the
model, a flush completes, the journal end checks run, and the power is cut
before a rebuild and a read-back of the whole drive.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Sequence and checks
   * - ``format_check_tag_rule``
     - Twenty rounds, each with its own tag. The holder is a command refused
       for its opcode, its count or its range, a command refused with
       ``ST_TAG_BUSY`` behind a refused opcode whose command done alone has
       been accepted, or a running four-page write. With the completion port
       held, a read, write, trim or flush of the tag follows and must complete
       with ``ST_TAG_BUSY``. Once every command done is accepted, a third
       command of the tag and kind must complete with ``ST_OK``. The
       statistics of the command port must rise by the accepted commands and
       by the pages of the holder write and the third command only, and the
       frames of a read probe must keep their poison. At least 4 rounds held
       by a busy refusal alone and 24 ``ST_TAG_BUSY`` completions, then the
       audit. ``+first_holder=N`` starts at holder N (0 to 4, in the order
       above), to reach the rounds behind a failing one.
   * - ``format_check_writeback``, ``format_check_image``,
       ``format_check_root``
     - ``JOURNAL_HIGH`` = 64. 600 random commands, then one-page trims until
       a checkpoint starts, with its map write-back programs, its image
       programs, or the write response of its root held. The root case holds
       the image first and lets it go once the traffic is stopped.
   * - ``format_check_programs``
     - ``DIRTY_WAYS`` = 0. Sequential writes leave two units of the first
       host-hot superblock. A lone cold write gives a pad program, the writes
       that fill the superblock give its summary program, and a trim and reads
       of unwritten LPNs of its map page give a write-back program. The format
       is written with all three held.
   * - ``format_check_gc_victim``
     - The GC watermarks of the power-cut tests, a sequential fill of 12
       superblocks and one-page overwrites until the erase of a victim is
       held.
   * - ``format_check_keeps``
     - Random traffic, an uncorrectable host read, a program fail that takes
       a spare and a ``STAT_SNAPSHOT`` copy, then more traffic on a quiet
       block. Every register, ``IRQ_STATUS``, ``UNC_LPN``, every counter and
       every snapshot copy must read as before the format, and ``irq`` must
       keep its level. Then 600 commands, the journal end checks and the
       audit.

Each test ran once on this landing with ``scripts/run_tests.py``, and each
fails (see ``known_issues.rst``). The table gives the first failing check.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Test
     - CPU s
     - First failing check
   * - ``format_check_tag_rule``
     - 2.2
     - a read sent against a command refused with ``ST_BAD_OPCODE`` ran
   * - ``format_check_writeback``
     - 5.5
     - format busy cleared with 4 held map write-back programs at the flash
   * - ``format_check_image``
     - 4.8
     - the same with 1 held image program
   * - ``format_check_programs``
     - 2.3
     - the same with the held summary, pad and map programs
   * - ``format_check_root``
     - 7.1
     - the first start record after the format has checkpoint number 5
   * - ``format_check_gc_victim``
     - 11.9
     - the same with number 1
   * - ``format_check_keeps``
     - 7.0
     - the same with number 3, after every register check had passed

With the checkpoint-number check turned off in a copy of the bench,
``format_check_root``, ``format_check_gc_victim`` and ``format_check_keeps``
passed in 17.8, 24.0 and 10.5 CPU seconds. Their watchdogs are set about 50%
above those lengths, and the others are estimates.

Formats behind work that waits for the journal
----------------------------------------------

These ``top_small`` tests (``dv/top/tb_top_format_wait_tests.svh``) format
without a reset while the victim that GC holds waits for a journal record that
only the root of the running checkpoint would let through. They were written
from ``interface.rst`` and the ports of ``mm_top``. The journal is read from
DRAM as the block writes it, and a record counts once its kind is not zero.
Software keeps to the rules of the interface: no command is in flight at the
format, and settings change only while ``CTRL.enable`` is clear. Two
additions to the flash model serve them:

- With drawn timing each read, relocation read (a read of a data slot or map
  page into the GC buffer) and program or erase takes a latency drawn from a
  range of its own. Programs and erases of a die finish in their order of
  arrival, while reads pass them.
- A switch answers every one-slot GC read of a data slot with uncorrectable
  status while it is set.

Format busy must fall within 150,000 cycles of ``CTRL`` = 2, a few times the
21,147 cycles that ``format_unc_mark_hang`` takes at its seed with good reads
(``+good_reads``). The flash must then be idle. It is taken as erased, the
model starts from an empty drive, and after ``CTRL`` = 1 LPNs 0 to 699 must
read zero. 150 writes of 1 to 6 pages follow, and the span is read back before
the audit. A held image program is released when ``CTRL`` = 2 is written.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Sequence and checks
   * - ``format_unc_mark_hang``
     - ``FREE_LOW`` 16, ``FREE_CRITICAL`` 12, ``JOURNAL_SIZE`` 0 (read back
       as 1,792 records with ``JOURNAL_HIGH`` 256), ``CKPT_CLOSES`` 0xFFFF,
       ``WB_SLOTS`` 256 and ``PAD_TIMEOUT`` 4,096. Reads take 20 to 80
       cycles and programs 60 to 250. Random commands of 1 to 6 pages over
       LPNs 0 to 699, up to 32 in flight, run until ``JOURNAL_FILL`` is 48
       below ``JOURNAL_HIGH``. Writes alone follow, up to 12 in flight, with
       relocation reads of 1,500 to 3,000 cycles, until the start record is
       written. The pool must be below ``FREE_LOW`` then. No command is sent
       after it, and programs take 3,000 to 6,000 cycles. Once every command
       has completed and a relocation read is on the flash, with no image
       program and no root written, ``CTRL`` = 0 is written, every GC read
       of a data slot turns uncorrectable, and ``CTRL`` = 2 follows 4 cycles
       later.
   * - ``format_wait_mark_at_reserve``
     - ``FREE_LOW`` 4, ``FREE_CRITICAL`` 3, ``JOURNAL_SIZE`` 0 and fast
       flash. Writes of LPNs 0 to 2,015 and trims up to a fill of 240. The
       first image program is held, and ``FREE_LOW`` is raised to 27 with
       ``CTRL.enable`` clear, so GC moves full victims and the fill passes
       ``JOURNAL_HIGH``. Once the image program is held, every GC read of a
       data slot turns uncorrectable. When no flash work has been sent for
       3,000 cycles, no mark or root may have been written, the fill must be
       at least 256 and GC must hold a victim it has read. Then ``CTRL`` = 0
       and ``CTRL`` = 2.
   * - ``format_wait_erase_held``
     - ``FREE_LOW`` 4, ``FREE_CRITICAL`` 3 and fast flash. Twenty
       overwrites of LPNs 0 to 251 leave about 19 closed superblocks with no
       valid slot. The first image program is held, and with
       ``CTRL.enable`` clear ``FREE_LOW`` is raised to 27 and
       ``JOURNAL_HIGH`` set to 0, so a checkpoint starts at ``CTRL`` = 1
       while GC erases the empty victims. When no flash work has been sent
       for 3,000 cycles, 32 erase and erase-start records must follow the
       start record, with no root, and GC must hold a victim it has read.
       Then ``CTRL`` = 0 and ``CTRL`` = 2.
   * - ``format_wait_open_held``
     - As ``format_wait_erase_held``, with writes of LPNs 0 to 3,023 in
       place of the overwrites, so GC moves full victims and needs a GC
       superblock for each. At least 10 opens of stream superblocks must
       follow the start record.
   * - ``format_wait_host_critical``
     - ``FREE_LOW`` 4, ``FREE_CRITICAL`` 32 (above the whole pool) and fast
       flash. One write of LPNs 0 to 15 completes while its pages wait in
       mm_alloc for a host superblock. ``IRQ_STATUS`` bit 0 must be set and
       no open record written. Then ``CTRL`` = 0 and ``CTRL`` = 2, and
       ``FREE_CRITICAL`` is set back to 3 before the new drive.

Each test ran once with ``scripts/run_tests.py`` on the RTL before the
format-wait rules of ``architecture.rst`` (Reset and initialization) and on
this landing.

.. list-table::
   :header-rows: 1
   :widths: 30 30 28 12

   * - Test
     - Before the rules
     - This landing
     - CPU s
   * - ``format_unc_mark_hang``
     - fails, format busy still set at the watchdog with no mark and no root
       written
     - passes, format busy for 17,397 cycles
     - 14.2
   * - ``format_wait_mark_at_reserve``
     - fails, format busy still set at the watchdog. The root of the old
       checkpoint was written after the image program was released, 247
       marks followed and the room was at R again.
     - passes, format busy for 31,539 cycles
     - 17.7
   * - ``format_wait_erase_held``
     - passes, format busy for 8,469 cycles
     - passes, format busy for 8,469 cycles
     - 14.7
   * - ``format_wait_open_held``
     - passes, format busy for 10,758 cycles
     - passes, format busy for 10,758 cycles
     - 12.3
   * - ``format_wait_host_critical``
     - fails, format busy still set at the watchdog with no record written
     - passes, format busy for 8,655 cycles
     - 6.6

Oldest-slot pad in the unit benches
-----------------------------------

The ``alloc`` harness models mm_cmd as a front end that accepts writes in ring
order. It numbers the pages in acceptance order, reports each write with the
epoch that mm_alloc offers in that cycle, and hands the pages over later. With
``+shuffle`` the pages are handed over out of order. From these numbers and the
releases it keeps the oldest unreleased page, and it checks the following:

- Once the oldest page has been handed over, it must be released within
  ``+ring_bound`` cycles, with ``PAD_TIMEOUT`` left at 65,535.
- A unit padded before its timeout and without a flush is allowed only if the
  oldest unreleased page had been handed over when the program was issued.
- At least one unit must have been padded for the oldest slot, and every
  accepted page must be released by the end.

The older tests of the bench keep the first accepted page back until their
traffic ends. No unit can then hold the oldest slot, so their checks of the
timeout and of the flush hold as before. The checker of mm_alloc asserts that a
release never comes from an epoch whose count is zero and that no write reports
zero pages.

The ``cmd`` bench offers an epoch that moves on at random. Every write that runs
must be reported once, in port order, with its page count and an epoch that was
offered no earlier than the cycle the command was accepted, and each of its
pages must reach mm_alloc with that epoch.

Program fails in the unit bench
-------------------------------

With ``+prog_fail`` the ``alloc`` harness fails one random present plane of
that many data and map programs per thousand, and plays mm_fail. It takes each
report, checks its program, superblock, page, die and mask against the failed
program, and answers after up to ``+answer_delay`` cycles. A plane is answered
as skipped in ``+skip`` percent of the fails, and always when the report offers
no switch page. The harness checks the following against its own model:

- The slots of the failed plane get no compare-and-swap, release, relocation
  answer or directory update at their failed place.
- Each of them is programmed again in its stream, once, with its LPN or map
  page number, its version and its source frame (write buffer, map cache or GC
  frame).
- The switch page lies above every page of its die that the stream had issued
  at the report, and no program of that die at or above it is issued before
  the answer.
- After a skip, every program of that die at or above the switch page leaves
  the plane out of its mask, its beats in that plane are pads, and so are its
  summary words. A die with no plane left gets no program in the rest of the
  superblock, and its summary words are pads.
- The slot statistic counts the slots of present planes only.

The checker of mm_alloc counts the failed slots that wait in each stream and
reports a stream that would hold more than the slots of the program table,
because its replay queue would then be full. It also reports a head that waits
for a stream which is not open, for more than four cycles in a row, while
another open stream that is not held has failed slots of its own
(``replay_head_gives_way``).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Set-up
   * - ``replay_host``, ``replay_host_one_plane``
     - host slots of both host streams, 6% of programs fail, no skip
   * - ``replay_map``
     - write-back pages at a high rate, 8% of programs fail
   * - ``replay_gc``
     - relocated data slots and map pages, 6% of programs fail
   * - ``plane_skip``, ``plane_skip_two_planes``
     - host and map traffic, 60% of the fails answered as skipped
   * - ``die_skip_one_plane``
     - one plane, so a skip leaves a die without planes, with GC traffic
   * - ``replay_queue_full``
     - 50% of programs fail and completions come 2,000 cycles late, so
       hundreds of failed slots wait while their streams close
   * - ``summary_fail_close``, ``summary_fail_close_one_plane``
     - every summary program fails on one plane and the fail model answers
       up to 600 cycles late. No close may come before the answers to the
       fails of its superblock, and at least four summary programs must fail
       (GC-2)

Journal unit bench
------------------

The ``ckpt`` bench drives mm_ckpt alone. Seven producers send events at random
rates, the write-back request is answered after a random delay of up to
``+writeback_delay`` cycles, a version counter rises at random, and a DRAM
model takes writes with random ready and answers each beat after
``+b_latency`` to 1.5 times that many cycles. A beat is applied to the model's
memory when its response is sent, and its records are checked at that moment
against an independent model:

- The check is recomputed with a byte-wise CRC-8 table, and the kind, sequence
  number and slot must follow the previous record.
- Each record must match the oldest unwritten event of one producer, so every
  producer's records are in its own order. Start and root records are checked
  against the model's checkpoint: one checkpoint at a time, no flush cause, a
  version between the counter at the trigger and one above the counter at the
  write, part 0 naming the image the bench saw completed, root parts in order,
  and a root that lists exactly the superblocks open at its start or opened
  since, after the write-back done. At most 16 opens, and 32 erase and
  erase-start records together, may lie between a start record and its root.
  The gc producer mixes ``JR_SB_ERASE_START`` records of the data and map
  streams among its erase records. Opens and closes of checkpoint
  superblocks are left out of these counts and lists.
- The bench plays mm_blk and mm_alloc for the image at a small geometry (two
  units per image, 16 images per superblock). It grants checkpoint
  superblocks, answers image units after a random program time and fails them
  at ``+image_fail`` in 1,000. It also plays the entry writes behind the
  records. Each record of the gtd producer has a directory write answered up
  to ``+entry_stall`` cycles after its acknowledge, and the bench answers the
  fence of mm_gtd once the writes of the records acknowledged before it are
  answered. Each ``JR_SB_ERASE`` of the gc producer becomes an erased report
  up to ``+report_delay`` cycles after its acknowledge, handed over only while
  the erase step is idle, and the step then runs up to ``+entry_stall``
  cycles with ``blk_ckpt_settled`` low. At most two erases are held between
  their offer and their report, as in the two lanes of mm_gc. Each
  ``JR_REMAP`` of the fail producer holds the erase step from the acceptance
  of its record until its write, up to ``+entry_stall`` cycles after the
  acknowledge. mm_blk holds the step from before the offer, but a record
  kept out of the last 16 slots would then stop the checkpoint, which these
  small journals do not avoid. An image unit or a take must come after the
  start record is written and after every entry write of a record ahead of
  it is answered. A unit must follow the acknowledged open of its
  superblock, and units must run in unit order from the first unused one
  with image slots 16 apart. A superblock too full for the image must be
  closed and a new one opened first. A failed attempt is repeated only once
  all its units have answered, and a closed superblock may be released only
  after the next root.
- No record may overwrite a slot at or after the model's tail, a trim or mark
  may not be written into the reserve (``+reserve``), and no record other than
  a start or root or an open or close of a checkpoint superblock may be
  written into the last 16 slots.
- Every acknowledge must name a record whose beat has already been answered.
  A flush done must come after the acknowledge of every record accepted up to
  the cycle the flush was taken, and of the record each producer other than
  mm_cmd was offering in that cycle.
- The alloc producer offers no new open of a stream other than map while
  ``ckpt_alloc_open_hold`` is up, as mm_alloc does.

At the end of a test the bench waits until everything is acknowledged and then
scans the journal memory as a rebuild would. The newest valid record must be the
last one the model wrote, the 32 slots before it must hold no break, and the
latest complete root must start at the model's tail. The record and checkpoint
counters must match the model, and the fill output must equal the model's fill.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``ckpt/record_kinds``
     - Every kind but the unused ``JR_BLK_DELTA`` is written at least once,
       with three flushes.
   * - ``ckpt/ack_after_response``
     - Write responses after 300 to 450 cycles and DRAM ready at 50%, so that
       many records wait for their response.
   * - ``ckpt/trim_storm``
     - DR-15. A 128-record journal, ``JOURNAL_HIGH`` above the reserve, 20,000
       trims offered every cycle, and rare superblock open, close and erase
       records. Every superblock record must be accepted within 400 cycles, at
       least 20 of them must pass a trim held at the reserve, at least 50
       checkpoints must run, and the test must end within its cycle watchdog.
   * - ``ckpt/wrap``
     - A 128-record journal wraps at least 10 times under mixed traffic and 40
       flushes.
   * - ``ckpt/flush``
     - 60 flushes at a high rate among mixed records, at least 10 of them
       taken while a producer offered a record.
   * - ``ckpt/format_clear``
     - The journal holds random data before a format. The clear must write
       zero beats over the whole journal in order before the first record.
   * - ``ckpt/closes_trigger``
     - ``CKPT_CLOSES`` = 4, and at least 20 checkpoints start on closes.
   * - ``ckpt/random_backpressure``
     - All producers, flushes, high watermark and closes together, with DRAM
       ready at 40% and responses after 100 cycles or more.
   * - ``ckpt/hold_opens_erases``
     - Write-back passes of up to 4,000 cycles, a checkpoint after every two
       closes and many opens and erases, so that opens wait at the source and
       erases in the writer for the root.
   * - ``ckpt/reserve_flag``
     - A 256-record journal with a reserve of 120, so that
       ``ckpt_mshr_reserve`` is up for long stretches while trims wait.
   * - ``ckpt/head_takeup``
     - The writer takes up a head near the wrap of the sequence numbers, with
       a tail a quarter of the journal back, a random checkpoint number and an
       image superblock. The 32 slots after the head must be zeroed in order,
       one half beat each, before any record. Start records must carry the
       handed-over number and count up from it, and the image superblock must
       be released after the first root.
   * - ``ckpt/head_takeup_stale``
     - As ``head_takeup``, with valid records in the 32 slots after the head
       that carry the sequence numbers the writer gives those slots.
   * - ``ckpt/image_fence_stall``
     - Entry writes answered up to 400 cycles after their acknowledge, erased
       reports up to 40 cycles late and write-back passes of at most 20
       cycles. At least 20 images must wait more than four cycles after the
       write-back done for an entry write (180 of 203 at seed 14). With the
       earlier four-cycle quiet window put back in a copy of the RTL, the test
       fails: 69 image units came before the start record was written and 2
       before the erase write of an earlier record.

With the producers connected at the top level, the ten ``ckpt`` tests, the six
``csr`` tests, the five ``cmd`` tests, the ``alloc`` tests and the 30
``xlt_mshr`` tests pass, and the 34 ``xlt_mshr_ref`` tests passed before the
journal branches were merged. Verilator and slang lint are clean on the
``ckpt``, ``ckpt_small``, ``csr``, ``xlt``, ``xlt_small``, ``mshr``,
``alloc``, ``alloc_small``, ``top_small`` and ``top`` builds, and the Yosys
elaboration on ``ckpt``, ``csr`` and ``alloc_small``. The full ``make lint``
and ``make elab`` were not run. Of the top-level tests, ``top/smoke``,
``top/map_read_uncorrectable``, ``top/writeback_pass_reads``,
``top_gc/gc_overwrite``, ``top_gc/gc_read_uncorrectable``,
``top_gc/checkpoint_flush_storm``, ``top_gc/checkpoint_opens_during_writeback``
(at most 10 opens in one of 12 checkpoints) and
``top_gc/gc_map_superblock_load_race`` (3 loads from a map victim) pass, and
the journal tests listed in ``known_issues.rst`` fail for the reasons given
there. The other CI tests were not run on this branch.

The checker ``mm_ckpt_chk`` asserts that the DRAM handshakes hold, that every
write is one aligned beat, that no response arrives with nothing in flight, that
at most one record is accepted and one acknowledged per cycle, that no record is
taken during the clear, into a full journal or (for trims and marks) into the
reserve, that the open set never overflows, that no acknowledge precedes a
write response, and that mm_blk takes no erased report whose record is not
acknowledged, with at most three such records outstanding.

Rebuild unit benches
--------------------

The ``rebuild`` bench drives ``mm_rebuild_journal`` alone. For each journal a
writer model appends random records of every kind from slot 0 and sequence 0,
as after a format. It keeps up to eight superblocks open, starts a checkpoint
once the fill passes a random watermark, and writes the root parts at random
points after the start, with other records between them. A root moves the
model's tail only 33 records after its last part, and the model stops with an
error if a record would overwrite a slot at or after its tail. At the power cut
the last 0 to 32 records are in flight. Each lands with the chance given by
``+land``, and one that does not keeps the slot's previous record (a stale
record of the last lap, or zeros) or, with the chance given by ``+torn``, holds
random bits that fail the check.

The expected outcome comes from what the model wrote, not from a walk over the
slots. The head is the last record of the run of landed records that follows
the acknowledged ones. The replay starts at the start record of the latest
checkpoint whose last root part is at or before the head, or at sequence 0 when
there is none. The expected events are the records from there to the head, and
the expected scan list is the superblocks of that root's parts followed by
those of the open records after its last part. The DRAM model answers bursts
after ``+r_latency`` to that plus 7 cycles with random gaps, and it fails a
burst that is unaligned, crosses 512 bytes or leaves the journal. Each event,
each listed superblock and the result are compared in order, and a journal must
finish within 24 cycles per slot plus 20,000.

A damaged root is incomplete, or names a record other than a start record, so
the writer model keeps its tail where it was and the model never counts the
root. The expected replay then starts from the previous complete root as
before. Only when the latest complete root names a record other than its start
record does the model expect the error bit, with no root, no event and no scan
list. The damaged-root tests write their roots with at most three superblocks
per part, so that most roots have several parts, and each kind of damage they
ask for must lie after the kept root in at least 5 journals.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``rebuild/random_small``
     - 30 journals of 128 slots with up to 3,000 records, at least 20 with a
       root.
   * - ``rebuild/random_sizes``
     - 30 journals of random sizes from 2 KiB to 8 KiB in steps of 32 bytes,
       so most slot counts are not powers of two.
   * - ``rebuild/torn_tail``
     - 40 journals where 20% of the records in flight land and 80% of the rest
       are torn, with at least 150 torn slots.
   * - ``rebuild/all_landed``
     - Every record in flight lands, so the head is the newest record.
   * - ``rebuild/no_root``
     - One checkpoint that never writes its last part, in a journal that has
       not wrapped. The replay starts at sequence 0 and lists every open.
   * - ``rebuild/first_lap``
     - 60 journals of at most 60 records in 256 slots, 40% landing, so that
       the walk stops at slot 0 and at least two journals have no record
       acknowledged.
   * - ``rebuild/head_near_zero``
     - The cut leaves the head within 32 slots of slot 0 after at least one
       wrap, so the walk crosses the end of the journal. At least 25 journals
       have wrapped.
   * - ``rebuild/crc_broken_old``
     - One valid record older than the replay start, and older than the walk,
       gets a wrong check. The outcome must not change (at least 15 journals).
   * - ``rebuild/crc_broken_run``
     - One record between the replay start and the walk gets a wrong check.
       The result must have the error bit and nothing may be replayed (at
       least 15 journals).
   * - ``rebuild/seq_broken_run``
     - As ``crc_broken_run``, but the record keeps a good check and takes the
       sequence number of the previous lap, so the run breaks between two
       valid records, often inside one beat.
   * - ``rebuild/head_at_slot_zero``
     - 20 wrapped journals with nothing in flight at the cut and the head in
       slot 0, so the first beat holds the newest record and the oldest one.
   * - ``rebuild/head_at_last_slot``
     - As ``head_at_slot_zero`` with the head in the last slot, so pass 3
       reads nothing and the run and roots come from pass 1 alone.
   * - ``rebuild/backpressure``
     - Replay and scan ready at 30%, read address ready at 40%, half of the
       read beats delayed, and a DRAM latency of 100 cycles.
   * - ``rebuild/seq_wrap``
     - About 1,049,000 records in 128 slots, so the 20-bit sequence numbers
       wrap.
   * - ``rebuild/large_journal``
     - A 1 MiB journal (65,536 slots) with up to 200,000 records.
   * - ``rebuild/full_size``
     - An 8 MiB journal (524,288 slots), the largest ``JOURNAL_SIZE``.
   * - ``rebuild/zero_size``
     - A ``JOURNAL_SIZE`` of zero is refused with the error bit and no read,
       and three ordinary journals follow.
   * - ``rebuild/root_gap``
     - Every other checkpoint gets a root whose last part skips a part number
       (a root of one part is numbered 1). At least 10 of 30 journals end with
       such a root after the kept one, which must be ignored.
   * - ``rebuild/root_mixed_start``
     - As ``root_gap``, with the last part naming the record after the start
       record, so the parts carry two start sequence numbers.
   * - ``rebuild/root_repeat``
     - As ``root_gap``, with the last part repeating the number of the part
       before it (from part 2 on).
   * - ``rebuild/root_damage_first``
     - As ``root_gap`` and ``root_mixed_start``, with the damage in part 1
       and the later parts numbered on from it.
   * - ``rebuild/root_no_start``
     - Every other checkpoint gets a root whose parts all name the record after
       the start record. At least 5 journals end on such a root, which must
       give the error bit and no event.

Every test also compares the head for the writer with the model, except on a
journal that gives the error bit. The slot, the sequence number and the tail
follow from the head and the root above, and the checkpoint number is one above
the number of the newest start record the model expects in the replay. A test
with roots fails if no head carried a number.

The ``rebuild_token`` bench drives ``mm_rebuild_token``. Each verdict is
compared with a model written from the two cases of the token rule. The random
questions draw the versions of the token, the target, the stamp and the trim
from a window of five values, so equal and neighbouring versions are common,
and they cover unmapped, uncorrectable, write-buffer and PPA entries, unread
targets and tokens of other kinds. The histories take the writes, trims and
marks of one LPN, a map-page copy written back at a random point and the tokens
a scan finds (every write after the copy and some before it). Eight histories
run at once. The tokens of each are judged one at a time in random order, each
against the entry left by the ones before, and the trims and marks after the
copy are then applied as the trim step of the rebuild does. The entry must end on the
newest write, or be unmapped or uncorrectable when a trim or mark is newer.
Every verdict must be seen in at least 2% of the answers.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Test
     - What it checks
   * - ``rebuild_token/random_questions``
     - 20,000 random questions.
   * - ``rebuild_token/random_backpressure``
     - The same with questions offered at 60% and verdicts taken at 40%.
   * - ``rebuild_token/histories``
     - 5,000 histories.
   * - ``rebuild_token/histories_backpressure``
     - 5,000 histories with questions at 70% and verdicts taken at 50%.
   * - ``rebuild_token/histories_no_trim_input``
     - 5,000 histories with the trim input of the rule left unused, so that
       only the trim step holds the trims.

The ``rebuild_swap`` bench drives ``mm_rebuild_swap`` with four contexts at 4
channels, 1 way, 1 plane, 16 pages per block and 16 superblocks. Superblocks 0
to 5 are live and not scanned, 6 and 7 were erased in the replay, 8 to 13 are
scanned, 14 is scanned and was erased later in the replay, and 15 is retired.
The erase of 7 has only started, and so has that of 5, whose map stream keeps
it live. 13 was erased in the replay and opened again. A model of the applier
answers the superblock states and the erase marks, a flash model answers
one-slot reads out of order from a table of slot contents, and
``tb_rebuild_xlt`` keeps the map, answering lookups and compare-and-swaps out
of order. Each round draws eight map pages whose directory copy is scanned,
lies in flash, cannot be read or is missing, and 24 LPNs per page. The first
entry of an LPN is unmapped, uncorrectable, a write-buffer slot, an older write
in flash, a slot of another LPN, a slot that reads erased or uncorrectable, a
scanned write, or a slot in an erased superblock whose write was relocated into
the scan with its version (DR-20). In the last case the old slot can also lie
in superblock 13 and read uncorrectable, as after a cut of the new fill
(RB-25). Up to three newer or older tokens of the LPN are placed in scanned
slots, and trims and data and map-page marks go into the trim list in version
order.

The model is written from the token rule and the trim step of the
architecture. The newest token that the first entry lets in wins, which is
every token when the first slot holds another LPN, reads erased, lies in an
erased superblock or cannot be read in superblock 13 (erased and opened again),
none when it cannot be read elsewhere, and otherwise every token newer than the
slot's write or than the stamp. A slot that cannot be read outside superblock
13 lets in every token newer than the stamp of the copy that the map-page step
chose, which the bench writes into the chosen entries for half of the pages,
in the range of the trim versions. Each kept trim or data mark newer than the
stamp then applies in journal order unless the entry's slot holds a newer
write of the LPN, or cannot be read and the trim is not newer than the chosen
stamp. The marks of the map fills of the rebuild, which the bench writes into
the journal after the head in the journal layout and ends with a record of the
lap before, follow last. The head slot is the last slot of the journal in a
quarter of the rounds, so that the run wraps. To force lost swaps, the map model can change
an entry right after answering its lookup, to a scanned token that the model
would install on the way to its result. At the end every LPN must hold its
expected entry, no other LPN may have been touched, and no slot of a scanned
or erased superblock may have been read from flash. With ``+recount`` a
``mm_rebuild_count`` then runs on the same map and DRAM model, and every block
count must match a tally of the final map and the directory. Every test also
keeps a ledger of the valid counts. It starts from the entries of the first
map that the recount counts, and it follows every swap that wins and every
change the map model makes, with no decrement for a slot that was left out.
Every swap must carry ``uncounted`` exactly when the recount left its expected
slot out, and at the end the ledger must equal the counts of the final map.
Superblock 12 was also erased and opened again, and it was closed again, so an
unreadable slot there is judged as any unreadable slot. In the sequence
the recount runs before the swaps, but the unit counts whatever map it finds,
so this order tests it on maps that the swaps have changed. With
``+window_bits=b`` the swaps run in passes of 2^b map pages (31, a single pass,
by default), and the bench fails when a lookup or swap of the token step or of
the trim step names a window below one it has already seen. An LPN past the map
counts as the last window.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Test
     - What it checks
   * - ``rebuild_swap/rule_cases``
     - 40 rounds with every kind of first entry and directory copy drawn at
       least once, each followed by a recount.
   * - ``rebuild_swap/relocated``
     - 20 rounds, mostly relocated writes, without trims.
   * - ``rebuild_swap/trims_and_marks``
     - 20 rounds with four times as many trims and marks. At least one trim
       and one mark must take effect.
   * - ``rebuild_swap/lost_swaps``
     - 20 rounds with the map changed after 60% of the lookups, each followed
       by a recount. At least one swap must be lost.
   * - ``rebuild_swap/backpressure``
     - 10 rounds with lookups taken at 30%, flash reads at 30%, DRAM reads at
       40% with gaps, and long latencies.
   * - ``rebuild_swap/past_map``
     - 10 rounds, each with 6 scanned data tokens of LPNs past the map, the
       last at 0x7FFF_FFFF, followed by a recount. Every one must be dropped
       (one ``dropped`` pulse each) and no lookup may name an LPN past the map.
   * - ``rebuild_swap/one_page_passes``
     - 10 rounds in passes of one map page, with four times as many trims and
       marks and the map changed after 30% of the lookups. The lookups must
       change window at least once.
   * - ``rebuild_swap/two_page_passes``
     - 10 rounds in passes of two map pages, each followed by a recount.
   * - ``rebuild_swap/lost_pages``
     - 12 rounds, each with a ``JR_MAP_LOST`` in the trim list for a page
       whose directory word is the lost-page marker, its version among the
       token versions of the page. Tokens at or below it must end
       uncorrectable and newer ones must stay.
   * - ``rebuild_swap/rebuild_marks``
     - 12 rounds with twice as many trims, 80% of them with the ``JR_UNC`` of
       a map fill in the journal slots after the head, above every version of
       the round, a quarter of those with a bad check. Every LPN of the page of
       a mark with a good check must end uncorrectable, and a torn mark must
       change nothing. At least one mark of each kind must be drawn.

The ``rebuild_count`` bench runs two recount units side by side, one whose
window holds a quarter of the 128 blocks (four passes) and one that holds all
of them, at 4 channels, 1 way, 2 planes, 64 pages per block, 16 superblocks
and 8,128 LPNs. Each round deals out distinct slots to map entries and
four-slot plane pages to directory copies, mixes in unmapped, uncorrectable
and write-buffer entries and unmapped and lost directory entries, and fills
the block table with random entries. Every block must then hold the count of
the bench's own tally, the other 53 bits of each entry must be unchanged, the
counts must sum to the counted entries plus four per directory copy, and every
LPN must have been looked up once per pass. With ``+reuse=p`` a superblock is
erased in the replay, its erase only started, or it was erased and opened
again with p% odds. An entry in the first two is not counted. An entry in a
reopened superblock counts only when its token-table entry holds a token of
its LPN, or reads uncorrectable and the superblock is closed, and the other
slots of such a superblock hold tokens of LPNs past the map. The recount must
read every superblock state once and pulse ``facts_done`` once per round.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Test
     - What it checks
   * - ``rebuild_count/random_map``
     - Two rounds with 60% of the LPNs mapped.
   * - ``rebuild_count/full_blocks``
     - Six blocks filled to all 256 slots, so that increments of one counter
       word follow each other.
   * - ``rebuild_count/empty_map``
     - No mapped entry, so every old count must become zero.
   * - ``rebuild_count/backpressure``
     - Lookups taken at 30% with latencies up to 200 cycles, and DRAM reads
       and writes stalled.
   * - ``rebuild_count/reused_superblocks``
     - RB-26. Two rounds with 60% of the LPNs mapped and ``+reuse=50``.
   * - ``rebuild_count/reused_backpressure``
     - One round with ``+reuse=60``, lookup latencies up to 200 cycles and DRAM
       reads taken at 30% with gaps.

With the erased bit of the swap step held at zero (no DR-20), every
``rebuild_swap`` test fails. With the trim condition always true, all but
``relocated`` fail, and with the retry of a lost swap removed, all fail. With
any one of the three forwarded counter writes removed, every
``rebuild_count`` test but ``empty_map`` fails. These faults are not rows of ``dv/mutants.tsv``, so
``make mutants`` does not run them.

The ``rebuild`` bench also checks, with every event, that the journal side
reports whether the replay starts from a root.

The ``rebuild_apply`` bench drives ``mm_rebuild_apply`` alone, at 4 channels,
2 ways, 2 planes and 16 superblocks (16 block-table entries and four lines per
superblock). Each round fills the directory with random entries and the block
table with random entries that share one erase count per superblock, clears
the applier, and sends random events of every kind in journal order together
with random superblocks on the scan list. A model written from the effects
table of the architecture applies the same events to its own copy of DRAM, the
superblock states and the trim list. At the end of a round every line of the
model must match DRAM, no other line may have been written, the trim count
must match, and every superblock state and erase mark is read back through
the read port.

The DRAM model of the rebuild benches (``tb_rebuild_dram``) answers reads in
order after half of ``+read_latency`` up to its whole, and it lands each write
up to ``+write_latency`` cycles after both its halves arrived, in order, before
the response. A read served meanwhile sees the line as it was, so a read that
overtakes an earlier write of its line reads stale data and fails the
comparison. With the hazard check of the applier removed, five of the six
tests fail.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Test
     - What it checks
   * - ``rebuild_apply/random_mix``, ``random_mix_2``
     - Eight rounds of 1,500 to 3,000 events, two seeds.
   * - ``rebuild_apply/line_hazards``
     - Deltas on 16 map pages and events on two superblocks only, writes
       landing up to 120 cycles late and reads after 5 to 10, so most
       read-modify-writes meet an earlier write of their line.
   * - ``rebuild_apply/backpressure``
     - Events offered at 60% and the read address, write address and write
       data ready at 30%, 40% and 50%, with 40% of the read beats delayed.
   * - ``rebuild_apply/erase_heavy``
     - Erases and remaps eight times as frequent, with a read latency of 80.
   * - ``rebuild_apply/delta_rate``
     - Directory deltas only, over 100,000 map pages, with writes landing up
       to 80 cycles late. Each round must take at least 0.9 events per cycle
       (0.993 to 0.996 measured with ``scripts/run_tests.py --name
       rebuild_apply/delta_rate``).
   * - ``rebuild_apply/replay_twice``
     - Four rounds with erases and remaps four and six times as frequent. Each
       round is replayed once over its base and once more over the result,
       and DRAM, the trim list and the superblock states must match the model
       after both replays.
   * - ``rebuild_apply/remap_over_image``
     - DR-21, twenty rounds. A block serves from spare s1, and the base
       already holds the entry (s1, s2, 100) and the new erase count of its
       superblock. The erase, open and remap records are replayed over it,
       and the block must read back the remap's entry and erase count, checked
       apart from the model as well. With the old rule, which moved a named
       spare into the physical field at a program-fail remap, put back into a
       copy of the applier, this test and ``replay_twice`` both fail.

The ``rebuild_apply_full`` bench runs the same bench at the default geometry
(16 channels, 8 ways, 4 planes and 4,096 superblocks, so 128 lines per erase),
with the events limited to a few superblocks so that the model stays small.
Its tests are ``random_mix`` (eight superblocks and 4,096 map pages),
``line_hazards`` (two superblocks and 16 map pages, writes up to 120 cycles
late) and ``erase_heavy`` (six superblocks, erases and remaps eight times as
frequent).

The ``rebuild_seq`` bench drives ``mm_rebuild`` with the DRAM model and a
flash-read model, at 4 channels, 2 ways, 2 planes, 4 pages per block (256 slots
per superblock) and 64 superblocks. The map size is the bench parameter
``MAP_PAGES``. The CI build sets 9 map pages (36,864 LPNs), so that the
directory fills one DRAM line and the first word of a second, and the map-page
step, the directory copy and the format answer meet both a whole and a partial
line. ``rebuild_seq_full`` builds the same file at 64 map pages (262,144 LPNs,
eight whole lines) for ``make proof``. Each journal comes from the
writer model of the ``rebuild`` bench, with payloads that stay inside that
geometry, and is cut in the same way. Part 0 of a root names an image in 70%
of the roots by default and no image otherwise. Before each rebuild the bench
draws the flash contents of every superblock plane page by plane page: erased
pages, map-page copies of the first 64 map pages (of all nine in the CI
build) with stamps 1 to 8 (so that stamps tie), data slots and pads, and a share of uncorrectable slots. The
flash model answers one-slot reads from that table after a random latency and
out of order, and moves the data of an image slot into the frame the read
names before it answers. DRAM holds the journal and stale tables. When the
expected root names an image, the model tables are drawn again and programmed
into the image slots with their tokens, and a bad image has one slot that
reads uncorrectable or carries a wrong token. The model then writes that slot
of its tables with the values a lost slot takes (see "Checkpoint image" in
``interface.rst``), so the DRAM check covers the fill. Half of the data tokens name one
of the first 512 LPNs, so that many LPNs have several tokens, and the rest any
LPN. Two changes keep the flash in line with the replay. A listed superblock
that the replay leaves free or retired holds no data token, and a block that
the replayed directory names holds no data, so that no block counts more slots
than it has.

``tb_rebuild_xlt`` (in ``dv/rebuild_common``) stands in for mm_xlt. It holds
the map, which starts empty before each rebuild, and answers the lookups and
compare-and-swaps of the swap step and the recount out of order after 4 to 60
cycles.

The expected replay comes from the writer model as in the ``rebuild`` bench.
With no root, a root that names no image, or no record acknowledged, the model
formats its copy of the tables first, and the bench answers each format
request after 200 to 400 cycles by writing the formatted tables into DRAM at
that moment, so an event applied before the answer is overwritten and caught.
The model then applies the replayed events with the rules of the effects
table, marks the listed superblocks and predicts the token table from the
flash table, the superblocks in ascending number. The map-page entries are
judged by the rules of "Map-page tokens" in ``architecture.rst``. Where
scanned copies tie, the bench accepts any of them and takes the one chosen
into its model. After done, the bench compares the result, the number of
format requests, every line of the tables, the trim list and the token table,
the map-token list as a set, every superblock state with its probe mark
(set exactly for a superblock that nothing names and whose blocks hold no
token at slot 0 of page 0), the count of reads of
each scanned slot (exactly one), the single load, head and version pulses and
their values. The version must be one above the highest replayed version,
start-record counter, data version and map stamp. After the map-page checks
the bench predicts the swaps with ``swap_model``. It takes the stamp of
every page from the copy that the final directory names, the data tokens of
the scanned slots, the superblock states and the trim list. Every LPN that a
token or a trim names must then hold the entry the model gives, and no other
LPN may hold anything but the unmapped value. A scanned data token of an LPN
past the map and a listed copy of a page past the directory are left out of
the model and predict bit 4 of the result, and no lookup may name an LPN past
the map. The recount runs before the swaps, so the expected block table is
the model table with the count field of every entry set to the recount of the
lookup model's map at the load pulse and of the final directory. The lookup
model starts every journal with an empty map, so in this bench the recount
sees directory entries only, and its lookup counting is checked in
``rebuild_count``. The bench also checks the order of the steps: no lookup
before the head and version pulses, which must come together, no swap before
the load, ``rebuild_ckpt_lent`` high from the start to the hand-over and
``rebuild_mshr_hold`` high from the start until the load is answered. A start
while ``CTRL.enable`` is set must be ignored. With the format wait removed from the
sequence, four of the first eight tests failed. That was measured before the
models moved into the shared package and before the image load and the scan
were added, and it has not been repeated since.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Test
     - What it checks
   * - ``rebuild_seq/random_small``
     - 10 journals of 128 slots with up to 3,000 records, at least 6 with a
       root.
   * - ``rebuild_seq/random_sizes``
     - 10 journals of random sizes from 2 KiB to 8 KiB.
   * - ``rebuild_seq/random_seed_3``
     - 10 journals of 256 slots with up to 5,000 records.
   * - ``rebuild_seq/no_root``
     - 10 journals whose only checkpoint never writes its last part, so every
       rebuild formats first and replays from sequence 0.
   * - ``rebuild_seq/first_lap``
     - 20 journals of at most 60 records, 40% of those in flight landing, so
       that some have no record acknowledged and only format.
   * - ``rebuild_seq/broken_run``
     - 30 journals, at least 5 with a broken record in the replay, which must
       end with the error bit, no format and no write.
   * - ``rebuild_seq/backpressure``
     - Random sizes with the read address, write address and write data ready
       at 40%, 50% and 40%, 40% of the read beats delayed, reads after 50 to
       100 cycles and writes landing up to 120 cycles late.
   * - ``rebuild_seq/large_journal``
     - Three journals of 256 KiB (16,384 slots) with 20,000 to 60,000 records.
   * - ``rebuild_seq/image_load``
     - Every root names an image, at least 6 images loaded. In every test of
       the bench the first image read must be the own-table slot, while the
       entry of its block holds the block that the root names, and no other
       image slot may be read before it has answered.
   * - ``rebuild_seq/image_bad``
     - Every root names an image and half of them have a bad slot, at least
       2. A bad block-table slot has a bad second copy in half the cases. A
       lost slot must hold the fill values and set bit 3 of the result, and
       bit 5 as well for a block-table slot. At least one copy must be read
       and one block-table slot lost in both copies.
   * - ``rebuild_seq/image_stale``
     - Every root names an image, and in 60% of them one slot carries the
       token of an earlier checkpoint at the same index, with other data, and
       so does the second copy of a block-table slot in half the cases. At
       least 3 such images and one copy read. The result and the slot are
       checked as in ``image_bad``. In every test of the bench a read of the
       copy of an own-table slot must find the block that the root names in
       the entry of its block.
   * - ``rebuild_seq/scan_erased``
     - 70% erased pages, 10% uncorrectable slots, and half of the opens reuse
       a listed superblock, so that at least 5 superblocks are listed twice
       and read once.
   * - ``rebuild_seq/map_tokens``
     - 13 journals in which 40% of the plane pages are map-page copies, at
       least 59 directory entries moved to a scanned copy.
   * - ``rebuild_seq/flash_backpressure``
     - Flash reads taken at 30% and answered after 300 to 900 cycles, with
       DRAM backpressure.
   * - ``rebuild_seq/damaged_roots``
     - 16 journals in which every other checkpoint gets a damaged root of any
       kind. At least 6 end with one after the kept root, and at least 2 on
       a root without its start record, which must give the error bit, no
       format and no write.

The CI lines run half the journals of the full runs, rounded up, and every
floor is scaled by the same ratio and rounded up. ``damaged_roots`` runs one
journal more than half, because at 15 journals only one of them ended with the
error bit on its seed, and ``broken_run`` runs 30, because at 20 only 3 of its
journals broke on its seed. Each test also runs at 64 map pages as
``rebuild_seq_full/<test>_full`` in ``suite=long``, with the full number of
journals and the full floors. There ``first_lap`` and ``broken_run`` run 40
journals, ``damaged_roots`` 30, ``map_tokens`` 25, ``backpressure`` 15,
``flash_backpressure`` 12 and the others 20, and ``map_tokens`` needs 800
moved entries. Its CI floor also scales with the map (800 times 9/64 times
13/25), because at most one entry per map page can move in a rebuild.
``large_journal`` runs its three journals in both.

Shared reference models
~~~~~~~~~~~~~~~~~~~~~~~

The ``rebuild``, ``rebuild_seq`` and ``rebuild_apply`` benches take their
models from the package ``tb_rebuild_ref_pkg``. A bench file list pulls it in
with ``-f dv/rebuild_common/tb_rebuild_ref.f``, which also holds the DRAM model
``tb_rebuild_dram``. The package contains:

- the region bases of the benches (``JOURNAL_BASE``, ``DIR_BASE``,
  ``BLK_BASE``, ``REBUILD_BASE``), ``IN_FLIGHT`` (32 records), ``OPEN_LIMIT``
  and ``NO_SPARE``,
- ``record_crc``, ``make_record``, ``torn_record``, ``record_event`` and
  ``make_entry``, which build records, events and block-table entries from the
  layouts of ``interface.rst``,
- the class ``journal_writer``, the writer model and the expected replay
  described above,
- the class ``apply_model``, the applier model of the ``rebuild_apply`` bench,
- the class ``swap_model``, the token rule, the trim step and the recount as
  the ``rebuild_seq`` bench uses them.

The folder also holds ``tb_rebuild_xlt``, the map model that the
``rebuild_swap``, ``rebuild_count`` and ``rebuild_seq`` benches share.

A bench makes one ``journal_writer``, sets its fields, and then for each
journal calls ``reset`` with the slot count, ``write_journal`` with the number
of records and ``cut_and_predict``. The journal after the cut is read with
``beat``, and the prediction is left in ``expect_result``, ``expect_events``,
``expect_scans``, ``expect_image`` (the image of the kept root) and
``expect_head`` (where the journal writer resumes). The writer counts what it produced (``roots_seen``,
``torn_seen`` and so on) so that a test can demand a minimum.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Field
     - Default
     - Meaning
   * - ``superblocks``
     - 4,096
     - superblocks the open records name
   * - ``bounded``, ``dies``, ``planes``, ``map_pages``
     - 0
     - payloads inside this geometry, for a bench that applies them
   * - ``no_root``
     - 0
     - one checkpoint only, which never writes its last part
   * - ``inflight_max``
     - 32
     - records that can be in flight at the cut
   * - ``land_percent``, ``torn_percent``
     - 70, 30
     - chance that a record in flight lands, and that one which does not is
       torn
   * - ``broken_old``
     - 0
     - one record older than the replay start gets a wrong check
   * - ``broken_run``, ``broken_before_head``
     - 0, 0
     - one record of the replay gets a wrong check, taken from behind the
       walk of the newest record, or of the head when the second bit is set
   * - ``root_part_max``
     - 5
     - superblocks the writer puts into one root part
   * - ``root_fault_percent``, ``root_faults``
     - 0, empty
     - chance that a checkpoint gets a damaged root, and the kinds to draw
       from (``ROOT_GAP``, ``ROOT_MIXED_START``, ``ROOT_REPEAT``,
       ``ROOT_NO_START``)
   * - ``damage_first``
     - 0
     - damage part 1 of a root rather than its last part
   * - ``part0_image``, ``image_percent``
     - 0, 0
     - part 0 of a root names an image (in that share of the roots) or
       0x7FFF_FFFF and lists no superblock, as ``interface.rst`` lays it out
   * - ``slots_per_sb``
     - 0
     - when set, image PPAs and ``JR_DIR_DELTA`` entries name slot 0 of a plane
       page inside the geometry
   * - ``reopen_percent``
     - 0
     - share of the opens that take one of the last 16 superblocks opened

``apply_model`` is made with the dies, planes and superblocks of the bench.
``apply`` applies one event by the effects table of the architecture to the
model's own DRAM lines (``lines``), superblock states (``states``) and trim
list (``trims``). ``format`` writes the formatted directory and block table,
``fill_block_table`` writes random entries with one erase count per
superblock, and ``read``, ``write`` and ``clear`` work on the lines directly.
The directory content of the base stays in each bench.

The checkers ``mm_rebuild_jread_chk``, ``mm_rebuild_journal_chk`` and
``mm_rebuild_token_chk`` assert that the read requests, the slot stream, the
replay, the scan list and the verdicts hold until taken, that every burst is
aligned and stays within 512 bytes, that read data never finds the beat buffer
full, that a run starts only when the reader is idle and covers 1 to N slots,
and that a verdict that applies a token matches the kind of entry it was given.
``mm_rebuild_apply_chk`` asserts that the read and write channels hold until
taken and carry single beats, that line reads use their own id, that read data
never finds its FIFO full, that no write response arrives with no write
outstanding, that no line read leaves while a write of its bucket is
unanswered, and that no event is taken before the state RAMs are cleared.
``mm_rebuild_chk`` asserts that the shared read address and the flash read
hold until taken, that both format requests are one pulse together while busy,
that no event is applied before both formats are answered or, from a root that
names an image, before the image is loaded, that each step start is a single
pulse while its step is idle, that flash reads and answers come only while the
unit is busy, that write responses carry only the ids the unit sends, and that
the lookup path stays idle.

On this branch all 19 ``rebuild`` tests, all five ``rebuild_token`` tests, all
eight ``rebuild_apply`` tests, all three ``rebuild_apply_full`` tests and all
14 ``rebuild_seq`` tests pass, run together with ``scripts/run_tests.py`` and
one ``--bench`` per bench. The 14 ``rebuild_seq_full`` tests of the long suite
pass as well. Verilator lint, slang and the Yosys elaboration of
the Makefile are clean on the rebuild builds (``rebuild_journal``,
``rebuild_journal_small``, ``rebuild_token``, ``rebuild_apply``,
``rebuild_apply_small``, ``rebuild`` and ``rebuild_small``) and on ``cmd`` and
``mshr``, and Verilator lint on ``mshr_small`` and ``top_small``. The other
builds were not run. ``make mutants MUTANT_UNITS=rebuild`` kills all four
rebuild rows. The unit is not in ``mm_top`` on this branch, so no top-level
test covers it, and no other bench was run on this branch.
Journal producers in the unit benches
-------------------------------------

Each unit bench of a producer models the journal side of mm_ckpt. It takes
records with random ready, checks them against its own reference, and
acknowledges them in order after a random delay.

- ``cmd`` checks each trim record against the trims its map model applied, in
  result order, with the LPN and the version the model stamped. A trim page
  finishes in the model only at the acknowledge of its record, so a trim
  command that completes earlier fails the existing page check. A flush
  request is answered with one done pulse after up to 2,000 cycles, and a flush
  that completes before the done of its checkpoint fails. At every drain the
  counts of checkpoint requests and flush completions must equal the flushes
  sent, and no trim record may be left unanswered.
- ``alloc`` checks that an open record names the stream and superblock of a
  grant, runs the close checks (all summary units issued, no program or swap
  open) when the close record is accepted, and fails a close that reaches the
  mm_blk port before its record is acknowledged.
- ``gtd_blk`` checks each ``JR_DIR_DELTA`` against the write-back updates its
  model accepted and each ``JR_MAP_LOST`` against the lost swaps that won,
  with the map page and the entry replaced. Every entry write offered to DRAM
  must find the record of its value acknowledged, except the new location of
  a relocation swap, which has none, and every expected record must have been
  sent when the bench drains. With the acknowledge gate of ``mm_gtd_write``
  removed in a copy of the tree, ``gtd_blk/random_small_1`` fails at its first
  entry write.
  The bench also sends a write fence to mm_gtd about every 500 cycles, as the
  start acknowledge of a checkpoint does, and every fence must be answered
  before the bench drains. ``mm_gtd_fence_chk`` pairs the n-th acknowledge
  with the n-th record write, follows the answers of each DRAM id in order,
  and fails an answer that comes while the write of a record acknowledged
  before its fence is unanswered. With the answer cut down to the queued
  records alone in a copy of the tree, ``gtd_blk/directed_small`` and
  ``gtd_blk/random_small_1`` fail on it.
- ``gc`` takes erase records and ``JR_UNC`` marks on their two ports, each
  with its own ready and acknowledge order, and checks the erase count after
  the erase against the count its victim answer gave plus one. A lost map
  page has no record of mm_gc, and its frames are freed at the directory
  answer.
- ``fail`` checks each ``JR_REMAP`` against the entry its block-table model
  holds after the remap (physical block, spare, switch page and state).
- ``xlt_mshr`` and ``xlt_mshr_ref`` check that each mark is ``JR_UNC`` with the
  map flag and version 0. ``xlt_mshr_ref`` also checks that it names a map page
  whose read the bench made uncorrectable, and ``xlt_mshr`` that the marks
  equal the uncorrectable map reads at the end of a test.

The checkers of mm_cmd and mm_mshr assert that a record is held until taken,
is of its one kind, and that no acknowledge arrives with no record accepted or
no page waiting for it. ``mm_ckpt_writeback_chk`` asserts that a write-back
request is held until mm_mshr takes it, that no second request comes while one
runs, and that each done of mm_mshr is passed on in the next cycle.

Formal proofs
=============

``make formal`` runs the SymbiYosys proofs of ``dv/formal``. Each harness
instantiates one unit of ``rtl/`` unchanged and drives its inputs with free
values inside the rules that the specification gives for those ports. The
update-table and waiter harnesses use the sizes of the package, and the tag
harness sets the size parameters of mm_xlt. The properties are immediate
assertions on shadow state kept by the harness and, in the tag harness, on
state of the unit read by hierarchical reference, because Yosys takes no
sequences. A proof passes only when
sby writes ``PASS`` to its status file. A failed, undecided or timed-out proof
fails the target, and every process of a proof is held to 300 CPU seconds.

All three proofs are bounded, and the depth is set in the sby file and
repeated below. On an earlier version of the update-table harness, ``abc pdr``
had not converged when it was stopped after about 80 CPU seconds. A
k-induction run of the update-table harness at depth 6, with no helper
assertions, failed its step at once from a state in which the expected
entries of the harness do not match the slots of the table, and no helpers
have been written for it. k-induction was not tried on the waiter lists, which
hold about 70,000 bits of RAM, too many to bit-blast for ``abc pdr``. Data
flops that no reset reaches start free. The attempts at an unbounded tag proof
are described with that proof.

Update table and compare-and-swap
---------------------------------

The conditional update is decided in ``mm_xlt_update``, at its apply step,
from the entry that the line read returned or that the earlier update of the
same entry left. ``mm_xlt_update_formal`` follows one tracked entry and keeps
a reference entry that takes each update in the order the updates enter the
table (rule 5 of the ordering rules). At each admission it records the entry
the update must find, the entry it must leave, and whether it must write.

The assertions are:

- A map write that lands on the tracked entry comes from an update of that
  entry that must write, and carries the entry the reference gives it.
- Each update of the entry answers with the entry the reference found and, for
  a compare-and-swap, the reference outcome.
- When an update answers, its write has landed if it must write, and no
  write of it has landed otherwise.
- Once no update of the entry is in the table, DRAM holds the reference entry.

A host write or trim admitted before a compare-and-swap therefore makes the
swap fail, and a swap that fails leaves DRAM unchanged. The swap of mm_alloc
(write-buffer value to PPA) and the relocation swap (old PPA to new PPA) take
this path, as do the uncorrectable marks of mm_gc.

The harness constraints are:

- An update enters only while the table has a free slot, as mm_xlt admits it.
  The harness also holds at most three updates in the table at once.
- The pipeline accepts only the pin release offered, and retires a slot only
  after accepting its release.
- The ring returns each line read once. A read of the tracked entry returns
  the DRAM word unless a write to it has landed and is not answered yet.
- DRAM answers each write once, after it has taken both address and data.
  Write readiness, answers and the valid-count stall are free.
- Entries take four values, one of them a write-buffer slot with the same
  value field as a PPA. Keys take 16 values over two DRAM lines, and the
  tracked entry is the sixth entry of the first line, so that updates of other
  entries of its line are interleaved with its own.

Waiter lists
------------

``mm_mshr_waiters_formal`` drives ``mm_mshr_waiters`` with free inserts on miss
entries and retry lists, retry events and replay back-pressure, and tags one
inserted request. The proof starts from the state just after the node sweep,
which ``sim`` reaches in 529 cycles and writes back as the initial state.

The assertions are:

- The tagged request is replayed at most once, only after it was inserted, and
  unchanged.
- When a replay of its miss that started after the insertion is done, the
  tagged request has been replayed.

The harness constraints are:

- Nothing enters before ``init_done``.
- A miss is replayed once at a time, at least two cycles after its last
  insertion, and takes no waiter from its replay request until its replay is
  done. This is the hand-over of mm_xlt and the done sequence of mm_mshr.
- Inserts use two miss ids and two sets, and any insert can go to the shared
  retry list.

The tag-state races of mm_xlt (a miss to a page under write-back, an eviction
that races a new miss) reach these lists as inserts on a miss entry or a retry
list, which the harness lets arrive in any order. The races themselves are in
mm_xlt and are not part of the proof. A request on a retry list is checked
only for duplication, because its replay depends on later retry events.

Map-cache tag ownership
-----------------------

``mm_xlt_tags_formal`` instantiates the whole of ``mm_xlt`` at 32 cache slots
(two sets of 16 ways) and eight map pages, so that four pages share each set.
Its assertions read the tag RAM inside ``mm_xlt_tags`` by hierarchical
reference and check ordering rule 1 of the architecture.

The assertions are:

- No two valid ways of one set hold the same map page. This is checked on the
  RAM contents in every cycle once the set has been swept.
- A tag write gives a way a new page only as a LOADING take of a way that was
  invalid, or RESIDENT, clean and unpinned. It never does so while a fill or a
  write-back of that way is pending in the harness, and a valid way never
  becomes invalid.

The helper assertions below were written for k-induction and are checked in
the bounded run as well:

- The compare in stage 2 sees the row that the RAM holds once the write of the
  same cycle is in, and stage 3 holds the row that it writes over.
- The addresses registered inside the tag banks are those of the stages that
  use them, and nothing is in the pipeline during the sweep.
- A take or a write-back start is in the RAM (LOADING or WRITING) before its
  report reaches mm_mshr. A pending fill or write-back names a way in that
  state, and a fill-done or write-back-done op in the pipeline finds its way
  still LOADING or WRITING.

The harness constraints are:

- mm_mshr sends a fill done only for a way whose take it was told of and has
  not filled, and a write-back done only for a way whose write-back start it
  was told of and has not answered. Unpins, flush visits, replays, the miss
  ids, the free count and the sweep-only input are free.
- The ring, the update table and the response queue reach the tags only
  through their counts and the pin releases of the update table. These nets
  are cut (``cutpoint``) and take any value in any cycle, so a pin release
  can name any way.
- The three requesters and the replays send any operation on any of the eight
  pages. ``CACHE_LIMIT``, ``DIRTY_WAYS`` and the valid-count stall are free in
  every cycle.

The property is per set, because a page can sit in two sets after a change of
``CACHE_LIMIT``, which the architecture allows.

We tried k-induction (smtbmc yices) with the helper assertions. At k = 3 the
step failed from a state that reset never reaches, in which stage 3 holds a
decision that is a take and a write-back start at once. At k = 5 the step was
still undecided when it was stopped after about 450 CPU seconds. A scratch
version with more helpers (the decisions of stages 3 and 4, and at most one
report, pending bit or done op per fill or write-back of a way) was undecided
at k = 2 after 400 CPU seconds, and those helpers are not in the harness.
``abc pdr`` reached frame 13 without a result and was stopped at a 400
CPU-second limit. The proof is therefore bounded. The first request after the
sweep takes its way in step 6, so depth 9 covers two takes of one set in
flight together.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 24 28 16 32

   * - Proof
     - Engine
     - Depth
     - CPU seconds (``make formal``)
   * - ``xlt_update``
     - smtbmc boolector
     - 11
     - 128
   * - ``mshr_waiters``
     - smtbmc boolector
     - 12
     - 57
   * - ``xlt_tags``
     - smtbmc yices
     - 9
     - 34

The figures are from one ``make formal`` run, which took 219 CPU seconds in
all against its limit of 300.

Each proof was also run once with a fault planted in a scratch copy of the RTL,
with the same harness and depth.

.. list-table::
   :header-rows: 1
   :widths: 18 38 44

   * - Proof
     - Planted fault
     - Result
   * - ``xlt_update``
     - An update that joins a finished update of the same entry takes the
       entry from before it (``tail_final`` from ``old_q``).
     - Failed at step 10. The entry holds PPA 1 and a trim of it retires. A
       swap that expects PPA 1 joins the trim in that cycle and lands, and its
       write reaches DRAM.
   * - ``xlt_update``
     - The compare ignores the write-buffer flag.
     - Failed at step 6. The entry holds write-buffer slot 1, and a swap that
       expects PPA 1 lands.
   * - ``mshr_waiters``
     - A second waiter of a miss drops the list behind it (``next_valid`` of
       a miss insert tied to 0).
     - Failed at step 10. Two waiters are inserted on miss 0, and its replay
       returns one of them and ends, so the tagged request is lost.
   * - ``xlt_tags``
     - A LOADING way does not count as a match in the compare.
     - Failed at step 8 on the main property. Two misses on page 7 enter
       back to back. The second sees the take of the first as LOADING, takes
       another way of set 1, and both ways hold page 7.
   * - ``xlt_tags``
     - The compare in stage 2 misses the write of stage 3 (its forward
       removed).
     - Failed at step 6 on the forwarding helper. With the helper assertions
       removed, the harness failed at step 7 because the op right behind a
       take in the same set wrote back the row from before the take, so the
       taken way became invalid again.

Checker assertions
------------------

The same properties run in Verilator through the bound checkers:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Checker
     - Assertions
   * - ``mm_xlt_chk``
     - ``cas_lands_on_expected``, ``cas_result``, ``failed_cas_writes_nothing``,
       ``host_update_applied`` at the apply step, and
       ``update_order_per_entry``: an update that joins an earlier update of
       the same entry applies after it, on the entry it left. A shadow copy of
       the tag rows takes every tag write, and ``tag_write_unique``,
       ``tag_write_one_owner`` and ``tag_row_forwarded`` check each written
       row and each compared row against it, as in the tag proof.
   * - ``mm_mshr_chk``
     - ``replay_of_waiting_request``: every replayed request is one that was
       inserted and not yet replayed.
   * - ``mm_gc_chk``
     - ``mark_lands_on_expected``: an uncorrectable mark reports success
       exactly when the entry found equals the PPA it expected.

We ran the benches that bind these checkers with ``scripts/run_tests.py -j
1``. The ``xlt_mshr`` and ``xlt_mshr_ref`` benches passed all 66 tests, the
``gc`` bench its 20 tests, and the ``alloc`` and ``gtd_blk`` benches 72 of 72.
The ``top`` benches were not run with these checkers. After the three tag-row
assertions were added, the ``xlt_mshr`` and ``xlt_mshr_ref`` benches were run
again and passed all 66 tests. No other bench was run with them. In a scratch
copy with the LOADING-match fault of the tag proof, ``tag_write_unique`` failed
in ``xlt_mshr/smoke`` and ``xlt_mshr/coalesce_and_trim_while_loading``, and
with the stage 3 forward removed, ``tag_row_forwarded`` failed in
``xlt_mshr/smoke``. ``tag_write_one_owner`` has not been seen to fail.

Coverage
========

Code coverage and the cover points are taken from the tests of ``make test``,
with no second build or run. ``scripts/run_tests.py`` builds every bench with
``--coverage-line`` and ``--coverage-user``, and toggle coverage is left out.
``dv/coverage.vlt`` turns off the line points of the bench sources, so only
the RTL and the cover properties of the checkers are instrumented. Every test
writes its own data file, ``<bench>/<test>.dat`` in the build folder, and
``run_tests.py`` lists the tests of its last call in ``coverage_runs.txt``
there. ``make coverage`` merges the data files of that list with
``verilator_coverage``, keeps the points that lie in ``rtl/``, applies the
exclusions and prints the figures. It builds and runs nothing.

Counting
--------

A point is counted once for its place in the source (file, line, column, type
and arm), so every instance of a module and every bench that builds it adds to
the same point. Verilator only instruments the code that a bench elaborates, so
a generate branch that no bench geometry builds has no point and needs no
exclusion. The two figures are defined as follows:

- A line is a source line named in the line set of a line or branch point. It
  is hit when some point that names it was hit in some test.
- A branch is one arm of a decision. These are the ``if`` and ``else`` points
  of a one-line ``if`` and the ``cond_then`` and ``cond_else`` points of a
  ``?:`` (type branch), and the ``if``, ``elsif``, ``else`` and ``case`` points
  of a decision whose arms span several lines (type line). An ``if`` without an
  ``else`` still has an ``else`` point, and it counts. Block points, which
  stand for straight-line statements, count for lines only.

Verilator places no point in a package function, so the functions of
``mm_pkg`` are counted in neither figure.

``make coverage`` fails in any of these cases:

- below 90% of the lines or 90% of the branches of the RTL, overall
- no ``coverage_runs.txt``, a last run built with ``--no-coverage``, or a run
  with no test
- a test of the list without its data file. A test stopped by ``$fatal``, a
  crash or a time-out writes none.
- a line of a data file or of the merged file that cannot be parsed, a point
  of an unknown type, or no point at all
- an exclusion whose line range matches no point of a file that was built
- in a run of every CI test, an RTL file with no point and no exclusion

Exclusions
----------

``dv/coverage_exclusions.txt`` holds every exclusion, one a line, as three
fields separated by ``|``: the file, the place and the reason. The place is a
line range (``N``, ``N-M`` or ``*`` for the whole file) or a text that exactly
one line of the file must contain, which keeps the entry in place when lines
move. The points whose first line lies in the place are left out of both
figures, and so are its lines. Honest reasons are code that only feeds
assertions, a default arm that cannot be reached by construction, and a file
without points. Code that no test reaches is a coverage hole and stays in the
figure.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Exclusion
     - Reason
   * - ``mm_pkg.sv``
     - Types, constants and functions, where Verilator places no point.
   * - ``mm_csr.sv``
     - Instances and plain continuous assignments, where Verilator places no
       point.
   * - Default arms of the state machines of ``mm_gc`` (pick), ``mm_gc_mark``
       and ``mm_gc_token``
     - Each state is reset and every arm assigns a state of its enum. The
       enums of the first two leave encodings unused, and the four states of
       ``mm_gc_token`` use every encoding of its two bits.

Reading the report
------------------

The first line names the benches whose tests were merged and says when they
are only part of the CI tests, as after ``run_tests.py --bench``. The figures
are then taken over the RTL that those benches build, and the units that none
of them builds read ``not built``. A table follows with the lines and branches
hit per unit (the files of ``rtl/mm_<unit>.f``, the common blocks of
``rtl/mm_common.f`` and ``mm_top.sv``) and overall. Then every cover property
of ``dv/checkers`` is listed with its hits, summed over instances and tests, or
as ``not built`` when no bench of the run binds its checker, and the points
never hit are named. The merged data is kept in ``coverage.dat`` of the build
folder, and ``verilator_coverage --annotate <folder> build/test/coverage.dat``
writes the sources with the count of every point.

Measured figures
----------------

The figures of the final run of this landing are in `Results of the final
run`_. Its ``make coverage`` took 4 CPU seconds.

Cover points
------------

The cover points of the test plan (the last column of the first table under
Tests) that can be seen at the ports of ``mm_top``, at the ports of its units
or between them are cover properties in their own checkers. Each is bound like
the unit checkers and listed in the same bench files. The points about the bench itself, such as
overlapping commands on one LPN, figures printed as ``MEASURE`` or checks of
the audit, stay as counts that the tests print.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Checker
     - Cover properties
   * - ``mm_top_cover``
     - Read from the write buffer, read of zeros, release, a command done with
       each of the six statuses, flush done, flush at the critical watermark,
       each failed flash status (program, erase, uncorrectable, erased), a
       rise of ``irq``, pool empty, uncorrectable host and map reads, a DRAM
       error response, a superblock take that waits or is held by a
       checkpoint, a checkpoint superblock granted, a checkpoint done, a
       record waiting on a full journal, a failed image unit, a reset with
       commands open, and the start and end of a rebuild.
   * - ``mm_xlt_cover``
     - Miss taken, coalesced, parked and unparked, a trim that waits on a
       miss, no miss entry left, write-back started, a release held, host
       lookups of unmapped, buffered, flash and uncorrectable entries, a swap
       of mm_alloc lost, and swaps on the GC port done and lost. At ``mm_top``
       the relocation swaps come through the mm_alloc port, and the GC port
       carries only the uncorrectable mark of a failed GC read.
   * - ``mm_mshr_cover``
     - Directory answers of a page never written, lost and in flash, map load
       sent and failed, an uncorrectable fill, replay, write-back sent and
       done, a write-back at the journal reserve, and the start and end of a
       checkpoint flush.
   * - ``mm_gc_cover``
     - Data, map and wear-leveling victims, a victim without summary, an
       empty victim, a released checkpoint superblock, one-slot and
       whole-page reads, a failed read, a read at the critical watermark,
       relocated data slots and map pages, the map hold, a lost swap, a lost
       map page, erase, erase fail, wear swap and the map reserve taken.
   * - ``mm_fail_cover``
     - Program fail, on two planes and with no switch page left, answers with
       a spare and with a plane skipped, erase fail, remaps written, covered
       and refused, retire, a lost summary, a remap while some plane has no
       spare left, and the factory spares and retired superblocks that a
       format hands over.

Cost
----

Line and branch counters make a top-level test run about 1.5 times as long,
because a top-level test spends its time in the RTL, where every block and arm
then increments a counter. Every unit below ``mm_top`` is built by a unit bench,
so the top-level benches count lines and branches only in ``rtl/mm_top.sv``
and ``rtl/mm_ckpt_writeback.sv`` (``dv/top/coverage_top.vlt``) and keep every
cover property. The figure of each other file comes from its unit benches.
These two files are the ones that no unit bench instantiates.

We measured the cost with ``run_tests.py`` on the shared machine at a load of
10 to 21, with cold builds. The figures are CPU seconds.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Bench
     - Build without
     - Build with
     - Tests without
     - Tests with
   * - ``xlt_mshr`` (32 tests)
     - 47.4
     - 64.7
     - 87.3
     - 95.8
   * - ``gc`` (20 tests)
     - 92.4
     - 109.5
     - 56.4
     - 66.8
   * - ``top_gc`` (4 tests), every RTL file counted
     - 393.7
     - 484.5
     - 51.1
     - 79.8
   * - ``top_gc`` (the same 4 tests), ``mm_top.sv`` counted
     - 393.7
     - 375.9
     - 51.1
     - 49.6

The four ``top_gc`` tests are ``checkpoint_flush_storm``, ``gc_erase_fail``,
``gc_host_overwrite_during_copy`` and ``journal_register_clamps``. All unit
benches together, with coverage, took 1,362 CPU seconds of builds and 648 of
tests (292 tests), and gave 98.8% of the lines and 97.7% of the branches of
every unit but ``mm_top`` (``scripts/coverage.py`` on that run).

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

GC throttle
-----------

The share of GC work in the program and erase slots of a die is measured in the
unit bench by ``sched/throttle_levels_default`` and
``sched/throttle_levels_small`` (``make test``). The expected share comes from
the watermark rule of the architecture, coded again in the bench.

- Watermarks: ``FREE_LOW`` 40 and ``FREE_CRITICAL`` 8, so the midpoint is 24.
- Eight phases of 10,000 cycles at the default geometry and 6,000 at the small
  one, with free counts of 100, 40, 24, 23, 9, 8, 8 and 100.
- Four dies take all programs and erases. In phases 0 to 5 the bench keeps
  eight host programs (hot and cold streams) and eight GC operations (GC-stream
  programs and erases) waiting on each of them. Phase 5 adds map-stream
  programs. Phase 6 offers host programs only and phase 7 GC work only. Host and
  GC reads are offered on 5% of cycles each in every phase.
- Counted: programs and erases whose block request leaves from 300 cycles after
  the phase starts to its end. A one-kind phase counts from the cycle the other
  kind has drained.
- Pass: in a phase with both kinds, GC takes its share of the counted slots
  within 4 slots plus 2% of them, and at the critical level no host program
  goes at all. A map program is issued in phase 5, and no read waits more than
  500 cycles from acceptance to issue. A kind offered alone takes every slot,
  at no less than 0.6 times the mean slot rate of the phases with both kinds.

.. list-table::
   :header-rows: 1
   :widths: 16 14 35 35

   * - Free count
     - GC share
     - Host and GC slots, default geometry
     - Host and GC slots, small geometry
   * - 100
     - 2/8
     - 148 and 52
     - 215 and 71
   * - 40
     - 4/8
     - 114 and 113
     - 149 and 149
   * - 24
     - 4/8
     - 107 and 106
     - 150 and 150
   * - 23
     - 6/8
     - 60 and 178
     - 76 and 233
   * - 9
     - 6/8
     - 63 and 189
     - 74 and 221
   * - 8, with map programs
     - 8/8
     - 0 and 157
     - 0 and 282
   * - 8, host only
     - 8/8
     - 188 and 0
     - 191 and 0
   * - 100, GC only
     - 2/8
     - 0 and 204
     - 0 and 178

The sched and csr benches were run in full on this RTL with
``scripts/run_tests.py --bench sched --bench csr``, and ``make lint`` and
``make elab`` were run on the ``sched``, ``sched_small`` and ``csr`` builds
only. The other benches and builds were not run, because ``mm_top`` does not
yet connect the GC ports of mm_sched and mm_csr.
GC unit bench
=============

``dv/gc/tb_gc.sv`` builds mm_gc at three geometries and runs one per test
(``+geometry=``). Geometry 0 (4 channels, 1 way, 1 plane, 16 pages, 4,960
logical pages) has a summary of under one slot, read slot by slot. Geometry 1
(8 channels, 1 way, 2 planes, 256 pages, 800,000 logical pages) has a summary of
two units, read as four whole plane pages. Geometry 2 is the default build.

The models in ``dv/gc/tb_gc_harness.sv`` are written from the port plan and the
architecture:

- **mm_blk.** A list of closed superblocks with their valid counts, answering
  victim requests with the emptiest of the kind asked. A count that falls to
  zero on a victim sends the zero report, a clear zeroes a stale count, the
  fence is met after a random delay, and the erased report returns the
  superblock. It drives the pool count, the wear-leveling status and the map
  reserve.
- **mm_xlt and mm_gtd.** The map and the directory, answering lookups with a
  random latency and in any order, and applying uncorrectable marks and
  lost-page swaps. A mark that wins takes a fresh version. With ``+mark_race=``
  a host write or a write-back of the page lands before that share of the
  marks, which then lose.
- **mm_ckpt.** Takes journal records with random backpressure and acknowledges
  them in order after up to ``+ack_delay=`` cycles, or in the cycle it takes
  them with ``+ack_now=1``. Each record must be one the other models expect: a
  ``JR_UNC`` for each won data mark with its LPN and version, a
  ``JR_MAP_LOST`` for each won lost-page swap with its map page and old PPA,
  a ``JR_SB_ERASE_START`` for each victim once its fence is met, with the
  stream of its lane, and a ``JR_SB_ERASE`` for each victim once all its dies
  have returned. The
  frames of a mark count as in use until its record is acknowledged.
- **mm_sched.** The token of every slot, and the summary words, which a summary
  read copies into the DRAM model. A slot read writes a marker word per slot
  into its frame. Reads and erases finish after a random delay, and reads and
  erase fails can be injected.
- **mm_alloc.** Takes relocations with random backpressure and, after a random
  delay, swaps the entry from the old PPA to a new one if it still holds the old
  PPA, then reports the done with the outcome.
- **Host traffic.** Overwrites of victim LPNs and of live map pages at a set
  rate, each taking the entry off its slot and its count.
- **DRAM.** Line reads of the GC buffer with a random latency, in order.

Every port sees random backpressure when ``+ready=`` is below 100. The models
flag a read, lookup or relocation that is not for a victim before its fence, a
lookup of a summary slot, a second lookup of a slot, a read of a slot that was
never valid, a frame used twice, a relocation whose LPN, version, frame content
or old PPA differs from the slot, a clear or fence while work of the victim is
in flight, a fence before the zero report, an erase before the fence is met or
before its erase-start record is acknowledged, an erased report before every
die has returned or before its erase record is acknowledged, and any output
active in reset.
At the end every entry must be off the erased superblocks, every slot that was
valid and not overwritten must have been relocated exactly once, every lost
map page must hold the lost-page marker, the statistic pulses, the
``MAP_LOST`` pulses and the interrupt events (with the LPN of each won data
mark, in order) must match the model's counts, and every expected record must
have been taken and acknowledged. The checkers of
``mm_gc_bind.sv`` run in every test.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``data_mixed``
     - Three data victims with valid, invalid and pad slots, no clear.
   * - ``data_mixed_wide``
     - One data victim at geometry 1, with whole-page summary reads.
   * - ``host_overwrite``
     - Host overwrites during the copies, so some swaps are lost and counted.
   * - ``map_victim``, ``map_victim_wide``
     - Map victims with live and dead pages, the second with write-backs that
       race the relocation.
   * - ``map_preempt``
     - A map victim preempts a data victim after 3,000 lookups. At most one
       data lookup may go out while the map victim is scanned, and the data
       victim must resume and finish.
   * - ``wear_victim``
     - A wear-leveling victim with the pool not low.
   * - ``stale_count``
     - A victim whose count is five too high gets exactly one clear, only after
       every slot has been looked up.
   * - ``empty_victim``
     - A victim with no valid slot at its pick is fenced without summary reads.
   * - ``read_uncorrectable``
     - Uncorrectable slot reads are marked in the map (DR-07), journaled and
       logged, and the victim still reaches its erase.
   * - ``read_uncorrectable_race``
     - As ``read_uncorrectable`` with 40% of the marks overtaken by a host write
       and every record acknowledged in the cycle it is taken. An overtaken
       mark must free its frame with no record and no event.
   * - ``map_read_uncorrectable``
     - Uncorrectable map-page reads take the lost-page marker (DR-17), and the
       map victim reaches zero without a clear.
   * - ``map_lost``
     - DR-17 at geometry 1 with a data victim, two map victims, 25% of the map
       page reads uncorrectable, 30% of the lost-page swaps overtaken by a
       write-back, backpressure and acknowledges up to 80 cycles late. At least
       two pages must be lost.
   * - ``random_backpressure``, ``random_backpressure_wide``
     - Several victims of each kind, host traffic, preemption, uncorrectable
       reads, erase fails and backpressure on every port.
   * - ``reset_mid_victim``
     - Reset during a victim, then a fresh set of victims to completion.
   * - ``full_size``
     - One data victim at the default geometry (523,776 data slots).
   * - ``slow_flash``
     - Model latencies up to 200 cycles and relocations that take up to 1,500
       cycles to finish. All 64 frames and all 64 translation credits must be
       in use at some point, so relocation is not run one slot at a time.

All 18 tests passed with ``scripts/run_tests.py --bench gc --build build/test -j 2``
after the uncorrectable GC reads were built. Before that, all 16 tests passed with ``scripts/run_tests.py --bench gc``, the longest
(``full_size``, 498,012 cycles) in about 10 seconds. In ``full_size`` the whole
victim (523,776 data slots, 1% of them valid) took 498,012 cycles from reset to
its erased report, so the scan ran at close to one summary word per cycle. The four gc mutant rows were
run with ``scripts/mutants.py run --units gc``: three were killed and M31
survived as a waived row. It is proved equivalent now (see "Mutant table").

Map-cache tests for garbage collection
======================================

The unit benches check the epochs in every test, not only in those below. The
``xlt_mshr`` bench moves ``blk_epoch`` on every 97 cycles unless a test says
otherwise, and its directory model hands out a random epoch with each location.
It checks that each host lookup is counted once, in the epoch current in the
cycle it was counted, and no later than its result, and that each map load
leaves its epoch within six cycles of its read completing (or of its location,
for a page never written). The ``cmd`` bench does the same for page reads, with
random epochs in the results of its mm_xlt model. The ``gtd_blk`` bench checks
that each load location reports the epoch current when it was served.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``xlt_mshr/gc_cas``
     - GC lookups and swaps on loaded and loading pages: to a new PPA, to the
       uncorrectable value, from a PPA the entry no longer holds, and behind a
       host write that wins. Then three times the GC credits of lookups, held
       back at the port by the bench. The valid-count changes are compared with
       the reference map.
   * - ``xlt_mshr/gc_cas_uncounted``
     - RB-26. GC swaps over eight loaded pages, half of them with
       ``uncounted``, to a new PPA, to unmapped and from a PPA the entry no
       longer holds. A swap with the flag that wins must send the increment of
       its new slot and no decrement, and every other swap its usual changes.
   * - ``xlt_mshr/epoch_replay``
     - A hit is counted in epoch 1, and three lookups that wait on a held load
       are not counted until their replays hit in epoch 2.
   * - ``xlt_mshr/epoch_balance``
     - Random traffic with GC requests and an epoch change every 13 cycles.
   * - ``xlt_mshr/cache_limit_one_way``
     - One way of one set (``cache_ways`` 1, ``cache_set_bits`` 0). Every take
       lands in slot 0, results match the reference, and the pages are evicted
       and loaded again.
   * - ``xlt_mshr/cache_limit_three_ways``
     - Three ways of four sets, with write-back pressure.
   * - ``xlt_mshr/random_9_gc``
     - Random traffic with a quarter GC requests and writes overtaking reads.
   * - ``gtd_blk/relocate_small``, ``gtd_blk/relocate_default``
     - A relocation swap that wins and one that fails, a write-back and a
       relocation of one page in flight together in both orders, updates that
       finish out of order with their done pulses in order, and both lookup
       ports busy at once, where a waiting port may be passed over at most once.
       Then DR-17: a lost-page swap from the current copy writes the marker,
       which a miss and a GC lookup find, one from a replaced copy fails, a
       write-back replaces the marker without a decrement, and a write-back
       and a lost-page swap of one page meet in both orders. A lost-page swap
       must send a decrement of four and no increment, and no done pulse.
   * - ``gtd_blk/format_bad_blocks_small``, ``_two_planes``, ``_default``
     - A bad-block table in the DRAM model with twelve blocks (three in one
       plane, one listed twice) and one outside the geometry, with random bits
       in the ignored top of each entry, then a format. The remapped entries are compared
       with a model of the spare order. Lookups of all planes and of the bad
       plane alone must reach the spares, a lookup of the neighbouring plane
       alone must get its own block, and a second format must give the same
       spares.
   * - ``gtd_blk/format_table_full_small``, ``_two_planes``
     - A table of 8,191 - ``SUPERBLOCKS`` + 5 entries of plane 0 of die 1 at
       random superblocks, five more than the spare numbers of the plane, then
       one entry of another plane. Each block must end on the spare of its last mapped
       entry, the passed-over entries must take no spare, the last entry must
       get the first spare of its plane, and mm_fail must count one spare per
       mapped entry. Lookups of every remapped block follow.
   * - ``gtd_blk/random_gc_small``, ``gtd_blk/random_gc_two_planes``
     - Random traffic with GC lookups, relocations and lost-page swaps from
       current and old copies, checked against the directory model, the valid
       counts and the done order. Both outcomes of the lost-page swap must
       occur.

These tests and every other test of the ``xlt_mshr``, ``xlt_mshr_ref``,
``cmd`` and ``gtd_blk`` benches pass with ``scripts/run_tests.py``, and ``make
lint`` and ``make elab`` are clean for the ``xlt``, ``xlt_small``, ``mshr``,
``mshr_small``, ``gtd``, ``gtd_small`` and ``cmd`` builds. The top-level benches
were not run on these units, because ``mm_top`` does not connect their new
ports yet, and no top-level test covers the epochs or the relocations.
Write-back on request
=====================

The ``xlt_mshr`` bench drives the flush port of mm_mshr and checks the result
against the flash images of its write-back model, not against the tags. At the
request it takes a copy of every entry of its reference map that no update in
flight can still change. At the done pulse, each copied entry must read back
from the newest flash copy that the directory model names, unless the bench
sent an update of that LPN after the request. The ``gtd_blk`` bench checks at
every write-back done that the directory entry in its DRAM model already holds
the new location, and the mm_gtd checker counts that no answer of an update
that wrote its entry leaves before the DRAM response of that write.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``xlt_mshr/flush_on_request``
     - 300 map pages written and partly trimmed with no threshold write-backs,
       one page WRITING with a slow write-back and dirty again at the request,
       and random hits and misses on 200 other pages while the flush runs. The
       flush must end, every copied entry must be on flash, and requests must
       be answered meanwhile. A second flush then covers the traffic of the
       first.
   * - ``xlt_mshr/flush_during_random``
     - A flush every 7,000 cycles under random traffic with a dirty-way
       threshold of four, each checked at its done pulse.
   * - ``xlt_mshr/flush_with_reserve``
     - As ``flush_during_random`` with a threshold of two and a flush every
       5,000 cycles, and ``ckpt_mshr_reserve`` raised for 1,500 of every 4,500
       cycles. Once the flag has been up for eight cycles, a write-back may
       start only while a flush runs, and at least one must start then.
   * - ``gtd_blk/slow_writes_small``, ``gtd_blk/slow_writes_default``
     - The directed directory sequence with DRAM responses 200 to 400 cycles
       late, so that every answer waits for its write.

At the top level, ``top/writeback_pass_reads`` times one pass asked for by a
checkpoint over a cache with 900 of its 1,024 ways dirty, under reads of those
pages with up to 64 in flight, and sets the translations answered during the
pass against 40,000 cycles of the same reads before it. The figures come from
``make test TESTARGS="--name top/writeback_pass_reads"`` on the ``top`` bench
(4 channels, 2 ways, 4 planes, 1,024 cache slots).

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Value
   * - Pass, request to done
     - 19,862 cycles
   * - Pages written back by the pass
     - 900
   * - Translations per cycle during the pass
     - 0.358
   * - Translations per cycle, same reads alone
     - 0.418

For the write-back on request, the shared burst-fill writer and the moves into
SRAM, the ``common_blocks``, ``xlt_mshr``, ``xlt_mshr_ref`` and ``gtd_blk``
benches were run in full on the final RTL with ``scripts/run_tests.py`` (96
tests, all passed), and
``make lint`` and ``make elab`` are clean for every build in
``syn/builds.txt``. The top-level benches were not run on the final RTL.
``top/smoke`` passed on an earlier state in which every directory entry write
had an AXI ID of its own, a scheme that ``gtd_blk/relocate_default`` and the
``random_gc`` tests then showed to reorder two writes of one entry. ``top_gc``
was not run, and the mutant rows M01 and M20 were moved but not run.

Block unit GC tests
===================

The load tests of ``dv/gtd_blk`` (``load_small``, ``load_two_planes``) write a
block table with random valid counts, erase counts, remapped entries (some
without a spare) and retired bits, and answer the replayed-state reads from a
random state per superblock, with random scan marks, checkpoint flags and one
image superblock. Half of the superblocks that neither the replay nor the scan
names get the probe mark. After the load, the state, stream, count and erase count of
every superblock are compared with the rules of the architecture, every bit of
the remap bitmap with the remapped bit of its entry, and the spare count of
every plane in mm_fail with one above the highest spare named in it.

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
   * - ``gc_close_pick_small``
     - Four host superblocks are closed with 24 slots each. An empty cold
       superblock is then closed in the same cycle as a data victim request,
       and the pick must return it, because its close arrived first and it is
       alone in the lowest bucket.

The bound checkers (``mm_blk_bucket_chk``, ``mm_blk_count_chk``,
``mm_blk_epoch_chk``) keep a shadow of every list membership. They flag a
superblock linked into a second list, an unlink from a list it is not in, a
neighbour pointer that leaves its list, a non-empty flag that disagrees with the
membership, any count operation other than the victim mark during a pick, a
valid count outside its range, and an epoch counter that underflows.

Failure-handling bench
======================

``dv/fail`` runs the ``gtd_blk`` harness with mm_fail attached to mm_blk, at the
``small`` and ``two_planes`` geometries. The harness plays mm_alloc and mm_gc on
the fail ports, and its scoreboard keeps its own count of the spares used in
each plane and its own copy of every remapped block-table entry. Each remap
request is matched to the oldest pending fail of its kind and to the lowest
failed plane left. The offered spare, its ``spare_ok`` flag and the answer of
mm_blk (written, covered or refused) are predicted from the model, and so is
each answer to mm_alloc. A refused fail must write the retired bit into its
entry behind its own ``JR_REMAP``, unless the entry holds it already. After each test the remapped entries in DRAM, the
physical block lookups of every page of the touched dies, the counters of the
four statistics, the interrupt pulses and the journal events must all match
the model. The bound checkers ``mm_fail_chk`` and ``mm_blk_erase_chk`` add the
queue, handshake and ordering assertions.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``program_streams``, ``program_streams_two_planes``
     - After six factory bad blocks, a program fail on an open superblock of
       each stream. Each takes the next spare of its plane from the switch
       page, and lookups below the switch page still give the old block.
   * - ``program_no_spare``
     - ``SPARE_LIMIT`` at the factory count of one plane. Its fail is refused,
       the plane is answered as skipped and the superblock is marked, while a
       plane with fewer factory spares still gets one. A fail reported after
       the last page of its die was issued has no switch page and is refused.
   * - ``program_twice``
     - Two more fails of a block that already has a switch page. The one before
       the switch page is covered and takes no spare, the one on the spare is
       refused.
   * - ``erase_spare``, ``erase_spare_two_planes``
     - Erase fails of all planes of two dies, reported two cycles ahead of the
       erased report as mm_gc does. The spares are written with switch page 0
       before the erase step, and the superblock returns to the pool.
   * - ``erase_no_spare``
     - The same with ``SPARE_LIMIT`` at 0. The erased report waits while
       mm_fail is busy, and the superblock is retired instead of returned.
   * - ``retire_at_erase``
     - A mid-block spare serves from page 0 after the erase of its superblock.
       A refused program fail marks another superblock, and its next erase
       retires it with a retire event, a counter step and an interrupt.
   * - ``burst``, ``burst_two_planes``
     - Twenty rounds of up to twelve program fails back to back, with random
       masks, dies, pages and spare limits, one in ten without a switch page.
       The test fails unless written, covered and refused outcomes all
       occurred.
   * - ``keep_format``, ``keep_format_two_planes``
     - A program fail and an erase fail that take spares, a refused fail of an
       open superblock and a refused fail of a victim that is then retired.
       A format with ``CTRL`` bit 2 and the factory table listed again must
       give the table the model predicts (kept spares from page 0, retired
       bits where they were, factory blocks on spares above the highest kept
       one, zero counts), report every kept and listed spare to mm_fail, keep
       both superblocks out of the pool and set the bitmap bits for the
       lookups. Two more fails must take the next spares of their planes, and
       every free superblock is taken. A format without the bit must give the
       factory table alone and a full pool.

The bench covers mm_fail and the mm_blk side only. The ``alloc`` bench checks
the repeated program (see `Program fails in the unit bench`_), and the
``top`` and ``top_gc`` program-fail tests check both sides together. ``dv/gc`` checks that
every injected erase fail is reported on ``gc_fail_erase`` with its superblock,
die and mask.

Power-cut recovery tests
========================

These tests act out a power cut at the top level and then run the software
sequence of a rebuild. They are written from the specification and were
written while the rebuild was being connected in ``mm_top``. Their state in
this landing is in ``known_issues.rst``.

The cut
-------

A cut lands at a chosen cycle, between two clock edges. The models act it out
as follows, and then ``rst_n`` is held low for 20 to 80 cycles.

- **Flash.** The contents are kept. A program that has arrived and not
  finished leaves its pages unreadable, and so does a program that failed but
  whose status the block never accepted. An erase in flight leaves each of its
  blocks either erased or unreadable, chosen at random per block. Unreadable
  pages read uncorrectable until their block is erased again. Work not
  finished is dropped and no status is sent. A superblock that holds programs
  and no readable summary page was open at the cut, and the model takes its
  summary as lost, as the load of mm_blk does, so GC may read the tokens of
  its slots. The load keeps that mark only until the next cut, so a GC read of
  the summary page of such a superblock after a later cut answers status 4,
  and GC then reads the tokens as for any summary page that does not read.
- **DRAM.** The write buffer (``WB_SLOTS`` slots at ``WB_BASE``) and the
  journal (the size in use at ``JOURNAL_BASE``) are power-protected and keep
  their lines. Every other line reads as a pseudo-random pattern until it is
  written again.
- **Front end.** The ring and the kept trims (R2-6) survive. Commands in
  flight are dropped, and a submit that waits for a tag or ring room gives up.
  A write whose slots were allocated before the cut is replayed later even if
  the block never accepted it.

During a rebuild, a one-slot read outside the GC buffer is taken as a token
read. An erased slot answers status 4 (``FS_ERASED``), and a failed, cut or
uncorrectable slot answers status 3. Any other read of an erased or cut slot
answers the same status and is flagged, as before.

The rebuild sequence
--------------------

After the reset the bench writes the region bases and settings it wrote at the
start-up, puts the factory bad-block table back into DRAM, and writes
``REBUILD_BASE`` (0xE000_0000). It then writes ``REBUILD.start``, polls
``STATUS`` until bit 5 is set (at most 6,000,000 cycles), and checks that bit 3
is never set together with bit 4. ``REBUILD_RESULT`` must then read as the
journal region gives it before the rebuild, read by the bench with the head
walk of ``interface.rst``:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Expected
   * - 0
     - 1 when a complete root lies in the run that ends at the head
   * - 1
     - 1 when no record was acknowledged
   * - 2
     - 0
   * - 31:12
     - sequence number of the head (not compared when bit 1 is set)

The bench then sets ``CTRL.enable``, waits for ``STATUS.ready``, and the front
end replays the unfreed ring slots and the kept trims in ring order as
one-page commands. A replay waits while an earlier replay of the same LPN is in
flight. Each replayed slot takes a new data id, so that the model can tell it
from a copy programmed before the cut. After the replay the drive settles and
the audit runs: a read-back of every LPN of the drive against the model, no two
LPNs on one slot, no LPN on a failed or cut slot, the directory naming the
newest flash copy of each map page, and the valid counts of the block table
summing to the LPNs and map copies found.
The first cut of a test also runs the journal check of ``power_cut_journal``.

What a read may return after a cut
----------------------------------

The model follows the flush guarantee of ``interface.rst`` and its table of
commands at the cut. A write or trim accepted before a flush whose completion
the front end accepted before the cut must read as itself or a later update.
Every other update before the cut, completed or in flight, may read as its
value or may be lost, so it stays among the values a read may return but hides
no older value. A write in flight and a completed write whose slot is unfreed
are then sent again by the replay, and a kept trim too. Replays and commands
after the rebuild are ordinary updates, so each of these must read as its
replay or a later update. A data id programmed after the
cut must carry a version above every version of its LPN that completed before
it (DR-22).

Cut classes
-----------

``power_cut_soak`` sorts each cut by what was in progress, as the bench sees
it at the cut cycle. A cut can fall in several classes.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Class
     - Condition at the cut
   * - ``CUT_GC``
     - a read into the GC buffer or a GC-stream program in flight
   * - ``CUT_CKPT_START``
     - the newest start record is written and not acknowledged
   * - ``CUT_CKPT_WRITEBACK``
     - the start record is acknowledged, with no image program and no root
       part since
   * - ``CUT_CKPT_IMAGE``
     - the start record is acknowledged and an image program arrived since it,
       with no root part yet
   * - ``CUT_CKPT_ROOT``
     - a root part is written and the last part is not acknowledged
   * - ``CUT_IMAGE_PROGRAM``
     - an image program (pads with id 0x7FFF_FFFF) in flight
   * - ``CUT_WEAR_SWAP``
     - ``CUT_GC`` while the latest victim that the counters showed raised
       ``WEAR_SWAPS``
   * - ``CUT_FAIL_REPLAY``
     - a program fail not yet reported, or reported less than 20,000 cycles
       before
   * - ``CUT_REBUILD``
     - the rebuild is busy
   * - ``CUT_HOST_PROGRAM``, ``CUT_ERASE``, ``CUT_QUIET``
     - host programs in flight, an erase in flight, none of the above

The soak fails when any of the first nine classes gets no cut. Half of its cuts
land at a random cycle. The others wait for an event of one class (a GC read, a
start record, a start record and 100 to 2,100 cycles, an image program, a root
part, a wear-leveling victim, a reported program fail, or a running rebuild)
and land up to 16 cycles after it, or after 400,000 cycles without it. A cut
aimed at a start record lands in the cycle the record is written, because its
acknowledge can follow within a few cycles. The DRAM model counts a journal
slot as acknowledged only by the response to its latest write, so a slot
cleared ahead of the head and later given a start record is not taken as
acknowledged from the clearing write. A rebuild cut lands at a random cycle
from 1,000 cycles after ``REBUILD.start`` up to 90% of the length of the last
rebuild that finished, and the rebuild after it must recover. Every cut is
followed by the read-back of the whole drive. The soak also fails when it ends
with fewer than 100 cuts.

Tests
-----

All tests run on ``top_gc`` with a 1 MiB journal, raised ``FREE_LOW`` (so GC
runs), fast flash and the journal monitor up to the first cut. Every directed
test completes a flush before its cut, so that the model holds the block to
every update before it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Sequence and checks
   * - ``power_cut_random``
     - 3,024 LPNs written, then mixed reads, writes, trims and flushes (5%)
       with ``CKPT_CLOSES`` = 4, and two cuts (``+cuts``) 20,000 to 170,000
       cycles apart.
       Each cut is followed by the rebuild, the replay and the audit of the
       whole drive, and the traffic starts again after it.
   * - ``power_cut_soak``
     - ``suite=long``. The same traffic with ``CKPT_CLOSES`` = 3 and
       ``WEAR_THRESHOLD`` = 4, and 120 rounds of cuts placed as in
       `Cut classes`_. Each cut is followed by the rebuild and the audit, and
       the cuts of each class are counted.
   * - ``power_cut_during_rebuild``
     - 2,016 LPNs written, mixed traffic as in ``power_cut_random`` and a cut
       20,000 to 120,000 cycles into it. The rebuild, the replay and the audit
       give the first map (the slot of every LPN in flash). After a flush and
       a quiet cut, the next rebuild is cut at a random cycle within 60% of
       the length of the first, and a further rebuild runs to its end. The
       audit must pass again and every LPN must read the same slot as in the
       first map. The watermarks are lowered before the first rebuild, so GC
       stays idle between the two maps.
   * - ``power_cut_r2_1_stale_token``
     - R2-1. LPN A and B are written cold, so their copies lie in a cold
       superblock that stays open. A is written again hot and B is trimmed,
       and hot writes close superblocks with ``CKPT_CLOSES`` = 1. The latest
       root must list the cold superblock and not the hot one. After the cut A
       must read its hot copy and B zeros.
   * - ``power_cut_r2_2_image_superblocks``
     - R2-2. Mixed traffic with ``CKPT_CLOSES`` = 2 until two roots are
       acknowledged, a flush, and a cut once the next image program arrives.
       The latest complete root must name an image whose superblock was not
       erased after that root.
   * - ``power_cut_r2_3_checkpoint_opens``
     - R2-3. ``CKPT_CLOSES`` = 8 and map programs slowed by 20,000 cycles. Once
       a checkpoint starts, 284 hot pages open and close a superblock. The
       test needs a superblock whose open and close records lie between a
       start record and its root (up to six tries), then a flush and the cut.
   * - ``power_cut_r2_6_trim_after_buffered_write``
     - R2-6. Programs held back by 400,000 cycles, one write of LPN 777, then
       a trim of it, both complete, and a flush. The front end must hold the
       trim as kept and an unfreed slot. After the replay LPN 777 must read
       zeros.
   * - ``power_cut_dr13_map_writeback_gc``
     - DR-13. ``DIRTY_WAYS`` = 0 and writes spread over all seven map pages.
       The directory is noted at each acknowledged root, and the cut follows a
       flush once a superblock that the noted directory names has been erased
       with no later start record.
   * - ``power_cut_dr14_checkpoint_overwrite``
     - DR-14. Overwrite traffic, a flush, and a cut in the write-back step of
       a checkpoint (start acknowledged, no root part). The whole drive is
       read back after the rebuild. The traffic then goes on until every
       superblock closed at the cut has been erased (at most 6,000,000
       cycles), and the whole drive is read back again.
   * - ``power_cut_dr15_trim_storm``
     - DR-15. ``JOURNAL_HIGH`` = 512, 2,520 LPNs written and half of them
       written again so that GC leaves its superblock part full, then every
       LPN trimmed. At least two checkpoints must run during the storm
       (``EVENT checkpoints_during_trims``). After the cut every LPN must read
       zeros.
   * - ``power_cut_dr20_relocated_victim_erased``
     - DR-20. Overwrite traffic with ``CKPT_CLOSES`` = 16. The cut follows a
       flush once GC has moved slots and erased a data victim after the latest
       root, with no later start record.
   * - ``power_cut_dr21_remap_on_spare``
     - DR-21. ``CKPT_CLOSES`` = 1, so checkpoints run back to back. A program
       on page 2 of die 0 fails and its block takes spare s1. Once its
       superblock has been erased, page 5 of it fails on s1. The second fail
       must land on s1. The cut follows the next complete checkpoint and a
       flush, and the pages below the switch page must read from s1.
   * - ``power_cut_dr22_twice``
     - DR-22. No checkpoint runs (``CKPT_CLOSES`` and ``JOURNAL_HIGH`` at
       their largest). LPN 300 is written 300 times, a flush and a cut follow,
       then one more write of it, a flush and a second cut. It must read the
       write between the cuts, whose version must be above the older ones.
       Both cuts are printed as ``EVENT power_cuts`` (need 2).
   * - ``power_cut_victim_erase``
     - RB-11. 3,024 LPNs written, then mixed traffic (25% reads, 60% writes,
       10% trims, 5% flushes, 1 to 6 pages) with ``CKPT_CLOSES`` = 2 and
       erases held 2,000 cycles longer (``erase_extra``). The test waits for
       the first erase descriptor of a data victim that moved slots, was
       picked after the newest root and met no start record before that
       descriptor. The cut comes 50 to 400 cycles after mm_sched accepts it,
       and the rebuild, the replay and the audit of the whole drive follow.
   * - ``power_cut_reused_victim``
     - RB-25. 2,016 LPNs written, then overwrite traffic with ``CKPT_CLOSES``
       = 4 until a root is acknowledged. ``CKPT_CLOSES``, ``JOURNAL_HIGH`` and
       ``DIRTY_WAYS`` are then raised, so that no checkpoint and no
       write-back follows. The flash model notes every page from which GC
       reads a data slot to relocate it, and the cut comes in the cycle in
       which a program arrives on such a page after the erase of its
       superblock. No checkpoint may start before the cut. The rebuild, the
       replay and the audit of the whole drive follow.

Rebuilds from a tight start
---------------------------

Each test below starts the rebuild from a state in which one of its steps can
wait for good, and fails when the rebuild is not done 2,000,000 cycles after
``REBUILD.start``. The rebuilds of the tests that finish took 79,851 to
366,120 cycles. Each test then audits the whole drive.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Sequence and checks
   * - ``rebuild_journal_at_reserve``
     - RB-7. ``CACHE_LIMIT`` = 8 (a journal of 520 records, 264 of them the
       reserve) and no trigger but the reserve. 504 LPNs and 504 pairs that
       alternate between two map pages are written, then trims run until one
       waits at the reserve and the checkpoint it starts has its start record
       acknowledged, and the power is cut there. The room at the cut must be
       at or below the reserve. The rebuild runs with ``CACHE_LIMIT`` = 1, so
       its swaps run in passes of one map page and each pass writes the page
       of the pass before back.
   * - ``rebuild_journal_at_reserve_unc``
     - RB-7. As above without the alternating writes, with ``CACHE_LIMIT``
       = 8 kept, and with the cut in the second checkpoint at the reserve, so
       that the directory names copies of the map pages. The first load of
       map page 0 during the rebuild reads uncorrectable, which must happen.
   * - ``rebuild_few_erases``
     - RB-8. ``FREE_LOW`` lowered so that GC stays idle, 504 pairs of
       alternating writes, a checkpoint that starts after 252 more pairs,
       then 126 pairs, a flush and the cut. At least half of the superblocks
       must be free at the cut. The rebuild runs with ``CACHE_LIMIT`` = 1.
       After it and a settle, no superblock free at the cut may have been
       erased again.
   * - ``rebuild_dirty_set_recount``
     - RB-9. ``CACHE_LIMIT`` = 1, ``CKPT_CLOSES`` = 1 and ``DIRTY_WAYS`` = 0,
       504 LPNs and 16 of map page 1 written, and the cut after a root and a
       flush once the directory names a copy of map page 0. The first load of
       map page 0 during the rebuild reads uncorrectable, which must happen.
   * - ``rebuild_image_loss``
     - RB-10. ``CACHE_LIMIT`` = 2, ``CKPT_CLOSES`` = 1 and ``DIRTY_WAYS`` = 0.
       128 LPNs of each upper map page but the last are written once, then
       128 new LPNs of each lower page per round, for at least three rounds
       and until a root names an image. The last map page is never written.
       ``CKPT_CLOSES`` and ``DIRTY_WAYS`` are then raised so that no
       checkpoint and no write-back follows, 64 LPNs spread over the other
       map pages are written again, and a flush precedes the cut.
       Image slot 0 and the first block-table slot read uncorrectable. The
       result must have bit 3 set and match the journal otherwise, and the
       loader must meet both slots (``EVENT unreadable_image_slots``). A map
       page of slot 0 with no directory record in the replay is lost, and
       there must be one (``EVENT lost_map_pages``). In the read-back of the
       whole drive an LPN of a lost page reads its last write or
       uncorrectable, and one never written reads uncorrectable. Every LPN
       written after the root must read from flash. The rebuild is awaited
       for 4,000,000 cycles, and the watchdog stops the test first.
   * - ``rebuild_image_loss_remapped``
     - RB-35. ``CKPT_CLOSES`` = 1 and ``DIRTY_WAYS`` = 0. The first host
       program on die 0 at page 2 fails and takes a spare while 126 LPNs are
       written. Rounds of 64 writes follow until a root is acknowledged whose
       start record lies after the ``JR_REMAP``, and ``CKPT_CLOSES`` is then
       raised. The first copy of the block-table slot of that image reads
       uncorrectable at the cut. The result must match the journal (no lost
       slot), the loader must read a copy (``EVENT image_copy_reads``), and
       the read-back of the whole drive must read a spare (``EVENT
       spare_reads_of_the_audit``).
   * - ``rebuild_image_loss_own_table``
     - RB-36. As ``rebuild_image_on_spare``, and the own-table slot of the
       image that the root names reads uncorrectable at the cut. The result
       must match the journal, the loader must read a copy, the rebuild must
       read a spare, and the read-back of the whole drive follows.
   * - ``rebuild_swaps_few_free``
     - RB-16. ``FREE_LOW`` = 4 and ``FREE_CRITICAL`` = 3, a journal of 1,024
       records, ``PAD_TIMEOUT`` = 0 and ``DIE_CAP`` = 4, so that single-page
       writes of new LPNs, at most eight in flight, take most of a unit each
       and the pool falls to ``FREE_LOW`` after about 10,000 writes. After the
       next root ``CKPT_CLOSES`` and ``DIRTY_WAYS`` are raised, the other two
       settings go back to 512 and 2, and 2,500 writes rotate over the seven
       map pages, followed by a flush and the cut, at which at most 5
       superblocks may be free. The rebuild runs with ``CACHE_LIMIT`` = 1, so
       each of its seven passes covers one map page, and it is awaited for
       600,000 cycles. At least six map pages must be written back during it.
       The audit reads back the LPNs written, not the whole drive.
   * - ``rebuild_count_reused``
     - RB-26. The set-up of ``rebuild_swaps_few_free`` up to the cut, where at least
       one data superblock that GC erased after the root must have been
       opened again. The rebuild keeps the reset ``CACHE_LIMIT``, so the swaps
       run in one pass, and it is awaited for 250,000 cycles. While
       ``rebuild_busy`` is high, no valid count that the count pipeline writes
       may pass the slots of a superblock (256 at ``top_gc``). The audit reads
       back the LPNs written.
   * - ``rebuild_reused_unreadable_finished``
     - RB-27. The set-up of ``rebuild_count_reused`` up to the root. The
       rewrites then go on with a write of LPN 4,000 after every 50 until one
       lands in a superblock that GC erased after the root, with an older
       write of the LPN before it. Further writes fill that superblock until
       it is closed, ``DIRTY_WAYS`` goes to 0 and every map page is written
       back. The slot of the last write then reads uncorrectable, and after
       the cut the journal must erase the superblock and close it again. The
       LPN must read uncorrectable after the rebuild. It is then written
       again, which frees the counted slot, and the audit reads back the LPNs
       written.
   * - ``rebuild_floor_lowest_pool``
     - RB-24. ``FREE_LOW`` = 4, ``FREE_CRITICAL`` = 3, ``PAD_TIMEOUT`` = 0 and
       ``DIE_CAP`` = 4, and single-page writes of new LPNs, at most eight in
       flight, until ``FREE_COUNT`` is at ``FREE_LOW``. The flash model then
       holds every erase, ``CKPT_CLOSES`` and ``DIRTY_WAYS`` go to 0xFFFF and
       0, and trims of the written LPNs (stride 4,099, one in flight) run
       until a map-stream take has waited 2,000 cycles, within 200,000
       cycles. The power is
       cut there and the held erases with it. The rebuild runs with
       ``CACHE_LIMIT`` = 1, is awaited for 600,000 cycles and must be granted
       at least one map superblock (``EVENT rebuild_map_grants``). The audit
       reads back the LPNs touched. The test fails before the cut, because a
       held erase keeps its die busy and no write-back reaches the flash (see
       ``known_issues.rst``).
   * - ``rebuild_journal_edge``
     - RB-19. ``CACHE_LIMIT`` = 0x10 (one set of 16 ways), the smallest
       journal the registers allow, ``DIRTY_WAYS`` = 16 and no trigger but
       the reserve. 200 LPNs of each of the seven map pages are written, and
       then trims run beside rewrites of every map page until a checkpoint
       started at the reserve writes its first root part. The power is cut
       there, and the rebuild (awaited for 1,500,000 cycles), a settle and an
       audit of the whole drive follow. Trims and rewrites then run until two
       checkpoints have written their roots, each awaited for 1,500,000
       cycles, and a flush, a second cut, a rebuild and an audit of the whole
       drive end the test. It prints the room at the cut and after the
       rebuild.
   * - ``rebuild_swaps_full_drive``
     - ``suite=long``. ``FREE_LOW`` = 5 and ``FREE_CRITICAL`` = 3,
       ``CKPT_CLOSES`` = 4 and fast flash. Every LPN is written once, and
       after the next root ``CKPT_CLOSES`` and ``DIRTY_WAYS`` are raised so
       that no checkpoint and no write-back follows. 1,008 pairs that
       alternate between two map pages are written, and a flush precedes the
       cut, at which at most 10 superblocks may be free. The rebuild runs
       with ``CACHE_LIMIT`` = 1, so its swaps run in passes of one map page,
       and it is awaited for 1,500,000 cycles.

Rebuild and lost-summary cases
------------------------------

Each test below builds one case that the specification decides for the
rebuild or for a lost summary page, on ``top_gc`` with fast flash. The rebuild
tests use a journal of 64 KiB (128 KiB in ``rebuild_lost_page_old_writes``),
so a rebuild takes about 70,000 cycles, and they read the whole drive back
after it. The flash model can hold summary programs for
``summary_program_extra`` cycles, notes the first GC read of each
superblock since its erase and, with ``note_rebuild_reads``, every slot whose
token a rebuild reads.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Sequence and checks
   * - ``gc_summary_token_unc``
     - 3,024 LPNs written, churn that leaves every eighth LPN cold, and the
       next summary read of a data victim uncorrectable. Once that read has
       failed, every cold LPN whose only copy lies in the victim is armed, so
       the first token read of one of them fails as well. The victim must
       stay unerased while four later superblocks are erased, the LPN must
       read uncorrectable, and once it is written again the victim must be
       erased (GC-1). The audit follows.
   * - ``gc_summary_fail_at_close``
     - 3,024 LPNs written and churned until GC erases. 248 cold LPNs fill a
       new cold superblock and are overwritten hot, summary programs are held
       40,000 cycles, and the summary program of that superblock fails. Four
       more cold pages close it with 4 live slots. GC must pick at least one
       other victim while the summary is held
       (``EVENT victims_during_summary_hold``), and its first read of the
       superblock must come after the ``JR_REMAP`` of the fail has been
       acknowledged. The superblock must be erased with live slots left at its
       first GC read, and the audit follows.
   * - ``rebuild_stamp_trim_after_reset``
     - 1,008 LPNs written with no checkpoint, a flush, a cut and a rebuild.
       LPN 5,330 is then written cold and trimmed, ``CKPT_CLOSES`` = 1 until a
       root is acknowledged, a flush and a second cut. The trim record is out
       of the second replay, the second rebuild must read the token of the
       write, and the LPN must read zeros.
   * - ``rebuild_lost_page_old_writes``
     - ``CACHE_LIMIT`` = 1, ``DIRTY_WAYS`` = 0 and no checkpoint. 8 LPNs of
       map page 1 are written, then other pages only, until page 1 has a copy
       in flash. The next relocation read of page 1 is set to fail (DR-17)
       and ``FREE_LOW`` is raised to two above the pool, so GC takes the map
       superblock soon after its close. After a flush, the cut and the
       rebuild, all 8 LPNs must read uncorrectable. The trim step marks all
       4,096 LPNs of the page, so the rebuild takes about 495,000 cycles.
   * - ``rebuild_image_on_spare``
     - ``JOURNAL_HIGH`` = 0, so checkpoints run back to back. 504 LPNs
       written and a flush, then the next image program in the checkpoint
       superblock fails and its block takes a spare. The cut comes as soon as
       a root names an image on that die above the failed page. The result
       must match the journal (no lost image slot), and the rebuild must read
       a spare (``EVENT spare_reads_of_the_rebuild``).
   * - ``rebuild_image_spare_same_checkpoint``
     - As ``rebuild_image_on_spare``, but the next four image programs of the
       checkpoint superblock fail, one on each die, all in one checkpoint.
       At ``top_gc`` an image takes five units, so the first attempt takes
       all four fails and the second lies on spares, from the spare of the
       second die. The cut comes once its root is acknowledged. The rebuild
       must read a spare, and traffic after it must erase that spare before
       the read-back.
   * - ``rebuild_image_spare_before_root``
     - The same fails, with the cut as soon as the flash has programmed the
       first unit of the last attempt and before its root. The rebuild loads the image before
       and replays the four remaps, and the erase of the spare and the
       read-back follow as above.
   * - ``rebuild_trims_outside_scan``
     - ``CKPT_CLOSES`` = 1 and ``DIRTY_WAYS`` = 0. Four LPNs of map page 2
       are written, and 756 more close superblocks until a root leaves out the
       superblock of the four. ``CKPT_CLOSES`` and ``DIRTY_WAYS`` are then
       raised, all four LPNs are trimmed and the last two written again. The
       old slots of the second and the fourth read uncorrectable after the
       cut. All four must complete without error, the first two as zeros and
       the last two with their new data, before the audit.

We ran the eight tests one at a time (``scripts/run_tests.py --name``) on the
RTL of this landing.

.. list-table::
   :header-rows: 1
   :widths: 34 10 56

   * - Test
     - CPU s
     - Result
   * - ``gc_summary_token_unc``
     - 13
     - passes
   * - ``gc_summary_fail_at_close``
     - 35
     - passes, 2 victims picked while the summary was held, close record
       acknowledged 70 cycles after the fail was reported
   * - ``rebuild_stamp_trim_after_reset``
     - 23
     - passes
   * - ``rebuild_lost_page_old_writes``
     - 45
     - passes (fails on the RTL before the lost-page marks, see below)
   * - ``rebuild_image_on_spare``
     - 11
     - passes (fails on the RTL before the own-table slots, see below)
   * - ``rebuild_image_spare_same_checkpoint``
     - 12
     - passes (fails on the RTL before the own-table slots, see below)
   * - ``rebuild_image_spare_before_root``
     - 10
     - passes, also on the RTL before the own-table slots, because the root
       before the cut names an image on original blocks
   * - ``rebuild_trims_outside_scan``
     - 7.9
     - passes (fails on the RTL before the rule for slots outside the scan,
       see below)

Rebuild cases from the specification
------------------------------------

These tests take their expected outcome from the reference model, which holds
the block to the flush guarantee and the uncorrectable map page of
``interface.rst``. Each is a variant of a case that an earlier test of
``top_gc`` covers in another order or at another cut point. They run with a
journal of 64 KiB unless the table gives another size, flush before the cut
where the case allows it, and read the whole drive back after the last
rebuild.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Sequence and checks
   * - ``rebuild_trim_scanned_unreadable``
     - No checkpoint runs, so every superblock is scanned. Six LPNs of map
       page 3 are written and every map page is written back, then
       ``DIRTY_WAYS`` is raised so that no copy follows. All six are trimmed,
       the last two are written again, and a flush completes. The old slots
       of the first, third and fifth LPN read uncorrectable. The scan must
       read all three (``EVENT unreadable_slots_scanned``), and the six reads
       must complete without error, as zeros or the new data.
   * - ``rebuild_swap_map_unc_cut_before_writeback``
     - Eight LPNs of map page 2 and 16 of each other page are written, every
       page is written back, and 16 more LPNs of each other page are written
       with no write-back. The rebuild runs with ``CACHE_LIMIT`` = 1, and the
       first load of page 2 once the swap step has started reads
       uncorrectable. The power is cut 600 cycles after the ``JR_UNC`` of that
       fill is acknowledged (``EVENT acknowledged_map_unc_in_swaps``), while
       the page is not yet written back. After a second rebuild with the
       whole cache the eight LPNs must read uncorrectable, and so must every
       other LPN of the page in the audit. One of them is then written and
       must read back, the others still uncorrectable.
   * - ``rebuild_swap_map_unc_cut_after_writeback``
     - As above, with the cut 200 cycles after the new copy of page 2 is
       programmed by the write-backs of the first rebuild.
   * - ``rebuild_journal_near_full``
     - ``JOURNAL_SIZE`` of 520 records with ``CACHE_LIMIT`` = 8, which is used
       as 776 records with a reserve of 520. 3,024
       LPNs are written and churned so that GC erases, then trims run until
       one waits at the reserve and a checkpoint starts. Map programs are held
       800,000 cycles, so the checkpoint stays in its write-back step, while
       every erase fails and every host and GC program on pages 0 and 1 fails.
       The power is cut once the room has not fallen for 30,000 cycles. At
       least 80 records of the reserve must have been taken
       (``EVENT reserve_records_used``), and at least 24 must be left. The
       rebuild runs with ``CACHE_LIMIT`` = 1 and GC idle, and a root must be
       acknowledged within 1,000,000 cycles of ``CTRL.enable``
       (``EVENT checkpoints_after_rebuild``).
   * - ``rebuild_pool_at_critical``
     - The set-up of ``rebuild_swaps_few_free`` brings the pool to
       ``FREE_LOW`` = 4 and waits for a root. 6,000 rewrites over the seven map
       pages then run with GC active, and the power is cut in the first cycle
       in which the pool is at ``FREE_CRITICAL`` = 3. A superblock is free at
       the cut when its last flash operation was an erase, it is not retired
       and its last ``JR_SB_ERASE_START`` has an acknowledged ``JR_SB_ERASE``
       after it. When the rebuild is done, the pool, the two reserves and the
       superblocks taken since the cut must add up to the free ones
       (``EVENT free_superblocks_at_cut``), and after a settle none of them may
       have been erased again without a program in between.
   * - ``rebuild_image_spare_check``
     - ``JOURNAL_HIGH`` = 0, so checkpoints run back to back. After the first
       image, the next four image programs in the checkpoint superblock fail,
       one on each die, and each takes a spare. The image is then written
       again above the failed pages, on the spares. The cut follows
       the root of that same checkpoint, so the ``JR_REMAP`` records lie after
       its start record (``rebuild_image_on_spare`` covers a remap from an
       earlier checkpoint). The result must show no lost image slot and the
       rebuild must read a spare.
   * - ``rebuild_summary_token_unc_cut``
     - The faults of ``gc_summary_token_unc`` (a summary read and then the
       token read of a live cold slot of the same victim uncorrectable), then
       churn until two more superblocks are erased with the victim parked
       (``EVENT superblock_erases_while_parked``), a flush and the cut. No
       ``JR_UNC`` may name the LPN, because no unit can learn it. The audit
       after the rebuild counts the parked slot as valid
       (``parked_live_slots``), the LPN must read uncorrectable, and once it
       is written again GC must erase the victim. The audit follows.

At ``top_gc`` a running checkpoint cannot take nearly all of its reserve. Once
ten opens follow its start record the host, cold and GC streams wait for the
root, GC waits after 32 erase records, and a position takes at most two
remaps in one erase cycle, so the fails of ``rebuild_journal_near_full`` add
no record once those limits are met. The W records of the reserve stand for
dirty ways, and this geometry has seven map pages. In our run the checkpoint
started with 519 records of room, took 88 of them and cut with 431.

We ran each test once on the RTL before the rebuild fixes of this landing.

.. list-table::
   :header-rows: 1
   :widths: 40 10 50

   * - Test
     - CPU s
     - Result
   * - ``rebuild_trim_scanned_unreadable``
     - 6.8
     - fails, see ``known_issues.rst``
   * - ``rebuild_swap_map_unc_cut_before_writeback``
     - 12
     - fails, see ``known_issues.rst``
   * - ``rebuild_swap_map_unc_cut_after_writeback``
     - 16
     - passes, with the cut 1,923 cycles after the ``JR_UNC`` of the fill
   * - ``rebuild_journal_near_full``
     - 59
     - passes, 64 remaps and 88 records in the checkpoint, a rebuild of
       312,324 cycles, the next root 2,003 cycles after ``CTRL.enable``, and
       584,331 cycles in all
   * - ``rebuild_pool_at_critical``
     - 36
     - passes, 6 superblocks free at the cut with the reserves, a pool of 3
       when the rebuild was done and 1 superblock taken by its write-backs
   * - ``rebuild_image_spare_check``
     - 6.4
     - fails, see ``known_issues.rst``
   * - ``rebuild_summary_token_unc_cut``
     - 26
     - passes

Rebuild cut cases checked from the specification
------------------------------------------------

These tests build the cases of ``known_issues.rst`` that a cut or an unreadable
slot leaves for the rebuild. As in the section above, the expected values come
from the reference model and the rules of ``interface.rst``, and a test adds
the uncorrectable value to an LPN only where the specification allows it. The
rebuild sequence can stop before ``CTRL.enable`` (``rebuild_hold_enable``), so
that a test can cut between the enable and the first root, or change the model
before the front end replays.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Sequence and checks
   * - ``rebuild_reused_finished_unc_check``
     - The set-up of ``rebuild_swaps_few_free`` up to the root. LPN 25,576 is
       written once, the rotating rewrites follow, and the LPN is written
       again until its newest write lands in a data superblock that GC erased
       after the root and a host stream opened again (up to six tries). Every
       map page is then written back, so the copy that the replay names
       points at that slot, and a flush follows. An older write must still
       read in a scanned superblock (``EVENT older_writes_readable_in_scan``).
       The slot turns unreadable after the cut. The LPN must then read
       uncorrectable and never the older write, and the LPNs written are read
       back. A read that still reaches the slot counts it as a parked live
       slot in the audit.
   * - ``rebuild_image_loss_remapped_check``
     - ``CKPT_CLOSES`` = 1 and churn over 3,024 LPNs. The next erase fails, and
       it must be of a data victim whose block takes a spare. Once the spare
       holds live data (``EVENT live_lpns_on_spare``), a checkpoint that
       starts after that and its root follow, so only the image holds the
       remap. The image slot with the block-table entry of that block reads
       uncorrectable. The second copy of the block table in the image still
       reads, so the result must have neither bit 3 nor bit 5 set and match
       the journal otherwise. The flash model flags any access to the block whose erase
       failed, which stands for a read of its old pages. An LPN whose data
       lies on the spare may read uncorrectable, and the whole drive is read
       back.
   * - ``rebuild_repeat_cut_check``
     - The first cut of ``rebuild_journal_at_reserve``. Three times in a row
       the rebuild runs with one map-cache way, ``CTRL.enable`` is written, a
       trim is sent, and the power is cut 0 to 29 cycles after the next start
       record is written, with no root part since the enable
       (``EVENT cuts_before_the_first_root``). Each rebuild is awaited for
       300,000 cycles, and the last one is followed by the replay and a
       read-back of the whole drive.
   * - ``rebuild_second_cut_low_pool_check``
     - The set-up of ``rebuild_swaps_few_free`` up to its cut, with at most
       ``FREE_LOW`` + 1 superblocks free. The rebuild runs with one map-cache
       way and is cut once its swaps have finished four map-page write-backs.
       The second rebuild is awaited for 400,000 cycles, and the whole drive
       is read back.
   * - ``rebuild_unc_map_fills_check``
     - A journal of 776 records with ``CACHE_LIMIT`` = 8. 72 LPNs of every map
       page are written, and the cut falls in the second checkpoint at the
       reserve, as in ``rebuild_journal_at_reserve_unc``. Every flash copy of
       map pages 1 to 3 then reads uncorrectable, and each fill of them during
       the rebuild must fail (``EVENT uncorrectable_map_fills``). From the end
       of the rebuild every LPN of the three pages must read uncorrectable
       until it is written again. The whole drive is read back, and then one
       LPN of page 1 is written and must read back while another stays
       uncorrectable.

We ran each test once on the RTL of this landing.

.. list-table::
   :header-rows: 1
   :widths: 40 10 50

   * - Test
     - CPU s
     - Result
   * - ``rebuild_reused_finished_unc_check``
     - 46
     - fails, see ``known_issues.rst``
   * - ``rebuild_image_loss_remapped_check``
     - 35
     - failed on the RTL before the second copy of the block table, where the
       token scan read the block whose erase had failed. Passes in the final
       ``make test`` of this landing (242,513 cycles).
   * - ``rebuild_repeat_cut_check``
     - 68
     - passes, with four rebuilds of about 113,000 cycles each and each later
       cut 12 to 23 cycles after ``CTRL.enable``
   * - ``rebuild_second_cut_low_pool_check``
     - 83
     - passes, 4 superblocks free at the first cut, which came 124,405
       cycles into the first rebuild, and a second rebuild of 158,742 cycles
   * - ``rebuild_unc_map_fills_check``
     - 90
     - passes, 3 uncorrectable fills and a rebuild of 717,885 cycles, of
       which the three marks take most of the 676,087 cycles of the swaps

Results
-------

We ran ``rebuild_fresh_drive``, ``rebuild_clean_stop``, ``rebuild_after_flush``,
``power_cut_r2_1_stale_token``, ``power_cut_random`` and
``power_cut_during_rebuild`` on ``top_gc`` with the rebuild of this landing,
which has no recount and no swaps in its sequence.

.. list-table::
   :header-rows: 1
   :widths: 34 12 54

   * - Test
     - CPU s
     - Result
   * - ``rebuild_fresh_drive``
     - 41
     - passes, with the audit of the whole drive after the rebuild
   * - ``power_cut_r2_1_stale_token``
     - 51
     - passes
   * - ``rebuild_clean_stop``
     - 65
     - fails in the audit, since the valid counts read 0 after the rebuild
   * - ``rebuild_after_flush``
     - 60
     - fails in the checkers of mm_blk once traffic follows the rebuild
   * - ``power_cut_random``
     - 261
     - fails on an erase of the only copy of an LPN and ends on its watchdog
   * - ``power_cut_during_rebuild``
     - 525
     - fails after the first rebuild as above, so its cut during a rebuild
       is not reached, and ends on its watchdog

A rebuild takes about 320,000 cycles at ``top_gc``, and the bench runs about
11,000 cycles per CPU second, so each cut with its rebuild and whole-drive
audit costs about 45 CPU seconds. ``power_cut_random`` (two cuts) and
``power_cut_during_rebuild`` (three rebuilds) will therefore stay above the
60-second aim of a CI test once they pass. ``power_cut_soak`` was not run.

With the counter stamps, the stamp of the fill during the token swaps, the
block lookups through the rebuilt table and the map-page marks of the trim
step, we ran these tests of ``top_gc`` one at a time
(``scripts/run_tests.py --name``).

.. list-table::
   :header-rows: 1
   :widths: 44 12 44

   * - Test
     - CPU s
     - Result
   * - ``rebuild_map_stamp_after_reset``
     - 96
     - passes
   * - ``rebuild_cut_during_swaps``
     - 110
     - passes, cut after 8 write-backs of the token swaps
   * - ``rebuild_clean_stop``
     - 65
     - passes
   * - ``rebuild_fresh_drive``, ``rebuild_flush_readback``,
       ``rebuild_registers``
     - 34, 61, 6
     - pass
   * - ``power_cut_r2_1_stale_token``, ``power_cut_r2_3_checkpoint_opens``,
       ``power_cut_r2_6_trim_after_buffered_write``
     - 46, 52, 46
     - pass
   * - ``power_cut_dr15_trim_storm``, ``power_cut_dr22_twice``
     - 54, 96
     - pass
   * - ``power_cut_journal``, ``power_cut_flush``
     - 21, 19
     - pass
   * - ``power_cut_dr21_remap_on_spare``
     - 67
     - fails after the rebuild, when GC reads a map-page slot as data

On the RTL before these changes, with the same bench, ``rebuild_clean_stop``
passes, because its failure came from the flash model naming map images by
their stamp. ``rebuild_map_stamp_after_reset`` fails there, but first with a GC
read of a map-page slot after the first rebuild, before its second cut.
``rebuild_cut_during_swaps`` passes there (96 CPU s), because the map-stream
stamps of that RTL lie below every data version, so it does not show the case
it was written for. It was not run on a variant with counter stamps and
without the stamp of the fill. The swap-bench tests fail on that RTL with the
new model (map-page marks, trims over unreadable slots and write-buffer
entries).

With a version of its own for each write-back of a rebuild, the swaps judged
against the replayed directory and the lost-page marks, we ran the tests below
one at a time on a loaded machine, so their CPU times are not given. The RTL
before these changes was run with the same bench for the new tests.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Test
     - Result
   * - ``rebuild_cut_during_swaps``
     - passes. Before, the audit found the directory of map pages 0 and 3
       naming 0x108 and 0x118 where the newest copies were at 0x10C and
       0x11C.
   * - ``rebuild_cut_during_trims``
     - fails before, when LPN 2 reads data id 9 where the trim is expected
   * - ``rebuild_trim_unreadable_slot``
     - fails before, with the block-table valid counts 16 above the model
       (540 against 524). It passes with the rule for slots outside the scan
       (RB-15).
   * - ``register_statistics``
     - passes with the orphan slots of the audit counted by slot
   * - ``rebuild_map_stamp_after_reset``, ``rebuild_clean_stop``,
       ``rebuild_after_flush``, ``rebuild_image_loss``, ``power_cut_random``,
       ``power_cut_dr15_trim_storm``,
       ``power_cut_r2_6_trim_after_buffered_write``,
       ``power_cut_during_rebuild``, ``gc_map_read_uncorrectable``
     - pass

With the rule for slots outside the scan (RB-15) we ran the 35 power-cut and
rebuild tests of ``top_gc`` in ``make test``, ``gc_map_read_uncorrectable``
among them, with ``scripts/run_tests.py -j 3`` (1,902 CPU s), and the
``rebuild_swap`` and ``rebuild_seq`` benches. All pass.
``gc_summary_token_unc`` and ``rebuild_image_on_spare`` still fail as listed
in ``known_issues.rst``. The tests below were also run on the RTL before
the lost-page marks and the rule, with the bench they were written on.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Test
     - Result before
   * - ``rebuild_lost_page_old_writes``
     - ``flash read: LPN 5899 read value 7, expected one of
       { ffffffffffffffff }``
   * - ``rebuild_trims_outside_scan``
     - ``LPN 8232 completed with status 1, expected its last write or
       zeros``, and the same for LPN 8212
   * - ``rebuild_stamp_trim_after_reset``
     - passes, as after

``power_cut_dr20_relocated_victim_erased`` and ``power_cut_dr21_remap_on_spare``
pass once the flash model lets GC read the tokens of every superblock that the
journal leaves open at the cut. Their cuts fell between the summary program of
a superblock and the acknowledge of its close record, so the load of mm_blk
marked the summary lost, as the architecture requires.

With the chosen map-page copies and the marks of the map fills of a rebuild
(RB-17, RB-18), the four new tests below failed on the RTL before the change,
built with the same bench, and pass after it. The 40 power-cut, rebuild, swap
and trim tests of ``top_gc`` passed with ``scripts/run_tests.py -j 2``
(1,546 CPU s) on the tree before the check of the marks and the single-beat
clear, apart from ``rebuild_image_on_spare``, which fails as listed in
``known_issues.rst``, and ``rebuild_journal_at_reserve_unc``, which failed on
the reserve assertion of ``mm_ckpt_chk`` until it let the mark of a rebuild
into the reserve. On the final tree the four new tests,
``rebuild_journal_at_reserve``, ``rebuild_journal_at_reserve_unc``,
``rebuild_cut_during_swaps``, ``rebuild_trim_unreadable_slot``,
``rebuild_lost_page_old_writes`` and ``rebuild_dirty_set_recount`` pass
(441 CPU s), and so do the ``rebuild_swap``, ``rebuild_seq`` and
``rebuild_token`` benches.

The last three rows were run on the RTL before the own-table slots (RB-20),
with the bench of that RTL and the two new image tests added.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Test
     - Result before
   * - ``rebuild_trim_unreadable_scanned``
     - ``LPN 12 completed with status 1, expected 0``, and the same for the
       other trimmed LPNs
   * - ``rebuild_swap_map_unc``
     - ``flash read: LPN 8192 read value a3, expected one of
       { ffffffffffffffff }``
   * - ``rebuild_swap_map_unc_cut_before``
     - ``READ_ZERO: LPN 8256 read value 0, expected one of
       { ffffffffffffffff }``
   * - ``rebuild_swap_map_unc_cut_after``
     - ``flash read: LPN 8192 read value a3, expected one of
       { ffffffffffffffff }``
   * - ``rebuild_image_on_spare``
     - ``REBUILD_RESULT reads 00019009, the journal region gives 00019001``,
       no read of the rebuild on a spare
   * - ``rebuild_image_spare_same_checkpoint``
     - ``REBUILD_RESULT reads 00013009, the journal region gives 00013001``,
       no read of the rebuild on a spare
   * - ``rebuild_image_spare_before_root``
     - passes, as after

With the own-table slots, the numbered image tokens and the fixes of RB-22 and
RB-23 we ran the 55 image, checkpoint, rebuild and power-cut tests of the CI
suite of ``top_gc`` with ``scripts/run_tests.py -j 2`` (1,727 CPU s), the
``ckpt``, ``rebuild``, ``rebuild_seq``, ``rebuild_apply``, ``rebuild_count``,
``rebuild_swap`` and ``rebuild_token`` benches, ``top/image_checkpoints`` and
``top_wide/smoke``. All pass. ``top_wide/smoke`` writes no checkpoint, so no
test runs an image with two own-table slots.

Soak cases
----------

We ran ``power_cut_reused_victim`` (RB-25) on the RTL before the rule for
reused superblocks and with it. Before, the audit read four slots of die 1
page 0 of block 3 that the cut had left unreadable, and the bench stopped
2,000 cycles after that check with 128 audit reads still open.

.. list-table::
   :header-rows: 1
   :widths: 34 12 54

   * - RTL
     - CPU s
     - Result
   * - before the rule
     - 38
     - fails, ``flash: read of die 1 plane 0 block 3 page 0 slot 0, left
       unreadable by a power cut`` at cycle 529,144
   * - with the rule
     - 45
     - passes in 561,572 cycles, cut at cycle 279,653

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
     - ``top_gc/gc_map_superblock_load_race``
     - second
   * - DR-03
     - ``sched/throttle_levels_default``, ``sched/throttle_levels_small``,
       ``top_gc/gc_critical_watermark_misses``
     - second
   * - DR-04
     - ``top/writeback_redirty``, ``xlt_mshr/writeback_redirty_evict``
     - first
   * - DR-05
     - ``top/translation_throughput``
     - first
   * - DR-06
     - ``top_gc/reserve_full_drive_overwrite``
     - second
   * - DR-07
     - ``top_gc/gc_read_uncorrectable``
     - third
   * - DR-08
     - ``top_gc/power_cut_random``, ``top_gc/power_cut_r2_1_stale_token``
       (see `Power-cut recovery tests`_)
     - third
   * - DR-09
     - ``top/checkpoint_map_superblock_gc`` (planned)
     - third
   * - DR-10
     - ``top_default/range_default_geometry``
     - first
   * - DR-11
     - ``top/translation_throughput_badblocks``
     - first
   * - DR-12
     - ``top/translation_throughput``
     - first
   * - R2-1
     - ``top_gc/power_cut_r2_1_stale_token``
     - third
   * - R2-2
     - ``top_gc/checkpoint_flush_storm`` (waits for the producers),
       ``top_gc/power_cut_r2_2_image_superblocks``
     - third
   * - R2-3
     - ``top_gc/checkpoint_root_open_superblocks`` (waits for the producers),
       ``top_gc/power_cut_r2_3_checkpoint_opens``
     - third
   * - R2-4
     - ``top_gc/erase_fence_parked_miss``
     - second
   * - R2-5
     - ``top/map_read_uncorrectable``, and ``top_gc/gc_victim_after_map_unc``
       for the GC part
     - first, GC part second
   * - R2-6
     - ``top_gc/power_cut_r2_6_trim_after_buffered_write``
     - third
   * - DR-13
     - ``top_gc/power_cut_dr13_map_writeback_gc``
     - third
   * - DR-14
     - ``top_gc/power_cut_dr14_checkpoint_overwrite``
     - third
   * - DR-15
     - ``top_gc/power_cut_dr15_trim_storm``
     - third
   * - DR-20
     - ``top_gc/power_cut_dr20_relocated_victim_erased``
     - third
   * - DR-21
     - ``top_gc/power_cut_dr21_remap_on_spare``
     - third
   * - DR-22
     - ``top_gc/power_cut_dr22_twice``
     - third

The second-release tests are written and wait for the GC RTL. DR-16 (a
superblock closed before its last swap) is tested by
``top_gc/gc_closed_superblock_programs_queued``.

Fault and power-cut tests on the failure-handling RTL
=====================================================

The fault and power-cut tests were run on this branch merged with the
failure-handling RTL (mm_fail with its hooks in mm_blk, mm_gc and mm_alloc),
one test at a time on the bench binaries that ``scripts/run_tests.py`` builds.
The journal writer of mm_ckpt is not in ``mm_top`` yet.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Test
     - Result
   * - ``top_gc/gc_erase_fail_no_spare``
     - passed: one erase fail, superblock 14 retired, ``STAT_RETIRED`` 1 and
       ``IRQ_STATUS`` bits 4 and 5 set, and no later program of it
   * - ``top/program_fail_hot``, ``top/program_fail_cold``,
       ``top/program_fail_hot_no_spare``, ``top_gc/gc_program_fail``,
       ``top_gc/gc_program_fail_no_spare``
     - failed as listed in ``known_issues.rst``: the failed slots are swapped
       in and released and never programmed again. ``STAT_PROG_FAILS``,
       ``STAT_REMAPS``, the interrupt bits and the spare numbers matched.
   * - ``top/program_fail_map``
     - failed: the directory named the failed map-page copy
   * - ``top/program_fail_random``
     - failed: 12 program fails on 48 planes, the failed slots released and
       never programmed again. ``STAT_REMAPS`` read 40 and bit 5 was set,
       while the bench then expected 48 spares. The bench now expects no spare
       for a fail on the last page of a block, and the test was not run again.
   * - ``top_gc/gc_erase_fail``
     - passed once a die waits for the block lookup of its previous program:
       the erase fail of superblock 13 on die 1 plane 0 took spare 128, the
       superblock was programmed again, and the audit read back all 3,024 LPNs
   * - ``top_gc/gc_read_uncorrectable``
     - failed: the victim was erased and the LPN read back uncorrectable, but
       ``UNC_LPN`` read 0, and with one uncorrectable GC read the valid counts
       summed to 3,023 against 3,022 LPNs in flash, the extra slot in the
       superblock of the failed read (erased and reused since). Both are fixed
       and the test now passes (see `Uncorrectable GC reads`_ below)
   * - ``top_gc/power_cut_journal``
     - failed: the cut came at cycle 145,998 after 16 superblock erases, and
       the journal held no valid record, because ``mm_top`` has no journal
       writer and the journal registers answer ``pslverr``. The same test on
       the checkpoint branch, which connects mm_ckpt (bench files copied onto
       it, not merged), cut at cycle 159,012 after 14 superblock erases and
       found every slot of the journal still zero

``top/smoke``, ``top/program_fail``, ``top/factory_bad_blocks``,
``top/host_read_uncorrectable``, ``top/reset_midtraffic`` and
``top_gc/gc_host_overwrite_during_copy`` passed on the changed bench. The other existing tests were not run on it.

The rows above for the program-fail tests describe the RTL before mm_alloc
repeated failed slots. With the repeated program we ran the following, one
``scripts/run_tests.py`` call each, with ``--build build/test -j 2``:

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Test
     - Result
   * - ``top/program_fail_hot``, ``_cold``, ``_map``, ``_hot_no_spare``,
       ``_cold_no_spare``, ``_map_no_spare``, ``_spare_fails``,
       ``_in_flight``
     - passed. ``_in_flight`` had four program fails and five remapped
       planes outstanding together, and ``_spare_fails`` used exactly one
       spare and raised bit 5.
   * - ``top_gc/gc_program_fail``, ``top_gc/gc_program_fail_no_spare``
     - passed. Without a spare the plane of die 1 was left out, the die was
       passed over for the rest of the superblock, and the superblock was
       retired at its next erase.
   * - ``top/program_fail_random``
     - failed on the flash model (see ``known_issues.rst``). Every failed data
       slot was programmed again, and the audit read back 23,480 LPNs.
   * - ``top/program_fail_buffered_reads``
     - passed, with 819 reads served from the write buffer between the fail
       and the repeated program and 476 from flash after it, once its reader
       stops through a module-level flag. Before,
       the forked reader kept its own copy of the automatic stop flag and the
       test ran into its watchdog after its checks.
   * - ``top/smoke``, ``top/program_fail``, ``top/mixed_random``,
       ``top_gc/gc_write_amplification``
     - passed. Write amplification stayed at 1.2124 against the model's
       1.2031.

These runs came before the answer of mm_fail gained one register stage in
mm_alloc_replay. All 44 tests of the ``alloc`` bench passed on the final RTL,
and ``top/smoke``, ``top/program_fail_map``, ``_hot_no_spare``,
``_spare_fails``, ``_in_flight`` and ``_buffered_reads`` passed again on it.
The other ``top`` and ``top_gc`` tests above were not run again.

When the block-table valid counts do not add up, the audit lists up to eight
superblocks whose counts differ from the LPNs and map pages found in them.

Failure-handling tests against the specification
================================================

We added the fault cases that the tests above leave out and ran each new test
once with ``scripts/run_tests.py --name <bench>/<test> --build build/test -j 2``
on the RTL of this landing, in which mm_alloc does not yet program failed slots
again. The figures are those the tests printed.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Test
     - Result
   * - ``top/program_fail_same_block``
     - failed, known issue: both fails hit block 2 of die 2 plane 1, one spare
       was bound, and ``STAT_PROG_FAILS`` 2, ``STAT_REMAPS`` 1 and the
       interrupt checks matched. The eight failed slots were released and
       never programmed again.
   * - ``top/program_fail_two_planes``
     - failed, known issue: plane 2 took its spare, ``STAT_REMAPS`` read 1 and
       bit 5 was set, but plane 1 was never left out of later programs and the
       failed slots were never programmed again.
   * - ``top_gc/gc_program_fail_last_page``
     - failed, known issue: no spare was taken, superblock 12 was retired at
       its next erase, and the counters and interrupt checks matched. The four
       failed slots were never programmed again.
   * - ``top_gc/gc_summary_program_fail``
     - failed: counters, bit 5 and the retire of superblock 12 were right, but
       GC took the failed summary page as valid and erased 44 live slots (see
       ``known_issues.rst``)
   * - ``top_gc/gc_fail_mixed_random``
     - failed, known issue: 8 program and 3 erase fails, 6 remaps, 4
       superblocks retired, all matching the model, and 28 interrupt samples
       (9 with a fail bit set) without a mismatch. The failed slots were
       released and never programmed again.
   * - ``top_gc/gc_map_read_uncorrectable``
     - failed, DR-17 not built: the relocation read of map page 1 in map
       superblock 25 failed at cycle 290,026 of 1,605,296, and the superblock
       was erased while the directory still named it
   * - ``top_gc/gc_erase_fail_spare_fails``
     - passed on its second run: superblock 12 came back on spare 128 of die
       1, its next erase failed on that spare, and it was retired with
       ``STAT_ERASE_FAILS`` 2, ``STAT_REMAPS`` 1, ``STAT_RETIRED`` 1 and bits
       4 and 5 set. The first run kept to the churn traffic after the first
       fail, and the superblock was not erased again in 40,000 commands.

``top_gc/gc_read_uncorrectable`` now also looks for its ``JR_UNC`` record. On
the changed bench it failed as listed before, with ``UNC_LPN`` at 0, no
``JR_UNC`` record and valid counts of 3,023 against 3,022 LPNs.
``top_gc/gc_erase_fail_no_spare``, the one fault test that passed before, still
passes with the interrupt and counter checks. ``top/smoke``,
``top/program_fail``, ``top/factory_bad_blocks``,
``top/host_read_uncorrectable``, ``top/map_read_uncorrectable``,
``top_gc/gc_host_overwrite_during_copy`` and ``top_gc/gc_victim_after_map_unc``
passed. ``top/program_fail_hot`` and ``top_gc/gc_program_fail_no_spare``, run
from the bench binaries with their seeds, failed as listed before, and their
counter, interrupt output and clear checks passed. The other existing tests of
``top`` and ``top_gc`` were not run on the changed bench.

Results of the final run
========================

The figures below come from one fresh-clone ``.ci/run`` of this landing, with a
cold cache and an empty ``HOME``, on eight cores of the shared machine, while
two more jobs ran. Its ``make test`` ran 476 tests to a pass, 5 known failures
and one new failure, ``top_gc/gc_fail_mixed_random``, which was then added to
``dv/known_failures.txt``. ``make elab``, ``make coverage``, ``make formal``
and ``make mutants`` then ran in the same clone with that list.

- ``make test``: 476 passed, 6 known failures with the new one
  (``dv/known_failures.txt``), 2,589 CPU seconds in builds and 9,205 in tests
  on the loaded machine.
- ``make coverage``: 98.4% (9,335 of 9,491) of the lines and 97.2% (4,657 of
  4,792) of the branches of the RTL, against at least 90% each. Three of the 92
  cover points were never hit (``mm_top_cover.c_dram_error``,
  ``c_journal_full`` and ``c_take_waiting``), which ``known_issues.rst`` lists.
- ``make formal``: the three proofs of `Formal proofs`_ passed at their stated
  depths.
- ``make mutants``: 54 killed, 2 proved, 1 waived, 0 survived of 57 rows.
- ``make elab`` ran in the same clone. The whole run was not timed as one, and
  no two-core run was made.

.. list-table::
   :header-rows: 1
   :widths: 40 24 16 20

   * - Figure
     - Measured
     - Target
     - Test
   * - Translation throughput
     - 0.9338 per cycle (100,000 results in 107,090 cycles)
     - at least 0.85
     - ``top/translation_throughput``
   * - Translation throughput, one bad block in each data superblock
     - 0.9013 per cycle
     - at least 0.85
     - ``top/translation_throughput_badblocks``
   * - Translation throughput, 2,048 of 65,536 blocks listed bad in a DRAM table
     - 0.8994 per cycle
     - at least 0.85
     - ``top/translation_throughput_badblocks_2pct``
   * - Median hit latency, no misses and half misses
     - 102 and 90 cycles (0.882 times)
     - at most 1.2 times
     - ``top/hit_latency``
   * - Peak misses in flight
     - 240
     - at least 200
     - ``top/hit_latency``
   * - Write amplification, RTL against the greedy model, 8,064 host slots
     - 1.1877 against 1.1741 (ratio 1.0116)
     - within 3%
     - ``top_gc/gc_write_amplification``
   * - Erase-count spread, RTL and model peaks
     - 2 and 2
     - threshold 2 plus a margin of 2
     - ``top_gc/wear_leveling``

Release proofs
==============

``top_gc/gc_week`` (``make proof``) passed on the RTL of an earlier landing,
after the GC merge and before the map-victim fix. Each simulated day is
one overwrite of the logical capacity of the ``top_gc`` geometry.

.. list-table::
   :header-rows: 1
   :widths: 10 18 18 12 12 30

   * - Day
     - Cycle
     - Pages written
     - Erases
     - Spread
     - Write amplification, RTL and model
   * - 1
     - 2,145,129
     - 55,933
     - 491
     - 3
     - 2.7388 and 2.8331
   * - 3
     - 5,903,946
     - 113,810
     - 1,597
     - 5
     - 3.7801 and 3.9825
   * - 5
     - 9,664,988
     - 171,931
     - 2,706
     - 6
     - 4.1179 and 4.3608
   * - 7
     - 13,395,424
     - 229,647
     - 3,807
     - 6
     - 4.2842 and 4.5541

The invariants were audited after each day, and the peak erase-count spread was
6 against a model peak of 10 on the same traffic.

``top_gc/reserve_full_drive_overwrite`` (``make proof``, DR-06) passed on the
RTL of the map-victim fix in 2,963,589 cycles (228 CPU seconds), with 601
victims of which 136 were map victims, 137 openings of the map reserve, 94,740
relocated slots, 83 lost swaps, 8,039 write-backs and 137,360 map misses. The
pool fell to one superblock, and 1,106 of 1,156 polls read it at the critical
watermark or below. All 27,417 LPNs were read back and every superblock was
erased at least three times.

``top/mixed_200k`` passed on the first-release RTL in 12,778,166 cycles with
281,738 commands and was not repeated. ``top_large_map/mixed_evictions``
passed on the RTL of an earlier landing in 26,256,122 cycles (2,408 CPU
seconds). Its 200,000 mixed commands touched 6,950 map pages against 1,024
map-cache slots, with 544,812 map misses, 226,284 write-backs and 166,293
whole-page map loads, and the audit then read back all 1,639,865 LPNs.

``top_gc/power_cut_soak`` (``make proof``) passed on the final RTL of this
landing in 34,873,250 cycles (2,826 CPU seconds). Its 120 rounds cut the power
127 times, because a round aimed at a rebuild cuts once before the rebuild and
once during it, and every read-back of the whole drive passed. Before the rule
for reused superblocks (RB-25) the run stopped after the rebuild of its fifth
cut (cycle 1,418,714, classes ``CUT_GC``, ``CUT_CKPT_WRITEBACK`` and
``CUT_HOST_PROGRAM``), when the audit read a slot of die 3 page 8 of block 3
that the cut had left unreadable. With that rule and before the rebuild room,
the rebuild floor and the other merges of this landing it passed in
39,427,516 cycles. On the merged RTL it then stopped at cut 116, when the flash
model took the GC summary read of a superblock whose summary program had
failed before an earlier cut for a read of a failed slot. The summary mark
does not survive a cut, so the read is allowed, and the model now answers it
uncorrectable.

.. list-table::
   :header-rows: 1
   :widths: 40 20

   * - Class
     - Cuts
   * - ``CUT_GC``
     - 25
   * - ``CUT_CKPT_START``
     - 8
   * - ``CUT_CKPT_WRITEBACK``
     - 73
   * - ``CUT_CKPT_IMAGE``
     - 9
   * - ``CUT_CKPT_ROOT``
     - 8
   * - ``CUT_IMAGE_PROGRAM``
     - 9
   * - ``CUT_WEAR_SWAP``
     - 10
   * - ``CUT_FAIL_REPLAY``
     - 7
   * - ``CUT_REBUILD``
     - 7
   * - ``CUT_HOST_PROGRAM``
     - 58
   * - ``CUT_ERASE``
     - 2
   * - ``CUT_QUIET``
     - 10

No other release proof was run on the RTL of this landing.

Waiter heads and erase-count buckets in SRAM
============================================

The heads of the 256 miss lists of mm_mshr and the erase-count buckets of
mm_blk (heads, tails and the lowest and highest count of each bucket) moved from
flop arrays into RAM wrappers that are built as macros. The design is in
``architecture.rst`` under "Map miss" and under the erase-count buckets.

mm_blk_wear has its own checker, ``dv/checkers/mm_blk_wear_chk.sv``, bound in
every build that contains mm_blk. It keeps the lists and bounds as flop
arrays, as the RTL did before, and asserts that:

- a lookup of a non-empty bucket returns the head and tail of the model,
- the reported lowest and highest counts equal those of the model in every
  cycle in which a bucket is non-empty,
- a write of one end alone goes to the bucket looked up last, and both ends
  are written to one bucket,
- a link into a non-empty bucket follows a lookup of it in the cycle before,
- no lookup follows a fill or an empty in the next cycle.

The waiter lists keep the checks of ``mm_mshr_chk``, which count every waiter
inserted on a miss against the replays of that miss. A new assertion
(``miss_start_after_head_write``) checks that the walker never starts a miss
while an insertion on it is still being written.

CI budget
=========

``.ci/run`` runs ``make lint test elab coverage formal mutants`` on a fresh
clone with a cold build cache, and the whole run must use at most 150
CPU-minutes (9,000 CPU seconds) and at most 100 minutes of wall time on two
cores. Each part prints its CPU seconds, ``.ci/run`` prints the total against
the budget, and ``make test`` prints its own total against its share of 5,500
CPU seconds. The other parts have no share of their own.

The fresh-clone run of the final tree of this landing (see `Results of the
final run`_) took 8,804 CPU seconds (147 CPU-minutes) and 29 minutes of wall
time on eight cores, with one more core busy with the soak: lint 58, test
7,521, elab 289, coverage 4, formal 228 and mutants 704. It is inside the CPU
budget with little room, and ``make test`` is above its share of 5,500 CPU
seconds.

The two-core figures come from the tree of the landing before this one. We ran
``.ci/run`` on a fresh clone of it with a cold cache and an empty ``HOME``,
pinned to two cores with ``taskset``, while the other six cores of the machine
ran builds and tests of other work, so both its CPU and its wall figures are
higher than on an idle two-core machine. It passed.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Part
     - CPU seconds
     - Wall seconds
     - Result
   * - ``make lint``
     - 51
     - 50
     - clean
   * - ``make test``
     - 7,532 (2,096 in builds, 5,434 in tests)
     - 3,810
     - 433 passed, 1 known failure
   * - ``make elab``
     - 287
     - 363
     - clean
   * - ``make coverage``
     - 4
     - 7
     - passed
   * - ``make formal``
     - 247
     - 259
     - three proofs passed
   * - ``make mutants``
     - 783
     - 520
     - 54 killed, 2 proved, 1 waived, 0 survived
   * - Whole run
     - 8,904
     - 5,013, with the package install
     - passed

The whole run took 8,904 CPU seconds (148 CPU-minutes) and 84 minutes of wall
time, inside both limits but with little room on CPU. The tests and fixes of
this landing were measured only by the final run on eight cores (see `Results
of the final run`_).

The cost came down from about 404 CPU-minutes on eight cores in these steps:

- A top-level test ends 2,000 cycles after its first failed check, and every
  known failure has a cycle watchdog near its passing length, so a failing test
  costs only the cycles to its first error.
- CI builds four top-level benches: ``top`` (4 channels, 2 ways, 4 planes,
  1K slots), ``top_gc`` (4, 1, 1, 1K), ``top_wide`` (32, 8, 4, 64K) and
  ``top_default`` (the default geometry). They hold both ends of every range
  and the default. ``top_mid`` and ``top_small`` run in ``make proof``, and the
  ``top_small`` runs of ``fill_drive`` and ``mixed_small`` moved into
  ``top_gc``. The journal monitor self-test runs in ``make proof`` too.
- Every CI test that was longer than its event needs was cut to that event,
  prints its count as ``EVENT <name> <count> need <minimum>`` and fails below
  the minimum. The full run of each cut test stays in ``make proof`` as
  ``<name>_full`` (see the test tables and `Event counts of the host tests`_).
- The top-level benches count lines and branches only in ``mm_top.sv`` and
  ``mm_ckpt_writeback.sv``, which no unit bench builds (see `Coverage`_). That
  keeps their runs at the speed of an uninstrumented build.
- A mutant run stops at its first error. The rows of a bench that four or
  more rows name share one build, with each fault behind a switch of its own,
  and any other copy recompiles only the output groups that its fault changes
  and builds without DFG when its fault changes a generated header (see
  ``mutants.rst``).
- Verilator inlines a task or function at every call, and gcc takes far more
  than linear time on a long function. The flash model of the top-level bench
  therefore finishes the operations that fall due in a cycle in one loop and
  cuts the operations in flight at a power cut in another, so that each of
  these bodies is inlined once per call of the clocked process or of the cut.
  The ``gtd_blk`` and ``fail`` benches are verilated with ``--unroll-count
  8``, because their harness checks are inlined at every call and each loop
  over the superblocks was unrolled into them. The logs of the tests run on
  both sides of each change (``top/mixed_random``,
  ``top_gc/power_cut_dr13_map_writeback_gc``,
  ``top_gc/power_cut_dr14_checkpoint_overwrite`` and the 39 CI tests of
  ``gtd_blk`` and ``fail``) are the same.

The cold builds were measured one bench at a time by ``scripts/run_tests.py
--name`` or ``--bench`` with ``OBJCACHE=``, on the shared eight-core machine.
The machine was oversubscribed during all but the ``top`` pair, which
inflates both sides of a pair alike, mostly as system time, but makes the
pairs hard to compare with each other. The whole ``top_gc`` build took 385 CPU
seconds before, and its test program is the only large file that the change
touches.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Bench
     - Before, CPU s
     - After, CPU s
     - gcc user time, before and after
   * - ``top``
     - 754
     - 147
     - 723 and 124
   * - ``top_gc``, its test program alone, both compiled side by side
     - 413
     - 272
     - 289 and 141
   * - ``gtd_blk`` and ``fail``
     - 861
     - 660
     - 338 and 165
   * - ``top_wide`` and ``top_default``
     - 293
     - 263
     - 196 and 171

A ``top_gc`` build at ``-O2`` took 429 CPU seconds against 185 at ``-O1`` on
the same sources and ran ``power_cut_dr13_map_writeback_gc`` in 46.0 CPU
seconds against 45.5, so the top-level benches stay at ``-O1``.

Run time of the top-level benches
---------------------------------

A perf profile of ``top_gc/power_cut_dr13_map_writeback_gc`` showed two costs
outside the design and its checkers:

- Verilator checks the assertion control of its runtime with two out-of-line
  calls (``VerilatedContext::assertCtlGet``) for every concurrent cover
  property in every cycle, whether its condition holds or not. These calls took
  about 6% of the run, and the covers about 3% more. Each cover module now
  holds its cover points as labelled immediate covers in one clocked block,
  which Verilator guards with one check. The covers on a rising edge and the
  one counted during reset stay concurrent.
- Verilator declares the locals and by-value queue arguments of an inlined
  function at the top of the clocked process that calls it, so about fifty
  queues of the reference model, the DRAM model and the monitors were built
  and freed in every cycle (about 5% of the run). They are now static, passed
  by reference, or kept out of line where the function is pure. Verilator
  refuses to keep a function out of line when it reads a variable outside it.

The cover counts, line and branch points and logs of five ``top_gc`` tests and
of one test of each unit bench that builds a cover module are the same before
and after. The assertion checks left take about 3% of the run and the sampled
values of the concurrent assertions about 5%. The rest is the evaluation of the
design and its checkers.

We measured the settings on ``top_gc`` with cold builds (``OBJCACHE=``) and
with 150,000 cycles of ``power_cut_dr13_map_writeback_gc`` (the run stops at
its watchdog), the binaries run one after the other on the shared machine at a
load of about 20. The builds ran at different loads, so only large build
differences count.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Setting
     - Build, CPU s
     - Run, CPU s
     - Taken
   * - Tree before (coverage, ``-O1``, ``--x-assign unique``)
     - 261
     - 12.7
     - 
   * - ``--no-coverage``
     - 252
     - 10.2
     - no, coverage stays in CI
   * - ``OPT_GLOBAL=-O2`` for the Verilator runtime
     - 6 more
     - 12.8
     - no
   * - Cover blocks and static queues
     - 253
     - 10.3
     - yes
   * - The same with ``--x-assign fast --x-initial fast``
     - 319
     - 10.9
     - no

At a load of about 12 the tree before ran the same cycles in 11.1 CPU
seconds, without coverage in 9.4 and with the cover blocks and static queues in
9.1. ``-Os`` was not measured.

The CI suites of ``top`` and ``top_gc`` were then run once with cold builds
(``OBJCACHE= scripts/run_tests.py --bench top --bench top_gc -j 3
--update-costs``) on the shared machine at a load of 9 to 23. 121 tests passed,
the three listed known failures failed as listed, and none other failed. The
run took 4,217 CPU seconds (488 in builds, 3,729 in tests) and 2,313 seconds of
wall time. ``top_wide`` and ``top_default`` were run the same way at a low load
and took 160 and 86 CPU seconds. The five unit benches that build a cover
module (``fail``, ``gc``, ``gtd_blk``, ``xlt_mshr`` and ``xlt_mshr_ref``) ran
their 125 CI tests in the same way, all passed, in 895 CPU seconds (396 in
builds). The other benches were not run, and with
their costs from ``dv/costs.txt`` ``scripts/run_tests.py --plan`` predicts
6,138 CPU seconds for the ci suite of ``make test``, above its share of 5,500.
The power-cut and rebuild tests of ``top_gc`` take 1,203 of them.

Event counts of the host tests
------------------------------

Each shortened host test now prints the count of the event it exists for, as
``EVENT <name> <count> need <minimum>``, and fails when the count is below the
minimum, so a line cut too short fails instead of passing without its event.
The minimum lies below the count of the CI run, by about half where the count
allows, or is the figure the test must reach. Every cut test keeps its old length in ``suite=long`` as
``<name>_full``.

Five tests spent most of their cycles in 1,500 eviction reads, which must push
a few pages out of the whole cache of 1,024 slots in 64 hashed sets. Their CI
lines set ``CACHE_LIMIT`` to one set of 16 ways at the start-up
(``+small_cache``), where 200 reads (``+evict_pages=200``) push every page out.
The miss, coalescing, write-back and fail paths under test do not depend on the
number of sets. ``top/map_read_uncorrectable`` already ran that way. With the
whole cache the 1,500 reads did not push every page out, so the ``_full``
lines of ``coalescing``, ``trim_loading_page``, ``program_fail_map`` and
``program_fail_map_no_spare`` fail on their event count (8 of 16 pages loaded
again, and 0 failed map pages). They are listed in ``known_issues.rst``.
``writeback_redirty_full`` passed with 14 write-backs and 2 of its 4 pages
loaded again, in 109.5 CPU seconds.

.. list-table::
   :header-rows: 1
   :widths: 30 22 22 8 9 9

   * - Test
     - CI length
     - Event, minimum
     - Count
     - Before, CPU s
     - After, CPU s
   * - ``coalescing``
     - ``+small_cache +evict_pages=200``
     - ``shared_page_loads``, 12
     - 16
     - 117.7
     - 20.5
   * - ``trim_loading_page``
     - ``+small_cache +evict_pages=200``
     - ``shared_page_loads``, 12
     - 16
     - 117.6
     - 23.9
   * - ``writeback_redirty``
     - ``+small_cache +evict_pages=200``
     - ``writebacks``, 8, and ``updated_page_reloads``, 1
     - 18 and 4
     - 117.3
     - 24.1
   * - ``program_fail_map``
     - ``+small_cache +evict_pages=200``
     - ``failed_map_page_reloads``, 1
     - 1
     - 109.1
     - 23.1
   * - ``program_fail_map_no_spare``
     - ``+small_cache +evict_pages=200``
     - ``failed_map_page_reloads``, 1
     - 1
     - 116.4
     - 21.7
   * - ``cache_churn``
     - one cache set (``+small_cache``), at most 1,600 commands (was 2,000),
       in parts of 50 until both counts are met (``+event_stop``)
     - ``writebacks``, 200, and ``written_back_page_loads``, 10
     - 398 and 205
     - 86.1
     - 45.9
   * - ``factory_bad_blocks``
     - 1,000 commands (was 2,000)
     - ``spare_accesses``, 32
     - 1,210
     - 52.1
     - 33.8
   * - ``program_fail_random``
     - 1,000 commands (was 2,000)
     - ``random_program_fails``, 6
     - 12
     - 46.8
     - 24.1
   * - ``fresh_drive_misses``
     - one cache set (``+small_cache``), 200 rounds, second pass stopped at
       the 50th load (``+event_stop``)
     - ``map_misses``, 200, and ``written_back_page_loads``, 50
     - 1,081 and 71
     - 121.4
     - 32.0
   * - ``hit_latency``
     - unchanged
     - ``misses_in_flight_peak``, 200
     - 240
     - 176.7
     - 169.7
   * - ``translation_throughput``, ``_badblocks``, ``_badblocks_2pct``
     - unchanged
     - ``measured_hits``, 100,000
     - 100,000
     - 45.3, 49.4, 46.3
     - 43.8, 45.5, 50.1

The after figures of ``cache_churn`` and ``fresh_drive_misses`` are those of
`Small-cache cuts`_, measured at another load than the other rows. With the
whole cache ``cache_churn`` reached its tenth load of a written-back page only
after about 1,500 commands. ``factory_bad_blocks``
wrote 7,008 pages in CI against 13,653 for the full line, so fewer of the eight superblocks that hold bad blocks are programmed,
while every access of a bad block still fails in the flash model. The counts
of ``cache_churn`` and ``fresh_drive_misses`` are taken before the audit, whose read-back loads most written-back pages again. The measured
targets keep the set-up of the requirements. ``translation_throughput`` and
its two variants spend about 480,000 cycles, almost all in the 100,000
measured hits, and ``hit_latency`` needs its 1,600 eviction reads for the
misses of the measured run (see ``known_issues.rst``), so neither was cut.
``top/mixed_random``, ``reset_midtraffic`` and the short tests keep their
length.

Event stops and single-unit builds
----------------------------------

``make test`` took 7,532 CPU seconds (2,096 in builds, 5,434 in tests) in the
last two-core run, against its share of 5,500. We cut seven tests to the
length of their events, kept three loops of the ``top_gc`` bench rolled, and
built eleven unit benches as one translation unit. Every figure below was
measured on the shared eight-core machine with ``scripts/run_tests.py -j 1``,
the builds with an empty compiler cache (``OBJCACHE=`` for one bench, an empty
``CCACHE_DIR`` for the unit benches). The load of the machine moved the CPU
seconds of one run by up to a third, so the cycles are the figure to compare.

.. list-table::
   :header-rows: 1
   :widths: 40 30 15 15

   * - Test
     - Cycles, before and after
     - Before, CPU s
     - After, CPU s
   * - ``top/fresh_drive_misses``
     - 1,245,370 and 1,048,417
     - 121.4
     - 87.0
   * - ``top/cache_churn``
     - 990,977 and 925,960
     - 86.1
     - 78.7
   * - ``top_gc/erase_fence_parked_miss``
     - 1,611,471 and 1,055,378
     - 131.1
     - 88.4
   * - ``top_gc/gc_map_superblock_load_race``
     - 1,107,436 and 917,422
     - 87.5
     - 80.9
   * - ``top_gc/gc_critical_watermark_misses``
     - 792,711 and 576,038
     - 73.6
     - 44.0
   * - ``top_gc/register_statistics``
     - 1,116,595 and 705,410
     - 117.6
     - 63.4
   * - ``top_gc/fill_drive``
     - 1,056,781 and 514,358
     - 93.1
     - 44.4

The seven tests took 710 CPU seconds before and 487 after. Their old lengths
stay in ``suite=long``. The three race and watermark tests now drain and audit
at the fast flash timing once their phase at NAND timing is over, and the
other four stop their traffic at the counts given in the Tests table.

Verilator unrolled three loops of the bench at every inlined call: the walk
of ``journal_head``, the page loop of ``cut_erase`` in the flash model and the
loop over the cut classes in ``power_cut``. They make up a fifth of the test
program of ``top_gc``, and ``/* verilator unroll_disable */`` keeps them
rolled. The test program shrank from 53 MB to 42 MB of C++, and the cold
``top_gc`` build from 463 to 418 CPU seconds. The logs of
``power_cut_random`` and ``power_cut_during_rebuild`` are the same.

With ``-MAKEFLAGS VM_PARALLEL_BUILDS=0`` in its ``bench.f``, a bench is
compiled as one unit with ``OPT_FAST`` and no precompiled headers, and gcc can
inline across the generated files. The 18 unit benches of the ci suite were
run with per-file builds and with one unit each, from an empty cache. All 300
tests passed in both runs, with the same logs and the same coverage data.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Benches
     - Per file, CPU s (builds and tests)
     - One unit, CPU s (builds and tests)
   * - All 18 unit benches
     - 1,074 and 945
     - 1,396 and 729
   * - ``alloc``, ``ckpt``, ``common_blocks``, ``fail``, ``gtd_blk``,
       ``rebuild_apply``, ``rebuild_apply_full``, ``rebuild_seq``,
       ``rebuild_swap``, ``rebuild_token``, ``xlt_mshr``
     - 1,234 together
     - 875 together

Those eleven are built as one unit, and so are ``top_wide`` and
``top_default``, which build at ``-O0`` and include no test files. From an
empty cache ``top_wide`` took 78 CPU seconds to build and 85 to run ``smoke``,
against 134 and 83, and ``top_default`` 70 to build against 118, with the same
logs. ``xlt_mshr_ref`` took 539 CPU seconds to
build as one unit against 116, and ``sched``, ``cmd``, ``csr``, ``gc``,
``rebuild`` and ``rebuild_count`` gained nothing, so they keep their per-file
builds. The single unit halved the run time of ``rebuild_swap`` and of the
``xlt_mshr`` tests (``rebuild_swap/trims_and_marks`` took 17.5 CPU seconds
against 30.3, with the same log).

Two other settings were measured and not taken. ``top_wide`` at ``-O1`` took
189 CPU seconds to build and 22 to run ``smoke``, against 134 and 83 at
``-O0``. The small unit benches at ``-O0`` saved at most a sixth of their
build and ran their tests up to seven times slower (``ckpt`` 27 and 35 CPU
seconds against 33 and 5).

Together the changes save about 730 CPU seconds on this machine, which is
less than the 1,500 that ``make test`` must lose to stay inside its share once
the tests of this landing are added. ``make mutants`` builds its copies of
these benches as one unit too. For the six rows of unit ``alloc``
(``scripts/mutants.py run --units alloc`` after ``make test`` of that bench,
each from an empty cache) the shared copy took 66 CPU seconds against 123
with per-file builds. The other units were not measured.

The tree was then run once more as committed: the seven tests of the table
gave the same cycles, ``top_wide/smoke`` and
``top_default/range_default_geometry`` passed, and
``top_gc/erase_fence_parked_miss_full`` passed at 3,482,983 cycles with
three map loads queued behind an erase.

Small-cache cuts
----------------

A ``make test JOBS=6`` of the tree before these cuts, with cold builds (no
ccache on the machine), took 12,468 CPU seconds (2,772 in builds and 9,653 in
tests as printed) and 4,243 seconds of wall time, at a load of 20 to 27 on
the eight shared cores. Six ``top_gc`` tests hit their wall-clock time-out
there (``erase_fence_parked_miss``, ``gc_map_read_uncorrectable``,
``gc_map_superblock_load_race``, ``gc_write_amplification``,
``power_cut_dr14_checkpoint_overwrite`` and ``rebuild_cut_during_swaps``),
and the three listed known failures failed as listed. At that load a test
took 1.3 to 1.8 times the CPU seconds of ``dv/costs.txt`` for the same
cycles, so the run says little about the budget. A later run of
``rebuild_cut_during_swaps`` alone at a load of about 6 passed in 86 CPU
seconds.

We cut three more tests to their events. ``fresh_drive_misses`` and
``cache_churn`` now run their CI lines with one cache set of 16 ways
(``+small_cache``), as the five eviction tests above do, so the pages leave
the cache after 16 pages and not after about 1,000. ``rebuild_cut_during_swaps``
sends 3,000 commands before its cut instead of 9,000, which still leaves
token swaps after the third write-back of the cut rebuild. Each test was run
before and after from its own binary, with the seed and run flags that
``scripts/run_tests.py`` gives it, alone or three at a time, at a load of
about 6.

.. list-table::
   :header-rows: 1
   :widths: 28 24 18 15 15

   * - Test
     - Cycles, before and after
     - Event counts after
     - Before, CPU s
     - After, CPU s
   * - ``top/fresh_drive_misses``
     - 1,048,417 and 291,835
     - 1,081 misses (need 200), 71 loads (need 50)
     - 121.7
     - 32.0
   * - ``top/cache_churn``
     - 925,960 and 366,287
     - 398 write-backs (need 200), 205 loads (need 10)
     - 116.7
     - 45.9
   * - ``top_gc/rebuild_cut_during_swaps``
     - 739,450 and 475,159
     - 3 write-backs at the cut, tokens left
     - 85.9
     - 53.8

The three lines then passed through ``scripts/run_tests.py --update-costs``
in 43, 33 and 54 CPU seconds, which are the figures in ``dv/costs.txt``. With
the costs of the table, ``scripts/run_tests.py --plan`` gives 7,026 CPU
seconds for the ci suite, against 7,138 before the cuts. The share of 5,500 is
still missed.

Four other changes were measured and not taken:

- ``gc_overwrite`` with ``+superblock_erases=24`` ran 788,634 cycles against
  897,371 with 64, and still counted 64 erases, because the fill of the whole
  drive already starts GC. It saves a tenth of the test.
- ``top_wide`` built as one unit at ``-O1`` had spent more than 380 CPU
  seconds in gcc when it was stopped, against 78 to build and 85 to run
  ``smoke`` at ``-O0``.
- Each case arm of the test dispatch of ``tb_top`` put in a fork branch of its
  own, so that Verilator emits one function per test, gave a ``top_gc`` build
  of 873 CPU seconds and a ``top`` build of 321. The test functions then share
  the output groups of the design, so they are compiled at ``OPT_FAST``.
- The shared copies of ``make mutants`` at ``-O0`` were not tried, because the
  baselines of its rows cost about 37 CPU seconds in all and most of the 704
  are builds (see ``mutants.rst``).

Most of the CPU time of the ``top_gc`` tests is spent in the design. In a profile
of ``top/map_victim_pads`` the hottest function was a clocked process that
evaluates mm_gc, mm_csr and mm_gtd, and each rebuild of ``top_gc`` spends about 36,000 cycles in
the newest-record pass over the 1 MB journal of the power-cut tests and about
36,600 in its count step, whatever the traffic before the cut.

The ``_full`` and other ``suite=long`` lines of ``top`` and ``top_gc`` are:

- ``top``: ``fresh_drive_misses_full``, ``cache_churn_full``,
  ``coalescing_full``, ``trim_loading_page_full``, ``reset_midtraffic_full``,
  ``map_read_uncorrectable_full``, ``writeback_redirty_full``,
  ``factory_bad_blocks_full``, ``program_fail_map_full``,
  ``program_fail_map_no_spare_full``, ``program_fail_random_full`` and
  ``mixed_200k``.
- ``top_gc``: ``gc_write_amplification_full_window``,
  ``gc_write_amplification_full_warm_up``, ``gc_write_amplification_full``,
  ``gc_overwrite_full``, ``gc_overwrite_twice``,
  ``gc_critical_watermark_misses_full``,
  ``gc_map_superblock_load_race_full``, ``erase_fence_parked_miss_full``,
  ``gc_closed_superblock_programs_queued_full``, ``wear_leveling_full``,
  ``power_cut_journal_full``, ``checkpoint_deltas_full``,
  ``journal_write_ahead_full``, ``checkpoint_opens_during_writeback_full``,
  ``rebuild_flush_readback_full``, ``image_mixed_traffic_full``,
  ``image_rollover_twice``, ``register_statistics_full``,
  ``fill_drive_full``, ``rebuild_swaps_full_drive``,
  ``rebuild_cut_during_swaps_full``,
  ``reserve_full_drive_overwrite``, ``gc_week`` and ``power_cut_soak``.

Map victims with a one-slot map cache
-------------------------------------

``top_gc/gc_map_superblock_load_race`` hung at about 700,000 cycles. Three
waits closed a cycle. The pages of the map victim queued behind a data slot in
the one ready queue of mm_gc, mm_alloc did not take that slot while the GC
stream drained, and the drain waited for swaps that missed on the one cache
slot and needed a write-back that ``gc_alloc_map_hold`` held until the map
victim was erased. Separate ready queues and the frames and contexts kept for
the map victim removed that cycle, but the test then stopped completing host
commands at about 650,000 cycles. GC kept running, yet the free pool stayed at
or below ``FREE_CRITICAL``. Only one map victim was taken in 140,000 cycles
while the map stream wrote five superblocks, because mm_blk refills the map
reserve from the pool a few cycles after it opens, and the new pick conditions
were rarely all met in that window. mm_gc now keeps the request until a map
victim is picked. With that change the test passed in 1,337,643 cycles with 63
victims, 36 of them map victims, 37 openings of the map reserve and two map
loads sent to a map superblock under relocation.

A debug probe of the earlier attempt had reported 150 reads for DRAM client 6.
It read entry 6 of the read counters of ``mm_csr_dram``, which has six clients,
so the value came from outside the array. An id check on the AXI port found
every read answered and every write acknowledged in the stalled runs, so
neither the DRAM model nor the arbiter lost a transfer.

``gc/slow_flash`` reached 63 frames after the change. Any change in the RTL
moves the random draws of the gc bench, and with relocations of up to 1,000
cycles the run reached all 64 frames with four of six seeds on the new RTL.
With up to 1,500 cycles it reached 64 frames and 64 lookups with eight of eight
seeds, so the test now uses 1,500. The check itself is unchanged.

On this RTL the whole gc bench was run with ``scripts/run_tests.py --bench
gc``, where ``slow_flash`` failed with 63 frames and the other 15 tests passed.
``slow_flash`` was then run alone from the same build with the new set-up and
passed with 64 frames and 64 lookups. The mutant rows M32 and M34, whose lines
moved, were run with ``scripts/mutants.py run --id`` and both were killed. Of
the ci suite of ``top_gc``, these tests were run from one build with the
arguments of ``tests.txt``:

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Test
     - Result
     - Cycles
   * - ``gc_map_superblock_load_race``
     - passed
     - 1,337,643
   * - ``erase_fence_parked_miss``
     - passed
     - 1,152,077
   * - ``gc_victim_after_map_unc``
     - passed
     - 276,656
   * - ``gc_host_overwrite_during_copy``
     - passed
     - 148,765
   * - ``gc_closed_superblock_programs_queued``
     - passed
     - 685,615
   * - ``gc_flush_critical``
     - passed
     - 195,020
   * - ``wear_leveling``
     - passed
     - 1,371,651
   * - ``gc_overwrite``
     - passed
     - 1,739,548
   * - ``gc_write_amplification``
     - passed, 1.2109 against 1.2031 (unchanged)
     - 9,307,027
   * - ``gc_critical_watermark_misses``
     - failed, the pool never reached the critical watermark (lowest 105)
     - 806,561

This is every test of the ci suite of ``top_gc``.
``gc_critical_watermark_misses`` is listed in ``dv/known_failures.txt``. The
``gtd_blk`` bench was not run on this RTL, because it contains none of the
changed files. ``make lint`` and
``make elab`` were run by hand on the ``gc``, ``gc_small``, ``top_small`` and
``top_mid`` builds, and lint also on ``top`` and ``top_wide``, all clean.

``top_gc/reserve_full_drive_overwrite`` (suite ``long``) was run on this RTL
with ``scripts/run_tests.py --bench top_gc --test reserve_full_drive_overwrite
--suite long -j 1`` and passed in 2,963,589 cycles (228 CPU seconds). GC took
601 victims, 136 of them map victims, for 137 openings of the map reserve, and
relocated 94,740 slots with 83 lost swaps, 8,039 write-backs and 137,360
misses. The pool fell to one superblock, and 1,106 of 1,156 polls read it at or
below three. All 27,417 LPNs read back correctly, with every superblock erased
at least three times.


Uncorrectable GC reads
======================

DR-07 and DR-17 were built on a branch of their own, after the landing above.
The runs below are from that branch, with ``scripts/run_tests.py --build
build/test -j 2``.

The gc unit bench models the journal writer, the lost-page swap of mm_gtd and
the version that mm_xlt stamps on a won mark (see "GC unit bench" above). All 18 of
its tests passed, ``map_lost`` and ``read_uncorrectable_race`` among them. In
``map_lost`` 55 map-page reads failed, 36 pages were lost and 19 lost-page swaps
were overtaken by a write-back, with 39 records taken.

``top_gc/gc_read_uncorrectable`` failed for two reasons. ``UNC_LPN`` was set
only by host reads, and mm_gc now sets it through ``gc_csr_irq``. The count
that did not add up came from the flash model of the bench, which kept the
read error of the slot after the erase, so the next LPN programmed into that
slot read uncorrectable and the audit did not find it. The model now clears the
error when the block is erased. With both changes the test passed: LPN 2,600
at PPA 0x0000_0D17 in superblock 13 failed its GC read, the superblock was
erased, and 3,023 LPNs in flash matched a valid sum of 3,023. mm_top takes and
acknowledges the GC records at once, so the journal part of DR-07 is covered
by the unit bench only.

The mm_gtd side of DR-17 is covered by ``gtd_blk/relocate_small``,
``gtd_blk/relocate_default`` and the two ``gtd_blk/random_gc`` tests, which
passed (``random_gc_small`` with 204 lost-page swaps won and 162 failed). No
top-level test of DR-17 was run, because mm_mshr does not yet fill a miss that
finds the lost-page marker (see ``known_issues.rst``).

mm_xlt now stamps a won swap to the uncorrectable value with a version, and the
``xlt_mshr`` bench checks that version like that of a trim. All 31 tests of
``xlt_mshr`` passed. All six tests of the ``csr`` bench passed, ``csr_regs``
with the ``MAP_LOST`` counter and the GC interrupt events. Of the ``gtd_blk``
bench every test passed except ``gc_small``, which fails in the same way on the
RTL of the landing before this branch (a cold victim with erase count 1 where
the lowest is 0), so it is not caused by this change.

``make lint`` (Verilator and slang) was run by hand on every build of
``syn/builds.txt`` and was clean. ``make elab`` was run on ``gc``,
``gc_small``, ``gtd_small``, ``xlt_small``, ``csr``, ``cmd``, ``alloc_small``,
``sched_small``, ``blk_small``, ``mshr_small``, ``ckpt_small``, ``fail_small``
and ``top_small``, all clean. The gc bench was run again on the last RTL of
the branch, and all 18 tests passed. ``make mutants`` was not run. The rows of ``dv/mutants.tsv`` whose
lines moved were given their new line numbers, and M34 was replaced.

Every test of the ci suite of ``top_gc`` was run on this branch with
``scripts/run_tests.py --bench top_gc --build build/test -j 2``. Thirteen
passed, ``gc_read_uncorrectable`` among them, and ``gc_program_fail``,
``gc_program_fail_no_spare`` and ``power_cut_journal`` failed as listed in
``dv/known_failures.txt``. ``gc_erase_fail``, also listed there, passed in this
run. It stays listed, because nothing in this branch touches the page order of
a remapped block. ``gc_write_amplification`` measured 1.2119 against the
model's 1.2031 (0.74% above). The RTL of this run is the last one of the
branch. The ``top`` bench was not run on this branch.


Bad-block table at full size
============================

The factory bad-block list moved from 32 flops to a table in DRAM, and
mm_blk_pblock keeps 16 contexts for lookups of remapped blocks. The runs below
are from that branch, each with ``make test TESTARGS="--name <bench>/<test>"``
(``scripts/run_tests.py --build build/test -j 2`` with the same names).

.. list-table::
   :header-rows: 1
   :widths: 44 18 38

   * - Test
     - CPU seconds
     - Result
   * - ``top/bad_table_2pct``
     - 29.7
     - passed, 1,315 entries and 1,311 blocks remapped, every entry as
       expected, 130 flash operations on spares, start-up in 26,499 cycles
   * - ``top/translation_throughput_badblocks_2pct``
     - 53.0
     - passed, 0.9006 per cycle (100,000 results in 111,042 cycles, 3,748
       reads from spares)
   * - ``top/translation_throughput_badblocks``
     - 49.9
     - passed, 0.9012 per cycle (110,962 cycles, 3,805 reads from spares)
   * - ``top/factory_bad_blocks``
     - 65.0
     - passed
   * - ``top_gc/gc_bad_table_2pct``
     - 27.7
     - passed, 15 entries and 11 blocks remapped, 51 victims and erases,
       2,468 slots relocated, 233 flash operations on spares, 3,024 LPNs read
       back
   * - ``top_gc/gc_overwrite``
     - 165.7
     - passed
   * - ``top/smoke``, ``top/reset_midtraffic``, ``top/program_fail_two_planes``,
       ``top/program_fail_hot_no_spare``
     - 82 together
     - passed
   * - ``top/errors``, ``host_read_uncorrectable``, ``oldest_slot_pad``,
       ``release_fence_skew``, ``program_fail`` and its ``_hot``, ``_cold``,
       ``_cold_no_spare``, ``_spare_fails``, ``_in_flight``,
       ``_buffered_reads`` and ``_same_block`` variants, and
       ``top_gc/gc_host_overwrite_during_copy``, ``gc_flush_critical``,
       ``gc_victim_after_map_unc``, ``gc_program_fail``,
       ``gc_program_fail_no_spare``, ``gc_program_fail_last_page``,
       ``gc_erase_fail``, ``gc_erase_fail_no_spare`` and
       ``gc_erase_fail_spare_fails``
     - 264 together
     - passed

All 27 tests of the ``gtd_blk`` bench and all six of the ``csr`` bench passed.
``gtd_blk/format_bad_blocks_default`` took 158 CPU seconds. The two
``gtd_blk/format_table_full`` tests were added afterwards and passed together
with ``format_bad_blocks_small`` and ``remap_small`` on the final RTL. ``csr_regs`` now
checks the three table registers in the register sweep, and the
``test_bad_blocks`` part of it checks that base and count reach mm_blk and
that the header agrees with the entry layout. The window checks (a listing
past 32 and one during a format answered with ``pslverr``) went with the
window. ``make lint`` was run by hand on the ``blk``, ``blk_small``, ``csr``,
``fail``, ``fail_small``, ``top_small``, ``top_mid``, ``top_wide`` and ``top``
builds, and ``make elab`` on ``blk``, ``blk_small``, ``csr``, ``top_small`` and
``top_mid``, all clean. No row of ``dv/mutants.tsv`` names a file of this
change, and ``make mutants`` was not run. The other tests of the ``top`` and
``top_gc`` benches were not run on this branch.

The last change of the branch writes the spare count of a plane back on every
entry, so that the RAM enable no longer waits for the compare. The five
``gtd_blk`` format tests, ``top/bad_table_2pct``,
``top/translation_throughput_badblocks_2pct`` and ``top_gc/gc_bad_table_2pct``
were run again on it and passed with the same figures (59.0 CPU seconds for
the throughput test on a loaded machine). The other runs above are from the
RTL before that change.

Lost summaries
==============

The summary mark and the token rebuild were built on a branch of their own,
with the summary tests of ``tb_top_summary_tests.svh`` merged in. The runs
below use ``scripts/run_tests.py --build build/test -j 2`` on the last RTL of
the branch. The CPU seconds are those the script measured.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Test
     - Result
   * - ``gc`` (20 tests)
     - all passed, with the lane checker bound. ``summary_lost`` marked 3
       data victims, made 756 token reads and 756 word writes, moved 396
       slots and needed no clear (4.1 s). ``summary_lost_map`` marked 3
       victims, 2 of them map victims, with 20,460 token reads and 6,076
       slots moved and no clear (3.5 s).
   * - ``fail`` (10 tests)
     - all passed. ``program_no_spare`` now also fails the summary program
       of the last die and expects exactly one summary mark.
   * - ``gtd_blk`` (27 tests)
     - all passed, with the summary marks in the fail model
   * - ``top_gc/gc_summary_program_fail``
     - passed: superblock 12 held 44 live slots, was rebuilt from tokens,
       erased once and retired, with no slot erased while live (20.7 s)
   * - ``top_gc/gc_summary_read_uncorrectable``
     - passed: victim 15 held 104 live slots at its failed summary read, and
       none was erased while live (8.6 s)
   * - ``top_gc/gc_summary_die_no_plane``
     - passed: superblock 13 held 105 live slots, none was erased while live,
       and it was retired (12.8 s)
   * - ``top_gc/gc_fail_data_then_summary_die``
     - passed: die 0 and then die 3 of superblock 13 failed without a spare,
       the superblock was rebuilt from tokens, erased once and retired, and
       the audit found every LPN (11.6 s)
   * - ``top_gc/gc_fail_mixed_random``
     - passed (15.3 s). The seed of ``tests.txt`` no longer reaches a summary
       die without a plane. Six more seeds (101 to 106) were run by hand, and
       all passed. Seed 106 lost die 3 of one superblock and rebuilt it from
       252 token reads, 4 of them uncorrectable on the failed slots.
   * - ``top_gc/gc_program_fail``, ``_no_spare``, ``_last_page``,
       ``gc_erase_fail``, ``_no_spare``, ``_spare_fails``,
       ``gc_victim_after_map_unc``, ``gc_overwrite``,
       ``gc_host_overwrite_during_copy``
     - all passed
   * - ``top_gc/gc_read_uncorrectable``
     - failed as listed, on its check of the ``JR_UNC`` record only
   * - ``top/program_fail`` and its twelve variants, ``top/smoke``
     - all passed, ``program_fail_random`` among them

The cause of the data loss in ``gc_fail_mixed_random`` was found from the
prints of the bench. Superblock 32 failed on page 3 of die 3 and on page 5 of
die 0, both with no spare left. Die 3 then had no plane, so its summary unit
was passed over, and GC read the erased summary page of that die as the
summary and erased live slots. The test was run again on the first version of
the fix and at seeds 101 to 106 before ``gc_fail_data_then_summary_die`` was
written for that sequence.

A fault planted by hand in a copy of the RTL, which let the token engine read
only slot 0 of each plane page of a data victim, made ``gc/summary_lost`` fail
with a clear after 55 of 220 lookups and an LPN left in an erased superblock.
``make lint`` was run by hand on the ``gc``, ``gc_small``, ``blk``,
``blk_small`` and ``top_small`` builds, and ``make elab`` on ``gc_small`` and
``blk_small``, all clean. ``make mutants`` was not run. The rows of
``dv/mutants.tsv`` whose lines moved were given their new line numbers.

Register map, statistics and interrupts
=======================================

The register map gained the counters of commands and pages by kind, coalesced
misses, uncorrectable reads and map-page fills, ``SPARES_LEFT``, the snapshot
register with its copies, and interrupt bits 7 and 8 for the end of a rebuild.
Writes to read-only registers now answer ``pslverr``. The ``csr`` bench checks
them against the tables of ``interface.rst``:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Checks
   * - ``csr/csr_regs``
     - offsets against the header, reset values, access types with
       ``pslverr`` on every read-only write and 15 unmapped offsets, a sweep
       of all 1,024 word offsets (116 mapped) in which exactly the unmapped
       ones answer ``pslverr`` and 0 and their writes change no register,
       37 rounds of random events into every counter, each read and cleared,
       and a format written while mm_gc is not idle, which must set format
       busy and hold GC but reach no unit until mm_gc reports idle
   * - ``csr/csr_stats``
     - snapshot copies and levels, a write of neither bit, a clear alone,
       12 snapshots with clear under an event in 70% of the cycles adding up
       to the total, two counters copied in one cycle, wrap of a single event
       and of a 16-slot add, and the clear of a single counter
   * - ``csr/csr_irq``
     - every bit raised while masked, kept by a clear of the other bits,
       driving ``irq`` only when enabled and cleared by its own write, both
       rebuild error causes, no event while a rebuild starts or runs, and an
       event in the cycle of its own clear

The three tests above and ``csr/csr_reset`` passed, each under a second of
simulation. Three faults planted by hand in a copy of the RTL were each caught
by the test named: a clear from the snapshot register that dropped the events
of its cycle (``csr_stats``), a rebuild error bit that ignored a bad image slot
(``csr_irq``) and no ``pslverr`` on writes to the read-only registers of
mm_csr_regs (``csr_regs``). ``scripts/check_regs.py``, now the first step of
``make lint``, was checked the same way with a wrong offset, reset value and
interrupt bit and an extra register in a copy of the header. It also
compares the field masks and single-bit constants of the header with the bit
ranges and bit numbers of the register table, which found
``MM_SPARE_LIMIT_MASK`` and ``REBUILD_RESULT`` bit 4 missing from the header,
and it caught a wrong mask, a moved bit and a missing bit planted in a copy. ``make lint`` was
run by hand on the ``csr``, ``cmd``, ``fail``, ``xlt``, ``mshr``, ``top``,
``top_small``, ``top_wide`` and ``top_mid`` builds, and ``make elab`` on
``csr``, ``cmd``, ``fail``, ``fail_small``, ``xlt``, ``xlt_small``,
``top_small`` and ``top_mid``, all clean. ``top/smoke`` (4.9 CPU seconds) and
``top/mixed_random`` (67.4 CPU seconds) passed on this RTL, run from the
bench binary by hand because the build under a loaded machine ran past the
time-out of ``scripts/run_tests.py``. No other top-level test was run. The new
events are not yet compared with the bench models at the top level (see
``known_issues.rst``).

Interrupt bits and reset of the ports

Bit 5 of ``IRQ_STATUS`` now covers a failed plane without a spare only. A
retired superblock raises bit 9, a map page lost during relocation raises bit 10
instead of bit 2, and a DRAM response with SLVERR or DECERR raises bit 11. The
APB slave no longer writes a register at the first edge after reset, where
``pready`` is still low, and it prepares the response of an access phase held
across a reset in that cycle. The checks are as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test or checker
     - Checks
   * - ``csr/csr_irq``
     - each of the 12 bits raised while masked, kept by a clear of the other
       bits, driving ``irq`` only when enabled and cleared by its own write.
       Bit 11 is raised once by a read and once by a write that the slave
       model answers with SLVERR or DECERR
   * - ``csr/csr_regs``
     - the header bits and the 12-bit masks of ``IRQ_STATUS`` and
       ``IRQ_ENABLE``, a lost map page on bit 10 alone and a retired
       superblock on bit 9 alone
   * - ``csr/csr_reset``
     - after the three resets in mid-burst, four more with an APB access
       phase held across each. ``pready``, ``rready`` and ``bready`` must be
       low during reset and at the first edge after it, a held read of ``ID``
       must return the identifier at the second edge, and a held write of
       ``REBUILD.start`` must pulse the start exactly once
   * - ``mm_top_chk``
     - no valid or ready driven by the block and ``irq`` low during reset
       (``a_closed_in_reset``) and at the first edge after it
       (``a_closed_after_reset``), in every top-level test
   * - ``mm_csr_chk``
     - the same for ``pready`` and the DRAM port at the first edge after
       reset, and no wait state on any later access phase

All eight tests of the ``csr`` bench passed (1 CPU second of simulation). With
the old write and response terms of mm_csr_regs planted in a copy of the RTL,
``csr_reset`` failed on both checks: the held read returned 0 and the held
write pulsed the start twice. The 26 ``gtd_blk`` tests outside the default
geometry passed after the retirement was dropped from the interrupt count of
that bench, since mm_fail now raises its interrupt output for refused remaps
only. ``scripts/check_regs.py`` and ``make lint`` on the ``csr``, ``fail``,
``fail_small``, ``top``, ``top_small``, ``top_wide`` and ``top_mid`` builds,
and ``make elab`` on ``csr``, ``fail_small`` and ``top_small``, were run by hand
and are clean.

On the merged RTL, ``top/smoke`` (5.3 CPU seconds), ``top/reset_midtraffic``
(33.6), ``top/program_fail`` (4.3), ``top/program_fail_hot_no_spare`` (5.4),
``top/program_fail_spare_fails`` (8.6), ``top/map_read_uncorrectable`` (26.2)
and ``top/host_read_uncorrectable`` (3.5) passed with the new assertions of
``mm_top_chk``. The fail tests check bit 5 against the failed blocks left
without a spare, which now holds with the retirements on bit 9. No test of
``top_gc`` or of the other top-level benches was run, and bits 9 to 11 are not
checked at the top level.
=======
Statistics and interrupts at the top level
------------------------------------------

Two ``top_gc`` tests compare the register map with what the bench sees at the
ports of ``mm_top``. A port monitor in ``tb_top_register_tests.svh`` counts the
flash work and status ports, and the front end counts its accepted commands by
kind and the pages they name. Failures come from the fault rules of the flash
model, and the journal monitor gives the checkpoints, records and fill.

``register_statistics`` runs GC at raised watermarks with a two-way map cache
(``CACHE_LIMIT`` = 2, ``DIRTY_WAYS`` = 0), ``SPARE_LIMIT`` = 2 and a
checkpoint every four closes. Its traffic touches a window of LPNs in every map
page and mixes reads, hot and cold writes, trims, flushes and commands with a
bad opcode, a zero count or a range error. Six program fails and two erase
fails are injected at random, and so are uncorrectable host reads and one
uncorrectable map load. The first phase is read through a snapshot (bit 0)
once the drive is quiet, and then through the live counters. A snapshot with
clear follows, after which every counter must read 0. In the second phase a
snapshot with clear is taken every 3,000 cycles under traffic, and the copies
must add up to the counts of the phase. A write to a counter clears it, and
``UNC_LPN`` must name the last failed host read.

The full run sends 3,000 commands before the failed host and map reads and
1,200 in the second phase. In CI (``+event_stop``) the first traffic runs in
parts of 250 commands until every injected fault has been used and a
superblock has been retired, and the second phase in parts of 100 until eight
snapshots have been taken and GC has erased a superblock since the clear. The
1,500 commands after the failed map load are not cut. The events are printed
as ``EVENT program_fails``, ``erase_fails``, ``retired_superblocks`` (need 1
each) and ``snapshots_under_traffic`` (need 4). The CI run took 6 program
fails, 2 erase fails, 1 retirement and 20 snapshots and passed at 705,410
cycles (63 CPU s), and ``register_statistics_full`` in ``suite=long``, the
earlier CI line, passed at 1,116,595 cycles (118 CPU s).

Each statistic is compared as follows. An exact count is shown as its source.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Statistic
     - Expected
   * - ``STAT_COMMANDS``, the four command counters and the three page
       counters, ``STAT_PAGE_OPS``
     - Exact, from the front end. A command with an error status counts in
       ``STAT_COMMANDS`` only.
   * - ``STAT_MAP_HITS`` + ``STAT_MAP_MISSES``
     - At least ``STAT_PAGE_OPS``, and at most that plus one swap for each
       host data slot programmed and two lookups for each slot of every
       victim, because the swaps of mm_alloc and GC also pass the tags and the
       number of GC lookups depends on timing.
   * - ``STAT_COALESCED``
     - At most ``STAT_MAP_MISSES`` less the map loads seen at the flash port,
       because only a miss that did not coalesce starts a load.
   * - ``STAT_WRITEBACKS``
     - Exact, the map pages programmed from outside the GC buffer, less the
       copies that program a failed plane again with the same map page and
       stamp. Two write-backs can carry the same stamp, so a repeated pair
       alone does not mark a copy as programmed again.
   * - ``STAT_PROGRAMS``, ``STAT_FLASH_READS``
     - Exact, the program and read descriptors at the flash work port.
   * - ``STAT_SLOTS_HOT``, ``_COLD``, ``_GC``, ``_MAP``
     - Exact, the slot beats in the planes of each program mask. A data slot
       sourced from the GC buffer is a GC slot, and the others are cold when
       their write was cold.
   * - ``STAT_ERASES``, ``STAT_GC_VICTIMS``
     - Exact, the erase descriptors divided by the dies. Every erase is that
       of a victim, released checkpoint superblocks included.
   * - ``STAT_MAP_VICTIMS``
     - Exact, erases of superblocks whose first program since their erase
       held map pages.
   * - ``STAT_WEAR_SWAPS``
     - 0 while the erase counts of the flash model never spread beyond
       ``WEAR_THRESHOLD``, and otherwise at most the data victims.
   * - ``STAT_RELOCATED`` + ``STAT_LOST_SWAPS``
     - Exact, GC copies and moved map pages whose program status came back
       without a fail in their plane. Which swaps lose depends on timing.
   * - ``STAT_MAP_RESERVE_OPENS``
     - At most the superblocks opened by the map stream.
   * - ``STAT_PROG_FAILS``, ``STAT_ERASE_FAILS``
     - Exact, program and erase statuses with status 1 and 2.
   * - ``STAT_RETIRED``, ``STAT_REMAPS``, ``STAT_MAP_LOST``
     - Exact, from the flash model.
   * - ``STAT_CHECKPOINTS``, ``STAT_JOURNAL_RECORDS``, ``JOURNAL_FILL``
     - Exact, from the journal monitor.
   * - ``STAT_UNC_READS``
     - At least the pages the front end saw uncorrectable, and at most that
       plus the failed GC reads, whose swap to the uncorrectable value may
       lose.
   * - ``STAT_MAP_UNC_FILLS``
     - Exact, failed map loads seen by the flash model.
   * - ``SPARES_LEFT``
     - Exact, from the spares the flash model handed out per plane.

The wrap of a counter is not driven at the top level. The fastest counter,
``STAT_SLOTS_*`` at 16 a cycle, needs 268 million cycles to wrap, far beyond
the CI budget, so the wrap is left to ``csr/csr_stats``.

``register_interrupts`` raises each interrupt source with a real event while
every source is masked, and the bench flags ``irq`` if it rises while
``IRQ_ENABLE`` is 0. The events are a refused host take, an uncorrectable
host read, an uncorrectable map load, a program fail with ``SPARE_LIMIT`` = 0
(which also raises ``SPARES_OUT``, and ``RETIRED`` once GC erases the marked
superblock), an erase fail, and two rebuilds after a cut. The refused take
comes from random writes over 12 superblocks of LPNs at ``FREE_CRITICAL`` =
``SUPERBLOCKS`` - 24, run until bit 0 is set. Sequential rewrites do not reach
it, because every victim is then empty and GC erases as fast as the host
fills. Before the
first rebuild, slot 0 of the image named by the newest root gets a wrong
version in its token, and the rebuild must raise bits 7 and 8 with bit 3 of
``REBUILD_RESULT``. The second rebuild, on a fresh drive, must raise bit 7
alone. For each bit the test enables it alone and expects ``irq`` within three
cycles, enables every other bit, disables all, clears the bit with a write of 1
and checks that the other bits keep their value, and enables it again with no
effect. Finally ``READ_UNC`` is enabled before its event and ``irq`` must rise.
``JOURNAL_FULL`` is not raised. A record other than a trim or a mark waits only
when the room is down to the limit of its class, and at this geometry the
reserve of 256 records outlasts any checkpoint, so no cheap stimulus reaches
it. The bit is left to ``csr/csr_irq``. ``MAP_LOST`` and ``DRAM_ERROR`` are not
raised either. The first needs an uncorrectable read while a map superblock is
relocated, which takes ``top_gc/gc_map_read_uncorrectable`` about 90 CPU
seconds, and the DRAM model of the bench answers every access with OKAY. Both
are left to ``csr/csr_irq``.

Resets under traffic
--------------------

Three ``top_gc`` tests reset the block while the command generator keeps
running, in addition to ``top/reset_midtraffic``, which stops its traffic
first. A submit that waits for a tag or ring room while ``rst_n`` is low gives
up, as after a power cut, and the commands that arrive after the reset wait on
the command port until the new start-up enables it.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Reset
   * - ``reset_during_gc``
     - After 20 to 220 GC reads of a victim, with programs, erases and swaps
       in flight.
   * - ``reset_during_checkpoint``
     - Within 16 cycles of the arrival of an image program, while the
       checkpoint has not acknowledged its root.
   * - ``reset_during_rebuild``
     - A first reset keeps the flash and DRAM, and ``REBUILD.start`` follows
       with the generator still sending. A second reset comes up to 3,000
       cycles after ``STATUS`` shows the rebuild busy.

Each reset lasts 20 to 60 cycles. At every edge in reset and at the first edge
after it, the bench checks that ``s_cmd_tready``, ``s_fs_tready``,
``m_axi_rready``, ``m_axi_bready`` and ``s_apb_pready`` are low, and so are
``m_cpl_tvalid``, ``m_fw_tvalid``, ``m_axi_arvalid``, ``m_axi_awvalid``,
``m_axi_wvalid`` and ``irq``. This check runs for every reset in every test of
the ``top`` and ``top_gc`` benches. After the reset the command port must not be ready
before ``CTRL.enable`` is written. A read command and an APB read of ``ID`` are
driven at the first rising edge after ``rst_n`` rises, so the block sees both
in the first cycle out of reset. The flash status and AXI response ports carry
only answers to requests of the block, and the models are reset with it, so
they have no legal transfer in that cycle. Every register then reads its reset
value, the copies included, except ``FREE_COUNT``, which must not exceed
``SUPERBLOCKS`` while the pool sweep runs and must read ``SUPERBLOCKS`` - 2
once init done is set. The drive is formatted and enabled, the waiting
commands and 800 more are run, and the audit reads every touched LPN back
against the reference model. Every statistic counted since the reset is
compared as in ``register_statistics``.

The five tests pass. In one run through ``scripts/run_tests.py`` they took
107.9 (``register_statistics``), 103.3 (``register_interrupts``), 31.3
(``reset_during_gc``), 24.3 (``reset_during_checkpoint``) and 31.2
(``reset_during_rebuild``) CPU seconds. ``register_statistics`` needs
1.2 million cycles for its two phases (3,000 and 1,500 commands in the first,
1,200 in the second), and a run with a shorter first phase is listed in
``known_issues.rst``.
