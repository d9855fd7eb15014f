Admin, features and power
=========================

``hal_admin`` executes the queue management commands, dispatches Get and Set
Features, and holds the firmware slave with its register file, mailbox and
event FIFO. ``hal_features`` executes Get and Set Features against the
feature values and ``hal_power`` runs the ticks, power states and thermal
stages. The admin unit is split into the modules below, all in
``rtl/admin``.

=================== ===========================================================
module              contents
=================== ===========================================================
hal_admin_fw_if     AXI4-Lite slave, address decode, feature, power,
                    placement and buffer buses
hal_admin_cfg       global, per-function, namespace and power state registers
hal_admin_cmd       admin command sequencer, the delete slots and the
                    hand-over of Set Features 0Dh
hal_admin_mbx       mailbox command FIFO, tag table, completion merge
hal_admin_move      data move engine, mailbox data buffer, APST and buffer
                    attributes routing
hal_admin_evt       event FIFO
hal_features_apst   APST tables and staging buffer
hal_features_ivc    per-vector current and saved CD bits of Interrupt Vector
                    Configuration, their saved-valid bits and their load
hal_features_device Power Management, APST enable and HCTM values of function
                    0, and the power state requests of a set or a load
hal_features_store  current, default and saved values of Arbitration,
                    Volatile Write Cache and Interrupt Coalescing, the IVC
                    default, the Number of Queues value and the saved-valid
                    bits of each function
hal_power_thermal   thermal stage, pick budget, SMART counters
=================== ===========================================================

Firmware slave
--------------

The slave holds one write (address and data) and one read. Accesses are served
one at a time, a waiting read and a waiting write alternate, and byte strobes
are ignored, so every write is a whole dword. The answer times are given in
the interface specification (section Firmware slave). A completion write that
names a held tag is answered once the mailbox has released the tag and its
completion has entered the 2-entry completion FIFO, and one that names another
tag once the lookup has found it free. Unmapped addresses read as zero.
Accesses to the features, power, placement and buffer regions go out on
``feat_reg_o``, ``pwr_reg_o``, ``fdp_reg_o`` and ``hmb_reg_o`` for one cycle,
with the address relative to the region, and the read data is taken in the
next cycle. Registers that the interface specification does not list are given
here.

========= ====================== ====== =======================================
offset    name                   access fields
========= ====================== ====== =======================================
000Ch     FW_CFG_ERROR           RW1C   see the table below
0608h     FW_NS_FORMAT, ns n + 1 RW     LBADS [3:0] (9 or 12), META [4] (8
                                        bytes of metadata per block), PI
                                        type [9:8] (0 none, 1, 2, 3), valid
                                        [31], at 0608h + 10h x n
0800h+38h VWC current, per fn    RO     bit 0 WCE of the function
2100h     FW_EVT_STATUS          RW     count [5:0], overflow [31], writing
                                        bit 31 clears the overflow flag
2104h     FW_EVT_DW0             RO     kind [7:0], reason [15:8], fn [19:16]
2110h     event arg0             RO     arg0 [15:0] of the head event
========= ====================== ====== =======================================

FW_ID reads 4841_4C01h. After reset every grant is empty, ``tag_max`` is
1,024, ``seg_max`` is 64, the minimums are 0, every weight is 1, the
namespaces are invalid, FW_US_PRESCALE is 359 and all other registers are 0.

A grant, quota or namespace format write is checked in the cycle after it
arrives and is applied in the next one. A rejected write changes nothing and sets every bit
that applies.

=== ===========================================================================
bit rejected write
=== ===========================================================================
0   SQ, CQ or vector grant that overlaps another function's grant of that kind
1   grant past 256 queues or 272 vectors, tag maximum above 1,024, segment
    maximum above 64
2   grant change of a function whose status shows ``en`` or ``rdy``
3   tag minimums summing above 1,024
4   tag minimum above the tag maximum
5   segment minimums summing above 64
6   segment minimum above the segment maximum
7   mailbox completion of a tag that firmware does not hold (no CQ entry)
8   placement region write rejected by ``hal_fdp`` (``fdp_cfg_error_i``)
9   buffer region write rejected by ``hal_hmb`` (``hmb_cfg_error_i``)
10  FW_NS_FORMAT write with a PI type other than 0 and META clear
=== ===========================================================================

A rejected FW_NS_FORMAT write leaves the whole row unchanged, and a read
returns the row as written. Firmware changes a row only while no command of
that namespace is in flight, which the block does not check.

Admin commands
--------------

``hal_admin_cmd`` takes one command at a time. It registers the decoded
fields, checks them against the grant and the queue state in the next cycle,
and then issues a queue operation, a feature request, a data move or a
mailbox push. A FUSE or PSDT other than 0 fails with Invalid Field in
Command ahead of the command's other checks, and such a command reaches
neither firmware nor the buffer unit. The unit test ``admin_field_checks``
sends Create I/O CQ and SQ, Identify, Asynchronous Event Request, Get
Features Arbitration and a Host Memory Buffer Set Features with each nonzero
FUSE and PSDT, and checks the status and that no queue operation, buffer
set, mailbox entry or held event request results. The PRP1 alignment of a
queue creation is checked against the page size of ``cc_mps[fn]``, which the
controller keeps stable while the function is enabled. A command of a
function whose ``fn_quiesce`` is set completes at once with Command Abort
Requested, ahead of every other check. The valid bits of a created or
deleted queue must change within four cycles of the accepted queue
operation, because the next command is checked after that.

