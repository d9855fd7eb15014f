Synthesis
=========

The whole design is synthesized and timed by ``make synth``, with ``hal_top``
as the top and ``rtl/hal_top.f`` as the file list. ``make synth-units``
synthesizes each unit on its own from its area's file list, with the same
constraints, to find the failing paths of one unit in minutes. Failing paths
are fixed in the RTL. The clock is never relaxed to meet them. The command
lines are kept in ``tools/`` and described in ``tools/README.rst``.

Flow
----

Both targets map to the ASAP7 7.5-track RVT cells at the slow corner (the
NLDM Liberty files that the platform names for its WC corner), without the
cells on the platform's dont-use list. ``SYNTHESIS`` is defined, so the
assertion macros are empty. Every macro placed by ``hal_ram_1p`` or
``hal_ram_1r1w`` is kept as a black box and timed by its own Liberty file.
The simulation models in ``rtl/macros.f`` are not read. Registers keep the
polarity of the RTL, because equivalence checking pairs them by name.

Signals read by four or more register or macro pins get their buffer trees
during synthesis. Other high-fanout nets are left unbuffered for the router,
so the timing of the netlist is somewhat pessimistic. No placement exists at
this step, and wire loads are estimated from the area.

Each run writes the following under ``build/synth/top/hal_top/`` (or
``build/synth/units/<unit>/``):

=============== ======================================================
File            Contents
=============== ======================================================
``<top>.v``     gate netlist
``timing.rpt``  the three worst setup endpoints, one full path each
``area.rpt``    cell count and area per cell type
``results.txt`` cell count, worst and total negative setup slack
``synth.log``   the full log of the run
=============== ======================================================

