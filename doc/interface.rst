Halimede-NVMe interface specification
=====================================

Halimede-NVMe is an NVMe controller block for a PCIe 5.0 x4 SSD. It presents
16 NVMe controllers, one per PCIe function (function 0 is the physical
function, 1 to 15 are virtual functions), that share 256 I/O submission
queues, 256 I/O completion queues, 272 MSI-X vectors and 1,024 command slots.
It executes the I/O commands Read, Write, Flush, Write Zeroes and Dataset
Management, the queue management admin commands, and Get and Set Features for
the hardware-owned features. Every other admin command goes to firmware
through a mailbox. Register offsets, queue entry formats and status values
follow the NVM Express Base Specification. Types, widths, offsets and codes
named here are defined in ``hal_pkg``.

Clock and reset
---------------

Every port is synchronous to ``clk_i`` (360 MHz). ``rst_ni`` is an
asynchronous active-low reset whose release is synchronized inside the block.
While the block is in reset, and for three cycles after ``rst_ni`` rises, every
ready and valid output is low and no port accepts a transfer. The block holds
every ready low at the first three rising edges of ``clk_i`` after ``rst_ni``
rises and can take its first transfer at the fourth. After reset all
functions are disabled, all queues are deleted, every MSI-X vector is masked,
the firmware configuration has its reset values, and the free list fills
itself in 1,024 cycles (``FW_TAGS_READY`` reads 1 when done). A command
fetched before then waits for its tag. A BAR or firmware access presented in
the first cycle after that window is accepted normally, with the latency of
every later access.

Every port except ``rst_ni`` is sampled and driven on the rising edge of
``clk_i``. The delays below count from that edge at the block's registers,
which the block's clock tree brings to one arrival. The logic outside must
be clocked from a tree balanced with the block's. The synthesis and layout
constraints assume both. ``rst_ni`` is
asynchronous. It reaches only the two registers of the reset synchronizer,
and its deassertion has no timing requirement at the pin.

======= ====================================================== ===================
ports   requirement                                            value
======= ====================================================== ===================
inputs  latest arrival after the edge                          833.4 ps (30% of
                                                               the period)
inputs  earliest change after the edge (hold)                  0 ps
outputs time left to the logic outside before the next edge    833.4 ps (30%)
outputs earliest change after the edge, which the logic        0 ps
        outside must hold against
======= ====================================================== ===================

The block forgets every host transaction, back-end command, read packet and
power request that is outstanding when ``rst_ni`` falls, and after reset it
reuses the same AXI IDs and tags. The host bridge, the back end and the power
manager must therefore be reset with the block, or must drop everything
outstanding with it. ``pm_req_o`` falls in reset without an acknowledge, and
the block leaves reset in PS0.

Ports
-----

BAR slave
~~~~~~~~~

AXI4-Lite, 32-bit data, 18-bit address. Address bits 17:14 select the
function and bits 13:0 the offset in that function's 16 KiB BAR0 window.
Accesses must be 32-bit aligned. Write and read address and data may arrive
in any order. The slave accepts one register or doorbell write every two
cycles sustained, and one MSI-X table or PBA write every four cycles, because
each of those waits for the response of the previous one. BRESP and RRESP are
always OKAY.

================== === ============================================
signal             dir description
================== === ============================================
s_bar_aw*          in  valid, ready (out), addr[17:0], prot[2:0]
s_bar_w*           in  valid, ready (out), data[31:0], strb[3:0]
s_bar_b*           out valid, ready (in), resp[1:0]
s_bar_ar*          in  valid, ready (out), addr[17:0], prot[2:0]
s_bar_r*           out valid, ready (in), data[31:0], resp[1:0]
================== === ============================================

Firmware slave
~~~~~~~~~~~~~~

AXI4-Lite, 32-bit data, 16-bit address. Accesses must be 32-bit aligned,
address and data may arrive in any order, and BRESP and RRESP are always OKAY.
The slave serves one access at a time. It answers an access three to seven
cycles after the access is presented, by region as below, so back-to-back
writes to mapped addresses go one every 5 to 8 cycles. An access to the
mailbox buffer can take longer while a move holds it. A write of
``FW_MBX_CPL_STATUS`` within the 1,024 cycles after reset waits until the
mailbox has cleared its tags. One that names a tag held by the mailbox takes a
cycle longer for each cycle of its tag lookup and release in which a command
enters the mailbox. It is answered only once its completion has been passed on
toward the CQ post, so it also waits while earlier admin completions wait for
their CQ posts. Otherwise one address takes the same number of cycles on every
access, the first after reset included.

================================================================ ======
region                                                           cycles
================================================================ ======
unmapped addresses                                               3
features, power, placement, buffer, mailbox, move and event      4
registers, except writes of ``FW_MBX_CPL_STATUS``
other registers (0000h to 07FFh), mailbox buffer reads           5
mailbox buffer writes                                            6
write of ``FW_MBX_CPL_STATUS`` naming a tag held by the mailbox  7
write of ``FW_MBX_CPL_STATUS`` naming another tag                5
================================================================ ======

The register map is given under `Firmware interface`_. ``fw_irq_o`` is a level
interrupt, high while the mailbox command FIFO is non-empty and its enable is
set, or the event FIFO is non-empty and its enable is set.

Host master
~~~~~~~~~~~

AXI4, 512-bit data, 64-bit address, 7-bit IDs, 4-bit AxUSER.

================ ==========================================================
field            value
================ ==========================================================
AxADDR           64-byte aligned
AxSIZE           6 (64 bytes)
AxBURST          INCR
AxLEN            beats minus one, at most 7 (512 bytes)
AxCACHE, AxPROT  0011b, 000b
AxUSER           the function that owns the request
ARID             read slot 0 to 127
AWID             write slot 0 to 63
WSTRB            the bytes of the request, so first and last beats may be
                 partial
================ ==========================================================

No burst crosses a 512-byte address boundary, so none crosses 4 KiB. Up to 128
reads and 64 writes are outstanding. Read data may return in any order across
IDs and interleaved. RRESP or BRESP of SLVERR or DECERR is an error of that
request only (see `Errors`_). CQ entries and MSI-X messages have priority
over bulk data writes, but while a bulk write waits at most two of them are
accepted before the next bulk write. A request of a function whose bus master enable is
clear, or that is being reset, when it reaches the request stage of the DMA is
retired there and never issued on the bus. The request stage reads
``pcie_bme_i`` in the cycle it accepts a request. Requests accepted before the
enable falls wait in the address queues, which hold two reads and two writes,
so at most two reads and two writes of the function are raised on the address
channels after the cycle in which ``pcie_bme_i`` falls, each in order behind
the requests ahead of it.

PCIe function state and FLR
~~~~~~~~~~~~~~~~~~~~~~~~~~~

================== === ======================================================
signal             dir description
================== === ======================================================
pcie_bme_i[15:0]   in  bus master enable per function
pcie_msix_en_i     in  MSI-X enable per function
pcie_msix_fmask_i  in  MSI-X function mask per function
flr_i[15:0]        in  function-level reset request, held until done
flr_done_o[15:0]   out high from the end of the FLR until flr_i falls
================== === ======================================================

Back-end ports
~~~~~~~~~~~~~~

================== === ======================================================
signal             dir description
================== === ======================================================
be_cmd_*           out valid, ready (in), ``hal_be_cmd_t``
be_cpl_*           in  valid, ready (out), ``hal_be_cpl_t``
be_wr_t*           out AXI4-Stream: valid, ready (in), data[511:0],
                       keep[63:0], id[9:0] (tag), user (``hal_be_wr_user_t``:
                       meta_valid, meta[63:0], poison, offset[16:0]), last
be_rd_t*           in  AXI4-Stream: valid, ready (out), data[511:0],
                       keep[63:0], id[9:0] (tag), user (``hal_be_rd_user_t``:
                       meta_valid, meta[63:0], offset[16:0]), last
be_credit_valid_i  in  credits returned this cycle
be_credit_count_i  in  number of credits returned, 1 to 255
be_ruh_*           in  valid, ready (out), ``hal_ruh_update_t``: reclaim
                       group, RUHID, RUAMW[63:0], EARUTR[31:0]
hmb_req_*          in  valid, ready (out), ``hal_hmb_req_t``: write, admin,
                       offset[39:0], length[9:0] (bytes), id[7:0]
hmb_wdata_*        in  valid, ready (out), ``hal_hmb_wbeat_t``: data[511:0],
                       keep[63:0], last
hmb_rdata_*        out valid, ready (in), ``hal_hmb_rbeat_t``: id, data,
                       keep, status, last
hmb_wrsp_*         out valid, ready (in), ``hal_hmb_wrsp_t``: id, status
================== === ======================================================

Power manager and thermal sensor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================== === ======================================================
signal             dir description
================== === ======================================================
pm_req_o           out request of a device power state, held until pm_ack_i
pm_ps_o[4:0]       out requested power state, stable while pm_req_o is high
pm_ack_i           in  one-cycle acknowledge; the state takes effect
temp_valid_i       in  one-cycle strobe of a temperature sample
temp_kelvin_i      in  composite temperature in kelvin
================== === ======================================================

Functions and resources
-----------------------

Firmware grants function f a contiguous range of pool SQs (``sq_base``,
``sq_count``), of pool CQs and of MSI-X vectors. Host queue ID q (1 to
``sq_count``) of function f is pool SQ ``sq_base + q - 1``, and likewise for
CQs. Queue ID 0 is the function's admin queue. Function f's vector v is
global vector ``vec_base + v``, and the function's MSI-X table shows vectors
0 to ``vec_count - 1``. Grants can change only while the function is
disabled. Set Features Number of Queues returns the smaller of the request
and the grant.

A function is running when CSTS.RDY is set, CSTS.CFS is clear, CC.SHN is 0,
no reset of it is in progress and its bus master enable is set. Only running
functions fetch commands.

