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
path from a register of one unit to a register of the other never takes more
than one period in the two unit runs together. A path through a unit from an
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
                         0 ps minimum, from     specification
                         ``clk_i``
``hal_top`` outputs      833.4 ps maximum,      the same
                         0 ps minimum
unit ports wired to      as ``hal_top``         the same ports at the unit border
``hal_top`` ports
unit input, maximum      the split, from        the sender delivers by the split
                         ``clk_unit``
unit output, maximum     the period less the    the receiver starts at the split
                         split, from
                         ``clk_unit``
``clk_unit`` latency     0 ps, 400 ps from the  an output keeps the time that the unit's own
                         clock tree on          clock tree takes from it, and the receiving
                                                input gives up the same (see Layout)
unit input, minimum      0 ps from the virtual  the sending register sits on the same clock
                         clock ``clk_sender``,  tree (see Layout)
                         240 ps late
unit input reached       0 ps from ``clk_i``    such an input can change as early as the
from a ``hal_top`` input                        ``hal_top`` input
through another unit
unit output, minimum     0 ps                   hold met with no delay outside
``rst_ni`` of a unit     a unit input at the    the output of the last register of
                         default split,         ``hal_rst_sync``, timed with recovery and
                         recovery and removal   removal at every asynchronous clear and set
                         timed                  pin
false path               from ``rst_ni`` of     asynchronous, reaches only the two registers
                         ``hal_top``            of ``hal_rst_sync``
======================== ====================== ==============================================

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
described below.

====================== ===== ================================================== ===========================
Signal                 Split Sender takes                                       Receiver takes
====================== ===== ================================================== ===========================
``adm_cpl_valid``      10%   126 ps in ``hal_admin``                            837 ps in ``hal_tag_ctx``
``apst_rd_data``       10%   89 ps in ``hal_features``                          -
``apst_wr_data``       50%   ``buf_wr_data_i`` + 21 ps in ``hal_admin``         92 ps in ``hal_features``
``apst_wr_valid``      40%   ``buf_wr_valid_i`` + 32 ps in ``hal_admin``        667 ps in ``hal_features``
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
``data_dec_valid``     60%   ``d2h_wr_req_ready_i`` + 117 ps in ``hal_prp_sgl`` 1109 ps in ``hal_tag_ctx``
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
``wr_issue_valid``     58%   ``d2h_wr_req_ready_i`` + 24 ps in ``hal_prp_sgl``  1030 ps in ``hal_tag_ctx``
====================== ===== ================================================== ===========================

Every path from an input port to an output port of a unit, as the same
measurement found it, is listed below with the splits of its two ends. The
split of an input or output wired to a port of ``hal_top`` is the external
one (30% for an input, 70% for an output).

================ ======================= ======================= ========== =========== ============
Unit             Input                   Output                  Delay (ps) Input split Output split
================ ======================= ======================= ========== =========== ============
``hal_admin``    ``buf_rd_row_i``        ``apst_rd_row_o``       21         20%         30%
``hal_admin``    ``buf_wr_valid_i``      ``apst_wr_valid_o``     32         35%         40%
``hal_admin``    ``buf_wr_row_i``        ``apst_wr_row_o``       21         20%         30%
``hal_admin``    ``buf_wr_data_i``       ``apst_wr_data_o``      21         45%         50%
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
``hal_prp_sgl``  ``d2h_wr_req_ready_i``  ``data_dec_valid_o``    117        55%         60%
``hal_prp_sgl``  ``d2h_wr_req_ready_i``  ``wr_issue_valid_o``    24         55%         58%
``hal_prp_sgl``  ``wr_beat_ready_i``     ``h2d_rd_beat_ready_o`` 255        30%         60%
``hal_prp_sgl``  ``wr_beat_ready_i``     ``h2d_done_valid_o``    186        30%         40%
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
``hal_tag_ctx``  ``dec_cpl_valid_i``     ``walk_cpl_ready_o``    389        10%         30%
``hal_tag_ctx``  ``dec_cpl_valid_i``     ``adm_cpl_ready_o``     336        10%         30%
``hal_tag_ctx``  ``adm_cpl_valid_i``     ``walk_cpl_ready_o``    303        10%         30%
``hal_tag_ctx``  ``adm_cpl_valid_i``     ``adm_cpl_ready_o``     250        10%         30%
``hal_tag_ctx``  ``walk_cpl_valid_i``    ``walk_cpl_ready_o``    303        10%         30%
``hal_tag_ctx``  ``walk_cpl_valid_i``    ``adm_cpl_ready_o``     250        10%         30%
================ ======================= ======================= ========== =========== ============

