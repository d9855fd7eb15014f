Command decoder and tag manager
===============================

``hal_decode`` checks each fetched entry, writes its command context and
routes its tag to exactly one of four places. ``hal_tag_ctx`` owns the
1,024 tags: the free list, the slot quotas, the context copies read by the
other units and the completion join. Both are built at full size from the
``hal_pkg`` constants.

Decoder pipeline
----------------

The decoder accepts an entry and pops a tag in the same cycle, and only when
both are offered. Its first stage holds one entry, so it accepts at most one
entry every 2 cycles, which is the specified rate. A stalled route holds the
pipeline behind it.

===== ===================================================================
stage work
===== ===================================================================
1     FUSE, queue type, PSDT and opcode decode, namespace lookup, transfer
      length, page offset of PRP1, carry-save reduction of
      SLBA + NLB - NSZE and the low 33 bits of its sum, DTYPE, MO and
      MAXPIDS checks, read of the placement configuration and the
      namespace row, split of the placement identifier and its group
      compare, metadata and PI fields, MPTR alignment and the ILBRT
      compare of checks 17 to 19
2     high half of the range sum, MDTS and SGL length compares, PRP form,
      first failing check, handle compare and RUHID select, context and
      route
3     context write and placement event in its first cycle, route from the
      second cycle on until accepted
===== ===================================================================

The context write is therefore always at least one cycle ahead of the tag on
any route. No port is ready in the first cycle after reset.

Checks
------

The first failing check of an I/O command gives the status. Every status
has DNR set and is generic, except Invalid Protection Information, which is
command specific (SCT 1h). A failed command routes to ``cpl_o`` with DW0
zero. Admin commands are not checked here. hal_admin makes checks 1 and 2
for them, so that every completion of an admin CQ leaves hal_admin in
completion order.

===== ======================================================= ==========================
order condition                                               status
===== ======================================================= ==========================
1     FUSE is not 00b (in hal_admin for admin commands)       Invalid Field (02h)
2     admin SQ (index 256 or above) and PSDT is not 00b (in   Invalid Field (02h)
      hal_admin)
3     I/O opcode other than 00h, 01h, 02h, 08h, 09h, 12h or   Invalid Opcode (01h)
      1Dh
4     NSID 0, above 16, not valid or not attached, except     Invalid Namespace or
      Flush with NSID FFFFFFFFh                               Format (0Bh)
5     Read, Write or Write Zeroes with SLBA + NLB >= NSZE     LBA Out of Range (80h)
      in 66-bit arithmetic, so a wrapped sum also fails
6     transfer length above 131,072 bytes                     Invalid Field (02h)
7     Write or Write Zeroes with DTYPE other than 0 and 2, or Invalid Field (02h)
      DTYPE 2 while placement is disabled; I/O Management
      Receive or Send with MO other than 0h and 1h
8     I/O Management Receive or Send with MO 1h while         FDP Disabled (29h)
      placement is disabled
9     I/O Management Send with MO 1h and NPID + 1 above       Invalid Field (02h)
      MAXPIDS
10    PSDT is 11b, on every I/O command                       Invalid Field (02h)
11    SGL1 data block shorter than the transfer               Data SGL Length Invalid
                                                              (0Fh)
12    SGL1 of any type other than data block, segment or      SGL Descriptor Type
      last segment with subtype 0                             Invalid (11h)
13    PRP1 bits 1:0 set                                       PRP Offset Invalid (13h)
14    PRP2 not page aligned for the two-page form             PRP Offset Invalid (13h)
15    PRP2 bits 2:0 set for the list form                     PRP Offset Invalid (13h)
16    I/O Management Send with MO 1h and PSDT 01b or 10b,     Invalid Field (02h)
      with SGL1 a segment or last segment, or a data block
      at an odd address
17    metadata moves, PSDT 00b or 01b and MPTR bits 1:0 set   Invalid Field (02h)
18    metadata moves, PSDT 10b and MPTR bits 3:0 set          Invalid Field (02h)
19    Read, Write or Write Zeroes on a namespace of PI type 1 Invalid Protection
      with CDW12 bit 26 set and ILBRT (CDW14) other than      Information (81h)
      SLBA bits 31:0
===== ======================================================= ==========================

