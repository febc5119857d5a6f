module knp_ftq_override
  import knp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // overrides that squash the younger blocks
    input logic         i_pd_valid,
    input knp_ftq_ptr_t i_pd_ptr,
    input logic         i_s3_cut,

    // s3 override of a started block
    input logic         i_s3_trim,
    input knp_ftq_ptr_t i_s3_ptr,
    // only the end, direction and target of the new prediction are kept
    /* verilator lint_off UNUSEDSIGNAL */
    input knp_pred_t    i_s3_pred,
    /* verilator lint_on UNUSEDSIGNAL */

    // trim to the fetch units, a cycle late
    output logic      o_trim_valid,
    output knp_trim_t o_trim,

    // refusal from the fetch units, which a restart ends
    input  logic i_restart,
    input  logic i_trim_fail,
    output logic o_fail_any,
    output logic o_fail,

    // registered squash
    output knp_flush_t o_squash
);

  logic       trim_valid_r;
  knp_trim_t  trim_r;
  logic       trim_armed_r;
  knp_flush_t squash_nxt;
  knp_flush_t squash_r;

  // The trim reaches the fetch units a cycle later, from a register, so the perceptron sums stay
  // off their state.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) trim_valid_r <= 1'b0;
    else trim_valid_r <= i_s3_trim;
  end

  always_ff @(posedge i_clk) begin
    if (i_s3_trim) begin
      trim_r.ptr <= i_s3_ptr;
      trim_r.end_ofs <= i_s3_pred.end_ofs;
      trim_r.taken <= i_s3_pred.taken;
      trim_r.target <= i_s3_pred.target;
    end
  end

  assign o_trim_valid = trim_valid_r;
  assign o_trim = trim_r;

  // A taken end needs a conditional branch there, which only the fetch units can see. The failure
  // comes from their registers, a cycle after they decide, and acts like a predecode override of
  // the trimmed block back to its s2 prediction. A restart before it removes the block or replaces
  // its prediction, so it ends the wait.
  assign o_fail_any = trim_armed_r && i_trim_fail;
  assign o_fail = o_fail_any && !i_restart;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) trim_armed_r <= 1'b0;
    else if (i_s3_trim) trim_armed_r <= i_s3_pred.taken;
    else if (i_restart || o_fail_any) trim_armed_r <= 1'b0;
  end

  // The override squash (predecode or S3) reaches the fetch units one cycle late, from a register,
  // to keep the prediction compare out of their flush logic. Fetch is held off in the squash cycle
  // and in the cycle of a restart, so no block written after the squash meets it. An S3 override
  // does not hold fetch, to keep the perceptron sums out of the fetch units, and the squash also
  // covers a block that fetch takes in that cycle. An S2 override needs no squash, because its
  // block is the youngest one written.
  always_comb begin
    squash_nxt = '0;
    if (i_pd_valid) begin
      squash_nxt.valid = 1'b1;
      squash_nxt.ptr   = i_pd_ptr;
    end else if (o_fail) begin
      squash_nxt.valid = 1'b1;
      squash_nxt.ptr   = trim_r.ptr;
    end else if (i_s3_cut) begin
      squash_nxt.valid = 1'b1;
      squash_nxt.ptr   = i_s3_ptr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) squash_r <= '0;
    else squash_r <= squash_nxt;
  end

  assign o_squash = squash_r;

`ifndef FORMAL
  a_squash_not_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !squash_r.all);

  a_fail_after_taken_trim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fail_any |-> trim_r.taken);

`endif

endmodule
