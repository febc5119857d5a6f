module knp_ftq_commit
  import knp_pkg::*;
  import knp_perc_pkg::*;
  import knp_ind_pkg::*;
#(
    parameter  int unsigned FTQ_DEPTH = knp_pkg::FTQ_DEPTH,
    localparam int unsigned FTQ_IDX_W = $clog2(FTQ_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_paged,

    // back end
    input  logic        i_commit_valid,
    output logic        o_commit_ready,
    // the ftq index is checked by the queue
    /* verilator lint_off UNUSEDSIGNAL */
    input  knp_commit_t i_commit,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        o_commit_fire,

    // entry at the commit pointer, and the one after it that the files read ahead
    input logic      [FTQ_IDX_W-1:0] i_commit_idx,
    input logic      [FTQ_IDX_W-1:0] i_rd_idx,
    input logic                      i_perc_valid,
    input logic                      i_ind_wrong,
    input knp_pred_t                 i_check_pred,

    // writes of the commit-only fields
    input logic                            i_wr_valid,
    input logic           [ FTQ_IDX_W-1:0] i_wr_idx,
    input knp_vaddr_t                      i_wr_start,
    input knp_perc_idxs_t                  i_wr_perc_idx,
    input logic                            i_s2_valid,
    input logic                            i_s2_live,
    input logic           [ FTQ_IDX_W-1:0] i_s2_idx,
    input knp_btb_meta_t                   i_s2_meta,
    input knp_ind_meta_t                   i_s2_ind_meta,
    input knp_pred_t                       i_s2_pred,
    input logic                            i_s3_valid,
    input logic           [ FTQ_IDX_W-1:0] i_s3_idx,
    input knp_perc_sum_t  [PERC_BANKS-1:0] i_s3_sum,
    input logic                            i_pred_wr,
    input logic           [ FTQ_IDX_W-1:0] i_pred_wr_idx,
    input knp_pred_t                       i_pred_wr_data,
    input logic                            i_trim_wr,
    input logic           [ FTQ_IDX_W-1:0] i_trim_idx,
    input knp_pred_t                       i_trim_pred,

    // btb training
    output logic           o_btb_train_valid,
    output knp_btb_train_t o_btb_train,
    input  logic           i_btb_train_ready,

    // perceptron training
    output logic            o_perc_train_valid,
    output knp_perc_train_t o_perc_train,
    input  logic            i_perc_train_ready,

    // indirect training
    output logic           o_ind_train_valid,
    output knp_ind_train_t o_ind_train,
    input  logic           i_ind_train_ready,
    output logic           o_ind_train_drop
);

  knp_vaddr_t                      commit_start;
  knp_perc_idxs_t                  commit_perc_idx;
  knp_perc_sum_t  [PERC_BANKS-1:0] commit_sums;
  knp_btb_meta_t                   commit_meta;
  knp_ind_meta_t                   commit_ind_meta;
  knp_pred_t                       commit_pred;
  logic                            perc_train_ok;
  logic                            target_ok;
  logic                            ind_need;
  logic                            ind_free;
  logic                            ind_pend_r;
  knp_ind_train_t                  ind_req_r;

  // commit-only fields
  knp_ftq_meta #(
      .FTQ_DEPTH(FTQ_DEPTH)
  ) u_meta (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_rd_idx          (i_rd_idx),
      .i_commit_idx      (i_commit_idx),
      .o_commit_start    (commit_start),
      .o_commit_perc_idx (commit_perc_idx),
      .o_commit_meta     (commit_meta),
      .o_commit_ind_meta (commit_ind_meta),
      .o_commit_pred     (commit_pred),
      .o_commit_sums     (commit_sums),
      .i_wr_valid        (i_wr_valid),
      .i_wr_idx          (i_wr_idx),
      .i_wr_start        (i_wr_start),
      .i_wr_perc_idx     (i_wr_perc_idx),
      .i_s2_valid        (i_s2_valid),
      .i_s2_live         (i_s2_live),
      .i_s2_idx          (i_s2_idx),
      .i_s2_meta         (i_s2_meta),
      .i_s2_ind_meta     (i_s2_ind_meta),
      .i_s2_pred         (i_s2_pred),
      .i_s3_valid        (i_s3_valid),
      .i_s3_idx          (i_s3_idx),
      .i_s3_sum          (i_s3_sum),
      .i_pred_wr         (i_pred_wr),
      .i_pred_wr_idx     (i_pred_wr_idx),
      .i_pred_wr_data    (i_pred_wr_data),
      .i_trim_wr         (i_trim_wr),
      .i_trim_idx        (i_trim_idx),
      .i_trim_pred       (i_trim_pred),
      .i_commit_valid    (i_commit_valid),
      .i_check_pred      (i_check_pred),
      .i_check_sums_valid(i_perc_valid)
  );

  // The BTB takes every request and drops a change that finds its queue full. The perceptron does
  // the same except during its clear sweep, when a full queue holds the commit. An indirect request
  // that finds the register busy is dropped.
  assign perc_train_ok = i_commit.empty || i_perc_train_ready;
  assign o_commit_ready = i_rst_n && perc_train_ok;
  assign o_commit_fire = i_commit_valid && o_commit_ready;
  assign o_btb_train_valid = i_rst_n && i_commit_valid && !i_commit.empty && perc_train_ok;
  assign o_perc_train_valid = i_rst_n && i_commit_valid && !i_commit.empty && i_perc_valid;

  // the branches of the l1 slots that executed, as the bimodal counters see them
  always_comb begin
    o_perc_train.meta.valid = i_perc_valid;
    o_perc_train.meta.idx   = commit_perc_idx;
    o_perc_train.meta.sums  = commit_sums;
    for (int s = 0; s < PERC_BANKS; s++) begin
      o_perc_train.exec[s] = commit_meta.hit && commit_meta.slot_valid[s] &&
          (commit_meta.slot_cfi[s] == CFI_BRANCH) && (commit_meta.slot_ofs[s] <= i_commit.last_ofs);
      o_perc_train.taken[s] = i_commit.taken && (i_commit.taken_ofs == commit_meta.slot_ofs[s]);
      o_perc_train.col[s] = perc_col(commit_start[4:1], commit_meta.slot_ofs[s]);
      o_perc_train.bias_col[s] = perc_bias_col(commit_start[4:1], commit_meta.slot_ofs[s]);
      o_perc_train.hint[s] = commit_meta.slot_ctr[s][1];
    end
  end

  always_comb begin
    o_btb_train.start = commit_start;
    o_btb_train.meta = commit_meta;
    o_btb_train.pred = commit_pred;
    o_btb_train.taken = i_commit.taken;
    o_btb_train.taken_ofs = i_commit.taken_ofs;
    o_btb_train.cfi = i_commit.cfi;
    o_btb_train.target = i_commit.target[VA_W-1:0];
    o_btb_train.last_ofs = i_commit.last_ofs;
    o_btb_train.target_ok = target_ok;
  end

  always_comb begin
    if (i_paged)
      target_ok = (&i_commit.target[XLEN-1:VA_W-1]) || (i_commit.target[XLEN-1:VA_W-1] == '0);
    else target_ok = (i_commit.target[XLEN-1:VA_W] == '0);
  end

  // indirect training: a committed indirect jump or call that the table missed or that was
  // redirected as a mispredict
  assign ind_need = !i_commit.empty && i_commit.taken && (i_commit.cfi == CFI_JUMP_IND ||
                                                           i_commit.cfi == CFI_CALL_IND) &&
      (!commit_ind_meta.hit || i_ind_wrong);

  assign ind_free = !ind_pend_r || i_ind_train_ready;
  assign o_ind_train_drop = o_commit_fire && ind_need && !ind_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ind_pend_r <= 1'b0;
    end else if (o_commit_fire && ind_need && ind_free) begin
      ind_pend_r <= 1'b1;
    end else if (i_ind_train_ready) begin
      ind_pend_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_commit_fire && ind_need && ind_free) begin
      ind_req_r.meta <= commit_ind_meta;
      ind_req_r.mispredict <= i_ind_wrong;
      ind_req_r.target_ok <= target_ok;
      ind_req_r.target <= i_commit.target[VA_W-1:0];
    end
  end

  assign o_ind_train_valid = ind_pend_r;
  assign o_ind_train = ind_req_r;

`ifndef FORMAL
  a_perc_train_follows_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_perc_train_valid && i_perc_train_ready |-> o_commit_fire);

  a_train_follows_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_btb_train_valid && i_btb_train_ready |-> o_commit_fire);

  a_ind_train_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ind_train_valid && !i_ind_train_ready) |=> (o_ind_train_valid && $stable(
      o_ind_train
  )));

  a_ind_train_one_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_commit_fire && ind_need && !o_ind_train_drop) |-> (!ind_pend_r || i_ind_train_ready));

  // only the perceptron, in its clear sweep, may hold a commit
  a_commit_held_by_perc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_commit_valid && !o_commit_ready) |-> (!i_commit.empty && !i_perc_train_ready));

  a_btb_never_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_btb_train_valid |-> i_btb_train_ready);
`endif

endmodule
