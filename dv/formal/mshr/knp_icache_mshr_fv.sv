module knp_icache_mshr_fv #(
    localparam int unsigned COUNT  = 8,
    localparam int unsigned ID_W   = 3,
    localparam int unsigned LINE_W = 2,
    localparam int unsigned SET_W  = 1,
    localparam int unsigned BEAT_W = 16,
    localparam int unsigned BEATS  = 4,
    localparam int unsigned ADDR_W = LINE_W + 3
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic [       1:0]             i_req_valid,
    input logic [       1:0]             i_req_alloc,
    input logic [       1:0]             i_req_kill,
    input logic [       1:0]             i_req_pf,
    input logic [       1:0][LINE_W-1:0] i_req_line,
    input logic [       1:0][ SET_W-1:0] i_req_set,
    input logic [       1:0][       1:0] i_req_beat,
    input logic                          i_fence,
    input logic                          i_ar_ready,
    input logic                          i_r_valid,
    input logic [  ID_W-1:0]             i_r_id,
    input logic [BEAT_W-1:0]             i_r_data,
    input logic [       1:0]             i_r_resp,
    input logic                          i_r_last
);

  logic [1:0] req_ok;
  logic [1:0][ID_W-1:0] req_id;
  logic [1:0] req_new;
  logic [1:0] req_done;
  logic [1:0] req_err;
  logic free_valid;
  logic [ID_W-1:0] free_id;
  logic free_err;
  logic ar_valid;
  logic [ADDR_W-1:0] ar_addr;
  logic [ID_W-1:0] ar_id;
  logic r_ready;
  logic done_valid;
  logic [ID_W-1:0] done_id;
  logic done_write;
  logic done_err;
  logic [LINE_W-1:0] done_line;
  logic [SET_W-1:0] done_set;
  logic [BEATS*BEAT_W-1:0] done_data;
  logic [COUNT-1:0] busy;
  logic pf_issued;
  logic pf_used;
  logic done_prefetch;

  knp_icache_mshr #(
      .COUNT (COUNT),
      .REQS  (2),
      .LINE_W(LINE_W),
      .SET_W (SET_W),
      .BEAT_W(BEAT_W),
      .BEATS (BEATS)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req_valid (i_req_valid),
      .i_req_alloc (i_req_alloc),
      .i_req_kill  (i_req_kill),
      .i_req_pf    (i_req_pf),
      .i_req_line  (i_req_line),
      .i_req_set   (i_req_set),
      .i_req_beat  (i_req_beat),
      .o_req_ok    (req_ok),
      .o_req_id    (req_id),
      .o_req_new   (req_new),
      .o_req_done  (req_done),
      .o_req_err   (req_err),
      .i_fence     (i_fence),
      .o_ar_valid  (ar_valid),
      .i_ar_ready  (i_ar_ready),
      .o_ar_addr   (ar_addr),
      .o_ar_id     (ar_id),
      .i_r_valid   (i_r_valid),
      .o_r_ready   (r_ready),
      .i_r_id      (i_r_id),
      .i_r_data    (i_r_data),
      .i_r_resp    (i_r_resp),
      .i_r_last    (i_r_last),
      .o_free_valid(free_valid),
      .o_free_id   (free_id),
      .o_free_err  (free_err),
      .o_done_valid(done_valid),
      .o_done_id   (done_id),
      .o_done_write(done_write),
      .o_done_err  (done_err),
      .o_done_line (done_line),
      .o_done_set  (done_set),
      .o_done_data (done_data),
      .o_busy      (busy),
      .o_pf_issued (pf_issued),
      .o_pf_used   (pf_used),
      .o_done_pf   (done_prefetch)
  );

  // shadow of every mshr, kept from the ports alone
  // the solver starts from this value, so reset is assumed in the first step
  /* verilator lint_off PROCASSINIT */
  logic init_r = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic [COUNT-1:0] g_busy;
  logic [COUNT-1:0] g_marked;
  logic [COUNT-1:0] g_err;
  logic [COUNT-1:0] g_sent;
  logic [COUNT-1:0] g_out;
  logic [COUNT-1:0][1:0] g_beats;
  logic [COUNT-1:0][LINE_W-1:0] g_line;
  logic [COUNT-1:0][SET_W-1:0] g_set;
  logic [COUNT-1:0][1:0] g_first;
  logic g_last_r;
  logic [ID_W-1:0] g_last_id_r;
  logic g_last_marked_r;
  logic g_last_err_r;
  logic [LINE_W-1:0] g_last_line_r;
  logic [SET_W-1:0] g_last_set_r;
  logic r_beat;
  logic r_last;
  logic r_err;
  logic [COUNT-1:0] freeing;

  assign r_beat = i_r_valid && r_ready;
  assign r_last = r_beat && i_r_last;
  assign r_err  = i_r_resp != 2'b00;

  always_comb begin
    for (int m = 0; m < COUNT; m++) begin
      freeing[m] = r_last && (i_r_id == ID_W'(m));
    end
  end

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n) begin
      g_busy <= '0;
      g_marked <= '0;
      g_err <= '0;
      g_sent <= '0;
      g_out <= '0;
      g_beats <= '0;
      g_last_r <= 1'b0;
    end else begin
      // an entry is free from its last beat
      if (r_beat) begin
        g_beats[i_r_id] <= g_beats[i_r_id] + 1'b1;
        if (r_err) g_err[i_r_id] <= 1'b1;
        if (i_r_last) begin
          g_out[i_r_id] <= 1'b0;
          g_busy[i_r_id] <= 1'b0;
          g_marked[i_r_id] <= 1'b0;
        end
      end
      g_last_r <= r_last;
      g_last_id_r <= i_r_id;
      g_last_marked_r <= g_marked[i_r_id] || i_fence;
      g_last_err_r <= g_err[i_r_id] || r_err;
      g_last_line_r <= g_line[i_r_id];
      g_last_set_r <= g_set[i_r_id];

      for (int r = 0; r < 2; r++) begin
        if (i_req_valid[r] && req_new[r]) begin
          g_busy[req_id[r]] <= 1'b1;
          g_marked[req_id[r]] <= i_fence;
          g_err[req_id[r]] <= 1'b0;
          g_sent[req_id[r]] <= 1'b0;
          g_beats[req_id[r]] <= '0;
          g_line[req_id[r]] <= i_req_line[r];
          g_set[req_id[r]] <= i_req_set[r];
          g_first[req_id[r]] <= i_req_beat[r];
        end
      end
      if (i_fence) begin
        for (int m = 0; m < COUNT; m++) begin
          if (g_busy[m] && !freeing[m]) g_marked[m] <= 1'b1;
        end
      end
      if (ar_valid && i_ar_ready) begin
        g_sent[ar_id] <= 1'b1;
        g_out[ar_id]  <= 1'b1;
      end
    end
  end

  // environment: reset first, and a slave that answers only open bursts
  // with the last beat on the fourth
  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (i_rst_n && i_r_valid) begin
      assume (g_out[i_r_id]);
      assume (i_r_last == (g_beats[i_r_id] == 2'd3));
    end
  end

  // no line held twice among unmarked entries
  logic duplicate;
  always_comb begin
    duplicate = 1'b0;
    for (int m = 0; m < COUNT; m++) begin
      for (int n = m + 1; n < COUNT; n++) begin
        if (g_busy[m] && g_busy[n] && !g_marked[m] && !g_marked[n] &&
            g_line[m] == g_line[n] && g_set[m] == g_set[n]) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (!init_r && i_rst_n) begin
      assert (!duplicate);
      assert (busy == g_busy);

      // A merge names the entry that holds the line. A line that completed
      // in this cycle or the last one merges as done, with its error.
      for (int r = 0; r < 2; r++) begin
        if (i_req_valid[r] && req_ok[r] && !req_new[r]) begin
          if (!(r == 1 && i_req_valid[0] && req_new[0] && req_id[0] == req_id[1])) begin
            if (req_done[r] && !freeing[req_id[r]]) begin
              assert (g_last_r && g_last_id_r == req_id[r] && !g_last_marked_r);
              assert (g_last_line_r == i_req_line[r] && g_last_set_r == i_req_set[r]);
              assert (req_err[r] == g_last_err_r);
            end else begin
              assert (g_busy[req_id[r]] && !g_marked[req_id[r]]);
              assert (g_line[req_id[r]] == i_req_line[r] && g_set[req_id[r]] == i_req_set[r]);
              assert (req_done[r] == freeing[req_id[r]]);
              if (req_done[r]) assert (req_err[r] == (g_err[req_id[r]] || r_err));
            end
          end
        end

        // an allocation takes a free entry for a line that is neither held
        // nor being written
        if (i_req_valid[r] && req_new[r]) begin
          assert (!g_busy[req_id[r]] || freeing[req_id[r]]);
          for (int m = 0; m < COUNT; m++) begin
            assert (!(g_busy[m] && !g_marked[m] && g_line[m] == i_req_line[r] &&
                      g_set[m] == i_req_set[r]));
          end
          assert (!(g_last_r && !g_last_marked_r && g_last_line_r == i_req_line[r] &&
                    g_last_set_r == i_req_set[r]));
        end
        // a killed request keeps the entry it was given from the next one
        if (i_req_valid[r] && !i_req_kill[r] && !req_ok[r] && i_req_alloc[r]) begin
          for (int m = 0; m < COUNT; m++) begin
            assert ((g_busy[m] && !freeing[m]) ||
                    (r == 1 && i_req_valid[0] && req_new[0] && req_id[0] == ID_W'(m)) ||
                    (r == 1 && i_req_valid[0] && i_req_kill[0]));
          end
        end
      end
      if (i_req_valid[0] && i_req_valid[1] && req_new[0] && req_new[1]) begin
        assert (req_id[0] != req_id[1]);
        assert (!(i_req_line[0] == i_req_line[1] && i_req_set[0] == i_req_set[1]));
      end

      // one burst per allocation, for its own line
      if (ar_valid) begin
        assert (g_busy[ar_id] && !g_sent[ar_id] && !g_out[ar_id]);
        assert (ar_addr == {g_line[ar_id], g_first[ar_id], 1'b0});
      end

      // Every burst frees exactly one entry, the one it was issued for, and
      // its line is written in the next cycle.
      assert (free_valid == r_last);
      if (free_valid) begin
        assert (free_id == i_r_id);
        assert (free_err == (g_err[i_r_id] || r_err));
      end
      assert (done_valid == g_last_r);
      if (done_valid) begin
        assert (done_id == g_last_id_r);
        assert (done_line == g_last_line_r && done_set == g_last_set_r);
        assert (done_err == g_last_err_r);
        assert (done_write == (!g_last_marked_r && !g_last_err_r && !i_fence));
      end
      for (int m = 0; m < COUNT; m++) begin
        if (g_out[m]) assert (g_busy[m] && g_sent[m]);
      end
    end
  end

  // reachability
  always_comb begin
    if (!init_r && i_rst_n) begin
      cover (busy == '1);
      cover (done_write);
      cover (done_valid && g_marked[done_id]);
      cover (done_valid && done_err);
      cover (i_req_valid[0] && req_done[0] && free_valid);
      cover (i_req_valid[0] && req_done[0] && done_valid);
      cover (i_req_valid[0] && req_new[0] && free_valid && req_id[0] == free_id);
      cover (i_req_valid[0] && i_req_kill[0] && i_req_valid[1] && req_new[1]);
    end
  end

  /* verilator lint_off UNUSED */
  // line data is left to the simulation tests
  logic unused;
  assign unused = ^{done_data, pf_issued, pf_used, done_prefetch};
  /* verilator lint_on UNUSED */

endmodule