Command slots (tags) are shared by all functions under per-function quotas.
A function may take a slot while its held count is below its maximum and the
slot is free and not needed for the unused minimums of the other functions.
A function below its own minimum is still limited to slots that are free.

BAR0 window
-----------

Controller registers
~~~~~~~~~~~~~~~~~~~~

======= ======= ========================================== ===================
offset  name    fields                                     reset
======= ======= ========================================== ===================
00h     CAP     MQES 4095, CQR 1, AMS 01b (weighted round  0040_0020_1403_0FFFh
                robin with urgent class), TO 20 (10 s),
                DSTRD 0, NSSRS 0, CSS 01h (NVM command
                set), BPS 0, MPSMIN 0, MPSMAX 4, read only
08h     VS      2.0 (0002_0000h), read only                0002_0000h
0Ch     INTMS   not used with MSI-X: reads 0, writes       0
                ignored
10h     INTMC   as INTMS                                   0
14h     CC      EN[0], CSS[6:4], MPS[10:7], AMS[13:11],    0
                SHN[15:14], IOSQES[19:16], IOCQES[23:20]
1Ch     CSTS    RDY[0], CFS[1], SHST[3:2], NSSRO 0, PP 0   0
20h     NSSR    not supported: reads 0, writes ignored     0
24h     AQA     ASQS[11:0], ACQS[27:16], zero-based        0
28h     ASQ     admin SQ base, bits 11:0 read 0            0
30h     ACQ     admin CQ base, bits 11:0 read 0            0
======= ======= ========================================== ===================

CAP, ASQ and ACQ are 64-bit registers read and written as two dwords. CSS,
MPS, AMS, AQA, ASQ and ACQ can be written only while CC.EN and CSTS.RDY are
both 0; other writes to them are ignored. IOSQES and IOCQES are stored and
not checked. Reads of offsets that are not listed return 0.

Doorbells, MSI-X table and PBA
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=============== ==============================================================
offset          content
=============== ==============================================================
1000h + 8q      SQ q tail doorbell, value in bits 15:0
1004h + 8q      CQ q head doorbell, value in bits 15:0
2000h + 16v     MSI-X table entry v: message address low, high, data, vector
                control (bit 0 mask), for v below the function's vector count
3800h + 4k      PBA dword k: bit j is the pending bit of vector 32k + j
=============== ==============================================================

Doorbells read as 0. Table entries and PBA bits beyond the function's vector
count read as 0 and ignore writes. The PBA is read only. Every mask bit is 1
after reset and after an FLR of its function.

Doorbell checks
~~~~~~~~~~~~~~~

A doorbell write is checked in the order below. A write that fails a check is
dropped and raises a firmware event ``EVT_BAD_DOORBELL`` whose reason is one
of ``hal_db_reason_e``, with arg0 the doorbell dword index ((offset - 1000h)
/ 4) and arg1 the written value. E is the queue's size in entries (QSIZE + 1).

================================================ ==========================
condition                                        reason
================================================ ==========================
q above the granted count, or queue not created  DB_NO_QUEUE
SQ tail value >= E                               DB_TAIL_RANGE
SQ tail outside the free region: (new - head)    DB_TAIL_LAPS
mod E < (old tail - head) mod E
CQ head value >= E                               DB_HEAD_RANGE
CQ head beyond the tail: (new - old head) mod    DB_HEAD_BEYOND_TAIL
E > (tail - old head) mod E
================================================ ==========================

For the SQ check, head is the SQ head as it stands in the cycle of the check,
including the advance of a fetch that lands in that cycle. A tail equal to the
old tail is accepted and changes nothing. For the CQ check, tail is the tail
after every entry whose write has been issued. Doorbells of a function that is
not enabled or that is being reset are dropped without an event.

Controller state
----------------

Enable
~~~~~~

When CC.EN goes from 0 to 1 the controller checks CC.MPS (at most MPSMAX),
CC.AMS (000b or 001b), CC.CSS (000b) and AQA (ASQS and ACQS nonzero). If a
check fails it sets CSTS.CFS and stays not ready. Otherwise it creates the
admin SQ and CQ from AQA, ASQ and ACQ (the admin CQ uses vector 0 with
interrupts enabled), raises ``EVT_CTRL_ENABLE``, and sets CSTS.RDY in the next
cycle. A doorbell written in the cycle after RDY rises is accepted.

Controller reset and FLR
~~~~~~~~~~~~~~~~~~~~~~~~

A controller reset (CC.EN cleared) or an FLR of function f runs a quiesce
sequence while every other function keeps running:

#. f stops fetching and its doorbells are dropped.
#. ``EVT_CTRL_RESET`` or ``EVT_FLR`` is raised to firmware. From this event
   on, data moves for f's mailbox commands are refused, and firmware must
   complete each of f's mailbox commands, including Asynchronous Event
   Requests.
#. Prefetched entries of f are dropped, f's write data that has not started is
   discarded, its read data from the back end is dropped, and one
   ``BE_CMD_ABORT_FN`` command is sent to the back end after f's last started
   write packet.
#. The sequence waits until f's outstanding host transactions and fetches are
   done and every tag of f has come back from the back end or firmware. Those
   commands complete without a CQ entry.
#. f's queues, park lists, coalescing state and current feature values are
   cleared (features reload from saved or default values).
#. For a controller reset CSTS.RDY falls. For an FLR every register of f
   returns to its reset value, every MSI-X mask bit of f is set, and
   ``flr_done_o[f]`` rises and stays high until ``flr_i[f]`` falls.

Every host write of f that is outstanding when the reset begins, MSI-X
messages included, is answered before the reset ends. An MSI-X message of f
that the block has formed but not yet issued on the bus when the reset begins
is either issued and answered before the reset ends or dropped, and its
pending bit is clear afterwards. When the host write channel stalls, the end
of the reset (CSTS.RDY falling, or ``flr_done_o[f]`` rising) waits for it.
No write of f that was requested before the reset, and in particular no
message to an address that f's MSI-X table held before the reset, is issued
after that point.

During an FLR, BAR accesses to f complete without effect and read as zero.
CC.EN written to 1 during a controller reset takes effect when the reset
finishes. The first BAR access after RDY falls or after ``flr_done_o``
rises is handled as for a disabled function.

The sequence must not slow the other functions by more than a flood of 64
queues may. While it runs, the average QD1 4 KiB read latency of every other
running function is at most 25% above its average with the same traffic
before the reset began, from a submission in which f had 64 commands in
flight. The bound assumes a read data limit (``FW_FN_RD_LIMIT``) for f, as
the flood bound does, and holds however long the back end takes to return
f's tags.

Shutdown
~~~~~~~~

A write of CC.SHN = 01b (normal) or 10b (abrupt) while RDY is set changes SHST
to 01b and stops fetching for the function. A normal shutdown waits until
every command of the function has completed, except Asynchronous Event
Requests held by firmware. Then ``EVT_SHUTDOWN`` (arg0 = SHN) is raised, and
when firmware writes the function's ``FW_FN_SHN_ACK`` register SHST becomes
10b. An abrupt shutdown raises the event at once. The function fetches again
only after CC.EN has been cleared and set.

Command processing
------------------

Fetch and arbitration
~~~~~~~~~~~~~~~~~~~~~

An SQ is eligible when its fetch pointer differs from its tail and its
function is running, has slot headroom and is not throttled. The function
level is a weighted round robin in which function f is given ``FW_FN_WEIGHT``
commands per round (0 counts as 1). Inside a function, CC.AMS selects the
arbitration. In round robin every SQ of the function, the admin SQ included,
takes turns. In weighted round robin with urgent class the admin SQ has strict
priority, then urgent SQs in round robin, then the high, medium and low
classes with HPW+1, MPW+1 and LPW+1 commands per round, round robin within a
class. One pick fetches at most the burst of 2^AB entries (AB=7 counts as 8),
the round credit left, the entries available, 8, and the slot headroom. When
a credit or the headroom cuts a pick short, the SQ keeps its turn and the
rest of its burst. With every queue backlogged, per-round fetch counts equal
the weights exactly. A pick is never split across functions. Several fetches
of one SQ can be in flight, and the SQ head reported in CQ entries advances
only over entries whose fetch has landed.

Fetched entries are passed on for checking one pick at a time, round robin
over functions. Once the entries of a pick have been read from the host and
the older fetched picks of the same function have been passed on, at most
one pick of every other function (at most 8 entries each, so 120 with 16
functions) and 2 entries read earlier go ahead of them. The prefetch holds 32
picks. While another function has an eligible SQ, a function that holds 16
or more of them is not picked, but it keeps its round credit.

Checks and routing
~~~~~~~~~~~~~~~~~~

Every fetched command takes a tag and gets exactly one completion. The checks
below run in the order given and the first failure decides the status. A
failed command never touches host memory.

=== ====================================================== =========================
#   check                                                  status
=== ====================================================== =========================
1   FUSE is not 0                                          Invalid Field in Command
2   admin command with PSDT not 0                          Invalid Field in Command
3   I/O opcode other than 00h, 01h, 02h, 08h, 09h, 12h,    Invalid Command Opcode
    1Dh
4   NSID 0, above 16, namespace not valid or not attached  Invalid Namespace or
    (Flush with NSID FFFFFFFFh is accepted)                Format
5   Read, Write, Write Zeroes: SLBA + NLB + 1 above NSZE   LBA Out of Range
    or beyond 2^64
6   transfer length above 128 KiB (MDTS = 5)               Invalid Field in Command
7   Write or Write Zeroes with DTYPE other than 0 and 2,   Invalid Field in Command
    or DTYPE 2 while placement is disabled; I/O
    Management Receive or Send with MO other than 0h
    and 1h
8   I/O Management Receive or Send with MO 1h while        FDP Disabled
    placement is disabled
9   I/O Management Send with MO 1h and NPID + 1 above      Invalid Field in Command
    ``FW_FDP_MAXPIDS``
10  PSDT 11b                                               Invalid Field in Command
11  SGL: first descriptor a data block shorter than the    Data SGL Length Invalid
    transfer
