module knp_tb_dir_src
  import knp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // apb port of the design
    input logic                  i_psel,
    input logic                  i_penable,
    input logic                  i_pwrite,
    input logic [APB_ADDR_W-1:0] i_paddr,
    input logic [APB_DATA_W-1:0] i_pwdata,

    // block written in s1, checked against the l1 in s2, final in s3
    input logic         i_wr_valid,
    input knp_ftq_ptr_t i_wr_ptr,
    input knp_pred_t    i_wr_pred,
    input logic         i_s2_valid,
    input knp_ftq_ptr_t i_s2_ptr,
    input knp_pred_t    i_s2_pred,
    input logic         i_s3_valid,
    input knp_ftq_ptr_t i_s3_ptr,
    input knp_pred_t    i_s3_pred,
    input logic         i_perc_valid,
    input knp_ftq_ptr_t i_perc_ptr,

    // predecode override and back-end redirect
    input logic             i_pd_valid,
    input knp_pd_redirect_t i_pd,
    input logic             i_redirect_valid,
    input knp_redirect_t    i_redirect
);

  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam int CTRL_PERC_EN = 2;

  // direction source of each listed branch of an entry, by parcel offset
  typedef knp_dir_src_e branch_map_t[int];

  branch_map_t     branches[FTQ_DEPTH];
  bit              checked [FTQ_DEPTH];
  bit              perc_en;

  // conditional mispredicts by source, as the event counters count them
  longint unsigned count   [        4];

  function automatic branch_map_t list_of(knp_pred_t p, knp_dir_src_e src);
    branch_map_t m;
    for (int i = 0; i < 2; i++) if (p.br_valid[i]) m[int'(p.br_ofs[i])] = src;
    return m;
  endfunction

  // branches at or past an offset leave the entry
  function automatic void cut(int idx, int first);
    int ofs[$];
    foreach (branches[idx][o]) if (o >= first) ofs.push_back(o);
    foreach (ofs[k]) branches[idx].delete(ofs[k]);
  endfunction

  // The rules of the register map: the l0 direction of a branch stands at s2 only while the
  // perceptron is enabled, and a block whose perceptron sums arrive at s3 after an l1 check takes
  // the perceptron's directions.
  task automatic step();
    int idx;

    if (i_redirect_valid && i_redirect.cause == CAUSE_MISPREDICT && i_redirect.cfi == CFI_BRANCH)
    begin
      knp_dir_src_e src;
      idx = int'(i_redirect.ftq_idx);
      src = branches[idx].exists(int'(i_redirect.ofs)) ? branches[idx][int'(i_redirect.ofs)] :
          DIR_NONE;
      count[int'(src)]++;
    end

    if (i_wr_valid) begin
      idx = int'(i_wr_ptr[FTQ_IDX_W-1:0]);
      branches[idx] = list_of(i_wr_pred, DIR_L0);
      checked[idx] = 1'b0;
    end

    if (i_s2_valid) begin
      branch_map_t m;
      idx = int'(i_s2_ptr[FTQ_IDX_W-1:0]);
      m   = list_of(i_s2_pred, DIR_BIM);
      foreach (m[o]) if (perc_en && branches[idx].exists(o)) m[o] = DIR_L0;
      branches[idx] = m;
      checked[idx]  = 1'b1;
    end

    if (i_s3_valid) begin
      idx = int'(i_s3_ptr[FTQ_IDX_W-1:0]);
      if (perc_en && checked[idx] && i_perc_valid && i_perc_ptr == i_s3_ptr) begin
        branches[idx] = list_of(i_s3_pred, DIR_PERC);
      end
    end

    if (i_redirect_valid) begin
      cut(int'(i_redirect.ftq_idx), int'(i_redirect.ofs));
    end else if (i_pd_valid) begin
      cut(int'(i_pd.ptr[FTQ_IDX_W-1:0]), int'(i_pd.pred.end_ofs) + 1);
    end

    // a write of CTRL reaches the predictor stages in the next cycle
    if (i_psel && i_penable && i_pwrite && i_paddr == ADDR_CTRL) perc_en = i_pwdata[CTRL_PERC_EN];
  endtask

  // the counts run across a reset, as the back end's own counts do
  initial foreach (count[k]) count[k] = 0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      foreach (branches[k]) branches[k].delete();
      foreach (checked[k]) checked[k] = 1'b0;
      perc_en = 1'b1;
    end else begin
      step();
    end
  end

  function automatic void report();
    $display("conditional mispredicts by source: l0 %0d bimodal %0d perceptron %0d none %0d",
             count[DIR_L0], count[DIR_BIM], count[DIR_PERC], count[DIR_NONE]);
  endfunction

endmodule
