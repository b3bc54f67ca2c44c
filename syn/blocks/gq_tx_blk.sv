// Egress path layout block
module gq_tx_blk
  import gq_pkg::*;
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
    input  gq_cfg_t                            cfg,
    input  gq_tod_t                            time_tod,
    input  logic                               time_valid,
    input  logic           [      EPOCH_W-1:0] time_epoch,
    input  logic           [       INCR_W-1:0] time_freq,
    output logic                               mreq_valid,
    output gq_mreq_t                           mreq_req,
    output logic                               tpl_valid,
    output logic           [       DATA_W-1:0] tpl_data,
    output logic           [       KEEP_W-1:0] tpl_keep,
    output logic                               tpl_last,
    output logic                               tpl_err,
    output gq_parse_t                          tpl_parse,
    input  logic                               inj_valid,
    output logic                               inj_ready,
    input  logic           [       DATA_W-1:0] inj_data,
    input  logic           [       KEEP_W-1:0] inj_keep,
    input  logic                               inj_last,
    input  gq_inj_desc_t                       inj_desc,
    output logic                               evt_valid,
    output gq_event_t                          evt_event_rec,
    output logic           [        CNT_N-1:0] evt_count
);
  gq_cfg_if cfg_bus ();
  gq_time_if time_bus ();
  gq_mreq_if mreq_bus ();
  gq_tpl_if tpl_bus ();
  gq_inj_if inj_bus ();
  gq_evt_if evt_bus ();

  assign cfg_bus.cfg    = cfg;

  assign time_bus.tod   = time_tod;
  assign time_bus.valid = time_valid;
  assign time_bus.epoch = time_epoch;
  assign time_bus.freq  = time_freq;

  assign mreq_valid     = mreq_bus.valid;
  assign mreq_req       = mreq_bus.req;

  assign tpl_valid      = tpl_bus.valid;
  assign tpl_data       = tpl_bus.data;
  assign tpl_keep       = tpl_bus.keep;
  assign tpl_last       = tpl_bus.last;
  assign tpl_err        = tpl_bus.err;
  assign tpl_parse      = tpl_bus.parse;

  assign inj_bus.valid  = inj_valid;
  assign inj_ready      = inj_bus.ready;
  assign inj_bus.data   = inj_data;
  assign inj_bus.keep   = inj_keep;
  assign inj_bus.last   = inj_last;
  assign inj_bus.desc   = inj_desc;

  assign evt_valid      = evt_bus.valid;
  assign evt_event_rec  = evt_bus.event_rec;
  assign evt_count      = evt_bus.count;

  gq_tx u_tx (
      .clk          (clk),
      .rst_n        (rst_n),
      .tx_in_tvalid (tx_in_tvalid),
      .tx_in_tready (tx_in_tready),
      .tx_in_tdata  (tx_in_tdata),
      .tx_in_tkeep  (tx_in_tkeep),
      .tx_in_tlast  (tx_in_tlast),
      .tx_in_tuser  (tx_in_tuser),
      .tx_out_tvalid(tx_out_tvalid),
      .tx_out_tready(tx_out_tready),
      .tx_out_tdata (tx_out_tdata),
      .tx_out_tkeep (tx_out_tkeep),
      .tx_out_tlast (tx_out_tlast),
      .tx_out_tuser (tx_out_tuser),
      .tx_ts_lane   (tx_ts_lane),
      .tx_ts_pcs    (tx_ts_pcs),
      .cfg          (cfg_bus.unit),
      .time_in      (time_bus.user),
      .mreq         (mreq_bus.src),
      .tpl          (tpl_bus.tx),
      .inj          (inj_bus.tx),
      .evt          (evt_bus.src)
  );
endmodule
