// Match store layout block
module gq_match_blk
  import gq_pkg::*;
#(
    parameter int unsigned ENTRIES    = STORE_ENTRIES,
    parameter int unsigned DATA_WORDS = ENTRIES
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  gq_cfg_t               cfg,
    input  logic                  rx_req_valid,
    input  gq_mreq_t              rx_req_req,
    input  logic                  tx_req_valid,
    input  gq_mreq_t              tx_req_req,
    input  logic                  fup_req_valid,
    input  gq_mreq_t              fup_req_req,
    output logic                  job_valid,
    output gq_job_t               job_job,
    output logic                  meas_valid,
    output gq_meas_t              meas_meas,
    output logic                  evt_valid,
    output gq_event_t             evt_event_rec,
    output logic      [CNT_N-1:0] evt_count
);
  gq_cfg_if cfg_bus ();
  gq_mreq_if rx_req_bus ();
  gq_mreq_if tx_req_bus ();
  gq_mreq_if fup_req_bus ();
  gq_job_if job_bus ();
  gq_meas_if meas_bus ();
  gq_evt_if evt_bus ();

  assign cfg_bus.cfg       = cfg;

  assign rx_req_bus.valid  = rx_req_valid;
  assign rx_req_bus.req    = rx_req_req;
  assign tx_req_bus.valid  = tx_req_valid;
  assign tx_req_bus.req    = tx_req_req;
  assign fup_req_bus.valid = fup_req_valid;
  assign fup_req_bus.req   = fup_req_req;

  assign job_valid         = job_bus.valid;
  assign job_job           = job_bus.job;
  assign meas_valid        = meas_bus.valid;
  assign meas_meas         = meas_bus.meas;

  assign evt_valid         = evt_bus.valid;
  assign evt_event_rec     = evt_bus.event_rec;
  assign evt_count         = evt_bus.count;

  gq_match #(
      .ENTRIES   (ENTRIES),
      .DATA_WORDS(DATA_WORDS)
  ) u_match (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg_bus.unit),
      .rx_req (rx_req_bus.store),
      .tx_req (tx_req_bus.store),
      .fup_req(fup_req_bus.store),
      .job    (job_bus.store),
      .meas   (meas_bus.store),
      .evt    (evt_bus.src)
  );
endmodule
