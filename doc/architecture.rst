Halimede-NVMe microarchitecture
===============================

Halimede-NVMe sits between the AXI bridge of a PCIe endpoint and the flash
translation layer of an SSD. It presents 16 NVMe controllers, one per PCIe
function, that share 256 I/O submission queues, 256 I/O completion queues,
272 MSI-X vectors and 1,024 command slots. Firmware grants each function a
contiguous range of pool queues and vectors, sets the slot quotas, executes
the admin commands that the hardware does not own and persists saved
feature values. Everything runs on ``clk_i`` at 360 MHz.

Block diagram
-------------

.. code-block:: text

                 BAR slave                     firmware slave
                     |                               |
                 +---v----+   doorbells   +--------+ |  +-------------+
   PCIe fn  ---->|  ctrl  |-------------->| qstate | +->|    admin    |<--+
   state, FLR    +---+----+               +--+--+--+    | mailbox,    |   |
                     | msix bar     ready,   |  ^ cq    | fw regs     |   |
                 +---v----+         state    |  | state +--+---+---+--+   |
                 |  msix  |<----+        +---v--+--+       |   |   |      |
                 +---+----+     |        |   arb   |<------+   |   |      |
                     |          |        +----+----+  weights  |   |      |
                     |          |             | picks          |   |      |
                     |          |        +----v----+           |   |      |
                     |          |        | sq_fetch|           | +-v----+ |
                     |          |        +----+----+           | |feat- | |
                     |          |             | entries        | |ures  | |
                     |          |        +----v----+  admin    | +--+---+ |
                     |          |        | decode  |-----------+    |     |
                     |          |        +-+--+--+-+                |     |
                     |          |   ctx,   |  |  | dispatch      +--v---+ |
                     |          |   tags +-v--+  |               | power| |
                     |          |        |tag_ctx|<-----+        +------+ |
                     |          |        +---+---+      |                 |
                     |      irq |   cpl      |          | join events     |
                     |       +--+------+     |    +-----+------+          |
                     |       |   cq    |<----+    |  prp_sgl   |<---------+
                     |       +--+------+          | walker,    |  moves
                     |          |                 | movers     |
                     |          |                 +--+------+--+
                     |          |                    |      | packets
              +------v----------v--------------------v--+ +-v--------+     +-----+
              |                   dma                   | | be_port  |<--->| fdp |
              +--------------------+--------------------+ +----+-----+     +--+--+
                                   |                           |              |
                            host AXI4 master            back-end ports     be_ruh

Ports
-----

Every port is synchronous to ``clk_i``. Signals, payload types and rules are
given in the interface specification (section Ports).

========================= ======= =====================================================
group                     dir     content
========================= ======= =====================================================
``clk_i``, ``rst_ni``     in      clock and asynchronous active-low reset
``s_bar_*``               in      AXI4-Lite BAR slave, function in address bits 17:14
``s_fw_*``, ``fw_irq_o``  in, out AXI4-Lite firmware slave and its level interrupt
``m_host_*``              out     AXI4 host master, 512-bit data, AxUSER the function
``pcie_*``                in      bus master enable, MSI-X enable and mask per function
``flr_i``, ``flr_done_o`` in, out function-level reset request and its end
``be_cmd_*``              out     back-end commands (``hal_be_cmd_t``)
``be_cpl_*``              in      back-end completions in any order
``be_wr_t*``              out     AXI4-Stream write data, TID the tag
``be_rd_t*``              in      AXI4-Stream read data, TID the tag
``be_credit_*``           in      write-buffer credits
``be_ruh_*``              in      reclaim unit handle status (``hal_ruh_update_t``)
``pm_*``                  out, in power state request and acknowledge
``temp_*``                in      thermal sensor samples
========================= ======= =====================================================

Units
-----

=============== ==================================================================
module          role
=============== ==================================================================
hal_ctrl        BAR decode, controller registers, enable, shutdown, controller
                reset and FLR sequencing
hal_qstate      queue configuration, SQ tail, fetch pointer and landed head, CQ
                tail, head and phase, doorbell checks
