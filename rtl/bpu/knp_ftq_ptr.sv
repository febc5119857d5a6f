module knp_ftq_ptr
  import knp_pkg::*;
#(
    parameter  int unsigned FTQ_DEPTH = knp_pkg::FTQ_DEPTH,
    localparam int unsigned FTQ_IDX_W = $clog2(FTQ_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // pointer registers
    input knp_ftq_ptr_t i_wr_ptr,
    input knp_ftq_ptr_t i_fetch_ptr,
    input knp_ftq_ptr_t i_commit_ptr,
    input knp_ftq_ptr_t i_final_ptr,

    // cuts, in order of priority
    input logic         i_restart,
    input knp_ftq_ptr_t i_restart_ptr,
    input logic         i_trim_fail,
    input knp_ftq_ptr_t i_trim_ptr,
    input logic         i_s3_cut,
    input logic         i_s3_trim,
    input knp_ftq_ptr_t i_s3_ptr,

    // moves without a cut
    input logic i_wr_valid,
    input logic i_fetch_fire,
    input logic i_s3_valid,
    input logic i_commit_fire,

    // final pointer of the micro-op queue
    input logic i_pd_live,
    input logic i_s3_full,

    // room for the block leaving s0
    input logic                         i_redirect_valid,
    input logic         [FTQ_IDX_W-1:0] i_redirect_idx,
    input logic                         i_pd_valid,
    input knp_ftq_ptr_t                 i_pd_ptr,

    output knp_ftq_ptr_t o_wr_ptr_nxt,
    output knp_ftq_ptr_t o_fetch_ptr_nxt,
    output knp_ftq_ptr_t o_commit_ptr_nxt,
    output knp_ftq_ptr_t o_final_ptr_nxt,
    output knp_ftq_ptr_t o_queue_final_nxt,
    output logic         o_room,
    output logic         o_room_redirect,

    // prefetch pointer, from the fetch pointer to the write pointer and back to fetch on a cut
    input  logic         i_cut,
    input  logic         i_pf_fire,
    output knp_ftq_ptr_t o_pf_base
);

  // all entries are used, as two extra pointer bits let ptr_younger read a distance of 32 correctly
  localparam int unsigned FTQ_USABLE = FTQ_DEPTH;

  logic         [FTQ_IDX_W-1:0] commit_last_idx;
  logic                         room_pd;
  logic                         room_seq;
  knp_ftq_ptr_t                 occupancy_nxt;
  knp_ftq_ptr_t                 pf_ptr_r;

  always_comb begin
    if (i_restart) begin
      o_wr_ptr_nxt = i_restart_ptr + 1'b1;
      o_fetch_ptr_nxt = i_restart_ptr + 1'b1;
      o_final_ptr_nxt = i_restart_ptr + 1'b1;
    end else if (i_trim_fail) begin
      o_wr_ptr_nxt = i_trim_ptr + 1'b1;
      o_fetch_ptr_nxt = i_trim_ptr + 1'b1;
      o_final_ptr_nxt = i_trim_ptr + 1'b1;
    end else if (i_s3_cut) begin
      o_wr_ptr_nxt = i_s3_ptr + 1'b1;
      if (i_s3_trim) o_fetch_ptr_nxt = i_s3_ptr + 1'b1;
      else o_fetch_ptr_nxt = i_fetch_ptr + FTQ_PTR_W'(i_fetch_fire);
      o_final_ptr_nxt = i_s3_ptr + 1'b1;
    end else begin
      o_wr_ptr_nxt = i_wr_ptr + FTQ_PTR_W'(i_wr_valid);
      o_fetch_ptr_nxt = i_fetch_ptr + FTQ_PTR_W'(i_fetch_fire);
      o_final_ptr_nxt = i_s3_valid ? i_s3_ptr + 1'b1 : i_final_ptr;
    end
    o_commit_ptr_nxt = i_commit_ptr + FTQ_PTR_W'(i_commit_fire);
  end

  // The queue drops everything under a back-end redirect and ignores the final pointer then, so
  // its copy leaves the redirect out. It takes the predecode override and the s3 block without
  // the redirect gates, which the bpu would otherwise pass back into the queue's output head.
  always_comb begin
    if (i_pd_live) o_queue_final_nxt = i_pd_ptr + 1'b1;
    else if (i_trim_fail) o_queue_final_nxt = i_trim_ptr + 1'b1;
    else if (i_s3_full) o_queue_final_nxt = i_s3_ptr + 1'b1;
    else o_queue_final_nxt = i_final_ptr;
  end

  // the block in s1 counts as written even if s2 squashes it, which keeps the l1 compare out of
  // the s0 enable at the cost of one entry in that cycle
  assign room_seq = (FTQ_PTR_W'(i_wr_ptr + 1'b1 - i_commit_ptr) < FTQ_PTR_W'(FTQ_USABLE));
  assign room_pd = (FTQ_PTR_W'(i_pd_ptr + 1'b1 - i_commit_ptr) < FTQ_PTR_W'(FTQ_USABLE));

  // A back-end redirect leaves no room only when it names the entry before the commit pointer.
  // That is compared at the port index to keep the pointer adder out of the s0 enable.
  assign commit_last_idx = i_commit_ptr[FTQ_IDX_W-1:0] - 1'b1;
  assign o_room_redirect = (i_redirect_idx != commit_last_idx);
  assign o_room = i_redirect_valid ? o_room_redirect : (i_pd_valid ? room_pd : room_seq);

  assign o_pf_base = ptr_younger(i_fetch_ptr, pf_ptr_r) ? i_fetch_ptr : pf_ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pf_ptr_r <= '0;
    else if (i_cut) pf_ptr_r <= o_fetch_ptr_nxt;
    else pf_ptr_r <= o_pf_base + FTQ_PTR_W'(i_pf_fire);
  end

  function automatic logic ptr_le(knp_ftq_ptr_t a, knp_ftq_ptr_t b);
    return !ptr_younger(a, b);
  endfunction

  // checked by assertions only
  assign occupancy_nxt = (i_restart ? i_restart_ptr : i_wr_ptr) + 1'b1 - i_commit_ptr;

`ifndef FORMAL
  a_pointer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ptr_le(
      i_commit_ptr, i_fetch_ptr
  ) && ptr_le(
      i_fetch_ptr, i_wr_ptr
  ) && ptr_le(
      i_final_ptr, i_wr_ptr
  ) && ptr_le(
      i_commit_ptr, i_final_ptr
  ));

  a_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      FTQ_PTR_W'(i_wr_ptr - i_commit_ptr) <= FTQ_PTR_W'(FTQ_USABLE));

  a_write_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid |-> (FTQ_PTR_W'(i_wr_ptr - i_commit_ptr) < FTQ_PTR_W'(FTQ_USABLE)));

  a_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_room == (occupancy_nxt < FTQ_PTR_W'(FTQ_USABLE)));

  a_queue_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_redirect_valid |-> (o_queue_final_nxt == o_final_ptr_nxt));
`endif

endmodule
