module knp_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_req,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [WIDTH-1:0]  i_wdata,
    output logic [WIDTH-1:0]  o_rdata
);

`ifdef SYNTHESIS
  knp_ram_tile #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_tile (
      .i_clk  (i_clk),
      .i_req  (i_req),
      .i_we   (i_we),
      .i_addr (i_addr),
      .i_wdata(i_wdata),
      .o_rdata(o_rdata)
  );
`else
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  // rows never written read as x in four-state simulators and as random data
  // under the random initial state of the two-state run
  always_ff @(posedge i_clk) begin
    if (i_req) begin
      if (i_we) begin
        mem_r[i_addr] <= i_wdata;
      end else begin
        rdata_r <= mem_r[i_addr];
      end
    end
  end

  assign o_rdata = rdata_r;

`ifndef FORMAL
  a_addr_range :
  assert property (@(posedge i_clk) i_req |-> (32'(i_addr) < DEPTH));
`endif
`endif

endmodule
