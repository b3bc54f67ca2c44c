// Frame path timing tests of the single-port harness

package gq_frame_top_tests;
  import gq_pkg::*;
  import gq_tb_pkg::*;
  import gq_frame_pkg::*;
  import gq_port_model_pkg::*;
  import gq_frame_env_pkg::*;
  import gq_frame_tests::*;

  // Tests of this package, dispatched by the harness
  function automatic bit has(string test);
    return test inside {"frm_capture_read", "frm_capture_read_rx", "frm_role_read_rx",
                        "frm_role_inflight", "frm_age_flush_timing", "frm_age_role_window",
                        "frm_slot_race", "frm_one_beat"};
  endfunction

  function automatic logic [31:0] ctrl_word(gq_role_e role, bit servo_en, bit hw_fup_en);
    logic [31:0] v = '0;
    v[1:0] = role;
    v[CTRL_DRIVE_EN] = 1'b1;
    v[CTRL_SERVO_EN] = servo_en;
    v[CTRL_HW_FUP_EN] = hw_fup_en;
    return v;
  endfunction

  // Wake on the clock edge of cycle c
  task automatic wait_for_cycle(gq_frame_env env, longint c);
    while (env.now_cycle() < c) env.wait_cycles(1);
  endtask

  // Stop the event reader so that the APB is free and the queue keeps its records
  task automatic hold_drain(gq_frame_env env);
    env.drain_on = 0;
    while (env.drain_busy) env.wait_cycles(1);
  endtask

  // Write a register so that the new value is in effect from cycle `effect` on
  task automatic land_write(gq_frame_env env, logic [11:0] addr, logic [31:0] value, longint effect,
                            string what);
    longint access;
    gq_report::check(
        env.now_cycle() <= effect - 3, $sformatf(
        "%s: cycle %0d is too late to land a write in cycle %0d", what, env.now_cycle(), effect));
    wait_for_cycle(env, effect - 3);
    env.reg_write(addr, value);
    access = env.now_cycle();
    gq_report::check(access + 1 == effect, $sformatf(
                     "%s: write in effect from cycle %0d, wanted %0d", what, access + 1, effect));
  endtask

  // Send a frame on rx_in and return the cycle of its last beat there
  task automatic rx_last_beat(gq_frame_seq q, gq_frame f, output longint last);
    int unsigned starts = q.env.rxi_starts;
    q.send_rx(f);
    while (q.env.rxi_starts == starts) q.env.wait_cycles(1);
    last = q.env.rxi_start_cycle + f.beats() - 1;
  endtask

  // Send a gap-free frame on tx_in, and another one right behind it when given, and return the
  // cycle of the first frame's last beat on tx_out
  task automatic tx_last_beat(gq_frame_seq q, gq_frame f, output longint last,
                              input gq_frame behind = null);
    int unsigned starts = q.env.txi_starts;
    q.send_tx(f);
    if (behind != null) q.send_tx(behind);
    while (q.env.txi_starts == starts) q.env.wait_cycles(1);
    last = q.env.txi_start_cycle + f.beats() - 1 + D_TX;
  endtask

  // irq follows STATUS & IRQ_EN in the cycle after the access phase of an IRQ_EN write. The
  // other tests of this package rely on this to place their writes, so check it first.
  task automatic check_write_timing(gq_frame_seq q);
    longint effect;
    q.send_template(q.spec(q.stacks[0], MSG_ANNOUNCE, 16'd7, OWN_PORT),
                    "Announce template setting template_drop");
    q.env.wait_quiet();
    q.env.check_point("template_drop set");
    hold_drain(q.env);
    q.env.wait_cycles(4);
    gq_report::check(q.env.port.cb.irq === 1'b0, "irq low with IRQ_EN clear");
    effect = q.env.now_cycle() + 6;
    land_write(q.env, REG_IRQ_EN, 32'(1 << ST_TEMPLATE_DROP), effect, "IRQ_EN write");
    q.env.wait_cycles(6);
    gq_report::check(q.env.irq_rise_cycle == effect, $sformatf(
                     "irq rises in cycle %0d, the write is in effect from cycle %0d",
                     q.env.irq_rise_cycle,
                     effect
                     ));
    q.env.reg_write(REG_IRQ_EN, 32'd0);
    q.env.wait_cycles(4);
  endtask

  // Cycle of the next store outcome into an empty queue, from the rise of irq on evq_nonempty
  task automatic first_outcome(gq_frame_seq q, int unsigned rises, int unsigned limit,
                               output longint outcome);
    int unsigned waited = 0;
    while (q.env.irq_rises == rises && waited < limit) begin
      q.env.wait_cycles(1);
      waited++;
    end
    outcome = (q.env.irq_rises == rises) ? -1 : q.env.irq_rise_cycle - 2;
    gq_report::check(outcome >= 0, $sformatf("a store outcome within %0d cycles", limit));
  endtask

  // A register change that lands one cycle before, in and one cycle after the cycle in which the
  // request reads it. Egress reads the role and enables CAPTURE_LAT cycles after the last beat on
  // tx_out. Ingress reads the domain and identities PARSE_LAT cycles after the last beat on rx_in
  // and the role and servo_en D_RX cycles after it.
  typedef struct {
    bit ingress;
    logic [3:0] msg;
    logic [79:0] port;
    logic [31:0] ctrl;
    logic [11:0] addr;
    logic [31:0] value_before;
    logic [31:0] value_after;
    int unsigned read;
    // lookups whose outcome shows at once on CNT_ORPHAN
    bit orphan_shows;
    bit issue_before;
    bit issue_after;
    string what;
  } gq_landing_t;

  function automatic gq_landing_t ctrl_change(
      bit ingress, logic [3:0] msg, logic [79:0] port, gq_role_e role_before, bit servo_before,
      bit fup_before, gq_role_e role_after, bit servo_after, bit fup_after, string what);
    gq_landing_t c;
    c.ingress = ingress;
    c.msg = msg;
    c.port = port;
    c.ctrl = ctrl_word(role_before, servo_before, fup_before);
    c.addr = REG_CTRL;
    c.value_before = c.ctrl;
    c.value_after = ctrl_word(role_after, servo_after, fup_after);
    c.read = ingress ? D_RX : CAPTURE_LAT;
    c.orphan_shows = 0;
    c.what = what;
    return c;
  endfunction

  // Slave with servo_en receiving from the parent, while DOMAIN, PARENT_NUM or PORT_NUM changes
  function automatic gq_landing_t ident_change(logic [3:0] msg, logic [11:0] addr,
                                               logic [31:0] value_before, logic [31:0] value_after,
                                               string what);
    gq_landing_t c;
    logic [31:0] own;
    c.ingress = 1;
    c.msg = msg;
    c.port = (msg == MSG_DELAY_RESP) ? OWN_PORT : PARENT_PORT;
    c.ctrl = ctrl_word(ROLE_SLAVE, 1, 0);
    c.addr = addr;
    c.value_before = value_before;
    c.value_after = value_after;
    c.read = PARSE_LAT;
    case (addr)
      REG_DOMAIN: own = 32'(DOMAIN);
      REG_PARENT_NUM: own = 32'(PARENT_PORT[15:0]);
      default: own = 32'(OWN_PORT[15:0]);
    endcase
    c.orphan_shows = msg != MSG_SYNC;
    c.issue_before = value_before == own;
    c.issue_after = value_after == own;
    c.what = what;
    return c;
  endfunction

  task automatic t_capture_read(gq_frame_seq q, bit ingress);
    localparam logic [31:0] OTHER_DOMAIN = 32'(DOMAIN + 8'd3);
    localparam logic [31:0] OTHER_NUM = 32'h0000_0B0B;
    gq_landing_t all[$];
    gq_landing_t cases[$];
    int unsigned n = 0;
    int unsigned landed[3] = '{0, 0, 0};
    q.bring_up(ROLE_MASTER, 0, 1, 200, 1000);
    check_write_timing(q);

    // Egress role and enables
    all.push_back(ctrl_change(0, MSG_SYNC, OWN_PORT, ROLE_MASTER, 0, 1, ROLE_MASTER, 0, 0,
                              "egress Sync, hw_fup_en cleared"));
    all.push_back(ctrl_change(0, MSG_SYNC, OWN_PORT, ROLE_MASTER, 0, 0, ROLE_MASTER, 0, 1,
                              "egress Sync, hw_fup_en set"));
    all.push_back(ctrl_change(0, MSG_SYNC, OWN_PORT, ROLE_MASTER, 0, 1, ROLE_PASSIVE, 0, 1,
                              "egress Sync, master to passive"));
    all.push_back(ctrl_change(0, MSG_SYNC, OWN_PORT, ROLE_PASSIVE, 0, 1, ROLE_MASTER, 0, 1,
                              "egress Sync, passive to master"));
    all.push_back(ctrl_change(0, MSG_DELAY_REQ, OWN_PORT, ROLE_SLAVE, 1, 0, ROLE_SLAVE, 0, 0,
                              "egress Delay_Req, servo_en cleared"));
    all.push_back(ctrl_change(0, MSG_DELAY_REQ, OWN_PORT, ROLE_SLAVE, 0, 0, ROLE_SLAVE, 1, 0,
                              "egress Delay_Req, servo_en set"));
    all.push_back(ctrl_change(0, MSG_DELAY_REQ, OWN_PORT, ROLE_SLAVE, 1, 0, ROLE_PASSIVE, 1, 0,
                              "egress Delay_Req, slave to passive"));

    // Ingress role and servo_en
    all.push_back(ctrl_change(1, MSG_DELAY_REQ, PEER_PORT, ROLE_MASTER, 0, 0, ROLE_PASSIVE, 0, 0,
                              "ingress Delay_Req, master to passive"));
    all.push_back(ctrl_change(1, MSG_DELAY_REQ, PEER_PORT, ROLE_PASSIVE, 0, 0, ROLE_MASTER, 0, 0,
                              "ingress Delay_Req, passive to master"));
    all.push_back(ctrl_change(1, MSG_SYNC, PARENT_PORT, ROLE_SLAVE, 1, 0, ROLE_SLAVE, 0, 0,
                              "ingress Sync, servo_en cleared"));
    all.push_back(ctrl_change(1, MSG_SYNC, PARENT_PORT, ROLE_SLAVE, 0, 0, ROLE_SLAVE, 1, 0,
                              "ingress Sync, servo_en set"));

    // Ingress domain and identities
    all.push_back(ident_change(MSG_SYNC, REG_DOMAIN, 32'(DOMAIN), OTHER_DOMAIN,
                               "ingress Sync, DOMAIN moved off"));
    all.push_back(ident_change(MSG_SYNC, REG_DOMAIN, OTHER_DOMAIN, 32'(DOMAIN),
                               "ingress Sync, DOMAIN moved on"));
    all.push_back(ident_change(MSG_SYNC, REG_PARENT_NUM, 32'(PARENT_PORT[15:0]), OTHER_NUM,
                               "ingress Sync, parent moved off"));
    all.push_back(ident_change(MSG_SYNC, REG_PARENT_NUM, OTHER_NUM, 32'(PARENT_PORT[15:0]),
                               "ingress Sync, parent moved on"));
    all.push_back(ident_change(MSG_FOLLOW_UP, REG_DOMAIN, 32'(DOMAIN), OTHER_DOMAIN,
                               "ingress Follow_Up, DOMAIN moved off"));
    all.push_back(ident_change(MSG_FOLLOW_UP, REG_DOMAIN, OTHER_DOMAIN, 32'(DOMAIN),
                               "ingress Follow_Up, DOMAIN moved on"));
    all.push_back(ident_change(MSG_FOLLOW_UP, REG_PARENT_NUM, 32'(PARENT_PORT[15:0]), OTHER_NUM,
                               "ingress Follow_Up, parent moved off"));
    all.push_back(ident_change(MSG_FOLLOW_UP, REG_PARENT_NUM, OTHER_NUM, 32'(PARENT_PORT[15:0]),
                               "ingress Follow_Up, parent moved on"));
    all.push_back(ident_change(MSG_DELAY_RESP, REG_PORT_NUM, 32'(OWN_PORT[15:0]), OTHER_NUM,
                               "ingress Delay_Resp, port identity moved off"));
    all.push_back(ident_change(MSG_DELAY_RESP, REG_PORT_NUM, OTHER_NUM, 32'(OWN_PORT[15:0]),
                               "ingress Delay_Resp, port identity moved on"));

    foreach (all[k]) if (all[k].ingress == ingress) cases.push_back(all[k]);
    hold_drain(q.env);
    foreach (cases[k]) begin
      for (int offset = -1; offset <= 1; offset++) begin
        gq_landing_t c = cases[k];
        gq_frame_spec s = q.spec(q.stacks[(n*7)%q.stacks.size()], c.msg, 16'(2000 + n), c.port);
        string what = $sformatf("%s, landing %0d", c.what, offset);
        logic [31:0] orphans = q.env.counter_value[CNT_ORPHAN];
        gq_frame f;
        longint last;
        longint read;
        longint effect;

        // Frames of seven beats leave time to place a write before the last rx_in beat
        s.pad_to = 200;
        if (c.msg inside {MSG_FOLLOW_UP, MSG_DELAY_RESP}) s.udp_dport = UDP_PTP_GENERAL;
        if (c.msg == MSG_DELAY_RESP) begin
          s.src_port = PARENT_PORT;
          s.req_port = c.port;
        end
        f = q.frame(s, what);
        q.env.reg_write(REG_CTRL, c.ctrl);
        if (c.addr != REG_CTRL) q.env.reg_write(c.addr, c.value_before);
        q.env.wait_quiet();
        if (c.ingress) begin
          rx_last_beat(q, f, last);
          read = last + c.read;
        end else begin
          tx_last_beat(q, f, last);
          read = last + c.read;
        end
        land_write(q.env, c.addr, c.value_after, read + offset, what);
        effect = q.env.now_cycle() + 1;
        if (effect - last == longint'(c.read) + offset) landed[offset+1]++;
        gq_report::info($sformatf("%s: last beat in cycle %0d, change in effect from %0d (L + %0d)",
                                  what, last, effect, effect - last));
        q.env.wait_quiet();
        if (!c.ingress)
          gq_report::check(
              q.env.txo_end_cycle == last, $sformatf(
              "%s: last beat on tx_out in cycle %0d, expected %0d", what, q.env.txo_end_cycle, last
              ));
        q.env.check_point(what);

        // A lookup that finds no entry counts an orphan, so the value read shows at once
        if (c.orphan_shows) begin
          bit issued = (offset <= 0) ? c.issue_after : c.issue_before;
          longint counted = longint'(q.env.counter_value[CNT_ORPHAN]) - longint'(orphans);
          gq_report::check(counted == longint'(issued), $sformatf(
                           "%s: %0d orphan lookups, want %0d from the value in effect in L + %0d",
                           what, counted, issued, c.read));
        end
        n++;
      end
    end
    gq_report::check(landed[0] == cases.size() && landed[1] == cases.size() &&
                     landed[2] == cases.size(), $sformatf(
                     "changes landed before, in and after the read cycle: %0d, %0d, %0d of %0d",
                     landed[0], landed[1], landed[2], cases.size()));
    q.env.set_port_identity(OWN_PORT, PARENT_PORT, DOMAIN);
    q.env.reg_write(REG_CTRL, ctrl_word(ROLE_DISABLED, 0, 0));
    q.env.drain_on = 1;
    if (ingress) begin
      q.env.expect_min[CNT_TIMEOUT_OTHER] = 12;
      q.env.expect_min[CNT_ORPHAN] = 9;
    end else begin
      q.env.expect_min[CNT_SYNC_TX_TIMESTAMP] = 6;
      q.env.expect_min[CNT_SYNC_TIMEOUT] = 3;
      q.env.expect_min[CNT_TIMEOUT_OTHER] = 3;
    end
    q.env.finish(1);
  endtask

  // A role change that lands one cycle before, in and one cycle after the ingress read of the
  // role in L + D_RX, for each message whose request depends on the role. A lookup that is to
  // find an entry gets its Sync or Delay_Req stored first.
  typedef struct {
    logic [3:0] msg;
    gq_role_e role_before;
    gq_role_e role_after;
    bit with_entry;
    string what;
  } gq_role_case_t;

  // Timeout records of the case's key and counter increments over one case
  typedef struct {
    int unsigned records;
    longint timeouts;
    longint measurements;
    longint orphans;
  } gq_role_outcome_t;

  function automatic string role_word(gq_role_e role);
    case (role)
      ROLE_MASTER: return "master";
      ROLE_SLAVE: return "slave";
      ROLE_PASSIVE: return "passive";
      default: return "disabled";
    endcase
  endfunction

  function automatic string msg_word(logic [3:0] msg);
    case (msg)
      MSG_SYNC: return "Sync";
      MSG_FOLLOW_UP: return "Follow_Up";
      MSG_DELAY_RESP: return "Delay_Resp";
      default: return "Delay_Req";
    endcase
  endfunction

  function automatic gq_role_case_t role_case(logic [3:0] msg, gq_role_e role_before,
                                              gq_role_e role_after, bit with_entry);
    gq_role_case_t c;
    string entry = "";
    if (with_entry) entry = ", entry stored";
    c.msg = msg;
    c.role_before = role_before;
    c.role_after = role_after;
    c.with_entry = with_entry;
    c.what = $sformatf("ingress %s, %s to %s%s", msg_word(msg), role_word(role_before),
                       role_word(role_after), entry);
    return c;
  endfunction

  // servo_en stays set in every case, so only the role decides
  function automatic bit role_issues(logic [3:0] msg, gq_role_e role);
    return (msg == MSG_DELAY_REQ) ? role == ROLE_MASTER : role == ROLE_SLAVE;
  endfunction

  function automatic gq_mclass_e role_case_class(logic [3:0] msg);
    case (msg)
      MSG_SYNC, MSG_FOLLOW_UP: return CLS_SYNC_RX;
      MSG_DELAY_REQ: return CLS_DREQ_RX;
      default: return CLS_DREQ_TX;
    endcase
  endfunction

  // What the ports show when the request is issued or not. An insert is flushed as a timeout
  // record, a lookup that finds its entry is a measurement and one that finds none an orphan.
  function automatic gq_role_outcome_t role_outcome(gq_role_case_t c, bit issued);
    gq_role_outcome_t o;
    o.records = 0;
    o.timeouts = 0;
    o.measurements = 0;
    o.orphans = 0;
    if (c.msg inside {MSG_SYNC, MSG_DELAY_REQ}) begin
      o.records = issued;
      o.timeouts = longint'(issued);
    end else if (c.with_entry) begin
      o.measurements = longint'(issued);
      o.records = !issued;
      o.timeouts = longint'(!issued);
    end else begin
      o.orphans = longint'(issued);
    end
    return o;
  endfunction

  function automatic bit same_outcome(gq_role_outcome_t a, gq_role_outcome_t b);
    return a.records == b.records && a.timeouts == b.timeouts &&
        a.measurements == b.measurements && a.orphans == b.orphans;
  endfunction

  function automatic string outcome_text(gq_role_outcome_t o);
    return $sformatf("%0d timeout records, %0d timeouts, %0d measurements, %0d orphans", o.records,
                     o.timeouts, o.measurements, o.orphans);
  endfunction

  function automatic string issued_text(gq_role_case_t c, bit issued);
    string text;
    if (c.msg inside {MSG_SYNC, MSG_DELAY_REQ}) begin
      if (issued) text = "inserted, flushed as a timeout record";
      else text = "no insert";
    end else if (c.with_entry) begin
      if (issued) text = "lookup hit, measurement";
      else text = "no lookup, entry flushed";
    end else begin
      if (issued) text = "lookup missed, one more orphan";
      else text = "no lookup";
    end
    return text;
  endfunction

  task automatic t_role_read_rx(gq_frame_seq q);
    logic [3:0] msgs[4] = '{MSG_SYNC, MSG_FOLLOW_UP, MSG_DELAY_RESP, MSG_DELAY_REQ};
    gq_role_e not_slave[3] = '{ROLE_MASTER, ROLE_PASSIVE, ROLE_DISABLED};
    gq_role_e not_master[3] = '{ROLE_SLAVE, ROLE_PASSIVE, ROLE_DISABLED};
    gq_role_case_t cases[$];
    int unsigned landed[3] = '{0, 0, 0};
    int unsigned disagreed[3] = '{0, 0, 0};
    int unsigned ran = 0;
    int unsigned n = 0;
    longint want_timeouts = 0;
    longint want_orphans = 0;
    q.bring_up(ROLE_MASTER, 0, 1, 200, 1000);
    check_write_timing(q);

    // Every message with each role that does not issue its request, both ways
    foreach (msgs[m]) begin
      bit lookup = msgs[m] inside {MSG_FOLLOW_UP, MSG_DELAY_RESP};
      gq_role_e issuer = (msgs[m] == MSG_DELAY_REQ) ? ROLE_MASTER : ROLE_SLAVE;
      for (int k = 0; k < 3; k++) begin
        gq_role_e other = (msgs[m] == MSG_DELAY_REQ) ? not_master[k] : not_slave[k];
        cases.push_back(role_case(msgs[m], issuer, other, lookup && other != ROLE_PASSIVE));
        cases.push_back(role_case(msgs[m], other, issuer, 0));
      end
    end

    hold_drain(q.env);
    foreach (cases[k]) begin
      for (int offset = -1; offset <= 1; offset++) begin
        gq_role_case_t c = cases[k];
        logic [15:0] seq = 16'(3000 + n);
        logic [79:0] source = (c.msg == MSG_DELAY_REQ) ? PEER_PORT : PARENT_PORT;
        gq_frame_spec s = q.spec(q.stacks[(n*7)%q.stacks.size()], c.msg, seq, source);
        gq_mclass_e cls = role_case_class(c.msg);
        gq_role_e issuer = (c.msg == MSG_DELAY_REQ) ? ROLE_MASTER : ROLE_SLAVE;
        string what = $sformatf("%s, landing %0d", c.what, offset);
        logic [31:0] seen_before[CNT_N];
        longint model_before[CNT_N];
        gq_role_outcome_t seen;
        gq_role_outcome_t model;
        gq_role_outcome_t want;
        bit issued;
        string used;
        gq_frame f;
        longint last;
        longint effect;

        // Frames of seven beats leave time to place the write before the last rx_in beat
        s.pad_to = 200;
        if (c.msg inside {MSG_FOLLOW_UP, MSG_DELAY_RESP}) s.udp_dport = UDP_PTP_GENERAL;
        if (c.msg == MSG_DELAY_RESP) s.req_port = OWN_PORT;
        f = q.frame(s, what);

        // Start from the old role, with the entry that the lookup is to find
        q.env.reg_write(REG_CTRL, ctrl_word(c.role_before, 1, 0));
        if (c.with_entry) begin
          gq_stack_t st = q.stacks[(n*5+3)%q.stacks.size()];
          if (c.msg == MSG_FOLLOW_UP)
            q.send_rx(q.frame(q.spec(st, MSG_SYNC, seq, PARENT_PORT), {what, ", stored Sync"}));
          else
            q.send_tx(q.frame(q.spec(st, MSG_DELAY_REQ, seq, OWN_PORT),
                              {what, ", stored Delay_Req"}));
        end
        q.env.wait_quiet();
        q.env.check_point({what, ", before the change"});
        gq_report::check(q.env.model.store.size() == int'(c.with_entry), $sformatf(
                         "%s: the model holds %0d entries before the change, want %0d",
                         what,
                         q.env.model.store.size(),
                         c.with_entry
                         ));
        seen_before  = q.env.counter_value;
        model_before = q.env.model.counters;

        // Land the new role around the read
        rx_last_beat(q, f, last);
        land_write(q.env, REG_CTRL, ctrl_word(c.role_after, 1, 0),
                   last + longint'(D_RX) + longint'(offset), what);
        effect = q.env.now_cycle() + 1;
        if (effect - last == longint'(D_RX) + offset) landed[offset+1]++;
        q.env.wait_quiet();

        // Flush what the request left in the store, so that every insert shows as a record
        q.env.reg_write(REG_CTRL, ctrl_word(ROLE_DISABLED, 0, 0));
        q.env.wait_quiet();
        q.env.drain_all();
        seen.records  = 0;
        model.records = 0;
        foreach (q.env.ev_seen[i]) begin
          gq_event_t ev = q.env.ev_seen[i];
          if (ev.kind == EV_TIMEOUT && ev.mcls == cls && ev.seq_id == seq) seen.records++;
        end
        foreach (q.env.model.events[i]) begin
          gq_event_t ev = q.env.model.events[i].ev;
          if (ev.kind == EV_TIMEOUT && ev.mcls == cls && ev.seq_id == seq) model.records++;
        end
        q.env.check_point(what);

        // Compare the increments of this case with the model and with the role read in L + D_RX
        seen.timeouts = longint'(q.env.counter_value[CNT_TIMEOUT_OTHER]) -
            longint'(seen_before[CNT_TIMEOUT_OTHER]);
        seen.measurements = longint'(q.env.counter_value[CNT_MATCH_SYNC_RX]) +
            longint'(q.env.counter_value[CNT_MATCH_DELAY_TX]) -
            longint'(seen_before[CNT_MATCH_SYNC_RX]) - longint'(seen_before[CNT_MATCH_DELAY_TX]);
        seen.orphans = longint'(q.env.counter_value[CNT_ORPHAN]) -
            longint'(seen_before[CNT_ORPHAN]);
        model.timeouts = q.env.model.counters[CNT_TIMEOUT_OTHER] - model_before[CNT_TIMEOUT_OTHER];
        model.measurements = q.env.model.counters[CNT_MATCH_SYNC_RX] +
            q.env.model.counters[CNT_MATCH_DELAY_TX] - model_before[CNT_MATCH_SYNC_RX] -
            model_before[CNT_MATCH_DELAY_TX];
        model.orphans = q.env.model.counters[CNT_ORPHAN] - model_before[CNT_ORPHAN];
        issued = role_issues(c.msg, (offset <= 0) ? c.role_after : c.role_before);
        want = role_outcome(c, issued);
        if (same_outcome(seen, role_outcome(c, 1))) used = role_word(issuer);
        else if (same_outcome(seen, role_outcome(c, 0)))
          used = (c.role_before == issuer) ? role_word(c.role_after) : role_word(c.role_before);
        else used = "neither";
        gq_report::info($sformatf(
                        "%s: last beat in cycle %0d, %s from L + %0d, request used role %s (%s)",
                        what,
                        last,
                        role_word(c.role_after),
                        effect - last,
                        used,
                        outcome_text(seen)
                        ));
        if (!same_outcome(seen, model)) disagreed[offset+1]++;
        gq_report::check(same_outcome(seen, model), $sformatf(
                         "%s: ports show %s, model %s",
                         what,
                         outcome_text(seen),
                         outcome_text(model)
                         ));
        gq_report::check(same_outcome(model, want), $sformatf(
                         "%s: model %s, the role of L + %0d gives %s (%s)",
                         what,
                         outcome_text(model),
                         D_RX,
                         outcome_text(want),
                         issued_text(c, issued)
                         ));
        want_timeouts += want.timeouts;
        want_orphans += want.orphans;
        ran++;
        n++;
      end
    end
    gq_report::info($sformatf(
                    "%0d role cases ran, changes in effect before, in and after the read: %0d, %0d, %0d",
                    ran,
                    landed[0],
                    landed[1],
                    landed[2]
                    ));
    gq_report::info($sformatf(
                    "ports and model disagree in %0d, %0d and %0d cases with the change before, in and after the read",
                    disagreed[0],
                    disagreed[1],
                    disagreed[2]
                    ));
    gq_report::check(ran == 3 * cases.size() && landed[0] == cases.size() &&
                     landed[1] == cases.size() && landed[2] == cases.size(), $sformatf(
                     "%0d of %0d role cases ran, changes landed before, in and after the read: %0d, %0d, %0d",
                     ran,
                     3 * cases.size(),
                     landed[0],
                     landed[1],
                     landed[2]
                     ));
    q.env.drain_on = 1;
    q.env.expect_min[CNT_TIMEOUT_OTHER] = int'(want_timeouts);
    q.env.expect_min[CNT_MATCH_SYNC_RX] = 1;
    q.env.expect_min[CNT_MATCH_DELAY_TX] = 1;
    q.env.expect_min[CNT_ORPHAN] = int'(want_orphans);
    q.env.finish(1);
  endtask

  // Role changes while Sync and Delay_Req requests stream through the store
  task automatic t_role_inflight(gq_frame_seq q);
    localparam int unsigned STREAM = 48;
    gq_role_e roles[4] = '{ROLE_SLAVE, ROLE_MASTER, ROLE_PASSIVE, ROLE_MASTER};
    gq_frame_spec syncs[int unsigned];
    int unsigned base;
    int unsigned completed = 0;
    q.bring_up(ROLE_MASTER, 1, 1, 200, 1000);

    // Entries of both paths in place before the changes
    for (int i = 0; i < 4; i++) begin
      gq_frame_spec s = q.spec(q.stacks[(i*9)%q.stacks.size()], MSG_SYNC, 16'(100 + i), OWN_PORT);
      syncs[s.seq] = s;
      q.send_tx(q.frame(s, "Sync open before the changes"));
      q.send_rx(q.frame(
                q.spec(
                    q.stacks[(i*9+4)%q.stacks.size()], MSG_DELAY_REQ, 16'(100 + i), PEER_PORT
                ),
                "Delay_Req open before the changes"
                ));
    end
    q.env.wait_quiet();

    // A back-to-back stream, with a role change after every twelve frames out
    base = q.env.txo_ends;
    for (int i = 0; i < STREAM; i++) begin
      logic [15:0] seq = 16'(200 + i);
      gq_frame_spec s;
      if (i % 3 == 2) begin
        s = q.spec(q.stacks[(i*5)%q.stacks.size()], MSG_DELAY_REQ, seq, OWN_PORT);
        q.send_tx(q.frame(s, "Delay_Req in the stream"));
      end else begin
        s = q.spec(q.stacks[(i*5)%q.stacks.size()], MSG_SYNC, seq, OWN_PORT);
        syncs[seq] = s;
        q.send_tx(q.frame(s, "Sync in the stream"));
      end
    end
    foreach (roles[k]) begin
      while (q.env.txo_ends < base + 12 * (k + 1) - 6) q.env.wait_cycles(1);
      gq_report::info($sformatf(
                      "role %0d from cycle %0d, %0d requests waiting for their read",
                      roles[k],
                      q.env.now_cycle() + 1,
                      q.env.tx_actions.size()
                      ));
      q.env.reg_write(REG_CTRL, ctrl_word(roles[k], 1, 1));
    end
    q.env.wait_quiet();
    q.env.check_point("role changes in flight");

    // The Syncs still open complete with their templates
    foreach (q.env.model.store[i]) begin
      gq_entry_model e = q.env.model.store[i];
      if (e.key.mcls == CLS_SYNC_TX && !e.is_tmpl && syncs.exists(e.key.seq_id)) begin
        q.send_template(q.fup_for(syncs[e.key.seq_id], 64'(i)), "template after the changes");
        completed++;
      end
    end
    gq_report::info($sformatf("%0d Syncs left open after the changes get their templates", completed
                    ));
    gq_report::check(completed >= 2, "Syncs of the last master phase are still open");
    q.env.wait_quiet();
    q.env.reg_write(REG_CTRL, ctrl_word(ROLE_DISABLED, 0, 0));
    q.env.expect_min[CNT_SYNC_FOLLOW_UP] = completed;
    q.env.expect_min[CNT_SYNC_TIMEOUT] = 4;
    q.env.expect_min[CNT_SYNC_TX_TIMESTAMP] = 4;
    q.env.expect_min[CNT_TIMEOUT_OTHER] = 8;
    q.env.finish(1);
  endtask

  // Age-out and flush outcomes within the cycles that the specification gives
  task automatic t_age_flush_timing(gq_frame_seq q);
    localparam int unsigned AGE_LIMIT_SET = 3;
    localparam int unsigned AGE_TICK_SET = 64;
    localparam int unsigned FLUSHED = 5;
    int unsigned phases[3] = '{0, 21, 43};
    gq_stack_t l2 = '{ENCAP_L2, 0, 5};
    longint last;
    longint outcome;
    longint r;
    int unsigned rises;
    q.bring_up(ROLE_MASTER, 1, 1, 200, 1000);
    check_write_timing(q);
    q.env.reg_write(REG_IRQ_EN, 32'(1 << ST_EVQ_NONEMPTY));

    // Age-out of a Sync timestamp inserted into an idle store
    foreach (phases[k]) begin
      longint  presented;
      longint  lo;
      longint  hi;
      gq_frame f = q.frame(q.spec(l2, MSG_SYNC, 16'(300 + k), OWN_PORT), "Sync left to age out");
      q.env.set_age(8'(AGE_LIMIT_SET), AGE_TICK_SET);
      q.env.wait_cycles(phases[k]);
      rises = q.env.irq_rises;
      tx_last_beat(q, f, last);
      presented = last + CAPTURE_LAT + 1;
      lo = presented + (AGE_LIMIT_SET - 1) * AGE_TICK_SET + 16;
      hi = presented + AGE_LIMIT_SET * AGE_TICK_SET + 15;
      first_outcome(q, rises, 2 * AGE_LIMIT_SET * AGE_TICK_SET + 200, outcome);
      gq_report::info($sformatf(
                      "age-out %0d cycles after the insert was presented, bounds %0d to %0d",
                      outcome - presented,
                      lo - presented,
                      hi - presented
                      ));
      gq_report::check(outcome >= lo && outcome <= hi, $sformatf(
                       "age-out outcome in cycle %0d, within %0d to %0d", outcome, lo, hi));
      q.env.wait_quiet(4000, 1);
      q.env.check_point("age-out bound");
    end

    // Five flushable entries leave in cycles r + 9 to r + 13
    q.env.set_age(200, 1000);
    for (int i = 0; i < 2; i++) begin
      q.send_tx(q.frame(q.spec(q.stacks[i*11], MSG_SYNC, 16'(400 + i), OWN_PORT), "Sync to flush"));
      q.send_rx(
          q.frame(
          q.spec(q.stacks[i*11+3], MSG_DELAY_REQ, 16'(400 + i), PEER_PORT), "Delay_Req to flush"));
    end
    q.send_template(q.fup_for(q.spec(q.stacks[5], MSG_SYNC, 16'd402, OWN_PORT)),
                    "early template to flush");
    q.env.wait_quiet();
    q.env.check_point("entries to flush");
    hold_drain(q.env);
    q.env.wait_cycles(4);
    rises = q.env.irq_rises;
    r = q.env.now_cycle() + 6;
    land_write(q.env, REG_CTRL, ctrl_word(ROLE_PASSIVE, 1, 1), r, "role to passive");
    for (int k = 0; k < 10; k++) begin
      logic [31:0] held;
      longint access;
      longint expect_held;
      q.env.reg_read(REG_EVQ_STATUS, held);
      access = q.env.now_cycle();
      expect_held = access - 2 - (r + 9) + 1;
      if (expect_held < 0) expect_held = 0;
      if (expect_held > FLUSHED) expect_held = FLUSHED;
      gq_report::check(longint'(held[6:0]) == expect_held, $sformatf(
                       "EVQ_STATUS %0d in cycle %0d, flush outcomes in cycles %0d to %0d give %0d",
                       held[6:0],
                       access,
                       r + 9,
                       r + 8 + FLUSHED,
                       expect_held
                       ));
    end
    gq_report::check(q.env.irq_rises == rises + 1 && q.env.irq_rise_cycle == r + 11, $sformatf(
                     "irq on evq_nonempty rises in cycle %0d, first flush outcome in %0d",
                     q.env.irq_rise_cycle,
                     r + 9
                     ));
    q.env.wait_quiet();
    q.env.check_point("flush of five entries");

    // An entry allocated by an insert issued after the change is flushed from i + 13 on
    begin
      gq_frame f = q.frame(q.spec(l2, MSG_SYNC, 16'd410, OWN_PORT), "Sync inserted at the change");
      longint  issued;
      q.env.reg_write(REG_CTRL, ctrl_word(ROLE_MASTER, 1, 1));
      q.env.wait_quiet();
      hold_drain(q.env);
      rises = q.env.irq_rises;
      tx_last_beat(q, f, last);
      r = last + CAPTURE_LAT + 1;
      issued = last + CAPTURE_LAT + 2;
      land_write(q.env, REG_CTRL, ctrl_word(ROLE_PASSIVE, 1, 1), r,
                 "role to passive after the read");
      first_outcome(q, rises, 200, outcome);
      gq_report::info(
          $sformatf("flush of an entry allocated after the change: outcome r + %0d", outcome - r));
      gq_report::check(outcome >= issued + 13, $sformatf(
                       "flush outcome in cycle %0d, no earlier than %0d", outcome, issued + 13));
      q.env.wait_quiet();
      q.env.check_point("flush after the change");
    end

    // A flush that finds its entry freed by a fill and taken by a Delay_Req insert
    begin
      gq_frame_spec sync = q.spec(l2, MSG_SYNC, 16'd420, OWN_PORT);
      gq_frame_spec other = q.spec(l2, MSG_SYNC, 16'd421, OWN_PORT);
      gq_frame_spec dreq = q.spec(l2, MSG_DELAY_REQ, 16'd422, OWN_PORT);
      gq_frame_spec dresp;
      q.env.reg_write(REG_CTRL, ctrl_word(ROLE_MASTER, 1, 1));
      q.send_template(q.fup_for(sync, 64'd3), "template filled at the change");
      q.send_template(q.fup_for(other, 64'd4), "template flushed at the change");
      q.env.wait_quiet();
      q.env.check_point("templates before the change");
      hold_drain(q.env);
      rises = q.env.irq_rises;
      tx_last_beat(q, q.frame(sync, "Sync filling its template at the change"), last, q.frame(
                   dreq, "Delay_Req right behind the Sync"));
      r = last + CAPTURE_LAT + 1;
      land_write(q.env, REG_CTRL, ctrl_word(ROLE_SLAVE, 1, 1), r, "role to slave after the read");
      first_outcome(q, rises, 200, outcome);
      gq_report::info($sformatf("first flush outcome at r + %0d", outcome - r));
      gq_report::check(outcome >= r + 9 && outcome <= r + 9 + 3 + 4, $sformatf(
                       "first flush outcome in cycle %0d, within %0d to %0d", outcome, r + 9, r + 16
                       ));
      q.env.wait_quiet();
      q.env.check_point("flush of a reused entry");

      // The Delay_Req entry survived the flush and answers its Delay_Resp
      dresp = q.dresp_for(dreq);
      dresp.src_port = PARENT_PORT;
      q.send_rx(q.frame(dresp, "Delay_Resp for the Delay_Req entry"));
      q.env.wait_quiet();
    end
    q.env.reg_write(REG_IRQ_EN, 32'd0);
    q.env.reg_write(REG_CTRL, ctrl_word(ROLE_DISABLED, 0, 0));
    q.env.drain_on = 1;
    q.env.expect_min[CNT_SYNC_TIMEOUT] = 6;
    q.env.expect_min[CNT_TIMEOUT_OTHER] = 2;
    q.env.expect_min[CNT_ORPHAN_TEMPLATE] = 2;
    q.env.expect_min[CNT_SYNC_FOLLOW_UP] = 1;
    q.env.expect_min[CNT_MATCH_DELAY_TX] = 1;
    q.env.finish(1);
  endtask

  // A template arrives while the buffer is full and a filled frame frees a slot
  task automatic t_slot_race(gq_frame_seq q);
    localparam int unsigned ROUNDS = 14;
    gq_stack_t l2 = '{ENCAP_L2, 0, 5};
    gq_frame_spec held[TEMPLATE_SLOTS];
    int unsigned drops = 0;
    int unsigned taken = 0;
    q.bring_up(ROLE_MASTER, 0, 1, 200, 1000);

    // Fill every slot with a template of eight beats
    foreach (held[i]) begin
      gq_frame_spec t;
      held[i] = q.spec(q.stacks[(i*7)%q.stacks.size()], MSG_SYNC, 16'(500 + i), OWN_PORT);
      t = q.fup_for(held[i], 64'(i));
      t.pad_to = 250;
      q.send_template(t, "template holding a slot");
    end
    q.env.wait_quiet();
    q.env.check_point("buffer full");
    gq_report::check(q.env.model.slots_used == TEMPLATE_SLOTS, "the model holds every slot");

    for (int k = 0; k < ROUNDS; k++) begin
      int slot = (k * 5) % TEMPLATE_SLOTS;
      gq_frame_spec next = q.spec(l2, MSG_SYNC, 16'(600 + k), OWN_PORT);
      gq_frame_spec t = q.fup_for(next, 64'(100 + k));
      gq_frame sync = q.frame(held[slot], "Sync freeing a slot");
      gq_frame tmpl;
      longint last;
      logic [31:0] count;
      t.pad_to = 250;
      tmpl = q.frame(t, $sformatf("template meeting the free, round %0d", k));
      tmpl.tmpl = 1;
      gq_report::check(
          q.env.model.slot_owner[slot] != null &&
                           q.env.model.slot_owner[slot].key.seq_id == held[slot].seq,
          $sformatf("the model holds seq %0d in slot %0d", held[slot].seq, slot));

      // Start the template 5 to 31 cycles after the Sync's last beat leaves
      tx_last_beat(q, sync, last);
      wait_for_cycle(q.env, last + 5 + 2 * k);
      q.env.model.hold_next_template = 1;
      q.send_tx(tmpl);
      q.env.wait_quiet();

      // Both outcomes are legal here, so take the one seen and check everything else
      q.env.reg_read(12'(REG_COUNTER0 + 4 * CNT_TEMPLATE_DROP), count);
      gq_report::check(q.env.model.held_frame != null, "the racing template reached the model");
      if (q.env.model.held_frame == null) continue;
      if (longint'(count) == q.env.model.counters[CNT_TEMPLATE_DROP] + 1) begin
        // a later template cannot find the slot held again once an earlier one took it
        gq_report::check(taken == 0, $sformatf(
                         "round %0d: template dropped after an earlier round took the slot", k));
        drops++;
        gq_report::info(
            $sformatf(
            "round %0d: template at %0d cycles is dropped", k, q.env.txi_start_cycle - last));
        q.env.model.settle_held(1, 0);
        q.env.check_point("template dropped");
        q.send_tx(tmpl);
        q.env.wait_quiet();
      end else begin
        taken++;
        gq_report::info($sformatf(
                        "round %0d: template at %0d cycles takes slot %0d",
                        k,
                        q.env.txi_start_cycle - last,
                        slot
                        ));
        q.env.model.settle_held(0, slot);
      end
      held[slot] = next;
      q.env.check_point("slot reused");
    end
    gq_report::info($sformatf("%0d racing templates dropped, %0d took the freed slot", drops, taken
                    ));
    gq_report::check(drops > 0 && taken > 0, "the sweep crosses the cycle in which the slot frees");

    // Every held template still fills with its own bytes
    foreach (held[i]) q.send_tx(q.frame(held[i], "Sync for a held template"));
    q.env.wait_quiet();
    q.env.expect_min[CNT_SYNC_FOLLOW_UP] = ROUNDS + TEMPLATE_SLOTS;
    q.env.finish(1);
  endtask

  // One-beat frame of `length` bytes cut from a frame of the given stack and type
  function automatic gq_frame one_beat(gq_frame_seq q, gq_stack_t st, bit other_type,
                                       logic [3:0] msg, logic [15:0] seq, int unsigned length,
                                       bit inner_first);
    gq_frame_spec s = q.spec(st, msg, seq, OWN_PORT);
    gq_frame f;
    s.tpid = inner_first ? '{ETH_VLAN_C, ETH_VLAN_S} : '{ETH_VLAN_S, ETH_VLAN_C};
    if (other_type) begin
      s.non_ptp = 1;
      s.encap = ENCAP_NONE;
      s.ethertype = 16'h88B5;
    end
    s.pad_to = 0;
    s.truncate_to = length;
    f = q.frame(s, $sformatf("one-beat frame of %0d bytes, %0d tags", length, st.vlans));
    gq_report::check(f.beats() == 1, $sformatf("%s is one beat", f.name));

    // keep first beats 84 byte times apart, as the MAC does
    f.gap.push_back(4);
    return f;
  endfunction

  // One-beat frames below the Ethernet minimum, mixed with normal traffic on both paths
  task automatic t_one_beat(gq_frame_seq q);
    int unsigned lengths[] = '{1, 2, 12, 13, 14, 15, 16, 17, 18, 20, 21, 22, 24, 31, 32};
    logic [3:0] types[] = '{MSG_SYNC, MSG_DELAY_REQ, MSG_FOLLOW_UP, MSG_DELAY_RESP, MSG_ANNOUNCE};
    gq_stack_t shapes[] = '{
        '{ENCAP_L2, 0, 5},
        '{ENCAP_L2, 1, 5},
        '{ENCAP_L2, 2, 5},
        '{ENCAP_UDP4, 0, 5},
        '{ENCAP_UDP6, 1, 5}
    };
    int unsigned short_frames = 0;
    int unsigned seq = 700;
    q.env.rx_ready_pct = 85;
    q.env.tx_ready_pct = 85;
    q.bring_up(ROLE_MASTER, 0, 1, 200, 1000);

    // Every length and header shape on both paths, a normal frame after every fourth
    for (int path = 0; path < 2; path++) begin
      foreach (lengths[i]) begin
        foreach (shapes[k]) begin
          gq_frame f = one_beat(
              q, shapes[k], 0, types[(i+k)%types.size()], 16'(seq++), lengths[i], (i + k) % 2
          );
          f.ts_req = path == 1 && (i + k) % 3 == 0;
          if (path == 1) q.send_tx(f);
          else q.send_rx(f);
          short_frames++;
          if ((i * shapes.size() + k) % 4 == 3) begin
            gq_frame_spec s = q.spec(
                q.stacks[urange(
                    0, q.stacks.size()-1
                )],
                path == 1 ? MSG_SYNC : MSG_DELAY_REQ,
                16'(
                seq++
                ),
                path == 1 ? OWN_PORT : PEER_PORT
            );
            gq_frame f2 = q.frame(
                s, path == 1 ? "Sync between one-beat frames" : "Delay_Req between one-beat frames"
            );
            f2.gap.push_back(4);
            if (path == 1) q.send_tx(f2);
            else q.send_rx(f2);
          end
        end
      end
      q.env.wait_quiet();
      q.env.check_point(path == 1 ? "one-beat frames on tx_in" : "one-beat frames on rx_in");
    end

    // A random mix on both paths at once, other EtherTypes included
    for (int i = 0; i < 80; i++) begin
      bit on_tx = i % 2;
      int unsigned pick = urange(0, 9);
      gq_frame f;
      if (pick < 6) begin
        f = one_beat(
            q,
            shapes[urange(
                0, shapes.size()-1
            )],
            pick == 5,
            types[urange(
                0, types.size()-1
            )],
            16'(
            seq++
            ),
            lengths[urange(
                0, lengths.size()-1
            )],
            chance(
                50)
        );
        f.ts_req = on_tx && chance(30);
        short_frames++;
      end else if (pick < 8) begin
        gq_frame_spec s = q.spec(
            q.stacks[urange(
                0, q.stacks.size()-1
            )],
            on_tx ? MSG_SYNC : MSG_DELAY_REQ,
            16'(
            seq++
            ),
            on_tx ? OWN_PORT : PEER_PORT
        );
        f = q.frame(s, on_tx ? "Sync among one-beat frames" : "Delay_Req among one-beat frames");
      end else begin
        f = q.non_ptp(urange(60, 300), "non-PTP among one-beat frames");
      end
      if (f.gap.size() == 0) f.gap.push_back(4);
      if (on_tx) q.send_tx(f);
      else q.send_rx(f);
    end
    q.env.wait_quiet();
    q.env.check_point("one-beat frames on both paths");
    gq_report::info($sformatf("%0d one-beat frames sent", short_frames));
    q.env.set_ctrl(ROLE_DISABLED, 0, 0);
    q.env.expect_min[CNT_RX_MALFORMED]  = 20;
    q.env.expect_min[CNT_TX_MALFORMED]  = 20;
    q.env.expect_min[CNT_TX_TIMESTAMPS] = 10;
    q.env.finish(1);
  endtask

  // EVQ_STATUS as read in the access phase of cycle `access`
  typedef struct {
    longint access;
    int unsigned held;
  } gq_held_read_t;

  localparam int unsigned WINDOW_LIMIT = 24;
  localparam int unsigned FLUSH_LIMIT = 130;

  // Send a template on tx_in and return the cycle of its last beat there
  task automatic template_last_beat(gq_frame_seq q, gq_frame f, output longint last);
    int unsigned starts = q.env.txi_starts;
    f.tmpl = 1;
    q.send_tx(f);
    while (q.env.txi_starts == starts) q.env.wait_cycles(1);
    last = q.env.txi_start_cycle + f.beats() - 1;
  endtask

  function automatic longint last_outcome(gq_port_model m);
    longint last = -1;
    foreach (m.timed_out_hi[j]) if (m.timed_out_hi[j] > last) last = m.timed_out_hi[j];
    return last;
  endfunction

  // Land CTRL writes in the given cycles, hand frames to the driver from the given cycles on, and
  // read EVQ_STATUS back to back in between. Each run of reads starts `phase` cycles after a
  // write, so two runs with phases 0 and 1 together see every cycle. Stop once every frame has
  // passed, the model holds no entry and its last outcome has been counted.
  task automatic watch_store(gq_frame_seq q, longint effect[$], logic [31:0] value[$],
                             int unsigned phase, gq_frame later[$], longint later_at[$],
                             ref gq_held_read_t reads[$]);
    gq_port_model m = q.env.model;
    int unsigned written = 0;
    int unsigned sent = 0;
    longint limit = q.env.now_cycle() + 3000;
    forever begin
      longint now = q.env.now_cycle();
      gq_held_read_t rd;
      logic [31:0] v;
      bit settled;
      m.age(now);
      while (sent < later.size() && later_at[sent] <= now) q.send_tx(later[sent++]);

      // leave the bus free for the next write
      if (written < effect.size() && now + 2 > effect[written] - 3) begin
        land_write(q.env, REG_CTRL, value[written], effect[written], $sformatf(
                   "CTRL write %0d of the scenario", written));
        written++;
        if (written == effect.size() || q.env.now_cycle() + phase + 2 <= effect[written] - 3)
          q.env.wait_cycles(phase);
        continue;
      end
      settled = m.store.size() == 0 && now > last_outcome(m) + 4 && now > effect[$] + 24;
      if (written == effect.size() && sent == later.size() && q.env.quiet() && settled) break;
      if (now > limit) begin
        gq_report::error("store still busy 3000 cycles into the scenario");
        break;
      end
      q.env.reg_read(REG_EVQ_STATUS, v);
      rd.access = q.env.now_cycle();
      rd.held   = v[6:0];
      reads.push_back(rd);
    end
  endtask

  // Compare the reads with the outcome cycles of the model. A record presented in cycle c is
  // counted from cycle c + 2 on, and no other source presents one here.
  task automatic check_outcomes(gq_frame_seq q, int unsigned rises, gq_held_read_t reads[$],
                                string what);
    gq_port_model m = q.env.model;
    int unsigned  voided_seen = 0;
    foreach (reads[k]) begin
      longint upto = reads[k].access - 2;
      int unsigned least = 0;
      int unsigned most = 0;
      foreach (m.timed_out_lo[j]) begin
        if (m.timed_out_lo[j] <= upto) most++;
        if (m.timed_out_hi[j] <= upto) least++;
      end
      foreach (m.timed_void_issue[j]) if (m.timed_void_issue[j] + 7 == upto) voided_seen++;
      if (reads[k].held < least || reads[k].held > most) begin
        string side;
        if (reads[k].held > most) side = "an outcome too early";
        else side = "an outcome too late";
        gq_report::error($sformatf(
                         "%s: EVQ_STATUS %0d in cycle %0d, the model has %0d to %0d outcomes up to cycle %0d (%s)",
                         what,
                         reads[k].held,
                         reads[k].access,
                         least,
                         most,
                         upto,
                         side
                         ));
      end else begin
        gq_report::check(1'b1, "EVQ_STATUS against the outcome cycles");
      end
    end

    foreach (m.timed_out_lo[j])
      gq_report::info($sformatf(
                      "%s: model outcome in %0d to %0d, %s",
                      what,
                      m.timed_out_lo[j],
                      m.timed_out_hi[j],
                      m.timed_out_name[j]
                      ));
    foreach (m.timed_void_issue[j])
      gq_report::info($sformatf(
                      "%s: model voids the request issued in %0d", what, m.timed_void_issue[j]));

    // Check the first outcome from the rise of irq on evq_nonempty
    if (m.timed_out_lo.size() == 0) begin
      gq_report::check(
          q.env.irq_rises == rises, $sformatf(
          "%s: irq rose in cycle %0d with no store outcome due", what, q.env.irq_rise_cycle));
    end else begin
      gq_report::check(
          q.env.irq_rises == rises + 1 &&
                           q.env.irq_rise_cycle - 2 >= m.timed_out_lo[0] &&
                           q.env.irq_rise_cycle - 2 <= m.timed_out_hi[0],
          $sformatf(
          "%s: first outcome in cycle %0d (irq rose %0d times), the model has %0d to %0d",
          what,
          q.env.irq_rise_cycle - 2,
          q.env.irq_rises - rises,
          m.timed_out_lo[0],
          m.timed_out_hi[0]
          ));
    end
    gq_report::info($sformatf(
                    "%s: %0d requests act, %0d voided, %0d reads (%0d of them at a voided slot)",
                    what,
                    m.timed_valid_issue.size(),
                    m.timed_void_issue.size(),
                    reads.size(),
                    voided_seen
                    ));
  endtask

  // Measure the cycles from the last beat of a template on tx_in to the presentation of its
  // request, which the specification leaves open, from the age-out of an early template
  task automatic template_delay(gq_frame_seq q, logic [15:0] seq, output longint delay);
    gq_frame_spec sync = q.spec('{ENCAP_L2, 0, 5}, MSG_SYNC, seq, OWN_PORT);
    gq_frame f = q.frame(q.fup_for(sync), "early template timing the engine");
    int unsigned rises = q.env.irq_rises;
    longint last;
    longint outcome;
    template_last_beat(q, f, last);
    first_outcome(q, rises, 400, outcome);
    delay = outcome - 7 - (WINDOW_LIMIT + 8) - last;
    gq_report::info($sformatf("template request presented %0d cycles after its last beat", delay));
    q.env.wait_quiet(2000, 1);
    q.env.check_point("template presentation measured");
  endtask

  // One entry whose age-out request issues `offset` cycles after a CTRL write takes effect
  task automatic window_round(gq_frame_seq q, bit tmpl, int offset, gq_role_e role_after,
                              bit servo_after, logic [15:0] seq, int unsigned phase);
    gq_port_model m = q.env.model;
    gq_frame_spec sync = q.spec('{ENCAP_L2, 0, 5}, MSG_SYNC, seq, OWN_PORT);
    int unsigned rises = q.env.irq_rises;
    bit role_changes = role_after != ROLE_MASTER;
    gq_held_read_t reads[$];
    gq_frame none[$];
    longint none_at[$];
    longint effect[$];
    logic [31:0] value[$];
    longint presented;
    longint issue;
    longint last;
    string what;
    m.timed_clear();
    if (tmpl) begin
      template_last_beat(q, q.frame(q.fup_for(sync), "early template left to age out"), last);
      presented = last + m.tpl_present_delay;
    end else begin
      tx_last_beat(q, q.frame(sync, "Sync left to age out"), last);
      presented = last + CAPTURE_LAT + 1;
    end

    // Place the write around the issue cycle, which a tick of one cycle fixes
    issue = presented + WINDOW_LIMIT + 8;
    if (tmpl) what = "template";
    else what = "Sync";
    if (offset < 0) what = {what, $sformatf(" age-out issued in r - %0d", -offset)};
    else what = {what, $sformatf(" age-out issued in r + %0d", offset)};
    if (role_changes) what = {what, $sformatf(", role %0d from r", role_after)};
    else what = {what, ", CTRL written in r without a role change"};
    effect.push_back(issue - offset);
    value.push_back(ctrl_word(role_after, servo_after, 1));
    watch_store(q, effect, value, phase, none, none_at, reads);
    q.env.wait_quiet(2000, 1);
    gq_report::info($sformatf(
                    "%s: presented in cycle %0d, age-out due in %0d, CTRL in effect from %0d",
                    what,
                    presented,
                    issue,
                    issue - offset
                    ));
    check_outcomes(q, rises, reads, what);
    gq_report::check(
        m.timed_void_issue.size() == int'(role_changes && offset >= -3 && offset <= 1), $sformatf(
        "scenario reached: %s, %0d voided requests in the model", what, m.timed_void_issue.size()));
    q.env.check_point(what);
    gq_report::info($sformatf("%s: %0d errors so far", what, gq_report::errors));
    if (role_changes || servo_after) q.env.reg_write(REG_CTRL, ctrl_word(ROLE_MASTER, 0, 1));
    q.env.wait_cycles(16);
  endtask

  // Entries that a change from master to passive in r1 makes flushable, and a second change in
  // r1 + gap while their flush requests issue
  task automatic flush_round(gq_frame_seq q, string name, int unsigned syncs,
                             int unsigned templates, gq_role_e second, int unsigned gap,
                             int unsigned voids, int unsigned phase, logic [15:0] seq0);
    gq_port_model m = q.env.model;
    gq_stack_t l2 = '{ENCAP_L2, 0, 5};
    int unsigned rises = q.env.irq_rises;
    int unsigned held = syncs + templates;
    int unsigned waited = 0;
    gq_frame_spec fills[$];
    gq_frame later[$];
    longint later_at[$];
    gq_held_read_t reads[$];
    longint effect[$];
    logic [31:0] value[$];
    longint newest = -1;
    longint r1;
    string what = $sformatf("%s, reads from phase %0d", name, phase);
    m.timed_clear();

    // Send Sync timestamps and early templates, one frame every six cycles
    for (int j = 0; j < syncs || j < templates; j++) begin
      gq_frame f;
      if (j < syncs) begin
        f = q.frame(q.spec(l2, MSG_SYNC, seq0 + 16'(j), OWN_PORT), "Sync held for the flush");
        f.gap.push_back(4);
        q.send_tx(f);
      end
      if (j < templates) begin
        gq_frame_spec s = q.spec(l2, MSG_SYNC, seq0 + 16'(100 + j), OWN_PORT);
        fills.push_back(s);
        f = q.frame(q.fup_for(s, 64'(j)), "early template held for the flush");
        f.tmpl = 1;
        f.gap.push_back(4);
        q.send_tx(f);
      end
    end
    while (m.store.size() < held && waited < 400) begin
      q.env.wait_cycles(1);
      waited++;
    end
    gq_report::check(m.store.size() == held, $sformatf("%s: %0d entries held", what, held));
    foreach (m.store[i]) if (m.store[i].presented > newest) newest = m.store[i].presented;
    r1 = newest + 12;

    // Send the Syncs of the templates once the role is master again
    if (second == ROLE_MASTER) begin
      foreach (fills[j]) begin
        gq_frame f = q.frame(fills[j], "Sync for a held template");
        f.gap.push_back(4);
        later.push_back(f);
        later_at.push_back(r1 + gap + 30);
      end
    end
    effect.push_back(r1);
    effect.push_back(r1 + gap);
    value.push_back(ctrl_word(ROLE_PASSIVE, 0, 1));
    value.push_back(ctrl_word(second, 0, 1));
    watch_store(q, effect, value, phase, later, later_at, reads);
    q.env.wait_quiet(4000, 1);
    gq_report::info($sformatf(
                    "%s: newest entry presented in cycle %0d, roles from %0d and %0d",
                    what,
                    newest,
                    r1,
                    r1 + gap
                    ));
    check_outcomes(q, rises, reads, what);
    gq_report::check(m.timed_void_issue.size() == voids, $sformatf(
                     "scenario reached: %s, %0d voided flush requests in the model, %0d intended",
                     what,
                     m.timed_void_issue.size(),
                     voids
                     ));
    q.env.check_point(what);
    gq_report::info($sformatf("%s: %0d errors so far", what, gq_report::errors));
    if (second != ROLE_MASTER) q.env.reg_write(REG_CTRL, ctrl_word(ROLE_MASTER, 0, 1));
    q.env.wait_cycles(16);
  endtask

  // Age-out and flush requests issued next to a role change
  task automatic t_age_role_window(gq_frame_seq q);
    gq_role_e after[3] = '{ROLE_PASSIVE, ROLE_SLAVE, ROLE_DISABLED};
    gq_port_model m = q.env.model;
    longint delay[2];
    int unsigned n = 0;
    q.bring_up(ROLE_MASTER, 0, 1, 200, 1000);
    check_write_timing(q);
    q.env.reg_write(REG_IRQ_EN, 32'(1 << ST_EVQ_NONEMPTY));
    hold_drain(q.env);
    q.env.set_age(8'(WINDOW_LIMIT), 1);
    q.env.wait_quiet();

    // Measure the template latency to the store twice
    template_delay(q, 16'd900, delay[0]);
    template_delay(q, 16'd901, delay[1]);
    gq_report::check(
        delay[0] == delay[1] && delay[0] > 0 && delay[0] <= TPL_PATH_MAX, $sformatf(
        "template request presented %0d and %0d cycles after the last beat", delay[0], delay[1]));
    m.tpl_present_delay = delay[0];
    m.timed_start(q.env.now_cycle());

    // Issue age-out requests from r - 4 to r + 2 around a change from master
    for (int tmpl = 0; tmpl < 2; tmpl++) begin
      for (int offset = -4; offset <= 2; offset++) begin
        window_round(q, tmpl[0], offset, after[n%3], 0, 16'(1000 + n), n % 2);
        n++;
      end
    end

    // Write CTRL next to an age-out without changing the role
    window_round(q, 0, 0, ROLE_MASTER, 1, 16'(1000 + n), 0);
    n++;
    window_round(q, 1, -2, ROLE_MASTER, 1, 16'(1000 + n), 1);

    // Land a second change while flush requests issue
    q.env.set_age(8'(FLUSH_LIMIT), 1);
    for (int phase = 0; phase < 2; phase++) begin
      logic [15:0] seq = 16'(2000 + 2000 * phase);
      flush_round(q, "six flushes voided, then disabled", 3, 3, ROLE_DISABLED, 3, 3, phase, seq);
      flush_round(q, "four flushes voided by a change two cycles later", 2, 2, ROLE_DISABLED, 2, 2,
                  phase, seq + 200);
      flush_round(q, "six flushes, three act before a change to slave", 3, 3, ROLE_SLAVE, 8, 3,
                  phase, seq + 400);
      flush_round(q, "six flushes, change to slave after the last", 3, 3, ROLE_SLAVE, 14, 0, phase,
                  seq + 600);
      flush_round(q, "six flushes voided by a change back to master", 3, 3, ROLE_MASTER, 5, 5,
                  phase, seq + 800);
      flush_round(q, "lone template flush acts before the change back", 0, 1, ROLE_MASTER, 6, 0,
                  phase, seq + 1000);
      flush_round(q, "lone template flush voided by the change back", 0, 1, ROLE_MASTER, 5, 1,
                  phase, seq + 1200);
    end
    q.env.reg_write(REG_IRQ_EN, 32'd0);
    q.env.expect_min[CNT_SYNC_TIMEOUT] = 38;
    q.env.expect_min[CNT_ORPHAN_TEMPLATE] = 34;
    q.env.expect_min[CNT_SYNC_FOLLOW_UP] = 8;
    q.env.finish(1);
  endtask

  task automatic run(
      string test, virtual gq_apb_vif apb, virtual gq_axis_vif #(.USER_W(RX_IN_USER_W)) rx_in,
      virtual gq_axis_vif #(.USER_W(RX_OUT_USER_W)) rx_out,
      virtual gq_axis_vif #(.USER_W(TX_IN_USER_W)) tx_in,
      virtual gq_axis_vif #(.USER_W(TX_OUT_USER_W)) tx_out, virtual gq_port_vif port);
    gq_frame_env env;
    gq_frame_seq q;
    int unsigned seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    env = new(test, apb, rx_in, rx_out, tx_in, tx_out, port);
    q   = new(env);
    gq_report::info($sformatf("frame test %s, seed %0d", test, seed));
    env.start();
    env.watchdog(300000);
    case (test)
      "frm_capture_read": t_capture_read(q, 0);
      "frm_capture_read_rx": t_capture_read(q, 1);
      "frm_role_read_rx": t_role_read_rx(q);
      "frm_role_inflight": t_role_inflight(q);
      "frm_age_flush_timing": t_age_flush_timing(q);
      "frm_slot_race": t_slot_race(q);
      "frm_one_beat": t_one_beat(q);
      "frm_age_role_window": t_age_role_window(q);
      default: begin
        gq_report::error({"unknown test ", test});
        gq_report::finish(test);
      end
    endcase
  endtask

endpackage
