// Servo measurement from the match store
interface gq_meas_if;
  import gq_pkg::*;

  logic     valid;
  gq_meas_t meas;

  modport store(output valid, output meas);
  modport servo(input valid, input meas);
endinterface