The longest chain runs from the state of the function reset in ``hal_ctrl``
(``fn_quiesce``) through the quiesce check of the MSI-X write request
(``dma_wr_req_valid``), the room check and accept of the DMA write side
(``dma_wr_req_ready``) and the write issue of the device-to-host chunker
(``data_dec_valid`` and ``wr_issue_valid``) to the counters of the
completion join in ``hal_tag_ctx``. Its parts add up to 2,691 ps by the
measurement above, so its splits (12%, 26%, 55%, 60% and 58%) leave each
unit less than 30 ps beyond that measurement. In ``make synth-units`` with
these splits every unit of the chain met them, ``hal_tag_ctx`` with 85.2 ps
from ``data_dec_valid_i`` into the join's data counters.

Results
-------

Measured by ``make synth-units``. Slack is the worst setup slack of the
netlist at 2,778 ps. The row of ``hal_decode`` is from the RTL of this tree,
and that of ``hal_pi`` from its RTL before one assertion changed, which
synthesis does not read. The rows of ``hal_prp_sgl``, ``hal_tag_ctx``,
``hal_be_port``, ``hal_admin`` and ``hal_msix`` are from their RTL before
the protection information changes and before the MSI-X pick registered its
terms, and were not measured again on this tree, because its last run of
``make synth-units`` was stopped to leave the machine to the layout runs.
Every unit of this tree is timed inside ``hal_top`` by ``make synth`` (see
Whole design) and on its own layout (see Layout).

============== ======== ============ =============================================
Unit           Cells    Slack (ps)   Worst path
============== ======== ============ =============================================
hal_ctrl       16,957   528          ``asqs_q`` to ``aq_cfg_o``
hal_qstate     203,409  325.5        ``u_doorbell.check_qidx_q`` to ``cq_space_q``
hal_arb        20,525   327.0        ``u_fn.sel_fn_q`` to ``u_fn.sel_class_credit_q``
hal_sq_fetch   37,137   46.9         ``fn_quiesce_i`` to ``u_issue``
hal_decode     8,771    567.6        see the unit's synthesis report
hal_tag_ctx    143,198  265.7        ``u_join.ready_q`` to ``u_join.u_pick.mask_q``
hal_cq         60,066   169.7        ``fn_quiesce_i`` to ``ctx_rd_tag_o``
hal_msix       43,713   230.5        ``mask_q`` to ``owed_q``
hal_admin      40,928   436          ``u_fw_if.addr_q`` to ``u_cfg``
hal_features   53,724   594.8        ``npss_i`` to ``u_store.ic_saved_q``
hal_power      2,446    528          ``hctm_i`` to ``u_thermal.count2_q``
hal_prp_sgl    203,381  -106.5       ``u_walk.stage_addr_q`` to ``u_walk.walk_q``
hal_dma        84,867   41.0         write request to the AW buffer (``u_wr.u_aw``)
hal_be_port    60,296   131.4        ``fn_quiesce_i`` to ``ctx_rd_tag_o``
hal_hmb        59,432   90.5         ``u_set.op_q`` to ``u_set.list_next_q``
hal_pi         114,642  89.9         see the unit's synthesis report
============== ======== ============ =============================================

The device-to-host chunker updates its segment cursor from registers, and
the walker, the host-to-device mover and the admin mover register their
context and cursor inputs before the arithmetic that uses them.