hal_arb         function-level weighted round robin, SQ-level round robin or
                weighted round robin with urgent class, throttle gating
hal_sq_fetch    fetch reads, 256-entry prefetch memory, delivery in turn over
                functions and in order per SQ
hal_decode      opcode, namespace, LBA range, size, placement and data pointer
                checks, placement lookup, context write and routing
hal_tag_ctx     free list, quotas and reservations, command context copies,
                completion join
hal_prp_sgl     PRP and SGL walking into segment slots, host-to-device mover,
                device-to-host chunker and staging, admin data moves
hal_dma         AXI4 master, 128 read slots with a landing buffer, write path
hal_be_port     command dispatch, completion intake, both data streams, merge
                of placement status data, translation of update data
hal_cq          CQ posting pipeline, park lists, SQ head reporting
hal_msix        MSI-X table and PBA, coalescing, masking
hal_admin       queue create and delete, feature dispatch, firmware mailbox,
                event FIFO and firmware register file
hal_features    current, default and saved feature values
hal_power       tick prescaler, power states, power manager handshake, thermal
                stages and SMART counters
hal_fdp         placement registers and namespace rows, reclaim unit handle
                status memory, status data source, placement event queue
hal_hmb         host memory buffer registers, Set Features 0Dh sequence,
                descriptor table, offset translation, access queues
hal_pi          guard networks, protection checks and generation, metadata
                gathering, per-command fields of both data directions
hal_top         wiring only
=============== ==================================================================

Resource model
--------------

A global queue index of 9 bits names every queue. Indices 0 to 255 are the
pool and 256 + f is the admin queue of function f. Function f owns pool SQs
``sq_base`` to ``sq_base + sq_count - 1``, so host queue ID q of function f
is pool index ``sq_base + q - 1``. CQs and vectors follow the same rule, and
function f's vector v is global vector ``vec_base + v``.

Command slots are the tags 0 to 1,023. The arbiter reserves one slot for
every entry of a pick when the pick commits, and the decoder pops the tag
number from the free list when the entry arrives. Every fetched command holds
its tag until the write of its completion queue entry is acknowledged. A
function may reserve while its held count (reserved plus allocated) is below
its maximum and the slot would not eat into the unused minimums of the other
functions. Below its own minimum a function is still limited to slots that
are actually free and unreserved, so raising a minimum at run time can never
reserve a slot that does not exist. The 64 segment slots of the walker are
shared under the same rule with their own minimum and maximum.

Unit interfaces
---------------

The ports of every unit are fixed by ``hal_top``. The rules below hold for
every interface unless its row says otherwise.

* A ``valid``/``ready`` pair transfers when both are high at a rising edge.
  The payload is stable while valid is high and ready is low, and valid never
  waits for ready.
* A ``valid`` without ``ready`` is an event that the receiver takes in the
  cycle it is high. At most one event per port per cycle.
* A read port (``rd_valid``, index) returns its data exactly one cycle later,
  with no back-pressure.
* ``fn_clear[f]`` pulses for one cycle at the end of a controller reset or
  FLR of function f. Every unit drops its per-function state for f within
  the next three cycles. ``hal_ctrl`` reports the reset as finished four
  cycles after the pulse.
* ``fn_quiesce[f]`` is high from the start of a reset of f until the reset
  is reported. While it is high no unit starts new work for f.

Command path
~~~~~~~~~~~~

=============================== =============================================
interface                       rule
=============================== =============================================
doorbell (ctrl to qstate)       one write of a doorbell register. ``index`` is
                                the doorbell dword index in the window (2q for
                                SQ q's tail, 2q + 1 for CQ q's head).
                                ``hal_ctrl`` never forwards a doorbell of a
                                function that is not enabled or is quiesced.
aq_cfg (ctrl to qstate)         creates admin SQ and CQ 256 + f when CC.EN is
                                set. The admin CQ has interrupts enabled on
                                vector 0 of the function.
