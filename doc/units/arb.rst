Arbiter and SQ fetch
====================

``hal_arb`` picks the next submission queue and the number of entries to
fetch from it. ``hal_sq_fetch`` turns each committed pick into host reads,
lands the entries in the prefetch memory and delivers them to ``hal_decode``
in submission order per SQ, taking the functions in turn.

``hal_arb`` is built from the package and modules below, all in ``rtl/arb``.
It keeps the ready vectors, the headroom caps and stages 2 to 5 itself.

=============== ==========================================================
module          contents
=============== ==========================================================
hal_arb_pkg     slot, count and credit types, weight functions
hal_arb_fn      stage 1 with its registered inputs, the class, lane,
                credit and slice bounds of every function, the function
                pick and the selection registers, and the turn and lane
                state
hal_arb_credit  function and class credits, the credits after each possible
                count, the bypass that stage 1 reads
hal_arb_summary per-function ready summaries per class
hal_arb_search  SQ search in groups of 16 slots, then over the groups
hal_arb_rotate  rotating pick over the functions (also in ``hal_sq_fetch``)
=============== ==========================================================

Arbiter pipeline
----------------

One pick is in flight in the four selection stages, and a new selection
starts in the first cycle that a formed pick is presented, so picks commit
every 4 cycles while ``pick_ready_i`` is high.

===== ==============================================================
stage work
===== ==============================================================
1     function and class selection from registered credits, ready
      summaries and registered copies of the admin ready bits,
      ``fn_running_i`` and the arbitration mechanism, gated by
      ``pick_allow_i``. The class, rotation start, credits and slice
      bounds of every function are formed in parallel, and those of the
      selected function are taken through its one-hot grant.