The row of ``hal_prp_sgl`` is from ``make synth-units`` with
``SYNTH_UNITS="hal_be_port=dma hal_prp_sgl=prp_sgl"`` on the RTL in which the
chunker's input ready ignores the packet list while no beat is offered. The
unit misses the clock in the walker (19 failing endpoints, tns -927.7 ps),
whose RTL that change did not touch. The same target on the RTL before the
change gave 203,582 cells and -7.6 ps, from ``u_walk.entry_lane_q`` to
``u_walk.current_q`` (3 failing endpoints). Both netlists were also timed
outside the make targets for the chunker alone. Its worst register endpoint
had 671.8 ps before the change and 719.0 ps after it, and
``rd_beat_ready_o`` had 634.3 ps and 635.4 ps.

The row of ``hal_arb`` is from ``make synth-units`` with
``SYNTH_UNITS="hal_sq_fetch=arb hal_arb=arb"`` on the arbiter that passes
over a function holding half of the prefetch blocks, and the arbiter has
2,677.2 um2. The run before it, with ``SYNTH_UNITS="hal_arb=arb"`` on the
arbiter split into ``hal_arb_fn``, ``hal_arb_credit`` and ``hal_arb`` with
the same registers, gave 20,469 cells, 2,678.0 um2 and 338.3 ps, from
``u_credit.credit_index_q`` to ``u_fn.sel_class_credit_q``. An equivalence
check of that netlist against the RTL
before the split, run outside the make targets, found the two equal, with
registers matched freely rather than one to one and the netlist started from
any state. The same target on the RTL before the split gave 20,412
cells, 2,670.5 um2 and 337.6 ps, from ``sel_fn_q`` to ``lane_burst_q``. An
earlier run on that RTL gave 20,403 cells, 2,673.2 um2 and 364 ps, against
2,290.8 um2 before the arbiter changes described under Whole design, and its
worst path from an input port, ``sq_prio_i`` to ``onehot_q``, had 463.8 ps.

The row of ``hal_qstate`` is from ``make synth-units`` with
``SYNTH_UNITS="hal_qstate=ctrl"`` on the RTL that registers a queue
operation before it is decoded against the per-queue arrays and keeps
``fn_clear_i`` off the attach count adders. On the RTL before that change the
same target gave 192,903 cells and 14.0 ps, from the unit input
``fn_clear_i`` to ``cq_attach_q`` (28 cells), and an earlier run missed the
clock by 14.9 ps from ``qop_i`` to ``cq_attach_q``, both with an input delay
of 30% of the period on every input. ``make synth`` of the whole design has not
been run on this change.

The row of ``hal_features`` is from ``make synth-units`` with
``SYNTH_UNITS="hal_features=admin"`` after the per-function values moved into
``hal_features_store``. The same run on the RTL before that move gave 53,963
cells and 488.1 ps, from ``npss_i`` to ``arb_saved_q``.

The row of ``hal_dma`` is from ``make synth-units`` with
``SYNTH_UNITS="hal_dma=dma"``, and the admin mover figures below from
``make synth-units`` with ``SYNTH_UNITS="hal_dma=dma hal_prp_sgl=prp_sgl"``,
both on the RTL of the DMA and admin mover changes below, before the arbiter
changes were merged. The admin mover keeps the position of the next byte relative to the
end of the PRP1 part and registers the list entry count and the PRP2 choice
once per move, so its worst endpoint has 586.4 ps of slack (``chunk_length_q``)
and ``plan_length_q`` has 1,428.0 ps, where the run before gave 137.4 ps
(``first_length_q`` to ``list_left_q``) and 255.9 ps. In ``hal_dma`` the host
write data leave a two-entry port stage, so ``m_host_wready_i`` reaches only
that stage's valid and send registers (1,810.7 ps, 453.9 ps before into the
W buffer's output stage). The ready inputs of AW and AR reach only the count
and pointer of their two-entry buffers (1,714.2 ps and 1,746.0 ps), and
``m_host_rvalid_i`` and the R fields only the landing registers (1,345.2 ps).
Every host output comes from a register, a compare of a count register
(AWVALID, ARVALID) or a two-way select of registers by a register (1,199.4 ps
for WVALID, 1,449.1 ps for AW), and BREADY from a register of its own. The
room check and retirement of each write client run beside the arbiters, and
the busy counts select the raised count after the answers are taken off
(456.9 ps for reads, 392.9 ps for writes). The worst path of both units
starts at a unit input port. That of ``hal_dma`` runs from the length of a
write request through the room check and the accept to the AW buffer, and
four runs on RTL that did not change it gave it 15.3 ps to 220.1 ps. With the
fifth read and write client for the host memory buffer, and the clients
selected by their one-hot grants, ``make synth-units`` with
``SYNTH_UNITS="hal_dma=dma"`` gave 98,025 cells, 32,757.4 um2 and 92.3 ps,
from the length of a write request to ``wr_req_ready_o``, a path from input
port to output port (21 cells). The table keeps the row measured before that
change.

