// Ingress output buffer property checker

module gq_rx_buf_fv_chk #(
    parameter  int unsigned WIDTH = 64,
    parameter  int unsigned DEPTH = 64,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_word,
    input logic [CNT_W-1:0] held,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_word
);

  logic        [WIDTH-1:0] model      [$];
  logic        [WIDTH-1:0] model_head;
  int unsigned             model_size;
  logic                    pop;

  assign pop = out_valid && out_ready;

  // Keep the entering beats in order
  always @(posedge clk) begin
    if (!rst_n) begin
      model.delete();
    end else begin
      if (in_valid) model.push_back(in_word);
      if (pop && model.size() != 0) model.pop_front();
    end
  end

  // An entering beat is the oldest one when nothing is held
  always_comb begin
    model_head = (model.size() != 0) ? model[0] : in_word;
    model_size = model.size();
  end

  // Occupancy counts every beat in and out
  a_held_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> held == $past(
      held
  ) + CNT_W'($past(
      in_valid
  )) - CNT_W'($past(
      pop
  )));

  // Every beat leaves once, in order and unchanged
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> out_word == model_head);

  a_tracked_held :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held) == model_size);

  // An empty buffer passes the entering beat in the same cycle and shows nothing else
  a_bypass :
  assert property (@(posedge clk) disable iff (!rst_n)
      held == '0 && in_valid |-> out_valid && out_word == in_word);

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) held == '0 && !in_valid |-> !out_valid);

endmodule
