package knp_align_stim_pkg;

  import knp_pkg::*;
  import knp_uop_pkg::*;
  import knp_align_model_pkg::*;

  typedef struct {
    logic [31:0] raw;
    int          len;
  } inst_t;

  typedef struct {
    knp_fetch_blk_t blk;
    knp_pred_t      pred;
  } item_t;

  class align_stim;

    static function automatic int rnd(int lo, int hi);
      return int'($urandom_range(hi, lo));
    endfunction

    static function automatic logic [4:0] any_reg();
      return 5'($urandom_range(31, 1));
    endfunction

    static function automatic inst_t mk(logic [31:0] raw);
      inst_t i;
      i.raw = raw;
      i.len = (raw[1:0] == 2'b11) ? 2 : 1;
      return i;
    endfunction

    // compressed, not a control transfer
    static function automatic inst_t rvc_plain();
      logic [4:0] rd;
      logic [4:0] rs2;
      logic [5:0] imm;
      rd  = any_reg();
      rs2 = any_reg();
      imm = 6'($urandom_range(63, 1));
      case (rnd(
          0, 2
      ))
        0: return mk({16'h0, 3'b000, imm[5], rd, imm[4:0], 2'b01});
        1: return mk({16'h0, 4'b1000, rd, rs2, 2'b10});
        default: return mk({16'h0, 4'b1001, rd, rs2, 2'b10});
      endcase
    endfunction

    // 32-bit, not a control transfer
    static function automatic inst_t i32_plain();
      logic [11:0] imm;
      imm = 12'($urandom);
      case (rnd(
          0, 2
      ))
        0: return mk({7'b0, any_reg(), any_reg(), 3'b000, any_reg(), 7'b0110011});
        1: return mk({imm, any_reg(), 3'b110, any_reg(), 7'b0010011});
        default: return mk({imm[11:5], any_reg(), any_reg(), 3'b011, imm[4:0], 7'b0100011});
      endcase
    endfunction

    static function automatic inst_t plain();
      return (rnd(0, 1) == 0) ? rvc_plain() : i32_plain();
    endfunction

    static function automatic inst_t cj();
      return mk({16'h0, 3'b101, 11'($urandom), 2'b01});
    endfunction

    static function automatic inst_t jal(logic [4:0] rd);
      return mk({20'($urandom), rd, 7'b1101111});
    endfunction

    static function automatic inst_t branch32();
      return mk({7'($urandom), any_reg(), any_reg(), 3'b001, 5'($urandom), 7'b1100011});
    endfunction

    static function automatic inst_t branch16();
      return mk({16'h0, 3'b110, 11'($urandom), 2'b01});
    endfunction

    static function automatic inst_t jalr32();
      return mk({12'($urandom), any_reg(), 3'b000, any_reg(), 7'b1100111});
    endfunction

    static function automatic inst_t jr16();
      return mk({16'h0, 4'b1000, any_reg(), 5'b0, 2'b10});
    endfunction

    static function automatic inst_t cfi_any();
      case (rnd(
          0, 5
      ))
        0: return cj();
        1: return jal(5'($urandom));
        2: return branch32();
        3: return branch16();
        4: return jalr32();
        default: return jr16();
      endcase
    endfunction

    static function automatic inst_t not_jal_cfi();
      case (rnd(
          0, 3
      ))
        0: return branch32();
        1: return branch16();
        2: return jalr32();
        default: return jr16();
      endcase
    endfunction

    // a pair that fuses when both lie in one window
    static function automatic void fusable(output inst_t a, output inst_t b);
      logic [4:0] rd;
      logic [2:0] rc;
      logic [5:0] imm;
      rd = any_reg();
      while (rd == 5'd2) rd = any_reg();
      rc  = 3'($urandom);
      imm = 6'($urandom_range(63, 1));
      case (rnd(
          0, 4
      ))
        0: begin
          a = mk({20'($urandom), rd, 7'b0110111});
          b = mk({12'($urandom), rd, 3'b000, rd, 7'b0010011});
        end
        1: begin
          a = mk({16'h0, 3'b011, imm[5], rd, imm[4:0], 2'b01});
          b = mk({16'h0, 3'b000, imm[5], rd, imm[4:0], 2'b01});
        end
        2: begin
          a = mk({20'($urandom), rd, 7'b0010111});
          b = mk({12'($urandom), rd, 3'b000, rd, 7'b1100111});
        end
        3: begin
          a = mk({6'b0, 6'($urandom), any_reg(), 3'b001, rd, 7'b0010011});
          b = mk({6'b0, 6'($urandom), rd, 3'b101, rd, 7'b0010011});
        end
        default: begin
          a = mk({16'h0, 3'b000, 1'b0, {2'b01, rc}, 5'($urandom), 2'b10});
          b = mk({16'h0, 3'b100, 1'b0, 2'b00, rc, 5'($urandom), 2'b01});
        end
      endcase
    endfunction

    // lay instructions from parcel 0 and fill the rest of the 17 parcels
    static function automatic knp_fetch_blk_t place(knp_vaddr_t start, inst_t prog[$]);
      knp_fetch_blk_t b;
      int p;
      b = '0;
      b.start = start;
      for (int q = 0; q < FETCH_PARCELS; q++) b.parcel[q] = 16'($urandom);
      p = 0;
      foreach (prog[i]) begin
        if (p < FETCH_PARCELS) b.parcel[p] = prog[i].raw[15:0];
        if (prog[i].len == 2 && p + 1 < FETCH_PARCELS) b.parcel[p+1] = prog[i].raw[31:16];
        p += prog[i].len;
      end
      for (int q = 0; q < FETCH_PARCELS; q++) b.pd[q] = predecode(b.parcel[q]);
      for (int q = 0; q < FETCH_PARCELS; q++) b.fault[q] = FAULT_NONE;
      return b;
    endfunction

    // start address with a given parcel slot, away from a page end
    static function automatic knp_vaddr_t start_at(int slot);
      knp_vaddr_t a;
      a = knp_vaddr_t'({$urandom, $urandom});
      a[11:5] = 7'($urandom_range(120, 0));
      a[4:0] = 5'(2 * slot);
      return a;
    endfunction

    static function automatic knp_vaddr_t start_page_end(int parcels_left);
      knp_vaddr_t a;
      a = knp_vaddr_t'({$urandom, $urandom});
      a[11:0] = 12'(4096 - 2 * parcels_left);
      return a;
    endfunction

    // random conditional-branch list inside the block
    static function automatic void random_branches(ref knp_pred_t p);
      int o0;
      int o1;
      o0 = rnd(0, 16);
      o1 = rnd(o0, 16);
      p.br_valid = 2'($urandom);
      p.br_ofs[0] = knp_ofs_t'(o0);
      p.br_ofs[1] = knp_ofs_t'(o1);
      p.br_taken = 2'($urandom);
    endfunction

    // predicted taken at the instruction that starts at parcel first
    static function automatic knp_pred_t taken_at(knp_fetch_blk_t b, int first);
      knp_pred_t p;
      p = '0;
      p.taken = 1'b1;
      p.end_ofs = knp_ofs_t'(first + (b.pd[first].len32 ? 1 : 0));
      p.cfi = CFI_BRANCH;
      p.target = knp_vaddr_t'({$urandom, $urandom});
      return p;
    endfunction

    static function automatic inst_t random_inst(int cfi_pct);
      int r;
      r = rnd(0, 99);
      if (r < cfi_pct) return cfi_any();
      if (r < cfi_pct + 8) return mk({16'($urandom), 16'($urandom)});
      return plain();
    endfunction

    // a random block and a prediction that is mostly right
    static function automatic item_t random_item();
      item_t it;
      inst_t prog[$];
      inst_t a;
      inst_t b;
      int firsts[$];
      int lens[$];
      int nominal;
      int fall_end;
      int choice;
      knp_vaddr_t start;
      int parcels;

      if (rnd(0, 9) == 0) start = start_page_end(rnd(1, 16));
      else start = start_at(rnd(0, 15));
      parcels = 0;
      while (parcels < FETCH_PARCELS) begin
        if (rnd(0, 5) == 0) begin
          fusable(a, b);
          prog.push_back(a);
          prog.push_back(b);
          parcels += a.len + b.len;
        end else begin
          prog.push_back(random_inst(6));
          parcels += prog[prog.size()-1].len;
        end
      end
      it.blk = place(start, prog);
      align_model::boundaries(it.blk, firsts, lens, nominal, fall_end);

      // prediction
      choice  = rnd(0, 99);
      it.pred = align_model::fall_pred(it.blk);
      if (choice < 35) begin
        int cands[$];
        foreach (firsts[i]) if (it.blk.pd[firsts[i]].cfi != PD_NONE) cands.push_back(firsts[i]);
        if (cands.size() > 0) it.pred = taken_at(it.blk, cands[rnd(0, cands.size()-1)]);
      end else if (choice < 45) begin
        it.pred = taken_at(it.blk, firsts[rnd(0, firsts.size()-1)]);
      end else if (choice < 52) begin
        it.pred.end_ofs = knp_ofs_t'($urandom);
        it.pred.taken   = 1'($urandom);
      end else if (choice < 58) begin
        it.pred.end_ofs = knp_ofs_t'(fall_end ^ 1);
      end
      random_branches(it.pred);
      if (rnd(0, 3) == 0) it.pred.br_valid = '0;

      // faults: a line or page tail, or one parcel
      choice = rnd(0, 99);
      if (choice < 6) begin
        int from;
        knp_fault_e code;
        from = rnd(0, 16);
        code = rnd(0, 1) ? FAULT_PAGE : FAULT_ACCESS;
        for (int q = from; q < FETCH_PARCELS; q++) it.blk.fault[q] = code;
      end else if (choice < 8) begin
        it.blk.fault[rnd(0, 16)] = rnd(0, 1) ? FAULT_PAGE : FAULT_ACCESS;
      end else if (choice < 9) begin
        it.blk.bad = 1'b1;
        for (int q = 0; q < FETCH_PARCELS; q++) begin
          it.blk.fault[q] = (rnd(0, 3) == 0) ? FAULT_NONE : FAULT_PAGE;
        end
      end

      // predecode of faulting parcels is not trusted
      for (int q = 0; q < FETCH_PARCELS; q++) begin
        if (it.blk.fault[q] != FAULT_NONE && rnd(0, 1) == 0) it.blk.pd[q] = knp_pd_t'($urandom);
      end
      return it;
    endfunction

    static function automatic item_t item(knp_fetch_blk_t b, knp_pred_t p);
      item_t it;
      it.blk  = b;
      it.pred = p;
      return it;
    endfunction

    static function automatic void repeat_inst(ref inst_t prog[$], input int n, input int kind);
      for (int i = 0; i < n; i++) begin
        case (kind)
          0: prog.push_back(rvc_plain());
          1: prog.push_back(i32_plain());
          default: prog.push_back(plain());
        endcase
      end
    endfunction

    // block shapes at every start parcel
    static function automatic void shape_items(ref item_t q[$]);
      for (int slot = 0; slot < WINDOW_PARCELS; slot++) begin
        for (int kind = 0; kind < 3; kind++) begin
          inst_t prog[$];
          knp_fetch_blk_t b;
          repeat_inst(prog, 17, kind);
          b = place(start_at(slot), prog);
          q.push_back(item(b, align_model::fall_pred(b)));
        end
      end
    endfunction

    // 32-bit instructions in the last parcel of the block
    static function automatic void straddle_items(ref item_t q[$]);
      int slots[4] = '{0, 3, 8, 15};
      foreach (slots[s]) begin
        inst_t prog[$];
        knp_fetch_blk_t b;
        knp_pred_t p;
        repeat_inst(prog, 15, 0);
        prog.push_back(i32_plain());
        b = place(start_at(slots[s]), prog);
        q.push_back(item(b, align_model::fall_pred(b)));
        p = align_model::fall_pred(b);
        p.end_ofs = 5'd15;
        q.push_back(item(b, p));

        prog = {};
        repeat_inst(prog, 16, 0);
        b = place(start_at(slots[s]), prog);
        p = align_model::fall_pred(b);
        p.end_ofs = 5'd16;
        q.push_back(item(b, p));

        prog = {};
        repeat_inst(prog, 8, 1);
        b = place(start_at(slots[s]), prog);
        q.push_back(item(b, align_model::fall_pred(b)));

        // a taken branch that straddles
        prog = {};
        repeat_inst(prog, 15, 0);
        prog.push_back(branch32());
        b = place(start_at(slots[s]), prog);
        q.push_back(item(b, taken_at(b, 15)));
      end
    endfunction

    // blocks cut at the page end
    static function automatic void page_items(ref item_t q[$]);
      for (int left = 1; left <= WINDOW_PARCELS; left++) begin
        inst_t prog[$];
        knp_fetch_blk_t b;
        repeat_inst(prog, 17, 2);
        b = place(start_page_end(left), prog);
        q.push_back(item(b, align_model::fall_pred(b)));

        // straddler into the next page, which faults
        prog = {};
        repeat_inst(prog, left - 1, 0);
        prog.push_back(i32_plain());
        repeat_inst(prog, 8, 2);
        b = place(start_page_end(left), prog);
        q.push_back(item(b, align_model::fall_pred(b)));
        for (int p = left; p < FETCH_PARCELS; p++) b.fault[p] = FAULT_PAGE;
        q.push_back(item(b, align_model::fall_pred(b)));
        for (int p = left; p < FETCH_PARCELS; p++) b.fault[p] = FAULT_ACCESS;
        q.push_back(item(b, align_model::fall_pred(b)));

        // next page faults but nothing reaches it
        prog = {};
        repeat_inst(prog, 17, 0);
        b = place(start_page_end(left), prog);
        for (int p = left; p < FETCH_PARCELS; p++) b.fault[p] = FAULT_PAGE;
        q.push_back(item(b, align_model::fall_pred(b)));

        // this page faults from some parcel on
        prog = {};
        repeat_inst(prog, 17, 2);
        b = place(start_page_end(left), prog);
        for (int p = rnd(0, left - 1); p < FETCH_PARCELS; p++) b.fault[p] = FAULT_ACCESS;
        q.push_back(item(b, align_model::fall_pred(b)));
      end
    endfunction

    // each predecode check, and predictions that pass them
    static function automatic void override_items(ref item_t q[$]);
      logic [4:0] links[5] = '{5'd0, 5'd1, 5'd5, 5'd7, 5'd31};
      knp_fetch_blk_t b;
      knp_pred_t p;
      inst_t prog[$];
      int firsts[$];
      int lens[$];
      int nominal;
      int fall_end;

      for (int n = 0; n < 6; n++) begin
        foreach (links[r]) begin
          // direct jump before a predicted-taken branch
          prog = {};
          repeat_inst(prog, n, 2);
          prog.push_back((r == 0 && n % 2 == 0) ? cj() : jal(links[r]));
          repeat_inst(prog, 1, 2);
          prog.push_back(branch16());
          repeat_inst(prog, 10, 2);
          b = place(start_at(rnd(0, 15)), prog);
          align_model::boundaries(b, firsts, lens, nominal, fall_end);
          p = taken_at(b, firsts[n+2]);
          random_branches(p);
          q.push_back(item(b, p));

          // direct jump in a block predicted to fall through
          p = align_model::fall_pred(b);
          random_branches(p);
          q.push_back(item(b, p));

          // predicted taken at the jump itself
          q.push_back(item(b, taken_at(b, firsts[n])));

          // predicted end on the first parcel of a 32-bit jump
          if (lens[n] == 2) begin
            p = taken_at(b, firsts[n]);
            p.end_ofs = knp_ofs_t'(firsts[n]);
            q.push_back(item(b, p));
          end
        end
      end

      // direct jump as the last instruction, including the straddler
      for (int k = 0; k < 4; k++) begin
        prog = {};
        repeat_inst(prog, 15, 0);
        prog.push_back(k[0] ? cj() : jal(links[rnd(0, 4)]));
        repeat_inst(prog, 2, 0);
        b = place(start_at(k[1] ? 0 : 7), prog);
        q.push_back(item(b, align_model::fall_pred(b)));
      end

      // predicted-taken ends that are not a control transfer
      for (int k = 0; k < 24; k++) begin
        prog = {};
        repeat_inst(prog, 4, 2);
        prog.push_back(not_jal_cfi());
        repeat_inst(prog, 12, 2);
        b = place(start_at(rnd(0, 15)), prog);
        align_model::boundaries(b, firsts, lens, nominal, fall_end);
        case (k % 6)
          0: p = taken_at(b, firsts[rnd(0, 3)]);
          1: begin
            p = taken_at(b, firsts[4]);
            p.end_ofs = knp_ofs_t'(firsts[4] + lens[4]);
          end
          2: begin
            p = taken_at(b, firsts[4]);
            if (lens[4] == 2) p.end_ofs = knp_ofs_t'(firsts[4]);
            else p.end_ofs = knp_ofs_t'(fall_end + 1);
          end
          3: begin
            p = taken_at(b, firsts[4]);
            p.end_ofs = knp_ofs_t'(rnd(17, 31));
          end
          4: begin
            p = taken_at(b, firsts[4]);
            p.end_ofs = knp_ofs_t'(fall_end + 1);
          end
          default: p = taken_at(b, firsts[4]);
        endcase
        random_branches(p);
        q.push_back(item(b, p));
      end

      // a rejected predicted end, then a fault further on
      for (int k = 0; k < 8; k++) begin
        prog = {};
        repeat_inst(prog, 17, 2);
        b = place(start_at(rnd(0, 15)), prog);
        align_model::boundaries(b, firsts, lens, nominal, fall_end);
        p = taken_at(b, firsts[1]);
        for (int parcel = firsts[2] + rnd(0, 1) + k % 4; parcel < FETCH_PARCELS; parcel++) begin
          b.fault[parcel] = k[0] ? FAULT_PAGE : FAULT_ACCESS;
        end
        q.push_back(item(b, p));
      end

      // fall-through lengths that disagree
      for (int k = 0; k < 16; k++) begin
        prog = {};
        repeat_inst(prog, 17, 2);
        b = place(start_at(k), prog);
        p = align_model::fall_pred(b);
        p.end_ofs = knp_ofs_t'(rnd(0, 31));
        random_branches(p);
        q.push_back(item(b, p));
      end

      // jump targets that wrap at 48 bits
      for (int k = 0; k < 4; k++) begin
        prog = {};
        prog.push_back(k[0] ? cj() : jal(5'd1));
        repeat_inst(prog, 8, 2);
        b = place(k[1] ? 48'hffff_ffff_ffe4 : 48'h0000_0000_0008, prog);
        q.push_back(item(b, align_model::fall_pred(b)));
      end
    endfunction

    // fused pairs at each lane and at the window edge
    static function automatic void fuse_items(ref item_t q[$]);
      for (int lane = 0; lane < 12; lane++) begin
        for (int rep = 0; rep < 4; rep++) begin
          inst_t prog[$];
          inst_t a;
          inst_t b2;
          knp_fetch_blk_t b;
          repeat_inst(prog, lane, 0);
          fusable(a, b2);
          prog.push_back(a);
          prog.push_back(b2);
          repeat_inst(prog, 12, 0);
          b = place(start_at(0), prog);
          q.push_back(item(b, align_model::fall_pred(b)));
        end
      end
      for (int slot = 1; slot < WINDOW_PARCELS; slot++) begin
        for (int rep = 0; rep < 3; rep++) begin
          inst_t prog[$];
          inst_t a;
          inst_t b2;
          knp_fetch_blk_t b;
          repeat_inst(prog, 15 - slot, 0);
          fusable(a, b2);
          prog.push_back(a);
          prog.push_back(b2);
          repeat_inst(prog, 12, 0);
          b = place(start_at(slot), prog);
          q.push_back(item(b, align_model::fall_pred(b)));
        end
      end

      // back-to-back pairs fill the groups
      for (int rep = 0; rep < 8; rep++) begin
        inst_t prog[$];
        inst_t a;
        inst_t b2;
        knp_fetch_blk_t b;
        for (int k = 0; k < 6; k++) begin
          fusable(a, b2);
          prog.push_back(a);
          prog.push_back(b2);
        end
        b = place(start_at(rnd(0, 3)), prog);
        q.push_back(item(b, align_model::fall_pred(b)));
      end
    endfunction

  endclass

endpackage
