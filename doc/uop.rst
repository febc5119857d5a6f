Micro-op format
===============

Every instruction that leaves the front end is one micro-op of type
``knp_op_t`` (package ``knp_uop_pkg``), except that an adjacent fusable pair
becomes one micro-op. The decoder, the micro-op cache, the queue and the
reference model use this one type. The decoder works on RV64GC with Zicsr and
Zifencei: RV64IMAFDC, every compressed encoding expanded to its 32-bit
equivalent before decoding.

A field that the class does not use is zero. A register field whose file
select is ``RF_NONE`` is zero.

Fields
------

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``cls``
     - 4
     - Class, see below
   * - ``op``
     - 5
     - Operation within the class
   * - ``word``
     - 1
     - 32-bit (W) variant: OP-32, OP-IMM-32, the ``.W`` AMOs
   * - ``use_pc``
     - 1
     - Operand A is the instruction's PC (AUIPC, JAL, fused AUIPC+JALR)
   * - ``use_imm``
     - 1
     - Operand B is ``imm`` (OP-IMM, OP-IMM-32, LUI, AUIPC, fused LUI+ADDI and
       SLLI+SRLI)
   * - ``rd_rf``, ``rd``
     - 2, 5
     - Destination file (``RF_NONE``, ``RF_INT``, ``RF_FP``) and index
   * - ``rs1_rf``, ``rs1``
     - 2, 5
     - First source
   * - ``rs2_rf``, ``rs2``
     - 2, 5
     - Second source
   * - ``rs3_rf``, ``rs3``
     - 2, 5
     - Third source (FMA only)
   * - ``rm``
     - 3
     - ``inst[14:12]`` of FP arithmetic, conversion, compare, sign-injection,
       min/max, move and class instructions
   * - ``fmt``
     - 2
     - ``inst[26:25]`` of OP-FP and FMA instructions (0 single, 1 double)
   * - ``imm``
     - 32
     - Immediate, per class below
   * - ``fuse``
     - 2
     - ``FUSE_NONE``, ``FUSE_LUI_ADDI``, ``FUSE_AUIPC_JALR``,
       ``FUSE_SLLI_SRLI``
   * - ``npar``
     - 2
     - Parcels covered by the micro-op, minus one (0 for one compressed
       instruction, 1 for one 32-bit instruction, up to 3 for a fused pair)

Register rules. Every register that the (expanded) instruction names as a
source or destination is given with its file, including ``x0``. A destination
``x0`` stays ``RF_INT`` with index 0. An instruction without a given register
field leaves that field ``RF_NONE``.

Immediates are sign-extended to 32 bits unless stated otherwise.

Classes
-------

