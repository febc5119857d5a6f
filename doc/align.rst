Aligner
=======

The aligner (``knp_align``) turns a fetch block from the I-cache into groups
of up to six instructions for the decoder. It takes one block at a time. In
the cycle the block arrives (C3) it reads the block's prediction from the FTQ,
finds the instruction boundaries, applies the predecode checks and registers
the first group, so the decoder sees the first group in C4. A block with more
than one group is held, and each later cycle registers its next group. The
next block is taken in the cycle after the held block's last group has been
registered, so blocks follow each other without a bubble.

The block analysis is combinational and sits in ``knp_align_scan``. The
holding register, the group selection and the output registers are in
``knp_align``. The analysed block type ``knp_align_blk_t`` is in
``knp_align_pkg``, which must be compiled before both modules.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - Clock and synchronous active-low reset
   * - ``i_blk_valid``, ``o_blk_ready``
     - in, out
     - logic
     - Block handshake with the I-cache
   * - ``i_blk``
     - in
     - ``knp_fetch_blk_t``
     - Pointer, start, bad flag, 17 parcels with predecode and fault codes
   * - ``o_pred_rd_ptr``
     - out
     - ``knp_ftq_ptr_t``
     - Pointer of the block on ``i_blk``, combinational
   * - ``i_pred_rd``
     - in
     - ``knp_pred_t``
     - Prediction of that block, combinational from the FTQ
   * - ``i_flush``
     - in
     - ``knp_flush_t``
     - Squash of the fetch pipeline
   * - ``i_squash``
     - in
     - ``knp_flush_t``
     - The FTQ's registered override squash. It must equal
       ``i_flush`` unless ``i_flush`` is a valid flush with ``all`` set. The
       pointer compares of the flush read it, so the back-end redirect
       pointer stays off them
   * - ``i_trim_valid``, ``i_trim``
     - in
     - logic, ``knp_trim_t``
     - Trim of a started block overridden in S3, one cycle after the
       override, from a register
   * - ``o_trim_fail``
     - out
     - logic
     - The trim found no conditional branch at its taken end, registered
   * - ``o_pd_redirect_valid``
     - out
     - logic
     - One-cycle predecode override, registered
   * - ``o_pd_redirect``
     - out
     - ``knp_pd_redirect_t``
     - Pointer and corrected prediction of the overridden block
   * - ``o_grp_valid``, ``i_grp_ready``
     - out, in
     - logic
     - Group handshake with the decoder
   * - ``o_grp``
     - out
     - ``knp_align_grp_t``
     - One group, registered. Its lane valids are zero while ``o_grp_valid``
       is low

``o_blk_ready`` is asserted when no block is held, and it does not depend on
``i_grp_ready``, so the ready chain from the micro-op queue ends at the
aligner. A block that arrives while the output register is full and not being
read is analysed and placed in the held slot, and its first group is
registered when the output frees. While later blocks are being dropped after a
fault ``o_blk_ready`` is asserted whatever the decoder does. ``o_blk_ready``, ``o_grp_valid`` and
``o_pd_redirect_valid`` are low while ``i_rst_n`` is low.

Boundaries and block end
------------------------

Parcel 0 starts an instruction, and each instruction starts in the parcel
after the previous one ends, according to the predecode ``len32`` bit of its
first parcel. The boundaries are found in segments of four parcels. Each
segment is evaluated for both ways it can be entered, at an instruction start
or in the upper half of a 32-bit instruction from the previous segment, and a
chain of five selects joins the segments. The instruction number of each
parcel, which the group selection uses, is formed the same way.

The nominal last parcel is 15, or the last parcel before the 4 KiB page end
when that comes first. When a 32-bit instruction starts in the nominal last
parcel (a straddler), the block's fall-through end is one parcel later.
Otherwise it is the nominal last parcel. The instructions that start at or
before the nominal last parcel form the fall-through block.

The instructions of the fall-through block are then scanned in program order
for three events, and the first event decides how the block ends:

