// Filled frames from the engine into the egress merge
interface gq_inj_if;
  import gq_pkg::*;

  logic                      valid;
  logic                      ready;
  logic         [DATA_W-1:0] data;
  logic         [KEEP_W-1:0] keep;
  logic                      last;
  gq_inj_desc_t              desc;

  modport engine(output valid, input ready, output data, output keep, output last, output desc);
  modport tx(input valid, output ready, input data, input keep, input last, input desc);
endinterface
