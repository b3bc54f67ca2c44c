// Single-port harness

`timescale 1ns / 1ps

module gq_tb_single;
  import gq_pkg::*;

  logic clk = 1'b0;

  // Clock of 1.667 ns; timestamps are modelled from cycle counts, not from this period
  always #0.8335 clk = ~clk;

  gq_apb_vif apb (.clk(clk));
  gq_axis_vif #(.USER_W(RX_IN_USER_W)) rx_in (.clk(clk));
  gq_axis_vif #(.USER_W(RX_OUT_USER_W)) rx_out (.clk(clk));
  gq_axis_vif #(.USER_W(TX_IN_USER_W)) tx_in (.clk(clk));
  gq_axis_vif #(.USER_W(TX_OUT_USER_W)) tx_out (.clk(clk));
  gq_port_vif port (.clk(clk));

  gq_tbus_t chip_flops[TBUS_CHIP_FLOPS];

  // Start the chip flops empty. Random initial state would otherwise put words that no
  // instance sent on tbus_in after a power-up reset shorter than TBUS_CHIP_FLOPS edges.
  initial foreach (chip_flops[stage]) chip_flops[stage] = '0;

  // Loop the bus back through the chip flops
  always_ff @(posedge clk) begin
    chip_flops[0] <= port.tbus_out.valid ? port.tbus_out : '0;
    for (int stage = 1; stage < TBUS_CHIP_FLOPS; stage++) chip_flops[stage] <= chip_flops[stage-1];
  end

  assign port.tbus_in = chip_flops[TBUS_CHIP_FLOPS-1];

  gq_ptp_top u_dut (
      .clk           (clk),
      .rst_n         (port.rst_n),
      .rx_in_tvalid  (rx_in.tvalid),
      .rx_in_tready  (rx_in.tready),
      .rx_in_tdata   (rx_in.tdata),
      .rx_in_tkeep   (rx_in.tkeep),
      .rx_in_tlast   (rx_in.tlast),
      .rx_in_tuser   (rx_in.tuser),
      .rx_out_tvalid (rx_out.tvalid),
      .rx_out_tready (rx_out.tready),
      .rx_out_tdata  (rx_out.tdata),
      .rx_out_tkeep  (rx_out.tkeep),
      .rx_out_tlast  (rx_out.tlast),
      .rx_out_tuser  (rx_out.tuser),
      .tx_in_tvalid  (tx_in.tvalid),
      .tx_in_tready  (tx_in.tready),
      .tx_in_tdata   (tx_in.tdata),
      .tx_in_tkeep   (tx_in.tkeep),
      .tx_in_tlast   (tx_in.tlast),
      .tx_in_tuser   (tx_in.tuser),
      .tx_out_tvalid (tx_out.tvalid),
      .tx_out_tready (tx_out.tready),
      .tx_out_tdata  (tx_out.tdata),
      .tx_out_tkeep  (tx_out.tkeep),
      .tx_out_tlast  (tx_out.tlast),
      .tx_out_tuser  (tx_out.tuser),
      .tx_ts_lane    (port.tx_ts_lane),
      .tx_ts_pcs     (port.tx_ts_pcs),
      .tbus_in_valid (port.tbus_in.valid),
      .tbus_in_incr  (port.tbus_in.incr),
      .tbus_in_freq  (port.tbus_in.freq),
      .tbus_in_load  (port.tbus_in.load),
      .tbus_in_epoch (port.tbus_in.epoch),
      .tbus_in_tod   (port.tbus_in.tod),
      .tbus_out_valid(port.tbus_out.valid),
      .tbus_out_incr (port.tbus_out.incr),
      .tbus_out_freq (port.tbus_out.freq),
      .tbus_out_load (port.tbus_out.load),
      .tbus_out_epoch(port.tbus_out.epoch),
      .tbus_out_tod  (port.tbus_out.tod),
      .tod_valid     (port.tod_valid),
      .tod_epoch     (port.tod_epoch),
      .tod_sec       (port.tod_sec),
      .tod_ns        (port.tod_ns),
      .tod_frac      (port.tod_frac),
      .psel          (apb.psel),
      .penable       (apb.penable),
      .pwrite        (apb.pwrite),
      .paddr         (apb.paddr),
      .pwdata        (apb.pwdata),
      .pstrb         (apb.pstrb),
      .prdata        (apb.prdata),
      .pready        (apb.pready),
      .pslverr       (apb.pslverr),
      .pps_in        (port.pps_in),
      .pps_out       (port.pps_out),
      .irq           (port.irq)
  );

  // Run the test named by +TEST
  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "";
    if (gq_top_tests::has(test)) gq_top_tests::run(test, apb, rx_in, rx_out, tx_in, tx_out, port);
    else if (gq_frame_top_tests::has(test))
      gq_frame_top_tests::run(test, apb, rx_in, rx_out, tx_in, tx_out, port);
    else if (gq_servo_top_tests::has(test))
      gq_servo_top_tests::run(test, apb, rx_in, rx_out, tx_in, tx_out, port);
    else if (gq_regs_top_tests::has(test))
      gq_regs_top_tests::run(test, apb, rx_in, rx_out, tx_in, tx_out, port);
    else if (test.substr(0, 3) == "frm_")
      gq_frame_tests::run(test, apb, rx_in, rx_out, tx_in, tx_out, port);
    else if (test.substr(0, 3) == "acc_" || test.substr(0, 4) == "lock_")
      gq_lock_tests::run(test, apb, rx_in, rx_out, tx_in, tx_out, port);
    else gq_time_tests::run(test, apb, rx_in, rx_out, tx_in, tx_out, port);
  end

endmodule
