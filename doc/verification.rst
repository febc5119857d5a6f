Verification
============

The top-level testbench runs RISC-V programs written by the team through
``knp_ifu`` and compares every micro-op delivered on the correct path with
the reference model's expansion of Spike's commit trace of the same program.
The back end, the L2, the page-table walker and the APB master are testbench
models behind the ports of ``knp_ifu``. A model of the micro-op cache checks
every line the cache writes and every micro-op it delivers. Expected values
come from Spike and from the reference model package ``knp_ref_pkg``, never
from the design.

The unit testbenches under ``dv/unit`` and the proofs under ``dv/formal`` are
described with their units. This document covers the top level.

Flow
----

Each program in ``dv/tests/cases`` is assembled together with the shared
start-up code ``crt.S`` and linked at 0x8000_0000 with ``link.ld`` by
``riscv64-unknown-elf-gcc`` (``-march=rv64gc -mabi=lp64d``). The ELF file is
turned into a byte image for ``$readmemh`` with ``objcopy -O verilog``. Spike
runs the ELF file with the same memory map as the L2 model and writes a log
with ``-l --log-commits``, and ``dv/top/spike_trace.py`` reduces the log to
the trace that the back-end model replays. Spike comes from the PyPI package
``spike``, which needs ``dtc`` (Debian package ``device-tree-compiler``).

Spike runs with ``--pmpgranularity=64``, the PMP granule of the front end.
The instructions of Spike's boot ROM are dropped, and the trace ends with the
store to ``tohost`` that the start-up code makes when ``main`` returns.

``spike_trace.py`` also writes ``csr.txt``, the CSR state under which each
trace instruction is fetched. It has a line for the first instruction and
for every instruction whose state differs from the one before, with the
trace index, the privilege, ``satp``, ``pmpcfg0``, ``pmpcfg2`` and
``pmpaddr0`` to ``pmpaddr15`` in hexadecimal. The privilege comes from each
commit line. ``satp`` and ``pmpcfg`` come from the logged CSR writes. Spike
logs ``pmpaddr`` as read under the address-matching mode of that moment,
which hides low bits that a later NAPOT mode uses, so a CSRRW or CSRRWI to
``pmpaddr`` takes its operand instead, and a write to a locked entry is
ignored. The state starts from Spike's reset, in which PMP entry 0 is a
NAPOT region over every address with R, W and X.
Programs, images, logs and traces are built under ``build/progs/TEST``. The
testbench is built once into ``build/top``.

.. list-table:: Trace line, one per instruction, fields in hexadecimal
   :header-rows: 1

   * - Field
     - Meaning
   * - ``pc``
     - Address of the instruction
   * - ``raw``
     - Encoding, 16 bits for a compressed instruction, 0 for a fetch fault
   * - ``next_pc``
     - Address of the next instruction in program order, the handler after a
       trap
   * - ``trap``
     - 0 committed, 1 the instruction raised an exception (illegal, ECALL,
       EBREAK), 2 instruction access fault at fetch, 3 instruction page
       fault at fetch
   * - ``tval``
     - Faulting address of a fetch fault
   * - ``store_addr``, ``store_bytes``, ``store_data``
     - The instruction's store, applied to the memory image when its
       micro-op is matched
   * - ``rs1_value``, ``rs2_value``
     - Register operands before the instruction, used for SFENCE.VMA

Every test is a make target ``test-NAME`` in ``dv/top/top.mk`` and runs with
the Makefile's seed and random initial state. ``make test`` runs them with the
unit tests. A test passes when the trace is consumed, every commit record but
the last block's has been taken, every cover point that the test asks for is
reached and every figure meets its limit.

Back-end model
--------------

The back end takes micro-op groups with a random ``i_uop_ready`` (80% by
default) and walks the trace. A micro-op is on the correct path when it
arrives while no redirect is pending. Its PC must be the PC of the next trace
instruction, and its ``op`` must equal ``ref_decode`` of that instruction, or
``ref_fused_op`` of it and the next one when the pair is fusable (adjacent,
first parcels in one 32-byte window, ``ref_fuse`` not ``FUSE_NONE``) and the
micro-op is fused. A fusable pair that is delivered unfused must be split by a
block boundary. A fetch fault in the trace expects ``ref_fault_op`` (access or page
fault) with the upper flag set when the faulting address is ``pc + 2``. The
trace's faulting address must be the PC or ``pc + 2`` and is compared on all
64 bits, as is the micro-op's PC, so a fault at a redirect target with bits
63:48 set is checked against the full target.

The model also checks on every correct-path micro-op:

* the first micro-op after reset is block 0 at the boot address, and the
  first micro-op after a redirect is block ``ftq_idx + 1`` at the target,
* consecutive blocks have consecutive FTQ indexes, a block's first micro-op
  has offset 0 and offsets within a block are contiguous (``ofs - npar`` of a
  micro-op is the previous ``ofs`` plus one),
* every micro-op of a block lies in the block's page and within 16 parcels of
  its start, and ``pc - 2 * (ofs - npar)`` is the block start,
* ``pred_taken`` is set only on a control-flow instruction and ends its
  block,
* the implied next PC (``pred_target`` when ``pred_taken``, otherwise the
  address after the micro-op) equals the trace's next PC, or the micro-op is
  a control-flow instruction and gets a mispredict redirect.

The model checks on every offered group, taken or not, that
``o_uop_valid`` equals lane 0's valid bit, that lanes are contiguous from lane
0, that ``pred_target`` is 0 without ``pred_taken``, and that a group that is
not taken is offered again unchanged unless a redirect was taken in between.

Redirects follow a random delay of 0 to 4 cycles. Micro-ops that arrive
before the redirect is taken, and in the cycle it is taken, are discarded.
Every later micro-op must belong to the new path.

.. list-table:: Redirects sent by the back-end model
   :header-rows: 1

   * - Event in the trace
     - ``cause``
     - ``keep``
     - ``target``
   * - Control-flow micro-op whose implied next PC differs from the trace
     - ``CAUSE_MISPREDICT``, with ``taken`` and ``cfi`` of the instruction
     - 1
     - Trace next PC
   * - Illegal instruction, ECALL, EBREAK, fetch access or page fault
     - ``CAUSE_EXCEPTION``
     - 0
     - Trap handler
   * - FENCE.I
     - ``CAUSE_FENCE_I``
     - 1
     - ``pc + 4``
   * - SFENCE.VMA
     - ``CAUSE_SFENCE_VMA``, ASID and address from ``rs2`` and ``rs1``
     - 1
     - ``pc + 4``
   * - MRET or SRET, or an instruction after which the CSR state of the
       next trace instruction differs
     - ``CAUSE_CSR``
     - 1
     - Trace next PC
   * - Interrupt injected at a random correct-path micro-op
       (``interrupt_permille``)
     - ``CAUSE_INTERRUPT``
     - 0
     - The micro-op's own PC, so the same instruction is fetched again and
       the trace stays valid

The ``cfi`` of an instruction follows the link-register rule of the interface
specification, and a fused AUIPC and JALR takes the type of its JALR.

The back-end model drives ``i_csr`` from ``csr.txt``. Every redirect it sends
carries the state of the next trace instruction, set in the cycle of the
redirect, so a trap switches privilege with its exception redirect and an
MRET, SRET, ``satp`` or PMP write with a ``CAUSE_CSR`` redirect.

A block's commit record is queued when the first micro-op of the next block
arrives or when a redirect naming the block is sent, and it is sent 1 to 8
cycles later in FTQ order with ``i_commit_valid`` held until
``o_commit_ready``. It carries the offset of the last committed micro-op, the
taken control-flow instruction when one committed, and ``empty`` when an
exception or an interrupt cut the block at its first instruction. A record
is never sent in the cycle of the redirect that ended its block, and
``tb_top`` fails the run if a redirect and a record for one entry are ever
driven together. The block holding the store
to ``tohost`` is not committed, because the front end goes on delivering the
idle loop after it.

Memory and bus models
---------------------

