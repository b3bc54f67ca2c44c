// FIFO property checker

module gq_fifo_fv_chk #(
    parameter  int unsigned WIDTH = 8,
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             do_push,
    input logic [WIDTH-1:0] push_data,
    input logic             do_pop,
    input logic [WIDTH-1:0] pop_data,
    input logic             empty,
    input logic             full,
    input logic [CNT_W-1:0] count,
    input logic [PTR_W-1:0] wr_ptr,
    input logic [PTR_W-1:0] rd_ptr
);

  logic        [WIDTH-1:0] model      [$];
  logic        [WIDTH-1:0] model_head;
  int unsigned             model_size;
  logic        [PTR_W-1:0] wr_expect;

  // Keep the accepted words in order
  always @(posedge clk) begin
    if (!rst_n) begin
      model.delete();
    end else begin
      if (do_pop && model.size() != 0) model.pop_front();
      if (do_push) model.push_back(push_data);
    end
  end

  always_comb begin
    model_head = (model.size() != 0) ? model[0] : '0;
    model_size = model.size();
  end
  assign wr_expect = (32'(rd_ptr) + 32'(count) >= DEPTH) ?
      PTR_W'(32'(rd_ptr) + 32'(count) - DEPTH) :
      PTR_W'(32'(rd_ptr) + 32'(count));

  // Count follows the accepted transfers and the flags follow the count
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(
      count
  ) + CNT_W'($past(
      do_push
  )) - CNT_W'($past(
      do_pop
  )));

  a_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH);

  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      empty == (count == '0) && full == (32'(count) == DEPTH));

  // Every accepted word leaves once, in order and unchanged
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) do_pop |-> pop_data == model_head);

  a_tracked_held :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) == model_size);

  a_layout_ptrs :
  assert property (@(posedge clk) disable iff (!rst_n) wr_ptr == wr_expect);

endmodule
