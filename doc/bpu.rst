Branch prediction unit
======================

``knp_bpu`` chooses the start of one fetch block per cycle, predicts where
the block ends and where the next one starts, and keeps the speculative global
and path histories. It holds no predictor arrays of its own. The L0 and L1 BTB
live in ``knp_btb``, the perceptron in ``knp_perc``, the indirect table and
the return address stack (RAS) in ``knp_ind``, and the blocks are written into
``knp_ftq``.

A block starts at any parcel and covers up to 16 parcels. It ends at the last
parcel of a predicted-taken control-flow instruction or at a 4 KiB page
boundary, and a 32-bit instruction that starts in its last parcel extends it
by one parcel. A block that falls through continues at
``start + 2 * (end_ofs + 1)``, so at ``start + 32`` for a full block and at
``start + 34`` after a straddler.

Structure
---------

``knp_bpu`` keeps the stage registers, the next-PC mux and the S3
perceptron override. Two parts are placed in modules of their own, and the
functions that several stages share are in ``knp_bpu_pkg``.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``knp_bpu_s2``
     - L1 check in S2: the slots of the L1 entry with RAS and indirect
       targets, the direction of each slot, the S2 prediction, its next PC
       and the compare with what S1 predicted
   * - ``knp_bpu_repair``
     - RAS repair registers, loaded from the checkpoint of the restarting
       block
   * - ``knp_bpu_pkg``
     - Default prediction, next PC, history steps, and the call, return and
       indirect tests of a prediction

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work for block B
   * - S0
     - The next-PC mux picks B's start. The L1 BTB, perceptron and indirect
       lookups are issued with it (``o_s0_valid``, ``o_perc_s0_valid``,
       ``o_ind_s0_valid``, ``o_s0_pc``, and the histories after block B-1)
   * - S1
     - The L0 BTB is looked up with B's registered start (``o_s1_pc``). A hit
       gives B's complete prediction, a miss gives the fall-through block.
       The prediction selects the next start in the same cycle, so a chain of
       L0 hits runs at one block per cycle. B is written into the FTQ at the
       end of S1 together with its history checkpoint and its perceptron
       indexes
   * - S2
     - The L1 and indirect results for B arrive and the RAS top is read. B's
       FTQ entry takes the S2 prediction, the L1 metadata, the RAS checkpoint
       and the indirect metadata. When the S2 prediction disagrees with S1 in
       the next start or in the history bits, B is overridden. B pushes or
       pops the RAS
   * - S3
     - The perceptron sums arrive. With ``i_perc_en`` set, the final
       prediction takes the perceptron direction of each conditional branch
       in the L1 slots, and B is overridden when it disagrees with S2. B
       becomes final at the end of S3, its sums go to the FTQ, and the L0
       write for B is issued

The next-PC mux has this priority: FTQ restart (back-end redirect, then
predecode override), S3 override, S2 override, the prediction of the block in
S1, and the held start.

A block leaves S0 only when the FTQ will have a free entry for it
(``i_room``) and neither the BTB, the perceptron nor the indirect table takes
its RAM for a forced training access (``i_s0_block``, ``i_perc_block`` and
``i_ind_block`` low). The BTB and the perceptron force every queued access
at once, except in a cycle with a back-end redirect (the units'
``i_s0_redirect`` input). The indirect table uses the wait counter module
``knp_train_force``, and its access is forced in the next cycle without a
redirect once it has been refused for its wait limit. A redirect target
therefore always leaves S0 in the redirect cycle unless the FTQ has no room.
A forced access gives way to every redirect and takes the first cycle without
one, so redirects in *n* consecutive cycles delay it by *n* cycles. The wait
is bounded only by the back end, and training that finds its queue full
meanwhile is dropped. A start
that cannot leave is held in S0 and chosen again in the next cycle. While the
BTB reports ``i_btb_ready`` low after reset, blocks leave S0 without an L1
lookup, S1 predicts fall-through and S2 checks nothing, so fetch runs during
the BTB sweep.

