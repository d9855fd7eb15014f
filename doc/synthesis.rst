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
input delay, minimum   0 ps from the       the sending register sits on the same
                       virtual clock       clock tree (see Layout)
                       ``clk_sender``,
                       240 ps late
output delay, maximum  833.4 ps            30% of the period for logic outside
output delay, minimum  0 ps                hold met with no delay outside
false path             from ``rst_ni``     asynchronous, synchronized in ``hal_rst_sync``
====================== =================== ===========================================

Note that a unit run times a path from an input port to an output port
against 40% of the period. Inside ``hal_top`` most unit ports are driven or
read by registers, so the unit results are pessimistic at the unit borders.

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
clock by 14.9 ps from ``qop_i`` to ``cq_attach_q``. A unit run times an input
port against 70% of the period. ``make synth`` of the whole design has not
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
to a unit output port, which a unit run times against 40% of the period, so
every register-to-register path of the unit, the send stage included, has
at least that slack.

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
paths start at the ``fn_quiesce_i`` input port, which a unit run drives 30%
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
flow's variables, and ``syn/constraints.sdc``, which is also the synthesis
constraint file. The unit is named by ``DESIGN_NAME``, which selects its
area's file list, its core utilization and its parameters. ``make pnr`` runs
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
   a count of signal nets without wires, a wiring check, a design rule
   check of the routed design, and a count at each corner of the pins over
   their maximum slew, capacitance and fanout limits
#. an equivalence check of the routed netlist against a reference written
   from the unit's RTL with the same parameters, with the macros compared at
   their pins
#. a check of the reports, which fails when a section is missing or a line
   cannot be parsed

A unit passes when every signal net is routed, the router and the final
check report no design rule violation, setup and hold slack are not negative
at either corner, no pin is over its maximum slew, capacitance or fanout
limit at either corner, and the equivalence check ends with a proof. The
limits are those of the cell and macro libraries of each corner. A limit
count that is missing from the report, or a line of the timer's limit report
that is neither a heading nor a failing pin, fails the unit.

Inside ``hal_top`` every input of a unit is driven by a register of another
unit on the same clock tree, so the minimum input delays count from the
virtual clock ``clk_sender``. Its source latency is estimated as a tree
insertion delay of 600 ps less 200 ps for skew between units, which is
400 ps at WC, and 0.6 of that at BC (240 ps), because the tree at BC takes
about 0.6 of its WC delay. The trees of the ``hal_dma`` and ``hal_tag_ctx``
runs reached their registers 272 to 820 ps after the clock port at WC, and
the ratio of their BC and WC arrival at the worst input ends was 0.59 to 0.60.
The flow reads one constraint set for both corners, and a clock latency in
the timer has no value per corner, so the BC value of 240 ps is used at both
corners. Input hold at BC is then timed against the launch that the estimate
gives, and input hold at WC against an earlier one than the chip has, which
is pessimistic and can cost hold buffers at the inputs. Synthesis does not
time hold, so the latency does not change its results.

Flow settings that differ from the platform's defaults are listed below.

=========================== ======================== ==============================================
Variable                    Value                    Reason
=========================== ======================== ==============================================
``CORNERS``                 ``WC BC``                setup and hold at both corners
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
                                                     behind them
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
moved and ``clk_i`` as the only clock. Because the reset is a port of each
unit and is false-pathed, the deassertion of the reset is not timed.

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
It gives for each unit the parameters, the placed cells and macros, setup
and hold slack at WC and BC, the design rule violations of the router and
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
