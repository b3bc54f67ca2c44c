// Kalman servo layout block
module gq_servo_blk
  import gq_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  gq_cfg_t                           cfg,
    input  gq_tod_t                           time_tod,
    input  logic                              time_valid,
    input  logic        [        EPOCH_W-1:0] time_epoch,
    input  logic        [         INCR_W-1:0] time_freq,
    input  logic                              meas_valid,
    input  gq_meas_t                          meas_meas,
    input  logic                              tod_status_driving,
    input  logic                              tod_status_slew_active,
    input  logic                              tod_status_handover_err,
    input  logic                              tod_status_echo_mismatch,
    input  logic                              tod_status_time_lost,
    input  logic                              tod_status_step_done,
    input  logic        [        EPOCH_W-1:0] tod_status_step_epoch,
    output gq_tod_cmd_t                       cmd,
    output logic        [SERVO_STATES*32-1:0] state,
    output logic                              evt_valid,
    output gq_event_t                         evt_event_rec,
    output logic        [          CNT_N-1:0] evt_count
);
  gq_cfg_if cfg_bus ();
  gq_time_if time_bus ();
  gq_meas_if meas_bus ();
  gq_tod_status_if tod_status_bus ();
  gq_tod_cmd_if cmd_bus ();
  gq_servo_state_if state_bus ();
  gq_evt_if evt_bus ();

  assign cfg_bus.cfg                  = cfg;

  assign time_bus.tod                 = time_tod;
  assign time_bus.valid               = time_valid;
  assign time_bus.epoch               = time_epoch;
  assign time_bus.freq                = time_freq;

  assign meas_bus.valid               = meas_valid;
  assign meas_bus.meas                = meas_meas;

  assign tod_status_bus.driving       = tod_status_driving;
  assign tod_status_bus.slew_active   = tod_status_slew_active;
  assign tod_status_bus.handover_err  = tod_status_handover_err;
  assign tod_status_bus.echo_mismatch = tod_status_echo_mismatch;
  assign tod_status_bus.time_lost     = tod_status_time_lost;
  assign tod_status_bus.step_done     = tod_status_step_done;
  assign tod_status_bus.step_epoch    = tod_status_step_epoch;

  assign cmd                          = cmd_bus.cmd;
  assign state                        = state_bus.state;

  assign evt_valid                    = evt_bus.valid;
  assign evt_event_rec                = evt_bus.event_rec;
  assign evt_count                    = evt_bus.count;

  gq_servo u_servo (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg_bus.unit),
      .time_in   (time_bus.user),
      .meas      (meas_bus.servo),
      .tod_status(tod_status_bus.user),
      .cmd       (cmd_bus.src),
      .state     (state_bus.servo),
      .evt       (evt_bus.src)
  );
endmodule
