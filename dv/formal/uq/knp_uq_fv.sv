module knp_uq_fv
  import knp_pkg::*;
  import knp_uop_pkg::*;
#(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned DEC_LANES = 2,
    parameter int unsigned UC_LANES = 4,
    parameter int unsigned OUT_LANES = 2,
    parameter int unsigned WINDOW = 12
) (
    input logic i_clk,
    input logic i_rst_n,

    // free choices of the abstract ftq and the streams
    input logic               i_create,
    input logic               i_create_uc,
    input logic         [2:0] i_create_len,
    input logic               i_dec_valid,
    input logic         [2:0] i_dec_size,
    input logic               i_uc_valid,
    input logic         [2:0] i_uc_size,
    input logic               i_final_step,
    input logic               i_flush,
    input logic         [1:0] i_flush_kind,
    input knp_ftq_ptr_t       i_flush_dist,
    input logic               i_ready
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned STREAMS = 2;
  localparam int unsigned DEC = 0;
  localparam int unsigned UC = 1;
  localparam int unsigned MAX_LENGTH = 7;

  typedef logic [2:0] seq_t;

  // abstract ftq
  knp_ftq_ptr_t                 write_ptr_r;
  knp_ftq_ptr_t                 final_ptr_r;

  // one block in hand per stream
  logic         [  STREAMS-1:0] busy_r;
  knp_ftq_ptr_t [  STREAMS-1:0] block_r;
  seq_t         [  STREAMS-1:0] length_r;
  seq_t         [  STREAMS-1:0] progress_r;

  // next micro-op to be delivered and next to be written
  knp_ftq_ptr_t                 deliver_block_r;
  seq_t                         deliver_seq_r;
  knp_ftq_ptr_t                 write_block_r;
  seq_t                         write_seq_r;

  // dut ports
  logic         [  STREAMS-1:0] stream_valid;
  logic         [  STREAMS-1:0] stream_last;
  logic         [  STREAMS-1:0] stream_ready;
  seq_t         [  STREAMS-1:0] stream_size;
  logic         [DEC_LANES-1:0] dec_lane_valid;
  knp_uop_t     [DEC_LANES-1:0] dec_uop;
  logic         [ UC_LANES-1:0] uc_lane_valid;
  knp_uop_t     [ UC_LANES-1:0] uc_uop;
  knp_flush_t                   flush;
  logic                         out_valid;
  logic         [OUT_LANES-1:0] out_lane_valid;
  knp_uop_out_t [OUT_LANES-1:0] out_uop;
  logic         [    CNT_W-1:0] count;

  // checks
  logic                         deliver_ok;
  logic                         accept_ok;
  logic                         queue_ok;
  logic                         harness_ok;
  knp_ftq_ptr_t                 deliver_block_nxt;
  seq_t                         deliver_seq_nxt;

  function automatic knp_ftq_ptr_t distance(knp_ftq_ptr_t younger, knp_ftq_ptr_t older);
    return younger - older;
  endfunction

  function automatic seq_t clamp(logic [2:0] want, int unsigned lanes, seq_t left);
    seq_t n;
    n = (want == '0) ? 3'd1 : want;
    if (32'(n) > lanes) n = seq_t'(lanes);
    if (n > left) n = left;
    return n;
  endfunction

  // stimulus
  logic create;
  logic create_slot;
  seq_t create_length;
  logic final_step;
  logic do_flush;

  assign create_slot = i_create_uc;
  assign create_length = (i_create_len == '0) ? 3'd1 : i_create_len;
  assign create = i_create && !busy_r[create_slot] && !do_flush && (32'(distance(
      write_ptr_r, deliver_block_r
  )) < WINDOW);
  assign final_step = i_final_step && (final_ptr_r != write_ptr_r) && !do_flush;

  always_comb begin
    flush = '0;
    do_flush = 1'b0;
    if (i_flush) begin
      if (i_flush_kind[1]) begin
        // override of a block that is not final yet
        if (distance(write_ptr_r, final_ptr_r) > i_flush_dist) begin
          do_flush = 1'b1;
          flush.ptr = final_ptr_r + i_flush_dist;
          flush.inclusive = i_flush_kind[0];
        end
      end else if (distance(write_ptr_r, deliver_block_r) >= i_flush_dist) begin
        // back-end redirect naming a delivered or live block
        do_flush  = 1'b1;
        flush.all = 1'b1;
        flush.ptr = write_ptr_r - 1'b1 - i_flush_dist;
      end
    end
    flush.valid = do_flush;
  end

  // stream groups
  always_comb begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      seq_t want;
      want = (s == DEC) ? i_dec_size : i_uc_size;
      stream_size[s] = clamp(want, (s == DEC) ? DEC_LANES : UC_LANES, length_r[s] - progress_r[s]);
      stream_last[s] = (progress_r[s] + stream_size[s]) == length_r[s];
    end
    stream_valid[DEC] = busy_r[DEC] && i_dec_valid;
    stream_valid[UC] = busy_r[UC] && i_uc_valid;
    dec_lane_valid = '0;
    dec_uop = '0;
    for (int unsigned k = 0; k < DEC_LANES; k++) begin
      seq_t seq;
      seq = progress_r[DEC] + seq_t'(k);
      dec_lane_valid[k] = k < 32'(stream_size[DEC]);
      dec_uop[k].ptr = block_r[DEC];
      dec_uop[k].ofs = knp_ofs_t'(seq);
      dec_uop[k].op.word = (seq == length_r[DEC] - 1'b1);
    end
    uc_lane_valid = '0;
    uc_uop = '0;
    for (int unsigned k = 0; k < UC_LANES; k++) begin
      seq_t seq;
      seq = progress_r[UC] + seq_t'(k);
      uc_lane_valid[k] = k < 32'(stream_size[UC]);
      uc_uop[k].ptr = block_r[UC];
      uc_uop[k].ofs = knp_ofs_t'(seq);
      uc_uop[k].op.word = (seq == length_r[UC] - 1'b1);
      uc_uop[k].src_uc = 1'b1;
    end
  end

  knp_uq #(
      .DEPTH    (DEPTH),
      .DEC_LANES(DEC_LANES),
      .UC_LANES (UC_LANES),
      .OUT_LANES(OUT_LANES)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dec_valid     (stream_valid[DEC]),
      .i_dec_lane_valid(dec_lane_valid),
      .i_dec_uop       (dec_uop),
      .i_dec_last      (stream_last[DEC]),
      .o_dec_ready     (stream_ready[DEC]),
      .i_uc_valid      (stream_valid[UC]),
      .i_uc_lane_valid (uc_lane_valid),
      .i_uc_uop        (uc_uop),
      .i_uc_last       (stream_last[UC]),
      .o_uc_ready      (stream_ready[UC]),
      .i_flush         (flush),
      .i_final_ptr     (final_ptr_r),
      .i_csr           ('0),
      .i_pc_hi         ('0),
      .o_valid         (out_valid),
      .o_lane_valid    (out_lane_valid),
      .o_uop           (out_uop),
      .i_ready         (i_ready),
      .o_count         (count)
  );

  // delivered micro-ops follow the cursor, each one final
  always_comb begin
    knp_ftq_ptr_t block;
    seq_t seq;
    block = deliver_block_r;
    seq = deliver_seq_r;
    deliver_ok = 1'b1;
    if (out_valid && i_ready) begin
      for (int unsigned j = 0; j < OUT_LANES; j++) begin
        if (out_lane_valid[j]) begin
          if (out_uop[j].ftq_idx != block[FTQ_IDX_W-1:0]) deliver_ok = 1'b0;
          if (out_uop[j].ofs != knp_ofs_t'(seq)) deliver_ok = 1'b0;
          if (!ptr_younger(final_ptr_r, block)) deliver_ok = 1'b0;
          if (out_uop[j].op.word) begin
            block = block + 1'b1;
            seq   = '0;
          end else begin
            seq = seq + 1'b1;
          end
        end
      end
    end
    deliver_block_nxt = block;
    deliver_seq_nxt   = seq;
  end

  // a handshake off turn must be a discard of a flushed group
  always_comb begin
    accept_ok = 1'b1;
    for (int unsigned s = 0; s < STREAMS; s++) begin
      if (stream_valid[s] && stream_ready[s] && !flush_hits(flush, block_r[s])) begin
        if (block_r[s] != write_block_r) accept_ok = 1'b0;
      end
    end
  end

  // harness state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      final_ptr_r <= '0;
      busy_r <= '0;
      block_r <= '0;
      length_r <= '0;
      progress_r <= '0;
      deliver_block_r <= '0;
      deliver_seq_r <= '0;
      write_block_r <= '0;
      write_seq_r <= '0;
    end else begin
      deliver_block_r <= deliver_block_nxt;
      deliver_seq_r   <= deliver_seq_nxt;
      if (final_step) final_ptr_r <= final_ptr_r + 1'b1;

      for (int unsigned s = 0; s < STREAMS; s++) begin
        if (stream_valid[s] && stream_ready[s]) begin
          progress_r[s] <= progress_r[s] + stream_size[s];
          if (stream_last[s]) busy_r[s] <= 1'b0;
          if (block_r[s] == write_block_r && !flush_hits(flush, block_r[s])) begin
            write_seq_r <= write_seq_r + stream_size[s];
            if (stream_last[s]) begin
              write_block_r <= write_block_r + 1'b1;
              write_seq_r   <= '0;
            end
          end
        end
      end

      if (create) begin
        write_ptr_r <= write_ptr_r + 1'b1;
        busy_r[create_slot] <= 1'b1;
        block_r[create_slot] <= write_ptr_r;
        length_r[create_slot] <= create_length;
        progress_r[create_slot] <= '0;
      end

      if (do_flush) begin
        for (int unsigned s = 0; s < STREAMS; s++) begin
          if (flush_hits(flush, block_r[s])) busy_r[s] <= 1'b0;
        end
        if (flush.all) begin
          write_ptr_r <= flush.ptr + 1'b1;
          final_ptr_r <= flush.ptr + 1'b1;
          deliver_block_r <= flush.ptr + 1'b1;
          deliver_seq_r <= '0;
          write_block_r <= flush.ptr + 1'b1;
          write_seq_r <= '0;
        end else if (flush.inclusive) begin
          write_ptr_r <= flush.ptr;
          if (!ptr_younger(flush.ptr, write_block_r)) begin
            write_block_r <= flush.ptr;
            write_seq_r   <= '0;
          end
        end else begin
          write_ptr_r <= flush.ptr + 1'b1;
          if (ptr_younger(write_block_r, flush.ptr)) begin
            write_block_r <= flush.ptr + 1'b1;
            write_seq_r   <= '0;
          end
        end
      end
    end
  end

  // the queue holds exactly the micro-ops from the delivery cursor to the write cursor
  always_comb begin
    knp_uop_t entry;
    knp_uop_t next;
    queue_ok = (u_dut.expected_r == write_block_r) && (32'(u_dut.count_r) <= DEPTH) &&
               (u_dut.out_count_r <= u_dut.count_r) && (32'(u_dut.out_count_r) <= OUT_LANES) &&
               (count == u_dut.count_r) &&
               (u_dut.head_out_r == u_dut.head_r + IDX_W'(u_dut.out_count_r));
    entry = u_dut.entry_r[u_dut.head_r];
    if (u_dut.count_r != '0 && (entry.ptr != deliver_block_r ||
                                entry.ofs != knp_ofs_t'(deliver_seq_r)))
      queue_ok = 1'b0;
    if (u_dut.count_r == '0 && (deliver_block_r != write_block_r || deliver_seq_r != write_seq_r))
      queue_ok = 1'b0;
    entry = u_dut.entry_r[u_dut.head_r+IDX_W'(u_dut.count_r)-1'b1];
    if (u_dut.count_r != '0 && (entry.op.word ?
        (write_block_r != entry.ptr + 1'b1 || write_seq_r != '0) :
        (write_block_r != entry.ptr || knp_ofs_t'(write_seq_r) != entry.ofs + 1'b1)))
      queue_ok = 1'b0;
    for (int unsigned i = 0; i + 1 < DEPTH; i++) begin
      entry = u_dut.entry_r[u_dut.head_r+IDX_W'(i)];
      next  = u_dut.entry_r[u_dut.head_r+IDX_W'(i+1)];
      if (i + 1 < 32'(u_dut.count_r) && (entry.op.word ?
          (next.ptr != entry.ptr + 1'b1 || next.ofs != '0) :
          (next.ptr != entry.ptr || next.ofs != entry.ofs + 1'b1)))
        queue_ok = 1'b0;
    end
    for (int unsigned i = 0; i < DEPTH; i++) begin
      entry = u_dut.entry_r[u_dut.head_r+IDX_W'(i)];
      if (i < 32'(u_dut.count_r) && entry.ofs >= knp_ofs_t'(MAX_LENGTH)) queue_ok = 1'b0;
    end
    for (int unsigned j = 0; j < OUT_LANES; j++) begin
      entry = u_dut.entry_r[u_dut.head_r+IDX_W'(j)];
      if (u_dut.out_valid_r[j] != (j < 32'(u_dut.out_count_r))) queue_ok = 1'b0;
      if (u_dut.out_valid_r[j]) begin
        if (u_dut.out_ptr_r[j] != entry.ptr || out_uop[j].ofs != entry.ofs ||
            out_uop[j].op.word != entry.op.word || out_uop[j].ftq_idx != entry.ptr[FTQ_IDX_W-1:0])
          queue_ok = 1'b0;
        if (!ptr_younger(final_ptr_r, entry.ptr)) queue_ok = 1'b0;
      end
    end
  end

  // pointers stay inside the window, and each stream holds its own block
  always_comb begin
    harness_ok = (32'(distance(write_ptr_r, deliver_block_r)) <= WINDOW) &&
        (distance(final_ptr_r, deliver_block_r) <= distance(write_ptr_r, deliver_block_r)) &&
        (distance(write_block_r, deliver_block_r) <= distance(write_ptr_r, deliver_block_r)) &&
        !(final_ptr_r == deliver_block_r && deliver_seq_r != '0) &&
        (32'(distance(write_ptr_r, write_block_r)) <= 32'($countones(busy_r)));
    for (int unsigned s = 0; s < STREAMS; s++) begin
      if (busy_r[s]) begin
        if (distance(block_r[s], write_block_r) >= distance(write_ptr_r, write_block_r))
          harness_ok = 1'b0;
        if (length_r[s] == '0 || progress_r[s] >= length_r[s]) harness_ok = 1'b0;
        if (block_r[s] == write_block_r && progress_r[s] != write_seq_r) harness_ok = 1'b0;
        if (block_r[s] != write_block_r && progress_r[s] != '0) harness_ok = 1'b0;
      end
    end
    if (busy_r[DEC] && busy_r[UC] && block_r[DEC] == block_r[UC]) harness_ok = 1'b0;
    if (write_seq_r != '0 && !((busy_r[DEC] && block_r[DEC] == write_block_r) ||
                              (busy_r[UC] && block_r[UC] == write_block_r)))
      harness_ok = 1'b0;
  end

`ifdef FORMAL
  // the solver starts in reset
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
    if (i_rst_n) begin
      assert (deliver_ok);
      assert (accept_ok);
      assert (queue_ok);
      assert (harness_ok);
    end
  end
`else
  a_deliver_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deliver_ok);

  a_accept_in_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept_ok);

  a_queue_contents :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_ok);

  a_harness_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) harness_ok);
`endif

endmodule
