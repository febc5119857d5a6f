package knp_btb_pkg;

  import knp_pkg::*;

  // l0 geometry
  localparam int unsigned L0_ENTRIES = 64;
  localparam int unsigned L0_IDX_W = $clog2(L0_ENTRIES);

  // l1 geometry
  localparam int unsigned L1_SETS = 1024;
  localparam int unsigned L1_WAYS = 4;
  localparam int unsigned L1_SET_W = $clog2(L1_SETS);
  localparam int unsigned L1_WAY_W = $clog2(L1_WAYS);
  localparam int unsigned L1_SLOTS = 2;

  // the tag keeps start[47:15] and start[4:1]; with the set index it names the start exactly
  localparam int unsigned L1_TAG_W = (VA_W - 15) + 4;

  // a slot keeps target[20:1], and its region field says whether target[47:21] is the block
  // start's 2 MiB region number, the one above or the one below
  localparam int unsigned TGT_LO = 1;
  localparam int unsigned TGT_W = 20;
  localparam int unsigned TGT_HI = TGT_LO + TGT_W;
  localparam int unsigned REGION_W = VA_W - TGT_HI;

  // counters
  localparam logic [1:0] CTR_INIT = 2'd2;
  localparam logic [1:0] CTR_MAX = 2'd3;
  localparam int unsigned TRAIN_QUEUE_DEPTH = 4;

  typedef logic [L1_SET_W-1:0] knp_btb_set_t;
  typedef logic [L1_TAG_W-1:0] knp_btb_tag_t;
  typedef logic [REGION_W-1:0] knp_btb_region_t;

  typedef enum logic [1:0] {
    REGION_SAME = 2'd0,
    REGION_NEXT = 2'd1,
    REGION_PREV = 2'd2,
    REGION_NONE = 2'd3
  } knp_btb_region_e;

  // region numbers on either side of a block start's
  typedef struct packed {
    knp_btb_region_t next;
    knp_btb_region_t prev;
  } knp_btb_near_t;

  typedef struct packed {
    logic             valid;
    knp_ofs_t         ofs;
    knp_cfi_e         cfi;
    logic [1:0]       ctr;
    knp_btb_region_e  region;
    logic [TGT_W-1:0] target;
  } knp_btb_slot_t;

  typedef struct packed {
    logic                         valid;
    knp_btb_tag_t                 tag;
    logic                         straddle;
    knp_btb_slot_t [L1_SLOTS-1:0] slot;
  } knp_btb_entry_t;

  localparam int unsigned ENTRY_W = $bits(knp_btb_entry_t);

  typedef knp_btb_entry_t [L1_WAYS-1:0] knp_btb_row_t;

  // training work kept in the queue, reduced to what the read-modify-write needs
  typedef struct packed {
    knp_vaddr_t       start;
    knp_ofs_t         last_ofs;
    logic             taken;
    knp_ofs_t         taken_ofs;
    knp_cfi_e         cfi;
    logic             install;
    knp_btb_region_e  region;
    logic [TGT_W-1:0] target;
    logic             learn_straddle;
    logic             straddle;
  } knp_btb_work_t;

  // the address helpers read only some bits of a full address
  /* verilator lint_off UNUSEDSIGNAL */

  // set index: low bits of the window number, upper four folded with the parcel
  function automatic knp_btb_set_t btb_set(knp_vaddr_t pc);
    return {pc[14:11] ^ pc[4:1], pc[10:5]};
  endfunction

  function automatic knp_btb_tag_t btb_tag(knp_vaddr_t pc);
    return {pc[VA_W-1:15], pc[4:1]};
  endfunction

  // last parcel of a block that falls through, before any straddler
  function automatic knp_ofs_t nominal_end(knp_vaddr_t pc);
    return (&pc[11:5]) ? {1'b0, ~pc[4:1]} : knp_ofs_t'(WINDOW_PARCELS - 1);
  endfunction

  function automatic knp_btb_near_t near_regions(knp_vaddr_t pc);
    knp_btb_near_t near;
    near.next = pc[VA_W-1:TGT_HI] + 1'b1;
    near.prev = pc[VA_W-1:TGT_HI] - 1'b1;
    return near;
  endfunction

  // region numbers wrap at the ends of the address space, as the jump adders do
  function automatic knp_btb_region_e target_region(knp_vaddr_t start, knp_vaddr_t target);
    knp_btb_region_t distance;
    distance = target[VA_W-1:TGT_HI] - start[VA_W-1:TGT_HI];
    if (target[0]) return REGION_NONE;
    if (distance == '0) return REGION_SAME;
    if (distance == knp_btb_region_t'(1)) return REGION_NEXT;
    if (&distance) return REGION_PREV;
    return REGION_NONE;
  endfunction

  // returns and indirect jumps take their target from the ras or the indirect table, so their
  // slot is kept without a target when the target is out of reach
  function automatic logic target_elsewhere(knp_cfi_e cfi);
    return (cfi == CFI_RET) || (cfi == CFI_JUMP_IND) || (cfi == CFI_CALL_IND);
  endfunction

  // the neighbouring region numbers are formed a cycle ahead, so only a 3:1 mux is left here
  function automatic knp_vaddr_t expand_target(knp_vaddr_t start, knp_btb_near_t near,
                                               knp_btb_region_e region, logic [TGT_W-1:0] target);
    knp_btb_region_t upper;
    upper = start[VA_W-1:TGT_HI];
    if (region == REGION_NEXT) upper = near.next;
    if (region == REGION_PREV) upper = near.prev;
    return {upper, target, 1'b0};
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [1:0] ctr_step(logic [1:0] ctr, logic taken);
    if (taken) return (ctr == CTR_MAX) ? ctr : ctr + 2'd1;
    return (ctr == 2'd0) ? ctr : ctr - 2'd1;
  endfunction

endpackage
