module knp_dec_smoke_tb;
  import knp_pkg::*;
  import knp_uop_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned GROUPS = 4000;
  localparam int unsigned MAX_REPORTS = 20;

  logic clk = 1'b0;
  logic rst_n;
  int unsigned errors = 0;
  int unsigned cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  task automatic report(string text);
    errors++;
    if (errors <= MAX_REPORTS) $display("FAIL %s", text);
  endtask

  // single-instruction decoders for the file checks
  logic [31:0] raw_a;
  logic [31:0] raw_b;
  knp_op_t op_a;
  knp_op_t op_b;

  knp_dec_inst u_inst_a (
      .i_raw(raw_a),
      .o_op (op_a)
  );

  knp_dec_inst u_inst_b (
      .i_raw(raw_b),
      .o_op (op_b)
  );

  // compressed form against the assembler's expansion
  task automatic check_pairs(string path);
    int fd;
    int count;
    logic [15:0] short_inst;
    logic [31:0] full_inst;
    knp_op_t expected;
    count = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      report($sformatf("cannot open %s", path));
      return;
    end
    while ($fscanf(
        fd, "%h %h\n", short_inst, full_inst
    ) == 2) begin
      raw_a = {16'd0, short_inst};
      raw_b = full_inst;
      #1;
      expected = op_b;
      expected.npar = 2'd0;
      if (op_b.cls == CLS_ILLEGAL || op_a !== expected) begin
        report($sformatf(
               "pair %04x/%08x: compressed %p, expanded %p", short_inst, full_inst, op_a, op_b));
      end
      count++;
    end
    $fclose(fd);
    if (count < 1000) report($sformatf("only %0d pairs read from %s", count, path));
    $display("pairs checked: %0d", count);
  endtask

  // encodings where objdump and the decoder are known to differ
  function automatic logic known_difference(logic [31:0] raw, string mnemonic);
    logic [6:0] opcode;
    opcode = raw[6:0];
    // fence and fence.i ignore rd, rs1 and the fence.i immediate, which binutils does not
    if (opcode == 7'h0f && raw[14:13] == 2'b00) return 1'b1;
    // fp rounding modes 5 and 6 are reserved
    if ((opcode == 7'h53 || opcode[6:4] == 3'b100) && (raw[14:12] == 3'd5 || raw[14:12] == 3'd6))
      return 1'b1;
    // binutils takes only some rounding modes on the exact conversions
    if (opcode == 7'h53 && (raw[31:27] == 5'b01000 || raw[31:27] == 5'b11010)) return 1'b1;
    // uret, hret and dret are not rv64gc instructions
    return (mnemonic == "dret") || (mnemonic == "uret") || (mnemonic == "hret");
  endfunction

  // reserved compressed encodings
  function automatic logic compressed_reserved(logic [15:0] p);
    logic [4:0] rd;
    rd = p[11:7];
    unique case ({
      p[15:13], p[1:0]
    })
      5'b000_00: return (p[12:5] == 8'd0);
      5'b100_00: return 1'b1;
      5'b001_01: return (rd == 5'd0);
      5'b011_01: return ({p[12], p[6:2]} == 6'd0);
      5'b100_01: return (p[11:10] == 2'b11) && p[12] && p[6];
      5'b010_10, 5'b011_10: return (rd == 5'd0);
      5'b100_10: return !p[12] && (p[6:2] == 5'd0) && (rd == 5'd0);
      default: return 1'b0;
    endcase
  endfunction

  task automatic check_legal(string path);
    int fd;
    int count;
    int differences;
    logic [31:0] raw;
    int legal;
    string mnemonic;
    logic decoded;
    count = 0;
    differences = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      report($sformatf("cannot open %s", path));
      return;
    end
    while ($fscanf(
        fd, "%h %d %s\n", raw, legal, mnemonic
    ) == 3) begin
      raw_a = raw;
      #1;
      decoded = (op_a.cls != CLS_ILLEGAL);
      if (raw[1:0] != 2'b11) begin
        if (decoded == compressed_reserved(raw[15:0]))
          report($sformatf("legality of compressed %04x: decoder %0d", raw[15:0], decoded));
        if (decoded != 1'(legal)) differences++;
      end else if (decoded != 1'(legal)) begin
        if (known_difference(raw, mnemonic)) differences++;
        else
          report($sformatf(
                 "legality of %08x: decoder %0d, objdump %0d (%s)", raw, decoded, legal, mnemonic));
      end
      if (!decoded && op_a.imm != ((raw[1:0] == 2'b11) ? raw : {16'd0, raw[15:0]}))
        report($sformatf("illegal %08x carries imm %08x", raw, op_a.imm));
      count++;
    end
    $fclose(fd);
    if (count < 50000) report($sformatf("only %0d encodings read from %s", count, path));
    $display("legality checked: %0d, known differences: %0d", count, differences);
  endtask

  // group-level test
  logic                           grp_valid;
  knp_align_grp_t                 grp;
  logic                           grp_ready;
  knp_flush_t                     flush;
  logic                           out_valid;
  logic           [DEC_WIDTH-1:0] out_lane_valid;
  knp_uop_t       [DEC_WIDTH-1:0] out_uop;
  logic                           out_last;
  logic                           out_ready;

  knp_dec u_dec (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_grp_valid (grp_valid),
      .i_grp       (grp),
      .o_grp_ready (grp_ready),
      .i_flush     (flush),
      .i_squash    (flush),
      .o_valid     (out_valid),
      .o_lane_valid(out_lane_valid),
      .o_uop       (out_uop),
      .o_last      (out_last),
      .i_ready     (out_ready)
  );

  typedef enum int {
    K_LUI,
    K_AUIPC,
    K_ADDI,
    K_JALR,
    K_SLLI,
    K_SRLI,
    K_ADD,
    K_C_LUI,
    K_C_ADDI,
    K_C_SLLI,
    K_C_SRLI,
    K_C_JALR,
    K_ILLEGAL,
    K_FAULT
  } kind_e;

  typedef struct {
    kind_e       kind;
    logic [31:0] raw;
    logic        len32;
    logic [4:0]  rd;
    logic [4:0]  rs1;
    logic [4:0]  rs2;
    logic [31:0] imm;
    knp_fault_e  fault;
    logic        upper;
  } inst_t;

  typedef struct {
    knp_ftq_ptr_t ptr;
    int unsigned  count;
    logic         last;
    knp_uop_t     uop[DEC_WIDTH];
  } expect_t;

  knp_align_grp_t pending          [$];
  expect_t        pending_expect   [$];
  expect_t        expect_queue     [$];
  expect_t        presented_expect;
  knp_ftq_ptr_t   next_ptr;
  int unsigned    groups_out = 0;
  int unsigned    fused_out = 0;

  function automatic logic [4:0] pick_reg();
    logic [4:0] regs[4] = '{5'd1, 5'd5, 5'd10, 5'd9};
    return regs[$urandom_range(3)];
  endfunction

  function automatic inst_t make_inst(kind_e kind);
    inst_t inst;
    logic [5:0] imm6;
    inst.kind = kind;
    inst.rd = pick_reg();
    inst.rs1 = ($urandom_range(1) == 0) ? inst.rd : pick_reg();
    inst.rs2 = pick_reg();
    inst.len32 = 1'b1;
    inst.fault = FAULT_NONE;
    inst.upper = 1'b0;
    inst.imm = '0;
    imm6 = 6'($urandom_range(1, 63));
    unique case (kind)
      K_LUI, K_AUIPC: begin
        inst.imm = {20'($urandom), 12'd0};
        inst.raw = {inst.imm[31:12], inst.rd, (kind == K_LUI) ? 7'b0110111 : 7'b0010111};
      end
      K_ADDI, K_JALR: begin
        inst.rs1 = ($urandom_range(3) != 0) ? inst.rd : inst.rs1;
        inst.imm = 32'(signed'(12'($urandom)));
        inst.raw = {
          inst.imm[11:0], inst.rs1, 3'b000, inst.rd, (kind == K_ADDI) ? 7'b0010011 : 7'b1100111
        };
      end
      K_SLLI, K_SRLI: begin
        inst.rs1 = ($urandom_range(3) != 0 && kind == K_SRLI) ? inst.rd : inst.rs1;
        inst.imm = 32'(imm6);
        inst.raw = {6'd0, imm6, inst.rs1, (kind == K_SLLI) ? 3'b001 : 3'b101, inst.rd, 7'b0010011};
      end
      K_ADD: inst.raw = {7'd0, inst.rs2, inst.rs1, 3'b000, inst.rd, 7'b0110011};
      K_C_LUI: begin
        inst.len32 = 1'b0;
        inst.imm   = {{14{imm6[5]}}, imm6, 12'd0};
        inst.raw   = {16'd0, 3'b011, imm6[5], inst.rd, imm6[4:0], 2'b01};
      end
      K_C_ADDI: begin
        inst.len32 = 1'b0;
        inst.rs1   = inst.rd;
        inst.imm   = 32'(signed'(imm6));
        inst.raw   = {16'd0, 3'b000, imm6[5], inst.rd, imm6[4:0], 2'b01};
      end
      K_C_SLLI: begin
        inst.len32 = 1'b0;
        inst.rs1   = inst.rd;
        inst.imm   = 32'(imm6);
        inst.raw   = {16'd0, 3'b000, imm6[5], inst.rd, imm6[4:0], 2'b10};
      end
      K_C_SRLI: begin
        inst.len32 = 1'b0;
        inst.rd = {2'b01, 3'($urandom)};
        inst.rs1 = inst.rd;
        inst.imm = 32'(imm6);
        inst.raw = {16'd0, 3'b100, imm6[5], 2'b00, inst.rd[2:0], imm6[4:0], 2'b01};
      end
      K_C_JALR: begin
        inst.len32 = 1'b0;
        inst.rs1 = inst.rd;
        inst.rd = 5'd1;
        inst.raw = {16'd0, 4'b1001, inst.rs1, 5'd0, 2'b10};
      end
      K_ILLEGAL: begin
        inst.len32 = ($urandom_range(1) == 0);
        inst.raw   = inst.len32 ? 32'hffff_ffff : 32'h0000_0000;
        inst.imm   = inst.raw;
      end
      default: begin
        inst.len32 = ($urandom_range(1) == 0);
        inst.raw   = $urandom;
        inst.fault = ($urandom_range(1) == 0) ? FAULT_PAGE : FAULT_ACCESS;
        inst.upper = inst.len32 && ($urandom_range(1) == 0);
      end
    endcase
    return inst;
  endfunction

  // expected op of one instruction
  function automatic knp_op_t expect_single(inst_t inst);
    knp_op_t op;
    op = '0;
    op.npar = inst.len32 ? 2'd1 : 2'd0;
    op.rd_rf = RF_INT;
    op.rd = inst.rd;
    op.imm = inst.imm;
    unique case (inst.kind)
      K_LUI, K_C_LUI: op.use_imm = 1'b1;
      K_AUIPC: begin
        op.use_imm = 1'b1;
        op.use_pc  = 1'b1;
      end
      K_ADDI, K_C_ADDI, K_SLLI, K_C_SLLI, K_SRLI, K_C_SRLI: begin
        op.use_imm = 1'b1;
        op.rs1_rf = RF_INT;
        op.rs1 = inst.rs1;
        if (inst.kind inside {K_SLLI, K_C_SLLI}) op.op = 5'd1;
        if (inst.kind inside {K_SRLI, K_C_SRLI}) op.op = 5'd5;
      end
      K_JALR, K_C_JALR: begin
        op.cls = CLS_JUMP;
        op.rs1_rf = RF_INT;
        op.rs1 = inst.rs1;
      end
      K_ADD: begin
        op.rs1_rf = RF_INT;
        op.rs1 = inst.rs1;
        op.rs2_rf = RF_INT;
        op.rs2 = inst.rs2;
      end
      K_ILLEGAL: begin
        op = '0;
        op.cls = CLS_ILLEGAL;
        op.imm = inst.imm;
        op.npar = inst.len32 ? 2'd1 : 2'd0;
      end
      default: begin
        op = '0;
        op.cls = CLS_FAULT;
        op.op = (inst.fault == FAULT_PAGE) ? 5'd12 : 5'd1;
        op.imm[0] = inst.upper;
      end
    endcase
    return op;
  endfunction

  function automatic knp_op_t expect_fused(inst_t first, inst_t second, knp_fuse_e kind);
    knp_op_t op;
    op = '0;
    op.rd_rf = RF_INT;
    op.rd = first.rd;
    op.fuse = kind;
    op.npar = 2'(32'(first.len32) + 32'(second.len32) + 1);
    unique case (kind)
      FUSE_LUI_ADDI: begin
        op.use_imm = 1'b1;
        op.imm = {first.imm[31:12], second.imm[11:0]};
      end
      FUSE_AUIPC_JALR: begin
        op.cls = CLS_JUMP;
        op.use_pc = 1'b1;
        op.imm = {first.imm[31:12], second.imm[11:0]};
      end
      default: begin
        op.op = 5'd5;
        op.use_imm = 1'b1;
        op.rs1_rf = RF_INT;
        op.rs1 = first.rs1;
        op.imm = {20'd0, first.imm[5:0], second.imm[5:0]};
      end
    endcase
    return op;
  endfunction

  // one block split into groups the way the aligner does
  task automatic make_block();
    inst_t insts[$];
    logic fuse_next[$];
    int unsigned ofs;
    int unsigned first_ofs[$];
    knp_vaddr_t start;
    logic bad;
    logic taken;
    knp_vaddr_t target;
    int unsigned lane;
    int unsigned index;
    kind_e kinds[] = '{
        K_LUI,
        K_AUIPC,
        K_ADDI,
        K_JALR,
        K_SLLI,
        K_SRLI,
        K_ADD,
        K_C_LUI,
        K_C_ADDI,
        K_C_SLLI,
        K_C_SRLI,
        K_C_JALR,
        K_ILLEGAL
    };
    knp_align_grp_t g;
    expect_t e;

    start = {$urandom, 15'($urandom), 1'b0};
    bad = ($urandom_range(9) == 0);
    taken = ($urandom_range(1) == 0);
    target = {$urandom, 15'($urandom), 1'b0};
    ofs = 0;
    while (ofs < WINDOW_PARCELS) begin
      inst_t inst;
      inst = make_inst(kinds[$urandom_range(kinds.size()-1)]);
      if ($urandom_range(40) == 0) inst = make_inst(K_FAULT);
      insts.push_back(inst);
      first_ofs.push_back(ofs);
      ofs += inst.len32 ? 2 : 1;
      if (inst.kind == K_FAULT || $urandom_range(12) == 0) break;
    end

    // greedy pairs inside one window
    for (int i = 0; i < insts.size(); i++) fuse_next.push_back(1'b0);
    for (int i = 0; i + 1 < insts.size(); i++) begin
      knp_vaddr_t pc_a;
      knp_vaddr_t pc_b;
      pc_a = start + VA_W'(2 * first_ofs[i]);
      pc_b = start + VA_W'(2 * first_ofs[i+1]);
      if (insts[i].kind != K_FAULT && insts[i+1].kind != K_FAULT && fuse_pair(
              fuse_key(insts[i].raw), fuse_key(insts[i+1].raw)
          ) != FUSE_NONE && pc_a[VA_W-1:5] == pc_b[VA_W-1:5]) begin
        fuse_next[i] = 1'b1;
        i++;
      end
    end

    // groups of up to six lanes, pairs kept whole
    index = 0;
    while (index < insts.size()) begin
      g = '0;
      e.ptr = next_ptr;
      e.count = 0;
      g.ptr = next_ptr;
      g.start = start;
      g.bad = bad;
      g.pred_target = target;
      lane = 0;
      while (index < insts.size() && lane < DEC_WIDTH) begin
        int unsigned tail;
        knp_uop_t u;
        if (fuse_next[index] && lane + 1 >= DEC_WIDTH) break;
        tail = fuse_next[index] ? index + 1 : index;
        for (int k = index; k <= tail; k++) begin
          g.lane_valid[lane] = 1'b1;
          g.lane[lane].raw = insts[k].raw;
          g.lane[lane].len32 = insts[k].len32;
          g.lane[lane].first_ofs = OFS_W'(first_ofs[k]);
          g.lane[lane].fault = insts[k].fault;
          g.lane[lane].fault_upper = insts[k].upper;
          g.lane[lane].pred_taken = taken && (k == insts.size() - 1);
          g.lane[lane].fuse_next = fuse_next[k];
          lane++;
        end
        u = '0;
        if (tail != index) begin
          u.op = expect_fused(
              insts[index],
              insts[tail],
              fuse_pair(
                  fuse_key(insts[index].raw), fuse_key(insts[tail].raw))
          );
        end else begin
          u.op = expect_single(insts[index]);
        end
        u.pc = start + VA_W'(2 * first_ofs[index]);
        u.pc_bad = bad;
        u.ptr = next_ptr;
        u.ofs = OFS_W'(first_ofs[index] + 32'(u.op.npar));
        u.pred_taken = taken && (tail == insts.size() - 1);
        u.pred_target = u.pred_taken ? target : '0;
        e.uop[e.count] = u;
        e.count++;
        index = tail + 1;
      end
      g.last = (index >= insts.size());
      e.last = g.last;
      pending.push_back(g);
      pending_expect.push_back(e);
    end
    next_ptr++;
  endtask

  // expected side: output check, then flush, then the accepted group
  always @(posedge clk) begin
    if (rst_n) begin
      if (out_valid && out_ready) begin
        if (expect_queue.size() == 0) begin
          report($sformatf("cycle %0d: unexpected output group", cycle));
        end else begin
          automatic expect_t e = expect_queue.pop_front();
          groups_out++;
          if (out_last !== e.last)
            report($sformatf("cycle %0d: last %0d, expected %0d", cycle, out_last, e.last));
          for (int j = 0; j < DEC_WIDTH; j++) begin
            if (out_lane_valid[j] !== (j < e.count))
              report($sformatf(
                     "cycle %0d: lane %0d valid %0d, expected %0d micro-ops",
                     cycle,
                     j,
                     out_lane_valid[j],
                     e.count
                     ));
            else if (j < e.count && out_uop[j] !== e.uop[j])
              report($sformatf(
                     "cycle %0d lane %0d:\n  seen     %p\n  expected %p",
                     cycle,
                     j,
                     out_uop[j],
                     e.uop[j]
                     ));
            if (j < e.count && e.uop[j].op.fuse != FUSE_NONE) fused_out++;
          end
        end
      end
      if (flush.valid) begin
        automatic expect_t kept[$];
        foreach (expect_queue[i])
        if (!flush_hits(flush, expect_queue[i].ptr)) kept.push_back(expect_queue[i]);
        expect_queue = kept;
      end
      if (grp_valid && grp_ready && !flush_hits(flush, grp.ptr))
        expect_queue.push_back(presented_expect);
    end
  end

  // stimulus, driven away from the sampling edge
  task automatic drive_groups();
    int unsigned sent;
    logic accepted;
    sent = 0;
    next_ptr = '0;
    grp_valid = 1'b0;
    grp = '0;
    flush = '0;
    out_ready = 1'b0;
    while (sent < GROUPS || grp_valid) begin
      @(posedge clk);
      accepted = grp_valid && grp_ready;
      #1;
      if (flush.valid) begin
        knp_align_grp_t kept_grp[$];
        expect_t kept_expect[$];
        if (grp_valid && !accepted && flush_hits(flush, grp.ptr)) grp_valid = 1'b0;
        foreach (pending[i]) begin
          if (!flush_hits(flush, pending[i].ptr)) begin
            kept_grp.push_back(pending[i]);
            kept_expect.push_back(pending_expect[i]);
          end
        end
        pending = kept_grp;
        pending_expect = kept_expect;
        next_ptr = flush.inclusive ? flush.ptr : flush.ptr + 1'b1;
      end
      if (accepted) grp_valid = 1'b0;
      if (!grp_valid && sent < GROUPS && $urandom_range(3) != 0) begin
        if (pending.size() == 0) make_block();
        grp = pending.pop_front();
        presented_expect = pending_expect.pop_front();
        grp_valid = 1'b1;
        sent++;
      end
      out_ready = ($urandom_range(3) != 0);
      flush = '0;
      if ($urandom_range(60) == 0) begin
        flush.valid = 1'b1;
        flush.all = ($urandom_range(3) == 0);
        flush.inclusive = !flush.all && ($urandom_range(1) == 0);
        flush.ptr = next_ptr - FTQ_PTR_W'($urandom_range(3));
      end
    end
    flush = '0;
    out_ready = 1'b1;
    repeat (10) @(posedge clk);
  endtask

  initial begin
    string dir;
    rst_n = 1'b0;
    grp_valid = 1'b0;
    grp = '0;
    flush = '0;
    out_ready = 1'b0;
    if (!$value$plusargs("cases=%s", dir)) dir = "build/dec_smoke";
    check_pairs({dir, "/pairs.hex"});
    check_legal({dir, "/legal.hex"});

    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    drive_groups();
    if (expect_queue.size() != 0)
      report($sformatf("%0d groups never came out", expect_queue.size()));
    if (groups_out < GROUPS / 4) report($sformatf("only %0d groups came out", groups_out));
    if (fused_out == 0) report("no fused micro-op was seen");
    $display("groups out: %0d, fused micro-ops: %0d", groups_out, fused_out);
    if (errors != 0) begin
      $display("FAIL dec_smoke: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS dec_smoke");
    $finish;
  end

endmodule
