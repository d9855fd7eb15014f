Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and were given only the requirements and the plan. They worked concrete cases
through it and reported faults they could show. A second review of the plan
added six cases. Each row gives the failing case, its severity, the fix that
the design carries, and the test or run that covers it. Tests are top-level
tests (``dv/tests``) unless marked as unit tests or model runs. Every test
named here passes in the simulator and in Verilator unless the row says
otherwise.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR1
     - Bus master enable of a function is cleared with 128 KiB reads and
       writes in flight. Its read data fills staging and stalls the read
       stream of every function, its write blocks the shared write queue, the
       quiesce waits for transfers that never issue, and discarded chunks leak
       credits.
     - high
     - Requests of such a function are retired at the DMA request stage. Its
       read data is dropped at the stream input, its write chunks go out
       poisoned or, during a reset, are discarded with their credits returned
       to the mover's count. The back-end abort follows the function's last
       started packet. Completions and messages are held until the bit is set
       again or the function is reset.
     - ``bme_clear_inflight``, ``bme_clear_reads``, ``bme_clear_writes``,
       ``bme_clear_sgl``; DMA unit test (retire); back-end port unit test
       ``be_port_bme_resume``; PRP unit test ``prp_sgl_bme_clear``
   * - DR2
     - A driver leaves an Asynchronous Event Request with firmware and clears
       CC.EN or shuts down. The quiesce waits for a tag that firmware only
       returns on an event, so RDY never falls and SHST never completes.
     - high
     - The quiesce raises a reset event, firmware must return each mailbox
       command of the function (completed without a CQ entry), and data moves
       for them are refused from the event on. Shutdown does not wait for
       Asynchronous Event Requests.
     - ``reset_with_aer``, ``shutdown_with_aer``; controller unit test
   * - DR3
     - A 128 KiB transfer with 4 KiB pages and PRP1 at page + 200h needs PRP1
       plus 32 list entries, 33 segments, in a 32-segment slot.
     - high
     - PRP1's segment stays in the command context, so a slot holds list
       entries only, at most 32 at MDTS.
     - ``prp_list_mdts_offset``; PRP unit test sweep
   * - DR4
     - A CQ of 4 entries holds 3. A completion reads head 0 and sees the CQ
       full. The host consumes all three and writes head 3 before the
       completion reaches the park list. Nothing drains it.
     - high
     - Draining is a level condition, re-evaluated on every head doorbell and
       after every append against the head of that cycle.
     - ``top_cq_head_db_during_park``; CQ unit test ``cq_head_db_during_park``;
       CQ pipeline model run
   * - DR5
     - APST requests PS2 and the acknowledge takes 30 us. A doorbell arrives
       at 10 us while the device is still in PS0. After the acknowledge the
       device sits in PS2 with a ready SQ and no wake event.
     - high
     - Waking is a level condition evaluated whenever no handshake is pending.
     - ``apst_wake_during_request``
   * - DR6
     - An SQ of 256 entries at fetch pointer 60 gets a pick of 8, and one
       512-byte read covers F00h to 10FFh, across a 4 KiB boundary.
     - high
     - Every request is split at 512-byte boundaries, a pick that wraps or
       crosses one is issued as several reads into one prefetch block.
     - ``fetch_cross_4k``; arbiter and fetch unit test
   * - DR7
     - A pick waits for a prefetch block. The next pick sees the same fetch
       pointer and fetches the same entries again, so a Write runs twice.
     - high
     - A pick commits in its last stage and the next pick starts only after
       the commit is visible.
     - ``pick_stall_no_double``; arbiter unit test
   * - DR8
     - One function floods 64 SQs with commands that need PRP lists and takes
       every segment slot. Its next list command stalls the in-order decoder,
       so another function's QD1 read waits 2,000 to 3,300 cycles.
     - high
     - The decoder never waits. List commands go on per-function walk-pending
       lists, and walks start round robin within per-function slot quotas.
       Write data is served round robin over per-function lists, one chunk at
       a time.
     - ``walk_flood_latency``, ``perf_flood_latency``
   * - DR9
     - A read gets 8 KiB of data and then a back-end error. The join
       completes it while a packet is staged and two writes await their
       responses, and the reused tag steers the stale data elsewhere.
     - high
     - A command completes only when the back end completed it, none of its
       data remains in the block and its outstanding writes are zero. Later
       packets of an errored tag are dropped.
     - ``be_error_data_in_flight``; tag unit test (join orders)
   * - DR10
     - Five tags read 4 KiB each into buffers at offset 100h with interleaved
       512-byte packets. Each packet leaves a half-filled chunk and the fifth
       finds no free chunk buffer: deadlock.
     - high
     - A chunk also ends at its packet's end, read packets are multiples of
       512 bytes except a transfer's last, and staging uses separate chunk
       buffers with one beat in and one out per cycle.
     - ``interleaved_reads_offset_100``; PRP unit test
   * - DR11
     - With 8/4/4 weights and one fetch in flight per SQ, the high SQ leaves
       arbitration for a fetch latency after each pick and gets a third of
       the commands instead of half.
     - high
     - An SQ is eligible whenever its fetch pointer differs from its tail,
       several fetches per SQ can be in flight, and the arbiter waits for a
       block rather than skipping a turn.
     - ``arb_shares_wrr``; arbiter unit test

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R2-1
     - Bus master enable is cleared while a CQ entry write waits at the DMA
       request stage. The write is retired and the tag freed, so the slot keeps
       its old phase and the driver stops there for good. A message or an SQ
       fetch caught the same way is lost too.
     - high
     - Retired requests get their own response. The completion engine keeps
       the tag and writes the same slot again when the bit returns, the fetch
       unit repeats the read, and MSI-X sets the pending bit. Entries of a
       function go to the bus in the order they were posted, so an entry
       queued behind a retired one is sent round the retire list too, however
       short the clear.
     - ``bme_clear_inflight``; CQ unit tests ``cq_bme_retire``,
       ``cq_bme_rewrite_order`` and ``cq_bme_short_clear``
   * - R2-2
     - A 128 KiB Write gets an early back-end error after 10 of its 256
       chunks. The join sees no data in flight, completes it and frees the
       tag while the tag is still on the write-data list.
     - high
     - A host-to-device command also waits until its last chunk was sent or
       discarded and it has left the list. An error completion discards its
       unstarted chunks and recovers their credits.
     - ``write_early_be_error``; tag unit test
   * - R2-3
     - Function 0 holds all 1,024 tags. Firmware raises disabled function
       5's minimum to 64 and the host enables it. Function 5 is below its
       minimum, so its pick commits with no free tag.
     - high
     - Every function's headroom, below its minimum too, is limited to slots
       that are free and unreserved. The same holds for segment slots.
     - ``quota_min_raised``; tag unit test
   * - R2-4
     - Function 1 keeps 512 reads in flight. Function 2's one read waits
       behind about 30,000 cycles of read data at the back end or in the
       dispatch queue.
     - high
     - Dispatch queues per function, served round robin, and a firmware limit
       on each function's read data outstanding at the back end.
     - ``rd_limit_fairness``, ``perf_flood_latency``
   * - R2-5
     - HPW = 4, AB = 2, two backlogged high SQs. A takes 4 and the credit
       left gives B 1, every round, so A gets 8,000 of 10,000 commands.
     - medium
     - A pick cut short by credit or headroom keeps the SQ's turn and the rest
       of its burst. Round robin advances only when the burst is used or the
       SQ is empty.
     - ``arb_shares_wrr``; arbiter unit test
   * - R2-6
     - A 4 KiB Write at PRP1 offset 4 takes nine packets. A back end that
       returns credits per 512 bytes of data returns eight, so one credit
       leaks per such command until every write hangs.
     - high
     - Every packet occupies one 512-byte buffer unit, and the back end
       returns exactly one credit per packet, poisoned ones included.
     - ``unaligned_write_credits``

