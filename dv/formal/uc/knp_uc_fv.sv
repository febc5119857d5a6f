module knp_uc_fv
  import knp_pkg::*;
  import knp_uop_pkg::*;
#(
    parameter int unsigned SETS  = 4,
    parameter int unsigned WAYS  = 3,
    parameter int unsigned SLOTS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // free choices of the environment
    input logic                           i_capture,
    input logic [1:0] i_way,
    input logic           [          1:0] i_priv,
    input logic           [          3:0] i_mode,
    input logic           [   ASID_W-1:0] i_asid,
    input logic                           i_enable,
    input logic                           i_fetch_valid,
    input knp_vaddr_t                     i_fetch_start,
    input knp_flush_t                     i_flush,
    input knp_pred_t                      i_pred_rd,
    input logic                           i_s2_valid,
    input knp_ftq_ptr_t                   i_s2_ptr,
    input knp_pred_t                      i_s2_pred,
    input logic                           i_ready,
    input logic                           i_dec_valid,
    input logic           [DEC_WIDTH-1:0] i_dec_lane_valid,
    input knp_uop_t       [DEC_WIDTH-1:0] i_dec_uop,
    input logic                           i_dec_last,
    input logic                           i_dec_ready,
    input logic                           i_blk_valid,
    input knp_fetch_blk_t                 i_blk,
    input logic                           i_blk_ready,
    input logic                           i_fence_i,
    input logic                           i_flush_all,
    input logic                           i_sfence_valid,
    input logic                           i_sfence_asid_valid,
    input logic           [   ASID_W-1:0] i_sfence_asid,
    input logic                           i_evict_valid,
    input logic           [          7:0] i_evict_set,
    input logic           [          1:0] i_evict_way
);

  // the i-cache places every line in one way chosen at reset, so the source way of a line is
  // known even when the decoder stream and the aligner input disagree on the block
  logic [1:0] way_r;

  // fetch starts vary in VA[15:1] under high bits fixed at reset, and the aligner input and the
  // decoder stream carry the start that the ftq fetched for their pointer
  localparam int unsigned LOW_W = 15;
  logic [VA_W-1:LOW_W+1] high_r;
  logic [LOW_W:1] start_r[FTQ_DEPTH];
  knp_uop_t [DEC_WIDTH-1:0] dec_uop;

  knp_csr_t                         csr;
  knp_fetch_req_t                   fetch;
  knp_fetch_blk_t                   blk;
  logic                             fetch_ready;
  knp_ftq_ptr_t                     fetch_ptr_r;
  knp_csr_t                         csr_r;
  knp_ftq_ptr_t                     pred_rd_ptr;
  logic             [FTQ_DEPTH-1:0] served;
  logic                             redirect_valid;
  knp_pd_redirect_t                 redirect;
  logic                             out_valid;
  logic             [ UC_WIDTH-1:0] out_lane_valid;
  knp_uop_t         [ UC_WIDTH-1:0] out_uop;
  logic                             out_last;
  logic                             miss;
  logic                             line_wr_valid;
  knp_uc_line_t                     line_wr;
  logic                             check_ok;
  logic                             check_have;
  logic                             check_dead;
  logic                             check_pending;

  always_comb begin
    csr = '0;
    csr.priv = i_priv;
    csr.satp_mode = i_mode;
    csr.asid = i_asid;
    fetch.ptr = fetch_ptr_r;
    fetch.start = {high_r, i_fetch_start[LOW_W:1], 1'b0};
    fetch.bad = 1'b0;
    blk = i_blk;
    blk.start = {high_r, start_r[i_blk.ptr[FTQ_IDX_W-1:0]], 1'b0};
    for (int unsigned k = 0; k < DEC_WIDTH; k++) begin
      dec_uop[k] = i_dec_uop[k];
      dec_uop[k].ptr = i_dec_uop[0].ptr;
      dec_uop[k].pc = {high_r, start_r[i_dec_uop[0].ptr[FTQ_IDX_W-1:0]], 1'b0} +
          knp_vaddr_t'(2 * (32'(i_dec_uop[k].ofs) - 32'(i_dec_uop[k].op.npar)));
    end
    blk.way[0] = way_r;
    blk.way[1] = way_r;
  end

  // the proof elaborates the cache on its own at the small sizes, without its concurrent
  // assertions, which Yosys cannot read, so the instance here carries no parameters
`ifdef FORMAL
  knp_uc u_dut (
`else
  knp_uc #(
      .SETS (SETS),
      .WAYS (WAYS),
      .SLOTS(SLOTS)
  ) u_dut (
`endif
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_csr              (csr),
      .i_enable           (i_enable),
      .i_fetch_valid      (i_fetch_valid),
      .i_fetch            (fetch),
      .o_fetch_ready      (fetch_ready),
      .i_flush            (i_flush),
      .o_pred_rd_ptr      (pred_rd_ptr),
      .i_pred_rd          (i_pred_rd),
      .i_s2_valid         (i_s2_valid),
      .i_s2_ptr           (i_s2_ptr),
      .i_s2_pred          (i_s2_pred),
      .o_served           (served),
      .o_redirect_valid   (redirect_valid),
      .o_redirect         (redirect),
      .o_valid            (out_valid),
      .o_lane_valid       (out_lane_valid),
      .o_uop              (out_uop),
      .o_last             (out_last),
      .i_ready            (i_ready),
      .i_dec_valid        (i_dec_valid),
      .i_dec_lane_valid   (i_dec_lane_valid),
      .i_dec_uop          (dec_uop),
      .i_dec_last         (i_dec_last),
      .i_dec_ready        (i_dec_ready),
      .i_blk_valid        (i_blk_valid),
      .i_blk              (blk),
      .i_blk_ready        (i_blk_ready),
      .i_fence_i          (i_fence_i),
      .i_flush_all        (i_flush_all),
      .i_sfence_valid     (i_sfence_valid),
      .i_sfence_asid_valid(i_sfence_asid_valid),
      .i_sfence_asid      (i_sfence_asid),
      .i_evict_valid      (i_evict_valid),
      .i_evict_set        (i_evict_set),
      .i_evict_way        (i_evict_way),
      .o_miss             (miss),
      .o_line_wr_valid    (line_wr_valid),
      .o_line_wr          (line_wr)
  );

  knp_uc_inval_check u_check (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_capture          (i_capture),
      .i_line_way         (way_r),
      .i_csr              (csr),
      .i_fetch_fire       (i_fetch_valid && fetch_ready),
      .i_fetch            (fetch),
      .i_served           (served),
      .i_line_wr_valid    (line_wr_valid),
      .i_line_wr          (line_wr),
      .i_fence_i          (i_fence_i),
      .i_flush_all        (i_flush_all),
      .i_sfence_valid     (i_sfence_valid),
      .i_sfence_asid_valid(i_sfence_asid_valid),
      .i_sfence_asid      (i_sfence_asid),
      .i_evict_valid      (i_evict_valid),
      .i_evict_set        (i_evict_set),
      .i_evict_way        (i_evict_way),
      .o_ok               (check_ok),
      .o_have             (check_have),
      .o_dead             (check_dead),
      .o_pending          (check_pending)
  );

  // fetch pointer of the ftq, moved back by flushes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_ptr_r <= '0;
      way_r <= i_way;
      high_r <= i_fetch_start[VA_W-1:LOW_W+1];
      csr_r <= '0;
    end else begin
      csr_r <= csr;
      if (i_flush.valid && (i_flush.all || ptr_younger(fetch_ptr_r, i_flush.ptr + 1'b1)))
        fetch_ptr_r <= i_flush.ptr + 1'b1;
      else if (i_fetch_valid && fetch_ready) fetch_ptr_r <= fetch_ptr_r + 1'b1;
      if (i_fetch_valid && fetch_ready)
        start_r[fetch_ptr_r[FTQ_IDX_W-1:0]] <= i_fetch_start[LOW_W:1];
    end
  end

`ifdef FORMAL
  // the solver starts in reset
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r)
      assume (!i_rst_n);
      else assume (i_rst_n);
    assume (!(i_fetch_valid && i_flush.valid));
    assume (!i_fence_i || (i_flush.valid && i_flush.all));
    assume (!i_sfence_valid || (i_flush.valid && i_flush.all));
    assume (!(i_fence_i && i_sfence_valid));
    if (!first_r && csr != csr_r) assume (i_flush.valid && i_flush.all);
  end

  // the property is reached: a followed line is hit, killed, and looked up again
  always_comb begin
    if (i_rst_n) begin
      cover (check_have && i_fetch_valid && fetch_ready && !check_dead);
      cover (check_pending);
      cover (check_have && check_dead && line_wr_valid);
    end
  end
`endif

endmodule
