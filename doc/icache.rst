Instruction cache
=================

``knp_icache`` is a 64 KiB, 4-way, virtually indexed and physically tagged
instruction cache with 64-byte lines. It takes fetch blocks from the FTQ in
order and hands each one to the aligner as 17 parcels starting at the block
start, with the predecode bits and a fault code per parcel. Misses are served
by 8 MSHRs over a 128-bit AXI4 read master. The cache is read-only, so
synonyms are allowed and nothing is ever written back.

The unit consists of ``knp_icache`` (C1 and C2 pipeline, output register),
``knp_icache_queue`` (wait queue and retry list),
``knp_icache_assembly`` (the 17 parcels of a block from the hit ways),
``knp_icache_data`` (arrays, valid bits, replacement, fill write),
``knp_icache_mshr`` (MSHRs and the AXI channels), ``knp_icache_pf`` (the
fetch-directed prefetcher) and ``knp_itlb`` (the translation port and PMP
check, described in the ITLB document). The wait entry and the sizes shared
by these modules are in ``knp_icache_pkg``.

Arrays
------

A set is indexed by VA[13:6] and tagged with PA[47:12]. Every line is held as
two 32-byte halves, so any two consecutive halves (34 bytes from any parcel,
in one line or across two lines) are read in one access. Tags are split by set
parity, so the tags of both lines of such an access are read together.

.. list-table::
   :header-rows: 1

   * - Array
     - Instances
     - Rows by bits
     - Read address
   * - Data, lower half
     - one per way
     - 256 x 256
     - set of the access, or the next set when the access starts in an upper
       half
   * - Data, upper half
     - one per way
     - 256 x 256
     - set of the access
   * - Predecode, lower and upper half
     - one per way and half
     - 256 x 48 (16 parcels of 3 bits)
     - as the data of the same half
   * - Tags, even and odd sets
     - one per way and parity
     - 128 x 36
     - the even and the odd set among the set of the access and the next one

Every array sits behind ``knp_ram_sp``. Valid bits (256 x 4) and tree
pseudo-LRU state (256 x 3) are flops. Predecode (``predecode()`` of
``knp_pkg``, length and CFI class assuming an instruction starts in the
parcel) is computed from the line when it is written. A 32-bit instruction
that starts in the last parcel of a line gets its predecode from that parcel
alone, which is all that ``knp_pd_t`` holds.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``i_fetch_valid``, ``i_fetch``, ``o_fetch_ready``
     - in, in, out
     - Fetch block (``knp_fetch_req_t``), accepted in C1 when ``i_uc_ready``
       is high as well
   * - ``i_uc_open``, ``i_uc_ready``
     - in
     - The micro-op cache's ``o_fetch_open`` and ``o_fetch_ready``. A block
       is offered to C1 only while ``i_uc_open`` is high, and
       ``i_uc_ready`` completes the fetch handshake
   * - ``i_uc_served``, ``i_uc_served_past``
     - in
     - Bit *i* set: the block with FTQ index *i* is served by the micro-op
       cache. ``i_uc_served`` includes the hit decided in this cycle and
       ``i_uc_served_past`` does not
   * - ``i_pf_en``
     - in
     - ``CTRL.PF_EN``. When low the prefetcher takes no block and drops the
       lines it holds
   * - ``i_pf_valid``, ``i_pf``, ``o_pf_ready``
     - in, in, out
     - Block at the FTQ prefetch pointer (``knp_fetch_req_t``). The FTQ may
       withdraw or change it without a handshake
   * - ``i_ftq_full``
     - in
     - The FTQ has no free entry. The prefetcher samples it one cycle late
       and runs ahead of the youngest block only while it is high
   * - ``i_flush``
     - in
     - Drops every block with ``flush_hits_split(i_flush, i_squash, ptr)``
   * - ``i_squash``
     - in
     - The FTQ's registered override squash (``knp_flush_t``). It must equal
       ``i_flush`` unless ``i_flush`` is a valid flush with ``all`` set. The
       pointer compares of the flush read it, so the back-end redirect
       pointer stays off them
   * - ``i_fence_i``
     - in
     - One-cycle pulse with the FENCE.I redirect
   * - ``i_invalidate``
     - in
     - One-cycle pulse of the APB I-cache flush
   * - ``o_tlb_req_valid``, ``o_tlb_req``
     - out
     - Translation request in C1 (``knp_tlb_req_t``)
   * - ``i_tlb_resp``
     - in
     - Translation answer in C2 (``knp_tlb_resp_t``), ``hit`` = 0 asks for a
       retry
   * - ``o_blk_valid``, ``o_blk``, ``i_blk_ready``
     - out, out, in
     - Block to the aligner (``knp_fetch_blk_t``), from a register
   * - ``o_axi_ar*``, ``i_axi_arready``
     - out, in
     - AXI read address channel
   * - ``i_axi_r*``, ``o_axi_rready``
     - in, out
     - AXI read data channel
   * - ``o_evict_valid``, ``o_evict_set``, ``o_evict_way``
     - out
     - A valid line was replaced by a fill in this cycle
   * - ``o_miss``
     - out
     - One pulse, one cycle after C2, when a block that the micro-op cache
       does not serve first misses (and again when its second access into
       the next page misses)
   * - ``o_pf_issued``
     - out
     - AR handshake of an MSHR that a prefetch allocated
   * - ``o_pf_used``
     - out
     - Number (0 to 3) of prefetched lines used for the first time in this
       cycle, by a demand hit or by a demand miss that waits on the MSHR

