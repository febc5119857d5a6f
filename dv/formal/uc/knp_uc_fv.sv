module knp_uc_fv
  import knp_pkg::*;
  import knp_uop_pkg::*;
  import knp_uc_pkg::*;
#(
    parameter int unsigned SETS  = 4,
    parameter int unsigned WAYS  = 3,
    parameter int unsigned SLOTS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // free choices of the environment
    input logic                           i_capture,
    input logic           [          1:0] i_way,
    input logic           [          1:0] i_priv,
    input logic           [          3:0] i_mode,
    input logic           [   ASID_W-1:0] i_asid,
    input logic                           i_enable,
    input logic                           i_fetch_valid,
    input knp_vaddr_t                     i_fetch_start,
    input knp_flush_t                     i_flush,
    input knp_pred_t                      i_pred_rd,
    input logic                           i_s2_valid,
    input knp_ftq_ptr_t                   i_s2_ptr,
    input knp_pred_t                      i_s2_pred,
    input logic                           i_ready,
    input logic                           i_dec_valid,
    input logic           [DEC_WIDTH-1:0] i_dec_lane_valid,
    input knp_uop_t       [DEC_WIDTH-1:0] i_dec_uop,
    input logic                           i_dec_last,
    input logic                           i_dec_ready,
    input logic                           i_blk_valid,
    input knp_fetch_blk_t                 i_blk,
    input logic                           i_blk_ready,
    input logic                           i_fence_i,
    input logic                           i_flush_all,
    input logic                           i_sfence_valid,
    input logic                           i_sfence_asid_valid,
    input logic           [   ASID_W-1:0] i_sfence_asid,
    input logic                           i_evict_valid,
    input logic           [          7:0] i_evict_set,
    input logic           [          1:0] i_evict_way
);

  // the i-cache places each line, by VA[15:6], in a way fixed by its set and tag bits and a
  // base chosen at reset, so the source ways of a line are known even when the decoder stream
  // and the aligner input disagree on the block. Neighbouring lines, and lines of one set that
  // differ in VA[15:14], sit in different ways
  logic [1:0] way_r;

  function automatic logic [1:0] line_way(logic [9:0] line);
    return way_r ^ (line[1:0] + line[9:8]);
  endfunction

  // fetch starts vary in VA[15:1] under high bits fixed at reset, and the aligner input and the
  // decoder stream carry the start that the ftq fetched for their pointer
  localparam int unsigned LOW_W = 15;
  logic             [ VA_W-1:LOW_W+1]                       high_r;
  logic             [        LOW_W:1]                       start_r         [FTQ_DEPTH];
  knp_uop_t         [  DEC_WIDTH-1:0]                       dec_uop;

  knp_csr_t                                                 csr;
  knp_fetch_req_t                                           fetch;
  knp_fetch_blk_t                                           blk;
  logic                                                     fetch_ready;
  knp_ftq_ptr_t                                             fetch_ptr_r;
  knp_csr_t                                                 csr_r;
  knp_ftq_ptr_t                                             pred_rd_ptr;
  logic             [  FTQ_DEPTH-1:0]                       served;
  logic                                                     redirect_valid;
  knp_pd_redirect_t                                         redirect;
  logic                                                     out_valid;
  logic             [   UC_WIDTH-1:0]                       out_lane_valid;
  knp_uop_t         [   UC_WIDTH-1:0]                       out_uop;
  logic                                                     out_last;
  logic                                                     miss;
  logic                                                     line_wr_valid;
  knp_uc_line_t                                             line_wr;
  logic                                                     check_ok;
  logic                                                     check_have;
  logic                                                     check_dead;
  logic                                                     check_pending;
  logic                                                     check_straddle;
  logic             [UC_WINDOW_W-1:0]                       check_window;
  logic             [            3:0]                       check_entry;
  logic             [     ASID_W-1:0]                       check_asid;
  logic             [            1:0]                       check_priv;
  logic             [            3:0]                       check_mode;
  logic             [            1:0]                       check_way;
  logic             [            1:0]                       check_spill_way;
  logic                                                     check_look;
  logic                                                     check_look_dead;
  knp_ftq_idx_t                                             check_look_idx;
  logic             [            1:0][WAYS-1:0]             hit_sel;
  knp_uc_tag_t      [            1:0][WAYS-1:0][SETS/2-1:0] tag_mem;

  always_comb begin
    csr = '0;
    csr.priv = i_priv;
    csr.satp_mode = i_mode;
    csr.asid = i_asid;
    fetch.ptr = fetch_ptr_r;
    fetch.start = {high_r, i_fetch_start[LOW_W:1], 1'b0};
    fetch.bad = 1'b0;
    blk = i_blk;
    blk.start = {high_r, start_r[i_blk.ptr[FTQ_IDX_W-1:0]], 1'b0};
    for (int unsigned k = 0; k < DEC_WIDTH; k++) begin
      dec_uop[k] = i_dec_uop[k];
      dec_uop[k].ptr = i_dec_uop[0].ptr;
      dec_uop[k].pc = {high_r, start_r[i_dec_uop[0].ptr[FTQ_IDX_W-1:0]], 1'b0} +
          knp_vaddr_t'(2 * (32'(i_dec_uop[k].ofs) - 32'(i_dec_uop[k].op.npar)));
    end
    blk.way[0] = line_way(blk.start[15:6]);
    blk.way[1] = line_way(blk.start[15:6] + 10'(blk.start[5]));
  end

  knp_uc #(
      .SETS (SETS),
      .WAYS (WAYS),
      .SLOTS(SLOTS)
  ) u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_csr              (csr),
      .i_enable           (i_enable),
      .i_fetch_valid      (i_fetch_valid),
      .i_fetch            (fetch),
      .o_fetch_ready      (fetch_ready),
      .i_flush            (i_flush),
      .i_squash           (i_flush),
      .o_pred_rd_ptr      (pred_rd_ptr),
      .i_pred_rd          (i_pred_rd),
      .i_s2_valid         (i_s2_valid),
      .i_s2_ptr           (i_s2_ptr),
      .i_s2_pred          (i_s2_pred),
      .o_served           (served),
      .i_trim_valid       (1'b0),
      .i_trim             ('0),
      .o_trim_fail        (),
      .o_redirect_valid   (redirect_valid),
      .o_redirect         (redirect),
      .o_valid            (out_valid),
      .o_lane_valid       (out_lane_valid),
      .o_uop              (out_uop),
      .o_last             (out_last),
      .i_ready            (i_ready),
      .i_dec_valid        (i_dec_valid),
      .i_dec_lane_valid   (i_dec_lane_valid),
      .i_dec_uop          (dec_uop),
      .i_dec_last         (i_dec_last),
      .i_dec_ready        (i_dec_ready),
      .i_blk_valid        (i_blk_valid),
      .i_blk              (blk),
      .i_blk_ready        (i_blk_ready),
      .i_fence_i          (i_fence_i),
      .i_flush_all        (i_flush_all),
      .i_sfence_valid     (i_sfence_valid),
      .i_sfence_asid_valid(i_sfence_asid_valid),
      .i_sfence_asid      (i_sfence_asid),
      .i_evict_valid      (i_evict_valid),
      .i_evict_set        (i_evict_set),
      .i_evict_way        (i_evict_way),
      .o_miss             (miss),
      .o_line_wr_valid    (line_wr_valid),
      .o_line_wr          (line_wr)
  );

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
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_capture          (i_capture),
      .i_line_way         (line_way(line_wr.window[10:1])),
      .i_spill_way        (line_way(line_wr.window[10:1] + 10'd1)),
      .i_csr              (csr),
      .i_fetch_fire       (i_fetch_valid && fetch_ready),
      .i_fetch            (fetch),
      .i_served           (served),
      .i_line_wr_valid    (line_wr_valid),
      .i_line_wr          (line_wr),
      .i_hit_valid        (u_dut.c2_hit_new),
      .i_hit_sel          (hit_sel),
      .i_hit_tag          (u_dut.c2_tag),
      .i_fence_i          (i_fence_i),
      .i_flush_all        (i_flush_all),
      .i_sfence_valid     (i_sfence_valid),
      .i_sfence_asid_valid(i_sfence_asid_valid),
      .i_sfence_asid      (i_sfence_asid),
      .i_evict_valid      (i_evict_valid),
      .i_evict_set        (i_evict_set),
      .i_evict_way        (i_evict_way),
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
      .o_way              (check_way),
      .o_spill_way        (check_spill_way),
      .o_look             (check_look),
      .o_look_dead        (check_look_dead),
      .o_look_idx         (check_look_idx)
  );

  // tag array contents
  for (genvar p = 0; p < 2; p++) begin : g_parity
    for (genvar w = 0; w < WAYS; w++) begin : g_way
      for (genvar r = 0; r < SETS / 2; r++) begin : g_row
        assign tag_mem[p][w][r] = u_dut.u_array.g_parity[p].g_way[w].u_tag.u_tile.g_flops.mem_r[r];
      end
    end
  end

  knp_uc_inval_inv #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_inv (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_have        (check_have),
      .i_dead        (check_dead),
      .i_window      (check_window),
      .i_entry       (check_entry),
      .i_asid        (check_asid),
      .i_priv        (check_priv),
      .i_mode        (check_mode),
      .i_straddle    (check_straddle),
      .i_way         (check_way),
      .i_spill_way   (check_spill_way),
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

  // a block is fetched again only after a flush, so its start stays put while the decoder
  // stream is inside it
  logic                              dec_open_r;
  knp_ftq_ptr_t                      dec_open_ptr_r;

  // blocks removed by a flush in an earlier cycle, by full pointer, until fetched again
  logic         [(1<<FTQ_PTR_W)-1:0] squashed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      squashed_r <= '0;
    end else begin
      for (int p = 0; p < (1 << FTQ_PTR_W); p++) begin
        if (flush_hits(i_flush, knp_ftq_ptr_t'(p))) squashed_r[p] <= 1'b1;
      end
      if (i_fetch_valid && fetch_ready) squashed_r[fetch_ptr_r] <= 1'b0;
    end
  end

  // fetch pointer of the ftq, moved back by flushes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_ptr_r <= '0;
      way_r <= i_way;
      high_r <= i_fetch_start[VA_W-1:LOW_W+1];
      csr_r <= '0;
      dec_open_r <= 1'b0;
      dec_open_ptr_r <= '0;
    end else begin
      csr_r <= csr;
      if (i_flush.valid && (i_flush.all || ptr_younger(fetch_ptr_r, i_flush.ptr + 1'b1)))
        fetch_ptr_r <= i_flush.ptr + 1'b1;
      else if (i_fetch_valid && fetch_ready) fetch_ptr_r <= fetch_ptr_r + 1'b1;
      if (i_fetch_valid && fetch_ready)
        start_r[fetch_ptr_r[FTQ_IDX_W-1:0]] <= i_fetch_start[LOW_W:1];
      if (i_dec_valid && i_dec_ready) begin
        dec_open_r <= !i_dec_last && !flush_hits(i_flush, i_dec_uop[0].ptr);
        dec_open_ptr_r <= i_dec_uop[0].ptr;
      end else if (flush_hits(i_flush, dec_open_ptr_r)) begin
        dec_open_r <= 1'b0;
      end
    end
  end

`ifdef FORMAL
  // the solver starts in reset
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  // environment
  always_comb begin
    int unsigned entry;
    int unsigned first;
    int unsigned last;
    if (first_r)
      assume (!i_rst_n);
      else assume (i_rst_n);
    assume (!(i_fetch_valid && i_flush.valid));
    assume (!i_fence_i || (i_flush.valid && i_flush.all));
    assume (!i_sfence_valid || (i_flush.valid && i_flush.all));
    assume (!(i_fence_i && i_sfence_valid));
    if (!first_r && csr != csr_r) assume (i_flush.valid && i_flush.all);
    if (dec_open_r)
      assume (!(i_fetch_valid && (fetch_ptr_r[FTQ_IDX_W-1:0] == dec_open_ptr_r[FTQ_IDX_W-1:0])));
    if (i_dec_valid)
      assume (!(i_fetch_valid && (fetch_ptr_r[FTQ_IDX_W-1:0] == i_dec_uop[0].ptr[FTQ_IDX_W-1:0])));
    // the decoder stream drops a block from the cycle of its flush on
    if (i_dec_valid) assume (!squashed_r[i_dec_uop[0].ptr]);
    // a micro-op ends at most 16 parcels after the block start, and one that starts in the
    // first window ends in it or in parcel 16
    entry = 32'(start_r[i_dec_uop[0].ptr[FTQ_IDX_W-1:0]][4:1]);
    for (int l = 0; l < DEC_WIDTH; l++) begin
      last  = entry + 32'(i_dec_uop[l].ofs);
      first = last - 32'(i_dec_uop[l].op.npar);
      if (i_dec_valid && i_dec_lane_valid[l]) begin
        assume (32'(i_dec_uop[l].op.npar) <= 32'(i_dec_uop[l].ofs));
        assume (32'(i_dec_uop[l].ofs) <= WINDOW_PARCELS);
        assume ((first >= WINDOW_PARCELS) || (last <= WINDOW_PARCELS));
      end
    end
  end

  // invariants of the harness: blocks and lines carry the ways of their i-cache lines, the
  // collection follows the decoder stream, and collected micro-ops stay inside their window
  always_comb begin
    logic [            9:0] line;
    logic [UC_WINDOW_W-1:0] window;
    if (i_rst_n) begin
      for (int i = 0; i < FTQ_DEPTH; i++) begin
        line = start_r[i][15:6];
        if (u_dut.u_build.known_r[i]) begin
          assert (u_dut.u_build.way_r[i] == {line_way(line + 10'(start_r[i][5])), line_way(line)});
        end
      end
      line = u_dut.u_build.wb_window_r[10:1];
      if (u_dut.u_build.wb_valid_r) begin
        assert (u_dut.u_build.wb_way_r ==
                {line_way(line + 10'(u_dut.u_build.wb_window_r[0])), line_way(line)});
      end
      // the line register holds one window of a block, with the ways of the block's lines
      if (u_dut.u_build.ln_valid_r) begin
        window = u_dut.u_build.ln_tag_r.window - UC_WINDOW_W'(u_dut.u_build.ln_phase_r);
        assert (u_dut.u_build.ln_way_r == {line_way(
            window[10:1] + 10'(window[0])
        ), line_way(
            window[10:1]
        )});
        assert (u_dut.u_build.ln_window_r == window[8:0]);
        assert (u_dut.u_build.ln_tag_r.last <= (u_dut.u_build.ln_phase_r ? 5'd15 : 5'd16));
      end
      for (int s = 0; s < SETS; s++) begin
        for (int w = 0; w < WAYS; w++) begin
          line = tag_mem[s%2][w][s/2].window[10:1];
          if (u_dut.u_state.valid_r[s][w]) begin
            assert (u_dut.u_state.ic_way_r[s][w] == line_way(line));
            if (u_dut.u_state.spill_r[s][w])
              assert (u_dut.u_state.spill_way_r[s][w] == line_way(line + 10'd1));
          end
        end
      end
      assert (u_dut.u_build.col_valid_r == dec_open_r);
      if (dec_open_r) assert (u_dut.u_build.col_ptr_r == dec_open_ptr_r);
      if (dec_open_r && !u_dut.u_build.col_bad_r) begin
        assert ({u_dut.u_build.col_window_r, u_dut.u_build.col_entry_r} ==
                {high_r, start_r[dec_open_ptr_r[FTQ_IDX_W-1:0]]});
      end
      for (int j = 0; j < WINDOW_PARCELS; j++) begin
        if (dec_open_r && !u_dut.u_build.col_bad_r && (j < 32'(u_dut.u_build.col_count_r))) begin
          assert (u_dut.u_build.col_item_r[j].last <=
                  (u_dut.u_build.col_item_r[j].in1 ? 5'd15 : 5'd16));
        end
        if (u_dut.u_build.wb_valid_r && (j < 32'(u_dut.u_build.wb_count_r))) begin
          assert (u_dut.u_build.wb_item_r[j].last <=
                  (u_dut.u_build.wb_item_r[j].in1 ? 5'd15 : 5'd16));
        end
      end
      if (check_look) begin
        assert ({csr_r.asid, csr_r.priv, csr_r.satp_mode} == {check_asid, check_priv, check_mode});
      end

      // A line whose block was squashed in any cycle before its write is never written. One
      // squashed in its write cycle is written, with the key of the cycle before, which is the
      // key its block was fetched with because a key change comes with a flush of every block.
      // The pointer of the written line is read from the builder's line register.
      if (line_wr_valid) begin
        assert (!squashed_r[u_dut.u_build.ln_ptr_r]);
        assert ({line_wr.asid, line_wr.priv, line_wr.mode} ==
                {csr_r.asid, csr_r.priv, csr_r.satp_mode});
      end
      if (u_dut.u_build.col_valid_r) assert (!squashed_r[u_dut.u_build.col_ptr_r]);
      if (u_dut.u_build.wb_valid_r) assert (!squashed_r[u_dut.u_build.wb_ptr_r]);
      if (u_dut.u_build.ln_valid_r) assert (!squashed_r[u_dut.u_build.ln_ptr_r]);
      if (u_dut.wr_go_r) begin
        assert (u_dut.u_build.ln_valid_r);
        assert ({u_dut.u_build.key_r.asid, u_dut.u_build.key_r.priv, u_dut.u_build.key_r.mode} ==
                {csr_r.asid, csr_r.priv, csr_r.satp_mode});
      end
    end
  end

  // the property is reached: the followed line is hit in either window, each kind of
  // invalidation reaches it, a hit meets the eviction of its line, and a block of a dead key is
  // looked up
  logic hit_second;
  logic live;

  always_comb begin
    hit_second = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      if (u_dut.c2_hit_new && hit_sel[1][w] && (u_dut.c2_tag[1][w].window == check_window) &&
          (u_dut.c2_tag[1][w].entry == check_entry))
        hit_second = 1'b1;
    end
  end
  assign live = check_have && !check_dead;

  always_comb begin
    if (i_rst_n) begin
      cover (check_look && served[check_look_idx]);
      cover (hit_second);
      cover (hit_second && (check_entry == 4'd1));
      cover (check_look && served[check_look_idx] && check_straddle && check_window[0]);
      cover (live && i_fence_i);
      cover (live && i_flush_all);
      cover (live && i_sfence_valid && i_sfence_asid_valid && (i_sfence_asid == check_asid));
      cover (live && i_sfence_valid && !i_sfence_asid_valid);
      cover (live && i_evict_valid && (i_evict_set == check_window[8:1]) &&
             (i_evict_way == check_way));
      cover (live && i_evict_valid && check_straddle && check_window[0] &&
             (i_evict_set == check_window[8:1] + 8'd1) && (i_evict_way == check_spill_way));
      cover (check_look && served[check_look_idx] && i_evict_valid &&
             (i_evict_set == check_window[8:1]) && (i_evict_way == check_way));
      cover (check_pending);
      cover (line_wr_valid && flush_hits(i_flush, u_dut.u_build.ln_ptr_r));
      cover (u_dut.u_build.ln_valid_r && !u_dut.wr_go_r && !u_dut.c2_valid_r && !u_dut.sweep_busy &&
             flush_hits(
          i_flush, u_dut.u_build.ln_ptr_r
      ));
    end
  end
`endif

endmodule
