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

  // Queue depths for one-beat frames at full rate: a frame waits for its parse
  // result at most PARSE_LAT + 1 cycles, and the pipe with its skid beat holds at
  // most D_TX + 1 frames. Each queue has one spare entry.
  localparam int unsigned FRAME_Q_DEPTH = PARSE_LAT + 2;
  localparam int unsigned DESC_Q_DEPTH = D_TX + 2;

  localparam logic [63:0] CORR_MAX = 64'h7FFF_FFFF_FFFF_FFFF;
  localparam logic [63:0] CORR_MIN = 64'h8000_0000_0000_0000;

  // Beat in the rewrite pipe
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic              err;
    logic [IDX_W-1:0]  idx;
  } gq_tx_beat_t;

  // Frame facts known at the first beat
  typedef struct packed {
    logic         tmpl;
    logic         inj;
    logic         ts_req;
    gq_inj_desc_t desc;
  } gq_tx_frame_t;

  // Beats before first can leave before the rewrite is final
  typedef struct packed {
    logic             may;
    logic [IDX_W-1:0] first;
  } gq_tx_span_t;

  // What the frame does after it leaves
  typedef struct packed {
    gq_class_t   cls;
    logic        two_step;
    logic [7:0]  domain;
    logic [15:0] seq_id;
    logic [79:0] src_port;
    logic [63:0] corr;
    logic        ts_req;
  } gq_tx_info_t;

  // Final rewrite of one frame, info.corr is the correctionField as sent
  typedef struct packed {
    logic                 corr_en;
    logic                 ts_en;
    logic                 csum_en;
    logic [OFF_IDX_W-1:0] off_idx;
    gq_ptp_ts_t           ts;
    logic [15:0]          csum;
    gq_tx_info_t          info;
  } gq_tx_desc_t;

endpackage
