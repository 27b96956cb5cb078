============
Known issues
============

This list holds the features not built yet, failing tests and missed targets of
the current landing, one line and a reason each.

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Item
     - Kind
     - Reason
   * - Garbage collection and wear leveling (mm_gc, GC throttling in mm_sched)
     - not built
     - Second release. Until then the drive fills and host writes wait with the
       pool-empty interrupt raised.
   * - Failure handling (program fail and erase fail with retire and replay,
       uncorrectable GC reads)
     - not built
     - Third release. A program or erase fail is only counted and raised as an
       interrupt, and the data of a failed program is treated as written.
   * - Checkpoints, journal and rebuild (mm_ckpt)
     - not built
     - Third release. A flush waits only for earlier writes and trims, and the
       map does not survive a power cut or a reset.
   * - Factory bad-block mapping at format, and the throughput test with
       remapped blocks
     - not built
     - The first-release format writes each block as good, so no block is
       remapped and the bad-block path of descriptor build is not exercised.
   * - ``make synth`` and ``make pnr``
     - not built
     - The Makefile has no synth or pnr target yet, and no flow configuration
       is in the tree.
   * - Coverage and formal CI targets
     - not built
     - CI adds them once every unit runs at the top level.
   * - Mutant CI target and its table
     - not built
     - The lines are not drawn yet. A unit joins with its share in the landing
       where its own tests first pass.