Every admin command goes to ``admin_o`` with its whole entry, whatever the
opcode. The transfer length is (NLB + 1) << LBADS for Read and Write,
(NR + 1) x 16 for Dataset Management, (NUMD + 1) x 4 for I/O Management
Receive with MO 1h and (NPID + 1) x 2 for I/O Management Send with MO 1h.
NUMD is the whole of CDW11, so a NUMD of 8000h or more gives a saturated
length that fails check 6 rather than a wrapped one. Flush, Write Zeroes and
I/O Management with any other MO move no data, so checks 11 to 16 do not
apply to them. The page size is 4096 << CC.MPS of the entry's function. MO
is CDW10 bits 7:0, NPID CDW10 bits 31:16 and DTYPE CDW12 bits 23:20.

Metadata moves between the host and the block for a Read or Write on a
namespace with metadata, unless the namespace has PI and PRACT (CDW12 bit
29) is set. Write Zeroes never moves metadata, so checks 17 and 18 apply to
Read and Write only. On a namespace of PI type 0, PRINFO (CDW12 bits 29:26)
is ignored, and check 19 does not apply to PI types 2 and 3.
``hal_decode_pi`` forms the metadata fields and the result of checks 17 to 19
in stage 1, and stage 2 applies that result after check 16.

Check 16 keeps every placement identifier of an update whole in one write
packet. The host-to-device mover cuts its packets at 512-byte host address
boundaries, so update data in SGL form must be a single data block at an
even address. A segment or last segment is refused before the walk, and
update data in PRP form already starts dword aligned because of check 13.
Receive with MO 1h and every other command accept any SGL1 address.

Forms and routes
----------------

================ ================================================ ==========
form             condition                                        route
================ ================================================ ==========
FORM_NONE        Flush or Write Zeroes                            dispatch
FORM_NONE        I/O Management Receive or Send with MO 0h        ``cpl_o``,
                                                                  success
FORM_PRP1        length <= page - (PRP1 mod page)                 dispatch
FORM_PRP2_PAGE   the rest fits in one page at PRP2                dispatch
FORM_PRP_LIST    the rest needs a list at PRP2                    walk
FORM_SGL_BLOCK   SGL1 is a data block at least as long as the     dispatch
                 transfer, and no metadata descriptor is read
FORM_SGL_WALK    SGL1 is a segment or last segment                walk
FORM_SGL_BLOCK   SGL1 is a data block, PSDT 10b and metadata      walk
                 moves
================ ================================================ ==========

A command with PSDT 10b whose metadata moves always goes to the walker,
which reads and checks the metadata descriptor at MPTR before it dispatches
the command. With a single data block in SGL1 the walker reads only that
descriptor.

The context holds the completion part (function, SQ, host SQ ID, CQ index,
CID, admin, aer), the back-end part (opcode, NSID, CDW10 to CDW13, direction,
length, placement and the copy of the namespace row) and the data part
(direction, form, MPS, length, DPTR1, DPTR2). The back-end part also holds
CDW14, CDW15 and ``pi``, the data part ``meta``, ``meta_walk`` and
``lbads``, as listed below. Write, Dataset Management and
I/O Management Send with MO 1h are host to device. Read and I/O Management
Receive with MO 1h are device to host and take the same forms and routes as
a Read.
A failed command and an admin command carry direction none and length zero.
An admin command carries FORM_PRP1 with both data pointers and MPS so that
firmware data moves can use them. The aer bit is set for an Asynchronous
Event Request on an admin SQ, whether or not it passed its checks.

===================== ========================================================
field                 value
===================== ========================================================
``be.cdw14``          CDW14 (ILBRT), every command
``be.cdw15``          CDW15 (LBAT in bits 15:0, LBATM in bits 31:16), every command
``be.pi.meta``        the namespace has metadata
``be.pi.pi_type``     PI type of the namespace
``be.pi.lbads``       LBADS of the namespace
``be.pi.meta_host``   metadata moves between the host and the block
``be.pi.mptr``        MPTR when metadata moves, else zero
``data.meta``         equal to ``be.pi.meta_host``
``data.meta_walk``    metadata moves and PSDT is 10b
``data.lbads``        equal to ``be.pi.lbads``
===================== ========================================================

The ``pi`` fields and the data part's ``meta``, ``meta_walk`` and ``lbads``
are zero for a failed command, an admin command and every opcode other than
Read, Write and Write Zeroes.

Placement
---------

