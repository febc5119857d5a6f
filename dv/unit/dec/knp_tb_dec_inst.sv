module knp_tb_dec_inst;

  import knp_pkg::*;
  import knp_uop_pkg::*;
  import knp_ref_pkg::*;

  localparam int unsigned FILLS_PER_CODE = 8;
  localparam int unsigned RANDOM_WORDS = 1_000_000;
  localparam int unsigned PRINT_LIMIT = 25;
  localparam int unsigned TIME_LIMIT = 50_000_000;
  localparam int unsigned CLASS_COUNT = 14;

  typedef enum int {
    SET_MODEL,
    SET_RVC,
    SET_RVC_UPPER,
    SET_SWEEP32,
    SET_FP_SELECT,
    SET_SYSTEM,
    SET_RANDOM32,
    SET_COUNT
  } set_e;

  logic    [31:0] raw;
  knp_op_t        op;

  knp_dec_inst u_dut (
      .i_raw(raw),
      .o_op (op)
  );

  longint unsigned rng_state;
  int unsigned seed;
  int unsigned checked[SET_COUNT];
  int unsigned failed_set[SET_COUNT];
  int unsigned failed_class[CLASS_COUNT];
  int unsigned seen_class[CLASS_COUNT];
  int unsigned printed;
  int unsigned model_errors;
  logic [31:0] system_words[7] = '{
      ENC_ECALL,
      ENC_EBREAK,
      ENC_SRET,
      ENC_MRET,
      ENC_WFI,
      32'h1200_0073,
      32'h0000_100f
  };

  // xorshift64
  function automatic logic [31:0] rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[47:16];
  endfunction

  function automatic string op_fields(knp_op_t o);
    return $sformatf(
        "cls=%0d op=%0d word=%0d pc=%0d imm?=%0d rd=%0d:%0d rs1=%0d:%0d rs2=%0d:%0d rs3=%0d:%0d rm=%0d fmt=%0d imm=%08h fuse=%0d npar=%0d",
        o.cls,
        o.op,
        o.word,
        o.use_pc,
        o.use_imm,
        o.rd_rf,
        o.rd,
        o.rs1_rf,
        o.rs1,
        o.rs2_rf,
        o.rs2,
        o.rs3_rf,
        o.rs3,
        o.rm,
        o.fmt,
        o.imm,
        o.fuse,
        o.npar
    );
  endfunction

  function automatic string op_diff(knp_op_t seen, knp_op_t expected);
    string s;
    s = "";
    if (seen.cls !== expected.cls) s = {s, " cls"};
    if (seen.op !== expected.op) s = {s, " op"};
    if (seen.word !== expected.word) s = {s, " word"};
    if (seen.use_pc !== expected.use_pc) s = {s, " use_pc"};
    if (seen.use_imm !== expected.use_imm) s = {s, " use_imm"};
    if (seen.rd_rf !== expected.rd_rf || seen.rd !== expected.rd) s = {s, " rd"};
    if (seen.rs1_rf !== expected.rs1_rf || seen.rs1 !== expected.rs1) s = {s, " rs1"};
    if (seen.rs2_rf !== expected.rs2_rf || seen.rs2 !== expected.rs2) s = {s, " rs2"};
    if (seen.rs3_rf !== expected.rs3_rf || seen.rs3 !== expected.rs3) s = {s, " rs3"};
    if (seen.rm !== expected.rm) s = {s, " rm"};
    if (seen.fmt !== expected.fmt) s = {s, " fmt"};
    if (seen.imm !== expected.imm) s = {s, " imm"};
    if (seen.fuse !== expected.fuse) s = {s, " fuse"};
    if (seen.npar !== expected.npar) s = {s, " npar"};
    return s;
  endfunction

  task automatic check(logic [31:0] word, set_e set);
    knp_op_t expected;
    raw = word;
    #1;
    expected = ref_decode(word);
    checked[set]++;
    seen_class[expected.cls]++;
    if (op !== expected) begin
      failed_set[set]++;
      failed_class[expected.cls]++;
      if (printed < PRINT_LIMIT) begin
        printed++;
        $display("mismatch set=%s raw=%08h fields:%s", set.name(), word, op_diff(op, expected));
        $display("  expected %s", op_fields(expected));
        $display("  seen     %s", op_fields(op));
      end
    end
  endtask

  // model against hand-worked encodings
  task automatic model_expect(logic [31:0] word, knp_op_t expected);
    knp_op_t got;
    got = ref_decode(word);
    checked[SET_MODEL]++;
    if (got !== expected) begin
      model_errors++;
      $display("model error raw=%08h fields:%s", word, op_diff(got, expected));
      $display("  hand     %s", op_fields(expected));
      $display("  model    %s", op_fields(got));
    end
  endtask

  // a compressed parcel against its 32-bit equivalent, npar aside
  task automatic model_same(logic [15:0] parcel, logic [31:0] word);
    knp_op_t narrow;
    knp_op_t wide;
    narrow = ref_decode({16'd0, parcel});
    wide = ref_decode(word);
    wide.npar = 2'd0;
    checked[SET_MODEL]++;
    if (narrow !== wide || narrow.cls == CLS_ILLEGAL) begin
      model_errors++;
      $display("model error rvc=%04h vs %08h fields:%s", parcel, word, op_diff(narrow, wide));
    end
  endtask

  task automatic model_illegal(logic [31:0] word);
    checked[SET_MODEL]++;
    if (ref_decode(word).cls != CLS_ILLEGAL) begin
      model_errors++;
      $display("model error raw=%08h should be illegal", word);
    end
  endtask

  function automatic knp_op_t mk(knp_cls_e cls, logic [4:0] op_code, knp_rf_e rd_rf, logic [4:0] rd,
                                 knp_rf_e rs1_rf, logic [4:0] rs1, knp_rf_e rs2_rf, logic [4:0] rs2,
                                 logic [31:0] imm, logic [1:0] npar);
    knp_op_t o;
    o = '0;
    o.cls = cls;
    o.op = op_code;
    o.rd_rf = rd_rf;
    o.rd = rd;
    o.rs1_rf = rs1_rf;
    o.rs1 = rs1;
    o.rs2_rf = rs2_rf;
    o.rs2 = rs2;
    o.imm = imm;
    o.npar = npar;
    return o;
  endfunction

  task automatic model_self_check();
    knp_op_t e;

    // addi a0, a0, 1
    e = mk(CLS_ALU, 0, RF_INT, 10, RF_INT, 10, RF_NONE, 0, 1, 1);
    e.use_imm = 1;
    model_expect(32'h0015_0513, e);
    e.npar = 0;
    model_expect(32'h0000_0505, e);

    // lui a0, 0x12345 and auipc ra, 0
    e = mk(CLS_ALU, 0, RF_INT, 10, RF_NONE, 0, RF_NONE, 0, 32'h1234_5000, 1);
    e.use_imm = 1;
    model_expect(32'h1234_5537, e);
    e = mk(CLS_ALU, 0, RF_INT, 1, RF_NONE, 0, RF_NONE, 0, 0, 1);
    e.use_imm = 1;
    e.use_pc = 1;
    model_expect(32'h0000_0097, e);

    // jalr ra, 0(ra), ret, jal ra, 16
    model_expect(32'h0000_80e7, mk(CLS_JUMP, 0, RF_INT, 1, RF_INT, 1, RF_NONE, 0, 0, 1));
    model_expect(32'h0000_8067, mk(CLS_JUMP, 0, RF_INT, 0, RF_INT, 1, RF_NONE, 0, 0, 1));
    e = mk(CLS_JUMP, 0, RF_INT, 1, RF_NONE, 0, RF_NONE, 0, 16, 1);
    e.use_pc = 1;
    model_expect(32'h0100_00ef, e);

    // beq a0, a1, 8
    model_expect(32'h00b5_0463, mk(CLS_BRANCH, 0, RF_NONE, 0, RF_INT, 10, RF_INT, 11, 8, 1));

    // sd ra, 8(sp), ld ra, 8(sp), fld fa0, 0(a0), fsd fa0, 8(sp)
    model_expect(32'h0011_3423, mk(CLS_STORE, 3, RF_NONE, 0, RF_INT, 2, RF_INT, 1, 8, 1));
    model_expect(32'h0081_3083, mk(CLS_LOAD, 3, RF_INT, 1, RF_INT, 2, RF_NONE, 0, 8, 1));
    model_expect(32'h0005_3507, mk(CLS_LOAD, 3, RF_FP, 10, RF_INT, 10, RF_NONE, 0, 0, 1));
    model_expect(32'h00a1_3427, mk(CLS_STORE, 3, RF_NONE, 0, RF_INT, 2, RF_FP, 10, 8, 1));

    // slli, srli and srai a0, a0
    e = mk(CLS_ALU, 1, RF_INT, 10, RF_INT, 10, RF_NONE, 0, 32, 1);
    e.use_imm = 1;
    model_expect(32'h0205_1513, e);
    e.op = 5;
    model_expect(32'h0205_5513, e);
    e.op  = 13;
    e.imm = 1;
    model_expect(32'h4015_5513, e);

    // addiw a0, a0, 1, mul a0, a0, a1
    e = mk(CLS_ALU, 0, RF_INT, 10, RF_INT, 10, RF_NONE, 0, 1, 1);
    e.use_imm = 1;
    e.word = 1;
    model_expect(32'h0015_051b, e);
    model_expect(32'h02b5_0533, mk(CLS_MULDIV, 0, RF_INT, 10, RF_INT, 10, RF_INT, 11, 0, 1));

    // amoadd.w a0, a1, (a2) and lr.d a0, (a1)
    e = mk(CLS_AMO, 0, RF_INT, 10, RF_INT, 12, RF_INT, 11, 0, 1);
    e.word = 1;
    model_expect(32'h00b6_252f, e);
    model_expect(32'h1005_b52f, mk(CLS_AMO, 2, RF_INT, 10, RF_INT, 11, RF_NONE, 0, 0, 1));

    // fence iorw, iorw, fence.i, csrrs a0, mstatus, x0, ecall, wfi, sfence.vma
    model_expect(32'h0ff0_000f, mk(CLS_FENCE, 0, RF_NONE, 0, RF_NONE, 0, RF_NONE, 0, 32'h0ff, 1));
    model_expect(32'h0000_100f, mk(CLS_FENCE, 1, RF_NONE, 0, RF_NONE, 0, RF_NONE, 0, 0, 1));
    model_expect(32'h3000_2573, mk(CLS_CSR, 2, RF_INT, 10, RF_INT, 0, RF_NONE, 0, 32'h300, 1));
    model_expect(32'h0000_0073, mk(CLS_SYSTEM, 0, RF_NONE, 0, RF_NONE, 0, RF_NONE, 0, 0, 1));
    model_expect(32'h1050_0073, mk(CLS_SYSTEM, 4, RF_NONE, 0, RF_NONE, 0, RF_NONE, 0, 0, 1));
    model_expect(32'h1200_0073, mk(CLS_SYSTEM, 5, RF_NONE, 0, RF_INT, 0, RF_INT, 0, 0, 1));

    // fadd.d fa0, fa0, fa1 (dynamic rounding), fcvt.d.w fa0, a0, fmv.x.d a0, fa0
    e = mk(CLS_FPU, 0, RF_FP, 10, RF_FP, 10, RF_FP, 11, 0, 1);
    e.rm = 7;
    e.fmt = 1;
    model_expect(32'h02b5_7553, e);
    e = mk(CLS_FPU, 5'b11010, RF_FP, 10, RF_INT, 10, RF_NONE, 0, 0, 1);
    e.fmt = 1;
    model_expect(32'hd205_0553, e);
    e = mk(CLS_FPU, 5'b11100, RF_INT, 10, RF_FP, 10, RF_NONE, 0, 0, 1);
    e.fmt = 1;
    model_expect(32'he205_0553, e);

    // compressed forms against their expansions
    model_same(16'h0505, 32'h0015_0513);
    model_same(16'h557d, 32'hfff0_0513);
    model_same(16'h6505, 32'h0000_1537);
    model_same(16'h7139, 32'hfc01_0113);
    model_same(16'h1141, 32'hff01_0113);
    model_same(16'hfc06, 32'h0211_3c23);
    model_same(16'h70e2, 32'h0381_3083);
    model_same(16'h8082, 32'h0000_8067);
    model_same(16'h8522, 32'h0080_0533);
    model_same(16'h9782, 32'h0007_80e7);
    model_same(16'h9002, 32'h0010_0073);
    model_same(16'h0080, 32'h0401_0413);
    model_same(16'h0001, 32'h0000_0013);

    // reserved encodings
    model_illegal(32'h0000_0000);
    model_illegal(32'h0000_4002);
    model_illegal(32'h0000_6002);
    model_illegal(32'h0000_6001);
    model_illegal(32'h0000_6101);
    model_illegal(32'h0000_8002);
    model_illegal(32'h0000_2001);
    model_illegal(32'h0000_9c41);
    model_illegal(32'h0000_8000);
    model_illegal(32'h4015_1513);
    model_illegal(32'h0205_151b);
    model_illegal(32'h1015_b52f);
    model_illegal(32'h0000_4073);
    model_illegal(32'h0000_0173);
    model_illegal(32'h04b5_7553);
    model_illegal(32'h02b5_5553);
    model_illegal(32'hffff_ffff);
    model_fusion_check();
    model_block_check();
  endtask

  task automatic fuse_expect(logic [31:0] a, logic [31:0] b, knp_fuse_e kind, knp_op_t expected);
    knp_fuse_e got_kind;
    knp_op_t   got;
    got_kind = ref_fuse(a, b);
    checked[SET_MODEL]++;
    if (got_kind != kind) begin
      model_errors++;
      $display("model error pair %08h %08h fused as %s, hand %s", a, b, got_kind.name(),
               kind.name());
      return;
    end
    if (kind == FUSE_NONE) return;
    got = ref_fused_op(a, b, kind);
    if (got !== expected) begin
      model_errors++;
      $display("model error pair %08h %08h fields:%s", a, b, op_diff(got, expected));
    end
  endtask

  // fused pairs worked by hand
  task automatic model_fusion_check();
    knp_op_t e;

    // lui a0, 0x12345 + addi a0, a0, 0x678
    e = mk(CLS_ALU, 0, RF_INT, 10, RF_NONE, 0, RF_NONE, 0, 32'h1234_5678, 3);
    e.use_imm = 1;
    e.fuse = FUSE_LUI_ADDI;
    fuse_expect(32'h1234_5537, 32'h6785_0513, FUSE_LUI_ADDI, e);

    // c.lui a1, 1 + c.addi a1, 1
    e = mk(CLS_ALU, 0, RF_INT, 11, RF_NONE, 0, RF_NONE, 0, 32'h0000_1001, 1);
    e.use_imm = 1;
    e.fuse = FUSE_LUI_ADDI;
    fuse_expect(32'h0000_6585, 32'h0000_0585, FUSE_LUI_ADDI, e);

    // auipc ra, 0 + jalr ra, 0(ra), and + c.jalr ra
    e = mk(CLS_JUMP, 0, RF_INT, 1, RF_NONE, 0, RF_NONE, 0, 0, 3);
    e.use_pc = 1;
    e.fuse = FUSE_AUIPC_JALR;
    fuse_expect(32'h0000_0097, 32'h0000_80e7, FUSE_AUIPC_JALR, e);
    e.npar = 2;
    fuse_expect(32'h0000_0097, 32'h0000_9082, FUSE_AUIPC_JALR, e);

    // slli a0, a0, 32 + srli a0, a0, 32, and c.slli s0, 3 + c.srli s0, 3
    e = mk(CLS_ALU, 5, RF_INT, 10, RF_INT, 10, RF_NONE, 0, 32'h0000_0820, 3);
    e.use_imm = 1;
    e.fuse = FUSE_SLLI_SRLI;
    fuse_expect(32'h0205_1513, 32'h0205_5513, FUSE_SLLI_SRLI, e);
    e = mk(CLS_ALU, 5, RF_INT, 8, RF_INT, 8, RF_NONE, 0, 32'h0000_00c3, 1);
    e.use_imm = 1;
    e.fuse = FUSE_SLLI_SRLI;
    fuse_expect(32'h0000_040e, 32'h0000_800d, FUSE_SLLI_SRLI, e);

    // near misses: other rd, x0, srai, c.li
    fuse_expect(32'h1234_5537, 32'h0015_0593, FUSE_NONE, e);
    fuse_expect(32'h1234_5037, 32'h0000_0013, FUSE_NONE, e);
    fuse_expect(32'h0205_1513, 32'h4205_5513, FUSE_NONE, e);
    fuse_expect(32'h0000_6505, 32'h0000_4505, FUSE_NONE, e);
  endtask

  task automatic uop_expect(knp_uop_t got, knp_uop_t expected, string what);
    checked[SET_MODEL]++;
    if (got !== expected) begin
      model_errors++;
      $display("model error in %s: pc %h/%h ofs %0d/%0d pred %0d/%0d fields:%s", what, got.pc,
               expected.pc, got.ofs, expected.ofs, got.pred_taken, expected.pred_taken, op_diff(
               got.op, expected.op));
    end
  endtask

  // block expansion worked by hand: pairing, window rule, pc, ofs, pred_taken, fault
  task automatic model_block_check();
    knp_ref_block block;
    knp_uop_t uops[$];
    knp_uop_t e;
    logic first[$];

    // two fused pairs, the second one in the next window and ending a taken block
    block = new(6'd7, 48'h1234_5018, 1'b0, 1'b1, 48'h0000_0000_0abc);
    block.add(32'h1234_5537, 0);
    block.add(32'h6785_0513, 2);
    block.add(32'h0000_6585, 4);
    block.add(32'h0000_0585, 5);
    block.expand(uops);
    checked[SET_MODEL]++;
    if (uops.size() != 2) begin
      model_errors++;
      $display("model error: %0d micro-ops for two pairs", uops.size());
    end else begin
      e = '0;
      e.op = ref_fused_op(32'h1234_5537, 32'h6785_0513, FUSE_LUI_ADDI);
      e.pc = 48'h1234_5018;
      e.ptr = 6'd7;
      e.ofs = 3;
      uop_expect(uops[0], e, "first pair");
      e.op = ref_fused_op(32'h0000_6585, 32'h0000_0585, FUSE_LUI_ADDI);
      e.pc = 48'h1234_5020;
      e.ofs = 5;
      e.pred_taken = 1'b1;
      e.pred_target = 48'h0000_0000_0abc;
      uop_expect(uops[1], e, "second pair");
    end

    // the same pair across a window boundary stays two micro-ops
    block = new(6'd8, 48'h1234_501c);
    block.add(32'h1234_5537, 0);
    block.add(32'h6785_0513, 2);
    block.expand(uops);
    checked[SET_MODEL]++;
    if (uops.size() != 2 || uops[0].ofs != 1 || uops[1].pc != 48'h1234_5020 || uops[1].ofs != 3
        || uops[1].op.fuse != FUSE_NONE) begin
      model_errors++;
      $display("model error: pair across windows");
    end

    // greedy pairing: lui a0, lui a0, addi a0
    block = new(6'd9, 48'h0000_1000);
    block.add(32'h1234_5537, 0);
    block.add(32'h1234_5537, 2);
    block.add(32'h6785_0513, 4);
    block.pairs(first);
    checked[SET_MODEL]++;
    if (first.size() != 3 || first[0] || !first[1] || first[2]) begin
      model_errors++;
      $display("model error: greedy pairing");
    end

    // a straddler whose upper parcel faults on the next page ends a taken block
    // and never carries pred_taken
    block = new(6'd10, 48'h0000_1ffa, 1'b0, 1'b1, 48'h0000_0000_4000);
    block.add(32'h1234_5537, 0);
    block.add_fault(FAULT_PAGE, 2, 1'b1);
    block.expand(uops);
    e = '0;
    e.op = ref_fault_op(FAULT_PAGE, 1'b1);
    e.pc = 48'h0000_1ffe;
    e.ptr = 6'd10;
    e.ofs = 2;
    checked[SET_MODEL]++;
    if (uops.size() != 2 || e.op.cls != CLS_FAULT || e.op.op != 5'd12 || e.op.imm != 32'd1 ||
        e.op.npar != 0) begin
      model_errors++;
      $display("model error: fault block");
    end else begin
      uop_expect(uops[1], e, "fault");
    end
  endtask

  // a 32-bit word with random fields, biased towards zero registers and small selectors
  function automatic logic [31:0] fill(logic [4:0] major, logic [2:0] funct3, logic [6:0] funct7);
    logic [31:0] w;
    w = rand32();
    w[6:0] = {major, 2'b11};
    w[14:12] = funct3;
    w[31:25] = funct7;
    if (rand32() % 4 == 0) w[11:7] = '0;
    if (rand32() % 4 == 0) w[19:15] = '0;
    if (rand32() % 3 == 0) w[24:20] = 5'(rand32() % 4);
    return w;
  endfunction

  initial begin
    #(TIME_LIMIT);
    $display("FAIL watchdog: dec_inst did not finish in %0d time units", TIME_LIMIT);
    $fatal(1);
  end

  initial begin
    logic [31:0] word;
    int unsigned failures;

    rng_state = 64'h9e37_79b9_7f4a_7c15;
    seed = 0;
    if ($value$plusargs("knp_seed=%d", seed)) rng_state ^= 64'(seed) * 64'h9e37_79b9_7f4a_7c15;
    $display("generator seed %0d", seed);
    printed = 0;
    model_errors = 0;
    foreach (checked[k]) begin
      checked[k] = 0;
      failed_set[k] = 0;
    end
    foreach (failed_class[k]) begin
      failed_class[k] = 0;
      seen_class[k]   = 0;
    end

    model_self_check();

    // every compressed parcel, with zero and with random upper halves
    for (int v = 0; v < 65536; v++) begin
      if (v[1:0] == 2'b11) continue;
      check({16'd0, 16'(v)}, SET_RVC);
      word = rand32();
      check({word[15:0], 16'(v)}, SET_RVC_UPPER);
    end

    // every major opcode, funct3 and funct7
    for (int major = 0; major < 32; major++) begin
      for (int funct3 = 0; funct3 < 8; funct3++) begin
        for (int funct7 = 0; funct7 < 128; funct7++) begin
          for (int n = 0; n < FILLS_PER_CODE; n++) begin
            check(fill(5'(major), 3'(funct3), 7'(funct7)), SET_SWEEP32);
          end
        end
      end
    end

    // op-fp with every rs2 selector
    for (int funct3 = 0; funct3 < 8; funct3++) begin
      for (int funct7 = 0; funct7 < 128; funct7++) begin
        for (int sel = 0; sel < 32; sel++) begin
          word = fill(5'b10100, 3'(funct3), 7'(funct7));
          word[24:20] = 5'(sel);
          check(word, SET_FP_SELECT);
        end
      end
    end

    // exact system encodings and every single-bit change of them
    foreach (system_words[k]) begin
      check(system_words[k], SET_SYSTEM);
      for (int b = 0; b < 32; b++) check(system_words[k] ^ (32'd1 << b), SET_SYSTEM);
    end

    // random words
    for (int n = 0; n < RANDOM_WORDS; n++) begin
      word = rand32();
      if (n % 2 == 0) word[1:0] = 2'b11;
      check(word, SET_RANDOM32);
    end

    // report
    failures = 0;
    for (int k = 0; k < SET_COUNT; k++) begin
      $display("set %-14s checked %7d mismatches %7d", set_e'(k), checked[k], failed_set[k]);
      failures += failed_set[k];
    end
    for (int k = 0; k < CLASS_COUNT; k++) begin
      $display("class %-12s expected %7d mismatches %7d", knp_cls_e'(k), seen_class[k],
               failed_class[k]);
    end

    if (model_errors != 0) begin
      $display("FAIL dec_inst: %0d reference model self-check errors", model_errors);
      $fatal(1);
    end
    for (int k = 0; k < CLASS_COUNT; k++) begin
      if (seen_class[k] == 0 && knp_cls_e'(k) != CLS_FAULT) begin
        $display("FAIL dec_inst: no stimulus decoded as %s", knp_cls_e'(k));
        $fatal(1);
      end
    end
    if (failures != 0) begin
      $display("FAIL dec_inst: %0d mismatches", failures);
      $fatal(1);
    end
    $display("PASS dec_inst: %0d instructions", checked.sum());
    $finish;
  end

endmodule