12  SGL: first descriptor type other than data block,      SGL Descriptor Type
    segment or last segment, or subtype not 0              Invalid
13  PRP1 not dword aligned                                 Invalid PRP Offset
14  PRP1 and PRP2 cover the data, PRP2 not page aligned    Invalid PRP Offset
15  PRP list needed, PRP2 not 8-byte aligned               Invalid PRP Offset
16  I/O Management Send with MO 1h and an SGL: SGL1 not a  Invalid Field in Command
    data block, or its address odd
17  metadata moves, PSDT 00b or 01b, MPTR not dword        Invalid Field in Command
    aligned
18  metadata moves, PSDT 10b, MPTR not 16-byte aligned     Invalid Field in Command
19  Read, Write, Write Zeroes on PI type 1 with the        Invalid Protection
    reference tag check enabled and ILBRT not equal to     Information
    SLBA bits 31:0
=== ====================================================== =========================

The transfer length is (NLB + 1) times the namespace's LBA data size for Read
and Write, (NR + 1) times 16 bytes for Dataset Management, (NUMD + 1) times 4
bytes for I/O Management Receive with MO 1h, (NPID + 1) times 2 bytes for I/O
Management Send with MO 1h, and zero for Flush, Write Zeroes and the other
operations. I/O Management Receive and Send with MO 0h pass with no transfer
and complete with success from the decoder. The page size is 4 KiB << CC.MPS. The first segment
is PRP1 up to the end of its page. A PRP list starts at PRP2 and may begin
at a nonzero offset in its page. The last entry of a full list page points to
the next list page. Every list entry, the pointer to the next list page
included, must be page aligned. Only PRP2 itself, when it points to a list,
needs no more than 8-byte alignment. During the list walk, a misaligned entry
gives Invalid PRP Offset, no list is read at a misaligned pointer, and a list
read error gives Data Transfer Error. An SGL walk follows segment and
last-segment descriptors. SGL data blocks may start at any byte address. The
walk ends at the data block that reaches the transfer length. Later
descriptors are not checked, and no later segment is read. Data blocks of
zero length do not count towards the limit of 32 data blocks. A 33rd data
block of nonzero length, or a 65th descriptor, gives Invalid Number of SGL
Descriptors, a bit bucket, an unknown descriptor or any descriptor with a
subtype other than 0 gives SGL Descriptor Type Invalid, and a data-block
total shorter than the transfer gives Data SGL Length Invalid.
Walk errors complete the command before it reaches the back end.

Commands that pass go to the back end in the order they become ready, served
round robin over functions. I/O Management Receive with MO 1h is served
inside the block instead (see `Flexible Data Placement`_), in the same
order and under the same read data limit as a Read. A function's read data outstanding at the back
end is limited to ``FW_FN_RD_LIMIT`` units of 512 bytes (0 = no limit).

Completion
~~~~~~~~~~

