module tb_icache;
  import knp_pkg::*;

`ifdef STREAM
  localparam bit STREAM = 1'b1;
`else
  localparam bit STREAM = 1'b0;
`endif

  localparam int unsigned CYCLES = STREAM ? 20000 : 150000;
  localparam int unsigned WATCHDOG = 3000;
  localparam int unsigned MAX_LIVE = STREAM ? 30 : 24;
  localparam longint unsigned REGION = 64'h40000;
  localparam longint unsigned HOT_BASE = 64'h8000;
  localparam longint unsigned HOT_SIZE = 64'h3000;
  localparam int unsigned STREAM_LINES = 160;
  localparam int unsigned PF_AHEAD = 8;
  localparam longint unsigned STREAM_BASE = 64'h10000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // dut ports
  logic fetch_valid;
  knp_fetch_req_t fetch;
  logic fetch_ready;
  logic pf_en;
  logic pf_valid;
  knp_fetch_req_t pf;
  logic pf_ready;
  logic ftq_full;
  logic pf_issued;
  logic [1:0] pf_used;
  knp_flush_t flush;
  logic fence_i;
  logic tlb_req_valid;
  knp_tlb_req_t tlb_req;
  knp_tlb_resp_t tlb_resp;
  knp_tlb_resp_t tlb_answer;
  logic tlb_walk_ok;
  logic tlb_retry = 1'b0;
  logic blk_valid;
  knp_fetch_blk_t blk;
  logic blk_ready;
  logic arvalid;
  logic arready;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_ID_W-1:0] arid;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [2:0] arprot;
  logic rvalid;
  logic rready;
  logic [AXI_DATA_W-1:0] rdata;
  logic [AXI_ID_W-1:0] rid;
  logic [1:0] rresp;
  logic rlast;
  logic evict_valid;
  logic [7:0] evict_set;
  logic [1:0] evict_way;
  logic miss;
  knp_csr_t csr;
  logic ptw_req_valid;
  knp_ptw_req_t ptw_req;

  knp_icache u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_fetch_valid   (fetch_valid),
      .i_fetch         (fetch),
      .o_fetch_ready   (fetch_ready),
      .i_uc_open       (1'b1),
      .i_uc_ready      (1'b1),
      .i_pf_en         (pf_en),
      .i_pf_valid      (pf_valid),
      .i_pf            (pf),
      .o_pf_ready      (pf_ready),
      .i_ftq_full      (ftq_full),
      .i_flush         (flush),
      .i_squash        (flush),
      .i_fence_i       (fence_i),
      .i_invalidate    (1'b0),
      .i_uc_served     ('0),
      .i_uc_served_past('0),
      .o_tlb_req_valid (tlb_req_valid),
      .o_tlb_req       (tlb_req),
      .i_tlb_resp      (tlb_answer),
      .o_tlb_walk_ok   (tlb_walk_ok),
      .o_blk_valid     (blk_valid),
      .o_blk           (blk),
      .i_blk_ready     (blk_ready),
      .o_axi_arvalid   (arvalid),
      .i_axi_arready   (arready),
      .o_axi_araddr    (araddr),
      .o_axi_arid      (arid),
      .o_axi_arlen     (arlen),
      .o_axi_arsize    (arsize),
      .o_axi_arburst   (arburst),
      .o_axi_arprot    (arprot),
      .i_axi_rvalid    (rvalid),
      .o_axi_rready    (rready),
      .i_axi_rdata     (rdata),
      .i_axi_rid       (rid),
      .i_axi_rresp     (rresp),
      .i_axi_rlast     (rlast),
      .o_evict_valid   (evict_valid),
      .o_evict_set     (evict_set),
      .o_evict_way     (evict_way),
      .o_miss          (miss),
      .o_pf_issued     (pf_issued),
      .o_pf_used       (pf_used)
  );

  knp_itlb u_itlb (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_csr              (csr),
      .i_req_valid        (tlb_req_valid),
      .i_req              (tlb_req),
      .o_resp             (tlb_resp),
      .i_walk_ok          (tlb_walk_ok),
      .o_ptw_req_valid    (ptw_req_valid),
      .i_ptw_req_ready    (1'b1),
      .o_ptw_req          (ptw_req),
      .i_ptw_resp_valid   (ptw_resp_valid),
      .i_ptw_resp         (ptw_resp),
      .i_sfence_valid     (1'b0),
      .i_sfence_asid_valid(1'b0),
      .i_sfence_asid      ('0),
      .i_sfence_addr_valid(1'b0),
      .i_sfence_addr      ('0)
  );

  always #5 clk = !clk;

  // every walk finds no mapping, one cycle after its request
  logic ptw_resp_valid;
  knp_ptw_resp_t ptw_resp;
  always_comb begin
    ptw_resp = '0;
    ptw_resp.page_fault = 1'b1;
  end
  always @(posedge clk) ptw_resp_valid <= rst_n && ptw_req_valid;

  // the itlb asks for a retry now and then, as a miss of the full itlb would
  always_comb begin
    tlb_answer = tlb_resp;
    tlb_answer.hit = tlb_resp.hit && !tlb_retry;
  end

  always @(posedge clk) tlb_retry <= !STREAM && ($urandom_range(19) == 0);

  // memory model: a hash of the address and the line version
  int unsigned version[longint unsigned];

  function automatic logic [15:0] mem_parcel(longint unsigned addr);
    longint unsigned x;
    longint unsigned line;
    line = addr >> 6;
    x = (addr >> 1) ^ (64'(version.exists(line) ? version[line] : 0) << 40) ^ 64'h5bd1e995;
    x = x ^ (x >> 33);
    x = x * 64'hff51afd7ed558ccd;
    x = x ^ (x >> 29);
    x = x * 64'hc4ceb9fe1a85ec53;
    x = x ^ (x >> 32);
    return x[15:0];
  endfunction

  // lines that answer with slverr
  function automatic bit err_line(longint unsigned addr);
    longint unsigned a;
    a = addr & ~64'h3f;
    if (STREAM) return 1'b0;
    return (a >= 64'h9400 && a < 64'h9480) || (a >= 64'h1f000 && a < 64'h1f040) ||
        (a == 64'h20fc0) || (a == 64'h22000) || (a >= 64'h30000 && a < 64'h31000);
  endfunction

  function automatic bit paged_mode();
    return (csr.priv != PRIV_M) && (csr.satp_mode != SATP_BARE);
  endfunction

  // a 32-bit instruction in the last parcel of the page needs the next page
  function automatic bit has_straddle(knp_vaddr_t start);
    longint unsigned page_end;
    page_end = (64'(start) | 64'hfff) + 1;
    return (page_end - 64'(start) < 2 * FETCH_PARCELS) && !paged_mode() && !err_line(
        page_end - 2
    ) && (mem_parcel(
        page_end - 2
    ) & 16'h3) == 16'h3;
  endfunction

  // reference block
  function automatic knp_fetch_blk_t expect_blk(knp_ftq_ptr_t ptr, knp_vaddr_t start, logic bad);
    knp_fetch_blk_t e;
    longint unsigned page_end;
    longint unsigned addr;
    int unsigned in_page;
    bit straddle;
    knp_fault_e f;
    e = '0;
    e.ptr = ptr;
    e.start = start;
    e.bad = bad;
    if (bad) begin
      for (int j = 0; j < FETCH_PARCELS; j++) e.fault[j] = paged_mode() ? FAULT_PAGE : FAULT_ACCESS;
      return e;
    end
    page_end = (64'(start) | 64'hfff) + 1;
    in_page  = 32'((page_end - 64'(start)) / 2);
    straddle = has_straddle(start);
    for (int j = 0; j < FETCH_PARCELS; j++) begin
      addr = 64'(start) + 64'(2 * j);
      if (j >= in_page && !straddle) continue;
      if (paged_mode()) f = FAULT_PAGE;
      else if (err_line(addr)) f = FAULT_ACCESS;
      else f = FAULT_NONE;
      e.fault[j] = f;
      if (f == FAULT_NONE) begin
        e.parcel[j] = mem_parcel(addr);
        e.pd[j] = predecode(mem_parcel(addr));
      end
    end
    return e;
  endfunction

  // expected blocks in order
  typedef struct {
    knp_ftq_ptr_t ptr;
    knp_vaddr_t   start;
    logic         bad;
  } req_t;
  req_t expected[$];

  // blocks the ftq holds ahead of fetch, which the prefetcher walks
  typedef struct {
    knp_vaddr_t start;
    logic       bad;
  } plan_t;
  plan_t planned[$];
  knp_vaddr_t plan_last;
  bit plan_fresh = 1'b1;
  int unsigned pf_index = 0;

  // axi slave
  typedef struct {
    int unsigned     id;
    longint unsigned line;
    int unsigned     first;
    int unsigned     sent;
    longint unsigned due;
    int unsigned     err_beat;
    logic [127:0]    beat[4];
  } burst_t;
  burst_t bursts[$];
  bit [7:0] id_busy;

  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;
  int unsigned errors = 0;
  int unsigned delivered = 0;
  int unsigned flushes = 0;
  int unsigned fences = 0;
  int unsigned fence_on_last = 0;
  int unsigned fence_on_beat = 0;
  int unsigned resets = 0;
  int unsigned straddles = 0;
  int unsigned faulted_blocks = 0;
  int unsigned evictions = 0;
  int unsigned misses = 0;
  int unsigned ar_count = 0;
  int unsigned pf_issued_count = 0;
  int unsigned pf_used_count = 0;
  int unsigned pf_only_ar = 0;
  int unsigned ahead_only_ar = 0;
  int unsigned pf_taken = 0;
  bit fetched_reset[longint unsigned];
  knp_ftq_ptr_t next_ptr;
  knp_vaddr_t next_start;
  int unsigned reset_left = 4;
  longint unsigned next_reset;

  // stream measurement
  longint unsigned first_beat_cycle = 0;
  longint unsigned last_beat_cycle = 0;
  int unsigned beats = 0;
  int unsigned in_flight = 0;
  int unsigned max_in_flight = 0;
  longint unsigned in_flight_sum = 0;
  int unsigned stream_blocks = 0;
  bit hit_pass = 1'b0;
  int unsigned issued = 0;
  int unsigned hit_blocks = 0;
  longint unsigned hit_first = 0;
  longint unsigned hit_last = 0;

  // fill and reset tracking
  bit first_after_reset = 1'b0;
  bit fill_now = 1'b0;
  longint unsigned fill_now_line = 0;
  // lines whose last beat came one, two and three cycles ago: a line is written in the cycle
  // after its last beat, or up to two cycles later when it waits in the fill register
  bit fill_q[3] = '{default: 1'b0};
  longint unsigned fill_line_q[3];
  longint unsigned last_line_q = 0;
  int unsigned resets_in_burst = 0;

  // lines asked for by blocks since the last reset and since the last fence.i
  bit demand_reset[longint unsigned];
  bit demand_fence[longint unsigned];
  bit block_reset[longint unsigned];
  bit [7:0] ar_grace;

  // ar hold check
  logic ar_wait_q = 1'b0;
  logic [AXI_ADDR_W-1:0] ar_addr_q;
  logic [AXI_ID_W-1:0] ar_id_q;

  task automatic fail(string msg);
    $display("FAIL cycle %0d: %s", cycle, msg);
    errors++;
    if (errors > 10) $fatal(1, "FAIL too many errors");
  endtask

  // recent jump targets, revisited like loops
  longint unsigned recent[$];

  function automatic knp_vaddr_t random_start();
    int unsigned r;
    longint unsigned a;
    r = $urandom_range(99);
    if (r < 20 && recent.size() > 0) a = recent[$urandom_range(recent.size()-1)];
    else if (r < 55) a = HOT_BASE + 64'($urandom_range(32'(HOT_SIZE) - 1));
    else if (r < 80) a = 64'($urandom_range(32'(REGION) - 1));
    else if (r < 88) a = 64'h30000 + 64'($urandom_range(32'h1fff));
    else a = (64'($urandom_range(32'(REGION) - 1)) | 64'hfff) + 1 - 64'(2 * $urandom_range(1, 18));
    a = a & ~64'h1;
    recent.push_back(a);
    if (recent.size() > 8) void'(recent.pop_front());
    return knp_vaddr_t'(a);
  endfunction

  function automatic knp_vaddr_t sequential(knp_vaddr_t start);
    longint unsigned page_end;
    longint unsigned n;
    page_end = (64'(start) | 64'hfff) + 1;
    n = 64'(start) +
        ((!STREAM && $urandom_range(3) == 0) ? 64'(2 * $urandom_range(1, 16)) : 64'd32);
    if (n > page_end) n = page_end;
    if (n >= REGION) n = n - REGION;
    return knp_vaddr_t'(n);
  endfunction

  // the next block the predictor would write
  function automatic void plan_block();
    plan_t b;
    if (plan_fresh) begin
      b.start = next_start;
    end else begin
      b.start = sequential(plan_last);
      if (!STREAM && $urandom_range(5) == 0) b.start = random_start();
    end
    b.bad = !STREAM && ($urandom_range(49) == 0);
    plan_fresh = 1'b0;
    plan_last = b.start;
    planned.push_back(b);
  endfunction

  function automatic void new_request();
    if (planned.size() == 0) plan_block();
    fetch_valid <= 1'b1;
    fetch.ptr   <= next_ptr;
    fetch.start <= planned[0].start;
    fetch.bad   <= planned[0].bad;
    void'(planned.pop_front());
    if (pf_index > 0) pf_index--;
    next_ptr = next_ptr + 1'b1;
    issued++;
  endfunction

  function automatic void replan();
    planned.delete();
    plan_fresh = 1'b1;
    pf_index   = 0;
  endfunction

  function automatic void demand(longint unsigned addr);
    demand_reset[addr&~64'h3f] = 1'b1;
    demand_fence[addr&~64'h3f] = 1'b1;
  endfunction

  function automatic void demand_block(longint unsigned addr);
    demand(addr);
    block_reset[addr&~64'h3f] = 1'b1;
  endfunction

  // lines the prefetcher may run ahead to, past the last line of a block, in its page
  function automatic void demand_ahead(longint unsigned addr);
    longint unsigned line;
    line = addr & ~64'h3f;
    for (int k = 1; k <= PF_AHEAD; k++) begin
      if (((line + 64'(64 * k)) >> 12) == (line >> 12)) demand(line + 64'(64 * k));
    end
  endfunction

  function automatic void reset_model();
    expected.delete();
    planned.delete();
    plan_fresh = 1'b0;
    plan_last  = next_start;
    pf_index   = 0;
    fetched_reset.delete();
    bursts.delete();
    id_busy   = '0;
    next_ptr  = '0;
    in_flight = 0;
    demand_reset.delete();
    demand_fence.delete();
    block_reset.delete();
    ar_grace = '0;
  endfunction

  initial begin
    csr = '0;
    csr.priv = PRIV_M;
    csr.satp_mode = SATP_BARE;
    fetch_valid = 1'b1;
    fetch = '0;
    pf_en = STREAM ? !$test$plusargs("pf_off") : 1'b1;
    pf_valid = 1'b0;
    ftq_full = 1'b0;
    pf = '0;
    flush = '0;
    fence_i = 1'b0;
    blk_ready = 1'b0;
    arready = 1'b0;
    rvalid = 1'b0;
    rdata = '0;
    rid = '0;
    rresp = '0;
    rlast = 1'b0;
    next_ptr = '0;
    next_start = STREAM ? STREAM_BASE : random_start();
    next_reset = 20000;
  end

  // reset: short pulses in mid-traffic, apart from the model
  int unsigned reset_len = 0;
  always @(posedge clk) begin
    if (cycle == 8) begin
      rst_n <= 1'b1;
    end else if (!STREAM && reset_left > 0 && cycle == next_reset) begin
      rst_n <= 1'b0;
      reset_len = $urandom_range(1, 6);
      reset_left--;
      resets++;
      next_reset = next_reset + 20000 + 64'($urandom_range(5000));
    end else if (!rst_n && cycle > 8) begin
      if (reset_len <= 1) rst_n <= 1'b1;
      else reset_len--;
    end
  end

  always @(posedge clk) begin
    bit fl_fence;
    bit fl_valid;
    cycle++;

    // nothing moves in reset
    if (!rst_n) begin
      if (fetch_ready || arvalid || blk_valid || rready || tlb_req_valid || evict_valid || miss)
        fail("handshake signal high in reset");
      if (bursts.size() > 0 && cycle > 8) resets_in_burst++;
      reset_model();
      first_after_reset = 1'b1;
      fill_q = '{default: 1'b0};
      fetch_valid <= 1'b1;
      fetch.ptr   <= '0;
      fetch.start <= next_start;
      fetch.bad   <= 1'b0;
      pf_valid    <= 1'b0;
      next_ptr = 1;
      issued   = 1;
      flush <= '0;
      fence_i <= 1'b0;
      rvalid <= 1'b0;
      rlast <= 1'b0;
      arready <= 1'b0;
      ar_wait_q <= 1'b0;
      last_progress = cycle;
    end else begin
      if (!rready) fail("rready low out of reset");
      if (first_after_reset && !fetch_ready) fail("fetch refused in the first cycle after reset");
      first_after_reset = 1'b0;

      // ar channel
      if (ar_wait_q && (!arvalid || araddr != ar_addr_q || arid != ar_id_q))
        fail("ar payload changed before arready");
      ar_wait_q <= arvalid && !arready;
      ar_addr_q <= araddr;
      ar_id_q   <= arid;
      if (arvalid && arready) begin
        burst_t b;
        bit asked;
        if ($test$plusargs("trace")) $display("%0d AR id %0d addr %h", cycle, arid, araddr);
        ar_count++;
        if (arlen != 8'd3 || arsize != 3'd4 || arburst != 2'b10 || arprot != 3'b100)
          fail("ar attributes");
        if (araddr[3:0] != 0) fail("araddr not beat aligned");
        if (id_busy[arid]) fail($sformatf("second burst on id %0d", arid));
        id_busy[arid] = 1'b1;
        b.id = arid;
        b.line = 64'(araddr) & ~64'h3f;
        asked = demand_fence.exists(b.line) || (ar_grace[arid] && demand_reset.exists(b.line));
        if (!fetched_reset.exists(b.line)) pf_only_ar++;
        if (!block_reset.exists(b.line)) ahead_only_ar++;
        if (!asked) fail($sformatf("ar for line %h that no block asked for", b.line));
        ar_grace[arid] = 1'b0;
        b.first = 32'(araddr[5:4]);
        b.sent = 0;
        // a slow phase keeps every mshr busy for long
        if (STREAM) b.due = cycle + 30;
        else if (cycle % 50000 >= 20000 && cycle % 50000 < 30000)
          b.due = cycle + 64'(80 + $urandom_range(60));
        else b.due = cycle + 64'(22 + $urandom_range(16));
        b.err_beat = err_line(b.line) ? $urandom_range(3) : 4;
        for (int k = 0; k < 4; k++) begin
          for (int p = 0; p < 8; p++) begin
            b.beat[k][p*16+:16] = mem_parcel(b.line + 64'(16 * k + 2 * p));
          end
        end
        bursts.push_back(b);
        in_flight += 4;
      end
      arready <= STREAM ? 1'b1 : ($urandom_range(3) != 0);

      // r channel: a beat was offered this cycle
      fill_now = rvalid && rlast && !err_line(last_line_q);
      fill_now_line = last_line_q;
      if (rvalid) begin
        if ($test$plusargs("trace")) $display("%0d R id %0d last %0d", cycle, rid, rlast);
        beats++;
        in_flight--;
        if (first_beat_cycle == 0) first_beat_cycle = cycle;
        last_beat_cycle = cycle;
      end
      if (in_flight > max_in_flight) max_in_flight = in_flight;
      if (first_beat_cycle != 0 && stream_blocks < 2 * STREAM_LINES) in_flight_sum += in_flight;

      // next beat: any burst that is due, interleaved at random
      fl_fence = 1'b0;
      rvalid <= 1'b0;
      rlast  <= 1'b0;
      begin
        int unsigned ready_idx[$];
        ready_idx.delete();
        for (int i = 0; i < bursts.size(); i++) begin
          if (bursts[i].due <= cycle) ready_idx.push_back(i);
        end
        if (ready_idx.size() > 0 && (STREAM || $urandom_range(4) != 0)) begin
          int unsigned i;
          int unsigned k;
          i = STREAM ? ready_idx[0] : ready_idx[$urandom_range(ready_idx.size()-1)];
          k = (bursts[i].first + bursts[i].sent) % 4;
          rvalid <= 1'b1;
          rid <= AXI_ID_W'(bursts[i].id);
          rdata <= bursts[i].beat[k];
          rresp <= (bursts[i].sent == bursts[i].err_beat) ? 2'b10 : 2'b00;
          rlast <= (bursts[i].sent == 3);
          last_line_q = bursts[i].line;
          bursts[i].sent++;
          if (!STREAM && $urandom_range(bursts[i].sent == 4 ? 299 : 1499) == 0) begin
            fl_fence = 1'b1;
            if (bursts[i].sent == 4) fence_on_last++;
            else fence_on_beat++;
          end
          if (bursts[i].sent == 4) begin
            id_busy[bursts[i].id] = 1'b0;
            bursts.delete(i);
          end
        end
      end

      // an mshr idle at fence.i may still hold a line from before it and issue its burst
      if (fence_i) begin
        demand_fence.delete();
        ar_grace = ~id_busy;
      end

      // prefetch walk: the ftq offers the next planned block
      if (pf_valid && pf_ready) begin
        if (!pf.bad) begin
          demand_block(64'(pf.start));
          if (pf.start[5] && pf.start[11:6] != '1) demand_block(64'(pf.start) + 64'd64);
          demand_ahead(64'(pf.start) + 64'(2 * FETCH_PARCELS - 2));
        end
        pf_index++;
        pf_taken++;
      end
      if (pf_issued) pf_issued_count++;
      pf_used_count += 32'(pf_used);

      // fetch accepted
      if (fetch_valid && fetch_ready) begin
        if (!fetch.bad) begin
          demand_block(64'(fetch.start));
          demand_block(64'(fetch.start) + 64'(2 * FETCH_PARCELS - 2));
          demand_ahead(64'(fetch.start) + 64'(2 * FETCH_PARCELS - 2));
          fetched_reset[64'(fetch.start)&~64'h3f] = 1'b1;
          fetched_reset[(64'(fetch.start)+64'(2*FETCH_PARCELS-2))&~64'h3f] = 1'b1;
        end
        if (!flush_hits(flush, fetch.ptr)) begin
          req_t r;
          r.ptr   = fetch.ptr;
          r.start = fetch.start;
          r.bad   = fetch.bad;
          expected.push_back(r);
        end
        fetch_valid <= 1'b0;
      end

      // block delivered
      if (blk_valid && blk_ready && !flush_hits(flush, blk.ptr)) begin
        knp_fetch_blk_t e;
        if (expected.size() == 0) begin
          fail("block with nothing expected");
        end else begin
          e = expect_blk(expected[0].ptr, expected[0].start, expected[0].bad);
          // the model does not track replacement, so the source ways are not compared here
          e.way = blk.way;
          if (blk !== e) begin
            fail($sformatf(
                 "block ptr %0d start %h bad %0d differs",
                 expected[0].ptr,
                 expected[0].start,
                 expected[0].bad
                 ));
            for (int j = 0; j < FETCH_PARCELS; j++) begin
              if (blk.parcel[j] !== e.parcel[j] || blk.pd[j] !== e.pd[j] ||
                  blk.fault[j] !== e.fault[j])
                $display(
                    "  parcel %0d: got %h pd %h fault %0d, expected %h pd %h fault %0d",
                    j,
                    blk.parcel[j],
                    blk.pd[j],
                    blk.fault[j],
                    e.parcel[j],
                    e.pd[j],
                    e.fault[j]
                );
            end
            if (blk.ptr != e.ptr || blk.start != e.start || blk.bad != e.bad)
              $display("  got ptr %0d start %h bad %0d", blk.ptr, blk.start, blk.bad);
          end
          if (!expected[0].bad && has_straddle(expected[0].start)) straddles++;
          if (e.fault[0] != FAULT_NONE) faulted_blocks++;
          if ($test$plusargs("trace"))
            $display(
                "%0d blk ptr %0d start %h bad %0d fault0 %0d",
                cycle,
                e.ptr,
                e.start,
                e.bad,
                e.fault[0]
            );
          void'(expected.pop_front());
          delivered++;
          if (hit_pass) begin
            if (hit_blocks == 0) hit_first = cycle;
            hit_last = cycle;
            hit_blocks++;
          end else begin
            stream_blocks++;
          end
          last_progress = cycle;
        end
      end

      // flush takes effect
      if (flush.valid) begin
        for (int i = expected.size() - 1; i >= 0; i--) begin
          if (flush_hits(flush, expected[i].ptr)) expected.delete(i);
        end
      end
      if (evict_valid) begin
        evictions++;
        if (!((fill_q[0] && evict_set == 8'(fill_line_q[0] >> 6)) ||
              (fill_q[1] && evict_set == 8'(fill_line_q[1] >> 6)) ||
              (fill_q[2] && evict_set == 8'(fill_line_q[2] >> 6))))
          fail("eviction outside a fill of its set");
      end
      for (int k = 2; k > 0; k--) begin
        fill_q[k] = fill_q[k-1];
        fill_line_q[k] = fill_line_q[k-1];
      end
      fill_q[0] = fill_now;
      fill_line_q[0] = fill_now_line;
      if (miss) misses++;

      // next flush, redirect or fence
      fl_valid = 1'b0;
      flush   <= '0;
      fence_i <= 1'b0;
      if (!STREAM && (fl_fence || $urandom_range(2999) == 0)) begin
        knp_flush_t f;
        f.valid = 1'b1;
        f.all = 1'b1;
        f.inclusive = 1'b0;
        f.ptr = next_ptr - 1'b1;
        fence_i <= 1'b1;
        fences++;
        fl_valid = 1'b1;
        // stores ahead of the fence: new code in lines that are in flight
        foreach (bursts[i]) begin
          longint unsigned l;
          l = bursts[i].line >> 6;
          version[l] = (version.exists(l) ? version[l] : 0) + 1;
        end
        for (int i = 0; i < 4; i++) begin
          longint unsigned l;
          l = (HOT_BASE + 64'($urandom_range(32'(HOT_SIZE) - 1))) >> 6;
          version[l] = (version.exists(l) ? version[l] : 0) + 1;
        end
        if (bursts.size() > 0 && $urandom_range(1) == 0)
          next_start = knp_vaddr_t'(bursts[0].line + 64'(2 * $urandom_range(31)));
        else next_start = random_start();
        replan();
        // translation mode changes only with a redirect, paged in one window of each 50,000 cycles
        if (((cycle % 50000) >= 40000 && (cycle % 50000) < 46000) != paged_mode()) begin
          csr.priv <= paged_mode() ? PRIV_M : PRIV_S;
          csr.satp_mode <= paged_mode() ? SATP_BARE : SATP_SV39;
        end
        flush <= f;
        next_ptr = f.ptr + 1'b1;
        flushes++;
      end else if (!STREAM && $urandom_range(79) == 0) begin
        knp_flush_t  f;
        int unsigned kind;
        kind = $urandom_range(2);
        f.valid = 1'b1;
        f.all = (kind == 0);
        f.inclusive = (kind == 2);
        if (expected.size() > 0 && $urandom_range(1) == 0)
          f.ptr = expected[$urandom_range(expected.size()-1)].ptr;
        else f.ptr = next_ptr - 1'b1;
        flush <= f;
        next_ptr   = f.inclusive ? f.ptr : f.ptr + 1'b1;
        next_start = random_start();
        replan();
        fl_valid = 1'b1;
        flushes++;
      end

      // fetch request: withdraw on a flush, otherwise held until taken
      if (fl_valid || !(fetch_valid && !fetch_ready)) begin
        if (expected.size() < MAX_LIVE && (STREAM ? issued < 2 * STREAM_LINES : $urandom_range(
                7
            ) != 0))
          new_request();
        else fetch_valid <= 1'b0;
      end

      // the ftq runs up to 32 blocks ahead of delivery
      while (planned.size() + expected.size() < FTQ_DEPTH &&
             (!STREAM || issued + planned.size() < 2 * STREAM_LINES))
      plan_block();
      pf_valid <= !fl_valid && (pf_index < planned.size());
      ftq_full <= (planned.size() + expected.size() >= FTQ_DEPTH);
      if (pf_index < planned.size()) begin
        pf.ptr   <= next_ptr + knp_ftq_ptr_t'(pf_index);
        pf.start <= planned[pf_index].start;
        pf.bad   <= planned[pf_index].bad;
      end
      if (!STREAM) pf_en <= ((cycle / 12000) % 4) != 3;

      blk_ready <= STREAM ? 1'b1 : ($urandom_range(4) != 0);
    end

    // cycle watchdog
    if (rst_n && expected.size() > 0 && cycle - last_progress > WATCHDOG) begin
      $display("FAIL watchdog: no block for %0d cycles, %0d expected", WATCHDOG, expected.size());
      $fatal(1, "FAIL watchdog");
    end
    if (expected.size() == 0) last_progress = cycle;

    // the same lines again, now from the cache
    if (STREAM && !hit_pass && stream_blocks == 2 * STREAM_LINES) begin
      hit_pass = 1'b1;
      issued = 0;
      next_start = STREAM_BASE;
      replan();
    end

    if (cycle == CYCLES || (STREAM && hit_blocks == 2 * STREAM_LINES)) finish();
  end

  task automatic finish();
    if (STREAM) begin
      real   rate;
      real   avg;
      string suffix;
      string state;
      suffix = pf_en ? "" : "_no_prefetch";
      state = pf_en ? "on" : "off";
      rate = real'(beats) / real'(last_beat_cycle - first_beat_cycle + 1);
      avg = real'(in_flight_sum) / real'(last_beat_cycle - first_beat_cycle + 1);
      $display("stream: %0d blocks, %0d beats in %0d cycles: %0.3f beats per cycle", stream_blocks,
               beats, last_beat_cycle - first_beat_cycle + 1, rate);
      $display("stream: beats in flight peak %0d, mean %0.1f", max_in_flight, avg);
      $display("FIGURE icache_stream_r_beats_per_cycle%s %0.3f 1.0", suffix, rate);
      $display("stream: prefetch %s, %0d blocks walked, %0d prefetch bursts, %0d used", state,
               pf_taken, pf_issued_count, pf_used_count);
      if (!pf_en && (pf_taken != 0 || pf_issued_count != 0)) fail("prefetch ran while disabled");
      if (stream_blocks != 2 * STREAM_LINES) fail("not every block delivered");
      if (beats != 4 * (STREAM_LINES + 1))
        fail($sformatf("%0d beats for %0d lines", beats, STREAM_LINES));
      if (max_in_flight < 32) fail("fewer than 32 beats in flight");
      $display("stream: hit pass %0d blocks in %0d cycles", hit_blocks, hit_last - hit_first + 1);
      if (hit_blocks != 2 * STREAM_LINES || hit_last - hit_first + 1 > 64'(hit_blocks))
        fail("hits below one block per cycle");
    end else begin
      $display("icache: %0d blocks, %0d flushes, %0d fences (%0d on a last beat, %0d on a beat)",
               delivered, flushes, fences, fence_on_last, fence_on_beat);
      $display("icache: %0d resets in mid-burst", resets_in_burst);
      $display(
          "icache: %0d resets, %0d page straddles, %0d faulted blocks, %0d misses, %0d ar, %0d evictions",
          resets, straddles, faulted_blocks, misses, ar_count, evictions);
      $display(
          "icache: prefetch walked %0d blocks, %0d prefetch bursts (at least %0d for lines no fetch asked for, %0d for lines past every block), %0d used",
          pf_taken, pf_issued_count, pf_only_ar, ahead_only_ar, pf_used_count);
      if (pf_issued_count < pf_only_ar || pf_issued_count > ar_count)
        fail($sformatf(
             "%0d prefetch bursts counted, expected %0d to %0d",
             pf_issued_count,
             pf_only_ar,
             ar_count
             ));
      if (delivered < 10000) fail("too few blocks delivered");
      if (pf_taken == 0 || pf_issued_count == 0 || pf_only_ar == 0 || ahead_only_ar == 0 ||
          pf_used_count == 0)
        fail("prefetch coverage");
      if (straddles == 0 || fence_on_last == 0 || resets_in_burst == 0 || evictions == 0)
        fail("coverage");
    end
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $fatal(1, "FAIL %0d errors", errors);
    end
  endtask

endmodule
