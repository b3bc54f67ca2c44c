// Servo tests at the top level

package gq_servo_top_tests;
  import gq_pkg::*;
  import gq_tb_pkg::*;
  import gq_frame_pkg::*;
  import gq_time_model::*;
  import gq_time_env::*;
  import gq_gm_model::*;
  import gq_lock_tests::*;
  import gq_servo_model_pkg::gq_servo_result_t;
  import gq_servo_model_pkg::RES_ACCEPT;
  import gq_servo_model_pkg::RES_FORCED_STEP;

  // Tests of this package, dispatched by the harness
  function automatic bit has(string test);
    return test inside {"lock_cmd_meet", "lock_cmd_pairs", "lock_reject_limit", "lock_params", "lock_queue_drop",
                        "lock_step_timeout", "lock_inactive"};
  endfunction

  // Software command that has to meet a servo command on one bus word
  typedef enum int {
    MEET_CMDS,
    MEET_SET_SLEW,
    MEET_SET_STEP,
    MEET_DONE
  } gq_meet_e;

  // Servo commands that a software command can meet on one bus word
  typedef enum int {
    SERVO_STEP,
    SERVO_SLEW,
    SERVO_INCR
  } gq_servo_cmd_e;

  localparam int unsigned SW_CMDS = 4;
  localparam int unsigned SERVO_CMDS = 3;

  // Words on either side of the predicted servo word that a train of TIME_CMD writes covers
  localparam longint TRAIN_REACH = 56;

  // Lock bench with the time port checking every bus word against the servo's commands
  class gq_servo_top_bench extends gq_lock_bench;
    gq_time_env tenv;
    gq_time_port tp;
    bit track_cmds = 0;
    longint last_latest = 0;

    // Follow_Up arrival per sequenceId, and what the exact model made of its Sync
    longint fu_at[int unsigned];
    gq_servo_result_t resx_of[int unsigned];
    int unsigned lockouts = 0;
    int unsigned anchors = 0;
    bit servo_active = 0;

    // Measurements that the servo drops from a full queue, by sequenceId
    bit drop_seq[int unsigned];
    int unsigned model_drops = 0;

    function new(string test_name, virtual gq_apb_vif apb_vif,
                 virtual gq_axis_vif #(.USER_W(RX_IN_USER_W)) rx_in,
                 virtual gq_axis_vif #(.USER_W(RX_OUT_USER_W)) rx_out,
                 virtual gq_axis_vif #(.USER_W(TX_IN_USER_W)) tx_in,
                 virtual gq_axis_vif #(.USER_W(TX_OUT_USER_W)) tx_out, virtual gq_port_vif port);
      super.new(test_name, apb_vif, rx_in, rx_out, tx_in, tx_out, port);
      tenv = new();
      tenv.add(port, apb_vif);
      tp = tenv.ports[0];
    endfunction

    // Start the time port before the reset, so that it arms on it
    task automatic start_all();
      fork
        tenv.run();
      join_none
      start();
    endtask

    // Run the models at the Follow_Up, so the time port knows the commands before they act
    virtual function void on_rx_in_last(gq_rx_plan p);
      gq_pm_t pm;
      if (p.prime) return;
      // An inactive servo takes no measurement
      if (servo_active) super.on_rx_in_last(p);
      pm = parse_frame(p.frame.data);
      if (pm.ptp && pm.msg_type == MSG_FOLLOW_UP) fu_at[pm.seq] = cycle;
      if (track_cmds) shadow_process(cycle);
    endfunction

    virtual function void on_model(gq_shadow_meas h, gq_meas_t m, logic [3:0] le,
                                   gq_servo_result_t res, gq_servo_result_t resx);
      gq_servo_cmd_t c;
      if (h.kind != MEAS_SYNC) return;
      resx_of[h.seq] = resx;
      if (resx.lockout) lockouts++;
      if (resx.anchored) anchors++;
      if (!track_cmds || !(resx.outcome inside {RES_ACCEPT, RES_FORCED_STEP})) return;
      c = '{default: '0};
      c.seq = h.seq;
      c.step = resx.step;
      c.step_offset = resx.step_offset;
      c.slew = resx.outcome == RES_ACCEPT && !resx.step;
      c.slew_offset = resx.slew;
      c.incr = resx.outcome == RES_ACCEPT;
      c.incr_value = resx.incr;

      // Commands come at most SERVO_UPDATE_MAX cycles after the start, behind the queue
      c.earliest = h.arrival;
      c.latest = ((last_latest > c.earliest) ? last_latest : c.earliest) + SERVO_UPDATE_MAX + 64;
      last_latest = c.latest;
      tp.servo_q.push_back(c);
    endfunction

    // A measurement that the full queue drops never reaches the models
    virtual function bit model_skips(gq_shadow_meas h);
      if (h.kind == MEAS_SYNC && drop_seq.exists(h.seq)) begin
        model_drops++;
        return 1;
      end
      return 0;
    endfunction

    // Bring the slave up with local time off the grandmaster, and turn the servo on
    task automatic bring_up(string name, real ppm_value, real offset_value);
      gq_tod_t set_value;
      gq_rtime_t start_gm;
      gq_rtime_t local_start;
      gq_rtime_t gm_base;
      longint shown;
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
                      "servo: %s, oscillator %.1f ppm, start %.0f ns off, Sync interval %.0f ns",
                      name, ppm, offset_ns, sync_interval));
      set_identity();
      foreach (param_set[i]) reg_write(12'(REG_SERVO_PARAM0 + 4 * i), param_set[i]);
      reg_write(REG_RX_LATENCY, 32'(longint'(rx_latency_true * UNITS_PER_NS)));
      reg_write(REG_TX_LATENCY, 32'(longint'(tx_latency_true * UNITS_PER_NS)));
      set_ctrl(ROLE_SLAVE, 1'b1, 1'b0, 1'b0);
      start_gm = gm.time_at(t_of(cycle + 24));
      local_start = rtime_norm(start_gm.sec, start_gm.ns + offset_ns);
      set_value.sec = 48'(local_start.sec);
      set_value.ns = 30'(longint'($floor(local_start.ns)));
      set_value.frac = 40'(longint'((local_start.ns - $floor(local_start.ns)) * TWO_40));
      set_time(set_value, shown);
      while (cycle < shown + 4) @(port.cb);
      gq_report::check(port.cb.tod_valid === 1'b1, "local time valid after set-time");
      servo_on();

      // Pass the resync and first-frame marks of both paths
      txd.send(filler(64, "tx discarded after reset"));
      txd.send(filler(64, "tx first after reset"));
      plan_rx(filler(64, "rx first after reset"), t_of(cycle + 40) - rx_latency_true, 1'b1);
      while (!ingress_idle() || txd.busy || txd.queue.size() != 0) @(port.cb);
      wait_cycles(32);
    endtask

    // Turn the servo on as a slave, and start both models from its first active cycle
    task automatic servo_on(gq_role_e role = ROLE_SLAVE);
      gq_cfg_t cfg = '0;
      set_ctrl(role, 1'b1, 1'b1, 1'b0);
      servo_active = 1;
      cfg.servo_param = SERVO_PARAM_RESET;
      foreach (param_set[i]) cfg.servo_param[32*i+:32] = param_set[i];
      cfg.slew_shift = 5'd13;
      fm = new();
      fm.prm = gq_servo_model_pkg::param_from_cfg(cfg);
      fm.reset(tod_now.epoch);
      xm = new();
      xm.prm = fm.prm;
      xm.reset(tod_now.epoch);
    endtask

    // Grandmaster traffic on a fixed schedule: Sync at the start of each interval, Delay_Req at
    // dreq_fixed, software reads at 15 us
    task automatic run_intervals(int unsigned from, int unsigned to);
      for (int unsigned k = from; k < to; k++) begin
        while (t_of(cycle) < first_sync + k * sync_interval + 15000.0) wait_cycles(1);
        drain_events();
        compare_state(k);
      end
    endtask

    task automatic start_traffic(int unsigned count);
      syncs = count;
      settle = count;
      dreq_fixed = 3000.0;
      first_sync = t_of(cycle) + 2000.0;
      dreq_at = first_sync + dreq_fixed;
      cur_interval = 0;
      traffic_on = 1;
    endtask

    // Stop the automatic Syncs and Delay_Reqs after the ones already queued; the grandmaster
    // still sends the messages that the tests queue
    task automatic stop_traffic();
      next_sync = syncs + 1;
      next_dreq = syncs;
      wait_quiet();
    endtask

    task automatic wait_quiet();
      wait_cycles(2000);
      while (pending.size() > 0 || !ingress_idle() || txd.busy || txd.queue.size() != 0)
        wait_cycles(1);
      wait_cycles(SERVO_UPDATE_MAX + 200);
    endtask

    task automatic servo_off(gq_role_e role, bit drive_en, bit servo_en);
      set_ctrl(role, drive_en, servo_en, 1'b0);
      servo_active = 0;
    endtask

    // Latest cycles from a Follow_Up to the bus word of its servo command, for an anchoring or
    // an updating sample
    function longint last_lead(bit anchored);
      for (int i = tp.servo_hits.size() - 1; i >= 0; i--) begin
        int unsigned seq = tp.servo_hits[i].seq;
        if (!tp.servo_hits[i].met && fu_at.exists(seq) && resx_of.exists(seq) &&
            resx_of[seq].anchored == anchored)
          return tp.servo_hits[i].word - fu_at[seq];
      end
      return -1;
    endfunction

    // Software sends a Delay_Req and reads its transmit timestamp once the answer is on its way
    task automatic delay_exchange(logic [15:0] seq, bit drain = 1);
      gq_frame_spec d = gm.message(MSG_DELAY_REQ, seq);
      gq_frame f;
      d.src_port = OWN_PORT;
      d.src_mac  = 48'h0200_0000_0001;
      f = make_frame(d, "Delay_Req");
      f.ts_req = 1;
      txd.send(f);
      dreq_sent++;
      if (!drain) return;
      wait_cycles(400);
      drain_events();
    endtask

    // The grandmaster sends a Sync at a true time, and its Follow_Up 1 us later
    function void send_sync(logic [15:0] seq, real at);
      gq_gm_send s = new();
      s.kind = GM_SYNC;
      s.seq = seq;
      s.want = at;
      schedule(s);
    endfunction

    // Read SERVO_STATE14 back to back until a flag reaches a value; returns the access cycle of
    // that read and of the read before it, in the time port's count
    task automatic poll_flag(int unsigned bit_index, bit value, longint limit, output longint seen,
                             output longint prior);
      logic [31:0] flags;
      prior = -1;
      seen = -1;
      while (cycle < limit) begin
        reg_read(12'(REG_SERVO_STATE0 + 4 * 14), flags);
        if (flags[bit_index] == value) begin
          seen = tp.last_access_cycle;
          return;
        end
        prior = tp.last_access_cycle;
      end
    endtask

    // Records, counters and sticky bits of the servo against the models
    task automatic check_servo_outputs(string what, int unsigned drops_expected = 0);
      logic [31:0] value;
      drain_events();
      shadow_process(cycle - SERVO_UPDATE_MAX - 64);
      read_counter(CNT_SERVO_STEP, value);
      gq_report::check(value == model_steps, $sformatf(
                       "%s: CNT_SERVO_STEP %0d, float model %0d", what, value, model_steps));
      read_counter(CNT_SERVO_OUTLIER, value);
      gq_report::check(value == model_rejects, $sformatf(
                       "%s: CNT_SERVO_OUTLIER %0d, float model %0d", what, value, model_rejects));
      read_counter(CNT_SERVO_MEAS_DROP, value);
      gq_report::check(value == drops_expected, $sformatf(
                       "%s: CNT_SERVO_MEAS_DROP %0d, %0d expected", what, value, drops_expected));
      gq_report::check(servo_seen.size() == servo_want.size(), $sformatf(
                       "%s: %0d servo step and outlier records, float model %0d", what,
                       servo_seen.size(), servo_want.size()));
      foreach (servo_seen[i]) begin
        if (i >= servo_want.size()) break;
        gq_report::check(servo_seen[i] == servo_want[i], $sformatf(
                         "%s: servo record %0d kind %0d epoch %0d ts %s, float model kind %0d epoch %0d t2 %s",
                         what, i, servo_seen[i].kind, servo_seen[i].epoch, ts_str(servo_seen[i].ts),
                         servo_want[i].kind, servo_want[i].epoch, ts_str(servo_want[i].ts)));
      end
      reg_read(REG_STATUS, value);
      gq_report::check(value[ST_SERVO_STEP] == (model_steps != 0) &&
                           value[ST_SERVO_OUTLIER] == (model_rejects != 0), $sformatf(
                       "%s: STATUS %03x with %0d model steps and %0d rejects", what, value,
                       model_steps, model_rejects));
      gq_report::check(state_skips == 0, $sformatf(
                       "%s: readback compared every time (%0d skipped)", what, state_skips));
      gq_report::check(tp.servo_unseen == 0, $sformatf(
                       "%s: %0d servo commands never reached the bus", what, tp.servo_unseen));
      gq_report::info($sformatf(
                      "%s: %0d servo commands placed on bus words, %0d readback compares, %0d steps, %0d rejects, %0d anchors, %0d restarts",
                      what, tp.servo_hits.size(), state_compares, model_steps, model_rejects,
                      anchors, lockouts));
    endtask

    // Every SERVO_STATE register reads zero
    task automatic check_state_zero(string what);
      logic [31:0] value;
      bit zero = 1;
      for (int i = 0; i < SERVO_STATES; i++) begin
        reg_read(12'(REG_SERVO_STATE0 + 4 * i), value);
        if (value != 0) zero = 0;
      end
      gq_report::check(zero, $sformatf("%s: SERVO_STATE0 to 15 read zero", what));
    endtask

    // Cycle of the latest servo command on the bus for a Sync, -1 when none
    function longint hit_word(int unsigned seq, output gq_servo_hit_t hit);
      for (int i = tp.servo_hits.size() - 1; i >= 0; i--) begin
        if (tp.servo_hits[i].seq == seq) begin
          hit = tp.servo_hits[i];
          return hit.word;
        end
      end
      return -1;
    endfunction
  endclass

  // Software commands meeting servo commands on one bus word: a software step, slew and
  // increment against a servo slew, a set-time against a servo step, and a set-time against a
  // servo slew. STEP_THRESHOLD is 0 for the Syncs of the second case, so that a tracking sample
  // steps and its increment shows on the bus. The servo takes a few cycles more or less from
  // one sample to the next, so a case is tried again on later Syncs until the commands meet.
  task automatic t_cmd_meet(gq_servo_top_bench b);
    gq_meet_e phase = MEET_CMDS;
    longint write_lead = -1;
    longint lead[4] = '{-1, -1, -1, -1};
    int unsigned met[3] = '{0, 0, 0};
    int unsigned tries = 0;
    int unsigned done_at = 0;
    int unsigned k = 0;
    logic [3:0] bits;
    b.bring_up("cmd_meet", 40.0, 2500.0);
    b.track_cmds = 1;
    b.tp.servo_model = 1;

    // Software values that would show if they leaked onto the bus
    b.reg_write(REG_STEP_SEC_HI, 32'h0);
    b.reg_write(REG_STEP_SEC_LO, 32'h0);
    b.reg_write(REG_STEP_NS, 32'd1_000_000);
    b.reg_write(REG_STEP_FRAC, 32'h0);
    b.reg_write(REG_SLEW_HI, 32'h0);
    b.reg_write(REG_SLEW_LO, 32'h0010_0000);
    b.reg_write(REG_INCR_HI, 32'(NOMINAL_INCR[47:32]));
    b.reg_write(REG_INCR_LO, NOMINAL_INCR[31:0] + 32'h0001_0000);

    // Cycles from the call of an APB write to its access phase in the time port's count
    begin
      longint called;
      @(b.port.cb);
      called = b.cycle;
      b.reg_write(REG_SET_SEC_HI, 32'h0);
      write_lead = b.tp.last_access_cycle - called;
    end

    b.start_traffic(48);
    while (k < b.syncs) begin
      gq_servo_hit_t hit;
      gq_servo_result_t r;
      longint fu;
      longint call_at;
      longint access;
      longint word;
      int kind;
      bit attempt;
      bit in_phase = phase != MEET_DONE && k >= 8;
      if (in_phase && phase == MEET_SET_STEP) begin
        b.reg_write(12'(REG_SERVO_PARAM0 + 4 * 4), 32'd0);
        b.fm.prm.step_threshold = 0;
        b.xm.prm.step_threshold = 0;
      end

      // Wait for the Follow_Up of Sync k and the exact model's answer to it
      while (!b.fu_at.exists(k) && b.t_of(b.cycle) < b.first_sync + k * b.sync_interval + 3000.0)
        b.wait_cycles(1);
      attempt = 0;
      kind = -1;
      if (b.fu_at.exists(k) && b.resx_of.exists(k)) begin
        r = b.resx_of[k];
        fu = b.fu_at[k];
        kind = 2 * int'(r.anchored) + int'(r.step);
      end
      if (in_phase && kind >= 0 && lead[kind] >= 0) begin
        case (phase)
          MEET_CMDS: begin
            attempt = r.outcome == RES_ACCEPT && !r.step && r.slew != 0;
            bits = 4'b1110;
          end
          MEET_SET_STEP: begin
            attempt = r.outcome == RES_ACCEPT && r.step && r.incr != b.tp.freq_exp;
            bits = 4'b0001;
          end
          default: begin
            attempt = r.outcome == RES_ACCEPT && !r.step && r.incr != b.tp.freq_exp;
            bits = 4'b0001;
          end
        endcase

        // The servo word is lead cycles after the Follow_Up, the write access 10 before it
        call_at = fu + lead[kind] - TOD_CMD_MAX - write_lead;
        if (attempt && call_at <= b.cycle + 40) begin
          gq_report::info($sformatf("Sync %0d: too late to meet the servo command", k));
          attempt = 0;
        end
      end
      if (attempt) begin
        // A set-time loads the master time of its word, 40 ns ahead against a slew
        if (bits[CMD_SET_TIME]) begin
          gq_tod_t v;
          gq_offset_t ahead = '0;
          longint target = call_at + write_lead + TOD_CMD_MAX;
          v.sec = b.tp.s.tod_sec;
          v.ns = b.tp.s.tod_ns;
          v.frac = {b.tp.s.tod_frac, 8'h00};
          for (longint n = b.tenv.cycle - D_TOD - TBUS_CHIP_FLOPS + 1; n <= target; n++)
            v = gq_tod_math::add_incr(v, b.tp.freq_exp);
          if (phase == MEET_SET_SLEW) ahead.ns = 30'd40;
          v = gq_tod_math::add_offset(v, ahead);
          b.reg_write(REG_SET_SEC_HI, 32'(v.sec[47:32]));
          b.reg_write(REG_SET_SEC_LO, v.sec[31:0]);
          b.reg_write(REG_SET_NS, 32'(v.ns));
          b.reg_write(REG_SET_FRAC, v.frac[39:8]);
        end
        tries++;
        while (b.cycle < call_at) @(b.port.cb);
        b.reg_write(REG_TIME_CMD, 32'(bits));
        access = b.tp.last_access_cycle;
        b.wait_cycles(SERVO_UPDATE_MAX);
        word = b.hit_word(k, hit);
        gq_report::info($sformatf(
                        "Sync %0d: TIME_CMD %04b in cycle %0d acts on word %0d, servo command on word %0d%s",
                        k, bits, access, access + TOD_CMD_MAX, word, hit.met ? " (met)" : ""));
        if (word >= 0 && hit.met && word == access + TOD_CMD_MAX && hit.sw_bits == 5'(bits)) begin
          met[phase]++;
          case (phase)
            MEET_CMDS: phase = MEET_SET_STEP;
            MEET_SET_STEP: begin
              gq_report::check(hit.step_dropped, "servo step dropped by the set-time of its word");
              phase = MEET_SET_SLEW;
            end
            default: begin
              gq_report::check(hit.slew_dropped, "servo slew dropped by the set-time of its word");
              phase = MEET_DONE;
              done_at = k;
            end
          endcase
        end
      end else if (kind >= 0) begin
        b.wait_cycles(SERVO_UPDATE_MAX);
      end

      // Learn the lead of this kind of sample from its command on the bus
      if (kind >= 0) begin
        word = b.hit_word(k, hit);
        if (word >= 0) begin
          if (lead[kind] >= 0 && word - fu != lead[kind])
            gq_report::info($sformatf("Sync %0d: servo lead %0d cycles, was %0d (kind %0d)", k,
                                      word - fu, lead[kind], kind));
          lead[kind] = word - fu;
        end
      end

      // Back to the reset threshold once the step case is over
      if (phase != MEET_SET_STEP && b.xm.prm.step_threshold == 0) begin
        b.reg_write(12'(REG_SERVO_PARAM0 + 4 * 4), 32'd1000);
        b.fm.prm.step_threshold = 1000;
        b.xm.prm.step_threshold = 1000;
      end
      b.run_intervals(k, k + 1);
      k++;
      if (phase == MEET_DONE && k >= done_at + 4) break;
    end
    b.stop_traffic();
    gq_report::info($sformatf(
                    "meetings: software step, slew and increment %0d, set-time with a servo step %0d, set-time with a servo slew %0d, in %0d attempts",
                    met[MEET_CMDS], met[MEET_SET_STEP], met[MEET_SET_SLEW], tries));
    gq_report::check(met[MEET_CMDS] == 1 && met[MEET_SET_STEP] == 1 && met[MEET_SET_SLEW] == 1,
                     "every meeting of a software and a servo command happened");
    b.check_servo_outputs("cmd_meet");
  endtask

  // Every software command against every servo command on one bus word. A train of TIME_CMD
  // writes of the ignored step, slew and increment, one every other word, covers the words on
  // which the servo command can land, and a set-time sits on the word that the last sample of
  // the same kind predicts (anchoring or tracking, step or slew). Tracking slews come first, then
  // tracking steps with STEP_THRESHOLD 0. A pair counts only where its servo command changes the
  // word, so a Sync whose increment equals the frequency word meets no increment pair.
  task automatic t_cmd_pairs(gq_servo_top_bench b);
    string sw_name[SW_CMDS] = '{"set-time", "step", "slew", "increment"};
    string servo_name[SERVO_CMDS] = '{"step", "slew", "increment"};
    int met_sync[SW_CMDS][SERVO_CMDS];
    longint met_word[SW_CMDS][SERVO_CMDS];
    int unsigned met_count[SW_CMDS][SERVO_CMDS];
    longint write_lead = -1;
    longint seen[4][$];
    bit want_step = 0;
    bit done = 0;
    int unsigned tries = 0;
    int unsigned meetings = 0;
    int unsigned k = 0;
    foreach (met_sync[i, j]) begin
      met_sync[i][j] = -1;
      met_word[i][j] = -1;
      met_count[i][j] = 0;
    end
    b.bring_up("cmd_pairs", 40.0, 2500.0);
    b.track_cmds = 1;
    b.tp.servo_model = 1;

    // Software values that would show if they leaked onto the bus
    b.reg_write(REG_STEP_SEC_HI, 32'h0);
    b.reg_write(REG_STEP_SEC_LO, 32'h0);
    b.reg_write(REG_STEP_NS, 32'd1_000_000);
    b.reg_write(REG_STEP_FRAC, 32'h0);
    b.reg_write(REG_SLEW_HI, 32'h0);
    b.reg_write(REG_SLEW_LO, 32'h0010_0000);
    b.reg_write(REG_INCR_HI, 32'(NOMINAL_INCR[47:32]));
    b.reg_write(REG_INCR_LO, NOMINAL_INCR[31:0] + 32'h0001_0000);

    // Measure the cycles from the call of an APB write to its access phase
    begin
      longint called;
      @(b.port.cb);
      called = b.cycle;
      b.reg_write(REG_SET_SEC_HI, 32'h0);
      write_lead = b.tp.last_access_cycle - called;
    end

    b.start_traffic(40);
    while (k < b.syncs) begin
      gq_servo_hit_t hit;
      gq_servo_result_t r;
      gq_servo_cmd_e servo;
      longint fu;
      longint predict = -1;
      longint low;
      longint high;
      longint first;
      longint word;
      int kind = -1;
      bit shows_cmd = 0;
      bit shows_incr = 0;
      bit with_set = 0;
      bit attempt = 0;
      int unsigned train[$];

      // Wait for the Follow_Up of Sync k and the exact model's answer to it
      while (!b.fu_at.exists(k) && b.t_of(b.cycle) < b.first_sync + k * b.sync_interval + 3000.0)
        b.wait_cycles(1);
      if (b.fu_at.exists(k) && b.resx_of.exists(k)) begin
        r = b.resx_of[k];
        fu = b.fu_at[k];
        kind = 2 * int'(r.anchored) + int'(r.step);
        servo = r.step ? SERVO_STEP : SERVO_SLEW;
        shows_cmd = r.step ? r.step_offset != '0 : r.slew != 0;
        shows_incr = r.incr != b.tp.freq_exp;

        // Predict from the same kind, else from the other command of an anchoring or a tracking
        // sample, because anchoring samples skip the filter and were seen to take about 1000
        // cycles less
        if (seen[kind].size() > 0) predict = seen[kind][$];
        else if (seen[kind^1].size() > 0) predict = seen[kind^1][$];

        // Collect the software commands whose pair with this sample's commands is still missing
        for (int sw = 0; sw < SW_CMDS; sw++) begin
          if (!((shows_cmd && met_sync[sw][servo] < 0) ||
                (shows_incr && met_sync[sw][SERVO_INCR] < 0)))
            continue;
          if (sw == CMD_SET_TIME)
            with_set = r.step == want_step && !r.anchored && seen[kind].size() > 0;
          else train.push_back(sw);
        end
        attempt = !done && r.outcome == RES_ACCEPT && predict >= 0 &&
            (with_set || train.size() > 0);
      end

      if (attempt) begin
        // Cover a margin around the prediction and every lead seen for this kind
        low = predict - TRAIN_REACH;
        high = predict + TRAIN_REACH;
        foreach (seen[kind][i]) begin
          if (seen[kind][i] - 6 < low) low = seen[kind][i] - 6;
          if (seen[kind][i] + 6 > high) high = seen[kind][i] + 6;
        end
        first = fu + predict - 2 * ((predict - low + 1) / 2);
        if (train.size() == 0) train = '{CMD_STEP, CMD_SLEW, CMD_INCR};
        if (first - TOD_CMD_MAX - write_lead <= b.cycle + 60) begin
          gq_report::info($sformatf("Sync %0d: too late to meet the servo command", k));
          attempt = 0;
        end
      end

      if (attempt) begin
        logic [4:0] bits;
        logic [31:0] state;
        int unsigned turn = 0;
        tries++;

        // A set-time loads the master time of its word, so that a set-time that misses the servo
        // word leaves the time error alone
        if (with_set) begin
          gq_tod_t v;
          longint target = fu + predict;
          v.sec = b.tp.s.tod_sec;
          v.ns = b.tp.s.tod_ns;
          v.frac = {b.tp.s.tod_frac, 8'h00};
          for (longint n = b.tenv.cycle - D_TOD - TBUS_CHIP_FLOPS + 1; n <= target; n++)
            v = gq_tod_math::add_incr(v, b.tp.freq_exp);
          b.reg_write(REG_SET_SEC_HI, 32'(v.sec[47:32]));
          b.reg_write(REG_SET_SEC_LO, v.sec[31:0]);
          b.reg_write(REG_SET_NS, 32'(v.ns));
          b.reg_write(REG_SET_FRAC, v.frac[39:8]);
        end

        // Write the train back to back, one access every other cycle
        while (b.cycle < first - TOD_CMD_MAX - write_lead) @(b.port.cb);
        for (word = first; word <= fu + high; word += 2) begin
          if (with_set && word == fu + predict) begin
            bits = 5'(1 << CMD_SET_TIME);
          end else begin
            bits = 5'(1 << train[turn%train.size()]);
            turn++;
          end
          b.reg_write(REG_TIME_CMD, 32'(bits));
          if (b.tp.last_access_cycle + TOD_CMD_MAX != word)
            gq_report::error($sformatf("Sync %0d: TIME_CMD for word %0d acts on word %0d", k, word,
                                       b.tp.last_access_cycle + TOD_CMD_MAX));
        end

        // Read the slew state of the words behind the train
        b.reg_read(REG_TIME_STATE, state);
        b.reg_read(REG_TIME_STATE, state);
      end

      // Find the servo command on the bus, and learn the lead of this kind of sample
      word = -1;
      if (kind >= 0) begin
        b.wait_cycles(SERVO_UPDATE_MAX);
        word = b.hit_word(k, hit);
        if (word >= 0 && !r.hold) begin
          seen[kind].push_back(word - fu);
          if (seen[kind].size() > 4) void'(seen[kind].pop_front());
        end
      end
      if (attempt)
        gq_report::info($sformatf(
                        "Sync %0d: servo %s on word %0d, %0d cycles after the Follow_Up (%0d predicted), TIME_CMD on words %0d to %0d%s",
                        k, servo_name[servo], word, (word >= 0) ? word - fu : -1, predict, first,
                        fu + high, (word >= 0 && hit.met) ?
                            $sformatf(", meets TIME_CMD %05b", hit.sw_bits) : ""));

      // Count the pairs of the software command that met this servo command
      if (attempt && word >= 0 && hit.met && $countones(hit.sw_bits) == 1) begin
        int sw = -1;
        meetings++;
        for (int i = 0; i < SW_CMDS; i++) if (hit.sw_bits[i]) sw = i;
        if (sw == CMD_SET_TIME)
          gq_report::check(r.step ? hit.step_dropped : hit.slew_dropped, $sformatf(
                           "Sync %0d: servo %s dropped by the set-time of its word", k,
                           servo_name[servo]));
        for (int c = 0; c < SERVO_CMDS; c++) begin
          if (!(c == servo && shows_cmd || c == SERVO_INCR && shows_incr)) continue;
          met_count[sw][c]++;
          if (met_sync[sw][c] >= 0) continue;
          met_sync[sw][c] = k;
          met_word[sw][c] = word;
          gq_report::info($sformatf("Sync %0d: software %s met the servo %s on word %0d", k,
                                    sw_name[sw], servo_name[c], word));
        end
      end

      // Switch to steps once every slew pair has met, and back to the reset threshold once every
      // pair has met
      if (!done) begin
        bit slews = 1;
        bit all = 1;
        foreach (met_sync[i, j]) begin
          if (met_sync[i][j] < 0) all = 0;
          if (j == SERVO_SLEW && met_sync[i][j] < 0) slews = 0;
        end
        if (slews && !want_step && !all) begin
          want_step = 1;
          b.reg_write(12'(REG_SERVO_PARAM0 + 4 * 4), 32'd0);
          b.fm.prm.step_threshold = 0;
          b.xm.prm.step_threshold = 0;
        end
        if (all) begin
          done = 1;
          if (want_step) begin
            b.reg_write(12'(REG_SERVO_PARAM0 + 4 * 4), 32'd1000);
            b.fm.prm.step_threshold = 1000;
            b.xm.prm.step_threshold = 1000;
          end
        end
      end
      b.run_intervals(k, k + 1);
      k++;
      if (done) break;
    end
    b.stop_traffic();
    b.compare_state(k);

    // Report every pair and the Sync on which it first met
    foreach (met_sync[i, j]) begin
      gq_report::info($sformatf(
                      "pair: software %s with servo %s met %0d times, first on Sync %0d word %0d",
                      sw_name[i], servo_name[j], met_count[i][j], met_sync[i][j], met_word[i][j]));
      gq_report::check(met_sync[i][j] >= 0, $sformatf(
                       "software %s met a servo %s on one bus word", sw_name[i], servo_name[j]));
    end
    gq_report::info($sformatf("pairs: %0d meetings in %0d attempts over %0d Syncs", meetings, tries,
                              k));
    b.check_servo_outputs("cmd_pairs");
  endtask

  // A burst of seven Follow_Ups while the first is processed: four wait in the queue, and the
  // last two are dropped and counted
  task automatic t_queue_drop(gq_servo_top_bench b);
    localparam int unsigned BURST = 7;
    real at;
    gq_servo_hit_t hit;
    longint first_word;
    b.bring_up("queue_drop", 20.0, 3000.0);
    b.track_cmds = 1;
    b.tp.servo_model = 1;
    b.start_traffic(8);
    b.run_intervals(0, 8);
    b.stop_traffic();

    // A stored difference, then Syncs back to back, answered by Follow_Ups back to back
    b.delay_exchange(16'd100);
    b.wait_cycles(3000);
    at = b.t_of(b.cycle) + 500.0;
    for (int i = 0; i < BURST; i++) begin
      b.send_sync(16'(101 + i), at);
      at += 10.0;
    end
    for (int i = SERVO_QUEUE_DEPTH + 1; i < BURST; i++) b.drop_seq[101+i] = 1;
    b.wait_quiet();
    b.wait_cycles(BURST * SERVO_UPDATE_MAX);

    // The first measurement was still processed when the last one arrived
    first_word = b.hit_word(101, hit);
    gq_report::info($sformatf(
                    "first command of the burst on word %0d, Follow_Ups from cycle %0d to %0d",
                    first_word, b.fu_at.exists(101) ? b.fu_at[101] : -1,
                    b.fu_at.exists(101 + BURST - 1) ? b.fu_at[101+BURST-1] : -1));
    gq_report::check(b.fu_at.exists(101 + BURST - 1) && first_word - (TOD_CMD_MAX - 1) >
                         b.fu_at[101+BURST-1] + 40,
                     "the first measurement of the burst issued its commands after the last one arrived");
    b.compare_state(100);
    gq_report::check(b.model_drops == BURST - SERVO_QUEUE_DEPTH - 1, $sformatf(
                     "models skipped %0d dropped measurements", b.model_drops));
    b.check_servo_outputs("queue_drop", BURST - SERVO_QUEUE_DEPTH - 1);
  endtask

  // A step while the instance does not drive never reaches the epoch; 1024 cycles later the
  // servo clears INIT and EXPECT and takes the measurements that waited. STEP_THRESHOLD is 0
  // for the Sync that steps, so that a tracking sample with INIT set steps.
  task automatic t_step_timeout(gq_servo_top_bench b);
    longint seen;
    longint prior;
    longint cmd_lo;
    longint cmd_hi;
    longint cleared;
    longint cleared_before;
    b.bring_up("step_timeout", -20.0, -3000.0);
    b.track_cmds = 1;
    b.tp.servo_model = 1;
    b.start_traffic(8);
    b.run_intervals(0, 8);
    b.stop_traffic();

    // Stop the drive; local time flywheels at the held frequency
    b.track_cmds = 0;
    b.set_ctrl(ROLE_SLAVE, 1'b0, 1'b1, 1'b0);
    b.wait_cycles(100);

    // A stored difference, then a Sync that steps, and a Sync whose Follow_Up comes 300 cycles
    // later and waits
    b.delay_exchange(16'd202);
    b.reg_write(12'(REG_SERVO_PARAM0 + 4 * 4), 32'd0);
    b.fm.prm.step_threshold = 0;
    b.xm.prm.step_threshold = 0;
    b.send_sync(16'd201, b.t_of(b.cycle) + 100.0);
    b.send_sync(16'd203, b.t_of(b.cycle) + 600.0);
    while (!b.fu_at.exists(201)) b.wait_cycles(1);
    b.poll_flag(4, 1'b1, b.cycle + SERVO_UPDATE_MAX + 64, seen, prior);
    gq_report::check(seen >= 0, "EXPECT read back after the step");
    gq_report::check(prior >= 0, "EXPECT read clear before the step");
    cmd_lo = prior - 3;
    cmd_hi = seen - 3;
    b.shadow_process(b.fu_at[201]);
    b.reg_write(12'(REG_SERVO_PARAM0 + 4 * 4), 32'd1000);
    b.fm.prm.step_threshold = 1000;
    b.xm.prm.step_threshold = 1000;
    gq_report::check(b.fm.expect_step && b.fm.init && b.model_steps >= 2,
                     "float model stepped on a tracking sample");
    gq_report::info($sformatf("step command between cycles %0d and %0d", cmd_lo, cmd_hi));
    while (!b.fu_at.exists(203)) b.wait_cycles(1);
    gq_report::check(b.fu_at[203] < cmd_lo + SERVO_STEP_WAIT - 64, $sformatf(
                     "the Follow_Up of cycle %0d arrived before the end of the step wait",
                     b.fu_at[203]));
    b.poll_flag(4, 1'b0, cmd_hi + SERVO_STEP_WAIT + 64, cleared, cleared_before);
    gq_report::info($sformatf("EXPECT read clear in cycle %0d, last read set in cycle %0d",
                              cleared, cleared_before));
    gq_report::check(cleared >= 0 && cleared_before >= cmd_lo + SERVO_STEP_WAIT - 2 &&
                         cleared <= cmd_hi + SERVO_STEP_WAIT + 8, $sformatf(
                     "readback leaves EXPECT %0d to %0d cycles after the step command",
                     cleared - cmd_hi, cleared - cmd_lo));
    b.fm.step_timeout();
    b.xm.step_timeout();
    b.wait_quiet();
    b.drain_events();
    b.compare_state(203);
    gq_report::check(b.anchors >= 3, "the Sync held in the wait anchored the filter again");
    b.check_servo_outputs("step_timeout");
  endtask

  // The servo holds its reset state while servo_en is clear or the role is not slave, and a
  // measurement in flight when it stops is dropped with its commands
  task automatic t_inactive(gq_servo_top_bench b);
    longint lead;
    logic [31:0] prior[3];
    logic [31:0] after[3];
    gq_counter_e counters[3] = '{CNT_SERVO_STEP, CNT_SERVO_OUTLIER, CNT_MATCH_SYNC_RX};
    b.bring_up("inactive", 20.0, 3000.0);
    b.track_cmds = 1;
    b.tp.servo_model = 1;
    b.start_traffic(8);
    b.run_intervals(0, 8);
    b.stop_traffic();
    lead = b.last_lead(1);
    gq_report::info($sformatf("servo commands of an anchoring sample %0d cycles after the Follow_Up",
                              lead));

    // servo_en clear, then the passive role with servo_en set: no lookup, no command, zero state
    foreach (counters[i]) b.read_counter(counters[i], prior[i]);
    b.servo_off(ROLE_SLAVE, 1'b1, 1'b0);
    b.check_state_zero("servo_en clear");
    b.delay_exchange(16'd300);
    b.send_sync(16'd301, b.t_of(b.cycle) + 200.0);
    b.wait_quiet();
    b.check_state_zero("servo_en clear after a Sync");
    b.servo_off(ROLE_PASSIVE, 1'b1, 1'b1);
    b.check_state_zero("passive role");
    b.delay_exchange(16'd302);
    b.send_sync(16'd303, b.t_of(b.cycle) + 200.0);
    b.wait_quiet();
    b.check_state_zero("passive role after a Sync");
    foreach (counters[i]) begin
      b.read_counter(counters[i], after[i]);
      gq_report::check(after[i] == prior[i], $sformatf(
                       "counter %s %0d while the servo is inactive, %0d before", counters[i].name(),
                       after[i], prior[i]));
    end

    // Active again from reset: a stored difference, then a Sync whose anchoring is cut by the
    // role change half way to its commands
    b.servo_on();
    b.delay_exchange(16'd304);
    b.wait_cycles(3000);
    b.track_cmds = 0;
    b.send_sync(16'd305, b.t_of(b.cycle) + 200.0);
    while (!b.fu_at.exists(305)) b.wait_cycles(1);
    gq_report::check(lead > 80, $sformatf("the servo takes %0d cycles, room for the role change",
                                          lead));
    while (b.cycle < b.fu_at[305] + lead / 2) b.wait_cycles(1);
    b.servo_off(ROLE_PASSIVE, 1'b1, 1'b1);
    b.wait_quiet();
    b.check_state_zero("role changed during a measurement");
    foreach (counters[i]) begin
      b.read_counter(counters[i], after[i]);
      if (i < 2)
        gq_report::check(after[i] == prior[i], $sformatf(
                         "counter %s %0d after the cut measurement, %0d before", counters[i].name(),
                         after[i], prior[i]));
    end

    // The cut measurement is gone; the next exchange starts from the reset state
    b.shadow_q.delete();
    b.track_cmds = 1;
    b.servo_on();
    b.delay_exchange(16'd306);
    b.wait_cycles(3000);
    b.send_sync(16'd307, b.t_of(b.cycle) + 200.0);
    b.wait_quiet();
    b.compare_state(307);
    b.check_servo_outputs("inactive");
  endtask

  task automatic run(
      string test, virtual gq_apb_vif apb, virtual gq_axis_vif #(.USER_W(RX_IN_USER_W)) rx_in,
      virtual gq_axis_vif #(.USER_W(RX_OUT_USER_W)) rx_out,
      virtual gq_axis_vif #(.USER_W(TX_IN_USER_W)) tx_in,
      virtual gq_axis_vif #(.USER_W(TX_OUT_USER_W)) tx_out, virtual gq_port_vif port);
    int unsigned seed = 1;
    gq_servo_top_bench b;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    gq_report::info($sformatf("servo test %s, seed %0d", test, seed));
    b = new(test, apb, rx_in, rx_out, tx_in, tx_out, port);
    case (test)
      "lock_cmd_meet": begin
        b.start_all();
        b.watchdog(64 * 12100 + 40000);
        t_cmd_meet(b);
      end
      "lock_cmd_pairs": begin
        b.start_all();
        b.watchdog(44 * 12100 + 40000);
        t_cmd_pairs(b);
      end
      // Three Follow_Ups 250 ns off in a row reach REJECT_LIMIT 3 and re-anchor the filter
      "lock_reject_limit": begin
        b.start_all();
        b.track_cmds = 1;
        b.tp.servo_model = 1;
        b.servo_active = 1;
        b.syncs = 48;
        b.settle = 24;
        b.dreq_fixed = 3000.0;
        b.glitch_seq = 30;
        b.glitch_count = 3;
        b.glitch_ns = 250.0;
        b.param_set[5] = 32'h0000_0304;
        b.watchdog(longint'(b.syncs + 4) * 12100 + 20000);
        b.run_test("reject_limit", 30.0, 1.0e4);
        gq_report::check(b.model_rejects == 3 && b.lockouts == 1 && b.anchors >= 3, $sformatf(
                         "float model rejects %0d samples and restarts %0d times (%0d anchors)",
                         b.model_rejects, b.lockouts, b.anchors));
      end
      // Every servo parameter but STEP_THRESHOLD away from its reset value
      "lock_params": begin
        b.start_all();
        b.track_cmds = 1;
        b.tp.servo_model = 1;
        b.servo_active = 1;
        b.syncs = 64;
        b.settle = 32;
        b.dreq_fixed = 3000.0;
        b.param_set[0] = 32'd640;
        b.param_set[1] = 32'd65536;
        b.param_set[2] = 32'd67108864;
        b.param_set[3] = 32'd400;
        b.param_set[5] = 32'h0000_0503;
        b.param_set[6] = 32'd1024;
        b.param_set[7] = 32'h1000_0000;
        b.watchdog(longint'(b.syncs + 4) * 12100 + 20000);
        b.run_test("params", -60.0, -1.0e4);
      end
      "lock_queue_drop": begin
        b.start_all();
        b.watchdog(24 * 12100 + 60000);
        t_queue_drop(b);
      end
      "lock_step_timeout": begin
        b.start_all();
        b.watchdog(24 * 12100 + 60000);
        t_step_timeout(b);
      end
      "lock_inactive": begin
        b.start_all();
        b.watchdog(24 * 12100 + 80000);
        t_inactive(b);
      end
      default: gq_report::error({"unknown test ", test});
    endcase
    gq_report::finish(test);
  endtask

endpackage
