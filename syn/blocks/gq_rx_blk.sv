// Ingress path layout block
module gq_rx_blk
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
    input  gq_cfg_t                            cfg,
    input  gq_tod_t                            time_tod,
    input  logic                               time_valid,
    input  logic           [      EPOCH_W-1:0] time_epoch,
    input  logic           [       INCR_W-1:0] time_freq,
    output logic                               mreq_valid,
    output gq_mreq_t                           mreq_req,
    output logic                               evt_valid,
    output gq_event_t                          evt_event_rec,
    output logic           [        CNT_N-1:0] evt_count
);
  gq_cfg_if cfg_bus ();
  gq_time_if time_bus ();
  gq_mreq_if mreq_bus ();
  gq_evt_if evt_bus ();

  assign cfg_bus.cfg    = cfg;

  assign time_bus.tod   = time_tod;
  assign time_bus.valid = time_valid;
  assign time_bus.epoch = time_epoch;
  assign time_bus.freq  = time_freq;

  assign mreq_valid     = mreq_bus.valid;
  assign mreq_req       = mreq_bus.req;

  assign evt_valid      = evt_bus.valid;
  assign evt_event_rec  = evt_bus.event_rec;
  assign evt_count      = evt_bus.count;

  gq_rx u_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .rx_in_tvalid (rx_in_tvalid),
      .rx_in_tready (rx_in_tready),
      .rx_in_tdata  (rx_in_tdata),
      .rx_in_tkeep  (rx_in_tkeep),
      .rx_in_tlast  (rx_in_tlast),
      .rx_in_tuser  (rx_in_tuser),
      .rx_out_tvalid(rx_out_tvalid),
      .rx_out_tready(rx_out_tready),
      .rx_out_tdata (rx_out_tdata),
      .rx_out_tkeep (rx_out_tkeep),
      .rx_out_tlast (rx_out_tlast),
      .rx_out_tuser (rx_out_tuser),
      .cfg          (cfg_bus.unit),
      .time_in      (time_bus.user),
      .mreq         (mreq_bus.src),
      .evt          (evt_bus.src)
  );
endmodule
