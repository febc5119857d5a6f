Micro-op queue (knp_uq)
=======================

The micro-op queue takes micro-ops from the two fetch streams, the decoder
and the micro-op cache, and hands them to the back end in program order, up
to eight per cycle. It is a 64-entry circular buffer in flops with a head
index and an occupancy count, followed by an output register of eight lanes.
A write group is rotated onto the ring at the tail, and the output register
reloads from the ring as it will be after the write of the same cycle, so a
micro-op written in cycle *t* can be at ``o_uop`` in cycle *t* + 1.

The output register is a copy of the first entries of the ring. Entries stay
in the ring, and count toward ``o_count``, until the back end takes them.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``DEPTH``
     - ``UQ_DEPTH`` (64)
     - Ring entries, a power of two
   * - ``DEC_LANES``
     - ``DEC_WIDTH`` (6)
     - Lanes of the decoder stream
   * - ``UC_LANES``
     - ``UC_WIDTH`` (16)
     - Lanes of the micro-op cache stream, at least ``DEC_LANES`` and at most
       ``DEPTH``
   * - ``OUT_LANES``
     - ``OUT_WIDTH`` (8)
     - Output lanes, at most ``DEPTH``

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
     - The decoder group is taken this cycle (written or discarded)
   * - ``i_uc_valid``, ``i_uc_lane_valid``, ``i_uc_uop``, ``i_uc_last``
     - in
     - Micro-op cache group, same rules
   * - ``o_uc_ready``
     - out
     - The micro-op cache group is taken this cycle
   * - ``i_flush``
     - in
     - Squash from the FTQ (``knp_flush_t``)
   * - ``i_final_ptr``
     - in
     - Oldest FTQ entry that is not final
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

The FTQ pointer of a group is read from lane 0 (``uop.ptr``), which must
carry it even when ``lane_valid`` is zero. Every valid lane of a group must
carry the same pointer.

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
An empty group with ``last`` set is legal and only advances ``expected``.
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

The FTQ's flush of an S3 override arrives one cycle after the override, while
the block already counts as final in the override cycle. When the override
fetches the block again, its old micro-ops can reach the output register in
that cycle. Output lanes hit by a flush without ``all`` are therefore not
shown on ``o_lane_valid`` and ``o_valid``, and the flush removes them. They are
always lanes loaded in the previous cycle, so no offered lane is withdrawn.
The back-end redirect (``all`` set) hides nothing, because its own cycle may
still show lanes.

While ``o_valid`` is asserted and ``i_ready`` is low the group is held
unchanged: lanes are never added. A flush in that cycle removes the flushed
lanes, which always form a suffix of the group.

Each output micro-op is the queued ``knp_uop_t`` with ``ftq_idx`` set to
``ptr[4:0]`` and the PC and predicted target extended to 64 bits:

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

The extension is applied when the output register loads, with ``i_csr`` and
``i_pc_hi`` of that cycle. Both change only with a back-end redirect, which
empties the output register.

Flush
-----

A flush removes every queued micro-op whose pointer ``flush_hits``. Because
the ring is in program order, the removed entries are a suffix of the ring,
and the occupancy becomes the number of surviving entries. The output
register is refilled from the survivors in the same cycle, so it never shows
a flushed micro-op in the cycle after the flush. A group taken by the back
end in the flush cycle itself is delivered.

``expected`` is updated after the write of the flush cycle:

.. list-table::
   :header-rows: 1

   * - Flush
     - New ``expected``
   * - ``all``
     - ``ptr + 1``
   * - ``inclusive``
     - the older of ``expected`` and ``ptr``
   * - neither
     - the older of ``expected`` and ``ptr + 1``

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

The longest path starts at the stream group pointers, compares them with
``expected`` and the flush, selects the stream, rotates the group onto the
ring, reads the eight output lanes from the updated ring and compares their
pointers with ``i_final_ptr``. The flush survivor count (a pointer compare
and a 64-bit population count) joins it before the output lane limit.
``i_ready`` only selects between holding and reloading the output register.

Assertions
----------

The module carries concurrent assertions for simulation: occupancy at most
``DEPTH``, the output group within the ring, an empty output register only
with an empty output group, contiguous output lanes, a held
group stable unless flushed and never growing, flushed entries forming a
suffix, a write never meeting a flush, one stream per expected block, and
program order along the output (pointers never older than the lane before,
``ofs`` increasing within a block). They are left out under ``FORMAL``,
where the proof harness states its own properties.

Verification
------------

The unit testbench (``make test-uq``) drives both streams from a model of the
FTQ with random block sizes of 1 to 16 micro-ops, random stream choice per
block, groups of up to 6 or 16 lanes, blocks presented out of turn, random
progress of the final pointer, flushes of all three kinds, stale groups after
a redirect, random back-end backpressure and resets in mid-traffic. A
reference model keeps the surviving blocks in program order and checks every
delivered lane, the PC extension, ``o_count``, each stream's ``ready`` and
that nothing is left after a drain. It also runs the formal harness with
random choices, so the proof properties run as concurrent assertions.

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
to the newest, and overrides of any block that is not final. Live pointers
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
  write cursor, ``expected`` equals the write cursor's block, and the output
  register is a copy of the first ring entries, all final.
* The harness state is consistent (pointer window, one block per stream,
  stream progress equal to the write cursor).

The last three are the strengthening that makes the property inductive. The
proof is complete: the base case and 1-step induction both pass with
``smtbmc`` and Bitwuzla, in about 5 minutes. The unit testbench runs the same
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
groups) and the PC extension are covered by simulation only. The harness
never flushes a final block, so the hidden output lanes of a late S3 flush
are outside the proof as well.
