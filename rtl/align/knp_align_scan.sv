module knp_align_scan
  import knp_pkg::*;
  import knp_uop_pkg::*;
  import knp_align_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_valid,
    // the source ways are for the micro-op cache
    /* verilator lint_off UNUSEDSIGNAL */
    input  knp_fetch_blk_t i_blk,
    /* verilator lint_on UNUSEDSIGNAL */
    // the predicted cfi type is not checked at predecode
    /* verilator lint_off UNUSEDSIGNAL */
    input  knp_pred_t      i_pred,
    /* verilator lint_on UNUSEDSIGNAL */
    output knp_align_blk_t o_blk,
    output logic           o_fault,
    output logic           o_redirect,
    output knp_pred_t      o_redirect_pred
);

  localparam int unsigned LAST_PARCEL = FETCH_PARCELS - 1;
  localparam int unsigned PAGE_OFS_W = $clog2(PAGE_BYTES);
  localparam int unsigned WINDOW_OFS_W = $clog2(WINDOW_BYTES);
  localparam int unsigned SLOT_W = $clog2(WINDOW_PARCELS);
  localparam int unsigned SEG_PARCELS = 4;
  localparam int unsigned SEG_COUNT = (FETCH_PARCELS + SEG_PARCELS - 1) / SEG_PARCELS;
  localparam int unsigned SEG_COUNT_W = $clog2(SEG_PARCELS + 1);

  logic       [FETCH_PARCELS-1:0]                                                   len32;
  logic       [FETCH_PARCELS-1:0]                                                   cfi;
  logic       [FETCH_PARCELS-1:0]                                                   jal;
  logic       [FETCH_PARCELS-1:0][          31:0]                                   raw;
  knp_fkey_t  [FETCH_PARCELS-1:0]                                                   key;
  logic       [FETCH_PARCELS-1:0]                                                   window;
  logic       [FETCH_PARCELS-1:0]                                                   bound;
  logic       [    SEG_COUNT-1:0][           1:0][SEG_PARCELS-1:0]                  seg_bound;
  logic       [    SEG_COUNT-1:0][           1:0][SEG_PARCELS-1:0][SEG_COUNT_W-1:0] seg_before;
  logic       [    SEG_COUNT-1:0][           1:0][SEG_COUNT_W-1:0]                  seg_count;
  logic       [    SEG_COUNT-1:0][           1:0]                                   seg_exit;
  logic       [FETCH_PARCELS-1:0][INST_IDX_W-1:0]                                   idx;
  logic       [FETCH_PARCELS-1:0]                                                   in_range;
  logic       [FETCH_PARCELS-1:0][     OFS_W-1:0]                                   last_ofs;

  logic                                                                             page_tail;
  logic       [       SLOT_W-1:0]                                                   nominal_last;
  logic                                                                             straddle;
  knp_ofs_t                                                                         fall_end;

  logic       [FETCH_PARCELS-1:0]                                                   touch_fault;
  logic       [FETCH_PARCELS-1:0]                                                   touch_upper;
  knp_fault_e [FETCH_PARCELS-1:0]                                                   touch_code;
  logic       [FETCH_PARCELS-1:0]                                                   end_inside;
  logic       [FETCH_PARCELS-1:0]                                                   end_ok;
  logic       [FETCH_PARCELS-1:0]                                                   event_at;
  logic       [FETCH_PARCELS-1:0]                                                   event_before;
  logic       [FETCH_PARCELS-1:0]                                                   stop;
  logic                                                                             any_event;

  logic                                                                             stop_fault;
  logic                                                                             stop_ok;
  logic                                                                             stop_jal;
  logic                                                                             stop_not_cfi;
  logic                                                                             tail_taken;
  logic                                                                             tail_length;
  logic                                                                             taken_cut;
  logic       [FETCH_PARCELS-1:0]                                                   fault_cand;
  logic       [FETCH_PARCELS-1:0]                                                   fault_first;

  logic       [FETCH_PARCELS-1:0]                                                   keep;
  logic       [FETCH_PARCELS-1:0]                                                   fault_at;
  logic       [FETCH_PARCELS-1:0]                                                   next_touch;
  logic       [FETCH_PARCELS-1:0]                                                   can_fuse;
  logic       [FETCH_PARCELS-1:0]                                                   pair_first;
  logic       [FETCH_PARCELS-1:0]                                                   fuse;
  logic       [   INST_IDX_W-1:0]                                                   count;
  logic       [   INST_IDX_W-1:0]                                                   count_cut;
  logic       [   INST_IDX_W-1:0]                                                   count_fall;
  logic       [   INST_IDX_W-1:0]                                                   count_fault;

  logic       [FETCH_PARCELS-1:0]                                                   jal_first;
  logic       [             31:2]                                                   jal_raw;
  knp_ofs_t                                                                         jal_ofs;
  logic                                                                             jal_len32;
  logic       [         VA_W-1:0]                                                   jal_imm;
  knp_vaddr_t                                                                       jal_target;
  knp_vaddr_t                                                                       fall_pc;
  knp_ofs_t                                                                         stop_last;
  knp_ofs_t                                                                         new_end;
  knp_fault_e                                                                       fault_code;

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

  // events that end the scan: fault, predicted end, direct jump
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

    assign end_inside[p] = i_pred.taken &&
        ((i_pred.end_ofs == OFS_W'(p)) || (len32[p] && (i_pred.end_ofs == OFS_W'(p + 1))));
    assign end_ok[p] = i_pred.taken && (i_pred.end_ofs == last_ofs[p]) && cfi[p];
    assign event_at[p] = bound[p] && in_range[p] && (touch_fault[p] || end_inside[p] || jal[p]);
  end

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int p = 0; p < FETCH_PARCELS; p++) begin
      event_before[p] = seen;
      seen = seen || event_at[p];
    end
  end

  assign stop = event_at & ~event_before;
  assign any_event = |event_at;

  // first event decides
  assign stop_fault = |(stop & touch_fault);
  assign stop_ok = !stop_fault && |(stop & end_ok);
  assign stop_jal = !stop_fault && !stop_ok && |(stop & jal);
  assign stop_not_cfi = any_event && !stop_fault && !stop_ok && !stop_jal;
  assign tail_taken = !any_event && i_pred.taken;
  assign tail_length = !any_event && !i_pred.taken && (i_pred.end_ofs != fall_end);

  // first faulting instruction, which also ends a block whose predicted end was rejected
  assign taken_cut = stop_ok || stop_jal;
  assign fault_cand = bound & in_range & touch_fault;
  assign fault_first = fault_cand & ~(fault_cand - 1'b1);

  always_comb begin
    if (i_blk.bad) fault_at = FETCH_PARCELS'(1);
    else fault_at = taken_cut ? '0 : fault_first;
  end

  always_comb begin
    fault_code = FAULT_NONE;
    for (int p = 0; p < FETCH_PARCELS; p++) begin
      if (fault_first[p]) fault_code = touch_code[p];
    end
    if (i_blk.bad) fault_code = (i_blk.fault[0] != FAULT_NONE) ? i_blk.fault[0] : FAULT_ACCESS;
  end

  // instruction count from the numbering, to keep a popcount off the late path
  always_comb begin
    count_cut   = '0;
    count_fault = '0;
    for (int p = 0; p < FETCH_PARCELS; p++) begin
      count_cut   = count_cut | (stop[p] ? idx[p] + 1'b1 : '0);
      count_fault = count_fault | (fault_first[p] ? idx[p] + 1'b1 : '0);
    end
    count_fall = idx[OFS_W'(nominal_last)] + INST_IDX_W'(bound[OFS_W'(nominal_last)]);
    if (i_blk.bad) count = INST_IDX_W'(1);
    else if (taken_cut) count = count_cut;
    else if (|fault_first) count = count_fault;
    else count = count_fall;
  end

  // delivered instructions, for the count check
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int p = 0; p < FETCH_PARCELS; p++) begin
      keep[p] = bound[p] && in_range[p] && !seen;
      seen = seen || (taken_cut ? stop[p] : fault_first[p]);
    end
    if (i_blk.bad) keep = FETCH_PARCELS'(1);
  end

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
    stop_last = '0;
    for (int p = 0; p < FETCH_PARCELS; p++) begin
      if (jal_first[p]) begin
        jal_raw   = raw[p][31:2];
        jal_ofs   = OFS_W'(p);
        jal_len32 = len32[p];
      end
      if (stop[p]) stop_last = last_ofs[p];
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
  assign fall_pc = i_blk.start + VA_W'({fall_end + 1'b1, 1'b0});

  // corrected prediction
  assign new_end = stop_jal ? stop_last : fall_end;
  assign o_redirect = i_valid && !i_blk.bad &&
      (stop_jal || stop_not_cfi || tail_taken || tail_length);

  always_comb begin
    o_redirect_pred = '0;
    o_redirect_pred.end_ofs = new_end;
    o_redirect_pred.taken = stop_jal;
    o_redirect_pred.cfi = CFI_NONE;
    o_redirect_pred.target = fall_pc;
    if (stop_jal) begin
      o_redirect_pred.cfi = (jal_len32 && is_link(jal_raw[11:7])) ? CFI_CALL : CFI_JUMP;
      o_redirect_pred.target = jal_target;
    end
    for (int j = 0; j < 2; j++) begin
      if (i_pred.br_valid[j] && (i_pred.br_ofs[j] <= new_end)) begin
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
    o_blk.taken = (!i_blk.bad && (stop_ok || stop_jal)) ? stop : '0;
    o_blk.fault_at = fault_at;
    o_blk.fault = fault_code;
    o_blk.fault_upper = !i_blk.bad && |(fault_at & touch_upper);
    o_blk.count = count;
  end

  assign o_fault = |fault_at;

  a_stop_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> $onehot0(stop));

  a_one_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> $onehot0(
      {stop_fault, stop_ok, stop_jal, stop_not_cfi, tail_taken, tail_length}
  ));

  a_end_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_redirect |-> (o_redirect_pred.end_ofs <= OFS_W'(LAST_PARCEL)));

  a_fault_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && stop_fault) |-> (stop == fault_first));

  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (count == $countones(keep)));

endmodule
