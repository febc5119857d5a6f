Micro-op queue (knp_uq)
=======================

The micro-op queue takes micro-ops from the two fetch streams, the decoder
and the micro-op cache, and hands them to the back end in program order, up
to eight per cycle. It is a 64-entry circular buffer in flops with a head
index and an occupancy count, followed by an output register of eight lanes.
The ring is built as eight banks of eight entries, where the bank of an entry
is its ring position mod 8. Eight consecutive positions fall in eight
different banks, so each output lane reads one bank through an 8-to-1 mux and
the eight bank outputs are rotated by the head. A write group of up to 16
lanes is rotated by the tail in two runs of eight lanes, so each bank takes at
most two lanes of a group, one from each run. The two lanes of a bank land on
adjacent rows, so they are sorted by row parity, and each entry has a single
write candidate.

The output register reloads from the ring as it stood at the start of the
cycle. Where a bank's position is at or past the tail, the bank takes the
first run of the incoming group instead, which the tail rotation has already
placed on that bank, and the same head rotation then brings the ring entries
and the bypassed lanes to their output lanes. A micro-op written in cycle *t* can therefore be at
``o_uop`` in cycle *t* + 1. The output register is a copy of the first entries
of the ring. Entries stay in the ring, and count toward ``o_count``, until the
back end takes them.

Storage
-------

An entry holds only the part of a micro-op that differs within its fetch
block. The PC and the predicted target are kept once per block, in one block
record per FTQ index.

