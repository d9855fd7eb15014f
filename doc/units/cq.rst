Completion engine and MSI-X
===========================

Completion engine (hal_cq)
--------------------------

The engine is split along its pipeline. ``hal_cq_post`` selects jobs, keeps
the park lists and runs stages S0 to S3. ``hal_cq_store`` holds what follows
a commit: the entry writes and their order per function, the write responses,
the retire lists with the slot of every post, and the interrupt and drop
FIFOs. ``hal_cq`` only
connects the two, and the types they share are in ``hal_cq_pkg``.

The engine takes one job per cycle into a four-stage pipeline. A job is a new
completion from ``cpl``, the head of a park list (a drain) or a retired entry
that is written again (a rewrite). Rewrites go first, and drains and new
completions alternate when both wait, so a completion is accepted at least
every second cycle.

===== ===========================================================================
stage action
===== ===========================================================================
S0    select the job, read its context (``ctx_rd``), pop a park or retire list
S1    read the CQ state (``cq_rd``) and the landed SQ head (``sqhd_rd``)
S2    full check and decision: post, rewrite, park or drop
S3    commit: ``cq_wr``, entry write request, list append or tag drop
===== ===========================================================================

The full check in S2 uses the tail and phase of a post to the same CQ in S3,
which the state read in S1 cannot see yet. A read in the cycle of a
``cq_wr`` already carries it, so S3 is the only bypass. A CQ is full when
(tail + 1) mod (size + 1) equals head. The head may be older than the last
doorbell, which can only make the CQ look fuller.

A new completion parks when its function's bus master enable is clear, when
its function is held (below), when its CQ is full, or when its CQ has parked
entries. Parked entries include one
being appended in S3 and one just popped in S1, so a later completion never
overtakes a parked one. Park lists are linked through the tags with one list
per CQ. Head and tail pointers are flops and the next pointers a 1,024-entry
memory.

Draining is a level condition. A CQ is a drain candidate while its list is
not empty, ``cq_space`` is set and its function's bus master enable is set
and the function is not held, or while its function is quiesced. The
condition counts from the cycle after the list fills. A ``hal_rr_arb_staged``
arbiter in groups of 16 CQs registers one candidate per group, round robin
inside the group, and in the next cycle grants one of them, round robin over
the groups, into a pick register. A CQ has at most one drain in flight and
is blocked until one cycle after its drain commits, when ``cq_space`` shows
the new tail. The block is taken off the candidates one cycle before the
grant, so the drain in S3 blocks its CQ in the cycle it commits and the
candidate read in the next cycle sees the new space. A drain
therefore never finds its CQ full, and a head doorbell that lands while a
completion is between its head read and its append is seen on the next cycle
(``cq_head_db`` is only used for coverage). A drain whose bus master enable
falls before S2 is posted anyway and comes back retired.

A post writes the 16-byte entry as one beat at ``base + 16 x tail`` with the
tag as cookie. The entry is repeated in all four 16-byte lanes and the
strobes select one. DW1 is 0, SQID is the host queue ID and SQHD the landed
head read in S1. The write response is handled as follows.

============ ====================================================================
response     action
============ ====================================================================
DMA_OK       free the tag, send ``irq`` unless the function is quiesced
DMA_ERROR    free the tag, ``fatal`` for the function, no ``irq``
DMA_RETIRED  keep the tag on its function's retire list; it is written again to
             the same slot with the same content once bus master enable is set,
             or freed if the function is quiesced
============ ====================================================================

A function is held from a cycle in which its bus master enable is clear or it
is quiesced until every entry it posted is answered with DMA_OK or DMA_ERROR,
dropped, or the function is cleared. ``hal_cq_store`` counts these entries
per function. A retired entry stays counted until it is written again, so
while it waits no later entry of its CQ is posted or drained.

Entries already past S3 when bus master enable falls are kept in order by
number. ``hal_cq_store`` numbers the posts of each function and keeps the
number of the entry due next. The DMA retires a request whose function has
bus master enable clear or is quiesced in the cycle it is accepted, so the
store knows at acceptance whether the entry is written and only then moves
on to the next number. The entry at the head of the entry FIFO moves into an
issue register, where its turn is worked out as it moves up, so the request
valid comes from flops. A request is issued only for the entry that is due.
An entry in the issue register whose turn has not come, because an earlier
one was retired, is answered as retired without a bus request, in a cycle
without a DMA response, and joins the retire list. A rewrite that comes round
ahead of its turn is sent round again, so after a clear of any length every
entry of a function reaches the host once and in the order it was posted.

A job of a quiesced function is dropped in S2 and its tag freed, which covers
new completions, parked entries (drained while quiesced) and retired entries.
Freed tags from write responses go first, drops wait in a four-entry FIFO.
``fn_clear`` empties the function's retire list, and its park lists are
already empty by then.

A job enters S0 only if the entry FIFO (4), the drop FIFO (4) and the
interrupt FIFO (64) have room for every job in flight, counting writes not
yet answered against the interrupt FIFO. So at most 64 entry writes are
outstanding, and no stage ever stalls.

============================= ===== ======= ===============================
memory                        depth width   contents
============================= ===== ======= ===============================
park next pointers            1,024 10      next tag in a CQ's park list
retire next pointers          1,024 10      next tag in a function's list
payload                       1,024 47      status and DW0, written at accept
slot                          1,024 35      slot, phase, SQHD and number of a
                                            post
notice                        1,024 23      function, CQ, vector, IEN
============================= ===== ======= ===============================

Directed tests in ``dv/unit/cq`` take completions and land head doorbells in
chosen cycles, and check at the ports which cycle each CQ state read fell in.

