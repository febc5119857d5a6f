module knp_tb_s3
  import knp_pkg::*;
  import knp_uop_pkg::*;
  import knp_tb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // restarts
    input logic          i_redirect_valid,
    input knp_redirect_t i_redirect,
    input logic          i_pd_valid,
    input knp_ftq_ptr_t  i_pd_ptr,

    // block written in s1, checked in s2, final in s3
    input logic         i_wr_valid,
    input knp_ftq_ptr_t i_wr_ptr,
    input knp_vaddr_t   i_wr_start,
    input logic         i_s2_valid,
    input knp_ftq_ptr_t i_s2_ptr,
    input knp_pred_t    i_s2_pred,
    input logic         i_s3_valid,
    input knp_ftq_ptr_t i_s3_ptr,
    input knp_pred_t    i_s3_pred,
    input logic         i_s3_override,

    // trims of started blocks, and trims refused at a taken end
    input logic      i_trim_valid,
    input knp_trim_t i_trim,
    input logic      i_trim_fail,

    // fetch and prefetch takes at the ftq
    input logic         i_fetch_fire,
    input knp_ftq_ptr_t i_fetch_ptr,
    input logic         i_pf_fire,
    input knp_ftq_ptr_t i_pf_ptr,

    // axi read address channel
    input logic                  i_arvalid,
    input logic                  i_arready,
    input logic [AXI_ADDR_W-1:0] i_araddr,

    // micro-op output
    input logic                         i_uop_valid,
    input logic         [OUT_WIDTH-1:0] i_uop_lane_valid,
    input knp_uop_out_t [OUT_WIDTH-1:0] i_uop,
    input logic                         i_uop_ready
);

  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;
  localparam int unsigned LIVE_BLOCKS = 40;
  localparam int unsigned MAX_SHOWN = 10;
  localparam longint unsigned UC_LATENCY_LIMIT = 4;
  localparam longint unsigned IC_LATENCY_LIMIT = 8;
  localparam longint unsigned SWEEP_CYCLES = 1100;
  localparam int unsigned CLASSES = 4;
  localparam int unsigned CLASS_NONE = 0;
  localparam int unsigned CLASS_EARLIER = 1;
  localparam int unsigned CLASS_LATER = 2;
  localparam int unsigned CLASS_SAME_END = 3;
  localparam string CLASS_NAME[CLASSES] = '{"none", "earlier", "later", "same_end"};
  localparam string STREAM_NAME[2] = '{"icache", "uc"};

  typedef logic [VA_W-7:0] line_t;

  // a line that only squashed blocks asked for
  typedef struct {
    longint unsigned override_at;
    longint unsigned taken_at;
    bit              drain;
  } dead_t;

  // one ftq entry as the monitor saw it
  typedef struct {
    knp_ftq_ptr_t    ptr;
    knp_vaddr_t      start;
    longint unsigned taken_at;
    bit              s2_seen;
    knp_pred_t       s2_pred;
  } block_t;

  bit                     enabled;
  knp_ftq_ptr_t           live            [        $];
  block_t                 blocks          [FTQ_DEPTH];
  bit                     squashed        [FTQ_DEPTH];
  dead_t                  dead            [   line_t];
  int unsigned            errors;
  int unsigned            shown;

  // fetch takes of the last cycle, and the read address channel
  bit                     fetch_fire_r;
  knp_ftq_ptr_t           fetch_ptr_r;
  bit                     ar_waiting;
  int unsigned            ar_idle;

  // what happened
  longint unsigned        overrides;
  longint unsigned        overrides_c1;
  longint unsigned        overrides_c2;
  longint unsigned        overrides_dead;
  longint unsigned        dead_lines;
  longint unsigned        drained_bursts;
  longint unsigned        late_bursts;
  longint unsigned        squashed_blocks;
  longint unsigned        trims;
  longint unsigned        trims_taken;
  longint unsigned        trims_refused;

  // first block after a redirect
  logic            [63:0] lat_lo;
  logic            [63:0] lat_hi;
  int unsigned            warm_redirects;
  int unsigned            redirects_seen;
  longint unsigned        measure_from;
  bit                     open;
  bit                     open_final;
  int unsigned            open_class;
  longint unsigned        open_at;
  logic            [63:0] open_target;
  knp_ftq_idx_t           open_idx;
  longint unsigned        count           [        2] [CLASSES];
  longint unsigned        worst           [        2] [CLASSES];
  longint unsigned        total           [        2] [CLASSES];
  longint unsigned        unmeasured;

  function automatic line_t line_of(knp_vaddr_t a);
    return a[VA_W-1:6];
  endfunction

  // a block reads 17 parcels from its start, so it may touch the next line
  function automatic void lines_of(knp_vaddr_t start, output line_t lines[2]);
    lines[0] = line_of(start);
    lines[1] = line_of(start + knp_vaddr_t'(2 * FETCH_PARCELS - 1));
  endfunction

  function automatic knp_vaddr_t next_of(knp_vaddr_t start, knp_pred_t p);
    return p.taken ? p.target : start + knp_vaddr_t'(2 * (int'(p.end_ofs) + 1));
  endfunction

  // the override rule of the s2 and s3 checks
  function automatic bit differs(knp_vaddr_t start, knp_pred_t a, knp_pred_t b);
    knp_vaddr_t end_a;
    knp_vaddr_t end_b;
    if (next_of(start, a) != next_of(start, b)) return 1;
    if (a.br_valid != b.br_valid) return 1;
    for (int i = 0; i < 2; i++) if (a.br_valid[i] && a.br_taken[i] != b.br_taken[i]) return 1;
    if (a.taken != b.taken) return 1;
    end_a = start + knp_vaddr_t'(2 * int'(a.end_ofs));
    end_b = start + knp_vaddr_t'(2 * int'(b.end_ofs));
    return a.taken && end_a[2:1] != end_b[2:1];
  endfunction

  function automatic void fail(string message);
    errors++;
    if (shown < MAX_SHOWN) begin
      shown++;
      $display("FAIL cycle %0d: s3 monitor: %s", cycle, message);
    end
  endfunction

  // entries younger than a pointer leave the live list
  function automatic void cut_younger(knp_ftq_ptr_t p, bit mark);
    while (live.size() != 0) begin
      knp_ftq_ptr_t q;
      q = live[$];
      if (!ptr_younger(q, p)) break;
      void'(live.pop_back());
      if (mark) squashed[q[FTQ_IDX_W-1:0]] = 1;
    end
  endfunction

  function automatic void cut_redirect(knp_ftq_idx_t idx);
    while (live.size() != 0 && live[$][FTQ_IDX_W-1:0] != idx) void'(live.pop_back());
  endfunction

  // An override squashes the entries younger than B. Their lines that no live entry needs must
  // not be requested later, except by an MSHR that a block fetched before the override
  // allocated, whose burst leaves while the address channel drains.
  task automatic squash(knp_ftq_ptr_t b);
    bit              need  [line_t];
    longint unsigned taken [line_t];
    line_t           lines [     2];
    int              found;
    found = 0;
    foreach (live[k]) begin
      if (!ptr_younger(live[k], b)) continue;
      found++;
      lines_of(blocks[live[k][FTQ_IDX_W-1:0]].start, lines);
      foreach (lines[j]) begin
        if (!taken.exists(lines[j]) || blocks[live[k][FTQ_IDX_W-1:0]].taken_at < taken[lines[j]])
          taken[lines[j]] = blocks[live[k][FTQ_IDX_W-1:0]].taken_at;
      end
    end
    squashed_blocks += found;
    cut_younger(b, 1);
    foreach (live[k]) begin
      lines_of(blocks[live[k][FTQ_IDX_W-1:0]].start, lines);
      foreach (lines[j]) need[lines[j]] = 1;
    end
    found = 0;
    foreach (taken[l]) begin
      dead_t d;
      if (need.exists(l)) continue;
      d.override_at = cycle;
      d.taken_at = taken[l];
      d.drain = taken[l] < cycle;
      dead[l] = d;
      dead_lines++;
      found++;
    end
    if (found != 0) overrides_dead++;
  endtask

  // a block written after an override may need a dead line again
  function automatic void revive(knp_vaddr_t start);
    line_t lines[2];
    lines_of(start, lines);
    foreach (lines[j]) if (dead.exists(lines[j])) dead.delete(lines[j]);
  endfunction

  task automatic burst(logic [AXI_ADDR_W-1:0] addr);
    line_t l;
    longint unsigned first;
    l = addr[VA_W-1:6];
    if (!dead.exists(l)) return;
    if (dead[l].drain) begin
      drained_bursts++;
      dead[l].drain = 0;
      return;
    end
    late_bursts++;
    first = dead[l].taken_at;
    fail($sformatf(
         "burst for the line at %h, which only blocks squashed in cycle %0d needed (%s)",
         addr & ~AXI_ADDR_W'(LINE_BYTES - 1),
         dead[l].override_at,
         first == NEVER ? "none taken by fetch" : $sformatf(
             "first taken in cycle %0d", first
         )
         ));
    dead.delete(l);
  endtask

  // bursts of MSHRs allocated up to the override cycle leave while the channel stays busy
  function automatic void close_drains();
    foreach (dead[l])
    if (dead[l].drain && ar_idle >= 2 && cycle >= dead[l].override_at + 2) dead[l].drain = 0;
  endfunction

  // An override that makes the block end taken moves its end earlier, and one that makes it fall
  // through moves it later, even where the end stays at the last parcel that the block can hold.
  function automatic int unsigned class_of(knp_pred_t s2, knp_pred_t s3);
    if (s3.taken && !s2.taken) return CLASS_EARLIER;
    if (!s3.taken && s2.taken) return CLASS_LATER;
    if (s3.end_ofs < s2.end_ofs) return CLASS_EARLIER;
    if (s3.end_ofs > s2.end_ofs) return CLASS_LATER;
    return CLASS_SAME_END;
  endfunction

  task automatic redirect_taken();
    if (open) unmeasured++;
    open = 0;
    if (i_redirect.cause != CAUSE_MISPREDICT || lat_hi == 0) return;
    if (i_redirect.target < lat_lo || i_redirect.target >= lat_hi) return;
    redirects_seen++;
    if (redirects_seen <= warm_redirects || cycle < measure_from) return;
    open = 1;
    open_final = 0;
    open_class = CLASS_NONE;
    open_at = cycle;
    open_target = i_redirect.target;
    open_idx = knp_ftq_idx_t'(i_redirect.ftq_idx + 1);
  endtask

  // cycles from the edge that takes the redirect to the first edge offering the target
  task automatic watch_first();
    longint unsigned latency;
    int source;
    if (!open || !i_uop_valid || cycle <= open_at) return;
    for (int lane = 0; lane < OUT_WIDTH; lane++) begin
      if (!i_uop_lane_valid[lane] || i_uop[lane].pc != open_target) continue;
      if (i_uop[lane].ftq_idx != open_idx) continue;
      if (!open_final)
        fail($sformatf("first micro-op at %h before its block left s3", open_target));
      source = int'(i_uop[lane].src_uc);
      latency = cycle - open_at;
      open = 0;
      count[source][open_class]++;
      total[source][open_class] += latency;
      if (latency > worst[source][open_class]) worst[source][open_class] = latency;
      if (latency > (source == 1 ? UC_LATENCY_LIMIT : IC_LATENCY_LIMIT) && shown < MAX_SHOWN) begin
        shown++;
        $display(
            "redirect in cycle %0d to %h: first micro-op from the %s after %0d cycles, s3 override %s",
            open_at, open_target, STREAM_NAME[source], latency, CLASS_NAME[open_class]);
      end
      return;
    end
  endtask

  task automatic step();
    int idx;
    bit restart;

    watch_first();

    // read address channel
    if (i_arvalid && !ar_waiting) burst(i_araddr);
    ar_waiting = i_arvalid && !i_arready;
    ar_idle = i_arvalid ? 0 : ar_idle + 1;
    close_drains();

    // micro-ops of squashed entries
    if (i_uop_valid && i_uop_ready)
      for (int lane = 0; lane < OUT_WIDTH; lane++)
        if (i_uop_lane_valid[lane] && squashed[i_uop[lane].ftq_idx])
          fail($sformatf(
               "micro-op at %h of entry %0d, which an s3 override squashed",
               i_uop[lane].pc,
               i_uop[lane].ftq_idx
               ));

    // writes, s2 and fetch takes
    if (i_wr_valid) begin
      idx = int'(i_wr_ptr[FTQ_IDX_W-1:0]);
      blocks[idx].ptr = i_wr_ptr;
      blocks[idx].start = i_wr_start;
      blocks[idx].taken_at = NEVER;
      blocks[idx].s2_seen = 0;
      squashed[idx] = 0;
      revive(i_wr_start);
      live.push_back(i_wr_ptr);
      if (live.size() > LIVE_BLOCKS) void'(live.pop_front());
    end
    if (i_s2_valid) begin
      idx = int'(i_s2_ptr[FTQ_IDX_W-1:0]);
      if (blocks[idx].ptr == i_s2_ptr) begin
        blocks[idx].s2_seen = 1;
        blocks[idx].s2_pred = i_s2_pred;
      end
    end
    if (i_fetch_fire) begin
      idx = int'(i_fetch_ptr[FTQ_IDX_W-1:0]);
      if (blocks[idx].ptr == i_fetch_ptr && blocks[idx].taken_at == NEVER)
        blocks[idx].taken_at = cycle;
    end
    if (i_pf_fire) begin
      idx = int'(i_pf_ptr[FTQ_IDX_W-1:0]);
      if (blocks[idx].ptr == i_pf_ptr && blocks[idx].taken_at == NEVER)
        blocks[idx].taken_at = cycle;
    end

    // restarts win over an s3 override in the same cycle
    restart = i_redirect_valid || i_pd_valid;
    if (i_redirect_valid) begin
      cut_redirect(i_redirect.ftq_idx);
      redirect_taken();
    end else if (i_pd_valid) begin
      cut_younger(i_pd_ptr, 0);
    end

    if (i_s3_valid && !restart) begin
      block_t b;
      bit over;
      idx = int'(i_s3_ptr[FTQ_IDX_W-1:0]);
      b = blocks[idx];
      over = b.ptr == i_s3_ptr && b.s2_seen && differs(b.start, b.s2_pred, i_s3_pred);
      if (over != i_s3_override)
        fail($sformatf(
             "entry %0d at %h: s3 override %0d, expected %0d from its s2 and final predictions",
             idx,
             b.start,
             i_s3_override,
             over
             ));
      if (over) begin
        overrides++;
        if (i_fetch_fire && ptr_younger(i_fetch_ptr, i_s3_ptr)) overrides_c1++;
        if (fetch_fire_r && ptr_younger(fetch_ptr_r, i_s3_ptr)) overrides_c2++;
        squash(i_s3_ptr);
      end
      if (open && !open_final && knp_ftq_idx_t'(idx) == open_idx) begin
        open_final = 1;
        if (over) open_class = class_of(b.s2_pred, i_s3_pred);
      end
    end

    if (i_trim_valid) begin
      trims++;
      if (i_trim.taken) trims_taken++;
    end
    if (i_trim_fail) trims_refused++;

    fetch_fire_r = i_fetch_fire;
    fetch_ptr_r  = i_fetch_ptr;
  endtask

  initial begin
    enabled = $test$plusargs("s3_monitor");
    lat_lo  = plusarg_hex("s3_lo", '0);
    lat_hi  = plusarg_hex("s3_hi", '0);
    if (!$test$plusargs("s3_latency")) lat_hi = '0;
    warm_redirects = int'(plusarg_num("warm_redirects", 20));
    redirects_seen = 0;
    unmeasured = 0;
    errors = 0;
    shown = 0;
    overrides = 0;
    overrides_c1 = 0;
    overrides_c2 = 0;
    overrides_dead = 0;
    dead_lines = 0;
    drained_bursts = 0;
    late_bursts = 0;
    squashed_blocks = 0;
    trims = 0;
    trims_taken = 0;
    trims_refused = 0;
    open = 0;
    measure_from = SWEEP_CYCLES;
    foreach (count[s, c]) begin
      count[s][c] = 0;
      worst[s][c] = 0;
      total[s][c] = 0;
    end
    foreach (squashed[k]) squashed[k] = 0;
  end

  always @(posedge i_clk) begin
    if (enabled && !i_rst_n) begin
      live.delete();
      dead.delete();
      foreach (squashed[k]) squashed[k] = 0;
      foreach (blocks[k]) blocks[k].ptr = '1;
      fetch_fire_r = 0;
      ar_waiting = 0;
      ar_idle = 0;
      open = 0;
      measure_from = cycle + SWEEP_CYCLES;
    end else if (enabled) begin
      step();
    end
  end

  function automatic logic report();
    logic pass;
    pass = 1'b1;

    // cover points of this monitor count nothing while it is off
    if (!enabled) begin
      string knobs[$] = '{
          "min_s3_overrides",
          "min_s3_squash_c1",
          "min_s3_squash_c2",
          "min_s3_dead",
          "min_s3_trims_taken",
          "min_s3_trims_refused"
      };
      foreach (knobs[k]) begin
        if (plusarg_num(knobs[k], 0) != 0) begin
          $display("FAIL cover point %s asked for without s3_monitor", knobs[k]);
          pass = 1'b0;
        end
      end
      if ($test$plusargs("s3_latency")) begin
        $display("FAIL s3_latency asked for without s3_monitor");
        pass = 1'b0;
      end
      return pass;
    end
    if ($test$plusargs("s3_latency") && lat_hi == 0) begin
      $display("FAIL s3_latency without the labels s3_lo and s3_hi in the program");
      pass = 1'b0;
    end

    $display(
        "s3 overrides: %0d, %0d with a younger block taken by fetch in the same cycle, %0d in the cycle before, %0d squashed blocks",
        overrides, overrides_c1, overrides_c2, squashed_blocks);
    $display(
        "s3 squashed lines: %0d overrides left %0d lines only squashed blocks needed, %0d bursts for them before the squash took effect, %0d after",
        overrides_dead, dead_lines, drained_bursts, late_bursts);
    pass &= cover_point("s3 overrides", overrides, "min_s3_overrides");
    pass &= cover_point(
        "s3 overrides with a younger block taken by fetch in their cycle",
        overrides_c1,
        "min_s3_squash_c1"
    );
    pass &= cover_point(
        "s3 overrides with a younger block taken by fetch in the cycle before",
        overrides_c2,
        "min_s3_squash_c2"
    );
    pass &= cover_point(
        "s3 overrides that left lines only squashed blocks needed", overrides_dead, "min_s3_dead"
    );
    $display("s3 trims: %0d, %0d with a taken end, %0d refused at that end", trims, trims_taken,
             trims_refused);
    pass &= cover_point("s3 trims with a taken end", trims_taken, "min_s3_trims_taken");
    pass &= cover_point("s3 trims refused at a taken end", trims_refused, "min_s3_trims_refused");
    $display("measured redirects whose target was not delivered before the next redirect: %0d",
             unmeasured);
    for (int s = 1; s >= 0; s--) begin
      for (int c = 0; c < CLASSES; c++) begin
        longint unsigned limit;
        string name;
        limit = s == 1 ? UC_LATENCY_LIMIT : IC_LATENCY_LIMIT;
        name  = $sformatf("s3_%s_%s", STREAM_NAME[s], CLASS_NAME[c]);
        $display("first blocks after a redirect, %s hit, s3 override %s: %0d (mean %.2f, max %0d)",
                 STREAM_NAME[s], CLASS_NAME[c], count[s][c],
                 count[s][c] == 0 ? 0.0 : real'(total[s][c]) / real'(count[s][c]), worst[s][c]);
        if (count[s][c] != 0) begin
          $display("FIGURE redirect_to_uop_%s_hit_s3_%s %0d %0d", STREAM_NAME[s], CLASS_NAME[c],
                   worst[s][c], limit);
          if (worst[s][c] > limit) begin
            $display(
                "FAIL redirect to first micro-op on a %s hit with s3 override %s above %0d cycles",
                STREAM_NAME[s], CLASS_NAME[c], limit);
            pass = 1'b0;
          end
        end
        pass &= cover_point(
            $sformatf(
                "first blocks after a redirect, %s hit, s3 override %s",
                STREAM_NAME[s],
                CLASS_NAME[c]
            ),
            count[s][c],
            $sformatf(
                "min_%s", name)
        );
      end
    end
    if (errors != 0) begin
      $display("FAIL s3 monitor: %0d errors", errors);
      pass = 1'b0;
    end
    return pass;
  endfunction

endmodule
