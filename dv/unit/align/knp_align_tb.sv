module knp_align_tb;

  import knp_pkg::*;
  import knp_uop_pkg::*;
  import knp_align_model_pkg::*;
  import knp_align_stim_pkg::*;

  localparam int MAX_CYCLES = 400000;
  localparam int STALL_LIMIT = 300;
  localparam int RANDOM_BLOCKS = 6000;

  // name, valid and ready percentages, flushes per thousand cycles
  localparam string PHASE_NAME[8] = '{
      "shapes",
      "straddlers",
      "page ends",
      "overrides",
      "fusion",
      "random, full speed",
      "random, backpressure",
      "random, slow decoder"
  };
  localparam int PHASE_VALID[8] = '{100, 80, 80, 90, 100, 100, 60, 95};
  localparam int PHASE_READY[8] = '{100, 70, 70, 80, 100, 100, 50, 20};
  localparam int PHASE_FLUSH[8] = '{0, 0, 0, 0, 0, 10, 25, 15};

  // phases that must deliver a group every cycle, and their fixed overhead in cycles
  localparam logic PHASE_GAPLESS[8] = '{1, 0, 0, 0, 0, 0, 0, 0};
  localparam int GAPLESS_SLACK = 9;

  typedef struct {
    item_t        it;
    knp_ftq_ptr_t ptr;
    logic         accepted;
  } flight_t;

  typedef struct {
    int         due;
    knp_flush_t flush;
  } sched_t;

  typedef struct {
    int               cycle;
    knp_pd_redirect_t pd;
  } expect_pd_t;

  typedef struct {knp_align_grp_t grp;} expect_grp_t;

  logic             clk;
  logic             rst_n;
  logic             blk_valid;
  knp_fetch_blk_t   blk;
  logic             blk_ready;
  knp_ftq_ptr_t     pred_rd_ptr;
  knp_pred_t        pred_rd;
  knp_flush_t       flush;
  logic             pd_valid;
  knp_pd_redirect_t pd;
  logic             grp_valid;
  knp_align_grp_t   grp;
  logic             grp_ready;
  logic             trim_valid;
  knp_trim_t        trim;
  logic             trim_fail;

  // ftq read port: only the presented block reads its own prediction
  knp_ftq_ptr_t     drive_ptr;
  logic             drive_has_pred;
  knp_pred_t        drive_pred;
  knp_pred_t        noise_pred;

  assign pred_rd = (drive_has_pred && pred_rd_ptr == drive_ptr) ? drive_pred : noise_pred;

  knp_align u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_blk_valid        (blk_valid),
      .i_blk              (blk),
      .o_blk_ready        (blk_ready),
      .o_pred_rd_ptr      (pred_rd_ptr),
      .i_pred_rd          (pred_rd),
      .i_flush            (flush),
      .i_squash           (flush),
      .i_trim_valid       (trim_valid),
      .i_trim             (trim),
      .o_trim_fail        (trim_fail),
      .o_pd_redirect_valid(pd_valid),
      .o_pd_redirect      (pd),
      .o_grp_valid        (grp_valid),
      .o_grp              (grp),
      .i_grp_ready        (grp_ready)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // testbench state
  int           cycle;
  int           errors;
  int           last_progress;
  item_t        pending                 [          $];
  flight_t      flight                  [          $];
  int           src_count;
  logic         presented;
  knp_ftq_ptr_t next_ptr;
  sched_t       sched                   [          $];
  expect_grp_t  exp_grp                 [          $];
  expect_pd_t   exp_pd                  [          $];
  logic         model_drop;
  knp_ftq_ptr_t model_fault_ptr;
  logic         fault_seen;
  int           fault_flush_due;

  // knobs of the current phase
  int           valid_pct;
  int           ready_pct;
  int           flush_per_mille;
  int           random_left;
  logic         force_valid;
  int           reset_at                [          $];
  int           reset_len               [          $];
  int           reset_left;

  // coverage, from the model
  int           cov_kind                [ KIND_COUNT];
  int           cov_pair_lane           [ALIGN_LANES];
  int           cov_deferred;
  int           cov_window_refused;
  int           cov_fault_upper;
  int           cov_rejected_then_fault;
  int           cov_dr1;
  int           cov_page_straddle_fault;
  int           cov_groups              [          4];
  int           cov_flush_mid_block;
  int           cov_flush_accept_cycle;
  int           cov_resets;
  int           cov_first_after_reset;
  int           cov_redirects;
  int           cov_drops;
  int           cov_groups_checked;

  // trim in the cycle after a block is taken, as after its s3 override
  logic         trim_due;
  knp_ftq_ptr_t trim_ptr;
  item_t        trim_item;
  logic         trim_fail_due;
  logic         trim_fail_expect;
  int           trim_pct;
  int           cov_trim_kind           [          4];
  int           cov_trim_held;

  function automatic void fail(string msg);
    $display("FAIL cycle %0d: %s", cycle, msg);
    errors++;
    if (errors >= 10) $fatal(1, "FAIL too many errors");
  endfunction

  function automatic knp_align_grp_t masked(knp_align_grp_t g);
    knp_align_grp_t m;
    m = g;
    for (int k = 0; k < ALIGN_LANES; k++) if (!g.lane_valid[k]) m.lane[k] = '0;
    return m;
  endfunction

  function automatic string grp_str(knp_align_grp_t g);
    string s;
    s = $sformatf(
        "ptr %0d start %h bad %0d last %0d target %h valid %b",
        g.ptr,
        g.start,
        g.bad,
        g.last,
        g.pred_target,
        g.lane_valid
    );
    for (int k = 0; k < ALIGN_LANES; k++) begin
      if (g.lane_valid[k]) begin
        s = {
          s,
          $sformatf(
              "\n    lane %0d: raw %h len32 %0d ofs %0d fault %0d upper %0d taken %0d fuse %0d",
              k,
              g.lane[k].raw,
              g.lane[k].len32,
              g.lane[k].first_ofs,
              g.lane[k].fault,
              g.lane[k].fault_upper,
              g.lane[k].pred_taken,
              g.lane[k].fuse_next
          )
        };
      end
    end
    return s;
  endfunction

  // blocks enter the source in ftq order
  function automatic void refill();
    while (src_count < 3) begin
      flight_t f;
      if (pending.size() == 0) begin
        if (random_left == 0) return;
        pending.push_back(align_stim::random_item());
        random_left--;
      end
      f.it = pending.pop_front();
      f.ptr = next_ptr;
      f.it.blk.ptr = next_ptr;
      f.accepted = 1'b0;
      next_ptr = next_ptr + 1'b1;
      flight.push_back(f);
      src_count++;
    end
  endfunction

  function automatic int src_head();
    foreach (flight[i]) if (!flight[i].accepted) return i;
    return -1;
  endfunction

  // model and bookkeeping of one accepted block
  function automatic void accept(knp_flush_t f);
    int h;
    align_result r;
    h = src_head();
    flight[h].accepted = 1'b1;
    src_count--;
    presented = 1'b0;
    if (flush_hits(f, flight[h].ptr)) begin
      cov_flush_accept_cycle++;
      return;
    end
    if (model_drop) begin
      cov_drops++;
      return;
    end
    r = align_model::run(flight[h].it.blk, flight[h].it.pred);
    if (!r.redirect && !r.fault && !flight[h].it.blk.bad && align_stim::rnd(0, 99) < trim_pct) begin
      trim_due  = 1'b1;
      trim_ptr  = flight[h].ptr;
      trim_item = flight[h].it;
    end
    foreach (r.groups[g]) begin
      expect_grp_t e;
      e.grp = r.groups[g];
      exp_grp.push_back(e);
    end
    if (r.redirect) begin
      expect_pd_t e;
      e.cycle   = cycle;
      e.pd.ptr  = flight[h].ptr;
      e.pd.pred = r.redirect_pred;
      exp_pd.push_back(e);
      cov_redirects++;
    end
    cov_kind[r.kind]++;
    foreach (r.pair_lanes[i]) cov_pair_lane[r.pair_lanes[i]]++;
    cov_deferred += r.deferred_pairs;
    cov_window_refused += r.window_refusals;
    if (r.fault_upper) cov_fault_upper++;
    if (r.kind == END_NOT_CFI && r.fault) cov_rejected_then_fault++;
    if (r.nominal_last == 15 && r.fall_end == 16 && r.inst_count > 1 && !r.fault) cov_dr1++;
    if (r.fault_upper && r.nominal_last < 15) cov_page_straddle_fault++;
    cov_groups[(r.groups.size()<4)?r.groups.size() : 0]++;
    if (r.fault) begin
      model_drop = 1'b1;
      model_fault_ptr = flight[h].ptr;
      fault_seen = 1'b0;
    end
  endfunction

  // a conditional branch by its encoding: BEQ to BGEU, C.BEQZ and C.BNEZ
  function automatic logic cond_branch(logic [31:0] raw, int len);
    if (len == 2) return raw[6:0] == 7'b1100011;
    return raw[1:0] == 2'b01 && raw[15:14] == 2'b11;
  endfunction

  // The trim keeps, moves earlier or clears the taken end of the block taken in the previous
  // cycle. An end at a conditional branch gives the groups of the model run with that end, one
  // at another instruction or inside one leaves the groups and is refused a cycle later, and a
  // cleared end only clears the taken flag.
  function automatic logic choose_trim(output knp_flush_t f);
    knp_fetch_blk_t b;
    knp_pred_t s2;
    align_result r;
    int firsts[$];
    int lens[$];
    int nominal;
    int fall_end;
    int cands[$];
    int kind;
    int i;
    int first_exp;
    f  = '0;
    b  = trim_item.blk;
    s2 = trim_item.pred;
    r  = align_model::run(b, s2);
    align_model::boundaries(b, firsts, lens, nominal, fall_end);
    kind = align_stim::rnd(0, 3);
    for (int k = 0; k < r.inst_count; k++) begin
      logic br;
      br = cond_branch(align_model::inst_raw(b, firsts[k], lens[k]), lens[k]);
      if ((kind == 0 && br) || (kind == 1 && !br) || (kind == 2 && lens[k] == 2))
        cands.push_back(k);
    end
    if (kind == 3) begin
      if (r.kind != END_TAKEN || !cond_branch(
              align_model::inst_raw(
                  b, firsts[r.inst_count-1], lens[r.inst_count-1]
              ),
              lens[r.inst_count-1]
          ))
        return 1'b0;
    end else if (cands.size() == 0) begin
      return 1'b0;
    end

    trim = '0;
    trim.ptr = trim_ptr;
    if (kind == 3) begin
      trim.end_ofs = s2.end_ofs;
    end else begin
      i = cands[align_stim::rnd(0, cands.size()-1)];
      trim.end_ofs = knp_ofs_t'(firsts[i] + ((kind == 2) ? 0 : lens[i] - 1));
      trim.taken = 1'b1;
      trim.target = knp_vaddr_t'({$urandom, $urandom}) & ~knp_vaddr_t'(1);
    end

    first_exp = -1;
    foreach (exp_grp[k]) if (exp_grp[k].grp.ptr == trim_ptr && first_exp < 0) first_exp = k;
    if (first_exp < 0) return 1'b0;
    if (kind == 0) begin
      knp_pred_t   fin;
      align_result t;
      fin = s2;
      fin.end_ofs = trim.end_ofs;
      fin.taken = 1'b1;
      fin.cfi = CFI_BRANCH;
      fin.target = trim.target;
      t = align_model::run(b, fin);
      if (t.redirect) return 1'b0;
      for (int k = exp_grp.size() - 1; k >= 0; k--)
      if (exp_grp[k].grp.ptr == trim_ptr) exp_grp.delete(k);
      foreach (t.groups[g]) begin
        expect_grp_t e;
        e.grp = t.groups[g];
        exp_grp.insert(first_exp + g, e);
      end
    end else if (kind == 3) begin
      foreach (exp_grp[k]) begin
        if (exp_grp[k].grp.ptr == trim_ptr) begin
          for (int j = 0; j < ALIGN_LANES; j++) exp_grp[k].grp.lane[j].pred_taken = 1'b0;
        end
      end
    end
    trim_fail_due = (kind == 1 || kind == 2);
    cov_trim_kind[kind]++;
    if (!grp_valid || grp.ptr != trim_ptr) cov_trim_held++;
    f.valid = 1'b1;
    f.ptr   = trim_ptr;
    return 1'b1;
  endfunction

  // squash: source blocks and unfinished blocks go back to be fetched again
  function automatic void apply_flush(knp_flush_t f);
    item_t again[$];
    flight_t keep[$];
    int n;
    knp_ftq_ptr_t first_hit;
    logic any_hit;
    logic mid;
    any_hit = 1'b0;
    foreach (flight[i]) begin
      if (flush_hits(f, flight[i].ptr)) begin
        again.push_back(flight[i].it);
        if (!flight[i].accepted) src_count--;
        if (!any_hit) first_hit = flight[i].ptr;
        any_hit = 1'b1;
      end else begin
        keep.push_back(flight[i]);
      end
    end
    flight = keep;
    for (int i = again.size() - 1; i >= 0; i--) pending.push_front(again[i]);
    if (!presented || flush_hits(f, blk.ptr)) presented = 1'b0;

    // expected groups of squashed blocks
    n   = exp_grp.size();
    mid = 1'b0;
    for (int i = n - 1; i >= 0; i--) begin
      if (flush_hits(f, exp_grp[i].grp.ptr)) begin
        if (i == 0 && exp_grp[i].grp.lane[0].first_ofs != 0) mid = 1'b1;
        exp_grp.delete(i);
      end
    end
    if (mid) cov_flush_mid_block++;

    if (model_drop && flush_hits(f, model_fault_ptr)) model_drop = 1'b0;

    // the ftq continues after the named block
    if (f.all || any_hit) next_ptr = f.inclusive && !f.all ? f.ptr : f.ptr + 1'b1;

    for (int i = sched.size() - 1; i >= 0; i--) begin
      if (f.all || (!sched[i].flush.all && flush_hits(f, sched[i].flush.ptr))) sched.delete(i);
    end
  endfunction

  function automatic void schedule(int delay, knp_flush_t f);
    sched_t s;
    s.due   = cycle + delay;
    s.flush = f;
    sched.push_back(s);
  endfunction

  function automatic knp_flush_t random_flush();
    knp_flush_t f;
    f = '0;
    f.valid = 1'b1;
    f.all = (align_stim::rnd(0, 2) == 0);
    f.inclusive = !f.all && (align_stim::rnd(0, 2) == 0);
    if (flight.size() > 0 && align_stim::rnd(0, 3) != 0)
      f.ptr = flight[align_stim::rnd(0, flight.size()-1)].ptr;
    else f.ptr = next_ptr - knp_ftq_ptr_t'(align_stim::rnd(1, 6));
    return f;
  endfunction

  function automatic void clear_model();
    foreach (flight[i]) pending.push_back(flight[i].it);
    flight = {};
    src_count = 0;
    presented = 1'b0;
    next_ptr = '0;
    sched = {};
    exp_grp = {};
    exp_pd = {};
    model_drop = 1'b0;
    fault_flush_due = -1;
    trim_due = 1'b0;
  endfunction

  // one clock: drive at the falling edge, sample before the rising edge
  task automatic step();
    knp_flush_t f;
    int h;
    logic take;
    logic in_reset;

    @(negedge clk);
    cycle++;
    foreach (reset_at[i]) begin
      if (reset_at[i] == cycle) begin
        reset_left = reset_len[i];
        cov_resets++;
      end
    end
    in_reset = (reset_left > 0);
    if (in_reset) begin
      reset_left--;
      clear_model();
      force_valid = 1'b1;
    end
    if (cycle > MAX_CYCLES) $fatal(1, "FAIL watchdog: %0d cycles", cycle);
    if (exp_grp.size() > 0 && cycle - last_progress > STALL_LIMIT) begin
      $fatal(1, "FAIL watchdog: no group for %0d cycles, %0d expected", STALL_LIMIT,
             exp_grp.size());
    end

    rst_n = !in_reset;
    noise_pred = knp_pred_t'({$urandom, $urandom, $urandom});
    f = '0;
    if (!in_reset) begin
      // flush: a scheduled one first, else a random one
      foreach (sched[i]) begin
        if (sched[i].due <= cycle) begin
          f = sched[i].flush;
          sched.delete(i);
          break;
        end
      end
      if (!f.valid && align_stim::rnd(0, 999) < flush_per_mille) f = random_flush();
      refill();
    end

    // a trim comes with the squash of the blocks after the trimmed one
    trim_valid = 1'b0;
    trim = knp_trim_t'({$urandom, $urandom, $urandom});
    if (!in_reset && trim_due && !f.valid) begin
      knp_flush_t tf;
      if (choose_trim(tf)) begin
        trim_valid = 1'b1;
        f = tf;
      end
    end
    trim_due = 1'b0;
    flush = f;

    // source: a block not taken stays on the port
    h = src_head();
    if (!in_reset && h >= 0 && (presented || force_valid || align_stim::rnd(
            0, 99
        ) < valid_pct)) begin
      blk_valid = 1'b1;
      blk = flight[h].it.blk;
      drive_ptr = flight[h].ptr;
      drive_pred = flight[h].it.pred;
      drive_has_pred = 1'b1;
      presented = 1'b1;
    end else begin
      blk_valid = 1'b0;
      blk = knp_fetch_blk_t'({$urandom, $urandom, $urandom});
      drive_has_pred = 1'b0;
    end
    grp_ready = (align_stim::rnd(0, 99) < ready_pct);

    #1;
    if (in_reset) begin
      if (blk_ready || grp_valid || pd_valid) fail("handshake output active in reset");
      trim_fail_expect = 1'b0;
      trim_fail_due = 1'b0;
      return;
    end
    if (trim_fail !== trim_fail_expect) begin
      fail($sformatf("trim refusal %0b, expected %0b", trim_fail, trim_fail_expect));
    end
    trim_fail_expect = trim_fail_due;
    trim_fail_due = 1'b0;
    if (force_valid && blk_valid) begin
      if (!blk_ready) fail("block refused in the first cycle after reset");
      else cov_first_after_reset++;
    end
    force_valid = 1'b0;

    // groups
    if (grp_valid && grp_ready) begin
      last_progress = cycle;
      if (exp_grp.size() == 0) begin
        fail($sformatf("unexpected group\n  seen %s", grp_str(grp)));
      end else begin
        expect_grp_t e;
        e = exp_grp.pop_front();
        cov_groups_checked++;
        if (masked(grp) !== masked(e.grp)) begin
          fail($sformatf(
               "group mismatch\n  expected %s\n  seen     %s", grp_str(e.grp), grp_str(grp)));
        end
        if (grp.last) begin
          foreach (flight[i]) begin
            if (flight[i].accepted && flight[i].ptr == grp.ptr) begin
              flight.delete(i);
              break;
            end
          end
          if (model_drop && grp.ptr == model_fault_ptr) begin
            fault_seen = 1'b1;
            fault_flush_due = cycle + align_stim::rnd(2, 8);
          end
        end
      end
    end
    if (exp_grp.size() == 0) last_progress = cycle;

    // predecode overrides come one cycle after the block is taken
    if (pd_valid) begin
      if (exp_pd.size() == 0 || exp_pd[0].cycle != cycle - 1) begin
        fail($sformatf("unexpected pd redirect ptr %0d pred %p", pd.ptr, pd.pred));
      end else begin
        expect_pd_t e;
        e = exp_pd.pop_front();
        if (pd !== e.pd) begin
          fail($sformatf(
               "pd redirect mismatch\n  expected ptr %0d %p\n  seen     ptr %0d %p",
               e.pd.ptr,
               e.pd.pred,
               pd.ptr,
               pd.pred
               ));
        end
        if (align_stim::rnd(0, 9) != 0) begin
          knp_flush_t o;
          o = '0;
          o.valid = 1'b1;
          o.ptr = pd.ptr;
          schedule(align_stim::rnd(1, 3), o);
        end
      end
    end
    if (exp_pd.size() > 0 && exp_pd[0].cycle < cycle - 1) begin
      fail($sformatf("missing pd redirect for ptr %0d", exp_pd[0].pd.ptr));
      void'(exp_pd.pop_front());
    end

    // blocks
    take = blk_valid && blk_ready;
    if (take) accept(f);
    if (f.valid) apply_flush(f);

    // back end answers the fault micro-op with a redirect
    if (model_drop && fault_seen && cycle >= fault_flush_due) begin
      knp_flush_t o;
      o = '0;
      o.valid = 1'b1;
      o.all = 1'b1;
      o.ptr = model_fault_ptr;
      schedule(0, o);
      fault_seen = 1'b0;
    end
  endtask

  task automatic run_phase(string name, int vpct, int rpct, int fpm, logic gapless);
    int start;
    int tail;
    int groups_before;
    valid_pct = vpct;
    ready_pct = rpct;
    flush_per_mille = fpm;
    start = cycle;
    groups_before = cov_groups_checked;
    tail = 0;
    while (tail < 4) begin
      step();
      if (pending.size() > 0 || random_left > 0 || flight.size() > 0 || exp_grp.size() > 0 ||
          exp_pd.size() > 0 || sched.size() > 0) begin
        tail = 0;
      end else begin
        tail++;
      end
    end
    $display("phase %s: %0d cycles, %0d groups checked so far", name, cycle - start,
             cov_groups_checked);

    // at full speed a group leaves every cycle, after reset, the first block and the idle tail
    if (gapless && (cycle - start > cov_groups_checked - groups_before + GAPLESS_SLACK)) begin
      fail($sformatf(
           "phase %s: %0d cycles for %0d groups",
           name,
           cycle - start,
           cov_groups_checked - groups_before
           ));
    end
  endtask

  task automatic require(string what, int count);
    if (count == 0) fail($sformatf("stimulus never reached: %s", what));
  endtask

  initial begin
    int seed;
    item_t q[$];
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("seed %0d", seed);
    errors = 0;
    cycle = 0;
    last_progress = 0;
    random_left = 0;
    force_valid = 1'b0;
    reset_left = 0;
    fault_seen = 1'b0;
    fault_flush_due = -1;
    blk_valid = 1'b0;
    blk = '0;
    flush = '0;
    grp_ready = 1'b0;
    drive_has_pred = 1'b0;
    drive_ptr = '0;
    drive_pred = '0;
    noise_pred = '0;
    rst_n = 1'b0;
    trim_valid = 1'b0;
    trim = '0;
    trim_fail_due = 1'b0;
    trim_fail_expect = 1'b0;
    trim_pct = 0;
    cov_trim_held = 0;
    foreach (cov_trim_kind[k]) cov_trim_kind[k] = 0;
    clear_model();
    pending   = {};

    // directed phases, then random traffic with backpressure, flushes and resets
    reset_at  = {1};
    reset_len = {4};
    for (int phase = 0; phase < 8; phase++) begin
      q = {};
      case (phase)
        0: align_stim::shape_items(q);
        1: align_stim::straddle_items(q);
        2: align_stim::page_items(q);
        3: align_stim::override_items(q);
        4: align_stim::fuse_items(q);
        default: random_left = RANDOM_BLOCKS / 3;
      endcase
      if (phase == 6) begin
        reset_at  = {cycle + 2000, cycle + 3500, cycle + 3700};
        reset_len = {3, 1, 2};
      end
      pending  = q;
      trim_pct = (phase >= 5) ? 15 : 0;
      run_phase(PHASE_NAME[phase], PHASE_VALID[phase], PHASE_READY[phase], PHASE_FLUSH[phase],
                PHASE_GAPLESS[phase]);
    end

    for (int k = 0; k < KIND_COUNT; k++) begin
      $display("coverage: %0d blocks end as %s", cov_kind[k], end_kind_e'(k));
    end
    for (int k = 0; k < ALIGN_LANES; k++) begin
      $display("coverage: %0d pairs start in lane %0d", cov_pair_lane[k], k);
    end
    $display("coverage: %0d pairs deferred from lane 5, %0d refused at a window edge",
             cov_deferred, cov_window_refused);
    $display("coverage: %0d faults after a rejected predicted end", cov_rejected_then_fault);
    $display("coverage: fault_upper %0d (page %0d), dr1 %0d, blocks of 1/2/3 groups %0d/%0d/%0d",
             cov_fault_upper, cov_page_straddle_fault, cov_dr1, cov_groups[1], cov_groups[2],
             cov_groups[3]);
    if (cov_groups[0] != 0) fail("model gave a block of more than three groups");
    $display(
        "coverage: flush mid block %0d, flush at accept %0d, drops %0d, resets %0d, redirects %0d",
        cov_flush_mid_block, cov_flush_accept_cycle, cov_drops, cov_resets, cov_redirects);
    $display(
        "coverage: trims at a branch %0d, refused at another instruction %0d, inside one %0d, taken flag cleared %0d, of a held block %0d",
        cov_trim_kind[0], cov_trim_kind[1], cov_trim_kind[2], cov_trim_kind[3], cov_trim_held);

    for (int k = 0; k < KIND_COUNT; k++)
    require($sformatf("end kind %s", end_kind_e'(k)), cov_kind[k]);
    for (int k = 0; k < ALIGN_LANES - 1; k++)
    require($sformatf("pair at lane %0d", k), cov_pair_lane[k]);
    require("pair deferred from lane 5", cov_deferred);
    require("pair refused at a window edge", cov_window_refused);
    require("straddler with faulting upper parcel", cov_fault_upper);
    require("fault after a rejected predicted end", cov_rejected_then_fault);
    require("straddler into a faulting page", cov_page_straddle_fault);
    require("full block ending in a straddler", cov_dr1);
    require("block of three groups", cov_groups[3]);
    require("flush in the middle of a block", cov_flush_mid_block);
    require("flush of a block being taken", cov_flush_accept_cycle);
    require("blocks dropped after a fault", cov_drops);
    require("reset in traffic", cov_resets);
    require("block in the first cycle after reset", cov_first_after_reset);
    require("trim at a conditional branch", cov_trim_kind[0]);
    require("trim refused at another instruction", cov_trim_kind[1]);
    require("trim refused inside an instruction", cov_trim_kind[2]);
    require("trim of the taken flag", cov_trim_kind[3]);
    require("trim of a held block", cov_trim_held);

    if (errors == 0) begin
      $display("PASS align: %0d groups checked in %0d cycles", cov_groups_checked, cycle);
      $finish;
    end else begin
      $fatal(1, "FAIL align: %0d errors", errors);
    end
  end

endmodule
