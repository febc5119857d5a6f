module knp_perc
  import knp_pkg::*;
  import knp_perc_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_flush,
    input  logic [THETA_W-1:0] i_theta,
    output logic               o_ready,
    input  logic               i_s0_redirect,

    // lookup in s0, sums in s3
    input  logic                                       i_s0_valid,
    input  knp_vaddr_t                                 i_s0_pc,
    input  logic           [   GHIST_W-1:0]            i_s0_ghist,
    input  logic           [   PHIST_W-1:0]            i_s0_phist,
    output logic                                       o_s0_block,
    output knp_perc_idxs_t                             o_s1_idx,
    input  logic           [PERC_BANKS-1:0][OFS_W-1:0] i_s2_ofs,
    input  logic           [PERC_BANKS-1:0]            i_s2_hint,
    output knp_perc_sum_t  [PERC_BANKS-1:0]            o_s3_sum,
    output logic           [PERC_BANKS-1:0]            o_s3_dir,
    input  logic                                       i_s3_valid,
    input  knp_ftq_ptr_t                               i_s3_ptr,

    // training from commit
    input  logic            i_train_valid,
    output logic            o_train_ready,
    input  knp_perc_train_t i_train,
    output logic            o_train_drop,

    // monitor
    output logic                o_mon_sweep,
    output logic                o_mon_read_valid,
    output knp_perc_idxs_t      o_mon_read_idx,
    output logic                o_mon_pred_valid,
    output knp_perc_mon_pred_t  o_mon_pred,
    output logic                o_mon_train_valid,
    output knp_perc_mon_train_t o_mon_train,
    output logic                o_mon_write_valid,
    output knp_perc_mon_write_t o_mon_write
);

  typedef enum logic [1:0] {
    ST_READ  = 2'd0,
    ST_ROW   = 2'd1,
    ST_WRITE = 2'd2
  } state_e;

  localparam int unsigned WORK_W = $bits(knp_perc_work_t);
  localparam int unsigned COUNT_W = $clog2(PERC_QUEUE_DEPTH + 1);
  localparam int unsigned HALF_TABLES = PERC_TABLES / 2;
  localparam int unsigned START_PARCEL_W = WINDOW_LO - 1;

  // directions of one column, by bias column and hint
  typedef logic [PERC_ROW_ENTRIES-1:0][1:0] dir_bits_t;

  // sweep
  logic                                sweep_r;
  logic           [  PERC_SWEEP_W-1:0] sweep_count_r;

  // ram port
  logic                                ram_req;
  logic                                ram_we;
  knp_perc_idxs_t                      ram_addr;
  knp_perc_row_t  [   PERC_TABLES-1:0] ram_wdata;
  knp_perc_row_t  [   PERC_TABLES-1:0] ram_rdata;
  knp_perc_idxs_t                      s0_idx;

  // lookup pipeline
  logic                                s1_lookup_r;
  logic                                s2_lookup_r;
  knp_perc_idxs_t                      s1_idx_r;
  logic           [START_PARCEL_W-1:0] s1_parcel_r;
  knp_perc_col_t  [   PERC_TABLES-1:0] s1_offset;
  knp_perc_row_t  [   PERC_TABLES-1:0] s1_row;
  knp_perc_row_t  [   PERC_TABLES-1:0] s2_row_r;
  knp_perc_idxs_t                      s2_idx_r;
  logic           [START_PARCEL_W-1:0] s2_parcel_r;
  logic           [    HALF_SUM_W-1:0] s3_half_r     [      PERC_BANKS] [PERC_ROW_ENTRIES] [2];
  knp_perc_idxs_t                      s3_idx_r;
  knp_perc_col_t  [    PERC_BANKS-1:0] s3_col_r;
  knp_perc_col_t  [    PERC_BANKS-1:0] s3_bias_col_r;
  knp_perc_row_t                       s3_bias_r;
  logic           [        WEIGHT_W:0] s3_bias_neg_r [PERC_ROW_ENTRIES] [      PERC_BANKS];
  logic           [    PERC_BANKS-1:0] s3_hint_r;
  logic           [               1:0] s3_dir_r      [      PERC_BANKS];
  knp_perc_col_t  [    PERC_BANKS-1:0] s2_col;
  knp_perc_col_t  [    PERC_BANKS-1:0] s2_bias_col;
  logic           [    HALF_SUM_W-1:0] s2_half       [      PERC_BANKS] [PERC_ROW_ENTRIES] [2];
  logic           [  MARGIN_SUM_W-1:0] s2_pair       [      PERC_BANKS] [PERC_ROW_ENTRIES];
  logic           [        WEIGHT_W:0] s2_term;
  logic           [  MARGIN_SUM_W-1:0] s2_total;
  logic                                s2_trust;
  dir_bits_t                           s2_dir        [      PERC_BANKS] [PERC_ROW_ENTRIES];
  logic           [        WEIGHT_W:0] s3_hint_term  [      PERC_BANKS];
  logic           [    PERC_BANKS-1:0] s3_outside;
  logic           [    PERC_BANKS-1:0] s3_sign;

  // queue input
  logic           [    PERC_BANKS-1:0] in_update;
  knp_perc_work_t                      in_work;
  logic                                queue_ready;
  logic                                queue_push;
  logic                                queue_valid;
  logic                                queue_pop;
  logic           [        WORK_W-1:0] queue_data;
  knp_perc_work_t                      work;
  // occupancy is not needed, only full and empty
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [       COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // engine
  state_e                              state_r;
  state_e                              state_nxt;
  logic                                train_req;
  logic                                train_force;
  logic                                train_grant;
  knp_perc_col_t  [   PERC_TABLES-1:0] work_offset;
  knp_perc_row_t  [   PERC_TABLES-1:0] new_row;
  knp_perc_row_t  [   PERC_TABLES-1:0] wr_row_r;

  // index hash
  assign s0_idx = perc_rows(i_s0_pc, i_s0_ghist, i_s0_phist);

  // post-reset and flush sweep
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      sweep_r       <= 1'b1;
      sweep_count_r <= '0;
    end else if (sweep_r) begin
      sweep_count_r <= sweep_count_r + 1'b1;
      if (&sweep_count_r) sweep_r <= 1'b0;
    end
  end

  assign o_ready = !sweep_r;

  // RAM arbitration: sweep, then training, then the lookup. An update that finds the queue full
  // is dropped, so every queued access is forced at once. It gives way to every back-end redirect,
  // whose target must be looked up in the redirect cycle.
  assign train_force = train_req && !i_s0_redirect;
  assign train_grant = train_req && !sweep_r && (!i_s0_valid || train_force);
  assign o_s0_block = train_force;

  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_wdata = '0;
    ram_addr  = s0_idx;
    if (sweep_r) begin
      ram_req = 1'b1;
      ram_we  = 1'b1;
      for (int t = 0; t < PERC_TABLES; t++) ram_addr[t] = sweep_count_r[PERC_IDX_W-1:0];
      ram_wdata[0] = {PERC_ROW_ENTRIES * PERC_BANKS{HINT_WEIGHT_RESET}};
    end else if (train_grant) begin
      ram_req = 1'b1;
      ram_we = (state_r == ST_WRITE);
      ram_wdata = wr_row_r;
      ram_addr = work.idx;
    end else if (i_s0_valid) begin
      ram_req = 1'b1;
    end
  end

  for (genvar t = 0; t < PERC_TABLES; t++) begin : g_table
    knp_ram_sp #(
        .DEPTH(PERC_ROWS),
        .WIDTH(PERC_ROW_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_req  (ram_req),
        .i_we   (ram_we),
        .i_addr (ram_addr[t]),
        .i_wdata(ram_wdata[t]),
        .o_rdata(ram_rdata[t])
    );
  end

  // s1: columns of tables 1 to 15 in branch-step order
  // The offsets come from the registered indexes, so the s0 index path stays as it is and the s2
  // adder tree sees the same columns as before.
  always_comb begin
    for (int t = 0; t < PERC_TABLES; t++) begin
      s1_offset[t] = t == 0 ? '0 : row_col_offset(s1_idx_r[t], s1_idx_r[0]);
      for (int c = 0; c < PERC_ROW_ENTRIES; c++) begin
        s1_row[t][c] = ram_rdata[t][knp_perc_col_t'(c)^s1_offset[t]];
      end
    end
  end

  // s1: whole rows, because the columns are known only in s2
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_lookup_r <= 1'b0;
      s2_lookup_r <= 1'b0;
    end else begin
      s1_lookup_r <= i_s0_valid && !sweep_r && !train_grant;
      s2_lookup_r <= s1_lookup_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_idx_r <= s0_idx;
    s1_parcel_r <= i_s0_pc[START_PARCEL_W:1];
    if (s1_lookup_r) s2_row_r <= s1_row;
    s2_idx_r <= s1_idx_r;
    s2_parcel_r <= s1_parcel_r;
    s3_idx_r <= s2_idx_r;
    for (int b = 0; b < PERC_BANKS; b++) s3_col_r[b] <= perc_col(s2_parcel_r, i_s2_ofs[b]);
  end

  assign o_s1_idx = s1_idx_r;

  // s2: first level of the adder tree per bank and column, table 0 left to s3
  always_comb begin
    for (int b = 0; b < PERC_BANKS; b++) begin
      for (int c = 0; c < PERC_ROW_ENTRIES; c++) begin
        for (int h = 0; h < 2; h++) begin
          s2_half[b][c][h] = '0;
          for (int t = 0; t < HALF_TABLES; t++) begin
            if (h == 0 && t == 0) continue;
            s2_half[b][c][h] = s2_half[b][c][h] +
                HALF_SUM_W'($signed(s2_row_r[h*HALF_TABLES+t][c][b]));
          end
        end
      end
    end
  end

  // direction: the sign past the margin, else the hint where table 0 trusts it
  // Formed in s2 for every column, bias column and hint, where the rows are early. The offsets
  // select the column and bias column before the s3 register, and the late hint selects in s3.
  always_comb begin
    s2_term  = '0;
    s2_total = '0;
    s2_trust = 1'b0;
    for (int b = 0; b < PERC_BANKS; b++) begin
      for (int c = 0; c < PERC_ROW_ENTRIES; c++) begin
        s2_pair[b][c] = MARGIN_SUM_W'($signed(s2_half[b][c][0])) +
            MARGIN_SUM_W'($signed(s2_half[b][c][1]));
        for (int bias_c = 0; bias_c < PERC_ROW_ENTRIES; bias_c++) begin
          s2_trust = $signed(s2_row_r[0][bias_c][b]) >= $signed(HINT_TRUST);
          for (int h = 0; h < 2; h++) begin
            s2_term = (WEIGHT_W + 1)'($signed(s2_row_r[0][bias_c][b]));
            if (h == 0) s2_term = -s2_term;
            s2_total = s2_pair[b][c] + MARGIN_SUM_W'($signed(s2_term));
            if ($signed(s2_total) > $signed(MARGIN_SUM_W'(PERC_MARGIN))) begin
              s2_dir[b][c][bias_c][h] = 1'b1;
            end else if ($signed(s2_total) < -$signed(MARGIN_SUM_W'(PERC_MARGIN))) begin
              s2_dir[b][c][bias_c][h] = 1'b0;
            end else begin
              s2_dir[b][c][bias_c][h] = s2_trust ? h[0] : !s2_total[MARGIN_SUM_W-1];
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < PERC_BANKS; b++) begin
      s2_col[b] = perc_col(s2_parcel_r, i_s2_ofs[b]);
      s2_bias_col[b] = perc_bias_col(s2_parcel_r, i_s2_ofs[b]);
    end
  end

  always_ff @(posedge i_clk) begin
    s3_half_r <= s2_half;
    s3_bias_r <= s2_row_r[0];
    s3_hint_r <= i_s2_hint;
    for (int b = 0; b < PERC_BANKS; b++) begin
      s3_bias_col_r[b] <= perc_bias_col(s2_parcel_r, i_s2_ofs[b]);
      s3_dir_r[b] <= s2_lookup_r ? s2_dir[b][s2_col[b]][s2_bias_col[b]] : '0;
    end

    // negated in s2, where the row is early, so that the late hint only selects in s3
    for (int c = 0; c < PERC_ROW_ENTRIES; c++) begin
      for (int b = 0; b < PERC_BANKS; b++) begin
        s3_bias_neg_r[c][b] <= -(WEIGHT_W + 1)'($signed(s2_row_r[0][c][b]));
      end
    end
  end

  // s3: columns of each slot, the table-0 weight signed by the hint, then the second level
  always_comb begin
    for (int b = 0; b < PERC_BANKS; b++) begin
      s3_hint_term[b] = s3_hint_r[b] ? (WEIGHT_W + 1)'($signed(s3_bias_r[s3_bias_col_r[b]][b])) :
          s3_bias_neg_r[s3_bias_col_r[b]][b];
      o_s3_sum[b] = SUM_W'($signed(s3_half_r[b][s3_col_r[b]][0])) +
          SUM_W'($signed(s3_half_r[b][s3_col_r[b]][1])) + SUM_W'($signed(s3_hint_term[b]));
    end
  end

  // s3: direction of each slot
  always_comb begin
    for (int b = 0; b < PERC_BANKS; b++) begin
      o_s3_dir[b] = s3_dir_r[b][s3_hint_r[b]];
    end
  end

  // commit-time decision
  always_comb begin
    for (int s = 0; s < PERC_BANKS; s++) begin
      in_update[s] = i_train.meta.valid && i_train.exec[s] &&
          ((i_train.meta.sums[s][SUM_W-1] == i_train.taken[s]) ||
           low_confidence(i_train.meta.sums[s], i_theta));
    end
    in_work.idx = i_train.meta.idx;
    in_work.col = i_train.col;
    in_work.bias_col = i_train.bias_col;
    in_work.hint = i_train.hint;
    in_work.update = in_update;
    in_work.taken = i_train.taken;
  end

  // Outside the sweep every request is taken, and an update that finds the queue full is dropped
  // and counted. During the sweep the queue does not drain, so a full queue holds every request
  // there. The ready leaves out the update decision to keep i_train off the commit handshake.
  assign o_train_ready = i_rst_n && (!sweep_r || queue_ready);
  assign queue_push = i_train_valid && queue_ready && (|in_update);
  assign o_train_drop = i_train_valid && o_train_ready && !queue_ready && (|in_update);

  knp_fifo #(
      .DEPTH(PERC_QUEUE_DEPTH),
      .WIDTH(WORK_W)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(queue_push),
      .o_push_ready(queue_ready),
      .i_push_data (in_work),
      .o_pop_valid (queue_valid),
      .i_pop_ready (queue_pop),
      .o_pop_data  (queue_data),
      .o_count     (queue_count)
  );

  assign work = knp_perc_work_t'(queue_data);

  // modify: every updated bank steps in its slot's column of each table's row, table 0 upwards
  // when the branch went the hint's way
  always_comb begin
    for (int t = 0; t < PERC_TABLES; t++) begin
      work_offset[t] = t == 0 ? '0 : row_col_offset(work.idx[t], work.idx[0]);
      new_row[t] = ram_rdata[t];
      for (int b = 0; b < PERC_BANKS; b++) begin
        if (work.update[b]) begin
          if (t == 0) begin
            new_row[t][work.bias_col[b]][b] =
                weight_step(ram_rdata[t][work.bias_col[b]][b], work.taken[b] == work.hint[b]);
          end else if (t <= PATH_TABLES) begin
            new_row[t][work.col[b]^work_offset[t]][b] =
                weight_step(ram_rdata[t][work.col[b]^work_offset[t]][b], work.taken[b]);
          end else begin
            new_row[t][work.col[b]^work_offset[t]][b] =
                scaled_step(ram_rdata[t][work.col[b]^work_offset[t]][b], work.taken[b]);
          end
        end
      end
    end
  end

  // engine
  always_comb begin
    state_nxt = state_r;
    queue_pop = 1'b0;
    unique case (state_r)
      ST_READ: if (train_grant) state_nxt = ST_ROW;
      ST_ROW:  state_nxt = ST_WRITE;
      ST_WRITE: begin
        if (train_grant) begin
          state_nxt = ST_READ;
          queue_pop = 1'b1;
        end
      end
      default: state_nxt = ST_READ;
    endcase
  end

  assign train_req = queue_valid && !sweep_r && ((state_r == ST_READ) || (state_r == ST_WRITE));

  // a flush sends a half-done update back to its read, because its row data predates the sweep
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r <= ST_READ;
    end else begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_ROW) wr_row_r <= new_row;
  end

  // monitor
  assign o_mon_sweep = sweep_r;
  assign o_mon_read_valid = i_s0_valid && !sweep_r && !train_grant;
  assign o_mon_read_idx = s0_idx;

  assign o_mon_pred_valid = i_s3_valid;
  assign o_mon_pred.ptr = i_s3_ptr;
  assign o_mon_pred.idx = s3_idx_r;
  assign o_mon_pred.col = s3_col_r;
  assign o_mon_pred.bias_col = s3_bias_col_r;
  assign o_mon_pred.sums = o_s3_sum;

  assign o_mon_train_valid = i_train_valid && o_train_ready && i_train.meta.valid;
  assign o_mon_train.idx = i_train.meta.idx;
  assign o_mon_train.col = i_train.col;
  assign o_mon_train.bias_col = i_train.bias_col;
  assign o_mon_train.sums = i_train.meta.sums;
  assign o_mon_train.hint = i_train.hint;
  assign o_mon_train.exec = i_train.exec;
  assign o_mon_train.taken = i_train.taken;
  assign o_mon_train.update = in_update;

  assign o_mon_write_valid = train_grant && (state_r == ST_WRITE);
  assign o_mon_write.row = work.idx;
  assign o_mon_write.data = wr_row_r;

  a_no_lookup_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_r |-> !i_s0_valid);

  a_no_lookup_when_forced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_s0_block |-> !i_s0_valid);

  a_force_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      train_force |-> (train_grant || sweep_r));

  a_two_in_three :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) (o_s0_block && $past(
      o_s0_block
  )) |=> !o_s0_block);

  a_access_has_work :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) train_grant |-> queue_valid);

  a_row_follows_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (train_grant && state_r == ST_READ) |=> (state_r == ST_ROW));

  a_holds_only_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_train_ready |-> (sweep_r && !queue_ready));

  a_drop_only_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_train_drop |-> (!sweep_r && !queue_ready && !queue_push));

  a_train_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_train_valid && !o_train_ready) |=> (i_train_valid && $stable(
      i_train
  )));

  a_s3_was_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s3_valid |-> $past(s1_lookup_r, 2));

  // outside the margin the direction is the sign of the sum
  always_comb begin
    for (int b = 0; b < PERC_BANKS; b++) begin
      s3_outside[b] =
          $signed(MARGIN_SUM_W'($signed(o_s3_sum[b]))) > $signed(MARGIN_SUM_W'(PERC_MARGIN)) ||
          $signed(MARGIN_SUM_W'($signed(o_s3_sum[b]))) < -$signed(MARGIN_SUM_W'(PERC_MARGIN));
      s3_sign[b] = o_s3_sum[b][SUM_W-1];
    end
  end

  a_dir_outside_margin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s3_valid |-> (((o_s3_dir ^ ~s3_sign) & s3_outside) == '0));

endmodule
