Controller registers and queue state
====================================

``hal_ctrl`` decodes the BAR slave, holds the controller registers of the 16
functions and sequences enable, shutdown, controller reset and FLR. It
contains one ``hal_ctrl_fn`` per function. ``hal_qstate`` holds the 272 SQs
and 272 CQs, checks doorbells and keeps the pointers that the arbiter, the
fetch unit and the completion engine read. ``hal_qstate`` is built from the
package and modules below, all in ``rtl/ctrl``.

=================== ========================================================
module              contents
=================== ========================================================
hal_qstate_pkg      ring arithmetic, memory row types
hal_qstate_config   SQ and CQ configuration memories
hal_qstate_pointer  commit and land registers and their pointer sums
hal_qstate_doorbell doorbell mapping and check stage, bad doorbell event
                    FIFO, head doorbell notice
=================== ========================================================

BAR slave
---------

Address bits 17:14 select the function and bits 13:0 the offset. Address
bits 1:0 and the protection bits are ignored. The slave takes one access at a
time. AW and W are held in one register each and may arrive in either order
or together, so a write is accepted every second cycle. When a read and a
write both wait, they alternate. BRESP and RRESP are always OKAY. The ready
outputs of both modules are low while ``rst_ni`` is low and in the first
cycle after it rises.

Offsets below 1000h hold the controller registers, and the unused ones read
0 and ignore writes. Writes from 1000h to 1FFFh are doorbells, posted to
``hal_qstate`` with index (offset - 1000h) / 4 and value wdata[15:0] whatever
the byte strobes. Doorbells read 0. Accesses from 2000h to 3FFFh (MSI-X table
and PBA) go out on the msix port with the dword offset, and the BAR response
follows the msix response, which also acknowledges a write.

A doorbell is forwarded only while the function has CSTS.RDY set and is not
in a controller reset or FLR, shutdown included. Other doorbells complete
without effect and raise no event. An access to a function in FLR completes
without effect and reads 0, from the cycle ``flr_i`` rises until ``flr_done``
rises. While ``flr_done`` is high the function is accessed as a disabled one.
Register writes apply the byte strobes.

========= ========================= ==========================================
offset    register                  behaviour
========= ========================= ==========================================
0h, 4h    CAP                       ``CAP_VALUE``, read-only
8h        VS                        ``VS_VALUE``, read-only
Ch, 10h   INTMS, INTMC              read 0, writes ignored
14h       CC                        EN, CSS, MPS, AMS, SHN, IOSQES, IOCQES
1Ch       CSTS                      RDY, CFS, SHST, read-only
20h       NSSR                      reads 0, writes ignored
24h       AQA                       ASQS 11:0, ACQS 27:16
28h, 2Ch  ASQ                       bits 11:0 read 0
30h, 34h  ACQ                       bits 11:0 read 0
========= ========================= ==========================================

CC.CSS, CC.MPS, CC.AMS, AQA, ASQ and ACQ change only while CC.EN and
CSTS.RDY are both 0, judged on the values before the write. A write of
CC.SHN = 11b leaves SHN unchanged. Every register resets to 0 except CAP and
VS.

Enable
------

A function with CC.EN = 1 and CSTS.RDY = 0 that has not failed its check
requests an enable. The lowest requesting function is granted and checks its
registers in the next cycle. The check fails if CC.MPS exceeds CAP.MPSMAX,
CC.AMS is neither 000b nor 001b, CC.CSS is not 000b, or ASQS or ACQS is 0.
A failure sets CSTS.CFS and raises no event. A pass raises ``aq_cfg_valid``
for one cycle, queues ``EVT_CTRL_ENABLE``, and sets CSTS.RDY in the next
cycle. Clearing CC.EN after a failed check clears CFS at once, without a
reset sequence.

Shutdown
--------

CC.SHN = 01b or 10b while the function is ready sets SHST to 01b and stops
picks (``fn_running`` low). The type is taken when the shutdown starts. A
normal shutdown then waits until ``fn_tags_held`` equals ``fn_aer_held`` and
``fn_fetch_busy`` is low. An abrupt shutdown does not wait. ``EVT_SHUTDOWN`` is
queued with arg0 = SHN, and SHST becomes 10b on ``shn_ack_valid`` for the
function. SHST stays 10b, and the function stays stopped, until a controller
reset or FLR, even if SHN is cleared.

Controller reset and FLR
------------------------

