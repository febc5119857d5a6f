Micro-op cache (knp_uc)
=======================

``knp_uc`` holds decoded micro-ops of recently fetched code and serves whole
fetch blocks from them. A block that hits is delivered to the micro-op queue
in one group of up to 16 micro-ops, and its I-cache access is cancelled. A
block that misses is fetched, aligned and decoded as usual, and the cache
builds lines from the decoder's output for it.

The cache has 64 sets by 8 ways by 8 slots. A line holds the micro-ops of the
instructions that start in one aligned 32-byte window, from an entry parcel
on, and a window line chains up to three ways of its set. The set is VA[10:5]
of the window. Tags and data are held in ``knp_ram_sp`` arrays, one array per
set parity and way for the data and one per set parity and way for the tags.
The two windows of a block lie in consecutive sets, so they fall in different
arrays and both are read in one cycle with every way of their chains. Valid
bits, chain heads and inclusion data are in flops. A line write reads the
chain heads and aliases of its set through one select by set, and an
I-cache eviction compares the set bits of its line number once per set and
only the upper bits per way.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``SETS``
     - 64
     - Sets, a power of two from 2 to 256
   * - ``WAYS``
     - 8
     - Ways per set, at least 3
   * - ``SLOTS``
     - 8
     - Slots per way

The shipped build uses the defaults. A line holds at most ``3 * SLOTS``
slots at every size.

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
   * - ``i_csr``
     - in
     - Privilege, ``satp`` mode and ASID, the tag of new lines when they are
       written and the key of lookups at the fetch handshake
   * - ``i_enable``
     - in
     - ``CTRL.UC_EN``. A block fetched while it is low is neither served nor
       counted in ``o_miss``, and no line is written in the cycle after one
       in which it is low
   * - ``i_fetch_valid``, ``i_fetch``, ``o_fetch_ready``
     - in, in, out
     - Fetch request (``knp_fetch_req_t``). ``o_fetch_ready`` does not depend
       on ``i_fetch_valid``
   * - ``o_fetch_open``
     - out
     - The terms of ``o_fetch_ready`` that come from registers. It is low
       while a line waits for its write outside a sweep, and
       ``o_fetch_ready`` is ``o_fetch_open`` unless a hit waits in C2
   * - ``i_flush``
     - in
     - Squash from the FTQ (``knp_flush_t``)
   * - ``i_squash``
     - in
     - The FTQ's registered override squash (``knp_flush_t``). It must equal
       ``i_flush`` unless ``i_flush`` is a valid flush with ``all`` set. The
       pointer compares of the flush read it, so the back-end redirect
       pointer stays off them
   * - ``o_pred_rd_ptr``, ``i_pred_rd``
     - out, in
     - Prediction of the block in C2, read combinationally from its FTQ entry
   * - ``i_s2_valid``, ``i_s2_ptr``, ``i_s2_pred``
     - in
     - The BPU's S2 prediction of a block, written into the FTQ entry at the
       end of the cycle
   * - ``o_served``
     - out
     - Bit *i* set: the block with FTQ index *i* is served by this cache
   * - ``o_served_past``
     - out
     - ``o_served`` without the decision of this cycle, from registers
   * - ``i_trim_valid``, ``i_trim``
     - in
     - Trim of a started block overridden in S3, one cycle after the
       override (``knp_trim_t``)
   * - ``o_trim_fail``
     - out
     - The trim found no conditional branch at its taken end, from a
       register
   * - ``o_redirect_valid``, ``o_redirect``
     - out
     - Override of a block's prediction at a hit (``knp_pd_redirect_t``),
       with the meaning of the aligner's predecode override
   * - ``o_valid``, ``o_lane_valid``, ``o_uop``, ``o_last``, ``i_ready``
     - out, out, out, out, in
     - Stream into ``knp_uq``: one group per block, lanes contiguous from
       lane 0, ``o_last`` always set. ``o_lane_valid`` is zero while
       ``o_valid`` is low
   * - ``i_dec_valid``, ``i_dec_lane_valid``, ``i_dec_uop``, ``i_dec_last``,
       ``i_dec_ready``
     - in
     - Decoder stream at the queue's input. A group is taken when valid and
       ready. Its lanes must be contiguous from lane 0, as the decoder
       delivers them, and a group with a gap is a protocol violation caught
       by an assertion
   * - ``i_blk_valid``, ``i_blk``, ``i_blk_ready``
     - in
     - Blocks at the aligner's input. Only the pointer and the source I-cache
       ways (``blk.way``) are used
   * - ``i_fence_i``, ``i_flush_all``
     - in
     - One-cycle pulses of FENCE.I and of the APB ``FLUSH.UC`` bit
   * - ``i_sfence_valid``, ``i_sfence_asid_valid``, ``i_sfence_asid``
     - in
     - One-cycle pulse of SFENCE.VMA and its ASID operand
   * - ``i_evict_valid``, ``i_evict_set``, ``i_evict_way``
     - in
     - I-cache line replaced, by set (VA[13:6]) and way
   * - ``o_miss``
     - out
     - One pulse per looked-up block that misses
   * - ``o_line_wr_valid``, ``o_line_wr``
     - out
     - One pulse per window line written, with its contents
       (``knp_uc_line_t``)

