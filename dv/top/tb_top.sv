module tb_top;

  import knp_pkg::*;
  import knp_uop_pkg::*;
  import knp_tb_pkg::*;

  localparam int unsigned RESET_CYCLES = 6;

  logic clk;
  logic rst_n;
  logic [XLEN-1:0] boot_addr;

  logic redirect_valid;
  knp_redirect_t redirect;
  logic redirect_younger;
  logic [7:0] redirect_gap;
  logic commit_valid;
  logic commit_ready;
  knp_commit_t commit;
  knp_csr_t csr;

  logic uop_valid;
  logic [OUT_WIDTH-1:0] uop_lane_valid;
  knp_uop_out_t [OUT_WIDTH-1:0] uop;
  logic uop_ready;

  logic axi_arvalid;
  logic axi_arready;
  logic [AXI_ADDR_W-1:0] axi_araddr;
  logic [AXI_ID_W-1:0] axi_arid;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic [2:0] axi_arprot;
  logic axi_rvalid;
  logic axi_rready;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [AXI_ID_W-1:0] axi_rid;
  logic [1:0] axi_rresp;
  logic axi_rlast;

  logic ptw_req_valid;
  logic ptw_req_ready;
  knp_ptw_req_t ptw_req;
  logic ptw_resp_valid;
  knp_ptw_resp_t ptw_resp;

  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;

  logic done;
  logic apb_done;
  logic backend_hold;
  knp_tb_events_t backend_events;
  knp_tb_events_t events;
  logic covers_met;
  int unsigned redirects_on_fill;
  knp_vaddr_t ftq_start[FTQ_DEPTH];
  logic [FTQ_DEPTH-1:0] pd_seen;
  knp_ofs_t pd_end[FTQ_DEPTH];
  logic [XLEN-1:0] pd_end_parcel[FTQ_DEPTH];
  knp_ftq_idx_t pd_idx;
  knp_vaddr_t pd_start;
  logic pd_taken;
  knp_ofs_t pd_end_ofs;
  logic ftq_wr_valid;
  knp_ftq_idx_t ftq_wr_idx;
  knp_vaddr_t ftq_wr_start;
  logic [XLEN-1:0] pd_parcel;
  logic pd_commit_valid;
  logic [XLEN-1:0] pd_commit_parcel;

  string image_path;
  string trace_path;
  longint unsigned max_cycles;
  longint unsigned reset_at;
  int unsigned resets_done;
  longint unsigned reset_end;
  logic reset_held;

  knp_ifu dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_boot_addr(boot_addr),
      .i_redirect_valid(redirect_valid),
      .i_redirect(redirect),
      .i_commit_valid(commit_valid),
      .o_commit_ready(commit_ready),
      .i_commit(commit),
      .i_csr(csr),
      .o_uop_valid(uop_valid),
      .o_uop_lane_valid(uop_lane_valid),
      .o_uop(uop),
      .i_uop_ready(uop_ready),
      .o_axi_arvalid(axi_arvalid),
      .i_axi_arready(axi_arready),
      .o_axi_araddr(axi_araddr),
      .o_axi_arid(axi_arid),
      .o_axi_arlen(axi_arlen),
      .o_axi_arsize(axi_arsize),
      .o_axi_arburst(axi_arburst),
      .o_axi_arprot(axi_arprot),
      .i_axi_rvalid(axi_rvalid),
      .o_axi_rready(axi_rready),
      .i_axi_rdata(axi_rdata),
      .i_axi_rid(axi_rid),
      .i_axi_rresp(axi_rresp),
      .i_axi_rlast(axi_rlast),
      .o_ptw_req_valid(ptw_req_valid),
      .i_ptw_req_ready(ptw_req_ready),
      .o_ptw_req(ptw_req),
      .i_ptw_resp_valid(ptw_resp_valid),
      .i_ptw_resp(ptw_resp),
      .i_apb_psel(apb_psel),
      .i_apb_penable(apb_penable),
      .i_apb_pwrite(apb_pwrite),
      .i_apb_paddr(apb_paddr),
      .i_apb_pwdata(apb_pwdata),
      .o_apb_prdata(apb_prdata),
      .o_apb_pready(apb_pready),
      .o_apb_pslverr(apb_pslverr)
  );

  knp_tb_axi_l2 l2 (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_arvalid(axi_arvalid),
      .o_arready(axi_arready),
      .i_araddr(axi_araddr),
      .i_arid(axi_arid),
      .i_arlen(axi_arlen),
      .i_arsize(axi_arsize),
      .i_arburst(axi_arburst),
      .i_arprot(axi_arprot),
      .o_rvalid(axi_rvalid),
      .i_rready(axi_rready),
      .o_rdata(axi_rdata),
      .o_rid(axi_rid),
      .o_rresp(axi_rresp),
      .o_rlast(axi_rlast)
  );

  knp_tb_ptw ptw (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_req_valid(ptw_req_valid),
      .o_req_ready(ptw_req_ready),
      .i_req(ptw_req),
      .o_resp_valid(ptw_resp_valid),
      .o_resp(ptw_resp)
  );

  knp_tb_apb apb (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_reset_end(reset_end),
      .o_psel(apb_psel),
      .o_penable(apb_penable),
      .o_pwrite(apb_pwrite),
      .o_paddr(apb_paddr),
      .o_pwdata(apb_pwdata),
      .i_prdata(apb_prdata),
      .i_pready(apb_pready),
      .i_pslverr(apb_pslverr),
      .i_events(events),
      .i_bursts(l2.bursts_accepted),
      .i_stream_entries(backend.stream_entries),
      .i_stream_exits(backend.stream_exits),
      .i_trace_done(done),
      .o_hold(backend_hold),
      .o_done(apb_done)
  );

  // Taken overrides at predecode are kept by FTQ entry and passed on a cycle after the entry
  // commits up to the jump they end at, so that overrides of wrong-path blocks are left out.
  // A netlist keeps neither the override nor the FTQ write, so its run gives
  // the stack model no predecode override.
