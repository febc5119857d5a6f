Indirect predictor and return address stack
===========================================

``knp_ind`` predicts the targets of indirect jumps and returns. It holds two
independent structures. The indirect table has 1,024 entries in single-port
RAM, indexed and tagged by hashes of the block start PC and the path history,
and each entry keeps a full 48-bit target. It is read in S0, answers in S2
and is trained at commit by read-modify-write, only when the prediction was
wrong or missing. The return address stack (RAS) has 32 entries in flops. It
is pushed and popped speculatively in S2 and repaired from a per-block
checkpoint on every restart.

The unit is built from ``knp_ind_table`` (RAM, sweep, lookup pipeline and
training) and ``knp_ras``. Geometry, types and hash functions are in
``knp_ind_pkg``. ``knp_ifu`` instantiates the unit beside ``knp_btb`` and
``knp_perc``, and ``knp_bpu`` and ``knp_ftq`` drive it.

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
   * - ``i_clear``
     - in
     - Pulse that starts a clear sweep of the indirect table (APB predictor
       flush)
   * - ``i_en``
     - in
     - Indirect table enable (``CTRL.IND_EN``). When low, lookups miss and
       leave the RAM free, and training goes on
   * - ``o_ready``
     - out
     - No sweep is running
   * - ``i_s0_redirect``
     - in
     - A back-end redirect is at the next-PC mux this cycle
   * - ``i_s0_valid``, ``i_s0_pc``, ``i_s0_phist``
     - in
     - Lookup for the block leaving S0: start PC and the path history that
       holds every taken CFI of the older blocks
   * - ``o_s0_block``
     - out
     - Training takes the RAM in this cycle, so ``i_s0_valid`` must be low.
       Driven from flops only
   * - ``o_s2_valid``, ``o_s2_hit``, ``o_s2_target``, ``o_s2_meta``
     - out
     - Lookup result, exactly two cycles after the lookup. ``o_s2_target``
       is meaningful only with ``o_s2_hit``
   * - ``i_train_valid``, ``o_train_ready``, ``i_train``
     - in, out, in
     - Training request (``knp_ind_train_t``) for a committed indirect jump
       or call that is not a return
   * - ``i_ras_push``, ``i_ras_pop``, ``i_ras_push_addr``
     - in
     - Speculative push (return address) or pop of the block in S2
   * - ``o_ras_ckpt``
     - out
     - Top of the stack (``knp_ras_ckpt_t``), combinational from flops. It
       is the return target and the checkpoint of the block in S2
   * - ``i_ras_restore``, ``i_ras_restore_ckpt``
     - in
     - Repair from the checkpoint of the block named by a restart
   * - ``i_ras_restore_push``, ``i_ras_restore_pop``, ``i_ras_restore_addr``
     - in
     - The named block's own push or pop, applied in the restore cycle
   * - ``i_ras_restore_undo``
     - in
     - The named block was the last to push, in S2. Its push is undone

Indirect table
--------------