.. list-table::
   :header-rows: 1

   * - Model
     - Behaviour
     - Checks
   * - AXI L2 (``knp_tb_axi_l2``)
     - Image of ``mem_size`` bytes at 0x8000_0000. Random ARREADY (70%, held
       high in reset). Data is read at AR acceptance. First beat after 30
       cycles plus up to 8 of jitter, and after ``axi_slow_latency`` more
       cycles for lines between the program's ``slow_lo`` and ``slow_hi``
       labels. Beats of different IDs interleave at
       random and 10% of cycles carry no beat. SLVERR on every beat of a line
       outside the image or inside ``axi_err_lo`` to ``axi_err_hi``
     - ARLEN 3, ARSIZE 4, ARBURST WRAP, ARPROT 3'b100, 16-byte aligned
       address, one burst per ID, ARVALID and payload held until ARREADY,
       RREADY high from the second cycle out of reset, no AR address
       between ``axi_forbid_lo`` and ``axi_forbid_hi``
   * - Walker (``knp_tb_ptw``)
     - Sv39 and Sv48 walk of the image as the back end has updated it, leaf
       as found or fault after ``ptw_latency`` cycles, one walk at a time. A leaf whose
       PPN is not aligned to its size and a table outside the image give a
       page fault and an access fault
     - No second request while a walk is outstanding
   * - APB master (``knp_tb_apb``)
     - Idle unless ``apb_regs`` is given, then the register sequence of
       ``top_regs``. Each transfer has a setup phase, an access phase and
       one idle cycle, with outputs driven on the falling edge
     - PREADY in the first access cycle (no wait states), PRDATA and PSLVERR
       per access, PREADY low while a transfer is held through reset
   * - Reset
     - ``tb_top`` holds reset for 6 cycles at the start and, with
       ``reset_at``, once more in mid-traffic, then reloads the image and the
       back end restarts the trace
     - From the second cycle of reset: ``o_uop_valid``, ``o_axi_arvalid``
       and ``o_ptw_req_valid`` low, ``o_axi_rready``, ``o_commit_ready`` and
       ``o_apb_pready`` low

A cycle watchdog fails the run when no correct-path micro-op is matched for
20,000 cycles, or, once the trace is consumed, no commit record is taken for
as long. A cycle limit of 2,000,000 ends any run. The first
mismatch stops the simulation with a ``FAIL`` line that names the cycle, the
trace position and the expected and delivered micro-op.

Micro-op cache model
--------------------

``knp_tb_uc`` holds the reference model of the micro-op cache contents. It
watches the line writes of ``knp_uc`` (``o_line_wr_valid`` and
``o_line_wr``) and, for the source of each line, the blocks that ``knp_align``
accepts (start, FTQ pointer and the two source ways of ``knp_fetch_blk_t``),
the decoder output and its flush, and the replaced lines that ``knp_icache``
reports. Redirects, the CSR state and APB writes are taken from the ports of
``knp_ifu``. The model computes every expected value from the memory image
and the package ``knp_ref_pkg``.

Every written line is compared with the model's expansion of the window. The
model reads the window's parcels from the memory image (through an Sv39 or
Sv48 walk of the image when translation applies), starting at the entry
parcel, and splits them into instructions up to the line's last parcel. The
last parcel must end an instruction, and it is 16 exactly when the line
straddles. Adjacent instructions of the line are paired greedily with
``ref_fuse``, and each micro-op must equal ``ref_fused_op`` or
``ref_decode`` with its first and last window-relative parcels. ``count`` must
equal the number of micro-ops, and slots past ``count`` are not compared. The
image as it stood at the last FENCE.I is also accepted, because fetch may see
either value of a byte stored since then. The ASID and privilege must equal
``i_csr`` in the cycle of the write or before its last change, and
``mode`` must equal the ``satp`` mode of the same state.

Each line gets its source I-cache line (set VA[13:6] and the way that the
aligner input reported), and a straddling line whose spill parcel lies in the
next I-cache line also gets that line. The source is the newest block that
reached the aligner, finished decode before the write and covers the line's
window at its entry parcel (or, for a block's second window, decoded a
micro-op there). The write fails when no such block exists, when every such
block was flushed before the write, and when one of the following happened
after that block reached the aligner and before the write.

.. list-table::
   :header-rows: 1

   * - Event
     - Model lines invalidated
     - Also fails a later write of a line fetched before it
   * - FENCE.I redirect, reset
     - Every line, from the redirect cycle
     - Yes
   * - SFENCE.VMA redirect
     - Lines of the named ASID, or every line without an ASID. A second
       SFENCE.VMA within 62 cycles of the first takes the named ASID only
       when both name the same one, and every line otherwise
     - Yes
   * - ``FLUSH.UC`` or ``FLUSH.IC`` write on APB
     - Every line, from the cycle after the access phase, including a line
       written in that cycle
     - Yes, from the second cycle after the access phase
   * - I-cache eviction (``o_evict_valid``)
     - Lines whose source or spill line is the replaced set and way
     - Yes, for lines from that set and way

A written line also ends every model line of its set with the same entry
parcel and window bits VA[16:11], as an eviction does. Replacement of other
lines when ways run out is not followed. Such a line stays valid in the
model, so a hit on it is caught only when its contents differ.

Every micro-op taken with ``src_uc`` set must come from a model line. A block
is served by one stream, so a block that mixes ``src_uc`` values fails. For
each window that a micro-op cache block touches, the model collects the lines
of that window and entry parcel whose tag matches the CSR state, that were
written at least 2 cycles before the micro-op was taken and that were valid
after the last redirect. A line invalidated by an eviction or an APB flush
after that redirect still counts until 120 micro-ops have been taken since
(64 in the queue, 8 in its output register and 16 in each of the three
stages after the tag read), because lookups made before the event may still
be in flight. Each micro-op of the window must then equal the next slot of
at least one of those lines (op, first parcel, and last parcel equal to the
first plus ``npar``), and the lines that do not match are dropped. With
``UC_EN`` cleared no micro-op may carry ``src_uc``.

The same check runs on every group that ``knp_uc`` hands to the queue
(``o_valid`` and ``i_ready``), where the allowance is far smaller. Only the
groups in C2 and C3 and one looked up in the cycle of the event can predate
it, so a line invalidated by an eviction or an APB flush counts only until 3
groups have left the cache since. Redirect invalidations and CSR changes,
which the output check handles exactly, get 2 cycles of grace here. A run of ``top_uc_perf``
with ``uc_probe_drop_at=3000``, which makes the model forget every line as an
APB flush would, stops in cycle 3004 at the cache output.

Programs and tests
------------------

The programs of the translation tests (``sv39.S``, ``sv48.S``,
``vm_perm.S`` and ``vm_switch.S``) set up their page tables and PMP in M-mode
and change privilege during the run. The others run in M-mode with
translation off. The trap handler in ``crt.S`` returns past the trapping
instruction, or to ``ra`` after a fetch fault, with an indirect jump instead
of MRET. It uses ``t5`` and ``t6``. ``noncanon.S`` installs its own handler of
the same kind, which resumes at an address held in ``s5``. ``sv48.S``,
``vm_perm.S`` and ``vm_switch.S`` install an M-mode handler that returns to
``ra`` in the trapping mode with MRET after a fetch fault, and that continues
at the address in ``a6`` in the privilege in ``a7`` after an ECALL, which the
programs use to switch privilege. ``sv39.S`` enters S-mode before its label
``s_main``, where ``spike_trace.py`` starts the trace and the front end
boots, so its first CSR state is already S-mode with Sv39. The page tables
and the code pages that they map are placed at fixed addresses in the
``.pt`` section from 0x8003_0000.

