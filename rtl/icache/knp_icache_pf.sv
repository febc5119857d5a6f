module knp_icache_pf
  import knp_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    localparam int unsigned LINE_W = PA_W - 6,
    localparam int unsigned VA_LINE_W = VA_W - 6,
    localparam int unsigned SET_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,
    input logic i_flush,

    // blocks ahead of the fetch pointer
    input  logic       i_blk_valid,
    input  knp_vaddr_t i_blk_start,
    input  logic       i_blk_bad,
    output logic       o_blk_ready,

    // c1 probe of the itlb and the tags
    input  logic       i_probe_ok,
    output logic       o_probe_valid,
    output knp_vaddr_t o_probe_va,

    // c2 answer
    // the fault of the next line belongs to demand fetch
    /* verilator lint_off UNUSEDSIGNAL */
    input knp_tlb_resp_t i_tlb_resp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          i_tag_hit,

    // mshr request
    output logic              o_req_valid,
    output logic [LINE_W-1:0] o_req_line,
    output logic [ SET_W-1:0] o_req_set,
    input  logic              i_req_ok
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  // lines waiting for a probe, oldest at the head
  logic [DEPTH-1:0][VA_LINE_W-1:0] line_r;
  logic [PTR_W-1:0] head_r;
  logic [CNT_W-1:0] count_r;
  logic [CNT_W-1:0] sent_r;
  logic [CNT_W-1:0] count_nxt;
  logic [CNT_W-1:0] sent_nxt;

  // last line taken from a block
  logic last_valid_r;
  logic [VA_LINE_W-1:0] last_line_r;

  // block expansion
  logic [VA_LINE_W-1:0] first_line;
  logic [VA_LINE_W-1:0] second_line;
  logic need_first;
  logic need_second;
  logic blk_take;
  logic [1:0] push_count;
  logic [PTR_W-1:0] tail;

  // probe pipeline
  logic clear;
  logic issue;
  logic [PTR_W-1:0] issue_idx;
  logic c2_valid_r;
  logic [VA_LINE_W-1:0] c2_line_r;
  logic c2_live;
  logic c2_ask;
  logic c2_done;
  logic c2_retry;

  assign clear = i_flush || !i_enable;

  // a block needs its start line, and the next one from an upper-half start in the same page
  assign first_line = i_blk_start[VA_W-1:6];
  assign second_line = first_line + 1'b1;
  assign need_first = !(last_valid_r && (last_line_r == first_line));
  assign need_second = i_blk_start[5] && (i_blk_start[11:6] != '1);

  assign o_blk_ready = i_rst_n && !clear && (32'(count_r) + 2 <= DEPTH);
  assign blk_take = i_blk_valid && o_blk_ready && !i_blk_bad;
  assign push_count = blk_take ? (2'(need_first) + 2'(need_second)) : 2'd0;
  assign tail = head_r + PTR_W'(count_r);

  always_ff @(posedge i_clk) begin
    if (blk_take) begin
      if (need_first) line_r[tail] <= first_line;
      if (need_second) line_r[tail+PTR_W'(need_first)] <= second_line;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      last_valid_r <= 1'b0;
    end else if (blk_take) begin
      last_valid_r <= 1'b1;
      last_line_r  <= need_second ? second_line : first_line;
    end
  end

  // probe the oldest line not yet sent
  assign issue_idx = head_r + PTR_W'(sent_r);
  assign issue = i_rst_n && !clear && i_probe_ok && (sent_r < count_r);
  assign o_probe_valid = issue;
  assign o_probe_va = {line_r[issue_idx], 6'd0};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c2_valid_r <= 1'b0;
    end else begin
      c2_valid_r <= issue && !c2_retry;
    end
    if (issue) c2_line_r <= line_r[issue_idx];
  end

  // The c2 line is the head. A line that needs an mshr and gets none is probed again with the
  // lines behind it. A miss in the itlb or a fault drops the line because a prefetch never walks.
  assign c2_live = c2_valid_r && !clear;
  assign c2_ask = c2_live && i_tlb_resp.hit && (i_tlb_resp.fault == FAULT_NONE) && !i_tag_hit;
  assign c2_retry = c2_ask && !i_req_ok;
  assign c2_done = c2_live && !c2_retry;

  assign o_req_valid = c2_ask;
  assign o_req_line = i_tlb_resp.paddr[PA_W-1:6];
  assign o_req_set = c2_line_r[SET_W-1:0];

  always_comb begin
    count_nxt = count_r + CNT_W'(push_count) - CNT_W'(c2_done);
    if (c2_retry) sent_nxt = '0;
    else sent_nxt = sent_r + CNT_W'(issue) - CNT_W'(c2_done);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      head_r  <= '0;
      count_r <= '0;
      sent_r  <= '0;
    end else begin
      head_r  <= head_r + PTR_W'(c2_done);
      count_r <= count_nxt;
      sent_r  <= sent_nxt;
    end
  end

  /* verilator lint_off UNUSED */
  // a line needs no offset within it
  logic unused;
  assign unused = ^{i_tlb_resp.paddr[5:0], i_blk_start[4:0]};
  /* verilator lint_on UNUSED */

  a_depth_pow2 :
  assert property (@(posedge i_clk) ((DEPTH & (DEPTH - 1)) == 0) && (DEPTH >= 2));

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (32'(count_r) <= DEPTH) && (sent_r <= count_r));

  // at most the c1 and c2 lines are in flight
  a_sent_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(sent_r) <= 2);

  a_c2_is_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c2_live |-> ((sent_r != '0) && (c2_line_r == line_r[head_r])));

  a_probe_in_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_probe_valid |-> i_probe_ok);

  a_request_from_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid |-> c2_live);

endmodule
