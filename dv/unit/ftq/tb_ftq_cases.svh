// coverage of the random run: each listed event must have happened
task automatic require(string what, longint n);
  $display("  %-28s %0d", what, n);
  if (n == 0) fail($sformatf("random run never hit: %s", what));
endtask

task automatic test_random();
  gen_random_program(14);
  exc_pct = 1;
  fence_pct = 1;
  bad_target_pct = 10;
  commit_delay_max = 4;
  do_reset(4);
  for (int phase = 0; phase < 40; phase++) begin
    fetch_ready_pct = (phase % 3 == 0) ? 100 : 60 + (rnd() % 40);
    be_stall_pct = (phase % 4 == 1) ? 70 : 10;
    pd_with_redirect = phase % 2;
    commit_delay_max = (phase % 8 == 6) ? 300 : (phase % 4 == 2) ? 40 : 4;
    perc_hold_pct = (phase % 5 == 3) ? 30 : 0;
    run_cycles(2500);

    // back end stalls until the ftq fills
    be_hold = 1;
    run_cycles(150);
    be_hold = 0;

    // reset in mid-traffic, with the first cycle after it checked
    if (phase % 7 == 5) begin
      fetch_ready_pct = 100;
      do_reset(3);
      run_cycles(2);
    end
  end
  $display("ftq_random: seed %0d, %0d fetches, %0d commits, %0d instructions", seed, n_fetch,
           n_commit, n_insts);
  require("back-end redirects", n_redirect);
  require("exception redirects", n_keep0);
  require("unrepresentable targets", n_bad);
  require("predecode overrides", n_pd);
  require("s2 overrides", n_override);
  require("predecode under a redirect", n_pd_with_redirect);
  require("cycles without ftq room", n_full);
  require("commit backpressure cycles", n_train_stall);
  require("fetch offers of the last entry", n_fetch_last);
endtask

// quiet back end for the measurements
task automatic directed_knobs();
  exc_pct = 0;
  fence_pct = 0;
  bad_target_pct = 0;
  fetch_ready_pct = 100;
  be_stall_pct = 0;
  commit_delay_max = 0;
  be_hold = 0;
  perc_hold_pct = 0;
endtask

// blocks per cycle once warm, with no override or redirect in the window
task automatic measure_chain(string name, longint warm, longint window);
  longint from;
  longint ov;
  longint pdn;
  longint rn;
  real bpc;
  run_cycles(warm);
  from = cycle;
  ov   = n_override;
  pdn  = n_pd;
  rn   = n_redirect;
  run_cycles(window);
  bpc = blocks_per_cycle(from + 2, cycle - 2);
  $display("FIGURE %s_blocks_per_cycle %0.3f 1.0", name, bpc);
  if (bpc < 0.999 || n_override != ov || n_pd != pdn || n_redirect != rn)
    fail($sformatf(
         "%s: %0.3f blocks per cycle, %0d overrides, %0d predecode, %0d redirects",
         name,
         bpc,
         n_override - ov,
         n_pd - pdn,
         n_redirect - rn
         ));
endtask

task automatic case_l0_chain();
  knp_vaddr_t a[8];
  enter_reset();
  clear_program();
  for (int k = 0; k < 8; k++) a[k] = knp_vaddr_t'(BASE + 64'h100 * k + 64'(6 * k));
  for (int k = 0; k < 8; k++) put(a[k], 1, CFI_JUMP, a[(k+1)%8], 0);
  entry_points.push_back(a[0]);
  boot_addr = 64'(a[0]);
  directed_knobs();
  release_reset(3);
  wait_btb_ready();
  measure_chain("l0_chain", 400, 400);
endtask

