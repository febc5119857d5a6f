Interface specification
=======================

``knp_ifu`` is the instruction front end of an 8-wide RV64GC core. It predicts
fetch blocks, fetches them over an AXI4 read port, decodes them and delivers
up to 8 micro-ops per cycle to the back end. The back end returns redirects
and commit records. This document specifies everything visible at the ports
of ``knp_ifu``. Types are defined in the packages ``knp_pkg`` and
``knp_uop_pkg``, and the micro-op format is specified in the micro-op format
document.

There is one clock and one reset. Every port is synchronous to the rising
edge of ``i_clk``.

Clock, reset and boot
---------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Description
   * - ``i_clk``
     - 1
     - in
     - Core clock, 384 MHz
   * - ``i_rst_n``
     - 1
     - in
     - Synchronous reset, active low
   * - ``i_boot_addr``
     - 64
     - in
     - First fetch address after reset. Must be stable while ``i_rst_n`` is
       low and in the first cycle after it

``i_rst_n`` is sampled on the clock edge, so the block is in reset in every
cycle in which it is sampled low. The AXI slave, the page-table walker and the
back end are reset together with the block. While the block is in reset no
transfer completes on any port: ``o_uop_valid``, ``o_axi_arvalid`` and
``o_ptw_req_valid`` are low, and ``o_axi_rready``, ``o_commit_ready`` and
``o_apb_pready`` are low. Redirects and commit records sent during reset are
ignored.

Reset clears the FTQ (its pointers restart at index 0), the micro-op queue,
the MSHRs and the valid bits of the I-cache, the ITLB and the micro-op cache.
The predictor tables are cleared by a sweep of 1,024 cycles that starts when
reset ends. During the sweep the front end fetches and predicts fall-through,
so the first block after reset is fetched at ``i_boot_addr`` in the first
cycle after reset. An AXI read request can therefore appear in the first
cycle after reset. Every input may be driven in the first cycle after reset.

Back-end redirect
-----------------

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Description
   * - ``i_redirect_valid``
     - 1
     - in
     - A redirect this cycle. There is no ready, and at most one redirect is
       sent per cycle
   * - ``i_redirect``
     - ``knp_redirect_t``
     - in
     - Redirect record, below

.. list-table:: ``knp_redirect_t``
   :header-rows: 1

   * - Field
     - Width
     - Description
   * - ``cause``
     - 3
     - ``CAUSE_MISPREDICT`` (0), ``CAUSE_EXCEPTION`` (1), ``CAUSE_INTERRUPT``
       (2), ``CAUSE_FENCE_I`` (3), ``CAUSE_SFENCE_VMA`` (4), ``CAUSE_CSR`` (5)
   * - ``ftq_idx``
     - 5
     - FTQ index of the redirecting instruction, copied from its micro-op
   * - ``ofs``
     - 5
     - Parcel offset of the redirecting instruction, copied from its
       micro-op's ``ofs`` field
   * - ``keep``
     - 1
     - 1 for mispredict, FENCE.I, SFENCE.VMA and CSR: the redirecting
       instruction is kept. 0 for exceptions and interrupts: it is not
   * - ``target``
     - 64
     - Address of the next instruction to fetch
   * - ``taken``
     - 1
     - Mispredict only: the actual direction of the redirecting control-flow
       instruction
   * - ``cfi``
     - 3
     - Mispredict only: the type of the redirecting instruction
       (``knp_cfi_e``)
   * - ``asid_valid``, ``asid``
     - 1, 16
     - SFENCE.VMA only: the fence names one address space
   * - ``addr_valid``, ``addr``
     - 1, 64
     - SFENCE.VMA only: the fence names one virtual address

The redirect names the redirecting instruction by FTQ index and offset. The
offset is the start-relative parcel offset of the last parcel of the micro-op
that carries the instruction, which is the second instruction of a fused pair.
The back end returns the micro-op's ``ofs`` unchanged and never computes an
offset from a PC.

With ``keep`` set, the named entry is cut after the named instruction and the
instruction's own effect on the branch history and the return-address stack is
applied. With ``keep`` clear, the entry is cut before it, possibly to empty,
and nothing of it is applied. In both cases every younger FTQ entry and every
micro-op in flight or in the micro-op queue is dropped, and fetch restarts at
``target`` in the same cycle. Micro-ops offered at the output in the redirect
cycle may still be accepted by the back end, which discards them. From the
next cycle on no micro-op fetched before the redirect is offered.

An instruction that changes the privilege, ``satp`` or the PMP (MRET, SRET
or a CSR write) commits and is followed by a redirect with cause
``CAUSE_CSR``, ``keep`` set, ``cfi`` ``CFI_NONE`` and ``target`` the next
instruction under the new state, which ``i_csr`` carries from that cycle on.

