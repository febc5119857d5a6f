package knp_align_pkg;

  import knp_pkg::*;

  // instruction number within a block, 0 to FETCH_PARCELS
  localparam int unsigned INST_IDX_W = 5;

  // one block after boundary finding and predecode checks
  typedef struct packed {
    knp_ftq_ptr_t                             ptr;
    knp_vaddr_t                               start;
    logic                                     bad;
    knp_vaddr_t                               pred_target;
    logic [FETCH_PARCELS-1:0][PARCEL_W-1:0]   parcel;
    logic [FETCH_PARCELS-1:0]                 len32;
    logic [FETCH_PARCELS-1:0]                 bound;
    logic [FETCH_PARCELS-1:0][INST_IDX_W-1:0] idx;
    logic [FETCH_PARCELS-1:0]                 fuse;
    logic [FETCH_PARCELS-1:0]                 taken;
    logic [FETCH_PARCELS-1:0]                 fault_at;
    knp_fault_e                               fault;
    logic                                     fault_upper;
    logic [INST_IDX_W-1:0]                    count;
  } knp_align_blk_t;

  // how a block ends, prepared for every predicted end offset
  typedef struct packed {
    logic [INST_IDX_W-1:0]  count;
    logic [ALIGN_LANES:0]   more;
    logic [ALIGN_LANES-1:0] lane_taken;
    logic                   cut;
    logic                   jump;
    logic                   fault;
  } knp_align_end_t;

  // lane limits of a block of count instructions, the last one taken when cut
  function automatic knp_align_end_t block_end(logic [INST_IDX_W-1:0] count, logic cut, logic bad);
    knp_align_end_t result;
    result = '0;
    result.count = count;
    result.cut = cut;
    for (int k = 0; k <= ALIGN_LANES; k++) begin
      result.more[k] = count > INST_IDX_W'(k);
    end
    for (int k = 0; k < ALIGN_LANES; k++) begin
      result.lane_taken[k] = cut && !bad && (count == INST_IDX_W'(k + 1));
    end
    return result;
  endfunction

endpackage
