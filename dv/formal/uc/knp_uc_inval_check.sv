module knp_uc_inval_check
  import knp_pkg::*;
  import knp_uop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // which written line to follow, and the i-cache way it was built from
    input logic       i_capture,
    input logic [1:0] i_line_way,

    input knp_csr_t                       i_csr,
    input logic                           i_fetch_fire,
    input knp_fetch_req_t                 i_fetch,
    input logic           [FTQ_DEPTH-1:0] i_served,
    input logic                           i_line_wr_valid,
    input knp_uc_line_t                   i_line_wr,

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
    output logic o_pending
);

  localparam int unsigned WINDOW_W = VA_W - 5;

  // followed line
  logic                        have_r;
  logic                        dead_r;
  logic         [WINDOW_W-1:0] window_r;
  logic         [         3:0] entry_r;
  logic         [  ASID_W-1:0] asid_r;
  logic         [         1:0] priv_r;
  logic         [         3:0] mode_r;
  logic         [         1:0] way_r;

  // a block fetched while every line of the key was dead
  logic                        pending_r;
  knp_ftq_idx_t                pending_idx_r;

  logic                        rewrite;
  logic                        kill;
  logic                        key_fetch;
  logic                        translated;

  assign translated = (mode_r != SATP_BARE) && (priv_r != PRIV_M);

  assign rewrite = have_r && i_line_wr_valid && (i_line_wr.window == window_r) &&
      (i_line_wr.entry == entry_r) && (i_line_wr.asid == asid_r) &&
      (i_line_wr.priv == priv_r) && (i_line_wr.mode == mode_r);

  always_comb begin
    kill = i_fence_i || i_flush_all;
    if (i_sfence_valid && (!i_sfence_asid_valid || (translated && i_sfence_asid == asid_r)))
      kill = 1'b1;
    if (i_evict_valid && i_evict_set == window_r[8:1] && i_evict_way == way_r) kill = 1'b1;
  end

  assign key_fetch = have_r && i_fetch_fire && (i_fetch.start[VA_W-1:5] == window_r) &&
      (i_fetch.start[4:1] == entry_r) && (i_csr.asid == asid_r) && (i_csr.priv == priv_r) &&
      (i_csr.satp_mode == mode_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      have_r        <= 1'b0;
      dead_r        <= 1'b0;
      window_r      <= '0;
      entry_r       <= '0;
      asid_r        <= '0;
      priv_r        <= '0;
      mode_r        <= '0;
      way_r         <= '0;
      pending_r     <= 1'b0;
      pending_idx_r <= '0;
    end else begin
      pending_r     <= key_fetch && dead_r && !rewrite;
      pending_idx_r <= i_fetch.ptr[FTQ_IDX_W-1:0];

      if (i_line_wr_valid && i_capture) begin
        have_r   <= 1'b1;
        dead_r   <= 1'b0;
        window_r <= i_line_wr.window;
        entry_r  <= i_line_wr.entry;
        asid_r   <= i_line_wr.asid;
        priv_r   <= i_line_wr.priv;
        mode_r   <= i_line_wr.mode;
        way_r    <= i_line_way;
      end else if (rewrite) begin
        dead_r <= 1'b0;
        way_r  <= i_line_way;
      end else if (kill) begin
        dead_r <= 1'b1;
      end
    end
  end

  // a block whose first window needs the followed key is not served after its invalidation
  assign o_ok = !(pending_r && i_served[pending_idx_r] && !rewrite);
  assign o_have = have_r;
  assign o_dead = dead_r;
  assign o_pending = pending_r;

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) assert (o_ok);
  end
`else
  a_no_hit_after_invalidation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ok)
  else $display("FAIL block %0d served from an invalidated line", pending_idx_r);
`endif

endmodule
