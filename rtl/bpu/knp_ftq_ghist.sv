module knp_ftq_ghist
  import knp_pkg::*;
#(
    parameter  int unsigned FTQ_DEPTH = knp_pkg::FTQ_DEPTH,
    localparam int unsigned FTQ_IDX_W = $clog2(FTQ_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // s1 write of the youngest block
    input logic                 i_wr_valid,
    input logic [FTQ_IDX_W-1:0] i_wr_idx,
    // the older bits are read by assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [  GHIST_W-1:0] i_wr_ghist,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [          1:0] i_wr_count,

    // s2 override of the youngest block
    input logic       i_s2_override,
    input logic [1:0] i_s2_count,

    // s3 cut
    input logic                 i_s3_cut,
    input logic [FTQ_IDX_W-1:0] i_s3_idx,
    input logic [          1:0] i_s3_count,

    // restart read
    input  logic                 i_restart_valid,
    input  logic [FTQ_IDX_W-1:0] i_restart_idx,
    input  logic [          1:0] i_restart_count,
    output logic [  GHIST_W-1:0] o_restart_ghist
);

  // Every block's history is the one before it shifted by the branches of its final prediction,
  // which the bpu overrides on whenever that count changes. The queue therefore keeps one stream
  // of history bits and a position per entry, and the history of an entry is the 128 bits from its
  // position on, so bit 0 of the ring window is the newest.
  localparam int unsigned RING_W = 2 ** $clog2(GHIST_W + 2 * FTQ_DEPTH);
  localparam int unsigned POS_W = $clog2(RING_W);

  typedef logic [POS_W-1:0] pos_t;

  if (GHIST_W + 2 * (FTQ_DEPTH - 1) + 2 > RING_W) begin : g_ring_check
    $error("knp_ftq_ghist: ring too short for the queue");
  end

  logic [ RING_W-1:0] ring_r;
  logic [ RING_W-1:0] ring_nxt;
  pos_t               pos_r          [FTQ_DEPTH];
  pos_t               last_pos_r;
  pos_t               last_pos_nxt;
  logic [        1:0] last_count_r;
  logic [        1:0] last_count_nxt;
  pos_t               wr_pos;
  pos_t               restart_pos;
  pos_t               s3_pos;
  logic [GHIST_W-1:0] window;

  // the entry written follows the previous one by that block's branch count
  assign wr_pos = last_pos_r - POS_W'(last_count_r);

  // Both newest bits are written, as an entry that added fewer branches shares the older bit
  // with the entry before it and writes the value that is already there.
  always_comb begin
    ring_nxt = ring_r;
    if (i_wr_valid) begin
      ring_nxt[wr_pos] = i_wr_ghist[0];
      ring_nxt[POS_W'(wr_pos+1'b1)] = i_wr_ghist[1];
    end
  end

  // position and branch count of the youngest block, from which the next block's position follows
  assign restart_pos = pos_r[i_restart_idx];
  assign s3_pos = pos_r[i_s3_idx];

  always_comb begin
    last_pos_nxt   = last_pos_r;
    last_count_nxt = last_count_r;
    if (i_restart_valid) begin
      last_pos_nxt   = restart_pos;
      last_count_nxt = i_restart_count;
    end else if (i_s3_cut) begin
      last_pos_nxt   = s3_pos;
      last_count_nxt = i_s3_count;
    end else if (i_wr_valid) begin
      last_pos_nxt   = wr_pos;
      last_count_nxt = i_wr_count;
    end else if (i_s2_override) begin
      last_count_nxt = i_s2_count;
    end
  end

  // the first block after reset has an all-zero history at position 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_r <= '0;
      last_pos_r <= '0;
      last_count_r <= '0;
    end else begin
      ring_r <= ring_nxt;
      last_pos_r <= last_pos_nxt;
      last_count_r <= last_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_valid) pos_r[i_wr_idx] <= wr_pos;
  end

  // window read as a rotation, largest step first so that each step keeps only the bits it needs
  function automatic logic [GHIST_W-1:0] window_at(logic [RING_W-1:0] ring, pos_t pos);
    logic [RING_W-1:0] rotated;
    rotated = ring;
    for (int step = POS_W - 1; step >= 0; step--) begin
      if (pos[step]) rotated = RING_W'({rotated, rotated} >> (2 ** step));
    end
    return rotated[GHIST_W-1:0];
  endfunction

  assign window = window_at(ring_r, restart_pos);

  assign o_restart_ghist = window;

`ifndef FORMAL
`ifndef SYNTHESIS
  // the history as a flop per entry would hold it
  logic [GHIST_W-1:0] check_r[FTQ_DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_wr_valid) check_r[i_wr_idx] <= i_wr_ghist;
  end

  a_restart_ghist :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restart_valid |-> (o_restart_ghist == check_r[i_restart_idx]));

  a_write_ghist :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |=> (window_at(
      ring_r, last_pos_r
  ) == $past(
      i_wr_ghist
  )));

  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_restart_valid && (i_wr_valid || i_s2_override)) && !(i_wr_valid && i_s2_override));
`endif
`endif

endmodule
