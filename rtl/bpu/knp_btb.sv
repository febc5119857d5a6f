module knp_btb
  import knp_pkg::*;
  import knp_btb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_l0_en,
    input logic i_l1_en,
    input logic i_s0_redirect,

    // l0 lookup in s1
    input  knp_vaddr_t i_s1_pc,
    output logic       o_l0_hit,
    output knp_pred_t  o_l0_pred,

    // l1 lookup in s0, answer in s2
    input  logic                         i_s0_valid,
    input  knp_vaddr_t                   i_s0_pc,
    output logic                         o_s0_block,
    output logic                         o_ready,
    output logic                         o_l1_valid,
    output knp_vaddr_t                   o_l1_pc,
    output logic                         o_l1_hit,
    output knp_pred_t                    o_l1_pred,
    output knp_btb_meta_t                o_l1_meta,
    output knp_vaddr_t    [L1_SLOTS-1:0] o_l1_target,

    // l0 write
    input logic       i_l0_wr_valid,
    input knp_vaddr_t i_l0_wr_pc,
    input logic       i_l0_wr_keep,
    input knp_pred_t  i_l0_wr_pred,

    // l1 training
    input  logic           i_train_valid,
    output logic           o_train_ready,
    input  knp_btb_train_t i_train,
    output logic           o_train_drop
);

  logic                          train_req;
  logic                          train_we;
  logic                          train_force;
  knp_btb_set_t                  train_set;
  logic           [L1_WAY_W-1:0] train_way;
  knp_btb_entry_t                train_entry;
  logic                          train_grant;
  logic                          row_valid;
  knp_btb_row_t                  row;

  knp_btb_l0 u_l0 (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (i_flush),
      .i_en      (i_l0_en),
      .i_pc      (i_s1_pc),
      .o_hit     (o_l0_hit),
      .o_pred    (o_l0_pred),
      .i_wr_valid(i_l0_wr_valid),
      .i_wr_pc   (i_l0_wr_pc),
      .i_wr_keep (i_l0_wr_keep),
      .i_wr_pred (i_l0_wr_pred)
  );

  knp_btb_l1 u_l1 (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_en         (i_l1_en),
      .o_ready      (o_ready),
      .i_s0_valid   (i_s0_valid),
      .i_s0_pc      (i_s0_pc),
      .o_l1_valid   (o_l1_valid),
      .o_l1_pc      (o_l1_pc),
      .o_l1_hit     (o_l1_hit),
      .o_l1_pred    (o_l1_pred),
      .o_l1_meta    (o_l1_meta),
      .o_l1_target  (o_l1_target),
      .i_train_req  (train_req),
      .i_train_we   (train_we),
      .i_train_force(train_force),
      .i_train_set  (train_set),
      .i_train_way  (train_way),
      .i_train_entry(train_entry),
      .o_train_grant(train_grant),
      .o_row_valid  (row_valid),
      .o_row        (row)
  );

  knp_btb_train u_train (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ready      (o_ready),
      .i_s0_redirect(i_s0_redirect),
      .i_train_valid(i_train_valid),
      .o_train_ready(o_train_ready),
      .i_train      (i_train),
      .o_train_drop (o_train_drop),
      .o_req        (train_req),
      .o_we         (train_we),
      .o_force      (train_force),
      .o_set        (train_set),
      .o_way        (train_way),
      .o_entry      (train_entry),
      .i_grant      (train_grant),
      .i_row_valid  (row_valid),
      .i_row        (row)
  );

  assign o_s0_block = train_force;

  a_no_lookup_when_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_s0_block |-> !i_s0_valid);

endmodule