A command completes when the back end has completed it, none of its data is
left inside the block, every host write of its data has been acknowledged, and
all its host-to-device data has been sent or discarded. The CQ entry holds DW0
(the back end's DW0 for I/O, 0 for an I/O command that the decoder or the
walker completes, and the feature value, firmware's DW0 or 0 for admin), the
SQ head (the landed head of its SQ when the entry is posted), SQ ID, CID,
phase and status. The status is Data Transfer Error when any of the command's
host data or metadata transfers failed, otherwise the status of a failed
protection check (see `End-to-end protection information`_), otherwise the
back end's status unchanged. The controller sets DNR in every error status it
generates, except Data Transfer Error.

Entries of one CQ are written in the order their commands complete, never into
a full CQ (tail + 1 equal to head modulo E). A command that reaches the back
end completes in the cycle in which the last of the conditions above is met.
An I/O command that the decoder completes (a decode failure, or I/O Management
Receive or Send with MO 0h) or that fails its data pointer walk completes in
the cycle in which the decoder or the walker first offers its completion for
posting. I/O commands that complete in the same cycle are posted in this
order: decoder completion, walk failure, and then by the event that completed
them (back-end completion, end of read data, write response, end of
host-to-device data). An admin command, also one that fails check 1 or 2,
completes in the cycle in which the block gives its completion. A Host Memory
Buffer Set Features that passes its checks completes when the buffer unit
answers it, and a command that firmware completes does so once the mailbox has
looked up and released its tag, at the earliest in the sixth cycle after the
firmware port has taken both the address and the data of the write of
``FW_MBX_CPL_STATUS``. Admin commands that complete in the same cycle are
posted in this order: firmware's, the buffer unit's, the others. The order
holds however long the post of the CQ is stalled. A completion for a full CQ
waits in that CQ's park list and does not hold up any other CQ, and a
completion for a CQ that already has parked entries joins the list behind
them. Draining is a level condition: whenever a CQ's park list is non-empty,
its head shows room and its function's bus master enable is set, the oldest
parked entry is posted, whatever order the head doorbell, the park and any
earlier drain took place in. SQs may share a CQ.
The tag is freed when the write of the entry is acknowledged.

Ordering rules
~~~~~~~~~~~~~~

#. A command's data writes are acknowledged before its CQ entry is written.
#. A CQ entry is acknowledged before the MSI-X message that announces it is
   sent.
#. CQ entries of one CQ are posted in completion order with the correct
   phase, and never into a full CQ.
#. The SQ head reported to the host never passes an entry whose fetch data
   has not landed.
#. Host-to-device data of a tag reaches the back end in offset order, and only
   after the back end has accepted its command.

Admin commands
--------------

======== ===================== ==================================================
opcode   command               handling
======== ===================== ==================================================
00h      Delete I/O SQ         hardware
01h      Create I/O SQ         hardware
04h      Delete I/O CQ         hardware
05h      Create I/O CQ         hardware
09h, 0Ah Set, Get Features     hardware for FIDs 01h, 02h, 06h, 07h, 08h, 09h,
                               0Ch and 10h, firmware for the others
0Ch      Asynchronous Event    firmware, held until firmware completes it
other    any                   firmware mailbox
======== ===================== ==================================================

Queue creation and deletion
~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================== ========================================== ==========================
command             failing check, in order                    status
=================== ========================================== ==========================
Create I/O CQ       QID 0, above the CQ grant, or existing     Invalid Queue Identifier
                    QSIZE 0 or above 4095                      Invalid Queue Size
                    PC 0                                       Invalid Field in Command
                    IV not below the vector grant              Invalid Interrupt Vector
                    PRP1 not page aligned                      Invalid PRP Offset
Create I/O SQ       QID 0, above the SQ grant, or existing     Invalid Queue Identifier
                    QSIZE 0 or above 4095                      Invalid Queue Size
                    PC 0                                       Invalid Field in Command
                    CQID 0 or not an existing CQ               Completion Queue Invalid
                    PRP1 not page aligned                      Invalid PRP Offset
Delete I/O SQ       QID 0 or not existing                      Invalid Queue Identifier
Delete I/O CQ       QID 0 or not existing                      Invalid Queue Identifier
                    an SQ still uses it                        Invalid Queue Deletion
=================== ========================================== ==========================

The page of the PRP1 check is the memory page size of the function's CC.MPS
(4 KiB << CC.MPS), so with CC.MPS = 1 a base of 3000h fails and 6000h passes.
The status is the one given for a PRP Entry 1 with a nonzero offset in the NVM
Express Base Specification, Revision 2.1, sections 5.2.1 (Create I/O
Completion Queue command) and 5.2.2 (Create I/O Submission Queue command).

Delete I/O SQ stops fetching from the queue at once, drops its prefetched
entries, waits until every command taken from it has completed (including
commands in the back end), then deletes it and completes with success.
Other admin commands are processed while it waits.

Features
~~~~~~~~

Get Features takes FID in CDW10 bits 7:0 and SEL in bits 10:8. SEL 0 returns
the current value, 1 the default, 2 the saved value (the default when nothing
is saved) and 3 the capabilities: bit 0 saveable, bit 1 namespace specific,
bit 2 changeable. SEL 3 returns the capabilities whatever CDW11 holds. SEL 4
to 7 fail with Invalid Field in Command. Set Features takes the value in CDW11
and SV in CDW10 bit 31. With SV set the saved value is updated as well and
``EVT_FEATURE_SAVE`` (arg0 = FID) is raised so that firmware can persist it.

The current value of each feature of a function is loaded from its saved
value, or from its default when nothing is saved, when the host enables the
function (CC.EN written from 0 to 1) and at every controller reset or FLR of
the function. Features that act on the whole device (Power Management, APST
and HCTM) load with function 0. An enable that sets CSTS.CFS loads nothing.
Firmware must write a function's default and
saved values before the host first enables the function. A value that
firmware writes later takes effect at the next enable, controller reset or
FLR.

====== ============================ ============================================
FID    name                         CDW11 and rules
====== ============================ ============================================
01h    Arbitration                  HPW[31:24], MPW[23:16], LPW[15:8], AB[2:0];
                                    weights are zero-based, the burst is 2^AB
02h    Power Management             WH[7:5], PS[4:0]; PS above NPSS fails with
                                    Invalid Field in Command; changeable on
                                    function 0 only
06h    Volatile Write Cache         WCE[0]; fails with Invalid Field in Command
                                    when no volatile write cache is present
07h    Number of Queues             NCQR[31:16], NSQR[15:0], zero-based; 65535
                                    fails with Invalid Field in Command; DW0 =
                                    min(NCQR+1, CQ grant) - 1 in bits 31:16 and
                                    min(NSQR+1, SQ grant) - 1 in bits 15:0; a
                                    Set after an I/O queue exists fails with
                                    Command Sequence Error; not saveable (SV
                                    fails with Feature Identifier Not Saveable)
08h    Interrupt Coalescing         TIME[15:8] in 100 us, THR[7:0] zero-based
09h    Interrupt Vector             CD[16], IV[15:0]; IV not below the vector
       Configuration                grant fails with Invalid Field in Command;
                                    Get returns CD of vector IV in DW0 bit 16
                                    and IV in bits 15:0; saved per vector
0Ch    Autonomous Power State       APSTE[0]; data buffer of 32 8-byte entries,
       Transition                   ITPS in bits 7:3 and ITPT (ms) in bits
                                    31:8; changeable on function 0 only
0Dh    Host Memory Buffer           EHM[0], MR[1], HMNARE[2], CDW12 to CDW15;
                                    function 0 only, not saveable; see
                                    `Host Memory Buffer`_
10h    Host Controlled Thermal      TMT1[31:16], TMT2[15:0] in kelvin, 0
       Management                   disables; both nonzero with TMT2 not above
                                    TMT1 fails with Invalid Field in Command;
                                    changeable on function 0 only
====== ============================ ============================================

Number of Queues is changeable on every function. Power Management, APST and
HCTM act on the whole device: on a virtual function a Get returns function
0's value and a Set fails with Feature Not Changeable. Number of Queues is not
saveable, every other feature here is, so SEL 3 returns 5h for Arbitration
(changeable, not namespace specific, saveable).

Firmware mailbox
~~~~~~~~~~~~~~~~

Admin commands for firmware enter a 16-entry command FIFO. Firmware reads the
head's function, tag and 64-byte entry, pops it, and later completes the
command by tag with DW0 and status. It can move up to 4 KiB at a time between
the 4 KiB mailbox buffer and the command's data at a byte offset, in either
direction. The PRP form of the command's data is decided from the total
length that firmware gives, as for I/O commands, and its list entries follow
the rules of `Checks and routing`_. A move that needs a list entry with a
nonzero page offset, or a list page named by such an entry, reads nothing at
that address and ends with ``FW_MOVE_STATUS`` error set.

A completion that firmware sends in the same cycle as the block completes an
admin command of its own (a queue command or Get or Set Features) can reach
the admin CQ in either order. Each of the two is posted once.

Flexible Data Placement
-----------------------

The device has one endurance group with up to four reclaim groups of 16
reclaim unit handles each. Firmware owns the Flexible Data Placement features,
log pages, Identify fields and namespace management, and writes their result
into the placement region of the firmware interface: whether placement is
enabled, the number of reclaim groups (NRG), the Reclaim Group Identifier
Format (RGIF), MAXPIDS, and for each of the 16 namespaces its number of
placement handles (NPH) with the reclaim unit handle (RUHID) of each placement
handle. Fields and rules follow the sections Flexible Data Placement, I/O
Management Receive command and I/O Management Send command of the NVM Express
Base Specification, Revision 2.4, and the Write and Write Zeroes commands of
the NVM Command Set Specification.

A placement identifier (PID) of 16 bits holds the reclaim group in its top
RGIF bits and the placement handle in the other 16 - RGIF bits. It is valid
for a namespace when the reclaim group is below NRG and the placement handle
below the namespace's NPH, and then names RUHID ``ruhid[handle]`` of the
namespace's row in that reclaim group.

Every command reads the namespace row, NRG and RGIF once, at decode, and uses
only what it read. A row is written into staging registers and takes effect
with one commit write, so a command sees a whole row, old or new.

Placement of writes
~~~~~~~~~~~~~~~~~~~

Write and Write Zeroes take DTYPE from CDW12 bits 23:20 and DSPEC from CDW13
bits 31:16. The resolved placement goes to the back end in the ``place``
field of the command (``hal_place_t``).

===================== ================= ============================================
placement             DTYPE             back-end ``place``, event
===================== ================= ============================================
disabled              0                 all zero
disabled              other             Invalid Field in Command (check 7)
enabled               0                 valid 1, host_pid 0, group 0, RUHID of
                                        handle 0; DSPEC is not read
enabled               2, PID valid      valid 1, host_pid 1, group and RUHID of the
                                        PID
enabled               2, PID invalid    valid 1, host_pid 0, group 0, RUHID of
                                        handle 0; ``EVT_FDP_INVALID_PID``
enabled               other             Invalid Field in Command (check 7)
===================== ================= ============================================

Every other command carries a ``place`` of zero. The command goes on after an
invalid identifier. The decoder never waits for the event. The events wait in
a queue of four toward the firmware event FIFO, and an event that finds the
queue full is counted in ``FW_FDP_LOST_EVENTS`` instead. Unlike the other
events, these wait while the firmware event FIFO is full rather than being
dropped there, so every invalid identifier is either delivered or counted. The
decoder keeps its rate of one entry every two cycles with every write placed,
also when the back end's completion latency varies, while the CQs have room,
no admin command waits in the decoder and the walker dispatches no command.
Completions are merged in completion order at up to one per cycle, and the
rate also needs that no completion given by the decoder waits more than 15
cycles behind earlier ones. That covers a run of 26 back-end completions in
consecutive cycles. A back end that returns longer runs, for example one that
holds completions and releases them in batches, lowers the rate.

Reclaim unit handle status
~~~~~~~~~~~~~~~~~~~~~~~~~~

The back end reports the state of each reclaim unit handle on ``be_ruh_*``.
The block accepts one update per cycle (``be_ruh_ready_o`` is low during reset
and the four cycles after ``rst_ni`` rises, and high from then on) and keeps
the last RUAMW and EARUTR of each of the 16 x 4 handles. After reset every
value is zero.

I/O Management Receive with MO 1h (CDW10 bits 7:0) returns the Reclaim Unit
Handle Status data of its namespace. The transfer is L = (NUMD + 1) x 4 bytes
with NUMD from CDW11. The data structure is a 16-byte header followed by one
32-byte descriptor per placement identifier, NRG x NPH descriptors in all,
reclaim group by reclaim group and by placement handle within a group.

============== =========================================================
bytes          content
============== =========================================================
13:0           zero
15:14          NRUHSD = NRG x NPH
16 + 32k ...   descriptor k = g x NPH + h for reclaim group g and
               placement handle h
+1:+0          PID = (g << (16 - RGIF)) | h
+3:+2          RUHID of handle h
+7:+4          EARUTR of (g, RUHID)
+15:+8         RUAMW of (g, RUHID)
+31:+16        zero
============== =========================================================

The host receives the first L bytes of the data structure, with zero bytes
beyond its end when L is larger. The data moves through the PRP or SGL
forms of a Read and completes with success and DW0 0 once every host write
of it has been acknowledged. The block forms the data at one 64-byte beat per
cycle while the host write path is ready.

Each descriptor takes its EARUTR and RUAMW from one read of the handle's
status, so an update is seen whole or not at all. An update accepted before
the command was fetched is seen by it. Descriptors of one command can
straddle an update, and which of them see it is free.

Reclaim unit handle update
~~~~~~~~~~~~~~~~~~~~~~~~~~

I/O Management Send with MO 1h carries NPID in CDW10 bits 31:16 and a list of
NPID + 1 placement identifiers of 2 bytes each as host-to-device data. The
block passes it to the back end as a ``BE_CMD_IO`` command with opcode 1Dh,
and on the write stream replaces each identifier with ``hal_ruh_xlate_t``,
taken from the namespace row that the command read at decode.

======= ==========================================================
bits    translated identifier
======= ==========================================================
15      valid: the PID is valid for the namespace
14:6    zero
5:4     reclaim group of the PID, zero when not valid
3:0     RUHID of the PID, zero when not valid
======= ==========================================================

Every identifier reaches the back end whole in one packet: the data of an
update lies in PRP pages, or in one SGL data block at an even address (check
16), so no packet ends inside an identifier. The back end is expected to move
each valid handle to a new reclaim unit,
report the new state on ``be_ruh_*`` before it completes the command, and
complete the command with Invalid Field in Command when any identifier is not
valid. The block passes the back end's status to the completion unchanged.
At most 16 update commands can be between dispatch and their back-end
completion; a further one waits at dispatch.

Resets and placement
~~~~~~~~~~~~~~~~~~~~

A status transfer of a function that is being reset, or whose bus master
enable is clear, is dropped at the stream input like back-end read data, and
the block completes the command itself after its last beat, so the quiesce
that waits for every tag of the function waits for it too. An update command
is a host-to-device command: its data is discarded or sent poisoned, and the
function's ``BE_CMD_ABORT_FN`` covers it. ``rst_ni`` clears the tables, the
configuration, the lost-event count and the status of every handle.

Host Memory Buffer
------------------

The flash translation layer behind the back-end port can keep part of its
tables in host memory that the driver of function 0 gives to the controller
with Set Features Host Memory Buffer (FID 0Dh). The block checks the request,
reads the host's descriptor list, decides whether the buffer was returned
intact, and translates every access of the back end on the ``hmb_*`` ports
from an offset in the buffer to a host address. The buffer belongs to function
0 and its accesses are host requests of function 0. Firmware owns the Identify
fields (HMPRE, HMMIN, HMMINDS, HMMAXD, HMNAR) and writes HMMIN, HMMINDS,
HMMAXD and HMNAR into the block (see `Host memory buffer registers`_). Fields
and rules follow the section Host Memory Buffer of the NVM Express Base
Specification, Revision 2.4.

The buffer is HSIZE memory pages long, where the memory page size is that of
CC.MPS of function 0 at the time of the enable. Its offset space is the
concatenation of the descriptors' regions in list order: descriptor d covers
offsets from the sum of BSIZE of descriptors 0 to d - 1, for BSIZE pages, at
host address BADD. Every region starts and ends on a page boundary, so an
access inside one 512-byte window of the offset space lies inside one region.

Enable
~~~~~~

Set Features 0Dh with EHM (CDW11 bit 0) set enables the buffer. It carries MR
(bit 1), HMNARE (bit 2), HSIZE in memory pages (CDW12), the list address
(CDW14 upper, CDW13 lower, bits 3:0 ignored) and the entry count HMDLEC
(CDW15). The checks below are made in order, and the first that fails gives
the status shown. The first five fail before any host access.

===== ================================================ ===========================
order check                                            status when it fails
===== ================================================ ===========================
1     the command is on function 0                     Invalid Field in Command
2     SV (CDW10 bit 31) is clear                       Feature Identifier Not
                                                       Saveable
3     no enable or disable is in progress              Command Sequence Error
4     the buffer is not enabled                        Command Sequence Error
5     HMDLEC is 1 to HMMAXD, HSIZE is nonzero, HSIZE   Invalid Field in Command
      pages are at least HMMIN x 4 KiB and at most
      2^40 bytes
6     the list (HMDLEC x 16 bytes) is read without     Data Transfer Error
      an AXI error and with bus master enable set
7     every entry has a nonzero BSIZE and a BADD       Invalid Field in Command
      aligned to the memory page size
8     the sum of BSIZE equals HSIZE                    Invalid Field in Command
===== ================================================ ===========================

The list is read through the host master at the list address, split at
512-byte host boundaries like any request. An entry is 16 bytes: BADD in
bytes 7:0 and BSIZE in memory pages in bytes 11:8. HMMINDS is a hint to the
host, so an entry smaller than HMMINDS is accepted and used. The sums are
formed without overflow. HMNARE is taken only when firmware has set HMNAR,
and otherwise is ignored and reads as 0.

On success the buffer is enabled, ``EVT_HMB_ENABLED`` is raised with the
returned flag, and the command completes with success after the event has
entered the event FIFO. The block reports the buffer as returned only when MR
is set, a buffer record is kept, and HSIZE, the memory page size, the list
address, HMDLEC and every entry (BADD and BSIZE) equal the record. In every
other case, MR set included, the enable succeeds and the event says not
returned. A successful enable replaces the record with the new buffer. The
record is kept across a disable and across a controller reset or FLR of
function 0, and is dropped by ``rst_ni`` and by an enable that fails at check
6, 7 or 8.

Disable
~~~~~~~

Set Features 0Dh with EHM clear while the buffer is enabled raises
``EVT_HMB_DISABLE_REQUEST``. Accesses are served as before until firmware
writes ``FW_HMB_RELEASE``. From that write on, new requests are answered as
disabled, and once every accepted request has been answered the buffer is
disabled and the command completes with success. The block makes no access to
the buffer after that completion is posted. EHM clear while the buffer is
disabled completes at once with success and no event. Checks 1 to 3 of the
table apply to a disable, and CDW12 to CDW15 are ignored. A shutdown leaves
the buffer as it is.

Get Features
~~~~~~~~~~~~

Get Features 0Dh on a virtual function fails with Invalid Field in Command.
On function 0 it returns EHM, MR and HMNARE of the enabled buffer in DW0 bits
0 to 2, and moves the 4 KiB Host Memory Buffer Attributes data structure
through the command's data pointer like the APST buffer: HSIZE in bytes 3:0,
the list address in bytes 7:4 (HMDLAL, bits 3:0 zero) and 11:8 (HMDLAU),
HMDLEC in bytes 15:12, and zero beyond. While the buffer is disabled DW0 and
the data are zero. SEL 1 and 2 return the default (DW0 zero, zero data),
because the feature is not saveable, and SEL 3 returns 04h (changeable) and
moves the data of SEL 0.

Accesses
~~~~~~~~

The back end reads and writes the buffer through ``hmb_req_*``. A request
names an offset and a length of 1 to 512 bytes that must lie in one 512-byte
window of the offset space (offset bits 39:9 of its first and last byte
equal). A write's data follows on ``hmb_wdata_*`` in request order as the
beats that cover its bytes: ceil(((offset mod 64) + length) / 64) beats, lane
i holding the byte whose offset is i modulo 64, last on the final beat. A
request of length 0 has exactly one beat, with keep zero. Keep
must mark exactly the bytes of the range, and the block writes every byte of
the range. Every write takes its beats, a refused one included. The back end
can offer a write's beats before, in or after the cycle in which its request
is accepted.

Every request is answered: a read by its beats on ``hmb_rdata_*``, the same
number and lanes as a write of that range, with keep marking the requested
bytes and last on the final beat, and a write by one ``hmb_wrsp_*`` response.
Read beats come back in the order of the read requests, and write responses
in the order of the write requests. The status of a request is the first
that applies:

============== ==================================================================
status         when
============== ==================================================================
aborted        function 0 is in a controller reset or FLR (from its reset event
               until CSTS.RDY reads 0 or FLR done is returned)
disabled       the buffer is not enabled, or firmware has released it
out of range   length 0 or above 512, the range crosses a 512-byte window, or it
               ends beyond HSIZE pages
restricted     the request leaves the issue stage while the buffer is closed by
               HMNARE (see `Non-operational states`_), and its admin flag is
               clear
host error     bus master enable of function 0 was clear when the request
               reached the host master, or the host answered with SLVERR or
               DECERR
success        otherwise
============== ==================================================================

Aborted, disabled, out of range and restricted requests make no host access,
and their read beats carry zero data. A request that reached the host is
always answered with its real outcome, success or host error, so the back end
knows which of its writes landed. A read that the host answers with an error
on any beat returns host error on every beat.

Accesses to one 512-byte window take effect in request order: a request whose
window equals that of an earlier access still outstanding on the host waits
until that access has been answered by the host. So a read returns the bytes
of every earlier write to its window, and a write is never overtaken by a
later one to the same window. Accesses to different windows are unordered.
Two descriptors that name the same host memory are the host's error. Up to 32
reads and 16 writes are outstanding on the host; beyond that the request port
stalls. When the host master is otherwise idle, the block adds at most 24
cycles to a read beyond the host's latency, from the request's acceptance to
its first beat.

The back end must accept read beats and write responses without waiting for
a later request to be accepted.

Non-operational states
~~~~~~~~~~~~~~~~~~~~~~

Buffer accesses never wake the device and never count against idleness. With
HMNARE in effect, before the block requests a non-operational power state on
``pm_req_o`` it closes the buffer: requests without the admin flag are
answered as restricted from then on, and the request on ``pm_req_o`` waits
until no such request is outstanding on the host. The buffer opens again when
the operational state that ends the stay has been acknowledged. Requests with
the admin flag pass in every state. Without HMNARE the buffer is never closed.

The closure and the opening act on a request when it leaves the issue stage,
where the block decides its status. Requests leave the issue stage in
acceptance order, a few cycles after acceptance, or later while an access to
the same window holds them. A request without the admin flag that leaves the
issue stage after the closure has begun is answered as restricted, whatever
its acceptance cycle, and one that leaves it after the buffer has opened
again is not restricted. The start of a closure is not visible at the ports.
For requests without the admin flag, what can be observed there is:

* a request accepted before the closure begins can be served or restricted;
* a request accepted in or after the cycle in which ``pm_req_o`` asks for the
  non-operational state is restricted;
* a request accepted after the cycle in which ``pm_ack_i`` acknowledges the
  operational state that ends the stay is not restricted;
* in acceptance order, the requests around a closure are served up to one
  request and restricted from it on, and the requests around an opening are
  restricted up to one request and served from it on;
* a restricted request makes no host access.

Resets and the buffer
~~~~~~~~~~~~~~~~~~~~~

A controller reset or FLR of function 0 disables the buffer without the
firmware handshake and without an event. From its reset event on, requests
are answered as aborted, requests already on the host finish their bus
transactions and are answered with their outcome, and CSTS.RDY = 0 or FLR done
is reported only when no buffer access is outstanding on the host. A Set
Features 0Dh of function 0 still in progress is dropped with the function's
other commands, and its list read, if issued, finishes on the bus first. The
kept record survives. A reset of another function leaves the buffer alone. A
bus master enable clear of function 0 answers the requests that reach the
host master while it is clear with host error and leaves the buffer enabled.
``rst_ni`` disables the buffer and drops the record, and ``hmb_req_ready_o``
and ``hmb_wdata_ready_o`` are low while the block is in reset.

End-to-end protection information
----------------------------------

A namespace can carry 8 bytes of metadata with every logical block, and the
metadata can hold protection information (PI) of type 1, 2 or 3 in the 16b
Guard format. Firmware owns Identify and Format NVM and describes each
namespace in its format register (see `Namespaces, features and power`_):
the LBA data size, whether the namespace has metadata, and its PI type. The
metadata always travels in a separate buffer at MPTR (Identify MC = 02h).
Extended LBA formats, metadata sizes other than 0 and 8 bytes, PI in the last
bytes of larger metadata, and the 32b and 64b Guard formats are not
supported, and firmware must not offer them. Firmware changes a namespace's
format only while no command of that namespace is in flight. The rules below
follow the section End-to-end Data Protection and the Read, Write and Write
Zeroes commands of the NVM Command Set Specification.

Command fields
~~~~~~~~~~~~~~

Read, Write and Write Zeroes take PRINFO from CDW12 bits 29:26 (``hal_prinfo_t``:
PRACT bit 29, and the guard, application tag and reference tag checks in bits
28, 27 and 26), the initial logical block reference tag ILBRT from CDW14, and
LBAT and LBATM from CDW15 bits 15:0 and 31:16. On a namespace without PI,
PRINFO is ignored. Block k of a command is counted from 0 at SLBA.

Metadata moves between the host and the block for Read and Write on a
namespace with metadata, except with PRACT set on a namespace with PI. Write
Zeroes never moves metadata. The metadata of block k is then the 8 bytes at
the metadata address plus 8k. With PSDT 00b or 01b the metadata address is
MPTR, which must be dword aligned (decode check 17). With PSDT 10b, MPTR must
be 16-byte aligned (check 18) and holds one SGL descriptor, read by the block
before the data pointer's list. It must be a Data Block descriptor (type 0,
subtype 0) of at least (NLB + 1) x 8 bytes, and its address, at any byte
alignment, is the metadata address.

