module tb_uq;
  import knp_pkg::*;
  import knp_uop_pkg::*;

  localparam int unsigned CNT_W = $clog2(UQ_DEPTH + 1);
  localparam int unsigned HI_W = XLEN - VA_W;
  localparam int unsigned MAX_BLOCK = 16;
  localparam int unsigned WINDOW = 26;
  localparam int unsigned STALL_LIMIT = 4000;
  localparam int unsigned CYCLE_LIMIT = 400000;
  localparam int unsigned RANDOM_CYCLES = 150000;
  localparam int unsigned DEC = 0;
  localparam int unsigned UC = 1;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  // dut ports
  logic                         dec_valid;
  logic         [DEC_WIDTH-1:0] dec_lane_valid;
  knp_uop_t     [DEC_WIDTH-1:0] dec_uop;
  logic                         dec_last;
  logic                         dec_ready;
  logic                         uc_valid;
  logic         [ UC_WIDTH-1:0] uc_lane_valid;
  knp_uop_t     [ UC_WIDTH-1:0] uc_uop;
  logic                         uc_last;
  logic                         uc_ready;
  knp_flush_t                   flush;
  knp_flush_t                   squash;
  knp_flush_t                   redirect_squash;
  knp_ftq_ptr_t                 final_ptr;
  knp_ftq_ptr_t                 dut_final_ptr;
  knp_csr_t                     csr;
  logic         [     HI_W-1:0] pc_hi;
  logic                         out_valid;
  logic         [OUT_WIDTH-1:0] out_lane_valid;
  knp_uop_out_t [OUT_WIDTH-1:0] out_uop;
  logic                         ready;
  logic         [    CNT_W-1:0] count;
  logic                         trim_valid;
  knp_trim_t                    trim;
  logic                         trim_fail;

  knp_uq u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_dec_valid     (dec_valid),
      .i_dec_lane_valid(dec_lane_valid),
      .i_dec_uop       (dec_uop),
      .i_dec_last      (dec_last),
      .o_dec_ready     (dec_ready),
      .i_uc_valid      (uc_valid),
      .i_uc_lane_valid (uc_lane_valid),
      .i_uc_uop        (uc_uop),
      .i_uc_last       (uc_last),
      .o_uc_ready      (uc_ready),
      .i_redirect_valid(flush.valid && flush.all),
      .i_flush         (flush),
      .i_squash        (squash),
      .i_final_ptr     (dut_final_ptr),
      .i_trim_valid    (trim_valid),
      .i_trim          (trim),
      .o_trim_fail     (trim_fail),
      .i_csr           (csr),
      .i_pc_hi         (pc_hi),
      .o_valid         (out_valid),
      .o_lane_valid    (out_lane_valid),
      .o_uop           (out_uop),
      .i_ready         (ready),
      .o_count         (count)
  );

  // the formal harness, run on random choices at its small sizes
  logic               fv_rst_n;
  logic         [9:0] fv_choice;
  logic         [8:0] fv_size;
  knp_ftq_ptr_t       fv_dist;
  knp_flush_t         fv_squash;
  knp_ftq_ptr_t       fv_final;

  knp_uq_fv u_fv (
      .i_clk            (clk),
      .i_rst_n          (fv_rst_n),
      .i_create         (fv_choice[0]),
      .i_create_uc      (fv_choice[1]),
      .i_create_len     (fv_size[2:0]),
      .i_dec_valid      (fv_choice[2]),
      .i_dec_size       (fv_size[5:3]),
      .i_uc_valid       (fv_choice[3]),
      .i_uc_size        (fv_size[8:6]),
      .i_final_step     (fv_choice[4]),
      .i_flush          (fv_choice[5]),
      .i_flush_kind     (fv_choice[7:6]),
      .i_flush_dist     (fv_dist),
      .i_redirect_squash(fv_squash),
      .i_redirect_final (fv_final),
      .i_ready          (fv_choice[8])
  );

  // reference model: live blocks in program order, and the blocks each stream still holds
  typedef struct {
    knp_ftq_ptr_t ptr;
    int           length;
    int           written;
    int           delivered;
    knp_uop_t     uop[MAX_BLOCK];
    longint       write_cycle[MAX_BLOCK];
    bit           seen[MAX_BLOCK];
  } block_t;

  typedef struct {
    knp_ftq_ptr_t ptr;
    int           length;
    int           progress;
    bit           stale;
    knp_uop_t     uop[MAX_BLOCK];
  } item_t;

  block_t       live                [$];
  item_t        dec_items           [$];
  item_t        uc_items            [$];
  knp_ftq_ptr_t write_ptr;
  knp_ftq_ptr_t final_r;
  int           model_count;

  // stimulus knobs
  int           p_valid;
  int           p_ready;
  int           p_create;
  int           p_final;
  int           p_flush;
  int           p_uc;
  int           p_reset;
  int           p_stale;
  int           p_full_group;
  int           p_trim;
  int           p_branch;
  int           min_length;
  int           max_length;
  bit           allow_flush;
  bit           allow_reset;

  // bookkeeping
  longint       cycle;
  longint       last_progress;
  int           errors;
  int           dec_size;
  int           uc_size;
  int           reset_left;
  int           cnt_delivered;
  int           cnt_written;
  int           cnt_flush_all;
  int           cnt_flush_override;
  int           cnt_flush_inclusive;
  int           cnt_wait_younger;
  int           cnt_stale_drop;
  int           cnt_switch;
  int           cnt_reset;
  int           cnt_bad_pc;
  int           cnt_fused;
  int           cnt_paged;
  int           cnt_backpressure;
  int           cnt_fv_deliver;
  int           min_latency;
  int           last_stream;
  int           peak_lanes;
  bit           no_harness;
  bit           first_after_reset;
  int           cnt_after_reset;

  // trim of a block whose whole group the cache wrote in the previous cycle
  bit           trim_armed;
  knp_ftq_ptr_t trim_block;
  bit           trim_next;
  bit           trim_fail_due;
  int           cnt_trim_applied;
  int           cnt_trim_cut;
  int           cnt_trim_refused;
  int           cnt_trim_shown;
  int           cnt_trim_not_taken;

  function automatic int pick(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  function automatic logic [XLEN-1:0] extended(knp_vaddr_t addr, logic bad, knp_csr_t c,
                                               logic [HI_W-1:0] hi);
    if (bad) return {hi, addr};
    if (c.satp_mode != SATP_BARE && c.priv != PRIV_M) return {{HI_W{addr[VA_W-1]}}, addr};
    return {{HI_W{1'b0}}, addr};
  endfunction

  function automatic knp_uop_t random_uop();
    logic [7*32-1:0] bits;
    bits = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    return knp_uop_t'(bits[$bits(knp_uop_t)-1:0]);
  endfunction

  task automatic fail(string what);
    $display("FAIL cycle %0d: %s", cycle, what);
    errors++;
    if (errors > 10) $fatal(1, "FAIL too many errors");
  endtask

  // new block at the ftq write pointer
  task automatic create_block(int length, int stream);
    block_t b;
    item_t it;
    knp_vaddr_t start;
    knp_vaddr_t target;
    logic bad;
    int first;
    start = {$urandom, $urandom};
    start[0] = 1'b0;
    target = {$urandom, $urandom};
    target[0] = 1'b0;
    bad = chance(3);
    b.ptr = write_ptr;
    b.length = length;
    b.written = 0;
    b.delivered = 0;

    // as the streams do: offsets name the last parcel, the pc the first, and only a
    // predicted-taken last micro-op carries the target
    first = pick(0, 3);
    for (int k = 0; k < MAX_BLOCK; k++) begin
      int parcels;
      parcels = pick(0, 3);
      if (first + parcels + (MAX_BLOCK - 1 - k) > 31) parcels = 31 - first - (MAX_BLOCK - 1 - k);
      b.uop[k] = random_uop();
      b.uop[k].op.npar = 2'(parcels);
      b.uop[k].ptr = write_ptr;
      b.uop[k].ofs = knp_ofs_t'(first + parcels);
      b.uop[k].pc = start + knp_vaddr_t'(2 * first);
      b.uop[k].pc_bad = bad;
      b.uop[k].src_uc = (stream == UC);
      if (b.uop[k].op.cls == CLS_BRANCH || chance(p_branch)) begin
        b.uop[k].op.cls = chance(50) ? CLS_BRANCH : CLS_ALU;
      end
      b.uop[k].pred_taken = (k == length - 1) && chance(50);
      b.uop[k].pred_target = b.uop[k].pred_taken ? target : '0;
      b.write_cycle[k] = 0;
      b.seen[k] = 1'b0;
      first = first + parcels + 1;
    end
    it.ptr = write_ptr;
    it.length = length;
    it.progress = 0;
    it.stale = 1'b0;
    it.uop = b.uop;
    live.push_back(b);
    if (stream == UC) uc_items.push_back(it);
    else dec_items.push_back(it);
    if (stream != last_stream) cnt_switch++;
    last_stream = stream;
    write_ptr   = write_ptr + 1'b1;
  endtask

  function automatic knp_ftq_ptr_t window_base();
    knp_ftq_ptr_t base;
    base = (live.size() != 0) ? live[0].ptr : write_ptr;
    foreach (dec_items[i])
    if (dec_items[i].stale && ptr_younger(base, dec_items[i].ptr)) base = dec_items[i].ptr;
    foreach (uc_items[i])
    if (uc_items[i].stale && ptr_younger(base, uc_items[i].ptr)) base = uc_items[i].ptr;
    return base;
  endfunction

  // the oldest block that is not completely written
  function automatic int writing_block();
    foreach (live[i]) if (live[i].written < live[i].length) return i;
    return -1;
  endfunction

  // drive one stream's group for this cycle
  task automatic drive_stream(int stream, ref item_t items[$], output logic valid,
                              output logic [UC_WIDTH-1:0] lanes, output knp_uop_t uops[UC_WIDTH],
                              output logic last, output int size);
    int width;
    width = (stream == UC) ? UC_WIDTH : DEC_WIDTH;
    valid = 1'b0;
    lanes = '0;
    last  = 1'b0;
    size  = 0;
    for (int k = 0; k < UC_WIDTH; k++) uops[k] = random_uop();
    if (items.size() != 0 && (chance(p_valid) || (stream == UC && trim_armed))) begin
      int left;
      left = items[0].length - items[0].progress;
      size = (chance(p_full_group) || (stream == UC && trim_armed)) ? width : pick(1, width);
      if (size > left) size = left;
      valid = 1'b1;
      for (int k = 0; k < size; k++) begin
        lanes[k] = 1'b1;
        uops[k]  = items[0].uop[items[0].progress+k];
      end
      last = (items[0].progress + size == items[0].length);
    end
  endtask

  // a handshake on one stream, checked against the model
  task automatic stream_accept(int stream, ref item_t items[$], input logic valid, input logic rdy,
                               input int size, input int space, input int w);
    bit gone;
    if (!valid) return;
    gone = items[0].stale || flush_hits(flush, items[0].ptr);
    if (!gone) begin
      bit turn;
      turn = (w >= 0) && (live[w].ptr == items[0].ptr);
      if (!turn && rdy)
        fail($sformatf("stream %0d block %0d accepted out of turn", stream, items[0].ptr));
      if (turn && rdy != (size <= space)) begin
        fail($sformatf(
             "stream %0d block %0d ready %0b with %0d free for %0d",
             stream,
             items[0].ptr,
             rdy,
             space,
             size
             ));
      end
      if (!turn && !rdy) cnt_wait_younger++;
    end else if (!rdy && items[0].stale) begin
      fail($sformatf("stream %0d stale block %0d not drained", stream, items[0].ptr));
    end
    if (!rdy) return;
    if (!gone) begin
      for (int k = 0; k < size; k++) live[w].write_cycle[live[w].written+k] = cycle;
      live[w].written += size;
      model_count += size;
      cnt_written += size;
    end else if (items[0].stale) begin
      cnt_stale_drop++;
    end
    items[0].progress += size;
    if (items[0].progress == items[0].length) void'(items.pop_front());
  endtask

  // remove flushed blocks from the model and from the streams
  task automatic apply_flush();
    int i;
    i = 0;
    while (i < live.size()) begin
      if (flush_hits(flush, live[i].ptr)) begin
        model_count -= live[i].written - live[i].delivered;
        live.delete(i);
      end else begin
        i++;
      end
    end
    for (int s = 0; s < 2; s++) begin
      item_t kept[$];
      bit lazy;
      if (s == UC) kept = uc_items;
      else kept = dec_items;
      lazy = flush.all && chance(p_stale);
      i = 0;
      while (i < kept.size()) begin
        if (kept[i].stale) begin
          kept.delete(i);
        end else if (flush_hits(flush, kept[i].ptr)) begin
          // a slow stream may still present a block older than the restart point
          if (lazy && !ptr_younger(kept[i].ptr, flush.ptr)) begin
            kept[i].stale = 1'b1;
            i++;
          end else begin
            kept.delete(i);
          end
        end else begin
          i++;
        end
      end
      if (s == UC) uc_items = kept;
      else dec_items = kept;
    end
    if (flush.all) begin
      write_ptr = flush.ptr + 1'b1;
      final_r   = flush.ptr + 1'b1;
    end else if (flush.inclusive) begin
      write_ptr = flush.ptr;
    end else begin
      write_ptr = flush.ptr + 1'b1;
    end
  endtask

  task automatic model_reset();
    live.delete();
    dec_items.delete();
    uc_items.delete();
    write_ptr = '0;
    final_r = '0;
    model_count = 0;
  endtask

  // A register in the ftq still holds the last override squash during a back-end redirect, so
  // the squash takes a random value then, which the queue must ignore.
  assign squash = (flush.valid && flush.all) ? redirect_squash : flush;

  // The trim names the youngest block, whose whole group the cache wrote in the previous cycle,
  // and comes with the squash of the younger blocks. Its end is a branch lane, a lane of another
  // class, a parcel inside a micro-op, or the last lane with the taken flag clear.
  int trim_live;
  int trim_lane;
  bit trim_apply;

  task automatic choose_trim();
    int kind;
    int lanes[$];
    trim_live = -1;
    foreach (live[i]) if (live[i].ptr == trim_block) trim_live = i;
    if (trim_live < 0) $fatal(1, "FAIL trimmed block %0d not in the model", trim_block);
    flush = '0;
    flush.valid = 1'b1;
    flush.ptr = trim_block;
    cnt_flush_override++;
    trim_valid = 1'b1;
    trim = '0;
    trim.ptr = trim_block;
    kind = pick(0, 3);
    lanes.delete();
    for (int k = 0; k < live[trim_live].length; k++) begin
      logic is_branch;
      is_branch = live[trim_live].uop[k].op.cls == CLS_BRANCH;
      if ((kind == 0 && is_branch) || (kind == 1 && !is_branch) ||
          (kind == 2 && live[trim_live].uop[k].op.npar != 0))
        lanes.push_back(k);
    end
    if (kind == 3 || lanes.size() == 0) begin
      trim_lane = live[trim_live].length - 1;
      trim.end_ofs = live[trim_live].uop[trim_lane].ofs;
      trim.taken = 1'b0;
    end else begin
      trim_lane = lanes[pick(0, lanes.size()-1)];
      trim.end_ofs = live[trim_live].uop[trim_lane].ofs - knp_ofs_t'(kind == 2);
      trim.taken = 1'b1;
      trim.target = {$urandom, $urandom};
      trim.target[0] = 1'b0;
    end
    trim_apply = !trim.taken || (kind == 0 && live[trim_live].uop[trim_lane].op.cls == CLS_BRANCH);
  endtask

  // the model after the trim, applied once the count of the cycle is checked
  task automatic apply_trim();
    int hidden;
    if (!trim_apply) begin
      cnt_trim_refused++;
      return;
    end
    hidden = live[trim_live].written - (trim_lane + 1);
    if (hidden != 0) cnt_trim_cut++;
    if (!trim.taken) cnt_trim_not_taken++;
    cnt_trim_applied++;
    model_count -= hidden;
    live[trim_live].length  = trim_lane + 1;
    live[trim_live].written = trim_lane + 1;
    for (int k = 0; k <= trim_lane; k++) begin
      live[trim_live].uop[k].pred_taken  = (k == trim_lane) && trim.taken;
      live[trim_live].uop[k].pred_target = live[trim_live].uop[k].pred_taken ? trim.target : '0;
    end
  endtask

  // choose this cycle's flush
  task automatic choose_flush();
    flush = '0;
    redirect_squash = knp_flush_t'($bits(knp_flush_t)'($urandom));
    redirect_squash.all = 1'b0;
    if (!allow_flush || !chance(p_flush)) return;
    if (chance(40)) begin
      knp_ftq_ptr_t base;
      int span;
      base = (live.size() != 0) ? live[0].ptr : write_ptr;
      span = int'(knp_ftq_ptr_t'(write_ptr - base));
      flush.valid = 1'b1;
      flush.all = 1'b1;
      flush.ptr = write_ptr - 1'b1 - knp_ftq_ptr_t'(pick(0, span));
      cnt_flush_all++;
    end else if (final_r != write_ptr) begin
      int span;
      span = int'(knp_ftq_ptr_t'(write_ptr - final_r));
      flush.valid = 1'b1;
      flush.inclusive = chance(40);
      flush.ptr = final_r + knp_ftq_ptr_t'(pick(0, span - 1));
      if (flush.inclusive) cnt_flush_inclusive++;
      else cnt_flush_override++;
    end
  endtask

  // output: every valid lane is the next surviving micro-op in program order
  task automatic check_output(knp_csr_t c, logic [HI_W-1:0] hi);
    int lanes;
    int b;
    int k;
    if (!out_valid) return;
    if ((out_lane_valid & (out_lane_valid + 1'b1)) != '0) fail("output lanes not contiguous");
    lanes = 0;
    b = 0;
    k = (live.size() != 0) ? live[0].delivered : 0;
    for (int j = 0; j < OUT_WIDTH; j++) begin
      knp_uop_t u;
      if (!out_lane_valid[j]) continue;
      lanes++;
      while (b < live.size() && k >= live[b].length) begin
        b++;
        k = (b < live.size()) ? live[b].delivered : 0;
      end
      if (b >= live.size() || k >= live[b].written) begin
        fail($sformatf("lane %0d holds a micro-op that was never written", j));
        return;
      end
      u = live[b].uop[k];
      if (!ptr_younger(final_ptr, u.ptr))
        fail($sformatf("lane %0d block %0d is not final", j, u.ptr));
      if (out_uop[j].op != u.op || out_uop[j].ftq_idx != u.ptr[FTQ_IDX_W-1:0] ||
          out_uop[j].ofs != u.ofs || out_uop[j].src_uc != u.src_uc ||
          out_uop[j].pred_taken != u.pred_taken) begin
        fail($sformatf(
             "lane %0d: block %0d ofs %0d expected, idx %0d ofs %0d seen",
             j,
             u.ptr,
             u.ofs,
             out_uop[j].ftq_idx,
             out_uop[j].ofs
             ));
      end
      if (out_uop[j].pc != extended(u.pc, u.pc_bad, c, hi)) begin
        fail($sformatf(
             "lane %0d pc %h, expected %h", j, out_uop[j].pc, extended(u.pc, u.pc_bad, c, hi)));
      end
      if (out_uop[j].pred_target != extended(u.pred_target, 1'b0, c, hi)) begin
        fail($sformatf("lane %0d pred_target %h", j, out_uop[j].pred_target));
      end
      if (!live[b].seen[k]) begin
        int latency;
        latency = int'(cycle - live[b].write_cycle[k]);
        if (latency < min_latency) min_latency = latency;
        live[b].seen[k] = 1'b1;
      end
      if (ready) begin
        live[b].delivered++;
        if (u.pc_bad) cnt_bad_pc++;
        if (u.op.npar > 2'd1) cnt_fused++;
      end
      k++;
    end
    if (ready) begin
      if (lanes > peak_lanes) peak_lanes = lanes;
      cnt_delivered += lanes;
      model_count -= lanes;
      last_progress = cycle;
      while (live.size() != 0 && live[0].delivered == live[0].length) void'(live.pop_front());
    end else begin
      cnt_backpressure++;
    end
  endtask

  // one clock: drive at the falling edge, check just before the rising edge
  task automatic step();
    knp_uop_t dec_group[UC_WIDTH];
    knp_uop_t uc_group[UC_WIDTH];
    logic [UC_WIDTH-1:0] dec_lanes_wide;
    logic d_valid;
    logic u_valid;
    int space;
    int w;
    knp_csr_t csr_now;
    logic [HI_W-1:0] hi_now;

    @(negedge clk);
    cycle++;
    if (cycle > CYCLE_LIMIT) $fatal(1, "FAIL watchdog: cycle limit");
    if (model_count != 0 && cycle - last_progress > STALL_LIMIT) begin
      $fatal(1, "FAIL watchdog: no delivery for %0d cycles with %0d queued", STALL_LIMIT,
             model_count);
    end

    fv_rst_n  = !(cycle < 3 || chance(1) && chance(5) || no_harness);
    fv_choice = 10'($urandom);
    fv_size   = 9'($urandom);
    fv_dist   = knp_ftq_ptr_t'($urandom % 8);
    fv_squash = knp_flush_t'($bits(knp_flush_t)'($urandom));
    fv_final  = knp_ftq_ptr_t'($urandom);

    // reset in mid-traffic
    if (reset_left == 0 && allow_reset && chance(p_reset)) begin
      reset_left = pick(1, 4);
      cnt_reset++;
    end
    if (reset_left != 0) begin
      rst_n = 1'b0;
      dec_valid = chance(50);
      uc_valid = chance(50);
      flush = '0;
      ready = chance(50);
      #1;
      if (out_valid || dec_ready || uc_ready) fail("handshake offered during reset");
      model_reset();
      reset_left--;
      last_progress = cycle;
      trim_valid = 1'b0;
      trim_armed = 1'b0;
      trim_next = 1'b0;
      trim_fail_due = 1'b0;

      // offer a block in the first cycle out of reset
      if (reset_left == 0 && p_create != 0) begin
        create_block(pick(min_length, max_length), chance(p_uc) ? UC : DEC);
        first_after_reset = 1'b1;
      end
      return;
    end
    rst_n = 1'b1;

    trim_valid = 1'b0;
    trim = knp_trim_t'($bits(knp_trim_t)'({$urandom, $urandom, $urandom}));
    trim_armed = 1'b0;
    if (trim_next) begin
      choose_trim();
    end else begin
      choose_flush();

      // the youngest block becomes final and the cache offers it whole, as in its s3 cycle
      if (!flush.valid && chance(
              p_trim
          ) && uc_items.size() != 0 && uc_items[0].progress == 0 &&
              uc_items[0].ptr == write_ptr - 1'b1) begin
        trim_armed = 1'b1;
        final_r = write_ptr;
      end
    end
    trim_next = 1'b0;
    final_ptr = final_r;
    dut_final_ptr = (flush.valid && flush.all) ? knp_ftq_ptr_t'($urandom) : final_r;
    ready = chance(p_ready);
    csr_now = csr;
    hi_now = pc_hi;

    drive_stream(DEC, dec_items, d_valid, dec_lanes_wide, dec_group, dec_last, dec_size);
    drive_stream(UC, uc_items, u_valid, uc_lane_valid, uc_group, uc_last, uc_size);
    dec_valid = d_valid;
    uc_valid = u_valid;
    dec_lane_valid = dec_lanes_wide[DEC_WIDTH-1:0];
    for (int k = 0; k < DEC_WIDTH; k++) dec_uop[k] = dec_group[k];
    for (int k = 0; k < UC_WIDTH; k++) uc_uop[k] = uc_group[k];

    #1;
    if (fv_rst_n && u_fv.out_valid && fv_choice[8]) cnt_fv_deliver++;
    if (int'(count) != model_count) fail($sformatf("count %0d, model %0d", count, model_count));
    space = UQ_DEPTH - model_count;
    if (trim_fail != trim_fail_due)
      fail($sformatf("trim refusal %0b, expected %0b", trim_fail, trim_fail_due));
    trim_fail_due = 1'b0;
    if (trim_valid) begin
      apply_trim();
      trim_fail_due = !trim_apply;
      for (int j = 0; j < OUT_WIDTH; j++) begin
        if (out_lane_valid[j] && out_uop[j].ftq_idx == trim_block[FTQ_IDX_W-1:0]) begin
          cnt_trim_shown++;
          break;
        end
      end
    end

    check_output(csr_now, hi_now);
    if (first_after_reset && ((dec_valid && dec_ready) || (uc_valid && uc_ready))) begin
      cnt_after_reset++;
    end
    first_after_reset = 1'b0;
    // both streams see the queue state of this cycle
    w = writing_block();
    if (trim_armed && uc_valid && uc_ready && w >= 0 && live[w].ptr == uc_items[0].ptr &&
        uc_size == uc_items[0].length && chance(
            90
        )) begin
      trim_next  = 1'b1;
      trim_block = uc_items[0].ptr;
    end
    stream_accept(UC, uc_items, uc_valid, uc_ready, uc_size, space, w);
    stream_accept(DEC, dec_items, dec_valid, dec_ready, dec_size, space, w);
    if (flush.valid) apply_flush();

    // csr and pc_hi move only with a back-end redirect
    if (flush.valid && flush.all && chance(50)) begin
      csr.priv = chance(50) ? PRIV_M : (chance(50) ? PRIV_S : PRIV_U);
      csr.satp_mode = chance(30) ? SATP_BARE : (chance(50) ? SATP_SV39 : SATP_SV48);
      pc_hi = 16'($urandom);
      if (csr.satp_mode != SATP_BARE && csr.priv != PRIV_M) cnt_paged++;
    end

    if (!flush.valid && final_r != write_ptr && chance(p_final)) final_r = final_r + 1'b1;
    if (!flush.valid && chance(
            p_create
        ) && int'(knp_ftq_ptr_t'(write_ptr - window_base())) < WINDOW) begin
      create_block(pick(min_length, max_length), chance(p_uc) ? UC : DEC);
    end
  endtask

  // step() has one call site, so Verilator does not inline it at every wait below
  task automatic next_cycle();
    @(posedge clk);
  endtask

  task automatic drain();
    longint start;
    allow_flush = 1'b0;
    allow_reset = 1'b0;
    p_create = 0;
    p_valid = 100;
    p_ready = 100;
    p_final = 100;
    start = cycle;
    while (live.size() != 0 || dec_items.size() != 0 || uc_items.size() != 0) begin
      next_cycle();
      if (cycle - start > 2000) begin
        $fatal(1, "FAIL drain: %0d blocks left", live.size());
      end
    end
    repeat (4) next_cycle();
    if (out_valid || count != 0) fail("queue not empty after drain");
  endtask

  task automatic start_phase();
    reset_left = 2;
    while (reset_left != 0) next_cycle();
  endtask

  initial begin
    forever step();
  end

  initial begin
    longint start;
    int delivered_before;
    real rate;

    no_harness = $test$plusargs("no_harness");
    first_after_reset = 1'b0;
    cnt_after_reset = 0;
    rst_n = 1'b0;
    fv_rst_n = 1'b0;
    dec_valid = 1'b0;
    uc_valid = 1'b0;
    dec_lane_valid = '0;
    uc_lane_valid = '0;
    dec_uop = '0;
    uc_uop = '0;
    dec_last = 1'b0;
    uc_last = 1'b0;
    flush = '0;
    final_ptr = '0;
    dut_final_ptr = '0;
    ready = 1'b0;
    csr = '0;
    csr.priv = PRIV_M;
    pc_hi = 16'hffff;
    cycle = 0;
    cnt_fused = 0;
    last_progress = 0;
    errors = 0;
    reset_left = 0;
    min_latency = 1000;
    last_stream = DEC;
    peak_lanes = 0;
    model_reset();
    allow_flush = 1'b0;
    allow_reset = 1'b0;
    p_valid = 0;
    p_create = 0;
    p_reset = 0;
    p_trim = 0;
    p_branch = 0;
    trim_valid = 1'b0;
    trim = '0;
    trim_armed = 1'b0;
    trim_next = 1'b0;
    trim_fail_due = 1'b0;
    cnt_trim_applied = 0;
    cnt_trim_cut = 0;
    cnt_trim_refused = 0;
    cnt_trim_shown = 0;
    cnt_trim_not_taken = 0;

    // random traffic in several mixes
    for (int mix = 0; mix < 6; mix++) begin
      p_valid = (mix == 0) ? 100 : pick(40, 95);
      p_ready = (mix == 1) ? 100 : pick(20, 95);
      p_create = pick(20, 90);
      p_final = pick(10, 90);
      p_flush = (mix == 2) ? 0 : pick(1, 6);
      p_uc = (mix == 3) ? 0 : pick(20, 80);
      p_reset = 0;
      p_stale = 30;
      p_full_group = pick(0, 60);
      p_trim = (mix == 3) ? 0 : pick(5, 30);
      p_branch = 30;
      min_length = 1;
      max_length = MAX_BLOCK;
      allow_flush = 1'b1;
      allow_reset = (mix >= 4);
      p_reset = allow_reset ? 1 : 0;
      start_phase();
      repeat (RANDOM_CYCLES / 6) next_cycle();
      drain();
    end
    p_trim = 0;

    // throughput from the micro-op cache stream
    p_valid = 100;
    p_ready = 100;
    p_create = 100;
    p_final = 100;
    p_flush = 0;
    p_uc = 100;
    p_full_group = 100;
    min_length = MAX_BLOCK;
    max_length = MAX_BLOCK;
    allow_flush = 1'b0;
    allow_reset = 1'b0;
    start_phase();
    peak_lanes = 0;
    repeat (200) next_cycle();
    delivered_before = cnt_delivered;
    start = cycle;
    repeat (2000) next_cycle();
    rate = real'(cnt_delivered - delivered_before) / real'(cycle - start);
    $display(
        "measure: micro-op cache stream, 16 micro-op blocks: %0.3f micro-ops per cycle, peak %0d",
        rate, peak_lanes);
    if (peak_lanes != OUT_WIDTH) fail($sformatf("peak %0d below %0d", peak_lanes, OUT_WIDTH));
    if (rate < 7.99) fail($sformatf("sustained rate %0.3f below 8", rate));
    drain();

    // throughput from the decoder stream
    p_uc = 0;
    p_create = 100;
    min_length = 12;
    max_length = 12;
    start_phase();
    repeat (200) next_cycle();
    delivered_before = cnt_delivered;
    start = cycle;
    repeat (2000) next_cycle();
    rate = real'(cnt_delivered - delivered_before) / real'(cycle - start);
    $display("measure: decoder stream, 12 micro-op blocks: %0.3f micro-ops per cycle", rate);
    if (rate < 5.99) fail($sformatf("decoder rate %0.3f below 6", rate));
    drain();

    // write-to-output latency into an empty queue
    for (int stream = 0; stream < 2; stream++) begin
      int delivered_start;
      start_phase();
      min_latency = 1000;
      p_create = 0;
      p_valid = 100;
      create_block(3, stream);
      final_r = write_ptr;
      delivered_start = cnt_delivered;
      repeat (4) next_cycle();
      $display("measure: %s stream write to output: %0d cycle(s)", (stream == UC) ? "uc" : "dec",
               min_latency);
      if (min_latency != 1 || cnt_delivered - delivered_start != 3)
        fail("write-to-output latency not 1");
      drain();
    end

    $display("coverage: written %0d delivered %0d, flushes all %0d override %0d inclusive %0d",
             cnt_written, cnt_delivered, cnt_flush_all, cnt_flush_override, cnt_flush_inclusive);
    $display("coverage: younger waits %0d, stale drops %0d, stream switches %0d, resets %0d",
             cnt_wait_younger, cnt_stale_drop, cnt_switch, cnt_reset);
    $display("coverage: groups taken in the first cycle after reset %0d", cnt_after_reset);
    $display("coverage: bad pc %0d, paged csr %0d, backpressure %0d, harness deliveries %0d",
             cnt_bad_pc, cnt_paged, cnt_backpressure, cnt_fv_deliver);
    $display("coverage: micro-ops of three or four parcels %0d", cnt_fused);
    $display(
        "coverage: trims applied %0d (%0d hiding lanes, %0d not taken), refused %0d, shown in their cycle %0d",
        cnt_trim_applied, cnt_trim_cut, cnt_trim_not_taken, cnt_trim_refused, cnt_trim_shown);
    if (no_harness) $display("the formal harness was held in reset");
    if (cnt_flush_all == 0 || cnt_flush_override == 0 || cnt_flush_inclusive == 0 ||
        cnt_wait_younger == 0 || cnt_stale_drop == 0 || cnt_switch == 0 || cnt_reset == 0 || cnt_after_reset == 0 ||
        cnt_bad_pc == 0 || cnt_fused == 0 || cnt_paged == 0 || cnt_backpressure == 0 || (cnt_fv_deliver == 0 && !no_harness) ||
        cnt_trim_cut == 0 || cnt_trim_not_taken == 0 || cnt_trim_refused == 0 || cnt_trim_shown == 0) begin
      fail("a stimulus class was never exercised");
    end
    if (errors != 0) $fatal(1, "FAIL %0d errors", errors);
    $display("PASS uq: %0d cycles", cycle);
    $finish;
  end

endmodule