.. list-table::
   :header-rows: 1
   :widths: 15 15 45 25

   * - Test
     - Program
     - Covers
     - Cover points required
   * - ``top_smoke``
     - ``smoke.S``
     - Counted loop with a data-dependent branch, loads and stores
     - a mispredict
   * - ``top_alu_fp``
     - ``alu_fp.S``
     - M extension and word forms, single and double FP including FMA,
       conversions and moves, FP loads and stores, AMOs, LR/SC, CSRs, FENCE
     - a mispredict
   * - ``top_rvc``
     - ``rvc.S``
     - Dense compressed code with 32-bit instructions at odd parcel offsets,
       every RV64 compressed format except C.EBREAK, compressed calls and
       returns
     - a fused micro-op
   * - ``top_fusion``
     - ``fusion.S``
     - Every pair in 32-bit and compressed forms (C.LUI, C.ADDI, C.ADDI16SP,
       C.SLLI, C.SRLI, C.JALR), AUIPC+JALR calls, pairs with mismatched
       registers or ``x0``, pairs whose first parcels lie in two windows,
       greedy pairing of three candidates, 40 times, so that the fused calls
       and their returns also run after the predictor sweep
     - 30 fused micro-ops
   * - ``top_straddle``
     - ``straddle.S``
     - Branch-free runs entered at window offsets 0, 2, 6 and 30 with a
       32-bit instruction in every block's last parcel, and a run whose last
       instruction straddles a 4 KiB page end (DR-1)
     - 20 block-end and 6 page-end straddlers
   * - ``top_calls``
     - ``calls.S``
     - Calls and returns, ``x5`` as link register, nested calls, recursion 40
       deep (past the 32-entry RAS)
     - a mispredict
   * - ``top_indirect``
     - ``indirect.S``
     - Jump table with a pseudo-random index, indirect calls through
       function pointers (JALR and C.JALR)
     - 100 mispredicts
   * - ``top_illegal``
     - ``illegal.S``
     - Reserved and unsupported 16- and 32-bit encodings, each trapping and
       skipped
     - 40 exception redirects
   * - ``top_fencei``
     - ``fencei.S``
     - Patching code that has just run, patching a line whose first fill
       is still in flight when FENCE.I is taken (the line is answered 300
       cycles late, so the refetch after the fence must use another ID), and
       patching a line just jumped to with FENCE.I at once (DR-9).
       SFENCE.VMA with the four operand scopes back to back
     - 18 FENCE.I and 24 SFENCE.VMA redirects, a line requested again while
       its previous fill is in flight, a redirect in the cycle of a last
       beat
   * - ``top_axi_error``
     - ``axi_error.S``
     - Fetch beyond the image, fetch from an error range inside the image, a
       32-bit instruction whose upper parcel is the first of the error range
       (upper-half fault), and a sequential run that ends in that
       instruction
     - 12 fault micro-ops, 12 error bursts, a redirect in the cycle of a
       last beat
   * - ``top_traps``
     - ``traps.S``
     - ECALL, EBREAK, C.EBREAK and an illegal instruction as the first
       instruction of functions reached by JAL, run with a slow back end
       (15% ready, commits 20 to 60 cycles late) so the FTQ fills (DR-2)
     - 60 exception redirects
   * - ``top_sv39``
     - ``sv39.S``
     - Supervisor mode with Sv39 from the first fetch: a 1 GiB leaf, a 4 KiB
       page reached through three levels, a fetch from an unmapped page and
       a 32-bit instruction whose upper parcel lies in the unmapped page
       (upper-half page fault). The machine-mode set-up before ``s_main`` is
       not part of the trace, and the front end boots at ``s_main``
     - 12 fault micro-ops, 2 walks
   * - ``top_sv48``
     - ``sv48.S``
     - S-mode under Sv48 with a 1 GiB, a 2 MiB and 64 pages of 4 KiB
       mapping one code page, called twice in turn so the 48 entries are
       replaced, and a 512 GiB leaf touched in a region with memory and in
       one denied by the PMP, then invalidated and fenced by the address of
       the denied region before the first region is called again (DR-11)
     - 6 fault micro-ops, 140 walks, 6 SFENCE.VMA redirects, a micro-op
       from the micro-op cache after the first SFENCE.VMA
   * - ``top_vm_perm``
     - ``vm_perm.S``
     - Under Sv39: a U-mode fetch from a supervisor page, an S-mode fetch from
       a user page, a block that runs into a 32-bit instruction whose upper
       parcel lies in an unmapped page. PMP: an S-mode call into a line
       without X (fault at the block start), an S-mode block whose 32-bit
       instruction crosses into a line without X (fault in the upper half),
       the same two lines run in M-mode, and an M-mode call into a locked
       line without X
     - 17 fault micro-ops, 6 upper-half faults, 20 CSR redirects, 4 walks
   * - ``top_vm_switch``
     - ``vm_switch.S``
     - One VA with one code page untranslated and under Sv48 and another
       under Sv39, switched in S-mode between Bare, Sv39 and Sv48 without a
       fence (DR-12). One VA with different code in two ASIDs, switched
       without a fence, then remapped in ASID 1 and fenced for that ASID
       alone
     - 20 CSR redirects, 4 SFENCE.VMA redirects, 8 walks
   * - ``top_vm_fault``
     - ``vm_fault.S``
     - Under Sv39: a leaf with A = 0, a leaf with X = 0, a leaf whose physical
       address has bit 48 set, and walks that read a table pointer outside
       memory at the root and at level 1. A 32-bit instruction crosses into
       the page without A, and another into the page beyond 48 bits. Spike
       raises a page fault for A = 0 rather than setting A, and the test
       expects the same
     - 21 fault micro-ops, 6 upper-half faults, 10 walks
   * - ``top_vm_walk``
     - ``vm_walk.S``
     - A loop that fences one page, stores a new leaf for it (code A and
       code B in turn) and fences it again in the last word before it. Fetch
       runs ahead into the page and walks it before the store commits, so
       the second fence meets the walk, whose answer holds the old leaf and
       must be dropped. Run with a walker latency of 300 cycles
     - 12 SFENCE.VMA redirects during a walk, 32 SFENCE.VMA redirects, 32
       walks
   * - ``top_pmp_tor``
     - ``pmp_tor.S``
     - S-mode with translation off and four TOR entries whose bounds lie 32
       bytes into a line (SR-5), above a NAPOT entry with X. The low bits of
       each bound are ignored, as Spike does at a granule of 64 bytes: a
       32-bit instruction that crosses into the line of the first bound
       faults in its upper half, a run falls into the line of the third
       bound and faults there, and the lines of the second and fourth
       bounds execute through the NAPOT entry
     - 15 fault micro-ops, 3 upper-half faults
   * - ``top_stream``
     - ``stream.S``
     - 96 KiB of straight-line code run twice, so every line is evicted
       before its second use, and six lines of one I-cache set called in a
       loop 40 times
     - 1,000 lines requested again after their fill
   * - ``top_stream_pf``
     - ``stream.S``
     - As ``top_stream``. The register driver clears ``CTRL.PF_EN`` after
       reset, counts ``IC_MISS`` over the first pass of the straight-line
       code (from the request for its first line to the same request in the
       second pass), then sets ``PF_EN`` and counts over the second pass (up
       to the first request past the code, sampled from 1,000 cycles into
       the pass)
     - ``PF_ISSUED`` is 0 in the first pass. In the second pass ``PF_ISSUED``
       and ``PF_USED`` are not 0, ``PF_USED`` is at most ``PF_ISSUED`` plus 8
       and ``IC_MISS`` is below the first pass. Both miss counts are printed
       as ``stream_demand_misses_prefetch_off`` and
       ``stream_demand_misses_prefetch_on``
   * - ``top_branches``
     - generated by ``gen_branches.py``, seed 1
     - About 3,000 dynamic conditional branches over 64 sites driven by an
       LCG, biased and unbiased, with copies of earlier outcomes, forward
       jumps, computed jumps and calls, and fusable pairs and 32-bit
       instructions at odd offsets between them
     - 100 mispredicts, 100 fused micro-ops
   * - ``top_interrupts``
     - generated by ``gen_branches.py``, seed 2
     - The same kind of program with an interrupt redirect at 2% of the
       correct-path micro-ops, including interrupts at a block's first
       micro-op (DR-2)
     - 200 interrupts, 20 of them at a block start, 100 fused micro-ops
   * - ``top_reset``
     - ``calls.S``
     - Reset in mid-traffic at cycle 1,500 with fills in flight, then the
       program again from the start. ARREADY and ``i_uop_ready`` are high in
       the first cycle after reset, and the cycle of the first ARVALID after
       reset is printed
     - the reset happened
   * - ``top_perf``
     - ``perf.S``
     - The figures below, with the back end always ready
     - every figure measured
   * - ``top_noncanon``
     - ``noncanon.S``
     - Indirect jumps in M-mode to targets with bits 63:48 set (0x1234, 0x5678,
       0x8000, 0xFFFF and 0x0001 above the same low bits, 2^48 itself), to
       the same upper bits above the address of real code, and to
       representable addresses outside the memory map. The program installs
       its own handler, which stores ``mcause``, ``mtval`` and ``mepc`` and
       resumes at a continuation. No line below 0x2000 may be requested, so
       a target whose upper bits were dropped is caught on AXI as well as at
       the output
     - 42 fault micro-ops, 36 of them above bit 47
   * - ``top_regs``
     - ``regs.S``
     - The APB register sequence below, with a mid-traffic reset at cycle
       9,000. The program mixes random conditional branches, a jump table,
       indirect calls and recursion 36 deep
     - 100 mispredicts, the sequence finished
   * - ``top_perc_theta``
     - generated by ``gen_branches.py``, seed 1
     - The ``top_branches`` program with ``THETA`` written to 0xFF once out of
       reset, so that training continues until weights saturate
     - one saturated weight step checked by the perceptron model
   * - ``top_pred_off``
     - ``indirect.S``
     - The ``top_indirect`` program with ``CTRL`` written to 0x63 once out of
       reset, so the perceptron, the indirect table and the RAS do not
       predict while they still train. The BPU assertion that the S2
       prediction equals the L1 prediction is active for every L1-checked
       block
     - 100 mispredicts
   * - ``top_perc_flush``
     - generated by ``gen_branches.py``, seed 1
     - The ``top_branches`` program with ``FLUSH.PRED`` written every 1,500
       to 3,000 cycles, so that sweeps meet training updates in flight
     - 5 predictor flushes, 100 mispredicts
   * - ``top_NAME_nouc``
     - as ``top_NAME``
     - Every test above again with ``CTRL`` written to 0x5F (``UC_EN``
       clear) in the first cycle out of each reset, while the first block
       still waits for its cold fill. ``top_regs_nouc`` keeps ``UC_EN``
       clear in every ``CTRL`` write of its sequence after the reset-value
       reads
     - those of ``top_NAME``, and no micro-op from the micro-op cache
   * - ``top_uc_perf``
     - ``uc_perf.S``
     - Four loops of 216 bytes of 4-byte code (52 independent additions,
       the counter and the branch) run 300 times, entered at byte offsets 0,
       4, 16 and 28 of a 32-byte window (DR-6), with the back end always
       ready
     - the loop figures below
   * - ``top_uc_redirect``
     - ``uc_redirect.S``
     - A branch on a random bit in a hot loop. Each successor starts a block
       that ends early at a taken jump. Back end always ready
     - 100 redirects measured on micro-op cache hits
   * - ``top_uc_redirect_l0off``
     - ``uc_redirect.S``
     - The same with ``CTRL`` written to 0x7E (``L0_EN`` clear), so the
       first block after every redirect misses the L0 and the L1 BTB
       corrects its end at S2 (SR-4)
     - 100 redirects measured on micro-op cache hits
   * - ``top_uc_smc``
     - ``uc_smc.S``
     - Self-modifying code, 8 times. A store and FENCE.I open a block of 13
       instructions whose last one is patched, so the redirect arrives while
       that block is still in decode. Then the patched window of a second
       patch runs twice, so the micro-op cache holds it, and a FENCE.I in
       another window follows with fetch running ahead into it. Back end
       always ready, redirects without delay
     - 16 FENCE.I redirects, 8 of them while a block fetched in the last 24
       cycles had not left the decoder
   * - ``top_uc_sfence``
     - ``uc_sfence.S``
     - Hot code run from the micro-op cache between pairs of SFENCE.VMA in
       Bare mode: ASID 5 then all, all then ASID 5, ASID 0 then ASID 5, and
       ASID 0 twice (DR-10)
     - 64 SFENCE.VMA redirects, 24 second fences within 62 cycles with a
       different scope, a line dropped by SFENCE.VMA
   * - ``top_uc_flush``
     - ``calls.S``
     - ``FLUSH.UC`` written every 400 cycles while the program runs
     - 5 flushes, a line dropped by a flush
   * - ``top_uc_straddle``
     - ``straddle.S``
     - The DR-1 program, whose later passes run from the micro-op cache
     - those of ``top_straddle``, 20 block-end straddlers from the
       micro-op cache
   * - ``top_uc_fuse_split``
     - ``uc_fuse_split.S``
     - A window that starts with a fusable LUI and ADDI, entered at its start
       and by a branch-free block of 32 bytes from 28 bytes before it, which
       ends inside the fused micro-op (SR-2), 200 times each
     - 200 fused micro-ops
   * - ``top_uc_collide``
     - generated, seed 1
     - The ``top_branches`` program with redirect delays swept 0, 1, ..., 8
       in turn, so redirects meet line builds of squashed blocks
     - a collision, below

