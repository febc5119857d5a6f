package knp_uc_pkg;

  import knp_pkg::*;
  import knp_uop_pkg::*;

  // a window line chains up to this many ways of its set
  localparam int unsigned UC_CHAIN = 3;
  localparam int unsigned UC_WINDOW_W = VA_W - 5;
  localparam int unsigned UC_IDX_W = 4;

  // tag of one way: the line's key, its place in the chain and, per parcel of the window, where
  // micro-ops end, where an unfused 32-bit micro-op starts and where a control transfer ends
  typedef struct packed {
    logic [UC_WINDOW_W-1:0]    window;
    logic [3:0]                entry;
    logic [ASID_W-1:0]         asid;
    logic [1:0]                priv;
    logic [3:0]                mode;
    logic [1:0]                pos;
    logic [1:0]                len;
    logic [4:0]                last;
    logic [WINDOW_PARCELS:0]   ends;
    logic [WINDOW_PARCELS-1:0] wide;
    logic [WINDOW_PARCELS:0]   cfi;
  } knp_uc_tag_t;

  // one data slot: the micro-op cache slot, whether a micro-op starts in it and its number in
  // the line
  typedef struct packed {
    logic                head;
    logic [UC_IDX_W-1:0] idx;
    knp_uc_slot_t        slot;
  } knp_uc_data_t;

  // line key without the chain fields
  typedef struct packed {
    logic [UC_WINDOW_W-1:0] window;
    logic [ASID_W-1:0]      asid;
    logic [1:0]             priv;
    logic [3:0]             mode;
  } knp_uc_key_t;

  function automatic logic is_cfi(knp_op_t o);
    return (o.cls == CLS_BRANCH) || (o.cls == CLS_JUMP);
  endfunction

  // slot form of a decoded op: the op with its low immediate bits
  function automatic knp_uc_slot_t op_to_slot(knp_op_t o, logic [4:0] first, logic [4:0] last);
    knp_uc_slot_t s;
    s.cls       = o.cls;
    s.op        = o.op;
    s.word      = o.word;
    s.use_pc    = o.use_pc;
    s.use_imm   = o.use_imm;
    s.rd_rf     = o.rd_rf;
    s.rd        = o.rd;
    s.rs1_rf    = o.rs1_rf;
    s.rs1       = o.rs1;
    s.rs2_rf    = o.rs2_rf;
    s.rs2       = o.rs2;
    s.rs3_rf    = o.rs3_rf;
    s.rs3       = o.rs3;
    s.rm        = o.rm;
    s.fmt       = o.fmt;
    s.imm_lo    = o.imm[SHORT_IMM_W-1:0];
    s.imm_long  = !imm_is_short(o);
    s.fuse      = o.fuse;
    s.npar      = o.npar;
    s.first_ofs = first;
    s.last_ofs  = last;
    return s;
  endfunction

  // the extension slot carries imm[31:12] in its low bits
  function automatic knp_uc_slot_t imm_to_slot(knp_op_t o);
    return knp_uc_slot_t'({
      {($bits(knp_uc_slot_t) - (IMM_W - SHORT_IMM_W)) {1'b0}}, o.imm[IMM_W-1:SHORT_IMM_W]
    });
  endfunction

  function automatic knp_op_t slot_to_op(knp_uc_slot_t s, knp_uc_slot_t ext);
    knp_op_t o;
    logic [$bits(knp_uc_slot_t)-1:0] ext_bits;
    ext_bits  = ext;
    o.cls     = s.cls;
    o.op      = s.op;
    o.word    = s.word;
    o.use_pc  = s.use_pc;
    o.use_imm = s.use_imm;
    o.rd_rf   = s.rd_rf;
    o.rd      = s.rd;
    o.rs1_rf  = s.rs1_rf;
    o.rs1     = s.rs1;
    o.rs2_rf  = s.rs2_rf;
    o.rs2     = s.rs2;
    o.rs3_rf  = s.rs3_rf;
    o.rs3     = s.rs3;
    o.rm      = s.rm;
    o.fmt     = s.fmt;
    if (s.imm_long) o.imm = {ext_bits[IMM_W-SHORT_IMM_W-1:0], s.imm_lo};
    else o.imm = {{(IMM_W - SHORT_IMM_W) {s.imm_lo[SHORT_IMM_W-1]}}, s.imm_lo};
    o.fuse = s.fuse;
    o.npar = s.npar;
    return o;
  endfunction

endpackage
