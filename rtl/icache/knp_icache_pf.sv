module knp_icache_pf
  import knp_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned AHEAD = 8,
    localparam int unsigned LINE_W = PA_W - 6,
    localparam int unsigned VA_LINE_W = VA_W - 6,
    localparam int unsigned SET_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,
    input logic i_flush,

    // blocks ahead of the fetch pointer
    input  logic         i_blk_valid,
    input  knp_ftq_ptr_t i_blk_ptr,
    input  knp_vaddr_t   i_blk_start,
    input  logic         i_blk_bad,
    output logic         o_blk_ready,

    // blocks taken by demand fetch, and the ftq out of room
    input logic         i_seen_valid,
    input knp_ftq_ptr_t i_seen_ptr,
    input knp_vaddr_t   i_seen_start,
    input logic         i_ftq_full,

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
  localparam int unsigned REACH_W = $clog2(AHEAD + 1);

  // lines waiting for a probe, oldest at the head
  logic [DEPTH-1:0][VA_LINE_W-1:0] line_r;
  logic [PTR_W-1:0] head_r;
  logic [CNT_W-1:0] count_r;
  logic [CNT_W-1:0] sent_r;
  logic [CNT_W-1:0] count_nxt;
  logic [CNT_W-1:0] sent_nxt;

  // last line of the youngest block seen, and the lines queued past it
  logic anchor_valid_r;
  knp_ftq_ptr_t anchor_ptr_r;
  logic [VA_LINE_W-1:0] anchor_line_r;
  logic [REACH_W-1:0] reach_r;
  logic ftq_full_r;

  // block expansion
  logic [VA_LINE_W-1:0] first_line;
  logic [VA_LINE_W-1:0] second_line;
  logic [VA_LINE_W-1:0] first_delta;
  logic has_second;
  logic blk_fetched;
  logic need_first;
  logic need_second;
  logic blk_take;
  logic [1:0] push_count;
  logic [PTR_W-1:0] tail;

  // run-ahead past the youngest block
  logic [VA_LINE_W-1:0] ahead_line;
  logic ahead_push;
  logic seen_take;
  logic [VA_LINE_W-1:0] seen_line;
  logic seen_upper;
  logic anchor_load;
  knp_ftq_ptr_t anchor_ptr_nxt;
  logic [VA_LINE_W-1:0] anchor_line_nxt;
  logic [VA_LINE_W-1:0] anchor_delta;
  logic [REACH_W-1:0] reach_nxt;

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

  // A block needs its start line, and the next one from an upper-half start in the same page.
  // Lines from the anchor up to its reach are queued already, and a block that demand fetch
  // takes in the same cycle is looked up there.
  assign blk_fetched = i_seen_valid && (i_seen_ptr == i_blk_ptr);
  assign first_line = i_blk_start[VA_W-1:6];
  assign second_line = first_line + 1'b1;
  assign has_second = i_blk_start[5] && (i_blk_start[11:6] != '1);
  assign first_delta = first_line - anchor_line_r;
  assign need_first = !blk_fetched && !(anchor_valid_r && (first_delta <= VA_LINE_W'(reach_r)));
  assign need_second = !blk_fetched && has_second &&
      !(anchor_valid_r && (first_delta < VA_LINE_W'(reach_r)));

  assign o_blk_ready = i_rst_n && !clear && (32'(count_r) + 2 <= DEPTH);
  assign blk_take = i_blk_valid && o_blk_ready && !i_blk_bad;
  assign tail = head_r + PTR_W'(count_r);

  // With the ftq full and every block taken, the lines that follow the youngest block are
  // queued, so that misses beyond the reach of the ftq still overlap. The run stops at the
  // page end because the next page may not be mapped.
  assign ahead_line = anchor_line_r + VA_LINE_W'(reach_r) + 1'b1;
  assign ahead_push = i_rst_n && !clear && ftq_full_r && !i_blk_valid && anchor_valid_r &&
      (32'(reach_r) < AHEAD) && (32'(count_r) < DEPTH) && (ahead_line[5:0] != '0);

  assign push_count = blk_take ? (2'(need_first) + 2'(need_second)) : 2'(ahead_push);

  always_ff @(posedge i_clk) begin
    if (blk_take) begin
      if (need_first) line_r[tail] <= first_line;
      if (need_second) line_r[tail+PTR_W'(need_first)] <= second_line;
    end else if (ahead_push) begin
      line_r[tail] <= ahead_line;
    end
  end

  // the anchor follows the youngest block taken here or by demand fetch
  assign seen_line  = i_seen_start[VA_W-1:6];
  assign seen_upper = i_seen_start[5] && (i_seen_start[11:6] != '1);
  assign seen_take  = i_seen_valid && !(blk_take && !ptr_younger(i_seen_ptr, i_blk_ptr));

  always_comb begin
    anchor_load = 1'b0;
    anchor_ptr_nxt = anchor_ptr_r;
    anchor_line_nxt = anchor_line_r;
    if (seen_take && (!anchor_valid_r || ptr_younger(i_seen_ptr, anchor_ptr_r))) begin
      anchor_load = 1'b1;
      anchor_ptr_nxt = i_seen_ptr;
      anchor_line_nxt = seen_line + VA_LINE_W'(seen_upper);
    end else if (blk_take && (!anchor_valid_r || ptr_younger(i_blk_ptr, anchor_ptr_r))) begin
      anchor_load = 1'b1;
      anchor_ptr_nxt = i_blk_ptr;
      anchor_line_nxt = has_second ? second_line : first_line;
    end
  end

  // a new anchor inside the queued run keeps the rest of the run
  assign anchor_delta = anchor_line_nxt - anchor_line_r;

  always_comb begin
    reach_nxt = reach_r + REACH_W'(ahead_push);
    if (anchor_load) begin
      if (anchor_valid_r && (anchor_delta <= VA_LINE_W'(reach_nxt)))
        reach_nxt = reach_nxt - REACH_W'(anchor_delta);
      else reach_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      anchor_valid_r <= 1'b0;
      reach_r <= '0;
    end else begin
      anchor_valid_r <= anchor_valid_r || anchor_load;
      reach_r <= reach_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (anchor_load) begin
      anchor_ptr_r  <= anchor_ptr_nxt;
      anchor_line_r <= anchor_line_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ftq_full_r <= 1'b0;
    else ftq_full_r <= i_ftq_full;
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
  assign unused = ^{i_tlb_resp.paddr[5:0], i_blk_start[4:0], i_seen_start[4:0]};
  /* verilator lint_on UNUSED */

  a_depth_pow2 :
  assert property (@(posedge i_clk) ((DEPTH & (DEPTH - 1)) == 0) && (DEPTH >= 2));

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (32'(count_r) <= DEPTH) && (sent_r <= count_r));

  // at most the c1 and c2 lines are in flight
  a_sent_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(sent_r) <= 2);

  a_reach_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(reach_r) <= AHEAD);

  // run-ahead lines never leave the page of the anchor
  a_ahead_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ahead_push |-> (ahead_line[VA_LINE_W-1:6] == anchor_line_r[VA_LINE_W-1:6]));

  a_c2_is_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c2_live |-> ((sent_r != '0) && (c2_line_r == line_r[head_r])));

  a_probe_in_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_probe_valid |-> i_probe_ok);

  a_request_from_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid |-> c2_live);

endmodule