`ifdef KNP_NETLIST
  assign pd_taken = 1'b0;
  assign pd_idx = '0;
  assign pd_end_ofs = '0;
  assign ftq_wr_valid = 1'b0;
  assign ftq_wr_idx = '0;
  assign ftq_wr_start = '0;
`else
  assign pd_taken = dut.pd_redirect_valid && dut.pd_redirect.pred.taken;
  assign pd_idx = dut.pd_redirect.ptr[FTQ_IDX_W-1:0];
  assign pd_end_ofs = dut.pd_redirect.pred.end_ofs;
  assign ftq_wr_valid = dut.wr_valid;
  assign ftq_wr_idx = dut.wr_ptr[FTQ_IDX_W-1:0];
  assign ftq_wr_start = dut.wr_start;
`endif
  assign pd_start  = ftq_start[pd_idx];
  assign pd_parcel = {{(XLEN - VA_W) {pd_start[VA_W-1]}}, pd_start} + XLEN'(2 * int'(pd_end_ofs));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pd_seen <= '0;
      pd_commit_valid <= 1'b0;
    end else begin
      if (ftq_wr_valid) pd_seen[ftq_wr_idx] <= 1'b0;
      if (pd_taken) pd_seen[pd_idx] <= 1'b1;
      pd_commit_valid <= commit_valid && commit_ready && !commit.empty &&
          pd_seen[commit.ftq_idx] && (commit.last_ofs >= pd_end[commit.ftq_idx]);
    end
    if (ftq_wr_valid) ftq_start[ftq_wr_idx] <= ftq_wr_start;
    if (pd_taken) begin
      pd_end[pd_idx] <= pd_end_ofs;
      pd_end_parcel[pd_idx] <= pd_parcel;
    end
    pd_commit_parcel <= pd_end_parcel[commit.ftq_idx];
  end

  knp_tb_backend backend (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_boot_addr(boot_addr),
      .i_hold(backend_hold),
      .i_pd_commit_valid(pd_commit_valid),
      .i_pd_commit_parcel(pd_commit_parcel),
      .i_uop_valid(uop_valid),
      .i_uop_lane_valid(uop_lane_valid),
      .i_uop(uop),
      .o_uop_ready(uop_ready),
      .o_redirect_valid(redirect_valid),
      .o_redirect(redirect),
      .o_redirect_younger(redirect_younger),
      .o_redirect_gap(redirect_gap),
      .o_commit_valid(commit_valid),
      .i_commit_ready(commit_ready),
      .o_commit(commit),
      .o_done(done),
      .o_events(backend_events),
      .o_csr(csr)
  );

  // The monitors below watch signals inside the front end, which a flattened
  // netlist does not keep, so a netlist run checks the ports alone.
`ifdef KNP_NETLIST
  assign events = backend_events;
