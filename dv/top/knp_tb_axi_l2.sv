module knp_tb_axi_l2
  import knp_pkg::*;
  import knp_tb_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_arvalid,
    output logic                  o_arready,
    input  logic [AXI_ADDR_W-1:0] i_araddr,
    input  logic [  AXI_ID_W-1:0] i_arid,
    input  logic [           7:0] i_arlen,
    input  logic [           2:0] i_arsize,
    input  logic [           1:0] i_arburst,
    input  logic [           2:0] i_arprot,
    output logic                  o_rvalid,
    input  logic                  i_rready,
    output logic [AXI_DATA_W-1:0] o_rdata,
    output logic [  AXI_ID_W-1:0] o_rid,
    output logic [           1:0] o_rresp,
    output logic                  o_rlast
);

  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned IDS = 1 << AXI_ID_W;

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [63:0]           line;
    longint unsigned       ready_at;
    int unsigned           beat;
    logic [1:0]            resp;
    logic [AXI_DATA_W-1:0] data[AXI_BEATS];
  } knp_tb_burst_t;

  knp_tb_burst_t bursts[$];
  logic [IDS-1:0] busy;
  int unsigned arready_pct;
  int unsigned latency;
  int unsigned jitter;
  int unsigned r_idle_pct;
  logic r_in_order;
  logic [63:0] error_lo;
  logic [63:0] error_hi;
  logic [63:0] slow_lo;
  logic [63:0] slow_hi;
  int unsigned slow_latency;
  logic [63:0] forbid_lo;
  logic [63:0] forbid_hi;

  // previous ar state for the stability check
  logic ar_waiting;
  logic [AXI_ADDR_W-1:0] ar_addr_held;
  logic [AXI_ID_W-1:0] ar_id_held;
  logic [7:0] ar_len_held;
  logic out_of_reset;

  int unsigned bursts_accepted;
  int unsigned error_bursts;
  int unsigned beats_sent;
  int unsigned max_outstanding;
  int unsigned interleaved_beats;
  int unsigned refetched_lines;
  int unsigned repeated_lines;
  bit lines_seen[logic [63:0]];
  logic [63:0] stream_lo;
  logic [63:0] stream_hi;
  longint unsigned stream_beats;
  longint unsigned stream_first;
  longint unsigned stream_last;
  int unsigned cycles_out_of_reset;
  int unsigned first_ar_cycle;
  logic first_ar_seen;
  logic [AXI_ID_W-1:0] last_rid;

  initial begin
    arready_pct = int'(plusarg_num("axi_arready_pct", 70));
    latency = int'(plusarg_num("axi_latency", 30));
    jitter = int'(plusarg_num("axi_jitter", 8));
    r_idle_pct = int'(plusarg_num("axi_r_idle_pct", 10));
    r_in_order = $test$plusargs("axi_r_in_order");
    error_lo = plusarg_hex("axi_err_lo", '0);
    error_hi = plusarg_hex("axi_err_hi", '0);
    slow_lo = plusarg_hex("slow_lo", '0);
    slow_hi = plusarg_hex("slow_hi", '0);
    slow_latency = int'(plusarg_num("axi_slow_latency", 300));
    forbid_lo = plusarg_hex("axi_forbid_lo", '0);
    forbid_hi = plusarg_hex("axi_forbid_hi", '0);
    bursts_accepted = 0;
    error_bursts = 0;
    beats_sent = 0;
    max_outstanding = 0;
    interleaved_beats = 0;
    refetched_lines = 0;
    repeated_lines = 0;
    stream_lo = plusarg_hex("stream_lo", '0);
    stream_hi = plusarg_hex("stream_hi", '0);
    stream_beats = 0;
  end

  function automatic logic [1:0] resp_of(logic [63:0] line);
    if (!in_image(line) || (line >= error_lo && line < error_hi)) return RESP_SLVERR;
    return AXI_RESP_OKAY;
  endfunction

  task automatic accept_ar();
    knp_tb_burst_t burst;
    logic [63:0] line;
    int unsigned first_beat;

    if (i_arlen != AXI_ARLEN || i_arsize != AXI_ARSIZE || i_arburst != AXI_BURST_WRAP)
      tb_fail($sformatf(
              "axi ar id %0d: len %0d size %0d burst %0d, expected a wrapping 4x16 burst",
              i_arid,
              i_arlen,
              i_arsize,
              i_arburst
              ));
    if (i_arprot != 3'b100) tb_fail($sformatf("axi arprot %b, expected 100", i_arprot));
    if (i_araddr[3:0] != 4'h0) tb_fail($sformatf("axi ar address %h not beat aligned", i_araddr));
    if (64'(i_araddr) >= forbid_lo && 64'(i_araddr) < forbid_hi)
      tb_fail($sformatf("axi ar address %h lies in the range that no fetch may reach", i_araddr));
    if (busy[i_arid]) tb_fail($sformatf("axi ar id %0d reused before its rlast", i_arid));

    line = 64'({i_araddr[AXI_ADDR_W-1:6], 6'h0});
    foreach (bursts[k]) if (bursts[k].line == line) refetched_lines++;
    if (lines_seen.exists(line)) repeated_lines++;
    lines_seen[line] = 1'b1;
    first_beat = int'(i_araddr[5:4]);
    burst.id = i_arid;
    burst.line = line;
    burst.ready_at = cycle + latency + (jitter == 0 ? 0 : $urandom_range(jitter));
    burst.beat = 0;
    if (line >= slow_lo && line < slow_hi) burst.ready_at += slow_latency;
    burst.resp = resp_of(line);
    for (int unsigned k = 0; k < AXI_BEATS; k++)
      burst.data[k] = mem_read16(line + 64'(16 * ((first_beat + k) % AXI_BEATS)));
    bursts.push_back(burst);
    busy[i_arid] = 1'b1;
    bursts_accepted++;
    if (burst.resp != AXI_RESP_OKAY) error_bursts++;
    if (bursts.size() > max_outstanding) max_outstanding = bursts.size();
  endtask

  task automatic present_beat();
    int candidates[$];
    int pick;
    foreach (bursts[k]) if (bursts[k].ready_at <= cycle) candidates.push_back(k);
    if (candidates.size() == 0 || $urandom_range(99) < r_idle_pct) begin
      o_rvalid <= 1'b0;
      return;
    end
    pick = r_in_order ? candidates[0] : candidates[$urandom_range(candidates.size()-1)];
    o_rvalid <= 1'b1;
    o_rid <= bursts[pick].id;
    o_rdata <= bursts[pick].data[bursts[pick].beat];
    o_rresp <= bursts[pick].resp;
    o_rlast <= (bursts[pick].beat == AXI_BEATS - 1);
  endtask

  task automatic retire_beat();
    int index;
    index = -1;
    foreach (bursts[k]) if (bursts[k].id == o_rid && index < 0) index = k;
    if (index < 0) tb_fail($sformatf("axi r beat for id %0d without a burst", o_rid));
    if (beats_sent != 0 && o_rid != last_rid && bursts[index].beat != 0) interleaved_beats++;
    last_rid = o_rid;
    beats_sent++;
    if (bursts[index].line >= stream_lo && bursts[index].line < stream_hi) begin
      if (stream_beats == 0) stream_first = cycle;
      stream_beats++;
      stream_last = cycle;
    end
    bursts[index].beat++;
    if (bursts[index].beat == AXI_BEATS) begin
      busy[o_rid] = 1'b0;
      bursts.delete(index);
    end
  endtask

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      // ready during reset so that an ar in the first cycle after it is taken at once
      bursts.delete();
      busy = '0;
      ar_waiting = 1'b0;
      out_of_reset = 1'b0;
      cycles_out_of_reset = 0;
      first_ar_seen = 1'b0;
      o_arready <= 1'b1;
      o_rvalid <= 1'b0;
      o_rid <= '0;
      o_rdata <= '0;
      o_rresp <= '0;
      o_rlast <= 1'b0;
    end else begin
      // master rules
      if (ar_waiting && (!i_arvalid || i_araddr != ar_addr_held || i_arid != ar_id_held
                         || i_arlen != ar_len_held))
        tb_fail("axi arvalid dropped or payload changed before arready");
      if (out_of_reset && !i_rready) tb_fail("axi rready low out of reset");
      out_of_reset = 1'b1;
      cycles_out_of_reset++;
      if (i_arvalid && !first_ar_seen) begin
        first_ar_seen  = 1'b1;
        first_ar_cycle = cycles_out_of_reset;
      end

      miss_sample();
      if (o_rvalid && i_rready) retire_beat();
      if (i_arvalid && o_arready) accept_ar();

      ar_waiting   = i_arvalid && !o_arready;
      ar_addr_held = i_araddr;
      ar_id_held   = i_arid;
      ar_len_held  = i_arlen;

      if (!(o_rvalid && !i_rready)) present_beat();
      o_arready <= ($urandom_range(99) < arready_pct);
    end
  end

  // miss stream window: r beats, bursts in flight, and cycles with an id free and no arvalid,
  // from miss_warm cycles after the first ar on for miss_window cycles
  localparam real MISS_BEATS_PER_CYCLE_LIMIT = 1.0;

  string miss_figure;
  longint unsigned miss_warm;
  longint unsigned miss_window;
  longint unsigned miss_from;
  longint unsigned miss_cycles;
  longint unsigned miss_beats;
  longint unsigned miss_in_flight;
  longint unsigned miss_all_busy;
  longint unsigned miss_idle_id;

  initial begin
    if (!$value$plusargs("miss_figure=%s", miss_figure)) miss_figure = "";
    miss_warm = plusarg_num("miss_warm", 2000);
    miss_window = plusarg_num("miss_window", 12000);
    miss_cycles = 0;
    miss_beats = 0;
    miss_in_flight = 0;
    miss_all_busy = 0;
    miss_idle_id = 0;
  end

  // called before the updates of an edge, so each count describes the cycle that ends there
  task automatic miss_sample();
    if (miss_figure == "" || !first_ar_seen || cycles_out_of_reset < first_ar_cycle + miss_warm ||
        miss_cycles >= miss_window)
      return;
    if (miss_cycles == 0) miss_from = cycle;
    miss_cycles++;
    if (o_rvalid && i_rready) miss_beats++;
    miss_in_flight += bursts.size();
    if (busy == '1) miss_all_busy++;
    else if (!i_arvalid) miss_idle_id++;
  endtask

  function automatic logic miss_report();
    real per_cycle;
    if (miss_figure == "") return 1'b1;
    if (miss_cycles < miss_window) begin
      $display("FAIL miss stream window: %0d of %0d cycles measured before the end of the run",
               miss_cycles, miss_window);
      return 1'b0;
    end
    per_cycle = real'(miss_beats) / real'(miss_cycles);
    $display(
        "miss stream: %0d r beats in cycles %0d to %0d, %.2f bursts in flight on average, all %0d ids busy in %.3f of cycles, an id free with no arvalid in %.3f",
        miss_beats, miss_from, miss_from + miss_cycles - 1,
        real'(miss_in_flight) / real'(miss_cycles), IDS, real'(miss_all_busy) / real'(miss_cycles),
        real'(miss_idle_id) / real'(miss_cycles));
    $display("FIGURE %s %.3f %.1f", miss_figure, per_cycle, MISS_BEATS_PER_CYCLE_LIMIT);
    if (per_cycle < MISS_BEATS_PER_CYCLE_LIMIT) begin
      $display("FAIL miss stream below %.1f r beats per cycle", MISS_BEATS_PER_CYCLE_LIMIT);
      return 1'b0;
    end
    return 1'b1;
  endfunction

endmodule