At the top level the fetch handshake is joint: the I-cache takes a block only
while this cache is ready (its ``i_uc_ready``, with ``o_fetch_open`` on its
``i_uc_open``), this cache sees
``i_fetch_valid`` only while the I-cache is ready, and the FTQ sees the AND of
both ready signals. ``o_served`` and ``o_served_past`` drive the I-cache's
``i_uc_served`` and ``i_uc_served_past``. ``o_redirect`` is merged with the
aligner's override in front of the FTQ, and when both are valid the
override of the older block is taken, because it squashes the younger one.

Line format
-----------

A way holds one tag and ``SLOTS`` data slots.

.. list-table:: Tag of a way (``knp_uc_tag_t``)
   :header-rows: 1

   * - Field
     - Meaning
   * - ``window``
     - VA[47:5] of the window
   * - ``entry``
     - First parcel of the line's first instruction
   * - ``asid``, ``priv``, ``mode``
     - ASID, privilege and ``satp`` mode in force when the line was written
   * - ``pos``, ``len``
     - Position of the way in its chain (0 to 2) and the chain length (1 to 3)
   * - ``last``
     - Last parcel covered, 16 when the last instruction straddles into the
       next window
   * - ``ends``
     - Bit *p*: a micro-op of the line ends at parcel *p* (0 to 16)
   * - ``wide``
     - Bit *p*: an unfused 32-bit instruction of the line starts at parcel *p*
   * - ``cfi``
     - Bit *p*: a branch or jump micro-op (``CLS_BRANCH``, ``CLS_JUMP``) ends
       at parcel *p*
   * - ``jump``
     - The last micro-op of the line is a direct jump (JAL or C.J, a
       ``CLS_JUMP`` micro-op with ``use_pc`` set that is not fused)
   * - ``jump_first``, ``jump_index``
     - First parcel of that jump, and its micro-op number in the line

A slot (``knp_uc_data_t``) holds one micro-op: the op as the decoder
delivered it and its first parcel. Its last parcel is the first plus
``npar``. Micro-op *r* of a line is held in slot *r* mod ``SLOTS`` of chain
position *r* / ``SLOTS``. A window has at most 16 micro-ops, so at the default
size only the first two positions hold micro-ops. Parcel offsets in tags and
slots are relative to the window.

The length of a chain is set by a count of slots in which a micro-op counts
one, and two when its immediate is long or it is fused (``imm_is_short``). A
line holds the micro-ops of its window in order while the count is at most
3 × ``SLOTS``, and takes one way for every ``SLOTS`` of the count, rounded
up. A way added by long immediates alone carries its tag and no micro-op.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - C1
     - Fetch handshake. Tags and data of both windows (sets *s* and *s* + 1)
       are read, every way. The key of each array parity, the valid bits of
       both sets and the reach of the block start are registered
   * - C2
     - Key compare, chain check, the aligner's checks and the hit decision.
       ``o_served`` and ``o_miss`` are driven. The chain ways of both windows
       are selected into the C3 register
   * - C3
     - Merge of both windows into up to 16 micro-ops, written into the queue.
       ``o_redirect`` is driven in the first C3 cycle of the block

