Hashed perceptron
=================

``knp_perc`` predicts the direction of the conditional branches in the two
L1 BTB slots of a fetch block. It holds 16 tables of 1,024 signed 6-bit
weights, each table with two banks (bank *s* serves L1 slot *s*). A lookup
reads one row of every table, and each slot takes from it the bank-*s*
weight in the column of its own branch. The table-0 weight is multiplied by
the slot's bimodal hint, and the 16 weights of a slot are summed. In S3 the
sum decides the direction of the slot's branch when it lies outside a small
margin, and the hint stands inside it wherever the table-0 weight shows that
the hint can be trusted. ``knp_bpu`` overrides the L1 prediction with these
directions. Training happens at commit and touches the tables only when a
sum was wrong or not confident. A weight of tables 0 to 2 steps by one, and a
weight of tables 3 to 15 by a step that grows with its magnitude. Types, the
index hash and the steps are in ``knp_perc_pkg``.

The arithmetic is the single neuron of *Autonomously Reconfigurable
Artificial Neural Network on a Chip* (section 3.1, Neural Network Theory and
Multilayer Perceptron) reduced to one layer with inputs of +1 or -1. Tables 1
to 15 have the input +1. The input of table 0 is the bimodal hint of the
slot, +1 for taken and -1 for not taken, so its weight learns how far the
branch follows the hint. The activation is the sign. The weights are
fixed-point integers that saturate instead of wrapping (section 5.1.2, Fixed-Point Format), and they are updated on-line after every
pattern, as in the per-pattern learning of *An Efficient and Scalable
Architecture for Neural Networks with Backpropagation Learning* (section 2,
The Backpropagation Algorithm). The learning step is one in tables 0 to 2.
In tables 3 to 15 it is ``1 + |w| / 2`` (see Training). For a weight that
is not zero the step is never larger than ``|w|``, so a step against the
sign of the weight never passes zero. A weight that training pushes one way
every time grows about half again with each step, and a weight that it
pushes both ways, as it does the weight of a table whose history segment
does not bear on the branch, stays near zero, because a step against its
sign takes away about half of it. This serves the aim of the
weight-elimination penalty of *Autonomously Reconfigurable Artificial Neural
Network on a Chip* (section 4.4.2, Neural Pruning), which drives the weights
of connections with little influence on the output towards zero.

Indexes
-------

Each table is read with one 8-bit row index per block, formed in S0 from
block B's start PC and from the global and path histories that already hold
every branch of block B-1 as S1 predicted it. Bit 0 of each history is the
newest. A row holds four columns of both banks, and the column of each slot
is chosen later from the position of the slot's branch and, in tables 1 to
15, from the table's segment. ``perc_rows``, ``perc_col``,
``perc_bias_col`` and ``perc_col_offset`` in ``knp_perc_pkg`` are the
normative definitions.

The branch addresses of a block are not known in S0, because the L1 BTB
entry arrives in S2. The row is therefore formed from the 32-byte window
that holds the start (``start[47:5]``), and the column is the 16-byte step
of the branch counted from that window, so every block that starts in the
same window as a branch reaches its weights at the same entry. A branch that
a block starting in the previous window reaches is seen in a second row. A
row index made from the exact start PC gave each branch of the copy-40
program up to four unrelated entries, one per block start that reaches it.

The row of table *t* is the XOR of an address byte, which every table
shares, and a history byte of the table's own:

1. ``upper`` is the XOR of the bytes of ``start[47:13]``:
   ``start[20:13] ^ start[28:21] ^ start[36:29] ^ start[44:37] ^
   {5'b0, start[47:45]}``.
2. The address byte is ``start[12:5] ^ {SBOX[upper[7:4]], SBOX[upper[3:0]]}``.
3. The segment nibble ``seg`` is the table's global-history segment (see
   the table below) folded to 4 bits: segment bit *b* is XORed into nibble
   bit *b* mod 4.
4. The path nibble ``path`` is path history bits 3:0 for table 1, bits 7:4
   for table 2, and zero for the other tables.
5. The history byte is zero for table 0 (bias) and
   ``{{seg[2:0], seg[3]} ^ path, seg}`` for tables 1 to 15.

