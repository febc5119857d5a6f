module knp_uc_lookup
  import knp_pkg::*;
  import knp_uc_pkg::*;
#(
    parameter int unsigned WAYS  = 8,
    parameter int unsigned SLOTS = 8
) (
    input knp_vaddr_t                               i_start,
    input knp_uc_reach_t                            i_reach,
    // key of each array parity, and which parity holds the first window
    input knp_uc_key_t   [1:0]                      i_key,
    input logic          [1:0]                      i_first,
    // prediction from the ftq entry, or the s2 rewrite of this cycle when i_use_s2 is set
    input knp_pred_t                                i_pred_rd,
    input knp_pred_t                                i_pred_s2,
    input logic                                     i_use_s2,
    // tags and valid bits by array parity
    input knp_uc_tag_t   [1:0][WAYS-1:0]            i_tag,
    input logic          [1:0][WAYS-1:0]            i_valid,
    // data of every way, for the immediate of a direct jump
    input knp_uc_data_t  [1:0][WAYS-1:0][SLOTS-1:0] i_data,

    // hit terms: the fall-through end, and a predicted-taken end by end offset
    output logic                                                 o_fall_hit,
    output logic      [WINDOW_PARCELS:0]                         o_ofs_hit,
    output logic      [             1:0][UC_CHAIN-1:0][WAYS-1:0] o_sel,
    output logic      [             4:0]                         o_end,
    output logic      [             4:0]                         o_count0,
    output logic      [             4:0]                         o_count1,
    output logic                                                 o_taken,
    output logic                                                 o_fix,
    output knp_pred_t                                            o_fix_pred
);

  localparam int unsigned REACH = WINDOW_PARCELS + 1;
  localparam int unsigned END_OFS = 1 << OFS_W;
  localparam int unsigned LINE_UOPS = (UC_CHAIN * SLOTS < WINDOW_PARCELS) ? UC_CHAIN * SLOTS :
                                      WINDOW_PARCELS;
  localparam int unsigned JUMP_IMM_W = UC_JUMP_IMM_W;

  // what one way would give as the head of the first or of the second window
  typedef struct packed {
    logic                    len2;
    logic                    len3;
    logic                    full;
    logic                    straddle;
    logic                    past15;
    logic                    end15;
    logic                    wide15;
    logic                    end16;
    logic                    cfi16;
    logic                    end_next;
    logic                    wide_next;
    logic                    cfi0;
    logic [WINDOW_PARCELS:0] cfi_lo;
    logic [WINDOW_PARCELS:0] cfi_hi;
  } way_t;

  // ways by array parity
  logic        [         1:0][    WAYS-1:0]           key_match;
  logic        [         1:0][    WAYS-1:0]           match0;
  logic        [         1:0][         1:0][WAYS-1:0] match1;
  logic        [         1:0][    WAYS-1:0][     1:0] pos_at;
  way_t        [         1:0][    WAYS-1:0]           way;

  // per window, the second at entry 0 and at entry 1
  logic        [UC_CHAIN-1:0][    WAYS-1:0]           sel0;
  logic        [         1:0][UC_CHAIN-1:0][WAYS-1:0] sel1;
  logic        [         1:0][UC_CHAIN-1:0]           any1;
  logic        [UC_CHAIN-1:0]                         any0;
  way_t                                               head0;
  way_t        [         1:0]                         head1_at;
  way_t                                               head1;
  logic                                               chain0;
  logic        [         1:0]                         chain1_at;
  logic                                               chain1;
  logic                                               use1;
  knp_uc_tag_t [         1:0]                         head;

  // end checks
  logic                                               term_end;
  logic                                               term_wide;
  logic                                               fall_ok;
  logic        [   REACH-1:0]                         cover_lo;
  logic        [   REACH-1:0]                         cover_hi;
  logic                                               cover16;
  logic        [   REACH-1:0]                         ofs_cover;
  logic        [ END_OFS-1:0]                         ofs_ok;
  logic                                               taken_ok;

  // slow results
  knp_pred_t                                          pred;
  logic        [         5:0]                         nominal;
  logic        [         5:0]                         fall;
  logic        [         5:0]                         pred_end;
  logic        [         5:0]                         block_end;

  // key compare of every way against the window of its own parity
  always_comb begin
    for (int a = 0; a < 2; a++) begin
      for (int w = 0; w < WAYS; w++) begin
        key_match[a][w] = i_valid[a][w] && (i_tag[a][w].window == i_key[a].window) &&
            (i_tag[a][w].asid == i_key[a].asid) && (i_tag[a][w].priv == i_key[a].priv) &&
            (i_tag[a][w].mode == i_key[a].mode);
        match0[a][w] = key_match[a][w] && i_first[a] && (i_tag[a][w].entry == i_reach.entry);
        match1[0][a][w] = key_match[a][w] && !i_first[a] && (i_tag[a][w].entry == 4'd0);
        match1[1][a][w] = key_match[a][w] && !i_first[a] && (i_tag[a][w].entry == 4'd1);
        pos_at[a][w] = i_tag[a][w].pos;
      end
    end
  end

  // per way end flags, from the tag and the registered reach of the block
  for (genvar a = 0; a < 2; a++) begin : g_parity
    for (genvar w = 0; w < WAYS; w++) begin : g_way
      knp_uc_tag_t                      t;
      way_t                             flags;
      logic        [WINDOW_PARCELS-1:0] covered;

      assign t = i_tag[a][w];

      always_comb begin
        flags.len2 = (t.len >= 2'd2);
        flags.len3 = (t.len == 2'd3);
        flags.full = (t.last >= 5'd15);
        flags.straddle = (t.last == 5'd16);
        flags.past15 = (t.last >= 5'd16);
        flags.end15 = (t.last >= 5'd15) && t.ends[15];
        flags.wide15 = t.wide[15];
        flags.end16 = t.ends[16];
        flags.cfi16 = t.cfi[16];
        flags.end_next = 1'b0;
        flags.wide_next = 1'b0;
        for (int q = 0; q < WINDOW_PARCELS - 1; q++) begin
          if (i_reach.next_hot[q] && (5'(q) <= t.last) && t.ends[q]) flags.end_next = 1'b1;
          if (i_reach.next_hot[q] && (5'(q) < t.last) && t.wide[q]) flags.wide_next = 1'b1;
        end
        for (int p = 0; p < WINDOW_PARCELS; p++) covered[p] = (5'(p) <= t.last) && t.cfi[p];
        flags.cfi0   = covered[0];

        // covered control transfers by end offset, shifted by the one-hot entry, as the first
        // window below parcel 16 and as the second window above it
        flags.cfi_lo = '0;
        flags.cfi_hi = '0;
        for (int o = 0; o < REACH; o++) begin
          for (int e = 0; e < WINDOW_PARCELS; e++) begin
            if (i_reach.entry_hot[e] && (e + o < WINDOW_PARCELS)) begin
              flags.cfi_lo[o] = flags.cfi_lo[o] | covered[(e+o)%WINDOW_PARCELS];
            end
            if (i_reach.entry_hot[e] && (e + o > WINDOW_PARCELS) && (e + o < 2 * WINDOW_PARCELS)) begin
              flags.cfi_hi[o] = flags.cfi_hi[o] | covered[(e+o)%WINDOW_PARCELS];
            end
          end
        end
      end

      assign way[a][w] = flags;

      logic unused;
      assign unused = ^{t.window, t.entry, t.asid, t.priv, t.mode, t.pos, t.jump, t.jump_first,
                        t.jump_index};
    end
  end

  // chain of the first window
  always_comb begin
    sel0 = '0;
    any0 = '0;
    head0 = '0;
    head[0] = '0;
    for (int a = 0; a < 2; a++) begin
      for (int w = 0; w < WAYS; w++) begin
        for (int k = 0; k < UC_CHAIN; k++) begin
          if (match0[a][w] && (pos_at[a][w] == 2'(k))) begin
            sel0[k][w] = 1'b1;
            any0[k] = 1'b1;
          end
        end
      end
    end
    chain0 = 1'b0;
    for (int a = 0; a < 2; a++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (match0[a][w] && (pos_at[a][w] == 2'd0)) begin
          head0   = head0 | way[a][w];
          head[0] = head[0] | i_tag[a][w];
          if ((!way[a][w].len2 || any0[1]) && (!way[a][w].len3 || any0[2])) chain0 = 1'b1;
        end
      end
    end
  end

  // chain of the second window at either entry the first line can leave
  always_comb begin
    knp_uc_tag_t [1:0] head_tag;
    sel1 = '0;
    any1 = '0;
    head1_at = '0;
    head_tag = '0;
    chain1_at = '0;
    for (int j = 0; j < 2; j++) begin
      for (int a = 0; a < 2; a++) begin
        for (int w = 0; w < WAYS; w++) begin
          for (int k = 0; k < UC_CHAIN; k++) begin
            if (match1[j][a][w] && (pos_at[a][w] == 2'(k))) begin
              sel1[j][k][w] = 1'b1;
              any1[j][k] = 1'b1;
            end
          end
        end
      end
      for (int a = 0; a < 2; a++) begin
        for (int w = 0; w < WAYS; w++) begin
          if (match1[j][a][w] && (pos_at[a][w] == 2'd0)) begin
            head1_at[j] = head1_at[j] | way[a][w];
            head_tag[j] = head_tag[j] | i_tag[a][w];
            if ((!way[a][w].len2 || any1[j][1]) && (!way[a][w].len3 || any1[j][2])) begin
              chain1_at[j] = 1'b1;
            end
          end
        end
      end
    end
    head1   = head0.straddle ? head1_at[1] : head1_at[0];
    head[1] = head0.straddle ? head_tag[1] : head_tag[0];
    chain1  = head0.straddle ? chain1_at[1] : chain1_at[0];
  end

  always_comb begin
    o_sel[0] = sel0;
    o_sel[1] = head0.straddle ? sel1[1] : sel1[0];
  end

  // the second window is used when the first chain is whole and covers its window
  assign use1 = chain0 && head0.full && chain1;

  // fall-through end: a micro-op ends at N, or an unfused 32-bit instruction starts there
  always_comb begin
    if (i_reach.nominal15) begin
      term_end  = head0.end15;
      term_wide = (use1 || head0.past15) && head0.wide15;
    end else begin
      term_end = use1 ? (head1.end_next || (i_reach.next_hot[0] && head0.end16)) :
          (i_reach.next_hot[0] && head0.past15 && head0.end16);
      term_wide = use1 && head1.wide_next;
    end
  end
  assign fall_ok  = term_end || term_wide;

  // covered control transfers by end offset: the first window's below parcel 16, parcel 16, and
  // the second window's above it
  assign cover_lo = head0.cfi_lo;
  assign cover_hi = head1.cfi_hi;
  assign cover16  = use1 ? (head0.cfi16 || head1.cfi0) : (head0.past15 && head0.cfi16);

  // A predicted-taken end must be the last parcel of a control transfer, at or before N, or at
  // N + 1 when that is the fall-through end. The prediction only selects one result.
  always_comb begin
    ofs_ok = '0;
    for (int o = 0; o < REACH; o++) begin
      ofs_cover[o] = cover_lo[o] || (i_reach.edge16[o] && cover16) || (use1 && cover_hi[o]);
      ofs_ok[o] = ofs_cover[o] && (i_reach.upto[o] || (i_reach.past[o] && !term_end && term_wide));
    end
  end

  // direct jump of the block
  typedef struct packed {
    logic [JUMP_IMM_W-1:0] imm;
    logic                  call;
  } jump_t;

  logic       [              1:0][         WAYS-1:0] holds;
  jump_t      [              1:0][         WAYS-1:0] held;
  jump_t                                             held0;
  jump_t      [              1:0]                    held1_at;
  jump_t                                             jump_held;
  logic                                              jump;
  logic                                              jump_second;
  logic       [              5:0]                    jump_first;
  logic       [              5:0]                    jump_last;
  logic       [              5:0]                    jump_first_ofs;
  logic       [              5:0]                    jump_last_ofs;
  logic       [      END_OFS-1:0]                    jump_at;
  logic                                              jump_fix;
  logic                                              jump_parity;
  logic       [   JUMP_IMM_W-1:0]                    jump_pc;
  logic       [     JUMP_IMM_W:0]                    jump_low;
  logic       [VA_W-1:JUMP_IMM_W]                    jump_high;
  logic       [              1:0][VA_W-1:JUMP_IMM_W] high_same;
  logic       [              1:0][VA_W-1:JUMP_IMM_W] high_up;
  logic       [              1:0][VA_W-1:JUMP_IMM_W] high_down;
  knp_vaddr_t                                        jump_target;

  // Micro-op r of a line sits in slot r mod SLOTS of chain position r / SLOTS. Each way reads its
  // line's jump from its own tag and data, beside the key compare.
  for (genvar a = 0; a < 2; a++) begin : g_jump_parity
    for (genvar w = 0; w < WAYS; w++) begin : g_jump_way
      always_comb begin
        holds[a][w] = 1'b0;
        held[a][w]  = '0;
        for (int r = 0; r < LINE_UOPS; r++) begin
          if ((i_tag[a][w].jump_index == 4'(r)) && (i_tag[a][w].pos == 2'(r / SLOTS))) begin
            holds[a][w] = i_tag[a][w].jump;
            held[a][w].imm = i_data[a][w][r%SLOTS].op.imm[JUMP_IMM_W-1:0];
            held[a][w].call = (i_data[a][w][r%SLOTS].op.npar == 2'd1) &&
                is_link(i_data[a][w][r%SLOTS].op.rd);
          end
        end
      end
    end
  end

  // the jump of each window's chain, the second at either entry
  always_comb begin
    held0 = '0;
    held1_at = '0;
    for (int a = 0; a < 2; a++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (match0[a][w] && holds[a][w]) held0 = held0 | held[a][w];
        for (int j = 0; j < 2; j++) begin
          if (match1[j][a][w] && holds[a][w]) held1_at[j] = held1_at[j] | held[a][w];
        end
      end
    end
  end

  // A line ends at its first direct jump, so the block's first one ends the first window's line,
  // or else the second's when it starts at or before N.
  assign jump_second = !head[0].jump;
  assign jump_first = jump_second ? (6'd16 + 6'(head[1].jump_first)) : 6'(head[0].jump_first);
  assign jump_last = jump_second ? (6'd16 + 6'(head[1].last)) : 6'(head[0].last);
  assign jump = (head[0].jump || (use1 && head[1].jump)) && (jump_first <= nominal);
  assign jump_first_ofs = jump_first - 6'(i_reach.entry);
  assign jump_last_ofs = jump_last - 6'(i_reach.entry);

  // As in the aligner, the first event in program order decides: a correct taken end at or
  // before the jump keeps the prediction, a wrong taken end before the jump falls through past
  // it, and any other prediction is overridden at the jump. These terms come from the tags only,
  // and the prediction selects one of them like the taken end check.
  always_comb begin
    for (int o = 0; o < END_OFS; o++) begin
      jump_at[o] = jump && !(ofs_ok[o] && (6'(o) <= jump_last_ofs)) && (6'(o) >= jump_first_ofs);
    end
  end

  assign jump_fix = jump && (i_use_s2 ? (!i_pred_s2.taken || jump_at[i_pred_s2.end_ofs]) :
      (!i_pred_rd.taken || jump_at[i_pred_rd.end_ofs]));

  // The registered results take the end check of the prediction here. The unit makes the same
  // select for the hit itself, at the end of its path.
  assign taken_ok = i_use_s2 ? (i_pred_s2.taken && ofs_ok[i_pred_s2.end_ofs]) :
      (i_pred_rd.taken && ofs_ok[i_pred_rd.end_ofs]);
  assign o_fall_hit = chain0 && fall_ok;
  assign o_ofs_hit = {REACH{chain0}} & ofs_ok[REACH-1:0];
  assign o_taken = taken_ok || jump_fix;

  // end of a hit block, counts and override
  // A jump override ends the block at or before the end that taken_ok gives, so the counts use
  // that end and only drop the second window when the jump ends the first. This keeps the jump
  // decision off the end compares.
  assign pred = i_use_s2 ? i_pred_s2 : i_pred_rd;
  assign nominal = (i_start[11:5] == '1) ? 6'd15 : (6'(i_reach.entry) + 6'd15);
  assign fall = term_end ? nominal : (nominal + 6'd1);
  assign pred_end = 6'(i_reach.entry) + 6'(pred.end_ofs);
  assign block_end = taken_ok ? pred_end : fall;
  assign o_end = jump_fix ? jump_last[4:0] : block_end[4:0];
  assign o_fix = jump_fix || (!taken_ok && (pred.taken || (pred_end != fall)));

  // Micro-ops up to each possible end, from the tags alone. The counts of a block are prefix sums
  // of its end flags, taken at every end offset and at the fall-through end, so the prediction
  // only selects among them.
  typedef logic [WINDOW_PARCELS:0][4:0] prefix_t;
  typedef logic [END_OFS-1:0][4:0] count_at_t;

  function automatic prefix_t prefix_sums(logic [WINDOW_PARCELS:0] bits);
    prefix_t sum;
    prefix_t step;
    for (int p = 0; p <= WINDOW_PARCELS; p++) sum[p] = 5'(bits[p]);
    for (int d = 1; d <= WINDOW_PARCELS; d = d * 2) begin
      step = sum;
      for (int p = d; p <= WINDOW_PARCELS; p++) step[p] = sum[p] + sum[p-d];
      sum = step;
    end
    return sum;
  endfunction

  prefix_t         prefix0;
  prefix_t         prefix1;
  count_at_t       count0_at;
  count_at_t       count1_at;
  logic      [4:0] count0_fall;
  logic      [4:0] count1_fall;

  assign prefix0 = prefix_sums(head[0].ends);
  assign prefix1 = prefix_sums({1'b0, head[1].ends[WINDOW_PARCELS-1:0]});

  function automatic logic [4:0] count_upto(prefix_t sum0, prefix_t sum1, logic second,
                                            logic [5:0] last, logic window);
    if (!window) return (last >= 6'(WINDOW_PARCELS)) ? sum0[WINDOW_PARCELS] : sum0[last];
    if (!second || (last < 6'(WINDOW_PARCELS))) return '0;
    if (last >= 6'(2 * WINDOW_PARCELS - 1)) return sum1[WINDOW_PARCELS-1];
    return sum1[last-6'(WINDOW_PARCELS)];
  endfunction

  always_comb begin
    count0_at = '0;
    count1_at = '0;
    for (int o = 0; o < REACH; o++) begin
      count0_at[o] = count_upto(prefix0, prefix1, use1, 6'(i_reach.entry) + 6'(o), 1'b0);
      count1_at[o] = count_upto(prefix0, prefix1, use1, 6'(i_reach.entry) + 6'(o), 1'b1);
    end
    count0_fall = count_upto(prefix0, prefix1, use1, fall, 1'b0);
    count1_fall = count_upto(prefix0, prefix1, use1, fall, 1'b1);
  end

  // the counts of each prediction, and a jump that ends the first window drops the second
  knp_ofs_t [1:0]      src_end;
  logic     [1:0]      src_predicted;
  logic     [1:0]      src_taken;
  logic     [1:0]      src_jump_fix;
  logic     [1:0][4:0] src_count0;
  logic     [1:0][4:0] src_count1;

  assign src_end = {i_pred_s2.end_ofs, i_pred_rd.end_ofs};
  assign src_predicted = {i_pred_s2.taken, i_pred_rd.taken};

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      src_taken[s] = src_predicted[s] && ofs_ok[src_end[s]];
      src_jump_fix[s] = jump && (!src_predicted[s] || jump_at[src_end[s]]);
      src_count0[s] = src_taken[s] ? count0_at[src_end[s]] : count0_fall;
      src_count1[s] = (src_jump_fix[s] && !jump_second) ? '0 :
          (src_taken[s] ? count1_at[src_end[s]] : count1_fall);
    end
  end

  assign o_count0 = i_use_s2 ? src_count0[1] : src_count0[0];
  assign o_count1 = i_use_s2 ? src_count1[1] : src_count1[0];

  // Jump target, the pc plus the immediate. Only the low 21 bits are added behind the way
  // select. The upper bits of both windows are incremented and decremented from the registered
  // keys, and the carry and the sign of the immediate pick one of them.
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      high_same[k] = i_key[k].window[UC_WINDOW_W-1:JUMP_IMM_W-5];
      high_up[k]   = high_same[k] + 1'b1;
      high_down[k] = high_same[k] - 1'b1;
    end
  end

  assign jump_held = jump_second ? (head0.straddle ? held1_at[1] : held1_at[0]) : held0;
  assign jump_parity = i_first[0] == jump_second;
  assign jump_pc = {
    i_key[jump_parity].window[JUMP_IMM_W-6:0],
    jump_second ? head[1].jump_first : head[0].jump_first,
    1'b0
  };
  assign jump_low = {1'b0, jump_pc} + {1'b0, jump_held.imm};

  always_comb begin
    jump_high = high_same[jump_parity];
    if (jump_low[JUMP_IMM_W] && !jump_held.imm[JUMP_IMM_W-1]) jump_high = high_up[jump_parity];
    if (!jump_low[JUMP_IMM_W] && jump_held.imm[JUMP_IMM_W-1]) jump_high = high_down[jump_parity];
  end

  assign jump_target = {jump_high, jump_low[JUMP_IMM_W-1:0]};

  // override to the jump or to the fall-through, as the aligner corrects it
  always_comb begin
    knp_ofs_t fall_end;
    knp_ofs_t jump_end;
    knp_ofs_t new_end;
    fall_end = OFS_W'(fall - 6'(i_reach.entry));
    jump_end = OFS_W'(jump_last_ofs);
    new_end = jump_fix ? jump_end : fall_end;
    o_fix_pred = '0;
    o_fix_pred.end_ofs = new_end;
    o_fix_pred.taken = jump_fix;
    o_fix_pred.cfi = CFI_NONE;
    o_fix_pred.target = i_start + VA_W'({fall_end + 1'b1, 1'b0});
    if (jump_fix) begin
      o_fix_pred.cfi = jump_held.call ? CFI_CALL : CFI_JUMP;
      o_fix_pred.target = jump_target;
    end
    // both end compares are made before the jump decision
    for (int j = 0; j < 2; j++) begin
      if (pred.br_valid[j] &&
          (jump_fix ? (pred.br_ofs[j] <= jump_end) : (pred.br_ofs[j] <= fall_end))) begin
        o_fix_pred.br_valid[j] = 1'b1;
        o_fix_pred.br_ofs[j]   = pred.br_ofs[j];
        o_fix_pred.br_taken[j] = pred.br_taken[j];
      end
    end
  end

  // the target is taken from the prediction by the unit
  logic unused;
  assign unused = ^{pred.target, pred.cfi, i_start[0], head, head1.straddle, head1.past15,
                    head1.end15, head1.wide15, head1.end16, head1.cfi16, head1.full, head1.len2,
                    head1.len3, head0.end_next, head0.wide_next, head0.cfi0, head0.cfi_hi, block_end[5], head1.cfi_lo, head1.cfi16, any0[0], any1[0][0],
                    any1[1][0], i_data};

endmodule
