`timescale 1ns / 10ps

// Icarus does not elaborate the packages, so the port widths of knp_ifu are
// given here. The build fails on a port width that differs from the netlist.
module tb_ifu_gate;
  localparam int unsigned XLEN = 64;
  localparam int unsigned OUT_WIDTH = 8;
  localparam int unsigned REDIRECT_W = 164;
  localparam int unsigned COMMIT_W = 84;
  localparam int unsigned CSR_W = 1058;
  localparam int unsigned UOP_W = 221;
  localparam int unsigned PTW_REQ_W = 100;
  localparam int unsigned PTW_RESP_W = 55;
  localparam int unsigned AXI_ADDR_W = 48;
  localparam int unsigned AXI_ID_W = 3;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  localparam int unsigned RESET_CYCLES = 6;
  localparam logic [XLEN-1:0] BOOT_ADDR = 64'h8000_0000;
  localparam logic [1:0] PRIV_M = 2'b11;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_reset_check = 1'b0;
  logic out_of_reset_check = 1'b0;
  int unsigned errors = 0;
  int unsigned cycles_checked = 0;
  int unsigned ar_accepted = 0;
  int unsigned ptw_accepted = 0;
  int unsigned check_cycles;

  always #5 clk = !clk;

  // inputs idle, partners always ready
  logic [CSR_W-1:0] csr;
  logic uop_valid;
  logic [OUT_WIDTH-1:0] uop_lane_valid;
  logic [OUT_WIDTH*UOP_W-1:0] uop;
  logic commit_ready;
  logic axi_arvalid;
  logic [AXI_ADDR_W-1:0] axi_araddr;
  logic [AXI_ID_W-1:0] axi_arid;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic [2:0] axi_arprot;
  logic axi_rready;
  logic ptw_req_valid;
  logic [PTW_REQ_W-1:0] ptw_req;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;

  // privilege is the top field of the csr state
  assign csr = {PRIV_M, (CSR_W - 2)'(0)};

  knp_ifu dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_boot_addr(BOOT_ADDR),
      .i_redirect_valid(1'b0),
      .i_redirect(REDIRECT_W'(0)),
      .i_commit_valid(1'b0),
      .o_commit_ready(commit_ready),
      .i_commit(COMMIT_W'(0)),
      .i_csr(csr),
      .o_uop_valid(uop_valid),
      .o_uop_lane_valid(uop_lane_valid),
      .o_uop(uop),
      .i_uop_ready(1'b1),
      .o_axi_arvalid(axi_arvalid),
      .i_axi_arready(1'b1),
      .o_axi_araddr(axi_araddr),
      .o_axi_arid(axi_arid),
      .o_axi_arlen(axi_arlen),
      .o_axi_arsize(axi_arsize),
      .o_axi_arburst(axi_arburst),
      .o_axi_arprot(axi_arprot),
      .i_axi_rvalid(1'b0),
      .o_axi_rready(axi_rready),
      .i_axi_rdata(AXI_DATA_W'(0)),
      .i_axi_rid(AXI_ID_W'(0)),
      .i_axi_rresp(2'b00),
      .i_axi_rlast(1'b0),
      .o_ptw_req_valid(ptw_req_valid),
      .i_ptw_req_ready(1'b1),
      .o_ptw_req(ptw_req),
      .i_ptw_resp_valid(1'b0),
      .i_ptw_resp(PTW_RESP_W'(0)),
      .i_apb_psel(1'b0),
      .i_apb_penable(1'b0),
      .i_apb_pwrite(1'b0),
      .i_apb_paddr(APB_ADDR_W'(0)),
      .i_apb_pwdata(APB_DATA_W'(0)),
      .o_apb_prdata(apb_prdata),
      .o_apb_pready(apb_pready),
      .o_apb_pslverr(apb_pslverr)
  );

  // control outputs
  wire [OUT_WIDTH+7:0] control = {
    uop_valid,
    uop_lane_valid,
    commit_ready,
    axi_arvalid,
    axi_rready,
    ptw_req_valid,
    apb_pready,
    apb_pslverr
  };

  // Outputs are sampled before the falling edge, so that a value that
  // settles late after the rising edge is seen as it is.
  always @(negedge clk) begin
    if (in_reset_check) begin
      if (^control === 1'bx) begin
        $display("FAIL ifu_gate: control output unknown in reset at %0t: %b", $time, control);
        errors++;
      end else if ({uop_valid, axi_arvalid, ptw_req_valid, axi_rready, commit_ready, apb_pready}
                   != '0) begin
        $display("FAIL ifu_gate: valid or ready in reset at %0t: %b", $time, control);
        errors++;
      end
    end

    if (out_of_reset_check) begin
      cycles_checked++;
      if (^control === 1'bx) begin
        $display("FAIL ifu_gate: control output unknown %0d cycles after reset: %b",
                 cycles_checked, control);
        errors++;
      end
      if (axi_arvalid === 1'b1) begin
        ar_accepted++;
        if (^{axi_araddr, axi_arid, axi_arlen, axi_arsize, axi_arburst, axi_arprot} === 1'bx) begin
          $display("FAIL ifu_gate: read address unknown with arvalid: %h id %h len %h", axi_araddr,
                   axi_arid, axi_arlen);
          errors++;
        end
      end
      if (ptw_req_valid === 1'b1) begin
        ptw_accepted++;
        if (^ptw_req === 1'bx) begin
          $display("FAIL ifu_gate: walker request unknown with its valid: %h", ptw_req);
          errors++;
        end
      end
    end
  end

  initial begin
    if (!$value$plusargs("cycles=%d", check_cycles)) check_cycles = 1200;

    // every flop and every ram word starts unknown
    @(negedge clk);
    in_reset_check = 1'b1;
    repeat (RESET_CYCLES - 1) @(negedge clk);
    rst_n = 1'b1;
    in_reset_check = 1'b0;
    out_of_reset_check = 1'b1;

    repeat (check_cycles) @(negedge clk);
    $display("ifu_gate: %0d cycles checked after reset, %0d read requests and %0d walks accepted",
             cycles_checked, ar_accepted, ptw_accepted);
    if (ar_accepted == 0) begin
      $display("FAIL ifu_gate: no read request after reset, so fetch never started");
      errors++;
    end
    if (errors == 0) $display("PASS ifu_gate");
    $finish;
  end

endmodule
