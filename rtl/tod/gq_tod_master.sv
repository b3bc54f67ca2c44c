// Master counter and bus driver

module gq_tod_master
  import gq_pkg::*;
#(
    localparam int unsigned SEC_LO_W = 32,
    localparam int unsigned SEC_HI_W = SEC_W - SEC_LO_W,
    localparam int unsigned WRAP_W   = 32
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      drive_en,
    input  logic                      servo_en,
    input  logic        [       31:0] load_period,
    input  logic        [        4:0] slew_shift,
    input  logic        [EPOCH_W-1:0] set_epoch,
    input  gq_tod_cmd_t               sw_cmd,
    input  gq_tod_cmd_t               servo_cmd,
    input  logic                      local_valid,
    input  logic        [EPOCH_W-1:0] local_epoch,
    input  gq_tod_t                   local_tod,
    input  logic        [ INCR_W-1:0] local_freq,
    input  logic                      bus_valid,
    input  logic                      bus_quiet,
    output gq_tbus_t                  tbus_out,
    output logic                      slew_active,
    output logic                      handover_err,
    output logic                      step_done,
    output logic        [EPOCH_W-1:0] step_epoch
);

  // Stage A to tbus_out, and the catch-up that covers it, the loop and the receiver
  localparam int unsigned MASTER_LAT = 8;
  localparam int unsigned CATCHUP_WORDS = MASTER_LAT + TBUS_CHIP_FLOPS + D_TOD;
  localparam int unsigned CATCHUP_W = $clog2(CATCHUP_WORDS + 1);
  localparam int unsigned SLEW_MAX = 24;
  localparam int unsigned SLEW_W = SLEW_MAX + 1;
  localparam int unsigned LO_W = 32;
  localparam int unsigned HI_W = INCR_W - LO_W;
  localparam int unsigned INFO_DELAY = 5;

  typedef enum logic [2:0] {
    M_IDLE,
    M_WAIT,
    M_CATCHUP,
    M_DRIVE,
    M_HOLD
  } state_e;

  typedef struct packed {
    logic               send;
    logic               bus_load;
    logic               new_epoch;
    logic [EPOCH_W-1:0] epoch;
    logic [INCR_W-1:0]  freq;
    logic [INCR_W-1:0]  incr;
  } word_info_t;

  // Arbitrated commands
  logic                        cmd_set;
  logic                        cmd_step;
  logic                        cmd_slew;
  logic                        cmd_incr;
  gq_offset_t                  cmd_step_offset;
  logic       [          63:0] cmd_slew_offset;
  logic       [    INCR_W-1:0] cmd_incr_value;
  logic       [           4:0] cmd_shift;
  logic       [    INCR_W-1:0] cmd_slew_word;
  logic       [    SLEW_W-1:0] cmd_slew_len;

  // Commands held for stage A
  logic                        set_q;
  logic                        step_q;
  gq_ts_t                      value_q;
  logic                        slew_q;
  logic       [    INCR_W-1:0] slew_step_q;
  logic       [    SLEW_W-1:0] slew_len_q;
  logic       [    INCR_W-1:0] freq_q;

  // Stage A state
  state_e                      state_q;
  state_e                      state_d;
  logic       [ CATCHUP_W-1:0] catchup_left_q;
  logic       [ CATCHUP_W-1:0] catchup_left_d;
  logic                        first_q;
  logic                        first_d;
  logic       [   EPOCH_W-1:0] epoch_q;
  logic       [   EPOCH_W-1:0] epoch_d;
  logic       [          31:0] since_q;
  logic       [          31:0] since_d;
  logic       [    SLEW_W-1:0] slew_left_q;
  logic       [    SLEW_W-1:0] slew_left_d;
  logic       [    INCR_W-1:0] catch_freq_q;
  logic       [   EPOCH_W-1:0] idle_epoch;
  logic                        seed;
  logic                        raise_err;
  logic                        drive_word;
  logic                        periodic;

  // Word built in stage A
  logic                        word_send;
  logic                        word_load;
  gq_tod_t                     word_value;
  logic                        word_bus_load;
  logic                        word_new_epoch;
  logic       [   EPOCH_W-1:0] word_epoch;
  logic       [    INCR_W-1:0] word_base;
  logic                        word_slew;
  logic       [    INCR_W-1:0] word_step;
  logic       [        LO_W:0] word_lo_sum;

  // Stage B
  logic                        b_send;
  logic                        b_bus_load;
  logic                        b_new_epoch;
  logic       [   EPOCH_W-1:0] b_epoch;
  logic       [    INCR_W-1:0] b_freq;
  logic                        b_load;
  gq_tod_t                     b_value;
  logic       [      LO_W-1:0] b_incr_lo;
  logic                        b_carry;
  logic       [      HI_W-1:0] b_base_hi;
  logic       [      HI_W-1:0] b_step_hi;

  // Stage C, the counter input
  word_info_t                  c_info;
  logic                        c_load;
  gq_tod_t                     c_value;
  word_info_t                  info_delay_q        [INFO_DELAY];

  // Counter operands
  logic       [   GUARD_W-1:0] guard_op;
  logic       [FRAC_VIS_W-1:0] vis_op;
  logic       [      NS_W-1:0] ns_op;
  logic       [    WRAP_W-1:0] ns_wrap_op;
  logic       [  SEC_LO_W-1:0] sec_lo_op;
  logic       [  SEC_HI_W-1:0] sec_hi_op;
  gq_tod_t                     master_tod;
  logic       [      NS_W-1:0] master_ns_early;
  logic       [  SEC_LO_W-1:0] master_sec_lo_early;
  logic       [  SEC_HI_W-1:0] master_sec_hi_early;

  word_info_t                  out_info;
  gq_tbus_t                    out_q;
  logic                        step_done_q;
  logic       [   EPOCH_W-1:0] step_epoch_q;
  logic                        err_q;
  logic                        slew_active_q;

  // Choose the source of each command, set-time over step over slew
  always_comb begin
    cmd_set = sw_cmd.set_time;
    cmd_step = !cmd_set && (servo_en ? servo_cmd.step : sw_cmd.step);
    cmd_slew = !cmd_set && !cmd_step && (servo_en ? servo_cmd.slew : sw_cmd.slew);
    cmd_incr = servo_en ? servo_cmd.incr : sw_cmd.incr;
    cmd_step_offset = servo_en ? servo_cmd.step_offset : sw_cmd.step_offset;
    cmd_slew_offset = servo_en ? servo_cmd.slew_offset : sw_cmd.slew_offset;
    cmd_incr_value = servo_en ? servo_cmd.incr_value : sw_cmd.incr_value;
    cmd_shift = (slew_shift > 5'(SLEW_MAX)) ? 5'(SLEW_MAX) : slew_shift;
    cmd_slew_word = INCR_W'(cmd_slew_offset << (5'(SLEW_MAX) - cmd_shift));
    cmd_slew_len = (SLEW_W'(1) << cmd_shift) - SLEW_W'(1);
  end

  // Hold the commands for stage A
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_q        <= 1'b0;
      step_q       <= 1'b0;
      value_q      <= '0;
      slew_q       <= 1'b0;
      slew_step_q  <= '0;
      slew_len_q   <= '0;
      freq_q       <= NOMINAL_INCR;
    end else begin
      set_q  <= cmd_set;
      step_q <= cmd_step;
      slew_q <= cmd_slew;

      // Hold one value, a set-time shutting out a step of the same cycle
      if (cmd_set) begin
        value_q.sec  <= sw_cmd.set_value.sec;
        value_q.ns   <= sw_cmd.set_value.ns;
        value_q.frac <= sw_cmd.set_value.frac[FRAC_W-1:GUARD_W];
      end else if (cmd_step) begin
        value_q.sec  <= cmd_step_offset.sec;
        value_q.ns   <= cmd_step_offset.ns;
        value_q.frac <= cmd_step_offset.frac;
      end
      if (cmd_slew) begin
        slew_step_q <= cmd_slew_word;
        slew_len_q  <= cmd_slew_len;
      end
      if (cmd_incr) freq_q <= cmd_incr_value;
      else if (seed) freq_q <= local_freq;
    end
  end

  // Use the software epoch while the local time is invalid, because no bus word can supply it
  assign idle_epoch = local_valid ? local_epoch : set_epoch;

  // Build the word of this cycle
  assign drive_word = drive_en && (state_q == M_DRIVE || set_q);
  assign periodic   = (load_period != '0) && (since_q >= load_period);

  always_comb begin
    state_d = state_q;
    catchup_left_d = catchup_left_q;
    first_d = 1'b0;
    epoch_d = epoch_q;
    since_d = since_q;
    slew_left_d = '0;
    seed = 1'b0;
    raise_err = 1'b0;
    word_send = 1'b0;
    word_load = 1'b0;
    word_value = '0;
    word_bus_load = 1'b0;
    word_new_epoch = 1'b0;
    word_epoch = epoch_q;
    word_base = freq_q;
    word_slew = 1'b0;

    if (!drive_en) begin
      state_d = M_IDLE;
      epoch_d = idle_epoch;
    end else if (drive_word) begin
      state_d   = M_DRIVE;
      word_send = 1'b1;
      if (first_q) word_base = catch_freq_q;

      // Set-time loads, a step adds its offset, and both open a new epoch
      if (set_q) begin
        word_load = 1'b1;
        word_value = {value_q, GUARD_W'(0)};
        word_new_epoch = 1'b1;
      end else if (step_q) begin
        word_value = {value_q, GUARD_W'(0)};
        word_new_epoch = 1'b1;
      end
      if (word_new_epoch) word_epoch = epoch_q + EPOCH_W'(1);
      word_bus_load = word_new_epoch || first_q || periodic;
      epoch_d = word_epoch;
      since_d = word_bus_load ? 32'd1 : since_q + 32'(since_q != '1);

      // Start or continue a slew
      if (slew_q) begin
        word_slew   = 1'b1;
        slew_left_d = slew_len_q;
      end else if (slew_left_q != '0) begin
        word_slew   = 1'b1;
        slew_left_d = slew_left_q - SLEW_W'(1);
      end
    end else begin
      unique case (state_q)
        M_IDLE: begin
          epoch_d = idle_epoch;
          if (local_valid) begin
            state_d = M_WAIT;
          end else begin
            state_d   = M_HOLD;
            raise_err = 1'b1;
          end
        end
        M_WAIT: begin
          if (bus_quiet) begin
            seed = 1'b1;
            state_d = M_CATCHUP;
            catchup_left_d = CATCHUP_W'(CATCHUP_WORDS);
            word_load = 1'b1;
            word_value = local_tod;
            word_epoch = local_epoch;
            epoch_d = idle_epoch;
          end else begin
            epoch_d = idle_epoch;
          end
        end
        M_CATCHUP: begin
          if (bus_valid) begin
            state_d = M_WAIT;
            epoch_d = idle_epoch;
          end else begin
            word_base = {catch_freq_q[INCR_W-2:0], 1'b0};
            catchup_left_d = catchup_left_q - CATCHUP_W'(1);
            if (catchup_left_q == CATCHUP_W'(1)) begin
              state_d = M_DRIVE;
              first_d = 1'b1;
            end
          end
        end
        default: begin
          epoch_d = idle_epoch;
        end
      endcase
    end

    word_step = word_slew ? slew_step_q : '0;
  end

  // Sum the low half of the increment
  assign word_lo_sum = {1'b0, word_base[LO_W-1:0]} + {1'b0, word_step[LO_W-1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q        <= M_IDLE;
      catchup_left_q <= '0;
      first_q        <= 1'b0;
      epoch_q        <= '0;
      since_q        <= '0;
      slew_left_q    <= '0;
      catch_freq_q   <= NOMINAL_INCR;
      err_q          <= 1'b0;
      slew_active_q  <= 1'b0;
    end else begin
      state_q        <= state_d;
      catchup_left_q <= catchup_left_d;
      first_q        <= first_d;
      epoch_q        <= epoch_d;
      since_q        <= since_d;
      slew_left_q    <= slew_left_d;
      err_q          <= raise_err;
      slew_active_q  <= word_slew;
      if (seed) catch_freq_q <= local_freq;
    end
  end

  // Stage B, high half of the increment
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_send      <= 1'b0;
      b_bus_load  <= 1'b0;
      b_new_epoch <= 1'b0;
      b_epoch     <= '0;
      b_freq      <= '0;
      b_load    <= 1'b0;
      b_value   <= '0;
      b_incr_lo <= '0;
      b_carry   <= 1'b0;
      b_base_hi <= '0;
      b_step_hi <= '0;
    end else begin
      b_send      <= word_send;
      b_bus_load  <= word_bus_load;
      b_new_epoch <= word_new_epoch;
      b_epoch     <= word_epoch;
      b_freq      <= word_base;
      b_load           <= word_load;
      b_value          <= word_value;
      b_incr_lo        <= word_lo_sum[LO_W-1:0];
      b_carry          <= word_lo_sum[LO_W];
      b_base_hi        <= word_base[INCR_W-1:LO_W];
      b_step_hi        <= word_step[INCR_W-1:LO_W];
    end
  end

  // Stage C, complete increment into the counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_info  <= '0;
      c_load  <= 1'b0;
      c_value <= '0;
    end else begin
      c_info.send      <= b_send && drive_en;
      c_info.bus_load  <= b_bus_load;
      c_info.new_epoch <= b_new_epoch;
      c_info.epoch     <= b_epoch;
      c_info.freq      <= b_freq;
      c_info.incr      <= {b_base_hi + b_step_hi + HI_W'(b_carry), b_incr_lo};
      c_load      <= b_load;
      c_value     <= b_value;
    end
  end

  gq_tod_step u_step (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (c_load),
      .incr      (c_info.incr),
      .value     (c_value),
      .guard_op  (guard_op),
      .vis_op    (vis_op),
      .ns_op     (ns_op),
      .ns_wrap_op(ns_wrap_op),
      .sec_lo_op (sec_lo_op),
      .sec_hi_op (sec_hi_op)
  );

  gq_tod_counter u_counter (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (c_load),
      .guard_op    (guard_op),
      .vis_op      (vis_op),
      .ns_op       (ns_op),
      .ns_wrap_op  (ns_wrap_op),
      .sec_lo_op   (sec_lo_op),
      .sec_hi_op   (sec_hi_op),
      .value       (master_tod),
      .ns_early    (master_ns_early),
      .sec_lo_early(master_sec_lo_early),
      .sec_hi_early(master_sec_hi_early)
  );

  // Carry the word fields along the counter latency, dropping sends when drive stops
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      info_delay_q <= '{default: '0};
    end else begin
      info_delay_q[0] <= c_info;
      info_delay_q[0].send <= c_info.send && drive_en;
      for (int i = 1; i < INFO_DELAY; i++) begin
        info_delay_q[i] <= info_delay_q[i-1];
        info_delay_q[i].send <= info_delay_q[i-1].send && drive_en;
      end
    end
  end

  assign out_info = info_delay_q[INFO_DELAY-1];

  // Register the bus word, all zero unless sent
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_q        <= '0;
      step_done_q  <= 1'b0;
      step_epoch_q <= '0;
    end else begin
      out_q       <= '0;
      step_done_q <= 1'b0;
      if (out_info.send && drive_en) begin
        out_q.valid <= 1'b1;
        out_q.incr  <= out_info.incr;
        out_q.freq  <= out_info.freq;
        out_q.load  <= out_info.bus_load;
        out_q.epoch <= out_info.epoch;
        out_q.tod   <= master_tod;
        step_done_q <= out_info.new_epoch;
      end
      if (out_info.send && out_info.new_epoch) step_epoch_q <= out_info.epoch;
    end
  end

  assign tbus_out = out_q;
  assign step_done = step_done_q;
  assign step_epoch = step_epoch_q;
  assign handover_err = err_q;
  assign slew_active = slew_active_q;

  // Keep the master early fields and the servo set-time unused, set-time being software only
  logic unused_inputs;
  assign unused_inputs = ^{
    master_ns_early,
    master_sec_lo_early,
    master_sec_hi_early,
    servo_cmd.set_time,
    servo_cmd.set_value
  };

endmodule