The placement lookup sits in ``hal_decode_place``. In the cycle that an
entry leaves stage 1 it registers ``fdp_cfg_i`` and the namespace's row of
``fdp_rows_i``, and nothing later reads those ports, so a commit or a
configuration change lands wholly before or wholly after each command. The
checks of stage 1 read the same ports in the same cycle.

Stage 1 splits DSPEC (CDW13 bits 31:16) into the group, the top RGIF bits,
and the handle, the other 16 - RGIF bits, and compares the whole group field
with NRG. Stage 2 compares the whole handle field with the row's NPH and
selects the RUHID. A Write or Write Zeroes that passes every check then
carries ``place`` as follows.

============ ====== ============== ======== ========== =================== =====
placement    DTYPE  identifier     valid    host_pid   group, RUHID        event
============ ====== ============== ======== ========== =================== =====
disabled     0      not read       0        0          0, 0                no
enabled      0      not read       1        0          0, ``ruhid[0]``     no
enabled      2      valid          1        1          group,              no
                                                       ``ruhid[handle]``
enabled      2      invalid        1        0          0, ``ruhid[0]``     yes
============ ====== ============== ======== ========== =================== =====

Every other command carries a ``place`` of zero. The event is a one-cycle
pulse on ``fdp_evt_valid_o`` in the cycle of the context write, with the
function, the namespace index (NSID - 1) and the identifier. It has no ready
and the decoder never waits for it. The context field ``fdp`` holds NRG,
RGIF and the namespace row as read for every command, though only I/O
Management Receive and Send use it.

Free list and quotas
--------------------

After reset a counter loads tags 0 to 1,023 into the free list, which is a
FIFO in a RAM wrapper. ``tags_ready_o`` rises once the last tag is in, and
``tag_valid_o`` stays low until then. A freed tag goes to the back of the
list.

Each function's held count is its reserved plus allocated slots. A commit
adds its count, an unreserve subtracts its count, a pop leaves the count
unchanged, and a free subtracts one from the function recorded for the tag
at its context write. The headroom is

  headroom[f] = max(0, min(max[f] - held[f], 1024 - sum(held) - sum over
  g != f of max(0, min[g] - held[g])))

It is computed in three registered stages and shows a quota change 3 cycles
later. An unreserve is first registered per function, so it reaches the held
count a cycle later than a commit and shows in the headroom 4 cycles later.
A free also shows 4 cycles later, because it first reads the tag's record. A
commit shows exactly 3 cycles later, but 2 cycles later every function's
headroom is already lowered by the commit's count, which is the most that
one commit can take from any function. This lowering, a late unreserve and a
late free only make the headroom smaller. The headroom is zero until the
free list is loaded. The first stage forms min - held and max - held from
the current held counts and the changes of the cycle, summed side by side,
and registers min and max - min. The second stage takes the sign of min -
held to form each claim = max(held, min) and deficit, and adds the 16
claims. The third compares the spare count with the room and subtracts the
count of the commit of the cycle before.
``sq_busy_o[q]`` is set while SQ q has reserved or allocated slots.

Context copies
--------------

One context write updates five RAM copies, one per read port, each holding
only its reader's fields: ``hal_ctx_cpl_t`` for the completion engine,
``hal_ctx_be_t`` for the back-end port, ``hal_ctx_walk_t`` for the walker
(the data part and ``be.pi.mptr``, the address of the metadata descriptor)
and ``hal_ctx_data_t`` for the host-to-device mover and the device-to-host
chunker. The admin mover shares the walker's port and reads its data part.
A read returns its data exactly one cycle later. A read in the cycle of the write to the same
tag returns the old data. The data comes from the macro outputs late in that
cycle, so the walker and the admin mover register it before their own logic.

Completion join
---------------

A tag completed by the back end is ready when all of these hold: its
``be_cpl`` has arrived, its count of data in the pipeline (``data_inc``
minus ``data_dec``) is zero, its count of outstanding writes (``wr_issue``
minus ``wr_done``) is zero, and, for a host-to-device command with a nonzero
length, ``h2d_done`` has arrived. Every event port can fire in every cycle,
for the same tag or for different tags. The per-tag state is held in flops
because up to nine ports update it in one cycle.

======================= ===================================================
event                   meaning
======================= ===================================================
``be_cpl``              back-end completion with status and DW0
``data_inc``            first beat of a read packet of the tag accepted by
                        the back-end port
