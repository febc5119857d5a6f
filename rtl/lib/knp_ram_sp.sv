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
  logic [WIDTH-1:0] unknown_data;

  // Read data is valid only in the cycle after a read, as on the macros, whose
  // models drive it unknown while ce_in is low. Every other cycle returns x in
  // four-state simulators and new random data in Verilator.
`ifdef VERILATOR
  localparam int unsigned LONGS = (WIDTH + 63) / 64;
  localparam logic [63:0] GOLDEN = 64'h9e37_79b9_7f4a_7c15;

  // A generator of its own, so that the testbench's $urandom sequence does not
  // depend on the RAMs. It starts from the random initial state of the run.
  logic [63:0] noise_r;

  function automatic logic [LONGS*64-1:0] noise(logic [63:0] state);
    logic [LONGS*64-1:0] bits;
    logic [63:0] z;
    for (int i = 0; i < LONGS; i++) begin
      z = state + 64'(i + 1) * GOLDEN;
      z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
      bits[i*64+:64] = z ^ (z >> 31);
    end
    return bits;
  endfunction

  always_ff @(posedge i_clk) noise_r <= noise_r + 64'(LONGS) * GOLDEN;

  assign unknown_data = WIDTH'(noise(noise_r));
`else
  assign unknown_data = 'x;
`endif

  // rows never written read as x in four-state simulators and as random data
  // under the random initial state of the two-state run
  always_ff @(posedge i_clk) begin
    if (i_req && i_we) mem_r[i_addr] <= i_wdata;
    if (i_req && !i_we) rdata_r <= mem_r[i_addr];
    else rdata_r <= unknown_data;
  end

  assign o_rdata = rdata_r;

`ifndef FORMAL
  a_addr_range :
  assert property (@(posedge i_clk) i_req |-> (32'(i_addr) < DEPTH));
`endif
`endif

endmodule