Every micro-op cache test also requires a written line and a micro-op from
the micro-op cache.

A collision of a redirect with a build for a squashed block is counted when
the decoder's flush removes a block that has no line yet and whose last group
left the decoder as many cycles earlier as most written lines took from their
block's last group to their write (2 cycles in ``top_uc_collide``, for 439 of
770 lines), once 8 lines have been written. A cancelled build writes
nothing, so this is how the collision is known to have been reached. A line
written in the cycle of its block's flush is counted separately, and a line
written after it fails.

Figures
-------

``top_perf``, ``top_perf_nouc``, ``top_uc_perf``, ``top_uc_redirect`` and
``top_uc_redirect_l0off`` print each figure as ``FIGURE name value limit``
and fail when a limit is missed. Limits are the specification's. The loop
figures and the micro-op cache redirect figures count only from 1,100 cycles
after reset, because commit training waits for the predictor sweep, so the
FTQ can fill and stall fetch during it.

.. list-table::
   :header-rows: 1

   * - Figure
     - Limit
     - Measurement
   * - ``l0_taken_blocks_per_cycle``
     - 1.0
     - A loop of 8 blocks that each end with a taken jump (two of them in one
       window), 400 times. From the 200th block on, blocks are counted by
       their first correct-path micro-op at the output until the loop is
       left, and divided by the cycles between the first and the last
   * - ``l0_taken_uops_per_cycle``
     - none
     - Micro-ops in the same window per cycle, printed for reference
   * - ``l0_taken_call_blocks_per_cycle``
     - 1.0
     - The same measurement on a loop of 5 taken blocks that holds a call
       and its return (DR-5)
   * - ``l0_taken_call_uops_per_cycle``
     - none
     - Micro-ops per cycle in that window
   * - ``redirect_to_uop_icache_hit``
     - 8 cycles
     - A hot loop with a branch on a random bit. For every mispredict
       redirect into the loop after the first 20, the cycles from the edge
       at which ``i_redirect_valid`` is taken to the first edge at which an
       offered lane of the new block carries the target PC. The maximum is
       reported. Older blocks are still uncommitted because commits lag by 4
       to 8 cycles. Only redirects whose first micro-op comes from the
       decoder count, so with the micro-op cache on the figure may be
       absent from ``top_perf``. ``top_perf_nouc`` always measures it
   * - ``uc_loop_uops_per_cycle_at_N``
     - 7.0
     - ``top_uc_perf``, loop at byte offset N (0, 4, 16, 28) of its window.
       After 50 passes, micro-ops taken with a PC in the loop between the
       first and the last arrival at the loop head, divided by the cycles
       between them. The last pass, whose branch is mispredicted, and any
       head that arrives after the micro-op named by that redirect are left
       out. At least 50 measured passes are required
   * - ``uc_loop_share_at_N``
     - 0.95
     - The share of those micro-ops taken with ``src_uc`` set
   * - ``redirect_to_uop_uc_hit``
     - 4 cycles
     - ``top_uc_redirect``, and ``top_perf`` on its miss loop. For every
       mispredict redirect into the loop
       after the first 20, the cycles from the edge that takes the redirect
       to the first edge offering a lane of the new block with the target
       PC, when that lane carries ``src_uc``. The maximum is reported.
       Redirects served by the decoder are reported as
       ``redirect_to_uop_icache_hit`` with the limit 8
   * - ``redirect_to_uop_uc_hit_l0_miss``
     - 4 cycles
     - The same in ``top_uc_redirect_l0off``, where every first block after
       a redirect misses the L0 and is corrected at S2

Results at seed 1 with ``knp_uc`` merged:

.. list-table::
   :header-rows: 1

   * - Figure
     - Make target
     - Value
     - Limit
   * - ``uc_loop_uops_per_cycle_at_N``, N = 0, 4, 16, 28
     - ``test-top_uc_perf``
     - 7.714 at each offset
     - 7.0
   * - ``uc_loop_share_at_N``
     - ``test-top_uc_perf``
     - 1.000 at each offset
     - 0.95
   * - ``redirect_to_uop_uc_hit``
     - ``test-top_uc_redirect``
     - 6 (553 of 576 redirects at 4, 13 at 5, 10 at 6), missed
     - 4
   * - ``redirect_to_uop_uc_hit_l0_miss``
     - ``test-top_uc_redirect_l0off``
     - 5, missed
     - 4
   * - ``redirect_to_uop_uc_hit``
     - ``test-top_perf``
     - 9 (171 of 178 at 4), missed
     - 4
   * - ``redirect_to_uop_icache_hit``
     - ``test-top_perf_nouc``
     - 7
     - 8

The three missed figures are listed in ``dv/known_failures``.

``top_stream`` also prints ``stream_r_beats_per_cycle``, the R-channel
beats per cycle while the straight-line code is fetched, without a limit. The
L2 model leaves 10% of the cycles without a beat, so the model alone allows
at most 0.9.

Register sequence
-----------------

``knp_tb_apb`` runs the sequence of ``top_regs`` against the register map.
The back end counts every micro-op it takes by ``src_uc``, wrong-path ones
included, and every mispredict redirect by ``cfi`` at the edge at which the
front end takes it. The master reads these totals after the edge that ends
the access phase of each write, so a counted interval follows the timing
rules of the register map exactly. A clear in cycle *w* removes the events of
cycle *w*, and a freeze in cycle *w* still counts them. The first interval
is run with a quiet window instead, in which the back end's ``hold`` input
keeps ``i_uop_ready`` low and postpones redirects for 8 cycles on each side of
the clear and the freeze, so it does not depend on those rules. Reads of a
counter take the low word first.