qop (admin to qstate)           create, stop and delete of pool queues. A stop
                                makes the SQ not ready and sets its
                                ``sq_stopped`` bit. Delete of an SQ decrements
                                its CQ's attach count. An operation takes
                                effect in the cycle after it is accepted.
sq_ready, sq_prio               per SQ, registered. Ready means valid, not
                                stopped, and fetch pointer different from the
                                tail.
arb sq read (arb to qstate)     1-cycle read of ``hal_sq_state_t``. The tail
                                can only be older, so a pick never passes it.
pick (arb to fetch)             valid/ready. The pick commits in the cycle it
                                transfers.
commit (arb to qstate, tag_ctx, event in the cycle a pick transfers. qstate
power)                          advances the fetch pointer by ``count`` with
                                wrap, tag_ctx reserves ``count`` slots for the
                                function and counts them against the SQ, power
                                charges the throttle budget.
land (fetch to qstate)          ``count`` entries of the SQ have landed in
                                issue order. qstate advances the SQ head.
unreserve (fetch to tag_ctx)    releases reservations of entries that were
                                fetched but dropped (SQ stopped or function
                                quiesced).
sqe (fetch to decode)           one 64-byte entry with its SQ, function, host
                                SQ ID and CQ index. Entries of one SQ arrive
                                in SQ order. Functions take turns, one pick
                                per turn.
prefetch full (fetch to arb)    per function, registered. The function holds
                                at least half of the prefetch blocks.
tag pop (tag_ctx to decode)     head of the free list. The decoder pops
                                exactly one tag per entry it accepts.
ctx write (decode to tag_ctx)   writes every context copy. It happens at
                                least one cycle before the tag is sent on any
                                other interface.
dec cpl, adm cpl, walk cpl      a completion without data in flight. tag_ctx
(to tag_ctx)                    passes it to the completion engine.
dispatch (decode or prp_sgl     command ready for the back end.
to be_port)
walk (decode to prp_sgl)        command whose data pointer needs a list walk.
                                Appended to the function's walk-pending list,
                                so ready is normally high.
admin cmd (decode to admin)     admin command that passed its checks.
cpl (tag_ctx to cq)             completion to post: tag, status and DW0.
free (cq to tag_ctx)            the CQ entry write of the tag was acknowledged,
                                or the completion was dropped because its
                                function is being reset. The tag returns to
                                the free list.
irq (cq to msix)                an acknowledged CQ entry on a CQ, with its
                                global vector and interrupt enable.
=============================== =============================================

Fetched entries wait in the prefetch memory in blocks of 8, one block per
pick. Landed blocks are passed to the decoder one at a time, round robin over
the functions, and in pick order within a function as far as their reads
have returned. An entry therefore waits behind at most one block of every
other function and two entries already queued for the decoder, once it has
landed and the older blocks of its function have gone. Commands that hold
their tag only briefly, such as those the decoder completes itself, are not
held back by the slot quotas, so the arbiter also limits the prefetch memory
itself. A function that holds half of the blocks is not
picked while another function has a ready SQ, which keeps blocks free for
the other functions. It keeps its credit meanwhile, so the weights of a
round are still met exactly.

Completion join
~~~~~~~~~~~~~~~

A command that was dispatched to the back end completes when all of these
hold: the back end has completed it (``be_cpl`` from be_port), its count of
data in the pipeline is zero, its count of outstanding host writes is zero,
and, for a host-to-device command, its last chunk has been sent or discarded
and it has left its function's write-data list (``h2d_done``). The status is
Data Transfer Error when any data error was reported for the tag, otherwise
the status of the tag's first protection error, otherwise the back end's
status.

================== ============================================================
event              meaning
================== ============================================================
data_inc           be_port accepted the first beat of a read packet of the tag
data_dec           prp_sgl issued or dropped the last chunk of such a packet
be_data_err        be_port dropped read data of the tag (bus master enable
                   clear or function reset)
dma_data_err       a host read of the tag's write data, or a host write of its
                   read data, failed or was retired
wr_issue, wr_done  a host write of the tag's read data was issued, and its
                   response arrived
h2d_done           the tag's host-to-device data is finished, taken at the
                   output of hal_pi
