// Time counter layout block
module gq_tod_blk
  import gq_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  gq_tbus_t                  tbus_in,
    output gq_tbus_t                  tbus_out,
    input  gq_cfg_t                   cfg,
    input  gq_tod_cmd_t               sw_cmd,
    input  gq_tod_cmd_t               servo_cmd,
    output gq_tod_t                   time_tod,
    output logic                      time_valid,
    output logic        [EPOCH_W-1:0] time_epoch,
    output logic        [ INCR_W-1:0] time_freq,
    output logic                      status_driving,
    output logic                      status_slew_active,
    output logic                      status_handover_err,
    output logic                      status_echo_mismatch,
    output logic                      status_time_lost,
    output logic                      status_step_done,
    output logic        [EPOCH_W-1:0] status_step_epoch,
    output logic                      evt_valid,
    output gq_event_t                 evt_event_rec,
    output logic        [  CNT_N-1:0] evt_count,
    input  logic                      pps_in,
    output logic                      pps_out
);
  gq_cfg_if cfg_bus ();
  gq_tod_cmd_if sw_cmd_bus ();
  gq_tod_cmd_if servo_cmd_bus ();
  gq_time_if time_bus ();
  gq_tod_status_if status_bus ();
  gq_evt_if evt_bus ();

  assign cfg_bus.cfg          = cfg;
  assign sw_cmd_bus.cmd       = sw_cmd;
  assign servo_cmd_bus.cmd    = servo_cmd;

  assign time_tod             = time_bus.tod;
  assign time_valid           = time_bus.valid;
  assign time_epoch           = time_bus.epoch;
  assign time_freq            = time_bus.freq;

  assign status_driving       = status_bus.driving;
  assign status_slew_active   = status_bus.slew_active;
  assign status_handover_err  = status_bus.handover_err;
  assign status_echo_mismatch = status_bus.echo_mismatch;
  assign status_time_lost     = status_bus.time_lost;
  assign status_step_done     = status_bus.step_done;
  assign status_step_epoch    = status_bus.step_epoch;

  assign evt_valid            = evt_bus.valid;
  assign evt_event_rec        = evt_bus.event_rec;
  assign evt_count            = evt_bus.count;

  gq_tod u_tod (
      .clk      (clk),
      .rst_n    (rst_n),
      .tbus_in  (tbus_in),
      .tbus_out (tbus_out),
      .cfg      (cfg_bus.unit),
      .sw_cmd   (sw_cmd_bus.tod),
      .servo_cmd(servo_cmd_bus.tod),
      .time_out (time_bus.tod_src),
      .status   (status_bus.tod),
      .evt      (evt_bus.src),
      .pps_in   (pps_in),
      .pps_out  (pps_out)
  );
endmodule
