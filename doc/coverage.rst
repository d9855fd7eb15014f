Coverage
========

Line, branch and cover-point coverage of the RTL is measured by Verilator over
every test of ``dv/tests.list``, unit and top-level alike, together with the
cover groups of the top-level testbench. Every Verilator build of ``make
test`` has line and user coverage turned on, and every Verilator run writes
its own data file (``build/test/verilator/coverage/<test>.dat``), so the
tests are built and run once for both targets. ``make coverage`` runs
``dv/coverage/run.py``, which first runs in Verilator every test whose data
file is missing or older than its build, then merges the files with
``verilator_coverage`` and reports over ``rtl/`` and the cover groups. The
testbenches, the ``dv/`` models and the macro models in ``rtl/macros/`` are
not counted. The target fails when line or branch coverage of the whole RTL
is below 90%, when a cover point or a cover group bin is never hit, when a
test has no data from the current build, when a line of the merged data
cannot be read, or when an exclusion is malformed or matches nothing.

Measurement
-----------

Testbench files and the macro models get no line or branch points
(``dv/coverage/coverage.vlt``), while the cover groups of
``dv/tb/hal_tb_cover.sv`` keep theirs. Points are summed over instances and
parameter sets, so a line counts as covered when any instance executed it.
The figures are:

============== ===============================================================
Figure         Counted
============== ===============================================================
lines          every source line inside a block that Verilator instruments,
               covered when any test executed it
branches       every arm of an ``if``, ``else if``, ``else`` (written or
               implied), ``case`` item and ``?:`` in procedural code
cover points   every ``HAL_COVER`` property, reached when it matched once
cover groups   every bin of the top-level cover groups, hit when sampled once
============== ===============================================================

Verilator counts cover group bins but returns 0 from ``get_coverage()`` and
ignores ``binsof``, so the bins are read from the data file and the groups
use plain crosses only.

Continuous assignments outside procedural blocks have no line point, and
concurrent assertions and cover properties are not lines. A failing test still
counts. Verilator runs get an error limit high enough that ``$error`` does not
stop them, because Verilator writes no data for a run that stops early. A
test that ends in ``$fatal`` writes no data and fails the coverage target.

Every report writes the following under ``build/coverage/``:

===================== ===================================================
File                  Contents
===================== ===================================================
``report.txt``        per-unit and per-file figures, uncovered lines and
                      untaken branches by file and line, every cover
                      group bin with its count
``merged.dat``        the merged coverage data
``coverage.info``     the same data in lcov form
``annotated/``        sources annotated with the count of each point
===================== ===================================================

``--only REGEX`` limits the report to matching tests, and ``--no-run``
reports over the data at hand without running the tests that lack it, which
then fail the target.

Exclusions
----------

``dv/coverage/exclusions.txt`` contains one exclusion per line: the file, a
line range (``first-last`` or one line) and the reason. A line or branch
whose line falls in the range is removed from both counts. Code may be
excluded only when no test can reach it in the shipped design:

- simulation-only checks under ``ifndef SYNTHESIS``,
- ``default`` arms of a fully decoded ``case`` and other arms that the
  design never selects, with the reason it cannot,
- parameter sets that no instance of ``hal_top`` uses.

Code that a test could reach but does not is never excluded. It is left
uncovered until a test is added.

Results
-------

The table below was measured with ``dv/coverage/run.py`` over the 94 unit
tests only, because the top-level testbench (``hal_tb``) could not be built
in Verilator. Its test process compiles to one C++ function of about 830,000
lines, and the compiler ran out of memory at 9.5 GB. No top-level test has
run in Verilator, so ``hal_top.sv`` is not in the table and ``make coverage``
fails until that testbench builds. Every unit test passed. The exclusions
remove 26 lines of the RAM wrappers.

========== ===================== =====================
Unit       Lines                 Branches
========== ===================== =====================
admin      1307 of 1394 (93.8%)  606 of 712 (85.1%)
arb        485 of 492 (98.6%)    226 of 231 (97.8%)
common     129 of 129 (100%)     48 of 48 (100%)
cq         426 of 426 (100%)     189 of 189 (100%)
ctrl       686 of 698 (98.3%)    291 of 314 (92.7%)
decode     304 of 304 (100%)     128 of 128 (100%)
dma        421 of 425 (99.1%)    212 of 214 (99.1%)
prp_sgl    848 of 894 (94.9%)    355 of 382 (92.9%)
total      4606 of 4762 (96.7%)  2055 of 2218 (92.7%)
========== ===================== =====================

Of the 63 cover points, 52 were reached. The following were not:
``slots_full_c`` and ``resume_c`` (``hal_admin_cmd``), ``read_write_race_c``
(``hal_admin_fw_if``), ``cmd_fifo_full_c`` and ``both_completions_c``
(``hal_admin_mbx``), ``fw_waits_for_mover_c`` (``hal_admin_move``),
``restore_two_c`` (``hal_features_ivc``), ``clear_queued_c`` and
``quiesce_drop_check_c`` (``hal_msix``), ``sweep_and_event_c``
(``hal_msix_coalesce``) and ``all_ids_used_c`` (``hal_dma_wr``).