pi_err             the tag's first failing protection check and its status
================== ============================================================

After a back-end error on a host-to-device command, be_port sends
``h2d_abort`` to prp_sgl, which discards the chunks not yet started, returns
their credits to its own count and then reports ``h2d_done``.

Host DMA clients
~~~~~~~~~~~~~~~~

Read clients are SQ fetch, walker, host-to-device data, admin data and the
host memory buffer. Write clients are CQ entries, MSI-X messages,
device-to-host data, admin data and the host memory buffer. The buffer's
requests are those of function 0.
A request never crosses a 512-byte host boundary and moves 1 to 512 bytes.
Read beats return to each client in its own issue order, host aligned (beat
k of a request covers host bytes ``(addr & ~63) + 64k``), with the response
of the whole request on every beat. A write client presents a request only
when it can supply every beat on consecutive cycles. Write responses carry
the client's cookie. A request of a function whose bus master enable is clear
or that is quiesced is retired without a bus transaction and answered with
``DMA_RETIRED``.

Back-end data inside the block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Packets between be_port and prp_sgl use ``hal_be_beat_t``. Byte lane i of a
beat holds the transfer byte whose offset is congruent to i modulo 64, and
``keep`` marks the valid lanes. Write-buffer credits from the back end go
straight to the host-to-device mover in prp_sgl, which takes one per packet
and keeps the count.

Admin data moves
~~~~~~~~~~~~~~~~

hal_admin asks prp_sgl to move up to 4 KiB between a buffer and a command's
data at a byte offset. The buffer is the mailbox buffer or the APST staging
buffer, addressed in 64-byte rows starting at ``buf_row``. prp_sgl reads the
command's data pointers through its walker context port, reads PRP list
entries as needed, and accesses the buffer row by row through the ``buf_rd``
and ``buf_wr`` ports of hal_admin, which routes them to the selected buffer.

Flexible Data Placement
-----------------------

Placement adds the unit ``hal_fdp`` (``rtl/fdp``) and extends ``hal_decode``,
``hal_be_port``, ``hal_admin`` and ``hal_top``. Firmware owns the placement
features, log pages, Identify fields and namespace management, and writes
their outcome into the placement region of the firmware interface. The
hardware places every write, answers I/O Management Receive with the Reclaim
Unit Handle Status data, and translates the identifiers of I/O Management
Send for the back end. The behaviour at the ports is given in the interface
specification (sections Flexible Data Placement and Firmware interface).

Placement unit
~~~~~~~~~~~~~~

The register block serves the placement region, which ``hal_admin``
forwards on ``fdp_reg_o`` in the same way as the features and power regions.
Read data returns one cycle after the access. The block holds the
configuration (enable, NRG, RGIF, MAXPIDS), the two staging registers, the 16
namespace rows and the lost-event count. A commit copies both staging
registers into one row in a single cycle, so no command sees a row half
written. A write that breaks a rule of the region changes nothing and pulses
``cfg_error_o``, and ``hal_admin`` then sets ``CFG_ERROR_FDP`` in
``FW_CFG_ERROR``. The configuration and the rows go to the decoder straight
from their flops (``cfg_o``, ``rows_o``).

The status memory holds the last RUAMW and EARUTR that the back end reported
for each of the 16 handles of the four reclaim groups, 96 bits per handle.
It is built as four banks of flops, one per reclaim group, reset to zero.
Together the banks take one write per cycle from ``be_ruh_*`` and give two
reads per cycle to the status source. A bank holds 1,536 bits, below the
size at which the RAM wrapper maps an array to a macro, and a single-port
macro could not serve the two reads and the write of one cycle.