Overrides
---------

S2 builds its prediction from the slots of the L1 entry (``i_l1_meta`` and
both slot targets ``i_l1_target``). A conditional branch takes the bimodal
hint, except that with ``i_perc_en`` set a branch that the L0 prediction used
by S1 also holds keeps the L0 direction, because the perceptron decides it in
S3 and the L0 holds the last final direction. With ``i_perc_en``, ``i_ind_en``
and ``i_ras_en`` clear the S2 prediction equals the L1 prediction, which an
assertion checks. S2 compares
its prediction with the one S1 used. The entry is always rewritten with the
S2 prediction and the L1 metadata (``o_s2_valid``), which keeps the block end
exact for the aligner even when only the end offset differs.
The block is overridden (``o_s2_override``) when one of these differs:

* the next start, including the flag of an unrepresentable start,
* the number and values of the conditional-branch bits the block pushes,
* whether the block ends taken and, if so, bits 2:1 of the taken
  instruction's last parcel.

An override squashes the block in S1, which is not written to the FTQ, and
restarts S0 at the L1's next start with the history restored from B's
checkpoint and advanced by the L1 prediction. This costs one bubble. No
block younger than B has been written, so the FTQ flushes nothing.

S3 rebuilds the prediction from the same slots, with the same targets, with the perceptron
directions (``i_perc_s3_dir``, formed from the sum and the hint as the
perceptron manual gives) when ``i_perc_en`` is set,
the block was looked up in the L1 and the perceptron was read for it. It is
overridden (``o_s3_override``) under the same rules as in S2, compared with
the S2 prediction. The override squashes S1 and S2, rewrites the entry with
the final prediction (``o_s3_pred``) and restarts S0 at its next start with
B's checkpoint advanced by it. This costs two bubbles. In the next cycle the
FTQ flushes every younger block. B itself is never fetched again.

When ``i_s3_started`` is set (the FTQ's fetch pointer is past B, so B was
fetched with its S2 prediction), the override trims B (``o_s3_trim``), and
the fetch units bring B's micro-ops to the final prediction. When the final
prediction moves the end earlier or makes it taken, ``o_s3_pred`` is the
perceptron's prediction. When it only passes the branch that ends B's S2
prediction (S2 predicted B taken at a conditional branch that the final
prediction does not take at or before that end), B is cut at that end and
``o_s3_pred`` is the cut prediction:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``end_ofs``, ``br_valid``, ``br_ofs``
     - As predicted in S2
   * - ``taken``, ``br_taken``
     - 0
   * - ``cfi``, ``target``
     - ``CFI_NONE``, 0

S0 restarts at the parcel after that end, with B's checkpoint advanced by the
cut prediction, and the branches that the final prediction passes after the
end are predicted again for the new block. Both candidates come from S3
registers, so the select adds only the end compare to the override. The RAS
repair also applies the cut prediction. The L0 write keeps the uncut final
prediction, so the next visit predicts B whole. The FTQ keeps B's fetch and has
the fetch units clear the taken flag of its micro-ops.

Every trim loads a register set with the S2 prediction of B, its start, its
RAS checkpoint, and the next PC and histories that the S2 prediction gives.
A trimmed taken end that no fetch unit finds on a conditional branch comes
back as ``i_trim_fail``, from FTQ registers. S0 then restarts from that set,
S1 to S3 are squashed as in a restart, the RAS is repaired with the S2
prediction, and ``o_trim_pred`` gives the FTQ the prediction to store back.
``i_trim_fail`` ranks below a restart from the FTQ and above an S3 override
in the next-PC mux, so it adds no stage to the predecode restart path.