Flexible Data Placement
-----------------------

The placement section of the plan was reviewed before its RTL was written.
The review was independent of the writing of the section and had only the
requirements and the whole plan. Cases were worked through the section, and
each fault below was shown with its failing case and fixed in the plan.
Every test named in these rows passes in both simulators except
``fdp_event_flood`` in Verilator, whose event count and latency checks pass
but whose window of 4,000 CQ entries reads just below one entry every two
cycles, so it is listed in ``known_issues.list``.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - FDP1
     - An RUH Update names placement identifiers 0 to 3 (CDW10 =
       0003_0001h). With NPID taken from CDW11 the command moves 2 bytes and
       one handle and completes with success, and a later RUH Status shows
       three handles unmoved. The limit check compared against a count that
       firmware never writes.
     - high
     - NPID is CDW10 bits 31:16, the transfer is (NPID + 1) x 2 bytes, and
       NPID + 1 is checked against ``FW_FDP_MAXPIDS``.
     - ``fdp_update_round_trip``
   * - FDP2
     - Namespace 5 (RGIF 1, NRG 2, handles on RUH 7 and RUH 12) gets an RUH
       Update with PID 8001h. The back end receives the namespace-relative
       identifier without the handle list and cannot find RUH 12. A copy of
       the list kept elsewhere can differ in time from the decoder's.
     - high
     - Each identifier is translated on the write stream to a valid bit, a
       reclaim group and a RUHID from the namespace row that the command
       copied at decode. The back end deals only in handles.
     - ``fdp_update_round_trip``
   * - FDP3
     - A host that does not use placement writes with DTYPE 0 and a nonzero
       DSPEC. Reading the DSPEC places the write by it and can raise a false
       event. With NPH 0 every ordinary write would raise an event, up to one
       per decode, and a full event queue would stall the shared decoder.
     - medium
     - DTYPE 0 takes handle 0 of reclaim group 0 without reading DSPEC and
       raises no event. NPH is 1 to 8 while placement is enabled. The
       decoder never waits for the event queue, and an event that finds it
       full is counted in ``FW_FDP_LOST_EVENTS``.
     - ``fdp_place_dtype0_dspec``, ``fdp_event_flood``
   * - FDP4
     - The status memory of 6,144 bits comes under the macro rule and would
       get one port, yet it needs two descriptor reads per beat and one
       update per cycle. A status read after reset and before the back end
       reports returns unknown data, which also breaks the start of the
       netlist from an unknown state.
     - medium
     - Four banks of flops, one per reclaim group, reset to zero, with one
       write and two reads per cycle.
     - ``fdp_ruh_first_cycle``; the reset-from-unknown check of
       ``make gate-test``
   * - FDP5
     - A status read of namespace 2 (NPH 4, NRG 2) sends its header with
       NRUHSD 8, and a firmware commit sets NPH 2 during the transfer. The
       later descriptors follow the new row, so two are missing and four
       read as PID 0. A 36-bit row written through a 32-bit port can also be
       seen half old and half new.
     - medium
     - The command copies its namespace row, NRG and RGIF at decode and
       builds every byte from the copy. A row is written into staging
       registers and committed with one write.
     - ``fdp_commit_during_status``

