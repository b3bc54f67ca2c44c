// Register counter property checker

module gq_regs_fv_chk
  import gq_pkg::*;
#(
    parameter  int unsigned SOURCES = 6,
    parameter  int unsigned DROPS   = SOURCES + 1,
    localparam int unsigned INC_W   = $clog2(SOURCES + DROPS + 1)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          psel,
    input logic                          penable,
    input logic                          pwrite,
    input logic [       11:0]            paddr,
    input logic [       31:0]            prdata,
    input logic                          pslverr,
    input logic [SOURCES-1:0][CNT_N-1:0] count_bits,
    input logic [  DROPS-1:0]            evq_drop,
    input logic [  CNT_N-1:0][     31:0] counter
);

  logic [CNT_N-1:0][INC_W-1:0] taken;
  logic [CNT_N-1:0][INC_W-1:0] taken_1_q;
  logic [CNT_N-1:0][INC_W-1:0] taken_2_q;
  logic [CNT_N-1:0][     31:0] model_q;
  logic                        read_counter;
  logic [      6:0]            index;

  // Count the increments that each counter takes in this cycle
  always_comb begin
    for (int i = 0; i < CNT_N; i++) begin
      taken[i] = '0;
      for (int s = 0; s < SOURCES; s++) taken[i] = taken[i] + INC_W'(count_bits[s][i]);
      if (i == CNT_EVQ_DROP) begin
        for (int d = 0; d < DROPS; d++) taken[i] = taken[i] + INC_W'(evq_drop[d]);
      end
    end
  end

  // Model each counter as the sum, modulo 2^32, of the increments made three or more cycles ago
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_1_q <= '0;
      taken_2_q <= '0;
      model_q   <= '0;
    end else begin
      taken_1_q <= taken;
      taken_2_q <= taken_1_q;
      for (int i = 0; i < CNT_N; i++) model_q[i] <= model_q[i] + 32'(taken_2_q[i]);
    end
  end

  // Decode a counter read
  assign index = paddr[8:2];
  assign read_counter = psel && penable && !pwrite && paddr[11:9] == 3'b001 &&
      paddr[1:0] == 2'b00 && 32'(index) < CNT_N;

  // Each counter adds its increments and drops the carry out of bit 31
  for (genvar i = 0; i < CNT_N; i++) begin : g_counter
    a_count_step :
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> counter[i] == $past(
        counter[i]
    ) + 32'($past(
        taken_2_q[i]
    )));

    a_count_value :
    assert property (@(posedge clk) disable iff (!rst_n) counter[i] == model_q[i]);
  end

  // A read returns every increment made up to three cycles before its access phase
  a_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_counter |-> prdata == model_q[index] && !pslverr);

endmodule