The sums arrive late in the cycle, so the S3 override reaches only the BPU's
own stage registers, the RAS repair register, the next-PC mux and the FTQ's
pointers. The S0 lookups of the BTB, the perceptron and the indirect table
take the restart in the same cycle, a path that meets timing in the
whole-design run of Synthesis and timing (430.2 ps of slack at the L1 BTB
macro row select). The outputs that feed the fetch units in the same cycle
leave it out: the FTQ write of the block in S1 (``o_wr_valid``), which the
FTQ can offer to fetch at once, and the S2 rewrite that the micro-op cache
reads (``o_s2_fetch_valid``). Both blocks are younger than B, and the FTQ drops
them and squashes what fetch took of them in the next cycle. The BPU's own S2
and S3 registers do not take them.

The micro-op cache also takes the S2 rewrite without the restart of the same
cycle, so the back-end redirect does not run through the BPU into its lookup.
``o_s2_fetch_valid`` is ``o_s2_valid`` without the restart term. A block in
S2 is younger than any entry that a restart names, so a back-end redirect
flushes it in the micro-op cache in the same cycle, and a predecode override
flushes it in the next.

A restart from the FTQ (back-end redirect or predecode override) squashes S1,
S2 and S3 and starts S0 in the same cycle. It wins over an S3 override, which
wins over an S2 override. A back-end redirect starts at its target with the
checkpoints and prediction of ``i_restart_*``. A predecode override starts at
the next start of its corrected prediction, formed from ``i_pd_restart_*``,
which the FTQ reads at the override's own pointer. The back-end redirect
therefore reaches S0 only through its target, its valid and the selects, and
the fall-through adder of the override waits for no read behind the redirect
index.

Return and indirect targets
---------------------------

In S2 the target of an L1 slot is replaced before the prediction is built:

.. list-table::
   :header-rows: 1

   * - Slot type
     - Target used
     - Condition
   * - ``CFI_RET``
     - RAS top (``i_ras_ckpt.top``)
     - ``i_ras_en`` (``CTRL.RAS_EN``) and the top entry is valid
   * - ``CFI_JUMP_IND``, ``CFI_CALL_IND``
     - indirect table target (``i_ind_s2_target``)
     - ``i_ind_en`` (``CTRL.IND_EN``), B was looked up in the table and it
       hit (``i_ind_s2_hit``)
   * - any other, or the condition fails
     - L1 slot target
     -

``CTRL.IND_EN`` also reaches the table itself, which misses every lookup and
leaves its RAM to training while the bit is clear. A replaced target that differs from the one S1 used gives an S2
override like any other next-start difference. A return or indirect jump
that has no L1 slot is predicted as fall-through and is left to the back-end
redirect.

A slot without a stored target (``i_l1_meta.slot_no_target``) is live in
S2 only when its target is replaced, and otherwise it is treated as absent,
so the block falls through past it or ends at the other slot. A return or
indirect jump whose target lies two or more 2 MiB regions from the block
start is therefore never predicted taken to a truncated target. Apart from the slot type, the replacement conditions come
from flops (the RAS top valid bit, the registered table hit and the
enables), so the extra term is evaluated in parallel with the offset compare
of the slot. Its effect on the S2 override path has not been measured with
``make synth``.

A direct jump or call whose target the L1 cannot hold has no slot. The
aligner redirects it at predecode with its full target, and the restart
pushes the RAS for a call, as for any call that missed the BTB.

The RAS is pushed and popped by the block that leaves S2 alive (not squashed
by a restart or an S3 override in that cycle). The operation follows the S2
prediction, or the S1 prediction when the L1 was not looked up:

.. list-table::
   :header-rows: 1

   * - Prediction
     - RAS operation
   * - taken ``CFI_CALL`` or ``CFI_CALL_IND``
     - push ``start + 2 * (end_ofs + 1)``
   * - taken ``CFI_RET``
     - pop
   * - anything else
     - none

