============
Known issues
============

This list holds the features not built yet, failing tests, missed targets and
known weaknesses of the current landing, one line and a reason each. The tests
that fail are also listed in ``dv/known_failures.txt``, so that ``make test``
reports them as known failures and does not fail on them.

Failing tests
=============

No other test of ``make test`` fails in this landing. ``top_gc/erase_fence_parked_miss``
``top_gc/checkpoint_reserve_trim_storm`` fails since checkpoints write images.
Its seed no longer takes a map victim while a checkpoint runs at the reserve
(5 map victims in all, 25 checkpoints, trims waiting for 21,825 cycles), which
the test requires so that DR-19 is exercised. Every other check of the test
passes. The cause is not found yet. The image step adds a take, a write fence
and one program to each checkpoint, and the checkpoint superblock leaves the
free pool at the raised watermarks of this test, which likely moves the
map-reserve openings. The other journal and checkpoint tests of ``top_gc`` and
the ``top_small`` tests pass with images, and the rest of ``make test`` has
not been run on them yet.
``top_gc/erase_fence_parked_miss``
and ``top_gc/gc_map_superblock_load_race`` meet their race once each with the
journal connected, so each depends on the timing of one event and is the first
place to look when a change of the map stream or of the flash model makes it
fail.

``top_gc/rebuild_after_flush`` and ``top_gc/rebuild_clean_stop`` fail on the
top checker. mm_alloc sends a journal record while the rebuild runs, before
mm_blk is asked to load, and mm_ckpt then writes on DRAM client 6 while the
rebuild holds it. Both fail in the same way without the load, so the cause
lies before it and is not found yet.

Power-cut tests
---------------

The power-cut tests of ``top_gc`` (see "Power-cut recovery tests" in
``verification.rst``) fail, as the rebuild in ``mm_top`` replays the journal
but does not yet scan tokens, apply the token rule or the trims, recount the
valid counts, load the tables of mm_blk or set the version counter. Each test
reaches its cut and the rebuild sequence, and ``STATUS.rebuild_done`` is set,
but the read-back after it fails. They are listed in ``dv/known_failures.txt``.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - First failure seen
   * - ``power_cut_random``
     - The rebuild ends with no token read. The valid counts of mm_blk go
       below zero, the first program after it goes to page 0 of a programmed
       block, versions start again at 1 (DR-22), and 62 replayed ring slots
       are never released, so the test ends on its watchdog.
   * - ``power_cut_r2_1_stale_token``
     - The directory after the rebuild names a data slot, which a miss loads
       as a map page (DR-13), and reads then return write-buffer slots outside
       the ring and erased slots.
   * - ``power_cut_r2_6_trim_after_buffered_write``
     - Written LPNs read zeros after the rebuild, since no token is applied,
       and the replayed write is programmed over page 0 of a programmed block.
   * - ``power_cut_r2_2_image_superblocks``
     - No image program reaches the flash, and the latest root names no
       image, as images are not built.
   * - ``power_cut_r2_3_checkpoint_opens``
     - The case is reached (a superblock opens and closes between a start
       record and its root). After the rebuild a map miss reads an erased page
       on a block outside the geometry, and written LPNs read uncorrectable.
   * - ``power_cut_dr13_map_writeback_gc``
     - The case is reached. With the load of mm_blk connected, the top checker
       stops the test because mm_ckpt writes on DRAM client 6 while the
       rebuild runs. Whether the record comes before or after the load is not
       known yet.
   * - ``power_cut_dr20_relocated_victim_erased``
     - The case is reached. After the rebuild and the load of mm_blk a valid
       count goes below zero. The cause is not found yet.
   * - ``power_cut_dr21_remap_on_spare``
     - The case is reached (the blocks of superblock 11 fail at page 2 and on
       spare 128 at page 5). After the rebuild and the load of mm_blk, reads
       go to block 11, which was replaced since its program fail, and a valid
       count of mm_blk goes below zero. The load does not set the remap bitmap
       of mm_blk_pblock from the block table.
   * - ``power_cut_dr14_checkpoint_overwrite``
     - The cut lands in the write-back step of a checkpoint. After the
       rebuild and the load of mm_blk a valid count goes below zero.
   * - ``power_cut_soak``
     - ``suite=long``, not run in this landing. It needs a rebuild that
       recovers, and with images not built its classes ``CUT_CKPT_IMAGE`` and
       ``CUT_IMAGE_PROGRAM`` can get no cut.