The package ``knp_icache_pkg`` sets ``ICACHE_QUEUE_DEPTH`` (32, blocks
waiting in the cache) and ``ICACHE_RETRY_DEPTH`` (8, lines waiting for an
MSHR). Both must be powers of two.

Pipeline
--------

In C1 the cache accepts a block, sends the translation request and reads
every array at the addresses derived from the block start. In C2 it compares
both tags of every way with the physical address, selects the ways, merges
faults and assembles the 17 parcels. A block that is complete and whose turn
has come is written into the output register at the end of C2, so the
aligner sees it in C3. With hits and the aligner ready, one block per cycle
is delivered.

C1 has five sources, in this priority: a line fill (the write takes the
array ports, so nothing is read in that cycle), the hold register, a replay
from the wait queue, a new block from the FTQ, and a prefetch probe. A block
from the FTQ that arrives while C1 replays is placed in the hold register and
enters C1 in the next cycle ahead of further replays. The one exception to
this order is the first block taken after a flush, described below, which
goes ahead of a line fill.

The source is chosen without ``i_uc_ready``, which the micro-op cache derives
from its own hit decision late in the cycle. A block offered by the FTQ
therefore sends its translation request and reads the arrays even when the
micro-op cache is not ready. The fetch is then not taken, C2 stays empty in
the next cycle, and no prefetch probe uses that C1 cycle. ``i_fetch_valid``
arrives late too, so it only chooses between the FTQ block and a prefetch
probe at the end of the address select. The arrays are read in every cycle
without a fill write, except for a ``bad`` block from the hold register or
the queue, and what C2 does not need is ignored.

A block from the FTQ that arrives during a fill write is also placed in the
hold register, because the micro-op cache shares the fetch handshake and
would otherwise lose the cycle for its own lookup. The block enters C1 in the
first cycle without a fill, behind a replay that is ready in that cycle, as
it would have had it been accepted then.

The first block taken after a flush is treated differently when it has to
wait in the hold register, whether for a fill write or behind a replay. It
enters C1 in the next cycle, ahead of a ready replay and of a fill write, and
the line of that fill waits in the fill register (see Fill). This is not done
in two cycles in a row, and a block held without a lookup as the follower of
the previous block is queued as usual. Any number of fill writes in a row
therefore delays the first block of a redirect by one cycle at most.

Fetch is open (``o_fetch_ready`` high) unless one of these holds:

* a block waits in the hold register and a fill write is due, or the block
  met a fill write when it was taken,
* the wait queue, the block in C2 and the held block leave no free queue
  entry,
* fewer than three retry slots are free (see Miss handling).

``o_fetch_ready`` depends only on registers of the cache.

The following timing holds for a block that hits, counted from the cycle in
which the fetch handshake completes. The block is shown to the aligner two
cycles later when it enters C1 at once and leaves C2 directly. The first
block taken after a flush is shown at most three cycles later, provided no
block older than it is left in the cache. After a flush that leaves no block
waiting on the retry list, at most ``ICACHE_RETRY_DEPTH`` - 3 lines stay
listed, so after a back-end redirect fetch is open in the cycle after the
flush, and the target block is taken in the first cycle in which the FTQ
offers it and the micro-op cache is ready.

Block contents
--------------

A block always carries the 17 parcels from its start, except parcels beyond
the end of the 4 KiB page that holds the start. When the last parcel of that
page has predecode ``len32`` set, the block is a page straddler and a second
access reads the first line of the next page with its own translation, fault
check and miss handling. The next page is VA[47:12] of the start plus one.
Its translation request carries ``next_page``, so the ITLB faults the access
when the increment carried out of bit 47 untranslated or into bit 47 in a
paged mode (Instruction TLB and PMP, Checks). The parcels of the second
access are merged behind the parcels of the first page in the output
register, and the block is shown to the aligner only when both parts are
complete. Without a straddler, parcels past the page end carry data 0,
predecode 0 and ``FAULT_NONE``. A straddler is not looked for when the
parcels of the first page are faulted.

