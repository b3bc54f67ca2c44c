// Timestamp accuracy and closed-loop lock tests

package gq_lock_tests;
  import gq_pkg::*;
  import gq_tb_pkg::*;
  import gq_frame_pkg::*;
  import gq_time_model::*;
  import gq_gm_model::*;

  localparam logic [79:0] OWN_PORT = 80'h0011_22FF_FE33_4455_0001;
  localparam logic [79:0] GM_PORT = 80'hAABB_CCFF_FEDD_EEFF_0007;
  localparam logic [7:0] DOMAIN = 8'd24;
  localparam int unsigned TOD_HIST = 4096;

  // One ingress frame placed in continuous time
  class gq_rx_plan;
    gq_frame frame;
    real t_ref;
    longint cycle;
    real phase;
    logic [1:0] lane;
    logic [15:0] pcs;
    bit prime;
  endclass

  // Local time of one cycle
  typedef struct {
    bit          valid;
    logic [3:0]  epoch;
    logic [47:0] sec;
    logic [29:0] ns;
    logic [31:0] frac;
  } gq_tod_obs_t;

  // Stream agents and the continuous-time MAC and PHY around one instance
  class gq_ct_env;
    virtual gq_apb_vif apb_vif;
    virtual gq_axis_vif #(.USER_W(RX_IN_USER_W)) rx_in;
    virtual gq_axis_vif #(.USER_W(RX_OUT_USER_W)) rx_out;
    virtual gq_axis_vif #(.USER_W(TX_IN_USER_W)) tx_in;
    virtual gq_axis_vif #(.USER_W(TX_OUT_USER_W)) tx_out;
    virtual gq_port_vif port;

    string test_name;
    gq_apb_driver apb;
    gq_ct_phy phy;
    gq_rx_driver rxd;
    gq_tx_driver txd;

    longint cycle = 0;
    bit running = 0;
    real clock_true = CLOCK_NS;
    real rx_latency_true = 0.0;
    real tx_latency_true = 0.0;
    gq_tod_obs_t tod_now;
    gq_tod_obs_t tod_hist[TOD_HIST];

    // ingress placement
    gq_rx_plan rx_plan_q[$];
    gq_rx_plan rx_sent_q[$];
    gq_rx_plan rx_flight_q[$];
    longint rx_last_beat = -1;
    real rx_last_ref = -1.0e30;
    gq_bytes_t rxo_data;
    int unsigned rx_ready_pct = 90;
    int unsigned rx_stall_per_mille = 30;
    int unsigned rx_stall_max = 24;
    int unsigned rx_stall_left = 0;
    int unsigned rx_stall_cycles = 0;
    // beats in the pipe and the output buffer, at most
    longint rx_beats_in = 0;
    longint rx_beats_out = 0;
    int unsigned rx_hold_max = 40;
    // output buffer as the spec counts it, at the start of each cycle
    bit rx_in_beat[TOD_HIST];
    int rx_held[TOD_HIST];
    longint rx_entered = 0;
    int rx_held_peak = 0;
    int unsigned rx_lanes[4];
    int unsigned rx_bins[PHASE_BINS];

    // egress MAC
    bit txo_in_frame = 0;
    real tx_wire_free = 0.0;
    bit tx_may_start = 0;
    real tx_phase_next = 0.0;
    real tx_frac_next = 0.0;
    logic [1:0] tx_lane_next = 0;
    logic [15:0] tx_pcs_next = 0;
    real txo_wire;
    longint txo_cycle;
    logic [1:0] txo_lane;
    real txo_frac;
    gq_bytes_t txo_data;
    int unsigned tx_ready_pct = 85;
    // drawn sink patterns replace the fixed percentages when set
    gq_ready_spec rx_sink;
    gq_ready_spec tx_sink;
    int unsigned tx_lanes[4];
    int unsigned tx_bins[PHASE_BINS];
    int unsigned tx_wire_waits = 0;

    function new(string test_name, virtual gq_apb_vif apb_vif,
                 virtual gq_axis_vif #(.USER_W(RX_IN_USER_W)) rx_in,
                 virtual gq_axis_vif #(.USER_W(RX_OUT_USER_W)) rx_out,
                 virtual gq_axis_vif #(.USER_W(TX_IN_USER_W)) tx_in,
                 virtual gq_axis_vif #(.USER_W(TX_OUT_USER_W)) tx_out, virtual gq_port_vif port);
      this.test_name = test_name;
      this.apb_vif = apb_vif;
      this.rx_in = rx_in;
      this.rx_out = rx_out;
      this.tx_in = tx_in;
      this.tx_out = tx_out;
      this.port = port;
      apb = new(apb_vif);
      phy = new();
      rxd = new(rx_in, phy);
      txd = new(tx_in);
    endfunction

    // True time at the start of a cycle
    function real t_of(longint n);
      return real'(n) * clock_true;
    endfunction

    // Local nanoseconds per true nanosecond during a cycle
    virtual function real rate_at(longint n);
      return incr_ns(NOMINAL_INCR) / clock_true;
    endfunction

    // Hooks of the tests
    virtual function void on_cycle();
    endfunction

    virtual function void on_rx_frame(gq_rx_plan p, gq_rx_out_user_t user,
                                      const ref gq_bytes_t data);
    endfunction

    virtual function void on_rx_in_last(gq_rx_plan p);
    endfunction

    virtual function void on_tx_frame(const ref gq_bytes_t data, input bit err, input real on_wire,
                                      input longint capture);
    endfunction

    // Reset, then start the agents
    task automatic start(int unsigned reset_cycles = 8);
      // Assert reset and idle every input from time zero, without the clocking blocks
      port.rst_n = 1'b0;
      port.tx_ts_lane = '0;
      port.tx_ts_pcs = '0;
      port.pps_in = 1'b0;
      rx_out.tready = 1'b0;
      tx_out.tready = 1'b0;
      apb.idle();
      fork
        monitor();
        feeder();
        rxd.run();
        txd.run();
      join_none
      repeat (reset_cycles) @(port.cb);
      port.rst_n <= 1'b1;
      @(port.cb);
      running = 1;
      @(port.cb);
    endtask

    task automatic wait_cycles(longint n);
      repeat (n) @(port.cb);
    endtask

    task automatic watchdog(longint limit);
      fork
        begin
          repeat (limit) @(port.cb);
          gq_report::error($sformatf(
                           "watchdog: test %s still running after %0d cycles", test_name, limit));
          gq_report::finish(test_name);
        end
      join_none
    endtask

    // Cycle monitor, every port is sampled here
    task automatic monitor();
      forever begin
        @(port.cb);
        cycle++;
        tod_now.valid = port.cb.tod_valid;
        tod_now.epoch = port.cb.tod_epoch;
        tod_now.sec = port.cb.tod_sec;
        tod_now.ns = port.cb.tod_ns;
        tod_now.frac = port.cb.tod_frac;
        tod_hist[cycle%TOD_HIST] = tod_now;
        if (!running) continue;
        on_cycle();
        phy.rate = rate_at(cycle + 1);
        sample_rx_in();
        count_held();
        sample_rx_out();
        sample_tx_out();
        drive_next();
      end
    endtask

    // Place an ingress frame whose start passes the reference plane at true time t_ref
    function void plan_rx(gq_frame f, real t_ref, bit prime = 0);
      gq_rx_plan p = new();
      real arrive = t_ref + rx_latency_true;
      p.frame = f;
      p.t_ref = t_ref;
      p.prime = prime;
      p.cycle = longint'($floor(arrive / clock_true));
      p.phase = arrive - t_of(p.cycle);
      if (t_ref < rx_last_ref) gq_report::error("ingress frames planned out of order");
      rx_last_ref = t_ref;
      rx_plan_q.push_back(p);
    endfunction

    // Hand planned frames to the ingress driver so that each first beat lands in its cycle
    task automatic feeder();
      forever begin
        gq_rx_plan p;
        longint pickup;
        longint gap;
        @(negedge rx_in.clk);
        if (rx_plan_q.size() == 0 || rxd.queue.size() != 0) continue;
        p = rx_plan_q[0];
        // The driver takes a frame after the last beat of the one before, or at the next edge
        pickup = (rx_last_beat > cycle) ? rx_last_beat : cycle + 1;
        gap = p.cycle - pickup - 1;
        if (gap < 0) begin
          gq_report::error($sformatf(
                           "ingress frame for cycle %0d planned too late (cycle %0d, last beat %0d)",
                           p.cycle,
                           cycle,
                           rx_last_beat
                           ));
          void'(rx_plan_q.pop_front());
          continue;
        end
        void'(rx_plan_q.pop_front());
        p.frame.gap.delete();
        p.frame.gap.push_back(int'(gap));
        phy.plan(p.phase);
        rxd.send(p.frame);
        rx_sent_q.push_back(p);
        rx_last_beat = p.cycle + p.frame.beats() - 1;
      end
    endtask

    function void count_phase(ref int unsigned lanes[4], ref int unsigned phase_bins[PHASE_BINS],
                              input logic [1:0] lane, input real frac);
      int bin = int'($floor(frac * PHASE_BINS));
      if (bin < 0) bin = 0;
      if (bin >= PHASE_BINS) bin = PHASE_BINS - 1;
      lanes[lane]++;
      phase_bins[bin]++;
    endfunction

    // First beats on rx_in must land in their planned cycle with their planned sideband
    function void sample_rx_in();
      gq_rx_in_user_t user = rx_in.cb.tuser;
      gq_rx_plan p;
      if (rx_in.cb.tvalid && rx_in.cb.tready !== 1'b1)
        gq_report::error($sformatf("rx_in_tready low at cycle %0d", cycle));
      rx_in_beat[cycle%TOD_HIST] = rx_in.cb.tvalid && rx_in.cb.tready;
      if (rx_in.cb.tvalid && rx_in.cb.tready) rx_beats_in++;
      if (rx_in.cb.tvalid && rx_in.cb.tready && rx_in.cb.tlast && !user.start &&
          rx_flight_q.size() > 0)
        on_rx_in_last(rx_flight_q[$]);
      if (!(rx_in.cb.tvalid && rx_in.cb.tready && user.start)) return;
      if (rx_sent_q.size() == 0) begin
        gq_report::error($sformatf("unplanned first beat on rx_in at cycle %0d", cycle));
        return;
      end
      p = rx_sent_q.pop_front();
      if (phy.got_lane.size() > 0) begin
        p.lane = phy.got_lane.pop_front();
        p.pcs  = phy.got_pcs.pop_front();
      end
      gq_report::check(p.cycle == cycle && user.lane == p.lane && user.pcs == p.pcs, $sformatf(
                       "ingress first beat planned for cycle %0d lane %0d pcs %0d, seen %0d %0d %0d",
                       p.cycle,
                       p.lane,
                       p.pcs,
                       cycle,
                       user.lane,
                       user.pcs
                       ));
      count_phase(rx_lanes, rx_bins, p.lane, p.phase / clock_true);
      rx_flight_q.push_back(p);
      if (rx_in.cb.tlast) on_rx_in_last(p);
    endfunction

    // A beat enters the buffer D_RX cycles after rx_in; occupancy is taken before rx_out moves
    function void count_held();
      int held = int'(rx_entered - rx_beats_out);
      rx_held[cycle%TOD_HIST] = held;
      if (held > rx_held_peak) rx_held_peak = held;
      if (rx_in_beat[(cycle-D_RX)%TOD_HIST]) rx_entered++;
    endfunction

    function bit is_prefix(const ref gq_bytes_t part, const ref gq_bytes_t whole);
      if (part.size() > whole.size()) return 1'b0;
      foreach (part[i]) if (part[i] !== whole[i]) return 1'b0;
      return 1'b1;
    endfunction

    // Frames leave rx_out in order; a frame that is missing or cut is reported and skipped
    function void sample_rx_out();
      int hit = -1;
      if (!(rx_out.cb.tvalid && rx_out.cb.tready)) return;
      rx_beats_out++;
      append_beat(rxo_data, rx_out.cb.tdata, rx_out.cb.tkeep);
      if (!rx_out.cb.tlast) return;
      for (int i = 0; i < rx_flight_q.size() && i < 16; i++) begin
        if (is_prefix(rxo_data, rx_flight_q[i].frame.data)) begin
          hit = i;
          break;
        end
      end
      if (hit < 0) begin
        gq_report::error($sformatf("rx_out frame at cycle %0d matches no frame sent", cycle));
      end else begin
        gq_rx_plan p;
        gq_rx_out_user_t user = rx_out.cb.tuser;
        for (int i = 0; i < hit; i++) begin
          p = rx_flight_q.pop_front();
          gq_report::error($sformatf("%s never left rx_out", p.frame.describe()));
        end
        p = rx_flight_q.pop_front();
        if (rxo_data.size() != p.frame.data.size()) begin
          longint entry = p.cycle + (rxo_data.size() - 1) / KEEP_W + D_RX;
          gq_report::error($sformatf(
                           "rx_out frame at cycle %0d is %s cut to %0d bytes; its last beat entered the buffer in cycle %0d with %0d beats held",
                           cycle,
                           p.frame.describe(),
                           rxo_data.size(),
                           entry,
                           rx_held[entry%TOD_HIST]
                           ));
        end
        on_rx_frame(p, user, rxo_data);
      end
      rxo_data.delete();
    endfunction

    function void sample_tx_out();
      if (!(tx_out.cb.tvalid && tx_out.cb.tready)) return;
      if (!txo_in_frame) begin
        if (!tx_may_start)
          gq_report::error($sformatf("tx_out first beat at cycle %0d without a MAC phase", cycle));
        txo_in_frame = 1;
        txo_cycle = cycle;
        txo_wire = t_of(cycle) + tx_phase_next + tx_latency_true;
        txo_lane = tx_lane_next;
        txo_frac = tx_frac_next;
        txo_data.delete();
        count_phase(tx_lanes, tx_bins, txo_lane, txo_frac);
      end
      append_beat(txo_data, tx_out.cb.tdata, tx_out.cb.tkeep);
      if (tx_out.cb.tlast) begin
        txo_in_frame = 0;
        tx_wire_free = txo_wire + wire_ns(txo_data.size());
        on_tx_frame(txo_data, tx_out.cb.tuser[0], txo_wire, txo_cycle);
      end
    endfunction

    // Sinks and the MAC sideband of the next cycle
    function void drive_next();
      bit ready;
      longint next = cycle + 1;

      // rx_out: stall bursts and random single-cycle stalls, never filling the buffer
      if (rx_beats_in - rx_beats_out >= rx_hold_max) begin
        rx_stall_left = 0;
        if (rx_sink != null) rx_sink.stall_left = 0;
        ready = 1;
      end else if (rx_sink != null) begin
        ready = rx_sink.next();
      end else if (rx_stall_left > 0) begin
        rx_stall_left--;
        ready = 0;
      end else if (($urandom % 1000) < rx_stall_per_mille) begin
        rx_stall_left = urange(1, rx_stall_max) - 1;
        ready = 0;
      end else begin
        ready = chance(rx_ready_pct);
      end
      if (!ready) rx_stall_cycles++;
      rx_out.tready <= ready;

      // tx_out: a new frame may start only where the wire is free within the cycle
      tx_may_start = 0;
      if (txo_in_frame) begin
        ready = tx_ready_next();
      end else begin
        real earliest = tx_wire_free - tx_latency_true;
        real t_next = t_of(next);
        if (earliest >= t_next + clock_true) begin
          ready = 0;
          tx_wire_waits++;
        end else begin
          real phase_units;
          ready = tx_ready_next();
          if (earliest > t_next) tx_phase_next = earliest - t_next;
          else tx_phase_next = urand_real() * clock_true;
          tx_frac_next = tx_phase_next / clock_true;
          phase_units  = tx_phase_next * rate_at(next) * UNITS_PER_NS;
          if (!phy.derive(phase_units, tx_lane_next, tx_pcs_next))
            gq_report::error($sformatf("no lane covers an egress phase of %f ns", tx_phase_next));
          tx_may_start = ready;
        end
      end
      tx_out.tready   <= ready;
      port.tx_ts_lane <= tx_lane_next;
      port.tx_ts_pcs  <= tx_pcs_next;
    endfunction

    function bit tx_ready_next();
      return (tx_sink != null) ? tx_sink.next() : chance(tx_ready_pct);
    endfunction

    // Registers
    task automatic reg_write(logic [11:0] addr, logic [31:0] data);
      apb.write(addr, data);
    endtask

    task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
      apb.read(addr, data);
    endtask

    task automatic set_ctrl(gq_role_e role, bit drive_en, bit servo_en, bit hw_fup_en);
      logic [31:0] v = '0;
      v[1:0] = role;
      v[CTRL_DRIVE_EN] = drive_en;
      v[CTRL_SERVO_EN] = servo_en;
      v[CTRL_HW_FUP_EN] = hw_fup_en;
      reg_write(REG_CTRL, v);
    endtask

    task automatic set_identity();
      reg_write(REG_PORT_ID_HI, OWN_PORT[79:48]);
      reg_write(REG_PORT_ID_LO, OWN_PORT[47:16]);
      reg_write(REG_PORT_NUM, 32'(OWN_PORT[15:0]));
      reg_write(REG_PARENT_ID_HI, GM_PORT[79:48]);
      reg_write(REG_PARENT_ID_LO, GM_PORT[47:16]);
      reg_write(REG_PARENT_NUM, 32'(GM_PORT[15:0]));
      reg_write(REG_DOMAIN, 32'(DOMAIN));
    endtask

    // Set-time; returns the cycle in which tod_* shows the set value
    task automatic set_time(gq_tod_t value, output longint shown);
      longint access;
      reg_write(REG_SET_SEC_HI, 32'(value.sec[47:32]));
      reg_write(REG_SET_SEC_LO, value.sec[31:0]);
      reg_write(REG_SET_NS, 32'(value.ns));
      reg_write(REG_SET_FRAC, value.frac[39:8]);
      reg_write(REG_TIME_CMD, 32'(1 << CMD_SET_TIME));
      // The monitor has counted the access phase by the falling edge
      @(negedge port.clk);
      access = cycle;
      @(port.cb);
      shown = access + TOD_CMD_MAX + TBUS_CHIP_FLOPS + D_TOD;
    endtask

    task automatic read_counter(gq_counter_e c, output logic [31:0] value);
      reg_read(12'(REG_COUNTER0 + 4 * c), value);
    endtask

    function bit ingress_idle();
      return rx_plan_q.size() == 0 && rx_sent_q.size() == 0 && rx_flight_q.size() == 0;
    endfunction

    // Coverage of lanes and start phases over the cycle
    function void check_phases(string dir, const ref int unsigned lanes[4],
                               const ref int unsigned phase_bins[PHASE_BINS],
                               input real cycle_units);
      int unsigned reach = phy.lanes_reachable(cycle_units);
      string s = "";
      for (int l = 0; l < 4; l++) begin
        s = {s, $sformatf(" %0d", lanes[l])};
        if (l < reach) gq_report::check(lanes[l] > 0, $sformatf("%s: lane %0d never used", dir, l));
      end
      gq_report::info($sformatf("%s lanes used:%s (lanes 0 to %0d reachable)", dir, s, reach - 1));
      s = "";
      foreach (phase_bins[i]) begin
        s = {s, $sformatf(" %0d", phase_bins[i])};
        gq_report::check(phase_bins[i] > 0, $sformatf(
                         "%s: start phase bin %0d of %0d never hit", dir, i, PHASE_BINS));
      end
      gq_report::info($sformatf("%s start phases in %0d bins of the cycle:%s", dir, PHASE_BINS, s));
    endfunction
  endclass

  function automatic gq_frame make_frame(gq_frame_spec s, string name);
    gq_frame f = new(name);
    f.data = s.build();
    return f;
  endfunction

  function automatic gq_frame filler(int unsigned len, string name);
    gq_frame_spec s = new();
    s.non_ptp = 1;
    s.encap = ENCAP_NONE;
    s.ethertype = 16'h88B5;
    s.pad_to = len;
    return make_frame(s, name);
  endfunction

  // Length and mix of one burst of the accuracy tests, drawn on $urandom for speed
  class gq_acc_burst;
    int unsigned length;
    int unsigned filler_percent;
    int unsigned idle_tenths;
    real idle_ns;

    // Draw with the weights 1:3 for the length, 1:3 for the filler share and 1:3:1 for the idle
    function void draw();
      int unsigned pick = urange(0, 3);
      length = (pick == 0) ? urange(16, 64) : urange(65, 256);
      pick = urange(0, 3);
      filler_percent = (pick == 0) ? 0 : urange(1, 40);
      pick = urange(0, 4);
      idle_tenths = (pick == 0) ? 0 : (pick == 4) ? urange(31, 100) : urange(1, 30);
      idle_ns = real'(idle_tenths) / 10.0;
    endfunction
  endclass

  // Timestamp accuracy against the continuous-time PHY model
  class gq_acc_bench extends gq_ct_env;
    logic [INCR_W-1:0] incr = NOMINAL_INCR;
    gq_tod_t set_value;
    gq_rtime_t base;
    longint shown = -1;
    gq_tod_t lt_exp;
    bit tracking = 0;
    int unsigned tod_errors = 0;
    longint tod_checked = 0;

    int unsigned frames = 100000;
    real limit_ps = 50.0;
    real rx_peak = 0.0;
    real tx_peak = 0.0;
    real rx_sum = 0.0;
    real tx_sum = 0.0;
    longint rx_frames = 0;
    longint tx_frames = 0;
    int unsigned rx_over = 0;
    int unsigned tx_over = 0;
    real sync_expected[int unsigned];
    int unsigned outstanding = 0;
    int unsigned syncs_out = 0;
    int unsigned fups_out = 0;
    bit first_tx_seen = 0;
    gq_spec_stats rx_stats = new("acc ingress header stacks");
    gq_spec_stats tx_stats = new("acc egress header stacks");
    int unsigned bursts = 0;
    int unsigned tx_bursts = 0;
    // randomize() is slow, so a header stack serves several bursts and a sink pattern more
    int unsigned bursts_per_stack = 4;
    int unsigned bursts_per_sink = 16;

    function new(string test_name, virtual gq_apb_vif apb_vif,
                 virtual gq_axis_vif #(.USER_W(RX_IN_USER_W)) rx_in,
                 virtual gq_axis_vif #(.USER_W(RX_OUT_USER_W)) rx_out,
                 virtual gq_axis_vif #(.USER_W(TX_IN_USER_W)) tx_in,
                 virtual gq_axis_vif #(.USER_W(TX_OUT_USER_W)) tx_out, virtual gq_port_vif port);
      super.new(test_name, apb_vif, rx_in, rx_out, tx_in, tx_out, port);
    endfunction

    virtual function real rate_at(longint n);
      return incr_ns(incr) / clock_true;
    endfunction

    // Local time at a true time, relative to the set value, as the PHY model has it
    function real local_since_set(real t);
      return (t - t_of(shown)) * rate_at(shown);
    endfunction

    // Local counter: set value at the spec's cycle, then INCR per cycle
    virtual function void on_cycle();
      bit ok;
      if (cycle == shown) begin
        lt_exp   = set_value;
        tracking = 1;
      end else if (tracking) begin
        lt_exp = gq_tod_math::add_incr(lt_exp, incr);
      end
      if (!tracking) return;
      ok = tod_now.valid && tod_now.sec == lt_exp.sec && tod_now.ns == lt_exp.ns &&
          tod_now.frac == lt_exp.frac[39:8];
      tod_checked++;
      if (!ok) begin
        tod_errors++;
        if (tod_errors <= 5)
          gq_report::error($sformatf(
                           "tod_* at cycle %0d: %0d.%09d+%08x valid %0d, local counter model %s",
                           cycle,
                           tod_now.sec,
                           tod_now.ns,
                           tod_now.frac,
                           tod_now.valid,
                           gq_tod_math::str(
                               lt_exp
                           )
                           ));
      end
    endfunction

    function void note_error(string dir, real err_ps, ref real peak, ref real sum,
                             ref int unsigned over, input string what);
      real mag = (err_ps < 0.0) ? -err_ps : err_ps;
      if (mag > peak) peak = mag;
      sum += err_ps;
      if (mag >= limit_ps) begin
        over++;
        if (over <= 10)
          gq_report::error($sformatf("%s timestamp error %.1f ps (%s)", dir, err_ps, what));
      end else begin
        gq_report::check(1'b1, "timestamp error");
      end
    endfunction

    virtual function void on_rx_frame(gq_rx_plan p, gq_rx_out_user_t user,
                                      const ref gq_bytes_t data);
      real seen;
      real want;
      if (p.prime) begin
        gq_report::check(user.err === 1'b1, "first rx_out frame after reset carries err");
        return;
      end
      gq_report::check(
          user.err === 1'b0 && user.ts_valid === 1'b1, $sformatf(
          "rx_out %s: err %0d ts_valid %0d", p.frame.describe(), user.err, user.ts_valid));
      seen = ts_since(user.ts.sec, user.ts.ns, user.ts.frac, base);
      want = local_since_set(p.t_ref);
      rx_frames++;
      note_error("ingress", (seen - want) * 1000.0, rx_peak, rx_sum, rx_over, $sformatf(
                 "capture cycle %0d lane %0d pcs %0d phase %.4f ns, ts %s",
                 p.cycle,
                 p.lane,
                 p.pcs,
                 p.phase,
                 ts_str(
                     user.ts
                 )
                 ));
    endfunction

    virtual function void on_tx_frame(const ref gq_bytes_t data, input bit err, input real on_wire,
                                      input longint capture);
      gq_pm_t pm = parse_frame(data);
      if (!first_tx_seen) begin
        first_tx_seen = 1;
        gq_report::check(err === 1'b1, "first tx_out frame after reset carries err");
        return;
      end
      gq_report::check(err === 1'b0, $sformatf("tx_out frame at cycle %0d carries err", cycle));
      if (!pm.ptp || pm.malformed) return;
      if (is_two_step_sync(pm)) begin
        syncs_out++;
        if (sync_expected.exists(pm.seq))
          gq_report::error($sformatf("two Syncs with sequenceId %0d in flight", pm.seq));
        sync_expected[pm.seq] = local_since_set(on_wire);
      end else if (pm.msg_type == MSG_FOLLOW_UP) begin
        logic [31:0] frac = {pm.corr[15:0], 16'h0000};
        real seen;
        fups_out++;
        if (outstanding > 0) outstanding--;
        if (!sync_expected.exists(pm.seq)) begin
          gq_report::error($sformatf("Follow_Up %0d without its Sync", pm.seq));
          return;
        end
        gq_report::check(
            pm.body_ts[31:30] == 2'b00 && pm.corr[63:16] == '0, $sformatf(
            "Follow_Up %0d carries a normalized t1 (body %h corr %h)", pm.seq, pm.body_ts, pm.corr
            ));
        seen = ts_since(pm.body_ts[79:32], pm.body_ts[29:0], frac, base);
        tx_frames++;
        note_error(
            "egress", (seen - sync_expected[pm.seq]) * 1000.0, tx_peak, tx_sum, tx_over, $sformatf(
            "Sync %0d, t1 %0d.%09d corr %h", pm.seq, pm.body_ts[79:32], pm.body_ts[31:0], pm.corr));
        sync_expected.delete(pm.seq);
      end
    endfunction

    // Ingress frames back to back at line rate with a random idle tail
    task automatic rx_traffic(real t_start);
      real t = t_start;
      int unsigned sent = 0;
      gq_acc_burst burst = new();
      gq_frame_spec s = new();
      s.home_domain = DOMAIN;
      s.c_payload_mix.constraint_mode(0);
      rx_sink = new();
      while (sent < frames) begin
        burst.draw();
        if (bursts % bursts_per_stack == 0) begin
          draw_check(
          s.randomize() with {
          src_port == GM_PORT;
          payload_extra <= 32;
          },
                     "ingress header stack");
          rx_stats.note(s);
        end
        if (bursts % bursts_per_sink == 0)
          draw_check(rx_sink.randomize() with {stall_max <= 24;}, "rx_out ready pattern");
        bursts++;
        for (int unsigned k = 0; k < burst.length && sent < frames; k++) begin
          gq_frame f;
          int unsigned kind = urange(0, 99);
          while (rx_plan_q.size() >= 8) @(port.cb);
          if (kind < burst.filler_percent) begin
            f = filler(urange(60, 100), "non-PTP");
          end else begin
            kind = urange(0, 99);
            s.msg_type = (kind < 50) ? MSG_SYNC : (kind < 75) ? MSG_FOLLOW_UP : MSG_DELAY_RESP;
            s.seq = 16'(urange(0, 65535));
            f = make_frame(s, "rx PTP");
          end
          plan_rx(f, t);
          t += wire_ns(f.data.size()) + urand_real() * burst.idle_ns;
          sent++;
        end
      end
    endtask

    // Two-step Syncs each with a Follow_Up template
    task automatic tx_traffic();
      int unsigned i = 0;
      gq_acc_burst burst = new();
      gq_frame_spec s = new();
      gq_template_spec t = new(s, OWN_PORT);
      s.home_domain = DOMAIN;
      s.c_payload_mix.constraint_mode(0);
      s.c_flags_mix.constraint_mode(0);
      t.c_corr_mix.constraint_mode(0);
      tx_sink = new();
      while (i < frames) begin
        burst.draw();
        if (tx_bursts % bursts_per_stack == 0) begin
          draw_check(s.randomize() with {
                     msg_type == MSG_SYNC;
                     src_port == OWN_PORT;
                     flags[FLAG_TWO_STEP] == 1'b1;
                     payload_extra <= 32;
                     }, "egress Sync");
          // Redraw the template with its Sync, whose stack it copies. The template base stays
          // zero, so the Follow_Up carries t1 alone.
          draw_check(t.randomize() with {corr == 64'd0;}, "egress template");
          tx_stats.note(s);
        end
        if (tx_bursts % bursts_per_sink == 0)
          draw_check(tx_sink.randomize(), "tx_out ready pattern");
        tx_bursts++;
        for (int unsigned k = 0; k < burst.length && i < frames; k++) begin
          gq_frame sync_frame;
          gq_frame tmpl;
          s.seq = 16'(i);
          t.seq = 16'(i);
          sync_frame = make_frame(s, "Sync");
          tmpl = make_frame(t, "Follow_Up template");
          tmpl.tmpl = 1;
          while (txd.queue.size() >= 2 || outstanding >= 8) @(port.cb);
          outstanding++;
          txd.send(sync_frame);
          txd.send(tmpl);
          i++;
          if (i % 20000 == 0)
            gq_report::info($sformatf(
                            "acc: %0d Syncs sent in %0d bursts, ingress %0d frames checked",
                            i,
                            tx_bursts,
                            rx_frames
                            ));
        end
      end
    endtask

    function void draw_check(bit ok, string what);
      gq_report::check(ok, {"randomize() of the ", what});
    endfunction

    task automatic run_test(logic [INCR_W-1:0] incr_value, logic [19:0] lane_time, real rx_lat,
                            real tx_lat);
      logic [31:0] value;
      longint started;
      incr = incr_value;
      rx_latency_true = rx_lat;
      tx_latency_true = tx_lat;
      phy.lane_time = lane_time;
      set_value.sec = {16'h0000, 32'h65A0_0000} + 48'($urandom % 1000);
      // The run crosses a second boundary
      set_value.ns = 30'd999_600_000;
      set_value.frac = {$urandom, 8'h00};
      base.sec = set_value.sec;
      base.ns = real'(set_value.ns) + real'(set_value.frac[39:8]) / TWO_32;
      gq_report::info($sformatf(
                      "acc: INCR 0x%012x (%.3f ppm), LANE_TIME 0x%05x, rx latency %.3f ns, tx latency %.3f ns",
                      incr,
                      (incr_ns(
                          incr
                      ) / CLOCK_NS - 1.0) * 1.0e6,
                      lane_time,
                      rx_lat,
                      tx_lat
                      ));

      set_identity();
      reg_write(REG_LANE_TIME, 32'(lane_time));
      reg_write(REG_RX_LATENCY, 32'(longint'(rx_lat * rate_at(0) * UNITS_PER_NS)));
      reg_write(REG_TX_LATENCY, 32'(longint'(tx_lat * rate_at(0) * UNITS_PER_NS)));
      reg_write(REG_INCR_HI, 32'(incr[47:32]));
      reg_write(REG_INCR_LO, incr[31:0]);
      reg_write(REG_TIME_CMD, 32'(1 << CMD_INCR));
      set_ctrl(ROLE_MASTER, 1'b1, 1'b0, 1'b1);
      set_time(set_value, shown);
      while (cycle < shown + 8) @(port.cb);
      gq_report::check(tracking && tod_errors == 0, "local time follows the set value and INCR");

      // Pass the resync and first-frame marks of both paths
      txd.send(filler(64, "tx discarded after reset"));
      txd.send(filler(64, "tx first after reset"));
      plan_rx(filler(64, "rx first after reset"), t_of(cycle + 40) - rx_latency_true, 1'b1);
      while (!ingress_idle() || !first_tx_seen || txd.busy || txd.queue.size() != 0) @(port.cb);

      started = cycle;
      fork
        rx_traffic(t_of(cycle + 40) - rx_latency_true);
        tx_traffic();
      join
      while (!ingress_idle() || outstanding != 0 || txd.busy || txd.queue.size() != 0) @(port.cb);
      wait_cycles(64);

      read_counter(CNT_RX_OVERFLOW, value);
      gq_report::check(value == 0, $sformatf("no ingress overflow (CNT_RX_OVERFLOW %0d)", value));
      read_counter(CNT_TEMPLATE_DROP, value);
      gq_report::check(value == 0, $sformatf("no template dropped (CNT_TEMPLATE_DROP %0d)", value));
      gq_report::check(rx_frames == frames, $sformatf(
                       "ingress frames checked %0d of %0d", rx_frames, frames));
      gq_report::check(tx_frames == frames, $sformatf(
                       "egress Syncs checked %0d of %0d", tx_frames, frames));
      gq_report::check(phy.underruns == 0 && phy.uncovered == 0,
                       "every start phase had a lane and correction that cover it");
      rx_stats.report();
      tx_stats.report();
      rx_stats.check_spread();
      gq_report::check(tx_stats.frames > 0, "egress header stacks drawn");
      gq_report::info($sformatf(
                      "acc: %0d ingress and %0d egress bursts, rx_out stalled by the drawn pattern %0d cycles, tx_out %0d",
                      bursts,
                      tx_bursts,
                      rx_sink.stall_cycles,
                      tx_sink.stall_cycles
                      ));
      check_phases("ingress", rx_lanes, rx_bins, incr_ns(incr) * UNITS_PER_NS);
      check_phases("egress", tx_lanes, tx_bins, incr_ns(incr) * UNITS_PER_NS);
      gq_report::info($sformatf(
                      "acc: %0d cycles of traffic, rx_out stalled %0d cycles (at most %0d beats held), tx_out waited for the wire %0d cycles, tod_* checked in %0d cycles",
                      cycle - started,
                      rx_stall_cycles,
                      rx_held_peak,
                      tx_wire_waits,
                      tod_checked
                      ));
      gq_report::info($sformatf(
                      "acc: ingress mean error %.3f ps, egress mean error %.3f ps",
                      (rx_frames > 0) ? rx_sum / rx_frames : 0.0,
                      (tx_frames > 0) ? tx_sum / tx_frames : 0.0
                      ));
      $display("acc: ingress peak error %.3f ps over %0d frames", rx_peak, rx_frames);
      $display("acc: egress peak error %.3f ps over %0d frames", tx_peak, tx_frames);
    endtask
  endclass

  // Closed-loop lock against a grandmaster
  typedef enum int {
    GM_SYNC,
    GM_FOLLOW_UP,
    GM_DELAY_RESP
  } gq_gm_kind_e;

  class gq_gm_send;
    gq_gm_kind_e kind;
    real want;
    logic [15:0] seq;
    gq_rtime_t stamp;
    logic [79:0] requester;
  endclass

  // Measurement as the match store hands it to the servo, waiting for its local timestamp
  class gq_shadow_meas;
    gq_meas_e kind;
    logic [15:0] seq;
    longint arrival;
    logic [3:0] epoch_at_arrival;
    gq_ptp_ts_t remote;
    logic [63:0] corr;
  endclass

  typedef struct {
    bit         valid;
    logic [3:0] epoch;
    gq_ts_t     ts;
  } gq_local_stamp_t;

  class gq_lock_bench extends gq_ct_env;
    gq_gm gm;
    string case_name;
    real ppm;
    real offset_ns;
    real path_ns = 487.25;
    real sync_interval = 20000.0;
    int unsigned settle = 64;
    int unsigned syncs = 192;
    real target_ns = 2.0;

    logic [INCR_W-1:0] bus_incr = NOMINAL_INCR;
    gq_gm_send pending[$];
    real first_sync;
    int unsigned next_sync = 0;
    int unsigned next_dreq = 0;
    real dreq_at = 1.0e30;
    bit traffic_on = 0;

    // time error
    real te;
    real interval_peak = 0.0;
    real locked_peak = 0.0;
    real settle_peak = 0.0;
    int unsigned cur_interval = 0;
    longint locked_cycles = 0;
    int unsigned dreq_sent = 0;
    int unsigned dresp_sent = 0;

    // float64 servo fed with the measurements of the design
    gq_servo_model_pkg::gq_servo_fmodel fm;
    gq_shadow_meas shadow_q[$];
    gq_local_stamp_t t2_of[int unsigned];
    gq_local_stamp_t t3_of[int unsigned];
    longint last_arrival = -100000;
    bit model_started = 0;
    int unsigned model_steps = 0;
    int unsigned model_rejects = 0;
    int unsigned model_accepts = 0;
    int unsigned model_discards = 0;
    int unsigned state_compares = 0;
    int unsigned state_skips = 0;
    int unsigned state_errors = 0;
    real theta_diff_peak = 0.0;
    real y_diff_peak = 0.0;
    int unsigned events_read = 0;
    gq_event_t servo_seen[$];
    gq_event_t servo_want[$];

    // Follow_Ups whose preciseOriginTimestamp is moved, so that the gate rejects their Syncs
    int unsigned glitch_seq = 0;
    int unsigned glitch_count = 1;
    real glitch_ns = 0.0;

    // Servo parameters written over their reset values, by register index
    logic [31:0] param_set[int unsigned];

    // Delay_Req at a fixed point of each interval when not negative, and the answer's wait
    real dreq_fixed = -1.0;
    real dresp_wait = 500.0;

    // Exact integer servo beside the float model, and the compare of SERVO_STATE6 to 13
    gq_servo_model_pkg::gq_servo_xmodel xm;
    int unsigned cov_compares = 0;
    real nu_diff_peak = 0.0;
    real cov_rel_peak[3] = '{0.0, 0.0, 0.0};
    int unsigned model_syncs = 0;

    // ingress timestamps of the Syncs against the PHY model
    real t2_peak_locked = 0.0;
    int unsigned t2_checked = 0;

    function new(string test_name, virtual gq_apb_vif apb_vif,
                 virtual gq_axis_vif #(.USER_W(RX_IN_USER_W)) rx_in,
                 virtual gq_axis_vif #(.USER_W(RX_OUT_USER_W)) rx_out,
                 virtual gq_axis_vif #(.USER_W(TX_IN_USER_W)) tx_in,
                 virtual gq_axis_vif #(.USER_W(TX_OUT_USER_W)) tx_out, virtual gq_port_vif port);
      super.new(test_name, apb_vif, rx_in, rx_out, tx_in, tx_out, port);
    endfunction

    // The MAC scales its phase by the increment that the bus gives the counter
    virtual function real rate_at(longint n);
      return incr_ns(bus_incr) / clock_true;
    endfunction

    function int unsigned interval_of(real t);
      if (t < first_sync) return 0;
      return int'($floor((t - first_sync) / sync_interval));
    endfunction

    function void schedule(gq_gm_send s);
      int i = 0;
      while (i < pending.size() && pending[i].want <= s.want) i++;
      pending.insert(i, s);
    endfunction

    // Grandmaster departures, software Delay_Req and the time error of this cycle
    virtual function void on_cycle();
      real t_now = t_of(cycle);
      gq_tbus_t w = port.cb.tbus_in;
      if (w.valid) bus_incr = w.incr;

      if (tod_now.valid && traffic_on) begin
        int unsigned k = interval_of(t_now);
        real mag;
        te  = ts_since(tod_now.sec, tod_now.ns, tod_now.frac, gm.base) - t_now;
        mag = (te < 0.0) ? -te : te;
        if (k != cur_interval) begin
          if (cur_interval % 8 == 0 || cur_interval < 8)
            $display(
                "[%0t] lock: %s Sync %0d, peak |TE| %.3f ns in the interval, TE now %.3f ns, freq word 0x%012x",
                $time,
                case_name,
                cur_interval,
                interval_peak,
                te,
                bus_incr
            );
          interval_peak = 0.0;
          cur_interval  = k;
        end
        if (mag > interval_peak) interval_peak = mag;
        if (k >= settle && k < syncs) begin
          locked_cycles++;
          if (mag > locked_peak) locked_peak = mag;
        end else if (k < settle && mag > settle_peak) begin
          settle_peak = mag;
        end
      end

      if (!traffic_on) return;

      // Queue the Syncs as their send time comes up
      while (next_sync < syncs + 1 && first_sync + next_sync * sync_interval <= t_now + 1000.0)
      begin
        gq_gm_send s = new();
        s.kind = GM_SYNC;
        s.seq  = 16'(next_sync);
        s.want = first_sync + next_sync * sync_interval + urand_real() * 100.0;
        schedule(s);
        next_sync++;
      end

      // Depart every message whose time has come, in time order
      while (pending.size() > 0 && pending[0].want <= t_now) begin
        gq_gm_send s = pending.pop_front();
        gq_frame_spec spec;
        gq_frame f;
        real dep;
        case (s.kind)
          GM_SYNC: spec = gm.sync(s.seq);
          GM_FOLLOW_UP: spec = gm.follow_up(s.seq, s.stamp);
          default: spec = gm.delay_resp(s.seq, s.requester, s.stamp);
        endcase
        f = make_frame(
            spec,
            (s.kind == GM_SYNC) ? "Sync" : (s.kind == GM_FOLLOW_UP) ? "Follow_Up" : "Delay_Resp"
        );
        dep = gm.depart(s.want, f.data.size());
        plan_rx(f, dep + path_ns);
        if (s.kind == GM_SYNC) begin
          gq_gm_send fu = new();
          fu.kind  = GM_FOLLOW_UP;
          fu.seq   = s.seq;
          fu.stamp = gm.time_at(dep);
          if (glitch_ns != 0.0 && s.seq >= 16'(glitch_seq) && s.seq < 16'(glitch_seq + glitch_count))
            fu.stamp = rtime_norm(fu.stamp.sec, fu.stamp.ns + glitch_ns);
          fu.want = dep + 1000.0;
          schedule(fu);
        end
        if (s.kind == GM_DELAY_RESP) dresp_sent++;
      end

      // Software sends one Delay_Req at a random point of every interval
      if (next_dreq < syncs && t_now >= dreq_at) begin
        gq_frame_spec d = gm.message(MSG_DELAY_REQ, 16'(next_dreq));
        d.src_port = OWN_PORT;
        d.src_mac  = 48'h0200_0000_0001;
        begin
          gq_frame f = make_frame(d, "Delay_Req");
          f.ts_req = 1;
          txd.send(f);
        end
        dreq_sent++;
        next_dreq++;
        dreq_at = first_sync + next_dreq * sync_interval +
            ((dreq_fixed >= 0.0) ? dreq_fixed : 500.0 + urand_real() * 18000.0);
      end
    endfunction

    // Local time of a true instant, interpolated from tod_* of its cycle
    function bit local_at(real t, output real since_base);
      longint n = longint'($floor(t / clock_true));
      gq_tod_obs_t a;
      gq_tod_obs_t b;
      real la;
      real lb;
      if (cycle - n >= TOD_HIST - 2 || n + 1 > cycle) return 0;
      a = tod_hist[n%TOD_HIST];
      b = tod_hist[(n+1)%TOD_HIST];
      if (!a.valid || !b.valid) return 0;
      la = ts_since(a.sec, a.ns, a.frac, gm.base);
      lb = ts_since(b.sec, b.ns, b.frac, gm.base);
      since_base = la + (lb - la) * (t - t_of(n)) / clock_true;
      return 1;
    endfunction

    virtual function void on_rx_frame(gq_rx_plan p, gq_rx_out_user_t user,
                                      const ref gq_bytes_t data);
      gq_pm_t pm;
      real want;
      if (p.prime) return;
      pm = parse_frame(data);
      if (!(pm.ptp && pm.msg_type == MSG_SYNC)) return;
      t2_of[pm.seq] = '{user.ts_valid, user.epoch, user.ts};
      if (user.ts_valid !== 1'b1 || !local_at(p.t_ref, want)) return;
      if (interval_of(p.t_ref) >= settle && interval_of(p.t_ref) < syncs) begin
        real err = (ts_since(user.ts.sec, user.ts.ns, user.ts.frac, gm.base) - want) * 1000.0;
        real mag = (err < 0.0) ? -err : err;
        t2_checked++;
        if (mag > t2_peak_locked) t2_peak_locked = mag;
      end
    endfunction

    // A Follow_Up or Delay_Resp whose last beat enters issues the lookup that feeds the servo
    virtual function void on_rx_in_last(gq_rx_plan p);
      gq_pm_t pm;
      gq_shadow_meas m;
      if (p.prime) return;
      pm = parse_frame(p.frame.data);
      if (!(pm.ptp && pm.msg_type inside {MSG_FOLLOW_UP, MSG_DELAY_RESP})) return;
      m = new();
      m.kind = (pm.msg_type == MSG_FOLLOW_UP) ? MEAS_SYNC : MEAS_DELAY;
      m.seq = pm.seq;
      m.arrival = cycle;
      m.epoch_at_arrival = tod_now.epoch;
      m.remote = pm.body_ts;
      // Neither the Sync nor the Delay_Req carries a correction here
      m.corr = pm.corr;
      shadow_q.push_back(m);
      last_arrival = cycle;
    endfunction

    // Hook for every measurement that the models take
    virtual function void on_model(gq_shadow_meas h, gq_meas_t m, logic [3:0] le,
                                   gq_servo_model_pkg::gq_servo_result_t res,
                                   gq_servo_model_pkg::gq_servo_result_t resx);
    endfunction

    // Hook for a measurement that the design never processes
    virtual function bit model_skips(gq_shadow_meas h);
      return 0;
    endfunction

    // Run the float model over every measurement that the design has finished
    function void shadow_process(longint upto);
      while (shadow_q.size() > 0 && shadow_q[0].arrival <= upto) begin
        gq_shadow_meas h = shadow_q[0];
        gq_local_stamp_t l;
        gq_meas_t m;
        logic [3:0] le;
        gq_servo_model_pkg::gq_servo_result_t res;
        gq_servo_model_pkg::gq_servo_result_t resx;
        if (model_skips(h)) begin
          void'(shadow_q.pop_front());
          continue;
        end
        if (h.kind == MEAS_SYNC) begin
          if (!t2_of.exists(h.seq)) break;
          l = t2_of[h.seq];
        end else begin
          if (!t3_of.exists(h.seq)) break;
          l = t3_of[h.seq];
        end
        void'(shadow_q.pop_front());
        m.kind = h.kind;
        m.epoch = l.epoch;
        m.local_ts = l.ts;
        m.remote_ts = h.remote;
        m.corr = h.corr;
        // After a step the design waits for the new epoch before it starts a measurement
        le = h.epoch_at_arrival;
        if (fm.expect_step && le == fm.elast) le = fm.elast + 4'd1;
        res = fm.take(m, le);
        resx = xm.take(m, le);
        gq_report::check(res.outcome == resx.outcome && res.step == resx.step, $sformatf(
                         "Sync %0d: float model outcome %s step %0b, exact model %s step %0b",
                         h.seq, res.outcome.name(), res.step, resx.outcome.name(), resx.step));
        if (h.kind == MEAS_SYNC && res.outcome inside {gq_servo_model_pkg::RES_ACCEPT,
                                                       gq_servo_model_pkg::RES_REJECT})
          model_syncs++;
        on_model(h, m, le, res, resx);
        model_started = 1;
        case (res.outcome)
          gq_servo_model_pkg::RES_ACCEPT: model_accepts++;
          gq_servo_model_pkg::RES_REJECT: model_rejects++;
          gq_servo_model_pkg::RES_DISCARD: model_discards++;
          default: ;
        endcase
        if (res.step) model_steps++;

        // Step and outlier records carry t2 and its epoch
        if (res.step || res.outcome == gq_servo_model_pkg::RES_REJECT) begin
          gq_event_t want = '0;
          want.kind = res.step ? EV_SERVO_STEP : EV_SERVO_OUTLIER;
          want.ts_valid = 1'b1;
          want.epoch = l.epoch;
          want.ts = l.ts;
          servo_want.push_back(want);
        end
      end
    endfunction

    // Software drains the event queue; Delay_Req transmit timestamps give t3
    task automatic drain_events();
      logic [31:0] status;
      logic [31:0] word;
      logic [EVENT_W-1:0] rec;
      gq_event_t ev;
      reg_read(REG_EVQ_STATUS, status);
      repeat (status[6:0]) begin
        for (int i = 0; i < 8; i++) begin
          reg_read(12'(REG_EVQ_DATA0 + 4 * i), word);
          rec[32*i+:32] = word;
        end
        reg_write(REG_EVQ_POP, 32'h1);
        ev = rec;
        events_read++;
        if (ev.kind == EV_TX_TIMESTAMP && ev.msg_type == MSG_DELAY_REQ)
          t3_of[ev.seq_id] = '{ev.ts_valid, ev.epoch, ev.ts};
        if (ev.kind inside {EV_SERVO_STEP, EV_SERVO_OUTLIER}) servo_seen.push_back(ev);
      end
    endtask

    // Compare the design's servo readback with the float model after the same measurements
    task automatic compare_state(int unsigned k);
      logic [31:0] w[SERVO_STATES];
      longint theta_raw;
      longint y_raw;
      longint d_raw;
      real dtheta;
      real dy;
      bit ok;
      shadow_process(cycle - SERVO_UPDATE_MAX - 64);
      if (shadow_q.size() > 0 || last_arrival > cycle - SERVO_UPDATE_MAX - 64 || !model_started)
      begin
        state_skips++;
        return;
      end
      for (int i = 0; i < SERVO_STATES; i++) reg_read(12'(REG_SERVO_STATE0 + 4 * i), w[i]);
      theta_raw = {w[1], w[0]};
      y_raw = {w[3], w[2]};
      d_raw = {w[5], w[4]};
      dtheta = real'(theta_raw) / TWO_32 - fm.rb_theta_plus;
      dy = real'(y_raw) / (TWO_32 * TWO_32) - fm.y;
      if (dtheta < 0.0) dtheta = -dtheta;
      if (dy < 0.0) dy = -dy;
      if (dtheta > theta_diff_peak) theta_diff_peak = dtheta;
      if (dy > y_diff_peak) y_diff_peak = dy;
      ok = d_raw == fm.d && w[15] == fm.count && w[14] == fm.flags() && dtheta < 0.1 && dy < 1.0e-11;
      state_compares++;
      if (!ok) begin
        state_errors++;
        gq_report::error($sformatf(
                         "Sync %0d: servo readback theta+ %.4f ns y %.6e D %0d flags %06h count %0d, float model %.4f ns %.6e %0d %06h %0d",
                         k,
                         real'(theta_raw) / TWO_32,
                         real'(y_raw) / (TWO_32 * TWO_32),
                         d_raw,
                         w[14],
                         w[15],
                         fm.rb_theta_plus,
                         fm.y,
                         fm.d,
                         fm.flags(),
                         fm.count
                         ));
      end else begin
        gq_report::check(1'b1, "servo readback matches the float model");
      end
      compare_filter(k, w);
    endtask

    // Innovation and covariance readback against the float model, and every word against the
    // exact model. The specification bounds the float model's covariances only by the rounding
    // inside the filter, so they may differ by 1e-6 of their size (P12 of sqrt(P11 x P22)) and
    // 16 units of the last place.
    function void compare_filter(int unsigned k, logic [31:0] w[SERVO_STATES]);
      longint raw[7];
      real got[3];
      real want[3];
      real lsb[3];
      real dnu;
      real slack;
      string names[3] = '{"P11", "P12", "P22"};
      bit exact;
      for (int i = 0; i < 7; i++) raw[i] = {w[2*i+1], w[2*i]};
      cov_compares++;
      dnu = real'(raw[3]) / TWO_32 - fm.rb_nu;
      if (dnu < 0.0) dnu = -dnu;
      if (dnu > nu_diff_peak) nu_diff_peak = dnu;
      gq_report::check(dnu < 0.1, $sformatf(
                       "Sync %0d: SERVO_STATE6/7 innovation %.4f ns, float model %.4f ns",
                       k, real'(raw[3]) / TWO_32, fm.rb_nu));
      got[0] = real'(raw[4]) / TWO_32;
      got[1] = real'(raw[5]) / (TWO_32 * 16777216.0);
      got[2] = real'(raw[6]) / (TWO_32 * TWO_32 * 16777216.0);
      want[0] = fm.p11;
      want[1] = fm.p12;
      want[2] = fm.p22;
      lsb[0] = 1.0 / TWO_32;
      lsb[1] = lsb[0] / 16777216.0;
      lsb[2] = lsb[1] / TWO_32;
      for (int i = 0; i < 3; i++) begin
        real diff = got[i] - want[i];
        real mag = (want[i] < 0.0) ? -want[i] : want[i];
        real size = (i == 1) ? $sqrt(((want[0] > 0.0) ? want[0] : 0.0) *
                                     ((want[2] > 0.0) ? want[2] : 0.0)) : mag;
        if (diff < 0.0) diff = -diff;
        slack = 16.0 * lsb[i] + 1.0e-6 * size;
        if (mag > 0.0 && diff / mag > cov_rel_peak[i]) cov_rel_peak[i] = diff / mag;
        gq_report::check(diff <= slack, $sformatf(
                         "Sync %0d: %s readback %.6e, float model %.6e (%.1f units of the last place apart, %.1f allowed)",
                         k, names[i], got[i], want[i], diff / lsb[i], slack / lsb[i]));
      end

      // The specification gives the integer arithmetic exactly
      exact = raw[0] == longint'(xm.rb_theta_plus) && raw[1] == longint'(xm.y) &&
          raw[2] == xm.d && raw[3] == longint'(xm.rb_nu) && raw[4] == longint'(xm.p11) &&
          raw[5] == longint'(xm.p12) && raw[6] == longint'(xm.p22) && w[14] == xm.flags() &&
          w[15] == xm.count;
      gq_report::check(exact, $sformatf(
                       "Sync %0d: readback theta+ %h y %h D %h nu %h P11 %h P12 %h P22 %h flags %h count %0d, exact model %h %h %h %h %h %h %h %h %0d",
                       k, raw[0], raw[1], raw[2], raw[3], raw[4], raw[5], raw[6], w[14], w[15],
                       64'(xm.rb_theta_plus), 64'(xm.y), xm.d, 64'(xm.rb_nu), 64'(xm.p11),
                       64'(xm.p12), 64'(xm.p22), xm.flags(), xm.count));
    endfunction

    // The grandmaster stamps each Delay_Req as it arrives and answers it
    virtual function void on_tx_frame(const ref gq_bytes_t data, input bit err, input real on_wire,
                                      input longint capture);
      gq_pm_t pm = parse_frame(data);
      gq_gm_send s;
      if (err || !pm.ptp || pm.msg_type != MSG_DELAY_REQ) return;
      s = new();
      s.kind = GM_DELAY_RESP;
      s.seq = pm.seq;
      s.requester = pm.src_port;
      s.stamp = gm.time_at(on_wire + path_ns);
      s.want = on_wire + path_ns + dresp_wait;
      schedule(s);
    endfunction

    task automatic run_test(string name, real ppm_value, real offset_value,
                            int unsigned threshold_ns = 0, int expect_steps = -1);
      logic [31:0] value;
      gq_tod_t set_value;
      gq_rtime_t start_gm;
      gq_rtime_t local_start;
      longint shown;
      gq_rtime_t gm_base;
      case_name = name;
      ppm = ppm_value;
      offset_ns = offset_value;
      clock_true = CLOCK_NS / (1.0 + ppm * 1.0e-6);
      rx_latency_true = 40.0;
      tx_latency_true = 30.0;
      gm_base.sec = 64'h0000_65A0_0000 + longint'($urandom % 1000);
      gm_base.ns = 999_900_000.0 + urand_real() * 1000.0;
      gm = new(gm_base, GM_PORT, DOMAIN);
      gq_report::info($sformatf(
                      "lock: %s, oscillator %.1f ppm, start %.0f ns off, path %.2f ns, Sync interval %.0f ns",
                      name,
                      ppm,
                      offset_ns,
                      path_ns,
                      sync_interval
                      ));
      gq_report::info($sformatf(
                      "lock: locked window is Sync %0d to %0d (the first %0d Syncs settle), target %.1f ns peak",
                      settle,
                      syncs - 1,
                      settle,
                      target_ns
                      ));

      set_identity();
      if (threshold_ns != 0) reg_write(12'(REG_SERVO_PARAM0 + 4 * 4), 32'(threshold_ns));
      foreach (param_set[i]) reg_write(12'(REG_SERVO_PARAM0 + 4 * i), param_set[i]);
      reg_write(REG_RX_LATENCY, 32'(longint'(rx_latency_true * UNITS_PER_NS)));
      reg_write(REG_TX_LATENCY, 32'(longint'(tx_latency_true * UNITS_PER_NS)));
      set_ctrl(ROLE_SLAVE, 1'b1, 1'b0, 1'b0);

      // Local time starts off the grandmaster by the case's offset
      start_gm = gm.time_at(t_of(cycle + 24));
      local_start = rtime_norm(start_gm.sec, start_gm.ns + offset_ns);
      set_value.sec = 48'(local_start.sec);
      set_value.ns = 30'(longint'($floor(local_start.ns)));
      set_value.frac = 40'(longint'((local_start.ns - $floor(local_start.ns)) * TWO_40));
      set_time(set_value, shown);
      while (cycle < shown + 4) @(port.cb);
      gq_report::check(port.cb.tod_valid === 1'b1, "local time valid after set-time");
      set_ctrl(ROLE_SLAVE, 1'b1, 1'b1, 1'b0);
      begin
        gq_cfg_t cfg = '0;
        cfg.servo_param = SERVO_PARAM_RESET;
        if (threshold_ns != 0) cfg.servo_param[32*4+:32] = 32'(threshold_ns);
        foreach (param_set[i]) cfg.servo_param[32*i+:32] = param_set[i];
        cfg.slew_shift = 5'd13;
        fm = new();
        fm.prm = gq_servo_model_pkg::param_from_cfg(cfg);
        fm.reset(tod_now.epoch);
        xm = new();
        xm.prm = fm.prm;
        xm.reset(tod_now.epoch);
      end

      // Pass the resync and first-frame marks of both paths
      txd.send(filler(64, "tx discarded after reset"));
      txd.send(filler(64, "tx first after reset"));
      plan_rx(filler(64, "rx first after reset"), t_of(cycle + 40) - rx_latency_true, 1'b1);
      while (!ingress_idle() || txd.busy || txd.queue.size() != 0) @(port.cb);
      wait_cycles(32);

      first_sync = t_of(cycle) + 2000.0;
      dreq_at = first_sync + 500.0 + urand_real() * 18000.0;
      cur_interval = 0;
      traffic_on = 1;
      // Once an interval, software reads t3 and the servo state
      for (int unsigned k = 0; k < syncs; k++) begin
        while (t_of(cycle) < first_sync + k * sync_interval + 15000.0) wait_cycles(1);
        drain_events();
        compare_state(k);
      end
      while (t_of(cycle) < first_sync + syncs * sync_interval) wait_cycles(1);
      traffic_on = 0;
      wait_cycles(200);

      drain_events();
      shadow_process(cycle - SERVO_UPDATE_MAX - 64);
      read_counter(CNT_SERVO_STEP, value);
      gq_report::info($sformatf(
                      "lock: %s servo steps %0d, float model %0d", name, value, model_steps));
      if (expect_steps < 0) gq_report::check(value >= 1, "the initial offset was stepped");
      else
        gq_report::check(model_steps == expect_steps, $sformatf(
                         "float model steps %0d times with STEP_THRESHOLD %0d ns, %0d intended",
                         model_steps,
                         threshold_ns,
                         expect_steps
                         ));
      gq_report::check(value == model_steps, "servo steps as the float model");
      gq_report::check(servo_seen.size() == servo_want.size(), $sformatf(
                       "%0d servo step and outlier records, float model %0d",
                       servo_seen.size(),
                       servo_want.size()
                       ));
      foreach (servo_seen[i]) begin
        if (i >= servo_want.size()) break;
        gq_report::check(servo_seen[i] == servo_want[i], $sformatf(
                         "servo record %0d kind %0d epoch %0d ts %s, float model kind %0d epoch %0d t2 %s",
                         i,
                         servo_seen[i].kind,
                         servo_seen[i].epoch,
                         ts_str(
                             servo_seen[i].ts
                         ),
                         servo_want[i].kind,
                         servo_want[i].epoch,
                         ts_str(
                             servo_want[i].ts
                         )
                         ));
      end
      reg_read(REG_STATUS, value);
      gq_report::check(
          value[ST_SERVO_STEP] == (model_steps != 0), $sformatf(
          "STATUS.servo_step %0d with %0d model steps", value[ST_SERVO_STEP], model_steps));
      gq_report::check(
          value[ST_SERVO_OUTLIER] == (model_rejects != 0), $sformatf(
          "STATUS.servo_outlier %0d with %0d model rejects", value[ST_SERVO_OUTLIER], model_rejects
          ));
      read_counter(CNT_SERVO_OUTLIER, value);
      gq_report::info($sformatf(
                      "lock: %s servo outliers %0d, float model %0d", name, value, model_rejects));
      gq_report::check(value == model_rejects, "servo outliers as the float model");
      gq_report::info($sformatf(
                      "lock: %s float model: %0d accepted, %0d discarded; readback compared in %0d intervals (%0d skipped), peak difference theta+ %.4f ns, y %.3e",
                      name,
                      model_accepts,
                      model_discards,
                      state_compares,
                      state_skips,
                      theta_diff_peak,
                      y_diff_peak
                      ));
      gq_report::check(
          state_compares >= syncs / 2, $sformatf(
          "servo readback compared in at least half the intervals (%0d)", state_compares));
      gq_report::info($sformatf(
                      "lock: %s SERVO_STATE6 to 13 compared %0d times, peak innovation difference %.4f ns, peak relative covariance difference P11 %.2e P12 %.2e P22 %.2e",
                      name, cov_compares, nu_diff_peak, cov_rel_peak[0], cov_rel_peak[1],
                      cov_rel_peak[2]));

      // With the Delay exchange at a fixed point, the readback follows every Sync update
      if (dreq_fixed >= 0.0)
        gq_report::check(state_skips == 0 && state_compares == syncs && model_syncs >= syncs - 4,
                         $sformatf(
                         "readback compared after every Sync update (%0d compares, %0d skipped, %0d updates)",
                         state_compares, state_skips, model_syncs));
      read_counter(CNT_SERVO_MEAS_DROP, value);
      gq_report::check(value == 0, $sformatf("no servo measurement dropped (%0d)", value));
      read_counter(CNT_MATCH_SYNC_RX, value);
      gq_report::info($sformatf(
                      "lock: %s Sync matches %0d, Delay_Req sent %0d, Delay_Resp sent %0d",
                      name,
                      value,
                      dreq_sent,
                      dresp_sent
                      ));
      gq_report::check(value >= syncs - 1, $sformatf("every Sync matched its Follow_Up (%0d)", value
                       ));
      read_counter(CNT_MATCH_DELAY_TX, value);
      gq_report::check(value >= dreq_sent - 1, $sformatf(
                       "every Delay_Req matched its Delay_Resp (%0d of %0d)", value, dreq_sent));
      gq_report::info($sformatf(
                      "lock: %s peak |TE| %.3f ns while settling, Sync t2 error peak %.3f ps over %0d locked Syncs",
                      name,
                      settle_peak,
                      t2_peak_locked,
                      t2_checked
                      ));
      gq_report::check(locked_cycles > 0, "the locked window was measured");
      gq_report::check(
          locked_peak < target_ns, $sformatf(
          "locked time error %.3f ns reaches the %.1f ns target", locked_peak, target_ns));
      gq_report::check(t2_peak_locked < 50.0, $sformatf(
                       "Sync ingress timestamps within 50 ps of the PHY model while locked (%.3f ps)",
                       t2_peak_locked
                       ));
      $display("lock: %s peak locked error %.3f ns after %0d Syncs", name, locked_peak, settle);
    endtask
  endclass

  // Run the test named by +TEST
  task automatic run(
      string test, virtual gq_apb_vif apb, virtual gq_axis_vif #(.USER_W(RX_IN_USER_W)) rx_in,
      virtual gq_axis_vif #(.USER_W(RX_OUT_USER_W)) rx_out,
      virtual gq_axis_vif #(.USER_W(TX_IN_USER_W)) tx_in,
      virtual gq_axis_vif #(.USER_W(TX_OUT_USER_W)) tx_out, virtual gq_port_vif port);
    int unsigned seed = 1;
    int unsigned frames = 100000;
    int unsigned hold_max = 40;
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("FRAMES=%d", frames));
    // A looser sink for debugging only
    void'($value$plusargs("RX_HOLD_MAX=%d", hold_max));
    void'($urandom(seed));
    gq_report::info($sformatf("lock test %s, seed %0d", test, seed));
    if (test.substr(0, 3) == "acc_") begin
      gq_acc_bench b = new(test, apb, rx_in, rx_out, tx_in, tx_out, port);
      b.frames = frames;
      b.rx_hold_max = hold_max;
      b.start();
      b.watchdog(20 * longint'(frames) + 100000);
      case (test)
        // Nominal increment and lane time
        "acc_nominal": b.run_test(NOMINAL_INCR, 20'hA3D7, 37.913, 52.371);
        // Increment 61 ppm slow and 0.5 ns lanes, so lane 3 is used
        "acc_offset": b.run_test(48'h01AA_A400_FBA9, 20'h08000, 23.417, 61.089);
        default: gq_report::error({"unknown test ", test});
      endcase
    end else begin
      gq_lock_bench b = new(test, apb, rx_in, rx_out, tx_in, tx_out, port);
      // A shorter run for debugging only; the listed tests keep the full window
      void'($value$plusargs("SYNCS=%d", b.syncs));
      b.start();
      b.watchdog(longint'(b.syncs + 4) * 12100 + 20000);
      case (test)
        "lock_pos_1s": b.run_test("pos_1s", 100.0, 1.0e9);
        "lock_pos_10us": b.run_test("pos_10us", 100.0, -1.0e4);
        "lock_neg_1s": b.run_test("neg_1s", -100.0, -1.0e9);
        "lock_neg_10us": b.run_test("neg_10us", -100.0, 1.0e4);
        // Offsets 2% either side of a raised STEP_THRESHOLD, on a shorter window
        "lock_threshold_step": begin
          b.syncs = 96;
          b.run_test("threshold_step", 30.0, -2040.0, 2000, 1);
        end
        "lock_threshold_slew": begin
          b.syncs = 96;
          b.run_test("threshold_slew", 30.0, 1960.0, 2000, 0);
        end
        // A Follow_Up 250 ns off after lock is rejected by the gate
        "lock_outlier": begin
          b.syncs = 96;
          b.glitch_seq = 80;
          b.glitch_ns = 250.0;
          b.run_test("outlier", 30.0, 1.0e4);
          gq_report::check(b.model_rejects == 1, $sformatf(
                           "float model rejects %0d samples, one intended", b.model_rejects));
        end
        default: gq_report::error({"unknown test ", test});
      endcase
    end
    gq_report::finish(test);
  endtask

endpackage
