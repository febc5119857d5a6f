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
    input knp_flush_t         i_redirect_squash,
    input knp_ftq_ptr_t       i_redirect_final,
    input logic               i_ready
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned BLOCKS = (DEPTH < FTQ_DEPTH) ? DEPTH : FTQ_DEPTH;
  localparam int unsigned BLK_W = $clog2(BLOCKS);
  localparam int unsigned STREAMS = 2;
  localparam int unsigned DEC = 0;
  localparam int unsigned UC = 1;
  localparam int unsigned MAX_LENGTH = 7;

  typedef logic [2:0] seq_t;

  // abstract ftq
  knp_ftq_ptr_t                 write_ptr_r;
  knp_ftq_ptr_t                 final_ptr_r;

  // stream model
  logic         [  STREAMS-1:0] busy;
  knp_ftq_ptr_t [  STREAMS-1:0] block;
  knp_ftq_ptr_t                 deliver_block;
  seq_t                         deliver_seq;
  knp_ftq_ptr_t                 write_block;
  seq_t                         write_seq;

  // dut ports
  logic         [  STREAMS-1:0] stream_valid;
  logic         [  STREAMS-1:0] stream_last;
  logic         [  STREAMS-1:0] stream_ready;
  logic         [DEC_LANES-1:0] dec_lane_valid;
  knp_uop_t     [DEC_LANES-1:0] dec_uop;
  logic         [ UC_LANES-1:0] uc_lane_valid;
  knp_uop_t     [ UC_LANES-1:0] uc_uop;
  knp_flush_t                   flush;
  knp_flush_t                   squash;
  knp_ftq_ptr_t                 final_ptr;
  logic                         out_valid;
  logic         [OUT_LANES-1:0] out_lane_valid;
  knp_uop_out_t [OUT_LANES-1:0] out_uop;
  logic         [    CNT_W-1:0] count;

  // checks
  logic                         deliver_ok;
  logic                         accept_ok;
  logic                         queue_ok;
  logic                         stream_ok;
  logic                         harness_ok;

  function automatic knp_ftq_ptr_t distance(knp_ftq_ptr_t younger, knp_ftq_ptr_t older);
    return younger - older;
  endfunction

  // stimulus
  logic create;
  logic create_slot;
  logic final_step;
  logic do_flush;

  assign create_slot = i_create_uc;
  assign create = i_create && !busy[create_slot] && !do_flush && (32'(distance(
      write_ptr_r, deliver_block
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
      end else if (distance(write_ptr_r, deliver_block) >= i_flush_dist) begin
        // back-end redirect naming a delivered or live block
        do_flush  = 1'b1;
        flush.all = 1'b1;
        flush.ptr = write_ptr_r - 1'b1 - i_flush_dist;
      end
    end
    flush.valid = do_flush;
  end

  // squash and final pointer are free beside a back-end redirect
  always_comb begin
    squash = flush;
    final_ptr = final_ptr_r;
    if (flush.valid && flush.all) begin
      squash = i_redirect_squash;
      squash.all = 1'b0;
      final_ptr = i_redirect_final;
    end
  end

  knp_stream_fv #(
      .DEC_LANES (DEC_LANES),
      .UC_LANES  (UC_LANES),
      .OUT_LANES (OUT_LANES),
      .MAX_LENGTH(MAX_LENGTH)
  ) u_streams (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dec_valid     (i_dec_valid),
      .i_dec_size      (i_dec_size),
      .i_uc_valid      (i_uc_valid),
      .i_uc_size       (i_uc_size),
      .i_start         (create),
      .i_start_uc      (create_slot),
      .i_start_ptr     (write_ptr_r),
      .i_start_length  (i_create_len),
      .i_resize        (1'b0),
      .i_resize_uc     (1'b0),
      .i_resize_length ('0),
      .i_flush         (flush),
      .i_next_ptr      (write_ptr_r),
      .o_dec_valid     (stream_valid[DEC]),
      .o_dec_lane_valid(dec_lane_valid),
      .o_dec_uop       (dec_uop),
      .o_dec_last      (stream_last[DEC]),
      .i_dec_ready     (stream_ready[DEC]),
      .o_uc_valid      (stream_valid[UC]),
      .o_uc_lane_valid (uc_lane_valid),
      .o_uc_uop        (uc_uop),
      .o_uc_last       (stream_last[UC]),
      .i_uc_ready      (stream_ready[UC]),
      .i_out_valid     (out_valid),
      .i_out_lane_valid(out_lane_valid),
      .i_out_uop       (out_uop),
      .i_out_ready     (i_ready),
      .i_final_ptr     (final_ptr_r),
      .i_hide          ('0),
      .o_busy          (busy),
      .o_block         (block),
      .o_size          (),
      .o_deliver_block (deliver_block),
      .o_deliver_seq   (deliver_seq),
      .o_write_block   (write_block),
      .o_write_seq     (write_seq),
      .o_deliver_ok    (deliver_ok),
      .o_accept_ok     (accept_ok),
      .o_stream_ok     (stream_ok)
  );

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
      .i_redirect_valid(flush.valid && flush.all),
      .i_flush         (flush),
      .i_squash        (squash),
      .i_final_ptr     (final_ptr),
      .i_trim_valid    (1'b0),
      .i_trim          ('0),
      .o_trim_fail     (),
      .i_csr           ('0),
      .i_pc_hi         ('0),
      .o_valid         (out_valid),
      .o_lane_valid    (out_lane_valid),
      .o_uop           (out_uop),
      .i_ready         (i_ready),
      .o_count         (count)
  );

  // abstract ftq state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      final_ptr_r <= '0;
    end else begin
      if (final_step) final_ptr_r <= final_ptr_r + 1'b1;
      if (create) write_ptr_r <= write_ptr_r + 1'b1;
      if (do_flush) begin
        if (flush.all) begin
          write_ptr_r <= flush.ptr + 1'b1;
          final_ptr_r <= flush.ptr + 1'b1;
        end else if (flush.inclusive) begin
          write_ptr_r <= flush.ptr;
        end else begin
          write_ptr_r <= flush.ptr + 1'b1;
        end
      end
    end
  end

  // the queue holds exactly the micro-ops from the delivery cursor to the write cursor
  always_comb begin
    knp_uq_entry_t entry;
    knp_uq_entry_t next;
    queue_ok = (u_dut.expected_r == write_block) && (32'(u_dut.count_r) <= DEPTH) &&
               (u_dut.out_count_r <= u_dut.count_r) && (32'(u_dut.out_count_r) <= OUT_LANES) &&
               (count == u_dut.count_r) &&
               (u_dut.head_out_r == u_dut.head_r + IDX_W'(u_dut.out_count_r));
    entry = u_dut.entry_r[u_dut.head_r];
    if (u_dut.count_r != '0 && (entry.ptr != deliver_block || entry.ofs != knp_ofs_t'(deliver_seq)))
      queue_ok = 1'b0;
    if (u_dut.count_r == '0 && (deliver_block != write_block || deliver_seq != write_seq))
      queue_ok = 1'b0;
    entry = u_dut.entry_r[u_dut.head_r+IDX_W'(u_dut.count_r)-1'b1];
    if (u_dut.count_r != '0 && (entry.op.word ?
        (write_block != entry.ptr + 1'b1 || write_seq != '0) :
        (write_block != entry.ptr || knp_ofs_t'(write_seq) != entry.ofs + 1'b1)))
      queue_ok = 1'b0;
    for (int unsigned i = 0; i + 1 < DEPTH; i++) begin
      entry = u_dut.entry_r[u_dut.head_r+IDX_W'(i)];
      next  = u_dut.entry_r[u_dut.head_r+IDX_W'(i+1)];
      if (i + 1 < 32'(u_dut.count_r) && (entry.op.word ?
          (next.ptr != entry.ptr + 1'b1 || next.ofs != '0) :
          (next.ptr != entry.ptr || next.ofs != entry.ofs + 1'b1)))
        queue_ok = 1'b0;
    end
    // the recorded end of every block in the ring is the position after its last entry
    for (int unsigned i = 0; i < DEPTH; i++) begin
      entry = u_dut.entry_r[u_dut.head_r+IDX_W'(i)];
      next  = u_dut.entry_r[u_dut.head_r+IDX_W'(i+1)];
      if (i < 32'(u_dut.count_r) && (i + 1 == 32'(u_dut.count_r) || next.ptr != entry.ptr) &&
          u_dut.end_r[entry.ptr[BLK_W-1:0]] != u_dut.head_r + IDX_W'(i + 1))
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
        if (u_dut.out_entry_r[j].ptr != entry.ptr || out_uop[j].ofs != entry.ofs ||
            out_uop[j].op.word != entry.op.word || out_uop[j].ftq_idx != entry.ptr[FTQ_IDX_W-1:0])
          queue_ok = 1'b0;
        if (!ptr_younger(final_ptr_r, entry.ptr)) queue_ok = 1'b0;
      end
    end
  end

  // pointers stay inside the window, and each stream holds its own block
  assign harness_ok = stream_ok && (32'(distance(
      write_ptr_r, deliver_block
  )) <= WINDOW) && (distance(
      final_ptr_r, deliver_block
  ) <= distance(
      write_ptr_r, deliver_block
  )) && (distance(
      write_block, deliver_block
  ) <= distance(
      write_ptr_r, deliver_block
  )) && !(final_ptr_r == deliver_block && deliver_seq != '0);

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