The status source takes RUH Status jobs from dispatch (``hal_fdp_job_t``
with tag, function, transfer length and namespace copy) and forms their data
as back-end read packets. Packets are 512 bytes except the last of a
transfer, and beats leave at one per cycle while ``rd_ready_i`` is high.
Because the header is 16 bytes and a descriptor 32, beat n carries the
non-zero half of descriptors 2n and 2n + 1 in lanes 16 to 31 and 48 to 63.
Beat 0 also carries the header in lanes 0 to 15, and every other byte is
zero. Two reads of the status memory per beat therefore give each descriptor
its EARUTR and RUAMW from a single read, and an update is seen by a
descriptor whole or not at all. NRUHSD and every identifier come from the
job's copy, and descriptors beyond NRUHSD read as zero. The completion
(success, DW0 0) is presented no earlier than the cycle after the handshake
of the transfer's last beat.

The event queue takes the decoder's reports of invalid identifiers
(``pid_evt_*``), which are never back-pressured, and holds four of them for
the event source ``EVT_SRC_FDP`` of ``hal_admin``. Each leaves as
``EVT_FDP_INVALID_PID`` with its function, the PID in arg0, the NSID in
arg1 and reason 0. A report that finds the queue full adds one to
``FW_FDP_LOST_EVENTS``, which saturates.

Decoder lookup
~~~~~~~~~~~~~~

``hal_decode`` reads the configuration and the rows from ``hal_fdp`` and
needs no table of its own. For Write and Write Zeroes with placement enabled it
reads DTYPE. DTYPE 0 resolves to handle 0 of reclaim group 0 without reading
DSPEC. For DTYPE 2 the PID in DSPEC is split at RGIF into reclaim group and
handle, the two are compared with NRG and with the namespace's NPH, and the
handle selects a RUHID from the row. An invalid PID resolves as DTYPE 0 does,
and for a command that passes its checks it gives one pulse on
``fdp_evt_valid_o``. The result goes into the back-end context as ``place``
(``hal_place_t``). Every command also copies NRG, RGIF and its namespace row
into the context field ``fdp`` (``hal_fdp_copy_t``), which only I/O
Management Receive and Send read later. The checks of DTYPE, MO and NPID
take places 7 to 9 in the order of checks. The lookup is a shift, two
compares and an eight-way multiplexer, and it must fit in the decoder's
stages without lowering its rate of one entry every two cycles.

Back-end port
~~~~~~~~~~~~~

Dispatch sends the context's ``place`` with every ``BE_CMD_IO``. An I/O
Management Receive with MO 1h and a transfer is picked like a Read, in its
function's order and under its function's read limit, but it goes to
``hal_fdp`` as a job on ``fdp_job_*`` instead of to the back end. Its tag is
recorded as for a Read that is sent.

The status packets are merged into the read stream input at packet
boundaries, and the status completions into the completion input, ahead of
the drop decision, the tag record and the join events. A status transfer of
a function under reset or with bus master enable clear is therefore dropped
like back-end data. Beyond the merge, the chunker, the DMA, the join and the
completion engine treat the command as a Read.

The translation stage ``hal_fdp_xlate`` sits on the write stream. It holds
``FDP_UPDATE_ROWS`` (16) rows of tag and namespace copy in flops. A row is
loaded when dispatch sends an I/O Management Send with MO 1h and a transfer,
and freed once the back end's completion of that tag has been accepted and
the mover has reported the end of its data (``h2d_done``), in either order.
The row is
in place before the first data beat, because write data of a tag starts
only after the back end has accepted its command. With every row taken, a
further update command waits at dispatch. The tag of each beat is compared
with every row at once, and on a hit each 16-bit lane pair is replaced by
its ``hal_ruh_xlate_t`` (valid, reclaim group and RUHID, or zero for an
invalid PID). Beats of other tags pass unchanged. Since lane i holds the
transfer byte at offset i mod 64 and the identifiers are 2 bytes at even
offsets, every identifier sits whole in one lane pair. The stage keeps the
stream at one beat per cycle.

Context fields
~~~~~~~~~~~~~~

============ ================== ==== ======================================
field        type               bits use
============ ================== ==== ======================================
``be.place`` ``hal_place_t``    8    resolved placement of Write and Write
                                     Zeroes, zero for every other command
``be.fdp``   ``hal_fdp_copy_t`` 43   NRG, RGIF and namespace row at decode,
                                     read for opcodes 12h and 1Dh
============ ================== ==== ======================================

