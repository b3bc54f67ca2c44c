// Frame path monitors, scoreboard and software model

package gq_frame_env_pkg;
  import gq_pkg::*;
  import gq_tb_pkg::*;
  import gq_frame_pkg::*;
  import gq_port_model_pkg::*;

  localparam int unsigned HIST = 16384;
  localparam int unsigned SERVO_COUNTERS_FIRST = CNT_SERVO_OUTLIER;
  localparam int unsigned SERVO_COUNTERS_LAST = CNT_SERVO_MEAS_DROP;

  // Egress frame whose insert or event waits for the read of the role and enables
  class gq_tx_action;
    gq_tx_exp              x;
    bit                    err;
    gq_tod_sample_t        tod;
    logic           [ 1:0] lane;
    logic           [15:0] pcs;
    longint                last_cycle;
  endclass

  // A tx_in frame as it left tx_out: beats, cycles and sideband
  class gq_tx_seen;
    gq_tx_exp               x;
    gq_bytes_t              data;
    longint                 cycles   [$];
    logic      [KEEP_W-1:0] keep     [$];
    bit                     err;
    bit                     user_ok;
    bit                     ready_ok;
  endclass

  class gq_frame_env;
    virtual gq_apb_vif apb_vif;
    virtual gq_axis_vif #(.USER_W(RX_IN_USER_W)) rx_in;
    virtual gq_axis_vif #(.USER_W(RX_OUT_USER_W)) rx_out;
    virtual gq_axis_vif #(.USER_W(TX_IN_USER_W)) tx_in;
    virtual gq_axis_vif #(.USER_W(TX_OUT_USER_W)) tx_out;
    virtual gq_port_vif port;

    gq_apb_driver apb;
    std::semaphore apb_lock;
    gq_phy_model phy;
    gq_rx_driver rxd;
    gq_tx_driver txd;
    gq_port_model model;
    gq_pcap_writer pcap;
    string test_name;
    string pcap_path = "";

    longint cycle = 0;
    realtime edge_time = -1.0;
    gq_tod_sample_t tod_hist[HIST];
    bit txo_ready_hist[HIST];

    // sinks
    int unsigned rx_ready_pct = 100;
    int unsigned tx_ready_pct = 100;
    gq_ready_spec rx_ready;
    gq_ready_spec tx_ready;
    longint rx_stall_from = -1;
    longint rx_stall_to = -1;
    longint tx_stall_from = -1;
    longint tx_stall_to = -1;

    // reset and sideband drive
    int unsigned reset_left = 0;
    bit rst_cur = 0;
    bit in_reset_seen = 0;
    int unsigned reset_count = 0;
    longint reset_end_cycle = -1;
    bit reset_outputs_ok = 1;
    event reset_released;
    bit start_reset_armed = 0;
    int unsigned start_reset_delay = 0;
    int unsigned start_reset_cycles = 0;
    longint start_reset_cycle = -1;
    longint start_reset_beat = -1;
    logic [1:0] lane_cur = 0;
    logic [15:0] pcs_cur = 0;
    bit fixed_tx_ts = 0;
    logic [1:0] fixed_lane = 0;
    logic [15:0] fixed_pcs = 0;

    // frame assembly
    gq_frame txi_cur;
    bit txo_active = 0;
    gq_bytes_t txo_data;
    longint txo_cycles[$];
    logic [KEEP_W-1:0] txo_keep[$];
    gq_tod_sample_t txo_tod;
    logic [1:0] txo_lane;
    logic [15:0] txo_pcs;
    bit txo_user_ok = 1;
    longint gapped_first[$];
    longint gapped_last[$];
    longint rx_mismatch_frames = 0;
    bit rx_beat_bad = 0;

    // CTRL, domain and identity writes not yet in effect, and egress outcomes waiting for their
    // read cycle
    longint ctrl_due[$];
    logic [31:0] ctrl_value[$];
    longint ident_due[$];
    logic [11:0] ident_addr[$];
    logic [31:0] ident_value[$];
    gq_tx_action tx_actions[$];
    longint ctrl_last_effect = -1;
    int unsigned rxi_starts = 0;
    longint rxi_start_cycle = -1;
    int unsigned txi_starts = 0;
    longint txi_start_cycle = -1;
    int unsigned txo_ends = 0;
    longint txo_end_cycle = -1;
    int unsigned irq_rises = 0;
    longint irq_rise_cycle = -1;
    bit irq_last = 0;

    // software side
    gq_event_t ev_seen[$];
    bit drain_on = 0;
    bit drain_busy = 0;
    logic [31:0] ctrl_shadow = 0;
    logic [31:0] counter_value[CNT_N];
    int unsigned expect_min[gq_counter_e];

    // statistics
    longint sync_log_total = 0;
    longint drops_seen = 0;
    int unsigned servo_events = 0;
    int unsigned rx_frames_out = 0;
    int unsigned tx_frames_out = 0;
    int unsigned inj_frames_out = 0;
    int unsigned tx_latency_checked = 0;
    int unsigned tx_gapped_latency_checked = 0;
    int unsigned job_order_checked = 0;
    int unsigned rx_beats_checked = 0;

    // tx_in frames as they left, kept while a test asks for them
    bit keep_tx_seen = 0;
    gq_tx_seen tx_seen[$];

    function new(string test_name, virtual gq_apb_vif apb_vif,
                 virtual gq_axis_vif #(.USER_W(RX_IN_USER_W)) rx_in,
                 virtual gq_axis_vif #(.USER_W(RX_OUT_USER_W)) rx_out,
                 virtual gq_axis_vif #(.USER_W(TX_IN_USER_W)) tx_in,
                 virtual gq_axis_vif #(.USER_W(TX_OUT_USER_W)) tx_out, virtual gq_port_vif port);
      string path;
      this.test_name = test_name;
      this.apb_vif = apb_vif;
      this.rx_in = rx_in;
      this.rx_out = rx_out;
      this.tx_in = tx_in;
      this.tx_out = tx_out;
      this.port = port;
      apb = new(apb_vif);
      apb_lock = new(1);
      phy = new();
      rxd = new(rx_in, phy);
      txd = new(tx_in);
      model = new();
      pcap = new();
      if ($value$plusargs("PCAP=%s", path)) begin
        int slash = -1;
        for (int i = 0; i < path.len(); i++) if (path[i] == "/") slash = i;
        if (slash > 0) void'($system({"mkdir -p ", path.substr(0, slash - 1)}));
        pcap_path = path;
        pcap.open(path);
      end
      void'($value$plusargs("TRACE_FROM=%d", trace_from));
      void'($value$plusargs("TRACE_TO=%d", trace_to));
    endfunction

    // Start the monitors and drivers with the instance in reset
    task automatic start(int unsigned reset_cycles = 8);
      int unsigned seed;
      int unsigned power_up_edges;
      if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
      // Take the power-up reset in clock edges from +POWER_UP_RESET. rst_n is low from time
      // zero, so the drive below holds it for the edges after the first.
      if ($value$plusargs("POWER_UP_RESET=%d", power_up_edges)) begin
        gq_report::check(power_up_edges >= 1, "+POWER_UP_RESET gives at least one edge");
        reset_cycles = (power_up_edges > 0) ? power_up_edges - 1 : 0;
        gq_report::info($sformatf("power-up reset of %0d clock edges", power_up_edges));
      end
      // Assert reset and idle the stream and port inputs from time zero
      // These inputs are driven with plain assignments, never through a clocking block. A
      // clocking block drive that repeats the block's previous value is skipped by Verilator,
      // and that value starts random, so a signal also set directly could stay stuck.
      port.rst_n = 1'b0;
      port.tx_ts_lane = '0;
      port.tx_ts_pcs = '0;
      port.pps_in = 1'b0;
      rx_out.tready = 1'b0;
      tx_out.tready = 1'b0;
      apb.idle();
      rst_cur = 0;
      reset_left = reset_cycles;
      begin_reset();
      fork
        monitor();
        rxd.run();
        txd.run();
        drain_loop();
      join_none
      wait_cycles(reset_cycles + 2);
    endtask

    task automatic wait_cycles(int unsigned n);
      repeat (n) @(port.cb);
    endtask

    // Cycle monitor: every port is sampled here, in one place
    task automatic monitor();
      forever begin
        @(port.cb);
        edge_time = $realtime;
        cycle++;
        sample ();
        drive_next();
      end
    endtask

    // Cycle of the clock edge that the calling process has just woken on
    function longint now_cycle();
      return ($realtime == edge_time) ? cycle : cycle + 1;
    endfunction

    function gq_tod_sample_t tod_at(longint c);
      return tod_hist[c%HIST];
    endfunction

    function void begin_reset();
      model.reset();
      txi_cur = null;
      txo_active = 0;
      txo_data.delete();
      txo_cycles.delete();
      txo_keep.delete();
      gapped_first.delete();
      gapped_last.delete();
      ev_seen.delete();
      ctrl_due.delete();
      ctrl_value.delete();
      ident_due.delete();
      ident_addr.delete();
      ident_value.delete();
      tx_actions.delete();
      sync_log_total = 0;
      drops_seen = 0;
      ctrl_shadow = 0;
      phy.lane_time = model.cfg.lane_time;
      reset_outputs_ok = 1;
      reset_count++;
    endfunction

    longint trace_from = -1;
    longint trace_to   = -1;

    function void trace();
      gq_rx_in_user_t u = rx_in.cb.tuser;
      if (cycle < trace_from || cycle > trace_to) return;
      $display(
          "trace %0d rst %0d | rx_in v%0d r%0d s%0d l%0d | rx_out v%0d r%0d l%0d model %0d/%0d | tx_in v%0d r%0d l%0d u%0d | tx_out v%0d r%0d l%0d u%0d",
          cycle, rst_cur, rx_in.cb.tvalid, rx_in.cb.tready, u.start, rx_in.cb.tlast,
          rx_out.cb.tvalid, rx_out.cb.tready, rx_out.cb.tlast, model.rxb.pending.size(),
          model.rxb.buffer.size(), tx_in.cb.tvalid, tx_in.cb.tready, tx_in.cb.tlast,
          tx_in.cb.tuser, tx_out.cb.tvalid, tx_out.cb.tready, tx_out.cb.tlast, tx_out.cb.tuser);
    endfunction

    function void sample ();
      gq_tod_sample_t tod;
      trace();
      tod.valid = port.cb.tod_valid;
      tod.epoch = port.cb.tod_epoch;
      tod.sec = port.cb.tod_sec;
      tod.ns = port.cb.tod_ns;
      tod.frac = port.cb.tod_frac;
      tod_hist[cycle%HIST] = tod;
      txo_ready_hist[cycle%HIST] = tx_out.cb.tready;
      if (!rst_cur) begin
        logic [8:0] high = {
          rx_in.cb.tready,
          tx_in.cb.tready,
          rx_out.cb.tvalid,
          tx_out.cb.tvalid,
          apb_vif.cb.pready,
          port.cb.tod_valid,
          port.cb.tbus_out.valid,
          port.cb.pps_out,
          port.cb.irq
        };
        // state outputs may follow one cycle after rst_n falls
        if (!in_reset_seen) high[3:0] = '0;
        if (high != '0 && reset_outputs_ok) begin
          reset_outputs_ok = 0;
          gq_report::info($sformatf(
                          "in reset at cycle %0d: {rx_in_tready, tx_in_tready, rx_out_tvalid, tx_out_tvalid, pready, tod_valid, tbus_out_valid, pps_out, irq} = %b",
                          cycle,
                          high
                          ));
        end
        in_reset_seen = 1;
        return;
      end
      if (in_reset_seen) begin
        in_reset_seen   = 0;
        reset_end_cycle = cycle;
        gq_report::check(reset_outputs_ok,
                         "every tready, tvalid, pready and state output is low during reset");
        gq_report::check(rx_in.cb.tready === 1'b1 && tx_in.cb.tready === 1'b1,
                         "rx_in_tready and tx_in_tready are high in the first cycle after reset");
      end
      gq_report::check(rx_in.cb.tready === 1'b1 || !rx_in.cb.tvalid, $sformatf(
                       "rx_in_tready low out of reset at cycle %0d", cycle));
      if (port.cb.irq === 1'b1 && !irq_last) begin
        irq_rises++;
        irq_rise_cycle = cycle;
      end
      irq_last = port.cb.irq === 1'b1;
      apply_ctrl();
      apply_ident();
      run_tx_actions();
      sample_rx(tod);
      model.rx_request_step(cycle);
      sample_tx_in();
      sample_tx_out(tod);
    endfunction

    function string cut_note(bit cut);
      if (cut) return ", cut";
      return "";
    endfunction

    // Ingress input and the exact buffer model on rx_out
    function void sample_rx(gq_tod_sample_t tod);
      gq_rx_beat exp;
      bit ready = rx_out.cb.tready;
      bit valid = rx_out.cb.tvalid;
      if (rx_in.cb.tvalid && rx_in.cb.tready && rx_in.cb.tuser[RX_IN_USER_W-1]) begin
        rxi_starts++;
        rxi_start_cycle = cycle;
        if (start_reset_armed) begin
          start_reset_armed = 0;
          start_reset_beat  = cycle;
          start_reset_cycle = cycle + start_reset_delay;
        end
      end
      if (rx_in.cb.tvalid && rx_in.cb.tready)
        model.rx_beat(cycle, rx_in.cb.tdata, rx_in.cb.tkeep, rx_in.cb.tlast, rx_in.cb.tuser, tod);
      model.rx_enter(cycle);
      exp = (model.rxb.buffer.size() > 0) ? model.rxb.buffer[0] : null;
      if (exp == null) begin
        if (valid)
          gq_report::error($sformatf("rx_out_tvalid high with nothing due, cycle %0d", cycle));
        return;
      end
      if (!valid) begin
        // keep the beat so that the later beats still line up
        gq_report::error(
            $sformatf("rx_out_tvalid low while a beat of %s is due, cycle %0d", exp.ctx.name, cycle
            ));
        return;
      end else begin
        gq_rx_out_user_t seen = rx_out.cb.tuser;
        gq_rx_out_user_t want = exp.last ? exp.user : '0;
        bit data_ok = rx_out.cb.tdata === exp.data && rx_out.cb.tkeep === exp.keep &&
            rx_out.cb.tlast === exp.last;
        bit user_ok;
        if (exp.cls_unchecked) begin
          seen.cls = '0;
          want.cls = '0;
        end
        user_ok = seen === want;
        rx_beats_checked++;
        gq_report::check(data_ok, $sformatf(
                         "rx_out beat of %s at cycle %0d: data/keep/last differ (last %0d, want %0d)",
                         exp.ctx.name,
                         cycle,
                         rx_out.cb.tlast,
                         exp.last
                         ));
        if (!user_ok) begin
          gq_report::error($sformatf(
                           "rx_out tuser at cycle %0d (beat %0d%s): seen err %0d valid %0d epoch %0d ts %s cls %h, want err %0d valid %0d epoch %0d ts %s cls %h",
                           cycle,
                           exp.index,
                           cut_note(
                               exp.cut
                           ),
                           seen.err,
                           seen.ts_valid,
                           seen.epoch,
                           ts_str(
                               seen.ts
                           ),
                           seen.cls,
                           want.err,
                           want.ts_valid,
                           want.epoch,
                           ts_str(
                               want.ts
                           ),
                           want.cls
                           ));
        end else begin
          gq_report::check(1'b1, "rx_out tuser");
        end
      end
      if (ready) begin
        void'(model.rxb.buffer.pop_front());
        if (exp.last) rx_frames_out++;
      end
    endfunction

    // tx_in_tready may fall only for tx_out backpressure or a filled frame
    function void check_tx_ready();
      bit calm = model.inj_q.size() == 0 && cycle > 2 * D_TX + 4;
      for (longint c = cycle - 2 * D_TX - 4; calm && c <= cycle; c++)
      if (!txo_ready_hist[c%HIST]) calm = 0;
      if (calm && tx_in.cb.tready !== 1'b1)
        gq_report::error(
            $sformatf(
            "tx_in_tready low at cycle %0d with tx_out ready and no filled frame due", cycle));
    endfunction

    function void sample_tx_in();
      gq_tx_in_user_t user = tx_in.cb.tuser;
      bit last = tx_in.cb.tlast;
      check_tx_ready();
      if (!(tx_in.cb.tvalid && tx_in.cb.tready)) return;
      if (model.tx_resync) begin
        if (last) model.tx_resync = 0;
        return;
      end
      if (txi_cur == null) begin
        txi_cur = new($sformatf("tx_in frame at cycle %0d", cycle));
        txi_cur.tmpl = user.tmpl;
        txi_cur.ts_req = user.ts_req;
        txi_starts++;
        txi_start_cycle = cycle;
      end else if (cycle != txi_cur.beat_cycle[$] + 1) begin
        txi_cur.gap_free = 0;
      end
      gq_report::check(keep_ok(tx_in.cb.tkeep, last), "tx_in tkeep is legal");
      append_beat(txi_cur.data, tx_in.cb.tdata, tx_in.cb.tkeep);
      txi_cur.beat_cycle.push_back(cycle);
      if (last) begin
        txi_cur.err = user.err;
        if (!txi_cur.gap_free && may_hold(txi_cur.data)) begin
          gapped_first.push_back(txi_cur.beat_cycle[0]);
          gapped_last.push_back(cycle);
          if (gapped_first.size() > 64) begin
            void'(gapped_first.pop_front());
            void'(gapped_last.pop_front());
          end
        end
        model.tx_in_frame(txi_cur, cycle);
        txi_cur = null;
      end
    endfunction

    function void sample_tx_out(gq_tod_sample_t tod);
      bit last = tx_out.cb.tlast;
      logic [TX_OUT_USER_W-1:0] user = tx_out.cb.tuser;
      if (!(tx_out.cb.tvalid && tx_out.cb.tready)) return;
      if (!txo_active) begin
        txo_active = 1;
        txo_data.delete();
        txo_cycles.delete();
        txo_keep.delete();
        txo_tod = tod;
        txo_lane = lane_cur;
        txo_pcs = pcs_cur;
        txo_user_ok = 1;
      end
      if (!last && user !== '0) txo_user_ok = 0;
      gq_report::check(keep_ok(tx_out.cb.tkeep, last), $sformatf(
                       "tx_out tkeep legal at cycle %0d", cycle));
      append_beat(txo_data, tx_out.cb.tdata, tx_out.cb.tkeep);
      txo_cycles.push_back(cycle);
      txo_keep.push_back(tx_out.cb.tkeep);
      if (last) begin
        txo_active = 0;
        txo_ends++;
        txo_end_cycle = cycle;
        gq_report::check(txo_user_ok, "tx_out_tuser is zero before the last beat");
        tx_frame_out(user[0]);
      end
    endfunction

    // Match one frame from tx_out against the two ordered expectations
    function void tx_frame_out(bit err_seen);
      gq_tx_exp x = null;
      bit first = model.tx_first_out;
      model.tx_first_out = 0;
      tx_frames_out++;
      if (model.pass_q.size() > 0 && bytes_equal(txo_data, model.pass_q[0].data)) begin
        x = model.pass_q.pop_front();
      end else begin
        foreach (model.inj_q[i]) begin
          if (bytes_equal(txo_data, model.inj_q[i].data)) begin
            x = model.inj_q[i];
            check_job_order(i);
            model.inj_q.delete(i);
            break;
          end
        end
      end
      if (x == null) begin
        x = report_tx_mismatch();
        if (x == null) return;
      end else begin
        gq_report::check(1'b1, "tx_out frame content");
      end
      gq_report::check(err_seen === (x.err | first), $sformatf(
                       "tx_out %s error flag %0d, want %0d", x.name, err_seen, x.err | first));
      if (x.injected) inj_frames_out++;
      else check_tx_latency(x);
      if (keep_tx_seen && !x.injected) keep_seen(x, err_seen);
      write_pcap(x);
      begin
        gq_tx_action a = new();
        a.x = x;
        a.err = x.err | first;
        a.tod = txo_tod;
        a.lane = txo_lane;
        a.pcs = txo_pcs;
        a.last_cycle = cycle;
        tx_actions.push_back(a);
      end
    endfunction

    // Keep the frame as it left, with tx_out_tready over the whole of its passage
    function void keep_seen(gq_tx_exp x, bit err_seen);
      gq_tx_seen seen = new();
      seen.x = x;
      seen.data = txo_data;
      seen.cycles = txo_cycles;
      seen.keep = txo_keep;
      seen.err = err_seen;
      seen.user_ok = txo_user_ok;
      seen.ready_ok = x.in_cycle.size() > 0 && cycle - x.in_cycle[0] < HIST;
      if (seen.ready_ok)
        for (longint c = x.in_cycle[0]; c <= cycle; c++)
        if (!txo_ready_hist[c%HIST]) seen.ready_ok = 0;
      tx_seen.push_back(seen);
    endfunction

    // Egress outcomes act with the role and enables of CAPTURE_LAT cycles after the last beat
    function void run_tx_actions();
      while (tx_actions.size() > 0 && tx_actions[0].last_cycle + CAPTURE_LAT <= cycle) begin
        gq_tx_action a = tx_actions.pop_front();
        model.tx_out_frame(a.x, a.err, a.tod, a.lane, a.pcs, a.last_cycle);
      end
    endfunction

    // A CTRL write takes effect in the cycle after its access phase
    function void apply_ctrl();
      while (ctrl_due.size() > 0 && ctrl_due[0] <= cycle) begin
        logic [31:0] data = ctrl_value.pop_front();
        gq_cfg_model c = model.cfg;
        void'(ctrl_due.pop_front());
        c.drive_en  = data[CTRL_DRIVE_EN];
        c.servo_en  = data[CTRL_SERVO_EN];
        c.hw_fup_en = data[CTRL_HW_FUP_EN];
        model.age(cycle);
        model.set_role(gq_role_e'(data[1:0]), cycle);
      end
    endfunction

    // Domain and identity writes take effect in the cycle after their access phase too
    function void apply_ident();
      while (ident_due.size() > 0 && ident_due[0] <= cycle) begin
        logic [11:0] addr = ident_addr.pop_front();
        logic [31:0] data = ident_value.pop_front();
        gq_cfg_model c = model.cfg;
        void'(ident_due.pop_front());
        case (addr)
          REG_PORT_ID_HI: c.port_id[79:48] = data;
          REG_PORT_ID_LO: c.port_id[47:16] = data;
          REG_PORT_NUM: c.port_id[15:0] = data[15:0];
          REG_PARENT_ID_HI: c.parent_id[79:48] = data;
          REG_PARENT_ID_LO: c.parent_id[47:16] = data;
          REG_PARENT_NUM: c.parent_id[15:0] = data[15:0];
          default: c.domain = data[7:0];
        endcase
      end
    endfunction

    function void write_pcap(gq_tx_exp x);
      gq_pm_t p = parse_frame(txo_data);
      if (x.err) return;
      if (x.injected || (p.ptp && !p.malformed && p.msg_type == MSG_DELAY_REQ))
        pcap.write(txo_data, cycle);
    endfunction

    // Explain a frame that matches nothing, against the nearest expectation
    function gq_tx_exp report_tx_mismatch();
      gq_pm_t   p = parse_frame(txo_data);
      gq_tx_exp x;
      gq_report::error(
          $sformatf(
          "tx_out frame at cycle %0d matches no expected frame: %s", cycle, bytes_hex(txo_data, 96)
          ));
      foreach (model.inj_q[i]) begin
        gq_pm_t q = parse_frame(model.inj_q[i].data);
        if (q.msg_type == p.msg_type && q.seq == p.seq && q.ptp == p.ptp) begin
          gq_report::info($sformatf(
                          "  nearest %s: corr seen %h want %h, body ts seen %h want %h, csum seen %h want %h",
                          model.inj_q[i].name,
                          p.corr,
                          q.corr,
                          p.body_ts,
                          q.body_ts,
                          p.csum,
                          q.csum
                          ));
          x = model.inj_q[i];
          model.inj_q.delete(i);
          return x;
        end
      end
      if (model.pass_q.size() > 0) begin
        gq_pm_t q = parse_frame(model.pass_q[0].data);
        gq_report::info($sformatf(
                        "  head of tx_in order %s: %s",
                        model.pass_q[0].name,
                        bytes_hex(
                            model.pass_q[0].data, 96
                        )
                        ));
        gq_report::info($sformatf(
                        "  corr in %h seen %h want %h, csum seen %h want %h, abort %0d, gap-free %0d, beats in at %p",
                        model.pass_q[0].base_corr,
                        p.corr,
                        q.corr,
                        p.csum,
                        q.csum,
                        model.pass_q[0].err,
                        model.pass_q[0].gap_free,
                        model.pass_q[0].in_cycle
                        ));
        return model.pass_q.pop_front();
      end
      return null;
    endfunction

    // Filled frames leave in job order. Jobs that the model made within JOB_ORDER_SLACK cycles
    // of each other can reach the store in either order, so only jobs further apart are ranked.
    localparam int unsigned JOB_ORDER_SLACK = TPL_PATH_MAX + CAPTURE_LAT + 8;

    function void check_job_order(int index);
      gq_tx_exp x = model.inj_q[index];
      for (int k = 0; k < index; k++) begin
        if (model.inj_q[k].job_cycle + JOB_ORDER_SLACK < x.job_cycle) begin
          gq_report::error($sformatf(
                           "filled %s (job at cycle %0d) left tx_out ahead of %s (job at cycle %0d)",
                           x.name,
                           x.job_cycle,
                           model.inj_q[k].name,
                           model.inj_q[k].job_cycle
                           ));
          return;
        end
      end
      job_order_checked++;
      gq_report::check(1'b1, "filled frame in job order");
    endfunction

    // Fixed latency with tx_out ready all the way, for a gap-free frame and for a gapped one
    // whose header stack can never be held
    function void check_tx_latency(gq_tx_exp x);
      longint c0;
      if (x.in_cycle.size() != txo_cycles.size()) return;
      if (!x.gap_free && may_hold(x.data)) return;
      c0 = x.in_cycle[0];
      if (cycle - c0 > HIST - 64) return;
      for (longint c = c0; c <= cycle; c++) if (!txo_ready_hist[c%HIST]) return;
      foreach (gapped_first[i]) begin
        if (gapped_last[i] >= c0 - D_TX && gapped_first[i] < c0) return;
      end
      if (reset_end_cycle >= 0 && c0 - reset_end_cycle < D_TX) return;
      tx_latency_checked++;
      if (!x.gap_free) tx_gapped_latency_checked++;
      foreach (txo_cycles[i]) begin
        if (txo_cycles[i] != x.in_cycle[i] + D_TX) begin
          gq_report::error($sformatf(
                           "tx latency of %s beat %0d: in %0d out %0d, want D_TX = %0d",
                           x.name,
                           i,
                           x.in_cycle[i],
                           txo_cycles[i],
                           D_TX
                           ));
          return;
        end
      end
      gq_report::check(1'b1, "tx latency");
    endfunction

    // Drive reset, the transmit sideband and both sinks for the next cycle
    function void drive_next();
      bit r;
      if (start_reset_cycle == cycle + 1) begin
        reset_left = start_reset_cycles;
        start_reset_cycle = -1;
      end
      if (reset_left > 0) begin
        reset_left--;
        port.rst_n <= 1'b0;
        if (rst_cur) begin_reset();
        rst_cur = 0;
      end else begin
        port.rst_n <= 1'b1;
        if (!rst_cur)->reset_released;
        rst_cur = 1;
      end
      if (fixed_tx_ts) begin
        lane_cur = fixed_lane;
        pcs_cur  = fixed_pcs;
      end else begin
        phy.random_start(lane_cur, pcs_cur);
      end
      port.tx_ts_lane <= lane_cur;
      port.tx_ts_pcs  <= pcs_cur;
      r = (rx_ready != null) ? rx_ready.next() : chance(rx_ready_pct);
      if (cycle + 1 >= rx_stall_from && cycle + 1 <= rx_stall_to) r = 0;
      rx_out.tready <= r;
      r = (tx_ready != null) ? tx_ready.next() : chance(tx_ready_pct);
      if (cycle + 1 >= tx_stall_from && cycle + 1 <= tx_stall_to) r = 0;
      tx_out.tready <= r;
    endfunction

    // Reset of the instance for a number of cycles
    task automatic reset_dut(int unsigned cycles = 4);
      bit was_on = drain_on;
      drain_on = 0;
      while (drain_busy) @(port.cb);
      apb_lock.get(1);
      reset_left = cycles;
      @(reset_released);
      apb_lock.put(1);
      drain_on = was_on;
    endtask

    // Reset of the instance for a number of cycles from a number of cycles after the next start
    // beat on rx_in. The caller keeps the APB idle until the reset is released.
    function void arm_start_reset(int unsigned delay, int unsigned cycles);
      gq_report::check(delay >= 1 && cycles >= 1,
                       "a reset after a start beat is one cycle or more");
      start_reset_delay  = delay;
      start_reset_cycles = cycles;
      start_reset_armed  = 1;
    endfunction

    // APB with the lock, and the configuration mirror
    task automatic reg_write(logic [11:0] addr, logic [31:0] data);
      apb_lock.get(1);
      apb.write(addr, data);
      apb_lock.put(1);
      mirror(addr, data);
    endtask

    task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
      apb_lock.get(1);
      apb.read(addr, data);
      apb_lock.put(1);
    endtask

    function void mirror(logic [11:0] addr, logic [31:0] data);
      gq_cfg_model c = model.cfg;
      case (addr)
        REG_CTRL: begin
          ctrl_shadow = data;
          ctrl_last_effect = now_cycle() + 1;
          ctrl_due.push_back(ctrl_last_effect);
          ctrl_value.push_back(data);
        end
        REG_PORT_ID_HI, REG_PORT_ID_LO, REG_PORT_NUM, REG_PARENT_ID_HI, REG_PARENT_ID_LO,
            REG_PARENT_NUM, REG_DOMAIN: begin
          ident_due.push_back(now_cycle() + 1);
          ident_addr.push_back(addr);
          ident_value.push_back(data);
        end
        REG_RX_LATENCY: c.rx_latency = data;
        REG_TX_LATENCY: c.tx_latency = data;
        REG_DELAY_ASYM_HI: c.delay_asym[63:32] = data;
        REG_DELAY_ASYM_LO: c.delay_asym[31:0] = data;
        REG_LANE_TIME: begin
          c.lane_time   = data[19:0];
          phy.lane_time = data[19:0];
        end
        REG_AGE_LIMIT: c.age_limit = data[7:0];
        REG_AGE_TICK: c.age_tick = data;
        default: ;
      endcase
    endfunction

    task automatic set_ctrl(gq_role_e role, bit servo_en, bit hw_fup_en, bit drive_en = 1);
      logic [31:0] v = '0;
      v[1:0] = role;
      v[CTRL_DRIVE_EN] = drive_en;
      v[CTRL_SERVO_EN] = servo_en;
      v[CTRL_HW_FUP_EN] = hw_fup_en;
      reg_write(REG_CTRL, v);
    endtask

    task automatic set_port_identity(logic [79:0] port_id, logic [79:0] parent_id,
                                     logic [7:0] domain);
      reg_write(REG_PORT_ID_HI, port_id[79:48]);
      reg_write(REG_PORT_ID_LO, port_id[47:16]);
      reg_write(REG_PORT_NUM, 32'(port_id[15:0]));
      reg_write(REG_PARENT_ID_HI, parent_id[79:48]);
      reg_write(REG_PARENT_ID_LO, parent_id[47:16]);
      reg_write(REG_PARENT_NUM, 32'(parent_id[15:0]));
      reg_write(REG_DOMAIN, 32'(domain));
    endtask

    task automatic set_latency(logic [31:0] rx_lat, logic [31:0] tx_lat, logic [63:0] asym);
      reg_write(REG_RX_LATENCY, rx_lat);
      reg_write(REG_TX_LATENCY, tx_lat);
      reg_write(REG_DELAY_ASYM_HI, asym[63:32]);
      reg_write(REG_DELAY_ASYM_LO, asym[31:0]);
    endtask

    task automatic set_age(logic [7:0] limit, logic [31:0] tick);
      reg_write(REG_AGE_LIMIT, 32'(limit));
      reg_write(REG_AGE_TICK, tick);
    endtask

    // Set the time and drive the bus, then wait for valid local time
    task automatic set_time(logic [47:0] sec, logic [29:0] ns, logic [31:0] frac);
      int unsigned waited = 0;
      logic [31:0] v = ctrl_shadow;
      reg_write(REG_SET_SEC_HI, 32'(sec[47:32]));
      reg_write(REG_SET_SEC_LO, sec[31:0]);
      reg_write(REG_SET_NS, 32'(ns));
      reg_write(REG_SET_FRAC, frac);
      v[CTRL_DRIVE_EN] = 1'b1;
      reg_write(REG_CTRL, v);
      reg_write(REG_TIME_CMD, 32'(1 << CMD_SET_TIME));
      while (port.cb.tod_valid !== 1'b1 && waited < 400) begin
        @(port.cb);
        waited++;
      end
      gq_report::check(port.cb.tod_valid === 1'b1, "local time valid after set-time and drive");
    endtask

    // Software event reader
    task automatic read_event(output gq_event_t ev);
      logic [EVENT_W-1:0] rec;
      logic [31:0] word;
      for (int i = 0; i < 8; i++) begin
        apb.read(12'(REG_EVQ_DATA0 + 4 * i), word);
        rec[32*i+:32] = word;
      end
      apb.write(REG_EVQ_POP, 32'h1);
      ev = rec;
    endtask

    task automatic drain_once(output int unsigned got);
      logic [31:0] status;
      gq_event_t ev;
      got = 0;
      apb_lock.get(1);
      apb.read(REG_EVQ_STATUS, status);
      if (status[6:0] != 0) begin
        read_event(ev);
        ev_seen.push_back(ev);
        got = 1;
      end
      apb_lock.put(1);
    endtask

    task automatic drain_loop();
      forever begin
        int unsigned got;
        if (!drain_on || !rst_cur) begin
          @(port.cb);
          continue;
        end
        drain_busy = 1;
        drain_once(got);
        drain_busy = 0;
        if (got == 0) repeat (32) @(port.cb);
      end
    endtask

    task automatic drain_all();
      int unsigned got = 1;
      int unsigned guard = 0;
      bit was_on = drain_on;
      drain_on = 0;
      while (drain_busy) @(port.cb);
      while (got && guard < 200) begin
        drain_once(got);
        guard++;
      end
      drain_on = was_on;
    endtask

    task automatic read_counters();
      for (int i = 0; i < CNT_N; i++) reg_read(12'(REG_COUNTER0 + 4 * i), counter_value[i]);
    endtask

    function bit quiet();
      return ctrl_due.size() == 0 && ident_due.size() == 0 && tx_actions.size() == 0 &&
          model.rx_requests.size() == 0 && !rxd.busy &&
          rxd.queue.size() == 0 && !txd.busy && txd.queue.size() == 0 && model.rxb.empty() &&
          model.pass_q.size() == 0 && model.inj_q.size() == 0 && txi_cur == null &&
          !txo_active && model.rx_cur == null;
    endfunction

    // Wait until every frame has left and nothing is due
    task automatic wait_quiet(int unsigned limit = 20000, bit until_store_empty = 0);
      int unsigned calm = 0;
      int unsigned waited = 0;
      while (waited < limit) begin
        @(port.cb);
        waited++;
        model.age(cycle);
        if (quiet() && (!until_store_empty || model.store.size() == 0)) calm++;
        else calm = 0;
        if (calm >= 3 * D_TX + 64) break;
      end
      if (waited >= limit) begin
        gq_report::error($sformatf(
                         "not quiet after %0d cycles: rx pending %0d/%0d, tx_in %0d, expected tx_out %0d, filled %0d, store %0d",
                         limit,
                         model.rxb.pending.size(),
                         model.rxb.buffer.size(),
                         txd.queue.size(),
                         model.pass_q.size(),
                         model.inj_q.size(),
                         model.store.size()
                         ));
        foreach (model.inj_q[i]) gq_report::info({"  missing filled frame ", model.inj_q[i].name});
        foreach (model.pass_q[i]) gq_report::info({"  missing tx frame ", model.pass_q[i].name});
        model.inj_q.delete();
        model.pass_q.delete();
      end
    endtask

    // Compare events, counters, status and the Sync account at a quiet point
    task automatic check_point(string where);
      gq_event_exp exp[$];
      gq_event_t tx_seen[$];
      gq_event_t tx_want[$];
      int unsigned unexpected = 0;
      longint drops;
      longint outcomes;
      longint open_sync = 0;
      logic [31:0] status;
      drain_all();
      read_counters();
      reg_read(REG_STATUS, status);
      drops = longint'(counter_value[CNT_EVQ_DROP]) - drops_seen;
      drops_seen = counter_value[CNT_EVQ_DROP];
      exp = model.events;

      // match every drained record, strict expectations first
      foreach (ev_seen[i]) begin
        int hit = -1;
        gq_event_t ev = ev_seen[i];
        // servo records belong to the servo tests
        if (ev.kind inside {EV_SERVO_STEP, EV_SERVO_OUTLIER}) begin
          servo_events++;
          continue;
        end
        for (int pass = 0; pass < 2 && hit < 0; pass++) begin
          foreach (exp[j]) begin
            bit strict = exp[j].mask != model.mask_kind_only();
            if ((pass == 0) != strict) continue;
            if (((ev ^ exp[j].ev) & exp[j].mask) == '0) begin
              hit = j;
              break;
            end
          end
        end
        if ((ev.kind inside {EV_TIMEOUT, EV_DUPLICATE, EV_STORE_FULL} && ev.mcls == CLS_SYNC_TX) ||
            (ev.kind == EV_TX_TIMESTAMP && ev.msg_type == MSG_SYNC && ev.port_id != '0))
          sync_log_total++;
        if (ev.kind == EV_TX_TIMESTAMP) tx_seen.push_back(ev);
        if (hit < 0) begin
          unexpected++;
          gq_report::error($sformatf(
                           "%s: unexpected event kind %0d mcls %0d valid %0d epoch %0d dom %0d seq %0d port %h ts %s type %0d",
                           where,
                           ev.kind,
                           ev.mcls,
                           ev.ts_valid,
                           ev.epoch,
                           ev.domain,
                           ev.seq_id,
                           ev.port_id,
                           ts_str(
                               ev.ts
                           ),
                           ev.msg_type
                           ));
        end else begin
          gq_report::check(1'b1, "event matches the model");
          exp.delete(hit);
        end
      end
      if (drops == 0) begin
        foreach (exp[j]) begin
          gq_report::error($sformatf(
                           "%s: missing event kind %0d (%s) seq %0d ts %s",
                           where,
                           exp[j].ev.kind,
                           exp[j].why,
                           exp[j].ev.seq_id,
                           ts_str(
                               exp[j].ev.ts
                           )
                           ));
        end
        foreach (model.events[j])
        if (model.events[j].ev.kind == EV_TX_TIMESTAMP) tx_want.push_back(model.events[j].ev);
        if (tx_seen.size() == tx_want.size()) begin
          foreach (tx_seen[k]) begin
            if (((tx_seen[k] ^ tx_want[k]) & model.mask_all_but_slot()) != '0) begin
              gq_report::error($sformatf("%s: transmit timestamp record %0d out of order", where, k
                               ));
              break;
            end
          end
        end
      end else begin
        gq_report::check(
            exp.size() == drops && unexpected == 0, $sformatf(
            "%s: %0d records missing from the log but CNT_EVQ_DROP is %0d", where, exp.size(), drops
            ));
      end
      gq_report::check(status[ST_EVQ_OVERFLOW] == (drops_seen != 0), $sformatf(
                       "%s: STATUS.evq_overflow agrees with CNT_EVQ_DROP", where));

      // counters against the model
      for (int i = 0; i < CNT_N; i++) begin
        gq_counter_e which = gq_counter_e'(i);
        if (i >= SERVO_COUNTERS_FIRST && i <= SERVO_COUNTERS_LAST) continue;
        if (i == CNT_EVQ_DROP) continue;
        if (counter_value[i] != 32'(model.counters[i])) begin
          gq_report::error($sformatf(
                           "%s: counter %s reads %0d, model %0d",
                           where,
                           which.name(),
                           counter_value[i],
                           model.counters[i]
                           ));
        end else begin
          gq_report::check(1'b1, "counter");
        end
      end
      check_sticky(status, ST_RX_OVERFLOW, "rx_overflow", where);
      check_sticky(status, ST_STORE_FULL, "store_full", where);
      check_sticky(status, ST_TEMPLATE_DROP, "template_drop", where);

      // every egress Sync has exactly one outcome
      foreach (model.store[i])
        if (model.store[i].key.mcls == CLS_SYNC_TX && !model.store[i].is_tmpl) open_sync++;
      outcomes = longint'(counter_value[CNT_SYNC_FOLLOW_UP]) + counter_value[CNT_SYNC_TIMEOUT] +
          counter_value[CNT_SYNC_DUPLICATE] + counter_value[CNT_SYNC_STORE_FULL] +
          counter_value[CNT_SYNC_TX_TIMESTAMP];
      gq_report::check(longint'(counter_value[CNT_TX_SYNC]) == outcomes + open_sync, $sformatf(
                       "%s: CNT_TX_SYNC %0d equals the Sync outcomes %0d plus %0d still open",
                       where,
                       counter_value[CNT_TX_SYNC],
                       outcomes,
                       open_sync
                       ));
      begin
        longint other = longint'(counter_value[CNT_TX_SYNC]) - counter_value[CNT_SYNC_FOLLOW_UP] -
            open_sync;
        gq_report::check(other >= sync_log_total && other <= sync_log_total + drops_seen, $sformatf(
                         "%s: Sync outcomes without Follow_Up %0d against %0d logged and %0d dropped",
                         where,
                         other,
                         sync_log_total,
                         drops_seen
                         ));
      end
      gq_report::info($sformatf(
                      "%s: %0d servo events, %0d events, %0d rx frames, %0d tx frames (%0d filled, %0d in checked job order), %0d latency checks (%0d gapped), Syncs %0d, template slots predicted %0d of %0d, %0d slot records",
                      where,
                      servo_events,
                      ev_seen.size(),
                      rx_frames_out,
                      tx_frames_out,
                      inj_frames_out,
                      job_order_checked,
                      tx_latency_checked,
                      tx_gapped_latency_checked,
                      counter_value[CNT_TX_SYNC],
                      model.slot_predicted,
                      model.slot_predicted + model.slot_unpredicted,
                      model.slot_events
                      ));
      ev_seen.delete();
      model.events.delete();
    endtask

    function void check_sticky(logic [31:0] status, int unsigned bit_index, string name,
                               string where);
      gq_report::check(status[bit_index] == model.sticky[bit_index], $sformatf(
                       "%s: STATUS.%s reads %0d, model %0d",
                       where,
                       name,
                       status[bit_index],
                       model.sticky[bit_index]
                       ));
    endfunction

    task automatic finish(bit until_store_empty = 0);
      wait_quiet(20000 + (until_store_empty ? age_wait() : 0), until_store_empty);
      check_point("end");
      gq_report::check(model.ambiguous == 0, "no request met an ageing entry");

      // the test reached the case it was written for
      foreach (expect_min[c]) begin
        gq_counter_e which = c;
        gq_report::check(counter_value[c] >= expect_min[c], $sformatf(
                         "scenario reached: %s is %0d, at least %0d expected",
                         which.name(),
                         counter_value[c],
                         expect_min[c]
                         ));
      end
      pcap.close();
      if (pcap_path != "") begin
        int rc;
        gq_report::info($sformatf("checking %0d rewritten frames with tshark", pcap.frames));
        rc = $system({"python3 dv/tests/check_pcap.py ", pcap_path});
        gq_report::check(rc == 0, {"tshark finds every rewritten frame well formed in ", pcap_path
                         });
      end
      gq_report::finish(test_name);
    endtask

    function int unsigned age_wait();
      if (!model.age_on()) return 0;
      return int'(model.age_sure()) + 1000;
    endfunction

    // Cycle watchdog
    task automatic watchdog(longint limit);
      fork
        begin
          repeat (limit) @(port.cb);
          gq_report::error($sformatf(
                           "watchdog: test %s still running after %0d cycles", test_name, limit));
          pcap.close();
          gq_report::finish(test_name);
        end
      join_none
    endtask
  endclass

endpackage
