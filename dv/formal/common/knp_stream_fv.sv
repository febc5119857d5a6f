module knp_stream_fv
  import knp_pkg::*;
  import knp_uop_pkg::*;
#(
    parameter int unsigned DEC_LANES = 2,
    parameter int unsigned UC_LANES = 4,
    parameter int unsigned OUT_LANES = 2,
    parameter int unsigned MAX_LENGTH = 7,
    localparam int unsigned STREAMS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // free choices of the streams
    input logic       i_dec_valid,
    input logic [2:0] i_dec_size,
    input logic       i_uc_valid,
    input logic [2:0] i_uc_size,

    // new block in a free stream
    input logic               i_start,
    input logic               i_start_uc,
    input knp_ftq_ptr_t       i_start_ptr,
    input logic         [2:0] i_start_length,

    // predecode override of the block that a stream holds
    input logic       i_resize,
    input logic       i_resize_uc,
    input logic [2:0] i_resize_length,

    input knp_flush_t   i_flush,
    input knp_ftq_ptr_t i_next_ptr,

    // queue inputs
    output logic                     o_dec_valid,
    output logic     [DEC_LANES-1:0] o_dec_lane_valid,
    output knp_uop_t [DEC_LANES-1:0] o_dec_uop,
    output logic                     o_dec_last,
    input  logic                     i_dec_ready,
    output logic                     o_uc_valid,
    output logic     [ UC_LANES-1:0] o_uc_lane_valid,
    output knp_uop_t [ UC_LANES-1:0] o_uc_uop,
    output logic                     o_uc_last,
    input  logic                     i_uc_ready,

    // queue output
    input logic                         i_out_valid,
    input logic         [OUT_LANES-1:0] i_out_lane_valid,
    input knp_uop_out_t [OUT_LANES-1:0] i_out_uop,
    input logic                         i_out_ready,
    input knp_ftq_ptr_t                 i_final_ptr,
    input knp_flush_t                   i_hide,

    // stream state
    output logic         [STREAMS-1:0]      o_busy,
    output knp_ftq_ptr_t [STREAMS-1:0]      o_block,
    output logic         [STREAMS-1:0][2:0] o_size,

    // cursors
    output knp_ftq_ptr_t       o_deliver_block,
    output logic         [2:0] o_deliver_seq,
    output knp_ftq_ptr_t       o_write_block,
    output logic         [2:0] o_write_seq,

    // checks
    output logic o_deliver_ok,
    output logic o_accept_ok,
    output logic o_stream_ok
);

  localparam int unsigned DEC = 0;
  localparam int unsigned UC = 1;

  typedef logic [2:0] seq_t;

  // one block in hand per stream
  logic         [STREAMS-1:0] busy_r;
  knp_ftq_ptr_t [STREAMS-1:0] block_r;
  seq_t         [STREAMS-1:0] length_r;
  seq_t         [STREAMS-1:0] progress_r;

  // next micro-op to be delivered and next to be written
  knp_ftq_ptr_t               deliver_block_r;
  seq_t                       deliver_seq_r;
  knp_ftq_ptr_t               write_block_r;
  seq_t                       write_seq_r;
  knp_ftq_ptr_t               deliver_block_nxt;
  seq_t                       deliver_seq_nxt;

  logic         [STREAMS-1:0] stream_valid;
  logic         [STREAMS-1:0] stream_last;
  logic         [STREAMS-1:0] stream_ready;
  seq_t         [STREAMS-1:0] stream_size;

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

  function automatic seq_t block_length(logic [2:0] want);
    seq_t n;
    n = (want == '0) ? 3'd1 : want;
    if (32'(n) > MAX_LENGTH) n = seq_t'(MAX_LENGTH);
    return n;
  endfunction

  assign stream_ready[DEC] = i_dec_ready;
  assign stream_ready[UC]  = i_uc_ready;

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
    o_dec_lane_valid = '0;
    o_dec_uop = '0;
    for (int unsigned k = 0; k < DEC_LANES; k++) begin
      seq_t seq;
      seq = progress_r[DEC] + seq_t'(k);
      o_dec_lane_valid[k] = k < 32'(stream_size[DEC]);
      o_dec_uop[k].ptr = block_r[DEC];
      o_dec_uop[k].ofs = knp_ofs_t'(seq);
      o_dec_uop[k].pc = knp_vaddr_t'({seq, 1'b0});
      o_dec_uop[k].op.word = (seq == length_r[DEC] - 1'b1);
    end
    o_uc_lane_valid = '0;
    o_uc_uop = '0;
    for (int unsigned k = 0; k < UC_LANES; k++) begin
      seq_t seq;
      seq = progress_r[UC] + seq_t'(k);
      o_uc_lane_valid[k] = k < 32'(stream_size[UC]);
      o_uc_uop[k].ptr = block_r[UC];
      o_uc_uop[k].ofs = knp_ofs_t'(seq);
      o_uc_uop[k].pc = knp_vaddr_t'({seq, 1'b0});
      o_uc_uop[k].op.word = (seq == length_r[UC] - 1'b1);
      o_uc_uop[k].src_uc = 1'b1;
    end
  end

  assign o_dec_valid = stream_valid[DEC];
  assign o_dec_last  = stream_last[DEC];
  assign o_uc_valid  = stream_valid[UC];
  assign o_uc_last   = stream_last[UC];

  // delivered micro-ops follow the cursor, each one final
  always_comb begin
    knp_ftq_ptr_t block;
    seq_t seq;
    block = deliver_block_r;
    seq = deliver_seq_r;
    o_deliver_ok = 1'b1;
    if (i_out_valid && i_out_ready) begin
      for (int unsigned j = 0; j < OUT_LANES; j++) begin
        if (i_out_lane_valid[j]) begin
          if (i_out_uop[j].ftq_idx != block[FTQ_IDX_W-1:0]) o_deliver_ok = 1'b0;
          if (i_out_uop[j].ofs != knp_ofs_t'(seq)) o_deliver_ok = 1'b0;
          if (!ptr_younger(i_final_ptr, block) || flush_hits(i_hide, block)) o_deliver_ok = 1'b0;
          if (i_out_uop[j].op.word) begin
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
    o_accept_ok = 1'b1;
    for (int unsigned s = 0; s < STREAMS; s++) begin
      if (stream_valid[s] && stream_ready[s] && !flush_hits(i_flush, block_r[s])) begin
        if (block_r[s] != write_block_r) o_accept_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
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

      for (int unsigned s = 0; s < STREAMS; s++) begin
        if (stream_valid[s] && stream_ready[s]) begin
          progress_r[s] <= progress_r[s] + stream_size[s];
          if (stream_last[s]) busy_r[s] <= 1'b0;
          if (block_r[s] == write_block_r && !flush_hits(i_flush, block_r[s])) begin
            write_seq_r <= write_seq_r + stream_size[s];
            if (stream_last[s]) begin
              write_block_r <= write_block_r + 1'b1;
              write_seq_r   <= '0;
            end
          end
        end
      end

      // the new end is never behind what was sent
      if (i_resize) begin
        seq_t sent;
        seq_t length;
        sent = progress_r[i_resize_uc];
        if (stream_valid[i_resize_uc] && stream_ready[i_resize_uc]) begin
          sent = sent + stream_size[i_resize_uc];
        end
        length = (i_resize_length > sent) ? block_length(i_resize_length) : sent + 1'b1;
        if (sent != seq_t'(MAX_LENGTH)) length_r[i_resize_uc] <= length;
      end

      if (i_start) begin
        busy_r[i_start_uc] <= 1'b1;
        block_r[i_start_uc] <= i_start_ptr;
        length_r[i_start_uc] <= block_length(i_start_length);
        progress_r[i_start_uc] <= '0;
      end

      // cursors move back to the first block that the flush removes
      if (i_flush.valid) begin
        for (int unsigned s = 0; s < STREAMS; s++) begin
          if (flush_hits(i_flush, block_r[s])) busy_r[s] <= 1'b0;
        end
        if (i_flush.all) begin
          deliver_block_r <= i_flush.ptr + 1'b1;
          deliver_seq_r   <= '0;
          write_block_r   <= i_flush.ptr + 1'b1;
          write_seq_r     <= '0;
        end else if (i_flush.inclusive) begin
          if (!ptr_younger(i_flush.ptr, write_block_r)) begin
            write_block_r <= i_flush.ptr;
            write_seq_r   <= '0;
          end
        end else if (ptr_younger(write_block_r, i_flush.ptr)) begin
          write_block_r <= i_flush.ptr + 1'b1;
          write_seq_r   <= '0;
        end
      end
    end
  end

  // blocks in hand lie from the write cursor to the next block, each in one stream
  always_comb begin
    o_stream_ok = 32'(distance(i_next_ptr, write_block_r)) <= 32'($countones(busy_r));
    for (int unsigned s = 0; s < STREAMS; s++) begin
      if (busy_r[s]) begin
        if (distance(block_r[s], write_block_r) >= distance(i_next_ptr, write_block_r))
          o_stream_ok = 1'b0;
        if (length_r[s] == '0 || progress_r[s] >= length_r[s]) o_stream_ok = 1'b0;
        if (32'(length_r[s]) > MAX_LENGTH) o_stream_ok = 1'b0;
        if (block_r[s] == write_block_r && progress_r[s] != write_seq_r) o_stream_ok = 1'b0;
        if (block_r[s] != write_block_r && progress_r[s] != '0) o_stream_ok = 1'b0;
      end
    end
    if (busy_r[DEC] && busy_r[UC] && block_r[DEC] == block_r[UC]) o_stream_ok = 1'b0;
    if (write_seq_r != '0 && !((busy_r[DEC] && block_r[DEC] == write_block_r) ||
                              (busy_r[UC] && block_r[UC] == write_block_r)))
      o_stream_ok = 1'b0;
  end

  assign o_busy = busy_r;
  assign o_block = block_r;
  assign o_deliver_block = deliver_block_r;
  assign o_deliver_seq = deliver_seq_r;
  assign o_write_block = write_block_r;
  assign o_write_seq = write_seq_r;

  assign o_size = stream_size;

endmodule
