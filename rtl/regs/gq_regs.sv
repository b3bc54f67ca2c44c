// Registers, event queue and counters

module gq_regs
  import gq_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         psel,
    input  logic                         penable,
    input  logic                         pwrite,
    input  logic                  [11:0] paddr,
    input  logic                  [31:0] pwdata,
    input  logic                  [ 3:0] pstrb,
    output logic                  [31:0] prdata,
    output logic                         pready,
    output logic                         pslverr,
           gq_cfg_if.regs                cfg,
           gq_tod_cmd_if.src             cmd,
           gq_tod_status_if.user         tod_status,
           gq_time_if.user               time_in,
           gq_servo_state_if.regs        servo_state,
           gq_evt_if.regs                tod_evt,
           gq_evt_if.regs                rx_evt,
           gq_evt_if.regs                tx_evt,
           gq_evt_if.regs                match_evt,
           gq_evt_if.regs                fup_evt,
           gq_evt_if.regs                servo_evt,
    output logic                         irq
);

  localparam int unsigned SOURCES = 6;
  localparam int unsigned DROPS = SOURCES + 1;
  localparam int unsigned COUNT_W = $clog2(EVQ_DEPTH + 1);

  // Read-write registers
  typedef enum int unsigned {
    RW_CTRL,
    RW_IRQ_EN,
    RW_PORT_ID_HI,
    RW_PORT_ID_LO,
    RW_PORT_NUM,
    RW_PARENT_ID_HI,
    RW_PARENT_ID_LO,
    RW_PARENT_NUM,
    RW_DOMAIN,
    RW_RX_LATENCY,
    RW_TX_LATENCY,
    RW_DELAY_ASYM_HI,
    RW_DELAY_ASYM_LO,
    RW_LANE_TIME,
    RW_AGE_LIMIT,
    RW_AGE_TICK,
    RW_LOAD_PERIOD,
    RW_PPS_WIDTH,
    RW_PPS_OFFSET,
    RW_SLEW_SHIFT,
    RW_INCR_HI,
    RW_INCR_LO,
    RW_SET_SEC_HI,
    RW_SET_SEC_LO,
    RW_SET_NS,
    RW_SET_FRAC,
    RW_STEP_SEC_HI,
    RW_STEP_SEC_LO,
    RW_STEP_NS,
    RW_STEP_FRAC,
    RW_SLEW_HI,
    RW_SLEW_LO,
    RW_SERVO_PARAM0
  } gq_rw_e;

  localparam int unsigned RW_COUNT = RW_SERVO_PARAM0 + SERVO_PARAMS;

  // Counters that each event source increments
  function automatic logic [SOURCES-1:0][CNT_N-1:0] count_owners();
    logic [SOURCES-1:0][CNT_N-1:0] owned;
    owned = '0;
    owned[EVQ_SRC_TOD][CNT_PPS_IN] = 1'b1;
    for (int i = CNT_RX_FRAMES; i <= CNT_RX_OVERFLOW; i++) owned[EVQ_SRC_RX][i] = 1'b1;
    for (int i = CNT_TX_FRAMES; i <= CNT_TX_TIMESTAMPS; i++) owned[EVQ_SRC_TX][i] = 1'b1;
    owned[EVQ_SRC_TX][CNT_SYNC_TX_TIMESTAMP] = 1'b1;
    for (int i = CNT_SYNC_FOLLOW_UP; i <= CNT_SYNC_STORE_FULL; i++) owned[EVQ_SRC_MATCH][i] = 1'b1;
    for (int i = CNT_DELAY_RESP_SENT; i <= CNT_TEMPLATE_DUP; i++) owned[EVQ_SRC_MATCH][i] = 1'b1;
    owned[EVQ_SRC_FUP][CNT_TEMPLATE_DROP] = 1'b1;
    for (int i = CNT_SERVO_OUTLIER; i <= CNT_SERVO_MEAS_DROP; i++) owned[EVQ_SRC_SERVO][i] = 1'b1;
    return owned;
  endfunction

  localparam logic [SOURCES-1:0][CNT_N-1:0] COUNT_OWNED = count_owners();

  typedef struct packed {
    logic [11:0] addr;
    logic [31:0] mask;
    logic [31:0] reset;
  } gq_rw_def_t;

  // Address, writable bits and reset value of each read-write register
  function automatic gq_rw_def_t rw_def(input int unsigned index);
    gq_rw_def_t def;
    case (index)
      RW_CTRL:          def = '{REG_CTRL, 32'h0000_001F, 32'h0};
      RW_IRQ_EN:        def = '{REG_IRQ_EN, 32'h0000_07FF, 32'h0};
      RW_PORT_ID_HI:    def = '{REG_PORT_ID_HI, 32'hFFFF_FFFF, 32'h0};
      RW_PORT_ID_LO:    def = '{REG_PORT_ID_LO, 32'hFFFF_FFFF, 32'h0};
      RW_PORT_NUM:      def = '{REG_PORT_NUM, 32'h0000_FFFF, 32'h0};
      RW_PARENT_ID_HI:  def = '{REG_PARENT_ID_HI, 32'hFFFF_FFFF, 32'h0};
      RW_PARENT_ID_LO:  def = '{REG_PARENT_ID_LO, 32'hFFFF_FFFF, 32'h0};
      RW_PARENT_NUM:    def = '{REG_PARENT_NUM, 32'h0000_FFFF, 32'h0};
      RW_DOMAIN:        def = '{REG_DOMAIN, 32'h0000_00FF, 32'h0};
      RW_RX_LATENCY:    def = '{REG_RX_LATENCY, 32'hFFFF_FFFF, 32'h0};
      RW_TX_LATENCY:    def = '{REG_TX_LATENCY, 32'hFFFF_FFFF, 32'h0};
      RW_DELAY_ASYM_HI: def = '{REG_DELAY_ASYM_HI, 32'hFFFF_FFFF, 32'h0};
      RW_DELAY_ASYM_LO: def = '{REG_DELAY_ASYM_LO, 32'hFFFF_FFFF, 32'h0};
      RW_LANE_TIME:     def = '{REG_LANE_TIME, 32'h000F_FFFF, 32'h0000_A3D7};
      RW_AGE_LIMIT:     def = '{REG_AGE_LIMIT, 32'h0000_00FF, 32'd100};
      RW_AGE_TICK:      def = '{REG_AGE_TICK, 32'hFFFF_FFFF, 32'd600_000};
      RW_LOAD_PERIOD:   def = '{REG_LOAD_PERIOD, 32'hFFFF_FFFF, 32'd1024};
      RW_PPS_WIDTH:     def = '{REG_PPS_WIDTH, 32'hFFFF_FFFF, 32'd60_000};
      RW_PPS_OFFSET:    def = '{REG_PPS_OFFSET, 32'hFFFF_FFFF, 32'h0};
      RW_SLEW_SHIFT:    def = '{REG_SLEW_SHIFT, 32'h0000_001F, 32'd13};
      RW_INCR_HI:       def = '{REG_INCR_HI, 32'h0000_FFFF, 32'(NOMINAL_INCR[47:32])};
      RW_INCR_LO:       def = '{REG_INCR_LO, 32'hFFFF_FFFF, NOMINAL_INCR[31:0]};
      RW_SET_SEC_HI:    def = '{REG_SET_SEC_HI, 32'h000F_FFFF, 32'h0};
      RW_SET_SEC_LO:    def = '{REG_SET_SEC_LO, 32'hFFFF_FFFF, 32'h0};
      RW_SET_NS:        def = '{REG_SET_NS, 32'h3FFF_FFFF, 32'h0};
      RW_SET_FRAC:      def = '{REG_SET_FRAC, 32'hFFFF_FFFF, 32'h0};
      RW_STEP_SEC_HI:   def = '{REG_STEP_SEC_HI, 32'h0000_FFFF, 32'h0};
      RW_STEP_SEC_LO:   def = '{REG_STEP_SEC_LO, 32'hFFFF_FFFF, 32'h0};
      RW_STEP_NS:       def = '{REG_STEP_NS, 32'h3FFF_FFFF, 32'h0};
      RW_STEP_FRAC:     def = '{REG_STEP_FRAC, 32'hFFFF_FFFF, 32'h0};
      RW_SLEW_HI:       def = '{REG_SLEW_HI, 32'hFFFF_FFFF, 32'h0};
      RW_SLEW_LO:       def = '{REG_SLEW_LO, 32'hFFFF_FFFF, 32'h0};
      default: begin
        def.addr  = REG_SERVO_PARAM0 + 12'(4 * (index - RW_SERVO_PARAM0));
        def.mask  = SERVO_PARAM_MASK[32*(index-RW_SERVO_PARAM0)+:32];
        def.reset = SERVO_PARAM_RESET[32*(index-RW_SERVO_PARAM0)+:32];
      end
    endcase
    return def;
  endfunction

  // Merge the written bytes into a register
  function automatic logic [31:0] merge_bytes(input logic [31:0] old_value, input logic [31:0] data,
                                              input logic [3:0] strb);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) merged[8*b+:8] = strb[b] ? data[8*b+:8] : old_value[8*b+:8];
    return merged;
  endfunction

  logic                                  access;
  logic                                  setup;
  logic        [        11:0]            addr_q;
  logic                                  mapped;
  logic                                  error;
  logic                                  write;
  logic        [        31:0]            read_data;
  logic        [        31:0]            write_mask;
  logic        [RW_COUNT-1:0][     31:0] rw_q;
  logic        [RW_COUNT-1:0]            rw_hit;
  logic        [STATUS_W-1:0]            sticky_q;
  logic        [STATUS_W-1:0]            status_set;
  logic        [STATUS_W-1:0]            status_clear;
  logic        [STATUS_W-1:0]            status;
  logic        [STATUS_W-1:0]            irq_en;
  logic        [   CNT_N-1:0]            count_any;
  logic                                  cmd_write;
  logic        [         4:0]            cmd_bits;
  logic                                  set_time_q;
  logic                                  step_q;
  logic                                  slew_q;
  logic                                  incr_q;
  gq_tod_t                               snap_tod_q;
  logic                                  snap_valid_q;
  gq_ts_t                                pps_ts_q;
  logic                                  pps_valid_q;
  logic                                  evq_pop;
  logic        [ SOURCES-1:0]            evq_valid;
  gq_event_t   [ SOURCES-1:0]            evq_rec;
  gq_event_t                             evq_head;
  logic        [ COUNT_W-1:0]            evq_count;
  logic        [   DROPS-1:0]            evq_drop;
  logic        [ SOURCES-1:0][CNT_N-1:0] count_bits;
  logic        [   CNT_N-1:0][     31:0] counter;
  gq_cfg_t                               cfg_value;
  gq_tod_cmd_t                           cmd_value;

  // APB phases
  // The address is taken in the setup phase so that the access phase decodes
  // from flops. It is also taken in every reset cycle, because a master holds
  // the address of an access that is open across reset until pready.
  assign setup  = psel && !penable;
  assign access = rst_n && psel && penable;

  always_ff @(posedge clk) begin
    if (setup || !rst_n) addr_q <= paddr;
  end

  assign error      = !mapped || (addr_q[1:0] != 2'b00);
  assign write      = access && pwrite && !error;
  assign write_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  assign pready     = rst_n;
  assign pslverr    = access && error;
  assign prdata     = (access && !error) ? read_data : '0;

  // Read-write register file
  for (genvar i = 0; i < RW_COUNT; i++) begin : g_rw
    localparam gq_rw_def_t DEF = rw_def(i);

    assign rw_hit[i] = (addr_q == DEF.addr);

    always_ff @(posedge clk) begin
      if (!rst_n) rw_q[i] <= DEF.reset;
      else if (write && rw_hit[i]) rw_q[i] <= merge_bytes(rw_q[i], pwdata, pstrb) & DEF.mask;
    end
  end

  // Sticky status
  always_comb begin
    count_any = '0;
    for (int s = 0; s < SOURCES; s++) count_any = count_any | count_bits[s];

    status_set = '0;
    status_set[ST_HANDOVER_ERR] = tod_status.handover_err;
    status_set[ST_ECHO_MISMATCH] = tod_status.echo_mismatch;
    status_set[ST_EVQ_OVERFLOW] = |evq_drop;
    status_set[ST_STORE_FULL] = count_any[CNT_SYNC_STORE_FULL] || count_any[CNT_STORE_FULL_OTHER];
    status_set[ST_TEMPLATE_DROP] = count_any[CNT_TEMPLATE_DROP];
    status_set[ST_RX_OVERFLOW] = count_any[CNT_RX_OVERFLOW];
    status_set[ST_SERVO_STEP] = count_any[CNT_SERVO_STEP];
    status_set[ST_SERVO_OUTLIER] = count_any[CNT_SERVO_OUTLIER];
    status_set[ST_PPS_IN] = count_any[CNT_PPS_IN];
    status_set[ST_TIME_LOST] = tod_status.time_lost;
  end

  assign status_clear = (write && (addr_q == REG_STATUS)) ?
      STATUS_W'(pwdata & write_mask) & ~(STATUS_W'(1) << ST_EVQ_NONEMPTY) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) sticky_q <= '0;
    else sticky_q <= (sticky_q & ~status_clear) | status_set;
  end

  always_comb begin
    status = sticky_q;
    status[ST_EVQ_NONEMPTY] = (evq_count != '0);
  end

  assign irq_en = rw_q[RW_IRQ_EN][STATUS_W-1:0];
  assign irq    = rst_n && |(status & irq_en);

  // Time commands
  assign cmd_write = write && (addr_q == REG_TIME_CMD) && pstrb[0];
  assign cmd_bits  = pwdata[4:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_time_q <= 1'b0;
      step_q     <= 1'b0;
      slew_q     <= 1'b0;
      incr_q     <= 1'b0;
    end else begin
      set_time_q <= cmd_write && cmd_bits[CMD_SET_TIME];
      step_q <= cmd_write && cmd_bits[CMD_STEP] && !cmd_bits[CMD_SET_TIME];
      slew_q <= cmd_write && cmd_bits[CMD_SLEW] && !cmd_bits[CMD_STEP] && !cmd_bits[CMD_SET_TIME];
      incr_q <= cmd_write && cmd_bits[CMD_INCR];
    end
  end

  always_comb begin
    cmd_value                  = '0;
    cmd_value.set_time         = set_time_q;
    cmd_value.set_value.sec    = {rw_q[RW_SET_SEC_HI][15:0], rw_q[RW_SET_SEC_LO]};
    cmd_value.set_value.ns     = rw_q[RW_SET_NS][NS_W-1:0];
    cmd_value.set_value.frac   = {rw_q[RW_SET_FRAC], {GUARD_W{1'b0}}};
    cmd_value.step             = step_q;
    cmd_value.step_offset.sec  = {rw_q[RW_STEP_SEC_HI][15:0], rw_q[RW_STEP_SEC_LO]};
    cmd_value.step_offset.ns   = rw_q[RW_STEP_NS][NS_W-1:0];
    cmd_value.step_offset.frac = rw_q[RW_STEP_FRAC];
    cmd_value.slew             = slew_q;
    cmd_value.slew_offset      = {rw_q[RW_SLEW_HI], rw_q[RW_SLEW_LO]};
    cmd_value.incr             = incr_q;
    cmd_value.incr_value       = {rw_q[RW_INCR_HI][15:0], rw_q[RW_INCR_LO]};
  end

  assign cmd.cmd = cmd_value;

  // Snapshot and 1PPS capture
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_tod_q   <= '0;
      snap_valid_q <= 1'b0;
      pps_ts_q     <= '0;
      pps_valid_q  <= 1'b0;
    end else begin
      if (cmd_write && cmd_bits[CMD_SNAPSHOT]) begin
        snap_tod_q   <= time_in.tod;
        snap_valid_q <= time_in.valid;
      end
      if (tod_evt.valid && (tod_evt.event_rec.kind == EV_PPS_IN)) begin
        pps_ts_q    <= tod_evt.event_rec.ts;
        pps_valid_q <= tod_evt.event_rec.ts_valid;
      end
    end
  end

  // Configuration out
  always_comb begin
    cfg_value = '0;
    cfg_value.role = gq_role_e'(rw_q[RW_CTRL][CTRL_ROLE_LSB+:2]);
    cfg_value.drive_en = rw_q[RW_CTRL][CTRL_DRIVE_EN];
    cfg_value.servo_en = rw_q[RW_CTRL][CTRL_SERVO_EN];
    cfg_value.hw_fup_en = rw_q[RW_CTRL][CTRL_HW_FUP_EN];
    cfg_value.port_id = {rw_q[RW_PORT_ID_HI], rw_q[RW_PORT_ID_LO], rw_q[RW_PORT_NUM][15:0]};
    cfg_value.parent_id = {rw_q[RW_PARENT_ID_HI], rw_q[RW_PARENT_ID_LO], rw_q[RW_PARENT_NUM][15:0]};
    cfg_value.domain = rw_q[RW_DOMAIN][7:0];
    cfg_value.rx_latency = rw_q[RW_RX_LATENCY];
    cfg_value.tx_latency = rw_q[RW_TX_LATENCY];
    cfg_value.delay_asym = {rw_q[RW_DELAY_ASYM_HI], rw_q[RW_DELAY_ASYM_LO]};
    cfg_value.lane_time = rw_q[RW_LANE_TIME][LANE_TIME_W-1:0];
    cfg_value.age_limit = rw_q[RW_AGE_LIMIT][7:0];
    cfg_value.age_tick = rw_q[RW_AGE_TICK];
    cfg_value.load_period = rw_q[RW_LOAD_PERIOD];
    cfg_value.pps_width = rw_q[RW_PPS_WIDTH];
    cfg_value.pps_offset = rw_q[RW_PPS_OFFSET];
    cfg_value.slew_shift = rw_q[RW_SLEW_SHIFT][4:0];
    cfg_value.set_epoch = rw_q[RW_SET_SEC_HI][16+:EPOCH_W];
    for (int i = 0; i < SERVO_PARAMS; i++) begin
      cfg_value.servo_param[32*i+:32] = rw_q[RW_SERVO_PARAM0+i];
    end
  end

  assign cfg.cfg = cfg_value;

  // Event sources, in round-robin order
  assign evq_valid = {
    servo_evt.valid, fup_evt.valid, match_evt.valid, tx_evt.valid, rx_evt.valid, tod_evt.valid
  };
  assign evq_rec = {
    servo_evt.event_rec,
    fup_evt.event_rec,
    match_evt.event_rec,
    tx_evt.event_rec,
    rx_evt.event_rec,
    tod_evt.event_rec
  };
  assign count_bits = {
    servo_evt.count, fup_evt.count, match_evt.count, tx_evt.count, rx_evt.count, tod_evt.count
  };

  assign evq_pop = write && (addr_q == REG_EVQ_POP);

  gq_regs_evq #(
      .SOURCES(SOURCES)
  ) u_evq (
      .clk      (clk),
      .rst_n    (rst_n),
      .src_valid(evq_valid),
      .src_rec  (evq_rec),
      .pop      (evq_pop),
      .head     (evq_head),
      .count    (evq_count),
      .drop     (evq_drop)
  );

  gq_regs_counters #(
      .SOURCES(SOURCES),
      .DROPS  (DROPS),
      .OWNED  (COUNT_OWNED)
  ) u_counters (
      .clk    (clk),
      .rst_n  (rst_n),
      .count  (count_bits),
      .drop   (evq_drop),
      .counter(counter)
  );

  // Read multiplexer
  always_comb begin
    read_data = '0;
    mapped    = 1'b0;

    for (int i = 0; i < RW_COUNT; i++) begin
      if (rw_hit[i]) begin
        read_data = read_data | rw_q[i];
        mapped    = 1'b1;
      end
    end

    case (addr_q)
      REG_ID: begin
        read_data = GQ_ID;
        mapped    = 1'b1;
      end
      REG_VERSION: begin
        read_data = GQ_VERSION;
        mapped    = 1'b1;
      end
      REG_STATUS: begin
        read_data = 32'(status);
        mapped    = 1'b1;
      end
      REG_TIME_STATE: begin
        read_data[TS_LOCAL_VALID] = time_in.valid;
        read_data[TS_DRIVING] = tod_status.driving;
        read_data[TS_SLEW_ACTIVE] = tod_status.slew_active;
        read_data[TS_EPOCH_LSB+:EPOCH_W] = time_in.epoch;
        mapped = 1'b1;
      end
      REG_TIME_CMD, REG_EVQ_POP: mapped = 1'b1;
      REG_SNAP_SEC_HI: begin
        read_data = 32'(snap_tod_q.sec[47:32]);
        mapped    = 1'b1;
      end
      REG_SNAP_SEC_LO: begin
        read_data = snap_tod_q.sec[31:0];
        mapped    = 1'b1;
      end
      REG_SNAP_NS: begin
        read_data = {snap_valid_q, 1'b0, snap_tod_q.ns};
        mapped    = 1'b1;
      end
      REG_SNAP_FRAC: begin
        read_data = snap_tod_q.frac[FRAC_W-1:GUARD_W];
        mapped    = 1'b1;
      end
      REG_PPS_SEC_HI: begin
        read_data = 32'(pps_ts_q.sec[47:32]);
        mapped    = 1'b1;
      end
      REG_PPS_SEC_LO: begin
        read_data = pps_ts_q.sec[31:0];
        mapped    = 1'b1;
      end
      REG_PPS_NS: begin
        read_data = {pps_valid_q, 1'b0, pps_ts_q.ns};
        mapped    = 1'b1;
      end
      REG_PPS_FRAC: begin
        read_data = pps_ts_q.frac;
        mapped    = 1'b1;
      end
      REG_EVQ_STATUS: begin
        read_data = 32'(evq_count);
        mapped    = 1'b1;
      end
      default: ;
    endcase

    if (addr_q[11:5] == REG_EVQ_DATA0[11:5]) begin
      if (evq_count != '0) read_data = evq_head[32*addr_q[4:2]+:32];
      mapped = 1'b1;
    end

    if (addr_q[11:6] == REG_SERVO_STATE0[11:6]) begin
      read_data = servo_state.state[32*addr_q[5:2]+:32];
      mapped    = 1'b1;
    end

    if ((addr_q[11:9] == REG_COUNTER0[11:9]) && (addr_q[8:2] < 7'(CNT_N))) begin
      read_data = counter[addr_q[8:2]];
      mapped    = 1'b1;
    end
  end

endmodule
