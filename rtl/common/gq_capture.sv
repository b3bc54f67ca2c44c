// Timestamp capture

module gq_capture
  import gq_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  gq_tod_t                   tod,
    input  logic                      tod_valid,
    input  logic    [    EPOCH_W-1:0] epoch,
    input  logic    [     LANE_W-1:0] lane,
    input  logic    [      PCS_W-1:0] pcs,
    input  logic    [LANE_TIME_W-1:0] lane_time,
    input  logic    [           31:0] latency,
    input  logic                      egress,
    output logic                      out_valid,
    output gq_ts_t                    out_ts,
    output logic                      out_ts_valid,
    output logic    [    EPOCH_W-1:0] out_epoch
);

  localparam int unsigned LO_W = 16;
  localparam int unsigned LO_SUM_W = LO_W + 3;
  localparam int unsigned HI_W = 18;
  localparam int unsigned NS_SUM_W = 32;
  localparam int unsigned SEC_LO_W = 32;
  localparam int unsigned SEC_HI_W = SEC_W - SEC_LO_W;

  typedef struct packed {
    logic [SEC_W-1:0]   sec;
    logic [NS_W-1:0]    ns;
    logic               ts_valid;
    logic [EPOCH_W-1:0] epoch;
  } carry_t;

  // Input registers
  logic                     s1_valid;
  carry_t                   s1_keep;
  logic   [ FRAC_VIS_W-1:0] s1_frac;
  logic   [     LANE_W-1:0] s1_lane;
  logic   [      PCS_W-1:0] s1_pcs;
  logic   [LANE_TIME_W-1:0] s1_lane_time;
  logic   [           31:0] s1_latency;
  logic                     s1_egress;

  always_ff @(posedge clk) begin
    if (!rst_n) s1_valid <= 1'b0;
    else s1_valid <= in_valid;
  end

  always_ff @(posedge clk) begin
    s1_keep      <= '{sec: tod.sec, ns: tod.ns, ts_valid: tod_valid, epoch: epoch};
    s1_frac      <= tod.frac[FRAC_W-1-:FRAC_VIS_W];
    s1_lane      <= lane;
    s1_pcs       <= pcs;
    s1_lane_time <= lane_time;
    s1_latency   <= latency;
    s1_egress    <= egress;
  end

  // Split the adjustment at the fraction boundary
  logic        [LANE_TIME_W-1:0] lane_term0;
  logic        [  LANE_TIME_W:0] lane_term1;
  logic        [           32:0] latency_term;
  logic                          latency_cin;
  logic        [   LO_SUM_W-1:0] lo_sum;
  logic signed [       HI_W-1:0] hi_sum;

  always_comb begin
    lane_term0 = s1_lane[0] ? s1_lane_time : '0;
    lane_term1 = s1_lane[1] ? {s1_lane_time, 1'b0} : '0;
    // Subtract as the one's complement plus a carry in
    latency_term = s1_egress ? {1'b0, s1_latency} : ~{1'b0, s1_latency};
    latency_cin = !s1_egress;
    lo_sum = LO_SUM_W'(s1_frac[FRAC_VIS_W-1-:LO_W]) + LO_SUM_W'(lane_term0[LO_W-1:0])
        + LO_SUM_W'(lane_term1[LO_W-1:0]) + LO_SUM_W'(s1_pcs) + LO_SUM_W'(latency_term[LO_W-1:0])
        + LO_SUM_W'(latency_cin);
    hi_sum = HI_W'($signed({1'b0, lane_term0[LANE_TIME_W-1:LO_W]})) + HI_W
        '($signed({1'b0, lane_term1[LANE_TIME_W:LO_W]})) + HI_W'($signed(latency_term[32:LO_W]));
  end

  logic                         s2_valid;
  carry_t                       s2_keep;
  logic        [FRAC_VIS_W-1:0] s2_frac;
  logic        [           2:0] s2_carry;
  logic signed [      HI_W-1:0] s2_hi;

  always_ff @(posedge clk) begin
    if (!rst_n) s2_valid <= 1'b0;
    else s2_valid <= s1_valid;
  end

  always_ff @(posedge clk) begin
    s2_keep  <= s1_keep;
    s2_frac  <= {lo_sum[LO_W-1:0], s1_frac[LO_W-1:0]};
    s2_carry <= lo_sum[LO_SUM_W-1:LO_W];
    s2_hi    <= hi_sum;
  end

  // Add nanoseconds with both wrap candidates
  logic signed [NS_SUM_W-1:0] ns_sum;
  logic        [    NS_W-1:0] ns_up;
  logic signed [NS_SUM_W-1:0] ns_down;
  logic        [  SEC_LO_W:0] sec_lo_inc;
  logic        [  SEC_LO_W:0] sec_lo_dec;

  // Write each sum as one expression so that it maps to a single carry-save tree
  always_comb begin
    ns_sum = NS_SUM_W'(s2_keep.ns) + NS_SUM_W'(s2_hi) + NS_SUM_W'(s2_carry);
    ns_up = NS_W'(NS_SUM_W'(s2_keep.ns) + NS_SUM_W'(s2_hi) + NS_SUM_W'(s2_carry)
        + NS_SUM_W'(NS_PER_SEC));
    ns_down = NS_SUM_W'(s2_keep.ns) + NS_SUM_W'(s2_hi) + NS_SUM_W'(s2_carry)
        - NS_SUM_W'(NS_PER_SEC);
    sec_lo_inc = {1'b0, s2_keep.sec[SEC_LO_W-1:0]} + 1'b1;
    sec_lo_dec = {1'b0, s2_keep.sec[SEC_LO_W-1:0]} - 1'b1;
  end

  logic                  s3_valid;
  logic [     SEC_W-1:0] s3_sec;
  logic                  s3_ts_valid;
  logic [   EPOCH_W-1:0] s3_epoch;
  logic [FRAC_VIS_W-1:0] s3_frac;
  logic                  s3_under;
  logic                  s3_over;
  logic [      NS_W-1:0] s3_ns_sum;
  logic [      NS_W-1:0] s3_ns_up;
  logic [      NS_W-1:0] s3_ns_down;
  logic [    SEC_LO_W:0] s3_sec_lo_inc;
  logic [    SEC_LO_W:0] s3_sec_lo_dec;

  always_ff @(posedge clk) begin
    if (!rst_n) s3_valid <= 1'b0;
    else s3_valid <= s2_valid;
  end

  always_ff @(posedge clk) begin
    s3_sec        <= s2_keep.sec;
    s3_ts_valid   <= s2_keep.ts_valid;
    s3_epoch      <= s2_keep.epoch;
    s3_frac       <= s2_frac;
    s3_under      <= ns_sum[NS_SUM_W-1];
    s3_over       <= !ns_down[NS_SUM_W-1];
    s3_ns_sum     <= ns_sum[NS_W-1:0];
    s3_ns_up      <= ns_up;
    s3_ns_down    <= ns_down[NS_W-1:0];
    s3_sec_lo_inc <= sec_lo_inc;
    s3_sec_lo_dec <= sec_lo_dec;
  end

  // Pick the normalized result
  logic   [SEC_HI_W-1:0] sec_hi;
  logic   [SEC_HI_W-1:0] sec_hi_inc;
  logic   [SEC_HI_W-1:0] sec_hi_dec;
  gq_ts_t                ts_next;

  always_comb begin
    sec_hi     = s3_sec[SEC_W-1:SEC_LO_W];
    sec_hi_inc = sec_hi + SEC_HI_W'(s3_sec_lo_inc[SEC_LO_W]);
    sec_hi_dec = sec_hi - SEC_HI_W'(s3_sec_lo_dec[SEC_LO_W]);
    ts_next    = '{sec: s3_sec, ns: s3_ns_sum, frac: s3_frac};
    if (s3_under) begin
      ts_next.ns  = s3_ns_up;
      ts_next.sec = {sec_hi_dec, s3_sec_lo_dec[SEC_LO_W-1:0]};
    end else if (s3_over) begin
      ts_next.ns  = s3_ns_down;
      ts_next.sec = {sec_hi_inc, s3_sec_lo_inc[SEC_LO_W-1:0]};
    end
  end

  // Hold the result until the next capture
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid    <= 1'b0;
      out_ts_valid <= 1'b0;
      out_epoch    <= '0;
    end else begin
      out_valid <= s3_valid;
      if (s3_valid) begin
        out_ts_valid <= s3_ts_valid;
        out_epoch    <= s3_epoch;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid) out_ts <= ts_next;
  end

endmodule
