// Time counter checker binding

bind gq_tod gq_tod_chk u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .tbus_in    (tbus_in),
    .tbus_out   (tbus_out),
    .drive_en   (drive_en),
    .load_period(load_period),
    .time_valid (time_out.valid),
    .time_epoch (time_out.epoch),
    .time_tod   (time_out.tod),
    .time_freq  (time_out.freq),
    .slew_active(status.slew_active),
    .step_done  (status.step_done),
    .step_epoch (status.step_epoch),
    .evt_valid  (evt.valid),
    .evt_count  (evt.count),
    .pps_out    (pps_out)
);

bind gq_tod_master gq_tod_master_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .word_load     (word_load),
    .word_new_epoch(word_new_epoch),
    .word_value    (word_value),
    .word_base     (word_base),
    .word_step     (word_step),
    .master_tod    (master_tod)
);
