module knp_tb_figures
  import knp_pkg::*;
  import knp_uop_pkg::*;
  import knp_tb_pkg::*;
(
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_redirect_valid,
    input knp_redirect_t                  i_redirect,
    input logic                           i_redirect_younger,
    input logic          [           7:0] i_redirect_gap,
    input logic                           i_uop_valid,
    input logic          [ OUT_WIDTH-1:0] i_uop_lane_valid,
    input knp_uop_out_t  [ OUT_WIDTH-1:0] i_uop,
    input logic                           i_uop_ready,
    input logic                           i_arvalid,
    input logic                           i_arready,
    input logic          [AXI_ADDR_W-1:0] i_araddr
);

  localparam int unsigned LOOPS = 4;
  localparam int unsigned MIN_ITERATIONS = 50;
  localparam real UOPS_PER_CYCLE_LIMIT = 7.0;
  localparam real UC_SHARE_LIMIT = 0.95;
  localparam longint unsigned UC_LATENCY_LIMIT = 4;
  localparam longint unsigned IC_LATENCY_LIMIT = 8;

  // nothing is measured during the predictor sweep after reset, when the perceptron predicts nothing
  localparam longint unsigned SWEEP_CYCLES = 1100;

  // one arrival at a loop head: position in the stream of taken micro-ops
  typedef struct {
    longint unsigned at;
    longint unsigned position;
    longint unsigned uops;
    longint unsigned uc_uops;
  } knp_tb_head_t;

  // loop kernels
  logic [63:0] loop_lo[LOOPS];
  logic [63:0] loop_hi[LOOPS];
  int unsigned loop_offset[LOOPS];
  int unsigned warm_iterations;
  longint unsigned measure_from;
  int unsigned heads_seen[LOOPS];
  logic loop_closed[LOOPS];
  knp_tb_head_t heads[LOOPS][$];
  longint unsigned loop_uops[LOOPS];
  longint unsigned loop_uc_uops[LOOPS];

  // position of the last taken micro-op of each block and offset
  longint unsigned position;
  longint unsigned last_position[FTQ_DEPTH][WINDOW_PARCELS+1];

  // redirect latency
  logic [63:0] latency_lo;
  logic [63:0] latency_hi;
  string latency_suffix;
  int unsigned latency_warm;
  int unsigned latency_seen;
  logic latency_open;
  longint unsigned latency_start;
  logic [63:0] latency_target;
  knp_ftq_idx_t latency_idx;
  longint unsigned latency_count[2];
  longint unsigned latency_max[2];
  longint unsigned latency_sum[2];
  longint unsigned latency_seen_uc[longint unsigned];
  int unsigned latency_slow_shown;
  logic latency_uc_only;

  // With latency_all_causes every redirect into the range is measured, not only mispredicts. With
  // latency_hits_only a decoder-served redirect whose target line was requested on AXI before its
  // first micro-op was offered is an I-cache miss, which has no limit, and is counted apart.
  logic latency_all_causes;
  logic latency_hits_only;
  logic latency_line_requested;
  longint unsigned latency_misses;

  // with latency_ooo only an older redirect that follows a younger one is measured, by its gap
  localparam int unsigned GAPS = 16;
  logic latency_ooo;
  int unsigned latency_gap;
  longint unsigned latency_by_gap[2][GAPS];

  initial begin
    string name;
    for (int k = 0; k < LOOPS; k++) begin
      loop_lo[k] = plusarg_hex($sformatf("uc_loop%0d_lo", k), '0);
      loop_hi[k] = plusarg_hex($sformatf("uc_loop%0d_hi", k), '0);
      loop_offset[k] = int'(loop_lo[k][4:0]);
      heads_seen[k] = 0;
      loop_closed[k] = 1'b0;
      loop_uops[k] = 0;
      loop_uc_uops[k] = 0;
    end
    warm_iterations = int'(plusarg_num("warm_iterations", 50));
    // without lat_lo the i-cache figure of the miss loop is left to the back end
    latency_uc_only = plusarg_hex("lat_hi", '0) == 0 || $test$plusargs("latency_uc_only");
    latency_lo = plusarg_hex("lat_lo", plusarg_hex("miss_lo", '0));
    latency_hi = plusarg_hex("lat_hi", plusarg_hex("miss_hi", '0));
    latency_slow_shown = 0;
    if (!$value$plusargs("latency_suffix=%s", latency_suffix)) latency_suffix = "";
    latency_warm = int'(plusarg_num("warm_redirects", 20));
    latency_ooo = $test$plusargs("latency_ooo");
    latency_all_causes = $test$plusargs("latency_all_causes");
    latency_hits_only = $test$plusargs("latency_hits_only");
    latency_misses = 0;
    foreach (latency_by_gap[s, g]) latency_by_gap[s][g] = 0;
    latency_seen = 0;
    latency_open = 1'b0;
    position = 0;
    measure_from = SWEEP_CYCLES;
    foreach (latency_count[s]) begin
      latency_count[s] = 0;
      latency_max[s]   = 0;
      latency_sum[s]   = 0;
    end
  end

  task automatic taken_uop(knp_uop_out_t u);
    for (int k = 0; k < LOOPS; k++) begin
      if (loop_hi[k] == 0 || loop_closed[k]) continue;
      if (u.pc < loop_lo[k] || u.pc >= loop_hi[k]) continue;
      if (u.pc == loop_lo[k]) begin
        heads_seen[k]++;
        if (heads_seen[k] > warm_iterations && cycle >= measure_from) begin
          knp_tb_head_t h;
          h.at = cycle;
          h.position = position;
          h.uops = loop_uops[k];
          h.uc_uops = loop_uc_uops[k];
          heads[k].push_back(h);
        end
      end
      loop_uops[k]++;
      if (u.src_uc) loop_uc_uops[k]++;
    end
    last_position[u.ftq_idx][u.ofs] = position;
    position++;
  endtask

  // A redirect ends every open measurement at the micro-op it names, and drops the loop
  // heads that followed it on the wrong path.
  task automatic redirect_taken(knp_redirect_t r, logic younger, int unsigned gap);
    longint unsigned named;
    named = last_position[r.ftq_idx][r.ofs];
    for (int k = 0; k < LOOPS; k++) begin
      if (heads[k].size() == 0 || loop_closed[k]) continue;
      while (heads[k].size() != 0 && heads[k][$].position > named) void'(heads[k].pop_back());
      loop_closed[k] = 1'b1;
    end
    latency_open = 1'b0;
    latency_gap  = gap;
    if (latency_ooo && (younger || gap == 0)) return;
    if ((r.cause == CAUSE_MISPREDICT || latency_all_causes) && latency_hi != 0
        && r.target >= latency_lo && r.target < latency_hi) begin
      latency_seen++;
      if (latency_seen > latency_warm && cycle >= measure_from) begin
        latency_open   = 1'b1;
        latency_line_requested = 1'b0;
        latency_start  = cycle;
        latency_target = r.target;
        latency_idx    = knp_ftq_idx_t'(r.ftq_idx + 1);
      end
    end
  endtask

  // cycles from the edge that takes the redirect to the first edge offering the target
  task automatic watch_latency();
    if (!latency_open || !i_uop_valid || cycle <= latency_start) return;
    for (int lane = 0; lane < OUT_WIDTH; lane++) begin
      int source;
      if (!i_uop_lane_valid[lane] || i_uop[lane].pc != latency_target) continue;
      if (i_uop[lane].ftq_idx != latency_idx) continue;
      source = int'(i_uop[lane].src_uc);
      latency_open = 1'b0;
      if (latency_hits_only && source == 0 && latency_line_requested) begin
        latency_misses++;
        return;
      end
      latency_count[source]++;
      latency_sum[source] += cycle - latency_start;
      if (latency_gap < GAPS) latency_by_gap[source][latency_gap]++;
      if (cycle - latency_start > latency_max[source]) latency_max[source] = cycle - latency_start;
      if (source == 1) begin
        if (latency_seen_uc.exists(cycle - latency_start)) latency_seen_uc[cycle-latency_start]++;
        else latency_seen_uc[cycle-latency_start] = 1;
      end
      if (cycle - latency_start > (source == 1 ? UC_LATENCY_LIMIT : IC_LATENCY_LIMIT)
          && latency_slow_shown < 5) begin
        latency_slow_shown++;
        $display("redirect in cycle %0d to %h%s: first micro-op after %0d cycles", latency_start,
                 latency_target, latency_gap == 0 ? "" : $sformatf
                 (", %0d cycles after a younger one", latency_gap), cycle - latency_start);
      end
      return;
    end
  endtask

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      latency_open = 1'b0;
      measure_from = cycle + SWEEP_CYCLES;
    end else begin
      // code is untranslated where this is used, so the target is its physical address
      if (latency_open && i_arvalid && i_arready && 64'(i_araddr) >> 6 == latency_target >> 6)
        latency_line_requested = 1'b1;
      watch_latency();
      if (i_uop_valid && i_uop_ready)
        for (int lane = 0; lane < OUT_WIDTH; lane++)
        if (i_uop_lane_valid[lane]) taken_uop(i_uop[lane]);
      if (i_redirect_valid) redirect_taken(i_redirect, i_redirect_younger, int'(i_redirect_gap));
    end
  end

  function automatic logic report();
    logic pass;
    pass = 1'b1;
    for (int k = 0; k < LOOPS; k++) begin
      knp_tb_head_t first;
      knp_tb_head_t last;
      real per_cycle;
      real share;
      if (loop_hi[k] == 0) continue;
      if (heads[k].size() < MIN_ITERATIONS) begin
        $display("FAIL loop at window offset %0d: %0d measured iterations, at least %0d needed",
                 loop_offset[k], heads[k].size(), MIN_ITERATIONS);
        pass = 1'b0;
        continue;
      end
      first = heads[k][0];
      last = heads[k][$];
      per_cycle = real'(last.uops - first.uops) / real'(last.at - first.at);
      share = real'(last.uc_uops - first.uc_uops) / real'(last.uops - first.uops);
      $display("loop at window offset %0d: %0d iterations, %0d micro-ops in cycles %0d to %0d",
               loop_offset[k], heads[k].size() - 1, last.uops - first.uops, first.at, last.at);
      $display("FIGURE uc_loop_uops_per_cycle_at_%0d %.3f %.1f", loop_offset[k], per_cycle,
               UOPS_PER_CYCLE_LIMIT);
      $display("FIGURE uc_loop_share_at_%0d %.3f %.2f", loop_offset[k], share, UC_SHARE_LIMIT);
      if (per_cycle < UOPS_PER_CYCLE_LIMIT) begin
        $display("FAIL loop at window offset %0d below %.1f micro-ops per cycle", loop_offset[k],
                 UOPS_PER_CYCLE_LIMIT);
        pass = 1'b0;
      end
      if (share < UC_SHARE_LIMIT) begin
        $display(
            "FAIL loop at window offset %0d below %.2f of its micro-ops from the micro-op cache",
            loop_offset[k], UC_SHARE_LIMIT);
        pass = 1'b0;
      end
    end

    if (latency_hi != 0) begin
      $display(
          "redirect latency: %0d redirects to the decoder (mean %.2f, max %0d), %0d to the micro-op cache (mean %.2f, max %0d)",
          latency_count[0],
          latency_count[0] == 0 ? 0.0 : real'(latency_sum[0]) / real'(latency_count[0]),
          latency_max[0], latency_count[1],
          latency_count[1] == 0 ? 0.0 : real'(latency_sum[1]) / real'(latency_count[1]),
          latency_max[1]);
      foreach (latency_seen_uc[latency])
      $display(
          "redirect latency on micro-op cache hits: %0d cycles %0d times",
          latency,
          latency_seen_uc[latency]
      );
      if (latency_count[1] != 0) begin
        $display("FIGURE redirect_to_uop_uc_hit%s %0d %0d", latency_suffix, latency_max[1],
                 UC_LATENCY_LIMIT);
        if (latency_max[1] > UC_LATENCY_LIMIT) begin
          $display("FAIL redirect to first micro-op on a micro-op cache hit above %0d cycles",
                   UC_LATENCY_LIMIT);
          pass = 1'b0;
        end
      end
      if (latency_count[0] != 0 && !latency_uc_only) begin
        $display("FIGURE redirect_to_uop_icache_hit%s %0d %0d", latency_suffix, latency_max[0],
                 IC_LATENCY_LIMIT);
        if (latency_max[0] > IC_LATENCY_LIMIT) begin
          $display("FAIL redirect to first micro-op on an i-cache hit above %0d cycles",
                   IC_LATENCY_LIMIT);
          pass = 1'b0;
        end
      end
    end
    if (latency_ooo) begin
      for (int g = 1; g < GAPS; g++) begin
        if (latency_by_gap[0][g] + latency_by_gap[1][g] == 0) continue;
        $display(
            "redirect latency of older redirects %0d cycles after a younger one: %0d measured on micro-op cache hits, %0d on i-cache hits",
            g, latency_by_gap[1][g], latency_by_gap[0][g]);
      end
      for (int g = 1; g <= 4; g++) begin
        pass &= cover_point(
            $sformatf(
                "older redirects %0d cycles after a younger one measured on micro-op cache hits", g
            ),
            latency_by_gap[1][g],
            "min_latency_ooo_uc"
        );
        pass &= cover_point(
            $sformatf(
                "older redirects %0d cycles after a younger one measured on i-cache hits", g
            ),
            latency_by_gap[0][g],
            "min_latency_ooo_ic"
        );
      end
    end
    if (latency_count[1] < plusarg_num("min_latency_uc", 0)) begin
      $display("FAIL cover point redirects measured on micro-op cache hits: %0d, at least %0d",
               latency_count[1], plusarg_num("min_latency_uc", 0));
      pass = 1'b0;
    end
    if (latency_hits_only)
      $display(
          "redirect latency: %0d decoder-served redirects met an I-cache miss", latency_misses
      );
    pass &= cover_point("redirects measured on i-cache hits", latency_count[0], "min_latency_ic");
    return pass;
  endfunction

endmodule
