module knp_uc
  import knp_pkg::*;
  import knp_uop_pkg::*;
  import knp_uc_pkg::*;
#(
    parameter int unsigned SETS  = 64,
    parameter int unsigned WAYS  = 8,
    parameter int unsigned SLOTS = 8
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input knp_csr_t i_csr,
    input logic     i_enable,

    // fetch requests
    input  logic           i_fetch_valid,
    input  knp_fetch_req_t i_fetch,
    output logic           o_fetch_ready,
    output logic           o_fetch_open,
    input  knp_flush_t     i_flush,
    input  knp_flush_t     i_squash,

    // prediction of the block in c2
    output knp_ftq_ptr_t o_pred_rd_ptr,
    input  knp_pred_t    i_pred_rd,
    input  logic         i_s2_valid,
    input  knp_ftq_ptr_t i_s2_ptr,
    input  knp_pred_t    i_s2_pred,

    output logic [FTQ_DEPTH-1:0] o_served,
    output logic [FTQ_DEPTH-1:0] o_served_past,

    // s3 override of a started block
    input  logic      i_trim_valid,
    input  knp_trim_t i_trim,
    output logic      o_trim_fail,

    // override at a hit
    output logic             o_redirect_valid,
    output knp_pd_redirect_t o_redirect,

    // stream into the queue
    output logic                    o_valid,
    output logic     [UC_WIDTH-1:0] o_lane_valid,
    output knp_uop_t [UC_WIDTH-1:0] o_uop,
    output logic                    o_last,
    input  logic                    i_ready,

    // decoder stream
    input logic                     i_dec_valid,
    input logic     [DEC_WIDTH-1:0] i_dec_lane_valid,
    input knp_uop_t [DEC_WIDTH-1:0] i_dec_uop,
    input logic                     i_dec_last,
    input logic                     i_dec_ready,

    // blocks at the aligner input
    input logic           i_blk_valid,
    input knp_fetch_blk_t i_blk,
    input logic           i_blk_ready,

    // invalidation
    input logic              i_fence_i,
    input logic              i_flush_all,
    input logic              i_sfence_valid,
    input logic              i_sfence_asid_valid,
    input logic [ASID_W-1:0] i_sfence_asid,
    input logic              i_evict_valid,
    input logic [       7:0] i_evict_set,
    input logic [       1:0] i_evict_way,

    // events and monitors
    output logic         o_miss,
    output logic         o_line_wr_valid,
    output knp_uc_line_t o_line_wr
);

  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned ROWS = SETS / 2;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned WAY_W = $clog2(WAYS);
  localparam int unsigned LINE_UOPS = (UC_CHAIN * SLOTS < WINDOW_PARCELS) ? UC_CHAIN * SLOTS :
                                      WINDOW_PARCELS;
  localparam int unsigned DATA_WAYS = (LINE_UOPS + SLOTS - 1) / SLOTS;
  localparam int unsigned IC_HI_W = 9 - SET_W;
  localparam int unsigned ALIAS_W = 10;

  // lookup result carried from c2 to c3
  typedef struct packed {
    logic                               hit;
    logic [1:0][UC_CHAIN-1:0][WAYS-1:0] sel;
    logic [4:0]                         block_end;
    logic [4:0]                         count0;
    logic [4:0]                         count1;
    logic                               taken;
    logic                               fix;
    knp_pred_t                          fix_pred;
  } result_t;

  // invalidation
  logic                                                       kill_all;
  logic                                                       kill;

  // c1
  logic                                                       fetch_fire;
  logic                                                       lookup_on;
  logic                                                       rd_valid;
  logic          [             1:0][    SET_W-1:0]            fetch_set;
  logic          [             1:0][    ROW_W-1:0]            rd_row;
  logic          [             1:0][    SET_W-1:0]            rd_set;
  knp_uc_key_t   [             1:0]                           rd_key;
  logic                                                       array_rd;
  logic          [             1:0][    ROW_W-1:0]            array_row;

  // c2
  logic                                                       c2_valid_r;
  logic                                                       c2_first_r;
  logic                                                       c2_lookup_r;
  logic                                                       c2_enable_r;
  knp_ftq_ptr_t                                               c2_ptr_r;
  knp_vaddr_t                                                 c2_start_r;
  knp_uc_reach_t                                              c2_reach_r;
  knp_uc_key_t   [             1:0]                           c2_key_r;
  logic          [             1:0]                           c2_holds0_r;
  logic          [             1:0][     WAYS-1:0]            c2_valid_ways_r;
  result_t                                                    c2_result_r;
  logic          [             1:0][    SET_W-1:0]            c2_set;
  logic          [             1:0][    ROW_W-1:0]            c2_row;
  logic                                                       c2_parity;
  logic                                                       c2_flushed;
  logic                                                       c2_live;
  logic                                                       c2_stall;
  logic                                                       c2_move;
  logic                                                       c2_hit_new;
  logic                                                       c2_hit_any;
  logic                                                       c2_decide;
  logic                                                       fall_hit;
  logic          [WINDOW_PARCELS:0]                           ofs_hit;
  logic                                                       hit_rd;
  logic                                                       hit_s2;
  logic                                                       c2_use_s2;
  knp_vaddr_t                                                 c2_target;
  knp_uc_key_t                                                build_key;
  result_t                                                    lookup;
  result_t                                                    c2_result;
  knp_uc_tag_t   [             1:0][     WAYS-1:0]            c2_tag;
  logic          [             1:0][DATA_WAYS-1:0][WAY_W-1:0] c2_way;
  knp_uc_data_t  [             1:0][DATA_WAYS-1:0][SLOTS-1:0] c2_chain;
  knp_uc_data_t  [             1:0][DATA_WAYS-1:0][SLOTS-1:0] c2_data;

  // c3
  logic                                                       c3_valid_r;
  logic                                                       c3_fix_r;
  knp_ftq_ptr_t                                               c3_ptr_r;
  knp_vaddr_t                                                 c3_start_r;
  logic          [             4:0]                           c3_count0_r;
  logic          [             4:0]                           c3_count1_r;
  logic                                                       c3_taken_r;
  knp_vaddr_t                                                 c3_target_r;
  knp_pred_t                                                  c3_fix_pred_r;
  knp_uc_data_t  [             1:0][DATA_WAYS-1:0][SLOTS-1:0] c3_data_r;
  logic                                                       c3_accept;
  logic                                                       c3_fixed_r;
  logic          [    UC_WIDTH-1:0]                           c3_lane_valid;

  // trim of a decision taken with the s2 prediction
  logic                                                       c2_trim_port;
  logic                                                       c2_trim_r;
  knp_trim_t                                                  c2_trim_rec_r;
  logic                                                       c2_trim_any;
  knp_trim_t                                                  c2_trim_rec;
  logic                                                       c3_trim_port;
  logic                                                       c3_trim_r;
  logic                                                       c3_trim_new_r;
  knp_trim_t                                                  c3_trim_rec_r;
  logic                                                       c3_trim_any;
  knp_trim_t                                                  c3_trim_rec;
  logic                                                       c3_trim_at_end;
  logic                                                       c3_trim_apply;
  logic                                                       trim_fail_r;

  logic          [   FTQ_DEPTH-1:0]                           served_r;

  // arrays and state
  knp_uc_tag_t   [             1:0][     WAYS-1:0]            tag;
  knp_uc_data_t  [             1:0][     WAYS-1:0][SLOTS-1:0] data;
  logic                                                       sweep_busy;
  logic                                                       sweep_rd_valid;
  logic          [       SET_W-1:0]                           sweep_rd_set;
  logic          [             1:0][     WAYS-1:0]            rd_valid_ways;

  // builder
  logic                                                       wb_pending;
  logic                                                       wr_req;
  logic                                                       wr_go_nxt;
  logic                                                       wr_go_r;
  logic                                                       wr_go;
  logic          [       SET_W-1:0]                           wr_set;
  logic          [             1:0]                           wr_len;
  knp_uc_tag_t                                                wr_tag;
  knp_uc_data_t  [   DATA_WAYS-1:0][    SLOTS-1:0]            wr_data;
  logic          [     ALIAS_W-1:0]                           wr_alias;
  logic          [     IC_HI_W-1:0]                           wr_ic_hi;
  logic          [             1:0]                           wr_ic_way;
  logic                                                       wr_spill;
  logic          [             1:0]                           wr_spill_way;
  logic          [    UC_CHAIN-1:0][    WAY_W-1:0]            wr_way;

  function automatic logic ofs_hit_at(logic [WINDOW_PARCELS:0] hits, knp_ofs_t ofs);
    logic [(1<<OFS_W)-1:0] every;
    every = '0;
    every[WINDOW_PARCELS:0] = hits;
    return every[ofs];
  endfunction

  assign kill_all = i_fence_i || i_flush_all;
  assign kill = kill_all || i_sfence_valid;

  // c1: both windows of the block, every way
  assign fetch_fire = i_fetch_valid && o_fetch_ready;
  assign lookup_on = i_enable && !i_fetch.bad && !sweep_busy && !kill;
  assign rd_valid = fetch_fire && lookup_on;
  assign fetch_set[0] = i_fetch.start[5+:SET_W];
  assign fetch_set[1] = fetch_set[0] + 1'b1;
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      rd_set[p] = (fetch_set[0][0] == 1'(p)) ? fetch_set[0] : fetch_set[1];
      rd_row[p] = ROW_W'(rd_set[p] >> 1);
    end
  end

  // The key of each array parity is the window of the set it reads, so the tags are compared
  // where they arrive and no select by parity sits in front of the compare. The key is taken at
  // the fetch handshake, which keeps i_csr out of the compare. A csr change comes with a flush of
  // every block, which also drops the block fetched in that cycle.
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      rd_key[p].window = i_fetch.start[VA_W-1:5] + UC_WINDOW_W'(i_fetch.start[5] != 1'(p));
      rd_key[p].asid   = i_csr.asid;
      rd_key[p].priv   = i_csr.priv;
      rd_key[p].mode   = i_csr.satp_mode;
    end
  end

  // new lookups wait while c2 holds array data, and while a line write is due
  assign o_fetch_open  = i_rst_n && !(wb_pending && !sweep_busy);
  assign o_fetch_ready = o_fetch_open && !c2_stall;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c2_valid_r <= 1'b0;
      c2_first_r <= 1'b0;
    end else if (c2_stall) begin
      c2_valid_r <= 1'b1;
      c2_first_r <= 1'b0;
    end else begin
      c2_valid_r <= fetch_fire && !flush_hits_split(i_flush, i_squash, i_fetch.ptr);
      c2_first_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_fire) begin
      c2_lookup_r <= rd_valid;
      c2_enable_r <= i_enable;
      c2_ptr_r <= i_fetch.ptr;
      c2_start_r <= i_fetch.start;
      c2_reach_r <= reach_of(i_fetch.start[11:1]);
      c2_key_r <= rd_key;
      c2_holds0_r <= {i_fetch.start[5], !i_fetch.start[5]};
      c2_valid_ways_r <= rd_valid_ways;
    end
    if (c2_valid_r && c2_first_r) c2_result_r <= c2_result;
  end

  // c2: tag compare, chain and reach check against the newest prediction
  assign o_pred_rd_ptr = c2_ptr_r;
  assign c2_use_s2 = i_s2_valid && (i_s2_ptr == c2_ptr_r);
  assign c2_target = c2_use_s2 ? i_s2_pred.target : i_pred_rd.target;
  assign c2_set[0] = c2_start_r[5+:SET_W];
  assign c2_set[1] = c2_set[0] + 1'b1;
  assign c2_parity = c2_set[0][0];
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      c2_row[p] = (c2_parity == 1'(p)) ? ROW_W'(c2_set[0] >> 1) : ROW_W'(c2_set[1] >> 1);
    end
  end

  // tags in window order, for the checkers only
  assign c2_tag[0] = tag[c2_parity];
  assign c2_tag[1] = tag[!c2_parity];

  always_comb begin
    build_key.window = '0;
    build_key.asid   = i_csr.asid;
    build_key.priv   = i_csr.priv;
    build_key.mode   = i_csr.satp_mode;
  end

  knp_uc_lookup #(
      .WAYS (WAYS),
      .SLOTS(SLOTS)
  ) u_lookup (
      .i_start   (c2_start_r),
      .i_reach   (c2_reach_r),
      .i_key     (c2_key_r),
      .i_first   (c2_holds0_r),
      .i_pred_rd (i_pred_rd),
      .i_pred_s2 (i_s2_pred),
      .i_use_s2  (c2_use_s2),
      .i_tag     (tag),
      .i_valid   (c2_valid_ways_r),
      .i_data    (data),
      .o_fall_hit(fall_hit),
      .o_ofs_hit (ofs_hit),
      .o_sel     (lookup.sel),
      .o_end     (lookup.block_end),
      .o_count0  (lookup.count0),
      .o_count1  (lookup.count1),
      .o_taken   (lookup.taken),
      .o_fix     (lookup.fix),
      .o_fix_pred(lookup.fix_pred)
  );

  // Both predictions select their end check from the lookup's terms, and the bypass compare then
  // picks one bit, so the ports that arrive late pass through a few gates only.
  assign hit_rd = fall_hit || (i_pred_rd.taken && ofs_hit_at(ofs_hit, i_pred_rd.end_ofs));
  assign hit_s2 = fall_hit || (i_s2_pred.taken && ofs_hit_at(ofs_hit, i_s2_pred.end_ofs));
  assign lookup.hit = c2_use_s2 ? hit_s2 : hit_rd;

  // the decision of the first c2 cycle stands while c2 waits
  assign c2_decide = c2_valid_r && c2_first_r && c2_lookup_r && !sweep_busy;
  assign c2_hit_any = c2_decide && lookup.hit && !kill;
  assign c2_hit_new = c2_hit_any && !c2_flushed;

  always_comb begin
    c2_result = c2_first_r ? lookup : c2_result_r;
    c2_result.hit = c2_first_r ? c2_hit_new : c2_result_r.hit;
  end

  // Trim of a decision that c2 or c3 holds. A decision of the trim cycle reads the final prediction
  // and needs none. One with a fix of its own is left alone, because its override replaces the
  // prediction and the trim with it. The trim is kept with the decision and applied in c3.
  assign c2_trim_port = i_trim_valid && (i_trim.ptr == c2_ptr_r) && c2_valid_r && !c2_first_r &&
      !c2_result.fix;
  assign c2_trim_any = c2_trim_port || c2_trim_r;
  assign c2_trim_rec = c2_trim_port ? i_trim : c2_trim_rec_r;
  assign c3_trim_port = i_trim_valid && (i_trim.ptr == c3_ptr_r) && c3_valid_r && !c3_fixed_r;
  assign c3_trim_any = c3_trim_port || c3_trim_r;
  assign c3_trim_rec = c3_trim_port ? i_trim : c3_trim_rec_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) c2_trim_r <= 1'b0;
    else c2_trim_r <= c2_stall && c2_trim_any;
  end

  always_ff @(posedge i_clk) begin
    if (c2_trim_port) c2_trim_rec_r <= i_trim;
  end

  assign c2_flushed = flush_hits_split(i_flush, i_squash, c2_ptr_r);
  assign c2_live = c2_valid_r && !c2_flushed;
  assign c3_accept = !c3_valid_r || i_ready;
  assign c2_move = c2_live && c2_result.hit && c3_accept;
  assign c2_stall = c2_live && c2_result.hit && !c3_accept;

  // chain data of both windows
  // Each array parity is selected by way number, and the two results are then put in window
  // order. A position that matched no way reads way 0, which only lanes past the block use.
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < DATA_WAYS; k++) begin
        c2_way[p][k] = '0;
        for (int w = 0; w < WAYS; w++) begin
          if (c2_result.sel[c2_parity^1'(p)][k][w]) c2_way[p][k] = c2_way[p][k] | WAY_W'(w);
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < DATA_WAYS; k++) c2_chain[p][k] = data[p][c2_way[p][k]];
    end
  end

  assign c2_data[0] = c2_chain[c2_parity];
  assign c2_data[1] = c2_chain[!c2_parity];

  // served blocks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      served_r <= '0;
    end else begin
      if (fetch_fire) served_r[i_fetch.ptr[FTQ_IDX_W-1:0]] <= 1'b0;
      if (c2_hit_new) served_r[c2_ptr_r[FTQ_IDX_W-1:0]] <= 1'b1;
    end
  end

  always_comb begin
    o_served = served_r;
    // A flushed block may show as served, to keep the flush pointer off the I-cache's
    // wait queue. The I-cache drops a flushed block whatever the flag says.
    if (c2_hit_any) o_served[c2_ptr_r[FTQ_IDX_W-1:0]] = 1'b1;
    if (!i_rst_n) o_served = '0;
  end

  // the same flags without the decision of this cycle, for paths that cannot wait for it
  assign o_served_past = i_rst_n ? served_r : '0;

  assign o_miss = i_rst_n && c2_valid_r && c2_first_r && c2_enable_r && !c2_hit_new && !c2_flushed;

  // c3
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c3_valid_r <= 1'b0;
      c3_fix_r   <= 1'b0;
    end else if (c3_accept || flush_hits_split(i_flush, i_squash, c3_ptr_r)) begin
      c3_valid_r <= c2_move;
      c3_fix_r   <= c2_move && c2_result.fix;
    end else begin
      c3_fix_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c3_trim_r <= 1'b0;
      c3_trim_new_r <= 1'b0;
      trim_fail_r <= 1'b0;
    end else begin
      if (c2_move) begin
        c3_trim_r <= c2_trim_any;
        c3_trim_new_r <= c2_trim_any;
      end else begin
        c3_trim_r <= c3_trim_any;
        c3_trim_new_r <= 1'b0;
      end

      // refused once, when the trim first meets the decision in c3
      trim_fail_r <= c3_valid_r && (c3_trim_port || c3_trim_new_r) && c3_trim_rec.taken &&
          !c3_trim_at_end && !flush_hits_split(
          i_flush, i_squash, c3_ptr_r
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (c2_move) c3_trim_rec_r <= c2_trim_rec;
    else if (c3_trim_port) c3_trim_rec_r <= i_trim;
  end

  assign c3_trim_apply = c3_trim_any && (!c3_trim_rec.taken || c3_trim_at_end);
  assign o_trim_fail   = trim_fail_r;

  always_ff @(posedge i_clk) begin
    if (c2_move) begin
      c3_ptr_r <= c2_ptr_r;
      c3_start_r <= c2_start_r;
      c3_count0_r <= c2_result.count0;
      c3_count1_r <= c2_result.count1;
      c3_taken_r <= c2_result.taken;
      // a taken fix is a jump override, whose target replaces the prediction's
      c3_target_r <= (c2_result.fix && c2_result.fix_pred.taken) ? c2_result.fix_pred.target :
          c2_target;
      c3_fix_pred_r <= c2_result.fix_pred;
      c3_fixed_r <= c2_result.fix;
      c3_data_r <= c2_data;
    end
  end

  knp_uc_compact #(
      .SLOTS(SLOTS)
  ) u_compact (
      .i_ptr        (c3_ptr_r),
      .i_start      (c3_start_r),
      .i_count0     (c3_count0_r),
      .i_count1     (c3_count1_r),
      .i_taken      (c3_taken_r),
      .i_target     (c3_target_r),
      .i_data       (c3_data_r),
      .i_trim_valid (c3_trim_apply),
      .i_trim_end   (c3_trim_rec.end_ofs),
      .i_trim_taken (c3_trim_rec.taken),
      .i_trim_target(c3_trim_rec.target),
      .o_trim_at_end(c3_trim_at_end),
      .o_lane_valid (c3_lane_valid),
      .o_uop        (o_uop)
  );

  assign o_valid = i_rst_n && c3_valid_r;
  assign o_lane_valid = o_valid ? c3_lane_valid : '0;
  assign o_last = 1'b1;
  assign o_redirect_valid = i_rst_n && c3_valid_r && c3_fix_r;
  assign o_redirect.ptr = c3_ptr_r;
  assign o_redirect.pred = c3_fix_pred_r;

  // arrays
  // Read data is valid for one cycle only, so a stalled c2 reads its rows again
  // for the next cycle. Fetch, sweep and line writes wait while c2 holds.
  assign array_rd = i_rst_n && (rd_valid || c2_stall);
  assign array_row = c2_stall ? c2_row : rd_row;

  // The write is decided a cycle ahead, so the redirect and the way choice reach only flops on
  // their way to the arrays. C2 and the sweep are idle in the decision cycle, and fetch is held
  // while the line waits, so both stay idle in the write cycle. The decision skips an eviction
  // cycle, because the builder sees the eviction one cycle later.
  assign wr_go_nxt = wr_req && !wr_go_r && !sweep_busy && !c2_valid_r && !i_evict_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wr_go_r <= 1'b0;
    else wr_go_r <= wr_go_nxt;
  end

  assign wr_go = i_rst_n && wr_go_r;

  knp_uc_array #(
      .SETS (SETS),
      .WAYS (WAYS),
      .SLOTS(SLOTS)
  ) u_array (
      .i_clk         (i_clk),
      .i_rd_valid    (array_rd),
      .i_rd_row      (array_row),
      .i_sweep_valid (sweep_rd_valid),
      .i_sweep_parity(sweep_rd_set[0]),
      .i_sweep_row   (ROW_W'(sweep_rd_set >> 1)),
      .i_wr_valid    (wr_go),
      .i_wr_parity   (wr_set[0]),
      .i_wr_row      (ROW_W'(wr_set >> 1)),
      .i_wr_len      (wr_len),
      .i_wr_way      (wr_way),
      .i_wr_tag      (wr_tag),
      .i_wr_data     (wr_data),
      .o_tag         (tag),
      .o_data        (data)
  );

  knp_uc_state #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_state (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_rd_set           (rd_set),
      .o_rd_valid         (rd_valid_ways),
      .i_kill_all         (kill_all),
      .i_sfence_valid     (i_sfence_valid),
      .i_sfence_asid_valid(i_sfence_asid_valid),
      .i_sfence_asid      (i_sfence_asid),
      .i_evict_valid      (i_evict_valid),
      .i_evict_set        (i_evict_set),
      .i_evict_way        (i_evict_way),
      .i_sweep_hold       (c2_valid_r && c2_lookup_r),
      .o_sweep_busy       (sweep_busy),
      .o_sweep_rd_valid   (sweep_rd_valid),
      .o_sweep_rd_set     (sweep_rd_set),
      .i_tag              (tag),
      .i_wr_valid         (wr_go),
      .i_wr_set           (wr_set),
      .i_wr_len           (wr_len),
      .i_wr_alias         (wr_alias),
      .i_wr_ic_hi         (wr_ic_hi),
      .i_wr_ic_way        (wr_ic_way),
      .i_wr_spill         (wr_spill),
      .i_wr_spill_way     (wr_spill_way),
      .o_wr_way           (wr_way)
  );

  knp_uc_build #(
      .SETS (SETS),
      .SLOTS(SLOTS)
  ) u_build (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_enable        (i_enable),
      .i_key           (build_key),
      .i_fetch_fire    (fetch_fire),
      .i_fetch         (i_fetch),
      .i_served_valid  (c2_hit_new),
      .i_served_idx    (c2_ptr_r[FTQ_IDX_W-1:0]),
      .i_blk_fire      (i_blk_valid && i_blk_ready),
      .i_blk_idx       (i_blk.ptr[FTQ_IDX_W-1:0]),
      .i_blk_way       (i_blk.way),
      .i_flush         (i_flush),
      .i_squash        (i_squash),
      .i_kill          (kill),
      .i_evict_valid   (i_evict_valid),
      .i_evict_set     (i_evict_set),
      .i_evict_way     (i_evict_way),
      .i_dec_valid     (i_dec_valid),
      .i_dec_lane_valid(i_dec_lane_valid),
      .i_dec_uop       (i_dec_uop),
      .i_dec_last      (i_dec_last),
      .i_dec_ready     (i_dec_ready),
      .o_pending       (wb_pending),
      .o_wr_req        (wr_req),
      .i_wr_go         (wr_go),
      .o_wr_set        (wr_set),
      .o_wr_len        (wr_len),
      .o_wr_tag        (wr_tag),
      .o_wr_data       (wr_data),
      .o_wr_alias      (wr_alias),
      .o_wr_ic_hi      (wr_ic_hi),
      .o_wr_ic_way     (wr_ic_way),
      .o_wr_spill      (wr_spill),
      .o_wr_spill_way  (wr_spill_way),
      .o_line_wr_valid (o_line_wr_valid),
      .o_line_wr       (o_line_wr)
  );

  // unused parts of the block
  logic unused;
  assign unused = ^{i_csr.satp_ppn, i_csr.pmpcfg, i_csr.pmpaddr, i_blk.ptr[FTQ_PTR_W-1:FTQ_IDX_W], i_blk.start, i_blk.bad, i_blk.parcel, i_blk.pd, i_blk.fault, c2_result.block_end, c2_tag, c3_trim_rec.ptr};

