module knp_uq
  import knp_pkg::*;
  import knp_uop_pkg::*;
#(
    parameter int unsigned DEPTH = UQ_DEPTH,
    parameter int unsigned DEC_LANES = DEC_WIDTH,
    parameter int unsigned UC_LANES = UC_WIDTH,
    parameter int unsigned OUT_LANES = OUT_WIDTH,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1),
    localparam int unsigned HI_W = XLEN - VA_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // decoder stream
    input  logic                     i_dec_valid,
    input  logic     [DEC_LANES-1:0] i_dec_lane_valid,
    input  knp_uop_t [DEC_LANES-1:0] i_dec_uop,
    input  logic                     i_dec_last,
    output logic                     o_dec_ready,

    // micro-op cache stream
    input  logic                    i_uc_valid,
    input  logic     [UC_LANES-1:0] i_uc_lane_valid,
    input  knp_uop_t [UC_LANES-1:0] i_uc_uop,
    input  logic                    i_uc_last,
    output logic                    o_uc_ready,

    // ftq state
    input logic         i_redirect_valid,
    input knp_flush_t   i_flush,
    input knp_flush_t   i_squash,
    input knp_ftq_ptr_t i_final_ptr,

    // s3 override of a started block
    input  logic      i_trim_valid,
    input  knp_trim_t i_trim,
    output logic      o_trim_fail,

    // pc extension
    /* verilator lint_off UNUSEDSIGNAL */
    // only the privilege and the translation mode matter here
    input knp_csr_t            i_csr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [HI_W-1:0] i_pc_hi,

    // back end
    output logic                         o_valid,
    output logic         [OUT_LANES-1:0] o_lane_valid,
    output knp_uop_out_t [OUT_LANES-1:0] o_uop,
    input  logic                         i_ready,

    output logic [CNT_W-1:0] o_count
);

  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned WR_LANES = UC_LANES;
  localparam int unsigned BANKS = OUT_LANES;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned ROW_W = IDX_W - BANK_W;
  localparam int unsigned CANDS = (WR_LANES + BANKS - 1) / BANKS;

  // The queue never holds more blocks than the FTQ has entries, nor more than it has entries
  // itself, so a record per FTQ index is enough.
  localparam int unsigned BLOCKS = (DEPTH < FTQ_DEPTH) ? DEPTH : FTQ_DEPTH;
  localparam int unsigned BLK_W = $clog2(BLOCKS);
  localparam int unsigned BLK_ROW_W = BLK_W - BANK_W;

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [CNT_W-1:0] cnt_t;

  // ring, banked by position mod BANKS
  knp_uq_entry_t [    DEPTH-1:0]            entry_r;
  knp_uq_entry_t [    DEPTH-1:0]            entry_nxt;
  knp_uq_block_t [   BLOCKS-1:0]            block_r;
  knp_uq_block_t [   BLOCKS-1:0]            block_nxt;
  idx_t                                     head_r;
  idx_t                                     head_nxt;
  idx_t                                     head_out_r;
  idx_t                                     head_out_nxt;
  cnt_t                                     count_r;
  cnt_t                                     count_nxt;
  cnt_t                                     out_count_r;
  cnt_t                                     out_count_nxt;
  knp_ftq_ptr_t                             expected_r;
  knp_ftq_ptr_t                             expected_nxt;

  // output register
  logic          [OUT_LANES-1:0]            out_valid_r;
  logic          [OUT_LANES-1:0]            out_valid_nxt;
  logic          [OUT_LANES-1:0]            out_show;
  logic          [OUT_LANES-1:0]            out_trim;
  logic          [OUT_LANES-1:0]            out_trim_taken;
  knp_uq_entry_t [OUT_LANES-1:0]            out_entry_r;
  knp_uq_entry_t [OUT_LANES-1:0]            out_entry_nxt;
  knp_vaddr_t    [OUT_LANES-1:0]            out_start_r;
  knp_vaddr_t    [OUT_LANES-1:0]            out_start_nxt;
  logic          [OUT_LANES-1:0]            out_bad_r;
  logic          [OUT_LANES-1:0]            out_bad_nxt;
  knp_vaddr_t    [OUT_LANES-1:0]            out_target_r;
  knp_vaddr_t    [OUT_LANES-1:0]            out_target_nxt;
  logic                                     out_paged_r;
  logic          [     HI_W-1:0]            out_hi_r;
  logic                                     out_load;

  // stream selection
  knp_ftq_ptr_t                             dec_ptr;
  knp_ftq_ptr_t                             uc_ptr;
  cnt_t                                     space;
  logic          [ WR_LANES-1:0]            room;
  logic                                     dec_fits;
  logic                                     uc_fits;
  logic                                     dec_drop;
  logic                                     uc_drop;
  logic                                     dec_turn;
  logic                                     uc_turn;
  logic                                     dec_take;
  logic                                     uc_take;
  logic                                     uc_selected;
  logic                                     write;
  logic                                     write_last;
  cnt_t                                     write_size;
  logic          [ WR_LANES-1:0]            write_lane;
  knp_uq_entry_t [ WR_LANES-1:0]            write_entry;
  idx_t                                     tail;

  // ring write
  knp_uq_entry_t [    CANDS-1:0][BANKS-1:0] cand;
  logic          [    CANDS-1:0][BANKS-1:0] cand_valid;
  knp_uq_entry_t [          1:0][BANKS-1:0] row_cand;
  logic          [          1:0][BANKS-1:0] row_cand_valid;

  // block record write
  knp_vaddr_t                               dec_start;
  knp_vaddr_t                               uc_start;
  knp_vaddr_t                               write_start;
  logic                                     write_bad;
  knp_vaddr_t                               dec_target;
  knp_vaddr_t                               uc_target;
  knp_vaddr_t                               write_target;
  logic                                     dec_taken;
  logic                                     uc_taken;
  logic                                     write_taken;
  logic          [   BLOCKS-1:0][IDX_W-1:0] end_r;
  logic          [   BLOCKS-1:0][IDX_W-1:0] end_nxt;

  // ring read and bypass
  cnt_t                                     avail;
  knp_uq_entry_t [    BANKS-1:0]            bank_read;
  logic          [    BANKS-1:0]            bank_valid;
  logic          [    BLK_W-1:0]            ring_ptr;
  knp_uq_entry_t [OUT_LANES-1:0]            ring_lane;
  logic          [OUT_LANES-1:0]            ring_lane_valid;
  knp_uq_block_t [    BANKS-1:0]            block_read;
  knp_uq_block_t [OUT_LANES-1:0]            lane_block;
  logic          [OUT_LANES-1:0]            from_ring;
  logic                                     paged;

  // flush and pop
  logic                                     redirect;
  knp_ftq_ptr_t                             head_ptr;
  knp_ftq_ptr_t                             last_ptr;
  logic          [    BLK_W-1:0]            keep_idx;
  idx_t                                     keep_end;
  cnt_t                                     survivors;
  cnt_t                                     survivors_kept;
  cnt_t                                     survivors_left;
  logic          [OUT_LANES-1:0]            out_hit;
  cnt_t                                     out_kept;
  logic                                     pop;
  logic                                     hold;

  // output refill
  logic          [OUT_LANES-1:0]            fresh_valid;
  logic          [OUT_LANES-1:0]            held_valid;

  function automatic cnt_t ones(logic [WR_LANES-1:0] lanes);
    cnt_t n;
    n = '0;
    for (int unsigned k = 0; k < WR_LANES; k++) n = n + cnt_t'(lanes[k]);
    return n;
  endfunction

  function automatic logic [XLEN-1:0] extend(knp_vaddr_t addr, logic bad, logic sign,
                                             logic [HI_W-1:0] hi);
    if (bad) return {hi, addr};
    if (sign) return {{HI_W{addr[VA_W-1]}}, addr};
    return {{HI_W{1'b0}}, addr};
  endfunction

  // A back-end redirect removes every block, so only its valid and all bits are needed here. The
  // override squash comes from a register, which keeps the redirect pointer off the flush compare.
  function automatic logic squashed(logic all, knp_flush_t squash, knp_ftq_ptr_t p);
    return all || flush_hits(squash, p);
  endfunction

  // last write, which the trim cycle may cut
  logic                        last_wr_valid_r;
  knp_ftq_ptr_t                last_wr_ptr_r;
  logic         [WR_LANES-1:0] last_wr_lane_r;
  knp_ofs_t     [WR_LANES-1:0] last_wr_ofs_r;
  logic         [WR_LANES-1:0] last_wr_branch_r;
  logic                        trim_hit;
  logic                        trim_ok;
  logic                        trim_apply;
  logic         [WR_LANES-1:0] trim_hidden;
  cnt_t                        trim_cut;
  logic                        trim_fail_r;

  function automatic logic trimmed(knp_ftq_ptr_t p);
    return trim_apply && (p == i_trim.ptr);
  endfunction

  function automatic logic past_end(knp_ftq_ptr_t p, knp_ofs_t ofs);
    return trimmed(p) && (ofs > i_trim.end_ofs);
  endfunction

  // pc and target stay with the block record
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic knp_uq_entry_t to_entry(knp_uop_t u);
    knp_uq_entry_t e;
    e.op = u.op;
    e.ptr = u.ptr;
    e.ofs = u.ofs;
    e.src_uc = u.src_uc;
    e.pred_taken = u.pred_taken;
    return e;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // offset of the first parcel of a micro-op, in bytes from its block start
  function automatic knp_vaddr_t first_bytes(knp_ofs_t ofs, logic [1:0] npar);
    return knp_vaddr_t'({ofs - knp_ofs_t'(npar), 1'b0});
  endfunction

  // stream selection
  assign dec_ptr = i_dec_uop[0].ptr;
  assign uc_ptr  = i_uc_uop[0].ptr;
  assign space   = cnt_t'(DEPTH) - count_r;

  // lanes are contiguous, so a group fits when no lane at or past the free space is valid
  always_comb begin
    for (int unsigned k = 0; k < WR_LANES; k++) room[k] = cnt_t'(k) < space;
  end

  assign uc_fits = (i_uc_lane_valid & ~room) == '0;
  assign dec_fits = (i_dec_lane_valid & ~room[DEC_LANES-1:0]) == '0;

  // The back-end redirect comes straight from the port of the front end, so no unit sits between
  // it and the flush of the ring and the output register.
  assign redirect = i_redirect_valid;

  // groups of completed or flushed blocks are accepted and discarded
  assign dec_drop = ptr_younger(expected_r, dec_ptr) || squashed(redirect, i_squash, dec_ptr);
  assign uc_drop = ptr_younger(expected_r, uc_ptr) || squashed(redirect, i_squash, uc_ptr);
  assign dec_turn = (dec_ptr == expected_r) && !squashed(redirect, i_squash, dec_ptr);
  assign uc_turn = (uc_ptr == expected_r) && !squashed(redirect, i_squash, uc_ptr);

  assign uc_take = i_uc_valid && uc_turn && uc_fits;
  // A flush that hits the expected block stops both streams, so the decoder waits on the pointer
  // compare alone and the data select leaves the flush out.
  assign uc_selected = i_uc_valid && (uc_ptr == expected_r);
  assign dec_take = i_dec_valid && dec_turn && dec_fits && !uc_selected;

  // an idle stream is ready, so the readies never read the pointer of an empty group
  assign o_uc_ready = i_rst_n && (!i_uc_valid || uc_drop || (uc_turn && uc_fits));
  assign o_dec_ready = i_rst_n && (!i_dec_valid || dec_drop || (dec_turn && dec_fits && !uc_selected));

  always_comb begin
    for (int unsigned k = 0; k < WR_LANES; k++) write_entry[k] = to_entry(i_uc_uop[k]);
    if (!uc_selected) begin
      for (int unsigned k = 0; k < DEC_LANES; k++) write_entry[k] = to_entry(i_dec_uop[k]);
    end
  end

  always_comb begin
    write_lane = '0;
    if (uc_take) write_lane = i_uc_lane_valid;
    if (dec_take) write_lane = WR_LANES'(i_dec_lane_valid);
  end

  assign write = uc_take || dec_take;
  assign write_size = ones(write_lane);
  assign write_last = (uc_take && i_uc_last) || (dec_take && i_dec_last);
  assign tail = head_r + idx_t'(count_r);

  // rotate each run of BANKS write lanes by the tail, so that bank b sees one lane per run
  always_comb begin
    knp_uq_entry_t [CANDS-1:0][BANKS-1:0] shifted;
    logic [CANDS-1:0][BANKS-1:0] shifted_valid;
    for (int unsigned c = 0; c < CANDS; c++) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (c * BANKS + b < WR_LANES) begin
          cand[c][b] = write_entry[c*BANKS+b];
          cand_valid[c][b] = write_lane[c*BANKS+b];
        end else begin
          cand[c][b] = '0;
          cand_valid[c][b] = 1'b0;
        end
      end
    end
    for (int unsigned s = 0; s < BANK_W; s++) begin
      for (int unsigned c = 0; c < CANDS; c++) begin
        for (int unsigned b = 0; b < BANKS; b++) begin
          shifted[c][b] = cand[c][(b+BANKS-(1<<s))%BANKS];
          shifted_valid[c][b] = cand_valid[c][(b+BANKS-(1<<s))%BANKS];
        end
      end
      if (tail[s]) begin
        cand = shifted;
        cand_valid = shifted_valid;
      end
    end
  end

  // The two runs land on adjacent rows of a bank, so sorting them by row parity leaves each
  // entry a single candidate.
  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      logic [BANK_W-1:0] lane;
      idx_t first;
      logic odd;
      lane = BANK_W'(b) - tail[BANK_W-1:0];
      first = tail + idx_t'(lane);
      odd = first[BANK_W] && (CANDS > 1);
      row_cand[0][b] = cand[odd][b];
      row_cand_valid[0][b] = cand_valid[odd][b];
      row_cand[1][b] = cand[(CANDS>1)&&!odd][b];
      row_cand_valid[1][b] = cand_valid[(CANDS>1)&&!odd][b];
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < DEPTH; e++) begin
      idx_t rel;
      logic parity;
      rel = idx_t'(e) - tail;
      parity = 1'((e / BANKS) % 2);
      entry_nxt[e] = entry_r[e];
      if (write && (32'(rel >> BANK_W) < CANDS) && row_cand_valid[parity][e%BANKS]) begin
        entry_nxt[e] = row_cand[parity][e%BANKS];
      end
    end
  end

  // block record: start and bad flag from lane 0, target from the predicted-taken lane
  assign dec_start = i_dec_uop[0].pc - first_bytes(i_dec_uop[0].ofs, i_dec_uop[0].op.npar);
  assign uc_start  = i_uc_uop[0].pc - first_bytes(i_uc_uop[0].ofs, i_uc_uop[0].op.npar);

  always_comb begin
    dec_taken  = 1'b0;
    dec_target = '0;
    uc_taken   = 1'b0;
    uc_target  = '0;
    for (int unsigned k = 0; k < DEC_LANES; k++) begin
      if (i_dec_lane_valid[k] && i_dec_uop[k].pred_taken) begin
        dec_taken  = 1'b1;
        dec_target = dec_target | i_dec_uop[k].pred_target;
      end
    end
    for (int unsigned k = 0; k < UC_LANES; k++) begin
      if (i_uc_lane_valid[k] && i_uc_uop[k].pred_taken) begin
        uc_taken  = 1'b1;
        uc_target = uc_target | i_uc_uop[k].pred_target;
      end
    end
  end

  assign write_start = uc_selected ? uc_start : dec_start;
  assign write_bad = uc_selected ? i_uc_uop[0].pc_bad : i_dec_uop[0].pc_bad;
  assign write_target = uc_selected ? uc_target : dec_target;
  assign write_taken = uc_selected ? uc_taken : dec_taken;

  // the end position of a block, where a flush that keeps it cuts the ring
  always_comb begin
    block_nxt = block_r;
    end_nxt   = end_r;
    for (int unsigned r = 0; r < BLOCKS; r++) begin
      if (write && (expected_r[BLK_W-1:0] == BLK_W'(r))) begin
        block_nxt[r].start = write_start;
        block_nxt[r].bad   = write_bad;
        if (write_taken) block_nxt[r].target = write_target;
        block_nxt[r].trim = 1'b0;
        end_nxt[r] = tail + idx_t'(write_size);
      end
      if (trim_apply && (i_trim.ptr[BLK_W-1:0] == BLK_W'(r))) begin
        block_nxt[r].trim = 1'b1;
        block_nxt[r].trim_end = i_trim.end_ofs;
        block_nxt[r].trim_taken = i_trim.taken;
        if (i_trim.taken) block_nxt[r].target = i_trim.target;
        end_nxt[r] = end_nxt[r] - idx_t'(trim_cut);
      end
    end
  end

  // Trim. On the micro-op cache path a started block can have written one group, its whole block,
  // in the cycle before the trim, and nothing of it has reached the queue on the decoder path. That
  // group is the youngest in the ring once the override's own squash has gone, so its lanes past
  // the new end are a suffix of the ring. A taken end must be a conditional branch of that group,
  // or the trim is refused and the ftq restores the s2 prediction.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) last_wr_valid_r <= 1'b0;
    else last_wr_valid_r <= write;
  end

  always_ff @(posedge i_clk) begin
    last_wr_ptr_r  <= expected_r;
    last_wr_lane_r <= write_lane;
    for (int unsigned k = 0; k < WR_LANES; k++) begin
      last_wr_ofs_r[k]    <= write_entry[k].ofs;
      last_wr_branch_r[k] <= write_entry[k].op.cls == CLS_BRANCH;
    end
  end

  always_comb begin
    logic at_end;
    at_end = 1'b0;
    for (int unsigned k = 0; k < WR_LANES; k++) begin
      at_end = at_end || (last_wr_lane_r[k] && last_wr_branch_r[k] &&
                          (last_wr_ofs_r[k] == i_trim.end_ofs));
      trim_hidden[k] = last_wr_lane_r[k] && (last_wr_ofs_r[k] > i_trim.end_ofs);
    end
    trim_hit = i_trim_valid && last_wr_valid_r && (last_wr_ptr_r == i_trim.ptr) && !redirect;
    trim_ok = !i_trim.taken || at_end;
    trim_apply = trim_hit && trim_ok;
    trim_cut = trim_apply ? ones(trim_hidden) : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) trim_fail_r <= 1'b0;
    else trim_fail_r <= trim_hit && !trim_ok;
  end

  assign o_trim_fail = trim_fail_r;

  // Flush survivors. The ring is in block order and its blocks are consecutive, so a flush that
  // spares the oldest block and hits the youngest cuts the ring at the end of the last block it
  // keeps.
  assign head_ptr = entry_r[head_r].ptr;
  assign last_ptr = entry_r[tail-1'b1].ptr;
  assign keep_idx = i_squash.inclusive ? i_squash.ptr[BLK_W-1:0] - 1'b1 : i_squash.ptr[BLK_W-1:0];
  assign keep_end = end_r[keep_idx];

  always_comb begin
    idx_t kept;
    kept = keep_end - head_r;
    if (count_r == '0 || squashed(redirect, i_squash, head_ptr)) survivors = '0;
    else if (!squashed(redirect, i_squash, last_ptr)) survivors = count_r;
    else survivors = (kept == '0) ? cnt_t'(DEPTH) : cnt_t'(kept);
  end

  assign survivors_kept = trim_apply ? count_r - trim_cut : survivors;

  // An override squash arrives a cycle after the override, so the output register can hold lanes
  // that it removes, and a trim can hold lanes past the new end. Both are hidden here and dropped.
  // The back-end redirect (all set) is left out, because its cycle may still show lanes.
  always_comb begin
    out_kept = '0;
    for (int unsigned j = 0; j < OUT_LANES; j++) begin
      out_hit[j] = squashed(redirect, i_squash, out_entry_r[j].ptr) ||
          past_end(out_entry_r[j].ptr, out_entry_r[j].ofs);
      out_show[j] = out_valid_r[j] && !(!redirect && flush_hits(i_squash, out_entry_r[j].ptr)) &&
          !past_end(out_entry_r[j].ptr, out_entry_r[j].ofs);
      out_kept = out_kept + cnt_t'(out_valid_r[j] && !out_hit[j]);
    end
  end

  // the output register clears one edge into reset, so gate it for the first cycle
  assign o_valid = out_show[0] && i_rst_n;
  assign pop = o_valid && i_ready;
  assign hold = o_valid && !i_ready;

  // A group with hidden lanes is never held, yet its data need not load either: the flush that
  // hides lane 0 removes the whole ring and stops both streams.
  assign out_load = !(out_valid_r[0] && !i_ready);

  // kept output lanes lead the survivors, so they are taken off at a pop
  assign survivors_left = pop ? survivors_kept - out_kept : survivors_kept;

  // Ring read as it stood at the start of the cycle, one row per bank. A bank whose position is
  // at or past the tail takes the first run of the incoming group instead, which the tail
  // rotation has already placed on it. The banks are then rotated by the head.
  assign avail = count_r - out_count_r;

  always_comb begin
    knp_uq_entry_t [OUT_LANES-1:0] shifted;
    logic [OUT_LANES-1:0] shifted_valid;
    for (int unsigned b = 0; b < BANKS; b++) begin
      logic [ ROW_W-1:0] row;
      logic [BANK_W-1:0] lane;
      row  = head_out_r[IDX_W-1:BANK_W] + ROW_W'(BANK_W'(b) < head_out_r[BANK_W-1:0]);
      lane = BANK_W'(b) - head_out_r[BANK_W-1:0];
      if (cnt_t'(lane) < avail) begin
        bank_read[b]  = entry_r[{row, BANK_W'(b)}];
        bank_valid[b] = 1'b1;
      end else begin
        bank_read[b]  = cand[0][b];
        bank_valid[b] = write && cand_valid[0][b];
      end
    end
    ring_lane = bank_read;
    ring_lane_valid = bank_valid;
    for (int unsigned s = 0; s < BANK_W; s++) begin
      for (int unsigned j = 0; j < OUT_LANES; j++) begin
        shifted[j] = ring_lane[(j+(1<<s))%BANKS];
        shifted_valid[j] = ring_lane_valid[(j+(1<<s))%BANKS];
      end
      if (head_out_r[s]) begin
        ring_lane = shifted;
        ring_lane_valid = shifted_valid;
      end
    end
  end

  // The lanes read from the ring cover consecutive blocks from that of lane 0, so the block
  // records are banked by FTQ index mod BANKS in the same way. The window starts at the ring
  // entry under the head, never at a bypassed lane.
  assign ring_ptr = entry_r[head_out_r].ptr[BLK_W-1:0];

  always_comb begin
    logic [BLK_W-1:0] base;
    base = ring_ptr;
    for (int unsigned b = 0; b < BANKS; b++) begin
      logic [BLK_ROW_W-1:0] row;
      row = base[BLK_W-1:BANK_W] + BLK_ROW_W'(BANK_W'(b) < base[BANK_W-1:0]);
      block_read[b] = block_r[{row, BANK_W'(b)}];
    end
    for (int unsigned j = 0; j < OUT_LANES; j++) begin
      lane_block[j] = block_read[ring_lane[j].ptr[BANK_W-1:0]];
    end
  end

  assign paged = (i_csr.satp_mode != SATP_BARE) && (i_csr.priv != PRIV_M);

  // Block start and target of each lane: from the record for a ring lane, from the incoming
  // group for a bypassed one. The pc itself is added at the port.
  // only shown lanes are trimmed, so a held group keeps the payload of its other lanes
  always_comb begin
    for (int unsigned j = 0; j < OUT_LANES; j++) begin
      out_trim[j] = out_valid_r[j] && trimmed(out_entry_r[j].ptr);
      out_trim_taken[j] = i_trim.taken && (out_entry_r[j].ofs == i_trim.end_ofs);
    end
  end

  // A trimmed block keeps its ring entries, and its taken flag is set again on the way out, from
  // the record once it is written and from the trim port in the trim cycle.
  always_comb begin
    for (int unsigned j = 0; j < OUT_LANES; j++) begin
      from_ring[j] = cnt_t'(j) < avail;
      out_entry_nxt[j] = ring_lane[j];
      if (trimmed(ring_lane[j].ptr)) begin
        out_entry_nxt[j].pred_taken = i_trim.taken && (ring_lane[j].ofs == i_trim.end_ofs);
      end else if (from_ring[j] && lane_block[j].trim) begin
        out_entry_nxt[j].pred_taken = lane_block[j].trim_taken &&
            (ring_lane[j].ofs == lane_block[j].trim_end);
      end
      if (from_ring[j]) begin
        out_start_nxt[j]  = lane_block[j].start;
        out_bad_nxt[j]    = lane_block[j].bad;
        out_target_nxt[j] = out_entry_nxt[j].pred_taken ? lane_block[j].target : '0;
      end else begin
        out_start_nxt[j]  = write_start;
        out_bad_nxt[j]    = write_bad;
        out_target_nxt[j] = out_entry_nxt[j].pred_taken ? write_target : '0;
      end
      if (trimmed(ring_lane[j].ptr)) begin
        out_target_nxt[j] = out_entry_nxt[j].pred_taken ? i_trim.target : '0;
      end
    end
  end

  // refill: lanes of final blocks that the flush leaves, up to the first gap
  always_comb begin
    logic run;
    run = 1'b1;
    for (int unsigned j = 0; j < OUT_LANES; j++) begin
      run = run && ring_lane_valid[j] && ptr_younger(i_final_ptr, ring_lane[j].ptr) && !squashed(
          redirect, i_squash, ring_lane[j].ptr) && !past_end(ring_lane[j].ptr, ring_lane[j].ofs);
      fresh_valid[j] = run;
    end
  end

  // a held group only loses flushed lanes
  assign held_valid = out_valid_r & ~out_hit;

  // next state
  always_comb begin
    head_nxt = pop ? head_out_r : head_r;
    count_nxt = survivors_left + write_size;
    out_valid_nxt = hold ? held_valid : fresh_valid;
    out_count_nxt = '0;
    for (int unsigned j = 0; j < OUT_LANES; j++)
    out_count_nxt = out_count_nxt + cnt_t'(out_valid_nxt[j]);
    head_out_nxt = head_nxt + idx_t'(out_count_nxt);
  end

  always_comb begin
    knp_ftq_ptr_t after_write;
    after_write  = (write && write_last) ? expected_r + 1'b1 : expected_r;
    expected_nxt = after_write;
    if (redirect) begin
      expected_nxt = i_flush.ptr + 1'b1;
    end else if (i_squash.valid) begin
      if (i_squash.inclusive) begin
        if (ptr_younger(after_write, i_squash.ptr)) expected_nxt = i_squash.ptr;
      end else begin
        if (ptr_younger(after_write, i_squash.ptr + 1'b1)) expected_nxt = i_squash.ptr + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      head_out_r <= '0;
      count_r <= '0;
      out_count_r <= '0;
      expected_r <= '0;
      out_valid_r <= '0;
    end else begin
      head_r <= head_nxt;
      head_out_r <= head_out_nxt;
      count_r <= count_nxt;
      out_count_r <= out_count_nxt;
      expected_r <= expected_nxt;
      out_valid_r <= out_valid_nxt;
    end
  end

  // payload, qualified by the control state above
  always_ff @(posedge i_clk) begin
    entry_r <= entry_nxt;
    block_r <= block_nxt;
    end_r   <= end_nxt;
    if (out_load) begin
      out_entry_r <= out_entry_nxt;
      out_start_r <= out_start_nxt;
      out_bad_r <= out_bad_nxt;
      out_target_r <= out_target_nxt;
      out_paged_r <= paged;
      out_hi_r <= i_pc_hi;
    end else begin
      for (int unsigned j = 0; j < OUT_LANES; j++) begin
        if (out_trim[j]) begin
          out_entry_r[j].pred_taken <= out_trim_taken[j];
          out_target_r[j] <= out_trim_taken[j] ? i_trim.target : '0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < OUT_LANES; j++) begin
      o_uop[j].op = out_entry_r[j].op;
      o_uop[j].pc = extend(
        out_start_r[j] + first_bytes(
          out_entry_r[j].ofs, out_entry_r[j].op.npar
        ),
        out_bad_r[j],
        out_paged_r,
        out_hi_r
      );
      o_uop[j].ftq_idx = out_entry_r[j].ptr[FTQ_IDX_W-1:0];
      o_uop[j].ofs = out_entry_r[j].ofs;
      o_uop[j].src_uc = out_entry_r[j].src_uc;
      o_uop[j].pred_taken = out_trim[j] ? out_trim_taken[j] : out_entry_r[j].pred_taken;
      o_uop[j].pred_target = extend(
        out_trim[j] ? (out_trim_taken[j] ? i_trim.target : '0) : out_target_r[j],
        1'b0,
        out_paged_r,
        out_hi_r
      );
    end
  end

  assign o_lane_valid = out_show & {OUT_LANES{i_rst_n}};
  assign o_count = count_r;

`ifndef FORMAL
  logic     [   DEPTH-1:0] flushed;
  logic     [   DEPTH-1:0] flushed_by_position;
  knp_uop_t [WR_LANES-1:0] write_uop;
  logic                    continuing;

  function automatic logic [DEPTH-1:0] low_mask(cnt_t n);
    return (DEPTH'(1) << n) - 1'b1;
  endfunction

  always_comb begin
    for (int unsigned e = 0; e < DEPTH; e++) flushed[e] = flush_hits(i_flush, entry_r[e].ptr);
    for (int unsigned i = 0; i < DEPTH; i++) begin
      flushed_by_position[i] = flushed[head_r+idx_t'(i)] && (cnt_t'(i) < count_r);
    end
  end

  always_comb begin
    write_uop = i_uc_uop;
    if (!uc_selected) begin
      for (int unsigned k = 0; k < DEC_LANES; k++) write_uop[k] = i_dec_uop[k];
    end
  end

  assign continuing = (count_r != '0) && (last_ptr == expected_r);

  a_redirect_is_flush_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_redirect_valid == (i_flush.valid && i_flush.all));

  // the squash equals the flush outside a back-end redirect, so both give the same hits
  a_squash_is_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_flush.valid && !i_flush.all) |-> (i_squash == i_flush));

  a_squash_within_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_flush.valid |-> !i_squash.valid);

  a_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH);

  a_out_within_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_count_r <= count_r);

  a_out_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_out_r == head_r + idx_t'(out_count_r));

  a_lanes_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_lane_valid & (o_lane_valid + 1'b1)) == '0);

  a_idle_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !out_valid_r[0] |-> out_count_r == '0);

  a_hold_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && !i_ready && !i_flush.valid) |=> (o_valid && $stable(
      o_lane_valid
  ) && ($stable(
      o_uop
  ) || i_trim_valid)));

  a_hold_no_new_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && !i_ready) |=> ((o_lane_valid & ~$past(
      o_lane_valid
  )) == '0));

  a_flush_suffix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flushed_by_position == (low_mask(
      count_r
  ) & ~low_mask(
      survivors
  )));

  // the trimmed block is the youngest and no flush reaches the ring in the trim cycle, so the
  // trim's count leaves the flush compare
  a_trim_keeps_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trim_apply |-> (survivors == count_r));

  a_write_not_flushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write |-> (flushed_by_position == '0) && (write_size <= space));

  a_one_stream_per_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_uc_valid && uc_turn && i_dec_valid && dec_turn));

  // a block record stays put while any micro-op of its block is in the ring
  a_blocks_fit_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (count_r != '0) |-> 32'(knp_ftq_ptr_t'(last_ptr - head_ptr)) < BLOCKS);

  // pc and target of every micro-op follow from its block's record
  a_group_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_uc_valid || i_uc_lane_valid[0]) && (!i_dec_valid || i_dec_lane_valid[0]));

  a_block_start_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (write && continuing) |-> (write_start == block_r[expected_r[BLK_W-1:0]].start) &&
                                (write_uop[0].pc_bad == block_r[expected_r[BLK_W-1:0]].bad));

  for (genvar k = 0; k < WR_LANES; k++) begin : g_rebuild
    a_pc_from_start :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        write_lane[k] |-> (write_uop[k].ofs >= knp_ofs_t'(write_uop[k].op.npar)) &&
                          (write_uop[k].pc == write_start + first_bytes(
        write_uop[k].ofs, write_uop[k].op.npar
    )) && (write_uop[k].pc_bad == write_uop[0].pc_bad));

    a_target_on_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (write_lane[k] && !write_uop[k].pred_taken) |-> (write_uop[k].pred_target == '0));

    if (k + 1 < WR_LANES) begin : g_taken_last
      a_taken_last :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (write_lane[k] && write_uop[k].pred_taken) |-> !write_lane[k+1]);
    end
  end

  // last micro-op taken by the back end, forgotten at a flush
  knp_ftq_ptr_t last_ptr_r;
  knp_ofs_t     last_ofs_r;
  logic         last_valid_r;
  knp_ftq_ptr_t first_ptr;
  knp_ofs_t     first_ofs;

  assign first_ptr = out_entry_r[0].ptr;
  assign first_ofs = out_entry_r[0].ofs;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush.valid) begin
      last_valid_r <= 1'b0;
    end else if (pop) begin
      last_valid_r <= 1'b1;
      for (int unsigned j = 0; j < OUT_LANES; j++) begin
        if (out_valid_r[j]) begin
          last_ptr_r <= out_entry_r[j].ptr;
          last_ofs_r <= out_entry_r[j].ofs;
        end
      end
    end
  end

  a_program_order_across_groups :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && last_valid_r) |-> ((first_ptr == last_ptr_r) && (first_ofs > last_ofs_r)) ||
                                    ptr_younger(
      first_ptr, last_ptr_r
  ));

  for (genvar j = 1; j < OUT_LANES; j++) begin : g_order
    a_program_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_lane_valid[j] |-> ((out_entry_r[j].ptr == out_entry_r[j-1].ptr) &&
                             (o_uop[j].ofs > o_uop[j-1].ofs)) || ptr_younger(
        out_entry_r[j].ptr, out_entry_r[j-1].ptr
    ));
  end

  for (genvar k = 1; k < UC_LANES; k++) begin : g_uc_group
    a_uc_group :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_uc_valid && i_uc_lane_valid[k]) |-> i_uc_lane_valid[k-1] && (i_uc_uop[k].ptr == uc_ptr));
  end

  for (genvar k = 1; k < DEC_LANES; k++) begin : g_dec_group
    a_dec_group :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_dec_valid && i_dec_lane_valid[k]) |-> i_dec_lane_valid[k-1] && (i_dec_uop[k].ptr == dec_ptr));
  end
`endif

endmodule
