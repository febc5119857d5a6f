module fakeregfile_32x46 (
    output logic [45:0] rdata_out,
    input  logic [ 4:0] raddr_in,
    input  logic        ren_in,
    input  logic [45:0] wdata_in,
    input  logic [ 4:0] waddr_in,
    input  logic        wen_in,
    input  logic [45:0] wmask_in,
    input  logic        rclk,
    input  logic        wclk
);

  localparam int unsigned DEPTH = 32;
  localparam int unsigned WIDTH = 46;

  // words never written stay x in four-state simulators
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] unknown_data;

  // Read data is valid in the cycle after a read only, and a read of the word written in the same
  // cycle is unknown, because the liberty does not order the two ports. Two-state simulators get
  // new random data in every such cycle.
`ifdef VERILATOR
  logic [63:0] noise_r;
  logic [63:0] z;

  always_comb begin
    z = noise_r + 64'h9e37_79b9_7f4a_7c15;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    unknown_data = WIDTH'(z ^ (z >> 31));
  end

  always @(posedge rclk) noise_r <= noise_r + 64'h9e37_79b9_7f4a_7c15;
`else
  assign unknown_data = 'x;
`endif

  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
        for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
          if (wmask_in[bit_index] !== 1'b0) begin
            mem_r[waddr_in][bit_index] <= (wmask_in[bit_index] === 1'b1) ? wdata_in[bit_index] :
                1'bx;
          end
        end
      end else if (^waddr_in === 1'bx) begin
        for (int unsigned word = 0; word < DEPTH; word++) mem_r[word] <= 'x;
      end else begin
        mem_r[waddr_in] <= 'x;
      end
    end
  end

  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx &&
        !(wen_in !== 1'b0 && (raddr_in == waddr_in || ^waddr_in === 1'bx))) begin
      rdata_out <= mem_r[raddr_in];
    end else begin
      rdata_out <= unknown_data;
    end
  end

endmodule