1. The instruction touches a faulting parcel (its first parcel, or the second
   parcel of a 32-bit instruction).
2. The block is predicted taken and ``end_ofs`` lies in this instruction.
3. The instruction is a direct jump (predecode ``PD_JAL``: JAL or C.J).

At a single instruction a fault comes first, then a correct predicted-taken
end, then a direct jump. A predicted-taken end is correct when ``end_ofs`` is
the last parcel of the instruction and its predecode class is not ``PD_NONE``.

Predecode checks
----------------

.. list-table::
   :header-rows: 1

   * - Case
     - Block delivered up to
     - Corrected prediction
   * - Predicted-taken end correct, no earlier event
     - the predicted end
     - none
   * - Not predicted taken, no event, ``end_ofs`` equal to the fall-through
       end
     - the fall-through end
     - none
   * - Direct jump before the predicted end, or at the end without a correct
       predicted-taken end
     - the jump
     - taken at the jump's last parcel, ``CFI_CALL`` for a 32-bit JAL whose
       ``rd`` is x1 or x5, else ``CFI_JUMP``, target the jump's PC plus its
       immediate (48-bit wrap)
   * - Predicted-taken end that is not the last parcel of a control transfer,
       or that lies beyond the fall-through end
     - the fall-through end, or the first faulting instruction after the
       rejected end
     - not taken, ends at the fall-through end
   * - Not predicted taken, ``end_ofs`` different from the fall-through end
     - the fall-through end
     - not taken, ends at the fall-through end
   * - Fault before any other event
     - the faulting instruction
     - none

A corrected fall-through prediction has ``cfi`` set to ``CFI_NONE`` and
``target`` set to the fall-through address, start plus twice the end offset
plus two. In every corrected prediction a branch entry stays unchanged when
it is valid and its offset is at or before the new end. Every other entry is
cleared to zero. The predicted CFI type is not checked, nor is the predicted
target of a direct jump, so a wrong one is left to the back end.

The override is sent on ``o_pd_redirect`` in the cycle after the block is
taken. The aligner applies the corrected end to the block itself, so the
block is not fetched again and the FTQ answers with a flush of the younger
blocks only. A jump found after an incorrect predicted-taken end is not
reported, because only the first event of a block acts. The block then falls
through past that jump, which the back end later redirects.

Groups
------

The delivered instructions are sent in program order, up to six per group,
with valid lanes contiguous from lane 0. The group also carries the block's
pointer, start address, bad flag and the target of its final prediction, and
``last`` is set on the block's final group.

.. list-table::
   :header-rows: 1

   * - Lane field
     - Value
   * - ``raw``
     - The instruction bits, a compressed instruction in bits 15:0 with the
       upper bits zero. Zero on a fault lane
   * - ``len32``
     - 32-bit instruction. Zero on a fault lane
   * - ``first_ofs``
     - Start-relative offset of the first parcel
   * - ``fault``, ``fault_upper``
     - See below
   * - ``pred_taken``
     - The instruction ends a block whose final prediction is taken
   * - ``fuse_next``
     - The instruction and the next lane form a fused pair

Pairs are found greedily from the block's first instruction with the
package functions ``fuse_key`` and ``fuse_pair``. Both instructions must be
delivered, neither may be a fault lane, and both first parcels must lie in
the same aligned 32-byte window. A pair is never split across groups. When
the first instruction of a pair would take lane 5, the group stops at five
instructions and the pair opens the next group. A block has at most 16
instructions and takes at most three cycles, with or without pairs.

S3 trim
-------

A block can arrive in its own S3 cycle, before its prediction is final, and
is then analysed with the S2 prediction. Fetch starts no earlier than S1 and
the I-cache delivers no earlier than S3, so no group of such a block has left
the aligner before the next cycle. When the S3 override trims the block, the
trim (``i_trim_valid``, ``i_trim``) arrives in that next cycle, the trim
cycle, while the block's first group is in the output register and the rest,
if any, is the held block. A block that arrives in the trim cycle reads the
final prediction and needs no trim. A block whose own predecode override is
in the override register in the trim cycle is left alone, because that
override replaces the prediction.

