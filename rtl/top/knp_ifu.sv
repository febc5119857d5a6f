module knp_ifu
  import knp_pkg::*;
  import knp_uop_pkg::*;
  import knp_btb_pkg::L1_SLOTS;
  import knp_perc_pkg::*;
  import knp_ind_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input logic [XLEN-1:0] i_boot_addr,

    // back-end redirect
    input logic          i_redirect_valid,
    input knp_redirect_t i_redirect,

    // commit records
    input  logic        i_commit_valid,
    output logic        o_commit_ready,
    input  knp_commit_t i_commit,

    // csr state
    input knp_csr_t i_csr,

    // micro-op output
    output logic                         o_uop_valid,
    output logic         [OUT_WIDTH-1:0] o_uop_lane_valid,
    output knp_uop_out_t [OUT_WIDTH-1:0] o_uop,
    input  logic                         i_uop_ready,

    // axi4 read master
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [           7:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic [           2:0] o_axi_arprot,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,

    // page-table walker
    output logic          o_ptw_req_valid,
    input  logic          i_ptw_req_ready,
    output knp_ptw_req_t  o_ptw_req,
    input  logic          i_ptw_resp_valid,
    input  knp_ptw_resp_t i_ptw_resp,

    // apb
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr
);

  // micro-op cache
  knp_ftq_ptr_t                                   uc_pred_rd_ptr;
  logic                                           align_pd_valid;
  knp_pd_redirect_t                               align_pd;
  logic                                           uc_pd_valid;
  knp_pd_redirect_t                               uc_pd;
  logic                [           FTQ_DEPTH-1:0] uc_served;
  logic                [           FTQ_DEPTH-1:0] uc_served_past;
  logic                                           uc_valid;
  logic                [            UC_WIDTH-1:0] uc_lane_valid;
  knp_uop_t            [            UC_WIDTH-1:0] uc_uop;
  logic                                           uc_last;
  logic                                           uc_miss;
  logic                                           uc_line_wr_valid;
  knp_uc_line_t                                   uc_line_wr;

  // predict side
  logic                                           btb_l0_hit;
  knp_pred_t                                      btb_l0_pred;
  knp_vaddr_t                                     bpu_s1_pc;
  logic                                           bpu_s0_valid;
  knp_vaddr_t                                     bpu_s0_pc;
  logic                                           btb_s0_block;
  logic                                           btb_ready;
  logic                                           btb_l1_valid;
  knp_vaddr_t                                     btb_l1_pc;
  logic                                           btb_l1_hit;
  knp_pred_t                                      btb_l1_pred;
  knp_btb_meta_t                                  btb_l1_meta;
  knp_vaddr_t          [            L1_SLOTS-1:0] btb_l1_target;
  logic                                           l0_wr_valid;
  knp_vaddr_t                                     l0_wr_pc;
  logic                                           l0_wr_keep;
  knp_pred_t                                      l0_wr_pred;
  logic                                           train_valid;
  logic                                           train_ready;
  logic                                           btb_train_drop;
  logic                                           perc_train_drop;
  logic                                           ind_train_drop;
  knp_btb_train_t                                 train;
  logic                [           XLEN-VA_W-1:0] pc_hi;

  logic                                           wr_valid;
  logic                                           wr_fetch_valid;
  knp_vaddr_t                                     wr_start;
  logic                                           wr_bad;
  knp_pred_t                                      wr_pred;
  logic                [             GHIST_W-1:0] wr_ghist;
  logic                [             PHIST_W-1:0] wr_phist;
  knp_ftq_ptr_t                                   wr_ptr;
  logic                                           ftq_room;
  logic                                           s2_valid;
  logic                                           s2_fetch_valid;
  knp_ftq_ptr_t                                   s2_ptr;
  knp_pred_t                                      s2_pred;
  knp_btb_meta_t                                  s2_meta;
  logic                                           s2_override;
  knp_dir_src_e        [                     1:0] s2_src;
  logic                                           s3_valid;
  logic                                           s3_full;
  knp_ftq_ptr_t                                   s3_ptr;
  logic                                           s3_override;
  logic                                           s3_perc;
  knp_dir_src_e                                   redirect_src;
  knp_pred_t                                      s3_pred;
  knp_perc_sum_t       [          PERC_BANKS-1:0] s3_sum;

  // perceptron
  logic                                           perc_s0_valid;
  logic                [             GHIST_W-1:0] perc_s0_ghist;
  logic                [             PHIST_W-1:0] perc_s0_phist;
  logic                                           perc_ready;
  logic                                           perc_block;
  knp_perc_idxs_t                                 perc_s1_idx;
  knp_perc_sum_t       [          PERC_BANKS-1:0] perc_s3_sum;
  logic                [          PERC_BANKS-1:0] perc_s2_hint;
  logic                [          PERC_BANKS-1:0] perc_s3_dir;
  logic                                           perc_s3_valid;
  logic                                           wr_perc_valid;
  knp_perc_idxs_t                                 wr_perc_idx;
  logic                                           perc_train_valid;
  knp_perc_train_t                                perc_train;
  logic                                           perc_train_ready;
  logic                                           perc_mon_sweep;
  logic                                           perc_mon_read_valid;
  knp_perc_idxs_t                                 perc_mon_read_idx;
  logic                                           perc_mon_pred_valid;
  knp_perc_mon_pred_t                             perc_mon_pred;
  logic                                           perc_mon_train_valid;
  knp_perc_mon_train_t                            perc_mon_train;
  logic                                           perc_mon_write_valid;
  knp_perc_mon_write_t                            perc_mon_write;
  logic                                           restart_valid;
  logic                                           restart_redirect;
  logic                [                XLEN-1:0] restart_target;
  knp_vaddr_t                                     restart_start;
  knp_pred_t                                      restart_pred;
  logic                [             GHIST_W-1:0] restart_ghist;
  logic                [             PHIST_W-1:0] restart_phist;
  knp_ras_ckpt_t                                  restart_ras_ckpt;
  knp_vaddr_t                                     pd_restart_start;
  knp_pred_t                                      pd_restart_pred;
  logic                [             GHIST_W-1:0] pd_restart_ghist;
  logic                [             PHIST_W-1:0] pd_restart_phist;
  knp_ras_ckpt_t                                  pd_restart_ras;

  // indirect table and return address stack
  logic                                           ind_ready;
  logic                                           ind_s0_valid;
  knp_phist_t                                     ind_s0_phist;
  logic                                           ind_block;
  logic                                           ind_s2_valid;
  logic                                           ind_s2_hit;
  knp_vaddr_t                                     ind_s2_target;
  knp_ind_meta_t                                  ind_s2_meta;
  logic                                           ind_train_valid;
  logic                                           ind_train_ready;
  knp_ind_train_t                                 ind_train;
  logic                                           ras_push;
  logic                                           ras_pop;
  knp_vaddr_t                                     ras_push_addr;
  knp_ras_ckpt_t                                  ras_ckpt;
  logic                                           ras_restore;
  knp_ras_ckpt_t                                  ras_restore_ckpt;
  logic                                           ras_restore_push;
  logic                                           ras_restore_pop;
  knp_vaddr_t                                     ras_restore_addr;
  logic                                           ras_restore_undo;
  logic                                           s2_live;
  knp_ras_ckpt_t                                  s2_ras_ckpt;
  knp_ind_meta_t                                  s2_ind_meta;

  // fetch side
  logic                                           fetch_valid;
  knp_fetch_req_t                                 fetch;
  logic                                           fetch_ready;
  logic                                           ic_fetch_ready;
  logic                                           uc_fetch_ready;
  logic                                           uc_fetch_open;
  knp_ftq_ptr_t                                   final_ptr_nxt;
  knp_ftq_ptr_t                                   pred_rd_ptr;
  knp_pred_t                                      pred_rd;
  knp_ftq_ptr_t                                   final_ptr;
  logic                                           s3_trim;
  logic                                           s3_started;
  logic                                           trim_valid;
  knp_trim_t                                      trim;
  logic                                           trim_fail;
  logic                                           trim_fail_bpu;
  knp_pred_t                                      trim_pred;
  logic                                           align_trim_fail;
  logic                                           uc_trim_fail;
  logic                                           uq_trim_fail;
  knp_flush_t                                     flush;
  knp_flush_t                                     squash;
  logic                                           pd_redirect_valid;
  knp_pd_redirect_t                               pd_redirect;
  logic                                           tlb_req_valid;
  knp_tlb_req_t                                   tlb_req;
  knp_tlb_resp_t                                  tlb_resp;
  logic                                           tlb_walk_ok;
  logic                                           itlb_miss;
  knp_pred_t                                      uc_pred_rd;
  logic                                           blk_valid;
  knp_fetch_blk_t                                 blk;
  logic                                           blk_ready;
  logic                                           evict_valid;
  logic                [                     7:0] evict_set;
  logic                [                     1:0] evict_way;
  logic                                           icache_miss;
  logic                                           pf_valid;
  knp_fetch_req_t                                 pf;
  logic                                           pf_ready;
  logic                                           pf_issued;
  logic                [                     1:0] pf_used;
  logic                                           arvalid;
  logic                                           ptw_req_valid;

  // decode and queue
  logic                                           grp_valid;
  knp_align_grp_t                                 grp;
  logic                                           grp_ready;
  logic                                           dec_valid;
  logic                [           DEC_WIDTH-1:0] dec_lane_valid;
  knp_uop_t            [           DEC_WIDTH-1:0] dec_uop;
  logic                                           dec_last;
  logic                                           dec_ready;
  logic                                           dec_unmasked_valid;
  logic                [           DEC_WIDTH-1:0] dec_unmasked_lane_valid;
  logic                                           uc_ready;
  logic                                           uq_valid;
  logic                [           OUT_WIDTH-1:0] uq_lane_valid;
  logic                [$clog2(UQ_DEPTH + 1)-1:0] uq_count;
  logic                [           OUT_WIDTH-1:0] uop_src_uc;

  logic                                           fence_i;
  logic                                           sfence;

  // registers
  localparam int unsigned CTRL_W = 7;
  localparam int unsigned CTRL_L0_EN = 0;
  localparam int unsigned CTRL_L1_EN = 1;
  localparam int unsigned CTRL_PF_EN = 6;
  localparam int unsigned CTRL_UC_EN = 5;
  localparam int unsigned CTRL_PERC_EN = 2;
  localparam int unsigned CTRL_IND_EN = 3;
  localparam int unsigned CTRL_RAS_EN = 4;
  logic [ CTRL_W-1:0] ctrl;
  logic [THETA_W-1:0] theta;
  logic               flush_pred;
  logic               flush_ic;
  logic               flush_uc;

  assign fence_i = i_redirect_valid && (i_redirect.cause == CAUSE_FENCE_I);
  assign sfence  = i_redirect_valid && (i_redirect.cause == CAUSE_SFENCE_VMA);

  knp_btb u_btb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (flush_pred),
      .i_l0_en      (ctrl[CTRL_L0_EN]),
      .i_l1_en      (ctrl[CTRL_L1_EN]),
      .i_s0_redirect(i_redirect_valid),
      .i_s1_pc      (bpu_s1_pc),
      .o_l0_hit     (btb_l0_hit),
      .o_l0_pred    (btb_l0_pred),
      .i_s0_valid   (bpu_s0_valid),
      .i_s0_pc      (bpu_s0_pc),
      .o_s0_block   (btb_s0_block),
      .o_ready      (btb_ready),
      .o_l1_valid   (btb_l1_valid),
      .o_l1_pc      (btb_l1_pc),
      .o_l1_hit     (btb_l1_hit),
      .o_l1_pred    (btb_l1_pred),
      .o_l1_meta    (btb_l1_meta),
      .o_l1_target  (btb_l1_target),
      .i_l0_wr_valid(l0_wr_valid),
      .i_l0_wr_pc   (l0_wr_pc),
      .i_l0_wr_keep (l0_wr_keep),
      .i_l0_wr_pred (l0_wr_pred),
      .i_train_valid(train_valid),
      .o_train_ready(train_ready),
      .i_train      (train),
      .o_train_drop (btb_train_drop)
  );

  // bimodal hint of each slot, an input of the perceptron sum
  for (genvar s = 0; s < PERC_BANKS; s++) begin : g_perc_hint
    assign perc_s2_hint[s] = btb_l1_meta.slot_ctr[s][1];
  end

  knp_perc u_perc (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (flush_pred),
      .i_theta          (theta),
      .o_ready          (perc_ready),
      .i_s0_redirect    (i_redirect_valid),
      .i_s0_valid       (perc_s0_valid),
      .i_s0_pc          (bpu_s0_pc),
      .i_s0_ghist       (perc_s0_ghist),
      .i_s0_phist       (perc_s0_phist),
      .o_s0_block       (perc_block),
      .o_s1_idx         (perc_s1_idx),
      .i_s2_ofs         (btb_l1_meta.slot_ofs),
      .i_s2_hint        (perc_s2_hint),
      .o_s3_sum         (perc_s3_sum),
      .o_s3_dir         (perc_s3_dir),
      .i_s3_valid       (perc_s3_valid),
      .i_s3_ptr         (s3_ptr),
      .i_train_valid    (perc_train_valid),
      .o_train_ready    (perc_train_ready),
      .i_train          (perc_train),
      .o_train_drop     (perc_train_drop),
      .o_mon_sweep      (perc_mon_sweep),
      .o_mon_read_valid (perc_mon_read_valid),
      .o_mon_read_idx   (perc_mon_read_idx),
      .o_mon_pred_valid (perc_mon_pred_valid),
      .o_mon_pred       (perc_mon_pred),
      .o_mon_train_valid(perc_mon_train_valid),
      .o_mon_train      (perc_mon_train),
      .o_mon_write_valid(perc_mon_write_valid),
      .o_mon_write      (perc_mon_write)
  );

  knp_ind u_ind (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_clear           (flush_pred),
      .i_en              (ctrl[CTRL_IND_EN]),
      .o_ready           (ind_ready),
      .i_s0_redirect     (i_redirect_valid),
      .i_s0_valid        (ind_s0_valid),
      .i_s0_pc           (bpu_s0_pc),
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

  knp_bpu u_bpu (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_boot_addr       (i_boot_addr),
      .i_csr             (i_csr),
      .o_pc_hi           (pc_hi),
      .o_s1_pc           (bpu_s1_pc),
      .i_l0_hit          (btb_l0_hit),
      .i_l0_pred         (btb_l0_pred),
      .o_s0_valid        (bpu_s0_valid),
      .o_s0_pc           (bpu_s0_pc),
      .i_l1_valid        (btb_l1_valid),
      .i_l1_pc           (btb_l1_pc),
      .i_l1_hit          (btb_l1_hit),
      .i_l1_pred         (btb_l1_pred),
      .i_l1_meta         (btb_l1_meta),
      .i_l1_target       (btb_l1_target),
      .i_perc_en         (ctrl[CTRL_PERC_EN]),
      .o_perc_s0_valid   (perc_s0_valid),
      .o_perc_s0_ghist   (perc_s0_ghist),
      .o_perc_s0_phist   (perc_s0_phist),
      .i_perc_ready      (perc_ready),
      .i_perc_block      (perc_block),
      .i_perc_s1_idx     (perc_s1_idx),
      .i_perc_s3_sum     (perc_s3_sum),
      .i_perc_s3_dir     (perc_s3_dir),
      .o_perc_s3_valid   (perc_s3_valid),
      .i_ind_en          (ctrl[CTRL_IND_EN]),
      .o_ind_s0_valid    (ind_s0_valid),
      .o_ind_s0_phist    (ind_s0_phist),
      .i_ind_block       (ind_block),
      .i_ind_s2_valid    (ind_s2_valid),
      .i_ind_s2_hit      (ind_s2_hit),
      .i_ind_s2_target   (ind_s2_target),
      .i_ind_s2_meta     (ind_s2_meta),
      .i_ras_en          (ctrl[CTRL_RAS_EN]),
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
      .i_s0_block        (btb_s0_block),
      .i_btb_ready       (btb_ready),
      .o_l0_wr_valid     (l0_wr_valid),
      .o_l0_wr_pc        (l0_wr_pc),
      .o_l0_wr_keep      (l0_wr_keep),
      .o_l0_wr_pred      (l0_wr_pred),
      .o_wr_valid        (wr_valid),
      .o_wr_fetch_valid  (wr_fetch_valid),
      .o_wr_start        (wr_start),
      .o_wr_bad          (wr_bad),
      .o_wr_pred         (wr_pred),
      .o_wr_ghist        (wr_ghist),
      .o_wr_phist        (wr_phist),
      .o_wr_perc_valid   (wr_perc_valid),
      .o_wr_perc_idx     (wr_perc_idx),
      .i_wr_ptr          (wr_ptr),
      .i_room            (ftq_room),
      .o_s2_valid        (s2_valid),
      .o_s2_fetch_valid  (s2_fetch_valid),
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
      .i_trim_fail       (trim_fail_bpu),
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
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_csr              (i_csr),
      .i_redirect_valid   (i_redirect_valid),
      .i_redirect         (i_redirect),
      .i_commit_valid     (i_commit_valid),
      .o_commit_ready     (o_commit_ready),
      .i_commit           (i_commit),
      .o_fetch_valid      (fetch_valid),
      .o_fetch            (fetch),
      .i_fetch_ready      (fetch_ready),
      .o_pf_valid         (pf_valid),
      .o_pf               (pf),
      .i_pf_ready         (pf_ready),
      .i_pred_rd_ptr      (pred_rd_ptr),
      .o_pred_rd          (pred_rd),
      .i_pd_redirect_valid(pd_redirect_valid),
      .i_pd_redirect      (pd_redirect),
      .i_uc_pred_rd_ptr   (uc_pred_rd_ptr),
      .o_uc_pred_rd       (uc_pred_rd),
      .o_final_ptr        (final_ptr),
      .o_final_ptr_nxt    (final_ptr_nxt),
      .o_flush            (flush),
      .o_squash           (squash),
      .o_btb_train_valid  (train_valid),
      .o_btb_train        (train),
      .i_btb_train_ready  (train_ready),
      .o_perc_train_valid (perc_train_valid),
      .o_perc_train       (perc_train),
      .i_perc_train_ready (perc_train_ready),
      .o_ind_train_valid  (ind_train_valid),
      .o_ind_train        (ind_train),
      .i_ind_train_ready  (ind_train_ready),
      .o_ind_train_drop   (ind_train_drop),
      .i_wr_valid         (wr_valid),
      .i_wr_fetch_valid   (wr_fetch_valid),
      .i_wr_start         (wr_start),
      .i_wr_bad           (wr_bad),
      .i_wr_pred          (wr_pred),
      .i_wr_ghist         (wr_ghist),
      .i_wr_phist         (wr_phist),
      .i_wr_perc_valid    (wr_perc_valid),
      .i_wr_perc_idx      (wr_perc_idx),
      .o_wr_ptr           (wr_ptr),
      .o_room             (ftq_room),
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
      .o_trim_valid       (trim_valid),
      .o_trim             (trim),
      .i_trim_fail        (trim_fail),
      .o_trim_fail        (trim_fail_bpu),
      .i_trim_pred        (trim_pred),
      .o_redirect_src     (redirect_src),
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

  knp_itlb u_itlb (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_csr              (i_csr),
      .i_req_valid        (tlb_req_valid),
      .i_req              (tlb_req),
      .o_resp             (tlb_resp),
      .i_walk_ok          (tlb_walk_ok),
      .o_ptw_req_valid    (ptw_req_valid),
      .i_ptw_req_ready    (i_ptw_req_ready),
      .o_ptw_req          (o_ptw_req),
      .i_ptw_resp_valid   (i_ptw_resp_valid),
      .i_ptw_resp         (i_ptw_resp),
      .i_sfence_valid     (sfence),
      .i_sfence_asid_valid(i_redirect.asid_valid),
      .i_sfence_asid      (i_redirect.asid),
      .i_sfence_addr_valid(i_redirect.addr_valid),
      .i_sfence_addr      (i_redirect.addr[VA_W-1:0]),
      .o_miss             (itlb_miss)
  );

  knp_icache u_icache (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_fetch_valid   (fetch_valid),
      .i_fetch         (fetch),
      .o_fetch_ready   (ic_fetch_ready),
      .i_uc_open       (uc_fetch_open),
      .i_uc_ready      (uc_fetch_ready),
      .i_pf_en         (ctrl[CTRL_PF_EN]),
      .i_pf_valid      (pf_valid),
      .i_pf            (pf),
      .o_pf_ready      (pf_ready),
      .i_ftq_full      (!ftq_room),
      .i_flush         (flush),
      .i_squash        (squash),
      .i_fence_i       (fence_i),
      .i_invalidate    (flush_ic),
      .i_uc_served     (uc_served),
      .i_uc_served_past(uc_served_past),
      .o_tlb_req_valid (tlb_req_valid),
      .o_tlb_req       (tlb_req),
      .i_tlb_resp      (tlb_resp),
      .o_tlb_walk_ok   (tlb_walk_ok),
      .o_blk_valid     (blk_valid),
      .o_blk           (blk),
      .i_blk_ready     (blk_ready),
      .o_axi_arvalid   (arvalid),
      .i_axi_arready   (i_axi_arready),
      .o_axi_araddr    (o_axi_araddr),
      .o_axi_arid      (o_axi_arid),
      .o_axi_arlen     (o_axi_arlen),
      .o_axi_arsize    (o_axi_arsize),
      .o_axi_arburst   (o_axi_arburst),
      .o_axi_arprot    (o_axi_arprot),
      .i_axi_rvalid    (i_axi_rvalid),
      .o_axi_rready    (o_axi_rready),
      .i_axi_rdata     (i_axi_rdata),
      .i_axi_rid       (i_axi_rid),
      .i_axi_rresp     (i_axi_rresp),
      .i_axi_rlast     (i_axi_rlast),
      .o_evict_valid   (evict_valid),
      .o_evict_set     (evict_set),
      .o_evict_way     (evict_way),
      .o_miss          (icache_miss),
      .o_pf_issued     (pf_issued),
      .o_pf_used       (pf_used)
  );

  knp_align u_align (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_blk_valid        (blk_valid),
      .i_blk              (blk),
      .o_blk_ready        (blk_ready),
      .o_pred_rd_ptr      (pred_rd_ptr),
      .i_pred_rd          (pred_rd),
      .i_flush            (flush),
      .i_squash           (squash),
      .i_trim_valid       (trim_valid),
      .i_trim             (trim),
      .o_trim_fail        (align_trim_fail),
      .o_pd_redirect_valid(align_pd_valid),
      .o_pd_redirect      (align_pd),
      .o_grp_valid        (grp_valid),
      .o_grp              (grp),
      .i_grp_ready        (grp_ready)
  );

  knp_dec u_dec (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_grp_valid          (grp_valid),
      .i_grp                (grp),
      .o_grp_ready          (grp_ready),
      .i_flush              (flush),
      .i_squash             (squash),
      .o_valid              (dec_valid),
      .o_lane_valid         (dec_lane_valid),
      .o_uop                (dec_uop),
      .o_last               (dec_last),
      .i_ready              (dec_ready),
      .o_unmasked_valid     (dec_unmasked_valid),
      .o_unmasked_lane_valid(dec_unmasked_lane_valid)
  );

  // the fetch handshake is joint: each stream sees the request only when the other is ready
  assign fetch_ready = ic_fetch_ready && uc_fetch_ready;

  knp_uc u_uc (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_csr              (i_csr),
      .i_enable           (ctrl[CTRL_UC_EN]),
      .i_fetch_valid      (fetch_valid && ic_fetch_ready),
      .i_fetch            (fetch),
      .o_fetch_ready      (uc_fetch_ready),
      .o_fetch_open       (uc_fetch_open),
      .i_flush            (flush),
      .i_squash           (squash),
      .o_pred_rd_ptr      (uc_pred_rd_ptr),
      .i_pred_rd          (uc_pred_rd),
      .i_s2_valid         (s2_fetch_valid),
      .i_s2_ptr           (s2_ptr),
      .i_s2_pred          (s2_pred),
      .o_served           (uc_served),
      .o_served_past      (uc_served_past),
      .i_trim_valid       (trim_valid),
      .i_trim             (trim),
      .o_trim_fail        (uc_trim_fail),
      .o_redirect_valid   (uc_pd_valid),
      .o_redirect         (uc_pd),
      .o_valid            (uc_valid),
      .o_lane_valid       (uc_lane_valid),
      .o_uop              (uc_uop),
      .o_last             (uc_last),
      .i_ready            (uc_ready),
      .i_dec_valid        (dec_valid),
      .i_dec_lane_valid   (dec_lane_valid),
      .i_dec_uop          (dec_uop),
      .i_dec_last         (dec_last),
      .i_dec_ready        (dec_ready),
      .i_blk_valid        (blk_valid),
      .i_blk              (blk),
      .i_blk_ready        (blk_ready),
      .i_fence_i          (fence_i),
      .i_flush_all        (flush_uc || flush_ic),
      .i_sfence_valid     (sfence),
      .i_sfence_asid_valid(i_redirect.asid_valid),
      .i_sfence_asid      (i_redirect.asid),
      .i_evict_valid      (evict_valid),
      .i_evict_set        (evict_set),
      .i_evict_way        (evict_way),
      .o_miss             (uc_miss),
      .o_line_wr_valid    (uc_line_wr_valid),
      .o_line_wr          (uc_line_wr)
  );

  // a trim refused by the unit that holds the new end, each from a register
  assign trim_fail = align_trim_fail || uc_trim_fail || uq_trim_fail;

  // overrides at predecode and at a micro-op cache hit: the older block wins, because the
  // younger one is squashed by it
  always_comb begin
    pd_redirect_valid = align_pd_valid || uc_pd_valid;
    pd_redirect = align_pd;
    if (uc_pd_valid && (!align_pd_valid || ptr_younger(align_pd.ptr, uc_pd.ptr))) begin
      pd_redirect = uc_pd;
    end
  end

  // The queue takes the decoder group before its flush mask and drops it on the same flush, which
  // keeps the decoder out of the redirect path into the queue. The redirect valid comes from the
  // port, not through the ftq.
  knp_uq u_uq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dec_valid     (dec_unmasked_valid),
      .i_dec_lane_valid(dec_unmasked_lane_valid),
      .i_dec_uop       (dec_uop),
      .i_dec_last      (dec_last),
      .o_dec_ready     (dec_ready),
      .i_uc_valid      (uc_valid),
      .i_uc_lane_valid (uc_lane_valid),
      .i_uc_uop        (uc_uop),
      .i_uc_last       (uc_last),
      .o_uc_ready      (uc_ready),
      .i_redirect_valid(i_redirect_valid),
      .i_flush         (flush),
      .i_squash        (squash),
      .i_final_ptr     (final_ptr_nxt),
      .i_trim_valid    (trim_valid),
      .i_trim          (trim),
      .o_trim_fail     (uq_trim_fail),
      .i_csr           (i_csr),
      .i_pc_hi         (pc_hi),
      .o_valid         (uq_valid),
      .o_lane_valid    (uq_lane_valid),
      .o_uop           (o_uop),
      .i_ready         (i_uop_ready),
      .o_count         (uq_count)
  );

  // no valid leaves while the block is in reset
  assign o_uop_valid = uq_valid && i_rst_n;
  assign o_uop_lane_valid = i_rst_n ? uq_lane_valid : '0;
  assign o_axi_arvalid = arvalid && i_rst_n;
  assign o_ptw_req_valid = ptw_req_valid && i_rst_n;

  knp_regs u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_psel           (i_apb_psel),
      .i_penable        (i_apb_penable),
      .i_pwrite         (i_apb_pwrite),
      .i_paddr          (i_apb_paddr),
      .i_pwdata         (i_apb_pwdata),
      .o_prdata         (o_apb_prdata),
      .o_pready         (o_apb_pready),
      .o_pslverr        (o_apb_pslverr),
      .o_ctrl           (ctrl),
      .o_flush_uc       (flush_uc),
      .o_flush_ic       (flush_ic),
      .o_flush_pred     (flush_pred),
      .i_flush_pred_busy(!btb_ready || !perc_ready || !ind_ready),
      .o_theta          (theta),
      .i_uop_fire       (o_uop_valid && i_uop_ready),
      .i_uop_lane_valid (o_uop_lane_valid),
      .i_uop_src_uc     (uop_src_uc),
      .i_redirect_valid (i_redirect_valid),
      .i_redirect       (i_redirect),
      .i_redirect_src   (redirect_src),
      .i_ic_miss        (icache_miss),
      .i_uc_miss        (uc_miss),
      .i_itlb_miss      (itlb_miss),
      .i_pf_issued      (pf_issued),
      .i_pf_used        (pf_used),
      .i_btb_train_drop (btb_train_drop),
      .i_perc_train_drop(perc_train_drop),
      .i_ind_train_drop (ind_train_drop)
  );

  for (genvar lane = 0; lane < OUT_WIDTH; lane++) begin : g_src
    assign uop_src_uc[lane] = o_uop[lane].src_uc;
  end

  // the perceptron and line monitors are read by testbenches only
  logic unused;
  assign unused = ^{uq_count, final_ptr, ctrl, uc_line_wr_valid, uc_line_wr,
                    perc_mon_sweep, perc_mon_read_valid, perc_mon_read_idx, perc_mon_pred_valid,
                    perc_mon_pred, perc_mon_train_valid, perc_mon_train, perc_mon_write_valid,
                    perc_mon_write};

  // the commit port takes a record in every cycle outside reset and the perceptron sweep
  a_commit_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_commit_valid && !o_commit_ready) |-> perc_mon_sweep);

endmodule
