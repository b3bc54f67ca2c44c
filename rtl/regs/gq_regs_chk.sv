// Register block checker

module gq_regs_chk
  import gq_pkg::*;
#(
    parameter int unsigned                          SOURCES     = 6,
    parameter logic        [SOURCES-1:0][CNT_N-1:0] COUNT_OWNED = '1
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           psel,
    input logic                           penable,
    input logic [        31:0]            prdata,
    input logic                           pready,
    input logic                           pslverr,
    input logic                           irq,
    input logic                           access,
    input logic [STATUS_W-1:0]            status,
    input logic [STATUS_W-1:0]            status_set,
    input logic [STATUS_W-1:0]            status_clear,
    input logic [STATUS_W-1:0]            sticky_q,
    input logic [STATUS_W-1:0]            irq_en,
    input logic [ SOURCES-1:0][CNT_N-1:0] count_bits,
    input logic                           set_time_q,
    input logic                           step_q,
    input logic                           slew_q,
    input logic                           incr_q
);

  // Bus response
  a_pready_reset :
  assert property (@(posedge clk) pready == rst_n);

  a_slverr_access :
  assert property (@(posedge clk) pslverr |-> access);

  a_rdata_idle :
  assert property (@(posedge clk) !access |-> (prdata == '0));

  // Every access phase follows a setup phase or continues across reset
  logic prev_setup;
  logic prev_reset;

  always_ff @(posedge clk) begin
    prev_setup <= psel && !penable;
    prev_reset <= !rst_n;
  end

  a_setup_before_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      (psel && penable) |-> (prev_setup || prev_reset));

  // Interrupt level
  a_irq_reset :
  assert property (@(posedge clk) !rst_n |-> !irq);

  a_irq_level :
  assert property (@(posedge clk) rst_n |-> (irq == |(status & irq_en)));

  // Sticky bits
  for (genvar i = 0; i < STATUS_W; i++) begin : g_sticky
    a_set_wins :
    assert property (@(posedge clk) disable iff (!rst_n) status_set[i] |=> sticky_q[i]);

    a_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        (status_clear[i] && !status_set[i]) |=> !sticky_q[i]);

    a_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        (sticky_q[i] && !status_clear[i]) |=> sticky_q[i]);

    a_no_spurious :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!sticky_q[i] && !status_set[i]) |=> !sticky_q[i]);
  end

  // Each source increments only the counters that it owns
  for (genvar s = 0; s < SOURCES; s++) begin : g_owner
    a_count_owned :
    assert property (@(posedge clk) disable iff (!rst_n) (count_bits[s] & ~COUNT_OWNED[s]) == '0);
  end

  // Time command pulses
  a_cmd_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({set_time_q, step_q, slew_q}));

  a_cmd_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      (set_time_q || step_q || slew_q || incr_q) |=> !(set_time_q || step_q || slew_q || incr_q));

endmodule
