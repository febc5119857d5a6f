module knp_uq
  import knp_pkg::*;
  import knp_uop_pkg::*;
#(
    parameter int unsigned DEPTH = UQ_DEPTH,
    parameter int unsigned DEC_LANES = DEC_WIDTH,
    parameter int unsigned UC_LANES = UC_WIDTH,
    parameter int unsigned OUT_LANES = OUT_WIDTH,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1),
    localparam int unsigned HI_W = XLEN - VA_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // decoder stream
    input  logic                     i_dec_valid,
    input  logic     [DEC_LANES-1:0] i_dec_lane_valid,
    input  knp_uop_t [DEC_LANES-1:0] i_dec_uop,
    input  logic                     i_dec_last,
    output logic                     o_dec_ready,

    // micro-op cache stream
    input  logic                    i_uc_valid,
    input  logic     [UC_LANES-1:0] i_uc_lane_valid,
    input  knp_uop_t [UC_LANES-1:0] i_uc_uop,
    input  logic                    i_uc_last,
    output logic                    o_uc_ready,

    // ftq state
    input knp_flush_t   i_flush,
    input knp_ftq_ptr_t i_final_ptr,

    // pc extension
    /* verilator lint_off UNUSEDSIGNAL */
    // only the privilege and the translation mode matter here
    input knp_csr_t            i_csr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [HI_W-1:0] i_pc_hi,

    // back end
    output logic                         o_valid,
    output logic         [OUT_LANES-1:0] o_lane_valid,
    output knp_uop_out_t [OUT_LANES-1:0] o_uop,
    input  logic                         i_ready,

    output logic [CNT_W-1:0] o_count
);

  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned WR_LANES = UC_LANES;
  localparam int unsigned WR_IDX_W = (WR_LANES > 1) ? $clog2(WR_LANES) : 1;

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [CNT_W-1:0] cnt_t;

  // queue state
  knp_uop_t                     entry_r        [DEPTH];
  knp_uop_t                     entry_nxt      [DEPTH];
  idx_t                         head_r;
  idx_t                         head_nxt;
  idx_t                         head_out_r;
  idx_t                         head_out_nxt;
  cnt_t                         count_r;
  cnt_t                         count_nxt;
  cnt_t                         out_count_r;
  cnt_t                         out_count_nxt;
  knp_ftq_ptr_t                 expected_r;
  knp_ftq_ptr_t                 expected_nxt;

  // output register
  logic         [OUT_LANES-1:0] out_valid_r;
  logic         [OUT_LANES-1:0] out_valid_nxt;
  logic         [OUT_LANES-1:0] out_show;
  knp_uop_out_t [OUT_LANES-1:0] out_uop_r;
  knp_uop_out_t [OUT_LANES-1:0] out_uop_nxt;
  knp_ftq_ptr_t [OUT_LANES-1:0] out_ptr_r;
  knp_ftq_ptr_t [OUT_LANES-1:0] out_ptr_nxt;

  // stream selection
  knp_ftq_ptr_t                 dec_ptr;
  knp_ftq_ptr_t                 uc_ptr;
  cnt_t                         dec_size;
  cnt_t                         uc_size;
  cnt_t                         space;
  logic                         dec_drop;
  logic                         uc_drop;
  logic                         dec_turn;
  logic                         uc_turn;
  logic                         dec_take;
  logic                         uc_take;
  logic                         write;
  logic                         write_last;
  cnt_t                         write_size;
  knp_uop_t     [ WR_LANES-1:0] write_uop;
  idx_t                         tail;

  // flush and pop
  logic         [    DEPTH-1:0] occupied;
  logic         [    DEPTH-1:0] flushed;
  cnt_t                         survivors;
  cnt_t                         survivors_left;
  logic                         pop;
  logic                         hold;
  logic                         paged;

  // output refill
  logic         [OUT_LANES-1:0] fresh_valid;
  cnt_t                         fresh_count;
  cnt_t                         fresh_avail;
  logic         [OUT_LANES-1:0] held_valid;
  cnt_t                         held_count;

  function automatic cnt_t lane_count(logic [WR_LANES-1:0] lanes);
    cnt_t n;
    n = '0;
    for (int unsigned k = 0; k < WR_LANES; k++) n = n + cnt_t'(lanes[k]);
    return n;
  endfunction

  function automatic logic [XLEN-1:0] extend(knp_vaddr_t addr, logic bad, logic sign,
                                             logic [HI_W-1:0] hi);
    if (bad) return {hi, addr};
    if (sign) return {{HI_W{addr[VA_W-1]}}, addr};
    return {{HI_W{1'b0}}, addr};
  endfunction

  // stream selection
  assign dec_ptr = i_dec_uop[0].ptr;
  assign uc_ptr = i_uc_uop[0].ptr;
  assign dec_size = lane_count(WR_LANES'(i_dec_lane_valid));
  assign uc_size = lane_count(i_uc_lane_valid);
  assign space = cnt_t'(DEPTH) - count_r;

  // groups of completed or flushed blocks are accepted and discarded
  assign dec_drop = ptr_younger(expected_r, dec_ptr) || flush_hits(i_flush, dec_ptr);
  assign uc_drop = ptr_younger(expected_r, uc_ptr) || flush_hits(i_flush, uc_ptr);
  assign dec_turn = (dec_ptr == expected_r) && !flush_hits(i_flush, dec_ptr);
  assign uc_turn = (uc_ptr == expected_r) && !flush_hits(i_flush, uc_ptr);

  assign uc_take = i_uc_valid && uc_turn && (uc_size <= space);
  assign dec_take = i_dec_valid && dec_turn && (dec_size <= space) && !(i_uc_valid && uc_turn);

  assign o_uc_ready = i_rst_n && (uc_drop || (uc_turn && (uc_size <= space)));
  assign o_dec_ready = i_rst_n && (dec_drop ||
                                   (dec_turn && (dec_size <= space) && !(i_uc_valid && uc_turn)));

  // write group
  always_comb begin
    write_uop = '0;
    for (int unsigned k = 0; k < DEC_LANES; k++) write_uop[k] = i_dec_uop[k];
    if (uc_take) write_uop = i_uc_uop;
  end

  assign write = uc_take || dec_take;
  assign write_size = uc_take ? uc_size : (dec_take ? dec_size : '0);
  assign write_last = (uc_take && i_uc_last) || (dec_take && i_dec_last);
  assign tail = head_r + idx_t'(count_r);

  // rotate the write group onto the ring. Each entry picks its own lane, so an entry sees one
  // lane mux and not a chain of one mux per lane.
  always_comb begin
    for (int unsigned e = 0; e < DEPTH; e++) entry_nxt[e] = entry_r[e];
    for (int unsigned e = 0; e < DEPTH; e++) begin
      idx_t lane;
      lane = idx_t'(e) - tail;
      if (write && (32'(lane) < WR_LANES) && (cnt_t'(lane) < write_size)) begin
        entry_nxt[e] = write_uop[WR_IDX_W'(lane)];
      end
    end
  end

  // flush survivors, counted from the head
  always_comb begin
    survivors = '0;
    for (int unsigned e = 0; e < DEPTH; e++) begin
      idx_t rel;
      rel = idx_t'(e) - head_r;
      occupied[e] = cnt_t'(rel) < count_r;
      flushed[e] = flush_hits(i_flush, entry_r[e].ptr);
      survivors = survivors + cnt_t'(occupied[e] && !flushed[e]);
    end
  end

  // An override squash arrives a cycle after the block became final, so the output register can
  // hold lanes of a block that is fetched again. They are hidden here and dropped by the flush.
  // The back-end redirect (all set) is left out, because its cycle may still show lanes.
  always_comb begin
    for (int unsigned j = 0; j < OUT_LANES; j++) begin
      out_show[j] = out_valid_r[j] && !(!i_flush.all && flush_hits(i_flush, out_ptr_r[j]));
    end
  end

  // the output register clears one edge into reset, so gate it for the first cycle
  assign o_valid = out_show[0] && i_rst_n;
  assign pop = o_valid && i_ready;
  assign hold = o_valid && !i_ready;

  // out_count_r is zero whenever the output is empty, so one form serves pop and idle
  assign survivors_left = (survivors > out_count_r) ? survivors - out_count_r : '0;
  assign fresh_avail = survivors_left + write_size;
  assign paged = (i_csr.satp_mode != SATP_BARE) && (i_csr.priv != PRIV_M);

  // refill from the ring after this cycle's write
  always_comb begin
    logic run;
    run = 1'b1;
    fresh_count = '0;
    for (int unsigned j = 0; j < OUT_LANES; j++) begin
      run = run && (cnt_t'(j) < fresh_avail) && ptr_younger(i_final_ptr, out_ptr_nxt[j]);
      fresh_valid[j] = run;
      fresh_count = fresh_count + cnt_t'(run);
    end
  end

  // a held group only loses flushed lanes
  always_comb begin
    held_count = '0;
    for (int unsigned j = 0; j < OUT_LANES; j++) begin
      held_valid[j] = out_valid_r[j] && (cnt_t'(j) < survivors);
      held_count = held_count + cnt_t'(held_valid[j]);
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < OUT_LANES; j++) begin
      knp_uop_t uop;
      uop = entry_nxt[head_out_r+idx_t'(j)];
      out_uop_nxt[j].op = uop.op;
      out_uop_nxt[j].pc = extend(uop.pc, uop.pc_bad, paged, i_pc_hi);
      out_uop_nxt[j].ftq_idx = uop.ptr[FTQ_IDX_W-1:0];
      out_uop_nxt[j].ofs = uop.ofs;
      out_uop_nxt[j].src_uc = uop.src_uc;
      out_uop_nxt[j].pred_taken = uop.pred_taken;
      out_uop_nxt[j].pred_target = extend(uop.pred_target, 1'b0, paged, i_pc_hi);
      out_ptr_nxt[j] = uop.ptr;
    end
  end

  // next state
  always_comb begin
    head_nxt = pop ? head_out_r : head_r;
    count_nxt = (pop ? survivors_left : survivors) + write_size;
    out_valid_nxt = hold ? held_valid : fresh_valid;
    out_count_nxt = hold ? held_count : fresh_count;
    head_out_nxt = head_nxt + idx_t'(out_count_nxt);
  end

  always_comb begin
    knp_ftq_ptr_t after_write;
    after_write  = (write && write_last) ? expected_r + 1'b1 : expected_r;
    expected_nxt = after_write;
    if (i_flush.valid) begin
      if (i_flush.all) begin
        expected_nxt = i_flush.ptr + 1'b1;
      end else if (i_flush.inclusive) begin
        if (ptr_younger(after_write, i_flush.ptr)) expected_nxt = i_flush.ptr;
      end else begin
        if (ptr_younger(after_write, i_flush.ptr + 1'b1)) expected_nxt = i_flush.ptr + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      head_out_r <= '0;
      count_r <= '0;
      out_count_r <= '0;
      expected_r <= '0;
      out_valid_r <= '0;
    end else begin
      head_r <= head_nxt;
      head_out_r <= head_out_nxt;
      count_r <= count_nxt;
      out_count_r <= out_count_nxt;
      expected_r <= expected_nxt;
      out_valid_r <= out_valid_nxt;
    end
  end

  // payload, qualified by the control state above
  always_ff @(posedge i_clk) begin
    for (int unsigned e = 0; e < DEPTH; e++) entry_r[e] <= entry_nxt[e];
    if (!hold) begin
      out_uop_r <= out_uop_nxt;
      out_ptr_r <= out_ptr_nxt;
    end
  end

  assign o_lane_valid = out_show & {OUT_LANES{i_rst_n}};
  assign o_uop = out_uop_r;
  assign o_count = count_r;

`ifndef FORMAL
  logic [DEPTH-1:0] flushed_by_position;

  function automatic logic [DEPTH-1:0] low_mask(cnt_t n);
    return (DEPTH'(1) << n) - 1'b1;
  endfunction

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      flushed_by_position[i] = flushed[head_r+idx_t'(i)] && (cnt_t'(i) < count_r);
    end
  end

  a_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH);

  a_out_within_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_count_r <= count_r);

  a_out_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_out_r == head_r + idx_t'(out_count_r));

  a_lanes_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_lane_valid & (o_lane_valid + 1'b1)) == '0);

  a_idle_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !out_valid_r[0] |-> out_count_r == '0);

  a_hold_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && !i_ready && !i_flush.valid) |=> (o_valid && $stable(
      o_lane_valid
  ) && $stable(
      o_uop
  )));

  a_hold_no_new_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && !i_ready) |=> ((o_lane_valid & ~$past(
      o_lane_valid
  )) == '0));

  a_flush_suffix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flushed_by_position == (low_mask(
      count_r
  ) & ~low_mask(
      survivors
  )));

  a_write_not_flushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write |-> (flushed_by_position == '0) && (write_size <= space));

  a_one_stream_per_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_uc_valid && uc_turn && i_dec_valid && dec_turn));

  // last micro-op taken by the back end, forgotten at a flush
  knp_ftq_ptr_t last_ptr_r;
  knp_ofs_t     last_ofs_r;
  logic         last_valid_r;
  knp_ftq_ptr_t first_ptr;
  knp_ofs_t     first_ofs;

  assign first_ptr = out_ptr_r[0];
  assign first_ofs = out_uop_r[0].ofs;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush.valid) begin
      last_valid_r <= 1'b0;
    end else if (pop) begin
      last_valid_r <= 1'b1;
      for (int unsigned j = 0; j < OUT_LANES; j++) begin
        if (out_valid_r[j]) begin
          last_ptr_r <= out_ptr_r[j];
          last_ofs_r <= out_uop_r[j].ofs;
        end
      end
    end
  end

  a_program_order_across_groups :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && last_valid_r) |-> ((first_ptr == last_ptr_r) && (first_ofs > last_ofs_r)) ||
                                    ptr_younger(
      first_ptr, last_ptr_r
  ));

  for (genvar j = 1; j < OUT_LANES; j++) begin : g_order
    a_program_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_lane_valid[j] |-> ((out_ptr_r[j] == out_ptr_r[j-1]) && (o_uop[j].ofs > o_uop[j-1].ofs)) ||
                            ptr_younger(
        out_ptr_r[j], out_ptr_r[j-1]
    ));
  end

  for (genvar k = 1; k < UC_LANES; k++) begin : g_uc_group
    a_uc_group :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_uc_valid && i_uc_lane_valid[k]) |-> i_uc_lane_valid[k-1] && (i_uc_uop[k].ptr == uc_ptr));
  end

  for (genvar k = 1; k < DEC_LANES; k++) begin : g_dec_group
    a_dec_group :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_dec_valid && i_dec_lane_valid[k]) |-> i_dec_lane_valid[k-1] && (i_dec_uop[k].ptr == dec_ptr));
  end
`endif

endmodule
