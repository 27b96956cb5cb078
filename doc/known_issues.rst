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
     - mm_ckpt and its registers are in ``mm_top``, but only mm_fail hands it
       events. The trim, open, close and erase records that the test looks for
       are never written.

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
   * - Journal producers and checkpoints at the top level
     - mm_ckpt writes the journal and runs the checkpoint sequence, and its unit
       bench passes, but no unit sends it events yet. mm_top ties off the
       events of mm_cmd, mm_mshr, mm_gc, mm_alloc, mm_blk, mm_gtd and mm_fail,
       the flush request, and the write-back and delta answers. A trim and a
       flush therefore still complete without a journal record or a
       checkpoint, and a flush waits only for earlier writes and trims.
   * - Write-back on request and delta records at the top level
     - mm_mshr writes back on request (``ckpt_mshr_flush_valid``,
       ``ckpt_mshr_flush_ready``, ``mshr_ckpt_flush_done_valid``), and mm_ckpt
       asks with a pulse (``ckpt_mshr_writeback``,
       ``mshr_ckpt_writeback_done``). The two are not connected yet. mm_gtd and
       mm_blk do not track their changed entries, so the delta requests
       (``ckpt_gtd_delta``, ``ckpt_blk_delta``) have no answer.
   * - Full images in checkpoint superblocks (R2-2), the rebuild, the map-copy
       stamp of DR-15, the map-token check of DR-13 and the recount of DR-14
     - Third release. The map does not survive a power cut or a reset. After a
       reset the writer starts again at slot 0 with sequence 0, because taking
       up the old head belongs to the rebuild.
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
   * - Timing at 425 MHz (``make synth``)
     - Not closed. ``make synth`` of the full-size design, on the RTL at the
       start of this landing (before the timing fixes of mm_alloc), mapped
       713,963 cells (696 of them macros) with an area of 370,855 um2, and its
       worst setup slack at the slow corner was -4,113.5 ps, from the fill
       count of a stream in mm_alloc to its program-id register. The fixes
       since then were timed on single units only (see below), where mm_alloc
       at four planes still misses by 1,131.3 ps. The synthesis figures come
       from a netlist mapped without ABC and without buffering, so they are
       pessimistic.
   * - ``make pnr``
     - Runs unit by unit at the reduced sizes of ``syn/orfs/pnr_blocks.txt``,
       because the reduced top has more than 40,000 cells. Only mm_csr has
       passed every check (first-release RTL: 17,417 cells, no unrouted net,
       no router DRC, setup +652.0 ps and hold +74.9 ps at the slow corner,
       +929.5 ps and +37.3 ps at the fast one). It was not run in this landing.

Timing of single units
======================

We time single units with ``make synth_blocks``, which stops at the mapped
netlist and times it without wires. Synthesis runs with ``-noabc``, and only the
final mapping buffers nets, so a net with a hundred loads or more can cost
2 ns. The figures are therefore pessimistic and serve to compare two versions of
the RTL on the same unit and settings, not to predict the slack after layout.
Each figure is the worst setup slack at the slow corner. The sizes are those of
``syn/orfs/timing_blocks.txt``, measured with
``make synth_blocks PNR_ONLY=<unit>``, unless the row names
``pnr_blocks.txt``, which was measured with
``make synth_blocks SYNTH_BLOCKS=syn/orfs/pnr_blocks.txt PNR_ONLY=<unit>``.
"Before" is the RTL of the landing before the timing fixes, and for the rows of
mm_mshr and of mm_blk at four planes the RTL before the waiter heads and the
erase-count buckets moved into SRAM. Figures for a
part of a unit were read from the netlist of the same run with OpenSTA
(``find_timing_paths`` to the flops and macro inputs of that instance).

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
     - -4,224.5 ps
     - -1,131.3 ps
     - Before, from the GC page valid input through the action choice to the
       issue queue, where one net of the choice drives about 135 loads with no
       buffer and costs 2.1 ns. After, the late valid and hold
       inputs have at least +748.7 ps, and the worst path runs inside the
       completion engine (mm_alloc_done), from its index register to its kind
       register, through one inverter with 66 loads at 2.1 ns. That engine is
       not changed. An intermediate RTL without the slot-write stage measured
       -6,311.1 ps into the slot-table write address.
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
     - +220.9 ps
     - -260.6 ps
     - Before, from the sweep valid input to the event register of the
       write-back rows. After, from that event register to the write data of
       the row RAM, through one AOI cell that drives 32 loads without a buffer
       at 1.53 ns. mm_mshr_flush is not changed, and a netlist of an earlier
       version of this change, which differed only by a 10-bit head forward in
       the walker, had +220.9 ps on the path of the "before" netlist. Inside
       the waiter lists (``u_waiters``) the worst path had +810.9 ps before,
       from the miss input through the 256-way head multiplexer to the write
       data of the node RAM, and has +976.7 ps after, from the miss input to a
       retry-list head. The netlist went from 53,992 cells and 96 macros to
       35,367 cells and 98 macros.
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
   * - Start of a miss replay
     - The head of a waiter list now comes from SRAM, so the walker spends one
       more cycle on each miss before its first replay, and it waits for a cycle
       in which mm_xlt inserts no waiter on a miss. The rate of replays within
       a list is unchanged. The effect on ``top/hit_latency`` is in
       ``doc/verification.rst``.
   * - Write-back on request
     - mm_mshr visits every set, so a request takes at least four cycles per set
       (16,384 at the default geometry) even when no page is dirty, and its
       visits take up to a quarter of the tag-pipeline slots meanwhile. Nothing
       at the top level sends a request until mm_ckpt is built, so neither the
       duration nor the effect on throughput is measured there.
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
       summary buffer is reused. ``rtl/mm_alloc.sv`` is past the split size.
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
   * - Journal sizing
     - The 64-record reserve must hold every superblock, remap and delta record
       written while one checkpoint runs. If it does not, the journal fills
       before the root is written and every producer stops. Only the unit bench
       has measured this, at open and close rates far above those of real
       streams.
   * - Timing of mm_ckpt
     - Not synthesized. The arbiter request includes a 16-bit population count
       of the open set, and the check of a record is a 120-bit XOR tree in the
       cycle after acceptance.
   * - Wear-leveling spread
     - ``top_gc/wear_leveling`` allows the threshold plus two, because with
       cold data filling most of the drive the swap rule cannot hold the spread
       nearer to the threshold. The greedy model reaches the threshold plus one
       on the same workload.
