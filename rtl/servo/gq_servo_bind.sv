// Kalman servo checker binding

bind gq_servo gq_servo_chk u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .active     (active),
    .meas_valid (meas.valid),
    .queue_empty(queue_empty),
    .queue_count(queue_count),
    .drop       (meas_drop),
    .pop        (pop),
    .processing (processing),
    .step_wait  (step_wait),
    .mac_start  (mac_start),
    .mac_busy   (mac_busy),
    .mul_issue  (mul_issue),
    .mul_valid  (mul_valid),
    .cmd        (cmd.cmd),
    .slew_shift (cfg.cfg.slew_shift),
    .evt_valid  (evt.valid),
    .evt_kind   (evt.event_rec.kind),
    .evt_count  (evt.count)
);
