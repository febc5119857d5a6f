module knp_dec_inst
  import knp_uop_pkg::*;
(
    input  logic    [31:0] i_raw,
    output knp_op_t        o_op
);

  // major opcodes
  localparam logic [6:0] OPC_LOAD = 7'b0000011;
  localparam logic [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OPC_MISC_MEM = 7'b0001111;
  localparam logic [6:0] OPC_OP_IMM = 7'b0010011;
  localparam logic [6:0] OPC_AUIPC = 7'b0010111;
  localparam logic [6:0] OPC_OP_IMM_32 = 7'b0011011;
  localparam logic [6:0] OPC_STORE = 7'b0100011;
  localparam logic [6:0] OPC_STORE_FP = 7'b0100111;
  localparam logic [6:0] OPC_AMO = 7'b0101111;
  localparam logic [6:0] OPC_OP = 7'b0110011;
  localparam logic [6:0] OPC_LUI = 7'b0110111;
  localparam logic [6:0] OPC_OP_32 = 7'b0111011;
  localparam logic [6:0] OPC_MADD = 7'b1000011;
  localparam logic [6:0] OPC_MSUB = 7'b1000111;
  localparam logic [6:0] OPC_NMSUB = 7'b1001011;
  localparam logic [6:0] OPC_NMADD = 7'b1001111;
  localparam logic [6:0] OPC_OP_FP = 7'b1010011;
  localparam logic [6:0] OPC_BRANCH = 7'b1100011;
  localparam logic [6:0] OPC_JALR = 7'b1100111;
  localparam logic [6:0] OPC_JAL = 7'b1101111;
  localparam logic [6:0] OPC_SYSTEM = 7'b1110011;

  // funct7 of OP and OP-32
  localparam logic [6:0] F7_BASE = 7'h00;
  localparam logic [6:0] F7_ALT = 7'h20;
  localparam logic [6:0] F7_MULDIV = 7'h01;
  localparam logic [6:0] F7_SFENCE_VMA = 7'h09;

  // amo funct5
  localparam logic [4:0] AMO_LR = 5'b00010;
  localparam logic [4:0] AMO_SC = 5'b00011;
  localparam logic [4:0] AMO_SWAP = 5'b00001;
  localparam logic [4:0] AMO_ADD = 5'b00000;
  localparam logic [4:0] AMO_XOR = 5'b00100;
  localparam logic [4:0] AMO_AND = 5'b01100;
  localparam logic [4:0] AMO_OR = 5'b01000;
  localparam logic [4:0] AMO_MIN = 5'b10000;
  localparam logic [4:0] AMO_MAX = 5'b10100;
  localparam logic [4:0] AMO_MINU = 5'b11000;
  localparam logic [4:0] AMO_MAXU = 5'b11100;

  // op-fp funct5
  localparam logic [4:0] FP_ADD = 5'b00000;
  localparam logic [4:0] FP_SUB = 5'b00001;
  localparam logic [4:0] FP_MUL = 5'b00010;
  localparam logic [4:0] FP_DIV = 5'b00011;
  localparam logic [4:0] FP_SGNJ = 5'b00100;
  localparam logic [4:0] FP_MINMAX = 5'b00101;
  localparam logic [4:0] FP_CVT_FF = 5'b01000;
  localparam logic [4:0] FP_SQRT = 5'b01011;
  localparam logic [4:0] FP_CMP = 5'b10100;
  localparam logic [4:0] FP_CVT_XF = 5'b11000;
  localparam logic [4:0] FP_CVT_FX = 5'b11010;
  localparam logic [4:0] FP_MV_XF = 5'b11100;
  localparam logic [4:0] FP_MV_FX = 5'b11110;

  // fixed system encodings
  localparam logic [31:0] INST_ECALL = 32'h0000_0073;
  localparam logic [31:0] INST_EBREAK = 32'h0010_0073;
  localparam logic [31:0] INST_SRET = 32'h1020_0073;
  localparam logic [31:0] INST_MRET = 32'h3020_0073;
  localparam logic [31:0] INST_WFI = 32'h1050_0073;

  localparam logic [1:0] FMT_DOUBLE = 2'd1;

  logic           compressed;
  knp_op_t        rvc_op;
  knp_op_t        op;
  logic           legal;

  logic    [ 6:0] opcode;
  logic    [ 4:0] rd;
  logic    [ 2:0] funct3;
  logic    [ 4:0] rs1;
  logic    [ 4:0] rs2;
  logic    [ 4:0] rs3;
  logic    [ 4:0] funct5;
  logic    [ 6:0] funct7;
  logic    [ 1:0] fmt;
  logic           rm_ok;
  logic    [31:0] imm_i;
  logic    [31:0] imm_s;
  logic    [31:0] imm_b;
  logic    [31:0] imm_u;
  logic    [31:0] imm_j;

  // A compressed parcel has its own decoder beside this one and is selected last, so the
  // 32-bit decode takes opcode bits 1:0 as 11 without reading them.
  assign compressed = (i_raw[1:0] != 2'b11);

  knp_dec_rvc u_rvc (
      .i_parcel(i_raw[15:0]),
      .o_op    (rvc_op)
  );

  // fields
  assign opcode = {i_raw[6:2], 2'b11};
  assign rd = i_raw[11:7];
  assign funct3 = i_raw[14:12];
  assign rs1 = i_raw[19:15];
  assign rs2 = i_raw[24:20];
  assign rs3 = i_raw[31:27];
  assign funct5 = i_raw[31:27];
  assign funct7 = i_raw[31:25];
  assign fmt = i_raw[26:25];
  assign rm_ok = (funct3 != 3'b101) && (funct3 != 3'b110);

  // immediates
  assign imm_i = {{20{i_raw[31]}}, i_raw[31:20]};
  assign imm_s = {{20{i_raw[31]}}, i_raw[31:25], i_raw[11:7]};
  assign imm_b = {{20{i_raw[31]}}, i_raw[7], i_raw[30:25], i_raw[11:8], 1'b0};
  assign imm_u = {i_raw[31:12], 12'd0};
  assign imm_j = {{12{i_raw[31]}}, i_raw[19:12], i_raw[20], i_raw[30:21], 1'b0};

  always_comb begin
    op = '0;
    legal = 1'b0;
    unique case (opcode)

      // integer computation
      OPC_OP_IMM: begin
        unique case (funct3)
          3'b001:  legal = (i_raw[31:26] == 6'b000000);
          3'b101:  legal = (i_raw[31:26] == 6'b000000) || (i_raw[31:26] == 6'b010000);
          default: legal = 1'b1;
        endcase
        op.cls = CLS_ALU;
        op.op = {1'b0, (funct3 == 3'b101) && i_raw[30], funct3};
        op.use_imm = 1'b1;
        op.imm = (funct3[1:0] == 2'b01) ? {26'd0, i_raw[25:20]} : imm_i;
      end
      OPC_OP_IMM_32: begin
        unique case (funct3)
          3'b000:  legal = 1'b1;
          3'b001:  legal = (funct7 == F7_BASE);
          3'b101:  legal = (funct7 == F7_BASE) || (funct7 == F7_ALT);
          default: legal = 1'b0;
        endcase
        op.cls = CLS_ALU;
        op.op = {1'b0, (funct3 == 3'b101) && i_raw[30], funct3};
        op.word = 1'b1;
        op.use_imm = 1'b1;
        op.imm = (funct3 == 3'b000) ? imm_i : {26'd0, i_raw[25:20]};
      end
      OPC_OP: begin
        unique case (funct7)
          F7_BASE: legal = 1'b1;
          F7_ALT: legal = (funct3 == 3'b000) || (funct3 == 3'b101);
          F7_MULDIV: legal = 1'b1;
          default: legal = 1'b0;
        endcase
        op.cls = (funct7 == F7_MULDIV) ? CLS_MULDIV : CLS_ALU;
        op.op = {1'b0, (funct7 == F7_ALT), funct3};
        op.rs2_rf = RF_INT;
        op.rs2 = rs2;
      end
      OPC_OP_32: begin
        unique case (funct7)
          F7_BASE: legal = (funct3 == 3'b000) || (funct3 == 3'b001) || (funct3 == 3'b101);
          F7_ALT: legal = (funct3 == 3'b000) || (funct3 == 3'b101);
          F7_MULDIV: legal = (funct3 == 3'b000) || funct3[2];
          default: legal = 1'b0;
        endcase
        op.cls = (funct7 == F7_MULDIV) ? CLS_MULDIV : CLS_ALU;
        op.op = {1'b0, (funct7 == F7_ALT), funct3};
        op.word = 1'b1;
        op.rs2_rf = RF_INT;
        op.rs2 = rs2;
      end
      OPC_LUI, OPC_AUIPC: begin
        legal = 1'b1;
        op.cls = CLS_ALU;
        op.use_pc = (opcode == OPC_AUIPC);
        op.use_imm = 1'b1;
        op.imm = imm_u;
      end

      // control transfer
      OPC_JAL: begin
        legal = 1'b1;
        op.cls = CLS_JUMP;
        op.use_pc = 1'b1;
        op.imm = imm_j;
      end
      OPC_JALR: begin
        legal  = (funct3 == 3'b000);
        op.cls = CLS_JUMP;
        op.imm = imm_i;
      end
      OPC_BRANCH: begin
        legal = (funct3[2:1] != 2'b01);
        op.cls = CLS_BRANCH;
        op.op = {2'b00, funct3};
        op.rs2_rf = RF_INT;
        op.rs2 = rs2;
        op.imm = imm_b;
      end

      // memory
      OPC_LOAD: begin
        legal  = (funct3 != 3'b111);
        op.cls = CLS_LOAD;
        op.op  = {2'b00, funct3};
        op.imm = imm_i;
      end
      OPC_LOAD_FP: begin
        legal  = (funct3 == 3'b010) || (funct3 == 3'b011);
        op.cls = CLS_LOAD;
        op.op  = {2'b00, funct3};
        op.imm = imm_i;
      end
      OPC_STORE: begin
        legal = !funct3[2];
        op.cls = CLS_STORE;
        op.op = {2'b00, funct3};
        op.rs2_rf = RF_INT;
        op.rs2 = rs2;
        op.imm = imm_s;
      end
      OPC_STORE_FP: begin
        legal = (funct3 == 3'b010) || (funct3 == 3'b011);
        op.cls = CLS_STORE;
        op.op = {2'b00, funct3};
        op.rs2_rf = RF_FP;
        op.rs2 = rs2;
        op.imm = imm_s;
      end
      OPC_AMO: begin
        unique case (funct5)
          AMO_LR: legal = (rs2 == 5'd0);
          AMO_SC, AMO_SWAP, AMO_ADD, AMO_XOR, AMO_AND, AMO_OR: legal = 1'b1;
          AMO_MIN, AMO_MAX, AMO_MINU, AMO_MAXU: legal = 1'b1;
          default: legal = 1'b0;
        endcase
        if ((funct3 != 3'b010) && (funct3 != 3'b011)) legal = 1'b0;
        op.cls  = CLS_AMO;
        op.op   = funct5;
        op.word = (funct3 == 3'b010);
        if (funct5 != AMO_LR) begin
          op.rs2_rf = RF_INT;
          op.rs2 = rs2;
        end
        op.imm = {30'd0, i_raw[26:25]};
      end
      OPC_MISC_MEM: begin
        legal  = (funct3 == 3'b000) || (funct3 == 3'b001);
        op.cls = CLS_FENCE;
        op.op  = funct3[0] ? OP_FENCE_I : OP_FENCE;
        op.imm = funct3[0] ? 32'd0 : {20'd0, i_raw[31:20]};
      end

      // system and csr
      OPC_SYSTEM: begin
        op.cls = CLS_CSR;
        op.op  = {2'b00, funct3};
        legal  = (funct3[1:0] != 2'b00);
        op.imm = {15'd0, funct3[2] ? rs1 : 5'd0, i_raw[31:20]};
        if (funct3 == 3'b000) begin
          op.cls = CLS_SYSTEM;
          op.imm = '0;
          legal  = 1'b1;
          unique case (i_raw)
            INST_ECALL: op.op = OP_ECALL;
            INST_EBREAK: op.op = OP_EBREAK;
            INST_SRET: op.op = OP_SRET;
            INST_MRET: op.op = OP_MRET;
            INST_WFI: op.op = OP_WFI;
            default: begin
              op.op = OP_SFENCE_VMA;
              legal = (funct7 == F7_SFENCE_VMA) && (rd == 5'd0);
              op.rs2_rf = RF_INT;
              op.rs2 = rs2;
            end
          endcase
        end
      end

      // floating point
      OPC_OP_FP: begin
        op.cls = CLS_FPU;
        op.op = funct5;
        op.rm = funct3;
        op.fmt = fmt;
        op.rs2_rf = RF_FP;
        op.rs2 = rs2;
        unique case (funct5)
          FP_ADD, FP_SUB, FP_MUL, FP_DIV: legal = rm_ok;
          FP_SGNJ: legal = (funct3 == 3'b000) || (funct3 == 3'b001) || (funct3 == 3'b010);
          FP_MINMAX: legal = (funct3 == 3'b000) || (funct3 == 3'b001);
          FP_CMP: legal = (funct3 == 3'b000) || (funct3 == 3'b001) || (funct3 == 3'b010);
          FP_SQRT: legal = rm_ok && (rs2 == 5'd0);
          FP_CVT_FF: legal = rm_ok && (rs2 == ((fmt == FMT_DOUBLE) ? 5'd0 : 5'd1));
          FP_CVT_XF, FP_CVT_FX: legal = rm_ok && (rs2[4:2] == 3'b000);
          FP_MV_XF: legal = (rs2 == 5'd0) && ((funct3 == 3'b000) || (funct3 == 3'b001));
          FP_MV_FX: legal = (rs2 == 5'd0) && (funct3 == 3'b000);
          default: legal = 1'b0;
        endcase
        if (fmt[1]) legal = 1'b0;
        unique case (funct5)
          FP_SQRT, FP_CVT_FF, FP_CVT_XF, FP_CVT_FX, FP_MV_XF, FP_MV_FX: begin
            op.rs2_rf = RF_NONE;
            op.rs2 = '0;
            op.imm = {27'd0, rs2};
          end
          default: op.imm = '0;
        endcase
      end
      OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD: begin
        legal = rm_ok && !fmt[1];
        op.cls = CLS_FMA;
        op.op = {3'b000, opcode[3:2]};
        op.rm = funct3;
        op.fmt = fmt;
        op.rs2_rf = RF_FP;
        op.rs2 = rs2;
        op.rs3_rf = RF_FP;
        op.rs3 = rs3;
      end

      default: legal = 1'b0;
    endcase

    // destination and first source files
    unique case (opcode)
      OPC_OP_IMM, OPC_OP_IMM_32, OPC_OP, OPC_OP_32, OPC_JALR, OPC_LOAD, OPC_AMO: begin
        op.rd_rf  = RF_INT;
        op.rs1_rf = RF_INT;
      end
      OPC_LUI, OPC_AUIPC, OPC_JAL: op.rd_rf = RF_INT;
      OPC_BRANCH, OPC_STORE, OPC_STORE_FP: op.rs1_rf = RF_INT;
      OPC_LOAD_FP: begin
        op.rd_rf  = RF_FP;
        op.rs1_rf = RF_INT;
      end
      OPC_SYSTEM: begin
        if (funct3 != 3'b000) op.rd_rf = RF_INT;
        if (funct3 == 3'b000) begin
          if (op.op == OP_SFENCE_VMA) op.rs1_rf = RF_INT;
        end else if (!funct3[2]) begin
          op.rs1_rf = RF_INT;
        end
      end
      OPC_OP_FP: begin
        op.rd_rf  = RF_FP;
        op.rs1_rf = RF_FP;
        unique case (funct5)
          FP_CMP, FP_CVT_XF, FP_MV_XF: op.rd_rf = RF_INT;
          FP_CVT_FX, FP_MV_FX: op.rs1_rf = RF_INT;
          default: ;
        endcase
      end
      OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD: begin
        op.rd_rf  = RF_FP;
        op.rs1_rf = RF_FP;
      end
      default: ;
    endcase
    if (op.rd_rf != RF_NONE) op.rd = rd;
    if (op.rs1_rf != RF_NONE) op.rs1 = rs1;

    // illegal encodings carry their raw bits
    if (!legal) begin
      op = '0;
      op.cls = CLS_ILLEGAL;
      op.imm = i_raw;
    end
  end

  // compressed or 32-bit result
  always_comb begin
    o_op = compressed ? rvc_op : op;
    o_op.fuse = FUSE_NONE;
    o_op.npar = compressed ? 2'd0 : 2'd1;
  end

endmodule
