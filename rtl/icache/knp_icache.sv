module knp_icache
  import knp_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 32,
    parameter int unsigned RETRY_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // fetch requests
    input  logic           i_fetch_valid,
    input  knp_fetch_req_t i_fetch,
    output logic           o_fetch_ready,

    // blocks ahead of the fetch pointer, for the prefetcher
    input  logic           i_pf_en,
    input  logic           i_pf_valid,
    input  knp_fetch_req_t i_pf,
    output logic           o_pf_ready,
    input  logic           i_ftq_full,

    input knp_flush_t i_flush,
    input logic       i_fence_i,
    input logic       i_invalidate,

    // blocks served by the micro-op cache, by ftq index
    input logic [FTQ_DEPTH-1:0] i_uc_served,

    // itlb
    output logic          o_tlb_req_valid,
    output knp_tlb_req_t  o_tlb_req,
    input  knp_tlb_resp_t i_tlb_resp,
    output logic          o_tlb_walk_ok,

    // blocks to the aligner
    output logic           o_blk_valid,
    output knp_fetch_blk_t o_blk,
    input  logic           i_blk_ready,

    // axi4 read master
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [           7:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic [           2:0] o_axi_arprot,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,

    // line replaced by a fill
    output logic       o_evict_valid,
    output logic [7:0] o_evict_set,
    output logic [1:0] o_evict_way,

    output logic       o_miss,
    output logic       o_pf_issued,
    output logic [1:0] o_pf_used
);

  localparam int unsigned WAYS = 4;
  localparam int unsigned SETS = 256;
  localparam int unsigned SET_W = 8;
  localparam int unsigned WAY_W = 2;
  localparam int unsigned TAG_W = PA_W - 12;
  localparam int unsigned LINE_ADDR_W = PA_W - 6;
  localparam int unsigned PAGE_LINE_W = $clog2(PAGE_BYTES / LINE_BYTES);
  localparam int unsigned VA_LINE_W = VA_W - 6;
  localparam int unsigned HALF_PARCELS = WINDOW_PARCELS;
  localparam int unsigned HALF_W = HALF_PARCELS * PARCEL_W;
  localparam int unsigned HALF_PD_W = HALF_PARCELS * $bits(knp_pd_t);
  localparam int unsigned ID_W = AXI_ID_W;
  localparam int unsigned Q_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned Q_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned RETRY_W = LINE_ADDR_W + SET_W + 2;
  localparam int unsigned RETRY_CNT_W = $clog2(RETRY_DEPTH + 1);
  localparam int unsigned RETRY_PTR_W = $clog2(RETRY_DEPTH);

  // arprot: unprivileged, secure, instruction
  localparam logic [2:0] FETCH_PROT = 3'b100;

  // block waiting for a fill, an mshr or its turn
  typedef struct packed {
    knp_ftq_ptr_t                ptr;
    knp_vaddr_t                  start;
    logic                        bad;
    logic                        part;
    logic                        missed;
    logic [1:0]                  wait_line;
    logic [1:0][ID_W-1:0]        wait_id;
    logic [1:0]                  wait_slot;
    logic [1:0][RETRY_PTR_W-1:0] slot;
    logic                        wait_any;
    logic [1:0]                  err;
  } entry_t;

  // completion from the mshrs
  logic invalidate;
  logic free_valid;
  logic [ID_W-1:0] free_id;
  logic free_err;
  logic done_valid;
  logic [ID_W-1:0] done_id;
  logic done_write;
  logic done_err;
  logic [LINE_ADDR_W-1:0] done_line;
  logic [SET_W-1:0] done_set;
  logic [2*HALF_W-1:0] done_data;
  logic done_pf;

  // wait queue
  entry_t [QUEUE_DEPTH-1:0] queue_r;
  entry_t [QUEUE_DEPTH-1:0] queue_nxt;
  logic [Q_PTR_W-1:0] head_r;
  logic [Q_PTR_W-1:0] head_nxt;
  logic [Q_CNT_W-1:0] count_r;
  logic [Q_CNT_W-1:0] count_nxt;
  logic [Q_PTR_W-1:0] tail;
  logic [Q_PTR_W-1:0] replay_idx;
  entry_t replay_entry;
  logic replay_ready;

  // fetch held while c1 replays
  logic hold_valid_r;
  logic hold_fill_r;
  logic hold_follow_r;
  entry_t hold_r;
  knp_ftq_ptr_t hold_prev_r;
  logic hold_go;
  logic hold_push;
  logic hold_keep;
  logic hold_load;
  logic fetch_hold;
  logic follow_ok_r;
  logic [VA_LINE_W-1:0] follow_line_r;
  knp_ftq_ptr_t follow_ptr_r;
  entry_t fetch_entry;
  logic fetch_follows;

  // c1
  logic fill_stall;
  logic replay_go;
  logic fetch_go;
  logic c1_valid;
  entry_t c1_entry;
  logic c1_from_queue;
  knp_vaddr_t c1_va;
  logic space_ok;

  // c2
  logic c2_valid_r;
  logic c2_from_queue_r;
  logic c2_kill_r;
  entry_t c2_r;
  knp_vaddr_t c2_va_r;
  logic c2_replay;
  logic c2_served;
  logic c2_drop;
  logic c2_early;
  logic c2_live;
  logic [3:0] c2_ofs;
  logic c2_upper;
  logic c2_cross;
  logic need_a;
  logic need_b;
  logic tlb_ok;
  knp_fault_e tlb_fault;
  logic lookup;
  logic lookup_early;
  logic [TAG_W-1:0] pa_tag;
  logic [LINE_ADDR_W-1:0] pa_line_a;
  logic [WAYS-1:0] hit_way_a;
  logic [WAYS-1:0] hit_way_b;
  logic hit_a;
  logic hit_b;
  logic miss_a;
  logic miss_b;
  logic ok_a;
  logic ok_b;
  logic complete;
  logic straddle;
  logic order_ok;
  logic out_accept;
  logic deliver_full;
  logic deliver_part;
  logic fail;
  entry_t c2_entry;

  // array read data
  logic [WAYS-1:0][TAG_W-1:0] tag_a;
  logic [WAYS-1:0][TAG_W-1:0] tag_b;
  logic [WAYS-1:0] valid_a;
  logic [WAYS-1:0] valid_b;
  logic [WAYS-1:0][HALF_W-1:0] half0_data;
  logic [WAYS-1:0][HALF_W-1:0] half1_data;
  logic [WAYS-1:0][HALF_PD_W-1:0] half0_pd;
  logic [WAYS-1:0][HALF_PD_W-1:0] half1_pd;
  logic [1:0] touch_valid;
  logic [1:0][SET_W-1:0] touch_set;
  logic [1:0][WAY_W-1:0] touch_way;

  // block assembly
  logic [2*HALF_PARCELS-1:0][PARCEL_W-1:0] span_parcel;
  knp_pd_t [2*HALF_PARCELS-1:0] span_pd;
  knp_fault_e [2*HALF_PARCELS-1:0] span_fault;
  logic [2*HALF_PARCELS-1:0] span_past_page;
  knp_fault_e half0_fault;
  knp_fault_e half1_fault;
  knp_fetch_blk_t blk;
  knp_fetch_blk_t merged;

  // output register
  logic out_valid_r;
  logic out_pending_r;
  knp_fetch_blk_t out_r;

  // mshr requests: a retried miss, then lines a and b of c2
  logic [2:0] req_valid;
  logic [2:0][LINE_ADDR_W-1:0] req_line;
  logic [2:0][SET_W-1:0] req_set;
  logic [2:0][1:0] req_beat;
  logic [2:0] req_ok;
  logic [2:0][ID_W-1:0] req_id;
  logic [2:0] req_new;
  logic [2:0] req_done;
  logic [2:0] req_err;
  logic [RETRY_DEPTH-1:0][RETRY_W-1:0] retry_r;
  logic [RETRY_PTR_W-1:0] retry_head_r;
  logic [RETRY_CNT_W-1:0] retry_count_r;
  logic [RETRY_PTR_W-1:0] retry_tail;
  logic retry_valid;
  logic retry_pop;
  logic retry_push;
  logic retry_push_line;
  logic [RETRY_W-1:0] retry_push_data;
  logic [1:0] refused;
  logic [1:0] repeated;
  logic [1:0][RETRY_PTR_W-1:0] repeated_slot;
  logic demand_alloc;
  logic [MSHR_COUNT-1:0] mshr_busy;
  logic [ID_W-1:0] pf_req_id;
  logic pf_req_new;
  logic pf_req_done;
  logic pf_req_err;

  function automatic logic [WAY_W-1:0] way_of(logic [WAYS-1:0] onehot);
    logic [WAY_W-1:0] way;
    way = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (onehot[w]) way = WAY_W'(w);
    end
    return way;
  endfunction

  // the next page starts where a straddler's upper parcel lies
  function automatic knp_vaddr_t access_va(logic part, knp_vaddr_t start);
    return part ? {start[VA_W-1:12] + 1'b1, 12'h000} : start;
  endfunction

  // c1 source: fills first, then replays, then new blocks
  assign fill_stall = done_valid;
  assign tail = head_r + Q_PTR_W'(count_r);
  assign c2_replay = c2_valid_r && c2_from_queue_r && !c2_kill_r;
  assign replay_idx = head_r + Q_PTR_W'(c2_replay);
  assign replay_entry = queue_r[replay_idx];
  assign replay_ready = (32'(count_r) > 32'(c2_replay)) && (replay_entry.wait_line == '0) &&
      (replay_entry.wait_slot == '0) && !replay_entry.wait_any;
  assign space_ok = (32'(count_r) + 32'(c2_valid_r && !c2_from_queue_r) + 32'(hold_valid_r)) <
      QUEUE_DEPTH;

  // A block offered during a fill write is taken into the hold register, so that the micro-op
  // cache can look it up in that cycle. In the first cycle without a fill it takes c1 as a new
  // block would have, behind a ready replay, and the ftq waits until then. Any other held block
  // that needs a lookup goes ahead of replays.
  assign hold_go = i_rst_n && !fill_stall && hold_valid_r &&
      !(hold_fill_r ? replay_ready : hold_follow_r);
  assign replay_go = i_rst_n && !fill_stall && !hold_go && replay_ready;
  assign o_fetch_ready = i_rst_n && !(hold_valid_r && (fill_stall || hold_fill_r)) && space_ok &&
      (32'(retry_count_r) + 2 < RETRY_DEPTH);
  assign fetch_go = i_fetch_valid && o_fetch_ready;
  assign fetch_hold = fetch_go && (fill_stall || hold_go || replay_ready);
  assign c1_valid = replay_go || hold_go || (fetch_go && !fetch_hold);
  assign c1_from_queue = replay_go;

  always_comb begin
    fetch_entry = '0;
    fetch_entry.ptr = i_fetch.ptr;
    fetch_entry.start = i_fetch.start;
    fetch_entry.bad = i_fetch.bad;
  end

  always_comb begin
    if (replay_go) c1_entry = replay_entry;
    else if (hold_go) c1_entry = hold_r;
    else c1_entry = fetch_entry;
  end

  // A block in the lower half of the line that the previous block waits on
  // as its second line is queued without a lookup and takes over that wait.
  // The previous block must have left c1 already, so it is in the queue when
  // this one is written. The replay still looks the block up in full.
  assign fetch_follows = follow_ok_r && !hold_go && !i_fetch.bad && !i_fetch.start[5] &&
      (i_fetch.start[VA_W-1:6] == follow_line_r);

  assign hold_keep = hold_valid_r && !hold_go && !hold_push && !flush_hits(i_flush, hold_r.ptr);
  assign hold_load = fetch_hold && !flush_hits(i_flush, i_fetch.ptr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
      hold_fill_r  <= 1'b0;
      follow_ok_r  <= 1'b0;
    end else begin
      hold_valid_r <= hold_keep || hold_load;
      hold_fill_r  <= hold_load ? fill_stall : (hold_fill_r && fill_stall);
      if (i_flush.valid || fetch_hold) begin
        follow_ok_r <= 1'b0;
      end else if (c1_valid && !c1_from_queue) begin
        follow_ok_r <= c1_entry.start[5] && (c1_entry.start[11:6] != '1) && !c1_entry.bad;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_hold) begin
      hold_r <= fetch_entry;
      hold_follow_r <= fetch_follows;
      hold_prev_r <= follow_ptr_r;
    end
    if (c1_valid && !c1_from_queue) begin
      follow_line_r <= c1_entry.start[VA_W-1:6] + 1'b1;
      follow_ptr_r  <= c1_entry.ptr;
    end
  end

  assign c1_va = access_va(c1_entry.part, c1_entry.start);

  // prefetch probe in a free c1 cycle
  logic pf_probe;
  knp_vaddr_t pf_probe_va;
  logic [1:0] pf_used_line;

  assign o_tlb_req_valid = c1_valid || pf_probe;
  assign o_tlb_req.vaddr = c1_valid ? c1_va : pf_probe_va;
  assign o_tlb_req.bad   = c1_valid && c1_entry.bad;

  knp_icache_data #(
      .WAYS(WAYS),
      .SETS(SETS)
  ) u_data (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rd_valid   ((c1_valid && !c1_entry.bad) || pf_probe),
      .i_rd_set     (c1_valid ? c1_va[13:6] : pf_probe_va[13:6]),
      .i_rd_upper   (c1_valid && c1_va[5]),
      .i_rd_data    (c1_valid),
      .o_tag_a      (tag_a),
      .o_tag_b      (tag_b),
      .o_valid_a    (valid_a),
      .o_valid_b    (valid_b),
      .o_half0_data (half0_data),
      .o_half1_data (half1_data),
      .o_half0_pd   (half0_pd),
      .o_half1_pd   (half1_pd),
      .i_touch_valid(touch_valid),
      .i_touch_set  (touch_set),
      .i_touch_way  (touch_way),
      .o_touch_pf   (pf_used_line),
      .i_fill_valid (done_write),
      .i_fill_set   (done_set),
      .i_fill_tag   (done_line[LINE_ADDR_W-1:6]),
      .i_fill_line  (done_data),
      .i_fill_pf    (done_pf),
      .i_fence      (invalidate),
      .o_evict_valid(o_evict_valid),
      .o_evict_set  (o_evict_set),
      .o_evict_way  (o_evict_way)
  );

  // the apb flush invalidates like fence.i but keeps the retry list, because no flush drops the
  // blocks that wait on it
  assign invalidate = i_fence_i || i_invalidate;

  // c1 to c2
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c2_valid_r <= 1'b0;
      c2_from_queue_r <= 1'b0;
      c2_kill_r <= 1'b0;
    end else begin
      c2_valid_r <= c1_valid && !flush_hits(i_flush, c1_entry.ptr);
      c2_from_queue_r <= c1_from_queue;
      c2_kill_r <= c2_replay && (fail || deliver_part);
    end
  end

  always_ff @(posedge i_clk) begin
    if (c1_valid) begin
      c2_r <= c1_entry;
      c2_va_r <= c1_va;
    end
  end

  // c2 lookup; a block that the micro-op cache serves is dropped here, and leaves the queue if it
  // came from there
  // The served flags and the flush arrive late, so a miss goes to the mshrs
  // without them and is killed there at the end of the cycle.
  assign c2_served = i_uc_served[c2_r.ptr[FTQ_IDX_W-1:0]];
  assign c2_drop = c2_served || flush_hits(i_flush, c2_r.ptr);
  assign c2_early = c2_valid_r && !(c2_from_queue_r && c2_kill_r);
  assign c2_live = c2_early && !c2_drop;

  assign c2_ofs = c2_va_r[4:1];
  assign c2_upper = c2_va_r[5];
  assign c2_cross = (c2_va_r[11:5] == '1);
  assign need_a = !c2_r.bad;
  assign need_b = !c2_r.bad && c2_upper && !c2_cross;

  assign tlb_ok = i_tlb_resp.hit;
  always_comb begin
    tlb_fault = i_tlb_resp.fault;
    if (c2_r.bad && (tlb_fault == FAULT_NONE)) tlb_fault = FAULT_ACCESS;
  end

  assign lookup_early = c2_early && tlb_ok && (tlb_fault == FAULT_NONE);
  assign lookup = lookup_early && !c2_drop;
  assign o_tlb_walk_ok = c2_live;
  assign pa_tag = i_tlb_resp.paddr[PA_W-1:12];
  assign pa_line_a = i_tlb_resp.paddr[PA_W-1:6];

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      hit_way_a[w] = valid_a[w] && (tag_a[w] == pa_tag);
      hit_way_b[w] = valid_b[w] && (tag_b[w] == pa_tag);
    end
  end

  assign hit_a = (hit_way_a != '0);
  assign hit_b = (hit_way_b != '0);
  assign miss_a = lookup_early && need_a && !c2_r.err[0] && !hit_a;
  assign miss_b = lookup_early && need_b && !c2_r.err[1] && !hit_b && (i_tlb_resp.fault_next == FAULT_NONE);
  assign ok_a = !need_a || (tlb_fault != FAULT_NONE) || c2_r.err[0] || hit_a;
  assign ok_b = !need_b || (tlb_fault != FAULT_NONE) || (i_tlb_resp.fault_next != FAULT_NONE) ||
      c2_r.err[1] || hit_b;
  assign complete = tlb_ok && ok_a && ok_b;

  // misses go to the mshrs, the oldest refused line first
  assign req_valid = {miss_b, miss_a, retry_valid};
  assign {req_line[0], req_set[0], req_beat[0]} = retry_r[retry_head_r];
  assign req_line[1] = pa_line_a;
  // Line b is asked for only inside the page of line a, so only the line bits
  // of the page offset are incremented, off the carry of the translated bits.
  assign req_line[2] = {pa_line_a[LINE_ADDR_W-1:PAGE_LINE_W], pa_line_a[PAGE_LINE_W-1:0] + 1'b1};
  assign req_set[1] = c2_va_r[13:6];
  assign req_set[2] = c2_va_r[13:6] + 1'b1;
  assign req_beat[1] = c2_va_r[5:4];
  assign req_beat[2] = 2'd0;

  // lines refused for want of an mshr are kept in order and take the next
  // free one. New misses may allocate only when none is kept, because a
  // younger block would otherwise take every mshr that frees. A block waits
  // on the slot of its refused line and learns the mshr when the slot leaves.
  assign retry_valid = (retry_count_r != '0);
  assign retry_pop = retry_valid && req_ok[0];
  assign retry_tail = retry_head_r + RETRY_PTR_W'(retry_count_r);
  assign demand_alloc = !retry_valid;

  // a line is listed once, so it is never fetched twice
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      refused[l] = req_valid[l+1] && !c2_drop && !req_ok[l+1];
      repeated[l] = 1'b0;
      repeated_slot[l] = '0;
      for (int i = 0; i < RETRY_DEPTH; i++) begin
        if ((32'(RETRY_PTR_W'(32'(i) - 32'(retry_head_r))) < 32'(retry_count_r)) &&
            ({req_line[l+1], req_set[l+1]} == retry_r[i][RETRY_W-1:2])) begin
          repeated[l] = 1'b1;
          repeated_slot[l] = RETRY_PTR_W'(i);
        end
      end
    end
  end

  assign retry_push_line = !(refused[0] && !repeated[0]);
  assign retry_push = ((refused[0] && !repeated[0]) || (refused[1] && !repeated[1])) &&
      (32'(retry_count_r) < RETRY_DEPTH);
  assign retry_push_data = retry_push_line ? {req_line[2], req_set[2], req_beat[2]} :
      {req_line[1], req_set[1], req_beat[1]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_fence_i) begin
      retry_head_r  <= '0;
      retry_count_r <= '0;
    end else begin
      retry_head_r  <= retry_head_r + RETRY_PTR_W'(retry_pop);
      retry_count_r <= retry_count_r + RETRY_CNT_W'(retry_push) - RETRY_CNT_W'(retry_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (retry_push) retry_r[retry_tail] <= retry_push_data;
  end

  // a block refused without a slot also waits for an mshr
  logic demand_waiting;

  always_comb begin
    demand_waiting = retry_valid;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if ((32'(Q_PTR_W'(32'(i) - 32'(head_r))) < 32'(count_r)) && queue_r[i].wait_any) begin
        demand_waiting = 1'b1;
      end
    end
  end

  // prefetcher
  logic pf_probe_ok;
  logic pf_req_valid;
  logic [LINE_ADDR_W-1:0] pf_req_line;
  logic [SET_W-1:0] pf_req_set;
  logic pf_req_ok;
  logic [1:0] pf_used_mshr;

  // probes take the c1 cycles that demand leaves free, and only while an mshr is free for them
  assign pf_probe_ok = i_rst_n && !fill_stall && !c1_valid && !demand_waiting && (mshr_busy != '1);

  knp_icache_pf u_pf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_enable     (i_pf_en),
      .i_flush      (i_flush.valid || invalidate),
      .i_blk_valid  (i_pf_valid),
      .i_blk_ptr    (i_pf.ptr),
      .i_blk_start  (i_pf.start),
      .i_blk_bad    (i_pf.bad),
      .o_blk_ready  (o_pf_ready),
      .i_seen_valid (fetch_go && !i_fetch.bad),
      .i_seen_ptr   (i_fetch.ptr),
      .i_seen_start (i_fetch.start),
      .i_ftq_full   (i_ftq_full),
      .i_probe_ok   (pf_probe_ok),
      .o_probe_valid(pf_probe),
      .o_probe_va   (pf_probe_va),
      .i_tlb_resp   (i_tlb_resp),
      .i_tag_hit    (hit_a),
      .o_req_valid  (pf_req_valid),
      .o_req_line   (pf_req_line),
      .o_req_set    (pf_req_set),
      .i_req_ok     (pf_req_ok)
  );

  // the prefetch request comes last, so demand allocates first
  knp_icache_mshr #(
      .COUNT (MSHR_COUNT),
      .REQS  (4),
      .LINE_W(LINE_ADDR_W),
      .SET_W (SET_W),
      .BEAT_W(AXI_DATA_W),
      .BEATS (AXI_BEATS)
  ) u_mshr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req_valid ({pf_req_valid, req_valid}),
      .i_req_alloc ({!demand_waiting, demand_alloc, demand_alloc, 1'b1}),
      .i_req_kill  ({1'b0, c2_drop, c2_drop, 1'b0}),
      .i_req_pf    (4'b1000),
      .i_req_line  ({pf_req_line, req_line}),
      .i_req_set   ({pf_req_set, req_set}),
      .i_req_beat  ({2'd0, req_beat}),
      .o_req_ok    ({pf_req_ok, req_ok}),
      .o_req_id    ({pf_req_id, req_id}),
      .o_req_new   ({pf_req_new, req_new}),
      .o_req_done  ({pf_req_done, req_done}),
      .o_req_err   ({pf_req_err, req_err}),
      .i_fence     (invalidate),
      .o_ar_valid  (o_axi_arvalid),
      .i_ar_ready  (i_axi_arready),
      .o_ar_addr   (o_axi_araddr),
      .o_ar_id     (o_axi_arid),
      .i_r_valid   (i_axi_rvalid),
      .o_r_ready   (o_axi_rready),
      .i_r_id      (i_axi_rid),
      .i_r_data    (i_axi_rdata),
      .i_r_resp    (i_axi_rresp),
      .i_r_last    (i_axi_rlast),
      .o_free_valid(free_valid),
      .o_free_id   (free_id),
      .o_free_err  (free_err),
      .o_done_valid(done_valid),
      .o_done_id   (done_id),
      .o_done_write(done_write),
      .o_done_err  (done_err),
      .o_done_line (done_line),
      .o_done_set  (done_set),
      .o_done_data (done_data),
      .o_busy      (mshr_busy),
      .o_pf_issued (o_pf_issued),
      .o_pf_used   (pf_used_mshr),
      .o_done_pf   (done_pf)
  );

  assign o_axi_arlen = AXI_ARLEN;
  assign o_axi_arsize = AXI_ARSIZE;
  assign o_axi_arburst = AXI_BURST_WRAP;
  assign o_axi_arprot = FETCH_PROT;

  // replacement update on hits
  assign touch_valid = {lookup && need_b && hit_b, lookup && need_a && hit_a};
  assign touch_set = req_set[2:1];
  assign touch_way[0] = way_of(hit_way_a);
  assign touch_way[1] = way_of(hit_way_b);

  // span of 32 parcels: the start half, then the next one
  always_comb begin
    logic [HALF_W-1:0] data0;
    logic [HALF_W-1:0] data1;
    logic [HALF_PD_W-1:0] pd0;
    logic [HALF_PD_W-1:0] pd1;
    data0 = '0;
    data1 = '0;
    pd0   = '0;
    pd1   = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (hit_way_a[w]) begin
        data0 |= half0_data[w];
        pd0 |= half0_pd[w];
      end
      if (c2_upper ? hit_way_b[w] : hit_way_a[w]) begin
        data1 |= half1_data[w];
        pd1 |= half1_pd[w];
      end
    end

    half0_fault = FAULT_NONE;
    half1_fault = FAULT_NONE;
    if (tlb_fault != FAULT_NONE) begin
      half0_fault = tlb_fault;
      half1_fault = tlb_fault;
    end else if (c2_upper && (i_tlb_resp.fault_next != FAULT_NONE)) begin
      if (c2_r.err[0]) half0_fault = FAULT_ACCESS;
      half1_fault = i_tlb_resp.fault_next;
    end else begin
      if (c2_r.err[0]) half0_fault = FAULT_ACCESS;
      half1_fault = c2_upper ? (c2_r.err[1] ? FAULT_ACCESS : FAULT_NONE) : half0_fault;
    end

    for (int p = 0; p < HALF_PARCELS; p++) begin
      span_parcel[p] = data0[p*PARCEL_W+:PARCEL_W];
      span_parcel[HALF_PARCELS+p] = data1[p*PARCEL_W+:PARCEL_W];
      span_pd[p] = pd0[p*3+:3];
      span_pd[HALF_PARCELS+p] = pd1[p*3+:3];
      span_fault[p] = half0_fault;
      span_fault[HALF_PARCELS+p] = half1_fault;
      span_past_page[p] = 1'b0;
      span_past_page[HALF_PARCELS+p] = c2_cross && !c2_r.bad;
    end

    // faulted parcels and parcels past the page end carry zero
    for (int p = 0; p < 2 * HALF_PARCELS; p++) begin
      if (span_past_page[p]) span_fault[p] = FAULT_NONE;
      if ((span_fault[p] != FAULT_NONE) || span_past_page[p]) begin
        span_parcel[p] = '0;
        span_pd[p] = '0;
      end
    end
  end

  // a straddler at the page end needs the next page
  assign straddle = !c2_r.part && c2_cross && lookup && hit_a && !c2_r.err[0] &&
      span_pd[HALF_PARCELS-1].len32;

  always_comb begin
    blk.ptr   = c2_r.ptr;
    blk.start = c2_r.start;
    blk.bad   = c2_r.bad;
    for (int j = 0; j < FETCH_PARCELS; j++) begin
      blk.parcel[j] = span_parcel[32'(c2_ofs)+j];
      blk.pd[j] = span_pd[32'(c2_ofs)+j];
      blk.fault[j] = span_fault[32'(c2_ofs)+j];
    end
    blk.way[0] = way_of(hit_way_a);
    blk.way[1] = c2_upper ? way_of(hit_way_b) : way_of(hit_way_a);
  end

  // second access: parcels from the page start follow the first part
  always_comb begin
    int unsigned in_page;
    merged  = out_r;
    in_page = HALF_PARCELS - 32'(c2_r.start[4:1]);
    for (int j = 0; j < FETCH_PARCELS; j++) begin
      if (j >= in_page) begin
        merged.parcel[j] = span_parcel[j-in_page];
        merged.pd[j] = span_pd[j-in_page];
        merged.fault[j] = span_fault[j-in_page];
      end
    end
    merged.way[1] = way_of(hit_way_a);
  end

  // c2 outcome
  assign order_ok   = c2_from_queue_r || (count_r == '0);
  assign out_accept = !out_valid_r || (o_blk_valid && i_blk_ready);
  always_comb begin
    deliver_full = 1'b0;
    deliver_part = 1'b0;
    if (c2_live && complete) begin
      if (c2_r.part) begin
        deliver_full = 1'b1;
      end else if (order_ok && out_accept) begin
        deliver_full = !straddle;
        deliver_part = straddle;
      end
    end
  end
  assign fail = c2_live && !deliver_full && !deliver_part;

  // entry kept for the block, with the answers of this cycle
  always_comb begin
    c2_entry = c2_r;
    c2_entry.missed = c2_r.missed || miss_a || miss_b;
    c2_entry.wait_slot = '0;
    c2_entry.wait_any = 1'b0;
    for (int l = 0; l < 2; l++) begin
      c2_entry.wait_line[l] = 1'b0;
      c2_entry.wait_id[l] = req_id[l+1];
      c2_entry.slot[l] = retry_tail;
      if (req_valid[l+1] && req_ok[l+1]) begin
        if (req_done[l+1]) begin
          c2_entry.err[l] = c2_r.err[l] || req_err[l+1];
        end else begin
          c2_entry.wait_line[l] = 1'b1;
        end
      end

      // a refused line waits on its slot, or on any completion when it has none
      if (refused[l]) begin
        if (repeated[l]) begin
          c2_entry.wait_slot[l] = 1'b1;
          c2_entry.slot[l] = repeated_slot[l];
        end else if (retry_push && (retry_push_line == 1'(l))) begin
          c2_entry.wait_slot[l] = 1'b1;
        end else begin
          c2_entry.wait_any = !free_valid;
        end
      end
    end

    if (deliver_part) begin
      c2_entry.part = 1'b1;
      c2_entry.missed = 1'b0;
      c2_entry.err = '0;
      c2_entry.wait_line = '0;
      c2_entry.wait_slot = '0;
      c2_entry.wait_any = 1'b0;
    end
  end

  assign hold_push = hold_valid_r && hold_follow_r && !hold_fill_r;

  // Flushed entries form the young end of the queue, so the survivors are
  // counted from the head to the first flushed entry instead of adding up the
  // flushed ones, which takes a long adder tree behind the flush.
  logic [QUEUE_DEPTH-1:0] gone;
  logic [QUEUE_DEPTH-1:0] gone_first;
  logic [Q_PTR_W-1:0] gone_idx;
  logic [Q_CNT_W-1:0] gone_left;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      gone[i] = (32'(Q_PTR_W'(32'(i) - 32'(head_r))) < 32'(count_r)) &&
          flush_hits(i_flush, queue_r[i].ptr);
    end
    gone_idx = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      gone_first[i] = gone[i] && !gone[(i+QUEUE_DEPTH-1)%QUEUE_DEPTH];
      if (gone_first[i]) gone_idx = gone_idx | Q_PTR_W'(i);
    end
  end

  // a full queue that is flushed whole has no first entry
  assign gone_left = (gone_first != '0) ? Q_CNT_W'(Q_PTR_W'(gone_idx - head_r)) : '0;

  // wait queue update
  always_comb begin
    logic [Q_PTR_W-1:0] prev;
    entry_t held;
    queue_nxt = queue_r;
    head_nxt  = head_r;
    count_nxt = count_r;

    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (free_valid) begin
        queue_nxt[i].wait_any = 1'b0;
        for (int l = 0; l < 2; l++) begin
          if (queue_r[i].wait_line[l] && (queue_r[i].wait_id[l] == free_id)) begin
            queue_nxt[i].wait_line[l] = 1'b0;
            if (free_err) queue_nxt[i].err[l] = 1'b1;
          end
        end
      end

      // the refused line got its mshr
      for (int l = 0; l < 2; l++) begin
        if (retry_pop && queue_r[i].wait_slot[l] && (queue_r[i].slot[l] == retry_head_r)) begin
          queue_nxt[i].wait_slot[l] = 1'b0;
          if (req_done[0]) begin
            if (req_err[0]) queue_nxt[i].err[l] = 1'b1;
          end else begin
            queue_nxt[i].wait_line[l] = 1'b1;
            queue_nxt[i].wait_id[l]   = req_id[0];
          end
        end
      end
    end

    if (gone != '0) begin
      count_nxt = gone_left;
    end

    if (c2_replay && c2_served && !flush_hits(i_flush, c2_r.ptr)) begin
      head_nxt  = head_r + 1'b1;
      count_nxt = count_nxt - 1'b1;
    end else if (c2_from_queue_r && c2_live) begin
      if (deliver_full) begin
        head_nxt  = head_r + 1'b1;
        count_nxt = count_nxt - 1'b1;
      end else begin
        queue_nxt[head_r] = c2_entry;
      end
    end else if (c2_live && !deliver_full) begin
      queue_nxt[tail] = c2_entry;
      count_nxt = count_nxt + 1'b1;
    end

    // a following block copies the wait on the shared line
    prev = tail - 1'b1;
    held = hold_r;
    if ((count_r != '0) && (queue_r[prev].ptr == hold_prev_r)) begin
      held.wait_line[0] = queue_nxt[prev].wait_line[1];
      held.wait_id[0]   = queue_nxt[prev].wait_id[1];
      held.wait_slot[0] = queue_nxt[prev].wait_slot[1];
      held.slot[0]      = queue_nxt[prev].slot[1];
      held.wait_any     = queue_nxt[prev].wait_any;
      held.err[0]       = queue_nxt[prev].err[1];
    end
    if (hold_push && !flush_hits(i_flush, hold_r.ptr)) begin
      queue_nxt[tail] = held;
      count_nxt = count_nxt + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      count_r <= '0;
    end else begin
      head_r  <= head_nxt;
      count_r <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    queue_r <= queue_nxt;
  end

  // output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r   <= 1'b0;
      out_pending_r <= 1'b0;
    end else if (out_valid_r && flush_hits(i_flush, out_r.ptr)) begin
      out_valid_r   <= 1'b0;
      out_pending_r <= 1'b0;
    end else if (deliver_full && c2_r.part) begin
      out_pending_r <= 1'b0;
    end else if (deliver_full || deliver_part) begin
      out_valid_r   <= 1'b1;
      out_pending_r <= deliver_part;
    end else if (o_blk_valid && i_blk_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (deliver_full && c2_r.part) begin
      out_r <= merged;
    end else if (deliver_full || deliver_part) begin
      out_r <= blk;
    end
  end

  assign o_blk_valid = i_rst_n && out_valid_r && !out_pending_r;
  assign o_blk = out_r;
  // event outputs leave from registers, a cycle late, to keep the lookup off
  // the counters
  logic miss_r;
  logic [1:0] pf_used_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      miss_r <= 1'b0;
      pf_used_r <= '0;
    end else begin
      miss_r <= c2_live && (miss_a || miss_b) && !c2_r.missed;
      pf_used_r <= pf_used_mshr + 2'(pf_used_line[0]) + 2'(pf_used_line[1]);
    end
  end

  assign o_miss = i_rst_n && miss_r;
  assign o_pf_used = pf_used_r;

  /* verilator lint_off UNUSED */
  // offset bits repeat the set, and the prefetcher needs only the outcome of its request
  logic unused;
  assign unused = ^{
    pf_req_id,
    pf_req_new,
    pf_req_done,
    pf_req_err,
    req_new,
    done_id,
    done_err,
    i_tlb_resp.paddr[11:0],
    done_line[5:0],
    c2_va_r[VA_W-1:14],
    c2_va_r[0]
  };
  /* verilator lint_on UNUSED */

  a_blk_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_blk_valid && !i_blk_ready && !flush_hits(
      i_flush, o_blk.ptr
  )) |=> (o_blk_valid && $stable(
      o_blk
  )));

  a_depths_pow2 :
  assert property (@(posedge i_clk)
      ((QUEUE_DEPTH & (QUEUE_DEPTH - 1)) == 0) && ((RETRY_DEPTH & (RETRY_DEPTH - 1)) == 0));

  a_fence_flushes_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fence_i |-> (i_flush.valid && i_flush.all));

  // listed lines are distinct
  logic retry_twice;
  always_comb begin
    retry_twice = 1'b0;
    for (int i = 0; i < RETRY_DEPTH; i++) begin
      for (int j = i + 1; j < RETRY_DEPTH; j++) begin
        if ((32'(RETRY_PTR_W'(32'(i) - 32'(retry_head_r))) < 32'(retry_count_r)) &&
            (32'(RETRY_PTR_W'(32'(j) - 32'(retry_head_r))) < 32'(retry_count_r)) &&
            (retry_r[i][RETRY_W-1:2] == retry_r[j][RETRY_W-1:2])) begin
          retry_twice = 1'b1;
        end
      end
    end
  end

  a_retry_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !retry_twice);

  a_one_way_per_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c2_valid_r |-> ($onehot0(
      hit_way_a
  ) && $onehot0(
      hit_way_b
  )));

  // the survivor count agrees with the flushed entries counted one by one
  a_flush_young_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (gone != '0) |-> (32'(count_r) - $countones(
      gone
  ) == 32'(gone_left)));

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= QUEUE_DEPTH);

  a_replay_is_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (c2_replay && c2_live) |-> (queue_r[head_r].ptr == c2_r.ptr));

  a_part_waits_for_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (c2_live && c2_r.part) |-> (out_valid_r && out_pending_r && (out_r.ptr == c2_r.ptr)));

  a_pending_heads_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (out_valid_r && out_pending_r) |-> ((count_r != '0) && queue_r[head_r].part));

  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_push |-> !(c2_live && !c2_from_queue_r));

  a_no_read_during_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_valid |-> !c1_valid);

  a_hold_loaded_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (hold_valid_r && !hold_go && !hold_push) |-> !fetch_hold);

  a_fill_hold_moves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (hold_valid_r && hold_fill_r && !fill_stall) |-> (hold_go || replay_go));

  a_no_prefetch_alloc_while_demand_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pf_req_new |-> (!demand_waiting && (refused == '0)));

  a_prefetch_probe_in_free_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pf_probe |-> (!c1_valid && !fill_stall));

  a_prefetch_never_walks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(pf_probe) |-> !o_tlb_walk_ok);

  a_pf_used_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (32'(pf_used_mshr) + 32'(pf_used_line[0]) + 32'(pf_used_line[1])) <= 3);

  a_ar_fixed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid |-> (o_axi_araddr[3:0] == 4'h0));

  a_line_b_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_valid[2] |-> (pa_line_a[PAGE_LINE_W-1:0] != '1));

endmodule