// call block and return continuation in one window, and a second taken block there
task automatic case_one_window();
  knp_vaddr_t w;
  knp_vaddr_t f;
  enter_reset();
  clear_program();
  w = knp_vaddr_t'(BASE + 64'h400);
  f = knp_vaddr_t'(BASE + 64'h900);
  put(w, 0, CFI_NONE, '0, 0);
  put(w + 2, 1, CFI_CALL, f, 0);
  put(w + 6, 0, CFI_NONE, '0, 0);
  put(w + 8, 1, CFI_JUMP, w, 0);
  put(f, 0, CFI_NONE, '0, 0);
  put(f + 2, 0, CFI_RET, '0, 0);
  entry_points.push_back(w);
  boot_addr = 64'(w);
  directed_knobs();
  release_reset(3);
  wait_btb_ready();
  measure_chain("one_window", 400, 400);
endtask

// straddler at the end of a branch-free block
task automatic case_straddler();
  knp_vaddr_t s;
  int seen;
  int good;
  longint pdn;
  enter_reset();
  clear_program();
  s = knp_vaddr_t'(BASE + 64'h800);
  fill16(s, s + 30);
  put(s + 30, 1, CFI_NONE, '0, 0);
  fill16(s + 34, s + 62);
  put(s + 62, 1, CFI_JUMP, s, 0);
  entry_points.push_back(s);
  boot_addr = 64'(s);
  directed_knobs();
  release_reset(3);
  wait_btb_ready();
  run_cycles(300);
  pdn = n_pd;
  fetch_cycle.delete();
  fetch_start.delete();
  run_cycles(200);
  seen = 0;
  good = 0;
  for (int k = 0; k + 1 < fetch_start.size(); k++) begin
    if (fetch_start[k] == s) begin
      seen++;
      if (fetch_start[k+1] == s + 34) good++;
    end
  end
  $display("FIGURE straddler_fall_through_bytes %0d 34", (seen > 0 && good == seen) ? 34 : 32);
  if (seen == 0 || good != seen || n_pd != pdn)
    fail($sformatf(
         "straddler: %0d of %0d blocks fell through to start+34, %0d predecode fixes",
         good,
         seen,
         n_pd - pdn
         ));
  measure_chain("straddler", 0, 200);
endtask

// block cut at the 4 KiB page end
task automatic case_page_cut();
  knp_vaddr_t s;
  int seen;
  int good;
  enter_reset();
  clear_program();
  s = knp_vaddr_t'(BASE + 64'h1000 - 10);
  fill16(s, s + 40);
  put(s + 40, 1, CFI_JUMP, s, 0);
  entry_points.push_back(s);
  boot_addr = 64'(s);
  directed_knobs();
  release_reset(3);
  run_cycles(100);
  wait_btb_ready();
  fetch_start.delete();
  fetch_cycle.delete();
  run_cycles(200);
  seen = 0;
  good = 0;
  for (int k = 0; k + 1 < fetch_start.size(); k++) begin
    if (fetch_start[k] == s) begin
      seen++;
      if (fetch_start[k+1] == knp_vaddr_t'(BASE + 64'h1000)) good++;
    end
  end
  $display("FIGURE page_cut_block_bytes %0d 10", (seen > 0 && good == seen) ? 10 : -1);
  if (seen == 0 || good != seen)
    fail($sformatf("page cut: %0d of %0d blocks continued at the page start", good, seen));
endtask

// redirect with older entries live: the target's fetch request follows in the next cycle
task automatic case_redirect_latency();
  int worst;
  int most_older;
  int stalled;
  enter_reset();
  clear_program();
  gen_random_program(0);
  directed_knobs();
  fence_pct = 4;
  commit_delay_max = 30;
  boot_addr = 64'(BASE);
  release_reset(3);
  lat_list.delete();
  older_list.delete();
  run_cycles(3000);
  worst = 0;
  most_older = 0;
  stalled = 0;
  foreach (lat_list[k]) begin
    if (lat_list[k] < 0) stalled++;
    else if (lat_list[k] > worst) worst = lat_list[k];
    if (older_list[k] > most_older) most_older = older_list[k];
  end
  $display("FIGURE redirect_to_fetch_cycles %0d 1 (%0d redirects, up to %0d older entries live)",
           worst, lat_list.size(), most_older);
  $display("  %0d redirects met a btb training cycle or a full ftq and waited", stalled);
  if (lat_list.size() == 0 || worst > 1 || most_older == 0)
    fail($sformatf("redirect latency %0d over %0d redirects", worst, lat_list.size()));
endtask

// Commits come up to 400 cycles late, so the ftq fills, and fences redirect at random
// instructions. A redirect that names the youngest fetched block with every other entry live must
// still see its target fetched in the next cycle.
task automatic case_stall_redirect();
  int worst;
  int full_seen;
  int waited;
  int last_seen;
  int last_waited;
  enter_reset();
  clear_program();
  gen_random_program(0);
  directed_knobs();
  fence_pct = 4;
  commit_delay_max = 400;
  boot_addr = 64'(BASE);
  release_reset(3);
  lat_list.delete();
  older_list.delete();
  run_cycles(8000);
  worst = 0;
  full_seen = 0;
  waited = 0;
  last_seen = 0;
  last_waited = 0;
  foreach (lat_list[k]) begin
    // a redirect on the last entry names the target of an earlier one and may wait for a commit
    if (older_list[k] == FTQ_DEPTH - 1) begin
      last_seen++;
      if (lat_list[k] < 0) last_waited++;
    end else if (older_list[k] == FTQ_DEPTH - 2) begin
      full_seen++;
      if (lat_list[k] < 0) waited++;
      else if (lat_list[k] > worst) worst = lat_list[k];
    end
  end
  $display(
      "FIGURE stall_redirect_to_fetch_cycles %0d 1 (%0d redirects with %0d older entries live)",
      worst, full_seen, FTQ_DEPTH - 2);
  $display("  %0d redirects on the last entry, %0d of them waited for a commit", last_seen,
           last_waited);
  if (full_seen == 0 || waited != 0 || worst > 1)
    fail($sformatf(
         "redirects with the ftq full: %0d, %0d waited, worst latency %0d", full_seen, waited, worst
         ));
endtask

// first fetch after reset, with the btb still sweeping
task automatic case_reset_first_fetch();
  longint from;
  enter_reset();
  clear_program();
  gen_random_program(10);
  directed_knobs();
  boot_addr = 64'(entry_points[1]);
  fetch_cycle.delete();
  fetch_start.delete();
  release_reset(3);
  from = cycle;
  run_cycles(10);
  $display("FIGURE reset_to_fetch_cycles %0d 1",
           (fetch_cycle.size() > 0) ? fetch_cycle[0] - from : -1);
  if (fetch_cycle.size() == 0 || fetch_start[0] != entry_points[1] || fetch_cycle[0] - from > 1)
    fail("first fetch after reset");
endtask

// redirect to a block that only the l1 knows: one s2 override, the block is fetched once
task automatic case_l1_override();
  knp_vaddr_t x;
  knp_vaddr_t t;
  knp_vaddr_t u;
  int k;
  int once;
  longint r;
  longint succ;
  knp_vaddr_t succ_start;
  knp_ftq_ptr_t p;
  enter_reset();
  clear_program();
  x = knp_vaddr_t'(BASE + 64'h2f8);
  t = x + 8;
  u = knp_vaddr_t'(BASE + 64'h500);
  fill16(x, x + 4);
  put(x + 4, 1, CFI_NONE, '0, 0);
  fill16(t, t + 12);
  put(t + 12, 1, CFI_BRANCH, u, 100);
  fill16(u, u + 6);
  put(u + 6, 1, CFI_JUMP, x, 0);
  entry_points.push_back(x);
  boot_addr = 64'(x);
  directed_knobs();
  force_pc = x + 4;
  force_target = '0;
  l0_en = 1'b0;
  release_reset(3);
  wait_btb_ready();
  run_cycles(300);
  fetch_cycle.delete();
  fetch_start.delete();
  fetch_ptrs.delete();
  redirect_cycles.delete();
  redirect_ptrs.delete();
  run_cycles(100);
  force_pc = '0;
  l0_en = 1'b1;

  // the second-to-last redirect has a complete window after it
  k = redirect_cycles.size() - 2;
  if (k < 0) begin
    fail("l1 override: too few redirects");
    return;
  end
  r = redirect_cycles[k];
  p = redirect_ptrs[k];
  once = 0;
  succ = -1;
  succ_start = '0;
  foreach (fetch_cycle[j]) begin
    if (fetch_cycle[j] > r && fetch_cycle[j] < redirect_cycles[k+1]) begin
      if (fetch_ptrs[j] == p && fetch_start[j] == t) once++;
      if (fetch_ptrs[j] == p + 1'b1 && succ < 0) begin
        succ = fetch_cycle[j];
        succ_start = fetch_start[j];
      end
    end
  end
  $display(
      "FIGURE l1_override_successor_fetch_cycle %0d 3 (redirect at 0, target fetched %0d times)",
      succ - r, once);
  if (once != 1 || succ - r != 3 || succ_start != u)
    fail($sformatf(
         "l1 override: target fetched %0d times, successor %h at +%0d", once, succ_start, succ - r
         ));
endtask

// unrepresentable redirect targets give a bad block and the upper pc bits
task automatic case_bad_target();
  knp_vaddr_t x;
  enter_reset();
  clear_program();
  x = knp_vaddr_t'(BASE + 64'h600);
  fill16(x, x + 4);
  put(x + 4, 1, CFI_NONE, '0, 0);
  fill16(x + 8, x + 20);
  put(x + 20, 1, CFI_JUMP, x, 0);
  entry_points.push_back(x);
  boot_addr = 64'(x);
  directed_knobs();
  force_pc = x + 4;
  force_target = 64'h1234_0000_0000_1000;
  release_reset(3);
  bad_hi_seen.delete();
  run_cycles(200);
  $display("FIGURE bad_target_pc_hi %h 1234 (%0d bad blocks)",
           (bad_hi_seen.size() > 0) ? bad_hi_seen[0] : 16'h0, bad_hi_seen.size());
  if (bad_hi_seen.size() == 0 || bad_hi_seen[0] != 16'h1234) fail("no bad block for 0x1234");
  force_target = 64'h5678_0000_0000_1000;
  run_cycles(20);
  bad_hi_seen.delete();
  run_cycles(200);
  $display("FIGURE bad_target_pc_hi %h 5678 (%0d bad blocks)",
           (bad_hi_seen.size() > 0) ? bad_hi_seen[0] : 16'h0, bad_hi_seen.size());
  if (bad_hi_seen.size() == 0 || bad_hi_seen[0] != 16'h5678) fail("no bad block for 0x5678");
  force_pc = '0;
  force_target = '0;
endtask

// representability in the paged modes
task automatic case_paged_targets();
  knp_vaddr_t x;
  logic [63:0] targets[4];
  logic [3:0] modes[4];
  bit expect_bad[4];
  targets[0] = 64'h0000_0040_0000_1000;
  modes[0] = SATP_SV39;
  expect_bad[0] = 1;
  targets[1] = 64'hffff_ffc0_0000_1000;
  modes[1] = SATP_SV39;
  expect_bad[1] = 0;
  targets[2] = 64'h0000_8000_0000_1000;
  modes[2] = SATP_SV48;
  expect_bad[2] = 1;
  targets[3] = 64'hffff_8000_0000_1000;
  modes[3] = SATP_SV48;
  expect_bad[3] = 0;
  for (int k = 0; k < 4; k++) begin
    enter_reset();
    clear_program();
    x = knp_vaddr_t'(BASE + 64'h600);
    fill16(x, x + 4);
    put(x + 4, 1, CFI_NONE, '0, 0);
    fill16(x + 8, x + 20);
    put(x + 20, 1, CFI_JUMP, x, 0);
    entry_points.push_back(x);
    boot_addr = 64'(x);
    directed_knobs();
    csr.satp_mode = modes[k];
    csr.priv = PRIV_S;
    force_pc = x + 4;
    force_target = targets[k];
    allow_outside = 1;
    release_reset(3);
    bad_hi_seen.delete();
    n_outside = 0;
    run_cycles(150);
    $display("  mode %0d target %h: %0d bad blocks, pc_hi %h, %0d good blocks there", modes[k],
             targets[k], bad_hi_seen.size(), (bad_hi_seen.size() > 0) ? bad_hi_seen[0] : 16'h0,
             n_outside);
    if ((bad_hi_seen.size() > 0) != expect_bad[k] || (n_outside > 0) == expect_bad[k] ||
          (expect_bad[k] && bad_hi_seen[0] != targets[k][63:48]))
      fail($sformatf("paged target %h in mode %0d", targets[k], modes[k]));
  end
  force_pc = '0;
  force_target = '0;
  allow_outside = 0;
  csr.satp_mode = SATP_BARE;
  csr.priv = PRIV_M;
endtask

// sequential fetch that leaves the representable space
task automatic case_sequential_bad();
  knp_vaddr_t x;
  logic [63:0] targets[3];
  logic [3:0] modes[3];
  bit expect_bad[3];
  targets[0] = 64'h0000_7fff_ffff_ffe0;
  modes[0] = SATP_SV48;
  expect_bad[0] = 1;
  targets[1] = 64'h0000_ffff_ffff_ffe0;
  modes[1] = SATP_BARE;
  expect_bad[1] = 1;
  targets[2] = 64'hffff_ffff_ffff_ffe0;
  modes[2] = SATP_SV48;
  expect_bad[2] = 0;
  for (int k = 0; k < 3; k++) begin
    enter_reset();
    clear_program();
    x = knp_vaddr_t'(BASE + 64'h600);
    fill16(x, x + 4);
    put(x + 4, 1, CFI_NONE, '0, 0);
    fill16(x + 8, x + 20);
    put(x + 20, 1, CFI_JUMP, x, 0);
    entry_points.push_back(x);
    boot_addr = 64'(x);
    directed_knobs();
    csr.satp_mode = modes[k];
    csr.priv = (modes[k] == SATP_BARE) ? PRIV_M : PRIV_S;
    force_pc = x + 4;
    force_target = targets[k];
    allow_outside = 1;
    release_reset(3);
    n_bad_writes = 0;
    n_outside = 0;
    run_cycles(150);
    $display("  mode %0d block at %h: %0d bad successors", modes[k], targets[k], n_bad_writes);
    if ((n_bad_writes > 0) != expect_bad[k] || n_outside == 0)
      fail($sformatf("sequential pc past %h in mode %0d", targets[k], modes[k]));
  end
  force_pc = '0;
  force_target = '0;
  allow_outside = 0;
  csr.satp_mode = SATP_BARE;
  csr.priv = PRIV_M;
endtask

task automatic test_directed();
  case_reset_first_fetch();
  case_l0_chain();
  case_one_window();
  case_straddler();
  case_page_cut();
  case_redirect_latency();
  case_stall_redirect();
  case_l1_override();
  case_bad_target();
  case_paged_targets();
  case_sequential_bad();
endtask
