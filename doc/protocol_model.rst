Protocol models
===============

The queue protocol between a host driver and the controller, and the
pipeline of ``hal_cq`` that reads and writes CQ state, are model-checked in
Murphi. The models are in ``model/`` and run under Rumur (Debian package
``rumur``), whose generated C is compiled with ``-O2 -mcx16``. Each model is
sized at the smallest queues at which requests collide. Fields that hold
nothing in a state are undefined, so equal states compare equal.

Queue protocol model
--------------------

``model/queue_protocol.m`` holds one host driver and the controller, and the
messages between them. Two SQs of 3 entries share one CQ of 3 entries. SQ 0
keeps up to two commands in use and SQ 1 one, which is enough to fill the CQ
with one completion waiting.

The host writes commands into SQ slots and rings the tail doorbell, possibly
after several writes. It runs interrupt driven: an arriving MSI-X message
starts its service routine, which reads CQ entries while their phase matches,
takes the SQ head from each entry, and then writes the CQ head doorbell. At
any time the host may also write a bad tail doorbell.

The controller takes one posted doorbell write at a time. It issues fetches
for entries between its fetch pointer and the tail, with up to two reads of
one SQ in flight. Host memory answers the reads in any order, and the data of
one SQ lands in issue order, which advances the landed head. Fetched commands
complete in any order and are accepted by the completion engine in that
order. The engine posts the oldest accepted completion when the CQ is not
full against the last head doorbell, with the landed head of its SQ as the SQ
head, and otherwise holds it. Entry writes land in host memory in any order,
and the MSI-X message is sent after the write of the entry has been
acknowledged.

Checks:

* Every fetched command gets exactly one completion, with its CID and SQ ID,
  in acceptance order, with the phase the host expects. A stale or repeated
  entry, an entry for a command that is not outstanding, or a lost entry is
  an error.
* The controller never writes an entry into a slot the host has not consumed.
* The reported SQ head never passes an entry whose fetch has not landed, and
  the host never writes a slot that still holds a command not yet read.
* Every message is one the receiving state expects: a good tail doorbell is
  never dropped, a head doorbell never passes the tail, and a fetch never
  reads a slot the host has not filled.
* Deadlock: the host may stop submitting at any time and resumes only when
  every command is complete. From then on every step uses up a finite amount
  of work, so a state with work left and no step that changes it is a
  deadlock, which Rumur reports.

The value of a bad tail doorbell is chosen when the controller checks it,
from the values that the check refuses at that time. A value the host wrote
beyond the free region that it knows of can lie inside the free region by the
time the check runs, and is then indistinguishable from a good write.

Left out: more than one CQ, admin queues, interrupt coalescing, masking and
the PBA, multi-entry fetch reads and prefetch blocks, arbitration, tags and
quotas, bad CQ head doorbells, AXI errors, bus master enable, resets and
queue deletion. Only one doorbell write is in flight at a time.

Posting pipeline model
----------------------

``model/cq_pipeline.m`` runs ``hal_cq`` cycle by cycle, one Murphi rule per
clock. Each clock takes at most one new completion, at most one head doorbell
(the host consumes any number of posted entries and writes the new head) and,
when drains of two CQs are ready, a choice between them. There are two CQs,
CQ 0 of 4 entries (the case DR4 in the design review) and CQ 1 of 2 entries,
and 3 tags. A completion may enter every cycle, which covers every slower
pattern.

============ ==========================================================
stage        action
============ ==========================================================
1            A ready drain takes the stage, otherwise a new completion
             does. The stage reads tail, phase, head and park-list state
             of the CQ, with the tail, phase and park state that stage 3
             writes in the same cycle forwarded into the read.
2            Takes tail, phase and park state from stage 3 when it holds
             the same CQ. A new completion is posted if the CQ has room
             against the head read in stage 1 and its park list is empty.
             A drained completion is posted if the CQ has room.
3            Writes the entry and advances tail and phase, or appends the
             completion to the CQ's park list, a linked list through the
             tags. A posted drain leaves the park list.
============ ==========================================================

A drain request of a CQ is raised in any cycle in which the CQ gets a head
doorbell, an append or the end of a drain, if its park list is not empty and
it has room after every update of that cycle. One drain per CQ is in the
pipeline at a time, and a drain takes stage 1 ahead of a new completion.

Checks:

* Each entry is written at the CQ tail with the CQ phase, never into a full
  CQ, and in acceptance order per CQ.
* Nothing is lost or duplicated: a completion is appended at most once, and
  a drain posts the head of the park list.