2     SQ selection inside the function (rotating priority over the
      function's pool slice and its admin SQ), searched inside groups of
      16 slots and then over the groups, with the slice decoded per group
      from the registered bounds
3     queue-state read (``sq_rd_valid_o``, ``sq_rd_sq_o``), count bounds
      other than the available entries and headroom, credits after each
      possible count, forwarding match
4     count computation, turn, pointer and burst update, pick formed
5     ``pick_valid_o`` held until ``pick_ready_i``; the commit event is
      driven in the transfer cycle
===== ==============================================================

The copies read in stage 1 are one cycle old, so a function whose admin SQ
went idle or that stopped running in the previous cycle can still be
selected. Stage 2 reads the live ready bits and stage 4 the live running
bits, so such a selection is abandoned.

Turns and bursts are updated when the pick is formed. The credits are written
one cycle later from the registered count, so that the late count drives few
registers. The next selection starts in that cycle and reads the credits
through a bypass, and the selection registers still hold the formed pick
then. A formed pick is never withdrawn, so the commit applies exactly that
update. A selection that finds nothing to fetch (no ready SQ in stage 2, a
count of zero, an invalid SQ, a function that stopped running) is abandoned
without any state change and selection starts again.

The count is the smallest of the remaining burst of the SQ's turn, the class
credit (weighted classes only), the function credit, the entries between the
fetch pointer and the tail across the wrap, 8, and the slot headroom. The
burst is 2\ :sup:`AB`, and AB values of 3 and above give 8. A pick that is cut
short by credit or headroom leaves the SQ with its turn and the rest of its
burst. The turn moves on when the burst is used or the pick takes every
available entry. The count stage expects the tail and the fetch pointer to be
at most the 0's based size, which the queue state keeps, and asserts it.

Function and SQ order
---------------------

Functions are served in index order from the one after the current turn
holder. A function keeps the turn while it is eligible and has credit. When
no eligible function has credit, every function's credit is reloaded with its
weight (0 counts as 1) and the turn holder gives up the turn. A function is
eligible when it is running, has a ready SQ and shows headroom.

A function whose ``fn_prefetch_full_i`` bit is set holds half of the prefetch
blocks. It is passed over while any other function is eligible, but it keeps
its place and its credit. Credits are reloaded only when no eligible
function has credit left, whether its prefetch share is full or not, so the
arbiter waits for blocks to drain instead of starting a new round, and the
per-round counts stay exact (``arb_fn_weights_full``). The bit is registered
in ``hal_sq_fetch`` and a new selection starts before the commit of the
previous pick is counted, so a function can hold one block more than its
share.

Within a function the SQs are ordered by pool index, and in round robin mode
the admin SQ follows the last pool SQ. In weighted mode the admin SQ has
strict priority, urgent SQs come next, then high, medium and low with HPW+1,
MPW+1 and LPW+1 commands per round. Each class has its own turn and burst
state. The class credits of a function reload when no ready class has credit
left. After reset every turn points past the last slot, so the first pick of
each class goes to its lowest ready SQ.

Hazards and forwarding
----------------------

The fetch pointer of the last formed pick is forwarded to the count stage
while that pick waits and for 4 cycles after its commit, so a read of the
same SQ that returns the older pointer is corrected. The queue state leaves
a commit of the read cycle out of the pointer that it returns, so this
forwarding also covers that case. Slot headroom is taken
from ``slot_headroom_i`` less the count of the waiting pick and of any pick
committed in the last 2 cycles. This can only under-state headroom, so
reservations never exceed what ``hal_tag_ctx`` allows.

Per-function ready summaries per class are refreshed by a scanner that visits
one function per cycle, and stage 2 writes back what it saw for its own
function. A summary can therefore be up to 16 cycles old. A stale ready bit
costs an abandoned selection. A newly ready SQ can wait up to 16 cycles for
its first pick. The scanner takes the grant of the function it visits from a
register loaded in the cycle before. ``fn_has_ready_o`` is built from the
same summaries and the live admin ready bits.

Fetch
-----

A pick is accepted when a block of the prefetch memory is free.
``pick_ready_o`` comes from a register, because the commit it forms with the
arbiter's valid feeds the quota sums of the tag manager. It is set when a
block other than the one taken in the cycle is free, so a freed block is
offered one cycle after it shows as free. ``hal_sq_fetch`` counts the blocks
that each function holds and sets ``fn_prefetch_full_o`` for every function
with at least 16, one cycle after the count changes. The memory
holds 256 entries of 512 bits in 32 blocks of 8 (one ``hal_ram_1r1w``, landing
writes and delivery reads). Accepted picks wait in a queue of block numbers.
A retried block goes ahead of new picks. A pick of a quiesced function is
dropped there without a read.

Each pick is issued as one to three reads that end at the end of the pick, at
every 512-byte host boundary and at the end of the queue, after which the
next read starts at the queue base. The queue is read as one physically
contiguous region from its page-aligned base. Beat k of a read lands in the
next entry of the block, and only ``DMA_OK`` beats are written.

When every read of a pick has returned, the outcome is decided in the next
cycle.

================================= ===========================================
result                            action
================================= ===========================================
all ``DMA_OK``                    ``land`` (sq, count) once every older pick
                                  of the SQ has landed, then deliverable
any ``DMA_ERROR``                 ``fatal_valid_o`` with the function, entries
                                  unreserved, no ``land``
quiesce, SQ stop or fatal hold    entries unreserved, no ``land``
any ``DMA_RETIRED``               block waits until ``pcie_bme_i`` is set and
                                  issues every read of the pick again
================================= ===========================================

A retired block of a function that becomes quiesced is unreserved. After a
fatal fetch error every later pick of the function is unreserved instead of
landed or delivered, until ``fn_quiesce_i`` of the function rises. This keeps
a command that follows a lost entry from running.

Delivery
--------

A block can be delivered when it has landed and every older block of its SQ
is being sent or has been freed, which a 32 by 32 dependency matrix records
when the pick is accepted. A second 32 by 32 matrix, also written at
acceptance, orders the blocks of each function by age. The oldest
deliverable block of every function is registered as the head of that
function. The send register takes the head of one function per turn, round
robin over the functions, and reads the entries of the block one per cycle
into a two-entry output queue.

The heads are one cycle old when the send register reads them. This is safe
because the register is never loaded in two cycles in a row. The functions
that hold a head are registered with the heads, so the arbiter over the
functions has no block table in front of it. A block allocated in that cycle
was free and holds no head, so its new function cannot be missed. After a block
is stopped, the next load waits one more cycle so that the younger blocks of
its SQ are seen as held back again.

A block of one entry is loaded in one cycle and read in the next, so blocks
of single entries reach the decoder at one entry every two cycles
(``sq_fetch_rate``). From the cycle a block becomes the head of its function,
at most one block of every other function, the one being sent included, goes
ahead of it, besides at most two entries read before that cycle that wait in
the output queue. With 8 entries per block and three other functions sending,
that allows 26 entries ahead of it, and ``sq_fetch_fair`` checks the limit.

The SQ stop, the function quiesce and the fatal hold are checked before every
entry. When one holds, the remaining entries of the block are unreserved in
one event. ``land``, ``unreserve`` and ``fatal`` each carry at most one event
per cycle. The block frees after its last entry is read or its unreserve is
sent.

``fn_fetch_busy_o`` is high for a function that has a pick being offered, a
block in any state, or an entry in the output path.

Decisions at the ports
----------------------

* ``hal_sq_state_t.size`` is read as the 0's based queue size (entries
  minus one).
* ``land`` is sent in pick order per SQ, so a retried pick holds back the
  landing of younger picks of its SQ.
* Entries of a stopped SQ or a quiesced function that have landed are
  dropped at delivery. Picks that resolve while either condition holds are
  dropped without ``land``.
* ``rd_beat_ready_o`` is always high.