.. list-table::
   :header-rows: 1

   * - Step
     - Check
   * - Each reset
     - A write of ``THETA`` is held in the access phase through reset, with
       PREADY low in every cycle. The bus is idle in the last reset cycle
       and a read of ``ID`` starts in the first cycle after reset. It
       completes with no wait states and reads 0x4B4E5001
   * - Reset values
     - ``CTRL`` 0x7F, ``THETA`` 0x28 (so the held write did not land, and
       the values written before the mid-traffic reset are gone), ``EVCTL``
       0. A high word read before any low word reads 0. ``CYCLES`` read in
       cycle *t* out of reset is *t* - 1
   * - Sweep after reset
     - ``FLUSH`` reads 4 and bit 2 clears between 1,020 and 1,056 cycles
       after reset. ``IC_MISS`` is then at least 1
   * - Running counters
     - Two reads of ``CYCLES`` 20 cycles apart differ by exactly the cycles
       between them
   * - ``CTRL`` and ``THETA``
     - Written values read back within the defined bits, and the other bits
       read 0 after a write of all ones
   * - Errors
     - A write of ``ID`` or of a counter word, every access to 0x014, 0x018,
       0x0FC, 0x160 and 0xFFC, and every access to 0x001, 0x006, 0x00E and
       0x102 completes with PSLVERR. Reads with PSLVERR return 0. ``ID``,
       ``CTRL`` and ``THETA`` are unchanged afterwards
   * - Counted interval
     - Between a clear and a freeze 2,000 cycles later (twice, with and
       without the quiet window) and 1,000 cycles later after the
       mid-traffic reset, ``UOPS_DEC``, ``UOPS_UC``, ``MISP_COND``,
       ``MISP_IND``, ``MISP_RET`` and ``MISP_OTHER`` equal the back end's
       counts and ``CYCLES`` equals the cycles between the two writes.
       ``EVCTL`` reads 0 after the clear and 2 after the freeze. The frozen
       ``CYCLES`` does not move, and it runs again once the freeze is lifted
   * - Clear while frozen
     - After a write of all ones ``EVCTL`` reads 2 and every counter reads 0
   * - Predictor flush
     - ``FLUSH`` reads 0 before the write and 4 after it, and bit 2 clears
       between 1,020 and 1,056 cycles after the write
   * - Cache flush in mid-traffic
     - After ``FLUSH`` with ``UC`` and ``IC`` the register reads 0, a line
       is requested on AXI within 300 cycles and ``IC_MISS`` is at least 1.
       The delivered stream is checked as usual

``IC_MISS``, ``UC_MISS``, ``ITLB_MISS``, ``PF_ISSUED`` and ``PF_USED`` are
printed but not compared.
Whether a fetch misses depends on the cache contents, the prefetcher and
whether a request meets a fill in flight, none of which the back end can
see, so only a lower bound after a cold start or a flush is checked. The
register map does not give the cycle at which a predictor sweep starts,
hence the window of 4 cycles below and 32 above its 1,024 cycles.

Testbench options
-----------------

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Default
     - Meaning
   * - ``image``, ``trace``
     - none
     - Memory image and trace files
   * - ``mem_size``
     - 100000 (hex)
     - Bytes of memory behind the L2 model
   * - ``axi_err_lo``, ``axi_err_hi``
     - 0, 0
     - Address range answered with SLVERR (hex)
   * - ``axi_arready_pct``, ``axi_latency``, ``axi_jitter``
     - 70, 30, 8
     - L2 timing
   * - ``ready_pct``
     - 80
     - Probability of ``i_uop_ready`` in a cycle
   * - ``commit_delay_min``, ``commit_delay_max``
     - 1, 8
     - Cycles from a block's end to its commit record
   * - ``redirect_delay_max``
     - 4
     - Largest delay of a redirect
   * - ``reset_at``
     - 0
     - Cycle of the mid-traffic reset, none when 0
   * - ``boot_addr``
     - 80000000
     - ``i_boot_addr`` (hex, from the label ``s_main`` when the program has one)
   * - ``csr``
     - none
     - The CSR state file of the trace, required
   * - ``interrupt_permille``
     - 0
     - Interrupt redirects per thousand correct-path micro-ops
   * - ``apb_regs``, ``apb_interval``
     - off, 2000
     - Run the register sequence, with the length of its counted interval
   * - ``theta``
     - off
     - Without ``apb_regs``, write this value (hex) to ``THETA`` in the first
       cycle out of reset
   * - ``pred_flush_every``
     - off
     - Without ``apb_regs``, write ``FLUSH.PRED`` after a random wait of this
       many to twice this many cycles, again and again until the run ends
   * - ``axi_forbid_lo``, ``axi_forbid_hi``
     - 0, 0
     - Address range that no AR request may reach (hex)
   * - ``slow_lo``, ``slow_hi``, ``axi_slow_latency``
     - 0, 0, 300
     - Lines answered late (hex addresses, from the program's labels)
   * - ``stream_lo``, ``stream_hi``
     - 0, 0
     - Lines whose beats are counted for ``stream_r_beats_per_cycle``
   * - ``chain_lo``, ``chain_hi``, ``call_chain_lo``, ``call_chain_hi``,
       ``miss_lo``, ``miss_hi``
     - 0
     - Code ranges of the figures of ``top_perf``, from the program's labels
   * - ``warm_blocks``, ``warm_redirects``
     - 200, 20
     - Blocks and redirects skipped before a figure is measured
   * - ``watchdog``, ``max_cycles``
     - 20000, 2000000
     - Hang limits
   * - ``ptw_latency``
     - 12
     - Cycles from a taken walk request to its response
   * - ``min_*``
     - 0
     - Cover points a test requires (``fused``, ``mispredicts``,
       ``exceptions``, ``interrupts``, ``block_start_interrupts``,
       ``fence_i``, ``sfence_vma``, ``faults``, ``wide_faults``,
       ``block_straddlers``,
       ``page_straddlers``, ``axi_errors``, ``refetched_lines``,
       ``repeated_lines``, ``redirects_on_fill``, ``csr_redirects``,
       ``upper_faults``, ``walks``, ``fences_in_walk``, ``pred_flushes``,
       ``uc_after_sfence``, the micro-ops served by the micro-op cache from
       the first SFENCE.VMA redirect on)
       ``repeated_lines``, ``redirects_on_fill``)
   * - ``apb_ctrl``
     - 7F (hex)
     - ``CTRL`` value written in the first cycle out of each reset, and kept
       in every ``CTRL`` write of the register sequence
   * - ``apb_uc_flush_every``
     - 0
     - Write ``FLUSH.UC`` at this period in cycles (not with ``reset_at``)
   * - ``redirect_delay_sweep``
     - off
     - Redirect delays 0 to ``redirect_delay_max`` in turn instead of at
       random
   * - ``uc_probe_drop_at``
     - 0
     - Cycle at which the micro-op cache model forgets every line as an APB
       flush would, to show that a later micro-op cache group fails the run
   * - ``uc_loop0_lo`` to ``uc_loop3_hi``, ``lat_lo``, ``lat_hi``
     - 0
     - Code ranges of the micro-op cache figures, from the program's labels
   * - ``warm_iterations``, ``latency_suffix``
     - 50, none
     - Loop passes skipped before a loop figure, and a suffix for the name of
       the redirect figures
   * - ``min_uc_*``, ``min_latency_uc``
     - 0
     - Micro-op cache cover points (``lines``, ``uops``, ``straddlers``,
       ``sfence_lines``, ``sfence_merges``, ``fence_builds``,
       ``redirects_on_build``, ``apb_flushes``, ``flush_lines``,
       ``evict_lines``) and
       redirects measured on micro-op cache hits
   * - ``verbose``
     - off
     - Print every matched micro-op

Each translation test fails on a copy of ``knp_itlb`` with one rule
removed: ``top_sv48`` without the drop of split entries by an
address-specific fence, ``top_vm_switch`` without the mode compare, and
``top_vm_perm`` without ``fault_next``.
Perceptron model
----------------