* Level drain: a CQ with a parked completion, room, and nothing of its own in
  the pipeline always has a drain request pending.
* Liveness: from every state, a state with every completion posted can be
  reached. Completions stop at any time and resume only when every tag is
  free, so a parked completion that is never posted once the host frees room
  is reported.

The same file checks the SQ tail doorbell of one SQ of 4 entries, started
from its own start state. Each clock may carry a tail write of any value
(including one past the queue end), a fetch issue, a fetch landing and an
update of the head known to the host. The write is checked against the
landed head of that cycle including the landing. The checks are that a write
inside the free region known to the host is never dropped, and that the
fetch pointer stays between the landed head and the tail, so an accepted
tail never passes an entry that is still being fetched.

Left out: entry writes and their acknowledgements, MSI-X, SQ head reporting,
bus master enable and resets, the head doorbell check (the host always writes
a valid head), and more than one SQ in the doorbell check.

Running
-------

``make -C model`` runs both models and then the variants below. A model
fails on any error, on a cover point that is never reached, and after five
minutes. ``rumur`` is run with deadlock detection in its stuttering mode. A
variant is the model with one constant changed, and fails unless the
violation listed for it is reported. Generated C, binaries and logs go to
``build/model/``.

The figures below were measured by two runs of ``make -C model`` (wall-clock
seconds as printed by ``model/run.sh``) on an 8-core machine that was running
other jobs at the time, so the times vary with its load. The state counts do
not vary. Of the time of ``cq_pipeline``, about two thirds goes to the
liveness proof.

================== =========== ============ ===================================
model              states      seconds      result
================== =========== ============ ===================================
queue_protocol     7,938,756   37 and 95    no error, every cover point reached
cq_pipeline        827,376     106 and 150  no error, every cover point reached,
                                            liveness proved
================== =========== ============ ===================================

Rules for the specification
---------------------------

The models fix the rules below, and the checks above pass with them.

#. A CQ of E entries is full when (tail + 1) mod E equals the head, where the
   head is the last accepted head doorbell, so it holds at most E - 1
   entries. On the first pass through a CQ the controller writes phase 1,
   and the phase inverts each time the tail wraps to 0.
#. The MSI-X message for an entry is sent only after the write of that entry
   has been acknowledged. Entry writes may complete in any order.
#. The SQ head in a CQ entry is a landed head of its SQ, read while the
   completion is in the pipeline, and never the fetch pointer. The model
   reports the landed head of the cycle the entry is posted. A test must
   accept any value from the last SQ head reported for that SQ up to the
   landed head at posting.
#. An SQ tail write is accepted when the value is below E and
   (value - tail) mod E is at most (head - tail - 1) mod E, with head the
   landed head of the cycle the write is taken, including a fetch landing
   in that cycle. Writing the current tail is accepted and changes nothing.
   The check must use the landed head and never the fetch pointer. A value
   that was beyond the free region known to the host but lies inside the
   free region at the check is accepted.
#. Stage 3's new tail, phase and park-list state are forwarded into stage 2
   (a completion one cycle behind) and into the stage 1 read (a completion
   two cycles behind). The park state needs the same two paths as tail and
   phase.
#. A new completion is parked when its CQ is full against the head read in
   stage 1 or when its CQ's park list is not empty after forwarding. A
   drained completion ignores the park state.
#. The drain check runs for a CQ in every cycle in which it gets a head
   doorbell, an append or the end of a drain, against tail, head and park
   state after all updates of that cycle. A head doorbell and an append in
   the same cycle must see each other.
#. At most one drain per CQ is in the pipeline, and the order between CQs is
   free. In the model a drain takes stage 1 ahead of a new completion, which
   waits, and a drained completion leaves the park list only when it is
   posted. Other orders between drains and new completions were not run.
#. A drain must not be served on room that an earlier drain of the same CQ
   has already taken. That happens when a request raised while the earlier
   drain was in the pipeline is served after it has filled the CQ. Either
   such a request is held back until the earlier drain's tail is visible, or
   a drain that finds its CQ full posts nothing and leaves its completion at
   the head of the park list, for the next head doorbell to raise again. The
   model runs the second.

Counterexamples
---------------

Each variant below reproduces a counterexample, and each becomes a directed
test. Cycle numbers count from the first completion.

``irq_on_issue`` (queue protocol, MSI-X sent when the entry write is issued)
   The host writes two commands to SQ 0, rings tail 2 and stops submitting.
   Both commands are fetched and complete, and entries 0 and 1 are posted.
   The message is sent with the write of entry 0. Entry 1 lands first, the
   message arrives, the host finds slot 0 with the old phase and leaves its
   service routine. Entry 0 lands with no message after it, and the host
   never reads either entry.
   Test ``cq_irq_after_write_ack``: host memory completes the second of two
   back-to-back entry writes before the first. Each message must follow the
   write response of its entry, and an interrupt-driven host must see both
   completions.

