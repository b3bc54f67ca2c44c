// Port configuration
interface gq_cfg_if;
  import gq_pkg::*;

  gq_cfg_t cfg;

  modport regs(output cfg);
  modport unit(input cfg);
endinterface
