Decoder
=======

The decoder ``knp_dec`` turns one aligner group of up to six instructions of
one fetch block into up to six micro-ops per cycle. Each lane has its own
``knp_dec_inst``, which decodes the word as a 32-bit instruction and, in
parallel, as a compressed one with ``knp_dec_rvc``, each into a ``knp_op_t`` as
described in the micro-op format. Bits 1:0 of the word then select one of the
two. Fused pairs marked by the aligner are merged into one micro-op, the holes
they leave are closed, and the group is written into a single output register.

Pipeline
--------

Decode, fusion and compaction are combinational from ``i_grp``, and the
result is registered once, so a group reaches ``o_uop`` one cycle after it is
accepted. The aligner output is itself registered, so the path through the
decoder is one full cycle.

The output register follows the usual valid/ready rules. A group is accepted
when ``i_grp_valid`` and ``o_grp_ready`` are both high, and ``o_grp_ready`` is
high when the register is empty or is being emptied in the same cycle
(``!valid || i_ready``), and never during reset. A held group and its payload
stay unchanged until ``i_ready`` is seen.

A flush drops every group for which ``flush_hits_split(i_flush, i_squash, ptr)`` is true. An
incoming group that the flush hits is accepted and discarded. A held group
that the flush hits is removed, and ``o_valid`` is already low in the flush
cycle, so a flushed group is never handed on.

``o_lane_valid`` holds the lanes of the output register and is read only
while ``o_valid`` is high, so it carries no flush mask and no path from
``i_flush``. ``o_unmasked_valid`` and ``o_unmasked_lane_valid`` show the
output register without the flush mask. ``o_unmasked_valid`` differs from
``o_valid`` only in a cycle in which the flush hits the held group, whose
pointer is then on ``o_uop[0].ptr``. The micro-op queue takes them, because it discards a group
that the flush hits, and so the decoder's flush compare stays off the queue's
write path.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``i_grp_valid``, ``i_grp``, ``o_grp_ready``
     - in, in, out
     - Aligner group (``knp_align_grp_t``)
   * - ``i_flush``
     - in
     - Pipeline flush (``knp_flush_t``)
   * - ``i_squash``
     - in
     - The FTQ's registered override squash (``knp_flush_t``). It must equal
       ``i_flush`` unless ``i_flush`` is a valid flush with ``all`` set. The
       pointer compares of the flush read it, so the back-end redirect
       pointer stays off them
   * - ``o_valid``
     - out
     - A decoded group is presented
   * - ``o_lane_valid``
     - out
     - Valid micro-op lanes, contiguous from lane 0, read while ``o_valid``
   * - ``o_uop``
     - out
     - Micro-ops (``knp_uop_t``), lane 0 first in program order
   * - ``o_last``
     - out
     - The group ends its block
   * - ``i_ready``
     - in
     - The micro-op queue takes the group
   * - ``o_unmasked_valid``, ``o_unmasked_lane_valid``
     - out
     - ``o_valid`` before the flush mask, and the lanes while the register is full

Micro-op fields
---------------

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``pc``
     - ``start + 2 * first_ofs`` of the first instruction, 48 bits
   * - ``pc_bad``
     - The group's ``bad`` flag
   * - ``ptr``
     - The group's FTQ pointer
   * - ``ofs``
     - ``first_ofs + npar``, the last parcel of the micro-op
   * - ``src_uc``
     - 0
   * - ``pred_taken``
     - ``pred_taken`` of the last instruction of the micro-op
   * - ``pred_target``
     - The group's ``pred_target`` when ``pred_taken`` is set, otherwise 0

Compressed decode
-----------------

``knp_dec_rvc`` decodes every RV64C encoding straight into the micro-op of the
32-bit instruction that the ISA manual names as its expansion. The result is
identical to the decode of that 32-bit form except for ``npar``. The compressed
decoder sits beside the 32-bit decoder rather than in front of it, to shorten
the path from the group, which arrives late in the cycle, into the output
register. The 32-bit decoder reads opcode bits 6:2 only and takes bits 1:0 as 11,
and its result is discarded for a compressed parcel. HINT encodings (C.NOP
with a nonzero immediate, C.ADDI with a zero immediate, C.LI, C.LUI, C.MV and
C.ADD with ``rd`` 0, C.SLLI with ``rd`` 0, and the shifts with a zero shift
amount) are legal and decode like their base instruction, with ``x0`` kept as
a register.

