Host memory buffer unit
=======================

``hal_hmb`` holds the Host Memory Buffer of function 0: its firmware
registers, the handling of Set Features 0Dh, the descriptor table, the
translation of back-end accesses and the queues that order their answers.
Its host traffic goes through read client 4 and write client 4 of
``hal_dma`` as requests of function 0. The modules are in ``rtl/hmb`` and
the shared types in ``hal_hmb_pkg``.

=============== ============================================================
module          contents
=============== ============================================================
hal_hmb_regs    buffer region registers, the HMMAXD rejection, the release
                pulse
hal_hmb_set     enable, disable and reset sequence, list read and entry
                checks, returned compare, kept record, events and answers
hal_hmb_table   staging and active descriptor tables of 32 entries in flops
hal_hmb_xlate   request checks and translation pipeline
hal_hmb_issue   window tags, outstanding limits, write data buffer, DMA
                requests, closure
hal_hmb_return  read return and write response queues in request order
=============== ============================================================

``hmb_req_ready_o``, ``hmb_wdata_ready_o`` and ``set_ready_o`` are low while
``rst_ni`` is low and in the two cycles after it rises.

Registers
---------

An access is decoded in the cycle that ``reg_i.valid`` is high, and read
data and ``cfg_error_o`` follow in the next cycle, as in the placement
region. A write of ``FW_HMB_RELEASE`` with bit 0 set gives a one-cycle
release pulse one cycle later. The pulse is used only while a disable waits
for it. ``FW_HMB_HSIZE`` and the list registers show ``attr_o``, so they read
zero while the buffer is disabled. ``FW_HMB_STATE`` bit 6 is high while a
closure is in effect.

Set sequence
------------

A set is accepted when no answer is waiting on ``done_*``. A set that
arrives while an enable or disable runs is answered at once with Command
Sequence Error, and so is an enable while the buffer is enabled. A disable
while the buffer is disabled is answered with success at once. A set that
arrives while ``reset_i`` is high is answered with drop set.

An enable runs through these states:

=========== ===============================================================
state       work
=========== ===============================================================
check       check 5 on the registered set, with HSIZE shifted by CC.MPS
            into 4 KiB granules; waits until no buffer read is on the host
            and no request translated with an earlier table is in flight
list        the list is read in one or two requests split at a 512-byte
            host boundary; entries are taken one per cycle from the DMA
            beats, checked, compared with the record and written to the
            staging table
decide      the first failure of checks 6 to 8 sets the status; on success
            the staging table is copied to the active table in one cycle,
            the record is replaced, the buffer is enabled and the event is
            raised
event       waits until the event is accepted
finish      the answer is given on ``done_*``
=========== ===============================================================

An entry's BSIZE is shifted into granules in the entry stage, so the table
adds it to the running sum without a shifter in front. The second list request
starts at the next 512-byte boundary, whose address is formed in the check
state. The list read takes the read client from the first request to the last
entry, and buffer reads are not issued meanwhile. A failure in the decide
state drops the record. An entry's BADD must have its bits below the memory
page size clear and its BSIZE must be nonzero. The running sum is kept in
granules in 42 bits, so 32 entries of the largest BSIZE at 64 KiB pages cannot
overflow it.

A disable raises ``EVT_HMB_DISABLE_REQUEST`` and then waits for the release
pulse. Requests accepted from the cycle after the release write reaches the
unit are marked at stage 1 and refused as disabled, and those accepted
earlier are served. The sequence then waits until none of the earlier ones
can still reach the host and no buffer access is on the host, clears the
enable and answers with success.

A rising ``reset_i`` clears the enable and the release at once. The set in
progress finishes the list requests it has started, consumes their beats,
changes neither the table nor the record, and is answered with drop set. An
event that is already raised is kept until firmware takes it.

Translation
-----------

The table keeps, for every entry, the start offset and a bias in 4 KiB
granules, where the bias is BADD minus the start offset. The host page of an
offset is then the bias of its descriptor plus the offset's granule, so the
translation needs one add after the select. The add is split at the 28-bit
width of the granule. The low half and its carry are registered, and the
next stage adds the carry to the upper 24 bits of the bias. The pipeline
takes one request per cycle.

===== ======================================================================
stage work
===== ======================================================================
1     the request as accepted, with ``reset_i``, the enable, the release
      and the table epoch of that cycle
2     the granule compared with the 32 start offsets in parallel, masked by
      the entry count; the window, length and HSIZE checks
3     the descriptor is the last entry whose start is at or below the
      offset, and its bias is selected by an and-or of the one-hot result
4     low 28 bits of the host page = bias + granule, with the carry out
5     upper 24 bits of the host page = bias + carry
6     issue stage, with the window hits of the request
===== ======================================================================

A request is out of range when its length is 0 or above 512, when it crosses
a 512-byte window, or when its granule is at or beyond HSIZE. HSIZE is a
whole number of pages, so a window that starts inside the buffer ends inside
it. Every region is page aligned, so host address bits 11:0 equal the offset
bits and DMA beats need no rotation.

The epoch is a bit that toggles on every enable. A request whose epoch
differs from the current one at the issue stage is refused as disabled, and
an enable waits in its check state until no request that passed the enable
check of an earlier epoch is in flight. So a request is never translated
with a table other than the one it was checked against.

Issue
-----

