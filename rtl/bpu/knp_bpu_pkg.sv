package knp_bpu_pkg;

  import knp_pkg::*;

  localparam int unsigned PAGE_PARCEL_W = 11;
  localparam int unsigned LOW_W = 6;

  // functions take whole packed types and read a few fields of them
  /* verilator lint_off UNUSEDSIGNAL */

  // fall-through end of a block that no predictor knows
  function automatic knp_ofs_t default_end(knp_vaddr_t start);
    logic [PAGE_PARCEL_W-1:0] page_parcel;
    page_parcel = start[PAGE_PARCEL_W:1];
    if (&page_parcel[PAGE_PARCEL_W-1:4]) return {1'b0, ~page_parcel[3:0]};
    return knp_ofs_t'(WINDOW_PARCELS - 1);
  endfunction

  function automatic knp_pred_t default_pred(knp_vaddr_t start);
    knp_pred_t p;
    p = '0;
    p.end_ofs = default_end(start);
    p.cfi = CFI_NONE;
    return p;
  endfunction

  // next block start, with the flag of an unrepresentable sequential pc
  // The block length is known late, so it is added to the low six bits only and
  // selects between the upper bits and their increment, which come from the start alone.
  function automatic logic [VA_W:0] next_of(knp_vaddr_t start, knp_pred_t p, logic paged);
    logic [     LOW_W:0] low;
    logic [VA_W-LOW_W:0] high;
    logic [      VA_W:0] sum;
    logic                bad;
    low  = {1'b0, start[LOW_W-1:0]} + (LOW_W + 1)'({p.end_ofs + 1'b1, 1'b0});
    high = low[LOW_W] ? {1'b0, start[VA_W-1:LOW_W]} + 1'b1 : {1'b0, start[VA_W-1:LOW_W]};
    sum  = {high, low[LOW_W-1:0]};
    if (p.taken) return {1'b0, p.target};
    bad = paged ? (!start[VA_W-1] && sum[VA_W-1]) : sum[VA_W];
    return {bad, sum[VA_W-1:0]};
  endfunction

  // next block start of a block that falls through at the given end
  function automatic logic [VA_W:0] fall_next(knp_vaddr_t start, knp_ofs_t end_ofs, logic paged);
    knp_pred_t p;
    p = '0;
    p.end_ofs = end_ofs;
    return next_of(start, p, paged);
  endfunction

  // what a prediction adds to the histories
  function automatic logic [6:0] hist_effect(knp_vaddr_t start, knp_pred_t p);
    logic [1:0] count;
    logic [1:0] bits;
    logic [1:0] path;
    count = 2'(p.br_valid[0]) + 2'(p.br_valid[1]);
    bits  = '0;
    if (p.br_valid[0] && p.br_valid[1]) bits = p.br_taken;
    else if (p.br_valid[0]) bits = {1'b0, p.br_taken[0]};
    else if (p.br_valid[1]) bits = {1'b0, p.br_taken[1]};
    path = p.taken ? start[2:1] + p.end_ofs[1:0] : 2'b00;
    return {count, bits, p.taken, path};
  endfunction

  function automatic logic [GHIST_W-1:0] ghist_advance(logic [GHIST_W-1:0] g, knp_pred_t p);
    logic [GHIST_W-1:0] h;
    h = g;
    for (int i = 0; i < 2; i++) begin
      if (p.br_valid[i]) h = {h[GHIST_W-2:0], p.br_taken[i]};
    end
    return h;
  endfunction

  // path history takes bits 2:1 of the taken cfi's last parcel
  function automatic logic [PHIST_W-1:0] phist_advance(logic [PHIST_W-1:0] h, knp_vaddr_t start,
                                                       knp_pred_t p);
    logic [1:0] path;
    path = start[2:1] + p.end_ofs[1:0];
    if (p.taken) return {h[PHIST_W-3:0], path};
    return h;
  endfunction

  // a block passes at most one call or return, and only as its taken cfi
  function automatic logic is_call(knp_pred_t p);
    return p.taken && (p.cfi == CFI_CALL || p.cfi == CFI_CALL_IND);
  endfunction

  function automatic logic is_return(knp_pred_t p);
    return p.taken && (p.cfi == CFI_RET);
  endfunction

  // address after the taken cfi, which for a fused call is the address after the jalr
  function automatic knp_vaddr_t return_addr(knp_vaddr_t start, knp_pred_t p);
    return start + VA_W'({p.end_ofs + 1'b1, 1'b0});
  endfunction

  function automatic logic is_indirect(knp_cfi_e cfi);
    return (cfi == CFI_JUMP_IND) || (cfi == CFI_CALL_IND);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
