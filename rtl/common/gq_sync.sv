// Synchronizer wrapper

module gq_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    input  logic d,
    output logic q
);

  logic [STAGES-1:0] chain;

  // Flop chain for the asynchronous input
  always_ff @(posedge clk) begin
    if (!rst_n) chain <= '0;
    else chain <= {chain[STAGES-2:0], d};
  end

  assign q = chain[STAGES-1];

endmodule
