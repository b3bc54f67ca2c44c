// Local time distribution
interface gq_time_if;
  import gq_pkg::*;

  gq_tod_t               tod;
  logic                  valid;
  logic    [EPOCH_W-1:0] epoch;
  logic    [ INCR_W-1:0] freq;

  modport tod_src(output tod, output valid, output epoch, output freq);
  modport user(input tod, input valid, input epoch, input freq);
endinterface
