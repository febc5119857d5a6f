module knp_align
  import knp_pkg::*;
  import knp_uop_pkg::*;
  import knp_align_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // blocks from the i-cache
    input  logic           i_blk_valid,
    input  knp_fetch_blk_t i_blk,
    output logic           o_blk_ready,

    // ftq read port
    output knp_ftq_ptr_t o_pred_rd_ptr,
    input  knp_pred_t    i_pred_rd,

    input knp_flush_t i_flush,
    input knp_flush_t i_squash,

    // s3 override of a started block
    input  logic      i_trim_valid,
    input  knp_trim_t i_trim,
    output logic      o_trim_fail,

    // predecode override
    output logic             o_pd_redirect_valid,
    output knp_pd_redirect_t o_pd_redirect,

    // groups to the decoder
    output logic           o_grp_valid,
    output knp_align_grp_t o_grp,
    input  logic           i_grp_ready
);

  knp_align_blk_t                                          scan_blk;
  logic             [    ALIGN_LANES:0]                    scan_more;
  logic             [  ALIGN_LANES-1:0]                    scan_lane_taken;
  logic                                                    scan_fault;
  logic                                                    scan_redirect;
  knp_pred_t                                               scan_redirect_pred;

  logic                                                    held_valid_r;
  logic                                                    held_valid_nxt;
  knp_align_blk_t                                          held_r;
  knp_align_blk_t                                          held_nxt;
  logic             [   INST_IDX_W-1:0]                    base_r;
  logic             [   INST_IDX_W-1:0]                    base_nxt;

  logic                                                    drop_r;
  logic                                                    drop_nxt;
  knp_ftq_ptr_t                                            fault_ptr_r;
  knp_ftq_ptr_t                                            fault_ptr_nxt;

  logic                                                    grp_valid_r;
  logic                                                    grp_valid_nxt;
  knp_align_grp_t                                          grp_r;
  knp_align_grp_t                                          grp_nxt;

  logic                                                    pd_valid_r;
  knp_pd_redirect_t                                        pd_r;

  logic                                                    out_free;
  logic                                                    blk_take;
  logic                                                    blk_use;
  knp_align_blk_t                                          held_cut;
  knp_align_grp_t                                          grp_cut;
  logic                                                    held_hit;
  logic                                                    grp_hit;
  knp_align_blk_t                                          cur;
  logic             [   INST_IDX_W-1:0]                    cur_base;
  logic                                                    cur_valid;
  logic                                                    load;
  logic                                                    load_data;

  logic             [FETCH_PARCELS-1:0][             31:0] cur_raw;
  logic             [  ALIGN_LANES-1:0][FETCH_PARCELS-1:0] sel;
  knp_ofs_t         [  ALIGN_LANES-1:0]                    lane_ofs;
  logic             [  ALIGN_LANES-1:0]                    lane_found;
  logic                                                    split_pair;
  logic             [  ALIGN_LANES-1:0]                    lane_valid;
  logic             [   INST_IDX_W-1:0]                    held_remaining;
  logic             [  ALIGN_LANES-1:0]                    held_lane_taken;
  logic             [    ALIGN_LANES:0]                    held_more;
  logic             [    ALIGN_LANES:0]                    more;
  logic             [  ALIGN_LANES-1:0]                    lane_taken;
  logic             [  ALIGN_LANES-1:0]                    lane_fuse;
  logic             [   INST_IDX_W-1:0]                    base_step;
  logic                                                    grp_last;
  knp_inst_t        [  ALIGN_LANES-1:0]                    lane;

  logic                                                    grp_trim;
  logic                                                    held_trim;
  logic             [  ALIGN_LANES-1:0]                    grp_past;
  logic             [  ALIGN_LANES-1:0]                    grp_at_end;
  logic             [  ALIGN_LANES-1:0]                    grp_reach;
  logic                                                    grp_reaches;
  logic                                                    held_found;
  logic                                                    held_at_end;
  logic             [   INST_IDX_W-1:0]                    held_end_idx;
  logic             [FETCH_PARCELS-1:0]                    held_end_at;
  logic                                                    trim_ok;
  logic                                                    trim_fail_r;

  // the first parcel of a conditional branch, in either length
  function automatic logic is_branch(logic [15:14] hi, logic [6:0] lo);
    if (lo[1:0] == 2'b11) return lo == 7'b1100011;
    return (lo[1:0] == 2'b01) && (hi == 2'b11);
  endfunction

  // block analysis on arrival
  assign o_pred_rd_ptr = i_blk.ptr;

  knp_align_scan u_scan (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (blk_use),
      .i_blk          (i_blk),
      .i_pred         (i_pred_rd),
      .o_blk          (scan_blk),
      .o_more         (scan_more),
      .o_lane_taken   (scan_lane_taken),
      .o_fault        (scan_fault),
      .o_redirect     (scan_redirect),
      .o_redirect_pred(scan_redirect_pred)
  );

  // input handshake
  // Ready looks only at the held slot, so the decoder and queue ready chain
  // stops here. A block that meets a stalled output is parked in that slot.
  assign out_free = !grp_valid_r || i_grp_ready;
  assign o_blk_ready = i_rst_n && (drop_r || !held_valid_r);
  assign blk_take = i_blk_valid && o_blk_ready;
  assign blk_use = blk_take && !drop_r && !flush_hits_split(i_flush, i_squash, i_blk.ptr);
  // a held block goes when the trim ends it in the output group
  assign held_hit = held_valid_r && (flush_hits_split(
      i_flush, i_squash, held_r.ptr
  ) || (held_trim && grp_trim && trim_ok && grp_cut.last));
  assign grp_hit = grp_valid_r && flush_hits_split(i_flush, i_squash, grp_r.ptr);

  // Trim of a block analysed with its s2 prediction, in the output group and the held block. A
  // block arriving in the trim cycle reads the final prediction, and one whose own predecode
  // override is out replaces the prediction with it. The group that reaches the new end decides
  // whether a taken end is a conditional branch, and nothing changes when it is not.
  assign grp_trim = i_trim_valid && grp_valid_r && (grp_r.ptr == i_trim.ptr) &&
      !(pd_valid_r && pd_r.ptr == i_trim.ptr);
  assign held_trim = i_trim_valid && held_valid_r && (held_r.ptr == i_trim.ptr) &&
      !(pd_valid_r && pd_r.ptr == i_trim.ptr);

  always_comb begin
    for (int k = 0; k < ALIGN_LANES; k++) begin
      knp_ofs_t last;
      last = grp_r.lane[k].first_ofs + OFS_W'(grp_r.lane[k].len32);
      grp_past[k] = grp_r.lane_valid[k] && (last > i_trim.end_ofs);
      grp_reach[k] = grp_r.lane_valid[k] && (last >= i_trim.end_ofs);
      grp_at_end[k] = grp_r.lane_valid[k] && (last == i_trim.end_ofs) &&
          is_branch(grp_r.lane[k].raw[15:14], grp_r.lane[k].raw[6:0]);
    end
    grp_reaches = grp_trim && ((|grp_reach) || (grp_r.last && !held_trim));
  end

  // the instruction of the held block whose last parcel is the new end, not yet sent
  always_comb begin
    held_end_at = '0;
    for (int p = 0; p < FETCH_PARCELS; p++) begin
      held_end_at[p] = held_r.bound[p] && ((held_r.len32[p] ? OFS_W'(p + 1) : OFS_W'(p)) ==
                                           i_trim.end_ofs);
    end
    held_end_idx = '0;
    held_at_end  = 1'b0;
    for (int p = 0; p < FETCH_PARCELS; p++) begin
      if (held_end_at[p]) begin
        held_end_idx = held_r.idx[p];
        held_at_end  = is_branch(held_r.parcel[p][15:14], held_r.parcel[p][6:0]);
      end
    end
    held_found = (|held_end_at) && (held_end_idx >= base_r) && (held_end_idx < held_r.count);
  end

  assign trim_ok = !i_trim.taken || (grp_reaches ? (|grp_at_end) : (held_found && held_at_end));

  always_comb begin
    held_cut = held_r;
    if (held_trim && trim_ok) begin
      held_cut.taken = '0;
      if (i_trim.taken) held_cut.pred_target = i_trim.target;
      if (held_found) begin
        held_cut.count = held_end_idx + 1'b1;
        for (int p = 0; p < FETCH_PARCELS; p++) begin
          if (held_end_at[p]) held_cut.taken[p] = i_trim.taken;
        end
      end
    end
    grp_cut = grp_r;
    if (grp_trim && trim_ok) begin
      if (i_trim.taken) grp_cut.pred_target = i_trim.target;
      for (int k = 0; k < ALIGN_LANES; k++) begin
        grp_cut.lane[k].pred_taken = i_trim.taken && grp_at_end[k];
        if (grp_past[k]) begin
          grp_cut.lane_valid[k] = 1'b0;
          grp_cut.lane[k] = '0;
        end
      end
      if (|grp_past || |grp_at_end) grp_cut.last = 1'b1;
    end
  end

  // refused once, in the trim cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) trim_fail_r <= 1'b0;
    else
      trim_fail_r <= (grp_trim || held_trim) && !trim_ok && !flush_hits_split(
          i_flush, i_squash, i_trim.ptr
      );
  end

  assign o_trim_fail = trim_fail_r;

  // group source: the rest of the held block, else the arriving one
  assign cur = held_valid_r ? held_cut : scan_blk;
  assign cur_base = held_valid_r ? base_r : '0;
  assign cur_valid = held_valid_r ? !held_hit : blk_use;
  assign load = out_free && cur_valid;
  assign held_remaining = held_cut.count - base_r;

  for (genvar p = 0; p < FETCH_PARCELS; p++) begin : g_raw
    if (p + 1 < FETCH_PARCELS) begin : g_upper
      assign cur_raw[p] = {cur.len32[p] ? cur.parcel[p+1] : knp_parcel_t'(0), cur.parcel[p]};
    end else begin : g_edge
      assign cur_raw[p] = {knp_parcel_t'(0), cur.parcel[p]};
    end
  end

  // lane selection by instruction number
  for (genvar k = 0; k < ALIGN_LANES; k++) begin : g_lane
    logic [INST_IDX_W-1:0] lane_number;

    assign lane_number = cur_base + INST_IDX_W'(k);
    for (genvar p = 0; p < FETCH_PARCELS; p++) begin : g_parcel
      assign sel[k][p] = cur.bound[p] && (cur.idx[p] == lane_number);
    end
    assign held_lane_taken[k] = |(sel[k] & held_cut.taken);
    assign lane_fuse[k] = |(sel[k] & cur.fuse);

    always_comb begin
      lane_ofs[k] = '0;
      for (int p = 0; p < FETCH_PARCELS; p++) begin
        lane_ofs[k] = lane_ofs[k] | (sel[k][p] ? OFS_W'(p) : '0);
      end
    end

    // one-hot and-or select, to keep an encode and decode off the arrival path
    always_comb begin
      lane[k] = '0;
      lane[k].first_ofs = lane_ofs[k];
      for (int p = 0; p < FETCH_PARCELS; p++) begin
        lane[k].raw = lane[k].raw | ({32{sel[k][p] && !cur.fault_at[p]}} & cur_raw[p]);
      end
      lane[k].len32 = |(sel[k] & cur.len32 & ~cur.fault_at);
      lane[k].pred_taken = lane_taken[k];
      lane[k].fuse_next = lane_fuse[k] && more[k+1];
      if (|(sel[k] & cur.fault_at)) begin
        lane[k].fault = cur.fault;
        lane[k].fault_upper = cur.fault_upper;
      end
    end
  end

  // lane limits, from the held block or late from the scan
  always_comb begin
    for (int k = 0; k <= ALIGN_LANES; k++) begin
      held_more[k] = held_remaining > INST_IDX_W'(k);
    end
  end

  assign more = held_valid_r ? held_more : scan_more;
  assign lane_taken = held_valid_r ? held_lane_taken : scan_lane_taken;
  assign lane_found = more[ALIGN_LANES-1:0];

  // a pair that would start in the top lane waits for the next group
  assign split_pair = lane[ALIGN_LANES-1].fuse_next;
  assign lane_valid = lane_found & ~{split_pair, (ALIGN_LANES - 1)'(0)};
  assign grp_last = !more[ALIGN_LANES];
  assign base_step = split_pair ? INST_IDX_W'(ALIGN_LANES - 1) : INST_IDX_W'(ALIGN_LANES);

  always_comb begin
    grp_nxt.ptr = cur.ptr;
    grp_nxt.start = cur.start;
    grp_nxt.bad = cur.bad;
    grp_nxt.last = grp_last;
    grp_nxt.pred_target = cur.pred_target;
    grp_nxt.lane_valid = lane_valid;
    for (int k = 0; k < ALIGN_LANES; k++) begin
      grp_nxt.lane[k] = lane_valid[k] ? lane[k] : '0;
    end
  end

  // output register
  always_comb begin
    grp_valid_nxt = grp_valid_r && !i_grp_ready && !grp_hit;
    if (load) grp_valid_nxt = 1'b1;
  end

  // held block
  always_comb begin
    held_valid_nxt = held_valid_r && !held_hit;
    if (load) held_valid_nxt = !grp_last;
    else if (!held_valid_r && blk_use) held_valid_nxt = 1'b1;
  end

  // The data registers load without the flush, which arrives late from the
  // predictor, so only the valid bits wait for it.
  assign load_data = out_free && (held_valid_r || blk_take);

  always_comb begin
    held_nxt = held_cut;
    base_nxt = base_r;
    if (load_data) begin
      held_nxt = cur;
      base_nxt = cur_base + base_step;
    end else if (!held_valid_r && blk_take) begin
      held_nxt = scan_blk;
      base_nxt = '0;
    end
  end

  // drop after a fault until a flush removes the faulting block
  always_comb begin
    drop_nxt = drop_r;
    fault_ptr_nxt = fault_ptr_r;
    if (drop_r && flush_hits_split(i_flush, i_squash, fault_ptr_r)) drop_nxt = 1'b0;
    if (blk_use && scan_fault) begin
      drop_nxt = 1'b1;
      fault_ptr_nxt = i_blk.ptr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r <= 1'b0;
      grp_valid_r <= 1'b0;
      drop_r <= 1'b0;
      pd_valid_r <= 1'b0;
    end else begin
      held_valid_r <= held_valid_nxt;
      grp_valid_r <= grp_valid_nxt;
      drop_r <= drop_nxt;
      pd_valid_r <= blk_use && scan_redirect;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_data) grp_r <= grp_nxt;
    else grp_r <= grp_cut;
    held_r <= held_nxt;
    base_r <= base_nxt;
    fault_ptr_r <= fault_ptr_nxt;
    if (blk_use) begin
      pd_r.ptr  <= i_blk.ptr;
      pd_r.pred <= scan_redirect_pred;
    end
  end

  assign o_grp_valid = i_rst_n && grp_valid_r;

  always_comb begin
    o_grp = grp_cut;
    o_grp.lane_valid = o_grp_valid ? grp_cut.lane_valid : '0;
  end
  assign o_pd_redirect_valid = i_rst_n && pd_valid_r;
  assign o_pd_redirect = pd_r;

  // instruction offset expected next in the output stream
  logic     chk_mid_r;
  knp_ofs_t chk_next_r;
  knp_ofs_t chk_end;

  always_comb begin
    chk_end = '0;
    for (int k = 0; k < ALIGN_LANES; k++) begin
      if (o_grp.lane_valid[k])
        chk_end = o_grp.lane[k].first_ofs + OFS_W'(o_grp.lane[k].len32) + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_mid_r  <= 1'b0;
      chk_next_r <= '0;
    end else begin
      if (o_grp_valid && (i_grp_ready || grp_hit)) chk_mid_r <= !o_grp.last && !grp_hit;
      if (o_grp_valid && i_grp_ready) chk_next_r <= chk_end;
    end
  end

  a_grp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_grp_valid && !i_grp_ready && !grp_hit) |=> (o_grp_valid && ($stable(
      o_grp
  ) || i_trim_valid)));

  a_blk_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_blk_valid && !o_blk_ready && !i_flush.valid) |=> (i_blk_valid && $stable(
      i_blk
  )));

  a_lanes_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grp_valid |-> (o_grp.lane_valid[0] && ((o_grp.lane_valid & (o_grp.lane_valid + 1'b1)) == '0)));

  for (genvar k = 0; k < ALIGN_LANES; k++) begin : g_check
    if (k + 1 < ALIGN_LANES) begin : g_pair
      a_pair_whole :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (o_grp_valid && o_grp.lane_valid[k] && o_grp.lane[k].fuse_next) |-> o_grp.lane_valid[k+1]);

      a_lane_order :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (o_grp_valid && o_grp.lane_valid[k+1]) |->
          (o_grp.lane[k+1].first_ofs == o_grp.lane[k].first_ofs + OFS_W'(o_grp.lane[k].len32) + 1'b1));

      a_fault_last :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (o_grp_valid && o_grp.lane_valid[k] && (o_grp.lane[k].fault != FAULT_NONE)) |->
          (!o_grp.lane_valid[k+1] && o_grp.last));
    end else begin : g_top
      a_pair_whole :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (o_grp_valid && o_grp.lane_valid[k]) |-> !o_grp.lane[k].fuse_next);
    end

    a_lane_in_block :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_grp_valid && o_grp.lane_valid[k]) |->
        ((o_grp.lane[k].first_ofs + OFS_W'(o_grp.lane[k].len32)) <= OFS_W'(FETCH_PARCELS - 1) &&
        o_grp.lane[k].first_ofs < OFS_W'(WINDOW_PARCELS)));
  end

  a_group_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grp_valid |-> (o_grp.lane[0].first_ofs == (chk_mid_r ? chk_next_r : '0)));

  a_held_after_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_valid_r |-> grp_valid_r);

  a_no_use_while_dropping :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_r |-> !blk_use);

  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> (!o_blk_ready && !o_grp_valid && !o_pd_redirect_valid));

  // the flush carries the squash except under a back-end redirect
  a_squash_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_flush.valid && i_flush.all) |-> (i_squash == i_flush));

endmodule
