Placement unit
==============

``hal_fdp`` holds the placement configuration that the decoder reads, the
last reported status of every reclaim unit handle, the source of the Reclaim
Unit Handle Status data and the queue of invalid placement identifier
events. It is built from the ``hal_pkg`` constants, and its modules are in
``rtl/fdp``.

=============== ============================================================
module          contents
=============== ============================================================
hal_fdp_regs    placement region registers, rejection rules, configuration
                and namespace rows, lost-event count
hal_fdp_status  status memory of 4 x 16 handles in four banks of flops
hal_fdp_source  job queue, descriptor walk, read and format pipeline, skid
                stage and completion queue
hal_fdp_events  event queue toward the firmware event FIFO
=============== ============================================================

``ruh_ready_o`` and ``job_ready_o`` are low while ``rst_ni`` is low and in the
two cycles after it rises. Every valid output is low in reset.

Registers
---------

An access is decoded in the cycle that ``reg_i.valid`` is high. Read data
and ``cfg_error_o`` follow in the next cycle, and a write shows on ``cfg_o``
and ``rows_o`` from that cycle on, so a commit replaces a whole row between
two cycles. Accesses may come back to back. Reads of ``FW_FDP_COMMIT``, of
unmapped offsets and of any address with bits 11:8 set return zero, and
writes to the row registers or to unmapped offsets are ignored without an
error. A write of ``FW_FDP_LOST_EVENTS`` in the cycle of a lost event leaves
the count at 1, so that event is not lost from the count.

Status memory
-------------

An update accepted on ``ruh_*`` is written in the next cycle. The two read
ports are combinational and each returns the 96 bits of one handle from one
flop row, so a descriptor sees an update whole or not at all. Every entry has
an asynchronous reset to zero.

Status source
-------------

Jobs wait in a queue of two. The source takes the head job, keeps its copy
of NRG, RGIF, NPH and the RUHID list, and walks the descriptors in pairs:
beat b holds the content of descriptors 2b and 2b + 1, whose reclaim group
and placement handle are kept as two positions that step by two each beat.
The header goes into the first beat, and a position at or beyond NRG gives
zero bytes.

===== ======================================================================
stage work
===== ======================================================================
walk  remaining length, packet offset and beat in packet, the two positions
      with their PID and RUHID, and the keep of the job's last beat
1     registered descriptor fields address the two read ports
2     status values registered
3     the beat is formed into the output register, or into the skid
      register while the output is held
===== ======================================================================

Every stage holds while the skid register is full, so ``rd_ready_i`` drives
only the output and skid registers. The next job is loaded in the cycle that
issues the last beat of the current one, so with ``rd_ready_i`` high beats
follow each other without a gap across packets and jobs. Lanes beyond the
keep of a job's last beat are zero.

The handshake of a job's last beat puts its tag into a completion queue of
eight, which offers it from the next cycle with success and DW0 0. The last
beat of a job is issued only while fewer than eight completions are owed, so
with ``cpl_ready_i`` held low the source stops at the ninth job end. Jobs are
served in arrival order.

Events
------

Each ``pid_evt_valid_i`` pulse enters a queue of four, or adds one to
``FW_FDP_LOST_EVENTS`` when the queue is full at that cycle, also when its
head is taken in the same cycle. The head is offered as
``EVT_FDP_INVALID_PID`` with reason 0, the function, arg0 the PID and arg1
the namespace index plus one.

Figures
-------

=============================================== ============== ==================
figure                                          value          measured by
=============================================== ============== ==================
worst slack at 360 MHz, slow corner             433.2 ps       ``make synth-units
                                                               SYNTH_UNITS=hal_fdp=fdp``
cells, area                                     32,259,        as above
                                                5,479.6 um2
status beats with every ready high              2,962 in       ``fdp_rate``
                                                2,962 cycles   (``make test``)
=============================================== ============== ==================

The worst path runs from the remaining length through the last-beat compare,
the issue and the job load back to the remaining length (20 cells).

Unit tests
----------

The testbench ``dv/unit/fdp/tb_hal_fdp.sv`` compares every output with
``fdp_model_pkg``, a model of the register rules and of the status data
written from the interface specification. A descriptor's EARUTR and RUAMW
must equal, as a pair, one value of its handle accepted from before the job
was accepted up to the beat. Updates of the self-checking kind carry the
group, RUHID and a serial number in EARUTR and a RUAMW derived from it, so a
descriptor mixed from two updates is reported as torn. The bench also checks
that outputs hold until taken and that ready and valid outputs are quiet in
reset and the two cycles after.

===================== ==========================================================
test                  content
===================== ==========================================================
fdp_registers         reset values, readback and field masks, every rejection
                      rule, rejected writes change nothing, lost count clear
fdp_registers_random  random back-to-back accesses of every offset with
                      events, against the model each cycle
fdp_commit            staging and commits back to back with reads, rows
                      checked whole every cycle
fdp_shapes            every NRG, RGIF and NPH, length equal to the structure
fdp_lengths           lengths from 4 bytes to 128 KiB, shorter, equal and
                      longer than the structure, not multiples of 64
fdp_rate              long jobs with every ready high, one beat per cycle
fdp_back_to_back      jobs of one to three beats with every ready high
fdp_backpressure      random ready inputs and random update values
fdp_updates           an update every cycle during the jobs, self-checking
fdp_events            event flood with the queue stopped, lost count, clears
                      in the cycle of a loss
fdp_completion_hold   completions held back while twelve short jobs run,
                      exactly eight end and the ninth waits at its last beat
fdp_reset             reset at a random point of the cycle during jobs,
                      updates and events, then zero registers and status
fdp_random_start      random inputs in reset (and random flops in Verilator),
                      then zero state and traffic
===================== ==========================================================

The tests with a ``_s`` suffix repeat a test with another seed. The
saturation of ``FW_FDP_LOST_EVENTS`` at FFFF_FFFFh is not simulated (see
``known_issues.list``).
