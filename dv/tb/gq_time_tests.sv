// Time counter, time bus and register tests

package gq_time_tests;
  import gq_pkg::*;
  import gq_tb_pkg::*;
  import gq_time_model::*;
  import gq_time_env::*;

  localparam int unsigned NS_PER_S = 1_000_000_000;

  // Read-write registers in the register table
  localparam int unsigned RW_REGISTERS = 40;

  // Random values of the time formats
  class gq_time_rand;
    // Draw through a variable; $urandom inside wider expressions misbehaves in this simulator
    static function int unsigned u32();
      int unsigned value;
      value = $urandom;
      return value;
    endfunction

    static function logic [31:0] range(longint unsigned lo, longint unsigned hi);
      return 32'(lo + ({u32(), u32()} % (hi - lo + 1)));
    endfunction

    static function gq_tod_t tod();
      gq_tod_t t;
      t.sec  = {u32(), u32()};
      t.ns   = u32() % NS_PER_S;
      t.frac = {u32(), 8'h00};
      return t;
    endfunction

    static function gq_tod_t tod_at_ns(longint unsigned ns);
      gq_tod_t t;
      t = tod();
      t.sec = {16'h0, u32()};
      t.ns = ns;
      return t;
    endfunction

    // A signed offset of total value ns + frac, normalized
    static function gq_offset_t offset_ns(longint signed ns, logic [31:0] frac);
      gq_offset_t o;
      longint signed sec;
      longint signed rem;
      sec = ns / NS_PER_S;
      rem = ns % NS_PER_S;
      if (rem < 0) begin
        rem += NS_PER_S;
        sec -= 1;
      end
      o.sec  = sec[47:0];
      o.ns   = rem[29:0];
      o.frac = frac;
      return o;
    endfunction

    // Steps of several kinds: small of both signs, seconds, arbitrary fields
    static function gq_offset_t offset();
      gq_offset_t o;
      case (u32() % 5)
        0: o = offset_ns(longint'(u32() % 1000), u32());
        1: o = offset_ns(-longint'(u32() % 1000) - 1, u32());
        2: o = offset_ns(longint'(u32() % 4_000_000_000) - 2_000_000_000, u32());
        3: begin
          o.sec  = {u32(), u32()};
          o.ns   = u32() % NS_PER_S;
          o.frac = u32();
        end
        default: o = offset_ns((u32() % 3) - 1, 32'h0);
      endcase
      return o;
    endfunction

    static function logic [INCR_W-1:0] freq();
      longint signed delta;
      delta = longint'(gq_time_rand::range(0, 2 * 64'h0_0000_6AAA_AAAA)) - longint'(64'h6AAA_AAAA);
      return NOMINAL_INCR + delta[INCR_W-1:0];
    endfunction
  endclass

  // Drivers and helpers shared by every time test
  class gq_time_bench;
    string                                       test;
    int unsigned                                 n;
    gq_time_env                                  env;
    gq_apb_driver                                apb         [];
    virtual gq_port_vif                          port        [];
    virtual gq_apb_vif                           apb_vif     [];
    virtual gq_axis_vif #(.USER_W(RX_IN_USER_W)) rx_in;
    virtual gq_axis_vif #(.USER_W(TX_IN_USER_W)) tx_in;
    bit                                          has_streams;

    function new(string test);
      this.test = test;
      this.n = 0;
      env = new();
      has_streams = 1'b0;
    endfunction

    function void add(virtual gq_port_vif port_if, virtual gq_apb_vif apb_if);
      gq_apb_driver driver;
      driver = new(apb_if);
      port = new[n + 1] (port);
      apb_vif = new[n + 1] (apb_vif);
      apb = new[n + 1] (apb);
      port[n] = port_if;
      apb_vif[n] = apb_if;
      apb[n] = driver;
      env.add(port_if, apb_if);
      n++;
    endfunction

    task start(longint watchdog);
      int unsigned seed;
      if (!$value$plusargs("SEED=%d", seed)) seed = 1;
      void'($urandom(seed));
      gq_report::info($sformatf("test %s seed %0d, %0d instance(s)", test, seed, n));
      foreach (port[i]) begin
        // Assert reset from time zero, because a clocking drive lands only at the first edge
        port[i].rst_n = 1'b0;
        apb[i].idle();
        port[i].cb.rst_n <= 1'b0;
        port[i].cb.pps_in <= 1'b0;
        port[i].cb.tx_ts_lane <= '0;
        port[i].cb.tx_ts_pcs <= '0;
      end
      fork
        env.run();
      join_none
      fork
        begin
          virtual gq_port_vif first = port[0];
          repeat (watchdog) @(posedge first.clk);
          gq_report::error($sformatf("watchdog: %0d cycles", watchdog));
          gq_report::finish(test);
        end
      join_none
      wait_cycles(4);
      foreach (port[i]) port[i].cb.rst_n <= 1'b1;
      wait_cycles(2);
    endtask

    task finish();
      wait_cycles(8);
      gq_report::info($sformatf(
                      "%0d cycles, %0d equality checks, %0d new-epoch checks",
                      env.cycle,
                      env.equal_checks,
                      gq_time_port::change_checks
                      ));
      foreach (env.ports[i]) begin
        gq_time_port p;
        p = env.ports[i];
        gq_report::info($sformatf(
                        "port%0d: starts %0d by set-time %0d by handover (%0d timed)",
                        i,
                        p.set_starts,
                        p.handover_starts,
                        p.exact_handovers
                        ));
        gq_report::info($sformatf(
                        "port%0d: %0d continuity checks, loads %0d command %0d periodic",
                        i,
                        p.continuity_checks,
                        p.cmd_loads,
                        p.periodic_loads
                        ));
        gq_report::info($sformatf(
                        "port%0d: slews %0d done %0d replaced, %0d slew_active reads",
                        i,
                        p.slews_done,
                        p.slews_replaced,
                        p.slew_reads_checked
                        ));
        gq_report::info(
            $sformatf("port%0d: %0d pps pulses, %0d 1PPS captures", i, p.pps.pulses, p.pps_captures
            ));
      end
      gq_report::finish(test);
    endtask

    task wait_cycles(int cycles);
      virtual gq_port_vif first = port[0];
      repeat (cycles) @(first.cb);
    endtask

    task wr(int i, int unsigned addr, logic [31:0] data, logic [3:0] strb = 4'hF);
      apb[i].write(addr[11:0], data, strb);
    endtask

    task rd(int i, int unsigned addr, output logic [31:0] data);
      apb[i].read(addr[11:0], data);
    endtask

    task expect_reg(int i, int unsigned addr, logic [31:0] expected, logic [31:0] mask,
                    string what);
      logic [31:0] value;
      rd(i, addr, value);
      gq_report::check((value & mask) === (expected & mask), $sformatf(
                       "port%0d %s: 0x%03x reads %08x, expected %08x under mask %08x",
                       i,
                       what,
                       addr,
                       value,
                       expected,
                       mask
                       ));
    endtask

    task set_ctrl(int i, gq_role_e role, bit drive, bit servo = 1'b0, bit hw_fup = 1'b0);
      wr(i, A_CTRL,
         32'(role) | (32'(drive) << CTRL_DRIVE_EN) | (32'(servo) << CTRL_SERVO_EN) |
         (32'(hw_fup) << CTRL_HW_FUP_EN));
    endtask

    task write_set(int i, gq_tod_t t, logic [EPOCH_W-1:0] epoch = '0);
      wr(i, A_SET_SEC_HI, {12'h0, epoch, t.sec[47:32]});
      wr(i, A_SET_SEC_LO, t.sec[31:0]);
      wr(i, A_SET_NS, {2'b00, t.ns});
      wr(i, A_SET_FRAC, t.frac[FRAC_W-1:GUARD_W]);
    endtask

    task write_step(int i, gq_offset_t o);
      wr(i, A_STEP_SEC_HI, {16'h0, o.sec[47:32]});
      wr(i, A_STEP_SEC_LO, o.sec[31:0]);
      wr(i, A_STEP_NS, {2'b00, o.ns});
      wr(i, A_STEP_FRAC, o.frac);
    endtask

    task write_slew(int i, longint signed offset, int unsigned shift);
      logic [63:0] value;
      value = offset;
      wr(i, A_SLEW_SHIFT, shift);
      wr(i, A_SLEW_HI, value[63:32]);
      wr(i, A_SLEW_LO, value[31:0]);
    endtask

    task write_incr(int i, logic [INCR_W-1:0] value);
      wr(i, A_INCR_HI, {16'h0, value[47:32]});
      wr(i, A_INCR_LO, value[31:0]);
    endtask

    task command(int i, logic [31:0] bits);
      wr(i, A_TIME_CMD, bits);
    endtask

    task set_time(int i, gq_tod_t t, logic [EPOCH_W-1:0] epoch = '0);
      write_set(i, t, epoch);
      command(i, 32'(1) << CMD_SET_TIME);
    endtask

    // Read the chip epoch from any other instance with valid time, zero when there is none
    task chip_epoch(int not_this, output logic [EPOCH_W-1:0] epoch);
      logic [31:0] v;
      epoch = '0;
      for (int p = 0; p < n; p++) begin
        if (p == not_this || port[p].tod_valid !== 1'b1) continue;
        rd(p, A_TIME_STATE, v);
        if (v[TS_LOCAL_VALID]) begin
          epoch = v[7:4];
          return;
        end
      end
    endtask

    // Set the time on an instance that may lack valid time, with the chip epoch as software knows it
    task restart_time(int i, gq_tod_t t);
      logic [EPOCH_W-1:0] epoch;
      chip_epoch(i, epoch);
      gq_report::info($sformatf("set-time on port%0d with chip epoch %0d", i, epoch));
      set_time(i, t, epoch);
    endtask

    task step_time(int i, gq_offset_t o);
      write_step(i, o);
      command(i, 32'(1) << CMD_STEP);
    endtask

    task slew(int i, longint signed offset, int unsigned shift);
      write_slew(i, offset, shift);
      command(i, 32'(1) << CMD_SLEW);
    endtask

    task set_incr(int i, logic [INCR_W-1:0] value);
      write_incr(i, value);
      command(i, 32'(1) << CMD_INCR);
    endtask

    // Wait until instance i drives, up to a limit
    task wait_driving(int i, int limit, string what);
      int waited;
      waited = 0;
      while (!env.ports[i].driving && waited < limit) begin
        wait_cycles(1);
        waited++;
      end
      gq_report::check(env.ports[i].driving, $sformatf(
                       "port%0d does not drive %0d cycles after %s", i, limit, what));
    endtask

    task wait_valid(int i, int limit, string what);
      int waited;
      waited = 0;
      while (env.ports[i].s.tod_valid !== 1'b1 && waited < limit) begin
        wait_cycles(1);
        waited++;
      end
      gq_report::check(env.ports[i].s.tod_valid === 1'b1, $sformatf(
                       "port%0d time not valid %0d cycles after %s", i, limit, what));
    endtask

    // Start the chip time from instance i with drive_en and set-time
    task bootstrap(int i, gq_tod_t t);
      set_ctrl(i, ROLE_SLAVE, 1'b1);
      set_time(i, t);
      wait_driving(i, 40, "set-time");
      foreach (port[p]) wait_valid(p, 40, "first load");
      wr(i, A_STATUS, '1);
    endtask

    task check_time_state(int i, bit valid, bit driving, int epoch = -1, int slewing = -1);
      logic [31:0] v;
      rd(i, A_TIME_STATE, v);
      gq_report::check(
          v[TS_LOCAL_VALID] == valid && v[TS_DRIVING] == driving &&
                       (epoch < 0 || v[7:4] == epoch[3:0]) &&
                       (slewing < 0 || v[TS_SLEW_ACTIVE] == slewing[0]),
          $sformatf(
          "port%0d TIME_STATE %02x, expected valid %0d driving %0d epoch %0d slew %0d",
          i,
          v,
          valid,
          driving,
          epoch,
          slewing
          ));
    endtask

    task read_status(int i, output logic [31:0] v);
      rd(i, A_STATUS, v);
    endtask

    task expect_status_bit(int i, int bit_index, bit value, string what);
      logic [31:0] v;
      rd(i, A_STATUS, v);
      gq_report::check(v[bit_index] == value, $sformatf(
                       "port%0d %s: STATUS %03x, bit %0d expected %0d", i, what, v, bit_index, value
                       ));
    endtask

    task read_counter(int i, int index, output logic [31:0] v);
      rd(i, A_COUNTER0 + 4 * index, v);
    endtask

    task read_record(int i, output logic [255:0] rec);
      logic [31:0] v;
      for (int w = 0; w < 8; w++) begin
        rd(i, A_EVQ_DATA0 + 4 * w, v);
        rec[32*w+:32] = v;
      end
    endtask

    task pps_pulse(int i, int high_cycles);
      virtual gq_port_vif pv = port[i];
      wait_cycles(1);
      pv.cb.pps_in <= 1'b1;
      wait_cycles(high_cycles);
      pv.cb.pps_in <= 1'b0;
    endtask

    task reset_port(int i, int cycles);
      virtual gq_port_vif pv = port[i];
      wait_cycles(1);
      pv.cb.rst_n <= 1'b0;
      wait_cycles(cycles);
      pv.cb.rst_n <= 1'b1;
    endtask
  endclass

  // Set-time and first load, later set-times and periodic loads
  task automatic t_set_time(gq_time_bench tb);
    gq_time_port p;
    logic [31:0] v;
    int unsigned period;
    int unsigned loads;
    gq_tod_t t;
    p = tb.env.ports[0];
    period = gq_time_rand::range(4, 32);
    tb.wr(0, A_LOAD_PERIOD, period);
    tb.wr(0, A_PPS_WIDTH, 8);

    gq_report::info("drive request without valid time");
    tb.set_ctrl(0, ROLE_SLAVE, 1'b1);
    tb.wait_cycles(60);
    gq_report::check(!p.driving && p.s.tod_valid === 1'b0, "drives without valid time");
    tb.expect_status_bit(0, ST_HANDOVER_ERR, 1'b1, "drive_en without valid time");
    tb.check_time_state(0, 1'b0, 1'b0, 0);

    gq_report::info("set-time starts the drive");
    t = gq_time_rand::tod();
    tb.set_time(0, t);
    tb.wait_cycles(40);
    gq_report::check(p.set_starts == 1, $sformatf("%0d set-time starts seen", p.set_starts));
    tb.check_time_state(0, 1'b1, 1'b1, 1);

    gq_report::info("set-times while driving");
    loads = p.cmd_loads;
    for (int k = 0; k < 6; k++) begin
      case (k)
        0: t = gq_time_rand::tod_at_ns(NS_PER_S - 1);
        1: begin
          t = gq_time_rand::tod_at_ns(NS_PER_S - 5);
          t.sec = '1;
        end
        2: t = '0;
        default: t = gq_time_rand::tod();
      endcase
      tb.set_time(0, t);
      tb.wait_cycles(gq_time_rand::range(20, 40));
    end
    gq_report::check(p.cmd_loads == loads + 6, $sformatf(
                     "%0d command loads, expected 6", p.cmd_loads - loads));
    tb.check_time_state(0, 1'b1, 1'b1, 7);

    gq_report::info($sformatf("periodic loads every %0d words", period));
    loads = p.periodic_loads;
    tb.wait_cycles(5 * period + 10);
    gq_report::check(p.periodic_loads >= loads + 4, $sformatf(
                     "%0d periodic loads in %0d words", p.periodic_loads - loads, 5 * period + 10));

    gq_report::info("a load in every word, then in every second word");
    tb.wr(0, A_LOAD_PERIOD, 1);
    tb.wait_cycles(60);
    tb.wr(0, A_LOAD_PERIOD, 2);
    tb.wait_cycles(60);

    gq_report::info("no periodic loads with LOAD_PERIOD 0");
    tb.wr(0, A_LOAD_PERIOD, 0);
    tb.wait_cycles(200);
    tb.expect_status_bit(0, ST_ECHO_MISMATCH, 1'b0, "loopback");
  endtask

  // Flywheel without a driver, then a handover back to the same instance
  task automatic t_flywheel(gq_time_bench tb);
    gq_time_port p;
    logic [INCR_W-1:0] f1;
    logic [INCR_W-1:0] f2;
    p = tb.env.ports[0];
    tb.wr(0, A_LOAD_PERIOD, gq_time_rand::range(8, 40));
    tb.bootstrap(0, gq_time_rand::tod());
    f1 = gq_time_rand::freq();
    tb.set_incr(0, f1);
    tb.wait_cycles(40);

    for (int round = 0; round < 3; round++) begin
      gq_report::info($sformatf("round %0d: drive stops, time flywheels", round));
      tb.wr(0, A_STATUS, '1);
      tb.set_ctrl(0, ROLE_SLAVE, 1'b0);
      tb.wait_cycles(gq_time_rand::range(50, 300));
      gq_report::check(!p.driving && p.s.tod_valid === 1'b1, "time not held while flywheeling");
      tb.expect_status_bit(0, ST_TIME_LOST, 1'b1, "bus lost");
      tb.check_time_state(0, 1'b1, 1'b0);

      f2 = gq_time_rand::freq();
      tb.set_incr(0, f2);
      tb.wait_cycles(gq_time_rand::range(10, 100));

      gq_report::info("drive again with valid time");
      tb.set_ctrl(0, ROLE_SLAVE, 1'b1);
      tb.wait_driving(0, 40, "drive_en with valid time");
      tb.wait_cycles(60);
      gq_report::check(p.handover_starts == round + 1, $sformatf(
                       "%0d handover starts, expected %0d", p.handover_starts, round + 1));
      tb.expect_status_bit(0, ST_HANDOVER_ERR, 1'b0, "drive_en with valid time");
      tb.check_time_state(0, 1'b1, 1'b1, 1);
      f1 = gq_time_rand::freq();
      tb.set_incr(0, f1);
      tb.wait_cycles(40);
    end

    gq_report::info("a set-time while drive_en is clear has no effect");
    tb.set_ctrl(0, ROLE_SLAVE, 1'b0);
    tb.wait_cycles(30);
    tb.set_time(0, gq_time_rand::tod());
    tb.wait_cycles(60);
    gq_report::check(!p.driving, "set-time with drive_en clear started the drive");

    for (int k = 0; k < 4; k++) begin
      int unsigned starts;
      starts = p.set_starts;
      gq_report::info("a set-time in the handover wait starts the drive");
      // The handover word would come 27 cycles after the request; the set-time word comes first
      tb.write_set(0, gq_time_rand::tod());
      tb.set_ctrl(0, ROLE_SLAVE, 1'b1);
      tb.wait_cycles(gq_time_rand::range(0, 12));
      tb.command(0, 32'(1) << CMD_SET_TIME);
      tb.wait_cycles(60);
      gq_report::check(p.driving && p.set_starts == starts + 1,
                       "set-time in the handover wait did not start the drive");
      tb.set_ctrl(0, ROLE_SLAVE, 1'b0);
      tb.wait_cycles(40);
    end
  endtask

  // Software frequency changes, and none while the servo owns the counter
  task automatic t_freq(gq_time_bench tb);
    gq_time_port p;
    p = tb.env.ports[0];
    tb.wr(0, A_LOAD_PERIOD, gq_time_rand::range(8, 64));
    tb.bootstrap(0, gq_time_rand::tod());
    for (int k = 0; k < 8; k++) begin
      logic [INCR_W-1:0] f;
      f = (k == 3) ? NOMINAL_INCR : gq_time_rand::freq();
      gq_report::info($sformatf("increment %012x", f));
      tb.write_incr(0, f);
      tb.wait_cycles(gq_time_rand::range(0, 30));
      tb.command(0, 32'(1) << CMD_INCR);
      tb.wait_cycles(gq_time_rand::range(20, 200));
      gq_report::check(p.freq_exp === f && p.prev_word.freq === f, $sformatf(
                       "bus freq %012x, expected %012x", p.prev_word.freq, f));
    end

    gq_report::info("two increments in consecutive accesses");
    tb.set_incr(0, gq_time_rand::freq());
    tb.command(0, 32'(1) << CMD_INCR);
    tb.wait_cycles(40);

    gq_report::info("servo_en ignores software increments");
    tb.set_incr(0, NOMINAL_INCR);
    tb.wait_cycles(30);
    tb.set_ctrl(0, ROLE_SLAVE, 1'b1, 1'b1);
    tb.set_incr(0, gq_time_rand::freq());
    tb.wait_cycles(100);
    gq_report::check(p.prev_word.freq === NOMINAL_INCR, $sformatf(
                     "freq %012x changed under servo_en", p.prev_word.freq));
    tb.set_ctrl(0, ROLE_SLAVE, 1'b1, 1'b0);
    tb.wait_cycles(50);
  endtask

  // Slews: exact total, rate, replacement and a clamp of SLEW_SHIFT
  task automatic t_slew(gq_time_bench tb);
    gq_time_port   p;
    int unsigned   shift;
    longint signed offset;
    int unsigned   done;
    p = tb.env.ports[0];
    tb.wr(0, A_LOAD_PERIOD, gq_time_rand::range(8, 64));
    tb.bootstrap(0, gq_time_rand::tod());

    for (int k = 0; k < 8; k++) begin
      shift  = gq_time_rand::range(0, 8);
      offset = longint'(gq_time_rand::range(1, 64'd1 << (14 + shift)));
      if (gq_time_rand::u32() % 2) offset = -offset;
      gq_report::info($sformatf("slew %0d over 2^%0d words", offset, shift));
      done = p.slews_done;
      tb.slew(0, offset, shift);
      if ((1 << shift) > 40) begin
        tb.wait_cycles(20);
        tb.check_time_state(0, 1'b1, 1'b1, -1, 1);
      end
      tb.wait_cycles((1 << shift) + 40);
      gq_report::check(p.slews_done == done + 1, $sformatf("slew %0d not completed", k));
      tb.check_time_state(0, 1'b1, 1'b1, -1, 0);
    end

    gq_report::info("slews with a step near half the increment");
    for (int k = 0; k < 2; k++) begin
      done = p.slews_done;
      // 0xD400 << 24 in 2^-40 ns is 0.828 ns, just under half of NOMINAL_INCR
      tb.slew(0, (k == 0) ? 64'shD400 * 32 : -64'shD400 * 32, 5);
      tb.wait_cycles(80);
      gq_report::check(p.slews_done == done + 1, "large slew not completed");
    end

    gq_report::info("a new slew replaces a running one");
    done = p.slews_done;
    tb.slew(0, 40_000, 8);
    tb.wait_cycles(gq_time_rand::range(30, 150));
    tb.slew(0, -3_000, 4);
    tb.wait_cycles(300);
    gq_report::check(p.slews_replaced == 1 && p.slews_done == done + 1, $sformatf(
                     "%0d replaced, %0d done", p.slews_replaced, p.slews_done - done));

    gq_report::info("increment change during a slew");
    done = p.slews_done;
    tb.slew(0, 200_000, 7);
    tb.wait_cycles(40);
    tb.set_incr(0, gq_time_rand::freq());
    tb.wait_cycles(200);
    gq_report::check(p.slews_done == done + 1, "slew with an increment change not completed");

    gq_report::info("SLEW_SHIFT above 24 acts as 24");
    tb.slew(0, -1_000, 31);
    tb.expect_reg(0, A_SLEW_SHIFT, 31, 32'h1F, "SLEW_SHIFT holds 31");
    tb.wait_cycles(100);
    gq_report::check(p.slew_active && p.slew_step === INCR_W'(-48'sd1000), $sformatf(
                     "slew step %012x with SLEW_SHIFT 31", p.slew_step));
    tb.slew(0, 300, 2);
    tb.wait_cycles(60);
    tb.check_time_state(0, 1'b1, 1'b1, -1, 0);
  endtask

  // Phase steps of both signs and an epoch wrap
  task automatic t_step(gq_time_bench tb);
    gq_time_port p;
    int unsigned loads;
    p = tb.env.ports[0];
    tb.wr(0, A_LOAD_PERIOD, gq_time_rand::range(8, 64));
    tb.bootstrap(0, gq_time_rand::tod());
    loads = p.cmd_loads;
    for (int k = 0; k < 18; k++) begin
      gq_offset_t o;
      o = gq_time_rand::offset();
      gq_report::info($sformatf(
                      "step %0d: sec %0d ns %0d frac %08x", k, $signed(o.sec), o.ns, o.frac));
      tb.step_time(0, o);
      tb.wait_cycles(gq_time_rand::range(20, 60));
    end
    gq_report::check(p.cmd_loads == loads + 18, $sformatf(
                     "%0d step loads, expected 18", p.cmd_loads - loads));
    tb.check_time_state(0, 1'b1, 1'b1, (1 + 18) % 16);

    gq_report::info("back-to-back steps");
    tb.write_step(0, gq_time_rand::offset_ns(-7, 32'h8000_0000));
    for (int k = 0; k < 3; k++) tb.command(0, 32'(1) << CMD_STEP);
    tb.wait_cycles(40);
    gq_report::check(p.cmd_loads == loads + 21, $sformatf(
                     "%0d step loads, expected 21", p.cmd_loads - loads));

    gq_report::info("a step on an instance that does not drive has no effect");
    tb.set_ctrl(0, ROLE_SLAVE, 1'b0);
    tb.wait_cycles(10);
    tb.step_time(0, gq_time_rand::offset_ns(500, 0));
    tb.wait_cycles(50);
    tb.set_ctrl(0, ROLE_SLAVE, 1'b1);
    tb.wait_driving(0, 40, "drive_en");
    tb.wait_cycles(30);
    tb.check_time_state(0, 1'b1, 1'b1, (1 + 21) % 16);
  endtask

  // Bursts of steps at every phase of the periodic load
  task automatic t_step_burst(gq_time_bench tb);
    gq_time_port p;
    int unsigned loads;
    int unsigned issued;
    p = tb.env.ports[0];
    tb.wr(0, A_LOAD_PERIOD, 12);
    tb.bootstrap(0, gq_time_rand::tod());
    loads  = p.cmd_loads;
    issued = 0;
    for (int k = 0; k < 36; k++) begin
      int unsigned burst;
      burst = 1 + k % 3;
      tb.write_step(0, gq_time_rand::offset());
      tb.wait_cycles(k % 12);
      gq_report::info($sformatf(
                      "%0d steps in consecutive accesses at cycle %0d", burst, tb.env.cycle));
      repeat (burst) tb.command(0, 32'(1) << CMD_STEP);
      issued += burst;
      tb.wait_cycles(40);
      gq_report::check(p.cmd_loads == loads + issued, $sformatf(
                       "%0d step loads for %0d steps", p.cmd_loads - loads, issued));
      loads  = p.cmd_loads;
      issued = 0;
    end
  endtask

  // Steps whose window holds a nanosecond rollover at 10^9
  task automatic t_step_rollover(gq_time_bench tb);
    gq_time_port p;
    int unsigned loads;
    p = tb.env.ports[0];
    tb.wr(0, A_LOAD_PERIOD, 16);
    tb.bootstrap(0, gq_time_rand::tod());
    loads = p.cmd_loads;
    for (int k = 0; k < 12; k++) begin
      gq_tod_t t;
      gq_offset_t o;
      case (k % 6)
        0: begin
          t = gq_time_rand::tod_at_ns(NS_PER_S - gq_time_rand::range(1, 30));
          o = gq_time_rand::offset_ns(gq_time_rand::range(1, 20), gq_time_rand::u32());
        end
        1: begin
          t = gq_time_rand::tod_at_ns(NS_PER_S - gq_time_rand::range(1, 30));
          o = gq_time_rand::offset_ns(-longint'(gq_time_rand::range(1, 40)), gq_time_rand::u32());
        end
        2: begin
          t = gq_time_rand::tod_at_ns(gq_time_rand::range(0, 10));
          o = gq_time_rand::offset_ns(-longint'(gq_time_rand::range(20, 60)), gq_time_rand::u32());
        end
        3: begin
          t = gq_time_rand::tod_at_ns(NS_PER_S - 20);
          t.frac = 40'hFF_FFFF_FF00;
          o = gq_time_rand::offset_ns(0, 32'hFFFF_FFFF);
        end
        4: begin
          t = gq_time_rand::tod_at_ns(gq_time_rand::range(0, 5));
          t.sec = '0;
          o = gq_time_rand::offset_ns(-longint'(gq_time_rand::range(10, 30)), gq_time_rand::u32());
        end
        default: begin
          t = gq_time_rand::tod_at_ns(NS_PER_S - 25);
          o = gq_time_rand::offset_ns(longint'(NS_PER_S) - 3, gq_time_rand::u32());
        end
      endcase
      gq_report::info(
          $sformatf("set %s then step ns %0d", gq_tod_math::str(t), $signed(o.sec) * NS_PER_S + o.ns
          ));
      tb.write_step(0, o);
      tb.set_time(0, t);
      tb.command(0, 32'(1) << CMD_STEP);
      tb.wait_cycles(50);
    end
    gq_report::check(p.cmd_loads == loads + 24, $sformatf(
                     "%0d command loads, expected 24", p.cmd_loads - loads));

    // Offsets with STEP_NS at 10^9 - 1 wrap with the increment alone, before the time is added
    loads = p.cmd_loads;
    for (int k = 0; k < 8; k++) begin
      gq_tod_t t;
      gq_offset_t o;
      o.sec = '1;
      o.ns  = NS_PER_S - 1;
      case (k % 4)
        0: o.frac = 32'h0;
        1: o.frac = 32'h8000_0000;
        2: o.frac = 32'hFFFF_FFFF;
        default: begin
          o.sec  = -48'sd2;
          o.frac = gq_time_rand::u32();
        end
      endcase

      // Place the step word, two words after the set-time, just below 10^9 or just past 0
      if (k < 4) t = gq_time_rand::tod_at_ns(NS_PER_S - gq_time_rand::range(4, 8));
      else if (k % 2 == 0) t = gq_time_rand::tod_at_ns(NS_PER_S - gq_time_rand::range(1, 3));
      else t = gq_time_rand::tod_at_ns(gq_time_rand::range(0, 3));
      if (k == 6) t.sec = '0;
      gq_report::info($sformatf(
                      "set %s then step %0d s %0d ns frac %08x",
                      gq_tod_math::str(
                          t
                      ),
                      longint'($signed(
                          o.sec
                      )),
                      o.ns,
                      o.frac
                      ));
      tb.write_step(0, o);
      tb.set_time(0, t);
      tb.command(0, 32'(1) << CMD_STEP);
      tb.wait_cycles(40);
    end
    gq_report::check(p.cmd_loads == loads + 16, $sformatf(
                     "%0d command loads for the wrapping offsets, expected 16", p.cmd_loads - loads
                     ));
  endtask

  // Command priority inside one write and under servo_en
  task automatic t_cmd_priority(gq_time_bench tb);
    gq_time_port p;
    int unsigned loads;
    int unsigned done;
    p = tb.env.ports[0];
    tb.wr(0, A_LOAD_PERIOD, 32);
    tb.bootstrap(0, gq_time_rand::tod());

    gq_report::info("set-time and step in one write");
    loads = p.cmd_loads;
    tb.write_step(0, gq_time_rand::offset_ns(123, 0));
    tb.write_set(0, gq_time_rand::tod());
    tb.command(0, (32'(1) << CMD_SET_TIME) | (32'(1) << CMD_STEP));
    tb.wait_cycles(40);
    gq_report::check(p.cmd_loads == loads + 1, "set-time and step gave more than one load");

    gq_report::info("step and slew in one write");
    loads = p.cmd_loads;
    done  = p.slews_done;
    tb.write_slew(0, 5_000, 3);
    tb.command(0, (32'(1) << CMD_STEP) | (32'(1) << CMD_SLEW));
    tb.wait_cycles(40);
    gq_report::check(p.cmd_loads == loads + 1 && p.slews_done == done,
                     "step and slew in one write");

    gq_report::info("slew and increment in one write");
    tb.write_incr(0, gq_time_rand::freq());
    tb.command(0, (32'(1) << CMD_SLEW) | (32'(1) << CMD_INCR));
    tb.wait_cycles(40);
    gq_report::check(p.slews_done == done + 1, "slew with an increment in one write");

    gq_report::info("TIME_CMD without pstrb[0] does nothing");
    loads = p.cmd_loads;
    tb.write_step(0, gq_time_rand::offset_ns(77, 0));
    tb.wr(0, A_TIME_CMD, 32'(1) << CMD_STEP, 4'b1110);
    tb.wait_cycles(40);
    gq_report::check(p.cmd_loads == loads, "step acted without pstrb[0]");

    gq_report::info("servo_en: software step, slew and increment are ignored");
    tb.set_incr(0, NOMINAL_INCR);
    tb.wait_cycles(30);
    tb.set_ctrl(0, ROLE_SLAVE, 1'b1, 1'b1);
    loads = p.cmd_loads;
    done  = p.slews_done;
    tb.step_time(0, gq_time_rand::offset_ns(-321, 0));
    tb.slew(0, 7_000, 3);
    tb.set_incr(0, gq_time_rand::freq());
    tb.wait_cycles(60);
    gq_report::check(p.cmd_loads == loads && p.slews_done == done,
                     "software commands acted under servo_en");
    gq_report::info("servo_en: software set-time acts");
    tb.set_time(0, gq_time_rand::tod());
    tb.wait_cycles(40);
    gq_report::check(p.cmd_loads == loads + 1, "set-time under servo_en");
    tb.set_ctrl(0, ROLE_SLAVE, 1'b1, 1'b0);
    tb.wait_cycles(30);
  endtask

  // Snapshots of the local time in the access phase cycle
  task automatic t_snapshot(gq_time_bench tb);
    gq_time_port p;
    p = tb.env.ports[0];
    for (int k = 0; k < 10; k++) begin
      logic [31:0] v[4];
      gq_sample_t s;
      if (k == 2) tb.bootstrap(0, gq_time_rand::tod());
      if (k == 6) tb.set_time(0, gq_time_rand::tod_at_ns(NS_PER_S - 3));
      tb.wait_cycles(gq_time_rand::range(0, 20));
      tb.command(0,
                 (k == 8) ? ((32'(1) << CMD_SNAPSHOT) | (32'(1) << CMD_SET_TIME)) :
                     (32'(1) << CMD_SNAPSHOT));
      s = p.snap_sample;
      tb.wait_cycles(gq_time_rand::range(0, 30));
      for (int w = 0; w < 4; w++) tb.rd(0, A_SNAP_SEC_HI + 4 * w, v[w]);
      gq_report::check(
          p.snap_taken && v[0] === {16'h0, s.tod_sec[47:32]} &&
                       v[1] === s.tod_sec[31:0] && v[2] === {s.tod_valid, 1'b0, s.tod_ns} &&
                       v[3] === s.tod_frac,
          $sformatf(
          "snapshot %0d reads %04x_%08x %08x %08x, tod was %b %0d.%09d+%08x",
          k,
          v[0],
          v[1],
          v[2],
          v[3],
          s.tod_valid,
          s.tod_sec,
          s.tod_ns,
          s.tod_frac
          ));
    end
  endtask

  // 1PPS output: width, both offset signs, restart and disable
  task automatic t_pps_out(gq_time_bench tb);
    gq_time_port p;
    int unsigned pulses;
    int unsigned crossings;
    p = tb.env.ports[0];
    tb.wr(0, A_LOAD_PERIOD, 32);
    tb.bootstrap(0, gq_time_rand::tod());
    crossings = 0;
    pulses = p.pps.pulses;
    for (int k = 0; k < 10; k++) begin
      int signed offset;
      int unsigned width;
      longint signed crossing_ns;
      gq_tod_t t;
      case (k % 5)
        0: offset = 0;
        1: offset = int'(gq_time_rand::range(1, NS_PER_S - 1));
        2: offset = -int'(gq_time_rand::range(1, NS_PER_S - 1));
        3: offset = NS_PER_S - 1;
        default: offset = -(NS_PER_S - 1);
      endcase
      width = (k == 7) ? 0 : gq_time_rand::range(1, 60);
      tb.wr(0, A_PPS_WIDTH, 0);
      tb.wr(0, A_PPS_OFFSET, offset);
      tb.wait_cycles(4);
      tb.wr(0, A_PPS_WIDTH, width);
      crossing_ns = longint'(offset) % NS_PER_S;
      if (crossing_ns < 0) crossing_ns += NS_PER_S;
      crossing_ns -= longint'(gq_time_rand::range(60, 200));
      if (crossing_ns < 0) crossing_ns += NS_PER_S;
      t = gq_time_rand::tod_at_ns(crossing_ns);
      gq_report::info($sformatf(
                      "offset %0d ns, width %0d, time %s", offset, width, gq_tod_math::str(t)));
      tb.set_time(0, t);
      tb.wait_cycles(200 + width);
      if (width != 0) crossings++;
      if (k == 4) begin
        gq_report::info("a new second during a pulse restarts its width");
        tb.wr(0, A_PPS_WIDTH, 0);
        tb.wr(0, A_PPS_OFFSET, 0);
        tb.wait_cycles(4);
        tb.wr(0, A_PPS_WIDTH, 300);
        tb.set_time(0, gq_time_rand::tod_at_ns(NS_PER_S - 20));
        tb.wait_cycles(100);
        tb.set_time(0, gq_time_rand::tod_at_ns(NS_PER_S - 30));
        tb.wait_cycles(450);
      end
    end
    gq_report::check(p.pps.pulses >= pulses + crossings, $sformatf(
                     "%0d pulses for %0d second crossings", p.pps.pulses - pulses, crossings));

    // Cross seconds whose low 32 bits are zero, so the offset borrows from or carries into the
    // high seconds. With offsets up to 1000 ns the local second boundary is passed as well, and
    // only the crossing of tod - PPS_OFFSET is a new second.
    for (int k = 0; k < 6; k++) begin
      int signed offset;
      int unsigned width;
      int unsigned lead_ns;
      int unsigned span_ns;
      longint signed start_ns;
      logic [47:0] cross_sec;
      gq_tod_t t;
      case (k)
        0: offset = 1000;
        1: offset = int'(gq_time_rand::range(50, 1000));
        2: offset = NS_PER_S - 1;
        3: offset = -1000;
        4: offset = -int'(gq_time_rand::range(50, 1000));
        default: offset = -(NS_PER_S - 1);
      endcase
      lead_ns = gq_time_rand::range(80, 160);
      span_ns = (offset >= -1000 && offset <= 1000) ? ((offset > 0) ? offset : -offset) : 0;

      // Start lead_ns before the crossing or the local second boundary, whichever comes first
      t = gq_time_rand::tod();
      if (offset > 0) begin
        t.sec = {(k == 2) ? 16'h0000 : (k == 0) ? 16'h0001 : 16'(gq_time_rand::u32()), 32'h0};
        start_ns = longint'(offset) - span_ns - lead_ns;
      end else begin
        t.sec = {(k == 5) ? 16'hFFFF : 16'(gq_time_rand::u32()), 32'hFFFF_FFFF};
        start_ns = longint'(NS_PER_S) + longint'(offset) - lead_ns;
      end
      cross_sec = (offset > 0) ? t.sec : t.sec + 48'd1;
      if (start_ns < 0) begin
        start_ns += NS_PER_S;
        t.sec -= 48'd1;
      end
      t.ns  = start_ns[29:0];
      width = gq_time_rand::range(1, 30);
      gq_report::info($sformatf(
                      "offset %0d ns, width %0d, time %s", offset, width, gq_tod_math::str(t)));
      tb.wr(0, A_PPS_WIDTH, 0);
      tb.wr(0, A_PPS_OFFSET, offset);
      tb.wait_cycles(4);
      tb.wr(0, A_PPS_WIDTH, width);
      tb.set_time(0, t);

      // Count from after the load reaches tod_*
      tb.wait_cycles(TOD_CMD_MAX + TBUS_CHIP_FLOPS + D_TOD + 4);
      pulses = p.pps.pulses;
      tb.wait_cycles((lead_ns + span_ns) * 3 / 5 + width + 20);
      gq_report::check(
          p.pps.pulses == pulses + 1, $sformatf(
          "%0d pulses at the crossing into seconds %012x", p.pps.pulses - pulses, cross_sec));
    end

    // A PPS_OFFSET write that moves tod - PPS_OFFSET into another second starts a pulse
    gq_report::info("offset writes while the output is enabled");
    tb.wr(0, A_PPS_WIDTH, 0);
    tb.wr(0, A_PPS_OFFSET, 0);
    tb.wait_cycles(4);
    tb.wr(0, A_PPS_WIDTH, 6);
    tb.set_time(0, gq_time_rand::tod_at_ns(500_000_000));
    tb.wait_cycles(TOD_CMD_MAX + TBUS_CHIP_FLOPS + D_TOD + 10);
    for (int k = 0; k < 4; k++) begin
      int signed offset;
      offset = (k == 0) ? 600_000_000 : (k == 1) ? 100_000_000 : (k == 2) ? 200_000_000 : -600_000_000;
      pulses = p.pps.pulses;
      tb.wr(0, A_PPS_OFFSET, offset);
      tb.wait_cycles(20);
      gq_report::check(p.pps.pulses == pulses + ((k == 2) ? 0 : 1), $sformatf(
                       "%0d pulses after PPS_OFFSET %0d", p.pps.pulses - pulses, offset));
    end
  endtask

  // 1PPS input captures: records, capture registers, counter, status and interrupt
  task automatic t_pps_in(gq_time_bench tb);
    gq_time_port p;
    logic [31:0] v;
    logic [255:0] rec;
    p = tb.env.ports[0];
    tb.wr(0, A_LOAD_PERIOD, 32);
    tb.wr(0, A_PPS_WIDTH, 4);

    gq_report::info("capture without valid time");
    tb.pps_pulse(0, 3);
    tb.wait_cycles(20);
    tb.read_record(0, rec);
    gq_report::check(rec === p.evq.head(), $sformatf(
                     "record %064x, expected %064x", rec, p.evq.head()));
    tb.wr(0, A_EVQ_POP, 0);
    p.last_capture = p.evq.head();

    tb.bootstrap(0, gq_time_rand::tod_at_ns(NS_PER_S - 5_000));
    tb.wr(0, A_STATUS, '1);
    tb.wr(0, A_IRQ_EN, 32'(1) << ST_PPS_IN);
    tb.wait_cycles(4);
    gq_report::check(tb.port[0].irq === 1'b0, "irq without a status bit");
    for (int k = 0; k < 6; k++) begin
      logic [255:0] expected;
      logic [ 31:0] cnt;
      if (k == 3) tb.step_time(0, gq_time_rand::offset_ns(-2_000, gq_time_rand::u32()));
      tb.wait_cycles(gq_time_rand::range(0, 40));
      tb.pps_pulse(0, gq_time_rand::range(2, 6));
      tb.wait_cycles(20);
      expected = p.last_capture;
      tb.rd(0, A_PPS_SEC_HI, v);
      gq_report::check(v === {16'h0, expected[132:117]}, $sformatf("PPS_SEC_HI %08x", v));
      tb.rd(0, A_PPS_SEC_HI + 4, v);
      gq_report::check(v === expected[116:85], $sformatf("PPS_SEC_LO %08x", v));
      tb.rd(0, A_PPS_SEC_HI + 8, v);
      gq_report::check(v === {expected[249], 1'b0, expected[84:55]}, $sformatf("PPS_NS %08x", v));
      tb.rd(0, A_PPS_SEC_HI + 12, v);
      gq_report::check(v === expected[54:23], $sformatf("PPS_FRAC %08x", v));
      tb.read_counter(0, CNT_INDEX_PPS_IN, cnt);
      gq_report::check(cnt == p.cnt_pps_in, $sformatf(
                       "CNT_PPS_IN %0d, expected %0d", cnt, p.cnt_pps_in));
      tb.rd(0, A_STATUS, v);
      gq_report::check(v[ST_PPS_IN] && v[ST_EVQ_NONEMPTY] && tb.port[0].irq === 1'b1, $sformatf(
                       "STATUS %03x irq %b after a 1PPS input", v, tb.port[0].irq));
      tb.expect_reg(0, A_EVQ_STATUS, p.evq.records.size(), '1, "EVQ_STATUS");
      if (k % 2 == 1) begin
        tb.wr(0, A_STATUS, 32'(1) << ST_PPS_IN);
        tb.wait_cycles(3);
        tb.rd(0, A_STATUS, v);
        gq_report::check(!v[ST_PPS_IN] && tb.port[0].irq === 1'b0, $sformatf(
                         "STATUS %03x irq %b after clearing pps_in", v, tb.port[0].irq));
      end
    end

    gq_report::info("read and pop every record");
    while (p.evq.records.size() > 0) begin
      logic [255:0] expected;
      expected = p.evq.head();
      tb.read_record(0, rec);
      gq_report::check(rec === expected, $sformatf("record %064x, expected %064x", rec, expected));
      tb.wr(0, A_EVQ_POP, gq_time_rand::u32());
    end
    tb.expect_reg(0, A_EVQ_STATUS, 0, '1, "EVQ_STATUS when empty");
    tb.expect_status_bit(0, ST_EVQ_NONEMPTY, 1'b0, "empty queue");
  endtask

  // Random command sequences on one driving instance
  task automatic t_random(gq_time_bench tb);
    gq_time_port p;
    p = tb.env.ports[0];
    tb.wr(0, A_LOAD_PERIOD, gq_time_rand::range(4, 64));
    tb.wr(0, A_PPS_WIDTH, gq_time_rand::range(1, 30));
    tb.wr(0, A_PPS_OFFSET, int'(gq_time_rand::range(0, 2 * NS_PER_S - 2)) - int'(NS_PER_S - 1));
    tb.bootstrap(0, gq_time_rand::tod_at_ns(NS_PER_S - 2_000));
    for (int k = 0; k < 60; k++) begin
      case (gq_time_rand::u32() % 7)
        0: tb.step_time(0, gq_time_rand::offset());
        1:
        tb.set_time(0, (gq_time_rand::u32() % 2) ? gq_time_rand::tod() : gq_time_rand::tod_at_ns(
                    NS_PER_S - gq_time_rand::range(1, 300)));
        2: tb.set_incr(0, gq_time_rand::freq());
        3: begin
          int unsigned shift;
          shift = gq_time_rand::range(0, 6);
          tb.slew(0, longint'(gq_time_rand::range(1, 64'd1 << (13 + shift)
                  )) * ((gq_time_rand::u32() % 2) ? 1 : -1), shift);
          if (gq_time_rand::u32() % 2) tb.set_incr(0, gq_time_rand::freq());
          tb.wait_cycles((1 << shift) + 20);
        end
        4: begin
          tb.write_step(0, gq_time_rand::offset());
          repeat (gq_time_rand::range(2, 4)) tb.command(0, 32'(1) << CMD_STEP);
        end
        5: begin
          tb.set_ctrl(0, ROLE_SLAVE, 1'b0);
          tb.wait_cycles(gq_time_rand::range(5, 200));
          tb.set_ctrl(0, ROLE_SLAVE, 1'b1);
          tb.wait_driving(0, 60, "drive_en");
        end
        default: tb.pps_pulse(0, 2);
      endcase
      tb.wait_cycles(gq_time_rand::range(TOD_CMD_MAX + 2, 120));
    end
    tb.wait_cycles(100);
  endtask

  // Event queue overflow with 70 captures, pops, and a pop meeting a new record
  task automatic t_evq_full(gq_time_bench tb);
    gq_time_port p;
    logic [31:0] v;
    logic [255:0] rec;
    p = tb.env.ports[0];
    tb.wr(0, A_LOAD_PERIOD, 64);
    tb.wr(0, A_PPS_WIDTH, 2);
    tb.bootstrap(0, gq_time_rand::tod());
    tb.wr(0, A_IRQ_EN, 32'(1) << ST_EVQ_OVERFLOW);

    gq_report::info("70 1PPS input edges");
    for (int k = 0; k < 70; k++) begin
      tb.pps_pulse(0, gq_time_rand::range(2, 4));
      tb.wait_cycles(gq_time_rand::range(3, 8));
    end
    tb.wait_cycles(20);
    tb.expect_reg(0, A_EVQ_STATUS, 64, '1, "EVQ_STATUS when full");
    tb.read_counter(0, CNT_INDEX_EVQ_DROP, v);
    gq_report::check(v == 6 && p.evq.drops == 6, $sformatf(
                     "CNT_EVQ_DROP %0d, model %0d", v, p.evq.drops));
    tb.read_counter(0, CNT_INDEX_PPS_IN, v);
    gq_report::check(v == 70, $sformatf("CNT_PPS_IN %0d, expected 70", v));
    tb.rd(0, A_STATUS, v);
    gq_report::check(v[ST_EVQ_OVERFLOW] && v[ST_EVQ_NONEMPTY] && tb.port[0].irq === 1'b1, $sformatf(
                     "STATUS %03x irq %b with a full queue", v, tb.port[0].irq));

    gq_report::info("pop all 64 records");
    for (int k = 0; k < 64; k++) begin
      tb.read_record(0, rec);
      gq_report::check(rec === p.evq.head(), $sformatf(
                       "record %0d %064x, expected %064x", k, rec, p.evq.head()));
      tb.wr(0, A_EVQ_POP, 0, 4'(k));
    end
    tb.expect_reg(0, A_EVQ_STATUS, 0, '1, "EVQ_STATUS after 64 pops");
    tb.read_record(0, rec);
    gq_report::check(rec === '0, "EVQ_DATA of an empty queue");
    tb.wr(0, A_EVQ_POP, 0);
    tb.expect_reg(0, A_EVQ_STATUS, 0, '1, "pop of an empty queue");
    tb.wr(0, A_STATUS, 32'(1) << ST_EVQ_OVERFLOW);
    tb.wait_cycles(3);
    gq_report::check(tb.port[0].irq === 1'b0, "irq after clearing evq_overflow");

    gq_report::info("pop meets a new record");
    tb.pps_pulse(0, 2);
    tb.wait_cycles(20);
    for (int d = 0; d < 12; d++) begin
      fork
        tb.pps_pulse(0, 3);
        begin
          tb.wait_cycles(d);
          tb.wr(0, A_EVQ_POP, 0);
        end
      join
      tb.wait_cycles(20);
      tb.expect_reg(0, A_EVQ_STATUS, 1, '1, $sformatf("queue after a pop at offset %0d", d));
      tb.read_record(0, rec);
      gq_report::check(rec === p.evq.head(), $sformatf("head record at offset %0d", d));
    end
  endtask

  // Reset value and access type of every register
  task automatic t_reg_reset(gq_time_bench tb);
    logic [31:0] v;
    logic [31:0] data;
    logic err;
    gq_reg_map::build();
    gq_report::info("reset values");
    foreach (gq_reg_map::regs[a]) begin
      tb.apb[0].access(1'b0, a[11:0], 0, 0, v, err);
      gq_report::check(err === 1'b0, $sformatf("%s read answered pslverr", gq_reg_map::regs[a].name
                       ));
      if (gq_reg_map::regs[a].reset_known)
        gq_report::check(v === gq_reg_map::regs[a].reset, $sformatf(
                         "%s resets to %08x, expected %08x",
                         gq_reg_map::regs[a].name,
                         v,
                         gq_reg_map::regs[a].reset
                         ));
    end

    gq_report::info("access types");
    foreach (gq_reg_map::regs[a]) begin
      gq_reg_info_t r;
      logic [31:0] old_value;
      r = gq_reg_map::regs[a];
      if (r.access == ACC_WO || r.access == ACC_W1C) continue;
      data = {gq_time_rand::u32()};
      if (a == A_CTRL) data[CTRL_DRIVE_EN] = 1'b0;
      tb.rd(0, a, old_value);
      tb.wr(0, a, data);
      tb.rd(0, a, v);
      if (r.access == ACC_RW)
        gq_report::check(v === (data & r.mask), $sformatf(
                         "%s RW: wrote %08x, read %08x, mask %08x", r.name, data, v, r.mask));
      else
        gq_report::check(v === old_value, $sformatf(
                         "%s RO: read %08x after a write, before %08x", r.name, v, old_value));
    end
    tb.expect_reg(0, A_TIME_CMD, 0, '1, "TIME_CMD reads zero");
    tb.expect_reg(0, A_EVQ_POP, 0, '1, "EVQ_POP reads zero");
    tb.wr(0, A_EVQ_POP, '1);
    tb.expect_reg(0, A_EVQ_STATUS, 0, '1, "pop of an empty queue");
    tb.wr(0, A_STATUS, '1);
    tb.expect_reg(0, A_STATUS, 0, '1, "STATUS after writing ones");

    gq_report::info("a second reset restores every reset value");
    tb.reset_port(0, 3);
    tb.wait_cycles(2);
    foreach (gq_reg_map::regs[a]) begin
      if (!gq_reg_map::regs[a].reset_known) continue;
      tb.rd(0, a, v);
      gq_report::check(v === gq_reg_map::regs[a].reset, $sformatf(
                       "%s after reset %08x, expected %08x",
                       gq_reg_map::regs[a].name,
                       v,
                       gq_reg_map::regs[a].reset
                       ));
    end
  endtask

  // pslverr for unmapped and unaligned addresses, and pstrb byte writes
  task automatic t_reg_bad_addr(gq_time_bench tb);
    logic [31:0] v;
    logic err;
    int unsigned unmapped;
    gq_reg_map::build();
    unmapped = 0;
    gq_report::info("every unmapped word address");
    for (int unsigned a = 0; a < 4096; a += 4) begin
      if (gq_reg_map::mapped(a)) continue;
      unmapped++;
      tb.apb[0].access(1'b0, a[11:0], 0, 0, v, err);
      gq_report::check(err === 1'b1 && v === 0, $sformatf(
                       "read of unmapped 0x%03x: pslverr %b data %08x", a, err, v));
      tb.apb[0].access(1'b1, a[11:0], gq_time_rand::u32(), 4'hF, v, err);
      gq_report::check(err === 1'b1, $sformatf("write of unmapped 0x%03x: pslverr %b", a, err));
    end
    gq_report::info($sformatf("%0d unmapped addresses", unmapped));

    gq_report::info("unaligned addresses");
    foreach (gq_reg_map::regs[a]) begin
      if (gq_reg_map::regs[a].access != ACC_RW && a != A_TIME_CMD && a != A_STATUS) continue;
      for (int off = 1; off < 4; off++) begin
        tb.apb[0].access(1'b1, 12'(a + off), gq_time_rand::u32(), 4'hF, v, err);
        gq_report::check(err === 1'b1, $sformatf(
                         "write of unaligned 0x%03x: pslverr %b", a + off, err));
        tb.apb[0].access(1'b0, 12'(a + off), 0, 0, v, err);
        gq_report::check(err === 1'b1 && v === 0, $sformatf(
                         "read of unaligned 0x%03x: pslverr %b data %08x", a + off, err, v));
      end
    end

    gq_report::info("registers unchanged");
    foreach (gq_reg_map::regs[a]) begin
      if (!gq_reg_map::regs[a].reset_known) continue;
      tb.rd(0, a, v);
      gq_report::check(v === gq_reg_map::regs[a].reset, $sformatf(
                       "%s %08x after bad accesses, expected %08x",
                       gq_reg_map::regs[a].name,
                       v,
                       gq_reg_map::regs[a].reset
                       ));
    end
    tb.expect_reg(0, A_TIME_STATE, 0, '1, "no time command from a bad write");

    gq_report::info("pstrb byte lanes");
    for (int k = 0; k < 200; k++) begin
      int unsigned addrs[$];
      int unsigned a;
      logic [31:0] old_value;
      logic [31:0] data;
      logic [31:0] bytes;
      logic [3:0] strb;
      foreach (gq_reg_map::regs[x])
      if (gq_reg_map::regs[x].access == ACC_RW && gq_reg_map::regs[x].reset_known && x != A_CTRL)
        addrs.push_back(x);
      a = addrs[gq_time_rand::u32()%addrs.size()];
      data = gq_time_rand::u32();
      strb = 4'(gq_time_rand::u32());
      bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      tb.rd(0, a, old_value);
      tb.wr(0, a, data, strb);
      tb.rd(0, a, v);
      gq_report::check(v === (((old_value & ~bytes) | (data & bytes)) & gq_reg_map::regs[a].mask),
                       $sformatf(
                       "%s: %08x, wrote %08x with pstrb %b, read %08x",
                       gq_reg_map::regs[a].name,
                       old_value,
                       data,
                       strb,
                       v
                       ));
    end
  endtask

  // Sticky bits, interrupt, and a hardware set meeting a software clear
  task automatic t_reg_sticky(gq_time_bench tb);
    gq_time_port p;
    logic [31:0] v;
    int unsigned latency;
    int seen[int];
    bit meet_seen;
    p = tb.env.ports[0];
    meet_seen = 1'b0;
    tb.wr(0, A_PPS_WIDTH, 2);

    gq_report::info("handover_err and its interrupt");
    tb.wr(0, A_IRQ_EN, 32'(1) << ST_HANDOVER_ERR);
    tb.set_ctrl(0, ROLE_SLAVE, 1'b1);
    tb.wait_cycles(20);
    tb.rd(0, A_STATUS, v);
    gq_report::check(v[ST_HANDOVER_ERR] && tb.port[0].irq === 1'b1, $sformatf(
                     "STATUS %03x irq %b", v, tb.port[0].irq));
    tb.wr(0, A_STATUS, ~(32'(1) << ST_HANDOVER_ERR));
    tb.expect_status_bit(0, ST_HANDOVER_ERR, 1'b1, "writing zero to a sticky bit");
    tb.wr(0, A_IRQ_EN, 0);
    tb.wait_cycles(2);
    gq_report::check(tb.port[0].irq === 1'b0, "irq with IRQ_EN zero");
    tb.wr(0, A_STATUS, 32'(1) << ST_HANDOVER_ERR, 4'b1110);
    tb.expect_status_bit(0, ST_HANDOVER_ERR, 1'b1, "clear without its byte in pstrb");
    tb.wr(0, A_STATUS, 32'(1) << ST_HANDOVER_ERR, 4'b0001);
    tb.expect_status_bit(0, ST_HANDOVER_ERR, 1'b0, "write one to clear");

    gq_report::info("time_lost and evq_nonempty");
    tb.set_time(0, gq_time_rand::tod());
    tb.wait_driving(0, 40, "set-time");
    tb.wr(0, A_STATUS, '1);
    tb.set_ctrl(0, ROLE_SLAVE, 1'b0);
    tb.wait_cycles(20);
    tb.pps_pulse(0, 3);
    tb.wait_cycles(20);
    for (int k = 0; k < 6; k++) begin
      logic [31:0] enable;
      logic [31:0] status;
      enable = (k == 0) ? 32'(1) << ST_TIME_LOST : (k == 1) ? 32'(1) << ST_EVQ_NONEMPTY :
               (k == 2) ? 32'(1) << ST_PPS_IN : (k == 3) ? 32'h0 : gq_time_rand::u32() & 32'h7FF;
      tb.wr(0, A_IRQ_EN, enable);
      tb.wait_cycles(3);
      tb.rd(0, A_STATUS, status);
      gq_report::check(status[ST_TIME_LOST] && status[ST_EVQ_NONEMPTY] && status[ST_PPS_IN],
                       $sformatf("STATUS %03x", status));
      gq_report::check(tb.port[0].irq === |(status & enable & 32'h7FF), $sformatf(
                       "irq %b with STATUS %03x IRQ_EN %03x", tb.port[0].irq, status, enable));
    end
    tb.wr(0, A_IRQ_EN, 32'(1) << ST_EVQ_NONEMPTY);
    tb.wr(0, A_STATUS, 32'(1) << ST_EVQ_NONEMPTY);
    tb.expect_status_bit(0, ST_EVQ_NONEMPTY, 1'b1, "evq_nonempty is not cleared by a write");
    tb.wr(0, A_EVQ_POP, 0);
    tb.wait_cycles(3);
    tb.expect_status_bit(0, ST_EVQ_NONEMPTY, 1'b0, "evq_nonempty after the pop");
    gq_report::check(tb.port[0].irq === 1'b0, "irq after the pop");

    // Measure in which cycle a 1PPS crossing_ns becomes visible in STATUS
    gq_report::info("hardware set against software clear of STATUS.pps_in");
    tb.wr(0, A_IRQ_EN, 0);
    latency = 0;
    for (int j = 0; j < 14; j++) begin
      longint x;
      longint a;
      tb.wr(0, A_STATUS, '1);
      tb.wait_cycles(4);
      fork
        tb.pps_pulse(0, 3);
        begin
          tb.wait_cycles(j);
          tb.rd(0, A_STATUS, v);
        end
      join
      x = p.last_pps_edge_cycle;
      a = p.last_access_cycle;
      if (!seen.exists(a - x)) seen[a-x] = v[ST_PPS_IN];
      tb.wait_cycles(10);
    end
    latency = 0;
    foreach (seen[d]) if (seen[d] == 1 && (latency == 0 || d < latency)) latency = d;
    gq_report::check(latency > 0 && latency < 10, $sformatf(
                     "STATUS.pps_in visible %0d cycles after the edge", latency));
    gq_report::info($sformatf("STATUS.pps_in is read as set from %0d cycles after the edge", latency
                    ));
    foreach (seen[d])
      gq_report::check(seen[d] == (d >= latency), $sformatf(
                       "STATUS.pps_in read %0d cycles after the edge: %0d", d, seen[d]));

    // The clear whose effect lands in the set cycle must leave the bit set
    for (int j = 0; j < 14; j++) begin
      longint x;
      longint a;
      longint d;
      tb.wr(0, A_STATUS, '1);
      tb.wait_cycles(4);
      fork
        tb.pps_pulse(0, 3);
        begin
          tb.wait_cycles(j);
          tb.wr(0, A_STATUS, 32'(1) << ST_PPS_IN);
        end
      join
      x = p.last_pps_edge_cycle;
      a = p.last_access_cycle;
      d = a - x;
      tb.wait_cycles(4);
      tb.rd(0, A_STATUS, v);
      // the clear acts at the crossing_ns ending a, the set at the crossing_ns ending x + latency - 1
      if (d + 1 == latency) begin
        meet_seen = 1'b1;
        gq_report::info($sformatf("clear in the set cycle: bit %0d", v[ST_PPS_IN]));
      end
      if (latency > 0)
        gq_report::check(v[ST_PPS_IN] == (d + 1 <= latency), $sformatf(
                         "clear %0d cycles after the edge (set visible after %0d): bit %0d",
                         d,
                         latency,
                         v[ST_PPS_IN]
                         ));
      tb.wait_cycles(10);
    end
    gq_report::check(meet_seen, "no clear landed in the cycle of the set");
  endtask

  // An APB access in the first cycle after reset and a reset in mid-access
  task automatic t_reg_reset_access(gq_time_bench tb);
    gq_time_port p;
    virtual gq_port_vif pv = tb.port[0];
    virtual gq_apb_vif av = tb.apb_vif[0];
    logic [31:0] v;
    logic err;
    p = tb.env.ports[0];
    tb.wr(0, A_LOAD_PERIOD, 16);
    tb.bootstrap(0, gq_time_rand::tod());
    tb.wait_cycles(50);

    gq_report::info("reset in mid-traffic, setup phase in the first cycle after reset");
    tb.wr(0, A_PPS_WIDTH, 123);
    tb.wait_cycles(1);
    pv.cb.rst_n <= 1'b0;
    tb.wait_cycles(5);
    check_readies(tb, 1'b0);
    pv.cb.rst_n <= 1'b1;
    tb.apb[0].access(1'b1, 12'(A_IRQ_EN), 32'h155, 4'hF, v, err);
    gq_report::check(err === 1'b0, "write in the first cycle after reset");
    check_readies(tb, 1'b1);
    tb.expect_reg(0, A_IRQ_EN, 32'h155, '1, "write in the first cycle after reset");
    tb.expect_reg(0, A_PPS_WIDTH, 60_000, '1, "PPS_WIDTH back at reset");
    gq_report::check(p.s.tod_valid === 1'b0 && !p.driving, "time valid after reset");

    gq_report::info("time restarts after reset");
    tb.bootstrap(0, gq_time_rand::tod());
    tb.wait_cycles(300);
  endtask

  // A reset during the access phase of a write; the master holds the access
  task automatic t_reg_reset_mid_access(gq_time_bench tb);
    logic [31:0] v;
    logic err;
    tb.wr(0, A_LOAD_PERIOD, 16);
    tb.bootstrap(0, gq_time_rand::tod());
    tb.wr(0, A_PPS_WIDTH, 5);
    gq_report::info("reset in mid-access");
    fork
      tb.apb[0].access(1'b1, 12'(A_LOAD_PERIOD), 32'd99, 4'hF, v, err);
      begin
        tb.wait_cycles(1);
        tb.port[0].cb.rst_n <= 1'b0;
        tb.wait_cycles(6);
        tb.port[0].cb.rst_n <= 1'b1;
      end
    join
    tb.apb[0].idle();
    gq_report::info($sformatf("held access completed after the reset with pslverr %b", err));
    gq_report::check(err === 1'b0, "a write held over a reset completes without pslverr");
    tb.expect_reg(0, A_LOAD_PERIOD, (err === 1'b0) ? 99 : 1024, '1, $sformatf(
                  "write held over a reset, pslverr %b", err));
    tb.expect_reg(0, A_PPS_WIDTH, 60_000, '1, "PPS_WIDTH after the reset");
    tb.bootstrap(0, gq_time_rand::tod());
    tb.wait_cycles(100);
  endtask

  // Read each register of the list under its fields, after writing the value when asked
  task automatic check_fields(gq_time_bench tb, int unsigned order[$], logic [31:0] value,
                              bit write, string what);
    logic [31:0] v;
    foreach (order[k]) begin
      gq_reg_info_t r = gq_reg_map::regs[order[k]];
      if (write) tb.wr(0, order[k], value);
      tb.rd(0, order[k], v);
      gq_report::check(
          v === (value & r.mask), $sformatf(
          "%s (0x%03x) %s: read %08x, expected %08x", r.name, order[k], what, v, value & r.mask));
    end
  endtask

  // Reset value and fields of every read-write register, with all ones and all zeros
  task automatic t_reg_fields(gq_time_bench tb);
    int unsigned config_regs[$];
    int unsigned ones_order[$];
    int unsigned zeros_order[$];
    string read_only;
    logic [31:0] v;
    gq_reg_map::build();

    // Collect the read-write registers and name the others
    foreach (gq_reg_map::regs[a]) begin
      gq_reg_info_t r = gq_reg_map::regs[a];
      case (r.access)
        ACC_RW:  if (a != A_CTRL) config_regs.push_back(a);
        ACC_W1C: gq_report::info({"leaves out ", r.name, ", whose bits clear on a write of one"});
        ACC_WO:  gq_report::info({"leaves out ", r.name, ", whose writes are commands"});
        default: read_only = {read_only, " ", r.name};
      endcase
    end
    gq_report::info({"leaves out the read-only registers, which ignore writes:", read_only});
    gq_report::check(
        config_regs.size() + 1 == RW_REGISTERS, $sformatf(
        "%0d read-write registers in the map, expected %0d", config_regs.size() + 1, RW_REGISTERS));

    // Set CTRL last and clear it first, so that drive and servo are enabled only over a full
    // configuration. The local time stays invalid, so no command, load or pulse uses the values.
    ones_order = config_regs;
    ones_order.push_back(A_CTRL);
    zeros_order = config_regs;
    zeros_order.push_front(A_CTRL);

    gq_report::info($sformatf("reset values of %0d read-write registers", zeros_order.size()));
    foreach (zeros_order[k]) begin
      gq_reg_info_t r = gq_reg_map::regs[zeros_order[k]];
      tb.rd(0, zeros_order[k], v);
      gq_report::check(r.reset_known, $sformatf("%s has no reset value in the map", r.name));
      gq_report::check(
          v === r.reset, $sformatf(
          "%s (0x%03x) resets to %08x, expected %08x", r.name, zeros_order[k], v, r.reset));
    end

    gq_report::info("all ones");
    check_fields(tb, ones_order, '1, 1'b1, "after writing ones");
    check_fields(tb, ones_order, '1, 1'b0, "after the ones pass");
    tb.expect_status_bit(0, ST_HANDOVER_ERR, 1'b1, "drive_en without valid time");
    tb.expect_reg(0, A_TIME_STATE, 0, '1, "no time and no drive after the ones");

    gq_report::info("all zeros");
    check_fields(tb, zeros_order, '0, 1'b1, "after writing zeros");
    check_fields(tb, zeros_order, '0, 1'b0, "after the zeros pass");

    gq_report::info("reset values written back");
    foreach (zeros_order[k]) begin
      gq_reg_info_t r = gq_reg_map::regs[zeros_order[k]];
      tb.wr(0, zeros_order[k], r.reset);
      tb.expect_reg(0, zeros_order[k], r.reset, '1, {r.name, " written back"});
    end
    tb.wr(0, A_STATUS, '1);
    tb.expect_reg(0, A_STATUS, 0, '1, "STATUS cleared");
    tb.expect_reg(0, A_TIME_STATE, 0, '1, "no time and no drive at the end");
  endtask

  // Wait until the local time lies within a few nanoseconds before a second of tod - offset
  task automatic wait_before_crossing(gq_time_bench tb, int signed offset, int unsigned lead_ns);
    gq_time_port   p;
    longint signed shifted;
    p = tb.env.ports[0];
    for (int k = 0; k < 400; k++) begin
      shifted = longint'(p.s.tod_ns) - longint'(offset);
      if (shifted < 0) shifted += NS_PER_S;
      if (shifted >= NS_PER_S) shifted -= NS_PER_S;
      if (p.s.tod_valid === 1'b1 && shifted >= longint'(NS_PER_S - lead_ns)) return;
      tb.wait_cycles(1);
    end
    gq_report::error("the local time never came near the crossing");
  endtask

  // Reset in several states, then check the first cycles after it: 1PPS out and in, a snapshot
  // in the first access, the first set-time and the first step after the reset
  task automatic t_after_reset(gq_time_bench tb);
    gq_time_port p;
    int unsigned captures;
    p = tb.env.ports[0];
    captures = 0;
    for (int round = 0; round < 12; round++) begin
      int unsigned length;
      int unsigned idle;
      int signed offset;
      int unsigned width;
      int edge_at;
      gq_tod_t t;
      gq_offset_t o;
      logic [31:0] v;
      logic [255:0] rec;
      string state;

      // Bring the instance into the state in which the reset hits
      case (round % 5)
        1: begin
          state = "during a 1PPS pulse";
          tb.wr(0, A_PPS_WIDTH, 40);
          tb.wr(0, A_PPS_OFFSET, 0);
          tb.set_time(0, gq_time_rand::tod_at_ns(NS_PER_S - 30));
          for (int k = 0; k < 80 && p.s.pps_out !== 1'b1; k++) tb.wait_cycles(1);
          gq_report::check(p.s.pps_out === 1'b1, "no 1PPS pulse before the reset");
          tb.wait_cycles(gq_time_rand::range(0, 20));
        end
        2: begin
          state = "with a step in flight";
          tb.write_step(0, gq_time_rand::offset());
          tb.command(0, 32'(1) << CMD_STEP);
          tb.wait_cycles(gq_time_rand::range(0, TOD_CMD_MAX));
        end
        3: begin
          state  = "just before a new second of 1PPS out";
          offset = int'(gq_time_rand::range(0, 2 * NS_PER_S - 2)) - int'(NS_PER_S - 1);
          tb.wr(0, A_PPS_WIDTH, 10);
          tb.wr(0, A_PPS_OFFSET, offset);
          t = gq_time_rand::tod_at_ns((longint'(offset) + 2 * NS_PER_S - 60) % NS_PER_S);
          tb.set_time(0, t);
          tb.wait_cycles(TOD_CMD_MAX + TBUS_CHIP_FLOPS + D_TOD + 2);
          wait_before_crossing(tb, offset, gq_time_rand::range(1, 8));
        end
        4: begin
          state = "with a set-time in flight";
          tb.write_set(0, gq_time_rand::tod());
          tb.command(0, 32'(1) << CMD_SET_TIME);
          tb.wait_cycles(gq_time_rand::range(0, TOD_CMD_MAX));
        end
        default: state = (round == 0) ? "right after the first reset" : "while driving";
      endcase
      length = (round % 3 == 0) ? 1 : gq_time_rand::range(1, 6);
      edge_at = (round % 4 == 3) ? -1 : round % 4;
      idle = (round % 2 == 1) ? gq_time_rand::range(5, 40) : 0;
      gq_report::info($sformatf(
                      "round %0d: reset of %0d cycles %s, 1PPS in at %0d, idle %0d",
                      round,
                      length,
                      state,
                      edge_at,
                      idle
                      ));

      // Reset, then start the first access in the first cycle after it
      tb.port[0].cb.pps_in <= 1'b0;
      tb.port[0].cb.rst_n  <= 1'b0;
      tb.wait_cycles(length);
      tb.port[0].cb.rst_n <= 1'b1;
      if (edge_at >= 0) begin
        fork
          begin
            tb.wait_cycles(edge_at);
            tb.port[0].cb.pps_in <= 1'b1;
            tb.wait_cycles(3);
            tb.port[0].cb.pps_in <= 1'b0;
          end
        join_none
        captures++;
      end

      // The first step after the reset is small; in even rounds it follows the set-time word by
      // two words
      case (round % 3)
        0: o = gq_time_rand::offset_ns(gq_time_rand::range(0, 5), gq_time_rand::u32());
        1: o = gq_time_rand::offset_ns(gq_time_rand::range(0, 3), 32'hFFFF_FFFF);
        default:
        o = gq_time_rand::offset_ns(-longint'(gq_time_rand::range(1, 3)), gq_time_rand::u32());
      endcase
      case (round % 3)
        0: begin
          // Defaults: snapshot first, then time zero from the reset values of SET_*
          tb.command(0, (32'(1) << CMD_SNAPSHOT) | (32'(1) << CMD_SET_TIME));
          tb.wait_cycles(idle);
          if (round % 2 == 0) tb.write_step(0, o);
          tb.set_ctrl(0, ROLE_SLAVE, 1'b1);
          tb.command(0, 32'(1) << CMD_SET_TIME);
        end
        1: begin
          // Positive offset, and a low second of zero in every other round
          offset = int'(gq_time_rand::range(150, 250));
          width  = gq_time_rand::range(1, 20);
          tb.wr(0, A_PPS_WIDTH, width);
          tb.wr(0, A_PPS_OFFSET, offset);
          tb.wait_cycles(idle);
          t = gq_time_rand::tod_at_ns(offset - gq_time_rand::range(50, 100));
          t.sec = {16'(gq_time_rand::u32()), (round % 2 == 0) ? 32'h0 : gq_time_rand::u32()};
          tb.write_set(0, t);
          if (round % 2 == 0) tb.write_step(0, o);
          tb.set_ctrl(0, ROLE_SLAVE, 1'b1);
          tb.command(0, 32'(1) << CMD_SET_TIME);
        end
        default: begin
          // Negative offset, and a low second of all ones in every other round
          offset = -int'(gq_time_rand::range(150, 250));
          width  = gq_time_rand::range(1, 20);
          tb.wr(0, A_PPS_WIDTH, width);
          tb.wr(0, A_PPS_OFFSET, offset);
          tb.wait_cycles(idle);
          t = gq_time_rand::tod_at_ns(NS_PER_S + offset - gq_time_rand::range(50, 100));
          t.sec = {
            16'(gq_time_rand::u32()), (round % 2 == 0) ? 32'hFFFF_FFFF : gq_time_rand::u32()
          };
          tb.write_set(0, t);
          if (round % 2 == 0) tb.write_step(0, o);
          tb.set_ctrl(0, ROLE_SLAVE, 1'b1);
          tb.command(0, 32'(1) << CMD_SET_TIME);
        end
      endcase
      if (round % 2 == 1) tb.write_step(0, o);
      tb.command(0, 32'(1) << CMD_STEP);
      tb.wait_cycles(120);
      gq_report::check(p.driving && p.s.tod_valid === 1'b1, "no valid time after the reset");
      tb.check_time_state(0, 1'b1, 1'b1, 2);

      // Snapshot of the first access, then the 1PPS input captures
      if (round % 3 == 0) begin
        logic [31:0] snap[4];
        for (int w = 0; w < 4; w++) tb.rd(0, A_SNAP_SEC_HI + 4 * w, snap[w]);
        gq_report::check(
            p.snap_taken && p.snap_sample.tod_valid === 1'b0 &&
                         snap[0] === {16'h0, p.snap_sample.tod_sec[47:32]} &&
                         snap[1] === p.snap_sample.tod_sec[31:0] &&
                         snap[2] === {p.snap_sample.tod_valid, 1'b0, p.snap_sample.tod_ns} &&
                         snap[3] === p.snap_sample.tod_frac,
            $sformatf(
            "first-access snapshot reads %04x_%08x %08x %08x", snap[0], snap[1], snap[2], snap[3]));
      end
      tb.read_counter(0, CNT_INDEX_PPS_IN, v);
      gq_report::check(v == p.cnt_pps_in && v == (edge_at >= 0), $sformatf(
                       "CNT_PPS_IN %0d, model %0d, edge at %0d", v, p.cnt_pps_in, edge_at));
      tb.expect_reg(0, A_EVQ_STATUS, p.evq.records.size(), '1, "EVQ_STATUS after the reset");
      while (p.evq.records.size() > 0) begin
        logic [255:0] expected;
        expected = p.evq.head();
        tb.read_record(0, rec);
        gq_report::check(rec === expected, $sformatf(
                         "1PPS record %064x, expected %064x", rec, expected));
        tb.wr(0, A_EVQ_POP, 0);
      end
    end

    // Sweep a one- or two-cycle reset over the cycles around a new second of 1PPS out, so that
    // every stage of the output pipeline holds the crossing in some reset
    for (int j = -2; j < 14; j++) begin
      for (int kind = 0; kind < 3; kind++) begin
        int signed offset;
        int unsigned length;
        longint signed shifted;
        longint signed ahead_ns;
        gq_tod_t t;
        offset = (kind == 0) ? 0 : (kind == 1) ? 300 : -300;
        length = (j % 5 == 4) ? 2 : 1;

        // Restart after the last reset with a crossing about 40 cycles after the load
        tb.wr(0, A_PPS_WIDTH, 3);
        tb.wr(0, A_PPS_OFFSET, offset);
        t = gq_time_rand::tod_at_ns((longint'(offset) + 2 * NS_PER_S - 70) % NS_PER_S);
        if (kind == 1) t.sec[31:0] = '0;
        if (kind == 2) t.sec[31:0] = '1;
        tb.write_set(0, t);
        tb.set_ctrl(0, ROLE_SLAVE, 1'b1);
        tb.command(0, 32'(1) << CMD_SET_TIME);
        tb.wait_cycles(TOD_CMD_MAX + TBUS_CHIP_FLOPS + D_TOD + 2);

        // Reset when the crossing is j cycles ahead on tod_*, counting 5/3 ns per cycle
        shifted = longint'(p.s.tod_ns) - longint'(offset);
        if (shifted < 0) shifted += NS_PER_S;
        if (shifted >= NS_PER_S) shifted -= NS_PER_S;
        ahead_ns = longint'(NS_PER_S) - shifted;
        gq_report::check(p.s.tod_valid === 1'b1 && ahead_ns > 40 && ahead_ns < 100, $sformatf(
                         "crossing %0d ns ahead after the set-time", ahead_ns));
        tb.wait_cycles(int'((ahead_ns * 3 + 2) / 5) - j);
        gq_report::info(
            $sformatf(
            "reset of %0d cycles %0d cycles before a crossing, offset %0d", length, j, offset));
        tb.port[0].cb.rst_n <= 1'b0;
        tb.wait_cycles(length);
        tb.port[0].cb.rst_n <= 1'b1;
        tb.wait_cycles(20);
      end
    end
    gq_report::info($sformatf("%0d 1PPS in edges after resets", captures));
  endtask

  task automatic check_readies(gq_time_bench tb, bit expected);
    if (!tb.has_streams) return;
    gq_report::check(
        tb.rx_in.tready === expected && tb.tx_in.tready === expected, $sformatf(
        "rx_in_tready %b tx_in_tready %b, expected %b", tb.rx_in.tready, tb.tx_in.tready, expected
        ));
  endtask

  // Start the chip time from a random instance, with short load periods everywhere
  task automatic s_configure(gq_time_bench tb, int i);
    tb.wr(i, A_LOAD_PERIOD, gq_time_rand::range(12, 48));
    tb.wr(i, A_PPS_WIDTH, gq_time_rand::range(2, 20));
  endtask

  task automatic s_setup(gq_time_bench tb, output int driver);
    driver = gq_time_rand::u32() % tb.n;
    for (int i = 0; i < tb.n; i++) s_configure(tb, i);
    gq_report::info($sformatf("port%0d starts the chip time", driver));
    tb.bootstrap(driver, gq_time_rand::tod());
    for (int i = 0; i < tb.n; i++) tb.wr(i, A_STATUS, '1);
  endtask

  function automatic int other_port(gq_time_bench tb, int not_this);
    int i;
    do i = gq_time_rand::u32() % tb.n; while (i == not_this);
    return i;
  endfunction

  // Hand the drive from one valid instance to another
  task automatic s_handover_to(gq_time_bench tb, int from, int to, bit request_first);
    int unsigned starts;
    tb.wait_valid(to, 100, "before a handover");
    starts = tb.env.ports[to].handover_starts;
    gq_report::info($sformatf(
                    "handover port%0d -> port%0d%s",
                    from,
                    to,
                    request_first ? ", new driver requested first" : ""
                    ));
    if (request_first) begin
      tb.set_ctrl(to, ROLE_SLAVE, 1'b1);
      tb.wait_cycles(gq_time_rand::range(20, 80));
      gq_report::check(!tb.env.ports[to].driving, "new driver drives while the bus is valid");
      tb.set_ctrl(from, ROLE_SLAVE, 1'b0);
    end else begin
      tb.set_ctrl(from, ROLE_SLAVE, 1'b0);
      tb.wait_cycles(gq_time_rand::range(0, 60));
      tb.set_ctrl(to, ROLE_SLAVE, 1'b1);
    end
    tb.wait_driving(to, 60, "handover");
    tb.wait_cycles(8);
    gq_report::check(tb.env.ports[to].handover_starts == starts + 1, $sformatf(
                     "port%0d started %0d times without a handover load",
                     to,
                     tb.env.ports[to].handover_starts - starts
                     ));
  endtask

  task automatic s_check_status(gq_time_bench tb, int bit_index, int set_on, string what);
    for (int i = 0; i < tb.n; i++) tb.expect_status_bit(i, bit_index, i == set_on, what);
  endtask

  // Handovers between valid instances with time continuity
  task automatic s_handover(gq_time_bench tb);
    int driver;
    s_setup(tb, driver);
    tb.wait_cycles(100);
    for (int h = 0; h < 6; h++) begin
      int next;
      next = other_port(tb, driver);
      if (h == 3) tb.set_incr(next, gq_time_rand::freq());
      s_handover_to(tb, driver, next, h % 2);
      tb.wait_cycles(gq_time_rand::range(50, 200));
      driver = next;
    end
    for (int i = 0; i < tb.n; i++)
      gq_report::check(tb.env.ports[i].s.tod_valid === 1'b1, $sformatf("port%0d lost time", i));
    s_check_status(tb, ST_HANDOVER_ERR, -1, "handovers");
    s_check_status(tb, ST_ECHO_MISMATCH, -1, "handovers");
  endtask

  // A set-time word of a third instance inside the handover catch-up sends the waiting instance
  // back to waiting, and it takes over later from the third one
  task automatic s_handover_abort(gq_time_bench tb);
    int driver;
    s_setup(tb, driver);
    tb.wait_cycles(100);
    for (int round = 0; round < 3; round++) begin
      int waiting;
      int third;
      int delay;
      int unsigned returns;
      int unsigned starts;
      int unsigned exact;
      int unsigned set_starts;
      gq_time_port w;
      gq_time_port c;
      waiting = other_port(tb, driver);
      do third = other_port(tb, driver); while (third == waiting);
      w = tb.env.ports[waiting];
      c = tb.env.ports[third];

      // The old driver stops with its access phase in cycle y, so the catch-up seed is y + 10;
      // the set-time access y + delay puts its word on tbus_in in y + delay + 12
      delay = 6 * round;
      gq_report::info($sformatf(
                      "port%0d drives, port%0d waits, port%0d sets the time %0d cycles after the stop",
                      driver,
                      waiting,
                      third,
                      delay
                      ));
      tb.set_ctrl(waiting, ROLE_SLAVE, 1'b1);
      tb.write_set(third, gq_time_rand::tod());
      if (round == 0) tb.set_ctrl(third, ROLE_SLAVE, 1'b1);
      tb.wait_cycles(gq_time_rand::range(20, 40));
      gq_report::check(!w.driving && !c.driving, "an instance drives while the bus is valid");
      returns = w.catchup_offsets.size();
      starts = w.handover_starts;
      exact = w.exact_handovers;
      set_starts = c.set_starts;
      fork
        tb.set_ctrl(driver, ROLE_SLAVE, 1'b0);
        begin
          if (round > 0) begin
            tb.wait_cycles(delay - 2);
            tb.set_ctrl(third, ROLE_SLAVE, 1'b1);
          end
          tb.command(third, 32'(1) << CMD_SET_TIME);
        end
      join
      tb.wait_cycles(60);
      gq_report::check(c.driving && c.set_starts == set_starts + 1, $sformatf(
                       "port%0d does not drive after its set-time", third));
      gq_report::check(!w.driving && w.handover_starts == starts, $sformatf(
                       "port%0d drives after a valid word in its catch-up", waiting));

      // A seed right after the return is legal and returns again with the next word
      gq_report::check(
          w.catchup_offsets.size() > returns && w.catchup_offsets[returns] == delay + 2, $sformatf(
          "port%0d: %0d returns to waiting, first at seed + %0d, expected %0d",
          waiting,
          w.catchup_offsets.size() - returns,
          (w.catchup_offsets.size() > returns) ? w.catchup_offsets[returns] : -1,
          delay + 2
          ));
      tb.wait_cycles(gq_time_rand::range(20, 100));

      // The waiting instance takes over when the third one stops
      gq_report::info($sformatf("port%0d stops, port%0d takes over", third, waiting));
      tb.set_ctrl(third, ROLE_SLAVE, 1'b0);
      tb.wait_driving(waiting, 60, "the stop of the set-time driver");
      tb.wait_cycles(8);
      gq_report::check(w.handover_starts == starts + 1 && w.exact_handovers == exact + 1, $sformatf(
                       "port%0d: %0d handover starts, %0d timed",
                       waiting,
                       w.handover_starts - starts,
                       w.exact_handovers - exact
                       ));
      tb.wait_cycles(gq_time_rand::range(50, 150));
      driver = waiting;
    end
    for (int i = 0; i < tb.n; i++)
      gq_report::check(tb.env.ports[i].s.tod_valid === 1'b1, $sformatf("port%0d lost time", i));
    s_check_status(tb, ST_HANDOVER_ERR, -1, "aborted handovers");
    s_check_status(tb, ST_ECHO_MISMATCH, -1, "aborted handovers");
  endtask

  // A receiver is reset, takes the drive by handover, and steps a few words after its first word
  task automatic s_reset_takeover(gq_time_bench tb);
    int driver;
    s_setup(tb, driver);
    tb.wait_cycles(50);
    for (int round = 0; round < 6; round++) begin
      int next;
      int unsigned words;
      int unsigned starts;
      int unsigned exact;
      int unsigned loads;
      gq_offset_t o;
      gq_time_port p;
      next  = other_port(tb, driver);
      p     = tb.env.ports[next];
      words = (round < 3) ? round + 1 : gq_time_rand::range(4, 12);
      case (round % 3)
        0: o = gq_time_rand::offset_ns(0, 32'hFFFF_FFFF);
        1: o = gq_time_rand::offset_ns(-1, 32'h8000_0000);
        default: o = gq_time_rand::offset();
      endcase
      gq_report::info(
          $sformatf("reset of port%0d, handover from port%0d, step on word %0d", next, driver, words
          ));
      tb.reset_port(next, gq_time_rand::range(1, 6));
      s_configure(tb, next);
      tb.wait_valid(next, 100, "receiver reset");
      tb.write_step(next, o);
      tb.set_ctrl(next, ROLE_SLAVE, 1'b1);
      starts = p.handover_starts;
      exact  = p.exact_handovers;
      loads  = p.cmd_loads;

      // The stop access is y, the first word comes in y + 36 and the step access in y + 26 + words
      tb.set_ctrl(driver, ROLE_SLAVE, 1'b0);
      tb.wait_cycles(24 + words);
      tb.command(next, 32'(1) << CMD_STEP);
      tb.wait_cycles(40);
      gq_report::check(p.handover_starts == starts + 1 && p.exact_handovers == exact + 1, $sformatf(
                       "port%0d: %0d handover starts, %0d timed",
                       next,
                       p.handover_starts - starts,
                       p.exact_handovers - exact
                       ));
      gq_report::check(p.cmd_loads == loads + 1, $sformatf(
                       "port%0d: %0d step loads after its first word", next, p.cmd_loads - loads));
      tb.wait_cycles(gq_time_rand::range(20, 80));
      driver = next;
    end
    s_check_status(tb, ST_ECHO_MISMATCH, -1, "takeovers after reset");
  endtask

  // Reset of the driver in mid-traffic, re-enable without and with set-time
  task automatic s_driver_reset(gq_time_bench tb);
    int driver;
    int next;
    s_setup(tb, driver);
    tb.wait_cycles(gq_time_rand::range(50, 300));

    gq_report::info($sformatf("reset of the driver port%0d", driver));
    tb.reset_port(driver, gq_time_rand::range(1, 10));
    s_configure(tb, driver);
    tb.wait_cycles(100);
    for (int i = 0; i < tb.n; i++)
      gq_report::check((tb.env.ports[i].s.tod_valid === 1'b1) == (i != driver), $sformatf(
                       "port%0d valid %b after the driver reset", i, tb.env.ports[i].s.tod_valid));
    tb.expect_status_bit(other_port(tb, driver), ST_TIME_LOST, 1'b1, "driver reset");

    gq_report::info("drive_en without set-time");
    tb.set_ctrl(driver, ROLE_SLAVE, 1'b1);
    tb.wait_cycles(200);
    gq_report::check(!tb.env.ports[driver].driving, "reset driver drives without valid time");
    tb.expect_status_bit(driver, ST_HANDOVER_ERR, 1'b1, "drive_en after reset");
    tb.check_time_state(driver, 1'b0, 1'b0);

    gq_report::info("set-time on the reset driver");
    tb.restart_time(driver, gq_time_rand::tod());
    tb.wait_driving(driver, 20, "set-time");
    tb.wait_cycles(10);
    for (int i = 0; i < tb.n; i++)
      gq_report::check(tb.env.ports[i].s.tod_valid === 1'b1, $sformatf(
                       "port%0d not valid after the set-time", i));
    tb.wait_cycles(gq_time_rand::range(100, 300));

    gq_report::info("second driver reset, software selects another valid driver");
    tb.reset_port(driver, gq_time_rand::range(1, 10));
    s_configure(tb, driver);
    tb.wait_cycles(gq_time_rand::range(10, 100));
    next = other_port(tb, driver);
    tb.set_ctrl(next, ROLE_SLAVE, 1'b1);
    tb.wait_driving(next, 60, "drive_en after the driver reset");
    tb.wait_valid(driver, 100, "load after reset");
    tb.wait_cycles(200);
    tb.expect_status_bit(next, ST_HANDOVER_ERR, 1'b0, "valid takeover");
  endtask

  // Reset of receivers in mid-traffic and recovery at the next load
  task automatic s_rx_reset(gq_time_bench tb);
    int driver;
    s_setup(tb, driver);
    tb.wait_cycles(100);
    for (int k = 0; k < 6; k++) begin
      int r;
      logic [31:0] v;
      logic err;
      r = other_port(tb, driver);
      gq_report::info($sformatf("reset of receiver port%0d", r));
      tb.wait_cycles(gq_time_rand::range(0, 50));
      tb.reset_port(r, gq_time_rand::range(1, 8));
      if (k % 2 == 0) begin
        tb.apb[r].access(1'b0, 12'h000, 0, 0, v, err);
        gq_report::check(err === 1'b0 && v === 32'h4751_5054, $sformatf(
                         "ID read right after reset: %08x pslverr %b", v, err));
      end else begin
        tb.apb[r].access(1'b1, 12'(A_IRQ_EN), 32'h3, 4'hF, v, err);
        gq_report::check(err === 1'b0, "write right after reset");
        tb.expect_reg(r, A_IRQ_EN, 32'h3, '1, "write right after reset");
      end
      tb.wait_valid(r, 80, "receiver reset");
      tb.check_time_state(r, 1'b1, 1'b0);
    end
    tb.wait_cycles(100);
  endtask

  // Driver lost during a slew: receivers flywheel at freq, not at the slewed incr
  task automatic s_slew_loss(gq_time_bench tb);
    int driver;
    int next;
    s_setup(tb, driver);
    tb.wait_cycles(50);

    gq_report::info($sformatf("slew on port%0d, then its reset", driver));
    tb.slew(driver, 20_000_000, 10);
    tb.wait_cycles(gq_time_rand::range(60, 300));
    gq_report::check(tb.env.ports[driver].slew_active, "slew not running");
    tb.reset_port(driver, 3);
    s_configure(tb, driver);
    tb.wait_cycles(300);

    next = other_port(tb, driver);
    tb.set_ctrl(next, ROLE_SLAVE, 1'b1);
    tb.wait_driving(next, 60, "takeover");
    tb.wait_cycles(100);

    gq_report::info($sformatf("slew on port%0d, then drive_en cleared", next));
    tb.slew(next, -15_000_000, 10);
    tb.wait_cycles(gq_time_rand::range(60, 300));
    gq_report::check(tb.env.ports[next].slew_active, "slew not running");
    tb.set_ctrl(next, ROLE_SLAVE, 1'b0);
    tb.wait_cycles(400);
    driver = other_port(tb, next);
    tb.set_ctrl(driver, ROLE_SLAVE, 1'b1);
    tb.wait_driving(driver, 60, "takeover");
    tb.wait_cycles(100);
  endtask

  // A corrupted bus word raises echo_mismatch on the driver only
  task automatic s_echo(gq_time_bench tb, virtual gq_tbus_ctl_vif ctl);
    int driver;
    virtual gq_port_vif pv = tb.port[0];
    logic [TBUS_W-1:0] mask;
    s_setup(tb, driver);
    tb.wait_cycles(200);
    s_check_status(tb, ST_ECHO_MISMATCH, -1, "clean bus");
    gq_report::info("one word with a flipped freq bit");
    mask = '0;
    mask[TOD_W+EPOCH_W+1+(gq_time_rand::u32()%40)] = 1'b1;
    tb.wait_cycles(1);
    ctl.corrupt = mask;
    tb.wait_cycles(1);
    ctl.corrupt = '0;
    tb.wait_cycles(20);
    s_check_status(tb, ST_ECHO_MISMATCH, driver, "corrupted word");
  endtask

  // Two drivers at once: identical words pass, diverging words raise echo_mismatch on both
  task automatic s_two_drivers(gq_time_bench tb);
    int driver;
    int second;
    s_setup(tb, driver);
    tb.wait_cycles(100);
    second = other_port(tb, driver);
    tb.env.check_single_driver = 1'b0;
    gq_report::info($sformatf("port%0d and port%0d both take the drive", driver, second));
    tb.set_ctrl(driver, ROLE_SLAVE, 1'b0);
    tb.set_ctrl(second, ROLE_SLAVE, 1'b1);
    tb.set_ctrl(driver, ROLE_SLAVE, 1'b1);
    tb.wait_driving(second, 60, "drive_en");
    tb.wait_driving(driver, 60, "drive_en");
    tb.wait_cycles(100);
    gq_report::check(tb.env.ports[driver].driving && tb.env.ports[second].driving,
                     "both instances drive");
    gq_report::info("the drivers diverge by an increment");
    tb.set_incr(second, gq_time_rand::freq());
    tb.wait_cycles(40);
    for (int i = 0; i < tb.n; i++)
      tb.expect_status_bit(i, ST_ECHO_MISMATCH, i == driver || i == second,
                           "two drivers with different words");
    tb.set_ctrl(second, ROLE_SLAVE, 1'b0);
    tb.wait_cycles(20);
    tb.env.check_single_driver = 1'b1;
    tb.set_time(driver, gq_time_rand::tod());
    tb.wait_cycles(200);
  endtask

  // Random commands, handovers and resets with the equality check running
  task automatic s_random(gq_time_bench tb);
    int driver;
    s_setup(tb, driver);
    for (int k = 0; k < 40; k++) begin
      int action;
      action = gq_time_rand::u32() % 8;
      case (action)
        0: tb.step_time(driver, gq_time_rand::offset());
        1: begin
          int unsigned shift;
          shift = gq_time_rand::range(0, 7);
          tb.slew(driver, longint'(gq_time_rand::range(1, 64'd1 << (13 + shift)
                  )) * ((gq_time_rand::u32() % 2) ? 1 : -1), shift);
          tb.wait_cycles((1 << shift) + 20);
        end
        2: tb.set_incr(driver, gq_time_rand::freq());
        3: tb.set_time(driver, gq_time_rand::tod());
        4: begin
          int next;
          next = other_port(tb, driver);
          s_handover_to(tb, driver, next, gq_time_rand::u32() % 2);
          driver = next;
        end
        5: begin
          int r;
          r = other_port(tb, driver);
          gq_report::info($sformatf("reset of receiver port%0d", r));
          tb.reset_port(r, gq_time_rand::range(1, 8));
          s_configure(tb, r);
        end
        6: begin
          gq_report::info($sformatf("reset of driver port%0d, restart with set-time", driver));
          tb.reset_port(driver, gq_time_rand::range(1, 8));
          s_configure(tb, driver);
          tb.wait_cycles(gq_time_rand::range(10, 100));
          tb.set_ctrl(driver, ROLE_SLAVE, 1'b1);
          tb.restart_time(driver, gq_time_rand::tod());
          tb.wait_driving(driver, 40, "set-time after reset");
        end
        default: begin
          gq_report::info($sformatf("1PPS input on every port"));
          fork
            for (int i = 0; i < tb.n; i++) begin
              automatic int j = i;
              fork
                tb.pps_pulse(j, 3);
              join_none
            end
          join
          tb.wait_cycles(10);
        end
      endcase
      tb.wait_cycles(gq_time_rand::range(20, 300));
    end
    for (int i = 0; i < tb.n; i++) begin
      tb.wait_valid(i, 100, "random run");
      tb.expect_reg(i, A_COUNTER0 + 4 * CNT_INDEX_PPS_IN, tb.env.ports[i].cnt_pps_in, '1,
                    "CNT_PPS_IN");
    end
  endtask

  // Streams of the system harness, in port order
  virtual gq_axis_vif #(.USER_W(RX_IN_USER_W)) system_rx_in[$];
  virtual gq_axis_vif #(.USER_W(RX_OUT_USER_W)) system_rx_out[$];
  virtual gq_axis_vif #(.USER_W(TX_IN_USER_W)) system_tx_in[$];
  virtual gq_axis_vif #(.USER_W(TX_OUT_USER_W)) system_tx_out[$];

  localparam logic [79:0] SERVO_PORT_ID = 80'h0011_22FF_FE33_4455_0001;
  localparam logic [79:0] SERVO_PARENT_ID = 80'h00AA_BBFF_FECC_DDEE_0007;
  localparam longint unsigned PATH_NS = 300;

  // PTP over L2 as a byte list, with the fields that the servo path reads
  function automatic void ptp_frame(ref logic [7:0] bytes[$], input logic [3:0] msg_type,
                                    input logic [15:0] seq, input logic [79:0] source,
                                    input logic [79:0] body_ts, input logic [79:0] requester);
    int unsigned length;
    logic [15:0] flags;
    length = (msg_type == MSG_DELAY_RESP) ? 54 : 44;
    flags = (msg_type == MSG_SYNC) ? 16'h0200 : 16'h0000;
    bytes.delete();
    for (int b = 5; b >= 0; b--) bytes.push_back(8'(48'h011B_1900_0000 >> (8 * b)));
    for (int b = 5; b >= 0; b--) bytes.push_back(8'(48'h0200_0000_0001 >> (8 * b)));
    bytes.push_back(8'h88);
    bytes.push_back(8'hF7);

    // Header
    bytes.push_back({4'h0, msg_type});
    bytes.push_back(8'h02);
    bytes.push_back(8'(length >> 8));
    bytes.push_back(8'(length));
    bytes.push_back(8'h00);
    bytes.push_back(8'h00);
    bytes.push_back(flags[15:8]);
    bytes.push_back(flags[7:0]);
    repeat (12) bytes.push_back(8'h00);
    for (int b = 9; b >= 0; b--) bytes.push_back(8'(source >> (8 * b)));
    bytes.push_back(seq[15:8]);
    bytes.push_back(seq[7:0]);
    bytes.push_back(8'h00);
    bytes.push_back(8'h7F);

    // Body
    for (int b = 9; b >= 0; b--) bytes.push_back(8'(body_ts >> (8 * b)));
    if (msg_type == MSG_DELAY_RESP)
      for (int b = 9; b >= 0; b--) bytes.push_back(8'(requester >> (8 * b)));
  endfunction

  // Wire timestamp of a local time moved by a signed number of nanoseconds
  function automatic logic [79:0] wire_ts(logic [47:0] sec, logic [29:0] ns, longint signed delta);
    longint signed total;
    logic [47:0] s;
    total = longint'(ns) + delta;
    s = sec;
    while (total < 0) begin
      total += NS_PER_S;
      s -= 48'd1;
    end
    while (total >= NS_PER_S) begin
      total -= NS_PER_S;
      s += 48'd1;
    end
    return {s, 32'(total)};
  endfunction

  // Send one frame on rx_in of port i and return the local time of its start beat
  task automatic rx_frame(gq_time_bench tb, int i, const ref logic [7:0] bytes[$],
                          output logic [47:0] sec, output logic [29:0] ns,
                          output logic [EPOCH_W-1:0] epoch);
    virtual gq_axis_vif #(.USER_W(RX_IN_USER_W)) v;
    int unsigned beats;
    v = system_rx_in[i];
    beats = (bytes.size() + KEEP_W - 1) / KEEP_W;
    for (int b = 0; b < beats; b++) begin
      logic [DATA_W-1:0] data;
      logic [KEEP_W-1:0] keep;
      gq_rx_in_user_t user;
      data = '0;
      keep = '0;
      for (int k = 0; k < KEEP_W; k++) begin
        if (b * KEEP_W + k < bytes.size()) begin
          data[8*k+:8] = bytes[b*KEEP_W+k];
          keep[k] = 1'b1;
        end
      end
      user = '0;
      user.start = (b == 0);
      v.cb.tvalid <= 1'b1;
      v.cb.tdata <= data;
      v.cb.tkeep <= keep;
      v.cb.tlast <= (b == beats - 1);
      v.cb.tuser <= user;
      tb.wait_cycles(1);
      if (b == 0) begin
        sec = tb.port[i].tod_sec;
        ns = tb.port[i].tod_ns;
        epoch = tb.port[i].tod_epoch;
      end
    end
    v.cb.tvalid <= 1'b0;
    v.cb.tlast <= 1'b0;
  endtask

  // Send one frame on tx_in of port i and return the local time when its start beat is accepted
  task automatic tx_frame(gq_time_bench tb, int i, const ref logic [7:0] bytes[$],
                          output logic [47:0] sec, output logic [29:0] ns,
                          output logic [EPOCH_W-1:0] epoch);
    virtual gq_axis_vif #(.USER_W(TX_IN_USER_W)) v;
    int unsigned beats;
    v = system_tx_in[i];
    beats = (bytes.size() + KEEP_W - 1) / KEEP_W;
    for (int b = 0; b < beats; b++) begin
      logic [DATA_W-1:0] data;
      logic [KEEP_W-1:0] keep;
      data = '0;
      keep = '0;
      for (int k = 0; k < KEEP_W; k++) begin
        if (b * KEEP_W + k < bytes.size()) begin
          data[8*k+:8] = bytes[b*KEEP_W+k];
          keep[k] = 1'b1;
        end
      end
      v.cb.tvalid <= 1'b1;
      v.cb.tdata <= data;
      v.cb.tkeep <= keep;
      v.cb.tlast <= (b == beats - 1);
      v.cb.tuser <= '0;
      do tb.wait_cycles(1); while (v.cb.tready !== 1'b1);
      if (b == 0) begin
        sec = tb.port[i].tod_sec;
        ns = tb.port[i].tod_ns;
        epoch = tb.port[i].tod_epoch;
      end
    end
    v.cb.tvalid <= 1'b0;
    v.cb.tlast <= 1'b0;
  endtask

  // Servo state bits and sample count against the epoch model
  task automatic check_servo(gq_time_bench tb, int i, gq_servo_epoch_model m, string what);
    logic [31:0] v14;
    logic [31:0] v15;
    tb.rd(i, 32'(REG_SERVO_STATE0) + 4 * 14, v14);
    tb.rd(i, 32'(REG_SERVO_STATE0) + 4 * 15, v15);
    gq_report::info($sformatf("%s: SERVO_STATE14 %08x, %0d samples", what, v14, v15));
    gq_report::check((v14 & m.state14_mask()) == m.state14() && v15 == m.accepted, $sformatf(
                     "port%0d %s: SERVO_STATE14 %08x samples %0d, expected %08x under %08x and %0d",
                     i,
                     what,
                     v14,
                     v15,
                     m.state14(),
                     m.state14_mask(),
                     m.accepted
                     ));
  endtask

  // Delay_Req out and Delay_Resp in, with the path delay added to the departure time
  task automatic s_delay_exchange(gq_time_bench tb, int i, logic [15:0] seq,
                                  output logic [47:0] sec, output logic [29:0] ns,
                                  output logic [EPOCH_W-1:0] epoch);
    logic [7:0] bytes[$];
    ptp_frame(bytes, MSG_DELAY_REQ, seq, SERVO_PORT_ID, '0, '0);
    tx_frame(tb, i, bytes, sec, ns, epoch);
  endtask

  task automatic s_delay_resp(gq_time_bench tb, int i, logic [15:0] seq, logic [47:0] sec,
                              logic [29:0] ns);
    logic [7:0] bytes[$];
    logic [47:0] unused_sec;
    logic [29:0] unused_ns;
    logic [EPOCH_W-1:0] unused_epoch;
    ptp_frame(bytes, MSG_DELAY_RESP, seq, SERVO_PARENT_ID,
              wire_ts(sec, ns, D_TX * 5 / 3 + PATH_NS), SERVO_PORT_ID);
    rx_frame(tb, i, bytes, unused_sec, unused_ns, unused_epoch);
  endtask

  task automatic s_sync(gq_time_bench tb, int i, logic [15:0] seq, output logic [47:0] sec,
                        output logic [29:0] ns, output logic [EPOCH_W-1:0] epoch);
    logic [7:0] bytes[$];
    ptp_frame(bytes, MSG_SYNC, seq, SERVO_PARENT_ID, '0, '0);
    rx_frame(tb, i, bytes, sec, ns, epoch);
  endtask

  task automatic s_follow_up(gq_time_bench tb, int i, logic [15:0] seq, logic [47:0] sec,
                             logic [29:0] ns);
    logic [7:0] bytes[$];
    logic [47:0] unused_sec;
    logic [29:0] unused_ns;
    logic [EPOCH_W-1:0] unused_epoch;
    ptp_frame(bytes, MSG_FOLLOW_UP, seq, SERVO_PARENT_ID, wire_ts(sec, ns, -longint'(PATH_NS)),
              '0);
    rx_frame(tb, i, bytes, unused_sec, unused_ns, unused_epoch);
  endtask

  // The driver is reset and set to a new time while the servo of the slave port holds samples
  // from before the change; the servo must drop them, and every instance takes the new epoch
  task automatic s_set_time_epoch(gq_time_bench tb);
    int driver;
    int slave;
    logic [15:0] seq;
    logic [47:0] sec;
    logic [29:0] ns;
    logic [EPOCH_W-1:0] epoch;
    logic [47:0] dreq_sec;
    logic [29:0] dreq_ns;
    logic [EPOCH_W-1:0] dreq_epoch;
    logic [47:0] sync_sec;
    logic [29:0] sync_ns;
    logic [EPOCH_W-1:0] sync_epoch;
    logic [EPOCH_W-1:0] old_epoch;
    logic [EPOCH_W-1:0] chip;
    logic [EPOCH_W-1:0] new_epoch;
    gq_servo_epoch_model m;

    s_setup(tb, driver);
    slave = other_port(tb, driver);
    old_epoch = tb.port[slave].tod_epoch;
    gq_report::info($sformatf("port%0d drives at epoch %0d, port%0d runs the servo", driver,
                              old_epoch, slave));
    tb.wr(slave, 32'(REG_PORT_ID_HI), SERVO_PORT_ID[79:48]);
    tb.wr(slave, 32'(REG_PORT_ID_HI) + 4, SERVO_PORT_ID[47:16]);
    tb.wr(slave, 32'(REG_PORT_ID_HI) + 8, 32'(SERVO_PORT_ID[15:0]));
    tb.wr(slave, 32'(REG_PARENT_ID_HI), SERVO_PARENT_ID[79:48]);
    tb.wr(slave, 32'(REG_PARENT_ID_HI) + 4, SERVO_PARENT_ID[47:16]);
    tb.wr(slave, 32'(REG_PARENT_ID_HI) + 8, 32'(SERVO_PARENT_ID[15:0]));
    tb.wr(slave, 32'(REG_SERVO_PARAM0) + 4 * 3, 32'h0000_FFFF);
    tb.set_ctrl(slave, ROLE_SLAVE, 1'b0, 1'b1);
    tb.env.ports[slave].servo_words = 1'b1;
    tb.wait_cycles(4);
    m = new(tb.port[slave].tod_epoch);
    seq = 16'(gq_time_rand::u32());

    // Send two fillers on tx_in, the first to close the frame assumed open after reset and the
    // second to take the error mark of the first frame out, so the Delay_Req inserts its timestamp
    begin
      logic [7:0] filler[$];
      repeat (60) filler.push_back(8'h00);
      repeat (2) tx_frame(tb, slave, filler, sec, ns, epoch);
    end

    // Two samples before the change
    gq_report::info("delay exchange and two Syncs before the change");
    s_delay_exchange(tb, slave, seq, sec, ns, epoch);
    tb.wait_cycles(60);
    s_delay_resp(tb, slave, seq, sec, ns);
    tb.wait_cycles(2500);
    m.delay(epoch, tb.port[slave].tod_epoch);
    for (int k = 0; k < 2; k++) begin
      seq++;
      s_sync(tb, slave, seq, sec, ns, epoch);
      tb.wait_cycles(40);
      s_follow_up(tb, slave, seq, sec, ns);
      tb.wait_cycles(2500);
      m.sync(epoch, tb.port[slave].tod_epoch);
      check_servo(tb, slave, m, "before the change");
    end

    // A Delay_Req and a Sync whose timestamps come before the change
    seq++;
    s_delay_exchange(tb, slave, seq, dreq_sec, dreq_ns, dreq_epoch);
    s_sync(tb, slave, seq, sync_sec, sync_ns, sync_epoch);
    tb.wait_cycles(40);

    // Reset the driver and start it again with a set-time, following the software rule
    gq_report::info($sformatf("reset of the driver port%0d", driver));
    tb.reset_port(driver, gq_time_rand::range(1, 10));
    s_configure(tb, driver);
    tb.wait_cycles(50);
    tb.set_ctrl(driver, ROLE_SLAVE, 1'b1);
    tb.chip_epoch(driver, chip);
    new_epoch = set_time_epoch(1'b0, '0, {12'h0, chip, 16'h0});
    tb.restart_time(driver, gq_time_rand::tod());
    tb.wait_driving(driver, 40, "set-time after reset");
    tb.wait_cycles(20);
    for (int i = 0; i < tb.n; i++) tb.check_time_state(i, 1'b1, i == driver, int'(new_epoch));
    gq_report::check(new_epoch != old_epoch, $sformatf(
                     "new epoch %0d equals the old one", new_epoch));

    // The answers to the straddling messages arrive after the change
    gq_report::info("Follow_Up and Delay_Resp of the samples from before the change");
    s_follow_up(tb, slave, seq, sync_sec, sync_ns);
    tb.wait_cycles(2500);
    m.sync(sync_epoch, new_epoch);
    s_delay_resp(tb, slave, seq, dreq_sec, dreq_ns);
    tb.wait_cycles(2500);
    m.delay(dreq_epoch, new_epoch);
    check_servo(tb, slave, m, "straddling samples");
    gq_report::check(m.discarded == 2, $sformatf("model discarded %0d samples", m.discarded));

    // Hand the drive back to the slave port, whose servo anchors on new samples
    gq_report::info($sformatf("handover port%0d -> port%0d with the servo on", driver, slave));
    tb.set_ctrl(driver, ROLE_SLAVE, 1'b0);
    tb.wait_cycles(gq_time_rand::range(0, 60));
    tb.set_ctrl(slave, ROLE_SLAVE, 1'b1, 1'b1);
    tb.wait_driving(slave, 60, "handover");
    for (int k = 0; k < 3; k++) begin
      seq++;
      if (k == 1) begin
        s_delay_exchange(tb, slave, seq, sec, ns, epoch);
        tb.wait_cycles(60);
        s_delay_resp(tb, slave, seq, sec, ns);
        tb.wait_cycles(2500);
        m.delay(epoch, new_epoch);
      end
      s_sync(tb, slave, seq, sec, ns, epoch);
      tb.wait_cycles(40);
      s_follow_up(tb, slave, seq, sec, ns);
      tb.wait_cycles(2500);
      m.sync(epoch, new_epoch);
      check_servo(tb, slave, m, "after the change");
    end
    for (int i = 0; i < tb.n; i++) tb.check_time_state(i, 1'b1, i == slave, int'(new_epoch));
    s_check_status(tb, ST_ECHO_MISMATCH, -1, "set-time after the driver reset");
  endtask

  // Single-port harness entry
  task automatic run(
      string test, virtual gq_apb_vif apb, virtual gq_axis_vif #(.USER_W(RX_IN_USER_W)) rx_in,
      virtual gq_axis_vif #(.USER_W(RX_OUT_USER_W)) rx_out,
      virtual gq_axis_vif #(.USER_W(TX_IN_USER_W)) tx_in,
      virtual gq_axis_vif #(.USER_W(TX_OUT_USER_W)) tx_out, virtual gq_port_vif port);
    gq_time_bench tb;
    // Keep the streams idle
    rx_in.cb.tvalid  <= 1'b0;
    rx_in.cb.tdata   <= '0;
    rx_in.cb.tkeep   <= '0;
    rx_in.cb.tlast   <= 1'b0;
    rx_in.cb.tuser   <= '0;
    tx_in.cb.tvalid  <= 1'b0;
    tx_in.cb.tdata   <= '0;
    tx_in.cb.tkeep   <= '0;
    tx_in.cb.tlast   <= 1'b0;
    tx_in.cb.tuser   <= '0;
    rx_out.cb.tready <= 1'b1;
    tx_out.cb.tready <= 1'b1;

    tb = new(test);
    tb.add(port, apb);
    tb.rx_in = rx_in;
    tb.tx_in = tx_in;
    tb.has_streams = 1'b1;
    tb.start(200_000);
    case (test)
      "tod_set_time": t_set_time(tb);
      "tod_flywheel": t_flywheel(tb);
      "tod_freq": t_freq(tb);
      "tod_slew": t_slew(tb);
      "tod_step": t_step(tb);
      "tod_step_rollover": t_step_rollover(tb);
      "tod_step_burst": t_step_burst(tb);
      "tod_cmd_priority": t_cmd_priority(tb);
      "tod_snapshot": t_snapshot(tb);
      "tod_pps_out": t_pps_out(tb);
      "tod_pps_in": t_pps_in(tb);
      "tod_evq_full": t_evq_full(tb);
      "tod_random", "tod_random_2": t_random(tb);
      "tod_after_reset": t_after_reset(tb);
      "reg_reset": t_reg_reset(tb);
      "reg_bad_addr": t_reg_bad_addr(tb);
      "reg_sticky": t_reg_sticky(tb);
      "reg_reset_access": t_reg_reset_access(tb);
      "reg_reset_mid_access": t_reg_reset_mid_access(tb);
      "reg_fields": t_reg_fields(tb);
      default: gq_report::error({"unknown test ", test});
    endcase
    tb.finish();
  endtask

  // System harness entry; the harness registers its instances first
  virtual gq_port_vif system_ports[$];
  virtual gq_apb_vif system_apbs[$];

  function automatic void register_port(virtual gq_apb_vif apb, virtual gq_port_vif port);
    system_apbs.push_back(apb);
    system_ports.push_back(port);
  endfunction

  function automatic void register_streams(
      virtual gq_axis_vif #(.USER_W(RX_IN_USER_W)) rx_in,
      virtual gq_axis_vif #(.USER_W(RX_OUT_USER_W)) rx_out,
      virtual gq_axis_vif #(.USER_W(TX_IN_USER_W)) tx_in,
      virtual gq_axis_vif #(.USER_W(TX_OUT_USER_W)) tx_out);
    system_rx_in.push_back(rx_in);
    system_rx_out.push_back(rx_out);
    system_tx_in.push_back(tx_in);
    system_tx_out.push_back(tx_out);
  endfunction

  task automatic run_system(string test, virtual gq_tbus_ctl_vif ctl);
    gq_time_bench tb;
    tb = new(test);
    foreach (system_ports[i]) tb.add(system_ports[i], system_apbs[i]);

    // Keep every stream idle until a test sends frames
    foreach (system_rx_in[i]) begin
      system_rx_in[i].cb.tvalid  <= 1'b0;
      system_rx_in[i].cb.tdata   <= '0;
      system_rx_in[i].cb.tkeep   <= '0;
      system_rx_in[i].cb.tlast   <= 1'b0;
      system_rx_in[i].cb.tuser   <= '0;
      system_tx_in[i].cb.tvalid  <= 1'b0;
      system_tx_in[i].cb.tdata   <= '0;
      system_tx_in[i].cb.tkeep   <= '0;
      system_tx_in[i].cb.tlast   <= 1'b0;
      system_tx_in[i].cb.tuser   <= '0;
      system_rx_out[i].cb.tready <= 1'b1;
      system_tx_out[i].cb.tready <= 1'b1;
    end
    tb.start(200_000);
    case (test)
      "sys_handover": s_handover(tb);
      "sys_handover_abort": s_handover_abort(tb);
      "sys_reset_takeover": s_reset_takeover(tb);
      "sys_driver_reset": s_driver_reset(tb);
      "sys_rx_reset": s_rx_reset(tb);
      "sys_slew_loss": s_slew_loss(tb);
      "sys_echo": s_echo(tb, ctl);
      "sys_random", "sys_random_2": s_random(tb);
      "sys_two_drivers": s_two_drivers(tb);
      "sys_set_time_epoch": s_set_time_epoch(tb);
      default: gq_report::error({"unknown test ", test});
    endcase
    tb.finish();
  endtask

endpackage
