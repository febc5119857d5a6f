Register map
============

``knp_regs`` holds the control registers and event counters of the front end
on a 32-bit APB port with no wait states. Addresses are byte offsets and every
register is 32 bits wide and 32-bit aligned. An access to an unmapped or
unaligned address, and a write to a read-only register, completes with
``PSLVERR`` and has no effect. Reads of an unmapped or unaligned address
return 0. The C header ``sw/knp_regs.h`` carries the same offsets and fields.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x4B4E5001
     - Block identifier and version
   * - 0x004
     - ``CTRL``
     - RW
     - 0x0000007F
     - Enables, below
   * - 0x008
     - ``FLUSH``
     - RW1S
     - 0
     - Flush commands, below. Reads return the flushes still in progress.
       Bits 31:3 read 0
   * - 0x00C
     - ``THETA``
     - RW
     - 0x0000000C
     - Bits 7:0: perceptron training threshold (unsigned). Bits 31:8 read 0
   * - 0x010
     - ``EVCTL``
     - RW
     - 0
     - Bit 0 (write 1, reads 0): clear every counter. Bit 1: freeze the
       counters. Bits 31:2 read 0
   * - 0x100 to 0x194
     - Event counters
     - RO
     - 0
     - Nineteen 64-bit counters, below

.. list-table:: ``CTRL``
   :header-rows: 1

   * - Bit
     - Name
     - Description
   * - 0
     - ``L0_EN``
     - L0 BTB predicts
   * - 1
     - ``L1_EN``
     - L1 BTB predicts
   * - 2
     - ``PERC_EN``
     - Perceptron overrides the bimodal direction
   * - 3
     - ``IND_EN``
     - Indirect predictor supplies targets
   * - 4
     - ``RAS_EN``
     - Return-address stack supplies return targets
   * - 5
     - ``UC_EN``
     - Micro-op cache lookups and line builds. Blocks looked up before a clear
       may still be delivered from the micro-op cache
   * - 6
     - ``PF_EN``
     - Fetch-directed prefetch

Bits 31:7 read 0. A disabled predictor still trains, so enabling it later
predicts from the committed history. Each prediction stage reads ``CTRL``
from the cycle after the access phase of the write, so a block in flight can
see the old value in one stage and the new value in a later one.

.. list-table:: ``FLUSH``
   :header-rows: 1

   * - Bit
     - Name
     - Description
   * - 0
     - ``UC``
     - Invalidate every micro-op cache line in one cycle and cancel line
       builds
   * - 1
     - ``IC``
     - Invalidate every I-cache line in one cycle. Fills in flight are
       discarded, as after FENCE.I
   * - 2
     - ``PRED``
     - Clear the BTBs, perceptron and indirect tables by a sweep of 1,024
       cycles. The bit reads 1 until the sweep ends, including the sweep
       that follows reset

Writing 0 to a ``FLUSH`` bit has no effect. Bits 0 and 1 always read 0,
because those flushes are complete in the cycle after the write. A read of
``FLUSH`` that follows a write of bit 2 returns bit 2 set.

Each counter occupies two words, the low word at the lower address. A read
of the low word also copies the high word of the same counter, as it stands
at that read, into a shadow register, and a read of the high word of any
counter returns the shadow. All counters share the one shadow, so software
reads the low word of a counter and then its high word, with no low-word
read of another counter in between. A high-word read returns 0 when no low
word has been read since reset. A clear leaves the shadow unchanged.
Counters wrap at 2^64.

Events are sampled in every cycle out of reset, and an event sampled in
cycle *t* is included in a counter read in cycle *t* + 2 or later. A
redirect and a micro-op handshake are sampled in their own cycle. The cycle
of a write is its access phase. A write of ``EVCTL`` with bit 0 set in cycle
*w* removes from every counter the events sampled up to and including cycle
*w*. The counters are frozen from the cycle after a write that sets bit 1
up to and including the cycle of the write that clears it, and events
sampled in those cycles are never counted. A clear also works while the
counters are frozen. ``CYCLES`` counts one event per cycle, so a read in
cycle *t* out of reset, counting from 0 in the first cycle, returns *t* - 1,
and 0 in cycle 0.

