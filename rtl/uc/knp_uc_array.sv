module knp_uc_array
  import knp_pkg::*;
  import knp_uc_pkg::*;
#(
    parameter int unsigned SETS = 64,
    parameter int unsigned WAYS = 8,
    parameter int unsigned SLOTS = 8,
    localparam int unsigned ROWS = SETS / 2,
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int unsigned WAY_W = $clog2(WAYS),
    localparam int unsigned LINE_UOPS = (UC_CHAIN * SLOTS < WINDOW_PARCELS) ? UC_CHAIN * SLOTS :
                                        WINDOW_PARCELS,
    localparam int unsigned DATA_WAYS = (LINE_UOPS + SLOTS - 1) / SLOTS
) (
    input logic i_clk,

    // lookup: every way of both parities
    input logic                  i_rd_valid,
    input logic [1:0][ROW_W-1:0] i_rd_row,

    // sweep: tags of one parity
    input logic             i_sweep_valid,
    input logic             i_sweep_parity,
    input logic [ROW_W-1:0] i_sweep_row,

    // line write: chain position k goes to way i_wr_way[k], and only the first DATA_WAYS
    // positions hold micro-ops. Every write input comes from flops.
    input logic                                    i_wr_valid,
    input logic                                    i_wr_parity,
    input logic         [    ROW_W-1:0]            i_wr_row,
    input logic         [          1:0]            i_wr_len,
    input logic         [ UC_CHAIN-1:0][WAY_W-1:0] i_wr_way,
    input knp_uc_tag_t                             i_wr_tag,
    input knp_uc_data_t [DATA_WAYS-1:0][SLOTS-1:0] i_wr_data,

    output knp_uc_tag_t  [1:0][WAYS-1:0]            o_tag,
    output knp_uc_data_t [1:0][WAYS-1:0][SLOTS-1:0] o_data
);

  localparam int unsigned TAG_BITS = $bits(knp_uc_tag_t);
  localparam int unsigned DATA_BITS = SLOTS * $bits(knp_uc_data_t);
  localparam int unsigned DATA_POS_W = (DATA_WAYS > 1) ? $clog2(DATA_WAYS) : 1;

  for (genvar p = 0; p < 2; p++) begin : g_parity
    for (genvar w = 0; w < WAYS; w++) begin : g_way
      logic                         wr_pick;
      logic                         wr_way;
      logic        [           1:0] wr_pos;
      logic                         tag_req;
      logic                         tag_we;
      logic        [     ROW_W-1:0] tag_addr;
      knp_uc_tag_t                  tag_wdata;
      logic                         data_req;
      logic        [     ROW_W-1:0] data_addr;
      logic        [DATA_POS_W-1:0] data_pos;
      logic        [  TAG_BITS-1:0] tag_rdata;
      logic        [ DATA_BITS-1:0] data_rdata;

      // chain position written to this way
      always_comb begin
        wr_pick = 1'b0;
        wr_pos  = '0;
        for (int k = 0; k < UC_CHAIN; k++) begin
          if ((k < 32'(i_wr_len)) && (32'(i_wr_way[k]) == w)) begin
            wr_pick = 1'b1;
            wr_pos  = 2'(k);
          end
        end
      end

      // each way keeps its own select, which keeps the row nets small
      assign wr_way = wr_pick && i_wr_valid && (i_wr_parity == 1'(p));

      always_comb begin
        tag_wdata = i_wr_tag;
        tag_wdata.pos = wr_pos;
      end

      assign tag_we  = wr_way;
      assign tag_req = i_rd_valid || tag_we || (i_sweep_valid && (i_sweep_parity == 1'(p)));
      always_comb begin
        if (wr_way) tag_addr = i_wr_row;
        else if (i_sweep_valid) tag_addr = i_sweep_row;
        else tag_addr = i_rd_row[p];
      end

      // a position past the micro-ops is written with any position's data
      assign data_pos  = (32'(wr_pos) < DATA_WAYS) ? DATA_POS_W'(wr_pos) : '0;

      assign data_req  = i_rd_valid || wr_way;
      assign data_addr = wr_way ? i_wr_row : i_rd_row[p];

      knp_ram_sp #(
          .DEPTH(ROWS),
          .WIDTH(TAG_BITS)
      ) u_tag (
          .i_clk  (i_clk),
          .i_req  (tag_req),
          .i_we   (tag_we),
          .i_addr (tag_addr),
          .i_wdata(tag_wdata),
          .o_rdata(tag_rdata)
      );

      knp_ram_sp #(
          .DEPTH(ROWS),
          .WIDTH(DATA_BITS)
      ) u_data (
          .i_clk  (i_clk),
          .i_req  (data_req),
          .i_we   (wr_way),
          .i_addr (data_addr),
          .i_wdata(i_wr_data[data_pos]),
          .o_rdata(data_rdata)
      );

      assign o_tag[p][w]  = tag_rdata;
      assign o_data[p][w] = data_rdata;
    end
  end

`ifndef FORMAL
  a_one_access :
  assert property (@(posedge i_clk) $onehot0({i_rd_valid, i_sweep_valid, i_wr_valid}));

  a_chain_ways_distinct :
  assert property (@(posedge i_clk) i_wr_valid |-> ((i_wr_len != 2'd0) &&
      ((i_wr_len < 2'd2) || (i_wr_way[0] != i_wr_way[1])) &&
      ((i_wr_len < 2'd3) || ((i_wr_way[2] != i_wr_way[0]) && (i_wr_way[2] != i_wr_way[1])))));
`endif

endmodule
