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
  logic [WIDTH-1:0] unknown_data;

  // Read data is valid in the cycle after a read only. As in the platform's
  // model, it goes unknown while ce_in is low, and here after a write too.
  // Two-state simulators get new random data in every such cycle, from a
  // generator of the model's own that starts from the random initial state.
`ifdef VERILATOR
  localparam int unsigned LONGS = (WIDTH + 63) / 64;
  localparam logic [63:0] GOLDEN = 64'h9e37_79b9_7f4a_7c15;

  logic [63:0] noise_r;

  always_comb begin
    logic [LONGS*64-1:0] bits;
    logic [63:0] z;
    for (int i = 0; i < LONGS; i++) begin
      z = noise_r + 64'(i + 1) * GOLDEN;
      z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
      bits[i*64+:64] = z ^ (z >> 31);
    end
    unknown_data = WIDTH'(bits);
  end

  always @(posedge clk) noise_r <= noise_r + 64'(LONGS) * GOLDEN;
`else
  assign unknown_data = 'x;
`endif

  always @(posedge clk) begin
    if ((^{ce_in, we_in, addr_in} === 1'bx) && ce_in !== 1'b0) begin
      if (we_in !== 1'b0) begin
        if (^addr_in === 1'bx) begin
          for (int unsigned word = 0; word < DEPTH; word++) mem_r[word] <= 'x;
        end else begin
          mem_r[addr_in] <= 'x;
        end
      end
      rd_out <= 'x;
    end else if (ce_in && !we_in) begin
      rd_out <= mem_r[addr_in];
    end else begin
      if (ce_in) mem_r[addr_in] <= wd_in;
      rd_out <= unknown_data;
    end
  end

endmodule
