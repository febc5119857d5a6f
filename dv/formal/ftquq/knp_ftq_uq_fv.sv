module knp_ftq_uq_fv
  import knp_pkg::*;
  import knp_uop_pkg::*;
  import knp_perc_pkg::*;
  import knp_ind_pkg::*;
#(
    parameter int unsigned FTQ_ENTRIES = 4,
    parameter int unsigned DEPTH = 8,
    parameter int unsigned DEC_LANES = 2,
    parameter int unsigned UC_LANES = 4,
    parameter int unsigned OUT_LANES = 2,
    parameter int unsigned MAX_LENGTH = 7,
    parameter int unsigned READY_WAIT = 2,
    parameter int unsigned OFFER_WAIT = 2,
    parameter bit PROVE_DELIVERY = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // branch predictor
    input logic i_wr,
    input logic i_s2_update,
    input logic i_s2_override,
    input logic i_s3,
    input logic i_s3_override,
    input logic i_s3_taken,

    // fetch, streams and predecode overrides
    input logic       i_fetch,
    input logic       i_fetch_uc,
    input logic [2:0] i_fetch_length,
    input logic       i_dec_valid,
    input logic [2:0] i_dec_size,
    input logic       i_uc_valid,
    input logic [2:0] i_uc_size,
    input logic       i_pd,
    input logic       i_pd_uc,
    input logic [2:0] i_pd_length,

    // back end
    input logic       i_ready,
    input logic       i_redirect,
    input logic [1:0] i_redirect_distance,
    input logic       i_redirect_keep,
    input logic [2:0] i_redirect_cfi,
    input logic       i_commit,
    input logic       i_commit_empty,
    input logic       i_commit_taken,
    input logic [2:0] i_commit_cfi,
    input logic [1:0] i_train_ready,

    // block to follow from s3 to delivery
    input logic i_watch
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned BLOCKS = (DEPTH < FTQ_DEPTH) ? DEPTH : FTQ_DEPTH;
  localparam int unsigned BLK_W = $clog2(BLOCKS);
  localparam int unsigned ENTRY_W = $clog2(FTQ_ENTRIES);
  localparam int unsigned STREAMS = 2;
  localparam int unsigned DEC = 0;
  localparam int unsigned UC = 1;

  // While the followed block waits for a fetch, a request is offered at least once in 3 cycles,
  // because a restart and its flush close two. A step toward the block (a fetch, a group written
  // or an output group taken, at or before it) then comes at least every STEP_BOUND cycles, and
  // there are at most STEPS of them, each carrying a block or at least one micro-op.
  localparam int unsigned STEP_BOUND = (3 * OFFER_WAIT > READY_WAIT) ? 3 * OFFER_WAIT : READY_WAIT;
  localparam int unsigned STEPS = FTQ_ENTRIES + 2 * FTQ_ENTRIES * MAX_LENGTH;
  localparam int unsigned DELIVERY_BOUND = STEP_BOUND * STEPS + 1;
  localparam int unsigned AGE_W = $clog2(DELIVERY_BOUND + 1);
  localparam int unsigned WAIT_W = $clog2(READY_WAIT + OFFER_WAIT + 1);

  typedef logic [2:0] seq_t;

  // stream model, and the next block to fetch
  logic             [  STREAMS-1:0] busy;
  knp_ftq_ptr_t     [  STREAMS-1:0] block;
  seq_t             [  STREAMS-1:0] stream_size;
  knp_ftq_ptr_t                     deliver_block;
  seq_t                             deliver_seq;
  knp_ftq_ptr_t                     write_block;
  seq_t                             write_seq;
  knp_ftq_ptr_t                     fetch_next_r;

  // ftq ports
  logic                             wr_valid;
  logic                             s2_pending_r;
  logic                             s2_live;
  logic                             s2_valid;
  logic                             s2_differ;
  logic                             s2_override;
  logic                             s3_valid;
  logic                             s3_override;
  logic                             s3_trim;
  logic                             s3_started;
  logic                             trim_valid;
  knp_trim_t                        trim;
  logic                             queue_refuse;
  logic                             trim_fail;
  logic                             refuse;
  logic                             refuse_r;
  knp_pred_t                        pred;
  knp_pred_t                        s3_pred;
  logic                             fetch_valid;
  logic                             fetch_ready;
  knp_fetch_req_t                   fetch;
  logic                             pd_valid;
  logic                             pd_taken;
  knp_pd_redirect_t                 pd_redirect;
  logic                             redirect_valid;
  knp_redirect_t                    redirect;
  logic                             commit_valid;
  logic                             commit_ready;
  knp_commit_t                      commit;
  knp_ftq_ptr_t                     final_ptr;
  knp_ftq_ptr_t                     final_ptr_nxt;
  knp_ftq_ptr_t                     wr_ptr;
  knp_flush_t                       flush;
  knp_flush_t                       ftq_squash;
  knp_flush_t                       squash_nxt;
  knp_flush_t                       squash_r;
  knp_flush_t                       hide;
  knp_ftq_ptr_t                     fetch_expect;

  // queue ports
  logic             [  STREAMS-1:0] stream_valid;
  logic             [  STREAMS-1:0] stream_last;
  logic             [  STREAMS-1:0] stream_ready;
  logic             [DEC_LANES-1:0] dec_lane_valid;
  knp_uop_t         [DEC_LANES-1:0] dec_uop;
  logic             [ UC_LANES-1:0] uc_lane_valid;
  knp_uop_t         [ UC_LANES-1:0] uc_uop;
  logic                             out_valid;
  logic             [OUT_LANES-1:0] out_lane_valid;
  knp_uop_out_t     [OUT_LANES-1:0] out_uop;
  logic             [    CNT_W-1:0] count;

  // ftq state read by the stimulus and the checks
  knp_ftq_ptr_t                     commit_ptr;
  knp_ftq_ptr_t                     fetch_ptr;

  // checks
  logic                             fetch_ok;
  logic                             deliver_ok;
  logic                             squash_ok;
  logic                             accept_ok;
  logic                             progress_ok;
  logic                             contract_ok;
  logic                             ftq_ok;
  logic                             queue_ok;
  logic                             stream_ok;
  logic                             harness_ok;

  function automatic knp_ftq_ptr_t distance(knp_ftq_ptr_t younger, knp_ftq_ptr_t older);
    return younger - older;
  endfunction

  function automatic logic ptr_le(knp_ftq_ptr_t a, knp_ftq_ptr_t b);
    return !ptr_younger(a, b);
  endfunction

  function automatic logic live(knp_ftq_ptr_t p, knp_ftq_ptr_t oldest, knp_ftq_ptr_t next);
    return distance(p, oldest) < distance(next, oldest);
  endfunction

  // p lies from lo to hi, both included
  function automatic logic between(knp_ftq_ptr_t p, knp_ftq_ptr_t lo, knp_ftq_ptr_t hi);
    return distance(p, lo) <= distance(hi, lo);
  endfunction

  function automatic logic [ENTRY_W-1:0] entry(knp_ftq_ptr_t p);
    return p[ENTRY_W-1:0];
  endfunction

  // first block that a flush removes; a back-end redirect removes everything after its block
  function automatic knp_ftq_ptr_t squash_start(knp_flush_t f);
    return f.inclusive ? f.ptr : f.ptr + 1'b1;
  endfunction

  // a cursor moves back to the first squashed block
  function automatic knp_ftq_ptr_t rewind(knp_ftq_ptr_t cursor, knp_flush_t f);
    if (!f.valid) return cursor;
    if (f.all) return f.ptr + 1'b1;
    if (ptr_younger(cursor, squash_start(f))) return squash_start(f);
    return cursor;
  endfunction

  assign commit_ptr = u_ftq.commit_ptr_r;
  assign fetch_ptr  = u_ftq.fetch_ptr_r;

  // back-end redirect of a block that has been delivered at least in part
  knp_ftq_ptr_t redirect_ptr;
  logic         redirect_started;
  logic         restart;

  assign redirect_ptr = deliver_block - knp_ftq_ptr_t'(i_redirect_distance);
  assign redirect_started = i_redirect_distance != '0 || deliver_seq != '0;
  assign redirect_valid = i_redirect && redirect_started && live(redirect_ptr, commit_ptr, wr_ptr);

  always_comb begin
    redirect = '0;
    redirect.cause = CAUSE_MISPREDICT;
    redirect.ftq_idx = redirect_ptr[FTQ_IDX_W-1:0];
    redirect.keep = i_redirect_keep;
    redirect.taken = i_redirect_keep;
    redirect.cfi = knp_cfi_e'(i_redirect_cfi);
  end

  // predecode override of a block that a stream holds and that has left s2, when every older
  // block has left s3 and is final; the ftq ignores it under a redirect, and from a block that
  // the squash in flight removes
  knp_ftq_ptr_t pd_block;
  logic         pd_ready;

  assign pd_block = block[i_pd_uc];
  assign pd_ready = between(pd_block, commit_ptr, final_ptr) && u_ftq.ckpt_seen_r[entry(pd_block)];
  assign pd_valid = i_pd && busy[i_pd_uc] && pd_ready;

  always_comb begin
    pd_redirect = '0;
    pd_redirect.ptr = pd_block;
  end
  assign pd_taken = pd_valid && !redirect_valid && !flush_hits(squash_r, pd_block);
  assign restart  = redirect_valid || pd_taken;

  // predictor pipeline, where a block reaches s3 only after s2
  logic s3_ready;
  logic s3_full;
  logic room;

  assign s3_ready = (final_ptr != wr_ptr) && u_ftq.ckpt_seen_r[entry(final_ptr)];
  assign room = 32'(distance(wr_ptr, commit_ptr)) < FTQ_ENTRIES;
  assign s3_full = i_s3 && s3_ready;
  assign s3_valid = s3_full && !restart && !trim_fail;
  assign s3_override = s3_valid && i_s3_override;
  // The bpu trims every block whose fetch started before its s3 cycle. Every end is the last
  // parcel and micro-ops carry no branch, so a trim hides no lane. A trim with a taken end is
  // refused when the queue holds the block's last write from the cycle before, and the refusal
  // squashes the predictor pipeline as a restart does.
  assign s3_trim = s3_override && s3_started;
  assign refuse = trim_fail && !restart;
  // The s2 rewrite, the s1 write and fetch do not see the s3 override, and the block written
  // under it is squashed with the others.
  assign s2_live = s2_pending_r && !restart && !trim_fail && !s3_override;
  assign s2_valid = s2_pending_r && !restart && !trim_fail && i_s2_update;
  assign s2_differ = s2_valid && i_s2_override;
  assign s2_override = s2_differ && !s3_override;
  assign wr_valid = i_wr && !restart && !trim_fail && !s2_differ && room;

  // The override squash reaches the streams and the queue on the flush one cycle after the
  // ftq has moved its pointers, so the ftq fetch pointer runs ahead of the stream cursor then.
  assign fetch_expect = rewind(fetch_next_r, squash_r);

  // every end is the last parcel, so a trim never hides a lane
  always_comb begin
    pred = '0;
    pred.end_ofs = '1;
    s3_pred = pred;
    s3_pred.taken = i_s3_taken;
  end

  always_comb begin
    squash_nxt = '0;
    if (pd_taken) begin
      squash_nxt.valid = 1'b1;
      squash_nxt.ptr   = pd_block;
    end else if (refuse) begin
      squash_nxt.valid = 1'b1;
      squash_nxt.ptr   = trim.ptr;
    end else if (s3_override) begin
      squash_nxt.valid = 1'b1;
      squash_nxt.ptr   = final_ptr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) squash_r <= '0;
    else squash_r <= squash_nxt;
  end

  // The queue may offer the trimmed block in the trim cycle, so it can commit in the cycle of its
  // refusal, and the refusal's squash then names a block that has just left.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) refuse_r <= 1'b0;
    else refuse_r <= refuse && !pd_taken;
  end

  // output lanes of a block that the squash in flight removes are not offered, except in the
  // cycle of a back-end redirect, which removes them as well
  assign hide = redirect_valid ? '0 : squash_r;

  // fetch into a free stream
  assign fetch_ready = i_fetch && !busy[i_fetch_uc];

  // commit of a final block delivered in full
  logic commit_final;
  logic commit_delivered;

  assign commit_final = ptr_younger(final_ptr, commit_ptr);
  assign commit_delivered = ptr_younger(deliver_block, commit_ptr);
  assign commit_valid = i_commit && commit_final && commit_delivered &&
      !(redirect_valid && redirect_ptr == commit_ptr);

  always_comb begin
    commit = '0;
    commit.ftq_idx = commit_ptr[FTQ_IDX_W-1:0];
    commit.empty = i_commit_empty;
    commit.taken = i_commit_taken;
    commit.cfi = knp_cfi_e'(i_commit_cfi);
  end

  knp_ftq #(
      .FTQ_DEPTH(FTQ_ENTRIES)
  ) u_ftq (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_csr              ('0),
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
      .i_pf_ready         (1'b0),
      .i_pred_rd_ptr      ('0),
      .o_pred_rd          (),
      .i_pd_redirect_valid(pd_valid),
      .i_uc_pred_rd_ptr   ('0),
      .o_uc_pred_rd       (),
      .i_pd_redirect      (pd_redirect),
      .o_final_ptr        (final_ptr),
      .o_final_ptr_nxt    (final_ptr_nxt),
      .o_flush            (flush),
      .o_squash           (ftq_squash),
      .o_btb_train_valid  (),
      .o_btb_train        (),
      .i_btb_train_ready  (1'b1),
      .o_perc_train_valid (),
      .o_perc_train       (),
      .i_perc_train_ready (i_train_ready[0]),
      .o_ind_train_valid  (),
      .o_ind_train        (),
      .i_ind_train_ready  (i_train_ready[1]),
      .o_ind_train_drop   (),
      .i_wr_valid         (wr_valid),
      .i_wr_fetch_valid   (wr_valid),
      .i_wr_start         ('0),
      .i_wr_bad           (1'b0),
      .i_wr_pred          (pred),
      .i_wr_ghist         ('0),
      .i_wr_phist         ('0),
      .i_wr_perc_valid    (1'b0),
      .i_wr_perc_idx      ('0),
      .o_wr_ptr           (wr_ptr),
      .o_room             (),
      .i_s2_valid         (s2_valid),
      .i_s2_ptr           (wr_ptr - 1'b1),
      .i_s2_pred          (pred),
      .i_s2_meta          ('0),
      .i_s2_override      (s2_override),
      .i_s2_live          (s2_live),
      .i_s2_ras_ckpt      ('0),
      .i_s2_ind_meta      ('0),
      .i_s3_valid         (s3_valid),
      .i_s3_full          (s3_full),
      .i_s3_ptr           (final_ptr),
      .i_s3_override      (s3_override),
      .i_s3_pred          (s3_pred),
      .i_s3_sum           ('0),
      .i_s3_trim          (s3_trim),
      .o_s3_started       (s3_started),
      .o_trim_valid       (trim_valid),
      .o_trim             (trim),
      .i_trim_fail        (queue_refuse),
      .o_trim_fail        (trim_fail),
      .i_trim_pred        (pred),
      .o_restart_valid    (),
      .o_restart_redirect (),
      .o_restart_target   (),
      .o_restart_start    (),
      .o_restart_pred     (),
      .o_restart_ghist    (),
      .o_restart_phist    (),
      .o_restart_ras_ckpt (),
      .o_pd_restart_start (),
      .o_pd_restart_pred  (),
      .o_pd_restart_ghist (),
      .o_pd_restart_phist (),
      .o_pd_restart_ras   ()
  );

  knp_stream_fv #(
      .DEC_LANES (DEC_LANES),
      .UC_LANES  (UC_LANES),
      .OUT_LANES (OUT_LANES),
      .MAX_LENGTH(MAX_LENGTH)
  ) u_streams (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dec_valid     (i_dec_valid),
      .i_dec_size      (i_dec_size),
      .i_uc_valid      (i_uc_valid),
      .i_uc_size       (i_uc_size),
      .i_start         (fetch_valid && fetch_ready),
      .i_start_uc      (i_fetch_uc),
      .i_start_ptr     (fetch.ptr),
      .i_start_length  (i_fetch_length),
      .i_resize        (pd_taken),
      .i_resize_uc     (i_pd_uc),
      .i_resize_length (i_pd_length),
      .i_flush         (flush),
      .i_next_ptr      (fetch_next_r),
      .o_dec_valid     (stream_valid[DEC]),
      .o_dec_lane_valid(dec_lane_valid),
      .o_dec_uop       (dec_uop),
      .o_dec_last      (stream_last[DEC]),
      .i_dec_ready     (stream_ready[DEC]),
      .o_uc_valid      (stream_valid[UC]),
      .o_uc_lane_valid (uc_lane_valid),
      .o_uc_uop        (uc_uop),
      .o_uc_last       (stream_last[UC]),
      .i_uc_ready      (stream_ready[UC]),
      .i_out_valid     (out_valid),
      .i_out_lane_valid(out_lane_valid),
      .i_out_uop       (out_uop),
      .i_out_ready     (i_ready),
      .i_final_ptr     (final_ptr),
      .i_hide          (hide),
      .o_busy          (busy),
      .o_block         (block),
      .o_size          (stream_size),
      .o_deliver_block (deliver_block),
      .o_deliver_seq   (deliver_seq),
      .o_write_block   (write_block),
      .o_write_seq     (write_seq),
      .o_deliver_ok    (deliver_ok),
      .o_accept_ok     (accept_ok),
      .o_stream_ok     (stream_ok)
  );

  knp_uq #(
      .DEPTH    (DEPTH),
      .DEC_LANES(DEC_LANES),
      .UC_LANES (UC_LANES),
      .OUT_LANES(OUT_LANES)
  ) u_uq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dec_valid     (stream_valid[DEC]),
      .i_dec_lane_valid(dec_lane_valid),
      .i_dec_uop       (dec_uop),
      .i_dec_last      (stream_last[DEC]),
      .o_dec_ready     (stream_ready[DEC]),
      .i_uc_valid      (stream_valid[UC]),
      .i_uc_lane_valid (uc_lane_valid),
      .i_uc_uop        (uc_uop),
      .i_uc_last       (stream_last[UC]),
      .o_uc_ready      (stream_ready[UC]),
      .i_redirect_valid(redirect_valid),
      .i_flush         (flush),
      .i_squash        (ftq_squash),
      .i_final_ptr     (final_ptr_nxt),
      .i_trim_valid    (trim_valid),
      .i_trim          (trim),
      .o_trim_fail     (queue_refuse),
      .i_csr           ('0),
      .i_pc_hi         ('0),
      .o_valid         (out_valid),
      .o_lane_valid    (out_lane_valid),
      .o_uop           (out_uop),
      .i_ready         (i_ready),
      .o_count         (count)
  );

  // the ftq hands out every block once and in order, and again only after a squash
  assign fetch_ok = !fetch_valid || (fetch.ptr == fetch_next_r);

  // only a back-end redirect squashes a block that has begun to be delivered
  knp_ftq_ptr_t squashed;
  logic         squashed_ahead;
  logic         squashed_delivered;

  assign squashed = squash_start(flush);
  assign squashed_ahead = between(squashed, deliver_block, wr_ptr);
  assign squashed_delivered = !squashed_ahead || (squashed == deliver_block && deliver_seq != '0);
  assign squash_ok = !flush.valid || flush.all || !squashed_delivered;

  // the queue holds nothing back: a group of the expected block that fits is taken, and a
  // final micro-op at the head is offered unless the squash in flight removes it
  always_comb begin
    knp_uq_entry_t head;
    logic          head_due;
    head = u_uq.entry_r[u_uq.head_r];
    progress_ok = 1'b1;
    for (int unsigned s = 0; s < STREAMS; s++) begin
      if (stream_valid[s] && block[s] == write_block && !flush_hits(
              flush, block[s]
          ) && 32'(stream_size[s]) <= DEPTH - 32'(u_uq.count_r) && !stream_ready[s])
        progress_ok = 1'b0;
    end
    head_due = u_uq.count_r != '0 && ptr_younger(final_ptr, head.ptr);
    if (head_due && !flush_hits(hide, head.ptr) && !out_valid) progress_ok = 1'b0;
  end

  // the rules that knp_ftq asserts on its inputs
  always_comb begin
    contract_ok = 1'b1;
    if (wr_valid && 32'(distance(wr_ptr, commit_ptr)) >= FTQ_ENTRIES) contract_ok = 1'b0;
    if (redirect_valid && !u_ftq.u_state.written_r[entry(redirect_ptr)]) contract_ok = 1'b0;
    if (pd_taken && !live(pd_block, commit_ptr, fetch_ptr)) contract_ok = 1'b0;
    if (pd_taken && !u_ftq.u_state.fetched_r[entry(pd_block)]) contract_ok = 1'b0;
    if (commit_valid && commit_ptr == wr_ptr) contract_ok = 1'b0;
    if (commit_valid && !u_ftq.u_state.written_r[entry(commit_ptr)]) contract_ok = 1'b0;
    if (commit_valid && !u_ftq.u_state.final_r[entry(commit_ptr)]) contract_ok = 1'b0;
    if (s2_live && !u_ftq.u_state.written_r[entry(wr_ptr-1'b1)]) contract_ok = 1'b0;
    if (s3_valid && !u_ftq.u_state.written_r[entry(final_ptr)]) contract_ok = 1'b0;
    if (fetch_valid && fetch.ptr != wr_ptr && !u_ftq.u_state.written_r[entry(fetch.ptr)])
      contract_ok = 1'b0;
    if (redirect_valid && !u_ftq.ckpt_seen_r[entry(redirect_ptr)]) contract_ok = 1'b0;
  end

  // ftq pointers in order, within the queue, the override squash flushed a cycle late, and no
  // fetch in the cycle of a restart nor while a flush is signalled
  always_comb begin
    ftq_ok = (32'(distance(wr_ptr, commit_ptr)) <= FTQ_ENTRIES) &&
        between(fetch_ptr, commit_ptr, wr_ptr) && between(final_ptr, commit_ptr, wr_ptr);
    if (!between(deliver_block, commit_ptr, final_ptr)) ftq_ok = 1'b0;
    if (!between(rewind(write_block, squash_r), deliver_block, fetch_ptr)) ftq_ok = 1'b0;
    if (final_ptr == deliver_block && deliver_seq != '0) ftq_ok = 1'b0;
    if (flush.valid && fetch_valid) ftq_ok = 1'b0;
    if (restart && fetch_valid) ftq_ok = 1'b0;
    if (redirect_valid ? !(flush.valid && flush.all && !flush.inclusive && flush.ptr == redirect_ptr)
                       : flush != squash_r)
      ftq_ok = 1'b0;
    if (u_ftq.u_override.squash_r != squash_r) ftq_ok = 1'b0;
    if (32'(distance(fetch_next_r, commit_ptr)) > FTQ_ENTRIES) ftq_ok = 1'b0;
    if (!between(write_block, deliver_block, fetch_next_r)) ftq_ok = 1'b0;
    if (squash_r.valid) begin
      if (wr_ptr != squash_r.ptr + 1'b1 || final_ptr != wr_ptr || s2_pending_r) ftq_ok = 1'b0;
      if (!live(
              squash_r.ptr, commit_ptr, wr_ptr
          ) && !(refuse_r && commit_ptr == squash_r.ptr + 1'b1))
        ftq_ok = 1'b0;
      if (squash_r.inclusive && fetch_ptr != squash_r.ptr) ftq_ok = 1'b0;
      if (!between(squash_start(squash_r), deliver_block, wr_ptr)) ftq_ok = 1'b0;
      if (squash_start(squash_r) == deliver_block && deliver_seq != '0) ftq_ok = 1'b0;
    end
    if (fetch_ptr != fetch_expect || u_uq.expected_r != write_block) ftq_ok = 1'b0;

    // the trim names the last final block, which fetch has passed, and a refusal follows it
    if (u_ftq.u_override.trim_valid_r || (u_uq.trim_fail_r && u_ftq.u_override.trim_armed_r)) begin
      if (!live(
              trim.ptr, commit_ptr, wr_ptr
          ) || final_ptr != trim.ptr + 1'b1 || !ptr_younger(
              fetch_ptr, trim.ptr
          ))
        ftq_ok = 1'b0;
    end
    if (u_ftq.u_override.trim_valid_r) begin
      if (trim_valid != u_ftq.u_override.trim_valid_r || u_ftq.u_override.trim_armed_r != trim.taken) ftq_ok = 1'b0;
      if (!squash_r.valid || squash_r.all || squash_r.inclusive || squash_r.ptr != trim.ptr)
        ftq_ok = 1'b0;
      // a group written in the cycle before is not delivered yet
      if (u_uq.last_wr_valid_r && u_uq.last_wr_ptr_r == trim.ptr && ptr_younger(
              deliver_block, trim.ptr
          ))
        ftq_ok = 1'b0;
    end
    if (refuse_r && (!squash_r.valid || squash_r.all || squash_r.inclusive ||
                     squash_r.ptr != trim.ptr))
      ftq_ok = 1'b0;
    if (s2_pending_r && wr_ptr == commit_ptr) ftq_ok = 1'b0;
    for (int unsigned i = 0; i < FTQ_ENTRIES; i++) begin
      knp_ftq_ptr_t p;
      p = commit_ptr + knp_ftq_ptr_t'(i);
      if (ptr_younger(wr_ptr, p)) begin
        if (!u_ftq.u_state.written_r[entry(p)]) ftq_ok = 1'b0;
        if (u_ftq.u_state.final_r[entry(p)] != ptr_younger(final_ptr, p)) ftq_ok = 1'b0;
        if (u_ftq.u_state.fetched_r[entry(p)] != ptr_younger(fetch_ptr, p)) ftq_ok = 1'b0;
        if (u_ftq.ckpt_seen_r[entry(p)] == (s2_pending_r && p == wr_ptr - 1'b1)) ftq_ok = 1'b0;
        if (s2_pending_r && p == wr_ptr - 1'b1 && p == final_ptr - 1'b1) ftq_ok = 1'b0;
      end else if (u_ftq.u_state.written_r[entry(p)]) begin
        ftq_ok = 1'b0;
      end
    end
  end

  // a written block is in s2 in the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s2_pending_r <= 1'b0;
    else s2_pending_r <= wr_valid && !s3_override;
  end

  // fetch cursor
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fetch_next_r <= '0;
    else if (flush.valid) fetch_next_r <= rewind(fetch_next_r, flush);
    else if (fetch_valid && fetch_ready) fetch_next_r <= fetch_next_r + 1'b1;
  end

  // the queue holds exactly the micro-ops from the delivery cursor to the write cursor
  always_comb begin
    knp_uq_entry_t item;
    knp_uq_entry_t next;
    queue_ok = (32'(u_uq.count_r) <= DEPTH) && (u_uq.out_count_r <= u_uq.count_r) &&
        (32'(u_uq.out_count_r) <= OUT_LANES) && (count == u_uq.count_r) &&
        (u_uq.head_out_r == u_uq.head_r + IDX_W'(u_uq.out_count_r));
    item = u_uq.entry_r[u_uq.head_r];
    if (u_uq.count_r != '0 && (item.ptr != deliver_block || item.ofs != knp_ofs_t'(deliver_seq)))
      queue_ok = 1'b0;
    if (u_uq.count_r == '0 && (deliver_block != write_block || deliver_seq != write_seq))
      queue_ok = 1'b0;
    item = u_uq.entry_r[u_uq.head_r+IDX_W'(u_uq.count_r)-1'b1];
    // the write of the cycle before is the youngest block in the queue
    if (u_uq.last_wr_valid_r && (u_uq.count_r == '0 || item.ptr != u_uq.last_wr_ptr_r))
      queue_ok = 1'b0;
    if (u_uq.count_r != '0 && (item.op.word ?
        (write_block != item.ptr + 1'b1 || write_seq != '0) :
        (write_block != item.ptr || knp_ofs_t'(write_seq) != item.ofs + 1'b1)))
      queue_ok = 1'b0;
    for (int unsigned i = 0; i + 1 < DEPTH; i++) begin
      item = u_uq.entry_r[u_uq.head_r+IDX_W'(i)];
      next = u_uq.entry_r[u_uq.head_r+IDX_W'(i+1)];
      if (i + 1 < 32'(u_uq.count_r) && (item.op.word ?
          (next.ptr != item.ptr + 1'b1 || next.ofs != '0) :
          (next.ptr != item.ptr || next.ofs != item.ofs + 1'b1)))
        queue_ok = 1'b0;
    end
    // the recorded end of every block in the ring is the position after its last entry
    for (int unsigned i = 0; i < DEPTH; i++) begin
      item = u_uq.entry_r[u_uq.head_r+IDX_W'(i)];
      next = u_uq.entry_r[u_uq.head_r+IDX_W'(i+1)];
      if (i < 32'(u_uq.count_r) && (i + 1 == 32'(u_uq.count_r) || next.ptr != item.ptr) &&
          u_uq.end_r[item.ptr[BLK_W-1:0]] != u_uq.head_r + IDX_W'(i + 1))
        queue_ok = 1'b0;
    end
    for (int unsigned i = 0; i < DEPTH; i++) begin
      item = u_uq.entry_r[u_uq.head_r+IDX_W'(i)];
      if (i < 32'(u_uq.count_r) && item.ofs >= knp_ofs_t'(MAX_LENGTH)) queue_ok = 1'b0;
    end
    for (int unsigned j = 0; j < OUT_LANES; j++) begin
      item = u_uq.entry_r[u_uq.head_r+IDX_W'(j)];
      if (u_uq.out_valid_r[j] != (j < 32'(u_uq.out_count_r))) queue_ok = 1'b0;
      if (out_lane_valid[j] != (u_uq.out_valid_r[j] && !flush_hits(hide, item.ptr)))
        queue_ok = 1'b0;
      if (u_uq.out_valid_r[j]) begin
        if (u_uq.out_entry_r[j].ptr != item.ptr || out_uop[j].ofs != item.ofs ||
            out_uop[j].op.word != item.op.word ||
            out_uop[j].ftq_idx != item.ptr[FTQ_IDX_W-1:0])
          queue_ok = 1'b0;
      end
      if (out_lane_valid[j] && !ptr_younger(final_ptr, item.ptr)) queue_ok = 1'b0;
    end
  end

  // written blocks lie between the cursors, and each stream holds its own block
  assign harness_ok = stream_ok && !(deliver_block == write_block && deliver_seq > write_seq);

  // stalls of the back end, the streams and fetch, each counted up to its bound
  typedef logic [WAIT_W-1:0] wait_t;

  logic                ready_stall;
  logic  [STREAMS-1:0] stream_stall;
  logic                fetch_stall;
  logic                commit_stall;
  logic                unfair;
  wait_t               ready_wait_r;
  wait_t [STREAMS-1:0] stream_wait_r;
  wait_t               fetch_wait_r;
  wait_t               commit_wait_r;

  assign ready_stall  = out_valid && !i_ready;
  assign stream_stall = busy & ~stream_valid;
  assign fetch_stall  = fetch_valid && !fetch_ready && (busy != '1);

  // fetch offers the last entry only after a commit, so a delivered block must be committed
  assign commit_stall = commit_final && commit_delivered && !(commit_valid && commit_ready);

  always_comb begin
    unfair = ready_stall && 32'(ready_wait_r) + 1 >= READY_WAIT;
    unfair = unfair || (fetch_stall && 32'(fetch_wait_r) + 1 >= OFFER_WAIT);
    unfair = unfair || (commit_stall && 32'(commit_wait_r) + 1 >= READY_WAIT);
    for (int unsigned s = 0; s < STREAMS; s++) begin
      if (stream_stall[s] && 32'(stream_wait_r[s]) + 1 >= OFFER_WAIT) unfair = 1'b1;
    end
  end

  // refused fetch offers add up until the next fetch, because offers need not come in a row
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_wait_r  <= '0;
      stream_wait_r <= '0;
      fetch_wait_r  <= '0;
      commit_wait_r <= '0;
    end else begin
      ready_wait_r  <= ready_stall && 32'(ready_wait_r) < READY_WAIT ? ready_wait_r + 1'b1 : '0;
      commit_wait_r <= commit_stall && 32'(commit_wait_r) < READY_WAIT ? commit_wait_r + 1'b1 : '0;
      for (int unsigned s = 0; s < STREAMS; s++) begin
        stream_wait_r[s] <= (stream_stall[s] && 32'(stream_wait_r[s]) < OFFER_WAIT) ?
            stream_wait_r[s] + 1'b1 : '0;
      end
      if (fetch_valid && fetch_ready) fetch_wait_r <= '0;
      else if (fetch_stall && 32'(fetch_wait_r) < OFFER_WAIT) fetch_wait_r <= fetch_wait_r + 1'b1;
    end
  end

  // one block followed from the cycle it becomes final, and dropped at the first unfair stall
  logic                     watch_r;
  knp_ftq_ptr_t             watch_ptr_r;
  logic         [AGE_W-1:0] watch_age_r;
  logic         [AGE_W-1:0] watch_idle_r;
  logic                     watch_start;
  logic                     watch_done;
  logic                     watch_delivered;
  logic                     watch_step;
  logic                     watch_ok;
  logic                     step_ok;
  logic                     delivery_ok;

  assign watch_start = s3_valid && i_watch;
  assign watch_delivered = ptr_younger(deliver_block, watch_ptr_r);
  assign watch_done = watch_delivered || !live(watch_ptr_r, commit_ptr, wr_ptr);

  always_comb begin
    watch_step = out_valid && i_ready;
    if (fetch_valid && fetch_ready && !ptr_younger(fetch.ptr, watch_ptr_r)) watch_step = 1'b1;
    for (int unsigned s = 0; s < STREAMS; s++) begin
      logic written;
      written = stream_valid[s] && stream_ready[s] && block[s] == write_block;
      if (written && !flush_hits(flush, write_block) && !ptr_younger(write_block, watch_ptr_r))
        watch_step = 1'b1;
    end
  end

  // The step check closes by induction. The delivery bound spans too many cycles for that, and
  // follows from the step check by counting steps.
  assign watch_ok = !watch_r || watch_done || ptr_younger(final_ptr, watch_ptr_r);
  assign step_ok = !watch_r || watch_done || 32'(watch_idle_r) < STEP_BOUND;
  assign delivery_ok = !watch_r || watch_done || 32'(watch_age_r) < DELIVERY_BOUND;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r <= 1'b0;
      watch_ptr_r <= '0;
      watch_age_r <= '0;
      watch_idle_r <= '0;
    end else if (watch_r && !watch_done && !unfair) begin
      if (32'(watch_age_r) < DELIVERY_BOUND) watch_age_r <= watch_age_r + 1'b1;
      if (watch_step) watch_idle_r <= '0;
      else if (32'(watch_idle_r) < STEP_BOUND) watch_idle_r <= watch_idle_r + 1'b1;
    end else if (watch_start && !unfair) begin
      watch_r <= 1'b1;
      watch_ptr_r <= final_ptr;
      watch_age_r <= '0;
      watch_idle_r <= '0;
    end else begin
      watch_r <= 1'b0;
    end
  end

  // events the proof must be able to reach
  logic block_done;
  logic switch_done;
  logic full_commit;

  assign block_done = out_valid && i_ready && out_lane_valid[0] && out_uop[0].op.word;
  assign switch_done = out_valid && i_ready && out_lane_valid[1] &&
      (out_uop[0].src_uc != out_uop[1].src_uc);
  assign full_commit = commit_valid && commit_ready && (32'(distance(
      wr_ptr, commit_ptr
  )) == FTQ_ENTRIES);

`ifdef FORMAL
  // the solver starts in reset
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
    if (i_rst_n) begin
      assert (fetch_ok);
      assert (deliver_ok);
      assert (squash_ok);
      assert (accept_ok);
      assert (progress_ok);
      assert (contract_ok);
      assert (ftq_ok);
      assert (queue_ok);
      assert (harness_ok);
      if (PROVE_DELIVERY) begin
        assert (watch_ok);
        assert (step_ok);
      end
      cover (block_done);
      cover (switch_done);
      cover (redirect_valid);
      cover (pd_taken);
      cover (pd_valid && !redirect_valid && !pd_taken);
      cover (s3_trim);
      cover (refuse);
      cover (full_commit);
      cover (watch_r && watch_delivered);
    end
  end
`else
  a_fetch_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_ok);

  a_deliver_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deliver_ok);

  a_squash_before_delivery :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) squash_ok);

  a_accept_in_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept_ok);

  a_no_hold_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) progress_ok);

  a_ftq_contract :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) contract_ok);

  a_ftq_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ftq_ok);

  a_queue_contents :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_ok);

  a_harness_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) harness_ok);

  a_watch_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) watch_ok);

  a_delivery_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_ok);

  a_delivery_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) delivery_ok);

  c_block_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) block_done);

  c_switch_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) switch_done);

  c_redirect :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) redirect_valid);

  c_predecode_override :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pd_taken);

  c_stale_predecode_override :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pd_valid && !redirect_valid && !pd_taken);

  c_full_commit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) full_commit);

  c_watch_delivered :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) watch_r && watch_delivered);
`endif

endmodule
