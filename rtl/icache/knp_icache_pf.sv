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

  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned REACH_W = $clog2(AHEAD + 1);
  localparam int unsigned PAGE_LINE_W = 6;

  // listed lines, oldest first and packed from entry 0
  logic [DEPTH-1:0][VA_LINE_W-1:0] line_r;
  logic [DEPTH-1:0] ahead_r;
  knp_ftq_ptr_t [DEPTH-1:0] ptr_r;
  logic [DEPTH-1:0] probing_r;
  logic [DEPTH-1:0] missed_r;
  logic [DEPTH-1:0] gone_r;
  logic [CNT_W-1:0] count_r;
  logic [DEPTH-1:0][VA_LINE_W-1:0] line_nxt;
  logic [DEPTH-1:0] ahead_nxt;
  knp_ftq_ptr_t [DEPTH-1:0] ptr_nxt;
  logic [DEPTH-1:0] probing_nxt;
  logic [DEPTH-1:0] missed_nxt;
  logic [DEPTH-1:0] gone_nxt;
  logic [CNT_W-1:0] count_nxt;

  // last line of the youngest block seen, and the lines queued past it
  logic anchor_valid_r;
  knp_ftq_ptr_t anchor_ptr_r;
  logic [VA_LINE_W-1:0] anchor_line_r;
  logic [REACH_W-1:0] reach_r;
  logic ftq_full_r;

  // block taken by demand fetch in the previous cycle
  logic seen_valid_r;
  knp_ftq_ptr_t seen_ptr_r;

  // block expansion
  logic [VA_LINE_W-1:0] first_line;
  logic [VA_LINE_W-1:0] second_line;
  logic [VA_LINE_W-1:0] first_delta;
  logic has_second;
  logic blk_fetched;
  logic need_first;
  logic need_second;
  logic blk_take;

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

  // entries that demand fetch has passed
  logic [DEPTH-1:0] valid;
  logic [DEPTH-1:0] in_reach;
  logic [DEPTH-1:0] passed;

  // probe pipeline
  logic clear;
  logic [DEPTH-1:0] eligible;
  logic issue;
  logic [IDX_W-1:0] issue_idx;
  logic c2_valid;
  logic [VA_LINE_W-1:0] c2_line_r;
  logic c2_live;
  logic c2_ask;
  logic c2_refused;
  logic c2_done;

  // translated line that missed and waits for an mshr
  logic [LINE_W-1:0] held_line_r;
  logic [SET_W-1:0] held_set_r;
  logic held_valid;
  logic held_ahead;
  logic held_ask;
  logic held_done;
  logic held_back;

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

  // With the ftq full and every block taken, the lines that follow the youngest block are
  // queued, so that misses beyond the reach of the ftq still overlap. The run stops at the
  // page end because the next page may not be mapped.
  assign ahead_line = anchor_line_r + VA_LINE_W'(reach_r) + 1'b1;
  assign ahead_push = i_rst_n && !clear && ftq_full_r && !i_blk_valid && anchor_valid_r &&
      (32'(reach_r) < AHEAD) && (32'(count_r) < DEPTH) && (ahead_line[5:0] != '0);

  // the anchor follows the youngest block taken here or by demand fetch
  assign seen_line = i_seen_start[VA_W-1:6];
  assign seen_upper = i_seen_start[5] && (i_seen_start[11:6] != '1);
  assign seen_take = i_seen_valid && !(blk_take && !ptr_younger(i_seen_ptr, i_blk_ptr));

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
    if (!i_rst_n) begin
      ftq_full_r   <= 1'b0;
      seen_valid_r <= 1'b0;
    end else begin
      ftq_full_r   <= i_ftq_full;
      seen_valid_r <= i_seen_valid;
    end
    seen_ptr_r <= i_seen_ptr;
  end

  // A line leaves the list once demand fetch has passed it, so that the list never fills with
  // lines that demand looks up itself. A block line is passed when demand takes its block or a
  // younger one. A run-ahead line is passed when it no longer lies between the anchor and the
  // end of the reach, which happens when a block covers it or the code leaves the run.
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      valid[i] = (32'(i) < 32'(count_r));
      in_reach[i] = anchor_valid_r &&
          (line_r[i][VA_LINE_W-1:PAGE_LINE_W] == anchor_line_r[VA_LINE_W-1:PAGE_LINE_W]) &&
          ((line_r[i][PAGE_LINE_W-1:0] - anchor_line_r[PAGE_LINE_W-1:0] - 1'b1) <
           PAGE_LINE_W'(reach_r));
      passed[i] = valid[i] &&
          (ahead_r[i] ? !in_reach[i] : (seen_valid_r && !ptr_younger(ptr_r[i], seen_ptr_r)));
    end
  end

  // Probe the oldest line that waits, while no missed line holds the mshr port. A run-ahead
  // line waits while the ftq has room, because the blocks the bpu writes next are looked up by
  // demand fetch, and past the last block of a stream the line would only cost a burst.
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      eligible[i] = valid[i] && !probing_r[i] && !missed_r[i] && !gone_r[i] && !passed[i] &&
          (!ahead_r[i] || ftq_full_r);
    end
    issue_idx = '0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (eligible[i]) issue_idx = IDX_W'(i);
    end
  end

  assign issue = i_rst_n && !clear && i_probe_ok && !held_valid && (eligible != '0);
  assign o_probe_valid = issue;
  assign o_probe_va = {line_r[issue_idx], 6'd0};

  always_ff @(posedge i_clk) begin
    if (issue) c2_line_r <= line_r[issue_idx];
  end

  // A miss in the itlb or a fault drops the line because a prefetch never walks. A line that
  // misses in the tags and gets no mshr keeps its physical line and asks again in every cycle,
  // so the probe needs only a free c1 cycle. Asking every cycle also merges it with a fill of
  // the same line that completes meanwhile, which is never fetched twice. The probe behind it
  // is dropped.
  assign c2_valid = (probing_r != '0);
  assign c2_live = c2_valid && !clear;
  assign c2_ask = c2_live && i_tlb_resp.hit && (i_tlb_resp.fault == FAULT_NONE) && !i_tag_hit;
  assign c2_refused = c2_ask && !i_req_ok;
  assign c2_done = c2_live && !c2_refused;

  // a missed run-ahead line goes back to wait once the ftq has room
  assign held_valid = (missed_r != '0);
  assign held_ahead = ((missed_r & ahead_r) != '0);
  assign held_ask = held_valid && !clear && (!held_ahead || ftq_full_r);
  assign held_done = held_ask && i_req_ok;
  assign held_back = held_valid && held_ahead && !ftq_full_r;

  assign o_req_valid = c2_ask || held_ask;
  assign o_req_line = held_valid ? held_line_r : i_tlb_resp.paddr[PA_W-1:6];
  assign o_req_set = held_valid ? held_set_r : c2_line_r[SET_W-1:0];

  always_ff @(posedge i_clk) begin
    if (c2_refused) begin
      held_line_r <= i_tlb_resp.paddr[PA_W-1:6];
      held_set_r  <= c2_line_r[SET_W-1:0];
    end
  end

  // List update: drop passed lines, close the gaps, then append. A line that the probe or the
  // mshrs have finished leaves one cycle later, so that only its state bits wait for the mshr
  // answer and the shifts depend on registers.
  always_comb begin
    logic [CNT_W-1:0] kept;
    logic keep;
    line_nxt = line_r;
    ahead_nxt = ahead_r;
    ptr_nxt = ptr_r;
    probing_nxt = '0;
    missed_nxt = '0;
    gone_nxt = '0;
    kept = '0;
    for (int i = 0; i < DEPTH; i++) begin
      keep = valid[i] && !passed[i] && !gone_r[i];
      if (keep) begin
        line_nxt[kept[IDX_W-1:0]] = line_r[i];
        ahead_nxt[kept[IDX_W-1:0]] = ahead_r[i];
        ptr_nxt[kept[IDX_W-1:0]] = ptr_r[i];
        probing_nxt[kept[IDX_W-1:0]] = issue && !c2_refused && (issue_idx == IDX_W'(i));
        missed_nxt[kept[IDX_W-1:0]] = (missed_r[i] && !held_back && !held_done) ||
            (probing_r[i] && c2_refused);
        gone_nxt[kept[IDX_W-1:0]] = (probing_r[i] && c2_done) || (missed_r[i] && held_done);
        kept = kept + 1'b1;
      end
    end

    if (blk_take) begin
      if (need_first) begin
        line_nxt[kept[IDX_W-1:0]] = first_line;
        ahead_nxt[kept[IDX_W-1:0]] = 1'b0;
        ptr_nxt[kept[IDX_W-1:0]] = i_blk_ptr;
        kept = kept + 1'b1;
      end
      if (need_second) begin
        line_nxt[kept[IDX_W-1:0]] = second_line;
        ahead_nxt[kept[IDX_W-1:0]] = 1'b0;
        ptr_nxt[kept[IDX_W-1:0]] = i_blk_ptr;
        kept = kept + 1'b1;
      end
    end else if (ahead_push) begin
      line_nxt[kept[IDX_W-1:0]] = ahead_line;
      ahead_nxt[kept[IDX_W-1:0]] = 1'b1;
      ptr_nxt[kept[IDX_W-1:0]] = anchor_ptr_r;
      kept = kept + 1'b1;
    end
    count_nxt = kept;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      count_r   <= '0;
      probing_r <= '0;
      missed_r  <= '0;
      gone_r    <= '0;
    end else begin
      count_r   <= count_nxt;
      probing_r <= probing_nxt;
      missed_r  <= missed_nxt;
      gone_r    <= gone_nxt;
    end
  end

  // The lines are reset because the idle probe address reads line 0 and addresses the tag valids.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) line_r <= '0;
    else line_r <= line_nxt;
  end

  always_ff @(posedge i_clk) begin
    ahead_r <= ahead_nxt;
    ptr_r   <= ptr_nxt;
  end

  /* verilator lint_off UNUSED */
  // a line needs no offset within it
  logic unused;
  assign unused = ^{i_tlb_resp.paddr[5:0], i_blk_start[4:0], i_seen_start[4:0]};
  /* verilator lint_on UNUSED */

  a_depth_pow2 :
  assert property (@(posedge i_clk) ((DEPTH & (DEPTH - 1)) == 0) && (DEPTH >= 2));

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH);

  // at most the c2 line is probing, and only a listed one
  a_one_probing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      probing_r
  ) && ((probing_r & ~valid) == '0));

  // the mshr port serves the c2 probe or the missed line, never both
  a_one_asker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      missed_r
  ) && ((missed_r & ~valid) == '0) && !(c2_valid && held_valid));

  a_c2_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c2_valid |-> (c2_line_r == line_r[$clog2(
      probing_r
  )]));

  a_reach_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(reach_r) <= AHEAD);

  // run-ahead lines never leave the page of the anchor
  a_ahead_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ahead_push |-> (ahead_line[VA_LINE_W-1:6] == anchor_line_r[VA_LINE_W-1:6]));

  // appends always fit
  a_push_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_nxt) <= DEPTH);

  a_probe_in_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_probe_valid |-> i_probe_ok);

  a_probe_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_probe_valid |-> (!passed[issue_idx] && (!ahead_r[issue_idx] || ftq_full_r)));

  a_request_from_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid |-> (c2_live || held_valid));

endmodule
