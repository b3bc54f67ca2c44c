// Kalman servo

module gq_servo
  import gq_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    gq_cfg_if.unit        cfg,
    gq_time_if.user       time_in,
    gq_meas_if.servo      meas,
    gq_tod_status_if.user tod_status,
    gq_tod_cmd_if.src     cmd,
    gq_servo_state_if.servo state,
    gq_evt_if.src         evt
);

  // Not built yet
  assign cmd.cmd = '0;
  assign state.state = '0;
  assign evt.valid = 1'b0;
  assign evt.event_rec = '0;
  assign evt.count = '0;

endmodule
