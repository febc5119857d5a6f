module knp_btb_l1
  import knp_pkg::*;
  import knp_btb_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_flush,
    input  logic i_en,
    output logic o_ready,

    // lookup in s0, answer in s2
    input  logic                         i_s0_valid,
    input  knp_vaddr_t                   i_s0_pc,
    output logic                         o_l1_valid,
    output knp_vaddr_t                   o_l1_pc,
    output logic                         o_l1_hit,
    output knp_pred_t                    o_l1_pred,
    output knp_btb_meta_t                o_l1_meta,
    output knp_vaddr_t    [L1_SLOTS-1:0] o_l1_target,

    // training access
    input  logic                          i_train_req,
    input  logic                          i_train_we,
    input  logic                          i_train_force,
    input  knp_btb_set_t                  i_train_set,
    input  logic           [L1_WAY_W-1:0] i_train_way,
    input  knp_btb_entry_t                i_train_entry,
    output logic                          o_train_grant,
    output logic                          o_row_valid,
    output knp_btb_row_t                  o_row
);

  // sweep state
  logic                          sweep_r;
  logic                          sweep_nxt;
  knp_btb_set_t                  sweep_set_r;
  knp_btb_set_t                  sweep_set_nxt;

  // ram port
  logic           [ L1_WAYS-1:0] ram_req;
  logic           [ L1_WAYS-1:0] ram_we;
  knp_btb_set_t                  ram_addr;
  knp_btb_entry_t                ram_wdata;
  knp_btb_row_t                  ram_rdata;
  logic                          lookup_rd;
  logic                          train_rd;

  // pipeline
  logic                          s1_valid_r;
  logic                          s1_lookup_r;
  logic                          s1_train_r;
  knp_vaddr_t                    s1_pc_r;
  logic                          s2_valid_r;
  logic                          s2_lookup_r;
  logic                          s2_train_r;
  knp_vaddr_t                    s2_pc_r;
  knp_btb_near_t                 s2_near_r;
  knp_btb_row_t                  s2_row_r;

  // s2 prediction
  logic           [ L1_WAYS-1:0] way_hit;
  logic                          hit;
  logic           [L1_WAY_W-1:0] hit_way;
  knp_btb_entry_t                entry;
  knp_ofs_t                      fall_end;
  logic           [L1_SLOTS-1:0] slot_usable;
  logic           [L1_SLOTS-1:0] slot_live;
  logic           [L1_SLOTS-1:0] slot_taken;
  logic           [L1_SLOTS-1:0] slot_branch;

  // post-reset sweep
  always_comb begin
    sweep_nxt = sweep_r;
    sweep_set_nxt = sweep_set_r;
    if (sweep_r) begin
      sweep_set_nxt = sweep_set_r + 1'b1;
      if (&sweep_set_r) sweep_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r     <= 1'b1;
      sweep_set_r <= '0;
    end else if (i_flush) begin
      sweep_r     <= 1'b1;
      sweep_set_r <= '0;
    end else begin
      sweep_r     <= sweep_nxt;
      sweep_set_r <= sweep_set_nxt;
    end
  end

  assign o_ready = !sweep_r;

  // ram arbitration: sweep, then a forced or idle training cycle, then the lookup
  assign o_train_grant = i_train_req && !sweep_r && (!i_s0_valid || i_train_force);
  assign train_rd = o_train_grant && !i_train_we;
  assign lookup_rd = i_s0_valid && i_en && !sweep_r && !o_train_grant;

  always_comb begin
    ram_req   = '0;
    ram_we    = '0;
    ram_addr  = btb_set(i_s0_pc);
    ram_wdata = '0;
    if (sweep_r) begin
      ram_req  = '1;
      ram_we   = '1;
      ram_addr = sweep_set_r;
    end else if (o_train_grant) begin
      ram_addr  = i_train_set;
      ram_wdata = i_train_entry;
      if (i_train_we) begin
        ram_req[i_train_way] = 1'b1;
        ram_we[i_train_way]  = 1'b1;
      end else begin
        ram_req = '1;
      end
    end else if (lookup_rd) begin
      ram_req = '1;
    end
  end

  for (genvar w = 0; w < L1_WAYS; w++) begin : g_way
    knp_ram_sp #(
        .DEPTH(L1_SETS),
        .WIDTH(ENTRY_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_req  (ram_req[w]),
        .i_we   (ram_we[w]),
        .i_addr (ram_addr),
        .i_wdata(ram_wdata),
        .o_rdata(ram_rdata[w])
    );
  end

  // s1 and s2 registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r  <= 1'b0;
      s1_lookup_r <= 1'b0;
      s1_train_r  <= 1'b0;
      s2_valid_r  <= 1'b0;
      s2_lookup_r <= 1'b0;
      s2_train_r  <= 1'b0;
    end else begin
      s1_valid_r  <= i_s0_valid;
      s1_lookup_r <= lookup_rd;
      s1_train_r  <= train_rd;
      s2_valid_r  <= s1_valid_r;
      s2_lookup_r <= s1_lookup_r;
      s2_train_r  <= s1_train_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_s0_valid) s1_pc_r <= i_s0_pc;
    if (s1_valid_r) s2_pc_r <= s1_pc_r;
    if (s1_valid_r) s2_near_r <= near_regions(s1_pc_r);
    if (s1_lookup_r || s1_train_r) s2_row_r <= ram_rdata;
  end

  assign o_row_valid = s2_train_r;
  assign o_row = s2_row_r;

  // tag compare
  always_comb begin
    for (int w = 0; w < L1_WAYS; w++) begin
      way_hit[w] = s2_lookup_r && s2_row_r[w].valid && (s2_row_r[w].tag == btb_tag(s2_pc_r));
    end
  end

  assign hit = |way_hit;

  always_comb begin
    entry   = '0;
    hit_way = '0;
    for (int w = 0; w < L1_WAYS; w++) begin
      if (way_hit[w]) begin
        entry   = entry | s2_row_r[w];
        hit_way = hit_way | L1_WAY_W'(w);
      end
    end
  end

  // slot decode
  assign fall_end = nominal_end(s2_pc_r) + knp_ofs_t'(hit && entry.straddle);

  // a slot without a target needs the ras or the indirect table, so the l1 alone skips it
  always_comb begin
    for (int s = 0; s < L1_SLOTS; s++) begin
      slot_usable[s] = entry.slot[s].valid && (entry.slot[s].region != REGION_NONE);
      slot_live[s]   = hit && slot_usable[s] && (entry.slot[s].ofs <= fall_end);
      slot_branch[s] = entry.slot[s].cfi == CFI_BRANCH;
      slot_taken[s]  = slot_live[s] && (!slot_branch[s] || entry.slot[s].ctr[1]);
    end
  end

  // the first taken slot ends the block, branches before it enter the history
  always_comb begin
    o_l1_pred = '0;
    o_l1_pred.end_ofs = fall_end;
    o_l1_pred.cfi = CFI_NONE;
    if (slot_live[0] && slot_branch[0]) begin
      o_l1_pred.br_valid[0] = 1'b1;
      o_l1_pred.br_ofs[0]   = entry.slot[0].ofs;
      o_l1_pred.br_taken[0] = slot_taken[0];
    end
    if (slot_taken[0]) begin
      o_l1_pred.taken = 1'b1;
      o_l1_pred.end_ofs = entry.slot[0].ofs;
      o_l1_pred.cfi = entry.slot[0].cfi;
      o_l1_pred.target =
          expand_target(s2_pc_r, s2_near_r, entry.slot[0].region, entry.slot[0].target);
    end else begin
      if (slot_live[1] && slot_branch[1]) begin
        if (o_l1_pred.br_valid[0]) begin
          o_l1_pred.br_valid[1] = 1'b1;
          o_l1_pred.br_ofs[1]   = entry.slot[1].ofs;
          o_l1_pred.br_taken[1] = slot_taken[1];
        end else begin
          o_l1_pred.br_valid[0] = 1'b1;
          o_l1_pred.br_ofs[0]   = entry.slot[1].ofs;
          o_l1_pred.br_taken[0] = slot_taken[1];
        end
      end
      if (slot_taken[1]) begin
        o_l1_pred.taken = 1'b1;
        o_l1_pred.end_ofs = entry.slot[1].ofs;
        o_l1_pred.cfi = entry.slot[1].cfi;
        o_l1_pred.target =
            expand_target(s2_pc_r, s2_near_r, entry.slot[1].region, entry.slot[1].target);
      end
    end
  end

  // metadata as read
  always_comb begin
    o_l1_meta = '0;
    o_l1_meta.hit = hit;
    o_l1_meta.way = hit_way;
    o_l1_meta.straddle = entry.straddle;
    for (int s = 0; s < L1_SLOTS; s++) begin
      o_l1_meta.slot_valid[s] = entry.slot[s].valid;
      o_l1_meta.slot_ofs[s] = entry.slot[s].ofs;
      o_l1_meta.slot_cfi[s] = entry.slot[s].cfi;
      o_l1_meta.slot_ctr[s] = entry.slot[s].ctr;
      o_l1_meta.slot_no_target[s] = entry.slot[s].region == REGION_NONE;
    end
  end

  // both slot targets, for the perceptron override in s3
  always_comb begin
    for (int s = 0; s < L1_SLOTS; s++)
    o_l1_target[s] = expand_target(s2_pc_r, s2_near_r, entry.slot[s].region, entry.slot[s].target);
  end

  assign o_l1_valid = s2_valid_r;
  assign o_l1_pc = s2_pc_r;
  assign o_l1_hit = hit;

  a_ram_read_or_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((|(ram_req & ~ram_we)) && (|(ram_req & ram_we))));

  a_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(lookup_rd && o_train_grant));

  a_no_train_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_r |-> !o_train_grant);

  a_one_way_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(way_hit));

  a_slot_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (hit && entry.slot[1].valid) |-> (entry.slot[0].valid &&
                                        (entry.slot[0].ofs < entry.slot[1].ofs)));

  for (genvar s = 0; s < L1_SLOTS; s++) begin : g_slot_check
    a_no_target_type :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (hit && entry.slot[s].valid && (entry.slot[s].region == REGION_NONE)) |->
        (entry.slot[s].cfi inside {CFI_RET, CFI_JUMP_IND, CFI_CALL_IND}));
  end

  a_lookup_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s0_valid |-> ##2 o_l1_valid);

endmodule