Delete I/O SQ sends ``QOP_STOP_SQ`` and parks the command in one of eight
delete slots. A slot waits 15 cycles for picks of the stopped SQ that were
already in the arbiter, then for ``sq_busy`` to clear, and the sequencer then
sends ``QOP_DELETE_SQ`` and the completion ahead of any new command. A second
Delete of a parked SQ fails with Invalid Queue Identifier. When all slots are
busy, a further Delete waits while the sequencer keeps draining slots.

Set Features APST first moves the 256-byte buffer from the host into the
staging buffer and then sends the request. A failed move completes the
command with Data Transfer Error. A successful Get Features APST with SEL 0
to 2 moves the staging buffer to the host after the response.

Set Features 0Dh is checked here for the function (Invalid Field in Command
on a virtual function) and for SV (Feature Identifier Not Saveable), and then
handed to ``hal_hmb`` on ``hmb_set_*`` with the tag and the fields of CDW11
to CDW15. The sequencer does not wait for the answer, because an enable reads
the host's list and a disable waits for firmware, and takes the next command
at once. ``hal_hmb`` answers each set once on ``hmb_done_*``, and the answer
joins the completion merge below with DW0 0.

A successful Get Features 0Dh moves the 4 KiB attributes data to the host
after the response, for SEL 0 to 3. The attributes are sampled from
``hmb_attr_i`` in the cycle in which ``hal_features`` forms DW0, so the data
and DW0 describe the same buffer. Row 0 holds HSIZE, the list address with
bits 3:0 clear and HMDLEC in bytes 0 to 15, and every other byte is zero.
SEL 1 and 2 move zeros and SEL 3 moves the data of SEL 0. Note that Get
Features APST with SEL 3 moves no data. Get and Set Features of every other
FID, and every other opcode, go to the mailbox.

Mailbox and data moves
----------------------

The command FIFO holds 16 entries. A push also writes the tag table (1,024
entries of held, AER and function) so that a completion or move names only a
tag. The table is cleared in the 1,024 cycles after reset and no command
enters the mailbox before then. A completion write looks up the tag, frees
it, decrements ``fn_aer_held`` for an AER and queues the completion. The
2-entry completion FIFO takes firmware completions, buffer answers and
sequencer completions in the order in which each was first offered, however
long the FIFO stays full, and offers made in the same cycle in that order of
sources. Three registered bits record which source of each pair has waited
longer. A firmware completion is offered in the fourth cycle after its
status write is taken, later while a push or the clear after reset holds the
tag table, so a block completion offered in between is queued first. The
write is answered when the completion is queued. A buffer answer with
``drop`` set comes only while function 0 is quiesced, and is queued with
Command Abort Requested, so the CQ unit frees the tag without posting it, as
it does for the mailbox commands of a function in reset.

One move runs at a time, firmware's or the sequencer's. A write of
FW_MOVE_CONTROL while firmware's move is busy is ignored. A firmware move is
refused, with done and error set, when its tag is not held, its function is
quiesced, its length is 0 or above 4,096, it runs past the buffer, or offset
plus length exceeds FW_MOVE_TOTAL. During a move of ``MOVE_BUF_APST`` the
``buf_rd`` and ``buf_wr`` ports reach the staging buffer, rows 0 to 3. The
mover must not read and write the buffer in the same cycle. Firmware buffer
accesses use the cycles that the mover leaves free. A firmware write is a
read-modify-write of the row, so firmware must not write rows that a running
move from the host fills.

Events
------

The FIFO holds 32 events. The sources are served round robin and a served
event is always taken, so ``evt_ready`` is the grant. An event that arrives
while the FIFO is full is dropped and sets the overflow flag, except that
placement and buffer events wait for room. A lost buffer event would leave
its Set Features 0Dh without an answer.

Features
--------

Function f's block is at 0800h + 40h x f, with the values in CDW11 format.
The device-wide features (Power Management, APST, HCTM) live in function 0's
block only, their offsets read as zero in other blocks and their saved-valid
bits are held for function 0 only. The current APST table at 0F00h is read
only. The IVC default of a function is bit 16 of FW_FEAT_IVC_DEFAULT. The
saved CD bits (0C00h) and their saved-valid bits (0C40h) are kept per global
vector, bit v mod 32 of dword v / 32, and bit 9 of FW_FEAT_SAVED_VALID is
reserved. Only ``rst_ni`` clears the saved values and saved-valid bits.