The pushed address is the one after the call's last parcel, which for a
fused ``auipc`` and ``jalr`` is the address after the ``jalr``. The state
read in S2 before B's own operation (``o_s2_ras_ckpt``) is B's checkpoint
and is stored in B's FTQ entry. The push or pop is seen by the next block
in S2. The RAS is updated whatever ``CTRL.RAS_EN`` holds.

RAS repair
----------

Every restart repairs the RAS from the checkpoint of the restarting block and
then applies that block's own operation, taken from its corrected
prediction with the rule above.

.. list-table::
   :header-rows: 1

   * - Restart
     - Checkpoint
     - Own operation from
   * - Back-end redirect
     - FTQ entry named by the redirect (``i_restart_ras_ckpt``)
     - ``i_restart_pred``: the redirecting instruction with ``keep`` set,
       nothing with ``keep`` clear
   * - Predecode override
     - FTQ entry named by the override (``i_pd_restart_ras``)
     - ``i_pd_restart_pred``
   * - S3 override
     - B's checkpoint, kept in the S3 stage
     - the final prediction, or the cut prediction of a cut
   * - Refused trim
     - B's checkpoint, kept in the trim registers
     - B's S2 prediction
   * - S2 override
     - none needed
     - the S2 prediction, applied in S2 as usual

The repair is registered and reaches ``knp_ind`` (``o_ras_restore`` and its
fields) one cycle after the restart. S1 and S2 hold no live block in that
cycle, so no push or pop meets it, and the first block after the restart
reaches S2 one cycle later and sees the repaired stack. The register keeps
the redirect input and the S3 adder tree off the RAS flops.

An S3 override of a block that pushed in S2 also sets ``o_ras_restore_undo``,
which puts back the entry that the push overwrote. B's push is the last
push before the repair, and on a full stack it overwrote the oldest entry,
which the two-field checkpoint cannot restore. A back-end redirect or
predecode override never sets it.

L0 writes
---------

The L0 write for B is issued in S3 from the final prediction, and is dropped
if a restart squashes B. Let a block qualify when its L1 entry hits
and has a valid slot or its straddle bit set.

.. list-table::
   :header-rows: 1

   * - S1 used the L0
     - L1 prediction
     - L0 write
   * - no
     - qualifies
     - install (``keep`` = 1)
   * - no
     - does not qualify
     - none
   * - yes
     - final prediction equal to the L0 prediction
     - none
   * - yes
     - differs, qualifies
     - update (``keep`` = 1)
   * - yes
     - differs, does not qualify (includes an L1 miss)
     - invalidate (``keep`` = 0)

Histories
---------

The global history has 128 bits and the path history 16 bits, bit 0 being the
newest. A prediction pushes one global bit per entry of its branch list
(``br_valid``, in order, the bit being ``br_taken``). A prediction that ends
taken shifts the path history left by two and inserts bits 2:1 of
``start + 2 * end_ofs``.

The histories are updated in S1 from the prediction S1 uses, so the block
behind it sees every branch of its predecessor. Each block's FTQ entry keeps
the histories from before the block (its checkpoint). An S2 override restores
B's checkpoint and applies the L1 prediction. A restart from the FTQ restores
the named block's checkpoint and applies the block's corrected prediction
(``i_restart_pred``, or ``i_pd_restart_pred`` for a predecode override), so
the first block after any redirect is predicted with
the repaired history. An S3 override restores B's checkpoint and applies the
final prediction, or the cut prediction of a cut. The perceptron reads both histories in S0.

Representable addresses
-----------------------

A PC is 48 bits inside the front end. A back-end redirect target is checked
against the translation mode of ``i_csr``:

.. list-table::
   :header-rows: 1

   * - Mode
     - Representable when
   * - Sv39, privilege below M
     - bits 63:38 are all equal
   * - Sv48, privilege below M
     - bits 63:47 are all equal
   * - Bare, or M-mode
     - bits 63:48 are zero

