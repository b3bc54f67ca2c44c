// Servo measurement queue and operand sources

module gq_servo_front
  import gq_pkg::*;
  import gq_servo_pkg::*;
#(
    localparam int unsigned MEAS_W   = $bits(gq_meas_t),
    localparam int unsigned COUNT_W  = $clog2(SERVO_QUEUE_DEPTH + 1),
    localparam int unsigned SLEW_MAX = 24
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           meas_valid,
    input  gq_meas_t                       meas,
    input  logic                           pop,
    input  logic     [                7:0] load_select,
    input  logic     [SERVO_PARAMS*32-1:0] param,
    input  logic     [               63:0] delay_asym,
    input  logic     [                4:0] slew_shift,
    output logic                           queue_empty,
    output logic     [        COUNT_W-1:0] queue_count,
    output logic                           drop,
    output gq_meas_e                       current_kind,
    output logic     [        EPOCH_W-1:0] current_epoch,
    output gq_ts_t                         current_local_ts,
    output logic     [        VALUE_W-1:0] load_value
);

  logic     [MEAS_W-1:0] pop_data;
  logic                  queue_full;
  gq_meas_t              current_q;
  logic     [      31:0] param_word       [SERVO_PARAMS];
  logic     [       4:0] slew_limit_shift;

  gq_fifo #(
      .WIDTH(MEAS_W),
      .DEPTH(SERVO_QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (meas_valid),
      .push_data(meas),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (queue_empty),
      .full     (queue_full),
      .count    (queue_count)
  );

  assign drop = meas_valid && queue_full;

  // Hold the measurement being processed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current_q <= '0;
    end else if (pop && !queue_empty) begin
      current_q <= gq_meas_t'(pop_data);
    end
  end

  assign current_kind     = current_q.kind;
  assign current_epoch    = current_q.epoch;
  assign current_local_ts = current_q.local_ts;

  // Split the parameter registers
  always_comb begin
    for (int i = 0; i < SERVO_PARAMS; i++) param_word[i] = param[32*i+:32];
  end

  assign slew_limit_shift = (slew_shift > 5'(SLEW_MAX)) ? 5'(SLEW_MAX) : slew_shift;

  // Select a load source, formatted as the program expects it
  always_comb begin
    load_value = '0;
    unique case (load_select)
      SRC_L_SEC16: load_value = {current_q.local_ts.sec, 16'd0};
      SRC_L_NS: load_value = VALUE_W'(current_q.local_ts.ns);
      SRC_L_F16: load_value = VALUE_W'(current_q.local_ts.frac[31:16]);
      SRC_R_SEC16: load_value = {current_q.remote_ts.sec, 16'd0};
      SRC_R_NS: load_value = VALUE_W'(current_q.remote_ts.ns);
      SRC_CORR: load_value = current_q.corr;
      SRC_ONE: load_value = 64'd1;
      SRC_TWO: load_value = 64'd2;
      SRC_M1: load_value = '1;
      SRC_M2: load_value = {{63{1'b1}}, 1'b0};
      SRC_64: load_value = 64'd64;
      SRC_1E9: load_value = 64'd1_000_000_000;
      SRC_2P16: load_value = 64'd1 << 16;
      SRC_2P32: load_value = 64'd1 << 32;
      SRC_2P52: load_value = 64'd1 << 52;
      SRC_NOMINAL: load_value = VALUE_W'(NOMINAL_INCR);
      SRC_99: load_value = 64'd99;
      SRC_R: load_value = {8'd0, (param_word[0] == '0) ? 32'd1 : param_word[0], 24'd0};
      SRC_QP: load_value = VALUE_W'(param_word[1]);
      SRC_QF: load_value = VALUE_W'(param_word[2]);
      SRC_GATE: load_value = VALUE_W'(param_word[3][15:0]);
      SRC_THR: load_value = {2'd0, param_word[4][29:0], 32'd0};
      SRC_DSHIFT: load_value = VALUE_W'(param_word[5][4:0]);
      SRC_P0P: load_value = {8'd0, param_word[6], 24'd0};
      SRC_P0F: load_value = {1'b0, param_word[7][30:0], 32'd0};
      SRC_ASYM: load_value = delay_asym;
      SRC_SLEWLIM: load_value = VALUE_W'(1) << (6'd15 + 6'(slew_limit_shift));
      default: load_value = '0;
    endcase
  end

endmodule