Faulted parcels carry data 0 and predecode 0.

.. list-table::
   :header-rows: 1

   * - Condition
     - Parcels affected
     - Fault
   * - Translation fault reported by the ITLB
     - every parcel of that access
     - the ITLB fault
   * - ``fault_next`` of an access that starts in the upper half of a line
     - every parcel of the next line
     - ``fault_next``, and the next line is not requested
   * - Any beat of a line answered with RRESP other than OKAY
     - every parcel of that line
     - ``FAULT_ACCESS``
   * - ``bad`` set in the request
     - all 17 parcels
     - ``FAULT_PAGE`` in a paged mode, else ``FAULT_ACCESS``

A block with ``bad`` set uses no array data and starts no fill. The ITLB
supplies its fault code, because only the ITLB knows the translation mode.

Wait queue and replay
---------------------

Blocks leave the cache in FTQ order. A block that cannot leave in C2 (a line
missed, the translation asked for a retry, the output register is full, or an
older block is still waiting) is placed in the wait queue. A block from the
FTQ can leave directly only when the queue is empty. The queue records, per
line of the block, the MSHR it waits on, a line error, and the retry slot of a
line that found every MSHR busy.

Blocks are replayed from the head of the queue through C1 and C2 when
nothing is left to wait for. The replay of the next entry is started while
the head is in C2. If the head cannot leave, the next replay is discarded in
C2 and replay resumes at the head, so order is kept. A block that misses
while it waits in the queue still starts its own fill, so misses of younger
blocks overlap.

A replayed block looks up the arrays again, so a line replaced in the
meantime is simply fetched again.

A block that starts in the lower half of the line following the previous block
is not looked up when the previous block starts in an upper half of the same
page and has already passed C1 or enters C1 from the hold register in the
same cycle. Such a block is taken into the hold register and written into the
queue, after the previous block, with the wait and the line error of the
previous block on its second line, which is the line this block needs. It is
written in the cycle after it is taken, or, when it was taken as the previous
block left the hold register, one cycle later, so that the previous block has
left C2. ``o_fetch_ready`` is low in that extra cycle. The block reads no
array, sends no translation request and does not pulse ``o_miss`` for that
line. The copied wait only delays the replay, and the replay checks the block
in full. In a sequential stream this removes one of the two first lookups of
every line.

Blocks served by the micro-op cache
-----------------------------------

The micro-op cache looks a block up in the same cycles as the cache, and it
decides its hit in C2 of a block taken directly from the FTQ. A block whose
``i_uc_served_past`` bit is set in C2 is dropped there. It starts no fill and
no walk, is not delivered, and leaves the wait queue if it was replayed from
there. A block that passed the hold register or the wait queue always finds
its decision in ``i_uc_served_past``.

The hit of a block taken directly from the FTQ is present only on
``i_uc_served`` in C2, too late for the wait queue and the MSHR requests.
It cancels the walk (``o_tlb_walk_ok`` stays low). Otherwise the block passes
C2 as if it were not served, and the hit is acted on in the next cycle, when
``i_uc_served_past`` holds it.

.. list-table::
   :header-rows: 1

   * - Where the block is after C2
     - Action in the next cycle
   * - Output register, complete or as the first part of a page straddler
     - ``o_blk_valid`` stays low and the register is emptied. C2 may write
       the register in the same cycle
   * - Tail of the wait queue, also as the second part of a straddler
     - The entry is removed and never replayed. A block written into the
       queue in that cycle takes its place. When the removed entry is the
       only one, a block in C2 of that cycle may leave directly
   * - MSHRs, for its missed lines
     - Nothing. The requests stand and the lines are installed as any other
       fill. A line in the retry list takes an MSHR in its turn, unless a
       flush drops it first
   * - Replacement state
     - Nothing. Its hits have updated the pseudo-LRU bits
   * - ``o_miss``
     - The pulse, which leaves a register one cycle after C2, is suppressed

A block that the hold register writes into the queue without a lookup can be
decided by the micro-op cache in the cycle of that write, and it is removed
from the tail in the same way.

Miss handling
-------------

A missed line is first looked up in the MSHRs. If an MSHR that is not marked
holds the same physical line for the same set, the block waits on it.
Otherwise a free MSHR is allocated. A marked MSHR never matches.

