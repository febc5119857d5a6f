module knp_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_flush,
    input  logic             i_push_valid,
    output logic             o_push_ready,
    input  logic [WIDTH-1:0] i_push_data,
    output logic             o_pop_valid,
    input  logic             i_pop_ready,
    output logic [WIDTH-1:0] o_pop_data,
    output logic [CNT_W-1:0] o_count
);

  logic [WIDTH-1:0] data_r[DEPTH];
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [CNT_W-1:0] count_r;
  logic [CNT_W-1:0] count_nxt;
  logic             push;
  logic             pop;

  function automatic logic [PTR_W-1:0] bump(logic [PTR_W-1:0] p);
    return (32'(p) == DEPTH - 1) ? '0 : p + 1'b1;
  endfunction

  assign o_push_ready = i_rst_n && (32'(count_r) < DEPTH);
  assign o_pop_valid = (count_r != '0);
  assign o_pop_data = data_r[rd_ptr_r];
  assign o_count = count_r;
  assign push = i_push_valid && o_push_ready;
  assign pop = o_pop_valid && i_pop_ready;

  always_comb begin
    rd_ptr_nxt = pop ? bump(rd_ptr_r) : rd_ptr_r;
    wr_ptr_nxt = push ? bump(wr_ptr_r) : wr_ptr_r;
    count_nxt = count_r + CNT_W'(push) - CNT_W'(pop);
    if (i_flush) begin
      rd_ptr_nxt = '0;
      wr_ptr_nxt = '0;
      count_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r <= '0;
    end else begin
      rd_ptr_r <= rd_ptr_nxt;
      wr_ptr_r <= wr_ptr_nxt;
      count_r <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) data_r[wr_ptr_r] <= i_push_data;
  end

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (32'(count_r) == DEPTH) |-> !push);

  a_pop_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (o_pop_valid && !i_pop_ready) |=> (o_pop_valid && $stable(o_pop_data)));

endmodule
