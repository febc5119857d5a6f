package knp_pkg;

  // widths
  localparam int unsigned XLEN = 64;
  localparam int unsigned VA_W = 48;
  localparam int unsigned PA_W = 48;
  localparam int unsigned PPN_W = 44;
  localparam int unsigned VPN_W = VA_W - 12;
  localparam int unsigned ASID_W = 16;

  // fetch geometry
  localparam int unsigned PARCEL_W = 16;
  localparam int unsigned WINDOW_BYTES = 32;
  localparam int unsigned WINDOW_PARCELS = WINDOW_BYTES / 2;
  localparam int unsigned FETCH_PARCELS = WINDOW_PARCELS + 1;
  localparam int unsigned OFS_W = 5;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned PAGE_BYTES = 4096;

  // ftq
  localparam int unsigned FTQ_DEPTH = 32;
  localparam int unsigned FTQ_IDX_W = 5;
  localparam int unsigned FTQ_PTR_W = FTQ_IDX_W + 2;

  // widths of the streams
  localparam int unsigned DEC_WIDTH = 6;
  localparam int unsigned ALIGN_LANES = DEC_WIDTH;
  localparam int unsigned UC_WIDTH = 16;
  localparam int unsigned OUT_WIDTH = 8;
  localparam int unsigned UQ_DEPTH = 64;

  // history
  localparam int unsigned GHIST_W = 128;
  localparam int unsigned PHIST_W = 16;
  localparam int unsigned RAS_DEPTH = 32;
  localparam int unsigned RAS_PTR_W = 5;

  // axi
  localparam int unsigned AXI_ADDR_W = PA_W;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_ID_W = 3;
  localparam int unsigned AXI_BEATS = LINE_BYTES / (AXI_DATA_W / 8);
  localparam logic [7:0] AXI_ARLEN = 8'(AXI_BEATS - 1);
  localparam logic [2:0] AXI_ARSIZE = 3'd4;
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam int unsigned MSHR_COUNT = 8;

  // apb
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // csr encodings
  localparam logic [1:0] PRIV_U = 2'd0;
  localparam logic [1:0] PRIV_S = 2'd1;
  localparam logic [1:0] PRIV_M = 2'd3;
  localparam logic [3:0] SATP_BARE = 4'd0;
  localparam logic [3:0] SATP_SV39 = 4'd8;
  localparam logic [3:0] SATP_SV48 = 4'd9;
  localparam int unsigned PMP_ENTRIES = 16;
  localparam int unsigned ITLB_ENTRIES = 48;
  localparam int unsigned PMPADDR_W = 54;

  // exception codes carried by fault micro-ops
  localparam logic [4:0] EXC_FETCH_ACCESS = 5'd1;
  localparam logic [4:0] EXC_FETCH_PAGE = 5'd12;

  typedef logic [VA_W-1:0] knp_vaddr_t;
  typedef logic [PA_W-1:0] knp_paddr_t;
  typedef logic [FTQ_IDX_W-1:0] knp_ftq_idx_t;
  typedef logic [FTQ_PTR_W-1:0] knp_ftq_ptr_t;
  typedef logic [OFS_W-1:0] knp_ofs_t;
  typedef logic [PARCEL_W-1:0] knp_parcel_t;

  typedef enum logic [2:0] {
    CAUSE_MISPREDICT = 3'd0,
    CAUSE_EXCEPTION  = 3'd1,
    CAUSE_INTERRUPT  = 3'd2,
    CAUSE_FENCE_I    = 3'd3,
    CAUSE_SFENCE_VMA = 3'd4,
    CAUSE_CSR        = 3'd5
  } knp_cause_e;

  typedef enum logic [2:0] {
    CFI_NONE     = 3'd0,
    CFI_BRANCH   = 3'd1,
    CFI_JUMP     = 3'd2,
    CFI_CALL     = 3'd3,
    CFI_JUMP_IND = 3'd4,
    CFI_CALL_IND = 3'd5,
    CFI_RET      = 3'd6
  } knp_cfi_e;

  // predictor whose direction a conditional branch took
  typedef enum logic [1:0] {
    DIR_L0   = 2'd0,
    DIR_BIM  = 2'd1,
    DIR_PERC = 2'd2,
    DIR_NONE = 2'd3
  } knp_dir_src_e;

  typedef enum logic [1:0] {
    FAULT_NONE   = 2'd0,
    FAULT_PAGE   = 2'd1,
    FAULT_ACCESS = 2'd2
  } knp_fault_e;

  typedef enum logic [1:0] {
    PD_NONE   = 2'd0,
    PD_BRANCH = 2'd1,
    PD_JAL    = 2'd2,
    PD_JALR   = 2'd3
  } knp_pd_cfi_e;

  // predecode of one parcel, assuming an instruction starts there
  typedef struct packed {
    logic        len32;
    knp_pd_cfi_e cfi;
  } knp_pd_t;

  // block prediction: offsets are start-relative parcel offsets
  typedef struct packed {
    knp_ofs_t              end_ofs;
    logic                  taken;
    knp_cfi_e              cfi;
    knp_vaddr_t            target;
    logic [1:0]            br_valid;
    logic [1:0][OFS_W-1:0] br_ofs;
    logic [1:0]            br_taken;
  } knp_pred_t;

  // back-end redirect
  typedef struct packed {
    knp_cause_e         cause;
    knp_ftq_idx_t       ftq_idx;
    knp_ofs_t           ofs;
    logic               keep;
    logic [XLEN-1:0]    target;
    logic               taken;
    knp_cfi_e           cfi;
    logic               asid_valid;
    logic [ASID_W-1:0]  asid;
    logic               addr_valid;
    logic [XLEN-1:0]    addr;
  } knp_redirect_t;

  // commit record, one block
  typedef struct packed {
    knp_ftq_idx_t    ftq_idx;
    logic            empty;
    knp_ofs_t        last_ofs;
    logic            taken;
    knp_ofs_t        taken_ofs;
    knp_cfi_e        cfi;
    logic [XLEN-1:0] target;
  } knp_commit_t;

  // csr state, changes only together with a redirect
  typedef struct packed {
    logic [1:0]                             priv;
    logic [3:0]                             satp_mode;
    logic [ASID_W-1:0]                      asid;
    logic [PPN_W-1:0]                       satp_ppn;
    logic [PMP_ENTRIES-1:0][7:0]            pmpcfg;
    logic [PMP_ENTRIES-1:0][PMPADDR_W-1:0]  pmpaddr;
  } knp_csr_t;

  // page-table walker port
  typedef struct packed {
    logic [VPN_W-1:0]  vpn;
    logic [3:0]        mode;
    logic [ASID_W-1:0] asid;
    logic [PPN_W-1:0]  root_ppn;
  } knp_ptw_req_t;

  typedef enum logic [1:0] {
    PAGE_4K   = 2'd0,
    PAGE_2M   = 2'd1,
    PAGE_1G   = 2'd2,
    PAGE_512G = 2'd3
  } knp_page_e;

  typedef struct packed {
    logic [PPN_W-1:0] ppn;
    knp_page_e        size;
    logic             r;
    logic             w;
    logic             x;
    logic             u;
    logic             g;
    logic             a;
    logic             d;
    logic             page_fault;
    logic             access_fault;
  } knp_ptw_resp_t;

  // squash of the fetch pipeline: everything younger than ptr, or also ptr
  typedef struct packed {
    logic         valid;
    logic         all;
    logic         inclusive;
    knp_ftq_ptr_t ptr;
  } knp_flush_t;

  // ftq to fetch
  typedef struct packed {
    knp_ftq_ptr_t ptr;
    knp_vaddr_t   start;
    logic         bad;
  } knp_fetch_req_t;

  // i-cache to aligner: 17 parcels from the block start
  typedef struct packed {
    knp_ftq_ptr_t                         ptr;
    knp_vaddr_t                           start;
    logic                                 bad;
    logic [FETCH_PARCELS-1:0][PARCEL_W-1:0] parcel;
    knp_pd_t [FETCH_PARCELS-1:0]          pd;
    knp_fault_e [FETCH_PARCELS-1:0]       fault;
    logic [1:0][1:0]                      way;
  } knp_fetch_blk_t;

  // s3 override applied to a started block: lanes past end_ofs go, and the lane at end_ofs takes
  // the new direction and target
  typedef struct packed {
    knp_ftq_ptr_t ptr;
    knp_ofs_t     end_ofs;
    logic         taken;
    knp_vaddr_t   target;
  } knp_trim_t;

  // aligner override of a block at predecode
  typedef struct packed {
    knp_ftq_ptr_t ptr;
    knp_pred_t    pred;
  } knp_pd_redirect_t;

  // itlb port of the i-cache: request in c1, answer in c2
  // next_page marks the page after the block start's page, whose increment may have carried out
  // of bit 47 or into it
  typedef struct packed {
    knp_vaddr_t vaddr;
    logic       bad;
    logic       next_page;
  } knp_tlb_req_t;

  // fault_next covers the line after the one addressed, in the same page
  typedef struct packed {
    logic       hit;
    knp_paddr_t paddr;
    knp_fault_e fault;
    knp_fault_e fault_next;
  } knp_tlb_resp_t;

  // l1 btb state seen at prediction, kept in the ftq for training
  typedef struct packed {
    logic                  hit;
    logic [1:0]            way;
    logic [1:0]            slot_valid;
    logic [1:0][OFS_W-1:0] slot_ofs;
    knp_cfi_e [1:0]        slot_cfi;
    logic [1:0][1:0]       slot_ctr;
    logic [1:0]            slot_no_target;
    logic                  straddle;
  } knp_btb_meta_t;

  // commit-time training request for one block
  typedef struct packed {
    knp_vaddr_t    start;
    knp_btb_meta_t meta;
    knp_pred_t     pred;
    logic          taken;
    knp_ofs_t      taken_ofs;
    knp_cfi_e      cfi;
    knp_vaddr_t    target;
    logic          target_ok;
    knp_ofs_t      last_ofs;
  } knp_btb_train_t;

  // pointer age: a is younger than b
  function automatic logic ptr_younger(knp_ftq_ptr_t a, knp_ftq_ptr_t b);
    knp_ftq_ptr_t diff;
    diff = a - b;
    return (diff != '0) && !diff[FTQ_PTR_W-1];
  endfunction

  // a flush removes the block at ptr p
  function automatic logic flush_hits(knp_flush_t f, knp_ftq_ptr_t p);
    return f.valid && (f.all || ptr_younger(p, f.ptr) || (f.inclusive && p == f.ptr));
  endfunction

  // The same test with the pointer compare on the registered override squash. The flush differs
  // from the squash only under a back-end redirect, which removes every block, so its valid and
  // all bits decide alone and the redirect pointer stays off the flush paths.
  function automatic logic flush_hits_split(knp_flush_t f, knp_flush_t squash, knp_ftq_ptr_t p);
    return (f.valid && f.all) || flush_hits(squash, p);
  endfunction

  // predecode of one parcel
  function automatic knp_pd_t predecode(knp_parcel_t p);
    knp_pd_t pd;
    pd.len32 = (p[1:0] == 2'b11);
    pd.cfi = PD_NONE;
    if (pd.len32) begin
      unique case (p[6:0])
        7'b1100011: pd.cfi = PD_BRANCH;
        7'b1101111: pd.cfi = PD_JAL;
        7'b1100111: pd.cfi = (p[14:12] == 3'b000) ? PD_JALR : PD_NONE;
        default: pd.cfi = PD_NONE;
      endcase
    end else begin
      unique case ({p[15:13], p[1:0]})
        5'b101_01: pd.cfi = PD_JAL;
        5'b110_01, 5'b111_01: pd.cfi = PD_BRANCH;
        5'b100_10: pd.cfi = (p[6:2] == 5'd0 && p[11:7] != 5'd0) ? PD_JALR : PD_NONE;
        default: pd.cfi = PD_NONE;
      endcase
    end
    return pd;
  endfunction

  // link registers of the return-address hints
  function automatic logic is_link(logic [4:0] r);
    return (r == 5'd1) || (r == 5'd5);
  endfunction

endpackage