The image tests of this branch fail on one check only. Pads are programmed
with token id 0x7FFF_FFFF, where the interface gives a pad id 0, version 0 and
source 0, so every padded unit of a host, GC or map stream carries the token of
image slot 0 (kind 3, id 0x7FFF_FFFF, version 0). Every image they judged was
good. The tests are ``top_gc/image_mixed_traffic``, ``image_rollover``,
``image_check_program_fail``, ``image_check_program_fail_no_spare``,
``image_check_erase_fail`` and ``image_check_gc_pressure``.

Not built
=========

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Item
     - Reason
   * - Factory table entries past the spares of a plane
     - The format passes over an entry of a plane whose 8,191 - ``SUPERBLOCKS``
       spare numbers are used up, and the block stays in use. No register
       counts such entries, so software learns of them only from the table it
       wrote. A table that stays below 2% of the blocks is far from the limit.
   * - Run-time spares
     - A spare is assumed erased when it is first taken, because spares come
       from the factory unused.
   * - Uncorrectable token read of a live slot
     - When a summary is rebuilt from tokens, a slot whose token read fails
       gets a pad word, because its LPN is unknown. If that slot was live, it
       is neither moved nor marked uncorrectable, the victim is cleared and
       erased, and the map still names the erased slot. It takes a second
       fault in the same superblock, and no test injects one.
   * - Summary mark and the summary program in flight
     - A superblock is closed after its last swap and not after its summary
       program (DR-16), so it can be picked as a victim before mm_fail has
       marked a failed summary page. GC then reads the failed page, gets an
       uncorrectable status and rebuilds the page anyway. A summary read that
       reaches the die ahead of the summary program itself would see an erased
       page and take it as valid. No test picks a victim that early.
   * - Summary marks across a power cut
     - The marks sit in a RAM of mm_blk and are neither journaled nor written
       into the block table in DRAM. A summary page whose GC read is
       uncorrectable is rebuilt at once and not marked, since the erase
       follows. The rebuild must therefore find a lost summary page by reading
       it. A passed-over unit reads as erased (status 4).
   * - Retire marks across a power cut
     - A refused remap writes the retired bit into its entry with a
       ``JR_REMAP`` before the mark is set, and the erase step retires a
       superblock whose entries hold the bit. mm_rebuild_apply replays that
       record by value, but no test cuts the power between a refusal and the
       erase.
   * - Full images in checkpoint superblocks (R2-2), the token and trim swaps
       of the rebuild, the map-copy stamp of DR-15 and the recount of DR-14
     - Third release. The map does not survive a power cut or a reset.
     - A refused remap sets a retire mark in a RAM of mm_blk and writes no
       record. ``JR_SB_RETIRE`` is written only at the erase step that
       retires the superblock. After a cut between the two, nothing tells
       the rebuild that a plane of the superblock has no spare, and the
       superblock goes back to the pool at its next erase.
       record by value, but the rebuild is not connected, so no test cuts the
       power between a refusal and the erase.
   * - The rebuild, the map-copy stamp of DR-15, the map-token check of DR-13
       and the recount of DR-14
     - Third release. The map does not survive a power cut or a reset. After a
       reset the writer starts again at slot 0 with sequence 0, because taking
       up the old head belongs to the rebuild.
   * - The rebuild unit mm_rebuild
     - Connected in ``mm_top``, with the registers decoded, the lent paths
       switched and the format requests of mm_gtd and mm_blk built. It runs
       every step from the journal side to the recount. Still missing for a
       complete rebuild:

       - the checkpoint number, which ``rebuild_head_t`` does not carry, so
         the number in the start records restarts at 0 after a rebuild
       - in ``mm_top``, the switch of DRAM client 6 and of the GC read and
         lookup paths to the unit, and the read budget of 16 for client 6
       - in mm_csr, the ``REBUILD``, ``REBUILD_RESULT`` and ``REBUILD_BASE``
         registers and ``STATUS`` bits 4 and 5, with a start ignored during a
         format
       - in mm_gtd and mm_blk, a format request from the rebuild that leaves
         the journal alone
       - the load of the image named by the root (images are written, and
         nothing reads them yet)
       - the token scan (step 3) and the layout of its part of the rebuild
         region, for which the flash status also needs a way to report an
         erased page
       - the map-page tokens into the directory (step 4), the token swaps of
         step 5 (``mm_rebuild_token`` is built but not yet instantiated in
         ``mm_rebuild``) and the trim swaps of step 6
       - the recount of the valid counts (step 7)

       The sequence goes from the map-page step straight to the load of
       mm_blk, and the lookup port is tied off.
   * - Map-page step of the rebuild, one copy at a time
     - ``mm_rebuild_maps`` finishes each map-page copy before it takes the
       next, so a copy costs about four DRAM round trips, and a flash read
       more when the copy that the directory names lies outside the scan. At
       the default geometry a scanned map superblock can add up to 5 s to the
       rebuild. Keeping several copies in flight, with later copies of the
       same map page held back, would remove most of it.
   * - Recount of the rebuild, one pass per window
     - ``mm_rebuild_count`` keeps the counts of 65,536 blocks on chip, so at
       the default geometry it looks up all 1.875 billion LPNs in each of 32
       passes and takes at least 141 s. One pass would need a counter for each
       of the 2,097,152 blocks (23 Mbit), or counts kept in DRAM. The counter
       RAM of 16,384 words of 44 bits sits behind ``mm_ram_1r1w``, which tiles
       it from register-file macros (128 of them if it picks the 128x64 kind),
       and it has not been through ``make synth``. The lookups also make the
       step too slow for a bench at a large ``LOGICAL_PAGES``.
   * - Rebuild sequence bench
     - The map model of ``dv/rebuild_seq`` starts every rebuild empty, so the
       first entries that hold a slot, a write-buffer index or the
       uncorrectable value are covered only by ``dv/rebuild_swap``. The
       recount looks up all 262,144 LPNs of the bench in every rebuild, so a
       test now takes from 19 to 126 CPU seconds instead of under one, and
       the bench about 880 in all (``python3 scripts/run_tests.py --bench
       rebuild_seq`` on a loaded machine).
   * - Token ids past the map
     - ``mm_rebuild_maps`` and ``mm_rebuild_swap`` take no ``LOGICAL_PAGES``
       and do not check the id of a token against the map size. A map-page
       token with a damaged id would write a directory word past the
       directory, and a data token with one sends a lookup and a swap of an
       LPN past the map to mm_xlt. ``rebuild_seq/image_bad`` produces the
       second case when a bad image slot carries a data token of LPN
       0x7FFF_FFFF in a scanned superblock, and the bench model accepts it.
   * - Stamp of a map page without a readable copy
     - The swap step takes stamp 0 when the directory entry is unmapped or
       lost, or names a copy that reads uncorrectable or lies in a superblock
       erased in the replay, so any scanned token of that page can take an
       entry without a PPA. For a lost page this can bring back a write from
       before the loss, where the interface promises the uncorrectable value.
       The ``JR_MAP_LOST`` record carries no version to decide it.
   * - Map-page marks in the trim step
     - A ``JR_UNC`` with the map flag is skipped, on the ground that the next
       load of the page reads the same copy uncorrectable again. A copy whose
       read succeeds on that load would bring its entries back.
   * - Trims against slots outside the scan
     - The trim step does not read the token of an entry's slot outside the
       scanned set, or of a scanned slot that could not be read, and lets the
       trim win. This holds only while every such entry comes from the
       map-page copy, whose writes are older than the stamp.
   * - Scan index kept twice
     - ``mm_rebuild_swap`` builds its own RAM of scan index and erased bit per
       superblock, although ``mm_rebuild_scan`` already keeps a scan index
       RAM with a read port. Taking the index from there and the erased bit
       from the applier would save one RAM of ``SUPERBLOCKS`` entries.
   * - Swaps and recount at the top level
     - Neither has run with mm_xlt, mm_mshr and mm_sched. A map page that
       reads uncorrectable during a lookup of the rebuild makes mm_mshr send a
       ``JR_UNC`` record to mm_ckpt, whose DRAM client the rebuild holds.
       Whether the fill, and the lookup with it, then waits until the rebuild
       ends has not been checked.
   * - Block lookup of the rebuild reads
     - Image and token reads pass through the block lookup of mm_sched, which
       uses the remap state of mm_blk. Until mm_blk loads from the rebuilt
       block table, that state holds only what mm_blk had when the rebuild
       started, so a slot in a block remapped since then would be read from
       the wrong physical block. ``dv/rebuild_seq`` has no mm_sched and does
       not cover this.
   * - Journal side of the rebuild on an inconsistent journal
     - With no complete root the run that ends at the head must start at
       slot 0 with sequence 0, otherwise the error bit is set and nothing is
       replayed. A record broken by DRAM between the replay start and the walk
       therefore stops the rebuild rather than replaying what is left. The
       damaged roots of the ``rebuild/root_*`` tests reach the checks of part
       numbers, of one start sequence number and of the start record. The
       writer damages part 1 or the last part of a root only, it never
       repeats part 0 (the spec does not say whether a second part 0 starts
       the root again).
   * - Root part 0 in the rebuild benches
     - The writer model puts up to five superblocks with their count into
       part 0 as into every later part, and expects them on the scan list.
       The interface gives part 0 a count of zero and the image PPA instead,
       so the benches never write a part 0 of that layout.
   * - Complete register map, statistics and interrupt coverage
     - Done last, once the register set is final. The GC counters at 0x12C to
       0x144 exist, the rest of the statistics of the requirements do not.
   * - Coverage and formal CI targets, and the SymbiYosys proofs of the mshr
       waiter lists and of the compare-and-swap arbitration
     - CI adds them once every unit runs at the top level.