The row of ``hal_be_port`` is from ``make synth-units`` with
``SYNTH_UNITS="hal_be_port=dma"`` on the RTL in which a function can be
picked again while its command is in the send stage and waiting status jobs
and updates have their own round robin, with 13,079.4 um2. The same target
on the RTL before that change gave 59,100 cells, 12,962.7 um2 and 129.0 ps
on the same path, and on the RTL before flexible data placement 48,237
cells, 11,537.0 um2 and 169.0 ps. Its worst path runs from a unit input port
to a unit output port, which the port constraints of that run timed against
40% of the period, so every register-to-register path of the unit, the send
stage included, has at least that slack.

The row of ``hal_cq`` is from ``make synth-units`` with
``SYNTH_UNITS="hal_cq=cq hal_tag_ctx=decode"`` on the RTL with the staged
drain pick. The drain pick uses ``hal_rr_arb_staged``, which registers one
candidate per group of 16 CQs and grants among the candidates in the next
cycle. On the RTL before, the drain pick was the worst path of ``hal_cq`` at
131.9 ps (from ``s2_cq_q`` through the drain block and the arbiter to its
mask, 36 cells), and it is not among the three worst paths now. The worst
path of ``hal_cq`` runs from a unit input port to a unit output port.

The row of ``hal_tag_ctx`` is from ``make synth-units`` with
``SYNTH_UNITS="hal_tag_ctx=decode"`` on the RTL with the registered ready
vector of the completion join. On the RTL before, the pick of the join
missed the clock by 104.9 ps, from the join's write counters through the
ready vector to the pick mask (44 cells). The pick now starts at the ready
register, and the round-robin search over the 1,024 tags is the worst path
of the unit (42 cells). The run was made after the protection status RAM
was added to the join, with 62,779.9 um2, of which 39,627.1 um2 are its 144
register file macros. The RAM takes eight of them. The run before that
change, after the held decoder completion was added to the completion
merge, gave 136,067 cells and 218.9 ps on the same path, and the one before
that 135,716 cells and 293.0 ps.

The row of ``hal_sq_fetch`` is from the same run as that of ``hal_arb``, on
the RTL that delivers blocks in turn over functions (9,850.5 um2). Its worst
paths start at the ``fn_quiesce_i`` input port, which that run drove 30%
of the period late, and end in the issue stage. The run before, with
``SYNTH_UNITS="hal_sq_fetch=arb"`` on the RTL with the registered pick ready,
gave 31,665 cells and missed the clock on those paths by 53.8 ps (tns -682.8
ps, 38 failing endpoints), and the run before that met it with 157 ps.
Their RTL did not change in either step. Inside ``hal_top`` the port is
decoded from the state register of the function reset in ``hal_ctrl``.

The row of ``hal_msix`` is from ``make synth-units`` with
``SYNTH_UNITS="hal_msix=cq"`` on the RTL in which the round-robin arbiter
``hal_rr_arb`` takes its next mask from the prefix OR of the requests rather
than from a second prefix OR of the grant (8,407.7 um2). Its worst paths now
run from the vector mask through the pick into the owed flags (42 to 45
cells), and no path ends in the pick's mask among the three worst. The two
forms of the arbiter were proved equal outside the make targets, with
Yosys's equivalence commands on the registers matched by name, at 1, 2, 5,
16, 272 and 1,024 requesters, and a copy with a planted fault in the mask
failed that proof. The earlier row, 40,249 cells and 99 ps from
``bar_req_i`` to ``u_pick.mask_q``, is from older RTL of the unit.

