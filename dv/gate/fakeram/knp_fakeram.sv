module knp_fakeram #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  // words never written stay x in four-state simulators
  logic [WIDTH-1:0] mem_r[DEPTH];

  // The liberty times rd_out from the rising clock only, so read data is
  // registered. It changes on a read alone and holds through writes and idle
  // cycles, as knp_ram_sp does.
  always @(posedge clk) begin
    if ((^{ce_in, we_in, addr_in} === 1'bx) && ce_in !== 1'b0) begin
      if (we_in !== 1'b0) begin
        if (^addr_in === 1'bx) begin
          for (int unsigned word = 0; word < DEPTH; word++) mem_r[word] <= 'x;
        end else begin
          mem_r[addr_in] <= 'x;
        end
      end
      if (we_in !== 1'b1) rd_out <= 'x;
    end else if (ce_in) begin
      if (we_in) mem_r[addr_in] <= wd_in;
      else rd_out <= mem_r[addr_in];
    end
  end

endmodule
