package knp_uc_tb_pkg;
  import knp_pkg::*;
  import knp_uop_pkg::*;

  localparam int unsigned MAX_INSTS = FETCH_PARCELS;

  typedef enum int {
    K_OTHER,
    K_BRANCH,
    K_JAL,
    K_JALR,
    K_LUI,
    K_AUIPC,
    K_ADDI,
    K_SLLI,
    K_SRLI
  } kind_e;

  // what the program holds at one parcel, read as the start of an instruction
  typedef struct {
    bit          len32;
    kind_e       kind;
    logic [4:0]  rd;
    logic [4:0]  rs1;
    knp_op_t     op;
    logic [15:0] raw;
  } parcel_t;

  // one instruction of a block, offsets relative to the block start
  typedef struct {
    int      first;
    int      last;
    parcel_t desc;
  } inst_t;

  typedef enum int {
    OVR_NONE,
    OVR_FALL,
    OVR_JAL
  } override_e;

  // the aligner and decoder view of one block under one prediction
  class outcome_t;
    knp_uop_t  uop        [$];
    int        first      [$];
    override_e override;
    knp_pred_t fixed;
    int        fall_end;
    bit        split_pair;
  endclass

  // one i-cache replacement at the cache port
  typedef struct {
    longint cycle;
    int     set;
    int     way;
  } evict_t;

  // content of an address space: the tag and a generation bumped by fences
  typedef struct packed {
    logic [15:0] epoch;
    logic [15:0] generation;
    logic [1:0]  priv;
    logic [3:0]  mode;
    logic [15:0] asid;
  } space_t;

  function automatic longint unsigned mix(longint unsigned x);
    x = x + 64'h9e37_79b9_7f4a_7c15;
    x = (x ^ (x >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    x = (x ^ (x >> 27)) * 64'h94d0_49bb_1331_11eb;
    return x ^ (x >> 31);
  endfunction

  function automatic longint unsigned space_key(space_t s);
    return mix(64'(s));
  endfunction

  // windows with a dense mix of compressed code and long immediates fill three ways
  function automatic bit dense_window(space_t s, knp_vaddr_t window_addr);
    return mix(space_key(s) ^ 64'(window_addr >> 5) ^ 64'h5a5a) % 4 == 0;
  endfunction

  function automatic knp_op_t random_op(longint unsigned h, bit long_imm);
    knp_op_t o;
    logic [127:0] bits;
    bits = {mix(h ^ 1), mix(h ^ 2)};
    o = knp_op_t'(bits[$bits(knp_op_t)-1:0]);
    o.fuse = FUSE_NONE;
    if (long_imm) o.imm = 32'(mix(h ^ 3)) | 32'h0000_1000;
    else o.imm = {{20{bits[11]}}, bits[11:0]};
    return o;
  endfunction

  // parcels that a directed phase places, in every address space
  parcel_t placed[knp_vaddr_t];

  function automatic parcel_t parcel_at(space_t s, knp_vaddr_t addr);
    parcel_t p;
    longint unsigned h;
    int roll;
    bit dense;
    if (placed.exists(addr)) return placed[addr];
    h = mix(space_key(s) ^ 64'(addr) * 64'h1000_0001);
    dense = dense_window(s, addr);
    p.len32 = dense ? (h % 8 == 0) : (h % 8 < 5);
    roll = int'((h >> 8) % 100);
    if (roll < 8) p.kind = K_BRANCH;
    else if (roll < 10) p.kind = K_JAL;
    else if (roll < 12) p.kind = K_JALR;
    else if (roll < 22) p.kind = K_LUI;
    else if (roll < 26) p.kind = K_AUIPC;
    else if (roll < 40) p.kind = K_ADDI;
    else if (roll < 46) p.kind = K_SLLI;
    else if (roll < 52) p.kind = K_SRLI;
    else p.kind = K_OTHER;
    p.rd = 5'(1 + (h >> 16) % 2);
    p.rs1 = ((h >> 20) % 4 == 0) ? 5'd3 : p.rd;
    p.op = random_op(h, dense ? ((h >> 24) % 4 != 0) : ((h >> 24) % 3 == 0));
    p.op.npar = p.len32 ? 2'd1 : 2'd0;
    unique case (p.kind)
      K_BRANCH: p.op.cls = CLS_BRANCH;
      K_JAL: begin
        logic [20:0] offset;
        p.op.cls = CLS_JUMP;
        p.op.use_pc = 1'b1;
        p.op.rs1_rf = RF_NONE;
        p.op.rs1 = '0;
        p.op.rd = p.len32 ? 5'((h >> 28) % 3) : 5'd0;
        // the J-immediate of a JAL, or the 12-bit offset of a C.J, sign-extended
        offset = 21'(mix(h ^ 11)) & ~21'd1;
        if (!p.len32) offset = 21'($signed(offset[11:0]));
        p.op.imm = 32'($signed(offset));
      end
      K_JALR: begin
        p.op.cls = CLS_JUMP;
        p.op.use_pc = 1'b0;
        p.op.rs1_rf = RF_INT;
      end
      K_LUI, K_AUIPC, K_ADDI, K_SLLI, K_SRLI: p.op.cls = CLS_ALU;
      default: begin
        if (p.op.cls == CLS_BRANCH || p.op.cls == CLS_JUMP || p.op.cls > CLS_FMA)
          p.op.cls = CLS_LOAD;
      end
    endcase

    // first parcel whose predecode gives the same length and class
    p.raw = 16'(mix(h ^ 7));
    if (p.len32) begin
      unique case (p.kind)
        K_BRANCH: p.raw[6:0] = 7'b1100011;
        K_JAL: p.raw[6:0] = 7'b1101111;
        K_JALR: begin
          p.raw[6:0]   = 7'b1100111;
          p.raw[14:12] = 3'b000;
        end
        default: p.raw[6:0] = 7'b0010011;
      endcase
    end else begin
      unique case (p.kind)
        K_BRANCH: begin
          p.raw[15:13] = 3'b110;
          p.raw[1:0]   = 2'b01;
        end
        K_JAL: begin
          p.raw[15:13] = 3'b101;
          p.raw[1:0]   = 2'b01;
        end
        K_JALR: begin
          p.raw[15:13] = 3'b100;
          p.raw[6:2]   = 5'd0;
          p.raw[11:7]  = 5'd1 + 5'((h >> 40) % 31);
          p.raw[1:0]   = 2'b10;
        end
        default: p.raw[1:0] = 2'b00;
      endcase
    end
    return p;
  endfunction

  function automatic knp_pd_cfi_e pd_class(parcel_t p);
    knp_pd_t pd;
    pd = predecode(p.raw);
    return pd.cfi;
  endfunction

  function automatic knp_fuse_e pair_kind(parcel_t a, parcel_t b);
    if (a.rd == 5'd0 || b.rd != a.rd || b.rs1 != a.rd) return FUSE_NONE;
    if (a.kind == K_LUI && b.kind == K_ADDI) return FUSE_LUI_ADDI;
    if (a.kind == K_AUIPC && b.kind == K_JALR) return FUSE_AUIPC_JALR;
    if (a.kind == K_SLLI && b.kind == K_SRLI) return FUSE_SLLI_SRLI;
    return FUSE_NONE;
  endfunction

  function automatic knp_op_t fused_op(parcel_t a, parcel_t b, knp_fuse_e f, int parcels);
    knp_op_t o;
    o = '0;
    o.fuse = f;
    o.npar = 2'(parcels - 1);
    o.use_imm = (f != FUSE_AUIPC_JALR);
    o.rd_rf = RF_INT;
    o.rd = a.rd;
    o.imm = {a.op.imm[31:12], b.op.imm[11:0]};
    if (f == FUSE_AUIPC_JALR) begin
      o.cls = CLS_JUMP;
      o.use_pc = 1'b1;
    end else begin
      o.cls = CLS_ALU;
      o.op  = (f == FUSE_SLLI_SRLI) ? 5'd5 : 5'd0;
      if (f == FUSE_SLLI_SRLI) begin
        o.rs1_rf = RF_INT;
        o.rs1 = a.rs1;
        o.imm = {20'd0, a.op.imm[5:0], b.op.imm[5:0]};
      end
    end
    return o;
  endfunction

  // nominal last parcel of a block: 15, or the last one before the page end
  function automatic int nominal_last(knp_vaddr_t start);
    int left;
    left = (PAGE_BYTES - int'(start[11:0])) / 2;
    return (left - 1 < 15) ? left - 1 : 15;
  endfunction

  function automatic knp_vaddr_t fall_target(knp_vaddr_t start, int end_ofs);
    return start + knp_vaddr_t'(2 * end_ofs + 2);
  endfunction

  function automatic knp_pred_t keep_branches(knp_pred_t p, int new_end);
    knp_pred_t q;
    q = p;
    for (int j = 0; j < 2; j++) begin
      if (!(p.br_valid[j] && int'(p.br_ofs[j]) <= new_end)) begin
        q.br_valid[j] = 1'b0;
        q.br_ofs[j]   = '0;
        q.br_taken[j] = 1'b0;
      end
    end
    return q;
  endfunction

  // instructions that start at or before the nominal last parcel
  function automatic void fall_block(space_t s, knp_vaddr_t start, ref inst_t insts[$]);
    int rel;
    int n;
    insts.delete();
    n   = nominal_last(start);
    rel = 0;
    while (rel <= n) begin
      inst_t i;
      i.desc  = parcel_at(s, start + knp_vaddr_t'(2 * rel));
      i.first = rel;
      i.last  = rel + (i.desc.len32 ? 1 : 0);
      insts.push_back(i);
      rel = i.last + 1;
    end
  endfunction

  // the block the aligner and decoder deliver for a prediction, and the override they send, which
  // a hit gives as well
  function automatic outcome_t align_block(space_t s, knp_vaddr_t start, knp_ftq_ptr_t ptr,
                                           knp_pred_t pred);
    outcome_t r;
    inst_t insts[$];
    int end_idx;
    int e;
    knp_pred_t fin;
    r = new();
    fall_block(s, start, insts);
    r.fall_end = insts[insts.size()-1].last;
    r.override = OVR_NONE;
    r.split_pair = 1'b0;
    e = int'(pred.end_ofs);
    end_idx = -1;
    // the first event in program order decides, and at one instruction a correct taken end
    // comes before a direct jump, and a direct jump before a wrong taken end
    foreach (insts[i]) begin
      bit covers_end;
      covers_end = pred.taken && e >= insts[i].first && e <= insts[i].last;
      if (covers_end && e == insts[i].last && pd_class(insts[i].desc) != PD_NONE) begin
        end_idx = i;
        break;
      end
      if (pd_class(insts[i].desc) == PD_JAL) begin
        end_idx = i;
        r.override = OVR_JAL;
        break;
      end
      if (covers_end) begin
        end_idx = insts.size() - 1;
        r.override = OVR_FALL;
        break;
      end
    end
    if (end_idx < 0) begin
      end_idx = insts.size() - 1;
      if (pred.taken || e != r.fall_end) r.override = OVR_FALL;
    end

    fin = pred;
    if (r.override == OVR_FALL) begin
      fin = keep_branches(pred, r.fall_end);
      fin.end_ofs = knp_ofs_t'(r.fall_end);
      fin.taken = 1'b0;
      fin.cfi = CFI_NONE;
      fin.target = fall_target(start, r.fall_end);
    end else if (r.override == OVR_JAL) begin
      inst_t j;
      j = insts[end_idx];
      fin = keep_branches(pred, j.last);
      fin.end_ofs = knp_ofs_t'(j.last);
      fin.taken = 1'b1;
      fin.cfi = (j.desc.len32 && is_link(j.desc.op.rd)) ? CFI_CALL : CFI_JUMP;
      fin.target = start + knp_vaddr_t'(2 * j.first) + knp_vaddr_t'({{16{j.desc.op.imm[31]}},
                                                                       j.desc.op.imm});
    end
    r.fixed = fin;

    // fusion inside the block, first parcels in one window
    for (int i = 0; i <= end_idx; i++) begin
      knp_uop_t u;
      knp_fuse_e f;
      int last;
      u = '0;
      f = FUSE_NONE;
      if (i + 1 < insts.size() &&
          ((start[4:1] + insts[i].first) >> 4) == ((start[4:1] + insts[i+1].first) >> 4))
        f = pair_kind(insts[i].desc, insts[i+1].desc);
      if (i == end_idx && ((start[4:1] + insts[i].last + 1) >> 4) ==
                              ((start[4:1] + insts[i].first) >> 4) &&
          pair_kind(
              insts[i].desc, parcel_at(s, start + knp_vaddr_t'(2 * insts[i].last + 2))
          ) != FUSE_NONE)
        r.split_pair = 1'b1;
      if (f != FUSE_NONE && i + 1 <= end_idx) begin
        last = insts[i+1].last;
        u.op = fused_op(insts[i].desc, insts[i+1].desc, f, last - insts[i].first + 1);
      end else begin
        last = insts[i].last;
        u.op = insts[i].desc.op;
      end
      u.pc  = start + knp_vaddr_t'(2 * insts[i].first);
      u.ptr = ptr;
      u.ofs = knp_ofs_t'(last);
      r.first.push_back(insts[i].first);
      r.uop.push_back(u);
      if (f != FUSE_NONE && i + 1 <= end_idx) i++;
    end
    if (fin.taken) begin
      r.uop[r.uop.size()-1].pred_taken  = 1'b1;
      r.uop[r.uop.size()-1].pred_target = fin.target;
    end
    return r;
  endfunction

  // JAL or C.J, from the micro-op format: CLS_JUMP with no rs1 and no fusion
  function automatic bit direct_jump(knp_op_t o);
    return o.cls == CLS_JUMP && o.rs1_rf == RF_NONE && o.fuse == FUSE_NONE;
  endfunction

  function automatic int slots_of(knp_op_t o);
    return imm_is_short(o) ? 1 : 2;
  endfunction

  // micro-ops of a window line: the longest prefix whose slot count fits the chain
  function automatic int fit_count(knp_uc_line_t l, int chain_slots);
    int used;
    used = 0;
    for (int k = 0; k < int'(l.count); k++) begin
      if (used + slots_of(l.uop[k].op) > chain_slots) return k;
      used += slots_of(l.uop[k].op);
    end
    return int'(l.count);
  endfunction

  function automatic int slot_count(knp_uc_line_t l);
    int used;
    used = 0;
    for (int k = 0; k < int'(l.count); k++) used += slots_of(l.uop[k].op);
    return used;
  endfunction

  function automatic string uop_text(knp_uop_t u);
    return $sformatf(
        "pc %h ptr %0d ofs %0d cls %0d fuse %0d npar %0d imm %h taken %0b",
        u.pc,
        u.ptr,
        u.ofs,
        u.op.cls,
        u.op.fuse,
        u.op.npar,
        u.op.imm,
        u.pred_taken
    );
  endfunction

endpackage
