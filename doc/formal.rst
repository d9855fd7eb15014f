Formal proofs
=============

SymbiYosys checks the blocks whose faults simulation finds least reliably:
the queue (``hal_fifo``), the round-robin arbiters (``hal_rr_arb`` and
``hal_rr_arb_staged``), the two
linked lists that chain tags (``hal_cq_list`` and ``hal_tag_list``),
completion posting (``hal_cq_post`` with ``hal_cq_store``), tag ownership
(``hal_tag_ctx`` with ``hal_tag_quota``), the prefetch blocks of
``hal_sq_fetch``, the weighted rounds of ``hal_arb``, the packet merge of
the back-end port (``hal_be_merge``), the translation of the host memory
buffer (``hal_hmb_xlate`` with ``hal_hmb_table``) and the guard network of
the protection information unit (``hal_pi_guard``). Each block is
instantiated small inside a wrapper in ``formal/`` next to a reference model
written from the block's contract, and the wrapper compares the two every
cycle. ``make formal`` runs ``formal/run_formal.py``, which runs every
``formal/*.sby`` under ``build/formal/`` and fails on any result other than
PASS, a time-out included. The proofs run in parallel, the longest first by
the wall times in ``formal/durations.txt`` (a proof without a time first of
all), and ``--save-durations`` stores the times of a run there.

The RTL is read unchanged. Where a block takes a size from the package, it has
a parameter whose default is the package value, and only the wrapper sets a
smaller one: ``QUEUES`` of ``hal_cq_post``, ``TAGS`` of ``hal_tag_ctx`` and
``hal_tag_quota``, and ``BLOCKS`` of ``hal_sq_fetch``, which passes its block
index width to ``hal_sq_fetch_issue`` as ``BLOCK_W``, and ``DESCS`` of
``hal_hmb_table`` and ``hal_hmb_xlate``.

Every property is written twice. The wrapper's ``FORMAL`` branch states it as
an immediate assertion on a named signal, the form the proof reads. For the
first five blocks, the packet merge, the buffer translation and the guard
network the wrapper's other branch states it as concurrent SVA, which
``tb_formal`` (``tb_merge_formal`` for the merge, ``tb_hmb_xlate_formal``
for the translation, ``tb_pi_guard_formal`` for the guard network) runs in the simulator and in Verilator through ``formal/tests.list`` with
constrained random stimulus, and the environment constraints are concurrent
``assume property`` checks there. For the last four
the concurrent form sits in the unit itself, behind ``ifndef SYNTHESIS`` with
the other shadow checks, and runs in every unit test of that unit in both
simulators. Those unit assertions compare against shadow state of their own,
so they are not copies of the wrapper's model, and they also allow what the
proof environment does not drive, such as drops, error responses and changed
weights.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Block
     - Property
   * - ``hal_fifo``
     - ``count_o`` equals pushes accepted minus pops since reset or flush
   * - ``hal_fifo``
     - ``in_ready_o`` is asserted exactly when the model is below ``DEPTH``
   * - ``hal_fifo``
     - ``out_valid_o`` is asserted exactly when the model is not empty
   * - ``hal_fifo``
     - ``out_data_o`` is the oldest entry of the model while ``out_valid_o``
       is asserted, so data is delivered in order and none is lost or
       duplicated
   * - ``hal_rr_arb``
     - the grant is one-hot or zero and goes only to a requester
   * - ``hal_rr_arb``
     - ``grant_valid_o`` is the OR of the requests and ``grant_index_o``
       names the granted bit
   * - ``hal_rr_arb``
     - the grant equals that of a reference arbiter that searches from the
       index after the last advanced winner
   * - ``hal_rr_arb``
     - a request held high is passed over by at most N-1 advances
   * - ``hal_rr_arb_staged``
     - the grant is one-hot or zero, ``grant_valid_o`` says which, and
       ``grant_index_o`` names the granted bit
   * - ``hal_rr_arb_staged``
     - the grant equals that of a reference arbiter that searches the
       requests of the cycle before, without the one granted and advanced
       then, from the group after the last advanced group and inside that
       group from the index after its last advanced winner
   * - ``hal_cq_list``
     - ``nonempty_o`` of every list matches the model
   * - ``hal_cq_list``
     - a pop returns the oldest tag of its list
   * - ``hal_cq_list``
     - a list blocked by ``pop_allowed_o`` is unblocked in the next cycle
   * - ``hal_tag_list``
     - ``head_valid_o`` is never asserted for an empty list or an unused
       function
   * - ``hal_tag_list``
     - a pop takes the oldest tag of its function
   * - ``hal_tag_list``
     - a non-empty list without a valid head has one in the next cycle
   * - ``hal_cq_post``
     - the entries of each CQ are posted in the order their completions were
       accepted, with none skipped or repeated
   * - ``hal_cq_post``
     - a post leaves at least one slot free between tail and head, so no
       entry is written into a full CQ, and goes to the tail slot
   * - ``hal_cq_store``
     - every entry write, a rewrite after a retired write included, carries
       the entry posted to the slot it addresses
   * - ``hal_cq_store``
     - a tag is freed only after a successful write response for its entry
   * - ``hal_cq_store``
     - entry writes of each CQ reach host memory in slot order, a request
       being retired when its function's bus master enable is clear in the
       cycle it is accepted
   * - ``hal_tag_ctx``
     - a tag is handed out only while free, and held tags plus the free list
       count always make up every tag
   * - ``hal_tag_quota``
     - the slots each function holds equal its reservations plus its tags
       with a context, and ``sq_busy_o`` is set exactly for SQs with slots
   * - ``hal_sq_fetch``
     - a block is allocated only when no pick owns it, and keeps its pick
       until the last entry is read out of it
   * - ``hal_sq_fetch``
     - every landed entry goes to the block of its own pick at its own slot,
       and each read takes the next entry of the block
   * - ``hal_sq_fetch``
     - entries reach the decoder once each, in SQ order
   * - ``hal_arb``
     - with one queue backlogged in each weighted class, no class gets more
       entries in a round than its weight, a round being complete when every
       class has had its weight
   * - ``hal_be_merge``
     - each transfer takes exactly one source, only while ``out_ready_i`` is
       asserted, and carries that source's beat
   * - ``hal_be_merge``
     - ``out_first_o`` is asserted exactly on the first beat of each packet
       of the merged stream
   * - ``hal_be_merge``
     - every later beat of a merged packet has the tag and offset of its
       first beat and comes from the same source, so packets are whole
   * - ``hal_be_merge``
     - the packets of each tag leave in rising offset order
   * - ``hal_be_merge``
     - a source that is valid at a packet start and passed over gets the
       next packet start
   * - ``hal_be_merge``
     - a beat is taken in every cycle in which ``out_ready_i`` is asserted and
       a source that may send is valid (either source at a packet boundary,
       the packet's own source inside it)
   * - ``hal_hmb_xlate``
     - every request that leaves translation enabled, in range and of the
       current table lies inside exactly the descriptor whose region holds
       its offset, at that descriptor's BADD plus the offset's distance from
       the region's start, with bits 11:0 unchanged
   * - ``hal_hmb_table``
     - the start offsets and biases of the active and the staging table
       equal those of a reference list built from the same loads, and the
       running sum equals the reference sum
   * - ``hal_pi_guard``
     - for every run of valid lanes, every beat of data and every input
       guard, the output guard equals a bytewise CRC of the run's bytes with
       polynomial 8BB7h started from the input guard

The list environments append a tag only while it is on no list, or in the
cycle it is popped, so each tag has exactly one owner. A pop is issued only
to a list that is not empty and allows it. A ``clear_i`` of a list in
``hal_cq_list`` drops its tags and any append to it in the same cycle.

The concurrent forms in the units are these assertions:

* ``hal_cq_post``: ``post_next_in_order_a`` and ``post_after_last_a`` (order
  per CQ, none skipped or repeated), ``accept_idle_tag_a``,
  ``drain_parked_tag_a`` and ``commit_busy_tag_a`` (each tag's job is in
  exactly one place) and the existing ``never_post_full_a``. That a post goes
  to the tail slot is checked only by the proof.
* ``hal_cq_store``: ``rewrite_same_entry_a`` and ``free_when_finished_a``.
* ``hal_tag_ctx``: ``held_matches_tags_a``, ``busy_matches_tags_a`` and
  ``free_after_write_a``, with the existing ``no_double_allocation_a``,
  ``no_double_free_a`` and ``no_tag_lost_a``.
* ``hal_sq_fetch``: ``issue_owned_a``, ``land_owned_a`` and
  ``deliver_owned_a``, with the existing ``alloc_free_a`` and
  ``sq_order_a``.
* ``hal_arb_credit``, inside ``hal_arb``: ``round_within_weight_a``, which
  bounds the entries of each class between two class reloads of a function
  by the credit the reload gave. The round's end, when every class has had
  its weight, is checked only by the proof, because the unit cannot tell a
  backlogged class from an idle one.

The posting environment models the queue state block's read timing and
forwarding, the context table, the DMA writes and responses (in order, each
either successful or retired) and the host. The host moves a head doorbell
only over entries whose write has completed. Each completion carries its CQ
and a sequence number in the command identifier, so the posted entries and
the written host slots can be compared with the order of acceptance. Bus
master enable toggles freely, which parks entries and retires writes. Function
resets and completions on the admin queues are not driven.

The tag environment takes a tag back only after it has a context, writes a
context only to a held tag of a function with an unused reservation, and
reserves at most the headroom. The completion join is replaced by
``formal/tag_join_idle.sv``, which offers no completion, because it holds no
tag or quota state.

The fetch environment picks for two SQs of six entries from each SQ's next
entry, up to three entries at a time. Every host entry holds its own address,
and reads return in request order with each beat successful or retired. Bus
master enable toggles freely, which retries retired blocks. SQ deletion,
function reset and read errors are not driven.

The arbitration environment gives one function three pool SQs, one in each
weighted class, that never run empty, with weights of 1 to 4 entries per
class, an arbitration burst of 1 or 2 and a function weight of 1 to 3, held
for the run. The urgent class and the admin SQ are empty.

The merge environment has two sources of 8 tags with 4-bit offsets. Each
source holds a beat until it is taken, keeps its packets whole (the same tag
and offset on every beat up to the last) and sends each of its tags in
rising offset order. The tags are split between the sources by an input held
for the run, and a restart input lets a tag begin its offsets again while no
packet of it is open or waiting, as when a tag is reused. Beat data are
reduced to the tag and offset, which is sound because the merge only selects
its data. ``tb_merge_formal`` drives 16 tags with 16-bit offsets.

The translation environment loads up to four list entries in order after a
start, each with a nonzero BSIZE, free BADD and a page size of CC.MPS 0 to 4
held for the run, and commits them only while the buffer is disabled, with
a sum of at most 2^40 bytes and no request of an earlier table in flight,
which is the rule the set sequence keeps. It disables the buffer at any
time, and requests and the output ready are free. The reference keeps its
own list of BADD, start and size, and the property is checked at the output
register. Helper invariants on the table, the staging table and pipeline
stages 2 to 4 make it inductive. ``tb_hmb_xlate_formal`` drives the same
rules with sizes of 1 to 3 pages and offsets mostly inside the buffer.

The guard environment drives free data, a run of lanes from a free first
and last lane (in either order, or empty), a free input guard and a free
advance. The harness computes the reference CRC a byte at a time, most
significant bit first, over the valid lanes, and compares it with the
network's output two advances after the beat. The network is checked at
a beat of 2 bytes. The check reads only the stage 2 registers, their copies
in the harness and the input guard, and every value that those can hold,
with any pattern of stalls, is reached within four cycles of reset. So
``pi_guard_b00`` to ``pi_guard_b15`` check cycle 4 alone, in a run of six
steps, one guard bit each, which ``formal/pi_guard_sby.py`` writes. The
solver decides one bit in well under a minute. All sixteen bits at once, or
a check at every cycle, where the proven checks of earlier cycles become
assumptions, did not finish in several minutes, and neither did one bit at a
beat of 4 bytes, so the 4- and 8-byte widths are not proved.
``tb_pi_guard_formal`` runs the concurrent form at 8 bytes and at the full
64 bytes, with random stalls, and there it also checks the stage 1 and
stage 2 registers against the reference.

The RAM-backed queue is checked with sequence numbers in place of free data.
Each push carries the count of earlier pushes and each pop must return the
count of earlier pops. This is sound because the queue never inspects its
data.

Results
-------

.. list-table::
   :header-rows: 1

   * - Proof
     - Size
     - Engine
     - Result
     - Run time
   * - ``fifo_3``
     - flops, ``DEPTH`` 3, 4-bit data
     - abc pdr
     - proved
     - 3 s
   * - ``fifo_4``
     - flops, ``DEPTH`` 4, 4-bit data
     - abc pdr
     - proved
     - 4 s
   * - ``fifo_ram_65``
     - RAM, ``DEPTH`` 65, 64-bit data
     - abc bmc3
     - no failure in 15 cycles
     - 131 s
   * - ``arb_4``
     - N 4
     - abc pdr
     - proved
     - 3 s
   * - ``arb_5``
     - N 5
     - abc pdr
     - proved
     - 58 s
   * - ``arb_staged_5``
     - N 5 in groups of 2
     - abc pdr
     - proved
     - 106 s
   * - ``arb_staged_8``
     - N 8 in groups of 4
     - abc pdr
     - proved
     - 10 s
   * - ``cq_list``
     - 2 lists, tags 0 to 3
     - abc bmc3
     - no failure in 12 cycles
     - 130 s
   * - ``tag_list``
     - functions 0 and 1, tags 0 to 3
     - abc bmc3
     - no failure in 11 cycles
     - 22 s
   * - ``tag_list_registered``
     - the same with ``REGISTER_HEAD`` set, as in the walker
     - abc bmc3
     - no failure in 11 cycles
     - 63 s
   * - ``cq_post``
     - ``QUEUES`` 2 of 3 slots each, functions 0 and 1, tags 0 to 3
     - smtbmc bitwuzla
     - no failure in 15 cycles
     - 547 s
   * - ``tag_ctx``
     - ``TAGS`` 4, functions 0 and 1, SQs 0 and 1
     - smtbmc bitwuzla
     - no failure in 15 cycles
     - 40 s
   * - ``sq_fetch``
     - ``BLOCKS`` 2, SQs 0 and 1 of 6 entries, picks of 1 to 3 entries
     - smtbmc bitwuzla
     - no failure in 15 cycles
     - 83 s
   * - ``arb_wrr``
     - function 1, one SQ per weighted class, class weights 1 to 4
     - smtbmc bitwuzla
     - no failure in 30 cycles
     - 136 s
   * - ``be_merge``
     - ``TAG_BITS`` 3, ``OFFSET_BITS`` 4
     - abc pdr
     - proved
     - 2 s
   * - ``hmb_xlate``
     - ``DESCS`` 4, CC.MPS 0 to 4
     - smtbmc bitwuzla
     - proved by induction of depth 8
     - 50 s
   * - ``pi_guard_b00`` to ``pi_guard_b15``
     - ``BYTES`` 2, one guard bit each
     - smtbmc bitwuzla
     - no failure at cycle 4, which covers every cycle
     - 3 s to 30 s each

Run times are wall-clock times of one run of ``formal/run_formal.py --jobs
2``, the command of ``make formal`` limited to two proofs at a time, on a
shared machine. The whole run took 7 minutes 12 seconds. The ``cq_post`` time
is from a later run of that proof alone (``--only cq_post``), on the
completion engine with its per-function write order, while the machine was
heavily loaded. The other proofs, whose blocks did not change, were not run
again then. The ``arb_staged`` times are from a run of those two proofs alone
(``--only arb_staged``), and the ``be_merge`` time from a run of that proof
alone (``--only be_merge``). The ``hmb_xlate`` time is from a run of that
proof alone (``--only hmb_xlate``, with ``--jobs 1``), on the translation
with its page add split over two stages. The ``pi_guard`` times are from a run
of those sixteen proofs alone (``--only pi_guard``), which took 2 minutes 20
seconds. Runs of ``hmb_xlate`` on earlier versions of the translation took 25 s
to 167 s, depending on the load of the machine.
After ``hal_rr_arb`` took its next mask from the prefix OR of the requests,
the seven proofs that read it (``arb_4``, ``arb_5``, ``arb_staged_5``,
``arb_staged_8``, ``cq_post``, ``sq_fetch`` and ``tag_ctx``) were run again
by ``formal/run_formal.py --only`` with ``--jobs 2``, and all passed, in
0.7 s to 116.8 s. The times in the table are from the earlier runs. Earlier
runs of single proofs on the same machine took up to twice as long under load.

The flop queue, the two arbiters, the packet merge and the buffer
translation are proved for all depths of execution. The other nine are
bounded. The bounded runs slow by about a factor of two with
every cycle added, so their depths were set to keep the whole run within
about eight minutes on two cores. At 15 cycles the RAM queue never fills, so
its full condition is left to simulation, where ``tb_formal`` holds it full
for several thousand cycles.

The new bounded proofs use smtbmc, which keeps the 1,024-entry RAMs of the
tag-indexed tables as arrays, where abc would have to expand them into
flops. Bitwuzla was the fastest of the solvers tried on ``cq_post`` and
``sq_fetch``. On ``cq_post`` it reached cycle 13 in under a minute, where
yices needed about six minutes and btormc about eight.

Each new proof was checked against a planted fault in a copy of the RTL
under ``build/``, and each one failed within its bound: the posting proof
when new completions no longer wait behind parked ones (at cycle 8), the tag
proof when released tags are not subtracted from the held count (cycle 13),
and the arbitration proof when the high class gets one entry more than its
weight (cycle 8). The fetch proof failed at cycle 11 on a harness error while
it was written, which showed deliveries within its bound. The slot order
check of the posting proof fails at cycle 9 on the completion engine as it
was before entries were numbered per function, where a request retired at
acceptance lets the next entry of its CQ reach host memory first. The
staged arbiter proof ``arb_staged_8`` fails at step 4 on a copy whose
search after a grant keeps the granted candidate, so that it is granted
twice. The merge proof fails on each of five copies: one that lets the other
source in during a packet, one whose turn never passes, one that holds back
a source at a boundary while the other is idle, one that ends packets on the
wrong source's last flag and one that selects the data by the packet's
owner instead of the source taken. On a copy of ``hal_hmb_xlate`` that takes
every descriptor at or below the offset instead of the last one, the
translation proof no longer closes by induction, a bounded run of the same
wrapper fails the stage 3 invariant at step 8, and ``tb_hmb_xlate_formal``
and ``hmb_enable_8`` fail on ``holder_onehot_a`` in the simulator.

Limits
------

The two lists take their tag width and the size of their next-pointer RAM
from the package, so they cannot be made small. The proofs use the full
1,024-entry tag space and restrict the environment to four tags and two
lists (two functions for ``hal_tag_list``, whose 16 lists are fixed).
Reachable states then hold only those tags.

The proofs of the lists and of the RAM queue replace ``hal_ram_1r1w`` with
``formal/ram_1r1w_abstract.sv``, a single array with the same one-cycle read
and read-before-write behaviour. The macro tiles and the row decode of the
real wrapper made the first cycles of the bounded runs intractable.
Simulation of ``tb_formal`` uses the real wrapper and macro models.

The tag free list sits inside ``hal_tag_ctx`` together with its reset loader
and cannot be instantiated alone. It is a RAM-backed ``hal_fifo`` of 1,024
tags, the configuration that ``fifo_ram_65`` checks at a smaller depth.

The new bounded proofs leave these out:

* Posting: a completion that is never posted is not found, because a bounded
  run cannot show that something never happens. It is found only when a later
  entry of the same CQ is posted first. Function resets (drops), clears and
  the admin queues are not driven, and interrupts are not checked beyond
  their handshake.
* Tags: the free list at four tags is ``hal_fifo`` in its flop form, while the
  product's 1,024 tags use the RAM form, which ``fifo_ram_65`` checks. The
  context copies are written but never read, and the join is idle.
* Fetch: drops (SQ deletion, function reset, fetch errors) and the unreserve
  events they cause are not driven. Two blocks hold at most the six entries
  of one SQ, so a pick never waits for a block held by an older pick of
  another SQ for long.
* Arbitration: one function, three SQs and no urgent or admin traffic, so the
  function round and the class order of several functions are left to
  ``arb_fn_weights`` and ``arb_wrr_rounds``. A separate run that asserted
  that no round ends found a complete round at cycle 16, so short rounds fit
  in the bound several times, while a round of the largest weights (12
  entries at a burst of 1) is checked only over its first part. Weights are
  held constant.

The merge proof keeps each tag with one source for the whole run. In the
product a tag passes between the back end and the placement unit when it is
reused, and the proof covers reuse (a restart) only within one source. That
a ready never depends on its own source's valid is not a property of the
proof. It follows from the ready expressions of ``hal_be_merge``.

The translation proof takes the table only through its load port, so the
list read, the entry checks and the sum check of ``hal_hmb_set`` are not in
it. Their outcome enters as the environment rule that a commit has nonzero
sizes and a sum of at most 2^40 bytes. BADD alignment is not assumed, since
the property holds without it.

When an ``abc pdr`` run fails, SymbiYosys cannot convert its counterexample
into a trace for these wrappers and ends in ERROR, which ``make formal``
counts as a failure. The trace must then come from another engine.
