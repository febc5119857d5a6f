module knp_rf_1r1w #(
    parameter  int unsigned DEPTH  = 32,
    parameter  int unsigned WIDTH  = 46,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic i_clk,

    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,

    input logic              i_wr_en,
    input logic [ADDR_W-1:0] i_wr_addr,
    input logic [ WIDTH-1:0] i_wr_data
);

`ifdef SYNTHESIS
  // asap7 register file geometry
  localparam int unsigned MACRO_DEPTH = 32;
  localparam int unsigned MACRO_WIDTH = 46;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;

  if (DEPTH == MACRO_DEPTH) begin : g_macros
    logic [COLUMNS*MACRO_WIDTH-1:0] wdata_wide;
    // the last column may be partly used
    /* verilator lint_off UNUSEDSIGNAL */
    logic [COLUMNS*MACRO_WIDTH-1:0] rdata_wide;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wdata_wide = (COLUMNS * MACRO_WIDTH)'(i_wr_data);

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      fakeregfile_32x46 u_rf (
          .rclk     (i_clk),
          .ren_in   (i_rd_en),
          .raddr_in (i_rd_addr),
          .rdata_out(rdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .wclk     (i_clk),
          .wen_in   (i_wr_en),
          .waddr_in (i_wr_addr),
          .wdata_in (wdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in ({MACRO_WIDTH{1'b1}})
      );
    end

    assign o_rd_data = WIDTH'(rdata_wide);
  end else begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

`ifdef FORMAL
    // proofs take any read data where the simulation model gives unknown data
    (* anyseq *) logic [WIDTH-1:0] formal_data;
`endif

    always_ff @(posedge i_clk) begin
      if (i_wr_en) mem_r[i_wr_addr] <= i_wr_data;
      if (i_rd_en) rdata_r <= mem_r[i_rd_addr];
`ifdef FORMAL
      if (!i_rd_en || (i_wr_en && i_wr_addr == i_rd_addr)) rdata_r <= formal_data;
`endif
    end

    assign o_rd_data = rdata_r;
  end
`else
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;
  logic [WIDTH-1:0] unknown_data;

  // Read data is valid only in the cycle after a read. A read of the word written in the same
  // cycle also returns unknown data, because the platform's liberty does not order the two ports.
`ifdef VERILATOR
  localparam int unsigned LONGS = (WIDTH + 63) / 64;
  localparam logic [63:0] GOLDEN = 64'h9e37_79b9_7f4a_7c15;

  // own generator, started from the random initial state of the run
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

  always_ff @(posedge i_clk) begin
    if (i_wr_en) mem_r[i_wr_addr] <= i_wr_data;
    if (i_rd_en && !(i_wr_en && i_wr_addr == i_rd_addr)) rdata_r <= mem_r[i_rd_addr];
    else rdata_r <= unknown_data;
  end

  assign o_rd_data = rdata_r;

`ifndef FORMAL
  a_rd_addr_range :
  assert property (@(posedge i_clk) i_rd_en |-> (32'(i_rd_addr) < DEPTH));

  a_wr_addr_range :
  assert property (@(posedge i_clk) i_wr_en |-> (32'(i_wr_addr) < DEPTH));
`endif
`endif

endmodule
