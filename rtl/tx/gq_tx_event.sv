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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mreq_valid <= 1'b0;
      mreq_req   <= '0;
      evt_valid  <= 1'b0;
      evt_rec    <= '0;
    end else begin
      mreq_valid <= insert_sync || insert_dreq;
      if (insert_sync || insert_dreq) begin
        mreq_req             <= '0;
        mreq_req.op          <= OP_TS_INSERT;
        mreq_req.key.mcls    <= insert_sync ? CLS_SYNC_TX : CLS_DREQ_TX;
        mreq_req.key.domain  <= act.domain;
        mreq_req.key.port_id <= act.src_port;
        mreq_req.key.seq_id  <= act.seq_id;
        mreq_req.ts_valid    <= act_ts_valid;
        mreq_req.epoch       <= act_epoch;
        mreq_req.ts          <= act_ts;
        mreq_req.corr        <= act.corr;
      end
      evt_valid <= report;
      if (report) begin
        evt_rec          <= '0;
        evt_rec.kind     <= EV_TX_TIMESTAMP;
        evt_rec.ts_valid <= act_ts_valid;
        evt_rec.epoch    <= act_epoch;
        evt_rec.ts       <= act_ts;
        if (act.cls.ptp) begin
          evt_rec.msg_type <= act.cls.msg_type;
          evt_rec.domain   <= act.domain;
          evt_rec.seq_id   <= act.seq_id;
          evt_rec.port_id  <= act.src_port;
        end
      end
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