``knp_tb_perc_model`` (``dv/top``) is a bit-exact model of the perceptron,
written from the perceptron manual without the unit's source. It is placed in
``tb_top`` and runs in every top-level test. It keeps its own copy of the 16
tables of 1,024 weight pairs and takes each lookup's indexes and each
training request from the monitor ports of ``knp_perc``, because the indexes
depend on what the BTB knew at prediction time (DR-4). The copy is cleared at
reset and whenever ``o_mon_sweep`` rises. ``THETA`` (0x28 after reset) and
``CTRL.PERC_EN`` are followed from the writes seen on the APB port, so they
do not come from the design.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Sweep
     - A reset or an APB write of ``FLUSH.PRED`` outside a sweep is followed
       by a sweep within 4 cycles. No lookup is made during a sweep
   * - Indexes
     - Every lookup's 16 indexes equal the model's own hash of the lookup
       inputs of ``knp_perc`` (start PC, global and path history)
   * - Sums
     - Every prediction report follows a read report with the same indexes
       by exactly 3 cycles, and each bank's 10-bit sum equals the sum of the
       model's weights as they stood in the read cycle
   * - Directions
     - In the S3 cycle of a reported block, every branch of the final
       prediction that sits in an L1 slot is taken exactly when that slot's
       sum is at least 0, or when the slot's counter bit 1 is set while
       ``PERC_EN`` is clear
   * - Requests
     - The indexes and sums of every accepted request equal those of a
       reported prediction, and ``update`` of slot *s* is ``exec[s]`` and
       (``sign(y) != t`` or ``|y| <= THETA``) with ``THETA`` of the
       acceptance cycle
   * - Row writes
     - Write reports come in request order. In every table the row number is
       the stored index bits 9:2 and all eight weights of the row equal the
       model's weights, with ``sat(w + t)`` clamped to [-32, +31] applied to
       the updated banks at the stored entry. The model then takes the row

Any mismatch prints a ``FAIL`` line, and the run stops after 20. At the end
of a run the model prints how many reads, sums, directions, requests, updates,
rows, sweeps and saturated steps it checked, and how many updates were still
queued. With the reset value of ``THETA`` no weight saturates in
``top_branches``, so ``top_perc_theta`` raises it and asks for at least one
saturated step. The
following are not checked by the model:

* Whether a request is sent for every committed block, and whether ``exec``
  and ``taken`` follow from the commit record. Both are taken from the
  monitor.
* The histories given to the perceptron. The model hashes whatever start PC
  and histories reach ``knp_perc``, and the FTQ unit tests check the history
  checkpoints against the committed stream.
* The cycle in which a training write lands relative to lookups. The model
  relies on the report order of the manual (a sum includes every write
  reported in an earlier cycle).
* Directions within 8 cycles after a ``CTRL`` write, and in an S3 cycle
  without a valid block at the reported pointer (a restart in that cycle).
* The queue depth, ``o_train_ready`` and ``o_s0_block`` timing.
* Prediction accuracy, including the copy-40 target.

Return and indirect prediction
------------------------------

The back-end model keeps its own return-address stack, ``knp_ref_ras`` in
``knp_ref_ras_pkg``, and drives it from the committed stream. It has 32
entries in a ring with a top-of-stack index. A call pushes the address after
its last instruction, a return takes the top entry and pops, and a push onto
a full stack replaces the oldest entry. Calls and returns follow the ``cfi``
rule of the interface specification (``x1`` and ``x5`` are link registers,
compressed forms included), so a fused AUIPC and JALR pushes the address
after the JALR. A JALR whose destination and source are both link registers
counts as a call, as in the interface, and no program uses one.

The model gives the stack that the committed path leaves, which is what the
hardware stack holds when every wrong path has been repaired from its
checkpoint. A two-field checkpoint repairs a wrong path fully unless it pops
twice and then pushes, or pushes so far that it wraps onto the oldest live
entries. The programs are written so that the first case cannot change an
entry. Main is placed last and leaves through ``finish``, so no wrong path
falls through its end into a function. The nested, overrides and predecode
programs have no conditional branch but their loop branches, and in the
back-end program a wrong path that unwinds two frames reaches main's loop,
whose call pushes the same address back. For the second case a test gives
``ras_wrong_path_pushes``, the number of pushes a wrong path can make. At
every redirect that the back end sends, the model marks that many slots
above its top as unsure, and a later push clears the mark. The overflow
test gives 31, the FTQ's bound, because a recursion base test predicted not
taken sends the BPU down the recursion for as long as the FTQ has room.

A test enables the model with ``ras_figure``. Returns before the program's
label ``ras_warm`` are warm-up. After it, each committed return is given one
of these outcomes:

.. list-table::
   :header-rows: 1

   * - Outcome
     - Condition
     - Check
   * - First at its site
     - No return at this PC has committed before, so the BTB cannot know it
     - none
   * - Stack right
     - The model's top entry is valid and equals the trace's target
     - No mispredict redirect from the return. A return that the front end
       did not predict taken at all is counted apart, because the BTB did
       not identify it and the stack was never asked
   * - Unsure
     - The model's top entry may have been replaced by a wrong path
     - none, but mispredicts are counted
   * - Stack wrong
     - The model's top entry is valid and holds another address, which only
       happens after an overflow
     - A mispredict redirect from the return
   * - Empty
     - The model's top entry was never written
     - none

Every mispredict redirect with ``cfi`` ``CFI_RET`` after the label is
counted and printed as ``FIGURE NAME_return_mispredicts``, with the limit
that the test sets in ``ras_max_mispredicts``. With ``ind_pc`` (the label
``ind_site``) the model also counts the executions of that indirect jump
after the first ``ind_warm`` and prints the share whose implied next PC was
right as ``FIGURE NAME_indirect_accuracy``, which has no limit in the
specification. With ``apb_final`` the APB master waits for the end of the
trace, reads ``MISP_RET`` and ``MISP_IND`` and fails the run unless both
equal the back end's own counts of mispredict redirects by ``cfi``.

.. list-table::
   :header-rows: 1
   :widths: 18 22 40 20

   * - Test
     - Program
     - Driven
     - Checked
   * - ``top_ras_nested``
     - ``gen_ras.py --variant nested``
     - A chain of 30 functions entered at eight depths from main, each level
       calling two leaves around its callee, so that the deepest leaf is 32
       return addresses deep. Every call form (JAL, AUIPC and JALR, JALR,
       C.JALR, JAL and JALR with ``x5``) and every return form (C.JR and
       JALR through ``x1`` and ``x5``). Three passes of warm-up and six
       measured, with no conditional branch but the loop branches
     - No return mispredict after warm-up (limit 0), at least 2,000 returns
       the stack predicts
   * - ``top_ras_overflow``
     - ``ras_overflow.S``
     - Three functions that call each other in turn, 40, 35 and 20 deep,
       each recursion followed by shallow calls. The overflow corner case of
       the specification
     - Returns pushed since the last redirect predict, at least 100 of them.
       At least 60 returns whose entry was overwritten or is unsure
       mispredict, and at least 60 pushes land on a full stack
   * - ``top_ras_backend``
     - ``ras_backend.S``
     - A random branch just before a call and another just before a return,
       and an indirect call with a random one of two targets, so that calls
       and returns are squashed by back-end redirects and a call is itself
       redirected
     - Every return that the stack holds predicts, at least 1,000 of them
   * - ``top_ras_overrides``
     - ``gen_ras.py --variant overrides``
     - 48 call sites of four leaves in one function, each followed by a
       taken jump over a call, about 150 blocks per pass against 64 L0
       entries, so that L1 predictions override the L0 at S2
     - As above, at least 300 returns
   * - ``top_ras_predecode``
     - ``gen_ras.py --variant predecode``
     - 160 functions run once, each called by a JAL and calling two warm
       leaves by JAL with ``x1`` and ``x5``, so that every one of these
       calls misses the BTB and is redirected at predecode. The four leaves
       sit in separate windows
     - As above, at least 300 returns
   * - ``top_ind_pattern``
     - ``ind_pattern.S``
     - A jump table of eight cases visited in a fixed cycle, 3,000 jumps. The
       next case follows from the previous one, and each case jumps back
       from its own address, so the path history identifies the target
     - The accuracy after 500 jumps, printed without a limit

All six read ``MISP_RET`` and ``MISP_IND`` at the end. Whether an S2 or
predecode override happened is not visible at the ports, so the programs of
``top_ras_overrides`` and ``top_ras_predecode`` make them likely without
proving that they occurred, and the same holds for the wrong paths of
``top_ras_backend``.

.. list-table:: Results at this revision, seed 1
   :header-rows: 1

   * - Figure
     - Measured
     - Limit
     - Target
   * - ``ras_nested_return_mispredicts``
     - 0
     - 0
     - ``make test-top_ras_nested``
   * - ``ras_overflow_return_mispredicts``
     - 502
     - none
     - ``make test-top_ras_overflow``
   * - ``ras_backend_return_mispredicts``
     - 0
     - none
     - ``make test-top_ras_backend``
   * - ``ras_overrides_return_mispredicts``
     - 0
     - none
     - ``make test-top_ras_overrides``
   * - ``ras_predecode_return_mispredicts``
     - 163
     - none
     - ``make test-top_ras_predecode``
   * - ``ind_pattern_indirect_accuracy``
     - 1.0000
     - none
     - ``make test-top_ind_pattern``

