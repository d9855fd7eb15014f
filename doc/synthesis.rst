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
cannot be parsed, or when the worst setup slack of any run is negative.
Synthesis times setup and recovery, and ``summary.txt`` gives the worst path
from ``rst_ni`` of each unit. A unit whose ``rst_ni`` reaches no timed check
fails, and so does ``hal_top`` if its ``rst_ni`` is timed. Hold and removal
are not timed by synthesis. The minimum delays are for the router.

Constraints
-----------

``syn/constraints.sdc`` applies to the top and to every unit. It tells them
apart by the design name, which synthesis and the layout flow both give in
``DESIGN_NAME``. The ports of ``hal_top`` get the external delays that the
interface specification states (Clock and reset), and so do the unit ports
that are wired to them. Every other unit port is one end of a connection
between two units.

Each such connection has one split time. The sending unit must deliver its
output by the split, and the receiving unit starts its input there, so a
path from a register of one unit to a register of the other takes at most
one period in the two unit runs together, counted between the reference
registers of the two units (see Layout) and without the wire between them. A path through a unit from an
input port to an output port must fit between the split of the input and
that of the output, so a chain of such paths over several units is bounded
by one period as well. A connection splits at 30% of the period unless it is
listed below. The split is given once per connection, for the sender and for
every receiver, and a port added to a listed connection must be added to its
row.

======================== ====================== ==============================================
Constraint               Value                  Reason
======================== ====================== ==============================================
clock ``clk_i``          2778 ps (360 MHz)      one clock for every port and unit
``hal_top`` inputs       833.4 ps maximum,      the external delays of the interface
                         0 ps minimum           specification
``hal_top`` outputs      833.4 ps maximum,      the same
                         0 ps minimum
unit ports wired to      833.4 ps maximum,      the same ports at the unit border
``hal_top`` ports        0 ps minimum
unit input, maximum      the split              the sender delivers by the split
unit output, maximum     the period less the    the receiver starts at the split
                         split
unit input from another  -50 ps                 skew between the reference registers of
unit, minimum                                   two units (see Layout)
unit output, minimum     0 ps                   hold met with no delay outside
``rst_ni`` of a unit     a unit input at the    the output of the last register of
                         default split,         ``hal_rst_sync``, timed with recovery and
                         recovery and removal   removal at every asynchronous clear and set
                         timed                  pin
false path               from ``rst_ni`` of     asynchronous, reaches only the two registers
                         ``hal_top``            of ``hal_rst_sync``
======================== ====================== ==============================================

Every delay counts from ``clk_i``. In synthesis and in the layout before the
clock tree the clock is ideal. From the clock tree on, a unit's port delays
count from the clock at its reference register, at each corner (see Layout).

Most unit outputs leave a register and most unit inputs end at one, and they
meet the default split. The connections below are split elsewhere. The
sender and receiver columns give the time that each side took in the
synthesized unit netlists, from the clock to the output (or from the input
that feeds the output through the unit, plus the delay through it) and from
the input to the setup of the register that it reaches. They were measured
with OpenROAD's timer outside the make targets, on the netlists of
``make synth-units`` with the constraints before the splits and without
wire loads, so they are lower than the figures of synthesis. Each split
leaves both sides at least 50 ps beyond those figures, except the chain
described below. The rows of ``hal_tag_ctx``, ``hal_admin`` and
``hal_decode`` were measured on an earlier form of their completion paths
and not again, so their figures may differ from the netlists of this tree.

