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
    input logic                     tpl_valid,
    input logic                     mreq_valid,
    input logic                     evt_valid,
    input logic                     sync,
    input logic                     busy,
    input logic                     cur_inj,
    input logic                     acc_valid,
    input logic                     frame_push,
    input logic                     frame_full,
    input logic                     frame_empty,
    input logic                     parse_valid,
    input logic                     operand_stale,
    input logic                     desc_push,
    input logic                     desc_full,
    input logic                     span_push,
    input logic                     span_full,
    input logic                     skid_valid,
    input logic                     hold_valid,
    input logic                     hold_last,
    input logic                     hold_move,
    input logic                     desc_ready,
    input logic                     desc_corr_en,
    input logic                     desc_ts_en,
    input logic                     desc_csum_en,
    input logic [    OFF_IDX_W-1:0] desc_off_idx,
    input logic                     span_ready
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
      sync && !tx_in_tready |-> skid_valid || (busy && cur_inj) || (!busy && inj_valid));

  // Queues never overflow or underflow
  a_frame_queue :
  assert property (@(posedge clk) disable iff (!rst_n) frame_push |-> !frame_full);
  a_frame_result :
  assert property (@(posedge clk) disable iff (!rst_n) parse_valid |-> !frame_empty);
  a_desc_queue :
  assert property (@(posedge clk) disable iff (!rst_n) desc_push |-> !desc_full);
  a_span_queue :
  assert property (@(posedge clk) disable iff (!rst_n) span_push |-> !span_full);
  a_operand :
  assert property (@(posedge clk) disable iff (!rst_n) !operand_stale);

  // Hold rule: the span of the head frame is known, the last beat waits for
  // the descriptor, and no rewrite lands in a beat that already left
  a_span_known :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid |-> span_ready);
  a_last_waits :
  assert property (@(posedge clk) disable iff (!rst_n) hold_move && hold_last |-> desc_ready);
  a_no_late_patch :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_ready && (desc_corr_en || desc_ts_en || desc_csum_en) |-> first_changed >= early_q);

  // Accepted beats go somewhere
  a_accept_needs_sync :
  assert property (@(posedge clk) disable iff (!rst_n) acc_valid |-> sync);

endmodule
