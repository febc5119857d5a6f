module knp_uc_inval_inv
  import knp_pkg::*;
  import knp_uc_pkg::*;
#(
    parameter int unsigned SETS = 64,
    parameter int unsigned WAYS = 8,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned ROWS = SETS / 2,
    localparam int unsigned IC_HI_W = 9 - SET_W,
    localparam int unsigned ALIAS_W = 10
) (
    input logic i_clk,
    input logic i_rst_n,

    // followed line of the invalidation check
    input logic                           i_have,
    input logic                           i_dead,
    input logic         [UC_WINDOW_W-1:0] i_window,
    input logic         [            3:0] i_entry,
    input logic         [     ASID_W-1:0] i_asid,
    input logic         [            1:0] i_priv,
    input logic         [            3:0] i_mode,
    input logic                           i_straddle,
    input logic         [            1:0] i_way,
    input logic         [            1:0] i_spill_way,
    input logic                           i_look,
    input logic                           i_look_dead,
    input knp_ftq_idx_t                   i_look_idx,

    // valid bits and inclusion data
    input logic [SETS-1:0][WAYS-1:0]              i_valid,
    input logic [SETS-1:0][WAYS-1:0][ALIAS_W-1:0] i_alias,
    input logic [SETS-1:0][WAYS-1:0][IC_HI_W-1:0] i_ic_hi,
    input logic [SETS-1:0][WAYS-1:0][        1:0] i_ic_way,
    input logic [SETS-1:0][WAYS-1:0]              i_spill,
    input logic [SETS-1:0][WAYS-1:0][        1:0] i_spill_way_of,

    // tag array contents by parity, way and row, and its read registers
    input knp_uc_tag_t [1:0][WAYS-1:0][ROWS-1:0] i_tag_mem,
    input knp_uc_tag_t [1:0][WAYS-1:0]           i_tag_rd,

    // c2 and the sweep
    input logic                         i_c2_valid,
    input logic                         i_c2_first,
    input logic                         i_c2_lookup,
    input knp_ftq_ptr_t                 i_c2_ptr,
    input knp_vaddr_t                   i_c2_start,
    input logic         [FTQ_DEPTH-1:0] i_served,
    input logic                         i_sweep_active,
    input logic         [    SET_W-1:0] i_sweep_set,
    input logic                         i_sweep_all,
    input logic         [   ASID_W-1:0] i_sweep_asid,
    input logic                         i_cmp_valid,
    input logic         [    SET_W-1:0] i_cmp_set
);

  logic [SET_W-1:0] c2_set0;
  logic [SET_W-1:0] c2_set1;
  logic             lookup_tags_ok;
  logic             sweep_tags_ok;
  logic             sweep_order_ok;
  logic             lines_ok;
  logic             followed_ok;
  logic             dead_ok;
  logic             look_ok;

  function automatic int unsigned row_of(logic [SET_W-1:0] set);
    return 32'(set >> 1);
  endfunction

  // the tags that c2 compares are those in the array
  assign c2_set0 = i_c2_start[5+:SET_W];
  assign c2_set1 = c2_set0 + 1'b1;
  always_comb begin
    lookup_tags_ok = 1'b1;
    for (int p = 0; p < 2; p++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (i_c2_valid && i_c2_lookup && (i_tag_rd[p][w] != i_tag_mem[p][w][row_of(
                (c2_set0[0]==1'(p))?c2_set0 : c2_set1
            )])) begin
          lookup_tags_ok = 1'b0;
        end
      end
    end
  end

  // the sweep compares the tags of the set it read
  always_comb begin
    sweep_tags_ok = 1'b1;
    for (int w = 0; w < WAYS; w++) begin
      if (i_cmp_valid && (i_tag_rd[i_cmp_set[0]][w] != i_tag_mem[i_cmp_set[0]][w][row_of(
              i_cmp_set
          )]))
        sweep_tags_ok = 1'b0;
    end
  end

  assign sweep_order_ok = !i_cmp_valid ||
      (i_sweep_active ? (i_sweep_set == i_cmp_set + 1'b1) : (32'(i_cmp_set) == SETS - 1));

  // every valid way sits in the set of its window and carries the alias and inclusion data of
  // its tag
  always_comb begin
    knp_uc_tag_t t;
    lines_ok = 1'b1;
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        t = i_tag_mem[s%2][w][s/2];
        if (i_valid[s][w] && ((t.window[SET_W-1:0] != SET_W'(s)) ||
                              (i_alias[s][w] != {t.entry, t.window[SET_W+:ALIAS_W-4]}) ||
                              (i_ic_hi[s][w] != t.window[8:SET_W]) || (t.last > 5'd16) ||
                              (i_spill[s][w] != ((t.last == 5'd16) && t.window[0])))) begin
          lines_ok = 1'b0;
        end
      end
    end
  end

  // valid ways of the followed key: built from its source lines, and dead only ahead of a sweep
  always_comb begin
    knp_uc_tag_t t;
    logic        key;
    logic        covered;
    logic        pending;
    followed_ok = 1'b1;
    dead_ok = 1'b1;
    covered = i_sweep_all || (i_sweep_asid == i_asid);
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        t = i_tag_mem[s%2][w][s/2];
        key = i_have && i_valid[s][w] && (t.window == i_window) && (t.entry == i_entry) &&
            (t.asid == i_asid) && (t.priv == i_priv) && (t.mode == i_mode);
        if (key && ((i_ic_way[s][w] != i_way) || ((t.last >= 5'd16) != i_straddle) ||
                    (i_spill[s][w] && (i_spill_way_of[s][w] != i_spill_way)))) begin
          followed_ok = 1'b0;
        end
        pending = covered && ((i_sweep_active && (SET_W'(s) >= i_sweep_set)) ||
                              (i_cmp_valid && (i_cmp_set == SET_W'(s))));
        if (key && i_dead && !pending) dead_ok = 1'b0;
      end
    end
  end

  // a block fetched with the followed key is in its first c2 cycle and not yet served
  assign look_ok = !i_look || (!i_served[i_look_idx] && (!i_look_dead || i_dead) &&
                               (!i_c2_valid || (i_c2_first && (i_c2_ptr[FTQ_IDX_W-1:0] == i_look_idx) &&
                                                (i_c2_start[VA_W-1:1] == {i_window, i_entry}))));

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      assert (lookup_tags_ok);
      assert (sweep_tags_ok);
      assert (sweep_order_ok);
      assert (lines_ok);
      assert (followed_ok);
      assert (dead_ok);
      assert (look_ok);
    end
  end
`else
  a_lookup_tags_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup_tags_ok);

  a_sweep_tags_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_tags_ok);

  a_sweep_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_order_ok);

  a_line_inclusion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lines_ok);

  a_followed_inclusion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) followed_ok);

  a_dead_ahead_of_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dead_ok);

  a_look_in_c2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) look_ok);
`endif

endmodule
