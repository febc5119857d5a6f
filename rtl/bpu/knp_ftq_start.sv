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

    // any restart or s3 cut, after which both pointers may jump
    input logic i_cut,

    // fetch pointer
    input  logic       [FTQ_IDX_W-1:0] i_fetch_idx,
    output knp_vaddr_t                 o_fetch_start,
    output logic                       o_fetch_bad,

    // prefetch base
    input  logic       [FTQ_IDX_W-1:0] i_pf_idx,
    output knp_vaddr_t                 o_pf_start,
    output logic                       o_pf_bad,

    // restarts, read in their own cycle
    input  logic       [FTQ_IDX_W-1:0] i_redirect_idx,
    output knp_vaddr_t                 o_redirect_start,
    input  logic       [FTQ_IDX_W-1:0] i_pd_idx,
    output knp_vaddr_t                 o_pd_start,

    // read by assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic i_fetch_used,
    input logic i_pf_used
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef struct packed {
    logic       bad;
    knp_vaddr_t start;
  } rec_t;

  knp_vaddr_t                 start_r           [FTQ_DEPTH];
  rec_t                       wr_rec;
  logic                       cut_r;
  logic       [FTQ_IDX_W-1:0] fetch_rd_idx;
  logic       [FTQ_IDX_W-1:0] fetch_rd_idx_r;
  logic       [FTQ_IDX_W-1:0] fetch_idx_r;
  rec_t                       fetch_rd;
  rec_t                       fetch_fwd_r;
  logic                       fetch_fwd_valid_r;
  logic                       fetch_new;
  logic                       fetch_stale;
  logic                       fetch_stale_r;
  rec_t                       fetch_hold_r;
  rec_t                       fetch_rec;
  logic       [FTQ_IDX_W-1:0] pf_rd_idx;
  logic       [FTQ_IDX_W-1:0] pf_rd_idx_r;
  logic       [FTQ_IDX_W-1:0] pf_idx_r;
  rec_t                       pf_rd;
  rec_t                       pf_fwd_r;
  logic                       pf_fwd_valid_r;
  logic                       pf_new;
  logic                       pf_stale;
  logic                       pf_stale_r;
  rec_t                       pf_hold_r;
  rec_t                       pf_rec;

  assign wr_rec.bad   = i_wr_bad;
  assign wr_rec.start = i_wr_start;

  // restart reads
  always_ff @(posedge i_clk) begin
    if (i_wr_valid) start_r[i_wr_idx] <= i_wr_start;
  end

  assign o_redirect_start = start_r[i_redirect_idx];
  assign o_pd_start = start_r[i_pd_idx];

  // Fetch and prefetch each read a register file of their own, at the entry after their pointer,
  // and a pointer that stays keeps the start it gave in a register. Whether the pointer moved is
  // seen from registers in the next cycle, which keeps the ready signals off the files. After a
  // cut the file is read at the pointer itself, which costs nothing because the cycle after a cut
  // offers only the block being written or nothing at all.
  assign fetch_stale = cut_r || (fetch_stale_r && (i_fetch_idx != fetch_idx_r));
  assign fetch_new = !cut_r && (i_fetch_idx == fetch_rd_idx_r);
  assign fetch_rd_idx = fetch_stale ? i_fetch_idx : i_fetch_idx + 1'b1;
  assign pf_stale = cut_r || (pf_stale_r && (i_pf_idx != pf_idx_r));
  assign pf_new = !cut_r && (i_pf_idx == pf_rd_idx_r);
  assign pf_rd_idx = pf_stale ? i_pf_idx : i_pf_idx + 1'b1;

  knp_rf_1r1w #(
      .DEPTH(FTQ_DEPTH),
      .WIDTH($bits(rec_t))
  ) u_fetch_rf (
      .i_clk    (i_clk),
      .i_rd_en  (1'b1),
      .i_rd_addr(fetch_rd_idx),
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
      .i_rd_addr(pf_rd_idx),
      .o_rd_data(pf_rd),
      .i_wr_en  (i_wr_valid),
      .i_wr_addr(i_wr_idx),
      .i_wr_data(wr_rec)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_r <= 1'b1;
      fetch_stale_r <= 1'b1;
      fetch_fwd_valid_r <= 1'b0;
      pf_stale_r <= 1'b1;
      pf_fwd_valid_r <= 1'b0;
    end else begin
      cut_r <= i_cut;
      fetch_stale_r <= fetch_stale;
      fetch_fwd_valid_r <= i_wr_valid && (i_wr_idx == fetch_rd_idx);
      pf_stale_r <= pf_stale;
      pf_fwd_valid_r <= i_wr_valid && (i_wr_idx == pf_rd_idx);
    end
  end

  always_ff @(posedge i_clk) begin
    fetch_idx_r <= i_fetch_idx;
    fetch_rd_idx_r <= fetch_rd_idx;
    pf_idx_r <= i_pf_idx;
    pf_rd_idx_r <= pf_rd_idx;
  end

  // A write to the word read in the same cycle leaves the file's data unknown, and a write at the
  // pointer itself (a block offered as it is written) replaces the start that a pointer keeps.
  always_ff @(posedge i_clk) begin
    if (i_wr_valid) begin
      fetch_fwd_r <= wr_rec;
      pf_fwd_r <= wr_rec;
    end
    fetch_hold_r <= (i_wr_valid && i_wr_idx == i_fetch_idx) ? wr_rec : fetch_rec;
    pf_hold_r <= (i_wr_valid && i_wr_idx == i_pf_idx) ? wr_rec : pf_rec;
  end

  always_comb begin
    if (!fetch_new) fetch_rec = fetch_hold_r;
    else if (fetch_fwd_valid_r) fetch_rec = fetch_fwd_r;
    else fetch_rec = fetch_rd;
    if (!pf_new) pf_rec = pf_hold_r;
    else if (pf_fwd_valid_r) pf_rec = pf_fwd_r;
    else pf_rec = pf_rd;
  end

  assign o_fetch_start = fetch_rec.start;
  assign o_fetch_bad = fetch_rec.bad;
  assign o_pf_start = pf_rec.start;
  assign o_pf_bad = pf_rec.bad;

`ifndef FORMAL
`ifndef SYNTHESIS
  // the entries as a flop array would give them
  rec_t check_r[FTQ_DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_wr_valid) check_r[i_wr_idx] <= wr_rec;
  end

  a_fetch_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fetch_used |-> (!fetch_stale && fetch_rec == check_r[i_fetch_idx]));

  a_pf_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pf_used |-> (!pf_stale && pf_rec == check_r[i_pf_idx]));
`endif
`endif

endmodule