============================================ ======================================
metadata descriptor at MPTR (PSDT 10b)       status
============================================ ======================================
read answered with an error or retired       Data Transfer Error
type or subtype other than 0                 SGL Descriptor Type Invalid
length below (NLB + 1) x 8                   Metadata SGL Length Invalid
============================================ ======================================

The descriptor is checked before the data SGL or PRP list is walked, so its
status wins over a walk error of the same command. A command that fails a
data or metadata pointer check reaches the back end with neither and touches
no host data or metadata.

Protection information
~~~~~~~~~~~~~~~~~~~~~~

=========== =====================================================================
bytes       field
=========== =====================================================================
0 to 1      guard, byte 0 most significant: CRC-16 T10-DIF of the block's data
2 to 3      application tag, big endian
4 to 7      reference tag, big endian
=========== =====================================================================

The guard is the CRC of the block's data bytes in offset order with
polynomial 8BB7h, initial value 0, no reflection and no final XOR. For
example, the nine bytes 31h to 39h ("123456789") have guard D0DBh, and a
block of zeros has guard 0000h.

A block is checked when the command reads data from the back end, or writes
host data with PRACT clear, on a namespace with PI. It is not checked at all
when its application tag is FFFFh on PI type 1 or 2, or when its application
tag is FFFFh and its reference tag FFFF_FFFFh on PI type 3. Otherwise its
checks run in the order below, and the first that fails gives the block's
status.

