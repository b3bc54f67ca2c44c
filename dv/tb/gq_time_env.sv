// Time counter monitors and scoreboard

// Bus corruption knob of the system harness
interface gq_tbus_ctl_vif (
    input logic clk
);
  import gq_pkg::*;

  logic [TBUS_W-1:0] corrupt;
endinterface

package gq_time_env;
  import gq_pkg::*;
  import gq_tb_pkg::*;
  import gq_time_model::*;

  // One instance in one cycle, sampled at the falling edge
  typedef struct {
    logic               rst_n;
    gq_tbus_t           tbus_in;
    gq_tbus_t           tbus_out;
    logic               tod_valid;
    logic [EPOCH_W-1:0] tod_epoch;
    logic [47:0]        tod_sec;
    logic [29:0]        tod_ns;
    logic [31:0]        tod_frac;
    logic               pps_in;
    logic               pps_out;
    logic               irq;
    logic               psel;
    logic               penable;
    logic               pwrite;
    logic [11:0]        paddr;
    logic [31:0]        pwdata;
    logic [3:0]         pstrb;
    logic [31:0]        prdata;
    logic               pready;
    logic               pslverr;
  } gq_sample_t;

  // Time command waiting for its bus word, the word sent TOD_CMD_MAX cycles after the access
  typedef struct {
    bit                 is_set;
    gq_tod_t            value;
    gq_offset_t         offset;
    logic [EPOCH_W-1:0] base_epoch;
    longint access;
    longint             word;
  } gq_load_cmd_t;

  typedef struct {
    logic [INCR_W-1:0] value;
    longint            word;
  } gq_freq_cmd_t;

  typedef struct {
    logic [INCR_W-1:0] step;
    longint unsigned   count;
    longint signed     offset;
    longint            word;
  } gq_slew_cmd_t;

  typedef struct {
    longint word;
    bit     active;
  } gq_slew_read_t;

  // Commands that a servo model expects from one measurement, due on a word in a window
  typedef struct {
    int unsigned       seq;
    longint            earliest;
    longint            latest;
    bit                step;
    gq_offset_t        step_offset;
    bit                slew;
    longint signed     slew_offset;
    bit                incr;
    logic [INCR_W-1:0] incr_value;
  } gq_servo_cmd_t;

  // A servo command as it reached the bus, with the software command of the same word
  typedef struct {
    int unsigned seq;
    longint      word;
    bit          met;
    logic [4:0]  sw_bits;
    bit          step_dropped;
    bit          slew_dropped;
  } gq_servo_hit_t;


  // Checks of one instance: local counter, driver words, 1PPS, APB shadow
  class gq_time_port;
    // Cycles in which a set-time or step load reaches tbus_in, shared by every instance
    static bit                        change_at                  [longint];
    static int unsigned               change_checks = 0;

    int                               index;
    string                            name;
    virtual gq_port_vif               port;
    virtual gq_apb_vif                apb;
    bit                               trace;

    gq_sample_t                       s;
    gq_sample_t                       prev_s;
    bit                               armed;
    logic                             rst_hist                   [3];

    // Local counter states after the words of the last D_TOD cycles
    gq_local_model                    model;
    gq_local_model                    hist                       [$];

    // Register shadow, written one cycle after the access phase
    logic               [       31:0] shadow[int unsigned];
    bit                               shadow_known[int unsigned];
    int unsigned                      wr_addr;
    logic               [       31:0] wr_data;
    logic               [        3:0] wr_strb;
    bit                               wr_pending;
    logic               [       31:0] period_hist                [$];
    logic               [       31:0] offset_hist                [$];
    bit                               bus_valid_hist             [$];

    // Driver word checker
    bit                               driving;
    gq_tbus_t                         prev_word;
    logic               [ INCR_W-1:0] freq_exp;
    gq_load_cmd_t                     load_q                     [$];
    gq_freq_cmd_t                     freq_q                     [$];
    gq_slew_cmd_t                     slew_q                     [$];
    gq_slew_read_t                    slew_reads                 [$];
    bit                               slew_active;
    bit                               slew_word;
    logic               [ INCR_W-1:0] slew_step;
    longint unsigned                  slew_left;
    longint unsigned                  slew_words;
    longint signed                    slew_offset;
    longint signed                    slew_sum;
    longint                           stop_deadline;
    longint unsigned                  words_since_load;

    // Set by a test whose servo takes measurements while this instance drives
    bit                               servo_words;

    // Servo commands from a servo model, and the TIME_CMD bits of each word they can meet
    bit                               servo_model;
    gq_servo_cmd_t                    servo_q                    [$];
    logic               [        4:0] sw_cmd_bits                [longint];
    gq_servo_hit_t                    servo_hits                 [$];
    int unsigned                      servo_unseen;

    // Drive request and handover timing
    longint                           drive_rise;
    bit                               ho_pending;
    longint                           ho_d;
    longint                           ho_seed;
    longint                           ho_start;
    logic               [EPOCH_W-1:0] ho_epoch;
    bit                               ho_exact;

    // Statistics that the tests read
    int unsigned                      loads_seen;
    int unsigned                      periodic_loads;
    int unsigned                      cmd_loads;
    int unsigned                      handover_starts;
    int unsigned                      exact_handovers;
    int unsigned                      set_starts;
    int unsigned                      slews_done;
    int unsigned                      slews_replaced;
    int unsigned                      slew_reads_checked;
    int unsigned                      continuity_checks;
    longint                           catchup_offsets            [$];

    // 1PPS and event queue
    gq_pps_model                      pps;
    gq_evq_model                      evq;
    int unsigned                      cnt_pps_in;
    int unsigned                      pps_captures;
    logic               [      255:0] last_capture;
    bit                               snap_taken;
    gq_sample_t                       snap_sample;
    int unsigned                      pps_out_cycles;
    longint                           last_access_cycle;
    longint                           last_pps_edge_cycle;

    function new(int index, virtual gq_port_vif port, virtual gq_apb_vif apb);
      trace = $test$plusargs("GQ_TRACE");
      this.index = index;
      this.name = $sformatf("port%0d", index);
      this.port = port;
      this.apb = apb;
      model = new();
      pps = new();
      evq = new();
      armed = 1'b0;
      foreach (rst_hist[i]) rst_hist[i] = 1'b0;
      pps.pulses = 0;
      pps_out_cycles = 0;
      continuity_checks = 0;
      servo_words = 1'b0;
      servo_model = 1'b0;
      servo_unseen = 0;
      reset_state();
    endfunction

    // Everything that an instance reset clears
    function void reset_state();
      gq_reg_map::build();
      model.reset();
      hist.delete();
      repeat (D_TOD) hist.push_back(model.copy());
      shadow.delete();
      shadow_known.delete();
      foreach (gq_reg_map::regs[a]) begin
        if (gq_reg_map::regs[a].access == ACC_RW) begin
          shadow[a] = gq_reg_map::regs[a].reset;
          shadow_known[a] = gq_reg_map::regs[a].reset_known;
        end
      end
      period_hist.delete();
      offset_hist.delete();
      wr_pending = 1'b0;
      driving = 1'b0;
      prev_word = '0;
      freq_exp = NOMINAL_INCR;
      load_q.delete();
      freq_q.delete();
      slew_q.delete();
      slew_reads.delete();
      servo_q.delete();
      sw_cmd_bits.delete();
      slew_active = 1'b0;
      stop_deadline = -1;
      words_since_load = 0;
      drive_rise = -1;
      ho_pending = 1'b0;
      ho_seed = -1;
      ho_start = -1;
      pps.reset();
      evq.reset();
      cnt_pps_in = 0;
      snap_taken = 1'b0;
    endfunction

    function void sample ();
      s.rst_n = port.rst_n;
      s.tbus_in = port.tbus_in;
      s.tbus_out = port.tbus_out;
      s.tod_valid = port.tod_valid;
      s.tod_epoch = port.tod_epoch;
      s.tod_sec = port.tod_sec;
      s.tod_ns = port.tod_ns;
      s.tod_frac = port.tod_frac;
      s.pps_in = port.pps_in;
      s.pps_out = port.pps_out;
      s.irq = port.irq;
      s.psel = apb.psel;
      s.penable = apb.penable;
      s.pwrite = apb.pwrite;
      s.paddr = apb.paddr;
      s.pwdata = apb.pwdata;
      s.pstrb = apb.pstrb;
      s.prdata = apb.prdata;
      s.pready = apb.pready;
      s.pslverr = apb.pslverr;
    endfunction


    // A register value as it was a number of cycles ago
    function logic [31:0] past(logic [31:0] values[$], int unsigned cycles);
      if (values.size() == 0) return 32'h0;
      if (cycles >= values.size()) return values[0];
      return values[values.size()-1-cycles];
    endfunction


    // Process one cycle
    function void step(longint cycle, ref bit handover_at[longint]);
      bit in_reset;
      bit reset_seen;
      in_reset = (s.rst_n !== 1'b1);
      rst_hist[2] = rst_hist[1];
      rst_hist[1] = rst_hist[0];
      rst_hist[0] = !in_reset;
      if (!armed) begin
        if (in_reset) armed = 1'b1;
        prev_s = s;
        return;
      end
      reset_seen = !rst_hist[1];

      // Apply the register write of the last access phase
      if (wr_pending) begin
        logic [31:0] bytes;
        bytes = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};
        shadow[wr_addr] = (shadow[wr_addr] & ~bytes) | (wr_data & bytes);
        if (wr_strb == 4'hF) shadow_known[wr_addr] = 1'b1;
        wr_pending = 1'b0;
      end

      if (in_reset) begin
        check_reset_outputs(cycle);
        `GQ_CHECK(s.pready === 1'b0, $sformatf("%s c%0d: pready=%b during reset", name, cycle,
                                               s.pready))
        reset_state();
        bus_valid_hist.push_back(1'b0);
        if (bus_valid_hist.size() > 8) void'(bus_valid_hist.pop_front());
        prev_s = s;
        return;
      end
      if (s.psel === 1'b1 && s.penable === 1'b1) begin
        `GQ_CHECK(s.pready === 1'b1, $sformatf("%s c%0d: pready=%b in an access phase", name,
                                               cycle, s.pready))
      end
      if (reset_seen) check_reset_outputs(cycle);

      period_hist.push_back(shadow[A_LOAD_PERIOD]);
      if (period_hist.size() > 16) void'(period_hist.pop_front());
      offset_hist.push_back(shadow[A_PPS_OFFSET]);
      if (offset_hist.size() > 16) void'(offset_hist.pop_front());
      bus_valid_hist.push_back(s.tbus_in.valid === 1'b1);
      if (bus_valid_hist.size() > 8) void'(bus_valid_hist.pop_front());

      check_local(cycle, handover_at);
      check_pps(cycle);
      track_drive_request(cycle);
      check_driver(cycle, handover_at);
      monitor_apb(cycle);
      monitor_pps_in(cycle);
      prev_s = s;
    endfunction

    // Outputs that are low while rst_n is low and in the first cycle after it
    function void check_reset_outputs(longint cycle);
      `GQ_CHECK(s.tod_valid === 1'b0, $sformatf(
                "%s c%0d: tod_valid=%b in reset", name, cycle, s.tod_valid))
      `GQ_CHECK(s.tbus_out.valid === 1'b0, $sformatf(
                "%s c%0d: tbus_out_valid=%b in reset", name, cycle, s.tbus_out.valid))
      `GQ_CHECK(s.pps_out === 1'b0, $sformatf("%s c%0d: pps_out=%b in reset", name, cycle, s.pps_out
                ))
      `GQ_CHECK(s.irq === 1'b0, $sformatf("%s c%0d: irq=%b in reset", name, cycle, s.irq))
    endfunction

    // Local counter against the bus rule; tod_* shows the state D_TOD words back
    function void check_local(longint cycle, ref bit handover_at[longint]);
      gq_local_model exp;
      gq_tbus_t w;
      w   = s.tbus_in;
      exp = hist[0];
      `GQ_CHECK(
          s.tod_valid === exp.v && s.tod_epoch === exp.e && s.tod_sec === exp.lt.sec &&
                s.tod_ns === exp.lt.ns && s.tod_frac === exp.lt.frac[FRAC_W-1:GUARD_W],
          $sformatf(
          "%s c%0d: tod_* %b e%0d %0d.%09d+%08x, expected %b e%0d %s",
          name,
          cycle,
          s.tod_valid,
          s.tod_epoch,
          s.tod_sec,
          s.tod_ns,
          s.tod_frac,
          exp.v,
          exp.e,
          gq_tod_math::str(
              exp.lt
          )
          ))

      // A handover load carries the time that the receivers reach by flywheeling
      if (w.valid === 1'b1 && w.load === 1'b1 && handover_at.exists(cycle) && model.v) begin
        gq_tod_t fly;
        continuity_checks++;
        fly = gq_tod_math::add_incr(model.lt, model.f);
        `GQ_CHECK(w.tod === fly && w.epoch === model.e,
                  $sformatf("%s c%0d: handover load e%0d %s, flywheel time e%0d %s", name, cycle,
                            w.epoch, gq_tod_math::str(w.tod), model.e, gq_tod_math::str(fly)))
      end
      if (w.valid === 1'b1 && w.load === 1'b1) begin
        `GQ_CHECK(gq_tod_math::normalized(w.tod), $sformatf("%s c%0d: load with ns=%0d", name,
                                                            cycle, w.tod.ns))
      end

      // A change of time gives every instance that holds an epoch a new one
      if (w.valid === 1'b1 && w.load === 1'b1 && change_at.exists(cycle) && model.v) begin
        change_checks++;
        `GQ_CHECK(w.epoch !== model.e, $sformatf(
                  "%s c%0d: change of time keeps epoch %0d", name, cycle, model.e))
      end

      model.apply(w);
      void'(hist.pop_front());
      hist.push_back(model.copy());
    endfunction

    // PPS_OFFSET of cycle c - 4 applies to tod(c), PPS_WIDTH of cycle c
    function void check_pps(longint cycle);
      bit exp;
      exp = pps.step(s.tod_valid === 1'b1, s.tod_sec, s.tod_ns, int'(past(offset_hist, 4)),
                     shadow[A_PPS_WIDTH]);
      if (s.pps_out === 1'b1) pps_out_cycles++;
      `GQ_CHECK(s.pps_out === exp, $sformatf(
                "%s c%0d: pps_out=%b, expected %b", name, cycle, s.pps_out, exp))
    endfunction

    // Drive request: d is the cycle after the write that sets drive_en
    function void track_drive_request(longint cycle);
      if (drive_rise == cycle) begin
        if (s.tod_valid === 1'b1 && !driving) begin
          ho_pending = 1'b1;
          ho_d = cycle;
          ho_seed = -1;
          ho_start = -1;
          ho_exact = 1'b1;
        end
      end
      if (!shadow[A_CTRL][CTRL_DRIVE_EN]) ho_pending = 1'b0;
      if (!ho_pending) return;

      // Seed in the first cycle s after d whose tbus_in was invalid in s - 6 to s - 2
      if (ho_seed < 0 && cycle > ho_d) begin
        bit quiet;
        quiet = bus_valid_hist.size() >= 7;
        for (int k = 2; k <= 6 && quiet; k++)
        if (bus_valid_hist[bus_valid_hist.size()-1-k]) quiet = 1'b0;
        if (quiet) begin
          ho_seed  = cycle;
          ho_start = cycle + 26;
          ho_epoch = s.tod_epoch;

          // The seed sets the frequency word to F and overwrites earlier increments
          freq_exp = model.f;
          while (freq_q.size() > 0 && freq_q[0].word - TOD_CMD_MAX < cycle)
          void'(freq_q.pop_front());
          if (trace)
            $display("[trace] %s c%0d: handover seed, first word due c%0d", name, cycle, ho_start);
        end
      end else if (ho_seed >= 0 && s.tbus_in.valid === 1'b1) begin
        if (cycle > ho_seed && cycle <= ho_seed + 16) begin
          // A valid word inside the catch-up sends the instance back to waiting
          catchup_offsets.push_back(cycle - ho_seed);
          ho_seed  = -1;
          ho_start = -1;
          if (trace)
            $display("[trace] %s c%0d: valid word in the catch-up, back to waiting", name, cycle);
        end else begin
          // A valid word at either end of the catch-up or after it: the start is not checked
          ho_exact = 1'b0;
        end
      end
    endfunction

    // Words this instance drives
    function void check_driver(longint cycle, ref bit handover_at[longint]);
      gq_tbus_t w;
      w = s.tbus_out;
      slew_word = 1'b0;

      if (w.valid !== 1'b1) begin
        `GQ_CHECK(w === '0, $sformatf("%s c%0d: tbus_out fields not zero while invalid", name,
                                      cycle))
        if (driving) begin
          driving = 1'b0;
          slew_active = 1'b0;
          if (trace) $display("[trace] %s c%0d: drive stops", name, cycle);
        end
        stop_deadline = -1;
        if (ho_pending && ho_exact && ho_start >= 0 && cycle == ho_start)
          gq_report::error($sformatf("%s c%0d: handover first word due in this cycle", name, cycle
                           ));
        idle_commands(cycle);
        check_slew_reads(cycle);
        return;
      end

      if (stop_deadline >= 0 && cycle > stop_deadline)
        gq_report::error($sformatf("%s c%0d: still drives after drive_en was cleared", name, cycle
                         ));

      if (!driving) start_word(cycle, w, handover_at);
      else begin
        if (servo_model) servo_detect(cycle, w);
        next_word(cycle, w);
      end

      // Words of a running servo carry increments and slews that this model does not predict, so
      // only the time, epoch and load rules are checked for them
      if (servo_words && !servo_model && shadow[A_CTRL][CTRL_SERVO_EN]) begin
        freq_exp = w.freq;
        slew_active = 1'b0;
        slew_reads.delete();
      end else begin
        check_freq(cycle, w);
        check_slew(cycle, w);
        check_slew_reads(cycle);
      end
      prev_word = w;
    endfunction

    // Slew step of a servo slew offset at the current SLEW_SHIFT
    function logic [INCR_W-1:0] servo_slew_step(longint signed offset);
      int unsigned shift;
      logic [63:0] scaled;
      shift = shadow[A_SLEW_SHIFT][4:0];
      if (shift > 24) shift = 24;
      scaled = 64'(offset) << (24 - shift);
      return scaled[INCR_W-1:0];
    endfunction

    // A servo command acts on the first word that differs from the words without it. Software
    // commands of the same word are already queued, so the spec's priority is applied here: a
    // set-time drops a servo step and slew, the servo increment always acts.
    function void servo_detect(longint cycle, gq_tbus_t w);
      bit sw_load;
      bit sw_set;
      logic [INCR_W-1:0] exp_freq;
      logic [INCR_W-1:0] exp_delta;
      bit changed;
      longint oldest;
      if (sw_cmd_bits.size() > 0 && sw_cmd_bits.first(oldest) && oldest < cycle - 64)
        sw_cmd_bits.delete(oldest);
      sw_load = load_q.size() > 0 && load_q[0].word == cycle;
      sw_set = sw_load && load_q[0].is_set;
      exp_freq = freq_exp;
      if (freq_q.size() > 0 && freq_q[0].word == cycle) exp_freq = freq_q[0].value;
      exp_delta = slew_active ? slew_step : '0;
      if (slew_q.size() > 0 && slew_q[0].word == cycle) exp_delta = slew_q[0].step;
      changed = w.freq !== exp_freq || (w.incr - w.freq) !== exp_delta ||
          (w.load === 1'b1 && !sw_load && w.epoch !== prev_word.epoch);
      while (servo_q.size() > 0 && servo_q[0].earliest <= cycle) begin
        gq_servo_cmd_t c = servo_q[0];
        bit visible;
        visible = c.step || (c.incr && c.incr_value !== exp_freq) ||
            (c.slew && servo_slew_step(c.slew_offset) !== exp_delta);
        if (changed && visible) begin
          servo_commit(cycle, c, sw_load, sw_set);
          void'(servo_q.pop_front());
          return;
        end
        if (changed || cycle > c.latest) begin
          // A command that changes nothing here cannot be placed, and one past its window is lost
          if (cycle > c.latest && visible) begin
            servo_unseen++;
            gq_report::error($sformatf(
                             "%s c%0d: servo command of measurement %0d never reached the bus (window c%0d to c%0d)",
                             name, cycle, c.seq, c.earliest, c.latest));
          end
          void'(servo_q.pop_front());
          continue;
        end
        return;
      end
    endfunction

    function void servo_commit(longint cycle, gq_servo_cmd_t c, bit sw_load, bit sw_set);
      gq_servo_hit_t hit;
      hit.seq = c.seq;
      hit.word = cycle;
      hit.met = sw_cmd_bits.exists(cycle);
      hit.sw_bits = hit.met ? sw_cmd_bits[cycle] : '0;
      hit.step_dropped = c.step && sw_set;
      hit.slew_dropped = c.slew && sw_load;
      servo_hits.push_back(hit);
      if (trace)
        $display("[trace] %s c%0d: servo command of measurement %0d%s", name, cycle, c.seq,
                 hit.met ? $sformatf(" meets TIME_CMD %02x", hit.sw_bits) : "");
      if (c.step && !sw_set) begin
        gq_load_cmd_t l;
        l.is_set = 1'b0;
        l.value = '0;
        l.offset = c.step_offset;
        l.base_epoch = prev_word.epoch;
        l.access = cycle - (TOD_CMD_MAX - 1);
        l.word = cycle;
        load_q.push_front(l);
      end
      if (c.slew && !sw_load) begin
        gq_slew_cmd_t l;
        int unsigned shift;
        shift = shadow[A_SLEW_SHIFT][4:0];
        if (shift > 24) shift = 24;
        l.step = servo_slew_step(c.slew_offset);
        l.count = 64'd1 << shift;
        l.offset = c.slew_offset;
        l.word = cycle;
        if (slew_q.size() > 0 && slew_q[0].word == cycle) slew_q[0] = l;
        else slew_q.push_front(l);
      end
      if (c.incr) begin
        gq_freq_cmd_t l;
        l.value = c.incr_value;
        l.word  = cycle;
        if (freq_q.size() > 0 && freq_q[0].word == cycle) freq_q[0] = l;
        else freq_q.push_front(l);
      end
    endfunction

    // Commands whose word comes while this instance does not drive
    function void idle_commands(longint cycle);
      while (servo_q.size() > 0 && servo_q[0].earliest <= cycle) void'(servo_q.pop_front());
      while (load_q.size() > 0 && load_q[0].word <= cycle) begin
        if (load_q[0].is_set && shadow[A_CTRL][CTRL_DRIVE_EN])
          gq_report::error(
              $sformatf(
              "%s c%0d: set-time of c%0d did not start the drive", name, cycle, load_q[0].access));
        void'(load_q.pop_front());
      end
      while (slew_q.size() > 0 && slew_q[0].word <= cycle) void'(slew_q.pop_front());
      while (freq_q.size() > 0 && freq_q[0].word <= cycle) begin
        freq_exp = freq_q[0].value;
        void'(freq_q.pop_front());
      end
    endfunction

    function void start_word(longint cycle, gq_tbus_t w, ref bit handover_at[longint]);
      `GQ_CHECK(w.load === 1'b1, $sformatf("%s c%0d: first driven word without load", name, cycle))
      while (freq_q.size() > 0 && freq_q[0].word < cycle) begin
        freq_exp = freq_q[0].value;
        void'(freq_q.pop_front());
      end
      if (load_q.size() > 0 && load_q[0].is_set && load_q[0].word == cycle) begin
        `GQ_CHECK(w.tod === load_q[0].value && w.epoch === load_q[0].base_epoch + 1'b1,
                  $sformatf("%s c%0d: set-time start e%0d %s, expected e%0d %s", name, cycle,
                            w.epoch, gq_tod_math::str(w.tod), load_q[0].base_epoch + 1'b1,
                            gq_tod_math::str(load_q[0].value)))
        void'(load_q.pop_front());
        change_at[cycle+TBUS_CHIP_FLOPS] = 1'b1;
        set_starts++;
        cmd_loads++;
      end else begin
        `GQ_CHECK(model.v && ho_pending, $sformatf(
                  "%s c%0d: drives without valid time, a handover or a set-time", name, cycle))
        if (ho_pending && ho_exact) begin
          `GQ_CHECK(cycle == ho_start && w.epoch === ho_epoch,
                    $sformatf("%s c%0d: handover first word e%0d, expected in c%0d with e%0d",
                              name, cycle, w.epoch, ho_start, ho_epoch))
          exact_handovers++;
        end
        `GQ_CHECK(w.freq === model.f && w.incr === model.f, $sformatf(
                  "%s c%0d: handover first word freq %012x incr %012x, held F %012x",
                  name,
                  cycle,
                  w.freq,
                  w.incr,
                  model.f
                  ))
        handover_at[cycle+TBUS_CHIP_FLOPS] = 1'b1;
        freq_exp = model.f;
        while (freq_q.size() > 0 && freq_q[0].word <= cycle) void'(freq_q.pop_front());
        handover_starts++;
      end
      words_since_load = 0;
      loads_seen++;
      driving = 1'b1;
      ho_pending = 1'b0;
      if (trace)
        $display(
            "[trace] %s c%0d: drive starts e%0d %s", name, cycle, w.epoch, gq_tod_math::str(w.tod)
        );
    endfunction

    function void next_word(longint cycle, gq_tbus_t w);
      while (load_q.size() > 0 && load_q[0].word < cycle) begin
        gq_report::error($sformatf(
                         "%s c%0d: %s of c%0d missed its word",
                         name,
                         cycle,
                         load_q[0].is_set ? "set-time" : "step",
                         load_q[0].access
                         ));
        void'(load_q.pop_front());
      end
      if (load_q.size() > 0 && load_q[0].word == cycle) begin
        gq_tod_t exp;
        if (load_q[0].is_set) exp = load_q[0].value;
        else
          exp = gq_tod_math::add_offset(
              gq_tod_math::add_incr(prev_word.tod, w.incr), load_q[0].offset
          );
        `GQ_CHECK(w.load === 1'b1 && w.epoch === prev_word.epoch + 1'b1 && w.tod === exp,
                  $sformatf("%s c%0d: %s of c%0d: word load %b e%0d %s, expected e%0d %s", name,
                            cycle, load_q[0].is_set ? "set-time" : "step", load_q[0].access,
                            w.load, w.epoch, gq_tod_math::str(w.tod), prev_word.epoch + 1'b1,
                            gq_tod_math::str(exp)))
        void'(load_q.pop_front());
        change_at[cycle+TBUS_CHIP_FLOPS] = 1'b1;
        words_since_load = 0;
        loads_seen++;
        cmd_loads++;
      end else begin
        gq_tod_t exp;
        longint unsigned period;
        bit expect_load;
        exp = gq_tod_math::add_incr(prev_word.tod, w.incr);
        `GQ_CHECK(w.epoch === prev_word.epoch && w.tod === exp, $sformatf(
                  "%s c%0d: bus e%0d %s, expected e%0d tod(n-1)+incr(n) %s",
                  name,
                  cycle,
                  w.epoch,
                  gq_tod_math::str(
                      w.tod
                  ),
                  prev_word.epoch,
                  gq_tod_math::str(
                      exp
                  )
                  ))

        // Periodic load LOAD_PERIOD words after the last load, period read 8 cycles earlier
        period = past(period_hist, 8);
        words_since_load++;
        expect_load = (period != 0) && (words_since_load >= period);
        `GQ_CHECK(w.load === expect_load, $sformatf(
                  "%s c%0d: load %b %0d words after the last load, LOAD_PERIOD %0d",
                  name,
                  cycle,
                  w.load,
                  words_since_load,
                  period
                  ))
        if (w.load === 1'b1) begin
          words_since_load = 0;
          loads_seen++;
          periodic_loads++;
        end
      end
    endfunction

    function void check_freq(longint cycle, gq_tbus_t w);
      while (freq_q.size() > 0 && freq_q[0].word < cycle) begin
        gq_report::error($sformatf(
                         "%s c%0d: increment missed its word c%0d", name, cycle, freq_q[0].word));
        void'(freq_q.pop_front());
      end
      if (freq_q.size() > 0 && freq_q[0].word == cycle) begin
        freq_exp = freq_q[0].value;
        void'(freq_q.pop_front());
      end
      `GQ_CHECK(w.freq === freq_exp, $sformatf(
                "%s c%0d: freq %012x, expected %012x", name, cycle, w.freq, freq_exp))
      freq_exp = w.freq;
    endfunction

    function void check_slew(longint cycle, gq_tbus_t w);
      logic [INCR_W-1:0] delta;
      delta = w.incr - w.freq;
      while (slew_q.size() > 0 && slew_q[0].word < cycle) begin
        gq_report::error($sformatf("%s c%0d: slew missed its word c%0d", name, cycle, slew_q[0].word
                         ));
        void'(slew_q.pop_front());
      end
      if (slew_q.size() > 0 && slew_q[0].word == cycle) begin
        if (slew_active) slews_replaced++;
        slew_active = 1'b1;
        slew_step = slew_q[0].step;
        slew_left = slew_q[0].count;
        slew_words = 0;
        slew_sum = 0;
        slew_offset = slew_q[0].offset;
        void'(slew_q.pop_front());
      end
      if (slew_active) begin
        slew_word = 1'b1;
        `GQ_CHECK(delta === slew_step,
                  $sformatf("%s c%0d: slew word %0d of %0d has step %012x, expected %012x", name,
                            cycle, slew_words, slew_words + slew_left, delta, slew_step))
        slew_sum += longint'($signed(delta));
        slew_words++;
        slew_left--;
        if (slew_left == 0) begin
          slew_active = 1'b0;
          slews_done++;
          `GQ_CHECK(slew_sum == (slew_offset <<< 24),
                    $sformatf("%s c%0d: slew added %0d, expected %0d (2^-40 ns)", name, cycle,
                              slew_sum, slew_offset <<< 24))
        end
      end else begin
        `GQ_CHECK(delta === '0, $sformatf(
                  "%s c%0d: incr %012x differs from freq %012x without a slew",
                  name,
                  cycle,
                  w.incr,
                  w.freq
                  ))
      end
    endfunction

    // TIME_STATE.slew_active read in cycle x tells whether the word of cycle x + 7 slews
    function void check_slew_reads(longint cycle);
      while (slew_reads.size() > 0 && slew_reads[0].word <= cycle) begin
        if (slew_reads[0].word == cycle) begin
          slew_reads_checked++;
          `GQ_CHECK(slew_reads[0].active == slew_word,
                    $sformatf("%s c%0d: TIME_STATE.slew_active read %0d, word %0sa slew word",
                              name, cycle, slew_reads[0].active, slew_word ? "" : "not "))
        end
        void'(slew_reads.pop_front());
      end
    endfunction

    // APB monitor: pslverr, read data of plain registers, writes and commands
    function void monitor_apb(longint cycle);
      int unsigned addr;
      bit ok_addr;
      if (!(s.psel === 1'b1 && s.penable === 1'b1)) begin
        `GQ_CHECK(s.prdata === 32'h0, $sformatf("%s c%0d: prdata %08x outside an access phase",
                                                name, cycle, s.prdata))
        return;
      end
      if (s.pready !== 1'b1) return;
      last_access_cycle = cycle;
      addr = {s.paddr[11:2], 2'b00};
      ok_addr = (s.paddr[1:0] == 2'b00) && gq_reg_map::mapped(addr);
      `GQ_CHECK(s.pslverr === !ok_addr, $sformatf(
                "%s c%0d: pslverr=%b for %s 0x%03x",
                name,
                cycle,
                s.pslverr,
                s.pwrite ? "write" : "read",
                s.paddr
                ))
      if (!ok_addr) begin
        if (s.pwrite !== 1'b1) begin
          `GQ_CHECK(s.prdata === 32'h0, $sformatf(
                                            "%s c%0d: read of bad address 0x%03x returned %08x",
                                            name, cycle, s.paddr, s.prdata))
        end
        return;
      end
      if (s.pwrite !== 1'b1) begin
        if (shadow.exists(addr) && shadow_known[addr]) begin
          `GQ_CHECK(s.prdata === (shadow[addr] & gq_reg_map::regs[addr].mask),
                    $sformatf("%s c%0d: read %s = %08x, expected %08x", name, cycle,
                              gq_reg_map::regs[addr].name, s.prdata,
                              shadow[addr] & gq_reg_map::regs[addr].mask))
        end
        if (gq_reg_map::regs[addr].access == ACC_WO || addr < 'h008) begin
          `GQ_CHECK(s.prdata === gq_reg_map::regs[addr].reset,
                    $sformatf("%s c%0d: read %s = %08x, expected %08x", name, cycle,
                              gq_reg_map::regs[addr].name, s.prdata, gq_reg_map::regs[addr].reset))
        end
        if (addr == A_TIME_STATE) begin
          gq_slew_read_t r;
          `GQ_CHECK(
              s.prdata[TS_LOCAL_VALID] === s.tod_valid && s.prdata[TS_DRIVING] === s.tbus_out.valid && s.prdata[7:4] === s.tod_epoch && s.prdata[3] === 1'b0 && s.prdata[31:8] === '0,
              $sformatf("%s c%0d: TIME_STATE %08x with tod_valid %b driving %b epoch %0d", name,
                        cycle, s.prdata, s.tod_valid, s.tbus_out.valid, s.tod_epoch))
          r.word   = cycle + 7;
          r.active = s.prdata[TS_SLEW_ACTIVE];
          slew_reads.push_back(r);
        end
        return;
      end
      if (gq_reg_map::regs[addr].access == ACC_RW) begin
        wr_pending = 1'b1;
        wr_addr = addr;
        wr_data = s.pwdata & gq_reg_map::regs[addr].mask;
        wr_strb = s.pstrb;
        if (addr == A_CTRL) ctrl_write(cycle, s.pwdata, s.pstrb);
      end else if (addr == A_TIME_CMD) begin
        if (s.pstrb[0]) time_command(cycle, s.pwdata);
      end else if (addr == A_EVQ_POP) begin
        evq.pop();
      end
    endfunction

    function void ctrl_write(longint cycle, logic [31:0] data, logic [3:0] strb);
      bit new_drive;
      new_drive = strb[0] ? data[CTRL_DRIVE_EN] : shadow[A_CTRL][CTRL_DRIVE_EN];
      if (trace) $display("[trace] %s c%0d: CTRL %02x", name, cycle, data[4:0]);
      if (!new_drive && s.tbus_out.valid === 1'b1) stop_deadline = cycle + 1;
      if (new_drive && !shadow[A_CTRL][CTRL_DRIVE_EN]) drive_rise = cycle + 1;
    endfunction

    function void time_command(longint cycle, logic [31:0] data);
      bit servo;
      bit set_cmd;
      bit step_cmd;
      bit slew_cmd;
      bit drive_req;
      longint word;
      logic [EPOCH_W-1:0] base;
      if (trace)
        $display("[trace] %s c%0d: TIME_CMD %02x, driving %0d", name, cycle, data[4:0], driving);
      servo = shadow[A_CTRL][CTRL_SERVO_EN];
      drive_req = shadow[A_CTRL][CTRL_DRIVE_EN];
      sw_cmd_bits[cycle+TOD_CMD_MAX] = data[4:0];
      set_cmd = data[CMD_SET_TIME];
      step_cmd = data[CMD_STEP] && !set_cmd && !servo;
      slew_cmd = data[CMD_SLEW] && !set_cmd && !data[CMD_STEP] && !servo;
      word = cycle + TOD_CMD_MAX;

      // A set-time on an instance that does not drive starts from tod_epoch of cycle a + 1, or from
      // the epoch field of SET_SEC_HI without valid time; no load reaches tod_* between a and a + 1
      // in these tests, so cycle a is used
      base = set_time_epoch(s.tod_valid === 1'b1, s.tod_epoch, shadow[A_SET_SEC_HI]) - 1'b1;
      if (data[CMD_SNAPSHOT]) begin
        snap_taken  = 1'b1;
        snap_sample = s;
      end
      if (set_cmd && drive_req) begin
        gq_load_cmd_t c;
        c.is_set = 1'b1;
        c.value.sec = {shadow[A_SET_SEC_HI][15:0], shadow[A_SET_SEC_LO]};
        c.value.ns = shadow[A_SET_NS][29:0];
        c.value.frac = {shadow[A_SET_FRAC], 8'h00};
        c.offset = '0;
        c.base_epoch = base;
        c.access = cycle;
        c.word = word;
        load_q.push_back(c);
      end
      if (step_cmd) begin
        gq_load_cmd_t c;
        c.is_set = 1'b0;
        c.value = '0;
        c.offset.sec = {shadow[A_STEP_SEC_HI][15:0], shadow[A_STEP_SEC_LO]};
        c.offset.ns = shadow[A_STEP_NS][29:0];
        c.offset.frac = shadow[A_STEP_FRAC];
        c.base_epoch = base;
        c.access = cycle;
        c.word = word;
        load_q.push_back(c);
      end
      if (slew_cmd) begin
        int unsigned shift;
        logic [63:0] offset;
        logic [63:0] scaled;
        gq_slew_cmd_t c;
        shift = shadow[A_SLEW_SHIFT][4:0];
        if (shift > 24) shift = 24;
        offset   = {shadow[A_SLEW_HI], shadow[A_SLEW_LO]};
        scaled   = offset << (24 - shift);
        c.step   = scaled[INCR_W-1:0];
        c.count  = 64'd1 << shift;
        c.offset = longint'(offset);
        c.word   = word;
        slew_q.push_back(c);
      end
      if (data[CMD_INCR] && !servo) begin
        gq_freq_cmd_t c;
        c.value = {shadow[A_INCR_HI][15:0], shadow[A_INCR_LO]};
        c.word  = word;
        freq_q.push_back(c);
      end
    endfunction

    function void monitor_pps_in(longint cycle);
      // Edges count from the first cycle after reset, with the level of the last reset cycle
      if (s.pps_in === 1'b1 && prev_s.pps_in === 1'b0) begin
        logic [255:0] rec;
        rec = pps_record(s.tod_valid === 1'b1, s.tod_epoch, s.tod_sec, s.tod_ns, s.tod_frac);
        last_capture = rec;
        last_pps_edge_cycle = cycle;
        void'(evq.push(rec));
        cnt_pps_in++;
        pps_captures++;
      end
    endfunction
  endclass

  // All instances of one harness, stepped together at every falling edge
  class gq_time_env;
    gq_time_port        ports                [];
    longint             cycle;
    bit                 check_equal;
    bit                 check_single_driver;
    bit                 handover_at[longint];
    int unsigned        equal_checks;
    virtual gq_port_vif clk_vif;

    function new();
      cycle = 0;
      equal_checks = 0;
    endfunction

    function void add(virtual gq_port_vif port, virtual gq_apb_vif apb);
      gq_time_port p;
      p = new(ports.size(), port, apb);
      ports = new[ports.size() + 1] (ports);
      ports[ports.size()-1] = p;
      if (ports.size() == 1) clk_vif = port;
      check_equal = ports.size() > 1;
      check_single_driver = ports.size() > 1;
    endfunction

    task run();
      virtual gq_port_vif first = clk_vif;
      forever begin
        @(negedge first.clk);
        cycle++;
        foreach (ports[i]) ports[i].sample();
        foreach (ports[i]) ports[i].step(cycle, handover_at);
        if (handover_at.exists(cycle - 4)) handover_at.delete(cycle - 4);
        if (gq_time_port::change_at.exists(cycle - 4)) gq_time_port::change_at.delete(cycle - 4);
        if (check_equal) check_instances();
      end
    endtask

    // Every valid local time of the chip is the same
    function void check_instances();
      int first;
      int drivers;
      first   = -1;
      drivers = 0;
      foreach (ports[i]) begin
        if (ports[i].s.tbus_out.valid === 1'b1) drivers++;
        if (ports[i].s.tod_valid !== 1'b1) continue;
        if (first < 0) begin
          first = i;
          continue;
        end
        equal_checks++;
        `GQ_CHECK(
            ports[i].s.tod_epoch === ports[first].s.tod_epoch &&
                         ports[i].s.tod_sec === ports[first].s.tod_sec &&
                         ports[i].s.tod_ns === ports[first].s.tod_ns &&
                         ports[i].s.tod_frac === ports[first].s.tod_frac,
            $sformatf(
            "c%0d: port%0d e%0d %0d.%09d+%08x differs from port%0d e%0d %0d.%09d+%08x",
            cycle,
            i,
            ports[i].s.tod_epoch,
            ports[i].s.tod_sec,
            ports[i].s.tod_ns,
            ports[i].s.tod_frac,
            first,
            ports[first].s.tod_epoch,
            ports[first].s.tod_sec,
            ports[first].s.tod_ns,
            ports[first].s.tod_frac
            ));
      end
      if (check_single_driver)
        `GQ_CHECK(drivers <= 1, $sformatf("c%0d: %0d instances drive the bus", cycle, drivers));
    endfunction

    task wait_cycles(int n);
      virtual gq_port_vif first = clk_vif;
      repeat (n) @(negedge first.clk);
    endtask
  endclass

endpackage