``SBOX`` maps 0 to 15 onto 0xC, 0x5, 0x6, 0xB, 0x9, 0x0, 0xA, 0xD, 0x3, 0xE,
0xF, 0x8, 0x4, 0x7, 0x1, 0x2.

Every row bit depends on the start window and, in tables 1 to 15, on the
table's history, so a table spreads the windows of a large program over all
256 rows even where the history seldom changes. The 16 patterns of a segment give a branch 16
different rows, because the low nibble of the history byte is the pattern
itself. Two windows of one aligned 8 KiB region share a row only when their
address bytes differ by ``{{d[2:0], d[3]} ^ q, d}`` for a pattern difference
*d* and a path difference *q*. In tables 3 to 15, which have no path bits,
the 16 windows of an aligned 512-byte block differ only in the low nibble
and therefore never share a row, so the branches of a small loop keep their
own weights. The S-boxes turn the carry from one 8 KiB region to the next into
an unrelated offset of both nibbles, so that a linear fold does not lay
whole regions, or windows a fixed distance apart, onto each other's rows.
The history byte is linear in the segment on purpose. A non-linear spread
of the segment lets every pair of windows in neighbouring 512-byte regions
share a few rows, so that the copy-40 branch would share entries with the
random branches of its loop.

Columns of slot *s*, with ``ofs[s]`` the slot's offset in the L1 entry (the
last parcel of its CFI) and ``p`` the 5-bit sum ``start[4:1] + ofs[s]``:

* ``col[s]`` is ``p[4:3]``, the 16-byte step of the branch,
* ``bias_col[s]`` is ``p[4:3] ^ p[2:1]``, for table 0.

The weight of slot *s* is the bank-*s* weight of column ``bias_col[s]`` of
row ``idx[0]`` in table 0, and of column ``col[s] ^ off[t]`` of row
``idx[t]`` in table *t* from 1 to 15. The column offset ``off[t]`` is
``{seg[3], seg[0]}`` of the table's segment nibble. The bias table has no
history to tell apart two branches less than 16 bytes apart that are both
the first branch of blocks starting in the same window, so its column also
takes the 4-byte step within the 16 bytes. The other tables keep the
16-byte step, because the finer step made the copy-40 branch share the
correlated table with the branch 16 bytes before it.

The column offset spreads the 16 patterns of a branch over all four
columns. Branches at the same 16-byte step of their start windows would
otherwise share the 256 rows of one column, and two windows whose address
bytes differ by ``{{d[2:0], d[3]}, d}`` would share all 16 entries of every
table, the patterns shifted by *d*. A loop that spans three 512-byte regions
has such a partner for each of its windows in each other region. With the
offset, two branches at the same step share an entry of tables 3 to 15 only
when *d* is 2, 4 or 6, where the address bytes differ by 0x42, 0x84 or 0xC6
and the windows are at least 58 windows (1,856 bytes) apart. Branches at
different steps of windows in different 512-byte regions can still meet
where the step difference equals the offset difference.

.. list-table::
   :header-rows: 1

   * - Table
     - Global history bits
     - Path history bits
   * - 0
     - none (bias)
     - none
   * - 1
     - 3:0
     - 3:0
   * - 2
     - 7:4
     - 7:4
   * - 3 to 12
     - 4 bits each, 11:8 up to 47:44
     - none
   * - 13
     - 74:48, folded
     - none
   * - 14
     - 101:75, folded
     - none
   * - 15
     - 127:102, folded
     - none

The segments are disjoint and cover the 128 newest branches. A branch among
the newest 48 reaches exactly one table in which its entry is chosen by a
pattern of 4 bits, so a single correlated branch is learned in a few visits
of each pattern. Path history only enters the tables of the newest 8
branches, so a distant correlated branch is not hidden by path bits. Bank
*s* serves slot *s*, and the history of a slot-1 branch always lacks the
outcome of the slot-0 branch before it (which was not taken), so each bank
sees its branch at a fixed history position.

