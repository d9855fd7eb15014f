PRP and SGL engine
==================

``hal_prp_sgl`` turns a command's data pointer into a list of segments and
moves the data between host memory and the back end. It contains the segment
store (``hal_seg_store``), the walker (``hal_prp_walk``, with the rules for
one list entry or descriptor in ``hal_prp_walk_entry``), the host-to-device
mover (``hal_h2d_mover``), the device-to-host chunker (``hal_d2h_chunker``)
and the admin mover (``hal_admin_mover``). Per-function lists linked through
the tags (``hal_tag_list``) hold the pending walks and the write-data lists.

Segments
--------

Segment 0 of every PRP form is PRP1 up to its page end (the whole transfer
for ``FORM_PRP1``), and the one data block of ``FORM_SGL_BLOCK`` is segment
0 of that form. ``FORM_PRP2_PAGE`` takes segment 1 from PRP2. The list
entries of ``FORM_PRP_LIST`` are segments 1 onward and the data blocks of
``FORM_SGL_WALK`` are segments 0 onward, both read from the command's slot.
A slot row holds a normalized (address, length) pair in 128 bits.

Every transfer is cut into chunks of at most 512 bytes that end at a 512-byte
host address boundary, a segment end or the transfer end. Device-to-host
chunks also end at the end of their packet.

Segment store
-------------

============================ ===================================================
item                         implementation
============================ ===================================================
segment memory               2,048 x 128 bits, one ``hal_ram_1p``; chunker
                             reads, then mover reads, then walker writes
slot state                   64 busy bits, owner function and tag per slot (flops)
tag to slot                  parallel compare of the tag against the 64 owners
held counts                  a counter per function and a free-slot counter
allocation                   lowest free slot, at most one every two cycles
============================ ===================================================

A function below ``seg_min`` may allocate while any slot is free. At or above
it, a function may allocate while it holds fewer than ``seg_max`` slots and
the free count exceeds the unused minimums of all functions. The rule is
evaluated from registered counts and is forced false in the cycle after an
allocation. The counters are updated by increments and decrements. A release
reaches them one cycle after it clears the busy bit, and the sum of unused
minimums is registered together with the free count less any allocation of
that cycle. The rule can therefore only be stricter than one evaluated from
the busy bits.

A slot is freed when its walk fails, when its host-to-device command reports
``h2d_done``, when the device-to-host chunk that reaches the transfer end is
issued, when ``free_valid_i`` reports its tag, and when a new walk arrives for
a tag that still owns a slot. Every release is registered first, so the busy
bit clears two cycles after the event. The tag-free event is the only end of
a device-to-host command that stopped early (back-end error, or read data
dropped by be_port), and it also returns the slots of a quiesced function,
because every tag of that function is freed before ``fn_quiesce_i`` falls.
The slot is the only per-tag state that can outlive its command. The
chunker's segment cursor is not read for a packet at offset 0, and the
host-to-device tables are cleared at ``h2d_done``.

============== ========= =====================================================
port           direction meaning
============== ========= =====================================================
free_valid_i   in        a tag returns to the free list (from the CQ engine)
free_tag_i     in        the tag, ``tag_t``
============== ========= =====================================================

Walker
------

Walk requests are appended to their function's pending list, so
``walk_ready_o`` is always high. A walk starts, round robin over the
functions with a pending walk that may allocate a slot (or are quiesced),
whenever one of the 8 walk entries is free. The walker uses a registered copy
of ``fn_quiesce_i``. A walk that starts in the first cycle of a quiesce ends
with Internal Error at its setup and frees its slot. The context is read in
the start cycle and registered, and the walk is set up from the register one
cycle later. Each walk has at most one list read outstanding, and reads of all
walks return in issue order through one FIFO. One PRP entry or SGL
descriptor is processed per cycle.

The walker is pipelined for the clock as follows. Each stage adds one cycle
to the walk that passes through it, and none lowers the rate.

============== ============================================================
stage          operation
============== ============================================================
setup          the context is registered before the setup rules. Starts
               are at most one every two cycles, so one register suffices.
pick           a walk that needs a list read is picked round robin and
               its address and remaining bytes are copied.
length         the read length, the next address and the bytes left are
               worked out from the copy and registered. The read is issued
               from that register in the next cycle, while the next two
               walks are picked and worked out, so one read can be issued
               per cycle.
list beat      beats wait in a 2-entry buffer at the port, whose ready is
               registered. The beat in use is registered behind it and
               refilled in the cycle its last entry is used, so a beat can
               be taken every cycle. The 16 bytes at the next entry's lane
               are selected from the next beat and registered with it, so
               the entry rules start from a register.
