// Match request arbiter property checker

module gq_match_arb_fv_chk
  import gq_match_pkg::*;
#(
    localparam int unsigned SOURCES = REQUESTERS - 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic [SOURCES-1:0] fifo_empty,
    input logic [SOURCES-1:0] fifo_pop,
    input logic               age_valid,
    input logic               age_grant,
    input logic               cmd_valid
);

  logic [REQUESTERS-1:0] waiting;
  logic [REQUESTERS-1:0] served;
  logic [           2:0] wait_q  [REQUESTERS];
  logic                  wait_ok;

  assign waiting = {age_valid, ~fifo_empty};
  assign served  = {age_grant, fifo_pop};

  // Count how long each requester waits without being served
  always_ff @(posedge clk) begin
    for (int r = 0; r < REQUESTERS; r++) begin
      if (!rst_n || !waiting[r] || served[r]) wait_q[r] <= '0;
      else wait_q[r] <= wait_q[r] + 1'b1;
    end
  end

  always_comb begin
    wait_ok = 1'b1;
    for (int r = 0; r < REQUESTERS; r++) begin
      if (32'(wait_q[r]) >= REQUESTERS) wait_ok = 1'b0;
    end
  end

  // A waiting requester is served at least once in every four cycles
  a_serve :
  assert property (@(posedge clk) disable iff (!rst_n) wait_ok);

  // One requester is served in every cycle in which any waits, and the issue follows
  a_one_served :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      served
  ) && (served & ~waiting) == '0);

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) waiting != '0 |-> served != '0);

  a_issue :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> cmd_valid == $past(waiting != '0));

endmodule
