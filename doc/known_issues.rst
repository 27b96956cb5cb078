============
Known issues
============

This list holds the features not built yet, failing tests, missed targets and
known weaknesses of the current landing, one line and a reason each. The tests
that fail are also listed in ``dv/known_failures.txt``, so that ``make test``
reports them as known failures and does not fail on them.

Failing tests
=============

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Reason
   * - ``top_gc/gc_map_superblock_load_race``
     - Hangs with the map cache limited to one slot (``CACHE_LIMIT`` = 0x0001)
       and ``DIRTY_WAYS`` = 0. The first cycle of waits is found: the pages of
       the map victim wait in the one ready queue of mm_gc behind a data slot,
       mm_alloc does not take that slot while the GC stream drains, the GC
       stream drains only when its swaps return, those swaps miss on the one
       cache slot and need the write-back of its dirty way, and
       ``gc_alloc_map_hold`` holds that write-back until the map victim is
       erased. A fix in mm_gc (a separate ready queue for map pages, and frames
       and lookup contexts kept free for a map victim) clears this cycle but
       meets a second stall, with four entry reads of mm_xlt never answered, so
       it is not in this landing. The DR-02 and DR-06 rows count as open.
   * - ``top/program_fail_hot``, ``_cold``, ``_map``, ``_hot_no_spare``,
       ``_cold_no_spare``, ``_map_no_spare``, ``_spare_fails``,
       ``_in_flight``, ``_random``, ``_buffered_reads``,
       ``top_gc/gc_program_fail``, ``top_gc/gc_program_fail_no_spare``
     - mm_alloc does not yet act on the answer of mm_fail. The slots of a
       failed plane are swapped in as if written and their write-buffer slots
       are released, so reads and the audit reach the failed page, and the data
       is never programmed again. The counters, the remap and the spare are
       right where the runs got that far.
   * - ``top_gc/gc_erase_fail``
     - After an erase fail of die 1, the superblock comes back on spare 128,
       and the flash receives page 11 of that block before page 10. Programs
       of one die that address a remapped block can leave the scheduler out of
       page order.
   * - ``top_gc/gc_read_uncorrectable``
     - ``UNC_LPN`` is not set by an uncorrectable GC read, although the
       architecture says the LPN is logged. After one such read, the
       superblock that held the slot is erased and reused, and its block-table
       valid counts end one above the LPNs found in it.
   * - ``top_gc/power_cut_journal``
     - The journal writer of mm_ckpt is not connected in ``mm_top``, and the
       journal registers do not exist, so the journal holds no record.

Not built
=========

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Item
     - Reason
   * - Repeated program of failed slots in mm_alloc
     - mm_alloc reports every program fail to mm_fail with its switch page, and
       the spare, remap and retire side is built. mm_alloc does not yet act on
       the answer. The slots of the failed planes still get their
       compare-and-swaps as if written, write-buffer slots are released, the
       stream is not held while the remap is written, and a plane without a
       spare is not skipped. The data of a failed program therefore stays on
       the failed block, and the read of a failed write-buffer slot is not
       tested.
   * - Journal events of mm_fail
     - ``fail_ckpt_event`` is tied ready in ``mm_top`` until the journal writer
       of mm_ckpt exists, so the remap and retire events are dropped.
   * - Retire marks and spare counts across a format
     - A format clears both, so grown bad blocks and retired superblocks are
       forgotten. The block table keeps no grown list that a format could
       replay.
   * - Run-time spares
     - A spare is assumed erased when it is first taken, because spares come
       from the factory unused.
   * - Uncorrectable map-page read during map-superblock relocation (DR-17)
     - Third release. mm_gc frees the frames of the page and leaves the
       directory as it was, so the victim is cleared and erased while the
       directory still names the page. A later miss then reads an erased page.
       Only an injected fault reaches this. The status of a summary read is not
       checked either.
   * - Checkpoints, journal and rebuild (mm_ckpt), write-back on request, the
       map-copy stamp of DR-15, the map-token check of DR-13 and the recount of
       DR-14
     - Third release. A flush waits only for earlier writes and trims, and the
       map does not survive a power cut or a reset. The architecture for
       DR-13 to DR-15 is written, the RTL is not.
   * - Complete register map, statistics and interrupt coverage
     - Done last, once the register set is final. The GC counters at 0x12C to
       0x144 exist, the rest of the statistics of the requirements do not.
   * - A bad-block list longer than 32 entries
     - The list sits in flops in mm_blk. A drive at the usual factory rate has
       far more bad blocks, so the list has to move to DRAM before a full-size
       drive can be formatted with all of them mapped.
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
   * - The second release's proof, ``top_gc/gc_week``
     - Built and in ``make proof``, not run yet.
   * - ``top_gc/reserve_full_drive_overwrite``
     - In ``make proof``, not run yet. Its shorter relative
       ``top_gc/gc_map_superblock_load_race`` hangs.
   * - Timing at 425 MHz (``make synth``)
     - Not closed. The full-size design now passes the memory check of the
       flow. A run on the RTL before the GC merge synthesized 505,831 cells
       (568 of them macros) with an area of 307,222 um2, but its floorplan and
       timing report did not finish, so the worst setup slack of this RTL is
       not measured. The last complete run, on the first-release RTL, gave a
       worst setup slack of -424.8 ps at the slow corner.
   * - ``make pnr``
     - Runs unit by unit at the reduced sizes of ``syn/orfs/pnr_blocks.txt``,
       because the reduced top has more than 40,000 cells. Only mm_csr has
       passed every check (first-release RTL: 17,417 cells, no unrouted net,
       no router DRC, setup +652.0 ps and hold +74.9 ps at the slow corner,
       +929.5 ps and +37.3 ps at the fast one). It was not run in this landing.

