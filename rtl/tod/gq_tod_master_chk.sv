// Master counter checker

module gq_tod_master_chk
  import gq_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 word_load,
    input logic                 word_new_epoch,
    input gq_tod_t              word_value,
    input logic    [INCR_W-1:0] word_base,
    input logic    [INCR_W-1:0] word_step,
    input gq_tod_t              master_tod
);

  // Stage A to the counter value, two operand stages and the counter latency
  localparam int unsigned COUNTER_LAT = 7;
  localparam int unsigned NS_SUM_W = 32;

  // Exact sum of a time and an increment
  function automatic gq_tod_t add_incr(gq_tod_t t, logic [INCR_W-1:0] incr);
    gq_tod_t                r;
    logic    [    FRAC_W:0] frac;
    logic    [NS_SUM_W-1:0] ns;
    frac = {1'b0, t.frac} + {1'b0, incr[FRAC_W-1:0]};
    ns = NS_SUM_W'(t.ns) + NS_SUM_W'(incr[INCR_W-1:FRAC_W]) + NS_SUM_W'(frac[FRAC_W]);
    r.sec = t.sec;
    if (ns >= NS_SUM_W'(NS_PER_SEC)) begin
      ns = ns - NS_SUM_W'(NS_PER_SEC);
      r.sec = t.sec + SEC_W'(1);
    end
    r.ns   = ns[NS_W-1:0];
    r.frac = frac[FRAC_W-1:0];
    return r;
  endfunction

  // Exact sum of a time and a step offset, whose seconds are signed modulo 2^48
  function automatic gq_tod_t add_offset(gq_tod_t t, gq_tod_t offset);
    gq_tod_t                r;
    logic    [    FRAC_W:0] frac;
    logic    [NS_SUM_W-1:0] ns;
    frac  = {1'b0, t.frac} + {1'b0, offset.frac};
    ns    = NS_SUM_W'(t.ns) + NS_SUM_W'(offset.ns) + NS_SUM_W'(frac[FRAC_W]);
    r.sec = t.sec + offset.sec;
    for (int i = 0; i < 2; i++) begin
      if (ns >= NS_SUM_W'(NS_PER_SEC)) begin
        ns = ns - NS_SUM_W'(NS_PER_SEC);
        r.sec = r.sec + SEC_W'(1);
      end
    end
    r.ns   = ns[NS_W-1:0];
    r.frac = frac[FRAC_W-1:0];
    return r;
  endfunction

  // Reference counter, advanced by the stage A operands
  gq_tod_t reference_q;
  gq_tod_t reference_d;
  gq_tod_t reference_hist_q[COUNTER_LAT];

  always_comb begin
    reference_d = add_incr(reference_q, word_base + word_step);
    if (word_load) reference_d = word_value;
    else if (word_new_epoch) reference_d = add_offset(reference_d, word_value);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reference_q      <= '0;
      reference_hist_q <= '{default: '0};
    end else begin
      reference_q         <= reference_d;
      reference_hist_q[0] <= reference_d;
      for (int i = 1; i < COUNTER_LAT; i++) reference_hist_q[i] <= reference_hist_q[i-1];
    end
  end

  // Master counter follows its operands in every cycle, driving or not, from its reset value on
  a_master_counter_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      master_tod == reference_hist_q[COUNTER_LAT-1]);

endmodule