Requests take three cycles and the next one is taken when the save event of
the last one has left. Firmware writes in the cycle of a Set are applied
first, so the Set wins. The checks of a Set run in this order: Feature Not
Changeable (device-wide FID on a virtual function), Feature Identifier Not
Saveable, Invalid Field in Command, Command Sequence Error. SEL 3 returns 5h
except 4h for Number of Queues and Host Memory Buffer, 1h for a device-wide
FID on a virtual function, and 1h for Volatile Write Cache when no cache is
present. Get Features 0Dh on a virtual function fails with Invalid Field in
Command for every SEL. On function 0, SEL 0 returns EHM, MR and HMNARE of
``hmb_attr_i`` in bits 0 to 2, and SEL 1 and 2 return 0. A Set of
APST with an enabled entry (nonzero ITPT) whose ITPS is above NPSS fails with
Invalid Field in Command, and the HCTM range is not checked against Identify
limits because those are firmware's. Number of Queues reports 0 for a kind
with an empty grant. DW0 of a Set is 0 except for Number of Queues. The save
event carries the FID in arg0 and, for IVC, the global vector in arg1.

The current values of a function are loaded from the saved value, or from
the default when nothing is saved, at every enable and at every
``fn_clear[f]``. The enable is ``enable_valid_i`` with ``enable_fn_i``, the
pulse with which the controller unit passes the admin queue configuration of
an accepted enable (``aq_cfg_valid``), one cycle before CSTS.RDY is set. An
enable that sets CSTS.CFS loads nothing. The pulse is registered, so an
enable loads the values one cycle later than a clear, which loads them in the
next cycle. A clear also returns the Number of Queues value to the grant. The
IVC bits of f's vectors load one function per cycle, each vector from its
saved bit when its saved-valid bit is set and otherwise from the function's
default, so they are correct two cycles after a clear pulse, or three after
an enable pulse, when one function loads. A load of function 0 also loads the
device-wide values and requests the loaded power state from the power unit.
Assertions check that no Set of a function is executed while it loads, which
holds because a function has no admin command in flight while it is disabled
or in reset. The staging read port returns the row given in the previous
cycle.

Power and thermal
-----------------

The millisecond tick counts 1,000 microsecond ticks and the idle time is
kept to the microsecond, so an APST transition becomes due exactly ITPT ms
after the idle condition began or after the last acknowledged change. The
device is idle when every function holds only AERs and no running function
has a ready SQ. With no request pending, a host request is issued first,
then a wake, then an autonomous transition. A host request that arrives
while another request is pending waits for its acknowledge. A host request of
the state the device is already in is dropped without a handshake or an
event, which is the usual case when a reset of function 0 reloads its
Power Management value. ``pick_allow``
is low in a non-operational state, while one is requested, and while the
pick budget of the current microsecond is spent.

A non-operational state, host-requested or autonomous, is requested only
while the buffer is closed. When one is due, ``hmb_close_o`` rises, and the
request is issued in the first cycle in which both ``hmb_close_o`` and
``hmb_closed_i`` are high. When ``hal_hmb`` closes at once, ``pm_req_o``
therefore rises two cycles after the state became due. Meanwhile a wake, a
host request of an operational state and an autonomous transition to an
operational state are issued without waiting, so the device stays in its
operational state if the buffer never closes. ``hmb_close_o`` stays high
until the acknowledge of the operational state that ends the stay, and falls
earlier only when the due request goes away before it was issued, for
example when the device stops being idle. Buffer accesses hold no tags, so
they neither wake the device nor count against idleness.

The budget counts committed picks and restarts at each microsecond tick. The
arbiter starts its next selection while a formed pick waits for the fetch, so
while ``pick_held`` (the arbiter's ``pick_valid_o``) is high ``pick_allow``
also leaves room for that pick. A microsecond in stage 1 or 2 therefore
commits at most the stage's ``FW_THROTTLE`` rate, and exactly that rate when
SQs are backlogged and the fetch keeps up.

==================== ======= =================================================
register (1000h+)    access  fields
==================== ======= =================================================
FW_PWR_STATE         RO      device PS [4:0], requested PS [12:8], request
                             pending [16], idle [17], picks allowed [18]
FW_PWR_THERMAL_STAGE RO      stage [1:0]
FW_PWR_TMT1_COUNT,   RW      transitions into stage 1 or 2, saturating, any
FW_PWR_TMT2_COUNT            write clears
FW_PWR_TMT1_TIME,    RW      whole seconds in stage 1 or 2, saturating, any
FW_PWR_TMT2_TIME             write clears
FW_PWR_LAST_TEMP     RO      last sample [15:0], a sample was seen [31]
==================== ======= =================================================

The stage is recomputed from the last sample whenever HCTM changes. The
millisecond remainder of each stage's time is kept across exits.
EVT_POWER_STATE has reason 0 (host), 1 (autonomous) or 2 (wake), arg0 the new
state and arg1 the old one. EVT_THERMAL_STAGE has arg0 the new stage and arg1
the temperature. One event of each kind can wait, and a newer one replaces
it.

Memories
--------

================== ============= ==============================================
memory             wrapper       use
================== ============= ==============================================
mailbox FIFO       hal_fifo      16 x 526 b, RAM inside the FIFO
tag table          hal_ram_1p    1,024 x 6 b
mailbox buffer     hal_ram_1r1w  64 x 512 b
APST tables        flops         default, saved, current and staging, 2,048 b
================== ============= ==============================================
