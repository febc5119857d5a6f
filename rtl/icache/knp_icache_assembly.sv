module knp_icache_assembly
  import knp_pkg::*;
  import knp_icache_pkg::*;
(
    // block in c2
    input knp_ftq_ptr_t       i_ptr,
    input knp_vaddr_t         i_start,
    input logic               i_bad,
    input logic         [1:0] i_err,
    input logic         [3:0] i_ofs,
    input logic               i_upper,
    input logic               i_cross,

    // ways hit by lines a and b, and the halves read from every way
    input logic       [ICACHE_WAYS-1:0]                       i_hit_way_a,
    input logic       [ICACHE_WAYS-1:0]                       i_hit_way_b,
    input logic       [ICACHE_WAYS-1:0][   ICACHE_HALF_W-1:0] i_half0_data,
    input logic       [ICACHE_WAYS-1:0][   ICACHE_HALF_W-1:0] i_half1_data,
    input logic       [ICACHE_WAYS-1:0][ICACHE_HALF_PD_W-1:0] i_half0_pd,
    input logic       [ICACHE_WAYS-1:0][ICACHE_HALF_PD_W-1:0] i_half1_pd,
    input knp_fault_e                                         i_fault,
    input knp_fault_e                                         i_fault_next,

    // first part of a straddling block, held in the output register
    input knp_fetch_blk_t i_first,

    output knp_fetch_blk_t o_blk,
    output knp_fetch_blk_t o_merged,
    output logic           o_last_len32
);

  localparam int unsigned WAYS = ICACHE_WAYS;
  localparam int unsigned HALF_PARCELS = WINDOW_PARCELS;
  localparam int unsigned HALF_W = ICACHE_HALF_W;
  localparam int unsigned HALF_PD_W = ICACHE_HALF_PD_W;

  logic [2*HALF_PARCELS-1:0][PARCEL_W-1:0] span_parcel;
  knp_pd_t [2*HALF_PARCELS-1:0] span_pd;
  knp_fault_e [2*HALF_PARCELS-1:0] span_fault;
  logic [2*HALF_PARCELS-1:0] span_past_page;
  knp_fault_e half0_fault;
  knp_fault_e half1_fault;

  // span of 32 parcels: the start half, then the next one
  always_comb begin
    logic [HALF_W-1:0] data0;
    logic [HALF_W-1:0] data1;
    logic [HALF_PD_W-1:0] pd0;
    logic [HALF_PD_W-1:0] pd1;
    data0 = '0;
    data1 = '0;
    pd0   = '0;
    pd1   = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (i_hit_way_a[w]) begin
        data0 |= i_half0_data[w];
        pd0 |= i_half0_pd[w];
      end
      if (i_upper ? i_hit_way_b[w] : i_hit_way_a[w]) begin
        data1 |= i_half1_data[w];
        pd1 |= i_half1_pd[w];
      end
    end

    half0_fault = FAULT_NONE;
    half1_fault = FAULT_NONE;
    if (i_fault != FAULT_NONE) begin
      half0_fault = i_fault;
      half1_fault = i_fault;
    end else if (i_upper && (i_fault_next != FAULT_NONE)) begin
      if (i_err[0]) half0_fault = FAULT_ACCESS;
      half1_fault = i_fault_next;
    end else begin
      if (i_err[0]) half0_fault = FAULT_ACCESS;
      half1_fault = i_upper ? (i_err[1] ? FAULT_ACCESS : FAULT_NONE) : half0_fault;
    end

    for (int p = 0; p < HALF_PARCELS; p++) begin
      span_parcel[p] = data0[p*PARCEL_W+:PARCEL_W];
      span_parcel[HALF_PARCELS+p] = data1[p*PARCEL_W+:PARCEL_W];
      span_pd[p] = pd0[p*3+:3];
      span_pd[HALF_PARCELS+p] = pd1[p*3+:3];
      span_fault[p] = half0_fault;
      span_fault[HALF_PARCELS+p] = half1_fault;
      span_past_page[p] = 1'b0;
      span_past_page[HALF_PARCELS+p] = i_cross && !i_bad;
    end

    // faulted parcels and parcels past the page end carry zero
    for (int p = 0; p < 2 * HALF_PARCELS; p++) begin
      if (span_past_page[p]) span_fault[p] = FAULT_NONE;
      if ((span_fault[p] != FAULT_NONE) || span_past_page[p]) begin
        span_parcel[p] = '0;
        span_pd[p] = '0;
      end
    end
  end

  assign o_last_len32 = span_pd[HALF_PARCELS-1].len32;

  always_comb begin
    o_blk.ptr   = i_ptr;
    o_blk.start = i_start;
    o_blk.bad   = i_bad;
    for (int j = 0; j < FETCH_PARCELS; j++) begin
      o_blk.parcel[j] = span_parcel[32'(i_ofs)+j];
      o_blk.pd[j] = span_pd[32'(i_ofs)+j];
      o_blk.fault[j] = span_fault[32'(i_ofs)+j];
    end
    o_blk.way[0] = way_of(i_hit_way_a);
    o_blk.way[1] = i_upper ? way_of(i_hit_way_b) : way_of(i_hit_way_a);
  end

  // second access: parcels from the page start follow the first part
  always_comb begin
    int unsigned in_page;
    o_merged = i_first;
    in_page  = HALF_PARCELS - 32'(i_start[4:1]);
    for (int j = 0; j < FETCH_PARCELS; j++) begin
      if (j >= in_page) begin
        o_merged.parcel[j] = span_parcel[j-in_page];
        o_merged.pd[j] = span_pd[j-in_page];
        o_merged.fault[j] = span_fault[j-in_page];
      end
    end
    o_merged.way[1] = way_of(i_hit_way_a);
  end

endmodule
