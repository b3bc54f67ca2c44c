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
    input  logic                            ts_push,
    input  gq_ptp_ts_t                      ts,
    input  logic                            note_push,
    input  gq_tx_note_t                     note,
    input  logic                            fix_push,
    input  gq_tx_fix_t                      fix,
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
    output logic                            ts_ready,
    output logic                            note_ready,
    output logic                            span_full,
    output logic                            ts_full,
    output logic                            note_full,
    output logic                            fix_full,
    output logic        [  QUEUE_CNT_W-1:0] span_count,
    output logic        [  QUEUE_CNT_W-1:0] ts_count,
    output logic        [  QUEUE_CNT_W-1:0] note_count,
    output logic        [  QUEUE_CNT_W-1:0] fix_count
);

  localparam int unsigned STAGES = D_TX;
  localparam int unsigned HOLD = STAGES - 2;
  localparam int unsigned SPAN_W = $bits(gq_tx_span_t);
  localparam int unsigned PTP_TS_W = $bits(gq_ptp_ts_t);
  localparam int unsigned NOTE_W = $bits(gq_tx_note_t);
  localparam int unsigned FIX_W = $bits(gq_tx_fix_t);

  // Skid register, so that tx_in_tready comes from flops
  logic                       skid_valid_q;
  gq_tx_beat_t                skid_q;

  // Beat stages, the last one drives tx_out
  logic        [  STAGES-1:0] valid_q;
  gq_tx_beat_t                beat_q         [STAGES];
  logic        [  STAGES-1:0] free;
  gq_tx_beat_t                in_beat;
  logic                       in_valid;
  logic                       out_free;
  logic                       move;
  logic                       may_leave;
  logic                       first_q;
  gq_tx_info_t                info_q;

  // Per-frame queues, pushed as each part becomes known and popped together
  // when the last beat moves to the output register
  logic        [  SPAN_W-1:0] span_head_bits;
  logic        [PTP_TS_W-1:0] ts_head_bits;
  logic        [  NOTE_W-1:0] note_head_bits;
  logic        [   FIX_W-1:0] fix_head_bits;
  gq_tx_span_t                span_head;
  gq_tx_note_t                note_head;
  gq_tx_fix_t                 fix_head;
  logic                       frame_moved;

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
      .WIDTH(PTP_TS_W),
      .DEPTH(DESC_Q_DEPTH - 1)
  ) u_ts (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (ts_push),
      .push_data (ts),
      .pop       (frame_moved),
      .head_valid(ts_ready),
      .head      (ts_head_bits),
      .full      (ts_full),
      .count     (ts_count)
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
      .WIDTH(FIX_W),
      .DEPTH(DESC_Q_DEPTH - 1)
  ) u_fix (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (fix_push),
      .push_data (fix),
      .pop       (frame_moved),
      .head_valid(desc_ready),
      .head      (fix_head_bits),
      .full      (fix_full),
      .count     (fix_count)
  );

  assign span_head = gq_tx_span_t'(span_head_bits);
  assign note_head = gq_tx_note_t'(note_head_bits);
  assign fix_head  = gq_tx_fix_t'(fix_head_bits);

  // The rewrite of the head frame is final once its computed fields arrive
  always_comb begin
    desc_head.corr_en = fix_head.corr_en;
    desc_head.ts_en   = note_head.ts_en;
    desc_head.csum_en = note_head.csum_en;
    desc_head.off_idx = note_head.off_idx;
    desc_head.ts      = gq_ptp_ts_t'(ts_head_bits);
    desc_head.csum    = fix_head.csum;
    desc_head.corr    = fix_head.corr;
  end

  // A beat ahead of the first changed beat leaves without waiting for the parse.
  // The last beat always waits, because the frame events need the parse result.
  assign hold_valid = valid_q[HOLD];
  assign hold_beat = beat_q[HOLD];
  assign may_leave = desc_ready
      || (span_ready && !hold_beat.last && (!span_head.may || hold_beat.idx < span_head.first));
  assign out_free = !valid_q[STAGES-1] || tx_out_tready;
  assign move = hold_valid && out_free && may_leave;
  assign hold_move = move;
  assign frame_moved = move && hold_beat.last;

  // A stage is free at the end of the cycle when it is empty or its beat moves on
  always_comb begin
    free[STAGES-1] = out_free;
    free[HOLD] = !valid_q[HOLD] || move;
    for (int s = int'(HOLD) - 1; s >= 0; s--) free[s] = !valid_q[s] || free[s+1];
  end

  assign room     = !skid_valid_q;
  assign in_valid = skid_valid_q || push;
  assign in_beat  = skid_valid_q ? skid_q : push_beat;

  // Patch the beat that moves into the output register
  logic [DATA_W-1:0] patched;

  gq_tx_patch u_patch (
      .apply   (desc_ready),
      .desc    (desc_head),
      .idx     (hold_beat.idx),
      .data_in (hold_beat.data),
      .data_out(patched)
  );

  // Advance the stages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
      valid_q      <= '0;
    end else begin
      skid_valid_q <= (skid_valid_q || push) && !free[0];
      if (free[0]) valid_q[0] <= in_valid;
      for (int s = 1; s <= int'(HOLD); s++) begin
        if (free[s]) valid_q[s] <= valid_q[s-1];
      end
      if (out_free) valid_q[STAGES-1] <= move;
    end
  end

  always_ff @(posedge clk) begin
    if (push && !free[0]) skid_q <= push_beat;
    if (free[0]) beat_q[0] <= in_beat;
    for (int s = 1; s <= int'(HOLD); s++) begin
      if (free[s]) beat_q[s] <= beat_q[s-1];
    end
    if (move) begin
      beat_q[STAGES-1]      <= hold_beat;
      beat_q[STAGES-1].data <= patched;
      beat_q[STAGES-1].err  <= hold_beat.last && (hold_beat.err || first_q);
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
      info_q.seq_id   <= note_head.seq_id;
      info_q.src_port <= note_head.src_port;
      info_q.corr     <= fix_head.corr;
      info_q.ts_req   <= note_head.ts_req;
    end
  end

  // Output port
  // Drop valid at once in reset, so the MAC takes no beat at the resetting edge
  assign tx_out_tvalid = rst_n && valid_q[STAGES-1];
  assign tx_out_tdata  = beat_q[STAGES-1].data;
  assign tx_out_tkeep  = last_byte_keep(beat_q[STAGES-1].last_byte);
  // Gate the flags with valid, because the output stage data flops have no reset
  assign tx_out_tlast  = tx_out_tvalid && beat_q[STAGES-1].last;
  assign tx_out_tuser  = TX_OUT_USER_W'(tx_out_tvalid && beat_q[STAGES-1].err);

  assign start         = tx_out_tvalid && tx_out_tready && beat_q[STAGES-1].idx == '0;
  assign done          = tx_out_tvalid && tx_out_tready && tx_out_tlast;
  assign done_err      = beat_q[STAGES-1].err;
  assign done_info     = info_q;

endmodule
