Host DMA and back-end port
==========================

Host DMA
--------

``hal_dma`` is the only AXI4 master on the host port. It is split into a read
path (``hal_dma_rd``) and a write path (``hal_dma_wr``), which share nothing
but the busy flags. Every burst uses the attributes below. In this unit and
in ``hal_be_port`` every ready output is low while ``rst_ni`` is low and in
the first cycle after it rises.

================ ========================================================
field            value
================ ========================================================
AxSIZE           6 (64 bytes)
AxBURST          INCR
AxCACHE          0011b (normal, non-cacheable, bufferable)
AxPROT           000b
AxUSER           function number of the request
AxADDR           request address with bits 5:0 cleared
AxLEN            beats - 1, at most 7
================ ========================================================

A request moves 1 to 512 bytes and must stay inside one 512-byte block, so
no burst crosses 4 KiB. Both paths assert this at their client ports and on
the bus.

Each path has five clients, numbered by the constants of ``hal_pkg``.

====== ================== ===================== ===========
client read               write                 write class
====== ================== ===================== ===========
0      SQ fetch           CQ entries            urgent
1      PRP and SGL walk   MSI-X messages        urgent
2      host-to-device     device-to-host        bulk
3      admin mover        admin mover           bulk
4      host memory buffer host memory buffer    bulk
====== ================== ===================== ===========

The buffer's requests always carry function 0, which ``hal_dma`` asserts, so
its reads and writes are retired and counted in ``fn_dma_busy_o[0]`` like any
other request of function 0.

Read path
~~~~~~~~~

The five read clients are arbitrated round robin. A request is accepted when
a slot is free and the AR queue (two entries) has room, whether or not it is
retired. An accepted request takes one of 128 read slots, and the slot
number is the ARID. Slots come first from a counter after reset and then
from a free FIFO, so no initialisation time is needed. The slot is pushed
into the client's order FIFO, which gives the drain order.

Slot s owns rows 8s to 8s + 7 of the landing buffer (1,024 x 512 bits in one
``hal_ram_1r1w``). R beats are registered and written to the row given by
the slot's beat count, so beats may return in any order and interleaved
across IDs. RREADY is high whenever the unit is out of reset. A slot is
complete when its RLAST lands.

The drain serves one client per cycle, round robin over the clients whose
oldest slot is complete and whose output buffer (4 beats) has room. It reads
one row per cycle, so landing and drain each sustain one beat per cycle. A
slot is drained only when complete, because every beat carries the response
of the whole request. The slot is freed when its last beat is read. A client
that holds ``rd_beat_ready_i`` low fills only its own buffer, but its
completed reads keep their slots. The buffer unit therefore has at most
``HMB_READS`` (32) reads open, which leaves 96 slots to the other clients. With
the buffer client stalled on 32 full reads, the host-to-device client still
reads one beat per cycle at 400 cycles of host latency (``dma_hmb_stall``).

The two oldest slots of each client are moved out of the order FIFO into
registers that hold the slot, its last beat, its retired flag and its own
completion flag, which is set when the slot's RLAST lands. The drain pick
therefore reads registered state only. A slot reaches these registers two
cycles after its request is accepted, which is the earliest a retired read
can start to drain. The second register lets the next slot drain in the
cycle after the previous one ends.

Every beat of a read carries DMA_ERROR when any of its beats returned SLVERR
or DECERR, and DMA_OK otherwise (EXOKAY counts as OKAY). A retired read
returns DMA_RETIRED with zero data on every beat.

Write path
~~~~~~~~~~

CQ entries and MSI-X messages go ahead of the bulk clients (device-to-host
data, admin data and the host memory buffer), with round robin inside each
group. The priority is bounded so that bulk data cannot be starved. A
counter records the urgent requests accepted while a bulk request waits.
When it reaches two, the bulk group is served next and the counter is
cleared, so while both groups request the path takes two urgent writes and
one bulk write in turn. A bulk write that is due but waits for an ID or for
buffer room holds the urgent requests back as well. Each group selects its
request and checks its room on its own, and the turn between the groups is
applied last, because it depends on the valids of both. A CQ entry and the
MSI-X message that announces it keep their order without help from this
arbiter, because the message is requested only after the entry's write
response.

