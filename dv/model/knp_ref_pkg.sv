package knp_ref_pkg;

  import knp_pkg::*;
  import knp_uop_pkg::*;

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

  // exact system encodings
  localparam logic [31:0] ENC_ECALL = 32'h0000_0073;
  localparam logic [31:0] ENC_EBREAK = 32'h0010_0073;
  localparam logic [31:0] ENC_SRET = 32'h1020_0073;
  localparam logic [31:0] ENC_MRET = 32'h3020_0073;
  localparam logic [31:0] ENC_WFI = 32'h1050_0073;

  // 32-bit instruction formats, used to expand compressed ones
  function automatic logic [31:0] enc_r(logic [6:0] opcode, logic [4:0] rd, logic [2:0] funct3,
                                        logic [4:0] rs1, logic [4:0] rs2, logic [6:0] funct7);
    return {funct7, rs2, rs1, funct3, rd, opcode};
  endfunction

  function automatic logic [31:0] enc_i(logic [6:0] opcode, logic [4:0] rd, logic [2:0] funct3,
                                        logic [4:0] rs1, logic [11:0] imm);
    return {imm, rs1, funct3, rd, opcode};
  endfunction

  function automatic logic [31:0] enc_s(logic [6:0] opcode, logic [2:0] funct3, logic [4:0] rs1,
                                        logic [4:0] rs2, logic [11:0] imm);
    return {imm[11:5], rs2, rs1, funct3, imm[4:0], opcode};
  endfunction

  function automatic logic [31:0] enc_b(logic [2:0] funct3, logic [4:0] rs1, logic [4:0] rs2,
                                        logic [12:0] imm);
    return {imm[12], imm[10:5], rs2, rs1, funct3, imm[4:1], imm[11], OPC_BRANCH};
  endfunction

  function automatic logic [31:0] enc_j(logic [4:0] rd, logic [20:0] imm);
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, OPC_JAL};
  endfunction

  // ref_expand_rvc: expands one compressed parcel of RV64C to its 32-bit
  // equivalent. Returns 0 in ok for a reserved or RV32-only encoding.
  function automatic logic [31:0] ref_expand_rvc(logic [15:0] c, output logic ok);
    logic [ 4:0] rd;
    logic [ 4:0] rs2;
    logic [ 4:0] rdc;
    logic [ 4:0] rs2c;
    logic [ 5:0] imm6;
    logic [ 5:0] shamt;
    logic [31:0] x;

    rd = c[11:7];
    rs2 = c[6:2];
    rdc = {2'b01, c[9:7]};
    rs2c = {2'b01, c[4:2]};
    imm6 = {c[12], c[6:2]};
    shamt = {c[12], c[6:2]};
    ok = 1'b1;
    x = '0;

    unique case ({
      c[15:13], c[1:0]
    })
      // quadrant 0
      5'b000_00: begin
        x  = enc_i(OPC_OP_IMM, rs2c, 3'b000, 5'd2, {2'b00, c[10:7], c[12:11], c[5], c[6], 2'b00});
        ok = (c[12:5] != 8'd0);
      end
      5'b001_00: x = enc_i(OPC_LOAD_FP, rs2c, 3'b011, rdc, {4'b0, c[6:5], c[12:10], 3'b000});
      5'b010_00: x = enc_i(OPC_LOAD, rs2c, 3'b010, rdc, {5'b0, c[5], c[12:10], c[6], 2'b00});
      5'b011_00: x = enc_i(OPC_LOAD, rs2c, 3'b011, rdc, {4'b0, c[6:5], c[12:10], 3'b000});
      5'b100_00: ok = 1'b0;
      5'b101_00: x = enc_s(OPC_STORE_FP, 3'b011, rdc, rs2c, {4'b0, c[6:5], c[12:10], 3'b000});
      5'b110_00: x = enc_s(OPC_STORE, 3'b010, rdc, rs2c, {5'b0, c[5], c[12:10], c[6], 2'b00});
      5'b111_00: x = enc_s(OPC_STORE, 3'b011, rdc, rs2c, {4'b0, c[6:5], c[12:10], 3'b000});

      // quadrant 1
      5'b000_01: x = enc_i(OPC_OP_IMM, rd, 3'b000, rd, {{6{imm6[5]}}, imm6});
      5'b001_01: begin
        x  = enc_i(OPC_OP_IMM_32, rd, 3'b000, rd, {{6{imm6[5]}}, imm6});
        ok = (rd != 5'd0);
      end
      5'b010_01: x = enc_i(OPC_OP_IMM, rd, 3'b000, 5'd0, {{6{imm6[5]}}, imm6});
      5'b011_01: begin
        if (rd == 5'd2) begin
          x = enc_i(OPC_OP_IMM, 5'd2, 3'b000, 5'd2,
                    {{3{c[12]}}, c[4:3], c[5], c[2], c[6], 4'b0000});
        end else begin
          x = {{14{c[12]}}, c[12], c[6:2], rd, OPC_LUI};
        end
        ok = (imm6 != 6'd0);
      end
      5'b100_01: begin
        unique case (c[11:10])
          2'b00: x = enc_i(OPC_OP_IMM, rdc, 3'b101, rdc, {6'b000000, shamt});
          2'b01: x = enc_i(OPC_OP_IMM, rdc, 3'b101, rdc, {6'b010000, shamt});
          2'b10: x = enc_i(OPC_OP_IMM, rdc, 3'b111, rdc, {{6{imm6[5]}}, imm6});
          default: begin
            unique case ({
              c[12], c[6:5]
            })
              3'b000:  x = enc_r(OPC_OP, rdc, 3'b000, rdc, rs2c, 7'h20);
              3'b001:  x = enc_r(OPC_OP, rdc, 3'b100, rdc, rs2c, 7'h00);
              3'b010:  x = enc_r(OPC_OP, rdc, 3'b110, rdc, rs2c, 7'h00);
              3'b011:  x = enc_r(OPC_OP, rdc, 3'b111, rdc, rs2c, 7'h00);
              3'b100:  x = enc_r(OPC_OP_32, rdc, 3'b000, rdc, rs2c, 7'h20);
              3'b101:  x = enc_r(OPC_OP_32, rdc, 3'b000, rdc, rs2c, 7'h00);
              default: ok = 1'b0;
            endcase
          end
        endcase
      end
      5'b101_01: begin
        x = enc_j(5'd0, {{10{c[12]}}, c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3], 1'b0});
      end
      5'b110_01: x = enc_b(3'b000, rdc, 5'd0, {{5{c[12]}}, c[6:5], c[2], c[11:10], c[4:3], 1'b0});
      5'b111_01: x = enc_b(3'b001, rdc, 5'd0, {{5{c[12]}}, c[6:5], c[2], c[11:10], c[4:3], 1'b0});

      // quadrant 2
      5'b000_10: x = enc_i(OPC_OP_IMM, rd, 3'b001, rd, {6'b000000, shamt});
      5'b001_10: x = enc_i(OPC_LOAD_FP, rd, 3'b011, 5'd2, {3'b0, c[4:2], c[12], c[6:5], 3'b000});
      5'b010_10: begin
        x  = enc_i(OPC_LOAD, rd, 3'b010, 5'd2, {4'b0, c[3:2], c[12], c[6:4], 2'b00});
        ok = (rd != 5'd0);
      end
      5'b011_10: begin
        x  = enc_i(OPC_LOAD, rd, 3'b011, 5'd2, {3'b0, c[4:2], c[12], c[6:5], 3'b000});
        ok = (rd != 5'd0);
      end
      5'b100_10: begin
        if (!c[12]) begin
          if (rs2 == 5'd0) begin
            x  = enc_i(OPC_JALR, 5'd0, 3'b000, rd, 12'd0);
            ok = (rd != 5'd0);
          end else begin
            x = enc_r(OPC_OP, rd, 3'b000, 5'd0, rs2, 7'h00);
          end
        end else begin
          if (rs2 == 5'd0 && rd == 5'd0) x = ENC_EBREAK;
          else if (rs2 == 5'd0) x = enc_i(OPC_JALR, 5'd1, 3'b000, rd, 12'd0);
          else x = enc_r(OPC_OP, rd, 3'b000, rd, rs2, 7'h00);
        end
      end
      5'b101_10: x = enc_s(OPC_STORE_FP, 3'b011, 5'd2, rs2, {3'b0, c[9:7], c[12:10], 3'b000});
      5'b110_10: x = enc_s(OPC_STORE, 3'b010, 5'd2, rs2, {4'b0, c[8:7], c[12:9], 2'b00});
      5'b111_10: x = enc_s(OPC_STORE, 3'b011, 5'd2, rs2, {3'b0, c[9:7], c[12:10], 3'b000});
      default:   ok = 1'b0;
    endcase
    return x;
  endfunction

  function automatic knp_op_t illegal_op(logic [31:0] raw);
    knp_op_t o;
    o = '0;
    o.cls = CLS_ILLEGAL;
    if (raw[1:0] == 2'b11) begin
      o.imm  = raw;
      o.npar = 2'd1;
    end else begin
      o.imm  = {16'd0, raw[15:0]};
      o.npar = 2'd0;
    end
    return o;
  endfunction

  // legal AMO funct5 values of RV64A
  function automatic logic amo_legal(logic [4:0] funct5);
    unique case (funct5)
      5'b00000, 5'b00001, 5'b00010, 5'b00011, 5'b00100, 5'b01000, 5'b01100, 5'b10000, 5'b10100,
          5'b11000, 5'b11100:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // rounding mode usable by an instruction that rounds
  function automatic logic rm_legal(logic [2:0] rm);
    return (rm != 3'd5) && (rm != 3'd6);
  endfunction

  // ref_decode32: decodes one 32-bit word, npar 1, fuse FUSE_NONE.
  function automatic knp_op_t ref_decode32(logic [31:0] i);
    knp_op_t o;
    logic ill;
    logic [6:0] opcode;
    logic [2:0] funct3;
    logic [6:0] funct7;
    logic [4:0] funct5;
    logic [4:0] rd;
    logic [4:0] rs1;
    logic [4:0] rs2;
    logic [31:0] imm_i;
    logic [31:0] imm_s;
    logic [31:0] imm_b;
    logic [31:0] imm_u;
    logic [31:0] imm_j;

    opcode = i[6:0];
    funct3 = i[14:12];
    funct7 = i[31:25];
    funct5 = i[31:27];
    rd = i[11:7];
    rs1 = i[19:15];
    rs2 = i[24:20];
    imm_i = {{20{i[31]}}, i[31:20]};
    imm_s = {{20{i[31]}}, i[31:25], i[11:7]};
    imm_b = {{19{i[31]}}, i[31], i[7], i[30:25], i[11:8], 1'b0};
    imm_u = {i[31:12], 12'd0};
    imm_j = {{11{i[31]}}, i[31], i[19:12], i[20], i[30:21], 1'b0};

    o = '0;
    o.npar = 2'd1;
    ill = 1'b0;

    if (i[1:0] != 2'b11) return illegal_op(i);

    unique case (opcode)
      OPC_LUI, OPC_AUIPC: begin
        o.cls = CLS_ALU;
        o.use_imm = 1'b1;
        o.use_pc = (opcode == OPC_AUIPC);
        o.rd_rf = RF_INT;
        o.rd = rd;
        o.imm = imm_u;
      end

      OPC_JAL: begin
        o.cls = CLS_JUMP;
        o.use_pc = 1'b1;
        o.rd_rf = RF_INT;
        o.rd = rd;
        o.imm = imm_j;
      end

      OPC_JALR: begin
        ill = (funct3 != 3'd0);
        o.cls = CLS_JUMP;
        o.rd_rf = RF_INT;
        o.rd = rd;
        o.rs1_rf = RF_INT;
        o.rs1 = rs1;
        o.imm = imm_i;
      end

      OPC_BRANCH: begin
        ill = (funct3 == 3'd2) || (funct3 == 3'd3);
        o.cls = CLS_BRANCH;
        o.op = {2'b00, funct3};
        o.rs1_rf = RF_INT;
        o.rs1 = rs1;
        o.rs2_rf = RF_INT;
        o.rs2 = rs2;
        o.imm = imm_b;
      end

      OPC_LOAD, OPC_LOAD_FP: begin
        if (opcode == OPC_LOAD) ill = (funct3 == 3'd7);
        else ill = (funct3 != 3'd2) && (funct3 != 3'd3);
        o.cls = CLS_LOAD;
        o.op = {2'b00, funct3};
        o.rd_rf = (opcode == OPC_LOAD) ? RF_INT : RF_FP;
        o.rd = rd;
        o.rs1_rf = RF_INT;
        o.rs1 = rs1;
        o.imm = imm_i;
      end

      OPC_STORE, OPC_STORE_FP: begin
        if (opcode == OPC_STORE) ill = (funct3 > 3'd3);
        else ill = (funct3 != 3'd2) && (funct3 != 3'd3);
        o.cls = CLS_STORE;
        o.op = {2'b00, funct3};
        o.rs1_rf = RF_INT;
        o.rs1 = rs1;
        o.rs2_rf = (opcode == OPC_STORE) ? RF_INT : RF_FP;
        o.rs2 = rs2;
        o.imm = imm_s;
      end

      OPC_OP_IMM, OPC_OP_IMM_32: begin
        o.cls = CLS_ALU;
        o.word = (opcode == OPC_OP_IMM_32);
        o.use_imm = 1'b1;
        o.rd_rf = RF_INT;
        o.rd = rd;
        o.rs1_rf = RF_INT;
        o.rs1 = rs1;
        o.op = {2'b00, funct3};
        o.imm = imm_i;
        if (funct3 == 3'd1 || funct3 == 3'd5) begin
          o.imm = {26'd0, i[25:20]};
          if (funct3 == 3'd5 && i[31:26] == 6'b010000) o.op = {2'b01, funct3};
          else if (i[31:26] != 6'd0) ill = 1'b1;
          if (o.word && i[25]) ill = 1'b1;
        end else if (o.word && funct3 != 3'd0) begin
          ill = 1'b1;
        end
      end

      OPC_OP, OPC_OP_32: begin
        o.word = (opcode == OPC_OP_32);
        o.rd_rf = RF_INT;
        o.rd = rd;
        o.rs1_rf = RF_INT;
        o.rs1 = rs1;
        o.rs2_rf = RF_INT;
        o.rs2 = rs2;
        unique case (funct7)
          7'h00: begin
            o.cls = CLS_ALU;
            o.op  = {2'b00, funct3};
            if (o.word) ill = (funct3 != 3'd0) && (funct3 != 3'd1) && (funct3 != 3'd5);
          end
          7'h20: begin
            o.cls = CLS_ALU;
            o.op  = {2'b01, funct3};
            ill   = (funct3 != 3'd0) && (funct3 != 3'd5);
          end
          7'h01: begin
            o.cls = CLS_MULDIV;
            o.op  = {2'b00, funct3};
            if (o.word) ill = (funct3 == 3'd1) || (funct3 == 3'd2) || (funct3 == 3'd3);
          end
          default: ill = 1'b1;
        endcase
      end

      OPC_AMO: begin
        ill = ((funct3 != 3'd2) && (funct3 != 3'd3)) || !amo_legal(funct5);
        o.cls = CLS_AMO;
        o.op = funct5;
        o.word = (funct3 == 3'd2);
        o.rd_rf = RF_INT;
        o.rd = rd;
        o.rs1_rf = RF_INT;
        o.rs1 = rs1;
        o.imm = {30'd0, i[26], i[25]};
        if (funct5 == 5'b00010) begin
          if (rs2 != 5'd0) ill = 1'b1;
        end else begin
          o.rs2_rf = RF_INT;
          o.rs2 = rs2;
        end
      end

      OPC_MISC_MEM: begin
        o.cls = CLS_FENCE;
        if (funct3 == 3'd0) begin
          o.op  = OP_FENCE;
          o.imm = {20'd0, i[31:20]};
        end else if (funct3 == 3'd1) begin
          o.op = OP_FENCE_I;
        end else begin
          ill = 1'b1;
        end
      end

      OPC_SYSTEM: begin
        if (funct3 == 3'd0) begin
          o.cls = CLS_SYSTEM;
          if (i == ENC_ECALL) o.op = OP_ECALL;
          else if (i == ENC_EBREAK) o.op = OP_EBREAK;
          else if (i == ENC_SRET) o.op = OP_SRET;
          else if (i == ENC_MRET) o.op = OP_MRET;
          else if (i == ENC_WFI) o.op = OP_WFI;
          else if (funct7 == 7'b0001001 && rd == 5'd0) begin
            o.op = OP_SFENCE_VMA;
            o.rs1_rf = RF_INT;
            o.rs1 = rs1;
            o.rs2_rf = RF_INT;
            o.rs2 = rs2;
          end else begin
            ill = 1'b1;
          end
        end else if (funct3 == 3'd4) begin
          ill = 1'b1;
        end else begin
          o.cls = CLS_CSR;
          o.op = {2'b00, funct3};
          o.rd_rf = RF_INT;
          o.rd = rd;
          o.imm = {20'd0, i[31:20]};
          if (funct3[2]) begin
            o.imm[16:12] = rs1;
          end else begin
            o.rs1_rf = RF_INT;
            o.rs1 = rs1;
          end
        end
      end

      OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD: begin
        ill = i[26] || !rm_legal(funct3);
        o.cls = CLS_FMA;
        o.op = {3'b000, opcode[3:2]};
        o.rm = funct3;
        o.fmt = i[26:25];
        o.rd_rf = RF_FP;
        o.rd = rd;
        o.rs1_rf = RF_FP;
        o.rs1 = rs1;
        o.rs2_rf = RF_FP;
        o.rs2 = rs2;
        o.rs3_rf = RF_FP;
        o.rs3 = i[31:27];
      end

      OPC_OP_FP: begin
        o.cls = CLS_FPU;
        o.op  = funct5;
        o.rm  = funct3;
        o.fmt = i[26:25];
        o.rd  = rd;
        o.rs1 = rs1;
        ill   = i[26];
        unique case (funct5)
          // arithmetic
          5'b00000, 5'b00001, 5'b00010, 5'b00011: begin
            if (!rm_legal(funct3)) ill = 1'b1;
            o.rd_rf  = RF_FP;
            o.rs1_rf = RF_FP;
            o.rs2_rf = RF_FP;
            o.rs2    = rs2;
          end
          // fsqrt
          5'b01011: begin
            if (!rm_legal(funct3) || rs2 != 5'd0) ill = 1'b1;
            o.rd_rf  = RF_FP;
            o.rs1_rf = RF_FP;
            o.imm    = {27'd0, rs2};
          end
          // sign injection and min/max
          5'b00100, 5'b00101: begin
            if (funct3 > ((funct5 == 5'b00100) ? 3'd2 : 3'd1)) ill = 1'b1;
            o.rd_rf  = RF_FP;
            o.rs1_rf = RF_FP;
            o.rs2_rf = RF_FP;
            o.rs2    = rs2;
          end
          // fcvt between formats
          5'b01000: begin
            if (!rm_legal(funct3) || rs2 != {4'd0, ~i[25]}) ill = 1'b1;
            o.rd_rf  = RF_FP;
            o.rs1_rf = RF_FP;
            o.imm    = {27'd0, rs2};
          end
          // compare
          5'b10100: begin
            if (funct3 > 3'd2) ill = 1'b1;
            o.rd_rf  = RF_INT;
            o.rs1_rf = RF_FP;
            o.rs2_rf = RF_FP;
            o.rs2    = rs2;
          end
          // fcvt to integer
          5'b11000: begin
            if (!rm_legal(funct3) || rs2 > 5'd3) ill = 1'b1;
            o.rd_rf  = RF_INT;
            o.rs1_rf = RF_FP;
            o.imm    = {27'd0, rs2};
          end
          // fcvt from integer
          5'b11010: begin
            if (!rm_legal(funct3) || rs2 > 5'd3) ill = 1'b1;
            o.rd_rf  = RF_FP;
            o.rs1_rf = RF_INT;
            o.imm    = {27'd0, rs2};
          end
          // fmv to integer and fclass
          5'b11100: begin
            if (funct3 > 3'd1 || rs2 != 5'd0) ill = 1'b1;
            o.rd_rf  = RF_INT;
            o.rs1_rf = RF_FP;
            o.imm    = {27'd0, rs2};
          end
          // fmv from integer
          5'b11110: begin
            if (funct3 != 3'd0 || rs2 != 5'd0) ill = 1'b1;
            o.rd_rf  = RF_FP;
            o.rs1_rf = RF_INT;
            o.imm    = {27'd0, rs2};
          end
          default: ill = 1'b1;
        endcase
      end

      default: ill = 1'b1;
    endcase

    if (ill) return illegal_op(i);
    return o;
  endfunction

  // ref_decode: one instruction, compressed in raw[15:0] when raw[1:0] is
  // not 2'b11 (raw[31:16] is then ignored). The op has fuse FUSE_NONE and
  // npar 0 (compressed) or 1. Reserved encodings give CLS_ILLEGAL with the
  // raw bits, a compressed one zero-extended.
  function automatic knp_op_t ref_decode(logic [31:0] raw);
    knp_op_t o;
    logic [31:0] x;
    logic ok;
    if (raw[1:0] == 2'b11) return ref_decode32(raw);
    x = ref_expand_rvc(raw[15:0], ok);
    if (!ok) return illegal_op({16'd0, raw[15:0]});
    o = ref_decode32(x);
    if (o.cls == CLS_ILLEGAL) return illegal_op({16'd0, raw[15:0]});
    o.npar = 2'd0;
    return o;
  endfunction

  // ref_expand: the 32-bit form of any instruction, ok 0 when illegal
  function automatic logic [31:0] ref_expand(logic [31:0] raw, output logic ok);
    logic [31:0] x;
    if (raw[1:0] == 2'b11) x = raw;
    else x = ref_expand_rvc(raw[15:0], ok);
    ok = (ref_decode(raw).cls != CLS_ILLEGAL);
    return x;
  endfunction

  // ref_fuse: the pair rule on two adjacent instructions (register and
  // opcode conditions only). The caller checks that both lie in one block
  // and that their first parcels share one 32-byte window.
  function automatic knp_fuse_e ref_fuse(logic [31:0] a, logic [31:0] b);
    logic [31:0] xa;
    logic [31:0] xb;
    logic ok_a;
    logic ok_b;
    logic regs_ok;
    logic b_addi;
    logic b_jalr;
    logic b_srli;

    xa = ref_expand(a, ok_a);
    xb = ref_expand(b, ok_b);
    if (!ok_a || !ok_b) return FUSE_NONE;

    regs_ok = (xa[11:7] != 5'd0) && (xb[11:7] == xa[11:7]) && (xb[19:15] == xa[11:7]);
    if (!regs_ok) return FUSE_NONE;

    b_addi = (xb[6:0] == OPC_OP_IMM) && (xb[14:12] == 3'b000);
    b_jalr = (xb[6:0] == OPC_JALR);
    b_srli = (xb[6:0] == OPC_OP_IMM) && (xb[14:12] == 3'b101) && (xb[31:26] == 6'd0);

    if (xa[6:0] == OPC_LUI && b_addi) return FUSE_LUI_ADDI;
    if (xa[6:0] == OPC_AUIPC && b_jalr) return FUSE_AUIPC_JALR;
    if (xa[6:0] == OPC_OP_IMM && xa[14:12] == 3'b001 && b_srli) return FUSE_SLLI_SRLI;
    return FUSE_NONE;
  endfunction

  // ref_fused_op: the micro-op of a pair that ref_fuse accepted as kind.
  // FUSE_NONE gives ref_decode(a).
  function automatic knp_op_t ref_fused_op(logic [31:0] a, logic [31:0] b, knp_fuse_e kind);
    knp_op_t o;
    logic [31:0] xa;
    logic [31:0] xb;
    logic ok;

    if (kind == FUSE_NONE) return ref_decode(a);
    xa = ref_expand(a, ok);
    xb = ref_expand(b, ok);

    o = '0;
    o.fuse = kind;
    o.npar = {1'b0, a[1:0] == 2'b11} + {1'b0, b[1:0] == 2'b11} + 2'd1;
    o.rd_rf = RF_INT;
    o.rd = xa[11:7];
    unique case (kind)
      FUSE_LUI_ADDI: begin
        o.cls = CLS_ALU;
        o.use_imm = 1'b1;
        o.imm = {xa[31:12], xb[31:20]};
      end
      FUSE_AUIPC_JALR: begin
        o.cls = CLS_JUMP;
        o.use_pc = 1'b1;
        o.imm = {xa[31:12], xb[31:20]};
      end
      default: begin
        o.cls = CLS_ALU;
        o.op = 5'd5;
        o.use_imm = 1'b1;
        o.rs1_rf = RF_INT;
        o.rs1 = xa[19:15];
        o.imm = {20'd0, xa[25:20], xb[25:20]};
      end
    endcase
    return o;
  endfunction

  // ref_fault_op: the micro-op of a fetch fault. upper is set when only the
  // upper parcel of a 32-bit instruction faulted and goes to imm bit 0. npar
  // is 0 either way, so the micro-op ofs is the first parcel of the
  // instruction.
  function automatic knp_op_t ref_fault_op(knp_fault_e f, logic upper);
    knp_op_t o;
    o = '0;
    o.cls = CLS_FAULT;
    o.op = (f == FAULT_PAGE) ? EXC_FETCH_PAGE : EXC_FETCH_ACCESS;
    o.imm = {31'd0, upper};
    return o;
  endfunction

  // ref_uc_line: the micro-op cache line of one window, from its entry parcel
  // through its last parcel (16 when the last instruction straddles into the
  // next window), with adjacent instructions paired greedily. parcels holds
  // the window and the next window's first parcel. Returns 0 with a reason
  // when last does not end an instruction. The window and tag fields are left
  // to the caller.
  function automatic logic ref_uc_line(logic [WINDOW_PARCELS:0][15:0] parcels, int entry, int last,
                                       output knp_uc_line_t line, output string why);
    logic [31:0] raw[$];
    int first[$];
    int final_parcel[$];
    int parcel;
    int k;
    knp_fuse_e pair;

    line = '0;
    line.entry = 4'(entry);
    line.last = 5'(last);
    line.straddle = (last == WINDOW_PARCELS);
    why = "";
    if (last < entry || last > WINDOW_PARCELS) begin
      why = $sformatf("last parcel %0d with entry %0d", last, entry);
      return 1'b0;
    end

    // instruction boundaries from the entry parcel
    parcel = entry;
    while (parcel <= last) begin
      if (parcel >= WINDOW_PARCELS) begin
        why = $sformatf("an instruction starts at parcel %0d, past the window", parcel);
        return 1'b0;
      end
      if (parcels[parcel][1:0] == 2'b11) begin
        raw.push_back({parcels[parcel+1], parcels[parcel]});
        final_parcel.push_back(parcel + 1);
      end else begin
        raw.push_back({16'd0, parcels[parcel]});
        final_parcel.push_back(parcel);
      end
      first.push_back(parcel);
      parcel = final_parcel[$] + 1;
    end
    if (final_parcel[$] != last) begin
      why = $sformatf("last parcel %0d is inside the instruction at parcel %0d", last, first[$]);
      return 1'b0;
    end

    // greedy pairing, one micro-op per instruction or pair
    k = 0;
    while (k < raw.size()) begin
      int slot;
      slot = int'(line.count);
      pair = (k + 1 < raw.size()) ? ref_fuse(raw[k], raw[k+1]) : FUSE_NONE;
      line.uop[slot].first = 5'(first[k]);
      if (pair != FUSE_NONE) begin
        line.uop[slot].op   = ref_fused_op(raw[k], raw[k+1], pair);
        line.uop[slot].last = 5'(final_parcel[k+1]);
        k += 2;
      end else begin
        line.uop[slot].op   = ref_decode(raw[k]);
        line.uop[slot].last = 5'(final_parcel[k]);
        k += 1;
      end
      line.count++;
    end
    return 1'b1;
  endfunction

  // one instruction of a fetch block as the aligner sees it
  typedef struct {
    logic [31:0] raw;
    knp_ofs_t    first_ofs;
    knp_fault_e  fault;
    logic        fault_upper;
  } knp_ref_inst_t;

  // knp_ref_block: one fetch block and its expected micro-ops.
  //   add(raw, first_ofs)        appends an instruction in program order
  //   add_fault(f, ofs, upper)   appends the fault that ends the block
  //   pairs()                    greedy pairing, one flag per instruction
  //                              that starts a fused pair (fuse_next)
  //   expand(uops)               the micro-op sequence of the block
  // taken marks the last instruction as a predicted-taken end with
  // pred_target; a fault never carries pred_taken.
  class knp_ref_block;
    knp_ftq_ptr_t ptr;
    knp_vaddr_t start;
    logic bad;
    logic taken;
    knp_vaddr_t pred_target;
    knp_ref_inst_t inst[$];

    function new(knp_ftq_ptr_t ptr, knp_vaddr_t start, logic bad = 1'b0, logic taken = 1'b0,
                 knp_vaddr_t pred_target = '0);
      this.ptr = ptr;
      this.start = start;
      this.bad = bad;
      this.taken = taken;
      this.pred_target = pred_target;
    endfunction

    function void add(logic [31:0] raw, knp_ofs_t first_ofs);
      knp_ref_inst_t e;
      e.raw = raw;
      e.first_ofs = first_ofs;
      e.fault = FAULT_NONE;
      e.fault_upper = 1'b0;
      inst.push_back(e);
    endfunction

    function void add_fault(knp_fault_e f, knp_ofs_t first_ofs, logic upper);
      knp_ref_inst_t e;
      e.raw = '0;
      e.first_ofs = first_ofs;
      e.fault = f;
      e.fault_upper = upper;
      inst.push_back(e);
    endfunction

    function knp_vaddr_t pc_of(int k);
      return start + knp_vaddr_t'({inst[k].first_ofs, 1'b0});
    endfunction

    function logic same_window(int k, int m);
      return pc_of(k) [VA_W-1:5] == pc_of(m) [VA_W-1:5];
    endfunction

    function logic is_len32(int k);
      return inst[k].raw[1:0] == 2'b11;
    endfunction

    function void pairs(output logic first[$]);
      int k;
      first = {};
      foreach (inst[m]) first.push_back(1'b0);
      k = 0;
      while (k + 1 < inst.size()) begin
        if (inst[k].fault == FAULT_NONE && inst[k+1].fault == FAULT_NONE && same_window(
                k, k + 1
            ) && ref_fuse(
                inst[k].raw, inst[k+1].raw
            ) != FUSE_NONE) begin
          first[k] = 1'b1;
          k += 2;
        end else begin
          k += 1;
        end
      end
    endfunction

    function void expand(output knp_uop_t uops[$]);
      logic first[$];
      knp_uop_t u;
      int k;
      int last;

      uops = {};
      pairs(first);
      k = 0;
      while (k < inst.size()) begin
        u = '0;
        u.pc = pc_of(k);
        u.pc_bad = bad;
        u.ptr = ptr;
        if (inst[k].fault != FAULT_NONE) begin
          u.op  = ref_fault_op(inst[k].fault, inst[k].fault_upper);
          u.ofs = inst[k].first_ofs;
          last  = k;
          k += 1;
        end else if (first[k]) begin
          u.op  = ref_fused_op(inst[k].raw, inst[k+1].raw, ref_fuse(inst[k].raw, inst[k+1].raw));
          u.ofs = inst[k+1].first_ofs + knp_ofs_t'(is_len32(k + 1));
          last  = k + 1;
          k += 2;
        end else begin
          u.op  = ref_decode(inst[k].raw);
          u.ofs = inst[k].first_ofs + knp_ofs_t'(is_len32(k));
          last  = k;
          k += 1;
        end
        if (taken && last == inst.size() - 1 && inst[last].fault == FAULT_NONE) begin
          u.pred_taken  = 1'b1;
          u.pred_target = pred_target;
        end
        uops.push_back(u);
      end
    endfunction

  endclass

endpackage