The history candidates for the block behind an L0 hit differ only in how many
branches (0, 1 or 2) S1 pushes, so the history bytes are a three-way select
of the registered history taken after the L0 lookup. The address byte
follows the next-PC mux through the fold of five bytes (three XOR levels),
the S-boxes and one XOR, and the history byte is XORed in last. That is the
depth of the earlier hash, whose fold of ten nibbles took one XOR level
more. With the unit port budgets in force before ``make synth-budgets``
derived them again, ``make synth SYN_TOP=knp_perc`` leaves
211.3 ps on the path from ``i_s0_pc`` through the whole hash to
``o_mon_read_idx`` (11 logic levels), and 6.1 ps on the latest input, the
path history, into the macro addresses of tables 1 and 2.

The column offsets leave the S0 index path as it is. The low nibble of
``idx[t] ^ idx[0]`` is the segment nibble of table *t*, because the address
byte is the row of table 0 and the low nibble of a history byte is the
segment, so ``off[t]`` is taken from the registered indexes in S1 and from
the stored indexes of a training request. In S1 one XOR of two index bits
selects a 4-to-1 multiplexer on the read data of each table in front of the
row register. At training the same XOR moves the column select of the
modified row.

Storage
-------

Each table is one ``knp_ram_sp`` of 256 rows by 48 bits, addressed by the row
index. A row holds the weights of columns 0 to 3, each with bank 0 and
bank 1 (``knp_perc_row_t`` is ``[column][bank]``, each a 6-bit two's
complement weight). Every lookup and every training access uses all 16
tables in the same cycle, so a cycle is either a lookup, a training read, a
training write or a sweep write.

Prediction
----------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - S0
     - Row indexes formed, rows read (``i_s0_valid``)
   * - S1
     - Whole rows registered, the columns of tables 1 to 15 reordered by the
       column offsets. Indexes written to the FTQ with the block
   * - S2
     - Per bank and column, the sums of tables 1 to 7 and of tables 8 to 15
       (9 bits). The row of table 0 is registered together with the negated
       weights. The direction is formed for every column, bias column and
       hint, and the slot offsets select the two directions of the slot's
       column and bias column into a register. The columns of each slot are formed from
       the slot offsets of the L1 entry (``i_s2_ofs``) and registered with the
       slot hints (``i_s2_hint``)
   * - S3
     - Per bank, the two sums of the slot's column and the table-0 term
       ``h * w0`` of its bias column are added to the 10-bit sum ``y``
       (``o_s3_sum``). The direction (``o_s3_dir``) is selected from the two
       registered directions by the hint

Here ``w0`` is the table-0 weight and ``h`` is +1 when the slot's hint (bit
1 of ``slot_ctr`` in the L1 meta) is taken and -1 otherwise. The sums of all
four columns are formed in S2 so that the L1 offsets, which arrive late in
S2, only set registered selects, and S3 adds 4-to-1 multiplexers and the
third operand in front of the last adder. The sum lies in [-512, +497] and
needs no saturation.

The direction of slot *s* is taken when

* ``y > MARGIN``, or
* ``-MARGIN <= y <= MARGIN``, ``w0 >= HINT_TRUST`` and the hint is taken, or
* ``-MARGIN <= y <= MARGIN``, ``w0 < HINT_TRUST`` and ``y >= 0``,

and not taken otherwise, with ``MARGIN`` = 8 and ``HINT_TRUST`` = +8
(``PERC_MARGIN`` and ``HINT_TRUST`` in ``knp_perc_pkg``). ``HINT_TRUST`` is
the reset value of the table-0 weights (see Sweep), so a sum near zero leaves
the branch to its hint until the hint has been wrong in more of the branch's
training steps than it has been right (saturation and shared entries aside).
It is meant for branches whose weights have been trained only a few times,
such as those of the large-footprint program (see Results). The rule is
evaluated in S2 for each of the 32 combinations of column, bias column and
hint of a bank, where the rows are early. The slot offsets, which arrive
late in S2, select the pair for the slot's column and bias column before the
S3 register, and the hint, which arrives later still, selects one of the two
in S3, so the direction leaves S3 through a single multiplexer. ``knp_bpu`` uses the directions
only for slots that hold a conditional branch that the block reaches, and
only when ``CTRL.PERC_EN`` is set. With ``PERC_EN`` clear the bimodal hint stands and
the perceptron is still read and trained.

Training
--------

