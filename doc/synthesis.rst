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

Measured by ``make synth-units`` (and ``make synth`` for ``hal_top``) on the
RTL of the current tree. Slack is the worst setup slack of the netlist.
The estimate column is the slack that synthesis predicts after the router has
buffered the remaining high-fanout nets.

============== ======== =========== ============ ============ =====================================
Unit           Cells    Area (um2)  Slack (ps)   Estimate     Worst path
============== ======== =========== ============ ============ =====================================
hal_ctrl       16,957   2,454       528          230          ``asqs_q`` to ``aq_cfg_o``
hal_qstate     179,123  30,059      -170         7            ``commit_i`` to ``sq_ready_q``
hal_arb        16,644   2,160       -137         9            ``sq_ready_i`` to ``sel_class_credit_q``
hal_sq_fetch   31,648   8,991       157          142          ``fn_quiesce_i`` to ``u_issue``
hal_decode     7,325    1,039       622          738          ``cc_mps_i`` to ``s2_seg0_q``
hal_tag_ctx    125,070  55,622      -317         9            ``reserve_i`` to ``u_quota.margin_q``
hal_cq         53,967   19,162      140          1            ``pcie_bme_i`` to ``ctx_rd_tag_o``
hal_msix       39,284   8,144       -349         11           ``fn_clear_i`` to ``owed_q``
hal_admin      40,928   9,530       436          416          ``u_fw_if.addr_q`` to ``u_cfg``
hal_features   56,281   9,117       284          164          ``npss_i`` to ``ic_saved_q``
hal_power      2,446    369         528          645          ``hctm_i`` to ``u_thermal.count2_q``
hal_prp_sgl    186,634  44,487      -242         65           ``walk_i`` to ``u_seg_store.held_q``
hal_dma        78,958   30,052      -49          24           ``u_order`` to ``u_free_slots``
hal_be_port    47,881   11,392      111          8            ``ctx_i`` to ``u_dispatch``
hal_top        904,597  234,884     -334         104          ``u_dma`` order FIFO pointer to count
============== ======== =========== ============ ============ =====================================

Six units miss the clock in the netlist, so ``make synth-units`` and
``make synth`` fail until their paths are shortened in the RTL.
