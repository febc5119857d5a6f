module tb_regs;
  import knp_pkg::*;

  localparam int unsigned DUTS = 3;
  localparam int unsigned COUNTERS = 19;
  localparam int unsigned CYCLE_LIMIT = 400000;
  localparam int unsigned RANDOM_CYCLES = 150000;
  localparam int unsigned LONG_CYCLES = 40000;
  localparam int unsigned DENSE_CYCLES = 20000;

  // counter halves of each instance: the shipped one, then two small ones
  localparam int unsigned FULL_LOW_W = 32;
  localparam int unsigned FULL_HIGH_W = 32;
  localparam int unsigned NARROW_LOW_W = 4;
  localparam int unsigned NARROW_HIGH_W = 6;
  localparam int unsigned MEDIUM_LOW_W = 7;
  localparam int unsigned MEDIUM_HIGH_W = 9;

  // register map
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_FLUSH = 'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_THETA = 'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_EVCTL = 'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNTERS = 'h100;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4B4E_5001;
  localparam logic [6:0] CTRL_RESET = 7'h7F;
  localparam logic [7:0] THETA_RESET = 8'h0C;

  // counter order in the map
  localparam int CYCLES = 0;
  localparam int UOPS_UC = 1;
  localparam int UOPS_DEC = 2;
  localparam int MISP_COND = 3;
  localparam int MISP_IND = 4;
  localparam int MISP_RET = 5;
  localparam int MISP_OTHER = 6;
  localparam int IC_MISS = 7;
  localparam int UC_MISS = 8;
  localparam int ITLB_MISS = 9;
  localparam int PF_ISSUED = 10;
  localparam int PF_USED = 11;
  localparam int MISP_COND_L0 = 12;
  localparam int MISP_COND_BIM = 13;
  localparam int MISP_COND_PERC = 14;
  localparam int MISP_COND_NONE = 15;
  localparam int DROP_BTB = 16;
  localparam int DROP_PERC = 17;
  localparam int DROP_IND = 18;

  typedef enum {
    KIND_ID,
    KIND_CTRL,
    KIND_FLUSH,
    KIND_THETA,
    KIND_EVCTL,
    KIND_COUNTER,
    KIND_NONE
  } kind_e;

  typedef enum {
    PHASE_IDLE,
    PHASE_SETUP,
    PHASE_ACCESS
  } phase_e;

  typedef struct {
    logic [APB_ADDR_W-1:0] addr;
    logic                  write;
    logic [APB_DATA_W-1:0] data;
  } transfer_t;

  int unsigned low_width[DUTS] = '{FULL_LOW_W, NARROW_LOW_W, MEDIUM_LOW_W};
  int unsigned high_width[DUTS] = '{FULL_HIGH_W, NARROW_HIGH_W, MEDIUM_HIGH_W};

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  // dut ports
  logic                           psel;
  logic                           penable;
  logic                           pwrite;
  logic          [APB_ADDR_W-1:0] paddr;
  logic          [APB_DATA_W-1:0] pwdata;
  logic          [APB_DATA_W-1:0] prdata         [DUTS];
  logic          [      DUTS-1:0] pready;
  logic          [      DUTS-1:0] pslverr;
  logic          [           6:0] ctrl           [DUTS];
  logic          [      DUTS-1:0] flush_uc;
  logic          [      DUTS-1:0] flush_ic;
  logic          [      DUTS-1:0] flush_pred;
  logic                           pred_busy;
  logic          [           7:0] theta          [DUTS];
  logic                           uop_fire;
  logic          [ OUT_WIDTH-1:0] lane_valid;
  logic          [ OUT_WIDTH-1:0] src_uc;
  logic                           redirect_valid;
  knp_redirect_t                  redirect;
  knp_dir_src_e                   redirect_src;
  logic                           ic_miss;
  logic                           uc_miss;
  logic                           itlb_miss;
  logic                           pf_issued;
  logic          [           1:0] pf_used;
  logic                           drop_btb;
  logic                           drop_perc;
  logic                           drop_ind;

  knp_regs #(
      .COUNTER_LOW_W (FULL_LOW_W),
      .COUNTER_HIGH_W(FULL_HIGH_W)
  ) u_full (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_psel           (psel),
      .i_penable        (penable),
      .i_pwrite         (pwrite),
      .i_paddr          (paddr),
      .i_pwdata         (pwdata),
      .o_prdata         (prdata[0]),
      .o_pready         (pready[0]),
      .o_pslverr        (pslverr[0]),
      .o_ctrl           (ctrl[0]),
      .o_flush_uc       (flush_uc[0]),
      .o_flush_ic       (flush_ic[0]),
      .o_flush_pred     (flush_pred[0]),
      .i_flush_pred_busy(pred_busy),
      .o_theta          (theta[0]),
      .i_uop_fire       (uop_fire),
      .i_uop_lane_valid (lane_valid),
      .i_uop_src_uc     (src_uc),
      .i_redirect_valid (redirect_valid),
      .i_redirect       (redirect),
      .i_redirect_src   (redirect_src),
      .i_ic_miss        (ic_miss),
      .i_uc_miss        (uc_miss),
      .i_itlb_miss      (itlb_miss),
      .i_pf_issued      (pf_issued),
      .i_pf_used        (pf_used),
      .i_btb_train_drop (drop_btb),
      .i_perc_train_drop(drop_perc),
      .i_ind_train_drop (drop_ind)
  );

  knp_regs #(
      .COUNTER_LOW_W (NARROW_LOW_W),
      .COUNTER_HIGH_W(NARROW_HIGH_W)
  ) u_narrow (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_psel           (psel),
      .i_penable        (penable),
      .i_pwrite         (pwrite),
      .i_paddr          (paddr),
      .i_pwdata         (pwdata),
      .o_prdata         (prdata[1]),
      .o_pready         (pready[1]),
      .o_pslverr        (pslverr[1]),
      .o_ctrl           (ctrl[1]),
      .o_flush_uc       (flush_uc[1]),
      .o_flush_ic       (flush_ic[1]),
      .o_flush_pred     (flush_pred[1]),
      .i_flush_pred_busy(pred_busy),
      .o_theta          (theta[1]),
      .i_uop_fire       (uop_fire),
      .i_uop_lane_valid (lane_valid),
      .i_uop_src_uc     (src_uc),
      .i_redirect_valid (redirect_valid),
      .i_redirect       (redirect),
      .i_redirect_src   (redirect_src),
      .i_ic_miss        (ic_miss),
      .i_uc_miss        (uc_miss),
      .i_itlb_miss      (itlb_miss),
      .i_pf_issued      (pf_issued),
      .i_pf_used        (pf_used),
      .i_btb_train_drop (drop_btb),
      .i_perc_train_drop(drop_perc),
      .i_ind_train_drop (drop_ind)
  );

  knp_regs #(
      .COUNTER_LOW_W (MEDIUM_LOW_W),
      .COUNTER_HIGH_W(MEDIUM_HIGH_W)
  ) u_medium (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_psel           (psel),
      .i_penable        (penable),
      .i_pwrite         (pwrite),
      .i_paddr          (paddr),
      .i_pwdata         (pwdata),
      .o_prdata         (prdata[2]),
      .o_pready         (pready[2]),
      .o_pslverr        (pslverr[2]),
      .o_ctrl           (ctrl[2]),
      .o_flush_uc       (flush_uc[2]),
      .o_flush_ic       (flush_ic[2]),
      .o_flush_pred     (flush_pred[2]),
      .i_flush_pred_busy(pred_busy),
      .o_theta          (theta[2]),
      .i_uop_fire       (uop_fire),
      .i_uop_lane_valid (lane_valid),
      .i_uop_src_uc     (src_uc),
      .i_redirect_valid (redirect_valid),
      .i_redirect       (redirect),
      .i_redirect_src   (redirect_src),
      .i_ic_miss        (ic_miss),
      .i_uc_miss        (uc_miss),
      .i_itlb_miss      (itlb_miss),
      .i_pf_issued      (pf_issued),
      .i_pf_used        (pf_used),
      .i_btb_train_drop (drop_btb),
      .i_perc_train_drop(drop_perc),
      .i_ind_train_drop (drop_ind)
  );

  // reference model
  bit        [ 6:0] model_ctrl;
  bit        [ 7:0] model_theta;
  bit               model_freeze;
  bit               model_flush_uc;
  bit               model_flush_ic;
  bit               model_flush_pred;
  bit        [63:0] model_count           [   COUNTERS];
  bit        [63:0] model_sampled         [   COUNTERS];
  bit        [63:0] model_shadow;
  bit               model_known;

  // apb master
  phase_e           phase;
  transfer_t        current;
  transfer_t        directed              [          $];
  int               last_low_index;
  int               pair_index;
  bit               hold_in_reset;

  // stimulus knobs
  int               p_start;
  int               p_write;
  int               p_clear;
  int               p_fire;
  int               p_redirect;
  int               p_miss;
  int               p_reset;
  bit               dense;
  bit               allow_evctl;

  // predictor sweep model
  int               busy_left;

  // bookkeeping
  longint           cycle;
  int               errors;
  int               reset_left;
  bit               first_after_reset;
  bit        [63:0] previous_count        [   COUNTERS];
  int               cnt_read              [KIND_NONE+1];
  int               cnt_write             [KIND_NONE+1];
  int               cnt_unaligned;
  int               cnt_read_only;
  int               cnt_pair;
  int               cnt_foreign_high;
  int               cnt_clear;
  int               cnt_frozen_events;
  int               cnt_reset_in_transfer;
  int               cnt_held_access;
  int               cnt_setup_after_reset;
  int               cnt_flush_pulse       [          3];
  int               cnt_busy_read;
  int               cnt_carry_read;
  int               cnt_wrap              [       DUTS];
  int               cnt_misp              [          4];
  int               cnt_misp_src          [          4];
  int               cnt_nonzero_high;

  task automatic fail(string what);
    $display("FAIL cycle %0d: %s", cycle, what);
    errors++;
    if (errors > 10) $fatal(1, "FAIL too many errors");
  endtask

  // watchdog
  always @(posedge clk) begin
    if (cycle > CYCLE_LIMIT) $fatal(1, "FAIL watchdog: cycle limit %0d", CYCLE_LIMIT);
  end

  function automatic kind_e decode(logic [APB_ADDR_W-1:0] addr);
    if (addr[1:0] != 2'b00) return KIND_NONE;
    case (addr)
      ADDR_ID: return KIND_ID;
      ADDR_CTRL: return KIND_CTRL;
      ADDR_FLUSH: return KIND_FLUSH;
      ADDR_THETA: return KIND_THETA;
      ADDR_EVCTL: return KIND_EVCTL;
      default: ;
    endcase
    if (addr >= ADDR_COUNTERS && addr < ADDR_COUNTERS + APB_ADDR_W'(8 * COUNTERS))
      return KIND_COUNTER;
    return KIND_NONE;
  endfunction

  function automatic int counter_of(logic [APB_ADDR_W-1:0] addr);
    return int'(addr - ADDR_COUNTERS) / 8;
  endfunction

  function automatic bit [63:0] field(bit [63:0] value, int unsigned lsb, int unsigned width);
    return (value >> lsb) & ((64'd1 << width) - 1);
  endfunction

  // events of the current cycle, by counter
  function automatic void current_events(output bit [63:0] events[COUNTERS]);
    foreach (events[c]) events[c] = '0;
    events[CYCLES] = 1;
    if (uop_fire) begin
      for (int lane = 0; lane < OUT_WIDTH; lane++) begin
        if (lane_valid[lane] && src_uc[lane]) events[UOPS_UC]++;
        if (lane_valid[lane] && !src_uc[lane]) events[UOPS_DEC]++;
      end
    end
    if (redirect_valid && redirect.cause == CAUSE_MISPREDICT) begin
      if (redirect.cfi == CFI_BRANCH) begin
        events[MISP_COND] = 1;
        case (redirect_src)
          DIR_L0:   events[MISP_COND_L0] = 1;
          DIR_BIM:  events[MISP_COND_BIM] = 1;
          DIR_PERC: events[MISP_COND_PERC] = 1;
          default:  events[MISP_COND_NONE] = 1;
        endcase
      end else if (redirect.cfi == CFI_JUMP_IND || redirect.cfi == CFI_CALL_IND)
        events[MISP_IND] = 1;
      else if (redirect.cfi == CFI_RET) events[MISP_RET] = 1;
      else events[MISP_OTHER] = 1;
    end
    events[IC_MISS]   = 64'(ic_miss);
    events[UC_MISS]   = 64'(uc_miss);
    events[ITLB_MISS] = 64'(itlb_miss);
    events[PF_ISSUED] = 64'(pf_issued);
    events[PF_USED]   = 64'(pf_used);
    events[DROP_BTB]  = 64'(drop_btb);
    events[DROP_PERC] = 64'(drop_perc);
    events[DROP_IND]  = 64'(drop_ind);
  endfunction

  function automatic logic [APB_DATA_W-1:0] expected_read(int dut);
    kind_e kind = decode(paddr);
    case (kind)
      KIND_ID: return ID_VALUE;
      KIND_CTRL: return APB_DATA_W'(model_ctrl);
      KIND_FLUSH: return {29'd0, pred_busy, 2'd0};
      KIND_THETA: return APB_DATA_W'(model_theta);
      KIND_EVCTL: return {30'd0, model_freeze, 1'b0};
      KIND_COUNTER: begin
        if (paddr[2]) return APB_DATA_W'(field(model_shadow, low_width[dut], high_width[dut]));
        return APB_DATA_W'(field(model_count[counter_of(paddr)], 0, low_width[dut]));
      end
      default: return '0;
    endcase
  endfunction

  // outputs of the current cycle against the model
  task automatic check_outputs();
    bit access = rst_n && psel && penable;
    kind_e kind = decode(paddr);
    bit error = (kind == KIND_NONE) || (pwrite && (kind == KIND_ID || kind == KIND_COUNTER));
    for (int dut = 0; dut < DUTS; dut++) begin
      if (pready[dut] !== rst_n)
        fail($sformatf("dut %0d pready %b in reset %b", dut, pready[dut], !rst_n));
      if (!model_known) continue;
      if (ctrl[dut] !== model_ctrl)
        fail($sformatf("dut %0d ctrl %h, model %h", dut, ctrl[dut], model_ctrl));
      if (theta[dut] !== model_theta)
        fail($sformatf("dut %0d theta %h, model %h", dut, theta[dut], model_theta));
      if ({flush_uc[dut], flush_ic[dut], flush_pred[dut]} !== {model_flush_uc, model_flush_ic, model_flush_pred})
        fail($sformatf(
             "dut %0d flush pulses %b%b%b, model %b%b%b",
             dut,
             flush_uc[dut],
             flush_ic[dut],
             flush_pred[dut],
             model_flush_uc,
             model_flush_ic,
             model_flush_pred
             ));
      if (pslverr[dut] !== (access && error))
        fail($sformatf(
             "dut %0d pslverr %b at %h write %b, model %b",
             dut,
             pslverr[dut],
             paddr,
             pwrite,
             access && error
             ));
      if (access && !pwrite && prdata[dut] !== expected_read(dut))
        fail($sformatf(
             "dut %0d read %h returned %h, model %h", dut, paddr, prdata[dut], expected_read(dut)));
    end
  endtask

  task automatic model_reset();
    model_ctrl = CTRL_RESET;
    model_theta = THETA_RESET;
    model_freeze = 1'b0;
    model_flush_uc = 1'b0;
    model_flush_ic = 1'b0;
    model_flush_pred = 1'b0;
    model_shadow = '0;
    foreach (model_count[c]) begin
      model_count[c]   = '0;
      model_sampled[c] = '0;
    end
    model_known = 1'b1;
  endtask

  // the clock edge that ends the current cycle
  task automatic model_edge();
    bit [63:0] events[COUNTERS];
    bit access = psel && penable;
    bit read = access && !pwrite;
    bit write = access && pwrite;
    kind_e kind = decode(paddr);
    bit clear;
    bit pulse_pred = model_flush_pred;

    // predictor sweep: after reset, and from the cycle after a flush request
    if (!rst_n) busy_left = $urandom_range(300);
    else if (pulse_pred) busy_left = 1 + $urandom_range(40);
    else if (busy_left > 0) busy_left--;

    if (!rst_n) begin
      model_reset();
      return;
    end

    current_events(events);
    clear = write && kind == KIND_EVCTL && pwdata[0];
    model_flush_uc = write && kind == KIND_FLUSH && pwdata[0];
    model_flush_ic = write && kind == KIND_FLUSH && pwdata[1];
    model_flush_pred = write && kind == KIND_FLUSH && pwdata[2];
    if (read && kind == KIND_COUNTER && !paddr[2]) model_shadow = model_count[counter_of(paddr)];

    foreach (model_count[c]) begin
      previous_count[c] = model_count[c];
      if (clear) begin
        model_count[c]   = '0;
        model_sampled[c] = '0;
      end else begin
        model_count[c] += model_sampled[c];
        model_sampled[c] = model_freeze ? '0 : events[c];
        if (model_freeze && events[c] != 0) cnt_frozen_events++;
        for (int dut = 1; dut < DUTS; dut++) begin
          int unsigned width = low_width[dut] + high_width[dut];
          if (field(model_count[c], 0, width) < field(previous_count[c], 0, width)) cnt_wrap[dut]++;
        end
      end
    end

    if (write && kind == KIND_CTRL) model_ctrl = pwdata[6:0];
    if (write && kind == KIND_THETA) model_theta = pwdata[7:0];
    if (write && kind == KIND_EVCTL) model_freeze = pwdata[1];
  endtask

  // coverage of the transfer in the current cycle
  task automatic note_transfer();
    kind_e kind = decode(paddr);
    if (!(rst_n && psel && penable)) return;
    if (first_after_reset) cnt_held_access++;
    if (pwrite) cnt_write[kind]++;
    else cnt_read[kind]++;
    if (paddr[1:0] != 2'b00) cnt_unaligned++;
    if (pwrite && (kind == KIND_ID || kind == KIND_COUNTER)) cnt_read_only++;
    if (pwrite && kind == KIND_EVCTL && pwdata[0]) cnt_clear++;
    if (!pwrite && kind == KIND_FLUSH && pred_busy) cnt_busy_read++;
    if (!pwrite && kind == KIND_COUNTER) begin
      int index = counter_of(paddr);
      if (paddr[2]) begin
        if (index == last_low_index) cnt_pair++;
        else cnt_foreign_high++;
        if (field(model_shadow, low_width[1], high_width[1]) != 0) cnt_nonzero_high++;
      end else begin
        last_low_index = index;
        pair_index = index;
        if ((model_count[index] >> low_width[1]) != (previous_count[index] >> low_width[1]))
          cnt_carry_read++;
      end
    end
  endtask

  function automatic logic [APB_ADDR_W-1:0] random_unmapped();
    logic [APB_ADDR_W-1:0] addr = ADDR_CTRL;
    while (decode(addr) != KIND_NONE) addr = APB_ADDR_W'($urandom) & ~APB_ADDR_W'(3);
    return addr;
  endfunction

  function automatic transfer_t random_transfer();
    transfer_t transfer;
    int choice = $urandom_range(99);
    int pick = $urandom_range(59);
    transfer.write = ($urandom_range(99) < p_write);
    transfer.data  = $urandom();
    if (pair_index >= 0 && $urandom_range(99) < 50) begin
      transfer.addr = ADDR_COUNTERS + APB_ADDR_W'(8 * pair_index + 4);
      transfer.write = 1'b0;
      pair_index = -1;
    end else if (choice < 30) begin
      case (pick % 5)
        0: transfer.addr = ADDR_ID;
        1: transfer.addr = ADDR_CTRL;
        2: transfer.addr = ADDR_FLUSH;
        3: transfer.addr = ADDR_THETA;
        default: transfer.addr = allow_evctl ? ADDR_EVCTL : ADDR_THETA;
      endcase
      if (transfer.addr == ADDR_EVCTL) begin
        transfer.data[0] = ($urandom_range(99) < p_clear);
        transfer.data[1] = ($urandom_range(3) == 0);
      end
    end else if (choice < 80) begin
      transfer.addr = ADDR_COUNTERS + APB_ADDR_W'(4 * $urandom_range(2 * COUNTERS - 1));
      if ($urandom_range(99) < 80) transfer.write = 1'b0;
    end else if (choice < 92) begin
      case (pick % 4)
        0: transfer.addr = ADDR_EVCTL + APB_ADDR_W'(4 * (1 + $urandom_range(3)));
        1: transfer.addr = ADDR_COUNTERS - APB_ADDR_W'(4 * (1 + $urandom_range(3)));
        2: transfer.addr = ADDR_COUNTERS + APB_ADDR_W'(8 * COUNTERS + 4 * $urandom_range(3));
        default: transfer.addr = random_unmapped();
      endcase
    end else begin
      transfer.addr = ($urandom_range(1) == 0) ? APB_ADDR_W'(4 * $urandom_range(4)) :
          ADDR_COUNTERS + APB_ADDR_W'(4 * $urandom_range(2 * COUNTERS - 1));
      transfer.addr += APB_ADDR_W'(1 + $urandom_range(2));
      if (!allow_evctl && decode(transfer.addr & ~APB_ADDR_W'(3)) == KIND_EVCTL)
        transfer.write = 1'b0;
    end
    return transfer;
  endfunction

  function automatic transfer_t next_transfer();
    if (directed.size() != 0) return directed.pop_front();
    return random_transfer();
  endfunction

  task automatic drive_apb();
    psel = (phase != PHASE_IDLE);
    penable = (phase == PHASE_ACCESS);
    if (phase != PHASE_IDLE) begin
      paddr  = current.addr;
      pwrite = current.write;
      pwdata = current.data;
    end else begin
      paddr  = APB_ADDR_W'($urandom);
      pwrite = 1'b0;
      pwdata = $urandom();
    end
  endtask

  // apb master step at the clock edge
  task automatic master_edge(bit reset_next);
    bit done = rst_n && psel && penable;
    bit want = (directed.size() != 0) || ($urandom_range(99) < p_start);
    if (phase == PHASE_SETUP) phase = PHASE_ACCESS;
    else if (phase == PHASE_ACCESS && !done) phase = PHASE_ACCESS;
    else if (want) begin
      phase   = PHASE_SETUP;
      current = next_transfer();
    end else phase = PHASE_IDLE;

    // the master is either reset with the block or keeps its transfer waiting
    if (reset_next && !hold_in_reset) phase = PHASE_IDLE;
    if (reset_next && hold_in_reset && phase == PHASE_IDLE) begin
      phase   = PHASE_SETUP;
      current = next_transfer();
    end
  endtask

  task automatic drive_events();
    int lanes;
    uop_fire = dense || ($urandom_range(99) < p_fire);
    lanes = dense ? OUT_WIDTH : $urandom_range(OUT_WIDTH);
    lane_valid = OUT_WIDTH'((1 << lanes) - 1);
    if ($urandom_range(19) == 0) lane_valid = OUT_WIDTH'($urandom);
    src_uc = OUT_WIDTH'($urandom);
    redirect_valid = dense || ($urandom_range(99) < p_redirect);
    redirect = '0;
    redirect.cause = knp_cause_e'(($urandom_range(2) == 0) ? $urandom_range(5) : 0);
    redirect.cfi = knp_cfi_e'($urandom_range(6));
    redirect.ftq_idx = FTQ_IDX_W'($urandom);
    redirect_src = knp_dir_src_e'($urandom_range(3));
    redirect.target = {$urandom(), $urandom()};
    ic_miss = dense || ($urandom_range(99) < p_miss);
    uc_miss = dense || ($urandom_range(99) < p_miss);
    itlb_miss = dense || ($urandom_range(99) < p_miss);
    pf_issued = dense || ($urandom_range(99) < p_miss);
    pf_used = dense ? 2'd3 : 2'($urandom_range(3));
    drop_btb = dense || ($urandom_range(99) < p_miss);
    drop_perc = dense || ($urandom_range(99) < p_miss);
    drop_ind = dense || ($urandom_range(99) < p_miss);
  endtask

  // one cycle: check what the current inputs give, take the edge, drive the next inputs
  task automatic step();
    bit reset_next;
    #1;
    check_outputs();
    note_transfer();
    if (rst_n && redirect_valid && redirect.cause == CAUSE_MISPREDICT) begin
      case (redirect.cfi)
        CFI_BRANCH: begin
          cnt_misp[0]++;
          cnt_misp_src[int'(redirect_src)]++;
        end
        CFI_JUMP_IND, CFI_CALL_IND: cnt_misp[1]++;
        CFI_RET: cnt_misp[2]++;
        default: cnt_misp[3]++;
      endcase
    end
    if (model_flush_uc) cnt_flush_pulse[0]++;
    if (model_flush_ic) cnt_flush_pulse[1]++;
    if (model_flush_pred) cnt_flush_pulse[2]++;

    @(posedge clk);
    model_edge();
    cycle++;

    #1;
    first_after_reset = 1'b0;
    if (reset_left > 0) begin
      reset_left--;
      reset_next = (reset_left > 0);
      first_after_reset = !reset_next;
    end else if ($urandom_range(9999) < p_reset) begin
      reset_left = 1 + $urandom_range(3);
      reset_next = 1'b1;
      hold_in_reset = $urandom_range(1);
      if (psel) cnt_reset_in_transfer++;
    end else reset_next = 1'b0;
    master_edge(reset_next);
    if (first_after_reset && phase == PHASE_SETUP && !psel) cnt_setup_after_reset++;
    if (first_after_reset && !hold_in_reset && phase == PHASE_IDLE && $urandom_range(1) == 0) begin
      phase   = PHASE_SETUP;
      current = next_transfer();
      cnt_setup_after_reset++;
    end
    rst_n = !reset_next;
    drive_apb();
    drive_events();
    pred_busy = (busy_left > 0);
  endtask

  task automatic push(logic [APB_ADDR_W-1:0] addr, logic write, logic [APB_DATA_W-1:0] data);
    transfer_t transfer;
    transfer.addr  = addr;
    transfer.write = write;
    transfer.data  = data;
    directed.push_back(transfer);
  endtask

  task automatic wait_directed();
    while (directed.size() != 0 || phase != PHASE_IDLE) step();
  endtask

  task automatic read_counters();
    for (int c = 0; c < COUNTERS; c++) begin
      push(ADDR_COUNTERS + APB_ADDR_W'(8 * c), 1'b0, '0);
      push(ADDR_COUNTERS + APB_ADDR_W'(8 * c + 4), 1'b0, '0);
    end
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    model_known = 1'b0;
    phase = PHASE_IDLE;
    last_low_index = -1;
    pair_index = -1;
    hold_in_reset = 1'b0;
    busy_left = 0;
    reset_left = 0;
    p_start = 60;
    p_write = 35;
    p_clear = 10;
    p_fire = 60;
    p_redirect = 15;
    p_miss = 10;
    p_reset = 0;
    dense = 1'b0;
    allow_evctl = 1'b1;
    foreach (previous_count[c]) previous_count[c] = '0;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pred_busy = 1'b0;
    drive_events();
    @(posedge clk);
    reset_left = 3;
    step();

    // reset values, and a high word before any low word
    p_start = 0;
    push(ADDR_COUNTERS + 4, 1'b0, '0);
    push(ADDR_ID, 1'b0, '0);
    push(ADDR_CTRL, 1'b0, '0);
    push(ADDR_FLUSH, 1'b0, '0);
    push(ADDR_THETA, 1'b0, '0);
    push(ADDR_EVCTL, 1'b0, '0);
    read_counters();
    wait_directed();

    // control writes, reserved bits, flush pulses and a read of the sweep
    push(ADDR_CTRL, 1'b1, 32'hFFFF_FF55);
    push(ADDR_CTRL, 1'b0, '0);
    push(ADDR_THETA, 1'b1, 32'hABCD_EF13);
    push(ADDR_THETA, 1'b0, '0);
    push(ADDR_FLUSH, 1'b1, 32'h7);
    push(ADDR_FLUSH, 1'b0, '0);
    push(ADDR_ID, 1'b1, '0);
    push(ADDR_COUNTERS, 1'b1, '1);
    wait_directed();
    repeat (400) step();
    push(ADDR_FLUSH, 1'b0, '0);

    // freeze, counters held, clear while frozen, then release
    push(ADDR_EVCTL, 1'b1, 32'h2);
    read_counters();
    push(ADDR_EVCTL, 1'b1, 32'h3);
    read_counters();
    push(ADDR_EVCTL, 1'b1, 32'h0);
    read_counters();
    wait_directed();

    // random traffic with resets
    p_start = 60;
    p_reset = 5;
    repeat (RANDOM_CYCLES) step();

    // every event in every cycle, reads only of counters and a rare clear
    p_reset = 0;
    p_clear = 0;
    dense   = 1'b1;
    push(ADDR_EVCTL, 1'b1, 32'h1);
    repeat (DENSE_CYCLES) step();
    dense = 1'b0;

    // long run without a clear, to wrap the small counters
    push(ADDR_EVCTL, 1'b1, 32'h0);
    wait_directed();
    allow_evctl = 1'b0;
    p_fire = 95;
    p_redirect = 60;
    p_miss = 50;
    repeat (LONG_CYCLES) step();
    read_counters();
    wait_directed();

    $display(
        "coverage: reads id %0d ctrl %0d flush %0d theta %0d evctl %0d counter %0d unmapped %0d",
        cnt_read[KIND_ID], cnt_read[KIND_CTRL], cnt_read[KIND_FLUSH], cnt_read[KIND_THETA],
        cnt_read[KIND_EVCTL], cnt_read[KIND_COUNTER], cnt_read[KIND_NONE]);
    $display(
        "coverage: writes id %0d ctrl %0d flush %0d theta %0d evctl %0d counter %0d unmapped %0d",
        cnt_write[KIND_ID], cnt_write[KIND_CTRL], cnt_write[KIND_FLUSH], cnt_write[KIND_THETA],
        cnt_write[KIND_EVCTL], cnt_write[KIND_COUNTER], cnt_write[KIND_NONE]);
    $display(
        "coverage: unaligned %0d, read-only writes %0d, low/high pairs %0d, other high reads %0d",
        cnt_unaligned, cnt_read_only, cnt_pair, cnt_foreign_high);
    $display("coverage: clears %0d, frozen events %0d, flush pulses %0d %0d %0d, busy reads %0d",
             cnt_clear, cnt_frozen_events, cnt_flush_pulse[0], cnt_flush_pulse[1],
             cnt_flush_pulse[2], cnt_busy_read);
    $display(
        "coverage: resets in a transfer %0d, accesses in the first cycle after reset %0d, setups %0d",
        cnt_reset_in_transfer, cnt_held_access, cnt_setup_after_reset);
    $display("coverage: low reads with a carry pending %0d, nonzero high reads %0d, wraps %0d %0d",
             cnt_carry_read, cnt_nonzero_high, cnt_wrap[1], cnt_wrap[2]);
    $display("coverage: mispredicts cond %0d ind %0d ret %0d other %0d", cnt_misp[0], cnt_misp[1],
             cnt_misp[2], cnt_misp[3]);
    $display("coverage: conditional mispredicts by source l0 %0d bim %0d perc %0d none %0d",
             cnt_misp_src[DIR_L0], cnt_misp_src[DIR_BIM], cnt_misp_src[DIR_PERC],
             cnt_misp_src[DIR_NONE]);
    for (int kind = 0; kind <= KIND_NONE; kind++) begin
      if (cnt_read[kind] == 0) fail($sformatf("no read of kind %0d", kind));
      if (cnt_write[kind] == 0) fail($sformatf("no write of kind %0d", kind));
    end
    if (cnt_unaligned == 0 || cnt_read_only == 0 || cnt_pair == 0 || cnt_foreign_high == 0 ||
        cnt_clear == 0 || cnt_frozen_events == 0 || cnt_busy_read == 0 || cnt_reset_in_transfer == 0 ||
        cnt_held_access == 0 || cnt_setup_after_reset == 0 || cnt_carry_read == 0 ||
        cnt_nonzero_high == 0 || cnt_wrap[1] == 0 || cnt_wrap[2] == 0)
      fail("a stimulus class was never exercised");
    foreach (cnt_flush_pulse[k]) if (cnt_flush_pulse[k] == 0) fail("a flush pulse was never seen");
    foreach (cnt_misp[k]) if (cnt_misp[k] == 0) fail("a mispredict class was never seen");
    foreach (cnt_misp_src[k])
    if (cnt_misp_src[k] == 0) fail("a conditional mispredict source was never seen");
    if (errors != 0) $fatal(1, "FAIL %0d errors", errors);
    $display("PASS regs: %0d cycles", cycle);
    $finish;
  end

endmodule