A block taken at the fetch handshake in cycle *t* is decided in cycle *t* + 1.
Its ``o_served`` bit is final from *t* + 1 until its FTQ index is taken again,
and a served block is delivered unless a flush removes it. A block that a
flush removes in cycle *t* + 1 is not served, but its ``o_served`` bit may be
set in that cycle if the lines hit, because the flush pointer is kept off the
flag to keep the back-end redirect out of the I-cache's wait queue. The
I-cache drops a flushed block whatever the flag says. ``o_served_past`` shows
the bit from *t* + 2, and never for a flushed block. A hit that cannot enter C3
waits in C2 with its decision, and ``o_fetch_ready`` stays low until it
moves. Array read data is valid only in the cycle after a read, so in each
cycle of the wait the arrays read the block's two rows again, and the chain
data select in the next cycle uses that read.

With a redirect in cycle 0, the first block is taken in cycle 1 by the FTQ's
bypass, decided in cycle 2 and written into the queue in cycle 3. Its S3
finishes in cycle 3, and the queue takes the FTQ's next final pointer
(``o_final_ptr_nxt``), so the block is at the queue output in cycle 4.
This needs the block to leave S0 in cycle 0, so a forced predictor training
access gives way to the redirect (see the BPU's S0 rules). It also needs the
I-cache to accept the block in cycle 1, which it does during a line fill
write by placing the block in its hold register (see the I-cache's
pipeline). Fills of lines that a squashed wrong path missed on often land in
the first cycles after a redirect, most of all after a younger redirect that
an older one follows.

Lookup
------

A lookup takes place when, in the cycle of the fetch handshake, ``i_enable``
is set, the block is not ``bad``, no sweep is running and no FENCE.I,
``FLUSH.UC`` or SFENCE.VMA pulse is present. A change of ``i_enable`` after
that cycle does not change the block's lookup, its ``o_miss`` pulse or
whether it may be built, and a line is written only while ``i_enable`` is
set.
The key is the block's window, the ASID, privilege and translation mode of
``i_csr`` in the cycle of the fetch handshake, and the entry. A change of
``i_csr`` must come with a flush of every block (``i_flush`` with ``all``
set), which also removes the block taken in that cycle, so a served block was
fetched and decided under one ``i_csr``. In the first window the entry is the
block's start parcel. In the second window it is 1 when the first window's
line ends with a straddler (``last`` 16), and 0 otherwise.

In each window the ways whose key matches and whose valid bit is set form the
chain. Its head has ``pos`` 0, and the chain is whole when ways with every
``pos`` below the head's ``len`` match. The second window is used only when
the first window's chain is whole and covers the window (``last`` at least
15). The covered parcels then run, in first-window parcels, from the entry to
``last`` of the first line, or to 16 plus ``last`` of the second.

Hit checks
----------

The cache stands in for the aligner, which a hit bypasses, and applies the
aligner's predecode checks to the covered micro-ops. With *N* the nominal end
(parcel 15 in the last window of a 4 KiB page, the start parcel plus 15
otherwise) and *E* the block's predicted end (start parcel plus ``end_ofs``),
all in first-window parcels:

* The fall-through end *F* is *N* when a micro-op ends at *N*, and *N* + 1
  when an unfused 32-bit instruction starts at *N*. Otherwise, or when *N* is
  not covered, there is no fall-through end. A block end inside a fused
  micro-op therefore misses.
* A predicted-taken end is correct when *E* is covered, a branch or jump
  micro-op ends at *E*, and *E* is at most *N*, or equal to *F* = *N* + 1.
* The block's jump *J* is its first direct jump that starts at or before
  *N*. A line ends at its first direct jump (Building), so *J* can only be
  the last micro-op of the first window's line, or, when the first window's
  line has no jump and the second window is used, the last micro-op of the
  second window's line.

The block hits when its first window's chain is whole and it has *F* or a
correct predicted-taken end. The first event in program order then decides
how it ends, as in the aligner:

.. list-table:: End of a hit block
   :header-rows: 1

   * - Case
     - Block ends at
     - Override
   * - Correct predicted-taken end, with no *J* or at or before the last
       parcel of *J*
     - *E*
     - none
   * - *J*, and the prediction is not taken, or *E* is at or after the first
       parcel of *J* without being a correct end at its last parcel
     - The last parcel of *J*
     - Taken at *J*
   * - Wrong predicted-taken end, with no *J* or before the first parcel of
       *J*
     - *F*
     - Not taken at *F*
   * - Not predicted taken, no *J*, *E* equal to *F*
     - *F*
     - none
   * - Not predicted taken, no *J*, *E* different from *F*
     - *F*
     - Not taken at *F*

As in the aligner, a jump after a wrong predicted-taken end is passed over,
and the back end redirects at it. Micro-ops that end after the block's end
are dropped.

.. list-table:: Override at a hit
   :header-rows: 1

   * - Field
     - Taken at *J*
     - Not taken at *F*
   * - ``end_ofs``
     - The last parcel of *J* minus the start parcel
     - *F* minus the start parcel
   * - ``taken``
     - 1
     - 0
   * - ``cfi``
     - ``CFI_CALL`` for a 32-bit JAL whose ``rd`` is x1 or x5, ``CFI_JUMP``
       otherwise
     - ``CFI_NONE``
   * - ``target``
     - The PC of *J* plus its immediate (48-bit wrap)
     - Start plus twice ``end_ofs`` plus two (the fall-through address)
   * - ``br_valid``, ``br_ofs``, ``br_taken``
     - Each entry kept when valid with its offset at or before the new end,
       otherwise zero
     - The same

The predicted CFI type and the predicted target of a correct taken end are
not checked, as in the aligner.

Output
------

The group carries the block's micro-ops in program order. Each carries its PC
(window address plus twice its first parcel), the block's pointer,
``ofs`` (the start-relative offset of its last parcel), ``src_uc`` set and
``pc_bad`` clear. The micro-op that ends a block with a correct taken end
carries ``pred_taken`` and the prediction's ``target`` in ``pred_target``,
and a direct jump overridden to taken carries ``pred_taken`` and the
override's target. Every other ``pred_target`` is zero.

S3 trim
-------

A block whose fetch started before its S3 cycle is decided in C2 with the S2
prediction. When the S3 override trims it, the FTQ sends the trim on
``i_trim_valid`` and ``i_trim`` one cycle later, from a register. The trim
applies to a decision of that block that C3 holds in the trim cycle, or that
C2 holds from an earlier cycle. A decision made in the trim cycle reads the
final prediction and is left alone, and so is a decision with an override of
its own (``o_redirect_valid``), because that override replaces the
prediction. C2 keeps the trim with its decision, and C3 keeps it until the
group leaves.

C3 applies the trim to the compacted group: lanes whose ``ofs`` is past
``end_ofs`` are dropped from ``o_lane_valid``, and the lane whose ``ofs``
equals ``end_ofs`` takes ``pred_taken`` from ``taken`` and ``pred_target``
from ``target``. The lanes form one block, so the dropped lanes are a suffix
and the group still starts at lane 0. When ``taken`` is set and no lane of the
block ends at ``end_ofs`` with ``cls`` = ``CLS_BRANCH``, the group is offered
unchanged and ``o_trim_fail`` is asserted for one cycle, one cycle after the
trim first meets the group in C3. That is the cycle after the trim cycle for
a group in C3, and later for a decision that C2 held. A group that a flush
hits raises nothing. The compare starts at the C3 registers and the trim
register, and the group may change at the port in the trim cycle while it is
held. A block that has left C3 is in the queue, which applies the trim
itself.

Building
--------

The builder watches the decoder stream. It collects the groups of one block
(up to 16 micro-ops) and hands a complete block to a write buffer. A block is
built only when all of these hold:

* its lookup missed with ``i_enable`` set and the block not ``bad``,
* it was not flushed in a cycle before the write of its last line,
* it was taken at the aligner input after its fetch handshake, which gives
  the source I-cache ways of its lines (a decoder stream for a block that was
  not is never built, because its inclusion data would be unknown),
* its first micro-op starts at the block's start and none is a fault or has
  ``pc_bad``,