list data      the walk whose read returns is copied into a working
               register when its read leaves the FIFO, and entries are
               applied to that register. The walk's next state is worked
               out from the register and written back to the walk table in
               the cycle after the read ends, which is the cycle in which
               the next read is taken from the FIFO.
============== ============================================================

A walk whose context has ``meta_walk`` set first reads the 16-byte metadata
descriptor at ``mptr``, which the decoder has checked to be 16-byte aligned,
as a list read of its own. The result of the data walk's setup is kept until
that descriptor has been checked. The descriptor must be a data block (byte 15 is 00h) of at least
(NLB + 1) x 8 bytes, where NLB + 1 is the transfer length shifted right by
``lbads``. Its address, at any byte alignment, is the metadata address that
goes out on ``disp_o`` with ``meta_valid`` set. A descriptor error is
reported before any error of the data walk. A ``FORM_SGL_BLOCK`` command
reaches the walker only for its metadata descriptor and needs no data walk.
The walker takes a slot when a walk starts, before the context tells the
form, so such a command returns its slot at setup, two cycles after the
start. It still waits at the start for its function to be allowed a slot.
A free at setup holds a retirement back for one cycle. Every other walk
dispatches with ``meta_valid`` clear and ``meta_addr`` zero.

A PRP list read covers the entries still needed, up to the end of the list
page and the next 512-byte boundary. The last entry of a list page is a chain
pointer when more than one entry remains. A walk ends as follows.

=========================================================== ==========================
case                                                        status (generic)
=========================================================== ==========================
every entry stored, or SGL blocks cover the transfer        dispatched on ``disp_o``
metadata descriptor of another type or subtype              SGL Descriptor Type Invalid (11h)
metadata descriptor shorter than (NLB + 1) x 8 bytes        Metadata SGL Length Invalid (10h)
metadata descriptor read answered with an error             Data Transfer Error (04h)
PRP2 not 8-byte aligned                                     Invalid PRP Offset (13h)
data entry or chain pointer with a nonzero page offset      Invalid PRP Offset (13h)
list entries needed exceed 32                               Invalid Field (02h)
list read answered with ``DMA_ERROR`` or ``DMA_RETIRED``    Data Transfer Error (04h)
first descriptor not a Segment or Last Segment              SGL Descriptor Type Invalid (11h)
bit bucket, unknown type, or subtype not 0h                 SGL Descriptor Type Invalid (11h)
segment length 0 or not a multiple of 16, or address not    Invalid SGL Segment
16-byte aligned                                             Descriptor (0Dh)
segment descriptor not last in a Segment, or in a Last      Invalid SGL Segment
Segment                                                     Descriptor (0Dh)
Segment ends with a data block and data is still missing    Invalid SGL Segment Descriptor (0Dh)
Last Segment ends and data is still missing                 Data SGL Length Invalid (0Fh)
a 33rd data block of nonzero length, or a 65th descriptor   Invalid Number of SGL Descriptors (0Eh)
function quiesced                                           Internal Error (06h)
=========================================================== ==========================

Data blocks of zero length are skipped, and a block is cut to the transfer
bytes still missing. The walk stops at the first descriptor that completes
the transfer, and the rest of an outstanding read is discarded.

Host-to-device mover
--------------------

``h2d_start`` appends the tag to its function's write-data list. Each
function with a loaded cursor is picked round robin, one chunk per three
cycles in total, and a chunk read is issued only while the credit count is
nonzero. The pick copies the cursor. In the next cycle the chunk length and
the next cursor are worked out from the copy and registered, and in the
cycle after that the read is issued and the cursor is written from those
registers. The arithmetic and the cursor write are in separate cycles
because together they do not fit the clock with margin. The cursor cannot
change in between, because only the issue stage writes a loaded cursor, and
no pick is made while a chunk is in either stage. An abort that arrives
while the length is worked out is matched against the copy's tag, so the
issue stage sees every abort up to the cycle before it, as it would by
reading the abort flags. The second segment of ``FORM_PRP2_PAGE`` takes its
length from the cursor's remaining byte count, which equals the transfer
length less the first segment when segment 0 is used up. The count starts at
zero, adds ``credit_count_i`` and drops by one per chunk read, so every
packet takes exactly one credit. Up to 64 chunks are in flight. Read data is
rotated from host alignment to transfer-offset alignment, and every beat of
a packet carries the transfer offset of the packet's first byte.

