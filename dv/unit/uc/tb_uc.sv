module tb_uc;
  import knp_pkg::*;
  import knp_uop_pkg::*;
  import knp_uc_pkg::*;
  import knp_uc_tb_pkg::*;

  localparam int unsigned SETS = 64;
  localparam int unsigned WAYS = 8;
  localparam int unsigned SLOTS = 8;
  localparam int unsigned CHAIN_SLOTS = 3 * SLOTS;
  localparam int unsigned IC_SETS = 256;
  localparam int unsigned IC_WAYS = 4;
  localparam int MIX_CYCLES = 14000;
  localparam int CYCLE_LIMIT = 200000;
  localparam int STALL_LIMIT = 3000;
  // last compare of a sweep without a pause, in cycles after the pulse
  localparam int SWEEP_LAST = SETS + 1;
  localparam int SWEEP_BUSY = SETS + 6;
  localparam int SWEEP_KEPT_MIN = 50;
  localparam logic [ASID_W-1:0] SWEEP_ASID = 16'd1;
  localparam int CAND_LIFE = 300;
  localparam int OVERRIDE_WAIT = 8;
  // a line of a block that meets every build condition with the write buffer free is written
  // within this many cycles of its last group, or of the end of a sweep
  localparam int MUST_SLACK = 100;
  localparam int FREE_MARGIN = 3;
  localparam int AIM_LIFE = 50;
  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;

  logic clk = 1'b0;
  always #5 clk = !clk;

  // dut ports
  logic                             rst_n;
  knp_csr_t                         csr;
  logic                             enable;
  logic                             fetch_valid;
  knp_fetch_req_t                   fetch;
  logic                             fetch_ready;
  knp_flush_t                       flush;
  knp_ftq_ptr_t                     pred_rd_ptr;
  knp_pred_t                        pred_rd;
  logic                             s2_valid;
  knp_ftq_ptr_t                     s2_ptr;
  knp_pred_t                        s2_pred;
  logic             [FTQ_DEPTH-1:0] served;
  logic                             redirect_valid;
  knp_pd_redirect_t                 redirect;
  logic                             out_valid;
  logic             [ UC_WIDTH-1:0] out_lane_valid;
  knp_uop_t         [ UC_WIDTH-1:0] out_uop;
  logic                             out_last;
  logic                             out_ready;
  logic                             dec_valid;
  logic             [DEC_WIDTH-1:0] dec_lane_valid;
  knp_uop_t         [DEC_WIDTH-1:0] dec_uop;
  logic                             dec_last;
  logic                             dec_ready;
  logic                             blk_valid;
  knp_fetch_blk_t                   blk;
  logic                             blk_ready;
  logic                             fence_i;
  logic                             flush_all;
  logic                             sfence_valid;
  logic                             sfence_asid_valid;
  logic             [   ASID_W-1:0] sfence_asid;
  logic                             evict_valid;
  logic             [          7:0] evict_set;
  logic             [          1:0] evict_way;
  logic                             miss;
  logic                             line_wr_valid;
  knp_uc_line_t                     line_wr;

  knp_uc #(
      .SETS (SETS),
      .WAYS (WAYS),
      .SLOTS(SLOTS)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_csr              (csr),
      .i_enable           (enable),
      .i_fetch_valid      (fetch_valid),
      .i_fetch            (fetch),
      .o_fetch_ready      (fetch_ready),
      .i_flush            (flush),
      .i_squash           (flush),
      .o_pred_rd_ptr      (pred_rd_ptr),
      .i_pred_rd          (pred_rd),
      .i_s2_valid         (s2_valid),
      .i_s2_ptr           (s2_ptr),
      .i_s2_pred          (s2_pred),
      .o_served           (served),
      .i_trim_valid       (trim_valid),
      .i_trim             (trim),
      .o_trim_fail        (trim_fail),
      .o_redirect_valid   (redirect_valid),
      .o_redirect         (redirect),
      .o_valid            (out_valid),
      .o_lane_valid       (out_lane_valid),
      .o_uop              (out_uop),
      .o_last             (out_last),
      .i_ready            (out_ready),
      .i_dec_valid        (dec_valid),
      .i_dec_lane_valid   (dec_lane_valid),
      .i_dec_uop          (dec_uop),
      .i_dec_last         (dec_last),
      .i_dec_ready        (dec_ready),
      .i_blk_valid        (blk_valid),
      .i_blk              (blk),
      .i_blk_ready        (blk_ready),
      .i_fence_i          (fence_i),
      .i_flush_all        (flush_all),
      .i_sfence_valid     (sfence_valid),
      .i_sfence_asid_valid(sfence_asid_valid),
      .i_sfence_asid      (sfence_asid),
      .i_evict_valid      (evict_valid),
      .i_evict_set        (evict_set),
      .i_evict_way        (evict_way),
      .o_miss             (miss),
      .o_line_wr_valid    (line_wr_valid),
      .o_line_wr          (line_wr)
  );

  // the invalidation property of the proof, on the same ports
  logic                                                 check_capture;
  logic         [            1:0]                       check_way;
  logic         [            1:0]                       check_spill_way;
  logic                                                 check_ok;
  logic                                                 check_have;
  logic                                                 check_dead;
  logic                                                 check_pending;
  logic         [UC_WINDOW_W-1:0]                       check_window;
  logic         [            3:0]                       check_entry;
  logic         [     ASID_W-1:0]                       check_asid;
  logic         [            1:0]                       check_priv;
  logic         [            3:0]                       check_mode;
  logic                                                 check_straddle;
  logic         [            1:0]                       check_line_way;
  logic         [            1:0]                       check_line_spill_way;
  logic                                                 check_look;
  logic                                                 check_look_dead;
  knp_ftq_idx_t                                         check_look_idx;
  logic         [            1:0][WAYS-1:0]             hit_sel;
  knp_uc_tag_t  [            1:0][WAYS-1:0][SETS/2-1:0] tag_mem;
  logic         [       SETS-1:0][WAYS-1:0]             valid_now;
  logic         [       SETS-1:0][WAYS-1:0]             valid_prev;

  // ways that the hit of this cycle reads, any chain position
  always_comb begin
    for (int x = 0; x < 2; x++) begin
      for (int w = 0; w < WAYS; w++) begin
        hit_sel[x][w] = 1'b0;
        for (int k = 0; k < UC_CHAIN; k++) begin
          hit_sel[x][w] = hit_sel[x][w] | u_dut.lookup.sel[x][k][w];
        end
      end
    end
  end

  knp_uc_inval_check #(
      .WAYS(WAYS)
  ) u_check (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_capture          (check_capture),
      .i_line_way         (check_way),
      .i_spill_way        (check_spill_way),
      .i_csr              (csr),
      .i_fetch_fire       (fetch_valid && fetch_ready),
      .i_fetch            (fetch),
      .i_served           (served),
      .i_line_wr_valid    (line_wr_valid),
      .i_line_wr          (line_wr),
      .i_hit_valid        (u_dut.c2_hit_new),
      .i_hit_sel          (hit_sel),
      .i_hit_tag          (u_dut.c2_tag),
      .i_fence_i          (fence_i),
      .i_flush_all        (flush_all),
      .i_sfence_valid     (sfence_valid),
      .i_sfence_asid_valid(sfence_asid_valid),
      .i_sfence_asid      (sfence_asid),
      .i_evict_valid      (evict_valid),
      .i_evict_set        (evict_set),
      .i_evict_way        (evict_way),
      .o_ok               (check_ok),
      .o_have             (check_have),
      .o_dead             (check_dead),
      .o_pending          (check_pending),
      .o_window           (check_window),
      .o_entry            (check_entry),
      .o_asid             (check_asid),
      .o_priv             (check_priv),
      .o_mode             (check_mode),
      .o_straddle         (check_straddle),
      .o_way              (check_line_way),
      .o_spill_way        (check_line_spill_way),
      .o_look             (check_look),
      .o_look_dead        (check_look_dead),
      .o_look_idx         (check_look_idx)
  );

  // invariants behind the invalidation proof, on the cache at full size
  for (genvar p = 0; p < 2; p++) begin : g_parity
    for (genvar w = 0; w < WAYS; w++) begin : g_way
      for (genvar r = 0; r < SETS / 2; r++) begin : g_row
        assign tag_mem[p][w][r] = u_dut.u_array.g_parity[p].g_way[w].u_tag.mem_r[r];
      end
    end
  end

  assign valid_now = u_dut.u_state.valid_r;

  knp_uc_inval_inv #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_inv (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_have        (check_have),
      .i_dead        (check_dead),
      .i_window      (check_window),
      .i_entry       (check_entry),
      .i_asid        (check_asid),
      .i_priv        (check_priv),
      .i_mode        (check_mode),
      .i_straddle    (check_straddle),
      .i_way         (check_line_way),
      .i_spill_way   (check_line_spill_way),
      .i_look        (check_look),
      .i_look_dead   (check_look_dead),
      .i_look_idx    (check_look_idx),
      .i_valid       (u_dut.u_state.valid_r),
      .i_alias       (u_dut.u_state.alias_r),
      .i_ic_hi       (u_dut.u_state.ic_hi_r),
      .i_ic_way      (u_dut.u_state.ic_way_r),
      .i_spill       (u_dut.u_state.spill_r),
      .i_spill_way_of(u_dut.u_state.spill_way_r),
      .i_tag_mem     (tag_mem),
      .i_tag_rd      (u_dut.tag),
      .i_c2_valid    (u_dut.c2_valid_r),
      .i_c2_first    (u_dut.c2_first_r),
      .i_c2_lookup   (u_dut.c2_lookup_r),
      .i_c2_ptr      (u_dut.c2_ptr_r),
      .i_c2_start    (u_dut.c2_start_r),
      .i_served      (u_dut.served_r),
      .i_sweep_active(u_dut.u_state.sweep_active_r),
      .i_sweep_set   (u_dut.u_state.sweep_set_r),
      .i_sweep_all   (u_dut.u_state.sweep_all_r),
      .i_sweep_asid  (u_dut.u_state.sweep_asid_r),
      .i_cmp_valid   (u_dut.u_state.cmp_valid_r),
      .i_cmp_set     (u_dut.u_state.cmp_set_r)
  );

  // small ftq: the prediction read port is combinational from the entries
  knp_pred_t ftq_pred[FTQ_DEPTH];
  assign pred_rd = ftq_pred[pred_rd_ptr[FTQ_IDX_W-1:0]];

  class block_c;
    knp_ftq_ptr_t       ptr;
    knp_vaddr_t         start;
    space_t             space;
    longint             fetch_cycle;
    longint             create_cycle;
    bit                 enabled;
    bit                 enable_fetch;
    knp_pred_t          pred;
    outcome_t           out;
    // delivery from the cache
    int                 delivered;
    bit                 closed;
    bit                 override_seen;
    bit                 trimmed;
    longint             close_cycle;
    bit                 lines_checked;
    // the miss path
    longint             ready_cycle;
    longint             blk_cycle;
    logic         [1:0] way           [2];
    knp_uop_t           stream        [$];
    int                 sent;
    int                 group;
    int                 shift;
    int                 fault_at;
    bit                 squashed;
    bit                 skipped;
    bit                 at_aligner;
    bit                 gap;
    bit                 pulse_fetch;
    longint             inval_cycle;
    // the write buffer
    longint             done_cycle;
    int                 lines_due;
    int                 lines_written;
    bit                 must;
    longint             free_cycle;
  endclass

  // a line the builder may write: one window of a block whose decoder stream ended
  class cand_c;
    knp_uc_line_t       line;
    int                 slots;
    logic         [7:0] set;
    logic         [1:0] way;
    bit                 spill;
    logic         [7:0] spill_set;
    logic         [1:0] spill_way;
    block_c             owner;
    longint             done_cycle;
    longint             due_evict;
    bit                 used;
  endclass

  // a written line whose chain is read back from the tags in the next cycle
  class chain_c;
    knp_uc_line_t            line;
    int                      slots;
    longint                  wr_cycle;
    // invalidated in its own write cycle, so it holds no valid way
    bit                      dead;
    // the set had enough free ways in the request cycle, so the write keeps every other line
    // valid in the write cycle
    bit                      free_first;
    bit           [WAYS-1:0] keep;
  endclass

  // a line the cache holds, as written
  class line_c;
    knp_uc_line_t       line;
    longint             wr_cycle;
    longint             kill_cycle;
    logic         [7:0] set;
    logic         [1:0] way;
    bit                 spill;
    logic         [7:0] spill_set;
    logic         [1:0] spill_way;
    string              why;
  endclass

  // directed back-end flushes
  typedef enum int {
    DIRECTED_NONE,
    DIRECTED_SPACE,
    DIRECTED_SFENCE,
    DIRECTED_CSR
  } directed_e;

  // where a directed flush meets the block of the line held for writing
  typedef enum int {
    SQUASH_NONE,
    SQUASH_REQUEST,
    SQUASH_WRITE
  } squash_e;

  // where a directed eviction meets a block of a kept line
  typedef enum int {
    AIM_NONE,
    AIM_DECISION,
    AIM_FETCH
  } aim_e;
  typedef logic [ASID_W-1:0] asid_t;

  // model state
  knp_ftq_ptr_t        write_ptr;
  knp_ftq_ptr_t        fetch_ptr;
  knp_ftq_ptr_t        commit_ptr;
  block_c              entry               [FTQ_DEPTH];
  bit                  done                [FTQ_DEPTH];
  knp_pred_t           pred_next           [FTQ_DEPTH];
  bit                  pred_write          [FTQ_DEPTH];
  block_c              decided_q           [        $];
  block_c              served_q            [        $];
  block_c              blk_q               [        $];
  block_c              dec_q               [        $];
  cand_c               cands               [        $];
  line_c               lines               [        $];
  bit                  track               [FTQ_DEPTH];
  bit                  track_value         [FTQ_DEPTH];
  longint              ic_line             [  IC_SETS] [IC_WAYS];
  bit                  ic_valid            [  IC_SETS] [IC_WAYS];
  int                  evict_q             [        $];
  logic         [15:0] epoch;
  logic         [15:0] generation          [        4];
  logic         [15:0] bare_generation;
  longint              last_sfence;
  longint              disabled_since;
  bit                  enable_prev;
  block_c              created;
  longint              created_cycle;
  block_c              pd_override;
  knp_vaddr_t          hot                 [        $];
  knp_vaddr_t          loop_starts         [        $];
  evict_t              evict_log           [        $];
  block_c              builds              [        $];
  chain_c              chain_q             [        $];
  longint              last_disabled;
  bit                  deciding;

  // directed flushes of a held line's block
  squash_e             aim_squash;

  // directed evictions against kept lines and due writes
  aim_e                aim;
  block_c              aim_block;
  bit                  aim_expect;
  longint              aim_cycle;
  bit                  strict_hits;
  block_c              due_block;
  longint              due_cycle;
  bit                  due_own;
  knp_csr_t            directed_csr;
  bit                  directed_pulse;
  bit                  fetch_in_flush;
  longint              csr_switch_cycle;

  // directed back-end flushes of the sweep timing check
  directed_e           directed;
  asid_t               directed_asid;
  bit                  directed_flush;
  longint              sweep_pulse;
  longint              last_disturb;
  longint              sweep_last          [longint];
  int                  sweep_busy;
  int                  sweep_kept;
  bit                  sweep_edge;
  int                  sweep_held;
  longint              sweep_first_hit;

  // knobs
  int                  p_fetch;
  int                  p_create;
  int                  p_ready;
  int                  p_trim;
  int                  p_dec_ready;
  int                  p_blk_ready;
  int                  p_redirect;
  int                  p_fence;
  int                  p_sfence;
  int                  p_flush_all;
  int                  p_evict;
  int                  p_enable;
  int                  p_reset;
  int                  p_mutate;
  int                  p_fault;
  int                  p_cold;
  int                  p_loop;
  int                  p_evict_written;
  int                  p_skip_blk;
  int                  p_csr;
  int                  p_s2;
  int                  p_commit;
  int                  p_fetch_flush;
  int                  p_blk_evict;
  int                  p_evict_due;
  int                  p_gap;
  bit                  fault_first;
  bit                  enable_on;
  bit                  btb_off;

  // directed loops that end at a direct jump in the last parcels of a window
  knp_vaddr_t          jump_starts         [        $];
  int                  cnt_jump_end        [        3];

  // bookkeeping
  longint              cycle;
  longint              last_out;
  longint              fetch_wait;
  int                  errors;
  int                  reset_left;
  bit                  first_after_reset;
  int                  misses_seen;
  int                  unserved;
  int                  cnt_blocks;
  int                  cnt_hit;
  int                  cnt_hit_two;
  int                  cnt_hit_fused;
  int                  cnt_override_fall;
  int                  cnt_override_jal;
  int                  cnt_split_pair;
  int                  cnt_evict_written;
  int                  cnt_skip_blk;
  int                  cnt_fused;
  int                  cnt_line_wr;
  int                  cnt_chain3;
  int                  cnt_straddle;
  int                  cnt_fence;
  int                  cnt_flush_all;
  int                  cnt_sfence_asid;
  int                  cnt_sfence_all;
  int                  cnt_sfence_restart;
  int                  cnt_evict_kill;
  int                  cnt_cancel;
  int                  cnt_csr;
  int                  cnt_reset;
  int                  cnt_after_reset;
  int                  cnt_s2;
  int                  cnt_fault;
  int                  cnt_disabled;
  int                  cnt_sweep_miss;
  int                  cnt_other_asid_hit;
  int                  cnt_capture_kill;
  int                  cnt_backpressure;

  // trims of a block that c3 holds, or c2 after its decision
  logic                trim_valid;
  knp_trim_t           trim;
  logic                trim_fail;
  block_c              trim_watch;
  logic                trim_fail_expect;
  int                  cnt_trim_kind       [        4];
  int                  cnt_trim_c2;
  int                  cnt_evict_decide;
  int                  cnt_evict_fetch;
  int                  cnt_due_own;
  int                  cnt_due_other;
  int                  cnt_due_defer;
  int                  cnt_must;
  int                  cnt_must_written;
  int                  cnt_chain;
  int                  cnt_alias;
  int                  cnt_fetch_flush;
  int                  cnt_blk_evict;
  int                  cnt_csr_directed;
  int                  cnt_csr_kept;
  int                  cnt_strict;
  int                  cnt_gap;
  int                  cnt_squash_request;
  int                  cnt_squash_write;
  int                  cnt_write_on_squash;
  int                  cnt_write_dead;
  int                  cnt_free_first;
  int                  seed;

  function automatic int pick(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom % 1000) < percent * 10;
  endfunction

  function automatic bit chance_permille(int permille);
    return int'($urandom % 1000) < permille;
  endfunction

  task automatic fail(string what);
    $display("FAIL seed %0d cycle %0d: %s", seed, cycle, what);
    errors++;
    if (errors > 10) $fatal(1, "FAIL too many errors");
  endtask

  function automatic bit translated(logic [1:0] priv, logic [3:0] mode);
    return mode != SATP_BARE && priv != PRIV_M;
  endfunction

  function automatic space_t space_now();
    space_t s;
    s.epoch = epoch;
    s.priv = csr.priv;
    s.mode = csr.satp_mode;
    s.asid = csr.asid;
    s.generation = translated(csr.priv, csr.satp_mode) ? generation[csr.asid[1:0]] :
        bare_generation;
    return s;
  endfunction

  // stable prediction of a start, as a trained btb gives it
  function automatic knp_pred_t predict(space_t s, knp_vaddr_t start, bit mutate);
    inst_t insts[$];
    knp_pred_t p;
    longint unsigned h;
    int end_idx;
    int n;
    int fe;
    int kind;
    fall_block(s, start, insts);
    n  = nominal_last(start);
    fe = insts[insts.size()-1].last;

    // with the btbs off every block is predicted to fall through
    if (btb_off) begin
      p = '0;
      p.end_ofs = knp_ofs_t'(fe);
      p.target = fall_target(start, fe);
      return p;
    end
    h = mix(space_key(s) ^ 64'(start) ^ 64'h77);
    end_idx = -1;
    foreach (insts[i]) begin
      if (insts[i].desc.kind == K_JAL ||
          ((insts[i].desc.kind == K_BRANCH || insts[i].desc.kind == K_JALR) &&
           mix(
              h ^ 64'(i)
          ) % 100 < 35)) begin
        end_idx = i;
        break;
      end
    end
    p = '0;
    p.target = hot[mix(h)%hot.size()] + knp_vaddr_t'(2 * (mix(h ^ 5) % 16));
    kind = mutate ? pick(0, 3) : -1;
    if (kind == 2 && end_idx >= 0) end_idx = -1;
    if (kind == 3 && end_idx >= 0) begin
      for (int i = end_idx + 1; i < insts.size(); i++) begin
        if (insts[i].desc.kind != K_OTHER && pd_class(insts[i].desc) != PD_NONE) begin
          end_idx = i;
          break;
        end
      end
    end
    if (end_idx >= 0) begin
      p.taken   = 1'b1;
      p.end_ofs = knp_ofs_t'(insts[end_idx].last);
      unique case (insts[end_idx].desc.kind)
        K_BRANCH: p.cfi = CFI_BRANCH;
        K_JAL: p.cfi = CFI_JUMP;
        default: p.cfi = CFI_JUMP_IND;
      endcase
      if (insts[end_idx].desc.kind == K_BRANCH) begin
        p.br_valid[0] = 1'b1;
        p.br_ofs[0]   = p.end_ofs;
        p.br_taken[0] = 1'b1;
      end
    end else begin
      p.end_ofs = knp_ofs_t'(fe);
      p.target  = fall_target(start, fe);
    end
    if (kind == 0) begin
      // taken end on an instruction that is not a control transfer
      int k;
      k = pick(0, insts.size() - 1);
      if (pd_class(insts[k].desc) == PD_NONE) begin
        p.taken = 1'b1;
        p.cfi = CFI_BRANCH;
        p.end_ofs =
            knp_ofs_t'((insts[k].desc.len32 && chance(50)) ? insts[k].first : insts[k].last);
      end
    end else if (kind == 1 && !p.taken) begin
      // fall-through that disagrees with the straddler
      p.end_ofs = knp_ofs_t'((fe == n + 1) ? n : n + 1);
    end
    return p;
  endfunction

  function automatic knp_vaddr_t pick_start();
    knp_vaddr_t w;
    int entry;
    if (chance(p_loop)) return loop_starts[pick(0, loop_starts.size()-1)];
    if (chance(p_cold)) w = {16'h0000, 32'($urandom)} & ~knp_vaddr_t'(31);
    else w = hot[pick(0, hot.size()-1)];
    entry = chance(70) ? pick(0, 3) * 5 : pick(0, 15);
    if (entry > 15) entry = 15;
    return w + knp_vaddr_t'(2 * entry);
  endfunction

  // window-relative line of one window of a delivered stream, which ends at its first direct jump
  function automatic int window_lines(block_c b, knp_uop_t stream[$], ref knp_uc_line_t out[$],
                                      ref int slots[$]);
    knp_vaddr_t base;
    bit ended[2];
    out.delete();
    slots.delete();
    ended = '{default: 1'b0};
    base  = b.start & ~knp_vaddr_t'(31);
    foreach (stream[i]) begin
      int first_abs;
      int last_abs;
      int w;
      first_abs = int'(b.start[4:1]) + int'(stream[i].ofs) - int'(stream[i].op.npar);
      last_abs = int'(b.start[4:1]) + int'(stream[i].ofs);
      w = first_abs / 16;
      if (ended[w]) continue;
      ended[w] = direct_jump(stream[i].op);
      if (out.size() <= w) begin
        knp_uc_line_t l;
        l = '0;
        l.window = base[VA_W-1:5] + (VA_W - 5)'(w);
        l.entry = 4'(first_abs - 16 * w);
        l.asid = b.space.asid;
        l.priv = b.space.priv;
        l.mode = b.space.mode;
        out.push_back(l);
        slots.push_back(0);
      end
      out[w].uop[out[w].count].op = stream[i].op;
      out[w].uop[out[w].count].first = 5'(first_abs - 16 * w);
      out[w].uop[out[w].count].last = 5'(last_abs - 16 * w);
      out[w].last = 5'(last_abs - 16 * w);
      out[w].straddle = (last_abs - 16 * w) > 15;
      out[w].count++;
      slots[w] += slots_of(stream[i].op);
    end
    return out.size();
  endfunction

  function automatic bit same_line(knp_uc_line_t a, knp_uc_line_t b);
    if (a.window != b.window || a.entry != b.entry || a.last != b.last ||
        a.straddle != b.straddle || a.asid != b.asid || a.priv != b.priv || a.mode != b.mode ||
        a.count != b.count)
      return 1'b0;
    for (int k = 0; k < int'(a.count) && k < WINDOW_PARCELS; k++)
    if (a.uop[k] != b.uop[k]) return 1'b0;
    return 1'b1;
  endfunction

  // a line cut short where the whole window does not fit in three ways
  function automatic bit prefix_line(knp_uc_line_t seen, cand_c c);
    knp_uc_line_t p;
    int used;
    if (c.slots <= CHAIN_SLOTS || seen.count == 0 || seen.count >= c.line.count) return 1'b0;
    if (int'(seen.count) != fit_count(c.line, CHAIN_SLOTS)) return 1'b0;
    p = c.line;
    p.count = seen.count;
    p.last = c.line.uop[seen.count-1].last;
    p.straddle = p.last > 15;
    used = 0;
    for (int k = 0; k < int'(seen.count); k++) used += slots_of(c.line.uop[k].op);
    return used <= CHAIN_SLOTS && same_line(seen, p);
  endfunction

  function automatic string line_text(knp_uc_line_t l);
    return $sformatf(
        "window %h entry %0d last %0d straddle %0b asid %0d priv %0d mode %0d count %0d",
        l.window,
        l.entry,
        l.last,
        l.straddle,
        l.asid,
        l.priv,
        l.mode,
        l.count
    );
  endfunction

  // i-cache model: the way of the line behind each of the two windows a missed block reads
  task automatic icache_place(block_c b, output bit busy);
    longint line0;
    busy  = 1'b0;
    line0 = longint'(b.start >> 6);
    for (int k = 0; k < 2; k++) begin
      longint line;
      int set;
      int found;
      line = longint'(((b.start >> 5) + knp_vaddr_t'(k)) >> 1);
      if (k == 1 && line == line0) begin
        b.way[1] = b.way[0];
        break;
      end
      set   = int'(line % IC_SETS);
      found = -1;
      for (int y = 0; y < IC_WAYS; y++) if (ic_valid[set][y] && ic_line[set][y] == line) found = y;
      if (found < 0) begin
        found = pick(0, IC_WAYS - 1);
        if (ic_valid[set][found]) begin
          evict_q.push_back(set * IC_WAYS + found);
          busy = 1'b1;
        end
        ic_valid[set][found] = 1'b1;
        ic_line[set][found]  = line;
      end
      b.way[k] = 2'(found);
    end
  endtask

  // a line that a block waiting at the aligner input was placed in
  function automatic bit placed_source(int set, int way);
    foreach (blk_q[i]) begin
      if (blk_q[i].blk_cycle != 0) begin
        for (int k = 0; k < 2; k++)
        if (blk_q[i].way[k] == 2'(way) &&
              int'((((blk_q[i].start >> 5) + knp_vaddr_t'(k)) >> 1) % IC_SETS) == set)
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // lines whose valid bits were set at the start of the decision cycle, the one after the fetch
  function automatic bit usable(line_c l, block_c b);
    return l.wr_cycle < b.fetch_cycle && l.kill_cycle > b.fetch_cycle;
  endfunction

  // windows of a block's stream, and whether an eviction hits the block for its build
  function automatic int block_windows(block_c b);
    int last_abs;
    if (b.stream.size() == 0) return 1;
    last_abs = int'(b.start[4:1]) + int'(b.stream[b.stream.size()-1].ofs);
    return (last_abs >= 16) ? 2 : 1;
  endfunction

  function automatic int window_set(block_c b, int k);
    return int'((((b.start >> 5) + knp_vaddr_t'(k)) >> 1) % IC_SETS);
  endfunction

  // Only the windows that hold the block's micro-ops surely count. Both windows of the fetch
  // (broad) may count, so they release a build from having to be written.
  function automatic bit evict_hits(block_c b, evict_t e, bit broad);
    if (e.cycle < b.fetch_cycle) return 1'b0;
    for (int k = 0; k < (broad ? 2 : block_windows(b)); k++) begin
      if (window_set(b, k) != e.set) continue;
      if (!b.at_aligner || b.blk_cycle > e.cycle) return 1'b1;
      if (int'(b.way[k]) == e.way) return 1'b1;
    end
    return 1'b0;
  endfunction

  // first eviction before cycle upto that hits the block, judged in the cycle after it
  function automatic longint evict_hit_cycle(block_c b, longint upto, bit broad);
    longint hit_at;
    hit_at = NEVER;
    for (int i = evict_log.size() - 1; i >= 0; i--) begin
      if (evict_log[i].cycle < b.fetch_cycle) break;
      if (evict_log[i].cycle < upto && evict_hits(b, evict_log[i], broad))
        hit_at = evict_log[i].cycle;
    end
    return hit_at;
  endfunction

  function automatic bit pulse_now();
    return fence_i || flush_all || sfence_valid;
  endfunction

  task automatic check_lines(block_c b);
    knp_uc_line_t want[$];
    int slots[$];
    void'(window_lines(b, b.out.uop, want, slots));
    foreach (want[w]) begin
      bit found;
      found = 1'b0;
      foreach (lines[i]) begin
        knp_uc_line_t l;
        l = lines[i].line;
        if (!usable(
                lines[i], b
            ) || l.window != want[w].window || l.entry != want[w].entry || l.asid != want[w].asid ||
                l.priv != want[w].priv || l.mode != want[w].mode || l.count < want[w].count)
          continue;
        found = 1'b1;
        for (int k = 0; k < int'(want[w].count); k++) if (l.uop[k] != want[w].uop[k]) found = 1'b0;
        if (found) begin
          if (last_sfence > lines[i].wr_cycle) cnt_other_asid_hit++;
          break;
        end
      end
      if (!found) begin
        fail($sformatf(
             "block %0d at %h fetched in cycle %0d served with no valid line for %s",
             b.ptr,
             b.start,
             b.fetch_cycle,
             line_text(
                 want[w]
             )
             ));
        foreach (lines[i]) begin
          knp_uc_line_t l;
          l = lines[i].line;
          if (l.window == want[w].window && l.entry == want[w].entry && l.asid == want[w].asid &&
              l.priv == want[w].priv && l.mode == want[w].mode)
            $display(
                "  line written %0d killed %0d by %s: %s",
                lines[i].wr_cycle,
                lines[i].kill_cycle,
                lines[i].why,
                line_text(
                    l
                )
            );
        end
      end
    end
  endtask

  function automatic longint kept_key(space_t s, knp_vaddr_t start);
    return longint'(mix(space_key(s) ^ 64'(start)));
  endfunction

  // the start hit in its last lookup under this key, and nothing was written or invalidated since
  function automatic bit kept_hit(space_t s, knp_vaddr_t start);
    return sweep_last.exists(kept_key(s, start)) && sweep_last[kept_key(s, start)] > last_disturb;
  endfunction

  // lookups around a directed SFENCE.VMA for another ASID
  task automatic sweep_decide(block_c b, logic hit);
    longint k;
    k = b.fetch_cycle - sweep_pulse;
    if (sweep_pulse >= 0 && k >= 0 && k <= SWEEP_LAST) begin
      if (hit)
        fail($sformatf(
             "block %0d at %h fetched %0d cycles after an SFENCE.VMA served inside the sweep",
             b.ptr,
             b.start,
             k
             ));
      return;
    end

    // a block removed in its decision cycle is not served, whatever the lines hold
    if (flush_hits(flush, b.ptr)) return;

    if (sweep_pulse >= 0 && k > SWEEP_LAST) begin
      if (kept_hit(b.space, b.start)) begin
        if (hit) sweep_kept++;
        else
          fail($sformatf(
               "block %0d at %h fetched %0d cycles after an SFENCE.VMA for ASID %0d missed, but hit in cycle %0d with nothing invalidated or written since",
               b.ptr,
               b.start,
               k,
               directed_asid,
               sweep_last[kept_key(
                   b.space, b.start
               )]
               ));
        if (k == SWEEP_LAST + 1) sweep_edge = 1'b1;
      end
      if (hit && sweep_first_hit == NEVER) sweep_first_hit = k;
    end
    sweep_last[kept_key(b.space, b.start)] = hit ? b.fetch_cycle : -1;
  endtask

  // the decision for a block fetched in the previous cycle
  task automatic decide(block_c b);
    logic hit;
    int   idx;
    idx = int'(b.ptr[FTQ_IDX_W-1:0]);
    // a block flushed in its decision cycle may show as served, and counts as a miss
    hit = served[idx] && !flush_hits(flush, b.ptr);
    track[idx] = !flush_hits(flush, b.ptr);
    track_value[idx] = hit;
    b.pred = (s2_valid && s2_ptr == b.ptr) ? s2_pred : ftq_pred[idx];
    b.out = align_block(b.space, b.start, b.ptr, b.pred);
    if (b.out.split_pair) cnt_split_pair++;

    // a pulse in the fetch or decision cycle stops the lookup
    if (hit && (b.pulse_fetch || pulse_now()))
      fail($sformatf(
           "block %0d at %h served with an invalidation pulse in its %s cycle",
           b.ptr,
           b.start,
           b.pulse_fetch ? "fetch" : "decision"
           ));

    // a kept line hits when nothing was written or invalidated since its last hit
    if (!flush_hits(
            flush, b.ptr
        ) && !b.pulse_fetch && !pulse_now() && enable && b.enable_fetch &&
            !(b.fetch_cycle >= last_sfence && b.fetch_cycle <= last_sfence + SWEEP_LAST)) begin
      if (b == aim_block) begin
        if (hit != aim_expect)
          fail($sformatf(
               "block %0d at %h with an eviction of its line in its %s cycle: %s expected",
               b.ptr,
               b.start,
               aim_expect ? "decision" : "fetch",
               aim_expect ? "hit" : "miss"
               ));
        else if (aim_expect) cnt_evict_decide++;
        else cnt_evict_fetch++;
      end else if (strict_hits && kept_hit(b.space, b.start)) begin
        cnt_strict++;
        if (!hit)
          fail($sformatf(
               "block %0d at %h fetched in cycle %0d missed, but hit in cycle %0d with nothing invalidated or written since",
               b.ptr,
               b.start,
               b.fetch_cycle,
               sweep_last[kept_key(
                   b.space, b.start
               )]
               ));
        else if (directed_csr_seen(b)) cnt_csr_kept++;
      end
    end
    if (b == aim_block) aim_block = null;
    sweep_decide(b, hit);
    foreach (b.out.uop[k]) if (b.out.uop[k].op.fuse != FUSE_NONE) cnt_fused++;
    if (hit) begin
      cnt_hit++;
      if (!b.enable_fetch && !enable)
        fail($sformatf("block %0d served while the cache is disabled", b.ptr));
      if (b.fetch_cycle >= last_sfence && b.fetch_cycle <= last_sfence + SWEEP_LAST)
        fail($sformatf(
             "block %0d served %0d cycles into a sweep", b.ptr, b.fetch_cycle - last_sfence));
      served_q.push_back(b);
    end else begin
      unserved++;
      if (!enable && !b.enable_fetch) cnt_disabled++;
      if (b.fetch_cycle >= last_sfence && b.fetch_cycle <= last_sfence + SWEEP_LAST)
        cnt_sweep_miss++;
      b.ready_cycle = cycle + pick(1, 4);
      b.fault_at = chance(p_fault) ? (fault_first ? 0 : pick(0, b.out.uop.size() - 1)) : -1;
      b.stream = b.out.uop;
      if (b.fault_at >= 0) begin
        knp_uop_t f;
        f = '0;
        f.op.cls = CLS_FAULT;
        f.op.op = 5'(EXC_FETCH_PAGE);
        f.pc = b.out.uop[b.fault_at].pc;
        f.ptr = b.ptr;
        f.ofs = knp_ofs_t'(b.out.first[b.fault_at]);
        while (b.stream.size() > b.fault_at) void'(b.stream.pop_back());
        b.stream.push_back(f);
        cnt_fault++;
      end
      blk_q.push_back(b);
    end
  endtask

  task automatic check_override();
    block_c b;
    b = null;
    foreach (served_q[i]) if (served_q[i].ptr == redirect.ptr) b = served_q[i];
    if (b == null) begin
      fail($sformatf("override for block %0d, which is not served", redirect.ptr));
      return;
    end
    if (b.override_seen) fail($sformatf("second override for block %0d", b.ptr));
    b.override_seen = 1'b1;
    if (b.out.override == OVR_NONE) begin
      fail($sformatf(
           "override for block %0d at %h whose prediction (end %0d taken %0b) is right",
           b.ptr,
           b.start,
           b.pred.end_ofs,
           b.pred.taken
           ));
    end else if (redirect.pred != b.out.fixed) begin
      fail($sformatf(
           "override for block %0d: end %0d taken %0b target %h expected, end %0d taken %0b target %h seen",
           b.ptr,
           b.out.fixed.end_ofs,
           b.out.fixed.taken,
           b.out.fixed.target,
           redirect.pred.end_ofs,
           redirect.pred.taken,
           redirect.pred.target
           ));
    end
    if (b.out.override == OVR_FALL) cnt_override_fall++;
    else cnt_override_jal++;
    foreach (jump_starts[k])
      if (b.start == jump_starts[k] && b.out.override == OVR_JAL) cnt_jump_end[k]++;
  endtask

  // A trim moves the end of a decided block earlier to a conditional branch, which the group then
  // ends at with the new target, clears its taken flag, or names another micro-op or a parcel inside
  // one, which leaves the group as it is and is refused one cycle after the port shows the group.
  task automatic choose_trim();
    block_c b;
    bit in_c2;
    int kind;
    int i;
    int last;
    int cands[$];
    b = null;
    in_c2 = 1'b0;
    foreach (served_q[k]) begin
      block_c c;
      c = served_q[k];
      // the s3 override trims a block once
      if (c.closed || c.delivered != 0 || c.out.override != OVR_NONE || c.trimmed) continue;
      if (u_dut.c3_valid_r && u_dut.c3_ptr_r == c.ptr) begin
        b = c;
        in_c2 = 1'b0;
      end else if (u_dut.c2_valid_r && !u_dut.c2_first_r && u_dut.c2_ptr_r == c.ptr) begin
        b = c;
        in_c2 = 1'b1;
      end
    end
    if (b == null || b.out.uop.size() == 0) return;
    kind = pick(0, 3);
    last = b.out.uop.size() - 1;
    foreach (b.out.uop[k]) begin
      logic br;
      br = b.out.uop[k].op.cls == CLS_BRANCH;
      if ((kind == 0 && br) || (kind == 1 && !br) || (kind == 2 && b.out.uop[k].op.npar != 0))
        cands.push_back(k);
    end
    if (kind == 3 ? !b.out.uop[last].pred_taken : (cands.size() == 0)) return;
    if (!b.lines_checked) begin
      check_lines(b);
      b.lines_checked = 1'b1;
    end

    trim_valid = 1'b1;
    trim = '0;
    trim.ptr = b.ptr;
    if (kind == 3) begin
      trim.end_ofs = b.out.uop[last].ofs;
      b.out.uop[last].pred_taken = 1'b0;
      b.out.uop[last].pred_target = '0;
    end else begin
      i = cands[pick(0, cands.size()-1)];
      trim.end_ofs = b.out.uop[i].ofs - knp_ofs_t'(kind == 2);
      trim.taken = 1'b1;
      trim.target = knp_vaddr_t'({$urandom, $urandom}) & ~knp_vaddr_t'(1);
      if (kind == 0) begin
        while (b.out.uop.size() > i + 1) begin
          void'(b.out.uop.pop_back());
          void'(b.out.first.pop_back());
        end
        b.out.uop[i].pred_taken  = 1'b1;
        b.out.uop[i].pred_target = trim.target;
      end else begin
        trim_watch = b;
      end
    end
    b.trimmed = 1'b1;
    cnt_trim_kind[kind]++;
    if (in_c2) cnt_trim_c2++;
  endtask

  // one group of the cache stream, checked against the model
  task automatic check_output();
    block_c b;
    int lanes;
    if (!out_valid) return;
    if ((out_lane_valid & (out_lane_valid + 1'b1)) != '0) fail("output lanes not contiguous");
    if (!out_ready) begin
      cnt_backpressure++;
      return;
    end
    last_out = cycle;
    if (flush_hits(flush, out_uop[0].ptr)) return;
    b = null;
    foreach (served_q[i]) begin
      if (!served_q[i].closed) begin
        b = served_q[i];
        break;
      end
    end
    if (b == null || out_uop[0].ptr != b.ptr) begin
      fail($sformatf(
           "group of block %0d, but the next served block is %0d",
           out_uop[0].ptr,
           (b == null) ? -1 : int'(b.ptr)
           ));
      return;
    end
    if (!b.lines_checked) begin
      check_lines(b);
      b.lines_checked = 1'b1;
    end
    lanes = $countones(out_lane_valid);
    for (int j = 0; j < lanes; j++) begin
      knp_uop_t want;
      knp_uop_t seen;
      seen = out_uop[j];
      if (b.delivered >= b.out.uop.size()) begin
        fail($sformatf("block %0d at %h: extra micro-op %s", b.ptr, b.start, uop_text(seen)));
        break;
      end
      want = b.out.uop[b.delivered];
      want.src_uc = 1'b1;
      if (!want.pred_taken) want.pred_target = seen.pred_target;
      if (seen != want && $test$plusargs("debug")) begin
        $display("debug: block %0d created %0d fetched %0d, lines of its windows:", b.ptr,
                 b.create_cycle, b.fetch_cycle);
        foreach (lines[i]) begin
          if (lines[i].line.window == b.start[VA_W-1:5] ||
              lines[i].line.window == b.start[VA_W-1:5] + 1'b1)
            $display(
                "debug:   written %0d killed %0d %s",
                lines[i].wr_cycle,
                lines[i].kill_cycle,
                line_text(
                    lines[i].line
                )
            );
        end
      end
      if (seen != want) begin
        fail($sformatf(
             "block %0d at %h (end %0d taken %0b, override %0d) micro-op %0d: expected %s, seen %s",
             b.ptr,
             b.start,
             b.pred.end_ofs,
             b.pred.taken,
             b.out.override,
             b.delivered,
             uop_text(
                 want
             ),
             uop_text(
                 seen
             )
             ));
      end
      b.delivered++;
    end
    if (out_last) begin
      if (b.delivered != b.out.uop.size()) begin
        fail($sformatf(
             "block %0d at %h ended after %0d of %0d micro-ops",
             b.ptr,
             b.start,
             b.delivered,
             b.out.uop.size()
             ));
      end
      b.closed = 1'b1;
      b.close_cycle = cycle;
      done[b.ptr[FTQ_IDX_W-1:0]] = 1'b1;
      if (b.out.uop.size() > 1 && b.out.first[b.out.first.size()-1] + int'(b.start[4:1]) >= 16)
        cnt_hit_two++;
      foreach (b.out.uop[k]) if (b.out.uop[k].op.fuse != FUSE_NONE) cnt_hit_fused++;
    end
  endtask

  // tags of the chain written in the last cycle: every way of the line, its length and masks
  task automatic check_chain(chain_c c);
    knp_uc_line_t l;
    int set;
    int want_len;
    int found;
    bit [UC_CHAIN-1:0] pos_seen;
    logic [WINDOW_PARCELS:0] ends;
    logic [WINDOW_PARCELS-1:0] wide;
    logic [WINDOW_PARCELS:0] cfi;
    l = c.line;
    set = int'(l.window % SETS);
    want_len = (c.slots + int'(SLOTS) - 1) / int'(SLOTS);
    ends = '0;
    wide = '0;
    cfi = '0;
    for (int k = 0; k < int'(l.count); k++) begin
      ends[l.uop[k].last] = 1'b1;
      if (l.uop[k].op.fuse == FUSE_NONE && l.uop[k].op.npar == 2'd1) wide[l.uop[k].first] = 1'b1;
      if (is_cfi(l.uop[k].op)) cfi[l.uop[k].last] = 1'b1;
    end
    found = 0;
    pos_seen = '0;
    for (int w = 0; w < WAYS; w++) begin
      knp_uc_tag_t t;
      t = tag_mem[set%2][w][set/2];
      if (!valid_now[set][w] || t.window != l.window || t.entry != l.entry[3:0] ||
          t.asid != l.asid || t.priv != l.priv || t.mode != l.mode)
        continue;
      found++;
      if (int'(t.len) != want_len || int'(t.pos) >= want_len || pos_seen[t.pos])
        fail($sformatf(
             "line written in cycle %0d with %0d slots: way %0d has pos %0d len %0d, chain of %0d expected: %s",
             c.wr_cycle,
             c.slots,
             w,
             t.pos,
             t.len,
             want_len,
             line_text(
                 l
             )
             ));
      if (int'(t.pos) < UC_CHAIN) pos_seen[t.pos] = 1'b1;
      if (t.pos == 2'd0 && (t.last != l.last || t.ends != ends || t.wide != wide || t.cfi != cfi))
        fail($sformatf(
             "line written in cycle %0d: head tag last %0d ends %h wide %h cfi %h, expected last %0d ends %h wide %h cfi %h",
             c.wr_cycle,
             t.last,
             t.ends,
             t.wide,
             t.cfi,
             l.last,
             ends,
             wide,
             cfi
             ));
    end
    if (c.free_first) begin
      for (int w = 0; w < WAYS; w++) begin
        if (c.keep[w] && !valid_now[set][w])
          fail($sformatf(
               "line written in cycle %0d into a set with enough free ways dropped way %0d of another line: %s",
               c.wr_cycle,
               w,
               line_text(
                   l
               )
               ));
      end
    end
    if (c.dead && found != 0)
      fail($sformatf(
           "line written in cycle %0d of an invalidation that reaches it holds %0d valid ways: %s",
           c.wr_cycle,
           found,
           line_text(
               l
           )
           ));
    if (!c.dead && found != want_len)
      fail($sformatf(
           "line written in cycle %0d with %0d slots holds %0d valid ways, %0d expected: %s",
           c.wr_cycle,
           c.slots,
           found,
           want_len,
           line_text(
               l
           )
           ));
    cnt_chain++;
  endtask

  // a cancelled build no longer holds the write buffer a few cycles later
  function automatic void cancel_build(block_c b);
    b.must = 1'b0;
    if (b.free_cycle > cycle + FREE_MARGIN) b.free_cycle = cycle + FREE_MARGIN;
  endfunction

  // a build that may or may not go on is no longer required, and may hold the buffer a while
  function automatic void release_build(block_c b);
    b.must = 1'b0;
    if (b.free_cycle > cycle + MUST_SLACK) b.free_cycle = cycle + MUST_SLACK;
  endfunction

  // why a candidate may not be written in this cycle, empty when it may
  function automatic string cand_bar(cand_c c);
    longint hit_at;
    if (c.owner.fault_at >= 0) return "a faulted block";
    if (!c.owner.enabled) return "a block fetched while the cache was disabled";
    if (c.owner.squashed) return "a block squashed before the write cycle";
    if (c.owner.skipped) return "a block that never reached the aligner input";
    if (c.owner.gap) return "a block with a decoder group whose lanes are not contiguous";
    if (c.owner.inval_cycle != NEVER) return "a block fetched before an invalidation";
    hit_at = evict_hit_cycle(c.owner, cycle, 1'b0);
    if (hit_at != NEVER)
      return $sformatf("a block whose source line was evicted in cycle %0d", hit_at);
    return "";
  endfunction

  task automatic check_line_write();
    string  bad;
    cand_c  hit;
    chain_c chain;
    if (!line_wr_valid) return;
    cnt_line_wr++;

    // Cycles that never carry a write. The write is requested one cycle ahead, so the pulses,
    // the flush, the eviction and the enable of the write cycle itself do not stop it.
    if (fetch_valid && fetch_ready)
      fail($sformatf("line written in a fetch handshake cycle: %s", line_text(line_wr)));
    if (deciding) fail($sformatf("line written in a decision cycle: %s", line_text(line_wr)));
    if (cycle > last_sfence && cycle <= last_sfence + SWEEP_LAST)
      fail($sformatf(
           "line written %0d cycles into a sweep: %s", cycle - last_sfence, line_text(line_wr)));
    if (!enable_prev)
      fail($sformatf("line written after a cycle with the cache disabled: %s", line_text(line_wr)));

    // the written line, owned by a block that may write it, one that must first
    bad = "";
    hit = null;
    foreach (cands[i]) begin
      cand_c c;
      string why;
      c = cands[i];
      if (c.used || !(same_line(line_wr, c.line) || prefix_line(line_wr, c))) continue;
      why = cand_bar(c);
      if (why == "") begin
        if (hit == null || (c.owner.must && !hit.owner.must)) hit = c;
      end else begin
        bad = why;
      end
    end
    if (hit == null) begin
      if (bad != "") fail($sformatf("line written from %s: %s", bad, line_text(line_wr)));
      else fail($sformatf("line written that no block built: %s", line_text(line_wr)));
      check_capture = 1'b0;
      return;
    end
    hit.used = 1'b1;
    hit.owner.lines_written++;
    if (flush_hits(flush, hit.owner.ptr)) cnt_write_on_squash++;
    if ($test$plusargs("debug"))
      $display(
          "debug: cycle %0d line of block %0d written: %s", cycle, hit.owner.ptr, line_text(line_wr)
      );
    if (hit.owner.lines_written == hit.owner.lines_due) begin
      if (hit.owner.must) cnt_must_written++;
      hit.owner.must = 1'b0;
      hit.owner.free_cycle = cycle + FREE_MARGIN;
    end
    if (hit.due_evict != NEVER && cycle > hit.due_evict) cnt_due_defer++;
    if (hit.slots > 2 * SLOTS) cnt_chain3++;
    if (line_wr.straddle) cnt_straddle++;

    // the write frees every way of the set with the same entry and window bits
    foreach (lines[i]) begin
      if (lines[i].kill_cycle == NEVER && lines[i].line.window[11:0] == line_wr.window[11:0] &&
          lines[i].line.entry == line_wr.entry) begin
        lines[i].kill_cycle = cycle;
        lines[i].why = "a write of the same entry and window bits";
        cnt_alias++;
      end
    end
    begin
      line_c l;
      l = new();
      l.line = line_wr;
      l.wr_cycle = cycle;
      l.kill_cycle = NEVER;
      l.set = hit.set;
      l.way = hit.way;
      // a line cut to fit its chain may end before the straddler of its window
      l.spill = hit.spill && line_wr.straddle;
      l.spill_set = hit.spill_set;
      l.spill_way = hit.spill_way;
      lines.push_back(l);
    end
    chain = new();
    chain.line = line_wr;
    chain.slots = slot_count(line_wr);
    chain.wr_cycle = cycle;
    // FENCE.I, the flush and an eviction of its source lines in the write cycle leave the line
    // invalid, while an SFENCE.VMA leaves it to the sweep
    chain.dead = fence_i || flush_all ||
        (evict_valid && ((hit.set == evict_set && hit.way == evict_way) ||
                         (hit.spill && line_wr.straddle && hit.spill_set == evict_set &&
                          hit.spill_way == evict_way)));
    if (chain.dead) cnt_write_dead++;

    // Free and invalid ways are taken first, chosen in the request cycle. A way is free when it
    // is invalid or holds a line with the entry and window bits VA[16:11] of the new one.
    begin
      int set;
      int free;
      knp_uc_tag_t t;
      set = int'(line_wr.window % SETS);
      free = 0;
      chain.keep = '0;
      for (int w = 0; w < WAYS; w++) begin
        bit same;
        t = tag_mem[set%2][w][set/2];
        same = t.entry == line_wr.entry[3:0] && t.window[11:6] == line_wr.window[11:6];
        if (!valid_prev[set][w] || same) free++;
        chain.keep[w] = valid_now[set][w] && !same;
      end
      chain.free_first = free >= (chain.slots + int'(SLOTS) - 1) / int'(SLOTS) && !evict_valid &&
          !pulse_now();
      if (chain.free_first) cnt_free_first++;
    end
    chain_q.push_back(chain);
    check_way = hit.way;
    check_spill_way = hit.spill_way;

    // a fill that replaces the source line right after the write
    if (evict_q.size() == 0 && chance_permille(
            p_evict_written
        ) && ic_valid[hit.set][hit.way] && !placed_source(
            int'(hit.set), int'(hit.way)
        )) begin
      ic_valid[hit.set][hit.way] = 1'b0;
      evict_q.push_back(int'(hit.set) * IC_WAYS + int'(hit.way));
      cnt_evict_written++;
    end
  endtask

  // the decoder stream of a missed block ended: the lines its builder may write
  task automatic add_candidates(block_c b);
    knp_uc_line_t want[$];
    int slots[$];
    longint line0;
    bit buildable;
    bit free;
    line0 = longint'(b.start >> 6);
    void'(window_lines(b, b.stream, want, slots));
    foreach (want[w]) begin
      cand_c  c;
      longint own;
      longint spill;
      c = new();
      c.line = want[w];
      c.slots = slots[w];
      own = longint'(want[w].window >> 1);
      c.set = 8'(own);
      c.way = b.way[int'(own-line0)];
      spill = longint'((want[w].window + 1) >> 1);
      c.spill = want[w].straddle && spill != own && (spill - line0) < 2;
      c.spill_set = 8'(spill);
      c.spill_way = c.spill ? b.way[int'(spill-line0)] : 2'd0;
      c.owner = b;
      c.done_cycle = cycle;
      c.due_evict = NEVER;
      c.used = 1'b0;
      cands.push_back(c);
    end

    // the write buffer takes the block when it is free
    b.done_cycle = cycle;
    b.lines_due = want.size();
    b.lines_written = 0;
    buildable = b.fault_at < 0 && b.enabled && !b.squashed && !b.skipped && !b.gap &&
        b.inval_cycle == NEVER && evict_hit_cycle(b, cycle + 1, 1'b0) == NEVER && b.lines_due > 0;
    free = 1'b1;
    foreach (builds[i]) if (builds[i].free_cycle >= cycle) free = 1'b0;
    // a pulse in the fetch cycle itself leaves the build optional
    b.must = buildable && free && enable && last_disabled < b.fetch_cycle - 1 &&
        !b.pulse_fetch && evict_hit_cycle(b, cycle + 1, 1'b1) == NEVER;
    if (b.must) begin
      b.free_cycle = NEVER;
      cnt_must++;
    end else begin
      b.free_cycle = cycle + (buildable ? MUST_SLACK : FREE_MARGIN);
    end
    builds.push_back(b);
    if ($test$plusargs("debug"))
      $display(
          "debug: cycle %0d block %0d at %h fetched %0d at aligner %0d ways %0d %0d sets %0d %0d windows %0d lines %0d buildable %0b must %0b (fault %0d enabled %0b squashed %0b skipped %0b inval %0d)",
          cycle,
          b.ptr,
          b.start,
          b.fetch_cycle,
          b.blk_cycle,
          b.way[0],
          b.way[1],
          window_set(
              b, 0
          ),
          window_set(
              b, 1
          ),
          block_windows(
              b
          ),
          b.lines_due,
          buildable,
          b.must,
          b.fault_at,
          b.enabled,
          b.squashed,
          b.skipped,
          b.inval_cycle
      );
  endtask

  // invalidations of this cycle: the model's lines and the builds in flight
  task automatic apply_invalidation();
    bit every;
    bit scoped;
    every  = fence_i || flush_all || (sfence_valid && !sfence_asid_valid);
    scoped = sfence_valid && sfence_asid_valid;
    foreach (lines[i]) begin
      line_c l;
      bit kill;
      l = lines[i];
      if (l.kill_cycle != NEVER) continue;
      kill = every;
      if (scoped && translated(l.line.priv, l.line.mode) && l.line.asid == sfence_asid) kill = 1;
      if (evict_valid && ((l.set == evict_set && l.way == evict_way) ||
                          (l.spill && l.spill_set == evict_set && l.spill_way == evict_way))) begin
        kill = 1'b1;
        cnt_evict_kill++;
      end
      if (kill) begin
        l.kill_cycle = cycle;
        l.why = evict_valid ? $sformatf(
            "eviction of set %0d way %0d (line set %0d way %0d spill %0b set %0d way %0d)",
            evict_set,
            evict_way,
            l.set,
            l.way,
            l.spill,
            l.spill_set,
            l.spill_way
        ) : "flush";
      end
    end
    if (pulse_now() && $test$plusargs("debug"))
      $display(
          "debug: cycle %0d pulse fence.i %0b flush %0b sfence %0b asid %0b %0d",
          cycle,
          fence_i,
          flush_all,
          sfence_valid,
          sfence_asid_valid,
          sfence_asid
      );
    if (pulse_now()) begin
      foreach (blk_q[i]) if (blk_q[i].inval_cycle == NEVER) blk_q[i].inval_cycle = cycle;
      foreach (dec_q[i]) if (dec_q[i].inval_cycle == NEVER) dec_q[i].inval_cycle = cycle;
      foreach (cands[i]) begin
        if (!cands[i].used && cands[i].owner.inval_cycle == NEVER) begin
          cands[i].owner.inval_cycle = cycle;
          cnt_cancel++;
        end
      end
      foreach (builds[i]) cancel_build(builds[i]);
    end

    // the builder judges the eviction in the next cycle against every block fetched by now
    if (evict_valid) begin
      evict_t e;
      e.cycle = cycle;
      e.set   = int'(evict_set);
      e.way   = int'(evict_way);
      evict_log.push_back(e);
      if ($test$plusargs("debug"))
        $display("debug: cycle %0d eviction set %0d way %0d", cycle, evict_set, evict_way);
      foreach (builds[i]) begin
        if (builds[i].lines_written < builds[i].lines_due) begin
          if (evict_hits(builds[i], e, 1'b0)) begin
            if (builds[i].free_cycle > cycle + FREE_MARGIN) cnt_cancel++;
            cancel_build(builds[i]);
          end else if (evict_hits(builds[i], e, 1'b1)) release_build(builds[i]);
        end
      end
    end
  endtask

  task automatic apply_flush();
    int i;
    if (!flush.valid) return;
    i = 0;
    while (i < served_q.size()) begin
      if (flush_hits(flush, served_q[i].ptr)) begin
        track[served_q[i].ptr[FTQ_IDX_W-1:0]] = 1'b0;
        served_q.delete(i);
      end else begin
        i++;
      end
    end
    i = 0;
    while (i < blk_q.size()) begin
      if (flush_hits(flush, blk_q[i].ptr)) begin
        track[blk_q[i].ptr[FTQ_IDX_W-1:0]] = 1'b0;
        blk_q.delete(i);
      end else begin
        i++;
      end
    end
    i = 0;
    while (i < dec_q.size()) begin
      if (flush_hits(flush, dec_q[i].ptr)) begin
        dec_q[i].squashed = 1'b1;
        track[dec_q[i].ptr[FTQ_IDX_W-1:0]] = 1'b0;
        dec_q.delete(i);
      end else begin
        i++;
      end
    end
    i = 0;
    while (i < decided_q.size()) begin
      if (flush_hits(flush, decided_q[i].ptr)) decided_q.delete(i);
      else i++;
    end
    foreach (cands[k]) if (flush_hits(flush, cands[k].owner.ptr)) cands[k].owner.squashed = 1'b1;
    foreach (builds[k]) begin
      if (flush_hits(flush, builds[k].ptr)) begin
        builds[k].squashed = 1'b1;
        cancel_build(builds[k]);
      end
    end
    foreach (track[k]) begin
      if (track[k] && entry[k] != null && flush_hits(flush, entry[k].ptr)) track[k] = 1'b0;
    end
    if (pd_override != null && flush_hits(flush, pd_override.ptr)) pd_override = null;
    if (created != null && flush_hits(flush, created.ptr)) created = null;
    if (flush.all) begin
      write_ptr = flush.ptr + 1'b1;
      fetch_ptr = flush.ptr + 1'b1;
    end else if (ptr_younger(write_ptr, flush.ptr + 1'b1)) begin
      write_ptr = flush.ptr + 1'b1;
      if (ptr_younger(fetch_ptr, write_ptr)) fetch_ptr = write_ptr;
    end
  endtask

  task automatic model_reset();
    served_q.delete();
    blk_q.delete();
    dec_q.delete();
    decided_q.delete();
    cands.delete();
    builds.delete();
    chain_q.delete();
    aim_block = null;
    due_block = null;
    foreach (lines[i]) if (lines[i].kill_cycle == NEVER) lines[i].kill_cycle = cycle;
    evict_q.delete();
    foreach (track[k]) begin
      track[k] = 1'b0;
      done[k] = 1'b0;
      entry[k] = null;
      pred_write[k] = 1'b0;
    end
    write_ptr = '0;
    fetch_ptr = '0;
    commit_ptr = '0;
    created = null;
    pd_override = null;
    last_sfence = -1000;
    last_disturb = cycle;
    sweep_pulse = -1;
  endtask

  // the eviction is the fill of a line that this block was placed in
  function automatic bit own_fill(block_c b);
    for (int k = 0; k < 2; k++)
    if (window_set(b, k) == int'(evict_set) && b.way[k] == evict_way) return 1'b1;
    return 1'b0;
  endfunction

  // a kept hit whose last lookup came before a directed change of i_csr
  function automatic bit directed_csr_seen(block_c b);
    return csr_switch_cycle >= 0 && b.fetch_cycle > csr_switch_cycle &&
        sweep_last[kept_key(b.space, b.start)] < csr_switch_cycle;
  endfunction

  // evict the source line of the first window of a block's live line, in this cycle
  task automatic aim_evict(block_c b, bit expect_hit);
    int set;
    int way;
    set = -1;
    for (int i = lines.size() - 1; i >= 0; i--) begin
      if (lines[i].kill_cycle == NEVER && lines[i].line.window == b.start[VA_W-1:5] &&
          lines[i].line.entry == b.start[4:1] && lines[i].line.asid == b.space.asid &&
          lines[i].line.priv == b.space.priv && lines[i].line.mode == b.space.mode) begin
        set = int'(lines[i].set);
        way = int'(lines[i].way);
        break;
      end
    end
    if (set < 0 || !ic_valid[set][way] || placed_source(set, way)) return;
    ic_valid[set][way] = 1'b0;
    evict_valid = 1'b1;
    evict_set = 8'(set);
    evict_way = 2'(way);
    aim = AIM_NONE;
    aim_block = b;
    aim_expect = expect_hit;
    aim_cycle = cycle;
  endtask

  // one clock: drive at the falling edge, settle, react, check before the rising edge
  task automatic step();
    bit want_fetch;
    bit backend;
    bit aim_fence;
    bit s2_flush;
    bit ready0;
    bit csr_change;
    block_c fetched;
    knp_ftq_ptr_t e;

    @(negedge clk);
    cycle++;
    if (cycle > CYCLE_LIMIT) $fatal(1, "FAIL watchdog: cycle limit");
    foreach (chain_q[i]) check_chain(chain_q[i]);
    chain_q.delete();
    if (aim_block != null && cycle > aim_cycle + AIM_LIFE) aim_block = null;
    fetch_in_flush = 1'b0;
    foreach (pred_write[k]) begin
      if (pred_write[k]) ftq_pred[k] = pred_next[k];
      pred_write[k] = 1'b0;
    end
    if (served_q.size() != 0 && !served_q[0].closed &&
        cycle - ((last_out > served_q[0].fetch_cycle) ? last_out : served_q[0].fetch_cycle) >
        STALL_LIMIT)
      $fatal(
          1,
          "FAIL seed %0d: no cache output for %0d cycles, block %0d at %h fetched in cycle %0d waits",
          seed,
          STALL_LIMIT,
          served_q[0].ptr,
          served_q[0].start,
          served_q[0].fetch_cycle
      );

    fetch_valid = 1'b0;
    flush = '0;
    s2_valid = 1'b0;
    s2_ptr = '0;
    s2_pred = '0;
    fence_i = 1'b0;
    flush_all = 1'b0;
    sfence_valid = 1'b0;
    sfence_asid_valid = 1'b0;
    sfence_asid = '0;
    evict_valid = 1'b0;
    check_capture = chance(20);
    check_way = '0;
    check_spill_way = '0;
    out_ready = chance(p_ready);
    dec_ready = chance(p_dec_ready);
    blk_ready = chance(p_blk_ready);
    trim_valid = 1'b0;
    trim = knp_trim_t'({$urandom, $urandom, $urandom});

    // reset in mid-traffic
    if (reset_left == 0 && chance_permille(p_reset)) begin
      reset_left = pick(1, 4);
      cnt_reset++;
    end
    if (reset_left != 0) begin
      rst_n = 1'b0;
      fetch_valid = 1'b1;
      fetch.ptr = '0;
      fetch.start = pick_start();
      dec_valid = 1'b0;
      blk_valid = 1'b0;
      #1;
      if (fetch_ready || out_valid || redirect_valid || line_wr_valid || miss || served != '0)
        fail($sformatf(
             "offered during reset: fetch ready %0b, valid %0b, line write %0b, override %0b, miss %0b, served %h",
             fetch_ready,
             out_valid,
             line_wr_valid,
             redirect_valid,
             miss,
             served
             ));
      model_reset();
      reset_left--;
      last_out = cycle;
      trim_watch = null;
      trim_fail_expect = 1'b0;
      first_after_reset = (reset_left == 0);
      return;
    end
    rst_n = 1'b1;

    // back-end redirect, with a fence or a csr change
    backend = 1'b0;
    csr_change = 1'b0;
    if (fetch_ptr != commit_ptr && chance_permille(p_redirect)) begin
      // the back end names a block it has received
      e = commit_ptr + knp_ftq_ptr_t'($urandom % 32'(knp_ftq_ptr_t'(fetch_ptr - commit_ptr)));
      for (int k = 0; k < 4 && !done[e[FTQ_IDX_W-1:0]]; k++)
      e = commit_ptr + knp_ftq_ptr_t'($urandom % 32'(knp_ftq_ptr_t'(fetch_ptr - commit_ptr)));
      backend = done[e[FTQ_IDX_W-1:0]];
    end
    aim_fence = 1'b0;
    // A back-end redirect aimed at the block of the line held for writing, in the cycle that
    // requests the write (the line must then never be written) or in the write cycle (the line
    // is written). The builder's line register and write request are read only to aim.
    if (aim_squash != SQUASH_NONE && !backend && u_dut.u_build.ln_valid_r &&
        ((aim_squash == SQUASH_WRITE) ? u_dut.wr_go_r :
         (!u_dut.wr_go_r && !u_dut.c2_valid_r && !u_dut.sweep_busy && enable))) begin
      e = u_dut.u_build.ln_ptr_r;
      if (knp_ftq_ptr_t'(e - commit_ptr) < knp_ftq_ptr_t'(fetch_ptr - commit_ptr)) begin
        backend   = 1'b1;
        // half of the redirects in the write cycle are FENCE.I, which leaves the line invalid
        aim_fence = (aim_squash == SQUASH_WRITE) && chance(50);
        if (aim_squash == SQUASH_WRITE) cnt_squash_write++;
        else cnt_squash_request++;
        aim_squash = SQUASH_NONE;
      end
    end
    if (backend) begin
      flush.valid = 1'b1;
      flush.all = 1'b1;
      flush.ptr = e;
      fetch_in_flush = chance(p_fetch_flush);
      if (aim_fence || chance(p_fence)) begin
        fence_i = 1'b1;
        epoch++;
        cnt_fence++;
      end else if (chance(p_sfence)) begin
        sfence_valid = 1'b1;
        sfence_asid_valid = chance(60);
        sfence_asid = ASID_W'(pick(1, 3));
        if (cycle <= last_sfence + 64) cnt_sfence_restart++;
        if (sfence_asid_valid) begin
          generation[sfence_asid[1:0]]++;
          cnt_sfence_asid++;
        end else begin
          foreach (generation[k]) generation[k]++;
          bare_generation++;
          cnt_sfence_all++;
        end
        last_sfence = cycle;
      end else if (chance(p_csr)) begin
        csr_change = 1'b1;
      end
    end else if (pd_override != null) begin
      // the aligner's override of a missed block, the cycle after it was taken
      flush.valid = 1'b1;
      flush.ptr = pd_override.ptr;
      pred_next[pd_override.ptr[FTQ_IDX_W-1:0]] = pd_override.out.fixed;
      pred_write[pd_override.ptr[FTQ_IDX_W-1:0]] = 1'b1;
    end
    pd_override = null;

    // directed flush of every block, with a new address space or an SFENCE.VMA
    if (directed != DIRECTED_NONE) begin
      backend = 1'b1;
      flush = '0;
      flush.valid = 1'b1;
      flush.all = 1'b1;
      flush.ptr = fetch_ptr - 1'b1;
      if (directed == DIRECTED_SPACE) begin
        flush_all = 1'b1;
        csr.priv = PRIV_S;
        csr.satp_mode = SATP_SV39;
        csr.asid = SWEEP_ASID;
      end else if (directed == DIRECTED_CSR) begin
        // the block taken in this cycle is removed, so it may be fetched
        csr = directed_csr;
        flush_all = directed_pulse;
        fetch_in_flush = 1'b1;
        csr_switch_cycle = cycle;
        cnt_csr_directed++;
      end else begin
        sfence_valid = 1'b1;
        sfence_asid_valid = 1'b1;
        sfence_asid = directed_asid;
        generation[directed_asid[1:0]]++;
        cnt_sfence_asid++;
        last_sfence = cycle;
        sweep_pulse = cycle;
      end
      directed = DIRECTED_NONE;
      directed_flush = 1'b1;
    end

    // s2 rewrite of the block written last cycle, sometimes an override
    s2_flush = 1'b0;
    if (created != null && created_cycle == cycle - 1 && !flush_hits(
            flush, created.ptr
        ) && chance(
            p_s2
        )) begin
      s2_valid = 1'b1;
      s2_ptr = created.ptr;
      s2_pred = predict(created.space, created.start, chance(50));
      pred_next[created.ptr[FTQ_IDX_W-1:0]] = s2_pred;
      pred_write[created.ptr[FTQ_IDX_W-1:0]] = 1'b1;
      cnt_s2++;
      if (!flush.valid && chance(30)) begin
        flush.valid = 1'b1;
        flush.ptr = created.ptr;
        s2_flush = 1'b1;
      end
    end

    // invalidation inputs
    if (chance_permille(p_flush_all)) begin
      flush_all = 1'b1;
      cnt_flush_all++;
    end
    if (evict_q.size() == 0 && chance_permille(p_evict)) begin
      int set;
      int way;
      knp_vaddr_t h;
      h   = hot[pick(0, hot.size()-1)];
      set = int'(h[13:6]) + pick(0, 1);
      way = pick(0, IC_WAYS - 1);
      if (ic_valid[set%IC_SETS][way] && !placed_source(set % IC_SETS, way)) begin
        ic_valid[set%IC_SETS][way] = 1'b0;
        evict_q.push_back((set % IC_SETS) * IC_WAYS + way);
      end
    end
    // an eviction of a kept line in the decision cycle of a block that reads it
    if (aim == AIM_DECISION && evict_q.size() == 0 && decided_q.size() != 0 && !pulse_now() &&
        kept_hit(
            decided_q[0].space, decided_q[0].start
        ) && !flush_hits(
            flush, decided_q[0].ptr
        ))
      aim_evict(decided_q[0], 1'b1);

    // an eviction in the cycle that a line write of a finished block would be due
    if (due_block != null && due_cycle < cycle) due_block = null;
    if (due_block != null && due_cycle == cycle && evict_q.size() == 0) begin
      if (due_own) begin
        int set;
        set = window_set(due_block, 0);
        if (ic_valid[set][due_block.way[0]] && !placed_source(set, int'(due_block.way[0]))) begin
          ic_valid[set][due_block.way[0]] = 1'b0;
          evict_q.push_back(set * IC_WAYS + int'(due_block.way[0]));
          cnt_due_own++;
        end
      end else begin
        for (int k = 0; k < 8; k++) begin
          int set;
          int way;
          set = int'(hot[pick(0, hot.size()-1)][13:6]) + pick(0, 3);
          set = set % IC_SETS;
          way = pick(0, IC_WAYS - 1);
          if (set != window_set(
                  due_block, 0
              ) && set != window_set(
                  due_block, 1
              ) && ic_valid[set][way] && !placed_source(
                  set, way
              )) begin
            ic_valid[set][way] = 1'b0;
            evict_q.push_back(set * IC_WAYS + way);
            foreach (cands[i]) if (cands[i].owner == due_block) cands[i].due_evict = cycle;
            cnt_due_other++;
            break;
          end
        end
      end
      due_block = null;
    end

    if (evict_q.size() != 0) begin
      int v;
      v = evict_q.pop_front();
      evict_valid = 1'b1;
      evict_set = 8'(v / IC_WAYS);
      evict_way = 2'(v % IC_WAYS);
    end
    if (chance_permille(p_enable)) enable = !enable;
    if (enable_on) enable = 1'b1;
    enable_on = 1'b0;

    if (csr_change) begin
      csr.priv = chance(30) ? PRIV_M : (chance(50) ? PRIV_S : PRIV_U);
      csr.satp_mode = chance(40) ? SATP_BARE : SATP_SV39;
      csr.asid = ASID_W'(pick(1, 3));
      cnt_csr++;
    end

    // aligner input and decoder stream of missed blocks
    blk_valid = 1'b0;
    if (blk_q.size() != 0 && blk_q[0].ready_cycle <= cycle) begin
      bit busy;
      block_c b;
      b = blk_q[0];
      if (b.blk_cycle == 0) begin
        icache_place(b, busy);
        b.blk_cycle = -1;
      end
      if (evict_q.size() == 0 && !evict_valid && b.out.override == OVR_NONE && chance_permille(
              p_skip_blk
          )) begin
        // decoder stream without the block at the aligner input
        void'(blk_q.pop_front());
        b.skipped = 1'b1;
        b.blk_cycle = cycle;
        b.ready_cycle = cycle + pick(2, 4);
        dec_q.push_back(b);
        cnt_skip_blk++;
      end else if (evict_q.size() == 0 && (!evict_valid || (!own_fill(
              b
          ) && chance(
              p_blk_evict
          )))) begin
        blk_valid = 1'b1;
        if (evict_valid) cnt_blk_evict++;
        blk = '0;
        blk.ptr = b.ptr;
        blk.start = b.start;
        for (int k = 0; k < FETCH_PARCELS; k++) begin
          parcel_t p;
          p = parcel_at(b.space, b.start + knp_vaddr_t'(2 * k));
          blk.parcel[k] = p.raw;
          blk.pd[k] = predecode(p.raw);
        end
        if (b.fault_at >= 0) blk.fault[b.out.first[b.fault_at]] = FAULT_PAGE;
        blk.way[0] = b.way[0];
        blk.way[1] = b.way[1];
      end
    end
    if (!flush.valid && !backend && trim_watch == null && chance(p_trim)) choose_trim();
    dec_valid = 1'b0;
    dec_lane_valid = '0;
    dec_uop = '0;
    dec_last = 1'b0;
    if (dec_q.size() != 0 && dec_q[0].ready_cycle <= cycle) begin
      block_c b;
      b = dec_q[0];
      if (b.group == 0) begin
        b.group = chance(40) ? DEC_WIDTH : pick(1, DEC_WIDTH);
        if (b.group > b.stream.size() - b.sent) b.group = b.stream.size() - b.sent;
        b.shift = (b.group < DEC_WIDTH && chance_permille(p_gap)) ? 1 : 0;
        if (b.shift != 0 && !b.gap) begin
          b.gap = 1'b1;
          cnt_gap++;
        end
      end
      dec_valid = 1'b1;
      for (int k = 0; k < b.group; k++) begin
        dec_lane_valid[k+b.shift] = 1'b1;
        dec_uop[k+b.shift] = b.stream[b.sent+k];
      end
      dec_last = b.sent + b.group == b.stream.size();
    end

    #1;
    // an override from the cache becomes a flush of the younger blocks
    if (redirect_valid) begin
      check_override();
      if (!backend && (!flush.valid || s2_flush || ptr_younger(flush.ptr, redirect.ptr))) begin
        flush = '0;
        flush.valid = 1'b1;
        flush.ptr = redirect.ptr;
        pred_next[redirect.ptr[FTQ_IDX_W-1:0]] = redirect.pred;
        pred_write[redirect.ptr[FTQ_IDX_W-1:0]] = 1'b1;
      end
    end

    // new block at the write pointer, and the fetch request
    if (!flush.valid && (chance(
            p_create
        ) || first_after_reset) && int'(knp_ftq_ptr_t'(write_ptr - commit_ptr)) < FTQ_DEPTH) begin
      block_c b;
      b = new();
      b.ptr = write_ptr;
      b.start = pick_start();
      b.space = space_now();
      b.create_cycle = cycle;
      b.inval_cycle = NEVER;
      pred_next[write_ptr[FTQ_IDX_W-1:0]] = predict(b.space, b.start, chance(p_mutate));
      pred_write[write_ptr[FTQ_IDX_W-1:0]] = 1'b1;
      entry[write_ptr[FTQ_IDX_W-1:0]] = b;
      done[write_ptr[FTQ_IDX_W-1:0]] = 1'b0;
      created = b;
      created_cycle = cycle;
      write_ptr = write_ptr + 1'b1;
    end
    want_fetch = (!flush.valid || (flush.all && fetch_in_flush)) && fetch_ptr != write_ptr &&
        (chance(p_fetch) || first_after_reset);
    if (fetch_ptr != write_ptr) begin
      fetch.ptr   = fetch_ptr;
      fetch.start = entry[fetch_ptr[FTQ_IDX_W-1:0]].start;
    end else begin
      fetch.ptr   = fetch_ptr;
      fetch.start = pick_start();
    end
    fetch.bad   = 1'b0;
    fetch_valid = 1'b0;

    // an eviction of a kept line in the cycle that a block reading it is offered
    if (aim == AIM_FETCH && want_fetch && !flush.valid && !evict_valid && evict_q.size() == 0 &&
        !pulse_now() && kept_hit(
            entry[fetch_ptr[FTQ_IDX_W-1:0]].space, fetch.start
        ))
      aim_evict(entry[fetch_ptr[FTQ_IDX_W-1:0]], 1'b0);
    #1;
    ready0 = fetch_ready;
    fetch_valid = want_fetch;
    #1;
    if (fetch_ready != ready0) fail("o_fetch_ready depends on i_fetch_valid");
    if (fetch_valid && !fetch_ready) fetch_wait++;
    else fetch_wait = 0;
    if (fetch_wait > STALL_LIMIT)
      $fatal(1, "FAIL seed %0d: fetch held off for %0d cycles", seed, STALL_LIMIT);

    // served bits: decisions for last cycle's fetches, then stickiness
    deciding = 1'b0;
    foreach (decided_q[i]) if (!flush_hits(flush, decided_q[i].ptr)) deciding = 1'b1;
    if (fetch_valid && fetch_ready) track[fetch_ptr[FTQ_IDX_W-1:0]] = 1'b0;
    foreach (decided_q[i]) decide(decided_q[i]);
    decided_q.delete();
    for (int k = 0; k < FTQ_DEPTH; k++) begin
      if (track[k] && served[k] != track_value[k])
        fail($sformatf(
             "served bit %0d changed to %0b before its index was fetched again", k, served[k]));
    end

    // a refused trim answers one cycle after the port first shows the group
    if (trim_fail !== trim_fail_expect)
      fail($sformatf("trim refusal %0b, expected %0b", trim_fail, trim_fail_expect));
    trim_fail_expect = 1'b0;
    if (trim_watch != null) begin
      if (flush_hits(flush, trim_watch.ptr)) begin
        trim_watch = null;
      end else if (out_valid && out_uop[0].ptr == trim_watch.ptr) begin
        trim_fail_expect = 1'b1;
        trim_watch = null;
      end
    end

    // outputs
    check_line_write();
    check_output();
    if (miss) misses_seen++;
    if (!check_ok) fail("invalidation check: a block was served from an invalidated line");
    if (check_capture && line_wr_valid && check_have && check_dead) cnt_capture_kill++;

    // handshakes
    if (fetch_valid && fetch_ready) begin
      fetched = entry[fetch_ptr[FTQ_IDX_W-1:0]];
      fetched.fetch_cycle = cycle;
      fetched.enabled = enable || enable_prev;
      fetched.enable_fetch = enable;
      fetched.inval_cycle = NEVER;
      fetched.pulse_fetch = pulse_now();
      fetched.at_aligner = 1'b0;
      fetched.done_cycle = NEVER;
      fetched.free_cycle = NEVER;
      if (flush_hits(flush, fetched.ptr)) cnt_fetch_flush++;
      else if (fetched.space.asid != csr.asid || fetched.space.priv != csr.priv ||
               fetched.space.mode != csr.satp_mode)
        fail($sformatf("testbench: block %0d fetched under another i_csr", fetched.ptr));
      decided_q.push_back(fetched);
      fetch_ptr = fetch_ptr + 1'b1;
      cnt_blocks++;
      if (sweep_pulse >= 0 && cycle > sweep_pulse && cycle <= sweep_pulse + SWEEP_BUSY)
        sweep_busy++;
      if (first_after_reset) cnt_after_reset++;
    end
    if (aim_block != null && aim_cycle == cycle && !aim_expect &&
        !(fetch_valid && fetch_ready && fetched == aim_block))
      aim_block = null;
    if (sweep_pulse >= 0 && cycle >= sweep_pulse && cycle <= sweep_pulse + SWEEP_BUSY && !out_ready)
      sweep_held++;
    first_after_reset = 1'b0;
    if (blk_valid && blk_ready) begin
      block_c b;
      b = blk_q.pop_front();
      b.blk_cycle = cycle;
      b.at_aligner = 1'b1;
      b.ready_cycle = cycle + pick(2, 4);
      if (b.out.override != OVR_NONE && !flush_hits(flush, b.ptr)) pd_override = b;
      dec_q.push_back(b);
    end
    if (dec_valid && dec_ready) begin
      block_c b;
      b = dec_q[0];
      b.sent += b.group;
      b.group = 0;
      if (dec_last) begin
        void'(dec_q.pop_front());
        done[b.ptr[FTQ_IDX_W-1:0]] = 1'b1;
        if (!flush_hits(flush, b.ptr)) begin
          add_candidates(b);
          if (due_block == null && chance_permille(p_evict_due)) begin
            due_block = b;
            due_cycle = cycle + (chance(70) ? 1 : 2);
            due_own   = chance(50);
          end
        end
      end
    end

    if ($test$plusargs("trace"))
      $display(
          "trace: cycle %0d out_valid %0b ready %0b lanes %h ptr %0d | fetch valid %0b ready %0b | dec %0b/%0b blk %0b/%0b | commit %0d fetch %0d write %0d",
          cycle,
          out_valid,
          out_ready,
          out_lane_valid,
          out_uop[0].ptr,
          fetch_valid,
          fetch_ready,
          dec_valid,
          dec_ready,
          blk_valid,
          blk_ready,
          commit_ptr,
          fetch_ptr,
          write_ptr
      );
    if ($test$plusargs(
            "debug"
        ) && (flush.valid || redirect_valid || (out_valid && out_ready) ||
              (fetch_valid && fetch_ready)))
      $display(
          "debug: cycle %0d flush %0b all %0b incl %0b ptr %0d, override %0b ptr %0d, out %0b ptr %0d last %0b, fetch %0b ptr %0d served %h",
          cycle,
          flush.valid,
          flush.all,
          flush.inclusive,
          flush.ptr,
          redirect_valid,
          redirect.ptr,
          out_valid && out_ready,
          out_uop[0].ptr,
          out_last,
          fetch_valid && fetch_ready,
          fetch.ptr,
          served
      );

    // model updates at the end of the cycle
    apply_flush();
    apply_invalidation();
    // every block is gone after a directed flush, so the back end has nothing left to commit
    if (directed_flush) begin
      commit_ptr = fetch_ptr;
      directed_flush = 1'b0;
    end
    if (line_wr_valid || evict_valid || fence_i || flush_all || csr_change || !enable ||
        (sfence_valid && cycle != sweep_pulse))
      last_disturb = cycle;
    foreach (served_q[i]) begin
      if (served_q[i].closed && served_q[i].out.override != OVR_NONE &&
          !served_q[i].override_seen && cycle == served_q[i].close_cycle + OVERRIDE_WAIT)
        fail($sformatf(
             "block %0d at %h: no override of end %0d taken %0b",
             served_q[i].ptr,
             served_q[i].start,
             served_q[i].pred.end_ofs,
             served_q[i].pred.taken
             ));
    end
    while (served_q.size() != 0 && served_q[0].closed &&
           cycle > served_q[0].close_cycle + OVERRIDE_WAIT)
      void'(served_q.pop_front());
    while (cands.size() != 0 && cycle > cands[0].done_cycle + CAND_LIFE) void'(cands.pop_front());

    // builds that meet every condition with the write buffer free are written in time
    if (!enable) begin
      last_disabled = cycle;
      foreach (builds[i])
      if (builds[i].lines_written < builds[i].lines_due) release_build(builds[i]);
    end
    foreach (builds[i]) begin
      block_c b;
      longint from;
      b = builds[i];
      from = (last_sfence + SWEEP_LAST > b.done_cycle) ? last_sfence + SWEEP_LAST : b.done_cycle;
      if (b.must && cycle > from + MUST_SLACK) begin
        fail($sformatf(
             "block %0d at %h: %0d of %0d lines written %0d cycles after its last group, with every build condition met",
             b.ptr,
             b.start,
             b.lines_written,
             b.lines_due,
             cycle - b.done_cycle
             ));
        b.must = 1'b0;
        b.free_cycle = cycle;
      end
    end
    while (builds.size() != 0 && !builds[0].must && builds[0].free_cycle < cycle)
      void'(builds.pop_front());
    while (lines.size() != 0 && lines[0].kill_cycle < cycle - 100) void'(lines.pop_front());
    if (commit_ptr != fetch_ptr && done[commit_ptr[FTQ_IDX_W-1:0]] && chance(p_commit))
      commit_ptr = commit_ptr + 1'b1;
    enable_prev = enable;
    valid_prev  = valid_now;
  endtask

  task automatic next_cycle();
    @(posedge clk);
  endtask

  task automatic run_mix(string name, int cycles);
    int hits;
    int blocks;
    hits   = cnt_hit;
    blocks = cnt_blocks;
    repeat (cycles) next_cycle();
    $display("mix %s: %0d blocks, %0d hits", name, cnt_blocks - blocks, cnt_hit - hits);
  endtask

  function automatic void quiet();
    p_redirect = 20;
    p_fence = 0;
    p_sfence = 0;
    p_flush_all = 0;
    p_evict = 0;
    p_enable = 0;
    p_reset = 0;
    p_mutate = 10;
    p_fault = 2;
    p_cold = 3;
    p_loop = 80;
    p_evict_written = 0;
    p_skip_blk = 0;
    // i_enable changes at the falling edge like every other input
    enable_on = 1'b1;
    p_csr = 30;
    p_s2 = 30;
    p_commit = 60;
    p_fetch_flush = 30;
    p_blk_evict = 50;
    p_evict_due = 0;
    p_gap = 0;
    strict_hits = 1'b0;
    aim = AIM_NONE;
    fault_first = 1'b0;
    p_fetch = 80;
    p_create = 80;
    p_ready = 85;
    p_dec_ready = 85;
    p_blk_ready = 85;
    p_trim = 0;
  endfunction

  // back-to-back fetch of the windows that hit, with no stimulus that writes or invalidates
  function automatic void sweep_knobs();
    quiet();
    p_redirect = 0;
    p_csr = 0;
    p_mutate = 0;
    p_fault = 0;
    p_cold = 0;
    p_loop = 100;
    p_s2 = 0;
    p_commit = 100;
    p_fetch = 100;
    p_create = 100;
    p_ready = 100;
    p_dec_ready = 100;
    p_blk_ready = 100;
  endfunction

  // one SFENCE.VMA for another ASID under back-to-back fetch
  task automatic sweep_round(asid_t asid, bit c2_empty);
    longint pulse;
    string  c2;
    c2 = "busy";
    if (c2_empty) c2 = "empty";
    foreach (loop_starts[i]) begin
      if (!kept_hit(space_now(), loop_starts[i]))
        fail($sformatf(
             "sweep timing: window %h has no hit since the last write before the fence",
             loop_starts[i]
             ));
    end
    if (c2_empty) begin
      p_fetch = 0;
      repeat (3) next_cycle();
      p_fetch = 100;
    end
    sweep_busy = 0;
    sweep_kept = 0;
    sweep_edge = 1'b0;
    sweep_held = 0;
    sweep_first_hit = NEVER;
    directed_asid = asid;
    directed = DIRECTED_SFENCE;
    repeat (SWEEP_LAST + 1 + 2 * SWEEP_KEPT_MIN) next_cycle();
    pulse = sweep_pulse;
    $display(
        "sweep: SFENCE.VMA for ASID %0d in cycle %0d (C2 %s), %0d fetches in the next %0d cycles, first hit fetched %0d cycles after it, %0d hits checked",
        asid, pulse, c2, sweep_busy, SWEEP_BUSY, sweep_first_hit, sweep_kept);

    // The sweep end is exact only without pauses. With the queue ready from the pulse on no hit
    // waits in C2, and a fetch in every cycle keeps in C2 only blocks fetched during the sweep,
    // which are never looked up.
    if (sweep_held != 0)
      fail($sformatf(
           "sweep timing: queue not ready in %0d of the %0d cycles from the fence",
           sweep_held,
           SWEEP_BUSY + 1
           ));
    if (sweep_busy != SWEEP_BUSY)
      fail($sformatf(
           "sweep timing: %0d fetches taken in the %0d cycles after the fence",
           sweep_busy,
           SWEEP_BUSY
           ));
    if (sweep_kept < SWEEP_KEPT_MIN)
      fail($sformatf(
           "sweep timing: %0d blocks of kept lines checked after the sweep, %0d needed",
           sweep_kept,
           SWEEP_KEPT_MIN
           ));
    if (!sweep_edge)
      fail(
          $sformatf(
          "sweep timing: no block of a kept line fetched %0d cycles after the fence", SWEEP_LAST + 1
          ));
  endtask

  // lines of one ASID are built, confirmed by hits, and then must survive sweeps for two others
  task automatic sweep_timing();
    knp_vaddr_t saved[$];
    knp_vaddr_t kept [$];
    saved = loop_starts;
    loop_starts.delete();
    for (int k = 0; k < 12; k++) loop_starts.push_back(48'h0000_8004_0000 + 48'(k) * 48'h440);
    sweep_knobs();
    directed = DIRECTED_SPACE;
    run_mix("sweep windows", 1000);

    // windows whose last lookup hit
    foreach (loop_starts[i]) begin
      longint key;
      key = kept_key(space_now(), loop_starts[i]);
      if (sweep_last.exists(key) && sweep_last[key] >= 0) kept.push_back(loop_starts[i]);
    end
    if (kept.size() < 4)
      fail($sformatf("sweep timing: %0d of %0d windows hit", kept.size(), loop_starts.size()));
    loop_starts = kept;
    run_mix("sweep hits", 200);

    // misses inside the sweep end in a fault, so that no line is built from them
    p_fault = 100;
    fault_first = 1'b1;
    sweep_round(16'd2, 1'b0);
    sweep_round(16'd3, 1'b0);
    sweep_round(16'd2, 1'b1);

    sweep_pulse = -1;
    loop_starts = saved;
  endtask

  // hot windows of one key whose lines are confirmed by hits
  task automatic warm_kept(knp_vaddr_t base, string name);
    knp_vaddr_t kept[$];
    loop_starts.delete();
    for (int k = 0; k < 12; k++) loop_starts.push_back(base + 48'(k) * 48'h440);
    sweep_knobs();
    directed = DIRECTED_SPACE;
    run_mix({name, " windows"}, 1000);
    foreach (loop_starts[i]) begin
      longint key;
      key = kept_key(space_now(), loop_starts[i]);
      if (sweep_last.exists(key) && sweep_last[key] >= 0) kept.push_back(loop_starts[i]);
    end
    if (kept.size() < 4)
      fail($sformatf("%s: %0d of %0d windows hit", name, kept.size(), loop_starts.size()));
    loop_starts = kept;
    run_mix({name, " hits"}, 200);
  endtask

  // evictions of a kept line in the decision and fetch cycles of a block that reads it, then
  // evictions in the cycle after a block's last group, when its write is due
  task automatic evict_timing();
    knp_vaddr_t saved[$];
    int decide_seen;
    int fetch_seen;
    saved = loop_starts;
    warm_kept(48'h0000_8006_0000, "eviction timing");
    strict_hits = 1'b1;
    decide_seen = cnt_evict_decide;
    fetch_seen  = cnt_evict_fetch;
    for (int r = 0; r < 24; r++) begin
      aim = (r % 2 == 0) ? AIM_DECISION : AIM_FETCH;
      for (int k = 0; k < 200 && aim != AIM_NONE; k++) next_cycle();
      aim = AIM_NONE;
      repeat (80) next_cycle();
    end
    $display(
        "eviction timing: %0d hits with the eviction in the decision cycle, %0d misses with it in the fetch cycle",
        cnt_evict_decide - decide_seen, cnt_evict_fetch - fetch_seen);
    strict_hits = 1'b0;

    // misses that rebuild, each last group followed by an eviction
    p_evict = 10;
    p_loop = 70;
    p_cold = 20;
    p_evict_due = 1000;
    run_mix("eviction at a due write", 3000);
    p_evict_due = 0;
    loop_starts = saved;
  endtask

  // back-end redirects that squash the block of a held line in the cycle of its write request
  // and in its write cycle, on misses that build
  task automatic squash_timing();
    int request_seen;
    int write_seen;
    quiet();
    p_cold = 30;
    p_loop = 60;
    p_redirect = 0;
    request_seen = cnt_squash_request;
    write_seen = cnt_squash_write;
    for (int r = 0; r < 40; r++) begin
      aim_squash = (r % 2 == 0) ? SQUASH_REQUEST : SQUASH_WRITE;
      for (int k = 0; k < 300 && aim_squash != SQUASH_NONE; k++) next_cycle();
      aim_squash = SQUASH_NONE;
      repeat (40) next_cycle();
    end
    $display(
        "squash timing: %0d held lines squashed in their request cycle, %0d in their write cycle",
        cnt_squash_request - request_seen, cnt_squash_write - write_seen);
  endtask

  function automatic parcel_t blank_parcel();
    parcel_t p;
    p.len32 = 1'b0;
    p.kind = K_OTHER;
    p.rd = '0;
    p.rs1 = '0;
    p.op = '0;
    p.raw = '0;
    return p;
  endfunction

  // A loop of 16-bit ALU instructions closed by a direct jump back to its start in the last
  // parcels of an aligned window: C.J in parcel 15, a JAL with rd x1 in parcels 14 and 15, and a
  // JAL with rd x0 in parcels 15 and 16. With the btbs off each block is predicted to fall through
  // to its fall-through end, so every hit must turn into the jump override.
  task automatic jump_ends();
    knp_vaddr_t saved[$];
    int seen[3];
    saved = loop_starts;
    jump_starts.delete();
    for (int k = 0; k < 3; k++) begin
      knp_vaddr_t base;
      parcel_t p;
      int at;
      base = 48'h0000_8003_0040 + 48'(k) * 48'h1040;
      at   = (k == 1) ? 14 : 15;
      for (int i = 0; i < at; i++) begin
        p = blank_parcel();
        p.rd = 5'(8 + i % 4);
        p.rs1 = p.rd;
        p.op.cls = CLS_ALU;
        p.op.use_imm = 1'b1;
        p.op.rd_rf = RF_INT;
        p.op.rd = p.rd;
        p.op.rs1_rf = RF_INT;
        p.op.rs1 = p.rd;
        p.op.imm = 32'd1;
        p.raw = {3'b000, 1'b0, p.rd, 5'd1, 2'b01};
        placed[base+knp_vaddr_t'(2*i)] = p;
      end
      p = blank_parcel();
      p.kind = K_JAL;
      p.len32 = (k != 0);
      p.rd = (k == 1) ? 5'd1 : 5'd0;
      p.op.cls = CLS_JUMP;
      p.op.use_pc = 1'b1;
      p.op.rd_rf = (k == 1) ? RF_INT : RF_NONE;
      p.op.rd = p.rd;
      p.op.imm = -32'(2 * at);
      p.op.npar = p.len32 ? 2'd1 : 2'd0;
      p.raw = p.len32 ? {4'b0000, p.rd, 7'b1101111} : {3'b101, 11'd0, 2'b01};
      placed[base+knp_vaddr_t'(2*at)] = p;
      if (p.len32) begin
        p = blank_parcel();
        placed[base+knp_vaddr_t'(2*at+2)] = p;
      end
      jump_starts.push_back(base);
    end
    foreach (seen[k]) seen[k] = cnt_jump_end[k];

    sweep_knobs();
    btb_off = 1'b1;
    loop_starts = jump_starts;
    run_mix("jumps at the window end", 1500);
    btb_off = 1'b0;
    $display(
        "jumps at the window end: overrides at a hit of C.J in parcel 15 %0d, JAL in 14-15 %0d, JAL in 15-16 %0d",
        cnt_jump_end[0] - seen[0], cnt_jump_end[1] - seen[1], cnt_jump_end[2] - seen[2]);
    foreach (seen[k]) begin
      if (cnt_jump_end[k] == seen[k])
        fail($sformatf(
             "jumps at the window end: no jump override at a hit of the block at %h", jump_starts[k]
             ));
    end
    loop_starts = saved;
  endtask

  // a new i_csr with a flush of every block, and the old key's lines found again on return
  task automatic csr_round(knp_csr_t to, bit pulse, int cycles);
    string name;
    directed_csr = to;
    directed_pulse = pulse;
    directed = DIRECTED_CSR;
    name = $sformatf("csr asid %0d priv %0d mode %0d", to.asid, to.priv, to.satp_mode);
    if (pulse) name = {name, " with FLUSH.UC"};
    run_mix(name, cycles);
  endtask

  task automatic csr_timing();
    knp_vaddr_t saved[$];
    knp_csr_t home;
    knp_csr_t other;
    int kept_seen;
    int hits;
    saved = loop_starts;
    warm_kept(48'h0000_800a_0000, "csr");
    home = csr;
    other = csr;
    other.asid = 16'd3;
    kept_seen = cnt_csr_kept;

    // no line is built under the other key, so the home lines stay kept
    p_fault = 100;
    fault_first = 1'b1;
    strict_hits = 1'b1;
    for (int r = 0; r < 3; r++) begin
      other.priv = (r == 2) ? PRIV_U : PRIV_S;
      other.satp_mode = (r == 1) ? SATP_BARE : SATP_SV39;
      hits = cnt_hit;
      csr_round(other, 1'b0, 150);
      if (cnt_hit != hits)
        fail($sformatf("csr: %0d hits under a key with no lines", cnt_hit - hits));
      csr_round(home, 1'b0, 150);
    end
    if (cnt_csr_kept == kept_seen) fail("csr: no kept line hit after a return to its key");

    // with FLUSH.UC in the cycle of the change nothing hits on return
    csr_round(other, 1'b1, 100);
    hits = cnt_hit;
    csr_round(home, 1'b0, 150);
    if (cnt_hit != hits)
      fail($sformatf("csr: %0d hits after FLUSH.UC with no line built since", cnt_hit - hits));
    strict_hits = 1'b0;
    loop_starts = saved;
  endtask

  initial forever step();

  // outputs are quiet in the first reset cycle too, whatever the state before it
  initial begin
    #4;
    if (fetch_ready || out_valid || redirect_valid || line_wr_valid || miss || served != '0)
      fail($sformatf(
           "offered in the first reset cycle: fetch ready %0b, valid %0b, line write %0b, override %0b, miss %0b, served %h",
           fetch_ready,
           out_valid,
           line_wr_valid,
           redirect_valid,
           miss,
           served
           ));
  end

  initial begin
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    csr = '0;
    csr.priv = PRIV_S;
    csr.satp_mode = SATP_SV39;
    csr.asid = 16'd1;
    enable = 1'b1;
    enable_prev = 1'b1;
    fetch_valid = 1'b0;
    fetch = '0;
    flush = '0;
    s2_valid = 1'b0;
    s2_ptr = '0;
    s2_pred = '0;
    out_ready = 1'b0;
    dec_valid = 1'b0;
    dec_lane_valid = '0;
    dec_uop = '0;
    dec_last = 1'b0;
    dec_ready = 1'b0;
    blk_valid = 1'b0;
    blk = '0;
    blk_ready = 1'b0;
    fence_i = 1'b0;
    flush_all = 1'b0;
    sfence_valid = 1'b0;
    sfence_asid_valid = 1'b0;
    sfence_asid = '0;
    evict_valid = 1'b0;
    evict_set = '0;
    evict_way = '0;
    check_capture = 1'b0;
    check_way = '0;
    check_spill_way = '0;
    aim = AIM_NONE;
    aim_squash = SQUASH_NONE;
    aim_block = null;
    strict_hits = 1'b0;
    btb_off = 1'b0;
    foreach (cnt_jump_end[k]) cnt_jump_end[k] = 0;
    trim_valid = 1'b0;
    trim = '0;
    trim_watch = null;
    trim_fail_expect = 1'b0;
    p_trim = 0;
    due_block = null;
    directed_csr = '0;
    directed_pulse = 1'b0;
    fetch_in_flush = 1'b0;
    csr_switch_cycle = -1;
    last_disabled = -10;
    deciding = 1'b0;
    directed = DIRECTED_NONE;
    directed_asid = '0;
    directed_flush = 1'b0;
    sweep_busy = 0;
    sweep_kept = 0;
    sweep_edge = 1'b0;
    sweep_held = 0;
    sweep_first_hit = NEVER;
    epoch = '0;
    bare_generation = '0;
    foreach (generation[k]) generation[k] = '0;
    foreach (ftq_pred[k]) ftq_pred[k] = '0;
    foreach (ic_valid[s, y]) ic_valid[s][y] = 1'b0;
    cycle = 0;
    errors = 0;
    last_out = 0;
    fetch_wait = 0;
    created = null;
    pd_override = null;
    model_reset();

    // hot windows: several tags in one set, a window pair in one i-cache line, and a page end
    for (int k = 0; k < 4; k++) hot.push_back(48'h0000_8000_0140 + 48'(k) * 48'h4000);
    hot.push_back(48'h0000_8000_0160);
    hot.push_back(48'h0000_8000_0fe0);
    hot.push_back(48'h0000_8000_0a00);
    hot.push_back(48'h0000_8000_2a00);
    hot.push_back(48'h0000_8001_07a0);

    // sanity of the program: predecode agrees with the parcel kinds
    for (int k = 0; k < 2000; k++) begin
      parcel_t p;
      knp_pd_t pd;
      p  = parcel_at(space_now(), 48'h8000_0000 + 48'(2 * k));
      pd = predecode(p.raw);
      if (pd.len32 != p.len32 || (pd.cfi != PD_NONE) != (p.kind inside {K_BRANCH, K_JAL, K_JALR}))
        fail($sformatf("testbench program: parcel %0d predecodes as %p", k, pd));
    end

    p_loop = 0;
    for (int k = 0; k < 12; k++) loop_starts.push_back(pick_start());

    quiet();
    p_loop = 90;
    p_csr = 0;
    p_trim = 10;
    reset_left = 2;
    run_mix("warm", MIX_CYCLES);

    quiet();
    p_evict = 15;
    p_evict_written = 100;
    p_flush_all = 2;
    p_redirect = 25;
    p_fence = 20;
    p_sfence = 40;
    run_mix("invalidations", MIX_CYCLES);

    quiet();
    p_redirect = 15;
    p_sfence = 70;
    p_evict = 5;
    run_mix("sweeps", MIX_CYCLES);

    quiet();
    p_loop = 40;
    p_enable = 3;
    p_mutate = 30;
    p_ready = 40;
    p_dec_ready = 50;
    p_blk_ready = 50;
    p_trim = 10;
    run_mix("disable and backpressure", MIX_CYCLES);

    quiet();
    p_evict = 10;
    p_evict_written = 50;
    p_flush_all = 1;
    p_redirect = 25;
    p_fence = 10;
    p_sfence = 30;
    p_reset = 1;
    p_fault = 5;
    p_trim = 10;
    run_mix("resets", MIX_CYCLES);

    // stale source ways: decoder streams of blocks never seen at the aligner input, and fills
    // that replace the source line of each new line
    quiet();
    p_loop = 90;
    p_skip_blk = 400;
    p_evict = 10;
    p_evict_written = 500;
    run_mix("aligner skipped", MIX_CYCLES / 2);

    sweep_timing();
    evict_timing();
    csr_timing();
    squash_timing();
    jump_ends();

    // probe only: decoder groups with a hole below their lanes, which the design's own input
    // assertion on contiguous lanes rejects
    if ($test$plusargs("gap_probe")) begin
      quiet();
      p_gap = 300;
      run_mix("lane gaps", 2000);
    end

    // drain
    quiet();
    p_create = 0;
    p_redirect = 0;
    p_ready = 100;
    repeat (400) next_cycle();
    if (served_q.size() != 0 && !served_q[served_q.size()-1].closed)
      fail($sformatf("%0d served blocks never delivered", served_q.size()));

    $display(
        "coverage: blocks %0d, hits %0d (two windows %0d, fused micro-ops %0d), misses %0d (o_miss %0d)",
        cnt_blocks, cnt_hit, cnt_hit_two, cnt_hit_fused, unserved, misses_seen);
    $display(
        "coverage: overrides fall-through %0d jump %0d, fused %0d, blocks splitting a pair %0d, s2 %0d",
        cnt_override_fall, cnt_override_jal, cnt_fused, cnt_split_pair, cnt_s2);
    $display("coverage: lines %0d (three ways %0d, straddle %0d), builds cancelled %0d, faults %0d",
             cnt_line_wr, cnt_chain3, cnt_straddle, cnt_cancel, cnt_fault);
    $display(
        "coverage: fence.i %0d, flush %0d, sfence asid %0d all %0d restart %0d, evictions of lines %0d",
        cnt_fence, cnt_flush_all, cnt_sfence_asid, cnt_sfence_all, cnt_sfence_restart,
        cnt_evict_kill);
    $display(
        "coverage: csr changes %0d, resets %0d, fetch after reset %0d, misses while disabled %0d",
        cnt_csr, cnt_reset, cnt_after_reset, cnt_disabled);
    $display("coverage: evictions in the cycle after a line write %0d, blocks past the aligner %0d",
             cnt_evict_written, cnt_skip_blk);
    $display(
        "coverage: misses in a sweep %0d, other-asid hits after a sweep %0d, backpressure %0d, rewrites of a dead followed line %0d",
        cnt_sweep_miss, cnt_other_asid_hit, cnt_backpressure, cnt_capture_kill);
    $display(
        "coverage: evictions in a decision cycle %0d, in a fetch cycle %0d, at a due write own %0d other %0d (writes after it %0d)",
        cnt_evict_decide, cnt_evict_fetch, cnt_due_own, cnt_due_other, cnt_due_defer);
    $display(
        "coverage: builds due %0d written %0d, chains read back %0d, lines freed by a write %0d, fetches in a flush cycle %0d, aligner in an eviction cycle %0d",
        cnt_must, cnt_must_written, cnt_chain, cnt_alias, cnt_fetch_flush, cnt_blk_evict);
    $display(
        "coverage: directed csr changes %0d, kept hits across them %0d, strict hits %0d, lane gaps %0d",
        cnt_csr_directed, cnt_csr_kept, cnt_strict, cnt_gap);
    $display(
        "coverage: trims at a branch %0d, of the taken flag %0d, refused at another micro-op %0d and inside one %0d, decisions held in c2 %0d",
        cnt_trim_kind[0], cnt_trim_kind[3], cnt_trim_kind[1], cnt_trim_kind[2], cnt_trim_c2);
    $display(
        "coverage: directed squashes at a write request %0d and at a write %0d, lines written in a squash cycle %0d, lines invalidated in their write cycle %0d, writes into free ways checked %0d",
        cnt_squash_request, cnt_squash_write, cnt_write_on_squash, cnt_write_dead, cnt_free_first);
    if (misses_seen > unserved)
      fail($sformatf("%0d miss pulses for %0d missed blocks", misses_seen, unserved));
    if (cnt_hit == 0 || cnt_hit_two == 0 || cnt_line_wr == 0 || cnt_chain3 == 0 ||
        cnt_straddle == 0 || cnt_fence == 0 || cnt_flush_all == 0 || cnt_sfence_asid == 0 ||
        cnt_sfence_all == 0 || cnt_sfence_restart == 0 || cnt_evict_kill == 0 ||
        cnt_cancel == 0 || cnt_evict_written == 0 || cnt_skip_blk == 0 || cnt_csr == 0 || cnt_reset == 0 || cnt_after_reset == 0 ||
        cnt_s2 == 0 || cnt_fault == 0 || cnt_disabled == 0 || cnt_sweep_miss == 0 ||
        cnt_override_fall == 0 || cnt_split_pair == 0 || misses_seen == 0 ||
        cnt_evict_decide == 0 || cnt_evict_fetch == 0 || cnt_due_own == 0 || cnt_due_other == 0 ||
        cnt_due_defer == 0 || cnt_must_written == 0 || cnt_chain == 0 || cnt_fetch_flush == 0 ||
        cnt_blk_evict == 0 || cnt_csr_kept == 0 || cnt_squash_request == 0 ||
        cnt_squash_write == 0 || cnt_write_on_squash == 0 || cnt_write_dead == 0 ||
        cnt_free_first == 0 || cnt_trim_kind[0] == 0 || cnt_trim_kind[1] == 0 ||
        cnt_trim_kind[2] == 0 || cnt_trim_kind[3] == 0 || cnt_trim_c2 == 0) begin
      fail("a stimulus class was never exercised");
    end
    if (errors != 0) $fatal(1, "FAIL %0d errors", errors);
    $display("PASS uc: %0d cycles, %0d blocks", cycle, cnt_blocks);
    $finish;
  end

endmodule
