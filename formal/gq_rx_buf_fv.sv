// Ingress output buffer formal harness

module gq_rx_buf_fv #(
    parameter  int unsigned WIDTH = 4,
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_word,
    input logic             out_ready,
    input logic             pick
);

  logic [CNT_W-1:0] held;
  logic             out_valid;
  logic [WIDTH-1:0] out_word;
  logic             init_q = 1'b1;
  logic             pop;
  logic [CNT_W-1:0] held_past_q;
  logic             push_past_q;
  logic             pop_past_q;
  logic             stall_past_q;
  logic [WIDTH-1:0] word_past_q;
  logic             step_valid_q;
  logic             track_q;
  logic [WIDTH-1:0] track_data_q;
  logic [CNT_W-1:0] track_pos_q;
  logic             track_out;
  logic [      1:0] head_count;
  logic [CNT_W-1:0] ram_count;
  logic             read_pending;
  logic [CNT_W-1:0] ram_pos;
  logic [PTR_W-1:0] ram_addr;
  logic             layout_ok;

  gq_rx_buf #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_word  (in_word),
      .held     (held),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_word (out_word)
  );

  // Start in reset
  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // The ingress path cuts a frame before the buffer overflows
  always_comb begin
    if (rst_n) assume (!(in_valid && 32'(held) == DEPTH));
  end

  assign pop = out_valid && out_ready;

  always_ff @(posedge clk) begin
    held_past_q  <= held;
    push_past_q  <= in_valid;
    pop_past_q   <= pop;
    stall_past_q <= out_valid && !out_ready;
    word_past_q  <= out_word;
    step_valid_q <= rst_n;
  end

  // Follow one beat chosen by the solver from entry to exit
  assign track_out = track_q && pop && (track_pos_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_q     <= 1'b0;
      track_pos_q <= '0;
    end else if (!track_q) begin
      if (in_valid && pick && !(pop && held == '0)) begin
        track_q      <= 1'b1;
        track_data_q <= in_word;
        track_pos_q  <= held - CNT_W'(pop);
      end
    end else if (pop) begin
      if (track_pos_q == '0) track_q <= 1'b0;
      else track_pos_q <= track_pos_q - 1'b1;
    end
  end

  // Strengthen the induction with the storage layout
  assign head_count   = u_dut.head_count;
  assign ram_count    = u_dut.ram_count;
  assign read_pending = u_dut.read_pending;
  assign ram_pos      = track_pos_q - CNT_W'(head_count) - CNT_W'(read_pending);
  assign ram_addr     = u_dut.rd_ptr + PTR_W'(ram_pos);

  always_comb begin
    layout_ok = 1'b1;
    if (track_q) begin
      if (32'(track_pos_q) < 32'(head_count)) begin
        layout_ok = u_dut.head[track_pos_q[0]] == track_data_q;
      end else if (read_pending && 32'(track_pos_q) == 32'(head_count)) begin
        layout_ok = u_dut.ram_data == track_data_q;
      end else begin
        layout_ok = u_dut.u_ram.g_flops.mem[ram_addr] == track_data_q;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // Occupancy counts every beat in and out
      a_held_step :
      assert (!step_valid_q || held == held_past_q + CNT_W'(push_past_q) - CNT_W'(pop_past_q));
      a_held_max : assert (32'(held) <= DEPTH);

      // Every beat leaves once, in order and unchanged
      a_order : assert (!track_out || out_word == track_data_q);
      a_tracked_held : assert (!track_q || track_pos_q < held);

      // A held beat is always presented, so each handshake moves the queue by one
      a_progress : assert (held == '0 || out_valid);

      // An empty buffer passes the entering beat in the same cycle and shows nothing else
      a_bypass : assert (!(held == '0 && in_valid) || (out_valid && out_word == in_word));
      a_idle : assert (!(held == '0 && !in_valid) || !out_valid);

      // A stalled beat holds until taken
      a_hold : assert (!(step_valid_q && stall_past_q) || (out_valid && out_word == word_past_q));

      a_layout_counts :
      assert (32'(held) == 32'(head_count) + 32'(ram_count) + 32'(read_pending) &&
          head_count <= 2'd2 && ((ram_count == '0 && !read_pending) || head_count != '0) &&
          u_dut.wr_ptr == u_dut.rd_ptr + PTR_W'(ram_count));
      a_layout_word : assert (layout_ok);
    end
  end

endmodule