The row of ``hal_hmb`` is from ``make synth-units`` with
``SYNTH_UNITS="hal_hmb=hmb"`` on the RTL whose translation splits the page
add over two stages (11,094.8 um2). Its worst path is the increment that
forms the address of the second list request (56 cells), and no path of the
translation is among the three worst of the run.

Whole design
------------

Measured by ``make synth`` on the RTL of this tree. The cell count and area
include the RAM macros.

================================ ==============
Measure                          Value
================================ ==============
cells                            1,234,913
area                             318,030.4 um2
RAM macros                       486
RAM macro area                   131,757.0 um2
worst setup slack                2.7 ps
total negative setup slack       0 ps
failing endpoints                0
================================ ==============

The worst path runs in the host-to-device mover, from ``u_h2d.stage_q``
through the metadata read-ahead arithmetic into ``u_h2d.meta_step_q`` (45
cells). The next two (15.8 ps) run from the buffer's list entry address into
the running sum of its descriptor table (``u_table.stage_bias_q``). No path
of the buffer's translation is among them: its page add is split over two
stages, where the run before the split met the clock with 21.1 ps from
``s3_bias_q`` through the add into the translation's output register (50
cells).

Three runs on the protection information RTL came before this one. The
first missed the clock by 15.1 ps in the MSI-X vector pick, from
``u_msix.mask_q[0]`` into ``owed_q`` (48 cells), where the owed bit was
cleared through the pick's decoded index. The second, with the owed bit
cleared from the one-hot grant, missed by 14.6 ps from ``u_msix.mask_q[0]``
into the pick's own mask register (42 cells, tns -195.4 ps, 20 endpoints in
``u_msix``, one of -4.8 ps in ``u_tag_ctx.u_join``). The mask, function and
reset terms of the pick are now registered, so only the owed bits lie in
front of its prefix network, and no path of the pick is among the three
worst. Before that, on the RTL without protection information, a run with
the split page add missed by 122.2 ps in the same two picks, which
``hal_rr_arb`` fixed by taking its next mask from the prefix OR of the
requests that also forms the grant (11.0 ps). The worst paths of ``make
synth`` move between runs by 100 ps or more, also where the RTL on a path
has not changed, so the margin stays listed in ``known_issues.list``.

Two paths that failed in earlier runs now have a register stage of their
own. The host-to-device mover works out the chunk length and next cursor in
a stage before the issue stage, so the path from ``stage_q`` to ``cursor_q``
(-132.7 ps in one earlier run) is now two paths, and the DMA read side
accepts a request on the room of its address queue alone, so bus master
enable no longer reaches the order FIFO counts of the read clients (-193.5 ps
in one earlier run). Neither is among the three worst paths of the run in
the table.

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
  (``hal_rr_arb_staged``). The completion join registers its ready vector
  from the next state of its flags and counters, so its pick reads registers
  with no added cycle.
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

Inside ``hal_top`` every unit input that another unit drives comes from a
register of that unit on the same clock tree, or through logic from such a
register, so the minimum delays of these inputs count from the virtual clock
``clk_sender``. Its source latency is estimated as a tree insertion delay of
600 ps less 200 ps for skew between units, which is 400 ps at WC, and 0.6 of
that at BC (240 ps), because the tree at BC takes about 0.6 of its WC delay.
The trees of the ``hal_dma`` and ``hal_tag_ctx`` runs reached their
registers 272 to 820 ps after the clock port at WC, and the ratio of their BC
and WC arrival at the worst input ends was 0.59 to 0.60. The flow reads one
constraint set for both corners, and a clock latency in the timer has no
value per corner, so the BC value of 240 ps is used at both corners. Input
hold at BC is then timed against the launch that the estimate gives, and
input hold at WC against an earlier one than the chip has, which is
pessimistic and can cost hold buffers at the inputs. A unit input that a
``hal_top`` input reaches through another unit, and every input wired to a
``hal_top`` input, can change with the external minimum delay of 0 ps after
``clk_i`` and is timed so. Synthesis does not time hold, so the latencies do
not change its results.

