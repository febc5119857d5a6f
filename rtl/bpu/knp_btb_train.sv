module knp_btb_train
  import knp_pkg::*;
  import knp_btb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ready,
    input logic i_s0_redirect,

    // requests from commit
    input  logic           i_train_valid,
    output logic           o_train_ready,
    input  knp_btb_train_t i_train,
    output logic           o_train_drop,

    // l1 ram access
    output logic                          o_req,
    output logic                          o_we,
    output logic                          o_force,
    output knp_btb_set_t                  o_set,
    output logic           [L1_WAY_W-1:0] o_way,
    output knp_btb_entry_t                o_entry,
    input  logic                          i_grant,
    input  logic                          i_row_valid,
    input  knp_btb_row_t                  i_row
);

  typedef enum logic [1:0] {
    ST_READ  = 2'd0,
    ST_ROW   = 2'd1,
    ST_WRITE = 2'd2
  } state_e;

  localparam int unsigned WORK_W = $bits(knp_btb_work_t);
  localparam int unsigned COUNT_W = $clog2(TRAIN_QUEUE_DEPTH + 1);
  localparam int unsigned BOUND_W = 3;

  // decision at the queue input
  knp_ofs_t                       in_nominal;
  knp_btb_region_e                in_region;
  logic                           in_fits;
  logic                           in_no_target;
  logic                           in_install;
  logic                           in_slot_no_target;
  logic            [L1_SLOTS-1:0] in_slot_hit;
  logic            [L1_SLOTS-1:0] in_ctr_moves;
  knp_cfi_e                       in_slot_cfi;
  logic                           in_slot_change;
  logic                           in_straddle_change;
  logic                           in_change;
  knp_btb_work_t                  in_work;

  // queue
  logic                           queue_ready;
  logic                           queue_push;
  logic                           queue_valid;
  logic                           queue_pop;
  knp_btb_work_t                  work;
  logic            [  WORK_W-1:0] queue_data;
  // occupancy is not needed, only full and empty
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [ COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // engine
  state_e                         state_r;
  state_e                         state_nxt;
  logic            [L1_WAY_W-1:0] victim_r;
  logic            [L1_WAY_W-1:0] victim_nxt;
  logic            [L1_WAY_W-1:0] wr_way_r;
  knp_btb_entry_t                 wr_entry_r;

  // modify
  knp_btb_tag_t                   tag;
  knp_ofs_t                       nominal;
  logic            [ L1_WAYS-1:0] way_hit;
  logic                           hit;
  logic            [L1_WAY_W-1:0] hit_way;
  logic                           any_free;
  logic            [L1_WAY_W-1:0] free_way;
  logic                           allocate;
  logic                           full_set;
  logic            [L1_WAY_W-1:0] way;
  knp_btb_entry_t                 old_entry;
  knp_btb_entry_t                 new_entry;
  knp_btb_slot_t                  insert;
  logic            [L1_SLOTS-1:0] slot_hit;
  logic                           write;

  // what would change, judged from the state seen at prediction
  assign in_nominal = nominal_end(i_train.start);
  assign in_region = target_region(i_train.start, i_train.target);
  assign in_fits = i_train.target_ok && (in_region != REGION_NONE);
  assign in_no_target = i_train.target_ok && !in_fits && target_elsewhere(i_train.cfi);
  assign in_install = in_fits || in_no_target;

  always_comb begin
    in_slot_cfi = CFI_NONE;
    in_slot_no_target = 1'b0;
    for (int s = 0; s < L1_SLOTS; s++) begin
      in_slot_hit[s] = i_train.meta.hit && i_train.meta.slot_valid[s] &&
          (i_train.meta.slot_ofs[s] == i_train.taken_ofs);
      in_ctr_moves[s] = i_train.meta.hit && i_train.meta.slot_valid[s] &&
          (i_train.meta.slot_cfi[s] == CFI_BRANCH) &&
          (i_train.meta.slot_ofs[s] <= i_train.last_ofs) &&
          (ctr_step(i_train.meta.slot_ctr[s], i_train.taken &&
                    (i_train.taken_ofs == i_train.meta.slot_ofs[s])) != i_train.meta.slot_ctr[s]);
      if (in_slot_hit[s]) begin
        in_slot_cfi = i_train.meta.slot_cfi[s];
        in_slot_no_target = i_train.meta.slot_no_target[s];
      end
    end
  end

  always_comb begin
    in_slot_change = 1'b0;
    if (i_train.taken) begin
      if (|in_slot_hit) begin
        in_slot_change = !in_install || (in_slot_cfi != i_train.cfi) ||
            (in_slot_no_target != in_no_target) ||
            (!in_no_target && i_train.pred.taken && (i_train.pred.end_ofs == i_train.taken_ofs) &&
             (i_train.cfi != CFI_RET) && (i_train.pred.target != i_train.target));
      end else begin
        in_slot_change = in_install;
      end
    end
  end

  always_comb begin
    in_work.start = i_train.start;
    in_work.last_ofs = i_train.last_ofs;
    in_work.taken = i_train.taken;
    in_work.taken_ofs = i_train.taken_ofs;
    in_work.cfi = i_train.cfi;
    in_work.install = in_install;
    in_work.region = in_fits ? in_region : REGION_NONE;
    in_work.target = in_fits ? i_train.target[TGT_HI-1:TGT_LO] : '0;
    in_work.learn_straddle = !i_train.taken && !i_train.pred.taken;
    in_work.straddle = i_train.pred.end_ofs == in_nominal + 5'd1;
  end

  assign in_straddle_change = in_work.learn_straddle &&
      (i_train.meta.hit ? (i_train.meta.straddle != in_work.straddle) : in_work.straddle);
  assign in_change = (|in_ctr_moves) || in_slot_change || in_straddle_change;

  // Every request is taken out of reset. A change that finds the queue full is dropped and
  // counted, because holding commit for it would slow retirement to the rate of the engine.
  assign o_train_ready = i_rst_n;
  assign queue_push = i_train_valid && queue_ready && in_change;
  assign o_train_drop = i_rst_n && i_train_valid && !queue_ready && in_change;

  knp_fifo #(
      .DEPTH(TRAIN_QUEUE_DEPTH),
      .WIDTH(WORK_W)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(queue_push),
      .o_push_ready(queue_ready),
      .i_push_data (in_work),
      .o_pop_valid (queue_valid),
      .i_pop_ready (queue_pop),
      .o_pop_data  (queue_data),
      .o_count     (queue_count)
  );

  assign work = knp_btb_work_t'(queue_data);

  // entry of the block in the row read back
  assign tag = btb_tag(work.start);
  assign nominal = nominal_end(work.start);

  always_comb begin
    hit_way  = '0;
    free_way = '0;
    any_free = 1'b0;
    for (int w = 0; w < L1_WAYS; w++) begin
      way_hit[w] = i_row[w].valid && (i_row[w].tag == tag);
      if (way_hit[w]) hit_way = hit_way | L1_WAY_W'(w);
    end
    for (int w = L1_WAYS - 1; w >= 0; w--) begin
      if (!i_row[w].valid) begin
        free_way = L1_WAY_W'(w);
        any_free = 1'b1;
      end
    end
  end

  assign hit = |way_hit;
  assign allocate = !hit && ((work.taken && work.install) ||
                             (work.learn_straddle && work.straddle));
  assign full_set = allocate && !any_free;
  assign way = hit ? hit_way : (any_free ? free_way : victim_r);
  assign old_entry = i_row[way];

  always_comb begin
    insert.valid = 1'b1;
    insert.ofs = work.taken_ofs;
    insert.cfi = work.cfi;
    insert.ctr = CTR_INIT;
    insert.region = work.region;
    insert.target = work.target;
  end

  // modify
  always_comb begin
    if (hit) begin
      new_entry = old_entry;
    end else begin
      new_entry = '0;
      new_entry.valid = 1'b1;
      new_entry.tag = tag;
    end

    // bimodal counters of the executed branches
    for (int s = 0; s < L1_SLOTS; s++) begin
      if (new_entry.slot[s].valid && (new_entry.slot[s].cfi == CFI_BRANCH) &&
          (new_entry.slot[s].ofs <= work.last_ofs)) begin
        new_entry.slot[s].ctr = ctr_step(new_entry.slot[s].ctr,
                                         work.taken && (work.taken_ofs == new_entry.slot[s].ofs));
      end
    end

    // taken cfi: update, drop or insert its slot
    for (int s = 0; s < L1_SLOTS; s++) begin
      slot_hit[s] = new_entry.slot[s].valid && (new_entry.slot[s].ofs == work.taken_ofs);
    end
    if (work.taken) begin
      if (|slot_hit) begin
        if (work.install) begin
          for (int s = 0; s < L1_SLOTS; s++) begin
            if (slot_hit[s]) begin
              if (new_entry.slot[s].cfi != work.cfi) new_entry.slot[s].ctr = CTR_INIT;
              new_entry.slot[s].cfi = work.cfi;
              new_entry.slot[s].region = work.region;
              new_entry.slot[s].target = work.target;
            end
          end
        end else if (slot_hit[0]) begin
          new_entry.slot[0] = new_entry.slot[1];
          new_entry.slot[1] = '0;
        end else begin
          new_entry.slot[1] = '0;
        end
      end else if (work.install) begin
        if (!new_entry.slot[0].valid) begin
          new_entry.slot[0] = insert;
        end else if (work.taken_ofs < new_entry.slot[0].ofs) begin
          new_entry.slot[1] = new_entry.slot[0];
          new_entry.slot[0] = insert;
        end else begin
          new_entry.slot[1] = insert;
        end
        if (work.taken_ofs == nominal + 5'd1) new_entry.straddle = 1'b1;
      end
    end

    // fall-through straddler
    if (work.learn_straddle) new_entry.straddle = work.straddle;
  end

  assign write = hit ? (new_entry != old_entry) : allocate;

  // engine
  always_comb begin
    state_nxt = state_r;
    queue_pop = 1'b0;
    unique case (state_r)
      ST_READ: begin
        if (i_grant) state_nxt = ST_ROW;
      end
      ST_ROW: begin
        if (i_row_valid) begin
          if (write) begin
            state_nxt = ST_WRITE;
          end else begin
            state_nxt = ST_READ;
            queue_pop = 1'b1;
          end
        end
      end
      ST_WRITE: begin
        if (i_grant) begin
          state_nxt = ST_READ;
          queue_pop = 1'b1;
        end
      end
      default: state_nxt = ST_READ;
    endcase
  end

  assign o_req = i_rst_n && i_ready && queue_valid &&
      ((state_r == ST_READ) || (state_r == ST_WRITE));
  assign o_we = state_r == ST_WRITE;
  assign o_set = btb_set(work.start);
  assign o_way = wr_way_r;
  assign o_entry = wr_entry_r;

  // Every access of queued work is forced, so the queue drains at the engine rate. It gives way
  // to every back-end redirect, whose target must be looked up in the redirect cycle.
  assign o_force = o_req && !i_s0_redirect;

  assign victim_nxt = (state_r == ST_ROW && i_row_valid && full_set) ? victim_r + 1'b1 : victim_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= ST_READ;
      victim_r <= '0;
    end else begin
      state_r  <= state_nxt;
      victim_r <= victim_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_ROW && i_row_valid) begin
      wr_way_r   <= way;
      wr_entry_r <= new_entry;
    end
  end

  // forced cycles of the last three cycles
  logic [BOUND_W-1:0] block_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_r <= '0;
    end else begin
      block_r <= {block_r[BOUND_W-2:0], o_force};
    end
  end

  a_access_has_work :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req |-> queue_valid);

  a_push_only_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_push |-> in_change);

  a_drop_only_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_train_drop |-> (i_train_valid && in_change && !queue_ready && !queue_push));

  a_never_holds :
  assert property (@(posedge i_clk) o_train_ready == i_rst_n);

  a_force_yields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_force |-> !i_s0_redirect);

  a_two_in_four :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (32'(o_force) + 32'(block_r[0]) + 32'(block_r[1]) + 32'(block_r[2])) <= 2);

  a_force_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_force |-> i_grant);

  a_row_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_req && !o_we && i_grant) |-> ##2 i_row_valid);

  a_no_target_elsewhere :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (queue_valid && work.install && (work.region == REGION_NONE)) |->
      (target_elsewhere(
      work.cfi
  ) && (work.target == '0)));

  a_row_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_valid |-> (state_r == ST_ROW));

endmodule
