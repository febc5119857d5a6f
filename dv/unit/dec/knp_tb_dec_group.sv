module knp_tb_dec_group;

  import knp_pkg::*;
  import knp_uop_pkg::*;
  import knp_ref_pkg::*;

  localparam int unsigned BLOCKS = 40_000;
  localparam int unsigned STALL_LIMIT = 2_000;
  localparam int unsigned CYCLE_LIMIT = 2_000_000;
  localparam int unsigned PRINT_LIMIT = 20;
  localparam int unsigned RESETS = 4;
  localparam int unsigned PAIR_LANES = ALIGN_LANES - 1;

  // expected micro-ops of one block instance
  class exp_block;
    int unsigned id;
    knp_ftq_ptr_t ptr;
    knp_uop_t uops[$];
    int unsigned group_of[$];
  endclass

  logic                           clk;
  logic                           rst_n;
  logic                           grp_valid;
  knp_align_grp_t                 grp;
  logic                           grp_ready;
  knp_flush_t                     flush;
  logic                           out_valid;
  logic           [DEC_WIDTH-1:0] out_lane_valid;
  knp_uop_t       [DEC_WIDTH-1:0] out_uop;
  logic                           out_last;
  logic                           out_ready;

  knp_dec u_dut (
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

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // stimulus and scoreboard state
  longint unsigned rng_state;
  int unsigned seed;
  knp_align_grp_t pending[$];
  int unsigned pending_seq[$];
  int unsigned group_seq;
  int unsigned accept_cycle[int unsigned];
  int unsigned last_out_seq;
  int unsigned ready_since;
  int unsigned latency_hist[5];
  int unsigned latency_errors;
  exp_block expected[$];
  knp_ftq_ptr_t next_ptr;
  int unsigned next_id;
  int unsigned blocks_made;
  logic fault_stall;
  logic holding;
  int unsigned cycle;
  int unsigned idle_cycles;
  int unsigned errors;
  int unsigned ready_mode;
  int unsigned valid_mode;

  // result counters
  int unsigned uops_checked;
  int unsigned mismatch_op;
  int unsigned mismatch_front;
  int unsigned order_errors;
  int unsigned last_errors;
  int unsigned lane_errors;
  int unsigned hold_errors;
  int unsigned reset_errors;
  int unsigned dropped_seen;
  int unsigned fused_at[4][PAIR_LANES];
  int unsigned window_splits;
  int unsigned flushes[3];
  int unsigned flush_on_input;
  int unsigned faults_made[2][2];
  int unsigned resets_done;
  int unsigned pred_taken_made;
  int unsigned short_groups;
  int unsigned mismatch_kind[string];
  int unsigned open_cycles;
  int unsigned open_stalls;
  int unsigned first_after_reset;
  int unsigned mismatch_class[16];

  function automatic logic [31:0] rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[47:16];
  endfunction

  function automatic int unsigned urand(int unsigned n);
    return rand32() % n;
  endfunction

  // a destination that makes pairs likely
  function automatic logic [4:0] pick_rd();
    int unsigned choice;
    choice = urand(8);
    unique case (choice)
      0: return 5'd0;
      1: return 5'd1;
      2: return 5'd2;
      3: return 5'd5;
      default: return 5'(8 + urand(8));
    endcase
  endfunction

  // compressed encoders
  function automatic logic [15:0] c_lui(logic [4:0] rd, logic [5:0] imm);
    return {3'b011, imm[5], rd, imm[4:0], 2'b01};
  endfunction

  function automatic logic [15:0] c_addi(logic [4:0] rd, logic [5:0] imm);
    return {3'b000, imm[5], rd, imm[4:0], 2'b01};
  endfunction

  function automatic logic [15:0] c_li(logic [4:0] rd, logic [5:0] imm);
    return {3'b010, imm[5], rd, imm[4:0], 2'b01};
  endfunction

  function automatic logic [15:0] c_slli(logic [4:0] rd, logic [5:0] shamt);
    return {3'b000, shamt[5], rd, shamt[4:0], 2'b10};
  endfunction

  function automatic logic [15:0] c_srli(logic [2:0] rdc, logic [5:0] shamt);
    return {3'b100, shamt[5], 2'b00, rdc, shamt[4:0], 2'b01};
  endfunction

  function automatic logic [15:0] c_jalr(logic [4:0] rs1);
    return {4'b1001, rs1, 5'd0, 2'b10};
  endfunction

  function automatic logic [15:0] c_addi16sp(logic [5:0] imm);
    return {3'b011, imm[5], 5'd2, imm[4:0], 2'b01};
  endfunction

  function automatic knp_inst_t random_lane();
    logic [95:0] bits;
    bits = {rand32(), rand32(), rand32()};
    return bits[$bits(knp_inst_t)-1:0];
  endfunction

  function automatic knp_align_grp_t random_grp();
    logic [$bits(knp_align_grp_t)+31:0] bits;
    for (int m = 0; m < $bits(knp_align_grp_t) / 32 + 1; m++) bits[m*32+:32] = rand32();
    return bits[$bits(knp_align_grp_t)-1:0];
  endfunction

  function automatic logic [15:0] random_parcel();
    logic [15:0] parcel;
    parcel = 16'(rand32());
    if (parcel[1:0] == 2'b11) parcel[1] = 1'b0;
    return parcel;
  endfunction

  // a few instructions, often a fusable pair or a near miss
  task automatic gen_snippet(ref logic [31:0] stream[$]);
    logic [4:0] rd;
    logic [4:0] other;
    logic [2:0] rdc;
    logic [31:0] word;
    logic [31:0] word2;
    int unsigned choice;
    rd = pick_rd();
    other = (urand(4) == 0) ? pick_rd() : rd;
    rdc = 3'(urand(8));
    word = rand32();
    word2 = rand32();
    choice = urand(16);
    unique case (choice)
      0: begin
        stream.push_back({word[31:12], rd, OPC_LUI});
        stream.push_back(enc_i(OPC_OP_IMM, other, 3'b000, rd, 12'(rand32())));
      end
      1: begin
        stream.push_back({16'(rand32()), c_lui(rd, 6'(urand(63) + 1))});
        stream.push_back({16'(rand32()), c_addi(other, 6'(rand32()))});
      end
      2: begin
        stream.push_back({word[31:12], 5'd2, OPC_LUI});
        stream.push_back({16'(rand32()), c_addi16sp(6'(urand(63) + 1))});
      end
      3: begin
        stream.push_back({word[31:12], rd, OPC_LUI});
        stream.push_back({16'(rand32()), c_addi(other, 6'(rand32()))});
      end
      4: begin
        stream.push_back({16'(rand32()), c_lui(rd, 6'(urand(63) + 1))});
        stream.push_back(enc_i(OPC_OP_IMM, other, 3'b000, rd, 12'(rand32())));
      end
      5: begin
        stream.push_back({word[31:12], rd, OPC_AUIPC});
        stream.push_back(enc_i(OPC_JALR, other, 3'b000, rd, 12'(rand32())));
      end
      6: begin
        stream.push_back({word[31:12], 5'd1, OPC_AUIPC});
        stream.push_back({16'(rand32()), c_jalr((urand(4) == 0) ? rd : 5'd1)});
      end
      7: begin
        stream.push_back(enc_i(OPC_OP_IMM, rd, 3'b001, 5'(rand32()), {6'd0, 6'(rand32())}));
        stream.push_back(enc_i(OPC_OP_IMM, other, 3'b101, rd, {6'd0, 6'(rand32())}));
      end
      8: begin
        stream.push_back({16'(rand32()), c_slli({2'b01, rdc}, 6'(rand32()))});
        stream.push_back({16'(rand32()), c_srli((urand(4) == 0) ? 3'(rand32()) : rdc, 6'(rand32()))
                         });
      end
      9: begin
        stream.push_back(enc_i(OPC_OP_IMM, {2'b01, rdc}, 3'b001, 5'(rand32()), {6'd0, 6'(rand32())}
                         ));
        stream.push_back({16'(rand32()), c_srli(rdc, 6'(rand32()))});
      end
      10: begin
        // chains: the second pair start must wait for greedy pairing
        stream.push_back({word[31:12], rd, OPC_LUI});
        stream.push_back({word2[31:12], rd, OPC_LUI});
        stream.push_back(enc_i(OPC_OP_IMM, rd, 3'b000, rd, 12'(rand32())));
        stream.push_back(enc_i(OPC_OP_IMM, rd, 3'b000, rd, 12'(rand32())));
      end
      11: begin
        stream.push_back(enc_i(OPC_OP_IMM, rd, 3'b001, rd, {6'd0, 6'(rand32())}));
        stream.push_back(enc_i(OPC_OP_IMM, rd, 3'b101, rd, {6'd0, 6'(rand32())}));
        stream.push_back(enc_i(OPC_OP_IMM, rd, 3'b101, rd, {6'd0, 6'(rand32())}));
      end
      12: begin
        // near misses: srai, c.li, addiw, lui with rs1 elsewhere
        stream.push_back({word[31:12], rd, OPC_LUI});
        choice = urand(4);
        unique case (choice)
          0: stream.push_back({16'(rand32()), c_li(rd, 6'(rand32()))});
          1: stream.push_back(enc_i(OPC_OP_IMM_32, rd, 3'b000, rd, 12'(rand32())));
          2: stream.push_back(enc_i(OPC_OP_IMM, rd, 3'b000, 5'(rand32()), 12'(rand32())));
          default: stream.push_back(enc_i(OPC_OP_IMM, rd, 3'b101, rd, {6'b010000, 6'(rand32())}));
        endcase
      end
      13, 14:  stream.push_back({16'(rand32()), random_parcel()});
      default: stream.push_back(rand32() | 32'd3);
    endcase
  endtask

  // one block, its expected micro-ops and its aligner groups
  task automatic gen_block();
    knp_ref_block blk;
    exp_block e;
    logic [31:0] stream[$];
    logic first[$];
    knp_vaddr_t start;
    int unsigned page_left;
    int unsigned span;
    int unsigned ofs;
    logic cut;
    int unsigned k;
    int unsigned n;
    knp_align_grp_t g;
    knp_inst_t lane;
    int unsigned target;
    int unsigned count;
    int unsigned choice;

    // start, page cut and end
    start  = {rand32(), rand32()} & 48'hffff_ffff_fffe;
    choice = urand(4);
    unique case (choice)
      0: start[4:0] = 5'(24 + 2 * urand(4));
      1: start[11:0] = 12'hfe0 + 12'(2 * urand(16));
      default: ;
    endcase
    page_left = (PAGE_BYTES - start[11:0]) / 2;
    span = (page_left < WINDOW_PARCELS) ? page_left : WINDOW_PARCELS;
    cut = (urand(3) == 0);
    if (cut) span = 1 + urand(span);

    blk = new(next_ptr, start, urand(50) == 0, cut || urand(4) == 0, {rand32(), rand32()});

    // instructions whose first parcel lies in the block
    ofs = 0;
    while (ofs < span) begin
      if (stream.size() == 0) gen_snippet(stream);
      blk.add(stream[0], knp_ofs_t'(ofs));
      ofs += (stream[0][1:0] == 2'b11) ? 2 : 1;
      void'(stream.pop_front());
    end

    // fetch fault at some instruction
    if (urand(25) == 0) begin
      logic upper;
      knp_fault_e kind;
      k = urand(blk.inst.size());
      upper = (blk.inst[k].raw[1:0] == 2'b11) && urand(2) == 1;
      kind = (urand(2) == 0) ? FAULT_PAGE : FAULT_ACCESS;
      ofs = blk.inst[k].first_ofs;
      while (blk.inst.size() > k) void'(blk.inst.pop_back());
      blk.add_fault(kind, knp_ofs_t'(ofs), upper);
      faults_made[kind==FAULT_PAGE][upper]++;
      fault_stall = 1'b1;
    end

    // expected stream
    e = new();
    e.id = next_id++;
    e.ptr = next_ptr;
    blk.expand(e.uops);
    expected.push_back(e);

    // window splits of otherwise fusable pairs
    for (int m = 0; m + 1 < blk.inst.size(); m++) begin
      if (blk.inst[m].fault == FAULT_NONE && blk.inst[m+1].fault == FAULT_NONE && !blk.same_window(
              m, m + 1
          ) && ref_fuse(
              blk.inst[m].raw, blk.inst[m+1].raw
          ) != FUSE_NONE)
        window_splits++;
    end

    // aligner groups, never splitting a pair
    blk.pairs(first);
    n = blk.inst.size();
    k = 0;
    while (k < n) begin
      target = (urand(4) == 0) ? 1 + urand(ALIGN_LANES) : ALIGN_LANES;
      if (target < ALIGN_LANES) short_groups++;
      g = '0;
      g.ptr = next_ptr;
      g.start = start;
      g.bad = blk.bad;
      g.pred_target = blk.pred_target;
      for (int m = 0; m < ALIGN_LANES; m++) g.lane[m] = random_lane();
      count = 0;
      while (count < target && k < n) begin
        if (first[k] && count + 1 >= target) begin
          if (count + 2 <= ALIGN_LANES && target < ALIGN_LANES) target++;
          else break;
        end
        lane = '0;
        lane.raw = blk.inst[k].raw;
        lane.len32 = blk.inst[k].raw[1:0] == 2'b11;
        lane.first_ofs = blk.inst[k].first_ofs;
        lane.fault = blk.inst[k].fault;
        lane.fault_upper = blk.inst[k].fault_upper;
        if (lane.fault != FAULT_NONE) begin
          lane.raw   = rand32();
          lane.len32 = lane.fault_upper || urand(2) == 1;
        end
        lane.pred_taken = blk.taken && k == n - 1 && lane.fault == FAULT_NONE;
        lane.fuse_next  = first[k];
        if (lane.pred_taken) pred_taken_made++;
        if (first[k]) fused_at[int'(ref_fuse(blk.inst[k].raw, blk.inst[k+1].raw))][count]++;
        g.lane[count] = lane;
        g.lane_valid[count] = 1'b1;
        count++;
        k++;
      end
      g.last = (k == n);
      pending.push_back(g);
      pending_seq.push_back(group_seq);
      for (int m = 0; m < count; m++) if (!g.lane[m].fuse_next) e.group_of.push_back(group_seq);
      group_seq++;
    end

    next_ptr++;
    blocks_made++;
  endtask

  function automatic string uop_fields(knp_uop_t u);
    return $sformatf(
        "pc=%012h bad=%0d ptr=%0d ofs=%0d uc=%0d pt=%0d tgt=%012h | cls=%0d op=%0d w=%0d pc?=%0d imm?=%0d rd=%0d:%0d rs1=%0d:%0d rs2=%0d:%0d rs3=%0d:%0d rm=%0d fmt=%0d imm=%08h fuse=%0d npar=%0d",
        u.pc,
        u.pc_bad,
        u.ptr,
        u.ofs,
        u.src_uc,
        u.pred_taken,
        u.pred_target,
        u.op.cls,
        u.op.op,
        u.op.word,
        u.op.use_pc,
        u.op.use_imm,
        u.op.rd_rf,
        u.op.rd,
        u.op.rs1_rf,
        u.op.rs1,
        u.op.rs2_rf,
        u.op.rs2,
        u.op.rs3_rf,
        u.op.rs3,
        u.op.rm,
        u.op.fmt,
        u.op.imm,
        u.op.fuse,
        u.op.npar
    );
  endfunction

  function automatic string uop_diff(knp_uop_t seen, knp_uop_t want);
    string s;
    s = "";
    if (seen.op.cls !== want.op.cls) s = {s, " cls"};
    if (seen.op.op !== want.op.op) s = {s, " op"};
    if (seen.op.word !== want.op.word) s = {s, " word"};
    if (seen.op.use_pc !== want.op.use_pc) s = {s, " use_pc"};
    if (seen.op.use_imm !== want.op.use_imm) s = {s, " use_imm"};
    if (seen.op.rd_rf !== want.op.rd_rf || seen.op.rd !== want.op.rd) s = {s, " rd"};
    if (seen.op.rs1_rf !== want.op.rs1_rf || seen.op.rs1 !== want.op.rs1) s = {s, " rs1"};
    if (seen.op.rs2_rf !== want.op.rs2_rf || seen.op.rs2 !== want.op.rs2) s = {s, " rs2"};
    if (seen.op.rs3_rf !== want.op.rs3_rf || seen.op.rs3 !== want.op.rs3) s = {s, " rs3"};
    if (seen.op.rm !== want.op.rm || seen.op.fmt !== want.op.fmt) s = {s, " rm/fmt"};
    if (seen.op.imm !== want.op.imm) s = {s, " imm"};
    if (seen.op.fuse !== want.op.fuse) s = {s, " fuse"};
    if (seen.op.npar !== want.op.npar) s = {s, " npar"};
    if (seen.pc !== want.pc || seen.pc_bad !== want.pc_bad) s = {s, " pc"};
    if (seen.ofs !== want.ofs) s = {s, " ofs"};
    if (seen.src_uc !== want.src_uc) s = {s, " src_uc"};
    if (seen.pred_taken !== want.pred_taken) s = {s, " pred_taken"};
    if (seen.pred_target !== want.pred_target) s = {s, " pred_target"};
    return s;
  endfunction

  function automatic void report(string what);
    errors++;
    if (errors <= PRINT_LIMIT) $display("cycle %0d: %s", cycle, what);
  endfunction

  // decode latency of a group, from its acceptance to its first micro-op out
  task automatic check_latency(int unsigned seq);
    int unsigned latency;
    if (seq == last_out_seq) return;
    last_out_seq = seq;
    if (!accept_cycle.exists(seq)) begin
      order_errors++;
      report($sformatf("micro-op of group %0d, which was never accepted", seq));
      return;
    end
    latency = cycle - accept_cycle[seq];
    latency_hist[latency>4?4 : latency]++;
    if (accept_cycle[seq] >= ready_since + 3 && latency > 2) begin
      latency_errors++;
      report($sformatf("group %0d out after %0d cycles with i_ready high throughout", seq, latency
             ));
    end
    accept_cycle.delete(seq);
  endtask

  // one output beat against the expected stream
  task automatic check_output();
    int unsigned lanes;
    logic done;
    knp_uop_t want;
    knp_uop_t got;

    lanes = 0;
    while (lanes < DEC_WIDTH && out_lane_valid[lanes]) lanes++;
    if (lanes == 0 || out_lane_valid != DEC_WIDTH'((1 << lanes) - 1)) begin
      lane_errors++;
      report($sformatf("lane_valid %b not contiguous from lane 0", out_lane_valid));
      return;
    end

    done = 1'b0;
    for (int m = 0; m < lanes; m++) begin
      got = out_uop[m];
      if (flush.valid && flush_hits(flush, got.ptr)) begin
        dropped_seen++;
        continue;
      end
      if (done) begin
        order_errors++;
        report($sformatf("lane %0d follows the last micro-op of its block: %s", m, uop_fields(got)
               ));
        continue;
      end
      if (expected.size() == 0) begin
        order_errors++;
        report($sformatf("unexpected micro-op in lane %0d: %s", m, uop_fields(got)));
        continue;
      end
      if (got.ptr !== expected[0].ptr) begin
        order_errors++;
        report($sformatf(
               "lane %0d from block %0d, expected block %0d: %s",
               m,
               got.ptr,
               expected[0].ptr,
               uop_fields(
                   got
               )
               ));
        continue;
      end
      want = expected[0].uops.pop_front();
      uops_checked++;
      check_latency(expected[0].group_of.pop_front());
      if (got !== want) begin
        string kind;
        if (got.op !== want.op) mismatch_op++;
        else mismatch_front++;
        mismatch_class[want.op.cls]++;
        kind = {
          want.op.cls.name(), want.op.fuse != FUSE_NONE ? "/fused" : "", ":", uop_diff(got, want)
        };
        if (!mismatch_kind.exists(kind)) mismatch_kind[kind] = 0;
        mismatch_kind[kind]++;
        errors++;
        if (mismatch_kind[kind] <= 3) begin
          $display("cycle %0d: lane %0d mismatch [%s] (block id %0d)\n  expected %s\n  seen     %s",
                   cycle, m, kind, expected[0].id, uop_fields(want), uop_fields(got));
        end
      end
      if (expected[0].uops.size() == 0) begin
        done = 1'b1;
        void'(expected.pop_front());
        if (!out_last || m != lanes - 1) begin
          last_errors++;
          report($sformatf("block ends in lane %0d of %0d but o_last=%0d", m, lanes, out_last));
        end
      end
    end
    if (!done && out_last && !(flush.valid && flush_hits(flush, out_uop[lanes-1].ptr))) begin
      last_errors++;
      report("o_last set before the end of the block");
    end
  endtask

  // remove every flushed block from the stimulus and the expectations
  task automatic apply_flush();
    int unsigned m;
    m = 0;
    while (m < pending.size()) begin
      if (flush_hits(flush, pending[m].ptr)) begin
        pending.delete(m);
        pending_seq.delete(m);
      end else begin
        m++;
      end
    end
    m = 0;
    while (m < expected.size()) begin
      if (flush_hits(flush, expected[m].ptr)) expected.delete(m);
      else m++;
    end
    if (flush.all) begin
      next_ptr = flush.ptr + 1'b1;
      fault_stall = 1'b0;
    end else if (flush.inclusive) begin
      next_ptr = flush.ptr;
    end else begin
      next_ptr = flush.ptr + 1'b1;
    end
  endtask

  task automatic pick_flush();
    int unsigned choice;
    flush = knp_flush_t'($bits(knp_flush_t)'(rand32()));
    flush.valid = 1'b0;
    if (urand(fault_stall ? 20 : 70) != 0) return;
    flush = '0;
    flush.valid = 1'b1;
    flush.ptr = next_ptr - 1'b1 - knp_ftq_ptr_t'(urand(5));
    choice = urand(fault_stall ? 2 : 3);
    unique case (choice)
      0: flush.all = 1'b1;
      1: flush.inclusive = 1'b0;
      default: flush.inclusive = 1'b1;
    endcase
    if (fault_stall) flush.all = 1'b1;
    flushes[flush.all?0 : (flush.inclusive?2 : 1)]++;
  endtask

  // one cycle in reset, with random traffic offered
  task automatic reset_cycle(int unsigned index);
    rst_n = 1'b0;
    pending.delete();
    pending_seq.delete();
    expected.delete();
    next_ptr = '0;
    fault_stall = 1'b0;
    holding = 1'b0;
    grp_valid = urand(2) == 1;
    grp = random_grp();
    out_ready = urand(2) == 1;
    flush = '0;
    #4;
    // a held output may stay valid in the first reset cycle, because every neighbour is
    // reset by the same i_rst_n and never accepts then
    if (grp_ready || (out_valid && index != 0)) begin
      reset_errors++;
      report($sformatf(
             "handshake offered in reset cycle %0d: o_valid=%0d o_grp_ready=%0d",
             index,
             out_valid,
             grp_ready
             ));
    end
  endtask

  // output handshake holds while stalled, unless a flush intervenes
  property hold_p;
    @(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready && !flush.valid |=> flush.valid || (out_valid && $stable(
        out_lane_valid
    ) && $stable(
        out_uop
    ) && $stable(
        out_last
    ));
  endproperty
  assert property (hold_p)
  else begin
    hold_errors++;
    report("output changed while stalled without a flush");
  end

  initial begin
    int unsigned reset_at[RESETS];
    int unsigned drain;
    int unsigned coverage_holes;
    int unsigned reset_left;
    int unsigned reset_index;
    logic after_reset;
    logic [2:0] ready_history;

    rng_state = 64'h2545_f491_4f6c_dd1d;
    seed = 0;
    if ($value$plusargs("knp_seed=%d", seed)) rng_state ^= 64'(seed) * 64'h9e37_79b9_7f4a_7c15;
    $display("generator seed %0d", seed);
    errors = 0;
    cycle = 0;
    next_id = 0;
    blocks_made = 0;
    idle_cycles = 0;
    ready_mode = 0;
    valid_mode = 0;
    for (int m = 0; m < RESETS; m++) reset_at[m] = (m + 1) * (BLOCKS / (RESETS + 1));

    grp_valid = 1'b0;
    grp = '0;
    flush = '0;
    out_ready = 1'b0;
    rst_n = 1'b0;
    resets_done = 0;
    reset_left = 5;
    reset_index = 0;
    after_reset = 1'b0;
    ready_history = '0;
    group_seq = 1;
    last_out_seq = 0;
    ready_since = 0;
    latency_errors = 0;

    forever begin
      @(negedge clk);
      cycle++;

      // reset at start and in mid-traffic
      foreach (reset_at[m]) begin
        if (reset_at[m] != 0 && blocks_made >= reset_at[m]) begin
          reset_at[m] = 0;
          reset_left  = 1 + urand(4);
          reset_index = 0;
          resets_done++;
        end
      end
      if (reset_left != 0) begin
        reset_cycle(reset_index);
        reset_left--;
        reset_index++;
        after_reset = 1'b1;
        continue;
      end
      rst_n = 1'b1;

      if (cycle % 500 == 0) begin
        ready_mode = urand(4);
        valid_mode = urand(3);
      end

      // new blocks
      while (pending.size() < 3 && blocks_made < BLOCKS && !fault_stall) gen_block();

      // inputs for this cycle
      pick_flush();
      if (!holding) begin
        unique case (valid_mode)
          0: grp_valid = pending.size() != 0;
          1: grp_valid = pending.size() != 0 && urand(2) == 0;
          default: grp_valid = pending.size() != 0 && urand(5) == 0;
        endcase
      end
      if (after_reset && pending.size() != 0) grp_valid = 1'b1;
      if (grp_valid) grp = pending[0];
      else grp = random_grp();
      unique case (ready_mode)
        0: out_ready = 1'b1;
        1: out_ready = urand(10) < 7;
        2: out_ready = urand(10) < 3;
        default: out_ready = urand(20) == 0;
      endcase
      if (blocks_made >= BLOCKS) out_ready = 1'b1;

      // sample just ahead of the edge
      #4;
      if (flush.valid && grp_valid && flush_hits(flush, grp.ptr)) flush_on_input++;
      if (out_valid && out_ready) begin
        check_output();
        idle_cycles = 0;
      end else if (expected.size() != 0) begin
        idle_cycles++;
      end
      if (after_reset && grp_valid && grp_ready) first_after_reset++;
      after_reset = 1'b0;

      // input stalls while the output is free and has been for three cycles
      if (grp_valid && out_ready && ready_history == 3'b111 && !flush.valid) begin
        open_cycles++;
        if (!grp_ready) begin
          open_stalls++;
          report("group refused with i_ready high in this and the three cycles before");
        end
      end
      ready_history = {ready_history[1:0], out_ready};
      if (!out_ready) ready_since = cycle + 1;

      if (grp_valid && grp_ready) begin
        void'(pending.pop_front());
        accept_cycle[pending_seq.pop_front()] = cycle;
        holding = 1'b0;
      end else begin
        holding = grp_valid;
      end
      if (flush.valid) begin
        apply_flush();
        if (holding && (pending.size() == 0 || pending[0] != grp)) holding = 1'b0;
      end

      // watchdog
      if (idle_cycles > STALL_LIMIT || cycle > CYCLE_LIMIT) begin
        $display("FAIL dec_group: watchdog at cycle %0d, %0d blocks expected, %0d groups pending",
                 cycle, expected.size(), pending.size());
        $fatal(1);
      end
      if (blocks_made >= BLOCKS && pending.size() == 0 && expected.size() == 0) break;
    end

    // nothing more may come out
    grp_valid = 1'b0;
    flush = '0;
    out_ready = 1'b1;
    for (drain = 0; drain < 20; drain++) begin
      @(negedge clk);
      #4;
      cycle++;
      if (out_valid) begin
        order_errors++;
        report("output after the last expected micro-op");
      end
    end

    $display("blocks %0d, micro-ops checked %0d, cycles %0d, resets %0d", blocks_made,
             uops_checked, cycle, resets_done);
    $display(
        "mismatches: op %0d, front-end fields %0d, order %0d, last %0d, lanes %0d, hold %0d, reset %0d",
        mismatch_op, mismatch_front, order_errors, last_errors, lane_errors, hold_errors,
        reset_errors);
    $display(
        "flushes: all %0d, younger %0d, inclusive %0d, hitting the offered group %0d, flushed micro-ops seen %0d",
        flushes[0], flushes[1], flushes[2], flush_on_input, dropped_seen);
    $display("faults: access %0d, access upper %0d, page %0d, page upper %0d", faults_made[0][0],
             faults_made[0][1], faults_made[1][0], faults_made[1][1]);
    $display("pred_taken lanes %0d, short groups %0d, window splits %0d", pred_taken_made,
             short_groups, window_splits);
    $display("groups accepted in the first cycle after reset %0d of %0d", first_after_reset,
             resets_done + 1);
    $display("groups refused with the output free: %0d of %0d offered", open_stalls, open_cycles);
    $display(
        "decode latency in cycles 0/1/2/3/4+: %0d %0d %0d %0d %0d, over 2 with i_ready high %0d",
        latency_hist[0], latency_hist[1], latency_hist[2], latency_hist[3], latency_hist[4],
        latency_errors);
    for (int k = 0; k < 14; k++) begin
      if (mismatch_class[k] != 0)
        $display("mismatches in class %s: %0d", knp_cls_e'(k), mismatch_class[k]);
    end
    foreach (mismatch_kind[kind]) $display("mismatch kind %s: %0d", kind, mismatch_kind[kind]);
    coverage_holes = 0;
    for (int kind = 1; kind < 4; kind++) begin
      $display("fused %-16s at lanes 0..4: %0d %0d %0d %0d %0d", knp_fuse_e'(kind),
               fused_at[kind][0], fused_at[kind][1], fused_at[kind][2], fused_at[kind][3],
               fused_at[kind][4]);
      for (int m = 0; m < PAIR_LANES; m++) if (fused_at[kind][m] == 0) coverage_holes++;
    end
    if (window_splits == 0 || flush_on_input == 0 || resets_done < RESETS) coverage_holes++;
    if (first_after_reset == 0 || pred_taken_made == 0 || short_groups == 0) coverage_holes++;
    foreach (faults_made[a, b]) if (faults_made[a][b] == 0) coverage_holes++;
    foreach (flushes[m]) if (flushes[m] == 0) coverage_holes++;

    if (coverage_holes != 0) begin
      $display("FAIL dec_group: %0d stimulus coverage holes", coverage_holes);
      $fatal(1);
    end
    if (errors != 0) begin
      $display("FAIL dec_group: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS dec_group: %0d micro-ops in %0d blocks", uops_checked, blocks_made);
    $finish;
  end

endmodule
