module knp_ftq_start
  import knp_pkg::*;
#(
    parameter  int unsigned FTQ_DEPTH = knp_pkg::FTQ_DEPTH,
    localparam int unsigned FTQ_IDX_W = $clog2(FTQ_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // s1 write
    input logic                       i_wr_valid,
    input logic       [FTQ_IDX_W-1:0] i_wr_idx,
    input knp_vaddr_t                 i_wr_start,
    input logic                       i_wr_bad,

    // fetch and prefetch, read a cycle ahead at the next pointers
    input  logic       [FTQ_IDX_W-1:0] i_fetch_rd_idx,
    output knp_vaddr_t                 o_fetch_start,
    output logic                       o_fetch_bad,
    input  logic       [FTQ_IDX_W-1:0] i_pf_rd_idx,
    output knp_vaddr_t                 o_pf_start,
    output logic                       o_pf_bad,

    // restarts, read in their own cycle
    input  logic       [FTQ_IDX_W-1:0] i_redirect_idx,
    output knp_vaddr_t                 o_redirect_start,
    input  logic       [FTQ_IDX_W-1:0] i_pd_idx,
    output knp_vaddr_t                 o_pd_start
);

  typedef struct packed {
    logic       bad;
    knp_vaddr_t start;
  } rec_t;

  knp_vaddr_t start_r           [FTQ_DEPTH];
  rec_t       wr_rec;
  rec_t       fetch_rd;
  rec_t       fetch_fwd_r;
  logic       fetch_fwd_valid_r;
  rec_t       fetch_rec;
  rec_t       pf_rd;
  rec_t       pf_fwd_r;
  logic       pf_fwd_valid_r;
  rec_t       pf_rec;

  assign wr_rec.bad   = i_wr_bad;
  assign wr_rec.start = i_wr_start;

  // restart reads
  always_ff @(posedge i_clk) begin
    if (i_wr_valid) start_r[i_wr_idx] <= i_wr_start;
  end

  assign o_redirect_start = start_r[i_redirect_idx];
  assign o_pd_start = start_r[i_pd_idx];

  // Fetch and prefetch each read a register file of their own. A write to the entry read in the
  // same cycle leaves the file's data unknown, so that write is forwarded from a register.
  knp_rf_1r1w #(
      .DEPTH(FTQ_DEPTH),
      .WIDTH($bits(rec_t))
  ) u_fetch_rf (
      .i_clk    (i_clk),
      .i_rd_en  (1'b1),
      .i_rd_addr(i_fetch_rd_idx),
      .o_rd_data(fetch_rd),
      .i_wr_en  (i_wr_valid),
      .i_wr_addr(i_wr_idx),
      .i_wr_data(wr_rec)
  );

  knp_rf_1r1w #(
      .DEPTH(FTQ_DEPTH),
      .WIDTH($bits(rec_t))
  ) u_pf_rf (
      .i_clk    (i_clk),
      .i_rd_en  (1'b1),
      .i_rd_addr(i_pf_rd_idx),
      .o_rd_data(pf_rd),
      .i_wr_en  (i_wr_valid),
      .i_wr_addr(i_wr_idx),
      .i_wr_data(wr_rec)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_fwd_valid_r <= 1'b0;
      pf_fwd_valid_r <= 1'b0;
    end else begin
      fetch_fwd_valid_r <= i_wr_valid && (i_wr_idx == i_fetch_rd_idx);
      pf_fwd_valid_r <= i_wr_valid && (i_wr_idx == i_pf_rd_idx);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_valid) begin
      fetch_fwd_r <= wr_rec;
      pf_fwd_r <= wr_rec;
    end
  end

  assign fetch_rec = fetch_fwd_valid_r ? fetch_fwd_r : fetch_rd;
  assign pf_rec = pf_fwd_valid_r ? pf_fwd_r : pf_rd;
  assign o_fetch_start = fetch_rec.start;
  assign o_fetch_bad = fetch_rec.bad;
  assign o_pf_start = pf_rec.start;
  assign o_pf_bad = pf_rec.bad;

`ifndef FORMAL
`ifndef SYNTHESIS
  // the entries read a cycle ahead as a flop array would give them
  rec_t                 check_r       [FTQ_DEPTH];
  logic [FTQ_DEPTH-1:0] written_r;
  rec_t                 fetch_want_r;
  logic                 fetch_known_r;
  rec_t                 pf_want_r;
  logic                 pf_known_r;

  always_ff @(posedge i_clk) begin
    if (i_wr_valid) check_r[i_wr_idx] <= wr_rec;
    fetch_want_r <= (i_wr_valid && i_wr_idx == i_fetch_rd_idx) ? wr_rec : check_r[i_fetch_rd_idx];
    pf_want_r <= (i_wr_valid && i_wr_idx == i_pf_rd_idx) ? wr_rec : check_r[i_pf_rd_idx];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
      fetch_known_r <= 1'b0;
      pf_known_r <= 1'b0;
    end else begin
      if (i_wr_valid) written_r[i_wr_idx] <= 1'b1;
      fetch_known_r <= written_r[i_fetch_rd_idx] || (i_wr_valid && i_wr_idx == i_fetch_rd_idx);
      pf_known_r <= written_r[i_pf_rd_idx] || (i_wr_valid && i_wr_idx == i_pf_rd_idx);
    end
  end

  a_fetch_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fetch_known_r |-> (fetch_rec == fetch_want_r));

  a_pf_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pf_known_r |-> (pf_rec == pf_want_r));
`endif
`endif

endmodule
