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

  // all entries are used, as two extra pointer bits let ptr_younger read a distance of 32 correctly
  localparam int unsigned FTQ_USABLE = FTQ_DEPTH;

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
  knp_pred_t                       pred_r          [FTQ_DEPTH];
  knp_dir_src_e   [           1:0] src_r           [FTQ_DEPTH];
  logic           [ FTQ_DEPTH-1:0] perc_valid_r;
  knp_ras_ckpt_t                   ras_ckpt_r      [FTQ_DEPTH];
  logic           [ FTQ_DEPTH-1:0] ind_wrong_r;
  logic           [ FTQ_DEPTH-1:0] ind_wrong_nxt;
  logic           [ FTQ_DEPTH-1:0] ckpt_seen_r;
  logic           [ FTQ_DEPTH-1:0] written_r;
  logic           [ FTQ_DEPTH-1:0] final_r;
  logic           [ FTQ_DEPTH-1:0] fetched_r;

  // pointers
  knp_ftq_ptr_t                    wr_ptr_r;
  knp_ftq_ptr_t                    fetch_ptr_r;
  knp_ftq_ptr_t                    commit_ptr_r;
  knp_ftq_ptr_t                    final_ptr_r;
  knp_ftq_ptr_t                    wr_ptr_nxt;
  knp_ftq_ptr_t                    fetch_ptr_nxt;
  knp_ftq_ptr_t                    commit_ptr_nxt;
  knp_ftq_ptr_t                    final_ptr_nxt;
  knp_ftq_ptr_t                    queue_final_nxt;
  logic                            pd_live;

  knp_ftq_ptr_t                    redirect_ptr;
  idx_t                            redirect_idx;
  knp_pred_t                       redirect_old;
  logic                            pred_wr;
  idx_t                            pred_wr_idx;
  knp_pred_t                       pred_wr_data;
  logic                            pred_s2_wr;
  idx_t                            pred_s2_idx;
  knp_pred_t                       pred_s2_data;
  knp_pred_t                       redirect_pred;
  logic           [           1:0] redirect_kept;
  knp_dir_src_e   [           1:0] redirect_src;
  logic                            pd_valid;
  knp_ftq_ptr_t                    pd_ptr;
  idx_t                            pd_idx;
  idx_t                            commit_last_idx;
  logic                            room_redirect;
  logic                            room_pd;
  logic                            room_seq;
  logic                            restart_any;
  knp_ftq_ptr_t                    restart_ptr;
  idx_t                            restart_idx;
  logic                            restore_pd;
  idx_t                            restore_idx;
  logic           [   GHIST_W-1:0] restore_ghist;
  logic           [   PHIST_W-1:0] restore_phist;
  knp_pred_t                       restore_pred;
  logic                            s3_cut;
  logic                            s3_override;
  logic                            s3_trim;
  logic                            trim_valid_r;
  knp_trim_t                       trim_r;
  logic                            trim_armed_r;
  logic                            trim_fail_any;
  logic                            trim_fail;
  idx_t                            trim_idx;
  logic                            wr_take;
  idx_t                            s3_idx;
  logic                            cut_any;
  knp_flush_t                      squash_nxt;
  knp_flush_t                      squash_r;
  knp_ftq_ptr_t                    cut_ptr;
  idx_t                            cut_idx;
  logic                            perc_train_ok;
  logic                            ind_free;
  logic                            target_ok;
  logic                            ind_need;
  logic                            ind_pend_r;
  knp_ind_train_t                  ind_req_r;
  knp_ind_meta_t                   commit_ind_meta;
  // the way, counters and straddle bit are for the btb
  /* verilator lint_off UNUSEDSIGNAL */
  knp_btb_meta_t                   commit_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  knp_vaddr_t                      commit_start;
  knp_perc_idxs_t                  commit_perc_idx;
  knp_pred_t                       commit_pred;
  knp_perc_sum_t  [PERC_BANKS-1:0] commit_sums;
  knp_pred_t                       check_pred;

  logic                            bypass;
  logic                            fetch_last;
  logic                            fetch_lead;
  logic                            lead_valid_r;
  knp_ftq_ptr_t                    lead_ptr_r;
  knp_ftq_ptr_t                    pf_ptr_r;
  knp_ftq_ptr_t                    pf_base;
  knp_vaddr_t                      fetch_start;
  logic                            fetch_bad;
  knp_vaddr_t                      pf_start;
  logic                            pf_bad;
  logic                            fetch_fire;
  idx_t                            fetch_idx;
  idx_t                            wr_idx;
  idx_t                            commit_idx;
  logic                            commit_fire;
  logic                            paged;
  logic           [ FTQ_DEPTH-1:0] drop;
  logic           [ FTQ_DEPTH-1:0] written_nxt;
  logic           [ FTQ_DEPTH-1:0] final_nxt;
  logic           [ FTQ_DEPTH-1:0] fetched_nxt;
  knp_ftq_ptr_t                    occupancy_nxt;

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
  assign redirect_old = pred_r[redirect_idx];

  // Cut the entry at the named instruction. The target is the redirect's also when the cut block is
  // not taken, where no unit reads it, so only the branch list of the entry is read.
  always_comb begin
    redirect_pred = redirect_old;
    redirect_src  = src_r[redirect_idx];
    for (int i = 0; i < 2; i++) begin
      redirect_kept[i] = redirect_old.br_valid[i] && (redirect_old.br_ofs[i] < i_redirect.ofs);
      if (!redirect_kept[i]) begin
        redirect_pred.br_ofs[i]   = '0;
        redirect_pred.br_taken[i] = 1'b0;
      end
    end
    redirect_pred.br_valid = redirect_kept;
    redirect_pred.end_ofs  = i_redirect.ofs;
    redirect_pred.target   = i_redirect.target[VA_W-1:0];
    if (i_redirect.keep) begin
      redirect_pred.taken = i_redirect.taken;
      redirect_pred.cfi   = i_redirect.cfi;

      // the instruction's own history bit, dropped when two older branches fill the list
      if (i_redirect.cfi == CFI_BRANCH && !redirect_kept[1]) begin
        if (redirect_kept[0]) begin
          redirect_pred.br_valid[1] = 1'b1;
          redirect_pred.br_ofs[1]   = i_redirect.ofs;
          redirect_pred.br_taken[1] = i_redirect.taken;
          redirect_src[1]           = DIR_NONE;
        end else begin
          redirect_pred.br_valid[0] = 1'b1;
          redirect_pred.br_ofs[0]   = i_redirect.ofs;
          redirect_pred.br_taken[0] = i_redirect.taken;
          redirect_src[0]           = DIR_NONE;
        end
      end
    end else begin
      redirect_pred.taken = 1'b0;
      redirect_pred.cfi   = CFI_NONE;
    end
  end

  // a branch missing from the list was predicted by no one
  always_comb begin
    o_redirect_src = DIR_NONE;
    for (int i = 0; i < 2; i++) begin
      if (redirect_old.br_valid[i] && (redirect_old.br_ofs[i] == i_redirect.ofs)) begin
        o_redirect_src = src_r[redirect_idx][i];
      end
    end
  end

  // predecode override, ignored under a back-end redirect
  // an override from a block that the pending squash removes is stale
  assign pd_valid = i_pd_redirect_valid && !i_redirect_valid && !flush_hits(
      squash_r, i_pd_redirect.ptr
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

  // The trim reaches the fetch units a cycle later, from a register, so the perceptron sums stay
  // off their state.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) trim_valid_r <= 1'b0;
    else trim_valid_r <= s3_trim;
  end

  always_ff @(posedge i_clk) begin
    if (s3_trim) begin
      trim_r.ptr <= i_s3_ptr;
      trim_r.end_ofs <= i_s3_pred.end_ofs;
      trim_r.taken <= i_s3_pred.taken;
      trim_r.target <= i_s3_pred.target;
    end
  end

  assign o_trim_valid = trim_valid_r;
  assign o_trim = trim_r;

  // A taken end needs a conditional branch there, which only the fetch units can see. The failure
  // comes from their registers, a cycle after they decide, and acts like a predecode override of
  // the trimmed block back to its s2 prediction. A restart before it removes the block or replaces
  // its prediction, so it ends the wait.
  assign trim_idx = trim_r.ptr[FTQ_IDX_W-1:0];
  assign trim_fail_any = trim_armed_r && i_trim_fail;
  assign trim_fail = trim_fail_any && !restart_any;
  assign o_trim_fail = trim_fail_any;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) trim_armed_r <= 1'b0;
    else if (s3_trim) trim_armed_r <= i_s3_pred.taken;
    else if (restart_any || trim_fail_any) trim_armed_r <= 1'b0;
  end

  // the younger block that s1 writes in an s3 override cycle is dropped with the others
  assign wr_take = i_wr_valid && !s3_cut && !trim_fail_any;
  assign cut_any = restart_any || s3_cut || trim_fail;
  assign cut_ptr = restart_any ? restart_ptr : (trim_fail_any ? trim_r.ptr : i_s3_ptr);
  assign cut_idx = cut_ptr[FTQ_IDX_W-1:0];

  assign o_restart_valid = restart_any;
  assign o_restart_redirect = i_redirect_valid;
  assign o_restart_target = i_redirect.target;
  assign o_restart_pred = redirect_pred;

  assign o_pd_restart_pred = i_pd_redirect.pred;

  // The histories and the ras checkpoint have one read port for both restarts, which are never
  // taken together. The bpu reaches its perceptron and ras through them with time to spare. The
  // port follows the raw override valid, which leaves the squash compare off the override's path.
  assign restore_pd = i_pd_redirect_valid && !i_redirect_valid;
  assign restore_idx = restore_pd ? pd_idx : redirect_idx;
  assign restore_pred = restore_pd ? i_pd_redirect.pred : redirect_pred;
  assign o_restart_ghist = restore_ghist;
  assign o_restart_phist = restore_phist;
  assign o_restart_ras_ckpt = ras_ckpt_r[restore_idx];
  assign o_pd_restart_ghist = restore_ghist;
  assign o_pd_restart_phist = restore_phist;
  assign o_pd_restart_ras = o_restart_ras_ckpt;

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

  // history checkpoints
  knp_ftq_hist #(
      .FTQ_DEPTH(FTQ_DEPTH),
      .HIST_W   (GHIST_W)
  ) u_ghist (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_valid     (wr_take),
      .i_wr_idx       (wr_idx),
      .i_wr_hist      (i_wr_ghist),
      .i_wr_step      (ghist_step(i_wr_pred)),
      .i_s2_override  (i_s2_override),
      .i_s2_step      (ghist_step(i_s2_pred)),
      .i_s3_cut       (s3_cut || trim_fail),
      .i_s3_idx       (trim_fail_any ? trim_idx : s3_idx),
      .i_s3_step      (ghist_step(trim_fail_any ? i_trim_pred : i_s3_pred)),
      .i_restart_valid(restart_any),
      .i_restart_idx  (restore_idx),
      .i_restart_step (ghist_step(restore_pred)),
      .o_restart_hist (restore_ghist)
  );

  knp_ftq_hist #(
      .FTQ_DEPTH(FTQ_DEPTH),
      .HIST_W   (PHIST_W)
  ) u_phist (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_valid     (wr_take),
      .i_wr_idx       (wr_idx),
      .i_wr_hist      (i_wr_phist),
      .i_wr_step      (phist_step(i_wr_pred)),
      .i_s2_override  (i_s2_override),
      .i_s2_step      (phist_step(i_s2_pred)),
      .i_s3_cut       (s3_cut || trim_fail),
      .i_s3_idx       (trim_fail_any ? trim_idx : s3_idx),
      .i_s3_step      (phist_step(trim_fail_any ? i_trim_pred : i_s3_pred)),
      .i_restart_valid(restart_any),
      .i_restart_idx  (restore_idx),
      .i_restart_step (phist_step(restore_pred)),
      .o_restart_hist (restore_phist)
  );

  // The override squash (predecode or S3) reaches the fetch units one cycle late, from a register,
  // to keep the prediction compare out of their flush logic. Fetch is held off in the squash cycle
  // and in the cycle of a restart, so no block written after the squash meets it. An S3 override
  // does not hold fetch, to keep the perceptron sums out of the fetch units, and the squash also
  // covers a block that fetch takes in that cycle. An S2 override needs no squash, because its
  // block is the youngest one written.
  always_comb begin
    squash_nxt = '0;
    if (pd_valid) begin
      squash_nxt.valid = 1'b1;
      squash_nxt.ptr   = pd_ptr;
    end else if (trim_fail) begin
      squash_nxt.valid = 1'b1;
      squash_nxt.ptr   = trim_r.ptr;
    end else if (s3_cut) begin
      squash_nxt.valid = 1'b1;
      squash_nxt.ptr   = i_s3_ptr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) squash_r <= '0;
    else squash_r <= squash_nxt;
  end

  // The registered squash goes out on its own as well. A unit that tests its pointers against it and
  // takes the redirect from o_flush.all keeps the redirect pointer compare off its flush path.
  assign o_squash = squash_r;

  // the back-end redirect stays in the same cycle
  always_comb begin
    o_flush = squash_r;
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
  assign o_fetch_valid = i_rst_n && !restart_any && !squash_r.valid &&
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

  // Commit and training. The BTB takes every request and drops a change that finds its queue
  // full. The perceptron does the same except during its clear sweep, when a full queue holds the
  // commit. An indirect request that finds the register busy is dropped.
  assign perc_train_ok = i_commit.empty || i_perc_train_ready;
  assign o_commit_ready = i_rst_n && perc_train_ok;
  assign commit_fire = i_commit_valid && o_commit_ready;
  assign o_btb_train_valid = i_rst_n && i_commit_valid && !i_commit.empty && perc_train_ok;
  assign o_perc_train_valid = i_rst_n && i_commit_valid && !i_commit.empty &&
      perc_valid_r[commit_idx];

  // the branches of the l1 slots that executed, as the bimodal counters see them
  always_comb begin
    o_perc_train.meta.valid = perc_valid_r[commit_idx];
    o_perc_train.meta.idx   = commit_perc_idx;
    o_perc_train.meta.sums  = commit_sums;
    for (int s = 0; s < PERC_BANKS; s++) begin
      o_perc_train.exec[s] = commit_meta.hit && commit_meta.slot_valid[s] &&
          (commit_meta.slot_cfi[s] == CFI_BRANCH) && (commit_meta.slot_ofs[s] <= i_commit.last_ofs);
      o_perc_train.taken[s] = i_commit.taken && (i_commit.taken_ofs == commit_meta.slot_ofs[s]);
      o_perc_train.col[s] = perc_col(commit_start[4:1], commit_meta.slot_ofs[s]);
      o_perc_train.bias_col[s] = perc_bias_col(commit_start[4:1], commit_meta.slot_ofs[s]);
      o_perc_train.hint[s] = commit_meta.slot_ctr[s][1];
    end
  end

  always_comb begin
    o_btb_train.start = commit_start;
    o_btb_train.meta = commit_meta;
    o_btb_train.pred = commit_pred;
    o_btb_train.taken = i_commit.taken;
    o_btb_train.taken_ofs = i_commit.taken_ofs;
    o_btb_train.cfi = i_commit.cfi;
    o_btb_train.target = i_commit.target[VA_W-1:0];
    o_btb_train.last_ofs = i_commit.last_ofs;
    o_btb_train.target_ok = target_ok;
  end

  always_comb begin
    if (paged)
      target_ok = (&i_commit.target[XLEN-1:VA_W-1]) || (i_commit.target[XLEN-1:VA_W-1] == '0);
    else target_ok = (i_commit.target[XLEN-1:VA_W] == '0);
  end

  // indirect training: a committed indirect jump or call that the table missed or that was
  // redirected as a mispredict
  assign ind_need = !i_commit.empty && i_commit.taken && (i_commit.cfi == CFI_JUMP_IND ||
                                                           i_commit.cfi == CFI_CALL_IND) &&
      (!commit_ind_meta.hit || ind_wrong_r[commit_idx]);

  assign ind_free = !ind_pend_r || i_ind_train_ready;
  assign o_ind_train_drop = commit_fire && ind_need && !ind_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ind_pend_r <= 1'b0;
    end else if (commit_fire && ind_need && ind_free) begin
      ind_pend_r <= 1'b1;
    end else if (i_ind_train_ready) begin
      ind_pend_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit_fire && ind_need && ind_free) begin
      ind_req_r.meta <= commit_ind_meta;
      ind_req_r.mispredict <= ind_wrong_r[commit_idx];
      ind_req_r.target_ok <= target_ok;
      ind_req_r.target <= i_commit.target[VA_W-1:0];
    end
  end

  assign o_ind_train_valid = ind_pend_r;
  assign o_ind_train = ind_req_r;

  // commit-only fields
  knp_ftq_meta #(
      .FTQ_DEPTH(FTQ_DEPTH)
  ) u_meta (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_rd_idx          (commit_ptr_nxt[FTQ_IDX_W-1:0]),
      .i_commit_idx      (commit_idx),
      .o_commit_start    (commit_start),
      .o_commit_perc_idx (commit_perc_idx),
      .o_commit_meta     (commit_meta),
      .o_commit_ind_meta (commit_ind_meta),
      .o_commit_pred     (commit_pred),
      .o_commit_sums     (commit_sums),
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
      .i_commit_valid    (i_commit_valid),
      .i_check_pred      (check_pred),
      .i_check_sums_valid(perc_valid_r[commit_idx])
  );

  // The flop prediction at the commit index feeds only the commit record check. It is tied off
  // in synthesis, which keeps the hierarchy and would otherwise build a read mux for it.