``sq_head_from_fetch`` (queue protocol, SQ head taken from the fetch pointer)
   SQ 0 holds two commands and rings tail 2. Both fetches are issued, the
   first lands and its command completes while the second is in flight. Its
   entry would report SQ head 2, which frees slot 1 to the host before slot 1
   has been read.
   Test ``sq_head_waits_for_landing``: two separate fetches of one SQ, the
   second delayed in host memory, and the first command completing at once.
   Its entry must report head 1, and head 2 only appears in entries posted
   after the second fetch lands.

``no_write_bypass`` (CQ pipeline, no forwarding into the stage 1 read)
   A and B to CQ 0 enter in cycles 1 and 2. Cycle 3 has no completion. C to
   CQ 0 enters in cycle 4, reads tail 1 while stage 3 writes B at slot 1, and
   finds no completion in stage 3 in cycle 5. C would be written at slot 1
   over B.
   Test ``cq_post_gap_of_one``: completions to one CQ spaced one and two
   cycles apart (unit testbench) must land in consecutive slots with the
   right phase.

``no_park_bypass`` (CQ pipeline, park state not forwarded into stage 2)
   A, B and C to CQ 0 of 4 enter back to back and fill it. D enters in the
   cycle the head doorbell for head 1 lands, reads head 0 and is found full.
   E enters the next cycle and reads head 1 and an empty park list. In the
   cycle D is appended, E is in stage 2, sees room and no parked completion,
   and is posted ahead of D.
   Test ``cq_park_order``: a CQ of 4 with 3 entries, two completions back to
   back with a head doorbell between their head reads. D must be posted
   before E.

``drain_on_doorbell`` (CQ pipeline, drain checked on head doorbells only)
   CQ 1 of 2 holds A. B to CQ 1 reads head 0 and is found full. The host
   consumes A and its head doorbell lands in the cycle B is appended (any
   cycle from B's head read to its append gives the same result). The
   doorbell saw no parked completion and nothing checks after the append, so
   B stays parked with room and no event to come. With a CQ of 4 holding 3
   entries this is the case DR4.
   Test ``cq_head_db_during_park``: a CQ of 4 holds 3 entries, a completion
   reads head 0, and the host consumes all three and writes head 3 in each
   cycle from the completion's head read to its append in turn. The
   completion must be posted with no further traffic.

``drain_without_forward`` (CQ pipeline, each check sees the other event late)
   The sequence is that of ``drain_on_doorbell`` with the head doorbell in
   the cycle of the append. The doorbell check sees the park list before the
   append and the append check sees the head before the doorbell, so neither
   raises a drain. The test ``cq_head_db_during_park`` covers it with its
   same-cycle case.

``drain_never_full`` (CQ pipeline, a drain taken to always find room)
   B is parked on CQ 1 of 2 and a head doorbell has given room, so B's
   drain starts. C to CQ 1 is appended while B's drain is in the pipeline,
   and its drain check sees the room that B is about to take. B is posted
   and fills the CQ, and the drain of C then finds the CQ full.
   Test ``cq_drain_finds_full``: two completions parked on a full CQ of 2
   entries, one entry freed. Exactly one must be posted, the other must stay
   parked until the next head doorbell, and neither is lost or repeated.

``sq_check_fetch`` (doorbell check against the fetch pointer)
   An SQ of 4 has tail 1, and the fetch of slot 0 is issued but has not
   landed. A tail write of 0 asks for three new entries. Against the landed
   head the free region holds two and the write is dropped. Against the
   fetch pointer it holds three, the write is accepted and the tail passes
   slot 0 while it is still being fetched.
   Test ``sq_tail_laps_prefetch``: an SQ of 4 with one slow fetch in flight
   and a tail write of old tail + 3 mod 4. The write must be dropped with
   ``DB_TAIL_LAPS``, and the command in flight must complete once.

``sq_check_stale_head`` (doorbell check against the previous cycle's head)
   Every check passes, and only the cover point of a write accepted through
   a landing in the same cycle is never reached. Forwarding the landing is
   therefore not needed for safety, and it decides the outcome of a write in
   that one cycle. Test ``sq_tail_on_landing`` (``hal_qstate`` unit
   testbench): a tail write that is valid only with a landing in the cycle
   the write is taken must be accepted.