The maximum delays between units count from the virtual clock ``clk_unit``.
Before the clock tree it has no latency, as in synthesis. From the clock
tree on it is 400 ps late, the WC estimate above (``PRE_CTS_TCL``). A unit
output then keeps the time that its own tree takes from it, and a unit input
gives up as much, which its own tree returns. Every unit gets the same
latency, so the split of a connection still leaves the sender and receiver
one period together.

The reset of a unit is a single net from the ``rst_ni`` port to every
asynchronous clear and set pin. Synthesis leaves it unbuffered. Before
placement it is left out of timing (``PRE_FLOORPLAN_TCL`` and
``PRE_GLOBAL_PLACE_TCL``), so that the floorplan and the timing-driven
placement see data pins only. The repair after placement buffers it, and the
timing repairs from the clock tree on meet recovery. Its minimum delay counts
from ``clk_sender``, as for every unit input. The hold repairs of the flow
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
``PRE_CTS_TCL``             ``unit_latency.tcl``     ``clk_unit`` 400 ps late from the clock tree
                                                     on (see above)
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
``POST_CTS_TCL``,           ``hold_cts.tcl``,        the flow's hold repair stops at buffers
``POST_GLOBAL_ROUTE_TCL``   ``hold_grt.tcl``         for 20% of the instances, too few where
                                                     wide input ports feed registers and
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

The table is the output of ``make pnr-report`` over all 17 units, on the RTL
of this tree, which reports every unit's RTL as the same as the one laid out.
The units were laid out by ``make pnr-units`` into one ``PNR_DIR``, beside
other work on the build machine, in four calls: 14 units with ``PNR_JOBS`` 2
and ``PNR_CORES`` 3, ``hal_prp_sgl`` and ``hal_be_port`` with 2 and 2, and
``hal_pi`` and ``hal_msix`` alone with 2 cores each, because ``hal_msix``
changed after the first call started and the first attempt of ``hal_pi``
stopped in synthesis on the memory limit of the flow (see the settings
above). ``hal_msix`` of the first call was not completed, because its folder
was taken by the later call. Every unit passed at its first completed
attempt, with no pin over a limit at either corner, and every signal net is
routed with no wiring fault. No step was continued or run again by hand.
Cells are the placed standard cells without taps and fillers, and slacks are
in ps at 2,778 ps. The slew and capacitance limits are those of the
libraries (320 ps of slew on the standard cells at both corners). The
libraries and the constraints set no fanout limit, so the fanout columns are
zero whatever the layout.

============ ======================== ======= ====== ======== ======= ======== ======= === ======= ====== ========= ======= ====== ========= =========== ==== ============== ======
Unit         Parameters               Cells   Macros Setup WC Hold WC Setup BC Hold BC DRC Slew WC Cap WC Fanout WC Slew BC Cap BC Fanout BC Equivalence RTL  Target         Result
============ ======================== ======= ====== ======== ======= ======== ======= === ======= ====== ========= ======= ====== ========= =========== ==== ============== ======
hal_prp_sgl  none                     307,995 56     238.9    32.8    669.1    26.8    0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_tag_ctx  none                     300,771 168    5.3      11.3    784.2    13.0    0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_qstate   POOL_QUEUES=64 QUEUES=80 67,622  2      594.7    71.6    1,049.5  16.4    0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_dma      none                     142,835 77     144.0    44.0    642.8    10.9    0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_be_port  none                     99,633  32     127.7    60.6    631.4    33.2    0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_cq       none                     72,632  40     163.6    63.5    638.2    18.7    0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_features none                     69,474  none   1,037.6  58.9    1,506.3  32.9    0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_admin    none                     58,150  22     714.7    62.2    916.4    16.3    0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_msix     none                     47,599  9      790.2    59.9    946.7    17.6    0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_sq_fetch none                     43,483  16     607.2    56.3    920.5    29.6    0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_fdp      none                     37,898  none   1,185.0  56.8    1,549.3  29.1    0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_hmb      none                     70,659  12     416.6    50.0    806.7    14.9    0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_pi       none                     140,699 48     640.1    47.4    917.9    24.1    0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_arb      none                     23,680  none   912.6    54.7    1,033.5  35.0    0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_ctrl     none                     19,400  none   844.3    63.7    1,392.0  34.0    0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_decode   none                     12,554  none   908.6    43.0    1,071.7  35.5    0   0       0      0         0       0      0         proved      same make pnr-units pass
hal_power    none                     4,293   none   730.6    75.4    933.5    38.3    0   0       0      0         0       0      0         proved      same make pnr-units pass
============ ======================== ======= ====== ======== ======= ======== ======= === ======= ====== ========= ======= ====== ========= =========== ==== ============== ======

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

