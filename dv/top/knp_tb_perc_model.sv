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
    input knp_vaddr_t               i_s0_pc,
    input logic       [GHIST_W-1:0] i_s0_ghist,
    input logic       [PHIST_W-1:0] i_s0_phist,

    // l1 view of the block in s2 and the final prediction in s3
    input logic          i_s2_valid,
    input knp_ftq_ptr_t  i_s2_ptr,
    input knp_btb_meta_t i_s2_meta,
    input logic          i_s3_valid,
    input knp_ftq_ptr_t  i_s3_ptr,
    input knp_pred_t     i_s3_pred,

    // perceptron monitor
    input logic                i_mon_sweep,
    input logic                i_mon_read_valid,
    input knp_perc_idxs_t      i_mon_read_idx,
    input logic                i_mon_pred_valid,
    input knp_perc_mon_pred_t  i_mon_pred,
    input logic                i_mon_train_valid,
    input knp_perc_mon_train_t i_mon_train,
    input logic                i_mon_write_valid,
    input knp_perc_mon_write_t i_mon_write
);

  localparam int TABLES = 16;
  localparam int ENTRIES = 1024;
  localparam int BANKS = 2;
  localparam int WEIGHT_MIN = -32;
  localparam int WEIGHT_MAX = 31;
  localparam int READ_DELAY = 3;
  localparam int FLUSH_BOUND = 4;
  localparam int CTRL_SETTLE = 8;
  localparam int MAX_ERRORS = 20;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_FLUSH = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_THETA = 12'h00C;
  localparam int CTRL_PERC_EN = 2;
  localparam int FLUSH_PRED = 2;
  localparam int THETA_RESET = 'h28;

  typedef int sums_t[BANKS];

  typedef struct {
    bit             valid;
    knp_perc_idxs_t idx;
    sums_t          sums;
  } read_t;

  typedef struct {
    knp_perc_idxs_t idx;
    bit [1:0]       update;
    bit [1:0]       taken;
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
  int            predicted    [string];
  bit            sweep_seen;
  bit            s2_seen;
  knp_ftq_ptr_t  s2_seen_ptr;
  knp_btb_meta_t s2_seen_meta;
  longint        cycle;
  int            errors;

  // what was checked
  int            n_reads;
  int            n_sums;
  int            n_directions;
  int            n_requests;
  int            n_updates;
  int            n_rows;
  int            n_sweeps;
  int            n_saturated;

  function automatic void fail(string message);
    errors++;
    $display("FAIL cycle %0d: perceptron model: %s", cycle, message);
    if (errors >= MAX_ERRORS) $fatal(1, "FAIL perceptron model: too many mismatches");
  endfunction

  function automatic void clear_weights();
    foreach (weight[t, e, b]) weight[t][e][b] = 0;
  endfunction

  // index of table t, built step by step from the manual
  function automatic int index_of(int t, knp_vaddr_t pc, logic [GHIST_W-1:0] g,
                                  logic [PHIST_W-1:0] p);
    bit [9:0] fold;
    bit [9:0] idx;
    int       seg_lo;
    int       seg_w;
    fold = pc[10:1] ^ pc[20:11] ^ pc[30:21] ^ pc[40:31] ^ {3'b000, pc[47:41]};
    for (int b = 0; b < 10; b++) idx[(b+t)%10] = fold[b];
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
    for (int b = 0; b < seg_w; b++) idx[b%10] ^= g[seg_lo+b];
    if (t == 1 || t == 2) begin
      for (int b = 0; b < 4; b++) idx[6+b] ^= p[4*(t-1)+b];
    end
    return int'(idx);
  endfunction

  function automatic int sum_of(knp_perc_idxs_t idx, int bank);
    int s;
    s = 0;
    for (int t = 0; t < TABLES; t++) s += weight[t][idx[t]][bank];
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

  function automatic string key_of(knp_perc_idxs_t idx, sums_t sums);
    return $sformatf("%h_%0d_%0d", idx, sums[0], sums[1]);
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
        if (int'(i_mon_read_idx[t]) != index_of(t, i_s0_pc, i_s0_ghist, i_s0_phist)) begin
          fail($sformatf(
               "table %0d index %0d, expected %0d for pc %h",
               t,
               i_mon_read_idx[t],
               index_of(
                   t, i_s0_pc, i_s0_ghist, i_s0_phist
               ),
               i_s0_pc
               ));
        end
      end
      r.idx = i_mon_read_idx;
      for (int b = 0; b < BANKS; b++) r.sums[b] = sum_of(i_mon_read_idx, b);
    end
    for (int d = READ_DELAY; d > 0; d--) reads[d] = reads[d-1];
    reads[0] = r;
  endtask

  // sums and directions of a block in s3
  task automatic pred_check();
    read_t r;
    sums_t seen;
    if (!i_mon_pred_valid) return;
    r = reads[READ_DELAY];
    if (!r.valid || r.idx != i_mon_pred.idx) begin
      fail("prediction report without a read three cycles earlier");
      return;
    end
    for (int b = 0; b < BANKS; b++) begin
      seen[b] = as_signed(i_mon_pred.sums[b]);
      if (seen[b] != r.sums[b])
        fail($sformatf("bank %0d sum %0d, expected %0d", b, seen[b], r.sums[b]));
      n_sums++;
    end
    predicted[key_of(r.idx, r.sums)] = 1;

    // each branch in the final list takes the sign of its slot's sum, or the hint when disabled
    if (i_s3_valid && i_s3_ptr == i_mon_pred.ptr && s2_seen && s2_seen_ptr == i_s3_ptr &&
        ctrl_age >= CTRL_SETTLE) begin
      for (int i = 0; i < 2; i++) begin
        if (!i_s3_pred.br_valid[i]) continue;
        for (int s = 0; s < BANKS; s++) begin
          if (s2_seen_meta.slot_valid[s] && s2_seen_meta.slot_cfi[s] == CFI_BRANCH &&
              s2_seen_meta.slot_ofs[s] == i_s3_pred.br_ofs[i]) begin
            bit expect_taken;
            expect_taken = perc_en ? (r.sums[s] >= 0) : s2_seen_meta.slot_ctr[s][1];
            if (i_s3_pred.br_taken[i] != expect_taken)
              fail($sformatf(
                   "slot %0d branch predicted %0d with sum %0d, perceptron %s",
                   s,
                   i_s3_pred.br_taken[i],
                   r.sums[s],
                   perc_en ? "on" : "off"
                   ));
            n_directions++;
          end
        end
      end
    end
  endtask

  // the update decision of an accepted request
  task automatic train_check();
    sums_t sums;
    work_t w;
    bit [1:0] update;
    if (!i_mon_train_valid) return;
    n_requests++;
    for (int b = 0; b < BANKS; b++) sums[b] = as_signed(i_mon_train.sums[b]);
    if (!predicted.exists(key_of(i_mon_train.idx, sums)))
      fail("training request with indexes and sums that no prediction reported");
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
    if (update != 0) begin
      w.idx = i_mon_train.idx;
      w.update = update;
      w.taken = i_mon_train.taken;
      work_q.push_back(w);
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
      row = int'(w.idx[t]) / 4;
      if (int'(i_mon_write.row[t]) != row)
        fail($sformatf("table %0d wrote row %0d, expected %0d", t, i_mon_write.row[t], row));
      for (int e = 0; e < 4; e++) begin
        for (int b = 0; b < BANKS; b++) begin
          int expect_w;
          expect_w = weight[t][row*4+e][b];
          if (e == int'(w.idx[t]) % 4 && w.update[b]) begin
            if (sat_step(expect_w, w.taken[b]) == expect_w) n_saturated++;
            expect_w = sat_step(expect_w, w.taken[b]);
          end
          if (as_weight(i_mon_write.data[t][e][b]) != expect_w)
            fail($sformatf(
                 "table %0d entry %0d bank %0d wrote %0d, expected %0d",
                 t,
                 row * 4 + e,
                 b,
                 as_weight(
                     i_mon_write.data[t][e][b]
                 ),
                 expect_w
                 ));
          weight[t][row*4+e][b] = expect_w;
        end
      end
      n_rows++;
    end
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    n_reads = 0;
    n_sums = 0;
    n_directions = 0;
    n_requests = 0;
    n_updates = 0;
    n_rows = 0;
    n_sweeps = 0;
    n_saturated = 0;
  end

  always @(posedge i_clk) begin
    cycle++;
    if (!i_rst_n) begin
      clear_weights();
      theta = THETA_RESET;
      perc_en = 1;
      ctrl_age = CTRL_SETTLE;
      flush_wait = 0;
      work_q.delete();
      predicted.delete();
      foreach (reads[d]) reads[d].valid = 0;
      sweep_seen = 0;
      s2_seen = 0;
    end else begin
      // a flush or reset must start a sweep, which empties the tables
      if (i_mon_sweep && !sweep_seen) begin
        clear_weights();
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
      train_check();
      write_check();

      apb_write();
      if (ctrl_age < CTRL_SETTLE) ctrl_age++;
      s2_seen = i_s2_valid;
      s2_seen_ptr = i_s2_ptr;
      s2_seen_meta = i_s2_meta;
    end
  end

  final begin
    int min_saturated;
    $display(
        "perceptron model: %0d reads, %0d sums, %0d directions, %0d requests, %0d updates, %0d rows, %0d sweeps, %0d saturated steps checked",
        n_reads, n_sums, n_directions, n_requests, n_updates, n_rows, n_sweeps, n_saturated);
    if (work_q.size() != 0)
      $display("perceptron model: %0d updates still queued at the end", work_q.size());
    if (!$value$plusargs("min_perc_saturated=%d", min_saturated)) min_saturated = 0;
    if (n_saturated < min_saturated)
      $display("FAIL cover point saturated weight steps: %0d", n_saturated);
  end

endmodule
