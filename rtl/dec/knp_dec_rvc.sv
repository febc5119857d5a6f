module knp_dec_rvc
  import knp_uop_pkg::*;
(
    input  logic    [15:0] i_parcel,
    output knp_op_t        o_op
);

  localparam logic [4:0] REG_ZERO = 5'd0;
  localparam logic [4:0] REG_RA = 5'd1;
  localparam logic [4:0] REG_SP = 5'd2;

  // op codes of the base instructions
  localparam logic [4:0] ALU_ADD = 5'd0;
  localparam logic [4:0] ALU_SLL = 5'd1;
  localparam logic [4:0] ALU_XOR = 5'd4;
  localparam logic [4:0] ALU_SRL = 5'd5;
  localparam logic [4:0] ALU_OR = 5'd6;
  localparam logic [4:0] ALU_AND = 5'd7;
  localparam logic [4:0] ALU_SUB = 5'd8;
  localparam logic [4:0] ALU_SRA = 5'd13;
  localparam logic [4:0] MEM_WORD = 5'd2;
  localparam logic [4:0] MEM_DOUBLE = 5'd3;
  localparam logic [4:0] BRANCH_EQ = 5'd0;
  localparam logic [4:0] BRANCH_NE = 5'd1;

  logic    [ 1:0] quadrant;
  logic    [ 2:0] funct3;
  logic    [ 4:0] rd;
  logic    [ 4:0] rs2;
  logic    [ 4:0] rd_short;
  logic    [ 4:0] rs1_short;
  logic    [ 5:0] imm6;
  logic    [31:0] imm6_sext;
  logic    [31:0] shamt_imm;
  logic    [31:0] lui_imm;
  logic    [31:0] addi4spn_imm;
  logic    [31:0] addi16sp_imm;
  logic    [31:0] lw_ofs;
  logic    [31:0] ld_ofs;
  logic    [31:0] lwsp_ofs;
  logic    [31:0] ldsp_ofs;
  logic    [31:0] swsp_ofs;
  logic    [31:0] sdsp_ofs;
  logic    [31:0] jump_ofs;
  logic    [31:0] branch_ofs;
  knp_op_t        op;
  logic           illegal;

  // fields
  assign quadrant = i_parcel[1:0];
  assign funct3 = i_parcel[15:13];
  assign rd = i_parcel[11:7];
  assign rs2 = i_parcel[6:2];
  assign rd_short = {2'b01, i_parcel[4:2]};
  assign rs1_short = {2'b01, i_parcel[9:7]};
  assign imm6 = {i_parcel[12], i_parcel[6:2]};

  // immediates and offsets as the base instruction carries them
  assign imm6_sext = {{27{i_parcel[12]}}, i_parcel[6:2]};
  assign shamt_imm = {26'd0, imm6};
  assign lui_imm = {{15{i_parcel[12]}}, i_parcel[6:2], 12'd0};
  assign addi4spn_imm = {22'd0, i_parcel[10:7], i_parcel[12:11], i_parcel[5], i_parcel[6], 2'b00};
  assign addi16sp_imm = {
    {23{i_parcel[12]}}, i_parcel[4:3], i_parcel[5], i_parcel[2], i_parcel[6], 4'b0000
  };
  assign lw_ofs = {25'd0, i_parcel[5], i_parcel[12:10], i_parcel[6], 2'b00};
  assign ld_ofs = {24'd0, i_parcel[6:5], i_parcel[12:10], 3'b000};
  assign lwsp_ofs = {24'd0, i_parcel[3:2], i_parcel[12], i_parcel[6:4], 2'b00};
  assign ldsp_ofs = {23'd0, i_parcel[4:2], i_parcel[12], i_parcel[6:5], 3'b000};
  assign swsp_ofs = {24'd0, i_parcel[8:7], i_parcel[12:9], 2'b00};
  assign sdsp_ofs = {23'd0, i_parcel[9:7], i_parcel[12:10], 3'b000};
  assign jump_ofs = {
    {21{i_parcel[12]}},
    i_parcel[8],
    i_parcel[10:9],
    i_parcel[6],
    i_parcel[7],
    i_parcel[2],
    i_parcel[11],
    i_parcel[5:3],
    1'b0
  };
  assign branch_ofs = {
    {24{i_parcel[12]}}, i_parcel[6:5], i_parcel[2], i_parcel[11:10], i_parcel[4:3], 1'b0
  };

  always_comb begin
    op = '0;
    illegal = 1'b0;
    unique case (quadrant)

      // quadrant 0
      2'b00: begin
        op.rs1_rf = RF_INT;
        op.rs1 = rs1_short;
        unique case (funct3)
          3'b000: begin
            illegal = (i_parcel[12:5] == 8'd0);
            op.cls = CLS_ALU;
            op.op = ALU_ADD;
            op.use_imm = 1'b1;
            op.imm = addi4spn_imm;
            op.rd_rf = RF_INT;
            op.rd = rd_short;
            op.rs1 = REG_SP;
          end
          3'b001: begin
            op.cls = CLS_LOAD;
            op.op = MEM_DOUBLE;
            op.imm = ld_ofs;
            op.rd_rf = RF_FP;
            op.rd = rd_short;
          end
          3'b010: begin
            op.cls = CLS_LOAD;
            op.op = MEM_WORD;
            op.imm = lw_ofs;
            op.rd_rf = RF_INT;
            op.rd = rd_short;
          end
          3'b011: begin
            op.cls = CLS_LOAD;
            op.op = MEM_DOUBLE;
            op.imm = ld_ofs;
            op.rd_rf = RF_INT;
            op.rd = rd_short;
          end
          3'b101: begin
            op.cls = CLS_STORE;
            op.op = MEM_DOUBLE;
            op.imm = ld_ofs;
            op.rs2_rf = RF_FP;
            op.rs2 = rd_short;
          end
          3'b110: begin
            op.cls = CLS_STORE;
            op.op = MEM_WORD;
            op.imm = lw_ofs;
            op.rs2_rf = RF_INT;
            op.rs2 = rd_short;
          end
          3'b111: begin
            op.cls = CLS_STORE;
            op.op = MEM_DOUBLE;
            op.imm = ld_ofs;
            op.rs2_rf = RF_INT;
            op.rs2 = rd_short;
          end
          default: illegal = 1'b1;
        endcase
      end

      // quadrant 1
      2'b01: begin
        op.cls = CLS_ALU;
        op.use_imm = 1'b1;
        op.imm = imm6_sext;
        op.rd_rf = RF_INT;
        op.rd = rd;
        op.rs1_rf = RF_INT;
        op.rs1 = rd;
        unique case (funct3)
          3'b000: ;
          3'b001: begin
            illegal = (rd == REG_ZERO);
            op.word = 1'b1;
          end
          3'b010: op.rs1 = REG_ZERO;
          3'b011: begin
            illegal = (imm6 == 6'd0);
            if (rd == REG_SP) begin
              op.imm = addi16sp_imm;
            end else begin
              op.imm = lui_imm;
              op.rs1_rf = RF_NONE;
              op.rs1 = REG_ZERO;
            end
          end
          3'b100: begin
            op.rd  = rs1_short;
            op.rs1 = rs1_short;
            unique case (i_parcel[11:10])
              2'b00: begin
                op.op  = ALU_SRL;
                op.imm = shamt_imm;
              end
              2'b01: begin
                op.op  = ALU_SRA;
                op.imm = shamt_imm;
              end
              2'b10: op.op = ALU_AND;
              default: begin
                op.use_imm = 1'b0;
                op.imm = '0;
                op.rs2_rf = RF_INT;
                op.rs2 = rd_short;
                unique case ({
                  i_parcel[12], i_parcel[6:5]
                })
                  3'b000:  op.op = ALU_SUB;
                  3'b001:  op.op = ALU_XOR;
                  3'b010:  op.op = ALU_OR;
                  3'b011:  op.op = ALU_AND;
                  3'b100: begin
                    op.op   = ALU_SUB;
                    op.word = 1'b1;
                  end
                  3'b101:  op.word = 1'b1;
                  default: illegal = 1'b1;
                endcase
              end
            endcase
          end
          3'b101: begin
            op.cls = CLS_JUMP;
            op.use_pc = 1'b1;
            op.use_imm = 1'b0;
            op.imm = jump_ofs;
            op.rd = REG_ZERO;
            op.rs1_rf = RF_NONE;
            op.rs1 = REG_ZERO;
          end
          default: begin
            op.cls = CLS_BRANCH;
            op.op = funct3[0] ? BRANCH_NE : BRANCH_EQ;
            op.use_imm = 1'b0;
            op.imm = branch_ofs;
            op.rd_rf = RF_NONE;
            op.rd = REG_ZERO;
            op.rs1 = rs1_short;
            op.rs2_rf = RF_INT;
            op.rs2 = REG_ZERO;
          end
        endcase
      end

      // quadrant 2
      2'b10: begin
        op.rd_rf = RF_INT;
        op.rd = rd;
        op.rs1_rf = RF_INT;
        op.rs1 = REG_SP;
        unique case (funct3)
          3'b000: begin
            op.cls = CLS_ALU;
            op.op = ALU_SLL;
            op.use_imm = 1'b1;
            op.imm = shamt_imm;
            op.rs1 = rd;
          end
          3'b001: begin
            op.cls = CLS_LOAD;
            op.op = MEM_DOUBLE;
            op.imm = ldsp_ofs;
            op.rd_rf = RF_FP;
          end
          3'b010: begin
            illegal = (rd == REG_ZERO);
            op.cls  = CLS_LOAD;
            op.op   = MEM_WORD;
            op.imm  = lwsp_ofs;
          end
          3'b011: begin
            illegal = (rd == REG_ZERO);
            op.cls  = CLS_LOAD;
            op.op   = MEM_DOUBLE;
            op.imm  = ldsp_ofs;
          end
          3'b100: begin
            op.cls = CLS_JUMP;
            op.rs1 = rd;
            if (!i_parcel[12]) begin
              if (rs2 == REG_ZERO) begin
                illegal = (rd == REG_ZERO);
                op.rd   = REG_ZERO;
              end else begin
                op.cls = CLS_ALU;
                op.rs1 = REG_ZERO;
                op.rs2_rf = RF_INT;
                op.rs2 = rs2;
              end
            end else if (rs2 == REG_ZERO) begin
              if (rd == REG_ZERO) begin
                op = '0;
                op.cls = CLS_SYSTEM;
                op.op = OP_EBREAK;
              end else begin
                op.rd = REG_RA;
              end
            end else begin
              op.cls = CLS_ALU;
              op.rs2_rf = RF_INT;
              op.rs2 = rs2;
            end
          end
          default: begin
            op.cls = CLS_STORE;
            op.op = MEM_DOUBLE;
            op.imm = sdsp_ofs;
            op.rd_rf = RF_NONE;
            op.rd = REG_ZERO;
            op.rs2_rf = RF_INT;
            op.rs2 = rs2;
            unique case (funct3[1:0])
              2'b01:   op.rs2_rf = RF_FP;
              2'b10: begin
                op.op  = MEM_WORD;
                op.imm = swsp_ofs;
              end
              default: ;
            endcase
          end
        endcase
      end

      // a 32-bit parcel is not compressed
      default: illegal = 1'b1;
    endcase

    // reserved encodings carry the parcel
    if (illegal) begin
      op = '0;
      op.cls = CLS_ILLEGAL;
      op.imm = {16'd0, i_parcel};
    end
  end

  assign o_op = op;

endmodule