The output group decides when one of its lanes ends at or past ``end_ofs``,
or when it is the block's last group and the held block is another one.
Otherwise the held block decides. A taken trim applies when the instruction
whose last parcel is ``end_ofs`` is present, not yet sent, and a conditional
branch (BEQ to BGEU, C.BEQZ or C.BNEZ, found from its first parcel). A trim
without ``taken`` always applies. When it applies:

* Output lanes whose last parcel is past ``end_ofs`` are dropped, the lane
  that ends at ``end_ofs`` gets ``pred_taken`` from ``taken`` and every other
  lane loses it, ``last`` is set when a lane reaches ``end_ofs``, and a taken
  trim sets the group's ``pred_target``.
* The held block's instruction count ends at that instruction, its taken
  flag moves there, and a taken trim sets its ``pred_target``. A held block
  whose end falls in the output group is dropped.

The output port shows the trimmed group in the trim cycle, so the decoder
never takes the old one, and the change is kept while the group waits. When a
taken trim does not apply, nothing changes and ``o_trim_fail`` is asserted in
the next cycle, unless a flush hits the block. All compares start at the
trim register, the group register and the held block.

Faults
------

The first instruction that touches a faulting parcel becomes the block's last
lane, with ``fault`` set to the code of the first faulting parcel it touches.
``fault_upper`` is set when its first parcel was fetched and only its second
parcel faulted, as for a straddler into a faulting page. Predecode checks do
not act at or after a faulting instruction. A block whose predicted-taken end
is rejected is extended towards its fall-through end, and it still ends at
the first instruction after the rejected end that touches a faulting parcel.
The override is sent for such a block as well. A block with ``bad`` set gives
one fault lane at parcel 0 with the fault code of parcel 0, or an access
fault when parcel 0 carries none.

After a block with a fault lane has been taken, every later block is taken
and dropped. Dropping stops with the first flush that hits the faulting
block. A back-end redirect (``all`` set) always does. A flush of an older
block also does, because the faulting block was then on a wrong path and
fetch continues at the corrected address.

Flush and reset
---------------

A flush drops the held block and the registered group when it hits their
pointer, and a block that arrives in the flush cycle is taken and dropped when
it is hit. A group shown in the flush cycle can still be taken by the decoder
in that cycle, so the decoder must apply the same flush to its input. An
override for a block already taken is still sent if a flush hits the block in
the following cycle.

Reset clears the held block, the output register, the override register and
the drop state. A block can be taken in the first cycle after reset.

Timing
------

The aligner holds four groups of flops: the group register, the held block
with its next instruction number, the drop state and the override register.
Two paths set the cycle time. One starts at the block input and runs through
the boundary segments, the instruction numbering, the lane selection and the
raw-bit select into the group register. The other starts at the FTQ read data
(``i_pred_rd``), which arrives late in the cycle, and ends in the lane limits,
``last``, ``pred_target``, the held block and the override register.

The prediction is therefore kept off the event scan. Faults and direct jumps
do not depend on it, and they are scanned in program order as soon as the
block arrives. For each of the 17 end offsets that a taken prediction can
name, the block end that this offset would cause is then prepared: whether
the instruction that holds the parcel comes before the first fault or jump,
and the instruction count, lane limits, taken lane, override decision and
jump flag that follow. One more entry holds the block end without a
predicted end, which applies when the block is not predicted taken or its
end offset lies past parcel 16. The end offset and the taken bit are decoded
to one-hot once and pick one entry with an AND-OR select.

The lane limits are kept as a thermometer (the count above each lane number
from 0 to 6), so the valid lanes, ``last``, the split of a pair at lane 5
and the held-block valid bit need no compare after the select. The limits of
a held block come from its stored count, and the held valid bit picks the
source after both are ready.