An unrepresentable target gives a block with ``bad`` set whose start is the
target's low 48 bits, and ``o_pc_hi`` takes target bits 63:48 on every
back-end redirect. A fall-through start is unrepresentable when the addition
carries out of bit 47 in Bare or M-mode (``o_pc_hi`` becomes 1) or carries
into bit 47 from a start below it in a paged mode (``o_pc_hi`` becomes 0). A
carry out of bit 47 in a paged mode is the legal wrap of the 64-bit PC. The
BPU predicts nothing after a bad block until the next restart, so at most one
bad block is live and ``o_pc_hi`` belongs to it.

A bad block makes no L1, perceptron or indirect lookup, ignores the L0 and
is predicted to fall through. It is written to the FTQ with its history
checkpoint like any other block, and the checkpoint includes the path entry
of a taken jump that reached it. The fault redirect that names the block at
offset 0 with ``keep`` clear restores that checkpoint unchanged.

Reset
-----

Reset clears the stage valid bits and both histories and loads the S0 hold
register with ``i_boot_addr`` (bad when its bits 63:48 are not zero), so the
first block leaves S0 in the first cycle after reset and is written to the
FTQ and offered to fetch in the second.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``i_boot_addr``
     - in
     - Start address after reset (64 bits)
   * - ``i_csr``
     - in
     - Privilege and ``satp`` mode for the representability check
   * - ``o_pc_hi``
     - out
     - Bits 63:48 of the PC of the live bad block
   * - ``o_s1_pc``, ``i_l0_hit``, ``i_l0_pred``
     - out, in
     - L0 lookup in S1
   * - ``o_s0_valid``, ``o_s0_pc``
     - out
     - L1 lookup in S0
   * - ``i_perc_en``
     - in
     - ``CTRL.PERC_EN``
   * - ``o_perc_s0_valid``, ``o_perc_s0_ghist``, ``o_perc_s0_phist``
     - out
     - Perceptron lookup in S0 with the start ``o_s0_pc``
   * - ``i_perc_ready``, ``i_perc_block``
     - in
     - Perceptron sweep finished, forced training access this cycle
   * - ``i_perc_s1_idx``, ``i_perc_s3_sum``, ``i_perc_s3_dir``,
       ``o_perc_s3_valid``
     - in, in, in, out
     - Indexes in S1, sums and directions in S3, block in S3 was looked up
   * - ``i_l1_valid``, ``i_l1_pc``, ``i_l1_hit``, ``i_l1_pred``,
       ``i_l1_meta``, ``i_l1_target``
     - in
     - L1 result in S2, with the targets of both slots
   * - ``i_s0_block``, ``i_btb_ready``
     - in
     - BTB RAM busy this cycle, BTB sweep finished
   * - ``o_l0_wr_valid``, ``o_l0_wr_pc``, ``o_l0_wr_keep``, ``o_l0_wr_pred``
     - out
     - L0 write in S3
   * - ``o_wr_valid``, ``o_wr_start``, ``o_wr_bad``, ``o_wr_pred``,
       ``o_wr_ghist``, ``o_wr_phist``, ``o_wr_perc_valid``,
       ``o_wr_perc_idx``
     - out
     - FTQ write of the block in S1 at the FTQ's write pointer
   * - ``i_wr_ptr``, ``i_room``
     - in
     - FTQ write pointer, and room for a block leaving S0 now
   * - ``o_s2_valid``, ``o_s2_ptr``, ``o_s2_pred``, ``o_s2_meta``,
       ``o_s2_override``
     - out
     - Entry update from the L1, and the override of that block
   * - ``o_s2_fetch_valid``
     - out
     - The S2 rewrite as the micro-op cache takes it, without the restart
   * - ``o_s2_src``
     - out
     - Direction source of each position of the S2 branch list, ``L0`` for a
       branch that kept the L0 direction and ``BIM`` otherwise
   * - ``o_s3_valid``, ``o_s3_ptr``, ``o_s3_override``, ``o_s3_pred``,
       ``o_s3_sum``
     - out
     - The block becomes final, its S3 override and final prediction, and
       its sums
   * - ``o_s3_full``
     - out
     - S3 holds a block. It is ``o_s3_valid`` without the restart gate, for
       the FTQ's copy of the final pointer that the micro-op queue reads
   * - ``o_s3_perc``
     - out
     - The S3 directions are the perceptron's (``i_perc_en``, L1-checked
       block, perceptron read)
   * - ``i_s3_started``
     - in
     - The FTQ's fetch pointer is past the block in S3
   * - ``o_s3_trim``
     - out
     - The S3 override trims a started block
   * - ``i_trim_fail``, ``o_trim_pred``
     - in, out
     - A fetch unit refused the last trim, and the S2 prediction of the
       trimmed block for the FTQ
   * - ``i_ind_en``
     - in
     - ``CTRL.IND_EN``
   * - ``o_ind_s0_valid``, ``o_ind_s0_phist``
     - out
     - Indirect lookup in S0 with the start ``o_s0_pc``
   * - ``i_ind_block``
     - in
     - Forced indirect training access this cycle
   * - ``i_ind_s2_valid``, ``i_ind_s2_hit``, ``i_ind_s2_target``,
       ``i_ind_s2_meta``
     - in
     - Indirect result in S2
   * - ``i_ras_en``
     - in
     - ``CTRL.RAS_EN``
   * - ``i_ras_ckpt``
     - in
     - RAS top-of-stack index, valid bit and top address
   * - ``o_ras_push``, ``o_ras_pop``, ``o_ras_push_addr``
     - out
     - Speculative RAS operation of the block in S2
   * - ``o_ras_restore``, ``o_ras_restore_ckpt``, ``o_ras_restore_push``,
       ``o_ras_restore_pop``, ``o_ras_restore_addr``, ``o_ras_restore_undo``
     - out
     - RAS repair, one cycle after the restart
   * - ``o_s2_live``, ``o_s2_ras_ckpt``, ``o_s2_ind_meta``
     - out
     - RAS checkpoint and indirect metadata (``knp_ind_meta_t``) of the live
       block in S2, for its FTQ entry at ``o_s2_ptr``
   * - ``i_restart_*``
     - in
     - FTQ restart: back-end redirect (``i_restart_redirect``) or predecode
       override, and for a back-end redirect its target and the named
       entry's start, cut prediction, history and RAS checkpoints
   * - ``i_pd_restart_*``
     - in
     - For a predecode override, the entry's start, the corrected
       prediction, the history checkpoints and the RAS checkpoint
       (``i_pd_restart_ras``)

Assertions
----------

The modules assert that no L1 lookup is issued while ``i_s0_block`` is high,
that the L1 answers every lookup of a live S2 block with its start, that a
block leaves S0 only with room, that the hold register and S1 are never both
valid, that S2 and S3 hold consecutive pointers, that nothing follows a bad block,
that the S2 prediction equals the L1 prediction with ``i_perc_en``,
``i_ind_en`` and ``i_ras_en`` clear, that a slot target is replaced only with
``i_ind_en`` or ``i_ras_en`` set,
that no perceptron lookup is made while it is not ready or blocked, that an
S3 override only follows a perceptron read of an L1-checked block, that a
cut ends at a conditional branch predicted taken in S2 and restarts at the
next start of the cut prediction, that any other trim ends taken no later
than the S2 end, and that S2 and S3 never override in the
same cycle. For the indirect table and the
RAS they assert that no indirect lookup is issued while ``i_ind_block`` is
high, that the table answers every looked-up live S2 block with the index
and tag of its start and path history, that a block never pushes and pops
at once, that the RAS repair meets no live S2 or S3 block and no push or
pop, and that the RAS state does not move in a cycle without an operation.
