module tb_ftq_uq;
  import knp_pkg::*;

  localparam int unsigned CYCLES = 200000;
  localparam int unsigned PHASE = 2000;
  localparam int unsigned FTQ_ENTRIES = 4;
  localparam int unsigned OUT_LANES = 2;
  localparam int unsigned READY_WAIT = 3;
  localparam int unsigned OFFER_WAIT = 3;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  // free inputs of the harness
  logic       wr;
  logic       s2_update;
  logic       s2_override;
  logic       s3;
  logic       s3_override;
  logic       s3_taken;
  logic       fetch;
  logic       fetch_uc;
  logic [2:0] fetch_length;
  logic       dec_valid;
  logic [2:0] dec_size;
  logic       uc_valid;
  logic [2:0] uc_size;
  logic       pd;
  logic       pd_uc;
  logic [2:0] pd_length;
  logic       ready;
  logic       redirect;
  logic [1:0] redirect_distance;
  logic       redirect_keep;
  logic [2:0] redirect_cfi;
  logic       commit;
  logic       commit_empty;
  logic       commit_taken;
  logic [2:0] commit_cfi;
  logic [2:0] train_ready;
  logic       watch;

  knp_ftq_uq_fv #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .OUT_LANES  (OUT_LANES),
      .READY_WAIT (READY_WAIT),
      .OFFER_WAIT (OFFER_WAIT)
  ) u_fv (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_wr               (wr),
      .i_s2_update        (s2_update),
      .i_s2_override      (s2_override),
      .i_s3               (s3),
      .i_s3_override      (s3_override),
      .i_s3_taken         (s3_taken),
      .i_fetch            (fetch),
      .i_fetch_uc         (fetch_uc),
      .i_fetch_length     (fetch_length),
      .i_dec_valid        (dec_valid),
      .i_dec_size         (dec_size),
      .i_uc_valid         (uc_valid),
      .i_uc_size          (uc_size),
      .i_pd               (pd),
      .i_pd_uc            (pd_uc),
      .i_pd_length        (pd_length),
      .i_ready            (ready),
      .i_redirect         (redirect),
      .i_redirect_distance(redirect_distance),
      .i_redirect_keep    (redirect_keep),
      .i_redirect_cfi     (redirect_cfi),
      .i_commit           (commit),
      .i_commit_empty     (commit_empty),
      .i_commit_taken     (commit_taken),
      .i_commit_cfi       (commit_cfi),
      .i_train_ready      (train_ready),
      .i_watch            (watch)
  );

  // rates in percent, drawn again every phase
  int     p_wr;
  int     p_s3;
  int     p_override;
  int     p_fetch;
  int     p_stream;
  int     p_pd;
  int     p_ready;
  int     p_redirect;
  int     p_commit;
  int     p_train;
  bit     fair;

  // events seen
  longint cycle;
  longint cnt_uops;
  longint cnt_blocks;
  longint cnt_switch;
  longint cnt_redirect;
  longint cnt_pd;
  longint cnt_pd_stale;
  longint cnt_s3_cut;
  longint cnt_s3_trim;
  longint cnt_refused;
  longint cnt_s2_override;
  longint cnt_commit;
  longint cnt_full;
  longint cnt_reset;
  longint cnt_watched;
  longint cnt_watch_dropped;
  int     watch_age_peak;
  int     watch_idle_peak;
  int     last_src;
  bit     ok;

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  task automatic draw_rates();
    p_wr = 20 + int'($urandom % 80);
    p_s3 = 20 + int'($urandom % 80);
    p_override = int'($urandom % 30);
    p_fetch = 20 + int'($urandom % 80);
    p_stream = 30 + int'($urandom % 70);
    p_pd = int'($urandom % 8);
    p_ready = 20 + int'($urandom % 80);
    p_redirect = int'($urandom % 6);
    p_commit = 10 + int'($urandom % 90);
    p_train = 50 + int'($urandom % 51);
    fair = chance(50);
  endtask

  task automatic drive();
    wr = chance(p_wr);
    s2_update = chance(80);
    s2_override = chance(p_override);
    s3 = chance(p_s3);
    s3_override = chance(p_override);
    s3_taken = chance(50);
    fetch = chance(p_fetch);
    fetch_uc = chance(50);
    fetch_length = 3'($urandom);
    dec_valid = chance(p_stream);
    dec_size = 3'($urandom);
    uc_valid = chance(p_stream);
    uc_size = 3'($urandom);
    pd = chance(p_pd);
    pd_uc = chance(50);
    pd_length = 3'($urandom);
    ready = chance(p_ready);
    redirect = chance(p_redirect);
    redirect_distance = 2'($urandom);
    redirect_keep = chance(50);
    redirect_cfi = 3'($urandom % 7);
    commit = chance(p_commit);
    commit_empty = chance(10);
    commit_taken = chance(50);
    commit_cfi = 3'($urandom % 7);
    train_ready = {chance(p_train), chance(p_train), chance(p_train)};
    watch = chance(30);
  endtask

  // in a fair phase every stall ends one cycle before its bound
  task automatic keep_fair();
    if (!fair || !rst_n) return;
    if (32'(u_fv.ready_wait_r) + 1 >= READY_WAIT) ready = 1'b1;
    if (32'(u_fv.stream_wait_r[0]) + 1 >= OFFER_WAIT) dec_valid = 1'b1;
    if (32'(u_fv.stream_wait_r[1]) + 1 >= OFFER_WAIT) uc_valid = 1'b1;
    if (32'(u_fv.fetch_wait_r) + 1 >= OFFER_WAIT && u_fv.busy != '1) begin
      fetch = 1'b1;
      fetch_uc = u_fv.busy[0];
    end
  endtask

  // event counts
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_fv.out_valid && ready) begin
        for (int j = 0; j < OUT_LANES; j++) begin
          if (u_fv.out_lane_valid[j]) begin
            cnt_uops++;
            if (u_fv.out_uop[j].op.word) cnt_blocks++;
            if (last_src >= 0 && int'(u_fv.out_uop[j].src_uc) != last_src) cnt_switch++;
            last_src = int'(u_fv.out_uop[j].src_uc);
          end
        end
      end
      if (u_fv.redirect_valid) cnt_redirect++;
      if (u_fv.pd_taken) cnt_pd++;
      if (u_fv.pd_valid && !u_fv.redirect_valid && !u_fv.pd_taken) cnt_pd_stale++;
      if (u_fv.s3_override && !u_fv.s3_trim) cnt_s3_cut++;
      if (u_fv.s3_trim) cnt_s3_trim++;
      if (u_fv.refuse) cnt_refused++;
      if (u_fv.s2_override) cnt_s2_override++;
      if (u_fv.commit_valid && u_fv.commit_ready) cnt_commit++;
      if (32'(u_fv.wr_ptr - u_fv.commit_ptr) == FTQ_ENTRIES) cnt_full++;
      if (u_fv.watch_r && u_fv.watch_delivered) begin
        cnt_watched++;
        if (int'(u_fv.watch_age_r) > watch_age_peak) watch_age_peak = int'(u_fv.watch_age_r);
      end
      if (u_fv.watch_r && !u_fv.watch_done && u_fv.unfair) cnt_watch_dropped++;
      if (u_fv.watch_r && !u_fv.watch_done && int'(u_fv.watch_idle_r) > watch_idle_peak) begin
        watch_idle_peak = int'(u_fv.watch_idle_r);
      end
    end
  end

  // a cover point, also printed for the coverage report
  function automatic bit enough(string name, string knob, longint value, longint least);
    $display("COVER %s %0d %0d", knob, value, least);
    if (value < least) begin
      $display("FAIL %s: %0d, expected at least %0d", name, value, least);
      return 1'b0;
    end
    $display("%-24s %0d", name, value);
    return 1'b1;
  endfunction

  initial begin
    cycle = 0;
    cnt_uops = 0;
    cnt_blocks = 0;
    cnt_switch = 0;
    cnt_redirect = 0;
    cnt_pd = 0;
    cnt_pd_stale = 0;
    cnt_s3_cut = 0;
    cnt_s3_trim = 0;
    cnt_refused = 0;
    cnt_s2_override = 0;
    cnt_commit = 0;
    cnt_full = 0;
    cnt_reset = 0;
    cnt_watched = 0;
    cnt_watch_dropped = 0;
    watch_age_peak = 0;
    watch_idle_peak = 0;
    last_src = -1;
    rst_n = 1'b0;
    draw_rates();
    drive();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    while (cycle < CYCLES) begin
      @(negedge clk);
      cycle++;
      if (cycle % PHASE == 0) draw_rates();

      // reset in mid-traffic now and then
      if (cycle % PHASE == PHASE / 2 && chance(30)) begin
        rst_n = 1'b0;
        cnt_reset++;
      end else begin
        rst_n = 1'b1;
      end
      drive();
      keep_fair();
    end

    ok = 1'b1;
    ok &= enough("micro-ops delivered", "ftq_uq_uops", cnt_uops, 10000);
    ok &= enough("blocks delivered", "ftq_uq_blocks", cnt_blocks, 2000);
    ok &= enough("stream switches", "ftq_uq_switches", cnt_switch, 500);
    ok &= enough("back-end redirects", "ftq_uq_redirects", cnt_redirect, 100);
    ok &= enough("predecode overrides", "ftq_uq_pd_overrides", cnt_pd, 100);
    ok &= enough("stale pd overrides", "ftq_uq_pd_stale", cnt_pd_stale, 10);
    ok &= enough("s3 cuts", "ftq_uq_s3_cuts", cnt_s3_cut, 100);
    ok &= enough("s3 trims of started blocks", "ftq_uq_s3_trims", cnt_s3_trim, 100);
    ok &= enough("trims refused by the queue", "ftq_uq_trims_refused", cnt_refused, 20);
    ok &= enough("s2 overrides", "ftq_uq_s2_overrides", cnt_s2_override, 100);
    ok &= enough("commits", "ftq_uq_commits", cnt_commit, 2000);
    ok &= enough("cycles with ftq full", "ftq_uq_ftq_full", cnt_full, 100);
    ok &= enough("resets", "ftq_uq_resets", cnt_reset, 5);
    ok &= enough("watched blocks delivered", "ftq_uq_watched", cnt_watched, 2000);
    ok &= enough("watches dropped unfair", "ftq_uq_watch_dropped", cnt_watch_dropped, 100);
    $display("watched block age at delivery: peak %0d, bound %0d", watch_age_peak,
             u_fv.DELIVERY_BOUND);
    $display("cycles without a step: peak %0d, bound %0d", watch_idle_peak, u_fv.STEP_BOUND);
    if (ok) $display("PASS ftq_uq");
    $finish;
  end

endmodule