The issue stage applies the status order of the specification: aborted when
``reset_i`` was high at acceptance or is high at issue, disabled, out of
range, then restricted. A refused request goes to its answer queue at once. A
served read needs no window hit, fewer than 32 reads on the host, room in the
two-entry DMA read request queue and room in the read queue. The request
queues keep the DMA's ready out of the issue decision. A served write also
needs a free write slot (16, the slot is the DMA cookie), room in the
two-entry DMA write request queue and all of its data beats in the write data
buffer.

Window tags are 48 registers, one per read position (a ring in issue order,
because the DMA returns a client's reads in order) and one per write slot.
When a request enters the issue stage its window is compared with every tag
on the host and with the access issued in the same cycle. The hit bits clear
as their accesses are answered by the host, and the request waits until none
is left. A read tag is freed when the DMA's last beat of the read is taken,
a write tag when its DMA response arrives.

Write data
~~~~~~~~~~

Write beats are buffered in a ``hal_fifo`` of 16 beats, and the unit counts
the writes whose last beat is buffered. A write is issued to the DMA only
when it is complete, because the DMA holds its write path for the beats of
an accepted request. The beats then follow at one per cycle. A refused write
starts dropping its beats at one per cycle as they arrive, without waiting
for its last beat, because a write of an out-of-range length can carry 17
beats, one more than the buffer holds. The DMA forms the strobes from
the address and length, so ``keep`` is not stored. The beats of a write are
delimited by ``last``.

Answers
-------

Read entries wait in a queue of 32 in request order. A served read takes its
beats from the DMA, and each beat's status is success for ``DMA_OK``, host
error for ``DMA_ERROR``, and host error for ``DMA_RETIRED`` unless
``reset_i`` is high, when it is aborted. A refused read gives its beats with
zero data and its status. Keep marks the requested bytes, and a read of
length 0 gives one beat with no byte kept.

Write entries wait in a queue of 16. A served write is answered when its
slot has its DMA response, and responses may arrive in any order. The slot
is freed when the answer leaves.

Closure and busy
----------------

``close_i`` is registered. A closure is in effect while that register and
HMNARE of the enabled buffer are both set, and non-admin requests reaching
the issue stage are then refused as restricted. A count of non-admin
accesses on the host rises at issue and falls when the host answers.
``closed_o`` is high when HMNARE is not in effect, or when a closure is in
effect and the count is zero.

``busy_o`` is high while a list read runs or any buffer access is on the
host, from its issue until the host answers it.

Verification
------------

The unit testbench ``tb_hal_hmb`` has a model of the buffer written from the
specification, a DMA responder with a host memory and a back-end driver. The
responder returns reads in order after a random latency, takes write beats,
and answers writes in random order, landing their data only then, so a write
that lands late is seen by a read that is issued too early. It fails any
buffer access that leaves the regions of the enabled descriptors. The model
predicts each status at the request's acceptance and the bytes of every read
from the writes accepted before it and the host memory behind the descriptors.
Tests run in both simulators.

====================== ===========================================================
test                   content
====================== ===========================================================
hmb_unit_enable_1      enable with 1, 8 and 32 descriptors, random traffic, disable
hmb_unit_enable_8      with release, requests while disabled
hmb_unit_enable_32
hmb_unit_refusals      checks 3 to 8 each, the record dropped by 6 to 8, a list
                       across a 512-byte boundary ending below HMMINDS, a set
                       during an enable and during a disable, the HMMAXD rejection
hmb_unit_returned      MR with the same list, one descriptor changed, another list
                       address, size and page size, MR clear
hmb_unit_statuses      out of range by length, window and HSIZE, host error by AXI
                       error and bus master enable, disabled
hmb_unit_window_order  reads and writes to few windows under long random latencies,
                       a disable with accesses on the host and requests arriving
hmb_unit_reset         reset of function 0 with traffic on the host and a return
                       with MR afterwards, a reset during a list read and during
                       a disable, a set during a reset
hmb_unit_closure       HMNARE closure with accesses on the host and admin requests
hmb_unit_limits        32 reads and 16 writes on the host
hmb_unit_latency       added read latency and the rate of 512-byte reads and writes
hmb_unit_first_cycle   requests from the first cycles after reset
hmb_unit_reset_pulse   a reset pulse inside a list read while events are held back
hmb_unit_reset_values  register values after reset, and HMNARE while HMNAR is clear
====================== ===========================================================

The latency test measures the cycles from a read's acceptance to its first
beat, less the responder's latency, with every ready high. In
``hmb_unit_latency`` the unit added 8 cycles to a 64-byte read, against the
specification's 24 for the block, and 64 reads of 512 bytes took 540 cycles
for their 512 beats and 64 such writes 601 cycles in the simulator and 615
in Verilator, each run started from an idle unit and ended when the last
answer was taken. The DMA of the block
adds its own cycles, which only the top-level tests see.

Synthesis of ``hal_hmb`` alone at the slow corner (``make synth-units
SYNTH_UNITS=hal_hmb=hmb``) meets the 2,778 ps clock with a worst slack of 37.8
ps, on the 42-bit running sum of the table, in 59,235 cells. The unit is not
yet in the ``SYNTH_UNITS`` list of ``make synth-units``.

Over the unit tests, ``dv/coverage/run.py --only hmb`` counts 514 of 518
lines (99.2%) and 224 of 236 branches (94.9%) of ``rtl/hmb`` reached. The
report fails its own check because the unit testbench has no cover groups.

The proof ``hmb_xlate`` (see the formal proofs) shows with four descriptors
that every translated address lies inside the descriptor that holds the
offset.
