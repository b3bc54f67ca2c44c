// Ingress output buffer

module gq_rx_buf #(
    parameter  int unsigned PAYLOAD_W   = 64,
    parameter  int unsigned SIDE_W      = 8,
    parameter  int unsigned DEPTH       = 64,
    parameter  int unsigned FRAMES      = DEPTH / 2,
    localparam int unsigned WIDTH       = PAYLOAD_W + 2,
    localparam int unsigned PTR_W       = $clog2(DEPTH),
    localparam int unsigned CNT_W       = $clog2(DEPTH + 1),
    localparam int unsigned FRAME_PTR_W = $clog2(FRAMES),
    localparam int unsigned FRAME_CNT_W = $clog2(FRAMES + 1)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 beat_valid,
    input  logic [PAYLOAD_W-1:0] beat_payload,
    input  logic                 beat_last,
    input  logic                 beat_err,
    input  logic [   SIDE_W-1:0] beat_side,
    output logic                 cut,
    output logic                 overflow,
    output logic                 out_valid,
    input  logic                 out_ready,
    output logic [PAYLOAD_W-1:0] out_payload,
    output logic                 out_last,
    output logic                 out_err,
    output logic [   SIDE_W-1:0] out_side
);

  localparam int unsigned HEAD_DEPTH = 2;

  if (FRAMES < 2 || FRAMES != 2 ** FRAME_PTR_W) begin : g_frames_check
    $error("gq_rx_buf expects FRAMES to be a power of two of at least 2");
  end

  typedef struct packed {
    logic                 err;
    logic                 last;
    logic [PAYLOAD_W-1:0] payload;
  } word_t;

  // Two head registers in front of the RAM keep the oldest beat in flops, so the
  // output never waits for the registered RAM read.
  word_t                   head         [HEAD_DEPTH];
  logic  [            1:0] head_count;
  logic  [      CNT_W-1:0] ram_count;
  logic                    read_pending;
  logic  [      PTR_W-1:0] wr_ptr;
  logic  [      PTR_W-1:0] rd_ptr;
  word_t                   ram_data;
  logic                    ram_idle;
  logic                    pop;
  logic                    bypass;
  logic                    to_head;
  logic                    to_ram;
  logic                    read_go;
  logic                    pop_head;
  logic  [            1:0] head_base;
  logic                    ram_slot;
  logic                    in_slot;
  logic  [      CNT_W-1:0] held;
  logic                    in_valid;
  word_t                   in_word;
  word_t                   out_word;

  // Frame sideband, one entry per frame end held
  logic  [     SIDE_W-1:0] side         [    FRAMES];
  logic  [FRAME_PTR_W-1:0] side_wr_ptr;
  logic  [FRAME_PTR_W-1:0] side_rd_ptr;
  logic  [FRAME_CNT_W-1:0] frame_count;
  logic                    side_push;
  logic                    side_pop;

  // Overflow state of the arriving frame
  logic                    at_start;
  logic                    dropping;
  logic                    discard;
  logic                    frames_full;

  // Cut or discard on overflow
  // A frame that starts while FRAMES frame ends are held is discarded like one that finds
  // the RAM full, because its sideband would have no entry.
  always_comb begin
    frames_full = frame_count == FRAME_CNT_W'(FRAMES);
    discard = beat_valid && !dropping && ((held == CNT_W'(DEPTH)) || (at_start && frames_full));
    in_valid = beat_valid && !dropping && !discard;
    cut = in_valid && (held == CNT_W'(DEPTH - 1));
    overflow = cut || discard;
  end

  assign in_word = '{err: beat_err || cut, last: beat_last || cut, payload: beat_payload};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      at_start <= 1'b1;
      dropping <= 1'b0;
    end else if (beat_valid) begin
      at_start <= beat_last;
      dropping <= (dropping || overflow) && !beat_last;
    end
  end

  // Present the oldest beat, or the entering one when nothing is held
  always_comb begin
    ram_idle  = (ram_count == '0) && !read_pending;
    out_valid = (head_count != '0) || (in_valid && ram_idle);
    out_word  = (head_count != '0) ? head[0] : in_word;
    pop       = out_valid && out_ready;
    pop_head  = pop && (head_count != '0);
  end

  assign out_payload = out_word.payload;
  assign out_last    = out_word.last;
  assign out_err     = out_word.err;

  // Route the entering beat behind a RAM word that arrives in the same cycle
  always_comb begin
    head_base = head_count - 2'(pop_head) + 2'(read_pending);
    bypass    = in_valid && ram_idle && (head_count == '0) && out_ready;
    to_head   = in_valid && !bypass && (ram_count == '0) && (head_base < 2'(HEAD_DEPTH));
    to_ram    = in_valid && !bypass && !to_head;
    read_go   = (ram_count != '0) && (head_base < 2'(HEAD_DEPTH));
    ram_slot  = 1'(head_count - 2'(pop_head));
    in_slot   = 1'(head_base);
  end

  always_ff @(posedge clk) begin
    if (pop_head) head[0] <= head[1];
    if (read_pending) head[ram_slot] <= ram_data;
    if (to_head) head[in_slot] <= in_word;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_count   <= '0;
      ram_count    <= '0;
      read_pending <= 1'b0;
      wr_ptr       <= '0;
      rd_ptr       <= '0;
      held         <= '0;
    end else begin
      head_count   <= head_base + 2'(to_head);
      ram_count    <= ram_count + CNT_W'(to_ram) - CNT_W'(read_go);
      read_pending <= read_go;
      if (to_ram) wr_ptr <= wr_ptr + 1'b1;
      if (read_go) rd_ptr <= rd_ptr + 1'b1;
      held <= held + CNT_W'(in_valid) - CNT_W'(pop);
    end
  end

  gq_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (to_ram),
      .wr_addr(wr_ptr),
      .wr_data(in_word),
      .rd_en  (read_go),
      .rd_addr(rd_ptr),
      .rd_data(ram_data)
  );

  // Queue the sideband at each frame end, and show it with the end beat
  assign side_push = in_valid && in_word.last;
  assign side_pop  = pop && out_word.last;
  assign out_side  = (frame_count != '0) ? side[side_rd_ptr] : beat_side;

  always_ff @(posedge clk) begin
    if (side_push) side[side_wr_ptr] <= beat_side;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side_wr_ptr <= '0;
      side_rd_ptr <= '0;
      frame_count <= '0;
    end else begin
      if (side_push) side_wr_ptr <= side_wr_ptr + 1'b1;
      if (side_pop) side_rd_ptr <= side_rd_ptr + 1'b1;
      frame_count <= frame_count + FRAME_CNT_W'(side_push) - FRAME_CNT_W'(side_pop);
    end
  end

endmodule
