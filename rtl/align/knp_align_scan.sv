module knp_align_scan
  import knp_pkg::*;
  import knp_uop_pkg::*;
  import knp_align_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_valid,
    // the source ways are for the micro-op cache
    /* verilator lint_off UNUSEDSIGNAL */
    input  knp_fetch_blk_t                   i_blk,
    /* verilator lint_on UNUSEDSIGNAL */
    // the predicted cfi type is not checked at predecode
    /* verilator lint_off UNUSEDSIGNAL */
    input  knp_pred_t                        i_pred,
    /* verilator lint_on UNUSEDSIGNAL */
    output knp_align_blk_t                   o_blk,
    output logic           [  ALIGN_LANES:0] o_more,
    output logic           [ALIGN_LANES-1:0] o_lane_taken,
    output logic                             o_fault,
    output logic                             o_redirect,
    output knp_pred_t                        o_redirect_pred
);

  localparam int unsigned LAST_PARCEL = FETCH_PARCELS - 1;
  localparam int unsigned PAGE_OFS_W = $clog2(PAGE_BYTES);
  localparam int unsigned WINDOW_OFS_W = $clog2(WINDOW_BYTES);
  localparam int unsigned SLOT_W = $clog2(WINDOW_PARCELS);
  localparam int unsigned SEG_PARCELS = 4;
  localparam int unsigned SEG_COUNT = (FETCH_PARCELS + SEG_PARCELS - 1) / SEG_PARCELS;
  localparam int unsigned SEG_COUNT_W = $clog2(SEG_PARCELS + 1);

  logic [FETCH_PARCELS-1:0] len32;
  logic [FETCH_PARCELS-1:0] cfi;
  logic [FETCH_PARCELS-1:0] jal;
  logic [FETCH_PARCELS-1:0][31:0] raw;
  knp_fkey_t [FETCH_PARCELS-1:0] key;
  logic [FETCH_PARCELS-1:0] window;
  logic [FETCH_PARCELS-1:0] bound;
  logic [SEG_COUNT-1:0][1:0][SEG_PARCELS-1:0] seg_bound;
  logic [SEG_COUNT-1:0][1:0][SEG_PARCELS-1:0][SEG_COUNT_W-1:0] seg_before;
  logic [SEG_COUNT-1:0][1:0][SEG_COUNT_W-1:0] seg_count;
  logic [SEG_COUNT-1:0][1:0] seg_exit;
  logic [FETCH_PARCELS-1:0][INST_IDX_W-1:0] idx;
  logic [FETCH_PARCELS-1:0] in_range;
  logic [FETCH_PARCELS-1:0][OFS_W-1:0] last_ofs;

  logic page_tail;
  logic [SLOT_W-1:0] nominal_last;
  logic straddle;
  knp_ofs_t fall_end;

  logic [FETCH_PARCELS-1:0] touch_fault;
  logic [FETCH_PARCELS-1:0] touch_upper;
  knp_fault_e [FETCH_PARCELS-1:0] touch_code;
  logic [FETCH_PARCELS-1:0] early_at;
  logic [FETCH_PARCELS-1:0] early_before;
  logic [FETCH_PARCELS-1:0] early_first;
  logic early_any;
  logic early_fault;
  logic early_jal;
  logic [FETCH_PARCELS-1:0] fault_cand;
  logic [FETCH_PARCELS-1:0] fault_first;
  logic [INST_IDX_W-1:0] count_early;
  logic [INST_IDX_W-1:0] count_fall;
  logic [INST_IDX_W-1:0] count_fault;
  logic [INST_IDX_W-1:0] count_rest;
  knp_align_end_t end_early;

  logic [FETCH_PARCELS-1:0] end_lo;
  logic [FETCH_PARCELS-1:0] end_hi;
  logic [FETCH_PARCELS-1:0] end_pick;
  logic [FETCH_PARCELS-1:0] end_fix;
  knp_align_end_t [FETCH_PARCELS-1:0] end_at;
  logic [FETCH_PARCELS-1:0] end_fix_at;
  logic [FETCH_PARCELS-1:0] end_hot;
  logic end_none;
  logic end_beyond;
  logic [FETCH_PARCELS-1:0] win;
  logic [FETCH_PARCELS-1:0] stop;
  knp_align_end_t end_sel;
  logic redirect;

  logic [FETCH_PARCELS-1:0] fault_at;
  logic [FETCH_PARCELS-1:0] next_touch;
  logic [FETCH_PARCELS-1:0] can_fuse;
  logic [FETCH_PARCELS-1:0] pair_first;
  logic [FETCH_PARCELS-1:0] fuse;

  logic [FETCH_PARCELS-1:0] jal_first;
  logic [31:2] jal_raw;
  knp_ofs_t jal_ofs;
  logic jal_len32;
  knp_ofs_t jal_last;
  logic [VA_W-1:0] jal_imm;
  knp_vaddr_t jal_target;
  knp_vaddr_t fall_pc;
  knp_ofs_t new_end;
  knp_fault_e fault_code;

  // per-parcel predecode, raw bits and fusion keys
  for (genvar p = 0; p < FETCH_PARCELS; p++) begin : g_parcel
    knp_parcel_t upper;
    logic [WINDOW_OFS_W-1:0] slot;

    if (p < LAST_PARCEL) begin : g_upper
      assign upper = i_blk.parcel[p+1];
    end else begin : g_edge
      assign upper = '0;
    end

    assign len32[p] = i_blk.pd[p].len32;
    assign cfi[p] = i_blk.pd[p].cfi != PD_NONE;
    assign jal[p] = i_blk.pd[p].cfi == PD_JAL;
    assign raw[p] = {len32[p] ? upper : knp_parcel_t'(0), i_blk.parcel[p]};
    assign key[p] = fuse_key(raw[p]);
    assign slot = WINDOW_OFS_W'(i_blk.start[WINDOW_OFS_W-1:1]) + WINDOW_OFS_W'(p);
    assign window[p] = slot[WINDOW_OFS_W-1];
    assign last_ofs[p] = OFS_W'(p) + OFS_W'(len32[p]);
  end

  // boundaries per segment of parcels for both entry states, then a short chain across segments
  always_comb begin
    logic at;
    logic at_back1;
    logic at_back2;
    logic len_back1;
    logic len_back2;
    logic [SEG_COUNT_W-1:0] number;
    for (int seg = 0; seg < SEG_COUNT; seg++) begin
      for (int entry = 0; entry < 2; entry++) begin
        // the parcel before the segment acts as a 16-bit start, or as a 32-bit one that spills
        at_back1 = 1'b1;
        len_back1 = (entry == 1);
        at_back2 = 1'b0;
        len_back2 = 1'b0;
        number = '0;
        seg_bound[seg][entry] = '0;
        seg_before[seg][entry] = '0;
        for (int i = 0; i < SEG_PARCELS; i++) begin
          if (seg * SEG_PARCELS + i < FETCH_PARCELS) begin
            at = (at_back1 && !len_back1) || (at_back2 && len_back2);
            seg_bound[seg][entry][i] = at;
            seg_before[seg][entry][i] = number;
            number = number + SEG_COUNT_W'(at);
            at_back2 = at_back1;
            len_back2 = len_back1;
            at_back1 = at;
            len_back1 = len32[seg*SEG_PARCELS+i];
          end
        end
        seg_count[seg][entry] = number;
        seg_exit[seg][entry]  = at_back1 && len_back1;
      end
    end
  end

  always_comb begin
    logic entry;
    logic [INST_IDX_W-1:0] base;
    entry = 1'b0;
    base  = '0;
    bound = '0;
    idx   = '0;
    for (int seg = 0; seg < SEG_COUNT; seg++) begin
      for (int i = 0; i < SEG_PARCELS; i++) begin
        if (seg * SEG_PARCELS + i < FETCH_PARCELS) begin
          bound[seg*SEG_PARCELS+i] = seg_bound[seg][entry][i];
          idx[seg*SEG_PARCELS+i]   = base + INST_IDX_W'(seg_before[seg][entry][i]);
        end
      end
      base  = base + INST_IDX_W'(seg_count[seg][entry]);
      entry = seg_exit[seg][entry];
    end
  end

  // fall-through end with page cut and straddler
  assign page_tail = &i_blk.start[PAGE_OFS_W-1:WINDOW_OFS_W];
  assign nominal_last = page_tail ? ~i_blk.start[WINDOW_OFS_W-1:1] : '1;
  assign in_range = FETCH_PARCELS'((FETCH_PARCELS + 1)'(2) << nominal_last) - 1'b1;
  assign straddle = bound[OFS_W'(nominal_last)] && len32[OFS_W'(nominal_last)];
  assign fall_end = OFS_W'(nominal_last) + OFS_W'(straddle);

  // fault and jump events, which do not need the prediction
  for (genvar p = 0; p < FETCH_PARCELS; p++) begin : g_event
    logic lower_fault;
    logic upper_fault;

    assign lower_fault = i_blk.fault[p] != FAULT_NONE;
    if (p < LAST_PARCEL) begin : g_upper
      assign upper_fault   = len32[p] && (i_blk.fault[p+1] != FAULT_NONE);
      assign touch_code[p] = lower_fault ? i_blk.fault[p] : i_blk.fault[p+1];
    end else begin : g_edge
      assign upper_fault   = 1'b0;
      assign touch_code[p] = i_blk.fault[p];
    end
    assign touch_fault[p] = lower_fault || upper_fault;
    assign touch_upper[p] = !lower_fault;
    assign early_at[p] = bound[p] && in_range[p] && (touch_fault[p] || jal[p]);
  end

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int p = 0; p < FETCH_PARCELS; p++) begin
      early_before[p] = seen;
      seen = seen || early_at[p];
    end
  end

  assign early_first = early_at & ~early_before;
  assign early_any   = |early_at;
  assign early_fault = |(early_first & touch_fault);
  assign early_jal   = !early_fault && |(early_first & jal);

  // first faulting instruction, which also ends a block whose predicted end was rejected
  assign fault_cand  = bound & in_range & touch_fault;
  assign fault_first = fault_cand & ~(fault_cand - 1'b1);

  always_comb begin
    fault_code = FAULT_NONE;
    for (int p = 0; p < FETCH_PARCELS; p++) begin
      if (fault_first[p]) fault_code = touch_code[p];
    end
    if (i_blk.bad) fault_code = (i_blk.fault[0] != FAULT_NONE) ? i_blk.fault[0] : FAULT_ACCESS;
  end

  // A block cut at a jump or a taken end never delivers the fault after it, so the fault lane
  // is marked without the prediction.
  always_comb begin
    if (i_blk.bad) fault_at = FETCH_PARCELS'(1);
    else fault_at = fault_first;
  end

  // counts of a block that is not cut by a taken end
  always_comb begin
    logic [INST_IDX_W-1:0] count_jal;
    count_jal   = '0;
    count_fault = '0;
    for (int p = 0; p < FETCH_PARCELS; p++) begin
      count_jal   = count_jal | (early_first[p] ? idx[p] + 1'b1 : '0);
      count_fault = count_fault | (fault_first[p] ? idx[p] + 1'b1 : '0);
    end
    count_fall = idx[OFS_W'(nominal_last)] + INST_IDX_W'(bound[OFS_W'(nominal_last)]);
    count_rest = (|fault_first) ? count_fault : count_fall;
    if (i_blk.bad) count_early = INST_IDX_W'(1);
    else if (early_jal) count_early = count_jal;
    else count_early = count_rest;
  end

  always_comb begin
    end_early = block_end(count_early, early_jal, i_blk.bad);
    end_early.jump = early_jal;
    end_early.fault = i_blk.bad || (!early_jal && (|fault_first));
  end

  // Every predicted end offset gets the block end it would cause, before the prediction
  // arrives. The prediction then picks one of them, which keeps the event scan off its path.
  for (genvar q = 0; q < FETCH_PARCELS; q++) begin : g_end
    logic                            head_fault;
    logic                            head_jal;
    logic                            head_ok;
    logic                            head_cut;
    logic           [INST_IDX_W-1:0] head_count;
    knp_align_end_t                  head_end;

    assign end_lo[q] = bound[q] && in_range[q] && !early_before[q];
    if (q > 0) begin : g_upper
      assign end_hi[q]  = bound[q-1] && len32[q-1] && in_range[q-1] && !early_before[q-1];
      assign head_fault = end_hi[q] ? touch_fault[q-1] : touch_fault[q];
      assign head_jal   = end_hi[q] ? jal[q-1] : jal[q];
      assign head_ok    = end_hi[q] ? cfi[q-1] : (!len32[q] && cfi[q]);
      assign head_count = (end_hi[q] ? idx[q-1] : idx[q]) + 1'b1;
    end else begin : g_first
      assign end_hi[q]  = 1'b0;
      assign head_fault = touch_fault[q];
      assign head_jal   = jal[q];
      assign head_ok    = !len32[q] && cfi[q];
      assign head_count = idx[q] + 1'b1;
    end

    // the instruction that holds parcel q is in range and comes before any other event
    assign end_pick[q] = end_lo[q] || end_hi[q];
    assign head_cut = !head_fault && (head_ok || head_jal);
    assign end_fix[q] = !head_fault && !head_ok;

    always_comb begin
      logic [INST_IDX_W-1:0] count;
      if (i_blk.bad) count = INST_IDX_W'(1);
      else if (head_cut) count = head_count;
      else count = count_rest;
      head_end = block_end(count, head_cut, i_blk.bad);
      head_end.jump = end_fix[q] && head_jal;
      head_end.fault = i_blk.bad || (!head_cut && (|fault_first));
    end

    assign end_at[q] = end_pick[q] ? head_end : end_early;
    assign end_fix_at[q] = end_pick[q] ? end_fix[q] : !early_fault;
  end

  // late choice by the prediction
  for (genvar q = 0; q < FETCH_PARCELS; q++) begin : g_hot
    assign end_hot[q] = i_pred.taken && (i_pred.end_ofs == OFS_W'(q));
  end

  assign end_beyond = i_pred.end_ofs > OFS_W'(LAST_PARCEL);
  assign end_none   = !i_pred.taken || end_beyond;

  always_comb begin
    end_sel = end_none ? end_early : '0;
    for (int q = 0; q < FETCH_PARCELS; q++) begin
      end_sel = end_sel | (end_hot[q] ? end_at[q] : '0);
    end
  end

  assign redirect = !i_blk.bad && ((|(end_hot & end_fix_at)) ||
      (i_pred.taken && end_beyond && !early_fault) ||
      (!i_pred.taken && (early_jal || (!early_any && (i_pred.end_ofs != fall_end)))));

  // the instruction that ends a taken block
  for (genvar p = 0; p < FETCH_PARCELS; p++) begin : g_win
    if (p < LAST_PARCEL) begin : g_upper
      assign win[p] = (end_hot[p] && end_lo[p]) || (end_hot[p+1] && end_hi[p+1]);
    end else begin : g_edge
      assign win[p] = end_hot[p] && end_lo[p];
    end
  end

  assign stop = (|win) ? win : early_first;

  // fusion candidates inside one window
  for (genvar p = 0; p < FETCH_PARCELS; p++) begin : g_fuse
    logic pair_short;
    logic pair_long;

    if (p + 1 < FETCH_PARCELS) begin : g_short
      assign pair_short = (fuse_pair(key[p], key[p+1]) != FUSE_NONE) && (window[p] == window[p+1]);
    end else begin : g_short_edge
      assign pair_short = 1'b0;
    end
    if (p + 2 < FETCH_PARCELS) begin : g_long
      assign pair_long = (fuse_pair(key[p], key[p+2]) != FUSE_NONE) && (window[p] == window[p+2]);
      assign next_touch[p] = len32[p] ? touch_fault[p+2] : touch_fault[p+1];
    end else if (p + 1 < FETCH_PARCELS) begin : g_long_edge
      assign pair_long = 1'b0;
      assign next_touch[p] = !len32[p] && touch_fault[p+1];
    end else begin : g_last
      assign pair_long = 1'b0;
      assign next_touch[p] = 1'b0;
    end
    assign can_fuse[p] = bound[p] && (len32[p] ? pair_long : pair_short);
  end

  // greedy pairing from the first instruction
  always_comb begin
    logic first;
    logic first_back1;
    logic first_back2;
    logic len_back1;
    logic len_back2;
    first_back1 = 1'b0;
    first_back2 = 1'b0;
    len_back1   = 1'b0;
    len_back2   = 1'b0;
    for (int p = 0; p < FETCH_PARCELS; p++) begin
      first = can_fuse[p] && !(first_back1 && !len_back1) && !(first_back2 && len_back2);
      pair_first[p] = first;
      first_back2 = first_back1;
      first_back1 = first;
      len_back2 = len_back1;
      len_back1 = len32[p];
    end
  end

  // a delivered instruction that touches a fault is the fault lane, so pairs need no end check here
  assign fuse = pair_first & ~touch_fault & ~next_touch;

  // target of the first direct jump, ahead of the event decision
  assign jal_first = (bound & in_range & jal) & ~((bound & in_range & jal) - 1'b1);

  always_comb begin
    jal_raw   = '0;
    jal_ofs   = '0;
    jal_len32 = 1'b0;
    for (int p = 0; p < FETCH_PARCELS; p++) begin
      if (jal_first[p]) begin
        jal_raw   = raw[p][31:2];
        jal_ofs   = OFS_W'(p);
        jal_len32 = len32[p];
      end
    end
  end

  always_comb begin
    if (jal_len32) begin
      jal_imm = VA_W'($signed({jal_raw[31], jal_raw[19:12], jal_raw[20], jal_raw[30:21], 1'b0}));
    end else begin
      jal_imm = VA_W'($signed(
          {
            jal_raw[12],
            jal_raw[8],
            jal_raw[10:9],
            jal_raw[6],
            jal_raw[7],
            jal_raw[2],
            jal_raw[11],
            jal_raw[5:3],
            1'b0
          }
      ));
    end
  end

  assign jal_target = i_blk.start + VA_W'({jal_ofs, 1'b0}) + jal_imm;
  assign jal_last = jal_ofs + OFS_W'(jal_len32);
  assign fall_pc = i_blk.start + VA_W'({fall_end + 1'b1, 1'b0});

  // corrected prediction
  assign new_end = end_sel.jump ? jal_last : fall_end;
  assign o_redirect = i_valid && redirect;

  always_comb begin
    o_redirect_pred = '0;
    o_redirect_pred.end_ofs = new_end;
    o_redirect_pred.taken = end_sel.jump;
    o_redirect_pred.cfi = CFI_NONE;
    o_redirect_pred.target = fall_pc;
    if (end_sel.jump) begin
      o_redirect_pred.cfi = (jal_len32 && is_link(jal_raw[11:7])) ? CFI_CALL : CFI_JUMP;
      o_redirect_pred.target = jal_target;
    end
    // both end compares are made before the jump decision
    for (int j = 0; j < 2; j++) begin
      if (i_pred.br_valid[j] &&
          (end_sel.jump ? (i_pred.br_ofs[j] <= jal_last) : (i_pred.br_ofs[j] <= fall_end))) begin
        o_redirect_pred.br_valid[j] = 1'b1;
        o_redirect_pred.br_ofs[j]   = i_pred.br_ofs[j];
        o_redirect_pred.br_taken[j] = i_pred.br_taken[j];
      end
    end
  end

  // block as delivered
  always_comb begin
    o_blk.ptr = i_blk.ptr;
    o_blk.start = i_blk.start;
    o_blk.bad = i_blk.bad;
    o_blk.pred_target = o_redirect ? o_redirect_pred.target : i_pred.target;
    o_blk.parcel = i_blk.parcel;
    o_blk.len32 = len32;
    o_blk.bound = bound;
    o_blk.idx = idx;
    o_blk.fuse = i_blk.bad ? '0 : fuse;
    o_blk.taken = (!i_blk.bad && end_sel.cut) ? stop : '0;
    o_blk.fault_at = fault_at;
    o_blk.fault = fault_code;
    o_blk.fault_upper = !i_blk.bad && |(fault_at & touch_upper);
    o_blk.count = end_sel.count;
  end

  assign o_more = end_sel.more;
  assign o_lane_taken = end_sel.lane_taken;
  assign o_fault = end_sel.fault;

  // scan in program order, as a reference for the late choice
  logic           [FETCH_PARCELS-1:0] chk_end_inside;
  logic           [FETCH_PARCELS-1:0] chk_end_ok;
  logic           [FETCH_PARCELS-1:0] chk_event;
  logic           [FETCH_PARCELS-1:0] chk_stop;
  logic                               chk_cut;
  logic                               chk_fix;
  logic           [FETCH_PARCELS-1:0] chk_keep;
  knp_align_end_t                     chk_limits;

  for (genvar p = 0; p < FETCH_PARCELS; p++) begin : g_chk
    assign chk_end_inside[p] = i_pred.taken &&
        ((i_pred.end_ofs == OFS_W'(p)) || (len32[p] && (i_pred.end_ofs == OFS_W'(p + 1))));
    assign chk_end_ok[p] = i_pred.taken && (i_pred.end_ofs == last_ofs[p]) && cfi[p];
    assign chk_event[p] = bound[p] && in_range[p] &&
        (touch_fault[p] || chk_end_inside[p] || jal[p]);
  end

  assign chk_stop = chk_event & ~(chk_event - 1'b1);
  assign chk_cut = |(chk_stop & ~touch_fault & (chk_end_ok | jal));
  assign chk_fix  = !i_blk.bad && ((|(chk_stop & ~touch_fault & ~chk_end_ok)) ||
      (!(|chk_event) && (i_pred.taken || (i_pred.end_ofs != fall_end))));

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int p = 0; p < FETCH_PARCELS; p++) begin
      chk_keep[p] = bound[p] && in_range[p] && !seen;
      seen = seen || (chk_cut ? chk_stop[p] : fault_first[p]);
    end
    if (i_blk.bad) chk_keep = FETCH_PARCELS'(1);
  end

  always_comb begin
    chk_limits = block_end(INST_IDX_W'($countones(chk_keep)), chk_cut, i_blk.bad);
    chk_limits.jump = |(chk_stop & jal & ~touch_fault & ~chk_end_ok);
    chk_limits.fault = i_blk.bad || (!chk_cut && (|fault_first));
  end

  a_stop_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> $onehot0(stop));

  a_stop_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (stop == chk_stop));

  a_redirect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (o_redirect == chk_fix));

  a_end_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_redirect |-> (o_redirect_pred.end_ofs <= OFS_W'(LAST_PARCEL)));

  a_fault_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && |(stop & touch_fault)) |-> (stop == fault_first));

  a_block_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (end_sel == chk_limits));

endmodule
