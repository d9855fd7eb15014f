Mutation testing
================

Forty-two one-line faults are planted, one at a time, in copies of the unit
RTL, and each copy is run against a unit test. Thirty are drawn across the
units of the first release, and four each in ``hal_fdp``, ``hal_hmb`` and
``hal_pi``. Rows 16 and 6 left the table when their lines were gone, and
rows 45 and 46 replaced them. These are deliberate test bugs. They are never
applied to the product sources, and no switch in the RTL enables them. A
fault that makes its test fail is killed. A fault that every test of its
unit lets pass has survived and shows a gap in the tests.

Drawing the table
-----------------

``dv/mutants/draw.py`` lists the candidate lines of each unit (the files of
``rtl/<unit>/<unit>.f`` without packages), draws lines from them with
``shuf`` and writes ``dv/mutants/mutants.tsv``. Comments, declarations, loop
headers, assertion macros, ``ifndef SYNTHESIS`` blocks and reset conditions are
not candidates, and neither is a line whose text occurs twice in its file. A
line is control when it holds a condition (``if``, ``case``, ``?``, a
comparison or ``&&``/``||``) or assigns a valid, ready, state, count, enable,
request or grant signal. Every other candidate is data.

Each unit has a fixed share of the rows, and half of the rows are control
lines. The first seven units share 30 rows. The script had no share for a
unit added later, so ``fdp`` was given 4 rows, half of them control, and
later units get the same.

======== ====== =======
unit     rows   control
======== ====== =======
admin    5      3
prp_sgl  5      2
ctrl     4      2
dma      4      2
cq       4      2
arb      4      2
decode   4      2
fdp      4      2
hmb      4      2
pi       4      2
======== ====== =======

The random source of ``shuf`` is a byte stream made from a fixed seed and the
unit and kind, so a draw is repeatable and a change in one unit does not move
the draw of another. The fault of a line is the first operator of this list
that applies to it, at its first place outside a bit select or a cast width.

=========================== ====================================================================
operator                    change
=========================== ====================================================================
eq-to-ne, ne-to-eq          ``==`` and ``!=`` swapped
lt-to-le, le-to-lt          ``<`` becomes ``<=`` and back (comparisons only)
gt-to-ge, ge-to-gt          ``>`` becomes ``>=`` and back
and-to-or, or-to-and        ``&&`` and ``||`` swapped
plus-one-to-minus-one       ``+ 1`` becomes ``- 1``, and the reverse
invert-if                   ``if (x)`` becomes ``if (!(x))``
drop-not, drop-invert       a ``!`` or ``~`` is removed
one-to-zero, zero-to-one    ``1'b1`` and ``1'b0`` swapped
drop-or-term, drop-and-term the term after a binary ``|`` or ``&`` is removed
plus-to-minus               a binary ``+`` becomes ``-``
next-to-current             ``x_d`` becomes ``x_q`` on the right of ``<=``, where ``x_q`` exists
=========================== ====================================================================

A row holds the id, unit, file, line number, kind, operator, old text, new
text and the test that is most likely to catch the fault. The test is taken
from the unit's ``tests.list``, from the testbench closest to the module of
the file, preferring a test whose name shares a word with the line. A unit
without a test list gets ``pending``, and the next draw fills it in.

