module knp_tb_perc_model
  import knp_pkg::*;
  import knp_perc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // apb port of the design
    input logic                  i_psel,
    input logic                  i_penable,
    input logic                  i_pwrite,
    input logic [APB_ADDR_W-1:0] i_paddr,
    input logic [APB_DATA_W-1:0] i_pwdata,

    // lookup inputs of the perceptron
    input knp_vaddr_t                             i_s0_pc,
    input logic       [   GHIST_W-1:0]            i_s0_ghist,
    input logic       [   PHIST_W-1:0]            i_s0_phist,
    input logic       [PERC_BANKS-1:0][OFS_W-1:0] i_s2_ofs,
    input logic       [PERC_BANKS-1:0]            i_s2_hint,

    // l1 view of the block in s2 and the final prediction in s3
    input logic          i_s2_valid,
    input knp_ftq_ptr_t  i_s2_ptr,
    input knp_btb_meta_t i_s2_meta,
    input logic          i_s3_valid,
    input knp_ftq_ptr_t  i_s3_ptr,
    input knp_pred_t     i_s3_pred,

    // training request port of the perceptron
    input logic            i_train_valid,
    input logic            i_train_ready,
    input knp_perc_train_t i_train,
    input logic            i_train_drop,

    // perceptron monitor
    input logic                i_mon_sweep,
    input logic                i_mon_read_valid,
    input knp_perc_idxs_t      i_mon_read_idx,
    input logic                i_mon_pred_valid,
    input knp_perc_mon_pred_t  i_mon_pred,
    input logic                i_mon_train_valid,
    input knp_perc_mon_train_t i_mon_train,
    input logic                i_mon_write_valid,
    input knp_perc_mon_write_t i_mon_write,

    // predecode override and back-end redirect
    input logic             i_pd_valid,
    input knp_pd_redirect_t i_pd,
    input logic             i_redirect_valid,
    input knp_redirect_t    i_redirect
);

  localparam int TABLES = 16;
  localparam int ROWS = 256;
  localparam int COLUMNS = 4;
  localparam int ENTRIES = ROWS * COLUMNS;
  localparam int BANKS = 2;
  localparam int WEIGHT_MIN = -32;
  localparam int WEIGHT_MAX = 31;
  // tables 0 to 2 step by one
  localparam int LINEAR_TABLES = 2;
  localparam int READ_DELAY = 3;
  localparam int QUEUE_DEPTH = 4;
  localparam int FLUSH_BOUND = 4;
  localparam int CTRL_SETTLE = 8;
  localparam int MAX_ERRORS = 20;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_FLUSH = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_THETA = 12'h00C;
  localparam int CTRL_PERC_EN = 2;
  localparam int FLUSH_PRED = 2;
  localparam int THETA_RESET = 12;
  localparam int MARGIN = 8;
  localparam int HINT_TRUST = 8;
  localparam int HINT_WEIGHT_RESET = 8;
  localparam logic [3:0] SBOX[16] = '{
      4'hC,
      4'h5,
      4'h6,
      4'hB,
      4'h9,
      4'h0,
      4'hA,
      4'hD,
      4'h3,
      4'hE,
      4'hF,
      4'h8,
      4'h4,
      4'h7,
      4'h1,
      4'h2
  };

  typedef int sums_t[BANKS];
  typedef int col_offsets_t[TABLES];

  // columns of both slots, the bias column for table 0 and the branch column for the others, the
  // column offset of each table, and the hint that signs the table-0 weight
  typedef struct {
    int           branch[BANKS];
    int           bias[BANKS];
    col_offsets_t offset;
    bit           hint[BANKS];
  } cols_t;

  typedef knp_vaddr_t branches_t[BANKS];
  typedef logic [BANKS-1:0][OFS_W-1:0] offsets_t;
  typedef logic [BANKS-1:0] hints_t;

  // last writer of an entry as a lookup found it
  typedef struct {
    bit other;
    int since;
  } seen_t;

  // a lookup with the sum of tables 1 to 15 and the table-0 weight of every column, since the
  // columns are chosen in s2
  typedef struct {
    bit                 valid;
    knp_perc_idxs_t     idx;
    col_offsets_t       offset;
    int                 sums[COLUMNS][BANKS];
    int                 bias[COLUMNS][BANKS];
    knp_vaddr_t         pc;
    logic [GHIST_W-1:0] ghist;
    logic [PHIST_W-1:0] phist;
    seen_t              seen[TABLES][COLUMNS][BANKS];
  } read_t;

  // branch of each slot (address of its last parcel) and histories of a predicted block
  typedef struct {
    branches_t          branch;
    logic [GHIST_W-1:0] ghist;
    logic [PHIST_W-1:0] phist;
    seen_t              seen[TABLES];
  } block_t;

  typedef struct {
    knp_perc_idxs_t     idx;
    cols_t              col;
    bit [1:0]           update;
    bit [1:0]           taken;
    branches_t          branch;
    logic [GHIST_W-1:0] ghist;
    logic [PHIST_W-1:0] phist;
  } work_t;

  // own copy of every weight
  int            weight       [      TABLES] [ENTRIES][BANKS];

  // register state seen on apb
  int            theta;
  bit            perc_en;
  int            ctrl_age;
  int            flush_wait;

  read_t         reads        [READ_DELAY+1];
  work_t         work_q       [           $];
  col_offsets_t  predicted    [string];
  bit            sweep_seen;
  bit            s2_seen;
  knp_ftq_ptr_t  s2_seen_ptr;
  knp_btb_meta_t s2_seen_meta;
  offsets_t      s2_seen_ofs;
  hints_t        s2_seen_hint;
  longint        cycle;
  int            errors;

  // what was checked
  int            n_reads;
  int            n_sums;
  int            n_directions;
  int            n_requests;
  int            n_held;
  int            n_dropped;
  int            n_updates;
  int            n_rows;
  int            n_sweeps;
  int            n_saturated;

  // histories before each entry's block and its final prediction, for the restore check
  typedef struct {
    knp_ftq_ptr_t       ptr;
    knp_vaddr_t         start;
    logic [GHIST_W-1:0] ghist;
    logic [PHIST_W-1:0] phist;
  } ckpt_t;

  localparam int RESTORE_WAIT = 8;

  ckpt_t                      ckpt          [FTQ_DEPTH];
  bit                         ckpt_valid    [FTQ_DEPTH];
  bit                         ckpt_chained  [FTQ_DEPTH];
  knp_pred_t                  final_pred    [FTQ_DEPTH];
  knp_ftq_ptr_t               final_ptr     [FTQ_DEPTH];
  bit                         final_valid   [FTQ_DEPTH];
  bit                         restore_due;
  bit                         restore_chain;
  longint                     restore_at;
  knp_vaddr_t                 restore_pc;
  string                      restore_note;
  logic         [GHIST_W-1:0] restore_ghist;
  logic         [PHIST_W-1:0] restore_phist;
  int                         n_restores;
  int                         n_unchecked;
  int                         n_chained;

  // histories expected before the first block after a redirect
  bit                         first_due;
  ckpt_t                      first_ckpt;

  // aliasing of the branch named by +copy_pc, per table
  bit                         copy_on;
  knp_vaddr_t                 copy_pc;
  int                         copy_warm;
  int                         copy_unknown;
  block_t                     blocks        [string];
  knp_vaddr_t                 owner         [   TABLES] [ENTRIES] [BANKS];
  int                         foreign       [   TABLES] [ENTRIES] [BANKS];
  bit                         contexts      [int]       [string];
  bit                         copy_entries  [   TABLES] [int];
  int                         copy_lookups  [        2];
  int                         copy_other    [   TABLES] [      2];
  longint                     copy_since    [   TABLES] [      2];

  function automatic void fail(string message);
    errors++;
    $display("FAIL cycle %0d: perceptron model: %s", cycle, message);
    if (errors >= MAX_ERRORS) $fatal(1, "FAIL perceptron model: too many mismatches");
  endfunction

  function automatic void clear_weights();
    foreach (weight[t, e, b]) weight[t][e][b] = t == 0 ? HINT_WEIGHT_RESET : 0;
  endfunction

  // global-history segment of table t
  function automatic void segment_of(int t, output int seg_lo, output int seg_w);
    seg_w  = 0;
    seg_lo = 0;
    if (t >= 1 && t <= 12) begin
      seg_w  = 4;
      seg_lo = 4 * (t - 1);
    end else if (t == 13) begin
      seg_w  = 27;
      seg_lo = 48;
    end else if (t == 14) begin
      seg_w  = 27;
      seg_lo = 75;
    end else if (t == 15) begin
      seg_w  = 26;
      seg_lo = 102;
    end
  endfunction

  // row index of table t, built step by step from the manual
  function automatic int row_of(int t, knp_vaddr_t pc, logic [GHIST_W-1:0] g,
                                logic [PHIST_W-1:0] p);
    bit [7:0] upper;
    bit [7:0] address;
    bit [7:0] history;
    bit [3:0] seg;
    bit [3:0] path;
    int       seg_lo;
    int       seg_w;
    upper = {5'b0, pc[47:45]};
    for (int lo = 13; lo <= 37; lo += 8) upper ^= pc[lo+:8];
    address = pc[12:5] ^ {SBOX[upper[7:4]], SBOX[upper[3:0]]};
    history = '0;
    if (t != 0) begin
      seg  = '0;
      path = '0;
      segment_of(t, seg_lo, seg_w);
      for (int b = 0; b < seg_w; b++) seg[b%4] ^= g[seg_lo+b];
      if (t == 1 || t == 2) path = p[4*(t-1)+:4];
      history = {{seg[2:0], seg[3]} ^ path, seg};
    end
    return int'(address ^ history);
  endfunction

  // column offset of every table: bits 3 and 0 of its segment nibble, none in table 0
  function automatic col_offsets_t offsets_of(logic [GHIST_W-1:0] g);
    col_offsets_t off;
    for (int t = 0; t < TABLES; t++) begin
      bit [3:0] seg;
      int       seg_lo;
      int       seg_w;
      seg = '0;
      segment_of(t, seg_lo, seg_w);
      for (int b = 0; b < seg_w; b++) seg[b%4] ^= g[seg_lo+b];
      off[t] = t == 0 ? 0 : int'({seg[3], seg[0]});
    end
    return off;
  endfunction

  // columns of a slot: the 16-byte step of its last parcel from the start's window, and for the
  // bias table that step XORed with the 4-byte step within it
  function automatic void columns_of(knp_vaddr_t pc, logic [OFS_W-1:0] ofs, output int branch,
                                     output int bias);
    bit [4:0] position;
    position = 5'(pc[4:1]) + 5'(ofs);
    branch = int'(position[4:3]);
    bias = int'(position[4:3] ^ position[2:1]);
  endfunction

  function automatic int column_in(int t, cols_t col, int bank);
    return t == 0 ? col.bias[bank] : col.branch[bank] ^ col.offset[t];
  endfunction

  // the history bits that enter the index of table t, unfolded
  function automatic string pattern_of(int t, logic [GHIST_W-1:0] g, logic [PHIST_W-1:0] p);
    bit [GHIST_W-1:0] seg;
    bit [PHIST_W-1:0] path;
    int               seg_lo;
    int               seg_w;
    segment_of(t, seg_lo, seg_w);
    seg  = '0;
    path = '0;
    for (int b = 0; b < seg_w; b++) seg[b] = g[seg_lo+b];
    if (t == 1 || t == 2) begin
      for (int b = 0; b < 4; b++) path[b] = p[4*(t-1)+b];
    end
    return $sformatf("%h_%h", seg, path);
  endfunction

  function automatic bit is_copy(knp_vaddr_t branch);
    return copy_on && (branch == copy_pc || branch == copy_pc + 2);
  endfunction

  function automatic void clear_owners();
    foreach (owner[t, e, b]) begin
      owner[t][e][b]   = '0;
      foreign[t][e][b] = 0;
    end
  endfunction

  // sum of tables 1 to 15 for one branch column
  function automatic int sum_of(knp_perc_idxs_t idx, col_offsets_t off, int col, int bank);
    int s;
    s = 0;
    for (int t = 1; t < TABLES; t++) s += weight[t][int'(idx[t])*COLUMNS+(col^off[t])][bank];
    return s;
  endfunction

  function automatic int as_signed(logic [9:0] v);
    return v[9] ? int'(v) - 1024 : int'(v);
  endfunction

  function automatic int as_weight(logic [5:0] v);
    return v[5] ? int'(v) - 64 : int'(v);
  endfunction

  function automatic int sat_step(int w, bit taken);
    int n;
    n = taken ? w + 1 : w - 1;
    if (n > WEIGHT_MAX) n = WEIGHT_MAX;
    if (n < WEIGHT_MIN) n = WEIGHT_MIN;
    return n;
  endfunction

  // tables 3 to 15: a step of 1 + |w| / 2 (rounded down) towards the outcome, saturated
  function automatic int scaled_step(int w, bit taken);
    int n;
    n = taken ? w + 1 + (w < 0 ? -w : w) / 2 : w - 1 - (w < 0 ? -w : w) / 2;
    if (n > WEIGHT_MAX) n = WEIGHT_MAX;
    if (n < WEIGHT_MIN) n = WEIGHT_MIN;
    return n;
  endfunction

  function automatic string key_of(knp_perc_idxs_t idx, cols_t col, sums_t sums);
    return $sformatf(
        "%h_%0d_%0d_%0d_%0d_%0d_%0d_%0d_%0d",
        idx,
        col.branch[0],
        col.branch[1],
        col.bias[0],
        col.bias[1],
        col.hint[0],
        col.hint[1],
        sums[0],
        sums[1]
    );
  endfunction

  // registers as written on apb, applied after this cycle's checks
  task automatic apb_write();
    if (i_psel && i_penable && i_pwrite) begin
      if (i_paddr == ADDR_THETA) theta = int'(i_pwdata[7:0]);
      if (i_paddr == ADDR_CTRL) begin
        perc_en  = i_pwdata[CTRL_PERC_EN];
        ctrl_age = 0;
      end
      // a flush during a sweep finds the tables empty already
      if (i_paddr == ADDR_FLUSH && i_pwdata[FLUSH_PRED] && !i_mon_sweep && flush_wait < 0)
        flush_wait = 0;
    end
  endtask

  // the sums of a lookup, from the weights as they stand in its read cycle
  task automatic read_check();
    read_t r;
    r.valid = i_mon_read_valid;
    if (i_mon_read_valid) begin
      n_reads++;
      if (i_mon_sweep) fail("lookup during a sweep");
      for (int t = 0; t < TABLES; t++) begin
        if (int'(i_mon_read_idx[t]) != row_of(t, i_s0_pc, i_s0_ghist, i_s0_phist)) begin
          fail($sformatf(
               "table %0d index %0d, expected %0d for pc %h",
               t,
               i_mon_read_idx[t],
               row_of(
                   t, i_s0_pc, i_s0_ghist, i_s0_phist
               ),
               i_s0_pc
               ));
        end
      end
      r.idx = i_mon_read_idx;
      r.offset = offsets_of(i_s0_ghist);
      for (int c = 0; c < COLUMNS; c++) begin
        for (int b = 0; b < BANKS; b++) begin
          r.sums[c][b] = sum_of(i_mon_read_idx, r.offset, c, b);
          r.bias[c][b] = weight[0][int'(i_mon_read_idx[0])*COLUMNS+c][b];
        end
      end
      r.pc    = i_s0_pc;
      r.ghist = i_s0_ghist;
      r.phist = i_s0_phist;
      if (copy_on) begin
        foreach (r.seen[t, c, b]) begin
          knp_vaddr_t last;
          int         e;
          e = int'(i_mon_read_idx[t]) * COLUMNS + (t == 0 ? c : c ^ r.offset[t]);
          last = owner[t][e][b];
          r.seen[t][c][b].other = last != '0 && !is_copy(last);
          r.seen[t][c][b].since = foreign[t][e][b];
        end
      end
    end
    for (int d = READ_DELAY; d > 0; d--) reads[d] = reads[d-1];
    reads[0] = r;
  endtask

  // slots of the block in s3, and the last writers that a copy branch slot saw at the read
  task automatic copy_lookup(read_t r, cols_t col);
    block_t blk;
    if (!(s2_seen && s2_seen_ptr == i_mon_pred.ptr)) return;
    blk.ghist = r.ghist;
    blk.phist = r.phist;
    for (int s = 0; s < BANKS; s++) begin
      blk.branch[s] = '0;
      if (s2_seen_meta.slot_valid[s] && s2_seen_meta.slot_cfi[s] == CFI_BRANCH)
        blk.branch[s] = r.pc + knp_vaddr_t'(2 * int'(s2_seen_meta.slot_ofs[s]));
      if (is_copy(blk.branch[s])) begin
        for (int t = 0; t < TABLES; t++)
        blk.seen[t] = r.seen[t][t==0?col.bias[s] : col.branch[s]][s];
      end
    end
    blocks[key_of(r.idx, col, sums_at(r, col))] = blk;
  endtask

  // a committed execution of the copy branch, counted with what its lookup saw
  task automatic copy_commit(block_t blk, int s, cols_t col);
    bit late;
    copy_lookups[0]++;
    late = copy_lookups[0] > copy_warm;
    if (late) copy_lookups[1]++;
    for (int t = 0; t < TABLES; t++) begin
      copy_entries[t][(int'(i_mon_train.idx[t])*COLUMNS+column_in(t, col, s))*BANKS+s] = 1;
      if (blk.seen[t].other) begin
        copy_other[t][0]++;
        if (late) copy_other[t][1]++;
      end
      copy_since[t][0] += blk.seen[t].since;
      if (late) copy_since[t][1] += blk.seen[t].since;
    end
  endtask

  function automatic sums_t sums_at(read_t r, cols_t col);
    sums_t sums;
    for (int b = 0; b < BANKS; b++) begin
      sums[b] = r.sums[col.branch[b]][b] +
          (col.hint[b] ? r.bias[col.bias[b]][b] : -r.bias[col.bias[b]][b]);
    end
    return sums;
  endfunction

  // columns, sums and directions of a block in s3
  task automatic pred_check();
    read_t r;
    cols_t col;
    sums_t expect_sums;
    sums_t seen;
    if (!i_mon_pred_valid) return;
    r = reads[READ_DELAY];
    if (!r.valid || r.idx != i_mon_pred.idx) begin
      fail("prediction report without a read three cycles earlier");
      return;
    end

    // the columns come from the offsets of the block's s2 cycle, which are the l1 meta's
    if (s2_seen && s2_seen_ptr == i_mon_pred.ptr && s2_seen_meta.slot_ofs != s2_seen_ofs)
      fail($sformatf(
           "s2 offsets %h of the perceptron differ from the l1 meta's %h",
           s2_seen_ofs,
           s2_seen_meta.slot_ofs
           ));
    if (s2_seen && s2_seen_ptr == i_mon_pred.ptr &&
        s2_seen_hint != {s2_seen_meta.slot_ctr[1][1], s2_seen_meta.slot_ctr[0][1]})
      fail($sformatf(
           "s2 hints %b of the perceptron differ from the l1 meta's counters %h",
           s2_seen_hint,
           s2_seen_meta.slot_ctr
           ));
    col.offset = r.offset;
    for (int b = 0; b < BANKS; b++) begin
      columns_of(r.pc, s2_seen_ofs[b], col.branch[b], col.bias[b]);
      col.hint[b] = s2_seen_hint[b];
      if (int'(i_mon_pred.col[b]) != col.branch[b])
        fail($sformatf("bank %0d column %0d, expected %0d", b, i_mon_pred.col[b], col.branch[b]));
      if (int'(i_mon_pred.bias_col[b]) != col.bias[b])
        fail($sformatf(
             "bank %0d bias column %0d, expected %0d", b, i_mon_pred.bias_col[b], col.bias[b]));
    end
    expect_sums = sums_at(r, col);
    for (int b = 0; b < BANKS; b++) begin
      seen[b] = as_signed(i_mon_pred.sums[b]);
      if (seen[b] != expect_sums[b])
        fail($sformatf("bank %0d sum %0d, expected %0d", b, seen[b], expect_sums[b]));
      n_sums++;
    end
    predicted[key_of(r.idx, col, expect_sums)] = r.offset;
    ckpt[int'(i_mon_pred.ptr[FTQ_IDX_W-1:0])] = '{i_mon_pred.ptr, r.pc, r.ghist, r.phist};
    ckpt_valid[int'(i_mon_pred.ptr[FTQ_IDX_W-1:0])] = 1;
    ckpt_chained[int'(i_mon_pred.ptr[FTQ_IDX_W-1:0])] = 0;
    if (copy_on) copy_lookup(r, col);

    // each branch in the final list takes the sign of a sum past the margin, and within it the
    // hint where the table-0 weight trusts it and the sign elsewhere
    if (i_s3_valid && i_s3_ptr == i_mon_pred.ptr && s2_seen && s2_seen_ptr == i_s3_ptr &&
        ctrl_age >= CTRL_SETTLE) begin
      for (int i = 0; i < 2; i++) begin
        if (!i_s3_pred.br_valid[i]) continue;
        for (int s = 0; s < BANKS; s++) begin
          if (s2_seen_meta.slot_valid[s] && s2_seen_meta.slot_cfi[s] == CFI_BRANCH &&
              s2_seen_meta.slot_ofs[s] == i_s3_pred.br_ofs[i]) begin
            bit expect_taken;
            expect_taken = s2_seen_meta.slot_ctr[s][1];
            if (perc_en && r.bias[col.bias[s]][s] < HINT_TRUST) expect_taken = expect_sums[s] >= 0;
            if (perc_en && expect_sums[s] > MARGIN) expect_taken = 1;
            if (perc_en && expect_sums[s] < -MARGIN) expect_taken = 0;
            if (i_s3_pred.br_taken[i] != expect_taken)
              fail($sformatf(
                   "slot %0d branch predicted %0d with sum %0d, perceptron %s",
                   s,
                   i_s3_pred.br_taken[i],
                   expect_sums[s],
                   perc_en ? "on" : "off"
                   ));
            n_directions++;
          end
        end
      end
    end
  endtask

  // A redirect restores the named entry's histories and applies its cut prediction: one global
  // bit for each listed branch before the named instruction, its own bit when it is a kept
  // conditional branch and the list has room, and its path bits when it is kept and taken. The
  // first lookup after the redirect must be at the target with those histories.
  task automatic restore_check();
    int idx;
    int listed;
    knp_pred_t pred;
    logic [GHIST_W-1:0] g;
    logic [PHIST_W-1:0] p;
    knp_vaddr_t ends;
    if (i_redirect_valid) begin
      if (restore_due) n_unchecked++;
      restore_due = 0;
      first_due = 0;
      idx = int'(i_redirect.ftq_idx);
      if (ckpt_valid[idx] && final_valid[idx] && ckpt[idx].ptr == final_ptr[idx]) begin
        pred = final_pred[idx];
        g = ckpt[idx].ghist;
        p = ckpt[idx].phist;
        listed = 0;
        for (int i = 0; i < 2; i++) begin
          if (pred.br_valid[i] && pred.br_ofs[i] < i_redirect.ofs) begin
            g = {g[GHIST_W-2:0], pred.br_taken[i]};
            listed++;
          end
        end
        if (i_redirect.keep && i_redirect.cfi == CFI_BRANCH && listed < 2)
          g = {g[GHIST_W-2:0], i_redirect.taken};
        if (i_redirect.keep && i_redirect.taken) begin
          ends = ckpt[idx].start + knp_vaddr_t'(2 * int'(i_redirect.ofs));
          p = {p[PHIST_W-3:0], ends[2:1]};
        end
        restore_due = 1;
        restore_chain = ckpt_chained[idx];
        restore_note = $sformatf(
            "cause %0d keep %0d cfi %0d taken %0d idx %0d ofs %0d, final end %0d taken %0d list %b ofs %0d %0d taken %b",
            i_redirect.cause,
            i_redirect.keep,
            i_redirect.cfi,
            i_redirect.taken,
            idx,
            i_redirect.ofs,
            pred.end_ofs,
            pred.taken,
            pred.br_valid,
            pred.br_ofs[0],
            pred.br_ofs[1],
            pred.br_taken
        );
        restore_at = cycle;
        restore_pc = i_redirect.target[VA_W-1:0];
        restore_ghist = g;
        restore_phist = p;
        first_due = 1;
        first_ckpt = '{knp_ftq_ptr_t'(ckpt[idx].ptr + 1'b1), restore_pc, g, p};
      end else begin
        n_unchecked++;
      end
    end
    if (!restore_due) return;
    if (i_mon_read_valid && i_s0_pc == restore_pc) begin
      restore_due = 0;
      n_restores++;
      if (restore_chain) n_chained++;
      if (i_s0_ghist != restore_ghist || i_s0_phist != restore_phist)
        fail($sformatf(
             "histories after the redirect to %h (%s) are %h %h, expected %h %h",
             restore_pc,
             restore_note,
             i_s0_ghist,
             i_s0_phist,
             restore_ghist,
             restore_phist
             ));
    end else if (i_mon_read_valid || cycle - restore_at > RESTORE_WAIT) begin
      restore_due = 0;
      n_unchecked++;
    end
  endtask

  // A block without a lookup of its own (an unrepresentable start, or the perceptron not ready)
  // shows no histories. The first block after a redirect takes the restored ones, and any other
  // leaves its entry unchecked.
  task automatic final_update();
    int idx;
    if (i_s3_valid) begin
      idx = int'(i_s3_ptr[FTQ_IDX_W-1:0]);
      final_pred[idx] = i_s3_pred;
      final_ptr[idx] = i_s3_ptr;
      final_valid[idx] = 1;
      if (!(i_mon_pred_valid && i_mon_pred.ptr == i_s3_ptr)) begin
        ckpt_valid[idx]   = first_due && first_ckpt.ptr == i_s3_ptr;
        ckpt_chained[idx] = 1;
        if (ckpt_valid[idx]) ckpt[idx] = first_ckpt;
      end
      if (first_ckpt.ptr == i_s3_ptr) first_due = 0;
    end

    // an override at predecode replaces the final prediction and restarts elsewhere
    if (i_pd_valid) begin
      idx = int'(i_pd.ptr[FTQ_IDX_W-1:0]);
      final_pred[idx] = i_pd.pred;
      final_ptr[idx] = i_pd.ptr;
      final_valid[idx] = 1;
      first_due = 0;
    end
  endtask

  function automatic int plusarg_restores();
    int wanted;
    if (!$value$plusargs("min_history_restores=%d", wanted)) wanted = 0;
    return wanted;
  endfunction

  function automatic int plusarg_no_lookup();
    int wanted;
    if (!$value$plusargs("min_history_restores_no_lookup=%d", wanted)) wanted = 0;
    return wanted;
  endfunction

  // a request may wait only during a sweep while the queue is full
  task automatic hold_check();
    bit expect_ready;
    if (!i_train_valid) return;
    expect_ready = (work_q.size() < QUEUE_DEPTH) || !i_mon_sweep;
    if (i_train_ready != expect_ready)
      fail($sformatf(
           "training ready %b, expected %b (%0d queued, sweep %b)",
           i_train_ready,
           expect_ready,
           work_q.size(),
           i_mon_sweep
           ));
    if (!i_train_ready) n_held++;
  endtask

  // the update decision of an accepted request
  task automatic train_check();
    sums_t sums;
    cols_t col;
    string key;
    work_t w;
    bit [1:0] update;
    if (!i_mon_train_valid) return;
    n_requests++;
    for (int b = 0; b < BANKS; b++) begin
      sums[b] = as_signed(i_mon_train.sums[b]);
      col.branch[b] = int'(i_mon_train.col[b]);
      col.bias[b] = int'(i_mon_train.bias_col[b]);
      col.hint[b] = i_mon_train.hint[b];
    end
    key = key_of(i_mon_train.idx, col, sums);
    if (!predicted.exists(key))
      fail("training request with indexes, columns and sums that no prediction reported");
    else col.offset = predicted[key];
    for (int s = 0; s < BANKS; s++) begin
      bit wrong;
      bit unsure;
      wrong = (sums[s] >= 0) != i_mon_train.taken[s];
      unsure = ((sums[s] < 0) ? -sums[s] : sums[s]) <= theta;
      update[s] = i_mon_train.exec[s] && (wrong || unsure);
    end
    if (i_mon_train.update != update)
      fail($sformatf(
           "update %b, expected %b (sums %0d %0d, exec %b, taken %b, theta %0d)",
           i_mon_train.update,
           update,
           sums[0],
           sums[1],
           i_mon_train.exec,
           i_mon_train.taken,
           theta
           ));
    // an update that finds the queue full is dropped
    if (i_train_drop != (update != 0 && work_q.size() >= QUEUE_DEPTH))
      fail($sformatf(
           "training drop %b with update %b and %0d queued", i_train_drop, update, work_q.size()));
    if (update != 0 && work_q.size() >= QUEUE_DEPTH) begin
      n_dropped++;
    end else if (update != 0) begin
      w.idx = i_mon_train.idx;
      w.col = col;
      w.update = update;
      w.taken = i_mon_train.taken;
      w.branch = '{default: '0};
      w.ghist = '0;
      w.phist = '0;
      if (copy_on && blocks.exists(key)) begin
        w.branch = blocks[key].branch;
        w.ghist  = blocks[key].ghist;
        w.phist  = blocks[key].phist;
      end
      work_q.push_back(w);
    end
    if (copy_on && !blocks.exists(key)) copy_unknown++;
    if (copy_on && blocks.exists(key)) begin
      block_t blk;
      blk = blocks[key];
      for (int s = 0; s < BANKS; s++) begin
        if (i_mon_train.exec[s] && is_copy(blk.branch[s])) copy_commit(blk, s, col);
      end
    end
  endtask

  // every written row against the model's row with sat(w + t) applied
  task automatic write_check();
    work_t w;
    if (!i_mon_write_valid) return;
    if (work_q.size() == 0) begin
      fail("row write without a pending update");
      return;
    end
    w = work_q.pop_front();
    n_updates++;
    for (int t = 0; t < TABLES; t++) begin
      int row;
      row = int'(w.idx[t]);
      if (int'(i_mon_write.row[t]) != row)
        fail($sformatf("table %0d wrote row %0d, expected %0d", t, i_mon_write.row[t], row));
      for (int e = 0; e < COLUMNS; e++) begin
        for (int b = 0; b < BANKS; b++) begin
          int expect_w;
          bit up;
          expect_w = weight[t][row*COLUMNS+e][b];
          up = t == 0 ? w.taken[b] == w.col.hint[b] : w.taken[b];
          if (e == column_in(t, w.col, b) && w.update[b]) begin
            if (sat_step(expect_w, up) == expect_w) n_saturated++;
            expect_w = t <= LINEAR_TABLES ? sat_step(expect_w, up) : scaled_step(expect_w, up);
          end
          if (as_weight(i_mon_write.data[t][e][b]) != expect_w)
            fail($sformatf(
                 "table %0d row %0d column %0d bank %0d wrote %0d, expected %0d",
                 t,
                 row,
                 e,
                 b,
                 as_weight(
                     i_mon_write.data[t][e][b]
                 ),
                 expect_w
                 ));
          weight[t][row*COLUMNS+e][b] = expect_w;
        end
      end
      n_rows++;
      if (copy_on) copy_write(t, row, w);
    end
  endtask

  // last writer and contexts of the entries a training write updates
  task automatic copy_write(int t, int row, work_t w);
    for (int b = 0; b < BANKS; b++) begin
      int e;
      if (!w.update[b]) continue;
      e = row * COLUMNS + column_in(t, w.col, b);
      if (is_copy(w.branch[b])) foreign[t][e][b] = 0;
      else foreign[t][e][b]++;
      // an unknown block is counted as another branch
      owner[t][e][b] = w.branch[b] != '0 ? w.branch[b] : '1;
      contexts[(t*ENTRIES+e)*BANKS+b][$sformatf("%h_%s", owner[t][e][b], pattern_of(
                                                t, w.ghist, w.phist))] = is_copy(w.branch[b]);
    end
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    n_reads = 0;
    n_sums = 0;
    n_directions = 0;
    n_requests = 0;
    n_held = 0;
    n_dropped = 0;
    n_updates = 0;
    n_rows = 0;
    n_sweeps = 0;
    n_saturated = 0;
    n_restores = 0;
    n_unchecked = 0;
    restore_due = 0;
    copy_pc = '0;
    copy_on = $value$plusargs("copy_pc=%h", copy_pc) && copy_pc != '0;
    if (!$value$plusargs("copy_warm=%d", copy_warm)) copy_warm = 0;
    copy_unknown = 0;
    copy_lookups = '{default: 0};
    foreach (copy_other[t, k]) begin
      copy_other[t][k] = 0;
      copy_since[t][k] = 0;
    end
    clear_owners();
  end

  always @(posedge i_clk) begin
    cycle++;
    if (!i_rst_n) begin
      clear_weights();
      clear_owners();
      theta = THETA_RESET;
      perc_en = 1;
      ctrl_age = CTRL_SETTLE;
      flush_wait = 0;
      work_q.delete();
      predicted.delete();
      foreach (reads[d]) reads[d].valid = 0;
      sweep_seen = 0;
      s2_seen = 0;
      restore_due = 0;
      first_due = 0;
      foreach (ckpt_valid[k]) ckpt_valid[k] = 0;
      foreach (final_valid[k]) final_valid[k] = 0;
    end else begin
      // a flush or reset must start a sweep, which empties the tables
      if (i_mon_sweep && !sweep_seen) begin
        clear_weights();
        clear_owners();
        n_sweeps++;
        flush_wait = -1;
      end
      sweep_seen = i_mon_sweep;
      if (flush_wait >= 0 && !i_mon_sweep) begin
        flush_wait++;
        if (flush_wait > FLUSH_BOUND) begin
          fail("no sweep after a predictor flush or reset");
          flush_wait = -1;
        end
      end

      read_check();
      pred_check();
      restore_check();
      final_update();
      hold_check();
      train_check();
      write_check();

      apb_write();
      if (ctrl_age < CTRL_SETTLE) ctrl_age++;
      s2_seen = i_s2_valid;
      s2_seen_ptr = i_s2_ptr;
      s2_seen_meta = i_s2_meta;
      s2_seen_ofs = i_s2_ofs;
      s2_seen_hint = i_s2_hint;
    end
  end

  // per table: lookups of the copy branch whose entry another branch wrote last, writes of other
  // branches since the copy branch last wrote it, and the contexts written into its entries
  function automatic void copy_report();
    if (copy_lookups[0] == 0) begin
      $display("perceptron aliasing: no committed execution of the branch at %h had a lookup",
               copy_pc);
      return;
    end
    $display(
        "perceptron aliasing of the branch at %h: %0d committed executions with a lookup, %0d after the first %0d, %0d requests of unknown blocks",
        copy_pc, copy_lookups[0], copy_lookups[1], copy_warm, copy_unknown);
    for (int t = 0; t < TABLES; t++) begin
      int n_copy;
      int n_other;
      n_copy  = 0;
      n_other = 0;
      foreach (copy_entries[t][entry]) begin
        int key;
        key = t * ENTRIES * BANKS + entry;
        if (!contexts.exists(key)) continue;
        foreach (contexts[key][c]) begin
          if (contexts[key][c]) n_copy++;
          else n_other++;
        end
      end
      $display(
          "perceptron aliasing table %2d: other writer last %5.1f%% (%5.1f%% after warm-up), %6.2f other writes since its own (%6.2f), %4d entries, %5d contexts (%0d own, %0d other)",
          t, percent(copy_other[t][0], copy_lookups[0]), percent(copy_other[t][1], copy_lookups[1]
          ), ratio(copy_since[t][0], copy_lookups[0]), ratio(copy_since[t][1], copy_lookups[1]),
          copy_entries[t].size(), n_copy + n_other, n_copy, n_other);
    end
  endfunction

  function automatic real percent(longint part, longint whole);
    return whole == 0 ? 0.0 : 100.0 * real'(part) / real'(whole);
  endfunction

  function automatic real ratio(longint part, longint whole);
    return whole == 0 ? 0.0 : real'(part) / real'(whole);
  endfunction

  final begin
    int min_saturated;
    $display(
        "perceptron model: %0d reads, %0d sums, %0d directions, %0d requests, %0d held cycles, %0d dropped, %0d updates, %0d rows, %0d sweeps, %0d saturated steps checked",
        n_reads, n_sums, n_directions, n_requests, n_held, n_dropped, n_updates, n_rows, n_sweeps,
        n_saturated);
    if (work_q.size() != 0)
      $display("perceptron model: %0d updates still queued at the end", work_q.size());
    $display(
        "perceptron model: histories checked at %0d redirects, %0d of them at an entry without a lookup of its own, %0d redirects without a lookup at the target or a final prediction of the entry",
        n_restores, n_chained, n_unchecked);
    if (n_restores < plusarg_restores())
      $display(
          "FAIL cover point histories checked after a redirect: %0d, at least %0d",
          n_restores,
          plusarg_restores()
      );
    if (n_chained < plusarg_no_lookup())
      $display(
          "FAIL cover point histories checked after a redirect at an entry without a lookup: %0d, at least %0d",
          n_chained,
          plusarg_no_lookup()
      );
    if (!$value$plusargs("min_perc_saturated=%d", min_saturated)) min_saturated = 0;
    if (n_saturated < min_saturated)
      $display("FAIL cover point saturated weight steps: %0d", n_saturated);
    if (copy_on) copy_report();
  end

endmodule
