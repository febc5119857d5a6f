module knp_ftq
  import knp_pkg::*;
  import knp_perc_pkg::*;
  import knp_ind_pkg::*;
#(
    parameter  int unsigned FTQ_DEPTH = knp_pkg::FTQ_DEPTH,
    localparam int unsigned FTQ_IDX_W = $clog2(FTQ_DEPTH)
) (
    input logic     i_clk,
    input logic     i_rst_n,
    // only the translation mode and privilege are read
    /* verilator lint_off UNUSEDSIGNAL */
    input knp_csr_t i_csr,
    /* verilator lint_on UNUSEDSIGNAL */

    // back end
    input  logic          i_redirect_valid,
    // the fence operands are for other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  knp_redirect_t i_redirect,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          i_commit_valid,
    output logic          o_commit_ready,
    input  knp_commit_t   i_commit,

    // fetch request
    output logic           o_fetch_valid,
    output knp_fetch_req_t o_fetch,
    input  logic           i_fetch_ready,

    // prefetch walk ahead of the fetch pointer
    output logic           o_pf_valid,
    output knp_fetch_req_t o_pf,
    input  logic           i_pf_ready,

    // aligner
    // the wrap bit does not select an entry
    /* verilator lint_off UNUSEDSIGNAL */
    input  knp_ftq_ptr_t i_pred_rd_ptr,
    /* verilator lint_on UNUSEDSIGNAL */
    output knp_pred_t    o_pred_rd,
    input  logic         i_pd_redirect_valid,

    // micro-op cache
    // the wrap bit does not select an entry
    /* verilator lint_off UNUSEDSIGNAL */
    input  knp_ftq_ptr_t i_uc_pred_rd_ptr,
    /* verilator lint_on UNUSEDSIGNAL */
    output knp_pred_t    o_uc_pred_rd,

    input knp_pd_redirect_t i_pd_redirect,

    output knp_ftq_ptr_t o_final_ptr,
    output knp_ftq_ptr_t o_final_ptr_nxt,
    output knp_flush_t   o_flush,
    output knp_flush_t   o_squash,

    // btb training
    output logic           o_btb_train_valid,
    output knp_btb_train_t o_btb_train,
    input  logic           i_btb_train_ready,

    // perceptron training
    output logic            o_perc_train_valid,
    output knp_perc_train_t o_perc_train,
    input  logic            i_perc_train_ready,

    // indirect training
    output logic           o_ind_train_valid,
    output knp_ind_train_t o_ind_train,
    input  logic           i_ind_train_ready,
    output logic           o_ind_train_drop,

    // bpu block write in s1
    input  logic                         i_wr_valid,
    input  logic                         i_wr_fetch_valid,
    input  knp_vaddr_t                   i_wr_start,
    input  logic                         i_wr_bad,
    input  knp_pred_t                    i_wr_pred,
    input  logic           [GHIST_W-1:0] i_wr_ghist,
    input  logic           [PHIST_W-1:0] i_wr_phist,
    input  logic                         i_wr_perc_valid,
    input  knp_perc_idxs_t               i_wr_perc_idx,
    output knp_ftq_ptr_t                 o_wr_ptr,
    output logic                         o_room,

    // bpu update in s2 and final in s3
    input  logic                           i_s2_valid,
    input  knp_ftq_ptr_t                   i_s2_ptr,
    input  knp_pred_t                      i_s2_pred,
    input  knp_btb_meta_t                  i_s2_meta,
    input  logic                           i_s2_override,
    input  knp_dir_src_e  [           1:0] i_s2_src,
    input  logic                           i_s2_live,
    input  knp_ras_ckpt_t                  i_s2_ras_ckpt,
    input  knp_ind_meta_t                  i_s2_ind_meta,
    input  logic                           i_s3_valid,
    input  logic                           i_s3_full,
    input  knp_ftq_ptr_t                   i_s3_ptr,
    input  logic                           i_s3_override,
    input  logic                           i_s3_perc,
    input  knp_pred_t                      i_s3_pred,
    input  knp_perc_sum_t [PERC_BANKS-1:0] i_s3_sum,
    input  logic                           i_s3_trim,
    output logic                           o_s3_started,

    // s3 override of a started block, applied by the fetch units one cycle late
    output logic      o_trim_valid,
    output knp_trim_t o_trim,

    // no fetch unit found a branch at the new end, so the s2 prediction is restored
    input  logic      i_trim_fail,
    output logic      o_trim_fail,
    input  knp_pred_t i_trim_pred,

    // direction source of the branch that a back-end redirect names
    output knp_dir_src_e o_redirect_src,

    // bpu restart
    output logic                        o_restart_valid,
    output logic                        o_restart_redirect,
    output logic          [   XLEN-1:0] o_restart_target,
    output knp_vaddr_t                  o_restart_start,
    output knp_pred_t                   o_restart_pred,
    output logic          [GHIST_W-1:0] o_restart_ghist,
    output logic          [PHIST_W-1:0] o_restart_phist,
    output knp_ras_ckpt_t               o_restart_ras_ckpt,

    // bpu restart after a predecode override
    output knp_vaddr_t                  o_pd_restart_start,
    output knp_pred_t                   o_pd_restart_pred,
    output logic          [GHIST_W-1:0] o_pd_restart_ghist,
    output logic          [PHIST_W-1:0] o_pd_restart_phist,
    output knp_ras_ckpt_t               o_pd_restart_ras
);

  // Fetch stops one entry short of a full queue unless the block is the target of a back-end
  // redirect. The back end can then name only an entry with a free one behind it, so a redirect
  // never waits for a commit while commit stalls with the queue full.
  localparam int unsigned FETCH_AHEAD = FTQ_DEPTH - 1;

  typedef logic [FTQ_IDX_W-1:0] idx_t;

  // a smaller queue keeps the package pointer, which must hold the index and two wrap bits
  if (FTQ_IDX_W > knp_pkg::FTQ_IDX_W || FTQ_IDX_W + 2 > FTQ_PTR_W) begin : g_depth_check
    $error("knp_ftq: FTQ_DEPTH does not fit knp_ftq_ptr_t");
  end

  // entry storage
  knp_pred_t                     pred_r             [FTQ_DEPTH];
  knp_dir_src_e  [          1:0] src_r              [FTQ_DEPTH];
  logic          [FTQ_DEPTH-1:0] perc_valid_r;
  logic          [FTQ_DEPTH-1:0] ind_wrong;
  logic          [FTQ_DEPTH-1:0] ckpt_seen_r;
  logic          [FTQ_DEPTH-1:0] written;
  logic          [FTQ_DEPTH-1:0] is_final;
  logic          [FTQ_DEPTH-1:0] fetched;

  // pointers
  knp_ftq_ptr_t                  wr_ptr_r;
  knp_ftq_ptr_t                  fetch_ptr_r;
  knp_ftq_ptr_t                  commit_ptr_r;
  knp_ftq_ptr_t                  final_ptr_r;
  knp_ftq_ptr_t                  wr_ptr_nxt;
  knp_ftq_ptr_t                  fetch_ptr_nxt;
  knp_ftq_ptr_t                  commit_ptr_nxt;
  knp_ftq_ptr_t                  final_ptr_nxt;
  knp_ftq_ptr_t                  queue_final_nxt;
  logic                          pd_live;
  logic                          redirect_ind_wrong;

  knp_ftq_ptr_t                  redirect_ptr;
  idx_t                          redirect_idx;
  logic                          pred_wr;
  idx_t                          pred_wr_idx;
  knp_pred_t                     pred_wr_data;
  logic                          pred_s2_wr;
  idx_t                          pred_s2_idx;
  knp_pred_t                     pred_s2_data;
  knp_pred_t                     redirect_pred;
  knp_dir_src_e  [          1:0] redirect_src;
  logic                          pd_valid;
  knp_ftq_ptr_t                  pd_ptr;
  idx_t                          pd_idx;
  logic                          room_redirect;
  logic                          restart_any;
  knp_ftq_ptr_t                  restart_ptr;
  idx_t                          restart_idx;
  logic          [  GHIST_W-1:0] restore_ghist;
  logic          [  PHIST_W-1:0] restore_phist;
  knp_ras_ckpt_t                 restore_ras;
  logic                          s3_cut;
  logic                          s3_override;
  logic                          s3_trim;
  knp_trim_t                     trim;
  logic                          trim_fail_any;
  logic                          trim_fail;
  idx_t                          trim_idx;
  logic                          wr_take;
  idx_t                          s3_idx;
  logic                          cut_any;
  knp_flush_t                    squash;
  knp_ftq_ptr_t                  cut_ptr;
  knp_pred_t                     check_pred;

  logic                          bypass;
  logic                          fetch_last;
  logic                          fetch_lead;
  logic                          lead_valid_r;
  knp_ftq_ptr_t                  lead_ptr_r;
  knp_ftq_ptr_t                  pf_base;
  knp_vaddr_t                    fetch_start;
  logic                          fetch_bad;
  knp_vaddr_t                    pf_start;
  logic                          pf_bad;
  logic                          fetch_fire;
  idx_t                          fetch_idx;
  idx_t                          wr_idx;
  idx_t                          commit_idx;
  logic                          commit_fire;
  logic                          paged;

  assign wr_idx = wr_ptr_r[FTQ_IDX_W-1:0];
  assign fetch_idx = fetch_ptr_r[FTQ_IDX_W-1:0];
  assign commit_idx = commit_ptr_r[FTQ_IDX_W-1:0];
  assign paged = (i_csr.satp_mode == SATP_SV39 || i_csr.satp_mode == SATP_SV48) &&
      (i_csr.priv != PRIV_M);

  // back-end redirect: full pointer of the named entry
  assign redirect_ptr = commit_ptr_r +
      FTQ_PTR_W'(FTQ_IDX_W'(i_redirect.ftq_idx - commit_ptr_r[FTQ_IDX_W-1:0]));
  // the entry is read at the port index, which equals the low bits of the full pointer, to keep
  // the pointer adder out of the restart reads
  assign redirect_idx = i_redirect.ftq_idx[FTQ_IDX_W-1:0];

  // cut of the named entry
  knp_ftq_redirect u_redirect (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_redirect_valid),
      .i_redirect  (i_redirect),
      .i_old_pred  (pred_r[redirect_idx]),
      .i_old_src   (src_r[redirect_idx]),
      .o_pred      (redirect_pred),
      .o_src       (redirect_src),
      .o_branch_src(o_redirect_src)
  );

  // predecode override, ignored under a back-end redirect
  // an override from a block that the pending squash removes is stale
  assign pd_valid = i_pd_redirect_valid && !i_redirect_valid && !flush_hits(
      squash, i_pd_redirect.ptr
  );
  assign pd_ptr = i_pd_redirect.ptr;
  assign pd_idx = pd_ptr[FTQ_IDX_W-1:0];

  assign restart_any = i_redirect_valid || pd_valid;
  assign restart_ptr = i_redirect_valid ? redirect_ptr : pd_ptr;
  assign restart_idx = restart_ptr[FTQ_IDX_W-1:0];

  // s3 override: entries after the block go, and the block itself stays. A block that fetch takes
  // in the override cycle reads its final prediction in the fetch units, and the bpu trims one
  // that was started before.
  assign s3_idx = i_s3_ptr[FTQ_IDX_W-1:0];
  assign s3_override = i_s3_valid && i_s3_override;
  assign s3_cut = s3_override && !restart_any && !trim_fail_any;
  assign s3_trim = s3_cut && i_s3_trim;

  // a block fetched before its s3 cycle, from registers only, for the bpu's trim choice
  assign o_s3_started = ptr_younger(fetch_ptr_r, i_s3_ptr);

  // override squash, and the trim of a started block with its refusal
  knp_ftq_override u_override (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_pd_valid  (pd_valid),
      .i_pd_ptr    (pd_ptr),
      .i_s3_cut    (s3_cut),
      .i_s3_trim   (s3_trim),
      .i_s3_ptr    (i_s3_ptr),
      .i_s3_pred   (i_s3_pred),
      .o_trim_valid(o_trim_valid),
      .o_trim      (trim),
      .i_restart   (restart_any),
      .i_trim_fail (i_trim_fail),
      .o_fail_any  (trim_fail_any),
      .o_fail      (trim_fail),
      .o_squash    (squash)
  );

  assign trim_idx = trim.ptr[FTQ_IDX_W-1:0];
  assign o_trim = trim;
  assign o_trim_fail = trim_fail_any;

  // the younger block that s1 writes in an s3 override cycle is dropped with the others
  assign wr_take = i_wr_valid && !s3_cut && !trim_fail_any;
  assign cut_any = restart_any || s3_cut || trim_fail;
  assign cut_ptr = restart_any ? restart_ptr : (trim_fail_any ? trim.ptr : i_s3_ptr);

  assign o_restart_valid = restart_any;
  assign o_restart_redirect = i_redirect_valid;
  assign o_restart_target = i_redirect.target;
  assign o_restart_pred = redirect_pred;

  assign o_pd_restart_pred = i_pd_redirect.pred;

  assign o_restart_ghist = restore_ghist;
  assign o_restart_phist = restore_phist;
  assign o_restart_ras_ckpt = restore_ras;
  assign o_pd_restart_ghist = restore_ghist;
  assign o_pd_restart_phist = restore_phist;
  assign o_pd_restart_ras = restore_ras;

  // block starts
  knp_ftq_start #(
      .FTQ_DEPTH(FTQ_DEPTH)
  ) u_start (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_wr_valid      (i_wr_valid),
      .i_wr_idx        (wr_idx),
      .i_wr_start      (i_wr_start),
      .i_wr_bad        (i_wr_bad),
      .i_cut           (cut_any),
      .i_fetch_idx     (fetch_idx),
      .o_fetch_start   (fetch_start),
      .o_fetch_bad     (fetch_bad),
      .i_pf_idx        (pf_base[FTQ_IDX_W-1:0]),
      .o_pf_start      (pf_start),
      .o_pf_bad        (pf_bad),
      .i_redirect_idx  (redirect_idx),
      .o_redirect_start(o_restart_start),
      .i_pd_idx        (pd_idx),
      .o_pd_start      (o_pd_restart_start),
      .i_fetch_used    (o_fetch_valid && !bypass),
      .i_pf_used       (o_pf_valid)
  );

  // history and ras checkpoints
  knp_ftq_ckpt #(
      .FTQ_DEPTH(FTQ_DEPTH)
  ) u_ckpt (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_wr_valid      (wr_take),
      .i_wr_idx        (wr_idx),
      .i_wr_pred       (i_wr_pred),
      .i_wr_ghist      (i_wr_ghist),
      .i_wr_phist      (i_wr_phist),
      .i_s2_override   (i_s2_override),
      .i_s2_pred       (i_s2_pred),
      .i_s2_live       (i_s2_live),
      .i_s2_idx        (i_s2_ptr[FTQ_IDX_W-1:0]),
      .i_s2_ras_ckpt   (i_s2_ras_ckpt),
      .i_s3_cut        (s3_cut || trim_fail),
      .i_s3_idx        (trim_fail_any ? trim_idx : s3_idx),
      .i_s3_pred       (trim_fail_any ? i_trim_pred : i_s3_pred),
      .i_restart_valid (restart_any),
      .i_redirect_valid(i_redirect_valid),
      .i_redirect_idx  (redirect_idx),
      .i_redirect_pred (redirect_pred),
      .i_pd_valid      (i_pd_redirect_valid),
      .i_pd_idx        (pd_idx),
      .i_pd_pred       (i_pd_redirect.pred),
      .o_ghist         (restore_ghist),
      .o_phist         (restore_phist),
      .o_ras_ckpt      (restore_ras)
  );

  // The registered squash goes out on its own as well. A unit that tests its pointers against it and
  // takes the redirect from o_flush.all keeps the redirect pointer compare off its flush path.
  assign o_squash = squash;

  // the back-end redirect stays in the same cycle
  always_comb begin
    o_flush = squash;
    if (i_redirect_valid) begin
      o_flush.valid     = 1'b1;
      o_flush.all       = 1'b1;
      o_flush.inclusive = 1'b0;
      o_flush.ptr       = redirect_ptr;
    end
  end

  // fetch request, bypassing the block written this cycle
  assign bypass = (fetch_ptr_r == wr_ptr_r);
  assign fetch_last = (FTQ_PTR_W'(fetch_ptr_r - commit_ptr_r) >= FTQ_PTR_W'(FETCH_AHEAD));
  assign fetch_lead = lead_valid_r && (fetch_ptr_r == lead_ptr_r);
  assign o_fetch_valid = i_rst_n && !restart_any && !squash.valid &&
      (!bypass || i_wr_fetch_valid) && (!fetch_last || fetch_lead);
  always_comb begin
    if (bypass) begin
      o_fetch.ptr   = wr_ptr_r;
      o_fetch.start = i_wr_start;
      o_fetch.bad   = i_wr_bad;
    end else begin
      o_fetch.ptr   = fetch_ptr_r;
      o_fetch.start = fetch_start;
      o_fetch.bad   = fetch_bad;
    end
  end
  assign fetch_fire = o_fetch_valid && i_fetch_ready;

  assign o_pred_rd = pred_r[i_pred_rd_ptr[FTQ_IDX_W-1:0]];
  assign o_uc_pred_rd = pred_r[i_uc_pred_rd_ptr[FTQ_IDX_W-1:0]];
  assign o_final_ptr = final_ptr_r;
  assign o_final_ptr_nxt = queue_final_nxt;
  assign o_wr_ptr = wr_ptr_r;

  // commit-only fields and training
  knp_ftq_commit #(
      .FTQ_DEPTH(FTQ_DEPTH)
  ) u_commit (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_paged           (paged),
      .i_commit_valid    (i_commit_valid),
      .o_commit_ready    (o_commit_ready),
      .i_commit          (i_commit),
      .o_commit_fire     (commit_fire),
      .i_commit_idx      (commit_idx),
      .i_rd_idx          (commit_ptr_nxt[FTQ_IDX_W-1:0]),
      .i_perc_valid      (perc_valid_r[commit_idx]),
      .i_ind_wrong       (ind_wrong[commit_idx]),
      .i_check_pred      (check_pred),
      .i_wr_valid        (i_wr_valid),
      .i_wr_idx          (wr_idx),
      .i_wr_start        (i_wr_start),
      .i_wr_perc_idx     (i_wr_perc_idx),
      .i_s2_valid        (i_s2_valid),
      .i_s2_live         (i_s2_live),
      .i_s2_idx          (i_s2_ptr[FTQ_IDX_W-1:0]),
      .i_s2_meta         (i_s2_meta),
      .i_s2_ind_meta     (i_s2_ind_meta),
      .i_s2_pred         (i_s2_pred),
      .i_s3_valid        (i_s3_valid),
      .i_s3_idx          (s3_idx),
      .i_s3_sum          (i_s3_sum),
      .i_pred_wr         (pred_wr),
      .i_pred_wr_idx     (pred_wr_idx),
      .i_pred_wr_data    (pred_wr_data),
      .i_trim_wr         (trim_fail),
      .i_trim_idx        (trim_idx),
      .i_trim_pred       (i_trim_pred),
      .o_btb_train_valid (o_btb_train_valid),
      .o_btb_train       (o_btb_train),
      .i_btb_train_ready (i_btb_train_ready),
      .o_perc_train_valid(o_perc_train_valid),
      .o_perc_train      (o_perc_train),
      .i_perc_train_ready(i_perc_train_ready),
      .o_ind_train_valid (o_ind_train_valid),
      .o_ind_train       (o_ind_train),
      .i_ind_train_ready (i_ind_train_ready),
      .o_ind_train_drop  (o_ind_train_drop)
  );

  // The flop prediction at the commit index feeds only the commit record check. It is tied off
  // in synthesis, which keeps the hierarchy and would otherwise build a read mux for it.
