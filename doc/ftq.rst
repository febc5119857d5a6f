Fetch target queue
==================

``knp_ftq`` holds the fetch blocks that ``knp_bpu`` has predicted and the
back end has not yet committed. It hands blocks to fetch in order, gives the
aligner each block's current prediction, turns overrides and back-end
redirects into flushes and BPU restarts, and sends one training request per
committed block to the BTB.

Storage
-------

The queue has 32 entries in flops, and all 32 can be live. Pointers carry two
bits above the index, so ``ptr_younger`` of ``knp_pkg`` compares ages exactly
up to a distance of 63, which covers a pointer one past a full queue.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Written by
   * - Start PC
     - 48
     - S1
   * - ``bad`` (start not representable)
     - 1
     - S1
   * - Prediction (``knp_pred_t``)
     - 71
     - S1, S2, predecode override, back-end redirect
   * - Global and path history checkpoint
     - 128 + 16
     - S1
   * - L1 metadata (``knp_btb_meta_t``)
     - 26
     - S2 (zero until then)
   * - State: written, final, fetch started
     - 3
     - S1, S3, fetch, commit

The checkpoint is the history before the block. The state bits mirror the
pointers and are checked against them by assertions. A RAS checkpoint field
will join the entry with the return address stack.

Pointers
--------

Pointers are ``knp_ftq_ptr_t`` (index and two wrap bits) and reset to 0.

.. list-table::
   :header-rows: 1

   * - Pointer
     - Meaning
   * - write
     - Next entry the BPU writes in S1
   * - fetch
     - Next entry offered to fetch
   * - final (``o_final_ptr``)
     - Every entry older than it is final
   * - commit
     - Oldest live entry

Age order is commit, final and fetch (in either order), then write. A
prefetch pointer between fetch and write will be added with the
fetch-directed prefetcher.

Normal operation
----------------

The BPU writes block B at the write pointer at the end of S1 (``i_wr_valid``)
and the pointer advances. ``o_room`` tells the BPU whether a block leaving S0
in this cycle will find a free entry at its S1. It counts the block in S1 as
written even when S2 squashes it, to keep the L1 compare out of the S0
enable, and it uses the write pointer after a restart of this cycle, so a
redirect never waits for room that the redirect itself frees.

Fetch takes the block at the fetch pointer with valid/ready
(``o_fetch_valid``, ``o_fetch``, ``i_fetch_ready``). When the fetch pointer
equals the write pointer, the block being written in S1 is offered in the
same cycle, so a redirected block reaches the I-cache in the cycle after the
redirect even with older entries live. No block is offered in a cycle with
a flush.

In S2 the BPU rewrites the entry with the L1 prediction and metadata. The
block becomes final when it leaves S3 (``i_s3_valid``), and the final
pointer moves past it. The aligner reads any entry's prediction through
``i_pred_rd_ptr`` and ``o_pred_rd``, which is combinational from the array
and includes every S2 rewrite of earlier cycles.

Overrides and redirects
-----------------------

.. list-table::
   :header-rows: 1

   * - Event
     - Entry named
     - Flush
     - Write and fetch pointers
     - Final pointer
   * - S2 override (``i_s2_override``)
     - B in S2
     - ``all`` 0, ``inclusive`` 0, ``ptr`` B
     - unchanged (S1 is not written)
     - unchanged
   * - Predecode override (``i_pd_redirect``)
     - P, already fetched
     - ``all`` 0, ``inclusive`` 0, ``ptr`` P
     - P + 1
     - P + 1
   * - Back-end redirect (``i_redirect``)
     - E, live
     - ``all`` 1, ``ptr`` E
     - E + 1
     - E + 1

The flush is driven in the cycle of the event. A back-end redirect wins over
a predecode override in the same cycle, and both win over an S2 override.
The full pointer of a redirect is rebuilt from its 5-bit index relative to the
commit pointer.

A predecode override stores the aligner's corrected prediction in entry P.
A back-end redirect cuts entry E at the named instruction, whose last parcel
is ``ofs``:

* ``keep`` = 1 (mispredict, FENCE.I, SFENCE.VMA): ``end_ofs`` = ``ofs``,
  ``taken``, ``cfi`` and the low 48 target bits come from the redirect. The
  branch list keeps the entries before ``ofs``, and a conditional branch
  adds its own bit. When two earlier branches already fill the list, the
  instruction's own bit is not recorded.
* ``keep`` = 0 (exception, interrupt): ``end_ofs`` = ``ofs`` with ``taken``
  0 and ``cfi`` none, and only the branches before ``ofs`` stay. The named
  instruction is not part of the block. Whether the block is empty is known
  from the commit record.

Both restart the BPU in the same cycle (``o_restart_*``): the BPU restores the
histories from the entry's checkpoint, applies the new prediction and starts
at the redirect target or at the next start the corrected prediction gives.

