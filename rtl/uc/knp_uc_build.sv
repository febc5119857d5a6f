module knp_uc_build
  import knp_pkg::*;
  import knp_uop_pkg::*;
  import knp_uc_pkg::*;
#(
    parameter int unsigned SETS = 64,
    parameter int unsigned SLOTS = 8,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned LINE_SLOTS = UC_CHAIN * SLOTS,
    localparam int unsigned LINE_UOPS = (LINE_SLOTS < WINDOW_PARCELS) ? LINE_SLOTS : WINDOW_PARCELS,
    localparam int unsigned DATA_WAYS = (LINE_UOPS + SLOTS - 1) / SLOTS,
    localparam int unsigned IC_HI_W = 9 - SET_W,
    localparam int unsigned ALIAS_W = 10
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_enable,
    input knp_uc_key_t i_key,

    // block lifetime
    input logic                      i_fetch_fire,
    input knp_fetch_req_t            i_fetch,
    input logic                      i_served_valid,
    input knp_ftq_idx_t              i_served_idx,
    input logic                      i_blk_fire,
    input knp_ftq_idx_t              i_blk_idx,
    input logic           [1:0][1:0] i_blk_way,
    input knp_flush_t                i_flush,
    input knp_flush_t                i_squash,
    input logic                      i_kill,
    input logic                      i_evict_valid,
    input logic           [7:0]      i_evict_set,
    input logic           [1:0]      i_evict_way,

    // decoder stream
    input logic                     i_dec_valid,
    input logic     [DEC_WIDTH-1:0] i_dec_lane_valid,
    input knp_uop_t [DEC_WIDTH-1:0] i_dec_uop,
    input logic                     i_dec_last,
    input logic                     i_dec_ready,

    // line write
    output logic                                    o_pending,
    output logic                                    o_wr_req,
    input  logic                                    i_wr_go,
    output logic         [    SET_W-1:0]            o_wr_set,
    output logic         [          1:0]            o_wr_len,
    output knp_uc_tag_t                             o_wr_tag,
    output knp_uc_data_t [DATA_WAYS-1:0][SLOTS-1:0] o_wr_data,
    output logic         [  ALIAS_W-1:0]            o_wr_alias,
    output logic         [  IC_HI_W-1:0]            o_wr_ic_hi,
    output logic         [          1:0]            o_wr_ic_way,
    output logic                                    o_wr_spill,
    output logic         [          1:0]            o_wr_spill_way,

    output logic         o_line_wr_valid,
    output knp_uc_line_t o_line_wr
);

  localparam int unsigned MAX_UOPS = WINDOW_PARCELS;
  localparam int unsigned COUNT_W = $clog2(MAX_UOPS + 1);
  localparam int unsigned POS_W = $clog2(2 * MAX_UOPS + 1);
  localparam int unsigned SHIFT_W = $clog2(MAX_UOPS);

  // a collected micro-op, parcels relative to its window
  typedef struct packed {
    knp_op_t    op;
    logic       in1;
    logic [3:0] first;
    logic [4:0] last;
  } item_t;

  // blocks in flight, by ftq index
  logic         [  FTQ_DEPTH-1:0]                    ok_r;
  logic         [  FTQ_DEPTH-1:0][         8:0]      win_r;
  logic         [  FTQ_DEPTH-1:0]                    known_r;
  logic         [  FTQ_DEPTH-1:0][         1:0][1:0] way_r;
  logic         [  FTQ_DEPTH-1:0]                    evicted;

  // collection
  logic                                              col_valid_r;
  knp_ftq_ptr_t                                      col_ptr_r;
  logic                                              col_bad_r;
  logic         [    COUNT_W-1:0]                    col_count_r;
  logic         [UC_WINDOW_W-1:0]                    col_window_r;
  logic         [            3:0]                    col_entry_r;
  item_t        [   MAX_UOPS-1:0]                    col_item_r;

  // write buffer
  logic                                              wb_valid_r;
  logic                                              wb_ok_r;
  knp_ftq_ptr_t                                      wb_ptr_r;
  logic         [    COUNT_W-1:0]                    wb_count_r;
  logic         [UC_WINDOW_W-1:0]                    wb_window_r;
  item_t        [   MAX_UOPS-1:0]                    wb_item_r;
  logic         [            1:0][         1:0]      wb_way_r;
  logic                                              wb_phase_r;

  // group
  logic                                              take;
  knp_ftq_ptr_t                                      grp_ptr;
  logic                                              grp_flushed;
  logic                                              starting;
  logic         [    COUNT_W-1:0]                    base;
  logic         [      COUNT_W:0]                    grp_count;
  logic         [UC_WINDOW_W-1:0]                    grp_window;
  logic         [            3:0]                    grp_entry;
  logic                                              grp_bad;
  item_t        [   MAX_UOPS-1:0]                    merged;
  item_t        [  DEC_WIDTH-1:0]                    lane_item;
  item_t        [      SHIFT_W:0][MAX_UOPS-1:0]      placed;
  logic         [      SHIFT_W:0][MAX_UOPS-1:0]      placed_valid;
  logic         [   MAX_UOPS-1:0]                    written;
  logic                                              complete;

  // eviction of the previous cycle
  logic                                              evict_valid_r;
  logic         [            7:0]                    evict_set_r;
  logic         [            1:0]                    evict_way_r;

  function automatic logic evict_hits(logic [8:0] window, logic known, logic [1:0][1:0] way);
    logic [7:0] line1;
    line1 = window[8:1] + 8'(window[0]);
    return evict_valid_r &&
        (((window[8:1] == evict_set_r) && (!known || (way[0] == evict_way_r))) ||
         ((line1 == evict_set_r) && (!known || (way[1] == evict_way_r))));
  endfunction

  // The builder checks an eviction one cycle late, to keep the compares off the write enable.
  // The unit holds line writes in the cycle of an eviction, so none slips through the gap.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) evict_valid_r <= 1'b0;
    else evict_valid_r <= i_evict_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_evict_valid) begin
      evict_set_r <= i_evict_set;
      evict_way_r <= i_evict_way;
    end
  end

  // blocks in flight
  always_comb begin
    for (int i = 0; i < FTQ_DEPTH; i++) evicted[i] = evict_hits(win_r[i], known_r[i], way_r[i]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ok_r <= '0;
      known_r <= '0;
    end else begin
      for (int i = 0; i < FTQ_DEPTH; i++) begin
        if (i_kill || evicted[i]) ok_r[i] <= 1'b0;
      end
      if (i_served_valid) ok_r[i_served_idx] <= 1'b0;
      if (i_blk_fire) known_r[i_blk_idx] <= 1'b1;
      if (i_fetch_fire) begin
        ok_r[i_fetch.ptr[FTQ_IDX_W-1:0]] <= i_enable && !i_fetch.bad && !i_kill;
        known_r[i_fetch.ptr[FTQ_IDX_W-1:0]] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fetch_fire) win_r[i_fetch.ptr[FTQ_IDX_W-1:0]] <= i_fetch.start[13:5];
    if (i_blk_fire) way_r[i_blk_idx] <= i_blk_way;
  end

  // collect the decoder groups of a block
  assign take = i_dec_valid && i_dec_ready;
  assign grp_ptr = i_dec_uop[0].ptr;
  assign grp_flushed = flush_hits_split(i_flush, i_squash, grp_ptr);
  assign starting = !(col_valid_r && (col_ptr_r == grp_ptr));
  assign base = starting ? '0 : col_count_r;
  assign grp_window = starting ? i_dec_uop[0].pc[VA_W-1:5] : col_window_r;
  assign grp_entry = starting ? i_dec_uop[0].pc[4:1] : col_entry_r;

  always_comb begin
    logic [4:0] last_abs;
    grp_count = (COUNT_W + 1)'(base);
    grp_bad   = !starting && col_bad_r;
    // a collection starts at the block's first parcel, after the block left the aligner input
    if (starting && (i_dec_uop[0].ofs != 5'(i_dec_uop[0].op.npar))) grp_bad = 1'b1;
    if (starting && !known_r[grp_ptr[FTQ_IDX_W-1:0]]) grp_bad = 1'b1;
    // lanes are placed by number, so a group with a gap is not built
    if ((i_dec_lane_valid & (i_dec_lane_valid + 1'b1)) != '0) grp_bad = 1'b1;
    for (int l = 0; l < DEC_WIDTH; l++) begin
      last_abs = 5'(grp_entry) + i_dec_uop[l].ofs;
      lane_item[l].op = i_dec_uop[l].op;
      lane_item[l].in1 = (i_dec_uop[l].pc[VA_W-1:5] != grp_window);
      lane_item[l].first = i_dec_uop[l].pc[4:1];
      lane_item[l].last = lane_item[l].in1 ? (last_abs - 5'd16) : last_abs;
      if (i_dec_lane_valid[l]) begin
        if ((i_dec_uop[l].op.cls == CLS_FAULT) || i_dec_uop[l].pc_bad) grp_bad = 1'b1;
        if (32'(grp_count) >= MAX_UOPS) grp_bad = 1'b1;
        grp_count = grp_count + 1'b1;
      end
    end
  end

  // Lanes are contiguous, so lane l lands on item base + l. A base of 16 or more places
  // nothing, and such a group is bad.
  always_comb begin
    placed[0] = '0;
    placed_valid[0] = '0;
    for (int l = 0; l < DEC_WIDTH; l++) begin
      placed[0][l] = lane_item[l];
      placed_valid[0][l] = i_dec_lane_valid[l];
    end
  end

  for (genvar b = 0; b < SHIFT_W; b++) begin : g_place
    for (genvar j = 0; j < MAX_UOPS; j++) begin : g_item
      if (j >= (1 << b)) begin : g_move
        assign placed[b+1][j] = base[b] ? placed[b][j-(1<<b)] : placed[b][j];
        assign placed_valid[b+1][j] = base[b] ? placed_valid[b][j-(1<<b)] : placed_valid[b][j];
      end else begin : g_fill
        assign placed[b+1][j] = base[b] ? '0 : placed[b][j];
        assign placed_valid[b+1][j] = !base[b] && placed_valid[b][j];
      end
    end
  end

  always_comb begin
    for (int j = 0; j < MAX_UOPS; j++) begin
      written[j] = placed_valid[SHIFT_W][j] && !base[COUNT_W-1];
      merged[j]  = written[j] ? placed[SHIFT_W][j] : col_item_r[j];
    end
  end

  // a block whose source ways did not come with it at the aligner input after its fetch has no
  // inclusion data, so it is not built
  assign complete = take && i_dec_last && !grp_flushed && !grp_bad &&
      ok_r[grp_ptr[FTQ_IDX_W-1:0]] && known_r[grp_ptr[FTQ_IDX_W-1:0]] && !i_kill &&
      !evicted[grp_ptr[FTQ_IDX_W-1:0]] && !wb_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_valid_r <= 1'b0;
    end else if (take) begin
      col_valid_r <= !i_dec_last && !grp_flushed;
    end else if (col_valid_r && flush_hits_split(i_flush, i_squash, col_ptr_r)) begin
      col_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      col_ptr_r <= grp_ptr;
      col_bad_r <= grp_bad;
      col_count_r <= grp_count[COUNT_W-1:0];
      col_window_r <= grp_window;
      col_entry_r <= grp_entry;
    end
    for (int j = 0; j < MAX_UOPS; j++) begin
      if (take && written[j]) col_item_r[j] <= placed[SHIFT_W][j];
    end
  end

  // write buffer: window 0, then window 1
  logic                                      wb_ok_now;
  logic                                      wb_last_phase;
  logic         [   MAX_UOPS-1:0]            member;
  logic         [   MAX_UOPS-1:0]            longer;
  logic         [   MAX_UOPS-1:0]            past_jump;
  logic         [   MAX_UOPS-1:0]            included;
  logic         [   MAX_UOPS-1:0][POS_W-1:0] pos;
  logic         [    COUNT_W-1:0]            line_count;
  logic         [      POS_W-1:0]            used;
  logic         [UC_WINDOW_W-1:0]            line_window;
  logic         [   MAX_UOPS-1:0]            in_window1;
  logic         [    COUNT_W-1:0]            count0;
  item_t        [   MAX_UOPS-1:0]            item1;
  logic         [            1:0]            line_len;
  knp_uc_tag_t                               line_tag;
  logic                                      wb_line_ok;
  logic                                      ln_load;

  // line register, one cycle ahead of the array write
  logic                                      ln_valid_r;
  knp_ftq_ptr_t                              ln_ptr_r;
  logic                                      ln_phase_r;
  logic         [            1:0][      1:0] ln_way_r;
  logic         [            8:0]            ln_window_r;
  knp_uc_tag_t                               ln_tag_r;
  logic         [    COUNT_W-1:0]            ln_count_r;
  item_t        [   MAX_UOPS-1:0]            ln_item_r;
  logic                                      ln_ok_now;
  knp_uc_key_t                               key_r;

  assign wb_ok_now = wb_ok_r && !i_kill && !flush_hits_split(
      i_flush, i_squash, wb_ptr_r
  ) && !evict_hits(
      wb_window_r[8:0], 1'b1, wb_way_r
  );

  always_comb begin
    count0 = '0;
    for (int j = 0; j < MAX_UOPS; j++) begin
      in_window1[j] = (j < 32'(wb_count_r)) && wb_item_r[j].in1;
      if ((j < 32'(wb_count_r)) && !wb_item_r[j].in1) count0 = count0 + 1'b1;
    end
  end
  assign wb_last_phase = wb_phase_r || (in_window1 == '0);

  // The second window's micro-ops move to the front after the first line is written. A count0
  // of 16 leaves no second line, so its top bit is not used.
  always_comb begin
    item1 = wb_item_r;
    for (int b = 0; b < SHIFT_W; b++) begin
      if (count0[b]) begin
        for (int j = 0; j < MAX_UOPS; j++) begin
          item1[j] = (j + (1 << b) < MAX_UOPS) ? item1[(j+(1<<b))%MAX_UOPS] : '0;
        end
      end
    end
  end

  // a line moves to the line register when that is free or written in this cycle
  assign wb_line_ok = wb_valid_r && wb_ok_now && i_enable;
  assign ln_load = wb_line_ok && (!ln_valid_r || i_wr_go);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_valid_r <= 1'b0;
    end else if (complete) begin
      wb_valid_r <= 1'b1;
    end else if (wb_valid_r && (!wb_line_ok || (ln_load && wb_last_phase))) begin
      wb_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (complete) begin
      wb_ok_r <= 1'b1;
      wb_ptr_r <= grp_ptr;
      wb_count_r <= grp_count[COUNT_W-1:0];
      wb_window_r <= grp_window;
      wb_item_r <= merged;
      wb_way_r <= way_r[grp_ptr[FTQ_IDX_W-1:0]];
      wb_phase_r <= 1'b0;
    end else if (ln_load && !wb_phase_r) begin
      wb_count_r <= wb_count_r - count0;
      wb_item_r  <= item1;
      wb_phase_r <= 1'b1;
    end
  end

  // The micro-ops of the line being written are items 0 on, in order. Each takes one slot, and
  // one more for a long immediate. A line ends at its first direct jump, so that a hit finds the
  // jump from the tag alone.
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int j = 0; j < MAX_UOPS; j++) begin
      member[j] = (j < 32'(wb_count_r)) && (wb_item_r[j].in1 == wb_phase_r);
      longer[j] = member[j] && !imm_is_short(wb_item_r[j].op);
      past_jump[j] = seen;
      seen = seen || (member[j] && is_direct_jump(wb_item_r[j].op));
    end
    for (int j = 0; j < MAX_UOPS; j++) begin
      pos[j] = POS_W'(j);
      for (int i = 0; i < j; i++) pos[j] = pos[j] + POS_W'(longer[i]);
      included[j] = member[j] && !past_jump[j] && ((32'(pos[j]) + 32'(longer[j])) < LINE_SLOTS);
    end
  end

  always_comb begin
    line_count = '0;
    used = '0;
    for (int j = 0; j < MAX_UOPS; j++) begin
      if (included[j]) begin
        line_count = line_count + 1'b1;
        used = used + 1'b1 + POS_W'(longer[j]);
      end
    end
  end

  assign line_window = wb_window_r + UC_WINDOW_W'(wb_phase_r);

  // tag of the line, without the key fields that come from i_csr at the write
  always_comb begin
    line_tag = '0;
    line_tag.window = line_window;
    line_tag.entry = wb_item_r[0].first;
    for (int j = 0; j < MAX_UOPS; j++) begin
      if (included[j]) begin
        line_tag.last = wb_item_r[j].last;
        line_tag.ends[wb_item_r[j].last] = 1'b1;
        if ((wb_item_r[j].op.npar == 2'd1) && (wb_item_r[j].op.fuse == FUSE_NONE)) begin
          line_tag.wide[wb_item_r[j].first] = 1'b1;
        end
        if (is_cfi(wb_item_r[j].op)) line_tag.cfi[wb_item_r[j].last] = 1'b1;
        if (is_direct_jump(wb_item_r[j].op)) begin
          line_tag.jump = 1'b1;
          line_tag.jump_first = wb_item_r[j].first;
          line_tag.jump_index = 4'(j);
        end
      end
    end
    if (32'(used) > 2 * SLOTS) line_len = 2'd3;
    else if (32'(used) > SLOTS) line_len = 2'd2;
    else line_len = 2'd1;
    line_tag.len = line_len;
  end

  // line register
  // The line is checked again in every cycle that it waits, against the same flush, kill and
  // eviction rules as the write buffer, so a delayed write keeps the build conditions. The
  // write follows a request one cycle later and is not checked again, so a flush in the write
  // cycle itself leaves the line written.
  assign ln_ok_now = !i_kill && !flush_hits_split(
      i_flush, i_squash, ln_ptr_r
  ) && !evict_hits(
      ln_window_r, 1'b1, ln_way_r
  );
  assign o_wr_req = ln_valid_r && ln_ok_now && i_enable;
  assign o_pending = wb_valid_r || ln_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ln_valid_r <= 1'b0;
    end else if (ln_load) begin
      ln_valid_r <= 1'b1;
    end else if (ln_valid_r && (!o_wr_req || i_wr_go)) begin
      ln_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ln_load) begin
      ln_ptr_r <= wb_ptr_r;
      ln_phase_r <= wb_phase_r;
      ln_way_r <= wb_way_r;
      ln_window_r <= wb_window_r[8:0];
      ln_tag_r <= line_tag;
      ln_count_r <= line_count;
      ln_item_r <= wb_item_r;
    end
  end

  // The key of the write is that of the request cycle. A csr change comes with a flush of every
  // block, which stops any request in its cycle, so the key is the one the block was fetched with.
  always_ff @(posedge i_clk) begin
    key_r <= i_key;
  end

  always_comb begin
    o_wr_tag = ln_tag_r;
    o_wr_tag.asid = key_r.asid;
    o_wr_tag.priv = key_r.priv;
    o_wr_tag.mode = key_r.mode;
  end
  assign o_wr_len = ln_tag_r.len;

  // micro-op j of the line goes to slot j
  always_comb begin
    for (int k = 0; k < DATA_WAYS; k++) begin
      for (int s = 0; s < SLOTS; s++) begin
        o_wr_data[k][s] = '0;
        if (k * SLOTS + s < MAX_UOPS) begin
          o_wr_data[k][s].op = ln_item_r[(k*SLOTS+s)%MAX_UOPS].op;
          o_wr_data[k][s].first = ln_item_r[(k*SLOTS+s)%MAX_UOPS].first;
        end
      end
    end
  end

  // inclusion: the source line of the window and, for a straddler out of an upper half, the next
  assign o_wr_set = ln_tag_r.window[SET_W-1:0];
  assign o_wr_alias = {ln_tag_r.entry, ln_tag_r.window[SET_W+:ALIAS_W-4]};
  assign o_wr_ic_hi = ln_tag_r.window[8:SET_W];
  assign o_wr_ic_way = ln_way_r[ln_phase_r];
  assign o_wr_spill = !ln_phase_r && (ln_tag_r.last == 5'd16) && ln_tag_r.window[0];
  assign o_wr_spill_way = ln_way_r[1];

  // monitor: the micro-ops of a line are its first count items
  assign o_line_wr_valid = i_wr_go;
  always_comb begin
    o_line_wr = '0;
    o_line_wr.window = ln_tag_r.window;
    o_line_wr.entry = ln_tag_r.entry;
    o_line_wr.last = ln_tag_r.last;
    o_line_wr.straddle = (ln_tag_r.last == 5'd16);
    o_line_wr.asid = key_r.asid;
    o_line_wr.priv = key_r.priv;
    o_line_wr.mode = key_r.mode;
    o_line_wr.count = 5'(ln_count_r);
    for (int j = 0; j < MAX_UOPS; j++) begin
      if (j < 32'(ln_count_r)) begin
        o_line_wr.uop[j].op = ln_item_r[j].op;
        o_line_wr.uop[j].first = 5'(ln_item_r[j].first);
        o_line_wr.uop[j].last = ln_item_r[j].last;
      end
    end
  end

  logic unused;
  assign unused = ^key_r.window;

`ifndef FORMAL
  a_dec_lanes_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_valid |-> ((i_dec_lane_valid & (i_dec_lane_valid + 1'b1)) == '0));

  a_write_when_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_go |-> ln_valid_r);

  a_write_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_go |-> $past(o_wr_req));

  a_line_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ln_load |-> (line_count != '0));

  a_jump_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ln_load && line_tag.jump) |-> ((COUNT_W'(line_tag.jump_index) + 1'b1 == line_count) &&
      is_direct_jump(
      wb_item_r[line_tag.jump_index].op
  )));

  // the lookup adds only the low bits of a jump's immediate
  a_jump_imm_short :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ln_load && line_tag.jump) |-> (wb_item_r[line_tag.jump_index].op.imm ==
      IMM_W'($signed(
      wb_item_r[line_tag.jump_index].op.imm[UC_JUMP_IMM_W-1:0]
  ))));

  a_second_window_no_straddle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_wr_go && ln_phase_r) |-> (o_wr_tag.last < 5'd16));
`endif

endmodule
