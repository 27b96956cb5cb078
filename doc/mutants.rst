=======
Mutants
=======

We measure the strength of the unit tests by planting one-line faults in the
RTL and checking that a named test catches each of them, or that a formal
proof shows the fault cannot be seen. A mutant is a deliberate bug in a test
copy of the tree. It is never a switch or option of the product, and the
working tree is never edited.

The mutants are kept in ``dv/mutants.tsv``. The rows are drawn once, with
``shuf``, from the lines of the unit RTL files (``rtl/mm_<unit>*.sv`` for cmd,
xlt, mshr, gtd, alloc, blk, sched, csr, gc, ckpt, fail and rebuild) on which
one of the fault operators applies. A draw may be limited to some units with
``--units``. Half of each draw comes from control lines (an ``if`` or ``case``
condition, a ``?:`` select, a logical expression or a state, valid, ready or
enable signal) and half from data lines. Declarations, comments, loop headers,
lines on parameters only and lines that name ``rst_n`` are not drawn, because
a fault there changes the elaborated structure or the reset template rather
than the logic. Some rows were placed by hand on logic written after the last
draw, and their notes say so.

The table is committed before any run. Later draws only append rows. When the
line of a row is moved or rewritten, the row follows the line that now does
the same job and keeps its operator. A row is removed only when its logic has
left the design, and a row that survived is never moved to another job to
lose it. ``make lint`` runs ``scripts/mutants.py check``, which fails when the
line of a row no longer holds its old text, so a moved line shows up before
``make mutants`` runs.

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
     - ``<bench>/<test>`` that must catch the fault, or ``<tool>:<script>``
       for a proof that the fault changes no output (see "Proved rows"). The
       draw names the first test of the unit's own bench, and the entry can
       be changed by hand to a stronger test, or to a cheaper CI test that
       also kills the row. Such a change is given in the note.
   * - ``note``
     - The draw seed, how the row was placed by hand, or ``waived: <reason>``

Verdicts
========

``scripts/mutants.py run`` first runs every named test on the unmutated working
tree, so that a test which already fails cannot count as a kill. Then it copies
``rtl/``, ``dv/``, ``scripts/``, ``syn/`` and ``include/`` into
``build/mutants/<id>/``, checks that the line still reads as ``old``, writes
``new`` in its place, builds the bench there with the ``scripts/run_tests.py``
of the copy and runs the test, or runs the proof of the row on that copy. The
rows of a bench named by four or more rows share one copy instead (see
"Shared copies"). The test of a mutant runs with ``+verilator+error+limit+1``,
so it stops at the first ``$error`` of the bench or of a checker. Any
``$error`` already fails a test, so the limit changes no verdict.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Verdict
     - Counts as
     - Meaning
   * - killed
     - killed
     - The test failed by its own checks, an assertion or its cycle watchdog
       before the wall-clock limit.
   * - proved
     - proved
     - The proof tool exited cleanly on the mutated copy.
   * - survived
     - survived
     - The test passed with the fault in place.
   * - not proved
     - other
     - The proof found a difference, failed or ended undecided.
   * - no build
     - other
     - The mutated copy did not build.
   * - line gone
     - other
     - The line no longer reads as ``old``. The row is moved to the line that
       now does the same job, with the same operator.
   * - time-out
     - other
     - The test reached the wall-clock limit of ``scripts/run_tests.py``, or
       the proof ran for 15 minutes.
   * - no tool
     - other
     - The proof tool is not on the path.
   * - baseline fails
     - other
     - The test does not pass on the unmutated copy.
   * - known failure
     - other
     - The test is listed in ``dv/known_failures.txt``.

A survivor gets a new or stronger test, or a proof in ``dv/equiv/``. At most
two rows of the whole table may be waived, each with a reason in the note
column, and a third waiver fails the run. A waived row is still run and
printed. It counts as waived unless it is killed or proved. The run ends with
the line ``N killed, N proved, N waived, N survived, N other of N rows`` and
exits with status 1 if any row counts as survived or other.

Proved rows
===========

A row whose fault cannot change an output at the parameters we build gets a
proof instead of a test. The proof runs in ``build/mutants/<id>/proof/``, where
``gold`` links to the working tree and ``gate`` to the mutated copy, so the
tool sees the real fault. The row counts as proved only when the tool exits
with status 0. A failed, unknown or undecided result and a run past 15 minutes
are not proofs. ``sby`` is called once per task, because SBY 0.68 hangs in the
task after a failed one when the tasks share a call.