A mispredict redirect must name a control-flow instruction. ``cfi`` uses the
RISC-V return-address hints (``x1`` and ``x5`` are link registers):

.. list-table:: ``knp_cfi_e``
   :header-rows: 1

   * - Value
     - Name
     - Instructions
   * - 0
     - ``CFI_NONE``
     - not a control-flow instruction
   * - 1
     - ``CFI_BRANCH``
     - conditional branches
   * - 2
     - ``CFI_JUMP``
     - JAL and C.J without a link destination
   * - 3
     - ``CFI_CALL``
     - JAL with a link destination
   * - 4
     - ``CFI_JUMP_IND``
     - JALR, C.JR and C.JALR that are neither calls nor returns
   * - 5
     - ``CFI_CALL_IND``
     - JALR and C.JALR with a link destination
   * - 6
     - ``CFI_RET``
     - JALR and C.JR with a link source and no link destination

The redirect target is a 64-bit address. Internally a PC has 48 bits. A target
that is not canonical for the current translation mode (Sv39 or Sv48), or that
has bits 63:48 set in Bare mode or M-mode, fetches nothing and gives a fault
micro-op whose PC carries the full 64-bit target.

Commit records
--------------

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Description
   * - ``i_commit_valid``
     - 1
     - in
     - A commit record is offered
   * - ``o_commit_ready``
     - 1
     - out
     - The record is taken when both are high
   * - ``i_commit``
     - ``knp_commit_t``
     - in
     - Commit record, below

.. list-table:: ``knp_commit_t``
   :header-rows: 1

   * - Field
     - Width
     - Description
   * - ``ftq_idx``
     - 5
     - FTQ index of the block
   * - ``empty``
     - 1
     - The block was cut to empty by a redirect with ``keep`` clear at its
       first instruction. Such a record trains nothing
   * - ``last_ofs``
     - 5
     - ``ofs`` of the block's last committed micro-op
   * - ``taken``
     - 1
     - The block ends with a committed taken control-flow instruction
   * - ``taken_ofs``
     - 5
     - ``ofs`` of that instruction's micro-op
   * - ``cfi``
     - 3
     - Its type
   * - ``target``
     - 64
     - Its target

Redirects can arrive in any age order. An out-of-order back end often
resolves a wrong-path branch before an older branch that it depends on, so a
redirect for a younger instruction can be followed, one or a few cycles
later, by a redirect for an older one, in an older entry or earlier in the
same entry. Each redirect takes effect as described above when it arrives.
The later one cuts its own entry and drops every younger entry, including the
entry of the earlier redirect and every block predicted from its target, or
cuts the same entry again at the earlier instruction.

The back end sends exactly one commit record for every block that it
received micro-ops from and that survives every redirect, in FTQ order. A
block survives when no redirect for an older entry dropped it. The record is
sent after the block's last surviving instruction has committed and after
every redirect that names the block. Because retirement is in order, this is
also after every older instruction has resolved, so no redirect that could
still drop the block is outstanding. A block that a redirect named and a
later redirect for an older entry dropped is owed no record. The front end
frees its entry with the drop, and the predictors are never trained from it.
A block that is cut to empty gets a record with ``empty`` set. ``i_commit_valid`` and
``i_commit`` are held until ``o_commit_ready``. The front end frees the entry
and trains the predictors from the record.

``o_commit_ready`` is high in every cycle out of reset except during the
predictor sweep of 1,024 cycles that follows reset or ``FLUSH.PRED``, so the
back end can commit one block in every cycle. Training that cannot be queued
is dropped and counted (``DROP_BTB``, ``DROP_PERC`` and ``DROP_IND`` in the
register map), never held. During the sweep ``o_commit_ready`` is low for
every record that is not ``empty`` while the perceptron's training queue is
full. Because that is computed from the record, ``o_commit_ready`` depends on
``i_commit`` in the same cycle, and a back end must not wait for it before
driving the record. The rule is checked by an assertion in ``knp_ifu``.

A commit stall does not delay a redirect. While commit has stalled with
every FTQ entry live, a back-end redirect still finds an entry for its target
in the cycle it arrives, and the redirect latencies of the specification
hold. The one exception is a redirect that names the first block fetched
after an earlier redirect while the 32nd entry was the only free one. Its
target waits for the next commit record.

A commit record and a redirect can arrive in the same cycle. When they name
different entries both take effect. The back end never sends a commit record
for the entry named by a redirect in the same cycle, because the record must
follow the redirect. A redirect or commit record that names an entry that is
not live is a protocol violation and is caught by an assertion.

CSR state
---------

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Description
   * - ``i_csr``
     - ``knp_csr_t``
     - in
     - Privilege and translation state

