package knp_uc_pkg;

  import knp_pkg::*;
  import knp_uop_pkg::*;

  // a window line chains up to this many ways of its set
  localparam int unsigned UC_CHAIN = 3;
  localparam int unsigned UC_WINDOW_W = VA_W - 5;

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

  function automatic logic is_cfi(knp_op_t o);
    return (o.cls == CLS_BRANCH) || (o.cls == CLS_JUMP);
  endfunction

endpackage