All six tests pass at this revision. In ``top_ras_predecode`` 160 of the 163
return mispredicts are the first return of a function that runs once, and 3
are returns of warm leaves that were not predicted taken, which the stack
model does not judge. In ``top_ras_overflow`` the 502 mispredicts are all on
unsure entries, so the test shows that deep returns mispredict and that the
returns after them predict, but not which entries the overflow itself
replaced. ``MISP_RET`` and ``MISP_IND`` equal the back end's counts in every
run. As a probe of the check, ``top_ras_nested`` was run once with
``+ctrl=6f`` (``RAS_EN`` clear). It fails with 1,704 returns after warm-up
predicted wrong while the model holds their target. ``top_ras_backend`` also
passes with seed 3. Other seeds were not run.

Coverage
--------

``make coverage`` builds every unit testbench and the top-level testbench a
second time under ``build/coverage``, with Verilator line and user coverage
(``--coverage-line --coverage-user``) and assertions on. It runs every test of
``make test`` with its usual arguments, two at a time, each into its own
data file (``+verilator+coverage+file``), and merges the files of the tests
that passed with ``verilator_coverage``. ``dv/coverage/report.py`` reads the
merged file and prints the figures. The target passes when both totals reach
90%, every test passed or is listed in ``dv/known_failures``, and every RTL
file under ``rtl`` has coverage points or an exclusion. A missing data file,
a line that does not parse or an RTL file without points fails it.

The figures merge every instance of a module and every test. A branch is one
of Verilator's branch points, which are the two arms of every ``if`` and of
every conditional operator in procedural code. A line is a source line
spanned by a statement block, a case item or a branch arm, and it is reached
when one of them ran. Verilator places no point in continuous assignments,
module instances or package functions, so that logic is measured only through
the procedural code that reads it.

``dv/coverage/exclusions`` holds one line per excluded range: the file, the
lines (``all``, a line or a range) and the reason. Only synthesis-only code,
assertion-only code and files without coverage points are excluded. Line
numbers must follow edits to the RTL, because the report cannot tell a moved
range.

.. list-table:: Report lines
   :header-rows: 1

   * - Line
     - Meaning
   * - ``FIGURE coverage_lines FILE PERCENT (HIT/TOTAL)``
     - Lines of one RTL file, lowest first, followed by the lines not
       reached
   * - ``FIGURE coverage_branches FILE PERCENT (HIT/TOTAL)``
     - Branches of one RTL file, followed by the arms not reached as
       ``LINE:ARM``
   * - ``FIGURE coverage_lines_total PERCENT 90.0 (HIT/TOTAL)``
     - Lines over every file, with the specification's limit
   * - ``FIGURE coverage_branches_total PERCENT 90.0 (HIT/TOTAL)``
     - Branches over every file, with the limit
   * - ``COVER test-NAME KNOB COUNT of WANTED reached``
     - A cover point of the test plan that the test requires, from the
       ``COVER KNOB COUNT WANTED`` line that each top-level test prints for
       every ``min_*`` argument
   * - ``EXCLUDED FILE``
     - A file excluded as a whole

The RTL and the testbenches hold no ``cover property`` or covergroup yet, so
``--coverage-user`` adds no points. The cover points of the test plan are the
``min_*`` arguments, and a test fails when one of them is missed.

.. list-table:: Coverage of the last run (``make coverage``, 36 tests, seed 1)
   :header-rows: 1

   * - Figure
     - Result
     - Limit
   * - ``coverage_lines_total``
     - 99.4% (1,962 of 1,974)
     - 90%
   * - ``coverage_branches_total``
     - 97.8% (579 of 592)
     - 90%

.. list-table:: Files below 100%, lowest first
   :header-rows: 1

   * - File
     - Lines
     - Branches
     - Not reached
   * - ``knp_fifo``
     - 85.7%
     - 91.7%
     - The flush arm. The only instance, in ``knp_btb_train``, ties
       ``i_flush`` low, so no test of the design can reach it. A unit test
       of the FIFO would
   * - ``knp_bpu``
     - 100%
     - 85.7%
     - Four ``if`` arms inside functions (``nominal_end`` at a page end,
       ``next_of`` for a taken prediction, history bits of one branch in
       slot 1). Page-end blocks and taken predictions occur in every
       program, so the counting of branch points inside functions is in
       doubt and has not been examined
   * - ``knp_uq``
     - 100%
     - 94.4%
     - Two arms of the function ``extend`` (an unrepresentable PC and a
       sign-extended one), which ``top_noncanon`` and the queue test
       exercise, so the same doubt applies
   * - ``knp_icache``
     - 99.2%
     - 94.2%
     - An unrepresentable PC with no fault from the ITLB, an AXI error on
       the lower line together with a fault on the next line, and a retry
       popped in the cycle its request completes. Tests that combine an
       error burst with a PMP line, and a retry queue under a slow L2,
       would reach the last two
   * - ``knp_btb_l1``
     - 96.3%
     - 96.4%
     - A block whose only live branch is in slot 1. A BTB unit case that
       trains a jump into slot 0 ahead of a branch would reach it
   * - ``knp_itlb``
     - 98.1%
     - 100%
     - Lines 139 to 141, not examined, because the translation tests are
       written without reading the ITLB source

The run took 701 s on a shared machine, nearly all of it in building the
twelve binaries with coverage, and the tests themselves take a few seconds
each. ``make check`` runs it alongside the other targets.
Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of
the tree and runs the row's test, which must fail. A row whose eighth column
starts with ``equivalent:`` is proved equivalent with eqy instead
(``dv/mutants/equiv``), and one that starts with ``waived:`` gives the
reason for its waiver. A survivor listed in ``dv/known_failures`` as
``mutant-Mnn`` is reported as known. ``dv/mutants/locate`` finds a line that
edits above it have moved.

Rows M31 to M40 cover the micro-op cache, the perceptron, the indirect
predictor and return address stack, the ITLB, the PMP and the prefetcher.
They were drawn once from the repository root with seed ``knp-units-2``:

.. code-block:: sh

   dv/mutants/draw 10 knp-units-2 rtl/uc/knp_uc.sv:top_smoke \
     rtl/uc/knp_uc_array.sv:top_smoke rtl/uc/knp_uc_build.sv:top_fusion \
     rtl/uc/knp_uc_compact.sv:top_fusion rtl/uc/knp_uc_lookup.sv:top_straddle \
     rtl/uc/knp_uc_state.sv:top_fencei rtl/bpu/knp_perc.sv:top_perc_theta \
     rtl/bpu/knp_perc_pkg.sv:top_branches rtl/bpu/knp_ind.sv:ind \
     rtl/bpu/knp_ind_pkg.sv:ind rtl/bpu/knp_ind_table.sv:ind rtl/bpu/knp_ras.sv:ind \
     rtl/icache/knp_itlb.sv:top_sv48 rtl/icache/knp_pmp.sv:top_vm_perm \
     rtl/icache/knp_icache_pf.sv:icache

No line of the indirect predictor, the stack, the PMP or the prefetcher was
drawn. The table was committed before the first run. After that run the test
of M32, M33, M34, M35 and M40 was changed to one that catches the fault, and
``top_perc_flush`` and the ``uc_after_sfence`` cover point of ``top_sv48``
were added for M34 and M40. Each of those five was checked by running the
changed test on the mutated copy of its row, and every other row by
``ONLY="M31 ... M40" dv/mutants/run``. A full ``make mutants`` with the new
tests has not been run.

