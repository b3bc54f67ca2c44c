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
    input  logic                            desc_push,
    input  gq_tx_desc_t                     desc,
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
    output logic                            desc_full,
    output logic                            span_full
);

  localparam int unsigned STAGES = D_TX;
  localparam int unsigned HOLD = STAGES - 2;
  localparam int unsigned DESC_W = $bits(gq_tx_desc_t);
  localparam int unsigned SPAN_W = $bits(gq_tx_span_t);

  // Skid register, so that tx_in_tready comes from flops
  logic                     skid_valid_q;
  gq_tx_beat_t              skid_q;

  // Beat stages, the last one drives tx_out
  logic        [STAGES-1:0] valid_q;
  gq_tx_beat_t              beat_q         [STAGES];
  logic        [STAGES-1:0] free;
  gq_tx_beat_t              in_beat;
  logic                     in_valid;
  logic                     out_free;
  logic                     move;
  logic                     may_leave;
  logic                     first_q;
  gq_tx_info_t              info_q;

  // Rewrite descriptors and early-leave spans, one per frame
  logic        [DESC_W-1:0] desc_head_bits;
  logic        [SPAN_W-1:0] span_head_bits;
  gq_tx_span_t              span_head;
  logic                     frame_moved;

  gq_tx_hfifo #(
      .WIDTH(DESC_W),
      .DEPTH(DESC_Q_DEPTH - 1)
  ) u_desc (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (desc_push),
      .push_data (desc),
      .pop       (frame_moved),
      .head_valid(desc_ready),
      .head      (desc_head_bits),
      .full      (desc_full)
  );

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
      .full      (span_full)
  );

  assign desc_head = gq_tx_desc_t'(desc_head_bits);
  assign span_head = gq_tx_span_t'(span_head_bits);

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
    if (frame_moved) info_q <= desc_head.info;
  end

  // Output port
  // Drop valid at once in reset, so the MAC takes no beat at the resetting edge
  assign tx_out_tvalid = rst_n && valid_q[STAGES-1];
  assign tx_out_tdata  = beat_q[STAGES-1].data;
  assign tx_out_tkeep  = beat_q[STAGES-1].keep;
  // Gate the flags with valid, because the output stage data flops have no reset
  assign tx_out_tlast  = tx_out_tvalid && beat_q[STAGES-1].last;
  assign tx_out_tuser  = TX_OUT_USER_W'(tx_out_tvalid && beat_q[STAGES-1].err);

  assign start         = tx_out_tvalid && tx_out_tready && beat_q[STAGES-1].idx == '0;
  assign done          = tx_out_tvalid && tx_out_tready && tx_out_tlast;
  assign done_err      = beat_q[STAGES-1].err;
  assign done_info     = info_q;

endmodule
