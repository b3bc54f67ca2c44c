// Ingress path checker binding

bind gq_rx gq_rx_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .rx_in_tvalid  (rx_in_tvalid),
    .rx_in_tready  (rx_in_tready),
    .rx_in_tkeep   (rx_in_tkeep),
    .rx_in_tlast   (rx_in_tlast),
    .rx_out_tvalid (rx_out_tvalid),
    .rx_out_tkeep  (rx_out_tkeep),
    .rx_out_tlast  (rx_out_tlast),
    .rx_out_tuser  (rx_out_tuser),
    .take          (take),
    .sof           (sof),
    .cap_valid     (cap_valid),
    .parse_valid   (parse_valid),
    .exit_valid    (exit_valid),
    .exit_last     (exit_beat.last),
    .cut           (cut),
    .overflow      (overflow),
    .mreq_valid    (mreq.valid),
    .count_frames  (evt.count[CNT_RX_FRAMES]),
    .count_overflow(evt.count[CNT_RX_OVERFLOW])
);

bind gq_rx_buf gq_rx_buf_chk #(
    .PAYLOAD_W(PAYLOAD_W),
    .SIDE_W   (SIDE_W),
    .DEPTH    (DEPTH),
    .FRAMES   (FRAMES)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .beat_valid  (beat_valid),
    .beat_payload(beat_payload),
    .beat_last   (beat_last),
    .beat_err    (beat_err),
    .beat_side   (beat_side),
    .cut         (cut),
    .overflow    (overflow),
    .in_valid    (in_valid),
    .held        (held),
    .head_count  (head_count),
    .ram_count   (ram_count),
    .read_pending(read_pending),
    .read_go     (read_go),
    .to_ram      (to_ram),
    .frame_count (frame_count),
    .out_valid   (out_valid),
    .out_ready   (out_ready),
    .out_word    (out_word),
    .out_last    (out_last),
    .out_side    (out_side)
);