A chunk whose read returned an error goes out with ``poison`` set on every
beat and reports ``data_err`` at its last beat. ``h2d_abort`` of an active tag,
or a quiesce of its function, discards the chunks not yet read. A marker
then follows the tag's started chunks, and ``h2d_done`` is reported when the
marker or the last packet leaves, so ``h2d_done`` always follows the tag's
last packet. An abort of a tag that is no longer active is ignored.
``fn_h2d_busy_o[f]`` is high from a chunk's read request to the end of its
packet.

Metadata read-ahead
~~~~~~~~~~~~~~~~~~~

``h2d_start`` (``hal_h2d_start_t``) carries the metadata address, which the
mover keeps in a 1,024 x 64-bit ``hal_ram_1r1w`` and reads with the context.
When the context has ``meta`` set, the cursor also holds the metadata
address, the metadata offset, the metadata bytes left (8 per block) and the
transfer offset of block 8j, the first block of the next metadata group j.
Group j must reach the back-end side before any data beat of block 8j, so
it is read before the first data chunk that holds a byte of block 8j. With
512-byte blocks and PRP1 offset 100h the chunk at offsets 3,840 to 4,351
holds the end of block 7 and the start of block 8, so group 1 is read ahead
of it.

The chunk length is not known when the decision is taken, so the length
stage compares the distance from the cursor offset to block 8j with each of
the three limits of the chunk (512-byte boundary, segment left, transfer
left). If block 8j falls inside the chunk, the stage issues a metadata chunk
instead and leaves the data cursor unchanged, so the data chunk is picked
again. A metadata chunk is at most 64 bytes, the group's bytes from the
metadata offset, cut at the end of the metadata and at a 512-byte host
boundary, so a group takes one or two reads. It uses the pick, length and
issue slots of a data chunk, so the rate of one chunk per three cycles
includes metadata.

============================ ==============================================
item                         metadata chunk
============================ ==============================================
read address                 metadata address + 64j + bytes already read
credit                       none, it never becomes a packet
read slot                    one of the 64, like a data chunk
output                       one beat, ``meta_chunk`` = 1, ``last`` = 1
lane i of the beat           metadata byte 64j + i
``offset``                   metadata offset of its first byte
``keep``                     the metadata bytes of the chunk
read error                   ``poison`` on the beat, ``data_err``
``fn_h2d_busy_o``            from the read request until the beat leaves
============================ ==============================================

``h2d_done`` is always reported on a data chunk, because a group is read
only ahead of a data chunk that needs it.

Device-to-host chunker
----------------------

The chunker moves one beat of read data per cycle in steady state, with
packets of any tags interleaved. Beats enter an eight-entry input FIFO
(``hal_d2h_chunker``), and the first beat of each packet starts its setup
(``hal_d2h_setup``) as it enters, so the setup of the next packet runs while
the packets ahead of it stream. The stream stage takes the setup with the
packet's first beat at the head of the FIFO. Closed chunks wait in an
eight-entry FIFO for the drain (``hal_d2h_drain``), which writes them to the
host.

A segment is kept in transfer-offset terms, as the difference between host
address and transfer offset, and the offset at which the segment ends, cut
to the transfer length. The host address of any byte of the segment is then
its offset plus that difference, and the rotation to host alignment is fixed
for the segment.

Setup
~~~~~

============ ==================================================================
stage        work
============ ==================================================================
first beat   context read, cursor read, entry in the packet list
a            slot lookup of the tag
b            context, cursor and drop decision registered
c            slot read of the current segment, or the segment from the context
d            current segment registered, slot read of the next segment
e            next segment and first chunk end, setup pushed (4 entries)
============ ==================================================================

The cursor of a tag (a 1,024 x 24-bit ``hal_ram_1r1w``) holds the index and
the start offset of the segment that contains the tag's next byte. A packet
at offset 0 starts at segment 0 and does not read it. A packet is dropped
when the context has no device-to-host data, the offset is at or beyond the
transfer length, a list form has no slot, or the cursor's segment does not
contain the packet's first byte.

A packet whose tag is that of the packet directly ahead, at a nonzero
offset, takes no setup. It continues from the stream stage's state, which
holds that packet's cursor, segments and chunk end, so the stale cursor in
memory is never read for it. The packet list holds the tags of the four
packets between their first beat and their cursor write. Any other packet
of a tag in that list waits at the input until the cursor write of the
earlier packet. While no beat is offered, the input ready depends only on
the room in the input FIFO, because the tag and offset that the packet list
compares are undefined then. Two setups start at least two cycles apart, so
the slot reads of stages c and d never meet. The setup relies on the segment store
granting every chunker read in the cycle it is made
(``setup_read_granted_a``).

Stream stage
~~~~~~~~~~~~