.. list-table::
   :header-rows: 1

   * - Array
     - Fields
     - Bits
   * - Ring, 64 entries (``knp_uq_entry_t``)
     - ``op``, ``ptr``, ``ofs``, ``src_uc``, ``pred_taken``
     - 95 each
   * - Block records, 32 (``knp_uq_block_t``)
     - ``start``, ``bad`` (the block's ``pc_bad``), ``target``, ``trim``,
       ``trim_end``, ``trim_taken``
     - 104 each
   * - Block ends, 32
     - ring position after the block's last entry
     - 6 each

A write stores the record of its block at index ``expected[4:0]``, with the
start taken from lane 0 as ``pc - 2 * (ofs - op.npar)`` and the target from
the predicted-taken lane, if the group has one. Every group of a block stores
the same start. The queue holds micro-ops of at most 32 blocks, because the
FTQ has 32 entries and a block keeps its entry until it commits, so a record
is never overwritten while micro-ops of its block are queued. With a smaller
``DEPTH`` the queue keeps ``min(DEPTH, 32)`` records.

An output lane read from the ring gets its record through a second banked
read. The lanes of one output group hold consecutive blocks, at most eight,
so the records are banked by FTQ index mod 8 and read at the window that
starts with the block of the ring entry under the head. The output register
keeps the block start, ``bad`` and the target of each lane, and the port
rebuilds:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``pc`` (48 bits)
     - ``start + 2 * (ofs - op.npar)``
   * - ``pc_bad``
     - ``bad``
   * - ``pred_target`` (48 bits)
     - ``target`` when ``pred_taken`` is set, otherwise 0

``ofs`` names the last parcel of a micro-op and ``op.npar`` the number of
parcels after its first, so ``ofs - op.npar`` is the offset of the first
parcel. For a fused pair this gives the PC of its first instruction. A lane
taken from the bypass gets the start, ``pc_bad`` and target of the incoming
group, which are computed once from the group by the same rule.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``DEPTH``
     - ``UQ_DEPTH`` (64)
     - Ring entries, a power of two, at least ``2 * OUT_LANES``
   * - ``DEC_LANES``
     - ``DEC_WIDTH`` (6)
     - Lanes of the decoder stream
   * - ``UC_LANES``
     - ``UC_WIDTH`` (16)
     - Lanes of the micro-op cache stream, at least ``DEC_LANES`` and at most
       ``DEPTH``
   * - ``OUT_LANES``
     - ``OUT_WIDTH`` (8)
     - Output lanes and banks, a power of two. ``min(DEPTH, 32)`` must be
       at least ``2 * OUT_LANES``

The shipped build uses the defaults. The formal proof instantiates the same
module at smaller sizes.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - Clock and synchronous active-low reset
   * - ``i_dec_valid``, ``i_dec_lane_valid``, ``i_dec_uop``, ``i_dec_last``
     - in
     - Decoder group: lanes contiguous from lane 0, every lane of one block,
       ``last`` on the block's final group
   * - ``o_dec_ready``
     - out
     - The decoder group is taken this cycle (written or discarded). High
       while ``i_dec_valid`` is low, so that it never reads the pointer of an
       empty group
   * - ``i_uc_valid``, ``i_uc_lane_valid``, ``i_uc_uop``, ``i_uc_last``
     - in
     - Micro-op cache group, same rules
   * - ``o_uc_ready``
     - out
     - The micro-op cache group is taken this cycle. High while
       ``i_uc_valid`` is low
   * - ``i_redirect_valid``
     - in
     - Back-end redirect, taken from the port of ``knp_ifu``. It must equal
       ``i_flush.valid && i_flush.all``
   * - ``i_flush``
     - in
     - Squash from the FTQ (``knp_flush_t``), a back-end redirect or an
       override squash
   * - ``i_squash``
     - in
     - The FTQ's registered override squash (``knp_flush_t``). It must equal
       ``i_flush`` whenever ``i_flush`` is valid without ``all``, and it must
       not be valid while ``i_flush`` is not. Its value is free during a
       back-end redirect
   * - ``i_final_ptr``
     - in
     - Oldest FTQ entry that is not final. Its value is free during a
       back-end redirect
   * - ``i_trim_valid``, ``i_trim``
     - in
     - Trim of a started block overridden in S3, one cycle after the override
       (``knp_trim_t``)
   * - ``o_trim_fail``
     - out
     - The trim found no conditional branch at its taken end, from a
       register
   * - ``i_csr``
     - in
     - Privilege and translation mode for the PC extension
   * - ``i_pc_hi``
     - in
     - Bits 63:48 of the latest back-end redirect target
   * - ``o_valid``, ``o_lane_valid``, ``o_uop``
     - out
     - Output group of ``knp_uop_out_t``, lanes contiguous from lane 0
   * - ``i_ready``
     - in
     - The back end takes every valid lane of the output group
   * - ``o_count``
     - out
     - Occupied entries, including the group on the output

The FTQ pointer of a group is read from lane 0 (``uop.ptr``). Lane 0 of a
valid group is always valid, and every valid lane of a group carries the same
pointer. Within a block, every micro-op must satisfy ``pc = start + 2 * (ofs -
op.npar)`` for one ``start`` and one ``pc_bad``, and only a predicted-taken
micro-op, which ends its block, carries a nonzero ``pred_target``. Both
streams build their micro-ops this way, and the module asserts it.

Stream selection
----------------

The queue keeps ``expected``, the pointer of the oldest block that has not
been written completely. It is 0 after reset and advances by one when a group
with ``last`` is written. Each cycle a stream group is handled by the first
rule that applies:

.. list-table::
   :header-rows: 1

   * - Group pointer
     - Result
   * - Hit by this cycle's flush
     - Taken and discarded
   * - Older than ``expected``
     - Taken and discarded, so a stream can drain a stale block
   * - Equal to ``expected``
     - Written when every lane fits into ``DEPTH - o_count`` free entries,
       otherwise held
   * - Younger than ``expected``
     - Held, ``ready`` low

Both streams must never present the expected block in the same cycle. If
they do, the micro-op cache group is written and the decoder group is held.
A group is never empty, so every block written to the queue has at least one
entry and the blocks in the ring have consecutive pointers, which the banked
record read relies on.
The free-entry check uses the occupancy at the start of the cycle, not the
entries freed by the output handshake of the same cycle, to keep the back
end's ``i_ready`` out of the ready path.

Output
------

The output register reloads whenever the back end takes the group or the
output is empty. It takes up to ``OUT_LANES`` entries from the head, stopping
at the first micro-op whose block is not final, that is whose pointer is not
older than ``i_final_ptr`` in the cycle of the reload. A block can therefore
leave in the cycle after ``i_final_ptr`` passes it, and the output never
holds a micro-op that the FTQ can still override.

The FTQ's flush of a predecode or S3 override arrives one cycle after the
override, so micro-ops that it removes can reach the output register in the
override cycle. Output lanes hit by a flush without ``all`` are therefore not
shown on ``o_lane_valid`` and ``o_valid``, and the flush removes them. They are
always lanes loaded in the previous cycle, so no offered lane is withdrawn.
The back-end redirect (``i_redirect_valid``) hides nothing, because its own
cycle may still show lanes.

An S3 trim of a block whose fetch had started (``i_trim_valid``, the trim
cycle) changes only micro-ops that the micro-op cache wrote before the trim
cycle, because the cache and the aligner apply the trim in their own registers
from the trim cycle on, and a block reaches the decoder output no earlier than
the cycle after. Fetch starts no earlier than the block's S1, so at most one
group of the block, its whole block, was written, in the cycle before the
trim cycle. The queue keeps a copy of the last write (its pointer, and the
``ofs`` and the ``CLS_BRANCH`` flag of each lane) in registers, and the trim
applies when that write was made in the previous cycle for ``ptr``. That
block is then the youngest in the ring, because the trim cycle's flush removes
the younger ones, and its lanes whose ``ofs`` is past ``end_ofs`` are a suffix
of the ring. The queue counts them from the copy and removes them from the
occupancy as a flush would, hides them at the port and at the load of the
output register, and moves the block's recorded end back by their number.
The trim cycle's flush removes nothing from the ring, so the occupancy after
the trim is taken from the occupancy at the start of the cycle, which keeps
the flush compares out of it (``a_trim_keeps_ring``).
When ``taken`` is set and no lane of the copy ends at ``end_ofs`` with
``CLS_BRANCH``, nothing changes and ``o_trim_fail`` is asserted in the next
cycle.

An applied trim sets ``trim``, ``trim_end`` and ``trim_taken`` in the record
of the block, and for a taken trim also its ``target``. At the port, in a
held output register and at the load of the output register, a lane of the
block gets ``pred_taken`` when ``trim_taken`` is set and its ``ofs`` equals
``trim_end``, and clear otherwise, with ``pred_target`` following. In the
trim cycle the values come from the trim port, later from the record. Each
write of a block clears its ``trim`` bit. All compares start at registers.

While ``o_valid`` is asserted and ``i_ready`` is low the group is held
unchanged, except for a trim, which comes with a flush: lanes are never added. A flush in that cycle removes the flushed
lanes, which always form a suffix of the group.

Each output micro-op is the micro-op as it was written, with ``ftq_idx`` set
to ``ptr[4:0]`` and the PC and predicted target extended to 64 bits:

.. list-table::
   :header-rows: 1

   * - Condition
     - 64-bit value
   * - ``pc_bad`` (PC only)
     - ``{i_pc_hi, pc}``
   * - ``satp_mode`` not Bare and privilege below M
     - ``pc`` sign-extended from bit 47
   * - Otherwise
     - ``pc`` zero-extended

The extension uses ``i_csr`` and ``i_pc_hi`` of the cycle in which the output
register loads. The register keeps one copy of the translation flag and of
``i_pc_hi`` for the group, and adds and extends each lane at the port. Both inputs
change only with a back-end redirect, which empties the output register.

Flush
-----

A flush removes every queued micro-op whose pointer ``flush_hits``. The queue
evaluates the hit as ``i_redirect_valid || flush_hits(i_squash, ptr)``, which
gives the same result under the port rules for ``i_redirect_valid`` and
``i_squash``. A back-end redirect therefore reaches the pointer compares only
through ``i_redirect_valid``, and ``i_flush.ptr`` is used for the new
``expected`` alone. The recorded block end that a flush needs is read at the
pointer of ``i_squash``. Because
the ring is in program order, the removed entries are a suffix of the ring,
and the occupancy becomes the number of surviving entries. Every write also
records the ring position after the last entry of its block, next to the
block record. A flush that spares the block at the head and hits the block of
the youngest entry cuts the ring at the recorded end of the last block it
keeps (``ptr``, or ``ptr - 1`` for ``inclusive``). A flush that hits the head
block empties the ring, and one that spares the youngest entry removes
nothing. The output
register is refilled from the survivors in the same cycle, so it never shows
a flushed micro-op in the cycle after the flush. A group taken by the back
end in the flush cycle itself is delivered.

``expected`` is updated after the write of the flush cycle:

.. list-table::
   :header-rows: 1

   * - Flush
     - New ``expected``
   * - ``all``
     - ``i_flush.ptr + 1``
   * - ``inclusive``
     - the older of ``expected`` and ``i_squash.ptr``
   * - neither
     - the older of ``expected`` and ``i_squash.ptr + 1``

A write and a flush in one cycle never meet on an entry: a group that
survives the flush is the expected block, and no queued entry is younger than
it.

Reset
-----

During reset the ring is empty, both stream ``ready`` outputs and ``o_valid``
are low, and the payload registers keep whatever they hold. ``o_valid`` is
gated by ``i_rst_n`` because the output register clears only at the first
clock edge of reset. A group offered in the first cycle after reset with
pointer 0 is written.

Timing
------

The output register loads its data from the ring at the start of the cycle,
so the bank read and the record read start at flops, and the PC adder sits
between the register and ``o_uop``. The bypass banks are selected by the
number of ring entries past the output group, which is also a register
value, and the stream select of the incoming data compares the group pointer
with ``expected`` only. Each stream's block start is computed from its own
lane 0 before that select. The flush reaches the output lane valids through
one pointer compare per lane, and the occupancy through three pointer
compares and a read of the recorded block ends. These compares take their
pointer from ``i_squash``, which comes from a flop in the FTQ, so the
back-end redirect enters them only as one OR term, ``i_redirect_valid``,
which comes straight from the port of ``knp_ifu``. The FTQ forms
``i_final_ptr`` from the predecode override and the block in S3 as they stand
before a back-end redirect removes them (the BPU's ``o_s3_full``), so neither
the redirect valid nor its pointer reaches the refill through the FTQ and the
BPU. The refill ignores the final pointer in a redirect cycle, and the
redirect pointer that the FTQ forms from ``i_redirect`` reaches only the
``expected`` register. The ready of a
stream compares its lane valids with a mask of the free entries instead of
counting them. The data of the output register loads unless lane 0 is valid
and ``i_ready`` is low, which keeps the flush off its load enable.

In ``knp_ifu`` the decoder stream is connected to the decoder's
``o_unmasked_valid`` and ``o_unmasked_lane_valid``, which are its output
register without the flush mask. A group that the mask would remove belongs
to a block that the same flush hits, so the queue discards it by the first
rule of the stream selection and the handshake is unchanged. This keeps the
decoder's own flush compare off the path from ``i_redirect`` to the queue's
state. The micro-op cache builder still takes the masked outputs.

Assertions
----------

The module carries concurrent assertions for simulation: occupancy at most
``DEPTH``, the output group within the ring, an empty output register only
with an empty output group, contiguous output lanes, a held
group stable unless flushed and never growing, flushed entries forming a
suffix, a write never meeting a flush, one stream per expected block, and
program order along the output (pointers never older than the lane before,
``ofs`` increasing within a block). On the inputs they check that groups are
never empty and that PC, ``pc_bad`` and target follow the block rule above,
also against the record of a block that continues. A further assertion checks
that the queued blocks fit in the records, and one compares the survivor
count with a pointer compare on every entry. Three assertions check the port
rules of ``i_redirect_valid`` and ``i_squash`` against ``i_flush``. They are left out under
``FORMAL``, where the proof harness states its own properties.

Verification
------------

The unit testbench (``make test-uq``) drives both streams from a model of the
FTQ with random block sizes of 1 to 16 micro-ops, random stream choice per
block, groups of up to 6 or 16 lanes, blocks presented out of turn, random
progress of the final pointer, flushes of all three kinds with random
``i_squash`` and ``i_final_ptr`` values during each back-end redirect, stale
groups after a redirect, random back-end backpressure and resets in
mid-traffic. A
reference model keeps the surviving blocks in program order and checks every
delivered lane, the PC and target rebuilt from the block and their
extension, ``o_count``, each stream's ``ready`` and that nothing is left
after a drain. Blocks start at random addresses, and micro-ops of one to
four parcels (``op.npar`` 0 to 3) are mixed, so the offset of the first
parcel differs from ``ofs``. It also runs the formal harness with
random choices, so the proof properties run as concurrent assertions.

In five of the six random mixes the youngest micro-op cache block becomes
final and is offered whole now and then, and when the queue takes it the
next cycle is a trim cycle with the squash of the younger blocks. The trim
ends at a ``CLS_BRANCH`` lane, at a lane of another class, inside a
multi-parcel micro-op, or at the last lane with ``taken`` clear. The model
hides the lanes past the end and moves the taken flag and target for an end
at a branch or a clear ``taken``, and leaves the block unchanged otherwise,
and the test checks ``o_trim_fail`` in every cycle. It fails unless trims
that hide lanes, trims that clear the flag, refusals and trimmed lanes shown
in the trim cycle all occur.

.. list-table::
   :header-rows: 1

   * - Measurement
     - Result
   * - Micro-op cache stream, 16-micro-op blocks, back end always ready
     - 8.000 micro-ops per cycle sustained, peak 8
   * - Decoder stream, 12-micro-op blocks, back end always ready
     - 6.000 micro-ops per cycle
   * - Write to output, empty queue, either stream
     - 1 cycle

Formal proof
------------

``make formal-uq`` runs SymbiYosys on ``knp_uq`` with ``DEPTH`` 8, 2 decoder
lanes, 4 micro-op cache lanes and 2 output lanes. The harness
(``dv/formal/uq/knp_uq_fv.sv``) is an abstract FTQ that creates blocks of 1 to
7 micro-ops, hands each block to one of the two streams of the shared stream
model ``dv/formal/common/knp_stream_fv.sv`` (each stream holds one block at a
time, so a stream can hold a block younger than the expected one), advances the final pointer, and issues flushes of all three kinds: a
back-end redirect naming any block from the one before the delivery cursor
to the newest, and overrides of any block that is not final. During a
back-end redirect ``i_squash`` takes a free value without ``all``, as the
FTQ's squash register can hold a pending override then, and
``i_final_ptr`` takes a free value. Live pointers
stay within 12 blocks. Stream group sizes, valid, back-end ready and reset
are free inputs at every cycle.

Each micro-op is tagged with its block pointer, its sequence number in the
block (carried in ``ofs``) and an end-of-block mark (carried in
``op.word``). The harness keeps a delivery cursor and a write cursor, both a
block and a sequence number, and checks these immediate assertions:

* Every micro-op taken by the back end is the one at the delivery cursor,
  and its block is final. Together with the cursor update on a flush this is
  exactly-once delivery in program order of the surviving micro-ops.
* A stream handshake for a block that is not flushed in that cycle is for
  the block at the write cursor.
* The ring holds exactly the micro-ops from the delivery cursor up to the
  write cursor, ``expected`` equals the write cursor's block, the recorded
  end of each block in the ring is the position after its last entry, and
  the output register is a copy of the first ring entries, all final.
* The harness state is consistent (pointer window, one block per stream,
  stream progress equal to the write cursor).

The last three are the strengthening that makes the property inductive. The
proof is complete: the base case and 1-step induction both pass with
``smtbmc`` and Bitwuzla, in about 4 minutes of solver time. The unit testbench runs the same
harness with random choices, where the four checks are concurrent
assertions.

``make formal-ftquq`` proves the same property with ``knp_ftq`` in place of
the abstract FTQ (Verification, FTQ and queue proof).

This proof does not cover progress. ``make formal-delivery`` checks, with
``knp_ftq`` and at smaller sizes, that a final block is delivered within a
bound when every stall of the back end, the streams and fetch is bounded
(Verification, FTQ and queue delivery bound). Here a
queue that stops taking groups or stops delivering is caught by the
testbench, which checks each stream's ``ready`` against the model and has a
cycle watchdog. Groups that arrive for a block after it was flushed (stale
groups), the PC and target rebuilt from the block records and the PC
extension are covered by simulation only. The harness
never flushes a final block, so the hidden output lanes of a late S3 flush
are outside the proof as well.