=== =================================================== ==============================
#   check (enabled by PRCHK)                            status (SCT 2h)
=== =================================================== ==============================
1   guard equals the CRC of the block's data            End-to-end Guard Check Error
                                                        (82h)
2   application tag and LBATM equals LBAT and LBATM     End-to-end Application Tag
                                                        Check Error (83h)
3   PI type 1 or 2: reference tag equals ILBRT + k      End-to-end Reference Tag
    modulo 2^32; PI type 3 has no reference tag check   Check Error (84h)
=== =================================================== ==============================

A Write with PRACT set on a namespace with PI checks nothing and generates
each block's PI: the guard of its data, LBAT as application tag, and ILBRT + k
as reference tag for PI type 1 and 2 or ILBRT for every block for PI type 3.
A command's PI status is that of its first failing block in data order. A
Data Transfer Error of the same command wins over it, and it wins over the
back end's status. Every PI status carries DNR.

Metadata on the back-end streams
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every block of a namespace with metadata carries its 8 bytes of metadata in
TUSER in both directions, whatever PRACT says: ``meta_valid`` is set and
``meta`` holds metadata byte i in bits 8i + 7:8i on the beat that holds the
block's last data byte, and both are zero on every other beat. Blocks of 512
bytes and 4 KiB begin and end on 64-byte beat boundaries of the transfer, so
a beat carries at most one block's metadata. On a namespace without metadata
``meta_valid`` is always clear.

============================== ======================== ==============================
namespace and PRACT            Write: TUSER meta        Read: TUSER meta from the
                               carries                  back end
============================== ======================== ==============================
metadata, no PI                host metadata, unchecked written to the host, unchecked
PI, PRACT clear                host metadata, checked   checked, written to the host
PI, PRACT set                  generated PI             checked, not written
============================== ======================== ==============================

Host to device
~~~~~~~~~~~~~~

The block reads the metadata of blocks 8j to 8j + 7 of a Write before the
first host read of data that holds a byte of block 8j, and checks or
generates each block's PI as its data goes to the back end. The block adds at
most 4 cycles to the write stream and keeps one beat per cycle. When a check
fails, TUSER.poison rises at the beat that holds the failing block's last
byte and stays set on every later beat of the command, so the back end discards the write,
and the command completes with the PI status. A failed metadata read poisons
every packet from the first one that holds a byte of a block of that
metadata, and the command completes with Data Transfer Error. A host read
error of data poisons as described in `Errors`_.

Device to host
~~~~~~~~~~~~~~

The block checks each block of a Read at its last beat and adds at most 4
cycles to the read stream, at one beat per cycle. Metadata written to the
host is gathered over consecutive blocks into writes that close after eight
blocks, at a 512-byte host address boundary of the metadata buffer and at the
end of the back-end packet. A metadata address that is not a multiple of 8
can put one block's 8 bytes across a 512-byte boundary. The write then closes
at the boundary inside those 8 bytes, and the next write starts with the rest,
so a metadata write holds 1 to 64 bytes. The command's completion waits
for these writes like data writes.

When a check fails, the rest of the failing packet is taken from the back end
and not written to the host, later packets of the command are taken and
dropped, and the command completes with the PI status after the back end's
completion. The data of the failing block and of earlier blocks can already
have reached the host. Metadata of the failing block and of later blocks is
not written, and metadata of earlier blocks may or may not be written.
Nothing is written outside the command's data and metadata buffers.

Resets and protection information
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A controller reset or FLR of a function discards the function's write data
that has not been read from the host, including its metadata reads. Packets
already started go to the back end, checked or generated as usual, and the
abort to the back end, FLR done and CSTS.RDY = 0 wait until the last of them
has left the block. Read data of the function is dropped at the stream input
as described in `Read data`_. ``rst_ni`` clears every PI state.

Interrupts
----------

Each CQ entry of a CQ with interrupts enabled produces an interrupt event on
the CQ's vector once its write has been acknowledged. The event fires the
vector at once when the CQ is an admin CQ, when the vector's CD bit is set,
or when both THR and TIME of the function's Interrupt Coalescing value are 0.
Otherwise it adds to the vector's aggregation count, and the vector fires
when the count reaches THR + 1 or TIME x 100 us after the first aggregated
entry, whichever is first. TIME 0 with a nonzero THR fires at once. The
aggregation time starts in the cycle in which the write response of the first
aggregated entry is accepted, and the vector's message appears on the host
write address channel within 2 us of TIME x 100 us after that cycle, unless
the vector is blocked as below.

A vector that fires while its mask bit is set, its function's MSI-X is
disabled or masked, or its function's bus master enable is clear, sets its
pending bit instead. A pending vector sends its message as soon as none of
these holds, and its pending bit clears. A message is a 4-byte write of the
entry's data to the entry's address. A vector that fires again while its
message is still owed sends one message for both, so under load there can be
fewer messages than entries, but a message always follows the last entry. A
message that the DMA retires (bus master enable cleared while it waited) sets
the pending bit again.

Power and thermal
-----------------

``FW_US_PRESCALE`` gives the number of ``clk_i`` cycles per microsecond minus
one (reset value 359). Millisecond and second ticks are derived from the
microsecond tick.

The device power state is function 0's. Power Management sets it on request.
With APST enabled, after the device has been idle for the current state's
ITPT milliseconds it moves to that entry's ITPS. Idle means that no function
holds a command other than an Asynchronous Event Request. Every change is
requested on ``pm_req_o`` and takes effect when ``pm_ack_i`` acknowledges it,
and the idle time restarts after every acknowledged change. In a
non-operational state (``FW_PS_BASE`` bit 0) fetching stops. While the device
is in, or is requesting, a non-operational state and any running function has
a ready SQ, the last operational state is requested as soon as any pending
handshake is acknowledged. For example, with APST entry PS0 = 00006410h,
PS2 = 0001F418h and PS3 non-operational, an idle device goes to PS2 after 100
ms and to PS3 500 ms later.

Each temperature sample is compared with TMT1 and TMT2 to give stage 0, 1
(at or above TMT1) or 2 (at or above TMT2). In stage 1 and 2, picks are
limited to the stage's ``FW_THROTTLE`` rate per microsecond (0 = no limit).
The block counts transitions into stage 1 and 2 and the seconds spent in
each, for the SMART log.

Back-end protocol
-----------------

Commands
~~~~~~~~

``be_cmd_o`` carries ``hal_be_cmd_t``. Kind ``BE_CMD_IO`` is a command with
its tag, function, opcode, NSID, SLBA, NLB (zero-based), transfer length in
bytes, CDW10 to CDW15 as received and the resolved placement of a write (see
`Flexible Data Placement`_). CDW14 and CDW15 let the back end form the PI of
Write Zeroes, which moves no data. Kind ``BE_CMD_ABORT_FN`` tells the back
end that every outstanding tag of the function is abandoned. It is sent once
per reset of the function, after the function's last started write packet.
The back end must still complete every tag of that function. While the back
end is ready, one function's commands can be offered at one every two
cycles.

The back end completes each tag once on ``be_cpl_i`` with a status and DW0,
in any order. For a command with device-to-host data the completion comes
only after the tag's last read-data beat. A tag is not reused before its
completion has been accepted.

Write data
~~~~~~~~~~

Host-to-device data of a tag goes out in offset order after the back end has
accepted its command, as packets of at most 512 bytes. Packets of different
tags may interleave at packet boundaries. TUSER.offset is the transfer offset
of the packet's first byte on every beat, byte lane i of a beat holds the
transfer byte whose offset is i modulo 64, and TKEEP marks the valid lanes.
TUSER.poison marks a packet whose host read failed or that follows a failed
protection check of its command. It can rise within a packet and then stays
set to the packet's last beat, and a packet with poison on any beat is
poisoned. TUSER.meta_valid and TUSER.meta carry the
metadata of each block as described in `Metadata on the back-end streams`_.
The data of I/O
Management Send with MO 1h carries translated identifiers (``hal_ruh_xlate_t``)
in place of the host's. Every packet, whatever its
length, offset or poison, occupies one 512-byte unit of the write buffer. The
block sends a packet only with a credit in hand, and the back end returns
exactly one credit per packet as soon as it has moved that unit on, without
waiting for any further data. After reset the block holds no credits, and the
back end grants its initial credits through ``be_credit_*``.

Read data
~~~~~~~~~

Device-to-host data of a tag comes in offset order, in packets that are whole
multiples of 512 bytes except the last of the transfer, with the same lane,
TKEEP, TUSER.offset and TUSER.meta rules. Packets of different tags may interleave. Data
of a tag that has already completed with an error, of a function whose bus
master enable is clear, or of a function being reset is accepted and dropped.
Once a packet of a tag has been dropped, every later packet of that tag is
dropped too, whatever the function's state when it arrives.

