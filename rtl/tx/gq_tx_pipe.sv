// Elastic rewrite pipe

module gq_tx_pipe
  import gq_pkg::*;
  import gq_tx_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            push,
    input  gq_tx_beat_t                     push_beat,
    output logic                            room,
    input  logic                            span_push,
    input  gq_tx_span_t                     span,
    input  logic                            port_push,
    input  logic                            port_ptp,
    input  logic                            ts_push,
    input  gq_ptp_ts_t                      ts,
    input  logic                            note_push,
    input  gq_tx_note_t                     note,
    input  logic                            key_push,
    input  gq_tx_key_t                      key,
    input  logic                            fix_push,
    input  gq_tx_fix_t                      fix,
    input  logic                            fix_wide,
    output logic                            tx_out_tvalid,
    input  logic                            tx_out_tready,
    output logic        [       DATA_W-1:0] tx_out_tdata,
    output logic        [       KEEP_W-1:0] tx_out_tkeep,
    output logic                            tx_out_tlast,
    output logic        [TX_OUT_USER_W-1:0] tx_out_tuser,
    output logic                            start,
    output logic                            done,
    output logic                            done_err,
    output gq_tx_info_t                     done_info,
    output logic                            hold_valid,
    output gq_tx_beat_t                     hold_beat,
    output logic                            hold_move,
    output logic                            desc_ready,
    output gq_tx_desc_t                     desc_head,
    output logic                            span_ready,
    output logic                            port_ready,
    output logic                            ts_ready,
    output logic                            note_ready,
    output logic                            key_ready,
    output logic                            fix_ready,
    output logic                            span_full,
    output logic                            port_full,
    output logic                            ts_full,
    output logic                            note_full,
    output logic                            key_full,
    output logic                            fix_full,
    output logic        [  QUEUE_CNT_W-1:0] span_count,
    output logic        [  QUEUE_CNT_W-1:0] port_count,
    output logic        [  QUEUE_CNT_W-1:0] ts_count,
    output logic        [  QUEUE_CNT_W-1:0] note_count,
    output logic        [  QUEUE_CNT_W-1:0] key_count,
    output logic        [  QUEUE_CNT_W-1:0] fix_count,
    output logic        [  QUEUE_CNT_W-1:0] done_count
);

  localparam int unsigned SPAN_W = $bits(gq_tx_span_t);
  localparam int unsigned PTP_TS_W = $bits(gq_ptp_ts_t);
  localparam int unsigned NOTE_W = $bits(gq_tx_note_t);
  localparam int unsigned FRAME_KEY_W = $bits(gq_tx_key_t);
  localparam int unsigned FIX_W = $bits(gq_tx_fix_t);
  localparam int unsigned WIDE_CNT_W = $clog2(WIDE_Q_DEPTH + 1);

  // Beats wait in RAM, then in the read stage (the RAM output), the hold stage
  // and the output register. A beat is read READ_AGE cycles after it is
  // accepted at the earliest, so a gap-free frame takes exactly D_TX cycles.
  localparam int unsigned READ_AGE = D_TX - 3;
  localparam int unsigned HELD_MAX = D_TX;
  localparam int unsigned RING = 16;
  localparam int unsigned RING_W = $clog2(RING);
  localparam int unsigned RAM_DEPTH = 64;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned HELD_W = $clog2(HELD_MAX + 1);

  // Beat flags kept beside the RAM
  typedef struct packed {
    logic [BYTE_W-1:0] last_byte;
    logic              last;
    logic              err;
  } side_t;

  logic        [     RING_W-1:0] wr_ptr;
  logic        [     RING_W-1:0] rd_ptr;
  logic        [     HELD_W-1:0] ram_count;
  logic        [     HELD_W-1:0] held_count;
  logic                          full_q;
  logic        [   READ_AGE-2:0] young_q;
  logic        [     HELD_W-1:0] young_count;
  side_t                         side_q         [RING];
  logic                          read_valid_q;
  side_t                         read_side_q;
  logic        [     DATA_W-1:0] read_data;
  logic        [      IDX_W-1:0] next_idx_q;
  gq_tx_beat_t                   out_q;
  logic                          out_valid_q;
  logic                          eligible;
  logic                          read;
  logic                          read_free;
  logic                          hold_load;
  logic                          hold_free;
  logic                          out_free;
  logic                          move;
  logic                          may_leave;
  logic                          first_q;
  gq_tx_info_t                   info_q;

  // Per-frame queues, pushed as each part becomes known and popped together
  // when the last beat moves to the output register. The timestamp, key and
  // computed fields are queued only for frames of two beats or more.
  logic        [     SPAN_W-1:0] span_head_bits;
  logic        [   PTP_TS_W-1:0] ts_head_bits;
  logic        [     NOTE_W-1:0] note_head_bits;
  logic        [FRAME_KEY_W-1:0] key_head_bits;
  logic        [      FIX_W-1:0] fix_head_bits;
  logic        [ WIDE_CNT_W-1:0] ts_total;
  logic        [ WIDE_CNT_W-1:0] key_total;
  logic        [ WIDE_CNT_W-1:0] fix_total;
  gq_tx_span_t                   span_head;
  logic                          port_head;
  gq_tx_note_t                   note_head;
  gq_tx_key_t                    key_head;
  gq_tx_fix_t                    fix_head;
  logic                          frame_moved;
  logic                          wide_moved;
  logic        [QUEUE_CNT_W-1:0] done_next;

  gq_tx_hfifo #(
      .WIDTH(SPAN_W),
      .DEPTH(DESC_Q_DEPTH - 1)
  ) u_span (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (span_push),
      .push_data (span),
      .pop       (frame_moved),
      .head_valid(span_ready),
      .head      (span_head_bits),
      .full      (span_full),
      .count     (span_count)
  );

  gq_tx_hfifo #(
      .WIDTH(1),
      .DEPTH(DESC_Q_DEPTH - 1)
  ) u_port (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (port_push),
      .push_data (port_ptp),
      .pop       (frame_moved),
      .head_valid(port_ready),
      .head      (port_head),
      .full      (port_full),
      .count     (port_count)
  );

  gq_tx_hfifo #(
      .WIDTH(NOTE_W),
      .DEPTH(DESC_Q_DEPTH - 1)
  ) u_note (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (note_push),
      .push_data (note),
      .pop       (frame_moved),
      .head_valid(note_ready),
      .head      (note_head_bits),
      .full      (note_full),
      .count     (note_count)
  );

  gq_tx_hfifo #(
      .WIDTH(PTP_TS_W),
      .DEPTH(WIDE_Q_DEPTH - 1)
  ) u_ts (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (ts_push),
      .push_data (ts),
      .pop       (wide_moved),
      .head_valid(ts_ready),
      .head      (ts_head_bits),
      .full      (ts_full),
      .count     (ts_total)
  );

  gq_tx_hfifo #(
      .WIDTH(FRAME_KEY_W),
      .DEPTH(WIDE_Q_DEPTH - 1)
  ) u_key (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (key_push),
      .push_data (key),
      .pop       (wide_moved),
      .head_valid(key_ready),
      .head      (key_head_bits),
      .full      (key_full),
      .count     (key_total)
  );

  gq_tx_hfifo #(
      .WIDTH(FIX_W),
      .DEPTH(WIDE_Q_DEPTH - 1)
  ) u_fix (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (fix_push && fix_wide),
      .push_data (fix),
      .pop       (wide_moved),
      .head_valid(fix_ready),
      .head      (fix_head_bits),
      .full      (fix_full),
      .count     (fix_total)
  );

  assign ts_count  = QUEUE_CNT_W'(ts_total);
  assign key_count = QUEUE_CNT_W'(key_total);
  assign fix_count = QUEUE_CNT_W'(fix_total);
  assign span_head = gq_tx_span_t'(span_head_bits);
  assign note_head = gq_tx_note_t'(note_head_bits);
  assign key_head  = gq_tx_key_t'(key_head_bits);
  assign fix_head  = gq_tx_fix_t'(fix_head_bits);

  // Count the frames whose compute stages have finished
  assign done_next = done_count + QUEUE_CNT_W'(fix_push) - QUEUE_CNT_W'(frame_moved);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_count <= '0;
      desc_ready <= 1'b0;
    end else begin
      done_count <= done_next;
      desc_ready <= done_next != '0;
    end
  end

  // The rewrite of the head frame is final once its computed fields arrive
  always_comb begin
    desc_head.corr_en = note_head.wide && fix_head.corr_en;
    desc_head.ts_en   = note_head.ts_en;
    desc_head.csum_en = note_head.csum_en;
    desc_head.off_idx = note_head.off_idx;
    desc_head.ts      = gq_ptp_ts_t'(ts_head_bits);
    desc_head.csum    = fix_head.csum;
    desc_head.corr    = fix_head.corr;
  end

  // Count the beats of the last READ_AGE - 1 cycles, which may not be read yet
  always_ff @(posedge clk) begin
    if (!rst_n) young_q <= '0;
    else young_q <= {young_q[READ_AGE-3:0], push};
  end

  assign young_count = HELD_W'($countones(young_q));

  // A beat ahead of the first changed beat, or of a frame that is known not to
  // be PTP, leaves without waiting for the parse. The last beat always waits,
  // because the frame events need the parse result.
  assign may_leave = desc_ready || (span_ready && !hold_beat.last
      && (!span_head.may || hold_beat.idx < span_head.first || (port_ready && !port_head)));
  assign out_free = !out_valid_q || tx_out_tready;
  assign move = hold_valid && out_free && may_leave;
  assign hold_move = move;
  assign frame_moved = move && hold_beat.last;
  assign wide_moved = frame_moved && note_head.wide;

  // Each stage takes a beat when it is empty or its own beat moves on
  assign hold_free = !hold_valid || move;
  assign hold_load = read_valid_q && hold_free;
  assign read_free = !read_valid_q || hold_free;
  assign eligible = ram_count > young_count;
  assign read = eligible && read_free;
  assign room = !full_q;

  // Beat data in RAM, flags in flops. Only the first RING words of the
  // macro are used, 64 is its smallest depth.
  gq_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(RAM_DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(RAM_ADDR_W'(wr_ptr)),
      .wr_data(push_beat.data),
      .rd_en  (read),
      .rd_addr(RAM_ADDR_W'(rd_ptr)),
      .rd_data(read_data)
  );

  always_ff @(posedge clk) begin
    if (push)
      side_q[wr_ptr] <= '{
          last_byte: push_beat.last_byte,
          last: push_beat.last,
          err: push_beat.err
      };
    if (read) read_side_q <= side_q[rd_ptr];
  end

  // Pointers, counts and stage valids
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr       <= '0;
      rd_ptr       <= '0;
      ram_count    <= '0;
      held_count   <= '0;
      full_q       <= 1'b0;
      read_valid_q <= 1'b0;
      hold_valid   <= 1'b0;
      out_valid_q  <= 1'b0;
      next_idx_q   <= '0;
    end else begin
      if (push) wr_ptr <= wr_ptr + 1'b1;
      if (read) rd_ptr <= rd_ptr + 1'b1;
      ram_count    <= ram_count + HELD_W'(push) - HELD_W'(read);
      held_count   <= held_count + HELD_W'(push) - HELD_W'(move);
      full_q       <= held_count + HELD_W'(push) - HELD_W'(move) == HELD_W'(HELD_MAX);
      read_valid_q <= read || (read_valid_q && !hold_load);
      hold_valid   <= hold_load || (hold_valid && !move);
      if (out_free) out_valid_q <= move;
      if (hold_load) begin
        next_idx_q <= read_side_q.last ? '0 : (next_idx_q == IDX_MAX ? IDX_MAX : next_idx_q + 1'b1);
      end
    end
  end

  // The read side counts its own beat positions
  logic unused_idx;
  assign unused_idx = ^push_beat.idx;

  // Patch the beat that moves into the output register
  logic [DATA_W-1:0] patched;

  gq_tx_patch u_patch (
      .apply   (desc_ready),
      .desc    (desc_head),
      .idx     (hold_beat.idx),
      .data_in (hold_beat.data),
      .data_out(patched)
  );

  always_ff @(posedge clk) begin
    if (hold_load) begin
      hold_beat.data      <= read_data;
      hold_beat.last_byte <= read_side_q.last_byte;
      hold_beat.last      <= read_side_q.last;
      hold_beat.err       <= read_side_q.err;
      hold_beat.idx       <= next_idx_q;
    end
    if (move) begin
      out_q      <= hold_beat;
      out_q.data <= patched;
      out_q.err  <= hold_beat.last && (hold_beat.err || first_q);
    end
  end

  // Mark the first frame after reset, and keep the frame facts with its last beat
  always_ff @(posedge clk) begin
    if (!rst_n) first_q <= 1'b1;
    else if (frame_moved) first_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (frame_moved) begin
      info_q.cls      <= note_head.cls;
      info_q.two_step <= note_head.two_step;
      info_q.domain   <= note_head.domain;
      info_q.seq_id   <= note_head.wide ? key_head.seq_id : '0;
      info_q.src_port <= note_head.wide ? key_head.src_port : '0;
      info_q.corr     <= fix_head.corr;
      info_q.ts_req   <= note_head.ts_req;
    end
  end

  // Output port
  // Drop valid at once in reset, so the MAC takes no beat at the resetting edge
  assign tx_out_tvalid = rst_n && out_valid_q;
  assign tx_out_tdata  = out_q.data;
  assign tx_out_tkeep  = last_byte_keep(out_q.last_byte);
  // Gate the flags with valid, because the output stage data flops have no reset
  assign tx_out_tlast  = tx_out_tvalid && out_q.last;
  assign tx_out_tuser  = TX_OUT_USER_W'(tx_out_tvalid && out_q.err);

  assign start         = tx_out_tvalid && tx_out_tready && out_q.idx == '0;
  assign done          = tx_out_tvalid && tx_out_tready && tx_out_tlast;
  assign done_err      = out_q.err;
  assign done_info     = info_q;

endmodule