Lines that find every MSHR busy enter a retry list of ``ICACHE_RETRY_DEPTH`` entries.
The oldest listed line takes the next free MSHR, and while the list holds a
line, new misses may only merge and never allocate, so MSHRs are given out in
program order. A line is listed at most once, because a second entry would
fetch it again after the first fill and place it in a second way. A block
waiting on a retry slot learns its MSHR when the slot is served. The FTQ is
held off (``o_fetch_ready`` low) while fewer than three retry slots are free.
A line that finds the list full leaves its block waiting for the next
completion of any MSHR, after which it is replayed and looked up again.

A flush shortens the retry list from its young end until three slots are
free, but it keeps every line up to the youngest one that a block left in the
wait queue waits on. The lines dropped were listed for squashed blocks only,
and they would keep fetch refused until MSHRs took them. When no block is
left waiting on the list, as after every back-end redirect, fetch is open in
the next cycle. Listed lines that leave three slots free stay and are fetched
as before, because in sequential code the correct path often needs them
soon. The list is not shortened in a cycle in which the surviving block in C2
lists a line or waits on a listed one. A dropped line that a later block
misses on is looked up in the MSHRs and listed again like any other.

An MSHR is free again in the cycle in which RLAST arrives, and it can be
allocated in that same cycle. Its line, set, error and fence mark are kept
aside for the write in the next cycle. In both cycles a request for that line
merges as a completed line and takes its error, so a line being written is
never requested again. A line whose write waits in the fill register merges in
the same way until it is written (see Fill). Blocks waiting on the MSHR are
released in the RLAST cycle too, so that a wait recorded for a new line of the
same MSHR is not released by the old one.

Prefetch requests enter ``knp_icache_mshr`` on a fourth request port, after
the three demand ports, so demand allocates first in every cycle. A demand
miss waits for an MSHR while the retry list holds a line or a queued block
waits for any completion, and in that state the prefetch port may merge but
never allocate. The allocation input of the prefetch port enforces the rule,
because a prefetched line that missed asks again in every cycle, also while
demand waits. The assertion ``a_no_prefetch_alloc_while_demand_waits`` checks
it.

Prefetch
--------

The FTQ keeps a prefetch pointer that runs from the fetch pointer to the
write pointer. It is never older than the fetch pointer and returns to it on
every flush. ``knp_icache_pf`` takes the block at that pointer when it has
room for two lines and turns it into line addresses: the start line, and the
following line when the block starts in an upper half and that line lies in
the same page. Blocks with ``bad`` set yield nothing, and a block that the FTQ
offers to demand fetch in the same cycle yields nothing either, because its
own lookup follows as soon as the fetch handshake completes. The lines wait in
a list of four, oldest first.

The prefetcher keeps an anchor and a reach. The anchor is the last line of
the youngest block taken so far by the prefetcher or offered to demand fetch
(FTQ pointers decide which block is younger). The reach is the number of lines
after the anchor that are already in the list. A line of a new block that
lies between the anchor and the end of the reach is not listed again, so
sequential code yields one line per two blocks. When a younger block moves
the anchor to a line inside the reach, the rest of the reach is kept.
Otherwise it starts again at zero.

While the FTQ is full (``i_ftq_full``) and holds no block beyond the prefetch
pointer, the prefetcher lists the line that follows the reach, one line per
cycle, until the reach is ``AHEAD`` lines (8) or the next line lies in the
next 4 KiB page. This run-ahead is the only way to start a fill beyond the
youngest FTQ block. Demand fetch takes every block that the FTQ holds, so
demand misses cover the FTQ, and a back end that keeps many blocks before
commit leaves the FTQ with fewer lines ahead of delivery than there are
MSHRs. The run-ahead stops at the page end because the next page may not be
mapped, and the line is still checked by the ITLB without a walk.

A line leaves the list without a probe once demand fetch has passed it. A
line of a block is passed when the FTQ offers that block or a younger one to
demand fetch,
and a run-ahead line when it no longer lies between the anchor and
the end of the reach. Demand fetch looks these lines up itself, so they never
keep the list full, and the prefetcher goes on taking blocks and listing
run-ahead lines while demand misses wait. The check uses registered copies of
the demand block and the anchor, so a line leaves one cycle after it is
passed.

The oldest waiting line is sent into C1 in a cycle that demand leaves free
(no fill, no hold, no replay and no block offered by the FTQ), unless a missed line is
waiting for an MSHR. A run-ahead line is probed only while the FTQ is full.
Once the FTQ has room, the BPU writes the blocks that follow and demand fetch
looks them up, and after the last block of a stream the line would only cost
a burst. The probe sends a translation request for the line and reads the
tags of its set, but no data or predecode array. In C2 ``o_tlb_walk_ok``
stays low, so a prefetch never starts a walk.

