module knp_bpu
  import knp_pkg::*;
  import knp_btb_pkg::*;
  import knp_perc_pkg::*;
  import knp_ind_pkg::*;
  import knp_bpu_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic     [     XLEN-1:0] i_boot_addr,
    // only the translation mode and privilege are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  knp_csr_t                 i_csr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     [XLEN-VA_W-1:0] o_pc_hi,

    // btb lookup
    output knp_vaddr_t                   o_s1_pc,
    input  logic                         i_l0_hit,
    input  knp_pred_t                    i_l0_pred,
    output logic                         o_s0_valid,
    output knp_vaddr_t                   o_s0_pc,
    input  logic                         i_l1_valid,
    input  knp_vaddr_t                   i_l1_pc,
    input  logic                         i_l1_hit,
    input  knp_pred_t                    i_l1_pred,
    input  knp_btb_meta_t                i_l1_meta,
    input  knp_vaddr_t    [L1_SLOTS-1:0] i_l1_target,
    input  logic                         i_s0_block,
    input  logic                         i_btb_ready,

    // perceptron
    input  logic                            i_perc_en,
    output logic                            o_perc_s0_valid,
    output logic           [   GHIST_W-1:0] o_perc_s0_ghist,
    output logic           [   PHIST_W-1:0] o_perc_s0_phist,
    input  logic                            i_perc_ready,
    input  logic                            i_perc_block,
    input  knp_perc_idxs_t                  i_perc_s1_idx,
    input  knp_perc_sum_t  [PERC_BANKS-1:0] i_perc_s3_sum,
    input  logic           [PERC_BANKS-1:0] i_perc_s3_dir,
    output logic                            o_perc_s3_valid,

    // indirect table
    input  logic          i_ind_en,
    output logic          o_ind_s0_valid,
    output knp_phist_t    o_ind_s0_phist,
    input  logic          i_ind_block,
    input  logic          i_ind_s2_valid,
    input  logic          i_ind_s2_hit,
    input  knp_vaddr_t    i_ind_s2_target,
    input  knp_ind_meta_t i_ind_s2_meta,

    // return address stack
    input  logic          i_ras_en,
    input  knp_ras_ckpt_t i_ras_ckpt,
    output logic          o_ras_push,
    output logic          o_ras_pop,
    output knp_vaddr_t    o_ras_push_addr,
    output logic          o_ras_restore,
    output knp_ras_ckpt_t o_ras_restore_ckpt,
    output logic          o_ras_restore_push,
    output logic          o_ras_restore_pop,
    output knp_vaddr_t    o_ras_restore_addr,
    output logic          o_ras_restore_undo,

    // l0 write
    output logic       o_l0_wr_valid,
    output knp_vaddr_t o_l0_wr_pc,
    output logic       o_l0_wr_keep,
    output knp_pred_t  o_l0_wr_pred,

    // ftq write in s1
    output logic                         o_wr_valid,
    output knp_vaddr_t                   o_wr_start,
    output logic                         o_wr_bad,
    output knp_pred_t                    o_wr_pred,
    output logic           [GHIST_W-1:0] o_wr_ghist,
    output logic           [PHIST_W-1:0] o_wr_phist,
    output logic                         o_wr_perc_valid,
    output knp_perc_idxs_t               o_wr_perc_idx,
    input  knp_ftq_ptr_t                 i_wr_ptr,
    input  logic                         i_room,

    // ftq update in s2
    output logic          o_s2_valid,
    output logic          o_s2_fetch_valid,
    output logic          o_wr_fetch_valid,
    output knp_ftq_ptr_t  o_s2_ptr,
    output knp_pred_t     o_s2_pred,
    output knp_btb_meta_t o_s2_meta,
    output logic          o_s2_override,

    // direction source of each branch in the s2 list
    output knp_dir_src_e [1:0] o_s2_src,

    // ftq checkpoint and indirect metadata of the block in s2
    output logic          o_s2_live,
    output knp_ras_ckpt_t o_s2_ras_ckpt,
    output knp_ind_meta_t o_s2_ind_meta,

    // final in s3, with the perceptron override, and whether s3 holds a block before a restart
    // drops it
    output logic                           o_s3_valid,
    output logic                           o_s3_full,
    output knp_ftq_ptr_t                   o_s3_ptr,
    output logic                           o_s3_override,
    output logic                           o_s3_perc,
    output knp_pred_t                      o_s3_pred,
    output knp_perc_sum_t [PERC_BANKS-1:0] o_s3_sum,
    input  logic                           i_s3_started,
    output logic                           o_s3_trim,

    // s2 prediction of the trimmed block, restored when no fetch unit could apply the trim
    input  logic      i_trim_fail,
    output knp_pred_t o_trim_pred,

    // restart from the ftq
    input logic                        i_restart_valid,
    input logic                        i_restart_redirect,
    input logic          [   XLEN-1:0] i_restart_target,
    input knp_vaddr_t                  i_restart_start,
    input knp_pred_t                   i_restart_pred,
    input logic          [GHIST_W-1:0] i_restart_ghist,
    input logic          [PHIST_W-1:0] i_restart_phist,
    input knp_ras_ckpt_t               i_restart_ras_ckpt,

    // restart after a predecode override
    input knp_vaddr_t                  i_pd_restart_start,
    input knp_pred_t                   i_pd_restart_pred,
    input logic          [GHIST_W-1:0] i_pd_restart_ghist,
    input logic          [PHIST_W-1:0] i_pd_restart_phist,
    input knp_ras_ckpt_t               i_pd_restart_ras
);

  localparam int unsigned HI_W = XLEN - VA_W;

  logic                            paged;

  // s1 state
  logic                            s1_valid_r;
  knp_vaddr_t                      s1_pc_r;
  logic                            s1_bad_r;
  logic                            s1_lookup_r;
  logic           [   GHIST_W-1:0] ghist_r;
  logic           [   PHIST_W-1:0] phist_r;

  // s0 hold
  logic                            hold_valid_r;
  knp_vaddr_t                      hold_pc_r;
  logic                            hold_bad_r;
  logic           [      HI_W-1:0] pc_hi_r;

  // s2 state
  logic                            s2_valid_r;
  knp_ftq_ptr_t                    s2_ptr_r;
  knp_vaddr_t                      s2_start_r;
  knp_pred_t                       s2_pred_r;
  logic                            s2_l0_hit_r;
  logic                            s2_perc_r;
  logic                            s2_lookup_r;
  logic           [        VA_W:0] s2_next_r;
  logic           [           6:0] s2_effect_r;
  logic           [   GHIST_W-1:0] s2_ghist_r;
  logic           [   PHIST_W-1:0] s2_phist_r;

  // s3 state
  logic                            s3_valid_r;
  knp_ftq_ptr_t                    s3_ptr_r;
  logic                            s3_check_r;
  logic                            s3_perc_r;
  logic                            s3_l0_hit_r;
  logic                            s3_l0_keep_r;
  knp_vaddr_t                      s3_start_r;
  knp_pred_t                       s3_s1_pred_r;
  knp_pred_t                       s3_pred_r;
  knp_slot_view_t                  s3_view_r;
  logic           [        VA_W:0] s3_next_r;
  logic           [           6:0] s3_effect_r;
  logic           [   GHIST_W-1:0] s3_ghist_r;
  logic           [   PHIST_W-1:0] s3_phist_r;

  // s1 perceptron and indirect reads
  logic                            s1_perc_r;
  logic                            s1_ind_r;

  // indirect answer and ras checkpoint of the block in s2 and s3
  logic                            s2_ind_r;
  knp_ras_ckpt_t                   s3_ras_ckpt_r;


  logic                            s1_l0_use;
  knp_pred_t                       s1_pred;
  logic           [        VA_W:0] s1_next;
  logic                            s1_write;
  logic                            s1_keep;

  logic                            s2_check;
  knp_slot_view_t                  s2_view;
  knp_pred_t                       s2_pred;
  logic           [        VA_W:0] s2_next;
  logic                            s2_differ;
  logic                            s2_override;
  logic                            s2_update;
  logic                            s2_offer;
  logic                            s2_qualify;
  logic                            s2_live;
  knp_pred_t                       s2_final;

  logic                            s3_use_perc;
  logic           [PERC_BANKS-1:0] s3_dir;
  knp_pred_t                       s3_pred;
  logic           [        VA_W:0] s3_next;
  logic                            s3_override;
  logic                            s3_l0_wr;
  logic                            s3_later;
  logic                            s3_trim;
  knp_pred_t                       s3_cut_pred;
  logic           [        VA_W:0] s3_cut_next;
  knp_pred_t                       s3_ftq_pred;
  logic                            s3_cut;
  logic           [        VA_W:0] trim_next_r;
  logic           [   GHIST_W-1:0] trim_ghist_r;
  logic           [   PHIST_W-1:0] trim_phist_r;
  knp_ras_ckpt_t                   trim_ras_ckpt_r;
  knp_pred_t                       trim_pred_r;
  knp_vaddr_t                      trim_start_r;

  logic                            s0_want;
  knp_vaddr_t                      s0_pc;
  logic                            s0_bad;
  logic           [   GHIST_W-1:0] s0_ghist;
  logic           [   PHIST_W-1:0] s0_phist;
  logic                            s0_hi_wr;
  logic                            s0_seq;
  logic           [      HI_W-1:0] s0_hi;
  logic                            s0_fire;
  logic                            s0_lookup;

  logic                            restart_canonical;
  logic           [        VA_W:0] restart_next;

  assign paged = (i_csr.satp_mode == SATP_SV39 || i_csr.satp_mode == SATP_SV48) &&
      (i_csr.priv != PRIV_M);

  // s1: l0 prediction and block write
  assign s1_l0_use = i_btb_ready && s1_lookup_r && i_l0_hit;
  assign s1_pred = s1_l0_use ? i_l0_pred : default_pred(s1_pc_r);
  assign s1_next = next_of(s1_pc_r, s1_pred, paged);
  // The FTQ write and the S2 rewrite leave the S3 override out, to keep the perceptron sums off
  // the fetch path. A block written under an S3 override is removed by the FTQ's squash.
  assign s1_write = s1_valid_r && !i_restart_valid && !i_trim_fail && !(s2_offer && s2_differ);
  assign s1_keep = s1_write && !s3_override;

  assign o_s1_pc = s1_pc_r;
  assign o_wr_valid = s1_write;
  assign o_wr_start = s1_pc_r;
  assign o_wr_bad = s1_bad_r;
  assign o_wr_pred = s1_pred;
  assign o_wr_ghist = ghist_r;
  assign o_wr_phist = phist_r;
  assign o_wr_perc_valid = s1_perc_r;
  assign o_wr_perc_idx = i_perc_s1_idx;

  // s2: l1 check and override
  assign s2_check = s2_valid_r && s2_lookup_r;

  knp_bpu_s2 u_s2 (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_paged     (paged),
      .i_perc_en   (i_perc_en),
      .i_ind_en    (i_ind_en),
      .i_ras_en    (i_ras_en),
      .i_check     (s2_check),
      .i_start     (s2_start_r),
      .i_s1_pred   (s2_pred_r),
      .i_l0_hit    (s2_l0_hit_r),
      .i_s1_next   (s2_next_r),
      .i_s1_effect (s2_effect_r),
      .i_ind_read  (s2_ind_r),
      .i_l1_hit    (i_l1_hit),
      .i_l1_meta   (i_l1_meta),
      .i_l1_target (i_l1_target),
      .i_ras_ckpt  (i_ras_ckpt),
      .i_ind_hit   (i_ind_s2_hit),
      .i_ind_target(i_ind_s2_target),
      .o_view      (s2_view),
      .o_pred      (s2_pred),
      .o_next      (s2_next),
      .o_differ    (s2_differ),
      .o_src       (o_s2_src)
  );

  assign s2_offer = s2_check && !i_restart_valid && !i_trim_fail;
  assign s2_update = s2_offer && !s3_override;
  assign s2_override = s2_update && s2_differ;
  assign s2_qualify = i_l1_hit && (|i_l1_meta.slot_valid || i_l1_meta.straddle);

  assign o_s2_valid = s2_offer;

  // The fetch units take the S2 prediction without the restart, which keeps the back-end
  // redirect off their lookup. Their own flush removes a block that a restart squashes.
  assign o_s2_fetch_valid = s2_check;

  // the fetch bypass takes the S1 block without the restart, which the FTQ applies itself
  assign o_wr_fetch_valid = s1_valid_r && !(s2_check && s2_differ);
  assign o_s2_ptr = s2_ptr_r;
  assign o_s2_pred = s2_pred;
  assign o_s2_meta = i_l1_meta;
  assign o_s2_override = s2_override;

  // s2: speculative ras update and the block's checkpoint
  assign s2_live = s2_valid_r && !i_restart_valid && !i_trim_fail && !s3_override;
  assign s2_final = s2_check ? s2_pred : s2_pred_r;

  assign o_ras_push = s2_live && is_call(s2_final);
  assign o_ras_pop = s2_live && is_return(s2_final);
  assign o_ras_push_addr = return_addr(s2_start_r, s2_final);

  assign o_s2_live = s2_live;
  assign o_s2_ras_ckpt = i_ras_ckpt;
  assign o_s2_ind_meta.hit = s2_ind_r && i_ind_s2_hit;
  assign o_s2_ind_meta.idx = ind_index(s2_start_r, s2_phist_r);
  assign o_s2_ind_meta.tag = ind_tag(s2_start_r, s2_phist_r);

  // s3: perceptron directions and final prediction
  assign s3_use_perc = i_perc_en && s3_check_r && s3_perc_r;
  always_comb begin
    for (int s = 0; s < L1_SLOTS; s++) s3_dir[s] = i_perc_s3_dir[s];
  end
  assign s3_pred = s3_use_perc ? slot_pred(s3_view_r, s3_dir) : s3_pred_r;

  logic [L1_SLOTS-1:0] s3_taken;
  logic [VA_W:0] s3_fall_next;
  logic s3_fall_differ;
  logic [L1_SLOTS-1:0] s3_target_differ;
  logic s3_next_differ;

  // candidates as in s2, all from registers, so only the sign picks one
  assign s3_taken = s3_view_r.live & (~s3_view_r.branch | s3_dir);
  assign s3_fall_next = fall_next(s3_start_r, s3_view_r.fall_end, paged);
  assign s3_fall_differ = (s3_fall_next != s3_next_r);
  always_comb begin
    for (int s = 0; s < L1_SLOTS; s++) begin
      s3_target_differ[s] = ({1'b0, s3_view_r.target[s]} != s3_next_r);
    end
    if (s3_taken[0]) begin
      s3_next = {1'b0, s3_view_r.target[0]};
      s3_next_differ = s3_target_differ[0];
    end else if (s3_taken[1]) begin
      s3_next = {1'b0, s3_view_r.target[1]};
      s3_next_differ = s3_target_differ[1];
    end else begin
      s3_next = s3_fall_next;
      s3_next_differ = s3_fall_differ;
    end
  end
  assign s3_override = s3_valid_r && s3_use_perc && !i_restart_valid && !i_trim_fail &&
      (s3_next_differ || (hist_effect(
      s3_start_r, s3_pred
  ) != s3_effect_r));
  assign s3_l0_wr = s3_l0_hit_r ? (s3_pred != s3_s1_pred_r) : s3_l0_keep_r;

  // s3 trim of a started block
  // A started block is never fetched again. An override that moves its end earlier trims the
  // fetched micro-ops in the fetch units. One that passes the branch at which S2 ended the block
  // keeps the fetched end with that branch not taken, and the rest of the window follows as a new
  // block.
  always_comb begin
    s3_cut_pred = s3_pred_r;
    s3_cut_pred.taken = 1'b0;
    s3_cut_pred.cfi = CFI_NONE;
    s3_cut_pred.target = '0;
    s3_cut_pred.br_taken = '0;
  end
  assign s3_cut_next = fall_next(s3_start_r, s3_pred_r.end_ofs, paged);
  assign s3_later = s3_pred_r.taken && !(s3_pred.taken && (s3_pred.end_ofs <= s3_pred_r.end_ofs));
  assign s3_trim = s3_override && i_s3_started;
  assign s3_cut = s3_trim && s3_later;
  assign s3_ftq_pred = s3_cut ? s3_cut_pred : s3_pred;

  assign o_s3_valid = s3_valid_r && !i_restart_valid && !i_trim_fail;
  assign o_s3_full = s3_valid_r;
  assign o_s3_ptr = s3_ptr_r;
  assign o_s3_override = s3_override;
  assign o_s3_perc = s3_use_perc;
  assign o_s3_pred = s3_ftq_pred;
  assign o_s3_trim = s3_trim;
  assign o_s3_sum = i_perc_s3_sum;
  assign o_perc_s3_valid = s3_valid_r && s3_perc_r;
  assign o_l0_wr_valid = s3_valid_r && s3_check_r && s3_l0_wr && !i_restart_valid && !i_trim_fail;
  assign o_l0_wr_pc = s3_start_r;
  assign o_l0_wr_keep = s3_valid_r && s3_l0_keep_r;
  assign o_l0_wr_pred = s3_pred;

  // ras repair
  knp_bpu_repair u_repair (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_restart_valid   (i_restart_valid),
      .i_restart_redirect(i_restart_redirect),
      .i_restart_ras_ckpt(i_restart_ras_ckpt),
      .i_restart_pred    (i_restart_pred),
      .i_restart_start   (i_restart_start),
      .i_pd_restart_ras  (i_pd_restart_ras),
      .i_pd_restart_pred (i_pd_restart_pred),
      .i_pd_restart_start(i_pd_restart_start),
      .i_trim_fail       (i_trim_fail),
      .i_trim_ras_ckpt   (trim_ras_ckpt_r),
      .i_trim_pred       (trim_pred_r),
      .i_trim_start      (trim_start_r),
      .i_s3_override     (s3_override),
      .i_s3_ras_ckpt     (s3_ras_ckpt_r),
      .i_s3_pred         (s3_ftq_pred),
      .i_s3_start        (s3_start_r),
      .i_ras_push        (o_ras_push),
      .o_restore         (o_ras_restore),
      .o_restore_ckpt    (o_ras_restore_ckpt),
      .o_restore_push    (o_ras_restore_push),
      .o_restore_pop     (o_ras_restore_pop),
      .o_restore_addr    (o_ras_restore_addr),
      .o_restore_undo    (o_ras_restore_undo)
  );

  // restart target
  always_comb begin
    if (!paged) restart_canonical = (i_restart_target[XLEN-1:VA_W] == '0);
    else if (i_csr.satp_mode == SATP_SV39)
      restart_canonical = (&i_restart_target[XLEN-1:38]) || (i_restart_target[XLEN-1:38] == '0);
    else
      restart_canonical = (&i_restart_target[XLEN-1:VA_W-1]) ||
        (i_restart_target[XLEN-1:VA_W-1] == '0);
    restart_next = next_of(i_pd_restart_start, i_pd_restart_pred, paged);
  end

  // s0: next-pc mux
  always_comb begin
    s0_want = 1'b0;
    s0_pc = hold_pc_r;
    s0_bad = hold_bad_r;
    s0_ghist = ghist_r;
    s0_phist = phist_r;
    s0_hi_wr = 1'b0;
    s0_hi = pc_hi_r;
    s0_seq = 1'b0;
    if (i_restart_valid) begin
      s0_want = 1'b1;
      if (i_restart_redirect) begin
        s0_pc = i_restart_target[VA_W-1:0];
        s0_bad = !restart_canonical;
        s0_hi_wr = 1'b1;
        s0_hi = i_restart_target[XLEN-1:VA_W];
        s0_ghist = ghist_advance(i_restart_ghist, i_restart_pred);
        s0_phist = phist_advance(i_restart_phist, i_restart_start, i_restart_pred);
      end else begin
        {s0_bad, s0_pc} = restart_next;
        s0_seq = 1'b1;
        s0_ghist = ghist_advance(i_pd_restart_ghist, i_pd_restart_pred);
        s0_phist = phist_advance(i_pd_restart_phist, i_pd_restart_start, i_pd_restart_pred);
      end
    end else if (i_trim_fail) begin
      s0_want = 1'b1;
      {s0_bad, s0_pc} = trim_next_r;
      s0_seq = 1'b1;
      s0_ghist = trim_ghist_r;
      s0_phist = trim_phist_r;
    end else if (s3_override) begin
      s0_want = 1'b1;
      {s0_bad, s0_pc} = s3_cut ? s3_cut_next : s3_next;
      s0_seq = 1'b1;
      s0_ghist = ghist_advance(s3_ghist_r, s3_ftq_pred);
      s0_phist = phist_advance(s3_phist_r, s3_start_r, s3_ftq_pred);
    end else if (s2_override) begin
      s0_want = 1'b1;
      {s0_bad, s0_pc} = s2_next;
      s0_seq = 1'b1;
      s0_ghist = ghist_advance(s2_ghist_r, s2_pred);
      s0_phist = phist_advance(s2_phist_r, s2_start_r, s2_pred);
    end else if (s1_valid_r) begin
      s0_want = !s1_bad_r;
      {s0_bad, s0_pc} = s1_next;
      s0_seq = 1'b1;
      s0_ghist = ghist_advance(ghist_r, s1_pred);
      s0_phist = phist_advance(phist_r, s1_pc_r, s1_pred);
    end else begin
      s0_want = hold_valid_r;
    end

    // the upper bits of a pc that left the 48-bit space sequentially
    if (s0_want && s0_bad && s0_seq) begin
      s0_hi_wr = 1'b1;
      s0_hi = paged ? '0 : HI_W'(1);
    end
  end

  // the btb is skipped while it sweeps, so fetch runs on fall-through
  assign s0_fire = s0_want && i_room && (!i_btb_ready || !i_s0_block) && !i_perc_block &&
      !i_ind_block;
  assign s0_lookup = s0_fire && i_btb_ready && !s0_bad;
  assign o_s0_valid = s0_lookup;
  assign o_s0_pc = s0_pc;
  assign o_perc_s0_valid = s0_fire && i_perc_ready && !s0_bad;
  assign o_perc_s0_ghist = s0_ghist;
  assign o_perc_s0_phist = s0_phist;
  assign o_ind_s0_valid = s0_fire && !s0_bad;
  assign o_ind_s0_phist = s0_phist;
  assign o_pc_hi = pc_hi_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_lookup_r <= 1'b0;
      hold_valid_r <= 1'b1;
      hold_pc_r <= i_boot_addr[VA_W-1:0];
      hold_bad_r <= (i_boot_addr[XLEN-1:VA_W] != '0);
      pc_hi_r <= i_boot_addr[XLEN-1:VA_W];
      ghist_r <= '0;
      phist_r <= '0;
      s1_perc_r <= 1'b0;
      s1_ind_r <= 1'b0;
      s2_ind_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s2_lookup_r <= 1'b0;
      s2_perc_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s3_check_r <= 1'b0;
      s3_perc_r <= 1'b0;
      s2_ptr_r <= '0;
      s3_ptr_r <= '0;
    end else begin
      s1_valid_r <= s0_fire;
      s1_lookup_r <= s0_lookup;
      hold_valid_r <= s0_want && !s0_fire;
      hold_pc_r <= s0_pc;
      hold_bad_r <= s0_bad;
      ghist_r <= s0_ghist;
      phist_r <= s0_phist;
      if (s0_hi_wr) pc_hi_r <= s0_hi;
      s1_perc_r   <= o_perc_s0_valid;
      s1_ind_r    <= o_ind_s0_valid;
      s2_ind_r    <= s1_keep && s1_ind_r;
      s2_valid_r  <= s1_keep;
      s2_lookup_r <= s1_keep && s1_lookup_r;
      s2_perc_r   <= s1_keep && s1_perc_r;
      s3_valid_r  <= s2_valid_r && !i_restart_valid && !i_trim_fail && !s3_override;
      s3_check_r  <= s2_update;
      s3_perc_r   <= s2_valid_r && s2_perc_r && !i_restart_valid && !i_trim_fail && !s3_override;
      s2_ptr_r    <= i_wr_ptr;
      s3_ptr_r    <= s2_ptr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_pc_r <= s0_pc;
    s1_bad_r <= s0_bad;
    s2_start_r <= s1_pc_r;
    s2_pred_r <= s1_pred;
    s2_l0_hit_r <= s1_l0_use;
    s2_next_r <= s1_next;
    s2_effect_r <= hist_effect(s1_pc_r, s1_pred);
    s2_ghist_r <= ghist_r;
    s2_phist_r <= phist_r;
    s3_l0_hit_r <= s2_l0_hit_r;
    s3_l0_keep_r <= s2_qualify;
    s3_start_r <= s2_start_r;
    s3_s1_pred_r <= s2_pred_r;
    s3_pred_r <= s2_check ? s2_pred : s2_pred_r;
    s3_view_r <= s2_view;
    s3_next_r <= s2_check ? s2_next : s2_next_r;
    s3_effect_r <= s2_check ? hist_effect(s2_start_r, s2_pred) : s2_effect_r;
    s3_ghist_r <= s2_ghist_r;
    s3_phist_r <= s2_phist_r;
    s3_ras_ckpt_r <= i_ras_ckpt;
  end

  // The trim keeps the S2 prediction and the history after it. When the fetch units find no
  // branch at the new end, the FTQ restores that prediction and S0 restarts from here.
  always_ff @(posedge i_clk) begin
    if (s3_trim) begin
      trim_next_r <= s3_next_r;
      trim_ghist_r <= ghist_advance(s3_ghist_r, s3_pred_r);
      trim_phist_r <= phist_advance(s3_phist_r, s3_start_r, s3_pred_r);
      trim_ras_ckpt_r <= s3_ras_ckpt_r;
      trim_pred_r <= s3_pred_r;
      trim_start_r <= s3_start_r;
    end
  end

  assign o_trim_pred = trim_pred_r;

  a_no_lookup_when_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_s0_valid |-> !i_s0_block);

  a_l1_answers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_check |-> (i_l1_valid && i_l1_pc == s2_start_r));

  a_room_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s0_fire |-> i_room);

  a_hold_or_s1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(hold_valid_r && s1_valid_r));

  a_stage_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s2_valid_r && s3_valid_r) |-> (s2_ptr_r == s3_ptr_r + 1'b1));

  a_s2_follows_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r |-> (i_wr_ptr == s2_ptr_r + 1'b1));

  a_s2_matches_l1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s2_check && !i_perc_en && !i_ind_en && !i_ras_en) |-> (s2_pred == i_l1_pred));

  a_no_perc_lookup_when_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_perc_s0_valid |-> (i_perc_ready && !i_perc_block));

  a_s3_override_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_override |-> (s3_check_r && s3_perc_r && i_perc_en));

  a_s3_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_use_perc |-> (s3_next == next_of(
      s3_start_r, s3_pred, paged
  )));

  a_s3_trim_earlier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s3_trim && !s3_cut) |-> (s3_pred.taken && s3_pred.end_ofs <= s3_pred_r.end_ofs));

  a_s3_cut_keeps_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_cut |-> (s3_pred_r.taken && s3_pred_r.cfi == CFI_BRANCH &&
                   next_of(
      s3_start_r, s3_cut_pred, paged
  ) == s3_cut_next));

  a_one_override :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(s3_override && s2_override));

  a_no_block_after_bad :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s1_valid_r && s1_bad_r && !i_restart_valid && !s2_override) |=> !s1_valid_r);

  a_no_ind_lookup_when_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ind_s0_valid |-> !i_ind_block);

  a_ind_answers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s2_valid_r && s2_ind_r) |-> (i_ind_s2_valid && i_ind_s2_meta.idx == o_s2_ind_meta.idx &&
                                     i_ind_s2_meta.tag == o_s2_ind_meta.tag &&
                                     i_ind_s2_meta.hit == i_ind_s2_hit));

  a_ras_one_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_ras_push && o_ras_pop));

  a_ras_quiet_after_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ras_restore |-> !(s2_valid_r || s3_valid_r || o_ras_push || o_ras_pop));

  a_ras_ckpt_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_ras_push || o_ras_pop || o_ras_restore) |=> (i_ras_ckpt == $past(
      i_ras_ckpt
  )));

endmodule
