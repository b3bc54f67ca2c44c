// Master counter operands

module gq_tod_step
  import gq_pkg::*;
#(
    localparam int unsigned SEC_LO_W = 32,
    localparam int unsigned SEC_HI_W = SEC_W - SEC_LO_W,
    localparam int unsigned WRAP_W   = 32
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     load,
    input  logic    [    INCR_W-1:0] incr,
    input  gq_tod_t                  value,
    output logic    [   GUARD_W-1:0] guard_op,
    output logic    [FRAC_VIS_W-1:0] vis_op,
    output logic    [      NS_W-1:0] ns_op,
    output logic    [    WRAP_W-1:0] ns_wrap_op,
    output logic    [  SEC_LO_W-1:0] sec_lo_op,
    output logic    [  SEC_HI_W-1:0] sec_hi_op
);

  localparam int unsigned INT_W = INCR_W - FRAC_W;
  localparam logic [WRAP_W-1:0] ONE_SEC = WRAP_W'(NS_PER_SEC);
  localparam logic [WRAP_W-1:0] TWO_SEC = WRAP_W'(2 * NS_PER_SEC);
  localparam logic [WRAP_W-1:0] ONE_SEC_BELOW = -ONE_SEC;
  localparam logic [WRAP_W-1:0] TWO_SEC_BELOW = -TWO_SEC;

  logic [FRAC_VIS_W:0] vis_sum;

  // Visible fraction stage
  logic                vis_load_q;
  logic                vis_carry_q;
  logic [   INT_W-1:0] vis_int_q;
  logic [    NS_W-1:0] vis_ns_q;
  logic [  WRAP_W-1:0] vis_ns_minus_one_q;
  logic [  WRAP_W-1:0] vis_ns_minus_two_q;
  logic [   SEC_W-1:0] vis_sec_q;

  // Nanosecond stage
  logic [  WRAP_W-1:0] ns_base;
  logic [    NS_W-1:0] ns_sum;
  logic [  WRAP_W-1:0] ns_one_sum;
  logic [  WRAP_W-1:0] ns_two_sum;
  logic                ns_wrap;
  logic                ns_carry_q;
  logic [   SEC_W-1:0] ns_sec_q;

  // Seconds stages
  logic [  SEC_LO_W:0] sec_lo_sum;
  logic                sec_lo_carry_q;
  logic [SEC_HI_W-1:0] sec_hi_value_q;

  // Take a load value as it is, otherwise add increment and offset as one normalized operand
  assign guard_op = load ? value.frac[GUARD_W-1:0] : incr[GUARD_W-1:0];
  assign vis_sum  = {1'b0, incr[FRAC_W-1:GUARD_W]} + {1'b0, value.frac[FRAC_W-1:GUARD_W]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vis_load_q         <= 1'b0;
      vis_carry_q        <= 1'b0;
      vis_op             <= '0;
      vis_int_q          <= '0;
      vis_ns_q           <= '0;
      vis_ns_minus_one_q <= ONE_SEC_BELOW;
      vis_ns_minus_two_q <= TWO_SEC_BELOW;
      vis_sec_q          <= '0;
    end else begin
      vis_load_q         <= load;
      vis_carry_q        <= !load && vis_sum[FRAC_VIS_W];
      vis_op             <= load ? value.frac[FRAC_W-1:GUARD_W] : vis_sum[FRAC_VIS_W-1:0];
      vis_int_q          <= incr[INCR_W-1:FRAC_W];
      vis_ns_q           <= value.ns;
      vis_ns_minus_one_q <= WRAP_W'(value.ns) - ONE_SEC;
      vis_ns_minus_two_q <= WRAP_W'(value.ns) - TWO_SEC;
      vis_sec_q          <= value.sec;
    end
  end

  // Wrap the nanosecond operand once, and keep its value minus 10^9 for the counter
  assign ns_base = WRAP_W'(vis_int_q) + WRAP_W'(vis_carry_q);
  assign ns_sum = NS_W'(ns_base) + vis_ns_q;
  assign ns_one_sum = ns_base + vis_ns_minus_one_q;
  assign ns_two_sum = ns_base + vis_ns_minus_two_q;
  assign ns_wrap = !ns_one_sum[WRAP_W-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ns_carry_q <= 1'b0;
      ns_op      <= '0;
      ns_wrap_op <= ONE_SEC_BELOW;
      ns_sec_q   <= '0;
    end else begin
      ns_carry_q <= !vis_load_q && ns_wrap;
      ns_sec_q   <= vis_sec_q;
      if (vis_load_q) begin
        ns_op      <= vis_ns_q;
        ns_wrap_op <= vis_ns_minus_one_q;
      end else if (ns_wrap) begin
        ns_op      <= ns_one_sum[NS_W-1:0];
        ns_wrap_op <= ns_two_sum;
      end else begin
        ns_op      <= ns_sum;
        ns_wrap_op <= ns_one_sum;
      end
    end
  end

  // Add the seconds in two halves
  assign sec_lo_sum = {1'b0, ns_sec_q[SEC_LO_W-1:0]} + (SEC_LO_W + 1)'(ns_carry_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sec_lo_carry_q <= 1'b0;
      sec_lo_op      <= '0;
      sec_hi_value_q <= '0;
      sec_hi_op      <= '0;
    end else begin
      sec_lo_carry_q <= sec_lo_sum[SEC_LO_W];
      sec_lo_op      <= sec_lo_sum[SEC_LO_W-1:0];
      sec_hi_value_q <= ns_sec_q[SEC_W-1:SEC_LO_W];
      sec_hi_op      <= sec_hi_value_q + SEC_HI_W'(sec_lo_carry_q);
    end
  end

endmodule