Weaknesses
==========

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Item
     - Reason
   * - Host write rate at the top level
     - About 0.04 writes per cycle without GC and about 0.009 with GC running
       on the ``top_gc`` geometry. Each write, trim and relocation swap sends
       valid-count changes to mm_blk, whose block-table read-modify-write in
       DRAM sustains about 0.08 changes per cycle, and its almost-full holds
       mm_xlt back. A victim pick also stalls the count pipeline for about 15
       cycles.
   * - Timing paths not fixed yet
     - A summary counter bit of mm_alloc with 103 loads (-3,105 ps) and the beat
       counter of program fetch in mm_sched (-425 ps), both from synthesized
       netlists of single units without buffering or wires. The tag-bank and
       beat-request fixes of mm_xlt and mm_alloc are in the RTL but have not
       been through ``make synth``. The timing of the new count pipeline of
       mm_blk and of the swap compare of mm_gtd is not checked.
   * - Flop arrays that the requirements want in SRAM
     - The waiter heads and the free-id queue of mm_mshr, the bucket heads and
       tails of mm_blk and the tags of mm_gtd are flop arrays under 4,096 bits.
       The flow accepts them. The retry queue of mm_gtd holds about 2,500 bits
       of flops, because a parked request keeps every field of a relocation.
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
     - Each operation that addresses a remapped block costs a block-table read,
       and at most eight are in flight. With four bad blocks in each data
       superblock (one measured read in eight on a spare) a run of
       ``top/translation_throughput_badblocks`` reached 0.5748 per cycle against
       the 0.85 target. The test as committed lists one bad block per
       superblock.
   * - Version stamping point
     - mm_xlt stamps the version when the update is applied (its line read has
       returned), not when it enters the line table as the protocol model
       assumes. The order per LPN is the same.
   * - Release proof reach
     - ``top/mixed_200k`` uses 489 map pages, which fit in the map cache.
       ``top_large_map/mixed_evictions`` covers evictions under mixed traffic,
       but it has only been run shortened to 10,000 commands, not at 200,000.
   * - Replacement order of the map cache
     - The specification fixes no order among clean ways, and mm_xlt takes the
       first clean way from a rotating pointer. ``top/map_read_uncorrectable``
       relied on one page being evicted by 1,500 reads over the whole cache,
       which held in only about half of the timings, so it now limits the cache
       to one set with ``CACHE_LIMIT``.
   * - Map-cache audit
     - The placement of a map page in the cache is internal, so the end-of-test
       audit reads entries back through the command port.
   * - mm_gtd completions
     - ``gtd_mshr_wb_done``, ``gtd_gc_done`` and ``gtd_alloc_update_done_valid``
       are sent once the on-chip copy is updated, before the DRAM write is
       acknowledged. A later reader of the DRAM directory must wait for traffic
       to stop, which a checkpoint cannot.
   * - mm_cmd limits
     - At most 31 flush epochs are open at once. The first write-buffer slot of
       a write must be below twice ``WB_SLOTS``.
   * - mm_alloc streams
     - Host-hot and host-cold pages share one input queue, and GC slots and map
       relocations share the relocation port. A stream waits for every program
       and swap of its old superblock before it takes a new one, because its
       summary buffer is reused. ``rtl/mm_alloc.sv`` is past the split size.
   * - Oldest-slot pad with many writes in flight
     - Ring epochs are shared once four hold slots, so the pad of the oldest
       slot can also wait for the programs of later writes in its epoch.
       ``PAD_TIMEOUT`` still bounds the wait.
   * - Repeated burst-fill logic
     - The format writers of mm_gtd and mm_blk (now ``mm_blk_format.sv``)
       repeat the same burst-fill state machine as the never-written fill of
       mm_mshr. They should become one shared block. The mutant table names
       lines in these files, so the merge waits for a landing that can redraw
       their rows.
   * - mm_csr write data
     - A client's write data is taken only after its address wins arbitration.
       No client waits for its data to be taken before raising its address.
   * - Mutants M18 and M31
     - Survive, and are waived as equivalent (``dv/mutants.tsv``). No further
       row may be waived.
   * - Wear-leveling spread
     - ``top_gc/wear_leveling`` allows the threshold plus two, because with
       cold data filling most of the drive the swap rule cannot hold the spread
       nearer to the threshold. The greedy model reaches the threshold plus one
       on the same workload.
