// Field-split time counter

module gq_tod_counter
  import gq_pkg::*;
#(
    localparam int unsigned SEC_LO_W = 32,
    localparam int unsigned SEC_HI_W = SEC_W - SEC_LO_W,
    localparam int unsigned WRAP_W   = 32
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     load,
    input  logic    [   GUARD_W-1:0] guard_op,
    input  logic    [FRAC_VIS_W-1:0] vis_op,
    input  logic    [      NS_W-1:0] ns_op,
    input  logic    [    WRAP_W-1:0] ns_wrap_op,
    input  logic    [  SEC_LO_W-1:0] sec_lo_op,
    input  logic    [  SEC_HI_W-1:0] sec_hi_op,
    output gq_tod_t                  value,
    output logic    [      NS_W-1:0] ns_early,
    output logic    [  SEC_LO_W-1:0] sec_lo_early,
    output logic    [  SEC_HI_W-1:0] sec_hi_early
);

  // Field registers, each one stage behind the field below
  logic [   GUARD_W-1:0] guard_q;
  logic [FRAC_VIS_W-1:0] vis_q;
  logic [      NS_W-1:0] ns_q;
  logic [  SEC_LO_W-1:0] sec_lo_q;
  logic [  SEC_HI_W-1:0] sec_hi_q;
  logic                  guard_carry_q;
  logic                  vis_carry_q;
  logic                  ns_carry_q;
  logic                  sec_lo_carry_q;
  logic [           3:0] load_q;

  logic [     GUARD_W:0] guard_sum;
  logic [  FRAC_VIS_W:0] vis_sum;
  logic [      NS_W-1:0] ns_sum;
  logic [    WRAP_W-1:0] ns_wrap_sum;
  logic                  ns_wrap;
  logic [    SEC_LO_W:0] sec_lo_sum;
  logic [  SEC_HI_W-1:0] sec_hi_sum;

  // Realignment delays
  logic [   GUARD_W-1:0] guard_delay_q  [4];
  logic [FRAC_VIS_W-1:0] vis_delay_q    [3];
  logic [      NS_W-1:0] ns_delay_q     [2];
  logic [  SEC_LO_W-1:0] sec_lo_delay_q;

  // Add each field with the carry registered by the field below
  assign guard_sum = {1'b0, guard_q} + {1'b0, guard_op};
  assign vis_sum = {1'b0, vis_q} + {1'b0, vis_op} + (FRAC_VIS_W + 1)'(guard_carry_q);
  assign ns_sum = ns_q + ns_op + NS_W'(vis_carry_q);
  assign sec_lo_sum = {1'b0, sec_lo_q} + {1'b0, sec_lo_op} + (SEC_LO_W + 1)'(ns_carry_q);
  assign sec_hi_sum = sec_hi_q + sec_hi_op + SEC_HI_W'(sec_lo_carry_q);

  // Wrap at one second with a parallel adder, ns_wrap_op being ns_op - 10^9
  assign ns_wrap_sum = WRAP_W'(ns_q) + ns_wrap_op + WRAP_W'(vis_carry_q);
  assign ns_wrap = !ns_wrap_sum[WRAP_W-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      guard_q        <= '0;
      vis_q          <= '0;
      ns_q           <= '0;
      sec_lo_q       <= '0;
      sec_hi_q       <= '0;
      guard_carry_q  <= 1'b0;
      vis_carry_q    <= 1'b0;
      ns_carry_q     <= 1'b0;
      sec_lo_carry_q <= 1'b0;
      load_q         <= '0;
    end else begin
      load_q <= {load_q[2:0], load};

      guard_q <= load ? guard_op : guard_sum[GUARD_W-1:0];
      guard_carry_q <= !load && guard_sum[GUARD_W];

      vis_q <= load_q[0] ? vis_op : vis_sum[FRAC_VIS_W-1:0];
      vis_carry_q <= !load_q[0] && vis_sum[FRAC_VIS_W];

      if (load_q[1]) ns_q <= ns_op;
      else if (ns_wrap) ns_q <= ns_wrap_sum[NS_W-1:0];
      else ns_q <= ns_sum[NS_W-1:0];
      ns_carry_q <= !load_q[1] && ns_wrap;

      sec_lo_q <= load_q[2] ? sec_lo_op : sec_lo_sum[SEC_LO_W-1:0];
      sec_lo_carry_q <= !load_q[2] && sec_lo_sum[SEC_LO_W];

      sec_hi_q <= load_q[3] ? sec_hi_op : sec_hi_sum;
    end
  end

  // Delay the early fields until the seconds catch up
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      guard_delay_q  <= '{default: '0};
      vis_delay_q    <= '{default: '0};
      ns_delay_q     <= '{default: '0};
      sec_lo_delay_q <= '0;
    end else begin
      guard_delay_q  <= '{guard_q, guard_delay_q[0], guard_delay_q[1], guard_delay_q[2]};
      vis_delay_q    <= '{vis_q, vis_delay_q[0], vis_delay_q[1]};
      ns_delay_q     <= '{ns_q, ns_delay_q[0]};
      sec_lo_delay_q <= sec_lo_q;
    end
  end

  assign value.sec = {sec_hi_q, sec_lo_delay_q};
  assign value.ns = ns_delay_q[1];
  assign value.frac = {vis_delay_q[2], guard_delay_q[3]};

  assign ns_early = ns_q;
  assign sec_lo_early = sec_lo_q;
  assign sec_hi_early = sec_hi_q;

endmodule
