// Match store request from one source
interface gq_mreq_if;
  import gq_pkg::*;

  logic     valid;
  gq_mreq_t req;

  modport src(output valid, output req);
  modport store(input valid, input req);
endinterface
