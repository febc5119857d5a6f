module tb_btb;

  import knp_pkg::*;
  import btb_model_pkg::*;

  localparam int WATCHDOG = 400000;
  localparam int ROW_CYCLES = 2;
  localparam int QUIET_CYCLES = 30;

  logic           clk;
  logic           rst_n;
  logic           l0_en;
  logic           l1_en;
  knp_vaddr_t     s1_pc;
  logic           l0_hit;
  knp_pred_t      l0_pred;
  logic           s0_valid;
  knp_vaddr_t     s0_pc;
  logic           s0_block;
  logic           s0_redirect;
  logic           ready;
  logic           l1_valid;
  knp_vaddr_t     l1_pc;
  logic           l1_hit;
  knp_pred_t      l1_pred;
  knp_btb_meta_t  l1_meta;
  logic           l0_wr_valid;
  knp_vaddr_t     l0_wr_pc;
  logic           l0_wr_keep;
  knp_pred_t      l0_wr_pred;
  logic           train_valid;
  logic           train_ready;
  logic           train_drop;
  knp_btb_train_t train;

  knp_btb dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_flush      (1'b0),
      .i_l0_en      (l0_en),
      .i_l1_en      (l1_en),
      .i_s0_redirect(s0_redirect),
      .i_s1_pc      (s1_pc),
      .o_l0_hit     (l0_hit),
      .o_l0_pred    (l0_pred),
      .i_s0_valid   (s0_valid),
      .i_s0_pc      (s0_pc),
      .o_s0_block   (s0_block),
      .o_ready      (ready),
      .o_l1_valid   (l1_valid),
      .o_l1_pc      (l1_pc),
      .o_l1_hit     (l1_hit),
      .o_l1_pred    (l1_pred),
      .o_l1_meta    (l1_meta),
      .i_l0_wr_valid(l0_wr_valid),
      .i_l0_wr_pc   (l0_wr_pc),
      .i_l0_wr_keep (l0_wr_keep),
      .i_l0_wr_pred (l0_wr_pred),
      .i_train_valid(train_valid),
      .o_train_ready(train_ready),
      .i_train      (train),
      .o_train_drop (train_drop)
  );

  // ram port probes
  logic [3:0] ram_req;
  logic [3:0] ram_we;
  logic [9:0] ram_addr;

  assign ram_req = {
    dut.u_l1.g_way[3].u_ram.i_req,
    dut.u_l1.g_way[2].u_ram.i_req,
    dut.u_l1.g_way[1].u_ram.i_req,
    dut.u_l1.g_way[0].u_ram.i_req
  };
  assign ram_we = {
    dut.u_l1.g_way[3].u_ram.i_we,
    dut.u_l1.g_way[2].u_ram.i_we,
    dut.u_l1.g_way[1].u_ram.i_we,
    dut.u_l1.g_way[0].u_ram.i_we
  };
  assign ram_addr = dut.u_l1.g_way[0].u_ram.i_addr;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // checker state
  btb_model       model;
  lookup_m        pipe                  [2];
  knp_btb_train_t train_q               [$];
  knp_btb_train_t work_q                [$];
  // training queue occupancy as the engine pops it, and cycles of pops still to come
  int             queue_count;
  longint         queue_pop_at          [$];
  int             drops = 0;
  rmw_m           write_pending         [$];
  int             errors = 0;
  int             cycle = 0;
  int             train_ram_cycles = 0;
  int             lookups = 0;
  int             l1_hits = 0;
  int             l0_hits = 0;
  int             requests = 0;
  int             changes = 0;
  int             writes = 0;
  int             evictions = 0;
  int             forced = 0;
  int             idle_wait = 0;
  int             max_wait = 0;
  int             restart_waits = 0;
  int             redirects = 0;
  bit             block_history         [3];

  // engine timing: the cycle of the last training read, and the first cycle in which the next
  // read may be made
  longint         engine_read_at = -100;
  longint         engine_free_at = 0;
  bit             was_reset = 1;

  // stimulus knobs, read by the driver every cycle
  int             p_lookup = 0;
  int             p_redirect = 0;
  bit             s0_busy = 0;
  int             p_l0_lookup = 0;
  int             p_l0_write = 0;
  knp_vaddr_t     pc_pool               [$];
  knp_vaddr_t     l1_next_pc;
  bit             l1_next_valid = 0;
  knp_vaddr_t     l0_next_pc;
  bit             l0_next_valid = 0;
  bit             l0_next_wr = 0;
  bit             l0_next_keep;
  knp_pred_t      l0_next_pred;

  int             reset_left = 0;
  bit             l0_en_want = 1;
  bit             l1_en_want = 1;
  lookup_m        last_result;
  bit             last_result_valid = 0;

  task automatic fail(string msg);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "FAIL too many errors");
  endtask

  function automatic knp_vaddr_t pick_pc();
    return pc_pool[$urandom_range(pc_pool.size()-1)];
  endfunction

  function automatic knp_pred_t random_pred();
    knp_pred_t p;
    p = '0;
    p.end_ofs = knp_ofs_t'($urandom_range(16));
    p.taken = 1'($urandom);
    p.cfi = knp_cfi_e'($urandom_range(6));
    p.target = knp_vaddr_t'({$urandom, $urandom}) & ~48'h1;
    p.br_valid = 2'($urandom);
    p.br_ofs[0] = knp_ofs_t'($urandom_range(16));
    p.br_ofs[1] = knp_ofs_t'($urandom_range(16));
    p.br_taken = 2'($urandom);
    return p;
  endfunction

  // the engine has a read or a write to make in this cycle
  function automatic bit engine_wants();
    bit wants_write;
    bit wants_read;
    wants_write = write_pending.size() != 0 && cycle >= engine_read_at + ROW_CYCLES + 1;
    wants_read  = write_pending.size() == 0 && work_q.size() != 0 && cycle >= engine_free_at;
    return model.ready() && (wants_read || wants_write);
  endfunction

  // driver: inputs change at the falling edge
  task automatic drive();
    rst_n = (reset_left == 0);
    if (reset_left > 0) reset_left--;
    l0_en = l0_en_want;
    l1_en = l1_en_want;
    s0_valid = 1'b0;
    s0_pc = knp_vaddr_t'({$urandom, $urandom});

    // A redirect looks up its target. Before the inputs settle, o_s0_block still shows the last
    // cycle's redirect, so the blocked cycles come from the engine timing, which the checker
    // compares with o_s0_block.
    s0_redirect = rst_n && pc_pool.size() > 0 && ($urandom_range(99) < p_redirect);
    if (rst_n && (s0_redirect || !engine_wants())) begin
      if (l1_next_valid) begin
        s0_valid = 1'b1;
        s0_pc = l1_next_pc;
        l1_next_valid = 0;
      end else if (pc_pool.size() > 0 && (s0_redirect || s0_busy || $urandom_range(
              99
          ) < p_lookup)) begin
        s0_valid = 1'b1;
        s0_pc = pick_pc();
      end
    end

    s1_pc = knp_vaddr_t'({$urandom, $urandom});
    if (l0_next_valid) begin
      s1_pc = l0_next_pc;
      l0_next_valid = 0;
    end else if (pc_pool.size() > 0 && $urandom_range(99) < p_l0_lookup) begin
      s1_pc = pick_pc();
    end

    l0_wr_valid = 1'b0;
    l0_wr_keep = 1'b0;
    l0_wr_pc = '0;
    l0_wr_pred = '0;
    if (rst_n && l0_next_wr) begin
      l0_wr_valid = 1'b1;
      l0_wr_pc = l0_next_pc;
      l0_wr_keep = l0_next_keep;
      l0_wr_pred = l0_next_pred;
      l0_next_wr = 0;
    end else if (rst_n && pc_pool.size() > 0 && $urandom_range(99) < p_l0_write) begin
      l0_wr_valid = 1'b1;
      l0_wr_pc = pick_pc();
      l0_wr_keep = ($urandom_range(3) != 0);
      l0_wr_pred = random_pred();
    end

    train_valid = rst_n && (train_q.size() > 0);
    train = (train_q.size() > 0) ? train_q[0] : '0;
  endtask

  // checker: runs after the inputs settle, before the rising edge
  task automatic check();
    bit        exp_hit;
    knp_pred_t exp_pred;
    lookup_m   expect_now;
    bit        rd;
    bit        wr;
    bit        train_rd;
    bit        train_access;
    bit        restart;
    bit        wants;
    bit        exp_block;
    int        count_now;
    int        pops;

    if (!rst_n) begin
      model.reset();
      pipe[0].valid = 0;
      pipe[1].valid = 0;
      work_q.delete();
      queue_count = 0;
      queue_pop_at.delete();
      write_pending.delete();
      train_q.delete();
      idle_wait = 0;
      block_history = '{0, 0, 0};
      engine_read_at = -100;
      engine_free_at = 0;
      was_reset = 1;
      if (train_ready) fail("train ready in reset");
      if (train_drop) fail("train drop in reset");
      if (s0_block) fail("s0 blocked in reset");
      return;
    end

    // l0 lookup and write
    model.l0_lookup(s1_pc, l0_en, exp_hit, exp_pred);
    if (l0_hit !== exp_hit)
      fail($sformatf("l0 hit %0d expected %0d pc %h", l0_hit, exp_hit, s1_pc));
    else if (exp_hit && l0_pred !== exp_pred) fail($sformatf("l0 pred pc %h", s1_pc));
    if (exp_hit) l0_hits++;
    if (l0_wr_valid) model.l0_write(l0_wr_pc, l0_wr_keep, l0_wr_pred);

    // l1 answer of the lookup two cycles back
    expect_now = pipe[1];
    if (!was_reset || expect_now.valid) begin
      if (l1_valid !== expect_now.valid) begin
        fail($sformatf("l1 valid %0d expected %0d", l1_valid, expect_now.valid));
      end else if (expect_now.valid) begin
        if (l1_pc !== expect_now.pc) fail("l1 pc");
        if (l1_hit !== expect_now.hit)
          fail($sformatf("l1 hit %0d expected %0d pc %h", l1_hit, expect_now.hit, l1_pc));
        if (l1_pred !== expect_now.pred)
          fail($sformatf("l1 pred pc %h seen %h expected %h", l1_pc, l1_pred, expect_now.pred));
        if (l1_meta !== expect_now.meta)
          fail($sformatf("l1 meta pc %h seen %h expected %h", l1_pc, l1_meta, expect_now.meta));
        if (expect_now.hit) l1_hits++;
        last_result = expect_now;
        last_result_valid = 1;
      end
    end
    pipe[1] = pipe[0];
    pipe[0].valid = 0;

    // ready and the sweep
    if (ready !== model.ready()) fail($sformatf("ready %0d expected %0d", ready, model.ready()));

    // ram activity of this cycle
    rd = |(ram_req & ~ram_we);
    wr = |(ram_req & ram_we);
    if (rd && wr) fail("ram read and write in one cycle");
    if (!model.ready()) begin
      if (rd) fail("ram read during the sweep");
      if (ram_req !== 4'hf || ram_we !== 4'hf) fail("sweep does not write every way");
    end

    // l1 lookup issued now
    if (s0_valid) begin
      expect_now = model.lookup(s0_pc, l1_en);
      pipe[0] = expect_now;
      lookups++;
      if (model.ready() && l1_en && !rd) fail("lookup did not read the ram");
      if (rd && ram_addr !== 10'(btb_model::set_of(s0_pc))) fail("lookup read the wrong set");
    end

    // access the engine wants in this cycle, and the forcing rule
    restart = s0_redirect;
    wants = engine_wants();
    exp_block = wants && !restart;
    if (s0_redirect) redirects++;

    // training accesses
    train_rd = model.ready() && rd && !s0_valid;
    train_access = train_rd || (model.ready() && wr);
    if (train_rd) begin
      rmw_m r;
      if (work_q.size() == 0) begin
        fail("training read without a change to make");
      end else if (write_pending.size() != 0) begin
        fail("training read before the previous write");
      end else begin
        r = model.modify(work_q.pop_front());
        if (ram_addr !== 10'(r.set)) fail("training read of the wrong set");
        engine_read_at = cycle;
        if (r.write) begin
          write_pending.push_back(r);
        end else begin
          queue_pop_at.push_back(cycle + ROW_CYCLES);
          engine_free_at = cycle + ROW_CYCLES + 1;
        end
      end
      train_ram_cycles++;
    end
    if (model.ready() && wr) begin
      if (write_pending.size() == 0) begin
        fail("training write not expected");
      end else begin
        rmw_m r = write_pending.pop_front();
        if (ram_addr !== 10'(r.set)) fail("training write to the wrong set");
        if (ram_we !== 4'(1 << r.way))
          fail($sformatf("training write way %b expected %0d", ram_we, r.way));
        model.apply(r);
        queue_pop_at.push_back(cycle);
        engine_free_at = cycle + 1;
        writes++;
        if (r.evict) evictions++;
      end
      train_ram_cycles++;
    end

    // forced cycles
    if (s0_block !== exp_block)
      fail($sformatf(
           "s0 block %0d expected %0d (access wanted %0d, restart %0d)",
           s0_block,
           exp_block,
           wants,
           restart
           ));
    if (train_access != (wants && !s0_valid))
      fail(
          $sformatf(
          "training access %0d with access wanted %0d and lookup %0d", train_access, wants, s0_valid
          ));
    if (s0_block) begin
      forced++;
      if (s0_valid) fail("lookup issued while blocked");
      if (!train_access) fail("s0 blocked without a training access");
      if (32'(s0_block) + 32'(block_history[0]) + 32'(block_history[1]) + 32'(block_history[2]) > 2)
        fail("s0 blocked in more than two cycles of four");
    end
    block_history = '{block_history[1], block_history[2], s0_block};
    if (wants && !train_access && restart) restart_waits++;

    // wait while work is outstanding, which outside redirect cycles is only the row read
    if (model.ready() && (work_q.size() > 0 || write_pending.size() > 0) && !train_access) begin
      idle_wait++;
      if (idle_wait > max_wait) max_wait = idle_wait;
    end else begin
      idle_wait = 0;
    end

    // Training handshake. Every request is taken, and a change that finds the queue full is
    // dropped.
    count_now = queue_count;
    if (!train_ready) fail("train not ready out of reset");
    if (train_drop && !train_valid) fail("train drop without a request");
    if (train_valid && train_ready) begin
      bit change;
      bit full;
      requests++;
      change = btb_model::decide(train);
      full   = count_now >= knp_btb_pkg::TRAIN_QUEUE_DEPTH;
      if (train_drop != (change && full))
        fail($sformatf(
             "train drop %0d with change %0d and %0d queued", train_drop, change, count_now));
      if (change && full) begin
        drops++;
      end else if (change) begin
        work_q.push_back(train);
        queue_count++;
        changes++;
      end
      void'(train_q.pop_front());
    end
    pops = 0;
    while (queue_pop_at.size() != 0 && queue_pop_at[0] <= cycle) begin
      void'(queue_pop_at.pop_front());
      pops++;
    end
    queue_count -= pops;

    model.tick();
    was_reset = 0;
  endtask

  task automatic cycles(int n);
    repeat (n) begin
      @(negedge clk);
      cycle++;
      drive();
      #1;
      check();
    end
  endtask

  task automatic do_reset(int n);
    reset_left = n;
    cycles(n);
  endtask

  task automatic wait_quiet();
    int n = 0;
    while (n < QUIET_CYCLES) begin
      cycles(1);
      if (train_q.size() == 0 && work_q.size() == 0 && write_pending.size() == 0) n++;
      else n = 0;
    end
  endtask

  task automatic wait_ready();
    while (!model.ready()) cycles(1);
  endtask

  // one lookup, result taken from the model once checked against the design
  task automatic look(knp_vaddr_t pc, output lookup_m r);
    l1_next_pc = pc;
    l1_next_valid = 1;
    last_result_valid = 0;
    while (!last_result_valid || last_result.pc != pc) cycles(1);
    r = last_result;
  endtask

  // a block as the program runs it
  typedef struct {
    knp_vaddr_t start;
    int         n;
    int         ofs[3];
    knp_cfi_e   cfi[3];
    knp_vaddr_t target[3];
    bit         target_ok[3];
    int         bias[3];
    bit         straddle;
  } block_t;

  block_t blocks[$];

  function automatic knp_vaddr_t near_target(knp_vaddr_t start);
    knp_vaddr_t t;
    t = start ^ (knp_vaddr_t'($urandom) & 48'h0f_fffe);
    return t & ~48'h1;
  endfunction

  function automatic knp_vaddr_t far_target(knp_vaddr_t start);
    return (start ^ 48'h1000_0000) & ~48'h1;
  endfunction

  // a target in the 2 MiB region above or below the start's
  function automatic knp_vaddr_t neighbour_target(knp_vaddr_t start);
    knp_vaddr_t region;
    region = (start >> 21) + ($urandom_range(1) ? 48'd1 : -48'd1);
    return (region << 21) | (knp_vaddr_t'($urandom) & 48'h1f_fffe);
  endfunction

  function automatic knp_vaddr_t any_target(knp_vaddr_t start);
    int pick;
    pick = $urandom_range(7);
    if (pick == 0) return far_target(start);
    if (pick == 1) return neighbour_target(start);
    return near_target(start);
  endfunction

  function automatic block_t random_block(knp_vaddr_t start);
    block_t b;
    int last;
    int ofs;
    b.start = start;
    last = btb_model::fall_end(start);
    b.straddle = ($urandom_range(3) == 0);
    b.n = $urandom_range(3);
    ofs = 0;
    for (int i = 0; i < b.n; i++) begin
      ofs = ofs + $urandom_range(1, 4);
      if (ofs > last + (b.straddle ? 1 : 0)) begin
        b.n = i;
        break;
      end
      b.ofs[i] = ofs;
      b.cfi[i] = ($urandom_range(2) != 0) ? CFI_BRANCH : knp_cfi_e'($urandom_range(2, 6));
      b.target[i] = any_target(start);
      b.target_ok[i] = ($urandom_range(15) != 0);
      b.bias[i] = $urandom_range(100);
    end
    return b;
  endfunction

  // commit record of one run of block b, predicted with lookup result r
  function automatic knp_btb_train_t commit_of(block_t b, lookup_m r);
    knp_btb_train_t t;
    int last;
    t = '0;
    t.start = b.start;
    t.meta = r.meta;
    t.pred = r.pred;
    last = btb_model::fall_end(b.start) + (b.straddle ? 1 : 0);
    t.taken = 0;
    t.last_ofs = knp_ofs_t'(last);
    for (int i = 0; i < b.n; i++) begin
      bit taken;
      taken = (b.cfi[i] != CFI_BRANCH) || ($urandom_range(99) < b.bias[i]);
      if (taken) begin
        t.taken = 1;
        t.taken_ofs = knp_ofs_t'(b.ofs[i]);
        t.cfi = b.cfi[i];
        t.target = b.target[i];
        // returns and indirect jumps change targets, some of them far
        if (b.cfi[i] inside {CFI_RET, CFI_JUMP_IND, CFI_CALL_IND} && $urandom_range(1)) begin
          t.target = ($urandom_range(3) == 0) ? far_target(b.start) : any_target(b.start);
        end
        t.target_ok = b.target_ok[i];
        t.last_ofs  = knp_ofs_t'(b.ofs[i]);
        break;
      end
    end
    // the aligner corrects a wrong fall-through before the entry is final
    if (!t.pred.taken && !t.taken) t.pred.end_ofs = knp_ofs_t'(last);
    if ($urandom_range(9) == 0) t.pred.target = near_target(b.start);
    return t;
  endfunction

  // training request built from chosen fields
  function automatic knp_btb_train_t request(knp_vaddr_t start, lookup_m r, bit taken, int ofs,
                                             knp_cfi_e cfi, knp_vaddr_t target, int last_ofs);
    knp_btb_train_t t;
    t = '0;
    t.start = start;
    t.meta = r.meta;
    t.pred = r.pred;
    t.taken = taken;
    t.taken_ofs = knp_ofs_t'(ofs);
    t.cfi = cfi;
    t.target = target;
    t.target_ok = 1;
    t.last_ofs = knp_ofs_t'(last_ofs);
    return t;
  endfunction

  // one request on its own, with its ram cycles counted against the model
  task automatic train_alone(knp_btb_train_t t, string name, output int used);
    int   count_start;
    int   expected;
    rmw_m r;
    wait_quiet();
    expected = 0;
    if (btb_model::decide(t)) begin
      r = model.modify(t);
      expected = r.write ? 2 : 1;
    end
    count_start = train_ram_cycles;
    train_q.push_back(t);
    wait_quiet();
    used = train_ram_cycles - count_start;
    $display("  %s: %0d ram cycles", name, used);
    if (used != expected)
      fail($sformatf("%s used %0d ram cycles, model %0d", name, used, expected));
  endtask

  // tests
  task automatic test_sweep();
    int n;
    $display("reset sweep");
    pc_pool.delete();
    for (int i = 0; i < 64; i++) pc_pool.push_back(knp_vaddr_t'({$urandom, $urandom}) & ~48'h1);
    p_lookup = 30;
    n = 0;
    while (!model.ready()) begin
      cycles(1);
      n++;
    end
    $display("  ready after %0d cycles", n);
    p_lookup = 0;
  endtask

  task automatic test_first_lookup();
    lookup_m r;
    knp_vaddr_t pc;
    $display("lookup in the first cycle after the sweep");
    pc = 48'h0000_4000_1236;
    // a reset in the middle of the sweep starts it again
    do_reset(3);
    cycles(300);
    do_reset(2);
    cycles(5);
    // the request is accepted during the sweep, and its read takes the first ready cycle
    r.meta = '0;
    r.pred = '0;
    train_q.push_back(request(pc, r, 1, 3, CFI_JUMP, pc + 48'h200, 3));
    while (!model.ready()) cycles(1);
    l1_next_pc = pc;
    l1_next_valid = 1;
    cycles(1);
    if (!ready || !s0_block || s0_valid) fail("queued read not forced in the first ready cycle");
    wait_quiet();
    look(pc, r);
    if (!r.hit) fail("request taken during the sweep was lost");

    // with nothing queued, the lookup is issued in the first ready cycle
    do_reset(2);
    while (!model.ready()) cycles(1);
    l1_next_pc = pc;
    l1_next_valid = 1;
    cycles(1);
    if (!ready || !s0_valid) fail("first lookup not issued with ready");
    wait_quiet();
  endtask

  task automatic test_l0();
    knp_vaddr_t pcs[$];
    $display("l0 install, hit, replace, invalidate");
    p_l0_lookup = 0;
    for (int i = 0; i < 80; i++) pcs.push_back(48'h0000_0100_0000 + knp_vaddr_t'(i * 6));
    for (int i = 0; i < 80; i++) begin
      l0_next_pc = pcs[i];
      l0_next_keep = 1;
      l0_next_pred = random_pred();
      l0_next_wr = 1;
      l0_next_valid = 1;
      cycles(1);
    end
    if (model.l0_count() != L0_SIZE) fail("l0 not full");
    foreach (pcs[i]) begin
      l0_next_pc = pcs[i];
      l0_next_valid = 1;
      cycles(1);
    end
    // update in place, then invalidate
    for (int i = 70; i < 80; i++) begin
      l0_next_pc = pcs[i];
      l0_next_keep = 1;
      l0_next_pred = random_pred();
      l0_next_wr = 1;
      l0_next_valid = 1;
      cycles(1);
      l0_next_pc = pcs[i];
      l0_next_valid = 1;
      cycles(1);
    end
    for (int i = 60; i < 80; i += 2) begin
      l0_next_pc   = pcs[i];
      l0_next_keep = 0;
      l0_next_wr   = 1;
      cycles(1);
      l0_next_pc = pcs[i];
      l0_next_valid = 1;
      cycles(1);
    end
    // refill the holes, then look everything up with the level disabled and enabled
    for (int i = 0; i < 20; i++) begin
      l0_next_pc   = pcs[i];
      l0_next_keep = 1;
      l0_next_pred = random_pred();
      l0_next_wr   = 1;
      cycles(1);
    end
    l0_en_want = 0;
    foreach (pcs[i]) begin
      l0_next_pc = pcs[i];
      l0_next_valid = 1;
      cycles(1);
    end
    l0_en_want = 1;
    foreach (pcs[i]) begin
      l0_next_pc = pcs[i];
      l0_next_valid = 1;
      cycles(1);
    end
    // random traffic with a write and a lookup of one pc in the same cycle
    pc_pool = pcs;
    p_l0_lookup = 90;
    p_l0_write = 40;
    cycles(3000);
    p_l0_lookup = 0;
    p_l0_write  = 0;
    $display("  l0 hits %0d", l0_hits);
  endtask

  // every write of a new pc into a full l0 replaces the model's victim, so the level stays full
  task automatic test_l0_full_replace();
    knp_vaddr_t pcs[$];
    knp_vaddr_t victim_pc;
    bit full;
    bit exp_hit;
    knp_pred_t exp_pred;
    int live;
    int exp_live;
    int replaced;
    $display("l0 replacement when full");
    p_l0_lookup = 0;
    replaced = 0;

    // empty the level, so that every entry comes from this test once it is full
    foreach (model.l0[k]) begin
      if (model.l0[k].valid) begin
        l0_next_pc   = model.l0[k].pc;
        l0_next_keep = 0;
        l0_next_wr   = 1;
        cycles(1);
      end
    end
    if (model.l0_count() != 0) fail("l0 not empty");
    for (int i = 0; i < L0_SIZE + 40; i++) pcs.push_back(48'h0000_0200_0000 + knp_vaddr_t'(i * 10));
    for (int i = 0; i < pcs.size(); i++) begin
      full = (model.l0_count() == L0_SIZE);
      victim_pc = model.l0[model.l0_pointer].pc;
      l0_next_pc = pcs[i];
      l0_next_keep = 1;
      l0_next_pred = random_pred();
      l0_next_wr = 1;
      cycles(1);

      // the new pc, then the one the model replaced
      l0_next_pc = pcs[i];
      l0_next_valid = 1;
      cycles(1);
      model.l0_lookup(pcs[i], 1'b1, exp_hit, exp_pred);
      if (l0_hit !== exp_hit)
        fail($sformatf("l0 write %0d of a new pc %h: hit %b, model %b", i, pcs[i], l0_hit, exp_hit
             ));
      if (full) begin
        l0_next_pc = victim_pc;
        l0_next_valid = 1;
        cycles(1);
        model.l0_lookup(victim_pc, 1'b1, exp_hit, exp_pred);
        if (l0_hit !== exp_hit)
          fail($sformatf("l0 write %0d: victim %h hit %b, model %b", i, victim_pc, l0_hit, exp_hit
               ));
        if (!exp_hit) replaced++;
      end
      if (i < L0_SIZE - 1) continue;

      // hits over every pc written so far, against the model
      live = 0;
      exp_live = 0;
      for (int j = 0; j <= i; j++) begin
        l0_next_pc = pcs[j];
        l0_next_valid = 1;
        cycles(1);
        model.l0_lookup(pcs[j], 1'b1, exp_hit, exp_pred);
        if (l0_hit === 1'b1) live++;
        exp_live += int'(exp_hit);
      end
      if (live != exp_live)
        fail($sformatf(
             "after write %0d into a full l0, %0d entries hit, model %0d", i, live, exp_live));
    end
    $display("  %0d writes into a full l0 replaced an entry", replaced);
    if (replaced < pcs.size() - L0_SIZE) fail("a write into a full l0 replaced no entry");
  endtask

  task automatic test_counter_walk();
    knp_vaddr_t pc;
    lookup_m r;
    int used;
    bit dirs[] = '{1, 1, 1, 1, 0, 0, 0, 0, 0, 1, 0};
    $display("bimodal counter walk");
    pc = 48'h0000_0020_0040;
    look(pc, r);
    train_alone(request(pc, r, 1, 5, CFI_BRANCH, pc + 48'h80, 5), "install branch", used);
    foreach (dirs[i]) begin
      look(pc, r);
      train_alone(request(pc, r, dirs[i], 5, CFI_BRANCH, pc + 48'h80, dirs[i] ? 5 : 15), $sformatf(
                  "branch %s, counter %0d", dirs[i] ? "taken" : "not taken", r.meta.slot_ctr[0]),
                  used);
    end
    // a strong branch that turns out to be a jump
    for (int i = 0; i < 2; i++) begin
      look(pc, r);
      train_alone(request(pc, r, 1, 5, CFI_BRANCH, pc + 48'h80, 5), "branch taken", used);
    end
    look(pc, r);
    train_alone(request(pc, r, 1, 5, CFI_JUMP, pc + 48'h80, 5), "branch becomes a jump", used);
    look(pc, r);
    if (r.meta.slot_cfi[0] != CFI_JUMP) fail("type not changed");
  endtask

  task automatic test_slots();
    knp_vaddr_t pc;
    lookup_m r;
    int used;
    $display("slot install, order, replacement, target and type change");
    pc = 48'h0000_0030_0106;
    look(pc, r);
    train_alone(request(pc, r, 1, 9, CFI_JUMP, pc + 48'h400, 9), "install at a miss", used);
    look(pc, r);
    train_alone(request(pc, r, 1, 4, CFI_BRANCH, pc - 48'h40, 4), "second slot before the first",
                used);
    look(pc, r);
    if (!(r.meta.slot_valid == 2'b11 && r.meta.slot_ofs[0] == 4 && r.meta.slot_ofs[1] == 9))
      fail("slots not in offset order");
    train_alone(request(pc, r, 1, 2, CFI_CALL, pc + 48'h1000, 2), "third cfi replaces a slot",
                used);
    look(pc, r);
    train_alone(request(pc, r, 1, 2, CFI_CALL, pc + 48'h2000, 2), "target change", used);
    look(pc, r);
    train_alone(request(pc, r, 1, 2, CFI_CALL, pc + 48'h2000, 2), "same target again", used);
    look(pc, r);
    train_alone(request(pc, r, 1, 2, CFI_JUMP, pc + 48'h2000, 2), "type change", used);
    look(pc, r);
    train_alone(request(pc, r, 1, 2, CFI_RET, pc + 48'h3000, 2), "return", used);
    look(pc, r);
    train_alone(request(pc, r, 1, 2, CFI_RET, pc + 48'h5000, 2), "return elsewhere", used);
    look(pc, r);
    if (used != 0) fail("a return target difference trained the entry");
  endtask

  task automatic test_unrepresentable();
    knp_vaddr_t pc;
    lookup_m r;
    knp_btb_train_t t;
    int used;
    $display("unrepresentable targets");
    pc = 48'h0000_0040_0200;
    look(pc, r);
    train_alone(request(pc, r, 1, 6, CFI_JUMP, far_target(pc), 6), "far target at a miss", used);
    look(pc, r);
    if (r.hit) fail("far target installed");
    t = request(pc, r, 1, 6, CFI_JUMP, pc + 48'h10, 6);
    t.target_ok = 0;
    train_alone(t, "target not ok", used);
    train_alone(request(pc, r, 1, 6, CFI_JUMP, pc + 48'h11, 6), "odd target", used);
    train_alone(request(pc, r, 1, 6, CFI_JUMP, pc + 48'h10, 6), "near target", used);
    look(pc, r);
    train_alone(request(pc, r, 1, 6, CFI_JUMP, far_target(pc), 6), "slot target moves far", used);
    look(pc, r);
    if (r.meta.slot_valid != 0) fail("slot with a far target kept");
    // two slots, then the first one's target moves far
    train_alone(request(pc, r, 1, 3, CFI_JUMP_IND, pc + 48'h30, 3), "first slot", used);
    look(pc, r);
    train_alone(request(pc, r, 1, 8, CFI_CALL, pc + 48'h50, 8), "second slot", used);
    look(pc, r);
    train_alone(request(pc, r, 1, 3, CFI_JUMP_IND, far_target(pc), 3),
                "first slot target moves far", used);
    look(pc, r);
    if (used != 2) fail("far indirect target did not rewrite the slot");
    if (r.meta.slot_valid != 2'b11 || r.meta.slot_no_target != 2'b01)
      fail("far indirect slot not kept");
    if (!r.pred.taken || r.pred.end_ofs != 8) fail("far indirect slot predicted from the l1");
    // the first slot becomes a direct jump with a far target and is dropped
    train_alone(request(pc, r, 1, 3, CFI_JUMP, far_target(pc), 3), "far direct jump", used);
    look(pc, r);
    if (r.meta.slot_valid != 2'b01 || r.meta.slot_ofs[0] != 8) fail("remaining slot not moved");

    // returns and indirect calls with far targets
    pc = 48'h0000_0040_0400;
    look(pc, r);
    train_alone(request(pc, r, 1, 5, CFI_RET, far_target(pc), 5), "far return at a miss", used);
    look(pc, r);
    if (!r.hit || r.meta.slot_no_target != 2'b01 || r.meta.slot_cfi[0] != CFI_RET)
      fail("far return not installed");
    if (r.pred.taken) fail("far return predicted taken from the l1");
    train_alone(request(pc, r, 1, 5, CFI_RET, far_target(pc) + 48'h40, 5), "far return again",
                used);
    if (used != 0) fail("a far return with another far target trained the entry");
    train_alone(request(pc, r, 1, 5, CFI_RET, pc + 48'h100, 5), "return comes near", used);
    look(pc, r);
    if (r.meta.slot_no_target != 2'b00 || !r.pred.taken || r.pred.target != pc + 48'h100)
      fail("near return target not stored");
    train_alone(request(pc, r, 1, 9, CFI_CALL_IND, far_target(pc), 9), "far indirect call", used);
    look(pc, r);
    if (r.meta.slot_valid != 2'b11 || r.meta.slot_no_target != 2'b10)
      fail("far indirect call not kept");
    t = request(pc, r, 1, 9, CFI_CALL_IND, far_target(pc), 9);
    t.target_ok = 0;
    train_alone(t, "indirect call target not ok", used);
    look(pc, r);
    if (r.meta.slot_valid != 2'b01) fail("slot of a target that is not ok kept");
  endtask

  task automatic test_neighbour_regions();
    knp_vaddr_t pc;
    knp_vaddr_t target;
    lookup_m r;
    int used;
    $display("targets in the neighbouring 2 MiB regions");

    // jump up and call down across the boundary at 0x40_0000
    pc = 48'h0000_003f_ffe0;
    target = 48'h0000_0040_0104;
    look(pc, r);
    train_alone(request(pc, r, 1, 6, CFI_JUMP, target, 6), "jump to the region above", used);
    look(pc, r);
    if (!r.hit || r.meta.slot_no_target != 2'b00 || !r.pred.taken || r.pred.target != target)
      fail("jump to the region above not predicted");
    pc = 48'h0000_0040_0020;
    target = 48'h0000_003f_f00a;
    look(pc, r);
    train_alone(request(pc, r, 1, 3, CFI_CALL, target, 3), "call to the region below", used);
    look(pc, r);
    if (!r.hit || !r.pred.taken || r.pred.cfi != CFI_CALL || r.pred.target != target)
      fail("call to the region below not predicted");

    // a conditional branch across the boundary, and a return from the region above
    pc = 48'h0000_003f_fff0;
    target = 48'h0000_0040_0400;
    look(pc, r);
    train_alone(request(pc, r, 1, 2, CFI_BRANCH, target, 2), "branch to the region above", used);
    look(pc, r);
    if (!r.pred.taken || r.pred.target != target) fail("branch to the region above not predicted");
    train_alone(request(pc, r, 1, 5, CFI_RET, 48'h0000_0010_0010, 5), "return to the region below",
                used);
    look(pc, r);
    if (r.meta.slot_valid != 2'b11 || r.meta.slot_no_target != 2'b00)
      fail("return to the region below not stored with its target");

    // region numbers wrap at both ends of the address space
    pc = 48'hffff_ffff_ffc0;
    target = 48'h0000_0000_0100;
    look(pc, r);
    train_alone(request(pc, r, 1, 4, CFI_JUMP, target, 4), "jump past the top", used);
    look(pc, r);
    if (!r.pred.taken || r.pred.target != target) fail("jump past the top not predicted");
    pc = 48'h0000_0000_0040;
    target = 48'hffff_fff0_0000;
    look(pc, r);
    train_alone(request(pc, r, 1, 7, CFI_CALL_IND, target, 7), "indirect call below zero", used);
    look(pc, r);
    if (!r.pred.taken || r.pred.target != target) fail("indirect call below zero not predicted");

    // a target that moves between the regions above and below is rewritten
    train_alone(request(pc, r, 1, 7, CFI_CALL_IND, 48'h0000_0020_0200, 7), "indirect call moves up",
                used);
    look(pc, r);
    if (used != 2 || r.pred.target != 48'h0000_0020_0200) fail("moved target not rewritten");

    // two regions away is still out of reach
    pc = 48'h0000_003f_ff80;
    look(pc, r);
    train_alone(request(pc, r, 1, 6, CFI_JUMP, 48'h0000_0060_0000, 6), "jump two regions up", used);
    look(pc, r);
    if (r.hit) fail("jump two regions up installed");
    train_alone(request(pc, r, 1, 6, CFI_RET, 48'hffff_ffe0_0100, 6), "return two regions down",
                used);
    look(pc, r);
    if (!r.hit || r.meta.slot_no_target != 2'b01 || r.pred.taken)
      fail("return two regions down not kept without a target");
  endtask

  task automatic test_straddle();
    knp_vaddr_t pc;
    knp_vaddr_t page;
    lookup_m r;
    knp_btb_train_t t;
    int used;
    $display("straddle learning and page cuts");
    pc = 48'h0000_0050_0320;
    look(pc, r);
    t = request(pc, r, 0, 0, CFI_NONE, '0, 16);
    t.pred.end_ofs = 16;
    train_alone(t, "branch-free straddler at a miss", used);
    look(pc, r);
    if (!r.hit || r.pred.end_ofs != 16) fail("straddler not learned");
    t = request(pc, r, 0, 0, CFI_NONE, '0, 16);
    train_alone(t, "straddler seen again", used);
    t.pred.end_ofs = 15;
    t.last_ofs = 15;
    train_alone(t, "straddler gone", used);
    look(pc, r);
    // page cut: a start 10 bytes before the page end
    page = 48'h0000_0060_0ff6;
    for (int i = 0; i < 6; i++) begin
      pc = page - knp_vaddr_t'(2 * i);
      look(pc, r);
      if (r.pred.end_ofs != knp_ofs_t'(btb_model::fall_end(pc))) fail("page cut end");
      t = request(pc, r, 0, 0, CFI_NONE, '0, btb_model::fall_end(pc) + 1);
      t.pred.end_ofs = knp_ofs_t'(btb_model::fall_end(pc) + 1);
      train_alone(t, $sformatf(
                  "page cut at %0d, straddler into the next page", btb_model::fall_end(pc)), used);
      look(pc, r);
      // a 32-bit jump in the straddling position
      train_alone(
          request(
          pc, r, 1, btb_model::fall_end(pc) + 1, CFI_JUMP, pc + 48'h100, btb_model::fall_end(pc) + 1
          ), "straddling jump", used);
      look(pc, r);
    end
    // a jump in the straddling position of a block without a straddle bit
    pc = 48'h0000_0070_0400;
    look(pc, r);
    train_alone(request(pc, r, 1, 16, CFI_JUMP, pc + 48'h100, 16), "jump at parcel 16", used);
    look(pc, r);
    if (!r.pred.taken || r.pred.end_ofs != 16) fail("jump at parcel 16 not predicted");
  endtask

  task automatic test_conflicts();
    knp_vaddr_t pc;
    lookup_m r;
    int used;
    int base_evictions;
    $display("set conflicts and replacement");
    base_evictions = evictions;
    // same set: bits 14:11 and 4:1 move together
    for (int i = 0; i < 9; i++) begin
      pc = 48'h0000_0080_0000 + knp_vaddr_t'(i) * 48'h0001_0000 + 48'h0000_0000_0242;
      look(pc, r);
      train_alone(request(pc, r, 1, 3, CFI_CALL, pc + 48'h100, 3), $sformatf("block %0d", i), used);
    end
    for (int i = 0; i < 9; i++) begin
      pc = 48'h0000_0080_0000 + knp_vaddr_t'(i) * 48'h0001_0000 + 48'h0000_0000_0242;
      look(pc, r);
    end
    $display("  evictions %0d", evictions - base_evictions);
    if (evictions - base_evictions != 5) fail("replacement count");
  endtask

  task automatic test_forced();
    knp_vaddr_t pc;
    lookup_m r;
    int count_start;
    int restart_start;
    $display("forced cycles with s0 busy");
    count_start = forced;
    max_wait = 0;
    pc_pool.delete();
    for (int i = 0; i < 16; i++) pc_pool.push_back(48'h0000_0090_0000 + knp_vaddr_t'(i * 40));
    s0_busy = 1;
    foreach (pc_pool[i]) begin
      r.meta = '0;
      r.pred = '0;
      train_q.push_back(request(pc_pool[i], r, 1, 4, CFI_JUMP, pc_pool[i] + 48'h80, 4));
    end
    cycles(400);
    s0_busy = 0;
    wait_quiet();
    $display("  forced cycles %0d, longest wait %0d", forced - count_start, max_wait);
    if (forced == count_start) fail("no forced cycle");
    if (max_wait != ROW_CYCLES) fail($sformatf("longest wait %0d without redirects", max_wait));

    // again with back-end redirects, which the forced accesses give way to
    $display("forced cycles with s0 busy and redirects");
    count_start = forced;
    restart_start = restart_waits;
    max_wait = 0;
    p_redirect = 20;
    s0_busy = 1;
    foreach (pc_pool[i]) begin
      r.meta = '0;
      r.pred = '0;
      train_q.push_back(request(pc_pool[i], r, 1, 6, CFI_JUMP, pc_pool[i] + 48'h100, 6));
    end
    cycles(400);
    s0_busy = 0;
    p_redirect = 0;
    wait_quiet();
    $display("  forced cycles %0d, cycles given to restarts %0d, longest wait %0d",
             forced - count_start, restart_waits - restart_start, max_wait);
    if (forced == count_start) fail("no forced cycle");
    if (restart_waits == restart_start) fail("no access waited for a restart");
  endtask

  task automatic test_random(int rounds, bit with_reset);
    lookup_m r;
    string   name;
    name = with_reset ? "random traffic with reset" : "random traffic";
    $display("%s", name);
    blocks.delete();
    pc_pool.delete();
    for (int i = 0; i < 200; i++) begin
      knp_vaddr_t start;
      start = {16'h0000, 12'h0a0, 4'($urandom_range(3)), 16'($urandom)} & ~48'h1;
      // a quarter of the blocks share two sets, so ways get replaced
      if ($urandom_range(3) == 0) begin
        start[10:5]  = 6'($urandom_range(1));
        start[14:11] = start[4:1];
      end
      if ($urandom_range(9) == 0) start = (start | 48'hfe0) - knp_vaddr_t'(2 * $urandom_range(8));
      blocks.push_back(random_block(start));
      pc_pool.push_back(start);
    end
    p_lookup = 20;
    p_redirect = 3;
    p_l0_lookup = 50;
    p_l0_write = 10;
    for (int k = 0; k < rounds; k++) begin
      int i = $urandom_range(blocks.size() - 1);
      look(blocks[i].start, r);
      if (train_q.size() < 8) train_q.push_back(commit_of(blocks[i], r));
      if ($urandom_range(3) == 0) cycles($urandom_range(4));
      if (with_reset && k == rounds / 2) begin
        $display("  reset at cycle %0d", cycle);
        do_reset(2 + $urandom_range(4));
        // an entry trained before the reset must miss after the sweep
        wait_ready();
      end
    end
    p_lookup = 0;
    p_redirect = 0;
    p_l0_lookup = 0;
    p_l0_write = 0;
    wait_quiet();
  endtask

  task automatic test_disabled();
    lookup_m r;
    $display("l1 disabled");
    l1_en_want = 0;
    foreach (blocks[i]) begin
      look(blocks[i].start, r);
      if (r.hit) fail("disabled l1 hit");
    end
    l1_en_want = 1;
    foreach (blocks[i]) look(blocks[i].start, r);
  endtask

  initial begin
    int seed;
    int hits_before;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model = new();
    rst_n = 1'b0;
    s0_valid = 1'b0;
    s0_redirect = 1'b0;
    train_valid = 1'b0;
    pipe[0].valid = 0;
    pipe[1].valid = 0;
    do_reset(4);

    test_sweep();
    test_first_lookup();
    test_l0();
    test_l0_full_replace();
    test_counter_walk();
    test_slots();
    test_unrepresentable();
    test_neighbour_regions();
    test_straddle();
    test_conflicts();
    test_forced();
    test_random(3000, 0);
    hits_before = l1_hits;
    test_random(3000, 1);
    test_disabled();

    $display(
        "lookups %0d, l1 hits %0d, requests %0d, changes %0d, dropped %0d, writes %0d, evictions %0d",
        lookups, l1_hits, requests, changes, drops, writes, evictions);
    if (drops == 0) fail("no change dropped at a full queue");
    $display("training ram cycles %0d, forced cycles %0d, redirects %0d", train_ram_cycles, forced,
             redirects);
    if (changes == 0 || writes == 0 || l1_hits == 0 || l0_hits == 0 || evictions == 0)
      fail("traffic did not reach every case");
    if (requests - changes < 100) fail("too few requests that change nothing");
    if (errors == 0) $display("PASS btb");
    else $fatal(1, "FAIL btb: %0d errors", errors);
    $finish;
  end

  // watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "FAIL watchdog");
  end

endmodule
