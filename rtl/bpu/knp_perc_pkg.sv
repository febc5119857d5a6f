package knp_perc_pkg;

  import knp_pkg::*;

  // geometry
  localparam int unsigned PERC_TABLES = 16;
  localparam int unsigned PERC_BANKS = 2;
  localparam int unsigned PERC_ENTRIES = 1024;
  localparam int unsigned PERC_ROW_ENTRIES = 4;
  localparam int unsigned PERC_COL_W = 2;
  localparam int unsigned PERC_ROWS = PERC_ENTRIES / PERC_ROW_ENTRIES;
  localparam int unsigned PERC_IDX_W = $clog2(PERC_ROWS);
  localparam int unsigned PERC_NIBBLE_W = PERC_IDX_W / 2;

  // arithmetic
  localparam int unsigned WEIGHT_W = 6;
  localparam int unsigned HALF_SUM_W = 9;
  localparam int unsigned SUM_W = 10;
  localparam int unsigned THETA_W = 8;
  localparam int unsigned PERC_ROW_W = PERC_ROW_ENTRIES * PERC_BANKS * WEIGHT_W;
  localparam logic [WEIGHT_W-1:0] WEIGHT_MAX = {1'b0, {(WEIGHT_W - 1) {1'b1}}};
  localparam logic [WEIGHT_W-1:0] WEIGHT_MIN = {1'b1, {(WEIGHT_W - 1) {1'b0}}};

  // s3 direction and the hint weight of table 0
  localparam int unsigned MARGIN_W = 8;
  localparam int unsigned MARGIN_SUM_W = SUM_W + 1;
  localparam logic [MARGIN_W-1:0] PERC_MARGIN = 8'd8;
  localparam logic [WEIGHT_W-1:0] HINT_TRUST = 6'd8;
  localparam logic [WEIGHT_W-1:0] HINT_WEIGHT_RESET = 6'd8;

  // sweep and training
  localparam int unsigned PERC_SWEEP_CYCLES = 1024;
  localparam int unsigned PERC_SWEEP_W = $clog2(PERC_SWEEP_CYCLES);
  localparam int unsigned PERC_QUEUE_DEPTH = 4;

  // global history segments of the tables, bit 0 being the newest branch; table 0 has none.
  // Four-bit segments cover the newest 48 branches, so a correlated branch there shares its
  // table with 15 patterns; the three oldest segments are folded to four bits as well.
  localparam int unsigned SEG_LO[PERC_TABLES] = '{
      0,
      0,
      4,
      8,
      12,
      16,
      20,
      24,
      28,
      32,
      36,
      40,
      44,
      48,
      75,
      102
  };
  localparam int unsigned SEG_W[PERC_TABLES] = '{0, 4, 4, 4, 4, 4, 4, 4, 4, 4, 4, 4, 4, 27, 27, 26};

  // path history enters the history byte of tables 1 and 2, the two newest taken cfis each
  localparam int unsigned PATH_TABLES = 2;
  localparam int unsigned PATH_BITS = 4;

  // window and upper-address fields of the block start
  localparam int unsigned WINDOW_LO = 5;
  localparam int unsigned UPPER_LO = WINDOW_LO + PERC_IDX_W;
  localparam logic [PERC_NIBBLE_W-1:0] SBOX[16] = '{
      4'hc,
      4'h5,
      4'h6,
      4'hb,
      4'h9,
      4'h0,
      4'ha,
      4'hd,
      4'h3,
      4'he,
      4'hf,
      4'h8,
      4'h4,
      4'h7,
      4'h1,
      4'h2
  };

  typedef logic [PERC_IDX_W-1:0] knp_perc_idx_t;
  typedef logic [PERC_COL_W-1:0] knp_perc_col_t;
  typedef logic [PERC_NIBBLE_W-1:0] knp_perc_nibble_t;
  typedef logic [WEIGHT_W-1:0] knp_perc_weight_t;
  typedef logic [SUM_W-1:0] knp_perc_sum_t;
  typedef knp_perc_idx_t [PERC_TABLES-1:0] knp_perc_idxs_t;

  // one ram row: column outside, bank (slot) inside
  typedef knp_perc_weight_t [PERC_ROW_ENTRIES-1:0][PERC_BANKS-1:0] knp_perc_row_t;

  // what the ftq keeps per block
  typedef struct packed {
    logic                           valid;
    knp_perc_idxs_t                 idx;
    knp_perc_sum_t [PERC_BANKS-1:0] sums;
  } knp_perc_meta_t;

  // commit-time request for one block
  typedef struct packed {
    knp_perc_meta_t                 meta;
    knp_perc_col_t [PERC_BANKS-1:0] col;
    knp_perc_col_t [PERC_BANKS-1:0] bias_col;
    logic [PERC_BANKS-1:0]          hint;
    logic [PERC_BANKS-1:0]          exec;
    logic [PERC_BANKS-1:0]          taken;
  } knp_perc_train_t;

  // queued read-modify-write
  typedef struct packed {
    knp_perc_idxs_t                 idx;
    knp_perc_col_t [PERC_BANKS-1:0] col;
    knp_perc_col_t [PERC_BANKS-1:0] bias_col;
    logic [PERC_BANKS-1:0]          hint;
    logic [PERC_BANKS-1:0]          update;
    logic [PERC_BANKS-1:0]          taken;
  } knp_perc_work_t;

  // monitor: sums in s3
  typedef struct packed {
    knp_ftq_ptr_t                   ptr;
    knp_perc_idxs_t                 idx;
    knp_perc_col_t [PERC_BANKS-1:0] col;
    knp_perc_col_t [PERC_BANKS-1:0] bias_col;
    knp_perc_sum_t [PERC_BANKS-1:0] sums;
  } knp_perc_mon_pred_t;

  // monitor: request accepted at commit
  typedef struct packed {
    knp_perc_idxs_t                 idx;
    knp_perc_col_t [PERC_BANKS-1:0] col;
    knp_perc_col_t [PERC_BANKS-1:0] bias_col;
    knp_perc_sum_t [PERC_BANKS-1:0] sums;
    logic [PERC_BANKS-1:0]          hint;
    logic [PERC_BANKS-1:0]          exec;
    logic [PERC_BANKS-1:0]          taken;
    logic [PERC_BANKS-1:0]          update;
  } knp_perc_mon_train_t;

  // monitor: one training write, a row in every table
  typedef struct packed {
    knp_perc_idxs_t                  row;
    knp_perc_row_t [PERC_TABLES-1:0] data;
  } knp_perc_mon_write_t;

  // the hash helpers read only some bits of the address and histories
  /* verilator lint_off UNUSEDSIGNAL */

  // start bits above the 8 kib region folded to a byte for the s-boxes
  function automatic knp_perc_idx_t upper_fold(knp_vaddr_t pc);
    knp_perc_idx_t fold;
    fold = '0;
    for (int unsigned b = UPPER_LO; b < VA_W; b++) fold[(b-UPPER_LO)%PERC_IDX_W] ^= pc[b];
    return fold;
  endfunction

  // shared by every table
  function automatic knp_perc_idx_t address_byte(knp_vaddr_t pc);
    knp_perc_idx_t fold;
    fold = upper_fold(pc);
    return pc[UPPER_LO-1:WINDOW_LO] ^ {SBOX[fold[7:4]], SBOX[fold[3:0]]};
  endfunction

  // segment folded to a nibble, then spread over the byte with the path bits
  function automatic knp_perc_idx_t history_byte(int unsigned t, logic [GHIST_W-1:0] ghist,
                                                 logic [PHIST_W-1:0] phist);
    knp_perc_nibble_t segment;
    knp_perc_nibble_t path;
    if (t == 0) return '0;
    segment = '0;
    for (int unsigned b = 0; b < SEG_W[t]; b++) segment[b%PERC_NIBBLE_W] ^= ghist[SEG_LO[t]+b];
    path = '0;
    if (t <= PATH_TABLES) path = phist[(t-1)*PATH_BITS+:PATH_BITS];
    return {{segment[PERC_NIBBLE_W-2:0], segment[PERC_NIBBLE_W-1]} ^ path, segment};
  endfunction

  function automatic knp_perc_idxs_t perc_rows(knp_vaddr_t pc, logic [GHIST_W-1:0] ghist,
                                               logic [PHIST_W-1:0] phist);
    knp_perc_idxs_t idxs;
    knp_perc_idx_t  address;
    address = address_byte(pc);
    for (int unsigned t = 0; t < PERC_TABLES; t++) begin
      idxs[t] = address ^ history_byte(t, ghist, phist);
    end
    return idxs;
  endfunction

  // column offset of tables 1 to 15, two bits of the segment nibble
  function automatic knp_perc_col_t perc_col_offset(knp_perc_nibble_t segment);
    return {segment[PERC_NIBBLE_W-1], segment[0]};
  endfunction

  // The low nibble of a history byte is the segment nibble and table 0 has none, so the segment
  // is recovered from the stored rows, which spares the ftq a copy of the history.
  function automatic knp_perc_col_t row_col_offset(knp_perc_idx_t row, knp_perc_idx_t bias_row);
    knp_perc_idx_t history;
    history = row ^ bias_row;
    return perc_col_offset(history[PERC_NIBBLE_W-1:0]);
  endfunction

  // 16-byte step of a slot's branch from the start window, from start bits 4:1
  function automatic knp_perc_col_t perc_col(logic [3:0] start_parcel, knp_ofs_t ofs);
    knp_ofs_t parcel;
    parcel = knp_ofs_t'(start_parcel) + ofs;
    return parcel[OFS_W-1:OFS_W-PERC_COL_W];
  endfunction

  // the bias table also takes the 4-byte step, having no history to part close branches
  function automatic knp_perc_col_t perc_bias_col(logic [3:0] start_parcel, knp_ofs_t ofs);
    knp_ofs_t parcel;
    parcel = knp_ofs_t'(start_parcel) + ofs;
    return parcel[OFS_W-1:OFS_W-PERC_COL_W] ^ parcel[PERC_COL_W:1];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // sat(w + t): a sign change towards the step is an overflow and keeps the old weight
  function automatic knp_perc_weight_t weight_step(knp_perc_weight_t w, logic taken);
    knp_perc_weight_t next;
    next = taken ? w + 1'b1 : w - 1'b1;
    if (taken && !w[WEIGHT_W-1] && next[WEIGHT_W-1]) return w;
    if (!taken && w[WEIGHT_W-1] && !next[WEIGHT_W-1]) return w;
    return next;
  endfunction

  // A weight of tables 3 to 15 moves by 1 + |w| / 2 towards the outcome and saturates. The step of
  // a weight that is not zero is never larger than |w|, so a step against its sign never passes zero.
  function automatic knp_perc_weight_t scaled_step(knp_perc_weight_t w, logic taken);
    logic [WEIGHT_W-1:0] magnitude;
    logic [  WEIGHT_W:0] step;
    logic [  WEIGHT_W:0] next;
    magnitude = w[WEIGHT_W-1] ? -w : w;
    step = (WEIGHT_W + 1)'(magnitude >> 1) + 1'b1;
    next = taken ? {w[WEIGHT_W-1], w} + step : {w[WEIGHT_W-1], w} - step;
    if (next[WEIGHT_W] != next[WEIGHT_W-1]) return next[WEIGHT_W] ? WEIGHT_MIN : WEIGHT_MAX;
    return next[WEIGHT_W-1:0];
  endfunction

  // |sum| <= theta, with -512 kept as 512
  function automatic logic low_confidence(knp_perc_sum_t sum, logic [THETA_W-1:0] theta);
    logic [SUM_W:0] magnitude;
    magnitude = sum[SUM_W-1] ? (SUM_W + 1)'(-$signed({sum[SUM_W-1], sum})) : {1'b0, sum};
    return magnitude <= (SUM_W + 1)'(theta);
  endfunction

  // the l1 entry of a block as s2 and s3 see it, directions left open
  typedef struct packed {
    knp_ofs_t                         fall_end;
    logic [PERC_BANKS-1:0]            live;
    logic [PERC_BANKS-1:0]            branch;
    logic [PERC_BANKS-1:0]            hint;
    logic [PERC_BANKS-1:0][OFS_W-1:0] ofs;
    knp_cfi_e [PERC_BANKS-1:0]        cfi;
    knp_vaddr_t [PERC_BANKS-1:0]      target;
  } knp_slot_view_t;

  // block prediction from the slots and a direction per conditional branch; the hint is not read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic knp_pred_t slot_pred(knp_slot_view_t v, logic [PERC_BANKS-1:0] dir);
    knp_pred_t p;
    logic [PERC_BANKS-1:0] taken;
    taken = v.live & (~v.branch | dir);
    p = '0;
    p.end_ofs = v.fall_end;
    p.cfi = CFI_NONE;
    if (v.live[0] && v.branch[0]) begin
      p.br_valid[0] = 1'b1;
      p.br_ofs[0]   = v.ofs[0];
      p.br_taken[0] = taken[0];
    end
    if (taken[0]) begin
      p.taken   = 1'b1;
      p.end_ofs = v.ofs[0];
      p.cfi     = v.cfi[0];
      p.target  = v.target[0];
    end else begin
      if (v.live[1] && v.branch[1]) begin
        if (p.br_valid[0]) begin
          p.br_valid[1] = 1'b1;
          p.br_ofs[1]   = v.ofs[1];
          p.br_taken[1] = taken[1];
        end else begin
          p.br_valid[0] = 1'b1;
          p.br_ofs[0]   = v.ofs[1];
          p.br_taken[0] = taken[1];
        end
      end
      if (taken[1]) begin
        p.taken   = 1'b1;
        p.end_ofs = v.ofs[1];
        p.cfi     = v.cfi[1];
        p.target  = v.target[1];
      end
    end
    return p;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