Both sit in ``hal_ctx_be_t``. The back-end context grows from 192 to 243
bits per tag, and ``hal_tag_ctx`` needs no change of its own. At that width
the RAM wrapper tiles it with 32 register-file macros of 128 x 64 bits
instead of 24.

Resets
~~~~~~

``rst_ni`` clears the configuration, the rows, the lost-event count, the
status memory, the event queue and the translation table, and
``be_ruh_ready_o`` is low in reset and for the cycles after it that the
interface specification gives under Reclaim unit handle status. A reset
of one function needs no step of its own. The quiesce already waits until
the function holds no tag, ``hal_fdp`` completes every job it holds, and the
merge drops their data while the function is quiesced. An update command is
a host-to-device command. Its data is discarded or sent poisoned as for a
Write, and the function's ``BE_CMD_ABORT_FN`` covers it.

Budgets
~~~~~~~

========================================== =============================================
path                                       requirement
========================================== =============================================
``be_ruh_*``                               one update per cycle
status memory                              one write and two reads per cycle
status data                                one beat per cycle, two descriptors per beat
decode with every write placed             one entry every two cycles
write stream through the translation stage one beat per cycle
128 KiB sequential writes, every write     at least 40 bytes per cycle
placed, 400-cycle host reads               (``perf_seq_write_placed``)
========================================== =============================================

Host Memory Buffer
------------------

The buffer adds the unit ``hal_hmb`` (``rtl/hmb``) with a fifth read client
and a fifth write client of ``hal_dma``, and extends ``hal_admin``,
``hal_features``, ``hal_power``, ``hal_ctrl`` and ``hal_top``. The behaviour
at the ports is given in the interface specification (sections Host Memory
Buffer and Firmware interface). The buffer belongs to function 0, because the
device has one flash translation layer, and every host request of the unit
carries function 0, so bus master enable and the quiesce of function 0 act on
it in the DMA as on any other client.

Buffer unit
~~~~~~~~~~~

``hal_hmb`` holds the register block of the region at ``FW_HMB_BASE``, the
sequencer of Set Features 0Dh, the descriptor table, the translation
pipeline, and the request and response queues of the access port.

The sequencer takes a Set Features 0Dh from ``hal_admin`` on ``set_*`` after
the function and save checks, makes the sequence and field checks, and
answers every request once on ``done_*``. An enable reads the list through
its DMA read client, split at 512-byte host boundaries, and checks each
16-byte entry as its beat arrives: BSIZE nonzero, BADD aligned to the memory
page size, and a running sum of BSIZE that is compared with HSIZE after the
last entry. The same pass compares every entry with the kept record, so the
returned flag is known when the last beat has been checked. The table keeps
per descriptor its page address, its size and its start offset, the running
sum before it, in flops. A failed check leaves the buffer disabled and drops
the record, and a success writes the table and the record together, raises
``EVT_HMB_ENABLED``, and answers ``done_*`` once the event has been taken.
A disable raises ``EVT_HMB_DISABLE_REQUEST`` and waits for the release bit
from firmware, then refuses new requests as disabled and answers ``done_*``
when no accepted request is left.

Translation compares the request's offset with the 32 start offsets in one
stage, each compare giving one bit of a thermometer code, and selects the
descriptor by the edge of that code in the next stage, then adds the offset
within the descriptor to its page address. Because every descriptor starts
and ends on a page boundary and a request lies in one 512-byte window, the
request lies in one descriptor, and one DMA request of at most 512 bytes
carries it without crossing a 512-byte host boundary. The host address and
the offset agree in their low 12 bits, so read beats need no rotation.

Every accepted request takes a place in the response order before its
checks end, so reads answer in read order and writes in write order whether
they were refused or issued. A refused read is answered with zero data on
the beats its range covers, and a refused write drops its data beats and
answers with its status. The window of every access outstanding on the host
is held in flops beside its queue entry and compared with a new request's
window in parallel. A match holds the request at the head of the request
stage until that access has been answered by the host. Up to 32 reads and
16 writes are outstanding, and writes are handed to the DMA only with all
their data in the unit.

