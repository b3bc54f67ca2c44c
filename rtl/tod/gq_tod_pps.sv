// 1PPS output and input capture

module gq_tod_pps
  import gq_pkg::*;
#(
    localparam int unsigned SEC_LO_W = 32,
    localparam int unsigned SEC_HI_W = SEC_W - SEC_LO_W
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic      [        31:0] pps_width,
    input  logic      [        31:0] pps_offset,
    input  logic      [    NS_W-1:0] ns_early,
    input  logic      [SEC_LO_W-1:0] sec_lo_early,
    input  logic      [SEC_HI_W-1:0] sec_hi_early,
    input  logic                     local_valid,
    input  logic      [ EPOCH_W-1:0] local_epoch,
    input  gq_tod_t                  local_tod,
    input  logic                     pps_in,
    output logic                     pps_out,
    output logic                     event_valid,
    output gq_event_t                event_rec
);

  localparam int unsigned CMP_W = 32;

  typedef struct packed {
    logic               valid;
    logic [EPOCH_W-1:0] epoch;
    gq_ts_t             ts;
  } capture_t;

  logic     [   CMP_W-1:0] offset_q;
  logic     [   CMP_W-1:0] threshold_q;
  logic                    adjust_down;
  logic                    adjust_up;
  logic                    down_q;
  logic                    up_q;
  logic     [  SEC_LO_W:0] shifted_lo_sum;
  logic     [SEC_LO_W-1:0] shifted_lo_q;
  logic     [SEC_LO_W-1:0] shifted_lo_prev_q;
  logic                    hi_inc_q;
  logic                    hi_dec_q;
  logic     [SEC_HI_W-1:0] shifted_hi;
  logic     [SEC_HI_W-1:0] shifted_hi_q;
  logic     [SEC_HI_W-1:0] shifted_hi_prev_q;
  logic                    lo_same_q;
  logic                    valid_prev_q;
  logic                    new_second;
  logic     [        31:0] pulse_left_q;
  logic                    pps_q;

  logic                    sync_q;
  logic                    sync_prev_q;
  capture_t                history_q         [PPS_SYNC_STAGES];
  logic                    event_valid_q;
  capture_t                event_capture_q;

  // Find whether the offset moves the nanoseconds of this word into another second
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset_q    <= '0;
      threshold_q <= CMP_W'(NS_PER_SEC);
    end else begin
      offset_q    <= pps_offset;
      threshold_q <= CMP_W'(NS_PER_SEC) + pps_offset;
    end
  end

  assign adjust_down = !offset_q[31] && (CMP_W'(ns_early) < offset_q);
  assign adjust_up = offset_q[31] && (CMP_W'(ns_early) >= threshold_q);

  // Shift the low seconds one cycle later
  assign shifted_lo_sum = {1'b0, sec_lo_early} + {1'b0, {SEC_LO_W{down_q}}} + (SEC_LO_W + 1)'(up_q);

  // Shift the high seconds with the registered carry or borrow
  always_comb begin
    shifted_hi = sec_hi_early;
    if (hi_inc_q) shifted_hi = sec_hi_early + SEC_HI_W'(1);
    else if (hi_dec_q) shifted_hi = sec_hi_early - SEC_HI_W'(1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      down_q            <= 1'b0;
      up_q              <= 1'b0;
      shifted_lo_q      <= '0;
      shifted_lo_prev_q <= '0;
      hi_inc_q          <= 1'b0;
      hi_dec_q          <= 1'b0;
      shifted_hi_q      <= '0;
      shifted_hi_prev_q <= '0;
      lo_same_q         <= 1'b0;
      valid_prev_q      <= 1'b0;
    end else begin
      down_q            <= adjust_down;
      up_q              <= adjust_up;
      shifted_lo_q      <= shifted_lo_sum[SEC_LO_W-1:0];
      shifted_lo_prev_q <= shifted_lo_q;
      hi_inc_q          <= up_q && shifted_lo_sum[SEC_LO_W];
      hi_dec_q          <= down_q && !shifted_lo_sum[SEC_LO_W];
      shifted_hi_q      <= shifted_hi;
      shifted_hi_prev_q <= shifted_hi_q;
      lo_same_q         <= shifted_lo_q == shifted_lo_prev_q;
      valid_prev_q      <= local_valid;
    end
  end

  // Start a pulse in the cycle after the shifted seconds change
  assign new_second = local_valid && valid_prev_q &&
      !(lo_same_q && (shifted_hi_q == shifted_hi_prev_q));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pulse_left_q <= '0;
      pps_q        <= 1'b0;
    end else if (new_second) begin
      pulse_left_q <= pps_width;
      pps_q        <= pps_width != '0;
    end else begin
      if (pulse_left_q != '0) pulse_left_q <= pulse_left_q - 32'd1;
      pps_q <= pulse_left_q[31:1] != '0;
    end
  end

  assign pps_out = pps_q;

  // Synchronize the input and keep the local time of the sampling edge
  gq_sync #(
      .STAGES(PPS_SYNC_STAGES)
  ) u_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (pps_in),
      .q    (sync_q)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sync_prev_q     <= 1'b0;
      history_q       <= '{default: '0};
      event_valid_q   <= 1'b0;
      event_capture_q <= '0;
    end else begin
      sync_prev_q        <= sync_q;
      history_q[0].valid <= local_valid;
      history_q[0].epoch <= local_epoch;
      history_q[0].ts    <= {local_tod.sec, local_tod.ns, local_tod.frac[FRAC_W-1:GUARD_W]};
      for (int i = 1; i < PPS_SYNC_STAGES; i++) history_q[i] <= history_q[i-1];
      event_valid_q <= sync_q && !sync_prev_q;
      if (sync_q && !sync_prev_q) event_capture_q <= history_q[PPS_SYNC_STAGES-1];
    end
  end

  // Report the capture as a 1PPS record
  always_comb begin
    event_rec          = '0;
    event_rec.kind     = EV_PPS_IN;
    event_rec.ts_valid = event_capture_q.valid;
    event_rec.epoch    = event_capture_q.epoch;
    event_rec.ts       = event_capture_q.ts;
  end

  assign event_valid = event_valid_q;

endmodule