At commit the FTQ sends one request per block whose perceptron was read at
prediction (``meta.valid``). For each slot *s*, ``exec[s]`` is set when the
L1 entry seen at prediction had a conditional branch in slot *s* at an offset
no later than the last committed offset, and ``taken[s]`` when that branch was
the committed taken CFI. ``col[s]`` and ``bias_col[s]`` are ``perc_col`` and
``perc_bias_col`` of the block start and the slot's offset in that L1 entry,
so they equal the columns used at prediction. With ``t`` = +1 for taken and
-1 for not taken, slot *s* is updated when

* ``exec[s]`` is set, and
* ``sign(y) != t`` or ``|y| <= THETA``, where ``y`` is the stored sum,
  ``sign(y)`` is +1 for ``y >= 0``, and ``THETA`` is the register value at
  the cycle the request is accepted.

``THETA`` resets to 12, the threshold at which the copy-40 branch did best
among those measured (see Results).

A request with no slot to update is accepted and dropped at the queue input
and costs no RAM cycle. A request that updates a slot is written into a
4-entry queue. Outside the sweep ``o_train_ready`` is high in every cycle, and
an update that arrives while the queue holds 4 requests is dropped and
``o_train_drop`` is asserted in that cycle (``knp_regs`` counts it as
``DROP_PERC``). The count used for the decision is the one at the start of
the cycle. During the sweep the queue does not drain, so ``o_train_ready`` is
low while the queue is full, and a request must then be held stable, whether
it updates a slot or not. ``o_train_ready`` is thus taken from the sweep and
queue registers alone and never depends on ``i_train`` or ``i_theta``, which
keeps the update decision off the commit handshake. The queue holds a request until its
read-modify-write: all 16
rows at the stored indexes are read in one cycle, and in a later cycle all 16
rows are written back with, for every updated slot *s*, the weight of bank
*s* in column ``col[s] ^ off[t]`` of each table's row (``bias_col[s]`` in
table 0) replaced by its step (table below). Weights stay in [-32, +31]. The hint ``h``
of a request (``hint[s]``) is bit 1 of the slot's ``slot_ctr`` in the L1
meta that the FTQ kept for the block, so it is the hint that the sum used.
Requests are processed one at a time in queue order, and the write of one request comes before the read of
the next.

.. list-table::
   :header-rows: 1

   * - Tables
     - New weight
   * - 0
     - ``w + t * h``, or ``w`` where the step would change the sign bit in
       the direction of ``t * h``
   * - 1 and 2
     - ``w + t``, or ``w`` where the step would change the sign bit in the
       direction of ``t``
   * - 3 to 15
     - ``w + t * (1 + floor(|w| / 2))``, clamped to [-32, +31]

In tables 3 to 15 a weight pushed the same way from zero takes the values 1,
2, 4, 7, 11, 17, 26 and 31. Tables 1 and 2 step by one because they hold the
newest 8 branches with the path history, where the correlations of the
large-footprint program lie. A build with the grown step in tables 1 to 15
measured 0.7001 on that program at seed 1, below the bimodal hint (see
Results).

Training takes S0 cycles by a bounded rule rather than waiting for idle
ones. While the queue holds a request, its read and its write are each
forced (``o_s0_block``), so S0 holds its block for that cycle. A forced
access gives way to every back-end redirect (``i_s0_redirect``) and is forced
in the first cycle without one, because the redirect target must leave S0 in
the redirect cycle to reach the queue output within the specification's 4
cycles. A read-modify-write takes its read, a cycle for the new row and its
write, and the next read can follow the write at once, so training never
takes more than two S0 cycles in three. The queue drains one request in
three cycles, and an update is dropped only when more than that arrive for
long enough to fill 4 entries.

Sweep
-----