* each of its groups has its lanes contiguous from lane 0 (with
  assertions off, a group with a gap stops the build of its block),
* no FENCE.I, ``FLUSH.UC`` or SFENCE.VMA pulse came between the cycle of its
  fetch handshake and the cycle before the write of each line,
* no I-cache eviction hit its source lines in that time (see below),
* the write buffer was free when its last group was taken, and ``i_enable``
  is set in the cycle before each line is written.

The builder judges an eviction in the cycle after it. An eviction in cycle
*t* of I-cache set *e*, way *w* hits a block fetched in cycle *t* or before
when one of the two windows that its fetch reads (the start window and the
next one, whether or not the block has micro-ops there) lies in set *e* and,
if the block was taken at the aligner input in cycle *t* or before, the way
that came with it for that window is *w*. Before the block is taken at the
aligner input any way of set *e* counts. A block that is hit builds no line,
including its second window's line when the first is already written. No
write is requested in a cycle in which ``i_evict_valid`` is set, so a line
written in cycle *t* + 2 or later has been checked against the eviction of
cycle *t*, and an eviction in the write cycle itself is applied to the new
line (Write timing).

The write buffer hands the first window's line to a line register, then the
second window's line when the block has micro-ops there. After the first line
leaves, the buffer moves the second window's micro-ops to its front, so a line
is always built from the buffer's first entries. The line register holds the
tag, chain length and micro-ops of one line, and the array write is made from
it. A line enters the register when the register is empty or is written in
the same cycle, so the line of a block's first window is written two cycles
after it could have left the buffer at the earliest. In every cycle that a line
waits in the buffer or the register before its write it is checked against
the flush, kill, eviction and ``i_enable`` conditions above, and it is
dropped when one fails. ``o_fetch_ready`` is low while the buffer or the
register holds a line outside a sweep. A line holds
the micro-ops of its window in order until its slots run out or up to its
first direct jump, so it ends at a predicted-taken control transfer, a direct
jump, the window end, the block end or the last micro-op that fits. A block
whose wrong predicted-taken end made the aligner pass over a direct jump
therefore leaves the rest of that window unbuilt. ``o_line_wr`` shows the line
as written, with the ops as the decoder delivered them.

Write timing
------------

A line spends at least two cycles in the line register. In the first, the
request cycle, it passes the checks above, C2 must be empty, no sweep may be
running and no eviction may be present, and the ways of its chain are
chosen. The write decision, the chosen ways and the key (ASID, privilege and
mode of ``i_csr``) are registered, and in the next cycle, the write cycle,
the arrays are written from these registers and the line register. The
request, write enable, row and data of every array therefore start at flops,
and no input reaches them in its own cycle. C2 and the sweep stay idle in
the write cycle, because fetch is held while the line waits and a pulse in
the request cycle cancels the line. Writes come at most every other cycle.

Nothing that arrives in the write cycle stops the write. The outcome for a
line whose block or source is touched around its write is:

.. list-table::
   :header-rows: 1

   * - Event
     - Request cycle or earlier
     - Write cycle
   * - Flush that squashes the line's block (``i_flush``)
     - Line cancelled, arrays not written
     - Line written and valid
   * - FENCE.I, ``FLUSH.UC``
     - Line cancelled
     - Arrays written, the line left invalid with every other line
   * - SFENCE.VMA
     - Line cancelled
     - Line written and valid, then compared by the sweep that starts in
       the next cycle
   * - I-cache eviction of a source line
     - Line cancelled (the eviction of the request cycle holds the request
       one cycle, and the builder judges it in the next)
     - Arrays written, the line left invalid
   * - ``i_enable`` low
     - Line cancelled
     - Line written and valid

A line whose block was squashed one cycle before its write, in the request
cycle, is therefore cancelled before the arrays are written. A line whose
block is squashed in its write cycle is a correct line for its address and
tag. Its micro-ops are the decoder's output for the bytes of its window,
which passed every invalidation check up to the request cycle, so they are
what a later fetch of that window and entry decodes. Its key is that of the
request cycle, which is the key its block was fetched with, because a change
of ``i_csr`` comes with a flush of every block and such a flush in the
request cycle or before cancels the line. The squash says only that the block
left the predicted path, which does not change what its bytes decode to, so
the line equals one whose block is squashed in the cycle after its write.
The events that do change the bytes or the translation (FENCE.I, an
eviction, SFENCE.VMA) are applied to the new line in the write cycle as to
every older line.

