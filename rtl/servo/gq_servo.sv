// Kalman servo

module gq_servo
  import gq_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
          gq_cfg_if.unit          cfg,
          gq_time_if.user         time_in,
          gq_meas_if.servo        meas,
          gq_tod_status_if.user   tod_status,
          gq_tod_cmd_if.src       cmd,
          gq_servo_state_if.servo state,
          gq_evt_if.src           evt
);

  import gq_servo_pkg::*;

  localparam int unsigned QUEUE_COUNT_W = $clog2(SERVO_QUEUE_DEPTH + 1);

  // Activity and the reset of the units behind it
  logic                              active;
  logic                              unit_rst_n;

  // Front end
  logic                              queue_empty;
  logic        [  QUEUE_COUNT_W-1:0] queue_count;
  logic                              meas_drop;
  gq_meas_e                          current_kind;
  logic        [        EPOCH_W-1:0] current_epoch;
  gq_ts_t                            current_local_ts;
  logic        [        VALUE_W-1:0] load_value;

  // Sequencer and program
  logic                              pop;
  logic        [           PC_W-1:0] pc;
  logic                              fetch;
  instr_t                            prog_instr;
  instr_t                            instr;
  logic                              mac_start;
  logic                              mac_done;
  logic                              flag_n;
  logic                              flag_z;
  logic        [        VALUE_W-1:0] ra_value;
  gq_tod_cmd_t                       seq_cmd;
  logic                              event_step;
  logic                              event_outlier;
  logic                              publish;
  logic        [          FLAGS-1:0] flags;
  logic        [        EPOCH_W-1:0] epoch_last;
  logic        [                7:0] rejects;
  logic        [               31:0] updates;
  logic                              processing;
  logic                              step_wait;

  // Arithmetic unit
  logic        [        VALUE_W-1:0] theta_est;
  logic        [        VALUE_W-1:0] freq;
  logic        [        VALUE_W-1:0] delay;
  logic        [        VALUE_W-1:0] innovation;
  logic        [        VALUE_W-1:0] p11;
  logic        [        VALUE_W-1:0] p12;
  logic        [        VALUE_W-1:0] p22;
  logic                              mul_issue;
  logic                              mul_valid;
  logic                              mac_busy;

  // Readback
  logic        [SERVO_STATES*32-1:0] state_q;
  logic        [SERVO_STATES*32-1:0] state_d;
  gq_event_t                         event_rec;
  logic                              event_valid;

  // Hold everything reset unless the servo is enabled on a slave port
  assign active = rst_n && cfg.cfg.servo_en && cfg.cfg.role == ROLE_SLAVE;

  assign unit_rst_n = active;

  gq_servo_front u_front (
      .clk             (clk),
      .rst_n           (unit_rst_n),
      .meas_valid      (meas.valid),
      .meas            (meas.meas),
      .pop             (pop),
      .load_select     (instr.imm),
      .param           (cfg.cfg.servo_param),
      .delay_asym      (cfg.cfg.delay_asym),
      .slew_shift      (cfg.cfg.slew_shift),
      .queue_empty     (queue_empty),
      .queue_count     (queue_count),
      .drop            (meas_drop),
      .current_kind    (current_kind),
      .current_epoch   (current_epoch),
      .current_local_ts(current_local_ts),
      .load_value      (load_value)
  );

  gq_servo_prog u_prog (
      .pc   (pc),
      .instr(prog_instr)
  );

  gq_servo_seq u_seq (
      .clk          (clk),
      .rst_n        (unit_rst_n),
      .queue_empty  (queue_empty),
      .pop          (pop),
      .current_kind (current_kind),
      .current_epoch(current_epoch),
      .local_epoch  (time_in.epoch),
      .reject_limit (cfg.cfg.servo_param[5*32+8+:8]),
      .pc           (pc),
      .fetch        (fetch),
      .prog_instr   (prog_instr),
      .instr        (instr),
      .mac_start    (mac_start),
      .mac_done     (mac_done),
      .flag_n       (flag_n),
      .flag_z       (flag_z),
      .ra_value     (ra_value),
      .cmd          (seq_cmd),
      .event_step   (event_step),
      .event_outlier(event_outlier),
      .publish      (publish),
      .flags        (flags),
      .epoch_last   (epoch_last),
      .rejects      (rejects),
      .updates      (updates),
      .processing   (processing),
      .step_wait    (step_wait)
  );

  gq_servo_mac u_mac (
      .clk       (clk),
      .rst_n     (unit_rst_n),
      .fetch     (fetch),
      .fetch_ra  (prog_instr.ra),
      .start     (mac_start),
      .instr     (instr),
      .load_value(load_value),
      .done      (mac_done),
      .flag_n    (flag_n),
      .flag_z    (flag_z),
      .ra_value  (ra_value),
      .theta_est (theta_est),
      .freq      (freq),
      .delay     (delay),
      .innovation(innovation),
      .p11       (p11),
      .p12       (p12),
      .p22       (p22),
      .mul_issue (mul_issue),
      .mul_valid (mul_valid),
      .busy      (mac_busy)
  );

  // Commands, records, counts and readback go out only while active
  always_comb begin
    cmd.cmd      = seq_cmd;
    cmd.cmd.incr = seq_cmd.incr && active;
    cmd.cmd.slew = seq_cmd.slew && active;
    cmd.cmd.step = seq_cmd.step && active;
  end

  // Gather the readback words
  always_comb begin
    state_d = {
      updates,
      8'd0,
      rejects,
      4'd0,
      epoch_last,
      2'd0,
      flags[F_YVALID],
      flags[F_EXPECT],
      flags[F_T2VALID],
      flags[F_DSMVALID],
      flags[F_DVALID],
      flags[F_INIT],
      p22,
      p12,
      p11,
      innovation,
      delay,
      freq,
      theta_est
    };
  end

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      state_q <= '0;
    end else if (publish) begin
      state_q <= state_d;
    end
  end

  assign state.state = active ? state_q : '0;

  // Build the step and outlier records from the measurement still held
  always_comb begin
    event_rec          = '0;
    event_rec.kind     = event_step ? EV_SERVO_STEP : EV_SERVO_OUTLIER;
    event_rec.ts_valid = 1'b1;
    event_rec.epoch    = current_epoch;
    event_rec.ts       = current_local_ts;
  end

  assign event_valid = active && (event_step || event_outlier);

  always_comb begin
    evt.valid = event_valid;
    evt.event_rec = event_valid ? event_rec : '0;
    evt.count = '0;
    evt.count[CNT_SERVO_STEP] = event_step && active;
    evt.count[CNT_SERVO_OUTLIER] = event_outlier && active;
    evt.count[CNT_SERVO_MEAS_DROP] = meas_drop && active;
  end

  // Inputs the servo does not need, since it follows the local epoch, and signals for the checker
  logic unused_inputs;
  assign unused_inputs = ^{
    tod_status.driving,
    tod_status.slew_active,
    tod_status.handover_err,
    tod_status.echo_mismatch,
    tod_status.time_lost,
    tod_status.step_done,
    tod_status.step_epoch,
    time_in.tod,
    time_in.valid,
    time_in.freq,
    queue_count,
    mul_issue,
    mul_valid,
    mac_busy,
    step_wait,
    flags[F_DELAY],
    processing
  };

endmodule