Reset and ``i_flush`` (the APB predictor flush) start a sweep of 1,024
cycles that writes every row, in step with the BTB sweep. Tables 1 to 15 are
written with zero weights and table 0 with ``HINT_WEIGHT_RESET`` (+8) in
every weight, so that a branch starts out trusting its hint, as the bimodal
predictor alone would. During the sweep ``o_ready`` is low, no lookup is made (blocks predicted then carry
``meta.valid`` = 0 and are neither overridden nor trained), requests still
enter the queue and wait, a full queue holds the next request and with it the
commit, and a read-modify-write that was under way starts again from its read
after the sweep. This is the only case in which the front end refuses a
commit record.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``i_flush``
     - in
     - Start a sweep
   * - ``i_theta``
     - in
     - Training threshold, 8 bits unsigned
   * - ``o_ready``
     - out
     - No sweep is running
   * - ``i_s0_valid``, ``i_s0_pc``, ``i_s0_ghist``, ``i_s0_phist``
     - in
     - Lookup of the block leaving S0. Must be low while ``o_ready`` is low
       or ``o_s0_block`` is high
   * - ``i_s2_ofs``
     - in
     - Slot offsets of the L1 entry of the block in S2 (``slot_ofs`` of the
       L1 meta)
   * - ``i_s2_hint``
     - in
     - Bimodal hints of the slots of the block in S2 (bit 1 of ``slot_ctr``
       of the L1 meta)
   * - ``o_s0_block``
     - out
     - A forced training access takes the tables this cycle
   * - ``i_s0_redirect``
     - in
     - A back-end redirect is at the next-PC mux this cycle
   * - ``o_s1_idx``
     - out
     - Indexes of the block looked up in the previous cycle
   * - ``o_s3_sum``, ``o_s3_dir``
     - out
     - Sums and directions of both banks of the block looked up three cycles
       earlier
   * - ``i_s3_valid``, ``i_s3_ptr``
     - in
     - The block in S3 was looked up, and its FTQ pointer (monitor only)
   * - ``i_train_valid``, ``o_train_ready``, ``i_train``
     - in, out, in
     - Commit-time request (``knp_perc_train_t``)
   * - ``o_train_drop``
     - out
     - An update found the queue full outside the sweep and was dropped

Monitor
-------

The monitor ports let a reference model keep its own copy of the weights and
check every sum and every written row bit-exactly. They have no effect on the
design.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Valid in the cycle in which
   * - ``o_mon_sweep``
     - 1 bit
     - A sweep runs. The model resets its copy as the sweep does when it
       rises
   * - ``o_mon_read_valid``, ``o_mon_read_idx``
     - ``knp_perc_idxs_t``
     - The tables are read for a lookup (S0)
   * - ``o_mon_pred_valid``, ``o_mon_pred``
     - ``knp_perc_mon_pred_t``
     - A looked-up block is in S3 (pointer, indexes, columns ``col`` and
       ``bias_col``, sums)
   * - ``o_mon_train_valid``, ``o_mon_train``
     - ``knp_perc_mon_train_t``
     - A request is accepted (indexes, columns ``col`` and ``bias_col``,
       stored sums, ``hint``, ``exec``, ``taken``, and the ``update``
       decision)
   * - ``o_mon_write_valid``, ``o_mon_write``
     - ``knp_perc_mon_write_t``
     - A training write updates one row in each table (row numbers and full
       row data)

Each pred report comes exactly three cycles after the read report with the
same indexes. Its columns are ``perc_col`` and ``perc_bias_col`` of the
block start and the ``i_s2_ofs`` of the block's S2 cycle, and its sums are
those of the weights of those columns, moved by ``off[t]`` in tables 1 to
15, as they stood in the read cycle, that is after every write reported in
an earlier cycle, with the table-0 weight signed by the ``i_s2_hint`` of the
S2 cycle. Write reports carry whole rows in RAM column order. A read whose
block is squashed in S1 or S2 has no pred report. A block squashed by a
restart in its S3 cycle is still reported. Write reports come in the order of
the requests that caused them, after the request's own train report.

Results
-------

