module knp_ram_tile #(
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

  // arrays below this size stay in flops. The sixteen micro-op cache tag arrays lie just above it
  // and go onto macros, because in flops they would outweigh the rest of the unit.
  localparam int unsigned FLOP_LIMIT = 4096;

  // macro geometry
  localparam int unsigned MACRO_DEPTH = (DEPTH >= 256) ? 256 : (DEPTH >= 128) ? 128 :
                                        (DEPTH >= 64) ? 64 : 32;
  localparam int unsigned MACRO_WIDTH =
      (MACRO_DEPTH == 256) ? ((WIDTH > 128) ? 256 : (WIDTH > 64) ? 128 : (WIDTH > 34) ? 64 :
                              (WIDTH > 32) ? 34 : 32) :
      (MACRO_DEPTH == 128) ? 64 :
      (MACRO_DEPTH == 64) ? ((WIDTH > 28) ? 256 : 28) : 46;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (DEPTH * WIDTH < FLOP_LIMIT) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

`ifdef FORMAL
    // proofs take any read data in a cycle that does not follow a read, as the macros give
    (* anyseq *) logic [WIDTH-1:0] formal_data;
`endif

    always_ff @(posedge i_clk) begin
      if (i_req && i_we) mem_r[i_addr] <= i_wdata;
      if (i_req && !i_we) rdata_r <= mem_r[i_addr];
`ifdef FORMAL
      if (!i_req || i_we) rdata_r <= formal_data;
`endif
    end

    assign o_rdata = rdata_r;
  end else begin : g_macros
    logic [ROWS-1:0][COLUMNS*MACRO_WIDTH-1:0] row_rdata;
    logic [COLUMNS*MACRO_WIDTH-1:0]           wdata_wide;
    logic [ROW_W-1:0]                         row_sel;
    logic [ROW_W-1:0]                         row_sel_r;
    logic [MACRO_ADDR_W-1:0]                  macro_addr;

    assign wdata_wide = (COLUMNS * MACRO_WIDTH)'(i_wdata);
    assign macro_addr = MACRO_ADDR_W'(i_addr);

    if (ROWS > 1) begin : g_row_sel
      assign row_sel = ROW_W'(i_addr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign row_sel = '0;
    end

    // read data of the row addressed last
    always_ff @(posedge i_clk) begin
      if (i_req && !i_we) row_sel_r <= row_sel;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        knp_ram_macro #(
            .DEPTH(MACRO_DEPTH),
            .WIDTH(MACRO_WIDTH)
        ) u_macro (
            .i_clk  (i_clk),
            .i_ce   (i_req && (32'(row_sel) == row)),
            .i_we   (i_we),
            .i_addr (macro_addr),
            .i_wdata(wdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .o_rdata(row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    assign o_rdata = WIDTH'(row_rdata[row_sel_r]);
  end

endmodule
