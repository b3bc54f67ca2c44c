// Frame parser checker

module gq_pkt_parse_chk
  import gq_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            in_valid,
    input logic            in_last,
    input logic            s1_valid,
    input logic            s1_first,
    input logic            s0_valid,
    input logic            s0_first,
    input logic            at_start,
    input logic            frame_l2,
    input logic            frame_ip4,
    input logic            frame_ip6,
    input logic      [7:0] lane_hot,
    input logic      [4:0] rel_hot,
    input logic            out_valid,
    input gq_class_t       out_cls,
    input logic      [6:0] out_ptp_off,
    input logic            out_csum_en,
    input logic      [6:0] out_csum_off
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Result exactly PARSE_LAT cycles after each last beat
  a_result_after_last :
  assert property (in_valid && in_last |-> ##PARSE_LAT out_valid);
  a_result_only_after_last :
  assert property (out_valid |-> $past(in_valid && in_last, PARSE_LAT));

  // Offset choice is one lane and one beat position
  a_lane_choice :
  assert property (s1_valid |-> $onehot0(lane_hot));
  a_beat_choice :
  assert property (s1_valid |-> $onehot0(rel_hot));
  a_stack_choice :
  assert property (s1_valid |-> $onehot0({frame_l2, frame_ip4, frame_ip6}));
  a_lane_needs_stack :
  assert property (
      s1_valid && s1_first |-> (lane_hot != '0) == (frame_l2 || frame_ip4 || frame_ip6));

  // Classification is consistent
  a_malformed_is_ptp :
  assert property (out_valid && out_cls.malformed |-> out_cls.ptp);
  a_encap_none :
  assert property (out_valid |-> (out_cls.encap == ENCAP_NONE) == !out_cls.ptp);
  a_msg_zero :
  assert property (out_valid && !out_cls.ptp |-> out_cls.msg_type == '0);
  a_vlans_range :
  assert property (out_valid |-> out_cls.vlans != 2'd3);
  a_offset_align :
  assert property (out_valid && out_cls.ptp |-> out_ptp_off[1:0] == 2'b10);
  a_csum_udp :
  assert property (out_valid && out_csum_en |-> out_cls.encap inside {ENCAP_UDP4, ENCAP_UDP6});
  a_csum_before_ptp :
  assert property (out_valid && out_csum_en |-> out_csum_off + 7'd2 == out_ptp_off);

  // First-beat flag follows the frame boundary
  a_first_tracks :
  assert property (in_valid |=> s0_valid && s0_first == $past(at_start));
  a_known :
  assert property (!$isunknown(out_valid));

endmodule