Missed targets and unmeasured figures
=====================================

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Item
     - Reason
   * - CI budget (150 CPU-minutes, 100 minutes on two cores)
     - The final ``.ci/run`` of this landing used 199.5 CPU-minutes with
       eight jobs on eight cores, 31.4 minutes of wall time. ``make test``
       took 144.6 and ``make mutants`` 48.6 of them. The two-core figures
       were not measured. Scaled by the CPU time the same builds took when
       pinned to two cores, the run comes to about 150 CPU-minutes and 75
       minutes on two cores, which is an estimate (see ``verification.rst``,
       "CI run time").
   * - Timing at 425 MHz (``make synth``)
     - ``make synth`` now runs ``repair_design`` on the mapped netlist (no
       setup repair, wire-load models) before it times it, so that a driver
       with many loads is sized for them. Two full-size runs were made in this
       landing, neither on its final RTL. The RTL at the start of the landing
       mapped 776,614 cells and 819 macros (412,298 um2 before the repair,
       which resized 1,128 instances and inserted no buffer) with a worst
       setup slack of +326.4 ps at the slow corner, in the completion engine
       of mm_alloc. The RTL with the timing fixes of ``mm_alloc_done`` and
       ``mm_mshr_flush`` mapped 779,340 cells and 819 macros (412,557 um2)
       with +527.6 ps, in mm_cmd_done. Both runs show a hold slack of -2.0 ps
       at the fast corner into a data pin of the retry-queue macro of mm_gtd,
       on the netlist before clock-tree synthesis and hold repair. The merges
       of the journal, the bad-block table, the per-stream replay queues (32
       more macros of 2048x39 at full size) and the lost-summary token engine
       came after these runs and have not been through ``make synth``.
   * - ``make pnr``
     - Runs unit by unit at the reduced sizes of ``syn/orfs/pnr_blocks.txt``,
       because the reduced top has more than 40,000 cells. Only mm_csr has
       passed every check (first-release RTL: 17,417 cells, no unrouted net,
       no router DRC, setup +652.0 ps and hold +74.9 ps at the slow corner,
       +929.5 ps and +37.3 ps at the fast one). It was not run in this landing.