====================== ===== ================================================== ===========================
Signal                 Split Sender takes                                       Receiver takes
====================== ===== ================================================== ===========================
``adm_cpl_valid``      10%   126 ps in ``hal_admin``                            837 ps in ``hal_tag_ctx``
``apst_rd_data``       10%   89 ps in ``hal_features``                          -
``apst_wr_data``       55%   ``buf_wr_data_i`` + 21 ps in ``hal_admin``         92 ps in ``hal_features``
``apst_wr_valid``      45%   ``buf_wr_valid_i`` + 32 ps in ``hal_admin``        667 ps in ``hal_features``
``aq_cfg_valid``       35%   784 ps in ``hal_ctrl``                             446 ps in ``hal_qstate``
``aq_cfg``             40%   1037 ps in ``hal_ctrl``                            60 ps in ``hal_qstate``
``arb_sq_rd_state``    45%   1156 ps in ``hal_qstate``                          1252 ps in ``hal_arb``
``be_ctx_rd_tag``      60%   1514 ps in ``hal_be_port``                         225 ps in ``hal_tag_ctx``
``be_ctx_rd_valid``    50%   1224 ps in ``hal_be_port``                         238 ps in ``hal_tag_ctx``
``be_data_err_valid``  50%   ``pcie_bme_i`` + 494 ps in ``hal_be_port``         451 ps in ``hal_tag_ctx``
``be_rd_beat_ready``   40%   ``d2h_ready_i`` + 180 ps in ``hal_pi``             271 ps in ``hal_be_port``
``be_wr_beat_ready``   15%   247 ps in ``hal_be_port``                          1140 ps in ``hal_pi``
``buf_rd_row``         20%   426 ps in ``hal_prp_sgl``                          206 ps in ``hal_admin``
``buf_wr_data``        45%   1115 ps in ``hal_prp_sgl``                         116 ps in ``hal_admin``
``buf_wr_row``         20%   412 ps in ``hal_prp_sgl``                          206 ps in ``hal_admin``
``buf_wr_valid``       35%   881 ps in ``hal_prp_sgl``                          710 ps in ``hal_admin``
``chunker_beat_valid`` 10%   142 ps in ``hal_pi``                               826 ps in ``hal_prp_sgl``
``chunker_beat``       10%   92 ps in ``hal_pi``                                1174 ps in ``hal_prp_sgl``
``cpl_ctx_rd_tag``     65%   ``pcie_bme_i`` + 788 ps in ``hal_cq``              150 ps in ``hal_tag_ctx``
``cpl_ctx_rd_valid``   55%   ``pcie_bme_i`` + 520 ps in ``hal_cq``              162 ps in ``hal_tag_ctx``
``cpl_ctx``            20%   389 ps in ``hal_tag_ctx``                          60 ps in ``hal_cq``
``cpl_ready``          45%   ``pcie_bme_i`` + 342 ps in ``hal_cq``              185 ps in ``hal_tag_ctx``
``cpl_valid``          10%   125 ps in ``hal_tag_ctx``                          698 ps in ``hal_cq``
``cpl``                15%   271 ps in ``hal_tag_ctx``                          312 ps in ``hal_cq``
``d2h_ctx_rd_valid``   35%   ``rd_beat_i`` + 569 ps in ``hal_prp_sgl``          227 ps in ``hal_tag_ctx``
``data_inc_valid``     45%   ``pcie_bme_i`` + 243 ps in ``hal_be_port``         1167 ps in ``hal_tag_ctx``
``dec_cpl_valid``      10%   148 ps in ``hal_decode``                           907 ps in ``hal_tag_ctx``
``dec_disp_valid``     10%   151 ps in ``hal_decode``                           1244 ps in ``hal_be_port``
``dma_rd_beat_ready``  60%   ``hmb_rdata_ready_i`` + 683 ps in ``hal_hmb``      760 ps in ``hal_dma``
``dma_rd_beat_valid``  10%   200 ps in ``hal_dma``                              1207 ps in ``hal_hmb``
``dma_rd_beat``        25%   601 ps in ``hal_dma``                              860 ps in ``hal_prp_sgl``
``dma_rd_req_ready``   50%   ``rd_req_valid_i`` + 482 ps in ``hal_dma``         1154 ps in ``hal_prp_sgl``
``dma_rd_req``         40%   939 ps in ``hal_hmb``                              928 ps in ``hal_dma``
``dma_wr_beat_ready``  20%   433 ps in ``hal_dma``                              990 ps in ``hal_hmb``
``dma_wr_beat_valid``  15%   344 ps in ``hal_prp_sgl``                          1077 ps in ``hal_dma``
``dma_wr_beat``        50%   1238 ps in ``hal_prp_sgl``                         279 ps in ``hal_dma``
``dma_wr_req_ready``   55%   ``wr_req_valid_i`` + 793 ps in ``hal_dma``         605 ps in ``hal_cq``
``dma_wr_req_valid``   26%   ``fn_quiesce_i`` + 362 ps in ``hal_msix``          1246 ps in ``hal_dma``
``dma_wr_req``         24%   488 ps in ``hal_prp_sgl``                          1290 ps in ``hal_dma``
``dma_wr_rsp_valid``   40%   944 ps in ``hal_dma``                              538 ps in ``hal_cq``
``dma_wr_rsp``         45%   1062 ps in ``hal_dma``                             804 ps in ``hal_msix``
``evt_valid``          10%   222 ps in ``hal_fdp``                              789 ps in ``hal_admin``
``fdp_cpl_ready``      35%   ``be_cpl_valid_i`` + 47 ps in ``hal_be_port``      347 ps in ``hal_fdp``
``fdp_cpl_valid``      10%   196 ps in ``hal_fdp``                              563 ps in ``hal_be_port``
``fdp_rd_ready``       35%   ``be_rd_tvalid_i`` + 63 ps in ``hal_be_port``      699 ps in ``hal_fdp``
``fdp_rd_valid``       10%   101 ps in ``hal_fdp``                              1057 ps in ``hal_be_port``
``fn_quiesce``         12%   310 ps in ``hal_ctrl``                             1334 ps in ``hal_sq_fetch``
``meta_wr_ready``      10%   178 ps in ``hal_prp_sgl``                          1282 ps in ``hal_pi``
``move_req_valid``     10%   185 ps in ``hal_admin``                            1104 ps in ``hal_prp_sgl``
``move_req``           10%   123 ps in ``hal_admin``                            67 ps in ``hal_prp_sgl``
``mover_done_valid``   40%   ``wr_beat_ready_i`` + 186 ps in ``hal_prp_sgl``    388 ps in ``hal_pi``
``msix_bar_req``       5%    84 ps in ``hal_ctrl``                              1072 ps in ``hal_msix``
``pick_ready``         10%   93 ps in ``hal_sq_fetch``                          711 ps in ``hal_arb``
``pick_valid``         10%   143 ps in ``hal_arb``                              880 ps in ``hal_sq_fetch``
``pick``               10%   114 ps in ``hal_arb``                              610 ps in ``hal_sq_fetch``
``ps_nonop``           10%   107 ps in ``hal_admin``                            551 ps in ``hal_power``
``qop_ready``          45%   ``aq_cfg_valid_i`` + 143 ps in ``hal_qstate``      293 ps in ``hal_admin``
``sq_ready``           10%   89 ps in ``hal_qstate``                            1336 ps in ``hal_arb``
``sqe_valid``          10%   161 ps in ``hal_sq_fetch``                         478 ps in ``hal_decode``
``sqhd_rd_head``       40%   1036 ps in ``hal_qstate``                          71 ps in ``hal_cq``
``tag_valid``          15%   253 ps in ``hal_tag_ctx``                          452 ps in ``hal_decode``
``walk_cpl_valid``     10%   139 ps in ``hal_prp_sgl``                          820 ps in ``hal_tag_ctx``
``walk_ctx_rd_tag``    55%   1469 ps in ``hal_prp_sgl``                         246 ps in ``hal_tag_ctx``
``walk_ctx_rd_valid``  35%   901 ps in ``hal_prp_sgl``                          259 ps in ``hal_tag_ctx``
``walk_disp_valid``    10%   130 ps in ``hal_prp_sgl``                          1249 ps in ``hal_be_port``
====================== ===== ================================================== ===========================