.. list-table:: ``knp_csr_t``
   :header-rows: 1

   * - Field
     - Width
     - Description
   * - ``priv``
     - 2
     - Current privilege: 0 user, 1 supervisor, 3 machine
   * - ``satp_mode``
     - 4
     - 0 Bare, 8 Sv39, 9 Sv48
   * - ``asid``
     - 16
     - Current address space
   * - ``satp_ppn``
     - 44
     - Root page table
   * - ``pmpcfg``
     - 16 x 8
     - PMP configuration, entry 0 in the low byte
   * - ``pmpaddr``
     - 16 x 54
     - PMP addresses

The CSR state changes only in the cycle of a redirect (normally one with
cause ``CAUSE_CSR``, or a trap), so every block is fetched under one state. Translation applies when ``priv`` is below 3 and
``satp_mode`` is not Bare. The PMP granule is 64 bytes (G = 4): the back end
implements ``pmpaddr`` so that the low bits read as the ISA manual specifies
for that granule, and NA4 cannot be selected. A ``pmpcfg`` entry with A set
to NA4 is treated as OFF.

Micro-op output
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Description
   * - ``o_uop_valid``
     - 1
     - out
     - A group of micro-ops is offered. Equals ``o_uop_lane_valid[0]``
   * - ``o_uop_lane_valid``
     - 8
     - out
     - Valid lanes of the group, contiguous from lane 0
   * - ``o_uop``
     - 8 x ``knp_uop_out_t``
     - out
     - The micro-ops, oldest in lane 0
   * - ``i_uop_ready``
     - 1
     - in
     - The back end takes every valid lane when ``o_uop_valid`` and
       ``i_uop_ready`` are both high

.. list-table:: ``knp_uop_out_t``
   :header-rows: 1

   * - Field
     - Width
     - Description
   * - ``op``
     - ``knp_op_t``
     - The decoded operation
   * - ``pc``
     - 64
     - Address of the micro-op's first parcel
   * - ``ftq_idx``
     - 5
     - FTQ index of its block
   * - ``ofs``
     - 5
     - Start-relative parcel offset of its last parcel
   * - ``src_uc``
     - 1
     - Delivered from the micro-op cache (1) or the decoder (0)
   * - ``pred_taken``
     - 1
     - The micro-op ends its block with a control-flow instruction that was
       predicted taken
   * - ``pred_target``
     - 64
     - The predicted target when ``pred_taken`` is set, otherwise 0

Micro-ops leave in program order. A block's micro-ops carry one FTQ index and
strictly increasing ``ofs``. A block ends at a predicted-taken control-flow
instruction, at its fall-through end (parcel 15, 16 after a straddler, or the
last parcel before a 4 KiB page end), at a fault micro-op, or, not taken,
where the S3 override reversed its predicted-taken end. The PC is a 48-bit
address extended to 64 bits: sign-extended from bit 47 when translation
applies, zero-extended otherwise, and for a fault micro-op raised at an
unrepresentable redirect target, the target's own bits 63:48. A group is held
stable while ``o_uop_valid`` is high and ``i_uop_ready`` is low, until a
redirect arrives. The front end never offers a micro-op whose block prediction
is not final, so no micro-op is taken back except by a back-end redirect.

The implied next PC of a micro-op is ``pred_target`` when ``pred_taken`` is
set, otherwise the address after its last parcel. When the next micro-op on
the correct path has a different PC, the back end must redirect from a
control-flow instruction. A non-control-flow micro-op never has
``pred_taken`` set.

Fetch faults reach the back end as ``CLS_FAULT`` micro-ops. Nothing of the
block after a fault micro-op is delivered, and the front end fetches nothing
more until the next redirect. Blocks fetched before the fault may still be
delivered after it, and the back end discards them with the fault's redirect.

.. list-table:: Fetch faults
   :header-rows: 1

   * - Condition
     - Micro-op
   * - Page fault from the walker, X, A or U check, non-canonical address
     - ``CLS_FAULT`` with ``op`` 12
   * - Walker access fault, PMP denial, physical address beyond 48 bits, AXI
       error response
     - ``CLS_FAULT`` with ``op`` 1
   * - A 32-bit instruction whose upper parcel faults while its lower parcel
       does not
     - As above with ``imm[0]`` set; the faulting address is ``pc + 2``
   * - Illegal encoding
     - ``CLS_ILLEGAL`` with the raw bits

