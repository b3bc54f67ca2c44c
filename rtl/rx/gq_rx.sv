// Ingress parser and capture

module gq_rx
  import gq_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     rx_in_tvalid,
    output logic                     rx_in_tready,
    input  logic [DATA_W-1:0]        rx_in_tdata,
    input  logic [KEEP_W-1:0]        rx_in_tkeep,
    input  logic                     rx_in_tlast,
    input  gq_rx_in_user_t           rx_in_tuser,
    output logic                     rx_out_tvalid,
    input  logic                     rx_out_tready,
    output logic [DATA_W-1:0]        rx_out_tdata,
    output logic [KEEP_W-1:0]        rx_out_tkeep,
    output logic                     rx_out_tlast,
    output logic [RX_OUT_USER_W-1:0] rx_out_tuser,
    gq_cfg_if.unit                   cfg,
    gq_time_if.user                  time_in,
    gq_mreq_if.src                   mreq,
    gq_evt_if.src                    evt
);

  // Not built yet
  assign rx_in_tready = 1'b0;
  assign rx_out_tvalid = 1'b0;
  assign rx_out_tdata = '0;
  assign rx_out_tkeep = '0;
  assign rx_out_tlast = 1'b0;
  assign rx_out_tuser = '0;
  assign mreq.valid = 1'b0;
  assign mreq.req = '0;
  assign evt.valid = 1'b0;
  assign evt.event_rec = '0;
  assign evt.count = '0;

endmodule
