// Registers, event queue and counters

module gq_regs
  import gq_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             psel,
    input  logic             penable,
    input  logic             pwrite,
    input  logic [11:0]      paddr,
    input  logic [31:0]      pwdata,
    input  logic [3:0]       pstrb,
    output logic [31:0]      prdata,
    output logic             pready,
    output logic             pslverr,
    gq_cfg_if.regs           cfg,
    gq_tod_cmd_if.src        cmd,
    gq_tod_status_if.user    tod_status,
    gq_time_if.user          time_in,
    gq_servo_state_if.regs   servo_state,
    gq_evt_if.regs           tod_evt,
    gq_evt_if.regs           rx_evt,
    gq_evt_if.regs           tx_evt,
    gq_evt_if.regs           match_evt,
    gq_evt_if.regs           fup_evt,
    gq_evt_if.regs           servo_evt,
    output logic             irq
);

  // Not built yet
  assign prdata = '0;
  assign pready = 1'b0;
  assign pslverr = 1'b0;
  assign cfg.cfg = '0;
  assign cmd.cmd = '0;
  assign irq = 1'b0;

endmodule
