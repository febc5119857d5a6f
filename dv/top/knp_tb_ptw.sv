module knp_tb_ptw
  import knp_pkg::*;
  import knp_tb_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_req_valid,
    output logic          o_req_ready,
    input  knp_ptw_req_t  i_req,
    output logic          o_resp_valid,
    output knp_ptw_resp_t o_resp
);

  localparam int unsigned PTE_BYTES = 8;
  logic busy;
  longint unsigned latency;
  longint unsigned resp_at;
  knp_ptw_resp_t resp_held;
  int unsigned walks;
  int unsigned leaf_walks[4];
  int unsigned fault_walks;

  initial begin
    walks = 0;
    leaf_walks = '{default: 0};
    fault_walks = 0;
    latency = plusarg_num("ptw_latency", 12);
  end

  // sv39 and sv48 walk over the memory image
  function automatic knp_ptw_resp_t walk(knp_ptw_req_t req);
    knp_ptw_resp_t resp;
    int levels;
    logic [63:0] table_addr;
    logic [63:0] pte;
    logic [8:0] index;

    resp = '0;
    levels = (req.mode == SATP_SV48) ? 4 : 3;
    table_addr = 64'(req.root_ppn) << 12;
    for (int level = levels - 1; level >= 0; level--) begin
      index = req.vpn[9*level+:9];
      if (!in_image(table_addr + 64'(index) * PTE_BYTES)) begin
        resp.access_fault = 1'b1;
        return resp;
      end
      pte = mem_read8(table_addr + 64'(index) * PTE_BYTES);
      if (!pte[0] || (!pte[1] && pte[2])) begin
        resp.page_fault = 1'b1;
        return resp;
      end
      if (pte[1] || pte[3]) begin
        // superpage ppn bits below the leaf level must be zero
        if (level > 0 && (pte[10+:27] & ((27'd1 << (9 * level)) - 27'd1)) != 27'd0) begin
          resp.page_fault = 1'b1;
          return resp;
        end
        resp.ppn = pte[53:10];
        resp.size = knp_page_e'(level);
        resp.r = pte[1];
        resp.w = pte[2];
        resp.x = pte[3];
        resp.u = pte[4];
        resp.g = pte[5];
        resp.a = pte[6];
        resp.d = pte[7];
        return resp;
      end
      table_addr = {pte[53:10], 12'h000};
    end
    resp.page_fault = 1'b1;
    return resp;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy = 1'b0;
      o_req_ready <= 1'b0;
      o_resp_valid <= 1'b0;
      o_resp <= '0;
    end else begin
      o_resp_valid <= 1'b0;
      if (i_req_valid && o_req_ready) begin
        if (busy) tb_fail("walker request while a walk is outstanding");
        busy = 1'b1;
        resp_at = cycle + latency;
        resp_held = walk(i_req);
        walks++;
        if (resp_held.page_fault || resp_held.access_fault) fault_walks++;
        else leaf_walks[resp_held.size]++;
        if ($test$plusargs("verbose"))
          $display(
              "walk %0d: vpn %h mode %0d root %h -> ppn %h size %0d xwr %b%b%b a %b pf %b af %b",
              cycle,
              i_req.vpn,
              i_req.mode,
              i_req.root_ppn,
              resp_held.ppn,
              resp_held.size,
              resp_held.x,
              resp_held.w,
              resp_held.r,
              resp_held.a,
              resp_held.page_fault,
              resp_held.access_fault
          );
      end
      if (busy && cycle >= resp_at) begin
        busy = 1'b0;
        o_resp_valid <= 1'b1;
        o_resp <= resp_held;
      end
      o_req_ready <= !busy;
    end
  end

endmodule
