module knp_ind
  import knp_pkg::*;
  import knp_ind_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_clear,
    input  logic i_en,
    output logic o_ready,
    input  logic i_s0_redirect,

    // indirect lookup in s0, answer in s2
    input  logic          i_s0_valid,
    input  knp_vaddr_t    i_s0_pc,
    input  knp_phist_t    i_s0_phist,
    output logic          o_s0_block,
    output logic          o_s2_valid,
    output logic          o_s2_hit,
    output knp_vaddr_t    o_s2_target,
    output knp_ind_meta_t o_s2_meta,

    // indirect training at commit
    input  logic           i_train_valid,
    output logic           o_train_ready,
    input  knp_ind_train_t i_train,

    // return address stack in s2
    input  logic          i_ras_push,
    input  logic          i_ras_pop,
    input  knp_vaddr_t    i_ras_push_addr,
    output knp_ras_ckpt_t o_ras_ckpt,

    // return address stack repair
    input logic          i_ras_restore,
    input knp_ras_ckpt_t i_ras_restore_ckpt,
    input logic          i_ras_restore_push,
    input logic          i_ras_restore_pop,
    input knp_vaddr_t    i_ras_restore_addr,
    input logic          i_ras_restore_undo
);

  knp_ind_table u_table (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_en         (i_en),
      .o_ready      (o_ready),
      .i_s0_redirect(i_s0_redirect),
      .i_s0_valid   (i_s0_valid),
      .i_s0_pc      (i_s0_pc),
      .i_s0_phist   (i_s0_phist),
      .o_s0_block   (o_s0_block),
      .o_s2_valid   (o_s2_valid),
      .o_s2_hit     (o_s2_hit),
      .o_s2_target  (o_s2_target),
      .o_s2_meta    (o_s2_meta),
      .i_train_valid(i_train_valid),
      .o_train_ready(o_train_ready),
      .i_train      (i_train)
  );

  knp_ras #(
      .DEPTH (RAS_DEPTH),
      .ADDR_W(VA_W)
  ) u_ras (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_push         (i_ras_push),
      .i_pop          (i_ras_pop),
      .i_push_addr    (i_ras_push_addr),
      .o_tos          (o_ras_ckpt.tos),
      .o_top_valid    (o_ras_ckpt.valid),
      .o_top          (o_ras_ckpt.top),
      .i_restore      (i_ras_restore),
      .i_restore_tos  (i_ras_restore_ckpt.tos),
      .i_restore_valid(i_ras_restore_ckpt.valid),
      .i_restore_top  (i_ras_restore_ckpt.top),
      .i_restore_push (i_ras_restore_push),
      .i_restore_pop  (i_ras_restore_pop),
      .i_restore_addr (i_ras_restore_addr),
      .i_restore_undo (i_ras_restore_undo)
  );

endmodule
