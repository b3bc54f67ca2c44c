// Grassquit-PTP port core

module gq_ptp_top
  import gq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ingress from the MAC
    input  logic                    rx_in_tvalid,
    output logic                    rx_in_tready,
    input  logic [      DATA_W-1:0] rx_in_tdata,
    input  logic [      KEEP_W-1:0] rx_in_tkeep,
    input  logic                    rx_in_tlast,
    input  logic [RX_IN_USER_W-1:0] rx_in_tuser,

    // Ingress to the switch
    output logic                     rx_out_tvalid,
    input  logic                     rx_out_tready,
    output logic [       DATA_W-1:0] rx_out_tdata,
    output logic [       KEEP_W-1:0] rx_out_tkeep,
    output logic                     rx_out_tlast,
    output logic [RX_OUT_USER_W-1:0] rx_out_tuser,

    // Egress from the switch
    input  logic                    tx_in_tvalid,
    output logic                    tx_in_tready,
    input  logic [      DATA_W-1:0] tx_in_tdata,
    input  logic [      KEEP_W-1:0] tx_in_tkeep,
    input  logic                    tx_in_tlast,
    input  logic [TX_IN_USER_W-1:0] tx_in_tuser,

    // Egress to the MAC
    output logic                     tx_out_tvalid,
    input  logic                     tx_out_tready,
    output logic [       DATA_W-1:0] tx_out_tdata,
    output logic [       KEEP_W-1:0] tx_out_tkeep,
    output logic                     tx_out_tlast,
    output logic [TX_OUT_USER_W-1:0] tx_out_tuser,

    // MAC transmit timing
    input logic [LANE_W-1:0] tx_ts_lane,
    input logic [ PCS_W-1:0] tx_ts_pcs,

    // Chip time bus in
    input logic               tbus_in_valid,
    input logic [ INCR_W-1:0] tbus_in_incr,
    input logic [ INCR_W-1:0] tbus_in_freq,
    input logic               tbus_in_load,
    input logic [EPOCH_W-1:0] tbus_in_epoch,
    input logic [  TOD_W-1:0] tbus_in_tod,

    // Chip time bus drive
    output logic               tbus_out_valid,
    output logic [ INCR_W-1:0] tbus_out_incr,
    output logic [ INCR_W-1:0] tbus_out_freq,
    output logic               tbus_out_load,
    output logic [EPOCH_W-1:0] tbus_out_epoch,
    output logic [  TOD_W-1:0] tbus_out_tod,

    // Local time of day
    output logic                  tod_valid,
    output logic [   EPOCH_W-1:0] tod_epoch,
    output logic [     SEC_W-1:0] tod_sec,
    output logic [      NS_W-1:0] tod_ns,
    output logic [FRAC_VIS_W-1:0] tod_frac,

    // APB4
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    // 1PPS and interrupt
    input  logic pps_in,
    output logic pps_out,
    output logic irq
);

  // Unit connections
  gq_cfg_if cfg_bus ();
  gq_time_if local_time ();
  gq_tod_cmd_if sw_cmd ();
  gq_tod_cmd_if servo_cmd ();
  gq_tod_status_if tod_status ();
  gq_mreq_if rx_req ();
  gq_mreq_if tx_req ();
  gq_mreq_if fup_req ();
  gq_job_if fup_job ();
  gq_meas_if servo_meas ();
  gq_tpl_if tpl_beats ();
  gq_inj_if inj_frames ();
  gq_servo_state_if servo_state ();
  gq_evt_if tod_evt ();
  gq_evt_if rx_evt ();
  gq_evt_if tx_evt ();
  gq_evt_if match_evt ();
  gq_evt_if fup_evt ();
  gq_evt_if servo_evt ();

  gq_tbus_t tbus_in;
  gq_tbus_t tbus_out;

  // Pack and unpack the time bus
  always_comb begin
    tbus_in.valid = tbus_in_valid;
    tbus_in.incr  = tbus_in_incr;
    tbus_in.freq  = tbus_in_freq;
    tbus_in.load  = tbus_in_load;
    tbus_in.epoch = tbus_in_epoch;
    tbus_in.tod   = gq_tod_t'(tbus_in_tod);
  end

  assign tbus_out_valid = tbus_out.valid;
  assign tbus_out_incr  = tbus_out.incr;
  assign tbus_out_freq  = tbus_out.freq;
  assign tbus_out_load  = tbus_out.load;
  assign tbus_out_epoch = tbus_out.epoch;
  assign tbus_out_tod   = tbus_out.tod;

  // Local time output
  assign tod_valid = local_time.valid;
  assign tod_epoch = local_time.epoch;
  assign tod_sec   = local_time.tod.sec;
  assign tod_ns    = local_time.tod.ns;
  assign tod_frac  = local_time.tod.frac[FRAC_W-1:GUARD_W];

  gq_tod u_tod (
      .clk      (clk),
      .rst_n    (rst_n),
      .tbus_in  (tbus_in),
      .tbus_out (tbus_out),
      .cfg      (cfg_bus.unit),
      .sw_cmd   (sw_cmd.tod),
      .servo_cmd(servo_cmd.tod),
      .time_out (local_time.tod_src),
      .status   (tod_status.tod),
      .evt      (tod_evt.src),
      .pps_in   (pps_in),
      .pps_out  (pps_out)
  );

  gq_rx u_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .rx_in_tvalid (rx_in_tvalid),
      .rx_in_tready (rx_in_tready),
      .rx_in_tdata  (rx_in_tdata),
      .rx_in_tkeep  (rx_in_tkeep),
      .rx_in_tlast  (rx_in_tlast),
      .rx_in_tuser  (gq_rx_in_user_t'(rx_in_tuser)),
      .rx_out_tvalid(rx_out_tvalid),
      .rx_out_tready(rx_out_tready),
      .rx_out_tdata (rx_out_tdata),
      .rx_out_tkeep (rx_out_tkeep),
      .rx_out_tlast (rx_out_tlast),
      .rx_out_tuser (rx_out_tuser),
      .cfg          (cfg_bus.unit),
      .time_in      (local_time.user),
      .mreq         (rx_req.src),
      .evt          (rx_evt.src)
  );

  gq_tx u_tx (
      .clk          (clk),
      .rst_n        (rst_n),
      .tx_in_tvalid (tx_in_tvalid),
      .tx_in_tready (tx_in_tready),
      .tx_in_tdata  (tx_in_tdata),
      .tx_in_tkeep  (tx_in_tkeep),
      .tx_in_tlast  (tx_in_tlast),
      .tx_in_tuser  (gq_tx_in_user_t'(tx_in_tuser)),
      .tx_out_tvalid(tx_out_tvalid),
      .tx_out_tready(tx_out_tready),
      .tx_out_tdata (tx_out_tdata),
      .tx_out_tkeep (tx_out_tkeep),
      .tx_out_tlast (tx_out_tlast),
      .tx_out_tuser (tx_out_tuser),
      .tx_ts_lane   (tx_ts_lane),
      .tx_ts_pcs    (tx_ts_pcs),
      .cfg          (cfg_bus.unit),
      .time_in      (local_time.user),
      .mreq         (tx_req.src),
      .tpl          (tpl_beats.tx),
      .inj          (inj_frames.tx),
      .evt          (tx_evt.src)
  );

  gq_match u_match (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg_bus.unit),
      .rx_req (rx_req.store),
      .tx_req (tx_req.store),
      .fup_req(fup_req.store),
      .job    (fup_job.store),
      .meas   (servo_meas.store),
      .evt    (match_evt.src)
  );

  gq_fup u_fup (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_bus.unit),
      .tpl  (tpl_beats.engine),
      .mreq (fup_req.src),
      .job  (fup_job.engine),
      .inj  (inj_frames.engine),
      .evt  (fup_evt.src)
  );

  gq_servo u_servo (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg_bus.unit),
      .time_in   (local_time.user),
      .meas      (servo_meas.servo),
      .tod_status(tod_status.user),
      .cmd       (servo_cmd.src),
      .state     (servo_state.servo),
      .evt       (servo_evt.src)
  );

  gq_regs u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .cfg        (cfg_bus.regs),
      .cmd        (sw_cmd.src),
      .tod_status (tod_status.user),
      .time_in    (local_time.user),
      .servo_state(servo_state.regs),
      .tod_evt    (tod_evt.regs),
      .rx_evt     (rx_evt.regs),
      .tx_evt     (tx_evt.regs),
      .match_evt  (match_evt.regs),
      .fup_evt    (fup_evt.regs),
      .servo_evt  (servo_evt.regs),
      .irq        (irq)
  );

endmodule
