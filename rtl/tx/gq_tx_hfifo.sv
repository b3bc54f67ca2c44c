// Small FIFO with a registered head

module gq_tx_hfifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned TOTAL_W = $clog2(DEPTH + 2)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic               head_valid,
    output logic [  WIDTH-1:0] head,
    output logic               full,
    output logic [TOTAL_W-1:0] count
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  // The head sits in its own register, so its users never see the read mux
  logic             rest_push;
  logic             rest_pop;
  logic [WIDTH-1:0] rest_head;
  logic             rest_empty;
  logic             rest_full;
  logic [CNT_W-1:0] rest_count;
  logic             head_load;
  logic             head_from_push;

  assign head_from_push = push && rest_empty && (!head_valid || pop);
  assign rest_pop = pop && !rest_empty;
  assign rest_push = push && !head_from_push;
  assign head_load = head_from_push || rest_pop;
  assign full = head_valid && rest_full;

  gq_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_rest (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rest_push),
      .push_data(push_data),
      .pop      (rest_pop),
      .pop_data (rest_head),
      .empty    (rest_empty),
      .full     (rest_full),
      .count    (rest_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) head_valid <= 1'b0;
    else if (head_load) head_valid <= 1'b1;
    else if (pop) head_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (head_load) head <= rest_pop ? rest_head : push_data;
  end

  assign count = TOTAL_W'(head_valid) + TOTAL_W'(rest_count);

endmodule
