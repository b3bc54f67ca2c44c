// Egress capture, events and counters

module gq_tx_event
  import gq_pkg::*;
  import gq_tx_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start,
    input  logic                      done,
    input  logic                      done_err,
    input  gq_tx_info_t               done_info,
    input  logic                      tpl_done,
    input  logic        [ LANE_W-1:0] tx_ts_lane,
    input  logic        [  PCS_W-1:0] tx_ts_pcs,
    input  gq_tod_t                   tod,
    input  logic                      tod_valid,
    input  logic        [EPOCH_W-1:0] tod_epoch,
    input  gq_cfg_t                   cfg,
    output logic                      mreq_valid,
    output gq_mreq_t                  mreq_req,
    output logic                      evt_valid,
    output gq_event_t                 evt_rec,
    output logic        [  CNT_N-1:0] evt_count
);

  // Capture at the first-beat handshake
  logic                 cap_valid;
  gq_ts_t               cap_ts;
  logic                 cap_ts_valid;
  logic   [EPOCH_W-1:0] cap_epoch;

  gq_capture u_capture (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (start),
      .tod         (tod),
      .tod_valid   (tod_valid),
      .epoch       (tod_epoch),
      .lane        (tx_ts_lane),
      .pcs         (tx_ts_pcs),
      .lane_time   (cfg.lane_time),
      .latency     (cfg.tx_latency),
      .egress      (1'b1),
      .out_valid   (cap_valid),
      .out_ts      (cap_ts),
      .out_ts_valid(cap_ts_valid),
      .out_epoch   (cap_epoch)
  );

  // Hold the capture of the frame in progress
  gq_ts_t               hold_ts;
  logic                 hold_ts_valid;
  logic   [EPOCH_W-1:0] hold_epoch;

  always_ff @(posedge clk) begin
    if (cap_valid) begin
      hold_ts       <= cap_ts;
      hold_ts_valid <= cap_ts_valid;
      hold_epoch    <= cap_epoch;
    end
  end

  // Wait the capture latency after the last beat, by then the capture is out
  logic        [CAPTURE_LAT-1:0] wait_valid_q;
  gq_tx_info_t                   wait_info_q  [CAPTURE_LAT];

  always_ff @(posedge clk) begin
    if (!rst_n) wait_valid_q <= '0;
    else wait_valid_q <= {wait_valid_q[CAPTURE_LAT-2:0], done && !done_err};
  end

  always_ff @(posedge clk) begin
    wait_info_q[0] <= done_info;
    for (int unsigned s = 1; s < CAPTURE_LAT; s++) wait_info_q[s] <= wait_info_q[s-1];
  end

  // Act on the frame
  gq_tx_info_t               act;
  logic                      act_valid;
  gq_ts_t                    act_ts;
  logic                      act_ts_valid;
  logic        [EPOCH_W-1:0] act_epoch;
  logic                      act_good;
  logic                      act_sync;
  logic                      act_dreq;
  logic                      insert_sync;
  logic                      insert_dreq;
  logic                      report;

  always_comb begin
    act          = wait_info_q[CAPTURE_LAT-1];
    act_valid    = wait_valid_q[CAPTURE_LAT-1];
    act_ts       = cap_valid ? cap_ts : hold_ts;
    act_ts_valid = cap_valid ? cap_ts_valid : hold_ts_valid;
    act_epoch    = cap_valid ? cap_epoch : hold_epoch;

    act_good     = act.cls.ptp && !act.cls.malformed;
    act_sync     = act_good && act.cls.msg_type == MSG_SYNC && act.two_step;
    act_dreq     = act_good && act.cls.msg_type == MSG_DELAY_REQ;
    insert_sync  = act_valid && act_sync && cfg.role == ROLE_MASTER && cfg.hw_fup_en;
    insert_dreq  = act_valid && act_dreq && cfg.role == ROLE_SLAVE && cfg.servo_en && act_ts_valid;
    report       = act_valid && ((act_sync && !insert_sync) || act.ts_req);
  end

  // Register the fields once for both outputs. The store and the event queue
  // read a record only while its valid is set.
  logic                 out_sync_q;
  logic                 out_ptp_q;
  logic                 out_ts_valid_q;
  logic   [EPOCH_W-1:0] out_epoch_q;
  gq_ts_t               out_ts_q;
  logic   [        3:0] out_msg_type_q;
  logic   [        7:0] out_domain_q;
  logic   [       15:0] out_seq_id_q;
  logic   [       79:0] out_port_q;
  logic   [       63:0] out_corr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mreq_valid <= 1'b0;
      evt_valid  <= 1'b0;
    end else begin
      mreq_valid <= insert_sync || insert_dreq;
      evt_valid  <= report;
    end
  end

  always_ff @(posedge clk) begin
    if (insert_sync || insert_dreq || report) begin
      out_sync_q     <= insert_sync;
      out_ptp_q      <= act.cls.ptp;
      out_ts_valid_q <= act_ts_valid;
      out_epoch_q    <= act_epoch;
      out_ts_q       <= act_ts;
      out_msg_type_q <= act.cls.msg_type;
      out_domain_q   <= act.domain;
      out_seq_id_q   <= act.seq_id;
      out_port_q     <= act.src_port;
      out_corr_q     <= act.corr;
    end
  end

  always_comb begin
    mreq_req             = '0;
    mreq_req.op          = OP_TS_INSERT;
    mreq_req.key.mcls    = out_sync_q ? CLS_SYNC_TX : CLS_DREQ_TX;
    mreq_req.key.domain  = out_domain_q;
    mreq_req.key.port_id = out_port_q;
    mreq_req.key.seq_id  = out_seq_id_q;
    mreq_req.ts_valid    = out_ts_valid_q;
    mreq_req.epoch       = out_epoch_q;
    mreq_req.ts          = out_ts_q;
    mreq_req.corr        = out_corr_q;

    evt_rec              = '0;
    evt_rec.kind         = EV_TX_TIMESTAMP;
    evt_rec.ts_valid     = out_ts_valid_q;
    evt_rec.epoch        = out_epoch_q;
    evt_rec.ts           = out_ts_q;
    if (out_ptp_q) begin
      evt_rec.msg_type = out_msg_type_q;
      evt_rec.domain   = out_domain_q;
      evt_rec.seq_id   = out_seq_id_q;
      evt_rec.port_id  = out_port_q;
    end
  end

  // Count frames as they leave, templates as they are taken
  logic             good;
  logic             good_ptp;
  logic             is_sync;
  logic             is_dreq;
  logic             is_fup;
  logic             is_dresp;
  logic [CNT_N-1:0] count;

  always_comb begin
    good                         = done && !done_err;
    good_ptp                     = good && done_info.cls.ptp && !done_info.cls.malformed;
    is_sync                      = done_info.cls.msg_type == MSG_SYNC && done_info.two_step;
    is_dreq                      = done_info.cls.msg_type == MSG_DELAY_REQ;
    is_fup                       = done_info.cls.msg_type == MSG_FOLLOW_UP;
    is_dresp                     = done_info.cls.msg_type == MSG_DELAY_RESP;

    count                        = '0;
    count[CNT_TX_FRAMES]         = done;
    count[CNT_TX_ERRORED]        = done && done_err;
    count[CNT_TX_MALFORMED]      = good && done_info.cls.ptp && done_info.cls.malformed;
    count[CNT_TX_PTP]            = good_ptp;
    count[CNT_TX_SYNC]           = good_ptp && is_sync;
    count[CNT_TX_DELAY_REQ]      = good_ptp && is_dreq;
    count[CNT_TX_FOLLOW_UP]      = good_ptp && is_fup;
    count[CNT_TX_DELAY_RESP]     = good_ptp && is_dresp;
    count[CNT_TX_OTHER_PTP]      = good_ptp && !(is_sync || is_dreq || is_fup || is_dresp);
    count[CNT_TX_TEMPLATES]      = tpl_done;
    count[CNT_TX_TIMESTAMPS]     = report;
    count[CNT_SYNC_TX_TIMESTAMP] = act_valid && act_sync && !insert_sync;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) evt_count <= '0;
    else evt_count <= count;
  end

  gq_cfg_t unused_cfg;
  assign unused_cfg = cfg;

endmodule
