module knp_icache
  import knp_pkg::*;
  import knp_icache_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // fetch requests, taken only while the micro-op cache is ready too
    input  logic           i_fetch_valid,
    input  knp_fetch_req_t i_fetch,
    output logic           o_fetch_ready,
    input  logic           i_uc_open,
    input  logic           i_uc_ready,

    // blocks ahead of the fetch pointer, for the prefetcher
    input  logic           i_pf_en,
    input  logic           i_pf_valid,
    input  knp_fetch_req_t i_pf,
    output logic           o_pf_ready,
    input  logic           i_ftq_full,

    input knp_flush_t i_flush,
    input knp_flush_t i_squash,
    input logic       i_fence_i,
    input logic       i_invalidate,

    // blocks served by the micro-op cache, by ftq index, with and without this cycle's hit
    input logic [FTQ_DEPTH-1:0] i_uc_served,
    input logic [FTQ_DEPTH-1:0] i_uc_served_past,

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

  localparam int unsigned WAYS = ICACHE_WAYS;
  localparam int unsigned SETS = 256;
  localparam int unsigned SET_W = ICACHE_SET_W;
  localparam int unsigned WAY_W = ICACHE_WAY_W;
  localparam int unsigned TAG_W = PA_W - 12;
  localparam int unsigned LINE_ADDR_W = ICACHE_LINE_ADDR_W;
  localparam int unsigned PAGE_LINE_W = $clog2(PAGE_BYTES / LINE_BYTES);
  localparam int unsigned VA_LINE_W = VA_W - 6;
  localparam int unsigned HALF_W = ICACHE_HALF_W;
  localparam int unsigned HALF_PD_W = ICACHE_HALF_PD_W;
  localparam int unsigned ID_W = AXI_ID_W;

  // arprot: unprivileged, secure, instruction
  localparam logic [2:0] FETCH_PROT = 3'b100;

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

  // line waiting in the fill register
  logic fill_yield;
  logic yield_r;
  logic held_valid;
  logic [SET_W-1:0] held_set;
  logic [TAG_W-1:0] held_tag;

  // wait queue
  logic [ICACHE_QUEUE_CNT_W-1:0] count;
  knp_icache_wait_t replay_entry;
  logic replay_ready;
  logic head_part;
  logic young_dead;
  logic retry_room;

  // fetch held while c1 replays
  logic hold_valid_r;
  logic hold_fill_r;
  logic hold_follow_r;
  logic hold_first_r;
  logic redirected_r;
  knp_icache_wait_t hold_r;
  knp_ftq_ptr_t hold_prev_r;
  logic hold_lead_r;
  logic [VA_LINE_W-1:0] hold_next_r;
  logic hold_late_r;
  logic hold_go;
  logic hold_push;
  logic hold_keep;
  logic hold_load;
  logic fetch_hold;
  logic follow_ok_r;
  logic [VA_LINE_W-1:0] follow_line_r;
  knp_ftq_ptr_t follow_ptr_r;
  knp_icache_wait_t fetch_entry;
  logic fetch_follows;

  // c1
  logic fill_stall;
  logic replay_go;
  logic fetch_offer;
  logic fetch_go;
  logic fetch_room;
  logic fetch_direct;
  logic c1_claim;
  logic c1_inner;
  logic c1_valid;
  knp_icache_wait_t inner_entry;
  knp_vaddr_t inner_va;
  knp_vaddr_t outer_va;
  knp_icache_wait_t c1_entry;
  logic c1_from_queue;
  knp_vaddr_t c1_va;
  logic space_ok;

  // c2
  logic c2_valid_r;
  logic c2_from_queue_r;
  logic c2_kill_r;
  knp_icache_wait_t c2_r;
  knp_vaddr_t c2_va_r;
  logic c2_replay;
  logic c2_served;
  logic c2_hit_now;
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
  logic last_len32;
  knp_fetch_blk_t blk;
  knp_fetch_blk_t merged;

  // output register
  logic out_valid_r;
  logic out_pending_r;
  logic out_dead;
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
  logic [2:0] held_match;
  logic [2:0] mshr_ok;
  logic [2:0] mshr_done;
  logic [2:0] mshr_err;
  logic retry_valid;
  logic [1:0] refused;
  logic demand_alloc;
  logic demand_waiting;
  logic [MSHR_COUNT-1:0] mshr_busy;
  logic [ID_W-1:0] pf_req_id;
  logic pf_req_new;
  logic pf_req_done;
  logic pf_req_err;
  logic pf_held_match;
  logic pf_mshr_ok;

  // the next page starts where a straddler's upper parcel lies
  function automatic knp_vaddr_t access_va(logic part, knp_vaddr_t start);
    return part ? {start[VA_W-1:12] + 1'b1, 12'h000} : start;
  endfunction

  // c1 source: fills first, then replays, then new blocks
  // The first block taken after a flush that waits in the hold register takes the arrays in its
  // next cycle, and the fill of that cycle waits in the fill register. Fill writes in a row then
  // delay the first block of a redirect by one cycle at most. Two such cycles never follow each
  // other, so a line waits at most two cycles for its write.
  assign fill_yield = hold_valid_r && hold_first_r && (hold_fill_r || !hold_follow_r) && !yield_r;
  assign fill_stall = !fill_yield && (held_valid || done_valid);
  assign c2_replay = c2_valid_r && c2_from_queue_r && !c2_kill_r;
  assign space_ok = (32'(count) + 32'(c2_valid_r && !c2_from_queue_r) + 32'(hold_valid_r)) <
      ICACHE_QUEUE_DEPTH;

  // A block offered during a fill write is taken into the hold register, so that the micro-op
  // cache can look it up in that cycle. In the first cycle without a fill it takes c1 as a new
  // block would have, behind a ready replay, and the ftq waits until then. Any other held block
  // that needs a lookup, and the first block after a flush, goes ahead of replays.
  assign hold_go = i_rst_n && !fill_stall && hold_valid_r &&
      !(hold_fill_r ? (replay_ready && !hold_first_r) : hold_follow_r);
  assign replay_go = i_rst_n && !fill_stall && !hold_go && replay_ready;
  assign o_fetch_ready = i_rst_n && !(hold_valid_r && (fill_stall || hold_fill_r || hold_late_r)) &&
      space_ok && retry_room;
  assign fetch_offer = i_fetch_valid && o_fetch_ready && i_uc_open;
  assign fetch_go = fetch_offer && i_uc_ready;
  assign fetch_hold = fetch_go && (fill_stall || hold_go || replay_ready);
  assign fetch_room = o_fetch_ready && i_uc_open && !(fill_stall || hold_go || replay_ready);
  assign fetch_direct = i_fetch_valid && fetch_room;
  assign c1_inner = replay_go || hold_go;
  assign c1_valid = c1_inner || (fetch_direct && i_uc_ready);
  assign c1_from_queue = replay_go;

  // The micro-op cache ready comes from its hit decision, so the itlb and the arrays are read for
  // an offered block whether or not the fetch completes. The ftq valid comes late as well, after
  // the bpu's s2 check, so it only picks between the block and a prefetch probe at the end of the
  // address select, and the array enables do not wait for it.
  assign c1_claim = c1_inner || fetch_direct;

  always_comb begin
    fetch_entry = '0;
    fetch_entry.ptr = i_fetch.ptr;
    fetch_entry.start = i_fetch.start;
    fetch_entry.bad = i_fetch.bad;
  end

  assign inner_entry = replay_go ? replay_entry : hold_r;
  assign inner_va = access_va(inner_entry.part, inner_entry.start);
  assign c1_entry = c1_inner ? inner_entry : fetch_entry;

  // A block in the lower half of the line that the previous block waits on
  // as its second line is queued without a lookup and takes over that wait.
  // The previous block must be in the queue when this one is written. A block
  // taken while the previous one leaves the hold register for c1 therefore
  // stays held one cycle longer, and fetch waits for that cycle. The replay
  // still looks the block up in full.
  assign fetch_follows = !i_fetch.bad && !i_fetch.start[5] &&
      (hold_go ? (hold_lead_r && (i_fetch.start[VA_W-1:6] == hold_next_r)) :
                 (follow_ok_r && (i_fetch.start[VA_W-1:6] == follow_line_r)));

  assign hold_keep = hold_valid_r && !hold_go && !hold_push && !flush_hits_split(
      i_flush, i_squash, hold_r.ptr
  );
  assign hold_load = fetch_hold && !flush_hits_split(i_flush, i_squash, i_fetch.ptr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
      hold_fill_r  <= 1'b0;
      hold_late_r  <= 1'b0;
      hold_first_r <= 1'b0;
      redirected_r <= 1'b0;
      yield_r      <= 1'b0;
      follow_ok_r  <= 1'b0;
    end else begin
      yield_r      <= fill_yield;
      hold_valid_r <= hold_keep || hold_load;
      hold_fill_r  <= hold_load ? fill_stall : (hold_fill_r && fill_stall);
      hold_late_r  <= hold_load && hold_go && fetch_follows;
      if (hold_load) hold_first_r <= redirected_r;
      redirected_r <= i_flush.valid || (redirected_r && !fetch_go);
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
      hold_prev_r <= hold_go ? hold_r.ptr : follow_ptr_r;
      hold_lead_r <= i_fetch.start[5] && (i_fetch.start[11:6] != '1) && !i_fetch.bad;
      hold_next_r <= i_fetch.start[VA_W-1:6] + 1'b1;
    end
    if (c1_valid && !c1_from_queue) begin
      follow_line_r <= c1_entry.start[VA_W-1:6] + 1'b1;
      follow_ptr_r  <= c1_entry.ptr;
    end
  end

  assign c1_va = c1_inner ? inner_va : i_fetch.start;

  // prefetch probe in a free c1 cycle
  logic pf_probe;
  knp_vaddr_t pf_probe_va;
  logic [1:0] pf_used_line;

  assign outer_va = fetch_direct ? i_fetch.start : pf_probe_va;
  assign o_tlb_req_valid = c1_claim || pf_probe;
  assign o_tlb_req.vaddr = c1_inner ? inner_va : outer_va;
  assign o_tlb_req.bad = c1_inner ? inner_entry.bad : (fetch_direct && i_fetch.bad);
  assign o_tlb_req.next_page = c1_inner && inner_entry.part;

  knp_icache_data #(
      .WAYS(WAYS),
      .SETS(SETS)
  ) u_data (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rd_valid   (!fill_stall && !(c1_inner && inner_entry.bad)),
      .i_rd_set     (c1_inner ? inner_va[13:6] : outer_va[13:6]),
      .i_rd_upper   (c1_inner ? inner_va[5] : (fetch_direct && i_fetch.start[5])),
      .i_rd_data    (c1_inner || fetch_room),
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
      .i_fill_defer (fill_yield),
      .o_held_valid (held_valid),
      .o_held_set   (held_set),
      .o_held_tag   (held_tag),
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
      c2_valid_r <= c1_valid && !flush_hits_split(i_flush, i_squash, c1_entry.ptr);
      c2_from_queue_r <= c1_from_queue;
      c2_kill_r <= c2_replay && (fail || deliver_part);
    end
  end

  always_ff @(posedge i_clk) begin
    if (c1_inner || fetch_room) begin
      c2_r <= c1_entry;
      c2_va_r <= c1_va;
    end
  end

  // c2 lookup; a block that the micro-op cache serves is dropped here, and leaves the queue if it
  // came from there
  // Only flags registered before this cycle are used, because the hit of a new block arrives too
  // late for the queue. Such a block is removed from the output register or the queue tail in the
  // next cycle, and its misses stand. The flush arrives late too, so a miss goes to the mshrs
  // without it and is killed there at the end of the cycle.
  assign c2_served = i_uc_served_past[c2_r.ptr[FTQ_IDX_W-1:0]];
  assign c2_hit_now = i_uc_served[c2_r.ptr[FTQ_IDX_W-1:0]];
  assign c2_drop = c2_served || flush_hits_split(i_flush, i_squash, c2_r.ptr);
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
  // a hit of this cycle still cancels the walk, which waits for no other decision
  assign o_tlb_walk_ok = c2_live && !c2_hit_now;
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
  assign req_line[1] = pa_line_a;
  // Line b is asked for only inside the page of line a, so only the line bits
  // of the page offset are incremented, off the carry of the translated bits.
  assign req_line[2] = {pa_line_a[LINE_ADDR_W-1:PAGE_LINE_W], pa_line_a[PAGE_LINE_W-1:0] + 1'b1};
  assign req_set[1] = c2_va_r[13:6];
  assign req_set[2] = c2_va_r[13:6] + 1'b1;
  assign req_beat[1] = c2_va_r[5:4];
  assign req_beat[2] = 2'd0;

  // A line in the fill register merges as a done line and is never asked of the mshrs, which
  // have let it go. Request lines and sets agree in bits 5:0, so the tag and set decide.
  always_comb begin
    for (int r = 0; r < 3; r++) begin
      held_match[r] = held_valid && (req_line[r][LINE_ADDR_W-1:6] == held_tag) &&
          (req_set[r] == held_set);
    end
  end

  assign req_ok = mshr_ok | held_match;
  assign req_done = mshr_done | held_match;
  assign req_err = mshr_err & ~held_match;

  assign demand_alloc = !retry_valid;
  assign refused = req_valid[2:1] & ~req_ok[2:1] & {2{!c2_drop}};

  // wait queue and retry list
  knp_icache_queue u_queue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_flush),
      .i_squash        (i_squash),
      .i_fence_i       (i_fence_i),
      .i_c2_replay     (c2_replay),
      .i_c2_from_queue (c2_from_queue_r),
      .i_c2_live       (c2_live),
      .i_c2_served     (c2_served),
      .i_served        (i_uc_served_past),
      .i_c2            (c2_r),
      .i_c2_miss       (miss_a || miss_b),
      .i_deliver_full  (deliver_full),
      .i_deliver_part  (deliver_part),
      .i_line_valid    (req_valid[2:1]),
      .i_line_addr     (req_line[2:1]),
      .i_line_set      (req_set[2:1]),
      .i_line_beat     (req_beat[2:1]),
      .i_line_ok       (req_ok[2:1]),
      .i_line_id       (req_id[2:1]),
      .i_line_done     (req_done[2:1]),
      .i_line_err      (req_err[2:1]),
      .i_line_refused  (refused),
      .o_retry_valid   (retry_valid),
      .o_retry_line    (req_line[0]),
      .o_retry_set     (req_set[0]),
      .o_retry_beat    (req_beat[0]),
      .i_retry_ok      (req_ok[0]),
      .i_retry_id      (req_id[0]),
      .i_retry_done    (req_done[0]),
      .i_retry_err     (req_err[0]),
      .o_retry_room    (retry_room),
      .i_free_valid    (free_valid),
      .i_free_id       (free_id),
      .i_free_err      (free_err),
      .i_hold_push     (hold_push),
      .i_hold          (hold_r),
      .i_hold_prev     (hold_prev_r),
      .o_count         (count),
      .o_replay        (replay_entry),
      .o_replay_ready  (replay_ready),
      .o_head_part     (head_part),
      .o_young_dead    (young_dead),
      .o_demand_waiting(demand_waiting)
  );

  // prefetcher
  logic pf_probe_ok;
  logic pf_req_valid;
  logic [LINE_ADDR_W-1:0] pf_req_line;
  logic [SET_W-1:0] pf_req_set;
  logic pf_req_ok;
  logic [1:0] pf_used_mshr;

  // Probes take the c1 cycles that demand leaves free. A block offered to demand fetch counts as
  // taken there, because the ftq offers it until it is. The prefetcher keeps a missed line until
  // the mshrs take it, and they allocate none for it while a demand miss waits.
  assign pf_probe_ok = i_rst_n && !fill_stall && !c1_claim;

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
      .i_seen_valid (fetch_offer && !i_fetch.bad),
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

  // a prefetched line in the fill register merges like a demand line
  assign pf_held_match = held_valid && (pf_req_line[LINE_ADDR_W-1:6] == held_tag) &&
      (pf_req_set == held_set);
  assign pf_req_ok = pf_mshr_ok || pf_held_match;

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
      .i_req_valid ({pf_req_valid && !pf_held_match, req_valid & ~held_match}),
      .i_req_alloc ({!demand_waiting, demand_alloc, demand_alloc, 1'b1}),
      .i_req_kill  ({1'b0, c2_drop, c2_drop, 1'b0}),
      .i_req_pf    (4'b1000),
      .i_req_line  ({pf_req_line, req_line}),
      .i_req_set   ({pf_req_set, req_set}),
      .i_req_beat  ({2'd0, req_beat}),
      .o_req_ok    ({pf_mshr_ok, mshr_ok}),
      .o_req_id    ({pf_req_id, req_id}),
      .o_req_new   ({pf_req_new, req_new}),
      .o_req_done  ({pf_req_done, mshr_done}),
      .o_req_err   ({pf_req_err, mshr_err}),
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

  knp_icache_assembly u_assembly (
      .i_ptr       (c2_r.ptr),
      .i_start     (c2_r.start),
      .i_bad       (c2_r.bad),
      .i_err       (c2_r.err),
      .i_ofs       (c2_ofs),
      .i_upper     (c2_upper),
      .i_cross     (c2_cross),
      .i_hit_way_a (hit_way_a),
      .i_hit_way_b (hit_way_b),
      .i_half0_data(half0_data),
      .i_half1_data(half1_data),
      .i_half0_pd  (half0_pd),
      .i_half1_pd  (half1_pd),
      .i_fault     (tlb_fault),
      .i_fault_next(i_tlb_resp.fault_next),
      .i_first     (out_r),
      .o_blk       (blk),
      .o_merged    (merged),
      .o_last_len32(last_len32)
  );

  // a straddler at the page end needs the next page
  assign straddle = !c2_r.part && c2_cross && lookup && hit_a && !c2_r.err[0] && last_len32;

  // c2 outcome; a served block left at the queue tail does not hold younger blocks back
  assign order_ok = c2_from_queue_r || (count == '0) ||
      ((count == ICACHE_QUEUE_CNT_W'(1)) && young_dead);
  assign out_accept = !out_valid_r || out_dead || (o_blk_valid && i_blk_ready);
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

  assign hold_push = hold_valid_r && hold_follow_r && !hold_fill_r && !hold_late_r;

  // output register; a block that the micro-op cache served in its c2 cycle never leaves it
  assign out_dead = out_valid_r && i_uc_served_past[out_r.ptr[FTQ_IDX_W-1:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r   <= 1'b0;
      out_pending_r <= 1'b0;
    end else if (out_valid_r && flush_hits_split(i_flush, i_squash, out_r.ptr)) begin
      out_valid_r   <= 1'b0;
      out_pending_r <= 1'b0;
    end else if (deliver_full && c2_r.part) begin
      out_pending_r <= 1'b0;
    end else if (deliver_full || deliver_part) begin
      out_valid_r   <= 1'b1;
      out_pending_r <= deliver_part;
    end else if (out_dead) begin
      out_valid_r   <= 1'b0;
      out_pending_r <= 1'b0;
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

  assign o_blk_valid = i_rst_n && out_valid_r && !out_pending_r && !out_dead;
  assign o_blk = out_r;
  // event outputs leave from registers, a cycle late, to keep the lookup off
  // the counters
  logic miss_r;
  knp_ftq_idx_t miss_idx_r;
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

  always_ff @(posedge i_clk) begin
    miss_idx_r <= c2_r.ptr[FTQ_IDX_W-1:0];
  end

  assign o_miss = i_rst_n && miss_r && !i_uc_served_past[miss_idx_r];
  assign o_pf_used = pf_used_r;

  /* verilator lint_off UNUSED */
  // offset bits repeat the set, the prefetcher needs only the outcome of its request, and the
  // mshrs alone decide whether it may allocate
  logic unused;
  assign unused = ^{
    mshr_busy,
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
      (o_blk_valid && !i_blk_ready && !flush_hits_split(
      i_flush, i_squash, o_blk.ptr
  )) |=> (o_blk_valid && $stable(
      o_blk
  )));

  a_fence_flushes_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fence_i |-> (i_flush.valid && i_flush.all));

  a_one_way_per_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c2_valid_r |-> ($onehot0(
      hit_way_a
  ) && $onehot0(
      hit_way_b
  )));

  a_part_waits_for_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (c2_live && c2_r.part) |-> (out_valid_r && out_pending_r && (out_r.ptr == c2_r.ptr)));

  a_pending_heads_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (out_valid_r && out_pending_r) |-> head_part);

  a_no_read_during_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_stall |-> !c1_valid);

  a_yield_takes_c1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_yield |-> hold_go);

  a_request_set_agrees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((!req_valid[0] || (req_line[0][5:0] == req_set[0][5:0])) &&
       (!req_valid[1] || (req_line[1][5:0] == req_set[1][5:0])) &&
       (!req_valid[2] || (req_line[2][5:0] == req_set[2][5:0])) &&
       (!pf_req_valid || (pf_req_line[5:0] == pf_req_set[5:0]))));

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pf_probe |-> (!c1_claim && !fill_stall));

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

  // the flush carries the squash except under a back-end redirect
  a_squash_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_flush.valid && i_flush.all) |-> (i_squash == i_flush));

endmodule