``busy_o`` is high while any access or list read of the unit is in the DMA
or on the host, and ``hal_ctrl`` holds the end of a reset of function 0 on
it. ``reset_i``, the quiesce of function 0, refuses new requests as aborted,
disables the buffer without the firmware handshake and answers a Set
Features in progress with ``drop``, once its list read has left the bus.
The record survives it.

``close_i`` from ``hal_power`` closes the buffer to requests without the
admin flag when HMNARE is in effect, and ``closed_o`` tells ``hal_power``
when no such request is left in the unit or the DMA. Without HMNARE,
``closed_o`` is high and the buffer is never closed.

Admin and features
~~~~~~~~~~~~~~~~~~

``hal_admin`` checks a Set Features 0Dh for function 0 and for SV, hands it
to ``hal_hmb`` and goes on with other admin commands without waiting,
because an enable waits for the host and a disable for firmware. The answer
on ``done_*`` is posted through the same completion path as the block's
other admin completions, or, with ``drop``, frees the tag without a
completion. Get Features 0Dh takes DW0 from ``hal_features`` and moves the
4 KiB attributes data like the APST buffer, with the buffer kind
``MOVE_BUF_HMB`` whose rows ``hal_admin`` forms from ``attr_o`` of
``hal_hmb``. Firmware accesses to the region are forwarded on ``hmb_reg_o``
as for the placement region, and the unit's events enter the event FIFO as
source ``EVT_SRC_HMB``.

Power
~~~~~

Before ``hal_power`` requests a non-operational state it raises
``hmb_close_o`` and waits for ``hmb_closed_i``. It holds the closure until the
operational state that ends the stay is acknowledged. A wake never waits for
the closure, so the level wake condition of the design review is kept.
Buffer accesses hold no tags, so they never count against idleness and never
wake the device.

Budgets
~~~~~~~

========================================== =============================================
path                                       requirement
========================================== =============================================
read latency added by the block, DMA idle  at most 24 cycles (``hmb_latency_rate``)
reads and writes outstanding on the host   32 and 16
random 4 KiB reads with one 64-byte buffer at least one command per 100 cycles
read per command                           (``perf_rand_read_hmb``)
========================================== =============================================

End-to-end protection information
---------------------------------

Protection information adds the unit ``hal_pi`` (``rtl/pi``) on both data
streams between ``hal_prp_sgl`` and ``hal_be_port``, and extends
``hal_decode``, ``hal_tag_ctx``, ``hal_prp_sgl``, ``hal_be_port``,
``hal_admin`` and ``hal_top``. The behaviour at the ports is given in the
interface specification (section End-to-end protection information).

Decode and walk
~~~~~~~~~~~~~~~

The namespace row (``hal_ns_t``) gains the metadata flag and the PI type.
The decoder applies checks 17 to 19 after the existing ones and writes the
command's PI fields into the back-end context (``hal_ctx_pi_t``, with CDW14
and CDW15) and the metadata flag, the walk flag and the LBA data size into
the data context. A command whose metadata address is read from an SGL
descriptor (PSDT 10b) always goes to the walker, also when its data pointer
needs no list. The walk copy of the context holds MPTR beside the data
fields (``hal_ctx_walk_t``). The walker reads the descriptor before the data
list and passes its address with the dispatch (``hal_disp_t``).

Dispatch
~~~~~~~~

``hal_be_port`` takes the metadata address from the walker's dispatch when
it carries one and from the context otherwise. In the cycle it sends a
command to the back end or to the placement unit it writes the command's
fields (``hal_pi_cmd_t``) into the table of ``hal_pi``, indexed by tag, and
it passes the metadata address to the mover with the start of a
host-to-device command (``hal_h2d_start_t``).

Host to device
~~~~~~~~~~~~~~

