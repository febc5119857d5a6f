module knp_ras #(
    parameter  int unsigned DEPTH  = 32,
    parameter  int unsigned ADDR_W = 48,
    localparam int unsigned PTR_W  = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // speculative push or pop of the block in s2
    input logic              i_push,
    input logic              i_pop,
    input logic [ADDR_W-1:0] i_push_addr,

    // top of stack, also the checkpoint of the block in s2
    output logic [ PTR_W-1:0] o_tos,
    output logic              o_top_valid,
    output logic [ADDR_W-1:0] o_top,

    // repair from a checkpoint, then the redirecting instruction's own push or pop
    input logic              i_restore,
    input logic [ PTR_W-1:0] i_restore_tos,
    input logic              i_restore_valid,
    input logic [ADDR_W-1:0] i_restore_top,
    input logic              i_restore_push,
    input logic              i_restore_pop,
    input logic [ADDR_W-1:0] i_restore_addr,
    input logic              i_restore_undo
);

  logic [ DEPTH-1:0][ADDR_W-1:0] entry_r;
  logic [ DEPTH-1:0]             valid_r;
  logic [ PTR_W-1:0]             tos_r;
  logic [ PTR_W-1:0]             tos_nxt;

  // operation of this cycle
  logic [ PTR_W-1:0]             base;
  logic [ PTR_W-1:0]             push_slot;
  logic                          push;
  logic                          pop;
  logic [ADDR_W-1:0]             push_addr;

  // entry that the last push of an s2 block overwrote
  logic                          undo_valid_r;
  logic [ADDR_W-1:0]             undo_addr_r;
  logic [ PTR_W-1:0]             undo_slot_r;
  logic [ PTR_W-1:0]             undo_slot;

  // a restore squashes the block in s2, so its own push or pop is dropped
  assign base = i_restore ? i_restore_tos : tos_r;
  assign push = i_restore ? i_restore_push : i_push;
  assign pop = i_restore ? i_restore_pop : i_pop;
  assign push_addr = i_restore ? i_restore_addr : i_push_addr;
  assign push_slot = base + 1'b1;
  assign undo_slot = i_restore_tos + 1'b1;

  always_comb begin
    tos_nxt = base;
    if (push) tos_nxt = push_slot;
    else if (pop) tos_nxt = base - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tos_r <= '0;
    end else begin
      tos_r <= tos_nxt;
    end
  end

  // the push slot wraps onto the oldest entry when the stack is full
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    logic push_here;
    logic restore_here;
    logic undo_here;

    assign push_here = push && (push_slot == PTR_W'(i));
    assign restore_here = i_restore && (i_restore_tos == PTR_W'(i));
    assign undo_here = i_restore && i_restore_undo && (undo_slot == PTR_W'(i));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[i] <= 1'b0;
      end else if (push_here) begin
        valid_r[i] <= 1'b1;
      end else if (restore_here) begin
        valid_r[i] <= i_restore_valid;
      end else if (undo_here) begin
        valid_r[i] <= undo_valid_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (push_here) begin
        entry_r[i] <= push_addr;
      end else if (restore_here) begin
        entry_r[i] <= i_restore_top;
      end else if (undo_here) begin
        entry_r[i] <= undo_addr_r;
      end
    end
  end

  // a push onto a full stack overwrites the oldest entry, which a repair of the same block can
  // put back
  always_ff @(posedge i_clk) begin
    if (!i_restore && i_push) begin
      undo_valid_r <= valid_r[push_slot];
      undo_addr_r  <= entry_r[push_slot];
      undo_slot_r  <= push_slot;
    end
  end

  assign o_tos = tos_r;
  assign o_top_valid = valid_r[tos_r];
  assign o_top = entry_r[tos_r];

`ifndef FORMAL
  a_s2_one_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_push && i_pop));

  a_restore_one_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restore |-> !(i_restore_push && i_restore_pop));

  a_repair_plain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_restore && !i_restore_push && !i_restore_pop) |=>
      (o_tos == $past(
      i_restore_tos
  ) && o_top_valid == $past(
      i_restore_valid
  ) && o_top == $past(
      i_restore_top
  )));

  a_repair_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_restore && i_restore_push) |=>
      (o_tos == PTR_W'($past(
      i_restore_tos
  ) + 1'b1) && o_top_valid && o_top == $past(
      i_restore_addr
  )));

  a_repair_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_restore && i_restore_pop) |=> (o_tos == PTR_W'($past(
      i_restore_tos
  ) - 1'b1)));

  a_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_restore && i_push) |=> (o_tos == PTR_W'($past(
      o_tos
  ) + 1'b1) && o_top_valid && o_top == $past(
      i_push_addr
  )));

  a_undo_own_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_restore && i_restore_undo) |-> (undo_slot_r == undo_slot));
`endif

endmodule