Every path from an input port to an output port of a unit, as the same
measurement found it, is listed below with the splits of its two ends. The
split of an input or output wired to a port of ``hal_top`` is the external
one (30% for an input, 70% for an output). The paths that the measurement
found from the completion valids of ``hal_tag_ctx`` to its completion
readies are left out, because those readies come from registers in the RTL
of this tree.

================ ======================= ======================= ========== =========== ============
Unit             Input                   Output                  Delay (ps) Input split Output split
================ ======================= ======================= ========== =========== ============
``hal_admin``    ``buf_rd_row_i``        ``apst_rd_row_o``       21         20%         30%
``hal_admin``    ``buf_wr_valid_i``      ``apst_wr_valid_o``     32         35%         45%
``hal_admin``    ``buf_wr_row_i``        ``apst_wr_row_o``       21         20%         30%
``hal_admin``    ``buf_wr_data_i``       ``apst_wr_data_o``      21         45%         55%
``hal_admin``    ``apst_rd_data_i``      ``buf_rd_data_o``       49         10%         30%
``hal_admin``    ``evt_valid_i``         ``evt_ready_o``         470        10%         30%
``hal_arb``      ``sq_ready_i``          ``fn_has_ready_o``      29         10%         30%
``hal_arb``      ``pick_ready_i``        ``commit_valid_o``      38         10%         30%
``hal_be_port``  ``dec_disp_valid_i``    ``walk_disp_ready_o``   297        10%         30%
``hal_be_port``  ``dec_disp_valid_i``    ``dec_disp_ready_o``    158        10%         30%
``hal_be_port``  ``walk_disp_valid_i``   ``walk_disp_ready_o``   302        10%         30%
``hal_be_port``  ``walk_disp_valid_i``   ``dec_disp_ready_o``    163        10%         30%
``hal_be_port``  ``be_cpl_valid_i``      ``fdp_cpl_ready_o``     47         30%         35%
``hal_be_port``  ``be_rd_tvalid_i``      ``fdp_rd_ready_o``      63         30%         35%
``hal_be_port``  ``fdp_rd_valid_i``      ``be_rd_tready_o``      47         10%         70%
``hal_be_port``  ``fdp_cpl_valid_i``     ``be_cpl_ready_o``      38         10%         70%
``hal_be_port``  ``fn_quiesce_i``        ``ctx_rd_tag_o``        886        12%         60%
``hal_be_port``  ``fn_quiesce_i``        ``ctx_rd_valid_o``      642        12%         50%
``hal_be_port``  ``fn_quiesce_i``        ``data_err_valid_o``    458        12%         50%
``hal_be_port``  ``fn_quiesce_i``        ``data_inc_valid_o``    259        12%         45%
``hal_be_port``  ``pcie_bme_i``          ``data_err_valid_o``    494        30%         50%
``hal_be_port``  ``pcie_bme_i``          ``data_inc_valid_o``    243        30%         45%
``hal_cq``       ``cpl_valid_i``         ``ctx_rd_tag_o``        275        10%         65%
``hal_cq``       ``cpl_valid_i``         ``ctx_rd_valid_o``      175        10%         55%
``hal_cq``       ``cpl_i``               ``ctx_rd_tag_o``        125        15%         65%
``hal_cq``       ``ctx_i``               ``cq_rd_idx_o``         21         20%         30%
``hal_cq``       ``ctx_i``               ``sqhd_rd_sq_o``        21         20%         30%
``hal_cq``       ``pcie_bme_i``          ``ctx_rd_tag_o``        788        30%         65%
``hal_cq``       ``pcie_bme_i``          ``ctx_rd_valid_o``      520        30%         55%
``hal_cq``       ``pcie_bme_i``          ``cpl_ready_o``         342        30%         45%
``hal_cq``       ``fn_quiesce_i``        ``ctx_rd_tag_o``        787        12%         65%
``hal_cq``       ``fn_quiesce_i``        ``ctx_rd_valid_o``      521        12%         55%
``hal_cq``       ``fn_quiesce_i``        ``cpl_ready_o``         343        12%         45%
``hal_decode``   ``sqe_valid_i``         ``tag_ready_o``         24         10%         30%
``hal_decode``   ``tag_valid_i``         ``sqe_ready_o``         22         15%         30%
``hal_dma``      ``rd_req_valid_i``      ``rd_req_ready_o``      482        30%         50%
``hal_dma``      ``wr_req_valid_i``      ``wr_req_ready_o``      793        26%         55%
``hal_dma``      ``wr_req_i``            ``wr_req_ready_o``      837        24%         55%
``hal_dma``      ``wr_beat_valid_i``     ``wr_req_ready_o``      386        15%         55%
``hal_dma``      ``pcie_bme_i``          ``wr_req_ready_o``      458        30%         55%
``hal_dma``      ``fn_quiesce_i``        ``wr_req_ready_o``      449        12%         55%
``hal_hmb``      ``hmb_rdata_ready_i``   ``rd_beat_ready_o``     683        30%         60%
``hal_hmb``      ``rd_beat_valid_i``     ``rd_beat_ready_o``     711        10%         60%
``hal_hmb``      ``wr_beat_ready_i``     ``hmb_req_ready_o``     607        20%         70%
``hal_hmb``      ``reset_i``             ``hmb_req_ready_o``     615        12%         70%
``hal_msix``     ``bar_req_i``           ``bar_req_ready_o``     50         5%          30%
``hal_msix``     ``fn_quiesce_i``        ``wr_req_valid_o``      362        12%         26%
``hal_pi``       ``h2d_ready_i``         ``h2d_ready_o``         50         15%         30%
``hal_pi``       ``d2h_ready_i``         ``d2h_ready_o``         180        30%         40%
``hal_pi``       ``meta_wr_ready_i``     ``d2h_ready_o``         171        10%         40%
``hal_power``    ``ps_nonop_i``          ``pick_allow_o``        336        10%         30%
``hal_power``    ``pick_held_i``         ``pick_allow_o``        58         10%         30%
``hal_prp_sgl``  ``h2d_rd_beat_valid_i`` ``h2d_rd_beat_ready_o`` 297        10%         60%
``hal_prp_sgl``  ``adm_rd_beat_valid_i`` ``buf_wr_valid_o``      153        10%         35%
``hal_prp_sgl``  ``adm_rd_beat_valid_i`` ``adm_rd_beat_ready_o`` 144        10%         60%
``hal_prp_sgl``  ``adm_rd_beat_i``       ``buf_wr_data_o``       398        25%         45%
``hal_prp_sgl``  ``wr_beat_ready_i``     ``h2d_rd_beat_ready_o`` 255        30%         60%
``hal_prp_sgl``  ``wr_beat_ready_i``     ``h2d_done_valid_o``    186        30%         45%
``hal_prp_sgl``  ``rd_beat_valid_i``     ``d2h_ctx_rd_valid_o``  242        10%         35%
``hal_prp_sgl``  ``rd_beat_valid_i``     ``rd_beat_ready_o``     83         10%         30%
``hal_prp_sgl``  ``rd_beat_i``           ``d2h_ctx_rd_valid_o``  569        10%         35%
``hal_prp_sgl``  ``rd_beat_i``           ``rd_beat_ready_o``     430        10%         30%
``hal_prp_sgl``  ``rd_beat_i``           ``d2h_ctx_rd_tag_o``    58         10%         30%
``hal_prp_sgl``  ``move_req_valid_i``    ``walk_ctx_rd_valid_o`` 339        10%         35%
``hal_prp_sgl``  ``move_req_valid_i``    ``walk_ctx_rd_tag_o``   258        10%         55%
``hal_prp_sgl``  ``move_req_i``          ``walk_ctx_rd_tag_o``   36         10%         55%
``hal_qstate``   ``aq_cfg_valid_i``      ``qop_ready_o``         143        35%         45%
``hal_sq_fetch`` ``pick_valid_i``        ``fn_fetch_busy_o``     124        10%         30%
``hal_sq_fetch`` ``pick_i``              ``fn_fetch_busy_o``     292        10%         30%
================ ======================= ======================= ========== =========== ============