.. list-table:: Event counters
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - 0x100
     - ``CYCLES``
     - Cycles out of reset
   * - 0x108
     - ``UOPS_UC``
     - Micro-ops taken by the back end with ``src_uc`` set
   * - 0x110
     - ``UOPS_DEC``
     - Micro-ops taken by the back end with ``src_uc`` clear
   * - 0x118
     - ``MISP_COND``
     - Mispredict redirects with ``cfi`` ``CFI_BRANCH``
   * - 0x120
     - ``MISP_IND``
     - Mispredict redirects with ``cfi`` ``CFI_JUMP_IND`` or
       ``CFI_CALL_IND``
   * - 0x128
     - ``MISP_RET``
     - Mispredict redirects with ``cfi`` ``CFI_RET``
   * - 0x130
     - ``MISP_OTHER``
     - Mispredict redirects with any other ``cfi``
   * - 0x138
     - ``IC_MISS``
     - I-cache demand misses
   * - 0x140
     - ``UC_MISS``
     - Micro-op cache lookups that missed
   * - 0x148
     - ``ITLB_MISS``
     - ITLB misses
   * - 0x150
     - ``PF_ISSUED``
     - AXI read requests (AR handshakes) of lines that the prefetcher allocated
   * - 0x158
     - ``PF_USED``
     - Prefetched lines first used by a demand fetch, either by a hit on the
       line or by a miss that waits on its MSHR. Each prefetched line counts
       at most once
   * - 0x160
     - ``MISP_COND_L0``
     - ``MISP_COND`` events of a branch whose direction source is ``L0``
   * - 0x168
     - ``MISP_COND_BIM``
     - ``MISP_COND`` events of a branch whose direction source is ``BIM``
   * - 0x170
     - ``MISP_COND_PERC``
     - ``MISP_COND`` events of a branch whose direction source is ``PERC``
   * - 0x178
     - ``MISP_COND_NONE``
     - ``MISP_COND`` events of a branch that the block's prediction does not
       list, or whose direction source is ``NONE``
   * - 0x180
     - ``DROP_BTB``
     - Commit records whose L1 BTB change was dropped because the BTB
       training queue was full
   * - 0x188
     - ``DROP_PERC``
     - Commit records whose perceptron update was dropped because the
       perceptron training queue was full
   * - 0x190
     - ``DROP_IND``
     - Commit records whose indirect table training was dropped because the
       FTQ's indirect training register was still waiting

Direction source
----------------

The FTQ keeps, for each conditional branch in the branch list of a block's
prediction, the predictor that set its direction. A mispredict redirect with
``cfi`` ``CFI_BRANCH`` counts in ``MISP_COND`` and in exactly one of the four
counters above, chosen by the source of the listed branch at the redirect's
``ofs`` in the named entry. The four counters therefore add up to
``MISP_COND``. A branch that no predictor listed was predicted not taken by
default and counts in ``MISP_COND_NONE``.

The source of each listed branch is set as the block moves through the
prediction stages:

.. list-table::
   :header-rows: 1

   * - Event
     - Source of each branch in the list
   * - Block written at S1
     - ``L0`` for every branch from an L0 hit
   * - L1 check at S2
     - The list is replaced by the branches of the L1 slots. ``BIM`` (the
       bimodal hint), except that while ``PERC_EN`` is set a branch that the
       L0 listed at the same offset keeps the L0 direction and ``L0``
   * - Perceptron sums at S3
     - ``PERC`` for every branch of the final list, whether the perceptron
       overrides, agrees or leaves the hint in place within its margin, when
       the block was checked at S2, the
       perceptron looked it up and ``PERC_EN`` is set at S3
   * - Predecode override
     - Unchanged for the branches kept
   * - Back-end redirect
     - Unchanged for the branches before ``ofs``. A conditional branch that
       the redirect adds with its outcome is ``NONE``

With the perceptron enabled nearly every listed branch ends as ``PERC``.
``L0`` remains only when the perceptron has no sums for the block, or when
``PERC_EN`` is cleared between the S2 and S3 cycles of the block. With
``PERC_EN`` clear the L1-checked branches are ``BIM``.