`ifndef FORMAL
  a_fetch_ready_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> (!o_fetch_ready && !o_valid && !o_redirect_valid));

  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> (!o_line_wr_valid && !o_miss && (o_served == '0)));

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_valid && !i_ready && !flush_hits_split(
      i_flush, i_squash, c3_ptr_r
  )) |=> (o_valid && (($stable(
      o_uop
  ) && $stable(
      o_lane_valid
  )) || c3_trim_port)));

  a_out_lanes_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> ((o_lane_valid & (o_lane_valid + 1'b1)) == '0) && o_lane_valid[0]);

  a_no_hit_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c2_hit_new |-> !sweep_busy);

  a_no_hit_in_kill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c2_hit_new |-> !kill);

  for (genvar x = 0; x < 2; x++) begin : g_chain_assert
    for (genvar k = 0; k < UC_CHAIN; k++) begin : g_pos
      a_one_way_per_position :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (c2_valid_r && c2_first_r && c2_lookup_r) |-> $onehot0(
          lookup.sel[x][k]
      ));
    end
  end

  a_stall_holds_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c2_stall |-> !o_fetch_ready);

  a_served_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (c2_valid_r && !c2_first_r) |-> o_served[c2_ptr_r[FTQ_IDX_W-1:0]]);

  a_data_read_for_c2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (c2_live && c2_result.hit) |-> ($past(
      array_rd
  ) && ($past(
      array_row
  ) == c2_row)));

  a_write_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_go |-> (!fetch_fire && !sweep_rd_valid));

  a_write_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_go |-> (!array_rd && !c2_valid_r));

  // the flush carries the squash except under a back-end redirect
  a_squash_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_flush.valid && i_flush.all) |-> (i_squash == i_flush));

`endif

endmodule
