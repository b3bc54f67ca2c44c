// Ingress output buffer checker

module gq_rx_buf_chk #(
    parameter  int unsigned PAYLOAD_W   = 64,
    parameter  int unsigned SIDE_W      = 8,
    parameter  int unsigned DEPTH       = 64,
    parameter  int unsigned FRAMES      = 32,
    localparam int unsigned WIDTH       = PAYLOAD_W + 2,
    localparam int unsigned CNT_W       = $clog2(DEPTH + 1),
    localparam int unsigned FRAME_CNT_W = $clog2(FRAMES + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   beat_valid,
    input logic [  PAYLOAD_W-1:0] beat_payload,
    input logic                   beat_last,
    input logic                   beat_err,
    input logic [     SIDE_W-1:0] beat_side,
    input logic                   cut,
    input logic                   overflow,
    input logic                   in_valid,
    input logic [      CNT_W-1:0] held,
    input logic [            1:0] head_count,
    input logic [      CNT_W-1:0] ram_count,
    input logic                   read_pending,
    input logic                   read_go,
    input logic                   to_ram,
    input logic [FRAME_CNT_W-1:0] frame_count,
    input logic                   out_valid,
    input logic                   out_ready,
    input logic [      WIDTH-1:0] out_word,
    input logic                   out_last,
    input logic [     SIDE_W-1:0] out_side
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic        [ WIDTH-1:0] beat_model    [$];
  logic        [ WIDTH-1:0] beat_expected;
  logic        [ WIDTH-1:0] beat_head;
  logic        [SIDE_W-1:0] side_model    [$];
  logic        [SIDE_W-1:0] side_head;
  int unsigned              beats_held;
  int unsigned              ends_held;
  logic                     ref_at_start;
  logic                     ref_dropping;
  logic                     ref_discard;
  logic                     ref_store;
  logic                     ref_cut;
  logic                     pop;

  assign pop = out_valid && out_ready;

  // Apply the overflow rule to the arriving beats
  always_comb begin
    ref_discard = beat_valid && !ref_dropping && (beats_held == DEPTH ||
        (ref_at_start && ends_held == FRAMES));
    ref_store = beat_valid && !ref_dropping && !ref_discard;
    ref_cut = ref_store && beats_held == DEPTH - 1;
    beat_expected = {beat_err || ref_cut, beat_last || ref_cut, beat_payload};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_at_start <= 1'b1;
      ref_dropping <= 1'b0;
    end else if (beat_valid) begin
      ref_at_start <= beat_last;
      ref_dropping <= (ref_dropping || ref_discard || ref_cut) && !beat_last;
    end
  end

  // Keep the stored beats and the sideband of each stored frame end in order
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_model.delete();
      side_model.delete();
    end else begin
      if (ref_store) begin
        beat_model.push_back(beat_expected);
        if (beat_expected[PAYLOAD_W]) side_model.push_back(beat_side);
      end
      if (pop && beat_model.size() != 0) begin
        if (beat_model[0][PAYLOAD_W] && side_model.size() != 0) side_model.pop_front();
        beat_model.pop_front();
      end
    end
  end

  // An entering beat or frame end is the oldest one when nothing is held
  always_comb begin
    beat_head  = (beat_model.size() != 0) ? beat_model[0] : beat_expected;
    side_head  = (side_model.size() != 0) ? side_model[0] : beat_side;
    beats_held = beat_model.size();
    ends_held  = side_model.size();
  end

  // Occupancy adds up and never exceeds the RAM
  a_held_sum :
  assert property (32'(held) == 32'(head_count) + 32'(ram_count) + 32'(read_pending));
  a_held_max :
  assert property (32'(held) <= DEPTH);
  a_no_push_full :
  assert property (!(in_valid && 32'(held) == DEPTH));
  a_head_max :
  assert property (head_count <= 2'd2);

  // The oldest beat is always in the head while the RAM holds beats
  a_head_filled :
  assert property ((ram_count != '0 || read_pending) |-> head_count != '0);
  a_read_has_data :
  assert property (read_go |-> ram_count != '0);
  a_write_room :
  assert property (to_ram |-> 32'(ram_count) < DEPTH);

  // Presented beat is held until taken
  a_valid_held :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_word));
  a_valid_when_held :
  assert property (held != '0 |-> out_valid);

  // A frame that overflows is cut and marked bad, or discarded whole, and counted once
  a_cut_rule :
  assert property (in_valid == ref_store && cut == ref_cut);
  a_overflow_count :
  assert property (overflow == (ref_cut || ref_discard));

  // Outside a cut no beat is lost, duplicated, reordered or changed
  a_beat_order :
  assert property (pop |-> out_word == beat_head);
  a_beat_count :
  assert property (32'(held) == beats_held);

  // The sideband stays with its frame
  a_side_order :
  assert property (pop && out_last |-> out_side == side_head);
  a_frame_count :
  assert property (32'(frame_count) == ends_held && 32'(frame_count) <= FRAMES);

endmodule
