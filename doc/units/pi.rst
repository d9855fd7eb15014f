Protection information unit
===========================

``hal_pi`` checks, generates and strips the protection information of the
16b guard format and moves block metadata between the back-end streams and
the host. It sits on both data paths: host-to-device beats pass from the
mover through ``hal_pi`` to the back-end port, and device-to-host beats pass
from the input stage of the back-end port through ``hal_pi`` to the
chunker. Each direction is a pipeline of four registers that takes one beat
per cycle and stalls as a whole when its output is not taken. The modules are
in ``rtl/pi`` and the shared types in ``hal_pi_pkg``.

============== =============================================================
module         contents
============== =============================================================
hal_pi         command tables, errored-tag clear, error join
hal_pi_guard   guard network for one beat with any run of valid byte lanes
hal_pi_table   per-tag command fields behind ``hal_ram_1r1w``
hal_pi_h2d     host-to-device engine: function contexts, metadata groups,
               checks, generation, poison, ``h2d_done`` order, busy flags
hal_pi_d2h     device-to-host engine: guard context RAM, checks, errored
               tags, metadata gather
============== =============================================================

Command tables
--------------

A command's fields are written at ``cmd_i.tag`` in the cycle that
``cmd_valid_i`` is high. Two copies are kept, one read by each engine, each
as a 1,024-entry ``hal_ram_1r1w`` that maps to register-file macros. The
host-to-device row holds the function, META, the metadata flag of the host,
the PI type, PRINFO, the block size (one bit, 512 bytes or 4 KiB), ILBRT,
LBAT and LBATM, 77 bits in all. The device-to-host row drops the function
and adds the 64-bit metadata address, 136 bits. Each engine reads the row of
every beat in the cycle it takes the beat. The table has no bypass, so a
row must be written at least two cycles before the first beat of its tag
reaches ``hal_pi``; ``hal_pi_table`` asserts this. The write also clears the
tag's errored bit in the device-to-host engine.

Guard network
-------------

``hal_pi_guard`` computes the running guard of a block over one beat in two
stages. Stage 1 takes the CRC with initial value 0 of the whole beat, with
the lanes outside ``keep`` set to zero, as one XOR tree per guard bit, and
counts the run's bytes *n* and the lanes after the run *t*. Leading zero
lanes do not change a CRC with initial value 0. Stage 2 removes the *t*
trailing zero bytes by a multiplication by x\ :sup:`-8t` modulo the
polynomial, which exists because the polynomial has a constant term, and
selects the matrix of x\ :sup:`8n`. The caller then forms the new guard as
the old guard times the x\ :sup:`8n` matrix plus the CRC of the run, four
XOR levels after a 16-bit multiplexer, which is the only loop of the
network. The matrices are computed at elaboration by constant functions.
The beat width is a parameter, so the proof runs at a smaller width.

Host to device
--------------

The engine keeps a context per function, because the mover serves one write
per function at a time: the tag, the running guard, two 64-byte metadata
groups, and the poison, failure and host error state. A beat whose tag
differs from its function's context starts a new context. The context ends
when the write's ``h2d_done`` leaves the engine and when ``fn_clear_i`` is
high, so a tag used again by the same function starts afresh.

========= ==================================================================
stage     work
========= ==================================================================
input     beat index in the packet, table read, guard network stage 1
1         block index, first and last beat of a block, guard network stage 2
2         running guard of the context, metadata beat written into the
          group it belongs to, block metadata selected, reference tag
3         checks, generated PI, poison, context state, ``err``
output    beat to the back-end port; metadata beats end at stage 3
========= ==================================================================

A metadata beat (``meta_chunk`` set) of group *j* writes its ``keep`` bytes
into group buffer *j* mod 2 of the function and is not passed on. The
metadata of block *k* is read from group buffer (*k* / 8) mod 2 at byte
8(*k* mod 8). A data beat holds the last byte of its block when its lane 63
is valid and its offset plus 64 is a multiple of the block size. On that
beat the engine, for a namespace with metadata, sets ``meta_valid`` and
``meta``: the generated PI (the guard, LBAT, and ILBRT + *k*, or ILBRT for
type 3) when PRACT is set on a PI type, and the host's metadata otherwise.
The host's PI is checked when the PI type is not 0 and PRACT is clear.

A failed check poisons the beat that holds the block's last byte and every
later beat of the write, and gives one ``err`` with the status of the first
failing block. A poisoned metadata beat poisons every later beat of the
write. After a metadata or data beat with poison, no block of the write is
checked, because its command ends with Data Transfer Error anyway.

``h2d_done`` is queued with the number of beats that had entered the engine,
including a beat taken in the same cycle, because the mover gives a write's
done with its last beat. It leaves one cycle after the last of those beats
has left. Metadata beats count as retired when stage 3 drops them, so a
cycle can retire two beats. With four stage registers a queued done waits
for at most 5 beats, which ``done_wait_a`` checks. ``fn_h2d_busy_o`` is high
while a beat of the function is in a stage register, stage 1 taking the
function from the table read, so it follows the mover's busy flag without a
gap.