The longest chain runs from the state of the function reset in ``hal_ctrl``
(``fn_quiesce``) through the quiesce check of the MSI-X write request
(``dma_wr_req_valid``) and the room check and accept of the DMA write side
(``dma_wr_req_ready``) into the registers of the join events in the
device-to-host chunker of ``hal_prp_sgl``. The events (``data_dec_valid``
and ``wr_issue_valid``) leave those registers one cycle after the accept, at
the default split.

Results
-------

Measured by ``make synth-units`` on the RTL of this tree. Slack is the worst
setup slack of the netlist at 2,778 ps, with the unit's ports at their
splits, and area includes the RAM macros. Every unit meets the clock. The
worst path of most units ends or starts at a port, because the splits
leave the port side of a connection the share that its other end does not
take. Every unit of this tree is also timed inside ``hal_top`` by ``make
synth`` (see Whole design).

================ ========= =========== =========== ============================================================
Unit             Cells     Area (um2)  Slack (ps)  Worst path
================ ========= =========== =========== ============================================================
hal_ctrl         17,208    2,479.4     38.9        ``msix_req_q[49]`` to ``msix_req_o[49]``
hal_qstate       203,630   31,569.3    119.1       ``u_doorbell.u_event_fifo.count_q[1]`` to ``evt_valid_o``
hal_arb          20,479    2,682.2     102.4       ``sq_rd_state_i[49]`` to ``u_fn.lane_burst_q[18]``
hal_sq_fetch     37,586    9,928.6     148.7       ``u_out_fifo.count_q[1]`` to ``sqe_valid_o``
hal_decode       8,782     1,238.4     119.7       ``s3_route_q[1]`` to ``cpl_valid_o``
hal_tag_ctx      173,680   74,215.1    129.0       ``u_output.count_q[0]`` to ``cpl_valid_o``
hal_cq           59,900    19,994.1    177.7       ``pcie_bme_i[11]`` to ``ctx_rd_tag_o[1]``
hal_msix         41,733    8,361.4     164.3       ``fn_clear_i[1]`` to ``clear_high_q[8]``
hal_admin        41,882    9,682.3     117.8       ``evt_valid_i[3]`` to ``evt_ready_o[3]``
hal_features     56,837    9,304.5     171.5       ``evt_valid_q`` to ``evt_valid_o``
hal_power        2,576     383.9       170.0       ``evt_valid_q`` to ``evt_valid_o``
hal_prp_sgl      223,122   53,926.7    83.5        ``h2d_rd_req_ready_i`` to ``u_h2d.cursor_q[0][0]``
hal_dma          100,560   33,017.1    69.1        ``wr_req_i[23]`` to ``wr_req_ready_o[2]``
hal_be_port      71,107    19,176.2    69.6        ``be_rd_tvalid_i`` to ``fdp_rd_ready_o``
hal_fdp          32,801    5,494.3     121.5       ``u_source.u_completions.count_q[3]`` to ``cpl_valid_o``
hal_hmb          59,698    11,099.4    156.8       ``u_set.entry_addr_q[13]`` to ``u_table.stage_bias_q[51]``
hal_pi           114,427   29,692.9    134.3       ``u_d2h.meta_next_valid_q`` to ``d2h_valid_o``
================ ========= =========== =========== ============================================================