Commit and training
-------------------

The back end commits one block per cycle, in order, at the commit pointer
(``i_commit_valid``, ``o_commit_ready``). The entry is freed and, unless the
record is ``empty``, a training request goes to the BTB in the same cycle.
``o_commit_ready`` follows ``i_btb_train_ready``, so a commit waits while the
BTB cannot take a request.

.. list-table::
   :header-rows: 1

   * - Training field
     - Source
   * - ``start``, ``meta``, ``pred``
     - The entry, as it stands at commit
   * - ``taken``, ``taken_ofs``, ``cfi``, ``last_ofs``
     - The commit record
   * - ``target``
     - Commit target bits 47:0
   * - ``target_ok``
     - Commit target bits 63:47 all equal in a paged mode below M, bits
       63:48 zero in Bare or M-mode

Reset
-----

Reset clears every pointer and state bit. ``o_fetch_valid``,
``o_commit_ready`` and ``o_btb_train_valid`` are low while ``i_rst_n`` is
low. Entry payloads are not reset and are read only once written.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``i_csr``
     - in
     - Privilege and ``satp`` mode, for ``target_ok``
   * - ``i_redirect_valid``, ``i_redirect``
     - in
     - Back-end redirect, at most one per cycle
   * - ``i_commit_valid``, ``o_commit_ready``, ``i_commit``
     - in, out, in
     - Commit record of the oldest entry
   * - ``o_fetch_valid``, ``o_fetch``, ``i_fetch_ready``
     - out, out, in
     - Fetch request (pointer, start, ``bad``)
   * - ``i_pred_rd_ptr``, ``o_pred_rd``
     - in, out
     - Prediction read port of the aligner
   * - ``i_pd_redirect_valid``, ``i_pd_redirect``
     - in
     - Predecode override
   * - ``o_final_ptr``
     - out
     - Final pointer
   * - ``o_final_ptr_nxt``
     - out
     - Final pointer as it will be in the next cycle. The micro-op queue
       compares against it, so a block can load into the queue's output
       register in the cycle in which its S3 makes it final
   * - ``o_flush``
     - out
     - Flush of the fetch pipeline
   * - ``o_btb_train_valid``, ``o_btb_train``, ``i_btb_train_ready``
     - out, out, in
     - Training request
   * - ``i_wr_*``, ``o_wr_ptr``, ``o_room``
     - in, out, out
     - Block write from S1 of the BPU
   * - ``i_s2_*``, ``i_s3_valid``, ``i_s3_ptr``
     - in
     - Entry update and override from S2, final block from S3
   * - ``o_restart_*``
     - out
     - BPU restart after a redirect or predecode override

Assertions
----------

The module asserts the pointer order and the occupancy limit, that the BPU
writes only with room, that a redirect names a live written entry, that a
predecode override names a fetched entry, that a commit names the entry at
the commit pointer and that entry is final, that no entry is written twice in
one cycle, that S2 names the youngest entry and S3 the oldest non-final one,
that branch lists are packed from slot 0, that fetch offers only written
entries and keeps its request stable until accepted or flushed, and that no
block is offered during a flush.

Verification
------------

``ftq_random`` and ``ftq_directed`` (``dv/unit/ftq``) run ``knp_bpu``,
``knp_ftq`` and ``knp_btb`` against a synthetic program. A behavioural
fetch pipeline and aligner apply the predecode checks, and a back-end model
executes the program, sends mispredict, exception and fence redirects and
commit records, and checks that every delivered block lies on the executed
path. A prediction model written from this manual checks every block
written in S1 (pointer, start, history checkpoint), every S2 override
decision, every flush, every fetch request, and every training request
against its own copy of the entries, and checks each committed block's
checkpoint against the history of the committed stream. The random test
covers both ``keep`` values, unrepresentable targets, overrides, commit
backpressure, a full queue, a predecode override in the cycle of a back-end
redirect and reset in mid-traffic, and fails if any of them did not occur.
The directed test also checks the representability rules of Bare, Sv39 and
Sv48 for redirect targets and for sequential starts, and ``o_pc_hi`` at every
bad block.

.. list-table::
   :header-rows: 1

   * - Measurement (``ftq_directed``)
     - Limit
   * - Blocks per cycle on a warm L0 chain of taken jumps
     - 1.0
   * - Blocks per cycle with a call block and its return continuation in
       one window
     - 1.0
   * - Fall-through after a trained straddler in branch-free code
     - start + 34
   * - Bytes in a block cut at the page end
     - 10 for a start 10 bytes before it
   * - Cycles from a redirect with older entries live to the target's fetch
       request
     - 1
   * - Cycles from a redirect to the successor's fetch request after an S2
       override of the target
     - 3
   * - First fetch request after reset
     - 1 cycle
