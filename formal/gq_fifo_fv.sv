// FIFO formal harness

module gq_fifo_fv #(
    parameter  int unsigned WIDTH = 4,
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,
    input logic             pick
);

  logic [WIDTH-1:0] pop_data;
  logic             empty;
  logic             full;
  logic [CNT_W-1:0] count;
  logic             init_q = 1'b1;
  logic             accept;
  logic             take;
  logic [CNT_W-1:0] count_past_q;
  logic             accept_past_q;
  logic             take_past_q;
  logic             step_valid_q;
  logic             track_q;
  logic [WIDTH-1:0] track_data_q;
  logic [CNT_W-1:0] track_pos_q;
  logic             track_out;
  logic [PTR_W-1:0] track_addr;

  gq_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .full     (full),
      .count    (count)
  );

  // Start in reset
  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // Transfers as the port rules define them
  assign accept = push && !full;
  assign take   = pop && !empty;

  always_ff @(posedge clk) begin
    count_past_q  <= count;
    accept_past_q <= accept;
    take_past_q   <= take;
    step_valid_q  <= rst_n;
  end

  // Follow one word chosen by the solver from its push to its pop
  assign track_out = track_q && take && (track_pos_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_q     <= 1'b0;
      track_pos_q <= '0;
    end else if (!track_q) begin
      if (accept && pick) begin
        track_q      <= 1'b1;
        track_data_q <= push_data;
        track_pos_q  <= count - CNT_W'(take);
      end
    end else if (take) begin
      if (track_pos_q == '0) track_q <= 1'b0;
      else track_pos_q <= track_pos_q - 1'b1;
    end
  end

  // Strengthen the induction with the storage layout
  assign track_addr = PTR_W'((32'(u_dut.rd_ptr) + 32'(track_pos_q)) % DEPTH);

  always_comb begin
    if (rst_n) begin
      // Count follows the accepted transfers and the flags follow the count
      a_count_step :
      assert (!step_valid_q || count == count_past_q + CNT_W'(accept_past_q) - CNT_W'(take_past_q));
      a_count_max : assert (32'(count) <= DEPTH);
      a_flags : assert (empty == (count == '0) && full == (32'(count) == DEPTH));

      // Every accepted word leaves once, in order and unchanged
      a_order : assert (!track_out || pop_data == track_data_q);
      a_tracked_held : assert (!track_q || track_pos_q < count);

      a_layout_ptrs :
      assert (32'(u_dut.rd_ptr) < DEPTH && 32'(u_dut.wr_ptr) < DEPTH &&
          32'(u_dut.wr_ptr) == (32'(u_dut.rd_ptr) + 32'(count)) % DEPTH);
      a_layout_word : assert (!track_q || u_dut.mem[track_addr] == track_data_q);
    end
  end

endmodule
