// Servo unit testbench

`timescale 1ns / 1ps

interface gq_servo_unit_vif (
    input logic clk
);
  import gq_pkg::*;

  longint                            cycle = 0;
  logic                              rst_n;
  gq_cfg_t                           cfg;
  logic                              meas_valid;
  gq_meas_t                          meas;
  gq_tod_t                           tod;
  logic                              valid;
  logic        [        EPOCH_W-1:0] epoch;
  logic        [         INCR_W-1:0] freq;
  logic                              driving;
  logic                              slew_active;
  logic                              step_done;
  logic        [        EPOCH_W-1:0] step_epoch;
  logic                              handover_err;
  logic                              echo_mismatch;
  logic                              time_lost;
  gq_tod_cmd_t                       cmd;
  logic                              evt_valid;
  gq_event_t                         evt_rec;
  logic        [          CNT_N-1:0] evt_count;
  logic        [SERVO_STATES*32-1:0] state;
endinterface

package gq_servo_unit_pkg;
  import gq_pkg::*;
  import gq_tb_pkg::*;
  import gq_servo_model_pkg::*;

  localparam real PHASE_TOL_NS = 0.1;
  localparam real FREQ_TOL = 1.0e-11;
  localparam int unsigned STRICT_GAP = SERVO_UPDATE_MAX + 16;

  // A ramp of 2 ppm over the 256 s of 4096 Syncs, tracked with a lag of at most 2 s
  localparam real RAMP = 2.0e-6 / 256.0e9;
  localparam real RAMP_LAG_NS = 2.0e9;

  // Phase bound after a disturbance, far below any step threshold
  localparam real RECOVERED_NS = 1.0;
  localparam longint Q16_PER_NS = 65536;
  localparam longint Q16_PER_US = 1000 * Q16_PER_NS;
  localparam longint Q16_PER_MS = 1000 * Q16_PER_US;

  // Acquisition limits of the specification: locked from this Sync on, within this error
  localparam int unsigned ACQUIRE_SYNCS = 5;
  localparam real ACQUIRED_NS = 10.0;

  // Output logs, stamped with the cycle of the outputs
  typedef struct {
    longint      cyc;
    gq_tod_cmd_t cmd;
  } cmd_entry_t;

  typedef struct {
    longint    cyc;
    gq_event_t rec;
  } evt_entry_t;

  typedef struct {
    longint           cyc;
    logic [CNT_N-1:0] count;
  } cnt_entry_t;

  typedef struct {
    longint      theta_plus;
    longint      y;
    longint      d;
    longint      nu;
    longint      p11;
    longint      p12;
    longint      p22;
    logic [31:0] flags;
    logic [31:0] count;
  } rb_t;

  class gq_servo_env;
    virtual gq_servo_unit_vif vif;
    bit verbose;

    cmd_entry_t cmd_log[$];
    evt_entry_t evt_log[$];
    cnt_entry_t cnt_log[$];

    // Time counter stand-in: commands reach the local epoch and frequency after the bus latency
    bit tod_drives;
    logic [EPOCH_W-1:0] sched_epoch;
    logic [EPOCH_W-1:0] epoch_sched[longint];
    logic [INCR_W-1:0] freq_sched[longint];
    logic [EPOCH_W-1:0] step_done_sched[longint];
    longint slew_on_from;
    longint slew_on_to;
    int slew_shift_now;

    function new(virtual gq_servo_unit_vif vif);
      this.vif = vif;
      tod_drives = 1;
      sched_epoch = '0;
      slew_on_from = -1;
      slew_on_to = -1;
      slew_shift_now = 13;
    endfunction

    // Log the outputs, and schedule what the commands do to local time
    task monitor();
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n === 1'b1) begin
          if ($isunknown(
                  {vif.cmd.set_time, vif.cmd.step, vif.cmd.slew, vif.cmd.incr}
              ) || $isunknown(
                  vif.evt_valid
              ) || $isunknown(
                  vif.evt_count
              ))
            gq_report::error($sformatf(
                             "unknown command, record or count strobe in cycle %0d", vif.cycle));
          if (vif.cmd.set_time || vif.cmd.step || vif.cmd.slew || vif.cmd.incr)
            cmd_log.push_back('{vif.cycle, vif.cmd});
          if (vif.evt_valid) evt_log.push_back('{vif.cycle, vif.evt_rec});
          if (vif.evt_count != '0) cnt_log.push_back('{vif.cycle, vif.evt_count});
          if (vif.cmd.incr === 1'b1) freq_sched[vif.cycle+EPOCH_LATENCY] = vif.cmd.incr_value;
          if (vif.cmd.step === 1'b1 && tod_drives) begin
            sched_epoch = sched_epoch + 1'b1;
            epoch_sched[vif.cycle+EPOCH_LATENCY] = sched_epoch;
            step_done_sched[vif.cycle+TOD_CMD_MAX-1] = sched_epoch;
          end
          if (vif.cmd.slew === 1'b1 && vif.cmd.step !== 1'b1 && tod_drives) begin
            slew_on_from = vif.cycle + TOD_CMD_MAX - 1 - 7;
            slew_on_to   = slew_on_from + (longint'(1) << slew_shift_now) - 1;
          end
        end
      end
    endtask

    // Drive local time, its epoch and the counter status
    task stand_in();
      forever begin
        @(negedge vif.clk);
        if (epoch_sched.size() > 0 && epoch_sched.exists(vif.cycle)) begin
          vif.epoch = epoch_sched[vif.cycle];
          epoch_sched.delete(vif.cycle);
        end
        if (freq_sched.size() > 0 && freq_sched.exists(vif.cycle)) begin
          vif.freq = freq_sched[vif.cycle];
          freq_sched.delete(vif.cycle);
        end
        vif.step_done = 1'b0;
        if (step_done_sched.size() > 0 && step_done_sched.exists(vif.cycle)) begin
          vif.step_done  = 1'b1;
          vif.step_epoch = step_done_sched[vif.cycle];
          step_done_sched.delete(vif.cycle);
        end
        vif.slew_active = vif.cycle >= slew_on_from && vif.cycle <= slew_on_to;
        vif.driving = tod_drives;
      end
    endtask

    // Readback
    function rb_t rb_now();
      rb_t r;
      logic [31:0] w[SERVO_STATES];
      for (int i = 0; i < SERVO_STATES; i++) w[i] = vif.state[32*i+:32];
      r.theta_plus = {w[1], w[0]};
      r.y = {w[3], w[2]};
      r.d = {w[5], w[4]};
      r.nu = {w[7], w[6]};
      r.p11 = {w[9], w[8]};
      r.p12 = {w[11], w[10]};
      r.p22 = {w[13], w[12]};
      r.flags = w[14];
      r.count = w[15];
      return r;
    endfunction

    // Scenario state
    string test_name;
    gq_servo_fmodel model;
    gq_servo_xmodel xmodel;
    gq_servo_plant plant;

    longint interval_q;
    longint link_q;
    longint asym_q;
    real noise_ns;
    real resid_max_ns;
    int outlier_per_mille;
    real outlier_min_ns;
    real outlier_max_ns;
    bit delays_on;
    int delay_every;
    int delay_gap;
    int sync_gap;
    bit strict;
    bit outliers_gated;
    int queued_allowance;
    longint t_sync;
    longint fup_q;
    longint t3_offset_q;

    // Slew sum as the unit issued it
    longint dut_sigma;

    // Statistics
    int unsigned n_syncs;
    int unsigned n_compared;
    int unsigned n_exact_differ;
    int unsigned n_slew_differ;
    int unsigned n_accept;
    int unsigned n_reject;
    int unsigned n_step;
    int unsigned n_forced;
    int unsigned n_discard;
    int unsigned n_outlier_injected;
    real worst_phase;
    real worst_freq;
    real worst_nu;
    real worst_d;
    real worst_cov;
    longint worst_latency;
    int unsigned truth_from;
    real truth_phase_worst;
    real truth_freq_worst;
    real truth_phase_sq;
    int unsigned truth_n;
    real last_true_phase;
    real last_true_y;
    real last_sync_phase;
    int unsigned n_step_cmds;

    // Start the comparison against the plant from Sync n
    function void truth_restart(int unsigned n);
      truth_from = n;
      truth_phase_worst = 0.0;
      truth_freq_worst = 0.0;
      truth_phase_sq = 0.0;
      truth_n = 0;
    endfunction

    // Helpers
    function longint q16(real ns);
      return longint'($floor(ns * 65536.0 + 0.5));
    endfunction

    function real urand();
      return real'($urandom) / 4294967296.0;
    endfunction

    task tick(int n);
      repeat (n) @(negedge vif.clk);
    endtask

    task wait_until(longint c, string what);
      if (vif.cycle > c)
        gq_report::error($sformatf("%s: cycle %0d already passed (now %0d)", what, c, vif.cycle));
      while (vif.cycle < c) @(negedge vif.clk);
    endtask

    task put_meas(gq_meas_t m, output longint a);
      @(negedge vif.clk);
      vif.meas_valid = 1'b1;
      vif.meas = m;
      a = vif.cycle;
      @(negedge vif.clk);
      vif.meas_valid = 1'b0;
      vif.meas = '0;
    endtask

    function void check_quiet(string where);
      while (cmd_log.size() > 0) begin
        gq_report::error($sformatf(
                         "%s: unexpected command in cycle %0d (step %0b slew %0b incr %0b set %0b)",
                         where,
                         cmd_log[0].cyc,
                         cmd_log[0].cmd.step,
                         cmd_log[0].cmd.slew,
                         cmd_log[0].cmd.incr,
                         cmd_log[0].cmd.set_time
                         ));
        void'(cmd_log.pop_front());
      end
      while (evt_log.size() > 0) begin
        gq_report::error($sformatf(
                         "%s: unexpected record kind %0d in cycle %0d",
                         where,
                         evt_log[0].rec.kind,
                         evt_log[0].cyc
                         ));
        void'(evt_log.pop_front());
      end
      while (cnt_log.size() > 0) begin
        gq_report::error(
            $sformatf(
            "%s: unexpected count 0x%0h in cycle %0d", where, cnt_log[0].count, cnt_log[0].cyc));
        void'(cnt_log.pop_front());
      end
    endfunction

    // Take the record and the count of cycle at
    task expect_record(longint at, gq_event_e kind, gq_meas_t m, int unsigned counter);
      gq_event_t want;
      logic [CNT_N-1:0] want_count;
      bit found;
      wait_until(at + 1, "record");
      want = '0;
      want.kind = kind;
      want.ts_valid = 1'b1;
      want.epoch = m.epoch;
      want.ts = m.local_ts;
      want_count = '0;
      want_count[counter] = 1'b1;
      found = 0;
      foreach (evt_log[i]) begin
        if (evt_log[i].cyc == at) begin
          gq_report::check(evt_log[i].rec == want, $sformatf(
                           "record in cycle %0d: got kind %0d epoch %0d ts %0h, want kind %0d epoch %0d ts %0h%s",
                           at,
                           evt_log[i].rec.kind,
                           evt_log[i].rec.epoch,
                           evt_log[i].rec.ts,
                           want.kind,
                           want.epoch,
                           want.ts,
                           (evt_log[i].rec.kind == kind) ? " (other fields differ)" : ""
                           ));
          evt_log.delete(i);
          found = 1;
          break;
        end
      end
      gq_report::check(found, $sformatf("no record of kind %0d in cycle %0d", kind, at));
      found = 0;
      foreach (cnt_log[i]) begin
        if (cnt_log[i].cyc == at) begin
          gq_report::check(
              cnt_log[i].count == want_count, $sformatf(
              "count in cycle %0d: got 0x%0h, want bit %0d", at, cnt_log[i].count, counter));
          cnt_log.delete(i);
          found = 1;
          break;
        end
      end
      gq_report::check(found, $sformatf("no count %0d in cycle %0d", counter, at));
    endtask

    // Both models take every measurement
    function void models_take(gq_meas_t m, output gq_servo_result_t r, output gq_servo_result_t rx);
      r  = model.take(m, sched_epoch);
      rx = xmodel.take(m, sched_epoch);
      gq_report::check(r.outcome == rx.outcome && r.step == rx.step, $sformatf(
                       "models disagree: float64 %s step %0b, exact %s step %0b",
                       r.outcome.name(),
                       r.step,
                       rx.outcome.name(),
                       rx.step
                       ));
    endfunction

    function void models_timeout();
      model.step_timeout();
      xmodel.step_timeout();
    endfunction

    // Readback against the exact model, every field bit for bit
    function void compare_exact(rb_t rb, string where, bit filter_too);
      bit ok;
      ok = rb.flags == xmodel.flags() && rb.count == xmodel.count;
      gq_report::check(rb.flags == xmodel.flags(), $sformatf(
                       "%s: flags 0x%06h, model 0x%06h", where, rb.flags, xmodel.flags()));
      gq_report::check(rb.count == xmodel.count, $sformatf(
                       "%s: sample count %0d, model %0d", where, rb.count, xmodel.count));
      if (filter_too) begin
        exact_field(rb.theta_plus, xmodel.rb_theta_plus, "theta+", where, ok);
        exact_field(rb.y, xmodel.y, "y", where, ok);
        exact_field(rb.d, wide_t'(xmodel.d), "D", where, ok);
        exact_field(rb.nu, xmodel.rb_nu, "nu", where, ok);
        exact_field(rb.p11, xmodel.p11, "P11", where, ok);
        exact_field(rb.p12, xmodel.p12, "P12", where, ok);
        exact_field(rb.p22, xmodel.p22, "P22", where, ok);
      end
      if (!ok) n_exact_differ++;
    endfunction

    function void exact_field(longint got, wide_t want, string name, string where, inout bit ok);
      gq_report::check(wide_t'(got) == want, $sformatf(
                       "%s: %s 0x%016h, exact model 0x%016h (%0d units apart)",
                       where,
                       name,
                       got,
                       64'(want),
                       wide_t'(got) - want
                       ));
      if (wide_t'(got) != want) ok = 0;
    endfunction

    // Phase and frequency against the float64 filter: the targets
    function void compare_float(rb_t rb, string where);
      real dphase;
      real dfreq;
      real dnu;
      real dd;
      n_compared++;
      dphase = abs_r(real'(rb.theta_plus) / TWO_32 - model.rb_theta_plus);
      dfreq = abs_r(real'(rb.y) / TWO_64 - model.y);
      dnu = abs_r(real'(rb.nu) / TWO_32 - model.rb_nu);
      dd = abs_r(real'(rb.d - model.d) / TWO_16);
      if (dphase > worst_phase) worst_phase = dphase;
      if (dfreq > worst_freq) worst_freq = dfreq;
      if (dnu > worst_nu) worst_nu = dnu;
      if (dd > worst_d) worst_d = dd;
      gq_report::check(dphase <= PHASE_TOL_NS, $sformatf(
                       "%s: phase %.6f ns, float64 filter %.6f ns",
                       where,
                       real'(rb.theta_plus) / TWO_32,
                       model.rb_theta_plus
                       ));
      gq_report::check(dfreq <= FREQ_TOL, $sformatf(
                       "%s: frequency %.6f ppb, float64 filter %.6f ppb",
                       where,
                       real'(rb.y) / TWO_64 * 1.0e9,
                       model.y * 1.0e9
                       ));
      gq_report::check(dnu <= PHASE_TOL_NS, $sformatf(
                       "%s: innovation %.6f ns, float64 filter %.6f ns",
                       where,
                       real'(rb.nu) / TWO_32,
                       model.rb_nu
                       ));
      gq_report::check(dd <= PHASE_TOL_NS, $sformatf(
                       "%s: path delay %.6f ns, float64 filter %.6f ns",
                       where,
                       real'(rb.d) / TWO_16,
                       real'(model.d) / TWO_16
                       ));
      cov_spread(real'(rb.p11) * pow2(-32), model.p11, 32);
      cov_spread(real'(rb.p12) * pow2(-56), model.p12, 56);
      cov_spread(real'(rb.p22) * pow2(-88), model.p22, 88);
    endfunction

    // Covariances differ from the float64 filter by the resolution of their formats; reported only
    function void cov_spread(real got, real want, int q);
      real rel;
      rel = abs_r(got - want) / (abs_r(want) + 16.0 * pow2(-q));
      if (rel > worst_cov) worst_cov = rel;
    endfunction

    function void compare_rb(rb_t rb, string where, bit filter_too);
      compare_exact(rb, where, filter_too);
      if (filter_too) compare_float(rb, where);
    endfunction

    // Commands against the control formulas applied to the readback
    function void check_control(cmd_entry_t e, rb_t rb, bit hold, string where);
      wide_t thr;
      longint c;
      gq_offset_t o;
      thr = wide_t'(model.prm.step_threshold) <<< 32;
      gq_report::check(
          e.cmd.incr_value == incr_of(rb.y), $sformatf(
          "%s: increment 0x%012h, from readback y 0x%012h", where, e.cmd.incr_value, incr_of(rb.y)
          ));
      if (hold) begin
        gq_report::check(e.cmd.slew && !e.cmd.step && e.cmd.slew_offset == '0, $sformatf(
                         "%s: step %0b slew %0d while the frequency is unknown, want a zero slew",
                         where,
                         e.cmd.step,
                         longint'(e.cmd.slew_offset)
                         ));
      end else if (e.cmd.step) begin
        gq_report::check(wide_t'(rb.theta_plus) > thr || wide_t'(rb.theta_plus) < -thr, $sformatf(
                         "%s: step with phase %.6f ns at threshold %0d ns",
                         where,
                         real'(rb.theta_plus) / TWO_32,
                         model.prm.step_threshold
                         ));
        o = step_of(-wide_t'(rb.theta_plus));
        gq_report::check(e.cmd.step_offset == o, $sformatf(
                         "%s: step offset %0h/%0d/%0h, from readback %0h/%0d/%0h",
                         where,
                         e.cmd.step_offset.sec,
                         e.cmd.step_offset.ns,
                         e.cmd.step_offset.frac,
                         o.sec,
                         o.ns,
                         o.frac
                         ));
      end else begin
        gq_report::check(wide_t'(rb.theta_plus) <= thr && wide_t'(rb.theta_plus) >= -thr, $sformatf(
                         "%s: slew with phase %.6f ns above threshold %0d ns",
                         where,
                         real'(rb.theta_plus) / TWO_32,
                         model.prm.step_threshold
                         ));
        c = slew_of(rb.theta_plus, model.prm.slew_limit_shift);
        gq_report::check(longint'(e.cmd.slew_offset) == c, $sformatf(
                         "%s: slew %0d, from readback %0d", where, longint'(e.cmd.slew_offset), c));
      end
    endfunction

    // Plant time at which a command from cycle x reaches the counter
    function longint apply_time(longint t_deliver, longint a, longint x);
      return t_deliver + longint'($floor(real'(x - a + TOD_CMD_MAX - 1) * CYCLE_NS * TWO_16));
    endfunction

    task apply_cmd(cmd_entry_t e, longint t_at);
      if (e.cmd.incr) plant.apply_incr(t_at, e.cmd.incr_value);
      if (e.cmd.slew) begin
        dut_sigma = dut_sigma + longint'(e.cmd.slew_offset);
        if (tod_drives) plant.apply_slew(t_at, longint'(e.cmd.slew_offset));
      end
      if (e.cmd.step) n_step_cmds++;
      if (e.cmd.step && tod_drives) plant.apply_step(t_at, e.cmd.step_offset);
    endtask

    // One Sync through the servo and the model
    task sync_exchange(gq_meas_t m, longint t_deliver, output gq_servo_result_t r);
      gq_servo_result_t rx;
      longint a;
      longint limit;
      cmd_entry_t e;
      bit found;
      rb_t rb2;
      rb_t rb3;
      rb_t rb_before;
      string where;

      check_quiet("before a Sync");
      n_syncs++;
      where = $sformatf("Sync %0d", n_syncs);
      rb_before = rb_now();
      models_take(m, r, rx);
      put_meas(m, a);
      limit = a + 2 + SERVO_UPDATE_MAX + queued_allowance;
      if (verbose)
        gq_report::info($sformatf(
                        "%s: model %s anchored %0b step %0b z %.3f ns nu %.3f ns theta+ %.3f ns y %.4f ppm",
                        where,
                        r.outcome.name(),
                        r.anchored,
                        r.step,
                        real'(r.z) / TWO_16,
                        r.nu,
                        r.theta_plus,
                        model.y * 1.0e6
                        ));

      case (r.outcome)
        RES_ACCEPT, RES_FORCED_STEP: begin
          found = 0;
          while (!found && vif.cycle <= limit + 1) begin
            if (cmd_log.size() > 0) begin
              e = cmd_log.pop_front();
              found = 1;
            end else begin
              @(negedge vif.clk);
            end
          end
          if (!found) begin
            gq_report::error($sformatf(
                             "%s (cycle %0d): no commands within %0d cycles, model %s",
                             where,
                             a,
                             limit - a,
                             r.outcome.name()
                             ));
            return;
          end
          if (e.cyc - a > worst_latency) worst_latency = e.cyc - a;
          if (strict)
            gq_report::check(e.cyc <= a + 2 + SERVO_UPDATE_MAX, $sformatf(
                             "%s: commands %0d cycles after arrival", where, e.cyc - a));
          gq_report::check(!e.cmd.set_time, $sformatf("%s: servo issued a set-time", where));
          if (r.outcome == RES_FORCED_STEP) begin
            n_forced++;
            gq_report::check(e.cmd.step && !e.cmd.slew && !e.cmd.incr, $sformatf(
                             "%s: forced step with step %0b slew %0b incr %0b",
                             where,
                             e.cmd.step,
                             e.cmd.slew,
                             e.cmd.incr
                             ));
            gq_report::check(e.cmd.step_offset == r.step_offset, $sformatf(
                             "%s: forced step offset %0h/%0d/%0h, want %0h/0/0",
                             where,
                             e.cmd.step_offset.sec,
                             e.cmd.step_offset.ns,
                             e.cmd.step_offset.frac,
                             r.step_offset.sec
                             ));
          end else begin
            n_accept++;
            gq_report::check(e.cmd.incr && (e.cmd.step != e.cmd.slew), $sformatf(
                             "%s: commands step %0b slew %0b incr %0b, model %s",
                             where,
                             e.cmd.step,
                             e.cmd.slew,
                             e.cmd.incr,
                             r.step ? "step" : "slew"
                             ));
            gq_report::check(e.cmd.step == rx.step, $sformatf(
                             "%s: %s, model %s (phase %.3f ns)",
                             where,
                             e.cmd.step ? "step" : "slew",
                             rx.step ? "step" : "slew",
                             rx.theta_plus
                             ));
            gq_report::check(
                e.cmd.incr_value == rx.incr &&
                             (rx.step ? e.cmd.step_offset == rx.step_offset :
                                        longint'(e.cmd.slew_offset) == rx.slew),
                $sformatf(
                "%s: commands incr 0x%012h step %0h/%0d/%0h slew %0d, exact model incr 0x%012h step %0h/%0d/%0h slew %0d",
                where,
                e.cmd.incr_value,
                e.cmd.step_offset.sec,
                e.cmd.step_offset.ns,
                e.cmd.step_offset.frac,
                longint'(e.cmd.slew_offset),
                rx.incr,
                rx.step_offset.sec,
                rx.step_offset.ns,
                rx.step_offset.frac,
                rx.slew
                ));
            if (e.cmd.slew && longint'(e.cmd.slew_offset) != r.slew) n_slew_differ++;
            if (rx.step) n_step++;
          end
          if (e.cmd.step) expect_record(e.cyc, EV_SERVO_STEP, m, CNT_SERVO_STEP);

          // Readback moves exactly 3 cycles after the commands
          wait_until(e.cyc + 2, "readback");
          rb2 = rb_now();
          wait_until(e.cyc + 3, "readback");
          rb3 = rb_now();
          gq_report::check(rb2.count == rb_before.count, $sformatf(
                           "%s: readback changed before the third cycle after the commands", where
                           ));
          compare_rb(rb3, where, r.outcome == RES_ACCEPT);
          if (r.outcome == RES_ACCEPT) check_control(e, rb3, rx.hold, where);
          apply_cmd(e, apply_time(t_deliver, a, e.cyc));
          if (r.outcome == RES_ACCEPT)
            xmodel.follow(rb3.theta_plus, rb3.y, rb3.d, rb3.p11, rb3.p12, rb3.p22, e.cmd.step,
                          longint'(e.cmd.slew_offset), dut_sigma);
        end

        RES_REJECT: begin
          n_reject++;
          found = 0;
          while (!found && vif.cycle <= limit + 1) begin
            if (evt_log.size() > 0) found = 1;
            else @(negedge vif.clk);
          end
          if (!found) begin
            gq_report::error(
                $sformatf("%s (cycle %0d): no outlier record within %0d cycles", where, a, limit - a
                ));
            return;
          end
          if (evt_log[0].cyc - a > worst_latency) worst_latency = evt_log[0].cyc - a;
          if (strict)
            gq_report::check(
                evt_log[0].cyc <= a + 2 + SERVO_UPDATE_MAX, $sformatf(
                "%s: outlier record %0d cycles after arrival", where, evt_log[0].cyc - a));
          expect_record(evt_log[0].cyc, EV_SERVO_OUTLIER, m, CNT_SERVO_OUTLIER);
          tick(8);
          check_quiet($sformatf("%s after its outlier record", where));
        end

        // Give a discarded measurement its update time, since nothing marks its end
        default: begin
          n_discard++;
          tick(SERVO_UPDATE_MAX + 2);
        end
      endcase
    endtask

    task delay_exchange(gq_meas_t m);
      gq_servo_result_t r;
      gq_servo_result_t rx;
      longint a;
      check_quiet("before a Delay");
      models_take(m, r, rx);
      put_meas(m, a);
    endtask

    // Wait until everything delivered has finished, then compare every readback field
    task settle_and_compare(string where);
      tick(SERVO_UPDATE_MAX + 16);
      check_quiet(where);
      compare_rb(rb_now(), where, xmodel.count > 0);
    endtask

    // Measurement builders on the plant
    function longint delay_noise();
      return (noise_ns > 0.0) ? q16(noise_ns * gauss()) : 0;
    endfunction

    task build_sync(bit outlier, output gq_meas_t m, output longint t_arr);
      longint resid;
      longint dly;
      longint f16;
      gq_ptp_ts_t t1;
      resid = q16(urand() * resid_max_ns);
      dly   = link_q + asym_q + resid + delay_noise();
      if (outlier) dly += q16(outlier_min_ns + urand() * (outlier_max_ns - outlier_min_ns));
      if (dly < 0) dly = 0;
      t_arr = t_sync + dly;
      m = '0;
      m.kind = MEAS_SYNC;
      m.local_ts = plant.local_ts(t_arr);
      m.epoch = plant.epoch;
      plant.master_ts(t_sync, t1, f16);
      m.remote_ts = t1;
      m.corr = 64'(f16 + resid);
    endtask

    task build_delay(output gq_meas_t m);
      longint resid;
      longint dly;
      longint t3;
      longint f4;
      gq_ptp_ts_t t4;
      t3 = t_sync + t3_offset_q;
      resid = q16(urand() * resid_max_ns);
      dly = link_q - asym_q + resid + delay_noise();
      if (dly < 0) dly = 0;
      m = '0;
      m.kind = MEAS_DELAY;
      m.local_ts = plant.local_ts(t3);
      m.epoch = plant.epoch;
      plant.master_ts(t3 + dly, t4, f4);
      m.remote_ts = t4;
      m.corr = 64'(-asym_q + resid - f4);
    endtask

    // One Sync interval in closed loop
    task period(bit outlier, bit with_delay, output gq_servo_result_t r);
      gq_meas_t m;
      longint t_arr;
      real phase;
      real y_true;
      if (tod_drives)
        gq_report::check(plant.epoch == sched_epoch, $sformatf(
                         "testbench: plant epoch %0d, bus epoch %0d", plant.epoch, sched_epoch));
      build_sync(outlier, m, t_arr);
      if (outlier) n_outlier_injected++;
      phase = plant.phase_ns(t_arr);
      y_true = plant.y_at(t_arr);
      last_sync_phase = phase;
      sync_exchange(m, t_arr + fup_q, r);
      if (outlier && outliers_gated)
        gq_report::check(r.outcome == RES_REJECT || r.outcome == RES_DISCARD, $sformatf(
                         "testbench: injected outlier of Sync %0d passed the model's gate", n_syncs
                         ));
      if (r.outcome == RES_ACCEPT) begin
        last_true_phase = phase;
        last_true_y = y_true / (1.0 + y_true);
        if (n_syncs >= truth_from) begin
          truth_n++;
          truth_phase_sq += phase * phase;
          if (abs_r(phase) > truth_phase_worst) truth_phase_worst = abs_r(phase);
          if (abs_r(model.y - last_true_y) > truth_freq_worst)
            truth_freq_worst = abs_r(model.y - last_true_y);
        end
      end
      if (with_delay) begin
        build_delay(m);
        delay_exchange(m);
        tick(delay_gap);
      end else begin
        tick(sync_gap);
      end
      t_sync += interval_q;
    endtask

    task run_periods(int n);
      gq_servo_result_t r;
      for (int k = 0; k < n; k++) begin
        period(outlier_per_mille > 0 && ($urandom % 1000) < outlier_per_mille,
               delays_on && (n_syncs % delay_every == 0), r);
        if (n_syncs % 512 == 0)
          gq_report::info($sformatf(
                          "%s: %0d Syncs, worst phase %.6f ns, worst frequency %.6f ppb",
                          test_name,
                          n_syncs,
                          worst_phase,
                          worst_freq * 1.0e9
                          ));
      end
    endtask

    // Bring-up
    function void set_interval(longint q);
      interval_q = q;
      fup_q = q / 20 < 100 * Q16_PER_US ? q / 20 : 100 * Q16_PER_US;
      t3_offset_q = q < Q16_PER_MS ? q - 500 * Q16_PER_NS : q / 2;
    endfunction

    function void default_cfg();
      vif.cfg = '0;
      vif.cfg.role = ROLE_SLAVE;
      vif.cfg.drive_en = 1'b1;
      vif.cfg.servo_en = 1'b1;
      vif.cfg.lane_time = 20'hA3D7;
      vif.cfg.age_limit = 8'd100;
      vif.cfg.age_tick = 32'd600_000;
      vif.cfg.load_period = 32'd1024;
      vif.cfg.slew_shift = 5'd13;
      vif.cfg.servo_param = SERVO_PARAM_RESET;
    endfunction

    function void set_param(int i, logic [31:0] v);
      vif.cfg.servo_param[32*i+:32] = v;
    endfunction

    function void reset_stats();
      n_syncs = 0;
      n_compared = 0;
      n_exact_differ = 0;
      n_slew_differ = 0;
      n_accept = 0;
      n_reject = 0;
      n_step = 0;
      n_forced = 0;
      n_discard = 0;
      n_outlier_injected = 0;
      n_step_cmds = 0;
      worst_phase = 0.0;
      worst_freq = 0.0;
      worst_nu = 0.0;
      worst_d = 0.0;
      worst_cov = 0.0;
      worst_latency = 0;
      truth_from = 0;
      truth_phase_worst = 0.0;
      truth_freq_worst = 0.0;
      truth_phase_sq = 0.0;
      truth_n = 0;
    endfunction

    // Reset the unit and start the model, plant and stand-in from the same epoch
    task bring_up(logic [EPOCH_W-1:0] epoch, real phase0, real y0, real ramp);
      @(negedge vif.clk);
      vif.rst_n = 1'b0;
      vif.meas_valid = 1'b0;
      vif.meas = '0;
      epoch_sched.delete();
      freq_sched.delete();
      step_done_sched.delete();
      slew_on_from = -1;
      slew_on_to = -1;
      sched_epoch = epoch;
      vif.epoch = epoch;
      vif.valid = 1'b1;
      vif.freq = NOMINAL_INCR;
      vif.tod = '{sec: 48'd1_700_000_000, ns: 30'd0, frac: 40'd0};
      vif.handover_err = 1'b0;
      vif.echo_mismatch = 1'b0;
      vif.time_lost = 1'b0;
      vif.step_epoch = epoch;
      slew_shift_now = vif.cfg.slew_shift > 24 ? 24 : int'(vif.cfg.slew_shift);
      tick(8);
      cmd_log.delete();
      evt_log.delete();
      cnt_log.delete();

      model = new();
      model.prm = param_from_cfg(vif.cfg);
      xmodel = new();
      xmodel.prm = model.prm;
      plant = new(64'd1_700_000_000 + longint'($urandom % 1000));
      plant.epoch = epoch;
      plant.y0 = y0;
      plant.ramp = ramp;
      plant.slew_shift = slew_shift_now;
      plant.t_anchor = Q16_PER_MS;
      plant.phi_ns = phase0;
      plant.normalize();
      t_sync = 2 * Q16_PER_MS;
      dut_sigma = 0;

      // First active cycle
      @(negedge vif.clk);
      vif.rst_n = 1'b1;
      model.reset(epoch);
      xmodel.reset(epoch);
      tick(4);
      gq_report::check(vif.state == '0, "readback not zero before the first measurement");
    endtask

    // The unit left its inactive state: model and slew sums from reset values
    function void restart_model();
      model.reset(sched_epoch);
      xmodel.reset(sched_epoch);
      dut_sigma = 0;
    endfunction

    // Remove log entries from before cycle c
    function void drop_before(longint c);
      cmd_log = cmd_log.find with (item.cyc >= c);
      evt_log = evt_log.find with (item.cyc >= c);
      cnt_log = cnt_log.find with (item.cyc >= c);
    endfunction

    // Check that the unit took the measurement
    function void follow_lost_measurement(string what);
      gq_report::check(!(vif.state == '0 && xmodel.flags() != 0), $sformatf(
                       "%s was lost by the unit", what));
    endfunction

    // Software set-time on the stand-in: a new epoch that the servo did not ask for
    task soft_set_time(real phase);
      plant.apply_set_time(plant.t_anchor + 1, phase);
      sched_epoch = sched_epoch + 1'b1;
      epoch_sched[vif.cycle+4] = sched_epoch;
      tick(8);
    endtask

    function void default_scenario();
      set_interval(62_500 * Q16_PER_US);
      link_q = q16(250.0 + 500.0 * urand());
      asym_q = 0;
      noise_ns = 0.0;
      resid_max_ns = 0.0;
      outlier_per_mille = 0;
      outlier_min_ns = 200.0;
      outlier_max_ns = 50_000.0;
      delays_on = 1;
      delay_every = 1;
      delay_gap = STRICT_GAP;
      sync_gap = 16;
      strict = 1;
      outliers_gated = 1;
      queued_allowance = 0;
    endfunction

    // Final report of one test
    function void report_worst();
      gq_report::info($sformatf(
                      "%s: %0d Syncs (%0d accepted, %0d rejected, %0d steps, %0d forced, %0d discarded), %0d compared, %0d updates not bit-exact, %0d slews of the float64 filter one unit apart",
                      test_name,
                      n_syncs,
                      n_accept,
                      n_reject,
                      n_step,
                      n_forced,
                      n_discard,
                      n_compared,
                      n_exact_differ,
                      n_slew_differ
                      ));
      $display(
          "WORST %s phase %.6f ns frequency %.6f ppb innovation %.6f ns path delay %.6f ns covariance %.3e relative, update %0d cycles",
          test_name, worst_phase, worst_freq * 1.0e9, worst_nu, worst_d, worst_cov, worst_latency);
      if (truth_n > 0)
        gq_report::info($sformatf(
                        "%s: against the plant over %0d Syncs, phase worst %.4f ns rms %.4f ns, frequency worst %.6f ppb",
                        test_name,
                        truth_n,
                        truth_phase_worst,
                        $sqrt(
                            truth_phase_sq / real'(truth_n)
                        ),
                        truth_freq_worst * 1.0e9
                        ));
    endfunction

    // Tests

    // Constant frequency offset or ramp, closed loop over 4096 updates
    task test_frequency(real y0, real ramp, longint interval, real noise, real phase_tol,
                        real freq_tol, int n);
      int unsigned interval_us;
      default_scenario();
      set_interval(interval);
      if ($value$plusargs("INTERVAL_US=%d", interval_us)) set_interval(interval_us * Q16_PER_US);
      noise_ns = noise;
      resid_max_ns = 40.0;
      asym_q = q16(-20.0 + 40.0 * urand());
      vif.cfg.delay_asym = 64'(asym_q);
      delay_every = 4;
      bring_up(4'($urandom), -300.0 + 600.0 * urand(), y0, ramp);
      truth_from = n / 2;
      run_periods(n);
      gq_report::check(n_compared > n / 2, $sformatf(
                       "only %0d of %0d Syncs were accepted", n_compared, n));
      gq_report::check(
          truth_n > 0 && truth_phase_worst <= phase_tol, $sformatf(
          "phase against the plant %.4f ns, bound %.4f ns", truth_phase_worst, phase_tol));
      gq_report::check(truth_n > 0 && truth_freq_worst <= freq_tol, $sformatf(
                       "frequency against the plant %.6f ppb, bound %.6f ppb",
                       truth_freq_worst * 1.0e9,
                       freq_tol * 1.0e9
                       ));
    endtask

    // Outliers in the Sync path must be gated, counted and recorded
    task test_outlier();
      default_scenario();
      set_interval(Q16_PER_MS);
      noise_ns = 0.3;
      resid_max_ns = 20.0;
      outlier_per_mille = 20;
      outlier_min_ns = 100.0;
      outlier_max_ns = 20_000.0;
      delay_every = 4;
      bring_up(4'($urandom), 150.0, 23.0e-6, 0.0);
      run_periods(32);
      run_periods(4064);
      gq_report::check(n_outlier_injected > 40, $sformatf(
                       "only %0d outliers injected", n_outlier_injected));
      gq_report::check(n_reject >= n_outlier_injected, $sformatf(
                       "%0d rejected, %0d injected", n_reject, n_outlier_injected));
    endtask

    // Directed Delay and Sync with an exact offset z: h = D, so Dn = D. With same_time the Sync
    // repeats the previous directed t2, so its interval is zero.
    gq_ts_t directed_t2;
    gq_ptp_ts_t directed_t1;

    task directed_pair(longint z, bit same_time, bit anchor, output gq_servo_result_t r);
      gq_meas_t md;
      gq_meas_t ms;
      longint   dms;
      longint   dsm;
      longint   f16;
      if (!same_time) begin
        plant.master_ts(plant.t_anchor + Q16_PER_US, directed_t1, f16);
        directed_t2 = '{sec: directed_t1.sec, ns: 30'(directed_t1.ns), frac: 32'($urandom)};
      end
      dms = xmodel.d + z;
      dsm = xmodel.d - z;

      // Delay: DSM = -t3.f16 - corr
      md = '0;
      md.kind = MEAS_DELAY;
      md.epoch = sched_epoch;
      md.local_ts = directed_t2;
      md.remote_ts = directed_t1;
      md.corr = 64'(-dsm - longint'(directed_t2.frac[31:16]));
      delay_exchange(md);
      tick(STRICT_GAP);

      // Sync: d_ms = t2.f16 - corr - delayAsymmetry
      ms = '0;
      ms.kind = MEAS_SYNC;
      ms.epoch = sched_epoch;
      ms.local_ts = directed_t2;
      ms.local_ts.frac[15:0] = 16'($urandom);
      ms.remote_ts = directed_t1;
      ms.corr = 64'(longint'(ms.local_ts.frac[31:16]) - dms - asym_q);
      sync_exchange(ms, plant.t_anchor + 2 * Q16_PER_US, r);
      gq_report::check(r.anchored == anchor && (r.outcome == RES_REJECT || r.z == z), $sformatf(
                       "testbench: directed sample anchored %0b with z %0d, want %0b, %0d",
                       r.anchored,
                       r.z,
                       anchor,
                       z
                       ));
      tick(64);
    endtask

    // The gate at its boundary: after an anchor at zero phase and with a zero interval,
    // nu2 = z^2 and G = GATE x (P0_PHASE + R) x 2^20 = 2^44 exactly
    task test_gate_boundary();
      gq_servo_result_t r;
      longint zb;
      longint cases[6];
      default_scenario();
      set_interval(Q16_PER_MS);
      set_param(0, 32'd256);
      set_param(6, 32'(32'd1 << 20) - 32'd256);
      set_param(3, 32'd16);
      bring_up(4'($urandom), 50.0, -3.0e-6, 0.0);
      run_periods(48);
      zb = longint'(1) << 22;
      cases = '{zb, -zb, zb + 1, -zb - 1, zb - 1, 1 - zb};
      foreach (cases[i]) begin
        soft_set_time(plant.phase_ns(t_sync));
        directed_pair(0, 0, 1, r);
        gq_report::check(r.outcome == RES_ACCEPT && !r.step && r.slew == 0,
                         "anchor at zero phase did not slew by zero");
        directed_pair(cases[i], 1, 0, r);
        gq_report::check(r.outcome == ((cases[i] > zb || cases[i] < -zb) ? RES_REJECT : RES_ACCEPT),
                         $sformatf(
                         "z = %0d at a gate of %0d: model %s", cases[i], zb, r.outcome.name()));
        gq_report::info($sformatf(
                        "gate: z = %0d units of 2^-16 ns, nu2 - G = %0d, %s",
                        cases[i],
                        cases[i] * cases[i] - zb * zb,
                        r.outcome.name()
                        ));
        settle_and_compare($sformatf("after the gate sample z = %0d", cases[i]));
        soft_set_time(0.0);
        run_periods(24);
      end
      truth_restart(n_syncs + 1);
      run_periods(32);
      gq_report::check(truth_n > 0 && truth_phase_worst < RECOVERED_NS, $sformatf(
                       "phase against the plant %.4f ns after the gate cases", truth_phase_worst));
    endtask

    // The slew threshold crossed in both directions, exactly at the boundary
    task test_step_threshold();
      gq_servo_result_t r;
      longint thr;
      longint z;
      gq_offset_t want;
      cmd_entry_t dummy;
      default_scenario();
      set_interval(Q16_PER_MS);
      resid_max_ns = 10.0;

      // Start 10 us off: the anchor after the first frequency estimate steps
      bring_up(4'($urandom), 10_000.0, 5.0e-6, 0.0);
      run_periods(4);
      gq_report::check(n_step == 1, $sformatf("%0d steps from 10 us off, want 1", n_step));
      gq_report::check(abs_r(plant.phase_ns(t_sync)) < 2.0, $sformatf(
                       "phase %.3f ns after the step from 10 us", plant.phase_ns(t_sync)));
      run_periods(61);

      for (int pass = 0; pass < 2; pass++) begin
        if (pass == 1) begin
          // Any threshold above the slew limit clamps the slew
          set_param(4, 32'd5000);
          model.prm  = param_from_cfg(vif.cfg);
          xmodel.prm = model.prm;
        end
        thr = model.prm.step_threshold;
        for (int side = 0; side < 2; side++) begin
          for (int above = 0; above < 2; above++) begin
            z = thr * Q16_PER_NS + above;
            if (side == 1) z = -z;
            soft_set_time(plant.phase_ns(t_sync));
            directed_pair(z, 0, 1, r);
            if (above == 1) begin
              want = step_of(-(wide_t'(z) <<< 16));
              gq_report::check(r.step && r.step_offset == want, $sformatf(
                               "threshold %0d ns, z %0d: model step %0b", thr, z, r.step));
              gq_report::info(
                  $sformatf("z = %0d units stepped by %0h/%0d/%0h", z, want.sec, want.ns, want.frac
                  ));
            end else begin
              gq_report::check(
                  !r.step && r.slew == slew_of(longint'(z) <<< 16, model.prm.slew_limit_shift),
                  $sformatf(
                  "threshold %0d ns, z %0d: model step %0b slew %0d", thr, z, r.step, r.slew));
            end
            settle_and_compare($sformatf("after the directed sample z = %0d", z));
            run_periods(1);
            soft_set_time(0.0);
            run_periods(24);
          end
        end
      end

      // Closed loop converges after all of it
      truth_restart(n_syncs + 1);
      run_periods(64);
      gq_report::check(
          truth_n > 0 && truth_phase_worst < RECOVERED_NS, $sformatf(
          "phase against the plant %.4f ns after the threshold cases", truth_phase_worst));
    endtask

    // Forced step, epochs, stale measurements and the step timeout
    task test_epoch();
      gq_servo_result_t r;
      gq_meas_t stale_sync;
      gq_meas_t stale_delay;
      gq_meas_t m;
      longint t_arr;
      longint x;
      rb_t rb;
      default_scenario();
      set_interval(Q16_PER_MS);
      resid_max_ns = 10.0;

      // 3.5 s ahead: forced step of -3 s, then an ordinary step
      bring_up(4'($urandom), 3.5e9, -7.0e-6, 0.0);
      run_periods(6);
      gq_report::check(n_forced == 1, $sformatf("%0d forced steps from 3.5 s, want 1", n_forced));
      gq_report::check(n_step >= 1, "no ordinary step after the forced step");
      run_periods(58);
      gq_report::check(abs_r(plant.phase_ns(t_sync)) < RECOVERED_NS, $sformatf(
                       "phase %.4f ns after recovering from 3.5 s", plant.phase_ns(t_sync)));

      // Software set-time re-anchors the filter, and the anchor steps
      soft_set_time(-2500.0);
      build_sync(0, m, t_arr);
      build_delay(stale_delay);
      stale_sync = m;
      sync_exchange(m, t_arr + fup_q, r);
      gq_report::check(r.anchored && r.step, "set-time to -2.5 us did not re-anchor with a step");
      rb = rb_now();
      gq_report::check(
          rb.flags[4] && !rb.flags[3] && !rb.flags[2], $sformatf(
          "after a step: flags 0x%06h, want EXPECT and no T2valid or DSMvalid", rb.flags));

      // A Delay and a Sync of the old epoch follow the step at once
      stale_sync.local_ts.ns = stale_sync.local_ts.ns ^ 30'h100;
      stale_delay.epoch = m.epoch;
      delay_exchange(stale_delay);
      sync_exchange(stale_sync, t_arr + fup_q, r);
      gq_report::check(r.outcome == RES_DISCARD, "model kept a Sync of the old epoch");
      settle_and_compare("after the stale measurements");
      t_sync += interval_q;
      run_periods(32);

      // Step timeout: the counter does not drive, so the epoch never moves
      tod_drives = 0;
      soft_set_time(3000.0);
      build_sync(0, m, t_arr);
      sync_exchange(m, t_arr + fup_q, r);
      t_sync += interval_q;
      gq_report::check(r.anchored && r.step, "set-time to 3 us did not re-anchor with a step");
      tick(SERVO_STEP_WAIT - 32);
      rb = rb_now();
      gq_report::check(rb.flags[4] && rb.flags[0], $sformatf(
                       "step wait: flags 0x%06h before the timeout", rb.flags));
      tick(64);
      models_timeout();
      settle_and_compare("after the step timeout");

      // Measurements that wait for a step are held until the timeout
      build_sync(0, m, t_arr);
      sync_exchange(m, t_arr + fup_q, r);
      gq_report::check(r.anchored && r.step, "anchor after the timeout did not step");
      x = vif.cycle - 3;
      models_timeout();
      build_delay(m);
      delay_exchange(m);
      t_sync += interval_q;
      tick(4);
      build_sync(0, m, t_arr);
      queued_allowance = SERVO_STEP_WAIT;
      strict = 0;
      sync_exchange(m, t_arr + fup_q, r);
      t_sync += interval_q;
      gq_report::check(r.outcome == RES_ACCEPT && r.anchored,
                       "held Sync did not anchor after the timeout");
      gq_report::check(vif.cycle - 3 > x + SERVO_STEP_WAIT, $sformatf(
                       "held Sync issued commands %0d cycles after the step, before the timeout",
                       vif.cycle - 3 - x
                       ));
      queued_allowance = 0;
      strict = 1;
      models_timeout();
      settle_and_compare("after the held Sync");

      // Drive again and let the loop recover
      tod_drives = 1;
      soft_set_time(200.0);
      run_periods(48);

      // A Delay with seconds two apart drops the stored difference
      build_delay(m);
      m.remote_ts.sec = m.remote_ts.sec + 48'd2;
      delay_exchange(m);
      settle_and_compare("after a Delay two seconds apart");
      rb = rb_now();
      gq_report::check(!xmodel.dsm_valid && rb.flags[2] == 1'b0,
                       "a Delay two seconds apart left DSMvalid set");
      run_periods(8);

      // Local time 2.5 s behind: a forced step forward
      soft_set_time(-2.5e9);
      run_periods(1);
      gq_report::check(n_forced == 2, $sformatf("%0d forced steps, want 2", n_forced));
      run_periods(47);

      // No Sync for 70 s: the interval saturates at 2^52
      t_sync += 70_000 * Q16_PER_MS;
      run_periods(1);
      truth_restart(n_syncs + 40);
      run_periods(80);
      gq_report::check(truth_n > 0 && truth_phase_worst < RECOVERED_NS, $sformatf(
                       "phase against the plant %.4f ns at the end", truth_phase_worst));
    endtask

    // Every measurement from idle, outcomes of every kind, strict bound
    task test_update_time();
      default_scenario();
      set_interval(Q16_PER_MS);
      noise_ns = 0.5;
      resid_max_ns = 30.0;
      outlier_per_mille = 30;
      bring_up(4'($urandom), 20_000.0, -61.0e-6, 0.0);
      for (int k = 0; k < 8; k++) begin
        run_periods(64);
        soft_set_time(k[0] ? 2.5e9 : -1500.0 * real'(k));
      end
      gq_report::check(
          n_forced > 0 && n_step > 4 && n_reject > 4, $sformatf(
          "outcome mix: %0d forced, %0d steps, %0d rejected", n_forced, n_step, n_reject));
      gq_report::check(worst_latency <= 2 + SERVO_UPDATE_MAX, $sformatf(
                       "worst update %0d cycles", worst_latency));
    endtask

    // Measurements beyond the queue are dropped and counted in their arrival cycle
    task test_queue_overflow();
      gq_meas_t burst[$];
      gq_meas_t m;
      gq_servo_result_t r;
      gq_servo_result_t rx;
      longint t_arr;
      longint arrive[$];
      longint first_cmd;
      int n;
      int drops_seen;
      cmd_entry_t e;
      bit found;
      longint t_last;
      default_scenario();
      set_interval(Q16_PER_MS);
      resid_max_ns = 10.0;
      bring_up(4'($urandom), 80.0, 12.0e-6, 0.0);
      run_periods(64);

      for (int b = 0; b < 12; b++) begin
        n = 5 + b % 8;
        burst.delete();
        arrive.delete();

        // Syncs of consecutive intervals with Delays between, all captured before any command
        for (int i = 0; i < n; i++) begin
          if (i % 2 == 0 || b % 3 == 0) begin
            if (i > 0) t_sync += interval_q;
            build_sync(0, m, t_arr);
            t_last = t_arr;
          end else begin
            build_delay(m);
          end
          burst.push_back(m);
        end
        t_sync += interval_q;
        check_quiet("before a burst");
        @(negedge vif.clk);
        for (int i = 0; i < n; i++) begin
          vif.meas_valid = 1'b1;
          vif.meas = burst[i];
          arrive.push_back(vif.cycle);
          @(negedge vif.clk);
        end
        vif.meas_valid = 1'b0;
        vif.meas = '0;

        // Five fit: one starts, four wait; the rest are dropped
        first_cmd = -1;
        for (int i = 0; i < n && i < 5; i++) begin
          rb_t rb;
          models_take(burst[i], r, rx);
          if (rx.outcome == RES_ACCEPT || rx.outcome == RES_FORCED_STEP) begin
            found = 0;
            while (!found && vif.cycle <= arrive[i] + 6 * (SERVO_UPDATE_MAX + 2)) begin
              if (cmd_log.size() > 0) begin
                e = cmd_log.pop_front();
                found = 1;
              end else @(negedge vif.clk);
            end
            if (!found) begin
              gq_report::error($sformatf("burst %0d: no commands for measurement %0d", b, i));
              break;
            end
            if (first_cmd < 0) first_cmd = e.cyc;
            gq_report::check(e.cmd.step == rx.step && e.cmd.incr == (rx.outcome == RES_ACCEPT),
                             $sformatf(
                             "burst %0d measurement %0d: step %0b incr %0b, model %s step %0b",
                             b,
                             i,
                             e.cmd.step,
                             e.cmd.incr,
                             rx.outcome.name(),
                             rx.step
                             ));
            if (e.cmd.step) expect_record(e.cyc, EV_SERVO_STEP, burst[i], CNT_SERVO_STEP);
            wait_until(e.cyc + 3, "burst readback");
            rb = rb_now();
            compare_rb(rb, $sformatf("burst %0d measurement %0d", b, i), rx.outcome == RES_ACCEPT);
            apply_cmd(e, t_last + fup_q + longint'(real'(e.cyc - arrive[0]) * CYCLE_NS * TWO_16));
            if (rx.outcome == RES_ACCEPT)
              xmodel.follow(rb.theta_plus, rb.y, rb.d, rb.p11, rb.p12, rb.p22, e.cmd.step,
                            longint'(e.cmd.slew_offset), dut_sigma);
          end else if (rx.outcome == RES_REJECT) begin
            gq_report::error($sformatf("testbench: burst %0d measurement %0d rejected", b, i));
          end
        end
        gq_report::check(first_cmd < 0 || first_cmd >= arrive[n-1], $sformatf(
                         "burst %0d: first commands in cycle %0d, before the last arrival %0d",
                         b,
                         first_cmd,
                         arrive[n-1]
                         ));

        // Drop counts, one in each arrival cycle from the sixth on
        drops_seen = 0;
        foreach (cnt_log[j]) begin
          if (cnt_log[j].count == (CNT_N'(1) << CNT_SERVO_MEAS_DROP)) begin
            gq_report::check(5 + drops_seen < n && cnt_log[j].cyc == arrive[5+drops_seen],
                             $sformatf(
                             "burst %0d: drop %0d counted in cycle %0d, arrivals %0d to %0d",
                             b,
                             drops_seen,
                             cnt_log[j].cyc,
                             arrive[0],
                             arrive[n-1]
                             ));
            drops_seen++;
          end
        end
        cnt_log = cnt_log.find with (item.count != (CNT_N'(1) << CNT_SERVO_MEAS_DROP));
        gq_report::check(
            drops_seen == (n > 5 ? n - 5 : 0), $sformatf(
            "burst %0d of %0d: %0d drops counted, want %0d", b, n, drops_seen, n > 5 ? n - 5 : 0));
        settle_and_compare($sformatf("after burst %0d", b));
        run_periods(48);
      end
    endtask

    // Locked with a narrow gate, then the parent time jumps
    task test_lockout();
      gq_servo_result_t r;
      rb_t rb;
      int unsigned rejects;
      int unsigned limit;
      real jump[2] = '{5000.0, -600.0};
      default_scenario();
      set_interval(Q16_PER_MS);
      noise_ns = 0.1;
      set_param(3, 32'h40);
      bring_up(4'($urandom), 300.0, 4.0e-6, 0.0);
      limit = model.prm.reject_limit;
      run_periods(256);
      gq_report::check(n_reject == 0, $sformatf("%0d rejections while locking", n_reject));

      foreach (jump[j]) begin
        plant.master_jump(t_sync - Q16_PER_US, jump[j]);
        rejects = 0;
        for (int k = 0; k < 64; k++) begin
          period(0, 1, r);
          if (r.outcome == RES_REJECT) rejects++;
          else break;
        end
        gq_report::check(
            rejects == limit, $sformatf(
            "jump %.0f ns: %0d rejected in a row, REJECT_LIMIT %0d", jump[j], rejects, limit));
        gq_report::check(r.outcome == RES_ACCEPT && r.anchored, $sformatf(
                         "jump %.0f ns: sample after the rejections is %s, anchored %0b",
                         jump[j],
                         r.outcome.name(),
                         r.anchored
                         ));
        if (abs_r(jump[j]) > real'(model.prm.step_threshold))
          gq_report::check(r.step && abs_r(offset_ns(r.step_offset) - jump[j]) < 1.0, $sformatf(
                           "jump %.0f ns: recovered by step %0b of %.3f ns",
                           jump[j],
                           r.step,
                           offset_ns(
                               r.step_offset
                           )
                           ));
        else
          gq_report::check(
              !r.step && abs_r(real'(r.slew) / TWO_16 - jump[j]) < 1.0, $sformatf(
              "jump %.0f ns: recovered by slew of %.3f ns", jump[j], real'(r.slew) / TWO_16));
        truth_restart(n_syncs + 128);
        run_periods(256);
        gq_report::check(truth_n > 0 && truth_phase_worst < RECOVERED_NS, $sformatf(
                         "jump %.0f ns: phase %.4f ns after recovery", jump[j], truth_phase_worst));
      end

      // REJECT_LIMIT 0 never restarts, and REJ saturates at 255
      set_param(5, 32'h0004);
      model.prm  = param_from_cfg(vif.cfg);
      xmodel.prm = model.prm;
      plant.master_jump(t_sync - Q16_PER_US, 3000.0);
      rejects = 0;
      for (int k = 0; k < 260; k++) begin
        period(0, k % 16 == 0, r);
        if (r.outcome == RES_REJECT) rejects++;
      end
      gq_report::check(rejects == 260, $sformatf("REJECT_LIMIT 0: %0d of 260 rejected", rejects));
      rb = rb_now();
      gq_report::check(rb.flags[23:16] == 8'd255, $sformatf(
                       "REJ reads %0d after 260 rejections", rb.flags[23:16]));

      // The limit is read when it is used: the next rejection restarts the filter
      set_param(5, 32'h0804);
      model.prm  = param_from_cfg(vif.cfg);
      xmodel.prm = model.prm;
      period(0, 1, r);
      gq_report::check(r.outcome == RES_REJECT && r.lockout,
                       "REJECT_LIMIT 8 with REJ at 255 did not restart the filter");
      period(0, 1, r);
      gq_report::check(r.outcome == RES_ACCEPT && r.anchored && r.step,
                       "sample after the restart did not anchor with a step");
      truth_restart(n_syncs + 128);
      run_periods(256);
      gq_report::check(truth_n > 0 && truth_phase_worst < RECOVERED_NS, $sformatf(
                       "phase %.4f ns after the restart", truth_phase_worst));
    endtask

    // Delay exchanges only for acquisition, then many Syncs while the servo slews 400 ns away
    task test_many_syncs();
      gq_servo_result_t r;
      gq_meas_t m;
      rb_t rb;
      real d_worst;
      default_scenario();
      set_interval(20 * Q16_PER_US);
      link_q = 100 * Q16_PER_NS;
      delay_gap = 64;
      strict = 0;
      queued_allowance = 64;
      bring_up(4'($urandom), 400.0, 0.0, 0.0);
      build_delay(m);
      delay_exchange(m);
      t_sync += interval_q;
      tick(64);
      d_worst = 0.0;
      truth_from = 16;
      for (int k = 0; k < 1024; k++) begin
        period(0, 0, r);

        // Follow the first frequency estimate with the one Delay exchange that the restart needs
        if (r.hold && !r.anchored) begin
          build_delay(m);
          delay_exchange(m);
          t_sync += interval_q;
          tick(64);
        end
        if (r.outcome == RES_ACCEPT) begin
          rb = rb_now();
          if (abs_r(real'(rb.d) / TWO_16 - 100.0) > d_worst)
            d_worst = abs_r(real'(rb.d) / TWO_16 - 100.0);
        end
      end
      gq_report::info($sformatf(
                      "path delay within %.6f ns of 100 ns over %0d Syncs", d_worst, n_syncs));
      gq_report::check(d_worst <= 0.01, $sformatf(
                       "path delay pulled %.4f ns away from 100 ns", d_worst));
      gq_report::check(truth_n > 0 && truth_phase_worst <= 0.01, $sformatf(
                       "phase against the plant %.4f ns", truth_phase_worst));
    endtask

    // +10 ppm at a 62.5 ms interval: the frequency settles at the true offset
    task test_long_interval();
      test_frequency(10.0e-6, 0.0, 62_500 * Q16_PER_US, 0.0, 0.05, 0.01e-9, 4096);
      gq_report::info(
          $sformatf("final frequency %.6f ppm, true %.6f ppm", model.y * 1.0e6, last_true_y * 1.0e6
          ));
    endtask

    // Inactive servo, reset and re-enable in mid-traffic
    task test_inactive();
      gq_servo_result_t r;
      gq_servo_result_t rx;
      gq_meas_t m;
      longint t_arr;
      longint a;
      default_scenario();
      set_interval(Q16_PER_MS);
      vif.cfg.servo_en = 1'b0;
      bring_up(4'($urandom), 120.0, 3.0e-6, 0.0);

      // Disabled: nothing is issued and the readback stays zero
      for (int k = 0; k < 8; k++) begin
        build_delay(m);
        put_meas(m, a);
        build_sync(0, m, t_arr);
        put_meas(m, a);
        tick(SERVO_UPDATE_MAX + 8);
        t_sync += interval_q;
      end
      check_quiet("servo disabled");
      gq_report::check(vif.state == '0, "readback not zero while disabled");

      // Enable: the measurement in the first active cycle counts
      @(negedge vif.clk);
      vif.cfg.servo_en = 1'b1;
      restart_model();
      build_delay(m);
      vif.meas_valid = 1'b1;
      vif.meas = m;
      models_take(m, r, rx);
      @(negedge vif.clk);
      vif.meas_valid = 1'b0;
      settle_and_compare("Delay in the first cycle of the enable");
      follow_lost_measurement("Delay in the first cycle of the enable");
      t_sync += interval_q;
      run_periods(48);
      gq_report::check(xmodel.count > 40, "servo did not run after the enable");

      // Role change in mid-update: nothing from the cycle it acts
      build_sync(0, m, t_arr);
      put_meas(m, a);
      tick(2);
      vif.cfg.role = ROLE_MASTER;
      a = vif.cycle;
      tick(4);
      gq_report::check(vif.state == '0, "readback not zero in master role");
      tick(SERVO_UPDATE_MAX + 8);
      drop_before(a);
      check_quiet("master role");
      vif.cfg.role = ROLE_SLAVE;
      restart_model();
      t_sync += interval_q;
      run_periods(48);

      // Disable in mid-update
      build_sync(0, m, t_arr);
      put_meas(m, a);
      tick(2);
      vif.cfg.servo_en = 1'b0;
      a = vif.cycle;
      tick(4);
      gq_report::check(vif.state == '0, "readback not zero after the disable");
      tick(SERVO_UPDATE_MAX + 8);
      drop_before(a);
      check_quiet("disabled in mid-update");
      vif.cfg.servo_en = 1'b1;
      restart_model();
      t_sync += interval_q;
      run_periods(48);

      // Reset in mid-update, then a Delay in the first cycle after it
      build_sync(0, m, t_arr);
      put_meas(m, a);
      tick(2);
      vif.rst_n = 1'b0;
      tick(6);
      cmd_log.delete();
      evt_log.delete();
      cnt_log.delete();
      t_sync += interval_q;
      build_delay(m);
      vif.rst_n = 1'b1;
      vif.meas_valid = 1'b1;
      vif.meas = m;
      restart_model();
      models_take(m, r, rx);
      @(negedge vif.clk);
      vif.meas_valid = 1'b0;
      settle_and_compare("Delay in the first cycle after a reset");
      follow_lost_measurement("Delay in the first cycle after a reset");
      t_sync += interval_q;
      truth_restart(n_syncs + 32);
      run_periods(64);
      gq_report::check(truth_n > 0 && truth_phase_worst < RECOVERED_NS, $sformatf(
                       "phase against the plant %.4f ns after the reset", truth_phase_worst));
    endtask

    // Random parameters and plant
    task test_random();
      longint intervals[4] = '{20 * Q16_PER_US, Q16_PER_MS, 62_500 * Q16_PER_US, 250 * Q16_PER_MS};
      int s;
      int p0_exp;
      longint min_interval;
      real tau;
      real p0;
      real y_max;
      real ramp_max;
      default_scenario();
      outliers_gated = 0;
      s = 8 + $urandom % 19;
      vif.cfg.slew_shift = 5'(s);
      if (s > 24) s = 24;
      min_interval = longint'(real'(longint'(1) << s) * CYCLE_NS * 2.0 * TWO_16) + 10 * Q16_PER_US;
      set_interval(intervals[$urandom%4]);
      if (interval_q < min_interval) set_interval(min_interval);
      tau = real'(interval_q) / TWO_16;

      // Initial frequency variance small enough that the first prediction fits P11
      p0_exp = 20 + $urandom % 7;
      while (p0_exp > 0 && tau * tau * pow2(p0_exp - 56) > pow2(30)) p0_exp--;
      p0 = pow2(p0_exp - 56);
      y_max = 2.0 * $sqrt(p0);
      if (y_max > 200.0e-6) y_max = 200.0e-6;

      set_param(0, 32'(1 + $urandom % 4096));
      set_param(1, 32'(1 << ($urandom % 24)));
      set_param(2, 32'(1 << (10 + $urandom % 20)));
      set_param(3, 32'(64 + $urandom % 961));
      set_param(4, 32'(200 + $urandom % 20_000));
      set_param(5, {16'd0, 8'(1 + $urandom % 16), 3'd0, 5'($urandom % 9)});
      set_param(6, 32'(1 + $urandom % 65536));
      set_param(7, 32'(1) << p0_exp);
      noise_ns = 2.0 * urand();
      resid_max_ns = 100.0 * urand();
      outlier_per_mille = $urandom % 20;
      delay_every = 1 << ($urandom % 4);
      asym_q = q16(-100.0 + 200.0 * urand());
      vif.cfg.delay_asym = 64'(asym_q);
      gq_report::info($sformatf(
                      "interval %.3f us, slew shift %0d, frequency within %.1f ppm, a Delay every %0d Syncs, params %0h",
                      tau / 1000.0,
                      vif.cfg.slew_shift,
                      y_max * 1.0e6,
                      delay_every,
                      vif.cfg.servo_param
                      ));
      ramp_max = 20.0e-6 / (4096.0 * tau);
      bring_up(4'($urandom), -5000.0 + 10_000.0 * urand(), y_max * (2.0 * urand() - 1.0),
               ramp_max * (2.0 * urand() - 1.0));
      run_periods(4096);
      gq_report::check(n_compared > 2048, $sformatf("only %0d Syncs compared", n_compared));
    endtask

    // Acquisition from reset: one step at most, then every Sync locked
    task test_acquire(longint interval, real y0, real phase0, int n);
      gq_servo_result_t r;
      int unsigned unlocked_last;
      int unsigned rejects_after;
      default_scenario();
      set_interval(interval);
      noise_ns = 0.1;
      resid_max_ns = 40.0;
      asym_q = q16(-20.0 + 40.0 * urand());
      vif.cfg.delay_asym = 64'(asym_q);
      bring_up(4'($urandom), phase0, y0, 0.0);
      gq_report::info($sformatf(
                      "%s: start %.1f ns off at %.1f ppm, Sync interval %.3f ms, a Delay exchange every Sync",
                      test_name,
                      phase0,
                      y0 * 1.0e6,
                      real'(interval) / TWO_16 / 1.0e6
                      ));

      // Note the last Sync that was not accepted within the bound
      unlocked_last = 0;
      truth_from = ACQUIRE_SYNCS;
      for (int k = 0; k < n; k++) begin
        period(0, 1, r);
        if (r.outcome != RES_ACCEPT || r.step || abs_r(last_sync_phase) >= ACQUIRED_NS)
          unlocked_last = n_syncs;
        if (verbose || n_syncs <= 8)
          gq_report::info($sformatf(
                          "Sync %0d: %s%s%s, time error %.3f ns before its correction, y %.4f ppm",
                          n_syncs,
                          r.outcome.name(),
                          r.anchored ? " anchored" : "",
                          r.step ? " step" : (r.hold ? " hold" : ""),
                          last_sync_phase,
                          model.y * 1.0e6
                          ));
      end
      rejects_after = n_reject;

      // Targets from the specification, measured on the plant
      gq_report::info($sformatf(
                      "%s: locked from Sync %0d, %0d steps, %0d rejected, time error after lock %.4f ns peak",
                      test_name,
                      unlocked_last + 1,
                      n_step_cmds,
                      n_reject,
                      truth_phase_worst
                      ));
      gq_report::check(
          unlocked_last + 1 <= ACQUIRE_SYNCS, $sformatf(
          "acquisition took until Sync %0d, limit %0d", unlocked_last + 1, ACQUIRE_SYNCS));
      gq_report::check(n_step_cmds == 1 && n_step + n_forced == 1, $sformatf(
                       "%0d step commands (model %0d) from %.0f ns off, want exactly one",
                       n_step_cmds,
                       n_step + n_forced,
                       phase0
                       ));
      gq_report::check(n_reject == 0, $sformatf("%0d samples rejected", n_reject));
      gq_report::check(truth_n > 0 && truth_phase_worst < ACQUIRED_NS, $sformatf(
                       "time error %.4f ns after acquisition", truth_phase_worst));
    endtask

    // Corrupt corrections drive the differences to both 64-bit clamps
    task test_saturation();
      gq_servo_result_t r;
      gq_meas_t m;
      longint t_arr;
      rb_t rb;
      longint want;
      real step_want;
      int unsigned outliers;
      default_scenario();
      set_interval(Q16_PER_MS);
      resid_max_ns = 10.0;
      noise_ns = 0.1;
      bring_up(4'($urandom), 400.0, 50.0e-6, 0.0);
      run_periods(64);
      gq_report::check(abs_r(last_true_phase) < RECOVERED_NS,
                       "not locked before the corrupt samples");

      for (int side = 0; side < 2; side++) begin
        // Sync while locked: the gate rejects it, with the innovation on the side of the clamp
        outliers = n_reject;
        build_sync(0, m, t_arr);
        if (side == 0) begin
          m.remote_ts.sec = m.remote_ts.sec + 48'd1;
          m.corr = 64'h7FFF_FFFF_FFFF_FFFF;
          want = 64'h8000_0000_0000_0000;
        end else begin
          m.corr = 64'h8000_0000_0000_0000;
          want   = 64'h7FFF_FFFF_FFFF_FFFF;
        end
        sync_exchange(m, t_arr + fup_q, r);
        t_sync += interval_q;
        gq_report::check(r.d_ms == want, $sformatf(
                         "clamp %0d: master-to-slave difference %0h, want %0h", side, r.d_ms, want
                         ));
        gq_report::check(r.outcome == RES_REJECT && n_reject == outliers + 1, $sformatf(
                         "clamp %0d: locked Sync %s, want rejected", side, r.outcome.name()));
        settle_and_compare($sformatf("after the corrupt Sync at clamp %0d", side));
        rb = rb_now();
        gq_report::check(
            side == 0 ? rb.nu < -(longint'(1) <<< 61) : rb.nu > (longint'(1) <<< 61), $sformatf(
            "clamp %0d: innovation %.3f ns, wrapped or clipped", side, real'(rb.nu) / TWO_32));
        gq_report::info($sformatf(
                        "clamp %0d: Sync with correction %0h rejected, innovation %.3f ns",
                        side,
                        m.corr,
                        real'(rb.nu) / TWO_32
                        ));
        run_periods(16);

        // Delay with a corrupt correction: the next Sync is rejected on the other side
        build_delay(m);
        if (side == 0) begin
          m.remote_ts.sec = m.remote_ts.sec - 48'd1;
          m.corr = 64'h7FFF_FFFF_FFFF_FFFF;
        end else begin
          m.corr = 64'h8000_0000_0000_0000;
        end
        delay_exchange(m);
        tick(STRICT_GAP);
        outliers = n_reject;
        period(0, 1, r);
        gq_report::check(
            r.outcome == RES_REJECT && n_reject == outliers + 1, $sformatf(
            "clamp %0d: Sync after a corrupt Delay %s, want rejected", side, r.outcome.name()));
        settle_and_compare($sformatf("after the corrupt Delay at clamp %0d", side));
        rb = rb_now();
        gq_report::check(
            side == 0 ? rb.nu > (longint'(1) <<< 61) : rb.nu < -(longint'(1) <<< 61), $sformatf(
            "clamp %0d: innovation %.3f ns after the corrupt Delay", side, real'(rb.nu) / TWO_32));
        run_periods(16);

        // Sync that anchors after a set-time: a step of the whole phase range the other way
        soft_set_time(plant.phase_ns(t_sync));
        build_sync(0, m, t_arr);
        if (side == 0) begin
          m.remote_ts.sec = m.remote_ts.sec + 48'd1;
          m.corr = 64'h7FFF_FFFF_FFFF_FFFF;
        end else begin
          m.corr = 64'h8000_0000_0000_0000;
        end
        sync_exchange(m, t_arr + fup_q, r);
        t_sync += interval_q;
        step_want = (side == 0 ? 1.0 : -1.0) * real'(longint'(1) <<< 30);
        gq_report::check(r.anchored && r.step && abs_r(offset_ns(r.step_offset) - step_want
                         ) < 1.0e-6, $sformatf(
                         "clamp %0d: anchoring Sync %s step %0b of %.3f ns, want %s2^30 ns",
                         side,
                         r.outcome.name(),
                         r.step,
                         offset_ns(
                             r.step_offset
                         ),
                         side == 0 ? "+" : "-"
                         ));
        settle_and_compare($sformatf("after the anchoring corrupt Sync at clamp %0d", side));
        run_periods(1);
        soft_set_time(0.0);
        run_periods(32);
      end

      // Closed loop after all of it
      truth_restart(n_syncs + 1);
      run_periods(32);
      gq_report::check(
          truth_n > 0 && truth_phase_worst < RECOVERED_NS, $sformatf(
          "phase against the plant %.4f ns after the corrupt samples", truth_phase_worst));
    endtask

    task run(string name);
      test_name = name;
      vif.meas_valid = 1'b0;
      vif.meas = '0;
      default_cfg();
      reset_stats();
      case (name)
        "servo_freq_pos100": test_frequency(100.0e-6, 0.0, Q16_PER_MS, 0.0, 0.05, 0.01e-9, 4096);
        "servo_freq_neg100":
        test_frequency(-100.0e-6, 0.0, 62_500 * Q16_PER_US, 0.0, 0.05, 0.01e-9, 4096);
        // A 2^-16 ns timestamp step is 0.76 ppb of a 20 us interval, so the bound is wider here
        "servo_freq_pos10": test_frequency(10.0e-6, 0.0, 20 * Q16_PER_US, 0.0, 0.05, 0.1e-9, 4096);
        "servo_ramp":
        test_frequency(-1.0e-6, RAMP, 62_500 * Q16_PER_US, 0.0,
                       RAMP * RAMP_LAG_NS * RAMP_LAG_NS / 2.0, RAMP * RAMP_LAG_NS, 4096);
        "servo_noise": test_frequency(37.0e-6, 0.0, 62_500 * Q16_PER_US, 1.0, 10.0, 5.0e-9, 4096);
        "servo_outlier": test_outlier();
        "servo_step_threshold": test_step_threshold();
        "servo_epoch": test_epoch();
        "servo_update_time": test_update_time();
        "servo_queue_overflow": test_queue_overflow();
        "servo_lockout": test_lockout();
        "servo_gate_boundary": test_gate_boundary();
        "servo_many_syncs": test_many_syncs();
        "servo_long_interval": test_long_interval();
        "servo_interval_1s":
        test_frequency(10.0e-6, 0.0, 1000 * Q16_PER_MS, 0.0, 0.05, 0.01e-9, 1024);
        "servo_inactive": test_inactive();
        "servo_random": test_random();
        "servo_saturation": test_saturation();
        "servo_acquire_20us_pos": test_acquire(20 * Q16_PER_US, 100.0e-6, 1.0e9 + 300.0, 256);
        "servo_acquire_62ms_pos": test_acquire(62_500 * Q16_PER_US, 100.0e-6, 1.0e9 + 300.0, 128);
        "servo_acquire_62ms_neg": test_acquire(62_500 * Q16_PER_US, -100.0e-6, -1.0e9 - 300.0, 128);
        "servo_acquire_1s_pos": test_acquire(1000 * Q16_PER_MS, 100.0e-6, 1.0e9 + 300.0, 128);
        "servo_acquire_1s_neg": test_acquire(1000 * Q16_PER_MS, -100.0e-6, -1.0e9 - 300.0, 128);
        default: gq_report::error($sformatf("unknown test '%s'", test_name));
      endcase
      tick(SERVO_UPDATE_MAX + 16);
      check_quiet("end of test");
      report_worst();
    endtask
  endclass

endpackage

module gq_servo_unit_tb;
  import gq_pkg::*;
  import gq_tb_pkg::*;
  import gq_servo_unit_pkg::*;

  logic   clk = 1'b0;
  longint watchdog_cycles = 60_000_000;
  string  test_name;

  always #0.8335 clk = ~clk;

  gq_servo_unit_vif vif (.clk(clk));

  always @(posedge clk) vif.cycle <= vif.cycle + 1;

  // Free-running local time of day at the frequency word in use
  logic [FRAC_W:0] frac_sum;

  always @(negedge clk) begin
    frac_sum = {1'b0, vif.tod.frac} + {1'b0, vif.freq[FRAC_W-1:0]};
    vif.tod.frac = frac_sum[FRAC_W-1:0];
    vif.tod.ns = vif.tod.ns + 30'(vif.freq[INCR_W-1:FRAC_W]) + 30'(frac_sum[FRAC_W]);
    if (vif.tod.ns >= NS_PER_SEC) begin
      vif.tod.ns  = vif.tod.ns - NS_PER_SEC;
      vif.tod.sec = vif.tod.sec + 1'b1;
    end
  end

  gq_cfg_if cfg_bus ();
  gq_time_if local_time ();
  gq_meas_if meas_bus ();
  gq_tod_status_if tod_status ();
  gq_tod_cmd_if cmd_bus ();
  gq_servo_state_if state_bus ();
  gq_evt_if evt_bus ();

  gq_servo dut (
      .clk       (clk),
      .rst_n     (vif.rst_n),
      .cfg       (cfg_bus.unit),
      .time_in   (local_time.user),
      .meas      (meas_bus.servo),
      .tod_status(tod_status.user),
      .cmd       (cmd_bus.src),
      .state     (state_bus.servo),
      .evt       (evt_bus.src)
  );

  assign cfg_bus.cfg = vif.cfg;
  assign local_time.tod = vif.tod;
  assign local_time.valid = vif.valid;
  assign local_time.epoch = vif.epoch;
  assign local_time.freq = vif.freq;
  assign meas_bus.valid = vif.meas_valid;
  assign meas_bus.meas = vif.meas;
  assign tod_status.driving = vif.driving;
  assign tod_status.slew_active = vif.slew_active;
  assign tod_status.handover_err = vif.handover_err;
  assign tod_status.echo_mismatch = vif.echo_mismatch;
  assign tod_status.time_lost = vif.time_lost;
  assign tod_status.step_done = vif.step_done;
  assign tod_status.step_epoch = vif.step_epoch;
  assign vif.cmd = cmd_bus.cmd;
  assign vif.state = state_bus.state;
  assign vif.evt_valid = evt_bus.valid;
  assign vif.evt_rec = evt_bus.event_rec;
  assign vif.evt_count = evt_bus.count;

  // Watchdog
  always @(posedge clk) begin
    if (vif.cycle > watchdog_cycles) begin
      gq_report::error($sformatf("watchdog: test still running after %0d cycles", vif.cycle));
      gq_report::finish(test_name);
    end
  end

  initial begin
    gq_servo_env env;
    int seed;
    vif.rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    void'($value$plusargs("MAX_ERRORS=%d", gq_report::max_errors));
    void'($urandom(seed));
    gq_report::info($sformatf("test %s seed %0d", test_name, seed));
    env = new(vif);
    env.verbose = $test$plusargs("VERBOSE");
    fork
      env.monitor();
      env.stand_in();
    join_none
    env.run(test_name);
    gq_report::finish(test_name);
  end

endmodule
