// Template job from the match store
interface gq_job_if;
  import gq_pkg::*;

  logic    valid;
  gq_job_t job;

  modport store(output valid, output job);
  modport engine(input valid, input job);
endinterface
