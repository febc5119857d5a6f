module knp_uc_state
  import knp_pkg::*;
  import knp_uc_pkg::*;
#(
    parameter int unsigned SETS = 64,
    parameter int unsigned WAYS = 8,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned WAY_W = $clog2(WAYS),
    localparam int unsigned IC_HI_W = 9 - SET_W,
    localparam int unsigned ALIAS_W = 10,
    localparam logic [7:0] LINE_LO_MASK = 8'((1 << (SET_W - 1)) - 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // valid ways of the two sets of a lookup, as they will stand at the start of the next cycle
    input  logic [1:0][SET_W-1:0] i_rd_set,
    output logic [1:0][ WAYS-1:0] o_rd_valid,

    // invalidation
    input logic              i_kill_all,
    input logic              i_sfence_valid,
    input logic              i_sfence_asid_valid,
    input logic [ASID_W-1:0] i_sfence_asid,
    input logic              i_evict_valid,
    input logic [       7:0] i_evict_set,
    input logic [       1:0] i_evict_way,

    // sweep: reads one set per cycle unless held, compares one cycle later
    input  logic                              i_sweep_hold,
    output logic                              o_sweep_busy,
    output logic                              o_sweep_rd_valid,
    output logic        [SET_W-1:0]           o_sweep_rd_set,
    input  knp_uc_tag_t [      1:0][WAYS-1:0] i_tag,

    // line write: the line held for writing, its ways chosen a cycle ahead, and its inclusion
    // data
    input  logic                           i_wr_valid,
    input  logic [   SET_W-1:0]            i_wr_set,
    input  logic [         1:0]            i_wr_len,
    input  logic [ ALIAS_W-1:0]            i_wr_alias,
    input  logic [ IC_HI_W-1:0]            i_wr_ic_hi,
    input  logic [         1:0]            i_wr_ic_way,
    input  logic                           i_wr_spill,
    input  logic [         1:0]            i_wr_spill_way,
    output logic [UC_CHAIN-1:0][WAY_W-1:0] o_wr_way
);

  // per way, in flops
  logic [    SETS-1:0][   WAYS-1:0]              valid_r;
  logic [    SETS-1:0][   WAYS-1:0]              valid_nxt;
  logic [    SETS-1:0][   WAYS-1:0]              wr_take;
  logic [    SETS-1:0]                           wr_set_hit;
  logic [         7:0]                           evict_prev;
  logic [ IC_HI_W-1:0]                           evict_hi;
  logic [ IC_HI_W-1:0]                           prev_hi;
  logic [    SETS-1:0]                           evict_lo;
  logic [    SETS-1:0]                           prev_lo;
  logic [    SETS-1:0][   WAYS-1:0][  WAY_W-1:0] head_r;
  logic [    SETS-1:0][   WAYS-1:0][ALIAS_W-1:0] alias_r;
  logic [    SETS-1:0][   WAYS-1:0][IC_HI_W-1:0] ic_hi_r;
  logic [    SETS-1:0][   WAYS-1:0][        1:0] ic_way_r;
  logic [    SETS-1:0][   WAYS-1:0]              spill_r;
  logic [    SETS-1:0][   WAYS-1:0][        1:0] spill_way_r;
  logic [    SETS-1:0][   WAYS-1:0]              inv;

  // sweep
  logic                                          sweep_active_r;
  logic [   SET_W-1:0]                           sweep_set_r;
  logic                                          sweep_all_r;
  logic [  ASID_W-1:0]                           sweep_asid_r;
  logic                                          cmp_valid_r;
  logic [   SET_W-1:0]                           cmp_set_r;
  logic [    WAYS-1:0]                           cmp_hit;

  // replacement
  logic [   WAY_W-1:0]                           rr_r;
  logic [   WAY_W-1:0]                           rr_nxt;
  logic [    WAYS-1:0]                           wr_alias_hit;
  logic [    WAYS-1:0]                           wr_free;
  logic [    WAYS-1:0]                           choose_pick;
  logic [UC_CHAIN-1:0][  WAY_W-1:0]              choose_way;
  logic [UC_CHAIN-1:0][  WAY_W-1:0]              wr_way_r;
  logic [    WAYS-1:0]                           wr_pick;
  logic [    WAYS-1:0]                           wr_drop;
  logic                                          wr_evicted;
  logic                                          wr_keep;
  logic [    WAYS-1:0]                           wr_row_valid;
  logic [    WAYS-1:0][  WAY_W-1:0]              wr_row_head;
  logic [    WAYS-1:0][ALIAS_W-1:0]              wr_row_alias;

  function automatic logic [WAY_W-1:0] way_add(logic [WAY_W-1:0] a, int unsigned b);
    int unsigned sum;
    sum = 32'(a) + b;
    if (sum >= WAYS) sum = sum - WAYS;
    return WAY_W'(sum);
  endfunction

  // sweep control
  assign o_sweep_busy = sweep_active_r || cmp_valid_r;
  assign o_sweep_rd_valid = i_rst_n && sweep_active_r && !i_sweep_hold && !i_sfence_valid;
  assign o_sweep_rd_set = sweep_set_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_active_r <= 1'b0;
      sweep_set_r <= '0;
      sweep_all_r <= 1'b0;
      sweep_asid_r <= '0;
      cmp_valid_r <= 1'b0;
      cmp_set_r <= '0;
    end else begin
      cmp_valid_r <= o_sweep_rd_valid;
      if (o_sweep_rd_valid) cmp_set_r <= sweep_set_r;
      if (i_sfence_valid) begin
        sweep_active_r <= 1'b1;
        sweep_set_r <= '0;
        sweep_asid_r <= i_sfence_asid;
        if (o_sweep_busy) begin
          sweep_all_r <= sweep_all_r || !i_sfence_asid_valid || (i_sfence_asid != sweep_asid_r);
        end else begin
          sweep_all_r <= !i_sfence_asid_valid;
        end
      end else if (o_sweep_rd_valid) begin
        sweep_set_r <= sweep_set_r + 1'b1;
        if (32'(sweep_set_r) == SETS - 1) sweep_active_r <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      cmp_hit[w] = sweep_all_r || (i_tag[cmp_set_r[0]][w].asid == sweep_asid_r);
    end
  end

  // rows of the written set
  always_comb begin
    for (int t = 0; t < SETS; t++) wr_set_hit[t] = (i_wr_set == SET_W'(t));
  end

  assign wr_row_valid = valid_r[i_wr_set];
  assign wr_row_head  = head_r[i_wr_set];
  assign wr_row_alias = alias_r[i_wr_set];

  // ways freed or taken by the line write
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      wr_alias_hit[w] = wr_row_valid[w] && (wr_row_alias[w] == i_wr_alias);
      wr_free[w] = !wr_row_valid[w] || wr_alias_hit[w];
    end
  end

  // Free ways first, each group in round-robin order from rr_r. The ways are chosen for a whole
  // chain in the cycle before the write and registered, so the array enables start at flops. A
  // chosen way that is freed in between is still a valid victim, and no other line is written in
  // between, so the choice stays right for the write.
  always_comb begin
    int unsigned count;
    logic [WAY_W-1:0] way;
    choose_pick = '0;
    choose_way = '0;
    count = 0;
    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 0; i < WAYS; i++) begin
        way = way_add(rr_r, i);
        if (!choose_pick[way] && ((pass == 1) || wr_free[way]) && (count < UC_CHAIN)) begin
          choose_pick[way] = 1'b1;
          choose_way[count] = way;
          count = count + 1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    wr_way_r <= choose_way;
  end

  assign o_wr_way = wr_way_r;

  // ways of the chain being written
  always_comb begin
    wr_pick = '0;
    for (int k = 0; k < UC_CHAIN; k++) begin
      if (k < 32'(i_wr_len)) wr_pick[wr_way_r[k]] = 1'b1;
    end
  end

  // a live line that loses a way loses its whole chain
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      wr_drop[w] = wr_alias_hit[w];
      for (int v = 0; v < WAYS; v++) begin
        if (wr_pick[v] && wr_row_valid[v] && wr_row_valid[w] &&
            (wr_row_head[w] == wr_row_head[v])) begin
          wr_drop[w] = 1'b1;
        end
      end
    end
  end

  assign rr_nxt = way_add(rr_r, 32'(i_wr_len));

  // The low bits of an i-cache line number are those of the set, so they are compared once per
  // set. A spill line is the one after the line, so it is matched against the evicted line less one.
  assign evict_prev = i_evict_set - 1'b1;
  assign evict_hi = IC_HI_W'(i_evict_set >> (SET_W - 1));
  assign prev_hi = IC_HI_W'(evict_prev >> (SET_W - 1));
  always_comb begin
    for (int s = 0; s < SETS; s++) begin
      evict_lo[s] = ((i_evict_set ^ 8'(SET_W'(s) >> 1)) & LINE_LO_MASK) == '0;
      prev_lo[s]  = ((evict_prev ^ 8'(SET_W'(s) >> 1)) & LINE_LO_MASK) == '0;
    end
  end

  // An invalidation in the cycle of a write applies to the new line as well, so FENCE.I, the
  // flush and an eviction of its source lines leave it invalid.
  assign wr_evicted = i_evict_valid &&
      (((((i_evict_set ^ 8'(i_wr_set >> 1)) & LINE_LO_MASK) == '0) && (i_wr_ic_hi == evict_hi) &&
        (i_wr_ic_way == i_evict_way)) ||
       ((((evict_prev ^ 8'(i_wr_set >> 1)) & LINE_LO_MASK) == '0) && i_wr_spill &&
        (i_wr_ic_hi == prev_hi) && (i_wr_spill_way == i_evict_way)));
  assign wr_keep = !i_kill_all && !wr_evicted;

  // invalidations of this cycle
  always_comb begin
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        inv[s][w] = i_kill_all ||
            (i_evict_valid && evict_lo[s] && (ic_hi_r[s][w] == evict_hi) &&
             (ic_way_r[s][w] == i_evict_way)) ||
            (i_evict_valid && prev_lo[s] && spill_r[s][w] && (ic_hi_r[s][w] == prev_hi) &&
             (spill_way_r[s][w] == i_evict_way)) ||
            (cmp_valid_r && (cmp_set_r == SET_W'(s)) && cmp_hit[w]) ||
            (i_wr_valid && wr_set_hit[s] && wr_drop[w]);
      end
    end
  end

  // A lookup compares the valid bits from before the invalidations of its decision cycle, to keep
  // the eviction and line write compares out of the hit decision. The kill pulses and the sweep
  // block the hit themselves, and a line write never meets a lookup, so only an eviction takes
  // effect a cycle later. The rows are selected in the fetch cycle from the next state.
  always_comb begin
    for (int k = 0; k < 2; k++) o_rd_valid[k] = valid_nxt[i_rd_set[k]];
  end

  // the written set takes the chain ways
  always_comb begin
    for (int t = 0; t < SETS; t++) begin
      wr_take[t] = wr_pick & {WAYS{i_wr_valid && wr_set_hit[t]}};
    end
  end

  always_comb begin
    for (int t = 0; t < SETS; t++)
    valid_nxt[t] = (valid_r[t] & ~inv[t]) | (wr_take[t] & {WAYS{wr_keep}});
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      rr_r <= '0;
    end else begin
      valid_r <= valid_nxt;
      if (i_wr_valid) rr_r <= rr_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < SETS; t++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (wr_take[t][w]) begin
          head_r[t][w] <= wr_way_r[0];
          alias_r[t][w] <= i_wr_alias;
          ic_hi_r[t][w] <= i_wr_ic_hi;
          ic_way_r[t][w] <= i_wr_ic_way;
          spill_r[t][w] <= i_wr_spill;
          spill_way_r[t][w] <= i_wr_spill_way;
        end
      end
    end
  end

`ifndef FORMAL
  // every way of a live chain names a live head of its own
  logic chain_broken;
  always_comb begin
    chain_broken = 1'b0;
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (valid_r[s][w] && !valid_r[s][head_r[s][w]]) chain_broken = 1'b1;
      end
    end
  end

  a_chain_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !chain_broken);

  a_write_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid |-> ((i_wr_len != 2'd0) && (i_wr_len != 2'd3 || UC_CHAIN == 3)));

  a_no_write_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> !o_sweep_busy);

  a_chosen_ways_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> ($countones(
      wr_pick
  ) == 32'(i_wr_len)));
`endif

  if ((SETS < 2) || ((SETS & (SETS - 1)) != 0) || (SETS > 256) || (WAYS < UC_CHAIN)) begin : g_size
    $error("micro-op cache geometry out of range");
  end

endmodule
