`timescale 1ns / 10ps

// The netlist has plain vector ports, and Icarus does not take the package, so
// the widths are given here and the wide event inputs are tied to zero.
module tb_regs_gate;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned CTRL_W = 7;
  localparam int unsigned THETA_W = 8;

  // register map
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_THETA = 'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_UNMAPPED = 'h020;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4B4E_5001;
  localparam logic [APB_DATA_W-1:0] CTRL_RESET = 32'h0000_007F;
  localparam logic [APB_DATA_W-1:0] THETA_RESET = 32'h0000_000C;
  localparam logic [APB_DATA_W-1:0] THETA_WRITE = 32'h0000_0013;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic checking = 1'b0;
  int unsigned errors = 0;

  always #5 clk = !clk;

  // dut ports
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  wire [APB_DATA_W-1:0] prdata;
  wire pready;
  wire pslverr;
  wire [CTRL_W-1:0] ctrl;
  wire flush_uc;
  wire flush_ic;
  wire flush_pred;
  wire [THETA_W-1:0] theta;

  knp_regs u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_psel(psel),
      .i_penable(penable),
      .i_pwrite(pwrite),
      .i_paddr(paddr),
      .i_pwdata(pwdata),
      .o_prdata(prdata),
      .o_pready(pready),
      .o_pslverr(pslverr),
      .o_ctrl(ctrl),
      .o_flush_uc(flush_uc),
      .o_flush_ic(flush_ic),
      .o_flush_pred(flush_pred),
      .i_flush_pred_busy(1'b0),
      .o_theta(theta),
      .i_uop_fire(1'b0),
      .i_uop_lane_valid('0),
      .i_uop_src_uc('0),
      .i_redirect_valid(1'b0),
      .i_redirect('0),
      .i_ic_miss(1'b0),
      .i_uc_miss(1'b0),
      .i_itlb_miss(1'b0),
      .i_pf_issued(1'b0),
      .i_pf_used(2'b00)
  );

  // every output known once reset has ended
  always @(negedge clk) begin
    if (checking && ^{prdata, pready, pslverr, ctrl, flush_uc, flush_ic, flush_pred, theta} === 1'bx)
    begin
      $display(
          "FAIL regs_gate: unknown output at %0t: ready %b error %b ctrl %b flush %b%b%b theta %b",
          $time, pready, pslverr, ctrl, flush_uc, flush_ic, flush_pred, theta);
      errors++;
    end
  end

  task automatic transfer(input logic write, input logic [APB_ADDR_W-1:0] addr,
                          input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                          output logic error);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    @(negedge clk);
    penable = 1'b1;
    #1;
    if (pready !== 1'b1) begin
      $display("FAIL regs_gate: no ready in the access phase at 0x%03h", addr);
      errors++;
    end
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic expect_read(input logic [APB_ADDR_W-1:0] addr,
                             input logic [APB_DATA_W-1:0] expected, input logic expected_error);
    logic [APB_DATA_W-1:0] rdata;
    logic error;
    transfer(1'b0, addr, '0, rdata, error);
    if (rdata !== expected || error !== expected_error) begin
      $display("FAIL regs_gate: read 0x%03h gave 0x%08h error %b, expected 0x%08h error %b", addr,
               rdata, error, expected, expected_error);
      errors++;
    end
  endtask

  initial begin
    logic [APB_DATA_W-1:0] rdata;
    logic error;

    // every flop starts unknown
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    #1;
    checking = 1'b1;

    if (ctrl !== CTRL_RESET[CTRL_W-1:0] || theta !== THETA_RESET[THETA_W-1:0] ||
        {flush_uc, flush_ic, flush_pred} !== 3'b000) begin
      $display("FAIL regs_gate: reset values ctrl %b theta %b flush %b%b%b", ctrl, theta, flush_uc,
               flush_ic, flush_pred);
      errors++;
    end

    expect_read(ADDR_ID, ID_VALUE, 1'b0);
    expect_read(ADDR_CTRL, CTRL_RESET, 1'b0);
    expect_read(ADDR_THETA, THETA_RESET, 1'b0);
    expect_read(ADDR_UNMAPPED, '0, 1'b1);

    transfer(1'b1, ADDR_THETA, THETA_WRITE, rdata, error);
    transfer(1'b1, ADDR_CTRL, '0, rdata, error);
    expect_read(ADDR_THETA, THETA_WRITE, 1'b0);
    expect_read(ADDR_CTRL, '0, 1'b0);
    if (theta !== THETA_WRITE[THETA_W-1:0] || ctrl !== '0) begin
      $display("FAIL regs_gate: outputs after writes ctrl %b theta %b", ctrl, theta);
      errors++;
    end

    repeat (2) @(negedge clk);
    if (errors == 0) $display("PASS regs_gate");
    $finish;
  end

endmodule
