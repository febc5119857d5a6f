package knp_uop_pkg;

  import knp_pkg::*;

  typedef enum logic [3:0] {
    CLS_ALU     = 4'd0,
    CLS_MULDIV  = 4'd1,
    CLS_BRANCH  = 4'd2,
    CLS_JUMP    = 4'd3,
    CLS_LOAD    = 4'd4,
    CLS_STORE   = 4'd5,
    CLS_AMO     = 4'd6,
    CLS_CSR     = 4'd7,
    CLS_FENCE   = 4'd8,
    CLS_SYSTEM  = 4'd9,
    CLS_FPU     = 4'd10,
    CLS_FMA     = 4'd11,
    CLS_ILLEGAL = 4'd12,
    CLS_FAULT   = 4'd13
  } knp_cls_e;

  typedef enum logic [1:0] {
    RF_NONE = 2'd0,
    RF_INT  = 2'd1,
    RF_FP   = 2'd2
  } knp_rf_e;

  typedef enum logic [1:0] {
    FUSE_NONE       = 2'd0,
    FUSE_LUI_ADDI   = 2'd1,
    FUSE_AUIPC_JALR = 2'd2,
    FUSE_SLLI_SRLI  = 2'd3
  } knp_fuse_e;

  // op codes that are not copied from funct fields
  localparam logic [4:0] OP_FENCE = 5'd0;
  localparam logic [4:0] OP_FENCE_I = 5'd1;
  localparam logic [4:0] OP_ECALL = 5'd0;
  localparam logic [4:0] OP_EBREAK = 5'd1;
  localparam logic [4:0] OP_SRET = 5'd2;
  localparam logic [4:0] OP_MRET = 5'd3;
  localparam logic [4:0] OP_WFI = 5'd4;
  localparam logic [4:0] OP_SFENCE_VMA = 5'd5;

  localparam int unsigned IMM_W = 32;
  localparam int unsigned SHORT_IMM_W = 12;

  // decoded operation
  typedef struct packed {
    knp_cls_e         cls;
    logic [4:0]       op;
    logic             word;
    logic             use_pc;
    logic             use_imm;
    knp_rf_e          rd_rf;
    logic [4:0]       rd;
    knp_rf_e          rs1_rf;
    logic [4:0]       rs1;
    knp_rf_e          rs2_rf;
    logic [4:0]       rs2;
    knp_rf_e          rs3_rf;
    logic [4:0]       rs3;
    logic [2:0]       rm;
    logic [1:0]       fmt;
    logic [IMM_W-1:0] imm;
    knp_fuse_e        fuse;
    logic [1:0]       npar;
  } knp_op_t;

  // micro-op inside the front end
  typedef struct packed {
    knp_op_t      op;
    knp_vaddr_t   pc;
    logic         pc_bad;
    knp_ftq_ptr_t ptr;
    knp_ofs_t     ofs;
    logic         src_uc;
    logic         pred_taken;
    knp_vaddr_t   pred_target;
  } knp_uop_t;

  // micro-op queue entry, the part of a micro-op that is not shared by its block
  typedef struct packed {
    knp_op_t      op;
    knp_ftq_ptr_t ptr;
    knp_ofs_t     ofs;
    logic         src_uc;
    logic         pred_taken;
  } knp_uq_entry_t;

  // micro-op queue block record: start and predicted target of one fetch block
  typedef struct packed {
    knp_vaddr_t start;
    logic       bad;
    knp_vaddr_t target;
    logic       trim;
    knp_ofs_t   trim_end;
    logic       trim_taken;
  } knp_uq_block_t;

  // micro-op at the output port
  typedef struct packed {
    knp_op_t         op;
    logic [XLEN-1:0] pc;
    knp_ftq_idx_t    ftq_idx;
    knp_ofs_t        ofs;
    logic            src_uc;
    logic            pred_taken;
    logic [XLEN-1:0] pred_target;
  } knp_uop_out_t;

  // aligner to decoder, one instruction
  typedef struct packed {
    logic [31:0] raw;
    logic        len32;
    knp_ofs_t    first_ofs;
    knp_fault_e  fault;
    logic        fault_upper;
    logic        pred_taken;
    logic        fuse_next;
  } knp_inst_t;

  // aligner to decoder, one group of a block
  typedef struct packed {
    knp_ftq_ptr_t                ptr;
    knp_vaddr_t                  start;
    logic                        bad;
    logic                        last;
    knp_vaddr_t                  pred_target;
    logic [ALIGN_LANES-1:0]      lane_valid;
    knp_inst_t [ALIGN_LANES-1:0] lane;
  } knp_align_grp_t;

  // one micro-op of a micro-op cache line, parcel offsets relative to the window
  typedef struct packed {
    knp_op_t    op;
    logic [4:0] first;
    logic [4:0] last;
  } knp_uc_uop_t;

  // a line as the builder writes it: the window's micro-ops from the entry offset on
  typedef struct packed {
    logic [VA_W-6:0]                  window;
    logic [3:0]                       entry;
    logic [4:0]                       last;
    logic                             straddle;
    logic [ASID_W-1:0]                asid;
    logic [1:0]                       priv;
    logic [3:0]                       mode;
    logic [4:0]                       count;
    knp_uc_uop_t [WINDOW_PARCELS-1:0] uop;
  } knp_uc_line_t;

  // an immediate needs the extension slot unless it is the sign extension of its low bits
  function automatic logic imm_is_short(knp_op_t o);
    return (o.fuse == FUSE_NONE) && (o.imm == {{(IMM_W - SHORT_IMM_W) {o.imm[SHORT_IMM_W-1]}},
                                              o.imm[SHORT_IMM_W-1:0]});
  endfunction

  // what fusion needs to know of one instruction, for 32-bit and compressed forms
  typedef enum logic [2:0] {
    FK_NONE  = 3'd0,
    FK_LUI   = 3'd1,
    FK_AUIPC = 3'd2,
    FK_ADDI  = 3'd3,
    FK_JALR  = 3'd4,
    FK_SLLI  = 3'd5,
    FK_SRLI  = 3'd6
  } knp_fkey_e;

  typedef struct packed {
    knp_fkey_e  kind;
    logic [4:0] rd;
    logic [4:0] rs1;
  } knp_fkey_t;

  function automatic knp_fkey_t fuse_key(logic [31:0] raw);
    knp_fkey_t k;
    logic [4:0] rc;
    k.kind = FK_NONE;
    k.rd = raw[11:7];
    k.rs1 = raw[19:15];
    rc = {2'b01, raw[9:7]};
    if (raw[1:0] == 2'b11) begin
      unique case (raw[6:0])
        7'b0110111: k.kind = FK_LUI;
        7'b0010111: k.kind = FK_AUIPC;
        7'b0010011: begin
          if (raw[14:12] == 3'b000) k.kind = FK_ADDI;
          if (raw[14:12] == 3'b001 && raw[31:26] == 6'd0) k.kind = FK_SLLI;
          if (raw[14:12] == 3'b101 && raw[31:26] == 6'd0) k.kind = FK_SRLI;
        end
        7'b1100111: k.kind = (raw[14:12] == 3'b000) ? FK_JALR : FK_NONE;
        default: k.kind = FK_NONE;
      endcase
    end else begin
      unique case ({
        raw[15:13], raw[1:0]
      })
        // c.addi4spn
        5'b000_00: begin
          k.kind = (raw[12:5] != 8'd0) ? FK_ADDI : FK_NONE;
          k.rd   = {2'b01, raw[4:2]};
          k.rs1  = 5'd2;
        end
        // c.addi
        5'b000_01: begin
          k.kind = FK_ADDI;
          k.rs1  = raw[11:7];
        end
        // c.li
        5'b010_01: begin
          k.kind = FK_ADDI;
          k.rs1  = 5'd0;
        end
        // c.lui and c.addi16sp
        5'b011_01: begin
          k.rs1 = raw[11:7];
          if (raw[11:7] == 5'd2) k.kind = ({raw[12], raw[6:2]} != 6'd0) ? FK_ADDI : FK_NONE;
          else if (raw[11:7] != 5'd0) k.kind = ({raw[12], raw[6:2]} != 6'd0) ? FK_LUI : FK_NONE;
        end
        // c.srli
        5'b100_01: begin
          k.kind = (raw[11:10] == 2'b00) ? FK_SRLI : FK_NONE;
          k.rd   = rc;
          k.rs1  = rc;
        end
        // c.slli
        5'b000_10: begin
          k.kind = FK_SLLI;
          k.rs1  = raw[11:7];
        end
        // c.jalr
        5'b100_10: begin
          k.kind = (raw[12] && raw[6:2] == 5'd0 && raw[11:7] != 5'd0) ? FK_JALR : FK_NONE;
          k.rd   = 5'd1;
          k.rs1  = raw[11:7];
        end
        default: k.kind = FK_NONE;
      endcase
    end
    return k;
  endfunction

  // two adjacent instructions of one block and one window form one micro-op
  function automatic knp_fuse_e fuse_pair(knp_fkey_t a, knp_fkey_t b);
    logic regs_ok;
    regs_ok   = (a.rd != 5'd0) && (b.rd == a.rd) && (b.rs1 == a.rd);
    fuse_pair = FUSE_NONE;
    if (regs_ok) begin
      if (a.kind == FK_LUI && b.kind == FK_ADDI) fuse_pair = FUSE_LUI_ADDI;
      if (a.kind == FK_AUIPC && b.kind == FK_JALR) fuse_pair = FUSE_AUIPC_JALR;
      if (a.kind == FK_SLLI && b.kind == FK_SRLI) fuse_pair = FUSE_SLLI_SRLI;
    end
  endfunction

endpackage
