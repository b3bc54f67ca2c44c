// Time counter

module gq_tod
  import gq_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  gq_tbus_t             tbus_in,
    output gq_tbus_t             tbus_out,
    gq_cfg_if.unit               cfg,
    gq_tod_cmd_if.tod            sw_cmd,
    gq_tod_cmd_if.tod            servo_cmd,
    gq_time_if.tod_src           time_out,
    gq_tod_status_if.tod         status,
    gq_evt_if.src                evt,
    input  logic                 pps_in,
    output logic                 pps_out
);

  // Not built yet
  assign tbus_out = '0;
  assign time_out.tod = '0;
  assign time_out.valid = 1'b0;
  assign time_out.epoch = '0;
  assign time_out.freq = NOMINAL_INCR;
  assign status.driving = 1'b0;
  assign status.slew_active = 1'b0;
  assign status.handover_err = 1'b0;
  assign status.echo_mismatch = 1'b0;
  assign status.time_lost = 1'b0;
  assign status.step_done = 1'b0;
  assign status.step_epoch = '0;
  assign evt.valid = 1'b0;
  assign evt.event_rec = '0;
  assign evt.count = '0;
  assign pps_out = 1'b0;

endmodule