`ifdef SYNTHESIS
  assign check_pred = '0;
`else
  assign check_pred = pred_r[commit_idx];
`endif

  // pointers
  always_comb begin
    if (i_redirect_valid || pd_valid) begin
      wr_ptr_nxt = restart_ptr + 1'b1;
      fetch_ptr_nxt = restart_ptr + 1'b1;
      final_ptr_nxt = restart_ptr + 1'b1;
    end else if (trim_fail_any) begin
      wr_ptr_nxt = trim_r.ptr + 1'b1;
      fetch_ptr_nxt = trim_r.ptr + 1'b1;
      final_ptr_nxt = trim_r.ptr + 1'b1;
    end else if (s3_cut) begin
      wr_ptr_nxt = i_s3_ptr + 1'b1;
      if (s3_trim) fetch_ptr_nxt = i_s3_ptr + 1'b1;
      else fetch_ptr_nxt = fetch_ptr_r + FTQ_PTR_W'(fetch_fire);
      final_ptr_nxt = i_s3_ptr + 1'b1;
    end else begin
      wr_ptr_nxt = wr_ptr_r + FTQ_PTR_W'(i_wr_valid);
      fetch_ptr_nxt = fetch_ptr_r + FTQ_PTR_W'(fetch_fire);
      final_ptr_nxt = i_s3_valid ? i_s3_ptr + 1'b1 : final_ptr_r;
    end
    commit_ptr_nxt = commit_ptr_r + FTQ_PTR_W'(commit_fire);
  end

  // The queue drops everything under a back-end redirect and ignores the final pointer then, so
  // its copy leaves the redirect out. It takes the predecode override and the s3 block without
  // the redirect gates, which the bpu would otherwise pass back into the queue's output head.
  assign pd_live = i_pd_redirect_valid && !flush_hits(squash_r, i_pd_redirect.ptr);

  always_comb begin
    if (pd_live) queue_final_nxt = pd_ptr + 1'b1;
    else if (trim_fail_any) queue_final_nxt = trim_r.ptr + 1'b1;
    else if (i_s3_full) queue_final_nxt = i_s3_ptr + 1'b1;
    else queue_final_nxt = final_ptr_r;
  end

  // the block in s1 counts as written even if s2 squashes it, which keeps the l1 compare out of
  // the s0 enable at the cost of one entry in that cycle
  assign room_seq = (FTQ_PTR_W'(wr_ptr_r + 1'b1 - commit_ptr_r) < FTQ_PTR_W'(FTQ_USABLE));
  assign room_pd = (FTQ_PTR_W'(pd_ptr + 1'b1 - commit_ptr_r) < FTQ_PTR_W'(FTQ_USABLE));

  // A back-end redirect leaves no room only when it names the entry before the commit pointer.
  // That is compared at the port index to keep the pointer adder out of the s0 enable.
  assign commit_last_idx = commit_idx - 1'b1;
  assign room_redirect = (redirect_idx != commit_last_idx);
  assign o_room = i_redirect_valid ? room_redirect : (pd_valid ? room_pd : room_seq);

  // checked by assertions only
  assign occupancy_nxt = (restart_any ? restart_ptr : wr_ptr_r) + 1'b1 - commit_ptr_r;

  // entries younger than the restarting one
  always_comb begin
    for (int i = 0; i < FTQ_DEPTH; i++) begin
      drop[i] = cut_any &&
          (FTQ_IDX_W'(i - cut_idx) != '0) &&
          (FTQ_PTR_W'(FTQ_IDX_W'(i - cut_idx)) < FTQ_PTR_W'(wr_ptr_r - cut_ptr));
    end
  end

  // state bits
  always_comb begin
    written_nxt = written_r & ~drop;
    final_nxt   = final_r;
    fetched_nxt = fetched_r;
    if (wr_take) begin
      written_nxt[wr_idx] = 1'b1;
      final_nxt[wr_idx]   = 1'b0;
      fetched_nxt[wr_idx] = bypass && fetch_fire;
    end
    if (fetch_fire && !bypass) fetched_nxt[fetch_idx] = 1'b1;
    if (i_s3_valid) final_nxt[i_s3_ptr[FTQ_IDX_W-1:0]] = 1'b1;
    if (restart_any) final_nxt[restart_idx] = 1'b1;
    if (commit_fire) written_nxt[commit_idx] = 1'b0;
  end

  // an indirect jump or call redirected as a mispredict is trained at commit even on a hit
  always_comb begin
    ind_wrong_nxt = ind_wrong_r;
    if (i_wr_valid) ind_wrong_nxt[wr_idx] = 1'b0;
    if (i_redirect_valid && i_redirect.keep && i_redirect.cause == CAUSE_MISPREDICT &&
        (i_redirect.cfi == CFI_JUMP_IND || i_redirect.cfi == CFI_CALL_IND)) begin
      ind_wrong_nxt[redirect_idx] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      fetch_ptr_r <= '0;
      commit_ptr_r <= '0;
      final_ptr_r <= '0;
      written_r <= '0;
      final_r <= '0;
      fetched_r <= '0;
      ind_wrong_r <= '0;
      ckpt_seen_r <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      fetch_ptr_r <= fetch_ptr_nxt;
      commit_ptr_r <= commit_ptr_nxt;
      final_ptr_r <= final_ptr_nxt;

      written_r <= written_nxt;
      final_r <= final_nxt;
      fetched_r <= fetched_nxt;
      ind_wrong_r <= ind_wrong_nxt;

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
    if (pd_valid && !final_r[pd_idx]) perc_valid_r[pd_idx] <= 1'b0;
    if (i_s2_live) ras_ckpt_r[i_s2_ptr[FTQ_IDX_W-1:0]] <= i_s2_ras_ckpt;
    if (i_s2_valid) src_r[i_s2_ptr[FTQ_IDX_W-1:0]] <= i_s2_src;
    if (pred_s2_wr) pred_r[pred_s2_idx] <= pred_s2_data;
    if (pred_wr) pred_r[pred_wr_idx] <= pred_wr_data;
    if (i_redirect_valid) src_r[redirect_idx] <= redirect_src;
  end

  // history bits that a block adds, one per listed branch and two path bits for a taken block
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [1:0] ghist_step(knp_pred_t p);
    return 2'(p.br_valid[0]) + 2'(p.br_valid[1]);
  endfunction

  function automatic logic [1:0] phist_step(knp_pred_t p);
    return p.taken ? 2'd2 : 2'd0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic ptr_le(knp_ftq_ptr_t a, knp_ftq_ptr_t b);
    return !ptr_younger(a, b);
  endfunction

  function automatic logic live(knp_ftq_ptr_t p, knp_ftq_ptr_t oldest, knp_ftq_ptr_t next);
    return ptr_le(oldest, p) && ptr_younger(next, p);
  endfunction

  // prefetch pointer: from the fetch pointer to the write pointer, back to fetch on a flush
  assign pf_base = ptr_younger(fetch_ptr_r, pf_ptr_r) ? fetch_ptr_r : pf_ptr_r;
  assign o_pf_valid = i_rst_n && !restart_any && !squash_r.valid && (pf_base != wr_ptr_r);
  assign o_pf.ptr = pf_base;
  assign o_pf.start = pf_start;
  assign o_pf.bad = pf_bad;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pf_ptr_r <= '0;
    else if (cut_any) pf_ptr_r <= fetch_ptr_nxt;
    else pf_ptr_r <= pf_base + FTQ_PTR_W'(o_pf_valid && i_pf_ready);
  end

`ifndef FORMAL
  a_pf_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ptr_le(
      fetch_ptr_r, pf_base
  ) && ptr_le(
      pf_base, wr_ptr_r
  ) && (o_pf_valid -> written_r[pf_base[FTQ_IDX_W-1:0]]));

  a_pointer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ptr_le(
      commit_ptr_r, fetch_ptr_r
  ) && ptr_le(
      fetch_ptr_r, wr_ptr_r
  ) && ptr_le(
      final_ptr_r, wr_ptr_r
  ) && ptr_le(
      commit_ptr_r, final_ptr_r
  ));

  a_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      FTQ_PTR_W'(wr_ptr_r - commit_ptr_r) <= FTQ_PTR_W'(FTQ_USABLE));

  a_write_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid |-> (FTQ_PTR_W'(wr_ptr_r - commit_ptr_r) < FTQ_PTR_W'(FTQ_USABLE)));

  a_redirect_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_redirect_valid |-> (live(
      redirect_ptr, commit_ptr_r, wr_ptr_r
  ) && written_r[redirect_idx]));

  a_pd_redirect_fetched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pd_valid |-> (live(
      pd_ptr, commit_ptr_r, fetch_ptr_r
  ) && fetched_r[pd_idx]));

  a_commit_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_valid |-> ((FTQ_IDX_W'(i_commit.ftq_idx) == commit_idx) &&
                          (commit_ptr_r != wr_ptr_r) && written_r[commit_idx] &&
                          final_r[commit_idx]));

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
      trim_r.ptr, commit_ptr_r, wr_ptr_r
  ) && final_r[trim_idx]));

  a_s3_override_is_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s3_override |-> i_s3_valid);

  a_perc_train_follows_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_perc_train_valid && i_perc_train_ready |-> commit_fire);

  a_s2_names_youngest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s2_valid |-> (i_s2_ptr + 1'b1 == wr_ptr_r && written_r[i_s2_ptr[FTQ_IDX_W-1:0]]));

  a_branch_list_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_wr_valid || i_wr_pred.br_valid != 2'b10) &&
      (!i_s2_valid || i_s2_pred.br_valid != 2'b10) &&
      (!pd_valid || i_pd_redirect.pred.br_valid != 2'b10));

  a_fetch_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_fetch_valid && !bypass) |-> written_r[fetch_idx]);

  a_fetch_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_fetch_valid && !i_fetch_ready) |=> (cut_any || o_flush.valid || (o_fetch_valid && $stable(
      o_fetch
  ))));

  a_queue_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_redirect_valid |-> (o_final_ptr_nxt == final_ptr_nxt));

  a_s3_full_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s3_valid == (i_s3_full && !restart_any && !trim_fail_any));

  a_no_fetch_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush.valid |-> !o_fetch_valid);

  a_final_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s3_valid |-> (i_s3_ptr == final_ptr_r && written_r[i_s3_ptr[FTQ_IDX_W-1:0]]));

  a_train_follows_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_btb_train_valid && i_btb_train_ready |-> commit_fire);

  a_s2_live_names_youngest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s2_live |-> (i_s2_ptr + 1'b1 == wr_ptr_r && !restart_any && !s3_cut));

  a_s2_override_youngest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s2_override |-> (i_s2_valid && !i_wr_valid && (i_s2_ptr + 1'b1 == wr_ptr_r)));

  a_squash_not_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !squash_r.all);

  a_s2_update_is_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s2_valid |-> (i_s2_live || s3_cut));

  a_restart_has_ckpt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart_any |-> ckpt_seen_r[restart_idx]);

  a_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_room == (occupancy_nxt < FTQ_PTR_W'(FTQ_USABLE)));

  a_redirect_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_redirect_valid |-> (redirect_idx == redirect_ptr[FTQ_IDX_W-1:0]));

  a_ind_train_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ind_train_valid && !i_ind_train_ready) |=> (o_ind_train_valid && $stable(
      o_ind_train
  )));

  a_ind_train_one_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (commit_fire && ind_need && !o_ind_train_drop) |-> (!ind_pend_r || i_ind_train_ready));

  // only the perceptron, in its clear sweep, may hold a commit
  a_commit_held_by_perc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_commit_valid && !o_commit_ready) |-> (!i_commit.empty && !i_perc_train_ready));

  a_btb_never_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_btb_train_valid |-> i_btb_train_ready);

  a_fetch_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fetch_valid |-> (FTQ_PTR_W'(fetch_ptr_r - commit_ptr_r) < FTQ_PTR_W'(FETCH_AHEAD) ||
                         fetch_lead));

  // every redirect but one on a redirect target at the last entry leaves room for its target
  a_redirect_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_redirect_valid && fetched_r[redirect_idx]) |->
      (room_redirect || redirect_ptr == lead_ptr_r));

  a_commit_s2_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_valid |-> ckpt_seen_r[commit_idx]);

`endif

endmodule
