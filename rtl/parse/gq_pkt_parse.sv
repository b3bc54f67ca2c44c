// PTP frame parser

module gq_pkt_parse
  import gq_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  logic      [DATA_W-1:0] in_data,
    input  logic      [KEEP_W-1:0] in_keep,
    input  logic                   in_last,
    output logic                   out_valid,
    output gq_parse_t              out_parse
);

  localparam int unsigned LANE_CHOICES = 8;
  localparam int unsigned REL_W = 5;
  localparam int unsigned OFF_IDX_W = 5;
  localparam logic [7:0] IP_PROTO_UDP = 8'd17;
  localparam logic [3:0] IHL_MIN = 4'd5;
  localparam logic [3:0] PTP_VERSION = 4'd2;

  // Extracted fields as byte offsets from the PTP header
  localparam int FIELD_N = 10;
  localparam int FIELD_OFF[FIELD_N] = '{-6, -2, 0, 4, 6, 8, 20, 30, 34, 44};
  localparam int FIELD_LEN[FIELD_N] = '{2, 2, 2, 1, 2, 8, 10, 2, 10, 10};

  // Length checks as offsets of the last byte that must be present
  localparam int PRES_N = 5;
  localparam int PRES_OFF[PRES_N] = '{
      -5,
      -1,
      PTP_HDR_LEN - 1,
      PTP_OFF_REQ_PORT - 1,
      PTP_OFF_REQ_PORT + 9
  };
  localparam int P_DPORT = 0;
  localparam int P_CSUM = 1;
  localparam int P_HEADER = 2;
  localparam int P_BODY_TS = 3;
  localparam int P_REQ_PORT = 4;

  // Field bytes in wire order, first byte in the MSBs
  typedef struct packed {
    logic [15:0] dport;
    logic [15:0] csum;
    logic [3:0]  transport;
    logic [3:0]  msg_type;
    logic [3:0]  minor;
    logic [3:0]  version;
    logic [7:0]  domain;
    logic [15:0] flags;
    logic [63:0] corr;
    logic [79:0] src_port;
    logic [15:0] seq_id;
    gq_ptp_ts_t  body_ts;
    logic [79:0] req_port;
  } fields_t;

  localparam int FIELD_BYTES = $bits(fields_t) / 8;

  function automatic int field_base(input int field);
    int base = 0;
    for (int f = 0; f < field; f++) base += FIELD_LEN[f];
    return base;
  endfunction

  // Locate the PTP-relative offset k for lane choice i as a beat delta and a lane
  function automatic int rel_beat(input int i, input int k);
    int pos = 4 * i + 2 + k;
    return (pos < 0) ? -1 : pos / 32;
  endfunction

  function automatic int rel_lane(input int i, input int k);
    return 4 * i + 2 + k - 32 * rel_beat(i, k);
  endfunction

  function automatic logic [7:0] beat_byte(input logic [DATA_W-1:0] data, input int index);
    return data[8*index+:8];
  endfunction

  function automatic logic is_tpid(input logic [7:0] hi, input logic [7:0] lo);
    return ({hi, lo} == ETH_VLAN_C) || ({hi, lo} == ETH_VLAN_S);
  endfunction

  // Track the frame boundary
  logic at_start;

  always_ff @(posedge clk) begin
    if (!rst_n) at_start <= 1'b1;
    else if (in_valid) at_start <= in_last;
  end

  // Register the input and zero the bytes outside the frame
  logic              s0_valid;
  logic              s0_first;
  logic              s0_last;
  logic [DATA_W-1:0] s0_data;
  logic [KEEP_W-1:0] s0_keep;
  logic [DATA_W-1:0] keep_mask;

  always_comb begin
    for (int b = 0; b < KEEP_W; b++) keep_mask[8*b+:8] = {8{in_keep[b]}};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) s0_valid <= 1'b0;
    else s0_valid <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s0_first <= at_start;
      s0_last  <= in_last;
      s0_data  <= in_data & keep_mask;
      s0_keep  <= in_keep;
    end
  end

  // Decode the header stack of a first beat, per tag count
  logic [             2:0]      stack_l2;
  logic [             2:0]      stack_ip4;
  logic [             2:0]      stack_ip6;
  logic [             2:0][3:0] stack_ihl;
  logic                         tag_outer;
  logic                         tag_inner;
  logic [             1:0]      vlans;
  logic                         dec_l2;
  logic                         dec_ip4;
  logic                         dec_ip6;
  logic [             3:0]      dec_ihl;
  logic                         dec_ihl_bad;
  logic [   OFF_IDX_W-1:0]      dec_off_idx;
  logic [LANE_CHOICES-1:0]      dec_lane_hot;
  logic [       REL_W-1:0]      dec_rel_hot;

  always_comb begin
    for (int v = 0; v < 3; v++) begin
      logic [7:0] type_hi;
      logic [7:0] type_lo;
      type_hi = beat_byte(s0_data, 12 + 4 * v);
      type_lo = beat_byte(s0_data, 13 + 4 * v);
      stack_l2[v] = ({type_hi, type_lo} == ETH_PTP);
      stack_ip4[v] = ({type_hi, type_lo} == ETH_IPV4) &&
          (beat_byte(s0_data, 23 + 4 * v) == IP_PROTO_UDP) &&
          (beat_byte(s0_data, 20 + 4 * v) & 8'h3F) == 8'h00 &&
          (beat_byte(s0_data, 21 + 4 * v) == 8'h00);
      stack_ip6[v] = ({type_hi, type_lo} == ETH_IPV6) &&
          (beat_byte(s0_data, 20 + 4 * v) == IP_PROTO_UDP);
      stack_ihl[v] = beat_byte(s0_data, 14 + 4 * v) [3:0];
    end

    // Require the whole TPID because 0x8100 ends in a zero byte
    tag_outer = is_tpid(beat_byte(s0_data, 12), beat_byte(s0_data, 13)) && s0_keep[13];
    tag_inner = tag_outer && is_tpid(beat_byte(s0_data, 16), beat_byte(s0_data, 17)) && s0_keep[17];
    vlans = tag_inner ? 2'd2 : (tag_outer ? 2'd1 : 2'd0);

    dec_l2 = stack_l2[vlans];
    dec_ip4 = stack_ip4[vlans];
    dec_ip6 = stack_ip6[vlans];
    dec_ihl_bad = stack_ihl[vlans] < IHL_MIN;
    dec_ihl = dec_ihl_bad ? IHL_MIN : stack_ihl[vlans];

    // The PTP offset is 4 * index + 2 on every stack
    dec_off_idx = '0;
    if (dec_l2) dec_off_idx = OFF_IDX_W'(3) + OFF_IDX_W'(vlans);
    else if (dec_ip4) dec_off_idx = OFF_IDX_W'(5) + OFF_IDX_W'(vlans) + OFF_IDX_W'(dec_ihl);
    else if (dec_ip6) dec_off_idx = OFF_IDX_W'(15) + OFF_IDX_W'(vlans);

    // Start the beat position at minus the header's beat
    dec_lane_hot = '0;
    dec_lane_hot[dec_off_idx[2:0]] = dec_l2 || dec_ip4 || dec_ip6;
    case (dec_off_idx[4:3])
      2'd0: dec_rel_hot = REL_W'(3'b100);
      2'd1: dec_rel_hot = REL_W'(3'b010);
      default: dec_rel_hot = REL_W'(3'b001);
    endcase
  end

  // Register the offset choice as a lane one-hot and the beat position of the PTP header
  logic                    s1_valid;
  logic                    s1_first;
  logic                    s1_last;
  logic [      DATA_W-1:0] s1_data;
  logic [      KEEP_W-1:0] s1_keep;
  logic [LANE_CHOICES-1:0] lane_hot;
  logic [       REL_W-1:0] rel_hot;
  logic                    frame_l2;
  logic                    frame_ip4;
  logic                    frame_ip6;
  logic                    frame_ihl_bad;
  logic [             1:0] frame_vlans;
  logic [   OFF_IDX_W-1:0] frame_off_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) s1_valid <= 1'b0;
    else s1_valid <= s0_valid;
  end

  always_ff @(posedge clk) begin
    if (s0_valid) begin
      s1_first <= s0_first;
      s1_last  <= s0_last;
      s1_data  <= s0_data;
      s1_keep  <= s0_keep;
      if (s0_first) begin
        lane_hot      <= dec_lane_hot;
        rel_hot       <= dec_rel_hot;
        frame_l2      <= dec_l2;
        frame_ip4     <= dec_ip4;
        frame_ip6     <= dec_ip6;
        frame_ihl_bad <= dec_ihl_bad;
        frame_vlans   <= vlans;
        frame_off_idx <= dec_off_idx;
      end else begin
        rel_hot <= rel_hot << 1;
      end
    end
  end

  // Select field bytes with the registered choice
  logic [8*FIELD_BYTES-1:0] field_pick;
  logic [  FIELD_BYTES-1:0] field_hit;
  logic [8*FIELD_BYTES-1:0] field_next;
  logic [8*FIELD_BYTES-1:0] field_q;
  logic [       PRES_N-1:0] pres_pick;
  logic [       PRES_N-1:0] pres_hit;
  logic [       PRES_N-1:0] pres_next;
  logic [       PRES_N-1:0] pres_q;

  for (genvar f = 0; f < FIELD_N; f++) begin : g_field
    for (genvar j = 0; j < FIELD_LEN[f]; j++) begin : g_byte
      localparam int OFF = FIELD_OFF[f] + j;
      localparam int SLOT = FIELD_BYTES - 1 - field_base(f) - j;
      logic [LANE_CHOICES-1:0]      select;
      logic [LANE_CHOICES-1:0][7:0] masked;

      for (genvar i = 0; i < LANE_CHOICES; i++) begin : g_choice
        assign select[i] = lane_hot[i] && rel_hot[rel_beat(i, OFF)+2];
        assign masked[i] = {8{select[i]}} & beat_byte(s1_data, rel_lane(i, OFF));
      end

      assign field_hit[SLOT] = |select;

      always_comb begin
        field_pick[8*SLOT+:8] = '0;
        for (int i = 0; i < LANE_CHOICES; i++) begin
          field_pick[8*SLOT+:8] = field_pick[8*SLOT+:8] | masked[i];
        end
      end
    end
  end

  for (genvar p = 0; p < PRES_N; p++) begin : g_present
    logic [LANE_CHOICES-1:0] select;
    logic [LANE_CHOICES-1:0] masked;

    for (genvar i = 0; i < LANE_CHOICES; i++) begin : g_choice
      assign select[i] = lane_hot[i] && rel_hot[rel_beat(i, PRES_OFF[p])+2];
      assign masked[i] = select[i] && s1_keep[rel_lane(i, PRES_OFF[p])];
    end

    assign pres_hit[p]  = |select;
    assign pres_pick[p] = |masked;
  end

  always_comb begin
    field_next = field_q;
    pres_next  = pres_q;
    if (s1_valid) begin
      for (int b = 0; b < FIELD_BYTES; b++) begin
        if (field_hit[b]) field_next[8*b+:8] = field_pick[8*b+:8];
        else if (s1_first) field_next[8*b+:8] = '0;
      end
      for (int p = 0; p < PRES_N; p++) begin
        if (pres_hit[p]) pres_next[p] = pres_pick[p];
        else if (s1_first) pres_next[p] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    field_q <= field_next;
    pres_q  <= pres_next;
  end

  fields_t   next_fields;
  logic      unused_fields;
  logic      next_ptp;
  logic      next_udp;
  logic      next_malformed;
  logic      next_short;
  logic      next_ts_used;
  logic      next_req_used;
  gq_class_t next_cls;

  // Classify at the last beat
  always_comb begin
    next_fields = fields_t'(field_next);
    // Report only the PTP nibbles of the first two header bytes
    unused_fields = ^{next_fields.transport, next_fields.minor};
    next_udp = frame_ip4 || frame_ip6;
    next_ptp    = frame_l2 || (next_udp && pres_next[P_DPORT]
        && (next_fields.dport == UDP_PTP_EVENT || next_fields.dport == UDP_PTP_GENERAL));

    next_ts_used = (next_fields.msg_type == MSG_SYNC) || (next_fields.msg_type == MSG_DELAY_REQ)
        || (next_fields.msg_type == MSG_FOLLOW_UP) || (next_fields.msg_type == MSG_DELAY_RESP);
    next_req_used = (next_fields.msg_type == MSG_DELAY_RESP);
    next_short = !pres_next[P_HEADER] || (next_ts_used && !pres_next[P_BODY_TS])
        || (next_req_used && !pres_next[P_REQ_PORT]);
    next_malformed = next_ptp && (next_short || (frame_ip4 && frame_ihl_bad)
        || next_fields.version != PTP_VERSION);

    next_cls.ptp = next_ptp;
    next_cls.malformed = next_malformed;
    next_cls.vlans = frame_vlans;
    next_cls.msg_type = next_ptp ? next_fields.msg_type : 4'h0;
    if (!next_ptp) next_cls.encap = ENCAP_NONE;
    else if (frame_l2) next_cls.encap = ENCAP_L2;
    else if (frame_ip4) next_cls.encap = ENCAP_UDP4;
    else next_cls.encap = ENCAP_UDP6;
  end

  // Hold the result until the next frame ends
  gq_parse_t result;

  always_comb begin
    result          = '0;
    result.cls      = next_cls;
    result.version  = next_fields.version;
    result.domain   = next_fields.domain;
    result.flags    = next_fields.flags;
    result.corr     = next_fields.corr;
    result.src_port = next_fields.src_port;
    result.seq_id   = next_fields.seq_id;
    result.body_ts  = next_fields.body_ts;
    result.req_port = next_fields.req_port;
    if (next_ptp) begin
      result.ptp_off  = {frame_off_idx, 2'b10};
      result.csum_off = {frame_off_idx, 2'b00};
    end
    result.csum_en = next_ptp && next_udp && pres_next[P_CSUM];
    result.csum    = next_fields.csum;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= s1_valid && s1_last;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) out_parse <= '{cls: '{encap: ENCAP_NONE, default: '0}, default: '0};
    else if (s1_valid && s1_last) out_parse <= result;
  end

endmodule