`else
  // bit-exact perceptron model on the monitor ports
  knp_tb_perc_model perc_model (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_psel           (apb_psel),
      .i_penable        (apb_penable),
      .i_pwrite         (apb_pwrite),
      .i_paddr          (apb_paddr),
      .i_pwdata         (apb_pwdata),
      .i_s0_pc          (dut.u_perc.i_s0_pc),
      .i_s0_ghist       (dut.u_perc.i_s0_ghist),
      .i_s0_phist       (dut.u_perc.i_s0_phist),
      .i_s2_ofs         (dut.u_perc.i_s2_ofs),
      .i_s2_hint        (dut.u_perc.i_s2_hint),
      .i_s2_valid       (dut.s2_valid),
      .i_s2_ptr         (dut.s2_ptr),
      .i_s2_meta        (dut.s2_meta),
      .i_s3_valid       (dut.s3_valid),
      .i_s3_ptr         (dut.s3_ptr),
      .i_s3_pred        (dut.s3_pred),
      .i_train_valid    (dut.u_perc.i_train_valid),
      .i_train_ready    (dut.u_perc.o_train_ready),
      .i_train          (dut.u_perc.i_train),
      .i_train_drop     (dut.u_perc.o_train_drop),
      .i_mon_sweep      (dut.perc_mon_sweep),
      .i_mon_read_valid (dut.perc_mon_read_valid),
      .i_mon_read_idx   (dut.perc_mon_read_idx),
      .i_mon_pred_valid (dut.perc_mon_pred_valid),
      .i_mon_pred       (dut.perc_mon_pred),
      .i_mon_train_valid(dut.perc_mon_train_valid),
      .i_mon_train      (dut.perc_mon_train),
      .i_mon_write_valid(dut.perc_mon_write_valid),
      .i_mon_write      (dut.perc_mon_write),
      .i_pd_valid       (dut.pd_redirect_valid),
      .i_pd             (dut.pd_redirect),
      .i_redirect_valid (redirect_valid),
      .i_redirect       (redirect)
  );

  // direction source of every listed branch, from the prediction stages
  knp_tb_dir_src dir_src (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_psel          (apb_psel),
      .i_penable       (apb_penable),
      .i_pwrite        (apb_pwrite),
      .i_paddr         (apb_paddr),
      .i_pwdata        (apb_pwdata),
      .i_wr_valid      (dut.wr_valid),
      .i_wr_ptr        (dut.wr_ptr),
      .i_wr_pred       (dut.wr_pred),
      .i_s2_valid      (dut.s2_valid),
      .i_s2_ptr        (dut.s2_ptr),
      .i_s2_pred       (dut.s2_pred),
      .i_s3_valid      (dut.s3_valid),
      .i_s3_ptr        (dut.s3_ptr),
      .i_s3_pred       (dut.s3_pred),
      .i_perc_valid    (dut.perc_mon_pred_valid),
      .i_perc_ptr      (dut.perc_mon_pred.ptr),
      .i_pd_valid      (dut.pd_redirect_valid),
      .i_pd            (dut.pd_redirect),
      .i_redirect_valid(redirect_valid),
      .i_redirect      (redirect)
  );

  // Dropped perceptron updates come from the model, which checks each one against its own
  // queue. The BTB and indirect drops are counted at the unit ports, whose unit tests check them.
  longint unsigned drops_btb;
  longint unsigned drops_ind;
  initial begin
    drops_btb = 0;
    drops_ind = 0;
  end
  always @(posedge clk) begin
    if (rst_n && dut.btb_train_drop) drops_btb++;
    if (rst_n && dut.ind_train_drop) drops_ind++;
  end

  // Redirects in a commit stall that name the youngest fetched block while every FTQ entry but
  // at most one is live, and the cycles until their target's first micro-op is offered. Class 0
  // names an entry with a free one behind it, class 1 the last entry, which fetch takes only as
  // the target of an earlier redirect and whose own target waits for a commit.
  localparam longint unsigned STALL_UC_LIMIT = 4;
  localparam longint unsigned STALL_IC_LIMIT = 8;
  longint unsigned stall_redirects[2];
  longint unsigned stall_latency_count[2][2];
  longint unsigned stall_latency_max[2][2];
  logic stall_latency_open;
  int unsigned stall_class;
  longint unsigned stall_latency_start;
  logic [63:0] stall_latency_target;
  knp_ftq_idx_t stall_latency_idx;
  knp_ftq_ptr_t ftq_live;
  knp_ftq_idx_t named_distance;
  initial begin
    stall_latency_open = 1'b0;
    foreach (stall_redirects[c]) begin
      stall_redirects[c] = 0;
      foreach (stall_latency_count[c][k]) begin
        stall_latency_count[c][k] = 0;
        stall_latency_max[c][k]   = 0;
      end
    end
  end
  assign ftq_live = dut.u_ftq.wr_ptr_r - dut.u_ftq.commit_ptr_r;
  assign named_distance = redirect.ftq_idx - dut.u_ftq.commit_ptr_r[FTQ_IDX_W-1:0];
  always @(posedge clk) begin
    if (!rst_n) begin
      stall_latency_open = 1'b0;
    end else begin
      if (stall_latency_open && uop_valid) begin
        for (int lane = 0; lane < OUT_WIDTH; lane++) begin
          int source;
          if (!stall_latency_open || !uop_lane_valid[lane]) continue;
          if (uop[lane].pc != stall_latency_target || uop[lane].ftq_idx != stall_latency_idx)
            continue;
          source = int'(uop[lane].src_uc);
          stall_latency_open = 1'b0;
          stall_latency_count[stall_class][source]++;
          if (cycle - stall_latency_start > stall_latency_max[stall_class][source])
            stall_latency_max[stall_class][source] = cycle - stall_latency_start;
        end
      end
      if (redirect_valid) begin
        stall_latency_open = 1'b0;
        if (backend.stall_active && int'(ftq_live) >= FTQ_DEPTH - 1 &&
            knp_ftq_idx_t'(redirect.ftq_idx + 1) == dut.u_ftq.fetch_ptr_r[FTQ_IDX_W-1:0]) begin
          stall_class = int'(named_distance) == FTQ_DEPTH - 1 ? 1 : 0;
          stall_redirects[stall_class]++;
          stall_latency_open   = 1'b1;
          stall_latency_start  = cycle;
          stall_latency_target = redirect.target;
          stall_latency_idx    = knp_ftq_idx_t'(redirect.ftq_idx + 1);
        end
      end
    end
  end

  function automatic logic stall_report();
    logic pass;
    pass = 1'b1;
    $display(
        "redirects on the youngest fetched block in a commit stall with the FTQ full: %0d with an entry free behind it, %0d on the last entry",
        stall_redirects[0], stall_redirects[1]);
    for (int source = 0; source < 2; source++) begin
      string name;
      longint unsigned limit;
      name  = source == 1 ? "uc_hit" : "icache_hit";
      limit = source == 1 ? STALL_UC_LIMIT : STALL_IC_LIMIT;
      if (stall_latency_count[0][source] != 0) begin
        $display("FIGURE stall_redirect_to_uop_%s %0d %0d", name, stall_latency_max[0][source],
                 limit);
        $display("stall redirects measured on %s: %0d", name, stall_latency_count[0][source]);
        if (stall_latency_max[0][source] > limit) begin
          $display("FAIL redirect in a commit stall above %0d cycles on %s", limit, name);
          pass = 1'b0;
        end
      end
      if (stall_latency_count[1][source] != 0) begin
        $display("FIGURE stall_last_entry_redirect_to_uop_%s %0d -", name,
                 stall_latency_max[1][source]);
        $display("stall redirects on the last entry measured on %s: %0d", name,
                 stall_latency_count[1][source]);
      end
    end
    pass &= cover_point(
        "redirects on the youngest block of a full FTQ in a commit stall",
        stall_redirects[0],
        "min_stall_redirects"
    );
    pass &= cover_point(
        "of them measured on a micro-op cache hit",
        stall_latency_count[0][1],
        "min_stall_latency_uc"
    );
    pass &= cover_point(
        "of them measured on an i-cache hit", stall_latency_count[0][0], "min_stall_latency_ic"
    );
    return pass;
  endfunction

  // the back end's events, with the conditional mispredicts split by the source model
  always_comb begin
    events = backend_events;
    events.misp_cond_l0 = dir_src.count[DIR_L0];
    events.misp_cond_bim = dir_src.count[DIR_BIM];
    events.misp_cond_perc = dir_src.count[DIR_PERC];
    events.misp_cond_none = dir_src.count[DIR_NONE];
    events.drop_btb = drops_btb;
    events.drop_perc = 64'(perc_model.n_dropped);
    events.drop_ind = drops_ind;
  end

  // s3 overrides: squashed blocks, their lines and the first block after a redirect
  knp_tb_s3 s3_monitor (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_redirect_valid(redirect_valid),
      .i_redirect      (redirect),
      .i_pd_valid      (dut.pd_redirect_valid),
      .i_pd_ptr        (dut.pd_redirect.ptr),
      .i_wr_valid      (dut.wr_valid),
      .i_wr_ptr        (dut.wr_ptr),
      .i_wr_start      (dut.wr_start),
      .i_s2_valid      (dut.s2_valid),
      .i_s2_ptr        (dut.s2_ptr),
      .i_s2_pred       (dut.s2_pred),
      .i_s3_valid      (dut.s3_valid),
      .i_s3_ptr        (dut.s3_ptr),
      .i_s3_pred       (dut.s3_pred),
      .i_s3_override   (dut.u_bpu.o_s3_override),
      .i_trim_valid    (dut.trim_valid),
      .i_trim          (dut.trim),
      .i_trim_fail     (dut.u_ftq.trim_fail),
      .i_fetch_fire    (dut.u_ftq.o_fetch_valid && dut.u_ftq.i_fetch_ready),
      .i_fetch_ptr     (dut.u_ftq.o_fetch.ptr),
      .i_pf_fire       (dut.u_ftq.o_pf_valid && dut.u_ftq.i_pf_ready),
      .i_pf_ptr        (dut.u_ftq.o_pf.ptr),
      .i_arvalid       (axi_arvalid),
      .i_arready       (axi_arready),
      .i_araddr        (axi_araddr),
      .i_uop_valid     (uop_valid),
      .i_uop_lane_valid(uop_lane_valid),
      .i_uop           (uop),
      .i_uop_ready     (uop_ready)
  );

  // micro-op cache contents, watched inside the front end
  knp_tb_uc uc_model (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_line_wr_valid(dut.u_uc.o_line_wr_valid),
      .i_line_wr(dut.u_uc.o_line_wr),
      .i_blk_fire(dut.u_align.i_blk_valid && dut.u_align.o_blk_ready),
      .i_blk(dut.u_align.i_blk),
      .i_uc_fire(dut.u_uc.o_valid && dut.u_uc.i_ready),
      .i_uc_lane_valid(dut.u_uc.o_lane_valid),
      .i_uc_uop(dut.u_uc.o_uop),
      .i_dec_fire(dut.u_dec.o_valid && dut.u_dec.i_ready),
      .i_dec_last(dut.u_dec.o_last),
      .i_dec_lane_valid(dut.u_dec.o_lane_valid),
      .i_dec_uop(dut.u_dec.o_uop),
      .i_dec_flush(dut.u_dec.i_flush),
      .i_pd_valid(dut.pd_redirect_valid),
      .i_pd(dut.pd_redirect),
      .i_evict_valid(dut.u_icache.o_evict_valid),
      .i_evict_set(dut.u_icache.o_evict_set),
      .i_evict_way(dut.u_icache.o_evict_way),
      .i_redirect_valid(redirect_valid),
      .i_redirect(redirect),
      .i_redirect_gap(redirect_gap),
      .i_csr(csr),
      .i_uop_valid(uop_valid),
      .i_uop_lane_valid(uop_lane_valid),
      .i_uop(uop),
      .i_uop_ready(uop_ready),
      .i_apb_psel(apb_psel),
      .i_apb_penable(apb_penable),
      .i_apb_pwrite(apb_pwrite),
      .i_apb_paddr(apb_paddr),
      .i_apb_pwdata(apb_pwdata),
      .i_apb_pready(apb_pready),
      .i_apb_pslverr(apb_pslverr)
  );

  // Every delivered micro-op carries the taken flag of its block's final prediction, which the FTQ
  // holds while the block is live, and lies at or before its end. An S3 trim brings micro-ops
  // fetched before it to that prediction. A cycle with a back-end redirect is left out, because it
  // may still offer lanes of blocks that the redirect removes and the back end discards.
  always_ff @(posedge clk) begin
    if (rst_n && uop_valid && uop_ready && !dut.u_ftq.i_redirect_valid) begin
      for (int lane = 0; lane < OUT_WIDTH; lane++) begin
        if (uop_lane_valid[lane] && uop[lane].op.cls != CLS_FAULT) begin
          check_taken_flag(uop[lane], dut.u_ftq.pred_r[uop[lane].ftq_idx[FTQ_IDX_W-1:0]]);
        end
      end
    end
  end

  function automatic void check_taken_flag(knp_uop_out_t u, knp_pred_t p);
    logic taken_end;
    taken_end = p.taken && (p.end_ofs == u.ofs);
    if (u.ofs > p.end_ofs)
      tb_fail($sformatf(
              "micro-op past the final end %0d: pc %h ftq %0d ofs %0d",
              p.end_ofs,
              u.pc,
              u.ftq_idx,
              u.ofs
              ));
    if (u.pred_taken != taken_end)
      tb_fail($sformatf(
              "taken flag %0d, final taken %0d end %0d: pc %h ftq %0d ofs %0d",
              u.pred_taken,
              p.taken,
              p.end_ofs,
              u.pc,
              u.ftq_idx,
              u.ofs
              ));
    if (u.pred_taken && (u.pred_target[VA_W-1:0] != p.target))
      tb_fail($sformatf(
              "predicted target %h against the final prediction %h: pc %h, ftq %0d",
              u.pred_target,
              p.target,
              u.pc,
              u.ftq_idx
              ));
  endfunction
`endif

  knp_tb_figures figures (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_redirect_valid(redirect_valid),
      .i_redirect(redirect),
      .i_redirect_younger(redirect_younger),
      .i_redirect_gap(redirect_gap),
      .i_uop_valid(uop_valid),
      .i_uop_lane_valid(uop_lane_valid),
      .i_uop(uop),
      .i_uop_ready(uop_ready),
      .i_arvalid(axi_arvalid),
      .i_arready(axi_arready),
      .i_araddr(axi_araddr)
  );

  // clock and cycle count
  initial clk = 1'b0;
  always #5 clk = ~clk;
  always @(negedge clk) cycle++;

  // image, trace and reset
  initial begin
    boot_addr = plusarg_hex("boot_addr", MEM_BASE);
    if (!$value$plusargs("image=%s", image_path)) tb_fail("no +image");
    if (!$value$plusargs("trace=%s", trace_path)) tb_fail("no +trace");
    mem_size = plusarg_hex("mem_size", 64'(MEM_DEFAULT_BYTES));
    if (mem_size > MEM_MAX_BYTES) tb_fail("+mem_size above the model's memory");
    max_cycles = plusarg_num("max_cycles", 2_000_000);
    reset_at = plusarg_num("reset_at", 0);
    resets_done = 0;
    mem_load(image_path);
    trace_load(trace_path);
    $display("trace %s: %0d instructions", trace_path, trace.size());
    rst_n = 1'b0;
    reset_held = 1'b1;
    reset_end = RESET_CYCLES;
  end

  // reset at start and once more in mid-traffic when asked
  always @(posedge clk) begin
    if (reset_held && cycle >= reset_end) begin
      reset_held = 1'b0;
      rst_n <= 1'b1;
      if (resets_done != 0) mem_load(image_path);
    end else if (!reset_held && reset_at != 0 && resets_done == 0 && cycle >= reset_at) begin
      resets_done++;
      reset_held = 1'b1;
      reset_end  = cycle + RESET_CYCLES;
      rst_n <= 1'b0;
      $display("reset asserted at cycle %0d with %0d micro-ops matched", cycle,
               backend.uops_matched);
    end
  end

  // no handshake completes in reset; outputs are checked from the second reset cycle
  logic rst_n_past;
  initial rst_n_past = 1'b1;
  always @(posedge clk) begin
    rst_n_past <= rst_n;
    if (!rst_n && !rst_n_past) begin
      if (uop_valid !== 1'b0 || axi_arvalid !== 1'b0 || ptw_req_valid !== 1'b0)
        tb_fail($sformatf(
                "valid in reset: uop %b arvalid %b ptw %b", uop_valid, axi_arvalid, ptw_req_valid));
      if (axi_rready !== 1'b0 || commit_ready !== 1'b0 || apb_pready !== 1'b0)
        tb_fail(
            $sformatf(
            "ready in reset: rready %b commit %b pready %b", axi_rready, commit_ready, apb_pready));
    end
  end

  // an sfence.vma while a walk is outstanding
  int unsigned fences_in_walk;
  initial fences_in_walk = 0;
  always @(posedge clk) begin
    if (rst_n && redirect_valid && redirect.cause == CAUSE_SFENCE_VMA && ptw.busy) fences_in_walk++;
  end

  // a redirect taken in the cycle a fill completes
  initial redirects_on_fill = 0;
  always @(posedge clk) begin
    if (rst_n && redirect_valid && axi_rvalid && axi_rready && axi_rlast) redirects_on_fill++;
    if (rst_n && redirect_valid && commit_valid && commit.ftq_idx == redirect.ftq_idx)
      tb_fail($sformatf(
              "testbench sent a redirect and a commit record for entry %0d together", commit.ftq_idx
              ));
  end

  // An older redirect in the cycle the last beat arrives for the line of the younger redirect's
  // target. The target is compared as a physical address, so this counts in untranslated code.
  logic [AXI_ADDR_W-1:0] ar_line[1<<AXI_ID_W];
  logic [63:0] younger_target;
  int unsigned older_on_younger_fill;
  initial older_on_younger_fill = 0;
  always @(posedge clk) begin
    if (rst_n && axi_arvalid && axi_arready) ar_line[axi_arid] = axi_araddr >> 6;
    if (rst_n && redirect_valid && redirect_gap != 0 && axi_rvalid && axi_rready && axi_rlast
        && 64'(ar_line[axi_rid]) == younger_target >> 6)
      older_on_younger_fill++;
    if (rst_n && redirect_valid && redirect_younger) younger_target = redirect.target;
  end

  // forced training accesses of the btb, perceptron and indirect table that meet a redirect,
  // and those that meet one in two and in three consecutive cycles; the btb and the perceptron
  // force every queued access, so their requests stand for forced ones
  logic [2:0] force_due;
  logic [2:0] force_met_r;
  logic [2:0] force_met_twice_r;
  longint unsigned forced_redirects;
  longint unsigned forced_b2b_redirects;
  longint unsigned forced_b2b2b_redirects;
  longint unsigned forced_b2b_by_unit[3];
  initial begin
    forced_redirects = 0;
    forced_b2b_redirects = 0;
    forced_b2b2b_redirects = 0;
    foreach (forced_b2b_by_unit[k]) forced_b2b_by_unit[k] = 0;
  end
`ifdef KNP_NETLIST
  assign force_due = '0;
`else
  assign force_due = {
    dut.u_btb.u_train.o_req, dut.u_perc.train_req, dut.u_ind.u_table.u_force.force_due
  };
`endif
  always @(posedge clk) begin
    if (!rst_n) begin
      force_met_r <= '0;
      force_met_twice_r <= '0;
    end else begin
      force_met_r <= force_due & {3{redirect_valid}};
      force_met_twice_r <= force_due & force_met_r & {3{redirect_valid}};
      if (redirect_valid && force_due != '0) forced_redirects++;
      if (redirect_valid && (force_due & force_met_r) != '0) forced_b2b_redirects++;
      if (redirect_valid && (force_due & force_met_twice_r) != '0) forced_b2b2b_redirects++;
      for (int k = 0; k < 3; k++)
      if (redirect_valid && force_due[k] && force_met_r[k]) forced_b2b_by_unit[k]++;
    end
  end

  // end of run
  always @(posedge clk) begin
    // the final counter reads of the apb master come after the trace
    if (rst_n && done && (apb_done || !apb.final_read)) begin
      $display(
          "cycles %0d, axi bursts %0d (%0d errors, at most %0d outstanding, %0d interleaved beats, %0d lines requested again while in flight, %0d after their fill), walks %0d",
          cycle, l2.bursts_accepted, l2.error_bursts, l2.max_outstanding, l2.interleaved_beats,
          l2.refetched_lines, l2.repeated_lines, ptw.walks);
      if (reset_at != 0 && resets_done == 0) tb_fail("the run ended before the reset");
      covers_met = 1'b1;
      covers_met &= cover_point("walks", ptw.walks, "min_walks");
      covers_met &= cover_point("walks to a 4 KiB leaf", ptw.leaf_walks[PAGE_4K], "min_walks_4k");
      covers_met &= cover_point("walks to a 2 MiB leaf", ptw.leaf_walks[PAGE_2M], "min_walks_2m");
      covers_met &= cover_point("walks to a 1 GiB leaf", ptw.leaf_walks[PAGE_1G], "min_walks_1g");
      covers_met &= cover_point(
          "walks to a 512 GiB leaf", ptw.leaf_walks[PAGE_512G], "min_walks_512g"
      );
      covers_met &= cover_point("walks that fault", ptw.fault_walks, "min_fault_walks");
      covers_met &= cover_point("sfence.vma during a walk", fences_in_walk, "min_fences_in_walk");
      covers_met &= cover_point("predictor flushes", apb.pred_flushes, "min_pred_flushes");
      covers_met &= cover_point("axi error bursts", l2.error_bursts, "min_axi_errors");
      $display("sfence.vma during a walk: %0d", fences_in_walk);
      $display("redirects in the cycle of a last beat: %0d, first arvalid in cycle %0d after reset",
               redirects_on_fill, l2.first_ar_cycle);
      covers_met &= cover_point(
          "redirects in the cycle of a last beat", redirects_on_fill, "min_redirects_on_fill"
      );
      $display(
          "older redirects in the cycle of the last beat for the younger redirect's target: %0d",
          older_on_younger_fill);
      covers_met &= cover_point(
          "older redirects in the cycle of the last beat for the younger redirect's target",
          older_on_younger_fill,
          "min_ooo_on_fill"
      );
      if (l2.stream_beats > 1)
        $display(
            "FIGURE stream_r_beats_per_cycle %.3f -",
            real'(l2.stream_beats - 1) / real'(l2.stream_last - l2.stream_first)
        );
      $display(
          "forced training accesses meeting a redirect: %0d, in two consecutive cycles: %0d, in three: %0d",
          forced_redirects, forced_b2b_redirects, forced_b2b2b_redirects);
      $display(
          "forced training accesses meeting redirects in two consecutive cycles: btb %0d, perceptron %0d, indirect table %0d",
          forced_b2b_by_unit[2], forced_b2b_by_unit[1], forced_b2b_by_unit[0]);
      covers_met &= cover_point(
          "forced training accesses meeting a redirect", forced_redirects, "min_forced_redirects"
      );
      covers_met &= cover_point(
          "forced training accesses meeting redirects in two consecutive cycles",
          forced_b2b_redirects,
          "min_forced_b2b_redirects"
      );
      covers_met &= cover_point(
          "forced btb training accesses meeting redirects in two consecutive cycles",
          forced_b2b_by_unit[2],
          "min_forced_b2b_btb"
      );
      covers_met &= cover_point(
          "forced perceptron training accesses meeting redirects in two consecutive cycles",
          forced_b2b_by_unit[1],
          "min_forced_b2b_perc"
      );
      covers_met &= cover_point(
          "forced indirect training accesses meeting redirects in two consecutive cycles",
          forced_b2b_by_unit[0],
          "min_forced_b2b_ind"
      );
      covers_met &= cover_point(
          "forced training accesses meeting redirects in three consecutive cycles",
          forced_b2b2b_redirects,
          "min_forced_b2b2b_redirects"
      );
      covers_met &= cover_point(
          "lines requested again after their fill", l2.repeated_lines, "min_repeated_lines"
      );
      covers_met &= cover_point(
          "lines requested again while in flight", l2.refetched_lines, "min_refetched_lines"
      );
`ifndef KNP_NETLIST
      dir_src.report();
      if (events.misp_cond_l0 + events.misp_cond_bim + events.misp_cond_perc +
          events.misp_cond_none != events.misp_cond) begin
        $display(
            "FAIL the source model split %0d conditional mispredicts, the back end sent %0d",
            events.misp_cond_l0 + events.misp_cond_bim + events.misp_cond_perc + events.misp_cond_none,
            events.misp_cond);
        covers_met = 1'b0;
      end
`endif
      covers_met &= cover_point(
          "conditional mispredicts decided by the L0", events.misp_cond_l0, "min_misp_l0"
      );
      covers_met &= cover_point(
          "conditional mispredicts decided by the bimodal hint",
          events.misp_cond_bim,
          "min_misp_bim"
      );
      covers_met &= cover_point(
          "conditional mispredicts decided by the perceptron",
          events.misp_cond_perc,
          "min_misp_perc"
      );
      covers_met &= cover_point(
          "conditional mispredicts of unlisted branches", events.misp_cond_none, "min_misp_none"
      );
      if (!apb_done) begin
        $display("FAIL the register sequence did not finish");
        covers_met = 1'b0;
      end
`ifndef KNP_NETLIST
      if (!uc_model.report()) covers_met = 1'b0;
      if (!stall_report()) covers_met = 1'b0;
      if (!s3_monitor.report()) covers_met = 1'b0;
`endif
      if (!figures.report()) covers_met = 1'b0;
      if (!l2.miss_report()) covers_met = 1'b0;
      if (backend.report() && covers_met) $display("PASS");
      else $display("FAIL");
      $finish;
    end
    if (cycle > max_cycles) tb_fail($sformatf("cycle limit %0d reached", max_cycles));
  end

endmodule
