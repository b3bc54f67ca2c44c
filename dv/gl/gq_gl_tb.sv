// Gate-level smoke test of the synthesized gq_ptp_top

`timescale 1ns / 1ps

module gq_gl_tb;

  localparam DATA_W = 256;
  localparam KEEP_W = 32;
  localparam RX_IN_USER_W = 20;
  localparam RX_OUT_USER_W = 126;
  localparam TX_IN_USER_W = 3;
  localparam INCR_W = 48;
  localparam TOD_W = 118;
  localparam BEATS = 6;
  localparam RESET_CYCLES = 12;
  localparam TIMEOUT = 2000;
  localparam MAX_REPORTS = 8;

  // Register map and fields
  localparam [11:0] REG_ID = 12'h000;
  localparam [11:0] REG_CTRL = 12'h008;
  localparam [11:0] REG_TIME_STATE = 12'h014;
  localparam [11:0] REG_SET_SEC_HI = 12'h080;
  localparam [11:0] REG_SET_SEC_LO = 12'h084;
  localparam [11:0] REG_SET_NS = 12'h088;
  localparam [11:0] REG_SET_FRAC = 12'h08C;
  localparam [11:0] REG_TIME_CMD = 12'h0A8;
  localparam [31:0] GQ_ID = 32'h4751_5054;
  localparam [31:0] CTRL_DRIVE = 32'h0000_0004;
  localparam [31:0] CMD_SET_TIME = 32'h0000_0001;
  localparam [47:0] SET_SEC = 48'h0012_3456_789A;
  localparam [29:0] SET_NS = 30'd500_000_000;

  reg                      clk;
  reg                      rst_n;

  reg                      rx_in_tvalid;
  wire                     rx_in_tready;
  reg  [       DATA_W-1:0] rx_in_tdata;
  reg  [       KEEP_W-1:0] rx_in_tkeep;
  reg                      rx_in_tlast;
  reg  [ RX_IN_USER_W-1:0] rx_in_tuser;
  wire                     rx_out_tvalid;
  reg                      rx_out_tready;
  wire [       DATA_W-1:0] rx_out_tdata;
  wire [       KEEP_W-1:0] rx_out_tkeep;
  wire                     rx_out_tlast;
  wire [RX_OUT_USER_W-1:0] rx_out_tuser;

  reg                      tx_in_tvalid;
  wire                     tx_in_tready;
  reg  [       DATA_W-1:0] tx_in_tdata;
  reg  [       KEEP_W-1:0] tx_in_tkeep;
  reg                      tx_in_tlast;
  reg  [ TX_IN_USER_W-1:0] tx_in_tuser;
  wire                     tx_out_tvalid;
  reg                      tx_out_tready;
  wire [       DATA_W-1:0] tx_out_tdata;
  wire [       KEEP_W-1:0] tx_out_tkeep;
  wire                     tx_out_tlast;
  wire                     tx_out_tuser;
  reg  [              1:0] tx_ts_lane;
  reg  [             15:0] tx_ts_pcs;

  reg                      tbus_in_valid;
  reg  [       INCR_W-1:0] tbus_in_incr;
  reg  [       INCR_W-1:0] tbus_in_freq;
  reg                      tbus_in_load;
  reg  [              3:0] tbus_in_epoch;
  reg  [        TOD_W-1:0] tbus_in_tod;
  wire                     tbus_out_valid;
  wire [       INCR_W-1:0] tbus_out_incr;
  wire [       INCR_W-1:0] tbus_out_freq;
  wire                     tbus_out_load;
  wire [              3:0] tbus_out_epoch;
  wire [        TOD_W-1:0] tbus_out_tod;

  wire                     tod_valid;
  wire [              3:0] tod_epoch;
  wire [             47:0] tod_sec;
  wire [             29:0] tod_ns;
  wire [             31:0] tod_frac;

  reg                      psel;
  reg                      penable;
  reg                      pwrite;
  reg  [             11:0] paddr;
  reg  [             31:0] pwdata;
  reg  [              3:0] pstrb;
  wire [             31:0] prdata;
  wire                     pready;
  wire                     pslverr;

  reg                      pps_in;
  wire                     pps_out;
  wire                     irq;

  gq_ptp_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .rx_in_tvalid  (rx_in_tvalid),
      .rx_in_tready  (rx_in_tready),
      .rx_in_tdata   (rx_in_tdata),
      .rx_in_tkeep   (rx_in_tkeep),
      .rx_in_tlast   (rx_in_tlast),
      .rx_in_tuser   (rx_in_tuser),
      .rx_out_tvalid (rx_out_tvalid),
      .rx_out_tready (rx_out_tready),
      .rx_out_tdata  (rx_out_tdata),
      .rx_out_tkeep  (rx_out_tkeep),
      .rx_out_tlast  (rx_out_tlast),
      .rx_out_tuser  (rx_out_tuser),
      .tx_in_tvalid  (tx_in_tvalid),
      .tx_in_tready  (tx_in_tready),
      .tx_in_tdata   (tx_in_tdata),
      .tx_in_tkeep   (tx_in_tkeep),
      .tx_in_tlast   (tx_in_tlast),
      .tx_in_tuser   (tx_in_tuser),
      .tx_out_tvalid (tx_out_tvalid),
      .tx_out_tready (tx_out_tready),
      .tx_out_tdata  (tx_out_tdata),
      .tx_out_tkeep  (tx_out_tkeep),
      .tx_out_tlast  (tx_out_tlast),
      .tx_out_tuser  (tx_out_tuser),
      .tx_ts_lane    (tx_ts_lane),
      .tx_ts_pcs     (tx_ts_pcs),
      .tbus_in_valid (tbus_in_valid),
      .tbus_in_incr  (tbus_in_incr),
      .tbus_in_freq  (tbus_in_freq),
      .tbus_in_load  (tbus_in_load),
      .tbus_in_epoch (tbus_in_epoch),
      .tbus_in_tod   (tbus_in_tod),
      .tbus_out_valid(tbus_out_valid),
      .tbus_out_incr (tbus_out_incr),
      .tbus_out_freq (tbus_out_freq),
      .tbus_out_load (tbus_out_load),
      .tbus_out_epoch(tbus_out_epoch),
      .tbus_out_tod  (tbus_out_tod),
      .tod_valid     (tod_valid),
      .tod_epoch     (tod_epoch),
      .tod_sec       (tod_sec),
      .tod_ns        (tod_ns),
      .tod_frac      (tod_frac),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .pps_in        (pps_in),
      .pps_out       (pps_out),
      .irq           (irq)
  );

  integer errors;
  integer cycle;

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Loop the bus back through the chip mux and two chip flops
  reg [TOD_W+2*INCR_W+6-1:0] chip_q[0:1];
  wire [TOD_W+2*INCR_W+6-1:0] mux_word = {
    tbus_out_valid,
    tbus_out_incr,
    tbus_out_freq,
    tbus_out_load,
    tbus_out_epoch,
    tbus_out_tod
  } & {(TOD_W + 2 * INCR_W + 6) {tbus_out_valid === 1'b1}};

  // Sample the drive at the falling edge to stay clear of the gate-level flops
  reg [TOD_W+2*INCR_W+6-1:0] drive_sample;

  always @(negedge clk) drive_sample <= mux_word;

  always @(posedge clk) begin
    chip_q[0] <= drive_sample;
    chip_q[1] <= chip_q[0];
  end

  always @(*) begin
    {tbus_in_valid, tbus_in_incr, tbus_in_freq, tbus_in_load, tbus_in_epoch, tbus_in_tod} =
        chip_q[1];
  end

  // Report a failed check
  task fail(input [8*64-1:0] what);
    begin
      errors = errors + 1;
      if (errors <= MAX_REPORTS) $display("FAIL  cycle %0d: %0s", cycle, what);
    end
  endtask

  // Check that one control output is known
  task check_known(input value, input [8*16-1:0] name);
    begin
      if (value === 1'bx || value === 1'bz) begin
        errors = errors + 1;
        if (errors <= MAX_REPORTS)
          $display(
              "FAIL  cycle %0d: %0s is X %0s", cycle, name, rst_n ? "after reset" : "in reset"
          );
      end
    end
  endtask

  // Check that the control outputs are known
  task check_controls_known;
    begin
      check_known(rx_in_tready, "rx_in_tready");
      check_known(tx_in_tready, "tx_in_tready");
      check_known(rx_out_tvalid, "rx_out_tvalid");
      check_known(tx_out_tvalid, "tx_out_tvalid");
      check_known(rx_out_tlast, "rx_out_tlast");
      check_known(tx_out_tlast, "tx_out_tlast");
      check_known(pready, "pready");
      check_known(pslverr, "pslverr");
      check_known(irq, "irq");
      check_known(pps_out, "pps_out");
      check_known(tbus_out_valid, "tbus_out_valid");
      check_known(tod_valid, "tod_valid");
      if (rx_out_tvalid === 1'b1) check_known(^rx_out_tkeep, "rx_out_tkeep");
      if (tx_out_tvalid === 1'b1) check_known(^tx_out_tkeep, "tx_out_tkeep");
    end
  endtask

  // Watch the controls in every cycle after the first reset cycles
  reg watch;
  always @(negedge clk) begin
    if (watch) check_controls_known();
  end

  // APB write and read, inputs change just after the clock edge and outputs
  // are sampled at the falling edge
  task apb_write(input [11:0] addr, input [31:0] data);
    integer wait_cycles;
    begin
      @(posedge clk);
      #1;
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b1;
      paddr = addr;
      pwdata = data;
      pstrb = 4'hF;
      @(posedge clk);
      #1;
      penable = 1'b1;
      @(negedge clk);
      wait_cycles = 0;
      while (pready !== 1'b1 && wait_cycles < 16) begin
        @(negedge clk);
        wait_cycles = wait_cycles + 1;
      end
      if (pready !== 1'b1) fail("APB write without pready");
      if (pslverr !== 1'b0) fail("APB write with pslverr");
      @(posedge clk);
      #1;
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
    end
  endtask

  task apb_read(input [11:0] addr, output [31:0] data);
    integer wait_cycles;
    begin
      @(posedge clk);
      #1;
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = addr;
      @(posedge clk);
      #1;
      penable = 1'b1;
      @(negedge clk);
      wait_cycles = 0;
      while (pready !== 1'b1 && wait_cycles < 16) begin
        @(negedge clk);
        wait_cycles = wait_cycles + 1;
      end
      if (pready !== 1'b1) fail("APB read without pready");
      data = prdata;
      @(posedge clk);
      #1;
      psel = 1'b0;
      penable = 1'b0;
    end
  endtask

  // Frame contents, one non-PTP frame per path (EtherType 0x9000)
  reg [DATA_W-1:0] frame_data[0:BEATS-1];
  reg [KEEP_W-1:0] frame_keep[0:BEATS-1];

  task make_frame(input [7:0] seed);
    integer b;
    integer i;
    begin
      for (b = 0; b < BEATS; b = b + 1) begin
        for (i = 0; i < KEEP_W; i = i + 1) frame_data[b][8*i+:8] = (b * KEEP_W + i) * 37 + seed;
        frame_keep[b] = {KEEP_W{1'b1}};
      end
      frame_data[0][8*12+:8] = 8'h90;
      frame_data[0][8*13+:8] = 8'h00;
      frame_keep[BEATS-1] = 32'h0000_3FFF;
    end
  endtask

  // Collect output beats
  reg     [       DATA_W-1:0] rx_seen_data [0:BEATS-1];
  reg     [       KEEP_W-1:0] rx_seen_keep [0:BEATS-1];
  reg                         rx_seen_last [0:BEATS-1];
  reg     [RX_OUT_USER_W-1:0] rx_seen_user;
  integer                     rx_seen;
  reg     [       DATA_W-1:0] tx_seen_data [0:BEATS-1];
  reg     [       KEEP_W-1:0] tx_seen_keep [0:BEATS-1];
  reg                         tx_seen_last [0:BEATS-1];
  reg                         tx_seen_user;
  integer                     tx_seen;

  always @(negedge clk) begin
    if (rst_n === 1'b1 && rx_out_tvalid === 1'b1 && rx_out_tready) begin
      if (rx_seen < BEATS) begin
        rx_seen_data[rx_seen] <= rx_out_tdata;
        rx_seen_keep[rx_seen] <= rx_out_tkeep;
        rx_seen_last[rx_seen] <= rx_out_tlast;
      end
      if (rx_out_tlast === 1'b1) rx_seen_user <= rx_out_tuser;
      rx_seen <= rx_seen + 1;
    end
    if (rst_n === 1'b1 && tx_out_tvalid === 1'b1 && tx_out_tready) begin
      if (tx_seen < BEATS) begin
        tx_seen_data[tx_seen] <= tx_out_tdata;
        tx_seen_keep[tx_seen] <= tx_out_tkeep;
        tx_seen_last[tx_seen] <= tx_out_tlast;
      end
      if (tx_out_tlast === 1'b1) tx_seen_user <= tx_out_tuser;
      tx_seen <= tx_seen + 1;
    end
  end

  // Compare a collected frame with the one sent
  task check_frame(input is_rx);
    integer b;
    reg [DATA_W-1:0] mask;
    reg [DATA_W-1:0] data;
    reg [KEEP_W-1:0] keep;
    reg last;
    integer i;
    begin
      for (b = 0; b < BEATS; b = b + 1) begin
        data = is_rx ? rx_seen_data[b] : tx_seen_data[b];
        keep = is_rx ? rx_seen_keep[b] : tx_seen_keep[b];
        last = is_rx ? rx_seen_last[b] : tx_seen_last[b];
        for (i = 0; i < KEEP_W; i = i + 1) mask[8*i+:8] = {8{frame_keep[b][i]}};
        if (keep !== frame_keep[b]) fail(is_rx ? "rx_out tkeep differs" : "tx_out tkeep differs");
        if ((data & mask) !== (frame_data[b] & mask))
          fail(is_rx ? "rx_out tdata differs" : "tx_out tdata differs");
        if (last !== (b == BEATS - 1)) fail(is_rx ? "rx_out tlast wrong" : "tx_out tlast wrong");
      end
    end
  endtask

  integer b;
  integer wait_cycles;
  reg [31:0] read_data;

  initial begin
    errors = 0;
    cycle = 0;
    watch = 1'b0;
    rx_seen = 0;
    tx_seen = 0;
    rst_n = 1'b0;
    rx_in_tvalid = 1'b0;
    rx_in_tdata = '0;
    rx_in_tkeep = '0;
    rx_in_tlast = 1'b0;
    rx_in_tuser = '0;
    rx_out_tready = 1'b1;
    tx_in_tvalid = 1'b0;
    tx_in_tdata = '0;
    tx_in_tkeep = '0;
    tx_in_tlast = 1'b0;
    tx_in_tuser = '0;
    tx_out_tready = 1'b1;
    tx_ts_lane = 2'd0;
    tx_ts_pcs = 16'd0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pps_in = 1'b0;

    // Reset from X
    $display("gl: reset for %0d cycles", RESET_CYCLES);
    repeat (4) @(posedge clk);
    watch = 1'b1;
    repeat (RESET_CYCLES - 4) @(posedge clk);
    if (rx_in_tready !== 1'b0 || tx_in_tready !== 1'b0 || pready !== 1'b0)
      fail("tready or pready high in reset");
    if (rx_out_tvalid !== 1'b0 || tx_out_tvalid !== 1'b0 || tbus_out_valid !== 1'b0)
      fail("tvalid high in reset");
    if (tod_valid !== 1'b0 || irq !== 1'b0 || pps_out !== 1'b0)
      fail("tod_valid, irq or pps_out in reset");
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    $display("gl: out of reset, controls %0s", errors == 0 ? "known" : "not known");

    // Read the ID register
    apb_read(REG_ID, read_data);
    if (read_data !== GQ_ID) fail("ID register");
    $display("gl: ID reads %h", read_data);

    // Set time and enable drive
    $display("gl: set time and drive");
    apb_write(REG_SET_SEC_HI, {16'd0, SET_SEC[47:32]});
    apb_write(REG_SET_SEC_LO, SET_SEC[31:0]);
    apb_write(REG_SET_NS, {2'd0, SET_NS});
    apb_write(REG_SET_FRAC, 32'd0);
    apb_write(REG_CTRL, CTRL_DRIVE);
    apb_write(REG_TIME_CMD, CMD_SET_TIME);
    wait_cycles = 0;
    @(negedge clk);
    while (tod_valid !== 1'b1 && wait_cycles < TIMEOUT) begin
      @(negedge clk);
      wait_cycles = wait_cycles + 1;
    end
    if (tod_valid !== 1'b1) fail("tod_valid never rose");
    else begin
      $display("gl: tod_valid after %0d cycles, tod %0d s %0d ns", wait_cycles, tod_sec, tod_ns);
      if (tod_sec !== SET_SEC) fail("tod_sec is not the set value");
      if (tod_ns < SET_NS || tod_ns > SET_NS + 30'd200) fail("tod_ns is not near the set value");
      if (tbus_out_valid !== 1'b1) fail("tbus_out_valid low while driving");
    end
    apb_read(REG_TIME_STATE, read_data);
    if (read_data[1:0] !== 2'b11) fail("TIME_STATE does not show valid and driving");

    // Send one non-PTP frame through rx while rx_out stalls, so that it goes
    // through the buffer RAM
    $display("gl: rx frame with rx_out stalled");
    make_frame(8'h11);
    @(posedge clk);
    #1;
    rx_out_tready = 1'b0;
    for (b = 0; b < BEATS; b = b + 1) begin
      @(posedge clk);
      #1;
      rx_in_tvalid = 1'b1;
      rx_in_tdata  = frame_data[b];
      rx_in_tkeep  = frame_keep[b];
      rx_in_tlast  = (b == BEATS - 1);
      rx_in_tuser  = {b == 0, 2'd1, 16'h1234, 1'b0};
      @(negedge clk);
      if (rx_in_tready !== 1'b1) fail("rx_in_tready low");
    end
    @(posedge clk);
    #1;
    rx_in_tvalid = 1'b0;
    repeat (12) @(posedge clk);
    #1;
    if (rx_seen != 0) fail("rx_out moved while stalled");
    rx_out_tready = 1'b1;
    wait_cycles   = 0;
    while (rx_seen < BEATS && wait_cycles < 100) begin
      @(negedge clk);
      wait_cycles = wait_cycles + 1;
    end
    repeat (4) @(negedge clk);
    if (rx_seen != BEATS) fail("rx_out beat count");
    else begin
      check_frame(1'b1);
      // The first frame after reset carries the error flag
      if (rx_seen_user[125] !== 1'b1) fail("rx first frame without error flag");
      if (rx_seen_user[124] !== 1'b1) fail("rx timestamp not valid");
      if (rx_seen_user[119:72] !== SET_SEC) fail("rx timestamp seconds");
      if (rx_seen_user[9] !== 1'b0) fail("rx frame classified as PTP");
      $display("gl: rx frame out, ts %0d s %0d ns, cls %h", rx_seen_user[119:72],
               rx_seen_user[71:42], rx_seen_user[9:0]);
    end

    // Flush beat, then one non-PTP frame through tx
    $display("gl: tx frame");
    @(posedge clk);
    #1;
    tx_in_tvalid = 1'b1;
    tx_in_tdata  = '0;
    tx_in_tkeep  = {KEEP_W{1'b1}};
    tx_in_tlast  = 1'b1;
    tx_in_tuser  = 3'b000;
    wait_cycles  = 0;
    @(negedge clk);
    while (tx_in_tready !== 1'b1 && wait_cycles < 100) begin
      @(negedge clk);
      wait_cycles = wait_cycles + 1;
    end
    make_frame(8'h5A);
    for (b = 0; b < BEATS; b = b + 1) begin
      @(posedge clk);
      #1;
      tx_in_tvalid = 1'b1;
      tx_in_tdata  = frame_data[b];
      tx_in_tkeep  = frame_keep[b];
      tx_in_tlast  = (b == BEATS - 1);
      tx_in_tuser  = 3'b000;
      wait_cycles  = 0;
      @(negedge clk);
      while (tx_in_tready !== 1'b1 && wait_cycles < 100) begin
        @(negedge clk);
        wait_cycles = wait_cycles + 1;
      end
    end
    @(posedge clk);
    #1;
    tx_in_tvalid = 1'b0;
    wait_cycles  = 0;
    while (tx_seen < BEATS && wait_cycles < 100) begin
      @(negedge clk);
      wait_cycles = wait_cycles + 1;
    end
    repeat (4) @(negedge clk);
    if (tx_seen != BEATS) fail("tx_out beat count");
    else begin
      check_frame(1'b0);
      if (tx_seen_user !== 1'b1) fail("tx first frame without error flag");
      $display("gl: tx frame out");
    end

    watch = 1'b0;
    if (errors > MAX_REPORTS) $display("gl: %0d failed checks in all", errors);
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

endmodule
