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
and in Verilator 5.052 (``--binary --timing --assert``). The top module
``hal_tb`` holds the clock, the reset, the models and the test selection.

=================== ==========================================================
file                content
=================== ==========================================================
``hal_tb.sv``       top module, reset, power manager, thermal sensor, port
                    assertions, watchdog
``hal_tb_pkg.sv``   host memory, buffer regions, media store, queue and
                    command records, reference model
``hal_tb_sgl.sv``   SGL lists with guard bytes around every described buffer
                    and segment
``hal_tb_host.sv``  host drivers of the 16 functions on the BAR slave, PCIe
                    function state, FLR, queue and command helpers, CQ polling
``hal_tb_host_mem.sv`` AXI4 slave on ``m_host_*`` with host memory
``hal_tb_fw.sv``    firmware on the firmware slave: grants, quotas,
                    namespaces, mailbox, events
``hal_tb_backend.sv`` flash back end on ``be_*``
``hal_tb_lite.sv``  AXI4-Lite master used by the host and the firmware
``hal_tb_steps.svh`` steps shared by the tests and the end-of-test checks
``dv/tests/*.svh``  the tests, one task each
=================== ==========================================================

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
                                       x 100 us after the first (2 us either
                                       way); no message without a fire, none
                                       400 cycles after the vector was blocked,
                                       a message within 4,000 cycles of a fire
                                       of an unblocked vector, and PBA bits of
                                       blocked vectors as the model has them
power states (``random_mixed``)        acknowledged changes, power state events
                                       and ``FW_PWR_STATE`` equal the states
                                       requested through Power Management
commands under reset                   a command outstanding when its function
                                       is reset may complete before the reset
                                       starts or be dropped; none completes
                                       after it, and its writes leave the
                                       blocks unknown to the model
AXI attributes                         64-byte aligned, AxSIZE 6, INCR, at most
                                       8 beats, no 512-byte crossing, ARID below
                                       128, AWID below 64, cache and prot values
back-end streams                       tag offsets in order, TUSER.offset and
                                       TKEEP lanes, packets of at most 512 bytes,
                                       a packet only with a credit, no tag
                                       reused while busy, no write packet after
                                       the function's abort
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

Each test is a task selected with ``+test=NAME``; ``+seed=N`` sets the seed.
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
``coalesce_timing``              threshold of 8, TIME 1 and 2 measured, CD bit, admin    requirements
                                 CQ exempt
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
SQs                                          ``walk_flood_latency``
coalesced interrupt time error               ``coalesce_timing``              within 2 us
fetches per round and 10,000-command shares  ``arb_shares_wrr``               exact, within
                                                                              one burst
============================================ ================================ ==============

Runs
----

The tests below were run in the simulator, one seed each, on the design as it
stood when the testbench was first completed. No test has yet run in
Verilator, because the Verilator build of the testbench with the whole design
had not finished, so no coverage has been measured either. ``random_mixed``
ran with seed 1 only, and ``perf_seq_write`` and ``create_delete_checks`` ran
on an earlier state of the design than the others.

=================================== ==========================================
result                              tests
=================================== ==========================================
passed                              every test not named below
failed                              ``bme_clear_inflight`` (no completion after
                                    bus master enable returns),
                                    ``coalesce_timing`` (2.28 us late at TIME
                                    1)
measured                            ``coalesce_timing`` 2.28 us at TIME 1 and
                                    1.76 us at TIME 2, ``perf_seq_write`` 56.8 bytes per cycle,
                                    ``perf_rand_read`` 1.21 commands per 100
                                    cycles, ``perf_flood_latency`` +3.2%,
                                    ``walk_flood_latency`` +11.7%,
                                    ``rd_limit_fairness`` +5.1%,
                                    ``arb_shares_wrr`` 625 of 625 rounds exact
                                    and shares exactly ideal
not run to completion               ``random_mixed`` seeds 2 to 4
=================================== ==========================================

The SGL tests and the random test as it now stands were run in the simulator,
one seed each, after the testbench classes were merged. None of them has run
in Verilator yet.

=================================== ==========================================
result                              tests
=================================== ==========================================
passed                              ``sgl_list_shapes``, ``sgl_list_128k``,
                                    ``sgl_list_errors``, ``sgl_list_mixed``
failed                              ``sgl_link_subtype`` (links with a nonzero
                                    subtype are followed),
                                    ``random_mixed`` seeds 1 to 3 (listed in
                                    ``known_issues.list``)
not run                             ``random_mixed`` seeds 4, 17, 29, 101 and
                                    4242
=================================== ==========================================
