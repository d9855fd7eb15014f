Verification
============

The top-level testbench drives ``hal_top`` through behavioural models of every
device at its ports and checks the results against a transaction-level
reference model written from the interface specification. The testbench and
the tests were written without reading the RTL of the units. Where the model
and the RTL disagree, the interface specification decides which one is fixed.

Testbench
---------

The testbench is plain SystemVerilog with classes and runs in the simulator
and in Verilator 5.052 (``--timing --assert``). The top module ``hal_tb``
holds the clock, the reset, the models and the test selection.

====================== =======================================================
file                   content
====================== =======================================================
``hal_tb.sv``          top module, reset, power manager, thermal sensor, port
                       assertions, watchdog, the AXI4-Lite masters
                       ``host_bar`` and ``fw_bus``
``hal_tb_pkg.sv``      host memory, buffer regions, media store, queue and
                       command records, reference model
``hal_tb_host.svh``    class of ``host``: drivers of the 16 functions on the
                       BAR slave, PCIe function state, FLR, queue and command
                       helpers, CQ polling
``hal_tb_fw.svh``      class of ``fw``: firmware on the firmware slave,
                       grants, quotas, namespaces, mailbox, events
``hal_tb_host_mem.sv`` AXI4 slave ``mem`` on ``m_host_*`` with host memory
``hal_tb_backend.sv``  flash back end ``be`` on ``be_*``
``hal_tb_lite.sv``     AXI4-Lite master used by the host and the firmware
``hal_tb_cover.sv``    cover groups sampled at the ports
``hal_tb_sgl.sv``      SGL lists with guard bytes around every described
                       buffer and segment
``hal_tb_steps.svh``   class of the steps shared by the tests and the
                       end-of-test checks, base class ``hal_test``