Replacement
-----------

A write first frees every valid way of its set whose entry and window bits
VA[16+S:11+S] (S = log2 ``SETS`` - 6, so VA[16:11] at 64 sets) equal those of
the new line, so a set never holds two lines with one key. It then takes the
ways of the new chain in round-robin order from a pointer that advances by the
chain length on every write, free and invalid ways first. A live line that
loses a way loses its whole chain. The ways are chosen in the request cycle
from the valid bits and pointer of that cycle. A way that an invalidation
frees in that cycle counts as valid in the choice, which is safe because the
write only takes it, and no other line is written in between, so the choice
needs no update before the write. The lines that the write frees are found
in the write cycle.

Invalidation
------------

.. list-table::
   :header-rows: 1

   * - Event
     - Effect
   * - FENCE.I, ``FLUSH.UC``
     - Every valid bit is cleared in the cycle of the pulse. Builds of blocks
       fetched before it or in its cycle are cancelled
   * - I-cache eviction of set *e*, way *w*
     - Every line whose window lies in I-cache line (*e*, *w*), and every
       line of an upper-half window whose last instruction straddles into
       that line, is invalidated at the end of the cycle
   * - SFENCE.VMA
     - The tags are swept one set per cycle for 64 cycles, set 0 first, and
       each set's lines of the named ASID, or every line when no ASID is
       named, are invalidated one cycle after the read. An address operand
       does not narrow the sweep. Lookups miss and no line is written from
       the pulse until the last set is compared. A second SFENCE.VMA during a
       sweep restarts it at set 0, with scope "every line" unless both name
       the same ASID. Builds of blocks fetched before it or in its cycle
       are cancelled

A block decided in cycle *t* compares the valid bits as they stood at the
start of cycle *t*. FENCE.I, ``FLUSH.UC`` and SFENCE.VMA pulses make a block
miss when they arrive in the cycle of its fetch handshake or of its decision,
a running sweep does the same, and a line write never shares a cycle with a
decision. Only an I-cache eviction therefore takes effect one cycle later
than the valid bits change. A block decided in the cycle of an eviction can
still hit a line that the eviction invalidates, and a block decided in a later
cycle cannot. No line hits after the cycle of its eviction, and none hits in
or after the cycle of any other invalidation.

The late eviction delivers the right micro-ops because a replacement does not
change memory. The line was built from the I-cache line that is replaced,
which holds the same bytes until the end of the cycle, and stores reach fetch
only through FENCE.I, which stops the lookup in its own cycle. Inclusion holds
at every cycle boundary, because the valid bits are cleared at the end of the
eviction cycle and no line is written in that cycle. The APB I-cache flush
also flushes this cache, which stays inclusive of the I-cache. The sweep
pauses in a cycle in which C2 holds a lookup, because the arrays may read that
block's rows again.

With the SFENCE.VMA pulse in cycle *P* and no pause, set *s* is read in cycle
*P* + 1 + *s* and compared in the next cycle, so the last set is compared in
cycle *P* + 65. The sweep runs from cycle *P* + 1 to that compare, and a
block is looked up in its fetch cycle, so a block fetched in cycle *P* + 65
misses and one fetched in cycle *P* + 66 can hit. Each pause moves the
remaining reads and the end of the sweep one cycle later.

Reset
-----

Reset clears every valid bit, the sweep, the builder and both pipeline
stages. During reset ``o_fetch_ready``, ``o_valid``, ``o_redirect_valid``,
``o_miss`` and ``o_line_wr_valid`` are low and ``o_served`` is zero, from the
first reset cycle on, whatever the state before it. The arrays are neither
read nor written in a reset cycle. They are not cleared, and nothing reads a
way whose valid bit is clear.

Timing
------

The C2 path runs from the tag array outputs through the key compare, the
head select and the end checks to ``o_served`` and ``o_fetch_ready``. In the
I-cache these reach only the walk request and the registers of its fetch
handshake, and every other use there waits for ``o_served_past`` and
``o_fetch_open``. Every other operand of the hit is registered at the fetch handshake:

* the key of each array parity, which is the window of the set that the
  parity reads with the ASID, privilege and mode of ``i_csr``,
* which parity holds the first window,
* the valid bits of both sets as they will stand at the start of C2, selected
  from the next state of the valid flops,
* the reach of the block start: its entry as a one-hot, whether *N* is 15 or
  which parcel of the second window it is, and for each end offset up to 16
  whether the end lies at or before *N*, at *N* + 1 or at parcel 16.

Each way compares its tag with the key of its own parity, so no select by
parity sits in front of the compare. From its own tag each way derives its
end flags (the fall-through flags at parcels 15, 16 and *N*) and its covered
control transfers, shifted by the one-hot entry to end offsets. The head of
each window then selects the flags of one way, which is the last step before
the end checks combine the two windows. The lookup gives the hit for the
fall-through end and, by end offset, for a taken end. The FTQ entry's
prediction and the S2 rewrite each select one of these, and the bypass
compare then picks one bit, so the ports that arrive late pass through a few
gates only.

The jump checks are decided from values that the builder stores in the tag
(``jump``, ``jump_first``, ``jump_index``), so the lookup counts and searches
nothing. Each way takes the immediate and link register of its line's jump
from the slot that ``jump_index`` names, in parallel with the key compare, and
the match flags of each window then select one way, the same AND-OR select as
the other flags. For every end offset the lookup prepares from the head tags
whether a taken end there is overridden at *J*, and the prediction picks one
of these bits like the taken end check, so the late ports pass only that
select and an OR into the override flag. The micro-op counts keep the end of
the taken end check and only drop the second window when *J* ends the first,
because *J* never lies after that end. Each window's count is a prefix sum
of the head tag's end flags, formed in log steps and taken at every end
offset and at the fall-through end before the prediction arrives, so the
prediction selects a count and the bypass compare picks one, as for the
hit. The jump target adds the 21 bits of
the immediate to the low PC bits after the way select, and the carry and the
sign then pick the upper bits from the window, its increment or its
decrement, all three formed from the registered keys. The override and the
target reach only the C2 result and C3 registers, so ``o_redirect`` and the
group still start at flops. None of this is on the hit path.

The chain data select runs in parallel from the same way selects. Each array
parity selects by way number the ways of the chain positions that hold
micro-ops in its window, and a swap then puts the two results in window
order. The stall that follows the hit decision also selects the array read
rows, beside the fetch handshake that already gates the read. In C3 the
second window's micro-ops are shifted up by the first window's count in four
stages, and each lane takes the first window's micro-op below that count and
the shifted one above it. The result feeds the queue's rotate.

The builder places each decoder group at its collected count through a
four-stage shift. A line takes its chain length from a prefix count of long
immediates over the write buffer and is registered in the line register. The
way choice reads the valid bits, chain heads and aliases of the set by the
registered set number in the request cycle and is registered with the write
decision (Write timing). In the write cycle each array compares the
registered way numbers with its own, which gives its request, write enable
and row select, so the flush, the pulses and the way choice reach only the
decision and way registers. The chain drop and the invalidation of a new line
by an event of its write cycle go into the valid bits only.

An eviction is compared against the inclusion data of every way into the
valid bit flops, and the builder compares its registered copy. Only the
inputs below reach an output in their own cycle, and those that reach
``o_fetch_ready`` also reach the array read enable and rows through the stall.
Every other input reaches only flops and the array reads, and no input
reaches an array write in its own cycle.

.. list-table:: Inputs that reach outputs in their cycle
   :header-rows: 1

   * - Input
     - Reaches
     - Through
   * - ``i_fence_i``, ``i_flush_all``, ``i_sfence_valid``
     - ``o_served``, ``o_miss``, ``o_fetch_ready``
     - The gate of the hit
   * - ``i_flush``
     - ``o_served``, ``o_miss``, ``o_fetch_ready``
     - Its valid and ``all`` bits, then the same gate
   * - ``i_squash``
     - ``o_served``, ``o_miss``, ``o_fetch_ready``
     - A pointer age compare, then the same gate
   * - ``i_pred_rd``, ``i_s2_valid``, ``i_s2_ptr``, ``i_s2_pred``
     - ``o_served``, ``o_miss``, ``o_fetch_ready``
     - The bypass compare and the select of the end check
   * - ``i_ready``
     - ``o_fetch_ready``
     - The stall