A reserved compressed encoding gives ``CLS_ILLEGAL`` with the 16 bits of the
parcel in ``imm`` and bits 31:16 zero, whatever the upper half of ``i_raw``
holds.

Legality rules
--------------

The rules below settle cases that the micro-op format leaves open, following
the ISA manual.

* FMV.X.W, FMV.X.D, FCLASS, FMV.W.X and FMV.D.X require ``rs2`` 0, like the
  other fixed selector fields of OP-FP.
* Rounding modes 5 and 6 are illegal on every FCVT, including the exact
  conversions FCVT.D.S, FCVT.D.W and FCVT.D.WU. Rounding mode 7 (dynamic) is
  legal, because the back end checks ``frm``.
* FENCE accepts every ``fm``, predecessor and successor value, and FENCE.I
  every immediate. Neither names a register.
* In SYSTEM with ``funct3`` 0, only ECALL, EBREAK, SRET, MRET and WFI with
  every other field zero, and SFENCE.VMA with ``rd`` 0, are legal. URET, DRET
  and the hypervisor fences are illegal.
* Every CSR number is legal. Whether the CSR exists or may be written is the
  back end's check.
* LR requires ``rs2`` 0. The ``aq`` and ``rl`` bits may take any value.

Fusion
------

The aligner decides the pairs, with ``fuse_key`` and ``fuse_pair`` of
``knp_uop_pkg`` and the same-window rule, and marks the first lane of each
pair with ``fuse_next``. The decoder recomputes ``fuse_pair`` on the two raw
words only to select the form of the fused micro-op.

.. list-table::
   :header-rows: 1

   * - Pair
     - Micro-op
   * - LUI + ADDI
     - ``CLS_ALU``, ``op`` 0, ``use_imm`` 1, ``rs1`` ``RF_NONE``,
       ``imm = {lui.imm[31:12], addi.imm[11:0]}``
   * - AUIPC + JALR
     - ``CLS_JUMP``, ``op`` 0, ``use_pc`` 1, ``rs1`` ``RF_NONE``,
       ``imm = {auipc.imm[31:12], jalr.imm[11:0]}``
   * - SLLI + SRLI
     - ``CLS_ALU``, ``op`` 5, ``use_imm`` 1, ``rs1`` of the SLLI,
       ``imm = {20'b0, slli.shamt, srli.shamt}``

Every fused micro-op writes ``rd`` of the first instruction in the integer
file, has ``rs2`` and ``rs3`` unused, ``fuse`` set to the pair and ``npar``
equal to the sum of both lengths in parcels minus one. Its PC is that of the
first instruction, its ``ofs`` and prediction fields those of the second.

The output micro-op of input lane ``i`` goes to lane ``i`` minus the number of
pairs that start before it, so valid output lanes stay contiguous from
lane 0.

Fault micro-ops
---------------

A lane with ``fault`` set becomes a ``CLS_FAULT`` micro-op whatever its raw
bits hold.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``op``
     - 12 for ``FAULT_PAGE``, 1 for ``FAULT_ACCESS``
   * - ``imm``
     - Bit 0 is ``fault_upper``, other bits 0
   * - ``npar``
     - 0, also when ``fault_upper`` is set
   * - other op fields
     - 0

Its ``ofs`` is therefore ``first_ofs``, and the back end finds the faulting
parcel from ``pc`` and ``imm[0]``.

Assertions
----------

The module checks that a held output group is stable until it is taken or
flushed, that input and output lanes are contiguous, that a fault lane does
not start a pair, that no pair starts in the last lane, and that every marked
pair is a fusable, adjacent, non-faulting pair in one window whose first
instruction is not predicted taken and whose second does not start another
pair. Two assertions check the unmasked outputs: they equal the masked ones
whenever ``o_valid`` is high, and a group that the mask removes has lane 0
valid and a pointer that the flush hits.