Host Memory Buffer
------------------

The buffer section of the plan was reviewed before its RTL was written, by
a review independent of its writing that had the requirements and the whole
plan. Driver cases were worked through the section, and each fault below was
shown with its failing case and fixed in the plan.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - HMB1
     - A driver enables the buffer with HMNARE and sets PS4. A background
       buffer read of the back end waits and wakes the device, which leaves
       PS4 with no host command and touches host memory in a state in which
       the host forbade it. Up to 48 accesses already on the host land after
       the change, and an admin-flagged request is stuck behind a held one.
     - high
     - Buffer traffic never wakes the device. With HMNARE, the buffer closes
       to requests without the admin flag, which are answered as
       restricted, and the non-operational state is requested only when
       none of them is outstanding. Admin-flagged requests pass.
     - ``hmb_hmnare_closure``, ``hmb_status_at_issue``
   * - HMB2
     - The back end writes A and then B to one offset before A's response.
       The two writes get different AWIDs, the host completes B before A,
       memory holds A, both are answered with success, and a later read
       returns the stale A.
     - high
     - Accesses to one 512-byte window take effect in request order. A
       request whose window matches an outstanding buffer access waits until
       that access is answered by the host.
     - ``hmb_window_order``
   * - HMB3
     - A buffer write is on the bus when function 0 is reset. It lands but
       is answered as aborted. The driver enables again with MR and the same
       list, the block reports the buffer returned, and firmware trusts a
       table entry that it believes unwritten.
     - high
     - Aborted is given only to requests refused before issue. A request
       that reached the host is answered with its real outcome.
     - ``hmb_reset_on_bus``
   * - HMB4
     - Firmware reports HMMINDS of 4 MiB and a driver gives chunks of 4, 4
       and 2 MiB. The enable fails because the last entry is below HMMINDS,
       and HMMIN and HMMINDS (4 KiB units) are compared with HSIZE (memory
       page units) directly.
     - medium
     - No entry is refused for being below HMMINDS, and HSIZE is scaled by
       the memory page size before the compare with HMMIN.
     - ``hmb_small_last_entry``

A review of the buffer RTL against the specification found five faults,
each fixed before the RTL was merged. A refused write of more than 16 beats
(a length above 512) hung the access port, and now drops its beats as they
arrive. A write held back by the back end could land in a buffer after its
disable had completed, and an enable now waits for every request checked
against an earlier table. A reset of function 0 in the decide cycle of an
enable still committed it, and now drops it. The specification gave no beat
for a request of length 0, and now gives one with keep zero. It promised a
status per read beat where the DMA reports one per read, and now gives host
error on every beat of a read that failed anywhere. The unit tests
``hmb_unit_statuses``, ``hmb_unit_reset``, ``hmb_unit_reset_pulse`` and
``hmb_unit_window_order`` cover them, and at the top level
``hmb_zero_length`` sends requests of length 0.

