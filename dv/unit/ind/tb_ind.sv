module tb_ind;

  import knp_pkg::*;
  import knp_ind_pkg::*;
  import ind_model_pkg::*;

  localparam int WATCHDOG = 2000000;
  localparam int CKPT_KEEP = 48;
  localparam int LOOKUP_KEEP = 64;

  logic           clk;
  logic           rst_n;
  logic           clear;
  logic           en;
  logic           ready;
  logic           s0_valid;
  knp_vaddr_t     s0_pc;
  knp_phist_t     s0_phist;
  logic           s0_block;
  logic           s2_valid;
  logic           s2_hit;
  knp_vaddr_t     s2_target;
  knp_ind_meta_t  s2_meta;
  logic           train_valid;
  logic           train_ready;
  knp_ind_train_t train;
  logic           ras_push;
  logic           ras_pop;
  knp_vaddr_t     ras_push_addr;
  knp_ras_ckpt_t  ras_ckpt;
  logic           ras_restore;
  knp_ras_ckpt_t  ras_restore_ckpt;
  logic           ras_restore_push;
  logic           ras_restore_pop;
  knp_vaddr_t     ras_restore_addr;

  knp_ind dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_clear           (clear),
      .i_en              (en),
      .o_ready           (ready),
      .i_s0_redirect     (1'b0),
      .i_s0_valid        (s0_valid),
      .i_s0_pc           (s0_pc),
      .i_s0_phist        (s0_phist),
      .o_s0_block        (s0_block),
      .o_s2_valid        (s2_valid),
      .o_s2_hit          (s2_hit),
      .o_s2_target       (s2_target),
      .o_s2_meta         (s2_meta),
      .i_train_valid     (train_valid),
      .o_train_ready     (train_ready),
      .i_train           (train),
      .i_ras_push        (ras_push),
      .i_ras_pop         (ras_pop),
      .i_ras_push_addr   (ras_push_addr),
      .o_ras_ckpt        (ras_ckpt),
      .i_ras_restore     (ras_restore),
      .i_ras_restore_ckpt(ras_restore_ckpt),
      .i_ras_restore_push(ras_restore_push),
      .i_ras_restore_pop (ras_restore_pop),
      .i_ras_restore_addr(ras_restore_addr),
      .i_ras_restore_undo(1'b0)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  typedef struct {
    bit         valid;
    knp_vaddr_t pc;
    knp_phist_t phist;
    bit         hit;
    knp_vaddr_t target;
    bit         ambiguous;
    bit         alt_hit;
    knp_vaddr_t alt_target;
  } lookup_t;

  // a checkpoint with the model stack as it stood when it was taken
  typedef struct {
    knp_ras_ckpt_t ckpt;
    longint        cycle;
    slot_m         stack[RAS_ENTRIES];
  } ckpt_t;

  typedef struct {
    knp_vaddr_t    pc;
    knp_phist_t    phist;
    knp_ind_meta_t meta;
    knp_vaddr_t    target;
  } result_t;

  ind_model   model;
  lookup_t    pipe                     [2];
  ckpt_t      ckpts                    [$];
  result_t    results                  [$];
  knp_vaddr_t pc_pool                  [$];
  knp_phist_t phist_pool               [$];
  knp_vaddr_t truth                    [string];

  longint     cycle = 0;
  int         errors = 0;
  bit         started = 0;
  bit         prev_rst_n = 0;
  int         reset_left = 0;

  // stimulus knobs
  int         p_lookup = 60;
  int         p_train = 30;
  int         p_push = 30;
  int         p_pop = 25;
  int         p_restore = 5;
  int         p_disable = 0;
  bit         allow_reset = 0;
  bit         allow_clear = 0;
  bit         ras_random = 1;
  bit         ind_random = 1;

  // what the checks saw
  int         n_lookups = 0;
  int         n_hits = 0;
  int         n_tag_miss = 0;
  int         n_ambiguous = 0;
  int         n_writes = 0;
  int         n_dropped = 0;
  int         n_unrepresentable = 0;
  int         n_blocked = 0;
  int         n_restores = 0;
  int         n_restore_pop_kept = 0;
  int         n_restore_pop_lost = 0;
  int         n_restore_after_wrap = 0;
  int         n_resets = 0;
  int         n_clears = 0;
  int         n_first_cycle = 0;
  bit         deep_phase = 0;
  bit         train_hold = 0;
  ckpt_t      restore_from;

  // repair expectation for the concurrent check
  bit         rep_check;
  int         rep_tos;
  bit         rep_top_known;
  bit         rep_valid;
  knp_vaddr_t rep_top;

  task automatic fail(string msg);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "FAIL too many errors");
  endtask

  function automatic knp_vaddr_t random_addr();
    return knp_vaddr_t'({$urandom, $urandom}) & ~48'h1;
  endfunction

  function automatic string key(knp_vaddr_t pc, knp_phist_t h);
    return $sformatf("%h_%h", pc, h);
  endfunction

  // the executed target of an indirect jump; changes now and then
  function automatic knp_vaddr_t true_target(knp_vaddr_t pc, knp_phist_t h);
    string k;
    k = key(pc, h);
    if (!truth.exists(k) || $urandom_range(99) < 3) truth[k] = random_addr();
    return truth[k];
  endfunction

  task automatic new_pools();
    knp_vaddr_t base;
    pc_pool.delete();
    phist_pool.delete();
    for (int i = 0; i < 10; i++) begin
      base = random_addr();
      pc_pool.push_back(base);
      // same index, other tag
      pc_pool.push_back(base ^ (48'h1 << (21 + $urandom_range(8))));
    end
    for (int i = 0; i < 6; i++) phist_pool.push_back(knp_phist_t'($urandom));
  endtask

  // checks of the outputs of this cycle, before any input changes
  task automatic check_outputs();
    lookup_t e;
    bit      ok;

    if (ready !== model.ready())
      fail($sformatf(
           "ready %0d expected %0d left %0d rst %0d clear %0d",
           ready,
           model.ready(),
           model.sweep_left,
           rst_n,
           clear
           ));

    e = pipe[1];
    if (s2_valid !== e.valid) begin
      fail($sformatf("s2 valid %0d expected %0d", s2_valid, e.valid));
    end else if (e.valid) begin
      // an answer that reaches s2 during a sweep misses
      if (!model.ready()) begin
        e.hit = 0;
        e.ambiguous = 0;
      end
      ok = (s2_hit === e.hit) && (!e.hit || s2_target === e.target);
      if (!ok && e.ambiguous) begin
        ok = (s2_hit === e.alt_hit) && (!e.alt_hit || s2_target === e.alt_target);
      end
      if (!ok) begin
        fail($sformatf(
             "lookup pc %h phist %h: hit %0d target %h, expected hit %0d target %h%s",
             e.pc,
             e.phist,
             s2_hit,
             s2_target,
             e.hit,
             e.target,
             e.ambiguous ? $sformatf(
                 " or hit %0d target %h", e.alt_hit, e.alt_target
             ) : ""
             ));
      end
      if (s2_meta.idx !== index_of(
              e.pc, e.phist
          ) || s2_meta.tag !== tag_of(
              e.pc, e.phist
          ) || s2_meta.hit !== s2_hit) begin
        fail($sformatf("meta %h for pc %h phist %h", s2_meta, e.pc, e.phist));
      end
      n_lookups++;
      if (s2_hit) n_hits++;
      if (e.ambiguous) n_ambiguous++;
      if (!s2_hit && model.table_m[s2_meta.idx].valid) n_tag_miss++;
      results.push_back('{pc: e.pc, phist: e.phist, meta: s2_meta, target: s2_target});
      if (results.size() > LOOKUP_KEEP) void'(results.pop_front());
    end
    pipe[1] = pipe[0];
    pipe[0].valid = 0;

    if (ras_ckpt.tos !== 5'(model.tos) || ras_ckpt.valid !== model.stack[model.tos].valid ||
        (ras_ckpt.valid && ras_ckpt.top !== model.stack[model.tos].addr)) begin
      fail($sformatf(
           "ras top %0d %0d %h, expected %0d %0d %h",
           ras_ckpt.tos,
           ras_ckpt.valid,
           ras_ckpt.top,
           model.tos,
           model.stack[model.tos].valid,
           model.stack[model.tos].addr
           ));
    end

    if (s0_block) n_blocked++;
  endtask

  // inputs of this cycle
  task automatic drive_inputs();
    rst_n = (reset_left == 0);
    if (reset_left > 0) reset_left--;
    if (allow_reset && rst_n && $urandom_range(19999) == 0) begin
      rst_n = 0;
      reset_left = $urandom_range(2);
      n_resets++;
    end
    clear = rst_n && allow_clear && ($urandom_range(4999) == 0);
    if (clear) n_clears++;
    en = ($urandom_range(99) >= p_disable);

    s0_valid = 0;
    s0_pc = random_addr();
    s0_phist = knp_phist_t'($urandom);
    if (rst_n && !s0_block && ind_random && $urandom_range(99) < p_lookup) begin
      s0_valid = 1;
      s0_pc = pc_pool[$urandom_range(pc_pool.size()-1)];
      s0_phist = phist_pool[$urandom_range(phist_pool.size()-1)];
    end

    // a refused request stays on the port unchanged
    if (!train_hold) begin
      train_valid = 0;
      train = '0;
      if (rst_n && !prev_rst_n) begin
        // an access in the first cycle after reset
        s0_valid = 1;
        s0_pc = pc_pool[0];
        s0_phist = phist_pool[0];
        train_valid = 1;
        train.meta.idx = knp_ind_idx_t'($urandom);
        train.target_ok = 1;
        train.target = random_addr();
      end else if (ind_random && results.size() > 0 && $urandom_range(99) < p_train) begin
        result_t r;
        knp_vaddr_t t;
        r = results[$urandom_range(results.size()-1)];
        t = true_target(r.pc, r.phist);
        train_valid = 1;
        train.meta = r.meta;
        train.mispredict = !(r.meta.hit && r.target == t);
        train.target_ok = ($urandom_range(19) != 0);
        train.target = train.target_ok ? t : random_addr();
      end
    end
    if (!rst_n) train_valid = 0;

    ras_push = 0;
    ras_pop = 0;
    ras_push_addr = random_addr();
    ras_restore = 0;
    ras_restore_ckpt = '0;
    ras_restore_push = 0;
    ras_restore_pop = 0;
    ras_restore_addr = random_addr();
    if (rst_n && ras_random) begin
      int r;
      r = $urandom_range(99);
      if (r < p_push) ras_push = 1;
      else if (r < p_push + p_pop) ras_pop = 1;
      if (ckpts.size() > 0 && $urandom_range(99) < p_restore) begin
        ras_restore = 1;
        restore_from = ckpts[$urandom_range(ckpts.size()-1)];
        ras_restore_ckpt = restore_from.ckpt;
        r = $urandom_range(2);
        ras_restore_push = (r == 1);
        ras_restore_pop = (r == 2);
      end
    end
  endtask

  // restore from a recorded checkpoint: expected top for the concurrent check
  task automatic restore_expect(ckpt_t c);
    int b;
    rep_check = 1;
    rep_top_known = 1;
    if (ras_restore_push) begin
      rep_tos   = (int'(c.ckpt.tos) + 1) % RAS_ENTRIES;
      rep_valid = 1;
      rep_top   = ras_restore_addr;
    end else if (ras_restore_pop) begin
      b = model.below(int'(c.ckpt.tos));
      rep_tos = b;
      rep_top_known = (model.written_at[b] < c.cycle);
      rep_valid = c.stack[b].valid;
      rep_top = c.stack[b].addr;
      if (rep_top_known) n_restore_pop_kept++;
      else n_restore_pop_lost++;
    end else begin
      rep_tos   = int'(c.ckpt.tos);
      rep_valid = c.ckpt.valid;
      rep_top   = c.ckpt.top;
    end
  endtask

  // model update for what the coming edge does
  task automatic update_model();
    lookup_t l;
    bit      accept;

    if (!rst_n) begin
      model.reset();
      pipe[0].valid = 0;
      pipe[1].valid = 0;
      ckpts.delete();
      results.delete();
      train_hold = 0;
      if (train_ready !== 1'b0) fail("train ready in reset");
      return;
    end

    if (!prev_rst_n) begin
      n_first_cycle++;
      if (train_ready !== 1'b0) fail("train ready in the first cycle after reset");
    end

    // a request in work has finished once ready is back
    if (model.pending && train_ready) model.train_done();
    if (model.pending && model.pending_age > TRAIN_BOUND) begin
      fail($sformatf("training not done %0d cycles after acceptance", model.pending_age));
      model.train_done();
    end
    if (model.ready() && !model.pending && train_ready !== 1'b1) fail("train ready low while idle");

    l.valid = s0_valid;
    l.pc = s0_pc;
    l.phist = s0_phist;
    model.lookup(s0_pc, s0_phist, en, l.hit, l.target, l.ambiguous, l.alt_hit, l.alt_target);
    pipe[0] = l;

    accept = train_valid && train_ready;
    train_hold = train_valid && !accept;
    if (accept) begin
      if (model.train(
              train.meta.hit,
              train.meta.idx,
              train.meta.tag,
              train.mispredict,
              train.target_ok,
              train.target
          )) begin
        n_writes++;
        if (!train.target_ok) n_unrepresentable++;
      end else begin
        n_dropped++;
      end
    end

    // checkpoint of this cycle, then this cycle's stack operation
    rep_check = 0;
    if (ras_restore) begin
      if (restore_from.ckpt != ras_restore_ckpt) fail("restore from an unrecorded checkpoint");
      restore_expect(restore_from);
      n_restores++;
      if (deep_phase) n_restore_after_wrap++;
      model.ras_restore(int'(ras_restore_ckpt.tos), ras_restore_ckpt.valid, ras_restore_ckpt.top,
                        ras_restore_push, ras_restore_pop, ras_restore_addr, cycle);
    end else begin
      ckpt_t c;
      c.ckpt  = ras_ckpt;
      c.cycle = cycle;
      c.stack = model.stack;
      ckpts.push_back(c);
      if (ckpts.size() > CKPT_KEEP) void'(ckpts.pop_front());
      model.ras_op(ras_push, ras_pop, ras_push_addr, cycle);
    end

    if (clear) model.clear();
    else model.step();
  endtask

  task automatic run_cycles(int n);
    repeat (n) begin
      @(negedge clk);
      cycle++;
      if (started) check_outputs();
      drive_inputs();
      #1;
      update_model();
      prev_rst_n = rst_n;
      started = 1;
    end
  endtask

  task automatic reset_now(int n);
    reset_left = n;
    run_cycles(n);
  endtask

  // deep recursion past the stack size: the newest 32 returns are right, and
  // each deeper one mispredicts and is repaired from its own checkpoint
  task automatic overflow_then_returns(int depth);
    knp_vaddr_t calls [$];
    int         right;
    int         wrong;
    ras_random = 0;
    for (int i = 0; i < depth; i++) begin
      knp_vaddr_t a;
      a = random_addr();
      calls.push_back(a);
      @(negedge clk);
      cycle++;
      check_outputs();
      drive_inputs();
      ras_push = 1;
      ras_push_addr = a;
      #1;
      update_model();
      prev_rst_n = rst_n;
    end
    right = 0;
    wrong = 0;
    for (int i = depth - 1; i >= 0; i--) begin
      knp_ras_ckpt_t c;
      @(negedge clk);
      cycle++;
      check_outputs();
      drive_inputs();
      c = ras_ckpt;
      if (c.valid && c.top == calls[i]) begin
        right++;
        ras_pop = 1;
        #1;
        update_model();
        prev_rst_n = rst_n;
      end else begin
        // wrong path after the mispredicted return, then the redirect repairs and pops
        wrong++;
        deep_phase = (depth > RAS_ENTRIES);
        ras_pop = 1;
        #1;
        update_model();
        prev_rst_n   = rst_n;
        restore_from = ckpts[$];
        repeat ($urandom_range(
            1, 4
        )) begin
          @(negedge clk);
          cycle++;
          check_outputs();
          drive_inputs();
          ras_push = ($urandom_range(1) == 0);
          ras_pop  = !ras_push;
          #1;
          update_model();
          prev_rst_n = rst_n;
        end
        @(negedge clk);
        cycle++;
        check_outputs();
        drive_inputs();
        ras_restore = 1;
        ras_restore_ckpt = c;
        ras_restore_push = 0;
        ras_restore_pop = 1;
        #1;
        update_model();
        prev_rst_n = rst_n;
        deep_phase = 0;
      end
    end
    if (right != ((depth < RAS_ENTRIES) ? depth : RAS_ENTRIES))
      fail($sformatf(
           "%0d calls deep: %0d returns right, expected %0d",
           depth,
           right,
           (depth < RAS_ENTRIES) ? depth : RAS_ENTRIES
           ));
    $display("overflow: %0d calls deep, %0d returns right, %0d repaired", depth, right, wrong);
    ras_random = 1;
  endtask

  // the repair property on the ports, as concurrent assertions
  a_repair_tos :
  assert property (@(posedge clk) disable iff (!rst_n) rep_check |=> (int'(ras_ckpt.tos) == $past(
      rep_tos
  )));

  a_repair_top :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rep_check && rep_top_known) |=> (ras_ckpt.valid == $past(
      rep_valid
  ) && (!ras_ckpt.valid || ras_ckpt.top == $past(
      rep_top
  ))));

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model = new();
    pipe[0].valid = 0;
    pipe[1].valid = 0;
    rep_check = 0;
    train_valid = 0;
    train = '0;
    new_pools();

    // reset, then traffic during the sweep
    reset_now(3);
    run_cycles(400);

    // mixed traffic
    run_cycles(20000);

    // back-to-back lookups, so training must block s0
    p_lookup = 100;
    run_cycles(6000);
    p_lookup  = 60;

    // lookups disabled now and then
    p_disable = 30;
    run_cycles(4000);
    p_disable = 0;

    // stack overflow and repair
    overflow_then_returns(20);
    overflow_then_returns(40);
    overflow_then_returns(70);

    // push-heavy and pop-heavy phases with restores
    p_push = 60;
    p_pop  = 15;
    run_cycles(5000);
    p_push = 15;
    p_pop  = 60;
    run_cycles(5000);
    p_push = 30;
    p_pop = 25;

    // resets and clears in mid-traffic
    allow_reset = 1;
    allow_clear = 1;
    for (int i = 0; i < 4; i++) begin
      run_cycles(3000 + $urandom_range(500));
      reset_now(1 + $urandom_range(2));
      n_resets++;
      run_cycles(1500 + $urandom_range(500));
      n_clears++;
      @(negedge clk);
      cycle++;
      check_outputs();
      drive_inputs();
      clear = 1;
      #1;
      update_model();
      prev_rst_n = rst_n;
      new_pools();
    end
    run_cycles(60000);

    $display("lookups %0d hits %0d tag misses %0d ambiguous %0d", n_lookups, n_hits, n_tag_miss,
             n_ambiguous);
    $display("training writes %0d dropped %0d unrepresentable %0d, s0 blocked %0d cycles",
             n_writes, n_dropped, n_unrepresentable, n_blocked);
    $display("restores %0d, pop with entry kept %0d lost %0d, after a wrap %0d", n_restores,
             n_restore_pop_kept, n_restore_pop_lost, n_restore_after_wrap);
    $display("resets %0d clears %0d first cycles %0d", n_resets, n_clears, n_first_cycle);

    if (n_hits == 0 || n_tag_miss == 0 || n_ambiguous == 0 || n_writes == 0 || n_dropped == 0 ||
        n_unrepresentable == 0 || n_blocked == 0 || n_restore_pop_kept == 0 ||
        n_restore_pop_lost == 0 || n_restore_after_wrap == 0 || n_resets < 4 || n_clears < 4)
      fail("a required case did not occur");

    if (errors == 0) $display("PASS ind");
    else $fatal(1, "FAIL ind: %0d errors", errors);
    $finish;
  end

  initial begin
    #(WATCHDOG * 10);
    $fatal(1, "FAIL watchdog");
  end

endmodule
