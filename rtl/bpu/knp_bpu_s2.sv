module knp_bpu_s2
  import knp_pkg::*;
  import knp_btb_pkg::*;
  import knp_perc_pkg::*;
  import knp_ind_pkg::*;
  import knp_bpu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_paged,
    input logic i_perc_en,
    input logic i_ind_en,
    input logic i_ras_en,

    // block in s2 and what s1 predicted for it, of which only the branch list is read
    input logic                i_check,
    input knp_vaddr_t          i_start,
    /* verilator lint_off UNUSEDSIGNAL */
    input knp_pred_t           i_s1_pred,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                i_l0_hit,
    input logic       [VA_W:0] i_s1_next,
    input logic       [   6:0] i_s1_effect,
    input logic                i_ind_read,

    // l1 entry, ras top and indirect answer, where the hit bit and way of the meta and the stack
    // index of the checkpoint are for other units
    input logic                         i_l1_hit,
    /* verilator lint_off UNUSEDSIGNAL */
    input knp_btb_meta_t                i_l1_meta,
    /* verilator lint_on UNUSEDSIGNAL */
    input knp_vaddr_t    [L1_SLOTS-1:0] i_l1_target,
    /* verilator lint_off UNUSEDSIGNAL */
    input knp_ras_ckpt_t                i_ras_ckpt,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         i_ind_hit,
    input knp_vaddr_t                   i_ind_target,

    // l1 check
    output knp_slot_view_t          o_view,
    output knp_pred_t               o_pred,
    output logic           [VA_W:0] o_next,
    output logic                    o_differ,
    output knp_dir_src_e   [   1:0] o_src
);

  knp_slot_view_t                          view;
  logic           [PERC_BANKS-1:0]         dir;
  knp_dir_src_e   [  L1_SLOTS-1:0]         slot_src;
  logic                                    ras_hit;
  logic                                    ind_hit;
  logic           [  L1_SLOTS-1:0]         retarget;
  logic           [  L1_SLOTS-1:0]         taken;
  logic                                    long_end;
  logic           [           1:0][VA_W:0] fall_next_pc;
  logic           [           1:0]         fall_differ;
  logic           [  L1_SLOTS-1:0]         target_differ;
  logic                                    next_differ;

  assign ras_hit = i_ras_en && i_ras_ckpt.valid;
  assign ind_hit = i_ind_en && i_ind_read && i_ind_hit;

  // slots of the l1 entry
  always_comb begin
    view.fall_end = nominal_end(i_start) + knp_ofs_t'(i_l1_hit && i_l1_meta.straddle);
    for (int s = 0; s < L1_SLOTS; s++) begin
      view.branch[s] = i_l1_meta.slot_cfi[s] == CFI_BRANCH;
      view.hint[s] = i_l1_meta.slot_ctr[s][1];
      view.ofs[s] = i_l1_meta.slot_ofs[s];
      view.cfi[s] = i_l1_meta.slot_cfi[s];
      view.target[s] = i_l1_target[s];
      retarget[s] = 1'b0;

      // return and indirect targets replace the l1 target
      if (ras_hit && i_l1_meta.slot_cfi[s] == CFI_RET) begin
        view.target[s] = i_ras_ckpt.top;
        retarget[s] = 1'b1;
      end else if (ind_hit && is_indirect(i_l1_meta.slot_cfi[s])) begin
        view.target[s] = i_ind_target;
        retarget[s] = 1'b1;
      end

      // a slot without a target of its own falls through unless it is replaced
      view.live[s] = i_l1_hit && i_l1_meta.slot_valid[s] &&
          (i_l1_meta.slot_ofs[s] <= view.fall_end) &&
          (!i_l1_meta.slot_no_target[s] || retarget[s]);
    end
  end

  // a branch that the l0 already holds keeps the l0 direction while the perceptron decides in s3,
  // so that l0 and bimodal do not override each other in turn
  always_comb begin
    dir = view.hint;
    for (int s = 0; s < L1_SLOTS; s++) begin
      slot_src[s] = DIR_BIM;
      for (int i = 0; i < 2; i++) begin
        if (i_perc_en && i_l0_hit && i_s1_pred.br_valid[i] &&
            (i_s1_pred.br_ofs[i] == view.ofs[s])) begin
          dir[s] = i_s1_pred.br_taken[i];
          slot_src[s] = DIR_L0;
        end
      end
    end
  end

  // direction source per branch of the list, which starts at slot 1 when slot 0 is no branch
  assign o_src[0] = (view.live[0] && view.branch[0]) ? slot_src[0] : slot_src[1];
  assign o_src[1] = slot_src[1];

  assign o_view = view;
  assign o_pred = slot_pred(view, dir);

  // The next pc is chosen from candidates compared with the s1 guess ahead of
  // the direction, so neither the adder nor the 49-bit compare waits for the l1 hit.
  assign taken = view.live & (~view.branch | dir);
  assign long_end = i_l1_hit && i_l1_meta.straddle;
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      fall_next_pc[k] = fall_next(i_start, nominal_end(i_start) + knp_ofs_t'(k), i_paged);
      fall_differ[k]  = (fall_next_pc[k] != i_s1_next);
    end
    for (int s = 0; s < L1_SLOTS; s++) begin
      target_differ[s] = ({1'b0, view.target[s]} != i_s1_next);
    end
    if (taken[0]) begin
      o_next = {1'b0, view.target[0]};
      next_differ = target_differ[0];
    end else if (taken[1]) begin
      o_next = {1'b0, view.target[1]};
      next_differ = target_differ[1];
    end else begin
      o_next = fall_next_pc[long_end];
      next_differ = fall_differ[long_end];
    end
  end
  assign o_differ = next_differ || (hist_effect(i_start, o_pred) != i_s1_effect);

  a_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_check |-> (o_next == next_of(
      i_start, o_pred, i_paged
  )));

  a_retarget_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_check && |retarget) |-> (i_ind_en || i_ras_en));

endmodule
