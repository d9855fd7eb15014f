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
hal_prp_sgl    183,470  -180         ``rd_beat_i`` to ``u_d2h.seg_addr_q``
hal_dma        79,644   77           write request to ``wr_req_ready_o``
hal_be_port    48,320   111          ``ctx_i`` to ``u_dispatch``
============== ======== ============ =============================================

``hal_prp_sgl`` still misses the clock in the device-to-host chunker, where
the segment cursor is updated from the incoming read beat. It is listed in
``known_issues.list``, so ``make synth-units`` fails until that path is
shortened in the RTL.

Whole design
------------

Measured by ``make synth`` on the RTL of this tree. The cell count and area
include the RAM macros.

================================ ==============
Measure                          Value
================================ ==============
cells                            915,906
area                             235,182.8 um2
RAM macros                       346
RAM macro area                   98,628.4 um2
worst setup slack                -258.2 ps
total negative setup slack       -62,167.8 ps
================================ ==============

The failing endpoints fall into the blocks below, as listed by
``build/synth/top/summary.txt``. A path is counted in the block where it
starts and in the block where it ends, and ``(ports)`` stands for the ports
of ``hal_top``.

============================ ============ ========= =================================================
Block                        Slack (ps)   Endpoints Worst path
============================ ============ ========= =================================================
``u_prp_sgl.u_walk``         -258.2       512       ``walk_q[0]`` to ``walk_q[0]`` (50 cells)
``u_cq.u_post``              -132.2       13        ``pick_cq_q`` to ``u_drain_arb.mask_q``
``u_prp_sgl.u_h2d``          -65.3        48        ``stage_fn_q`` to ``cursor_q``
``u_arb``                    -42.5        6         ``sel_ptr_q`` to ``onehot_q``
``u_sq_fetch.u_issue``       -41.9        16        port ``pcie_bme_i`` to ``base_q``, ``size_q``, ``index_q``
``u_tag_ctx.u_ctx_walk``     -34.3        7         ``read_row_q`` to ``u_prp_sgl.u_walk.walk_q``
============================ ============ ========= =================================================