Assertions
----------

The modules carry concurrent assertions: one access per array and cycle,
distinct chain ways in a write, at most one way per chain position in a
lookup, no hit during a sweep or an invalidation pulse, whole chains (every
valid way names a valid head), no write during a sweep, a waiting C2 block
that is served and holds fetch, a C2 hit whose rows were read in the cycle
before, a write only in a cycle with no read, no C2 block and no sweep read,
a write only of a held line that requested it in the cycle before, as many
distinct chosen ways as the chain length, jump fields of a new line that
name its last micro-op, a direct jump whose immediate fits 21 bits, a stable
stream group under backpressure, contiguous decoder and output lanes, and no
ready, valid, served, miss or line write output in reset. Those of ``knp_uc``
itself are left out under ``FORMAL``.

Verification
------------

Every top-level test runs with the cache on, because ``CTRL.UC_EN`` is set
after reset, and compares the delivered stream with the reference model's
expansion of Spike's trace. In the hot loops of those programs most
micro-ops come from this cache. The unit testbench and the proof that no
line hits after its invalidation are written from this document. ``make
test-uc`` runs the unit testbench, including decoder streams of blocks that
never reached the aligner input, fills that replace the source line of a new
line, resets in mid-traffic, and the end of an SFENCE.VMA sweep for another
ASID under back-to-back fetch. Its model applies the invalidations of a
cycle after the line write of that cycle and expects a line invalidated in
its write cycle to leave no valid way. A directed phase sends back-end
redirects that squash the block of the held line in its request cycle, after
which the line must never be written, and in its write cycle, half of them
with FENCE.I, after which the line must be written and then be valid or
invalid as the table of Write timing gives. ``make formal-uc`` proves by
k-induction, at 4 sets, 3 ways and 2 slots, that no hit reads a line of
either window after the cycle of its eviction, or in or after the cycle of
any other invalidation, including an eviction of a straddler's spill line.
It also proves that no line is written whose block was squashed in a cycle
before the write, and that a written line carries the key of the cycle
before the write. The harness reads the pointer of the written line from the
line register, and it never offers decoder groups of a block after the cycle
of a flush that removes it, which the masked decoder outputs never do. Its
cover run reaches a hit in the cycle of its line's eviction, a line written
in the cycle that squashes its block, and a squash of a held line in its
request cycle, within 10 cycles of reset. The figures of this
cache are printed by the top-level tests ``top_uc_perf``, ``top_uc_redirect``
and ``top_uc_redirect_l0off``.

The model of the aligner ends a block at its first event in program order, so
a hit must give the jump override wherever that event is a direct jump. Lines
end at their first direct jump in the line model as in the cache. A directed
phase at the end of the run places three loops of 16-bit ALU instructions at
aligned windows, closed by a jump back to the start: a C.J in parcel 15, a JAL
with ``rd`` x1 in parcels 14 and 15, and a JAL with ``rd`` x0 in parcels 15
and 16. With the BTBs off every block of the loops is predicted not taken at
its fall-through end, and the test fails unless each loop is served and
overridden to taken at its jump, with the jump's target on the override and on
its micro-op.

In three of its random mixes the unit testbench trims a served block without
an override of its own while C3 holds it, or C2 holds it after its decision.
The testbench reads the C2 and C3 registers only to aim the trim. The trim
ends at a ``CLS_BRANCH`` micro-op, at the last micro-op with ``taken``
clear, at another micro-op or inside a multi-parcel one. The model drops the
micro-ops past a branch end and moves the taken flag and target there, or
clears the flag, and for the last two kinds expects the group unchanged and
``o_trim_fail`` in the cycle after the port first shows the group. The test
fails unless every kind and a trim of a decision held in C2 occur.

The rule that a block with a gap in a decoder group is not built is not
tested, because the assertion on the decoder lanes stops any run that drives
such a group.
