=======
Mutants
=======

We measure the strength of the unit tests by planting one-line faults in the
RTL and checking that a named test catches each of them. A mutant is a
deliberate bug in a test copy of the tree. It is never a switch or option of
the product, and the working tree is never edited.

The mutants are kept in ``dv/mutants.tsv``. The rows are drawn once, with
``shuf``, from the lines of the unit RTL files (``rtl/mm_<unit>*.sv`` for cmd,
xlt, mshr, gtd, alloc, blk, sched, csr, gc and ckpt) on which one of the fault
operators applies. A draw may be limited to some units with ``--units``. Half of each draw comes from control lines (an ``if`` or ``case``
condition, a ``?:`` select, a logical expression or a state, valid, ready or
enable signal) and half from data lines. Declarations, comments, loop headers,
lines on parameters only and lines that name ``rst_n`` are not drawn, because
a fault there changes the elaborated structure or the reset template rather
than the logic. The table is committed before any run. Later
draws only append rows, and a row is removed only when it does not build or
its line is gone.

Fault operators
===============

Each drawn line receives the first operator that applies, taken from the list
below in a fixed order that starts one place further for each row number. The
operator changes its first match on the line.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Original
     - Fault
     - Note
   * - ``==``, ``!=``
     - ``!=``, ``==``
     -
   * - ``&&``, ``||``
     - ``||``, ``&&``
     -
   * - ``<``, ``<=``
     - ``<=``, ``<``
     - comparisons only, never a nonblocking assignment
   * - ``>``, ``>=``
     - ``>=``, ``>``
     -
   * - ``+ 1``, ``- 1``
     - ``- 1``, ``+ 1``
     - also a sized one such as ``W'(1)`` or ``1'b1``, but not a part-select
       bound such as ``[W-1:0]`` or a cast width such as ``(W + 1)'(x)``
   * - ``1'b1``, ``1'b0``
     - ``1'b0``, ``1'b1``
     -
   * - ``if (X)``
     - ``if (!(X))``
     -
   * - ``~``, ``!``
     - removed
     - bitwise and logical not

Table columns
=============

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Column
     - Meaning
   * - ``id``
     - Row name, ``M01`` upwards
   * - ``unit``
     - Unit that owns the file
   * - ``file``
     - RTL file, relative to the repository root
   * - ``line``
     - Line number at the time of the draw
   * - ``kind``
     - ``control`` or ``data``
   * - ``old``
     - Whole original line, without indentation
   * - ``new``
     - Whole mutated line, without indentation
   * - ``test``
     - ``<bench>/<test>`` that must catch the fault. The draw names the first
       test of the unit's own bench, and the entry can be changed by hand to a
       stronger test.
   * - ``note``
     - The draw seed, or ``waived: <reason>``

Verdicts
========

``scripts/mutants.py run`` first runs every named test on the unmutated working
tree, so that a test which already fails cannot count as a kill. Then it copies
``rtl/``, ``dv/``, ``scripts/``, ``syn/`` and ``include/`` into
``build/mutants/<id>/``, checks that the line still reads as ``old``, writes
``new`` in its place and runs the test there through ``scripts/run_tests.py``.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Verdict
     - Counts as
     - Meaning
   * - killed
     - passed
     - The test failed by its own checks, an assertion or its cycle watchdog
       before the wall-clock limit.
   * - survived
     - failed
     - The test passed with the fault in place.
   * - no build
     - failed
     - The mutated copy did not build. The row is removed from the table.
   * - line gone
     - failed
     - The line no longer reads as ``old``. The row is removed from the table.
   * - time-out
     - failed
     - The test reached the wall-clock limit of ``scripts/run_tests.py``.
   * - baseline fails
     - failed
     - The test does not pass on the unmutated copy.
   * - known failure
     - failed
     - The test is listed in ``dv/known_failures.txt``.

A survivor gets a new or stronger test, or is shown equivalent to the original
with eqy or mcy. At most two rows may be waived, each with a reason in the
note column. A waived row is run and printed but is not counted as failed, and
a third waiver fails the run. The run ends with a line ``N passed, N failed``
and exits with status 1 if any row that is not waived was not killed.

GC rows
=======

The four gc rows (M31 to M34) were drawn with ``--units gc`` and seed 20261221.
M32 names ``gc/map_preempt`` and M34 ``gc/map_read_uncorrectable`` instead of the
drawn ``gc/data_mixed``, because their lines act only when a map victim takes
the scan from a data victim and when a map-page read is uncorrectable. The line
drawn for M34, which freed the frames of an uncorrectable map page at once, was
removed when DR-17 was built, so M34 now clears the release of those frames
after the record of the lost page is acknowledged, on the same test. M31 sets
the reset value of a flag that every victim overwrites at its start, and is
waived as equivalent with the reason in the table.

Redrawn rows
============

M01 (directory format done) and M20 (last beat of the block-table format) named
lines of the two format writers, which are now one shared block,
``rtl/mm_burst_fill.sv``. Both rows were moved by hand onto that file: M01 ends a
fill before its write responses, and M20 moves the last beat of a short final
burst. They keep their units and ``gtd_blk/directed_small``, which runs both
formats and a directory of two lines at the small geometry.

M10 (the pop of the directory write queue) moved with its line into
``rtl/mm_gtd_write.sv`` when mm_gtd was split along its stages. The line now
reads ``assign pop = write_valid && address_done && data_done;``, and the fault
is the same ``||`` in place of the first ``&&``.

Journal rows
============

