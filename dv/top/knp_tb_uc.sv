module knp_tb_uc
  import knp_pkg::*;
  import knp_uop_pkg::*;
  import knp_ref_pkg::*;
  import knp_tb_pkg::*;
(
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_line_wr_valid,
    input knp_uc_line_t                      i_line_wr,
    input logic                              i_blk_fire,
    input knp_fetch_blk_t                    i_blk,
    input logic                              i_uc_fire,
    input logic             [  UC_WIDTH-1:0] i_uc_lane_valid,
    input knp_uop_t         [  UC_WIDTH-1:0] i_uc_uop,
    input logic                              i_dec_fire,
    input logic                              i_dec_last,
    input logic             [ DEC_WIDTH-1:0] i_dec_lane_valid,
    input knp_uop_t         [ DEC_WIDTH-1:0] i_dec_uop,
    input knp_flush_t                        i_dec_flush,
    input logic                              i_pd_valid,
    input knp_pd_redirect_t                  i_pd,
    input logic                              i_evict_valid,
    input logic             [           7:0] i_evict_set,
    input logic             [           1:0] i_evict_way,
    input logic                              i_redirect_valid,
    input knp_redirect_t                     i_redirect,
    input logic             [           7:0] i_redirect_gap,
    input knp_csr_t                          i_csr,
    input logic                              i_uop_valid,
    input logic             [ OUT_WIDTH-1:0] i_uop_lane_valid,
    input knp_uop_out_t     [ OUT_WIDTH-1:0] i_uop,
    input logic                              i_uop_ready,
    input logic                              i_apb_psel,
    input logic                              i_apb_penable,
    input logic                              i_apb_pwrite,
    input logic             [APB_ADDR_W-1:0] i_apb_paddr,
    input logic             [APB_DATA_W-1:0] i_apb_pwdata,
    input logic                              i_apb_pready,
    input logic                              i_apb_pslverr
);

  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;
  localparam int unsigned WINDOW_W = VA_W - 5;
  // FLUSH.IC clears this cache too, which stays inclusive of the I-cache
  localparam logic [APB_ADDR_W-1:0] REG_FLUSH = 12'h008;

  // A lookup made before an eviction or an APB flush may still reach the output. Its group
  // can wait in C2 and C3 for as long as older decoder blocks take, so the bound is counted
  // from the group's own exit from the cache: the block's groups sit in the queue or its
  // output register behind at most this many micro-ops.
  localparam longint unsigned QUEUE_UOPS = UQ_DEPTH + OUT_WIDTH + UC_WIDTH;

  // At the cache's own output only the groups in C2 and C3, and one more for a lookup in the
  // cycle of the event, can have been looked up before it.
  localparam longint unsigned PAST_LOOKUP_GROUPS = 3;
  localparam longint unsigned REDIRECT_GRACE_CYCLES = 2;

  // Lookups are disabled for the whole sweep, so a second fence this close always restarts it.
  localparam longint unsigned SWEEP_MERGE_CYCLES = 62;
  localparam int unsigned FENCE_BUILD_CYCLES = 24;
  localparam int unsigned RECORDS_KEPT = 96;
  // a line write may wait for a free c2 for as long as fetch keeps it busy, which the micro-op
  // cache's specification does not bound, so a decoded block stays a candidate this long
  localparam longint unsigned RECORD_AGE_CYCLES = 4096;

  // cache geometry, for the ways a line takes in its set
  localparam int unsigned UC_SETS = 64;
  localparam int unsigned UC_WAYS = 8;
  localparam int unsigned UC_SLOTS = 8;
  localparam int unsigned UC_SET_W = $clog2(UC_SETS);
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam int unsigned CTRL_UC_EN = 5;

  // A sweep lasts 64 cycles and pauses only while C2 holds array data, which the
  // fence's own redirect clears, so lookups this long after the fence are enabled again.
  localparam longint unsigned SWEEP_DONE_CYCLES = 96;

  typedef logic [WINDOW_W-1:0] knp_tb_window_t;

  // one written line and the cycles in which lookups may hit it
  typedef struct {
    knp_uc_line_t    line;
    longint unsigned written_at;
    longint unsigned invalid_at;
    logic            async_invalid;
    longint unsigned groups_at_invalid;
    logic [7:0]      set;
    logic [1:0]      way;
    logic            spill;
    logic [7:0]      spill_set;
    logic [1:0]      spill_way;
    int unsigned     ways;
    logic            crowded;
  } knp_tb_version_t;

  // a block at the aligner input, the source of a line build
  typedef struct {
    knp_ftq_ptr_t    ptr;
    knp_vaddr_t      start;
    logic [1:0][1:0] way;
    longint unsigned fetched_at;
    longint unsigned decoded_at;
    knp_vaddr_t      last_pc;
    logic            decoding;
    longint unsigned flushed_at;
    logic [1:0]      built;
  } knp_tb_record_t;

  // an invalidating event, for the cancelled-build check
  typedef struct {
    longint unsigned at;
    string           cause;
    logic            any_line;
    int unsigned     grace;
    logic [7:0]      set;
    logic [1:0]      way;
  } knp_tb_event_t;

  knp_tb_version_t versions[$];
  int unsigned by_window[knp_tb_window_t][$];
  knp_tb_record_t records[$];
  knp_tb_event_t inval_events[$];
  logic [7:0] fence_image[MEM_MAX_BYTES];
  logic [7:0] sfence_image[MEM_MAX_BYTES];

  // lookup bounds and tag state
  longint unsigned lookup_floor;
  longint unsigned uops_taken;
  longint unsigned uc_groups;
  longint unsigned uops_at_group[longint unsigned];
  longint unsigned block_group[FTQ_DEPTH];
  longint unsigned block_group_uops[FTQ_DEPTH];
  knp_ftq_ptr_t last_group_ptr;
  logic group_seen;
  knp_csr_t csr_now;
  knp_csr_t csr_prev;
  longint unsigned csr_changed_at;
  logic snapshot_due;
  logic snapshot_taken;
  logic tables_due;

  // sfence sweep
  logic sweep_open;
  longint unsigned sweep_start;
  logic sweep_all;
  logic [ASID_W-1:0] sweep_asid;

  // block being checked at the output
  logic out_open;
  knp_ftq_idx_t out_idx;
  logic out_src_uc;
  logic out_window_open;
  knp_tb_window_t out_window;
  int unsigned out_slot;
  int unsigned out_candidates[$];

  // whole block seen at the output, for the hit check after an sfence.vma for one asid
  knp_vaddr_t out_start;
  knp_uop_out_t out_last;
  logic out_single_window;
  logic out_fault;
  longint unsigned out_lookup_after;
  longint unsigned out_first_at;
  longint unsigned idx_out_at[FTQ_DEPTH];
  longint unsigned idx_override_at[FTQ_DEPTH];

  // the latest sfence.vma that named one asid, and the lines it spared
  logic asid_fence_open;
  logic [ASID_W-1:0] fenced_asid;
  longint unsigned asid_fence_at;
  logic uc_en_cleared;

  // counts
  longint unsigned lines_written;
  longint unsigned lines_stale;
  longint unsigned lines_old_tables;
  longint unsigned lines_flushed_on_write;
  longint unsigned uc_uops_checked;
  longint unsigned uc_block_straddlers;
  longint unsigned uc_blocks;
  longint unsigned dec_uops;
  longint unsigned fence_i_invalidated;
  longint unsigned sfence_invalidated;
  longint unsigned evict_invalidated;
  longint unsigned flush_invalidated;
  longint unsigned replaced;
  longint unsigned apb_uc_flushes;
  longint unsigned sfence_merges;
  longint unsigned fences_during_build;
  longint unsigned redirects_on_build;
  longint unsigned older_on_build;
  longint unsigned writes_on_squash;
  longint unsigned build_latency_min;
  longint unsigned build_latency_max;
  longint unsigned build_latency_count;
  longint unsigned build_latency_seen[longint unsigned];
  longint unsigned kept_asid_hits;
  longint unsigned fenced_asid_misses;
  longint unsigned overridden_blocks;
  longint unsigned rewritten_uops;
  logic rewritten_window[knp_tb_window_t];
  logic uc_off;
  longint unsigned probe_drop_at;
  logic probe_keep_on_flush;
  logic [63:0] ctrl;

  initial begin
    lookup_floor = 0;
    uops_taken = 0;
    uc_groups = 0;
    group_seen = 1'b0;
    csr_now = '0;
    csr_prev = '0;
    csr_changed_at = 0;
    snapshot_due = 1'b1;
    snapshot_taken = 1'b0;
    tables_due = 1'b1;
    sweep_open = 1'b0;
    out_open = 1'b0;
    lines_written = 0;
    lines_stale = 0;
    lines_old_tables = 0;
    lines_flushed_on_write = 0;
    uc_uops_checked = 0;
    uc_block_straddlers = 0;
    uc_blocks = 0;
    dec_uops = 0;
    fence_i_invalidated = 0;
    sfence_invalidated = 0;
    evict_invalidated = 0;
    flush_invalidated = 0;
    replaced = 0;
    apb_uc_flushes = 0;
    sfence_merges = 0;
    fences_during_build = 0;
    redirects_on_build = 0;
    older_on_build = 0;
    writes_on_squash = 0;
    build_latency_min = NEVER;
    build_latency_max = 0;
    build_latency_count = 0;
    kept_asid_hits = 0;
    fenced_asid_misses = 0;
    overridden_blocks = 0;
    rewritten_uops = 0;
    asid_fence_open = 1'b0;
    uc_en_cleared = 1'b0;
    foreach (idx_out_at[k]) idx_out_at[k] = 0;
    foreach (idx_override_at[k]) idx_override_at[k] = NEVER;
    ctrl = plusarg_hex("apb_ctrl", 64'h7f);
    uc_off = !ctrl[5];
    probe_drop_at = plusarg_num("uc_probe_drop_at", 0);
    probe_keep_on_flush = $test$plusargs("uc_probe_keep_on_flush");
  end

  // memory as fetch sees it
  // pages outside the image have no copy from before the last fence
  function automatic logic [7:0] image_byte(logic [63:0] pa, logic old);
    if (in_extra(pa)) return mem_byte(pa);
    if (!in_image(pa)) return 8'h00;
    return old ? fence_image[int'(pa-MEM_BASE)] : mem[int'(pa-MEM_BASE)];
  endfunction

  function automatic logic translated(knp_csr_t c);
    return c.priv != PRIV_M && c.satp_mode != SATP_BARE;
  endfunction

  function automatic logic [63:0] pte_read(logic [63:0] pa, logic old_tables);
    logic [63:0] pte;
    if (!old_tables || in_extra(pa)) return mem_read8(pa);
    for (int k = 0; k < 8; k++)
    pte[8*k+:8] = in_image(pa + 64'(k)) ? sfence_image[int'(pa+64'(k)-MEM_BASE)] : 8'h00;
    return pte;
  endfunction

  // Sv39 and Sv48 walk of the image, or of its tables as of the latest sfence.vma, 0 on a fault
  function automatic logic va_to_pa(knp_vaddr_t va, knp_csr_t c, logic old_tables,
                                    output logic [63:0] pa);
    logic [63:0] table_addr;
    logic [63:0] pte;
    logic [8:0] vpn[4];
    int levels;
    pa = 64'(va);
    if (!translated(c)) return 1'b1;
    levels = (c.satp_mode == SATP_SV48) ? 4 : 3;
    for (int k = 0; k < 4; k++) vpn[k] = va[12+9*k+:9];
    table_addr = 64'(c.satp_ppn) << 12;
    for (int level = levels - 1; level >= 0; level--) begin
      pte = pte_read(table_addr + 64'(vpn[level]) * 8, old_tables);
      if (!pte[0]) return 1'b0;
      if (pte[1] || pte[3]) begin
        logic [63:0] ppn;
        ppn = {20'd0, pte[53:10]};
        for (int k = 0; k < level; k++) ppn[9*k+:9] = vpn[k];
        pa = {ppn[51:0], va[11:0]};
        return 1'b1;
      end
      table_addr = {8'd0, pte[53:10], 12'd0};
    end
    return 1'b0;
  endfunction

  // The spill parcel of the last window below 2^48 untranslated, or of the last window of the
  // lower half in Sv39 or Sv48, lies outside the address space and has no contents.
  function automatic logic spill_outside(knp_tb_window_t window, knp_csr_t c);
    knp_vaddr_t start;
    knp_vaddr_t next;
    int top;
    start = {window, 5'd0};
    next  = start + knp_vaddr_t'(WINDOW_BYTES);
    if (!translated(c)) return next < start;
    top = (c.satp_mode == SATP_SV48) ? VA_W - 1 : 38;
    return !start[top] && next[top];
  endfunction

  // the window's parcels and the straddler's spill parcel as fetch sees them
  function automatic logic window_parcels(knp_tb_window_t window, int last, logic old,
                                          logic old_tables, knp_csr_t c,
                                          output logic [WINDOW_PARCELS:0][15:0] parcels);
    parcels = '0;
    for (int parcel = 0; parcel <= WINDOW_PARCELS; parcel++) begin
      knp_vaddr_t va;
      logic [63:0] pa;
      logic outside;
      va = {window, 5'd0} + knp_vaddr_t'(2 * parcel);
      outside = parcel == WINDOW_PARCELS && spill_outside(window, c);
      if (outside || !va_to_pa(va, c, old_tables, pa)) begin
        if (parcel <= last) return 1'b0;
        continue;
      end
      parcels[parcel] = {image_byte(pa + 1, old), image_byte(pa, old)};
    end
    return 1'b1;
  endfunction

  function automatic logic expand_line(knp_tb_window_t window, int entry, int last, logic old,
                                       logic old_tables, knp_csr_t c, output knp_uc_line_t line,
                                       output string why);
    logic [WINDOW_PARCELS:0][15:0] parcels;
    line = '0;
    if (!window_parcels(window, last, old, old_tables, c, parcels)) begin
      why = "the window does not translate";
      return 1'b0;
    end
    if (!ref_uc_line(parcels, entry, last, line, why)) return 1'b0;
    line.window = window;
    return 1'b1;
  endfunction

  function automatic string line_text(knp_uc_line_t l);
    string s;
    s = $sformatf(
        "window %h entry %0d last %0d straddle %0d asid %h priv %0d mode %0d count %0d",
        {
          l.window, 5'd0
        },
        l.entry,
        l.last,
        l.straddle,
        l.asid,
        l.priv,
        l.mode,
        l.count
    );
    for (int k = 0; k < int'(l.count) && k < WINDOW_PARCELS; k++)
    s = {
      s,
      $sformatf(
          "\n    [%0d] %0d-%0d cls %0d op %0d imm %h fuse %0d npar %0d",
          k,
          l.uop[k].first,
          l.uop[k].last,
          l.uop[k].op.cls,
          l.uop[k].op.op,
          l.uop[k].op.imm,
          l.uop[k].op.fuse,
          l.uop[k].op.npar
      )
    };
    return s;
  endfunction

  function automatic logic same_contents(knp_uc_line_t a, knp_uc_line_t b);
    if (a.window != b.window || a.entry != b.entry || a.last != b.last) return 1'b0;
    if (a.straddle != b.straddle || a.count != b.count) return 1'b0;
    for (int k = 0; k < int'(a.count) && k < WINDOW_PARCELS; k++)
    if (a.uop[k] != b.uop[k]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic tag_matches(knp_uc_line_t l, knp_csr_t c);
    return l.asid == c.asid && l.priv == c.priv && l.mode == c.satp_mode;
  endfunction

  function automatic knp_tb_window_t window_of(logic [63:0] va);
    return va[VA_W-1:5];
  endfunction

  // Decoded blocks whose build may have written the line, oldest first. A block that starts
  // in the previous window counts only when its decoded micro-ops reach this window.
  function automatic void find_records(knp_uc_line_t l, output int unsigned found[$]);
    found = {};
    foreach (records[k]) begin
      knp_tb_window_t first_window;
      if (records[k].decoded_at == NEVER || records[k].decoded_at >= cycle) continue;
      if (records[k].decoded_at + RECORD_AGE_CYCLES < cycle) continue;
      first_window = window_of(64'(records[k].start));
      if (first_window == l.window && records[k].start[4:1] == l.entry && !records[k].built[0])
        found.push_back(k);
      else if (first_window + 1'b1 == l.window && l.entry <= 4'd1 && !records[k].built[1]
               && window_of(
              64'(records[k].last_pc)
          ) == l.window)
        found.push_back(k);
    end
  endfunction

  task automatic invalidate(int unsigned k, longint unsigned at, logic async);
    versions[k].invalid_at = at;
    versions[k].async_invalid = async;
    versions[k].groups_at_invalid = uc_groups;
  endtask

  task automatic invalidate_all(longint unsigned at, logic async, ref longint unsigned count);
    foreach (versions[k]) begin
      if (versions[k].invalid_at != NEVER) continue;
      invalidate(k, at, async);
      count++;
    end
  endtask

  // line write: contents from the image, tag from the csr state, source from the aligner
  task automatic line_written(knp_uc_line_t l);
    knp_uc_line_t expected;
    knp_tb_version_t v;
    string why;
    string why_old;
    logic ok;
    logic tag_ok;
    knp_csr_t tag_csr;
    int r;
    int unsigned found[$];
    logic squashed;
    logic [63:0] line_va;
    logic [63:0] spill_va;

    lines_written++;
    tag_csr = csr_now;
    tag_ok  = tag_matches(l, csr_now) || tag_matches(l, csr_prev);
    if (!tag_matches(l, csr_now)) tag_csr = csr_prev;
    if (!tag_ok)
      tb_fail($sformatf(
              "micro-op cache line tagged asid %h priv %0d mode %0d, fetch ran with asid %h priv %0d mode %0d: %s",
              l.asid,
              l.priv,
              l.mode,
              csr_now.asid,
              csr_now.priv,
              csr_now.satp_mode,
              line_text(
                  l
              )
              ));

    // stores since the last fence.i may or may not be seen by fetch, and page-table stores
    // since the last sfence.vma may or may not be seen by translation
    ok = expand_line(l.window, int'(l.entry), int'(l.last), 1'b0, 1'b0, tag_csr, expected, why);
    if (!(ok && same_contents(expected, l))) begin
      knp_uc_line_t stale;
      logic stale_ok;
      stale_ok = 1'b0;
      for (int old_tables = 0; old_tables < 2 && !stale_ok; old_tables++) begin
        for (int old = 0; old < 2 && !stale_ok; old++) begin
          if (old == 0 && old_tables == 0) continue;
          if (expand_line(
                  l.window,
                  int'(l.entry),
                  int'(l.last),
                  1'(old),
                  1'(old_tables),
                  tag_csr,
                  stale,
                  why_old
              ) && same_contents(
                  stale, l
              )) begin
            stale_ok = 1'b1;
            if (old != 0) lines_stale++;
            if (old_tables != 0) lines_old_tables++;
          end
        end
      end
      if (!stale_ok && !ok) begin
        tb_fail($sformatf(
                "micro-op cache line cannot be built from the image (%s): %s", why, line_text(l)));
      end else if (!stale_ok) begin
        tb_fail($sformatf(
                "micro-op cache line differs from the model\n  written  %s\n  expected %s",
                line_text(
                    l
                ),
                line_text(
                    expected
                )
                ));
      end
    end

    // The newest candidate gives the i-cache ways and the shortest window for the
    // cancelled-build check, so a guess never makes that check stricter.
    find_records(l, found);
    if (found.size() == 0) begin
      tb_fail($sformatf(
              "micro-op cache line written with no decoded block at the aligner for it: %s",
              line_text(
                  l
              )
              ));
    end
    r = int'(found[$]);
    line_va = {l.window, 5'd0};
    v.line = l;
    v.written_at = cycle;
    v.invalid_at = NEVER;
    v.async_invalid = 1'b0;
    v.groups_at_invalid = 0;
    v.set = line_va[13:6];
    v.way = (line_va[VA_W-1:6] == 64'(records[r].start) >> 6) ? records[r].way[0] : records[r].way[1];
    spill_va = line_va + 64'(WINDOW_BYTES);
    v.spill = l.straddle && spill_va[VA_W-1:6] != line_va[VA_W-1:6];
    v.spill_set = spill_va[13:6];
    v.spill_way = records[r].way[1];
    v.ways = line_ways(l);
    v.crowded = 1'b0;
    // the line after the block's first wraps at the top of the 48-bit space
    if (v.spill && spill_va[VA_W-1:6] != (VA_W - 6)'((64'(records[r].start) >> 6) + 1))
      tb_fail($sformatf("straddling line beyond its block's two i-cache lines: %s", line_text(l)));

    // a squashed block is never built, so some candidate must have survived
    squashed = 1'b1;
    foreach (found[n]) if (records[found[n]].flushed_at >= cycle) squashed = 1'b0;
    if (squashed)
      tb_fail($sformatf(
              "micro-op cache line written in cycle %0d, every block that could have built it was squashed (block %0d in cycle %0d): %s",
              cycle,
              records[r].ptr,
              records[r].flushed_at,
              line_text(
                  l
              )
              ));
    foreach (found[n]) if (records[found[n]].flushed_at == cycle) writes_on_squash++;

    // a build must not survive an invalidation after its block was fetched
    foreach (inval_events[k]) begin
      knp_tb_event_t e;
      logic hits;
      e = inval_events[k];
      hits = e.any_line || (e.set == v.set && e.way == v.way)
          || (v.spill && e.set == v.spill_set && e.way == v.spill_way);
      if (hits && e.at >= records[r].fetched_at && e.at + e.grace < cycle)
        tb_fail($sformatf(
                "micro-op cache line written in cycle %0d from a block fetched in cycle %0d, after %s in cycle %0d: %s",
                cycle,
                records[r].fetched_at,
                e.cause,
                e.at,
                line_text(
                    l
                )
                ));
    end
    if (window_of(64'(records[r].start)) == l.window) records[r].built[0] = 1'b1;
    else records[r].built[1] = 1'b1;
    if (cycle - records[r].decoded_at < build_latency_min)
      build_latency_min = cycle - records[r].decoded_at;
    if (cycle - records[r].decoded_at > build_latency_max)
      build_latency_max = cycle - records[r].decoded_at;
    build_latency_count++;
    if (build_latency_seen.exists(cycle - records[r].decoded_at))
      build_latency_seen[cycle-records[r].decoded_at]++;
    else build_latency_seen[cycle-records[r].decoded_at] = 1;

    // a write frees the lines of its set with the same entry and window bits VA[16:11]
    foreach (versions[k]) begin
      if (versions[k].invalid_at != NEVER || versions[k].line.entry != l.entry) continue;
      if (versions[k].line.window[11:0] != l.window[11:0]) continue;
      invalidate(k, cycle, 1'b1);
      replaced++;
    end

    // an apb flush completes in the cycle after its write and takes this line with it
    versions.push_back(v);
    by_window[l.window].push_back(versions.size() - 1);
    crowd_check(l.window);
    foreach (inval_events[k]) begin
      if (inval_events[k].cause == "an apb flush" && inval_events[k].at + 1 >= cycle) begin
        invalidate(versions.size() - 1, cycle, 1'b1);
        lines_flushed_on_write++;
      end
    end
  endtask

  // one way per UC_SLOTS slots, a long immediate or a fused pair taking two
  function automatic int unsigned line_ways(knp_uc_line_t l);
    int unsigned slots;
    slots = 0;
    for (int k = 0; k < int'(l.count) && k < WINDOW_PARCELS; k++)
    slots += imm_is_short(l.uop[k].op) ? 1 : 2;
    return (slots + UC_SLOTS - 1) / UC_SLOTS;
  endfunction

  // Free and invalid ways are taken first, so a line can only have been replaced
  // when the valid lines of its set needed more ways than the set has.
  task automatic crowd_check(knp_tb_window_t window);
    int unsigned used;
    int unsigned in_set[$];
    used = 0;
    foreach (versions[k]) begin
      if (versions[k].invalid_at != NEVER) continue;
      if (versions[k].line.window[UC_SET_W-1:0] != window[UC_SET_W-1:0]) continue;
      in_set.push_back(k);
      used += versions[k].ways;
    end
    if (used > UC_WAYS) foreach (in_set[n]) versions[in_set[n]].crowded = 1'b1;
  endtask

  // the csr state a lookup for a micro-op taken now ran under
  function automatic knp_csr_t lookup_csr();
    return (cycle <= csr_changed_at) ? csr_prev : csr_now;
  endfunction

  // after an eviction or an apb flush, only a block whose first group left the cache while the
  // line was usable there, and is still within the queue, may carry its micro-ops
  function automatic logic version_usable(int unsigned k, knp_ftq_idx_t idx);
    knp_tb_version_t v;
    v = versions[k];
    if (v.written_at + 2 > cycle) return 1'b0;
    if (v.invalid_at <= lookup_floor) return 1'b0;
    if (v.invalid_at != NEVER && v.async_invalid &&
        (block_group[int'(idx)] >= v.groups_at_invalid + PAST_LOOKUP_GROUPS ||
         uops_taken - block_group_uops[int'(idx)] >= QUEUE_UOPS))
      return 1'b0;
    return tag_matches(v.line, lookup_csr());
  endfunction

  // a version that no group left with can no longer reach the output
  function automatic logic version_retired(int unsigned k);
    longint unsigned last_group;
    if (versions[k].invalid_at == NEVER) return 1'b0;
    if (versions[k].invalid_at <= lookup_floor) return 1'b1;
    if (!versions[k].async_invalid) return 1'b0;
    last_group = versions[k].groups_at_invalid + PAST_LOOKUP_GROUPS - 1;
    if (uc_groups <= last_group) return 1'b0;
    return uops_taken - uops_at_group[last_group] >= QUEUE_UOPS;
  endfunction

  function automatic string versions_text(knp_tb_window_t window);
    string s;
    s = "";
    if (!by_window.exists(window)) return " none";
    foreach (by_window[window][n]) begin
      knp_tb_version_t v;
      v = versions[by_window[window][n]];
      s = {
        s,
        $sformatf(
            "\n  written %0d, invalid from %0d%s: %s",
            v.written_at,
            v.invalid_at,
            v.async_invalid ? " (eviction or flush)" : "",
            line_text(
                v.line
            )
        )
      };
    end
    return s;
  endfunction

  // every micro-op cache micro-op must come from a line that a lookup could have hit
  task automatic check_uop(knp_uop_out_t u);
    knp_tb_window_t window;
    int unsigned parcel;
    int unsigned kept[$];

    if (!out_open || u.ftq_idx != out_idx) begin
      if (out_open && u.ftq_idx == knp_ftq_idx_t'(out_idx + 1'b1)) block_done();
      out_open = 1'b1;
      out_idx = u.ftq_idx;
      out_src_uc = u.src_uc;
      out_window_open = 1'b0;
      out_start = knp_vaddr_t'(u.pc);
      out_single_window = 1'b1;
      out_fault = 1'b0;
      out_lookup_after = lookup_floor;
      out_first_at = cycle;
      if (idx_out_at[int'(u.ftq_idx)] > out_lookup_after)
        out_lookup_after = idx_out_at[int'(u.ftq_idx)];
      if (u.src_uc) uc_blocks++;
    end else if (u.src_uc != out_src_uc) begin
      tb_fail($sformatf(
              "block %0d mixes micro-op cache and decoder micro-ops at pc %h", out_idx, u.pc));
    end
    out_last = u;
    idx_out_at[int'(u.ftq_idx)] = cycle;
    if (window_of(u.pc) != window_of(64'(out_start))) out_single_window = 1'b0;
    if (u.op.cls == CLS_FAULT) out_fault = 1'b1;
    if (u.src_uc && !translated(csr_now) && rewritten_window.exists(window_of(u.pc)))
      rewritten_uops++;
    if (!u.src_uc) begin
      dec_uops++;
      return;
    end
    if (uc_off)
      tb_fail($sformatf("micro-op from the micro-op cache at pc %h with UC_EN clear", u.pc));

    window = window_of(u.pc);
    parcel = int'(u.pc[4:1]);
    if (!out_window_open || window != out_window) begin
      out_window_open = 1'b1;
      out_window = window;
      out_slot = 0;
      out_candidates = {};
      if (by_window.exists(window))
        foreach (by_window[window][n]) begin
          int unsigned k;
          k = by_window[window][n];
          if (versions[k].line.entry == 4'(parcel) && version_usable(k, u.ftq_idx))
            out_candidates.push_back(k);
        end
    end

    foreach (out_candidates[n]) begin
      knp_uc_uop_t slot;
      int unsigned k;
      k = out_candidates[n];
      if (out_slot >= int'(versions[k].line.count)) continue;
      slot = versions[k].line.uop[out_slot];
      if (slot.op == u.op && int'(slot.first) == parcel
          && int'(slot.last) == int'(parcel) + int'(u.op.npar))
        kept.push_back(k);
    end
    if (kept.size() == 0)
      tb_fail($sformatf(
              "micro-op cache micro-op %0d of window %h (block %0d, pc %h, cls %0d op %0d imm %h npar %0d) has no valid line to come from; lookups after cycle %0d, lines of the window:%s",
              out_slot,
              {
                window, 5'd0
              },
              u.ftq_idx,
              u.pc,
              u.op.cls,
              u.op.op,
              u.op.imm,
              u.op.npar,
              lookup_floor,
              versions_text(
                  window
              )
              ));
    out_candidates = kept;
    out_slot++;
    uc_uops_checked++;
    if (u.ofs == knp_ofs_t'(WINDOW_PARCELS)) uc_block_straddlers++;
  endtask

  function automatic logic ends_with_cfi(knp_uc_line_t l, int unsigned end_parcel);
    if (int'(l.last) < int'(end_parcel)) return 1'b0;
    for (int k = 0; k < int'(l.count) && k < WINDOW_PARCELS; k++)
    if (int'(l.uop[k].last) == int'(end_parcel) &&
        (l.uop[k].op.cls == CLS_BRANCH || l.uop[k].op.cls == CLS_JUMP))
      return 1'b1;
    return 1'b0;
  endfunction

  // A block that lies in one window and is looked up predicted taken at a CFI hits exactly
  // when a valid line of its key reaches that CFI. After an sfence.vma for one asid, a line of another asid
  // written before the fence must therefore still hit, and a line of the fenced asid must
  // not. The block's lookup came after both the last redirect and the delivery of the
  // previous block with its FTQ index, whose entry had to be freed first.
  task automatic block_done();
    knp_tb_window_t window;
    int unsigned entry;
    int unsigned end_parcel;
    longint unsigned valid_until;
    longint unsigned override_at;
    logic spared;
    logic dropped;
    if (!asid_fence_open || uc_off || uc_en_cleared) return;
    if (!out_single_window || out_fault || !out_last.pred_taken) return;
    end_parcel = int'(out_last.pc[4:1]) + int'(out_last.op.npar);
    if (end_parcel >= WINDOW_PARCELS) return;
    if (out_lookup_after < asid_fence_at + SWEEP_DONE_CYCLES) return;
    if (out_lookup_after < csr_changed_at) return;

    // A block overridden at predecode was looked up with another predicted end, so its
    // delivered taken end says nothing about whether the lookup could hit.
    override_at = idx_override_at[int'(out_idx)];
    if (override_at != NEVER && override_at >= out_lookup_after) begin
      overridden_blocks++;
      if ($test$plusargs("uc_debug"))
        $display(
            "block %0d at %h: overridden in cycle %0d after its lookup, not judged",
            out_idx,
            out_start,
            override_at
        );
      return;
    end

    window = window_of(64'(out_start));
    entry = int'(out_start[4:1]);
    spared = 1'b0;
    dropped = 1'b0;

    // A missed block reached the aligner after its lookup, and the line that its own build
    // writes comes later still, so a line that was valid until then was valid at the lookup.
    valid_until = out_lookup_after;
    if (!out_src_uc) begin
      valid_until = out_first_at;
      foreach (records[k])
      if (records[k].ptr[FTQ_IDX_W-1:0] == out_idx && records[k].fetched_at >= out_lookup_after)
        valid_until = records[k].fetched_at;
    end
    if (by_window.exists(window))
      foreach (by_window[window][n]) begin
        knp_tb_version_t v;
        v = versions[by_window[window][n]];
        if (int'(v.line.entry) != entry || !tag_matches(v.line, csr_now)) continue;
        if (v.crowded || v.written_at >= asid_fence_at || !ends_with_cfi(v.line, end_parcel))
          continue;
        if (v.invalid_at > valid_until) spared = 1'b1;
        else if (v.invalid_at == asid_fence_at && v.line.asid == fenced_asid) dropped = 1'b1;
      end

    if ($test$plusargs("uc_debug"))
      $display(
          "block %0d at %h asid %h: end %0d, looked up after %0d until %0d, src_uc %0d, spared %0d, dropped %0d%s",
          out_idx,
          out_start,
          csr_now.asid,
          end_parcel,
          out_lookup_after,
          valid_until,
          out_src_uc,
          spared,
          dropped,
          versions_text(
              window
          )
      );
    if (csr_now.asid != fenced_asid && spared) begin
      if (!out_src_uc)
        tb_fail($sformatf(
                "block %0d at %h (asid %h) came from the decoder after an sfence.vma for asid %h in cycle %0d, but a line written before the fence still covers it; looked up after cycle %0d, lines of the window:%s",
                out_idx,
                out_start,
                csr_now.asid,
                fenced_asid,
                asid_fence_at,
                out_lookup_after,
                versions_text(
                    window
                )
                ));
      kept_asid_hits++;
    end
    if (csr_now.asid == fenced_asid && dropped && !spared && !out_src_uc) fenced_asid_misses++;
  endtask

  // A group leaving the cache was looked up at most a few groups ago, so asynchronous
  // invalidations are checked here with a far smaller allowance than at the queue output.
  // Redirects, with their invalidations and csr changes, get two cycles of grace, because
  // they are checked exactly there.
  function automatic logic usable_at_output(int unsigned k);
    knp_tb_version_t v;
    logic tag_ok;
    v = versions[k];
    tag_ok = tag_matches(v.line, csr_now) ||
        (cycle <= csr_changed_at + REDIRECT_GRACE_CYCLES && tag_matches(v.line, csr_prev));
    if (v.written_at + 2 > cycle || !tag_ok) return 1'b0;
    if (v.invalid_at == NEVER) return 1'b1;
    if (v.async_invalid) return uc_groups - v.groups_at_invalid < PAST_LOOKUP_GROUPS;
    return v.invalid_at + REDIRECT_GRACE_CYCLES >= cycle;
  endfunction

  task automatic check_group(logic [UC_WIDTH-1:0] lane_valid, knp_uop_t [UC_WIDTH-1:0] uops);
    knp_tb_window_t window;
    int unsigned slot;
    int unsigned candidates[$];
    logic open;
    knp_ftq_idx_t idx;
    open = 1'b0;
    for (int lane = 0; lane < UC_WIDTH; lane++) begin
      int unsigned kept[$];
      int unsigned parcel;
      if (!lane_valid[lane]) continue;
      parcel = int'(uops[lane].pc[4:1]);
      if (!open || window_of(64'(uops[lane].pc)) != window) begin
        open = 1'b1;
        window = window_of(64'(uops[lane].pc));
        slot = 0;
        candidates = {};
        if (by_window.exists(window))
          foreach (by_window[window][n])
          if (versions[by_window[window][n]].line.entry == 4'(parcel) && usable_at_output(
                  by_window[window][n]
              ))
            candidates.push_back(by_window[window][n]);
      end
      foreach (candidates[n]) begin
        knp_uc_uop_t line_slot;
        if (slot >= int'(versions[candidates[n]].line.count)) continue;
        line_slot = versions[candidates[n]].line.uop[slot];
        if (line_slot.op == uops[lane].op && int'(line_slot.first) == parcel
            && int'(line_slot.last) == int'(parcel) + int'(uops[lane].op.npar))
          kept.push_back(candidates[n]);
      end
      if (kept.size() == 0)
        tb_fail($sformatf(
                "micro-op cache group of block %0d: micro-op %0d of window %h (pc %h) has no line that a lookup %0d groups ago could have hit; lines of the window:%s",
                uops[lane].ptr,
                slot,
                {
                  window, 5'd0
                },
                uops[lane].pc,
                PAST_LOOKUP_GROUPS,
                versions_text(
                    window
                )
                ));
      candidates = kept;
      slot++;
    end

    // the groups of a block leave back to back, and a squash ends the block
    idx = uops[0].ptr[FTQ_IDX_W-1:0];
    if (!group_seen || uops[0].ptr != last_group_ptr) begin
      block_group[int'(idx)] = uc_groups;
      block_group_uops[int'(idx)] = uops_taken;
    end
    group_seen = 1'b1;
    last_group_ptr = uops[0].ptr;
    uops_at_group[uc_groups] = uops_taken;
    uc_groups++;
  endtask

  task automatic note_event(string cause, logic any_line, logic [7:0] set, logic [1:0] way,
                            int unsigned grace = 0);
    knp_tb_event_t e;
    e.at = cycle;
    e.grace = grace;
    e.cause = cause;
    e.any_line = any_line;
    e.set = set;
    e.way = way;
    inval_events.push_back(e);
    while (inval_events.size() > 256) void'(inval_events.pop_front());
  endtask

  task automatic sfence(knp_redirect_t r);
    logic all;
    logic [ASID_W-1:0] asid;
    all  = !r.asid_valid;
    asid = r.asid;
    if (sweep_open && cycle - sweep_start <= SWEEP_MERGE_CYCLES) begin
      if (sweep_all != all || sweep_asid != asid) sfence_merges++;
      if (!(!sweep_all && !all && sweep_asid == asid)) all = 1'b1;
    end
    sweep_open = 1'b1;
    sweep_start = cycle;
    sweep_all = all;
    sweep_asid = asid;
    asid_fence_open = !all;
    fenced_asid = asid;
    asid_fence_at = cycle;
    foreach (versions[k]) begin
      if (versions[k].invalid_at != NEVER) continue;
      if (all || versions[k].line.asid == asid) begin
        invalidate(k, cycle, 1'b0);
        sfence_invalidated++;
      end
    end
    note_event("an sfence.vma", 1'b1, '0, '0);
  endtask

  task automatic redirect_taken(knp_redirect_t r, int unsigned gap);
    lookup_floor = cycle;
    out_open = 1'b0;

    // an older redirect that squashes a block fetched after the younger one while its decoder
    // output is being collected for a line
    if (gap != 0)
      foreach (records[k])
        if (records[k].flushed_at == cycle && records[k].fetched_at > cycle - gap
          && records[k].decoding && records[k].built == '0) begin
          older_on_build++;
          break;
        end

    if (r.cause == CAUSE_FENCE_I) begin
      if ($test$plusargs("uc_debug"))
        foreach (records[k])
        $display(
            "fence %0d: record ptr %0d start %h fetched %0d decoded %0d built %b",
            cycle,
            records[k].ptr,
            records[k].start,
            records[k].fetched_at,
            records[k].decoded_at,
            records[k].built
        );
      foreach (records[k])
      if (records[k].decoded_at == NEVER && records[k].fetched_at + FENCE_BUILD_CYCLES >= cycle)
      begin
        fences_during_build++;
        break;
      end
      invalidate_all(cycle, 1'b0, fence_i_invalidated);
      note_event("a fence.i", 1'b1, '0, '0);
      snapshot_due = 1'b1;
    end
    if (r.cause == CAUSE_SFENCE_VMA) begin
      sfence(r);
      tables_due = 1'b1;
    end
    prune();
  endtask

  task automatic eviction(logic [7:0] set, logic [1:0] way);
    foreach (versions[k]) begin
      if (versions[k].invalid_at != NEVER) continue;
      if ((versions[k].set == set && versions[k].way == way) ||
          (versions[k].spill && versions[k].spill_set == set && versions[k].spill_way == way)) begin
        invalidate(k, cycle, 1'b1);
        evict_invalidated++;
      end
    end
    note_event("an i-cache eviction", 1'b0, set, way);
  endtask

  task automatic flush_written();
    apb_uc_flushes++;
    if (!probe_keep_on_flush) invalidate_all(cycle + 1, 1'b1, flush_invalidated);
    note_event("an apb flush", 1'b1, '0, '0, 1);
  endtask

  task automatic record_block(knp_fetch_blk_t b);
    knp_tb_record_t r;
    for (int k = records.size() - 1; k >= 0; k--) if (records[k].ptr == b.ptr) records.delete(k);
    r.ptr = b.ptr;
    r.start = b.start;
    r.way = b.way;
    r.fetched_at = cycle;
    r.decoded_at = NEVER;
    r.last_pc = b.start;
    r.decoding = 1'b0;
    r.flushed_at = NEVER;
    r.built = '0;
    records.push_back(r);
    while (records.size() > RECORDS_KEPT) void'(records.pop_front());
  endtask

  // the build latency of most written lines
  function automatic longint unsigned usual_latency();
    longint unsigned best;
    longint unsigned best_count;
    best = NEVER;
    best_count = 0;
    foreach (build_latency_seen[latency])
    if (build_latency_seen[latency] > best_count) begin
      best = latency;
      best_count = build_latency_seen[latency];
    end
    return best;
  endfunction

  // A flush that meets a decoded block exactly when its build would complete is the
  // collision of a redirect with a build for a squashed block.
  task automatic flush_seen(knp_flush_t f);
    if (flush_hits(f, last_group_ptr)) group_seen = 1'b0;
    foreach (records[k]) begin
      if (records[k].flushed_at != NEVER || !flush_hits(f, records[k].ptr)) continue;
      records[k].flushed_at = cycle;
      if (records[k].decoded_at != NEVER && records[k].built == '0 && build_latency_count >= 8
          && cycle - records[k].decoded_at == usual_latency())
        redirects_on_build++;
    end
  endtask

  task automatic decoded(logic last, logic [DEC_WIDTH-1:0] lane_valid,
                         knp_uop_t [DEC_WIDTH-1:0] uops);
    foreach (records[k]) begin
      if (records[k].ptr != uops[0].ptr || records[k].decoded_at != NEVER) continue;
      records[k].decoding = 1'b1;
      for (int lane = 0; lane < DEC_WIDTH; lane++)
      if (lane_valid[lane] && uops[lane].pc > records[k].last_pc)
        records[k].last_pc = uops[lane].pc;
      if (last) records[k].decoded_at = cycle;
    end
  endtask

  // drop versions that no lookup can reach any more
  task automatic prune();
    knp_tb_version_t kept[$];
    if (versions.size() < 4096) return;
    foreach (versions[k]) if (!version_retired(k)) kept.push_back(versions[k]);
    versions = kept;
    by_window.delete();
    foreach (versions[k]) by_window[versions[k].line.window].push_back(k);
  endtask

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      csr_now  = i_csr;
      csr_prev = i_csr;
      invalidate_all(cycle, 1'b0, fence_i_invalidated);
      records.delete();
      lookup_floor = cycle;
      out_open = 1'b0;
      sweep_open = 1'b0;
      asid_fence_open = 1'b0;
      snapshot_due = 1'b1;
      tables_due = 1'b1;
    end else begin
      if (tables_due) begin
        for (int unsigned k = 0; k < mem_size && k < MEM_MAX_BYTES; k++) sfence_image[k] = mem[k];
        tables_due = 1'b0;
      end
      if (snapshot_due) begin
        rewritten_window.delete();
        for (int unsigned k = 0; k < int'(mem_size); k++) begin
          if (snapshot_taken && fence_image[k] != mem[k])
            rewritten_window[window_of(MEM_BASE+64'(k))] = 1'b1;
          fence_image[k] = mem[k];
        end
        snapshot_due   = 1'b0;
        snapshot_taken = 1'b1;
      end
      if (i_csr != csr_now) begin
        csr_prev = csr_now;
        csr_now = i_csr;
        csr_changed_at = cycle;
      end
      if (i_line_wr_valid) line_written(i_line_wr);
      if (i_blk_fire) record_block(i_blk);
      if (i_uc_fire) check_group(i_uc_lane_valid, i_uc_uop);
      if (i_dec_fire) decoded(i_dec_last, i_dec_lane_valid, i_dec_uop);
      if (i_uop_valid && i_uop_ready)
        for (int lane = 0; lane < OUT_WIDTH; lane++) begin
          if (!i_uop_lane_valid[lane]) continue;
          check_uop(i_uop[lane]);
          uops_taken++;
        end
      if (i_dec_flush.valid) flush_seen(i_dec_flush);
      if (i_pd_valid) idx_override_at[int'(i_pd.ptr[FTQ_IDX_W-1:0])] = cycle;
      if (i_evict_valid) eviction(i_evict_set, i_evict_way);
      if (i_apb_psel && i_apb_penable && i_apb_pwrite && i_apb_pready && !i_apb_pslverr
          && i_apb_paddr == REG_FLUSH && i_apb_pwdata[1:0] != 2'b00)
        flush_written();
      if (i_apb_psel && i_apb_penable && i_apb_pwrite && i_apb_pready && !i_apb_pslverr
          && i_apb_paddr == REG_CTRL && !i_apb_pwdata[CTRL_UC_EN])
        uc_en_cleared = 1'b1;
      if (i_redirect_valid) redirect_taken(i_redirect, int'(i_redirect_gap));

      // a probe of the model: forget every line as an apb flush would
      if (probe_drop_at != 0 && cycle == probe_drop_at)
        invalidate_all(cycle, 1'b1, flush_invalidated);
    end
  end

  function automatic logic cover_at_least(string name, longint unsigned count, string knob);
    longint unsigned wanted;
    wanted = plusarg_num(knob, 0);
    if (count >= wanted) return 1'b1;
    $display("FAIL cover point %s: %0d, at least %0d expected", name, count, wanted);
    return 1'b0;
  endfunction

  function automatic logic report();
    logic pass;
    pass = 1'b1;
    $display(
        "micro-op cache model: %0d lines written (%0d from bytes stored since the last fence.i, %0d through page tables as of the last sfence.vma, %0d flushed as written), %0d micro-ops from %0d blocks checked against lines at the output and %0d groups at the cache output, %0d decoder micro-ops",
        lines_written, lines_stale, lines_old_tables, lines_flushed_on_write, uc_uops_checked,
        uc_blocks, uc_groups, dec_uops);
    $display(
        "micro-op cache model: lines invalidated by fence.i or reset %0d, sfence.vma %0d, eviction %0d, apb flush %0d (%0d flushes), a write with the same key %0d",
        fence_i_invalidated, sfence_invalidated, evict_invalidated, flush_invalidated,
        apb_uc_flushes, replaced);
    $display(
        "micro-op cache model: sfence.vma restarts with a new scope %0d, fence.i with a build open %0d, flushes at a build's completion %0d, lines written in their squash cycle %0d, build latency %0d to %0d",
        sfence_merges, fences_during_build, redirects_on_build, writes_on_squash,
        build_latency_count == 0 ? 0 : build_latency_min, build_latency_max);
    $display(
        "micro-op cache model: after an sfence.vma for one asid, %0d blocks of other asids hit lines written before it, %0d blocks of the fenced asid missed, %0d blocks overridden after their lookup not judged; %0d micro-ops from lines of windows rewritten before the last fence.i",
        kept_asid_hits, fenced_asid_misses, overridden_blocks, rewritten_uops);
    if (build_latency_count != 0)
      $display(
          "micro-op cache model: %0d of %0d lines written %0d cycles after their block's last decoder group",
          build_latency_seen[usual_latency()],
          build_latency_count,
          usual_latency()
      );
    pass &= cover_at_least("micro-op cache lines written", lines_written, "min_uc_lines");
    pass &= cover_at_least("micro-op cache micro-ops", uc_uops_checked, "min_uc_uops");
    pass &= cover_at_least(
        "block-end straddlers from the micro-op cache", uc_block_straddlers, "min_uc_straddlers"
    );
    pass &= cover_at_least(
        "lines dropped by sfence.vma", sfence_invalidated, "min_uc_sfence_lines"
    );
    pass &= cover_at_least(
        "sfence.vma restarts with a new scope", sfence_merges, "min_uc_sfence_merges"
    );
    pass &= cover_at_least("fence.i with a build open", fences_during_build, "min_uc_fence_builds");
    pass &= cover_at_least(
        "flushes at a build's completion", redirects_on_build, "min_uc_redirects_on_build"
    );
    $display(
        "micro-op cache model: older redirects squashing a line build of the younger one's path %0d",
        older_on_build);
    pass &= cover_at_least(
        "older redirects squashing a line build of the younger one's path",
        older_on_build,
        "min_uc_older_on_build"
    );
    pass &= cover_at_least(
        "blocks of other asids hitting after an sfence.vma for one asid",
        kept_asid_hits,
        "min_uc_kept_asid_hits"
    );
    pass &= cover_at_least(
        "blocks of the fenced asid missing after an sfence.vma for one asid",
        fenced_asid_misses,
        "min_uc_fenced_asid_misses"
    );
    pass &= cover_at_least(
        "micro-op cache micro-ops of code rewritten before the last fence.i",
        rewritten_uops,
        "min_uc_rewritten_uops"
    );
    pass &= cover_at_least("lines dropped by an eviction", evict_invalidated, "min_uc_evict_lines");
    pass &= cover_at_least("apb micro-op cache flushes", apb_uc_flushes, "min_uc_apb_flushes");
    pass &= cover_at_least(
        "lines dropped by an apb flush", flush_invalidated, "min_uc_flush_lines"
    );
    return pass;
  endfunction

endmodule
