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
starts at a unit input port, which a unit run times against 40% of the period.
``make synth`` of the whole design was last run before the unit fixes above
(904,597 cells, worst slack -334 ps in the DMA read order FIFO, a path since
rebuilt) and has not been run again.
