// Follow-up and response engine

module gq_fup
  import gq_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    gq_cfg_if.unit   cfg,
    gq_tpl_if.engine tpl,
    gq_mreq_if.src   mreq,
    gq_job_if.engine job,
    gq_inj_if.engine inj,
    gq_evt_if.src    evt
);

  // Not built yet
  assign mreq.valid = 1'b0;
  assign mreq.req = '0;
  assign inj.valid = 1'b0;
  assign inj.data = '0;
  assign inj.keep = '0;
  assign inj.last = 1'b0;
  assign inj.desc = '0;
  assign evt.valid = 1'b0;
  assign evt.event_rec = '0;
  assign evt.count = '0;

endmodule