The fault lane is marked without the prediction as well. A block that is cut
at a taken end or a direct jump before its first fault never delivers the
faulting instruction, so the mark changes no group. Only the drop after a
fault waits for the selected block end. The jump target adder starts from the
first direct jump in the block, which does not depend on the prediction, so
it runs alongside the scan. The branch entries of the override are compared
with both possible new ends before the jump decision is known.

The flush comes from a register in the FTQ, except for a back-end redirect,
which arrives from the port. The group register and the held block load
without it, and only their valid bits depend on it.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_grp_stable``
     - A group that is not taken stays unchanged unless a flush hits it
   * - ``a_blk_stable``
     - A block that is not taken stays on the input unless a flush is
       present (a requirement on the I-cache)
   * - ``a_lanes_contiguous``
     - Valid lanes start at lane 0 and have no gaps
   * - ``a_pair_whole``
     - A lane with ``fuse_next`` is followed by a valid lane, and lane 5 never
       has it
   * - ``a_lane_order``
     - Each lane starts in the parcel after the previous lane ends
   * - ``a_group_follows``
     - A group continues its block where the previous group ended, or starts
       at parcel 0
   * - ``a_lane_in_block``
     - Every lane starts before parcel 16 and ends by parcel 16
   * - ``a_fault_last``
     - A fault lane is the last lane of the block's last group
   * - ``a_held_after_group``, ``a_no_use_while_dropping``,
       ``a_ready_in_reset``
     - Control invariants
   * - ``a_stop_first``, ``a_redirect``, ``a_block_end``
     - The late choice in ``knp_align_scan`` matches a scan of all three
       events in program order: the instruction that ends the block, the
       override decision, and the count, lane limits, taken lane, jump and
       fault of the block end
   * - ``a_stop_onehot``, ``a_end_in_block``, ``a_fault_first``
     - Invariants of the block analysis in ``knp_align_scan``

Testbench
---------

The unit test ``align`` (``make test-align``) drives blocks with random
valid and ready timing, plays the FTQ read port, and compares every group and
every override against a reference model that walks the block one
instruction at a time. The read port returns the block's prediction only
while the block is on the input, and random data otherwise. The testbench
answers an override with a flush of the younger blocks and a delivered fault
with a back-end flush, and it fetches squashed blocks again with new
pointers.

.. list-table::
   :header-rows: 1

   * - Phase
     - Stimulus
   * - shapes
     - All-compressed, all-32-bit and mixed blocks at every start parcel
   * - straddlers
     - Full blocks with a 32-bit instruction in parcel 15, with right and
       wrong fall-through lengths, and a predicted-taken straddling branch
   * - page ends
     - Blocks cut at the page end, straddlers into a faulting next page
       (page and access faults), faults inside the page
   * - overrides
     - Direct jumps with every link register before a predicted end, in a
       fall-through block and as the last instruction. Predicted ends on
       non-CFIs, inside 32-bit instructions and beyond the block, also with
       a fault further on. Wrong fall-through lengths. Jump targets that wrap
       at 48 bits
   * - fusion
     - Pairs at every lane of the first two groups, pairs across a window
       edge and blocks made of pairs only
   * - random (three phases)
     - 6,000 random blocks with random predictions, faults and bad blocks,
       random flushes, decoder backpressure, and resets in mid-traffic

In the random phases, 15% of the blocks taken without an override or a
fault get a trim in the next cycle, with the squash of the younger blocks.
The trim ends at a conditional branch, at another instruction, inside a
32-bit instruction, or at the predicted taken branch with ``taken`` clear.
For an end at a conditional branch the expected groups are those of the
model run with the trimmed prediction, for a clear ``taken`` the taken flags
are cleared, and otherwise the groups stay and ``o_trim_fail`` must follow
in the next cycle. The branch check of the testbench reads the encoding of
the instruction.

The test fails when any stimulus class above was never reached, as counted
from the model, including each kind of trim and a trim of a held block.
