============
Known issues
============

This list holds the features not built yet, failing tests, missed targets and
known weaknesses of the current landing, one line and a reason each. No test in
``make test`` fails at present, so ``dv/known_failures.txt`` does not exist.

Not built
=========

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Item
     - Reason
   * - Garbage collection and wear leveling (mm_gc, erase, location epochs of
       rule 6)
     - Second release. Until then the drive fills and host writes wait with the
       pool-empty interrupt raised. The epoch field is carried but always 0.
       mm_sched already takes GC reads and erases and throttles GC work, and
       mm_csr serves DRAM client 5 and the GC counters, but ``mm_top`` does not
       connect those ports yet, so they are tested in the unit benches only.
   * - Garbage collection and wear leveling at the top level (GC throttling in
       mm_sched, erase, location epochs of rule 6, mm_gc in mm_top)
     - Second release. mm_gc is built and passes its unit bench, but mm_top
       does not instantiate it yet. Until then the drive fills and host writes
       wait with the pool-empty interrupt raised. The epoch field is carried but
       always 0.
   * - Uncorrectable map-page and summary reads during GC
     - Third release. mm_gc frees the frames of an uncorrectable map page and
       leaves the page, so the victim is cleared and erased while the directory
       still names it. The status of a summary read is not checked.
       pool-empty interrupt raised. mm_xlt, mm_gtd, mm_mshr and mm_cmd count and
       take out location epochs, and mm_xlt and mm_gtd serve GC lookups, swaps
       and map-page relocations, which their unit benches check. No top-level
       test covers them yet.
       The mm_blk side (buckets, victims, clears, fences, epochs and the erase
       step) is built and runs in the ``gtd_blk`` bench only.
   * - Failure handling (program fail and erase fail with retire and replay,
       uncorrectable GC reads)
     - Third release. A program or erase fail is only counted and raised as an
       interrupt, and the data of a failed program is treated as written.
   * - Checkpoints, journal and rebuild (mm_ckpt), and write-back on request
     - Third release. A flush waits only for earlier writes and trims, and the
       map does not survive a power cut or a reset.
   * - A bad-block list longer than 32 entries
     - The list sits in flops in mm_blk. A drive at the usual factory rate has
       far more bad blocks, so the list has to move to DRAM before a full-size
       drive can be formatted with all of them mapped.
   * - Coverage and formal CI targets, and the SymbiYosys proofs of the mshr
       waiter lists and of the compare-and-swap arbitration
     - CI adds them once every unit runs at the top level.

