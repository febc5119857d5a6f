module fakeram_32x46 (
    output logic [45:0] rd_out,
    input logic [4:0] addr_in,
    input logic we_in,
    input logic [45:0] wd_in,
    input logic clk,
    input logic ce_in
);

  knp_fakeram #(
      .DEPTH(32),
      .WIDTH(46)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