Rows are found by file and old text. The line number only picks among equal
lines. The table is committed before its rows are run. A later draw removes a
row only when its line is gone or it did not build (the row stays as a
``#removed`` comment so that it is never drawn again), and it draws new rows
only to refill the share of that unit and kind. Rows are never rewritten,
except that a row's line number follows its line when another change moves
it, with the same old and new text.

Running
-------

``dv/mutants/run.py`` copies ``rtl/`` and ``dv/`` into ``build/mutants/<id>/``,
replaces the old line in the copy and runs the row's test with the
testbench's own cycle watchdog. ``--sim`` selects the simulator. The default
compiles the testbench in the run itself, which takes seconds. With
``--sim verilator`` each testbench is built first, which takes minutes for
the larger ones. When a run without a build step fails, the testbench of the
planted copy is linted with Verilator, and a lint error makes the row
no-build instead of killed. The old text must be found exactly once (among
equal lines, within 60 lines of the recorded number). The outcome is one of
these:

========= ============================================================
status    meaning
========= ============================================================
killed    the test failed (error, failed assertion or the cycle watchdog)
survived  the row's test and every other test of the unit passed
no-build  the copy does not compile, which is not a kill
timeout   the wall-clock limit ended the build or the run, which is not a kill
error     the old text or the test was not found
========= ============================================================

When the row's test passes, the other tests of the unit run on the same copy,
followed by the unit's tests in ``dv/mutants/tests/tests.list``, and the first
that fails is recorded as the test that catches the fault. Results go to
``dv/mutants/results.tsv`` (id, status, test) and never into the drawn table.

``make mutants`` runs ``python3 dv/mutants/run.py --enabled --jobs
$(JOBS)``, which takes the rows of the units named in
``dv/mutants/enabled.list``. A unit is listed once its own tests pass. Rows
run in parallel, and a row that survived in ``dv/mutants/results.tsv`` starts
first, because it meets every test of its unit. The closing line counts
killed rows as passed and every other outcome as failed. A survivor needs a
new test or an equivalence proof. At most two survivors can be waived in
``dv/mutants/waivers.list``, one line each with the id and the reason. Single
rows run with ``--id N`` and whole units with ``--unit NAME``.

Added tests
-----------

These tests are in ``dv/mutants/tests/tests.list`` and pass in both simulators on the current RTL.

====================== =============================================================================================================
test                   check
====================== =============================================================================================================
arb_pick_hold          ``hal_arb`` forms and presents a pick while ``pick_ready_i`` is low, and holds it unchanged until it is taken
dma_wr_bulk_order      ``hal_dma_wr`` serves its two bulk clients in strict alternation while both request, under AW and W stalls
decode_reset_handshake ``hal_decode`` keeps every ready and valid output low while ``rst_ni`` is low, with entries and tags offered
admin_first_access     a firmware access issued as reset ends takes as many cycles as the same access later and as every other register
admin_access_handshake ``hal_admin_mbx`` and ``hal_admin_move`` answer only an access they are given, and the first one after reset takes as long as a later one
prp_sgl_abort_bound    the ``abort`` test of ``tb_hal_prp_sgl``, in which at most 65 packets of a tag may leave after its ``h2d_abort``
====================== =============================================================================================================

``admin_first_access`` instantiates ``hal_admin`` with its other inputs idle.
After each of four resets it issues one access in the first cycle: reads of
``FW_MBX_STATUS`` and ``FW_MOVE_STATUS`` (AR handshake to RVALID) and writes
of ``FW_MBX_CPL_TAG`` and ``FW_MOVE_TAG`` (the later of the AW and W
handshakes to BVALID). The same access is repeated 10 to 30 cycles later.
Every latency must be equal, because the firmware slave completes every
register access in the same number of cycles, the first after reset
included. Both reads must also return the same value.

``admin_access_handshake`` drives the access ports of the mailbox and the
move block directly, the way the firmware interface does, with valid held
until done. It fails when ``access_done_o`` is asserted while
``access_valid_i`` is low, and compares the latency of an access with that of
the same access 5 to 20 cycles later. Two of its four resets start an access
in the first cycle after reset. At the ports of ``hal_admin`` neither block
can show these faults, because the firmware interface starts no access before
the second clock after reset and ignores a done outside an access.

``prp_sgl_abort_bound`` instantiates the unit testbench and counts the
back-end packets of each tag after its abort. Chunks not yet read are
discarded at the abort, so only the 64 chunks in flight and one read issued in
the abort cycle can still leave. On the current RTL at most 4 packets leave
after an abort (3 in one simulator, 4 in the other).

Results
-------

The table below gives the last result of each row. Rows 1 to 36 were first
taken from the run of ``python3 dv/mutants/run.py
--enabled --jobs 2`` with the default simulator on the RTL of the first
release, with its seven units enabled. It ended with 30 passed and 0 failed
and took 5 minutes 39 seconds. Row 22 is waived and counts as passed. The
four ``cq`` rows were run again with ``--unit cq`` after assertions were
added to ``hal_cq_store``, with the same results.

Rows 37 to 40 were run with ``python3 dv/mutants/run.py --unit fdp --jobs 2``
in the default simulator, on a tree with ``hal_fdp`` and its unit tests in
which all 18 tests of ``dv/unit/fdp`` had passed in both simulators. The run
ended with 4 passed and 0 failed in 15 seconds, and ``fdp`` was then added
to ``dv/mutants/enabled.list``. The rows of the other units were not run
again on that tree.

The four ``dma`` rows were run again with ``python3 dv/mutants/run.py --unit
dma --jobs 1`` in the default simulator after the DMA gained its fifth read
and write client, and all four were killed. Row 16 is now caught by
``dma_random``, whose testbench checks that a waiting bulk write is served
before any other bulk client is served twice. After the write path's
priority for CQ entries and MSI-X messages was bounded, the line of row 16
was gone, so the row left the table and ``dv/mutants/draw.py`` drew row 45
in its place, a control line of ``hal_dma_wr``. Row 45 (``burst_active_q``
ORed into the write beat ready) survived its first run with ``--id 45``. The
DMA testbench then gained a check that ``wr_beat_ready_o`` is high only for
beats of an accepted request, as the unit's interface rule states, and the
second run with the same command killed it in ``dma_retire``.

Rows 41 to 44 were first run with ``python3 dv/mutants/run.py --unit hmb
--jobs 2`` in the default simulator on the unit tests of ``dv/unit/hmb``.
Row 42 was killed and rows 41, 43 and 44 survived. Two unit tests were then
added, ``hmb_unit_reset_pulse`` (with a second seed) and
``hmb_unit_reset_values``, and all 18 tests of the unit passed in both
simulators on the current RTL. The second run of the same command, with row
43 waived, ended with 4 passed and 0 failed. The ``hmb`` unit is in
``dv/mutants/enabled.list``, and the rows of the other units were not run
again.

The protection information changes reached the decoder, the PRP and SGL
engines, the back-end port, the tag context, the admin configuration and
``hal_pkg``, and the line of row 6 in ``hal_prp_walk`` was gone. The next
draw took row 6 off the table, drew row 46 in its place (a control line of
``hal_h2d_mover``) and drew rows 47 to 50 for ``hal_pi``, all four in
``hal_pi_h2d``. The table was committed before any of them ran. The rows of
``admin``, ``prp_sgl``, ``dma``, ``decode`` and ``fdp`` were then run with
``python3 dv/mutants/run.py --unit prp_sgl --unit decode --unit dma --unit
admin --unit fdp --jobs 3`` in the default simulator, which took 5 minutes 5
seconds on a loaded machine. All 22 were reported killed, but rows 7 and 10
were caught by ``prp_sgl_meta``, which then failed on the unchanged RTL in
both simulators, as did its second seed, because the merged testbench gave the
walker's descriptor tests metadata buffers that its own model of the metadata
writes did not cover. Both tests were listed as known failures for that run,
so ``run.py`` skipped them, and the testbench was fixed afterwards. Rows 7 and 10 and the rows of
``ctrl``, ``cq``, ``arb`` and ``hmb`` were then run with ``python3
dv/mutants/run.py --id 7 --id 10 --unit ctrl --unit cq --unit arb --unit hmb
--jobs 2``, in 3 minutes 8 seconds. Rows 7 and 10 were killed by
``prp_sgl_abort_bound`` again, every other row was killed, and rows 22 and 43
stay waived. Every test that killed a row in these two runs passed on the
unchanged RTL in both simulators.

The rows of ``hal_pi`` were drawn before the unit had a test list of its
own, so their test was ``pending``. Once its unit testbench (``dv/unit/pi``)
and 16 tests were in the tree, the next draw filled in
``pi_unit_meta_poison`` for rows 47 and 49 and ``pi_unit_writes`` for rows
48 and 50, and changed nothing else. The 16 tests passed in both simulators,
and ``python3 dv/mutants/run.py --unit pi --jobs 2`` in the default
simulator killed all four rows in 8 seconds, after which ``pi`` was added to
``dv/mutants/enabled.list``. Row 47 stores the metadata bytes of data beats
and takes the guard of metadata beats, and the scoreboard saw wrong metadata
and poison. Row 48 raises a protection error while ``rst_ni`` is low and up
to the first clock after it, and the scoreboard saw an error for a tag that
expected none. Rows 49 and 50 mark every output beat as a metadata chunk or
as not written, which the assertion ``out_clean_a`` of ``hal_pi_h2d`` and
the scoreboard both catch.

The last run of every enabled unit, ``python3 dv/mutants/run.py --enabled
--jobs 3`` in the default simulator with ``pi`` enabled, ended with 42 passed
and 0 failed in 5 minutes 22 seconds on a loaded machine. Rows 22 and 43 are
the two waived rows, and every other row was killed by the test in the
table below. No run used ``--sim verilator``.

== ======= ====================== ======= ===================== ======= ======================
id unit    file                   kind    operator              status  caught by
== ======= ====================== ======= ===================== ======= ======================
1  admin   hal_admin_cfg.sv:134   control eq-to-ne              killed  admin_admin
2  admin   hal_power.sv:135       control or-to-and             killed  admin_power
3  admin   hal_admin_mbx.sv:197   control zero-to-one           killed  admin_access_handshake
4  admin   hal_admin_move.sv:174  data    zero-to-one           killed  admin_access_handshake
5  admin   hal_admin_cmd.sv:223   data    plus-to-minus         killed  admin_admin
7  prp_sgl hal_h2d_mover.sv:761   control invert-if             killed  prp_sgl_abort_bound
8  prp_sgl hal_h2d_mover.sv:598   data    next-to-current       killed  prp_sgl_prp_sweep
9  prp_sgl hal_h2d_mover.sv:830   data    zero-to-one           killed  prp_sgl_prp_sweep
10 prp_sgl hal_h2d_mover.sv:755   data    one-to-zero           killed  prp_sgl_abort_bound
12 ctrl    hal_ctrl.sv:531        control eq-to-ne              killed  ctrl_fatal
13 ctrl    hal_ctrl.sv:497        data    zero-to-one           killed  ctrl_enable
15 dma     hal_dma_rd.sv:449      control zero-to-one           killed  dma_reset
17 dma     hal_be_dispatch.sv:102 data    zero-to-one           killed  be_port_random
18 dma     hal_dma_wr.sv:232      data    zero-to-one           killed  dma_write_rate
19 cq      hal_cq_list.sv:125     control and-to-or             killed  cq_stress
20 cq      hal_cq_list.sv:119     control invert-if             killed  cq_stress
22 cq      hal_msix.sv:339        data    zero-to-one           waived  none
23 arb     hal_arb.sv:350         control or-to-and             killed  arb_pick_hold
24 arb     hal_sq_fetch.sv:558    control zero-to-one           killed  sq_fetch_basic
25 arb     hal_arb_fn.sv:322      data    minus-one-to-plus-one killed  arb_fn_weights
26 arb     hal_arb.sv:457         data    minus-one-to-plus-one killed  arb_stress
27 decode  hal_decode.sv:318      control ne-to-eq              killed  decode_random
28 decode  hal_tag_join.sv:168    control or-to-and             killed  tags_traffic
32 ctrl    hal_qstate.sv:182      data    one-to-zero           killed  ctrl_rst_mid_traffic
33 cq      hal_cq_post.sv:133     data    plus-to-minus         killed  cq_stress
34 decode  hal_decode.sv:154      data    zero-to-one           killed  decode_reset_handshake
35 decode  hal_tag_quota.sv:75    data    next-to-current       killed  tags_traffic
36 ctrl    hal_qstate.sv:445      control eq-to-ne              killed  ctrl_doorbell
37 fdp     hal_fdp_source.sv:296  control invert-if             killed  fdp_shapes
38 fdp     hal_fdp_source.sv:320  control or-to-and             killed  fdp_shapes
39 fdp     hal_fdp_source.sv:173  data    one-to-zero           killed  fdp_shapes
40 fdp     hal_fdp_regs.sv:201    data    one-to-zero           killed  fdp_registers_random
41 hmb     hal_hmb_set.sv:362     control or-to-and             killed  hmb_unit_reset_pulse
42 hmb     hal_hmb_set.sv:465     control eq-to-ne              killed  hmb_unit_reset
43 hmb     hal_hmb_issue.sv:393   data    zero-to-one           waived  none
44 hmb     hal_hmb_regs.sv:65     data    zero-to-one           killed  hmb_unit_reset_values
45 dma     hal_dma_wr.sv:152      control and-to-or             killed  dma_retire
46 prp_sgl hal_h2d_mover.sv:653   control and-to-or             killed  prp_sgl_prp_sweep
47 pi      hal_pi_h2d.sv:201      control invert-if             killed  pi_unit_meta_poison
48 pi      hal_pi_h2d.sv:344      control zero-to-one           killed  pi_unit_writes
49 pi      hal_pi_h2d.sv:299      data    zero-to-one           killed  pi_unit_meta_poison
50 pi      hal_pi_h2d.sv:300      data    zero-to-one           killed  pi_unit_writes
== ======= ====================== ======= ===================== ======= ======================

Rows 7 and 10 survived the unit tests of ``prp_sgl``, because its ``abort``
test accepts any packet count up to the whole transfer. Both are caught by
``prp_sgl_abort_bound``.

Rows 3 (``simple_done_q`` of ``hal_admin_mbx``) and 4 (``seen_q`` of
``hal_admin_move``) change the reset value of a flop that is loaded on every
clock from the access inputs. At the ports of ``hal_admin`` they cannot be
seen, because ``hal_admin_fw_if`` starts no access before the second clock
after reset, and ``admin_first_access`` passes on both planted copies. At the
ports of the two blocks they can. Row 3 asserts ``access_done_o`` in the first
cycle after reset without an access, and row 4 ignores an access offered in
that cycle and then never completes it. ``admin_access_handshake`` catches
both, so row 4 no longer needs its waiver.

Row 22 (``open_q`` of ``hal_msix``) is waived in ``dv/mutants/waivers.list``.
The flop is reloaded on every clock from the function state, and no vector is
owed before the first clock after reset, so no port can differ.

Row 41 lets an enable whose list read saw a reset of function 0 go on to
the event state when ``reset_i`` is low again at the decide step. No event
is raised, because the commit still sees the abort, but the dropped enable
is answered only after ``evt_ready_i`` has been high. In
``hmb_unit_reset_pulse`` a ``reset_i`` pulse of 1 to 5 cycles starts and ends
inside a list read of 150 cycles while ``evt_ready_i`` is low. The test
expects the answer with drop set within 2,000 cycles, no event, the buffer
disabled and the record kept, and on the planted copy the answer never came.

Row 44 resets HMNAR to one. ``hmb_unit_reset_values`` reads every readable
``FW_HMB_*`` register after ``rst_ni`` and expects zero, and it failed on
``FW_HMB_CONFIG``. ``FW_HMB_RELEASE`` is write-only and is not read. The test
then enables with HMNARE set while HMNAR is clear and checks that HMNARE
reads 0 in ``attr_o`` and in ``FW_HMB_STATE``. That part cannot see the
fault alone, because the write of HMMAXD that an enable needs also writes
HMNAR.

Row 43 (``close_q`` of ``hal_hmb_issue``) is waived in
``dv/mutants/waivers.list``. The flop is loaded from ``close_i`` on every
clock, and it is used only together with HMNARE in effect, which is low from
``rst_ni`` until an enable commits, so no port of ``hal_hmb`` can differ.
An equivalence run of the planted copy against the RTL at the ports of
``hal_hmb`` with eqy was stopped after 10 minutes with 308 partitions proved
and most still to run, so the row has no proof.

Rows 11 (no build), 14, 21, 29, 30 and 31 (lines gone) left the table and
were replaced by rows 32 to 36.

The drawn test of rows 37 to 39, ``fdp_registers_random``, passed on each of
them, because it starts no status job. ``fdp_shapes`` failed on all three.
Row 37 clears the kept lanes of each status beat instead of the others, so
header and descriptor bytes read zero. Row 38 makes the output register
take a beat only while it is empty and ``rd_ready_i`` is high, and the test
saw beats outside a job and a completion ahead of its last beat. Row 39
loads a job without its first-beat flag, and NRUHSD read zero.

Row 40 changes the expression of the assertion ``rows_bounded_a`` in
``hal_fdp_regs`` itself, so the assertion fails in the first cycle of any
test. It is killed by that assertion and says nothing about the checks of
the outputs.
