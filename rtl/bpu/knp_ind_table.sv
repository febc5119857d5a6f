module knp_ind_table
  import knp_pkg::*;
  import knp_ind_pkg::*;
#(
    parameter int unsigned FORCE_WAIT = IND_FORCE_WAIT
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_clear,
    input  logic i_en,
    output logic o_ready,
    input  logic i_s0_redirect,

    // lookup in s0, answer in s2
    input  logic          i_s0_valid,
    input  knp_vaddr_t    i_s0_pc,
    input  knp_phist_t    i_s0_phist,
    output logic          o_s0_block,
    output logic          o_s2_valid,
    output logic          o_s2_hit,
    output knp_vaddr_t    o_s2_target,
    output knp_ind_meta_t o_s2_meta,

    // training at commit
    input  logic           i_train_valid,
    output logic           o_train_ready,
    input  knp_ind_train_t i_train
);

  typedef enum logic [1:0] {
    TRAIN_IDLE,
    TRAIN_READ,
    TRAIN_ROW,
    TRAIN_WRITE
  } train_state_e;

  // sweep
  logic              sweep_r;
  logic              sweep_nxt;
  knp_ind_row_addr_t sweep_row_r;
  knp_ind_row_addr_t sweep_row_nxt;

  // training
  train_state_e      state_r;
  train_state_e      state_nxt;
  knp_ind_idx_t      work_idx_r;
  knp_ind_entry_t    work_entry_r;
  knp_ind_row_t      row_r;
  knp_ind_row_t      row_new;
  knp_ind_entry_t    entry_new;
  logic              accept;
  logic              needed;
  logic              port_want;
  logic              port_force;
  logic              grant;

  // ram port
  logic              ram_req;
  logic              ram_we;
  knp_ind_row_addr_t ram_addr;
  knp_ind_row_t      ram_wdata;
  knp_ind_row_t      ram_rdata;
  logic              lookup_rd;

  // pipeline
  knp_ind_idx_t      s0_idx;
  knp_ind_tag_t      s0_tag;
  logic              s1_valid_r;
  logic              s1_read_r;
  knp_ind_idx_t      s1_idx_r;
  knp_ind_tag_t      s1_tag_r;
  knp_ind_entry_t    s1_entry;
  logic              s1_hit;
  logic              s2_valid_r;
  logic              s2_hit_r;
  knp_vaddr_t        s2_target_r;
  knp_ind_idx_t      s2_idx_r;
  knp_ind_tag_t      s2_tag_r;

  // clear sweep, one row per cycle
  always_comb begin
    sweep_nxt = sweep_r;
    sweep_row_nxt = sweep_row_r;
    if (sweep_r) begin
      sweep_row_nxt = sweep_row_r + 1'b1;
      if (&sweep_row_r) sweep_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      sweep_r     <= 1'b1;
      sweep_row_r <= '0;
    end else begin
      sweep_r     <= sweep_nxt;
      sweep_row_r <= sweep_row_nxt;
    end
  end

  assign o_ready = !sweep_r;

  // training: read the row, hold it, write it back with one entry replaced
  assign o_train_ready = i_rst_n && !sweep_r && (state_r == TRAIN_IDLE);
  assign accept = i_train_valid && o_train_ready;
  assign needed = !i_train.meta.hit || i_train.mispredict;

  assign port_want = (state_r == TRAIN_READ) || (state_r == TRAIN_WRITE);
  assign grant = port_want && !(i_s0_valid && i_en);

  knp_train_force #(
      .FORCE_WAIT(FORCE_WAIT)
  ) u_force (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_clear   (i_clear),
      .i_req     (port_want),
      .i_grant   (grant),
      .i_redirect(i_s0_redirect),
      .o_force   (port_force)
  );

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      TRAIN_IDLE:  if (accept && needed) state_nxt = TRAIN_READ;
      TRAIN_READ:  if (grant) state_nxt = TRAIN_ROW;
      TRAIN_ROW:   state_nxt = TRAIN_WRITE;
      TRAIN_WRITE: if (grant) state_nxt = TRAIN_IDLE;
      default:     state_nxt = TRAIN_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r <= TRAIN_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      work_idx_r   <= i_train.meta.idx;
      work_entry_r <= entry_new;
    end
    if (state_r == TRAIN_ROW) row_r <= ram_rdata;
  end

  // an unrepresentable target clears the entry rather than storing a truncated one
  always_comb begin
    entry_new = '0;
    if (i_train.target_ok) begin
      entry_new.valid  = 1'b1;
      entry_new.tag    = i_train.meta.tag;
      entry_new.target = i_train.target;
    end
    row_new = row_r;
    row_new[ind_slot(work_idx_r)] = work_entry_r;
  end

  assign o_s0_block = port_force;

  // ram arbitration: sweep, then training, then the lookup
  assign s0_idx = ind_index(i_s0_pc, i_s0_phist);
  assign s0_tag = ind_tag(i_s0_pc, i_s0_phist);
  assign lookup_rd = i_s0_valid && i_en && !sweep_r;

  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = ind_row(s0_idx);
    ram_wdata = row_new;
    if (sweep_r) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = sweep_row_r;
      ram_wdata = '0;
    end else if (grant) begin
      ram_req  = 1'b1;
      ram_we   = state_r == TRAIN_WRITE;
      ram_addr = ind_row(work_idx_r);
    end else if (lookup_rd) begin
      ram_req = 1'b1;
    end
  end

  knp_ram_sp #(
      .DEPTH(IND_ROWS),
      .WIDTH($bits(knp_ind_row_t))
  ) u_ram (
      .i_clk  (i_clk),
      .i_req  (ram_req),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // s1 tag compare on the ram output
  assign s1_entry = ram_rdata[ind_slot(s1_idx_r)];
  assign s1_hit   = s1_read_r && s1_entry.valid && (s1_entry.tag == s1_tag_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_read_r  <= 1'b0;
      s2_valid_r <= 1'b0;
      s2_hit_r   <= 1'b0;
    end else begin
      s1_valid_r <= i_s0_valid;
      s1_read_r  <= lookup_rd;
      s2_valid_r <= s1_valid_r;
      s2_hit_r   <= s1_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_s0_valid) begin
      s1_idx_r <= s0_idx;
      s1_tag_r <= s0_tag;
    end
    if (s1_valid_r) begin
      s2_idx_r    <= s1_idx_r;
      s2_tag_r    <= s1_tag_r;
      s2_target_r <= s1_entry.target;
    end
  end

  // a clear also hides answers already in flight
  assign o_s2_valid = s2_valid_r;
  assign o_s2_hit = s2_hit_r && !sweep_r;
  assign o_s2_target = s2_target_r;
  assign o_s2_meta = '{hit: o_s2_hit, idx: s2_idx_r, tag: s2_tag_r};

  a_no_lookup_when_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_s0_block |-> !i_s0_valid);

  a_lookup_or_train :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(lookup_rd && grant));

  a_no_train_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_r |-> (state_r == TRAIN_IDLE));

  a_train_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      (i_train_valid && !o_train_ready && !sweep_r) |=> (i_train_valid && $stable(
      i_train
  )));

  a_force_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) port_force |-> grant);

  a_lookup_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s0_valid |-> ##2 o_s2_valid);

  a_hit_needs_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_s2_hit |-> o_s2_valid);

endmodule
