Branch target buffers
=====================

``knp_btb`` holds the two branch target buffers of the BPU. The L0 BTB is a
64-entry fully associative table in flops that gives a complete block
prediction in S1 on the block's registered start PC, so a taken block that
hits it costs no bubble. The L1 BTB is a 1,024-set, 4-way table in
single-port RAM, read in S0 and answered in S2, with two branch slots and a
2-bit bimodal counter per slot. The BPU overrides the L0 prediction with the
L1 prediction when they disagree. The L1 BTB is trained at commit by
read-modify-write, only when a request changes something.

The unit is built from ``knp_btb_l0`` (L0 table), ``knp_btb_l1`` (L1 RAMs,
sweep, lookup pipeline and RAM arbitration) and ``knp_btb_train`` (training
queue and read-modify-write engine). Geometry and helper functions are in
``knp_btb_pkg``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - Clock, synchronous active-low reset
   * - ``i_l0_en``, ``i_l1_en``
     - in
     - Level enables. A disabled level reports misses
   * - ``i_s1_pc``
     - in
     - Start PC of the block in S1
   * - ``o_l0_hit``, ``o_l0_pred``
     - out
     - L0 result for ``i_s1_pc``, combinational. ``o_l0_pred`` is zero on a
       miss
   * - ``i_s0_valid``, ``i_s0_pc``
     - in
     - L1 lookup issued in S0
   * - ``o_l1_valid``, ``o_l1_pc``, ``o_l1_hit``, ``o_l1_pred``,
       ``o_l1_meta``
     - out
     - L1 result, exactly two cycles after the lookup
   * - ``o_s0_block``
     - out
     - Training takes the RAM in this cycle, so ``i_s0_valid`` must be low in
       the same cycle. Driven from flops, ``i_rst_n`` and ``i_s0_redirect``
       only
   * - ``i_s0_redirect``
     - in
     - A back-end redirect is at the next-PC mux this cycle
   * - ``o_ready``
     - out
     - The post-reset sweep has finished
   * - ``i_l0_wr_valid``, ``i_l0_wr_pc``, ``i_l0_wr_keep``, ``i_l0_wr_pred``
     - in
     - L0 write: install or update (keep set) or invalidate (keep clear)
   * - ``i_train_valid``, ``o_train_ready``, ``i_train``
     - in, out, in
     - Commit-time training request (``knp_btb_train_t``). ``o_train_ready``
       is high in every cycle out of reset
   * - ``o_train_drop``
     - out
     - A request that needed a change found the queue full and was dropped.
       Counted by ``knp_regs`` as ``DROP_BTB``

L0 BTB
------

Each of the 64 entries holds a valid bit, the full 48-bit block start PC and
a ``knp_pred_t``, whose target is kept in full, so the L0 can hold any
target that the BPU predicts. A lookup compares ``i_s1_pc`` with every valid entry and
selects the matching prediction through a one-hot AND-OR mux.

A write first compares ``i_l0_wr_pc`` with every valid entry. When an entry
matches, keep set replaces its prediction and keep clear invalidates it.
When none matches and keep is set, the lowest-numbered invalid entry is
filled. With no invalid entry, the entry at a 6-bit round-robin pointer is
replaced and the pointer advances by one. An invalidating write to a PC
without an entry does nothing. A write can never create a second entry for a
PC. A lookup in the same cycle as a write sees the table before the write.
Writes are performed whatever the value of ``i_l0_en``.

L1 BTB storage
--------------

The L1 BTB has one ``knp_ram_sp`` instance per way, 1,024 rows of one
105-bit entry, which the wrapper builds from four 256x128 macros. A lookup
and a training read enable all four instances; a training write enables only
the way it changes, so no write mask is needed.

The set index and tag together name the block start exactly, so the L1 BTB
never aliases.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - Set index (10 bits)
     - ``{pc[14:11] ^ pc[4:1], pc[10:5]}``
   * - Tag (37 bits)
     - ``{pc[47:15], pc[4:1]}``

The fold of the start parcel into the upper index bits spreads blocks that
start at the same window offset, which are common in straight-line code,
over all sets.