CC.EN = 0 while the function is ready (shutting down included), or a rising
``flr_i``, starts the quiesce sequence. ``fn_quiesce`` rises in the next
cycle, ``EVT_CTRL_RESET`` or ``EVT_FLR`` is queued and one ``be_abort`` is
requested. The sequence waits until every one of these holds: the abort was
accepted, ``fn_tags_held`` is 0, ``fn_fetch_busy``, ``fn_dma_busy`` and
``fn_msix_busy`` are low, the function's events have entered the event FIFO, and no doorbell of
the function waits in the doorbell register. Function 0 also waits for
``hmb_busy_i`` to be low, because host memory buffer accesses on the host
must finish before its reset is reported. ``fn_clear`` is then high for one
cycle (cycle T).

The buffer unit takes ``fn_quiesce[0]`` as its reset, so it starts no access
while it waits. A reset of another function does not look at
``hmb_busy_i``. The unit test ``ctrl_hmb_busy`` holds ``hmb_busy_i`` high
through a controller reset and an FLR of function 0 and through a controller
reset of another function.

In cycle T + 4 the reset is reported: CSTS.RDY, CFS and SHST read 0, and
``fn_quiesce`` falls. A controller reset keeps CC as written. An FLR resets
every register of the function and raises ``flr_done`` until ``flr_i``
falls. ``fn_flr`` is high from the cycle after ``flr_i`` rises until
``flr_done`` falls, so it is high at ``fn_clear``. A CC.EN = 1 written while
``flr_done`` is high is kept in CC, and the enable starts after ``flr_i``
falls.

A CC.EN = 1 written during a controller reset is kept in CC. The enable then
starts in cycle T + 4 and CSTS.RDY rises two cycles later, so the host sees
RDY low for at least two cycles. An FLR that arrives during a controller
reset joins it: the FLR event is queued and no second abort is sent. An FLR
that arrives between ``fn_clear`` and T + 4 runs a new sequence. An FLR
that arrives in the one cycle of the enable check is taken in the next cycle.

``fetch_fatal`` or ``cq_fatal`` sets CSTS.CFS of a function that is ready
or in a controller reset and queues ``EVT_FATAL_FETCH`` or
``EVT_FATAL_CQ_WRITE``. Otherwise it is ignored. ``fn_running`` is high while
the function is ready and enabled with SHN = 00b, CFS clear, no reset under
way, and ``pcie_bme`` set (registered once).

Events
------

Each function keeps one pending bit per event kind and sends its kinds in
the order enable, fetch fatal, CQ fatal, shutdown, reset, FLR. A round-robin
arbiter over the functions pushes one event per cycle into a 4-entry FIFO in
front of ``evt_o``. A second fatal event of one kind that is still pending
merges with it. Aborts are granted round robin into a register that holds
``be_abort_valid`` until it is accepted.

Queue state
-----------

Pointers, sizes, functions, CQ indices, priorities and flags are flops. The
SQ base with the host queue ID and the CQ base with vector and interrupt
enable are two 272-entry memories behind ``hal_ram_1r1w``, written at create
and read by the ``arb_rd`` and ``cq_rd`` ports. ``aq_cfg`` is registered
and creates SQ and CQ 256 + f one cycle later. ``qop_ready`` is low in the
cycle of ``aq_cfg_valid`` and in the next one, and otherwise high.

A queue operation is registered when it is accepted and takes effect in the
next cycle. An operation accepted in cycle A therefore shows in the valid,
stopped and attached outputs from cycle A + 2, and the detach of a deleted SQ
from cycle A + 3. A ``fn_clear`` of the operation's function in cycle A or
A + 1 leaves none of its effect.

============= ==============================================================
operation     effect
============= ==============================================================
aq_cfg        SQ 256 + f (urgent, host ID 0, CQ 256 + f) and CQ 256 + f
              (interrupts on, vector ``vec_base``, phase 1, attached 1)
CREATE_SQ     pointers 0, valid, attached count of its CQ + 1
CREATE_CQ     pointers 0, phase 1, valid
STOP_SQ       stopped, so not ready
DELETE_SQ     valid and stopped cleared, attached count of its CQ - 1 one
              cycle later
DELETE_CQ     valid cleared
fn_clear      every queue of the function invalid, its attached counts 0
commit        fetch pointer + count, with wrap
land          head + count, with wrap
cq_wr         CQ tail and phase written
============= ==============================================================

