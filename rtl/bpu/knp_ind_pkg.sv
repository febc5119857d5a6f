package knp_ind_pkg;

  import knp_pkg::*;

  // indirect table geometry
  localparam int unsigned IND_ENTRIES = 1024;
  localparam int unsigned IND_IDX_W = $clog2(IND_ENTRIES);
  localparam int unsigned IND_TAG_W = 9;
  localparam int unsigned IND_ROW_ENTRIES = 4;
  localparam int unsigned IND_SLOT_W = $clog2(IND_ROW_ENTRIES);
  localparam int unsigned IND_ROWS = IND_ENTRIES / IND_ROW_ENTRIES;
  localparam int unsigned IND_ROW_W = $clog2(IND_ROWS);

  // cycles a training access waits for an idle s0 before it blocks s0
  localparam int unsigned IND_FORCE_WAIT = 8;

  typedef logic [IND_IDX_W-1:0] knp_ind_idx_t;
  typedef logic [IND_TAG_W-1:0] knp_ind_tag_t;
  typedef logic [IND_ROW_W-1:0] knp_ind_row_addr_t;
  typedef logic [PHIST_W-1:0] knp_phist_t;

  typedef struct packed {
    logic         valid;
    knp_ind_tag_t tag;
    knp_vaddr_t   target;
  } knp_ind_entry_t;

  typedef knp_ind_entry_t [IND_ROW_ENTRIES-1:0] knp_ind_row_t;

  // kept in the ftq from s2 until commit
  typedef struct packed {
    logic         hit;
    knp_ind_idx_t idx;
    knp_ind_tag_t tag;
  } knp_ind_meta_t;

  // commit of an indirect jump or call that is not a return
  typedef struct packed {
    knp_ind_meta_t meta;
    logic          mispredict;
    logic          target_ok;
    knp_vaddr_t    target;
  } knp_ind_train_t;

  // return address stack checkpoint, taken for every block in s2
  typedef struct packed {
    logic [RAS_PTR_W-1:0] tos;
    logic                 valid;
    knp_vaddr_t           top;
  } knp_ras_ckpt_t;

  // index and tag hashes are plain xor folds, so the bpu can precompute
  // candidates and select them late
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic knp_ind_idx_t ind_index(knp_vaddr_t pc, knp_phist_t phist);
    return pc[10:1] ^ pc[20:11] ^ phist[9:0] ^ {phist[15:10], 4'b0000};
  endfunction

  function automatic knp_ind_tag_t ind_tag(knp_vaddr_t pc, knp_phist_t phist);
    return pc[29:21] ^ pc[38:30] ^ {phist[6:0], phist[15:14]} ^ {2'b00, phist[13:7]};
  endfunction

  function automatic knp_ind_row_addr_t ind_row(knp_ind_idx_t idx);
    return idx[IND_IDX_W-1:IND_SLOT_W];
  endfunction

  function automatic logic [IND_SLOT_W-1:0] ind_slot(knp_ind_idx_t idx);
    return idx[IND_SLOT_W-1:0];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