.. list-table:: Entry format
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``valid``
     - 1
     - Entry holds a block
   * - ``tag``
     - 37
     - As above
   * - ``straddle``
     - 1
     - The block's fall-through ends with a straddler, so it ends one parcel
       past the nominal end
   * - ``slot[1:0].valid``
     - 1 each
     - Slot holds a CFI
   * - ``slot[1:0].ofs``
     - 5 each
     - Start-relative offset of the CFI's last parcel (0 to 16)
   * - ``slot[1:0].cfi``
     - 3 each
     - ``knp_cfi_e`` type
   * - ``slot[1:0].ctr``
     - 2 each
     - Bimodal counter, taken when 2 or 3
   * - ``slot[1:0].region``
     - 2 each
     - Target bits 47:21 relative to the block start (``knp_btb_region_e``,
       below)
   * - ``slot[1:0].target``
     - 20 each
     - Target bits 20:1

Bits 47:21 of an address are its 2 MiB region number. The region field
gives the target's region number from the block start's, counted modulo
2\ :sup:`27`, so the numbers wrap at both ends of the address space.

.. list-table:: Slot region field
   :header-rows: 1

   * - Value
     - Name
     - Target bits 47:21
   * - 0
     - ``REGION_SAME``
     - ``start[47:21]``
   * - 1
     - ``REGION_NEXT``
     - ``start[47:21] + 1``
   * - 2
     - ``REGION_PREV``
     - ``start[47:21] - 1``
   * - 3
     - ``REGION_NONE``
     - Not stored, and the target field is zero

A slot target is the region number given by the region field, followed by
``target[20:1]`` and a zero bit. A JAL reaches 1 MiB either way and a
conditional branch 4 KiB, and a block spans at most 34 bytes, so every
direct jump, call and branch can be stored. A target two or more regions
away, or with bit 0 set, cannot be stored. A return (``CFI_RET``) or
indirect jump or call (``CFI_JUMP_IND``, ``CFI_CALL_IND``) with such a
target is installed with ``REGION_NONE``, because the BPU takes its target
from the RAS or the indirect table. Any other CFI with such a target is never
installed. Valid slots fill slot 0 first and are kept in increasing offset
order. Every field of an invalid slot is zero.

Lookup
------

The lookup reads the set in S0. The RAM registers the row into S1, and the
row is registered again into S2, where the tags are compared and the
prediction is formed from the hitting entry. ``o_l1_valid`` follows
``i_s0_valid`` by exactly two cycles whether or not the lookup hits.
The region numbers one above and one below the start's are computed in S1
from the registered start PC and registered into S2, so the upper target
bits of a slot come from a 3:1 mux on its region field and no adder lies on
the S2 target path.

The nominal fall-through end of a block starting at ``pc`` is
``min(15, (4096 - pc[11:0]) / 2 - 1)``, which cuts the block at the 4 KiB
page boundary. The fall-through end is the nominal end plus the entry's
straddle bit (a straddler in a page-cut block crosses into the next page, so
the rule is the same). Slots past the fall-through end are ignored. The
prediction is then formed as follows:

* Slots with ``REGION_NONE`` are ignored, because the L1 has no target
  for them. ``o_l1_target`` of such a slot is ``{start[47:21], 20'b0, 0}``
  and must not be used.
* Slots are taken in offset order. A slot is predicted taken when its type
  is not ``CFI_BRANCH``, or when its counter is 2 or more.
* Every ``CFI_BRANCH`` slot up to and including the first taken slot enters
  ``br_valid``, ``br_ofs`` and ``br_taken`` in order, from index 0.
* The first taken slot ends the block: ``taken`` is set and ``end_ofs``,
  ``cfi`` and ``target`` come from the slot.
* With no taken slot, ``end_ofs`` is the fall-through end, ``cfi`` is
  ``CFI_NONE`` and ``target`` is zero.

Fields of ``knp_pred_t`` that carry nothing are zero. A miss, a lookup while
``o_ready`` is low and a lookup while ``i_l1_en`` is low give
``end_ofs`` equal to the nominal end and every other field zero.

``o_l1_meta`` reports the hit, the hitting way, the straddle bit and the
slots exactly as stored (valid, offset, type, counter), with
``slot_no_target`` set for a slot with ``REGION_NONE``, including slots past
the fall-through end. On a miss it is zero. ``i_l1_en`` is sampled in S0.

Training
--------

A request is judged on arrival from ``meta`` and ``pred``, the state seen at
prediction, against the commit outcome. It needs a read-modify-write when
any of these holds:

* A counter moves. A valid ``CFI_BRANCH`` slot at an offset up to
  ``last_ofs`` counts as taken when ``taken`` is set and its offset equals
  ``taken_ofs``, and as not taken otherwise. The counter saturates at 0 and
  3.
* ``taken`` is set, no valid slot has offset ``taken_ofs`` and the CFI is
  installable. It is installable when ``target_ok`` is set and either the
  target can be stored, or ``cfi`` is a return or indirect jump or call, in
  which case it is installed with ``REGION_NONE``.
* ``taken`` is set and a valid slot has offset ``taken_ofs``, and either the
  CFI is not installable, or the slot type differs from ``cfi``, or the
  slot's ``slot_no_target`` bit differs from whether the CFI is installed
  with ``REGION_NONE``,
  or the CFI is installed with its target and the final prediction took
  that slot (``pred.taken`` and ``pred.end_ofs == taken_ofs``) with a
  target other than the committed one. Returns are excluded from the target check,
  because their targets come from the return address stack.
* The straddle bit is learned and differs. It is learned only when both the
  commit and the final prediction are not taken, and the learned value is
  ``pred.end_ofs == nominal end + 1``. On a miss, a learned value of 1 counts
  as a difference.

Other requests are accepted and dropped without a RAM cycle. A request that
needs a change is written into a 4-entry queue. ``o_train_ready`` is high in
every cycle out of reset, so the BTB never holds a commit. A change that
arrives while the queue holds 4 requests is dropped, and ``o_train_drop`` is
asserted in that cycle. The queue count used for the decision is the one at
the start of the cycle, so a request popped in the same cycle does not make
room. A dropped change is learned again the next time the block commits with
the same outcome, because the decision is made from the state seen at
prediction. Holding commit instead would slow retirement to the rate of the
engine and fill the FTQ. The engine takes prediction cycles to drain the
queue (see RAM arbitration), so a change is dropped only when changing
commits arrive faster than one in four cycles for long enough to fill 4
entries.

The engine takes one queued request at a time. It reads the set, waits for
the row in S2, computes the new entry from the row as read (the entry may
have changed since prediction) and writes the one way back. The write is
skipped when the new entry equals the stored one, or when the block has no
entry and nothing is to be allocated. A request that needs a change
therefore uses one or two RAM cycles, and every other request uses none.

The new entry is computed in this order:

#. Entry. A hitting way is used as it is. With no hit, an entry is
   allocated only when the commit installs a CFI or learns a straddle bit of
   1. The way is the lowest invalid way, else the way at a 2-bit
   round-robin pointer, which advances after every allocation into a full
   set. A new entry starts with no slots and straddle clear.
#. Counters. Every valid ``CFI_BRANCH`` slot at an offset up to
   ``last_ofs`` steps its counter as above.
#. Taken CFI. When a slot has offset ``taken_ofs`` and the CFI is
   installable, its type, region field and target (zero with
   ``REGION_NONE``) are written, and its counter is set to 2 when the type changes. When the CFI
   is not installable the slot is dropped and the other slot moves to
   slot 0. With no such slot and an installable CFI, a slot with counter 2
   is inserted at its offset position. With both slots in use, the slot with the higher offset is
   dropped first. Inserting a CFI at offset nominal end + 1 also sets the
   straddle bit, or the slot would lie past the fall-through end.
#. Straddle. When the straddle bit is learned it is written.

RAM arbitration
---------------

The sweep owns the RAM until it finishes. After that, every access of the
training engine is forced. While the queue holds a request, its read and its
write each assert ``o_s0_block`` and take the RAM in their cycle, so S0
holds its block for that cycle. A forced access gives way to every back-end
redirect (``i_s0_redirect``) and is made in the first cycle without one,
because the redirect target must be looked up in the redirect cycle. In a
redirect cycle the access takes the RAM only when ``i_s0_valid`` is low.

The engine reads, waits two cycles for the row and writes, and its next read
can follow the write at once. Training therefore takes at most two S0 cycles
in any four, never three in a row, and drains one changing request in four
cycles, or in three when the row already holds the change. A read and its
write are each delayed only by the redirect cycles that they meet, so
redirects in *n* consecutive cycles delay an access by *n* cycles. The RAM
is never read and written in one cycle.

Reset
-----

Reset clears the L0 valid bits, both round-robin pointers, the training
queue and the pipeline. The L1 RAM is then swept: one set per cycle is
written with zero in every way, 1,024 cycles from the first cycle out of
reset. ``o_ready`` rises in the cycle after the last sweep write, and a
lookup in that cycle reads the swept RAM, unless a request queued during the
sweep takes that cycle for its forced read. During reset and the sweep
``o_s0_block`` stays low. Lookups issued during the sweep are answered as
misses without a RAM read, so the BPU can keep predicting fall-through. Training requests are
accepted during the sweep, the first 4 changes are queued and processed after
it, and later changes are dropped.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Module
     - Property
   * - ``knp_btb``
     - No lookup while ``o_s0_block`` is asserted
   * - ``knp_btb_l0``
     - At most one entry per PC, one-hot lookup and write selects
   * - ``knp_btb_l1``
     - No RAM read and write in one cycle, one reader per cycle, no training
       access during the sweep, at most one hitting way, slots in offset
       order, ``REGION_NONE`` only in return and indirect slots, lookup
       answered two cycles later
   * - ``knp_btb_train``
     - Ready in every cycle out of reset, a drop only for a change that finds
       the queue full, a RAM access only with queued work,
       only changing requests queued, a return or indirect type and a zero
       target in work installed with ``REGION_NONE``, ``o_s0_block`` never in a
       redirect cycle, in at most two cycles of any four and always granted,
       row returned two cycles after a read

Verification
------------

The testbench ``tb_btb`` (make target ``test-btb``) checks the unit against
a behavioural model written from this manual. The model holds both tables,
predicts every L0 and L1 result, decides every training request and computes
every read-modify-write. Every cycle, the testbench compares the outputs
with the model and the RAM port activity with the model's expected training
accesses, so a training access for a request that changes nothing fails the
test. It keeps its own count of the queue, which rises with every change
taken and falls when the engine finishes a request (two cycles after the
read when nothing is written, or with the write), and checks
``o_train_drop`` against it for every request. The test fails when no change
was dropped. The testbench also follows the engine's read, row and write
cycles as described here, drives back-end redirects, and checks in every
cycle that ``o_s0_block`` is asserted exactly when the engine has an access
to make outside a redirect cycle, and that an access is made exactly when
one is wanted and S0 has no lookup. It runs these sequences: the reset
sweep with lookups during it, a training request queued during the sweep
whose read takes the first ready cycle, a lookup in the first ready cycle
with nothing queued, L0 install, update, invalidation and replacement beyond 64 entries,
writes of new PCs into a full L0, each followed by lookups of the new PC, of
the entry that the model replaced and of every PC written so far,
a bimodal counter walk, slot install, ordering and replacement, target and
type changes, returns, unrepresentable targets, returns, indirect jumps
and indirect calls kept without a target, jumps, calls, branches and
returns into the regions above and below, with region numbers wrapping at
both ends of the address space, straddle learning and
unlearning, page-cut blocks, nine blocks in one set, training with S0 busy
in every cycle, with and without redirects in one cycle of five, random
traffic with redirects in 3% of cycles, with and without a reset in
mid-traffic, and the L1 enable.

.. list-table:: Results of ``test-btb`` (seeds 1 to 4)
   :header-rows: 1

   * - Measure
     - Result
   * - Cycles from the end of reset to ``o_ready``
     - 1,024
   * - RAM cycles of a request that changes nothing
     - 0 in every case
   * - RAM cycles of a request that changes an entry
     - 2, or 1 when the entry already holds the change
   * - Longest stretch without a training access while work is queued, S0
       busy in every cycle and no redirect
     - 2 cycles
   * - The same with redirects in one cycle of five
     - 3 cycles
   * - ``o_s0_block`` in more than two cycles of four, or in a redirect cycle
     - never