The six ckpt rows (M35 to M40) were drawn with ``--units ckpt`` and seed
20261220. M35 names ``ckpt/closes_trigger`` and M36 ``ckpt/format_clear``
instead of the drawn ``ckpt/record_kinds``, because their lines act only when
superblock closes start a checkpoint and when a format clears the journal. M38
mutated a flag of the delta step of the checkpoint, and its row was removed
with that step. The line numbers of the other rows follow the edits of the
file since the draw.

Failure-handling rows
=====================

The four fail rows (M41 to M44) were drawn with ``--units fail`` and seed
20261222. M44 names ``fail/program_no_spare`` instead of the drawn
``fail/program_streams``, because its line decides whether a plane has a spare
left, which only a test that runs a plane out of spares can see. M41 names
``fail/program_twice`` and M42 ``fail/erase_spare`` instead of the drawn
``fail/program_streams``, which survives both. M41 stops the count of used
spares of a plane, which only a second fail in the same plane can see, and M42
refuses every spare for an erase fail, which only an erase fail test can see.
The fail rows run in CI from this landing on.

Rebuild rows
============

The four rebuild rows (M46 to M49) were drawn with ``--units rebuild`` and seed
20261223. M46 names ``rebuild_apply/random_mix`` and M49
``rebuild_seq/random_small`` instead of the drawn ``rebuild/random_small``,
whose bench holds only the journal side. M48 lets a root part follow any record
of an unbroken run, whatever its part number and start sequence. It survives
``rebuild/random_small``, ``torn_tail``, ``crc_broken_run`` and ``first_lap``,
because the writer model writes every root in order there, so its row names
``rebuild/root_gap``. That test writes damaged roots and kills M48 by replaying
from the start record of a root with a missing part. ``rebuild/root_mixed_start``
kills it as well.

M47 to M49 were moved to the lines that hold the same code after the image
load and the token scan were added. M49 now keeps done clear in the last
cycle of the sequence.

The rebuild rows run in CI, and all four are killed. With the baselines,
``make mutants MUTANT_UNITS=rebuild JOBS=2`` took 58 CPU seconds after the
bench sources had changed, so that the mutated copies compiled most of their
files anew, and 9 CPU seconds on a repeat that took every file from the cache.

Journal producer row
====================

M45 was placed by hand rather than drawn. It applies the ``!=`` operator to the
line of mm_cmd that lets a flush complete only after the done pulse of its
checkpoint, so a flush completes as soon as it has asked for one.
``cmd/cmd_random_1`` kills it, because its model of mm_ckpt fails a flush that
completes before the done of its checkpoint.

M50 was also placed by hand. It leaves the acknowledged count of
``mm_ckpt_flush`` at 0 when a rebuild sets the journal head, so a flush after
the take-up compares its target with a count from before the cut.
``ckpt/head_takeup`` kills it, because its model fails a flush that completes
before the records it waits for are acknowledged.

Grown bad block rows
====================

M51 to M55 were placed by hand on the logic that keeps grown bad blocks across
a format, each with one operator of the list above, and all name
``fail/keep_format``. M51 drops every kept spare of the keep walk, M52 clears
the lane of a kept entry before its count and bitmap bit are taken, M53 reads
the retired bits of the pool sweep in a format that does not keep them, M54
writes no retired bit for a refused remap, and M55 counts the spares of a
format report one short.

M53 first put ``||`` into the link write of the pool sweep. It survived and is
equivalent, because a link to a retired superblock is overwritten by the next
free one or follows the tail of the list, which is never read. The row was
moved to the read of the retired bits.

Checkpoint image rows
=====================

M56 and M57 were placed by hand in ``mm_ckpt_image``, which was written after
the last draw. M56 applies ``!=`` to the end of the write fence, so the image
starts before the entry writes are quiet, and ``ckpt/image_superblocks`` kills
it because its model of the quiet inputs fails a take or unit that comes too
early. M57 applies ``||`` to the restart of a failed image, so a complete image
is written again and a failed one does not wait for mm_fail, and
``ckpt/image_program_fail`` kills it.

Running
=======

The Makefile variable ``MUTANT_UNITS`` lists the units whose rows run in CI,
comma separated. A unit is added in the landing where its own tests first
pass, and while the list is empty ``make mutants`` runs nothing and exits with
status 0. Typical commands::

   make mutants MUTANT_UNITS=sched,csr
   python3 scripts/mutants.py run --units sched -j 2
   python3 scripts/mutants.py run --id M07
   python3 scripts/mutants.py draw --count 30 --seed 1
   python3 scripts/mutants.py draw --count 4 --seed 20261221 --units gc

The draw feeds the candidate lines to ``shuf --random-source`` with a byte
stream made from the seed, so the same seed and the same RTL give the same
rows. The baselines run in one call of ``scripts/run_tests.py`` in the build
folder of ``make test`` (``--build``, ``build/test`` by default), where Verilator
finds each bench already built from the same sources and skips it, so after
``make test`` they only run their tests. Every mutated copy builds its bench in
its own folder, and the object files are deleted after the run while the logs
stay under ``build/mutants/<id>/build/``. The copies compile through the ccache
of the tree they were copied from (``build/ccache``), so a mutant recompiles
only the generated files that its line changes. The rows start in the order of
their cost in ``dv/costs.txt``, the longest first, and are printed in table
order.

A mutant counts as killed only when its test fails by its own checks, an
assertion or its cycle watchdog. A build that fails is no build, and a test
stopped by the wall-clock limit is a time-out, and neither is a kill.