.. list-table::
   :header-rows: 1

   * - Outcome in C2
     - Action
   * - ITLB retry or fault
     - Line dropped
   * - Tag hit
     - Line dropped
   * - Tag miss, line held by an unmarked MSHR, placed this cycle or being
       written
     - Merge, nothing requested, line done
   * - Tag miss, MSHR allocated
     - Line done, the burst is issued as for demand with beat 0 first
   * - Tag miss, no allocation (all busy, or a demand miss waits)
     - The line keeps its physical address and asks again in every cycle,
       and the probe behind it is sent again later

A missed line waits in its list entry and is the only prefetch request. It
asks the MSHRs in every cycle, so the probe needs no free MSHR and demand
misses never hold the probe slot. Because it also asks in the RLAST cycle and
the write cycle of every fill, a line that demand fetches meanwhile merges as
a completed line and is never fetched twice. It leaves the list when it
merges or is allocated, or when demand fetch passes it. A missed run-ahead
line stops asking and goes back to wait while the FTQ has room.

A prefetch allocation marks the MSHR as a prefetch. The mark is cleared when
a demand request merges, which counts one use, and otherwise travels with
the fill into a per-line bit in flops beside the valid bits. The first demand
hit on such a line counts one use and clears the bit. A line is therefore
counted at most once. A flush, FENCE.I, the APB I-cache flush or a clear of
``i_pf_en`` empties the line list, forgets the anchor and cancels a probe in
C2 and a missed line. MSHRs already allocated are kept.

AXI use
-------

.. list-table::
   :header-rows: 1

   * - Signal
     - Value
   * - ARID
     - MSHR index
   * - ARADDR
     - physical address of the 16-byte beat holding the first parcel the
       block needs in the line (the start parcel for the first line, beat 0
       for the following line)
   * - ARLEN
     - 3 (4 beats)
   * - ARSIZE
     - 4 (16 bytes)
   * - ARBURST
     - WRAP
   * - ARPROT
     - 3'b100 (instruction, secure, unprivileged)
   * - RREADY
     - high whenever ``i_rst_n`` is high

ARPROT is fixed because a line is shared by every privilege level that
fetches it.

Every MSHR issues exactly one burst. ARVALID is held with a stable payload
until ARREADY. The address register is loaded from the lowest-numbered MSHR
waiting to issue, or, when none is waiting, directly from an MSHR in the cycle
it is allocated, so ARVALID follows the allocation by one cycle. Beats are
collected per RID into the line buffer of that MSHR, at the position that
follows the wrapping order, and bursts of different IDs may interleave. RLAST
must arrive on the fourth beat of the ID.

Fill
----

When RLAST arrives in cycle t, the complete line is written in cycle t+1
(data, predecode, tag of the victim way, valid bit) and the fetch read of that
cycle is skipped. The MSHR has been free since cycle t, and its line buffer is
read in cycle t+1 before a beat of a new burst can arrive. The victim is
chosen at write time: the lowest invalid way, else the pseudo-LRU way. When
the victim was valid, ``o_evict_valid`` is asserted in the same cycle with its
set and way. Blocks waiting on the line are replayed from cycle t+2.

In a cycle in which the first block after a flush takes the arrays from the
hold register, the line due for writing is placed in the fill register of
``knp_icache_data`` instead (one line with its set, tag and prefetch mark).
The fill register is written in the next cycle, which is never such a cycle,
ahead of any line that completes then, which takes the register in turn. A
line is therefore written one, two or three cycles after its RLAST, or
dropped as described below, and ``o_evict_valid`` follows the write. While a
line is in the fill register,
a request for it from C2, the retry list or the prefetcher merges as a
completed line and does not reach the MSHRs, which have already let the line
go. The compare uses the tag (PA[47:12]) and the set, because bits 11:6 of the
physical line and of the set are equal in every request. Together with the two
cycles in which the MSHRs themselves merge it, a line is thus never requested
again from its RLAST cycle until it is in the arrays.

When the first block after a flush takes the arrays while the fill register
holds a line and another line completes, the held line is dropped and the new
one is kept. This needs two such blocks within one run of completions in
consecutive cycles, which takes two flushes a few cycles apart. Blocks that
merged with the dropped line replay, miss and fetch it again. FENCE.I and
``i_invalidate`` empty the fill register, and it is never written in reset.

A redirect never cancels an MSHR. Its line is installed, and the blocks that
waited on it have been dropped by the flush. Lines in the retry list that
only squashed blocks needed are dropped by the flush (see Miss handling).

A line with an error beat is not written. Every block waiting on it records
the error and is delivered with ``FAULT_ACCESS`` on the parcels of that
line.

FENCE.I
-------

