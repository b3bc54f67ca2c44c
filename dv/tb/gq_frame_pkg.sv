// Frame builders, parser model and stream agents

package gq_frame_pkg;
  import gq_pkg::*;
  import gq_tb_pkg::*;

  typedef logic [7:0] gq_bytes_t[$];

  localparam int unsigned PTP_BODY_TS_LEN = 10;
  localparam int unsigned PORT_ID_LEN = 10;
  localparam longint unsigned NS_PER_SEC_L = 64'd1_000_000_000;

  // Reference parse result, written from the parser section of the specification
  typedef struct {
    bit          ptp;
    bit          malformed;
    gq_encap_e   encap;
    int unsigned vlans;
    logic [3:0]  msg_type;
    logic [3:0]  version;
    logic [7:0]  domain;
    logic [15:0] flags;
    logic [63:0] corr;
    logic [79:0] src_port;
    logic [15:0] seq;
    logic [79:0] body_ts;
    logic [79:0] req_port;
    int          ptp_off;
    bit          csum_en;
    int          csum_off;
    logic [15:0] csum;
    int unsigned ihl;
  } gq_pm_t;

  // Helpers on byte queues
  function automatic logic [7:0] byte_at(const ref gq_bytes_t b, input int idx);
    if (idx >= 0 && idx < b.size()) return b[idx];
    return 8'h00;
  endfunction

  function automatic logic [79:0] get_field(const ref gq_bytes_t b, input int off, input int len);
    logic [79:0] value = '0;
    for (int i = 0; i < len; i++) value = {value[71:0], byte_at(b, off + i)};
    return value;
  endfunction

  function automatic void put_field(ref gq_bytes_t b, input int off, input int len,
                                    input logic [79:0] value);
    for (int i = 0; i < len; i++) begin
      if (off + i < b.size()) b[off+i] = value[8*(len-1-i)+:8];
    end
  endfunction

  function automatic void push_field(ref gq_bytes_t b, input int len, input logic [79:0] value);
    for (int i = 0; i < len; i++) b.push_back(value[8*(len-1-i)+:8]);
  endfunction

  function automatic bit bytes_equal(const ref gq_bytes_t a, const ref gq_bytes_t b);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) if (a[i] !== b[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic string bytes_hex(const ref gq_bytes_t b, input int max_len = 160);
    string s = "";
    foreach (b[i]) begin
      if (i >= max_len) begin
        s = {s, "..."};
        break;
      end
      s = {s, $sformatf("%02x", b[i])};
    end
    return s;
  endfunction

  // One's complement arithmetic
  function automatic logic [15:0] ones_add(input logic [15:0] a, input logic [15:0] b);
    logic [16:0] sum = {1'b0, a} + {1'b0, b};
    return sum[15:0] + {15'd0, sum[16]};
  endfunction

  function automatic logic [15:0] ones_sum(const ref gq_bytes_t b, input int off, input int len,
                                           input logic [15:0] start);
    logic [15:0] s = start;
    for (int i = 0; i < len; i += 2)
    s = ones_add(s, {byte_at(b, off + i), (i + 1 < len) ? byte_at(b, off + i + 1) : 8'h00});
    return s;
  endfunction

  // Saturating signed add of two 64-bit values given as 66-bit signed sums
  function automatic logic [63:0] sat64(input logic signed [65:0] exact);
    if (exact > 66'sh0_7FFF_FFFF_FFFF_FFFF) return 64'h7FFF_FFFF_FFFF_FFFF;
    if (exact < -66'sh0_8000_0000_0000_0000) return 64'h8000_0000_0000_0000;
    return exact[63:0];
  endfunction

  // Timestamp plus a signed adjustment in 2^-16 ns, normalized, seconds modulo 2^48
  function automatic gq_ts_t ts_adjust(input logic [47:0] sec, input logic [29:0] ns,
                                       input logic [31:0] frac, input longint adjust);
    logic signed [95:0] sub_ns;
    logic signed [95:0] second = 96'(NS_PER_SEC_L) <<< 32;
    logic [47:0] s = sec;
    gq_ts_t result;
    sub_ns = (96'(ns) <<< 32) + 96'(frac) + (96'(signed'(adjust)) <<< 16);
    while (sub_ns < 0) begin
      sub_ns += second;
      s -= 48'd1;
    end
    while (sub_ns >= second) begin
      sub_ns -= second;
      s += 48'd1;
    end
    result.sec  = s;
    result.ns   = 30'(sub_ns >>> 32);
    result.frac = sub_ns[31:0];
    return result;
  endfunction

  function automatic string ts_str(input gq_ts_t t);
    return $sformatf("%0d.%09d+%08x", t.sec, t.ns, t.frac);
  endfunction

  // Parser model
  function automatic gq_pm_t parse_frame(const ref gq_bytes_t b);
    gq_pm_t p;
    int n = b.size();
    int off = 12;
    logic [15:0] etype;
    int udp = -1;
    int msg_len;
    p = '{
        ptp: 0,
        malformed: 0,
        encap: ENCAP_NONE,
        vlans: 0,
        msg_type: 0,
        version: 0,
        domain: 0,
        flags: 0,
        corr: 0,
        src_port: 0,
        seq: 0,
        body_ts: 0,
        req_port: 0,
        ptp_off: -1,
        csum_en: 0,
        csum_off: -1,
        csum: 0,
        ihl: 0
    };
    if (n < 14) return p;
    etype = get_field(b, off, 2);
    // A tag counts once its TPID is held, and the EtherType after it only when both its bytes are
    while (p.vlans < 2 && (etype == ETH_VLAN_C || etype == ETH_VLAN_S)) begin
      off += 4;
      p.vlans++;
      if (n < off + 2) return p;
      etype = get_field(b, off, 2);
    end
    off += 2;
    if (etype == ETH_PTP) begin
      p.ptp = 1;
      p.encap = ENCAP_L2;
      p.ptp_off = off;
    end else if (etype == ETH_IPV4) begin
      logic [ 7:0] proto;
      logic [15:0] frag;
      if (n < off + 20) return p;
      p.ihl = b[off] & 8'h0F;
      proto = b[off+9];
      frag  = get_field(b, off + 6, 2);
      if (proto != 8'd17 || frag[13] || frag[12:0] != 0) return p;
      udp = off + 4 * p.ihl;
      if (n < udp + 4) return p;
      if (!(get_field(b, udp + 2, 2) inside {UDP_PTP_EVENT, UDP_PTP_GENERAL})) return p;
      p.ptp = 1;
      p.encap = ENCAP_UDP4;
      p.malformed = (p.ihl < 5);
    end else if (etype == ETH_IPV6) begin
      if (n < off + 40) return p;
      if (b[off+6] != 8'd17) return p;
      udp = off + 40;
      if (n < udp + 4) return p;
      if (!(get_field(b, udp + 2, 2) inside {UDP_PTP_EVENT, UDP_PTP_GENERAL})) return p;
      p.ptp   = 1;
      p.encap = ENCAP_UDP6;
    end else begin
      return p;
    end
    if (udp >= 0) begin
      p.ptp_off = udp + 8;
      p.csum_en = 1;
      p.csum_off = udp + 6;
      p.csum = get_field(b, udp + 6, 2);
    end
    off = p.ptp_off;
    p.msg_type = byte_at(b, off) & 8'h0F;
    p.version = byte_at(b, off + 1) & 8'h0F;
    p.domain = byte_at(b, off + 4);
    p.flags = get_field(b, off + PTP_OFF_FLAGS, 2);
    p.corr = get_field(b, off + PTP_OFF_CORR, 8);
    p.src_port = get_field(b, off + PTP_OFF_SRC_PORT, 10);
    p.seq = get_field(b, off + PTP_OFF_SEQ, 2);
    p.body_ts = get_field(b, off + PTP_OFF_BODY_TS, 10);
    p.req_port = get_field(b, off + PTP_OFF_REQ_PORT, 10);
    msg_len = PTP_HDR_LEN;
    if (p.msg_type inside {MSG_SYNC, MSG_DELAY_REQ, MSG_FOLLOW_UP}) msg_len = 44;
    if (p.msg_type == MSG_DELAY_RESP) msg_len = 54;
    if (n < off + PTP_HDR_LEN) p.msg_type = byte_at(b, off) & 8'h0F;
    if (n < off + msg_len) p.malformed = 1;
    if (p.version != 4'd2) p.malformed = 1;
    return p;
  endfunction

  // Only PTP frames can be held in the rewrite pipe
  function automatic bit may_hold(const ref gq_bytes_t b);
    gq_pm_t p = parse_frame(b);
    return p.ptp;
  endfunction

  function automatic gq_class_t class_of(input gq_pm_t p);
    gq_class_t c;
    c.ptp = p.ptp;
    c.malformed = p.malformed;
    c.encap = p.ptp ? p.encap : ENCAP_NONE;
    c.vlans = 2'(p.vlans);
    c.msg_type = p.ptp ? p.msg_type : 4'd0;
    return c;
  endfunction

  function automatic bit is_two_step_sync(input gq_pm_t p);
    return p.ptp && !p.malformed && p.msg_type == MSG_SYNC && p.flags[FLAG_TWO_STEP];
  endfunction

  // Incremental UDP checksum over the changed words of one PTP region
  function automatic logic [15:0] csum_words(input logic [15:0] csum, const ref gq_bytes_t old_b,
                                             const ref gq_bytes_t new_b, input int off,
                                             input int len);
    logic [15:0] s = ~csum;
    for (int i = 0; i < len; i += 2) begin
      logic [15:0] m = {byte_at(old_b, off + i), byte_at(old_b, off + i + 1)};
      logic [15:0] m_new = {byte_at(new_b, off + i), byte_at(new_b, off + i + 1)};
      if (m !== m_new) begin
        s = ones_add(s, ~m);
        s = ones_add(s, m_new);
      end
    end
    return ~s;
  endfunction

  // Write correctionField and optionally the body timestamp, then fix the checksum
  function automatic gq_bytes_t rewrite_ptp(const ref gq_bytes_t b, input gq_pm_t p,
                                            input logic [63:0] new_corr, input bit write_ts,
                                            input logic [79:0] new_ts);
    gq_bytes_t nb = b;
    logic [15:0] c;
    put_field(nb, p.ptp_off + PTP_OFF_CORR, 8, 80'(new_corr));
    if (write_ts) put_field(nb, p.ptp_off + PTP_OFF_BODY_TS, 10, new_ts);
    if (p.csum_en && !(p.encap == ENCAP_UDP4 && p.csum == 16'h0000)) begin
      c = csum_words(p.csum, b, nb, p.ptp_off + PTP_OFF_CORR, 8);
      c = csum_words(c, b, nb, p.ptp_off + PTP_OFF_BODY_TS, PTP_BODY_TS_LEN);
      if (c == 16'h0000) c = 16'hFFFF;
      put_field(nb, p.csum_off, 2, 80'(c));
    end
    return nb;
  endfunction

  localparam logic [31:0] NS_PER_SEC = 32'd1_000_000_000;

  // Random helpers on $urandom, each draw in its own call
  function automatic int unsigned urange(int unsigned lo, int unsigned hi);
    int unsigned draw;
    if (hi <= lo) return lo;
    draw = $urandom;
    return lo + (draw % (hi - lo + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    int unsigned draw;
    draw = $urandom;
    return (draw % 100) < percent;
  endfunction

  function automatic bit chance_per_mille(int unsigned per_mille);
    int unsigned draw;
    draw = $urandom;
    return (draw % 1000) < per_mille;
  endfunction

  function automatic logic [63:0] urand64();
    int unsigned high;
    int unsigned low;
    high = $urandom;
    low  = $urandom;
    return {high, low};
  endfunction

  function automatic logic [7:0] urand_byte();
    int unsigned draw;
    draw = $urandom;
    return draw[7:0];
  endfunction

  // Header stack and PTP fields of a generated frame
  class gq_frame_spec;
    rand gq_encap_e           encap             = ENCAP_L2;
    bit                       non_ptp           = 0;
    rand int unsigned         vlans             = 0;
    rand logic        [ 15:0] tpid         [2]  = '{ETH_VLAN_S, ETH_VLAN_C};
    rand logic        [ 15:0] tci          [2]  = '{16'h0064, 16'h00C8};
    rand int unsigned         ihl               = 5;
    int unsigned              ihl_field         = 5;
    bit                       ipv4_frag         = 0;
    logic             [  7:0] ip_proto          = 8'd17;
    rand logic        [ 15:0] udp_dport         = UDP_PTP_EVENT;
    rand bit                  udp_zero_csum     = 0;
    rand logic        [ 15:0] ethertype         = 16'h0800;
    logic             [ 47:0] dst_mac           = 48'h011B_1900_0000;
    logic             [ 47:0] src_mac           = 48'h0200_0000_0001;
    logic             [ 31:0] ip4_src           = 32'hC0A8_0001;
    logic             [ 31:0] ip4_dst           = 32'hE000_0181;
    logic             [127:0] ip6_src           = 128'hFE80_0000_0000_0000_0000_00FF_FE00_0001;
    logic             [127:0] ip6_dst           = 128'hFF0E_0000_0000_0000_0000_0000_0000_0181;
    rand logic        [  3:0] msg_type          = MSG_SYNC;
    logic             [  3:0] version           = 4'd2;
    rand logic        [  7:0] domain            = 8'd0;
    rand logic        [ 15:0] flags             = 16'h0200;
    rand logic        [ 63:0] corr              = 64'd0;
    logic             [ 31:0] type_specific     = 32'd0;
    rand logic        [ 79:0] src_port          = 80'h0;
    rand logic        [ 15:0] seq               = 16'd0;
    rand logic        [ 79:0] body_ts           = 80'h0;
    rand logic        [ 79:0] req_port          = 80'h0;
    rand int unsigned         payload_extra     = 0;
    int unsigned              pad_to            = 60;
    int                       truncate_to       = -1;
    logic             [  7:0] payload      [$];
    // domain that most random frames use
    logic             [  7:0] home_domain       = 8'd0;

    // Legal header stacks
    constraint c_stack {
      encap != ENCAP_NONE;
      vlans <= 2;
      foreach (tpid[i]) tpid[i] inside {ETH_VLAN_C, ETH_VLAN_S};
      if (encap == ENCAP_UDP4)
      ihl inside {[5 : 15]};
      else
      ihl == 5;
      if (encap != ENCAP_UDP4) udp_zero_csum == 1'b0;
      payload_extra <= 1400;
    }

    constraint c_encap_mix {
      encap dist {
        ENCAP_L2   := 3,
        ENCAP_UDP4 := 4,
        ENCAP_UDP6 := 3
      };
    }

    constraint c_tag_mix {
      vlans dist {
        0 := 2,
        1 := 1,
        2 := 2
      };
      foreach (tpid[i])
      tpid[i] dist {
        ETH_VLAN_C := 1,
        ETH_VLAN_S := 1
      };
    }

    constraint c_ihl_mix {
      if (encap == ENCAP_UDP4)
      ihl dist {
        5 := 3,
        [6 : 14] :/ 4,
        15 := 3
      };
      if (encap == ENCAP_UDP4)
      udp_zero_csum dist {
        1'b0 := 9,
        1'b1 := 1
      };
    }

    // PTP message fields
    constraint c_ptp {
      udp_dport inside {UDP_PTP_EVENT, UDP_PTP_GENERAL};
      msg_type inside {MSG_SYNC, MSG_DELAY_REQ, MSG_PDELAY_REQ, MSG_PDELAY_RESP, MSG_FOLLOW_UP,
                       MSG_DELAY_RESP, MSG_PDELAY_RESP_FUP, MSG_ANNOUNCE, MSG_SIGNALING,
                       MSG_MANAGEMENT};
      body_ts[31:0] < NS_PER_SEC;
    }

    constraint c_domain_mix {
      domain dist {
        home_domain := 9,
        [8'd0 : 8'd255] :/ 1
      };
    }

    constraint c_flags_mix {
      if (msg_type == MSG_SYNC)
      flags[FLAG_TWO_STEP] dist {
        1'b1 := 9,
        1'b0 := 1
      };
    }

    // sequenceId piles up on both sides of the wrap
    constraint c_seq_mix {
      seq dist {
        [16'd65533 : 16'd65535] :/ 2,
        [16'd0 : 16'd2] :/ 2,
        [16'd3 : 16'd65532] :/ 6
      };
    }

    // correctionField at and near both saturation limits and around zero
    constraint c_corr_mix {
      corr dist {
        64'h7FFF_FFFF_FFFF_FFFF := 1,
        [64'h7FFF_FFFF_FFFF_0000 : 64'h7FFF_FFFF_FFFF_FFFE] :/ 1,
        64'h8000_0000_0000_0000 := 1,
        [64'h8000_0000_0000_0001 : 64'h8000_0000_0000_FFFF] :/ 1,
        [64'h0 : 64'hFFFF] :/ 2,
        [64'hFFFF_FFFF_FFFF_0000 : 64'hFFFF_FFFF_FFFF_FFFF] :/ 2,
        [64'h1_0000 : 64'h7FFF_FFFF_FFFE_FFFF] :/ 1,
        [64'h8000_0000_0001_0000 : 64'hFFFF_FFFF_FFFE_FFFF] :/ 1
      };
    }

    // Body timestamp nanoseconds next to the rollover at one billion
    constraint c_body_mix {
      body_ts[31:0] dist {
        [32'd999_999_990 : 32'd999_999_999] :/ 3,
        [32'd0 : 32'd9] :/ 3,
        [32'd10 : 32'd999_999_989] :/ 4
      };
    }

    constraint c_payload_mix {
      payload_extra dist {
        0 := 6,
        [1 : 32] :/ 2,
        [33 : 400] :/ 2
      };
    }

    // Size and fill the payload here, because the solver mishandles array sizes
    function void post_randomize();
      ihl_field = ihl;
      non_ptp   = (encap == ENCAP_NONE);
      payload.delete();
      repeat (payload_extra) payload.push_back(urand_byte());
    endfunction

    function int unsigned msg_len();
      case (msg_type)
        MSG_SYNC, MSG_DELAY_REQ, MSG_FOLLOW_UP: return 44;
        MSG_DELAY_RESP, MSG_PDELAY_REQ, MSG_PDELAY_RESP, MSG_PDELAY_RESP_FUP: return 54;
        MSG_ANNOUNCE: return 64;
        MSG_MANAGEMENT: return 48;
        default: return 44;
      endcase
    endfunction

    function logic [7:0] control_field();
      case (msg_type)
        MSG_SYNC: return 8'd0;
        MSG_DELAY_REQ: return 8'd1;
        MSG_FOLLOW_UP: return 8'd2;
        MSG_DELAY_RESP: return 8'd3;
        MSG_MANAGEMENT: return 8'd4;
        default: return 8'd5;
      endcase
    endfunction

    function gq_bytes_t ptp_message();
      gq_bytes_t   m;
      int unsigned len = msg_len() + payload_extra;
      m.push_back({4'h0, msg_type});
      m.push_back({4'h0, version});
      push_field(m, 2, 80'(len));
      m.push_back(domain);
      m.push_back(8'h00);
      push_field(m, 2, 80'(flags));
      push_field(m, 8, 80'(corr));
      push_field(m, 4, 80'(type_specific));
      push_field(m, 10, src_port);
      push_field(m, 2, 80'(seq));
      m.push_back(control_field());
      m.push_back(8'h7F);
      push_field(m, 10, body_ts);
      if (len >= 54) push_field(m, 10, req_port);
      for (int k = 0; m.size() < len; k++)
      m.push_back((k < payload.size()) ? payload[k] : 8'(m.size()));
      return m;
    endfunction

    function gq_bytes_t build();
      gq_bytes_t b;
      gq_bytes_t m;
      int ip_off;
      int udp_off;
      push_field(b, 6, 80'(dst_mac));
      push_field(b, 6, 80'(src_mac));
      for (int i = 0; i < vlans; i++) begin
        push_field(b, 2, 80'(tpid[i]));
        push_field(b, 2, 80'(tci[i]));
      end
      m = ptp_message();
      if (non_ptp && encap == ENCAP_NONE) begin
        push_field(b, 2, 80'(ethertype));
        foreach (m[i]) b.push_back(m[i]);
      end else if (encap == ENCAP_L2) begin
        push_field(b, 2, 80'(ETH_PTP));
        foreach (m[i]) b.push_back(m[i]);
      end else if (encap == ENCAP_UDP4) begin
        int unsigned hdr_len = 4 * ((ihl < 5) ? 5 : ihl);
        logic [15:0] ip_csum;
        push_field(b, 2, 80'(ETH_IPV4));
        ip_off = b.size();
        b.push_back({4'h4, 4'(ihl_field)});
        b.push_back(8'h00);
        push_field(b, 2, 80'(hdr_len + 8 + m.size()));
        push_field(b, 2, 80'(16'h1234 + seq));
        push_field(b, 2, 80'(ipv4_frag ? 16'h2000 : 16'h0000));
        b.push_back(8'd1);
        b.push_back(ip_proto);
        push_field(b, 2, 80'h0);
        push_field(b, 4, 80'(ip4_src));
        if (ihl_field == 4) push_field(b, 4, 80'({ip4_dst[31:16], udp_dport}));
        else push_field(b, 4, 80'(ip4_dst));
        for (int i = 20; i < hdr_len; i++) b.push_back((i == hdr_len - 1) ? 8'h00 : 8'h01);
        ip_csum = ~ones_sum(b, ip_off, hdr_len, 16'h0);
        put_field(b, ip_off + 10, 2, 80'(ip_csum));
        udp_off = b.size();
        push_field(b, 2, 80'(UDP_PTP_EVENT));
        push_field(b, 2, 80'(udp_dport));
        push_field(b, 2, 80'(8 + m.size()));
        push_field(b, 2, 80'h0);
        foreach (m[i]) b.push_back(m[i]);
        if (!udp_zero_csum) begin
          logic [15:0] s = 16'h0;
          s = ones_sum(b, ip_off + 12, 8, s);
          s = ones_add(s, 16'(ip_proto));
          s = ones_add(s, 16'(8 + m.size()));
          s = ones_sum(b, udp_off, 8 + m.size(), s);
          s = ~s;
          if (s == 16'h0) s = 16'hFFFF;
          put_field(b, udp_off + 6, 2, 80'(s));
        end
      end else begin
        push_field(b, 2, 80'(ETH_IPV6));
        ip_off = b.size();
        push_field(b, 4, 80'h6000_0000);
        push_field(b, 2, 80'(8 + m.size()));
        b.push_back(ip_proto);
        b.push_back(8'd1);
        push_field(b, 8, 80'(ip6_src[127:64]));
        push_field(b, 8, 80'(ip6_src[63:0]));
        push_field(b, 8, 80'(ip6_dst[127:64]));
        push_field(b, 8, 80'(ip6_dst[63:0]));
        udp_off = b.size();
        push_field(b, 2, 80'(UDP_PTP_EVENT));
        push_field(b, 2, 80'(udp_dport));
        push_field(b, 2, 80'(8 + m.size()));
        push_field(b, 2, 80'h0);
        foreach (m[i]) b.push_back(m[i]);
        if (!udp_zero_csum) begin
          logic [15:0] s = 16'h0;
          s = ones_sum(b, ip_off + 8, 32, s);
          s = ones_add(s, 16'(8 + m.size()));
          s = ones_add(s, 16'(ip_proto));
          s = ones_sum(b, udp_off, 8 + m.size(), s);
          s = ~s;
          if (s == 16'h0) s = 16'hFFFF;
          put_field(b, udp_off + 6, 2, 80'(s));
        end
      end
      while (b.size() < pad_to) b.push_back(8'h00);
      if (truncate_to >= 0) while (b.size() > truncate_to) void'(b.pop_back());
      return b;
    endfunction
  endclass

  // Frame that the parser must not take for PTP
  class gq_other_spec extends gq_frame_spec;
    rand int unsigned length;

    constraint c_other {
      encap dist {
        ENCAP_NONE := 2,
        ENCAP_UDP4 := 1,
        ENCAP_UDP6 := 1
      };
      vlans <= 2;
      foreach (tpid[i]) tpid[i] inside {ETH_VLAN_C, ETH_VLAN_S};
      ihl == 5;
      udp_zero_csum == 1'b0;
      ethertype inside {16'h0806, 16'h88CC, 16'h88B5, 16'h22F0};
      !(udp_dport inside {UDP_PTP_EVENT, UDP_PTP_GENERAL});
      length dist {
        [ 60 :   64] :/ 3,
        [ 65 :  300] :/ 4,
        [301 : 1500] :/ 3
      };
      payload_extra == ((length > 120) ? length - 120 : 0);
    }

    function new();
      c_stack.constraint_mode(0);
      c_encap_mix.constraint_mode(0);
      c_ihl_mix.constraint_mode(0);
      c_ptp.constraint_mode(0);
      c_payload_mix.constraint_mode(0);
    endfunction

    function void post_randomize();
      super.post_randomize();
      pad_to = length;
    endfunction
  endclass

  // Delay_Req with the correction mix that the asymmetry rewrite needs
  class gq_dreq_spec extends gq_frame_spec;
    constraint c_dreq {msg_type == MSG_DELAY_REQ;}
  endclass

  // Follow_Up or Delay_Resp answering an event message, and when it is sent. The stack and key
  // come from the event after the draw, so only the answer's own fields are random.
  class gq_template_spec extends gq_frame_spec;
    gq_frame_spec event_spec;
    logic [79:0] responder;
    rand bit early;
    rand int unsigned delay;

    constraint c_timing {
      early dist {
        1'b1 := 3,
        1'b0 := 7
      };
      delay dist {
        [  0 :  20] :/ 3,
        [ 21 : 200] :/ 5,
        [201 : 400] :/ 2
      };
    }

    // Stay inside one template slot of 8 beats
    constraint c_template_size {
      payload_extra dist {
        0 := 7,
        [1 : 64] :/ 3
      };
    }

    function new(gq_frame_spec event_spec = null, logic [79:0] responder = '0);
      this.event_spec = event_spec;
      this.responder  = responder;
      c_payload_mix.constraint_mode(0);
      c_seq_mix.constraint_mode(0);
      c_domain_mix.constraint_mode(0);
      c_encap_mix.constraint_mode(0);
      c_tag_mix.constraint_mode(0);
    endfunction

    function void post_randomize();
      super.post_randomize();
      answer();
    endfunction

    // Take the stack and key of the event, also to answer a new event without a draw
    function void answer();
      if (event_spec == null) return;
      encap = event_spec.encap;
      vlans = event_spec.vlans;
      tpid = event_spec.tpid;
      tci = event_spec.tci;
      ihl = event_spec.ihl;
      ihl_field = event_spec.ihl_field;
      udp_zero_csum = udp_zero_csum && encap == ENCAP_UDP4;
      udp_dport = UDP_PTP_GENERAL;
      non_ptp = 0;
      seq = event_spec.seq;
      domain = event_spec.domain;
      if (event_spec.msg_type == MSG_DELAY_REQ) begin
        msg_type = MSG_DELAY_RESP;
        src_port = responder;
        req_port = event_spec.src_port;
      end else begin
        msg_type = MSG_FOLLOW_UP;
        src_port = event_spec.src_port;
      end
    endfunction
  endclass

  // One frame on a stream, with its driver controls and what was seen of it
  class gq_frame;
    static int unsigned        next_id        = 0;
    int unsigned               id;
    string                     name;
    gq_bytes_t                 data;
    // ingress sideband
    logic               [ 1:0] lane;
    logic               [15:0] pcs;
    bit                        err;
    // egress sideband
    bit                        tmpl;
    bit                        ts_req;
    // idle cycles before each beat
    int unsigned               gap       [$];
    // observation
    longint                    beat_cycle[$];
    bit                        gap_free;

    function new(string name = "");
      id = next_id++;
      this.name = name;
      lane = 0;
      pcs = 0;
      err = 0;
      tmpl = 0;
      ts_req = 0;
      gap_free = 1;
    endfunction

    function int unsigned beats();
      return (data.size() + KEEP_W - 1) / KEEP_W;
    endfunction

    function void beat(int unsigned index, output logic [DATA_W-1:0] tdata,
                       output logic [KEEP_W-1:0] tkeep, output bit last);
      tdata = '0;
      tkeep = '0;
      for (int i = 0; i < KEEP_W; i++) begin
        int o = index * KEEP_W + i;
        if (o < data.size()) begin
          tdata[8*i+:8] = data[o];
          tkeep[i] = 1'b1;
        end
      end
      last = (index + 1 == beats());
    endfunction

    function string describe();
      return $sformatf("frame %0d %s (%0d bytes)", id, name, data.size());
    endfunction
  endclass

  // Idle cycles in front of the beats of one frame
  // The draws of the pattern classes cost the solver a round for each bit that their weights
  // fix, so their fields are only as wide as their ranges
  typedef enum bit [1:0] {
    GAPS_NONE,
    GAPS_SPARSE,
    GAPS_EVERY_BEAT,
    GAPS_LONG
  } gq_gap_kind_e;

  class gq_gap_spec;
    rand gq_gap_kind_e kind;
    rand bit [5:0] ifg;
    rand bit [5:0] percent;
    rand bit [3:0] gap_max;

    constraint c_kind {
      kind dist {
        GAPS_NONE := 5,
        GAPS_SPARSE := 3,
        GAPS_EVERY_BEAT := 1,
        GAPS_LONG := 1
      };
    }

    constraint c_sizes {
      ifg dist {
        0 := 4,
        [1 : 6] :/ 4,
        [7 : 40] :/ 2
      };
      percent dist {
        [ 5 : 20] :/ 2,
        [21 : 60] :/ 1
      };
      gap_max dist {
        [1 :  3] :/ 2,
        [4 : 12] :/ 1
      };
    }

    // Draw one gap per beat of the frame from the pattern
    function void apply(gq_frame f);
      f.gap.delete();
      f.gap.push_back(ifg);
      for (int unsigned k = 1; k < f.beats(); k++) f.gap.push_back(next_gap());
    endfunction

    function int unsigned next_gap();
      case (kind)
        GAPS_SPARSE: return chance(percent) ? urange(1, gap_max) : 0;
        GAPS_EVERY_BEAT: return urange(1, gap_max);
        GAPS_LONG: return chance(percent) ? urange(gap_max + 8, gap_max + 40) : 0;
        default: return 0;
      endcase
    endfunction
  endclass

  // Ready pattern of a stream sink
  typedef enum bit [1:0] {
    READY_ALWAYS,
    READY_RANDOM,
    READY_BURSTS
  } gq_ready_kind_e;

  class gq_ready_spec;
    rand gq_ready_kind_e kind;
    rand bit [6:0] percent;
    rand bit [5:0] stall_per_mille;
    rand bit [5:0] stall_max;
    int unsigned stall_left = 0;
    int unsigned stall_cycles = 0;

    constraint c_kind {
      kind dist {
        READY_ALWAYS := 2,
        READY_RANDOM := 5,
        READY_BURSTS := 3
      };
    }

    constraint c_sizes {
      percent dist {
        [50 : 69] :/ 1,
        [70 : 89] :/ 2,
        [90 : 99] :/ 2
      };
      stall_per_mille inside {[2 : 60]};
      stall_max inside {[2 : 40]};
    }

    // Ready of the next cycle
    function bit next();
      bit ready = 1'b1;
      case (kind)
        READY_RANDOM: ready = chance(percent);
        READY_BURSTS: begin
          if (stall_left > 0) begin
            stall_left--;
            ready = 1'b0;
          end else if (chance_per_mille(stall_per_mille)) begin
            stall_left = urange(1, stall_max) - 1;
            ready = 1'b0;
          end else begin
            ready = chance(percent);
          end
        end
        default: ready = 1'b1;
      endcase
      if (!ready) stall_cycles++;
      return ready;
    endfunction

    function void post_randomize();
      stall_left = 0;
    endfunction
  endclass

  // Spread of the drawn frame fields, printed at the end of a random test
  class gq_spec_stats;
    string who;
    int unsigned frames = 0;
    int unsigned stack[3][3];
    int unsigned ihl[16];
    int unsigned tag_order[2];
    int unsigned zero_csum = 0;
    int unsigned seq_near_max = 0;
    int unsigned seq_near_zero = 0;
    int unsigned corr_max = 0;
    int unsigned corr_min = 0;
    int unsigned corr_near_max = 0;
    int unsigned corr_near_min = 0;
    int unsigned corr_near_zero = 0;
    int unsigned body_rollover = 0;
    int unsigned foreign_domain = 0;
    int unsigned one_step = 0;
    int unsigned payload[3];

    function new(string who);
      this.who = who;
    endfunction

    function void note(gq_frame_spec s);
      logic signed [63:0] corr = s.corr;
      if (s.encap == ENCAP_NONE || s.vlans > 2) return;
      frames++;
      stack[s.encap][s.vlans]++;
      if (s.encap == ENCAP_UDP4) ihl[s.ihl]++;
      if (s.encap == ENCAP_UDP4 && s.udp_zero_csum) zero_csum++;
      if (s.vlans == 2) tag_order[s.tpid[0]==ETH_VLAN_S]++;
      if (s.seq >= 16'd65533) seq_near_max++;
      if (s.seq <= 16'd2) seq_near_zero++;
      if (s.corr == 64'h7FFF_FFFF_FFFF_FFFF) corr_max++;
      else if (s.corr >= 64'h7FFF_FFFF_FFFF_0000 && s.corr[63] == 1'b0) corr_near_max++;
      if (s.corr == 64'h8000_0000_0000_0000) corr_min++;
      else if (s.corr <= 64'h8000_0000_0000_FFFF && s.corr[63] == 1'b1) corr_near_min++;
      if (corr >= -64'sd65536 && corr <= 64'sd65535) corr_near_zero++;
      if (s.body_ts[31:0] >= 32'd999_999_990 || s.body_ts[31:0] < 32'd10) body_rollover++;
      if (s.domain != s.home_domain) foreign_domain++;
      if (s.msg_type == MSG_SYNC && !s.flags[FLAG_TWO_STEP]) one_step++;
      payload[(s.payload_extra==0)?0 : (s.payload_extra<=32)?1 : 2]++;
    endfunction

    function void report();
      string names[3] = '{"L2", "UDP4", "UDP6"};
      string line = "";
      for (int e = 0; e < 3; e++)
      line = {line, $sformatf(" %s %0d/%0d/%0d", names[e], stack[e][0], stack[e][1], stack[e][2])};
      gq_report::info($sformatf("%s: %0d draws by stack and 0/1/2 tags:%s", who, frames, line));
      line = "";
      for (int i = 5; i <= 15; i++) line = {line, $sformatf(" %0d", ihl[i])};
      gq_report::info($sformatf(
                      "%s: IHL 5 to 15:%s, zero UDP checksum %0d, double tags C-S %0d S-C %0d",
                      who,
                      line,
                      zero_csum,
                      tag_order[0],
                      tag_order[1]
                      ));
      gq_report::info($sformatf(
                      "%s: sequenceId within 2 of 65535 %0d, within 2 of 0 %0d; body ns within 10 of a rollover %0d",
                      who,
                      seq_near_max,
                      seq_near_zero,
                      body_rollover
                      ));
      gq_report::info($sformatf(
                      "%s: correctionField at +max %0d, at -max %0d, within 2^16 of +max %0d, of -max %0d, of zero %0d",
                      who,
                      corr_max,
                      corr_min,
                      corr_near_max,
                      corr_near_min,
                      corr_near_zero
                      ));
      gq_report::info($sformatf(
                      "%s: foreign domain %0d, one-step Sync %0d, payload none/short/long %0d/%0d/%0d",
                      who,
                      foreign_domain,
                      one_step,
                      payload[0],
                      payload[1],
                      payload[2]
                      ));
    endfunction

    // Every stack and every weighted corner was drawn
    function void check_spread();
      for (int e = 0; e < 3; e++)
      for (int v = 0; v < 3; v++)
      gq_report::check(stack[e][v] > 0, $sformatf(
                       "%s: encapsulation %0d with %0d tags drawn", who, e, v));
      gq_report::check(ihl[5] > 0 && ihl[15] > 0, $sformatf("%s: IHL 5 and 15 drawn", who));
      gq_report::check(seq_near_max > 0 && seq_near_zero > 0, $sformatf(
                       "%s: sequenceIds next to the wrap drawn", who));
      gq_report::check(corr_max > 0 && corr_min > 0 && corr_near_zero > 0, $sformatf(
                       "%s: correctionField at both limits and near zero drawn", who));
      gq_report::check(body_rollover > 0, $sformatf(
                       "%s: body timestamps next to a rollover drawn", who));
    endfunction
  endclass

  // Append one received beat to a byte queue
  function automatic void append_beat(ref gq_bytes_t b, input logic [DATA_W-1:0] tdata,
                                      input logic [KEEP_W-1:0] tkeep);
    for (int i = 0; i < KEEP_W; i++) if (tkeep[i]) b.push_back(tdata[8*i+:8]);
  endfunction

  function automatic bit keep_ok(input logic [KEEP_W-1:0] tkeep, input bit last);
    if (!last) return tkeep == '1;
    if (tkeep == '0) return 1'b0;
    return (tkeep & (tkeep + 1'b1)) == '0;
  endfunction

  // PHY model: one start phase inside the cycle, as lane and PCS correction
  class gq_phy_model;
    int unsigned lane_time = 20'hA3D7;
    // clock period in 2^-16 ns, 1.6667 ns
    int unsigned period = 109227;

    function void place(input int unsigned phase, output logic [1:0] lane, output logic [15:0] pcs);
      int unsigned l = (lane_time == 0) ? 0 : phase / lane_time;
      if (l > 3) l = 3;
      lane = 2'(l);
      if (phase - l * lane_time > 16'hFFFF) pcs = 16'hFFFF;
      else pcs = 16'(phase - l * lane_time);
    endfunction

    virtual function void random_start(output logic [1:0] lane, output logic [15:0] pcs);
      place($urandom % period, lane, pcs);
    endfunction
  endclass

  // Ingress MAC: drives rx_in, never waits for a stall except in reset
  // The drivers use plain nonblocking assignments after each clock, not clocking block drives,
  // so their signals are defined from time zero and never depend on a random initial value.
  class gq_rx_driver;
    virtual gq_axis_vif #(.USER_W(RX_IN_USER_W)) vif;
    gq_frame queue[$];
    gq_phy_model phy;
    int unsigned gap_percent = 0;
    int unsigned gap_max = 3;
    int unsigned ifg_min = 0;
    int unsigned ifg_max = 0;
    bit busy = 0;
    bit abandon = 0;
    event taken;

    function new(virtual gq_axis_vif #(.USER_W(RX_IN_USER_W)) vif, gq_phy_model phy);
      this.vif = vif;
      this.phy = phy;
    endfunction

    function void idle();
      vif.tvalid <= 1'b0;
      vif.tdata  <= '0;
      vif.tkeep  <= '0;
      vif.tlast  <= 1'b0;
      vif.tuser  <= '0;
    endfunction

    function void send(gq_frame f);
      queue.push_back(f);
    endfunction

    task automatic run();
      idle();
      forever begin
        gq_frame f;
        while (queue.size() == 0) begin
          busy = 0;
          @(vif.cb);
        end
        busy = 1;
        f = queue.pop_front();
        ->taken;
        for (int unsigned k = 0; k < f.beats(); k++) begin
          logic [DATA_W-1:0] d;
          logic [KEEP_W-1:0] keep;
          bit last;
          int unsigned gap = (k < f.gap.size()) ? f.gap[k] : (k == 0 ? urange(
              ifg_min, ifg_max
          ) : (chance(
              gap_percent
          ) ? urange(
              1, gap_max
          ) : 0));
          gq_rx_in_user_t user;
          if (gap > 0) begin
            idle();
            repeat (gap) @(vif.cb);
          end
          f.beat(k, d, keep, last);
          if (k == 0) phy.random_start(f.lane, f.pcs);
          user.start = (k == 0);
          user.lane  = (k == 0) ? f.lane : 2'd0;
          user.pcs   = (k == 0) ? f.pcs : 16'd0;
          user.err   = last ? f.err : 1'b0;
          vif.tvalid <= 1'b1;
          vif.tdata  <= d;
          vif.tkeep  <= keep;
          vif.tlast  <= last;
          vif.tuser  <= user;
          do @(vif.cb); while (vif.cb.tready !== 1'b1 && !abandon);
          if (abandon) break;
        end
        idle();
        abandon = 0;
      end
    endtask
  endclass

  // Egress switch port: drives tx_in with gaps and honours tready
  class gq_tx_driver;
    virtual gq_axis_vif #(.USER_W(TX_IN_USER_W)) vif;
    gq_frame queue[$];
    int unsigned gap_percent = 0;
    int unsigned gap_max = 3;
    int unsigned ifg_min = 0;
    int unsigned ifg_max = 0;
    bit busy = 0;
    bit abandon = 0;
    event taken;

    function new(virtual gq_axis_vif #(.USER_W(TX_IN_USER_W)) vif);
      this.vif = vif;
    endfunction

    function void idle();
      vif.tvalid <= 1'b0;
      vif.tdata  <= '0;
      vif.tkeep  <= '0;
      vif.tlast  <= 1'b0;
      vif.tuser  <= '0;
    endfunction

    function void send(gq_frame f);
      queue.push_back(f);
    endfunction

    task automatic run();
      idle();
      forever begin
        gq_frame f;
        while (queue.size() == 0) begin
          busy = 0;
          @(vif.cb);
        end
        busy = 1;
        f = queue.pop_front();
        ->taken;
        for (int unsigned k = 0; k < f.beats(); k++) begin
          logic [DATA_W-1:0] d;
          logic [KEEP_W-1:0] keep;
          bit last;
          int unsigned gap = (k < f.gap.size()) ? f.gap[k] : (k == 0 ? urange(
              ifg_min, ifg_max
          ) : (chance(
              gap_percent
          ) ? urange(
              1, gap_max
          ) : 0));
          gq_tx_in_user_t user;
          if (gap > 0) begin
            idle();
            repeat (gap) @(vif.cb);
          end
          f.beat(k, d, keep, last);
          user.tmpl = (k == 0) ? f.tmpl : 1'b0;
          user.ts_req = (k == 0) ? f.ts_req : 1'b0;
          user.err = last ? f.err : 1'b0;
          vif.tvalid <= 1'b1;
          vif.tdata  <= d;
          vif.tkeep  <= keep;
          vif.tlast  <= last;
          vif.tuser  <= user;
          do @(vif.cb); while (vif.cb.tready !== 1'b1 && !abandon);
          if (abandon) break;
        end
        idle();
        abandon = 0;
      end
    endtask
  endclass

  // pcap writer for the rewritten frames
  class gq_pcap_writer;
    int fd = 0;
    int unsigned frames = 0;

    function void put32(int unsigned v);
      for (int i = 0; i < 4; i++) $fwrite(fd, "%c", v[8*i+:8]);
    endfunction

    function void put16(int unsigned v);
      for (int i = 0; i < 2; i++) $fwrite(fd, "%c", v[8*i+:8]);
    endfunction

    function void open(string path);
      fd = $fopen(path, "wb");
      if (fd == 0) begin
        gq_report::error({"cannot open pcap ", path});
        return;
      end
      put32(32'hA1B2_C3D4);
      put16(2);
      put16(4);
      put32(0);
      put32(0);
      put32(65535);
      put32(1);
    endfunction

    function void write(const ref gq_bytes_t b, input longint cycle);
      if (fd == 0) return;
      put32(int'(cycle / 1000000));
      put32(int'(cycle % 1000000));
      put32(b.size());
      put32(b.size());
      foreach (b[i]) $fwrite(fd, "%c", b[i]);
      frames++;
    endfunction

    function void close();
      if (fd != 0) $fclose(fd);
      fd = 0;
    endfunction
  endclass

endpackage