The device-to-host chunker updates its segment cursor from registers, and
the walker, the host-to-device mover and the admin mover register their
context and cursor inputs before the arithmetic that uses them.

Whole design
------------

Measured by ``make synth`` on the RTL of this tree, which meets the clock.
The cell count and area include the 486 RAM macros (131,757.0 um2).

================================ ==============
Measure                          Value
================================ ==============
cells                            1,261,502
area                             322,300.8 um2
worst setup slack                68.8 ps
total negative setup slack       0 ps
failing endpoints                0
================================ ==============

The worst path runs inside the walker of ``hal_prp_sgl``, from its
registered context (``u_prp_sgl.u_walk.ctx_q``) to a walk entry
(``u_prp_sgl.u_walk.walk_q``), 46 cells. The worst paths of ``make synth``
move by 100 ps or more between runs, also where the RTL on a path has not
changed, so one run that meets the clock by 68.8 ps says little about the
next. On an earlier tree that differed from this one in the completion
merge of ``hal_tag_ctx``, ``make synth`` missed the clock by
121.2 ps (TNS -405.2 ps, 10 endpoints) on the metadata step of the
host-to-device mover of ``hal_prp_sgl`` (``u_h2d.stage_q`` to
``u_h2d.meta_step_q``, 46 cells), which ``make synth-units`` meets for that
unit. The guard network of ``hal_pi`` gates its byte lanes with the input
valid, so the ready that ``hal_prp_sgl`` returns is not in series with its
lane count. ``rst_ni`` of ``hal_top`` reaches only the reset synchronizer
and is untimed, and the reset of every unit is timed from the synchronizer's
last register.

The register stages below were added for the clock, each with the
forwarding that keeps the behaviour at the ports of ``hal_top`` unchanged
unless stated.

- The arbiter keeps its four selection stages and one pick in 4 cycles. It
  searches the queues of the selected function inside groups of 16 slots and
  then over the groups, and decodes the function's pool slice per group from
  the registered bounds. The class, rotation start, credits and slice bounds
  of every function are formed before the function pick and taken through
  its one-hot grant. The credits are written in the cycle after a pick from
  the registered count, and the next selection reads them through a bypass.
  The queue state leaves the commit of the read cycle out of the fetch
  pointer that it returns, because the arbiter forwards its own last pick. A
  longer arbiter pipeline, which committed a pick every 7 cycles, broke
  ``vf_reset_latency`` and was not kept.
- The fetch registers its pick ready, so a block freed in one cycle is
  offered in the next, which matters only when all 32 blocks are busy.
- The drain pick of ``hal_cq_post`` registers one candidate per group of 16
  CQs and grants among the candidates in the next cycle
  (``hal_rr_arb_staged``). The MSI-X message pick does the same over groups
  of 16 vectors and sends a granted candidate only if it is still owed and
  allowed, which adds one cycle to every message.
- The completion join registers its ready vector from the next state of its
  flags and counters, and queues the tags that become ready in the order of
  their last events, so its pick reads the head of a queue.
- The fetch registers its per-function delivery requests with the block
  heads, and loads the send state from the one-hot grant.
- The back-end dispatch registers the context with its read units and the
  result of the read limit check before the send, and a completion's
  function and units from the record RAM before the count. The quota
  headroom has a third register stage between the sum of the claims and the
  comparison with the room, and an unreserve is registered per function
  before the first stage.
- The DMA sends host write data from a two-entry port stage, which a beat
  enters directly when it is empty, and drives BREADY from a register. The
  read and write busy counts take the answers off first and select the count
  one higher at the end.
- The admin mover keeps its byte position relative to the end of the PRP1
  part and registers the list entry count and the PRP2 choice once per move,
  and it registers its staging shift, lane range, last row and beat count in
  the cycle before their use.
