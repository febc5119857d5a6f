module knp_ftq_hist
  import knp_pkg::*;
#(
    parameter  int unsigned FTQ_DEPTH = knp_pkg::FTQ_DEPTH,
    parameter  int unsigned HIST_W    = knp_pkg::GHIST_W,
    localparam int unsigned FTQ_IDX_W = $clog2(FTQ_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // s1 write of the youngest block
    input logic                 i_wr_valid,
    input logic [FTQ_IDX_W-1:0] i_wr_idx,
    // the older bits are read by assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [   HIST_W-1:0] i_wr_hist,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [          1:0] i_wr_step,

    // s2 override of the youngest block
    input logic       i_s2_override,
    input logic [1:0] i_s2_step,

    // s3 cut
    input logic                 i_s3_cut,
    input logic [FTQ_IDX_W-1:0] i_s3_idx,
    input logic [          1:0] i_s3_step,

    // restart read, at the predecode override's index when i_pd_sel is set
    input  logic                 i_restart_valid,
    input  logic [FTQ_IDX_W-1:0] i_redirect_idx,
    input  logic [FTQ_IDX_W-1:0] i_pd_idx,
    input  logic                 i_pd_sel,
    input  logic [          1:0] i_restart_step,
    output logic [   HIST_W-1:0] o_restart_hist
);

  // Every block's history is the one before it shifted by at most two bits, as its final
  // prediction gives them, and the bpu overrides on whenever that step changes. The queue
  // therefore keeps one stream of history bits and a position per entry, and the history of an
  // entry is the HIST_W bits from its position on, so bit 0 of the ring window is the newest.
  localparam int unsigned RING_W = 2 ** $clog2(HIST_W + 2 * FTQ_DEPTH);
  localparam int unsigned POS_W = $clog2(RING_W);

  // a live entry lies at most two bits per older entry from the youngest one
  localparam int unsigned DIST_W = $clog2(2 * FTQ_DEPTH);
  localparam int unsigned NEAR_W = HIST_W + 2 ** DIST_W - 1;

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [DIST_W-1:0] dist_t;

  if (HIST_W + 2 * (FTQ_DEPTH - 1) + 2 > RING_W) begin : g_ring_check
    $error("knp_ftq_hist: ring too short for the queue");
  end

  if (NEAR_W > RING_W) begin : g_near_check
    $error("knp_ftq_hist: ring too short for the restart read");
  end

  logic [RING_W-1:0] ring_r;
  logic [RING_W-1:0] ring_nxt;
  pos_t pos_r[FTQ_DEPTH];
  pos_t last_pos_r;
  pos_t last_pos_nxt;
  logic [1:0] last_step_r;
  logic [1:0] last_step_nxt;
  logic cut_r;
  logic [FTQ_IDX_W-1:0] cut_idx_r;
  logic [1:0] cut_step_r;
  pos_t base_pos;
  logic [1:0] base_step;
  pos_t wr_pos;
  logic [FTQ_IDX_W-1:0] restart_idx;
  logic [NEAR_W-1:0] near;
  dist_t distance[FTQ_DEPTH];
  dist_t restart_dist;

  // The entry written follows the youngest one by that block's step. A restart or an S3 cut makes
  // its entry the youngest, whose position is read in the next cycle to keep the restart valid
  // off the position registers.
  assign base_pos = cut_r ? pos_r[cut_idx_r] : last_pos_r;
  assign base_step = cut_r ? cut_step_r : last_step_r;
  assign wr_pos = base_pos - POS_W'(base_step);

  // Both newest bits are written, as an entry that took a shorter step shares the older bit with
  // the entry before it and writes the value that is already there.
  always_comb begin
    ring_nxt = ring_r;
    if (i_wr_valid) begin
      ring_nxt[wr_pos] = i_wr_hist[0];
      ring_nxt[POS_W'(wr_pos+1'b1)] = i_wr_hist[1];
    end
  end

  always_comb begin
    last_pos_nxt  = base_pos;
    last_step_nxt = base_step;
    if (i_wr_valid) begin
      last_pos_nxt  = wr_pos;
      last_step_nxt = i_wr_step;
    end else if (i_s2_override) begin
      last_step_nxt = i_s2_step;
    end
  end

  // the first block after reset has a history of zeros at position 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_r <= '0;
      last_pos_r <= '0;
      last_step_r <= '0;
      cut_r <= 1'b0;
    end else begin
      ring_r <= ring_nxt;
      last_pos_r <= last_pos_nxt;
      last_step_r <= last_step_nxt;
      cut_r <= i_restart_valid || i_s3_cut;
    end
  end

  always_ff @(posedge i_clk) begin
    cut_idx_r  <= i_restart_valid ? restart_idx : i_s3_idx;
    cut_step_r <= i_restart_valid ? i_restart_step : i_s3_step;
    if (i_wr_valid) pos_r[i_wr_idx] <= wr_pos;
  end

  // ring as a rotation, largest step first
  function automatic logic [RING_W-1:0] rotate(logic [RING_W-1:0] ring, pos_t pos);
    logic [RING_W-1:0] rotated;
    rotated = ring;
    for (int step = POS_W - 1; step >= 0; step--) begin
      if (pos[step]) rotated = RING_W'({rotated, rotated} >> (2 ** step));
    end
    return rotated;
  endfunction

  function automatic logic [HIST_W-1:0] window_at(logic [RING_W-1:0] ring, pos_t pos);
    return HIST_W'(rotate(ring, pos));
  endfunction

  // The restart index arrives late, so the ring is rotated to the youngest position from
  // registers, and every entry's distance from there is formed ahead. The index then selects a
  // distance of DIST_W bits, which shifts a window of NEAR_W bits, instead of a position that
  // rotates the whole ring.
  always_comb begin
    near = NEAR_W'(rotate(ring_r, base_pos));
    for (int e = 0; e < FTQ_DEPTH; e++) distance[e] = DIST_W'(pos_r[e] - base_pos);
  end

  assign restart_idx = i_pd_sel ? i_pd_idx : i_redirect_idx;
  assign restart_dist = i_pd_sel ? distance[i_pd_idx] : distance[i_redirect_idx];
  assign o_restart_hist = HIST_W'(near >> restart_dist);

`ifndef FORMAL
`ifndef SYNTHESIS
  // the history as a flop per entry would hold it
  logic [HIST_W-1:0] check_r   [FTQ_DEPTH];
  pos_t              wr_pos_r;
  logic [HIST_W-1:0] wr_hist_r;

  always_ff @(posedge i_clk) begin
    if (i_wr_valid) check_r[i_wr_idx] <= i_wr_hist;
    wr_pos_r  <= wr_pos;
    wr_hist_r <= i_wr_hist;
  end

  a_restart_hist :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restart_valid |-> (o_restart_hist == check_r[restart_idx]));

  a_restart_near :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restart_valid |-> (POS_W'(restart_dist) == POS_W'(pos_r[restart_idx] - base_pos)));

  a_write_hist :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |=> (window_at(
      ring_r, wr_pos_r
  ) == wr_hist_r));

  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_restart_valid && (i_wr_valid || i_s2_override)) && !(i_wr_valid && i_s2_override));
`endif
`endif

endmodule
