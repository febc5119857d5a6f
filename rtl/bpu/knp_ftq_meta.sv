module knp_ftq_meta
  import knp_pkg::*;
  import knp_perc_pkg::*;
  import knp_ind_pkg::*;
#(
    parameter  int unsigned FTQ_DEPTH = knp_pkg::FTQ_DEPTH,
    localparam int unsigned FTQ_IDX_W = $clog2(FTQ_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // read ahead and commit
    input  logic           [ FTQ_IDX_W-1:0] i_rd_idx,
    input  logic           [ FTQ_IDX_W-1:0] i_commit_idx,
    output knp_vaddr_t                      o_commit_start,
    output knp_perc_idxs_t                  o_commit_perc_idx,
    output knp_btb_meta_t                   o_commit_meta,
    output knp_ind_meta_t                   o_commit_ind_meta,
    output knp_pred_t                       o_commit_pred,
    output knp_perc_sum_t  [PERC_BANKS-1:0] o_commit_sums,

    // s1 write
    input logic                           i_wr_valid,
    input logic           [FTQ_IDX_W-1:0] i_wr_idx,
    input knp_vaddr_t                     i_wr_start,
    input knp_perc_idxs_t                 i_wr_perc_idx,

    // s2 write
    input logic                          i_s2_valid,
    input logic                          i_s2_live,
    input logic          [FTQ_IDX_W-1:0] i_s2_idx,
    input knp_btb_meta_t                 i_s2_meta,
    input knp_ind_meta_t                 i_s2_ind_meta,
    input knp_pred_t                     i_s2_pred,

    // s3 write
    input logic                           i_s3_valid,
    input logic          [ FTQ_IDX_W-1:0] i_s3_idx,
    input knp_perc_sum_t [PERC_BANKS-1:0] i_s3_sum,

    // prediction write of s1, an s3 cut or a restart
    input logic                      i_pred_wr,
    input logic      [FTQ_IDX_W-1:0] i_pred_wr_idx,
    input knp_pred_t                 i_pred_wr_data,

    // prediction write of a refused trim
    input logic                      i_trim_wr,
    input logic      [FTQ_IDX_W-1:0] i_trim_idx,
    input knp_pred_t                 i_trim_pred,

    // read by assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic      i_commit_valid,
    input knp_pred_t i_check_pred,
    input logic      i_check_sums_valid
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef logic [FTQ_IDX_W-1:0] idx_t;

  // one record per writing stage
  typedef struct packed {
    knp_vaddr_t     start;
    knp_perc_idxs_t perc_idx;
  } s1_rec_t;

  typedef struct packed {
    knp_btb_meta_t meta;
    knp_ind_meta_t ind_meta;
  } s2_rec_t;

  typedef knp_perc_sum_t [PERC_BANKS-1:0] sums_t;

  s1_rec_t                   s1_wr_rec;
  s1_rec_t                   commit_s1;
  s2_rec_t                   s2_wr_rec;
  s2_rec_t                   commit_s2;
  logic                      sums_wr_r;
  idx_t                      sums_wr_idx_r;
  sums_t                     sums_wr_data_r;
  sums_t                     sums_rd;
  sums_t                     sums_fwd_r;
  logic                      sums_fwd_valid_r;
  sums_t                     commit_sums;
  logic                      pred_wr_r;
  logic                      trim_wr_r;
  idx_t                      trim_idx_r;
  knp_pred_t                 trim_pred_r;
  idx_t                      pred_port_idx_r;
  knp_pred_t                 pred_port_data_r;
  idx_t                      pred_late_idx;
  knp_pred_t                 pred_late_data;
  logic                      s2_wr_r;
  idx_t                      s2_idx_r;
  knp_pred_t                 pred_rd;
  knp_pred_t                 pred_s2_rd;
  knp_pred_t                 pred_fwd_r;
  logic                      pred_fwd_valid_r;
  logic      [FTQ_DEPTH-1:0] pred_s2_newer_r;
  knp_pred_t                 commit_pred;

  // Every file is read each cycle at the next commit index. An entry written in S1 or S2 cannot
  // commit in the next cycle, because it is final no earlier than its S3, so only the sums and the
  // late prediction writes need forwarding.

  // s1: block start and perceptron indexes
  assign s1_wr_rec.start = i_wr_start;
  assign s1_wr_rec.perc_idx = i_wr_perc_idx;

  knp_rf_1r1w #(
      .DEPTH(FTQ_DEPTH),
      .WIDTH($bits(s1_rec_t))
  ) u_s1_rf (
      .i_clk    (i_clk),
      .i_rd_en  (1'b1),
      .i_rd_addr(i_rd_idx),
      .o_rd_data(commit_s1),
      .i_wr_en  (i_wr_valid),
      .i_wr_addr(i_wr_idx),
      .i_wr_data(s1_wr_rec)
  );

  // s2: l1 and indirect metadata, the l1 part zero when s2 left the entry unchanged
  assign s2_wr_rec.meta = i_s2_valid ? i_s2_meta : '0;
  assign s2_wr_rec.ind_meta = i_s2_ind_meta;

  knp_rf_1r1w #(
      .DEPTH(FTQ_DEPTH),
      .WIDTH($bits(s2_rec_t))
  ) u_s2_rf (
      .i_clk    (i_clk),
      .i_rd_en  (1'b1),
      .i_rd_addr(i_rd_idx),
      .o_rd_data(commit_s2),
      .i_wr_en  (i_s2_live),
      .i_wr_addr(i_s2_idx),
      .i_wr_data(s2_wr_rec)
  );

  // s3: sums, written a cycle late from a register to keep the adder tree off the macro pins
  knp_rf_1r1w #(
      .DEPTH(FTQ_DEPTH),
      .WIDTH($bits(sums_t))
  ) u_s3_rf (
      .i_clk    (i_clk),
      .i_rd_en  (1'b1),
      .i_rd_addr(i_rd_idx),
      .o_rd_data(sums_rd),
      .i_wr_en  (sums_wr_r),
      .i_wr_addr(sums_wr_idx_r),
      .i_wr_data(sums_wr_data_r)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sums_wr_r <= 1'b0;
      sums_fwd_valid_r <= 1'b0;
    end else begin
      sums_wr_r <= i_s3_valid;
      sums_fwd_valid_r <= sums_wr_r && (sums_wr_idx_r == i_rd_idx);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_s3_valid) begin
      sums_wr_idx_r  <= i_s3_idx;
      sums_wr_data_r <= i_s3_sum;
    end
    if (sums_wr_r) sums_fwd_r <= sums_wr_data_r;
  end

  // Prediction at commit. S2 has a file of its own, because it writes in the cycle of an S1 write.
  // Every other write goes to the first file a cycle late, from a register, which keeps the
  // predecode and redirect valids off the macro pins. A flag per entry tells which file holds the
  // newer prediction. It follows both files a cycle late, as the first file does.
  always_ff @(posedge i_clk) begin
    pred_port_idx_r  <= i_pred_wr_idx;
    pred_port_data_r <= i_pred_wr_data;
    trim_idx_r       <= i_trim_idx;
    trim_pred_r      <= i_trim_pred;
    s2_idx_r         <= i_s2_idx;
  end

  // a refused trim comes alone and has registers of its own, off the restart valid
  assign pred_late_idx  = trim_wr_r ? trim_idx_r : pred_port_idx_r;
  assign pred_late_data = trim_wr_r ? trim_pred_r : pred_port_data_r;

  knp_rf_1r1w #(
      .DEPTH(FTQ_DEPTH),
      .WIDTH($bits(knp_pred_t))
  ) u_pred_rf (
      .i_clk    (i_clk),
      .i_rd_en  (1'b1),
      .i_rd_addr(i_rd_idx),
      .o_rd_data(pred_rd),
      .i_wr_en  (pred_wr_r),
      .i_wr_addr(pred_late_idx),
      .i_wr_data(pred_late_data)
  );

  knp_rf_1r1w #(
      .DEPTH(FTQ_DEPTH),
      .WIDTH($bits(knp_pred_t))
  ) u_pred_s2_rf (
      .i_clk    (i_clk),
      .i_rd_en  (1'b1),
      .i_rd_addr(i_rd_idx),
      .o_rd_data(pred_s2_rd),
      .i_wr_en  (i_s2_valid),
      .i_wr_addr(i_s2_idx),
      .i_wr_data(i_s2_pred)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pred_wr_r <= 1'b0;
      trim_wr_r <= 1'b0;
      s2_wr_r <= 1'b0;
      pred_fwd_valid_r <= 1'b0;
      pred_s2_newer_r <= '0;
    end else begin
      pred_wr_r <= i_pred_wr || i_trim_wr;
      trim_wr_r <= i_trim_wr;
      s2_wr_r <= i_s2_valid;
      pred_fwd_valid_r <= pred_wr_r && (pred_late_idx == i_rd_idx);
      if (pred_wr_r) pred_s2_newer_r[pred_late_idx] <= 1'b0;
      if (s2_wr_r) pred_s2_newer_r[s2_idx_r] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pred_wr_r) pred_fwd_r <= pred_late_data;
  end

  // the flag lags a cycle, but an s2 rewrite never commits in the next cycle
  always_comb begin
    if (pred_wr_r && pred_late_idx == i_commit_idx) commit_pred = pred_late_data;
    else if (pred_s2_newer_r[i_commit_idx]) commit_pred = pred_s2_rd;
    else if (pred_fwd_valid_r) commit_pred = pred_fwd_r;
    else commit_pred = pred_rd;
  end

  // sums written in the cycle of the read, or still in the write register
  always_comb begin
    if (sums_wr_r && sums_wr_idx_r == i_commit_idx) commit_sums = sums_wr_data_r;
    else if (sums_fwd_valid_r) commit_sums = sums_fwd_r;
    else commit_sums = sums_rd;
  end

  // commit record
  assign o_commit_start = commit_s1.start;
  assign o_commit_perc_idx = commit_s1.perc_idx;
  assign o_commit_meta = commit_s2.meta;
  assign o_commit_ind_meta = commit_s2.ind_meta;
  assign o_commit_pred = commit_pred;
  assign o_commit_sums = commit_sums;

`ifndef FORMAL
`ifndef SYNTHESIS
  // an s1 or s2 write to the entry read ahead
  logic s1_meet_r;
  logic s2_meet_r;

  always_ff @(posedge i_clk) begin
    s1_meet_r <= i_wr_valid && (i_wr_idx == i_rd_idx);
    s2_meet_r <= (i_s2_live || i_s2_valid) && (i_s2_idx == i_rd_idx);
  end

  a_commit_after_s2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_valid |-> !s1_meet_r && !s2_meet_r);

  c_sums_in_register :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_valid && sums_wr_r && (sums_wr_idx_r == i_commit_idx));

  c_sums_forwarded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_valid && sums_fwd_valid_r);

  c_pred_in_register :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_valid && pred_wr_r && (pred_late_idx == i_commit_idx));

  a_trim_wr_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_trim_wr |-> !i_pred_wr && !i_s2_valid);

  c_pred_forwarded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_valid && pred_fwd_valid_r);

  // the commit-side fields as flops would hold them
  s1_rec_t s1_check_r  [FTQ_DEPTH];
  s2_rec_t s2_check_r  [FTQ_DEPTH];
  sums_t   sums_check_r[FTQ_DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_wr_valid) s1_check_r[i_wr_idx] <= s1_wr_rec;
    if (i_s2_live) s2_check_r[i_s2_idx] <= s2_wr_rec;
    if (i_s3_valid) sums_check_r[i_s3_idx] <= i_s3_sum;
  end

  a_commit_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_valid |-> ((commit_pred == i_check_pred) &&
                          (commit_s1 == s1_check_r[i_commit_idx]) &&
                          (commit_s2 == s2_check_r[i_commit_idx]) &&
                          (!i_check_sums_valid || commit_sums == sums_check_r[i_commit_idx])));
`endif
`endif

endmodule
