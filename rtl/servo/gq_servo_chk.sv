// Kalman servo checker

module gq_servo_chk
  import gq_pkg::*;
  import gq_servo_pkg::*;
#(
    localparam int unsigned COUNT_W  = $clog2(SERVO_QUEUE_DEPTH + 1),
    localparam int unsigned BUSY_W   = $clog2(SERVO_UPDATE_MAX + 1),
    localparam int unsigned SLEW_MAX = 24
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      active,
    input logic                      meas_valid,
    input logic                      queue_empty,
    input logic        [COUNT_W-1:0] queue_count,
    input logic                      drop,
    input logic                      pop,
    input logic                      processing,
    input logic                      step_wait,
    input logic                      mac_start,
    input logic                      mac_busy,
    input logic                      mul_issue,
    input logic                      mul_valid,
    input gq_tod_cmd_t               cmd,
    input logic        [        4:0] slew_shift,
    input logic                      evt_valid,
    input gq_event_e                 evt_kind,
    input logic        [  CNT_N-1:0] evt_count
);

  logic [BUSY_W-1:0] busy_cycles;
  logic [       3:0] in_flight;
  logic [       5:0] slew_bits;
  logic [      63:0] slew_magnitude;

  // Count the cycles of the measurement being processed
  always_ff @(posedge clk) begin
    if (!rst_n || !processing) begin
      busy_cycles <= '0;
    end else if (busy_cycles != '1) begin
      busy_cycles <= busy_cycles + BUSY_W'(1);
    end
  end

  // Count the products in the multiplier
  always_ff @(posedge clk) begin
    if (!rst_n || !active) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + 4'(mul_issue) - 4'(mul_valid);
    end
  end

  assign slew_bits = 6'd15 + 6'((slew_shift > 5'(SLEW_MAX)) ? 5'(SLEW_MAX) : slew_shift);
  assign slew_magnitude = cmd.slew_offset[63] ? -cmd.slew_offset : cmd.slew_offset;

  // Progress within the update bound
  a_update_bound :
  assert property (@(posedge clk) disable iff (!rst_n) busy_cycles < BUSY_W'(SERVO_UPDATE_MAX));

  // Queue bounds and drops only when full
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= COUNT_W'(SERVO_QUEUE_DEPTH));
  a_drop_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop |-> meas_valid && queue_count == COUNT_W'(SERVO_QUEUE_DEPTH));
  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !queue_empty);
  a_no_start_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n) step_wait |-> !pop);

  // Multiplier occupancy, each product out exactly MUL_LAT cycles after its issue
  a_mul_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !active)
      mul_issue |-> ##MUL_LAT mul_valid);
  a_mul_origin :
  assert property (@(posedge clk) disable iff (!rst_n || !active) mul_valid |-> $past(
      mul_issue, MUL_LAT
  ));
  a_mul_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n || !active) in_flight <= 4'd4);
  a_mul_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !active)
      !mac_busy && !mac_start |-> in_flight == '0);

  // Commands
  a_no_set_time :
  assert property (@(posedge clk) disable iff (!rst_n) !cmd.set_time);
  a_step_or_slew :
  assert property (@(posedge clk) disable iff (!rst_n) !(cmd.step && cmd.slew));
  a_inactive_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !active |-> !cmd.step && !cmd.slew && !cmd.incr && !evt_valid);
  a_slew_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd.slew |-> slew_magnitude <= (64'd1 << slew_bits));
  a_step_normal :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd.step |-> cmd.step_offset.ns < NS_PER_SEC);
  a_one_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cmd.step || cmd.slew || cmd.incr) |=> !cmd.step && !cmd.slew && !cmd.incr);

  // Records and counts go together
  a_record_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid == (evt_count[CNT_SERVO_STEP] || evt_count[CNT_SERVO_OUTLIER]));
  a_record_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid |-> (evt_kind == EV_SERVO_STEP) == evt_count[CNT_SERVO_STEP]);
  a_drop_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_count[CNT_SERVO_MEAS_DROP] == (drop && active));

  // Fields that no property reads
  logic unused_fields;
  assign unused_fields = ^{cmd.set_value, cmd.incr_value, cmd.step_offset.sec, cmd.step_offset.frac,
                           evt_count};

endmodule