.. list-table::
   :header-rows: 1
   :widths: 8 26 46 20

   * - Row
     - Test entry
     - Method
     - Parameter sets
   * - M18
     - ``yosys:dv/equiv/m18.tcl``
     - ``equiv_make``, ``equiv_struct``, ``equiv_simple``, ``equiv_induct``
       and ``equiv_status -assert`` on ``mm_sched_route`` alone. The route RAM
       is a black box on both sides, and the script checks that its instance
       parameters match.
     - DIES of 4, 8, 32, 128 and 256 with CONTEXTS of 1024, and DIES of 8
       with CONTEXTS of 32
   * - M31
     - ``sby:dv/equiv/m31.sby``
     - A miter of the two versions of ``mm_gc_lane``
       (``dv/equiv/m31_miter.sv``) with reset assumed in the first cycle and
       every input free afterwards, reset included. It asserts equal outputs,
       equal registers besides ``zero_seen_q``, and an equal ``zero_seen_q``
       outside ``LANE_IDLE``.
       ``smtbmc yices`` proves all of them by k-induction at depth 2.
     - Lanes 0 and 1 at the geometries 4x1x1x16, 4x2x4x64, 8x1x2x256,
       8x4x2x64, 16x8x4x256 and 32x8x4x16 (channels, ways, planes, pages per
       block)

The parameter sets are those of every build in ``syn/builds.txt`` and
``syn/orfs/`` and of every bench that contains the module. M18 sits on a ``localparam`` of the parameter
list, which the draw is meant to skip, and it stays in the table as drawn. The
helper assertions of M31 are proved like the outputs and restrict no input.
Both proofs were checked against faults that do change an output. The ``||``
of M33 on ``mm_gc_lane`` fails the M31 proof in its base case, and the reset
value of ``erase_fail_q`` of M13 leaves the M18 proof unproved.

GC rows
=======

The four gc rows (M31 to M34) were drawn with ``--units gc`` and seed 20261221.
M32 names ``gc/map_preempt`` and M34 ``gc/map_read_uncorrectable`` instead of the
drawn ``gc/data_mixed``, because their lines act only when a map victim takes
the scan from a data victim and when a map-page read is uncorrectable. The line
drawn for M34, which freed the frames of an uncorrectable map page at once, was
removed when DR-17 was built, so M34 now clears the release of those frames
after the record of the lost page is acknowledged, on the same test. M31 sets
the reset value of a flag that every victim overwrites at its start. It was
waived as equivalent until ``dv/equiv/m31.sby`` proved it (see "Proved rows").

Moved and rewritten rows
========================

We read the whole history of ``dv/mutants.tsv`` and compared every row with
the line it was drawn on. Most rows only follow their lines to new numbers.
The rows below changed more than that. Every row of the table reads as its
``old`` text on its line, and the rows whose text occurs more than once in
their file (M02, M22, M24, M29 and M36) sit on the line that does the job they
were drawn on.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Row
     - Change
   * - M01
     - Rewritten. It was drawn on the format done of mm_gtd with ``!=`` in
       place of ``==`` (``format_state_q != FORMAT_WAIT``). That line went
       away when the two format writers became ``rtl/mm_burst_fill.sv``, and
       the row was placed by hand on the finish of a fill with ``||`` in place
       of the first ``&&``, so a fill ends before its write responses.
   * - M10
     - Moved with its line into ``rtl/mm_gtd_write.sv`` when mm_gtd was split.
       The line now reads ``assign pop = write_valid && address_done &&
       data_done;``, and the fault is the same ``||``.
   * - M12
     - Rewritten. It was drawn on ``if (act_map) begin``, the entry write of
       the map stream in mm_alloc. Each stream now decodes its own entry
       writes, and the row negates the per-stream enable ``if
       (stream_place[stream] && stream_entry[stream][entry]) begin`` in
       ``rtl/mm_alloc_slot.sv``, the same operator on the line that took over
       the job.
   * - M20
     - Moved from the last beat of the block-table format to the last beat of
       ``rtl/mm_burst_fill.sv``, with the same ``+ 1`` in place of ``- 1``.
   * - M24
     - A merge moved it onto another ``info_we = 1'b1;`` line, in the sweep,
       and it was put back on the reserve grant of the pool.
   * - M34
     - Redrawn by hand after its line was removed (see "GC rows").
   * - M38
     - Removed with the delta step of mm_ckpt, whose logic left the design.
       ``ckpt/delta_order`` killed it before that.
   * - M49
     - Moved with the done of mm_rebuild, which is now set in the last state
       of the sequence. The fault is the same ``1'b0``.
   * - M53
     - First placed on the link write of the pool sweep, where it survived,
       and then moved to the read of the retired bits before it reached the
       table. The first placing is back as M58 (see "Grown bad block rows").

