module knp_ras_fv #(
    localparam int unsigned DEPTH  = 4,
    localparam int unsigned ADDR_W = 3,
    localparam int unsigned PTR_W  = $clog2(DEPTH)
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_push,
    input logic              i_pop,
    input logic [ADDR_W-1:0] i_push_addr,
    input logic              i_restore,
    input logic [ PTR_W-1:0] i_restore_tos,
    input logic              i_restore_valid,
    input logic [ADDR_W-1:0] i_restore_top,
    input logic              i_restore_push,
    input logic              i_restore_pop,
    input logic [ADDR_W-1:0] i_restore_addr,

    // free choices of the harness: record the checkpoint now, restore from it now
    input logic i_take,
    input logic i_use
);

  logic [ PTR_W-1:0] tos;
  logic              top_valid;
  logic [ADDR_W-1:0] top;

  knp_ras #(
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_push         (i_push),
      .i_pop          (i_pop),
      .i_push_addr    (i_push_addr),
      .o_tos          (tos),
      .o_top_valid    (top_valid),
      .o_top          (top),
      .i_restore      (i_restore),
      .i_restore_tos  (i_restore_tos),
      .i_restore_valid(i_restore_valid),
      .i_restore_top  (i_restore_top),
      .i_restore_push (i_restore_push),
      .i_restore_pop  (i_restore_pop),
      .i_restore_addr (i_restore_addr),
      .i_restore_undo (1'b0)
  );

  // stack model written from the manual
  logic [ DEPTH-1:0][ADDR_W-1:0] model_entry_r;
  logic [ DEPTH-1:0]             model_valid_r;
  logic [ PTR_W-1:0]             model_tos_r;

  // the tracked checkpoint c and the entry below its top as it was when c was taken
  logic                          c_live_r;
  logic [ PTR_W-1:0]             c_tos_r;
  logic                          c_valid_r;
  logic [ADDR_W-1:0]             c_top_r;
  logic                          c_below_valid_r;
  logic [ADDR_W-1:0]             c_below_r;
  logic                          c_below_written_r;

  // the last restore from c and what it must give in the next cycle
  logic                          check_r;
  logic [ PTR_W-1:0]             expect_tos_r;
  logic                          expect_top_r;
  logic                          expect_valid_r;
  logic [ADDR_W-1:0]             expect_value_r;

  logic                          first_r = 1'b1;
  logic                          use_c;
  logic [ PTR_W-1:0]             base;
  logic [ PTR_W-1:0]             below;
  logic                          push;
  logic                          pop;
  logic [ADDR_W-1:0]             push_addr;
  logic                          write_below;
  logic                          write_new_below;
  logic [       2:0]             c_pushes_r;
  logic                          model_ok;
  logic                          repair_ok;

  assign use_c = i_restore && i_use && c_live_r;
  assign base = i_restore ? i_restore_tos : model_tos_r;
  assign push = i_restore ? i_restore_push : i_push;
  assign pop = i_restore ? i_restore_pop : i_pop;
  assign push_addr = i_restore ? i_restore_addr : i_push_addr;
  assign below = c_tos_r - 1'b1;
  assign write_below = (push && (PTR_W'(base + 1'b1) == below)) ||
                       (i_restore && (i_restore_tos == below));
  assign write_new_below = (push && (PTR_W'(base + 1'b1) == PTR_W'(tos - 1'b1))) ||
                           (i_restore && (i_restore_tos == PTR_W'(tos - 1'b1)));

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!i_rst_n) begin
      model_tos_r   <= '0;
      model_valid_r <= '0;
      c_live_r      <= 1'b0;
      check_r       <= 1'b0;
    end else begin
      if (i_restore) begin
        model_entry_r[i_restore_tos] <= i_restore_top;
        model_valid_r[i_restore_tos] <= i_restore_valid;
      end
      if (push) begin
        model_entry_r[PTR_W'(base+1'b1)] <= push_addr;
        model_valid_r[PTR_W'(base+1'b1)] <= 1'b1;
      end
      model_tos_r <= push ? PTR_W'(base + 1'b1) : pop ? PTR_W'(base - 1'b1) : base;

      if (write_below) c_below_written_r <= 1'b1;
      if (push && !(&c_pushes_r)) c_pushes_r <= c_pushes_r + 1'b1;
      if (i_take) begin
        c_live_r          <= 1'b1;
        c_tos_r           <= tos;
        c_valid_r         <= top_valid;
        c_top_r           <= top;
        c_below_valid_r   <= model_valid_r[PTR_W'(tos-1'b1)];
        c_below_r         <= model_entry_r[PTR_W'(tos-1'b1)];
        c_below_written_r <= write_new_below;
        c_pushes_r        <= {2'b00, push};
      end

      check_r <= use_c;
      if (use_c) begin
        expect_tos_r   <= i_restore_push ? PTR_W'(c_tos_r + 1'b1) : i_restore_pop ? below : c_tos_r;
        expect_top_r   <= !i_restore_pop || !c_below_written_r;
        expect_valid_r <= i_restore_push ? 1'b1 : i_restore_pop ? c_below_valid_r : c_valid_r;
        expect_value_r <= i_restore_push ? i_restore_addr : i_restore_pop ? c_below_r : c_top_r;
      end
    end
  end

  // every cycle the outputs equal the model's top
  assign model_ok = (tos == model_tos_r) && (top_valid == model_valid_r[model_tos_r]) &&
                    (!top_valid || top == model_entry_r[model_tos_r]);

  // a restore from c gives c's top plus the own push or pop
  assign repair_ok = !check_r || ((tos == expect_tos_r) &&
                                  (!expect_top_r || ((top_valid == expect_valid_r) &&
                                                     (!expect_valid_r || top == expect_value_r))));

  always_ff @(posedge i_clk) begin
    if (first_r) assume (!i_rst_n);
    assume (!(i_push && i_pop));
    assume (!(i_restore_push && i_restore_pop));
    if (i_restore && i_use && c_live_r) begin
      assume (i_restore_tos == c_tos_r);
      assume (i_restore_valid == c_valid_r);
      assume (i_restore_top == c_top_r);
    end
    if (i_rst_n && !first_r) begin
      assert (model_ok);
      assert (repair_ok);
    end
  end

  // repairs worth reaching: after an overflow, and a pop with the entry below kept or lost
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !first_r) begin
      cover (use_c && i_restore_push && (32'(c_pushes_r) > DEPTH));
      cover (use_c && i_restore_pop && !c_below_written_r && (c_pushes_r != '0));
      cover (use_c && i_restore_pop && c_below_written_r);
    end
  end

  // the same properties for simulation
  a_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) model_ok);

  a_repair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) repair_ok);

endmodule
