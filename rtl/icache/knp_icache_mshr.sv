module knp_icache_mshr
  import knp_pkg::*;
#(
    parameter int unsigned COUNT = MSHR_COUNT,
    parameter int unsigned REQS = 2,
    parameter int unsigned LINE_W = PA_W - 6,
    parameter int unsigned SET_W = 8,
    parameter int unsigned BEAT_W = AXI_DATA_W,
    parameter int unsigned BEATS = AXI_BEATS,
    localparam int unsigned ID_W = (COUNT > 1) ? $clog2(COUNT) : 1,
    localparam int unsigned BEAT_IDX_W = (BEATS > 1) ? $clog2(BEATS) : 1,
    localparam int unsigned BYTE_IDX_W = $clog2(BEAT_W / 8),
    localparam int unsigned REQ_IDX_W = (REQS > 1) ? $clog2(REQS) : 1,
    localparam int unsigned ADDR_W = LINE_W + BEAT_IDX_W + BYTE_IDX_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // lookup and allocation
    input  logic [REQS-1:0]                 i_req_valid,
    input  logic [REQS-1:0]                 i_req_alloc,
    input  logic [REQS-1:0]                 i_req_kill,
    input  logic [REQS-1:0]                 i_req_pf,
    input  logic [REQS-1:0][    LINE_W-1:0] i_req_line,
    input  logic [REQS-1:0][     SET_W-1:0] i_req_set,
    input  logic [REQS-1:0][BEAT_IDX_W-1:0] i_req_beat,
    output logic [REQS-1:0]                 o_req_ok,
    output logic [REQS-1:0][      ID_W-1:0] o_req_id,
    output logic [REQS-1:0]                 o_req_new,
    output logic [REQS-1:0]                 o_req_done,
    output logic [REQS-1:0]                 o_req_err,

    input logic i_fence,

    // read address channel
    output logic              o_ar_valid,
    input  logic              i_ar_ready,
    output logic [ADDR_W-1:0] o_ar_addr,
    output logic [  ID_W-1:0] o_ar_id,

    // read data channel
    input  logic              i_r_valid,
    output logic              o_r_ready,
    input  logic [  ID_W-1:0] i_r_id,
    input  logic [BEAT_W-1:0] i_r_data,
    input  logic [       1:0] i_r_resp,
    input  logic              i_r_last,

    // entry freed by the last beat
    output logic            o_free_valid,
    output logic [ID_W-1:0] o_free_id,
    output logic            o_free_err,

    // completed line
    output logic                    o_done_valid,
    output logic [        ID_W-1:0] o_done_id,
    output logic                    o_done_write,
    output logic                    o_done_err,
    output logic [      LINE_W-1:0] o_done_line,
    output logic [       SET_W-1:0] o_done_set,
    output logic [BEATS*BEAT_W-1:0] o_done_data,

    output logic [       COUNT-1:0] o_busy,
    output logic                    o_pf_issued,
    output logic [$clog2(REQS)-1:0] o_pf_used,
    output logic                    o_done_pf
);

  typedef enum logic [1:0] {
    MSHR_FREE  = 2'd0,
    MSHR_ALLOC = 2'd1,
    MSHR_ADDR  = 2'd2,
    MSHR_DATA  = 2'd3
  } mshr_state_e;

  mshr_state_e [COUNT-1:0] state_r;
  mshr_state_e [COUNT-1:0] state_nxt;
  logic [COUNT-1:0] marked_r;
  logic [COUNT-1:0] marked_nxt;
  logic [COUNT-1:0] err_r;
  logic [COUNT-1:0][LINE_W-1:0] line_r;
  logic [COUNT-1:0][SET_W-1:0] set_r;
  logic [COUNT-1:0][BEAT_IDX_W-1:0] first_r;
  logic [COUNT-1:0][BEAT_IDX_W-1:0] beats_r;
  logic [COUNT-1:0][BEATS-1:0][BEAT_W-1:0] data_r;

  logic [COUNT-1:0] busy;
  logic [COUNT-1:0] live;
  logic [COUNT-1:0] leaving;
  logic [COUNT-1:0] alloc;
  logic [COUNT-1:0] alloc_pre;
  logic [COUNT-1:0] alloc_kill;
  logic [COUNT-1:0][LINE_W-1:0] alloc_line;
  logic [COUNT-1:0][SET_W-1:0] alloc_set;
  logic [COUNT-1:0][BEAT_IDX_W-1:0] alloc_beat;

  logic ar_valid_r;
  logic [ADDR_W-1:0] ar_addr_r;
  logic [ID_W-1:0] ar_id_r;
  logic ar_load;
  logic ar_direct;
  logic [COUNT-1:0] ar_pending;
  logic [ID_W-1:0] ar_pick;

  logic r_beat;
  logic r_last;
  logic last_err;
  logic [BEAT_IDX_W-1:0] r_slot;
  logic done_valid_r;
  logic [ID_W-1:0] done_id_r;
  logic done_marked_r;
  logic done_err_r;
  logic [LINE_W-1:0] done_line_r;
  logic [SET_W-1:0] done_set_r;

  function automatic logic [ID_W-1:0] first_one(logic [COUNT-1:0] v);
    logic [ID_W-1:0] idx;
    idx = '0;
    for (int i = COUNT - 1; i >= 0; i--) begin
      if (v[i]) idx = ID_W'(i);
    end
    return idx;
  endfunction

  always_comb begin
    for (int m = 0; m < COUNT; m++) begin
      busy[m] = (state_r[m] != MSHR_FREE);
      live[m] = busy[m] && !marked_r[m];
      leaving[m] = r_last && (i_r_id == ID_W'(m));
    end
  end

  // merge or allocate, in request order. An entry is free again in the cycle
  // of its last beat and can be taken in that cycle. Its line is written one
  // cycle later, so it still merges as a done line in both cycles and is
  // never fetched twice.
  //
  // Every address compare is made at once, so only single-bit terms pass from
  // one request to the next. The n-th new request of a cycle takes the n-th
  // free entry.
  logic [REQS-1:0][COUNT-1:0] req_held;
  logic [REQS-1:0] req_written;
  logic [REQS-1:0][REQS-1:0] req_same;
  logic [COUNT-1:0] free;
  logic [REQS-1:0][COUNT-1:0] free_nth;
  logic [REQS-1:0] free_nth_any;
  logic [REQS-1:0][ID_W-1:0] free_nth_id;
  logic [REQS-1:0][REQ_IDX_W-1:0] new_before;
  logic [REQS-1:0] req_ok_pre;
  logic [REQS-1:0] req_new_pre;
  logic [REQS-1:0] req_on_kill;

  always_comb begin
    for (int r = 0; r < REQS; r++) begin
      for (int m = 0; m < COUNT; m++) begin
        req_held[r][m] = live[m] && (line_r[m] == i_req_line[r]) && (set_r[m] == i_req_set[r]);
      end
      req_written[r] = done_valid_r && !done_marked_r && (done_line_r == i_req_line[r]) &&
          (done_set_r == i_req_set[r]);
      for (int q = 0; q < REQS; q++) begin
        req_same[r][q] = (i_req_line[q] == i_req_line[r]) && (i_req_set[q] == i_req_set[r]);
      end
    end
  end

  // the first free entries, counted from the lowest
  always_comb begin
    logic [REQS-1:0] seen;
    for (int m = 0; m < COUNT; m++) free[m] = !busy[m] || leaving[m];
    seen = '0;
    free_nth = '0;
    for (int m = 0; m < COUNT; m++) begin
      for (int n = 0; n < REQS; n++) begin
        if (free[m] && !seen[n] && ((n == 0) || seen[n-1])) free_nth[n][m] = 1'b1;
      end
      for (int n = REQS - 1; n >= 0; n--) begin
        if (free[m] && ((n == 0) || seen[n-1])) seen[n] = 1'b1;
      end
    end
    for (int n = 0; n < REQS; n++) begin
      free_nth_any[n] = (free_nth[n] != '0);
      free_nth_id[n]  = first_one(free_nth[n]);
    end
  end

  // A killed request arrives late, so it is placed like any other and only
  // its outputs and its entry are dropped at the end. Its entry stays free,
  // and a request placed on its line is refused.
  always_comb begin
    logic                 placed;
    logic [     ID_W-1:0] placed_id;
    logic                 placed_kill;
    logic [REQ_IDX_W-1:0] count;
    count = '0;
    alloc_pre = '0;
    alloc_kill = '0;
    alloc_line = line_r;
    alloc_set = set_r;
    alloc_beat = first_r;
    req_ok_pre = '0;
    req_new_pre = '0;
    req_on_kill = '0;
    o_req_id = '0;
    o_req_done = '0;
    o_req_err = '0;
    for (int r = 0; r < REQS; r++) begin
      placed = 1'b0;
      placed_id = '0;
      placed_kill = 1'b0;
      for (int q = r - 1; q >= 0; q--) begin
        if (req_new_pre[q] && req_same[r][q]) begin
          placed = 1'b1;
          placed_id = o_req_id[q];
          placed_kill = i_req_kill[q];
        end
      end
      new_before[r] = count;
      if (i_req_valid[r]) begin
        if (req_held[r] != '0) begin
          req_ok_pre[r] = 1'b1;
          o_req_id[r]   = first_one(req_held[r]);
          o_req_done[r] = leaving[o_req_id[r]];
          o_req_err[r]  = last_err;
        end else if (req_written[r]) begin
          req_ok_pre[r] = 1'b1;
          o_req_id[r]   = done_id_r;
          o_req_done[r] = 1'b1;
          o_req_err[r]  = done_err_r;
        end else if (placed) begin
          req_ok_pre[r]  = 1'b1;
          req_on_kill[r] = placed_kill;
          o_req_id[r]    = placed_id;
        end else if (i_req_alloc[r] && free_nth_any[count]) begin
          req_ok_pre[r]  = 1'b1;
          req_new_pre[r] = 1'b1;
          o_req_id[r]    = free_nth_id[count];
          count          = count + 1'b1;
        end
      end
    end
    for (int r = 0; r < REQS; r++) begin
      for (int m = 0; m < COUNT; m++) begin
        if (req_new_pre[r] && free_nth[new_before[r]][m]) begin
          alloc_pre[m]  = 1'b1;
          alloc_kill[m] = i_req_kill[r];
          alloc_line[m] = i_req_line[r];
          alloc_set[m]  = i_req_set[r];
          alloc_beat[m] = i_req_beat[r];
        end
      end
    end
  end

  assign o_req_ok = req_ok_pre & ~i_req_kill & ~req_on_kill;
  assign o_req_new = req_new_pre & ~i_req_kill;
  assign alloc = alloc_pre & ~alloc_kill;

  // read address channel
  always_comb begin
    for (int m = 0; m < COUNT; m++) begin
      ar_pending[m] = (state_r[m] == MSHR_ALLOC);
    end
  end

  // a new entry goes straight to the address register when none is waiting,
  // unless the first one is killed, which leaves the others for the next cycle
  assign ar_direct = (ar_pending == '0);
  assign ar_pick = ar_direct ? first_one(alloc_pre) : first_one(ar_pending);
  assign ar_load = (!ar_valid_r || i_ar_ready) && (!ar_direct || alloc[ar_pick]);

  // read data channel
  assign o_r_ready = i_rst_n;
  assign r_beat = i_r_valid && o_r_ready;
  assign r_last = r_beat && i_r_last;
  assign last_err = err_r[i_r_id] || (i_r_resp != AXI_RESP_OKAY);
  assign r_slot = first_r[i_r_id] + beats_r[i_r_id];

  always_comb begin
    state_nxt  = state_r;
    marked_nxt = marked_r;

    if (ar_valid_r && i_ar_ready) state_nxt[ar_id_r] = MSHR_DATA;
    if (ar_load) state_nxt[ar_pick] = MSHR_ADDR;

    // free at the last beat unless allocated again in it
    if (r_last) begin
      state_nxt[i_r_id]  = MSHR_FREE;
      marked_nxt[i_r_id] = 1'b0;
    end

    for (int m = 0; m < COUNT; m++) begin
      if (alloc[m]) begin
        state_nxt[m]  = MSHR_ALLOC;
        marked_nxt[m] = 1'b0;
      end
    end
    if (ar_load && ar_direct) state_nxt[ar_pick] = MSHR_ADDR;

    if (i_fence) begin
      for (int m = 0; m < COUNT; m++) begin
        if (state_nxt[m] != MSHR_FREE) marked_nxt[m] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '{default: MSHR_FREE};
      marked_r <= '0;
      err_r <= '0;
      beats_r <= '0;
      ar_valid_r <= 1'b0;
      done_valid_r <= 1'b0;
      done_id_r <= '0;
      done_marked_r <= 1'b0;
      done_err_r <= 1'b0;
    end else begin
      state_r  <= state_nxt;
      marked_r <= marked_nxt;

      if (ar_load) begin
        ar_valid_r <= 1'b1;
      end else if (i_ar_ready) begin
        ar_valid_r <= 1'b0;
      end

      if (r_beat) begin
        beats_r[i_r_id] <= beats_r[i_r_id] + 1'b1;
        if (i_r_resp != AXI_RESP_OKAY) err_r[i_r_id] <= 1'b1;
      end

      for (int m = 0; m < COUNT; m++) begin
        if (alloc[m]) begin
          err_r[m]   <= 1'b0;
          beats_r[m] <= '0;
        end
      end

      // the entry may be taken again, so the done line is kept aside
      done_valid_r <= r_last;
      done_id_r <= i_r_id;
      done_marked_r <= marked_r[i_r_id] || i_fence;
      done_err_r <= last_err;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < COUNT; m++) begin
      if (alloc[m]) begin
        line_r[m]  <= alloc_line[m];
        set_r[m]   <= alloc_set[m];
        first_r[m] <= alloc_beat[m];
      end
    end

    if (ar_load) begin
      ar_id_r   <= ar_pick;
      ar_addr_r <= {alloc_line[ar_pick], alloc_beat[ar_pick], BYTE_IDX_W'(0)};
    end

    if (r_last) begin
      done_line_r <= line_r[i_r_id];
      done_set_r  <= set_r[i_r_id];
    end

    if (r_beat) data_r[i_r_id][r_slot] <= i_r_data;
  end

  // a line stays a prefetch until a demand request merges into it
  logic [COUNT-1:0] pf_src_r;
  logic [COUNT-1:0] pf_line_r;
  logic [COUNT-1:0] pf_line_nxt;
  logic [COUNT-1:0] pf_used;
  logic [COUNT-1:0] alloc_pf;
  logic done_pf_r;

  always_comb begin
    for (int m = 0; m < COUNT; m++) begin
      pf_used[m]  = 1'b0;
      alloc_pf[m] = 1'b0;
      for (int r = 0; r < REQS; r++) begin
        if (i_req_valid[r] && !i_req_kill[r] && !i_req_pf[r] && live[m] &&
            (line_r[m] == i_req_line[r]) &&
            (set_r[m] == i_req_set[r])) begin
          pf_used[m] = pf_line_r[m];
        end
        if (o_req_new[r] && i_req_pf[r] && (o_req_id[r] == ID_W'(m))) alloc_pf[m] = 1'b1;
      end
    end
  end

  always_comb begin
    pf_line_nxt = pf_line_r & ~pf_used;
    for (int m = 0; m < COUNT; m++) begin
      if (alloc[m]) pf_line_nxt[m] = alloc_pf[m];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf_src_r  <= '0;
      pf_line_r <= '0;
      done_pf_r <= 1'b0;
    end else begin
      pf_line_r <= pf_line_nxt;
      done_pf_r <= pf_line_r[i_r_id] && !pf_used[i_r_id];
      for (int m = 0; m < COUNT; m++) begin
        if (alloc[m]) pf_src_r[m] <= alloc_pf[m];
      end
    end
  end

  assign o_ar_valid = ar_valid_r && i_rst_n;
  assign o_ar_addr = ar_addr_r;
  assign o_ar_id = ar_id_r;

  assign o_free_valid = r_last;
  assign o_free_id = i_r_id;
  assign o_free_err = last_err;

  assign o_done_valid = done_valid_r && i_rst_n;
  assign o_done_id = done_id_r;
  assign o_done_err = done_err_r;
  assign o_done_write = o_done_valid && !done_marked_r && !done_err_r && !i_fence;
  assign o_done_line = done_line_r;
  assign o_done_set = done_set_r;
  assign o_done_data = data_r[done_id_r];
  assign o_busy = busy;

  assign o_pf_issued = o_ar_valid && i_ar_ready && pf_src_r[ar_id_r];
  assign o_pf_used = $bits(o_pf_used)'($countones(pf_used));
  assign o_done_pf = done_pf_r;

  // the formal harness checks these from the ports with immediate assertions
`ifndef FORMAL
  // duplicate line among unmarked entries
  logic duplicate;
  always_comb begin
    duplicate = 1'b0;
    for (int m = 0; m < COUNT; m++) begin
      for (int n = m + 1; n < COUNT; n++) begin
        if (live[m] && live[n] && (line_r[m] == line_r[n]) && (set_r[m] == set_r[n])) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  a_no_duplicate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !duplicate);

  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ar_valid && !i_ar_ready) |=> (o_ar_valid && $stable(
      o_ar_addr
  ) && $stable(
      o_ar_id
  )));

  a_ar_id_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ar_valid |-> (state_r[o_ar_id] == MSHR_ADDR));

  a_r_for_busy_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_valid |-> (state_r[i_r_id] == MSHR_DATA));

  a_r_not_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_valid |-> !(done_valid_r && (done_id_r == i_r_id)));

  a_rlast_on_fourth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_valid |-> (i_r_last == (32'(beats_r[i_r_id]) == BEATS - 1)));

  a_last_from_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_last |-> (state_r[i_r_id] == MSHR_DATA));

  a_pf_used_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      pf_used
  ) <= $countones(
      i_req_valid & ~i_req_pf
  ));

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (alloc & busy & ~leaving) == '0);
`endif

endmodule
