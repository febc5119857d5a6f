`timescale 1ns / 10ps

module tb_fakeram;
  localparam int unsigned OPERATIONS = 4000;
  localparam int unsigned SHAPES = 9;

  // geometry of each macro
  function automatic int unsigned shape_depth(int unsigned shape);
    case (shape)
      0, 1, 2, 3, 4: return 256;
      5: return 128;
      6, 7: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned shape_width(int unsigned shape);
    case (shape)
      0: return 256;
      1: return 128;
      2: return 64;
      3: return 34;
      4: return 32;
      5: return 64;
      6: return 256;
      7: return 28;
      default: return 46;
    endcase
  endfunction

  logic clk = 1'b0;
  logic started = 1'b0;
  int unsigned errors = 0;
  int unsigned reads_checked = 0;
  int unsigned fresh_reads = 0;
  int unsigned idle_checked = 0;
  int unsigned idle_held = 0;

  always #5 clk = !clk;

  for (genvar shape = 0; shape < SHAPES; shape++) begin : g_shape
    localparam int unsigned DEPTH = shape_depth(shape);
    localparam int unsigned WIDTH = shape_width(shape);
    localparam int unsigned ADDR_W = $clog2(DEPTH);

    logic req = 1'b0;
    logic we = 1'b0;
    logic [ADDR_W-1:0] addr = '0;
    logic [WIDTH-1:0] wdata = '0;
    logic [WIDTH-1:0] macro_rdata;
    logic [WIDTH-1:0] model_rdata;
    logic read_r = 1'b0;
    logic seen_r = 1'b0;
    logic fresh_r = 1'b0;
    logic [DEPTH-1:0] written = '0;

    knp_ram_macro #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macro (
        .i_clk  (clk),
        .i_ce   (req),
        .i_we   (we),
        .i_addr (addr),
        .i_wdata(wdata),
        .o_rdata(macro_rdata)
    );

    // reference array
    logic [WIDTH-1:0] model_mem[DEPTH];

    always @(posedge clk) begin
      if (req && we) model_mem[addr] <= wdata;
      if (req && !we) model_rdata <= model_mem[addr];
    end

    // random traffic, mostly to a few rows so that reads find written data
    always @(negedge clk) begin
      if (started) begin
        req <= ($urandom % 4) != 0;
        we <= ($urandom % 3) == 0;
        addr <= ADDR_W'(($urandom % 2 == 0) ? $urandom % 8 : $urandom % DEPTH);
        wdata <= WIDTH'({
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom
        });
      end
    end

    always @(posedge clk) begin
      read_r <= req && !we;
      seen_r <= seen_r || (req && !we);
      if (req && !we) fresh_r <= !written[addr];
      if (req && we) written[addr] <= 1'b1;
    end

    // Read data is compared in the cycle after each read. In every other cycle
    // it must be unknown: x in a four-state simulator, and in Verilator other
    // than the word read last. A never-written word must read as x in a
    // four-state simulator.
    always @(negedge clk) begin
      if (read_r) begin
        if (fresh_r) begin
          fresh_reads++;
`ifndef VERILATOR
          if (^macro_rdata !== 1'bx) begin
            $display("FAIL fakeram: %0dx%0d never-written word read as %h", DEPTH, WIDTH,
                     macro_rdata);
            errors++;
          end
`endif
        end else if (macro_rdata !== model_rdata) begin
          $display("FAIL fakeram: %0dx%0d read %h, expected %h at %0t", DEPTH, WIDTH, macro_rdata,
                   model_rdata, $time);
          errors++;
        end else begin
          reads_checked++;
        end
      end else if (seen_r) begin
        idle_checked++;
`ifdef VERILATOR
        if (macro_rdata == model_rdata) idle_held++;
`else
        if (^macro_rdata !== 1'bx) begin
          $display("FAIL fakeram: %0dx%0d read data %h known in a cycle without a read at %0t",
                   DEPTH, WIDTH, macro_rdata, $time);
          errors++;
        end
`endif
      end
    end
  end

  // register file: one read and one write port, full write mask
  int unsigned rf_checked = 0;
  int unsigned rf_met = 0;

  logic rf_ren = 1'b0;
  logic rf_wen = 1'b0;
  logic [4:0] rf_raddr = '0;
  logic [4:0] rf_waddr = '0;
  logic [45:0] rf_wdata = '0;
  logic [45:0] rf_rdata;
  logic [45:0] rf_model_rdata;
  logic [45:0] rf_model_mem[32];
  logic [31:0] rf_written = '0;
  logic rf_read_r = 1'b0;
  logic rf_fresh_r = 1'b0;
  logic rf_meet_r = 1'b0;

  fakeregfile_32x46 u_rf (
      .rdata_out(rf_rdata),
      .raddr_in (rf_raddr),
      .ren_in   (rf_ren),
      .wdata_in (rf_wdata),
      .waddr_in (rf_waddr),
      .wen_in   (rf_wen),
      .wmask_in ({46{1'b1}}),
      .rclk     (clk),
      .wclk     (clk)
  );

  always @(negedge clk) begin
    if (started) begin
      rf_ren   <= ($urandom % 4) != 0;
      rf_wen   <= ($urandom % 2) == 0;
      rf_raddr <= 5'($urandom % 8);
      rf_waddr <= 5'($urandom % 8);
      rf_wdata <= 46'({$urandom, $urandom});
    end
  end

  always @(posedge clk) begin
    if (rf_wen) rf_model_mem[rf_waddr] <= rf_wdata;
    if (rf_ren) rf_model_rdata <= rf_model_mem[rf_raddr];
    if (rf_wen) rf_written[rf_waddr] <= 1'b1;
    rf_read_r  <= rf_ren;
    rf_fresh_r <= !rf_written[rf_raddr];
    rf_meet_r  <= rf_wen && (rf_waddr == rf_raddr);
  end

  // A read of the word written in the same cycle must be unknown. Verilator cannot tell, so such
  // reads are only counted there.
  always @(negedge clk) begin
    if (rf_read_r && !rf_fresh_r) begin
      if (rf_meet_r) begin
        rf_met++;
`ifndef VERILATOR
        if (^rf_rdata !== 1'bx) begin
          $display("FAIL fakeram: 32x46 register file read %h in the cycle of a write to the word",
                   rf_rdata);
          errors++;
        end
`endif
      end else if (rf_rdata !== rf_model_rdata) begin
        $display("FAIL fakeram: 32x46 register file read %h, expected %h at %0t", rf_rdata,
                 rf_model_rdata, $time);
        errors++;
      end else begin
        rf_checked++;
      end
    end
  end

  initial begin
    repeat (2) @(negedge clk);
    started = 1'b1;
    repeat (OPERATIONS) @(negedge clk);
    $display("fakeram: %0d read data compared, %0d checks of never-written words", reads_checked,
             fresh_reads);
    $display("fakeram: %0d cycles without a read checked, %0d of them held the word read last",
             idle_checked, idle_held);
    if (idle_checked == 0 || idle_held * 100 > idle_checked) begin
      $display("FAIL fakeram: read data not unknown in cycles without a read");
      errors++;
    end
    if (reads_checked + idle_checked < OPERATIONS * SHAPES / 2 || reads_checked == 0 ||
        fresh_reads == 0) begin
      $display(
          "FAIL fakeram: only %0d reads, %0d other cycles and %0d never-written words compared",
          reads_checked, idle_checked, fresh_reads);
      errors++;
    end
    $display("fakeram: %0d register file reads compared, %0d met a write", rf_checked, rf_met);
    if (rf_checked < OPERATIONS / 4 || rf_met == 0) begin
      $display("FAIL fakeram: only %0d register file reads compared", rf_checked);
      errors++;
    end
    if (errors == 0) $display("PASS fakeram");
    $finish;
  end

endmodule
