// Event queue formal harness

module gq_regs_evq_fv
  import gq_pkg::*;
#(
    parameter  int unsigned SOURCES   = 6,
    parameter  int unsigned LAYER     = 0,
    parameter  bit          CHECK_ALL = 1'b0,
    localparam int unsigned DEPTH     = EVQ_DEPTH,
    localparam int unsigned SRC_DEPTH = EVQ_SRC_DEPTH,
    localparam int unsigned COUNT_W   = $clog2(DEPTH + 1),
    localparam int unsigned DROPS     = SOURCES + 1,
    localparam int unsigned ADDR_W    = $clog2(DEPTH),
    localparam int unsigned SRC_W     = $clog2(SOURCES),
    localparam int unsigned SRC_CNT_W = $clog2(SRC_DEPTH + 1),
    localparam int unsigned QUIET_MAX = 32,
    localparam int unsigned DRAIN     = SOURCES * SRC_DEPTH
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic      [SOURCES-1:0] src_valid,
    input gq_event_t [SOURCES-1:0] src_rec,
    input logic                    pop,
    input logic                    pick
);

  localparam int unsigned RESERVED_W = $bits(src_rec[0].reserved);
  localparam int unsigned REC_W = EVENT_W - RESERVED_W;
  localparam int unsigned BIT_W = $clog2(REC_W);

  // Tracked record states
  localparam logic [1:0] TRACK_IDLE = 2'd0;
  localparam logic [1:0] TRACK_SOURCE = 2'd1;
  localparam logic [1:0] TRACK_QUEUE = 2'd2;

  gq_event_t                 head;
  logic      [  COUNT_W-1:0] count;
  logic      [    DROPS-1:0] drop;
  logic                      init_q = 1'b1;
  logic      [    SRC_W-1:0] track_src;
  logic      [    BIT_W-1:0] track_bit;
  logic      [    REC_W-1:0] head_record;
  logic      [    REC_W-1:0] presented;
  logic      [    REC_W-1:0] fields          [SOURCES];

  // Views into the design
  logic      [  SOURCES-1:0] src_full;
  logic      [  SOURCES-1:0] src_grant;
  logic      [  SOURCES-1:0] src_empty;
  logic      [SRC_CNT_W-1:0] src_count      [SOURCES];
  logic                      write_act;
  logic                      pop_act;

  // Ghost state
  logic      [          7:0] balance_q;
  logic      [          7:0] buffered;
  logic      [          5:0] quiet_q;
  logic      [  COUNT_W-1:0] count_past_q;
  logic                      write_past_q;
  logic                      pop_past_q;
  logic                      empty_past_q;
  logic                      step_valid_q;
  logic                      alone_q;
  logic      [  SOURCES-1:0] others;
  logic      [          2:0] wait_q          [SOURCES];
  logic      [          1:0] track_q;
  logic                      track_data_q;
  logic      [SRC_CNT_W-1:0] track_spos_q;
  logic      [  COUNT_W-1:0] track_qpos_q;
  logic                      track_move;
  logic      [   ADDR_W-1:0] track_addr;
  logic      [   ADDR_W-1:0] track_word;
  logic                      word_bit_q;
  logic                      word_read_q;
  logic                      word_read_bit_q;

  // Property terms
  logic                      wait_ok;
  logic                      rr_ok;
  logic      [  SOURCES-1:0] src_ptrs_ok;
  logic                      ptrs_ok;
  logic                      held_ok;
  logic      [SRC_DEPTH-1:0] src_word_ok     [SOURCES];
  logic                      src_layout_ok;
  logic                      queue_layout_ok;
  logic                      head_layout_ok;

  gq_regs_evq #(
      .SOURCES(SOURCES)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .src_valid(src_valid),
      .src_rec  (src_rec),
      .pop      (pop),
      .head     (head),
      .count    (count),
      .drop     (drop)
  );

  // Start in reset
  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // APB places a setup phase between two pops
  always_comb begin
    if (pop_past_q) assume (!pop);
  end

  // Pick the tracked source, record bit and RAM word once, as registers without reset that
  // never change. A proof for one free bit position covers every bit of the record.
  always_ff @(posedge clk) begin
    track_src  <= track_src;
    track_bit  <= track_bit;
    track_word <= track_word;
  end

  // Write the tracked record to the picked word. Every record can be tracked this way, since the
  // word is picked freely.
  always_comb begin
    if (rst_n && track_move && write_act) assume (u_dut.wr_ptr == track_word);
  end

  // Model the tracked bit of the picked word in place of the RAM, whose read data is cut. The
  // RAM proof (gq_ram_1r1w_fv) shows that a read returns this bit as it was before the read.
  always_ff @(posedge clk) begin
    if (u_dut.u_ram.wr_en && u_dut.u_ram.wr_addr == track_word) begin
      word_bit_q <= u_dut.u_ram.wr_data[track_bit];
    end
    word_read_q     <= u_dut.u_ram.rd_en && u_dut.u_ram.rd_addr == track_word;
    word_read_bit_q <= word_bit_q;
  end

  always_comb begin
    if (word_read_q) assume (u_dut.u_ram.rd_data[track_bit] == word_read_bit_q);
  end

  always_comb begin
    assume (32'(track_src) < SOURCES && 32'(track_bit) < REC_W);
  end

  // Look into the design
  assign write_act   = u_dut.write_act;
  assign pop_act     = u_dut.pop_act;
  assign head_record = head[EVENT_W-1-:REC_W];
  assign presented   = src_rec[track_src][EVENT_W-1-:REC_W];

  for (genvar s = 0; s < SOURCES; s++) begin : g_src
    assign src_full[s]  = u_dut.fifo_full[s];
    assign src_empty[s] = u_dut.fifo_empty[s];
    assign src_grant[s] = u_dut.grant[s];
    assign src_count[s] = u_dut.fifo_count[s];
  end

  // Count records presented, popped and dropped
  always_comb begin
    buffered = '0;
    for (int s = 0; s < SOURCES; s++) buffered = buffered + 8'(src_count[s]);
  end

  always_comb begin
    others = '1;
    others[track_src] = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      balance_q <= '0;
      quiet_q   <= 6'(QUIET_MAX);
      alone_q   <= 1'b1;
    end else begin
      balance_q <= balance_q + 8'($countones(src_valid)) - 8'(pop_act) - 8'($countones(drop));
      if (src_valid != '0) quiet_q <= 6'd1;
      else if (quiet_q != 6'(QUIET_MAX)) quiet_q <= quiet_q + 1'b1;
      if ((src_valid & others) != '0) alone_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    count_past_q <= count;
    write_past_q <= write_act;
    pop_past_q   <= rst_n && pop;
    empty_past_q <= count == '0;
    step_valid_q <= rst_n;
  end

  // Count how long each waiting buffer goes without a grant
  always_ff @(posedge clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      if (!rst_n || src_empty[s] || src_grant[s]) wait_q[s] <= '0;
      else wait_q[s] <= wait_q[s] + 1'b1;
    end
  end

  // Follow one record of the tracked source from its buffer through the queue
  assign track_move = (track_q == TRACK_SOURCE) && src_grant[track_src] && (track_spos_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_q      <= TRACK_IDLE;
      track_spos_q <= '0;
      track_qpos_q <= '0;
    end else begin
      case (track_q)
        TRACK_IDLE: begin
          if (src_valid[track_src] && !src_full[track_src] && pick) begin
            track_q      <= TRACK_SOURCE;
            track_data_q <= presented[track_bit] && fields[track_src][track_bit];
            track_spos_q <= src_count[track_src] - SRC_CNT_W'(src_grant[track_src]);
          end
        end
        TRACK_SOURCE: begin
          if (track_move) begin
            track_q      <= write_act ? TRACK_QUEUE : TRACK_IDLE;
            track_qpos_q <= count - COUNT_W'(pop_act);
          end else if (src_grant[track_src]) begin
            track_spos_q <= track_spos_q - 1'b1;
          end
        end
        default: begin
          if (pop_act) begin
            if (track_qpos_q == '0) track_q <= TRACK_IDLE;
            else track_qpos_q <= track_qpos_q - 1'b1;
          end
        end
      endcase
    end
  end

  // Relate each wait to its distance from the round-robin pointer
  always_comb begin
    int unsigned next;
    int unsigned distance;
    next    = SOURCES - $countones(u_dut.above_q);
    rr_ok   = u_dut.above_q == SOURCES'({SOURCES{1'b1}} << next);
    wait_ok = 1'b1;
    for (int s = 0; s < SOURCES; s++) begin
      distance = (s >= next) ? s - next : s + SOURCES - next;
      if (wait_q[s] != '0 && 32'(wait_q[s]) + distance > SOURCES - 1) rr_ok = 1'b0;
      if (32'(wait_q[s]) >= SOURCES) wait_ok = 1'b0;
    end
  end

  // Pointers, counts and the tracked positions
  // A source buffer keeps its oldest record in slot 0, so a position is a slot.
  for (genvar s = 0; s < SOURCES; s++) begin : g_src_ptrs
    assign src_ptrs_ok[s] = 32'(src_count[s]) <= SRC_DEPTH;
  end

  assign ptrs_ok = src_ptrs_ok == '1 && u_dut.wr_ptr == u_dut.rd_ptr + ADDR_W'(count) &&
      32'(count) <= DEPTH && (!u_dut.load_pending || (count != '0 && pop_past_q));

  assign held_ok = (track_q != TRACK_SOURCE || track_spos_q < src_count[track_src]) &&
      (track_q != TRACK_QUEUE || track_qpos_q < count) && track_q != 2'd3;

  // Place the tracked bit in its buffer word, its RAM word and the head, each word by a
  // constant index to keep the solver away from wide muxes. A buffer word holds only the
  // fields of its source and is spread back to record order, where other bits read zero.
  for (genvar s = 0; s < SOURCES; s++) begin : g_src_words
    localparam logic [REC_W-1:0] FIELDS = REC_W'(evq_source_fields(s) >> RESERVED_W);

    assign fields[s] = FIELDS;

    for (genvar a = 0; a < SRC_DEPTH; a++) begin : g_word
      logic [REC_W-1:0] record;

      for (genvar b = 0; b < REC_W; b++) begin : g_bit
        if (FIELDS[b]) begin : g_field
          localparam int unsigned INDEX = $countones(FIELDS & ((REC_W'(1) << b) - 1'b1));
          assign record[b] = u_dut.g_src[s].slot_q[a][INDEX];
        end else begin : g_zero
          assign record[b] = 1'b0;
        end
      end

      assign src_word_ok[s][a] = !(track_q == TRACK_SOURCE && track_src == SRC_W'(s) &&
          track_spos_q == SRC_CNT_W'(a)) ||
          record[track_bit] == track_data_q;
    end
  end

  always_comb begin
    src_layout_ok = 1'b1;
    for (int s = 0; s < SOURCES; s++) begin
      if (src_word_ok[s] != '1) src_layout_ok = 1'b0;
    end
  end

  assign track_addr = u_dut.rd_ptr + ADDR_W'(track_qpos_q);

  assign queue_layout_ok = track_q != TRACK_QUEUE ||
      (track_addr == track_word && word_bit_q == track_data_q);

  assign head_layout_ok = !(track_q == TRACK_QUEUE && track_qpos_q == '0) ||
      (u_dut.load_pending ? u_dut.ram_rd_data[track_bit] : u_dut.head_q[track_bit]) ==
      track_data_q;

  // Prove one layer per run and take the layers below it as proven lemmas, or check all
  // layers at once in a bounded run
  if (CHECK_ALL || LAYER == 0) begin : g_control
    always_comb begin
      if (rst_n) begin
        // Every record is buffered, queued, popped or dropped with a drop pulse
        a_account : assert (balance_q == 8'(count) + buffered);
        a_quiet_account : assert (32'(quiet_q) < QUIET_MAX || balance_q == 8'(count));
        a_drain : assert (buffered == '0 || 32'(buffered) + 32'(quiet_q) <= DRAIN + 1);
        a_move_or_drop : assert (!track_move || write_act != drop[SOURCES]);

        // Pop of an empty queue is ignored
        a_count_step :
        assert (!step_valid_q || count == count_past_q + COUNT_W'(write_past_q) -
            COUNT_W'(pop_past_q && !empty_past_q));

        // Round robin serves a waiting buffer within one turn
        a_wait : assert (wait_ok);

        // A source alone never fills its buffer
        a_alone :
        assert (!alone_q || (32'(src_count[track_src]) <= 1 && (src_empty | ~others) == '1));

        a_reserved_zero : assert (head.reserved == '0);
        a_layout_ptrs : assert (ptrs_ok);
        a_layout_rr : assert (rr_ok);
        a_layout_held : assert (held_ok);
      end
    end
  end else begin : g_control_lemmas
    always_comb begin
      if (rst_n) assume (ptrs_ok && held_ok);
    end
  end

  if (CHECK_ALL || LAYER == 1) begin : g_source
    always_comb begin
      if (rst_n) a_layout_source : assert (src_layout_ok);
    end
  end else if (LAYER > 1) begin : g_source_lemma
    always_comb begin
      if (rst_n) assume (src_layout_ok);
    end
  end

  if (CHECK_ALL || LAYER == 2) begin : g_queue
    always_comb begin
      if (rst_n) a_layout_queue : assert (queue_layout_ok);
    end
  end else if (LAYER > 2) begin : g_queue_lemma
    always_comb begin
      if (rst_n) assume (queue_layout_ok);
    end
  end

  // Records of one source leave in order and unchanged, and the head is shown at once
  if (CHECK_ALL || LAYER == 3) begin : g_head
    always_comb begin
      if (rst_n) begin
        a_layout_head : assert (head_layout_ok);
        a_order :
        assert (!(track_q == TRACK_QUEUE && track_qpos_q == '0 && !pop_past_q) ||
            head_record[track_bit] == track_data_q);
      end
    end
  end

endmodule