`ifdef SYNTHESIS
  assign check_pred = '0;
`else
  assign check_pred = pred_r[commit_idx];
`endif

  // next pointers and room
  assign pd_live = i_pd_redirect_valid && !flush_hits(squash, i_pd_redirect.ptr);

  knp_ftq_ptr #(
      .FTQ_DEPTH(FTQ_DEPTH)
  ) u_ptr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_wr_ptr         (wr_ptr_r),
      .i_fetch_ptr      (fetch_ptr_r),
      .i_commit_ptr     (commit_ptr_r),
      .i_final_ptr      (final_ptr_r),
      .i_restart        (restart_any),
      .i_restart_ptr    (restart_ptr),
      .i_trim_fail      (trim_fail_any),
      .i_trim_ptr       (trim.ptr),
      .i_s3_cut         (s3_cut),
      .i_s3_trim        (s3_trim),
      .i_s3_ptr         (i_s3_ptr),
      .i_wr_valid       (i_wr_valid),
      .i_fetch_fire     (fetch_fire),
      .i_s3_valid       (i_s3_valid),
      .i_commit_fire    (commit_fire),
      .i_pd_live        (pd_live),
      .i_s3_full        (i_s3_full),
      .i_redirect_valid (i_redirect_valid),
      .i_redirect_idx   (redirect_idx),
      .i_pd_valid       (pd_valid),
      .i_pd_ptr         (pd_ptr),
      .o_wr_ptr_nxt     (wr_ptr_nxt),
      .o_fetch_ptr_nxt  (fetch_ptr_nxt),
      .o_commit_ptr_nxt (commit_ptr_nxt),
      .o_final_ptr_nxt  (final_ptr_nxt),
      .o_queue_final_nxt(queue_final_nxt),
      .o_room           (o_room),
      .o_room_redirect  (room_redirect),
      .i_cut            (cut_any),
      .i_pf_fire        (o_pf_valid && i_pf_ready),
      .o_pf_base        (pf_base)
  );

  // entry state
  assign redirect_ind_wrong = i_redirect_valid && i_redirect.keep &&
      i_redirect.cause == CAUSE_MISPREDICT &&
      (i_redirect.cfi == CFI_JUMP_IND || i_redirect.cfi == CFI_CALL_IND);

  knp_ftq_state #(
      .FTQ_DEPTH(FTQ_DEPTH)
  ) u_state (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cut(cut_any),
      .i_cut_ptr(cut_ptr),
      .i_wr_ptr(wr_ptr_r),
      .i_wr_take(wr_take),
      .i_wr_valid(i_wr_valid),
      .i_wr_idx(wr_idx),
      .i_bypass(bypass),
      .i_fetch_fire(fetch_fire),
      .i_fetch_idx(fetch_idx),
      .i_s3_valid(i_s3_valid),
      .i_s3_idx(s3_idx),
      .i_restart(restart_any),
      .i_restart_idx(restart_idx),
      .i_commit_fire(commit_fire),
      .i_commit_idx(commit_idx),
      .i_ind_wrong   (redirect_ind_wrong),
      .i_redirect_idx(redirect_idx),
      .o_written(written),
      .o_final(is_final),
      .o_fetched(fetched),
      .o_ind_wrong(ind_wrong)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      fetch_ptr_r <= '0;
      commit_ptr_r <= '0;
      final_ptr_r <= '0;
      ckpt_seen_r <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      fetch_ptr_r <= fetch_ptr_nxt;
      commit_ptr_r <= commit_ptr_nxt;
      final_ptr_r <= final_ptr_nxt;

      // checked by assertions only
      if (i_wr_valid) ckpt_seen_r[wr_idx] <= 1'b0;
      if (i_s2_live) ckpt_seen_r[i_s2_ptr[FTQ_IDX_W-1:0]] <= 1'b1;
    end
  end

  // target of the latest back-end redirect, which fetch may take as the last entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_valid_r <= 1'b0;
      lead_ptr_r   <= '0;
    end else if (i_redirect_valid) begin
      lead_valid_r <= 1'b1;
      lead_ptr_r   <= redirect_ptr + 1'b1;
    end else if (pd_valid || commit_fire) begin
      lead_valid_r <= 1'b0;
    end
  end

  // A restart or an S3 cut shares the prediction's write port with the S1 write, which it drops.
  // S2 writes the block before the S1 one and keeps a port of its own. A back-end redirect comes
  // with none of the other writes, so it is the default of the select, which keeps its valid off
  // the wide mux.
  always_comb begin
    pred_wr = i_redirect_valid || pd_valid || s3_override || i_wr_valid;
    if (pd_valid) begin
      pred_wr_idx  = pd_idx;
      pred_wr_data = i_pd_redirect.pred;
    end else if (s3_override) begin
      pred_wr_idx  = s3_idx;
      pred_wr_data = i_s3_pred;
    end else if (i_wr_valid) begin
      pred_wr_idx  = wr_idx;
      pred_wr_data = i_wr_pred;
    end else begin
      pred_wr_idx  = redirect_idx;
      pred_wr_data = redirect_pred;
    end
  end

  // A refused trim comes without an S2 rewrite and takes its port. A restart in the same cycle wins.
  always_comb begin
    pred_s2_wr = i_s2_valid || trim_fail;
    if (trim_fail_any) begin
      pred_s2_idx  = trim_idx;
      pred_s2_data = i_trim_pred;
    end else begin
      pred_s2_idx  = i_s2_ptr[FTQ_IDX_W-1:0];
      pred_s2_data = i_s2_pred;
    end
  end

  // entry payload
  always_ff @(posedge i_clk) begin
    if (i_wr_valid) begin
      src_r[wr_idx] <= {DIR_L0, DIR_L0};
      perc_valid_r[wr_idx] <= i_wr_perc_valid;
    end
    if (i_s3_valid && i_s3_perc) src_r[s3_idx] <= {DIR_PERC, DIR_PERC};

    // a predecode override before s3 leaves the block without sums
    if (pd_valid && !is_final[pd_idx]) perc_valid_r[pd_idx] <= 1'b0;
    if (i_s2_valid) src_r[i_s2_ptr[FTQ_IDX_W-1:0]] <= i_s2_src;
    if (pred_s2_wr) pred_r[pred_s2_idx] <= pred_s2_data;
    if (pred_wr) pred_r[pred_wr_idx] <= pred_wr_data;
    if (i_redirect_valid) src_r[redirect_idx] <= redirect_src;
  end

  function automatic logic ptr_le(knp_ftq_ptr_t a, knp_ftq_ptr_t b);
    return !ptr_younger(a, b);
  endfunction

  function automatic logic live(knp_ftq_ptr_t p, knp_ftq_ptr_t oldest, knp_ftq_ptr_t next);
    return ptr_le(oldest, p) && ptr_younger(next, p);
  endfunction

  assign o_pf_valid = i_rst_n && !restart_any && !squash.valid && (pf_base != wr_ptr_r);
  assign o_pf.ptr   = pf_base;
  assign o_pf.start = pf_start;
  assign o_pf.bad   = pf_bad;

`ifndef FORMAL
  a_pf_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ptr_le(
      fetch_ptr_r, pf_base
  ) && ptr_le(
      pf_base, wr_ptr_r
  ) && (o_pf_valid -> written[pf_base[FTQ_IDX_W-1:0]]));

  a_redirect_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_redirect_valid |-> (live(
      redirect_ptr, commit_ptr_r, wr_ptr_r
  ) && written[redirect_idx]));

  a_pd_redirect_fetched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pd_valid |-> (live(
      pd_ptr, commit_ptr_r, fetch_ptr_r
  ) && fetched[pd_idx]));

  a_commit_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_valid |-> ((FTQ_IDX_W'(i_commit.ftq_idx) == commit_idx) &&
                          (commit_ptr_r != wr_ptr_r) && written[commit_idx] &&
                          is_final[commit_idx]));

  a_redirect_commit_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_redirect_valid && i_commit_valid && i_commit.ftq_idx == i_redirect.ftq_idx));

  a_wr_fetch_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(restart_any || trim_fail_any) |-> (i_wr_fetch_valid == i_wr_valid));

  a_one_write_per_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(restart_any && (i_wr_valid || i_s2_valid)) &&
      !(s3_cut && i_s2_valid && i_s2_ptr == i_s3_ptr) &&
      !(i_wr_valid && i_s2_valid && i_s2_ptr == wr_ptr_r));

  a_s3_trim_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s3_trim |-> (i_s3_override && i_s3_valid && o_s3_started));

  a_trim_never_later :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_trim |-> (i_s3_pred.end_ofs <= pred_r[s3_idx].end_ofs));

  a_trim_fail_names_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trim_fail |-> (live(
      trim.ptr, commit_ptr_r, wr_ptr_r
  ) && is_final[trim_idx]));

  a_s3_override_is_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s3_override |-> i_s3_valid);

  a_s2_names_youngest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s2_valid |-> (i_s2_ptr + 1'b1 == wr_ptr_r && written[i_s2_ptr[FTQ_IDX_W-1:0]]));

  a_branch_list_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_wr_valid || i_wr_pred.br_valid != 2'b10) &&
      (!i_s2_valid || i_s2_pred.br_valid != 2'b10) &&
      (!pd_valid || i_pd_redirect.pred.br_valid != 2'b10));

  a_fetch_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_fetch_valid && !bypass) |-> written[fetch_idx]);

  a_fetch_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_fetch_valid && !i_fetch_ready) |=> (cut_any || o_flush.valid || (o_fetch_valid && $stable(
      o_fetch
  ))));

  a_s3_full_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s3_valid == (i_s3_full && !restart_any && !trim_fail_any));

  a_no_fetch_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush.valid |-> !o_fetch_valid);

  a_final_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s3_valid |-> (i_s3_ptr == final_ptr_r && written[i_s3_ptr[FTQ_IDX_W-1:0]]));

  a_s2_live_names_youngest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s2_live |-> (i_s2_ptr + 1'b1 == wr_ptr_r && !restart_any && !s3_cut));

  a_s2_override_youngest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s2_override |-> (i_s2_valid && !i_wr_valid && (i_s2_ptr + 1'b1 == wr_ptr_r)));

  a_s2_update_is_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s2_valid |-> (i_s2_live || s3_cut));

  a_restart_has_ckpt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart_any |-> ckpt_seen_r[restart_idx]);

  a_redirect_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_redirect_valid |-> (redirect_idx == redirect_ptr[FTQ_IDX_W-1:0]));

  a_fetch_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fetch_valid |-> (FTQ_PTR_W'(fetch_ptr_r - commit_ptr_r) < FTQ_PTR_W'(FETCH_AHEAD) ||
                         fetch_lead));

  // every redirect but one on a redirect target at the last entry leaves room for its target
  a_redirect_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_redirect_valid && fetched[redirect_idx]) |->
      (room_redirect || redirect_ptr == lead_ptr_r));

  a_commit_s2_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_valid |-> ckpt_seen_r[commit_idx]);

`endif

endmodule
