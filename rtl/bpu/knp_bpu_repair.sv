module knp_bpu_repair
  import knp_pkg::*;
  import knp_ind_pkg::*;
  import knp_bpu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // back-end redirect or predecode override
    input logic          i_restart_valid,
    input logic          i_restart_redirect,
    input knp_ras_ckpt_t i_restart_ras_ckpt,
    input knp_pred_t     i_restart_pred,
    input knp_vaddr_t    i_restart_start,
    input knp_ras_ckpt_t i_pd_restart_ras,
    input knp_pred_t     i_pd_restart_pred,
    input knp_vaddr_t    i_pd_restart_start,

    // refused trim
    input logic          i_trim_fail,
    input knp_ras_ckpt_t i_trim_ras_ckpt,
    input knp_pred_t     i_trim_pred,
    input knp_vaddr_t    i_trim_start,

    // s3 override
    input logic          i_s3_override,
    input knp_ras_ckpt_t i_s3_ras_ckpt,
    input knp_pred_t     i_s3_pred,
    input knp_vaddr_t    i_s3_start,

    // push of the block leaving s2
    input logic i_ras_push,

    output logic          o_restore,
    output knp_ras_ckpt_t o_restore_ckpt,
    output logic          o_restore_push,
    output logic          o_restore_pop,
    output knp_vaddr_t    o_restore_addr,
    output logic          o_restore_undo
);

  logic          restore_r;
  knp_ras_ckpt_t restore_ckpt_r;
  logic          restore_push_r;
  logic          restore_pop_r;
  knp_vaddr_t    restore_addr_r;
  logic          restore_undo_r;
  logic          s3_push_r;
  logic          restore_nxt;
  knp_ras_ckpt_t restore_ckpt_nxt;
  knp_pred_t     restore_pred;
  knp_vaddr_t    restore_start;

  // checkpoint of the restarting block, then its own push or pop
  always_comb begin
    restore_nxt = i_restart_valid || i_trim_fail || i_s3_override;
    if (i_restart_valid && i_restart_redirect) begin
      restore_ckpt_nxt = i_restart_ras_ckpt;
      restore_pred = i_restart_pred;
      restore_start = i_restart_start;
    end else if (i_restart_valid) begin
      restore_ckpt_nxt = i_pd_restart_ras;
      restore_pred = i_pd_restart_pred;
      restore_start = i_pd_restart_start;
    end else if (i_trim_fail) begin
      restore_ckpt_nxt = i_trim_ras_ckpt;
      restore_pred = i_trim_pred;
      restore_start = i_trim_start;
    end else begin
      restore_ckpt_nxt = i_s3_ras_ckpt;
      restore_pred = i_s3_pred;
      restore_start = i_s3_start;
    end
  end

  // the blocks in s2 and s3 are squashed in the cycle after a restart, so the repair can wait a
  // cycle and keep the redirect input off the ras flops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) restore_r <= 1'b0;
    else restore_r <= restore_nxt;
  end

  always_ff @(posedge i_clk) begin
    s3_push_r <= i_ras_push;
    restore_ckpt_r <= restore_ckpt_nxt;
    restore_push_r <= is_call(restore_pred);
    restore_pop_r <= is_return(restore_pred);
    restore_addr_r <= return_addr(restore_start, restore_pred);
    restore_undo_r <= !i_restart_valid && !i_trim_fail && s3_push_r;
  end

  assign o_restore = restore_r;
  assign o_restore_ckpt = restore_ckpt_r;
  assign o_restore_push = restore_r && restore_push_r;
  assign o_restore_pop = restore_r && restore_pop_r;
  assign o_restore_addr = restore_addr_r;
  assign o_restore_undo = restore_r && restore_undo_r;

  a_restore_one_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      restore_r |-> !(restore_push_r && restore_pop_r));

endmodule
