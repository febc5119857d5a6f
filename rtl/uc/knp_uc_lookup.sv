module knp_uc_lookup
  import knp_pkg::*;
  import knp_uc_pkg::*;
#(
    parameter int unsigned WAYS = 8
) (
    input knp_vaddr_t                  i_start,
    input knp_uc_key_t                 i_key,
    // prediction from the ftq entry, or the s2 rewrite of this cycle when i_use_s2 is set
    input knp_pred_t                   i_pred_rd,
    input knp_pred_t                   i_pred_s2,
    input logic                        i_use_s2,
    // tags and valid bits of the block's first and second window
    input knp_uc_tag_t [1:0][WAYS-1:0] i_tag,
    input logic        [1:0][WAYS-1:0] i_valid,

    output logic                                    o_hit,
    output logic      [1:0][UC_CHAIN-1:0][WAYS-1:0] o_sel,
    output logic      [4:0]                         o_end,
    output logic      [4:0]                         o_count0,
    output logic      [4:0]                         o_count1,
    output logic                                    o_taken,
    output logic                                    o_fix,
    output knp_pred_t                               o_fix_pred
);

  localparam int unsigned SPAN = 2 * WINDOW_PARCELS + 1;
  localparam int unsigned END_OFS = 1 << OFS_W;

  logic        [        1:0][WAYS-1:0] match;
  logic        [   WAYS-1:0]           match1_at0;
  logic        [   WAYS-1:0]           match1_at1;
  logic        [        1:0]           chain_ok;
  knp_uc_tag_t [        1:0]           head;
  logic        [        3:0]           entry;
  logic                                full0;
  logic                                use1;
  logic        [        4:0]           cover_end;
  logic        [   SPAN-1:0]           ends;
  logic        [   SPAN-1:0]           wide;
  logic        [   SPAN-1:0]           cfi;
  logic        [        4:0]           nominal;
  logic        [        5:0]           fall;
  logic                                fall_ok;
  knp_pred_t                           pred;
  logic        [        5:0]           pred_end;
  logic        [   SPAN-1:0]           end_ok;
  logic        [END_OFS-1:0]           ofs_ok;
  logic                                taken_ok;
  logic        [        5:0]           block_end;
  knp_uc_key_t                         key1;

  assign entry = i_start[4:1];
  always_comb begin
    key1 = i_key;
    key1.window = i_key.window + 1'b1;
  end

  // key compare, the second window at either entry its first line can leave
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      match[0][w] = i_valid[0][w] && (i_tag[0][w].window == i_key.window) &&
          (i_tag[0][w].asid == i_key.asid) && (i_tag[0][w].priv == i_key.priv) &&
          (i_tag[0][w].mode == i_key.mode) && (i_tag[0][w].entry == entry);
      match1_at0[w] = i_valid[1][w] && (i_tag[1][w].window == key1.window) &&
          (i_tag[1][w].asid == key1.asid) && (i_tag[1][w].priv == key1.priv) &&
          (i_tag[1][w].mode == key1.mode) && (i_tag[1][w].entry == 4'd0);
      match1_at1[w] = i_valid[1][w] && (i_tag[1][w].window == key1.window) &&
          (i_tag[1][w].asid == key1.asid) && (i_tag[1][w].priv == key1.priv) &&
          (i_tag[1][w].mode == key1.mode) && (i_tag[1][w].entry == 4'd1);
    end
  end

  // chain of each window
  always_comb begin
    o_sel = '0;
    head  = '0;
    for (int w = 0; w < WAYS; w++) begin
      for (int k = 0; k < UC_CHAIN; k++) begin
        o_sel[0][k][w] = match[0][w] && (i_tag[0][w].pos == 2'(k));
      end
      if (o_sel[0][0][w]) head[0] = head[0] | i_tag[0][w];
    end
    match[1] = (head[0].last == 5'd16) ? match1_at1 : match1_at0;
    for (int w = 0; w < WAYS; w++) begin
      for (int k = 0; k < UC_CHAIN; k++) begin
        o_sel[1][k][w] = match[1][w] && (i_tag[1][w].pos == 2'(k));
      end
      if (o_sel[1][0][w]) head[1] = head[1] | i_tag[1][w];
    end
    for (int x = 0; x < 2; x++) begin
      chain_ok[x] = (o_sel[x][0] != '0);
      for (int k = 1; k < UC_CHAIN; k++) begin
        if ((k < 32'(head[x].len)) && (o_sel[x][k] == '0)) chain_ok[x] = 1'b0;
      end
    end
  end

  // parcels covered from the block start, in first-window parcels
  assign full0 = chain_ok[0] && (head[0].last >= 5'd15);
  assign use1 = full0 && chain_ok[1];
  assign cover_end = use1 ? (5'd16 + head[1].last) : head[0].last;

  always_comb begin
    ends = SPAN'(head[0].ends);
    wide = SPAN'(head[0].wide);
    cfi  = SPAN'(head[0].cfi);
    if (use1) begin
      ends = ends | (SPAN'(head[1].ends[WINDOW_PARCELS-1:0]) << WINDOW_PARCELS);
      wide = wide | (SPAN'(head[1].wide) << WINDOW_PARCELS);
      cfi  = cfi | (SPAN'(head[1].cfi[WINDOW_PARCELS-1:0]) << WINDOW_PARCELS);
    end
  end

  // fall-through end: the nominal end, or one parcel later for an unfused straddler there
  assign nominal = (i_start[11:5] == '1) ? 5'd15 : (5'(entry) + 5'd15);
  always_comb begin
    fall = 6'(nominal);
    fall_ok = 1'b0;
    if ((nominal <= cover_end) && ends[6'(nominal)]) begin
      fall_ok = 1'b1;
    end else if ((nominal < cover_end) && wide[6'(nominal)]) begin
      fall = 6'(nominal) + 6'd1;
      fall_ok = 1'b1;
    end
  end

  // A predicted-taken end must be the last parcel of a control transfer, within the fall-through.
  // The check is made for every end offset from the tags, so the prediction only selects one.
  always_comb begin
    for (int p = 0; p < SPAN; p++) begin
      end_ok[p] = (6'(p) <= 6'(cover_end)) && cfi[p] &&
          ((6'(p) <= 6'(nominal)) || (fall_ok && (6'(p) == fall)));
    end
    for (int o = 0; o < END_OFS; o++) begin
      ofs_ok[o] = 1'b0;
      for (int e = 0; e < WINDOW_PARCELS; e++) begin
        if ((entry == 4'(e)) && (e + o < SPAN)) ofs_ok[o] = end_ok[(e+o)%SPAN];
      end
    end
  end

  // both predictions select their result, so the bypass compare drives one bit
  assign pred = i_use_s2 ? i_pred_s2 : i_pred_rd;
  assign pred_end = 6'(entry) + 6'(pred.end_ofs);
  assign taken_ok = i_use_s2 ? (i_pred_s2.taken && ofs_ok[i_pred_s2.end_ofs]) :
      (i_pred_rd.taken && ofs_ok[i_pred_rd.end_ofs]);

  assign block_end = taken_ok ? pred_end : fall;
  assign o_hit = chain_ok[0] && (taken_ok || fall_ok);
  assign o_end = block_end[4:0];
  assign o_taken = taken_ok;
  assign o_fix = !taken_ok && (pred.taken || (pred_end != fall));

  // micro-ops up to the end in each window
  always_comb begin
    o_count0 = '0;
    o_count1 = '0;
    for (int p = 0; p <= WINDOW_PARCELS; p++) begin
      if ((6'(p) <= block_end) && head[0].ends[p]) o_count0 = o_count0 + 1'b1;
    end
    for (int p = 0; p < WINDOW_PARCELS; p++) begin
      if (use1 && (6'(p + WINDOW_PARCELS) <= block_end) && head[1].ends[p]) begin
        o_count1 = o_count1 + 1'b1;
      end
    end
  end

  // override to the fall-through, as the aligner corrects it
  always_comb begin
    knp_ofs_t new_end;
    new_end = OFS_W'(fall - 6'(entry));
    o_fix_pred = '0;
    o_fix_pred.end_ofs = new_end;
    o_fix_pred.taken = 1'b0;
    o_fix_pred.cfi = CFI_NONE;
    o_fix_pred.target = i_start + VA_W'({new_end + 1'b1, 1'b0});
    for (int j = 0; j < 2; j++) begin
      if (pred.br_valid[j] && (pred.br_ofs[j] <= new_end)) begin
        o_fix_pred.br_valid[j] = 1'b1;
        o_fix_pred.br_ofs[j]   = pred.br_ofs[j];
        o_fix_pred.br_taken[j] = pred.br_taken[j];
      end
    end
  end

  // the target is taken from the prediction by the unit
  logic unused;
  assign unused = ^{pred.target, pred.cfi, i_start[0], head[0].pos, head[1].pos, head[1].entry};

endmodule
