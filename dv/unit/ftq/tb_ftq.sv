module tb_ftq;
  import knp_pkg::*;
  import knp_perc_pkg::*;
  import knp_ind_pkg::*;

  localparam longint unsigned BASE = 64'h8000_0000;
  localparam int unsigned PAGES = 3;
  localparam int unsigned NPAR = PAGES * 2048;
  localparam int unsigned WATCHDOG = 5000;
  localparam int unsigned C3_DELAY = 3;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // knobs
  string test_name;
  int unsigned seed = 1;
  int unsigned fetch_ready_pct = 80;
  int unsigned be_stall_pct = 20;
  int unsigned exc_pct = 0;
  int unsigned fence_pct = 0;
  int unsigned commit_delay_max = 3;
  int unsigned pd_with_redirect = 0;
  bit be_hold = 0;
  bit debug = 0;

  logic l0_en = 1'b1;

  // forced fence-like redirect at one pc, optionally to a given target
  knp_vaddr_t force_pc = '0;
  logic [XLEN-1:0] force_target = '0;
  logic [15:0] exp_pc_hi;
  logic [15:0] bad_hi_seen[$];

  // csr: bare m-mode
  knp_csr_t csr;

  // dut wiring
  logic [XLEN-1:0] boot_addr;
  logic [15:0] pc_hi;
  knp_vaddr_t s1_pc;
  logic l0_hit;
  knp_pred_t l0_pred;
  logic s0_valid;
  knp_vaddr_t s0_pc;
  logic l1_valid;
  knp_vaddr_t l1_pc;
  logic l1_hit;
  knp_pred_t l1_pred;
  knp_btb_meta_t l1_meta;
  logic s0_block;
  logic btb_ready;
  logic l0_wr_valid;
  knp_vaddr_t l0_wr_pc;
  logic l0_wr_keep;
  knp_pred_t l0_wr_pred;
  logic wr_valid;
  knp_vaddr_t wr_start;
  logic wr_bad;
  knp_pred_t wr_pred;
  logic [GHIST_W-1:0] wr_ghist;
  logic [PHIST_W-1:0] wr_phist;
  knp_ftq_ptr_t wr_ptr;
  logic room;
  logic s2_valid;
  knp_ftq_ptr_t s2_ptr;
  knp_pred_t s2_pred;
  knp_btb_meta_t s2_meta;
  logic s2_override;
  logic s3_valid;
  logic s3_full;
  knp_ftq_ptr_t s3_ptr;

  // the perceptron is left out here: never ready, so no block carries sums or overrides in s3
  logic s3_override;
  logic s3_perc;
  knp_dir_src_e [1:0] s2_src;
  knp_pred_t s3_pred;
  knp_perc_sum_t [PERC_BANKS-1:0] s3_sum;
  logic                           s3_started;
  logic                           s3_trim;
  logic                           trim_fail;
  knp_pred_t                      trim_pred;
  knp_vaddr_t [1:0] l1_target;
  logic perc_s0_valid;
  logic [GHIST_W-1:0] perc_s0_ghist;
  logic [PHIST_W-1:0] perc_s0_phist;
  logic perc_s3_valid;
  logic wr_perc_valid;
  knp_perc_idxs_t wr_perc_idx;
  logic perc_train_valid;
  knp_perc_train_t perc_train;
  logic restart_valid;
  logic restart_redirect;
  logic [XLEN-1:0] restart_target;
  knp_vaddr_t restart_start;
  knp_pred_t restart_pred;
  logic [GHIST_W-1:0] restart_ghist;
  logic [PHIST_W-1:0] restart_phist;

  // indirect table and return address stack, both disabled so that the l1 targets stand, but
  // looked up, pushed, popped, repaired and trained as at the top level
  knp_ras_ckpt_t restart_ras_ckpt;
  knp_vaddr_t pd_restart_start;
  knp_pred_t pd_restart_pred;
  logic [GHIST_W-1:0] pd_restart_ghist;
  logic [PHIST_W-1:0] pd_restart_phist;
  knp_ras_ckpt_t pd_restart_ras;
  logic s2_live;
  knp_ras_ckpt_t s2_ras_ckpt;
  knp_ind_meta_t s2_ind_meta;
  logic ind_train_valid;
  logic ind_train_ready;
  knp_ind_train_t ind_train;
  logic ind_s0_valid;
  knp_phist_t ind_s0_phist;
  logic ind_block;
  logic ind_s2_valid;
  logic ind_s2_hit;
  knp_vaddr_t ind_s2_target;
  knp_ind_meta_t ind_s2_meta;
  knp_ras_ckpt_t ras_ckpt;
  logic ras_push;
  logic ras_pop;
  knp_vaddr_t ras_push_addr;
  logic ras_restore;
  knp_ras_ckpt_t ras_restore_ckpt;
  logic ras_restore_push;
  logic ras_restore_pop;
  knp_vaddr_t ras_restore_addr;
  logic ras_restore_undo;

  logic redirect_valid;
  knp_redirect_t redirect;
  logic commit_valid;
  logic commit_ready;
  knp_commit_t commit;
  logic fetch_valid;
  knp_fetch_req_t fetch;
  logic fetch_ready;
  knp_ftq_ptr_t pred_rd_ptr;
  knp_pred_t pred_rd;
  knp_ftq_ptr_t final_ptr;
  knp_flush_t flush;
  logic pd_valid;
  knp_pd_redirect_t pd;
  logic train_valid;
  knp_btb_train_t train;
  logic train_ready;

  knp_bpu u_bpu (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_boot_addr       (boot_addr),
      .i_csr             (csr),
      .o_pc_hi           (pc_hi),
      .o_s1_pc           (s1_pc),
      .i_l0_hit          (l0_hit),
      .i_l0_pred         (l0_pred),
      .o_s0_valid        (s0_valid),
      .o_s0_pc           (s0_pc),
      .i_l1_valid        (l1_valid),
      .i_l1_pc           (l1_pc),
      .i_l1_hit          (l1_hit),
      .i_l1_pred         (l1_pred),
      .i_l1_meta         (l1_meta),
      .i_l1_target       (l1_target),
      .i_perc_en         (1'b0),
      .o_perc_s0_valid   (perc_s0_valid),
      .o_perc_s0_ghist   (perc_s0_ghist),
      .o_perc_s0_phist   (perc_s0_phist),
      .i_perc_ready      (1'b0),
      .i_perc_block      (1'b0),
      .i_perc_s1_idx     ('0),
      .i_perc_s3_sum     ('0),
      .i_perc_s3_dir     ('0),
      .o_perc_s3_valid   (perc_s3_valid),
      .i_ind_en          (1'b0),
      .o_ind_s0_valid    (ind_s0_valid),
      .o_ind_s0_phist    (ind_s0_phist),
      .i_ind_block       (ind_block),
      .i_ind_s2_valid    (ind_s2_valid),
      .i_ind_s2_hit      (ind_s2_hit),
      .i_ind_s2_target   (ind_s2_target),
      .i_ind_s2_meta     (ind_s2_meta),
      .i_ras_en          (1'b0),
      .i_ras_ckpt        (ras_ckpt),
      .o_ras_push        (ras_push),
      .o_ras_pop         (ras_pop),
      .o_ras_push_addr   (ras_push_addr),
      .o_ras_restore     (ras_restore),
      .o_ras_restore_ckpt(ras_restore_ckpt),
      .o_ras_restore_push(ras_restore_push),
      .o_ras_restore_pop (ras_restore_pop),
      .o_ras_restore_addr(ras_restore_addr),
      .o_ras_restore_undo(ras_restore_undo),
      .i_s0_block        (s0_block),
      .i_btb_ready       (btb_ready),
      .o_l0_wr_valid     (l0_wr_valid),
      .o_l0_wr_pc        (l0_wr_pc),
      .o_l0_wr_keep      (l0_wr_keep),
      .o_l0_wr_pred      (l0_wr_pred),
      .o_wr_valid        (wr_valid),
      .o_wr_start        (wr_start),
      .o_wr_bad          (wr_bad),
      .o_wr_pred         (wr_pred),
      .o_wr_ghist        (wr_ghist),
      .o_wr_phist        (wr_phist),
      .o_wr_perc_valid   (wr_perc_valid),
      .o_wr_perc_idx     (wr_perc_idx),
      .i_wr_ptr          (wr_ptr),
      .i_room            (room),
      .o_s2_valid        (s2_valid),
      .o_s2_ptr          (s2_ptr),
      .o_s2_pred         (s2_pred),
      .o_s2_meta         (s2_meta),
      .o_s2_override     (s2_override),
      .o_s2_src          (s2_src),
      .o_s2_live         (s2_live),
      .o_s2_ras_ckpt     (s2_ras_ckpt),
      .o_s2_ind_meta     (s2_ind_meta),
      .o_s3_valid        (s3_valid),
      .o_s3_full         (s3_full),
      .o_s3_ptr          (s3_ptr),
      .o_s3_override     (s3_override),
      .o_s3_perc         (s3_perc),
      .o_s3_pred         (s3_pred),
      .o_s3_sum          (s3_sum),
      .i_s3_started      (s3_started),
      .o_s3_trim         (s3_trim),
      .i_trim_fail       (trim_fail),
      .o_trim_pred       (trim_pred),
      .i_restart_valid   (restart_valid),
      .i_restart_redirect(restart_redirect),
      .i_restart_target  (restart_target),
      .i_restart_start   (restart_start),
      .i_restart_pred    (restart_pred),
      .i_restart_ghist   (restart_ghist),
      .i_restart_phist   (restart_phist),
      .i_restart_ras_ckpt(restart_ras_ckpt),
      .i_pd_restart_start(pd_restart_start),
      .i_pd_restart_pred (pd_restart_pred),
      .i_pd_restart_ghist(pd_restart_ghist),
      .i_pd_restart_phist(pd_restart_phist),
      .i_pd_restart_ras  (pd_restart_ras)
  );

  knp_ftq u_ftq (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_csr              (csr),
      .i_redirect_valid   (redirect_valid),
      .i_redirect         (redirect),
      .i_commit_valid     (commit_valid),
      .o_commit_ready     (commit_ready),
      .i_commit           (commit),
      .o_fetch_valid      (fetch_valid),
      .o_fetch            (fetch),
      .i_fetch_ready      (fetch_ready),
      .o_pf_valid         (),
      .o_pf               (),
      .i_pf_ready         (1'b1),
      .i_pred_rd_ptr      (pred_rd_ptr),
      .o_pred_rd          (pred_rd),
      .i_pd_redirect_valid(pd_valid),
      .i_pd_redirect      (pd),
      .i_uc_pred_rd_ptr   ('0),
      .o_uc_pred_rd       (),
      .o_final_ptr        (final_ptr),
      .o_flush            (flush),
      .o_btb_train_valid  (train_valid),
      .o_btb_train        (train),
      .i_btb_train_ready  (train_ready),
      .o_perc_train_valid (perc_train_valid),
      .o_perc_train       (perc_train),
      .i_perc_train_ready (1'b1),
      .o_ind_train_valid  (ind_train_valid),
      .o_ind_train        (ind_train),
      .i_ind_train_ready  (ind_train_ready),
      .i_wr_valid         (wr_valid),
      .i_wr_fetch_valid   (wr_valid),
      .i_wr_start         (wr_start),
      .i_wr_bad           (wr_bad),
      .i_wr_pred          (wr_pred),
      .i_wr_ghist         (wr_ghist),
      .i_wr_phist         (wr_phist),
      .i_wr_perc_valid    (wr_perc_valid),
      .i_wr_perc_idx      (wr_perc_idx),
      .o_wr_ptr           (wr_ptr),
      .o_room             (room),
      .i_s2_valid         (s2_valid),
      .i_s2_ptr           (s2_ptr),
      .i_s2_pred          (s2_pred),
      .i_s2_meta          (s2_meta),
      .i_s2_override      (s2_override),
      .i_s2_src           (s2_src),
      .i_s2_live          (s2_live),
      .i_s2_ras_ckpt      (s2_ras_ckpt),
      .i_s2_ind_meta      (s2_ind_meta),
      .i_s3_valid         (s3_valid),
      .i_s3_full          (s3_full),
      .i_s3_ptr           (s3_ptr),
      .i_s3_override      (s3_override),
      .i_s3_perc          (s3_perc),
      .i_s3_pred          (s3_pred),
      .i_s3_sum           (s3_sum),
      .i_s3_trim          (s3_trim),
      .o_s3_started       (s3_started),
      .o_trim_valid       (),
      .o_trim             (),
      .i_trim_fail        (1'b0),
      .o_trim_fail        (trim_fail),
      .i_trim_pred        (trim_pred),
      .o_redirect_src     (),
      .o_restart_valid    (restart_valid),
      .o_restart_redirect (restart_redirect),
      .o_restart_target   (restart_target),
      .o_restart_start    (restart_start),
      .o_restart_pred     (restart_pred),
      .o_restart_ghist    (restart_ghist),
      .o_restart_phist    (restart_phist),
      .o_restart_ras_ckpt (restart_ras_ckpt),
      .o_pd_restart_start (pd_restart_start),
      .o_pd_restart_pred  (pd_restart_pred),
      .o_pd_restart_ghist (pd_restart_ghist),
      .o_pd_restart_phist (pd_restart_phist),
      .o_pd_restart_ras   (pd_restart_ras)
  );

  knp_ind u_ind (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_clear           (1'b0),
      .i_en              (1'b0),
      .o_ready           (),
      .i_s0_redirect     (redirect_valid),
      .i_s0_valid        (ind_s0_valid),
      .i_s0_pc           (s0_pc),
      .i_s0_phist        (ind_s0_phist),
      .o_s0_block        (ind_block),
      .o_s2_valid        (ind_s2_valid),
      .o_s2_hit          (ind_s2_hit),
      .o_s2_target       (ind_s2_target),
      .o_s2_meta         (ind_s2_meta),
      .i_train_valid     (ind_train_valid),
      .o_train_ready     (ind_train_ready),
      .i_train           (ind_train),
      .i_ras_push        (ras_push),
      .i_ras_pop         (ras_pop),
      .i_ras_push_addr   (ras_push_addr),
      .o_ras_ckpt        (ras_ckpt),
      .i_ras_restore     (ras_restore),
      .i_ras_restore_ckpt(ras_restore_ckpt),
      .i_ras_restore_push(ras_restore_push),
      .i_ras_restore_pop (ras_restore_pop),
      .i_ras_restore_addr(ras_restore_addr),
      .i_ras_restore_undo(ras_restore_undo)
  );

  knp_btb u_btb (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_flush      (1'b0),
      .i_l0_en      (l0_en),
      .i_l1_en      (1'b1),
      .i_s0_redirect(redirect_valid),
      .i_s1_pc      (s1_pc),
      .o_l0_hit     (l0_hit),
      .o_l0_pred    (l0_pred),
      .i_s0_valid   (s0_valid),
      .i_s0_pc      (s0_pc),
      .o_s0_block   (s0_block),
      .o_ready      (btb_ready),
      .o_l1_valid   (l1_valid),
      .o_l1_pc      (l1_pc),
      .o_l1_hit     (l1_hit),
      .o_l1_pred    (l1_pred),
      .o_l1_meta    (l1_meta),
      .o_l1_target  (l1_target),
      .i_l0_wr_valid(l0_wr_valid),
      .i_l0_wr_pc   (l0_wr_pc),
      .i_l0_wr_keep (l0_wr_keep),
      .i_l0_wr_pred (l0_wr_pred),
      .i_train_valid(train_valid),
      .o_train_ready(train_ready),
      .i_train      (train)
  );

  // random numbers
  int unsigned rng_state = 32'h1234_5678;
  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction
  function automatic bit chance(int unsigned pct);
    return (rnd() % 100) < pct;
  endfunction

  // failures
  int errors = 0;
  task automatic fail(string msg);
    $display("FAIL cycle %0d: %s", cycle, msg);
    errors++;
    if (errors > 10) $fatal(1, "FAIL too many errors");
  endtask

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (rst_n && (perc_s0_valid || perc_s3_valid || s3_override || perc_train_valid || wr_perc_valid))
      fail("perceptron activity without a perceptron");
  end

  // synthetic program, one entry per parcel
  bit prog_start[NPAR];
  bit prog_len32[NPAR];
  knp_cfi_e prog_kind[NPAR];
  knp_vaddr_t prog_target[NPAR];
  int unsigned prog_bias[NPAR];
  knp_vaddr_t entry_points[$];

  function automatic int pidx(knp_vaddr_t pc);
    longint o;
    o = (longint'(pc) - longint'(BASE)) / 2;
    if (o < 0 || o >= NPAR) return -1;
    return int'(o);
  endfunction
  function automatic bit pd_len32(knp_vaddr_t pc);
    int i;
    i = pidx(pc);
    return (i < 0) ? 1'b0 : prog_len32[i];
  endfunction
  function automatic knp_cfi_e pd_kind(knp_vaddr_t pc);
    int i;
    i = pidx(pc);
    return (i < 0 || !prog_start[i]) ? CFI_NONE : prog_kind[i];
  endfunction
  function automatic knp_vaddr_t pc_of(int i);
    return knp_vaddr_t'(BASE + 2 * i);
  endfunction

  // random program: lengths, then cfis with targets at instruction starts
  task automatic gen_random_program(int unsigned cfi_pct);
    int p;
    int starts[$];
    p = 0;
    for (int i = 0; i < NPAR; i++) begin
      prog_start[i]  = 0;
      prog_len32[i]  = rnd() % 2;
      prog_kind[i]   = CFI_NONE;
      prog_target[i] = '0;
      prog_bias[i]   = 0;
    end
    while (p < NPAR - 2) begin
      prog_start[p] = 1;
      prog_len32[p] = chance(60);
      starts.push_back(p);
      p += prog_len32[p] ? 2 : 1;
    end
    foreach (starts[k]) begin
      int i;
      int u;
      i = starts[k];
      if (chance(cfi_pct)) begin
        u = rnd() % 100;
        if (u < 55) prog_kind[i] = CFI_BRANCH;
        else if (u < 70) prog_kind[i] = CFI_JUMP;
        else if (u < 82) prog_kind[i] = CFI_CALL;
        else if (u < 92) prog_kind[i] = CFI_RET;
        else prog_kind[i] = CFI_JUMP_IND;
        prog_target[i] = pc_of(starts[rnd()%starts.size()]);
        case (rnd() % 5)
          0: prog_bias[i] = 0;
          1: prog_bias[i] = 100;
          2: prog_bias[i] = 10;
          3: prog_bias[i] = 90;
          default: prog_bias[i] = 50;
        endcase
      end
    end
    // close the program with a jump back to the start
    begin
      int last;
      last = starts[starts.size()-1];
      prog_kind[last] = CFI_JUMP;
      prog_target[last] = pc_of(0);
    end
    entry_points.delete();
    for (int k = 0; k < 8; k++) entry_points.push_back(pc_of(starts[rnd()%starts.size()]));
  endtask

  task automatic clear_program();
    for (int i = 0; i < NPAR; i++) begin
      prog_start[i]  = 0;
      prog_len32[i]  = 0;
      prog_kind[i]   = CFI_NONE;
      prog_target[i] = '0;
      prog_bias[i]   = 0;
    end
    entry_points.delete();
  endtask

  // place one instruction
  task automatic put(knp_vaddr_t pc, bit len32, knp_cfi_e kind, knp_vaddr_t target,
                     int unsigned bias);
    int i;
    i = pidx(pc);
    prog_start[i] = 1;
    prog_len32[i] = len32;
    prog_kind[i] = kind;
    prog_target[i] = target;
    prog_bias[i] = bias;
  endtask

  // straight-line filler of compressed instructions
  task automatic fill16(knp_vaddr_t from, knp_vaddr_t to);
    for (knp_vaddr_t pc = from; pc < to; pc += 2) put(pc, 0, CFI_NONE, '0, 0);
  endtask

  // representable 64-bit pc for the translation mode
  function automatic bit ref_representable(logic [63:0] a);
    bit paged;
    paged = (csr.satp_mode == SATP_SV39 || csr.satp_mode == SATP_SV48) && csr.priv != PRIV_M;
    if (!paged) return a[63:48] == 0;
    if (csr.satp_mode == SATP_SV39) return (a[63:38] == '0) || (a[63:38] == '1);
    return (a[63:47] == '0) || (a[63:47] == '1);
  endfunction

  function automatic logic [15:0] seq_bad_hi();
    if ((csr.satp_mode == SATP_SV39 || csr.satp_mode == SATP_SV48) && csr.priv != PRIV_M) return '0;
    return 16'h0001;
  endfunction

  // reference rules of the block geometry and history
  function automatic knp_ofs_t ref_nominal_end(knp_vaddr_t start);
    int left;
    left = (4096 - int'(start[11:0])) / 2;
    return (left >= 16) ? 5'd15 : knp_ofs_t'(left - 1);
  endfunction

  function automatic knp_vaddr_t ref_next(knp_vaddr_t start, knp_pred_t p, output bit bad);
    logic [48:0] s;
    bad = 0;
    if (p.taken) return p.target;
    s = {1'b0, start} + 49'(2 * (int'(p.end_ofs) + 1));

    // a paged pc may wrap at 2^64 but must not step from bit 47 clear to set
    if ((csr.satp_mode == SATP_SV39 || csr.satp_mode == SATP_SV48) && csr.priv != PRIV_M)
      bad = !start[47] && s[47];
    else bad = s[48];
    return s[47:0];
  endfunction

  typedef struct {
    logic [GHIST_W-1:0] g;
    logic [PHIST_W-1:0] p;
  } hist_t;

  function automatic hist_t ref_advance(hist_t h, knp_vaddr_t start, knp_pred_t p);
    hist_t r;
    logic [47:0] cfi_pc;
    r = h;
    if (p.br_valid[0]) r.g = {r.g[GHIST_W-2:0], p.br_taken[0]};
    if (p.br_valid[1]) r.g = {r.g[GHIST_W-2:0], p.br_taken[1]};
    if (p.taken) begin
      cfi_pc = start + 48'(2 * int'(p.end_ofs));
      r.p = {r.p[PHIST_W-3:0], cfi_pc[2:1]};
    end
    return r;
  endfunction

  // history bits a prediction pushes, as a list
  function automatic string hist_list(knp_vaddr_t start, knp_pred_t p);
    string s;
    logic [47:0] cfi_pc;
    s = "";
    for (int i = 0; i < 2; i++) if (p.br_valid[i]) s = {s, p.br_taken[i] ? "1" : "0"};
    if (p.taken) begin
      cfi_pc = start + 48'(2 * int'(p.end_ofs));
      s = $sformatf("%s/%0d", s, cfi_pc[2:1]);
    end
    return s;
  endfunction

  function automatic bit pred_same(knp_pred_t a, knp_pred_t b);
    if (a.end_ofs != b.end_ofs || a.taken != b.taken || a.br_valid != b.br_valid) return 0;
    if (a.taken && (a.cfi != b.cfi || a.target != b.target)) return 0;
    for (int i = 0; i < 2; i++)
    if (a.br_valid[i] && (a.br_ofs[i] != b.br_ofs[i] || a.br_taken[i] != b.br_taken[i])) return 0;
    return 1;
  endfunction

  // cut rules of a back-end redirect
  function automatic knp_pred_t ref_cut(knp_pred_t old, knp_redirect_t r);
    knp_pred_t c;
    int n;
    c = '0;
    n = 0;
    for (int i = 0; i < 2; i++) begin
      if (old.br_valid[i] && old.br_ofs[i] < r.ofs) begin
        c.br_valid[n] = 1;
        c.br_ofs[n]   = old.br_ofs[i];
        c.br_taken[n] = old.br_taken[i];
        n++;
      end
    end
    c.end_ofs = r.ofs;
    if (r.keep) begin
      c.taken = r.taken;
      c.cfi = r.cfi;
      c.target = r.target[47:0];
      if (r.cfi == CFI_BRANCH && n < 2) begin
        c.br_valid[n] = 1;
        c.br_ofs[n]   = r.ofs;
        c.br_taken[n] = r.taken;
      end
    end
    return c;
  endfunction

  // prediction model: shadow of every entry and the expected next block
  typedef struct {
    knp_vaddr_t start;
    bit bad;
    knp_pred_t pred;
    hist_t ck;
    knp_btb_meta_t meta;
  } shadow_t;
  shadow_t sh[64];
  knp_ftq_ptr_t exp_wr_ptr;
  knp_ftq_ptr_t exp_commit_ptr;
  knp_vaddr_t exp_start;
  bit exp_bad;
  bit exp_more;
  hist_t exp_hist;
  hist_t commit_hist;

  // fetch pipeline model
  typedef struct {
    knp_ftq_ptr_t ptr;
    knp_vaddr_t start;
    bit bad;
    knp_pred_t pred;
    longint ready_at;
  } tok_t;
  tok_t c2_q[$];
  tok_t c3_q[$];
  tok_t dq[$];
  knp_ftq_ptr_t exp_fetch_ptr;

  // back end model
  knp_vaddr_t true_pc;
  knp_vaddr_t call_stack[$];
  knp_ftq_ptr_t be_next_ptr;
  bit be_wait;
  knp_commit_t cq[$];
  longint cq_at[$];
  knp_redirect_t rq[$];
  longint rq_at[$];
  knp_commit_t rq_commit[$];
  longint last_progress;

  // statistics
  longint n_fetch = 0;
  longint n_commit = 0;
  longint n_redirect = 0;
  longint n_pd = 0;
  longint n_override = 0;
  longint n_keep0 = 0;
  longint n_insts = 0;
  longint n_full = 0;
  longint n_train_stall = 0;

  // indirect training requests expected from committed indirect jumps and calls; the table is
  // disabled here, so every one of them misses and must be trained
  typedef struct {
    logic [9:0]  idx;
    logic [8:0]  tag;
    logic [47:0] target;
    bit          target_ok;
  } ind_exp_t;
  ind_exp_t ind_q[$];
  longint n_ind_train = 0;

  function automatic ind_exp_t ind_expect(knp_vaddr_t pc, logic [15:0] h, logic [XLEN-1:0] target,
                                          bit target_ok);
    ind_exp_t e;
    e.idx = pc[10:1] ^ pc[20:11] ^ h[9:0] ^ {h[15:10], 4'b0000};
    e.tag = pc[29:21] ^ pc[38:30] ^ {h[6:0], h[15:14]} ^ {2'b00, h[13:7]};
    e.target = target[47:0];
    e.target_ok = target_ok;
    return e;
  endfunction

  // measurement hooks for the directed cases
  longint fetch_cycle[$];
  knp_vaddr_t fetch_start[$];
  knp_ftq_ptr_t fetch_ptrs[$];
  longint redirect_cycle = -1;
  knp_vaddr_t redirect_target_seen;
  longint redirect_fetch_cycle = -1;
  knp_ftq_ptr_t redirect_next_ptr;
  int redirect_older_live;
  bit redirect_stalled;
  int lat_list[$];
  longint redirect_cycles[$];
  knp_ftq_ptr_t redirect_ptrs[$];
  int older_list[$];
  int unsigned bad_target_pct = 0;
  longint n_bad = 0;
  longint n_outside = 0;
  longint n_bad_writes = 0;
  logic [15:0] exp_bad_hi;
  longint n_pd_with_redirect = 0;
  bit allow_outside = 0;

  // predecode squash, seen on the flush one cycle after the override
  knp_flush_t squash_pend;

  task automatic model_reset();
    squash_pend = '0;
    exp_wr_ptr = '0;
    exp_commit_ptr = '0;
    exp_pc_hi = boot_addr[63:48];
    exp_start = boot_addr[47:0];
    exp_bad = 0;
    exp_bad_hi = boot_addr[63:48];
    exp_more = 1;
    exp_hist = '{g: '0, p: '0};
    commit_hist = '{g: '0, p: '0};
    c2_q.delete();
    ind_q.delete();
    c3_q.delete();
    dq.delete();
    exp_fetch_ptr = '0;
    true_pc = boot_addr[47:0];
    call_stack.delete();
    be_next_ptr = '0;
    be_wait = 0;
    cq.delete();
    cq_at.delete();
    rq.delete();
    rq_at.delete();
    rq_commit.delete();
    last_progress = cycle;
  endtask

  // aligner model: corrected prediction when a predecode check fires
  function automatic bit align_check(knp_vaddr_t start, knp_pred_t p, output knp_pred_t c);
    int nominal;
    int ft_end;
    int o;
    int last;
    knp_vaddr_t pc;
    nominal = int'(ref_nominal_end(start));
    o = 0;
    while (o < nominal) o += pd_len32(start + 48'(2 * o)) ? 2 : 1;
    ft_end = (o == nominal && pd_len32(start + 48'(2 * nominal))) ? nominal + 1 : nominal;
    c = p;
    o = 0;
    while (1) begin
      pc   = start + 48'(2 * o);
      last = o + (pd_len32(pc) ? 1 : 0);
      if (p.taken && o > int'(p.end_ofs)) break;
      if (!p.taken && o > ft_end) break;

      // direct jump or call not predicted at this end
      if ((pd_kind(
              pc
          ) == CFI_JUMP || pd_kind(
              pc
          ) == CFI_CALL) && !(p.taken && last == int'(p.end_ofs))) begin
        c.end_ofs = knp_ofs_t'(last);
        c.taken = 1;
        c.cfi = pd_kind(pc);
        c.target = prog_target[pidx(pc)];
        for (int i = 0; i < 2; i++)
        if (c.br_valid[i] && int'(c.br_ofs[i]) > last) begin
          c.br_valid[i] = 0;
          c.br_ofs[i]   = '0;
          c.br_taken[i] = 0;
        end
        return 1;
      end

      // predicted-taken end that is not the last parcel of a cfi
      if (p.taken && o <= int'(p.end_ofs) && int'(p.end_ofs) <= last &&
          (int'(p.end_ofs) != last || pd_kind(
              pc
          ) == CFI_NONE)) begin
        c.end_ofs = knp_ofs_t'(ft_end);
        c.taken = 0;
        c.cfi = CFI_NONE;
        for (int i = 0; i < 2; i++)
        if (c.br_valid[i] && int'(c.br_ofs[i]) > ft_end) begin
          c.br_valid[i] = 0;
          c.br_ofs[i]   = '0;
          c.br_taken[i] = 0;
        end
        return 1;
      end
      o = last + 1;
    end

    // fall-through end against the straddler rule
    if (!p.taken && int'(p.end_ofs) != ft_end) begin
      c.end_ofs = knp_ofs_t'(ft_end);
      for (int i = 0; i < 2; i++)
      if (c.br_valid[i] && int'(c.br_ofs[i]) > ft_end) begin
        c.br_valid[i] = 0;
        c.br_ofs[i]   = '0;
        c.br_taken[i] = 0;
      end
      return 1;
    end
    return 0;
  endfunction

  // back end: execute one delivered block on the true path
  task automatic backend_block(tok_t t);
    knp_vaddr_t pc;
    knp_vaddr_t implied;
    knp_vaddr_t actual;
    int o;
    int last;
    int end_ofs;
    int i;
    bit is_last;
    bit bad;
    bit taken;
    knp_redirect_t r;
    knp_commit_t cm;
    int last_done;

    if (debug) $display("%0d be block %0d start %h pred %p", cycle, t.ptr, t.start, t.pred);
    if (t.ptr != be_next_ptr)
      fail($sformatf("back end got block %0d, expected %0d", t.ptr, be_next_ptr));
    if (!ptr_younger(final_ptr, t.ptr)) fail($sformatf("block %0d delivered before final", t.ptr));
    if (t.start != true_pc)
      fail($sformatf("block %0d starts at %h, committed path is at %h", t.ptr, t.start, true_pc));
    be_next_ptr = t.ptr + 1'b1;
    last_progress = cycle;

    cm = '0;
    cm.ftq_idx = t.ptr[4:0];
    end_ofs = int'(t.pred.end_ofs);
    last_done = -1;
    o = 0;
    while (o <= end_ofs) begin
      pc = t.start + 48'(2 * o);
      i  = pidx(pc);
      if (i < 0 || !prog_start[i]) begin
        fail($sformatf("block %0d executes a non-instruction at %h", t.ptr, pc));
        if (debug)
          for (int k = -3; k < 3; k++)
          if (i + k >= 0 && i + k < NPAR)
            $display(
                "  parcel %h start %0d len32 %0d kind %0d target %h",
                pc_of(
                    i + k
                ),
                prog_start[i+k],
                prog_len32[i+k],
                prog_kind[i+k],
                prog_target[i+k]
            );
        return;
      end
      last = o + (prog_len32[i] ? 1 : 0);
      is_last = (last >= end_ofs);

      // exception before the instruction
      if (chance(exc_pct)) begin
        r = '0;
        r.cause = CAUSE_EXCEPTION;
        r.ftq_idx = t.ptr[4:0];
        r.ofs = knp_ofs_t'(last);
        r.keep = 0;
        r.target = 64'(entry_points[rnd()%entry_points.size()]);
        if (chance(bad_target_pct)) r.target[63:48] = 16'h1234;
        cm.empty = (last_done < 0);
        cm.last_ofs = knp_ofs_t'((last_done < 0) ? 0 : last_done);
        send_redirect(r, cm);
        true_pc = r.target[47:0];
        n_keep0++;
        return;
      end

      // resolve the instruction
      taken  = 0;
      actual = pc + (prog_len32[i] ? 48'd4 : 48'd2);
      case (prog_kind[i])
        CFI_BRANCH: begin
          taken = chance(prog_bias[i]);
          if (taken) actual = prog_target[i];
        end
        CFI_JUMP: begin
          taken  = 1;
          actual = prog_target[i];
        end
        CFI_CALL: begin
          taken = 1;
          call_stack.push_back(actual);
          if (call_stack.size() > 16) void'(call_stack.pop_front());
          actual = prog_target[i];
        end
        CFI_RET: begin
          taken  = 1;
          actual = (call_stack.size() > 0) ? call_stack.pop_back() : entry_points[0];
        end
        CFI_JUMP_IND: begin
          taken  = 1;
          actual = chance(70) ? prog_target[i] : entry_points[rnd()%2];
        end
        default: ;
      endcase
      n_insts++;

      if (is_last) implied = ref_next(t.start, t.pred, bad);
      else implied = pc + (prog_len32[i] ? 48'd4 : 48'd2);
      if (is_last && last != end_ofs)
        fail($sformatf("block %0d end %0d falls inside an instruction", t.ptr, end_ofs));

      if (actual != implied || (is_last && bad)) begin
        if (prog_kind[i] == CFI_NONE) begin
          fail($sformatf(
               "block %0d: non-cfi at %h implies %h, program goes to %h", t.ptr, pc, implied, actual
               ));
          true_pc = implied;
          return;
        end
        r = '0;
        r.cause = CAUSE_MISPREDICT;
        r.ftq_idx = t.ptr[4:0];
        r.ofs = knp_ofs_t'(last);
        r.keep = 1;
        r.target = 64'(actual);
        r.taken = taken;
        r.cfi = prog_kind[i];
        cm.last_ofs = knp_ofs_t'(last);
        if (taken) begin
          cm.taken = 1;
          cm.taken_ofs = knp_ofs_t'(last);
          cm.cfi = prog_kind[i];
          cm.target = 64'(actual);
        end
        send_redirect(r, cm);
        true_pc = actual;
        return;
      end

      // a fence-like redirect after a plain instruction
      if (prog_kind[i] == CFI_NONE && (chance(
              fence_pct
          ) || (force_pc != 0 && pc == force_pc))) begin
        if (force_pc != 0 && pc == force_pc && force_target != 0) actual = force_target[47:0];
        r = '0;
        r.cause = CAUSE_FENCE_I;
        r.ftq_idx = t.ptr[4:0];
        r.ofs = knp_ofs_t'(last);
        r.keep = 1;
        r.target = (force_pc != 0 && pc == force_pc && force_target != 0) ? force_target : 64'(actual);
        r.cfi = CFI_NONE;
        cm.last_ofs = knp_ofs_t'(last);
        send_redirect(r, cm);
        true_pc = actual;
        return;
      end

      last_done = last;
      if (is_last && taken) begin
        cm.taken = 1;
        cm.taken_ofs = knp_ofs_t'(last);
        cm.cfi = prog_kind[i];
        cm.target = 64'(actual);
      end
      o = last + 1;
    end
    cm.last_ofs = knp_ofs_t'(last_done);
    true_pc = ref_next(t.start, t.pred, bad);
    cq.push_back(cm);
    cq_at.push_back(cycle + longint'(rnd() % (commit_delay_max + 1)));
  endtask

  task automatic send_redirect(knp_redirect_t r, knp_commit_t cm);
    rq.push_back(r);
    rq_at.push_back(cycle + longint'(rnd() % 3));
    rq_commit.push_back(cm);
    be_wait = 1;
  endtask

  // per-cycle driver and checker
  knp_redirect_t drive_r;
  bit drive_rv;
  bit drive_pdv;
  knp_pd_redirect_t drive_pd;
  knp_commit_t drive_cm;
  bit drive_cv;

  task automatic cycle_step();
    tok_t t;
    knp_pred_t corrected;
    knp_flush_t ef;
    knp_ftq_ptr_t e_ptr;
    bit bad;
    hist_t h;

    // drive phase
    @(negedge clk);
    drive_rv = 0;
    drive_pdv = 0;
    drive_cv = 0;
    fetch_ready = chance(fetch_ready_pct);

    if (rq.size() > 0 && cycle >= rq_at[0]) begin
      drive_rv = 1;
      drive_r  = rq[0];
    end
    if (cq.size() > 0 && cycle >= cq_at[0]) begin
      drive_cv = 1;
      drive_cm = cq[0];
    end
    redirect_valid = drive_rv;
    redirect = drive_rv ? drive_r : '0;
    commit_valid = drive_cv;
    commit = drive_cv ? drive_cm : '0;

    // a block removed by the pending squash sends no override
    if (squash_pend.valid) begin
      c2_q = c2_q.find(x) with (!flush_hits(squash_pend, x.ptr));
      c3_q = c3_q.find(x) with (!flush_hits(squash_pend, x.ptr));
      dq   = dq.find(x) with (!flush_hits(squash_pend, x.ptr));
    end

    // aligner at c3
    pd_valid = 0;
    pd = '0;
    if (c3_q.size() > 0) begin
      pred_rd_ptr = c3_q[0].ptr;
      #1;
      c3_q[0].pred = pred_rd;
      if (align_check(
              c3_q[0].start, pred_rd, corrected
          ) && !c3_q[0].bad && (!drive_rv || pd_with_redirect != 0)) begin
        drive_pdv = 1;
        if (debug) $display("%0d pd %0d start %h %p", cycle, c3_q[0].ptr, c3_q[0].start, corrected);
        drive_pd.ptr = c3_q[0].ptr;
        drive_pd.pred = corrected;
        pd_valid = 1;
        pd = drive_pd;
      end
    end
    #2;

    // sample phase
    if (!rst_n) begin
      if (fetch_valid || commit_ready || train_valid) fail("handshake active in reset");
      return;
    end

    // expected flush: the back-end redirect at once, the predecode squash a cycle later, and
    // nothing for an s2 override, whose block is the youngest
    ef = squash_pend;
    if (drive_rv) begin
      e_ptr = exp_wr_ptr;
      for (int k = 0; k < (1 << FTQ_PTR_W); k++) begin
        knp_ftq_ptr_t q;
        q = knp_ftq_ptr_t'(k);
        if (q[4:0] == drive_r.ftq_idx && ptr_younger(
                exp_wr_ptr, q
            ) && (FTQ_PTR_W'(exp_wr_ptr - q) <= FTQ_PTR_W'(FTQ_DEPTH)))
          e_ptr = q;
      end
      ef = '{valid: 1, all: 1, inclusive: 0, ptr: e_ptr};
    end
    if (flush != ef) fail($sformatf("flush %p, expected %p", flush, ef));
    squash_pend = '0;
    if (!drive_rv && drive_pdv) squash_pend = '{valid: 1, all: 0, inclusive: 0, ptr: drive_pd.ptr};
    if ((drive_rv || drive_pdv) && fetch_valid) fail("fetch offered in a restart cycle");

    // s2 check of the l1 result against what s1 used
    if (s2_valid) begin
      bit differ;
      knp_vaddr_t n1;
      knp_vaddr_t n2;
      bit b1;
      bit b2;
      if (ptr_younger(final_ptr, s2_ptr)) fail($sformatf("s2 rewrites final entry %0d", s2_ptr));
      n1 = ref_next(sh[s2_ptr].start, sh[s2_ptr].pred, b1);
      n2 = ref_next(sh[s2_ptr].start, s2_pred, b2);
      differ = (n1 != n2) || (b1 != b2) ||
          (hist_list(sh[s2_ptr].start, sh[s2_ptr].pred) != hist_list(sh[s2_ptr].start, s2_pred));
      if (differ != s2_override)
        fail($sformatf("s2 override %0d, model %0d (block %0d)", s2_override, differ, s2_ptr));
      sh[s2_ptr].pred = s2_pred;
      sh[s2_ptr].meta = s2_meta;
      if (s2_override) begin
        n_override++;
        exp_wr_ptr = s2_ptr + 1'b1;
        exp_start  = ref_next(sh[s2_ptr].start, s2_pred, exp_bad);
        exp_bad_hi = seq_bad_hi();
        exp_hist   = ref_advance(sh[s2_ptr].ck, sh[s2_ptr].start, s2_pred);
        exp_more   = 1;
      end
    end

    // restarts driven this cycle
    if (drive_rv) begin
      if (drive_pdv) n_pd_with_redirect++;
      if (wr_valid || s2_valid) fail("bpu wrote the ftq in a redirect cycle");
      sh[e_ptr].pred = ref_cut(sh[e_ptr].pred, drive_r);
      exp_wr_ptr = e_ptr + 1'b1;
      exp_start = drive_r.target[47:0];
      exp_bad = !ref_representable(drive_r.target);
      exp_bad_hi = drive_r.target[63:48];
      exp_hist = ref_advance(sh[e_ptr].ck, sh[e_ptr].start, sh[e_ptr].pred);
      exp_more = 1;
      exp_fetch_ptr = e_ptr + 1'b1;
      redirect_cycle = cycle;
      redirect_cycles.push_back(cycle);
      redirect_ptrs.push_back(e_ptr + 1'b1);
      exp_pc_hi = drive_r.target[63:48];
      redirect_target_seen = drive_r.target[47:0];
      redirect_fetch_cycle = -1;
      redirect_next_ptr = e_ptr + 1'b1;
      redirect_older_live = int'(FTQ_PTR_W'(e_ptr - exp_commit_ptr));
      redirect_stalled = (btb_ready && s0_block) || !room;
      n_redirect++;
    end else if (drive_pdv) begin
      if (wr_valid || s2_valid) fail("bpu wrote the ftq in a predecode override cycle");
      sh[drive_pd.ptr].pred = drive_pd.pred;
      exp_wr_ptr = drive_pd.ptr + 1'b1;
      exp_start = ref_next(sh[drive_pd.ptr].start, drive_pd.pred, exp_bad);
      exp_bad_hi = seq_bad_hi();
      exp_hist = ref_advance(sh[drive_pd.ptr].ck, sh[drive_pd.ptr].start, drive_pd.pred);
      exp_more = 1;
      exp_fetch_ptr = drive_pd.ptr + 1'b1;
      c3_q[0].pred = drive_pd.pred;
      n_pd++;
    end

    // block written in s1
    if (wr_valid) begin
      if (!exp_more) fail("block written after a bad block");
      if (wr_bad) begin
        n_bad_writes++;
        if (pc_hi != exp_bad_hi)
          fail($sformatf("pc_hi %h with bad block %0d, expected %h", pc_hi, wr_ptr, exp_bad_hi));
      end
      if (wr_ptr != exp_wr_ptr)
        fail($sformatf("write pointer %0d, expected %0d", wr_ptr, exp_wr_ptr));
      if (wr_start != exp_start || wr_bad != exp_bad)
        fail($sformatf(
             "block %0d start %h bad %0d, expected %h bad %0d",
             wr_ptr,
             wr_start,
             wr_bad,
             exp_start,
             exp_bad
             ));
      if (wr_ghist != exp_hist.g || wr_phist != exp_hist.p)
        fail($sformatf("block %0d history checkpoint differs from the model", wr_ptr));
      sh[wr_ptr].start = wr_start;
      sh[wr_ptr].bad = wr_bad;
      sh[wr_ptr].pred = wr_pred;
      sh[wr_ptr].ck = exp_hist;
      sh[wr_ptr].meta = '0;
      exp_wr_ptr = wr_ptr + 1'b1;
      exp_hist = ref_advance(exp_hist, wr_start, wr_pred);
      exp_start = ref_next(wr_start, wr_pred, exp_bad);
      exp_bad_hi = seq_bad_hi();
      exp_more = !wr_bad;
    end
    if (!room) n_full++;

    // flush of the fetch pipeline model
    if (flush.valid) begin
      c2_q = c2_q.find(x) with (!flush_hits(flush, x.ptr));
      c3_q = c3_q.find(x) with (!flush_hits(flush, x.ptr));
      dq   = dq.find(x) with (!flush_hits(flush, x.ptr));
      if (flush.all) be_wait = 0;
      if (fetch_valid) fail("fetch offered in a flush cycle");
    end
    if (squash_pend.valid) begin
      c2_q = c2_q.find(x) with (!flush_hits(squash_pend, x.ptr));
      c3_q = c3_q.find(x) with (!flush_hits(squash_pend, x.ptr));
      dq   = dq.find(x) with (!flush_hits(squash_pend, x.ptr));
    end

    // fetch request
    if (fetch_valid && fetch_ready) begin
      if (fetch.ptr != exp_fetch_ptr)
        fail($sformatf("fetch pointer %0d, expected %0d", fetch.ptr, exp_fetch_ptr));
      if (fetch.start != sh[fetch.ptr].start || fetch.bad != sh[fetch.ptr].bad)
        fail($sformatf(
             "fetch %0d start %h, entry holds %h", fetch.ptr, fetch.start, sh[fetch.ptr].start));
      exp_fetch_ptr = fetch.ptr + 1'b1;
      t.ptr = fetch.ptr;
      t.start = fetch.start;
      t.bad = fetch.bad;
      t.pred = '0;
      t.ready_at = 0;
      n_fetch++;
      fetch_cycle.push_back(cycle);
      fetch_start.push_back(fetch.start);
      fetch_ptrs.push_back(fetch.ptr);
      if (debug) $display("%0d fetch %0d %h", cycle, fetch.ptr, fetch.start);
      if (redirect_fetch_cycle < 0 && redirect_cycle >= 0 && fetch.ptr == redirect_next_ptr) begin
        redirect_fetch_cycle = cycle;
        lat_list.push_back(
            redirect_stalled ? -int'(cycle - redirect_cycle) : int'(cycle - redirect_cycle));
        older_list.push_back(redirect_older_live);
      end
    end

    // indirect training request taken by the table
    if (rst_n && ind_train_valid && ind_train_ready) begin
      ind_exp_t e;
      if (ind_q.size() == 0) begin
        fail("indirect training request without a committed indirect jump");
      end else begin
        e = ind_q.pop_front();
        if (ind_train.meta.hit || ind_train.meta.idx != e.idx || ind_train.meta.tag != e.tag ||
            ind_train.target != e.target || ind_train.target_ok != e.target_ok)
          fail($sformatf("indirect training %p, expected %p", ind_train, e));
      end
      n_ind_train++;
    end

    // commit and training request
    if (drive_cv) begin
      knp_ftq_ptr_t cp;
      bit ind_free;
      cp = exp_commit_ptr;
      ind_free = !ind_train_valid || ind_train_ready;
      if (drive_cm.ftq_idx != cp[4:0]) fail("commit record out of order");
      if (commit_ready != ((drive_cm.empty || train_ready) && ind_free))
        fail("commit ready differs from training ready");
      if (train_valid != (!drive_cm.empty && ind_free))
        fail("training request without a non-empty commit");
      if (!commit_ready) n_train_stall++;
      if (commit_ready) begin
        if (sh[cp].ck != commit_hist)
          fail($sformatf("block %0d checkpoint differs from the committed history", cp));
        commit_hist = ref_advance(commit_hist, sh[cp].start, sh[cp].pred);
        if (train_valid) begin
          if (train.start != sh[cp].start) fail("training start");
          if (!pred_same(train.pred, sh[cp].pred))
            fail($sformatf(
                 "training pred of block %0d: %p, expected %p", cp, train.pred, sh[cp].pred));
          if (train.meta != sh[cp].meta) fail("training meta");
          if (train.taken != drive_cm.taken || train.taken_ofs != drive_cm.taken_ofs ||
              train.cfi != drive_cm.cfi || train.target != drive_cm.target[47:0] ||
              train.last_ofs != drive_cm.last_ofs)
            fail("training outcome fields");
          if (train.target_ok != (((csr.satp_mode == SATP_SV39 || csr.satp_mode == SATP_SV48) &&
                                   csr.priv != PRIV_M) ? ((drive_cm.target[63:47] == '0) ||
                                                          (drive_cm.target[63:47] == '1)) :
                                  (drive_cm.target[63:48] == 0)))
            fail("training target_ok");
          if (drive_cm.taken && (drive_cm.cfi == CFI_JUMP_IND || drive_cm.cfi == CFI_CALL_IND))
            ind_q.push_back(ind_expect(sh[cp].start, sh[cp].ck.p, drive_cm.target, train.target_ok
                            ));
        end
        void'(cq.pop_front());
        void'(cq_at.pop_front());
        exp_commit_ptr = cp + 1'b1;
        n_commit++;
        last_progress = cycle;
      end
    end

    // redirect sent: its commit record follows
    if (drive_rv) begin
      void'(rq.pop_front());
      void'(rq_at.pop_front());
      cq.push_back(rq_commit.pop_front());
      cq_at.push_back(cycle + 1 + longint'(rnd() % (commit_delay_max + 1)));
    end

    // back end takes one final block
    if (!be_wait && !be_hold && dq.size() > 0 && cycle >= dq[0].ready_at && ptr_younger(
            final_ptr, dq[0].ptr
        ) && !chance(
            be_stall_pct
        )) begin
      t = dq.pop_front();
      if (!t.bad && allow_outside && pidx(
              t.start
          ) < 0 && t.start == true_pc && t.ptr == be_next_ptr) begin
        knp_redirect_t r;
        knp_commit_t   cm;

        // fetch outside the program faults like a bus error
        be_next_ptr = t.ptr + 1'b1;
        r = '0;
        r.cause = CAUSE_EXCEPTION;
        r.ftq_idx = t.ptr[4:0];
        r.keep = 0;
        r.target = 64'(entry_points[0]);
        cm = '0;
        cm.ftq_idx = t.ptr[4:0];
        cm.empty = 1;
        send_redirect(r, cm);
        true_pc = entry_points[0];
        n_outside++;
      end else if (t.bad) begin
        knp_redirect_t r;
        knp_commit_t   cm;
        if (t.start != true_pc) fail("bad block off the path");
        if (pc_hi != exp_pc_hi)
          fail($sformatf("pc_hi %h at a bad block, expected %h", pc_hi, exp_pc_hi));
        bad_hi_seen.push_back(pc_hi);
        n_bad++;
        be_next_ptr = t.ptr + 1'b1;
        r = '0;
        r.cause = CAUSE_EXCEPTION;
        r.ftq_idx = t.ptr[4:0];
        r.keep = 0;
        r.target = 64'(entry_points[0]);
        cm = '0;
        cm.ftq_idx = t.ptr[4:0];
        cm.empty = 1;
        send_redirect(r, cm);
        true_pc = entry_points[0];
      end else begin
        backend_block(t);
      end
    end

    // advance the fetch pipeline
    if (c3_q.size() > 0) begin
      t = c3_q.pop_front();
      t.ready_at = cycle + C3_DELAY;
      dq.push_back(t);
    end
    while (c2_q.size() > 0) c3_q.push_back(c2_q.pop_front());
    if (fetch_valid && fetch_ready) begin
      t.ptr = fetch.ptr;
      t.start = fetch.start;
      t.bad = fetch.bad;
      t.pred = '0;
      t.ready_at = 0;
      c2_q.push_back(t);
    end

    if (cycle - last_progress > WATCHDOG) begin
      $display(
          "be_wait %0d be_hold %0d dq %0d head %0d final %0d cq %0d rq %0d commit_ready %0d c3 %0d c2 %0d",
          be_wait, be_hold, dq.size(), (dq.size() > 0) ? dq[0].ptr : 0, final_ptr, cq.size(),
          rq.size(), commit_ready, c3_q.size(), c2_q.size());
    end
    if (cycle - last_progress > WATCHDOG)
      $fatal(1, "FAIL watchdog: no progress for %0d cycles", WATCHDOG);
  endtask

  // the checker runs in its own process so the task is elaborated once
  initial begin
    @(posedge clk);
    forever cycle_step();
  end

  task automatic enter_reset();
    @(posedge clk);
    #1;
    rst_n = 0;
    model_reset();
  endtask

  task automatic release_reset(int n);
    repeat (n) @(posedge clk);
    #1;
    rst_n = 1;
    model_reset();
  endtask

  task automatic do_reset(int n);
    enter_reset();
    release_reset(n);
  endtask

  task automatic run_cycles(longint n);
    repeat (n) @(posedge clk);
  endtask

  // wait for the btb sweep so that lookups count
  task automatic wait_btb_ready();
    int n;
    n = 0;
    while (!btb_ready) begin
      @(posedge clk);
      n++;
      if (n > 5000) $fatal(1, "FAIL btb never ready");
    end
  endtask

  // fetch requests per cycle over a window, with the back end always ready
  function automatic real blocks_per_cycle(longint from, longint to);
    int n;
    n = 0;
    foreach (fetch_cycle[k]) if (fetch_cycle[k] >= from && fetch_cycle[k] < to) n++;
    return real'(n) / real'(to - from);
  endfunction

  `include "tb_ftq_cases.svh"

  initial begin
    csr = '0;
    csr.priv = PRIV_M;
    csr.satp_mode = SATP_BARE;
    boot_addr = 64'(BASE);
    redirect_valid = 0;
    redirect = '0;
    commit_valid = 0;
    commit = '0;
    pd_valid = 0;
    pd = '0;
    fetch_ready = 0;
    pred_rd_ptr = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "ftq_random";
    if (!$value$plusargs("seed=%d", seed)) void'($value$plusargs("verilator+seed+%d", seed));
    debug = $test$plusargs("debug");
    rng_state = 32'h9E37_79B9 ^ seed;
    if (test_name == "ftq_random") test_random();
    else if (test_name == "ftq_directed") test_directed();
    else $fatal(1, "FAIL unknown test %s", test_name);
    $display("indirect training requests %0d", n_ind_train);
    if (test_name == "ftq_random" && n_ind_train == 0) fail("no indirect training request");
    if (errors != 0) $fatal(1, "FAIL %0d errors", errors);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