AXI4 read master
----------------

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Description
   * - ``o_axi_arvalid``, ``i_axi_arready``
     - 1, 1
     - out, in
     - Read address handshake
   * - ``o_axi_araddr``
     - 48
     - out
     - Address of the first beat, 16-byte aligned
   * - ``o_axi_arid``
     - 3
     - out
     - MSHR index
   * - ``o_axi_arlen``
     - 8
     - out
     - Always 3 (four beats)
   * - ``o_axi_arsize``
     - 3
     - out
     - Always 4 (16 bytes)
   * - ``o_axi_arburst``
     - 2
     - out
     - Always WRAP (2)
   * - ``o_axi_arprot``
     - 3
     - out
     - Always 3'b100 (instruction, secure, unprivileged)
   * - ``i_axi_rvalid``, ``o_axi_rready``
     - 1, 1
     - in, out
     - Read data handshake
   * - ``i_axi_rdata``
     - 128
     - in
     - Read data
   * - ``i_axi_rid``
     - 3
     - in
     - ID of the burst
   * - ``i_axi_rresp``
     - 2
     - in
     - OKAY (0), or an error
   * - ``i_axi_rlast``
     - 1
     - in
     - Last beat of the burst

Every request reads one 64-byte line as a wrapping burst that starts at the
beat holding the first needed parcel. At most one burst per ID is
outstanding, so at most 8 in all. ``o_axi_arvalid`` stays high with stable
address and ID until ``i_axi_arready``. ``o_axi_rready`` is high in every
cycle out of reset. Beats of different IDs may interleave, and the beats of
one ID arrive in burst order. An error response on any beat leaves the line
out of the cache and gives the waiting block an access fault. A line's data
is never written into the cache when a FENCE.I or an I-cache flush happened
after its request. Its ID stays busy until its last beat.

Page-table walker
-----------------

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Description
   * - ``o_ptw_req_valid``, ``i_ptw_req_ready``
     - 1, 1
     - out, in
     - Walk request handshake
   * - ``o_ptw_req``
     - ``knp_ptw_req_t``
     - out
     - ``vpn`` (VA[47:12]), ``mode``, ``asid``, ``root_ppn``
   * - ``i_ptw_resp_valid``
     - 1
     - in
     - Walk response, always accepted
   * - ``i_ptw_resp``
     - ``knp_ptw_resp_t``
     - in
     - Leaf ``ppn``, ``size`` (4 KiB, 2 MiB, 1 GiB, 512 GiB), permission
       bits ``r w x u g a d``, ``page_fault``, ``access_fault``

One walk is outstanding at a time. A response arrives one or more cycles after
the request is taken. The walker returns the leaf as found; the front end
applies the execute, user and accessed checks itself. A response to a request
taken before an SFENCE.VMA is dropped and the walk is retried.

APB
---

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Description
   * - ``i_apb_psel``, ``i_apb_penable``, ``i_apb_pwrite``
     - 1 each
     - in
     - APB control
   * - ``i_apb_paddr``
     - 12
     - in
     - Byte address
   * - ``i_apb_pwdata``
     - 32
     - in
     - Write data
   * - ``o_apb_prdata``
     - 32
     - out
     - Read data
   * - ``o_apb_pready``
     - 1
     - out
     - High in the access phase out of reset (no wait states)
   * - ``o_apb_pslverr``
     - 1
     - out
     - Error for an unmapped or unaligned address and for a write to a
       read-only register

The registers are specified in the register map document.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Redirect and commit record for the same entry in one cycle
     - Not allowed; caught by an assertion. A commit record for an older
       entry in the redirect cycle is taken normally
   * - Redirect for an older instruction 1 to 4 cycles after a redirect for
       a younger one
     - Both take effect in their own cycles. The older one cuts its entry
       (again, when both name the same entry) and drops the younger one's
       entry with everything predicted and fetched from its target. The
       first micro-op of the older one's target meets the latency limits
       measured from the older redirect
   * - Redirect in the same cycle as a fill return (last beat) for a squashed
       block
     - The line is installed, the MSHR is freed and the squashed block is
       dropped. The redirect target fetches from the new line if it needs it
   * - FENCE.I with fills in flight
     - Every I-cache line and every micro-op cache line is invalid from the
       next cycle. In-flight fills complete on AXI and are discarded. A new
       miss to one of their lines allocates another MSHR
   * - FENCE.I with a micro-op cache line build in flight
     - The build is cancelled and its line is never written
   * - Second SFENCE.VMA while the micro-op cache sweep of the first is
       running
     - The sweep restarts at set 0. Its scope is the common ASID when both
       fences name the same ASID, and every line otherwise
   * - APB flush of the micro-op cache or I-cache in mid-traffic
     - Same invalidation as FENCE.I for that cache, without a redirect. Blocks
       already past the cache lookup are delivered. The I-cache flush also
       invalidates the micro-op cache, which is inclusive of the I-cache
   * - APB predictor flush in mid-traffic
     - The predictor tables are swept for 1,024 cycles. The blocks predicted
       during the sweep fall through. Commit training waits for the sweep
   * - Redirect while a walk is outstanding
     - The walk completes and its result is installed unless an SFENCE.VMA
       intervened
   * - Two AXI bursts with beats in the same cycle
     - Impossible on one R channel; beats of different IDs interleave in any
       order
