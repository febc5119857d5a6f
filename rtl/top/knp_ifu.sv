module knp_ifu
  import knp_pkg::*;
  import knp_uop_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic [XLEN-1:0]                     i_boot_addr,

    // back-end redirect
    input  logic                                i_redirect_valid,
    input  knp_redirect_t                       i_redirect,

    // commit records
    input  logic                                i_commit_valid,
    output logic                                o_commit_ready,
    input  knp_commit_t                         i_commit,

    // csr state
    input  knp_csr_t                            i_csr,

    // micro-op output
    output logic                                o_uop_valid,
    output logic [OUT_WIDTH-1:0]                o_uop_lane_valid,
    output knp_uop_out_t [OUT_WIDTH-1:0]        o_uop,
    input  logic                                i_uop_ready,

    // axi4 read master
    output logic                                o_axi_arvalid,
    input  logic                                i_axi_arready,
    output logic [AXI_ADDR_W-1:0]               o_axi_araddr,
    output logic [AXI_ID_W-1:0]                 o_axi_arid,
    output logic [7:0]                          o_axi_arlen,
    output logic [2:0]                          o_axi_arsize,
    output logic [1:0]                          o_axi_arburst,
    output logic [2:0]                          o_axi_arprot,
    input  logic                                i_axi_rvalid,
    output logic                                o_axi_rready,
    input  logic [AXI_DATA_W-1:0]               i_axi_rdata,
    input  logic [AXI_ID_W-1:0]                 i_axi_rid,
    input  logic [1:0]                          i_axi_rresp,
    input  logic                                i_axi_rlast,

    // page-table walker
    output logic                                o_ptw_req_valid,
    input  logic                                i_ptw_req_ready,
    output knp_ptw_req_t                        o_ptw_req,
    input  logic                                i_ptw_resp_valid,
    input  knp_ptw_resp_t                       i_ptw_resp,

    // apb
    input  logic                                i_apb_psel,
    input  logic                                i_apb_penable,
    input  logic                                i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0]               i_apb_paddr,
    input  logic [APB_DATA_W-1:0]               i_apb_pwdata,
    output logic [APB_DATA_W-1:0]               o_apb_prdata,
    output logic                                o_apb_pready,
    output logic                                o_apb_pslverr
);

endmodule
