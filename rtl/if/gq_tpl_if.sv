// Template beats from the egress path into the template buffer
interface gq_tpl_if;
  import gq_pkg::*;

  logic                   valid;
  logic      [DATA_W-1:0] data;
  logic      [KEEP_W-1:0] keep;
  logic                   last;
  logic                   err;
  gq_parse_t              parse;

  modport tx(output valid, output data, output keep, output last, output err, output parse);
  modport engine(input valid, input data, input keep, input last, input err, input parse);
endinterface
