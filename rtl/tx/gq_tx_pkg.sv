// Egress path definitions

package gq_tx_pkg;
  import gq_pkg::*;

  // Beat position inside a frame, saturating
  localparam int unsigned IDX_W = 3;
  localparam logic [IDX_W-1:0] IDX_MAX = '1;

  // The PTP header sits at byte 4 * OFF_IDX + 2 on every stack
  localparam int unsigned OFF_IDX_W = 5;

  // Halfword positions of the rewritten fields from halfword 2 * OFF_IDX
  localparam int unsigned HW_CSUM = 0;
  localparam int unsigned HW_CORR = 5;
  localparam int unsigned HW_TS = 18;
  localparam int unsigned CORR_WORDS = 4;
  localparam int unsigned TS_WORDS = 5;
  localparam int unsigned HW_PER_BEAT = DATA_W / 16;

  // Last byte that the parser needs, from the PTP header
  localparam int unsigned PARSE_REACH = PTP_OFF_REQ_PORT + 9;

  // Compute stages from the parse result to the final descriptor
  localparam int unsigned TX_COMPUTE = 3;

  // Beats from the first changed field to the last byte the parser needs
  localparam int unsigned TX_SPAN = 2;

  // A frame stays in the pipe queues until its last beat moves to the output
  // register. Until then it keeps a beat in RAM, the read stage or the hold
  // stage, unless it is the only frame queued, so D_TX entries are enough. The
  // frame queue covers the parse of one-beat frames at full rate with one spare.
  localparam int unsigned FRAME_Q_DEPTH = PARSE_LAT + 2;
  localparam int unsigned DESC_Q_DEPTH = D_TX;
  localparam int unsigned QUEUE_CNT_W = $clog2(DESC_Q_DEPTH + 1);

  // Only frames of two beats or more can be rewritten or carry a sequenceId or
  // port identity. Each such frame but the head and the newest keeps two beats
  // ahead of the output register, so (D_TX + 2) / 2 entries are enough for them.
  localparam int unsigned WIDE_Q_DEPTH = (D_TX + 2) / 2;

  localparam logic [63:0] CORR_MAX = 64'h7FFF_FFFF_FFFF_FFFF;
  localparam logic [63:0] CORR_MIN = 64'h8000_0000_0000_0000;

  // The engine delta is a 16-bit fraction with a sign
  localparam int unsigned DELTA_W = 17;

  // Byte position inside a beat
  localparam int unsigned BYTE_W = $clog2(KEEP_W);

  // Checksum terms of the first stage: old checksum, old correction and
  // timestamp words, and the sum of the new timestamp words
  localparam int unsigned FIRST_TERMS = 1 + CORR_WORDS + TS_WORDS + 1;

  // Beat in the rewrite pipe, with tkeep held as its last byte
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [BYTE_W-1:0] last_byte;
    logic              last;
    logic              err;
    logic [IDX_W-1:0]  idx;
  } gq_tx_beat_t;

  // Frame facts known at the first beat
  typedef struct packed {
    logic               tmpl;
    logic               inj;
    logic               ts_req;
    logic               ts_write;
    logic [DELTA_W-1:0] delta;
    gq_ptp_ts_t         ts;
  } gq_tx_frame_t;

  // Beats before first can leave before the rewrite is final
  typedef struct packed {
    logic             may;
    logic [IDX_W-1:0] first;
  } gq_tx_span_t;

  // Classification fields that the frame events read
  typedef struct packed {
    logic       ptp;
    logic       malformed;
    logic [3:0] msg_type;
  } gq_tx_class_t;

  // Parse facts of one frame, queued when its parse result arrives
  typedef struct packed {
    logic                 wide;
    logic                 ts_en;
    logic                 csum_en;
    logic [OFF_IDX_W-1:0] off_idx;
    gq_tx_class_t         cls;
    logic                 two_step;
    logic [7:0]           domain;
    logic                 ts_req;
  } gq_tx_note_t;

  // Key fields of a frame of two beats or more, queued with its note
  typedef struct packed {
    logic [15:0] seq_id;
    logic [79:0] src_port;
  } gq_tx_key_t;

  // Computed fields of one frame, queued when the compute stages finish
  typedef struct packed {
    logic        corr_en;
    logic [63:0] corr;
    logic [15:0] csum;
  } gq_tx_fix_t;

  // What the frame does after it leaves, corr is the correctionField as sent
  // whenever the frame can insert it
  typedef struct packed {
    gq_tx_class_t cls;
    logic         two_step;
    logic [7:0]   domain;
    logic [15:0]  seq_id;
    logic [79:0]  src_port;
    logic [63:0]  corr;
    logic         ts_req;
  } gq_tx_info_t;

  // Rewrite of the frame at the hold stage
  typedef struct packed {
    logic                 corr_en;
    logic                 ts_en;
    logic                 csum_en;
    logic [OFF_IDX_W-1:0] off_idx;
    gq_ptp_ts_t           ts;
    logic [15:0]          csum;
    logic [63:0]          corr;
  } gq_tx_desc_t;

  // Last valid byte of a contiguous tkeep
  function automatic logic [BYTE_W-1:0] keep_last_byte(input logic [KEEP_W-1:0] keep);
    logic [BYTE_W-1:0] last_byte;
    last_byte = '0;
    for (int unsigned i = 1; i < KEEP_W; i++) begin
      if (keep[i]) last_byte = BYTE_W'(i);
    end
    return last_byte;
  endfunction

  function automatic logic [KEEP_W-1:0] last_byte_keep(input logic [BYTE_W-1:0] last_byte);
    logic [KEEP_W-1:0] keep;
    for (int unsigned i = 0; i < KEEP_W; i++) keep[i] = BYTE_W'(i) <= last_byte;
    return keep;
  endfunction

  // End-around carry add, both carry outcomes computed at once
  function automatic logic [15:0] ones_add(input logic [15:0] a, input logic [15:0] b);
    logic [16:0] plain;
    logic [15:0] plus_one;
    plain    = {1'b0, a} + {1'b0, b};
    plus_one = a + b + 16'd1;
    return plain[16] ? plus_one : plain[15:0];
  endfunction

endpackage