``i_fence_i`` clears every valid bit in one cycle and marks every busy MSHR,
including one allocated in the same cycle. A marked MSHR keeps its ID busy
until RLAST but never writes its line, because the data may predate the stores
that FENCE.I orders. A fill due in the same cycle as the fence is dropped as
well, and so is a line in the fill register. The retry list is emptied.
FENCE.I must come together with a flush with ``all`` set, which removes every
waiting block.

``i_invalidate`` (the ``FLUSH.IC`` register command) clears the valid bits and
marks the MSHRs in the same way but comes without a flush, so the retry list
is kept and every waiting block stays. A block whose MSHR was marked looks up
again when that MSHR completes, misses and allocates another MSHR. Blocks past
the lookup are delivered.

Flush
-----

A flush drops the block accepted in C1, the block in C2, the block in the
output register and every waiting block for which ``flush_hits`` is true.
Those blocks are always the youngest entries of the wait queue. MSHRs and
fills are not affected. The retry list is shortened as described under Miss
handling.

Reset
-----

During reset no fetch is accepted, no block or translation request is
presented, ARVALID and RREADY are low, and no line is written. Reset clears
the valid bits, the replacement state, the MSHRs, the fill register, the wait
queue and the retry list. The AXI slave must be reset with the cache, because
bursts in flight are forgotten. A fetch is accepted in the first cycle after
reset.

Translation (knp_itlb)
----------------------

Every access is translated and checked by ``knp_itlb``, which is described
in the Instruction TLB and PMP document. The request is made in C1 and the
answer, with the physical address and the fault codes of the line and of the
next line, is used in C2. On a miss the block stays in the wait queue and
is replayed until the walk has installed its entry.

Verification
------------

The testbench (``dv/unit/icache``) connects the cache to ``knp_itlb`` and to
its own AXI slave and memory model. It also stands in for the FTQ: blocks
are planned up to 32 ahead of delivery, fetch takes them in order, the
prefetch port offers the planned blocks from the fetch position on with
their FTQ pointers, as the FTQ prefetch pointer does, and ``i_ftq_full`` is
high while 32 blocks are planned or waiting for delivery. The expected block
is computed from the memory model, the error ranges and ``predecode()``,
never from the cache. ``icache_edge`` has a testbench of its own
(``tb_icache_edge``) with a page-table walker model, and computes its
expected blocks from 64-bit addresses, the canonical rule of the privileged
ISA and the 48 physical address bits. Every test runs with assertions on and
from a random initial state.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``icache``
     - 150,000 cycles of sequential and jumping blocks from every start
       parcel, page-end blocks, ``bad`` blocks, Sv39 windows, random ARREADY
       and aligner backpressure, latency 22 to 38 cycles with random gaps and
       interleaved IDs, a slow phase of 80 to 140 cycles, revisits of recent
       targets, translation retries, error lines, flushes of all three
       kinds, FENCE.I with
       code changes in lines in flight (also in the cycle of a beat and of
       RLAST), 4 resets with bursts in flight, ``i_pf_en`` high for three
       12,000-cycle phases out of four
     - every delivered block (parcels, predecode, faults) in FTQ order, AR
       attributes and stability, one burst per ID, RREADY, eviction only one to
       three cycles after the RLAST of a line of its set, nothing during
       reset, fetch accepted in the first
       cycle after reset, no burst for a line that neither a fetched nor a
       walked block needs and that does not lie in the same page within 8
       lines after the last line of such a block, ``o_pf_issued`` pulses at
       least as many as the bursts for lines no fetched block needed and at
       most all bursts,
       prefetch bursts, run-ahead bursts and uses seen, cycle watchdog
   * - ``icache_stream``
     - 320 sequential 32-byte blocks over 160 cold lines, slave latency 30
       cycles from AR to the first beat, then the same blocks again, with
       prefetch on (``+pf_off`` turns it off)
     - every block, 32 beats in flight at the peak, the hit pass at one
       block per cycle, and with ``+pf_off`` no block walked and no prefetch
       burst. Prints ``FIGURE icache_stream_r_beats_per_cycle``
   * - ``icache_edge``
     - A 32-bit instruction in the last parcel of a page whose next page
       lies beyond 48 bits (Bare in M-mode and S-mode, Sv48 in M-mode), at
       2\ :sup:`47` (Bare, Sv48 with the upper-half page mapped and
       unmapped), past the Sv39 lower half, and at the legal wrap to 0 (Sv48,
       Sv39), each as the first and as the last instruction of a block,
       fetched twice, with random ARREADY and aligner backpressure
     - every delivered block (parcels, predecode, faults), no burst for a
       line and no walk for a page that no parcel needs
   * - ``icache_redirect``
     - A warm block, then cold blocks on one line each (8 to 20, enough to
       fill the MSHRs and the retry list until fetch is refused), three
       beats of every burst, and the last beats of 1 to 8 bursts in
       consecutive cycles from 2 cycles before to 2 cycles after a flush
       that squashes every cold block. The warm block is offered in the
       cycle after the flush, and in 18 runs a second flush squashes it
       and it is offered again two cycles later
     - the warm block taken in the cycle it is offered and shown to the
       aligner at most three cycles later, at most ``ICACHE_RETRY_DEPTH`` - 3
       bursts for lines of squashed blocks after the cycle of the flush,
       every completed line installed once (read again without a burst,
       except after a second flush), and every block's contents

