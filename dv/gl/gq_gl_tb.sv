// Gate-level test of the synthesized gq_ptp_top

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
  localparam MAX_PTP_BEATS = 3;
  localparam MAX_EXPECTED = 8;
  localparam RECORD_TIMEOUT = 400;
  localparam RECORD_SETTLE = 40;
  localparam SERVO_TIMEOUT = 2 * 2048;
  localparam STORE_ENTRIES = 64;

  // Register map and fields
  localparam [11:0] REG_ID = 12'h000;
  localparam [11:0] REG_CTRL = 12'h008;
  localparam [11:0] REG_STATUS = 12'h00C;
  localparam [11:0] REG_TIME_STATE = 12'h014;
  localparam [11:0] REG_PORT_ID_HI = 12'h020;
  localparam [11:0] REG_PORT_ID_LO = 12'h024;
  localparam [11:0] REG_PORT_NUM = 12'h028;
  localparam [11:0] REG_PARENT_ID_HI = 12'h030;
  localparam [11:0] REG_PARENT_ID_LO = 12'h034;
  localparam [11:0] REG_PARENT_NUM = 12'h038;
  localparam [11:0] REG_DOMAIN = 12'h03C;
  localparam [11:0] REG_RX_LATENCY = 12'h040;
  localparam [11:0] REG_TX_LATENCY = 12'h044;
  localparam [11:0] REG_AGE_LIMIT = 12'h054;
  localparam [11:0] REG_AGE_TICK = 12'h058;
  localparam [11:0] REG_SET_SEC_HI = 12'h080;
  localparam [11:0] REG_SET_SEC_LO = 12'h084;
  localparam [11:0] REG_SET_NS = 12'h088;
  localparam [11:0] REG_SET_FRAC = 12'h08C;
  localparam [11:0] REG_TIME_CMD = 12'h0A8;
  localparam [11:0] REG_EVQ_DATA0 = 12'h100;
  localparam [11:0] REG_EVQ_STATUS = 12'h120;
  localparam [11:0] REG_EVQ_POP = 12'h124;
  localparam [11:0] REG_SERVO_STATE15 = 12'h1FC;
  localparam [11:0] REG_CNT_EVQ_DROP = 12'h2A0;
  localparam [31:0] GQ_ID = 32'h4751_5054;
  localparam [31:0] CTRL_MASTER = 32'h0000_0001;
  localparam [31:0] CTRL_SLAVE = 32'h0000_0002;
  localparam [31:0] CTRL_DRIVE = 32'h0000_0004;
  localparam [31:0] CTRL_SERVO = 32'h0000_0008;
  localparam [31:0] CTRL_HW_FUP = 32'h0000_0010;
  localparam [31:0] CMD_SET_TIME = 32'h0000_0001;
  localparam [47:0] SET_SEC = 48'h0012_3456_789A;
  localparam [29:0] SET_NS = 30'd500_000_000;
  localparam [63:0] SECOND = 64'd1_000_000_000 << 32;

  // Sticky bits after the drive starts (handover_err), and after the events (handover_err,
  // store_full, template_drop, servo_step, servo_outlier, pps_in)
  localparam [31:0] STATUS_DRIVE = 32'h0000_0001;
  localparam [31:0] STATUS_END = 32'h0000_01D9;

  // Port setup and capture terms
  localparam [79:0] PORT = 80'hA1B2_C3D4_E5F6_0718_0029;
  localparam [79:0] PARENT = 80'h5E4D_3C2B_1A09_F8E7_00C6;
  localparam [79:0] PEER = 80'h0F1E_2D3C_4B5A_6978_8796;
  localparam [7:0] DOMAIN = 8'hB7;
  localparam [19:0] LANE_TIME = 20'hA3D7;
  localparam [31:0] RX_LATENCY = 32'h0001_C000;
  localparam [31:0] TX_LATENCY = 32'h0002_4000;
  localparam [1:0] TX_LANE = 2'd3;
  localparam [15:0] TX_PCS = 16'hC0DE;
  localparam [31:0] AGE_LIMIT_RESET = 32'd100;
  localparam [31:0] AGE_TICK_RESET = 32'd600_000;

  // PTP message types and flags
  localparam [3:0] MSG_SYNC = 4'h0;
  localparam [3:0] MSG_DELAY_REQ = 4'h1;
  localparam [3:0] MSG_FOLLOW_UP = 4'h8;
  localparam [3:0] MSG_DELAY_RESP = 4'h9;
  localparam [3:0] MSG_ANNOUNCE = 4'hB;
  localparam [15:0] FLAG_TWO_STEP = 16'h0200;

  // Event kinds and match classes
  localparam [3:0] EV_TIMEOUT = 4'd1;
  localparam [3:0] EV_DUPLICATE = 4'd2;
  localparam [3:0] EV_STORE_FULL = 4'd3;
  localparam [3:0] EV_TEMPLATE_DROP = 4'd4;
  localparam [3:0] EV_ORPHAN_TEMPLATE = 4'd5;
  localparam [3:0] EV_TX_TIMESTAMP = 4'd6;
  localparam [3:0] EV_PPS_IN = 4'd7;
  localparam [3:0] EV_SERVO_STEP = 4'd8;
  localparam [3:0] EV_SERVO_OUTLIER = 4'd9;
  localparam [3:0] EV_TEMPLATE_DUP = 4'd10;
  localparam [1:0] CLS_SYNC_TX = 2'd0;
  localparam [1:0] CLS_DREQ_RX = 2'd1;
  localparam [1:0] CLS_SYNC_RX = 2'd2;
  localparam [1:0] CLS_DREQ_TX = 2'd3;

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

  // Timestamp of a capture: tod plus an adjustment in 2^-16 ns, normalized
  function [109:0] capture_ts(input [47:0] sec, input [29:0] ns, input [31:0] frac,
                              input signed [63:0] adjust);
    reg signed [63:0] sub;
    reg [47:0] seconds;
    begin
      sub = {2'b00, ns, frac};
      sub = sub + adjust * 65536;
      seconds = sec;
      if (sub < 0) begin
        sub = sub + SECOND;
        seconds = seconds - 48'd1;
      end else if (sub >= SECOND) begin
        sub = sub - SECOND;
        seconds = seconds + 48'd1;
      end
      capture_ts = {seconds, sub[61:32], sub[31:0]};
    end
  endfunction

  function signed [63:0] rx_adjust(input [1:0] lane, input [15:0] pcs);
    begin
      rx_adjust = lane * LANE_TIME;
      rx_adjust = rx_adjust + pcs - RX_LATENCY;
    end
  endfunction

  function signed [63:0] tx_adjust(input [1:0] lane, input [15:0] pcs);
    begin
      tx_adjust = lane * LANE_TIME;
      tx_adjust = tx_adjust + pcs + TX_LATENCY;
    end
  endfunction

  // Event record from its fields, with a capture {ts_valid, epoch, ts}
  function [255:0] record(input [3:0] kind, input [1:0] mcls, input [114:0] capture,
                          input [3:0] slot, input [3:0] msg_type, input [7:0] domain,
                          input [15:0] seq, input [79:0] port);
    begin
      record = {
        kind,
        mcls,
        capture[114],
        capture[113:110],
        slot,
        msg_type,
        domain,
        seq,
        port,
        capture[109:0],
        23'd0
      };
    end
  endfunction

  function [8*18-1:0] kind_name(input [3:0] kind);
    begin
      case (kind)
        EV_TIMEOUT: kind_name = "timeout";
        EV_DUPLICATE: kind_name = "duplicate";
        EV_STORE_FULL: kind_name = "store full";
        EV_TEMPLATE_DROP: kind_name = "template drop";
        EV_ORPHAN_TEMPLATE: kind_name = "orphan template";
        EV_TX_TIMESTAMP: kind_name = "transmit timestamp";
        EV_PPS_IN: kind_name = "1PPS in";
        EV_SERVO_STEP: kind_name = "servo step";
        EV_SERVO_OUTLIER: kind_name = "servo outlier";
        EV_TEMPLATE_DUP: kind_name = "template duplicate";
        default: kind_name = "unknown";
      endcase
    end
  endfunction

  // Print the fields of a record
  task show_record(input [8*8-1:0] what, input [255:0] rec);
    begin
      $display("      %0s: %h", what, rec);
      $display(
          "        kind %0d (%0s) mcls %0d ts_valid %0d epoch %0d slot %0d msg_type %h domain %h",
          rec[255:252], kind_name(rec[255:252]), rec[251:250], rec[249], rec[248:245],
          rec[244:241], rec[240:237], rec[236:229]);
      $display("        seq_id %h port_id %h ts %0d s %0d ns frac %h reserved %h", rec[228:213],
               rec[212:133], rec[132:85], rec[84:55], rec[54:23], rec[22:0]);
    end
  endtask

  // PTP frame over L2, built byte by byte
  reg [7:0] frame_bytes[0:KEEP_W*MAX_PTP_BEATS-1];
  reg [DATA_W-1:0] ptp_data[0:MAX_PTP_BEATS-1];
  reg [KEEP_W-1:0] ptp_keep[0:MAX_PTP_BEATS-1];
  integer ptp_beats;

  task put_field(input integer offset, input integer width, input [79:0] value);
    integer i;
    begin
      for (i = 0; i < width; i = i + 1) frame_bytes[offset+i] = value[8*(width-1-i)+:8];
    end
  endtask

  task make_ptp(input [3:0] msg_type, input [15:0] flags, input [79:0] src_port, input [15:0] seq,
                input [79:0] body_ts, input [79:0] req_port);
    integer length;
    integer b;
    integer i;
    begin
      case (msg_type)
        MSG_DELAY_RESP: length = 54;
        MSG_ANNOUNCE: length = 64;
        default: length = 44;
      endcase
      for (i = 0; i < KEEP_W * MAX_PTP_BEATS; i = i + 1) frame_bytes[i] = i * 29 + 8'h5C;

      // Ethernet header
      put_field(0, 6, 48'h011B_1900_0000);
      put_field(6, 6, 48'h02AB_CDEF_0001);
      put_field(12, 2, 16'h88F7);

      // PTP header and body
      put_field(14, 1, {4'h0, msg_type});
      put_field(15, 1, 8'h02);
      put_field(16, 2, length);
      put_field(18, 1, DOMAIN);
      put_field(19, 1, 8'h00);
      put_field(20, 2, flags);
      put_field(22, 8, 64'd0);
      put_field(30, 4, 32'd0);
      put_field(34, 10, src_port);
      put_field(44, 2, seq);
      put_field(46, 1, 8'h00);
      put_field(47, 1, 8'h7F);
      put_field(48, 10, body_ts);
      if (length >= 54) put_field(58, 10, req_port);

      // Pack the beats
      ptp_beats = (14 + length + KEEP_W - 1) / KEEP_W;
      for (b = 0; b < ptp_beats; b = b + 1) begin
        for (i = 0; i < KEEP_W; i = i + 1) begin
          ptp_keep[b][i] = (b * KEEP_W + i < 14 + length);
          ptp_data[b][8*i+:8] = ptp_keep[b][i] ? frame_bytes[b*KEEP_W+i] : 8'h00;
        end
      end
    end
  endtask

  // Send the PTP frame on rx_in and return its capture {ts_valid, epoch, ts}
  integer rx_frames;

  task send_rx(output [114:0] capture);
    integer b;
    reg [1:0] lane;
    reg [15:0] pcs;
    begin
      lane = rx_frames;
      pcs = 16'h9C4B + rx_frames * 16'h1357;
      rx_frames = rx_frames + 1;
      for (b = 0; b < ptp_beats; b = b + 1) begin
        @(posedge clk);
        #1;
        rx_in_tvalid = 1'b1;
        rx_in_tdata  = ptp_data[b];
        rx_in_tkeep  = ptp_keep[b];
        rx_in_tlast  = (b == ptp_beats - 1);
        rx_in_tuser  = (b == 0) ? {1'b1, lane, pcs, 1'b0} : 20'd0;
        @(negedge clk);
        if (b == 0)
          capture = {
            tod_valid, tod_epoch, capture_ts(tod_sec, tod_ns, tod_frac, rx_adjust(lane, pcs))
          };
      end
      @(posedge clk);
      #1;
      rx_in_tvalid = 1'b0;
      rx_in_tlast  = 1'b0;
      repeat (3) @(posedge clk);
    end
  endtask

  // Send the PTP frame on tx_in with {tmpl, ts_req, err} on its first beat
  task send_tx(input [2:0] first_user);
    integer b;
    integer wait_cycles;
    begin
      for (b = 0; b < ptp_beats; b = b + 1) begin
        @(posedge clk);
        #1;
        tx_in_tvalid = 1'b1;
        tx_in_tdata  = ptp_data[b];
        tx_in_tkeep  = ptp_keep[b];
        tx_in_tlast  = (b == ptp_beats - 1);
        tx_in_tuser  = (b == 0) ? first_user : 3'b000;
        wait_cycles  = 0;
        @(negedge clk);
        while (tx_in_tready !== 1'b1 && wait_cycles < 100) begin
          @(negedge clk);
          wait_cycles = wait_cycles + 1;
        end
        if (tx_in_tready !== 1'b1) fail("tx_in_tready stays low");
      end
      @(posedge clk);
      #1;
      tx_in_tvalid = 1'b0;
      tx_in_tlast  = 1'b0;
      tx_in_tuser  = 3'b000;
      repeat (3) @(posedge clk);
    end
  endtask

  // Capture at each first beat on tx_out
  reg             tx_out_open;
  integer         tx_out_frames;
  reg     [114:0] tx_out_capture;

  always @(negedge clk) begin
    if (rst_n === 1'b1 && tx_out_tvalid === 1'b1 && tx_out_tready) begin
      if (!tx_out_open)
        tx_out_capture <= {
          tod_valid, tod_epoch, capture_ts(tod_sec, tod_ns, tod_frac, tx_adjust(TX_LANE, TX_PCS))
        };
      tx_out_open <= (tx_out_tlast !== 1'b1);
      if (tx_out_tlast === 1'b1) tx_out_frames <= tx_out_frames + 1;
    end
  end

  // Send the PTP frame on tx_in and return the capture of its first beat on tx_out
  task send_tx_out(input [2:0] first_user, output [114:0] capture);
    integer frames;
    integer wait_cycles;
    begin
      frames = tx_out_frames;
      send_tx(first_user);
      wait_cycles = 0;
      while (tx_out_frames == frames && wait_cycles < 100) begin
        @(negedge clk);
        wait_cycles = wait_cycles + 1;
      end
      if (tx_out_frames == frames) fail("tx frame never left tx_out");
      capture = tx_out_capture;
    end
  endtask

  // Expected records of one step, in any order
  reg     [255:0] expected       [0:MAX_EXPECTED-1];
  reg             expected_store [0:MAX_EXPECTED-1];
  reg             expected_seen  [0:MAX_EXPECTED-1];
  integer         expected_count;
  reg     [ 10:0] kinds_seen;
  reg     [  3:0] classes_seen;

  task expect_record(input [255:0] rec, input from_store);
    begin
      expected[expected_count] = rec;
      expected_store[expected_count] = from_store;
      expected_seen[expected_count] = 1'b0;
      expected_count = expected_count + 1;
    end
  endtask

  task read_record(output [255:0] rec);
    integer i;
    reg [31:0] word;
    begin
      for (i = 0; i < 8; i = i + 1) begin
        apb_read(REG_EVQ_DATA0 + 4 * i, word);
        rec[32*i+:32] = word;
      end
      apb_write(REG_EVQ_POP, 32'd1);
    end
  endtask

  // Wait for the expected records, pop them and match each one exactly
  task check_records(input integer timeout);
    integer start;
    integer held;
    integer n;
    integer i;
    integer found;
    reg [255:0] rec;
    reg [31:0] word;
    begin
      start = cycle;
      held  = 0;
      while (held < expected_count && cycle - start < timeout) begin
        apb_read(REG_EVQ_STATUS, word);
        held = word[6:0];
      end
      if (held < expected_count) fail("fewer event records than expected");
      for (n = 0; n < held; n = n + 1) begin
        read_record(rec);
        found = -1;
        for (i = 0; i < expected_count; i = i + 1)
        if (found < 0 && !expected_seen[i] && rec === expected[i]) found = i;
        if (found >= 0) begin
          expected_seen[found] = 1'b1;
          kinds_seen[rec[255:252]] = 1'b1;
          if (expected_store[found]) classes_seen[rec[251:250]] = 1'b1;
          $display("gl:   %0s record, class %0d, seq %h, matches", kind_name(rec[255:252]),
                   rec[251:250], rec[228:213]);
        end else begin
          fail("event record matches no expected record");
          show_record("read", rec);
        end
      end
      for (i = 0; i < expected_count; i = i + 1) begin
        if (!expected_seen[i]) begin
          fail("expected event record not read");
          show_record("expected", expected[i]);
        end
      end

      // Check that no other record follows
      repeat (RECORD_SETTLE) @(posedge clk);
      apb_read(REG_EVQ_STATUS, word);
      held = word[6:0];
      for (n = 0; n < held; n = n + 1) begin
        read_record(rec);
        fail("unexpected event record");
        show_record("read", rec);
      end
      expected_count = 0;
    end
  endtask

  // Wait until the servo has counted the given number of samples
  task wait_servo_count(input [31:0] count);
    integer start;
    reg [31:0] word;
    begin
      start = cycle;
      word  = 32'd0;
      while (word != count && cycle - start < SERVO_TIMEOUT) apb_read(REG_SERVO_STATE15, word);
      if (word != count) fail("servo sample count not reached");
      $display("gl:   servo sample count %0d after %0d cycles", word, cycle - start);
    end
  endtask

  // Local time {sec, ns} moved by whole seconds and nanoseconds, as a PTP wire timestamp
  function [79:0] wire_ts(input [109:0] ts, input signed [31:0] delta_sec,
                          input signed [31:0] delta_ns);
    reg signed [63:0] ns;
    reg [47:0] sec;
    begin
      sec = ts[109:62] + {{16{delta_sec[31]}}, delta_sec};
      ns  = ts[61:32];
      ns  = ns + delta_ns;
      if (ns < 0) begin
        ns  = ns + 64'd1_000_000_000;
        sec = sec - 48'd1;
      end else if (ns >= 64'd1_000_000_000) begin
        ns  = ns - 64'd1_000_000_000;
        sec = sec + 48'd1;
      end
      wire_ts = {sec, ns[31:0]};
    end
  endfunction

  integer b;
  integer wait_cycles;
  reg [31:0] read_data;
  reg [114:0] capture;
  reg [114:0] sync_capture;
  reg [114:0] dreq_capture;
  reg [3:0] epoch;

  initial begin
    errors = 0;
    cycle = 0;
    watch = 1'b0;
    rx_seen = 0;
    tx_seen = 0;
    rx_frames = 0;
    tx_out_open = 1'b0;
    tx_out_frames = 0;
    expected_count = 0;
    kinds_seen = 11'd0;
    classes_seen = 4'd0;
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
    tx_ts_lane = TX_LANE;
    tx_ts_pcs = TX_PCS;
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
    repeat (8) @(posedge clk);
    apb_read(REG_STATUS, read_data);
    $display("gl: STATUS %h while driving", read_data);
    if (read_data !== STATUS_DRIVE) fail("STATUS while driving");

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

    // Configure identities, domain and capture latencies
    $display("gl: configure the port");
    apb_write(REG_PORT_ID_HI, PORT[79:48]);
    apb_write(REG_PORT_ID_LO, PORT[47:16]);
    apb_write(REG_PORT_NUM, {16'd0, PORT[15:0]});
    apb_write(REG_PARENT_ID_HI, PARENT[79:48]);
    apb_write(REG_PARENT_ID_LO, PARENT[47:16]);
    apb_write(REG_PARENT_NUM, {16'd0, PARENT[15:0]});
    apb_write(REG_DOMAIN, {24'd0, DOMAIN});
    apb_write(REG_RX_LATENCY, RX_LATENCY);
    apb_write(REG_TX_LATENCY, TX_LATENCY);
    apb_read(REG_EVQ_STATUS, read_data);
    if (read_data !== 32'd0) fail("event queue not empty before the events");

    // Time a 1PPS input edge
    $display("gl: 1PPS in, cycle %0d", cycle);
    @(posedge clk);
    #1;
    pps_in = 1'b1;
    @(negedge clk);
    capture = {tod_valid, tod_epoch, tod_sec, tod_ns, tod_frac};
    repeat (4) @(posedge clk);
    #1;
    pps_in = 1'b0;
    expect_record(record(EV_PPS_IN, 2'd0, capture, 4'd0, 4'd0, 8'd0, 16'd0, 80'd0), 1'b0);
    check_records(RECORD_TIMEOUT);

    // Send one Sync twice in master role with hardware Follow_Up
    $display("gl: master, Sync twice, cycle %0d", cycle);
    apb_write(REG_CTRL, CTRL_DRIVE | CTRL_MASTER | CTRL_HW_FUP);
    make_ptp(MSG_SYNC, FLAG_TWO_STEP, PORT, 16'hFFFF, 80'd0, 80'd0);
    send_tx_out(3'b000, capture);
    send_tx_out(3'b000, sync_capture);
    expect_record(record(EV_DUPLICATE, CLS_SYNC_TX, capture, 4'd0, 4'd0, DOMAIN, 16'hFFFF, PORT),
                  1'b1);
    check_records(RECORD_TIMEOUT);

    // Ask for the transmit timestamp of an Announce
    $display("gl: Announce with a timestamp request, cycle %0d", cycle);
    make_ptp(MSG_ANNOUNCE, 16'h0000, PORT, 16'h7E81, 80'd0, 80'd0);
    send_tx_out(3'b010, capture);
    expect_record(record(EV_TX_TIMESTAMP, 2'd0, capture, 4'd0, MSG_ANNOUNCE, DOMAIN, 16'h7E81, PORT
                  ), 1'b0);
    check_records(RECORD_TIMEOUT);

    // Receive one Delay_Req twice
    $display("gl: Delay_Req received twice, cycle %0d", cycle);
    make_ptp(MSG_DELAY_REQ, 16'h0000, PEER, 16'h1952, 80'd0, 80'd0);
    send_rx(capture);
    send_rx(dreq_capture);
    expect_record(record(EV_DUPLICATE, CLS_DREQ_RX, capture, 4'd0, 4'd0, DOMAIN, 16'h1952, PEER),
                  1'b1);
    check_records(RECORD_TIMEOUT);

    // Fill slots 0 to 2 with early Follow_Up templates, then repeat the third
    $display("gl: early templates and a duplicate template, cycle %0d", cycle);
    make_ptp(MSG_FOLLOW_UP, 16'h0000, PORT, 16'h0101, 80'd0, 80'd0);
    send_tx(3'b100);
    make_ptp(MSG_FOLLOW_UP, 16'h0000, PORT, 16'h0202, 80'd0, 80'd0);
    send_tx(3'b100);
    make_ptp(MSG_FOLLOW_UP, 16'h0000, PORT, 16'hC3C3, 80'd0, 80'd0);
    send_tx(3'b100);
    send_tx(3'b100);
    expect_record(record(EV_TEMPLATE_DUP, CLS_SYNC_TX, 115'd0, 4'd2, 4'd0, DOMAIN, 16'hC3C3, PORT),
                  1'b1);
    check_records(RECORD_TIMEOUT);

    // Send a template of a type that the engine drops, into the freed slot 2
    $display("gl: Announce template, cycle %0d", cycle);
    make_ptp(MSG_ANNOUNCE, 16'h0000, PORT, 16'h0404, 80'd0, 80'd0);
    send_tx(3'b100);
    expect_record(record(EV_TEMPLATE_DROP, 2'd0, 115'd0, 4'd2, MSG_ANNOUNCE, DOMAIN, 16'h0404, PORT
                  ), 1'b0);
    check_records(RECORD_TIMEOUT);

    // Leave an early Delay_Resp template in slot 2
    $display("gl: early Delay_Resp template, cycle %0d", cycle);
    make_ptp(MSG_DELAY_RESP, 16'h0000, PORT, 16'hA5A5, 80'd0, PEER);
    send_tx(3'b100);
    check_records(RECORD_TIMEOUT);

    // Flush every master entry with a change to slave
    $display("gl: change to slave, cycle %0d", cycle);
    apb_write(REG_CTRL, CTRL_DRIVE | CTRL_SLAVE);
    expect_record(record(EV_TIMEOUT, CLS_SYNC_TX, sync_capture, 4'd0, 4'd0, DOMAIN, 16'hFFFF, PORT),
                  1'b1);
    expect_record(record(EV_TIMEOUT, CLS_DREQ_RX, dreq_capture, 4'd0, 4'd0, DOMAIN, 16'h1952, PEER),
                  1'b1);
    expect_record(record(EV_ORPHAN_TEMPLATE, CLS_SYNC_TX, 115'd0, 4'd0, 4'd0, DOMAIN, 16'h0101, PORT
                  ), 1'b1);
    expect_record(record(EV_ORPHAN_TEMPLATE, CLS_SYNC_TX, 115'd0, 4'd1, 4'd0, DOMAIN, 16'h0202, PORT
                  ), 1'b1);
    expect_record(record(EV_ORPHAN_TEMPLATE, CLS_SYNC_TX, 115'd0, 4'd3, 4'd0, DOMAIN, 16'hC3C3, PORT
                  ), 1'b1);
    expect_record(record(EV_ORPHAN_TEMPLATE, CLS_DREQ_RX, 115'd0, 4'd2, 4'd0, DOMAIN, 16'hA5A5, PEER
                  ), 1'b1);
    check_records(RECORD_TIMEOUT);

    // Store one Delay exchange for the servo
    $display("gl: slave with servo, Delay_Req and Delay_Resp, cycle %0d", cycle);
    apb_write(REG_CTRL, CTRL_DRIVE | CTRL_SLAVE | CTRL_SERVO);
    make_ptp(MSG_DELAY_REQ, 16'h0000, PORT, 16'h3110, 80'd0, 80'd0);
    send_tx_out(3'b000, capture);
    make_ptp(MSG_DELAY_RESP, 16'h0000, PARENT, 16'h3110, wire_ts(capture[109:0], 0, 0), PORT);
    send_rx(capture);

    // Anchor the filter on a Sync whose t1 equals its t2
    $display("gl: Sync and Follow_Up that anchor the servo, cycle %0d", cycle);
    make_ptp(MSG_SYNC, FLAG_TWO_STEP, PARENT, 16'h2001, 80'd0, 80'd0);
    send_rx(capture);
    make_ptp(MSG_FOLLOW_UP, 16'h0000, PARENT, 16'h2001, wire_ts(capture[109:0], 0, 0), 80'd0);
    send_rx(sync_capture);
    wait_servo_count(32'd1);
    check_records(RECORD_TIMEOUT);

    // Move the next t1 by 1 us, far outside the gate
    $display("gl: Sync and Follow_Up 1 us off, cycle %0d", cycle);
    make_ptp(MSG_SYNC, FLAG_TWO_STEP, PARENT, 16'h2002, 80'd0, 80'd0);
    send_rx(capture);
    make_ptp(MSG_FOLLOW_UP, 16'h0000, PARENT, 16'h2002, wire_ts(capture[109:0], 0, -1000), 80'd0);
    send_rx(sync_capture);
    expect_record(record(EV_SERVO_OUTLIER, 2'd0, capture, 4'd0, 4'd0, 8'd0, 16'd0, 80'd0), 1'b0);
    check_records(SERVO_TIMEOUT);

    // Put the next t1 three seconds ahead, which forces a step
    $display("gl: Sync and Follow_Up 3 s off, cycle %0d", cycle);
    make_ptp(MSG_SYNC, FLAG_TWO_STEP, PARENT, 16'h2003, 80'd0, 80'd0);
    send_rx(capture);
    make_ptp(MSG_FOLLOW_UP, 16'h0000, PARENT, 16'h2003, wire_ts(capture[109:0], 3, 0), 80'd0);
    send_rx(sync_capture);
    epoch = tod_epoch;
    expect_record(record(EV_SERVO_STEP, 2'd0, capture, 4'd0, 4'd0, 8'd0, 16'd0, 80'd0), 1'b0);
    check_records(SERVO_TIMEOUT);
    if (tod_epoch !== epoch + 4'd1) fail("servo step did not advance the epoch");
    $display("gl:   epoch %0d after the step, tod %0d s", tod_epoch, tod_sec);

    // Age out a Sync without Follow_Up and a Delay_Req without Delay_Resp
    $display("gl: Sync and Delay_Req aged out, cycle %0d", cycle);
    make_ptp(MSG_SYNC, FLAG_TWO_STEP, PARENT, 16'h2004, 80'd0, 80'd0);
    send_rx(sync_capture);
    make_ptp(MSG_DELAY_REQ, 16'h0000, PORT, 16'h3111, 80'd0, 80'd0);
    send_tx_out(3'b000, dreq_capture);
    apb_write(REG_AGE_TICK, 32'd16);
    apb_write(REG_AGE_LIMIT, 32'd2);
    expect_record(record(EV_TIMEOUT, CLS_SYNC_RX, sync_capture, 4'd0, 4'd0, DOMAIN, 16'h2004, PARENT
                  ), 1'b1);
    expect_record(record(EV_TIMEOUT, CLS_DREQ_TX, dreq_capture, 4'd0, 4'd0, DOMAIN, 16'h3111, PORT),
                  1'b1);
    check_records(RECORD_TIMEOUT);
    apb_write(REG_AGE_LIMIT, AGE_LIMIT_RESET);
    apb_write(REG_AGE_TICK, AGE_TICK_RESET);

    // Fill the store with Delay_Reqs in master role, one more than it holds
    $display("gl: master, %0d Delay_Reqs into the store, cycle %0d", STORE_ENTRIES + 1, cycle);
    apb_write(REG_CTRL, CTRL_DRIVE | CTRL_MASTER);
    for (b = 0; b <= STORE_ENTRIES; b = b + 1) begin
      make_ptp(MSG_DELAY_REQ, 16'h0000, PEER, 16'h4000 + b, 80'd0, 80'd0);
      send_rx(capture);
    end
    expect_record(record(EV_STORE_FULL, CLS_DREQ_RX, capture, 4'd0, 4'd0, DOMAIN, 16'h4040, PEER),
                  1'b1);
    check_records(RECORD_TIMEOUT);
    apb_read(REG_CNT_EVQ_DROP, read_data);
    if (read_data !== 32'd0) fail("event queue dropped records");

    // Check the sticky bits of the events and of the echo
    apb_read(REG_STATUS, read_data);
    $display("gl: STATUS %h after the events", read_data);
    if (read_data !== STATUS_END) fail("STATUS after the events");

    // Report the kinds and classes read
    for (b = 1; b <= 10; b = b + 1) begin
      if (!kinds_seen[b]) begin
        fail("event kind never read");
        $display("gl: GAP kind %0d (%0s) was never read", b, kind_name(b));
      end
    end
    for (b = 0; b < 4; b = b + 1) begin
      if (!classes_seen[b]) begin
        fail("match class never read");
        $display("gl: GAP class %0d was never read", b);
      end
    end
    $display("gl: kinds read %b (10 to 1), classes read %b (3 to 0), cycle %0d", kinds_seen[10:1],
             classes_seen, cycle);

    watch = 1'b0;
    if (errors > MAX_REPORTS) $display("gl: %0d failed checks in all", errors);
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

endmodule
