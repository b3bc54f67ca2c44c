// Event records and counter increments from one unit
interface gq_evt_if;
  import gq_pkg::*;

  logic                  valid;
  gq_event_t             event_rec;
  logic      [CNT_N-1:0] count;

  modport src(output valid, output event_rec, output count);
  modport regs(input valid, input event_rec, input count);
endinterface