A request is accepted only when a write ID (64, from a counter and then a
free FIFO), a place in the AW buffer and room for all of its beats in the
16-beat W buffer are available. The AW entry is queued at acceptance.
``wr_beat_ready_o`` is high for the accepted client from the next cycle
until its last beat, and each beat gets its strobes (partial first and last
beats) as it enters the W buffer. The next request can be accepted in the
cycle of the previous last beat, so one client can stream one beat per
cycle. W data follow AW order. The path waits for the beats of the accepted
request, so a client must request a write only when it can deliver every
beat without waiting for another event.

The W channel is driven by a port stage of two registers that are filled
and sent in turn. WVALID, WDATA, WSTRB and WLAST come from that stage, and
WREADY moves only its send side. A beat goes straight into the stage while
the W buffer is empty and the entry to be filled is free, and otherwise into
the W buffer, which moves its oldest beat into the stage whenever that entry
is free. The stage sustains one beat per cycle while WREADY is high, and a
beat is on the bus at the earliest in the cycle after it is taken from the
client.

BREADY is high out of reset and comes from a register. The response goes to
``wr_rsp_o`` of the request's client one cycle after the B handshake, with
DMA_ERROR for SLVERR or DECERR. Responses of different IDs come back in bus
order.

Retire and busy
~~~~~~~~~~~~~~~

A request whose function has ``pcie_bme_i`` clear or ``fn_quiesce_i`` set in
the cycle it is accepted is retired. A retired read takes a slot without an
AR, so its zero beats keep their place in the client's order. It still waits
for room in the AR queue, so that the retire decision drives only the AR
push and the slot's flags and never the accept, whose fanout reaches the
slot, order and busy state. Retired reads therefore also wait while the host
holds ARREADY low. A retired write takes no ID. Its beats are accepted and
discarded, and DMA_RETIRED is answered one cycle after the last beat. BREADY
is low in the cycle of that last beat, so a client never gets two answers in
one cycle. Requests on the bus when the function changes finish normally.

``fn_dma_busy_o[f]`` is high from the cycle after a request of f is accepted
until the cycle after it is answered. A read is answered when its client
takes the last beat, a write when its response is given.

Back-end port
-------------

``hal_be_port`` holds the completion path, both streams and the translation
of update data (``hal_fdp_xlate``). ``hal_be_dispatch`` holds the dispatch
lists, with the read limit (``hal_be_read_limit``) and the abort
(``hal_be_abort``) beside it. Both merges use ``hal_be_merge``.

Dispatch
~~~~~~~~

One dispatch message is appended per cycle. When decode and the walker offer
one in the same cycle they alternate. Each function has its own list linked
through the tags (next pointers in a 1,024 x 10 bit RAM) with head, tail and
count registers.

A function is picked round robin among those with a non-empty list. The pick
reads the context (``ctx_rd_*``) and the next pointer of the head. The next
cycle registers the context with its read units, the result of the read
limit check and the next pointer, and the cycle after that sends, pops and
moves the head to the registered pointer. An append in the cycle of the
pointer read or in the cycle after is forwarded to the registered pointer.

A function whose command is in the send stage can be picked again in that
cycle, and the pick reads the command at the registered next pointer. If the
command in the send stage does not go, that pick is dropped in the context
stage and the function is picked again from its head later. So one
function's commands can leave at one every two cycles (0.500 per cycle in
``be_port_dispatch_rate``), and different functions can be picked in
consecutive cycles. The command queue to the back end holds 4 entries, and a
pick needs room there for itself and for the commands picked in the two
cycles before, status jobs included.

