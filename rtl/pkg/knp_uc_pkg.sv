package knp_uc_pkg;

  import knp_pkg::*;
  import knp_uop_pkg::*;

  // a window line chains up to this many ways of its set
  localparam int unsigned UC_CHAIN = 3;
  // a JAL or C.J offset has 21 bits
  localparam int unsigned UC_JUMP_IMM_W = 21;
  localparam int unsigned UC_WINDOW_W = VA_W - 5;

  // tag of one way: the line's key, its place in the chain and, per parcel of the window, where
  // micro-ops end, where an unfused 32-bit micro-op starts and where a control transfer ends. A
  // line ends at its first direct jump, whose first parcel and micro-op number are kept as well.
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
    logic                      jump;
    logic [3:0]                jump_first;
    logic [3:0]                jump_index;
  } knp_uc_tag_t;

  // one micro-op of a line in a data slot: the op and its first parcel in the window
  typedef struct packed {
    knp_op_t    op;
    logic [3:0] first;
  } knp_uc_data_t;

  // line key without the chain fields
  typedef struct packed {
    logic [UC_WINDOW_W-1:0] window;
    logic [ASID_W-1:0]      asid;
    logic [1:0]             priv;
    logic [3:0]             mode;
  } knp_uc_key_t;

  // Where a block of a given start may end, as flags by end offset, registered at the fetch
  // handshake so that the hit decision only selects among them. N is the nominal end.
  typedef struct packed {
    logic [3:0]                entry;
    logic [WINDOW_PARCELS-1:0] entry_hot;
    logic                      nominal15;
    logic [WINDOW_PARCELS-2:0] next_hot;
    logic [WINDOW_PARCELS:0]   upto;
    logic [WINDOW_PARCELS:0]   past;
    logic [WINDOW_PARCELS:0]   edge16;
  } knp_uc_reach_t;

  function automatic knp_uc_reach_t reach_of(logic [11:1] start);
    knp_uc_reach_t r;
    int unsigned   entry;
    int unsigned   nominal;
    entry = 32'(start[4:1]);
    nominal = (start[11:5] == '1) ? 15 : entry + 15;
    r = '0;
    r.entry = start[4:1];
    r.entry_hot[entry] = 1'b1;
    r.nominal15 = (nominal == 15);
    if (nominal > 15) r.next_hot[nominal-16] = 1'b1;
    for (int unsigned o = 0; o <= WINDOW_PARCELS; o++) begin
      r.upto[o]   = (entry + o <= nominal);
      r.past[o]   = (entry + o == nominal + 1);
      r.edge16[o] = (entry + o == WINDOW_PARCELS);
    end
    return r;
  endfunction

  function automatic logic is_cfi(knp_op_t o);
    return (o.cls == CLS_BRANCH) || (o.cls == CLS_JUMP);
  endfunction

  // JAL and C.J, which a fused AUIPC+JALR is not
  function automatic logic is_direct_jump(knp_op_t o);
    return (o.cls == CLS_JUMP) && o.use_pc && (o.fuse == FUSE_NONE);
  endfunction

endpackage
