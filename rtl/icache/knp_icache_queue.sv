module knp_icache_queue
  import knp_pkg::*;
  import knp_icache_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input knp_flush_t i_flush,
    input knp_flush_t i_squash,
    input logic       i_fence_i,

    // block in c2 and its outcome
    input logic                             i_c2_replay,
    input logic                             i_c2_from_queue,
    input logic                             i_c2_live,
    input logic                             i_c2_served,
    input logic             [FTQ_DEPTH-1:0] i_served,
    input knp_icache_wait_t                 i_c2,
    input logic                             i_c2_miss,
    input logic                             i_deliver_full,
    input logic                             i_deliver_part,

    // lines a and b of the c2 block at the mshrs
    input logic           [1:0]                         i_line_valid,
    input logic           [1:0][ICACHE_LINE_ADDR_W-1:0] i_line_addr,
    input logic           [1:0][      ICACHE_SET_W-1:0] i_line_set,
    input logic           [1:0][                   1:0] i_line_beat,
    input logic           [1:0]                         i_line_ok,
    input knp_icache_id_t [1:0]                         i_line_id,
    input logic           [1:0]                         i_line_done,
    input logic           [1:0]                         i_line_err,
    input logic           [1:0]                         i_line_refused,

    // oldest refused line, offered to the mshrs ahead of new misses
    output logic                                    o_retry_valid,
    output logic           [ICACHE_LINE_ADDR_W-1:0] o_retry_line,
    output logic           [      ICACHE_SET_W-1:0] o_retry_set,
    output logic           [                   1:0] o_retry_beat,
    input  logic                                    i_retry_ok,
    input  knp_icache_id_t                          i_retry_id,
    input  logic                                    i_retry_done,
    input  logic                                    i_retry_err,
    output logic                                    o_retry_room,

    // mshr completion
    input logic           i_free_valid,
    input knp_icache_id_t i_free_id,
    input logic           i_free_err,

    // held block that follows the previous one into the queue
    input logic             i_hold_push,
    input knp_icache_wait_t i_hold,
    input knp_ftq_ptr_t     i_hold_prev,

    output logic             [ICACHE_QUEUE_CNT_W-1:0] o_count,
    output knp_icache_wait_t                          o_replay,
    output logic                                      o_replay_ready,
    output logic                                      o_head_part,
    output logic                                      o_young_dead,
    output logic                                      o_demand_waiting
);

  localparam int unsigned QUEUE_DEPTH = ICACHE_QUEUE_DEPTH;
  localparam int unsigned RETRY_DEPTH = ICACHE_RETRY_DEPTH;
  // most lines listed with fetch open, which leaves room for a new block and one in flight
  localparam int unsigned RETRY_OPEN = RETRY_DEPTH - 3;
  localparam int unsigned Q_PTR_W = ICACHE_QUEUE_PTR_W;
  localparam int unsigned Q_CNT_W = ICACHE_QUEUE_CNT_W;
  localparam int unsigned RETRY_W = ICACHE_LINE_ADDR_W + ICACHE_SET_W + 2;
  localparam int unsigned RETRY_CNT_W = ICACHE_RETRY_CNT_W;
  localparam int unsigned RETRY_PTR_W = ICACHE_RETRY_PTR_W;

  // wait queue
  knp_icache_wait_t [QUEUE_DEPTH-1:0] queue_r;
  knp_icache_wait_t [QUEUE_DEPTH-1:0] queue_nxt;
  logic [Q_PTR_W-1:0] head_r;
  logic [Q_PTR_W-1:0] head_nxt;
  logic [Q_CNT_W-1:0] count_r;
  logic [Q_CNT_W-1:0] count_nxt;
  logic [Q_PTR_W-1:0] tail;
  logic [Q_PTR_W-1:0] push_idx;
  logic [Q_PTR_W-1:0] replay_idx;
  knp_icache_wait_t c2_entry;
  logic [QUEUE_DEPTH-1:0] present;
  logic [QUEUE_DEPTH-1:0] gone;

  // entry written at the tail in the previous cycle
  logic young_r;
  knp_ftq_idx_t young_idx_r;
  logic young_dead;
  logic push_c2;
  logic push_hold;

  // retry list
  logic [RETRY_DEPTH-1:0][RETRY_W-1:0] retry_r;
  logic [RETRY_PTR_W-1:0] retry_head_r;
  logic [RETRY_CNT_W-1:0] retry_count_r;
  logic [RETRY_PTR_W-1:0] retry_tail;
  logic retry_valid;
  logic retry_pop;
  logic retry_push;
  logic retry_push_line;
  logic [RETRY_W-1:0] retry_push_data;
  logic [1:0] repeated;
  logic [1:0][RETRY_PTR_W-1:0] repeated_slot;
  logic retry_trim;
  logic [RETRY_DEPTH-1:RETRY_OPEN] kept_late;
  logic [RETRY_CNT_W-1:0] kept_count;
  logic [RETRY_CNT_W-1:0] trim_count;

  // A block written in the cycle of its micro-op cache hit learns of the hit one cycle later.
  // It is then still the youngest entry and is removed, and a block written in that cycle takes
  // its place. It is never replayed.
  assign young_dead = young_r && i_served[young_idx_r];
  assign o_young_dead = young_dead;

  // replay of the head, or of the entry behind it while the head replays in c2
  assign tail = head_r + Q_PTR_W'(count_r);
  assign push_idx = tail - Q_PTR_W'(young_dead);
  assign replay_idx = head_r + Q_PTR_W'(i_c2_replay);
  assign o_replay = queue_r[replay_idx];
  assign o_replay_ready = (32'(count_r) > 32'(i_c2_replay)) && (o_replay.wait_line == '0) &&
      (o_replay.wait_slot == '0) && !o_replay.wait_any &&
      !(young_dead && (replay_idx == tail - 1'b1));
  assign o_count = count_r;
  assign o_head_part = (count_r != '0) && queue_r[head_r].part;

  // lines refused for want of an mshr are kept in order and take the next
  // free one. New misses may allocate only when none is kept, because a
  // younger block would otherwise take every mshr that frees. A block waits
  // on the slot of its refused line and learns the mshr when the slot leaves.
  assign retry_valid = (retry_count_r != '0);
  assign retry_pop = retry_valid && i_retry_ok;
  assign retry_tail = retry_head_r + RETRY_PTR_W'(retry_count_r);
  assign o_retry_valid = retry_valid;
  assign {o_retry_line, o_retry_set, o_retry_beat} = retry_r[retry_head_r];
  assign o_retry_room = (32'(retry_count_r) <= RETRY_OPEN);

  // a line is listed once, so it is never fetched twice
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      repeated[l] = 1'b0;
      repeated_slot[l] = '0;
      for (int i = 0; i < RETRY_DEPTH; i++) begin
        if ((32'(RETRY_PTR_W'(32'(i) - 32'(retry_head_r))) < 32'(retry_count_r)) &&
            ({i_line_addr[l], i_line_set[l]} == retry_r[i][RETRY_W-1:2])) begin
          repeated[l] = 1'b1;
          repeated_slot[l] = RETRY_PTR_W'(i);
        end
      end
    end
  end

  assign retry_push_line = !(i_line_refused[0] && !repeated[0]);
  assign retry_push = ((i_line_refused[0] && !repeated[0]) ||
      (i_line_refused[1] && !repeated[1])) && (32'(retry_count_r) < RETRY_DEPTH);
  assign retry_push_data = retry_push_line ? {i_line_addr[1], i_line_set[1], i_line_beat[1]} :
      {i_line_addr[0], i_line_set[0], i_line_beat[0]};

  // A flush shortens the list from its young end until fetch is open, but never below the
  // youngest line that a block left in the queue waits on. The lines dropped were listed for
  // squashed blocks only, and they would hold fetch off until mshrs took them. Lines that leave
  // fetch open stay and are fetched as before. Only waits past the open length matter, and their
  // positions come from registers, so the flush passes one or-tree and a short priority pick.
  always_comb begin
    logic [RETRY_PTR_W-1:0] position;
    kept_late = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      for (int l = 0; l < 2; l++) begin
        position = queue_r[i].slot[l] - retry_head_r;
        if (present[i] && !gone[i] && queue_r[i].wait_slot[l] && (32'(position) >= RETRY_OPEN)) begin
          kept_late[position] = 1'b1;
        end
      end
    end
    kept_count = (32'(retry_count_r) > RETRY_OPEN) ? RETRY_CNT_W'(RETRY_OPEN) : retry_count_r;
    for (int p = RETRY_OPEN; p < RETRY_DEPTH; p++) begin
      if (kept_late[p]) kept_count = RETRY_CNT_W'(p + 1);
    end
  end

  // not while the block in c2 that the flush leaves lists a line or waits on one
  assign retry_trim = i_flush.valid && (i_line_refused == '0);
  assign trim_count = kept_count - RETRY_CNT_W'(retry_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_fence_i) begin
      retry_head_r  <= '0;
      retry_count_r <= '0;
    end else begin
      retry_head_r <= retry_head_r + RETRY_PTR_W'(retry_pop);
      if (retry_trim) begin
        retry_count_r <= trim_count;
      end else begin
        retry_count_r <= retry_count_r + RETRY_CNT_W'(retry_push) - RETRY_CNT_W'(retry_pop);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (retry_push) retry_r[retry_tail] <= retry_push_data;
  end

  // a block refused without a slot also waits for an mshr
  always_comb begin
    o_demand_waiting = retry_valid;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if ((32'(Q_PTR_W'(32'(i) - 32'(head_r))) < 32'(count_r)) && queue_r[i].wait_any) begin
        o_demand_waiting = 1'b1;
      end
    end
  end

  // entry kept for the block, with the answers of this cycle
  always_comb begin
    c2_entry = i_c2;
    c2_entry.missed = i_c2.missed || i_c2_miss;
    c2_entry.wait_slot = '0;
    c2_entry.wait_any = 1'b0;
    for (int l = 0; l < 2; l++) begin
      c2_entry.wait_line[l] = 1'b0;
      c2_entry.wait_id[l] = i_line_id[l];
      c2_entry.slot[l] = retry_tail;
      if (i_line_valid[l] && i_line_ok[l]) begin
        if (i_line_done[l]) begin
          c2_entry.err[l] = i_c2.err[l] || i_line_err[l];
        end else begin
          c2_entry.wait_line[l] = 1'b1;
        end
      end

      // a refused line waits on its slot, or on any completion when it has none
      if (i_line_refused[l]) begin
        if (repeated[l]) begin
          c2_entry.wait_slot[l] = 1'b1;
          c2_entry.slot[l] = repeated_slot[l];
        end else if (retry_push && (retry_push_line == 1'(l))) begin
          c2_entry.wait_slot[l] = 1'b1;
        end else begin
          c2_entry.wait_any = !i_free_valid;
        end
      end
    end

    if (i_deliver_part) begin
      c2_entry.part = 1'b1;
      c2_entry.missed = 1'b0;
      c2_entry.err = '0;
      c2_entry.wait_line = '0;
      c2_entry.wait_slot = '0;
      c2_entry.wait_any = 1'b0;
    end
  end

  // Flushed entries form the young end of the queue, so the survivors are
  // counted from the head to the first flushed entry instead of adding up the
  // flushed ones, which takes a long adder tree behind the flush.
  logic [QUEUE_DEPTH-1:0] gone_first;
  logic [Q_PTR_W-1:0] gone_idx;
  logic [Q_CNT_W-1:0] gone_left;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      present[i] = (32'(Q_PTR_W'(32'(i) - 32'(head_r))) < 32'(count_r));
      gone[i] = present[i] && flush_hits_split(i_flush, i_squash, queue_r[i].ptr);
    end
    gone_idx = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      gone_first[i] = gone[i] && !gone[(i+QUEUE_DEPTH-1)%QUEUE_DEPTH];
      if (gone_first[i]) gone_idx = gone_idx | Q_PTR_W'(i);
    end
  end

  // a full queue that is flushed whole has no first entry
  assign gone_left = (gone_first != '0) ? Q_CNT_W'(Q_PTR_W'(gone_idx - head_r)) : '0;

  // wait queue update
  always_comb begin
    logic [Q_PTR_W-1:0] prev;
    knp_icache_wait_t held;
    queue_nxt = queue_r;
    head_nxt  = head_r;
    count_nxt = count_r;

    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (i_free_valid) begin
        queue_nxt[i].wait_any = 1'b0;
        for (int l = 0; l < 2; l++) begin
          if (queue_r[i].wait_line[l] && (queue_r[i].wait_id[l] == i_free_id)) begin
            queue_nxt[i].wait_line[l] = 1'b0;
            if (i_free_err) queue_nxt[i].err[l] = 1'b1;
          end
        end
      end

      // the refused line got its mshr
      for (int l = 0; l < 2; l++) begin
        if (retry_pop && queue_r[i].wait_slot[l] && (queue_r[i].slot[l] == retry_head_r)) begin
          queue_nxt[i].wait_slot[l] = 1'b0;
          if (i_retry_done) begin
            if (i_retry_err) queue_nxt[i].err[l] = 1'b1;
          end else begin
            queue_nxt[i].wait_line[l] = 1'b1;
            queue_nxt[i].wait_id[l]   = i_retry_id;
          end
        end
      end
    end

    // a flush that removes any entry removes the youngest too
    if (gone != '0) begin
      count_nxt = gone_left;
    end else if (young_dead) begin
      count_nxt = count_r - 1'b1;
    end

    if (i_c2_replay && i_c2_served && !flush_hits_split(i_flush, i_squash, i_c2.ptr)) begin
      head_nxt  = head_r + 1'b1;
      count_nxt = count_nxt - 1'b1;
    end else if (i_c2_from_queue && i_c2_live) begin
      if (i_deliver_full) begin
        head_nxt  = head_r + 1'b1;
        count_nxt = count_nxt - 1'b1;
      end else begin
        queue_nxt[head_r] = c2_entry;
      end
    end else if (push_c2) begin
      queue_nxt[push_idx] = c2_entry;
      count_nxt = count_nxt + 1'b1;
    end

    // a following block copies the wait on the shared line
    prev = tail - 1'b1;
    held = i_hold;
    if ((count_r != '0) && (queue_r[prev].ptr == i_hold_prev)) begin
      held.wait_line[0] = queue_nxt[prev].wait_line[1];
      held.wait_id[0]   = queue_nxt[prev].wait_id[1];
      held.wait_slot[0] = queue_nxt[prev].wait_slot[1];
      held.slot[0]      = queue_nxt[prev].slot[1];
      held.wait_any     = queue_nxt[prev].wait_any;
      held.err[0]       = queue_nxt[prev].err[1];
    end
    if (push_hold) begin
      queue_nxt[push_idx] = held;
      count_nxt = count_nxt + 1'b1;
    end
  end

  assign push_c2   = !i_c2_from_queue && i_c2_live && !i_deliver_full;
  assign push_hold = i_hold_push && !flush_hits_split(i_flush, i_squash, i_hold.ptr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      young_r <= 1'b0;
    end else begin
      young_r <= push_c2 || push_hold;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_c2) young_idx_r <= i_c2.ptr[FTQ_IDX_W-1:0];
    else if (push_hold) young_idx_r <= i_hold.ptr[FTQ_IDX_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      count_r <= '0;
    end else begin
      head_r  <= head_nxt;
      count_r <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    queue_r <= queue_nxt;
  end

  a_depths_pow2 :
  assert property (@(posedge i_clk)
      ((QUEUE_DEPTH & (QUEUE_DEPTH - 1)) == 0) && ((RETRY_DEPTH & (RETRY_DEPTH - 1)) == 0));

  // listed lines are distinct
  logic retry_twice;
  always_comb begin
    retry_twice = 1'b0;
    for (int i = 0; i < RETRY_DEPTH; i++) begin
      for (int j = i + 1; j < RETRY_DEPTH; j++) begin
        if ((32'(RETRY_PTR_W'(32'(i) - 32'(retry_head_r))) < 32'(retry_count_r)) &&
            (32'(RETRY_PTR_W'(32'(j) - 32'(retry_head_r))) < 32'(retry_count_r)) &&
            (retry_r[i][RETRY_W-1:2] == retry_r[j][RETRY_W-1:2])) begin
          retry_twice = 1'b1;
        end
      end
    end
  end

  a_retry_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !retry_twice);

  // every slot that a queued block waits on is listed
  logic slot_unlisted;
  always_comb begin
    slot_unlisted = 1'b0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      for (int l = 0; l < 2; l++) begin
        if (present[i] && queue_r[i].wait_slot[l] &&
            (32'(RETRY_PTR_W'(queue_r[i].slot[l] - retry_head_r)) >= 32'(retry_count_r))) begin
          slot_unlisted = 1'b1;
        end
      end
    end
  end

  a_slot_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !slot_unlisted);

  a_retry_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(retry_count_r) <= RETRY_DEPTH);

  // the survivor count agrees with the flushed entries counted one by one
  a_flush_young_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (gone != '0) |-> (32'(count_r) - $countones(
      gone
  ) == 32'(gone_left)));

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= QUEUE_DEPTH);

  a_replay_is_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_c2_replay && i_c2_live) |-> (queue_r[head_r].ptr == i_c2.ptr));

  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hold_push |-> !(i_c2_live && !i_c2_from_queue));

  a_young_is_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      young_r |-> ((count_r != '0) && (queue_r[tail-1'b1].ptr[FTQ_IDX_W-1:0] == young_idx_r)));

  a_dead_not_replayed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (young_dead && i_c2_replay) |-> (queue_r[head_r].ptr[FTQ_IDX_W-1:0] != young_idx_r));

endmodule