Measured results (seed 1, ``make test-icache``, ``make test-icache_stream``
and ``make test-icache_redirect``):

.. list-table::
   :header-rows: 1

   * - Measurement
     - Result
   * - R beats per cycle, streaming misses, prefetch on
     - 0.915 (644 beats in 704 cycles), limit 1.0
   * - R beats per cycle, streaming misses at the top level
       (``make test-top_stream_miss``)
     - 0.914 (10,971 beats in 12,000 cycles, 7.77 bursts in flight on
       average, all 8 IDs busy in 77% of cycles, no cycle with an ID free
       and ARVALID low), limit 1.0
   * - Prefetch in ``icache``
     - 35,914 blocks walked, 2,032 prefetch bursts (670 of them for lines
       that no fetched block had needed yet, 181 for lines that no fetched or
       walked block had needed, from the run-ahead), 1,215 uses
   * - Prefetch in ``icache_stream``
     - 597 blocks walked, no prefetch burst
   * - Beats in flight, streaming misses
     - peak 32, mean 29.0
   * - Blocks per cycle, streaming hits
     - 1.0 (320 blocks in 320 cycles)
   * - First block after a flush, ``icache_redirect``
     - 110 redirects, every block taken in the cycle it was offered, shown
       2 cycles after being taken without a fill write in that cycle and 3
       cycles with one (limit 3)

Streaming misses reach the limit of the ID count, not one beat per cycle.
An ID carries one burst at a time. The testbench slave returns the first
beat 31 cycles after the AR handshake, RLAST comes 3 cycles later, and the
next AR on that ID follows RLAST by one cycle, so a burst holds its ID for
35 cycles. Eight IDs then carry at most 32 beats in 35 cycles (0.914 beats
per cycle), and the stream runs at that rate with one ID allocated in every
RLAST cycle. One beat per cycle would need an ID to be held for no more than
32 cycles. C1 is no longer the limit, because every line costs it one fill
cycle, two replays and one first lookup, which is 4 cycles per 4 beats.
Prefetch does not change the figure, because it competes for the same
8 IDs, and in this stream demand misses keep them all busy. The prefetcher
walks the blocks ahead of fetch but issues no burst, because demand misses
hold every MSHR until demand fetch has passed the listed lines, and a missed
run-ahead line stops asking once the FTQ has room after the last block.

``top_stream_miss`` measures the same stream at the top level, where the
blocks come from the BPU and the FTQ and leave through the aligner and the
decoder. Its program is 256 KiB of straight-line 32-bit ALU instructions,
run twice, so every line misses. ``UC_EN`` is clear, ``PF_EN`` is set, the
back end is always ready, and the L2 model sends the bursts whole in AR
order, each with its first beat 31 cycles after the AR handshake and one beat
per cycle, with ARREADY always high. The figure is the number of R beats per cycle over 12,000 cycles,
counted from 2,000 cycles after the first AR. Every 32-byte block of this code
holds eight instructions, which the 6-wide decoder takes in two cycles, so
delivery allows one line per 4 cycles, and C1 must spend those 4 cycles on
the fill, the first lookup and the two replays of the line, as above. The
lower-half block therefore has to follow its predecessor without a lookup
also when it arrives while the predecessor leaves the hold register.

At the top level, prefetch is measured on the straight-line code of
``stream.S``, which is larger than the cache and runs three times. The second
pass runs with ``PF_EN`` clear and the third with it set, so both find the
cache full of lines from the pass before. The specification's limit is that
the pass with prefetch must not be slower.

.. list-table::
   :header-rows: 1

   * - Measurement (seed 1)
     - Prefetch off
     - Prefetch on
   * - Micro-ops per cycle, back end committing 40 to 80 cycles after
       delivery (``make test-top_stream_pf``)
     - 2.806
     - 3.131
   * - Demand misses, same run
     - 2,286
     - 2,014
   * - Prefetch bursts and uses, same run
     - 0 and 0
     - 1,192 and 1,191
   * - Micro-ops per cycle, default back end, committing 1 to 8 cycles after
       delivery (``make test-top_stream_pf_fast``)
     - 4.258
     - 4.298
   * - Demand misses, same run
     - 1,885
     - 1,873
   * - Prefetch bursts and uses, same run
     - 0 and 0
     - 7 and 6

