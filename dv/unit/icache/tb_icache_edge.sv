module tb_icache_edge;
  import knp_pkg::*;

  localparam int unsigned WATCHDOG = 2000;
  localparam int unsigned WALK_DELAY = 3;
  localparam int unsigned AXI_DELAY = 6;
  localparam logic [15:0] C_NOP = 16'h0001;
  localparam logic [15:0] WIDE = 16'h8ab3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // dut ports
  logic fetch_valid;
  knp_fetch_req_t fetch;
  logic fetch_ready;
  logic pf_ready;
  logic pf_issued;
  logic [1:0] pf_used;
  knp_flush_t flush;
  logic tlb_req_valid;
  knp_tlb_req_t tlb_req;
  knp_tlb_resp_t tlb_resp;
  logic tlb_walk_ok;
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
  logic sfence;
  logic ptw_req_valid;
  knp_ptw_req_t ptw_req;
  logic ptw_resp_valid;
  knp_ptw_resp_t ptw_resp;
  logic itlb_miss;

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
      .i_sfence_valid     (sfence),
      .i_sfence_asid_valid(1'b0),
      .i_sfence_asid      ('0),
      .i_sfence_addr_valid(1'b0),
      .i_sfence_addr      ('0),
      .o_miss             (itlb_miss)
  );

  // memory by physical address, c.nop wherever nothing was written
  logic [15:0] mem[longint unsigned];

  function automatic logic [15:0] mem_parcel(longint unsigned pa);
    return mem.exists(pa) ? mem[pa] : C_NOP;
  endfunction

  function automatic bit wide_at(longint unsigned pa);
    logic [15:0] parcel;
    parcel = mem_parcel(pa);
    return parcel[1:0] == 2'b11;
  endfunction

  // page tables: 64-bit virtual page number to physical page number, 4 KiB leaves only
  longint unsigned page_map[longint unsigned];

  // pmp entry 15 covers all memory with x, or no entry is set
  bit pmp_open;

  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned upper_faults = 0;
  int unsigned upper_fetched = 0;
  longint unsigned cycle = 0;

  task automatic fail(string msg);
    $display("FAIL cycle %0d: %s", cycle, msg);
    errors++;
  endtask

  function automatic bit paged_mode();
    return (csr.priv != PRIV_M) && (csr.satp_mode != SATP_BARE);
  endfunction

  // the 64-bit address that a 48-bit virtual address field stands for
  function automatic longint unsigned widen(knp_vaddr_t va);
    if (paged_mode()) return {{(XLEN - VA_W) {va[VA_W-1]}}, va};
    return {{(XLEN - VA_W) {1'b0}}, va};
  endfunction

  // bits 63 down to 47 (sv48) or 38 (sv39) all equal
  function automatic bit canonical(longint unsigned va);
    int unsigned top;
    top = (csr.satp_mode == SATP_SV48) ? 47 : 38;
    return (($signed(va) >>> top) == 0) || (($signed(va) >>> top) == -1);
  endfunction

  // fetch check of one address: 48 physical bits, canonical form, page map, pmp
  function automatic knp_fault_e translate(longint unsigned va, output longint unsigned pa);
    pa = 0;
    if (!paged_mode()) begin
      if ((va >> PA_W) != 0) return FAULT_ACCESS;
      pa = va;
    end else begin
      if (!canonical(va)) return FAULT_PAGE;
      if (!page_map.exists(va >> 12)) return FAULT_PAGE;
      pa = (page_map[va>>12] << 12) | (va & 64'hfff);
    end
    if (csr.priv != PRIV_M && !pmp_open) return FAULT_ACCESS;
    return FAULT_NONE;
  endfunction

  // reference block: 17 parcels from the start, up to the page end unless the last parcel of the
  // page starts a 32-bit instruction
  function automatic knp_fetch_blk_t expect_blk(knp_ftq_ptr_t ptr, knp_vaddr_t start);
    knp_fetch_blk_t e;
    longint unsigned first;
    longint unsigned page_end;
    longint unsigned in_page;
    longint unsigned pa;
    longint unsigned addr;
    bit straddle;
    knp_fault_e f;
    e = '0;
    e.ptr = ptr;
    e.start = start;
    first = widen(start);
    page_end = (first | 64'hfff) + 1;
    in_page = (page_end - first) / 2;
    f = translate(page_end - 2, pa);
    straddle = (in_page < FETCH_PARCELS) && (f == FAULT_NONE) && wide_at(pa);
    for (int j = 0; j < FETCH_PARCELS; j++) begin
      if (64'(j) >= in_page && !straddle) continue;
      addr = first + 64'(2 * j);
      f = translate(addr, pa);
      e.fault[j] = f;
      if (f == FAULT_NONE) begin
        e.parcel[j] = mem_parcel(pa);
        e.pd[j] = predecode(mem_parcel(pa));
      end
    end
    return e;
  endfunction

  function automatic int unsigned in_page_of(longint unsigned start);
    return 32'(((start | 64'hfff) + 1 - start) / 2);
  endfunction

  // lines that the blocks of the current case may fill, and pages they may walk
  bit wanted[longint unsigned];
  bit wanted_page[longint unsigned];

  function automatic void want_lines(knp_vaddr_t start);
    longint unsigned first;
    longint unsigned page_end;
    longint unsigned addr;
    longint unsigned pa;
    first = widen(start);
    page_end = (first | 64'hfff) + 1;
    for (int j = 0; j < FETCH_PARCELS; j++) begin
      addr = first + 64'(2 * j);
      if (paged_mode() && canonical(addr)) wanted_page[addr>>12] = 1'b1;
      if (translate(addr, pa) == FAULT_NONE) wanted[pa&~64'h3f] = 1'b1;
      if (addr == page_end - 2) begin
        if (translate(addr, pa) != FAULT_NONE || !wide_at(pa)) break;
      end
    end
  endfunction

  // walker model: a leaf for mapped pages, otherwise a page fault
  int unsigned walk_wait = 0;
  knp_ptw_req_t walk_q;
  bit walk_busy = 1'b0;

  always @(posedge clk) begin
    ptw_resp_valid <= 1'b0;
    ptw_resp <= '0;
    if (!rst_n) begin
      walk_busy = 1'b0;
    end else if (walk_busy) begin
      if (walk_wait > 1) begin
        walk_wait--;
      end else begin
        knp_ptw_resp_t   r;
        longint unsigned va;
        r = '0;
        if (walk_q.mode == SATP_SV48)
          va = {{(XLEN - VA_W) {walk_q.vpn[VPN_W-1]}}, walk_q.vpn, 12'h0};
        else va = {{(XLEN - 39) {walk_q.vpn[26]}}, walk_q.vpn[26:0], 12'h0};
        if (!wanted_page.exists(va >> 12))
          fail($sformatf("walk of page %h that no parcel needs", va));
        if (page_map.exists(va >> 12)) begin
          r.ppn = PPN_W'(page_map[va>>12]);
          r.size = PAGE_4K;
          r.r = 1'b1;
          r.x = 1'b1;
          r.a = 1'b1;
        end else begin
          r.page_fault = 1'b1;
        end
        ptw_resp_valid <= 1'b1;
        ptw_resp <= r;
        walk_busy = 1'b0;
      end
    end else if (ptw_req_valid) begin
      walk_q = ptw_req;
      walk_wait = WALK_DELAY;
      walk_busy = 1'b1;
    end
  end

  // axi slave: wrapping bursts in order of their ar handshake
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    longint unsigned     line;
    int unsigned         first;
    int unsigned         sent;
    longint unsigned     due;
  } burst_t;
  burst_t bursts[$];

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      bursts.delete();
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      arready <= 1'b0;
    end else begin
      if (arvalid && arready) begin
        burst_t b;
        b.id = arid;
        b.line = 64'(araddr) & ~64'h3f;
        b.first = 32'(araddr[5:4]);
        b.sent = 0;
        b.due = cycle + AXI_DELAY;
        if (!wanted.exists(b.line))
          fail($sformatf("fill of line %h that no parcel of the case needs", b.line));
        bursts.push_back(b);
      end
      arready <= ($urandom_range(3) != 0);
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      if (!(rvalid && !rready) && bursts.size() > 0 && bursts[0].due <= cycle) begin
        int unsigned k;
        k = (bursts[0].first + bursts[0].sent) % 4;
        for (int p = 0; p < 8; p++) begin
          rdata[p*16+:16] <= mem_parcel(bursts[0].line + 64'(16 * k + 2 * p));
        end
        rvalid <= 1'b1;
        rid <= bursts[0].id;
        rresp <= AXI_RESP_OKAY;
        rlast <= (bursts[0].sent == 3);
        bursts[0].sent++;
        if (bursts[0].sent == 4) void'(bursts.pop_front());
      end
    end
  end

  always @(posedge clk) blk_ready <= ($urandom_range(2) != 0);

  knp_ftq_ptr_t next_ptr = '0;

  // a redirect that sets the privilege and translation mode and empties the itlb
  task automatic redirect(logic [1:0] priv, logic [3:0] mode, bit open);
    @(posedge clk);
    flush.valid <= 1'b1;
    flush.all <= 1'b1;
    flush.inclusive <= 1'b0;
    flush.ptr <= next_ptr - 1'b1;
    sfence <= 1'b1;
    csr.priv <= priv;
    csr.satp_mode <= mode;
    csr.pmpcfg <= '0;
    csr.pmpaddr <= '0;
    if (open) begin
      csr.pmpcfg[15]  <= 8'h1c;
      csr.pmpaddr[15] <= '1;
    end
    pmp_open = open;
    @(posedge clk);
    flush  <= '0;
    sfence <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  // one block from the ftq, compared with the reference when the aligner takes it
  task automatic fetch_block(string name, longint unsigned start);
    knp_fetch_blk_t  e;
    longint unsigned waited;
    int unsigned     upper;
    e = expect_blk(next_ptr, VA_W'(start));
    want_lines(VA_W'(start));
    fetch_valid <= 1'b1;
    fetch.ptr   <= next_ptr;
    fetch.start <= VA_W'(start);
    fetch.bad   <= 1'b0;
    do @(posedge clk); while (!fetch_ready);
    fetch_valid <= 1'b0;
    next_ptr = next_ptr + 1'b1;
    waited   = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > WATCHDOG) begin
        fail($sformatf("%s: no block from %h", name, start));
        return;
      end
    end while (!(blk_valid && blk_ready));
    e.way = blk.way;
    checked++;

    // every case places a 32-bit instruction in the last parcel of the page
    upper = in_page_of(start);
    if (e.pd[upper-1].len32 && e.fault[upper-1] == FAULT_NONE) begin
      if (e.fault[upper] != FAULT_NONE) upper_faults++;
      else upper_fetched++;
    end
    if (blk !== e) begin
      fail($sformatf("%s: block from %h differs", name, start));
      for (int j = 0; j < FETCH_PARCELS; j++) begin
        if (blk.parcel[j] !== e.parcel[j] || blk.pd[j] !== e.pd[j] || blk.fault[j] !== e.fault[j])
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
    end else if ($test$plusargs("trace")) begin
      $display("%s: block from %h, upper parcel %h fault %0d", name, start, blk.parcel[upper],
               blk.fault[upper]);
    end
  endtask

  // a 32-bit instruction in the last parcel of the page at page_end, as the last of a block too,
  // fetched twice so that the second pass hits in the cache
  task automatic top_case(string name, logic [1:0] priv, logic [3:0] mode, bit open,
                          longint unsigned page_end);
    wanted.delete();
    wanted_page.delete();
    redirect(priv, mode, open);
    for (int pass = 0; pass < 2; pass++) begin
      fetch_block(name, page_end - 2);
      fetch_block(name, page_end - 32);
    end
  endtask

  initial begin
    csr = '0;
    csr.priv = PRIV_M;
    csr.satp_mode = SATP_BARE;
    fetch_valid = 1'b0;
    fetch = '0;
    flush = '0;
    sfence = 1'b0;
    rvalid = 1'b0;
    rdata = '0;
    rid = '0;
    rresp = '0;
    rlast = 1'b0;
    arready = 1'b0;
    pmp_open = 1'b0;

    // bare and m-mode: the upper parcel of the last parcel of the 48-bit space, and what address 0
    // and 2^47 hold
    mem[64'h0000_ffff_ffff_fffe] = WIDE;
    mem[64'h0000_0000_0000_0000] = 16'h1111;
    mem[64'h0000_7fff_ffff_fffe] = WIDE;
    mem[64'h0000_8000_0000_0000] = 16'h4444;

    // sv48: the last page of the lower half, the first page of the upper half, the last page of
    // the upper half and page 0
    page_map[64'h0000_7fff_ffff_f000>>12] = 64'h8_0010;
    page_map[64'hffff_8000_0000_0000>>12] = 64'h8_0020;
    page_map[64'hffff_ffff_ffff_f000>>12] = 64'h8_0030;
    page_map[64'h0000_0000_0000_0000>>12] = 64'h8_0040;
    mem[64'h8_0010_ffe] = WIDE;
    mem[64'h8_0020_000] = 16'h2222;
    mem[64'h8_0030_ffe] = WIDE;
    mem[64'h8_0040_000] = 16'h3333;

    // sv39: the last page of the lower half
    page_map[64'h0000_003f_ffff_f000>>12] = 64'h8_0050;
    mem[64'h8_0050_ffe] = WIDE;

    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    top_case("bare beyond 48 bits", PRIV_M, SATP_BARE, 1'b0, 64'h0001_0000_0000_0000);
    top_case("bare s-mode beyond 48 bits", PRIV_S, SATP_BARE, 1'b1, 64'h0001_0000_0000_0000);
    top_case("m-mode sv48 beyond 48 bits", PRIV_M, SATP_SV48, 1'b0, 64'h0001_0000_0000_0000);
    top_case("bare into bit 47", PRIV_M, SATP_BARE, 1'b0, 64'h0000_8000_0000_0000);
    top_case("sv48 into the upper half", PRIV_S, SATP_SV48, 1'b1, 64'h0000_8000_0000_0000);
    top_case("sv48 wrap to 0", PRIV_S, SATP_SV48, 1'b1, 64'h0000_0000_0000_0000);
    top_case("sv39 past the lower half", PRIV_S, SATP_SV39, 1'b1, 64'h0000_0040_0000_0000);
    top_case("sv39 wrap to 0", PRIV_S, SATP_SV39, 1'b1, 64'h0000_0000_0000_0000);

    // the sv48 case once more with the upper half unmapped
    page_map.delete(64'hffff_8000_0000_0000 >> 12);
    top_case("sv48 into the unmapped upper half", PRIV_S, SATP_SV48, 1'b1, 64'h0000_8000_0000_0000);

    repeat (20) @(posedge clk);
    $display("icache_edge: %0d blocks checked, %0d upper parcels faulted, %0d fetched", checked,
             upper_faults, upper_fetched);
    if (checked != 36 || upper_faults != 24 || upper_fetched != 12) fail("case count");
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $fatal(1, "FAIL %0d errors", errors);
    end
  end

endmodule
