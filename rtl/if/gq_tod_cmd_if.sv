// Time commands into the time counter
interface gq_tod_cmd_if;
  import gq_pkg::*;

  gq_tod_cmd_t cmd;

  modport src(output cmd);
  modport tod(input cmd);
endinterface
