module knp_uc_compact
  import knp_pkg::*;
  import knp_uop_pkg::*;
  import knp_uc_pkg::*;
#(
    parameter int unsigned SLOTS = 8,
    localparam int unsigned LINE_SLOTS = UC_CHAIN * SLOTS
) (
    input knp_ftq_ptr_t                       i_ptr,
    input knp_vaddr_t                         i_start,
    input logic         [4:0]                 i_count0,
    input logic         [4:0]                 i_count1,
    input logic                               i_taken,
    input knp_vaddr_t                         i_target,
    input knp_uc_data_t [1:0][LINE_SLOTS-1:0] i_data,

    output logic     [UC_WIDTH-1:0] o_lane_valid,
    output knp_uop_t [UC_WIDTH-1:0] o_uop
);

  logic [4:0] total;
  logic [UC_WINDOW_W-1:0] window0;
  logic [UC_WINDOW_W-1:0] window1;

  assign total = i_count0 + i_count1;

  logic unused;
  assign unused  = i_start[0];
  assign window0 = i_start[VA_W-1:5];
  assign window1 = window0 + 1'b1;

  for (genvar lane = 0; lane < UC_WIDTH; lane++) begin : g_lane
    logic         [1:0][LINE_SLOTS-1:0] sel;
    logic                               in1;
    logic         [4:0]                 idx;
    knp_uc_slot_t                       slot;
    knp_uc_slot_t                       ext;
    logic         [4:0]                 last_abs;

    assign in1 = (5'(lane) >= i_count0);
    assign idx = in1 ? (5'(lane) - i_count0) : 5'(lane);

    // the slot that starts micro-op idx of its window, and the slot after it
    always_comb begin
      slot = '0;
      ext  = '0;
      for (int x = 0; x < 2; x++) begin
        for (int s = 0; s < LINE_SLOTS; s++) begin
          sel[x][s] = (in1 == 1'(x)) && i_data[x][s].head && (5'(i_data[x][s].idx) == idx);
          if (sel[x][s]) slot = slot | i_data[x][s].slot;
          if (sel[x][s] && (s + 1 < LINE_SLOTS)) ext = ext | i_data[x][(s+1)%LINE_SLOTS].slot;
        end
      end
    end

    assign last_abs = in1 ? (5'd16 + slot.last_ofs) : slot.last_ofs;
    assign o_lane_valid[lane] = (5'(lane) < total);

    always_comb begin
      o_uop[lane] = '0;
      o_uop[lane].op = slot_to_op(slot, ext);
      o_uop[lane].pc = {in1 ? window1 : window0, slot.first_ofs[3:0], 1'b0};
      o_uop[lane].pc_bad = 1'b0;
      o_uop[lane].ptr = i_ptr;
      o_uop[lane].ofs = last_abs - 5'(i_start[4:1]);
      o_uop[lane].src_uc = 1'b1;
      o_uop[lane].pred_taken = i_taken && (5'(lane) + 1'b1 == total);
      o_uop[lane].pred_target = o_uop[lane].pred_taken ? i_target : '0;
    end
  end

endmodule