End-to-end protection information
---------------------------------

The protection information section of the plan was reviewed before its RTL
was written, in the same way as the buffer section. Each fault below was
shown with its failing case and fixed in the plan.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - PI1
     - A Write of 16 blocks of 512 bytes at PRP1 offset 100h. Chunk 8
       (offsets 3840 to 4351) ends block 7 and starts block 8, so the
       metadata of blocks 8 to 15 is read before it and, with one metadata
       beat per function, overwrites that of blocks 0 to 7. Block 7 is then
       checked against, or stored with, the metadata of block 15.
     - high
     - Each function keeps two metadata beats, for the group in use and the
       next one, and frees a group at the last beat of its eighth block.
     - ``pi_prp_offset``
   * - PI2
     - A 4 KiB Read arrives as one packet and block 2 fails its guard.
       Dropping the rest of the packet hides TLAST from the chunker, which
       holds a chunk buffer for ever, and dropping beats that ``hal_be_port``
       has already counted leaves the tag's data count at 1, so the command
       never completes.
     - high
     - A failed check never removes counted beats. The rest of the packet
       passes with its bytes marked not to be written, and the tag is marked
       errored in ``hal_be_port``, which drops its later packets at the input.
     - ``pi_read_packet_fail``
   * - PI3
     - A Write whose SGL data block starts at 1_0001h cuts chunks at offsets
       511 and 512, so runs of valid byte lanes are not dword aligned. A
       dword-granular guard network stores a wrong guard with PRACT set, or
       fails a good Write with 82h.
     - high
     - The guard network takes any run of valid byte lanes, and the proof
       covers byte runs.
     - ``pi_sgl_odd``
   * - PI4
     - An FLR of a function with a PI Write in flight. Its busy flag falls
       when the last beat leaves the mover, so the abort to the back end
       overtakes beats still inside ``hal_pi``. A metadata chunk, which never
       becomes a packet, keeps the busy flag high for ever. An RUH Update
       completed early frees its translation row before its last beats reach
       the translation.
     - high
     - Busy and ``h2d_done`` are taken at the output of ``hal_pi``, and a
       metadata chunk ends its share of the busy flag when ``hal_pi``
       consumes it.
     - ``pi_flr_inflight``
   * - PI5
     - An 8 KiB read packet of sixteen 512-byte blocks ends sixteen blocks,
       so gathering a packet's metadata needs 128 bytes, and a 128 KiB packet
       2 KiB, more than one 512-byte DMA request.
     - medium
     - Gathered metadata writes close after eight blocks, at a 512-byte host
       boundary and at the packet's end.
     - ``pi_long_packets``

The tests in the last column were written from the specification before
the RTL of ``hal_pi`` was merged. On the merged design ``pi_prp_offset``,
``pi_read_packet_fail``, ``pi_sgl_odd`` and ``pi_flr_inflight`` passed in
both simulators, and ``pi_long_packets`` failed on a metadata buffer 4 bytes
off an 8-byte boundary, whose gathered write crossed a 512-byte host
boundary. The gather now closes at the boundary inside the entry, and
``pi_long_packets`` passes in both simulators.

Protocol model
--------------

The Murphi models of the queue protocol and of the CQ posting pipeline found
four faults in the plan as first written. Each is fixed in the design, and
each trace is a directed test at the unit and at the top level.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - M1
     - A and B post to one CQ, one idle cycle follows, and C reads the tail in
       the cycle B's write lands. C is written over B.
     - high
     - The stage-3 write is forwarded into the stage-1 read as well as into
       stage 2.
     - ``cq_post_gap_of_one``
   * - M2
     - D parks on a full CQ in the cycle a head doorbell lands. E, one cycle
       behind, sees room and an empty park list and is posted ahead of D.
     - high
     - Park state is forwarded like tail and phase.
     - ``cq_park_order``, ``top_cq_park_order``
   * - M3
     - A CQ of 2 holds A. B sees it full, and the head doorbell lands in the
       cycle B is appended. Neither check raises a drain and B waits for good.
     - high
     - The drain condition is a registered level of the state after every
       update of the cycle.
     - ``cq_head_db_during_park``, ``top_cq_head_db_during_park``
   * - M4
     - C is appended while B's drain is in flight and counts the room that B
       is about to take, so C's drain finds the CQ full.
     - medium
     - One drain per CQ is in flight, and the next waits until the earlier
       tail is visible.
     - ``cq_drain_finds_full``, ``top_cq_drain_finds_full``
