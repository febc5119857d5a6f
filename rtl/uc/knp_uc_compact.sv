module knp_uc_compact
  import knp_pkg::*;
  import knp_uop_pkg::*;
  import knp_uc_pkg::*;
#(
    parameter int unsigned SLOTS = 8,
    localparam int unsigned LINE_UOPS = (UC_CHAIN * SLOTS < WINDOW_PARCELS) ? UC_CHAIN * SLOTS :
                                        WINDOW_PARCELS,
    localparam int unsigned DATA_WAYS = (LINE_UOPS + SLOTS - 1) / SLOTS
) (
    input knp_ftq_ptr_t                                 i_ptr,
    input knp_vaddr_t                                   i_start,
    input logic         [4:0]                           i_count0,
    input logic         [4:0]                           i_count1,
    input logic                                         i_taken,
    input knp_vaddr_t                                   i_target,
    input knp_uc_data_t [1:0][DATA_WAYS-1:0][SLOTS-1:0] i_data,

    // trim: lanes past the end go, and the lane at the end takes the new direction
    input  logic       i_trim_valid,
    input  knp_ofs_t   i_trim_end,
    input  logic       i_trim_taken,
    input  knp_vaddr_t i_trim_target,
    output logic       o_trim_at_end,

    output logic     [UC_WIDTH-1:0] o_lane_valid,
    output knp_uop_t [UC_WIDTH-1:0] o_uop
);

  // Only lanes at or past count0 take the shifted micro-ops, so a count0 of 16 never uses them
  // and the shifter stops at a shift of 15.
  localparam int unsigned SHIFT_W = $clog2(UC_WIDTH);

  // a micro-op of a window, in the form of its lane
  typedef struct packed {
    knp_uc_data_t data;
    logic [4:0]   ofs;
  } position_t;

  logic      [            4:0]               total;
  logic      [UC_WINDOW_W-1:0]               window0;
  logic      [UC_WINDOW_W-1:0]               window1;
  position_t [            1:0][UC_WIDTH-1:0] position;
  position_t [      SHIFT_W:0][UC_WIDTH-1:0] shifted;

  assign total = i_count0 + i_count1;

  logic unused;
  assign unused  = i_start[0];
  assign window0 = i_start[VA_W-1:5];
  assign window1 = window0 + 1'b1;

  // micro-op r of a window line sits in slot r of the chain's ways
  for (genvar x = 0; x < 2; x++) begin : g_window
    for (genvar r = 0; r < UC_WIDTH; r++) begin : g_position
      if (r < LINE_UOPS) begin : g_used
        knp_uc_data_t data;
        assign data = i_data[x][r/SLOTS][r%SLOTS];
        assign position[x][r].data = data;
        assign position[x][r].ofs = {1'(x), data.first} + 5'(data.op.npar) - 5'(i_start[4:1]);
      end else begin : g_unused
        assign position[x][r] = '0;
      end
    end
  end

  // the second window's micro-ops follow the first window's count0
  assign shifted[0] = position[1];
  for (genvar b = 0; b < SHIFT_W; b++) begin : g_shift
    for (genvar lane = 0; lane < UC_WIDTH; lane++) begin : g_lane
      if (lane >= (1 << b)) begin : g_move
        assign shifted[b+1][lane] = i_count0[b] ? shifted[b][lane-(1<<b)] : shifted[b][lane];
      end else begin : g_fill
        assign shifted[b+1][lane] = i_count0[b] ? '0 : shifted[b][lane];
      end
    end
  end

  logic [UC_WIDTH-1:0] lane_at_end;

  for (genvar lane = 0; lane < UC_WIDTH; lane++) begin : g_lane
    logic      in1;
    logic      in_block;
    position_t pick;

    assign in1 = (5'(lane) >= i_count0);
    assign pick = in1 ? shifted[SHIFT_W][lane] : position[0][lane];
    assign in_block = (5'(lane) < total);
    assign lane_at_end[lane] = in_block && (pick.ofs == i_trim_end) &&
        (pick.data.op.cls == CLS_BRANCH);
    assign o_lane_valid[lane] = in_block && !(i_trim_valid && (pick.ofs > i_trim_end));

    always_comb begin
      o_uop[lane] = '0;
      o_uop[lane].op = pick.data.op;
      o_uop[lane].pc = {in1 ? window1 : window0, pick.data.first, 1'b0};
      o_uop[lane].pc_bad = 1'b0;
      o_uop[lane].ptr = i_ptr;
      o_uop[lane].ofs = pick.ofs;
      o_uop[lane].src_uc = 1'b1;
      if (i_trim_valid) begin
        o_uop[lane].pred_taken  = i_trim_taken && (pick.ofs == i_trim_end);
        o_uop[lane].pred_target = o_uop[lane].pred_taken ? i_trim_target : '0;
      end else begin
        o_uop[lane].pred_taken  = i_taken && (5'(lane) + 1'b1 == total);
        o_uop[lane].pred_target = o_uop[lane].pred_taken ? i_target : '0;
      end
    end
  end

  assign o_trim_at_end = |lane_at_end;

endmodule
