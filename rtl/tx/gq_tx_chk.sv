// Egress path checker

module gq_tx_chk
  import gq_pkg::*;
  import gq_tx_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     tx_in_tvalid,
    input logic                     tx_in_tready,
    input logic                     tx_out_tvalid,
    input logic                     tx_out_tready,
    input logic [       DATA_W-1:0] tx_out_tdata,
    input logic [       KEEP_W-1:0] tx_out_tkeep,
    input logic                     tx_out_tlast,
    input logic [TX_OUT_USER_W-1:0] tx_out_tuser,
    input logic                     inj_valid,
    input logic                     inj_ready,
    input logic [       CORR_W-1:0] inj_delta,
    input logic                     tpl_valid,
    input logic                     tpl_last,
    input logic                     tpl_parse_valid,
    input logic                     mreq_valid,
    input logic                     evt_valid,
    input logic                     sync,
    input logic                     busy,
    input logic                     cur_inj,
    input logic                     acc_valid,
    input logic                     acc_tmpl,
    input logic                     acc_last,
    input logic [       KEEP_W-1:0] acc_keep,
    input logic [       BYTE_W-1:0] acc_last_byte,
    input logic                     frame_push,
    input logic                     frame_full,
    input logic [  QUEUE_CNT_W-1:0] frame_count,
    input logic                     frame_empty,
    input logic                     parse_valid,
    input logic                     operand_stale,
    input logic                     ts_push,
    input logic                     ts_full,
    input logic                     note_push,
    input logic                     note_full,
    input logic                     note_wide,
    input logic                     note_ts_en,
    input logic                     note_csum_en,
    input logic                     parse_ptp,
    input logic [             95:0] parse_key,
    input logic                     key_push,
    input logic                     key_full,
    input logic                     fix_push,
    input logic                     fix_wide,
    input logic                     fix_corr_en,
    input logic                     fix_full,
    input logic                     compute_s1,
    input logic                     compute_s2,
    input logic                     span_push,
    input logic                     span_full,
    input logic [  QUEUE_CNT_W-1:0] span_count,
    input logic [  QUEUE_CNT_W-1:0] ts_count,
    input logic [  QUEUE_CNT_W-1:0] note_count,
    input logic [  QUEUE_CNT_W-1:0] key_count,
    input logic [  QUEUE_CNT_W-1:0] fix_count,
    input logic [  QUEUE_CNT_W-1:0] done_count,
    input logic                     pipe_full,
    input logic [  QUEUE_CNT_W-1:0] held_count,
    input logic [  QUEUE_CNT_W-1:0] ram_count,
    input logic                     read_valid,
    input logic                     pipe_read,
    input logic                     hold_valid,
    input logic                     hold_last,
    input logic                     hold_move,
    input logic                     desc_ready,
    input logic                     ts_ready,
    input logic                     note_ready,
    input logic                     key_ready,
    input logic                     fix_ready,
    input logic                     head_wide,
    input logic                     desc_corr_en,
    input logic                     desc_ts_en,
    input logic                     desc_csum_en,
    input logic [    OFF_IDX_W-1:0] desc_off_idx,
    input logic                     span_ready,
    input logic                     port_push,
    input logic                     port_full,
    input logic                     port_ready,
    input logic                     port_ptp,
    input logic [  QUEUE_CNT_W-1:0] port_count,
    input logic                     head_ptp
);

  // First beat of the frame that the head descriptor changes
  logic [      6:0] first_halfword;
  logic [IDX_W-1:0] first_changed;
  logic             unused_halfword;

  always_comb begin
    first_halfword = 7'(HW_TS) + {1'b0, desc_off_idx, 1'b0};
    if (desc_corr_en) first_halfword = 7'(HW_CORR) + {1'b0, desc_off_idx, 1'b0};
    if (desc_csum_en) first_halfword = 7'(HW_CSUM) + {1'b0, desc_off_idx, 1'b0};
    first_changed = first_halfword[6:4];
  end

  assign unused_halfword = ^first_halfword[3:0];

  // Count the beats of the head frame that left before its descriptor
  logic [IDX_W-1:0] early_q;

  always_ff @(posedge clk) begin
    if (!rst_n) early_q <= '0;
    else if (hold_move && hold_last) early_q <= '0;
    else if (hold_move && !desc_ready && early_q != IDX_MAX) early_q <= early_q + 1'b1;
  end

  // Reset
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !tx_in_tready && !inj_ready && !tx_out_tvalid);
  a_valid_after_reset :
  assert property (@(posedge clk) !rst_n |=> !tx_out_tvalid && !tpl_valid && !mreq_valid && !evt_valid);
  a_ready_first_cycle :
  assert property (@(posedge clk) !rst_n ##1 rst_n |-> tx_in_tready);

  // Output handshake holds its beat
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_out_tvalid && !tx_out_tready |=> tx_out_tvalid && $stable(
      tx_out_tdata
  ) && $stable(
      tx_out_tkeep
  ) && $stable(
      tx_out_tlast
  ) && $stable(
      tx_out_tuser
  ));
  a_out_user_last :
  assert property (@(posedge clk) disable iff (!rst_n) tx_out_tvalid && !tx_out_tlast |-> tx_out_tuser == '0);

  // Merge
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(sync && tx_in_tvalid && tx_in_tready && inj_valid && inj_ready));
  a_inj_blocks_tx :
  assert property (@(posedge clk) disable iff (!rst_n) busy && cur_inj |-> !tx_in_tready);
  a_tx_blocks_inj :
  assert property (@(posedge clk) disable iff (!rst_n) busy && !cur_inj |-> !inj_ready);
  a_inj_after_sync :
  assert property (@(posedge clk) disable iff (!rst_n) !sync |-> !inj_ready);
  a_tx_stall_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync && !tx_in_tready |-> pipe_full || (busy && cur_inj) || (!busy && inj_valid));

  // Beats keep tkeep as the last byte, which needs contiguous tkeep
  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n) acc_valid && !acc_last |-> acc_keep == '1);
  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_valid && acc_last |-> acc_keep[0] && (((acc_keep + 1'b1) & acc_keep) == '0));
  a_keep_code :
  assert property (@(posedge clk) disable iff (!rst_n) acc_valid |-> last_byte_keep(
      acc_last_byte
  ) == acc_keep);
  a_out_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_out_tvalid && !tx_out_tlast |-> tx_out_tkeep == '1);

  // The frame queue holds the engine delta in DELTA_W bits
  a_delta_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      inj_valid && inj_ready && !busy |-> inj_delta == CORR_W'(signed'(inj_delta[DELTA_W-1:0])));

  // Queues never overflow or underflow
  a_frame_queue :
  assert property (@(posedge clk) disable iff (!rst_n) frame_push |-> !frame_full);
  a_frame_result :
  assert property (@(posedge clk) disable iff (!rst_n) parse_valid |-> !frame_empty);
  a_ts_queue :
  assert property (@(posedge clk) disable iff (!rst_n) ts_push |-> !ts_full);
  a_span_queue :
  assert property (@(posedge clk) disable iff (!rst_n) span_push |-> !span_full);
  a_port_queue :
  assert property (@(posedge clk) disable iff (!rst_n) port_push |-> !port_full);
  a_note_queue :
  assert property (@(posedge clk) disable iff (!rst_n) note_push |-> !note_full);
  a_key_queue :
  assert property (@(posedge clk) disable iff (!rst_n) key_push |-> !key_full);
  a_fix_queue :
  assert property (@(posedge clk) disable iff (!rst_n) fix_push && fix_wide |-> !fix_full);
  a_pop_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_move && hold_last |-> span_ready && note_ready && desc_ready
      && (!head_wide || (ts_ready && key_ready && fix_ready)));
  a_operand :
  assert property (@(posedge clk) disable iff (!rst_n) !operand_stale);

  // Only frames of two beats or more are rewritten or carry a sequenceId and
  // port identity, so one-beat frames queue none of them
  a_narrow_note :
  assert property (@(posedge clk) disable iff (!rst_n)
      note_push && !note_wide |-> !note_ts_en && !note_csum_en && (!parse_ptp || parse_key == '0));
  a_narrow_fix :
  assert property (@(posedge clk) disable iff (!rst_n) fix_push && !fix_wide |-> !fix_corr_en);

  // Count the pipe frames from acceptance until their last beat reaches the
  // output register
  logic [QUEUE_CNT_W-1:0] frames_q;

  always_ff @(posedge clk) begin
    if (!rst_n) frames_q <= '0;
    else
      frames_q <= frames_q + QUEUE_CNT_W'(frame_push && !acc_tmpl)
        - QUEUE_CNT_W'(hold_move && hold_last);
  end

  // The per-frame queues fill in the order span, note, compute, and a frame
  // has its span queued in the cycle after its first beat
  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_count <= note_count && note_count <= span_count && span_count <= frames_q);
  a_wide_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      fix_count <= key_count && key_count <= ts_count && ts_count <= frames_q);
  a_port_order :
  assert property (@(posedge clk) disable iff (!rst_n) port_count <= span_count);
  a_span_follows :
  assert property (@(posedge clk) disable iff (!rst_n) frames_q <= span_count + 1'b1);

  // Every pipe frame gets one parse note, and every note one computed result
  logic [QUEUE_CNT_W-1:0] tmpl_waiting_q;

  always_ff @(posedge clk) begin
    if (!rst_n) tmpl_waiting_q <= '0;
    else
      tmpl_waiting_q <= tmpl_waiting_q + QUEUE_CNT_W'(frame_push && acc_tmpl)
        - QUEUE_CNT_W'(tpl_parse_valid);
  end

  a_note_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      frames_q - note_count == frame_count - tmpl_waiting_q);
  a_fix_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      note_count - done_count == QUEUE_CNT_W'(compute_s1) + QUEUE_CNT_W'(compute_s2));

  // Every queued frame but a lone one keeps a beat that has not reached the
  // output register, and every frame of two beats or more but the head and the
  // newest keeps two, which sizes the queues
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) frames_q <= 1 || frames_q <= held_count);
  a_wide_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, ts_count, 1'b0} <= {1'b0, held_count} + 5'd2);

  // Beats ahead of the output register sit in RAM, the read stage or the hold stage
  a_held_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_count == ram_count + QUEUE_CNT_W'(read_valid) + QUEUE_CNT_W'(hold_valid));
  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held_count <= QUEUE_CNT_W'(D_TX));
  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_full == (held_count == QUEUE_CNT_W'(D_TX)));

  // A beat is read from RAM no earlier than D_TX - 3 cycles after it was accepted
  localparam int unsigned READ_AGE = D_TX - 3;

  logic [   READ_AGE-2:0] pushed_q;
  logic [QUEUE_CNT_W-1:0] aged_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed_q <= '0;
      aged_q   <= '0;
    end else begin
      pushed_q <= {pushed_q[READ_AGE-3:0], acc_valid && !acc_tmpl};
      aged_q   <= aged_q + QUEUE_CNT_W'(pushed_q[READ_AGE-2]) - QUEUE_CNT_W'(pipe_read);
    end
  end

  a_read_aged :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_read |-> aged_q != '0);

  // A template meets its own parse result when its last beat comes out
  logic [2:0] tpl_results_q;
  logic       tpl_latest_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tpl_results_q <= '0;
      tpl_latest_q  <= 1'b0;
    end else begin
      tpl_results_q <= tpl_results_q + 3'(tpl_parse_valid) - 3'(tpl_valid && tpl_last);
      if (parse_valid) tpl_latest_q <= tpl_parse_valid;
    end
  end

  a_tpl_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      tpl_valid && tpl_last |-> (parse_valid ? tpl_parse_valid && tpl_results_q == '0 :
                                 tpl_results_q == 3'd1 && tpl_latest_q));

  // Hold rule: the span of the head frame is known, the last beat waits for
  // the descriptor, and no rewrite lands in a beat that already left
  a_span_known :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid |-> span_ready);
  a_port_known :
  assert property (@(posedge clk) disable iff (!rst_n) hold_move && hold_last |-> port_ready);
  a_port_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_move && hold_last && head_wide |-> port_ptp == head_ptp);
  a_last_waits :
  assert property (@(posedge clk) disable iff (!rst_n) hold_move && hold_last |-> desc_ready);
  a_no_late_patch :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_ready && (desc_corr_en || desc_ts_en || desc_csum_en) |-> first_changed >= early_q);

  // Accepted beats go somewhere
  a_accept_needs_sync :
  assert property (@(posedge clk) disable iff (!rst_n) acc_valid |-> sync);

endmodule
