// Frame parser checker binding

bind gq_pkt_parse gq_pkt_parse_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_last     (in_last),
    .s1_valid    (s1_valid),
    .s1_first    (s1_first),
    .s0_valid    (s0_valid),
    .s0_first    (s0_first),
    .at_start    (at_start),
    .frame_l2    (frame_l2),
    .frame_ip4   (frame_ip4),
    .frame_ip6   (frame_ip6),
    .lane_hot    (lane_hot),
    .rel_hot     (rel_hot),
    .out_valid   (out_valid),
    .out_cls     (out_parse.cls),
    .out_ptp_off (out_parse.ptp_off),
    .out_csum_en (out_parse.csum_en),
    .out_csum_off(out_parse.csum_off)
);
