// Time counter

module gq_tod
  import gq_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  gq_tbus_t            tbus_in,
    output gq_tbus_t            tbus_out,
           gq_cfg_if.unit       cfg,
           gq_tod_cmd_if.tod    sw_cmd,
           gq_tod_cmd_if.tod    servo_cmd,
           gq_time_if.tod_src   time_out,
           gq_tod_status_if.tod status,
           gq_evt_if.src        evt,
    input  logic                pps_in,
    output logic                pps_out
);

  localparam int unsigned SEC_LO_W = 32;
  localparam int unsigned SEC_HI_W = SEC_W - SEC_LO_W;
  localparam int unsigned WRAP_W = 32;
  localparam int unsigned STATE_DELAY = D_TOD - 3;
  localparam int unsigned QUIET_WORDS = D_TOD - 2;
  localparam int unsigned QUIET_W = $clog2(QUIET_WORDS + 1);
  localparam int unsigned CHUNK_W = 32;
  localparam int unsigned CHUNKS = (TBUS_W + CHUNK_W - 1) / CHUNK_W;
  localparam int unsigned ECHO_W = CHUNKS * CHUNK_W;

  typedef struct packed {
    logic               valid;
    logic [EPOCH_W-1:0] epoch;
  } local_state_t;

  localparam local_state_t STATE_RESET = '{valid: 1'b0, epoch: '0};
  localparam logic [WRAP_W-1:0] WRAP_RESET = -WRAP_W'(NS_PER_SEC);

  // Configuration in use
  logic                          drive_en;
  logic                          servo_en;
  logic         [          31:0] load_period;
  logic         [           4:0] slew_shift;
  logic         [          31:0] pps_width;
  logic         [          31:0] pps_offset;

  // Bus input register
  gq_tbus_t                      in_q;
  logic                          live_q;
  logic                          word_valid;
  logic                          word_load;
  logic         [    INCR_W-1:0] word_incr;
  logic         [   QUIET_W-1:0] quiet_q;
  logic                          bus_valid_prev_q;
  logic                          time_lost_q;

  // Local counter operands, delayed to their field stage
  logic         [FRAC_VIS_W-1:0] vis_op_q;
  logic         [      NS_W-1:0] ns_op_a_q;
  logic         [      NS_W-1:0] ns_op_q;
  logic         [    WRAP_W-1:0] ns_wrap_op_q;
  logic         [     SEC_W-1:0] sec_op_a_q;
  logic         [     SEC_W-1:0] sec_op_b_q;
  logic         [  SEC_LO_W-1:0] sec_lo_op_q;
  logic         [  SEC_HI_W-1:0] sec_hi_op_c_q;
  logic         [  SEC_HI_W-1:0] sec_hi_op_q;

  // Local state after each word, and its copy aligned with the counter
  local_state_t                  state_q;
  logic         [    INCR_W-1:0] freq_q;
  local_state_t                  state_delay_q    [STATE_DELAY];
  gq_tod_t                       counter_tod;
  logic         [      NS_W-1:0] ns_early;
  logic         [  SEC_LO_W-1:0] sec_lo_early;
  logic         [  SEC_HI_W-1:0] sec_hi_early;
  gq_tod_t                       local_tod_q;
  local_state_t                  local_q;

  // Driver and echo check
  gq_tbus_t                      drive_word;
  gq_tbus_t                      echo_a_q;
  gq_tbus_t                      echo_b_q;
  logic         [    ECHO_W-1:0] echo_diff;
  logic         [    CHUNKS-1:0] echo_chunk_q;
  logic                          slew_active;
  logic                          handover_err;
  logic                          step_done;
  logic         [   EPOCH_W-1:0] step_epoch;

  logic                          pps_out_q;
  logic                          pps_event_valid;
  gq_event_t                     pps_event_rec;

  assign drive_en = cfg.cfg.drive_en;
  assign servo_en = cfg.cfg.servo_en;
  assign load_period = cfg.cfg.load_period;
  assign slew_shift = cfg.cfg.slew_shift;
  assign pps_width = cfg.cfg.pps_width;
  assign pps_offset = cfg.cfg.pps_offset;

  // Register the bus word, and ignore the word left in the register by reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_q   <= '0;
      live_q <= 1'b0;
    end else begin
      in_q   <= tbus_in;
      live_q <= 1'b1;
    end
  end

  assign word_valid = live_q && in_q.valid;
  assign word_load  = word_valid && in_q.load;

  // Add the bus increment, or flywheel at the held frequency
  always_comb begin
    word_incr = '0;
    if (word_valid) word_incr = in_q.incr;
    else if (live_q) word_incr = freq_q;
  end

  // Update the local state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= STATE_RESET;
      freq_q  <= NOMINAL_INCR;
    end else begin
      if (word_load) begin
        state_q.valid <= 1'b1;
        state_q.epoch <= in_q.epoch;
      end
      if (word_valid) freq_q <= in_q.freq;
    end
  end

  // Delay the operands to their field stages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vis_op_q      <= '0;
      ns_op_a_q     <= '0;
      ns_op_q       <= '0;
      ns_wrap_op_q  <= WRAP_RESET;
      sec_op_a_q    <= '0;
      sec_op_b_q    <= '0;
      sec_lo_op_q   <= '0;
      sec_hi_op_c_q <= '0;
      sec_hi_op_q   <= '0;
    end else begin
      vis_op_q      <= word_load ? in_q.tod.frac[FRAC_W-1:GUARD_W] : word_incr[FRAC_W-1:GUARD_W];
      ns_op_a_q     <= word_load ? in_q.tod.ns : NS_W'(word_incr[INCR_W-1:FRAC_W]);
      sec_op_a_q    <= word_load ? in_q.tod.sec : '0;
      ns_op_q       <= ns_op_a_q;
      ns_wrap_op_q  <= WRAP_W'(ns_op_a_q) - WRAP_W'(NS_PER_SEC);
      sec_op_b_q    <= sec_op_a_q;
      sec_lo_op_q   <= sec_op_b_q[SEC_LO_W-1:0];
      sec_hi_op_c_q <= sec_op_b_q[SEC_W-1:SEC_LO_W];
      sec_hi_op_q   <= sec_hi_op_c_q;
    end
  end

  gq_tod_counter u_local (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (word_load),
      .guard_op    (word_load ? in_q.tod.frac[GUARD_W-1:0] : word_incr[GUARD_W-1:0]),
      .vis_op      (vis_op_q),
      .ns_op       (ns_op_q),
      .ns_wrap_op  (ns_wrap_op_q),
      .sec_lo_op   (sec_lo_op_q),
      .sec_hi_op   (sec_hi_op_q),
      .value       (counter_tod),
      .ns_early    (ns_early),
      .sec_lo_early(sec_lo_early),
      .sec_hi_early(sec_hi_early)
  );

  // Align the state with the counter and register the local time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_delay_q <= '{default: STATE_RESET};
      local_q       <= STATE_RESET;
      local_tod_q   <= '0;
    end else begin
      state_delay_q[0] <= state_q;
      for (int i = 1; i < STATE_DELAY; i++) state_delay_q[i] <= state_delay_q[i-1];
      local_q     <= state_delay_q[STATE_DELAY-1];
      local_tod_q <= counter_tod;
    end
  end

  assign time_out.tod   = local_tod_q;
  assign time_out.valid = local_q.valid && rst_n;
  assign time_out.epoch = local_q.epoch;

  // Give the held frequency without the tod_* alignment, because it is read only after a quiet bus
  assign time_out.freq  = freq_q;

  // Count invalid words for the handover wait, and report time lost
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet_q          <= '0;
      bus_valid_prev_q <= 1'b0;
      time_lost_q      <= 1'b0;
    end else begin
      if (word_valid) quiet_q <= '0;
      else if (live_q && quiet_q != QUIET_W'(QUIET_WORDS)) quiet_q <= quiet_q + QUIET_W'(1);
      bus_valid_prev_q <= word_valid;
      time_lost_q      <= live_q && !in_q.valid && bus_valid_prev_q && state_q.valid;
    end
  end

  gq_tod_master u_master (
      .clk         (clk),
      .rst_n       (rst_n),
      .drive_en    (drive_en),
      .servo_en    (servo_en),
      .load_period (load_period),
      .slew_shift  (slew_shift),
      .set_epoch   (cfg.cfg.set_epoch),
      .sw_cmd      (sw_cmd.cmd),
      .servo_cmd   (servo_cmd.cmd),
      .local_valid (local_q.valid),
      .local_epoch (local_q.epoch),
      .local_tod   (local_tod_q),
      .local_freq  (freq_q),
      .bus_valid   (word_valid),
      .bus_quiet   (quiet_q == QUIET_W'(QUIET_WORDS)),
      .tbus_out    (drive_word),
      .slew_active (slew_active),
      .handover_err(handover_err),
      .step_done   (step_done),
      .step_epoch  (step_epoch)
  );

  assign tbus_out  = rst_n ? drive_word : '0;

  // Compare the echo with the word sent TBUS_CHIP_FLOPS cycles earlier, a word part per chunk.
  // Pad the difference to whole chunks, because a part-select past its end reads X.
  assign echo_diff = ECHO_W'(tbus_in ^ echo_b_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      echo_a_q     <= '0;
      echo_b_q     <= '0;
      echo_chunk_q <= '0;
    end else begin
      echo_a_q <= drive_word;
      echo_b_q <= echo_a_q;
      for (int i = 0; i < CHUNKS; i++) begin
        echo_chunk_q[i] <= echo_b_q.valid && (echo_diff[i*CHUNK_W+:CHUNK_W] != '0);
      end
    end
  end

  // Status
  assign status.driving = drive_word.valid && rst_n;
  assign status.slew_active = slew_active;
  assign status.handover_err = handover_err;
  assign status.echo_mismatch = echo_chunk_q != '0;
  assign status.time_lost = time_lost_q;
  assign status.step_done = step_done;
  assign status.step_epoch = step_epoch;

  gq_tod_pps u_pps (
      .clk         (clk),
      .rst_n       (rst_n),
      .pps_width   (pps_width),
      .pps_offset  (pps_offset),
      .ns_early    (ns_early),
      .sec_lo_early(sec_lo_early),
      .sec_hi_early(sec_hi_early),
      .local_valid (local_q.valid),
      .local_epoch (local_q.epoch),
      .local_tod   (local_tod_q),
      .pps_in      (pps_in),
      .pps_out     (pps_out_q),
      .event_valid (pps_event_valid),
      .event_rec   (pps_event_rec)
  );

  assign pps_out = pps_out_q && rst_n;

  assign evt.valid = pps_event_valid;
  assign evt.event_rec = pps_event_rec;
  assign evt.count = pps_event_valid ? (CNT_N'(1) << CNT_PPS_IN) : '0;

endmodule
