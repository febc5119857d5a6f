module tb_icache_redirect;
  import knp_pkg::*;

  // a hit block is taken in the cycle it is offered and shown in c3, and the first block after a
  // flush waits at most one cycle for a fill write
  localparam int unsigned HIT_CYCLES = 2;
  localparam int unsigned FILL_WAIT = 1;
  localparam int unsigned TAKE_LIMIT = 40;
  localparam int unsigned COLD_MAX = 20;
  // lines left listed by a flush that leaves no block waiting on the list
  localparam int unsigned LISTED_OPEN = knp_icache_pkg::ICACHE_RETRY_DEPTH - 3;

  localparam longint unsigned HIT_START = 64'h2010;
  localparam longint unsigned COLD_BASE = 64'h10000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // dut ports
  logic fetch_valid = 1'b0;
  knp_fetch_req_t fetch = '0;
  logic fetch_ready;
  logic pf_ready;
  logic pf_issued;
  logic [1:0] pf_used;
  knp_flush_t flush = '0;
  logic tlb_req_valid;
  knp_tlb_req_t tlb_req;
  knp_tlb_resp_t tlb_resp;
  logic tlb_walk_ok;
  logic blk_valid;
  knp_fetch_blk_t blk;
  logic arvalid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_ID_W-1:0] arid;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [2:0] arprot;
  logic rvalid = 1'b0;
  logic rready;
  logic [AXI_DATA_W-1:0] rdata = '0;
  logic [AXI_ID_W-1:0] rid = '0;
  logic rlast = 1'b0;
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
      .i_pf_en         (1'b0),
      .i_pf_valid      (1'b0),
      .i_pf            ('0),
      .o_pf_ready      (pf_ready),
      .i_ftq_full      (1'b0),
      .i_flush         (flush),
      .i_squash        (flush),
      .i_fence_i       (1'b0),
      .i_invalidate    (1'b0),
      .i_uc_served     ('0),
      .i_uc_served_past('0),
      .o_tlb_req_valid (tlb_req_valid),
      .o_tlb_req       (tlb_req),
      .i_tlb_resp      (tlb_resp),
      .o_tlb_walk_ok   (tlb_walk_ok),
      .o_blk_valid     (blk_valid),
      .o_blk           (blk),
      .i_blk_ready     (1'b1),
      .o_axi_arvalid   (arvalid),
      .i_axi_arready   (1'b1),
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
      .i_axi_rresp     (2'b00),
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
      .i_ptw_resp_valid   (1'b0),
      .i_ptw_resp         ('0),
      .i_sfence_valid     (1'b0),
      .i_sfence_asid_valid(1'b0),
      .i_sfence_asid      ('0),
      .i_sfence_addr_valid(1'b0),
      .i_sfence_addr      ('0)
  );

  initial begin
    csr = '0;
    csr.priv = PRIV_M;
    csr.satp_mode = SATP_BARE;
  end

  // memory: a hash of the parcel address
  function automatic logic [15:0] mem_parcel(longint unsigned addr);
    longint unsigned x;
    x = (addr >> 1) ^ 64'h5bd1e995;
    x = x ^ (x >> 33);
    x = x * 64'hff51afd7ed558ccd;
    x = x ^ (x >> 29);
    x = x * 64'hc4ceb9fe1a85ec53;
    x = x ^ (x >> 32);
    return x[15:0];
  endfunction

  // every block here lies inside one page
  function automatic knp_fetch_blk_t expect_blk(knp_ftq_ptr_t ptr, longint unsigned start);
    knp_fetch_blk_t e;
    e = '0;
    e.ptr = ptr;
    e.start = knp_vaddr_t'(start);
    for (int j = 0; j < FETCH_PARCELS; j++) begin
      e.parcel[j] = mem_parcel(start + 64'(2 * j));
      e.pd[j] = predecode(e.parcel[j]);
      e.fault[j] = FAULT_NONE;
    end
    return e;
  endfunction

  // tracked state, updated once a cycle from the values of the cycle just ended
  typedef struct {
    knp_ftq_ptr_t    ptr;
    longint unsigned start;
  } req_t;
  req_t expected[$];

  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned measured = 0;
  int unsigned worst_take = 0;
  int unsigned worst_show = 0;

  // axi slave: bursts answer only when the scenario sends their beats
  bit [7:0] burst_open;
  longint unsigned burst_line[8];
  int unsigned burst_first[8];
  int unsigned burst_sent[8];
  int unsigned ar_count = 0;
  bit line_asked[longint unsigned];
  int unsigned repeated_ar = 0;
  longint unsigned late_from = 0;
  int unsigned late_ar = 0;

  // fetch and delivery of the block being measured
  knp_ftq_ptr_t watch_ptr;
  bit watch_on = 1'b0;
  longint unsigned watch_taken = 0;
  longint unsigned watch_shown = 0;
  bit fetch_taken = 1'b0;

  function automatic void fail(string msg);
    $display("FAIL cycle %0d: %s", cycle, msg);
    errors++;
    if (errors > 200) $fatal(1, "FAIL too many errors");
  endfunction

  function automatic void observe();
    if (arvalid) begin
      longint unsigned line;
      line = 64'(araddr) & ~64'h3f;
      if (burst_open[arid]) fail($sformatf("second burst on id %0d", arid));
      burst_open[arid]  = 1'b1;
      burst_line[arid]  = line;
      burst_first[arid] = 32'(araddr[5:4]);
      burst_sent[arid]  = 0;
      ar_count++;
      if (line_asked.exists(line)) repeated_ar++;
      if (late_from != 0 && cycle > late_from) late_ar++;
      line_asked[line] = 1'b1;
    end

    fetch_taken = fetch_valid && fetch_ready;
    if (fetch_taken) begin
      if (!flush_hits(flush, fetch.ptr)) begin
        req_t r;
        r.ptr   = fetch.ptr;
        r.start = 64'(fetch.start);
        expected.push_back(r);
      end
      if (watch_on && fetch.ptr == watch_ptr && watch_taken == 0) watch_taken = cycle;
    end

    if (blk_valid && !flush_hits(flush, blk.ptr)) begin
      if (expected.size() == 0) begin
        fail("block with nothing expected");
      end else begin
        knp_fetch_blk_t e;
        e = expect_blk(expected[0].ptr, expected[0].start);
        e.way = blk.way;
        if (blk !== e) fail($sformatf("block ptr %0d start %h differs", e.ptr, e.start));
        if (watch_on && blk.ptr == watch_ptr && watch_shown == 0) watch_shown = cycle;
        void'(expected.pop_front());
      end
    end

    if (flush.valid) begin
      for (int i = expected.size() - 1; i >= 0; i--) begin
        if (flush_hits(flush, expected[i].ptr)) expected.delete(i);
      end
    end
  endfunction

  // inputs of the next cycle, each driven once a clock
  logic next_fetch_valid = 1'b0;
  knp_fetch_req_t next_fetch = '0;
  knp_flush_t next_flush = '0;
  logic next_rvalid = 1'b0;
  logic [AXI_ID_W-1:0] next_rid = '0;
  logic [AXI_DATA_W-1:0] next_rdata = '0;
  logic next_rlast = 1'b0;

  // one clock: drive the inputs, observe the cycle that ended, then set the defaults
  task automatic tick();
    fetch_valid <= next_fetch_valid;
    fetch <= next_fetch;
    flush <= next_flush;
    rvalid <= next_rvalid;
    rid <= next_rid;
    rdata <= next_rdata;
    rlast <= next_rlast;
    @(posedge clk);
    if (rst_n) observe();
    cycle++;
    next_rvalid = 1'b0;
    next_rlast  = 1'b0;
    next_flush  = '0;
    if (fetch_taken) next_fetch_valid = 1'b0;
  endtask

  task automatic ticks(int unsigned n);
    repeat (n) tick();
  endtask

  // next beat of a burst, in the wrapping order
  task automatic beat(int unsigned id);
    int unsigned k;
    k = (burst_first[id] + burst_sent[id]) % 4;
    next_rvalid = 1'b1;
    next_rid = AXI_ID_W'(id);
    for (int p = 0; p < 8; p++) begin
      next_rdata[p*16+:16] = mem_parcel(burst_line[id] + 64'(16 * k + 2 * p));
    end
    next_rlast = (burst_sent[id] == 3);
    burst_sent[id]++;
    if (burst_sent[id] == 4) burst_open[id] = 1'b0;
  endtask

  task automatic offer(knp_ftq_ptr_t ptr, longint unsigned start);
    next_fetch_valid = 1'b1;
    next_fetch.ptr   = ptr;
    next_fetch.start = knp_vaddr_t'(start);
    next_fetch.bad   = 1'b0;
  endtask

  // offer a block and wait until it is taken, false when fetch stays refused
  task automatic fetch_block(knp_ftq_ptr_t ptr, longint unsigned start, int unsigned limit,
                             output bit taken);
    offer(ptr, start);
    taken = 1'b0;
    for (int unsigned c = 0; c < limit && !taken; c++) begin
      tick();
      taken = fetch_taken;
    end
    if (!taken) begin
      next_fetch_valid = 1'b0;
      tick();
    end
  endtask

  // answer every open burst, one beat a cycle, until the cache is idle
  task automatic drain();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 20) begin
      tick();
      if (burst_open != '0) begin
        for (int id = 0; id < 8; id++) begin
          if (burst_open[id]) begin
            beat(id);
            break;
          end
        end
        quiet = 0;
      end else if (expected.size() == 0) begin
        quiet++;
      end
    end
  endtask

  task automatic do_reset();
    next_fetch_valid = 1'b0;
    next_flush = '0;
    next_rvalid = 1'b0;
    next_rlast = 1'b0;
    fetch_valid <= 1'b0;
    flush <= '0;
    rvalid <= 1'b0;
    rlast <= 1'b0;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    expected.delete();
    burst_open = '0;
    line_asked.delete();
    ar_count = 0;
    repeated_ar = 0;
    late_from = 0;
    late_ar = 0;
    @(posedge clk);
  endtask

  // warm the hit block's line
  task automatic warm(knp_ftq_ptr_t ptr);
    bit taken;
    fetch_block(ptr, HIT_START, TAKE_LIMIT, taken);
    if (!taken) fail("hit block not taken when warming");
    drain();
  endtask

  // Cold blocks miss on one line each and wait on the mshrs and the retry list. Their bursts get
  // three beats, and the last beats of the first ones land around a flush that squashes them
  // all. The hit block is offered in the cycle after the flush, and a second flush may follow.
  task automatic scenario(int unsigned cold, int unsigned fills, int signed offset, bit twice);
    knp_ftq_ptr_t ptr;
    int unsigned taken_cold;
    int unsigned refused;
    int unsigned order[$];
    longint unsigned flush_cycle;
    longint unsigned offered;
    bit taken;
    string what;
    what = $sformatf("cold %0d fills %0d offset %0d", cold, fills, offset);
    if (twice) what = {what, " twice"};

    do_reset();
    ptr = '0;
    warm(ptr);

    // cold blocks, until fetch is refused
    taken_cold = 0;
    refused = 0;
    for (int k = 0; k < int'(cold) && refused == 0; k++) begin
      fetch_block(ptr + 1'b1 + knp_ftq_ptr_t'(taken_cold),
                  COLD_BASE + 64'(64 * k) + 64'(2 * (k % 8)), 12, taken);
      if (taken) taken_cold++;
      else refused++;
      if ($test$plusargs("trace") && !taken) $display("%s: cold block %0d refused", what, k);
    end
    ticks(4);
    if (cold == COLD_MAX && refused == 0) fail($sformatf("%s: fetch never refused", what));
    if (ar_count != 1 + ((cold < MSHR_COUNT) ? cold : MSHR_COUNT))
      fail($sformatf("%s: %0d bursts for the cold blocks", what, ar_count - 1));

    // three beats of each burst
    order.delete();
    for (int id = 0; id < 8; id++) if (burst_open[id]) order.push_back(id);
    for (int b = 0; b < 3; b++) begin
      foreach (order[i]) begin
        tick();
        beat(order[i]);
      end
    end
    ticks(4);

    // last beats in consecutive cycles from flush + offset, each written a cycle later
    flush_cycle = cycle + 8;
    while (cycle < flush_cycle + 64'(fills) + 4) begin
      int signed rel;
      tick();
      rel = int'(cycle - flush_cycle) - offset;
      if (rel >= 0 && rel < int'(fills) && rel < order.size()) beat(order[rel]);
      if (cycle == flush_cycle) begin
        knp_flush_t f;
        f = '0;
        f.valid = 1'b1;
        f.ptr = ptr;
        next_flush = f;
        next_fetch_valid = 1'b0;
      end else if (cycle == flush_cycle + 1) begin
        offer(ptr + 1'b1, HIT_START);
        offered = cycle;
        if (!twice) break;
      end else if (twice && cycle == flush_cycle + 2) begin
        knp_flush_t f;
        f = '0;
        f.valid = 1'b1;
        f.ptr = ptr;
        next_flush = f;
        next_fetch_valid = 1'b0;
      end else if (twice && cycle == flush_cycle + 3) begin
        offer(ptr + 1'b1, HIT_START);
        offered = cycle;
        break;
      end
    end
    begin
      int unsigned sent;
      sent = 0;
      watch_ptr   = ptr + 1'b1;
      watch_on    = 1'b1;
      watch_taken = 0;
      watch_shown = 0;
      // keep the remaining last beats coming while the hit block is measured
      for (int c = 0; c < 2 * TAKE_LIMIT && watch_shown == 0; c++) begin
        int signed rel;
        tick();
        rel = int'(cycle - flush_cycle) - offset;
        if (rel >= 0 && rel < int'(fills) && rel < order.size() && burst_open[order[rel]])
          beat(order[rel]);
      end
      watch_on = 1'b0;
      if (watch_taken == 0 || watch_shown == 0) begin
        fail($sformatf("%s: hit block not shown within %0d cycles", what, 2 * TAKE_LIMIT));
      end else begin
        int unsigned take;
        int unsigned show;
        take = 32'(watch_taken - offered);
        show = 32'(watch_shown - watch_taken);
        if (take > worst_take) worst_take = take;
        if (show > worst_show) worst_show = show;
        measured++;
        if ($test$plusargs("trace"))
          $display("%s: taken %0d, shown %0d cycles later", what, take, show);
        if (take != 0 || show > HIT_CYCLES + FILL_WAIT)
          fail($sformatf(
               "%s: hit block taken %0d cycles after its offer and shown %0d cycles later",
               what,
               take,
               show
               ));
      end
    end

    // a flush leaves no more listed lines of squashed blocks than keep fetch open
    late_from = flush_cycle + (twice ? 3 : 1);
    drain();
    if (late_ar > LISTED_OPEN)
      fail($sformatf("%s: %0d bursts after the flush for lines of squashed blocks", what, late_ar));
    late_from = 0;

    // every line that completed was installed once, and reads back
    ptr = ptr + 2'd2;
    for (int k = 0; k < int'(fills) && k < order.size(); k++) begin
      longint unsigned start;
      start = burst_line[order[k]] + 64'(2 * (k % 8));
      fetch_block(ptr, start, TAKE_LIMIT, taken);
      if (!taken) fail($sformatf("%s: refetch refused", what));
      ptr = ptr + 1'b1;
    end
    drain();
    if (!twice && repeated_ar != 0)
      fail($sformatf("%s: %0d completed lines fetched again", what, repeated_ar));
    if (expected.size() != 0)
      fail($sformatf("%s: %0d blocks not delivered", what, expected.size()));
  endtask

  initial begin
    do_reset();

    // squashed blocks fill the mshrs and the retry list
    for (int cold = 9; cold <= COLD_MAX; cold++) scenario(cold, 0, 0, 1'b0);

    // fill writes in a row around the hit block's offer
    for (int fills = 1; fills <= 8; fills++) begin
      for (int offset = -2; offset <= 2; offset++) begin
        scenario(8, fills, offset, 1'b0);
        scenario(COLD_MAX, fills, offset, 1'b0);
      end
    end

    // a second flush while the fill register holds a line
    for (int fills = 3; fills <= 8; fills++) begin
      for (int offset = -1; offset <= 1; offset++) scenario(COLD_MAX, fills, offset, 1'b1);
    end

    $display("icache_redirect: %0d redirects measured, taken at most %0d cycles after the offer,",
             measured, worst_take);
    $display("icache_redirect: shown at most %0d cycles after being taken (limit %0d)", worst_show,
             HIT_CYCLES + FILL_WAIT);
    if (measured != COLD_MAX - 8 + 2 * 40 + 18) fail("not every redirect measured");
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $fatal(1, "FAIL %0d errors", errors);
    end
  end

  // watchdog
  initial begin
    #50000000;
    $fatal(1, "FAIL watchdog");
  end

endmodule
