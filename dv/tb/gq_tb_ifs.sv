// Testbench interfaces

interface gq_apb_vif (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  clocking cb @(posedge clk);
    default input #1step output #0;
    output psel, penable, pwrite, paddr, pwdata, pstrb;
    input prdata, pready, pslverr;
  endclocking
endinterface

interface gq_axis_vif #(
    parameter int unsigned USER_W = 1
) (
    input logic clk
);
  logic              tvalid;
  logic              tready;
  logic [255:0]      tdata;
  logic [31:0]       tkeep;
  logic              tlast;
  logic [USER_W-1:0] tuser;

  clocking cb @(posedge clk);
    default input #1step output #0;
    inout tvalid, tready, tdata, tkeep, tlast, tuser;
  endclocking
endinterface

interface gq_port_vif (
    input logic clk
);
  import gq_pkg::*;

  logic               rst_n;
  logic [LANE_W-1:0]  tx_ts_lane;
  logic [PCS_W-1:0]   tx_ts_pcs;
  gq_tbus_t           tbus_in;
  gq_tbus_t           tbus_out;
  logic               tod_valid;
  logic [EPOCH_W-1:0] tod_epoch;
  logic [47:0]        tod_sec;
  logic [29:0]        tod_ns;
  logic [31:0]        tod_frac;
  logic               pps_in;
  logic               pps_out;
  logic               irq;

  clocking cb @(posedge clk);
    default input #1step output #0;
    output rst_n, tx_ts_lane, tx_ts_pcs, pps_in;
    input tbus_in, tbus_out, tod_valid, tod_epoch, tod_sec, tod_ns, tod_frac, pps_out, irq;
  endclocking
endinterface
