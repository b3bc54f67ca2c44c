// Ingress parser and capture

module gq_rx
  import gq_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               rx_in_tvalid,
    output logic                               rx_in_tready,
    input  logic           [       DATA_W-1:0] rx_in_tdata,
    input  logic           [       KEEP_W-1:0] rx_in_tkeep,
    input  logic                               rx_in_tlast,
    input  gq_rx_in_user_t                     rx_in_tuser,
    output logic                               rx_out_tvalid,
    input  logic                               rx_out_tready,
    output logic           [       DATA_W-1:0] rx_out_tdata,
    output logic           [       KEEP_W-1:0] rx_out_tkeep,
    output logic                               rx_out_tlast,
    output logic           [RX_OUT_USER_W-1:0] rx_out_tuser,
           gq_cfg_if.unit                      cfg,
           gq_time_if.user                     time_in,
           gq_mreq_if.src                      mreq,
           gq_evt_if.src                       evt
);

  localparam int unsigned BUF_DEPTH = 64;
  localparam int unsigned BUF_FRAMES = BUF_DEPTH / 2;
  localparam int unsigned BYTE_W = $clog2(KEEP_W);
  localparam int unsigned RAM_TILE_W = 64;
  localparam int unsigned RAM_TILES = 6;
  localparam int unsigned BEAT_W = DATA_W + BYTE_W + 2;
  localparam int unsigned TAG_W = RAM_TILES * RAM_TILE_W - BEAT_W;

  // The last beat picks up the capture and the parse result in fixed cycles
  if (D_RX != CAPTURE_LAT || PARSE_LAT + 1 != D_RX) begin : g_latency_check
    $error("gq_rx expects D_RX = CAPTURE_LAT = PARSE_LAT + 1");
  end

  typedef struct packed {
    logic              last;
    logic              err;
    logic [BYTE_W-1:0] last_byte;
    logic [DATA_W-1:0] data;
  } beat_t;

  // Each beat carries all but the top sideband bits in the spare columns of the beat RAM,
  // so the frame FIFO holds only those few.
  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [BYTE_W-1:0] last_byte;
    logic [DATA_W-1:0] data;
  } payload_t;

  typedef struct packed {
    gq_class_t   cls;
    logic [7:0]  domain;
    logic [63:0] corr;
    logic [79:0] key_port;
    logic [15:0] seq_id;
    gq_ptp_ts_t  body_ts;
  } frame_t;

  typedef struct packed {
    logic               ts_valid;
    logic [EPOCH_W-1:0] epoch;
    gq_ts_t             ts;
  } stamp_t;

  typedef struct packed {
    stamp_t    stamp;
    gq_class_t cls;
  } side_t;

  localparam int unsigned QUEUED_W = $bits(side_t) - TAG_W;

  // Code tkeep as its last byte, which needs contiguous tkeep. Index bit b is set where the
  // run of ones ends at a byte whose index has bit b set, which keeps the code two levels deep.
  function automatic logic [BYTE_W-1:0] keep_last_byte(input logic [KEEP_W-1:0] keep);
    logic [  KEEP_W:0] ones;
    logic [BYTE_W-1:0] last_byte;
    ones = {1'b0, keep};
    last_byte = '0;
    for (int unsigned bit_index = 0; bit_index < BYTE_W; bit_index++) begin
      for (int unsigned edge_at = 1 << bit_index; edge_at < KEEP_W; edge_at += 2 << bit_index) begin
        last_byte[bit_index] |= ones[edge_at] && !ones[edge_at+(1<<bit_index)];
      end
    end
    return last_byte;
  endfunction

  function automatic logic [KEEP_W-1:0] last_byte_keep(input logic [BYTE_W-1:0] last_byte);
    logic [KEEP_W-1:0] keep;
    for (int unsigned i = 0; i < KEEP_W; i++) keep[i] = BYTE_W'(i) <= last_byte;
    return keep;
  endfunction

  // Accept every beat, resync at a start mark after reset
  logic synced;
  logic at_start;
  logic take;
  logic sof;

  assign rx_in_tready = rst_n;
  assign take = rx_in_tvalid && rst_n && (synced || rx_in_tuser.start);
  assign sof = take && at_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      synced   <= 1'b0;
      at_start <= 1'b1;
    end else if (take) begin
      synced   <= 1'b1;
      at_start <= rx_in_tlast;
    end
  end

  // Capture at the start beat
  logic   cap_valid;
  stamp_t cap_stamp;

  gq_capture u_capture (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (sof),
      .tod         (time_in.tod),
      .tod_valid   (time_in.valid),
      .epoch       (time_in.epoch),
      .lane        (rx_in_tuser.lane),
      .pcs         (rx_in_tuser.pcs),
      .lane_time   (cfg.cfg.lane_time),
      .latency     (cfg.cfg.rx_latency),
      .egress      (1'b0),
      .out_valid   (cap_valid),
      .out_ts      (cap_stamp.ts),
      .out_ts_valid(cap_stamp.ts_valid),
      .out_epoch   (cap_stamp.epoch)
  );

  // Parse the arriving beats
  logic      parse_valid;
  gq_parse_t parse;

  gq_pkt_parse u_parse (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take),
      .in_data  (rx_in_tdata),
      .in_keep  (rx_in_tkeep),
      .in_last  (rx_in_tlast),
      .out_valid(parse_valid),
      .out_parse(parse)
  );

  // Ingress needs no rewrite offsets
  logic unused_parse;
  assign unused_parse = ^{parse.version, parse.flags, parse.ptp_off, parse.csum_en,
      parse.csum_off, parse.csum};

  // Fixed delay
  logic  [D_RX-1:0] delay_valid;
  beat_t            delay_beat  [D_RX];
  logic             exit_valid;
  beat_t            exit_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) delay_valid <= '0;
    else delay_valid <= {delay_valid[D_RX-2:0], take};
  end

  always_ff @(posedge clk) begin
    delay_beat[0] <= '{
        last: rx_in_tlast,
        err: rx_in_tuser.err,
        last_byte: keep_last_byte(rx_in_tkeep),
        data: rx_in_tdata
    };
    for (int i = 1; i < D_RX; i++) delay_beat[i] <= delay_beat[i-1];
  end

  assign exit_valid = delay_valid[D_RX-1];
  assign exit_beat  = delay_beat[D_RX-1];

  // Hold the parse result and split the identity compares
  frame_t       frame;
  logic   [2:0] parent_match;
  logic   [2:0] port_match;
  logic         domain_match;

  always_ff @(posedge clk) begin
    if (parse_valid) begin
      frame <= '{
          cls: parse.cls,
          domain: parse.domain,
          corr: parse.corr,
          key_port: (parse.cls.msg_type == MSG_DELAY_RESP) ? parse.req_port : parse.src_port,
          seq_id: parse.seq_id,
          body_ts: parse.body_ts
      };
      parent_match[0] <= parse.src_port[31:0] == cfg.cfg.parent_id[31:0];
      parent_match[1] <= parse.src_port[63:32] == cfg.cfg.parent_id[63:32];
      parent_match[2] <= parse.src_port[79:64] == cfg.cfg.parent_id[79:64];
      port_match[0] <= parse.req_port[31:0] == cfg.cfg.port_id[31:0];
      port_match[1] <= parse.req_port[63:32] == cfg.cfg.port_id[63:32];
      port_match[2] <= parse.req_port[79:64] == cfg.cfg.port_id[79:64];
      domain_match <= parse.domain == cfg.cfg.domain;
    end
  end

  // The capture holds its result from the start beat's exit until the next frame's, which
  // covers every beat of the frame because D_RX equals CAPTURE_LAT.
  stamp_t stamp;
  logic   unused_cap_valid;

  assign stamp = cap_stamp;
  assign unused_cap_valid = cap_valid;

  // Output buffer with overflow cut
  logic                           fresh;
  logic                           cut;
  logic                           overflow;
  side_t                          side;
  payload_t                       out_payload;
  logic                           out_last;
  logic                           out_err;
  side_t                          out_side;
  logic            [QUEUED_W-1:0] out_side_queued;
  gq_rx_out_user_t                out_user;
  payload_t                       exit_payload;
  logic                           rx_out_tvalid_int;

  assign exit_payload = '{
          tag: side[TAG_W-1:0],
          last_byte: exit_beat.last_byte,
          data: exit_beat.data
      };

  // A cut frame is not classified because its parse ends after the cut
  always_comb begin
    side = '{stamp: stamp, cls: frame.cls};
    if (cut) side.cls = '{encap: ENCAP_NONE, default: '0};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) fresh <= 1'b1;
    else if (exit_valid && exit_beat.last) fresh <= 1'b0;
  end

  gq_rx_buf #(
      .PAYLOAD_W($bits(payload_t)),
      .SIDE_W   (QUEUED_W),
      .DEPTH    (BUF_DEPTH),
      .FRAMES   (BUF_FRAMES)
  ) u_buf (
      .clk         (clk),
      .rst_n       (rst_n),
      .beat_valid  (exit_valid),
      .beat_payload(exit_payload),
      .beat_last   (exit_beat.last),
      .beat_err    (exit_beat.err || fresh),
      .beat_side   (side[TAG_W+:QUEUED_W]),
      .cut         (cut),
      .overflow    (overflow),
      .out_valid   (rx_out_tvalid_int),
      .out_ready   (rx_out_tready),
      .out_payload (out_payload),
      .out_last    (out_last),
      .out_err     (out_err),
      .out_side    (out_side_queued)
  );

  // Drive the sideband on last beats only
  assign out_side = {out_side_queued, out_payload.tag};

  always_comb begin
    out_user = '0;
    if (out_last) begin
      out_user = '{
          err: out_err,
          ts_valid: out_side.stamp.ts_valid,
          epoch: out_side.stamp.epoch,
          ts: out_side.stamp.ts,
          cls: out_side.cls
      };
    end
  end

  assign rx_out_tvalid = rx_out_tvalid_int && rst_n;
  assign rx_out_tdata  = out_payload.data;
  assign rx_out_tkeep  = last_byte_keep(out_payload.last_byte);
  assign rx_out_tlast  = out_last;
  assign rx_out_tuser  = out_user;

  // Match request of a good frame
  logic     frame_good;
  logic     from_parent;
  logic     slave_servo;
  logic     req_valid;
  gq_mreq_t req;

  always_comb begin
    frame_good  = exit_valid && exit_beat.last && !exit_beat.err && frame.cls.ptp
        && !frame.cls.malformed && stamp.ts_valid;
    from_parent = domain_match && (&parent_match);
    slave_servo = (cfg.cfg.role == ROLE_SLAVE) && cfg.cfg.servo_en;

    req = '{
        op: OP_TS_INSERT,
        key: '{
            mcls: CLS_SYNC_RX,
            domain: frame.domain,
            port_id: frame.key_port,
            seq_id: frame.seq_id
        },
        ts_valid: stamp.ts_valid,
        epoch: stamp.epoch,
        ts: stamp.ts,
        corr: frame.corr,
        body_ts: frame.body_ts,
        slot: '0
    };
    req_valid = 1'b0;
    unique case (frame.cls.msg_type)
      MSG_SYNC: req_valid = frame_good && slave_servo && from_parent;
      MSG_DELAY_REQ: begin
        req_valid    = frame_good && (cfg.cfg.role == ROLE_MASTER);
        req.key.mcls = CLS_DREQ_RX;
      end
      MSG_FOLLOW_UP: begin
        req_valid = frame_good && slave_servo && from_parent;
        req.op    = OP_LOOKUP;
      end
      MSG_DELAY_RESP: begin
        req_valid    = frame_good && slave_servo && (&port_match);
        req.op       = OP_LOOKUP;
        req.key.mcls = CLS_DREQ_TX;
      end
      default:  req_valid = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) mreq.valid <= 1'b0;
    else mreq.valid <= req_valid;
  end

  always_ff @(posedge clk) begin
    mreq.req <= req;
  end

  // Count frames at their last beat
  logic [CNT_N-1:0] count;

  always_comb begin
    count = '0;
    if (exit_valid && exit_beat.last) begin
      count[CNT_RX_FRAMES] = 1'b1;
      if (exit_beat.err) count[CNT_RX_ERRORED] = 1'b1;
      else if (frame.cls.ptp && frame.cls.malformed) count[CNT_RX_MALFORMED] = 1'b1;
      else if (frame.cls.ptp) begin
        count[CNT_RX_PTP] = 1'b1;
        case (frame.cls.msg_type)
          MSG_SYNC: count[CNT_RX_SYNC] = 1'b1;
          MSG_DELAY_REQ: count[CNT_RX_DELAY_REQ] = 1'b1;
          MSG_FOLLOW_UP: count[CNT_RX_FOLLOW_UP] = 1'b1;
          MSG_DELAY_RESP: count[CNT_RX_DELAY_RESP] = 1'b1;
          default: count[CNT_RX_OTHER_PTP] = 1'b1;
        endcase
      end
    end
    if (overflow) count[CNT_RX_OVERFLOW] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) evt.count <= '0;
    else evt.count <= count;
  end

  assign evt.valid     = 1'b0;
  assign evt.event_rec = '0;

endmodule
