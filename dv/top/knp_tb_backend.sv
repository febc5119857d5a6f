module knp_tb_backend
  import knp_pkg::*;
  import knp_uop_pkg::*;
  import knp_ref_pkg::*;
  import knp_tb_pkg::*;
  import knp_tb_ras_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic           [     XLEN-1:0] i_boot_addr,
    input  logic                           i_hold,
    input  logic                           i_pd_commit_valid,
    input  logic           [     XLEN-1:0] i_pd_commit_parcel,
    input  logic                           i_uop_valid,
    input  logic           [OUT_WIDTH-1:0] i_uop_lane_valid,
    input  knp_uop_out_t   [OUT_WIDTH-1:0] i_uop,
    output logic                           o_uop_ready,
    output logic                           o_redirect_valid,
    output knp_redirect_t                  o_redirect,
    output logic                           o_redirect_younger,
    output logic           [          7:0] o_redirect_gap,
    output logic                           o_commit_valid,
    input  logic                           i_commit_ready,
    output knp_commit_t                    o_commit,
    output logic                           o_done,
    output knp_tb_events_t                 o_events,
    output knp_csr_t                       o_csr
);

  typedef enum int {
    PATH_AWAIT,
    PATH_RUN,
    PATH_WRONG,
    PATH_DONE
  } knp_tb_path_e;

  // commit record and the cycle it may be sent
  typedef struct {
    knp_commit_t     rec;
    logic [63:0]     start;
    longint unsigned ready_at;
  } knp_tb_commit_t;

  // knobs
  int unsigned ready_pct;
  int unsigned commit_delay_min;
  int unsigned commit_delay_max;
  int unsigned redirect_delay_max;
  logic redirect_delay_sweep;
  int unsigned redirect_delay_next;
  int unsigned redirect_repeat;
  int unsigned repeat_gap_max;
  int unsigned interrupt_permille;
  logic [63:0] interrupt_pcs[$];
  int unsigned interrupt_pcs_pos;
  longint unsigned interrupts_at_pcs;
  longint unsigned watchdog_cycles;
  logic verbose;

  // trace walk
  knp_tb_path_e path;
  int unsigned trace_pos;
  knp_ftq_idx_t await_idx;
  logic [63:0] await_pc;
  longint unsigned redirect_cycle;
  logic must_end_block;

  // current block
  logic block_open;
  knp_ftq_idx_t block_idx;
  logic [63:0] block_start;
  knp_ofs_t block_last_ofs;
  logic block_taken_end;
  knp_commit_t block_rec;

  // pending redirect
  logic redirect_pending;
  int unsigned redirect_wait;
  knp_redirect_t redirect_next;

  // copies of the last redirect still to send, and the wait before the next
  int unsigned repeat_left;
  int unsigned repeat_wait;
  knp_redirect_t repeat_rec;
  longint unsigned redirects_repeated;
  logic repeat_sent;

  knp_tb_commit_t commits[$];

  // redirects from wrong-path micro-ops sent ahead of a pending mispredict
  typedef enum int {
    OOO_IDLE,
    OOO_COLLECT,
    OOO_SEND
  } knp_tb_ooo_e;

  int unsigned ooo_pct;
  int unsigned ooo_second_pct;
  int unsigned ooo_same_pct;
  int unsigned ooo_exception_pct;
  int unsigned ooo_random_pct;
  int unsigned ooo_gap_min;
  int unsigned ooo_gap_max;
  logic ooo_gap_sweep;
  int unsigned ooo_gap_next;
  int unsigned ooo_wait_max;
  logic ooo_full;
  knp_tb_ooo_e ooo_state;
  int unsigned ooo_waited;
  int unsigned ooo_gap_wait;
  int unsigned ooo_real_gap;
  logic ooo_full_plan;
  knp_uop_out_t ooo_cands[$];
  knp_redirect_t ooo_plan[$];
  longint unsigned ooo_episodes;
  longint unsigned ooo_younger_sent;
  longint unsigned ooo_doubles;
  longint unsigned ooo_same_entry;
  longint unsigned ooo_younger_entry;
  longint unsigned ooo_exceptions;
  longint unsigned ooo_random_targets;
  longint unsigned ooo_not_taken;
  longint unsigned ooo_gave_up;
  longint unsigned ooo_full_oldest;
  longint unsigned ooo_by_gap[16];

  // csr state of the trace from a record on, and the state in effect
  typedef struct {
    int unsigned pos;
    knp_csr_t    csr;
  } knp_tb_csr_t;
  knp_tb_csr_t csr_changes[$];
  knp_csr_t csr_now;
  longint unsigned csr_redirects;
  longint unsigned upper_faults;
  longint unsigned last_progress;

  // offered group held for the stability check
  logic group_held;
  logic [OUT_WIDTH-1:0] held_lane_valid;
  knp_uop_out_t [OUT_WIDTH-1:0] held_uop;

  // counts
  longint unsigned uops_matched;
  longint unsigned uops_discarded;
  longint unsigned uops_from_uc;
  longint unsigned uops_from_uc_after_sfence;
  logic sfence_seen;
  longint unsigned fused_uops;
  longint unsigned blocks_committed;
  longint unsigned redirects_sent[5];
  longint unsigned block_straddlers;
  longint unsigned page_straddlers;
  longint unsigned fault_uops;
  longint unsigned wide_faults;
  longint unsigned interrupts_at_block_start;
  knp_tb_events_t events;
  knp_tb_ras_check ras;

  // figures
  localparam int unsigned CHAINS = 2;
  logic [63:0] chain_lo[CHAINS];
  logic [63:0] chain_hi[CHAINS];
  logic [63:0] miss_lo;
  logic [63:0] miss_hi;
  int unsigned warm_blocks;
  int unsigned warm_redirects;
  int unsigned chain_seen[CHAINS];
  logic chain_open[CHAINS];
  logic chain_closed[CHAINS];
  longint unsigned chain_first_cycle[CHAINS];
  longint unsigned chain_last_cycle[CHAINS];
  longint unsigned chain_blocks[CHAINS];
  longint unsigned chain_uops[CHAINS];

  // passes over the stream range, counted on the right path
  logic [63:0] stream_lo;
  logic [63:0] stream_hi;
  logic in_stream;
  int unsigned stream_entries;
  int unsigned stream_exits;

  // commits refused by the front end, and commit stalls started at a loop head
  longint unsigned commit_refused;
  string commit_refused_figure;
  int unsigned commit_stall;
  int unsigned commit_stall_phases;
  logic [63:0] stall_lo;
  int unsigned stalls_started;
  int unsigned stall_skip;
  logic stall_armed;
  longint unsigned stall_until;
  logic stall_active;

  // micro-ops per cycle over a code region
  logic [63:0] cold_lo;
  logic [63:0] cold_hi;
  longint unsigned cold_uops;
  longint unsigned cold_first;
  longint unsigned cold_last;

  int unsigned miss_seen;
  logic latency_open;
  logic [63:0] latency_target;
  longint unsigned latency_start;
  int unsigned latency_count;
  longint unsigned latency_max;
  longint unsigned latency_sum;
  logic [63:0] copy_pc;
  string copy_figure;
  int unsigned copy_warm;
  int unsigned copy_limit_permille;
  int unsigned copy_count;
  int unsigned copy_seen;
  int unsigned copy_counted;
  int unsigned copy_wrong;
  longint unsigned latency_uc_hits;

  // Direct jumps on the correct path must arrive predicted taken to their own target, from the
  // BTBs or from the predecode check of the aligner or the micro-op cache.
  logic direct_jump_check;
  longint unsigned direct_jumps;
  longint unsigned direct_jumps_uc;
  longint unsigned direct_jumps_wrong;

  // Episodes of redirects after squashed misses: an interrupt from the loop head to cold code, an
  // interrupt back to the loop head 4 to 20 cycles later, i_uop_ready low for 10 to 60 cycles,
  // one group taken and a mispredict redirect at the loop branch 0 to 3 cycles later. The next
  // episode starts at the next loop head, so lines of earlier episodes can still be waiting.
  typedef enum int {
    SQUASH_IDLE,
    SQUASH_ARMED,
    SQUASH_COLD_PENDING,
    SQUASH_COLD,
    SQUASH_HOLD,
    SQUASH_GROUP
  } knp_tb_squash_e;

  localparam int unsigned SQUASH_COLD_MIN = 4;
  localparam int unsigned SQUASH_COLD_MAX = 20;
  localparam int unsigned SQUASH_HOLD_MIN = 10;
  localparam int unsigned SQUASH_HOLD_MAX = 60;
  localparam int unsigned SQUASH_MISP_MAX = 3;
  int unsigned squash_episodes;
  logic [63:0] squash_head;
  logic [63:0] squash_cold;
  logic [63:0] squash_cold_bytes;
  knp_tb_squash_e squash_state;
  int unsigned squash_done;
  int unsigned squash_wait;
  longint unsigned squash_next_at;
  knp_redirect_t squash_rec;
  logic squash_sent;
  logic ready_draw;

  // conditional accuracy by branch class, the predictable branches listed by the generator
  string class_file;
  string class_figure;
  int unsigned class_warm;
  bit class_on;
  bit class_predictable[logic [63:0]];
  int unsigned class_seen[logic [63:0]];
  int unsigned class_counted[2];
  int unsigned class_wrong[2];

  initial begin
    ready_pct = int'(plusarg_num("ready_pct", 80));
    commit_delay_min = int'(plusarg_num("commit_delay_min", 1));
    commit_delay_max = int'(plusarg_num("commit_delay_max", 8));
    if (!$value$plusargs("commit_refused_figure=%s", commit_refused_figure))
      commit_refused_figure = "";
    commit_stall = int'(plusarg_num("commit_stall", 0));
    commit_stall_phases = int'(plusarg_num("commit_stall_phases", 1));
    stall_lo = plusarg_hex("stall_lo", '0);
    cold_lo = plusarg_hex("cold_lo", '0);
    cold_hi = plusarg_hex("cold_hi", '0);
    redirect_delay_max = int'(plusarg_num("redirect_delay_max", 4));
    redirect_delay_sweep = $test$plusargs("redirect_delay_sweep");
    redirect_delay_next = 0;
    redirect_repeat = int'(plusarg_num("redirect_repeat", 0));
    repeat_gap_max = int'(plusarg_num("redirect_repeat_gap_max", 0));
    redirects_repeated = 0;
    ooo_pct = int'(plusarg_num("ooo_pct", 0));
    ooo_second_pct = int'(plusarg_num("ooo_second_pct", 25));
    ooo_same_pct = int'(plusarg_num("ooo_same_pct", 50));
    ooo_exception_pct = int'(plusarg_num("ooo_exception_pct", 30));
    ooo_random_pct = int'(plusarg_num("ooo_random_pct", 30));
    ooo_gap_min = int'(plusarg_num("ooo_gap_min", 1));
    ooo_gap_max = int'(plusarg_num("ooo_gap_max", 5));
    ooo_gap_sweep = $test$plusargs("ooo_gap_sweep");
    ooo_gap_next = ooo_gap_min;
    ooo_wait_max = int'(plusarg_num("ooo_wait_max", 16));
    ooo_full = $test$plusargs("ooo_full");
    if (ooo_gap_min == 0 || ooo_gap_max < ooo_gap_min || ooo_gap_max > 15)
      tb_fail("+ooo_gap_min and +ooo_gap_max must give gaps of 1 to 15 cycles");
    ooo_episodes = 0;
    ooo_younger_sent = 0;
    ooo_doubles = 0;
    ooo_same_entry = 0;
    ooo_younger_entry = 0;
    ooo_exceptions = 0;
    ooo_random_targets = 0;
    ooo_not_taken = 0;
    ooo_gave_up = 0;
    ooo_full_oldest = 0;
    foreach (ooo_by_gap[k]) ooo_by_gap[k] = 0;
    interrupt_permille = int'(plusarg_num("interrupt_permille", 0));
    plusarg_list("interrupt_pcs", interrupt_pcs);
    interrupt_pcs_pos = '1;
    interrupts_at_pcs = 0;
    direct_jump_check = $test$plusargs("direct_jump_check");
    direct_jumps = 0;
    direct_jumps_uc = 0;
    direct_jumps_wrong = 0;
    squash_episodes = int'(plusarg_num("squash_episodes", 0));
    squash_head = plusarg_hex("squash_head", '0);
    squash_cold = plusarg_hex("squash_cold", '0);
    squash_cold_bytes = plusarg_hex("squash_cold_bytes", 64'h800);
    squash_next_at = plusarg_num("squash_from", 0);
    squash_state = SQUASH_IDLE;
    squash_done = 0;
    squash_sent = 1'b0;
    if (squash_episodes != 0 && (squash_head == 0 || squash_cold == 0))
      tb_fail("+squash_episodes needs +squash_head and +squash_cold");
    watchdog_cycles = plusarg_num("watchdog", 20000);
    verbose = $test$plusargs("verbose");
    chain_lo[0] = plusarg_hex("chain_lo", '0);
    chain_hi[0] = plusarg_hex("chain_hi", '0);
    chain_lo[1] = plusarg_hex("call_chain_lo", '0);
    chain_hi[1] = plusarg_hex("call_chain_hi", '0);
    stream_lo = plusarg_hex("stream_lo", '0);
    stream_hi = plusarg_hex("stream_hi", '0);
    in_stream = 1'b0;
    stream_entries = 0;
    stream_exits = 0;
    miss_lo = plusarg_hex("miss_lo", '0);
    miss_hi = plusarg_hex("miss_hi", '0);
    warm_blocks = int'(plusarg_num("warm_blocks", 200));
    warm_redirects = int'(plusarg_num("warm_redirects", 20));
    copy_pc = plusarg_hex("copy_pc", '0);
    if (!$value$plusargs("copy_figure=%s", copy_figure)) copy_figure = "copy_accuracy";
    copy_warm = int'(plusarg_num("copy_warm", 0));
    copy_limit_permille = int'(plusarg_num("copy_limit_permille", 0));
    copy_count = int'(plusarg_num("copy_count", 0));
    copy_seen = 0;
    copy_counted = 0;
    copy_wrong = 0;
    class_on = $value$plusargs("branch_classes=%s", class_file);
    if (!$value$plusargs("class_figure=%s", class_figure)) class_figure = "branch";
    class_warm = int'(plusarg_num("class_warm", 0));
    class_counted = '{0, 0};
    class_wrong = '{0, 0};
    if (class_on) read_classes();
    uops_matched = 0;
    uops_discarded = 0;
    uops_from_uc = 0;
    uops_from_uc_after_sfence = 0;
    sfence_seen = 1'b0;
    fused_uops = 0;
    blocks_committed = 0;
    commit_refused = 0;
    stalls_started = 0;
    stall_armed = 1'b0;
    stall_skip = 0;
    stall_until = 0;
    stall_active = 1'b0;
    cold_uops = 0;
    cold_first = 0;
    cold_last = 0;
    foreach (redirects_sent[k]) redirects_sent[k] = 0;
    block_straddlers = 0;
    page_straddlers = 0;
    fault_uops = 0;
    wide_faults = 0;
    events = '0;
    interrupts_at_block_start = 0;
    for (int k = 0; k < CHAINS; k++) begin
      chain_seen[k]   = 0;
      chain_open[k]   = 1'b0;
      chain_closed[k] = 1'b0;
      chain_blocks[k] = 0;
      chain_uops[k]   = 0;
    end
    miss_seen = 0;
    csr_redirects = 0;
    upper_faults = 0;
    csr_load();
    ras = new();
    latency_open = 1'b0;
    latency_count = 0;
    latency_max = 0;
    latency_sum = 0;
    latency_uc_hits = 0;
  end

  function automatic string uop_text(knp_uop_out_t u);
    return $sformatf(
        "pc %h idx %0d ofs %0d cls %0d op %0d fuse %0d npar %0d imm %h rd %0d/%0d rs1 %0d/%0d rs2 %0d/%0d rs3 %0d/%0d pred %0d->%h",
        u.pc,
        u.ftq_idx,
        u.ofs,
        u.op.cls,
        u.op.op,
        u.op.fuse,
        u.op.npar,
        u.op.imm,
        u.op.rd_rf,
        u.op.rd,
        u.op.rs1_rf,
        u.op.rs1,
        u.op.rs2_rf,
        u.op.rs2,
        u.op.rs3_rf,
        u.op.rs3,
        u.pred_taken,
        u.pred_target
    );
  endfunction

  function automatic string op_text(knp_op_t o);
    return $sformatf(
        "cls %0d op %0d word %0d use_pc %0d use_imm %0d rd %0d/%0d rs1 %0d/%0d rs2 %0d/%0d rs3 %0d/%0d rm %0d fmt %0d imm %h fuse %0d npar %0d",
        o.cls,
        o.op,
        o.word,
        o.use_pc,
        o.use_imm,
        o.rd_rf,
        o.rd,
        o.rs1_rf,
        o.rs1,
        o.rs2_rf,
        o.rs2,
        o.rs3_rf,
        o.rs3,
        o.rm,
        o.fmt,
        o.imm,
        o.fuse,
        o.npar
    );
  endfunction

  // one line per change: record index, privilege, satp, pmpcfg0, pmpcfg2, pmpaddr0 to 15
  function automatic void csr_load();
    string path;
    int fd;
    int fields;
    int unsigned pos;
    logic [63:0] priv;
    logic [63:0] satp;
    logic [63:0] cfg[2];
    logic [63:0] addr[PMP_ENTRIES];
    knp_tb_csr_t change;
    csr_changes.delete();
    if (!$value$plusargs("csr=%s", path)) tb_fail("no +csr");
    fd = $fopen(path, "r");
    if (fd == 0) tb_fail($sformatf("cannot open csr changes %s", path));
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(fd, "%h %h %h %h %h", pos, priv, satp, cfg[0], cfg[1]);
      if (fields <= 0) break;
      for (int i = 0; i < PMP_ENTRIES; i++) fields += $fscanf(fd, "%h", addr[i]);
      if (fields != 5 + PMP_ENTRIES) tb_fail($sformatf("unparsed csr line in %s", path));
      change.pos = pos;
      change.csr = '0;
      change.csr.priv = priv[1:0];
      change.csr.satp_mode = satp[63:60];
      change.csr.asid = satp[59:44];
      change.csr.satp_ppn = satp[43:0];
      for (int i = 0; i < PMP_ENTRIES; i++) begin
        change.csr.pmpcfg[i]  = cfg[i/8][8*(i%8)+:8];
        change.csr.pmpaddr[i] = addr[i][PMPADDR_W-1:0];
      end
      csr_changes.push_back(change);
    end
    $fclose(fd);
    if (csr_changes.size() == 0 || csr_changes[0].pos != 0)
      tb_fail($sformatf("csr changes %s do not start at the first record", path));
  endfunction

  // state under which the record at pos is fetched
  function automatic knp_csr_t csr_at(int unsigned pos);
    knp_csr_t state;
    state = csr_changes[0].csr;
    foreach (csr_changes[k]) if (csr_changes[k].pos <= pos) state = csr_changes[k].csr;
    return state;
  endfunction

  function automatic logic is_xret(logic [31:0] raw);
    return raw == 32'h3020_0073 || raw == 32'h1020_0073;
  endfunction

  task automatic restart();
    path = PATH_AWAIT;
    trace_pos = 0;
    await_idx = '0;
    await_pc = i_boot_addr;
    redirect_cycle = 0;
    must_end_block = 1'b0;
    block_open = 1'b0;
    redirect_pending = 1'b0;
    repeat_left = 0;
    ooo_state = OOO_IDLE;
    ooo_real_gap = 0;
    ooo_full_plan = 1'b0;
    ooo_cands.delete();
    ooo_plan.delete();
    commits.delete();
    last_progress = cycle;
    group_held = 1'b0;
    latency_open = 1'b0;
    csr_now = csr_at(0);
    if (ras != null) ras.restart();
    interrupt_pcs_pos = '1;
    squash_state = SQUASH_IDLE;
  endtask

  // 1 to redirect_repeat copies of a mispredict redirect, each 0 to repeat_gap_max cycles after
  // the one before
  task automatic arm_repeat(knp_redirect_t rec);
    if (redirect_repeat == 0) return;
    repeat_rec  = rec;
    repeat_left = $urandom_range(redirect_repeat, 1);
    repeat_wait = $urandom_range(repeat_gap_max);
  endtask

  task automatic queue_commit(knp_commit_t rec);
    knp_tb_commit_t entry;
    entry.rec = rec;
    entry.start = block_start;
    // at least one cycle, so a record never meets the redirect that ended its block
    entry.ready_at = cycle + 64'($urandom_range(commit_delay_max, commit_delay_min));
    if (entry.ready_at == cycle) entry.ready_at++;
    commits.push_back(entry);
  endtask

  task automatic close_block();
    if (block_open) queue_commit(block_rec);
    block_open = 1'b0;
  endtask

  task automatic schedule_redirect(knp_cause_e cause, knp_uop_out_t u, logic keep,
                                   logic [63:0] target, logic taken, knp_cfi_e cfi,
                                   knp_tb_rec_t rec);
    redirect_next = '0;
    redirect_next.cause = cause;
    redirect_next.ftq_idx = u.ftq_idx;
    redirect_next.ofs = u.ofs;
    redirect_next.keep = keep;
    redirect_next.target = target;
    redirect_next.taken = taken;
    redirect_next.cfi = cfi;
    if (cause == CAUSE_SFENCE_VMA) begin
      sfence_seen = 1'b1;
      redirect_next.asid_valid = (rec.raw[24:20] != 5'd0);
      redirect_next.asid = rec.rs2_value[ASID_W-1:0];
      redirect_next.addr_valid = (rec.raw[19:15] != 5'd0);
      redirect_next.addr = rec.rs1_value;
    end
    redirect_pending = 1'b1;
    if (redirect_delay_sweep) begin
      redirect_wait = redirect_delay_next;
      redirect_delay_next = (redirect_delay_next + 1) % (redirect_delay_max + 1);
    end else begin
      redirect_wait = $urandom_range(redirect_delay_max);
    end
    path = PATH_WRONG;
    ooo_real_gap = 0;
    if (cause == CAUSE_MISPREDICT && ooo_pct != 0 && $urandom_range(99) < ooo_pct) begin
      ooo_state  = OOO_COLLECT;
      ooo_waited = 0;
      ooo_cands.delete();
      ooo_plan.delete();
    end
  endtask

  // block bookkeeping for a micro-op of the correct path
  task automatic track_block(knp_uop_out_t u, int unsigned first_ofs);
    if (block_open && u.ftq_idx == block_idx) begin
      if (block_taken_end)
        tb_fail($sformatf(
                "micro-op after a predicted-taken end in block %0d: %s", block_idx, uop_text(u)));
      if (must_end_block)
        tb_fail($sformatf("fusable pair not fused inside block %0d: %s", block_idx, uop_text(u)));
      if (first_ofs != int'(block_last_ofs) + 1)
        tb_fail($sformatf(
                "offset gap in block %0d after ofs %0d: %s", block_idx, block_last_ofs, uop_text(u)
                ));
      if (u.pc != block_start + 64'(2 * first_ofs))
        tb_fail($sformatf("pc and offset disagree with block start %h: %s", block_start, uop_text(u)
                ));
    end else begin
      if (block_open) begin
        if (u.ftq_idx != knp_ftq_idx_t'(block_idx + 1))
          tb_fail($sformatf("block %0d follows block %0d: %s", u.ftq_idx, block_idx, uop_text(u)));
        close_block();
      end
      if (first_ofs != 0)
        tb_fail($sformatf(
                "block %0d does not start at its first micro-op: %s", u.ftq_idx, uop_text(u)));
      block_open = 1'b1;
      block_idx = u.ftq_idx;
      block_start = u.pc;
      block_taken_end = 1'b0;
      block_rec = '0;
      block_rec.ftq_idx = u.ftq_idx;
      block_rec.empty = 1'b1;
      chain_block(u);
    end
    if (u.pc[63:12] != block_start[63:12])
      tb_fail($sformatf("block %0d crosses a page: %s", block_idx, uop_text(u)));
    if (first_ofs > WINDOW_PARCELS - 1 || u.ofs > WINDOW_PARCELS)
      tb_fail($sformatf("micro-op beyond the block span: %s", uop_text(u)));
    must_end_block  = 1'b0;
    block_last_ofs  = u.ofs;
    block_taken_end = u.pred_taken;
  endtask

  // blocks per cycle on the jump chains, once warm
  task automatic chain_block(knp_uop_out_t u);
    for (int k = 0; k < CHAINS; k++) begin
      if (chain_hi[k] == 0 || chain_closed[k]) continue;
      if (u.pc < chain_lo[k] || u.pc >= chain_hi[k]) begin
        if (chain_open[k]) chain_closed[k] = 1'b1;
        continue;
      end
      chain_seen[k]++;
      if (chain_seen[k] < warm_blocks) continue;
      if (!chain_open[k]) begin
        chain_open[k] = 1'b1;
        chain_first_cycle[k] = cycle;
      end
      chain_blocks[k]++;
      chain_last_cycle[k] = cycle;
    end
  endtask

  task automatic match_uop(knp_uop_out_t u);
    knp_tb_rec_t rec;
    knp_tb_rec_t second;
    knp_tb_rec_t last;
    knp_op_t expected;
    knp_fuse_e pair;
    logic fusable;
    int unsigned covered;
    int unsigned first_ofs;
    logic [63:0] implied;
    logic [63:0] fall_through;
    knp_cfi_e cfi;
    logic taken;
    logic [63:0] last_parcel;

    rec = trace[trace_pos];
    first_ofs = int'(u.ofs) - int'(u.op.npar);
    if (u.pc != rec.pc)
      tb_fail($sformatf("trace %0d expects pc %h: %s", trace_pos, rec.pc, uop_text(u)));
    track_block(u, first_ofs);
    for (int k = 0; k < CHAINS; k++) if (chain_open[k] && !chain_closed[k]) chain_uops[k]++;
    if (stream_hi != 0 && ((u.pc >= stream_lo) && (u.pc < stream_hi)) != in_stream) begin
      in_stream = !in_stream;
      if (in_stream) stream_entries++;
      else stream_exits++;
    end

    // expected micro-op
    covered = 1;
    fusable = 1'b0;
    pair = FUSE_NONE;
    if (rec.trap == TRAP_FETCH || rec.trap == TRAP_FETCH_PAGE) begin
      if (rec.tval != rec.pc && rec.tval != rec.pc + 64'd2)
        tb_fail($sformatf(
                "trace %0d: fetch fault tval %h is neither pc %h nor pc + 2",
                trace_pos,
                rec.tval,
                rec.pc
                ));
      expected =
          ref_fault_op(rec.trap == TRAP_FETCH ? FAULT_ACCESS : FAULT_PAGE, rec.tval != rec.pc);
    end else begin
      if (trace_pos + 1 < trace.size()) begin
        second = trace[trace_pos+1];
        pair = ref_fuse(rec.raw, second.raw);
        fusable = rec.trap == TRAP_NONE && second.trap == TRAP_NONE
            && second.pc == rec.pc + 64'(inst_bytes(rec.raw)) && second.pc[63:5] == rec.pc[63:5] &&
            pair != FUSE_NONE;
      end
      if (fusable && u.op.fuse != FUSE_NONE) begin
        expected = ref_fused_op(rec.raw, second.raw, pair);
        covered  = 2;
      end else begin
        expected = ref_decode(rec.raw);
      end
    end
    if (u.op != expected)
      tb_fail($sformatf(
              "trace %0d raw %h: expected %s, seen %s (%s)",
              trace_pos,
              rec.raw,
              op_text(
                  expected
              ),
              op_text(
                  u.op
              ),
              uop_text(
                  u
              )
              ));

    uops_matched++;
    last_progress = cycle;
    if (cold_hi != 0 && u.pc >= cold_lo && u.pc < cold_hi) begin
      if (cold_uops == 0) cold_first = cycle;
      cold_uops++;
      cold_last = cycle;
    end
    last_parcel = u.pc + 64'(2 * int'(u.op.npar));
    if (u.src_uc) uops_from_uc++;
    if (u.src_uc && sfence_seen) uops_from_uc_after_sfence++;
    if (covered == 2) fused_uops++;
    if (rec.trap == TRAP_FETCH || rec.trap == TRAP_FETCH_PAGE) begin
      fault_uops++;
      if (rec.pc[XLEN-1:VA_W] != '0) wide_faults++;
      if (rec.tval != rec.pc) upper_faults++;
    end
    if (u.ofs == WINDOW_PARCELS) block_straddlers++;
    if (rec.trap == TRAP_NONE && u.pc[63:12] != last_parcel[63:12]) page_straddlers++;
    if (verbose) $display("uop %0d: %s", cycle, uop_text(u));

    // the rest of a fusable pair must start the next block
    if (fusable && covered == 1) must_end_block = 1'b1;

    last = trace[trace_pos+covered-1];
    cfi  = (rec.trap == TRAP_FETCH || rec.trap == TRAP_FETCH_PAGE) ? CFI_NONE : cfi_of(last.raw);
    if (u.pred_taken && cfi == CFI_NONE)
      tb_fail($sformatf("predicted taken on an instruction that is not a jump: %s", uop_text(u)));

    // an interrupt at a listed pc, once at each arrival there
    if (trace_pos != interrupt_pcs_pos && trace_pos + covered < trace.size()) begin
      foreach (interrupt_pcs[k]) begin
        if (interrupt_pcs[k] != u.pc) continue;
        interrupt_pcs_pos = trace_pos;
        interrupts_at_pcs++;
        schedule_redirect(CAUSE_INTERRUPT, u, 1'b0, u.pc, 1'b0, CFI_NONE, rec);
        return;
      end
    end

    // the interrupt of a squash episode sends fetch to cold code, and the loop head is fetched
    // again after the second interrupt
    if (squash_state == SQUASH_ARMED && u.pc == squash_head && trace_pos + covered < trace.size())
    begin
      schedule_redirect(CAUSE_INTERRUPT, u, 1'b0,
                        squash_cold + 64'(squash_done) * squash_cold_bytes, 1'b0, CFI_NONE, rec);
      redirect_wait = 0;
      squash_rec = redirect_next;
      squash_rec.target = u.pc;
      squash_state = SQUASH_COLD_PENDING;
      return;
    end

    // an interrupt cuts the block before the micro-op, which is fetched again
    if (interrupt_permille != 0 && trace_pos + covered < trace.size() && $urandom_range(
            999
        ) < interrupt_permille) begin
      if (block_rec.empty) interrupts_at_block_start++;
      schedule_redirect(CAUSE_INTERRUPT, u, 1'b0, u.pc, 1'b0, CFI_NONE, rec);
      return;
    end

    // exceptions cut the block before the instruction
    if (rec.trap != TRAP_NONE) begin
      schedule_redirect(CAUSE_EXCEPTION, u, 1'b0, rec.next_pc, 1'b0, CFI_NONE, rec);
      trace_pos++;
      return;
    end

    for (int unsigned k = 0; k < covered; k++) begin
      knp_tb_rec_t done_rec;
      done_rec = trace[trace_pos+k];
      if (done_rec.store_bytes != 0)
        mem_write(done_rec.store_addr, done_rec.store_bytes, done_rec.store_data);
    end
    trace_pos += covered;

    fall_through = last.pc + 64'(inst_bytes(last.raw));
    taken = (cfi != CFI_NONE && cfi != CFI_BRANCH) || last.next_pc != fall_through;
    block_rec.empty = 1'b0;
    block_rec.last_ofs = u.ofs;
    if (cfi != CFI_NONE && taken) begin
      block_rec.taken = 1'b1;
      block_rec.taken_ofs = u.ofs;
      block_rec.cfi = cfi;
      block_rec.target = last.next_pc;
    end

    implied = u.pred_taken ? u.pred_target : u.pc + 64'(2 * (int'(u.op.npar) + 1));

    if (direct_jump_check && (cfi == CFI_JUMP || cfi == CFI_CALL)) begin
      direct_jumps++;
      if (u.src_uc) direct_jumps_uc++;
      if (!u.pred_taken || u.pred_target != last.next_pc) begin
        direct_jumps_wrong++;
        if (direct_jumps_wrong <= 5)
          $display(
              "direct jump in cycle %0d: expected pred_taken 1 pred_target %h, seen pred_taken %0d pred_target %h src_uc %0d (%s)",
              cycle,
              last.next_pc,
              u.pred_taken,
              u.pred_target,
              u.src_uc,
              uop_text(
                  u
              )
          );
      end
    end

    // prediction accuracy of one branch after its warm-up executions
    if (copy_pc != 0 && last.pc == copy_pc) begin
      copy_seen++;
      if (copy_seen > copy_warm && (copy_count == 0 || copy_counted < copy_count)) begin
        copy_counted++;
        if (implied != last.next_pc) copy_wrong++;
      end
    end
    if (class_on && cfi == CFI_BRANCH) count_class(last.pc, implied != last.next_pc);
    if (trace_pos == trace.size()) begin
      path = PATH_DONE;
      return;
    end

    // privilege, satp or pmp changed: the new state comes with the redirect
    if (squash_state == SQUASH_GROUP && cfi == CFI_BRANCH) begin
      schedule_redirect(CAUSE_MISPREDICT, u, 1'b1, last.next_pc, taken, cfi, last);
      redirect_wait = $urandom_range(SQUASH_MISP_MAX);
      squash_state  = SQUASH_IDLE;
      squash_done++;
    end else if (is_xret(last.raw) || csr_at(trace_pos) != csr_now) begin
      schedule_redirect(CAUSE_CSR, u, 1'b1, last.next_pc, 1'b0, CFI_NONE, last);
    end else if (implied != last.next_pc) begin
      if (cfi == CFI_NONE)
        tb_fail($sformatf(
                "next pc %h implied by a non-jump, trace goes to %h: %s",
                implied,
                last.next_pc,
                uop_text(
                    u
                )
                ));
      schedule_redirect(CAUSE_MISPREDICT, u, 1'b1, last.next_pc, taken, cfi, last);
    end else if (is_fence_i(last.raw)) begin
      schedule_redirect(CAUSE_FENCE_I, u, 1'b1, fall_through, 1'b0, CFI_NONE, last);
    end else if (is_sfence_vma(last.raw)) begin
      schedule_redirect(CAUSE_SFENCE_VMA, u, 1'b1, fall_through, 1'b0, CFI_NONE, last);
    end
    ras.retire(rec.pc, last, cfi, u.pred_taken, implied, redirect_pending,
               redirect_pending && redirect_next.cause == CAUSE_MISPREDICT);
  endtask

  // control-flow type of a delivered micro-op, by the link rule
  function automatic knp_cfi_e uop_cfi(knp_uop_out_t u);
    if (u.op.cls == CLS_BRANCH) return CFI_BRANCH;
    if (u.op.cls != CLS_JUMP) return CFI_NONE;
    if (u.op.fuse == FUSE_AUIPC_JALR) return is_link(u.op.rd) ? CFI_CALL_IND : CFI_JUMP_IND;
    if (u.op.rs1_rf != RF_INT) return is_link(u.op.rd) ? CFI_CALL : CFI_JUMP;
    if (is_link(u.op.rd)) return CFI_CALL_IND;
    if (is_link(u.op.rs1)) return CFI_RET;
    return CFI_JUMP_IND;
  endfunction

  // a start of the program's code, or a random even address in the image
  function automatic logic [63:0] ooo_target();
    if ($urandom_range(99) < ooo_random_pct) begin
      ooo_random_targets++;
      return MEM_BASE + ((64'($urandom()) % mem_size) & ~64'd1);
    end
    return trace[$urandom_range(trace.size()-1)].pc;
  endfunction

  function automatic int unsigned ooo_draw_gap();
    int unsigned gap;
    if (!ooo_gap_sweep) return $urandom_range(ooo_gap_max, ooo_gap_min);
    gap = ooo_gap_next;
    ooo_gap_next = (ooo_gap_next == ooo_gap_max) ? ooo_gap_min : ooo_gap_next + 1;
    return gap;
  endfunction

  // redirect from a wrong-path micro-op, a mispredict when asked and possible
  function automatic knp_redirect_t ooo_record(knp_uop_out_t u, logic mispredict);
    knp_redirect_t rec;
    knp_cfi_e cfi;
    rec = '0;
    rec.ftq_idx = u.ftq_idx;
    rec.ofs = u.ofs;
    cfi = uop_cfi(u);
    if (cfi == CFI_NONE || !mispredict) begin
      rec.cause  = CAUSE_EXCEPTION;
      rec.target = ooo_target();
      ooo_exceptions++;
      return rec;
    end
    rec.cause = CAUSE_MISPREDICT;
    rec.keep  = 1'b1;
    rec.cfi   = cfi;
    rec.taken = cfi != CFI_BRANCH || $urandom_range(1) == 1;
    if (rec.taken) begin
      rec.target = ooo_target();
    end else begin
      rec.target = u.pc + 64'(2 * (int'(u.op.npar) + 1));
      ooo_not_taken++;
    end
    return rec;
  endfunction

  // Picks one or two wrong-path micro-ops taken since the mispredict, youngest first. With
  // ooo_full the only pick is the entry 30 past the mispredict's, the youngest that fetch takes
  // while the FTQ is full, once every older block has committed, so the mispredict names the
  // oldest entry.
  task automatic ooo_collect();
    int same[$];
    int other[$];
    int pick;
    logic use_same;
    logic mispredict;
    knp_uop_out_t first;
    ooo_waited++;

    // a mispredict needs a control-flow micro-op, so draw the cause first
    mispredict = $urandom_range(99) >= ooo_exception_pct;
    if (mispredict) begin
      mispredict = 1'b0;
      foreach (ooo_cands[k]) mispredict |= uop_cfi(ooo_cands[k]) != CFI_NONE;
    end
    foreach (ooo_cands[k]) begin
      if (mispredict && uop_cfi(ooo_cands[k]) == CFI_NONE) continue;
      if (ooo_full) begin
        if (ooo_cands[k].ftq_idx == knp_ftq_idx_t'(redirect_next.ftq_idx - 2'd2)
            && commits.size() == 0)
          other.push_back(k);
      end else if (ooo_cands[k].ftq_idx == redirect_next.ftq_idx) begin
        same.push_back(k);
      end else begin
        other.push_back(k);
      end
    end
    use_same = same.size() != 0 && ooo_same_pct != 0 &&
        (other.size() == 0 || $urandom_range(99) < ooo_same_pct);
    if (!use_same && other.size() == 0) begin
      if (ooo_waited > ooo_wait_max) begin
        ooo_gave_up++;
        ooo_state = OOO_IDLE;
        redirect_wait = 0;
      end
      return;
    end
    if (!ooo_full && ooo_waited <= ooo_wait_max && $urandom_range(1) == 0) return;

    pick  = use_same ? same[$urandom_range(same.size()-1)] : other[$urandom_range(other.size()-1)];
    first = ooo_cands[pick];
    ooo_plan.delete();
    ooo_plan.push_back(ooo_record(first, mispredict));
    if (first.ftq_idx == redirect_next.ftq_idx) ooo_same_entry++;
    else ooo_younger_entry++;
    if (!ooo_full && pick > 0 && $urandom_range(99) < ooo_second_pct) begin
      knp_uop_out_t second;
      second = ooo_cands[$urandom_range(pick-1)];
      ooo_plan.push_back(ooo_record(second, $urandom_range(99) >= ooo_exception_pct));
      if (second.ftq_idx == redirect_next.ftq_idx) ooo_same_entry++;
      else ooo_younger_entry++;
      ooo_doubles++;
    end
    ooo_full_plan = ooo_full;
    ooo_episodes++;
    ooo_cands.delete();
    ooo_state = OOO_SEND;
    ooo_gap_wait = 0;
    ras.out_of_order();
    ooo_send();
  endtask

  task automatic ooo_send();
    int unsigned gap;
    if (ooo_gap_wait != 0) begin
      ooo_gap_wait--;
      return;
    end
    o_redirect_valid <= 1'b1;
    o_redirect <= ooo_plan[0];
    o_redirect_younger <= 1'b1;
    void'(ooo_plan.pop_front());
    ooo_younger_sent++;
    gap = ooo_draw_gap();
    if (ooo_plan.size() != 0) begin
      ooo_gap_wait = gap - 1;
    end else begin
      ooo_state = OOO_IDLE;
      redirect_wait = gap - 1;
      ooo_real_gap = gap;
    end
  endtask

  task automatic take_uop(knp_uop_out_t u);
    if (path == PATH_AWAIT && cycle > redirect_cycle) begin
      if (u.ftq_idx != await_idx || u.pc != await_pc)
        tb_fail($sformatf(
                "first micro-op after the redirect should be block %0d pc %h: %s",
                await_idx,
                await_pc,
                uop_text(
                    u
                )
                ));
      path = PATH_RUN;
    end
    if (path == PATH_RUN) begin
      match_uop(u);
    end else begin
      uops_discarded++;
      if (path == PATH_WRONG && ooo_state == OOO_COLLECT) ooo_cands.push_back(u);
    end
  endtask

  // output rules that hold whether or not the group is taken
  task automatic check_output();
    if (i_uop_valid != i_uop_lane_valid[0])
      tb_fail($sformatf("uop valid %b with lane valid %b", i_uop_valid, i_uop_lane_valid));
    if (group_held && (!i_uop_valid || i_uop_lane_valid != held_lane_valid || i_uop != held_uop))
      tb_fail("offered group changed before it was taken");
    for (int lane = 0; lane < OUT_WIDTH; lane++) begin
      if (i_uop_lane_valid[lane] && !i_uop[lane].pred_taken && i_uop[lane].pred_target != '0)
        tb_fail($sformatf("pred_target set without pred_taken: %s", uop_text(i_uop[lane])));

      // wrong-path micro-ops too, which the trace comparison never sees
      if (i_uop_lane_valid[lane] && i_uop[lane].pred_taken && i_uop[lane].op.cls != CLS_BRANCH
          && i_uop[lane].op.cls != CLS_JUMP)
        tb_fail(
            $sformatf(
            "predicted taken on a micro-op that is not a branch or jump: %s", uop_text(i_uop[lane])
            ));
    end

    // a redirect taken at this edge releases the group
    group_held = i_uop_valid && !o_uop_ready && !o_redirect_valid;
    held_lane_valid = i_uop_lane_valid;
    held_uop = i_uop;
  endtask

  // redirect latency to the first micro-op with the target pc
  task automatic watch_latency();
    if (!latency_open || !i_uop_valid || cycle <= latency_start) return;
    for (int lane = 0; lane < OUT_WIDTH; lane++) begin
      if (i_uop_lane_valid[lane] && i_uop[lane].pc == latency_target
          && i_uop[lane].ftq_idx == await_idx) begin
        latency_open = 1'b0;
        // micro-op cache hits have their own figure
        if (i_uop[lane].src_uc) begin
          latency_uc_hits++;
          return;
        end
        latency_count++;
        latency_sum += cycle - latency_start;
        if (cycle - latency_start > latency_max) latency_max = cycle - latency_start;
        return;
      end
    end
  endtask

  // mispredict redirects by the kinds of the event counters
  task automatic count_mispredict(knp_cfi_e cfi);
    unique case (cfi)
      CFI_BRANCH: events.misp_cond++;
      CFI_JUMP_IND, CFI_CALL_IND: events.misp_ind++;
      CFI_RET: events.misp_ret++;
      default: events.misp_other++;
    endcase
  endtask

  // one hex address a line
  task automatic read_classes();
    int fd;
    logic [63:0] address;
    fd = $fopen(class_file, "r");
    if (fd == 0) tb_fail($sformatf("cannot open branch class file %s", class_file));
    while ($fscanf(fd, "%h", address) == 1) class_predictable[address] = 1'b1;
    $fclose(fd);
    if (class_predictable.num() == 0) tb_fail($sformatf("no branch listed in %s", class_file));
  endtask

  // a branch counts once its own warm-up executions are over
  task automatic count_class(logic [63:0] pc, logic wrong);
    int kind;
    if (!class_seen.exists(pc)) class_seen[pc] = 0;
    class_seen[pc]++;
    if (class_seen[pc] <= class_warm) return;
    kind = class_predictable.exists(pc) ? 0 : 1;
    class_counted[kind]++;
    if (wrong) class_wrong[kind]++;
  endtask

  function automatic logic report_classes();
    string name[2];
    logic pass;
    int unsigned unseen;
    name   = '{"predictable", "other"};
    pass   = 1'b1;
    unseen = 0;
    foreach (class_predictable[address]) if (!class_seen.exists(address)) unseen++;
    $display("%s: %0d conditional branch sites, %0d listed as predictable", class_figure,
             class_seen.num(), class_predictable.num());
    if (unseen != 0) begin
      $display("FAIL %s: %0d listed branches never committed", class_figure, unseen);
      pass = 1'b0;
    end
    for (int k = 0; k < 2; k++) begin
      if (class_counted[k] == 0) begin
        $display("FAIL %s_%s_accuracy: no branch executed after %0d of warm-up", class_figure,
                 name[k], class_warm);
        pass = 1'b0;
        continue;
      end
      $display("FIGURE %s_%s_accuracy %.4f -", class_figure, name[k],
               real'(class_counted[k] - class_wrong[k]) / real'(class_counted[k]));
      $display("%s %s: %0d executions after warm-up, %0d mispredicted", class_figure, name[k],
               class_counted[k], class_wrong[k]);
    end
    return pass;
  endfunction

  // counts and figures at the end of a run, 0 when a figure misses its limit
  function automatic logic report();
    logic pass;
    longint unsigned span;
    pass = 1'b1;
    if (path != PATH_DONE || trace_pos != trace.size()) begin
      $display("FAIL trace not consumed: %0d of %0d", trace_pos, trace.size());
      pass = 1'b0;
    end
    $display(
        "uops matched %0d, discarded %0d, fused %0d, from the micro-op cache %0d (%0d after an sfence.vma)",
        uops_matched, uops_discarded, fused_uops, uops_from_uc, uops_from_uc_after_sfence);
    $display(
        "blocks committed %0d, redirects: mispredict %0d exception %0d interrupt %0d fence.i %0d sfence.vma %0d",
        blocks_committed, redirects_sent[CAUSE_MISPREDICT], redirects_sent[CAUSE_EXCEPTION],
        redirects_sent[CAUSE_INTERRUPT], redirects_sent[CAUSE_FENCE_I],
        redirects_sent[CAUSE_SFENCE_VMA]);
    $display("redirects sent again: %0d", redirects_repeated);
    if (ooo_pct != 0) begin
      $display(
          "out-of-order redirects: %0d mispredicts led by %0d younger redirects (%0d pairs of two, %0d in the mispredict's entry, %0d in younger entries, %0d exceptions, %0d not taken, %0d random targets), %0d without a candidate",
          ooo_episodes, ooo_younger_sent, ooo_doubles, ooo_same_entry, ooo_younger_entry,
          ooo_exceptions, ooo_not_taken, ooo_random_targets, ooo_gave_up);
      for (int gap = 1; gap <= int'(ooo_gap_max); gap++)
      $display(
          "out-of-order redirects: %0d older redirects %0d cycles after a younger one",
          ooo_by_gap[gap],
          gap
      );
      $display("out-of-order redirects: %0d naming the oldest entry of a full FTQ",
               ooo_full_oldest);
    end
    pass &= cover_point("out-of-order redirect episodes", ooo_episodes, "min_ooo_episodes");
    pass &= cover_point("two younger redirects before the older", ooo_doubles, "min_ooo_doubles");
    pass &= cover_point(
        "younger redirects inside the older redirect's entry", ooo_same_entry, "min_ooo_same_entry"
    );
    pass &= cover_point(
        "younger redirects in a younger entry", ooo_younger_entry, "min_ooo_younger_entry"
    );
    pass &= cover_point("younger exception redirects", ooo_exceptions, "min_ooo_exceptions");
    for (int gap = 1; gap <= 4; gap++)
    pass &= cover_point(
        $sformatf(
            "older redirects %0d cycles after a younger one", gap
        ),
        ooo_by_gap[gap],
        $sformatf(
            "min_ooo_gap%0d", gap)
    );
    pass &= cover_point(
        "older redirects naming the oldest entry of a full FTQ",
        ooo_full_oldest,
        "min_ooo_full_oldest"
    );
    pass &= cover_point("redirects sent again", redirects_repeated, "min_redirects_repeated");
    $display("mispredicts by kind: conditional %0d indirect %0d return %0d other %0d",
             events.misp_cond, events.misp_ind, events.misp_ret, events.misp_other);
    $display(
        "covered: block-end straddlers %0d, page-end straddlers %0d, fault micro-ops %0d (%0d above bit 47), interrupts at a block start %0d",
        block_straddlers, page_straddlers, fault_uops, wide_faults, interrupts_at_block_start);
    pass &= cover_point("fused micro-ops", fused_uops, "min_fused");
    pass &= cover_point(
        "micro-ops from the micro-op cache after an sfence.vma",
        uops_from_uc_after_sfence,
        "min_uc_after_sfence"
    );
    pass &= cover_point("interrupt redirects", redirects_sent[CAUSE_INTERRUPT], "min_interrupts");
    pass &= cover_point("interrupts at a listed pc", interrupts_at_pcs, "min_interrupts_at_pcs");
    if (squash_episodes != 0) begin
      $display("squash episodes: %0d of %0d", squash_done, squash_episodes);
      pass &= cover_point("squash episodes", squash_done, "squash_episodes");
    end
    if (direct_jump_check) begin
      $display(
          "direct jumps on the correct path: %0d, %0d from the micro-op cache, %0d not predicted taken to their target",
          direct_jumps, direct_jumps_uc, direct_jumps_wrong);
      if (direct_jumps_wrong != 0) begin
        $display("FAIL %0d direct jumps delivered without the predecode redirect",
                 direct_jumps_wrong);
        pass = 1'b0;
      end
      pass &= cover_point(
          "direct jumps from the micro-op cache", direct_jumps_uc, "min_direct_jumps_uc"
      );
    end
    pass &= cover_point(
        "interrupts at a block start", interrupts_at_block_start, "min_block_start_interrupts"
    );
    pass &= cover_point(
        "mispredict redirects", redirects_sent[CAUSE_MISPREDICT], "min_mispredicts"
    );
    pass &= cover_point("exception redirects", redirects_sent[CAUSE_EXCEPTION], "min_exceptions");
    $display("csr redirects %0d, faults in the upper half of a straddler %0d", csr_redirects,
             upper_faults);
    pass &= cover_point("csr redirects", csr_redirects, "min_csr_redirects");
    pass &= cover_point("upper-half faults", upper_faults, "min_upper_faults");
    pass &= cover_point("fence.i redirects", redirects_sent[CAUSE_FENCE_I], "min_fence_i");
    pass &= cover_point("sfence.vma redirects", redirects_sent[CAUSE_SFENCE_VMA], "min_sfence_vma");
    pass &= cover_point("fault micro-ops", fault_uops, "min_faults");
    pass &= cover_point("fault micro-ops above bit 47", wide_faults, "min_wide_faults");
    pass &= cover_point("block-end straddlers", block_straddlers, "min_block_straddlers");
    pass &= cover_point("page-end straddlers", page_straddlers, "min_page_straddlers");
    for (int k = 0; k < CHAINS; k++) begin
      string name;
      name = (k == 0) ? "l0_taken" : "l0_taken_call";
      if (chain_hi[k] == 0) continue;
      span = chain_last_cycle[k] - chain_first_cycle[k];
      if (chain_blocks[k] < 100 || span == 0) begin
        $display("FAIL %s window too short: %0d blocks", name, chain_blocks[k]);
        pass = 1'b0;
        continue;
      end
      $display("FIGURE %s_blocks_per_cycle %.3f 1.0", name,
               real'(chain_blocks[k] - 1) / real'(span));
      $display("FIGURE %s_uops_per_cycle %.3f -", name, real'(chain_uops[k]) / real'(span + 1));
      $display("%s: %0d blocks in cycles %0d to %0d", name, chain_blocks[k], chain_first_cycle[k],
               chain_last_cycle[k]);
      if (chain_blocks[k] - 1 != span) begin
        $display("FAIL %s below one block per cycle", name);
        pass = 1'b0;
      end
    end
    if (copy_pc != 0) begin
      if (copy_counted == 0 || copy_counted < copy_count) begin
        $display("FAIL %s: %0d executions of the branch at %h after %0d of warm-up, %0d asked",
                 copy_figure, copy_counted, copy_pc, copy_warm, copy_count);
        pass = 1'b0;
      end else begin
        $display("FIGURE %s %.4f %s", copy_figure,
                 real'(copy_counted - copy_wrong) / real'(copy_counted),
                 copy_limit_permille == 0 ? "-" : $sformatf("%.3f",
                                                            real'(copy_limit_permille) / 1000.0));
        $display("%s: %0d executions, %0d after warm-up, %0d mispredicted", copy_figure, copy_seen,
                 copy_counted, copy_wrong);
        if (copy_limit_permille != 0 &&
            (copy_counted - copy_wrong) * 1000 < copy_limit_permille * copy_counted) begin
          $display("FAIL %s below its limit", copy_figure);
          pass = 1'b0;
        end
      end
    end
    $display("commit refused in %0d cycles, %0d commit stalls", commit_refused, stalls_started);
    if (commit_refused_figure != "") begin
      $display("FIGURE %s %0d 0", commit_refused_figure, commit_refused);
      if (commit_refused != 0) begin
        $display("FAIL commit refused in %0d cycles", commit_refused);
        pass = 1'b0;
      end
    end
    pass &= cover_point("commit stalls", stalls_started, "min_commit_stalls");
    if (cold_hi != 0) begin
      if (cold_uops < 2 || cold_last == cold_first) begin
        $display("FAIL no micro-ops measured between %h and %h", cold_lo, cold_hi);
        pass = 1'b0;
      end else begin
        $display("FIGURE cold_uops_per_cycle %.3f -",
                 real'(cold_uops - 1) / real'(cold_last - cold_first));
        $display("cold code: %0d micro-ops in cycles %0d to %0d", cold_uops, cold_first, cold_last);
      end
    end
    if (class_on) pass &= report_classes();
    if (miss_hi != 0) begin
      if (latency_count == 0 && latency_uc_hits == 0) begin
        $display("FAIL no redirect latency measured");
        pass = 1'b0;
      end else if (latency_count == 0) begin
        $display("redirect latency: all %0d redirects met the micro-op cache", latency_uc_hits);
      end else begin
        $display("FIGURE redirect_to_uop_icache_hit %0d 8", latency_max);
        $display("redirect latency: %0d redirects, mean %.2f, max %0d", latency_count,
                 real'(latency_sum) / real'(latency_count), latency_max);
        if (latency_max > 8) begin
          $display("FAIL redirect to first micro-op above 8 cycles");
          pass = 1'b0;
        end
      end
    end
    pass &= ras.report();
    return pass;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart();
      o_uop_ready <= 1'b1;
      o_redirect_valid <= 1'b0;
      o_redirect <= '0;
      o_redirect_younger <= 1'b0;
      o_redirect_gap <= '0;
      o_commit_valid <= 1'b0;
      o_commit <= '0;
      o_done <= 1'b0;
      o_csr <= csr_now;
    end else begin
      // a redirect driven last cycle is taken by the front end at this edge
      if (o_redirect_valid && o_redirect.cause == CAUSE_MISPREDICT)
        count_mispredict(o_redirect.cfi);
      if (o_redirect_valid && verbose)
        $display(
            "redirect %0d: %s cause %0d idx %0d ofs %0d keep %0d target %h gap %0d",
            cycle,
            o_redirect_younger ? "younger" : "held",
            o_redirect.cause,
            o_redirect.ftq_idx,
            o_redirect.ofs,
            o_redirect.keep,
            o_redirect.target,
            o_redirect_gap
        );
      if (o_redirect_valid && !o_redirect_younger) begin
        redirect_cycle = cycle;
        await_idx = knp_ftq_idx_t'(o_redirect.ftq_idx + 1);
        await_pc = o_redirect.target;
        if (o_redirect.cause == CAUSE_MISPREDICT && miss_hi != 0 && o_redirect.target >= miss_lo
            && o_redirect.target < miss_hi) begin
          miss_seen++;
          if (miss_seen > warm_redirects) begin
            latency_open   = 1'b1;
            latency_target = o_redirect.target;
            latency_start  = cycle;
          end
        end
      end
      watch_latency();
      check_output();
      if (i_pd_commit_valid) ras.predecode_override(i_pd_commit_parcel);

      if (o_commit_valid && !i_commit_ready) commit_refused++;
      if (o_commit_valid && i_commit_ready) begin
        // A stall starts after the block at stall_lo and a number of further blocks that grows
        // by one with each stall, so the youngest block fetched in a stall moves through the loop.
        if (commit_stall != 0 && stall_armed) begin
          if (stall_skip == 0) begin
            stall_armed = 1'b0;
            stall_until = cycle + 64'(commit_stall);
            stalls_started++;
          end else begin
            stall_skip--;
          end
        end else if (commit_stall != 0 && commits[0].start == stall_lo && cycle >= stall_until) begin
          stall_armed = 1'b1;
          stall_skip  = stalls_started % commit_stall_phases;
          if (stall_skip == 0) begin
            stall_armed = 1'b0;
            stall_until = cycle + 64'(commit_stall);
            stalls_started++;
          end
        end
        void'(commits.pop_front());
        blocks_committed++;
        if (path == PATH_DONE) last_progress = cycle;
      end
      stall_active = cycle < stall_until;

      // micro-ops
      if (i_uop_valid && o_uop_ready) begin
        if (i_uop_lane_valid == '0 || (i_uop_lane_valid & (i_uop_lane_valid + 1'b1)) != '0)
          tb_fail($sformatf("lane valid %b not contiguous from lane 0", i_uop_lane_valid));
        for (int lane = 0; lane < OUT_WIDTH; lane++) begin
          if (!i_uop_lane_valid[lane]) continue;
          if (i_uop[lane].src_uc) events.uops_uc++;
          else events.uops_dec++;
          take_uop(i_uop[lane]);
        end
      end

      // A copy of the redirect is sent only while no micro-op of its target has been taken,
      // because the trace walk has no way back.
      if (path != PATH_AWAIT) repeat_left = 0;
      repeat_sent = 1'b0;

      // redirect after its delay, the named block ends with it
      o_redirect_valid <= 1'b0;
      o_redirect_younger <= 1'b0;
      o_redirect_gap <= '0;
      if (redirect_pending && !i_hold && ooo_state == OOO_COLLECT) begin
        ooo_collect();
      end else if (redirect_pending && !i_hold && ooo_state == OOO_SEND) begin
        ooo_send();
      end else if (redirect_pending && !i_hold) begin
        if (redirect_wait == 0) begin
          redirect_pending = 1'b0;
          o_redirect_valid <= 1'b1;
          o_redirect <= redirect_next;
          o_redirect_gap <= 8'(ooo_real_gap);
          if (ooo_real_gap != 0) ooo_by_gap[ooo_real_gap]++;
          if (ooo_real_gap != 0 && ooo_full_plan && commits.size() == 0) ooo_full_oldest++;
          ooo_real_gap  = 0;
          ooo_full_plan = 1'b0;
          if (redirect_next.cause == CAUSE_CSR) csr_redirects++;
          else redirects_sent[redirect_next.cause]++;
          csr_now = csr_at(trace_pos);
          o_csr <= csr_now;
          close_block();
          path = PATH_AWAIT;
          redirect_cycle = cycle + 1;
          for (int k = 0; k < CHAINS; k++) chain_closed[k] = chain_closed[k] || chain_open[k];
          if (redirect_next.cause == CAUSE_MISPREDICT) arm_repeat(redirect_next);

          // nothing of the cold code is on the trace
          if (squash_state == SQUASH_COLD_PENDING) begin
            path = PATH_WRONG;
            squash_state = SQUASH_COLD;
            squash_wait = $urandom_range(SQUASH_COLD_MAX, SQUASH_COLD_MIN) - 1;
          end
        end else begin
          redirect_wait--;
        end
      end else if (squash_state == SQUASH_COLD && !i_hold) begin
        // the second interrupt names the same micro-op, so its block's record waits for it
        if (squash_wait == 0) begin
          o_redirect_valid <= 1'b1;
          o_redirect <= squash_rec;
          redirects_sent[CAUSE_INTERRUPT]++;
          squash_sent = 1'b1;
          path = PATH_AWAIT;
          redirect_cycle = cycle + 1;
          squash_state = SQUASH_HOLD;
          squash_wait = $urandom_range(SQUASH_HOLD_MAX, SQUASH_HOLD_MIN) - 1;
        end else begin
          squash_wait--;
        end
      end else if (repeat_left != 0 && !i_hold) begin
        if (repeat_wait == 0) begin
          o_redirect_valid <= 1'b1;
          o_redirect <= repeat_rec;
          redirects_repeated++;
          repeat_sent = 1'b1;
          redirect_cycle = cycle + 1;
          repeat_left--;
          repeat_wait = $urandom_range(repeat_gap_max);
        end else begin
          repeat_wait--;
        end
      end

      // commit records in order, none while a copy of the redirect may still name its block
      if (!(o_commit_valid && !i_commit_ready)) begin
        if (commits.size() != 0 && commits[0].ready_at <= cycle && repeat_left == 0
            && !repeat_sent && cycle + 1 >= stall_until && squash_state != SQUASH_COLD
            && !squash_sent) begin
          o_commit_valid <= 1'b1;
          o_commit <= commits[0].rec;
        end else begin
          o_commit_valid <= 1'b0;
        end
      end

      // a squash episode holds the output, then takes one group
      squash_sent = 1'b0;
      if (squash_state == SQUASH_HOLD) begin
        if (squash_wait == 0) squash_state = SQUASH_GROUP;
        else squash_wait--;
      end
      if (squash_state == SQUASH_IDLE && squash_done < squash_episodes && cycle >= squash_next_at)
        squash_state = SQUASH_ARMED;
      ready_draw = $urandom_range(99) < ready_pct;
      o_uop_ready <= (squash_state == SQUASH_GROUP || (squash_state != SQUASH_HOLD && ready_draw))
          && !i_hold;

      if (cycle - last_progress > watchdog_cycles)
        tb_fail($sformatf(
                "watchdog: no micro-op of the correct path or final commit for %0d cycles (trace %0d of %0d, pc %h)",
                watchdog_cycles,
                trace_pos,
                trace.size(),
                trace_pos < trace.size() ? trace[trace_pos].pc : 64'h0
                ));
      o_done <= (path == PATH_DONE) && commits.size() == 0 && !redirect_pending && repeat_left == 0;
    end
  end

  assign o_events = events;

endmodule
