// Time counter checker

module gq_tod_chk
  import gq_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input gq_tbus_t               tbus_in,
    input gq_tbus_t               tbus_out,
    input logic                   drive_en,
    input logic     [       31:0] load_period,
    input logic                   time_valid,
    input logic     [EPOCH_W-1:0] time_epoch,
    input gq_tod_t                time_tod,
    input logic     [ INCR_W-1:0] time_freq,
    input logic                   slew_active,
    input logic                   step_done,
    input logic     [EPOCH_W-1:0] step_epoch,
    input logic                   evt_valid,
    input logic     [  CNT_N-1:0] evt_count,
    input logic                   pps_out
);

  localparam int unsigned MASTER_LAT = 8;

  typedef struct packed {
    logic               valid;
    logic [EPOCH_W-1:0] epoch;
    logic [INCR_W-1:0]  freq;
    gq_tod_t            tod;
  } local_t;

  localparam local_t MODEL_RESET = '{valid: 1'b0, epoch: '0, freq: NOMINAL_INCR, tod: '0};

  // Exact sum of a time and an increment
  function automatic gq_tod_t add_incr(gq_tod_t t, logic [INCR_W-1:0] incr);
    gq_tod_t            r;
    logic    [FRAC_W:0] frac;
    logic    [    31:0] ns;
    frac = {1'b0, t.frac} + {1'b0, incr[FRAC_W-1:0]};
    ns = 32'(t.ns) + 32'(incr[INCR_W-1:FRAC_W]) + 32'(frac[FRAC_W]);
    r.sec = t.sec;
    if (ns >= 32'(NS_PER_SEC)) begin
      ns = ns - 32'(NS_PER_SEC);
      r.sec = t.sec + SEC_W'(1);
    end
    r.ns   = ns[NS_W-1:0];
    r.frac = frac[FRAC_W-1:0];
    return r;
  endfunction

  // Reference of the local counter rule, seen D_TOD cycles after each word
  local_t model_q;
  local_t model_d;
  local_t model_hist_q[D_TOD];
  logic live_q;
  logic prev_valid_q;
  logic [EPOCH_W-1:0] prev_epoch_q;
  gq_tod_t prev_tod_q;
  logic [31:0] since_q;
  logic [31:0] period_hist_q[MASTER_LAT];

  always_comb begin
    model_d = model_q;
    if (tbus_in.valid && tbus_in.load) begin
      model_d.valid = 1'b1;
      model_d.epoch = tbus_in.epoch;
      model_d.freq  = tbus_in.freq;
      model_d.tod   = tbus_in.tod;
    end else if (tbus_in.valid) begin
      model_d.freq = tbus_in.freq;
      model_d.tod  = add_incr(model_q.tod, tbus_in.incr);
    end else begin
      model_d.tod = add_incr(model_q.tod, model_q.freq);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_q <= MODEL_RESET;
      model_hist_q <= '{default: MODEL_RESET};
      live_q <= 1'b0;
      prev_valid_q <= 1'b0;
      prev_epoch_q <= '0;
      prev_tod_q <= '0;
      since_q <= '0;
      period_hist_q <= '{default: '0};
    end else begin
      model_q <= model_d;
      model_hist_q[0] <= model_d;
      for (int i = 1; i < D_TOD; i++) model_hist_q[i] <= model_hist_q[i-1];
      live_q <= 1'b1;
      prev_valid_q <= tbus_out.valid;
      prev_epoch_q <= tbus_out.epoch;
      prev_tod_q <= tbus_out.tod;
      if (tbus_out.valid) since_q <= tbus_out.load ? 32'd1 : since_q + 32'(since_q != '1);
      period_hist_q[0] <= load_period;
      for (int i = 1; i < MASTER_LAT; i++) period_hist_q[i] <= period_hist_q[i-1];
    end
  end

  // Outputs quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !tbus_out.valid && !time_valid && !pps_out);

  // Bus word of this driver
  a_out_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !tbus_out.valid |-> tbus_out == '0);

  a_first_word_loads :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbus_out.valid && !prev_valid_q |-> tbus_out.load);

  a_epoch_with_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbus_out.valid && prev_valid_q && tbus_out.epoch != prev_epoch_q |-> tbus_out.load);

  a_master_continuous :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbus_out.valid && prev_valid_q && tbus_out.epoch == prev_epoch_q
      |-> tbus_out.tod == add_incr(
      prev_tod_q, tbus_out.incr
  ));

  a_master_normalized :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbus_out.valid |-> tbus_out.tod.ns < NS_PER_SEC);

  a_periodic_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbus_out.valid && prev_valid_q && period_hist_q[MASTER_LAT-1] != '0 &&
      since_q >= period_hist_q[MASTER_LAT-1] |-> tbus_out.load);

  a_step_done_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_done |-> tbus_out.valid && tbus_out.load && tbus_out.epoch == step_epoch);

  a_slew_only_driving :
  assert property (@(posedge clk) disable iff (!rst_n) slew_active |-> $past(drive_en));

  // Local time follows the bus rule exactly
  a_local_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_q |-> time_valid == model_hist_q[D_TOD-1].valid &&
                 time_epoch == model_hist_q[D_TOD-1].epoch &&
                 time_tod == model_hist_q[D_TOD-1].tod);

  // Held frequency after the word of two cycles back, the input register and the state register
  a_held_freq :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |-> time_freq == model_hist_q[1].freq);

  a_local_normalized :
  assert property (@(posedge clk) disable iff (!rst_n) time_tod.ns < NS_PER_SEC);

  a_local_stays_valid :
  assert property (@(posedge clk) disable iff (!rst_n) time_valid |=> time_valid);

  // Event port
  a_event_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_count == (evt_valid ? (CNT_N'(1) << CNT_PPS_IN) : '0));

  a_pps_after_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pps_out && !$past(
      pps_out
  ) |-> $past(
      time_valid, 2
  ));

endmodule
