// Egress capture and rewrite

module gq_tx
  import gq_pkg::*;
  import gq_tx_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               tx_in_tvalid,
    output logic                               tx_in_tready,
    input  logic           [       DATA_W-1:0] tx_in_tdata,
    input  logic           [       KEEP_W-1:0] tx_in_tkeep,
    input  logic                               tx_in_tlast,
    input  gq_tx_in_user_t                     tx_in_tuser,
    output logic                               tx_out_tvalid,
    input  logic                               tx_out_tready,
    output logic           [       DATA_W-1:0] tx_out_tdata,
    output logic           [       KEEP_W-1:0] tx_out_tkeep,
    output logic                               tx_out_tlast,
    output logic           [TX_OUT_USER_W-1:0] tx_out_tuser,
    input  logic           [       LANE_W-1:0] tx_ts_lane,
    input  logic           [        PCS_W-1:0] tx_ts_pcs,
           gq_cfg_if.unit                      cfg,
           gq_time_if.user                     time_in,
           gq_mreq_if.src                      mreq,
           gq_tpl_if.tx                        tpl,
           gq_inj_if.tx                        inj,
           gq_evt_if.src                       evt
);

  // The pipe must cover the parse, the field span, the compute stages and the output register
  if (D_TX != PARSE_LAT + TX_SPAN + TX_COMPUTE + 1) begin : g_depth_check
    $error("D_TX does not match the rewrite timing");
  end

  // Acceptance and merge
  logic                      room;
  logic                      acc_valid;
  logic                      acc_tmpl;
  gq_tx_beat_t               acc_beat;
  logic         [KEEP_W-1:0] acc_keep;
  logic                      frame_push;
  gq_tx_frame_t              frame_info;
  logic                      parse_in_valid;
  logic                      parse_in_last;
  logic                      span_push;
  gq_tx_span_t               span;
  logic                      port_push;
  logic                      port_ptp;

  gq_tx_merge u_merge (
      .clk         (clk),
      .rst_n       (rst_n),
      .tx_in_tvalid(tx_in_tvalid),
      .tx_in_tready(tx_in_tready),
      .tx_in_tdata (tx_in_tdata),
      .tx_in_tkeep (tx_in_tkeep),
      .tx_in_tlast (tx_in_tlast),
      .tx_in_tuser (tx_in_tuser),
      .inj_valid   (inj.valid),
      .inj_ready   (inj.ready),
      .inj_data    (inj.data),
      .inj_keep    (inj.keep),
      .inj_last    (inj.last),
      .inj_desc    (inj.desc),
      .room        (room),
      .acc_valid   (acc_valid),
      .acc_tmpl    (acc_tmpl),
      .acc_beat    (acc_beat),
      .acc_keep    (acc_keep),
      .frame_push  (frame_push),
      .frame_info  (frame_info),
      .parse_valid (parse_in_valid),
      .parse_last  (parse_in_last),
      .span_push   (span_push),
      .span        (span),
      .port_push   (port_push),
      .port_ptp    (port_ptp)
  );

  // Parser on the merged stream
  logic      parse_valid;
  gq_parse_t parse;

  gq_pkt_parse u_parse (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (parse_in_valid),
      .in_data  (acc_beat.data),
      .in_keep  (acc_keep),
      .in_last  (parse_in_last),
      .out_valid(parse_valid),
      .out_parse(parse)
  );

  // Rewrite descriptors
  logic        tpl_parse_valid;
  logic        note_push;
  gq_tx_note_t note;
  logic        key_push;
  gq_tx_key_t  key;
  logic        fix_push;
  gq_tx_fix_t  fix;
  logic        fix_wide;
  logic        frame_wide;
  logic        frame_full;
  logic        frame_empty;
  logic        operand_stale;

  assign frame_wide = !acc_beat.last;

  gq_tx_rewrite u_rewrite (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_push     (frame_push),
      .frame_info     (frame_info),
      .frame_wide     (frame_wide),
      .parse_valid    (parse_valid),
      .parse          (parse),
      .delay_asym     (cfg.cfg.delay_asym),
      .tpl_parse_valid(tpl_parse_valid),
      .note_push      (note_push),
      .note           (note),
      .key_push       (key_push),
      .key            (key),
      .fix_push       (fix_push),
      .fix            (fix),
      .fix_wide       (fix_wide),
      .frame_full     (frame_full),
      .frame_empty    (frame_empty),
      .operand_stale  (operand_stale)
  );

  // Templates to the engine
  logic tpl_push;

  assign tpl_push = acc_valid && acc_tmpl;

  gq_tx_tpl u_tpl (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (tpl_push),
      .push_beat(acc_beat),
      .parse    (parse),
      .tpl_valid(tpl.valid),
      .tpl_data (tpl.data),
      .tpl_keep (tpl.keep),
      .tpl_last (tpl.last),
      .tpl_err  (tpl.err),
      .tpl_parse(tpl.parse)
  );

  // Rewrite pipe
  logic                          pipe_push;
  logic                          start;
  logic                          done;
  logic                          done_err;
  gq_tx_info_t                   done_info;
  logic                          hold_valid;
  gq_tx_beat_t                   hold_beat;
  logic                          hold_move;
  logic                          desc_ready;
  gq_tx_desc_t                   desc_head;
  logic                          span_ready;
  logic                          port_ready;
  logic                          ts_ready;
  logic                          note_ready;
  logic                          key_ready;
  logic                          fix_ready;
  logic                          span_full;
  logic                          port_full;
  logic                          ts_full;
  logic                          note_full;
  logic                          key_full;
  logic                          fix_full;
  logic        [QUEUE_CNT_W-1:0] span_count;
  logic        [QUEUE_CNT_W-1:0] port_count;
  logic        [QUEUE_CNT_W-1:0] ts_count;
  logic        [QUEUE_CNT_W-1:0] note_count;
  logic        [QUEUE_CNT_W-1:0] key_count;
  logic        [QUEUE_CNT_W-1:0] fix_count;
  logic        [QUEUE_CNT_W-1:0] done_count;
  logic                          ts_push;

  assign pipe_push = acc_valid && !acc_tmpl;
  assign ts_push   = frame_push && !acc_tmpl && frame_wide;

  gq_tx_pipe u_pipe (
      .clk          (clk),
      .rst_n        (rst_n),
      .push         (pipe_push),
      .push_beat    (acc_beat),
      .room         (room),
      .span_push    (span_push),
      .span         (span),
      .port_push    (port_push),
      .port_ptp     (port_ptp),
      .ts_push      (ts_push),
      .ts           (frame_info.ts),
      .note_push    (note_push),
      .note         (note),
      .key_push     (key_push),
      .key          (key),
      .fix_push     (fix_push),
      .fix          (fix),
      .fix_wide     (fix_wide),
      .tx_out_tvalid(tx_out_tvalid),
      .tx_out_tready(tx_out_tready),
      .tx_out_tdata (tx_out_tdata),
      .tx_out_tkeep (tx_out_tkeep),
      .tx_out_tlast (tx_out_tlast),
      .tx_out_tuser (tx_out_tuser),
      .start        (start),
      .done         (done),
      .done_err     (done_err),
      .done_info    (done_info),
      .hold_valid   (hold_valid),
      .hold_beat    (hold_beat),
      .hold_move    (hold_move),
      .desc_ready   (desc_ready),
      .desc_head    (desc_head),
      .span_ready   (span_ready),
      .port_ready   (port_ready),
      .ts_ready     (ts_ready),
      .note_ready   (note_ready),
      .key_ready    (key_ready),
      .fix_ready    (fix_ready),
      .span_full    (span_full),
      .port_full    (port_full),
      .ts_full      (ts_full),
      .note_full    (note_full),
      .key_full     (key_full),
      .fix_full     (fix_full),
      .span_count   (span_count),
      .port_count   (port_count),
      .ts_count     (ts_count),
      .note_count   (note_count),
      .key_count    (key_count),
      .fix_count    (fix_count),
      .done_count   (done_count)
  );

  // Capture, events and counters
  logic tpl_done;

  assign tpl_done = tpl.valid && tpl.last;

  gq_tx_event u_event (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .done      (done),
      .done_err  (done_err),
      .done_info (done_info),
      .tpl_done  (tpl_done),
      .tx_ts_lane(tx_ts_lane),
      .tx_ts_pcs (tx_ts_pcs),
      .tod       (time_in.tod),
      .tod_valid (time_in.valid),
      .tod_epoch (time_in.epoch),
      .cfg       (cfg.cfg),
      .mreq_valid(mreq.valid),
      .mreq_req  (mreq.req),
      .evt_valid (evt.valid),
      .evt_rec   (evt.event_rec),
      .evt_count (evt.count)
  );

  // Status used only by the checker
  logic unused_status;
  assign unused_status = ^{time_in.freq, frame_full, frame_empty, operand_stale, hold_valid, hold_beat,
      hold_move, desc_ready, desc_head, span_ready, port_ready, port_full, port_count, ts_ready, note_ready, key_ready, fix_ready, span_full,
      ts_full, note_full, key_full, fix_full, span_count, ts_count, note_count, key_count, fix_count,
      done_count, tpl_parse_valid};

endmodule
