// Continuous-time PHY and grandmaster models

package gq_gm_model;
  import gq_pkg::*;
  import gq_tb_pkg::*;
  import gq_frame_pkg::*;

  // 100GbE line and the core clock, in ns
  localparam real NS_PER_BYTE = 0.08;
  localparam int unsigned WIRE_OVERHEAD = 24;
  localparam real CLOCK_NS = 1000.0 / 600.0;
  localparam real UNITS_PER_NS = 65536.0;
  localparam real NS_PER_S_R = 1.0e9;
  localparam real TWO_32 = 4294967296.0;
  localparam real TWO_40 = 1099511627776.0;
  localparam int unsigned PHASE_BINS = 16;

  // Wire time from one start of frame to the next at line rate
  function automatic real wire_ns(int unsigned bytes);
    return real'(bytes + WIRE_OVERHEAD) * NS_PER_BYTE;
  endfunction

  // Uniform in [0, 1)
  function automatic real urand_real();
    int unsigned v;
    v = $urandom;
    return real'(v) / TWO_32;
  endfunction

  function automatic real incr_ns(logic [INCR_W-1:0] incr);
    return real'(incr) / TWO_40;
  endfunction

  // Time of day as integer seconds and real nanoseconds in [0, 1e9)
  typedef struct {
    longint sec;
    real    ns;
  } gq_rtime_t;

  function automatic gq_rtime_t rtime_norm(longint sec, real ns);
    gq_rtime_t r;
    real whole;
    whole = $floor(ns / NS_PER_S_R);
    r.sec = sec + longint'(whole);
    r.ns  = ns - whole * NS_PER_S_R;
    if (r.ns >= NS_PER_S_R) begin
      r.ns -= NS_PER_S_R;
      r.sec++;
    end
    if (r.ns < 0.0) begin
      r.ns += NS_PER_S_R;
      r.sec--;
    end
    return r;
  endfunction

  // Value of a captured timestamp relative to a base, in ns
  function automatic real ts_since(logic [47:0] sec, logic [29:0] ns, logic [31:0] frac,
                                   gq_rtime_t base);
    longint ds;
    ds = longint'(sec) - base.sec;
    return real'(ds) * NS_PER_S_R + (real'(ns) - base.ns) + real'(frac) / TWO_32;
  endfunction

  // PHY that derives lane and PCS correction from a start phase in continuous time
  class gq_ct_phy extends gq_phy_model;
    // local ns per true ns, kept current by the bench
    real rate = 1.0;
    real plan_phase[$];
    logic [1:0] got_lane[$];
    logic [15:0] got_pcs[$];
    int unsigned underruns = 0;
    int unsigned uncovered = 0;

    // Pick a random lane whose remainder fits the [0, 1) ns correction
    function bit derive(real phase_units, output logic [1:0] lane, output logic [15:0] pcs);
      int unsigned ok[$];
      longint rest[4];
      int unsigned pick;
      int unsigned draw;
      for (int l = 0; l < 4; l++) begin
        rest[l] = longint'(phase_units - real'(l) * real'(lane_time));
        if (rest[l] >= 0 && rest[l] <= 65535) ok.push_back(l);
      end
      lane = 2'd0;
      pcs  = 16'd0;
      if (ok.size() == 0) begin
        uncovered++;
        return 1'b0;
      end
      draw = $urandom;
      pick = ok[draw%ok.size()];
      lane = 2'(pick);
      pcs  = 16'(rest[pick]);
      return 1'b1;
    endfunction

    // Phase in true ns after the cycle start of the next first beat
    function void plan(real phase);
      plan_phase.push_back(phase);
    endfunction

    // The ingress driver asks here for the sideband of each first beat, one cycle ahead
    virtual function void random_start(output logic [1:0] lane, output logic [15:0] pcs);
      lane = 2'd0;
      pcs  = 16'd0;
      if (plan_phase.size() == 0) begin
        underruns++;
        return;
      end
      void'(derive(plan_phase.pop_front() * rate * 65536.0, lane, pcs));
      got_lane.push_back(lane);
      got_pcs.push_back(pcs);
    endfunction

    // Lanes that some phase of a cycle of the given length can use
    function int unsigned lanes_reachable(real cycle_units);
      int unsigned n = 0;
      for (int l = 0; l < 4; l++) if (real'(l) * real'(lane_time) < cycle_units) n = l + 1;
      return n;
    endfunction
  endclass

  // Grandmaster with a perfect clock: its time is true time plus a base
  class gq_gm;
    gq_rtime_t base;
    logic [79:0] port_id;
    logic [7:0] domain;
    real link_free = 0.0;
    int unsigned sent = 0;

    function new(gq_rtime_t base, logic [79:0] port_id, logic [7:0] domain);
      this.base = base;
      this.port_id = port_id;
      this.domain = domain;
    endfunction

    function gq_rtime_t time_at(real t);
      return rtime_norm(base.sec, base.ns + t);
    endfunction

    // Departure on the grandmaster's own link, which serializes its frames
    function real depart(real want, int unsigned bytes);
      real t = (want > link_free) ? want : link_free;
      link_free = t + wire_ns(bytes);
      sent++;
      return t;
    endfunction

    // Wire timestamp and the sub-nanosecond rest in 2^-16 ns
    function void split(gq_rtime_t g, output logic [79:0] on_wire, output longint sub_units);
      real whole = $floor(g.ns);
      logic [31:0] ns_int = 32'(longint'(whole));
      sub_units = longint'((g.ns - whole) * UNITS_PER_NS);
      on_wire   = {48'(g.sec), ns_int};
    endfunction

    function gq_frame_spec message(logic [3:0] msg_type, logic [15:0] seq);
      gq_frame_spec s = new();
      s.encap = ENCAP_L2;
      s.vlans = 0;
      s.msg_type = msg_type;
      s.seq = seq;
      s.domain = domain;
      s.src_port = port_id;
      s.src_mac = 48'h0200_00AA_0001;
      s.flags = (msg_type == MSG_SYNC) ? 16'h0200 : 16'h0000;
      s.udp_dport = (msg_type == MSG_SYNC) ? UDP_PTP_EVENT : UDP_PTP_GENERAL;
      return s;
    endfunction

    function gq_frame_spec sync(logic [15:0] seq);
      return message(MSG_SYNC, seq);
    endfunction

    // Follow_Up with t1 in the body and its fraction in the correction
    function gq_frame_spec follow_up(logic [15:0] seq, gq_rtime_t t1);
      gq_frame_spec s = message(MSG_FOLLOW_UP, seq);
      logic [79:0] on_wire;
      longint sub;
      split(t1, on_wire, sub);
      s.body_ts = on_wire;
      s.corr = 64'(sub);
      return s;
    endfunction

    // Delay_Resp with t4 in the body and its fraction taken off the correction
    function gq_frame_spec delay_resp(logic [15:0] seq, logic [79:0] requester, gq_rtime_t t4);
      gq_frame_spec s = message(MSG_DELAY_RESP, seq);
      logic [79:0] on_wire;
      longint sub;
      split(t4, on_wire, sub);
      s.body_ts = on_wire;
      s.req_port = requester;
      s.corr = 64'(-sub);
      return s;
    endfunction
  endclass

endpackage
