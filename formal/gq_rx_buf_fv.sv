// Ingress output buffer formal harness

module gq_rx_buf_fv #(
    parameter  int unsigned PAYLOAD_W   = 2,
    parameter  int unsigned SIDE_W      = 2,
    parameter  int unsigned DEPTH       = 4,
    parameter  int unsigned FRAMES      = DEPTH / 2,
    localparam int unsigned WIDTH       = PAYLOAD_W + 2,
    localparam int unsigned PTR_W       = $clog2(DEPTH),
    localparam int unsigned CNT_W       = $clog2(DEPTH + 1),
    localparam int unsigned FRAME_PTR_W = $clog2(FRAMES),
    localparam int unsigned FRAME_CNT_W = $clog2(FRAMES + 1)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 beat_valid,
    input logic [PAYLOAD_W-1:0] beat_payload,
    input logic                 beat_last,
    input logic                 beat_err,
    input logic [   SIDE_W-1:0] beat_side,
    input logic                 out_ready,
    input logic                 pick,
    input logic                 pick_side
);

  localparam int unsigned LAST = PAYLOAD_W;

  logic                   cut;
  logic                   overflow;
  logic                   out_valid;
  logic [  PAYLOAD_W-1:0] out_payload;
  logic                   out_last;
  logic                   out_err;
  logic [     SIDE_W-1:0] out_side;
  logic [      WIDTH-1:0] out_word;
  logic                   init_q = 1'b1;
  logic                   pop;
  logic                   end_pop;
  logic [      CNT_W-1:0] held;
  logic [FRAME_CNT_W-1:0] frame_count;

  // Reference overflow rule
  logic                   ref_at_start_q;
  logic                   ref_dropping_q;
  logic                   ref_discard;
  logic                   ref_store;
  logic                   ref_cut;
  logic [      WIDTH-1:0] expected;
  logic [FRAME_CNT_W-1:0] ends_q;

  // Past values
  logic [      CNT_W-1:0] held_past_q;
  logic                   store_past_q;
  logic                   pop_past_q;
  logic                   stall_past_q;
  logic [      WIDTH-1:0] word_past_q;
  logic                   step_valid_q;

  // Tracked beat and tracked sideband
  logic                   track_q;
  logic [      WIDTH-1:0] track_data_q;
  logic [      CNT_W-1:0] track_pos_q;
  logic                   track_out;
  logic                   side_track_q;
  logic [     SIDE_W-1:0] side_data_q;
  logic [FRAME_CNT_W-1:0] side_pos_q;
  logic                   side_out;

  // Storage layout
  logic [            1:0] head_count;
  logic [      CNT_W-1:0] ram_count;
  logic                   read_pending;
  logic [      CNT_W-1:0] ram_pos;
  logic [      PTR_W-1:0] ram_addr;
  logic                   layout_ok;
  logic [      CNT_W-1:0] stored_ends;

  gq_rx_buf #(
      .PAYLOAD_W(PAYLOAD_W),
      .SIDE_W   (SIDE_W),
      .DEPTH    (DEPTH),
      .FRAMES   (FRAMES)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .beat_valid  (beat_valid),
      .beat_payload(beat_payload),
      .beat_last   (beat_last),
      .beat_err    (beat_err),
      .beat_side   (beat_side),
      .cut         (cut),
      .overflow    (overflow),
      .out_valid   (out_valid),
      .out_ready   (out_ready),
      .out_payload (out_payload),
      .out_last    (out_last),
      .out_err     (out_err),
      .out_side    (out_side)
  );

  // Start in reset
  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  assign out_word    = {out_err, out_last, out_payload};
  assign pop         = out_valid && out_ready;
  assign end_pop     = pop && out_last;
  assign held        = u_dut.held;
  assign frame_count = u_dut.frame_count;

  // Apply the overflow rule to the arriving beats
  always_comb begin
    ref_discard = beat_valid && !ref_dropping_q && (32'(held) == DEPTH ||
        (ref_at_start_q && 32'(ends_q) == FRAMES));
    ref_store = beat_valid && !ref_dropping_q && !ref_discard;
    ref_cut = ref_store && 32'(held) == DEPTH - 1;
    expected = {beat_err || ref_cut, beat_last || ref_cut, beat_payload};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_at_start_q <= 1'b1;
      ref_dropping_q <= 1'b0;
      ends_q         <= '0;
    end else begin
      if (beat_valid) begin
        ref_at_start_q <= beat_last;
        ref_dropping_q <= (ref_dropping_q || ref_discard || ref_cut) && !beat_last;
      end
      ends_q <= ends_q + FRAME_CNT_W'(ref_store && expected[LAST]) - FRAME_CNT_W'(end_pop);
    end
  end

  always_ff @(posedge clk) begin
    held_past_q  <= held;
    store_past_q <= ref_store;
    pop_past_q   <= pop;
    stall_past_q <= out_valid && !out_ready;
    word_past_q  <= out_word;
    step_valid_q <= rst_n;
  end

  // Follow one stored beat chosen by the solver from entry to exit
  assign track_out = track_q && pop && (track_pos_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_q     <= 1'b0;
      track_pos_q <= '0;
    end else if (!track_q) begin
      if (ref_store && pick && !(pop && held == '0)) begin
        track_q      <= 1'b1;
        track_data_q <= expected;
        track_pos_q  <= held - CNT_W'(pop);
      end
    end else if (pop) begin
      if (track_pos_q == '0) track_q <= 1'b0;
      else track_pos_q <= track_pos_q - 1'b1;
    end
  end

  // Follow the sideband of one stored frame end, counted in frame ends
  assign side_out = side_track_q && end_pop && (side_pos_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side_track_q <= 1'b0;
      side_pos_q   <= '0;
    end else if (!side_track_q) begin
      if (ref_store && expected[LAST] && pick_side && !(end_pop && ends_q == '0)) begin
        side_track_q <= 1'b1;
        side_data_q  <= beat_side;
        side_pos_q   <= ends_q - FRAME_CNT_W'(end_pop);
      end
    end else if (end_pop) begin
      if (side_pos_q == '0) side_track_q <= 1'b0;
      else side_pos_q <= side_pos_q - 1'b1;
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

  // Count the frame ends in storage, each RAM word by a constant index
  always_comb begin
    stored_ends = '0;
    for (int h = 0; h < 2; h++) begin
      if (h < 32'(head_count) && u_dut.head[h][LAST]) stored_ends = stored_ends + 1'b1;
    end
    if (read_pending && u_dut.ram_data[LAST]) stored_ends = stored_ends + 1'b1;
    for (int a = 0; a < DEPTH; a++) begin
      if (32'(PTR_W'(a - 32'(u_dut.rd_ptr))) < 32'(ram_count) && u_dut.u_ram.g_flops.mem[a][LAST])
        stored_ends = stored_ends + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      // A frame that overflows is cut and marked bad, or discarded whole, and counted once
      a_cut_rule : assert (u_dut.in_valid == ref_store && cut == ref_cut);
      a_overflow_count : assert (overflow == (ref_cut || ref_discard));

      // Occupancy counts every stored beat in and out
      a_held_step :
      assert (!step_valid_q || held == held_past_q + CNT_W'(store_past_q) - CNT_W'(pop_past_q));
      a_held_max : assert (32'(held) <= DEPTH);

      // Outside a cut every beat leaves once, in order and unchanged
      a_order : assert (!track_out || out_word == track_data_q);
      a_tracked_held : assert (!track_q || track_pos_q < held);

      // A held beat is always presented, so each handshake moves the queue by one
      a_progress : assert (held == '0 || out_valid);

      // An empty buffer passes the entering beat in the same cycle and shows nothing else
      a_bypass : assert (!(held == '0 && ref_store) || (out_valid && out_word == expected));
      a_idle : assert (!(held == '0 && !ref_store) || !out_valid);

      // A stalled beat holds until taken
      a_hold : assert (!(step_valid_q && stall_past_q) || (out_valid && out_word == word_past_q));

      // The sideband stays with its frame
      a_side_order : assert (!side_out || out_side == side_data_q);
      a_side_bypass :
      assert (!(held == '0 && ref_store && expected[LAST]) || out_side == beat_side);
      a_frame_count : assert (frame_count == ends_q && 32'(ends_q) <= FRAMES);

      a_layout_counts :
      assert (32'(held) == 32'(head_count) + 32'(ram_count) + 32'(read_pending) &&
          head_count <= 2'd2 && ((ram_count == '0 && !read_pending) || head_count != '0) &&
          u_dut.wr_ptr == u_dut.rd_ptr + PTR_W'(ram_count));
      a_layout_word : assert (layout_ok);
      a_layout_cut :
      assert (u_dut.at_start == ref_at_start_q && u_dut.dropping == ref_dropping_q &&
          (ref_at_start_q || ref_dropping_q || 32'(ends_q) < FRAMES));
      a_layout_ends :
      assert (32'(stored_ends) == 32'(ends_q) &&
          u_dut.side_wr_ptr == u_dut.side_rd_ptr + FRAME_PTR_W'(ends_q));
      a_layout_side :
      assert (!side_track_q || (side_pos_q < ends_q &&
          u_dut.side[u_dut.side_rd_ptr+FRAME_PTR_W'(side_pos_q)] == side_data_q));
    end
  end

endmodule
