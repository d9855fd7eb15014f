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
              +------v----------v--------------------v--+ +-v--------+
              |                   dma                   | | be_port  |
              +--------------------+--------------------+ +----+-----+
                                   |                           |
                            host AXI4 master            back-end ports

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
hal_sq_fetch    fetch reads, 256-entry prefetch memory, in-order delivery per SQ
hal_decode      opcode, namespace, LBA range, size and data pointer checks,
                context write and routing
hal_tag_ctx     free list, quotas and reservations, command context copies,
                completion join
hal_prp_sgl     PRP and SGL walking into segment slots, host-to-device mover,
                device-to-host chunker and staging, admin data moves
hal_dma         AXI4 master, 128 read slots with a landing buffer, write path
hal_be_port     command dispatch, completion intake, both data streams, merge of
                status data, translation of update identifiers
hal_cq          CQ posting pipeline, park lists, SQ head reporting
hal_msix        MSI-X table and PBA, coalescing, masking
hal_admin       queue create and delete, feature dispatch, firmware mailbox,
                event FIFO and firmware register file
hal_features    current, default and saved feature values
hal_power       tick prescaler, power states, power manager handshake, thermal
                stages and SMART counters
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
                                in SQ order.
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

Completion join
~~~~~~~~~~~~~~~

A command that was dispatched to the back end completes when all of these
hold: the back end has completed it (``be_cpl`` from be_port), its count of
data in the pipeline is zero, its count of outstanding host writes is zero,
and, for a host-to-device command, its last chunk has been sent or discarded
and it has left its function's write-data list (``h2d_done``). The status is
Data Transfer Error when any data error was reported for the tag, otherwise
the back end's status.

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
h2d_done           the tag's host-to-device data is finished
================== ============================================================

After a back-end error on a host-to-device command, be_port sends
``h2d_abort`` to prp_sgl, which discards the chunks not yet started, returns
their credits to its own count and then reports ``h2d_done``.

Host DMA clients
~~~~~~~~~~~~~~~~

Read clients are SQ fetch, walker, host-to-device data and admin data. Write
clients are CQ entries, MSI-X messages, device-to-host data and admin data.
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