Two placement commands are recognised from the context. An I/O Management
Receive (12h) with a transfer (direction device to host, length not zero) is
a status job. It is not sent to the back end but pushed into a two-entry
queue to the placement unit (``fdp_job_*``) as ``hal_fdp_job_t``, with the
tag, function, length and the context's copy of the namespace row. It is
picked, recorded and counted against the read limit as a Read is, and under
a function reset it is dropped from its list as a Read is. An I/O Management
Send (1Dh) with a transfer goes to the back end as usual and, in the cycle
it is queued, loads a row with its tag and copy into the translation table,
so the row is in place before the back end can accept the command.

When the send stage finds the job queue full, or every row of the table
taken, the command stays at the head of its list as a Read over its limit
does, and its function waits for that kind of place. While a function waits
for a kind of place, only waiting functions take places of that kind. A
status job or an update of any other function that reaches the send stage
stays at its head and its function joins the waiting ones. A waiting
function is picked ahead of all others once a place of its kind is free, in
round robin among the functions waiting for that kind, with one pointer for
jobs and one for rows. Only one such pick of each kind is in the pipeline at
a time, so the place is still free when the command reaches the send stage.
A waiting command is therefore sent within one freed place per waiting
function, as long as its read limit lets it go. The other functions keep
their turns for their other commands.

The read limit counts each function's Reads sent and not yet completed by
the back end, in units of ceil(length / 512). A Read of f is sent only if
``rd_limit_i[f]`` is 0, nothing of f is outstanding, or the outstanding
units plus its own stay within the limit. The second case lets a Read larger
than the limit through on its own. The check, in the context stage, uses the
room computed from the count two cycles before, less the units of a send of
the same function in the cycle before. A function whose head does not fit is
skipped until a completion of f makes room, and the others keep their turns.
The units of a completion are taken off the count in the second cycle after
the back end's completion is accepted.

================ ===========================================================
be_cmd_o field   value
================ ===========================================================
kind             BE_CMD_IO
tag, fn          from the dispatch message
opcode, nsid     from the context
slba             cdw11:cdw10 for Read, Write and Write Zeroes, otherwise 0
nlb              cdw12[15:0] for Read, Write and Write Zeroes, otherwise 0
length           transfer length from the context
cdw10 to cdw15   as in the context
place            from the context
================ ===========================================================

``h2d_start`` (``hal_h2d_start_t``: tag, fn and metadata address) is sent
one cycle after the back end accepts a command whose direction is host to
device and whose length is not zero.

The walker's dispatch message (``hal_disp_t``) may carry a metadata address
read from the SGL descriptor at MPTR. Every append writes the message's
address and valid bit into a 1,024 x 65-bit RAM, so a decoder dispatch
clears what an earlier command of the tag left. It is read with the context.
The metadata address of a command is the walker's address when it is valid,
and ``pi.mptr`` of the context otherwise.

In the cycle a command is sent, to the back end or to the placement unit,
``pi_cmd_valid_o`` writes ``hal_pi``'s table with ``pi_cmd_o``:

================ ===========================================================
pi_cmd_o field   value
================ ===========================================================
tag, fn          from the dispatch message
meta, meta_host  ``pi.meta``, ``pi.meta_host`` for Read, Write and Write
                 Zeroes, otherwise 0
pi_type          ``pi.pi_type`` for Read, Write and Write Zeroes, otherwise 0
prinfo           cdw12[29:26]
lbads            ``pi.lbads``
ilbrt            cdw14
lbat, lbatm      cdw15[15:0], cdw15[31:16]
meta_addr        the metadata address above
================ ===========================================================

Function abort
~~~~~~~~~~~~~~

While ``fn_quiesce_i[f]`` is set, f is never picked for dispatch. Its queued
commands, and any that arrive, are popped through the same pick and reported
on ``cpl_o`` with status Aborted, Requested (DNR set) and DW0 zero. In the
cycle before such a command is reported, ``be_cpl_ready_o`` is low so that
the two completion sources never meet. A dropped host-to-device command with data
also gets its ``h2d_start``, because the completion join waits for its
``h2d_done``. The mover discards it at once, since its function is quiesced.
These starts wait in a four-entry FIFO for a cycle without a normal start,
and a quiesced function is picked only while that FIFO has room.

