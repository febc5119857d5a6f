module knp_uc
  import knp_pkg::*;
  import knp_uop_pkg::*;
#(
    parameter int unsigned SETS  = 64,
    parameter int unsigned WAYS  = 8,
    parameter int unsigned SLOTS = 8
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input knp_csr_t i_csr,
    input logic     i_enable,

    // fetch requests
    input  logic           i_fetch_valid,
    input  knp_fetch_req_t i_fetch,
    output logic           o_fetch_ready,
    input  knp_flush_t     i_flush,

    // prediction of the block in c2
    output knp_ftq_ptr_t o_pred_rd_ptr,
    input  knp_pred_t    i_pred_rd,
    input  logic         i_s2_valid,
    input  knp_ftq_ptr_t i_s2_ptr,
    input  knp_pred_t    i_s2_pred,

    output logic [FTQ_DEPTH-1:0] o_served,

    // override at a hit
    output logic             o_redirect_valid,
    output knp_pd_redirect_t o_redirect,

    // stream into the queue
    output logic                    o_valid,
    output logic     [UC_WIDTH-1:0] o_lane_valid,
    output knp_uop_t [UC_WIDTH-1:0] o_uop,
    output logic                    o_last,
    input  logic                    i_ready,

    // decoder stream
    input logic                     i_dec_valid,
    input logic     [DEC_WIDTH-1:0] i_dec_lane_valid,
    input knp_uop_t [DEC_WIDTH-1:0] i_dec_uop,
    input logic                     i_dec_last,
    input logic                     i_dec_ready,

    // blocks at the aligner input
    input logic           i_blk_valid,
    input knp_fetch_blk_t i_blk,
    input logic           i_blk_ready,

    // invalidation
    input logic              i_fence_i,
    input logic              i_flush_all,
    input logic              i_sfence_valid,
    input logic              i_sfence_asid_valid,
    input logic [ASID_W-1:0] i_sfence_asid,
    input logic              i_evict_valid,
    input logic [       7:0] i_evict_set,
    input logic [       1:0] i_evict_way,

    // events and monitors
    output logic         o_miss,
    output logic         o_line_wr_valid,
    output knp_uc_line_t o_line_wr
);

  assign o_fetch_ready = i_rst_n;
  assign o_pred_rd_ptr = '0;
  assign o_served = '0;
  assign o_redirect_valid = 1'b0;
  assign o_redirect = '0;
  assign o_valid = 1'b0;
  assign o_lane_valid = '0;
  assign o_uop = '0;
  assign o_last = 1'b0;
  assign o_miss = 1'b0;
  assign o_line_wr_valid = 1'b0;
  assign o_line_wr = '0;

  logic unused;
  assign unused = ^{
    i_csr,
    i_enable,
    i_fetch_valid,
    i_fetch,
    i_flush,
    i_pred_rd,
    i_s2_valid,
    i_s2_ptr,
    i_s2_pred,
    i_ready,
    i_dec_valid,
    i_dec_lane_valid,
    i_dec_uop,
    i_dec_last,
    i_dec_ready,
    i_blk_valid,
    i_blk,
    i_blk_ready,
    i_fence_i,
    i_flush_all,
    i_sfence_valid,
    i_sfence_asid_valid,
    i_sfence_asid,
    i_evict_valid,
    i_evict_set,
    i_evict_way
  };

endmodule
