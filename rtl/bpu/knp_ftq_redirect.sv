module knp_ftq_redirect
  import knp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // back-end redirect and the named entry as it stands
    input logic                i_valid,
    // only the cut operands of the redirect are read
    /* verilator lint_off UNUSEDSIGNAL */
    input knp_redirect_t       i_redirect,
    /* verilator lint_on UNUSEDSIGNAL */
    input knp_pred_t           i_old_pred,
    input knp_dir_src_e  [1:0] i_old_src,

    // entry cut at the named instruction
    output knp_pred_t          o_pred,
    output knp_dir_src_e [1:0] o_src,

    // direction source of the named branch
    output knp_dir_src_e o_branch_src
);

  knp_pred_t redirect_old;
  logic [1:0] redirect_kept;

  assign redirect_old = i_old_pred;

  // Cut the entry at the named instruction. The target is the redirect's also when the cut block is
  // not taken, where no unit reads it, so only the branch list of the entry is read.
  always_comb begin
    o_pred = redirect_old;
    o_src  = i_old_src;
    for (int i = 0; i < 2; i++) begin
      redirect_kept[i] = redirect_old.br_valid[i] && (redirect_old.br_ofs[i] < i_redirect.ofs);
      if (!redirect_kept[i]) begin
        o_pred.br_ofs[i]   = '0;
        o_pred.br_taken[i] = 1'b0;
      end
    end
    o_pred.br_valid = redirect_kept;
    o_pred.end_ofs  = i_redirect.ofs;
    o_pred.target   = i_redirect.target[VA_W-1:0];
    if (i_redirect.keep) begin
      o_pred.taken = i_redirect.taken;
      o_pred.cfi   = i_redirect.cfi;

      // the instruction's own history bit, dropped when two older branches fill the list
      if (i_redirect.cfi == CFI_BRANCH && !redirect_kept[1]) begin
        if (redirect_kept[0]) begin
          o_pred.br_valid[1] = 1'b1;
          o_pred.br_ofs[1]   = i_redirect.ofs;
          o_pred.br_taken[1] = i_redirect.taken;
          o_src[1]           = DIR_NONE;
        end else begin
          o_pred.br_valid[0] = 1'b1;
          o_pred.br_ofs[0]   = i_redirect.ofs;
          o_pred.br_taken[0] = i_redirect.taken;
          o_src[0]           = DIR_NONE;
        end
      end
    end else begin
      o_pred.taken = 1'b0;
      o_pred.cfi   = CFI_NONE;
    end
  end

  // a branch missing from the list was predicted by no one
  always_comb begin
    o_branch_src = DIR_NONE;
    for (int i = 0; i < 2; i++) begin
      if (redirect_old.br_valid[i] && (redirect_old.br_ofs[i] == i_redirect.ofs)) begin
        o_branch_src = i_old_src[i];
      end
    end
  end

`ifndef FORMAL
  a_cut_ends_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> ((!o_pred.br_valid[0] || o_pred.br_ofs[0] <= i_redirect.ofs) &&
                   (!o_pred.br_valid[1] || o_pred.br_ofs[1] <= i_redirect.ofs)));
`endif

endmodule
