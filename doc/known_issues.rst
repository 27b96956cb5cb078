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
   * - Garbage collection and wear leveling (mm_gc, GC throttling in mm_sched,
       erase, location epochs of rule 6)
     - Second release. Until then the drive fills and host writes wait with the
       pool-empty interrupt raised. The epoch field is carried but always 0.
   * - Failure handling (program fail and erase fail with retire and replay,
       uncorrectable GC reads)
     - Third release. A program or erase fail is only counted and raised as an
       interrupt, and the data of a failed program is treated as written.
   * - Checkpoints, journal and rebuild (mm_ckpt), and write-back on request
     - Third release. A flush waits only for earlier writes and trims, and the
       map does not survive a power cut or a reset.
   * - Factory bad-block mapping at format, and the throughput test with
       remapped blocks
     - The format writes every block as good and the remap input of mm_blk is
       tied off at the top, so the remapped path of descriptor build runs only
       in the ``gtd_blk`` and ``sched`` benches.
   * - Padding of a program unit that holds the oldest unreleased write-buffer
       slot
     - The pad timeout (``PAD_TIMEOUT``) and flush bound the wait instead, so
       the front end's ring still drains.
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
       has no eviction or write-back. Other tests cover those paths.
   * - Map-cache audit
     - The placement of a map page in the cache is internal, so the end-of-test
       audit reads entries back through the command port instead of reading the
       cache image.
   * - Lowest-erase-count choice in mm_blk
     - Untested, because every erase count is 0 until erases exist.
   * - mm_gtd write-back completion
     - ``gtd_mshr_wb_done`` is sent when the on-chip copy is updated, before the
       DRAM write is acknowledged. Lookups are correct, but a later reader of
       the DRAM directory must wait for traffic to stop.
   * - mm_cmd limits
     - At most 31 flush epochs are open at once, after which the command port
       waits for the oldest to drain. The first write-buffer slot of a write
       must be below twice ``WB_SLOTS``.
   * - mm_alloc streams
     - Host-hot and host-cold pages share one input queue, and a stream waits
       for every program of its old superblock before taking a new one.
   * - mm_csr write data
     - A client's write data is taken only after its address wins arbitration.
       A client that waited for its data to be taken before raising its address
       would deadlock. No client does.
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
