module knp_btb_l0
  import knp_pkg::*;
  import knp_btb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_en,

    // lookup
    input  knp_vaddr_t i_pc,
    output logic       o_hit,
    output knp_pred_t  o_pred,

    // write
    input logic       i_wr_valid,
    input knp_vaddr_t i_wr_pc,
    input logic       i_wr_keep,
    input knp_pred_t  i_wr_pred
);

  logic       [L0_ENTRIES-1:0] valid_r;
  logic       [L0_ENTRIES-1:0] valid_nxt;
  knp_vaddr_t                  pc_r       [L0_ENTRIES];
  knp_pred_t                   pred_r     [L0_ENTRIES];
  logic       [  L0_IDX_W-1:0] victim_r;
  logic       [  L0_IDX_W-1:0] victim_nxt;

  logic       [L0_ENTRIES-1:0] match;
  logic       [L0_ENTRIES-1:0] wr_match;
  logic       [L0_ENTRIES-1:0] wr_sel;
  logic       [L0_ENTRIES-1:0] free_first;
  logic                        wr_hit;
  logic                        any_free;
  logic                        allocate;

  // lookup cam
  always_comb begin
    for (int i = 0; i < L0_ENTRIES; i++) begin
      match[i] = i_en && valid_r[i] && (pc_r[i] == i_pc);
    end
  end

  always_comb begin
    o_pred = '0;
    for (int i = 0; i < L0_ENTRIES; i++) begin
      o_pred = o_pred | (match[i] ? pred_r[i] : '0);
    end
  end

  assign o_hit = |match;

  // write port cam
  always_comb begin
    for (int i = 0; i < L0_ENTRIES; i++) begin
      wr_match[i] = valid_r[i] && (pc_r[i] == i_wr_pc);
    end
  end

  assign wr_hit = |wr_match;

  // victim: lowest free entry, else the round-robin pointer
  always_comb begin
    free_first = '0;
    any_free   = 1'b0;
    for (int i = 0; i < L0_ENTRIES; i++) begin
      if (!valid_r[i] && !any_free) begin
        free_first[i] = 1'b1;
        any_free = 1'b1;
      end
    end
  end

  assign allocate = i_wr_valid && i_wr_keep && !wr_hit;

  always_comb begin
    wr_sel = '0;
    if (i_wr_valid) begin
      if (wr_hit) begin
        wr_sel = wr_match;
      end else if (i_wr_keep) begin
        wr_sel = any_free ? free_first : (L0_ENTRIES'(1) << victim_r);
      end
    end
  end

  always_comb begin
    valid_nxt = valid_r;
    for (int i = 0; i < L0_ENTRIES; i++) begin
      if (wr_sel[i]) valid_nxt[i] = i_wr_keep;
    end
  end

  assign victim_nxt = (allocate && !any_free) ? victim_r + 1'b1 : victim_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      victim_r <= '0;
    end else if (i_flush) begin
      valid_r  <= '0;
      victim_r <= '0;
    end else begin
      valid_r  <= valid_nxt;
      victim_r <= victim_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < L0_ENTRIES; i++) begin
      if (wr_sel[i] && i_wr_keep) begin
        pc_r[i]   <= i_wr_pc;
        pred_r[i] <= i_wr_pred;
      end
    end
  end



  a_lookup_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(match));

  a_write_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(wr_match));

  a_write_one_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(wr_sel));

`ifndef SYNTHESIS
  logic l0_duplicate;

  always_comb begin
    l0_duplicate = 1'b0;
    for (int i = 0; i < L0_ENTRIES; i++) begin
      for (int j = i + 1; j < L0_ENTRIES; j++) begin
        if (valid_r[i] && valid_r[j] && (pc_r[i] == pc_r[j])) l0_duplicate = 1'b1;
      end
    end
  end

  a_one_entry_per_pc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !l0_duplicate);
`endif

endmodule
