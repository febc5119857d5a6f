module knp_ftq_state
  import knp_pkg::*;
#(
    parameter  int unsigned FTQ_DEPTH = knp_pkg::FTQ_DEPTH,
    localparam int unsigned FTQ_IDX_W = $clog2(FTQ_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // cut after an entry, which drops every younger one
    input logic         i_cut,
    input knp_ftq_ptr_t i_cut_ptr,
    input knp_ftq_ptr_t i_wr_ptr,

    // s1 write, fetch, final prediction, restart and commit
    input logic                 i_wr_take,
    input logic                 i_wr_valid,
    input logic [FTQ_IDX_W-1:0] i_wr_idx,
    input logic                 i_bypass,
    input logic                 i_fetch_fire,
    input logic [FTQ_IDX_W-1:0] i_fetch_idx,
    input logic                 i_s3_valid,
    input logic [FTQ_IDX_W-1:0] i_s3_idx,
    input logic                 i_restart,
    input logic [FTQ_IDX_W-1:0] i_restart_idx,
    input logic                 i_commit_fire,
    input logic [FTQ_IDX_W-1:0] i_commit_idx,

    // back-end redirect of an indirect jump or call as a mispredict
    input logic                 i_ind_wrong,
    input logic [FTQ_IDX_W-1:0] i_redirect_idx,

    output logic [FTQ_DEPTH-1:0] o_written,
    output logic [FTQ_DEPTH-1:0] o_final,
    output logic [FTQ_DEPTH-1:0] o_fetched,
    output logic [FTQ_DEPTH-1:0] o_ind_wrong
);

  logic [FTQ_IDX_W-1:0] cut_idx;
  logic [FTQ_DEPTH-1:0] drop;
  logic [FTQ_DEPTH-1:0] written_r;
  logic [FTQ_DEPTH-1:0] final_r;
  logic [FTQ_DEPTH-1:0] fetched_r;
  logic [FTQ_DEPTH-1:0] ind_wrong_r;
  logic [FTQ_DEPTH-1:0] written_nxt;
  logic [FTQ_DEPTH-1:0] final_nxt;
  logic [FTQ_DEPTH-1:0] fetched_nxt;
  logic [FTQ_DEPTH-1:0] ind_wrong_nxt;

  // entries younger than the restarting one
  assign cut_idx = i_cut_ptr[FTQ_IDX_W-1:0];
  always_comb begin
    for (int i = 0; i < FTQ_DEPTH; i++) begin
      drop[i] = i_cut &&
          (FTQ_IDX_W'(i - cut_idx) != '0) &&
          (FTQ_PTR_W'(FTQ_IDX_W'(i - cut_idx)) < FTQ_PTR_W'(i_wr_ptr - i_cut_ptr));
    end
  end

  // written, final and fetch started
  always_comb begin
    written_nxt = written_r & ~drop;
    final_nxt   = final_r;
    fetched_nxt = fetched_r;
    if (i_wr_take) begin
      written_nxt[i_wr_idx] = 1'b1;
      final_nxt[i_wr_idx]   = 1'b0;
      fetched_nxt[i_wr_idx] = i_bypass && i_fetch_fire;
    end
    if (i_fetch_fire && !i_bypass) fetched_nxt[i_fetch_idx] = 1'b1;
    if (i_s3_valid) final_nxt[i_s3_idx] = 1'b1;
    if (i_restart) final_nxt[i_restart_idx] = 1'b1;
    if (i_commit_fire) written_nxt[i_commit_idx] = 1'b0;
  end

  // an indirect jump or call redirected as a mispredict is trained at commit even on a hit
  always_comb begin
    ind_wrong_nxt = ind_wrong_r;
    if (i_wr_valid) ind_wrong_nxt[i_wr_idx] = 1'b0;
    if (i_ind_wrong) ind_wrong_nxt[i_redirect_idx] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
      final_r <= '0;
      fetched_r <= '0;
      ind_wrong_r <= '0;
    end else begin
      written_r <= written_nxt;
      final_r <= final_nxt;
      fetched_r <= fetched_nxt;
      ind_wrong_r <= ind_wrong_nxt;
    end
  end

  assign o_written = written_r;
  assign o_final = final_r;
  assign o_fetched = fetched_r;
  assign o_ind_wrong = ind_wrong_r;

`ifndef FORMAL
  a_drop_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (drop & ~written_r) == '0);
`endif

endmodule