All figures are of this revision, with the reset value of ``THETA`` (12),
``MARGIN`` at 8, ``HINT_TRUST`` at +8 and ``HINT_WEIGHT_RESET`` at +8. In the
tests whose target names ``SEED``, the seed is both the simulation seed and
the generator seed of the random outcomes; the others keep generator seed 1.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Limit
     - Target
   * - Copy-40 branch with 39 random branches between, branch sites 16 bytes
       apart, loop closed by a conditional branch, correct predictions after
       1,000 warm-up executions of 1,500, seeds 1 to 5
     - 1.000, 1.000, 0.996, 1.000, 1.000
     - 0.99
     - ``make test-top_copy40 SEED=n``
   * - The same with the 39 branches fixed
     - 1.000 at seeds 1 to 5
     - none
     - ``make test-top_copy40_fixed SEED=n``
   * - Copy-40 branch with one branch at the start of every 32-byte window,
       loop closed by an indirect jump, after 400 warm-up executions of 900,
       seeds 1 to 5
     - 1.000, 1.000, 0.998, 0.998, 1.000
     - 0.99
     - ``make test-top_copy40_window SEED=n``
   * - The window loop closed by a JAL, 500 predictions after 400 warm-up
       executions, seeds 1 to 8
     - 1.000, 1.000, 1.000, 1.000, 0.998, 1.000, 1.000, 1.000
     - 0.99
     - ``make test-top_copy40_window_jal SEED=n``
   * - Branch sites 16 bytes apart, loop closed by a JAL, 500 predictions
       after 1,000 warm-up executions, seeds 1 to 8
     - 0.994, 0.984, 0.998, 0.990, 0.990, 0.986, 0.998, 0.988
     - 0.99
     - ``make test-top_copy40_jal SEED=n``
   * - Large-footprint program, predictable branches, correct predictions
       after 16 executions of each branch, perceptron on, seeds 1 to 5
     - 0.7098, 0.7081, 0.7039, 0.7075, 0.7068
     - above the bimodal hint
     - ``make test-top_large SEED=n``
   * - The same with ``PERC_EN`` clear (bimodal hint)
     - 0.7048, 0.7018, 0.7026, 0.7033, 0.7026
     - none
     - ``make test-top_large_bim SEED=n``
   * - Large-footprint program, other branches, perceptron on and off, seed 1
     - 0.676 and 0.699
     - none
     - ``make test-top_large``, ``make test-top_large_bim``

The copy programs come from ``dv/tests/cases/gen_copy.py`` and the
large-footprint program from ``dv/tests/cases/gen_large.py``. At seed 1 the
perceptron model finds no entry of the copy branch of any of the four copy
tests with random branches in tables 1 to 15 that another branch wrote. The
copy branch of ``top_copy40`` shares its table-0 entry with the loop branch,
which had written it last before 39.6% of its lookups.

Known limits
------------

``top_copy40_jal`` misses the specification's limit of 0.99 at seeds 2, 6
and 8, by 1 to 3 wrong predictions of 500. Its copy branch is looked up in
two ways: as slot 0 of the block that starts after branch 39, in bank 0 with
the source branch at history position 39, and as slot 1 of the block that
starts after branch 38 and holds branch 39 not taken, in bank 1 with the
source at position 38, because that block's history lacks branch 39. Each way
has its own 16 entries in every table. A probe build that printed every
committed lookup of the copy branch found, at seed 2, 157 of 1,797 lookups in
bank 1 and all 8 wrong predictions after warm-up among its 50 lookups there,
so the entries of that way had been trained only a few times each when the
warm-up ended. The two ways cannot share entries: both slots of a block read
one row per table, and the row depends on the block's history, which differs
between the two ways by the bit of branch 39.

On the large-footprint program the perceptron is ahead of the bimodal hint
alone by 124 of 24,768 predictions at seed 1 and by 0.0013 at seed 3. Three
causes limit it, as the counts of ``make test-top_large`` and
``make test-top_large_bim`` show:

* 8,361 (perceptron on) and 8,071 (off) of 20,910 and 20,801 conditional
  mispredicts are of branches that the L1 BTB did not hold at prediction
  (source ``NONE``). Such a branch also leaves no bit in the global history,
  which shifts the patterns that the younger branches see.
* Each table takes 2,048 branches with up to 16 patterns each into the
  1,024 weights of a bank, so most entries are shared, and the tables that
  do not hold a branch's correlated bit add noise to its sum.
* Each branch runs 32 times, so a history pattern of a branch is trained
  only a few times before the measurement starts.

Assertions
----------

The module asserts that a lookup is never made during a sweep or a forced
access, that a training access and a lookup never meet in one cycle, that a
forced access is granted, that S0 is never blocked in three cycles in a row, that the read
data of a training read returns in the next cycle, that the queue input is
held while it is not ready, that a request is refused only during the sweep
when it updates a slot and the queue is full, that a drop happens only
outside the sweep with the queue full, and that the direction of a slot
whose sum lies outside the margin is the sign of the sum, which checks the
directions formed in S2 against the sum of S3.