A commit or land is registered in its cycle, together with the SQ's pointer
and size, and the sum is written into the pointer in the next cycle. A
second commit or land of the same SQ in that cycle starts from the sum.

``cq_space`` and the valid, stopped and attached outputs are registered from
the next-state values. ``sq_ready`` takes valid, stopped and create from the
next-state values and compares the fetch pointer being written with the
registered tail, so it follows a commit or a tail doorbell one cycle later
than those outputs. A stale ready can only cost the arbiter an abandoned
selection.

The read ports return, one cycle later, the state of the request cycle
including that cycle's land, doorbell and CQ write. The sum of a land of the
request cycle is selected at the port output, and ``arb_rd`` keeps it after
that cycle. A commit of the request cycle is left out of ``arb_rd``, because
the arbiter makes every commit and forwards its own fetch pointer, and the
commit sum would otherwise lead into the arbiter's count stage. An SQ or CQ
that is not valid in the request cycle reads base, host queue ID, vector and
interrupt enable as 0, because the memories are not reset. ``fn_has_ioq``
comes from a count of valid pool queues per function.

Parameters
----------

``hal_qstate`` is sized by two parameters, which its submodules take from it.
``hal_top`` uses the defaults.

=============== ============================ ===================================
parameter       default                      meaning
=============== ============================ ===================================
``POOL_QUEUES`` ``NUM_POOL_QUEUES`` (256)    pool SQs and CQs, indices 0 to
                                             ``POOL_QUEUES`` - 1
``QUEUES``      ``POOL_QUEUES`` + ``NUM_FN`` SQs and CQs held, admin queue of
                (272)                        function f at ``POOL_QUEUES`` + f
=============== ============================ ===================================

``QUEUES`` must equal ``POOL_QUEUES`` + ``NUM_FN`` and fit in ``QIDX_W``
bits. At a smaller size the per-queue port vectors have ``QUEUES`` bits,
queue indices keep ``QIDX_W`` bits, the configuration memories have
``QUEUES`` rows, and an index of ``QUEUES`` or more reads as a queue that is
not valid. The layout takes ``hal_qstate`` at a reduced size, with
``POOL_QUEUES`` = 64 and ``QUEUES`` = 80, because at full size the detailed
router ran out of memory. The reduced size has been linted and synthesized.
No test simulates it, because the unit testbench and the top-level tests use
the queue indices of the full size.

Doorbells
---------

A doorbell is mapped in the cycle it is taken and checked in the next cycle
against the registered state. Index 2q names SQ q and index 2q + 1 names CQ
q. Host queue 0 is queue 256 + f, and a host queue q up to the granted count
is pool queue base + q - 1. That state
includes every land and CQ write up to the cycle the doorbell was taken, so
a land in the same cycle as the doorbell counts and a land one cycle later
does not. With E = size + 1:

======================= ======================================================
reason                  condition, checked in this order
======================= ======================================================
``DB_NO_QUEUE``         q beyond the grant, queue not valid, or owned by
                        another function
``DB_TAIL_RANGE``,      value > size (wdata[15:12] set included)
``DB_HEAD_RANGE``
``DB_TAIL_LAPS``        (new - head) mod E < (tail - head) mod E
``DB_HEAD_BEYOND_TAIL`` (new - head) mod E > (tail - head) mod E
======================= ======================================================

The modulo compares are made as ring interval tests on the raw pointers. A
bad doorbell is dropped and pushes ``EVT_BAD_DOORBELL`` with the reason,
function, arg0 = index and arg1 = value through a register into an 8-entry
FIFO. ``db_ready`` is low while that FIFO has no room for the doorbells in
the check stage and the register and a new one. A good head doorbell writes
the head, and ``cq_head_db`` is high in the next cycle, the first in which
``cq_rd`` and ``cq_space`` show the new head.

Assertions
----------

Both modules assert that their handshake outputs have no X on valid and a
stable payload until accepted, that no FIFO overflows, that one enable is
checked at a time, that ``fn_clear`` lasts one cycle inside ``fn_quiesce``
and that no event bit is lost. ``hal_ctrl`` asserts that function 0 is
cleared only after a cycle with ``hmb_busy_i`` low. ``hal_qstate_pointer``
also asserts that a commit never passes the tail and a land never passes the
fetch pointer, and
``hal_qstate`` that a CQ write never fills its ring, a detach never takes an
attached count below 0, and ``fn_has_ioq`` matches the valid queues.
