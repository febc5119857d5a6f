module knp_tb_apb
  import knp_pkg::*;
  import knp_tb_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  longint unsigned                  i_reset_end,
    output logic                             o_psel,
    output logic                             o_penable,
    output logic                             o_pwrite,
    output logic            [APB_ADDR_W-1:0] o_paddr,
    output logic            [APB_DATA_W-1:0] o_pwdata,
    input  logic            [APB_DATA_W-1:0] i_prdata,
    input  logic                             i_pready,
    input  logic                             i_pslverr,
    input  knp_tb_events_t                   i_events,
    input  int unsigned                      i_bursts,
    input  int unsigned                      i_stream_entries,
    input  int unsigned                      i_stream_exits,
    input  logic                             i_trace_done,
    output logic                             o_hold,
    output logic                             o_done
);

  typedef logic [APB_ADDR_W-1:0] knp_tb_apb_addr_t;
  typedef logic [APB_DATA_W-1:0] knp_tb_apb_data_t;

  // register map
  localparam knp_tb_apb_addr_t REG_ID = 12'h000;
  localparam knp_tb_apb_addr_t REG_CTRL = 12'h004;
  localparam knp_tb_apb_addr_t REG_FLUSH = 12'h008;
  localparam knp_tb_apb_addr_t REG_THETA = 12'h00C;
  localparam knp_tb_apb_addr_t REG_EVCTL = 12'h010;
  localparam knp_tb_apb_addr_t REG_EVENTS = 12'h100;
  localparam knp_tb_apb_addr_t EVENT_HIGH = 12'h004;
  localparam knp_tb_apb_data_t ID_VALUE = 32'h4B4E_5001;
  localparam knp_tb_apb_data_t CTRL_RESET = 32'h0000_007F;
  localparam knp_tb_apb_data_t CTRL_PERC_EN = 32'h0000_0004;
  localparam knp_tb_apb_data_t CTRL_PF_EN = 32'h0000_0040;
  localparam knp_tb_apb_data_t THETA_RESET = 32'h0000_000C;
  localparam knp_tb_apb_data_t THETA_MASK = 32'h0000_00FF;
  localparam knp_tb_apb_data_t EVCTL_CLEAR = 32'h1;
  localparam knp_tb_apb_data_t EVCTL_FREEZE = 32'h2;
  localparam knp_tb_apb_data_t FLUSH_UC = 32'h1;
  localparam knp_tb_apb_data_t FLUSH_IC = 32'h2;
  localparam knp_tb_apb_data_t FLUSH_PRED = 32'h4;

  typedef enum int {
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
    EV_DROP_IND,
    EV_COUNT
  } knp_tb_event_e;

  localparam int unsigned MAX_WAIT_STATES = 16;
  localparam int unsigned GUARD_CYCLES = 8;
  localparam int unsigned FLUSH_WAIT_CYCLES = 300;
  localparam int unsigned PRED_SWEEP_CYCLES = 1024;
  localparam int unsigned SWEEP_EARLY = 4;
  localparam int unsigned SWEEP_LATE = 32;
  localparam int unsigned PERC_OFF_MAX = 8;

  int unsigned accesses;
  knp_tb_apb_data_t ctrl_keep;
  int unsigned flushes_written;
  longint unsigned sampled_at;
  knp_tb_events_t sampled_events;
  int unsigned error_responses;
  int unsigned intervals_checked;
  logic final_read;

  function automatic knp_tb_apb_addr_t event_addr(knp_tb_event_e index);
    return REG_EVENTS + knp_tb_apb_addr_t'(8 * int'(index));
  endfunction

  // setup, access until pready, one idle cycle
  // Outputs change on the falling edge, so no assignment shares a time step with the edge
  // that samples it. Verilator reordered two same-step nonblocking writes of psel.
  task automatic apb_access(input logic write, input knp_tb_apb_addr_t addr,
                            input knp_tb_apb_data_t data, output knp_tb_apb_data_t rdata,
                            output logic slverr);
    int unsigned waits;
    @(negedge i_clk);
    o_psel = 1'b1;
    o_penable = 1'b0;
    o_pwrite = write;
    o_paddr = addr;
    o_pwdata = write ? data : '0;
    @(posedge i_clk);
    if (!i_rst_n) tb_fail($sformatf("apb setup at %h overlapped a reset", addr));

    @(negedge i_clk);
    o_penable = 1'b1;
    waits = 0;
    @(posedge i_clk);
    while (i_pready !== 1'b1) begin
      if (!i_rst_n) tb_fail($sformatf("apb access at %h overlapped a reset", addr));
      if (waits == MAX_WAIT_STATES) tb_fail($sformatf("no pready for the access at %h", addr));
      waits++;
      @(posedge i_clk);
    end
    if (!i_rst_n) tb_fail($sformatf("apb access at %h overlapped a reset", addr));
    rdata = i_prdata;
    slverr = i_pslverr;
    sampled_at = cycle;
    @(negedge i_clk);
    o_psel = 1'b0;
    o_penable = 1'b0;
    sampled_events = i_events;
    @(posedge i_clk);
    accesses++;
    if (slverr) error_responses++;
    if (waits != 0)
      tb_fail($sformatf("%0d wait states on the access at %h, the port has none", waits, addr));
  endtask

  task automatic expect_read(knp_tb_apb_addr_t addr, knp_tb_apb_data_t expected, logic error,
                             string name);
    knp_tb_apb_data_t rdata;
    logic slverr;
    apb_access(1'b0, addr, '0, rdata, slverr);
    if (slverr !== error)
      tb_fail($sformatf("read of %s at %h: pslverr %b, expected %b", name, addr, slverr, error));
    if (rdata !== expected)
      tb_fail($sformatf("read of %s at %h: %h, expected %h", name, addr, rdata, expected));
  endtask

  task automatic expect_write(knp_tb_apb_addr_t addr, knp_tb_apb_data_t data, logic error,
                              string name);
    knp_tb_apb_data_t rdata;
    logic slverr;
    apb_access(1'b1, addr, data, rdata, slverr);
    if (slverr !== error)
      tb_fail($sformatf(
              "write of %h to %s at %h: pslverr %b, expected %b", data, name, addr, slverr, error));
  endtask

  task automatic read_reg(knp_tb_apb_addr_t addr, output knp_tb_apb_data_t rdata);
    logic slverr;
    apb_access(1'b0, addr, '0, rdata, slverr);
    if (slverr !== 1'b0) tb_fail($sformatf("read at %h: unexpected pslverr", addr));
  endtask

  // low word first, which captures the high word
  task automatic read_counter(knp_tb_event_e index, output longint unsigned value,
                              output longint unsigned at);
    knp_tb_apb_data_t low;
    knp_tb_apb_data_t high;
    read_reg(event_addr(index), low);
    at = sampled_at;
    read_reg(event_addr(index) + EVENT_HIGH, high);
    value = {high, low};
  endtask

  task automatic read_counters(output longint unsigned values[EV_COUNT]);
    longint unsigned at;
    for (int k = 0; k < EV_COUNT; k++) read_counter(knp_tb_event_e'(k), values[k], at);
  endtask

  // running cycle counter
  task automatic check_cycles_grow();
    longint unsigned first;
    longint unsigned second;
    longint unsigned first_at;
    longint unsigned second_at;
    read_counter(EV_CYCLES, first, first_at);
    repeat (20) @(posedge i_clk);
    read_counter(EV_CYCLES, second, second_at);
    if (second - first != second_at - first_at)
      tb_fail($sformatf(
              "CYCLES went from %0d to %0d over %0d cycles", first, second, second_at - first_at));
  endtask

  task automatic check_cycles_frozen();
    longint unsigned first;
    longint unsigned second;
    longint unsigned at;
    read_counter(EV_CYCLES, first, at);
    repeat (20) @(posedge i_clk);
    read_counter(EV_CYCLES, second, at);
    if (second != first) tb_fail($sformatf("frozen CYCLES went from %0d to %0d", first, second));
  endtask

  // Keep the back end quiet around the write, so no counted event lands near the edge
  // at which it acts, whatever the counter latency.
  task automatic quiet_write(knp_tb_apb_addr_t addr, knp_tb_apb_data_t data, string name,
                             output knp_tb_events_t seen, output longint unsigned at);
    o_hold <= 1'b1;
    repeat (GUARD_CYCLES) @(posedge i_clk);
    expect_write(addr, data, 1'b0, name);
    at = sampled_at;
    repeat (GUARD_CYCLES) @(posedge i_clk);
    seen = i_events;
    o_hold <= 1'b0;
  endtask

  task automatic expect_count(string name, longint unsigned seen, longint unsigned expected);
    if (seen != expected)
      tb_fail($sformatf("%s counted %0d, the back end saw %0d", name, seen, expected));
  endtask

  // Without the quiet window the events of the write cycle itself count for the freeze and
  // not for the clear, and the back end's totals are taken after that cycle's edge.
  task automatic counted_write(knp_tb_apb_data_t data, logic quiet, output knp_tb_events_t seen,
                               output longint unsigned at);
    if (quiet) begin
      quiet_write(REG_EVCTL, data, "EVCTL", seen, at);
    end else begin
      expect_write(REG_EVCTL, data, 1'b0, "EVCTL");
      seen = sampled_events;
      at   = sampled_at;
    end
  endtask

  // event counts between a clear and a freeze
  task automatic count_interval(int unsigned length, logic quiet);
    knp_tb_events_t start;
    knp_tb_events_t stop;
    longint unsigned start_at;
    longint unsigned stop_at;
    longint unsigned span;
    longint unsigned values[EV_COUNT];
    counted_write(EVCTL_CLEAR, quiet, start, start_at);
    expect_read(REG_EVCTL, '0, 1'b0, "EVCTL");
    repeat (length) @(posedge i_clk);
    counted_write(EVCTL_FREEZE, quiet, stop, stop_at);
    read_counters(values);
    span = stop_at - start_at;
    $display(
        "counters over %0d cycles: cycles %0d uops_uc %0d uops_dec %0d misp cond %0d ind %0d ret %0d other %0d, ic_miss %0d uc_miss %0d itlb_miss %0d",
        span, values[EV_CYCLES], values[EV_UOPS_UC], values[EV_UOPS_DEC], values[EV_MISP_COND],
        values[EV_MISP_IND], values[EV_MISP_RET], values[EV_MISP_OTHER], values[EV_IC_MISS],
        values[EV_UC_MISS], values[EV_ITLB_MISS]);
    $display(
        "back end over the same interval: uops_uc %0d uops_dec %0d misp cond %0d ind %0d ret %0d other %0d",
        stop.uops_uc - start.uops_uc, stop.uops_dec - start.uops_dec,
        stop.misp_cond - start.misp_cond, stop.misp_ind - start.misp_ind,
        stop.misp_ret - start.misp_ret, stop.misp_other - start.misp_other);
    if (stop.uops_dec + stop.uops_uc - start.uops_dec - start.uops_uc == 0)
      tb_fail("no micro-op was taken in the counted interval");

    if (values[EV_CYCLES] != span)
      tb_fail($sformatf(
              "CYCLES counted %0d between a clear and a freeze %0d cycles apart",
              values[EV_CYCLES],
              span
              ));
    expect_count("UOPS_UC", values[EV_UOPS_UC], stop.uops_uc - start.uops_uc);
    expect_count("UOPS_DEC", values[EV_UOPS_DEC], stop.uops_dec - start.uops_dec);
    expect_count("MISP_COND", values[EV_MISP_COND], stop.misp_cond - start.misp_cond);
    expect_count("MISP_IND", values[EV_MISP_IND], stop.misp_ind - start.misp_ind);
    expect_count("MISP_RET", values[EV_MISP_RET], stop.misp_ret - start.misp_ret);
    expect_count("MISP_OTHER", values[EV_MISP_OTHER], stop.misp_other - start.misp_other);
    $display(
        "conditional mispredicts by source over the interval: l0 %0d bim %0d perc %0d none %0d",
        values[EV_MISP_COND_L0], values[EV_MISP_COND_BIM], values[EV_MISP_COND_PERC],
        values[EV_MISP_COND_NONE]);
    expect_count("MISP_COND_L0", values[EV_MISP_COND_L0], stop.misp_cond_l0 - start.misp_cond_l0);
    expect_count("MISP_COND_BIM", values[EV_MISP_COND_BIM],
                 stop.misp_cond_bim - start.misp_cond_bim);
    expect_count("MISP_COND_PERC", values[EV_MISP_COND_PERC],
                 stop.misp_cond_perc - start.misp_cond_perc);
    expect_count("MISP_COND_NONE", values[EV_MISP_COND_NONE],
                 stop.misp_cond_none - start.misp_cond_none);
    $display("dropped training over the interval: btb %0d perceptron %0d indirect %0d",
             values[EV_DROP_BTB], values[EV_DROP_PERC], values[EV_DROP_IND]);
    expect_count("DROP_BTB", values[EV_DROP_BTB], stop.drop_btb - start.drop_btb);
    expect_count("DROP_PERC", values[EV_DROP_PERC], stop.drop_perc - start.drop_perc);
    expect_count("DROP_IND", values[EV_DROP_IND], stop.drop_ind - start.drop_ind);
    intervals_checked++;

    // frozen counters hold until the freeze is lifted
    check_cycles_frozen();
    expect_read(REG_EVCTL, EVCTL_FREEZE, 1'b0, "EVCTL");
    expect_write(REG_EVCTL, '0, 1'b0, "EVCTL");
    check_cycles_grow();
  endtask

  // write held through reset, idle bus in the last reset cycle
  task automatic cross_reset();
    @(negedge i_clk);
    o_psel = 1'b1;
    o_penable = 1'b0;
    o_pwrite = 1'b1;
    o_paddr = REG_THETA;
    o_pwdata = 32'h0000_00A5;
    @(posedge i_clk);
    @(negedge i_clk);
    o_penable = 1'b1;
    do begin
      @(posedge i_clk);
      if (i_pready !== 1'b0) tb_fail("pready high in reset");
    end while (cycle + 1 < i_reset_end);
    @(negedge i_clk);
    o_psel = 1'b0;
    o_penable = 1'b0;
    @(posedge i_clk);
    if (cycle != i_reset_end)
      tb_fail($sformatf("reset release expected at cycle %0d, seen at %0d", i_reset_end, cycle));
  endtask

  // reset values, first access in the first cycle out of reset
  task automatic after_reset();
    longint unsigned count;
    longint unsigned at;
    expect_read(REG_ID, ID_VALUE, 1'b0, "ID");
    if (sampled_at != i_reset_end + 2)
      tb_fail($sformatf("first access after reset completed at cycle %0d", sampled_at));
    expect_read(REG_CTRL, CTRL_RESET, 1'b0, "CTRL");
    if (ctrl_keep != CTRL_RESET) expect_write(REG_CTRL, ctrl_keep, 1'b0, "CTRL");
    expect_read(REG_THETA, THETA_RESET, 1'b0, "THETA");
    expect_read(REG_EVCTL, '0, 1'b0, "EVCTL");

    expect_read(event_addr(EV_CYCLES) + EVENT_HIGH, '0, 1'b0, "CYCLES high before a low read");

    // a read in cycle t out of reset returns t - 1
    read_counter(EV_CYCLES, count, at);
    if (count != at - i_reset_end - 2)
      tb_fail($sformatf("CYCLES reads %0d in cycle %0d out of reset", count, at - i_reset_end - 1));

    // predictor sweep after reset, then a cold cache must have missed
    wait_sweep(i_reset_end, "reset");
    read_counter(EV_IC_MISS, count, at);
    if (count == 0) tb_fail("IC_MISS is 0 after a cold start");
    check_cycles_grow();
  endtask

  // enables cleared by apb_ctrl stay cleared in every write
  task automatic control_registers();
    expect_write(REG_CTRL, 32'h0000_0055 & ctrl_keep, 1'b0, "CTRL");
    expect_read(REG_CTRL, 32'h0000_0055 & ctrl_keep, 1'b0, "CTRL");
    expect_write(REG_CTRL, 32'h0000_002A & ctrl_keep, 1'b0, "CTRL");
    expect_read(REG_CTRL, 32'h0000_002A & ctrl_keep, 1'b0, "CTRL");
    expect_write(REG_CTRL, CTRL_RESET, 1'b0, "CTRL");
    expect_read(REG_CTRL, CTRL_RESET, 1'b0, "CTRL");
    expect_write(REG_CTRL, '1, 1'b0, "CTRL");
    expect_read(REG_CTRL, CTRL_RESET, 1'b0, "CTRL");
    expect_write(REG_CTRL, ctrl_keep, 1'b0, "CTRL");
    expect_read(REG_CTRL, ctrl_keep, 1'b0, "CTRL");
    expect_write(REG_THETA, '1, 1'b0, "THETA");
    expect_read(REG_THETA, THETA_MASK, 1'b0, "THETA");
    expect_write(REG_THETA, 32'h5A5A_5A13, 1'b0, "THETA");
    expect_read(REG_THETA, 32'h0000_0013, 1'b0, "THETA");
  endtask

  // error responses
  task automatic error_responses_check();
    knp_tb_apb_addr_t unmapped [5] = '{12'h014, 12'h018, 12'h0FC, 12'h198, 12'hFFC};
    knp_tb_apb_addr_t unaligned[4] = '{12'h001, 12'h006, 12'h00E, 12'h102};
    expect_write(REG_ID, '0, 1'b1, "ID");
    expect_read(REG_ID, ID_VALUE, 1'b0, "ID");
    expect_write(event_addr(EV_CYCLES), '0, 1'b1, "CYCLES");
    expect_write(event_addr(EV_UOPS_DEC) + EVENT_HIGH, '1, 1'b1, "UOPS_DEC high");
    foreach (unmapped[k]) begin
      expect_read(unmapped[k], '0, 1'b1, "an unmapped address");
      expect_write(unmapped[k], '1, 1'b1, "an unmapped address");
      expect_read(unmapped[k], '0, 1'b1, "an unmapped address");
    end
    foreach (unaligned[k]) begin
      expect_read(unaligned[k], '0, 1'b1, "an unaligned address");
      expect_write(unaligned[k], '0, 1'b1, "an unaligned address");
    end
    expect_read(REG_CTRL, ctrl_keep, 1'b0, "CTRL");
    expect_read(REG_THETA, 32'h0000_0013, 1'b0, "THETA");
  endtask

  // clear while frozen leaves every counter at 0
  task automatic clear_frozen();
    longint unsigned values[EV_COUNT];
    expect_write(REG_EVCTL, '1, 1'b0, "EVCTL");
    expect_read(REG_EVCTL, EVCTL_FREEZE, 1'b0, "EVCTL");
    read_counters(values);
    foreach (values[k])
      if (values[k] != 0)
        tb_fail($sformatf(
                "counter at %h reads %0d after a clear while frozen",
                event_addr(
                    knp_tb_event_e'(k)
                ),
                values[k]
                ));
    expect_write(REG_EVCTL, '0, 1'b0, "EVCTL");
    check_cycles_grow();
  endtask

  // The sweep start is not tied to a cycle, so its length is checked within a window.
  task automatic wait_sweep(longint unsigned start, string cause);
    knp_tb_apb_data_t flush;
    longint unsigned  elapsed;
    read_reg(REG_FLUSH, flush);
    if (flush != FLUSH_PRED)
      tb_fail($sformatf("FLUSH reads %h at the start of the sweep after %s", flush, cause));
    do begin
      read_reg(REG_FLUSH, flush);
      elapsed = sampled_at - start;
      if (flush & ~FLUSH_PRED) tb_fail($sformatf("FLUSH reads %h during a predictor sweep", flush));
      if (elapsed > PRED_SWEEP_CYCLES + SWEEP_LATE)
        tb_fail($sformatf("FLUSH.PRED still set %0d cycles after %s", elapsed, cause));
    end while (flush & FLUSH_PRED);
    if (elapsed + SWEEP_EARLY < PRED_SWEEP_CYCLES)
      tb_fail($sformatf("FLUSH.PRED cleared %0d cycles after %s", elapsed, cause));
    $display("predictor sweep after %s seen for %0d cycles", cause, elapsed);
  endtask

  task automatic flush_predictors();
    expect_read(REG_FLUSH, '0, 1'b0, "FLUSH");
    expect_write(REG_FLUSH, FLUSH_PRED, 1'b0, "FLUSH");
    wait_sweep(sampled_at, "the FLUSH write");
  endtask

  // cache flush in mid-traffic
  task automatic flush_caches();
    longint unsigned at;
    longint unsigned misses;
    int unsigned bursts;
    longint unsigned written_at;
    expect_write(REG_EVCTL, EVCTL_CLEAR, 1'b0, "EVCTL");
    expect_write(REG_FLUSH, FLUSH_UC | FLUSH_IC, 1'b0, "FLUSH");
    bursts = i_bursts;
    written_at = sampled_at;
    expect_read(REG_FLUSH, '0, 1'b0, "FLUSH");
    repeat (FLUSH_WAIT_CYCLES) @(posedge i_clk);
    if (i_bursts == bursts)
      tb_fail($sformatf(
              "no line was requested in the %0d cycles after an I-cache flush at cycle %0d",
              FLUSH_WAIT_CYCLES,
              written_at
              ));
    read_counter(EV_IC_MISS, misses, at);
    if (misses == 0)
      tb_fail($sformatf("IC_MISS is 0 after an I-cache flush at cycle %0d", written_at));
  endtask

  knp_tb_apb_data_t theta_value;
  int unsigned      pred_flushes = 0;
  int unsigned      perc_toggles = 0;
  // The second pass of the stream with the prefetcher off, then the third with it on, so that both
  // find the cache full of stale lines. A pass runs from its first micro-op on the right path to
  // the first one after it, and the program leaves a loop between the passes that gives the
  // register sequence time.
  task automatic prefetch_pass(input bit enabled, output longint unsigned uops,
                               output longint unsigned cycles, output longint unsigned misses,
                               output longint unsigned issued, output longint unsigned used);
    longint unsigned uops_uc;
    longint unsigned uops_dec;
    longint unsigned at;
    int unsigned pass;
    pass = enabled ? 3 : 2;
    expect_write(REG_CTRL, enabled ? CTRL_RESET : (CTRL_RESET & ~CTRL_PF_EN), 1'b0, "CTRL");
    if (i_stream_entries >= pass)
      tb_fail($sformatf("pass %0d of the stream began before PF_EN was written", pass));
    while (i_stream_entries < pass) @(posedge i_clk);
    expect_write(REG_EVCTL, EVCTL_CLEAR, 1'b0, "EVCTL");
    while (i_stream_exits < pass) @(posedge i_clk);
    expect_write(REG_EVCTL, EVCTL_FREEZE, 1'b0, "EVCTL");
    read_counter(EV_CYCLES, cycles, at);
    read_counter(EV_UOPS_UC, uops_uc, at);
    read_counter(EV_UOPS_DEC, uops_dec, at);
    read_counter(EV_IC_MISS, misses, at);
    read_counter(EV_PF_ISSUED, issued, at);
    read_counter(EV_PF_USED, used, at);
    uops = uops_uc + uops_dec;
    if (cycles == 0 || uops == 0)
      tb_fail($sformatf(
              "pass %0d of the stream counted %0d micro-ops in %0d cycles", pass, uops, cycles));
  endtask

  // micro-ops per cycle and demand misses with the prefetcher off and on
  task automatic prefetch_compare();
    longint unsigned uops[2];
    longint unsigned cycles[2];
    longint unsigned misses[2];
    longint unsigned issued[2];
    longint unsigned used[2];
    real rate[2];
    string name;
    while (!i_rst_n) @(posedge i_clk);
    for (int k = 0; k < 2; k++) begin
      prefetch_pass(k == 1, uops[k], cycles[k], misses[k], issued[k], used[k]);
      rate[k] = real'(uops[k]) / real'(cycles[k]);
    end
    expect_write(REG_EVCTL, '0, 1'b0, "EVCTL");
    if (!$value$plusargs("pf_figure=%s", name)) name = "stream";
    $display("FIGURE %s_uops_per_cycle_prefetch_off %.3f -", name, rate[0]);
    $display("FIGURE %s_uops_per_cycle_prefetch_on %.3f -", name, rate[1]);
    $display("FIGURE %s_demand_misses_prefetch_off %0d -", name, misses[0]);
    $display("FIGURE %s_demand_misses_prefetch_on %0d -", name, misses[1]);
    $display(
        "stream: off %0d micro-ops in %0d cycles, on %0d in %0d, %0d prefetch bursts, %0d used",
        uops[0], cycles[0], uops[1], cycles[1], issued[1], used[1]);
    if (issued[0] != 0 || used[0] != 0)
      tb_fail($sformatf(
              "%0d prefetch bursts and %0d uses counted with PF_EN clear", issued[0], used[0]));
    // a prefetch allocated before the window opened may be used in it
    if (used[1] > issued[1] + MSHR_COUNT)
      tb_fail($sformatf("%0d prefetches used out of %0d issued", used[1], issued[1]));
    if (issued[1] == 0 || used[1] == 0)
      tb_fail($sformatf("%0d prefetch bursts, %0d used with the prefetcher on", issued[1], used[1]
              ));
    if (rate[1] < rate[0])
      tb_fail($sformatf(
              "prefetch on: %.3f micro-ops per cycle and %0d demand misses, off: %.3f and %0d",
              rate[1],
              misses[1],
              rate[0],
              misses[0]
              ));
  endtask
  knp_tb_apb_data_t ctrl_value;

  // the testbench's count as it stands at the read
  task automatic final_count(knp_tb_event_e index, string name);
    longint unsigned value;
    longint unsigned at;
    longint unsigned expected;
    read_counter(index, value, at);
    unique case (index)
      EV_MISP_COND: expected = sampled_events.misp_cond;
      EV_MISP_COND_L0: expected = sampled_events.misp_cond_l0;
      EV_MISP_COND_BIM: expected = sampled_events.misp_cond_bim;
      EV_MISP_COND_PERC: expected = sampled_events.misp_cond_perc;
      EV_DROP_BTB: expected = sampled_events.drop_btb;
      EV_DROP_PERC: expected = sampled_events.drop_perc;
      EV_DROP_IND: expected = sampled_events.drop_ind;
      default: expected = sampled_events.misp_cond_none;
    endcase
    $display("apb: %s %0d, testbench %0d", name, value, expected);
    if (value != expected)
      tb_fail($sformatf("%s reads %0d, the testbench counted %0d", name, value, expected));
  endtask

  // mispredict counters against the back end and the source model once the trace is done
  task automatic final_counters();
    longint unsigned value;
    longint unsigned at;
    do @(posedge i_clk); while (i_rst_n !== 1'b1 || i_trace_done !== 1'b1);
    final_count(EV_MISP_COND, "MISP_COND");
    final_count(EV_MISP_COND_L0, "MISP_COND_L0");
    final_count(EV_MISP_COND_BIM, "MISP_COND_BIM");
    final_count(EV_MISP_COND_PERC, "MISP_COND_PERC");
    final_count(EV_MISP_COND_NONE, "MISP_COND_NONE");
    final_count(EV_DROP_BTB, "DROP_BTB");
    final_count(EV_DROP_PERC, "DROP_PERC");
    final_count(EV_DROP_IND, "DROP_IND");
    read_counter(EV_MISP_RET, value, at);
    $display("apb: MISP_RET %0d, back end %0d", value, sampled_events.misp_ret);
    if (value != sampled_events.misp_ret)
      tb_fail($sformatf("MISP_RET reads %0d, the back end sent %0d", value, sampled_events.misp_ret
              ));
    read_counter(EV_MISP_IND, value, at);
    $display("apb: MISP_IND %0d, back end %0d", value, sampled_events.misp_ind);
    if (value != sampled_events.misp_ind)
      tb_fail($sformatf("MISP_IND reads %0d, the back end sent %0d", value, sampled_events.misp_ind
              ));
  endtask

  // CTRL written in the first cycle out of reset, then micro-op cache flushes at a fixed period
  task automatic control_after_reset(int unsigned flush_every);
    while (i_rst_n !== 1'b1) @(posedge i_clk);
    if (ctrl_keep != CTRL_RESET) begin
      expect_write(REG_CTRL, ctrl_keep, 1'b0, "CTRL");
      $display("apb: CTRL written to %h in cycle %0d", ctrl_keep, sampled_at);
    end
    while (i_rst_n === 1'b1) begin
      // not combined with the mid-traffic reset, which would cut a write short
      if (flush_every != 0 && plusarg_num("reset_at", 0) == 0) begin
        repeat (flush_every) @(posedge i_clk);
        expect_write(REG_FLUSH, FLUSH_UC, 1'b0, "FLUSH");
        flushes_written++;
      end else begin
        @(posedge i_clk);
      end
    end
  endtask

  initial begin
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_hold = 1'b0;
    o_done = 1'b1;
    accesses = 0;
    error_responses = 0;
    intervals_checked = 0;
    flushes_written = 0;
    ctrl_keep = knp_tb_apb_data_t'(plusarg_hex("apb_ctrl", 64'(CTRL_RESET)));
    if ($test$plusargs("pf_compare")) begin
      o_done = 1'b0;
      prefetch_compare();
      o_done <= 1'b1;
    end
    final_read = $test$plusargs("apb_final");
    if (final_read) o_done = 1'b0;
    if ($test$plusargs("apb_regs")) begin
      o_done = 1'b0;
      @(posedge i_clk);
      if (i_rst_n) tb_fail("the register sequence must start in reset");
      cross_reset();
      after_reset();
      control_registers();
      error_responses_check();
      count_interval(int'(plusarg_num("apb_interval", 2000)), 1'b1);
      count_interval(int'(plusarg_num("apb_interval", 2000)), 1'b0);
      clear_frozen();
      flush_predictors();
      flush_caches();

      // left away from reset values for the mid-traffic reset
      expect_write(REG_CTRL, 32'h0000_003F & ctrl_keep, 1'b0, "CTRL");
      if (plusarg_num("reset_at", 0) != 0) begin
        if (!i_rst_n) tb_fail("the register sequence ran into the mid-traffic reset");
        while (i_rst_n) @(posedge i_clk);
        cross_reset();
        after_reset();
        count_interval(int'(plusarg_num("apb_interval", 2000)) / 2, 1'b0);
      end
      $display("apb: %0d accesses, %0d error responses, %0d counted intervals", accesses,
               error_responses, intervals_checked);
      o_done <= !final_read;
    end else if (plusarg_num("pred_flush_every", 0) != 0) begin
      // predictor flushes through the run, each well after the sweep of the one before
      while (!i_rst_n) @(posedge i_clk);
      forever begin
        repeat ($urandom_range(
            plusarg_num("pred_flush_every", 0), 2 * plusarg_num("pred_flush_every", 0)
        ))
        @(posedge i_clk);
        expect_write(REG_FLUSH, FLUSH_PRED, 1'b0, "FLUSH");
        pred_flushes++;
      end
    end else if (plusarg_num("perc_toggle_every", 0) != 0) begin
      // short spells with PERC_EN clear until the trace ends, so that blocks in flight see the
      // enable change between their stages
      while (!i_rst_n) @(posedge i_clk);
      while (i_trace_done !== 1'b1) begin
        repeat ($urandom_range(
            plusarg_num("perc_toggle_every", 0), 2 * plusarg_num("perc_toggle_every", 0)
        ))
        @(posedge i_clk);
        expect_write(REG_CTRL, CTRL_RESET & ~CTRL_PERC_EN, 1'b0, "CTRL");
        repeat ($urandom_range(1, PERC_OFF_MAX)) @(posedge i_clk);
        expect_write(REG_CTRL, CTRL_RESET, 1'b0, "CTRL");
        perc_toggles++;
      end
      $display("apb: PERC_EN cleared and set again %0d times", perc_toggles);
    end else if ($value$plusargs("theta=%h", theta_value)) begin
      // another training threshold for the whole run, written once out of reset
      while (!i_rst_n) @(posedge i_clk);
      expect_write(REG_THETA, theta_value, 1'b0, "THETA");
    end else if ($value$plusargs("ctrl=%h", ctrl_value)) begin
      // predictor enables for the whole run, written once out of reset during the btb sweep
      while (!i_rst_n) @(posedge i_clk);
      expect_write(REG_CTRL, ctrl_value, 1'b0, "CTRL");
    end
    if (final_read) begin
      final_counters();
      o_done <= 1'b1;
    end else if (ctrl_keep != CTRL_RESET || plusarg_num("apb_uc_flush_every", 0) != 0) begin
      forever control_after_reset(int'(plusarg_num("apb_uc_flush_every", 0)));
    end
  end

  // master protocol
  a_enable_selected :
  assert property (@(posedge i_clk) o_penable |-> o_psel);
  a_setup_first :
  assert property (@(posedge i_clk) o_psel && o_penable |-> $past(o_psel));

endmodule
