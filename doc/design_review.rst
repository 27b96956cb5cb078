=============
Design review
=============

The plan was reviewed before any design work by reviewers who had no part in
it. They worked concrete cases through it (operations that meet on the same
state, full queues, errors and resets in mid-operation) and recomputed its
budgets. Each fault below was shown with its failing case, and the fix is part
of the architecture. Rows DR-01 to DR-12 come from the first review, rows R2-1
to R2-6 from a second review of the fixed plan, rows DR-13 to DR-17 from a
review of the garbage-collection, failure and checkpoint architecture, and rows
DR-18 to DR-22 from a review of the journal and checkpoint design. Rows RB-1 to
RB-6, RB-11 to RB-27, RB-35 to RB-37 and RB-40 are cases of the built rebuild
and checkpoint, found from their listed weaknesses, their tests and the
power-cut soak, each with the fix made for it. Rows
GC-1 and GC-2 are cases of the built garbage collection, rows FM-1 to FM-4
cases of a format without a reset, and row CMD-1 a case of the built command
port, found the same way.

Tests are named ``<bench>/<test>`` as in the test plan. A part that is not built
yet names the test planned for it.

.. list-table::
   :header-rows: 1
   :widths: 7 33 11 26 23

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - Read R of LPN X issues its entry read while X sits in write-buffer slot
       s1. The compare-and-swap of X enters after R but DRAM serves it first. The
       release finds no record of s1 because R has not returned, so s1 is reused
       for LPN Y, and R then returns s1 and the host gets the data of Y.
     - data corruption
     - Rule 4. A release first waits until the outstanding-lookup ring head
       passes the point at which the swap write was acknowledged, and then while
       the slot is recorded.
     - ``top/release_fence_skew``, ``xlt_mshr/dr01_swap_before_lookup``
   * - DR-02
     - A miss on map page M gets its location in map superblock S from the
       directory. Before the load reaches the die, GC moves M and S reaches zero.
       Nothing counts the pending load, so S is erased and the load fills the
       cache with an erased page.
     - data corruption
     - Rule 6. Location epochs also cover directory lookups, and S is erased
       only after every epoch up to the one in which it reached zero has
       drained.
     - ``top_gc/gc_map_superblock_load_race`` (GC empties the map superblock
       while the load is queued), with a one-slot map cache, and
       ``top_gc/erase_fence_parked_miss``. Both pass.
   * - DR-03
     - A host miss queues its map load as host work. At the critical watermark
       the scheduler gives all dies to GC, a GC lookup joins the same miss,
       the page is never read, and the victim never reaches zero.
     - hang
     - Only program and erase slots are throttled. Reads of all kinds, map
       loads and map-stream programs are not.
     - ``top_gc/gc_critical_watermark_misses`` (map misses and erases while
       ``FREE_COUNT`` reads at the critical watermark; the measured window runs
       in batches until a poll sees the pool there),
       ``sched/throttle_levels_default``, ``sched/throttle_levels_small``
   * - DR-04
     - Page M is written back as image A, a host write re-dirties it, and a
       threshold or checkpoint starts a second write-back with image B. B
       finishes first, so the directory ends on the older A and the write is
       lost after eviction.
     - data corruption
     - At most one write-back per page is in flight. A WRITING way is not chosen
       again, and a checkpoint waits for it and reissues if the page is dirty.
     - ``xlt_mshr/dr04_update_during_writeback``, ``top/writeback_redirty``
   * - DR-05
     - Per-superblock read counters and per-slot pins were updated on each
       lookup and completion. That is about four read-modify-writes per
       translation on one-port RAMs, which caps translation at 0.25 to 0.5 per
       cycle.
     - target missed
     - Lookups do not pin. A ring of outstanding lookups in flops fences fills
       (rule 3), and location epochs in flops fence erases (rule 6). Pins remain
       for updates and replays, in the tag rows.
     - ``top/translation_throughput``, ``xlt_mshr/hit_rate``
   * - DR-06
     - At the critical watermark, the relocations of one data victim dirty random
       map pages. With a small map cache they write up to four times the valid
       count of the victim into the map stream, which exhausts its superblock,
       its reserve and the pool. Write-backs stop and GC parks forever.
     - hang
     - The map stream reclaims its own space. Map superblocks are GC victims
       relocated without map loads, and the reserve rules with a critical
       watermark of at least six apply.
     - ``top_gc/reserve_full_drive_overwrite`` in ``make proof``. It passed on
       this RTL in 2,963,589 cycles with 601 victims, 136 of them map
       victims, and the pool as low as one superblock.
   * - DR-07
     - A GC read of slot P (LPN X) is uncorrectable. X keeps pointing at P, so
       the victim keeps one valid slot, is chosen again each time and is not
       erased, and the pool drains.
     - hang
     - The entry is swapped to the reserved uncorrectable value, which
       invalidates P and is journaled. Reads of X complete uncorrectable until X
       is written or trimmed.
     - Built in mm_gc with the ``JR_UNC`` record, the ``UNC_LPN`` update and
       the interrupt. Covered by ``gc/read_uncorrectable``.
       ``top_gc/gc_read_uncorrectable`` passes all but its check of the
       ``JR_UNC`` record, because ``mm_top`` does not write the GC records in
       this landing.
   * - DR-08
     - Superblock H is open at checkpoint C1, and X is then programmed into H
       and released before a power cut. Rebuild scanned only superblocks opened
       after C1, so X read back its older data. In a second case GC moved X after
       C1 with its old version, the old superblock was reused, and the rule
       "newer version wins" left X pointing at another LPN.
     - data corruption
     - Rebuild scans every superblock open at the checkpoint or opened after it
       and applies tokens by the token rule (as revised in R2-1).
     - not built yet, planned tests: ``top/power_cut_random`` (cuts at random
       cycles, rebuild, full read-back), ``top/power_cut_open_superblock`` and
       ``top/power_cut_gc_reused_superblock`` (the two cases, cut directed)
   * - DR-09
     - The checkpoint images went into the map stream, where nothing accounted
       for them. GC of that superblock would either erase the live checkpoint
       or leave the superblock short of zero for good.
     - data corruption
     - Images go to checkpoint superblocks outside the streams, which are not GC
       victims while they hold the live image or the one before it (as revised
       in R2-2).
     - built. ``top_gc/image_gc_pressure`` and ``image_check_gc_pressure``
       run GC under pressure and check that no checkpoint superblock is read
       as a victim, and ``image_rollover`` that the old one is erased
       (map-superblock GC across several checkpoints, then a cut and read-back)
   * - DR-10
     - The plan gave 1,875 x 2^20 logical pages, which is 9.2% over-provisioning
       and more pages than its 458,752 map pages cover, so a valid-looking LPN
       indexed past the end of the directory.
     - data corruption
     - 1,875,000,000 logical pages (14.5% over-provisioning) and 457,764 map
       pages.
     - ``top_default/range_default_geometry``
   * - DR-11
     - Bad-block remapping read the DRAM block table for each flash operation.
       In the throughput test each hit is a flash read, so each translation took
       two AXI reads, which caps it at 0.5 per cycle.
     - target missed
     - An on-chip remapped-block bitmap, read for the planes that the
       operation addresses. Only an operation on a remapped block costs a
       block-table read.
     - ``top/translation_throughput_badblocks``
   * - DR-12
     - Read descriptors took several beats of the flash-work stream, and a zero
       or write-buffer page needed a page descriptor plus a command completion.
       Either caps a one-page read at 0.5 per cycle. The flash timing of the
       measurement was also left open.
     - target missed
     - Read and erase descriptors take one beat, and a command completion can
       carry the action of its last page. The throughput test uses a flash fast
       mode and a backpressure profile fixed in the test plan before any
       measurement.
     - ``top/translation_throughput``
   * - R2-1
     - LPN X has version 5 in superblock H, which stays open across a
       checkpoint, and version 9 in superblock K, which closed before it. The map
       points into K, outside the scanned set, so H's token was applied and X
       read back version 5. Trims had the same hole. A trimmed entry is unmapped
       in the checkpointed map, its trim record was dropped, and an older token
       in a still-open superblock was applied again.
     - data corruption
     - A token is applied to an unmapped entry only when no newer trim record
       exists, and to a mapped entry only when the token of the slot it points
       to, read wherever that slot is, has another LPN or a lower version. Trim
       records stay in the journal until no older slot of their LPN can be
       scanned.
     - not built yet, planned tests: ``top/power_cut_stale_token`` (the case
       above, cut directed) and ``top/power_cut_trim_record`` (trim, checkpoint,
       cut, and the trimmed LPN reads zeros)
   * - R2-2
     - Each flush erased the older of two checkpoint superblocks and wrote a full
       image of about 18 MiB. A host that flushes 100 times a second erases each
       of them 50 times a second, so they reach a few thousand cycles within
       about a minute.
     - data loss by wear-out
     - A flush writes nothing of its own. It completes once the journal records
       of the commands before it are acknowledged, so it programs no map page
       and no image and erases nothing. Full images are written only by
       checkpoints that the journal fill, superblock closes or trims at the
       reserve start, into checkpoint superblocks taken from the wear-leveled
       pool and returned once a newer image is complete.
     - Not built in this landing, where mm_top completes a flush at once.
       ``top_gc/checkpoint_flush_storm`` (a flush storm with no checkpoint, no
       map-page program and no erase at the flash port) covers it. The erase
       counts of checkpoint superblocks are left for the images.
   * - R2-3
     - Superblock H opens after checkpoint C starts and closes before C writes
       its root. Writes in H dirtied map pages after the write-back pass of C.
       The root listed only superblocks open when it was written, so rebuild did
       not scan H and those writes read back old data.
     - data corruption
     - The root lists every superblock open when the checkpoint started or
       opened since, and journal replay starts at the start record of that
       checkpoint.
     - Partly built. The root of mm_ckpt lists every superblock open at the
       start or opened since, checked in every ``ckpt`` test and, against the
       opens the flash port shows, by ``top_gc/checkpoint_root_open_superblocks``,
       which waits for the producers at the top level. Replay is not built.
       Planned test: ``top/power_cut_during_checkpoint`` (a superblock opens
       and closes while a checkpoint runs, then a cut and full read-back)
   * - R2-4
     - A read misses and is parked on a full set, still counted in the epoch it
       took at first issue. GC empties a map superblock, whose erase waits for
       that epoch. The map stream needs that erase to refill its reserve, the
       parked read needs a write-back, and the write-back needs map-stream space.
     - hang
     - A request leaves its epoch when it misses or is parked. Its replay is
       tagged with the current epoch when it hits and issues its entry read, and
       a map load is tagged when its directory lookup is issued.
     - ``top_gc/erase_fence_parked_miss``, ``xlt_mshr/epoch_replay``
   * - R2-5
     - A map page read is uncorrectable. The plan freed the miss entry and left
       the page unloaded, so each access to its 4,096 LPNs failed again, writes
       to them could not be applied, and GC could not prove the slots they point
       to invalid, so victims holding them never reached zero.
     - hang
     - The slot is filled with the uncorrectable value in all entries and
       installed dirty, the event is journaled and raised as an interrupt,
       waiters complete uncorrectable, and later writes and trims work. GC may
       clear the remaining valid count of a fully checked victim.
     - ``xlt_mshr/map_unc``, ``top/map_read_uncorrectable``,
       ``top_gc/gc_victim_after_map_unc``
       and ``gc/stale_count`` for the GC part. The journal part comes with the
       third release.
   * - R2-6
     - X is written into ring slot s, then trimmed, and both complete. Power is
       cut before s is programmed. After rebuild the front end replays s, and X
       holds the data the host trimmed.
     - data corruption
     - The front end keeps each completed trim in power-protected memory, in
       order with the ring slots, until all earlier ring slots are freed, and
       replays trims and writes together in that order.
     - not built yet, planned test: ``top/power_cut_trim_after_buffered_write``
       (the case above, and X reads zeros after replay)
   * - DR-13
     - A checkpoint records map page M at L in map superblock S. After the root,
       M is written back elsewhere, S is relocated, erased and reused, and the
       power is cut. Rebuild takes M at L from the checkpoint, and a miss then
       loads an erased page or host data as map entries.
     - data corruption
     - Rebuild applies the map-page tokens of the scanned superblocks to the
       directory before any data token, highest stamp first, and every loaded
       map page is checked for its token kind and map page number.
     - not built yet (third release), planned test:
       ``top/power_cut_map_writeback_gc`` (a cut after a write-back and GC of
       the map superblock that held the old copy, then full read-back)
   * - DR-14
     - During a checkpoint, X in closed superblock K is overwritten after the
       copy of its map page was written back. The block-table delta has K at 9
       while the directory names the copy with X still in K. After a cut the
       rebuild decrements K again to 8 with 9 live slots, and K is later erased
       with a live slot.
     - data corruption
     - Rebuild recomputes every valid count from the rebuilt map by reading all
       map pages once. Checkpointed counts are not used.
     - not built yet (third release), planned test:
       ``top/power_cut_checkpoint_overwrite`` (a cut during a checkpoint under
       overwrite traffic, then GC of every superblock and full read-back)
   * - DR-15
     - GC half-fills its superblock and idles while the host sends many trims.
       Each trim record had to stay until that superblock closed, so the journal
       filled and the open, close and erase records of GC and the streams could
       no longer be written.
     - hang
     - A map page copy carries the version counter when its write-back starts,
       and an unmapped entry takes a token only if the token is newer than that
       stamp. A trim record can then be dropped once a checkpoint that started
       after it has completed, and room is reserved for superblock records.
     - Partly built. The journal reserve of mm_ckpt and the checkpoint that a
       trim held at the reserve starts are covered by ``ckpt/trim_storm``. The
       map-copy stamp is not built, and the trim records do not come from
       mm_cmd yet. ``top_gc/journal_trim_storm`` (trims fill the smallest
       legal journal while GC relocates, under a cycle watchdog) waits for
       them.
   * - DR-16
     - Superblock H closes while some of its programs are still queued, so
       entries of its slots still hold write-buffer values. GC takes H, counts
       those slots invalid, and clears its count after its own swaps. The late
       swaps into H succeed and H is erased with live data.
     - data corruption
     - mm_alloc closes a superblock only after every swap into it has returned
       (for map pages, after the directory update), so no superblock can be a
       victim with a swap outstanding. A count clear is applied behind every
       valid-count change queued before it.
     - ``top_gc/gc_closed_superblock_programs_queued``,
       ``alloc/close_after_swaps``, ``gtd_blk/gc_small`` (clear behind queued
       decrements)
   * - DR-17
     - The map stream opens its reserve and GC relocates map superblock S. The
       read of live map page M, not resident, is uncorrectable. With the
       directory left at L, S never reaches zero and write-backs wait for good.
       With the uncorrectable value in the directory, a miss read flash at that
       value and installed a summary page as map entries.
     - hang or data corruption
     - The page is lost. The directory entry is swapped from L to the
       lost-page marker 0x7FFF_FFFE, which decrements S by four, and the loss
       is journaled as ``JR_MAP_LOST``, counted and raised. A miss that finds
       the marker reads no flash and fills the page like an uncorrectable map
       page. A copy in the map cache is not used, and its write-back replaces
       the marker if it is dirty.
     - The mm_gc and mm_gtd part is built and covered by
       ``gc/map_read_uncorrectable``, ``gc/map_lost``,
       ``gtd_blk/relocate_small``, ``gtd_blk/relocate_default`` and
       ``gtd_blk/random_gc_small``. mm_mshr fills a miss that finds the marker
       as uncorrectable without a flash read. The top-level test
       ``top_gc/gc_map_read_uncorrectable`` (an injected uncorrectable read
       during map-superblock relocation with the page not resident) fails and
       is listed in ``known_issues.rst``.
   * - DR-18
     - At the old reset values (a 64 KiB journal of 4,096 records and
       ``JOURNAL_HIGH`` of 3,072) random writes leave tens of thousands of map
       pages dirty. A full checkpoint starts with about 1,000 slots free and
       needs one directory record per dirty page, so its write-back stops
       when the journal is full. No root is written and every producer waits.
       ``DIRTY_WAYS`` does not cap the dirty pages, because hits keep dirtying
       ways while write-backs are held.
     - hang
     - The reserve is W + 256 records, W being every way within
       ``CACHE_LIMIT``, and directory records never wait at it. (It is now
       W + 512, with the rebuild room of RB-19.)
       ``JOURNAL_SIZE`` resets to 2 MiB, and the journal registers read back
       values clamped so that the journal always holds the reserve.
     - ``top_gc/checkpoint_full_cache_small_journal`` (every way dirty, the
       smallest journal the clamp allows, under a cycle watchdog) and
       ``top_gc/journal_register_clamps``. Both pass.
   * - DR-19
     - A trim at the reserve starts a checkpoint while map page M is WRITING
       from a threshold write-back. Its directory record is classed with the
       evictions and waits at the reserve, and mm_gtd answers in order, so the
       checkpoint's own updates queue behind it. The relocation records of a
       map victim, or a data mark ahead of an erase record in mm_gc's single
       record register, stall the same way.
     - hang
     - Directory and lost-page records never wait at the reserve. While only
       the reserve is left, mm_mshr starts only write-backs owed to the
       checkpoint. A relocation swap of a map page writes no record, and mm_gc
       has one record register per class.
     - ``top_gc/checkpoint_reserve_trim_storm`` (a trim storm and a
       map-superblock relocation during a checkpoint at the reserve, under a
       cycle watchdog). See ``known_issues.rst`` for its state.
   * - DR-20
     - After a checkpoint, GC moves X from slot P in superblock V to Q,
       keeping its version, and V is erased. A flush completes and the power
       is cut. The map page on flash still names P, P reads erased, and the
       token rule keeps an entry whose slot it could not read, so X reads an
       erased slot and, once V is reused, another LPN's data.
     - data corruption
     - An entry whose slot reads erased, or lies in a superblock that the
       replay saw erased after the start record, counts as pointing to another
       LPN, so the token at Q is applied.
     - not built yet (third release), planned test:
       ``top_gc/power_cut_relocated_victim_erased`` (a cut after a relocation
       and the erase of its victim, before the next checkpoint, then full
       read-back)
   * - DR-21
     - Block B serves from spare s1. After a checkpoint starts, its superblock
       is erased and reopened and page 100 of B fails, so the entry becomes
       (s1, s2, 100) while the remap record held only s2 and 100. The image
       already holds (s1, s2, 100). Replaying the erase and the remap over it
       gives (s2, s2, 100), and pages 0 to 99, programmed on s1, are read
       from s2.
     - data corruption
     - ``JR_REMAP`` carries the whole resulting entry and ``JR_SB_ERASE`` the
       erase count after the erase. The replay writes values and derives
       nothing from the entry it finds.
     - ``rebuild_apply/remap_over_image`` (the case above replayed over an
       image that holds it) and ``rebuild_apply/replay_twice`` pass. The
       top-level rebuild is not built yet (third release), planned test:
       ``top_gc/power_cut_remap_on_spare`` (a program fail on a block already
       on a spare, a cut, rebuild and read-back)
   * - DR-22
     - After a rebuild the version counter starts again at 1. X maps to P with
       token (X, 900,000). The host writes X at version 5 into a new
       superblock, and the power is cut before the next checkpoint. The second
       rebuild keeps P, because 900,000 is not lower than 5, so X reads its
       data from before the first cut. The low stamps of later map-page copies
       also defeat DR-13 and DR-15.
     - data corruption
     - ``JR_CKPT_START`` carries the version counter, and the rebuild sets the
       counter above every version, token and stamp it saw before the command
       port opens.
     - The journal monitor of the top-level bench checks that every start
       record carries a version above that of every earlier trim or mark in
       the journal, in each journal test. The rebuild part is
       not built yet, planned test: ``top_gc/power_cut_twice`` (two cuts in a
       row with writes between them, then full read-back)
   * - RB-1
     - The map stream numbered its copies with a sequence that starts again
       at 0 after a reset. A map page written back many times, cut, rebuilt
       and written back once more then has an older copy with the higher
       stamp, and the map-page step of the next rebuild takes the older copy.
       The token rule also compared data versions with these stamps.
     - data corruption
     - A write-back carries the last version stamped by mm_xlt when it
       starts, and the counter survives a cut (DR-22).
     - ``top_gc/rebuild_map_stamp_after_reset`` (both cuts without a root,
       so the second rebuild scans the copies from before the first cut) and
       ``top_gc/rebuild_clean_stop``
   * - RB-2
     - A map page is written back during the token swaps of a rebuild with a
       counter stamp above every scanned token, and the power fails before
       the rebuild ends. The next rebuild replays the directory record of
       that copy and keeps every token the swaps had not yet applied out of
       the entries it holds unmapped.
     - data corruption
     - The swaps judge a page against the copy that the replay names, so a
       newer copy holds back no token (RB-13).
     - ``top_gc/rebuild_cut_during_swaps`` (one map-cache way during the
       rebuild, a cut after 3 write-backs of the token swaps, then a full
       rebuild and read-back)
   * - RB-3
     - Token, map-page and recount reads of the rebuild looked up the
       physical block in the remap bitmap of mm_blk, which is empty until the
       load, so a slot of a block remapped since the format was read from the
       original block.
     - data corruption
     - From the end of the replay until the load, every block lookup reads
       the rebuilt block table in DRAM.
     - ``top_gc/power_cut_dr21_remap_on_spare``, and the lookups of the fail
       tests of ``dv/fail``, half of which read the table
   * - RB-4
     - A map page whose load read uncorrectable is journaled with a map-page
       mark. The trim step of a rebuild skipped that mark, so a later load of
       the same copy without an error brought back entries the drive had
       reported lost.
     - data corruption
     - The mark carries the last version stamped, and the trim step applies
       it to every LPN of the page whose slot holds no later write.
     - ``rebuild_swap/trims_and_marks`` and ``rebuild_swap/rule_cases``
       (map-page marks mixed into the trim list)
   * - RB-5
     - The trim step let a kept trim win over an entry whose scanned slot had
       a token that could not be read, without the version of the write in
       that slot. A write made after the trim, whose slot then reads
       uncorrectable, was replaced by the trim and read as zeros.
     - data corruption
     - A scanned slot whose token cannot be read keeps the entry, so the LPN
       reads uncorrectable. A slot outside the scan cannot hold such a write
       (RB-15).
     - ``rebuild_swap/trims_and_marks``, ``rebuild_swap/rule_cases``
   * - RB-6
     - With counter stamps, a write-back W1 holds the write-buffer index of a
       write X, the program of X completes, and its swap dirties the page
       again without a version, so the next write-back W2 carries the same
       stamp. A tie rule that let a scanned copy win took W1 after a cut, and
       the token of X was not newer than the stamp, so the entry kept the
       index of a write-buffer slot that had been freed.
     - data corruption
     - The copy the directory names wins a tie, and an entry that holds a
       write-buffer index lets every token of its LPN in.
     - ``top_gc/rebuild_clean_stop``, ``rebuild_seq`` (the model of the
       map-page step) and ``rebuild_swap`` (write-buffer start entries)
   * - RB-11
     - GC relocates the live slots of a data victim after the latest start
       record and starts its erase, and the power is cut before every block
       has answered. ``JR_SB_ERASE`` was written only after the erase, so the
       replay held nothing of it. The stale map-page copies still named the
       victim's slots, which read uncorrectable, and the token rule kept such
       an entry, so the relocated copy of the same version was never applied.
       GC later took the victim again, read its tokens as dead and erased it
       under the map.
     - data corruption
     - GC journals ``JR_SB_ERASE_START`` and waits for its acknowledge before
       the first erase descriptor. The rebuild takes every slot of a data
       superblock whose last replayed record is that start as a slot of
       another LPN, and loads the superblock as closed, so GC erases it again
       once the swaps have moved its entries.
     - ``top_gc/power_cut_victim_erase``,
       ``top_gc/power_cut_dr14_checkpoint_overwrite``,
       ``top_gc/journal_write_ahead`` (every erase descriptor after its
       acknowledged start record), ``gc`` (the erase-start model of the
       harness), ``rebuild_swap/rule_cases``, ``rebuild_apply``,
       ``gtd_blk/load_small``
   * - RB-12
     - The probe read page 0 of every block of each superblock that neither
       the replay nor the scan names, also when its entries held the retired
       bit. A block whose erase or program had failed with no spare left was
       read again, which the flash interface does not allow.
     - bad-block read
     - The probe reads the block-table lines of a superblock first and passes
       over it when any entry holds the retired bit. The load takes such a
       superblock as retired or closed from its entries alone.
     - ``top_gc/register_interrupts`` (an erase fail and a program fail with
       ``SPARE_LIMIT`` = 0 before a rebuild)
   * - RB-13
     - Write-backs of a rebuild take no journal slot. After a cut in the token
       swaps, every copy of a page that the rebuild wrote carried the stamp
       of its fill, so the map-page step of the next rebuild kept whichever it
       met first, and the directory named an older copy than the newest. After
       a cut in the trim step, the copies carried the counter, and the next
       rebuild dropped every trim of the page as older than the copy,
       although the trims applied after the write-back were not in it.
     - data corruption
     - During a rebuild each write-back takes a version of its own, so the
       newest copy wins on stamp. The swaps judge every page against the copy
       that the replay names, taken into the directory copy before the
       map-page step, so the tokens and trims that a newer copy lacks are
       applied again.
     - ``top_gc/rebuild_cut_during_swaps``,
       ``top_gc/rebuild_cut_during_trims``
   * - RB-14
     - ``JR_MAP_LOST`` carried no version and did not reach the trim list, so
       the swaps took stamp 0 for a lost page and let every scanned token of
       it in. An LPN of a page lost to a relocation read then read a write
       from before the loss instead of uncorrectable.
     - data corruption
     - ``JR_MAP_LOST`` carries the last version stamped and goes into the
       trim list, where it is applied as a mark of its page. A lost page
       takes the stamp of the start record.
     - ``top_gc/rebuild_lost_page_old_writes``, ``rebuild_swap/lost_pages``,
       ``rebuild_apply`` and ``rebuild_seq`` (lost records in the replay)
   * - RB-15
     - An entry names a slot outside the scan whose token reads
       uncorrectable. A kept trim newer than the stamp was dropped and a
       scanned write newer than the stamp was judged against the unreadable
       slot and kept out, so the LPN read uncorrectable instead of zeros or
       its last write.
     - data loss
     - A superblock outside the scan closed before the start record, so the
       copy that the replay names holds its writes and its stamp is at or
       above their versions. A trim or token above the stamp wins over such a
       slot without a read.
     - ``top_gc/rebuild_trims_outside_scan``,
       ``top_gc/rebuild_trim_unreadable_slot``,
       ``rebuild_swap/trims_and_marks``, ``rebuild_swap/rule_cases``
   * - CMD-1
     - A command with a bad opcode and tag T waits at a held completion port.
       A read, a trim and a flush with tag T are accepted meanwhile. Only
       commands that passed every check set the busy bit of their tag, so
       the read runs as if T were free. A write or trim sent first would
       change the map, although it must be refused.
     - data corruption
     - Every command holds its tag until its command done is accepted. A
       refused command holds it in a ring of refused tags, beside the busy
       bits, and its completion frees only its own entry there, so it never
       frees the tag of a command it met.
     - ``top/tag_refused_held``, ``cmd/cmd_tag_held``, and the refused-ring
       assertions of ``mm_cmd_chk``
   * - RB-19
     - The power is cut in a checkpoint that has used most of its reserve.
       Its records and those before it stay in the journal until the first
       root after ``CTRL.enable``. The swaps of the rebuild open map
       superblocks with records above the last 16 slots, and the first
       checkpoint after the rebuild must write back every page the swaps
       left dirty, so either can find the journal full and wait for good.
     - hang
     - R grows by a rebuild room of 256 records that only a rebuild and the
       first checkpoint after it may use. The rebuild ends with a write-back
       of every dirty map page, which takes no slot, and the command port
       and GC victims are held after ``CTRL.enable`` until that checkpoint
       has done its write-back step, so it owes no write-back (see "Rebuild
       room" in ``architecture.rst``).
     - ``a_recover_record_room`` of ``mm_top_chk`` in every rebuild,
       ``top_gc/rebuild_journal_edge`` (does not reach the case, see
       ``known_issues.rst``), ``ckpt/head_takeup``, the write-back request
       check of ``dv/rebuild_seq``
   * - RB-20
     - An image program fails on page 0 of a die, and a later image of the
       same checkpoint superblock lies on page 1 of that die, on the spare.
       After a cut the rebuild reads the image before any block table exists,
       with the remap bitmap of mm_blk empty, so it reads the original block.
       The remap lies only in the block-table part of the images, which can
       be on the same spare, and in a ``JR_REMAP`` before the start record.
     - data loss
     - Root part 0 names the physical block of each own-table slot, the image
       slots that hold the entries of the image's own superblock. The
       rebuild writes those blocks into their entries, reads the own-table
       slots first, and looks up every other image read in the entries they
       bring, with every lookup of the image load reading the block table in
       DRAM. The root costs no extra record.
     - ``top_gc/rebuild_image_on_spare``,
       ``top_gc/rebuild_image_spare_same_checkpoint``,
       ``top_gc/rebuild_image_spare_before_root``, ``rebuild_seq/image_load``
       and the root check of the image monitor in every top-level test
   * - RB-21
     - A released checkpoint superblock fails its erase on one block, which
       keeps its old pages, and the superblock is later used for images
       again. The first image of each use starts at unit 0 with the same
       tokens, so a rebuild that reads the original block takes a slot of
       the old image as current.
     - data corruption
     - The token version of an image slot holds the checkpoint number above
       the slot index, and the rebuild checks it against the start record of
       the root. mm_alloc keeps one number for all image programs in flight,
       which ``mm_ckpt_chk`` asserts.
     - ``rebuild_seq/image_stale``. No top-level test reuses a checkpoint
       superblock after an erase fail (see ``known_issues.rst``).
   * - RB-22
     - An image of two or more units is issued while its first units already
       answer. A unit that fails before the last one is issued is counted as
       answered, and its fail is dropped, because the image noted fails only
       once every unit was issued. The root then names an image with a failed
       unit, and a rebuild loses that slot.
     - data loss
     - ``mm_ckpt_image`` notes a failed answer in any state of the image,
       and clears the note only at a new image or a restart.
     - ``ckpt/image_program_fail``, whose root check failed at its CI seed
       before the fix
   * - RB-23
     - A damaged ``JR_DIR_DELTA`` in the replay names a superblock past the
       drive. The map-page step looked that superblock up in the scan index
       by the low bits of its number, found a scanned superblock, and kept
       the entry when the token at that slot was a newer copy of the page.
     - data loss
     - A named copy past the last superblock loses to the scanned copy at
       once.
     - ``rebuild_seq/random_small``, which failed on journal 9 before the fix
   * - RB-24
     - GC, the map stream and a checkpoint draw the pool below
       ``FREE_CRITICAL``, as the reserve rules let them, until it is empty,
       and the power is cut there. The load of the rebuild refills the GC
       reserve from what is free, and the first write-back of the swaps finds
       the map reserve and the pool empty. GC runs only after
       ``CTRL.enable``, so the take waits for good.
     - hang
     - The lowest ``REBUILD_FLOOR`` superblocks of the pool, the bound of the
       swaps and one for each reserve, are held for the map stream of a
       rebuild. Nothing else takes them while the floor is held, and
       ``FREE_COUNT`` and the watermarks count the pool above them (see
       "Room for the swaps" in ``architecture.rst``).
     - The floor assertions of ``mm_blk_pool_chk`` in every top-level test,
       ``top_gc/rebuild_floor_lowest_pool`` (does not reach the case, see
       ``known_issues.rst``)
   * - RB-25
     - After the latest root, GC relocates the live slots of data superblock
       V and erases it, and V is opened again for host writes. The cut stops
       a program on a page of V that held relocated slots. The map-page
       copies that the replay names still point there, the slot reads
       uncorrectable and the swaps kept such an entry, because V was open in
       the replay and not erased. The relocated copy and every newer write of
       the LPN stayed out, and a read of the LPN read the cut slot.
     - data loss
     - The applier marks every superblock with a replayed ``JR_SB_ERASE``,
       and a later open keeps the mark. The swaps take an unreadable slot of
       a marked superblock that is open or closed as a slot of another LPN
       and judge a readable one by its token.
     - ``top_gc/power_cut_reused_victim``, ``rebuild_swap/rule_cases``,
       ``rebuild_apply`` (the mark against its model), ``rebuild_seq``
   * - RB-26
     - After the latest root, the writes of the LPNs of a few map pages move
       them out of data superblock V, GC erases V and a host stream opens it
       again, with no write-back of those pages. The map-page copies of the
       root still name the old slots in V, and the recount counted them into
       the new fill. The token swaps added the slots of the new fill before
       the newer tokens moved the stale entries out, so the count of V reached
       335 of its 256 slots during the rebuild, and a block named by more than
       2,047 entries would have wrapped its 11-bit counter for good.
     - count corruption
     - The recount leaves out an entry whose slot lies in a superblock erased
       in the replay, or in a reused one and holds no token of the LPN, which
       it reads from the token table. A swap over such an entry carries
       ``uncounted`` in ``xlt_req_t``, and mm_xlt sends no decrement for the
       old slot. The feed drops tokens of erased superblocks, whose swaps no
       later swap would take back.
     - ``top_gc/rebuild_count_reused``, ``rebuild_count/reused_superblocks``,
       ``rebuild_count/reused_backpressure``, the count ledger of every
       ``rebuild_swap`` test, ``xlt_mshr/gc_cas_uncounted``
   * - RB-27
     - An LPN is written into the new fill of a superblock that GC erased
       after the latest root and a stream opened again. The superblock is
       closed, the map page of the LPN is written back, and the slot then
       reads uncorrectable. The swaps took the unreadable slot as a slot of
       another LPN, as for a program that the cut stopped, so an older write
       of the LPN in the scan won and the LPN read that old value.
     - data corruption
     - An unreadable slot of a reused superblock counts as a slot of another
       LPN only while the replay leaves the superblock open. After its close
       record every program of the fill had finished, and the slot is judged
       as any unreadable slot, so the LPN reads uncorrectable unless a token
       is newer than the chosen copy.
     - ``top_gc/rebuild_reused_unreadable_finished``,
       ``rebuild_swap/rule_cases`` (superblock 12),
       ``rebuild_count/reused_superblocks``, ``rebuild_seq``
   * - RB-35
     - A host program fails and its block serves from a spare from the switch
       page on. A root follows whose start record lies after the
       ``JR_REMAP``, and the block-table slot of its image turns unreadable.
       The rebuild wrote the format value into every entry of the slot, so the
       block was read from its own block, where the pages above the switch
       page are erased or, after an erase fail, hold old data with a good
       ECC. Spares named only by the slot could be given out again.
     - data corruption
     - Every image holds the block table twice, the second copy a whole
       number of superblock pages after the first, and the rebuild reads a
       block-table slot that reads bad again from its copy.
     - ``top_gc/rebuild_image_loss_remapped``, which failed on the RTL before
       the fix, ``rebuild_seq/image_bad``, ``rebuild_seq/image_stale`` and
       the image check of the image monitor in every top-level test
   * - RB-36
     - An image lies on a spare of its checkpoint superblock, and its
       own-table slot turns unreadable. The fill wrote the format value into
       the entries of the image's own superblock, so every other image slot
       on the spare was read from its original block and lost too.
     - data loss
     - The copy of an own-table slot lies on the same die and plane, so in the
       block that root part 0 names. Once every own-table read has answered,
       the hint is written again where its entry lies in a bad own-table
       slot, and the copy is read before any other slot.
     - ``top_gc/rebuild_image_loss_own_table``, which failed on the RTL before
       the fix, and the hint check of ``rebuild_seq`` at every own-table
       copy read
   * - RB-37
     - Both copies of a block-table slot are unreadable. Nothing else in the
       drive holds the entries before the start record, so any fill can name
       a wrong block for a remapped one.
     - data corruption
     - The slot is filled as before, and bit 5 of ``REBUILD_RESULT`` tells
       software that the map must not be used and that the drive must be
       formatted.
     - ``rebuild_seq/image_bad`` (three slots lost in both copies, each
       ending with bits 3 and 5)
   * - RB-40
     - Program fails wait in mm_fail for their journal round trips while an
       erase fail of the same plane arrives. mm_fail started every erase fail
       ahead of the program fails queued before it, so the erase took the
       spare that the order of the flash statuses gives to the program fail.
       The journal names every spare, so no data was lost, but the block
       departed from its specification and the flash model flagged the
       program on the unexpected spare.
     - spec departure
     - mm_fail starts the fails in their order of arrival, a program fail
       first when both arrive in one cycle (see "Spares" in
       ``architecture.rst``).
     - ``fail/order``, which failed before the fix, and
       ``top_gc/rebuild_journal_near_full``, which stopped before its cut

Cases from the rebuild tests
============================

The directed rebuild tests below start a rebuild from a state in which one of
its steps can wait for good. Each case failed at the rebuild watchdog of its
test before the fix given here, except RB-4, whose test stopped first at a
check of the flash model.

.. list-table::
   :header-rows: 1
   :widths: 7 33 11 26 23

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RB-16
     - The pool is at ``FREE_LOW`` at the cut, and the 2,500 writes after the
       last root rotate over seven map pages. The rebuild runs with one
       map-cache way, and the swaps take the tokens in PPA order, so nearly
       every group of swaps in flight misses a page that the group before it
       dirtied. The write-backs use up the pool before the swaps end, and GC
       runs only after ``CTRL.enable``, so the next map-stream take waits for
       good. With a larger pool the opens and closes of the map superblocks
       would use up the journal room above the last 16 slots in the same way.
     - hang
     - The swaps run in passes over aligned windows of map pages, one page for
       each set of the map cache in use, and a pass starts once every swap of
       the pass before has finished. A map page is then written back at most
       once for the tokens and once for the trims, which bounds the map
       superblocks and records of the swaps (see "Room for the swaps" in
       ``architecture.rst``).
     - ``top_gc/rebuild_swaps_few_free``, ``rebuild_swap/one_page_passes``,
       ``rebuild_swap/two_page_passes``, and the write-back count of
       ``mm_top_chk`` in every rebuild
   * - RB-7
     - The power is cut while a checkpoint started at the journal reserve
       writes back. The rebuild finds the room at or below the reserve, and
       no checkpoint can run before ``CTRL.enable``. A ``JR_UNC`` of an
       uncorrectable map fill in the recount waits at the reserve, and the
       write-backs of the swaps use up the room above the last 16 slots, so
       the rebuild never finishes.
     - hang
     - While ``rebuild_busy`` is high, mm_ckpt acknowledges the
       ``JR_DIR_DELTA`` of a write-back without a slot, gives the ``JR_UNC``
       of a map fill a slot above the last 16 instead of holding it at the
       reserve (RB-18), and does not raise its reserve toward mm_mshr. The
       next rebuild finds the copies by the scan of the map superblocks
       opened after the head.
     - ``top_gc/rebuild_journal_at_reserve``,
       ``top_gc/rebuild_journal_at_reserve_unc``
   * - RB-8
     - A checkpoint completes after the data is written, so the replay shows
       no erase and most superblocks are free at the cut. The load puts only
       replayed erases into the pool, so the first write-back of the swaps
       finds no map superblock and waits, because GC runs only after
       ``CTRL.enable``.
     - hang
     - The probe reads page 0 of every block of each superblock that neither
       the replay nor the scan names, and the load takes one whose blocks all
       read erased, and whose entries count no valid slot, as free.
     - ``top_gc/rebuild_few_erases``, ``gtd_blk/load_small``,
       ``gtd_blk/load_two_planes``
   * - RB-9
     - With one map-cache way in use, the first map load of the recount reads
       uncorrectable, so the page is installed dirty. Write-backs are held
       until mm_blk has loaded, and the load waits for the recount, whose next
       lookup misses in the same set.
     - hang
     - While write-backs are held, an uncorrectable map fill swaps its
       directory entry to the lost-page marker and installs the page clean,
       and the recount reads the directory after its lookups.
     - ``top_gc/rebuild_dirty_set_recount``
   * - RB-10
     - The image slots of the directory and the block table read
       uncorrectable. The load left in DRAM what the cut left there, and the
       rebuild took those words as PPAs and block-table entries. Map-page
       loads then read spare blocks that no fail had assigned, and in an
       earlier run that went on past this check the recount waited for good
       with 64 lookups of one map page outstanding.
     - hang
     - A lost slot is written before the replay, with the lost-page marker
       in every directory entry and the format value without the bad-block
       table in every block-table entry (see "Checkpoint image" in
       ``interface.rst``).
     - ``rebuild_seq/image_bad`` passes. In ``top_gc/rebuild_image_loss`` the
       rebuild ends and the read-back passes, and the audit after it fails
       (see ``known_issues.rst``).
   * - RB-17
     - LPN X is written into a superblock that the root lists, and the
       checkpoint writes its map page back. X is trimmed after the root, and
       the slot of the write turns unreadable before the cut. The trim is
       newer than the replayed copy, but the token table gives no token for
       the slot, so the trim step keeps the entry and X reads uncorrectable.
     - data loss
     - The map-page step writes the token of the copy it chose for each page
       into the rebuild region, after zeroing those entries. Over a slot that
       cannot be read, a trim or token wins when it is newer than the stamp of
       the chosen copy, or of the replayed copy where the step kept it,
       because every write that such a copy names is at or below its stamp.
     - ``top_gc/rebuild_trim_unreadable_scanned``, ``rebuild_swap/rule_cases``
       and the other rounds of the swap bench, whose model holds the rule
   * - RB-18
     - A map load of the token swaps reads uncorrectable. Its ``JR_UNC`` took
       no slot, and the tokens of the page newer than the replayed copy were
       swapped into its uncorrectable entries, so LPNs that had read
       uncorrectable returned data from before the loss. A cut before the
       page was written back left no mark, and a second rebuild that read the
       copy without error brought back every LPN of the page. A cut after the
       write-back left a copy that the next rebuild judged against the older
       replayed copy, with the same result.
     - data loss
     - The ``JR_UNC`` of a map fill during a rebuild takes a journal slot
       above the last 16. After the last trim the swap step reads the journal
       slots after the head and applies each such record as a map-page mark,
       and a later rebuild replays it from the journal in its trim step.
     - ``top_gc/rebuild_swap_map_unc``,
       ``top_gc/rebuild_swap_map_unc_cut_before``,
       ``top_gc/rebuild_swap_map_unc_cut_after``,
       ``rebuild_swap/rebuild_marks``
   * - GC-1
     - The summary page of victim S reads uncorrectable, and the token read
       of live slot P of LPN X fails too. The rebuilt summary holds a pad for
       P, the count of S stays at one after the drain, GC clears it and
       erases S, and the map still names P. A read of X then returns an
       erased page or the data of a later write into S.
     - data corruption
     - The lane notes every token read with a status other than ok or erased
       and, when the count is still above zero after the drain, parks S
       instead of clearing it. S keeps its VICTIM state, X reads P, and S is
       erased only once a write or trim of X has taken its count to zero.
     - ``top_gc/gc_summary_token_unc``
   * - GC-2
     - The summary program of superblock S fails after its stream has
       issued every unit. The failed program retires at its status, S closes
       and GC picks it before mm_fail has set the summary mark. GC reads the
       failed page as its summary, and a read that passes its ECC check hands
       it LPNs that were never programmed there.
     - data corruption
     - mm_alloc closes S only once mm_fail has answered every program fail
       its stream reported. mm_fail sets the mark before the answer.
     - ``alloc/summary_fail_close``, ``alloc/summary_fail_close_one_plane``,
       ``top_gc/gc_summary_fail_at_close``, and ``mm_stream_chk`` in every
       top-level test
   * - FM-1
     - A checkpoint is writing back its dirty map pages when software clears
       ``CTRL.enable``, and its image waits for the enable. The format clears
       the journal but keeps the checkpoint. After ``CTRL.enable`` is set it
       takes a superblock of the new pool, writes its image and a root whose
       start names sequence 125 of the old journal. The acknowledge of that
       root puts the tail 125 records ahead of the head, and the fill, the
       journal room and a later rebuild all rest on it.
     - data loss
     - The format waits until the write-back asked of mm_mshr has ended and
       the image has no take or unit outstanding. The image takes superblocks
       and sends units only while ``CTRL.enable`` is set. From the request to
       the end of the journal clear the sequence and the image are held idle,
       which drops the checkpoint, and the clear starts only after every
       earlier record is acknowledged.
     - ``top_gc/format_during_checkpoint``,
       ``top_small/format_during_checkpoint``
   * - FM-2
     - Software writes ``CTRL`` = 2 with no command in flight while host
       programs are still on the flash. The format frees every entry of the
       program table, and the completions that arrive later are applied to
       the tables of the new drive. The free count of the program table no
       longer matches its free vector, and the write-buffer slots of the old
       drive are released into the new one.
     - data corruption
     - mm_alloc reports settled once no stream holds a placed slot, every
       program entry is free and every replay, fail report, summary write and
       open or close record has ended, and the format request waits for it.
     - ``top_gc/format_programs_in_flight``
   * - FM-3
     - A checkpoint is in its write-back step with the room at R when
       software writes ``CTRL`` = 0 and ``CTRL`` = 2. The relocation reads
       of the GC victim come back uncorrectable, and their ``JR_UNC`` marks
       wait at the reserve for a root that needs ``CTRL.enable``. GC keeps
       its victim and format busy stays set until a reset.
     - hang
     - From the format write to its request mm_ckpt acknowledges without a
       slot every producer record that finds no room or is held by the open
       limit, and every later producer record. A cut in that window calls
       for a new format rather than a rebuild.
     - ``top_small/format_unc_mark_hang``,
       ``top_small/format_wait_mark_at_reserve``
   * - FM-4
     - The pool is at ``FREE_CRITICAL`` when a host write completes, so its
       pages wait in mm_alloc for a superblock. Software then writes
       ``CTRL`` = 0 and ``CTRL`` = 2. GC starts no victim during the format
       wait, the pool never rises, and the format waits for the host stream
       until a reset.
     - hang
     - From the format write to its request mm_blk serves every take down to
       an empty pool, the rebuild floor included, and host takes pass
       ``FREE_CRITICAL``. A take that meets an empty pool still waits (see
       ``known_issues.rst``).
     - ``top_small/format_wait_host_critical``
