// Registers and event queue layout block
module gq_regs_blk
  import gq_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              psel,
    input  logic                              penable,
    input  logic                              pwrite,
    input  logic        [               11:0] paddr,
    input  logic        [               31:0] pwdata,
    input  logic        [                3:0] pstrb,
    output logic        [               31:0] prdata,
    output logic                              pready,
    output logic                              pslverr,
    output gq_cfg_t                           cfg,
    output gq_tod_cmd_t                       cmd,
    input  logic                              tod_status_driving,
    input  logic                              tod_status_slew_active,
    input  logic                              tod_status_handover_err,
    input  logic                              tod_status_echo_mismatch,
    input  logic                              tod_status_time_lost,
    input  logic                              tod_status_step_done,
    input  logic        [        EPOCH_W-1:0] tod_status_step_epoch,
    input  gq_tod_t                           time_tod,
    input  logic                              time_valid,
    input  logic        [        EPOCH_W-1:0] time_epoch,
    input  logic        [         INCR_W-1:0] time_freq,
    input  logic        [SERVO_STATES*32-1:0] servo_state,
    input  logic                              tod_evt_valid,
    input  gq_event_t                         tod_evt_event_rec,
    input  logic        [          CNT_N-1:0] tod_evt_count,
    input  logic                              rx_evt_valid,
    input  gq_event_t                         rx_evt_event_rec,
    input  logic        [          CNT_N-1:0] rx_evt_count,
    input  logic                              tx_evt_valid,
    input  gq_event_t                         tx_evt_event_rec,
    input  logic        [          CNT_N-1:0] tx_evt_count,
    input  logic                              match_evt_valid,
    input  gq_event_t                         match_evt_event_rec,
    input  logic        [          CNT_N-1:0] match_evt_count,
    input  logic                              fup_evt_valid,
    input  gq_event_t                         fup_evt_event_rec,
    input  logic        [          CNT_N-1:0] fup_evt_count,
    input  logic                              servo_evt_valid,
    input  gq_event_t                         servo_evt_event_rec,
    input  logic        [          CNT_N-1:0] servo_evt_count,
    output logic                              irq
);
  gq_cfg_if cfg_bus ();
  gq_tod_cmd_if cmd_bus ();
  gq_tod_status_if tod_status_bus ();
  gq_time_if time_bus ();
  gq_servo_state_if servo_state_bus ();
  gq_evt_if tod_evt_bus ();
  gq_evt_if rx_evt_bus ();
  gq_evt_if tx_evt_bus ();
  gq_evt_if match_evt_bus ();
  gq_evt_if fup_evt_bus ();
  gq_evt_if servo_evt_bus ();

  assign cfg                          = cfg_bus.cfg;
  assign cmd                          = cmd_bus.cmd;

  assign tod_status_bus.driving       = tod_status_driving;
  assign tod_status_bus.slew_active   = tod_status_slew_active;
  assign tod_status_bus.handover_err  = tod_status_handover_err;
  assign tod_status_bus.echo_mismatch = tod_status_echo_mismatch;
  assign tod_status_bus.time_lost     = tod_status_time_lost;
  assign tod_status_bus.step_done     = tod_status_step_done;
  assign tod_status_bus.step_epoch    = tod_status_step_epoch;

  assign time_bus.tod                 = time_tod;
  assign time_bus.valid               = time_valid;
  assign time_bus.epoch               = time_epoch;
  assign time_bus.freq                = time_freq;

  assign servo_state_bus.state        = servo_state;

  assign tod_evt_bus.valid            = tod_evt_valid;
  assign tod_evt_bus.event_rec        = tod_evt_event_rec;
  assign tod_evt_bus.count            = tod_evt_count;

  assign rx_evt_bus.valid             = rx_evt_valid;
  assign rx_evt_bus.event_rec         = rx_evt_event_rec;
  assign rx_evt_bus.count             = rx_evt_count;

  assign tx_evt_bus.valid             = tx_evt_valid;
  assign tx_evt_bus.event_rec         = tx_evt_event_rec;
  assign tx_evt_bus.count             = tx_evt_count;

  assign match_evt_bus.valid          = match_evt_valid;
  assign match_evt_bus.event_rec      = match_evt_event_rec;
  assign match_evt_bus.count          = match_evt_count;

  assign fup_evt_bus.valid            = fup_evt_valid;
  assign fup_evt_bus.event_rec        = fup_evt_event_rec;
  assign fup_evt_bus.count            = fup_evt_count;

  assign servo_evt_bus.valid          = servo_evt_valid;
  assign servo_evt_bus.event_rec      = servo_evt_event_rec;
  assign servo_evt_bus.count          = servo_evt_count;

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
      .cmd        (cmd_bus.src),
      .tod_status (tod_status_bus.user),
      .time_in    (time_bus.user),
      .servo_state(servo_state_bus.regs),
      .tod_evt    (tod_evt_bus.regs),
      .rx_evt     (rx_evt_bus.regs),
      .tx_evt     (tx_evt_bus.regs),
      .match_evt  (match_evt_bus.regs),
      .fup_evt    (fup_evt_bus.regs),
      .servo_evt  (servo_evt_bus.regs),
      .irq        (irq)
  );
endmodule