.. list-table::
   :header-rows: 1

   * - Class
     - Instructions
     - ``op``
     - ``imm``
   * - ``CLS_ALU`` (0)
     - OP, OP-32 with ``funct7`` 0 or 0x20, OP-IMM, OP-IMM-32, LUI, AUIPC
     - ``{1'b0, alt, funct3}`` where ``alt`` is ``inst[30]`` for OP, OP-32,
       SRAI and SRAIW, and 0 otherwise. LUI and AUIPC use ``op`` 0 (add)
     - I-immediate; shift amount (``inst[25:20]``) for shifts; U-immediate
       (``inst[31:12] << 12``) for LUI and AUIPC. Register forms: 0
   * - ``CLS_MULDIV`` (1)
     - OP and OP-32 with ``funct7`` 1
     - ``{2'b00, funct3}``
     - 0
   * - ``CLS_BRANCH`` (2)
     - BEQ to BGEU
     - ``{2'b00, funct3}``
     - B-immediate
   * - ``CLS_JUMP`` (3)
     - JAL (``use_pc`` 1, no ``rs1``), JALR (``rs1`` integer)
     - 0
     - J-immediate or I-immediate
   * - ``CLS_LOAD`` (4)
     - LB to LWU, FLW, FLD (destination ``RF_FP``)
     - ``{2'b00, funct3}``
     - I-immediate
   * - ``CLS_STORE`` (5)
     - SB to SD, FSW, FSD (``rs2`` ``RF_FP``)
     - ``{2'b00, funct3}``
     - S-immediate
   * - ``CLS_AMO`` (6)
     - LR, SC and the AMOs, ``.W`` (``word`` 1) and ``.D``
     - ``funct5``
     - ``{30'b0, aq, rl}``. LR has no ``rs2``
   * - ``CLS_CSR`` (7)
     - CSRRW to CSRRCI
     - ``{2'b00, funct3}``
     - ``{15'b0, uimm, csr}``: CSR number in bits 11:0, and for the immediate
       forms the 5-bit ``uimm`` in bits 16:12 with ``rs1`` ``RF_NONE``
   * - ``CLS_FENCE`` (8)
     - FENCE (``op`` 0), FENCE.I (``op`` 1)
     - 0 or 1
     - FENCE: ``inst[31:20]`` zero-extended. FENCE.I: 0. No registers
   * - ``CLS_SYSTEM`` (9)
     - ECALL 0, EBREAK 1, SRET 2, MRET 3, WFI 4, SFENCE.VMA 5
     - as listed
     - 0. SFENCE.VMA has integer ``rs1`` and ``rs2``
   * - ``CLS_FPU`` (10)
     - OP-FP
     - ``funct5`` (``inst[31:27]``)
     - ``inst[24:20]`` zero-extended for FSQRT, FCVT, FMV and FCLASS, whose
       ``rs2`` is then ``RF_NONE``; otherwise 0
   * - ``CLS_FMA`` (11)
     - FMADD, FMSUB, FNMSUB, FNMADD
     - ``{3'b000, opcode[3:2]}``
     - 0. ``rs1``, ``rs2``, ``rs3`` and ``rd`` are ``RF_FP``
   * - ``CLS_ILLEGAL`` (12)
     - Any encoding that is not an RV64GC instruction
     - 0
     - Raw instruction bits (a compressed one zero-extended from 16 bits)
   * - ``CLS_FAULT`` (13)
     - Fetch fault at the instruction
     - Exception code: 1 (access fault) or 12 (page fault)
     - Bit 0: the fault is in the upper parcel of a 32-bit instruction whose
       lower parcel was fetched. Other bits 0. ``npar`` is 0, and the
       micro-op's ``ofs`` is the offset of the instruction's first parcel

OP-FP register files follow the ISA: FADD to FDIV, FSGNJ, FMIN and FMAX,
FSQRT and FCVT.S.D/FCVT.D.S read and write ``RF_FP``. FEQ, FLT, FLE,
FCLASS, FMV.X.W/D and FCVT to integer write ``RF_INT`` from ``RF_FP``
sources. FCVT from integer and FMV.W/D.X write ``RF_FP`` from an
``RF_INT`` source.

Legality
--------

An encoding is illegal when it is not an instruction of RV64GC as the ISA
manual defines it. In particular:

* Reserved compressed encodings: the all-zero parcel, C.ADDI4SPN with a zero
  immediate, C.LWSP and C.LDSP with ``rd`` 0, C.LUI and C.ADDI16SP with a zero
  immediate, C.JR with ``rs1`` 0, C.ADDIW with ``rd`` 0, and the reserved
  entries of the CA and quadrant-0 and -2 tables. HINT encodings are legal and
  decode as their base instruction.
* RV32-only encodings (C.JAL, C.FLW, C.FSW, C.FLWSP, C.FSWSP do not exist in
  RV64; those opcodes decode as C.ADDIW, C.LD, C.SD, C.LDSP and C.SDSP).
* OP and OP-32 with a ``funct7`` other than 0, 0x20 (ADD/SUB, SRL/SRA and
  their W forms only) or 1; shifts with a nonzero ``inst[31:26]`` other than
  SRAI's 0x10; W shifts with ``inst[25]`` set.
* FP with ``fmt`` 2 or 3, ``rm`` 5 or 6 on an instruction that rounds (FADD,
  FSUB, FMUL, FDIV, FSQRT, FMA, FCVT), a ``funct3`` outside the defined
  selectors of FSGNJ, FMIN/FMAX, FEQ/FLT/FLE, FMV.X and FCLASS, and an
  ``rs2`` selector outside the defined FCVT and FSQRT forms.
* SYSTEM encodings other than the six listed, and CSR ``funct3`` 0 or 4.
  FENCE and FENCE.I ignore their ``rd``, ``rs1`` and (FENCE.I) immediate
  fields, as the ISA manual allows.

Privilege and the FS field are the back end's business: SRET, MRET, WFI,
SFENCE.VMA and FP instructions are delivered as decoded whatever the
privilege.

Fusion
------

Two instructions form one micro-op when they are adjacent in the same fetch
block, their first parcels lie in the same aligned 32-byte window, and the
expanded pair is one of:

.. list-table::
   :header-rows: 1

   * - Pair
     - Condition
     - Micro-op
   * - ``lui rd, u`` + ``addi rd, rd, i``
     - ``rd`` not ``x0``
     - ``CLS_ALU``, ``op`` 0, ``use_imm`` 1, ``rs1`` ``RF_NONE``,
       ``imm = {u[19:0], i[11:0]}``. The value is
       ``sext(u << 12) + sext(i)``
   * - ``auipc rd, u`` + ``jalr rd, i(rd)``
     - ``rd`` not ``x0``
     - ``CLS_JUMP``, ``use_pc`` 1, ``rs1`` ``RF_NONE``, destination ``rd``,
       ``imm = {u[19:0], i[11:0]}``. The target is
       ``pc + sext(u << 12) + sext(i)``, the link value
       ``pc + 2 * (npar + 1)``
   * - ``slli rd, rs, a`` + ``srli rd, rd, b``
     - ``rd`` not ``x0``
     - ``CLS_ALU``, ``op`` 5 (shift right logical), ``use_imm`` 1, ``rs1``
       is ``rs``, ``imm = {20'b0, a[5:0], b[5:0]}``. The value is
       ``(rs << a) >> b``, logical

Compressed forms count after expansion (C.LUI, C.ADDI, C.LI, C.ADDI16SP,
C.ADDI4SPN, C.SLLI, C.SRLI, C.JALR). Pairing is greedy in program order from
the first instruction of the block: an instruction that has been taken as the
second of a pair cannot start another. ``fuse`` names the pair and ``npar``
covers both instructions. The package functions ``fuse_key`` and
``fuse_pair`` give the register and opcode conditions.

Front-end fields
----------------

Inside the front end each micro-op (``knp_uop_t``) also carries its PC (the
first instruction's first parcel), the ``pc_bad`` flag of an unrepresentable
PC, the FTQ pointer, ``ofs`` (the start-relative parcel offset of the last
parcel of the micro-op, so of the second instruction of a fused pair), the
source stream, and ``pred_taken`` with ``pred_target`` on the micro-op that
ends the block with a predicted-taken control-flow instruction. The output
form ``knp_uop_out_t`` is described in the interface specification.

Micro-op cache slots
--------------------

A micro-op cache slot (``knp_uc_data_t``) holds one op with its first parcel
offset. For the length of a line, a micro-op counts one slot, and two when
its immediate is not the sign extension of its low 12 bits or the op is fused
(``imm_is_short``).