In the runs of the table every unit met every limit on its routes, and every
unit but ``hal_tag_ctx`` met hold there. ``hal_tag_ctx`` missed hold by 1.1
ps at WC on its routes and was repaired to 11.3 ps, with no pin over a limit
after the repair. The repair of limits alone was tried outside the make
targets on the routed ``hal_power`` of an earlier run, with a slew limit of
45 ps set on the whole design so that pins were over it. It brought 5,611
pins over the limit at WC and 3,001 at BC down to 18 at WC and none at BC,
and WC hold slack fell from 75.5 ps to 39.5 ps.

The check was added for ``hal_tag_ctx``, whose earlier runs on the
placement RTL repaired hold after the clock tree and after global routing to
margins of 0, 5 and 15 ps and each missed hold by a few ps after detailed
routing. In the run with 5 ps the ends that missed were register-to-register
copies in ``u_quota`` (``room_q`` through one inverter to ``room_late_q``),
whose launch and capture registers hang from distant branches of the clock
tree. They are not input paths, so the sender latency does not bear on them,
and a larger margin on estimated wires did not close the miss. On that RTL,
a run with the check had 0.3 ps at WC and -1.2 ps at BC on its routes
(at ``room_late_q[5]``), and the repair ended with 1.3 ps and 2.8 ps
(304,831 cells, 128.3 ps of WC setup slack).

``hal_qstate`` is laid out with 64 pool queues and the 16 admin queues
(below). The clock trees of ``hal_tag_ctx`` and ``hal_prp_sgl`` reach their
registers several hundred ps after the clock port at WC, against the sender
latency of 240 ps, so their hold repairs add many buffers, and in their
earlier layouts they had the smallest WC setup slack of all units together
with ``hal_dma`` (130.4 to 158.6 ps).

Earlier layouts, on older RTL and with a minimum input delay of 0 from
``clk_i`` or a sender latency of 400 ps at both corners, showed where the
flow needed the settings above. The register-file abstracts without full
obstructions gave 922 to 1,560 router violations at their pins, the flow's
own hold repair alone left ``hal_be_port`` 163.4 ps short of hold at WC, and
``hal_dma`` at 40% core utilization failed global routing beside its macros.
``hal_qstate`` at its full size of 272 queues (277,223 placed cells) ran the
detailed router out of the build machine's memory.

The equivalence check runs in the mode in which every power-up state of the
netlist must act as one of the RTL's, with registers free to be merged or
moved and ``clk_i`` as the only clock. The deassertion of the reset of each
unit is timed as recovery and removal at both corners (see above).

The synthesized netlist of ``hal_top`` runs the top-level test
``enable_identify`` in the simulator with the platform's functional cell
models and the macro models of ``rtl/macros.f``, with delays off. A second
testbench, ``dv/gate/hal_gate_reset_tb.sv``, starts the same netlist with
every register unknown, holds the reset for 16 cycles, and then checks for
64 cycles that no valid, ready, interrupt, done or request output is unknown.
Both runs pass in ``make gate-test`` with the netlist of the ``make synth``
run recorded under Whole design (worst slack 2.7 ps). They also passed with
the netlists of the runs on the RTL before protection information (21.1 ps,
-122.2 ps and 11.0 ps).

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
