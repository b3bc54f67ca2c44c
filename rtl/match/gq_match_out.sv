// Match store outcome stages

module gq_match_out
  import gq_pkg::*;
  import gq_match_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  gq_mout_e              outcome_e,
    input  gq_mpay_t              req_e,
    input  gq_key_t               key_e,
    input  gq_mdata_t             stored_e,
    output logic                  job_valid,
    output gq_job_t               job_data,
    output logic                  meas_valid,
    output gq_meas_t              meas_data,
    output logic                  evt_valid,
    output gq_event_t             evt_rec,
    output logic      [CNT_N-1:0] evt_count
);

  localparam logic [CORR_W-1:0] CORR_MAX = {1'b0, {(CORR_W - 1) {1'b1}}};
  localparam logic [CORR_W-1:0] CORR_MIN = {1'b1, {(CORR_W - 1) {1'b0}}};
  localparam int unsigned HALF_W = CORR_W / 2;

  gq_mout_e               outcome_f;
  gq_mpay_t               req_f;
  gq_key_t                key_f;
  gq_mdata_t              stored_f;
  gq_mpick_t              pick_f;
  gq_mout_e               outcome_g;
  gq_key_t                key_g;
  gq_mpick_t              pick_g;
  gq_mhigh_t              req_g;
  gq_mhigh_t              stored_g;
  logic      [HALF_W-1:0] sum_lo_g;
  logic                   carry_g;
  logic      [HALF_W-1:0] sum_hi;
  logic      [CORR_W-1:0] corr_sum;
  logic                   overflow;
  logic                   is_sync;
  logic                   job_valid_n;
  gq_job_t                job_n;
  logic                   meas_valid_n;
  gq_meas_t               meas_n;
  logic                   evt_valid_n;
  gq_event_t              evt_n;
  logic      [ CNT_N-1:0] count_n;

  // Register the RAM word
  always_ff @(posedge clk) begin
    if (!rst_n) outcome_f <= OUT_NONE;
    else outcome_f <= outcome_e;
  end

  always_ff @(posedge clk) begin
    req_f    <= req_e;
    key_f    <= key_e;
    stored_f <= stored_e;
  end

  // Keep only the fields that the outcome reports. A stored timestamp always
  // had valid time.
  always_comb begin
    pick_f.slot     = stored_f.slot;
    pick_f.ts_valid = 1'b1;
    pick_f.epoch    = stored_f.epoch;
    pick_f.ts       = stored_f.ts;
    pick_f.body_ts  = gq_ptp_ts_t'(req_f.time_field[$bits(gq_ptp_ts_t)-1:0]);
    if ((outcome_f == OUT_FILL_TPL) || (outcome_f == OUT_FULL_TPL)) pick_f.slot = req_f.slot;
    if ((outcome_f == OUT_FILL_TS) || (outcome_f == OUT_FULL_TS)) begin
      pick_f.ts_valid = req_f.ts_valid;
      pick_f.epoch    = req_f.epoch;
      pick_f.ts       = req_f.time_field;
    end
  end

  // Add the low correction halves
  always_ff @(posedge clk) begin
    if (!rst_n) outcome_g <= OUT_NONE;
    else outcome_g <= outcome_f;
  end

  always_ff @(posedge clk) begin
    key_g               <= key_f;
    pick_g              <= pick_f;
    req_g.corr          <= req_f.corr[CORR_W-1:HALF_W];
    stored_g.corr       <= stored_f.corr[CORR_W-1:HALF_W];
    {carry_g, sum_lo_g} <= {1'b0, stored_f.corr[HALF_W-1:0]} + {1'b0, req_f.corr[HALF_W-1:0]};
  end

  // Add the high halves and saturate
  assign sum_hi = stored_g.corr[CORR_W-1:HALF_W] + req_g.corr[CORR_W-1:HALF_W] + HALF_W'(carry_g);
  assign corr_sum = {sum_hi, sum_lo_g};
  assign overflow = (stored_g.corr[CORR_W-1] == req_g.corr[CORR_W-1]) &&
      (sum_hi[HALF_W-1] != stored_g.corr[CORR_W-1]);
  assign is_sync = (key_g.mcls == CLS_SYNC_TX);

  // Form the job, the measurement and the event record
  always_comb begin
    job_valid_n   = 1'b0;
    job_n         = '0;
    job_n.mcls    = key_g.mcls;
    meas_valid_n  = 1'b0;
    meas_n        = '0;
    evt_valid_n   = 1'b0;
    evt_n         = '0;
    evt_n.mcls    = key_g.mcls;
    evt_n.domain  = key_g.domain;
    evt_n.seq_id  = key_g.seq_id;
    evt_n.port_id = key_g.port_id;
    count_n       = '0;

    case (outcome_g)
      OUT_FILL_TS: begin
        job_valid_n = 1'b1;
        job_n.slot = pick_g.slot;
        job_n.epoch = pick_g.epoch;
        job_n.ts = pick_g.ts;
        count_n[is_sync?CNT_SYNC_FOLLOW_UP : CNT_DELAY_RESP_SENT] = 1'b1;
      end
      OUT_FILL_TPL: begin
        job_valid_n = 1'b1;
        job_n.slot = pick_g.slot;
        job_n.epoch = pick_g.epoch;
        job_n.ts = pick_g.ts;
        count_n[is_sync?CNT_SYNC_FOLLOW_UP : CNT_DELAY_RESP_SENT] = 1'b1;
      end
      OUT_DUP_TS: begin
        evt_valid_n = 1'b1;
        evt_n.kind = EV_DUPLICATE;
        evt_n.ts_valid = pick_g.ts_valid;
        evt_n.epoch = pick_g.epoch;
        evt_n.ts = pick_g.ts;
        count_n[is_sync?CNT_SYNC_DUPLICATE : CNT_DUPLICATE_OTHER] = 1'b1;
      end
      OUT_DUP_TPL: begin
        job_valid_n = 1'b1;
        job_n.drop = 1'b1;
        job_n.slot = pick_g.slot;
        evt_valid_n = 1'b1;
        evt_n.kind = EV_TEMPLATE_DUP;
        evt_n.slot = pick_g.slot;
        count_n[CNT_TEMPLATE_DUP] = 1'b1;
      end
      OUT_FULL_TS: begin
        evt_valid_n = 1'b1;
        evt_n.kind = EV_STORE_FULL;
        evt_n.ts_valid = pick_g.ts_valid;
        evt_n.epoch = pick_g.epoch;
        evt_n.ts = pick_g.ts;
        count_n[is_sync?CNT_SYNC_STORE_FULL : CNT_STORE_FULL_OTHER] = 1'b1;
      end
      OUT_FULL_TPL: begin
        job_valid_n = 1'b1;
        job_n.drop = 1'b1;
        job_n.slot = pick_g.slot;
        evt_valid_n = 1'b1;
        evt_n.kind = EV_TEMPLATE_DROP;
        evt_n.slot = pick_g.slot;
        count_n[CNT_TEMPLATE_DROP] = 1'b1;
      end
      OUT_NO_TIME: begin
        evt_valid_n = 1'b1;
        evt_n.kind = EV_TIMEOUT;
        count_n[is_sync?CNT_SYNC_TIMEOUT : CNT_TIMEOUT_OTHER] = 1'b1;
      end
      OUT_MEAS: begin
        meas_valid_n = 1'b1;
        meas_n.kind = (key_g.mcls == CLS_SYNC_RX) ? MEAS_SYNC : MEAS_DELAY;
        meas_n.epoch = pick_g.epoch;
        meas_n.local_ts = pick_g.ts;
        meas_n.remote_ts = pick_g.body_ts;
        meas_n.corr = overflow ? (stored_g.corr[CORR_W-1] ? CORR_MIN : CORR_MAX) : corr_sum;
        count_n[(key_g.mcls==CLS_SYNC_RX)?CNT_MATCH_SYNC_RX : CNT_MATCH_DELAY_TX] = 1'b1;
      end
      OUT_ORPHAN: begin
        count_n[CNT_ORPHAN] = 1'b1;
      end
      OUT_AGE_TS: begin
        evt_valid_n = 1'b1;
        evt_n.kind = EV_TIMEOUT;
        evt_n.ts_valid = pick_g.ts_valid;
        evt_n.epoch = pick_g.epoch;
        evt_n.ts = pick_g.ts;
        count_n[is_sync?CNT_SYNC_TIMEOUT : CNT_TIMEOUT_OTHER] = 1'b1;
      end
      OUT_AGE_TPL: begin
        job_valid_n = 1'b1;
        job_n.drop = 1'b1;
        job_n.slot = pick_g.slot;
        evt_valid_n = 1'b1;
        evt_n.kind = EV_ORPHAN_TEMPLATE;
        evt_n.slot = pick_g.slot;
        count_n[CNT_ORPHAN_TEMPLATE] = 1'b1;
      end
      default: begin
      end
    endcase
  end

  // Output registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid  <= 1'b0;
      meas_valid <= 1'b0;
      evt_valid  <= 1'b0;
      evt_count  <= '0;
    end else begin
      job_valid  <= job_valid_n;
      meas_valid <= meas_valid_n;
      evt_valid  <= evt_valid_n;
      evt_count  <= count_n;
    end
  end

  always_ff @(posedge clk) begin
    job_data  <= job_n;
    meas_data <= meas_n;
    evt_rec   <= evt_n;
  end

endmodule
