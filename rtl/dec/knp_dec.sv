module knp_dec
  import knp_pkg::*;
  import knp_uop_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_grp_valid,
    input  knp_align_grp_t                 i_grp,
    output logic                           o_grp_ready,
    input  knp_flush_t                     i_flush,
    input  knp_flush_t                     i_squash,
    output logic                           o_valid,
    output logic           [DEC_WIDTH-1:0] o_lane_valid,
    output knp_uop_t       [DEC_WIDTH-1:0] o_uop,
    output logic                           o_last,
    input  logic                           i_ready,

    // output group before the flush mask
    output logic                 o_unmasked_valid,
    output logic [DEC_WIDTH-1:0] o_unmasked_lane_valid
);

  localparam int unsigned LANE_W = $clog2(DEC_WIDTH);
  localparam logic [4:0] EXC_NONE = 5'd0;
  localparam int unsigned OUT_STATE_W = $bits(knp_uop_t) * DEC_WIDTH + DEC_WIDTH + 1;

  knp_op_t      [  DEC_WIDTH-1:0]             lane_op;
  knp_fuse_e    [  DEC_WIDTH-1:0]             lane_fuse;
  logic         [  DEC_WIDTH-1:0]             lane_head;
  logic         [  DEC_WIDTH-1:0]             lane_pair;
  logic         [  DEC_WIDTH-1:0][LANE_W-1:0] lane_dest;
  knp_uop_t     [  DEC_WIDTH-1:0]             lane_uop;
  logic         [  DEC_WIDTH-1:0]             out_lane_valid;
  knp_uop_t     [  DEC_WIDTH-1:0]             out_uop;

  logic                                       valid_r;
  logic                                       valid_nxt;
  logic         [  DEC_WIDTH-1:0]             lane_valid_r;
  knp_uop_t     [  DEC_WIDTH-1:0]             uop_r;
  logic                                       last_r;
  knp_ftq_ptr_t                               ptr_r;
  logic                                       load;
  logic                                       in_kill;
  logic                                       held_kill;
  logic         [OUT_STATE_W-1:0]             out_state;

  // fused micro-op of two decoded instructions
  // fusion reads only the registers, immediates and lengths of the two ops
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic knp_op_t fuse_op(knp_op_t first, knp_op_t second, knp_fuse_e kind);
    knp_op_t fused;
    fused = '0;
    fused.rd_rf = RF_INT;
    fused.rd = first.rd;
    fused.imm = {first.imm[IMM_W-1:12], second.imm[11:0]};
    unique case (kind)
      FUSE_AUIPC_JALR: begin
        fused.cls = CLS_JUMP;
        fused.use_pc = 1'b1;
      end
      FUSE_SLLI_SRLI: begin
        fused.cls = CLS_ALU;
        fused.op = {2'b00, 3'b101};
        fused.use_imm = 1'b1;
        fused.rs1_rf = RF_INT;
        fused.rs1 = first.rs1;
        fused.imm = {20'd0, first.imm[5:0], second.imm[5:0]};
      end
      default: begin
        fused.cls = CLS_ALU;
        fused.use_imm = 1'b1;
      end
    endcase
    fused.fuse = kind;
    fused.npar = first.npar + second.npar + 2'd1;
    return fused;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // fault micro-op
  function automatic knp_op_t fault_op(knp_fault_e fault, logic upper);
    knp_op_t op;
    op = '0;
    op.cls = CLS_FAULT;
    unique case (fault)
      FAULT_PAGE: op.op = EXC_FETCH_PAGE;
      FAULT_ACCESS: op.op = EXC_FETCH_ACCESS;
      default: op.op = EXC_NONE;
    endcase
    op.imm[0] = upper;
    return op;
  endfunction

  // decode every lane
  for (genvar lane = 0; lane < DEC_WIDTH; lane++) begin : g_lane
    knp_dec_inst u_inst (
        .i_raw(i_grp.lane[lane].raw),
        .o_op (lane_op[lane])
    );

    if (lane + 1 < DEC_WIDTH) begin : g_next
      assign lane_fuse[lane] = fuse_pair(
          fuse_key(i_grp.lane[lane].raw), fuse_key(i_grp.lane[lane+1].raw)
      );
    end else begin : g_end
      assign lane_fuse[lane] = FUSE_NONE;
    end
  end

  // pairs and their output lanes
  always_comb begin
    logic [LANE_W-1:0] dest;
    dest = '0;
    for (int lane = 0; lane < DEC_WIDTH; lane++) begin
      lane_head[lane] = i_grp.lane_valid[lane] &&
          ((lane == 0) || !(i_grp.lane_valid[lane-1] && i_grp.lane[lane-1].fuse_next));
      lane_pair[lane] = lane_head[lane] && i_grp.lane[lane].fuse_next && (lane + 1 < DEC_WIDTH);
      lane_dest[lane] = dest;
      if (lane_head[lane]) dest = dest + 1'b1;
    end
  end

  // one micro-op per head lane
  always_comb begin
    for (int lane = 0; lane < DEC_WIDTH; lane++) begin
      int unsigned tail;
      tail = lane_pair[lane] ? lane + 1 : lane;
      lane_uop[lane] = '0;
      if (i_grp.lane[lane].fault != FAULT_NONE) begin
        lane_uop[lane].op = fault_op(i_grp.lane[lane].fault, i_grp.lane[lane].fault_upper);
      end else if (lane_pair[lane]) begin
        lane_uop[lane].op = fuse_op(lane_op[lane], lane_op[tail], lane_fuse[lane]);
      end else begin
        lane_uop[lane].op = lane_op[lane];
      end
      lane_uop[lane].pc = i_grp.start + VA_W'({i_grp.lane[lane].first_ofs, 1'b0});
      lane_uop[lane].pc_bad = i_grp.bad;
      lane_uop[lane].ptr = i_grp.ptr;
      lane_uop[lane].ofs = i_grp.lane[lane].first_ofs + OFS_W'(lane_uop[lane].op.npar);
      lane_uop[lane].src_uc = 1'b0;
      lane_uop[lane].pred_taken = i_grp.lane[tail].pred_taken;
      lane_uop[lane].pred_target = i_grp.lane[tail].pred_taken ? i_grp.pred_target : '0;
    end
  end

  // compact the holes left by fused pairs
  always_comb begin
    out_lane_valid = '0;
    out_uop = '0;
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      for (int lane = slot; lane < DEC_WIDTH; lane++) begin
        if (lane_head[lane] && (32'(lane_dest[lane]) == slot)) begin
          out_lane_valid[slot] = 1'b1;
          out_uop[slot] = lane_uop[lane];
        end
      end
    end
  end

  // output register
  assign in_kill = flush_hits_split(i_flush, i_squash, i_grp.ptr);
  assign held_kill = flush_hits_split(i_flush, i_squash, ptr_r);
  assign o_grp_ready = i_rst_n && (!valid_r || i_ready);
  assign load = i_grp_valid && o_grp_ready;

  always_comb begin
    if (o_grp_ready) valid_nxt = i_grp_valid && !in_kill;
    else valid_nxt = valid_r && !held_kill;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      lane_valid_r <= '0;
      last_r <= 1'b0;
    end else begin
      valid_r <= valid_nxt;
      if (load) begin
        lane_valid_r <= out_lane_valid;
        last_r <= i_grp.last;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      uop_r <= out_uop;
      ptr_r <= i_grp.ptr;
    end
  end

  assign o_valid = valid_r && !held_kill;
  // Lane valids are read only with o_valid, so they skip the flush mask and keep i_flush off
  // this output.
  assign o_lane_valid = lane_valid_r;
  assign o_uop = uop_r;
  assign o_last = last_r;

  // The queue drops a group whose block the flush hits, so it can take the valids without the
  // mask and keep the flush compare of this unit off its write path.
  assign o_unmasked_valid = valid_r;
  assign o_unmasked_lane_valid = valid_r ? lane_valid_r : '0;

  // handshake
  assign out_state = {uop_r, lane_valid_r, last_r};

  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && !i_ready) |=> (o_valid || held_kill));

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_valid && !i_ready) |=> $stable(
      out_state
  ));

  // a masked group carries its block pointer on lane 0, where the queue tests it
  a_unmasked_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_unmasked_valid && !o_valid) |-> (o_unmasked_lane_valid[0] && flush_hits_split(
      i_flush, i_squash, o_uop[0].ptr
  )));

  a_unmasked_same :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> (o_unmasked_valid && (o_unmasked_lane_valid == o_lane_valid)));

  // contiguous lanes from lane 0
  a_out_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> ((o_lane_valid & (o_lane_valid + 1'b1)) == '0));

  a_in_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grp_valid |-> ((i_grp.lane_valid & (i_grp.lane_valid + 1'b1)) == '0));

  // aligner pairs are fusable and whole
  for (genvar lane = 0; lane < DEC_WIDTH; lane++) begin : g_check
    a_fault_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_grp_valid && i_grp.lane_valid[lane] && i_grp.lane[lane].fault != FAULT_NONE)
        |-> !i_grp.lane[lane].fuse_next);

    if (lane + 1 < DEC_WIDTH) begin : g_pair
      a_pair_legal :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (i_grp_valid && lane_pair[lane]) |->
          (i_grp.lane_valid[lane+1] && (lane_fuse[lane] != FUSE_NONE)
           && !i_grp.lane[lane+1].fuse_next && !i_grp.lane[lane].pred_taken
           && (i_grp.lane[lane+1].fault == FAULT_NONE)
           && (i_grp.lane[lane+1].first_ofs == i_grp.lane[lane].first_ofs
                                               + OFS_W'(lane_op[lane].npar) + 1'b1)
           && (lane_uop[lane].pc[VA_W-1:5] == lane_uop[lane+1].pc[VA_W-1:5])));
    end else begin : g_last
      a_pair_whole :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (i_grp_valid && i_grp.lane_valid[lane]) |-> !i_grp.lane[lane].fuse_next);
    end
  end

  // the flush carries the squash except under a back-end redirect
  a_squash_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_flush.valid && i_flush.all) |-> (i_squash == i_flush));

endmodule
