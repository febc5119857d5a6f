package btb_model_pkg;

  import knp_pkg::*;

  localparam int L0_SIZE = 64;
  localparam int SETS = 1024;
  localparam int WAYS = 4;
  localparam int SWEEP_CYCLES = 1024;

  typedef struct {
    bit         valid;
    int         ofs;
    knp_cfi_e   cfi;
    int         ctr;
    bit         no_target;
    knp_vaddr_t target;
  } slot_m;

  typedef struct {
    bit         valid;
    knp_vaddr_t start;
    bit         straddle;
    slot_m      slot[2];
  } entry_m;

  typedef struct {
    bit         valid;
    knp_vaddr_t pc;
    knp_pred_t  pred;
  } l0_entry_m;

  typedef struct {
    bit            valid;
    knp_vaddr_t    pc;
    bit            hit;
    knp_pred_t     pred;
    knp_btb_meta_t meta;
  } lookup_m;

  // one read-modify-write as the model expects it
  typedef struct {
    knp_btb_train_t req;
    int             set;
    bit             write;
    int             way;
    entry_m         entry;
    bit             evict;
  } rmw_m;

  class btb_model;
    l0_entry_m l0         [L0_SIZE];
    int        l0_pointer;
    entry_m    l1         [   SETS] [WAYS];
    int        l1_pointer;
    int        swept;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (l0[i]) l0[i].valid = 0;
      l0_pointer = 0;
      foreach (l1[s, w]) l1[s][w] = empty_entry();
      l1_pointer = 0;
      swept = 0;
    endfunction

    function entry_m empty_entry();
      entry_m e;
      e.valid = 0;
      e.start = '0;
      e.straddle = 0;
      for (int s = 0; s < 2; s++) e.slot[s] = empty_slot();
      return e;
    endfunction

    function slot_m empty_slot();
      slot_m s;
      s.valid = 0;
      s.ofs = 0;
      s.cfi = CFI_NONE;
      s.ctr = 0;
      s.no_target = 0;
      s.target = '0;
      return s;
    endfunction

    // one cycle out of reset has passed
    function void tick();
      if (swept < SWEEP_CYCLES) swept++;
    endfunction

    function bit ready();
      return swept >= SWEEP_CYCLES;
    endfunction

    // geometry
    static function int set_of(knp_vaddr_t pc);
      int window_low;
      int fold;
      window_low = int'((pc >> 5) % 64);
      fold = int'(((pc >> 11) % 16) ^ ((pc >> 1) % 16));
      return fold * 64 + window_low;
    endfunction

    static function int fall_end(knp_vaddr_t pc);
      int to_page_end;
      to_page_end = (4096 - int'(pc % 4096)) / 2;
      return ((to_page_end < 16) ? to_page_end : 16) - 1;
    endfunction

    // the target lies in the start's 2 MiB region or in one of its neighbours, with the
    // region number wrapping at the ends of the 48-bit space
    static function bit fits(knp_vaddr_t start, knp_vaddr_t target);
      bit [26:0] distance;
      distance = 27'((target >> 21) - (start >> 21));
      return (distance inside {27'd0, 27'd1, 27'h7ff_ffff}) && (target % 2 == 0);
    endfunction

    static function bit same_block(knp_vaddr_t a, knp_vaddr_t b);
      return (a >> 1) == (b >> 1);
    endfunction

    // l0
    function void l0_lookup(knp_vaddr_t pc, bit en, output bit hit, output knp_pred_t pred);
      hit  = 0;
      pred = '0;
      if (!en) return;
      foreach (l0[i]) begin
        if (l0[i].valid && l0[i].pc == pc) begin
          hit  = 1;
          pred = l0[i].pred;
        end
      end
    endfunction

    function void l0_write(knp_vaddr_t pc, bit keep, knp_pred_t pred);
      int found;
      int victim;
      found = -1;
      foreach (l0[i]) if (l0[i].valid && l0[i].pc == pc) found = i;
      if (found >= 0) begin
        if (keep) l0[found].pred = pred;
        else l0[found].valid = 0;
        return;
      end
      if (!keep) return;
      victim = -1;
      for (int i = L0_SIZE - 1; i >= 0; i--) if (!l0[i].valid) victim = i;
      if (victim < 0) begin
        victim = l0_pointer;
        l0_pointer = (l0_pointer + 1) % L0_SIZE;
      end
      l0[victim].valid = 1;
      l0[victim].pc = pc;
      l0[victim].pred = pred;
    endfunction

    function int l0_count();
      int n = 0;
      foreach (l0[i]) n += l0[i].valid;
      return n;
    endfunction

    // l1 lookup
    function int find_way(knp_vaddr_t pc);
      int set = set_of(pc);
      for (int w = 0; w < WAYS; w++) begin
        if (l1[set][w].valid && same_block(l1[set][w].start, pc)) return w;
      end
      return -1;
    endfunction

    function lookup_m lookup(knp_vaddr_t pc, bit en);
      lookup_m r;
      int way;
      int last;
      int nbr;
      entry_m e;
      r.valid = 1;
      r.pc = pc;
      r.hit = 0;
      r.pred = '0;
      r.meta = '0;
      way = (ready() && en) ? find_way(pc) : -1;
      last = fall_end(pc);
      r.pred.end_ofs = knp_ofs_t'(last);
      r.pred.cfi = CFI_NONE;
      if (way < 0) return r;
      e = l1[set_of(pc)][way];
      r.hit = 1;
      r.meta.hit = 1;
      r.meta.way = 2'(way);
      r.meta.straddle = e.straddle;
      for (int s = 0; s < 2; s++) begin
        r.meta.slot_valid[s] = e.slot[s].valid;
        r.meta.slot_ofs[s] = knp_ofs_t'(e.slot[s].ofs);
        r.meta.slot_cfi[s] = e.slot[s].cfi;
        r.meta.slot_ctr[s] = 2'(e.slot[s].ctr);
        r.meta.slot_no_target[s] = e.slot[s].no_target;
      end
      if (e.straddle) last++;
      r.pred.end_ofs = knp_ofs_t'(last);
      nbr = 0;
      for (int s = 0; s < 2; s++) begin
        bit taken;
        // a slot without a stored target is never predicted from the l1 alone
        if (!e.slot[s].valid || e.slot[s].no_target || e.slot[s].ofs > last) continue;
        taken = (e.slot[s].cfi != CFI_BRANCH) || (e.slot[s].ctr >= 2);
        if (e.slot[s].cfi == CFI_BRANCH) begin
          r.pred.br_valid[nbr] = 1;
          r.pred.br_ofs[nbr]   = knp_ofs_t'(e.slot[s].ofs);
          r.pred.br_taken[nbr] = taken;
          nbr++;
        end
        if (taken) begin
          r.pred.taken = 1;
          r.pred.end_ofs = knp_ofs_t'(e.slot[s].ofs);
          r.pred.cfi = e.slot[s].cfi;
          r.pred.target = e.slot[s].target;
          break;
        end
      end
      return r;
    endfunction

    // training decision, from the request alone
    static function bit learns_straddle(knp_btb_train_t t);
      return !t.taken && !t.pred.taken;
    endfunction

    static function bit straddle_of(knp_btb_train_t t);
      return int'(t.pred.end_ofs) == fall_end(t.start) + 1;
    endfunction

    // returns and indirect jumps are kept without a target when it does not fit
    static function bit no_target_of(knp_btb_train_t t);
      return t.target_ok && !fits(t.start, t.target) &&
          (t.cfi inside {CFI_RET, CFI_JUMP_IND, CFI_CALL_IND});
    endfunction

    static function bit installable(knp_btb_train_t t);
      return (t.target_ok && fits(t.start, t.target)) || no_target_of(t);
    endfunction

    static function knp_vaddr_t stored_target(knp_btb_train_t t);
      return no_target_of(t) ? knp_vaddr_t'(t.start >> 21 << 21) : t.target;
    endfunction

    static function int step(int ctr, bit taken);
      if (taken) return (ctr < 3) ? ctr + 1 : 3;
      return (ctr > 0) ? ctr - 1 : 0;
    endfunction

    static function bit decide(knp_btb_train_t t);
      bit change = 0;
      int in_slot = -1;
      for (int s = 0; s < 2; s++) begin
        if (!t.meta.hit || !t.meta.slot_valid[s]) continue;
        if (t.meta.slot_cfi[s] == CFI_BRANCH && t.meta.slot_ofs[s] <= t.last_ofs) begin
          bit taken = t.taken && (t.taken_ofs == t.meta.slot_ofs[s]);
          if (step(int'(t.meta.slot_ctr[s]), taken) != int'(t.meta.slot_ctr[s])) change = 1;
        end
        if (t.meta.slot_ofs[s] == t.taken_ofs) in_slot = s;
      end
      if (t.taken) begin
        if (in_slot < 0) begin
          if (installable(t)) change = 1;
        end else begin
          if (!installable(t)) change = 1;
          if (t.meta.slot_cfi[in_slot] != t.cfi) change = 1;
          if (installable(t) && t.meta.slot_no_target[in_slot] != no_target_of(t)) change = 1;
          if (!no_target_of(
                  t
              ) && t.pred.taken && t.pred.end_ofs == t.taken_ofs && t.cfi != CFI_RET &&
                  t.pred.target != t.target)
            change = 1;
        end
      end
      if (learns_straddle(t)) begin
        if (t.meta.hit ? (t.meta.straddle != straddle_of(t)) : straddle_of(t)) change = 1;
      end
      return change;
    endfunction

    static function bit same_entry(entry_m a, entry_m b);
      if (a.valid != b.valid || a.straddle != b.straddle) return 0;
      if (a.valid && !same_block(a.start, b.start)) return 0;
      for (int s = 0; s < 2; s++) begin
        if (a.slot[s].valid != b.slot[s].valid) return 0;
        if (a.slot[s].valid) begin
          if (a.slot[s].ofs != b.slot[s].ofs || a.slot[s].cfi != b.slot[s].cfi ||
              a.slot[s].ctr != b.slot[s].ctr || a.slot[s].no_target != b.slot[s].no_target ||
              a.slot[s].target != b.slot[s].target)
            return 0;
        end
      end
      return 1;
    endfunction

    // read-modify-write on the current contents
    function rmw_m modify(knp_btb_train_t t);
      rmw_m r;
      int set;
      int way;
      int match;
      entry_m e;
      slot_m fresh;
      bit create;
      set = set_of(t.start);
      r.req = t;
      r.set = set;
      r.evict = 0;
      way = find_way(t.start);
      create = (t.taken && installable(t)) || (learns_straddle(t) && straddle_of(t));
      if (way < 0 && !create) begin
        r.write = 0;
        r.way   = 0;
        r.entry = empty_entry();
        return r;
      end
      if (way >= 0) begin
        e = l1[set][way];
      end else begin
        for (int w = WAYS - 1; w >= 0; w--) if (!l1[set][w].valid) way = w;
        if (way < 0) begin
          way = l1_pointer;
          r.evict = 1;
        end
        e = empty_entry();
        e.valid = 1;
        e.start = t.start;
      end

      // counters
      for (int s = 0; s < 2; s++) begin
        if (e.slot[s].valid && e.slot[s].cfi == CFI_BRANCH && e.slot[s].ofs <= int'(t.last_ofs))
          e.slot[s].ctr = step(e.slot[s].ctr, t.taken && int'(t.taken_ofs) == e.slot[s].ofs);
      end

      // taken cfi
      if (t.taken) begin
        match = -1;
        for (int s = 0; s < 2; s++)
        if (e.slot[s].valid && e.slot[s].ofs == int'(t.taken_ofs)) match = s;
        if (match >= 0) begin
          if (installable(t)) begin
            if (e.slot[match].cfi != t.cfi) e.slot[match].ctr = 2;
            e.slot[match].cfi = t.cfi;
            e.slot[match].no_target = no_target_of(t);
            e.slot[match].target = stored_target(t);
          end else begin
            // drop the slot, the other one moves to the front
            if (match == 0) e.slot[0] = e.slot[1];
            e.slot[1] = empty_slot();
          end
        end else if (installable(t)) begin
          slot_m list[$];
          fresh.valid = 1;
          fresh.ofs = int'(t.taken_ofs);
          fresh.cfi = t.cfi;
          fresh.ctr = 2;
          fresh.no_target = no_target_of(t);
          fresh.target = stored_target(t);
          if (e.slot[0].valid) list.push_back(e.slot[0]);
          list.push_back(fresh);
          list.sort(x) with (x.ofs);
          e.slot[0] = list[0];
          e.slot[1] = (list.size() > 1) ? list[1] : empty_slot();
          if (int'(t.taken_ofs) == fall_end(t.start) + 1) e.straddle = 1;
        end
      end

      if (learns_straddle(t)) e.straddle = straddle_of(t);

      r.way   = way;
      r.entry = e;
      r.write = !same_entry(e, l1[set][way]);
      return r;
    endfunction

    function void apply(rmw_m r);
      l1[r.set][r.way] = r.entry;
      if (r.evict) l1_pointer = (l1_pointer + 1) % WAYS;
    endfunction

  endclass

endpackage
