module knp_itlb
  import knp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input knp_csr_t i_csr,

    // lookup: answer one cycle after the request
    input  logic          i_req_valid,
    input  knp_tlb_req_t  i_req,
    output knp_tlb_resp_t o_resp,
    // the c2 lookup belongs to a live demand block, so a miss may start a walk
    input  logic          i_walk_ok,

    // page-table walker
    output logic          o_ptw_req_valid,
    input  logic          i_ptw_req_ready,
    output knp_ptw_req_t  o_ptw_req,
    input  logic          i_ptw_resp_valid,
    input  knp_ptw_resp_t i_ptw_resp,

    // sfence.vma
    input logic                    i_sfence_valid,
    input logic                    i_sfence_asid_valid,
    input logic       [ASID_W-1:0] i_sfence_asid,
    input logic                    i_sfence_addr_valid,
    input knp_vaddr_t              i_sfence_addr
);

  logic paged;
  logic resp_valid_r;
  knp_paddr_t paddr_r;
  knp_fault_e fault_r;

  // translation applies below m-mode in sv39 and sv48 only
  assign paged = (i_csr.priv != PRIV_M) && (i_csr.satp_mode != SATP_BARE);

  // paged mode reports a page fault for every access because the
  // translating path is not built
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_valid_r <= 1'b0;
      fault_r <= FAULT_NONE;
    end else begin
      resp_valid_r <= i_req_valid;
      if (i_req_valid) begin
        if (paged) fault_r <= FAULT_PAGE;
        else if (i_req.bad) fault_r <= FAULT_ACCESS;
        else fault_r <= FAULT_NONE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_req_valid) paddr_r <= i_req.vaddr;
  end

  assign o_resp.hit = resp_valid_r;
  assign o_resp.paddr = paddr_r;
  assign o_resp.fault = fault_r;

  assign o_ptw_req_valid = 1'b0;
  assign o_ptw_req = '0;

  /* verilator lint_off UNUSED */
  // walker and fence inputs belong to the translating path
  logic unused;
  assign unused = ^{
    i_csr.asid,
    i_csr.satp_ppn,
    i_csr.pmpcfg,
    i_csr.pmpaddr,
    i_walk_ok,
    i_ptw_req_ready,
    i_ptw_resp_valid,
    i_ptw_resp,
    i_sfence_valid,
    i_sfence_asid_valid,
    i_sfence_asid,
    i_sfence_addr_valid,
    i_sfence_addr
  };
  /* verilator lint_on UNUSED */

  a_no_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_ptw_req_valid);

endmodule
