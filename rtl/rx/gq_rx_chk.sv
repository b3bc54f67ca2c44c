// Ingress path checker

module gq_rx_chk
  import gq_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     rx_in_tvalid,
    input logic                     rx_in_tready,
    input logic [       KEEP_W-1:0] rx_in_tkeep,
    input logic                     rx_in_tlast,
    input logic                     rx_out_tvalid,
    input logic [       KEEP_W-1:0] rx_out_tkeep,
    input logic                     rx_out_tlast,
    input logic [RX_OUT_USER_W-1:0] rx_out_tuser,
    input logic                     take,
    input logic                     sof,
    input logic                     cap_valid,
    input logic                     parse_valid,
    input logic                     exit_valid,
    input logic                     exit_last,
    input logic                     cut,
    input logic                     overflow,
    input logic                     mreq_valid,
    input logic                     count_frames,
    input logic                     count_overflow
);

  default clocking cb @(posedge clk);
  endclocking

  // Keep recent start beats, frame ends and overflows in flops that reset clears, as it clears
  // the stages they are checked against. A reset of any length can follow a start beat, and
  // $past would reach back across it.
  logic [D_RX-1:0] sof_hist;
  logic            frame_end_q;
  logic            overflow_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sof_hist    <= '0;
      frame_end_q <= 1'b0;
      overflow_q  <= 1'b0;
    end else begin
      sof_hist    <= {sof_hist[D_RX-2:0], sof};
      frame_end_q <= exit_valid && exit_last;
      overflow_q  <= overflow;
    end
  end

  // Ready follows reset, never a stall
  a_ready :
  assert property (@(posedge clk) rx_in_tready == rst_n);
  a_out_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !rx_out_tvalid);

  // Beats keep tkeep as the last byte, which needs contiguous tkeep
  a_keep_full :
  assert property (disable iff (!rst_n) rx_in_tvalid && !rx_in_tlast |-> rx_in_tkeep == '1);
  a_keep_contiguous :
  assert property (disable iff (!rst_n)
      rx_in_tvalid && rx_in_tlast |-> rx_in_tkeep[0] && (((rx_in_tkeep + 1'b1) & rx_in_tkeep) == '0));
  a_out_keep :
  assert property (disable iff (!rst_n) rx_out_tvalid && !rx_out_tlast |-> rx_out_tkeep == '1);

  // Capture and parse results line up with the delayed beats
  a_capture_on_sof :
  assert property (disable iff (!rst_n) cap_valid == sof_hist[D_RX-1]);
  a_parse_before_last :
  assert property (disable iff (!rst_n) exit_valid && exit_last |-> $past(parse_valid));
  a_sof_is_taken :
  assert property (disable iff (!rst_n) sof |-> take);

  // Sideband only on last beats
  a_user_last_only :
  assert property (disable iff (!rst_n) rx_out_tvalid && !rx_out_tlast |-> rx_out_tuser == '0);

  // Overflow is counted once per cut or discarded frame
  a_cut_counted :
  assert property (disable iff (!rst_n) cut |-> overflow);
  a_overflow_count :
  assert property (disable iff (!rst_n) count_overflow == overflow_q);
  a_overflow_at_exit :
  assert property (disable iff (!rst_n) overflow |-> exit_valid);

  // One request and one frame count per frame end
  a_request_at_end :
  assert property (disable iff (!rst_n) mreq_valid |-> $past(exit_valid && exit_last));
  a_frame_count :
  assert property (disable iff (!rst_n) count_frames == frame_end_q);

endmodule
