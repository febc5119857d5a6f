package knp_align_model_pkg;

  import knp_pkg::*;
  import knp_uop_pkg::*;

  // how the scan of a block ended
  typedef enum int {
    END_FALL,
    END_TAKEN,
    END_FAULT,
    END_BAD,
    END_JAL,
    END_NOT_CFI,
    END_TAKEN_OUTSIDE,
    END_LENGTH
  } end_kind_e;

  localparam int KIND_COUNT = 8;

  class align_result;
    end_kind_e      kind;
    logic           redirect;
    knp_pred_t      redirect_pred;
    logic           fault;
    logic           fault_upper;
    knp_align_grp_t groups          [$];
    int             inst_count;
    int             fall_end;
    int             nominal_last;
    // fusion statistics: lane of every pair start, pairs refused at a window edge
    int             pair_lanes      [$];
    int             deferred_pairs;
    int             window_refusals;
  endclass

  // reference model, one block at a time
  class align_model;

    static function automatic logic [31:0] inst_raw(knp_fetch_blk_t b, int first, int len);
      logic [31:0] r;
      r = {16'h0, b.parcel[first]};
      if (len == 2) r[31:16] = b.parcel[first+1];
      return r;
    endfunction

    static function automatic knp_vaddr_t parcel_pc(knp_fetch_blk_t b, int ofs);
      return b.start + knp_vaddr_t'(2 * ofs);
    endfunction

    // jal and c.j immediates, from the isa manual bit maps
    static function automatic knp_vaddr_t jump_offset(logic [31:0] r, int len);
      logic [20:0] j;
      logic [11:0] c;
      if (len == 2) begin
        j[20] = r[31];
        j[10:1] = r[30:21];
        j[11] = r[20];
        j[19:12] = r[19:12];
        j[0] = 1'b0;
        return knp_vaddr_t'(signed'(j));
      end
      c[11]  = r[12];
      c[4]   = r[11];
      c[9:8] = r[10:9];
      c[10]  = r[8];
      c[6]   = r[7];
      c[7]   = r[6];
      c[3:1] = r[5:3];
      c[5]   = r[2];
      c[0]   = 1'b0;
      return knp_vaddr_t'(signed'(c));
    endfunction

    // instruction list of the fall-through block
    static function automatic void boundaries(knp_fetch_blk_t b, output int firsts[$],
                                              output int lens[$], output int nominal,
                                              output int fall_end);
      int to_page_end;
      int f;
      firsts = {};
      lens = {};
      to_page_end = (4096 - int'(b.start[11:0])) / 2;
      nominal = (to_page_end - 1 < 15) ? to_page_end - 1 : 15;
      f = 0;
      while (f <= nominal) begin
        firsts.push_back(f);
        lens.push_back(b.pd[f].len32 ? 2 : 1);
        f += lens[lens.size()-1];
      end
      fall_end = f - 1;
    endfunction

    // the prediction a correct predictor gives for a branch-free fall-through
    static function automatic knp_pred_t fall_pred(knp_fetch_blk_t b);
      int firsts[$];
      int lens[$];
      int nominal;
      int fall_end;
      knp_pred_t p;
      boundaries(b, firsts, lens, nominal, fall_end);
      p = '0;
      p.end_ofs = knp_ofs_t'(fall_end);
      p.target = parcel_pc(b, fall_end + 1);
      return p;
    endfunction

    static function automatic align_result run(knp_fetch_blk_t b, knp_pred_t pred);
      align_result res;
      int firsts[$];
      int lens[$];
      int nominal;
      int fall_end;
      int stop;
      int delivered;
      int e;
      int new_end;
      knp_fault_e code;
      logic upper;
      knp_pred_t fin;
      knp_inst_t insts[$];
      logic fuse[$];
      knp_align_grp_t g;
      int lanes;
      int fault_lane;

      res = new();
      boundaries(b, firsts, lens, nominal, fall_end);
      res.fall_end = fall_end;
      res.nominal_last = nominal;
      res.kind = END_FALL;
      res.fault = 1'b0;
      res.fault_upper = 1'b0;
      res.redirect = 1'b0;
      res.deferred_pairs = 0;
      res.window_refusals = 0;
      stop = firsts.size() - 1;
      e = int'(pred.end_ofs);
      code = FAULT_NONE;
      upper = 1'b0;

      // walk the instructions in order, the first event decides
      if (b.bad) begin
        res.kind = END_BAD;
        stop = 0;
        code = (b.fault[0] != FAULT_NONE) ? b.fault[0] : FAULT_ACCESS;
      end else begin
        for (int i = 0; i < firsts.size(); i++) begin
          int f;
          int l;
          f = firsts[i];
          l = f + lens[i] - 1;
          if (b.fault[f] != FAULT_NONE) begin
            res.kind = END_FAULT;
            code = b.fault[f];
            stop = i;
            break;
          end
          if (lens[i] == 2 && b.fault[f+1] != FAULT_NONE) begin
            res.kind = END_FAULT;
            code = b.fault[f+1];
            upper = 1'b1;
            stop = i;
            break;
          end
          if (pred.taken && e >= f && e <= l) begin
            if (b.pd[f].cfi == PD_JAL && e != l) res.kind = END_JAL;
            else if (e == l && b.pd[f].cfi != PD_NONE) res.kind = END_TAKEN;
            else res.kind = END_NOT_CFI;
            stop = i;
            break;
          end
          if (b.pd[f].cfi == PD_JAL) begin
            res.kind = END_JAL;
            stop = i;
            break;
          end
        end
        if (res.kind == END_FALL) begin
          if (pred.taken) res.kind = END_TAKEN_OUTSIDE;
          else if (e != fall_end) res.kind = END_LENGTH;
        end
      end

      // a rejected predicted end extends the block, which still ends at its first fault
      fault_lane = (res.kind inside {END_FAULT, END_BAD}) ? stop : -1;
      if (res.kind == END_NOT_CFI) begin
        for (int i = stop + 1; i < firsts.size(); i++) begin
          int f;
          f = firsts[i];
          if (b.fault[f] != FAULT_NONE) begin
            code = b.fault[f];
            fault_lane = i;
            break;
          end
          if (lens[i] == 2 && b.fault[f+1] != FAULT_NONE) begin
            code = b.fault[f+1];
            upper = 1'b1;
            fault_lane = i;
            break;
          end
        end
      end

      if (res.kind inside {END_TAKEN, END_JAL}) delivered = stop + 1;
      else if (fault_lane >= 0) delivered = fault_lane + 1;
      else delivered = firsts.size();
      res.inst_count = delivered;
      res.fault = fault_lane >= 0;
      res.fault_upper = upper;

      // corrected prediction
      fin = pred;
      if (res.kind inside {END_JAL, END_NOT_CFI, END_TAKEN_OUTSIDE, END_LENGTH}) begin
        res.redirect = 1'b1;
        fin = '0;
        if (res.kind == END_JAL) begin
          logic [31:0] r;
          r = inst_raw(b, firsts[stop], lens[stop]);
          new_end = firsts[stop] + lens[stop] - 1;
          fin.taken = 1'b1;
          fin.cfi = (lens[stop] == 2 && (r[11:7] == 5'd1 || r[11:7] == 5'd5)) ? CFI_CALL : CFI_JUMP;
          fin.target = parcel_pc(b, firsts[stop]) + jump_offset(r, lens[stop]);
        end else begin
          new_end = fall_end;
          fin.taken = 1'b0;
          fin.cfi = CFI_NONE;
          fin.target = parcel_pc(b, fall_end + 1);
        end
        fin.end_ofs = knp_ofs_t'(new_end);
        for (int j = 0; j < 2; j++) begin
          if (pred.br_valid[j] && int'(pred.br_ofs[j]) <= new_end) begin
            fin.br_valid[j] = 1'b1;
            fin.br_ofs[j]   = pred.br_ofs[j];
            fin.br_taken[j] = pred.br_taken[j];
          end
        end
        res.redirect_pred = fin;
      end

      // delivered instructions
      for (int i = 0; i < delivered; i++) begin
        knp_inst_t in;
        in = '0;
        in.first_ofs = knp_ofs_t'(firsts[i]);
        if (res.fault && i == fault_lane) begin
          in.raw = '0;
          in.len32 = 1'b0;
          in.fault = code;
          in.fault_upper = upper;
        end else begin
          in.raw = inst_raw(b, firsts[i], lens[i]);
          in.len32 = (lens[i] == 2);
          in.pred_taken = (res.kind inside {END_TAKEN, END_JAL}) && i == stop;
        end
        insts.push_back(in);
        fuse.push_back(1'b0);
      end

      // greedy pairs
      begin
        int i;
        i = 0;
        while (i + 1 < delivered) begin
          logic ok;
          logic same_window;
          ok = insts[i].fault == FAULT_NONE && insts[i+1].fault == FAULT_NONE &&
              fuse_pair(fuse_key(insts[i].raw), fuse_key(insts[i+1].raw)) != FUSE_NONE;
          same_window = parcel_pc(b, firsts[i]) [VA_W-1:5] == parcel_pc(b, firsts[i+1]) [VA_W-1:5];
          if (ok && !same_window) res.window_refusals++;
          if (ok && same_window) begin
            fuse[i] = 1'b1;
            insts[i].fuse_next = 1'b1;
            i += 2;
          end else begin
            i += 1;
          end
        end
      end

      // groups of six, five when a pair would start in the top lane
      g = '0;
      lanes = 0;
      for (int i = 0; i < delivered; i++) begin
        if (lanes == ALIGN_LANES || (lanes == ALIGN_LANES - 1 && fuse[i])) begin
          if (lanes == ALIGN_LANES - 1) res.deferred_pairs++;
          res.groups.push_back(g);
          g = '0;
          lanes = 0;
        end
        if (fuse[i]) res.pair_lanes.push_back(lanes);
        g.lane[lanes] = insts[i];
        g.lane_valid[lanes] = 1'b1;
        lanes++;
      end
      res.groups.push_back(g);
      foreach (res.groups[k]) begin
        res.groups[k].ptr = b.ptr;
        res.groups[k].start = b.start;
        res.groups[k].bad = b.bad;
        res.groups[k].pred_target = fin.target;
        res.groups[k].last = (k == res.groups.size() - 1);
      end
      return res;
    endfunction

  endclass

endpackage