Device to host
--------------

Packets arrive whole and one at a time, with full beats, starting at a
multiple of 512 bytes. The running guard of a block that spans packets is
kept per tag in a 1,024 x 16-bit ``hal_ram_1r1w``, read with every beat and
used on a packet's first beat, and written on its last beat. The RAM read of
a packet's first beat can miss the ends of the two packets ahead of it, so
those two writes are kept in registers and take precedence when their tag
matches. A beat that starts a block starts from guard 0, so rows are never
cleared.

At each block's last beat the PI is checked as PRCHK asks, whatever PRACT
says. The first failure of a tag sets its errored bit, gives one ``err`` and
one ``rd_err``, and sets ``no_write`` on the failing beat. Beats of an
errored tag pass with ``no_write`` set and are not checked, so the chunker
still sees every packet end. ``meta_valid`` and ``meta`` are cleared on the
output.

Blocks whose metadata goes to the host are gathered into writes of host
byte order in a 128-byte register. A write closes when the next block would
not fit in 64 bytes, when its end reaches a 512-byte host boundary, at the
packet's last beat and at a failure, which drops the failing block's
metadata. A block whose 8 bytes cross a 512-byte boundary, which a
metadata address that is not 8-byte aligned allows, is split at the boundary
and its rest starts the next write, so such writes are shorter than 8 bytes.
When a split block is in a packet's last beat, two writes close at once. The
second waits in a register behind the output, and the packet's last beat is
held back until that write is presented. A packet's last write is therefore
presented no later than the cycle in which its last beat leaves. The stream
stalls while stage 3 holds a beat that can close a write and there is no
room for two.

Errors
------

``err_o`` is registered. When both engines fail in the same cycle, the
device-to-host error waits one cycle in a slot of its own. Each engine can
fail at most once per block, so the slot cannot overflow, which an
assertion checks.

Verification
------------

The unit testbench ``tb_hal_pi`` drives both streams from a command model
written from the rules of the specification. The model computes every guard
bytewise from the polynomial, and checks itself against the published check
value D0DBh of the string "123456789". The host-to-device driver cuts each
write into chunks at random lengths, at 100h past every 512 bytes or at
512 bytes, sends each metadata group cut at 512-byte host boundaries ahead of
the first chunk that needs it, interleaves the writes of up to eight
functions by chunk, and pulses ``h2d_done`` after a write's last beat or,
as the mover does, in the cycle in which that beat is taken. The
device-to-host driver sends packets of 512 bytes to 4 KiB of interleaved
tags, often with the tag's next packet straight behind. The model predicts
every output beat, every metadata write with its address, length and bytes,
every ``err`` and ``rd_err``, and the order of ``h2d_done``. The scoreboard
also checks that a function is busy while one of its data beats is inside,
that it is not busy long after its last beat, that a done leaves after its
beats, and that a packet's metadata writes are presented by its last beat.
Outputs are taken at random. Tests run in both simulators.

======================= =========================================================
test                    content
======================= =========================================================
pi_unit_writes          random writes of eight functions, all types, PRACT and
                        PRCHK, a few faults
pi_unit_reads           random reads of interleaved packets, 4 KiB blocks across
                        packets, a few faults
pi_unit_mixed           both directions at once
pi_unit_byte_runs       chunks of 1 to 512 bytes, so runs start and end on any lane
pi_unit_prp_offset      512-byte blocks with chunks cut at 100h past 512 bytes, so
                        chunks end one metadata group and start the next
pi_unit_prchk           every PI type, PRCHK value and PRACT in both directions
pi_unit_escapes         application tag FFFFh, and reference tag FFFF_FFFFh on
                        type 3
pi_unit_fail_blocks     a fault in the guard, application or reference tag of
                        the first, a middle and the last block, both directions
pi_unit_fail_packets    read failures inside packets and at their ends, with the
                        tag's next packet straight behind
pi_unit_backpressure    outputs taken one cycle in four, metadata writes less
pi_unit_meta_poison     metadata beats with poison
pi_unit_done_with_beat  writes of eight functions back to back with a stalled
                        output, each done in the cycle of its last beat
pi_unit_fn_clear        a function cleared between writes, then a write with the
                        same tag and no done in between
pi_unit_reset           reset in mid-traffic, then traffic from the clean state
pi_unit_latency         every output ready, the cycles from a data beat taken at
                        an input to the same beat at its output, at most 4
======================= =========================================================

The proof ``pi_guard`` (see the formal proofs) compares the guard network
with a bytewise CRC in its harness at a reduced beat width, for every run of
valid lanes and every input guard.