While the host write path is ready, the block takes read data at one beat
per cycle in steady state, for packets of 512 bytes or more interleaved
between any tags, when the host address of every data byte has the same
position in its 64-byte beat as the byte's transfer offset. RUH Status data
shares this stream: its packets and the back end's alternate at packet
boundaries, so while a status transfer runs and both have data, each gets
one beat every two cycles.

Firmware interface
------------------

Global registers
~~~~~~~~~~~~~~~~

======= ================= ====== ===============================================
offset  name              access fields
======= ================= ====== ===============================================
0000h   FW_ID             RO     block identification
0004h   FW_IRQ_ENABLE     RW     bit 0 mailbox, bit 1 events
0008h   FW_IRQ_STATUS     RO     bit 0 mailbox non-empty, bit 1 events non-empty
000Ch   FW_CFG_ERROR      RW1C   bit set by a rejected configuration write
0010h   FW_US_PRESCALE    RW     cycles per microsecond minus one, reset 359
0014h   FW_VWC_PRESENT    RW     bit 0: a volatile write cache is present
0018h   FW_THROTTLE       RW     stage 1 picks per us [7:0], stage 2 [15:8]
001Ch   FW_NPSS           RW     number of power states minus one [4:0]
0020h   FW_TAGS_READY     RO     bit 0: free list initialized
0700h   FW_PS_BASE + 4p   RW     power state p: bit 0 non-operational
======= ================= ====== ===============================================

``FW_CFG_ERROR`` bit 8 (``CFG_ERROR_FDP``) marks a rejected write of the
placement region.

Per-function registers
~~~~~~~~~~~~~~~~~~~~~~

Function f's block starts at 0100h + 40h x f.

======= ================= ====== ===============================================
offset  name              access fields
======= ================= ====== ===============================================
00h     FW_FN_SQ_GRANT    RW     base[7:0], count[24:16]
04h     FW_FN_CQ_GRANT    RW     base[7:0], count[24:16]
08h     FW_FN_VEC_GRANT   RW     base[8:0], count[24:16]
0Ch     FW_FN_TAG_QUOTA   RW     min[10:0], max[26:16]
10h     FW_FN_SEG_QUOTA   RW     min[6:0], max[22:16]
14h     FW_FN_WEIGHT      RW     commands per round [7:0]
18h     FW_FN_NS_ATTACH   RW     bit n: namespace n + 1 attached
1Ch     FW_FN_RD_LIMIT    RW     read data limit in 512-byte units [11:0]
20h     FW_FN_SHN_ACK     WO     any write acknowledges a shutdown
24h     FW_FN_STATUS      RO     ``hal_fn_status_t``: en, rdy, cfs, shst,
                                 quiesce
======= ================= ====== ===============================================

A write is rejected, and a bit of ``FW_CFG_ERROR`` set, when it would make
grants of two functions overlap, a grant run past the pool (256 queues, 272
vectors), change a grant of an enabled function, make the sum of tag minimums
exceed 1,024 or of segment minimums exceed 64, or set a minimum above its
maximum.

Namespaces, features and power
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Namespace n + 1 (n from 0 to 15) has NSZE at 0600h + 10h x n (low dword) and
+4 (high dword), and its format at +8: bit 31 valid, bits 3:0 LBA data size
shift (9 for 512 bytes or 12 for 4 KiB, and firmware must not write other
values), bit 4 set for 8 bytes of metadata per
block, and bits 9:8 the PI type (0 for none, 1, 2 or 3). A format write with
a PI type other than 0 and bit 4 clear is rejected, leaves the format as it
was and sets ``FW_CFG_ERROR`` bit 10 (``CFG_ERROR_NS_FORMAT``).

The features region 0800h to 0FFFh holds, per function at 0800h + 40h x f,
the default and saved values of the saveable features and a saved-valid
bitmap (offsets ``FW_FEAT_*``, bit n of ``FW_FEAT_SAVED_VALID`` for FID n).
Interrupt Vector Configuration is saved per vector. Its saved CD bits are at
0C00h (``FW_FEAT_IVC_SAVED_BASE``) and its saved-valid bits at 0C40h
(``FW_FEAT_IVC_SAVED_VALID_BASE``), each bit v modulo 32 of dword v / 32 for
global vector v, and bit 9 of ``FW_FEAT_SAVED_VALID`` reads 0 and ignores
writes. Set Features 09h with SV sets the saved CD bit and the saved-valid bit
of its vector. SEL 2 and every load take the saved CD of a vector whose
saved-valid bit is set, and the CD of ``FW_FEAT_IVC_DEFAULT`` otherwise. The
saved values and both bitmaps are cleared by ``rst_ni`` only. The default,
saved and current APST tables are at 0D00h, 0E00h and 0F00h. A firmware write of a function's block and a Set Features of the same
function that take effect in the same cycle act as if they happened in
either order. The power region is listed below.

======= ==================== ====== ===========================================
offset  name                 access fields
======= ==================== ====== ===========================================
1000h   FW_PWR_STATE         RO     device PS [4:0], requested PS [12:8],
                                    request pending [16], idle [17], picks
                                    allowed [18]
1004h   FW_PWR_THERMAL_STAGE RO     stage [1:0]
1010h   FW_PWR_TMT1_COUNT    RW     transitions into stage 1, saturating; any
                                    write clears
1014h   FW_PWR_TMT2_COUNT    RW     transitions into stage 2, as above
1018h   FW_PWR_TMT1_TIME     RW     whole seconds in stage 1, saturating; any
                                    write clears
101Ch   FW_PWR_TMT2_TIME     RW     whole seconds in stage 2, as above
1020h   FW_PWR_LAST_TEMP     RO     last sample [15:0], set [31] once a sample
                                    has been seen
======= ==================== ====== ===========================================

Every entry into a thermal stage counts towards its transition count, from the
stage below or from above. A change from stage 0 straight to stage 2 counts
for stage 2 only.

Placement
~~~~~~~~~

The placement region starts at ``FW_FDP_BASE`` (1100h); offsets below are
relative to it. Reset values are zero.

======= ================== ====== ==============================================
offset  name               access fields
======= ================== ====== ==============================================
00h     FW_FDP_CONFIG      RW     enable[0], NRG[10:8], RGIF[19:16]
04h     FW_FDP_MAXPIDS     RW     MAXPIDS[15:0], most identifiers in one
                                  update
08h     FW_FDP_STAGE_NPH   RW     staged NPH[3:0]
0Ch     FW_FDP_STAGE_RUHID RW     staged RUHID of placement handle h in bits
                                  4h + 3 to 4h
10h     FW_FDP_COMMIT      WO     namespace index[3:0] (NSID - 1); the write
                                  copies both staging registers into that row
14h     FW_FDP_LOST_EVENTS RW     events lost on a full queue, saturating at
                                  FFFF_FFFFh; any write clears
80h+8n  FW_FDP_ROW_NPH     RO     NPH[3:0] of namespace n + 1
84h+8n  FW_FDP_ROW_RUHID   RO     RUHIDs of namespace n + 1, as staged
======= ================== ====== ==============================================

A write is rejected, changes nothing and sets ``CFG_ERROR_FDP``, when it
would leave placement enabled with NRG 0, NRG above 4, NRG above 2^RGIF,
RGIF above 13, or a namespace row with NPH 0. A commit with NPH above 8 is
rejected in either state. So while placement is enabled every row has NPH 1
to 8, and firmware commits every row before it sets enable.

Host memory buffer registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The buffer region starts at ``FW_HMB_BASE`` (1200h); offsets below are
relative to it. Reset values are zero.

======= ================== ====== ==============================================
offset  name               access fields
======= ================== ====== ==============================================
00h     FW_HMB_MIN         RW     HMMIN in 4 KiB units
04h     FW_HMB_MINDS       RW     HMMINDS in 4 KiB units, not used by the block
08h     FW_HMB_CONFIG      RW     HMMAXD[5:0] (0 to 32, 0 means no buffer),
                                  HMNAR[8]
0Ch     FW_HMB_RELEASE     WO     bit 0 releases the buffer during a disable;
                                  ignored otherwise
10h     FW_HMB_STATE       RO     enabled[0], list read in progress[1],
                                  waiting for release[2], draining after
                                  release[3], record kept[4], HMNARE in
                                  effect[5], closed[6], last enable
                                  returned[7]
14h     FW_HMB_HSIZE       RO     HSIZE of the enabled buffer, zero while
                                  disabled
18h     FW_HMB_LIST_LO     RO     list address bits 31:0
1Ch     FW_HMB_LIST_HI     RO     list address bits 63:32
20h     FW_HMB_LIST_COUNT  RO     HMDLEC
======= ================== ====== ==============================================

A write of ``FW_HMB_CONFIG`` with HMMAXD above 32 is rejected, changes
nothing and sets ``CFG_ERROR_HMB`` (bit 9 of ``FW_CFG_ERROR``). The limits
apply to the next enable; an enabled buffer keeps what it took.

Mailbox and events
~~~~~~~~~~~~~~~~~~

======= ================== ====== ==============================================
offset  name               access fields
======= ================== ====== ==============================================
2000h   FW_MBX_STATUS      RO     commands waiting [4:0]
2004h   FW_MBX_CMD_POP     WO     any write pops the head command
2008h   FW_MBX_CMD_TAG     RO     tag[9:0], function[19:16] of the head
2040h   FW_MBX_CMD_ENTRY   RO     16 dwords of the head's 64-byte entry
2080h   FW_MBX_CPL_TAG     RW     tag of the completion
2084h   FW_MBX_CPL_DW0     RW     DW0 of the completion
2088h   FW_MBX_CPL_STATUS  WO     status[14:0] (``hal_status_t``); the write
                                  sends the completion, or sets
                                  ``FW_CFG_ERROR`` bit 7 and sends nothing
                                  when the mailbox does not hold the tag
