// Match request arbiter formal harness

module gq_match_arb_fv
  import gq_pkg::*;
  import gq_match_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   rx_valid,
    input gq_mreq_t               rx_req,
    input logic                   tx_valid,
    input gq_mreq_t               tx_req,
    input logic                   fup_valid,
    input gq_key_t                fup_key,
    input logic     [        3:0] fup_slot,
    input logic                   age_valid,
    input logic     [ENTRY_W-1:0] age_index,
    input logic     [  GEN_W-1:0] age_gen
);

  localparam int unsigned PICK_W = $clog2(REQUESTERS);

  logic                        init_q = 1'b1;
  logic                        age_grant;
  gq_missue_t                  cmd_b;
  logic       [REQUESTERS-2:0] fifo_push;
  logic       [REQUESTERS-2:0] fifo_full;
  logic       [           4:0] fifo_count    [REQUESTERS-1];
  logic       [PAYLOAD_AW-1:0] rx_load_addr;
  logic       [PAYLOAD_AW-1:0] tx_load_addr;
  logic       [REQUESTERS-1:0] waiting;
  logic       [REQUESTERS-1:0] served;
  logic       [           2:0] wait_q        [  REQUESTERS];
  logic                        issued_q;
  logic                        wait_ok;
  logic                        rr_ok;

  gq_match_arb u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .rx_valid    (rx_valid),
      .rx_req      (rx_req),
      .tx_valid    (tx_valid),
      .tx_req      (tx_req),
      .fup_valid   (fup_valid),
      .fup_key     (fup_key),
      .fup_slot    (fup_slot),
      .age_valid   (age_valid),
      .age_index   (age_index),
      .age_gen     (age_gen),
      .age_grant   (age_grant),
      .cmd_b       (cmd_b),
      .fifo_push   (fifo_push),
      .fifo_full   (fifo_full),
      .fifo_count  (fifo_count),
      .rx_load_addr(rx_load_addr),
      .tx_load_addr(tx_load_addr)
  );

  // Start in reset
  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // Requesters that wait and requesters served in this cycle
  assign waiting = {age_valid, ~u_dut.fifo_empty};
  assign served  = {age_grant, u_dut.fifo_pop};

  // Count how long each requester waits without being served
  always_ff @(posedge clk) begin
    for (int r = 0; r < REQUESTERS; r++) begin
      if (!rst_n || !waiting[r] || served[r]) wait_q[r] <= '0;
      else wait_q[r] <= wait_q[r] + 1'b1;
    end
    issued_q <= rst_n && (waiting != '0);
  end

  // Relate each wait to its distance from the round-robin pointer
  always_comb begin
    logic [PICK_W-1:0] distance;
    wait_ok = 1'b1;
    rr_ok   = 1'b1;
    for (int r = 0; r < REQUESTERS; r++) begin
      distance = PICK_W'(r) - u_dut.priority_q;
      if (32'(wait_q[r]) >= REQUESTERS) wait_ok = 1'b0;
      if (wait_q[r] != '0 && 32'(wait_q[r]) + 32'(distance) > REQUESTERS - 1) rr_ok = 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      // A waiting requester is served at least once in every four cycles
      a_serve : assert (wait_ok);

      // One requester is served in every cycle in which any waits, and the issue follows
      a_one_served : assert ((served & (served - 1'b1)) == '0 && (served & ~waiting) == '0);
      a_work_conserving : assert (waiting == '0 || served != '0);
      a_issue : assert (cmd_b.valid == issued_q);

      a_layout_rr : assert (rr_ok);
    end
  end

endmodule
