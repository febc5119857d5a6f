Hashed perceptron
=================

``knp_perc`` predicts the direction of the conditional branches in the two
L1 BTB slots of a fetch block. It holds 16 tables of 1,024 signed 6-bit
weights, each table with two banks (bank *s* serves L1 slot *s*) read with
the same index. The sum of the 16 weights of a bank decides the direction of
that slot's branch in S3, where ``knp_bpu`` overrides the bimodal hint.
Training happens at commit and touches the tables only when a sum was wrong
or not confident. Types and the index hash are in ``knp_perc_pkg``.

The arithmetic is the single neuron of *Autonomously Reconfigurable
Artificial Neural Network on a Chip* (section 3.1, Neural Network Theory and
Multilayer Perceptron) reduced to one layer whose inputs are all +1, so the
net value is the plain sum of the selected weights and the activation is the
sign. The weights are fixed-point integers that saturate instead of wrapping
(section 5.1.2, Fixed-Point Format), and they are updated on-line after every
pattern, as in the per-pattern learning of *An Efficient and Scalable
Architecture for Neural Networks with Backpropagation Learning* (section 2,
The Backpropagation Algorithm), with a learning step of one.

Indexes
-------

Block B's indexes are formed in S0 from B's start PC and from the global and
path histories that already hold every branch of block B-1 as S1 predicted
it. Bit 0 of each history is the newest. ``perc_index`` in ``knp_perc_pkg``
is the normative definition:

1. ``fold`` = ``pc[10:1] ^ pc[20:11] ^ pc[30:21] ^ pc[40:31] ^ pc[47:41]``
   (the last term zero-extended).
2. Table *t* starts from ``fold`` rotated left by *t* bits within 10 bits.
3. Bit *b* of the global-history segment of table *t* is XORed into index bit
   *b* mod 10, so segments longer than 10 bits are folded.
4. Tables 1 and 2 also take path history bits 3:0 and 7:4, XORed into index
   bits 9:6.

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
     - 74:48
     - none
   * - 14
     - 101:75
     - none
   * - 15
     - 127:102
     - none

The segments are disjoint and cover the 128 newest branches. A branch among
the newest 48 reaches exactly one table in which it shares the index with 15
other history patterns, so a single correlated branch is learned in a few
visits of each pattern. The three oldest segments are folded into the index
and see up to 1,024 patterns each. Path history only enters the tables of the
newest 8 branches, so a distant correlated branch is not hidden by path bits.
A layout of 8-bit and 9-bit segments over all 15 tables was tried first and
learned the copy-40 branch too slowly (see Results).

The history candidates for the block behind an L0 hit differ only in how many
branches (0, 1 or 2) S1 pushes, so the segments are a three-way select of the
registered history taken after the L0 lookup, and the hash behind it is one
XOR level. The PC fold follows the next-PC mux.

Storage
-------