- The buffer's translation adds the low 28 bits of the host page and their
  carry in one stage and the upper 24 bits in the next, which adds one cycle
  to every buffer access (13 cycles in ``hmb_latency_rate``, against the
  specification's 24).

Layout
------

``make pnr`` lays out units one at a time in the stock ASAP7 flow of
OpenROAD-flow-scripts (``$FLOW_HOME``, by default ``/opt/orfs/flow``) and then
runs the synthesized netlist of ``hal_top`` in the simulator. The whole
design, at over 900,000 cells, is far more than one run of the flow can take
on the build machine, so only the units of ``PNR_UNITS`` are laid out, each
on its own. The target is not part of CI, and it reads the netlist that
``make synth`` left in ``build/synth/top/hal_top/``.

Every unit is run from the same two files: ``syn/config.mk``, which holds the
flow's variables and names the step scripts of ``syn/``, and
``syn/constraints.sdc``, which is also the synthesis constraint file. The
unit is named by ``DESIGN_NAME``, which selects its area's file list, its core utilization and its parameters. ``make pnr`` runs
the units of ``PNR_UNITS`` (by default every unit, longest run first), two at
a time with three threads each, then ``make pnr-report`` and the gate-level
test. ``make pnr-units`` runs the layouts alone. Each run goes through these
steps under ``PNR_DIR/<unit>/`` (``build/pnr`` by default). ``PNR_DIR`` may
be an absolute path, so runs started from several checkouts can share one
folder.

#. a record of the run with the unit's parameters and a hash of its RTL
#. synthesis from the flow's variables, with ``SYNTHESIS`` defined, the RAM
   macros as black boxes and the register polarity of the RTL
#. the stock flow from floorplan to the merged GDS, with the macros placed
   as blocks
#. timing of the routed design with extracted parasitics at the WC corner
   (slow cells, 0.63 V, 100 C) and the BC corner (fast cells, 0.77 V, 25 C),
   with the worst recovery and removal slack of each corner, a count of signal nets without wires, a wiring check, a design rule
   check of the routed design, and a count at each corner of the pins over
   their maximum slew, capacitance and fanout limits
#. an equivalence check of the routed netlist against a reference written
   from the unit's RTL with the same parameters, with the macros compared at
   their pins
#. a check of the reports, which fails when a section is missing or a line
   cannot be parsed

A unit passes when every signal net is routed, the router and the final
check report no design rule violation, setup, hold, recovery and removal
slack are not negative at either corner, no pin is over its maximum slew, capacitance or fanout
limit at either corner, and the equivalence check ends with a proof. The
limits are those of the cell and macro libraries of each corner. A limit
count that is missing from the report, or a line of the timer's limit report
that is neither a heading nor a failing pin, fails the unit.

Inside ``hal_top`` every unit port is driven or read by a register of
another unit, or through logic from one, on the same clock tree. Once a
unit's clock tree is built, its port delays therefore count from the clock
at one of its own registers, the reference, whose WC arrival is the median
of the unit's registers (``syn/port_reference.tcl``). The timer takes that
register's arrival at each corner, so an output keeps the time that its own
tree takes from it, an input gives up as much, and hold at an input is timed
against a sender clocked with the unit's own tree. ``hal_top``'s tree must
bring the reference registers of all units and the registers of
``hal_rst_sync`` to the same arrival at WC, and keep them within 50 ps of
each other at BC, because an input from another unit may change 50 ps
before the reference. The interface specification asks the same of the
logic outside (Clock and reset). A path through a unit from an input of
another unit to one of its outputs must take at least 50 ps at BC, which
the splits of its two ends must leave room for at WC. Setup has no allowance for skew between units, for the
wires between unit pins in ``hal_top`` or for their load, because the splits
share exactly one period and the unit ports are timed without load or input
slew. ``hal_top`` is not laid out, so neither condition is checked. The log
of the clock tree step gives the reference, its arrival at each corner and
the range of the unit's register arrivals (``port reference:``), estimated
before routing. Each tree is built to a skew limit of 150 ps, and the routed
skew is not checked. The flow's timing repair of its
clock tree step is skipped, because it would run on the delays from the
ideal clock, and runs once the reference is set (``syn/cts_repair.tcl``).

The reset of a unit is a single net from the ``rst_ni`` port to every
asynchronous clear and set pin. Synthesis leaves it unbuffered. Before
placement it is left out of timing (``PRE_FLOORPLAN_TCL`` and
``PRE_GLOBAL_PLACE_TCL``), so that the floorplan and the timing-driven
placement see data pins only. The repair after placement buffers it, and the
timing repairs from the clock tree on meet recovery. Its minimum delay is
that of every unit input. The hold repairs of the flow
leave the removal checks alone, so after each of the two hold repairs of
``syn/`` (below) buffers are added in series at the ``rst_ni`` port until
the worst removal slack of both corners is at least 30 ps after the clock
tree and 20 ps after global routing, at most 40 of them. This delays the
whole reset tree, against a recovery slack of most of the period. The log
of the step gives the count (``reset removal:``).
The report gives the worst recovery and removal slack of each corner, and a
unit without a recovery or removal check fails.

Flow settings that differ from the platform's defaults are listed below.

=========================== ======================== ==============================================
Variable                    Value                    Reason
=========================== ======================== ==============================================
``CORNERS``                 ``WC BC``                setup and hold at both corners
``PRE_FLOORPLAN_TCL``,      ``data_pins.tcl``        recovery and removal are not timed before
``PRE_GLOBAL_PLACE_TCL``                             the reset net is buffered
``SKIP_CTS_REPAIR_TIMING``  1                        the repair runs on the port delays from the
                                                     reference register (see above)
``CORE_UTILIZATION``        20 to 40 %               units with many ports for their logic
                                                     get a larger die, so that every pin fits,
                                                     and ``hal_tag_ctx`` and ``hal_dma``
                                                     room around their macros
``PLACE_PINS_ARGS``         every track              the same, for the pin count
``MACRO_PLACE_HALO``        2 um                     room for the macro pins
``GDS_ALLOW_EMPTY``         ``fake.*``               the macros have no layout
``ADDITIONAL_LEFS``         copies of the            the register-file abstracts leave M4
                            macro LEF files,         open between their edge pins and their
                            each obstructed          supply stripes, where the router's vias
                            layer blocked            on the pins break the spacing rules
                            over the whole
                            macro
``POST_CTS_TCL``,           ``cts_repair.tcl``,      the port delays from the reference
``POST_GLOBAL_ROUTE_TCL``   ``hold_grt.tcl``         register and the flow's timing repair on
                                                     them. The flow's hold repair stops at
                                                     buffers for 20% of the instances, too few
                                                     where wide input ports feed registers and
                                                     macros directly, so hold is repaired
                                                     again at the ends that still miss it,
                                                     with a cap of 60%. The hold buffers of
                                                     ``hold_grt.tcl`` come after the flow's
                                                     own limit repair of that step, so slew
                                                     and capacitance are repaired once more
                                                     behind them. Both then repair removal
                                                     at the reset pins (see above)
``SLEW_MARGIN``,            20 %                     the extracted detailed routes load a net
``CAP_MARGIN``                                       more than the estimate that a limit
                                                     repair works on, so every limit repair
                                                     keeps a fifth of each limit in hand
``SYNTH_MEMORY_MAX_BITS``   32768, ``hal_pi`` only   the guard network of ``hal_pi`` indexes
                                                     about 25 Kbit of constant matrices, which
                                                     synthesis folds into XOR trees, and the
                                                     flow's limit of 4,096 bits would refuse
                                                     them as a memory
``POST_DETAIL_ROUTE_TCL``   ``pnr_route_hold.tcl``   repairs on estimated wires can leave an
                            (in ``tools/``)          end a few ps short of hold, or a pin
                                                     over a limit, once it is routed, so hold
                                                     and the limits are checked again on the
                                                     extracted routes and repaired there only
                                                     where an end misses or a pin is over
=========================== ======================== ==============================================

Results
~~~~~~~

The layouts below ran on the RTL and constraints of this tree, by ``make
pnr-units`` in several calls beside other work on the build machine, all
into one ``PNR_DIR``, and the table is the output of ``make pnr-report``
over the 17 units. A unit was laid out again whenever a later change of the
constraints, the flow settings or its RTL reached it, and every run in the
table started after the last such change. No step was continued or run
again by hand, and no layout needed an ECO or a metal change. Cells are the
placed standard cells without taps and fillers, and slacks are in ps at
2,778 ps. The slew and capacitance limits are those of the libraries, and
the libraries and the constraints set no fanout limit.

============ ======================== ======= ====== ======== ======= ======== ======= =========== ========== =========== ========== === ======= ====== ========= ======= ====== ========= =========== ==== ============== ======
Unit         Parameters               Cells   Macros Setup WC Hold WC Setup BC Hold BC Recovery WC Removal WC Recovery BC Removal BC DRC Slew WC Cap WC Fanout WC Slew BC Cap BC Fanout BC Equivalence RTL  Target         Result
============ ======================== ======= ====== ======== ======= ======== ======= =========== ========== =========== ========== === ======= ====== ========= ======= ====== ========= =========== ==== ============== ======
hal_prp_sgl  none                     285,096 56     30.1     62.3    142.9    2.6     698.8       200.3      1,343.3     57.4       0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_tag_ctx  none                     219,143 168    83.3     58.3    196.4    1.0     473.4       186.0      1,217.0     66.2       0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_qstate   POOL_QUEUES=64 QUEUES=80 67,692  2      43.7     53.1    166.9    14.4    1,064.6     122.9      1,518.8     29.8       0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_dma      none                     124,303 77     52.2     14.6    165.0    6.5     1,112.6     140.3      1,526.9     42.1       0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_be_port  none                     92,696  32     18.5     34.6    77.4     4.8     1,281.2     98.3       1,626.3     33.5       0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_cq       none                     71,896  40     82.5     43.0    185.7    1.9     862.9       109.9      1,430.0     34.5       0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_features none                     72,275  none   117.6    56.0    200.8    19.4    919.7       138.2      1,450.0     43.8       0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_admin    none                     62,130  22     53.7     12.3    168.5    2.1     934.1       92.3       1,466.3     19.3       0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_msix     none                     49,063  9      121.7    57.9    205.7    26.0    1,076.0     123.4      1,532.4     35.8       0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_sq_fetch none                     47,962  16     72.1     72.8    184.7    20.1    1,360.8     140.3      1,653.4     39.6       0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_fdp      none                     38,563  none   96.8     42.4    192.7    22.0    1,053.2     122.8      1,524.1     31.9       0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_hmb      none                     72,521  12     124.7    29.4    207.4    8.3     1,013.6     116.1      1,492.6     30.2       0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_pi       none                     135,644 48     82.5     64.1    183.1    1.2     1,111.4     152.7      1,528.7     46.6       0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_arb      none                     25,094  none   124.1    76.8    207.2    18.2    1,408.9     117.1      1,681.0     32.7       0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_ctrl     none                     19,880  none   10.6     35.1    77.7     16.1    1,367.8     133.0      1,656.1     36.2       0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_decode   none                     15,347  none   75.1     69.3    181.2    4.2     1,700.6     123.8      1,824.3     30.8       0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_power    none                     4,437   none   134.5    27.5    211.5    9.3     1,556.7     105.6      1,761.5     25.7       0   0       0      0         0       0      0         proved      same make pnr-units pass
============ ======================== ======= ====== ======== ======= ======== ======= =========== ========== =========== ========== === ======= ====== ========= ======= ====== ========= =========== ==== ============== ======

The clock tree step of each unit chose the reference registers below, whose
arrivals the tree of ``hal_top`` must bring together (see above). The
figures are those of the ``port reference:`` line of each run, estimated
before routing, in ps after the unit's clock port.

============ ============= ============= ===========================
Unit         Reference WC  Reference BC  Registers WC
============ ============= ============= ===========================
hal_prp_sgl  474.0         246.7         368.4 to 485.4
hal_tag_ctx  601.0         336.0         505.4 to 613.4
hal_qstate   216.9         117.7         127.2 to 230.9
hal_dma      469.1         267.3         349.3 to 480.1
hal_be_port  365.3         201.4         253.2 to 379.9
hal_cq       349.1         194.6         230.4 to 354.4
hal_features 240.0         125.8         175.3 to 255.4
hal_admin    272.3         151.6         153.0 to 278.8
hal_msix     234.2         120.4         150.5 to 250.9
hal_sq_fetch 264.7         145.7         210.2 to 310.8
hal_fdp      204.3         107.1         141.7 to 215.3
hal_hmb      289.9         154.0         169.4 to 292.7
hal_pi       416.0         227.7         311.6 to 423.1
hal_arb      142.8         73.1          131.5 to 150.3
hal_ctrl     139.0         71.3          126.1 to 148.4
hal_decode   122.0         63.1          120.0 to 123.0
hal_power    89.4          46.6          88.6 to 89.9
============ ============= ============= ===========================

``hal_qstate`` is laid out with 64 pool queues and the 16 admin queues
(see Parameters).

Hold is timed once more after detailed routing, on the routes extracted with
the rules of the final report (``POST_DETAIL_ROUTE_TCL`` above). Where an
end misses at either corner, the router repairs the routed design. It adds
hold buffers on the extracted parasitics with a margin of 0, mends the slew
and load limits that it finds broken with the margins of ``SLEW_MARGIN`` and
``CAP_MARGIN``, routes the changed nets again with the options of the
detailed route step and extracts again, and a round that leaves timing,
limits or design rules worse is undone. The pins over a maximum slew,
capacitance or fanout limit are then counted at each corner. Where any pin
is over, the router repairs the limits alone in the same way, without hold
buffers, also on a unit that met hold and had no hold repair. A unit that
meets hold and every limit on its routes is not changed. The log of the
route step gives the worst hold slack and the limit counts of each corner
before and after each repair (``route hold:`` and ``route limits:``). Every
unit repairs hold to 0 ps before routing.

The equivalence check runs in the mode in which every power-up state of the
netlist must act as one of the RTL's, with registers free to be merged or
moved and ``clk_i`` as the only clock. The deassertion of the reset of each
unit is timed as recovery and removal at both corners.

The synthesized netlist of ``hal_top`` runs the top-level test
``enable_identify`` in the simulator with the platform's functional cell
models and the macro models of ``rtl/macros.f``, with delays off. A second
testbench, ``dv/gate/hal_gate_reset_tb.sv``, starts the same netlist with
every register unknown and every input at its idle value, holds the reset for
16 cycles, and then checks for 64 cycles that no valid, ready, interrupt,
request or done output, nor the power state ``pm_ps_o``, is unknown.
Addresses, data and responses are qualified by a valid and are not checked.
The testbench connects the top by ``.*``, so a port without a signal in the
testbench is a compile error.

Both runs pass in ``make gate-test`` with the netlist of the ``make synth``
run recorded under Whole design (worst slack 68.8 ps).

Parameters
~~~~~~~~~~

A unit past 40,000 cells may be laid out at a reduced size. Its top
parameters are set in ``UNIT_PARAMETERS`` of ``syn/config.mk`` as
``unit=NAME:VALUE`` words, one per parameter (for example
``hal_sq_fetch=BLOCKS:16``). The flow passes them to synthesis as
``VERILOG_TOP_PARAMS``, and the reference of the equivalence check is
written from the RTL with the same values, so both sides are elaborated
alike. ``hal_qstate`` is laid out with ``POOL_QUEUES`` 64 and ``QUEUES`` 80,
because at its full size the detailed router ran out of memory. Every other
unit is laid out at the size of ``hal_pkg``.

Results table
~~~~~~~~~~~~~

``make pnr-report`` reads the run folder of every unit of ``PNR_UNITS`` under
``PNR_DIR`` and writes one table to ``PNR_DIR/table.rst`` and to its output.
It gives for each unit the parameters, the placed cells and macros, setup,
hold, recovery and removal slack at WC and BC, the design rule violations of the router and
the final check, the pins over their maximum slew, capacitance and fanout
limits at WC and at BC, the equivalence result, whether the RTL is that of
the tree, the make target of the run and the result. It fails when a unit
has no run folder, when a run did not finish or failed, when a report
section is missing or cannot be parsed, when a figure misses the pass
condition above, or when the RTL differs. A unit over a limit is named in
the output with the count of each kind and corner that is not zero. The RTL of a unit is the file of its top, the files of every
``hal_*`` module and package that it names, recursively, and the files that
they include (one module or package per file, named after it), together with
the unit's parameters. Each run records a hash of them when it starts, and
the report computes it again from the tree in which it runs, so a row laid
out on other RTL is marked as failing. The target column names the make
target that ran the layout.