The stream stage holds the current and the next segment of the packet. It
writes one piece per cycle, the bytes of the head beat that fall in the open
chunk, rotated to host alignment, into one of four 512-byte chunk buffers
(flops). The write reaches the buffer one cycle later. The chunk end is the
nearest of the 512-byte host boundary, the segment end and the transfer end.
The chunk also ends at the packet end. A chunk that ends inside its segment
ends at a host boundary, so its successor ends 512 bytes later or at the
segment end. The first chunk end of the next segment is computed when that
segment is loaded. A chunk takes a free buffer at its first piece, so
opening a chunk costs no cycle. At a segment end the next segment becomes
current, and the segment after it is read from the slot (read-ahead) in one
of the following cycles not used by a setup, because setup reads go first.
The cursor is written one cycle after the last beat of a packet.

Data beyond the transfer length, and a packet that is dropped, is consumed
without a write, reports ``data_dec`` at the packet end and fails the
``no_excess_data_a`` assertion, because the back end must never send it.

Drain
~~~~~

Each chunk goes out as one write request followed by its beats. The request
of a chunk may be accepted while the beats of the chunk before it are still
being sent, so requests cost no cycle of the write channel. The cookie is
the tag. A buffer is free again after the last beat of its chunk.

``wr_issue`` and, for the last chunk of a packet, ``data_dec`` leave flops
in the cycle after the request is accepted, because the DMA's request ready
arrives late in the cycle. A marker reports its ``data_dec`` in the cycle
after it leaves the staged queue. Both events are delayed by the same cycle,
so the data count of a tag cannot reach zero before its last write is
counted. ``wr_done`` is registered from the response. The first beat of a
write leaves one cycle after its request is accepted, and the DMA answers a
write only after its last beat, so ``wr_done`` comes at least two cycles
after the ``wr_issue`` of its write (assertion ``done_after_issue_a``).

Unwritten beats and metadata writes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The input beats come from ``hal_pi``. A beat with ``no_write`` set moves the
chunk positions and ends its packet like any beat, but none of its bytes is
written. Such beats are always the tail of a packet. A chunk that opens on
an unwritten beat takes no buffer and closes as a marker, which reports
``data_dec`` at the packet end and frees the segment slot at the transfer
end without a write. A chunk that holds written bytes before the first
unwritten beat is written up to its last written byte.

Gathered metadata writes (``meta_wr``, ``hal_pi_meta_wr_t``) enter a
two-entry queue. A write moves from the queue to the staged chunks when its
tag is that of the beat at the head of the input FIFO or of the packet the
stream stage is in, and takes that packet's function. The stream stage
stands still in that cycle. A packet's last beat waits while a metadata
write of its tag is at the head of the queue, or is offered while the queue
is full. ``hal_pi`` presents a packet's last metadata write no later than
the packet's last beat, so the write is staged ahead of the packet's last
chunk and is issued before the packet's ``data_dec``. The one or two host
beats of the write wait in a second two-entry queue until the drain sends
them.
The drain issues the write as one request of ``length`` bytes with cookie
equal to the tag and reports ``wr_issue`` and ``wr_done`` as for a chunk,
so the completion waits for it.

Admin mover
-----------

The admin mover runs one move at a time. It reads the context through the
walk context port (ahead of the walker), treats PRP2 as a page when
``total`` fits PRP1 and one page and as a list otherwise, and reads the list
entry of each page through the admin read client, following chains from
PRP2. The entry is chosen in one cycle and its address is added in the
next. The position of the next byte in the command's data is kept relative
to the end of the part in PRP1, negative inside that part, in a register
that advances with the moved count. It is set up once per move by one add of
the command offset and the PRP1 page offset less one page, in the cycle that
also registers the list entry count and the choice between a PRP2 page and
a list. The length and address of each chunk then follow from the relative
position by one subtraction and a mask, with no compare in front. Toward the host, each chunk is
staged in a 512-byte buffer from the buffer rows and then written. The
staging shift and lane range of each row are registered with its buffer read,
and the chunk's last row in the cycle after the chunk is cut, so no sum from
the moved count lies in front of the staging rotation. From the host, bytes
are assembled into whole rows with a shift registered ahead of the first
beat, and the last partial row of a move
is written with zeros after its last byte. ``move_done`` reports an error
when PRP2 used as a list is not 8-byte aligned, when PRP2 used as a page, a
list entry or a chain pointer has a nonzero page offset, and for any
``DMA_ERROR`` or ``DMA_RETIRED``. The move stops after the chunk that saw the
error, once its writes are answered.

Limits
------

