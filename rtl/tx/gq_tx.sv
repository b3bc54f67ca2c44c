// Egress capture and rewrite

module gq_tx
  import gq_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     tx_in_tvalid,
    output logic                     tx_in_tready,
    input  logic [DATA_W-1:0]        tx_in_tdata,
    input  logic [KEEP_W-1:0]        tx_in_tkeep,
    input  logic                     tx_in_tlast,
    input  gq_tx_in_user_t           tx_in_tuser,
    output logic                     tx_out_tvalid,
    input  logic                     tx_out_tready,
    output logic [DATA_W-1:0]        tx_out_tdata,
    output logic [KEEP_W-1:0]        tx_out_tkeep,
    output logic                     tx_out_tlast,
    output logic [TX_OUT_USER_W-1:0] tx_out_tuser,
    input  logic [LANE_W-1:0]        tx_ts_lane,
    input  logic [PCS_W-1:0]         tx_ts_pcs,
    gq_cfg_if.unit                   cfg,
    gq_time_if.user                  time_in,
    gq_mreq_if.src                   mreq,
    gq_tpl_if.tx                     tpl,
    gq_inj_if.tx                     inj,
    gq_evt_if.src                    evt
);

  // Not built yet
  assign tx_in_tready = 1'b0;
  assign tx_out_tvalid = 1'b0;
  assign tx_out_tdata = '0;
  assign tx_out_tkeep = '0;
  assign tx_out_tlast = 1'b0;
  assign tx_out_tuser = '0;
  assign mreq.valid = 1'b0;
  assign mreq.req = '0;
  assign tpl.valid = 1'b0;
  assign tpl.data = '0;
  assign tpl.keep = '0;
  assign tpl.last = 1'b0;
  assign tpl.err = 1'b0;
  assign tpl.parse = '0;
  assign inj.ready = 1'b0;
  assign evt.valid = 1'b0;
  assign evt.event_rec = '0;
  assign evt.count = '0;

endmodule
