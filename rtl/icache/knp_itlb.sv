module knp_itlb
  import knp_pkg::*;
#(
    parameter int unsigned ENTRIES = ITLB_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    input knp_csr_t i_csr,

    // lookup: answer one cycle after the request
    input  logic          i_req_valid,
    input  knp_tlb_req_t  i_req,
    output knp_tlb_resp_t o_resp,
    // the c2 lookup belongs to a live demand block, so a miss may start a walk
    input  logic          i_walk_ok,

    // page-table walker
    output logic          o_ptw_req_valid,
    input  logic          i_ptw_req_ready,
    output knp_ptw_req_t  o_ptw_req,
    input  logic          i_ptw_resp_valid,
    input  knp_ptw_resp_t i_ptw_resp,

    // sfence.vma
    input logic                    i_sfence_valid,
    input logic                    i_sfence_asid_valid,
    input logic       [ASID_W-1:0] i_sfence_asid,
    input logic                    i_sfence_addr_valid,
    input knp_vaddr_t              i_sfence_addr,

    // one pulse per walk request
    output logic o_miss
);

  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam int unsigned LEVEL_BITS = 9;
  localparam int unsigned PAGE_SHIFT = 12;
  localparam int unsigned PA_PPN_W = PA_W - PAGE_SHIFT;
  localparam int unsigned LINE_W = PA_W - $clog2(LINE_BYTES);
  localparam int unsigned TREE_W = 1 << $clog2(ENTRIES);

  typedef struct packed {
    logic [VPN_W-1:0]    vpn;
    knp_page_e           size;
    logic                sv48;
    logic [ASID_W-1:0]   asid;
    logic                g;
    logic [PA_PPN_W-1:0] ppn;
    logic                u;
    logic                x;
    logic                a;
    logic                split;
  } entry_t;

  // what a lookup needs of the entry it hit
  typedef struct packed {
    knp_page_e           size;
    logic [PA_PPN_W-1:0] ppn;
    logic                u;
    logic                x;
    logic                a;
  } leaf_t;

  // array
  logic [ENTRIES-1:0] valid_r;
  logic [ENTRIES-1:0] valid_nxt;
  entry_t [ENTRIES-1:0] entry_r;
  logic [IDX_W-1:0] victim_rr_r;

  // c1
  logic c1_paged;
  logic c1_sv48;
  logic c1_noncanon;
  logic c1_bad;
  logic [ENTRIES-1:0] c1_match;
  logic c1_multi;
  leaf_t c1_leaf;
  logic c1_fault_hit;

  // c2
  logic c2_valid_r;
  knp_vaddr_t c2_va_r;
  logic c2_bad_r;
  logic c2_paged_r;
  logic c2_noncanon_r;
  logic [1:0] c2_priv_r;
  logic [ENTRIES-1:0] c2_match_r;
  logic c2_any_r;
  logic c2_multi_r;
  leaf_t c2_leaf_r;
  logic c2_fault_hit_r;
  knp_fault_e c2_fault_kind_r;
  logic c2_after_install_r;
  logic c2_gone;
  logic c2_hit;
  logic c2_miss;
  logic [PA_PPN_W-1:0] c2_ppn;
  knp_paddr_t c2_pa;
  knp_fault_e c2_trans_fault;
  logic [1:0][LINE_W-1:0] pmp_line;
  logic [1:0] pmp_allow;

  // walk
  logic walk_busy_r;
  logic walk_req_r;
  logic walk_stale_r;
  knp_ptw_req_t walk_r;
  logic walk_start;
  logic walk_done;
  logic walk_fault;
  knp_fault_e walk_fault_kind;
  logic install;
  entry_t install_entry;
  logic [IDX_W-1:0] install_idx;
  logic any_free;
  logic [IDX_W-1:0] free_idx;

  // fault of the last walk, answered until replaced
  logic fault_valid_r;
  logic [VPN_W-1:0] fault_vpn_r;
  logic fault_sv48_r;
  logic [ASID_W-1:0] fault_asid_r;
  knp_fault_e fault_kind_r;
  logic [1:0] ctx_priv_r;
  logic [3:0] ctx_mode_r;
  logic [ASID_W-1:0] ctx_asid_r;
  logic [PPN_W-1:0] ctx_ppn_r;
  logic ctx_changed;

  // fence
  logic [ENTRIES-1:0] fence_drop;

  // region compare under the page size of an entry
  function automatic logic covers(logic [VPN_W-1:0] base, knp_page_e size, logic [VPN_W-1:0] vpn);
    logic upper;
    logic middle;
    logic lower;
    upper  = (base[VPN_W-1:2*LEVEL_BITS] == vpn[VPN_W-1:2*LEVEL_BITS]);
    middle = (base[2*LEVEL_BITS-1:LEVEL_BITS] == vpn[2*LEVEL_BITS-1:LEVEL_BITS]);
    lower  = (base[LEVEL_BITS-1:0] == vpn[LEVEL_BITS-1:0]);
    unique case (size)
      PAGE_4K: return upper && middle && lower;
      PAGE_2M: return upper && middle;
      default: return upper;
    endcase
  endfunction

  // more than one bit set, from a balanced tree rather than a borrow chain
  function automatic logic several(logic [ENTRIES-1:0] bits);
    logic [TREE_W-1:0] any;
    logic [TREE_W-1:0] two;
    any = '0;
    two = '0;
    any[ENTRIES-1:0] = bits;
    for (int width = TREE_W; width > 1; width = width / 2) begin
      for (int i = 0; i < width / 2; i++) begin
        two[i] = two[2*i] || two[2*i+1] || (any[2*i] && any[2*i+1]);
        any[i] = any[2*i] || any[2*i+1];
      end
    end
    return two[0];
  endfunction

  // c1: cam over every entry and the fault register
  assign c1_paged = (i_csr.priv != PRIV_M) && (i_csr.satp_mode != SATP_BARE);
  assign c1_sv48 = (i_csr.satp_mode == SATP_SV48);
  assign c1_noncanon = !c1_sv48 && (i_req.vaddr[VA_W-1:38] != '0) && (i_req.vaddr[VA_W-1:38] != '1);

  // The page after the block start wraps to 0 when the increment carries out of bit 47, which is
  // beyond the 48 physical address bits. In a paged mode that carry is the legal step from the
  // upper half to 0, and a carry into bit 47 from the lower half is the non-canonical one.
  always_comb begin
    logic wrapped;
    logic entered_upper;
    wrapped = (i_req.vaddr[VA_W-1:PAGE_SHIFT] == '0);
    entered_upper = (i_req.vaddr[VA_W-1:PAGE_SHIFT] == {1'b1, (VPN_W - 1)'(0)});
    c1_bad = i_req.bad || (i_req.next_page && (c1_paged ? entered_upper : wrapped));
  end

  always_comb begin
    c1_leaf = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      c1_match[e] = valid_r[e] && (entry_r[e].sv48 == c1_sv48) &&
          (entry_r[e].g || (entry_r[e].asid == i_csr.asid)) &&
          covers(entry_r[e].vpn, entry_r[e].size, i_req.vaddr[VA_W-1:PAGE_SHIFT]);
      if (c1_match[e]) begin
        c1_leaf |= {entry_r[e].size, entry_r[e].ppn, entry_r[e].u, entry_r[e].x, entry_r[e].a};
      end
    end
  end

  // the count of matches is taken in c1, so c2 only checks that the entry stays
  assign c1_multi = several(c1_match);

  assign c1_fault_hit = fault_valid_r && (fault_vpn_r == i_req.vaddr[VA_W-1:PAGE_SHIFT]) &&
      (fault_sv48_r == c1_sv48) && (fault_asid_r == i_csr.asid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c2_valid_r <= 1'b0;
    end else begin
      c2_valid_r <= i_req_valid;
    end
  end

  // The request valid arrives late, so the c2 registers take every cycle's lookup and only
  // c2_valid_r tells whether it was asked for.
  always_ff @(posedge i_clk) begin
    c2_va_r <= i_req.vaddr;
    c2_bad_r <= c1_bad;
    c2_paged_r <= c1_paged;
    c2_noncanon_r <= c1_noncanon;
    c2_priv_r <= i_csr.priv;
    c2_match_r <= c1_match;
    c2_any_r <= (c1_match != '0);
    c2_multi_r <= c1_multi;
    c2_leaf_r <= c1_leaf;
    c2_fault_hit_r <= c1_fault_hit;
    c2_fault_kind_r <= fault_kind_r;
    c2_after_install_r <= install || walk_fault;
  end

  // c2: one entry must still hold the translation read in c1
  assign c2_gone = ((c2_match_r & valid_r) != c2_match_r);
  assign c2_hit  = c2_any_r && !c2_multi_r && !c2_gone;

  always_comb begin
    c2_ppn = c2_leaf_r.ppn;
    if (c2_leaf_r.size != PAGE_4K) c2_ppn[LEVEL_BITS-1:0] = c2_va_r[PAGE_SHIFT+:LEVEL_BITS];
    if (c2_leaf_r.size == PAGE_1G) begin
      c2_ppn[2*LEVEL_BITS-1:LEVEL_BITS] = c2_va_r[PAGE_SHIFT+LEVEL_BITS+:LEVEL_BITS];
    end
  end

  // The address is formed from the entry read in c1 before the hit is known,
  // to keep the hit off the tag compare. A response without a hit or with a
  // fault carries no address.
  assign c2_pa = c2_paged_r ? {c2_ppn, c2_va_r[PAGE_SHIFT-1:0]} : c2_va_r;

  always_comb begin
    c2_miss = 1'b0;
    c2_trans_fault = FAULT_NONE;
    if (!c2_paged_r) begin
      if (c2_bad_r) c2_trans_fault = FAULT_ACCESS;
    end else if (c2_bad_r || c2_noncanon_r) begin
      c2_trans_fault = FAULT_PAGE;
    end else if (c2_fault_hit_r) begin
      c2_trans_fault = c2_fault_kind_r;
    end else if (c2_hit) begin
      if (!c2_leaf_r.x || !c2_leaf_r.a || (c2_leaf_r.u != (c2_priv_r == PRIV_U))) begin
        c2_trans_fault = FAULT_PAGE;
      end
    end else begin
      c2_miss = 1'b1;
    end
  end

  // pmp on the addressed line and the next one in the page
  assign pmp_line[0] = c2_pa[PA_W-1:PA_W-LINE_W];
  assign pmp_line[1] = {c2_pa[PA_W-1:PAGE_SHIFT], c2_pa[PAGE_SHIFT-1:PA_W-LINE_W] + 1'b1};

  knp_pmp #(
      .LINES(2)
  ) u_pmp (
      .i_clk    (i_clk),
      .i_pmpcfg (i_csr.pmpcfg),
      .i_pmpaddr(i_csr.pmpaddr),
      .i_priv   (c2_priv_r),
      .i_line   (pmp_line),
      .o_allow  (pmp_allow)
  );

  // a cycle without a request answers no hit and no fault
  always_comb begin
    o_resp.hit = c2_valid_r && !c2_miss;
    o_resp.paddr = c2_pa;
    o_resp.fault = FAULT_NONE;
    o_resp.fault_next = FAULT_NONE;
    if (c2_valid_r) begin
      o_resp.fault = c2_trans_fault;
      o_resp.fault_next = c2_trans_fault;
      if (c2_trans_fault == FAULT_NONE) begin
        if (!pmp_allow[0]) o_resp.fault = FAULT_ACCESS;
        if (!pmp_allow[0] || !pmp_allow[1]) o_resp.fault_next = FAULT_ACCESS;
      end
    end
  end

  // A lookup that met an install in c1 may have missed the new entry, so it
  // retries instead of walking the same page twice.
  assign walk_start = c2_valid_r && i_walk_ok && c2_miss && !walk_busy_r && !c2_after_install_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_busy_r  <= 1'b0;
      walk_req_r   <= 1'b0;
      walk_stale_r <= 1'b0;
    end else begin
      if (walk_start) begin
        walk_busy_r  <= 1'b1;
        walk_req_r   <= 1'b1;
        walk_stale_r <= 1'b0;
      end else begin
        if (walk_req_r && i_ptw_req_ready) walk_req_r <= 1'b0;
        if (i_ptw_resp_valid) walk_busy_r <= 1'b0;
        if (i_sfence_valid) walk_stale_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_start) begin
      walk_r.vpn <= c2_va_r[VA_W-1:PAGE_SHIFT];
      walk_r.mode <= i_csr.satp_mode;
      walk_r.asid <= i_csr.asid;
      walk_r.root_ppn <= i_csr.satp_ppn;
    end
  end

  assign o_ptw_req_valid = walk_req_r;
  assign o_ptw_req = walk_r;
  assign o_miss = walk_start;

  // walk answer: a leaf is installed, a fault is kept for the waiting block
  assign walk_done = walk_busy_r && !walk_req_r && i_ptw_resp_valid && !walk_stale_r &&
      !i_sfence_valid;

  always_comb begin
    logic misaligned;
    logic beyond;
    unique case (i_ptw_resp.size)
      PAGE_4K: misaligned = 1'b0;
      PAGE_2M: misaligned = (i_ptw_resp.ppn[LEVEL_BITS-1:0] != '0);
      PAGE_1G: misaligned = (i_ptw_resp.ppn[2*LEVEL_BITS-1:0] != '0);
      default: misaligned = (i_ptw_resp.ppn[3*LEVEL_BITS-1:0] != '0);
    endcase
    beyond = (i_ptw_resp.ppn[PPN_W-1:PA_PPN_W] != '0);
    walk_fault_kind = FAULT_NONE;
    if (i_ptw_resp.access_fault) walk_fault_kind = FAULT_ACCESS;
    else if (i_ptw_resp.page_fault || misaligned) walk_fault_kind = FAULT_PAGE;
    else if (beyond) walk_fault_kind = FAULT_ACCESS;
    walk_fault = walk_done && (walk_fault_kind != FAULT_NONE);
    install = walk_done && (walk_fault_kind == FAULT_NONE);
  end

  // an sv48 512 GiB leaf becomes the 1 GiB region of the access
  always_comb begin
    install_entry.vpn = walk_r.vpn;
    install_entry.size = i_ptw_resp.size;
    install_entry.sv48 = (walk_r.mode == SATP_SV48);
    install_entry.asid = walk_r.asid;
    install_entry.g = i_ptw_resp.g;
    install_entry.ppn = i_ptw_resp.ppn[PA_PPN_W-1:0];
    install_entry.u = i_ptw_resp.u;
    install_entry.x = i_ptw_resp.x;
    install_entry.a = i_ptw_resp.a;
    install_entry.split = 1'b0;
    if (i_ptw_resp.size == PAGE_512G) begin
      install_entry.size = PAGE_1G;
      install_entry.split = 1'b1;
      install_entry.ppn[3*LEVEL_BITS-1:2*LEVEL_BITS] = walk_r.vpn[3*LEVEL_BITS-1:2*LEVEL_BITS];
    end
  end

  // replacement: the lowest free entry, otherwise round robin
  always_comb begin
    any_free = 1'b0;
    free_idx = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!valid_r[e]) begin
        any_free = 1'b1;
        free_idx = IDX_W'(e);
      end
    end
  end

  assign install_idx = any_free ? free_idx : victim_rr_r;

  // sfence.vma: by asid spares global entries, by address drops every split entry too
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      logic asid_hit;
      logic addr_hit;
      asid_hit = !i_sfence_asid_valid || (!entry_r[e].g && (entry_r[e].asid == i_sfence_asid));
      addr_hit = !i_sfence_addr_valid || entry_r[e].split ||
          covers(entry_r[e].vpn, entry_r[e].size, i_sfence_addr[VA_W-1:PAGE_SHIFT]);
      fence_drop[e] = i_sfence_valid && asid_hit && addr_hit;
    end
  end

  // array update
  always_comb begin
    valid_nxt = valid_r & ~fence_drop;

    // several entries for one page come from remapping without a fence; drop them all
    if (c2_valid_r && c2_paged_r && c2_multi_r) valid_nxt &= ~c2_match_r;
    if (install) valid_nxt[install_idx] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      victim_rr_r <= '0;
    end else begin
      valid_r <= valid_nxt;
      if (install && !any_free) begin
        victim_rr_r <= (32'(victim_rr_r) == ENTRIES - 1) ? '0 : victim_rr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (install) entry_r[install_idx] <= install_entry;
  end

  // the fault register is forgotten on a fence and on any change of privilege or satp
  assign ctx_changed = (ctx_priv_r != i_csr.priv) || (ctx_mode_r != i_csr.satp_mode) ||
      (ctx_asid_r != i_csr.asid) || (ctx_ppn_r != i_csr.satp_ppn);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_valid_r <= 1'b0;
      fault_kind_r  <= FAULT_NONE;
    end else if (walk_fault) begin
      fault_valid_r <= 1'b1;
      fault_kind_r  <= walk_fault_kind;
    end else if (i_sfence_valid || ctx_changed) begin
      fault_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_fault) begin
      fault_vpn_r  <= walk_r.vpn;
      fault_sv48_r <= (walk_r.mode == SATP_SV48);
      fault_asid_r <= walk_r.asid;
    end
    ctx_priv_r <= i_csr.priv;
    ctx_mode_r <= i_csr.satp_mode;
    ctx_asid_r <= i_csr.asid;
    ctx_ppn_r  <= i_csr.satp_ppn;
  end

  /* verilator lint_off UNUSED */
  // read and write permissions and the dirty bit do not apply to fetch, fences name pages
  logic unused;
  assign unused = ^{i_ptw_resp.r, i_ptw_resp.w, i_ptw_resp.d, i_sfence_addr[PAGE_SHIFT-1:0]};
  /* verilator lint_on UNUSED */

  a_walk_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ptw_req_valid |-> walk_busy_r);

  a_walk_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ptw_req_valid && !i_ptw_req_ready) |=> (o_ptw_req_valid && $stable(
      o_ptw_req
  )));

  a_resp_after_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ptw_resp_valid |-> (walk_busy_r && !walk_req_r));

  a_walks_only_paged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walk_start |-> (c2_paged_r && (i_csr.satp_mode != SATP_BARE)));

  a_install_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(install && walk_fault));

  a_install_leaf_sv48 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (install && (i_ptw_resp.size == PAGE_512G)) |-> (walk_r.mode == SATP_SV48));

  // the pmp decode trails the csr input by a cycle, so no live lookup may follow a change
  a_csr_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$stable(
      i_csr
  ) |=> !(c2_valid_r && i_walk_ok));

  a_multi_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c1_multi == ($countones(c1_match) > 1));

  a_victim_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(install_idx) < ENTRIES);

endmodule
