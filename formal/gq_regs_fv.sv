// Register counter formal harness

module gq_regs_fv
  import gq_pkg::*;
#(
    localparam int unsigned SOURCES = 6,
    localparam int unsigned DROPS   = SOURCES + 1,
    localparam int unsigned INC_W   = $clog2(SOURCES + DROPS + 1),
    localparam int unsigned CNT_W   = $clog2(CNT_N)
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       psel,
    input logic                                       penable,
    input logic                                       pwrite,
    input logic      [               11:0]            paddr,
    input logic      [               31:0]            pwdata,
    input logic      [                3:0]            pstrb,
    input logic      [                5:0]            tod_flags,
    input logic      [        EPOCH_W-1:0]            step_epoch,
    input gq_tod_t                                    time_tod,
    input logic                                       time_valid,
    input logic      [        EPOCH_W-1:0]            time_epoch,
    input logic      [         INCR_W-1:0]            time_freq,
    input logic      [SERVO_STATES*32-1:0]            servo_value,
    input logic      [        SOURCES-1:0]            src_valid,
    input gq_event_t [        SOURCES-1:0]            src_rec,
    input logic      [        SOURCES-1:0][CNT_N-1:0] src_count
);

  gq_cfg_if cfg ();
  gq_tod_cmd_if cmd ();
  gq_tod_status_if tod_status ();
  gq_time_if time_in ();
  gq_servo_state_if servo_state ();
  gq_evt_if evt[SOURCES] ();

  logic             init_q = 1'b1;
  logic [     31:0] prdata;
  logic             pready;
  logic             pslverr;
  logic             irq;
  logic [DROPS-1:0] drop;
  logic             read_counter;

  // Ghost state
  logic [CNT_W-1:0] pick;
  logic [INC_W-1:0] taken;
  logic [INC_W-1:0] taken_1_q;
  logic [INC_W-1:0] taken_2_q;
  logic [     31:0] model_q;
  logic [     31:0] value;
  logic [     31:0] value_past_q;
  logic [INC_W-1:0] added_past_q;
  logic [     32:0] total;
  logic [INC_W-1:0] held;
  logic             stages_ok;
  logic             run_past_q;
  logic             reset_past_q;
  logic             setup_past_q;
  logic [     11:0] paddr_past_q;

  gq_regs u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .cfg        (cfg),
      .cmd        (cmd),
      .tod_status (tod_status),
      .time_in    (time_in),
      .servo_state(servo_state),
      .tod_evt    (evt[EVQ_SRC_TOD]),
      .rx_evt     (evt[EVQ_SRC_RX]),
      .tx_evt     (evt[EVQ_SRC_TX]),
      .match_evt  (evt[EVQ_SRC_MATCH]),
      .fup_evt    (evt[EVQ_SRC_FUP]),
      .servo_evt  (evt[EVQ_SRC_SERVO]),
      .irq        (irq)
  );

  // Drive the block's inputs freely
  assign tod_status.driving       = tod_flags[0];
  assign tod_status.slew_active   = tod_flags[1];
  assign tod_status.handover_err  = tod_flags[2];
  assign tod_status.echo_mismatch = tod_flags[3];
  assign tod_status.time_lost     = tod_flags[4];
  assign tod_status.step_done     = tod_flags[5];
  assign tod_status.step_epoch    = step_epoch;
  assign time_in.tod              = time_tod;
  assign time_in.valid            = time_valid;
  assign time_in.epoch            = time_epoch;
  assign time_in.freq             = time_freq;
  assign servo_state.state        = servo_value;

  for (genvar s = 0; s < SOURCES; s++) begin : g_src
    assign evt[s].valid     = src_valid[s];
    assign evt[s].event_rec = src_rec[s];
    assign evt[s].count     = src_count[s];
  end

  // Look into the design. The event queue is a cut black box, so its drop pulses are free.
  assign drop = u_dut.evq_drop;

  // Start in reset
  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // Keep each unit to the counters that the specification gives it
  function automatic bit owns(int unsigned source, int unsigned index);
    case (source)
      EVQ_SRC_TOD: return index == CNT_PPS_IN;
      EVQ_SRC_RX: return index >= CNT_RX_FRAMES && index <= CNT_RX_OVERFLOW;
      EVQ_SRC_TX:
      return (index >= CNT_TX_FRAMES && index <= CNT_TX_TIMESTAMPS) ||
          index == CNT_SYNC_TX_TIMESTAMP;
      EVQ_SRC_MATCH:
      return (index >= CNT_SYNC_FOLLOW_UP && index <= CNT_SYNC_STORE_FULL) ||
          (index >= CNT_DELAY_RESP_SENT && index <= CNT_TEMPLATE_DUP);
      EVQ_SRC_FUP: return index == CNT_TEMPLATE_DROP;
      EVQ_SRC_SERVO: return index >= CNT_SERVO_OUTLIER && index <= CNT_SERVO_MEAS_DROP;
      default: return 1'b0;
    endcase
  endfunction

  for (genvar s = 0; s < SOURCES; s++) begin : g_owned
    for (genvar i = 0; i < CNT_N; i++) begin : g_counter
      if (!owns(s, i)) begin : g_other
        always_comb assume (!src_count[s][i]);
      end
    end
  end

  // Keep to the APB phases. An access follows its setup phase with the same address, or
  // continues an access that was open across reset.
  always_ff @(posedge clk) begin
    setup_past_q <= rst_n && psel && !penable;
    reset_past_q <= !rst_n;
    paddr_past_q <= paddr;
  end

  always_comb begin
    if (rst_n && psel && penable) begin
      assume ((setup_past_q || reset_past_q) && paddr == paddr_past_q);
    end
  end

  // Pick the checked counter once, as a register without reset that never changes. A proof for
  // one free counter covers every counter.
  always_ff @(posedge clk) pick <= pick;

  always_comb begin
    assume (32'(pick) < CNT_N);
  end

  // Count the increments that the picked counter takes in this cycle
  always_comb begin
    taken = '0;
    for (int s = 0; s < SOURCES; s++) taken = taken + INC_W'(src_count[s][pick]);
    if (pick == CNT_EVQ_DROP) begin
      for (int d = 0; d < DROPS; d++) taken = taken + INC_W'(drop[d]);
    end
  end

  // Model the counter as the sum, modulo 2^32, of the increments made three or more cycles ago
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_1_q <= '0;
      taken_2_q <= '0;
      model_q   <= '0;
    end else begin
      taken_1_q <= taken;
      taken_2_q <= taken_1_q;
      model_q   <= model_q + 32'(taken_2_q);
    end
  end

  always_ff @(posedge clk) begin
    value_past_q <= value;
    added_past_q <= taken_2_q;
    run_past_q   <= rst_n;
  end

  assign value = u_dut.counter[pick];
  assign total = 33'(value_past_q) + 33'(added_past_q);

  // Relate the increment stages of the design to the delayed counts
  always_comb begin
    held = '0;
    for (int s = 0; s < SOURCES; s++) held = held + INC_W'(u_dut.u_counters.count_q[s][pick]);
    if (pick == CNT_EVQ_DROP) begin
      for (int d = 0; d < DROPS; d++) held = held + INC_W'(u_dut.u_counters.drop_q[d]);
    end
  end

  assign stages_ok = held == taken_1_q && u_dut.u_counters.inc_q[pick] == taken_2_q;

  // Decode a read of the picked counter
  assign read_counter = rst_n && psel && penable && !pwrite && paddr[11:9] == 3'b001 &&
      paddr[8:2] == 7'(pick) && paddr[1:0] == 2'b00;

  always_comb begin
    if (rst_n) begin
      // The counter adds its increments and drops the carry out of bit 31
      if (run_past_q) a_count_step : assert (value == total[31:0]);

      // A read returns every increment made up to three cycles before its access phase
      if (read_counter) a_read : assert (prdata == model_q && !pslverr);

      a_layout_count : assert (value == model_q);
      a_layout_stages : assert (stages_ok);
    end
  end

endmodule
