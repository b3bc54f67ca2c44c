// Match store

module gq_match
  import gq_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    gq_cfg_if.unit   cfg,
    gq_mreq_if.store rx_req,
    gq_mreq_if.store tx_req,
    gq_mreq_if.store fup_req,
    gq_job_if.store  job,
    gq_meas_if.store meas,
    gq_evt_if.src    evt
);

  // Not built yet
  assign job.valid = 1'b0;
  assign job.job = '0;
  assign meas.valid = 1'b0;
  assign meas.meas = '0;
  assign evt.valid = 1'b0;
  assign evt.event_rec = '0;
  assign evt.count = '0;

endmodule
