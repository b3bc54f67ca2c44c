// Servo micro-sequencer

module gq_servo_seq
  import gq_pkg::*;
  import gq_servo_pkg::*;
#(
    localparam int unsigned WAIT_W = $clog2(SERVO_STEP_WAIT + 1)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      queue_empty,
    output logic                      pop,
    input  gq_meas_e                  current_kind,
    input  logic        [EPOCH_W-1:0] current_epoch,
    input  logic        [EPOCH_W-1:0] local_epoch,
    input  logic        [        7:0] reject_limit,
    output logic        [   PC_W-1:0] pc,
    output logic                      fetch,
    input  instr_t                    prog_instr,
    output instr_t                    instr,
    output logic                      mac_start,
    input  logic                      mac_done,
    input  logic                      flag_n,
    input  logic                      flag_z,
    input  logic        [VALUE_W-1:0] ra_value,
    output gq_tod_cmd_t               cmd,
    output logic                      event_step,
    output logic                      event_outlier,
    output logic                      publish,
    output logic        [  FLAGS-1:0] flags,
    output logic        [EPOCH_W-1:0] epoch_last,
    output logic        [        7:0] rejects,
    output logic        [       31:0] updates,
    output logic                      processing,
    output logic                      step_wait
);

  typedef enum logic [2:0] {
    S_IDLE,
    S_START,
    S_FETCH,
    S_EXEC,
    S_WAIT,
    S_STEP_WAIT
  } state_e;

  state_e               state_q;
  state_e               state_d;
  logic   [   PC_W-1:0] pc_q;
  logic   [   PC_W-1:0] pc_d;
  instr_t               instr_q;
  logic   [  FLAGS-1:0] flags_q;
  logic   [  FLAGS-1:0] flags_d;
  logic   [EPOCH_W-1:0] epoch_last_q;
  logic                 first_q;
  logic   [        7:0] rejects_q;
  logic   [       31:0] updates_q;
  logic                 stepped_q;
  logic   [ WAIT_W-1:0] wait_count_q;
  logic                 publish_q;
  logic                 publish_d;
  logic                 taken;
  logic                 mac_op;
  logic                 epoch_changed;
  logic                 wait_over;

  // Output holding registers and command pulses
  logic   [ INCR_W-1:0] incr_value_q;
  logic   [       63:0] slew_value_q;
  logic   [  SEC_W-1:0] step_sec_q;
  logic   [   NS_W-1:0] step_ns_q;
  logic   [       31:0] step_frac_q;
  logic                 incr_q;
  logic                 slew_q;
  logic                 step_q;
  logic                 event_step_q;
  logic                 event_outlier_q;

  assign mac_op = instr_q.op inside {OP_ADD, OP_SUB, OP_MUL, OP_DIV, OP_MSB, OP_POW2, OP_LD,
                                     OP_SETSH};
  assign epoch_changed = local_epoch != epoch_last_q;
  assign wait_over = wait_count_q >= WAIT_W'(SERVO_STEP_WAIT - 1);

  // Evaluate a branch condition
  always_comb begin
    unique case (instr_q.cond)
      COND_ALWAYS: taken = 1'b1;
      COND_N: taken = flag_n;
      COND_NN: taken = !flag_n;
      COND_Z: taken = flag_z;
      COND_NZ: taken = !flag_z;
      COND_GT: taken = !flag_n && !flag_z;
      COND_LE: taken = flag_n || flag_z;
      COND_REJLIM: taken = (reject_limit != '0) && (rejects_q >= reject_limit);
      default: begin
        if (instr_q.cond[4:3] == 2'b10) taken = flags_q[instr_q.cond[2:0]];
        else taken = !flags_q[instr_q.cond[2:0]];
      end
    endcase
  end

  // Next state, program counter and flags
  always_comb begin
    state_d   = state_q;
    pc_d      = pc_q;
    flags_d   = flags_q;
    pop       = 1'b0;
    mac_start = 1'b0;
    publish_d = 1'b0;
    unique case (state_q)
      S_IDLE: begin
        if (!queue_empty) begin
          pop     = 1'b1;
          state_d = S_START;
        end
      end
      S_START: begin
        if (epoch_changed) begin
          flags_d[F_DSMVALID] = 1'b0;
          flags_d[F_T2VALID]  = 1'b0;
          if (!flags_q[F_EXPECT]) flags_d[F_INIT] = 1'b0;
          flags_d[F_EXPECT] = 1'b0;
        end
        flags_d[F_DELAY] = current_kind == MEAS_DELAY;
        pc_d = '0;
        if (current_epoch != local_epoch) begin
          publish_d = 1'b1;
          state_d   = S_IDLE;
        end else begin
          state_d = S_FETCH;
        end
      end
      S_FETCH: begin
        pc_d    = pc_q + PC_W'(1);
        state_d = S_EXEC;
      end
      S_EXEC: begin
        state_d = S_FETCH;
        if (mac_op) begin
          mac_start = 1'b1;
          if (!mac_done) state_d = S_WAIT;
        end else begin
          unique case (instr_q.op)
            OP_BR: if (taken) pc_d = instr_q.imm;
            OP_FLAG: begin
              if (instr_q.rd[0]) flags_d = flags_q | instr_q.imm[FLAGS-1:0];
              else flags_d = flags_q & ~instr_q.imm[FLAGS-1:0];
            end
            OP_OUT, OP_CMD: ;
            default: begin
              publish_d = 1'b1;
              state_d   = stepped_q ? S_STEP_WAIT : S_IDLE;
            end
          endcase
        end
      end
      S_WAIT: begin
        if (mac_done) state_d = S_FETCH;
      end
      S_STEP_WAIT: begin
        if (epoch_changed) begin
          state_d = S_IDLE;
        end else if (wait_over) begin
          flags_d[F_INIT]   = 1'b0;
          flags_d[F_EXPECT] = 1'b0;
          publish_d         = 1'b1;
          state_d           = S_IDLE;
        end
      end
      default: state_d = S_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q      <= S_IDLE;
      pc_q         <= '0;
      instr_q      <= '0;
      flags_q      <= '0;
      epoch_last_q <= '0;
      first_q      <= 1'b1;
      publish_q    <= 1'b0;
    end else begin
      state_q   <= state_d;
      pc_q      <= pc_d;
      flags_q   <= flags_d;
      publish_q <= publish_d;
      first_q   <= 1'b0;
      if (state_q == S_FETCH) instr_q <= prog_instr;
      if (first_q || (state_q == S_START && epoch_changed)) epoch_last_q <= local_epoch;
    end
  end

  // Latch output values, pulse commands and records
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      incr_value_q    <= '0;
      slew_value_q    <= '0;
      step_sec_q      <= '0;
      step_ns_q       <= '0;
      step_frac_q     <= '0;
      incr_q          <= 1'b0;
      slew_q          <= 1'b0;
      step_q          <= 1'b0;
      event_step_q    <= 1'b0;
      event_outlier_q <= 1'b0;
      rejects_q       <= '0;
      updates_q       <= '0;
      stepped_q       <= 1'b0;
      wait_count_q    <= '0;
    end else begin
      incr_q          <= 1'b0;
      slew_q          <= 1'b0;
      step_q          <= 1'b0;
      event_step_q    <= 1'b0;
      event_outlier_q <= 1'b0;
      if (state_q == S_START) stepped_q <= 1'b0;
      if (!wait_over) wait_count_q <= wait_count_q + WAIT_W'(1);
      if (state_q == S_EXEC && instr_q.op == OP_OUT) begin
        unique case (instr_q.imm)
          PORT_INCR: incr_value_q <= ra_value[INCR_W-1:0];
          PORT_SLEW: slew_value_q <= ra_value;
          PORT_STEP_SEC: step_sec_q <= ra_value[SEC_W-1:0];
          PORT_STEP_NS: step_ns_q <= ra_value[NS_W-1:0];
          PORT_STEP_FRAC: step_frac_q <= ra_value[31:0];
          default: ;
        endcase
      end
      if (state_q == S_EXEC && instr_q.op == OP_CMD) begin
        incr_q <= instr_q.imm[CMD_BIT_INCR];
        slew_q <= instr_q.imm[CMD_BIT_SLEW];
        step_q <= instr_q.imm[CMD_BIT_STEP];
        if (instr_q.imm[CMD_BIT_STEP]) begin
          stepped_q    <= 1'b1;
          wait_count_q <= '0;
        end
        event_step_q    <= instr_q.imm[CMD_BIT_EV_STEP];
        event_outlier_q <= instr_q.imm[CMD_BIT_EV_OUTLIER];
        if (instr_q.imm[CMD_BIT_REJ_INC] && rejects_q != '1) rejects_q <= rejects_q + 8'd1;
        if (instr_q.imm[CMD_BIT_REJ_CLR]) rejects_q <= '0;
        if (instr_q.imm[CMD_BIT_UPDATE]) updates_q <= updates_q + 32'd1;
      end
    end
  end

  // Drive the values from the holding registers, since no OUT can follow a command before its pulse
  always_comb begin
    cmd                  = '0;
    cmd.incr             = incr_q;
    cmd.incr_value       = incr_value_q;
    cmd.slew             = slew_q;
    cmd.slew_offset      = slew_value_q;
    cmd.step             = step_q;
    cmd.step_offset.sec  = step_sec_q;
    cmd.step_offset.ns   = step_ns_q;
    cmd.step_offset.frac = step_frac_q;
  end

  assign pc            = pc_q;
  assign fetch         = state_q == S_FETCH;
  assign instr         = instr_q;
  assign event_step    = event_step_q;
  assign event_outlier = event_outlier_q;
  assign publish       = publish_q;
  assign flags         = flags_q;
  assign epoch_last    = epoch_last_q;
  assign rejects       = rejects_q;
  assign updates       = updates_q;
  assign processing    = state_q inside {S_START, S_FETCH, S_EXEC, S_WAIT};
  assign step_wait     = state_q == S_STEP_WAIT;

endmodule