The index and the tag are XOR folds of the start PC and the 16-bit path
history ``h``, bit 0 being the newest:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Value
   * - Index
     - 10
     - ``pc[10:1] ^ pc[20:11] ^ h[9:0] ^ {h[15:10], 4'b0}``
   * - Tag
     - 9
     - ``pc[29:21] ^ pc[38:30] ^ {h[6:0], h[15:14]} ^ {2'b0, h[13:7]}``

The RAM is one ``knp_ram_sp`` of 256 rows by four entries. Index bits 9:2
select the row and bits 1:0 the entry. An entry holds a valid bit, the tag
and the 48-bit target (58 bits, 232 bits per row).

.. list-table:: Lookup timing
   :header-rows: 1

   * - Cycle
     - Work
   * - S0
     - Index and tag are formed from ``i_s0_pc`` and ``i_s0_phist``, and the
       row is read
   * - S1
     - The entry is selected from the RAM output and its tag compared. Hit,
       target, index and tag are registered
   * - S2
     - ``o_s2_valid``, ``o_s2_hit``, ``o_s2_target`` and ``o_s2_meta``
       are driven from flops

.. list-table:: ``knp_ind_meta_t``, kept by the FTQ from S2 to commit
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``hit``
     - 1
     - Equal to ``o_s2_hit``
   * - ``idx``
     - 10
     - Index of the lookup
   * - ``tag``
     - 9
     - Tag of the lookup

.. list-table:: ``knp_ind_train_t``
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``meta``
     - 20
     - The block's ``knp_ind_meta_t``
   * - ``mispredict``
     - 1
     - The block's predicted target differed from the committed one
   * - ``target_ok``
     - 1
     - The committed target is representable in 48 bits
   * - ``target``
     - 48
     - Committed target

A request with ``meta.hit`` set and ``mispredict`` clear is accepted and
dropped without a RAM access. Any other request reads the row at
``meta.idx``, replaces entry ``meta.idx[1:0]`` and writes the row back. The
new entry is valid with ``meta.tag`` and ``target`` when ``target_ok`` is set
and is cleared otherwise, so an unrepresentable target is never stored
truncated. Only one request is in work at a time, and ``o_train_ready`` is
low from its acceptance until its write has been done. The read and the
write each take a cycle in which no lookup is issued. When an access has
waited 8 cycles for such a cycle, ``o_s0_block`` is raised and the access
takes the next cycle. A forced access gives way to every back-end redirect
(``i_s0_redirect``) and takes the first cycle without one, so a training
request completes within 20 cycles of its acceptance, plus the redirect
cycles that its forced accesses meet, while the unit is not sweeping.

A lookup issued while ``o_train_ready`` is high sees every request accepted
before it. A lookup issued while a request is in work may see the entry
before or after that request.

Sweep
-----

Reset and ``i_clear`` start a sweep that writes zero to every row, one row
per cycle, 256 cycles in all. The FLUSH register reports the longest
predictor sweep, which is 1,024 cycles. During the sweep ``o_ready`` and
``o_train_ready`` are low, lookups miss without reading the RAM, and a
result that reaches S2 during the sweep misses. A clear drops the request in
work, including one accepted in the cycle of the clear.

Return address stack
--------------------

The stack is a circular array of 32 entries and a top-of-stack index
``tos``. Each entry has an address and a valid bit. Reset clears ``tos`` and
every valid bit. A push writes the entry at ``tos + 1`` with the address and
sets its valid bit, then moves ``tos`` there. A pop moves ``tos`` to
``tos - 1`` and writes nothing. Indexes wrap modulo 32, so a push onto a
full stack overwrites the oldest entry. A pop of an empty stack is not
detected and returns whatever the entry below holds. A block passes at most
one call or return, so ``i_ras_push`` and ``i_ras_pop`` are never both high.
``i_clear`` does not touch the stack.

.. list-table:: ``knp_ras_ckpt_t``
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``tos``
     - 5
     - Top-of-stack index
   * - ``valid``
     - 1
     - Valid bit of the top entry
   * - ``top``
     - 48
     - Address in the top entry

``o_ras_ckpt`` shows the state before the S2 block's own push or pop, so the
FTQ stores it as that block's checkpoint and the BPU takes a return target
from ``top`` when ``valid`` is set. The result of a push or pop is visible
in the next cycle.

A restore writes ``top`` and ``valid`` of the checkpoint into entry ``tos``
of the checkpoint and sets ``tos``. In the same cycle it applies the named
block's own push (into ``tos + 1``) or pop. The restore wins over
``i_ras_push`` and ``i_ras_pop`` of that cycle, which belong to a block that
the restart squashes. After a restore from the checkpoint C of a block:

.. list-table::
   :header-rows: 1

   * - Own operation
     - ``tos``
     - Top entry
   * - none
     - C ``tos``
     - C ``top`` and ``valid``
   * - push of A
     - C ``tos`` + 1
     - A, valid
   * - pop
     - C ``tos`` - 1
     - The entry below C's top, as it was when C was taken, unless a
       wrong-path push has written it since

A push of the S2 block also keeps the address and valid bit that it
overwrote. A restore with ``i_ras_restore_undo`` writes them back into entry
``tos + 1`` of the checkpoint unless the block's own operation is a push, so
an S3 override on a full stack keeps the oldest entry. The BPU requests it
only for an S3 override of a block whose own push was the last one.

The last row is the limit of a two-field checkpoint. A wrong path that pops
twice and then pushes overwrites the entry below C's top, and the next
return mispredicts and is repaired like any other mispredict. The same
holds after an overflow: a return deeper than 32 calls mispredicts.

Integration
-----------

.. list-table::
   :header-rows: 1

   * - Port group
     - Connected to
   * - ``i_clear``
     - APB predictor flush (``FLUSH.PRED``), together with the BTB and
       perceptron sweeps. ``FLUSH.PRED`` reads 1 while any of the three
       sweeps runs
   * - ``i_en``
     - ``CTRL.IND_EN``
   * - ``i_s0_*``, ``o_s0_block``, ``o_s2_*``
     - ``knp_bpu`` S0 and S2, with the S0 start of the L1 lookup and the
       path history after the previous block
   * - ``i_train_*``, ``o_train_ready``
     - ``knp_ftq`` indirect training register
   * - ``i_ras_push``, ``i_ras_pop``, ``i_ras_push_addr``, ``o_ras_ckpt``
     - ``knp_bpu`` S2
   * - ``i_ras_restore*``
     - ``knp_bpu`` repair register

The table is looked up for every block that leaves S0 with a representable
start, and a block waits in S0 while ``o_s0_block`` is high. In S2 a hit
replaces the L1 target of an indirect jump or call slot, and the RAS top, when
valid and ``CTRL.RAS_EN`` is set, replaces the L1 target of a return slot.
Both keep full 48-bit targets, so a slot that the L1 holds without a target
(``slot_no_target``, for a target two or more 2 MiB regions from the block
start) is predicted taken only through them.
The BPU stores ``o_ras_ckpt`` as the checkpoint of the S2 block, and the
metadata (hit from the table, index and tag recomputed from the block's start
and path history) in the FTQ. At commit the FTQ trains the table for an
indirect jump or call that missed or was redirected as a mispredict. The
request waits in a one-entry register of the FTQ until ``o_train_ready``. A
request formed while that register is still waiting is dropped, counted as
``DROP_IND``, and the commit goes ahead. The jump is trained again at its next
miss or mispredict. Outside a sweep a request waits at most 20 cycles plus
the redirect cycles that its forced accesses meet, so a drop needs a second
indirect training within that time, or one during a sweep. The
stack is pushed and popped whatever ``CTRL.RAS_EN`` holds, and the table is
trained whatever ``CTRL.IND_EN`` holds, so both predict from the committed
history when they are enabled later.

Every restart repairs the stack one cycle later, from the checkpoint of the
restarting block and with that block's own push or pop: the back-end redirect
from the named FTQ entry and its redirecting instruction, the predecode
override from the named entry and its corrected prediction, and the S3
override from the S3 block and its final prediction. An S2 override needs no
repair because no younger block has reached S2. A call pushes the address
after its last parcel, so a fused ``auipc`` and ``jalr`` call pushes the
address after the ``jalr``. The BPU and FTQ manuals give the cycle-level
rules.

Assertions
----------

``knp_ind_table`` asserts that no lookup is issued while ``o_s0_block`` is
high, that a lookup and a training access never share a cycle, that no
training is in work during a sweep, that a refused request is held stable,
that a blocked access is granted, and that every lookup is answered exactly
two cycles later. ``knp_ras`` asserts that a block pushes or pops but not
both, and checks the result of every push and of every restore with each
own operation, as in the table above.

Verification
------------

``make test-ind`` (``dv/unit/ind``) runs the unit against a model written
from this manual, on seed 1. The model keeps its own table, computes index
and tag from the formulas above, follows the sweep timing, and keeps its own
stack. Every S2 answer is checked for valid, hit, target and metadata, and
every cycle's ``o_ras_ckpt`` and ``o_ready`` are checked. A lookup of the
entry that a request in work is writing may match the entry before or after
the request. The testbench also fails when a request is not done 20 cycles
after acceptance, or when ``o_train_ready`` is low with no request in work
outside a sweep.

The stimulus draws start PCs from a small pool, with pairs that share an
index and differ in the tag, and path histories from a few values, so that
hits, tag misses and replacements are frequent. Training requests take the
metadata of earlier answers and the target of a changing executed-target map,
with one in twenty targets unrepresentable and some requests that need no
write. A phase of back-to-back lookups makes training block S0, and a phase
toggles ``i_en``. The stack gets random pushes, pops and restores from
checkpoints of the last 48 cycles with every own operation. A directed
sequence pushes 20, 40 and 70 calls and then returns, repairing each
mispredicted return after a short wrong path, and checks that exactly the
newest 32 returns are predicted right. Resets of one to three cycles and
clears arrive in mid-traffic, and a lookup, a training request and a push
are issued in the first cycle after each reset. The test fails when hits,
tag misses, ambiguous lookups, training writes, dropped requests,
unrepresentable targets, S0 blocking, restores with a pop whose entry below
was kept and was lost, restores after a wrap, four resets or four clears did
not occur.

The testbench checks the repair property of the stack table above as
concurrent assertions on the ports. ``make formal-ras`` proves it with
SymbiYosys at 4 entries and 3-bit addresses (abc pdr, unbounded). The
harness keeps its own stack model, which must match the outputs in every
cycle, records a checkpoint at a free cycle, and restores from it with any
own operation after any sequence of pushes, pops and restores from arbitrary
checkpoints. For a pop, the top value is checked whenever no write has
reached the entry below since the checkpoint. A cover run reaches a repair
after a wrap and a pop repair with the entry below both kept and overwritten.