20C0h   FW_MOVE_TAG        RW     tag of the move
20C4h   FW_MOVE_CMD_OFFSET RW     byte offset in the command's data
20C8h   FW_MOVE_CONTROL    RW     length[12:0], buffer row[21:16], direction
                                  [31] (1 = from host); the write starts it
20CCh   FW_MOVE_STATUS     RO     busy[0], done[1], error[2]
20D0h   FW_MOVE_TOTAL      RW     total length of the command's data
2100h   FW_EVT_STATUS      RW     events waiting [5:0], overflow [31]; writing
                                  bit 31 clears the overflow flag
2104h   FW_EVT_DW0         RO     kind[7:0], reason[15:8], fn[19:16] of the
                                  head event
2108h   FW_EVT_DW1         RO     arg1 of the head event
210Ch   FW_EVT_POP         WO     any write pops the head event
2110h   FW_EVT_ARG0        RO     arg0[15:0] of the head event
3000h   FW_MBX_BUFFER      RW     4 KiB mailbox data buffer
======= ================== ====== ==============================================

Events
~~~~~~

======================= ===============================================
kind                    raised when
======================= ===============================================
EVT_BAD_DOORBELL        a doorbell write failed its check
EVT_CTRL_ENABLE         a function became ready
EVT_CTRL_RESET          a controller reset started
EVT_FLR                 an FLR started
EVT_SHUTDOWN            a shutdown is ready for firmware's acknowledge
EVT_FATAL_FETCH         an SQ fetch got an AXI error (CSTS.CFS set)
EVT_FATAL_CQ_WRITE      a CQ entry write got an AXI error (CSTS.CFS set)
EVT_MSIX_WRITE_ERROR    an MSI-X message got an AXI error (arg0 vector)
EVT_FEATURE_SAVE        a Set Features with SV set (arg0 FID)
EVT_THERMAL_STAGE       the thermal stage changed (arg0 stage)
EVT_POWER_STATE         a power state change was acknowledged (arg0 PS)
EVT_FDP_INVALID_PID     a placed write named an invalid identifier (arg0
                        PID, arg1 NSID)
EVT_HMB_ENABLED         the buffer was enabled (reason bit 0 returned,
                        arg0 HMDLEC, arg1 HSIZE)
EVT_HMB_DISABLE_REQUEST a Set Features 0Dh asks to disable the buffer
======================= ===============================================

Register header
~~~~~~~~~~~~~~~

The C header ``sw/include/hal_regs.h`` gives software the layout of the BAR0
window (controller registers, doorbell base and stride, MSI-X table and PBA
with the entry layout) and every firmware register of this section, with
each field as a shift and a width, the event kinds and the reasons of the
doorbell and power state events. The unit test ``regs_header`` compiles the
header into both simulators and compares every offset, field and code that
``hal_pkg`` defines with the package, and the rest with this specification.

Errors
------

================================== ============================================
event                              outcome
================================== ============================================
failed decode check                error completion, no host access
walk error                         error completion, no back-end command
AXI error on a data transfer       Data Transfer Error on the owning command
AXI error on an SQ fetch           CSTS.CFS of that function, EVT_FATAL_FETCH
AXI error on a CQ entry write      CSTS.CFS of that function,
                                   EVT_FATAL_CQ_WRITE
AXI error on an MSI-X message      EVT_MSIX_WRITE_ERROR
back-end error status              passed to the completion unchanged
bus master enable cleared with I/O requests retired without bus transactions,
in flight                          read data dropped, write data sent poisoned,
                                   commands complete with Data Transfer Error,
                                   CQ entries, retired fetches and messages
                                   held until it is set again or the function
                                   is reset
bad doorbell register or value     write dropped, EVT_BAD_DOORBELL
inconsistent firmware              write rejected, FW_CFG_ERROR bit
configuration
================================== ============================================

When bus master enable of function f is cleared while f has commands in
flight, every host request of f that has not been issued by then is retired
without a bus transaction, until the enable is set again. A command whose PRP
or SGL list read is retired completes with Data Transfer Error and never
reaches the back end. Host-to-device data whose host read is retired goes to
the back end poisoned, and its command completes with Data Transfer Error.
Device-to-host data of f that arrives from the back end while the enable is
clear is dropped, and the command completes with Data Transfer Error. From the
first dropped packet of a command, the rest of its data is dropped even if the
enable is set again before it arrives, so the host sees none of that
command's data from packets that arrived after the clear. CQ entries, fetches
and MSI-X messages of f wait while the enable is clear. When it is set again,
the held CQ entries are posted, owed messages are sent, fetching resumes, and
commands that lost no data complete with their back-end status. Other
functions are not affected.

Concurrent requests
-------------------

=========================================== ====================================
requests that meet                          outcome
=========================================== ====================================
an SQ tail doorbell and a fetch landing on  the check uses the head after the
the same SQ in one cycle                    landing
two completions to one CQ                   posted in the order they completed,
                                            each in its own slot
a head doorbell while a completion is       the completion is posted once the
between its head read and its park          head shows room; it is never lost
a BAR access to a function in FLR           completes without effect, reads 0
a grant change while a function is enabled  rejected with a FW_CFG_ERROR bit
a Set Features racing commands that use     commands already picked use the old
the feature                                 value, later picks the new one
two functions' data on one back-end stream  packets interleave at packet
                                            boundaries, each tag in offset order
a tag minimum raised while another          the raised minimum is covered only
function holds every tag                    as tags are freed
a placement commit or FW_FDP_CONFIG write   a command fetched after the write's
and the decode of a command that reads the  response uses the new value, one
same row                                    decoded before the write uses the
                                            old; in between either, whole
a ``be_ruh_*`` update during a status       each descriptor whole old or whole
transfer of the same handle                 new; which descriptors see it is free
a placement commit during a status          the transfer uses its copy from
transfer of the same namespace              decode for every byte
a reset or bus master enable clear during   data dropped, completion as for a
a status transfer                           Read of that function
a reset or bus master enable clear during   data discarded or poisoned, as for a
an update                                   Write of that function
a Set Features 0Dh while an enable or       Command Sequence Error
disable is in progress
a buffer request during a disable           served until FW_HMB_RELEASE, then
                                            answered as disabled
a buffer request in the cycle the enable    answered as disabled or served;
takes effect                                every request accepted after
                                            EVT_HMB_ENABLED is raised is served
a controller reset or FLR of function 0     requests on the host answered with
with buffer accesses on the host            their outcome, the rest aborted;
                                            the reset ends after the last
a bus master enable clear of function 0     requests that reach the host master
during buffer traffic                       meanwhile answered with host error
a non-operational power state requested     with HMNARE, the request waits for
with buffer requests outstanding            every non-admin access; without,
                                            it does not wait
a non-admin buffer request accepted around  restricted when it leaves the issue
the start of a closure                      stage after the closure begins,
                                            whatever its acceptance cycle,
                                            served otherwise
two accesses to one 512-byte window         take effect in request order
a failed protection check and a host read   Data Transfer Error
error in one command
a failed check in a Read packet while later those packets are taken and dropped
packets of the tag are already taken        whole, and the completion counts
                                            them as taken
an FLR of a function with checked or        the abort, FLR done and
generated write beats inside the block      CSTS.RDY = 0 follow their last beat
the metadata of eight blocks split over two either order of the two reads is
host reads at a 512-byte boundary           free; both precede the data of
                                            their blocks
a namespace format write while a command    not allowed; the command's use of
of that namespace is in flight              the format is then undefined
status reads or RUH Updates of several      freed places go to the waiting
functions waiting for the status job queue  functions in round robin, and a
or the update translation table             command picked for the first time
                                            never takes one. A waiting command
                                            is sent within one freed place per
                                            waiting function.
=========================================== ====================================

Status codes
------------

=================================== ===== ==== ================================
status                              SCT   SC   produced by
=================================== ===== ==== ================================
Successful Completion               0     00h  every command that succeeds
Invalid Command Opcode              0     01h  decode check 3
Invalid Field in Command            0     02h  decode checks 1, 2, 6, 7, 9,
                                               10, 16 to 18; queue creation;
                                               features
Data Transfer Error                 0     04h  AXI error or retire on the
                                               command's data or PRP list,
                                               or on the buffer's list
Internal Error                      0     06h  walk abandoned by a reset (never
                                               posted)
Command Abort Requested             0     07h  command dropped by a reset
                                               before dispatch (never posted)
Invalid Namespace or Format         0     0Bh  decode check 4
Command Sequence Error              0     0Ch  Number of Queues after queue
                                               creation; Host Memory Buffer
                                               checks 3 and 4
Invalid SGL Segment Descriptor      0     0Dh  SGL walk
Invalid Number of SGL Descriptors   0     0Eh  SGL walk
Data SGL Length Invalid             0     0Fh  decode check 11, SGL walk
Metadata SGL Length Invalid         0     10h  metadata descriptor at MPTR
SGL Descriptor Type Invalid         0     11h  decode check 12, SGL walk,
                                               metadata descriptor at MPTR
Invalid PRP Offset                  0     13h  decode checks 13 to 15, walk,
                                               queue creation
FDP Disabled                        0     29h  decode check 8
LBA Out of Range                    0     80h  decode check 5
Completion Queue Invalid            1     00h  Create I/O SQ
Invalid Queue Identifier            1     01h  queue creation and deletion
Invalid Queue Size                  1     02h  queue creation
Invalid Interrupt Vector            1     08h  Create I/O CQ
Invalid Queue Deletion              1     0Ch  Delete I/O CQ
Feature Identifier Not Saveable     1     0Dh  Set Features Number of Queues
                                               or Host Memory Buffer with SV
Feature Not Changeable              1     0Eh  Set Features on a virtual
                                               function for FID 02h, 0Ch, 10h
Invalid Protection Information      1     81h  decode check 19
End-to-end Guard Check Error        2     82h  protection check 1
End-to-end Application Tag Check    2     83h  protection check 2
Error
End-to-end Reference Tag Check      2     84h  protection check 3
Error
=================================== ===== ==== ================================