Aborts are served one at a time. After ``abort_valid_i`` the unit waits
until f's list is empty, no command of f is in the dispatch pipeline and
``fn_h2d_busy_i[f]`` is low. It then waits until every beat that was in the
translation stage or the write stream buffer at that moment has left, and
queues BE_CMD_ABORT_FN with fn (all other fields zero) behind the commands
already queued, once no command picked before is still waiting to be sent.
``abort_ready_o`` is a one-cycle pulse in the cycle after the back end accepts
it.

Completions and read stream
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A per-tag record (function, host-to-device flag, read units, 1,024 x 15 bits
in a RAM, with a copy of the function in flops for the read stream) is
written when a command is sent or handed to the placement unit. Completions
of the back end and of the placement unit (``fdp_cpl_*``) are merged round
robin, so when both wait they are taken in turn. Each ready looks at the
other source's valid, never at its own. A completion is passed to ``cpl_o``
one cycle after it is accepted. A status with non-zero SCT or SC marks the tag as
errored, returns its read units and, for a host-to-device command, sends
``h2d_abort`` in the same cycle. Sending the tag again clears the mark.

The back end's read stream and the status packets of the placement unit
(``fdp_rd_*``) are merged at packet boundaries. At a boundary the source
whose turn it is goes first when it is valid, otherwise the other one, and
the turn passes to the other source at every packet start. Inside a packet
only the source of that packet is ready. A ready depends on the room in the
read buffer and on the other source's valid, so ``be_rd_tready_o`` does not
depend on ``be_rd_tvalid_i`` but does on ``fdp_rd_valid_i``. The merge
takes one beat per cycle from either source with no gap between packets.

Merged beats are registered and go to ``rd_beat_o`` through a 4-beat buffer,
unchanged except that poison is 0 for back-end beats. TUSER (the offset) is
passed on every beat as received. The beats of one packet must be contiguous
on each source.
The fate of a packet is decided in the cycle after its first beat is
accepted, from the tag's errored mark and the function's ``pcie_bme_i`` and
``fn_quiesce_i`` in that cycle, for status packets as for back-end packets.
A forwarded packet gives ``data_inc`` and a dropped one ``be_data_err``,
once, in that cycle. A dropped packet also marks
its tag as errored, so the rest of the tag's data is dropped after bus master
enable is set again. The chunker keeps a tag's position only from packets that
reach it, and a later packet would start from a position never written.

``rd_err_valid_i`` from ``hal_pi`` reports a Read that failed a protection
check. It marks the tag in a second vector, cleared when the tag is sent
again. Later packets of a marked tag are dropped at the same decision, but
give neither ``data_inc`` nor ``be_data_err``, so the command completes with
the check's status after the back end's completion instead of Data Transfer
Error. Packets already past the decision reach ``hal_pi``, which passes
them on with every beat unwritten. Since the back end
completes a tag only after its last beat, ``cpl_o`` of a tag always comes
after the data events of its packets.

