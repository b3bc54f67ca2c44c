// Statistics counters

module gq_regs_counters
  import gq_pkg::*;
#(
    parameter  int unsigned                          SOURCES = 6,
    parameter  int unsigned                          DROPS   = SOURCES + 1,
    parameter  logic        [SOURCES-1:0][CNT_N-1:0] OWNED   = '1,
    localparam int unsigned                          INC_W   = $clog2(SOURCES + DROPS + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic [SOURCES-1:0][CNT_N-1:0] count,
    input  logic [  DROPS-1:0]            drop,
    output logic [  CNT_N-1:0][     31:0] counter
);

  logic [SOURCES-1:0][CNT_N-1:0] count_q;
  logic [  DROPS-1:0]            drop_q;
  logic [  CNT_N-1:0][INC_W-1:0] inc_q;

  // Register the count bits that each source owns
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
      drop_q  <= '0;
    end else begin
      count_q <= count & OWNED;
      drop_q  <= drop;
    end
  end

  // Sum the increments of each counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inc_q <= '0;
    end else begin
      for (int i = 0; i < CNT_N; i++) begin
        logic [INC_W-1:0] sum;
        sum = '0;
        for (int s = 0; s < SOURCES; s++) sum = sum + INC_W'(count_q[s][i]);
        if (i == CNT_EVQ_DROP) begin
          for (int d = 0; d < DROPS; d++) sum = sum + INC_W'(drop_q[d]);
        end
        inc_q[i] <= sum;
      end
    end
  end

  // Add into the wrapping counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counter <= '0;
    end else begin
      for (int i = 0; i < CNT_N; i++) counter[i] <= counter[i] + 32'(inc_q[i]);
    end
  end

endmodule