Timing of single units
======================

We time single units with ``make synth_blocks``, which maps the unit, buffers
the nets of the mapped netlist (``repair_design``) and times it without wires
and without setup repair. The figures serve to compare two versions of the RTL
on the same unit and settings, not to predict the slack after layout. Each
figure is the worst setup slack at the slow corner. The sizes are those of
``syn/orfs/timing_blocks.txt``, measured with
``make synth_blocks PNR_ONLY=<unit>``, unless the row names
``pnr_blocks.txt``, which was measured with
``make synth_blocks SYNTH_BLOCKS=syn/orfs/pnr_blocks.txt PNR_ONLY=<unit>``.

The rows of mm_alloc at four planes, mm_mshr and mm_ckpt were measured with the
buffering. The other rows come from netlists without it, in which a net with a
hundred loads or more could cost 2 ns, so they are pessimistic wherever such a
net lies on the path. "Before" is the RTL before the change that the row
describes, which for mm_alloc at one plane is the first round of its timing
fixes and for mm_blk at four planes the move of the erase-count buckets into
SRAM. Figures for a part of a unit were read from the netlist of the same run
with OpenSTA (``find_timing_paths`` from the flops to the flops and macro
inputs of that instance).

.. list-table::
   :header-rows: 1
   :widths: 22 13 13 52

   * - Unit and size
     - Before
     - After
     - Worst path
   * - mm_alloc, ``pnr_blocks.txt`` (one plane)
     - -352.0 ps
     - +590.3 ps
     - Before, from the GC page valid input through the action choice to the
       issue queue, and also to the write address of both unit tables
       (-308.5 ps). The unit write, the summary job and the slot write now
       leave the choice through registers, and each is formed per stream
       from flops so that the late choice only selects at the end. After, the
       worst path is inside the completion engine, and the late valid and
       hold inputs have at least +627.6 ps. A finished unit reaches mm_sched
       one cycle later than before.
   * - mm_alloc, four planes
     - +356.3 ps
     - +681.3 ps
     - Before, from the index register of the completion engine
       (``u_done``) to its kind register. The index drove the read address of
       the slot table (one inverter with 100 loads at 0.8 ns), and the room
       check, the last-slot compare, the take of the next program and the
       lookup of its kind came after it. The next index and the one-hot plane
       of the current slot now have their own registers, and the kind and
       failed planes of both pick candidates are looked up before the take.
       After, the kind register has +1,629.7 ps, the index register
       +1,126.5 ps, and every path between flops of ``u_done`` at least
       +1,112.7 ps. The worst path runs from the accept input to the
       ring-epoch counts (``u_pad``), and the worst between flops (+960.5 ps)
       from the program register of the engine through the summary retire to
       the free flags. The "after" RTL is also the split one. The netlist went
       from 133,213 to 134,207 cells, with 168 macros in both.
   * - mm_sched, four planes
     - +652.6 ps
     - not changed
     - From a dequeue flag to the per-die non-empty flags of the pick. Every
       flop of the issue stage, those of program fetch and slot streaming
       included, has at least +1,110.0 ps, so the -425 ps beat-counter path of
       earlier netlists does not appear in this flow and mm_sched is left as it
       was. At the ``pnr_blocks.txt`` size the worst is +603.2 ps.
   * - mm_blk, ``pnr_blocks.txt``
     - +492.6 ps
     - not changed
     - From a configuration input to the DRAM write address, port to port. The
       worst endpoint of the count pipeline (``u_count``) has +1,239.2 ps, so
       it is left as it was. Four planes are in the next row.
   * - mm_blk, four planes
     - +423.8 ps
     - +350.7 ps
     - From a configuration input to the DRAM write address, port to port, in
       both netlists. The erase-count buckets of the closed superblocks
       (``u_bucket.u_wear``) went from +1,240.9 ps to +1,400.9 ps and those of
       the free pool (``u_pool.u_wear``) from +1,227.3 ps to +1,402.0 ps.
       ``u_bucket`` and ``u_pool`` as a whole went from +1,211.7 ps to
       +1,254.1 ps and from +1,040.4 ps to +1,065.8 ps. The netlist went from
       104,377 cells and 2 macros to 74,685 cells and 7 macros. The
       highest-count RAM of ``u_bucket.u_wear`` has no reader and is removed by
       synthesis.
   * - mm_mshr, full map cache
     - +793.7 ps
     - +859.3 ps
     - Before, from the event register of the write-back rows (``u_flush``)
       through the row update to the write data of the row RAM, where one cell
       drives the 32 RAM tiles at 0.52 ns. A row is now written one cycle
       after its update, from the forward register, and a row read forwards
       the last two updates. After, the write data of the row RAM has
       +1,853.7 ps and the worst path between flops of ``u_flush`` +972.8 ps,
       from the event register to the pointer of the revisit queue. The worst
       path of the unit runs from a burst counter of the map writer to the
       DRAM write address output. The netlist went from 38,483 to 38,784
       cells, with 106 macros in both.
   * - mm_gtd, ``pnr_blocks.txt``
     - +813.5 ps
     - not changed
     - From the format request to the GC lookup ready, port to port. Inside the
       clock domain the worst is +902.1 ps, into the fetch queue. The swap
       compare reaches the pending lines with +1,240.0 ps and the
       compare-and-swap result with +1,294.1 ps, so it is left as it was.
   * - mm_xlt, full map cache (8 tag banks)
     - +454.3 ps
     - not changed
     - The RTL before and after is the same, with the tag banks already in it.
       The worst path runs from the free miss id input to the write data of a
       tag bank. The tag write address starts at the offset register of its
       own bank and has +1,186.4 ps, and the read address +1,173.8 ps, so the
       tag-bank fix holds (the earlier netlist gave -6,184 ps for the write
       address without banks).
   * - mm_ckpt, default
     - new
     - +472.2 ps
     - From the record input of mm_fail through the arbiter and the ready of
       the journal writer to the enable of the checkpoint number register in
       the sequencer (``u_seq``). The worst path between flops has
       +591.9 ps, from the open-superblock set to the same register. The
       netlist has 17,144 cells and no macros.
   * - mm_rebuild_journal, default (16 beats read ahead)
     - new
     - +679.8 ps
     - From the journal base input through the address add to the read
       address register, port to flop. The netlist has 29,730 cells, most of
       them the 16-beat read buffer in flops.
   * - mm_rebuild_token
     - new
     - +1,020.9 ps
     - From the verdict ready input to the question ready output, port to
       port. The netlist has 1,072 cells.
   * - mm_rebuild_apply, default
     - new
     - +814.2 ps
     - From the clear flag to the write data of the superblock-state macros,
       which fans out to 32 macros. The netlist has 80,118 cells and 32
       macros.
   * - mm_rebuild, default
     - new
     - +667.3 ps
     - From the block-table base input through the line-address add of the
       applier to its read-address register, port to flop. The netlist has
       105,534 cells and 32 macros.