The write stream runs from ``wr_beat_i`` through the translation stage and
a 2-beat buffer to ``be_wr_*`` with TUSER = {meta_valid, meta, poison,
offset}. The beats come from ``hal_pi``, and ``h2d_done_valid_i`` and
``fn_h2d_busy_i`` are taken at its output (the top ORs the mover's busy
flags with ``hal_pi``'s). Both streams pass the metadata fields of TUSER
unchanged. The stage takes
a beat whenever it is empty or its beat moves on, so the stream keeps one
beat per cycle.

The translation table holds ``FDP_UPDATE_ROWS`` (16) rows of tag and
namespace copy in flops. A row is loaded into the lowest free entry. It is
freed only when the back end's completion of its tag has been accepted and
the mover has reported the end of the tag's data with ``h2d_done``, one
cycle after the later of the two. The back end may complete an update before
it has taken all of the data, and the remaining beats still need the row.
``h2d_done`` comes in the cycle that the stage takes the last beat, or after
the mover has discarded the rest of the data following ``h2d_abort`` or a
function reset. It is registered before it is compared with the row tags,
because it depends on the stage's own ready. The stage compares the tag of each incoming beat with the 16 row tags and
registers the beat with the copy of the row it hits. On the way out of the
stage, every two-byte lane of a beat that hit is replaced by its translated
identifier (``hal_ruh_xlate_t``), computed from the registered copy by the
rules of the Halimede-NVMe interface specification, section Reclaim unit
handle update. Other beats pass unchanged. A beat in the stage counts as a
beat of the write stream for the function abort, so the abort waits for it.

Verification
------------

The testbenches in ``dv/unit/dma`` model a host (latency up to 400 cycles,
reordering and interleaving across IDs, slave errors on chosen lines,
back-pressure on every channel, a byte-exact memory compare), the DMA
clients, the context port, a back end with interleaved packets and error
completions, the mover's write stream and function resets. For placement,
the back-end port testbench models the placement unit (status jobs, status
packets interleaved between jobs, completions after the last beat) and
sends update data whose identifiers lie near the edges of each row. The
translated lanes are predicted by the testbench's own rules. The
``be_port_fdp`` tests check the merges (one beat per cycle, packets whole,
turns at packet starts), the drop of status packets under bus master enable
clear and function reset, every row shape (RGIF 0 to 15, NRG 0 to 7, NPH 0
to 8), a full table and function aborts after translated beats. In
``be_port_fdp_early_cpl`` the back end completes updates before it has taken
their data, a fifth of them with an error, so that the rest of their data is
discarded. Every identifier on the stream is compared with the translation
from its own command's row, and the testbench counts an update's row as held
until both its completion and the end of its data, so an update sent beyond
16 held rows is reported.

In every back-end port scenario the contexts carry random CDW14, CDW15 and
protection fields, and half of the walker's dispatches carry a metadata
address. The testbench checks ``pi_cmd_o`` against its own expectation at
every send (exactly once per command sent, status jobs included), CDW14 and
CDW15 in ``be_cmd_o``, the metadata address in ``h2d_start_o`` and the
TUSER metadata fields of both streams. ``be_port_rd_err`` reports failed
checks for Reads at the back end while no packet of the tag is in flight,
and requires that the later packets of those tags are dropped with no data
event.

In ``tb_hal_dma`` the fifth client of each path behaves as the buffer unit
does: it uses function 0 and keeps at most 32 reads and 16 writes open. The
testbench checks in every scenario that a waiting bulk write sees each other
bulk client served at most once before its own turn, and that a bulk write
is accepted while an urgent request waits only after two urgent writes and
never after more. In ``dma_write_fair`` both urgent clients request a
16-byte write in every cycle while the device-to-host client streams full
512-byte writes, and the test requires the longest bulk wait to be exactly
two urgent writes. Its wait in cycles is counted from the cycle the request
is raised, so it includes the eight beats of the client's previous write. ``dma_hmb_stall`` holds
the buffer client's read beats until the host-to-device client has finished
1,200 full reads, and ``dma_hmb_retire`` toggles bus master enable and
quiesce of function 0 alone under traffic on every client.

========================= ===================================== ==================
test                      measure                               result (seed 1)
========================= ===================================== ==================
dma_read_rate             read beats per cycle, latency 400     1.000
dma_write_rate            write beats per cycle, B latency 400  1.000
dma_write_fair            longest bulk write wait behind        2 writes,
                          urgent clients requesting every cycle 10 cycles
dma_read_slots            most reads on the bus, latency 400    128
dma_hmb_stall             read beats per cycle, latency 400,    1.000
                          buffer client stalled on 32 reads
be_port_read_limit        longest wait of a QD1 read behind a   4 cycles
                          flooding function (limit 64 units)
be_port_fdp_merge_rate    merged read beats per cycle while a   1.000
                          source is valid, no gaps in either
be_port_fdp_table_full    cycles with 16 updates at the back    4,526 and 669
                          end, commands of other functions
                          sent in them
========================= ===================================== ==================

The results of the two ``be_port_fdp`` tests are from the simulator.
Verilator draws other random numbers from the same seed and gave 1.000 for
the first and 5,232 and 763 for the second.