M01 and M20 keep their units. Both were killed by ``gtd_blk/directed_small``,
which runs both formats and a directory of two lines at the small geometry,
and both now name ``common_blocks/blocks_default``, whose burst fill harnesses
drive mm_burst_fill alone against a model. That bench builds from a small
fraction of the sources of gtd_blk. The bound checker kills both there. M01
fails ``done_after_all_responses`` and M20 fails ``last_closes_each_burst`` of
``mm_burst_fill_chk``. The rows M51 to
M55 and M56 to M57 were numbered M50 upwards on their own branches and took
their present numbers when they were merged.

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

M53 was first placed with ``||`` on the link write of the pool sweep. It
survived ``fail/keep_format`` and was moved to the read of the retired bits
before the rows were committed. M58 puts that fault back on the same line
(``next_en = sweep_free_seen_q || !sweep_retired;``), and it still survives
``fail/keep_format``. It is waived as equivalent, with the reason in the
table. The extra writes land on the link of a retired superblock, on a link
that the next free superblock of the sweep writes again, or on the link of the
tail. A tail link is read only by the pop that empties its bucket, and that
pop drops the value read. Note that the first write of a sweep goes to
``sweep_last_free_q`` from the sweep before, or to an unreset value after
reset, and the same three cases cover any index. By this argument no test can
see the fault. No tool proof was made, because it would need an invariant over
the free lists of the whole pool.

Checkpoint image rows
=====================

M56 and M57 were placed by hand in ``mm_ckpt_image``, which was written after
the last draw. M56 applied ``!=`` to the end of a fence that waited four quiet
cycles, and ``ckpt/image_superblocks`` killed it. That fence was replaced by a
handshake with mm_gtd and the erase step, so the line of M56 is gone and the
row has left the table. M59 is placed by hand on the line that now ends the
fence and applies ``||`` to it, so an image can start once the start record
is acknowledged, before the entry writes are answered. ``ckpt/image_fence_stall``
kills it. M57 applies ``||`` to the restart of a failed image, so a complete
image is written again and a failed one does not wait for mm_fail, and
``ckpt/image_program_fail`` kills it.

Running
=======

The Makefile variable ``MUTANT_UNITS`` lists the units whose rows run in CI,
comma separated. It names every unit, so CI runs the whole table. While the
list is empty ``make mutants`` runs nothing and exits with status 0. Typical
commands::

   make mutants MUTANT_UNITS=sched,csr
   python3 scripts/mutants.py run --units sched -j 2
   python3 scripts/mutants.py run --id M07
   python3 scripts/mutants.py run --id M31 -j 1
   python3 scripts/mutants.py draw --count 30 --seed 1
   python3 scripts/mutants.py draw --count 4 --seed 20261221 --units gc

The draw feeds the candidate lines to ``shuf --random-source`` with a byte
stream made from the seed, so the same seed and the same RTL give the same
rows. The baselines run in one call of ``scripts/run_tests.py`` in the build
folder of ``make test`` (``--build``, ``build/test`` by default), where Verilator
finds each bench already built from the same sources and skips it, so after
``make test`` they only run their tests. Every mutated copy builds its bench in
its own folder, and the object files are deleted after the run while the logs
stay under ``build/mutants/<id>/build/``, also for a row of a shared copy. The
shared copies and the other rows, grouped by bench, start in the order of their
cost in ``dv/costs.txt``, the longest first, and the rows are printed in table
order. Each line ends with the CPU seconds of the build and test of its copy,
or of the test alone on a shared copy. A line for each shared copy gives the CPU
seconds of its build and of its runs with every switch off, and the run ends
with the total of all of them.

Shared copies
=============

A bench named by four or more rows is copied once into
``build/mutants/<bench>/``, and the fault of each of its rows is planted there
behind a switch of its own. The smallest expression around the changed
operator becomes a select between the mutated and the original expression,
and the switch is a bit of the module, set from a plusarg of the same name and
off by default. M10, for example, reads as follows in the shared copy of
``gtd_blk``::

   bit mutant_M10_on = $test$plusargs("mutant_M10_on");
   ...
   assign pop = (mutant_M10_on ? (write_valid || address_done && data_done) : (write_valid && address_done && data_done));

