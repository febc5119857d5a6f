module knp_uc_inval_check
  import knp_pkg::*;
  import knp_uop_pkg::*;
  import knp_uc_pkg::*;
#(
    parameter int unsigned WAYS = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // which written line to follow, and the i-cache ways of its window and of its spill line
    input logic       i_capture,
    input logic [1:0] i_line_way,
    input logic [1:0] i_spill_way,

    input knp_csr_t                       i_csr,
    input logic                           i_fetch_fire,
    input knp_fetch_req_t                 i_fetch,
    input logic           [FTQ_DEPTH-1:0] i_served,
    input logic                           i_line_wr_valid,
    input knp_uc_line_t                   i_line_wr,

    // ways that a hit reads, first and second window
    input logic                        i_hit_valid,
    input logic        [1:0][WAYS-1:0] i_hit_sel,
    input knp_uc_tag_t [1:0][WAYS-1:0] i_hit_tag,

    input logic              i_fence_i,
    input logic              i_flush_all,
    input logic              i_sfence_valid,
    input logic              i_sfence_asid_valid,
    input logic [ASID_W-1:0] i_sfence_asid,
    input logic              i_evict_valid,
    input logic [       7:0] i_evict_set,
    input logic [       1:0] i_evict_way,

    output logic o_ok,
    output logic o_have,
    output logic o_dead,
    output logic o_pending,

    // followed line, for the invariants
    output logic         [UC_WINDOW_W-1:0] o_window,
    output logic         [            3:0] o_entry,
    output logic         [     ASID_W-1:0] o_asid,
    output logic         [            1:0] o_priv,
    output logic         [            3:0] o_mode,
    output logic                           o_straddle,
    output logic         [            1:0] o_way,
    output logic         [            1:0] o_spill_way,
    output logic                           o_look,
    output logic                           o_look_dead,
    output knp_ftq_idx_t                   o_look_idx
);

  // followed line
  logic                           have_r;
  logic                           dead_r;
  logic         [UC_WINDOW_W-1:0] window_r;
  logic         [            3:0] entry_r;
  logic         [     ASID_W-1:0] asid_r;
  logic         [            1:0] priv_r;
  logic         [            3:0] mode_r;
  logic                           straddle_r;
  logic         [            1:0] way_r;
  logic         [            1:0] spill_way_r;

  // a block fetched with the followed key, decided in the next cycle
  logic                           look_r;
  logic                           look_dead_r;
  knp_ftq_idx_t                   look_idx_r;

  logic                           rewrite;
  logic                           follow;
  logic                           kill;
  logic                           kill_now;
  logic                           kill_new;
  logic                           key_fetch;
  logic                           first_bad;
  logic                           read_bad;

  // a pulse that reaches a line with this key
  function automatic logic pulse_kills(logic [ASID_W-1:0] asid, logic [1:0] priv, logic [3:0] mode);
    logic translated;
    translated = (mode != SATP_BARE) && (priv != PRIV_M);
    return i_fence_i || i_flush_all ||
        (i_sfence_valid && (!i_sfence_asid_valid || (translated && (i_sfence_asid == asid))));
  endfunction

  // an invalidation that reaches a line with this key and these source lines
  function automatic logic kills(logic [UC_WINDOW_W-1:0] window, logic [ASID_W-1:0] asid,
                                 logic [1:0] priv, logic [3:0] mode, logic straddle,
                                 logic [1:0] way, logic [1:0] spill_way);
    logic [7:0] line;
    logic       pulse;
    line  = window[8:1];
    pulse = pulse_kills(asid, priv, mode);
    return pulse || (i_evict_valid && (i_evict_set == line) && (i_evict_way == way)) ||
        (i_evict_valid && straddle && window[0] && (i_evict_set == line + 8'd1) &&
         (i_evict_way == spill_way));
  endfunction

  function automatic logic key_is(knp_uc_tag_t t);
    return (t.window == window_r) && (t.entry == entry_r) && (t.asid == asid_r) &&
        (t.priv == priv_r) && (t.mode == mode_r);
  endfunction

  assign rewrite = have_r && i_line_wr_valid && (i_line_wr.window == window_r) &&
      (i_line_wr.entry == entry_r) && (i_line_wr.asid == asid_r) &&
      (i_line_wr.priv == priv_r) && (i_line_wr.mode == mode_r);
  assign follow = i_line_wr_valid && (i_capture || rewrite);

  assign kill = kills(window_r, asid_r, priv_r, mode_r, straddle_r, way_r, spill_way_r);

  // An eviction takes effect for lookups from the next cycle, because it does not change memory.
  // The pulses of FENCE.I, FLUSH.UC and SFENCE.VMA already stop a lookup in their own cycle.
  assign kill_now = pulse_kills(asid_r, priv_r, mode_r);

  // a line written in the cycle of an invalidation that reaches it is dead from the start
  assign kill_new = kills(
      i_line_wr.window,
      i_line_wr.asid,
      i_line_wr.priv,
      i_line_wr.mode,
      i_line_wr.last >= 5'd16,
      i_line_way,
      i_spill_way
  );

  assign key_fetch = have_r && i_fetch_fire && (i_fetch.start[VA_W-1:5] == window_r) &&
      (i_fetch.start[4:1] == entry_r) && (i_csr.asid == asid_r) && (i_csr.priv == priv_r) &&
      (i_csr.satp_mode == mode_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      have_r      <= 1'b0;
      dead_r      <= 1'b0;
      window_r    <= '0;
      entry_r     <= '0;
      asid_r      <= '0;
      priv_r      <= '0;
      mode_r      <= '0;
      straddle_r  <= 1'b0;
      way_r       <= '0;
      spill_way_r <= '0;
      look_r      <= 1'b0;
      look_dead_r <= 1'b0;
      look_idx_r  <= '0;
    end else begin
      look_r      <= key_fetch;
      look_dead_r <= dead_r || kill;
      look_idx_r  <= i_fetch.ptr[FTQ_IDX_W-1:0];

      if (follow) begin
        have_r      <= 1'b1;
        dead_r      <= kill_new;
        window_r    <= i_line_wr.window;
        entry_r     <= i_line_wr.entry;
        asid_r      <= i_line_wr.asid;
        priv_r      <= i_line_wr.priv;
        mode_r      <= i_line_wr.mode;
        straddle_r  <= i_line_wr.last >= 5'd16;
        way_r       <= i_line_way;
        spill_way_r <= i_spill_way;
      end else if (kill) begin
        dead_r <= 1'b1;
      end
    end
  end

  // a block fetched with the followed key is not served once the line is invalidated
  assign first_bad = look_r && (look_dead_r || kill_now) && i_served[look_idx_r];

  // no hit reads a way of the followed key, in either window, once the line is invalidated
  always_comb begin
    read_bad = 1'b0;
    for (int x = 0; x < 2; x++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (i_hit_valid && i_hit_sel[x][w] && have_r && (dead_r || kill_now) && key_is(
                i_hit_tag[x][w]
            )) begin
          read_bad = 1'b1;
        end
      end
    end
  end

  assign o_ok = !first_bad && !read_bad;
  assign o_have = have_r;
  assign o_dead = dead_r;
  assign o_pending = look_r && look_dead_r;
  assign o_window = window_r;
  assign o_entry = entry_r;
  assign o_asid = asid_r;
  assign o_priv = priv_r;
  assign o_mode = mode_r;
  assign o_straddle = straddle_r;
  assign o_way = way_r;
  assign o_spill_way = spill_way_r;
  assign o_look = look_r;
  assign o_look_dead = look_dead_r;
  assign o_look_idx = look_idx_r;

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      assert (!first_bad);
      assert (!read_bad);
    end
  end
`else
  a_no_hit_after_invalidation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !first_bad)
  else $display("FAIL block %0d served from an invalidated line", look_idx_r);

  a_no_read_after_invalidation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !read_bad)
  else $display("FAIL a hit read a way of an invalidated line");
`endif

endmodule
