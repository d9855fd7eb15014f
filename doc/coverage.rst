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
is below 90%, when a cover point or a cover group bin is never hit and is not
listed in ``dv/coverage/unreached.txt`` with its reason, when a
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

The table below was measured by ``make coverage`` in ``.ci/run`` on a clean
clone of the release RTL, over the data of its ``make test`` run with every
test of ``dv/tests.list`` in Verilator. Every test wrote its data file except
``thermal_smart_counters``, which exceeded the runner's time limit in
Verilator and is listed in ``known_issues.list``. Failing tests count. The
exclusions remove 26 lines of the RAM wrappers.

========== ===================== =====================
Unit       Lines                 Branches
========== ===================== =====================
admin      1377 of 1444 (95.4%)  662 of 735 (90.1%)
arb        650 of 654 (99.4%)    268 of 270 (99.3%)
common     170 of 176 (96.6%)    66 of 66 (100%)
cq         570 of 570 (100%)     261 of 261 (100%)
ctrl       679 of 681 (99.7%)    314 of 320 (98.1%)
decode     387 of 387 (100%)     156 of 156 (100%)
dma        496 of 500 (99.2%)    240 of 242 (99.2%)
prp_sgl    1145 of 1178 (97.2%)  466 of 482 (96.7%)
total      5474 of 5590 (97.9%)  2433 of 2532 (96.1%)
========== ===================== =====================

Every one of the 88 cover group bins was hit, and 75 of the 76 cover points
were reached. The one missed, ``set_with_fw_write_c`` of
``hal_features_store`` (a Set Features and a firmware write of the same
function in one cycle), failed that ``make coverage`` run, and the unit test
``admin_set_meets_fw_write`` was added for it after the run. The next
clean-clone run of ``.ci/run``, with that test, gave the same line and
branch figures and reached all 76 cover points. The table below
gives the unit tests that reach the points that no top-level test reaches.
Each count is the number of cycles in which the point held, read from the
data file of the test's own Verilator run by ``dv/run_tests.py`` (seed 1).
Each test also passed in the simulator.

=========================== ====================== ============================ =====
cover point                 module                 test                         count
=========================== ====================== ============================ =====
``slots_full_c``            ``hal_admin_cmd``      ``admin_delete_slots``       99
``resume_c``                ``hal_admin_cmd``      ``admin_delete_slots``       1
``cmd_fifo_full_c``         ``hal_admin_mbx``      ``admin_mailbox_full``       239
``both_completions_c``      ``hal_admin_mbx``      ``admin_completion_meet``    10
``read_write_race_c``       ``hal_admin_fw_if``    ``admin_read_write_race``    1
``fw_waits_for_mover_c``    ``hal_admin_move``     ``admin_read_during_move``   63
``restore_two_c``           ``hal_features_ivc``   ``admin_restore_many``       2
``set_with_fw_write_c``     ``hal_features_store`` ``admin_set_meets_fw_write`` 1
``sweep_and_event_c``       ``hal_msix_coalesce``  ``msix_sweep_event``         1
``flight_full_c``           ``hal_d2h_setup``      ``prp_sgl_flight_full``      1491
``pending_full_c``          ``hal_fdp_source``     ``fdp_completion_hold``      377
``beat_after_completion_c`` ``hal_fdp_xlate``      ``be_port_fdp_early_cpl``    3657
``release_at_data_end_c``   ``hal_fdp_xlate``      ``be_port_fdp_early_cpl``    1055
=========================== ====================== ============================ =====

The two points of ``hal_fdp_xlate`` need a back end that completes an update
before it has taken all of the update's data. The back-end model of the
top-level testbench does not do that, so no top-level test reaches them.

``dv/coverage/unreached.txt`` lists no point, and ``make coverage`` fails on
any unreached point or bin that is not listed there.
