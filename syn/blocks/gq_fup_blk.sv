// Follow-up engine layout block
module gq_fup_blk
  import gq_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  gq_cfg_t                   cfg,
    input  logic                      tpl_valid,
    input  logic         [DATA_W-1:0] tpl_data,
    input  logic         [KEEP_W-1:0] tpl_keep,
    input  logic                      tpl_last,
    input  logic                      tpl_err,
    input  gq_parse_t                 tpl_parse,
    output logic                      mreq_valid,
    output gq_mreq_t                  mreq_req,
    input  logic                      job_valid,
    input  gq_job_t                   job_job,
    output logic                      inj_valid,
    input  logic                      inj_ready,
    output logic         [DATA_W-1:0] inj_data,
    output logic         [KEEP_W-1:0] inj_keep,
    output logic                      inj_last,
    output gq_inj_desc_t              inj_desc,
    output logic                      evt_valid,
    output gq_event_t                 evt_event_rec,
    output logic         [ CNT_N-1:0] evt_count
);
  gq_cfg_if cfg_bus ();
  gq_tpl_if tpl_bus ();
  gq_mreq_if mreq_bus ();
  gq_job_if job_bus ();
  gq_inj_if inj_bus ();
  gq_evt_if evt_bus ();

  assign cfg_bus.cfg   = cfg;

  assign tpl_bus.valid = tpl_valid;
  assign tpl_bus.data  = tpl_data;
  assign tpl_bus.keep  = tpl_keep;
  assign tpl_bus.last  = tpl_last;
  assign tpl_bus.err   = tpl_err;
  assign tpl_bus.parse = tpl_parse;

  assign mreq_valid    = mreq_bus.valid;
  assign mreq_req      = mreq_bus.req;

  assign job_bus.valid = job_valid;
  assign job_bus.job   = job_job;

  assign inj_valid     = inj_bus.valid;
  assign inj_bus.ready = inj_ready;
  assign inj_data      = inj_bus.data;
  assign inj_keep      = inj_bus.keep;
  assign inj_last      = inj_bus.last;
  assign inj_desc      = inj_bus.desc;

  assign evt_valid     = evt_bus.valid;
  assign evt_event_rec = evt_bus.event_rec;
  assign evt_count     = evt_bus.count;

  gq_fup u_fup (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_bus.unit),
      .tpl  (tpl_bus.engine),
      .mreq (mreq_bus.src),
      .job  (job_bus.engine),
      .inj  (inj_bus.engine),
      .evt  (evt_bus.src)
  );
endmodule