.. list-table:: Mutant rows M31 to M40
   :header-rows: 1
   :widths: 6 14 22 26 14 18

   * - Id
     - Unit
     - Line
     - Fault
     - Test
     - Result
   * - M31
     - ``knp_uc_state``
     - ``wr_free[w] = !valid_r[i_wr_set][w] || wr_alias_hit[w];``
     - ``||`` to ``&&``, no way counts as free at a line write
     - ``top_fencei``
     - survives, known failure
   * - M32
     - ``knp_uc_array``
     - ``assign tag_req = ... (i_sweep_parity == 1'(p)));``
     - ``==`` to ``!=``, the sweep reads the tag array of the other parity
     - ``top_vm_switch``
     - killed (``a_chain_whole``)
   * - M33
     - ``knp_uc``
     - ``c2_valid_r <= 1'b1;``
     - ``1'b1`` to ``1'b0``, a hit that waits in C2 is dropped
     - ``top_traps``
     - killed (watchdog)
   * - M34
     - ``knp_perc``
     - ``if (!i_rst_n || i_flush) begin``
     - ``||`` to ``&&``, reset and flush leave the training engine's state
     - ``top_perc_flush``
     - killed (row write check of the perceptron model)
   * - M35
     - ``knp_uc_lookup``
     - ``assign use1 = full0 && chain_ok[1];``
     - ``&&`` to ``||``, the second window is used after a short first line
     - ``top_branches``
     - killed (stream mismatch)
   * - M36
     - ``knp_uc_compact``
     - ``o_uop[lane].pc_bad = 1'b0;``
     - ``1'b0`` to ``1'b1``
     - ``top_fusion``
     - survives, known failure
   * - M37
     - ``knp_uc``
     - ``assign c2_set[1] = c2_set[0] + 1'b1;``
     - ``1'b1`` to ``1'b0``, the second window takes the first's valid bits
     - ``top_smoke``
     - killed (``a_one_way_per_position``)
   * - M38
     - ``knp_itlb``
     - ``if (i_ptw_resp.size == PAGE_512G) begin``
     - ``==`` to ``!=``, every other leaf is installed as a split 1 GiB entry
     - ``top_sv48``
     - killed
   * - M39
     - ``knp_uc_build``
     - ``((line1 == i_evict_set) && ...``
     - ``==`` to ``!=``, evictions of the second window's line are missed
     - ``top_fusion``
     - survives, known failure
   * - M40
     - ``knp_uc_state``
     - ``sweep_set_r <= sweep_set_r + 1'b1;``
     - ``1'b1`` to ``1'b0``, the SFENCE.VMA sweep never ends
     - ``top_sv48``
     - killed (``uc_after_sfence`` cover point)

The three survivors change no delivered micro-op. M31 changes only which
lines are replaced. M36 sets ``pc_bad``, which makes the queue take the upper
PC bits from the predictor, and those equal the extension of the VA whenever
the micro-op cache serves a block, because it never serves a bad one. eqy
cannot prove this on ``knp_uc_compact`` alone, whose output differs. M39 loses
the inclusion entry of a line built from an I-cache line that was evicted
after the fetch, and the line still holds the code that was fetched. Before
choosing known failures, M31 was also run against ``top_perf``,
``top_stream`` and ``top_branches``, M36 against ``top_sv48``, ``top_sv39``
and ``top_noncanon``, and M39 against ``top_fencei``, ``top_stream`` and
``top_branches``. All of them passed.

Not covered
-----------

* The walker model itself is not checked by any run, and the page-fault
  variant of DR-2 is not run. ``top_vm_walk`` shows a dropped walk answer
  only through the delivered code, so a design that dropped the answer but
  also dropped a later one would pass as long as the retry succeeds.
* That an SFENCE.VMA for one ASID keeps the entries of other ASIDs. The
  trace shows only that every fetch is translated correctly, and spared
  entries are seen only in the walk count, which has no expected value.
* An NA4 PMP entry (SR-5). Spike turns an NA4 write into NAPOT when the
  granule is above 4 bytes, so its trace never carries NA4.
* A superpage leaf with A = 0 or beyond 48 bits of PA, and a walker access
  fault at the last level. ``top_vm_fault`` takes these faults on 4 KiB
  leaves and on table pointers only.
* Paged translation beyond ``top_sv39``. No test switches privilege or
  ``satp`` during a run, and the back-end model does not yet send the
  ``CAUSE_CSR`` redirect that the interface specifies for MRET, SRET and CSR
  writes. Sv48, 2 MiB pages, U-mode, the permission
  checks, PMP denial, ASIDs and SFENCE.VMA with translation on are not
  exercised (DR-11, DR-12). DR-10 is run in Bare mode only, by
  ``top_uc_sfence``. SFENCE.VMA reaches the ITLB only as a
  redirect (DR-11, DR-12, the page-fault variant of
  DR-2 and the faulting second page of a straddler). The walker model itself
  is not checked by any run.
* Interrupts with a handler. An injected interrupt returns to the
  interrupted instruction at once.
* A redirect in the cycle of a fill's last beat is required in
  ``top_fencei`` and ``top_axi_error``, but whether the fill belongs to a
  squashed block is not visible at the ports.
* The effect of ``CTRL`` and ``THETA`` on prediction. Only the register
  values are checked, and the stream is checked as in every test while
  ``CTRL`` takes other values. ``MISP_OTHER`` stays 0 in ``top_regs``
  because direct jumps that miss the BTB are redirected at predecode.
* The high word of a counter past 2^32. Every counter stays far below it,
  so the shared shadow of the high word is only ever seen holding 0.
* ``UC_MISS`` and ``ITLB_MISS``, and an exact ``IC_MISS``. The effect of
  the ``UC`` flush is checked by the micro-op cache model, not through the
  counters.
* Reset in the middle of an APB transfer whose setup phase came out of
  reset, and APB accesses in the cycle of a redirect during the quiet
  window.
* Non-canonical targets under Sv39 and Sv48 (page-fault micro-ops). Whether
  the front end ever predicts a target with bits 63:48 set is not observed.
  Spike maps its boot ROM at 0x1000, so a representable twin of
  0x1234_0000_0000_1000 is not a fault there, and ``top_noncanon`` pairs
  0x1234_0000_4000_1000 with 0x4000_1000 instead.
* The micro-op cache. ``src_uc`` is counted but not checked, and the
  figures for micro-op cache throughput (7.0 micro-ops per cycle) and
  redirect latency on a micro-op cache hit (4 cycles) are not measured.
* The perceptron. Its sums and training are not compared with a model in
  this revision. ``top_copy40`` and ``top_copy40_fixed`` measure the copy-40
  accuracy, and the random variant misses the 0.99 target.
* The copy-40 accuracy target of the perceptron. ``top_branches`` checks
  that every branch is delivered and redirected correctly, and the
  perceptron model checks its arithmetic, not its accuracy.
* Prediction quality outside the return tests. Mispredict counts are
  reported but have no limit.
* A wrong path that changes a return-address stack entry below its
  checkpoint. The programs are built so that such a path writes the address
  that was there, and a return that mispredicts for this reason would fail
  the stack-right check. Wrong paths of S2, S3 and predecode overrides are
  not seen by the back end and mark no entry unsure.
* The cycle of a micro-op cache lookup. The model bounds it by the last
  redirect and by the 3 groups that can be past the lookup, so a hit on an
  evicted or flushed line is accepted in any of the next 3 groups that leave
  the cache. A line build cancelled by an APB flush or an eviction is seen
  only when its line is written anyway.
* The L0 miss of ``top_uc_redirect_l0off`` comes from ``CTRL``, and the S2
  correction is not observed. Predictor-RAM training cycles in the loop
  kernels (DR-3) are not counted.
* A collision of a redirect with a squashed block's build is inferred from
  the decoder flush and the build latency seen on other lines, because a
  cancelled build writes nothing.
* The perceptron. Its sums and training are not compared with a model, and
  the copy-40 accuracy target is not measured. ``top_branches`` checks only
  that every branch is delivered and redirected correctly.
* Prediction quality. Mispredict counts are reported but have no limit.
* Which beat an AR request starts at, and whether a fill is discarded after
  FENCE.I, are seen only through the delivered micro-ops.
* The commit record of the block holding the store to ``tohost``.
* WFI, and CSR side effects on fetch other than privilege, ``satp`` and the
  PMP.

Planned tests
-------------

These cases are specified but wait for units that are not built.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - Two address spaces with different code at one virtual address. The BTB,
       trained by one, predicts a taken branch at a non-branch of the other,
       whose micro-op cache line covers the window (SR-1)
     - A program that switches ASID with ``CAUSE_CSR`` redirects and runs both
       code images from the micro-op cache. The back-end model already fails a
       non-CFI micro-op whose implied next PC is wrong
   * - The S3 perceptron override of the first block after a redirect, on the
       micro-op cache and the I-cache paths (SR-4)
     - The redirect-latency measurement with a cold L0 and a perceptron that
       disagrees with the bimodal hint
   * - A PMP region narrower than the 64-byte granule (SR-5)
     - An NA4 entry that must act as OFF, once the back-end model can write
       ``pmpcfg`` without Spike, which turns NA4 into NAPOT at this granule
   * - Two SFENCE.VMA of different scope within one sweep (DR-10), and the
       translation-mode switch of DR-12 run from the micro-op cache
     - Programs for the micro-op cache once it exists
     - Spike configured with the same granule (G = 4), an NA4 entry that must
       act as OFF, and a TOR boundary inside a line
   * - An Sv48 512 GiB leaf split in two (DR-11)
     - A program that remaps a level-3 leaf touched in two 1 GiB regions,
       once the ITLB is built
   * - Two address spaces that map one virtual address to different code,
       both hot in the micro-op cache, and SFENCE.VMA for one ASID only
     - A program that switches ASID with ``CAUSE_CSR`` redirects under Sv39.
       The model must keep the other ASID's lines valid, and the back end
       checks that each address space runs its own code
   * - A switch from Bare to Sv39 without SFENCE.VMA, with the same virtual
       address mapped to different code (DR-12)
     - A program that runs the window in Bare mode, writes ``satp`` and runs
       it again translated. Lines and ITLB entries of the Bare run must not
       hit
