module knp_icache_data
  import knp_pkg::*;
#(
    parameter int unsigned WAYS = 4,
    parameter int unsigned SETS = 256,
    localparam int unsigned WAY_W = $clog2(WAYS),
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned TAG_W = PA_W - 12,
    localparam int unsigned HALF_PARCELS = WINDOW_PARCELS,
    localparam int unsigned HALF_W = HALF_PARCELS * PARCEL_W,
    localparam int unsigned HALF_PD_W = HALF_PARCELS * $bits(knp_pd_t),
    localparam int unsigned LINE_W = 2 * HALF_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // c1 read of two consecutive halves
    input logic             i_rd_valid,
    input logic [SET_W-1:0] i_rd_set,
    input logic             i_rd_upper,
    input logic             i_rd_data,

    // c2 read data, half 0 holds the first parcel
    output logic [WAYS-1:0][    TAG_W-1:0] o_tag_a,
    output logic [WAYS-1:0][    TAG_W-1:0] o_tag_b,
    output logic [WAYS-1:0]                o_valid_a,
    output logic [WAYS-1:0]                o_valid_b,
    output logic [WAYS-1:0][   HALF_W-1:0] o_half0_data,
    output logic [WAYS-1:0][   HALF_W-1:0] o_half1_data,
    output logic [WAYS-1:0][HALF_PD_W-1:0] o_half0_pd,
    output logic [WAYS-1:0][HALF_PD_W-1:0] o_half1_pd,

    // replacement update from c2 hits
    input  logic [1:0]            i_touch_valid,
    input  logic [1:0][SET_W-1:0] i_touch_set,
    input  logic [1:0][WAY_W-1:0] i_touch_way,
    output logic [1:0]            o_touch_pf,

    // line fill, kept in the fill register while a read has the arrays
    input  logic              i_fill_valid,
    input  logic [ SET_W-1:0] i_fill_set,
    input  logic [ TAG_W-1:0] i_fill_tag,
    input  logic [LINE_W-1:0] i_fill_line,
    input  logic              i_fill_pf,
    input  logic              i_fill_defer,
    output logic              o_held_valid,
    output logic [ SET_W-1:0] o_held_set,
    output logic [ TAG_W-1:0] o_held_tag,

    input logic i_fence,

    output logic             o_evict_valid,
    output logic [SET_W-1:0] o_evict_set,
    output logic [WAY_W-1:0] o_evict_way
);

  localparam int unsigned ROWS = SETS / 2;
  localparam int unsigned ROW_W = SET_W - 1;
  localparam int unsigned PLRU_W = WAYS - 1;

  logic [SETS-1:0][WAYS-1:0] valid_r;
  logic [SETS-1:0][WAYS-1:0] valid_nxt;
  logic [SETS-1:0][PLRU_W-1:0] plru_r;
  logic [SETS-1:0][PLRU_W-1:0] plru_nxt;
  logic [SETS-1:0][WAYS-1:0] prefetched_r;
  logic [SETS-1:0][WAYS-1:0] prefetched_nxt;
  logic rd_data;

  logic [SET_W-1:0] set_next;
  logic [SET_W-1:0] lo_set;
  logic [ROW_W-1:0] even_row;
  logic [ROW_W-1:0] odd_row;
  logic rd_upper_r;
  logic rd_odd_r;
  logic [WAYS-1:0] valid_a_r;
  logic [WAYS-1:0] valid_b_r;

  // fill register
  logic held_valid_r;
  logic [SET_W-1:0] held_set_r;
  logic [TAG_W-1:0] held_tag_r;
  logic [LINE_W-1:0] held_line_r;
  logic held_pf_r;
  logic held_load;
  logic write;
  logic [SET_W-1:0] write_set;
  logic [TAG_W-1:0] write_tag;
  logic [LINE_W-1:0] write_line;
  logic write_pf;

  logic [WAY_W-1:0] victim;
  logic [WAYS-1:0] fill_valid_ways;
  logic [HALF_PD_W-1:0] fill_pd_lo;
  logic [HALF_PD_W-1:0] fill_pd_hi;

  logic [WAYS-1:0][TAG_W-1:0] tag_even;
  logic [WAYS-1:0][TAG_W-1:0] tag_odd;
  logic [WAYS-1:0][HALF_W-1:0] data_lo;
  logic [WAYS-1:0][HALF_W-1:0] data_hi;
  logic [WAYS-1:0][HALF_PD_W-1:0] pd_lo;
  logic [WAYS-1:0][HALF_PD_W-1:0] pd_hi;

  // tree pseudo-lru: bit 0 picks the pair, bits 1 and 2 the way in it
  function automatic logic [PLRU_W-1:0] plru_touch(logic [PLRU_W-1:0] p, logic [WAY_W-1:0] w);
    logic [PLRU_W-1:0] n;
    n = p;
    n[0] = !w[1];
    if (w[1]) n[2] = !w[0];
    else n[1] = !w[0];
    return n;
  endfunction

  function automatic logic [WAY_W-1:0] plru_victim(logic [PLRU_W-1:0] p);
    return p[0] ? {1'b1, p[2]} : {1'b0, p[1]};
  endfunction

  // read addresses: the lower half comes from the next set when the access
  // starts in an upper half
  assign set_next = i_rd_set + 1'b1;
  assign lo_set   = i_rd_upper ? set_next : i_rd_set;
  assign even_row = i_rd_set[0] ? set_next[SET_W-1:1] : i_rd_set[SET_W-1:1];
  assign odd_row  = i_rd_set[SET_W-1:1];

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      rd_upper_r <= i_rd_upper;
      rd_odd_r   <= i_rd_set[0];
      valid_a_r  <= valid_r[i_rd_set];
      valid_b_r  <= valid_r[set_next];
    end
  end

  // The held line is written first. A line that arrives while a read has the arrays, or while
  // the register is written, takes the register. When a deferred cycle meets a held line and a
  // new one, the held line is dropped, and blocks that need it miss and fetch it again.
  assign write = i_rst_n && !i_fill_defer && !i_fence && (held_valid_r || i_fill_valid);
  assign held_load = i_fill_valid && (i_fill_defer || held_valid_r);
  assign write_set = held_valid_r ? held_set_r : i_fill_set;
  assign write_tag = held_valid_r ? held_tag_r : i_fill_tag;
  assign write_line = held_valid_r ? held_line_r : i_fill_line;
  assign write_pf = held_valid_r ? held_pf_r : i_fill_pf;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_fence) begin
      held_valid_r <= 1'b0;
    end else begin
      held_valid_r <= held_load || (held_valid_r && i_fill_defer);
    end
  end

  always_ff @(posedge i_clk) begin
    if (held_load) begin
      held_set_r  <= i_fill_set;
      held_tag_r  <= i_fill_tag;
      held_line_r <= i_fill_line;
      held_pf_r   <= i_fill_pf;
    end
  end

  assign o_held_valid = held_valid_r;
  assign o_held_set = held_set_r;
  assign o_held_tag = held_tag_r;

  // victim: invalid ways first
  assign fill_valid_ways = valid_r[write_set];

  always_comb begin
    victim = plru_victim(plru_r[write_set]);
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (!fill_valid_ways[w]) victim = WAY_W'(w);
    end
  end

  // predecode at fill
  always_comb begin
    for (int p = 0; p < HALF_PARCELS; p++) begin
      fill_pd_lo[p*3+:3] = predecode(write_line[p*PARCEL_W+:PARCEL_W]);
      fill_pd_hi[p*3+:3] = predecode(write_line[HALF_W+p*PARCEL_W+:PARCEL_W]);
    end
  end

  // prefetch probes read the tags alone
  assign rd_data = i_rd_valid && i_rd_data;

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    logic wr;
    assign wr = write && (victim == WAY_W'(w));

    knp_ram_sp #(
        .DEPTH(SETS),
        .WIDTH(HALF_W)
    ) u_data_lo (
        .i_clk  (i_clk),
        .i_req  (wr || rd_data),
        .i_we   (wr),
        .i_addr (wr ? write_set : lo_set),
        .i_wdata(write_line[HALF_W-1:0]),
        .o_rdata(data_lo[w])
    );

    knp_ram_sp #(
        .DEPTH(SETS),
        .WIDTH(HALF_W)
    ) u_data_hi (
        .i_clk  (i_clk),
        .i_req  (wr || rd_data),
        .i_we   (wr),
        .i_addr (wr ? write_set : i_rd_set),
        .i_wdata(write_line[LINE_W-1:HALF_W]),
        .o_rdata(data_hi[w])
    );

    knp_ram_sp #(
        .DEPTH(SETS),
        .WIDTH(HALF_PD_W)
    ) u_pd_lo (
        .i_clk  (i_clk),
        .i_req  (wr || rd_data),
        .i_we   (wr),
        .i_addr (wr ? write_set : lo_set),
        .i_wdata(fill_pd_lo),
        .o_rdata(pd_lo[w])
    );

    knp_ram_sp #(
        .DEPTH(SETS),
        .WIDTH(HALF_PD_W)
    ) u_pd_hi (
        .i_clk  (i_clk),
        .i_req  (wr || rd_data),
        .i_we   (wr),
        .i_addr (wr ? write_set : i_rd_set),
        .i_wdata(fill_pd_hi),
        .o_rdata(pd_hi[w])
    );

    knp_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(TAG_W)
    ) u_tag_even (
        .i_clk  (i_clk),
        .i_req  ((wr && !write_set[0]) || i_rd_valid),
        .i_we   (wr),
        .i_addr (wr ? write_set[SET_W-1:1] : even_row),
        .i_wdata(write_tag),
        .o_rdata(tag_even[w])
    );

    knp_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(TAG_W)
    ) u_tag_odd (
        .i_clk  (i_clk),
        .i_req  ((wr && write_set[0]) || i_rd_valid),
        .i_we   (wr),
        .i_addr (wr ? write_set[SET_W-1:1] : odd_row),
        .i_wdata(write_tag),
        .o_rdata(tag_odd[w])
    );
  end

  // steer halves and tags for c2
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      o_tag_a[w] = rd_odd_r ? tag_odd[w] : tag_even[w];
      o_tag_b[w] = rd_odd_r ? tag_even[w] : tag_odd[w];
      o_half0_data[w] = rd_upper_r ? data_hi[w] : data_lo[w];
      o_half1_data[w] = rd_upper_r ? data_lo[w] : data_hi[w];
      o_half0_pd[w] = rd_upper_r ? pd_hi[w] : pd_lo[w];
      o_half1_pd[w] = rd_upper_r ? pd_lo[w] : pd_hi[w];
    end
  end

  assign o_valid_a = valid_a_r;
  assign o_valid_b = valid_b_r;

  // valid bits and replacement state
  always_comb begin
    valid_nxt = valid_r;
    plru_nxt  = plru_r;
    for (int t = 0; t < 2; t++) begin
      if (i_touch_valid[t]) begin
        plru_nxt[i_touch_set[t]] = plru_touch(plru_r[i_touch_set[t]], i_touch_way[t]);
      end
    end
    if (write) begin
      valid_nxt[write_set][victim] = 1'b1;
      plru_nxt[write_set] = plru_touch(plru_r[write_set], victim);
    end
    if (i_fence) valid_nxt = '0;
  end

  // lines brought in by a prefetch and not yet hit by a demand fetch
  always_comb begin
    prefetched_nxt = prefetched_r;
    for (int t = 0; t < 2; t++) begin
      o_touch_pf[t] = i_touch_valid[t] && prefetched_r[i_touch_set[t]][i_touch_way[t]];
      if (i_touch_valid[t]) prefetched_nxt[i_touch_set[t]][i_touch_way[t]] = 1'b0;
    end
    if (write) prefetched_nxt[write_set][victim] = write_pf;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) prefetched_r <= '0;
    else prefetched_r <= prefetched_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      plru_r  <= '0;
    end else begin
      valid_r <= valid_nxt;
      plru_r  <= plru_nxt;
    end
  end

  assign o_evict_valid = write && fill_valid_ways[victim];
  assign o_evict_set   = write_set;
  assign o_evict_way   = victim;

  a_fill_not_with_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write && i_rd_valid));

  a_defer_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill_defer |=> !i_fill_defer);

  c_held_dropped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_defer && held_valid_r && i_fill_valid);

  a_touch_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (&i_touch_valid) |-> (i_touch_set[0] != i_touch_set[1]));

  a_four_ways :
  assert property (@(posedge i_clk) WAYS == 4);

endmodule