The smallest expression ends at the nearest open bracket, comma, semicolon,
assignment, ternary or pattern colon on either side, since every fault operator
binds tighter than these. The working tree never holds a switch, and the
baselines still run on the build of ``make test``.

The shared copy is built once without coverage counters. Every test that its
rows name first runs on it with every switch off and must pass. Then each row
runs its own test with only its own switch on, and its verdict comes from that
run as it would from a copy of its own. A row gets a copy of its own after all
when its fault cannot be planted as such a select, when the shared copy does
not build, or when its test fails with every switch off. A fault that does not
build therefore still counts as no build.

Without coverage counters the processes of a testbench draw their random
numbers in another order than in the build of ``make test``, so a test can meet
its fault at another cycle than in a copy of its own. The unmutated tree built
without coverage runs ``gtd_blk/random_small_1`` exactly as the shared copy
does with every switch off. We ran the whole table both ways, and each of the
55 rows with a test failed at the same check in both.

Mutant builds
=============

A copy of its own is verilated with the flags of ``make test`` and compiles
through the ccache of the tree it was copied from (``build/ccache``). Verilator
flattens a bench into one root class, and every generated file includes the
precompiled header of the bench. Most faults leave every header as ``make
test`` generated it, so only the files that hold the changed logic and the
output groups that include them are compiled again. The rest comes from the
cache of ``make test``. The objects that miss the cache are compiled like the
slow files, without optimisation and with the slow precompiled header, because
at ``-Os`` they cost more CPU time than the short test run saves.

Note that this works only when the cache holds the objects of ``make test``
for the same sources. With an empty cache or another ``CCACHE_DIR``, a copy
compiles the whole bench. The rows of a bench that have copies of their own
therefore run one after another, so that only the first of them pays for the
whole bench and the others take its objects from the cache.

A fault that adds or removes a DFG temporary changes the root header, and with
it every object file of the bench. When a generated header differs from the
one in the build folder of ``make test``, the copy is verilated again with
``-fno-dfg`` and without coverage counters, and its fast files are compiled at
``-O0``. DFG only rewrites the generated code, so the copy holds the same
logic. The first copy of a bench built this way compiles the whole bench, and
later copies of that bench wait for it and take their unchanged files from the
cache. These rows are marked ``without DFG`` in the output. Of the rows with a
copy of their own, only M03 is built this way at present.

A copy whose build fails is built once more from a clean folder exactly as
``make test`` builds its bench, because gcc has refused the fast precompiled
header of a copy built without DFG. A fault that really does not build fails
both builds.

The CI line and the mutant run of ``fail/keep_format`` set ``+watchdog=100000``
in place of the bench default of 3,000,000 cycles. The test passes in under 13,000 cycles.
M52 and M53 hang in it and are killed by the watchdog at cycle 100,001.

Build cost
==========

We measured ``make mutants JOBS=3`` in the order of CI, on a fresh clone whose
``build/ccache`` held only what ``scripts/run_tests.py --build build/test -j 3``
had compiled just before for the twelve benches that the rows name. The run
gave 54 killed, 2 proved and 1 waived. Other builds loaded the shared
eight-core machine at the same time.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Part
     - Rows
     - CPU s
     - Wall s
   * - Shared copies of gtd_blk (86), alloc (84), fail (74), sched (45), cmd (25)
       and ckpt (19), builds and runs with every switch off
     - 43
     - 333
     -
   * - Runs of the rows on shared copies
     - 43
     - 33
     -
   * - Copies of their own (xlt_mshr 54 with M03 37 without DFG, gc 30,
       rebuild 15, common_blocks 8, rebuild_seq 7, rebuild_apply 6)
     - 12
     - 120
     -
   * - Total printed by the run
     - 55
     - 486
     -
   * - Whole ``make mutants``, with the baselines, the proofs (M18, M31) and
       the copying
     - 57
     - 551
     - 307

The same run with ``CCACHE_DIR`` set to an empty folder, so that no object
of ``make test`` could be reused, printed 808 CPU seconds and cost 878 in all.
There the first copy of each bench with copies of their own compiled the
whole bench. Neither run was made on two cores.

A proof can also be run by hand from a folder that holds the links ``gold``
(the working tree) and ``gate`` (a mutated copy), for example ``yosys -c
gold/dv/equiv/m18.tcl`` or ``sby -f gold/dv/equiv/m31.sby
geometry_4x1x1x16_lane0``.

A mutant counts as killed only when its test fails by its own checks, an
assertion or its cycle watchdog. A build that fails is no build, and a test
stopped by the wall-clock limit is a time-out, and neither is a kill.
