// Grassquit-PTP shared definitions

package gq_pkg;

  // Clock and time bus
  localparam int unsigned TBUS_CHIP_FLOPS = 2;
  localparam int unsigned TBUS_LATENCY = TBUS_CHIP_FLOPS + 2;
  localparam logic [47:0] NOMINAL_INCR = 48'h01AA_AAAA_AAAB;

  // Time formats
  localparam int unsigned SEC_W = 48;
  localparam int unsigned NS_W = 30;
  localparam int unsigned FRAC_W = 40;
  localparam int unsigned FRAC_VIS_W = 32;
  localparam int unsigned GUARD_W = 8;
  localparam int unsigned INCR_W = 48;
  localparam int unsigned EPOCH_W = 4;
  localparam int unsigned CORR_W = 64;
  localparam int unsigned PCS_W = 16;
  localparam int unsigned LANE_W = 2;
  localparam int unsigned LANE_TIME_W = 20;
  localparam logic [29:0] NS_PER_SEC = 30'd1_000_000_000;

  typedef struct packed {
    logic [47:0] sec;
    logic [29:0] ns;
    logic [39:0] frac;
  } gq_tod_t;

  localparam int unsigned TOD_W = $bits(gq_tod_t);

  typedef struct packed {
    logic [47:0] sec;
    logic [29:0] ns;
    logic [31:0] frac;
  } gq_ts_t;

  localparam int unsigned TS_W = $bits(gq_ts_t);

  // PTP wire timestamp (10 bytes)
  typedef struct packed {
    logic [47:0] sec;
    logic [31:0] ns;
  } gq_ptp_ts_t;

  // Normalized signed phase offset, ns in [0, 10^9)
  typedef struct packed {
    logic [47:0] sec;
    logic [29:0] ns;
    logic [31:0] frac;
  } gq_offset_t;

  // Time bus word
  typedef struct packed {
    logic               valid;
    logic [INCR_W-1:0]  incr;
    logic [INCR_W-1:0]  freq;
    logic               load;
    logic [EPOCH_W-1:0] epoch;
    gq_tod_t            tod;
  } gq_tbus_t;

  localparam int unsigned TBUS_W = $bits(gq_tbus_t);

  // Streams
  localparam int unsigned DATA_W = 256;
  localparam int unsigned KEEP_W = DATA_W / 8;
  localparam int unsigned MAX_FRAME_BEATS = 64;

  typedef struct packed {
    logic              start;
    logic [LANE_W-1:0] lane;
    logic [PCS_W-1:0]  pcs;
    logic              err;
  } gq_rx_in_user_t;

  localparam int unsigned RX_IN_USER_W = $bits(gq_rx_in_user_t);

  typedef enum logic [1:0] {
    ENCAP_L2   = 2'd0,
    ENCAP_UDP4 = 2'd1,
    ENCAP_UDP6 = 2'd2,
    ENCAP_NONE = 2'd3
  } gq_encap_e;

  typedef struct packed {
    logic       ptp;
    logic       malformed;
    gq_encap_e  encap;
    logic [1:0] vlans;
    logic [3:0] msg_type;
  } gq_class_t;

  localparam int unsigned CLASS_W = $bits(gq_class_t);

  typedef struct packed {
    logic               err;
    logic               ts_valid;
    logic [EPOCH_W-1:0] epoch;
    gq_ts_t             ts;
    gq_class_t          cls;
  } gq_rx_out_user_t;

  localparam int unsigned RX_OUT_USER_W = $bits(gq_rx_out_user_t);

  typedef struct packed {
    logic tmpl;
    logic ts_req;
    logic err;
  } gq_tx_in_user_t;

  localparam int unsigned TX_IN_USER_W = $bits(gq_tx_in_user_t);
  localparam int unsigned TX_OUT_USER_W = 1;

  // PTP message types
  localparam logic [3:0] MSG_SYNC = 4'h0;
  localparam logic [3:0] MSG_DELAY_REQ = 4'h1;
  localparam logic [3:0] MSG_PDELAY_REQ = 4'h2;
  localparam logic [3:0] MSG_PDELAY_RESP = 4'h3;
  localparam logic [3:0] MSG_FOLLOW_UP = 4'h8;
  localparam logic [3:0] MSG_DELAY_RESP = 4'h9;
  localparam logic [3:0] MSG_PDELAY_RESP_FUP = 4'hA;
  localparam logic [3:0] MSG_ANNOUNCE = 4'hB;
  localparam logic [3:0] MSG_SIGNALING = 4'hC;
  localparam logic [3:0] MSG_MANAGEMENT = 4'hD;

  localparam logic [15:0] ETH_VLAN_C = 16'h8100;
  localparam logic [15:0] ETH_VLAN_S = 16'h88A8;
  localparam logic [15:0] ETH_PTP = 16'h88F7;
  localparam logic [15:0] ETH_IPV4 = 16'h0800;
  localparam logic [15:0] ETH_IPV6 = 16'h86DD;
  localparam logic [15:0] UDP_PTP_EVENT = 16'd319;
  localparam logic [15:0] UDP_PTP_GENERAL = 16'd320;

  // Offsets inside the PTP header and body
  localparam int unsigned PTP_OFF_FLAGS = 6;
  localparam int unsigned PTP_OFF_CORR = 8;
  localparam int unsigned PTP_OFF_SRC_PORT = 20;
  localparam int unsigned PTP_OFF_SEQ = 30;
  localparam int unsigned PTP_OFF_BODY_TS = 34;
  localparam int unsigned PTP_OFF_REQ_PORT = 44;
  localparam int unsigned PTP_HDR_LEN = 34;

  // Parse result
  typedef struct packed {
    gq_class_t   cls;
    logic [3:0]  version;
    logic [7:0]  domain;
    logic [15:0] flags;
    logic [63:0] corr;
    logic [79:0] src_port;
    logic [15:0] seq_id;
    gq_ptp_ts_t  body_ts;
    logic [79:0] req_port;
    logic [6:0]  ptp_off;
    logic        csum_en;
    logic [6:0]  csum_off;
    logic [15:0] csum;
  } gq_parse_t;

  localparam int unsigned PARSE_W = $bits(gq_parse_t);

  // twoStepFlag is bit 1 of the first flag octet
  localparam int unsigned FLAG_TWO_STEP = 9;

  // Port configuration
  typedef enum logic [1:0] {
    ROLE_DISABLED = 2'd0,
    ROLE_MASTER   = 2'd1,
    ROLE_SLAVE    = 2'd2,
    ROLE_PASSIVE  = 2'd3
  } gq_role_e;

  localparam int unsigned SERVO_PARAMS = 8;

  typedef struct packed {
    gq_role_e                   role;
    logic                       drive_en;
    logic                       servo_en;
    logic                       hw_fup_en;
    logic [79:0]                port_id;
    logic [79:0]                parent_id;
    logic [7:0]                 domain;
    logic [31:0]                rx_latency;
    logic [31:0]                tx_latency;
    logic [63:0]                delay_asym;
    logic [LANE_TIME_W-1:0]     lane_time;
    logic [7:0]                 age_limit;
    logic [31:0]                age_tick;
    logic [31:0]                load_period;
    logic [31:0]                pps_width;
    logic [31:0]                pps_offset;
    logic [4:0]                 slew_shift;
    logic [SERVO_PARAMS*32-1:0] servo_param;
    logic [EPOCH_W-1:0]         set_epoch;
  } gq_cfg_t;

  // Time commands into the time counter
  typedef struct packed {
    logic        set_time;
    gq_tod_t     set_value;
    logic        step;
    gq_offset_t  step_offset;
    logic        slew;
    logic [63:0] slew_offset;
    logic        incr;
    logic [47:0] incr_value;
  } gq_tod_cmd_t;

  // Match store
  typedef enum logic [1:0] {
    CLS_SYNC_TX = 2'd0,
    CLS_DREQ_RX = 2'd1,
    CLS_SYNC_RX = 2'd2,
    CLS_DREQ_TX = 2'd3
  } gq_mclass_e;

  typedef struct packed {
    gq_mclass_e  mcls;
    logic [7:0]  domain;
    logic [79:0] port_id;
    logic [15:0] seq_id;
  } gq_key_t;

  localparam int unsigned KEY_W = $bits(gq_key_t);

  typedef enum logic [1:0] {
    OP_TS_INSERT = 2'd0,
    OP_TEMPLATE  = 2'd1,
    OP_LOOKUP    = 2'd2
  } gq_op_e;

  typedef struct packed {
    gq_op_e             op;
    gq_key_t            key;
    logic               ts_valid;
    logic [EPOCH_W-1:0] epoch;
    gq_ts_t             ts;
    logic [63:0]        corr;
    gq_ptp_ts_t         body_ts;
    logic [3:0]         slot;
  } gq_mreq_t;

  localparam int unsigned MREQ_W = $bits(gq_mreq_t);
  localparam int unsigned STORE_ENTRIES = 64;
  localparam int unsigned TEMPLATE_SLOTS = 16;
  localparam int unsigned TEMPLATE_BEATS = 8;

  // Job from the store to the engine
  typedef struct packed {
    logic               drop;
    logic [3:0]         slot;
    gq_mclass_e         mcls;
    logic [EPOCH_W-1:0] epoch;
    gq_ts_t             ts;
  } gq_job_t;

  // Measurement from the store to the servo
  typedef enum logic {
    MEAS_SYNC  = 1'b0,
    MEAS_DELAY = 1'b1
  } gq_meas_e;

  typedef struct packed {
    gq_meas_e           kind;
    logic [EPOCH_W-1:0] epoch;
    gq_ts_t             local_ts;
    gq_ptp_ts_t         remote_ts;
    logic [63:0]        corr;
  } gq_meas_t;

  // Injected frame descriptor, valid with the first beat
  typedef struct packed {
    logic        ts_write;
    gq_ptp_ts_t  ts;
    logic [63:0] delta;
  } gq_inj_desc_t;

  // Event records
  typedef enum logic [3:0] {
    EV_NONE            = 4'd0,
    EV_TIMEOUT         = 4'd1,
    EV_DUPLICATE       = 4'd2,
    EV_STORE_FULL      = 4'd3,
    EV_TEMPLATE_DROP   = 4'd4,
    EV_ORPHAN_TEMPLATE = 4'd5,
    EV_TX_TIMESTAMP    = 4'd6,
    EV_PPS_IN          = 4'd7,
    EV_SERVO_STEP      = 4'd8,
    EV_SERVO_OUTLIER   = 4'd9,
    EV_TEMPLATE_DUP    = 4'd10
  } gq_event_e;

  typedef struct packed {
    gq_event_e          kind;
    gq_mclass_e         mcls;
    logic               ts_valid;
    logic [EPOCH_W-1:0] epoch;
    logic [3:0]         slot;
    logic [3:0]         msg_type;
    logic [7:0]         domain;
    logic [15:0]        seq_id;
    logic [79:0]        port_id;
    gq_ts_t             ts;
    logic [22:0]        reserved;
  } gq_event_t;

  localparam int unsigned EVENT_W = $bits(gq_event_t);
  localparam int unsigned EVQ_DEPTH = 64;
  localparam int unsigned EVQ_SRC_DEPTH = 4;

  // Event queue sources in round-robin order, and the record fields that each fills
  typedef enum int unsigned {
    EVQ_SRC_TOD,
    EVQ_SRC_RX,
    EVQ_SRC_TX,
    EVQ_SRC_MATCH,
    EVQ_SRC_FUP,
    EVQ_SRC_SERVO
  } gq_evq_source_e;

  function automatic gq_event_t evq_source_fields(int unsigned source);
    gq_event_t fields;
    fields      = '0;
    fields.kind = gq_event_e'({$bits(gq_event_e){1'b1}});
    if (source inside {EVQ_SRC_TOD, EVQ_SRC_TX, EVQ_SRC_MATCH, EVQ_SRC_SERVO}) begin
      fields.ts_valid = 1'b1;
      fields.epoch    = '1;
      fields.ts       = '1;
    end
    if (source == EVQ_SRC_MATCH) fields.mcls = gq_mclass_e'({$bits(gq_mclass_e){1'b1}});
    if (source inside {EVQ_SRC_MATCH, EVQ_SRC_FUP}) fields.slot = '1;
    if (source inside {EVQ_SRC_TX, EVQ_SRC_FUP}) fields.msg_type = '1;
    if (source inside {EVQ_SRC_TX, EVQ_SRC_MATCH, EVQ_SRC_FUP}) begin
      fields.domain  = '1;
      fields.seq_id  = '1;
      fields.port_id = '1;
    end
    return fields;
  endfunction

  // Statistics counters
  typedef enum int unsigned {
    CNT_RX_FRAMES,
    CNT_RX_PTP,
    CNT_RX_SYNC,
    CNT_RX_DELAY_REQ,
    CNT_RX_FOLLOW_UP,
    CNT_RX_DELAY_RESP,
    CNT_RX_OTHER_PTP,
    CNT_RX_MALFORMED,
    CNT_RX_ERRORED,
    CNT_RX_OVERFLOW,
    CNT_TX_FRAMES,
    CNT_TX_PTP,
    CNT_TX_SYNC,
    CNT_TX_DELAY_REQ,
    CNT_TX_FOLLOW_UP,
    CNT_TX_DELAY_RESP,
    CNT_TX_OTHER_PTP,
    CNT_TX_MALFORMED,
    CNT_TX_ERRORED,
    CNT_TX_TEMPLATES,
    CNT_TX_TIMESTAMPS,
    CNT_SYNC_FOLLOW_UP,
    CNT_SYNC_TIMEOUT,
    CNT_SYNC_DUPLICATE,
    CNT_SYNC_STORE_FULL,
    CNT_SYNC_TX_TIMESTAMP,
    CNT_DELAY_RESP_SENT,
    CNT_MATCH_SYNC_RX,
    CNT_MATCH_DELAY_TX,
    CNT_TIMEOUT_OTHER,
    CNT_DUPLICATE_OTHER,
    CNT_STORE_FULL_OTHER,
    CNT_ORPHAN,
    CNT_ORPHAN_TEMPLATE,
    CNT_TEMPLATE_DROP,
    CNT_TEMPLATE_DUP,
    CNT_SERVO_OUTLIER,
    CNT_SERVO_STEP,
    CNT_SERVO_MEAS_DROP,
    CNT_PPS_IN,
    CNT_EVQ_DROP,
    NUM_COUNTERS
  } gq_counter_e;

  localparam int unsigned CNT_N = NUM_COUNTERS;

  // Unit latencies
  localparam int unsigned D_RX = 4;
  localparam int unsigned D_TX = 9;
  localparam int unsigned PPS_SYNC_STAGES = 2;
  localparam int unsigned D_TOD = 7;
  localparam int unsigned PARSE_LAT = 3;
  localparam int unsigned CAPTURE_LAT = 4;
  localparam int unsigned TOD_CMD_MAX = 10;

  // Register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_IRQ_EN = 12'h010;
  localparam logic [11:0] REG_TIME_STATE = 12'h014;
  localparam logic [11:0] REG_PORT_ID_HI = 12'h020;
  localparam logic [11:0] REG_PORT_ID_LO = 12'h024;
  localparam logic [11:0] REG_PORT_NUM = 12'h028;
  localparam logic [11:0] REG_PARENT_ID_HI = 12'h030;
  localparam logic [11:0] REG_PARENT_ID_LO = 12'h034;
  localparam logic [11:0] REG_PARENT_NUM = 12'h038;
  localparam logic [11:0] REG_DOMAIN = 12'h03C;
  localparam logic [11:0] REG_RX_LATENCY = 12'h040;
  localparam logic [11:0] REG_TX_LATENCY = 12'h044;
  localparam logic [11:0] REG_DELAY_ASYM_HI = 12'h048;
  localparam logic [11:0] REG_DELAY_ASYM_LO = 12'h04C;
  localparam logic [11:0] REG_LANE_TIME = 12'h050;
  localparam logic [11:0] REG_AGE_LIMIT = 12'h054;
  localparam logic [11:0] REG_AGE_TICK = 12'h058;
  localparam logic [11:0] REG_LOAD_PERIOD = 12'h05C;
  localparam logic [11:0] REG_PPS_WIDTH = 12'h060;
  localparam logic [11:0] REG_PPS_OFFSET = 12'h064;
  localparam logic [11:0] REG_SLEW_SHIFT = 12'h068;
  localparam logic [11:0] REG_INCR_HI = 12'h070;
  localparam logic [11:0] REG_INCR_LO = 12'h074;
  localparam logic [11:0] REG_SET_SEC_HI = 12'h080;
  localparam logic [11:0] REG_SET_SEC_LO = 12'h084;
  localparam logic [11:0] REG_SET_NS = 12'h088;
  localparam logic [11:0] REG_SET_FRAC = 12'h08C;
  localparam logic [11:0] REG_STEP_SEC_HI = 12'h090;
  localparam logic [11:0] REG_STEP_SEC_LO = 12'h094;
  localparam logic [11:0] REG_STEP_NS = 12'h098;
  localparam logic [11:0] REG_STEP_FRAC = 12'h09C;
  localparam logic [11:0] REG_SLEW_HI = 12'h0A0;
  localparam logic [11:0] REG_SLEW_LO = 12'h0A4;
  localparam logic [11:0] REG_TIME_CMD = 12'h0A8;
  localparam logic [11:0] REG_SNAP_SEC_HI = 12'h0B0;
  localparam logic [11:0] REG_SNAP_SEC_LO = 12'h0B4;
  localparam logic [11:0] REG_SNAP_NS = 12'h0B8;
  localparam logic [11:0] REG_SNAP_FRAC = 12'h0BC;
  localparam logic [11:0] REG_PPS_SEC_HI = 12'h0C0;
  localparam logic [11:0] REG_PPS_SEC_LO = 12'h0C4;
  localparam logic [11:0] REG_PPS_NS = 12'h0C8;
  localparam logic [11:0] REG_PPS_FRAC = 12'h0CC;
  localparam logic [11:0] REG_EVQ_DATA0 = 12'h100;
  localparam logic [11:0] REG_EVQ_STATUS = 12'h120;
  localparam logic [11:0] REG_EVQ_POP = 12'h124;
  localparam logic [11:0] REG_SERVO_PARAM0 = 12'h180;
  localparam logic [11:0] REG_SERVO_STATE0 = 12'h1C0;
  localparam logic [11:0] REG_COUNTER0 = 12'h200;

  localparam logic [31:0] GQ_ID = 32'h4751_5054;
  localparam logic [31:0] GQ_VERSION = 32'h0001_0000;

  localparam int unsigned SERVO_STATES = 16;
  // Servo parameter resets and writable bits, SERVO_PARAM7 down to SERVO_PARAM0
  localparam logic [SERVO_PARAMS*32-1:0] SERVO_PARAM_RESET = {
    32'h4000_0000, 32'd256, 32'h0000_0804, 32'd1000, 32'd256, 32'h0100_0000, 32'h0000_4000, 32'd256
  };
  localparam logic [SERVO_PARAMS*32-1:0] SERVO_PARAM_MASK = {
    32'h7FFF_FFFF, 32'hFFFF_FFFF, 32'h0000_FF1F, 32'h3FFF_FFFF, 32'h0000_FFFF, 32'hFFFF_FFFF,
    32'hFFFF_FFFF, 32'hFFFF_FFFF
  };
  localparam int unsigned SERVO_QUEUE_DEPTH = 4;
  localparam int unsigned SERVO_UPDATE_MAX = 2048;
  localparam int unsigned SERVO_STEP_WAIT = 1024;

  // CTRL fields
  localparam int unsigned CTRL_ROLE_LSB = 0;
  localparam int unsigned CTRL_DRIVE_EN = 2;
  localparam int unsigned CTRL_SERVO_EN = 3;
  localparam int unsigned CTRL_HW_FUP_EN = 4;

  // TIME_CMD fields
  localparam int unsigned CMD_SET_TIME = 0;
  localparam int unsigned CMD_STEP = 1;
  localparam int unsigned CMD_SLEW = 2;
  localparam int unsigned CMD_INCR = 3;
  localparam int unsigned CMD_SNAPSHOT = 4;

  // STATUS sticky bits
  localparam int unsigned ST_HANDOVER_ERR = 0;
  localparam int unsigned ST_ECHO_MISMATCH = 1;
  localparam int unsigned ST_EVQ_OVERFLOW = 2;
  localparam int unsigned ST_STORE_FULL = 3;
  localparam int unsigned ST_TEMPLATE_DROP = 4;
  localparam int unsigned ST_RX_OVERFLOW = 5;
  localparam int unsigned ST_SERVO_STEP = 6;
  localparam int unsigned ST_SERVO_OUTLIER = 7;
  localparam int unsigned ST_PPS_IN = 8;
  localparam int unsigned ST_EVQ_NONEMPTY = 9;
  localparam int unsigned ST_TIME_LOST = 10;
  localparam int unsigned STATUS_W = 11;

  // TIME_STATE fields (read-only live state)
  localparam int unsigned TS_LOCAL_VALID = 0;
  localparam int unsigned TS_DRIVING = 1;
  localparam int unsigned TS_SLEW_ACTIVE = 2;
  localparam int unsigned TS_EPOCH_LSB = 4;

endpackage