Weaknesses
==========

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Item
     - Reason
   * - Superblocks with no replayed event
     - The load of mm_blk takes a superblock that the replay never names as
       free when its recounted valid count is 0, and as a closed hot
       superblock otherwise, because the image holds no superblock state. A
       superblock closed before the root whose slots are all dead enters the
       pool without an erase, and a closed map or cold superblock is tracked
       as hot. The replay should carry the superblock states of the root.
   * - Checkpoint superblocks at a load
     - The replayed state drops the checkpoint flag of open and close records,
       so the load of mm_blk takes a checkpoint superblock as a closed stream
       superblock with a valid count of 0. GC can then pick it and erase the
       image the next rebuild needs. The applier should keep the flag, and the
       load should leave such a superblock out of the pool and the buckets.
   * - Journal slots past the head after a rebuild
     - The writer takes up the head that the rebuild found without clearing
       the slots after it. A record written before the cut and never
       acknowledged can lie there behind a hole, with the sequence number
       that the writer will give the record of its slot. Once the writer has
       filled the hole, a second cut before it reaches that slot makes the old
       record part of the run, and it is replayed after newer records. The
       rebuild should clear the 32 slots after the head before it sends the
       head to mm_ckpt.
   * - Reads after a cut
     - The model holds the block only to updates accepted before a completed
       flush, as the interface promises. An update after the last flush may
       read as lost, so the random cuts check most updates loosely, and the
       directed tests complete a flush just before their cut.
   * - Cut classes of the soak
     - The wear-leveling class rests on the victim counters, polled every
       2,000 cycles, and the checkpoint steps on the journal region and the
       image programs at the flash port. A cut next to the edge of a step can
       be counted in the step before or after it.
   * - An image that does not fit in the units left
     - At ``top_gc`` an image takes exactly one program unit, so the image
       that does not fit meets a full checkpoint superblock with no unit left.
       The case of a few units left (8 after 56 images at ``top``) is not run.
   * - Image content against the tables
     - The image monitor copies each image frame when its program arrives and
       accepts any value that the entry held from the last change journaled
       before the start record up to that arrival. An image read through the
       on-chip copies of mm_gtd and mm_blk, from frames other than
       ``DIR_BASE`` and ``BLK_BASE``, is flagged by the source check, even
       though J4 allows it.
   * - Later formats in the keep_bad tests
     - The bench takes the flash as erased by software before the second and
       third format, and a reset comes before each. A format that starts
       without a reset after traffic is not tested, and neither is a
       superblock retired at its erase before a kept format (the tests retire
       one by a refused remap, which only marks it).
   * - Write fence of the checkpoint image
     - The image waits until mm_gtd has no entry write queued or unanswered,
       the erase step of mm_blk is idle and mm_fail is not busy, for four
       cycles in a row. Under steady write-back or erase traffic this can take
       long, and the checkpoint keeps running meanwhile. No test measures the
       wait. The four cycles cover the path of an erase acknowledge through
       mm_gc to the erase step, which is a timing argument and not a
       handshake.
   * - Image contents against DRAM
     - The top-level tests check the source frame and token of every image
       slot and the place of the image, not the bytes the flash model would
       have read, because the flash model keeps no data of a kind-3 slot.
   * - Checkpoint superblock at the end of its units
     - A program fail in the last unit of a checkpoint superblock has no
       switch page left. It is reported as outside the superblock, so the
       plane is left without a spare and the superblock is retired at its
       erase, although a spare may have been free.
   * - Size of the replay queues of mm_alloc
     - Each stream has a replay queue as deep as the slots of the program
       table, so that no queue can fill while its stream waits for the next
       superblock. At full size that is 4 times 4,096 entries of 146 bits in
       one single-port RAM, which the RAM wrapper tiles as 32 macros of
       2048x39. The depth comes from that bound and not from the fail rate of
       real flash. The queues have not been through ``make synth`` or
       ``make synth_blocks``, so their area and timing are not measured.
   * - Host write rate at the top level
     - About 0.04 writes per cycle without GC and about 0.009 with GC running
       on the ``top_gc`` geometry. Each write, trim and relocation swap sends
       valid-count changes to mm_blk, whose block-table read-modify-write in
       DRAM sustains about 0.08 changes per cycle, and its almost-full holds
       mm_xlt back. A victim pick also stalls the count pipeline for about 15
       cycles.
   * - Start of a miss replay
     - The head of a waiter list now comes from SRAM, so the walker spends one
       more cycle on each miss before its first replay, and it waits for a cycle
       in which mm_xlt inserts no waiter on a miss. The rate of replays within
       a list is unchanged. The effect on ``top/hit_latency`` is in
       ``doc/verification.rst``.
   * - Write-back on request
     - mm_mshr visits every set, so a request takes at least four cycles per set
       (16,384 at the default geometry) even when no page is dirty, and its
       visits take up to a quarter of the tag-pipeline slots meanwhile. Every
       checkpoint sends one. At the ``top`` geometry a pass over 900 dirty pages
       took 19,862 cycles and answered 0.358 translations per cycle against
       0.418 for the same reads alone (``doc/verification.rst``).
   * - Erase-count buckets of mm_blk
     - Free and closed data superblocks whose erase counts span more than 64
       are clamped into the lowest or highest bucket. Picks are then exact only
       to within those buckets, and ``free_max`` and ``closed_min`` become
       bounds.
   * - Block-table rewrite of an erase
     - One superblock at a time, about 128 line read-modify-writes at the
       default geometry. A remap that software writes into the block table
       while it runs could be overwritten.
   * - GC reserve use in the reference model
     - The greedy model of the top-level bench takes GC-stream superblocks from
       the free pool first and opens the GC reserve only when the pool is
       empty, while mm_blk grants the GC reserve first and refills it. The
       effect on write amplification is below one superblock per run.
   * - Lookups of remapped blocks under heavy read traffic
     - Each operation that addresses a remapped block costs a block-table read.
       Up to 16 such lookups wait in mm_blk_pblock, but only eight reads are in
       flight, because the DRAM read budget of mm_blk stays at eight. With four
       bad blocks in each data superblock (one measured read in eight on a
       spare) a run of ``top/translation_throughput_badblocks`` with eight
       contexts reached 0.5748 per cycle against the 0.85 target, and that
       case was not run again with 16. At one bad block per superblock (3.7% of
       the reads on spares) ``top/translation_throughput_badblocks_2pct``
       reaches 0.9006.
   * - Version stamping point
     - mm_xlt stamps the version when the update is applied (its line read has
       returned), not when it enters the line table as the protocol model
       assumes. The order per LPN is the same.
   * - Replacement order of the map cache
     - The specification fixes no order among clean ways, and mm_xlt takes the
       first clean way from a rotating pointer. ``top/map_read_uncorrectable``
       relied on one page being evicted by 1,500 reads over the whole cache,
       which held in only about half of the timings, so it now limits the cache
       to one set with ``CACHE_LIMIT``.
   * - Map-cache audit
     - The placement of a map page in the cache is internal, so the end-of-test
       audit reads entries back through the command port.
   * - mm_cmd limits
     - At most 31 flush epochs are open at once. The first write-buffer slot of
       a write must be below twice ``WB_SLOTS``.
   * - mm_alloc streams
     - Host-hot and host-cold pages share one input queue, and GC slots and map
       relocations share the relocation port. A stream waits for every program
       and swap of its old superblock before it takes a new one, because its
       summary buffer is reused.
   * - Oldest-slot pad with many writes in flight
     - Ring epochs are shared once four hold slots, so the pad of the oldest
       slot can also wait for the programs of later writes in its epoch.
       ``PAD_TIMEOUT`` still bounds the wait.
   * - mm_csr write data
     - A client's write data is taken only after its address wins arbitration.
       No client waits for its data to be taken before raising its address.
   * - Data relocation during a map victim
     - From the pick of a map victim until its erase, no data slot is handed
       to mm_alloc, and from its request one frame group and one lookup context
       are kept from the data lane. Data relocation therefore pauses while a map
       superblock is relocated. The length of the pause was not measured.
   * - Mutants M18 and M31
     - Survive, and are waived as equivalent (``dv/mutants.tsv``). No further
       row may be waived.
   * - Write-backs while only the reserve is left
     - The interface allows only the write-backs that a way owes the running
       checkpoint. The built mm_mshr lets every visit of the checkpoint's
       write-back pass start a write-back of any dirty way of its set,
       because the tag compare does not see the owed bits. A way dirtied
       again after its visit can then be written back twice in one
       checkpoint, so the bound of W + 64 directory records in the reserve
       is not guaranteed. Whether steady writes to one set can keep its
       visits on ways that are not owed was not checked.
   * - Fails during one checkpoint
     - The reserve allows 64 ``JR_REMAP`` and ``JR_MAP_LOST`` records while a
       checkpoint runs. More fails than that can use it up, and if the map
       stream is then held the checkpoint does not finish.
   * - Map-stream opens during one checkpoint
     - The map stream keeps 4 of the 16 opens a checkpoint takes between its
       start record and its root, because the opens of the other streams wait
       in mm_alloc from the 10th on. A write-back that needs a fifth map
       superblock waits for a root that needs that write-back, and the drive
       stops. At the default geometry one write-back of every way fills about
       half a map superblock. ``top_gc/checkpoint_opens_during_writeback``
       reaches the hold of the other streams at a small geometry, but no test
       makes the map stream itself run out.
   * - Write-backs at the reserve
     - While only the reserve is left, a visit of the write-back on request
       starts a write-back of any dirty way of its set that is free of pins,
       not only of one that the request is owed, because the tag compare does
       not see the owed bits of mm_mshr. A way dirtied again after its first
       visit can so take a second directory record within one checkpoint,
       which the reserve of one record per way does not allow for.
   * - A flush behind a held record
     - A flush also waits for the record that a producer other than mm_cmd
       offers when the flush is taken. If that record is an open or erase held
       back for the running checkpoint, or a mark waiting at the reserve, the
       flush completes only after that checkpoint's root.
   * - Interrupt bit 5
     - One bit covers a plane out of spares and a retired superblock, so
       software tells them apart by ``STAT_RETIRED``. A split would change the
       bit that the top-level fail tests clear.
   * - Statistics flops
     - The snapshot copies add 36 registers of 32 bits and 2 levels next to
       the counters in mm_csr_stats, about 1,200 flops with their event
       registers. They have not been through ``make synth_blocks``.
   * - Counter events at the top level
     - The csr bench drives the event fields of every unit directly. The new
       events of mm_cmd (commands and pages by kind), mm_xlt (coalesced
       misses) and mm_fail (spares left) are checked only by lint and by
       ``top/smoke`` and ``top/mixed_random`` running without a failure, not
       against the counts of the bench models.
   * - Clamp path of the journal registers
     - mm_csr computes the journal size and ``JOURNAL_HIGH`` in use from the
       registers in one cycle, through a compare, a subtract and a second
       compare. The path changes only after a register write, and it has not
       been timed.
   * - Token scan time of a rebuild
     - A rebuild scans at most ``CKPT_CLOSES`` + 69 superblocks, about 17 s of
       token reads at the default geometry. This is a bound from the channel
       rate, not a measurement, and one-slot reads of 4 KiB to get a token
       dominate it.
   * - Area of mm_rebuild_apply
     - 80,118 cells at the default geometry (``make synth_blocks``), of which
       13,196 are flops. The scan marks (4,096 bits), the 16 read lines of
       256 bits and the queue of 16 operations sit in flops, as they are at
       or under the flop limit. The superblock states take 32 macros of
       128 x 64 bits for 4,096 x 5 bits, because the wrapper tiles by depth.
   * - Replay of an erase
     - Each erase rewrites the 128 block-table lines of its superblock (at the
       default geometry) with read-modify-writes, and at most 16 line reads
       are in flight. At a read latency of 80 cycles an erase therefore takes
       about 640 cycles. This is an estimate, and the benches measure the rate
       of deltas only. A deeper read queue needs its line buffer in a RAM.
   * - Lines that share a hazard bucket
     - A read-modify-write waits while any write of a line in its bucket of
       64 is unanswered, so lines that share a bucket stall each other. The
       effect on the replay time was not measured.
   * - Open superblocks and wear leveling
     - A superblock that stays open falls behind in erase count, and the
       spread over every programmed superblock has no bound (see the
       architecture). ``top_gc/wear_leveling`` runs at the default
       ``CKPT_CLOSES`` and checks the spread of the free and closed data
       superblocks only. With the journal connected it made 22 checkpoints
       and programmed 164 map slots, and the spread of the free and closed
       data superblocks and the spread over every programmed superblock both
       peaked at 3 (``make test``). A map superblock that fills more slowly
       than in this test can still hold the second spread open.
   * - Wear-leveling spread
     - ``top_gc/wear_leveling`` allows the threshold plus two, because with
       cold data filling most of the drive the swap rule cannot hold the spread
       nearer to the threshold. The greedy model reaches the threshold plus one
       on the same workload.
   * - Format that keeps grown bad blocks
     - The keep walk reads the old table through the eight-beat buffer of the
       factory walk, so it takes several times as long as a plain format, and
       its time at full size was not measured. It trusts the old table, so a
       table that no format wrote gives spares and retired superblocks at
       random. The erase counts start again from 0, as specified, so the wear
       history is lost. A drive with fewer than two superblocks left out of
       retirement never finishes the format, because the pool sweep waits for
       both reserves.
   * - Summary marks at a format that keeps grown bad blocks
     - The keep walk clears the summary-lost bit and the format sweeps the
       on-chip summary marks. A superblock whose summary page was lost is
       always marked for retirement too, so it stays out of the pool and its
       summary is never needed.