========================== ===================================================
test                       case
========================== ===================================================
``cq_post_gap_of_one``     three completions to one CQ, gaps of 0 to 3 cycles
``cq_park_order``          D finds a CQ full, E reads the doorbell's new head
``cq_head_db_during_park`` doorbell from 3 cycles before to 7 after a head read
``cq_drain_finds_full``    two wait on a full CQ of 2 and one slot is freed
``cq_irq_after_write_ack`` interrupt-driven host, writes answered out of order
``cq_bme_rewrite_order``   two completions from 3 cycles before to 7 after bus
                           master enable returns to three waiting entries
``cq_bme_short_clear``     bus master enable of function 1 or 3 cleared for 1,
                           2, 3 or 5 cycles at random points under load
========================== ===================================================

MSI-X (hal_msix)
----------------

The table holds 272 entries of address and data in a memory, cleared in the
272 cycles after reset. BAR accesses wait until then. Mask bits, pending
messages and each vector's function are flops. Masks reset to 1.

BAR accesses answer two cycles after acceptance. Dword d of function f's
entry v is at 2000h + 16v + 4d for v below the vector count, global vector
``vec_base + v``. Other entries read 0 and ignore writes. Address and data
writes are merged with the byte strobes. Vector control reads the mask in bit
0 and is written with strobe 0. PBA dword k at 3800h + 4k shows the vectors
32k to 32k + 31 of the function and is read only. A table write is held
while a message is between its final check and the DMA, so a mask written by
the host holds for every later message.

An interrupt event with IEN clear is ignored. It fires its vector at once
when the CQ is an admin CQ, the vector's CD bit is set, or THR or TIME of the
function's Interrupt Coalescing value is 0. Otherwise the vector's count
rises and, on its first entry, a deadline of now + 100 x TIME us is stored,
where now is the microsecond count. The vector fires when the count reaches
THR + 1. A sweep reads one deadline per cycle and fires a vector whose
deadline has passed, so a vector fires between 1 us before and 0.8 us after
TIME x 100 us from its first entry, with 360 cycles per microsecond. Firing
early is allowed because the aggregation time is a maximum delay.
Any fire clears the count.

A fired vector owes a message. A message is picked among owed vectors that
are unmasked with MSI-X enabled, the function not masked, bus master enable
set and the function not quiesced. The pick is a ``hal_rr_arb_staged``
arbiter in groups of 16 vectors. It registers one candidate per group, round
robin inside the group, and in the next cycle grants one of them, round robin
over the groups. A granted candidate is taken only if its vector still owes a
message and is still unblocked in the cycle of the grant, so a vector that
was dropped, blocked or picked after its candidate was registered is not
taken. With nothing else waiting, the table is read three cycles after the
vector fires. The table entry is read and checked again
before it goes to the DMA, and a vector blocked by then owes it again. The
PBA shows owed vectors that are blocked. The 4-byte message is repeated in
every dword lane.

============ ====================================================================
response     action
============ ====================================================================
DMA_OK       none
DMA_RETIRED  the vector owes its message again, unless its function is
             quiesced, in which case the message is dropped
DMA_ERROR    ``EVT_MSIX_WRITE_ERROR`` with arg0 the global vector
============ ====================================================================

The cookie carries the vector. At most 32 messages are outstanding so that
every error fits the event FIFO, which leaves through a register.

While ``fn_quiesce`` of a function is set, its interrupt events are ignored,
and the owed messages and aggregation of every vector whose last event came
from that function are dropped. In the cycle of an event, the event's own
function is taken as the vector's, so that the first event of a vector is not
dropped by a reset of function 0, the owner that every vector holds after
reset. A message of the function that is checked or waiting for the DMA is
dropped too, except one whose request the DMA has already seen, which stays
until it is taken. The DMA retires that request,
and the retire response drops it. The arbiter sees a quiesce one cycle after
it is raised, and a message it picks in that cycle is dropped at the check.

The output queue of two messages, the message beats and the busy count of
each function are in ``hal_msix_send``. A message behind the head is marked
dropped in the cycle after its function's quiesce is seen, and it leaves
without a request when it reaches the head, even if the reset has ended by
then. ``fn_busy[f]`` is high while a message of function f that is not
marked dropped waits in the output queue. The controller holds the end of a
reset of f until it is low, so a request shown to a stalled DMA is taken, and
retired, while f is still quiesced. Once the DMA has taken a request, its own
busy count for f covers it until the response.

``fn_clear`` drops the owed messages and coalescing state of the function's
vectors by its grant and, with ``fn_flr``, sets their mask bits. The grant is
read in the cycle of the pulse, the vector range is registered and then
decoded into a registered vector set, so the state is dropped at the end of
the second cycle after the pulse. This is one cycle before ``hal_ctrl``
reports the reset, while ``fn_quiesce`` is still high. Functions cleared in
the same cycle are handled one per cycle by their vector grant, each one cycle
after the previous one.

Limits
------

The DMA must answer every message of a quiesced function before the quiesce
ends, because a retire answered after it makes the message owed again. The
DMA counts these requests among the function's outstanding writes, which the
quiesce waits for. While the host write channel stalls, a reset of a function
whose message has been shown to the DMA cannot end.

Only the first two of the functions cleared in the same cycle are dropped by
the time ``hal_ctrl`` reports their reset. A third or later one is dropped up to
n + 1 cycles after the pulse for n such functions. The function is idle by
then, so only its mask bits after an FLR and the messages owed by vectors of
its grant whose last event came from another function are late.