Weaknesses
==========

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Item
     - Reason
   * - Host write rate at the top level
     - About 0.04 writes per cycle. Each write and trim sends a valid-count
       change to mm_blk, whose block-table read-modify-write in DRAM sustains
       about 0.08 changes per cycle, and its almost-full holds mm_xlt back.
   * - Version stamping point
     - mm_xlt stamps the version when the update is applied (its line read has
       returned), not when it enters the line table as the protocol model
       assumes. The order per LPN is the same, and versions follow the order in
       which the map applied the updates.
   * - Release proof reach
     - ``top/mixed_200k`` uses 489 map pages, which fit in the map cache, so it
       has no eviction or write-back. ``top_large_map/mixed_evictions`` covers
       them under mixed traffic, but it has only been run shortened to 10,000
       commands so far, not at its full 200,000.
   * - Map-cache audit
     - The placement of a map page in the cache is internal, so the end-of-test
       audit reads entries back through the command port instead of reading the
       cache image.
   * - Directory request record of mm_gtd
     - A parked directory request keeps every field of both lookup kinds and of
       a relocation, so the 16-entry retry queue holds about 2,500 bits of
       flops.
   * - Lowest-erase-count choice in mm_blk
     - Untested, because every erase count is 0 until erases exist.
   * - Erase-count buckets of mm_blk
     - Free and closed data superblocks whose erase counts span more than 64
       are clamped into the lowest or highest bucket. Picks are then exact only
       to within those buckets, and ``free_max`` and ``closed_min`` become
       bounds. ``gtd_blk`` exercises spreads of a few counts only.
   * - Failed erase
     - ``gc_blk_erased.fail`` is ignored, and the superblock goes back to the
       pool as good. Retiring or sparing it comes with the third release.
   * - Block-table rewrite of an erase
     - It runs one superblock at a time with two DRAM reads, about 128 line
       read-modify-writes at the default geometry, and holds only changes of
       that superblock. A remap that software writes into the block table
       while the rewrite runs could be overwritten, because the rewrite keeps
       the fields it read.
   * - Lookups of remapped blocks under heavy read traffic
     - Each operation that addresses a remapped block costs a block-table read,
       and at most eight are in flight (the DRAM read budget of mm_blk). When
       about one read in ten or more lands on a spare, descriptor build waits
       on DRAM. A run of ``top/translation_throughput_badblocks`` with four bad
       blocks in each data superblock (one measured read in eight on a spare)
       reached 0.5748 per cycle against the 0.85 target.
   * - Bad blocks that grow after the format
     - Only the format maps bad blocks. A program or erase fail is counted and
       raised as an interrupt, and the block stays in use (third release).
   * - mm_top and the GC ports of mm_blk
     - mm_top does not yet connect the new mm_blk ports (GC, fences, epochs),
       so the ``top`` builds lint with missing pins until the GC units are
       wired in.
   * - mm_gtd write-back completion
     - ``gtd_mshr_wb_done``, ``gtd_gc_done`` and ``gtd_alloc_update_done_valid``
       are sent once the on-chip copy is updated, before the DRAM write is
       acknowledged. Lookups are correct, but a later reader of the DRAM
       directory must wait for traffic to stop.
   * - mm_cmd limits
     - At most 31 flush epochs are open at once, after which the command port
       waits for the oldest to drain. The first write-buffer slot of a write
       must be below twice ``WB_SLOTS``.
   * - mm_alloc streams
     - Host-hot and host-cold pages share one input queue, and GC slots and map
       relocations share the relocation port in arrival order. A stream waits
       for every program and swap of its old superblock before taking a new
       one, because its summary buffer is reused.
   * - mm_csr write data
     - A client's write data is taken only after its address wins arbitration.
       A client that waited for its data to be taken before raising its address
       would deadlock. No client does.
   * - Oldest-slot pad with many writes in flight
     - Ring epochs are shared once four hold slots, so the pad of the oldest
       slot can also wait for the programs of later writes in its epoch
       (``PAD_TIMEOUT`` still bounds it).
   * - Top-level wiring of the GC ports of mm_alloc
     - mm_gtd does not take relocations and mm_gc is not built, so ``mm_top``
       ties off the GC inputs of mm_alloc, passes only the write-back fields of
       a directory update to mm_gtd and counts an update as finished when mm_gtd
       accepts it.
   * - Mutant M18
     - Survives, and is waived as equivalent in every build (``dv/mutants.tsv``).
   * - ``make synth`` at the full size
     - The flow now accepts every array of the design. The write-back
       completions of mm_mshr queue in SRAM, and the largest flop array left is
       3,584 bits (the input FIFO of mm_alloc). ``make synth`` on that RTL,
       before the timing fixes below, synthesized 505,831 cells (568 of them
       macros) with an area of 307,222 um2 in 2 h 6 min on a shared machine.
       Its floorplan and timing report had not finished when these notes were
       written, so the worst setup slack on this RTL is not measured. The last
       complete run, on an earlier RTL, gave 311,227 cells, 294 macros and a
       worst setup slack of -424.8 ps at the slow corner, so timing at 425 MHz
       is not closed.
   * - Timing paths found by ``make synth`` on single units
     - Fixed in the RTL but not yet measured by ``make synth``: the tag rows of
       mm_xlt sit in 8 banks of 512 sets, and each bank registers its own read
       and write address, so an address copy drives 32 macro tiles instead of
       256 (was -6,184 ps). mm_alloc registers the slot beat request before the
       beat RAM (was -301 ps). Not fixed: a summary counter bit of mm_alloc
       with 103 loads (-3,105 ps) and the beat counter of program fetch in
       mm_sched (-425 ps). The figures are from synthesized netlists of single
       units without buffering or wires.
   * - ``make pnr``
     - Runs unit by unit at the reduced sizes of ``syn/orfs/pnr_blocks.txt``,
       because the reduced top has 243,469 cells. Only mm_csr has passed every
       check (17,417 cells, no unrouted net, no router DRC, setup +652.0 ps and
       hold +74.9 ps at the slow corner, +929.5 ps and +37.3 ps at the fast
       one). The other units have not finished layout.
