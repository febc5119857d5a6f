module knp_dec_rvc (
    input  logic [15:0] i_parcel,
    output logic [31:0] o_inst,
    output logic        o_illegal
);

  // major opcodes of the expansions
  localparam logic [6:0] OPC_LOAD = 7'b0000011;
  localparam logic [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OPC_OP_IMM = 7'b0010011;
  localparam logic [6:0] OPC_OP_IMM_32 = 7'b0011011;
  localparam logic [6:0] OPC_STORE = 7'b0100011;
  localparam logic [6:0] OPC_STORE_FP = 7'b0100111;
  localparam logic [6:0] OPC_OP = 7'b0110011;
  localparam logic [6:0] OPC_LUI = 7'b0110111;
  localparam logic [6:0] OPC_OP_32 = 7'b0111011;
  localparam logic [6:0] OPC_BRANCH = 7'b1100011;
  localparam logic [6:0] OPC_JALR = 7'b1100111;
  localparam logic [6:0] OPC_JAL = 7'b1101111;
  localparam logic [31:0] INST_EBREAK = 32'h0010_0073;

  localparam logic [4:0] REG_ZERO = 5'd0;
  localparam logic [4:0] REG_RA = 5'd1;
  localparam logic [4:0] REG_SP = 5'd2;

  // 32-bit instruction formats
  function automatic logic [31:0] enc_r(logic [6:0] funct7_bits, logic [4:0] src2, logic [4:0] src1,
                                        logic [2:0] funct3_bits, logic [4:0] dest,
                                        logic [6:0] major);
    return {funct7_bits, src2, src1, funct3_bits, dest, major};
  endfunction

  function automatic logic [31:0] enc_i(logic [11:0] imm, logic [4:0] src1, logic [2:0] funct3_bits,
                                        logic [4:0] dest, logic [6:0] major);
    return {imm, src1, funct3_bits, dest, major};
  endfunction

  function automatic logic [31:0] enc_s(logic [11:0] imm, logic [4:0] src2, logic [4:0] src1,
                                        logic [2:0] funct3_bits, logic [6:0] major);
    return {imm[11:5], src2, src1, funct3_bits, imm[4:0], major};
  endfunction

  function automatic logic [31:0] enc_b(logic [12:1] imm, logic [4:0] src1,
                                        logic [2:0] funct3_bits);
    return {imm[12], imm[10:5], REG_ZERO, src1, funct3_bits, imm[4:1], imm[11], OPC_BRANCH};
  endfunction

  function automatic logic [31:0] enc_j(logic [20:1] imm, logic [4:0] dest);
    return {imm[20], imm[10:1], imm[11], imm[19:12], dest, OPC_JAL};
  endfunction

  logic [ 1:0] quadrant;
  logic [ 2:0] funct3;
  logic [ 4:0] rd;
  logic [ 4:0] rs2;
  logic [ 4:0] rd_short;
  logic [ 4:0] rs1_short;
  logic [ 5:0] imm6;
  logic [11:0] imm6_sext;
  logic [ 5:0] shamt;
  logic [11:0] addi4spn_imm;
  logic [11:0] addi16sp_imm;
  logic [11:0] lw_ofs;
  logic [11:0] ld_ofs;
  logic [11:0] lwsp_ofs;
  logic [11:0] ldsp_ofs;
  logic [11:0] swsp_ofs;
  logic [11:0] sdsp_ofs;
  logic [20:1] jump_ofs;
  logic [12:1] branch_ofs;

  // fields
  assign quadrant = i_parcel[1:0];
  assign funct3 = i_parcel[15:13];
  assign rd = i_parcel[11:7];
  assign rs2 = i_parcel[6:2];
  assign rd_short = {2'b01, i_parcel[4:2]};
  assign rs1_short = {2'b01, i_parcel[9:7]};
  assign imm6 = {i_parcel[12], i_parcel[6:2]};
  assign imm6_sext = {{6{i_parcel[12]}}, imm6};
  assign shamt = imm6;

  // immediates and offsets
  assign addi4spn_imm = {2'b00, i_parcel[10:7], i_parcel[12:11], i_parcel[5], i_parcel[6], 2'b00};
  assign addi16sp_imm = {
    {3{i_parcel[12]}}, i_parcel[4:3], i_parcel[5], i_parcel[2], i_parcel[6], 4'b0000
  };
  assign lw_ofs = {5'b00000, i_parcel[5], i_parcel[12:10], i_parcel[6], 2'b00};
  assign ld_ofs = {4'b0000, i_parcel[6:5], i_parcel[12:10], 3'b000};
  assign lwsp_ofs = {4'b0000, i_parcel[3:2], i_parcel[12], i_parcel[6:4], 2'b00};
  assign ldsp_ofs = {3'b000, i_parcel[4:2], i_parcel[12], i_parcel[6:5], 3'b000};
  assign swsp_ofs = {4'b0000, i_parcel[8:7], i_parcel[12:9], 2'b00};
  assign sdsp_ofs = {3'b000, i_parcel[9:7], i_parcel[12:10], 3'b000};
  assign jump_ofs = {
    {10{i_parcel[12]}},
    i_parcel[8],
    i_parcel[10:9],
    i_parcel[6],
    i_parcel[7],
    i_parcel[2],
    i_parcel[11],
    i_parcel[5:3]
  };
  assign branch_ofs = {
    {5{i_parcel[12]}}, i_parcel[6:5], i_parcel[2], i_parcel[11:10], i_parcel[4:3]
  };

  always_comb begin
    o_inst = '0;
    o_illegal = 1'b0;
    unique case (quadrant)

      // quadrant 0
      2'b00: begin
        unique case (funct3)
          3'b000: begin
            o_inst = enc_i(addi4spn_imm, REG_SP, 3'b000, rd_short, OPC_OP_IMM);
            o_illegal = (i_parcel[12:5] == 8'd0);
          end
          3'b001:  o_inst = enc_i(ld_ofs, rs1_short, 3'b011, rd_short, OPC_LOAD_FP);
          3'b010:  o_inst = enc_i(lw_ofs, rs1_short, 3'b010, rd_short, OPC_LOAD);
          3'b011:  o_inst = enc_i(ld_ofs, rs1_short, 3'b011, rd_short, OPC_LOAD);
          3'b101:  o_inst = enc_s(ld_ofs, rd_short, rs1_short, 3'b011, OPC_STORE_FP);
          3'b110:  o_inst = enc_s(lw_ofs, rd_short, rs1_short, 3'b010, OPC_STORE);
          3'b111:  o_inst = enc_s(ld_ofs, rd_short, rs1_short, 3'b011, OPC_STORE);
          default: o_illegal = 1'b1;
        endcase
      end

      // quadrant 1
      2'b01: begin
        unique case (funct3)
          3'b000:  o_inst = enc_i(imm6_sext, rd, 3'b000, rd, OPC_OP_IMM);
          3'b001: begin
            o_inst = enc_i(imm6_sext, rd, 3'b000, rd, OPC_OP_IMM_32);
            o_illegal = (rd == REG_ZERO);
          end
          3'b010:  o_inst = enc_i(imm6_sext, REG_ZERO, 3'b000, rd, OPC_OP_IMM);
          3'b011: begin
            if (rd == REG_SP) begin
              o_inst = enc_i(addi16sp_imm, REG_SP, 3'b000, REG_SP, OPC_OP_IMM);
            end else begin
              o_inst = {{14{i_parcel[12]}}, imm6, rd, OPC_LUI};
            end
            o_illegal = (imm6 == 6'd0);
          end
          3'b100: begin
            unique case (i_parcel[11:10])
              2'b00: o_inst = enc_i({6'b000000, shamt}, rs1_short, 3'b101, rs1_short, OPC_OP_IMM);
              2'b01: o_inst = enc_i({6'b010000, shamt}, rs1_short, 3'b101, rs1_short, OPC_OP_IMM);
              2'b10: o_inst = enc_i(imm6_sext, rs1_short, 3'b111, rs1_short, OPC_OP_IMM);
              default: begin
                unique case ({
                  i_parcel[12], i_parcel[6:5]
                })
                  3'b000:  o_inst = enc_r(7'h20, rd_short, rs1_short, 3'b000, rs1_short, OPC_OP);
                  3'b001:  o_inst = enc_r(7'h00, rd_short, rs1_short, 3'b100, rs1_short, OPC_OP);
                  3'b010:  o_inst = enc_r(7'h00, rd_short, rs1_short, 3'b110, rs1_short, OPC_OP);
                  3'b011:  o_inst = enc_r(7'h00, rd_short, rs1_short, 3'b111, rs1_short, OPC_OP);
                  3'b100:  o_inst = enc_r(7'h20, rd_short, rs1_short, 3'b000, rs1_short, OPC_OP_32);
                  3'b101:  o_inst = enc_r(7'h00, rd_short, rs1_short, 3'b000, rs1_short, OPC_OP_32);
                  default: o_illegal = 1'b1;
                endcase
              end
            endcase
          end
          3'b101:  o_inst = enc_j(jump_ofs, REG_ZERO);
          3'b110:  o_inst = enc_b(branch_ofs, rs1_short, 3'b000);
          default: o_inst = enc_b(branch_ofs, rs1_short, 3'b001);
        endcase
      end

      // quadrant 2
      2'b10: begin
        unique case (funct3)
          3'b000:  o_inst = enc_i({6'b000000, shamt}, rd, 3'b001, rd, OPC_OP_IMM);
          3'b001:  o_inst = enc_i(ldsp_ofs, REG_SP, 3'b011, rd, OPC_LOAD_FP);
          3'b010: begin
            o_inst = enc_i(lwsp_ofs, REG_SP, 3'b010, rd, OPC_LOAD);
            o_illegal = (rd == REG_ZERO);
          end
          3'b011: begin
            o_inst = enc_i(ldsp_ofs, REG_SP, 3'b011, rd, OPC_LOAD);
            o_illegal = (rd == REG_ZERO);
          end
          3'b100: begin
            if (!i_parcel[12]) begin
              if (rs2 == REG_ZERO) begin
                o_inst = enc_i(12'd0, rd, 3'b000, REG_ZERO, OPC_JALR);
                o_illegal = (rd == REG_ZERO);
              end else begin
                o_inst = enc_r(7'h00, rs2, REG_ZERO, 3'b000, rd, OPC_OP);
              end
            end else if (rs2 == REG_ZERO) begin
              if (rd == REG_ZERO) o_inst = INST_EBREAK;
              else o_inst = enc_i(12'd0, rd, 3'b000, REG_RA, OPC_JALR);
            end else begin
              o_inst = enc_r(7'h00, rs2, rd, 3'b000, rd, OPC_OP);
            end
          end
          3'b101:  o_inst = enc_s(sdsp_ofs, rs2, REG_SP, 3'b011, OPC_STORE_FP);
          3'b110:  o_inst = enc_s(swsp_ofs, rs2, REG_SP, 3'b010, OPC_STORE);
          default: o_inst = enc_s(sdsp_ofs, rs2, REG_SP, 3'b011, OPC_STORE);
        endcase
      end

      // a 32-bit parcel is not compressed
      default: o_illegal = 1'b1;
    endcase

    if (o_illegal) o_inst = '0;
  end

endmodule
