module knp_ftq_ckpt
  import knp_pkg::*;
  import knp_ind_pkg::*;
#(
    parameter  int unsigned FTQ_DEPTH = knp_pkg::FTQ_DEPTH,
    localparam int unsigned FTQ_IDX_W = $clog2(FTQ_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // s1 write of the youngest block, whose histories are the checkpoint
    input logic                      i_wr_valid,
    input logic      [FTQ_IDX_W-1:0] i_wr_idx,
    // only the branch list and the taken bit set the steps
    /* verilator lint_off UNUSEDSIGNAL */
    input knp_pred_t                 i_wr_pred,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [  GHIST_W-1:0] i_wr_ghist,
    input logic      [  PHIST_W-1:0] i_wr_phist,

    // s2 override of the youngest block and its ras checkpoint
    input logic                          i_s2_override,
    /* verilator lint_off UNUSEDSIGNAL */
    input knp_pred_t                     i_s2_pred,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          i_s2_live,
    input logic          [FTQ_IDX_W-1:0] i_s2_idx,
    input knp_ras_ckpt_t                 i_s2_ras_ckpt,

    // s3 cut or refused trim, which makes its entry the youngest
    input logic                      i_s3_cut,
    input logic      [FTQ_IDX_W-1:0] i_s3_idx,
    /* verilator lint_off UNUSEDSIGNAL */
    input knp_pred_t                 i_s3_pred,
    /* verilator lint_on UNUSEDSIGNAL */

    // restart read, shared by the back-end redirect and the predecode override
    input  logic                          i_restart_valid,
    input  logic                          i_redirect_valid,
    input  logic          [FTQ_IDX_W-1:0] i_redirect_idx,
    /* verilator lint_off UNUSEDSIGNAL */
    input  knp_pred_t                     i_redirect_pred,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          i_pd_valid,
    input  logic          [FTQ_IDX_W-1:0] i_pd_idx,
    /* verilator lint_off UNUSEDSIGNAL */
    input  knp_pred_t                     i_pd_pred,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [  GHIST_W-1:0] o_ghist,
    output logic          [  PHIST_W-1:0] o_phist,
    output knp_ras_ckpt_t                 o_ras_ckpt
);

  knp_ras_ckpt_t                 ras_ckpt_r   [FTQ_DEPTH];
  logic                          restore_pd;
  logic          [FTQ_IDX_W-1:0] restore_idx;
  knp_pred_t                     restore_pred;

  // history bits that a block adds, one per listed branch and two path bits for a taken block
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [1:0] ghist_step(knp_pred_t p);
    return 2'(p.br_valid[0]) + 2'(p.br_valid[1]);
  endfunction

  function automatic logic [1:0] phist_step(knp_pred_t p);
    return p.taken ? 2'd2 : 2'd0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The histories and the ras checkpoint have one read port for both restarts, which are never
  // taken together. The port follows the raw override valid, which leaves the squash compare off
  // the override's path.
  assign restore_pd   = i_pd_valid && !i_redirect_valid;
  assign restore_idx  = restore_pd ? i_pd_idx : i_redirect_idx;
  assign restore_pred = restore_pd ? i_pd_pred : i_redirect_pred;

  knp_ftq_hist #(
      .FTQ_DEPTH(FTQ_DEPTH),
      .HIST_W   (GHIST_W)
  ) u_ghist (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_valid     (i_wr_valid),
      .i_wr_idx       (i_wr_idx),
      .i_wr_hist      (i_wr_ghist),
      .i_wr_step      (ghist_step(i_wr_pred)),
      .i_s2_override  (i_s2_override),
      .i_s2_step      (ghist_step(i_s2_pred)),
      .i_s3_cut       (i_s3_cut),
      .i_s3_idx       (i_s3_idx),
      .i_s3_step      (ghist_step(i_s3_pred)),
      .i_restart_valid(i_restart_valid),
      .i_redirect_idx (i_redirect_idx),
      .i_pd_idx       (i_pd_idx),
      .i_pd_sel       (restore_pd),
      .i_restart_step (ghist_step(restore_pred)),
      .o_restart_hist (o_ghist)
  );

  knp_ftq_hist #(
      .FTQ_DEPTH(FTQ_DEPTH),
      .HIST_W   (PHIST_W)
  ) u_phist (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_valid     (i_wr_valid),
      .i_wr_idx       (i_wr_idx),
      .i_wr_hist      (i_wr_phist),
      .i_wr_step      (phist_step(i_wr_pred)),
      .i_s2_override  (i_s2_override),
      .i_s2_step      (phist_step(i_s2_pred)),
      .i_s3_cut       (i_s3_cut),
      .i_s3_idx       (i_s3_idx),
      .i_s3_step      (phist_step(i_s3_pred)),
      .i_restart_valid(i_restart_valid),
      .i_redirect_idx (i_redirect_idx),
      .i_pd_idx       (i_pd_idx),
      .i_pd_sel       (restore_pd),
      .i_restart_step (phist_step(restore_pred)),
      .o_restart_hist (o_phist)
  );

  // ras checkpoint, written when the block leaves s2 alive
  always_ff @(posedge i_clk) begin
    if (i_s2_live) ras_ckpt_r[i_s2_idx] <= i_s2_ras_ckpt;
  end

  assign o_ras_ckpt = ras_ckpt_r[restore_idx];

`ifndef FORMAL
  a_one_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restart_valid |-> (i_redirect_valid || restore_pd));
`endif

endmodule
