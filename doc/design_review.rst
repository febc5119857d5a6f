Design review
=============

The plan was reviewed against the requirements before design work started,
by working concrete cases through it. A second set of cases came from a later
reading of the plan and the requirements. Each finding below was fixed in the
plan, and the table names the test or run that covers it. Where no test
covers a case yet, the row says so.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-1
     - A block ends at its window end with a 32-bit instruction in its last
       parcel. The next block started at the next window and decoded the
       upper half of that instruction as an instruction
     - Data corruption
     - Blocks carry their fall-through length. The BTBs record a straddler,
       even for a block without branches, and the aligner corrects a wrong
       fall-through with an override
     - ``btb`` (straddle learning), ``ftq_directed`` (fall-through of
       start + 34 after training), ``align``, ``uc`` (straddling lines),
       ``top_straddle`` (straddlers at block ends and page ends) and
       ``top_uc_straddle`` (the same program from the micro-op cache)
   * - DR-2
     - A block's first instruction traps after the previous block had been
       freed and its entry reused, so a redirect naming the previous block hit
       a live younger entry
     - Data corruption or hang
     - The redirect names the trapping instruction itself with a keep bit.
       Commit records follow every redirect that names the block, and an
       emptied block gets a record that trains nothing
     - ``top_traps`` (ECALL and an illegal instruction at a function entry reached by JAL with a slow back end that fills the FTQ), ``top_interrupts``, ``ftq_random``
   * - DR-3
     - Re-reading the perceptron at commit on single-port arrays halved the
       prediction rate in a hot loop
     - Target missed
     - Training decides from values stored at prediction and touches a RAM
       only when something changes
     - ``btb`` counts RAM cycles per training request and fails on one
       without a change. ``top_uc_perf`` measures the loop rate (7.714
       micro-ops per cycle at each offset). No test counts the perceptron
       requests dropped at its queue input or the predictor RAM cycles in
       the loop kernels
   * - DR-4
     - Perceptron indexes depended on when BTB training landed, so weights
       were not a function of the committed stream
     - Verification blocked
     - History is updated at S1 from the complete L0 prediction. Indexes are
       stored in the FTQ and used for training
     - ``knp_tb_perc_model`` in every top-level test checks each lookup's
       indexes against its own hash, each sum against its own weights and
       each written row, from the monitor ports of ``knp_perc``
   * - DR-5
     - An L0 tagged by window lost entries when two taken blocks or a call
       and its continuation shared a window
     - Target missed
     - L0 is tagged by the block start PC and holds a complete prediction
     - ``ftq_directed`` (two taken blocks and a call continuation in one window, 1.0 blocks per cycle) and ``top_perf`` (loop with a call)
   * - DR-6
     - Window-bounded blocks gave 5.33 micro-ops per cycle on a loop at offset
       16
     - Target missed
     - Blocks are 32 bytes from any parcel. The micro-op cache reads two
       windows and the I-cache two halves per access
     - ``top_uc_perf`` (loops at byte offsets 0, 4, 16 and 28, 7.714
       micro-ops per cycle at each), ``uc`` (two-window hits) and ``icache``
       (the two-half read)
   * - DR-7
     - Copy-40 branch: long folded segments hid the source branch
     - Target missed
     - Short disjoint history segments, path history only in the newest
       ones, rows indexed by the start window and columns by the branch
       position, and a step of 1 + |w| / 2 in tables 3 to 15
     - ``top_copy40`` (random intervening branches, 0.996 to 1.000 over
       seeds 1 to 5), ``top_copy40_window`` and ``top_copy40_window_jal``
       (0.998 to 1.000), ``top_copy40_jal`` (0.984 to 0.998 over seeds 1
       to 8, below 0.99 at seeds 2, 6 and 8) and ``top_copy40_fixed``
       (1.000)
   * - DR-8
     - Prefetch kept two MSHRs for demand, so only six fills streamed
     - Minor
     - Prefetch may use all 8 MSHRs and allocates none while a demand miss
       waits
     - ``icache`` (prefetch on and off, with the allocation rule as the
       assertion ``a_no_prefetch_alloc_while_demand_waits``),
       ``icache_stream`` (R beats per cycle with prefetch on, short of the
       target), ``top_stream_pf`` and ``top_stream_pf_fast`` (micro-ops per
       cycle and demand misses with and without prefetch, behind a back end
       that commits late and one that commits early)
   * - DR-9
     - A refetch after FENCE.I merged into the marked MSHR, which never
       writes, and waited forever
     - Hang
     - A marked MSHR never matches a merge
     - ``top_fencei`` (the patched line's old fill is in flight at FENCE.I), ``formal-mshr`` (a marked MSHR never takes a merge) and ``icache``
   * - DR-10
     - Two SFENCE.VMA of different scope within one sweep left stale lines
     - Data corruption
     - The second fence restarts the sweep at set 0 with scope "every line"
       unless both name the same ASID
     - ``uc`` (several fences within one sweep, sweep restarts),
       ``top_uc_sfence`` (24 second fences of another scope within 62
       cycles, Bare mode only) and ``top_vm_switch`` (an SFENCE.VMA for ASID
       1 under Sv39, after which at least 64 blocks of ASID 2 must hit lines
       written before it)
   * - DR-11
     - An Sv48 512 GiB leaf split into two 1 GiB entries kept a stale half
       after an address-specific SFENCE.VMA
     - Data corruption
     - Split entries carry a bit and an address-specific fence drops every
       split entry of the ASID
     - ``top_sv48`` (a 512 GiB leaf fenced by address), which also kills
       mutant M38
   * - DR-12
     - A satp switch from Bare to Sv39 without SFENCE.VMA left untranslated
       lines hitting
     - Data corruption
     - ITLB entries and micro-op cache lines record the translation mode
     - ``top_vm_switch`` (Bare, Sv39 and Sv48 at one VA without a fence,
       with the micro-op cache on, whose model checks the mode of every
       line) and ``uc`` (mode changes at one tag)
   * - DR-13
     - After a mispredict the named entry stays live, so the FTQ was never
       empty and the fetch bypass never applied
     - Target missed
     - Fetch bypasses the FTQ whenever the fetch pointer equals the write
       pointer
     - ``ftq_directed`` (fetch request one cycle after a redirect with 29
       older entries live), ``top_perf_nouc`` (6 cycles on an I-cache hit)
       and ``top_uc_redirect`` (4 cycles on micro-op cache hits)
   * - SR-1
     - A micro-op cache hit follows a BTB prediction, made under another
       address space, that a non-branch instruction is taken. The hit bypasses
       the aligner's check and the wrong path commits
     - Data corruption
     - Micro-op cache lines will keep instruction ends and CFI classes, and a
       hit overrides a taken end that is not a CFI. The testbench's back end
       redirects only from control-flow micro-ops and fails a non-CFI micro-op
       whose next PC is wrong
     - ``uc`` (taken ends on non-CFIs, each of which must be overridden).
       In every top-level test the back-end model fails any offered
       micro-op, on the correct or a wrong path, that is predicted taken and
       is not a branch or jump. ``top_vm_switch`` runs different code of two
       ASIDs in one page from the micro-op cache. No top-level program
       makes the BTB predict a taken non-CFI that then hits in the micro-op
       cache, because a line write frees every line with the same window
       bits and entry parcel whatever its ASID, so the case needs a cancelled
       build
   * - SR-2
     - A block that ends between the two instructions of a fused pair
       delivered the fused micro-op and then the second instruction again
     - Data corruption
     - Fusion is limited to pairs whose first parcels lie in one 32-byte
       window, inside one block. Micro-op cache lines record where
       micro-ops end and treat a block end inside a fused one as a miss
     - ``dec_group`` and ``align`` (pairs split at a window edge), ``uc``
       (split fused pairs), ``top_fusion`` and ``top_uc_fuse_split`` (a block
       that ends inside a fused pair in the micro-op cache)
   * - SR-3
     - The back end could not form the parcel offset of a fused AUIPC+JALR
       from its PC, so the FTQ cut the block after the AUIPC
     - Data corruption of predictor state
     - Every micro-op carries the start-relative offset of its last parcel,
       which the back end returns unchanged in redirects and commit records
     - Every top-level test: the back-end model copies ``ofs`` from the micro-op into redirects and commit records, and ``top_fusion`` and ``top_calls`` contain fused and unfused calls
   * - SR-4
     - An L0 miss on the first block after a redirect refetched the block at
       the S2 override and missed both latency limits
     - Target missed
     - The I-cache always reads the block's whole 34-byte span and the
       aligner applies the S2 end read from the FTQ, so an override of a
       block's end never refetches it
     - ``ftq_directed`` (a block known only to the L1 BTB with a taken
       branch at byte 12 is fetched once, and the flush spares it) and
       ``top_uc_redirect_l0off`` (4 cycles). The S3 perceptron override of
       the first block after a redirect is DR-16
   * - SR-5
     - A 64-byte PMP granule cannot enforce an NA4 region
     - Security
     - The interface fixes the PMP granule at 64 bytes (G = 4), and an NA4
       entry is treated as OFF, as the ISA manual allows for that granule
     - ``top_pmp_tor`` (TOR bounds inside a line). No test for NA4: Spike
       turns NA4 into NAPOT at this granule, so a trace never carries NA4
   * - SR-6
     - Two non-canonical targets with the same low 48 bits gave the same
       fault PC
     - Wrong trap value
     - The BPU keeps bits 63:48 of the latest redirect target, and a fault
       micro-op at an unrepresentable target carries them
     - ``ftq_directed`` (two redirects to non-canonical targets with the same low bits give different upper bits) and ``top_noncanon`` (fault micro-ops at targets with bits 63:48 set carry the full PC, checked against Spike's trap value)

Revisions for timing, training and redirects
--------------------------------------------

A later review took the plan's revisions for timing, training and out-of-order
redirects through the same kind of cases. Its findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-14
     - Out-of-order redirects. A wrong-path branch younger than an
       unresolved mispredict redirects first, and the older redirect follows
       a few cycles later. A back end that queued the younger block's commit
       record at its redirect sent it before the older redirect named an
       older instruction, so the entry was freed, trained with a wrong-path
       end, and the older redirect could name a dead entry
     - Verification blocked, false training
     - Commit records follow retirement order. A block is owed a record
       only when it survives every redirect, and a block that a younger
       redirect named and an older one dropped is freed with the drop
       without a record
     - The out-of-order mode of the back-end model: ``top_random_ooo``,
       ``top_random_vm_ooo``, ``top_ras_nested_ooo``,
       ``top_ras_backend_ooo``, ``top_indirect_ooo``, ``top_sv39_ooo`` and
       ``top_uc_redirect_ooo`` on shared programs, and the directed
       ``top_uc_ooo_latency``, ``top_uc_ooo_latency_nouc``,
       ``top_uc_ooo_build``, ``top_uc_ooo_fill`` and ``top_uc_ooo_full``
   * - DR-15
     - The back end stalls commit for 200 cycles and prediction fills all
       32 FTQ entries. A mispredict in the youngest block then waits for a
       commit before its target gets an entry
     - Target missed
     - Outside the predictor sweep, commit is never held for training. A
       BTB or perceptron change that finds its queue full, and an indirect
       request that finds the FTQ's register busy, is dropped and counted
       (``DROP_BTB``, ``DROP_PERC``, ``DROP_IND``). The BTB and the
       perceptron force every queued access outside redirect cycles, so few
       changes are dropped. Prediction still fills all 32 entries, but fetch
       stops one entry short of that unless the block is the target of the
       latest back-end redirect, so a redirect on a fetched block always
       leaves an entry for its target. A redirect that names that target
       while it is the 32nd entry still waits for the next commit
     - ``top_commit_stall`` and ``top_commit_stall_nouc`` (4 and 6 cycles,
       no commit refused), ``ftq_directed`` (target fetched 1 cycle after
       a redirect with 30 older entries live) and ``top_cold_btb`` (no
       commit refused on cold code, 113 of 3,006 BTB changes dropped)
   * - DR-16
     - A redirect to T hits the micro-op cache, and the perceptron overrides
       a branch of T in S3. T had been fetched with its S2 prediction and
       was fetched again, so the first micro-op came after 8 cycles (10 on
       an I-cache hit)
     - Target missed
     - A started block is never fetched again. The FTQ keeps its fetch and
       sends a registered trim one cycle later with the final end, direction
       and target. The micro-op cache, the aligner and the queue hide the
       lanes past the end and set the taken flag and target at the end. An
       override that passes the taken branch ending the block cuts it at that
       end with the branch not taken, and the BPU goes on at the next parcel
       as a new block. A taken end that the unit holding it finds on no
       conditional branch is refused, and the FTQ restores the S2 prediction
       as a predecode override does
     - ``top_s3_redirect`` and ``top_s3_redirect_nouc`` (4 and 6 cycles in
       the ``earlier`` and ``later`` classes against limits of 4 and 8),
       ``make test-uq``, ``make test-align`` and ``make test-uc`` (trims
       that hide lanes, clear the taken flag or are refused), ``ftq_uq``
       and ``make formal-ftquq`` (trims that keep the end and refusals from
       the queue), and the
       taken-flag and end checks of ``tb_top`` in every top-level test
   * - DR-17
     - A row hash over each branch's own PC cannot be formed in S0, because
       the slot offsets come from the L1 BTB in S2. The start-window row
       that replaced it kept a 4-bit address field, so tables 1 to 15 had
       64 address contexts and the branches of large code shared their
       weights
     - Design cannot be built, then accuracy loss
     - The row is the XOR of an address byte (``start[12:5]`` and S-boxes of
       the fold of ``start[47:13]``) and a history byte that spreads the
       table's segment and path bits over all 8 bits. The column is the
       branch's 16-byte step, chosen in S2. The bimodal hint is the input
       of table 0, and inside a margin of the sum a hint that table 0
       trusts stands
     - ``top_copy40`` (0.996 to 1.000 at seeds 1 to 5) and
       ``top_copy40_fixed`` (1.000). ``top_large`` and ``top_large_bim``
       (predictable branches of a 2,048-branch program in 70 KiB, 0.7098
       with the perceptron against 0.7048 with the bimodal hint alone at
       seed 1).
       Every lookup index is checked against the perceptron model in each
       top-level test
   * - DR-18
     - In an L0 chain three blocks write commit-only fields in one cycle: the
       S1 indexes of one, the S2 metadata of the one before and the S3 sums
       of the one before that. One 1R1W file for those fields took three
       writes, and the sums reached a macro pin straight from the adder tree
     - Data corruption, timing
     - Each writing stage has files of its own, so no file takes more than
       one write a cycle. The sums and the late prediction writes reach their
       files from a register a cycle later and are forwarded to a commit that
       meets them
     - ``a_commit_record`` in every test (each commit record against a flop
       copy), ``ftq_random`` and ``ftq_uq`` (forwards reached), the
       perceptron model of ``top_copy40_fixed``, ``top_perc_theta``,
       ``top_perc_toggle`` and ``top_perc_flush``, and ``make synth
       SYN_TOP=knp_ftq`` (15 register file macros, 11 of them for
       commit-only fields). No test commits in the
       cycle after S3
