// Stands in for the line builder while knp_uc is absent, so the reference model's line checks
// run against real decoder output. It writes one line per window of every decoded block.
module knp_tb_uc_shadow
  import knp_pkg::*;
  import knp_uop_pkg::*;
  import knp_tb_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_enable,
    input  logic                         i_blk_fire,
    input  knp_ftq_ptr_t                 i_blk_ptr,
    input  logic                         i_dec_fire,
    input  logic                         i_dec_last,
    input  logic         [DEC_WIDTH-1:0] i_dec_lane_valid,
    input  knp_uop_t     [DEC_WIDTH-1:0] i_dec_uop,
    input  knp_flush_t                   i_dec_flush,
    input  logic                         i_evict_valid,
    input  logic                         i_redirect_valid,
    input  knp_csr_t                     i_csr,
    input  logic                         i_apb_flush,
    output logic                         o_line_wr_valid,
    output knp_uc_line_t                 o_line_wr
);

  knp_uc_line_t building[$];
  knp_uc_line_t ready[$];
  logic block_open;
  knp_ftq_ptr_t block_ptr;
  logic block_dropped;
  int unsigned written;
  longint unsigned fetched_at[knp_ftq_ptr_t];
  longint unsigned cancelled_at;
  int unsigned corrupt_at;

  // a probe of the model: one written line gets a wrong immediate
  initial begin
    written = 0;
    cancelled_at = 0;
    corrupt_at = int'(plusarg_num("uc_shadow_corrupt", 0));
  end

  // a decoded micro-op goes into the line of its window
  task automatic add_uop(knp_uop_t u);
    knp_uc_line_t l;
    logic [4:0] first;
    first = {1'b0, u.pc[4:1]};
    if (u.op.cls == CLS_FAULT) block_dropped = 1'b1;
    if (building.size() == 0 || building[$].window != u.pc[VA_W-1:5]) begin
      l = '0;
      l.window = u.pc[VA_W-1:5];
      l.entry = u.pc[4:1];
      l.asid = i_csr.asid;
      l.priv = i_csr.priv;
      l.mode = (i_csr.priv != PRIV_M) ? i_csr.satp_mode : SATP_BARE;
      building.push_back(l);
    end
    building[$].uop[building[$].count].op = u.op;
    building[$].uop[building[$].count].first = first;
    building[$].uop[building[$].count].last = first + 5'(u.op.npar);
    building[$].last = first + 5'(u.op.npar);
    building[$].straddle = (building[$].last == 5'(WINDOW_PARCELS));
    building[$].count++;
  endtask

  always @(posedge i_clk) begin
    o_line_wr_valid <= 1'b0;
    if (!i_rst_n || !i_enable) begin
      building = {};
      ready = {};
      block_open = 1'b0;
    end else begin
      if (i_blk_fire) fetched_at[i_blk_ptr] = cycle;
      if (i_dec_flush.valid && block_open && flush_hits(i_dec_flush, block_ptr)) begin
        building   = {};
        block_open = 1'b0;
      end
      if (i_dec_fire) begin
        if (!block_open || i_dec_uop[0].ptr != block_ptr) begin
          // a block fetched before an invalidation is never built
          building = {};
          block_dropped = !fetched_at.exists(i_dec_uop[0].ptr) ||
              fetched_at[i_dec_uop[0].ptr] <= cancelled_at;
        end
        block_open = 1'b1;
        block_ptr  = i_dec_uop[0].ptr;
        for (int lane = 0; lane < DEC_WIDTH; lane++)
        if (i_dec_lane_valid[lane]) add_uop(i_dec_uop[lane]);
        if (i_dec_last) begin
          if (!block_dropped) foreach (building[k]) ready.push_back(building[k]);
          building   = {};
          block_open = 1'b0;
        end
      end

      // every invalidation cancels the builds in flight
      if (i_redirect_valid || i_evict_valid || i_apb_flush) begin
        building = {};
        ready = {};
        block_dropped = 1'b1;
        cancelled_at = cycle;
      end
      if (ready.size() != 0) begin
        knp_uc_line_t l;
        o_line_wr_valid <= 1'b1;
        l = ready.pop_front();
        written++;
        if (written == corrupt_at) l.uop[0].op.imm[0] = !l.uop[0].op.imm[0];
        o_line_wr <= l;
      end
    end
  end

endmodule