The mover reads the metadata of blocks 8j to 8j + 7 as its own chunk, cut at
512-byte host boundaries, before the first data chunk that holds a byte of
block 8j. A metadata chunk takes a read slot and no write-buffer credit and
leaves the mover as one beat marked ``meta_chunk``, rotated so that lane i
holds metadata byte 64j + i. ``hal_pi`` keeps per function the context of the
one write that the mover serves for it: two metadata beats for the group in
use and the next, the running guard, the block position, the first error and
the poison state. A chunk can end block 8j - 1 and start block 8j, so the two
beats are needed, and a group is freed at the last beat of its eighth block.
The guard network takes any run of valid byte lanes in one cycle. At a
block's last beat the unit generates the PI or checks the host's, and puts
the block's metadata on the beat. ``h2d_done`` and the function's busy flag
are taken at the output of ``hal_pi``, so the abort that follows a
function's last packet, FLR done and the release of an update translation
row wait for beats still in the unit, and a metadata chunk ends its share of
the busy flag when ``hal_pi`` consumes it.

Device to host
~~~~~~~~~~~~~~

``hal_pi`` sits between the input stage of the read stream in
``hal_be_port``, which counts and drops packets as before, and the chunker.
A 4 KiB block can span packets of one tag with packets of other tags in
between, so the running guard of every tag is kept in a 1,024 x 16-bit RAM,
read as a packet starts and written as it ends, with a bypass between
back-to-back packets of one tag. A packet at a multiple of the block size
starts a fresh guard. Metadata that goes to the host is gathered in one
64-byte register into writes of up to eight blocks that also close at a
512-byte host boundary and at the packet's end. The chunker sends them
through the device-to-host write client and counts them in the tag's
outstanding writes ahead of the packet's ``data_dec``. A failed check never
removes beats that ``hal_be_port`` has counted: the rest of the packet goes
on marked ``no_write``, so the chunker still sees its end, ``hal_pi`` marks
the tag errored in ``hal_be_port`` so that its later packets are dropped at
the input, and packets already past the input are passed on as
``no_write``.

Budgets
~~~~~~~

========================================== =============================================
path                                       requirement
========================================== =============================================
cycles added to each stream by hal_pi      at most 4, one beat per cycle
sequential 128 KiB writes with PI, 400-    at least 40 bytes per cycle, on 512-byte and
cycle host reads, every check, PRACT clear 4 KiB blocks
random 4 KiB reads with PI on 64 SQs,      at least one command per 100 cycles, on
2,000-cycle back end, every check          512-byte and 4 KiB blocks
========================================== =============================================

Memories
--------

An array of more than 4,096 bits sits behind the RAM wrapper and maps to
ASAP7 macros. Smaller arrays are flops. The table lists the main memories,
and each unit document gives the full list of its unit.

================================= ============ ==================== ================
memory                            unit         size                 kind
================================= ============ ==================== ================
queue configuration               hal_qstate   272 entries per kind ``hal_ram_1r1w``
SQ prefetch                       hal_sq_fetch 256 x 512 b          ``hal_ram_1r1w``
free list and command contexts    hal_tag_ctx  1,024 entries each   ``hal_ram_1r1w``
segment memory                    hal_prp_sgl  2,048 x 128 b        ``hal_ram_1p``
device-to-host chunk buffers      hal_prp_sgl  4 x 512 bytes        flops
landing buffer                    hal_dma      1,024 x 512 b        ``hal_ram_1r1w``
dispatch links and tag record     hal_be_port  1,024 entries each   ``hal_ram_1r1w``
CQ park, retire and posting state hal_cq       1,024 entries each   ``hal_ram_1r1w``
MSI-X table                       hal_msix     272 x 96 b           ``hal_ram_1r1w``
mailbox buffer                    hal_admin    64 x 512 b           ``hal_ram_1r1w``
namespace rows and staging        hal_fdp      17 x 36 b            flops
reclaim unit handle status        hal_fdp      4 banks of 16 x 96 b flops
placement event queue             hal_fdp      4 x 24 b             flops
update translation table          hal_be_port  16 x 53 b            flops
command fields, two copies        hal_pi       1,024 entries each   ``hal_ram_1r1w``
running guard of read data        hal_pi       1,024 x 16 b         ``hal_ram_1r1w``
================================= ============ ==================== ================