``data_dec``            last chunk of such a packet issued or dropped
``be_data_err``         read data of the tag dropped at the stream input
``dma_data_err``        host read of the tag's write data, or host write of
                        its read data, failed or retired
``wr_issue``            host write of the tag's read data issued
``wr_done``             response of that write arrived
``h2d_done``            host-to-device data of the tag finished
``pi_err``              failed protection check, with its status code
                        (``hal_pi_err_t``)
======================= ===================================================

Each event is one cycle of its valid with no ready. ``pi_err`` leaves the
readiness of its tag unchanged. It can come in any cycle from the context
write to the cycle after the tag's last other event, and in the same cycle
as other events of the tag. An assertion flags one for a tag that is already
held in the output stage.

The ready bits are registered. They are formed from the next state of the
flags and counters (a counter is zero next when it is zero and holds, or is
one and only counts down), so a ready bit rises in the cycle after the last
event of its tag. Only ``be_cpl``, ``data_dec``, ``wr_done`` and
``h2d_done`` can make a tag ready, so at most four tags become ready in one
cycle. The tag of each of these ports is registered with its ready bit from
before the event, and a tag whose ready bit has risen is written to a ready
queue. Tags that become ready in the same cycle are written in this port
order: ``be_cpl``, ``data_dec``, ``wr_done``, ``h2d_done``. A tag made ready
by two ports in one cycle is written once.

The ready queue holds 1,024 tags in four banks of 256 entries, and entry
*i* sits in bank *i* mod 4, so every bank takes at most one write per cycle.
Each bank reads the row of its entry among the four entries from the read
pointer, which holds the head of the next cycle whether or not the head is
taken now. A write to a row that is being read is forwarded to the head. A
tag is in the queue at most once, between the rise of its ready bit and its
pick, so the queue never overflows.

The head of the queue is picked when the output stage is free, one tag per
cycle. The pick clears the tag's state and reads its back-end status and
DW0 from a RAM. A tag is picked two cycles after its last event when the
queue holds no older tag, and its completion is offered one cycle later.
Joined completions therefore leave in the order in which their tags became
ready. The back end's DW0 is passed unchanged, and the status is chosen in
this order:

1. Data Transfer Error (DNR clear) when ``be_data_err`` or ``dma_data_err``
   was seen for the tag, including in the cycle it was picked.
2. The status code of the first ``pi_err`` of the tag, with status code
   type 2h (Media and Data Integrity Errors) and DNR set. The codes are 82h
   (End-to-end Guard Check Error), 83h (End-to-end Application Tag Check
   Error) and 84h (End-to-end Reference Tag Check Error). Later ``pi_err``
   events of the tag are ignored.
3. The back end's status, success included.

The first status code of each tag is kept in a RAM, written only while the
tag's protection flag is clear. A ``pi_err`` in the cycle of the pick is
taken into the output stage directly, because the RAM read of that cycle
returns the old code.

Completions from the decoder, from hal_admin and from the walker (the
offered completions) and from the join are merged in completion order into a
2-entry output FIFO, which sustains one completion per cycle. An offered
completion is stamped in the cycle it is first offered, whether or not it is
taken then, with two counts:

* the number of tags written to the ready queue up to and including that
  cycle, modulo 2,048, and
* its rank among offered completions, modulo 16. Completions first offered
  in one cycle rank in the order decoder, hal_admin, walker.

The merge counts the joined and the offered completions it has taken. The
offered completion whose rank is next is taken once the joined count has
reached its stamp, and otherwise the join's output is taken. A tag whose last
event comes in cycle *c* is written to the ready queue in cycle *c* + 1, so
it goes ahead of completions first offered in cycle *c* + 1 or later and
behind those offered in cycle *c* or earlier. At most 15 offered completions
are stamped and not yet taken (a full queue and one held offer of each
source), and at most 1,024 tags are in the ready queue or the output stage,
so the counts never alias. A source must hold its completion until it is
taken, because its rank is given when it is first offered and the merge
waits for that rank.