``dv/tests/*.svh``     the tests, one class each
====================== =======================================================

The host and firmware models, the shared steps and the tests are classes
declared inside ``hal_tb``. Verilator inlines every module task into each of
its callers, so with tasks in modules each test would carry its own copy of
every model task it calls. Class methods are compiled once. The classes reach
the signals and the AXI4-Lite masters of ``hal_tb`` by name, and the
processes that the models run on their own (CQ polling, command time limits,
firmware service, PCIe function state) are forked by each model's
``start()``. A test is a class ``test_NAME`` that extends ``hal_test`` and
implements ``run()``; each test file has a function ``select_<file>_test``
that maps ``+test=NAME`` to a new object of that class.

Verilator builds each testbench in two steps (``tools/simulators.py``).
Verilator writes the C++ with line and user coverage on and concatenates it
into eight files, then make compiles them at ``-O1``, because the default
``-Os`` took over ten minutes per file for ``hal_tb``. A testbench whose tests
took less than 40 s together in the simulator, by ``tools/durations.txt``, is
compiled at ``-O0`` instead, because its build costs more than its runs. The
times of the simulator are taken because they do not depend on this choice.
``hal_tb`` and the unit testbenches of ``hal_tag_ctx``, ``hal_cq``,
``hal_prp_sgl`` and ``hal_be_port`` stay at ``-O1``. The Verilator run-time
library is compiled at ``-O2``, which costs about 9 CPU seconds more than
``-Os`` for its five files. Verilator skips itself
when no source or option changed and make compiles only changed files, so a
second ``make test`` on unchanged sources does not recompile. The largest
function of a test in the generated C++ has about 1,800 lines
(``decode_checks``). The build of ``hal_tb`` was timed with the two commands
that ``make test`` runs, from an empty directory, on the shared 8-core
machine while its load average was between 25 and 35, so the wall times
mostly show the load:

========== ================ ================ ========== ==================
make jobs  Verilator step   compile step     CPU time   peak memory
========== ================ ================ ========== ==================
2          46 s             312 s            494 s      1.8 GiB
8          49 s             612 s            590 s      3.9 GiB
========== ================ ================ ========== ==================

The peak memory is the largest sum over the build's processes, sampled every
second. No single compiler process exceeded 1.8 GiB.

``dv/run_tests.py`` runs the builds and the test runs on ``--jobs`` workers.
The largest Verilator build starts first with every job. The other builds and
the runs wait in one queue ranked by the wall times in ``tools/durations.txt``,
and a free worker takes the longest that is ready. A smaller build ranks by
its own time and that of the runs it holds back, and the runs of a Verilator
testbench become ready when its build ends. A run without a recorded time is
taken to last as long as the longest recorded run of the same test under
another seed, or else as the same test in the other simulator times the
median ratio of the two simulators over the tests of its testbench that have
both, or else as the median run of its testbench. The runner writes the wall and CPU time of each
build and run to ``build/test/times.txt``, and ``--save-durations`` stores
them in ``tools/durations.txt``.

A run may take ``--timeout`` seconds of wall time (900 by default). A test
that needs more has a limit of its own in its list line, ``limit=SECONDS`` for
every simulator or ``limit.verilator=SECONDS`` for one, with the reason in a
comment beside it. That limit counts the CPU seconds of the run's processes,
read from ``/proc`` once a second, so that a loaded machine does not stop the
run early, and the wall time is cut at three times the limit in case the run
hangs without using the CPU. Where ``/proc`` cannot be read, only the wall
limit applies. Such a run ranks by its limit where that exceeds its recorded
time, so it starts as soon as its build is done and does not end the test
step late. ``thermal_smart_counters`` has 2,600 CPU seconds in Verilator,
from its 2.2 million cycles at 1,200 cycles per CPU second and about 40% more.

The simulator compiles a testbench in the run itself. The runner gives it a
cache folder under ``build/test/``, where the compiled image of each
testbench is kept and checked against the sources at the start of every run,
so that later runs of a testbench skip part of the compile. A run of
``hal_tb`` with an unknown test name, which ends in its first cycles, took
10.2 CPU seconds without an image and 1.9 with one, on the shared machine at
a load average of about 39. A run that reaches further still compiles the
code it reaches, as the figures under CI run time show. That compile runs on
one thread beside the one that simulates, which used a fifth to a half less
CPU time on short and busy runs than the simulator's default number of
threads, and a quarter more on the mostly idle ``thermal_smart_counters``
(Simulation, in the tools README).

Under ``make -j`` every worker of the runner, like every proof of ``make
formal`` and every row of ``make mutants``, holds a slot of make's job server
while it runs (``dv/job_slots.py``). The slot that make gave the script is
used first, and further slots are tokens read from the server's fifo and
written back when the job ends. ``.ci/run`` calls make with ``-j`` set to
the number of cores, so lint, synthesis lint, the proofs and the mutants run
beside the test runs and together keep to that number of jobs. The largest
Verilator build holds one slot but compiles with ``--jobs`` processes, as it
did before, so the machine is oversubscribed while it compiles. Make without
``-j``, or an older make that passes its job server only to recursive
recipes, leaves each script with its own ``--jobs`` limit alone.

In Verilator every cycle evaluates the whole of ``hal_top``, busy or idle,
while the simulator is event-driven and runs the whole of
``thermal_smart_counters`` in about 125 s. An earlier profile found 37% of the
run time in the bit-by-bit loops of ``hal_rr_arb``, which was then rewritten
to form its prefix OR and grant index a word at a time, with the same logic.
Its next mask was later taken from the prefix OR of the requests instead of
a second prefix OR of the grant, for the clock. After that change the tests
whose names start with ``common_rr_arb``, ``cq_``, ``msix_``, ``decode_``,
``tags_``, ``ctrl_``, ``arb_`` and ``sq_fetch_`` (88 tests, with the
top-level tests of those names), and the unit tests of ``dv/unit/dma``,
``dv/unit/prp_sgl`` and ``dv/unit/admin`` (64 tests), were run by
``dv/run_tests.py`` in both simulators, and all passed. These are the unit
tests of every unit that holds the arbiter. The rest of the suite was not
run on it.

The present profile was taken on the build that ``make test`` made before its
run-time library was compiled at ``-O2``, running ``thermal_smart_counters``
with ``+max_cycles=50000`` so that the watchdog ends it. On the shared machine
at load averages of 9 to 38, such a run took 28 to 38 CPU seconds, or 1,300 to
1,800 cycles per CPU second. The whole test then needed 3.1 million cycles, so
about 1,700 to 2,400 CPU seconds, and the runner stopped it at its limit of
900 s of wall time after 882 CPU seconds. The shares below come from
``perf record`` over the first 150 s of a run, by generated function:

================================== ====== =====================================
generated code                     share  content
================================== ====== =====================================
sequential logic                   45%    flops of every unit, with a line
                                          coverage counter in each branch
combinational logic                38%    of it 12% in copies that are
                                          evaluated again when a testbench
                                          process resumes
assertion control checks           4.5%   two calls into the run-time library
                                          for each concurrent assertion and
                                          cycle
sampled values                     3.2%   copies of the signals that
                                          assertions and cover groups sample
non-blocking array writes          2.9%   mostly the per-tag counters of the
                                          completion join, written for all
                                          1,024 tags
testbench classes and scheduler    2%
================================== ====== =====================================

A build with ``--prof-cfuncs`` split the same 50,000 cycles by source line.
The largest units were ``hal_qstate`` (13% of that build's time),
``hal_tag_join`` (8%, of which 6% in the loop that forms ``data_zero_d`` for
1,024 tags), ``hal_chunk_buffer`` (5%), ``hal_msix`` (4%) and ``hal_cq_post``
(4%). Breakpoint counts in gdb over 30,000 cycles showed the copies of
combinational logic that read ``pcie_bme``, ``pcie_msix_en``,
``pcie_msix_fmask`` and ``pcie_flr`` running three times per cycle, the
``data_zero_d`` loop among them. The class tasks of the host write these
inputs, and the trigger of those copies in the generated code includes every
resumption of a delayed or dynamically waiting testbench process, the falling
clock edge included. A later count over 20,000 cycles found the same copies
run two and three times a cycle and the loop of the main evaluation eight
times. A testbench that wrote the four signals with nonblocking assignments
kept those copies and ran 50,000 cycles in 18.3 CPU seconds against 18.5, so
the blocking writes were kept.

``thermal_smart_counters`` holds the block nearly idle for most of its run,
at one cycle per microsecond, because the time counters step once a second.
Verilator evaluates the whole of ``hal_top`` every cycle, busy or idle, while
the simulator is event-driven and spends little on an idle cycle. No
testbench loop, forced signal or wait on short delays was found behind the
cost in Verilator, which follows the number of cycles. The test was therefore
cut from 3.1 to 2.2 million cycles. Each stage now has two long stays of
600,000 and 450,000 cycles before the quick crossings of 10,000 cycles each,
so each time counter reaches its one whole second only when the millisecond
remainder of one stay carries into the next. Every check is kept: the
transition counts, both time counters against the sum of the stays, and one
event per stage change. Counted each alone, the stays of either stage give
no whole second, where the first stay in stage 1 used to give one, so the
carry is now checked in both stages. The Verilator run took 817 CPU seconds
at a load average of about 25 and the simulator's run 79, against 2,566 and
153 for the 3.1 million cycles in a clean-clone run of ``.ci/run`` on the
earlier tree. Verilator still takes about ten times as long as the simulator
on this test.

Two rounds of runs of the 50,000 cycles started together gave the
``make test`` build 34.7 and 37.2 CPU seconds and a build without coverage
26.3 and 26.4 s, so the coverage counters take about a quarter of the run
time. The coverage stays in the ``make test`` build, because a separate build
would run every Verilator test a second time for ``make coverage``. The
run-time library at ``-O2`` gained 2% to 10% in five pairs of runs started
together (5% on average), and between nothing and 7% on ``enable_identify``,
``arb_shares_wrr``, ``perf_seq_write`` and ``random_mixed_seed1``.
``-O1 -fstrict-aliasing`` for the generated code gained nothing in three such
pairs, and ``-O2`` for it had not compiled the first two of the eight files
after 1,000 s. In the ``make test`` build, ``thermal_smart_counters`` needs
more than the runner's limit of 900 s per test, so it has a limit of its own
(see below).

Host memory returns reads after a programmable latency, in any order across
IDs and with beats of different reads interleaved, and applies back-pressure
on every channel. A write becomes visible to the host model when its response
is sent. Reads and writes of chosen 64-byte lines can be given a slave error.

The back end completes commands after a random latency and in any order. It
sends read data in packets of one to four 512-byte units (the last of a
transfer may be shorter), interleaved between tags, each tag in offset order,
and completes a read only after its last beat. It returns one write-buffer
credit per received packet after a random delay. Its media store is kept by
namespace and byte address, and blocks never written hold a fixed pattern.

Firmware grants resources, writes the feature defaults, serves the mailbox
(Identify with a 4 KiB move, Asynchronous Event Requests held until a reset of
the function, other commands completed with success or a chosen status) and
drains the event FIFO. A shutdown event is acknowledged at once.

Checks
------

The checks below run in every test.

====================================== ===========================================
check                                  how
====================================== ===========================================
one completion per fetched command     each CQ entry must match an outstanding
                                       (SQ ID, CID) of its function; a second or
                                       unknown one is an error
CQ, SQ ID, status, DW0                 compared with the model; DW0 of I/O is a
                                       fixed function of opcode, CDW10 and CDW11
                                       that the back-end model returns
phase and posting order                each CQ entry write must go to the queue's
                                       next slot with the expected phase, and
                                       never into a slot the host still owns
SQ head                                within the submitted entries, past the
                                       command's own entry, and never past an
                                       entry whose fetch data has not returned
data read back                         every byte of a successful Read equals
                                       what the host wrote, or the fixed pattern
no byte outside a buffer               each AXI write strobe must fall in a
                                       writable buffer of the same function
                                       (CQ, read data, message address); each
                                       read beat must overlap a readable buffer
                                       (doorbelled SQ entry, PRP list page, write
                                       data); AxUSER names the function
entry fetched once                     a second read of one SQ entry is an error
failed decode touches nothing          buffers of a command that fails a decode
                                       check are never read or written
SGL walk                               the model walks each list in host memory
                                       and predicts its status; a failed walk
                                       moves no data and sends no back-end
                                       command
guard bytes                            every byte around and between the
                                       buffers and segments of an SGL list,
                                       and past the transfer in a longer list,
                                       is unchanged when the command completes
ordering rules 1 and 2                 data writes of a command are acknowledged
                                       before its CQ entry is written; messages
                                       never outnumber acknowledged entries
interrupts                             with coalescing off and nothing masked,
                                       one message per CQ entry on each vector
messages per vector (``random_mixed``) the model fires a vector on each entry,
                                       or on THR + 1 aggregated entries or TIME
                                       x 100 us after the first, at any point
                                       from 2 us before to 2 us after; at least
                                       one and at most one message per fire,
                                       none 400 cycles after the vector was
                                       blocked, a message within 4,000 cycles
                                       of a fire of an unblocked vector, and
                                       PBA bits of blocked vectors as the model
                                       has them, except inside the timer window
                                       of an open aggregation or while the
                                       design may run one the model does not
                                       track
timer fire window (``random_mixed``)   an entry inside the window counts in the
                                       open aggregation, and a message inside
                                       it is taken as the timer fire; the
                                       aggregation that the design may have
                                       opened with that entry is not modelled,
                                       so until it has expired the vector may
                                       send a message without a fire and fire
                                       its open aggregation early
end of ``random_mixed``                the test waits until every open
                                       aggregation has fired and its message
                                       limit has passed before the end checks
power states (``random_mixed``)        acknowledged changes to another state,
                                       power state events to another state and
                                       ``FW_PWR_STATE`` equal the states
                                       requested through Power Management; a
                                       request of the current state (function
                                       0 reloads its saved state on reset) is
                                       not a change
commands under reset                   a command outstanding when its function
                                       is reset may complete before the reset
                                       starts or be dropped; none completes
                                       after it, and its writes leave the
                                       blocks unknown to the model
bus master enable                      after the first edge at which a function's
                                       bus master enable is low, at most two reads
                                       and two writes of the function are raised
                                       while it stays low (the DMA's address
                                       queues); a request raised before finishes
                                       its handshake, because AXI does not let a
                                       valid request be withdrawn
AXI attributes                         64-byte aligned, AxSIZE 6, INCR, at most
                                       8 beats, no 512-byte crossing, ARID below
                                       128, AWID below 64, cache and prot values
back-end streams                       tag offsets in order, TUSER.offset and
                                       TKEEP lanes, packets of at most 512 bytes,
                                       a packet only with a credit, no tag
                                       reused while busy, no write packet after
                                       the function's abort
FLR done                               ``flr_done_o`` of a function rises only
                                       when every tag of the function sent to
                                       the back end has completed
reset                                  every ready and valid output low in reset
                                       and for two cycles after it
handshakes                             valid outputs hold their payload until
                                       accepted (concurrent assertions)
progress                               a cycle watchdog and a per-command time
                                       limit
====================================== ===========================================

A test prints ``TEST PASSED`` only when no check failed, at least one check
ran and every command completed.

Tests
-----

Each test is a class selected with ``+test=NAME``, and ``+seed=N`` sets the seed.
Function 0 has 8 SQs, 4 CQs and 5 vectors unless the test says otherwise.

================================ ======================================================= =================
test                             stimulus and expected result                            covers
================================ ======================================================= =================
``enable_identify``              registers before enable, enable, Identify through the   requirements
                                 mailbox with a 4 KiB move at page offsets 0 and 200h
``num_queues_grant``             Number of Queues 000F000Fh returns 00030007h, CQs 1 to  requirements,
                                 4 before SQs 1 to 8, SQ 9 and a second Set fail         guide ex. 2
``create_delete_checks``         every Create and Delete check in order, SQ before its   interface spec
                                 CQ, Delete CQ with an SQ attached
``io_prp_forms``                 Read, Write, Flush, Write Zeroes, Dataset Management    requirements
                                 with PRP1, PRP1 and PRP2, PRP lists, SGL data block,
                                 both LBA sizes, 64 commands at once
``prp_list_mdts_offset``         128 KiB at PRP1 offset 200h and 4h, lists that start    DR3
                                 near the end of their page and chain
``decode_checks``                each decode check with its status and no host access,   interface spec
                                 first failing check decides
``doorbell_checks``              every doorbell check with its event, reason and         interface spec
                                 arguments; a tail behind the old tail before the
                                 fetch lands; doorbells of a disabled function
``sq_wrap_lap``                  full SQs of 16, 9 and 2 entries refilled in batches,    requirements
                                 so tails wrap to just behind the fetch pointer
``fetch_cross_4k``               SQ of 256 entries with fetch pointer 60 and tail 80,    DR6
                                 then every start position of a 100-entry queue
``shared_cq_fill``               four SQs into a CQ of 8 with head doorbells held:       requirements
                                 exactly 7 posted, the rest parked and posted later
``cq_head_db_during_park``       CQ of 4 freed at varying moments while completions      DR4
                                 park, 60 rounds
``pick_stall_no_double``         slow AR acceptance and 300 to 500-cycle reads with 8    DR7
                                 backlogged SQs; no entry fetched twice
``axi_errors``                   read error on write data and on PRP lists, write error  interface spec
                                 on read data, on a CQ entry and on a message, read
                                 error on an SQ fetch
``be_error_data_in_flight``      16 KiB reads failing after 8 KiB among other traffic,   DR9
                                 slow write responses
``interleaved_reads_offset_100`` 16 reads of 4 KiB at offset 100h with 512-byte packets  DR10
                                 interleaved
``delete_sq_inflight``           Delete SQ with 24 commands in a 3,000 to 5,000-cycle    requirements
                                 back end; all complete before the deletion
``features_sel``                 SEL 0 to 3 and 4 to 7, saved values, reload on          interface spec
                                 controller reset, Not Saveable, Not Changeable on a VF
``guide_scenarios``              the reference guide's worked scenarios: SEL 3 = 5h,     requirements
                                 00030007h, 07030302h, 0507h, HCTM 0154015Eh with
                                 samples at 345, 355 and 300 K, APST PS0 to PS2 to PS3
``msix_mask_pba``                vector mask, function mask and MSI-X enable with PBA    interface spec
                                 bits, entries beyond the grant
``coalesce_timing``              threshold of 8, then one entry at TIME 1 and 2 from its requirements
                                 write response to the message's write address, CD
                                 bit, admin CQ exempt
``reset_mid_traffic``            ``rst_ni`` under traffic of two functions, accesses in  requirements
                                 the first cycle after reset, traffic again
``bme_clear_inflight``           bus master enable cleared with 128 KiB transfers in     DR1, R2-1
                                 flight, no request of the function on the bus, held
                                 completions posted once it is set again
``reset_with_aer``               controller reset and FLR with an Asynchronous Event     DR2
                                 Request held by firmware
``shutdown_with_aer``            normal shutdown with an Asynchronous Event Request      DR2
                                 held
``apst_wake_during_request``     doorbell while a request for PS2 waits for its          DR5
                                 acknowledge; PS0 is requested after it
``walk_flood_latency``           function 0 floods 64 SQs with 128 KiB list reads under  DR8
                                 a read limit of 256 units, function 1 QD1 4 KiB read
                                 latency
``arb_shares_wrr``               weights 8/4/4 with bursts of 4 over 10,000 fetches;     DR11, R2-5
                                 two high SQs at weight 5 and burst 4
``vf_reset_mid_traffic``         FLR of function 2 while functions 0, 1 and 3 run        requirements
``write_early_be_error``         128 KiB writes failing after 0, 5 or 10 KiB, then 40    R2-2
                                 writes to reuse every credit
``quota_min_raised``             function 0 holds the tags, function 5's minimum is      R2-3
                                 raised and it is enabled
``rd_limit_fairness``            function 1 with 512 reads and a read limit of 16        R2-4
                                 units, function 2 QD1 latency
``unaligned_write_credits``      300 writes of 4 KiB at dword offsets (9 packets each)   R2-6
``credit_grant_64``              back end grants 64 initial credits                      interface spec
``perf_seq_write``               128 KiB writes, 400-cycle reads: bytes per cycle        requirements
``perf_rand_read``               4 KiB reads on 64 SQs, 2,000-cycle back end             requirements
``perf_flood_latency``           function 0 floods 64 SQs with 4 KiB reads under a read  requirements
                                 limit of 16 units, function 1 QD1 latency
``flood_mgmt_recv``              function 0 floods 64 SQs with I/O Management Receive    requirements
                                 MO 0h, which the decoder completes, with bursts of 8,
                                 weight 64 on both functions and no read limit;
                                 function 1 QD1 4 KiB read latency against its latency
                                 before the flood
``flood_mgmt_recv_msix``         the same with interrupts on every CQ of function 0, a   requirements
                                 vector of its own each, unmasked and without
                                 coalescing
``flood_decode_error``           the same with opcode 80h, which fails decode            requirements
``flood_flush``                  the same with Flush                                     requirements
``flood_write``                  the same with 4 KiB Writes                              requirements
``random_mixed``                 all 16 functions with random commands, PRP, single      requirements
                                 block and list forms and decode errors, back-pressure
                                 and latency on every port, each function disturbed in
                                 mid traffic by a controller reset, an FLR, a bus
                                 master enable toggle, a vector or function mask, and
                                 power state changes on function 0; eight seeds
``sgl_list_shapes``              lists of 1 to 32 blocks at byte addresses and odd       interface spec
                                 lengths in up to eight segments, some straddling a
                                 page, a last segment holding one descriptor, both LBA
                                 sizes; each written with one list and read back with
                                 another and with PRP, then written with PRP and read
                                 with a list
``sgl_list_128k``                128 KiB over 32 blocks in one and in eight segments;    interface spec
                                 33 blocks give Invalid Number of SGL Descriptors at
                                 128 KiB and at 4 KiB; eight 128 KiB lists in flight
``sgl_list_errors``              bit bucket, types 4, 5 and Fh and subtypes 1 and Fh     interface spec
                                 inside a segment give SGL Descriptor Type Invalid;
                                 lists 1 byte and 512 bytes short give Data SGL Length
                                 Invalid, lists 1 byte and 4 KiB long succeed; a
                                 segment or last segment descriptor inside the last
                                 segment gives Invalid SGL Segment Descriptor; a read
                                 error on the first, third or last segment gives Data
                                 Transfer Error; no back-end command for any of them
``sgl_link_subtype``             segment and last segment descriptors with subtype 1     interface spec
                                 and 2 inside a segment give SGL Descriptor Type Invalid
``sgl_list_mixed``               600 commands, half of them lists, with single blocks    interface spec
                                 and PRP, host back-pressure and a slow back end
``vf_reset_latency``             QD1 4 KiB reads of functions 0 and 1 before and during  requirements
                                 an FLR, then a CC.EN clear, of function 2 with 64
                                 commands in flight and a 12,000-cycle back-end abort;
                                 each reset begins as the back end accepts a command
                                 of function 2 and must outlast the abort
``thermal_throttle_rate``        entries fetched in 100 us at stage 1 and 2 with 6 and 2 interface spec
                                 picks per us and one entry per pick
``thermal_smart_counters``       stays in stage 1 and 2 at one cycle per us, then quick  interface spec
                                 crossings; transition and time counters and events
                                 against the test's own count
``coalesce_time_points``         one entry at TIME 1, 2 and 5 with 400-cycle host        requirements
                                 latency, from the entry's write response to the
                                 message's write address
``top_arb_fn_weights``           functions backlogged at weights 3/1, then 5/1/2 with a  requirements
                                 burst of 2 in the first; rounds and shares by function
``reset_alone_rst``              ``rst_ni`` under traffic of three functions; BAR and    requirements
                                 firmware writes and reads and a temperature sample in
                                 the first cycle after reset
``reset_alone_cc_en``            CC.EN clear of function 1 under traffic of three        requirements
                                 functions; register, doorbell, firmware and sensor
                                 accesses right after RDY falls
``reset_alone_flr``              FLR of function 1 as above, accesses right after        requirements
                                 ``flr_done_o`` rises
``reset_alone_shn_normal``,      normal and abrupt shutdown of function 1 as above; no   requirements
``reset_alone_shn_abrupt``       fetched command left, no fetch after SHST reads 10b
``bme_clear_reads``,             ``bme_clear_inflight`` with reads only, writes only,    DR1, R2-1
``bme_clear_writes``,            and reads and writes under one SGL data block each
``bme_clear_sgl``
``perf_seq_read``                128 KiB reads, 400-cycle write responses: bytes per     requirements
                                 cycle
``msix_across_reset``            a message of function 1 behind a stalled address or     interface spec
                                 data channel, then CC.EN clear or FLR; no write to the
                                 old message address after the reset ends
``queue_base_alignment``         Create I/O CQ and SQ at 4 KiB past an 8 KiB page at     interface spec
                                 MPS 1 and at 200h past a page at MPS 0 and 1
``bme_short_clear_cq_order``     bus master enable of function 0 cleared 120 times for   interface spec
                                 1, 2, 3, 5 and 20 cycles, 0 to 3 cycles after a CQ
                                 entry's address or at random, while 28 commands (two
                                 thirds numbered Flushes) stream into one and then two
                                 CQs of 32, with the write address channel ready 30,
                                 50 and 100% of cycles; every entry once, in slot
                                 order with its phase, Flushes in back-end completion
                                 order, and at most two reads and two writes of the
                                 function raised after the first edge of a clear
``doorbell_bad_mixed``           functions 0 to 3 with random traffic and 300 writes     interface spec
                                 between it: doorbells of queues not granted or not
                                 created, tail and head out of range, a head half a
                                 queue past the last head, doorbells of a disabled
                                 function and an idle SQ's tail written again; one
                                 event per bad write in order with its reason and
                                 arguments, none for the others, traffic unchanged
``cq_full_stopped_host``         the host reads a CQ of 8 but writes no head doorbell    interface spec
                                 for 40,000 cycles while its two SQs are kept full of
                                 Flushes and 4 KiB reads and writes; the function's
                                 other CQ and functions 1 and 2, with random commands
                                 of at most 16 KiB, complete at least 100 commands
                                 each meanwhile, exactly 7 entries are posted, then
                                 every parked entry in completion order
``cq_order_held_host``           26 Write Zeroes alternately on SQ 1 and SQ 2 of         interface spec
                                 function 0, sharing CQ 1, complete in the back end one
                                 at a time in an order unrelated to their tags while
                                 the host holds AWREADY low for 300 cycles; all 26
                                 entries in back-end completion order with their
                                 phase, on seeds 1, 7 and 42
``cq_order_decode_held``         13 Write Zeroes of SQ 1 completed by the back end one   interface spec
                                 at a time while the host holds AWREADY low, then a
                                 command with an invalid opcode on SQ 2 sharing CQ 1;
                                 all 13 entries in back-end completion order ahead of
                                 the failure, on seeds 1, 7 and 42
``cq_order_walk_held``           the same with a 12 KiB Read whose PRP list holds an     interface spec
                                 entry at a nonzero page offset, Invalid PRP Offset
                                 posted behind all 13
``cq_order_mixed``               90 commands on 2 or 3 SQs sharing a CQ (Write Zeroes    interface spec
                                 completed in random order, invalid opcodes and Reads
                                 with a bad PRP list entry) under random AWREADY stalls;
                                 Write Zeroes in back-end completion order, and every
                                 pair with a failure ordered where the two are more than
                                 50 cycles apart, on seeds 1, 7 and 42
``cq_order_failure_first``       6 Write Zeroes of SQ 1 held in the back end, then 4     interface spec
                                 invalid opcodes on SQ 2 sharing CQ 1 fetched while the
                                 host holds AWREADY low and left for four times one
                                 failure's fetch to entry time (at least 200 cycles)
                                 before the Write Zeroes complete in random order; every
                                 failure posted ahead of every Write Zeroes and these in
                                 back-end completion order, on seeds 1, 7 and 42
``admin_cq_order_fw_held``       firmware holds a Set Features that it owns while 24     interface spec
                                 block Set Features with SV set are submitted under a
                                 stalled admin CQ post, and completes it once their
                                 save events stop. The Sets saved before firmware's
                                 completion write are posted ahead of it and the rest
                                 behind it, on seeds 1, 7 and 42
``admin_cq_order_hmb_held``      the same with a Host Memory Buffer disable, held by     interface spec
                                 the buffer unit until firmware releases the buffer, in
                                 place of firmware's command, on seeds 1, 7 and 42
``admin_cq_order_field_check``   rounds of 8 to 18 block Set Features with SV set, each  interface spec
                                 400 cycles after the save event of the one before (a
                                 round ends early at a Set with no save event within
                                 3,000 cycles), then an admin command with FUSE 01b,
                                 while the host holds AWREADY low; the command is
                                 posted behind every Set of its round with Invalid
                                 Field in Command, on seeds 1, 7 and 42
``admin_cq_order_fw_reorder``    firmware pops two Set Features that it owns and, under  interface spec
                                 a stalled admin CQ post, completes the second popped
                                 and at least 400 cycles later the first, while 24 block
                                 Set Features with SV set complete between and after;
                                 the entries follow firmware's completion writes at its
                                 port and the save events, on seeds 1, 7 and 42
``prp_chain_offset``             Reads and Writes of 128 KiB whose first PRP list page   interface spec
                                 ends in a chain pointer with a page offset (n from 1
                                 to 8, k from 1 to 16, and 8 KiB pages); Invalid PRP
                                 Offset with DNR, no read behind the pointer, no
                                 back-end command and no data moved, with aligned
                                 commands of the same shape passing between them
``fw_move_chain_offset``         firmware moves of C2h and C1h commands whose PRP2 page  interface spec
                                 chains with a page offset; the move that needs the
                                 bad pointer ends with an error and reads nothing
                                 behind it, the move before it passes
``features_power_up``            defaults and saved values written by firmware after     interface spec
                                 ``rst_ni`` take effect from the first enable on
                                 function 0 and a virtual function (Get SEL 0, thermal
                                 stage, coalescing), and a later write only after a
                                 controller reset
``ivc_saved_per_vector``         Interrupt Vector Configuration saved for one vector;    interface spec
                                 SEL 2 of an unsaved vector gives the default, the
                                 load after a controller reset takes saved or default
                                 per vector, firmware reads and restores the bitmap
``flr_slow_writes``              FLR of function 5 while functions 0 to 7 run random     requirements
                                 traffic with write responses after 800 to 2,500
                                 cycles, so that all 64 write IDs are held; every other
                                 function posts entries during the FLR, one FLR event
                                 and one back-end abort, function 5 runs again after it
================================ ======================================================= =================

The counterexamples of the protocol models become the tests below. The
models' ``cq_post_gap_of_one`` and ``sq_tail_on_landing`` are unit tests.

================================ ======================================================= =================
test                             stimulus and expected result                            model variant
================================ ======================================================= =================
``cq_irq_after_write_ack``       pairs of entries written back to back with write        ``irq_on_issue``
                                 responses from 1 to 400 cycles, so the second is often
                                 acknowledged first; no message ahead of its entry
``sq_head_waits_for_landing``    two fetches of one SQ, the second delayed 2,000 cycles  ``sq_head_from_fetch``
                                 in host memory; no reported head passes it
``cq_park_order``                six Flushes into a CQ of 4 with a head doorbell at a    ``no_park_bypass``
                                 varying moment; entries in back-end completion order
``cq_drain_finds_full``          three completions into a CQ of 2, one entry freed at a  ``drain_never_full``
                                 time; exactly one posted per doorbell, in order
``sq_tail_laps_prefetch``        SQ of 4 with one fetch delayed 1,500 cycles and a tail  ``sq_check_fetch``
                                 write of old tail + 3; ``DB_TAIL_LAPS`` and one
                                 completion
``cq_head_db_during_park``       listed above                                            ``drain_on_doorbell``,
                                                                                         ``drain_without_forward``
================================ ======================================================= =================

Cover groups
------------

``hal_tb_cover.sv`` samples the ports of ``hal_top`` and reports its bins
through ``make coverage``. Commands are taken from the SQ entries as their
fetch data returns on ``m_host_r*``, statuses and CQ state from the CQ entry
writes on ``m_host_w*``, register and doorbell writes from ``s_bar_*``. The
host memory map of the testbench tells which lines are SQ entries, CQ slots
and PRP list pages, and the reference model gives the HCTM thresholds.

===================== =========================================================
group                 bins
===================== =========================================================
``io_commands``       I/O opcode (Flush, Write, Read, Write Zeroes, Dataset
                      Management, invalid), and Read and Write crossed with the
                      data pointer: PRP entries, PRP list, SGL data block, SGL
                      segment or last segment
``admin_commands``    Delete and Create I/O SQ and CQ, Identify, Set and Get
                      Features, Asynchronous Event Request
``statuses``          every status that the block posts (the status table of
                      the interface specification without Internal Error and
                      Command Abort Requested, which are never posted)
``queue_sizes``       admin and I/O queues of 2, 3 to 16, 17 to 256, 257 to
                      4,095 and 4,096 entries
``sq_wraps``          a tail doorbell below the previous tail, admin and I/O
``cq_wraps``          an entry written to slot 0 with phase 0, admin and I/O
``cq_fulls``          an entry that leaves the CQ full (tail + 1 equal to the
                      last head doorbell), admin and I/O, by queue size
``arbitration``       CC.AMS at enable: round robin, weighted round robin with
                      urgent
``power``             acknowledged power state 0, 1, 2, 3 and above 3
``thermal``           stage 0, 1 and 2 of each temperature sample
``resets``            ``rst_ni`` after the first reset, CC.EN cleared, FLR,
                      normal and abrupt shutdown
===================== =========================================================

Measurements
------------

The measuring tests print lines that start with ``measure:`` and fail when a
target is missed.

============================================ ================================ ==============
measurement                                  test                             target
============================================ ================================ ==============
bytes per cycle, 128 KiB sequential writes,  ``perf_seq_write``               at least 40
400-cycle host reads
commands per 100 cycles, random 4 KiB reads  ``perf_rand_read``               at least 1
on 64 SQs, 2,000-cycle back end
QD1 4 KiB read latency under a flood of 64   ``perf_flood_latency``,          at most +25%
SQs                                          ``walk_flood_latency``,
                                             ``flood_mgmt_recv``,
                                             ``flood_mgmt_recv_msix``,
                                             ``flood_decode_error``,
                                             ``flood_flush``, ``flood_write``
coalesced interrupt after a threshold fire,   ``coalesce_timing``              within 2 us
entry write response to message write
address
fetches per round and 10,000-command shares  ``arb_shares_wrr``,              exact, within
                                             ``top_arb_fn_weights``           one burst
QD1 4 KiB read latency of other functions    ``vf_reset_latency``             at most +25%
during an FLR or CC.EN clear of a function
entries fetched per us at thermal stage 1    ``thermal_throttle_rate``        the programmed
and 2, one entry per pick                                                     rate, within
                                                                              one us
coalesced interrupt, entry write response to ``coalesce_time_points``         within 2 us
message write address
bytes per cycle, 128 KiB sequential reads,   ``perf_seq_read``                at least 44
400-cycle host write responses
============================================ ================================ ==============

Flexible Data Placement
-----------------------

The top-level tests are in ``dv/tests/fdp.list`` and
``dv/tests/fdp_stress.list`` and run in both simulators like the others.
Their runs are recorded under `Runs`_.

The back-end model gains the update side of placement. It sends
``be_ruh_*`` updates of random handles at random times, and for an RUH
Update it moves every valid handle to a new reclaim unit, reports the new
RUAMW on ``be_ruh_*`` before it completes the command, and completes with
Invalid Field in Command when any identifier is invalid. With
``update_early_bytes`` set, it completes an update with success at the end of
the packet that brings its data to that many bytes, and takes the rest of the
data afterwards, which the back-end protocol allows for host-to-device
commands. Firmware writes the placement region and commits the rows before it
enables placement.

================================ ======================================================= =================
test                             stimulus and expected result                            covers
================================ ======================================================= =================
``fdp_place_rgif_nrg``           placed Writes and Write Zeroes under every RGIF from 0  interface spec
                                 to 13 with each NRG it allows up to 4, on namespaces of
                                 1 to 8 handles with different RUHIDs, where every valid
                                 PID gives valid 1, host_pid 1 and the group and RUHID
                                 of its row in the back-end command
``fdp_place_invalid``            PIDs with the group at or above NRG, the handle at or   interface spec
                                 above NPH, or both, whose writes complete with handle 0
                                 of group 0 and host_pid 0 in the back-end command and
                                 one ``EVT_FDP_INVALID_PID`` each with function, PID,
                                 NSID and reason 0
``fdp_place_dtype0_dspec``       DTYPE 0 writes with random nonzero DSPEC give handle 0  FDP3
                                 of group 0 with host_pid 0 and no event while placement
                                 is enabled, and a zero ``place`` while it is disabled
``fdp_place_dtype_errors``       DTYPE 1 and 3 to Fh, and DTYPE 2 with placement         interface spec
                                 disabled, give Invalid Field in Command with no host
                                 access and no back-end command, and a command that also
                                 fails an earlier check gets that check's status
``fdp_io_mgmt_mo``               I/O Management Receive and Send with MO 0h complete     interface spec
                                 with success and no transfer, other MO values give
                                 Invalid Field in Command and MO 1h with placement
                                 disabled FDP Disabled, and a Send with NPID + 1 equal
                                 to ``FW_FDP_MAXPIDS`` passes while one above fails
``fdp_status_lengths``           RUH Status of 4 bytes up to 128 KiB for NRG x NPH from  interface spec
                                 1 to 32, shorter than, equal to and longer than the
                                 data structure, with zero bytes beyond it, and one
                                 above MDTS failing with Invalid Field in Command
``fdp_status_prp_list``          RUH Status over PRP1 alone, PRP1 and PRP2, and PRP      interface spec
                                 lists at page offsets 0, 200h and 4h, across pages
``fdp_status_sgl``               RUH Status over one SGL data block and over lists of    interface spec
                                 several blocks in segments, with guard bytes around
                                 every block
``fdp_update_round_trip``        RUH Update with NPID from 0 to MAXPIDS - 1 (CDW10 =     FDP1, FDP2
                                 0003_0001h among them) under several RGIF and NRG
                                 settings, with valid and invalid identifiers, then RUH
                                 Status, which shows every handle that the back end
                                 moved, and Invalid Field in Command for a list with an
                                 invalid identifier
``fdp_cfg_rules``                every write that the placement region rejects sets      interface spec
                                 ``CFG_ERROR_FDP`` and changes nothing, accepted writes
                                 and commits read back through the row registers, and a
                                 write to ``FW_FDP_LOST_EVENTS`` clears it
``fdp_status_during_update``     ``be_ruh_*`` updates of the handles of a RUH Status in  interface spec
                                 every cycle of its transfer, with each descriptor's
                                 EARUTR and RUAMW from one update
``fdp_commit_during_status``     a commit of the namespace's row and a ``FW_FDP_CONFIG`` FDP5
                                 write during a RUH Status, whose NRUHSD and descriptors
                                 all come from the row at decode
``fdp_commit_during_write``      commits of a namespace's row at random points of a      interface spec
                                 stream of placed writes to it, where a write fetched
                                 after the commit's write response uses the new row, one
                                 decoded before it the old, and one in between either
                                 row whole
``fdp_event_flood``              writes with invalid PIDs at the decoder's full rate     FDP3
                                 while other event sources are busy and firmware drains
                                 the event FIFO slowly, then not at all, with the
                                 decoder at its rate throughout, read from CQ entries
                                 1,000 to 5,000 of placed Write Zeroes and I/O
                                 Management Receive MO 0h in turn
``fdp_flood_varied_latency``     6,000 commands across 8 SQs of 1,024 entries on 2 CQs,  interface spec
                                 one-block Write Zeroes with the invalid PID 2000h on
                                 the odd SQs and I/O Management Receive MO 0h on the
                                 even ones. The back end completes each command after 1
                                 to 300 cycles. Every status and placement event is
                                 checked. Seeds 1 to 3, and
                                 ``decode_flood_varied_latency`` with DTYPE 0
``fdp_flood_batch_latency``      the same flood with a back end that holds its           interface spec
                                 completions for 600 cycles and then offers those due
                                 for 300, in turn
``fdp_reset_status``             FLR, CC.EN clear and bus master enable clear of a       interface spec
                                 function during its RUH Status, whose data is dropped
                                 and which completes as a Read of that function would,
                                 while other functions run on
``fdp_reset_update``             the same resets during an RUH Update, whose data is     interface spec
                                 discarded or sent poisoned under the function's abort,
                                 and 16 later updates that each find a translation row
``fdp_wait_order``               four functions keep RUH Updates waiting for a           interface spec
                                 translation row (2,000-cycle back end), then RUH Status
                                 reads waiting for a job place (host write channel ready
                                 one cycle in five), function 0 with a 4 KiB Read before
                                 each so that its commands arrive fresh; a function that
                                 waits is served within one freed place per waiting
                                 function
``fdp_update_early_complete``    120 updates of 768 to 1,367 identifiers from two        FDP2,
                                 functions on two namespaces, completed by the back end  interface spec
                                 after their first packet while 24 are in flight and
                                 namespace 1 is committed between two rows of eight
                                 handles; every identifier, also those after the
                                 completion, translated from the command's row at
                                 decode, with other updates dispatched meanwhile
``fdp_ruh_first_cycle``          ``be_ruh_*`` offered from the first cycle after         FDP4
                                 ``rst_ni`` rises and taken from the third, and a RUH
                                 Status before any update reading zero, after the first
                                 reset and after one in mid-traffic
``perf_seq_write_placed``        ``perf_seq_write`` with every write placed: bytes per   requirements
                                 cycle
``fdp_status_rate``              RUH Status transfers of 128 KiB at page offset 0: host  interface spec
                                 write beats per cycle in steady state
``random_mixed``                 gains placed writes, RUH Status and RUH Update on       requirements
                                 namespaces with random rows, firmware commits and
                                 ``be_ruh_*`` updates at random times, with every check
                                 of the model
================================ ======================================================= =================

The reference model resolves the placement of every write from the rows and
the configuration that it keeps from the firmware writes, and makes the
checks below in every test.

======================== ==============================================================
check                    how
======================== ==============================================================
placement                the ``place`` field of every ``BE_CMD_IO`` equals the model's
                         resolution from the row and configuration at decode, and
                         around a commit that of either row
translated identifiers   every 16-bit lane pair of an update's write data equals
                         ``hal_ruh_xlate_t`` of the host's identifier under the
                         command's row
RUH Status bytes         header and identifiers come from the command's row, and each
                         descriptor's EARUTR and RUAMW equal one ``be_ruh_*`` update of
                         that handle (zero before any), no older than the last one
                         accepted before the command was fetched and no newer than the
                         descriptor's host write
placement events         every ``EVT_FDP_INVALID_PID`` matches an invalid-PID write of
                         its function in decode order, with PID, NSID and reason 0
lost count               events delivered plus ``FW_FDP_LOST_EVENTS`` equal the
                         invalid-PID writes while the event FIFO has not overflowed,
                         and stay below them once it has
======================== ==============================================================

Note that ``hal_admin`` takes a granted event in every cycle and drops it
when its FIFO is full. The queue of four in ``hal_fdp`` therefore fills
only while other event sources win the arbitration, and events lost at a
full FIFO show only in its overflow flag. ``fdp_event_flood`` keeps other
sources busy for that reason, but at the decoder's rate of one event every
two cycles the queue may never fill at the top level. The unit tests of
``hal_fdp`` fill it by holding ``evt_ready_i`` low.

Half of the entries in the rate window of ``fdp_event_flood`` are completed
by the decoder and half by the join, about 500 cycles after their decode.
The count in the window therefore differs from the decoder's count by the
change in the number of back-end commands in flight across it, by a few
either way, even with the decoder at exactly one entry every two cycles. In
Verilator with seed 1 the window reads just below 0.5 and the test fails
(listed in ``known_issues.list``). A probe of that run and of the simulator's
run found no cycle lost within the window in the decoder, the completion
merge or the CQ post. In Verilator the decoder routed 4,003 entries in the
window's 8,007 cycles, and 2,003 Write Zeroes were dispatched in it against
2,000 completed. These runs and the probe predate the current completion
merge. The unit test ``tags_merge_switch`` measures that merge across
changes between the decoder and the join (see the unit document Command
decoder and tag manager, section Completion join).

The unit testbenches of ``hal_decode`` and ``hal_be_port`` gain placement
cases, and ``hal_fdp`` has a testbench of its own in ``dv/unit/fdp``. Their
expected values come from the unit models, written from the interface
specification.

================ ======================================================================
unit             checks
================ ======================================================================
``hal_fdp``      rules of the register block with read data one cycle after the access,
                 commits in one cycle and one ``cfg_error_o`` pulse per rejected write,
                 status memory writes in every cycle beside two reads, packets of 512
                 bytes with the transfer offset on every beat, lanes and TKEEP, one
                 beat per cycle under ``rd_ready_i`` back-pressure, the completion
                 after the last beat's handshake, the event queue of four with the lost
                 count, and ready low in reset and the two cycles after it
``hal_decode``   placement lookup for every RGIF, NRG, NPH and PID against the decode
                 model, the DTYPE, MO and NPID checks in their order, the ``fdp`` copy
                 of every command, an event pulse only for a command that passes its
                 checks, and one entry every two cycles with every write placed
``hal_be_port``  jobs to ``hal_fdp`` under the read limit, ``place`` on every command,
                 status packets merged at packet boundaries between interleaved
                 back-end packets, status data dropped under quiesce and bus master
                 enable clear, the completion merge, translated update beats beside
                 unchanged beats of other tags, dispatch waiting while 16 rows are
                 taken until a completion frees one, each function's commands at each
                 port in the order they were queued, one function's commands at one
                 every two cycles (``be_port_dispatch_rate``), and waiting jobs and
                 updates served before the sends of other functions exceed one per
                 other function plus those already under way (``be_port_wait_order``)
================ ======================================================================

The merge of status packets into the read stream of ``hal_be_port`` gets a
proof with SymbiYosys at a small size, with back-end and status packets of
several tags as free inputs under the stream rules. It shows that the beats of each packet
leave whole and contiguous and that the packets of each tag leave in
offset order. The property is also written as concurrent SVA in the unit
and runs in every unit test of ``hal_be_port``. Its size and depth are
recorded in the document Formal proofs once it runs.

The placement tests that measure print ``measure:`` lines like the others
and fail when a target is missed.

============================================ ============================ ==============
measurement                                  test                         target
============================================ ============================ ==============
bytes per cycle, 128 KiB sequential writes,  ``perf_seq_write_placed``    at least 40
every write placed, 400-cycle host reads
host write beats per cycle of RUH Status     ``fdp_status_rate``          one per cycle
data in steady state
turns between two dispatches of a function   ``fdp_wait_order``           at most one per
that waits all along for a translation row                                waiting
or a status job place                                                     function
decoder entries per cycle, twice the rate of ``fdp_flood_varied_latency`` 0.5
Write Zeroes 500 to 2,500 at the back-end
command port, also with DTYPE 0
============================================ ============================ ==============

Host Memory Buffer
------------------

The top-level tests of the buffer are in ``dv/tests/hmb.list`` and run in
both simulators like the others. They drive the ``hmb_*`` ports through a
back-end port model (``dv/tb/hal_tb_hmb_port.sv``) and predict every outcome
with the buffer part of the reference model (``dv/tb/hal_tb_hmb.svh``),
both written from the interface specification.

The reference model keeps the limits that firmware wrote (HMMIN, HMMINDS,
HMMAXD, HMNAR), the state of the buffer (disabled, list read in progress,
enabled, waiting for release, draining), the enabled buffer's layout and the
kept record. For a Set Features 0Dh it makes checks 1 to 8 of the
specification's table in order, reading the list from host memory and its
read error from the planted error lines, and gives the status, whether the
list is read, the returned flag and the expected events. For a Get Features
0Dh it gives the status, DW0 and the 4 KiB of attributes data for every SEL.
For an access it gives the set of statuses allowed at acceptance. The set
holds one status while the state is settled, and the statuses of both states
while a change is in progress whose instant the testbench cannot see (an
enable before its completion, the release write before its response, a reset
of function 0 from the CC.EN or FLR request to the reported end, a closure
from the Set Features that requests the non-operational state to
``pm_req_o``). A reset of function 0, a bus master enable clear and a
closure widen the sets of requests already accepted by aborted, host error
and restricted.

The back-end port model issues random reads and writes of 1 to 512 bytes
inside one 512-byte window, with random back-pressure on each of its
channels. It keeps a shadow of the bytes that it wrote, by offset. A read's
expected bytes are taken at its acceptance from the shadow, or from host
memory through the model's translation where the back end never wrote, and
are compared once every write accepted before it has been answered. Bytes of
a write that did not report success are not compared until they are written
again. Host memory buffer writes that landed are checked against the shadow
through the model's translation at the end of each test, so a write that
lands in another descriptor's region is found. In one mode the port model
offers a write's beats from the cycle the write is posted, ahead of its
request, and offers them again after ``rst_ni`` for the writes still waiting
on the port. It counts the cycles in which a beat was on the port before its
request had been taken.

======================== ==============================================================
check                    how
======================== ==============================================================
buffer host accesses     host memory accepts a read or write of function 0 only inside
                         an open descriptor region, and a read inside the list while an
                         enable's list read may run; regions open at an enable's
                         submission and close at the completion of the disable or at
                         the reported end of a reset of function 0
non-operational stay     while HMNARE is in effect, no buffer access without the admin
                         flag is on the host when ``pm_req_o`` asks for a
                         non-operational state, and none reaches the host until the
                         operational state that ends the stay is acknowledged
status                   every read beat and write response carries a status in the
                         model's set of the request
order                    read beats come back in read request order with the request's
                         ID, keep and last, and write responses in write request order
read data                compared with the shadow; refused beats carry zero data
placement                every byte that the back end wrote and that landed lies in
                         host memory at the model's translation of its offset
events                   ``EVT_HMB_ENABLED`` with the returned flag, HMDLEC and HSIZE,
                         and ``EVT_HMB_DISABLE_REQUEST``, in order, and none left over
registers                ``FW_HMB_STATE`` (the bits the model knows), ``FW_HMB_HSIZE``,
                         the list address and count after every enable and disable,
                         and ``CFG_ERROR_HMB`` after every write of the region
Set and Get 0Dh          status and DW0 of every command, and every byte of the
                         attributes data
quiet ports              ``hmb_req_ready_o``, ``hmb_wdata_ready_o``,
                         ``hmb_rdata_valid_o`` and ``hmb_wrsp_valid_o`` low in reset
                         and in the two cycles after it, and read beats and write
                         responses held until accepted
======================== ==============================================================

Firmware writes the limits, serves both events, and writes
``FW_HMB_RELEASE`` a programmable number of cycles after a disable request.

================================ ======================================================= =================
test                             stimulus and expected result                            covers
================================ ======================================================= =================
``hmb_enable_1``,                enable with 1, 8 and 32 descriptors of mixed sizes and  interface spec
``hmb_enable_8``,                a list at a 16-byte offset in its page, random
``hmb_enable_32``                accesses with admin-flagged ones among them, Get
                                 Features before and after a disable, a return with MR
                                 that reads back what was written, and for 32
                                 descriptors a second buffer at 16 KiB pages
``hmb_refusals``                 HMDLEC 0 and above HMMAXD, HSIZE 0, below HMMIN and     interface spec
                                 beyond 2^40 bytes, zero BSIZE, BADD off the page, a
                                 sum unequal to HSIZE, SV set, Set and Get on a
                                 virtual function, an enable while enabled, and an
                                 enable or disable during a slow enable and during a
                                 disable that firmware releases late, each with its
                                 status and no access to any descriptor region
``hmb_list_error``               an AXI error on the list read and a list read with bus  interface spec
                                 master enable clear give Data Transfer Error and drop
                                 the record, so the next enable with MR is not returned
``hmb_return``                   MR with an identical list is returned; one descriptor   interface spec
                                 moved, another HSIZE, another list address, MR clear
                                 and another MPS are not
``hmb_return_after_reset``       a controller reset and an FLR of function 0 disable     interface spec
                                 the buffer, keep the record, and a return with MR
                                 reads back what was written before
``hmb_disable_outstanding``      a disable with 40 accesses issued under a 2,000-cycle   interface spec
                                 host latency completes only after every accepted one
                                 is answered, no access follows the completion, and
                                 later requests are disabled
``hmb_requests_disabled``        requests before any enable and after a disable are      interface spec
                                 disabled with zero data, and refused writes take their
                                 beats
``hmb_out_of_range``             requests at and beyond HSIZE, across a window, and of   interface spec
                                 600 and 513 bytes are out of range with no host access;
                                 the last windows of the buffer succeed
``hmb_host_errors``              reads and writes whose host lines answer SLVERR get     interface spec
                                 host error, the others succeed
``hmb_bme_clear``                bus master enable of function 0 cleared during traffic  interface spec
                                 gives host errors and leaves the buffer enabled
``hmb_get_sel``                  Get Features 0Dh with SEL 0 to 3 over PRP1 alone and    interface spec
                                 over PRP1 at offset F00h with PRP2, disabled, enabled
                                 with MR and HMNARE while HMNAR is clear, and with HMNAR
``hmb_hmnare_closure``           HMNARE with reads and writes outstanding under a        HMB1
                                 2,000-cycle host latency when PS4 is requested; no
                                 plain access is on the host at the request or in the
                                 state, plain requests are restricted, admin-flagged
                                 ones succeed, and buffer traffic never wakes the device
``hmb_window_order``             two overlapping writes and a read of one window, 60     HMB2
                                 times, with the host answering writes after 10 to
                                 1,500 cycles in any order; the read and host memory
                                 show the later write
``hmb_reset_on_bus``             24 writes of 512 bytes under a 2,000-cycle write        HMB3
                                 latency and a controller reset of function 0 once 8
                                 are on the bus; an aborted write did not land and a
                                 successful one did, and a return with MR reads back
                                 every write that succeeded
``hmb_small_last_entry``         entries of 256, 256 and 128 pages of 16 KiB with        HMB4
                                 HMMINDS 4 MiB and HMMIN 10 MiB enable, and the last
                                 windows of the small entry are read and written
``hmb_vf_reset``                 a controller reset and an FLR of function 1 during      interface spec
                                 buffer traffic leave every buffer access successful
``hmb_first_cycle``              a request offered during ``rst_ni`` and one offered     requirements
                                 right after the end of a reset of function 0 are
                                 taken and answered as disabled
``perf_rand_read_hmb``           ``perf_rand_read`` with one 64-byte buffer read per     requirements
                                 command
``hmb_latency_rate``             single 64-byte reads with a 100-cycle host and the      interface spec
                                 DMA idle, then 400 reads and 400 writes of 512 bytes
``random_hmb``                   eight rounds of buffer traffic beside I/O and Get       requirements
                                 Features 0Dh, each ending in a controller reset, an
                                 FLR, a bus master enable toggle, a power state change
                                 or a disable of the buffer, then an enable with MR
                                 random, under random latencies and back-pressure, on
                                 seeds 1 and 2
``hmb_zero_length``              requests of length 0, read and write, with and without  interface spec
                                 the admin flag, at six offsets of a window and at the
                                 end of the buffer, are disabled before an enable and
                                 after a disable and out of range while enabled, each
                                 with one beat of keep zero and no host access; 750
                                 requests of which every third has length 0, with write
                                 data after and ahead of its request, leave the data of
                                 the others intact
``hmb_drop_unit_scope``          with one tag for function 0, an enable of another list  interface spec
                                 dropped by a controller reset and by an FLR while the
                                 host holds its list read 3,000 cycles, and a disable
                                 dropped by each while firmware holds the release; no
                                 CQ entry and no ``EVT_HMB_ENABLED`` for a dropped set,
                                 the reset ends after the list read's last beat, a late
                                 release is ignored, and the next Set is served and
                                 returns the kept record
``hmb_set_ready_wait``           a second enable and a disable of function 0 get Command interface spec
                                 Sequence Error while an enable waits 40,000 cycles for
                                 its list read and while firmware holds a disable's
                                 release, twice each; meanwhile Set and Get Features,
                                 Identify, queue creation and deletion, a write and a
                                 Set Features 0Dh on functions 1 and 2, and Get Features
                                 0Dh, Get Features and a read on function 0 complete
                                 before the waiting set
``hmb_status_at_issue``          64-byte requests, each on its own host line, offered in HMB1
                                 every cycle from about 100 cycles before the expected
                                 start of a closure (PS4 with HMNARE) to 40 cycles after
                                 ``pm_req_o``, and from the Set Features that wakes the
                                 device to 40 cycles after the acknowledge, in four
                                 rounds (reads, writes, both, both with admin-flagged
                                 ones); every answer is checked against the closure
                                 rule of the interface specification, and no restricted
                                 request reaches its host line
``hmb_wdata_early_seed1``,       six rounds of buffer traffic with 70% writes, whose     interface spec
``hmb_wdata_early_seed2``,       data the port model offers ahead of the request, under
``hmb_wdata_early_seed3``        random request gaps and back-pressure, each round
                                 ending in nothing, a disable, a controller reset or an
                                 FLR, then a write that waits on the port through
                                 ``rst_ni``, on seeds 1, 2 and 3
================================ ======================================================= =================

============================================ ============================ ==============
measurement                                  test                         target
============================================ ============================ ==============
commands per 100 cycles, random 4 KiB reads  ``perf_rand_read_hmb``       at least 1
on 64 SQs with one 64-byte buffer read each,
2,000-cycle back end
cycles that the block adds to a buffer read  ``hmb_latency_rate``         at most 24
with the DMA idle
bytes per cycle of 512-byte buffer reads     ``hmb_latency_rate``         printed, no
and of writes alone, 100-cycle host read and                              target
10 to 40-cycle write latency
============================================ ============================ ==============

A read or write of length 0 is out of range, with one beat whose keep is
zero, and ``hmb_zero_length`` sends them at the top level. The proof of the translation
at four descriptors is ``hmb_xlate`` of ``make formal``, and its simulation
form runs as ``formal_hmb_xlate``.

The 23 tests of ``dv/tests/hmb.list`` were first run by ``dv/run_tests.py``
in both simulators on the design with the buffer unit, its DMA clients and
the admin, features and power changes merged. 19 passed in both and four
failed in both. ``hmb_disable_outstanding`` saw requests accepted before the
``FW_HMB_RELEASE`` write answered as disabled, on a buffer unit older than
its final RTL, and ``hmb_get_sel`` and both ``random_hmb`` seeds tripped the
bound of ``outstanding_range_a`` in ``hal_admin_mover``, which allowed seven
open writes where a 4 KiB move to an address off a 512-byte boundary takes
nine chunks. With the final buffer unit and the bound set to the chunks of
such a move, all 23 pass in both simulators in the ``make test`` run of
``.ci/run``.

The page add of the translation was later split over two stages, which
adds one cycle to every buffer access. The 23 tests were then run again by
``dv/run_tests.py`` in both simulators, together with the 18 buffer unit
tests and ``formal_hmb_xlate``, and all passed. The figures of that run are
below.

============================================ ============================ ===================
measurement                                  simulator                    Verilator
============================================ ============================ ===================
``perf_rand_read_hmb``, commands per 100     1.54                         1.53
cycles (target at least 1)
``hmb_latency_rate``, cycles added to a      13 worst, 13.0 mean          13 worst, 13.0 mean
buffer read (limit 24)
``hmb_latency_rate``, 512-byte reads alone,  57.9                         57.6
bytes per cycle
``hmb_latency_rate``, 512-byte writes alone, 56.2                         56.1
bytes per cycle
============================================ ============================ ===================

The five tests added later (``hmb_zero_length``, ``hmb_drop_unit_scope``,
``hmb_set_ready_wait``, ``hmb_status_at_issue`` and ``hmb_wdata_early`` on
three seeds) were run with the rest of ``dv/tests/hmb.list`` by
``dv/run_tests.py`` in both simulators, and all 60 runs passed. The other
tests of ``make test`` were not run with them. The figures that they print
are below, as the simulator and Verilator gave them.

============================================ ============================ ===================
measurement                                  simulator                    Verilator
============================================ ============================ ===================
``hmb_status_at_issue``, cycles from the     1 to 11                      1 to 3
last served to the first restricted request
around a closure, over four rounds
``hmb_status_at_issue``, cycles from the     48 to 102                    50 to 73
first restricted request to ``pm_req_o``
``hmb_status_at_issue``, cycles from the     3                            3 to 4
first served request after a stay to the
acknowledge that ends it
``hmb_drop_unit_scope``, cycles from the     29 and 26                    30 and 26
list read's last beat to the end of the
controller reset and of the FLR
``hmb_wdata_early``, cycles with a write     6,112, 9,748 and 13,603      5,984, 7,319 and
beat on the port before its request was                                   9,372
taken, seeds 1 to 3
============================================ ============================ ===================

``fdp_wait_order`` cannot see the dispatch queue, so it judges from the
ports. Updates are taken in the order of their back-end commands, and since
every row is taken, each dispatch uses the row of one completion. Status
reads are taken in the order their data starts, which is the order of their
jobs. A function counts as waiting at a turn when it has commands fetched
over 128 cycles earlier that have not been served, at least one for an
update and at least five for a status read, which leaves room for the jobs
already queued and the one being served. The gap between two turns of a function that
waited all along must not exceed the four functions of the test.

End-to-end protection information
---------------------------------

The tests of protection information are in ``dv/tests/pi.list``. They use
the namespaces that ``boot`` sets up (1 and 2, without metadata) and eight
more that each test formats: nsid 3 to 8 hold PI type 1, 2 and 3 and nsid 11
and 12 hold metadata without PI, each pair with 512-byte and 4 KiB blocks.
Namespaces 9 and 10 stay invalid, because the random tests use nsid 9 as an
invalid namespace.
Firmware writes the rows through ``FW_NS_FORMAT`` and the model takes the
same values.

The PI part of the reference model (``dv/tb/hal_tb_pi_model.svh``) computes
the guard bytewise, from a table built bit by bit from polynomial 8BB7h, and
every test checks that the guard of the bytes 31h to 39h is D0DBh. It keeps
the metadata of every block written since reset, and a block never written
holds formatted PI: the CRC of the data pattern of ``hal_tb_media``,
application tag 0000h and its LBA as reference tag. Decode checks 17 to 19
and the metadata descriptor at MPTR are added to the model's decode checks in
the specification's order, ahead of the data walk. For a Read or Write that
passes them, the model gives the first failing block in data order and its
status, and the metadata that each block carries to the back end (a Write:
generated PI with PRACT set on a PI namespace, otherwise the host's
metadata) or to the host (a Read: the stored metadata with any requested
fault). A Read of a block whose data or metadata is unknown after a failed
or dropped write is allowed any status.

Write Zeroes moves no metadata, so the testbench back end forms it. It
stores PI with guard 0000h, LBAT and the reference tag of the PI type when
PRACT is set, all ones (a block that is never checked) when PRACT is clear,
and zero on a namespace without PI. The model holds the same rule. This is
the testbench's back end, not a rule of the block.

============================ ===============================================================
check                        how
============================ ===============================================================
metadata at the back end     ``meta_valid`` is set on exactly the beats that hold a block's
                             last byte on a namespace with metadata, in both directions, and
                             ``meta`` is zero on every other beat; the metadata stored for
                             each block of a successful Write equals the model's
back-end command             every Read, Write and Write Zeroes reaches ``be_cmd_o`` with the
                             CDW12, CDW14 and CDW15 of its submission entry
metadata at the host         after a successful Read the metadata buffer holds the model's
                             metadata of every block and received exactly (NLB + 1) x 8 bytes
failed Read                  no metadata byte of the failing block or a later one and no data
                             byte after the failing block differs from the fill pattern
                             written into the buffers before submission
failed Write                 the first poisoned packet of the command holds the failing
                             block's last byte, and no packet without poison follows it; after
                             a metadata read error it holds the first byte of the group
metadata buffer              the buffer is a host memory region of its command only: a Write
                             may read it and a Read may write it, and it is removed at the
                             completion; a command without metadata points MPTR at unmapped
                             memory, so any access to it is reported
metadata ahead of data       no host read of a Write's data that holds a byte of block 8j is
                             issued before the reads of the metadata of blocks 8j to 8j + 7.
                             The read address is rounded down to 64 bytes, so a data byte in
                             the first or last beat of a read counts only when no other
                             buffer shares that beat or the read runs on into the byte's
                             buffer. A command whose function saw bus master enable clear is
                             not checked, because its metadata read may have been answered
                             inside the block.
metadata write shape         every metadata write holds at most 64 bytes in one run, starts and
                             ends on whole blocks of the buffer or at a 512-byte host boundary,
                             and stays inside one 512-byte host window
============================ ===============================================================

The buffer check cannot tell two commands of one function apart, because the
host port carries the function and not the command. Buffers of different
commands never share a page, so an access that strays from one command's
buffer into another's would have to cross at least one unmapped page.

================================ ======================================================= =================
test                             stimulus and expected result                            covers
================================ ======================================================= =================
``pi_prinfo_matrix``             every PRINFO value on PI type 1, 2 and 3 at 512-byte    interface spec
                                 and 4 KiB blocks: a Write, a Read with the same PRINFO
                                 and a Read with PRACT inverted, all successful
``pi_fail_positions``            guard, application tag and reference tag each wrong in  interface spec
                                 the first, a middle and the last block of a 128 KiB
                                 Read (returned by the back end) and Write (in the host
                                 buffer), on type 1 with 512-byte and type 2 with 4 KiB
                                 blocks
``pi_escapes``                   application tag FFFFh on types 1 and 2, both tags all   interface spec
                                 ones on type 3, in both directions; on type 3 the
                                 application tag alone does not escape, and neither
                                 ILBRT nor the reference tag is checked
``pi_ilbrt_check``               check 19 on Read, Write and Write Zeroes, with PRACT    interface spec
                                 set and with ILBRT differing in bit 31; not raised
                                 without the reference tag check, on type 2 or without
                                 PI
``pi_mptr_checks``               checks 17 and 18 at every misalignment, on PI and on    interface spec
                                 metadata without PI with PRACT set; PRACT set on PI and
                                 a namespace without metadata leave MPTR unused
``pi_meta_sgl``                  PSDT 10b with a data block at aligned and odd           interface spec
                                 addresses; a segment, subtype 1, a block one byte short
                                 and one byte long, and a read error at the descriptor;
                                 the descriptor's error wins over a short data list
``pi_read_errors``               host read errors of either metadata group, of metadata  interface spec
                                 and data together and of data alone in a 16-block
                                 Write: Data Transfer Error and poison from the right
                                 packet
``pi_type0_meta``                metadata without PI under any PRINFO moves unchecked    interface spec
                                 both ways
``pi_write_zeroes``              Write Zeroes on every PI type with PRACT set and clear, interface spec
                                 then Reads with its application tag and another
``pi_prp_offset``                16 blocks of 512 bytes and of 4 KiB at PRP1 offset      PI1
                                 100h, checked and generated, and a wrong guard in
                                 blocks 7, 8 and 15
``pi_read_packet_fail``          32-block Reads in 4 KiB packets failing in block 2, 7,  PI2
                                 8 and 31, then 24 Reads of two functions on 512-byte
                                 and 4 KiB blocks in packets interleaved with other
                                 tags, failing ones among them, then 200 random
                                 commands of function 1
``pi_sgl_odd``                   SGL data blocks at odd addresses and lists of blocks    PI3
                                 of odd lengths, PRACT set and clear, and a wrong last
                                 guard
``pi_flr_inflight``              FLR of function 3 with 128 KiB PI Writes in flight,     PI4
                                 then Writes and Reads of that function; RUH Updates of
                                 1 KiB that complete early beside PI Writes
``pi_long_packets``              128 KiB Reads of 512-byte blocks in packets of 8 KiB    PI5
                                 and of 128 KiB, with the metadata buffer at offsets 0,
                                 1F0h, 1FCh and FF8h, and a failing block 200
``pi_ns_format``                 format rows with and without metadata and PI; a PI      interface spec
                                 type without metadata is rejected with
                                 ``CFG_ERROR_NS_FORMAT`` and leaves the row as it was
``pi_reset_access``              a format row written at once after ``rst_ni``, and PI   requirements
                                 Writes and Reads at once after an FLR that stopped a
                                 128 KiB PI Write
``pi_status_precedence``         Reads and Writes with a back-end error status, a        interface spec
                                 failing block and a host data error in turn: Data
                                 Transfer Error over the PI status over the back end's
``pi_vf_reset_latency``          ``vf_reset_latency`` (its FLR part) with namespace 1    requirements
                                 formatted with PI type 1 and every command carrying PI
                                 fields and metadata
``random_pi_seed1`` to ``4``     ``random_mixed`` with ``+pi_mix``, which gains          requirements
                                 namespaces 3 to 8, 11 and 12, and moves a quarter
                                 of its Reads, Writes and Write Zeroes to them with
                                 random PRINFO, LBAT, LBATM, an ILBRT that fails check
                                 19 one time in 16, and the metadata descriptor on some
                                 SGL commands
================================ ======================================================= =================

============================================ ============================ ==============
measurement                                  test                         target
============================================ ============================ ==============
bytes per cycle of sequential 128 KiB        ``perf_pi_seq_write_512``,   at least 40
Writes, 400-cycle host read latency, PI      ``perf_pi_seq_write_4k``
type 1, PRACT clear, every check on
commands per 100 cycles, random 4 KiB        ``perf_pi_rand_read_512``,   at least 1
Reads on 64 SQs, 2,000-cycle back end, PI    ``perf_pi_rand_read_4k``
type 1, PRACT clear, every check on
cycles added to each stream, against the     ``pi_stream_latency``        at most 4
namespace without metadata
FLR of a function during PI traffic: QD1     ``pi_vf_reset_latency``      at most +25%
4 KiB Read latency of the other functions
============================================ ============================ ==============

``pi_stream_latency`` measures one command at a time with a fixed 100-cycle
host and back end. For the write stream it counts from the host read beat
that brings the first data line to the first beat on the back-end write
stream, and for the read stream from the first beat taken from the back end
to the host write address of the first data line. Four commands on a PI
namespace are compared with four on the namespace of the same block size
without metadata.

The tests were written before the protection information RTL was merged,
and on the design without it they ran in both simulators and failed at the
first PI check. On the merged design, before the metadata gather closed at
512-byte host boundaries inside an entry, ``pi_long_packets`` failed in both
simulators: with the metadata buffer at 1FCh or 104h in its page, which
check 17 allows, an 8-byte entry straddles a 512-byte boundary and the
gathered write crossed it. The random test with PI traffic then also failed
on every seed, with wrong generated guards, good host PI refused with 82h and
assertions of ``hal_pi`` firing. On the RTL with the fixes of the unit
testbench of ``hal_pi`` (the count of its done pass-through and the gather at
512-byte boundaries), both pass in both simulators, as do ``random_pi_seed1``
to ``4``, and the host port check of the metadata order judges only the bytes
that a read really asked for (see the check table above).

============================================ ============================ ===================
measurement                                  simulator                    Verilator
============================================ ============================ ===================
``perf_rand_read_hmb``, commands per 100     1.54                         1.53
cycles (target at least 1)
``hmb_latency_rate``, cycles added to a      13 worst, 13.0 mean          13 worst, 13.0 mean
buffer read (limit 24)
``hmb_latency_rate``, 512-byte reads alone,  57.9                         57.6
bytes per cycle
``hmb_latency_rate``, 512-byte writes alone, 56.2                         56.1
bytes per cycle
============================================ ============================ ===================

The five tests added later (``hmb_zero_length``, ``hmb_drop_unit_scope``,
``hmb_set_ready_wait``, ``hmb_status_at_issue`` and ``hmb_wdata_early`` on
three seeds) were run with the rest of ``dv/tests/hmb.list`` by
``dv/run_tests.py`` in both simulators, and all 60 runs passed. The other
tests of ``make test`` were not run with them. The figures that they print
are below, as the simulator and Verilator gave them.

============================================ ============================ ===================
measurement                                  simulator                    Verilator
============================================ ============================ ===================
``hmb_status_at_issue``, cycles from the     1 to 11                      1 to 3
last served to the first restricted request
around a closure, over four rounds
``hmb_status_at_issue``, cycles from the     48 to 102                    50 to 73
first restricted request to ``pm_req_o``
``hmb_status_at_issue``, cycles from the     3                            3 to 4
first served request after a stay to the
acknowledge that ends it
``hmb_drop_unit_scope``, cycles from the     29 and 26                    30 and 26
list read's last beat to the end of the
controller reset and of the FLR
``hmb_wdata_early``, cycles with a write     6,112, 9,748 and 13,603      5,984, 7,319 and
beat on the port before its request was                                   9,372
taken, seeds 1 to 3
============================================ ============================ ===================

``fdp_wait_order`` cannot see the dispatch queue, so it judges from the
ports. Updates are taken in the order of their back-end commands, and since
every row is taken, each dispatch uses the row of one completion. Status
reads are taken in the order their data starts, which is the order of their
jobs. A function counts as waiting at a turn when it has commands fetched
over 128 cycles earlier that have not been served, at least one for an
update and at least five for a status read, which leaves room for the jobs
already queued and the one being served. The gap between two turns of a function that
waited all along must not exceed the four functions of the test.

End-to-end protection information
---------------------------------

The tests of protection information are in ``dv/tests/pi.list``. They use
the namespaces that ``boot`` sets up (1 and 2, without metadata) and eight
more that each test formats: nsid 3 to 8 hold PI type 1, 2 and 3 and nsid 11
and 12 hold metadata without PI, each pair with 512-byte and 4 KiB blocks.
Namespaces 9 and 10 stay invalid, because the random tests use nsid 9 as an
invalid namespace.
Firmware writes the rows through ``FW_NS_FORMAT`` and the model takes the
same values.

The PI part of the reference model (``dv/tb/hal_tb_pi_model.svh``) computes
the guard bytewise, from a table built bit by bit from polynomial 8BB7h, and
every test checks that the guard of the bytes 31h to 39h is D0DBh. It keeps
the metadata of every block written since reset, and a block never written
holds formatted PI: the CRC of the data pattern of ``hal_tb_media``,
application tag 0000h and its LBA as reference tag. Decode checks 17 to 19
and the metadata descriptor at MPTR are added to the model's decode checks in
the specification's order, ahead of the data walk. For a Read or Write that
passes them, the model gives the first failing block in data order and its
status, and the metadata that each block carries to the back end (a Write:
generated PI with PRACT set on a PI namespace, otherwise the host's
metadata) or to the host (a Read: the stored metadata with any requested
fault). A Read of a block whose data or metadata is unknown after a failed
or dropped write is allowed any status.

Write Zeroes moves no metadata, so the testbench back end forms it. It
stores PI with guard 0000h, LBAT and the reference tag of the PI type when
PRACT is set, all ones (a block that is never checked) when PRACT is clear,
and zero on a namespace without PI. The model holds the same rule. This is
the testbench's back end, not a rule of the block.

============================ ===============================================================
check                        how
============================ ===============================================================
metadata at the back end     ``meta_valid`` is set on exactly the beats that hold a block's
                             last byte on a namespace with metadata, in both directions, and
                             ``meta`` is zero on every other beat; the metadata stored for
                             each block of a successful Write equals the model's
back-end command             every Read, Write and Write Zeroes reaches ``be_cmd_o`` with the
                             CDW12, CDW14 and CDW15 of its submission entry
metadata at the host         after a successful Read the metadata buffer holds the model's
                             metadata of every block and received exactly (NLB + 1) x 8 bytes
failed Read                  no metadata byte of the failing block or a later one and no data
                             byte after the failing block differs from the fill pattern
                             written into the buffers before submission
failed Write                 the first poisoned packet of the command holds the failing
                             block's last byte, and no packet without poison follows it; after
                             a metadata read error it holds the first byte of the group
metadata buffer              the buffer is a host memory region of its command only: a Write
                             may read it and a Read may write it, and it is removed at the
                             completion; a command without metadata points MPTR at unmapped
                             memory, so any access to it is reported
metadata ahead of data       no host read of a Write's data that holds a byte of block 8j is
                             issued before the reads of the metadata of blocks 8j to 8j + 7.
                             The read address is rounded down to 64 bytes, so a data byte in
                             the first or last beat of a read counts only when no other
                             buffer shares that beat or the read runs on into the byte's
                             buffer. A command whose function saw bus master enable clear is
                             not checked, because its metadata read may have been answered
                             inside the block.
metadata write shape         every metadata write holds at most 64 bytes in one run, starts and
                             ends on whole blocks of the buffer or at a 512-byte host boundary,
                             and stays inside one 512-byte host window
============================ ===============================================================

The buffer check cannot tell two commands of one function apart, because the
host port carries the function and not the command. Buffers of different
commands never share a page, so an access that strays from one command's
buffer into another's would have to cross at least one unmapped page.

================================ ======================================================= =================
test                             stimulus and expected result                            covers
================================ ======================================================= =================
``pi_prinfo_matrix``             every PRINFO value on PI type 1, 2 and 3 at 512-byte    interface spec
                                 and 4 KiB blocks: a Write, a Read with the same PRINFO
                                 and a Read with PRACT inverted, all successful
``pi_fail_positions``            guard, application tag and reference tag each wrong in  interface spec
                                 the first, a middle and the last block of a 128 KiB
                                 Read (returned by the back end) and Write (in the host
                                 buffer), on type 1 with 512-byte and type 2 with 4 KiB
                                 blocks
``pi_escapes``                   application tag FFFFh on types 1 and 2, both tags all   interface spec
                                 ones on type 3, in both directions; on type 3 the
                                 application tag alone does not escape, and neither
                                 ILBRT nor the reference tag is checked
``pi_ilbrt_check``               check 19 on Read, Write and Write Zeroes, with PRACT    interface spec
                                 set and with ILBRT differing in bit 31; not raised
                                 without the reference tag check, on type 2 or without
                                 PI
``pi_mptr_checks``               checks 17 and 18 at every misalignment, on PI and on    interface spec
                                 metadata without PI with PRACT set; PRACT set on PI and
                                 a namespace without metadata leave MPTR unused
``pi_meta_sgl``                  PSDT 10b with a data block at aligned and odd           interface spec
                                 addresses; a segment, subtype 1, a block one byte short
                                 and one byte long, and a read error at the descriptor;
                                 the descriptor's error wins over a short data list
``pi_read_errors``               host read errors of either metadata group, of metadata  interface spec
                                 and data together and of data alone in a 16-block
                                 Write: Data Transfer Error and poison from the right
                                 packet
``pi_type0_meta``                metadata without PI under any PRINFO moves unchecked    interface spec
                                 both ways
``pi_write_zeroes``              Write Zeroes on every PI type with PRACT set and clear, interface spec
                                 then Reads with its application tag and another
``pi_prp_offset``                16 blocks of 512 bytes and of 4 KiB at PRP1 offset      PI1
                                 100h, checked and generated, and a wrong guard in
                                 blocks 7, 8 and 15
``pi_read_packet_fail``          32-block Reads in 4 KiB packets failing in block 2, 7,  PI2
                                 8 and 31, then 24 Reads of two functions on 512-byte
                                 and 4 KiB blocks in packets interleaved with other
                                 tags, failing ones among them, then 200 random
                                 commands of function 1
``pi_sgl_odd``                   SGL data blocks at odd addresses and lists of blocks    PI3
                                 of odd lengths, PRACT set and clear, and a wrong last
                                 guard
``pi_flr_inflight``              FLR of function 3 with 128 KiB PI Writes in flight,     PI4
                                 then Writes and Reads of that function; RUH Updates of
                                 1 KiB that complete early beside PI Writes
``pi_long_packets``              128 KiB Reads of 512-byte blocks in packets of 8 KiB    PI5
                                 and of 128 KiB, with the metadata buffer at offsets 0,
                                 1F0h, 1FCh and FF8h, and a failing block 200
``pi_ns_format``                 format rows with and without metadata and PI; a PI      interface spec
                                 type without metadata is rejected with
                                 ``CFG_ERROR_NS_FORMAT`` and leaves the row as it was
``pi_reset_access``              a format row written at once after ``rst_ni``, and PI   requirements
                                 Writes and Reads at once after an FLR that stopped a
                                 128 KiB PI Write
``pi_status_precedence``         Reads and Writes with a back-end error status, a        interface spec
                                 failing block and a host data error in turn: Data
                                 Transfer Error over the PI status over the back end's
``pi_vf_reset_latency``          ``vf_reset_latency`` (its FLR part) with namespace 1    requirements
                                 formatted with PI type 1 and every command carrying PI
                                 fields and metadata
``random_pi_seed1`` to ``4``     ``random_mixed`` with ``+pi_mix``, which gains          requirements
                                 namespaces 3 to 8, 11 and 12, and moves a quarter
                                 of its Reads, Writes and Write Zeroes to them with
                                 random PRINFO, LBAT, LBATM, an ILBRT that fails check
                                 19 one time in 16, and the metadata descriptor on some
                                 SGL commands
================================ ======================================================= =================

============================================ ============================ ==============
measurement                                  test                         target
============================================ ============================ ==============
bytes per cycle of sequential 128 KiB        ``perf_pi_seq_write_512``,   at least 40
Writes, 400-cycle host read latency, PI      ``perf_pi_seq_write_4k``
type 1, PRACT clear, every check on
commands per 100 cycles, random 4 KiB        ``perf_pi_rand_read_512``,   at least 1
Reads on 64 SQs, 2,000-cycle back end, PI    ``perf_pi_rand_read_4k``
type 1, PRACT clear, every check on
cycles added to each stream, against the     ``pi_stream_latency``        at most 4
namespace without metadata
FLR of a function during PI traffic: QD1     ``pi_vf_reset_latency``      at most +25%
4 KiB Read latency of the other functions
============================================ ============================ ==============

``pi_stream_latency`` measures one command at a time with a fixed 100-cycle
host and back end. For the write stream it counts from the host read beat
that brings the first data line to the first beat on the back-end write
stream, and for the read stream from the first beat taken from the back end
to the host write address of the first data line. Four commands on a PI
namespace are compared with four on the namespace of the same block size
without metadata.

The tests were written before the protection information RTL was merged,
and on the design without it they ran in both simulators and failed at the
first PI check. On the merged design (``hal_pi`` and the decoder, walker,
mover, chunker and join changes) ``dv/run_tests.py`` ran the 23 tests of
``dv/tests/pi.list`` in both simulators. 22 pass in both. ``pi_long_packets``
fails in both and is listed in ``known_issues.list``: with the metadata buffer
at 1FCh or 104h in its page, which check 17 allows, an 8-byte entry straddles
a 512-byte boundary, and the gathered metadata write is issued across the
boundary while four assertions of the design fire. Its cases with the buffer
at 0, 1F0h and FF8h raise no error.

============================================ ============================ ===================
measurement                                  simulator                    Verilator
============================================ ============================ ===================
``perf_pi_seq_write_512``, bytes per cycle   55.3                         55.3
(target at least 40)
``perf_pi_seq_write_4k``, bytes per cycle    56.6                         56.6
(target at least 40)
``perf_pi_rand_read_512``, commands per 100  1.44                         1.43
cycles (target at least 1)
``perf_pi_rand_read_4k``, commands per 100   1.48                         1.51
cycles (target at least 1)
``pi_stream_latency``, write stream, cycles  19.00 and 19.00, 0 added     19.00 and 19.00, 0
without metadata and with PI, 512-byte and                                added
4 KiB blocks (target at most 4 added)
``pi_stream_latency``, read stream, cycles   20.00 and 20.25 (512 bytes), 20.00 and 21.00 (512
without metadata and with PI (target at      20.00 and 20.00 (4 KiB)      bytes), 20.00 and
most 4 added)                                                             20.00 (4 KiB)
``pi_vf_reset_latency``, QD1 read latency of -2.8% and -4.4%              -2.7% and -3.8%
functions 0 and 1 during the FLR (target at
most +25%)
============================================ ============================ ===================

``pi_stream_latency`` compares two namespaces of one design, so it cannot see
cycles that the PI path adds to every command. The same test run on the
design before ``hal_pi`` was merged gave 15 cycles for the write stream and
16 for the read stream, so the PI changes added 4 cycles to the write stream
and 4 to 5 cycles to the read stream of a PI Read of 512-byte blocks. That
comparison spans every unit changed by the merge, not ``hal_pi`` alone, and
is listed as a weakness.

Runs
----

``.ci/run`` was run on a clean clone before the last change to the
completion engine (holding a function's new CQ entries until its retired
entries are written again). All 183 tests of ``dv/tests.list`` ran in both
simulators: 360 runs passed, ``coalesce_timing`` failed in both as listed,
and four runs failed.

=================================== ==========================================
run                                 result
=================================== ==========================================
``random_mixed_seed3``, simulator   an entry of fn 15 CQ 2 reached the host
                                    ahead of an earlier entry rewritten after
                                    a bus master enable clear; fixed by the
                                    change above
``random_mixed_seed1``, Verilator   read data of fn 7 differs after a bus
                                    master enable toggle, listed
``random_mixed_seed29``, Verilator  read data of fn 10 differs after an FLR;
                                    passed on the final design
``thermal_smart_counters``,         exceeded the 900-second limit per test,
Verilator                           listed
=================================== ==========================================

After the change, every test of ``dv/tests.list`` was run again by
``dv/run_tests.py`` in both simulators on the final design. All passed
except the listed ones: ``coalesce_timing`` in both, ``random_mixed_seed1``
in Verilator with the same read data fault, and ``thermal_smart_counters`` in
Verilator, which again exceeded the time limit. ``make formal`` (11 of 11
proofs) and ``make mutants`` (30 of 30 rows killed or waived) passed on the
final design as well. ``.ci/run`` as a whole was not repeated on a fresh
clone.

The read data fault of ``random_mixed_seed1`` in Verilator came from the
random commands, not from the design. Their transfer-size error sets NLB to
300, which is valid for a Write Zeroes, and such a Write Zeroes zeroed blocks
of a Read of the same function while the Read was in flight, so the back end
sent part of the Read before the zeroing and part after it. The random
commands now give no later command the windows that such a Write Zeroes
reaches.

The measured figures of that run are given in the README. In Verilator the
top-level testbench runs several times slower than in the simulator (for
example ``walk_flood_latency`` took 689 s against 201 s).

Later, ``coalesce_timing`` was changed to time the aggregation from the
first aggregated entry's write response to the message's write address, the
host memory model's bus master enable check was changed to the address queue
rule of the interface specification, and four tests were added. Only the
tests below were run again, by ``dv/run_tests.py`` with seed 1:

================================ =============================================
test                             result
================================ =============================================
``coalesce_timing``              passed in both, TIME 1 and 2 errors of -0.27
                                 and -0.49 us in the simulator, -0.54 and
                                 +0.06 us in Verilator
``bme_short_clear_cq_order``     failed in both before the CQ unit's fix for
                                 short clears (4 and 12 entries written ahead
                                 of the tail), passed in both after it
``doorbell_bad_mixed``           passed in both
``cq_full_stopped_host``         passed in both
``flr_slow_writes``              passed in both, the FLR took 14,820 cycles in
                                 the simulator and 30,312 in Verilator with
                                 all 64 write IDs held
``coalesce_time_points``         passed in both
``top_arb_fn_weights``,          passed in the simulator, not run in Verilator
``msix_across_reset``,
``bme_clear_reads``
================================ =============================================

On the final RTL, ``.ci/run`` was started on a clean clone. Lint and
synthesis lint passed, all 379 runs of ``make test`` in both simulators
passed except the listed ``thermal_smart_counters`` in Verilator (time
limit), ``make formal`` passed 13 of 13 proofs and ``make mutants`` killed 29
rows and waived one. ``make coverage`` failed, because the cover point
``quiesce_drop_check_c`` of ``hal_msix`` was reached only by the earlier
form of ``vf_reset_latency``. The unit test ``msix_quiesce_sweep`` was then
added, which starts a function reset one cycle later on each of 24 passes
and so meets a message at its final mask check. In the same clone, on that
commit, the MSI-X unit tests were run again in Verilator and ``make
coverage`` passed with 97.6% of lines and 95.6% of branches, 66 of 75 RTL
cover points (the other nine listed) and 88 of 88 cover-group bins. The
whole of ``.ci/run`` was not run again on that commit.

The short FLR of ``vf_reset_latency`` in Verilator came from the test, not
from the design. With a read data limit of 16 units, function 2 holds two
reads and two writes at the back end for about 500 cycles of every 650, and
its FLR began 150 cycles before the abort reached the back end. In the
Verilator run the last four back-end commands of function 2 (tags 185 to 190)
had been accepted 550 cycles before the FLR, so their 500-cycle latency had
run out, and the FLR ended 44 cycles after the abort. The back-end
completions of that run were not traced. A Verilator build of the same tree
with a port monitor added began its FLR with four commands at the back end,
two of which were still there at the abort, and its FLR took 12,205 cycles,
as in the simulator. Each reset of the test
now begins in the cycle after the back end accepts a command of function 2,
and the test checks that the reset outlasts the back end's 12,000-cycle
abort. The back-end model also fails any FLR whose ``flr_done_o`` rises
while a tag of the function has not completed. After the change the test
passed in both (seed 1), with FLRs of 12,201 cycles in the simulator and
12,202 in Verilator, and latency changes of -2.7% to -4.7% and -0.9% to
-3.7%. The other tests that run FLRs (``reset_alone_flr``,
``reset_with_aer``, ``msix_across_reset``, ``flr_slow_writes`` and
``vf_reset_mid_traffic``) passed in both with the new check, and
``vf_reset_latency`` passed in both again after the arbiter change, with the
same figures.

A probe of ``random_mixed`` in the simulator, with the 301-block error of the
random commands turned into a bad namespace for every opcode but Read and
Write, was run again on the tree it was first run on, with a monitor of the
host address channels and of the interrupt model. With seed 101 the bus
master enable of function 7 was seen low at cycle 215,706, and the one AW of
function 7 raised while it stayed low (address 100000B0000h) was raised at
215,707 and accepted at 215,709. That is within the two writes that the
interface specification allows after the enable falls, and the host memory
check of that tree, which allowed requests only up to two cycles after the
clear, was wrong. With seed 2, vector 2 of function 7 (Interrupt Coalescing
0107h, so TIME 1 is 36,000 cycles) opened an aggregation at cycle 76,252, was
masked at 110,719 and read with its pending bit set at 112,685. Its timer was
due at 112,252, so the design had fired it inside the 2 us window while the
model, which fires at the late end of that window, had not. The interrupt
model now leaves the pending bit unknown inside that window, and the probe
with seed 2 passed on the first tree with that change. On the present
tree the same probe passed with seed 2 before that change and with seed 101
after it, where the one request of a function raised while its enable was
low was an AW of function 11 raised in the cycle of the clear. The probe
judged 0 to 2 PBA bits per run. With the model change, ``random_mixed``
passed in the simulator with seeds 1 to 5. It was not run with seeds 6 to 12,
and not in Verilator, before these notes were written.

When ``hal_arb`` was split into ``hal_arb_fn``, ``hal_arb_credit`` and
``hal_arb`` with the same registers, only the arbiter's checks were run
again. ``make lint`` passed. ``dv/run_tests.py`` with seed 1 ran the unit
tests of ``dv/unit/arb``, ``arb_pick_hold``, ``arb_shares_wrr``,
``top_arb_fn_weights``, ``common_rr_arb`` and ``common_rr_arb_seed7``, and
all 16 passed in both simulators. The proofs ``arb_wrr`` and ``sq_fetch``
passed, and mutant rows 23, 25 and 26 were killed by the same tests as
before. The other tests of ``make test`` were not run on the split.

The tests of ``dv/tests/flood.list`` were run by ``dv/run_tests.py`` with
seed 1 in both simulators, on the RTL of the branch point, before any change
to the fetch delivery, the dispatch order or the freeing of translation rows.

================================ ========================================= =========================================
test                             simulator                                 Verilator
================================ ========================================= =========================================
``flood_mgmt_recv``              failed, 724.9 cycles alone, 1,166.6 under failed, 736.5 cycles alone, 1,159.8 under
                                 the flood (+60.9%)                        the flood (+57.5%)
``flood_decode_error``           failed, the same figures                  failed, the same figures
``flood_flush``                  passed, +9.6%                             passed, +8.6%
``flood_write``                  passed, +1.0%                             passed, -0.6%
``fdp_wait_order``               failed, waiting updates served up to 7    failed, up to 7 turns apart; status
                                 turns apart against 4, one function       reads passed as in the simulator
                                 served twice in a row; status reads at
                                 most 4 apart, passed
``fdp_update_early_complete``    failed, all 120 updates had identifiers   failed, the same
                                 that arrived after the back end's
                                 completion with the host's value
================================ ========================================= =========================================

The flood of MO 0h and the flood of opcode 80h completed 48.9 commands per
100 cycles, and both are completed by the decoder. The flushes, which go to
the back end, completed 33.3, and the writes 1.4. In
``fdp_update_early_complete`` the back end's completion came after the first
512-byte packet, and identifiers that reached the back end after the
completion had been accepted came as the host wrote them (identifier 416 of
an update of 768 identifiers, 1006h, arrived as 1006h instead of 8011h). Of
the 120 updates, 104 were dispatched while such data was still open.

``thermal_smart_counters`` was run alone by ``dv/run_tests.py`` in Verilator
with its limit of 3,400 CPU seconds, from an export of the branch with the
runner that counts CPU seconds and without the new tests above, on the
shared machine at load averages of 22 to 42. It passed in 1,333 CPU seconds and 2,007 s of wall time,
so 2,300 cycles per CPU second, and the runner's former wall limit of 900 s
would have stopped it.

Verilator differs from the simulator in two ways that the testbench allows
for. It starts every variable at a random two-state value, so ``hal_tb``
drives ``rst_ni`` high at time 0 and low one step later to give the
asynchronous reset an edge, and its check of quiet outputs during reset
starts at the second clock edge. It may also run processes of one time step
in another order, so a BAR or firmware request posted at the clock edge where
reset ends is kept for the first cycle after reset rather than flushed with
the requests of the reset.

CI run time
-----------

``.ci/run`` runs ``make -k -j N lint test elab coverage formal mutants`` with
N the number of cores and prints the wall and CPU time of each step from
``build/steps/``. The CPU time is that of the step's child processes, as the
shell reports it when the step ends. The steps run side by side on make's job
slots, and only the coverage merge waits, for the test runs, whose data it takes without
running any test again. The test runs are most of the work, and most of
that is in the simulator, where a short top-level test costs several times
its Verilator run: ``enable_identify`` took 50.8 CPU
seconds there and 8.0 in Verilator, ``features_sel`` 39.8 and 5.0. Most of
a short run in the simulator goes into compiling: with the cache, the third
run of ``enable_identify`` in a row took 6.3 CPU seconds, while runs that
followed a run of another test took 13 to 38. The Verilator build of
``hal_tb`` and the builds of the unit testbenches come next.

The figures below were measured on the shared 8-core machine at a load
average of 14 to 40 from the other work on it, so the wall times mostly
show the load and the CPU times are also inflated. ``make test`` as a whole
was not run, before or after the change, and ``.ci/run`` was not run.

============================================================= ====== ======= ======= ========
command                                                       code   wall    CPU     load
============================================================= ====== ======= ======= ========
``make lint-verilator``                                       before 105 s   38.7 s  33
``make lint-slang``                                           before 2.2 s   1.7 s   33
``make elab``                                                 before 5.0 s   3.2 s   33
``formal/run_formal.py --jobs 2``                             before 1,053 s 594 s   25 to 35
``formal/run_formal.py --jobs 2``                             after  717 s   498 s   14 to 30
``dv/mutants/run.py --enabled --jobs 2``                      before 774 s   1,035 s 20 to 40
``make -k -j3 --output-sync=target lint elab formal mutants`` after  476 s   1,367 s 14 to 25
============================================================= ====== ======= ======= ========

In the last run the steps took 63 s (lint), 7 s (elab), 394 s (formal) and
381 s (mutants), side by side on three job slots, and all passed. Its
proofs did not yet start longest first. The Verilator build of ``hal_tb``
took 786 CPU seconds (``make -j1``), those of ``tb_hal_msix``,
``tb_hal_cq`` and ``tb_hal_decode`` took 153, 110 and 65. Of five short
top-level tests run one after another in the simulator with one cache
folder, the four that found an image took 10 to 27 CPU seconds less than
without the cache (33.8 against 43.6 for ``sq_wrap_lap``), and the first,
which wrote it, took 6 more. Six of these tests, run in the simulator three
at a time by ``dv/run_tests.py`` with ``--jobs 3``, took 303 CPU seconds from
an empty cache and 231 when run again.

The 114 tests of ``dv/tests.list`` outside ``hal_tb`` were run by
``dv/run_tests.py --jobs 3`` under ``make -j3``, with four of their 24
Verilator builds and some of the simulator's images left from earlier runs.
All 228 runs passed, in 1,110 s and 2,549 CPU seconds: 1,891 for the
Verilator builds, 286 for the Verilator runs and 371 for the runs in the
simulator. The largest builds were those of ``tb_prp_sgl_abort_bound``
(363 CPU seconds), ``tb_hal_prp_sgl`` (319) and ``tb_hal_ctrl`` (220). No
build time of a unit testbench was recorded then, so the build of
``tb_prp_sgl_abort_bound``, which holds back one short test, started about
740 s into the run, and that test was the last to end. A second run of the
same tests with ``--save-durations``, with every unit testbench built anew,
passed all 228 runs as well (1,208 s, 3,084 CPU seconds) and recorded the
build times in ``tools/durations.txt``, so that a large build ranks with the
runs by its own time.

``.ci/run`` on a clean clone of the release RTL, with a 4-core measurement
job running beside it for most of its time, took 2,903 s, and the run times
of every test were then stored in ``tools/durations.txt``. The next
clean-clone run, with those times and one more unit test, on an otherwise
idle machine, took 2,528 s and passed. Its steps took 50 s (lint), 2,522 s
(test), 7 s (elab), 253 s (formal) and 341 s (mutants) side by side, and the
coverage merge 6 s after the test runs. The test runs used 18,796 CPU
seconds over eight jobs: 8,863 in the simulator, 3,040 in the 25 Verilator
builds and 6,893 in the Verilator runs, of which 900 went to
``thermal_smart_counters`` until its time limit.

The placement tests of ``dv/tests/fdp.list`` and ``dv/tests/fdp_stress.list``,
the placement unit tests, ``perf_seq_write`` and every ``random_mixed`` seed
were run by ``dv/run_tests.py`` in the simulator on the merged placement
RTL, before the last test change. All passed but ``fdp_event_flood``
(decoder at 0.495 entries per cycle, listed) and ``fdp_ruh_first_cycle``,
which then still expected the status port ready two cycles after reset; the
test now expects the fifth cycle, as the specification says, and passed in
the simulator. ``perf_seq_write_placed`` measured 56.8 bytes per cycle and
``fdp_status_rate`` 1.000 beats per cycle over beats 64 to 2,047 of a
128 KiB transfer, both with a PRP list and with one SGL data block.

``.ci/run`` on a clean clone of the placement branch, with layout runs and
other test runs on the machine beside it, took 3,319 s. Lint, elab, formal
(14 of 14), mutants (34 run, all killed) and 501 test runs passed, and
``fdp_event_flood`` and ``thermal_smart_counters`` failed as listed. Three
SGL tests failed (``sgl_list_128k``, ``sgl_list_errors`` and
``sgl_link_subtype``) because the reference model then forbade host access
to any command that failed, list walk errors included, and coverage (98.1%
lines, 96.4% branches, 97 of 97 bins) failed on the unlisted cover point
``pending_full_c`` of ``hal_fdp``. The model was fixed and the point listed
as unreached. The three SGL tests, ``fdp_status_sgl`` and ``fdp_io_mgmt_mo``
then passed in the simulator, and every top-level test was run again in both
simulators on that commit by ``dv/run_tests.py``: 189 runs passed and the
three listed failures (``fdp_event_flood`` in both, ``thermal_smart_counters``
in Verilator) failed. The unit tests, lint, formal, mutants and coverage were
not run again on it, and neither was ``.ci/run``.

A clean-clone run of ``.ci/run`` on the tree before the changes below took
60 minutes on an 8-core machine, and its test step used 26,900 CPU seconds:
13,400 in the simulator, 9,800 in the Verilator runs and 3,600 in the
Verilator builds. ``thermal_smart_counters`` took 2,566 of them in Verilator
and 153 in the simulator.

The fixed cost of a top-level run is small in both simulators. A run of
``hal_tb`` with an unknown test name took 0.25 CPU seconds in Verilator, and
1.1 in the simulator with its image in the cache (4.3 without). The tags
are ready at cycle 1,055 and the first function is enabled by cycle 1,813,
which costs Verilator under a second. What a short run costs beyond that in
the simulator is mostly the compile of the code that it reaches, which now
runs on one thread beside the simulating one (see Testbench). The Verilator
builds of the unit testbenches with short runs are now compiled at ``-O0``,
and ``thermal_smart_counters`` was cut to 2.2 million cycles (see
Testbench).

The CPU seconds below were measured on the shared 8-core machine at load
averages of 20 to 90 from the other work on it. Each pair was run side by
side or one after the other, so a row compares like with like, but the
figures are higher than on an idle machine.

============================================= ======= ====== ======
runs                                          before  after  change
============================================= ======= ====== ======
32 runs in the simulator                      700     580    -17%
3 short runs in the simulator                 170     117    -31%
Verilator build of ``tb_hal_admin``           244     51     -79%
Verilator build of ``tb_prp_sgl_abort_bound`` 154     60     -61%
Verilator build of ``tb_hal_ctrl``            101     80     -21%
``thermal_smart_counters`` in Verilator       1,150   817    -29%
============================================= ======= ====== ======

The 32 runs were the 20 unit tests of ``hal_cq``, ``common_fifo``,
``admin_admin``, ``prp_sgl_prp_small`` and nine top-level tests, among them
``random_mixed_seed4242``, ``walk_flood_latency``, ``sgl_list_mixed`` and
``vf_reset_mid_traffic``, run by ``dv/run_tests.py --jobs 1`` on the earlier
and on the present tree side by side. The three short runs
(``reset_alone_rst``, ``doorbell_bad_mixed`` and ``cq_full_stopped_host``)
were started together, once with the simulator's default threads before and
after the run with one compile thread (169 and 171 CPU seconds). The first
50,000 cycles of ``thermal_smart_counters`` took 18.5 CPU seconds in
Verilator, so the 3.1 million cycles of the earlier test would have taken
about 1,150 on the same machine. ``dv/run_tests.py --sim verilator --jobs 3``
then built the 22 testbenches that now compile at ``-O0`` and ran their 99
tests, which all passed. The builds took 760 CPU seconds, where the last full
run had recorded 2,078 s of wall time for them at ``-O1``, and the runs 95
CPU seconds against 48 s recorded.

The whole test step was not run, before or after, and ``.ci/run`` was not
run. Scaled from the rows above, the test step would use 9,200 to 11,100 CPU
seconds in the simulator, about 9,100 in the Verilator runs (1,800 for
``thermal_smart_counters``) and about 2,600 in the builds, or 20,900 to
22,800 in all. That is 15% to 22% less than before and short of a third, so
the CI run time is listed in ``known_issues.list``. The builds are scaled by
the share of the recorded build time that now compiles at ``-O0`` (57%), at
half its time.

The rest is simulation that the checks need. Verilator evaluates the whole
of ``hal_top`` every cycle, and a profile of ``random_mixed`` spent over 80%
of its time in the generated code of the design and under 4% in the
testbench classes. In the simulator most of a long run is spent on busy
traffic. The other long tests were read for cycles run past their checks,
and none was shortened. The quiet windows of the bus master enable tests and
``cq_full_stopped_host`` are what those tests check, ``guide_scenarios``
waits for the idle times of a worked scenario, ``coalesce_time_points``
waits for the programmed aggregation times, the performance tests measure
their figures over their whole windows, and fewer commands in the
``random_mixed`` seeds would check less.