Each table is one ``knp_ram_sp`` of 256 rows by 48 bits. Index bits 9:2 select
the row and bits 1:0 the entry in it. An entry holds the weights of bank 0
and bank 1 (``knp_perc_row_t`` is ``[entry][bank]``, each a 6-bit two's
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
     - Indexes formed, rows read (``i_s0_valid``)
   * - S1
     - Entries selected from the rows and registered, indexes written to the
       FTQ with the block
   * - S2
     - Per bank, two sums of 8 weights (9 bits)
   * - S3
     - Per bank, the 10-bit sum ``y`` (``o_s3_sum``). The slot's branch is
       predicted taken when ``y >= 0``
   
The sum lies in [-512, +496] and needs no saturation. ``knp_bpu`` uses the
sums only for slots that hold a conditional branch that the block reaches,
and only when ``CTRL.PERC_EN`` is set. With ``PERC_EN`` clear the bimodal
hint stands and the perceptron is still read and trained.

Training
--------

At commit the FTQ sends one request per block whose perceptron was read at
prediction (``meta.valid``). For each slot *s*, ``exec[s]`` is set when the
L1 entry seen at prediction had a conditional branch in slot *s* at an offset
no later than the last committed offset, and ``taken[s]`` when that branch was
the committed taken CFI. The request is accepted when the training queue has
room (``o_train_ready``), and with ``t`` = +1 for taken and -1 for not taken,
slot *s* is updated when

* ``exec[s]`` is set, and
* ``sign(y) != t`` or ``|y| <= THETA``, where ``y`` is the stored sum,
  ``sign(y)`` is +1 for ``y >= 0``, and ``THETA`` is the register value at
  the cycle the request is accepted.

A request with no slot to update is dropped at the queue input and costs no
RAM cycle. Otherwise the queue holds it until its read-modify-write: all 16
rows at the stored indexes are read in one cycle, and in a later cycle all 16
rows are written back with, for every updated slot *s*, the weight of bank
*s* at each table's entry replaced by ``weight_step(w, taken[s])``: ``w + t``
unless that changes the sign bit in the direction of ``t``, in which case
``w`` is kept, so weights stay in [-32, +31]. Requests are processed one at a
time in queue order, and the write of one request comes before the read of
the next.

Training reads and writes use cycles in which S0 does not read the tables.
After 8 cycles of waiting for one, the access is forced (``o_s0_block``): S0
holds its block for that cycle. A forced access gives way to every back-end
redirect (``i_s0_redirect``) and is forced in the first cycle without one,
because the redirect target must leave S0 in the redirect cycle to reach the
queue output within the specification's 4 cycles. When the queue (4 entries) is full,
``o_train_ready`` is low and the FTQ holds its commit.

Sweep
-----

Reset and ``i_flush`` (the APB predictor flush) start a sweep of 1,024
cycles that writes zero to every row, in step with the BTB sweep. During it
``o_ready`` is low, no lookup is made (blocks predicted then carry
``meta.valid`` = 0 and are neither overridden nor trained), requests still
enter the queue and wait, and a read-modify-write that was under way starts
again from its read after the sweep.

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
   * - ``o_s0_block``
     - out
     - A forced training access takes the tables this cycle
   * - ``i_s0_redirect``
     - in
     - A back-end redirect is at the next-PC mux this cycle
   * - ``o_s1_idx``
     - out
     - Indexes of the block looked up in the previous cycle
   * - ``o_s3_sum``
     - out
     - Sums of both banks of the block looked up three cycles earlier
   * - ``i_s3_valid``, ``i_s3_ptr``
     - in
     - The block in S3 was looked up, and its FTQ pointer (monitor only)
   * - ``i_train_valid``, ``o_train_ready``, ``i_train``
     - in, out, in
     - Commit-time request (``knp_perc_train_t``)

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
     - A sweep runs. The model clears its copy when it rises
   * - ``o_mon_read_valid``, ``o_mon_read_idx``
     - ``knp_perc_idxs_t``
     - The tables are read for a lookup (S0)
   * - ``o_mon_pred_valid``, ``o_mon_pred``
     - ``knp_perc_mon_pred_t``
     - A looked-up block is in S3 (pointer, indexes, sums)
   * - ``o_mon_train_valid``, ``o_mon_train``
     - ``knp_perc_mon_train_t``
     - A request is accepted (indexes, stored sums, ``exec``, ``taken``, and
       the ``update`` decision)
   * - ``o_mon_write_valid``, ``o_mon_write``
     - ``knp_perc_mon_write_t``
     - A training write updates one row in each table (row numbers and full
       row data)

Each pred report comes exactly three cycles after the read report with the
same indexes, and its sums are those of the weights as they stood in the read
cycle, that is after every write reported in an earlier cycle. A read whose
block is squashed in S1 or S2 has no pred report. A block squashed by a
restart in its S3 cycle is still reported. Write reports come in the order of
the requests that caused them, after the request's own train report.

Results
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Limit
     - Target
   * - Copy-40 branch with 39 random branches between, correct predictions
       after 1,000 warm-up executions of 1,500
     - 0.888
     - 0.99
     - ``make test-top_copy40``
   * - The same with the 39 branches fixed
     - 0.956
     - none
     - ``make test-top_copy40_fixed``

Both programs come from ``dv/tests/cases/gen_copy.py`` and run with the reset
value of ``THETA`` (40). The random variant misses the specification's limit
and is listed as a known failure. With 8-bit and 9-bit segments on every
table it reached 0.528. Accuracy falls to 0.822 when the run is extended to
4,000 iterations (the last 1,000 counted), so the limit is set by noise from
the uncorrelated tables and by aliasing between the two or three block starts
in which each branch of the program is predicted, and not by warm-up time.

Assertions
----------

The module asserts that a lookup is never made during a sweep or a forced
access, that a training access and a lookup never meet in one cycle, that a
forced access is granted, that the wait never passes its bound, that the read
data of a training read returns in the next cycle, and that the queue input is
held while it is not ready.
