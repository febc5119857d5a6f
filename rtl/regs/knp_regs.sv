module knp_regs
  import knp_pkg::*;
#(
    parameter int unsigned COUNTER_LOW_W = 32,
    parameter int unsigned COUNTER_HIGH_W = 32,
    localparam int unsigned CTRL_W = 7,
    localparam int unsigned THETA_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // apb
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // control
    output logic [ CTRL_W-1:0] o_ctrl,
    output logic               o_flush_uc,
    output logic               o_flush_ic,
    output logic               o_flush_pred,
    input  logic               i_flush_pred_busy,
    output logic [THETA_W-1:0] o_theta,

    // events
    input logic                          i_uop_fire,
    input logic          [OUT_WIDTH-1:0] i_uop_lane_valid,
    input logic          [OUT_WIDTH-1:0] i_uop_src_uc,
    input logic                          i_redirect_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the cause and the cfi type are counted
    input knp_redirect_t                 i_redirect,
    /* verilator lint_on UNUSEDSIGNAL */
    input knp_dir_src_e                  i_redirect_src,
    input logic                          i_ic_miss,
    input logic                          i_uc_miss,
    input logic                          i_itlb_miss,
    input logic                          i_pf_issued,
    input logic          [          1:0] i_pf_used,
    input logic                          i_btb_train_drop,
    input logic                          i_perc_train_drop,
    input logic                          i_ind_train_drop
);

  // register map
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_FLUSH = 'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_THETA = 'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_EVCTL = 'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNTERS = 'h100;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4B4E_5001;
  localparam logic [CTRL_W-1:0] CTRL_RESET = 7'h7F;
  localparam logic [THETA_W-1:0] THETA_RESET = 8'h0C;

  // register fields
  localparam int unsigned FLUSH_UC = 0;
  localparam int unsigned FLUSH_IC = 1;
  localparam int unsigned FLUSH_PRED = 2;
  localparam int unsigned EVCTL_CLEAR = 0;
  localparam int unsigned EVCTL_FREEZE = 1;

  // counters
  localparam int unsigned COUNTERS = 19;
  localparam int unsigned COUNTER_BYTES = 8;
  localparam int unsigned INDEX_W = $clog2(COUNTERS);
  localparam int unsigned INC_W = $clog2(OUT_WIDTH + 1);

  typedef enum logic [INDEX_W-1:0] {
    EV_CYCLES,
    EV_UOPS_UC,
    EV_UOPS_DEC,
    EV_MISP_COND,
    EV_MISP_IND,
    EV_MISP_RET,
    EV_MISP_OTHER,
    EV_IC_MISS,
    EV_UC_MISS,
    EV_ITLB_MISS,
    EV_PF_ISSUED,
    EV_PF_USED,
    EV_MISP_COND_L0,
    EV_MISP_COND_BIM,
    EV_MISP_COND_PERC,
    EV_MISP_COND_NONE,
    EV_DROP_BTB,
    EV_DROP_PERC,
    EV_DROP_IND
  } event_e;

  typedef logic [INC_W-1:0] inc_t;
  typedef logic [COUNTER_LOW_W-1:0] low_t;
  typedef logic [COUNTER_HIGH_W-1:0] high_t;

  // apb decode
  logic                   access;
  logic                   read;
  logic                   write;
  logic  [APB_ADDR_W-1:0] counter_offset;
  logic                   counter_hit;
  logic  [   INDEX_W-1:0] counter_index;
  logic                   counter_high;
  logic                   mapped;
  logic                   writable;
  logic  [APB_DATA_W-1:0] read_data;

  // control registers
  logic  [    CTRL_W-1:0] ctrl_r;
  logic  [    CTRL_W-1:0] ctrl_nxt;
  logic  [   THETA_W-1:0] theta_r;
  logic  [   THETA_W-1:0] theta_nxt;
  logic                   freeze_r;
  logic                   freeze_nxt;
  logic                   flush_uc_r;
  logic                   flush_uc_nxt;
  logic                   flush_ic_r;
  logic                   flush_ic_nxt;
  logic                   flush_pred_r;
  logic                   flush_pred_nxt;
  logic                   clear;

  // events and counters
  inc_t                   uops_uc;
  inc_t                   uops_dec;
  logic                   mispredict;
  inc_t                   event_count     [COUNTERS];
  inc_t                   inc_r           [COUNTERS];
  inc_t                   inc_nxt         [COUNTERS];
  low_t                   low_r           [COUNTERS];
  low_t                   low_nxt         [COUNTERS];
  high_t                  high_r          [COUNTERS];
  high_t                  high_nxt        [COUNTERS];
  logic  [  COUNTERS-1:0] carry_r;
  logic  [  COUNTERS-1:0] carry_nxt;

  // counter read and shadow
  low_t                   select_low;
  high_t                  select_high;
  logic                   select_carry;
  high_t                  select_high_now;
  logic  [APB_DATA_W-1:0] shadow_r;
  logic  [APB_DATA_W-1:0] shadow_nxt;

  // apb decode
  assign access = i_rst_n && i_psel && i_penable;
  assign read = access && !i_pwrite;
  assign write = access && i_pwrite;
  assign counter_offset = i_paddr - ADDR_COUNTERS;
  assign counter_hit = (i_paddr[1:0] == 2'b00) && (32'(counter_offset) < COUNTERS * COUNTER_BYTES);
  assign counter_index = counter_offset[3+:INDEX_W];
  assign counter_high = counter_offset[2];

  always_comb begin
    mapped   = counter_hit;
    writable = 1'b0;
    unique case (i_paddr)
      ADDR_ID: mapped = 1'b1;
      ADDR_CTRL, ADDR_FLUSH, ADDR_THETA, ADDR_EVCTL: begin
        mapped   = 1'b1;
        writable = 1'b1;
      end
      default: ;
    endcase
  end

  // control writes
  always_comb begin
    ctrl_nxt = ctrl_r;
    theta_nxt = theta_r;
    freeze_nxt = freeze_r;
    flush_uc_nxt = 1'b0;
    flush_ic_nxt = 1'b0;
    flush_pred_nxt = 1'b0;
    clear = 1'b0;
    if (write) begin
      unique case (i_paddr)
        ADDR_CTRL:  ctrl_nxt = i_pwdata[CTRL_W-1:0];
        ADDR_THETA: theta_nxt = i_pwdata[THETA_W-1:0];
        ADDR_FLUSH: begin
          flush_uc_nxt   = i_pwdata[FLUSH_UC];
          flush_ic_nxt   = i_pwdata[FLUSH_IC];
          flush_pred_nxt = i_pwdata[FLUSH_PRED];
        end
        ADDR_EVCTL: begin
          clear      = i_pwdata[EVCTL_CLEAR];
          freeze_nxt = i_pwdata[EVCTL_FREEZE];
        end
        default:    ;
      endcase
    end
  end

  // event classification
  always_comb begin
    uops_uc  = '0;
    uops_dec = '0;
    for (int lane = 0; lane < OUT_WIDTH; lane++) begin
      uops_uc += inc_t'(i_uop_lane_valid[lane] && i_uop_src_uc[lane]);
      uops_dec += inc_t'(i_uop_lane_valid[lane] && !i_uop_src_uc[lane]);
    end
    mispredict = i_redirect_valid && (i_redirect.cause == CAUSE_MISPREDICT);

    for (int c = 0; c < COUNTERS; c++) event_count[c] = '0;
    event_count[EV_CYCLES]   = inc_t'(1);
    event_count[EV_UOPS_UC]  = i_uop_fire ? uops_uc : '0;
    event_count[EV_UOPS_DEC] = i_uop_fire ? uops_dec : '0;
    if (mispredict) begin
      unique case (i_redirect.cfi)
        CFI_BRANCH: begin
          event_count[EV_MISP_COND] = inc_t'(1);
          unique case (i_redirect_src)
            DIR_L0:   event_count[EV_MISP_COND_L0] = inc_t'(1);
            DIR_BIM:  event_count[EV_MISP_COND_BIM] = inc_t'(1);
            DIR_PERC: event_count[EV_MISP_COND_PERC] = inc_t'(1);
            default:  event_count[EV_MISP_COND_NONE] = inc_t'(1);
          endcase
        end
        CFI_JUMP_IND, CFI_CALL_IND: event_count[EV_MISP_IND] = inc_t'(1);
        CFI_RET: event_count[EV_MISP_RET] = inc_t'(1);
        default: event_count[EV_MISP_OTHER] = inc_t'(1);
      endcase
    end
    event_count[EV_IC_MISS]   = inc_t'(i_ic_miss);
    event_count[EV_UC_MISS]   = inc_t'(i_uc_miss);
    event_count[EV_ITLB_MISS] = inc_t'(i_itlb_miss);
    event_count[EV_PF_ISSUED] = inc_t'(i_pf_issued);
    event_count[EV_PF_USED]   = inc_t'(i_pf_used);
    event_count[EV_DROP_BTB]  = inc_t'(i_btb_train_drop);
    event_count[EV_DROP_PERC] = inc_t'(i_perc_train_drop);
    event_count[EV_DROP_IND]  = inc_t'(i_ind_train_drop);
  end

  // counter update
  // events are registered ahead of the add, and the high half takes the carry
  // of the low half one cycle later, so no cycle holds an add wider than a half
  always_comb begin
    for (int c = 0; c < COUNTERS; c++) begin
      inc_nxt[c] = (clear || freeze_r) ? '0 : event_count[c];
      {carry_nxt[c], low_nxt[c]} = {1'b0, low_r[c]} + (COUNTER_LOW_W + 1)'(inc_r[c]);
      high_nxt[c] = high_r[c] + high_t'(carry_r[c]);
      if (clear) begin
        carry_nxt[c] = 1'b0;
        low_nxt[c]   = '0;
        high_nxt[c]  = '0;
      end
    end
  end

  // counter read
  always_comb begin
    select_low   = '0;
    select_high  = '0;
    select_carry = 1'b0;
    for (int c = 0; c < COUNTERS; c++) begin
      if (counter_index == INDEX_W'(c)) begin
        select_low   = low_r[c];
        select_high  = high_r[c];
        select_carry = carry_r[c];
      end
    end
  end

  // shadow capture
  // a carry still on its way to the high half is added here, so the shadow
  // matches the low half read in the same access
  assign select_high_now = select_high + high_t'(select_carry);
  assign shadow_nxt = (read && counter_hit && !counter_high) ? APB_DATA_W'(select_high_now) :
      shadow_r;

  always_comb begin
    read_data = '0;
    if (counter_hit) begin
      read_data = counter_high ? shadow_r : APB_DATA_W'(select_low);
    end else begin
      unique case (i_paddr)
        ADDR_ID: read_data = ID_VALUE;
        ADDR_CTRL: read_data = APB_DATA_W'(ctrl_r);
        ADDR_FLUSH: read_data[FLUSH_PRED] = i_flush_pred_busy;
        ADDR_THETA: read_data = APB_DATA_W'(theta_r);
        ADDR_EVCTL: read_data[EVCTL_FREEZE] = freeze_r;
        default: ;
      endcase
    end
  end

  // apb response
  assign o_pready  = i_rst_n;
  assign o_pslverr = access && (!mapped || (i_pwrite && !writable));
  assign o_prdata  = read ? read_data : '0;

  // registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r       <= CTRL_RESET;
      theta_r      <= THETA_RESET;
      freeze_r     <= 1'b0;
      flush_uc_r   <= 1'b0;
      flush_ic_r   <= 1'b0;
      flush_pred_r <= 1'b0;
      shadow_r     <= '0;
      carry_r      <= '0;
      for (int c = 0; c < COUNTERS; c++) begin
        inc_r[c]  <= '0;
        low_r[c]  <= '0;
        high_r[c] <= '0;
      end
    end else begin
      ctrl_r       <= ctrl_nxt;
      theta_r      <= theta_nxt;
      freeze_r     <= freeze_nxt;
      flush_uc_r   <= flush_uc_nxt;
      flush_ic_r   <= flush_ic_nxt;
      flush_pred_r <= flush_pred_nxt;
      shadow_r     <= shadow_nxt;
      carry_r      <= carry_nxt;
      for (int c = 0; c < COUNTERS; c++) begin
        inc_r[c]  <= inc_nxt[c];
        low_r[c]  <= low_nxt[c];
        high_r[c] <= high_nxt[c];
      end
    end
  end

  assign o_ctrl = ctrl_r;
  assign o_theta = theta_r;
  assign o_flush_uc = flush_uc_r;
  assign o_flush_ic = flush_ic_r;
  assign o_flush_pred = flush_pred_r;

  // parameter checks
  if (COUNTER_LOW_W > APB_DATA_W || COUNTER_HIGH_W > APB_DATA_W) begin : g_bad_width
    $error("a counter half must fit in one register word");
  end
  if (COUNTER_LOW_W < INC_W) begin : g_bad_low_width
    $error("the low half must hold more than one cycle of events");
  end

`ifndef FORMAL
  logic                           setup_or_wait;
  logic [APB_ADDR_W+APB_DATA_W:0] request;

  assign setup_or_wait = i_psel && (!i_penable || !o_pready);
  assign request = {i_paddr, i_pwrite, i_pwrite ? i_pwdata : '0};

  // an access phase follows a setup phase or a waited access phase
  a_apb_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |-> $past(setup_or_wait));

  a_apb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |-> $stable(request));

  a_error_in_access :
  assert property (@(posedge i_clk) o_pslverr |-> (i_psel && i_penable && o_pready));

  a_flush_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_flush_uc || o_flush_ic || o_flush_pred) |=> !(o_flush_uc || o_flush_ic || o_flush_pred));

  // the predictor must show its sweep from the cycle after the request, or a
  // read of FLUSH right after the write would return 0
  a_pred_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush_pred |=> i_flush_pred_busy);
`endif

endmodule