An offered completion that is next goes to the output FIFO in the cycle it
is first offered when no joined completion waits, no finishing event came in
the cycle before and the output FIFO has room. Any other offered completion
waits in a queue of its source, of 8 entries for the decoder and 2 for
hal_admin and the walker, and a source's ready is high while its queue has
room. The merge takes one completion per cycle and the decoder offers at
most one every 2 cycles, so the 8 entries cover a wait of 15 cycles for the
oldest waiting decoder completion. Such a wait comes from 13 joined
completions in the ready queue in the cycle of its offer, which reach the
merge two cycles later, or from a run of 26 back-to-back ``be_cpl``. A
longer wait holds the decoder until its oldest completion leaves, and the
lost cycles are not made up.

The unit test ``tags_merge_gap`` offers a completion of each source from two
cycles before to three cycles after a joined tag's last event, with the
output open or held for 8 cycles, and checks that the two leave in completion
order. In ``tags_merge_switch`` decoder and joined completions come in runs
of 1 to 4, one every 2 cycles, at each of the four phases of the joined
completions against the decoder's cycle. It checks that no decoder
completion stalls and that every completion leaves no later than an in-order
reference that takes one completion per cycle, and it reports the cycles
from the first of 400 slots to the last. With seed 1 (``make test``)
Verilator gives 795, 798, 799 and 800 cycles and the simulator 795, 798, 798
and 800, each equal to the reference. A figure other than 798 comes from the
ends of a run, where a decoder completion waits behind an earlier joined
completion that reaches the merge no sooner than it does, and the two
simulators draw different runs. ``tags_merge_rate`` checks one completion
per cycle with traffic on every route, and ``tags_merge_hold`` runs random
traffic on every route with the output stopped for long runs, so that the
ranks and the joined count wrap.

``tags_merge_burst`` offers a decoder completion every 2 cycles beside
joined completions that come in bursts with gaps of up to 63 cycles. A burst
is a run of 1 to 36 back-to-back ``be_cpl``, or one to four cycles in each
of which two to four tags finish on ``be_cpl``, ``data_dec``, ``wr_done``
and ``h2d_done``. The decoder stand-in holds an offer that is not taken, and
its later offers move with it. An in-order reference in the testbench takes
one completion per cycle in completion order. The test checks that every
completion leaves in the cycle the reference gives, that the decoder is
never held while fewer than 8 of its completions wait in the reference, and
that some decoder completion is taken into the eighth entry. It runs three
passes of 300 decoder completions and reports the cycles the decoder was
held, which come from bursts beyond the queue.

Memories
--------

==================== ============= ======================================
memory               size          ports
==================== ============= ======================================
free list            1,024 x 10 b  free or load write, pop read
tag record           1,024 x 13 b  context write, free read
completion context   1,024 x 49 b  context write, completion engine read
back-end context     1,024 x 379 b context write, back-end port read
walk context         1,024 x 229 b context write, walker read
data context (2)     1,024 x 165 b context write, one reader each
back-end result      1,024 x 47 b  ``be_cpl`` write, join read
protection status    1,024 x 8 b   ``pi_err`` write, join read
ready queue (4)      256 x 10 b    join write, join read
==================== ============= ======================================

All of them use ``hal_ram_1r1w``. The ready queue banks are small enough
that the wrapper builds them from flops. The join state (two 8-bit counters
and five flags per tag, about 21 Kbit) and the ready, held and completed bit
vectors are flops.

Assertions
----------

The decoder checks payload stability on its four routes, one route per
entry, the context write one cycle before its route and one tag per entry.
It also checks that a placement event comes with a context write, at most
once per command and only for a passed write with the default handle, that
``place`` is zero for every other command, that a completion with success
from the decoder is an I/O Management command with MO 0h, that no row
read for a command has NPH above 8, that only a walk form or a single data
block with ``meta_walk`` is walked, and that the MPTR of a context with
metadata passed checks 17 and 18.
The tag manager checks double allocation and double free, events and
completions for tags that are not held or already completed, double
completion, counter underflow and overflow in the join and the quota
counts, commits beyond the headroom given, the total held count, and that
every tag is either held or in the free list. At the merge it checks that
each source holds its completion until it is taken, that at most one
completion is taken as next, that a completion goes straight to the output
FIFO only while every source queue is empty, that the next offered
completion is at the head of its queue whenever any offered completion
waits, that the ranks given and not yet taken equal the offered completions
queued or held, and that no waiting completion's joined count has fallen
behind the merge. A parameter check confirms that the queues and held
offers fit the 16 values of a rank.