* The chunker moves one beat per cycle in steady state. A beat that holds
  bytes of two chunks takes two cycles, and such a chunk also needs one more
  beat on the host. With the host write channel always ready and eight tags
  in 512-byte packets, the ``d2h_rate`` test measures 1.00 beats per cycle of
  offered data for PRP lists at host offset 0 and 100h, and 0.97 to 0.98 for
  SGLs at host offset 0 and 100h with data blocks of random whole beats.
* A segment end reached less than three cycles after the previous one waits
  for the read-ahead.
* A packet of a tag that has another packet in flight, not directly ahead of
  it, waits for that packet's cursor write.
* At most four packets are between their first beat and their cursor write,
  and packet setups start at least two cycles apart, which limits the rate
  only for packets of one or two beats.

Testbench
---------

``dv/unit/prp_sgl`` drives the unit with a context table, a host memory with
per-client in-order read data, random latency and gaps, error blocks, a
back-end model and reference models of the PRP, SGL and chunk rules. Every
host access is checked against the bytes of the live lists and buffers, and
every packet against the reference chunk sequence. The testbench sends the
tag-free event at the end of every command and then checks that the tag owns
no slot.

=============== =================================================================
test            content
=============== =================================================================
prp_sweep       4 KiB pages, sizes 512 B to 128 KiB in steps of 4.5 KiB, random
                PRP1 and list offsets (chains near page ends), both directions
prp_small       every multiple of 512 bytes up to 128 KiB, both directions
page16k         16 KiB pages
dr10            five 4 KiB reads at PRP1 offset 100h with 512-byte packets
abort           aborts in mid-write, then a 128 KiB write on the recovered credits
poison          read errors (poison, ``data_err``) and write errors
walk_errors     PRP offset, chain alignment, list read error, PRP2 alignment
chain_offset    128 KiB lists whose first page holds n - 1 data entries (n = 1
                to 8, up to 6 with 16 KiB pages) and then a chain pointer at
                page offset 8k (k = 0 to 16), with 4, 8 and 16 KiB pages. Only
                the list bytes that the rules let the walker read are readable.
sgl             24 random multi-segment SGLs, five SGL error cases, and segment,
                last segment and first descriptors of subtypes 1h and 2h
meta            metadata descriptors ahead of single data blocks and walked
                SGLs (512-byte and 4 KiB blocks), segment, last segment, bit
                bucket and subtype 1h descriptors, blocks one byte short, read
                errors, descriptor errors ahead of data walk errors and the
                reverse, SGLs with metadata but without ``meta_walk``, and one
                slot for a function whose single blocks must not hold it
admin           moves to and from the host across PRP1, PRP2 pages and lists
admin_chain     moves in the page of a list's one data entry and in the page
                behind its chain pointer at page offset 8k (k = 0 to 16), 4 and
                16 KiB pages, both directions
quota           one slot for one function and a minimum for another
slot_release    walked reads that the back end ends after some packets or whose
                data is dropped whole, first with one slot for their function
                so that each walk needs the slot of the one before, then mixed
                with complete reads
d2h_rate        reads of eight tags in 512-byte packets with every port ready, PRP
                lists and SGLs at host offsets 0 and 100h, beats taken per cycle
                of offered data, failing below 0.95, then 64 reads of up to 1.5
                KiB at random offsets (one-beat packets between other tags)
bme_clear       128 KiB list transfers of one function whose requests the DMA
                retires for 4,000 cycles (walks end with Data Transfer Error,
                packets go poisoned, read data stops as be_port drops it), while
                another function runs, then clean transfers of the first one
flight_full     one-beat reads of twelve tags while the device-to-host host
                writes are held, so that the chunk buffers fill, the stream
                stage stops and four packets wait in the packet list, then the
                writes are released and every tag's host data is checked
meta_h2d        writes with metadata, 512-byte and 4 KiB blocks, PRP1 offset
                100h, a 36 KiB write with 4 KiB blocks across the 32 KiB
                group edge, metadata buffers just short of a 512-byte host
                boundary, SGLs, and writes without metadata beside them; the
                expected order of metadata and data chunks comes from the
                reference rule in the testbench package, and a metadata chunk
                must return no credit
meta_read_error metadata reads that fail: poisoned metadata beat and
                ``data_err``
no_write        reads whose beats are unwritten from an offset on, at a packet
                start, inside a chunk, in a later packet and from offset 0;
                bytes before the offset are written once, none after, and every
                packet reports ``data_dec``
meta_d2h        reads with metadata writes gathered as ``hal_pi`` does, in
                packets of up to 8 KiB; each write must be issued before its
                packet's ``data_dec``, and every metadata byte is written once
=============== =================================================================