``build/synth/*/summary.txt`` contains one line per run and its three worst
paths. A target fails when a run does not finish cleanly, when an SDC command
is not applied, when synthesis relaxes the clock, when a report is missing or
cannot be parsed, or when the worst setup slack of any run is negative. Hold
is not timed by synthesis. The minimum delays are for the router.

Constraints
-----------

``syn/constraints.sdc`` applies to the top and to every unit.

====================== =================== ===========================================
Constraint             Value               Reason
====================== =================== ===========================================
clock ``clk_i``        2778 ps (360 MHz)   one clock for every port and unit
input delay, maximum   833.4 ps            30% of the period for logic outside
input delay, minimum   0 ps                hold met with no delay outside
output delay, maximum  833.4 ps            30% of the period for logic outside
output delay, minimum  0 ps                hold met with no delay outside
false path             from ``rst_ni``     asynchronous, synchronized in ``hal_rst_sync``
====================== =================== ===========================================

Note that a unit run times a path from an input port to an output port
against 40% of the period. Inside ``hal_top`` most unit ports are driven or
read by registers, so the unit results are pessimistic at the unit borders.

Results
-------

Measured by ``make synth-units`` on the RTL of this tree. Slack is the worst
setup slack of the netlist at 2,778 ps.

============== ======== ============ =============================================
Unit           Cells    Slack (ps)   Worst path
============== ======== ============ =============================================
hal_ctrl       16,957   528          ``asqs_q`` to ``aq_cfg_o``
hal_qstate     192,699  73           ``qop_i`` to ``cq_attach_q``
hal_arb        17,388   105          ``sel_limit_q`` to ``onehot_q``
hal_sq_fetch   31,648   157          ``fn_quiesce_i`` to ``u_issue``
hal_decode     7,325    622          ``cc_mps_i`` to ``s2_seg0_q``
hal_tag_ctx    127,413  132          ``u_quota.below_q`` to ``u_quota.headroom_q``
hal_cq         53,645   118          ``pcie_bme_i`` to ``ctx_rd_tag_o``
hal_msix       40,249   99           ``bar_req_i`` to ``u_pick.mask_q``
hal_admin      40,928   436          ``u_fw_if.addr_q`` to ``u_cfg``
hal_features   56,281   284          ``npss_i`` to ``ic_saved_q``
hal_power      2,446    528          ``hctm_i`` to ``u_thermal.count2_q``
hal_prp_sgl    204,841  55           ``move_req_valid_i`` to ``u_walk.u_pending``
hal_dma        79,644   77           write request to ``wr_req_ready_o``
hal_be_port    48,320   111          ``ctx_i`` to ``u_dispatch``
============== ======== ============ =============================================

The device-to-host chunker updates its segment cursor from registers, and
the walker, the host-to-device mover and the admin mover register their
context and cursor inputs before the arithmetic that used them, so
``hal_prp_sgl`` meets the clock. Its row above is from ``make synth-units``
with ``SYNTH_UNITS=hal_prp_sgl=prp_sgl`` on the merged RTL. Its worst path
starts at a unit input port, which a unit run times against 40% of the
period.

Whole design
------------

Measured by ``make synth`` on the RTL of this tree. The cell count and area
include the RAM macros.

================================ ==============
Measure                          Value
================================ ==============
cells                            945,915
area                             239,842.6 um2
RAM macros                       358
RAM macro area                   99,617.3 um2
worst setup slack                -232.1 ps
total negative setup slack       -16,456.7 ps
================================ ==============

The failing endpoints fall into the paths below, as listed by
``build/synth/top/summary.txt`` and the failing section of the log. They
are listed in ``known_issues.list``.

=================================================== ============ ==========
Path                                                Slack (ps)   Endpoints
=================================================== ============ ==========
``u_tag_ctx.u_ctx_be`` read row to                  -232.1       59
``u_be_port.u_dispatch.outstanding_q``
``u_prp_sgl.u_admin.moved_q`` to ``u_stage``        -52.9        13
``u_qstate.u_pointer.commit_count_q`` to            -50.5        284
``u_arb`` credits, and ``fn_credit_q`` to
``sel_start_q``
``u_tag_ctx.u_quota.below_q`` to ``headroom_q``     -9.1         24
=================================================== ============ ==========

The worst paths moved between runs of ``make synth`` on this branch, also
where the RTL on the path had not changed. The five runs before this one had
worst setup slacks of -258.2 ps, -525.7 ps, -193.6 ps, -360.2 ps and -157.5
ps, on the RTL of earlier merges. Four paths of those runs were shortened in
the RTL: the drain pick of ``hal_cq_post`` (-132.2 ps), the rotation start
of ``hal_arb`` (-42.5 ps), bus master enable in front of the fetch retry
select of ``hal_sq_fetch`` (-41.9 ps), and the read-outstanding count of the
back-end dispatch, which was taken through a ripple-carry adder behind the
send decision (-525.7 ps, then -63.5 ps with both sums formed ahead of that
decision, and -232.1 ps in this run). The first three do not fail in this
run. Two paths of the earlier runs do not fail in this run either, without a
change made for them: the arbiter's queue range (``sel_limit_q`` to
``onehot_q``, -194.9 ps) and the back-end read FIFO pointer into the
device-to-host chunker (-360.2 ps).

Layout
------

``make pnr`` lays out units one at a time in the stock ASAP7 flow of
OpenROAD-flow-scripts (``$FLOW_HOME``, by default ``/opt/orfs/flow``) and then
runs the synthesized netlist of ``hal_top`` in the simulator. The whole
design, at over 900,000 cells, is far more than one run of the flow can take
on the build machine, so only the units in the results table below are laid
out. The target is not part of CI, and it reads the netlist that
``make synth`` left in ``build/synth/top/hal_top/``.

Every unit is run from the same two files: ``syn/config.mk``, which holds the
flow's variables, and ``syn/constraints.sdc``, which is also the synthesis
constraint file. The unit is named by ``DESIGN_NAME``, which selects its
area's file list and its core utilization, and ``make pnr`` runs the units
of ``PNR_UNITS`` (by default every unit of the results table but
``hal_admin``), two at a time with three threads each. Each run goes through these steps
under ``build/pnr/<unit>/``:

#. synthesis from the flow's variables, with ``SYNTHESIS`` defined, the RAM
   macros as black boxes and the register polarity of the RTL
#. the stock flow from floorplan to the merged GDS, with the macros placed
   as blocks
#. timing of the routed design with extracted parasitics at the WC corner
   (slow cells, 0.63 V, 100 C) and the BC corner (fast cells, 0.77 V, 25 C),
   a count of signal nets without wires, a wiring check and a design rule
   check of the routed design
#. an equivalence check of the routed netlist against a reference written
   from the unit's RTL, with the macros compared at their pins
#. a check of the reports, which fails when a section is missing or a line
   cannot be parsed

A unit passes when every signal net is routed, the router and the final
check report no design rule violation, setup and hold slack are not negative
at either corner, and the equivalence check ends with a proof. Flow settings
that differ from the platform's defaults are listed below.

=========================== ================= =========================================
Variable                    Value             Reason
=========================== ================= =========================================
``CORNERS``                 ``WC BC``         setup and hold at both corners
``CORE_UTILIZATION``        20 to 40 %        units with many ports for their logic
                                              get a larger die, so that every pin fits
``PLACE_PINS_ARGS``         every track       the same, for the pin count
``MACRO_PLACE_HALO``        2 um              room for the macro pins
``GDS_ALLOW_EMPTY``         ``fake.*``        the macros have no layout
``ADDITIONAL_LEFS``         copies of the     the register-file abstracts leave M4
                            macro LEF files,  open between their edge pins and their
                            each obstructed   supply stripes, where the router's vias
                            layer blocked     on the pins break the spacing rules
                            over the whole
                            macro
=========================== ================= =========================================

Measured by ``make pnr`` on the RTL of this tree, and by ``make pnr-units``
with ``PNR_UNITS`` naming the unit for ``hal_admin``, ``hal_msix`` and
``hal_features``. Cells are the placed standard cells without taps and
fillers, and slacks are in ps at 2,778 ps. The rows of ``hal_power``,
``hal_msix`` and ``hal_features`` were measured before ``hal_power`` dropped
host requests of the current power state and before ``hal_msix_send`` and
``hal_features_device`` were split off, and have not been run again.

============== ======= =========== ============ =========== ========= ========= ======== ========
Unit           Cells   Cell area   Macros       Die (um)    Setup WC  Setup BC  Hold WC  Hold BC
                       (um2)       (um2)
============== ======= =========== ============ =========== ========= ========= ======== ========
hal_power      4,407   515.5       none         47.3x47.3   701.7     922.0     41.0     14.6
hal_decode     13,477  1,547.4     none         62.8x62.8   808.8     1,073.1   42.8     11.2
hal_ctrl       20,805  2,783.4     none         83.0x83.0   856.0     1,429.6   74.5     24.8
hal_arb        22,700  2,704.7     none         79.6x79.6   486.1     1,061.6   61.8     18.9
hal_admin      73,142  9,177.0     22, 3,449.5  161.1x161.1 445.9     795.4     28.9     21.9
hal_msix       52,367  6,838.7     9, 2,528.1   149.9x149.9 206.3     746.3     69.0     31.5
hal_features   74,955  10,682.7    none         155.6x155.6 672.1     1,360.9   80.2     30.8
============== ======= =========== ============ =========== ========= ========= ======== ========

In every run of the table all signal nets are routed, the router and the
final check find no violation, and the routed netlist is proved equal to the
RTL. ``hal_sq_fetch`` (32,131 cells and 16 register-file macros) was tried
twice and still had router violations, 1,223 at 40% core utilization and
1,560 at 25%, so it is listed in ``known_issues.list`` and left out of the
default units. Both runs, and a first run of ``hal_msix`` with 922
violations, were made before the macro abstracts were read with full
obstructions. ``hal_qstate`` (197,306 cells and six register-file macros
after synthesis) routes with every net routed and no violation from the
router or the final check, and at 277,223 placed cells on a die of 283.4 um
a side it has a setup slack of 85.9 ps at WC and 1,089.4 ps at BC and a hold
slack of 68.5 ps at WC and 21.2 ps at BC, by ``make pnr-units`` with
``PNR_UNITS=hal_qstate``. Its detailed routing was stopped when the build
machine ran out of memory, so the flow was continued from its saved global
route with the same inputs and the report and equivalence steps were run by
hand as ``make pnr-units`` runs them. The equivalence check of that run had
not ended when this was written, so the unit is not in the table and not
among the default units. A first ``hal_qstate`` run, before the full
obstructions, ended with 745 router violations at the pins of its macros.
``hal_prp_sgl`` has not been laid out, and neither have ``hal_tag_ctx``,
``hal_cq``, ``hal_dma`` and ``hal_be_port``.

The equivalence check runs in the mode in which every power-up state of the
netlist must act as one of the RTL's, with registers free to be merged or
moved and ``clk_i`` as the only clock. Because the reset is a port of each
unit and is false-pathed, the deassertion of the reset is not timed.

The synthesized netlist of ``hal_top`` runs the top-level test
``enable_identify`` in the simulator with the platform's functional cell
models and the macro models of ``rtl/macros.f``, with delays off. A second
testbench, ``dv/gate/hal_gate_reset_tb.sv``, starts the same netlist with
every register unknown, holds the reset for 16 cycles, and then checks for
64 cycles that no valid, ready, interrupt, done or request output is unknown.
Both runs pass with the netlist of the ``make synth`` run before the last
merge (worst slack -157.5 ps), and have not been run on the netlist above.
