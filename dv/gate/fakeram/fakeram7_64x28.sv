module fakeram7_64x28 (
    output logic [27:0] rd_out,
    input logic [5:0] addr_in,
    input logic we_in,
    input logic [27:0] wd_in,
    input logic clk,
    input logic ce_in
);

  knp_fakeram #(
      .DEPTH(64),
      .WIDTH(28)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