Both passes meet the limit at seed 1. On the default back end the
FTQ holds 32 blocks, which span 16 lines of this code, against 8 MSHRs, so
demand misses keep every MSHR busy while further demand misses wait, and a
prefetched line gets an MSHR only in the few cycles in which no demand miss
waits. The prefetcher nevertheless keeps taking blocks and listing run-ahead
lines through the pass, because demand fetch passes the listed lines, and the
line that waits for an MSHR is usually the next one that demand needs past
the FTQ. Before the list dropped passed lines and a missed line kept asking,
the list stayed full from about 300 cycles after ``PF_EN`` was set, and the
pass issued its 5 bursts at its end, for the lines that follow the hot loop
after the stream, and none of them was used.

A use may belong to a prefetch issued just before the pass began, so uses can
exceed bursts.

The formal proof (``dv/formal/mshr``, ``make formal-mshr``) runs
``knp_icache_mshr`` with 8 MSHRs, 2 request ports, a 2-bit line address, 1 set
bit and 16-bit beats against free inputs and an AXI slave that answers only
open bursts and ends each with RLAST on the fourth beat. A shadow of every
MSHR is kept from the ports alone. The properties are immediate assertions: no
line and set are held by two unmarked MSHRs, a merge names the MSHR that holds
the line or the line completed in this or the previous cycle with its error,
an allocation takes a free MSHR and only when no unmarked MSHR holds the line
and the line is not being written, every MSHR issues exactly one burst for its
own line and first beat, and every burst frees exactly one MSHR, the one it
was issued for, in the RLAST cycle, with the line written in the next cycle
only when it is unmarked, error-free and not hit by a fence in that cycle.
The prefetch flag of each request is a free input of the proof.
``abc pdr`` proves them unbounded (about 30 seconds), and a cover task reaches
all MSHRs busy, a written line, a marked completion, an error completion,
merges with a completing line in both cycles and reuse of an MSHR in its RLAST
cycle. The same rules are concurrent assertions in the RTL and run in
simulation. The proof leaves out the line data, the wait queue, the retry list
and the arrays, which the simulation tests cover.

Limitations
-----------

Streaming misses reach 0.915 beats per cycle in ``icache_stream`` and 0.914
in ``top_stream_miss`` rather than one, because 8 IDs with one burst each
cannot cover the 35 cycles for which a burst holds its ID against the
testbench slave. ``top_stream_miss`` checks the limit of 1.0 and is listed as
a known failure.

Prefetch adds little in a miss stream. Demand fetch takes every block that
the FTQ holds into the wait queue, so demand misses already cover the FTQ,
and only the run-ahead reaches lines beyond it. Behind the default back end
of the top-level testbench, which commits a block 1 to 8 cycles after
delivery, demand misses keep the 8 MSHRs busy and the prefetcher issues 9
bursts in the pass at seed 1, so the gain is 0% at seed 1 and 1.0% to 2.5% at
seeds 2 to 5. On the revision before
the registered override squash the same pass was 1.9% slower with prefetch at
seed 1 (4.196 against 4.275) and 0.1% to 0.5% faster at seeds 2 to 5, and the
cause of that loss was not found. Every later random latency and
backpressure decision of the testbench changes with the first burst, so a
small change can move the result either way.

Behind a back end that commits 40 to 80 cycles after delivery, about half of
the FTQ holds blocks that are delivered and not yet committed, and the
run-ahead gains 11.6% at seed 1 (6% to 9% on the revision
before the probe stopped waiting for a free MSHR). The gain is capped by C1,
which demand keeps busy in most cycles with a fill, the first lookups and the
replays of every line, so prefetch probes wait behind it. A temporary
monitor, not kept in the testbench, showed this in ``top_stream_pf``.

``IC_MISS`` counts a demand lookup that merges into a prefetch MSHR still in
flight, so a late prefetch saves time without saving a miss. In
``top_stream_pf`` the pass with prefetch counts 2,014 misses against 2,286
without at seed 1, but the tests
compare micro-ops per cycle only.

In a hot loop with the FTQ full, every new anchor at the loop head starts
the run-ahead again, and its probes hit in the tags and are dropped. They use
only cycles that demand leaves free, but they cost tag and ITLB reads. A line
past the loop that is no longer cached is fetched, and it is used only when
the code after the loop runs.
