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
                        "frm_slot_race", "frm_one_beat", "frm_nonptp_gaps"};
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

  // Frames of frm_nonptp_gaps
  typedef enum int unsigned {
    KIND_UDP,
    KIND_TCP,
    KIND_OTHER_TYPE,
    KIND_CUT_BEFORE_PORT,
    KIND_CUT_IN_PORT,
    KIND_PTP
  } gq_gap_kind_e;

  // Places of a gap, by the beat that it falls in front of
  typedef enum int unsigned {
    PLACE_PORT,
    PLACE_BEFORE,
    PLACE_CSUM,
    PLACE_AFTER,
    PLACE_LATER
  } gq_gap_place_e;

  class gq_gap_case;
    gq_frame      frame;
    gq_bytes_t    sent;
    gq_gap_kind_e kind;
    string        label;
    int           port_beat = -1;
    int           csum_beat = -1;
  endclass

  // What frm_nonptp_gaps sent, drew and checked
  class gq_gap_tally;
    gq_gap_case cases[$];
    string required[$];
    int unsigned hits[string];
    int unsigned frames_of[string];
    int unsigned beats_of[string];
    int unsigned late_of[string];
    string label_order[$];
    int unsigned frames_checked = 0;
    int unsigned beats_checked = 0;
    int unsigned beats_late = 0;
    int unsigned frames_late = 0;
    int unsigned ptp_beats = 0;
    int unsigned ptp_held_beats = 0;
    int unsigned ptp_held_frames = 0;
    int unsigned ptp_frames_bad = 0;

    function void hit(string bin);
      if (!hits.exists(bin)) hits[bin] = 0;
      hits[bin]++;
    endfunction

    function void need(string bin);
      required.push_back(bin);
    endfunction

    function void count(string label, int unsigned beats, int unsigned late);
      if (!frames_of.exists(label)) begin
        label_order.push_back(label);
        frames_of[label] = 0;
        beats_of[label]  = 0;
        late_of[label]   = 0;
      end
      frames_of[label]++;
      beats_of[label] += beats;
      late_of[label] += late;
    endfunction
  endclass

  function automatic string place_name(gq_gap_place_e place);
    case (place)
      PLACE_PORT: return "port";
      PLACE_BEFORE: return "before";
      PLACE_CSUM: return "csum";
      PLACE_AFTER: return "after";
      default: return "later";
    endcase
  endfunction

  function automatic string kind_name(gq_gap_kind_e kind);
    case (kind)
      KIND_UDP: return "UDP";
      KIND_TCP: return "TCP";
      KIND_OTHER_TYPE: return "other type";
      KIND_CUT_BEFORE_PORT: return "cut before port";
      KIND_CUT_IN_PORT: return "cut in port";
      default: return "PTP";
    endcase
  endfunction

  function automatic string encap_name(gq_encap_e encap);
    case (encap)
      ENCAP_L2: return "L2";
      ENCAP_UDP4: return "UDP4";
      ENCAP_UDP6: return "UDP6";
      default: return "none";
    endcase
  endfunction

  // Offset of the UDP or TCP header behind a stack
  function automatic int unsigned l4_offset(gq_stack_t st);
    return 14 + 4 * st.vlans + ((st.encap == ENCAP_UDP6) ? 40 : 4 * st.ihl);
  endfunction

  // A gap before the checksum beat needs a beat between beat 0 and that beat
  function automatic bit place_exists(gq_stack_t st, gq_gap_place_e place);
    return place != PLACE_BEFORE || (l4_offset(st) + 6) / KEEP_W >= 2;
  endfunction

  // Beat that a gap at the given place falls in front of
  function automatic int unsigned place_beat(gq_stack_t st, gq_gap_place_e place);
    int unsigned port = (l4_offset(st) + 2) / KEEP_W;
    int unsigned csum = (l4_offset(st) + 6) / KEEP_W;
    case (place)
      PLACE_PORT: return port;
      PLACE_BEFORE: return urange(1, csum - 1);
      PLACE_CSUM: return csum;
      PLACE_AFTER: return csum + 1;
      default: return urange(csum + 2, csum + 8);
    endcase
  endfunction

  function automatic int unsigned gap_length();
    int unsigned pick = urange(0, 9);
    if (pick < 2) return 1;
    if (pick < 5) return urange(2, 6);
    if (pick < 9) return urange(7, 20);
    return urange(21, 40);
  endfunction

  function automatic string gap_bucket(int unsigned idle);
    if (idle == 1) return "gap 1";
    if (idle <= 6) return "gap 2-6";
    if (idle <= 20) return "gap 7-20";
    return "gap 21-40";
  endfunction

  // Destination ports next to 319 and 320 and far from them
  function automatic logic [15:0] other_port();
    logic [15:0] near[] = '{
        16'd53,
        16'd318,
        16'd321,
        16'h3F01,
        16'h4001,
        16'h113F,
        16'd0,
        16'hFFFF
    };
    if (chance(40)) return near[urange(0, near.size()-1)];
    return 16'(urange(1024, 60000));
  endfunction

  // Gaps in front of the given beats, and a short idle time in front of beat 0
  function automatic void place_gaps(gq_frame f, int unsigned beats[$]);
    f.gap.delete();
    f.gap.push_back(chance(60) ? 0 : urange(1, 8));
    for (int k = 1; k < f.beats(); k++) f.gap.push_back(0);
    foreach (beats[i]) if (beats[i] >= 1 && beats[i] < f.beats()) f.gap[beats[i]] = gap_length();
  endfunction

  // UDP frame of `length` bytes to a port other than 319 and 320, with a PTP-like payload
  function automatic gq_frame udp_other(gq_frame_seq q, gq_stack_t st, int unsigned length,
                                        logic [15:0] port, int unsigned seq, string name);
    gq_frame_spec s = q.spec(st, 4'(urange(0, 15)), 16'(seq), OTHER_PORT);
    gq_bytes_t full;
    s.udp_dport = port;
    foreach (s.tpid[i]) s.tpid[i] = chance(50) ? ETH_VLAN_C : ETH_VLAN_S;
    s.udp_zero_csum = st.encap == ENCAP_UDP4 && chance(10);
    s.corr = urand64();
    s.pad_to = 0;
    full = s.build();
    if (length > full.size()) s.payload_extra = length - full.size();
    repeat (s.payload_extra) s.payload.push_back(urand_byte());
    s.truncate_to = length;
    return q.frame(s, name);
  endfunction

  // Copy of a frame with one field replaced
  function automatic gq_frame patched(gq_frame f, int unsigned offset, int unsigned len,
                                      logic [79:0] value, string name);
    gq_frame copy = new(name);
    copy.data = f.data;
    copy.gap  = f.gap;
    put_field(copy.data, offset, len, value);
    return copy;
  endfunction

  // Length in bytes that puts the gap at `beat` inside a frame that holds its whole UDP header
  function automatic int unsigned gap_frame_length(gq_stack_t st, int unsigned beat,
                                                   output string bucket);
    int unsigned low = l4_offset(st) + 8;
    int unsigned pick = urange(0, 9);
    if (low < 60) low = 60;
    if (low < KEEP_W * beat + 1) low = KEEP_W * beat + 1;
    if (pick < 4) begin
      bucket = "length short";
      return urange(low, (KEEP_W * (beat + 1) > low) ? KEEP_W * (beat + 1) : low);
    end
    if (pick < 7) begin
      bucket = "length medium";
      return urange((KEEP_W * (beat + 1) + 1 > low) ? KEEP_W * (beat + 1) + 1 : low, 300);
    end
    bucket = "length long";
    return urange((301 > low) ? 301 : low, 1500);
  endfunction

  // Beat of the first field that a rewrite can change, where a hold starts
  function automatic int unsigned hold_start(gq_pm_t p);
    return ((p.encap == ENCAP_L2) ? p.ptp_off + PTP_OFF_CORR : p.csum_off) / KEEP_W;
  endfunction

  // Beat of the 54th byte of the PTP message, or the last beat of a shorter frame
  function automatic int unsigned hold_end(gq_pm_t p, int unsigned beats);
    int unsigned stop = (p.ptp_off + 53) / KEEP_W;
    return (stop < beats) ? stop : beats - 1;
  endfunction

  // PTP frame with a gap, most often between its first changed field and its last needed byte
  function automatic gq_frame ptp_gapped(gq_frame_seq q, int unsigned seq);
    logic [3:0] types[] = '{
        MSG_DELAY_REQ,
        MSG_DELAY_REQ,
        MSG_SYNC,
        MSG_ANNOUNCE,
        MSG_FOLLOW_UP,
        MSG_DELAY_RESP,
        MSG_PDELAY_REQ
    };
    gq_stack_t st = q.stacks[urange(0, q.stacks.size()-1)];
    logic [3:0] msg = types[urange(0, types.size()-1)];
    gq_frame_spec s = q.spec(st, msg, 16'(seq), OWN_PORT);
    gq_frame f;
    gq_pm_t p;
    int unsigned beats[$];
    foreach (s.tpid[i]) s.tpid[i] = chance(50) ? ETH_VLAN_C : ETH_VLAN_S;
    if (st.encap != ENCAP_L2) s.udp_dport = chance(50) ? UDP_PTP_EVENT : UDP_PTP_GENERAL;
    s.udp_zero_csum = st.encap == ENCAP_UDP4 && chance(10);
    if (msg == MSG_SYNC && chance(50)) s.flags = 16'h0000;
    s.corr = urand64();
    s.payload_extra = chance(50) ? 0 : urange(1, 400);
    repeat (s.payload_extra) s.payload.push_back(urand_byte());
    f = q.frame(s, $sformatf("PTP type %0d %s", msg, q.stack_name(st)));
    p = parse_frame(f.data);
    if (chance(70) && hold_end(p, f.beats()) > hold_start(p))
      beats.push_back(urange(hold_start(p) + 1, hold_end(p, f.beats())));
    else if (chance(70)) beats.push_back(urange(1, f.beats() - 1));
    place_gaps(f, beats);
    return f;
  endfunction

  // Send a frame, and note what the test must check on it
  task automatic send_gap_case(gq_frame_seq q, gq_gap_tally tally, gq_frame f, gq_gap_kind_e kind,
                               string label, gq_stack_t st);
    gq_gap_case c = new();
    gq_pm_t p = parse_frame(f.data);
    c.frame = f;
    c.sent  = f.data;
    c.kind  = kind;
    c.label = {kind_name(kind), " ", label};
    if (kind == KIND_PTP) c.label = $sformatf("PTP %s/%0dvlan", encap_name(p.encap), p.vlans);
    if (kind inside {KIND_UDP, KIND_TCP}) begin
      c.port_beat = (l4_offset(st) + 2) / KEEP_W;
      c.csum_beat = (l4_offset(st) + 6) / KEEP_W;
    end
    gq_report::check(p.ptp == (kind == KIND_PTP), $sformatf(
                     "%s is %s by the parser model", f.name, (kind == KIND_PTP) ? "PTP" : "not PTP"
                     ));
    tally.cases.push_back(c);
    q.send_tx(f);
  endtask

  function automatic string cycle_list(longint cycles[$]);
    string text = "";
    foreach (cycles[i]) text = {text, (i == 0) ? "" : " ", $sformatf("%0d", cycles[i])};
    return text;
  endfunction

  // Every beat of a frame that is not PTP leaves D_TX cycles after it was accepted, unchanged
  function automatic void check_fixed(gq_gap_tally tally, gq_gap_case c, gq_tx_seen seen);
    gq_tx_exp x = seen.x;
    int unsigned n = (c.sent.size() + KEEP_W - 1) / KEEP_W;
    int unsigned late = 0;
    int first_late = -1;
    gq_report::check(bytes_equal(seen.data, c.sent), $sformatf(
                     "%s (%s) leaves tx_out unchanged", c.frame.name, c.label));
    gq_report::check(!seen.err && seen.user_ok, $sformatf(
                     "%s leaves with tx_out_tuser zero", c.frame.name));
    gq_report::check(seen.ready_ok, $sformatf("tx_out_tready high while %s passed", c.frame.name));
    if (x.in_cycle.size() != n || seen.cycles.size() != n) begin
      gq_report::error($sformatf(
                       "%s: %0d beats sent, %0d accepted, %0d left",
                       c.frame.name,
                       n,
                       x.in_cycle.size(),
                       seen.cycles.size()
                       ));
      return;
    end
    for (int k = 0; k < n; k++) begin
      logic [KEEP_W-1:0] keep = '1;
      if (k + 1 == n) keep = KEEP_W'((64'd1 << (c.sent.size() - KEEP_W * k)) - 64'd1);
      gq_report::check(seen.keep[k] === keep, $sformatf(
                       "%s beat %0d tkeep %h, want %h", c.frame.name, k, seen.keep[k], keep));
      if (seen.cycles[k] != x.in_cycle[k] + D_TX) begin
        late++;
        if (first_late < 0) first_late = k;
      end
    end
    tally.frames_checked++;
    tally.beats_checked += n;
    tally.count(c.label, n, late);
    if (late > 0) begin
      string text = $sformatf(
          "%s (%s): %0d of %0d beats off D_TX, first beat %0d in %0d out %0d, want %0d, beats in at %s, out at %s",
          c.frame.name,
          c.label,
          late,
          n,
          first_late,
          x.in_cycle[first_late],
          seen.cycles[first_late],
          x.in_cycle[first_late] + D_TX,
          cycle_list(
              x.in_cycle
          ),
          cycle_list(
              seen.cycles
          )
      );
      tally.beats_late += late;
      tally.frames_late++;
      if (tally.frames_late <= 10) gq_report::info({"late: ", text});
      gq_report::error(text);
    end else begin
      gq_report::check(1'b1, "every beat at D_TX");
    end
  endfunction

  // A PTP frame may be held: its beats from the first changed field up to the beat of the 54th
  // byte of the message leave back to back from D_TX - 2 cycles after that beat is accepted, and
  // that beat keeps D_TX, as every other beat does
  function automatic void check_held(gq_gap_tally tally, gq_gap_case c, gq_tx_seen seen);
    gq_tx_exp x = seen.x;
    gq_pm_t p = parse_frame(c.sent);
    int unsigned n = seen.cycles.size();
    int first;
    int stop;
    int unsigned held = 0;
    bit bad = 0;
    gq_report::check(bytes_equal(seen.data, x.data), $sformatf(
                     "%s (%s) leaves tx_out as the model has it", c.frame.name, c.label));
    gq_report::check(seen.ready_ok, $sformatf("tx_out_tready high while %s passed", c.frame.name));
    if (x.in_cycle.size() != n || n == 0) begin
      gq_report::error($sformatf(
                       "%s: %0d beats accepted, %0d left", c.frame.name, x.in_cycle.size(), n));
      return;
    end
    first = hold_start(p);
    stop  = hold_end(p, n);
    for (int k = 0; k < n; k++) begin
      longint fixed = x.in_cycle[k] + D_TX;
      longint back_to_back = x.in_cycle[stop] + D_TX - 2 + (k - first);
      bit may_wait = k >= first && k < stop;
      bit ok = seen.cycles[k] == fixed || (may_wait && seen.cycles[k] == back_to_back);
      string want = $sformatf("%0d", fixed);
      if (may_wait) want = $sformatf("%0d or %0d", fixed, back_to_back);
      if (seen.cycles[k] != fixed) held++;
      if (!ok && !bad) begin
        string text = $sformatf(
            "%s (%s) beat %0d: in %0d out %0d, want %s, hold from beat %0d to %0d, beats in at %s, out at %s",
            c.frame.name,
            c.label,
            k,
            x.in_cycle[k],
            seen.cycles[k],
            want,
            first,
            stop,
            cycle_list(
                x.in_cycle
            ),
            cycle_list(
                seen.cycles
            )
        );
        tally.ptp_frames_bad++;
        if (tally.ptp_frames_bad <= 10) gq_report::info({"off the hold rule: ", text});
        gq_report::error(text);
        bad = 1;
      end
    end
    if (!bad) gq_report::check(1'b1, "PTP frame beats at D_TX or held");
    tally.count(c.label, n, 0);
    tally.ptp_beats += n;
    tally.ptp_held_beats += held;
    if (held > 0) tally.ptp_held_frames++;
  endfunction

  // Note the gap places and lengths that the frame was accepted with
  function automatic void note_gaps(gq_gap_tally tally, gq_gap_case c, gq_tx_seen seen);
    gq_tx_exp x = seen.x;
    gq_pm_t   p = parse_frame(c.sent);
    for (int k = 1; k < x.in_cycle.size(); k++) begin
      longint idle = x.in_cycle[k] - x.in_cycle[k-1] - 1;
      if (idle == 0) continue;
      tally.hit(gap_bucket(int'(idle)));
      tally.hit({c.label, " gap"});
      if (c.kind == KIND_PTP && k > hold_start(p) && k <= hold_end(p, x.in_cycle.size()))
        tally.hit({"PTP ", encap_name(p.encap), " gap inside the hold"});
      if (c.csum_beat < 0) continue;
      if (k == c.port_beat) tally.hit({c.label, " @port"});
      if (k >= 1 && k < c.csum_beat) tally.hit({c.label, " @before"});
      if (k == c.csum_beat) tally.hit({c.label, " @csum"});
      if (k == c.csum_beat + 1) tally.hit({c.label, " @after"});
      if (k >= c.csum_beat + 2) tally.hit({c.label, " @later"});
    end
  endfunction

  // UDP frames to other ports, and the same frames over TCP and other EtherTypes, with gaps
  // around the checksum beat, among cut frames and gapped PTP frames
  task automatic t_nonptp_gaps(gq_frame_seq q);
    logic [15:0] types[] = '{16'h0806, 16'h88CC, 16'h88B5, 16'h22F0, 16'h8847, 16'h88F8};
    gq_stack_t udp[$];
    gq_gap_tally tally = new();
    int unsigned seq = 4000;
    foreach (q.stacks[k]) if (q.stacks[k].encap != ENCAP_L2) udp.push_back(q.stacks[k]);
    q.bring_up(ROLE_MASTER, 0, 1);
    q.env.keep_tx_seen = 1;

    // Bins that must be drawn
    foreach (udp[k]) begin
      string name = q.stack_name(udp[k]);
      for (int place = PLACE_PORT; place <= PLACE_LATER; place++) begin
        if (!place_exists(udp[k], gq_gap_place_e'(place))) continue;
        tally.need({"UDP ", name, " @", place_name(gq_gap_place_e'(place))});
        tally.need({"TCP ", name, " @", place_name(gq_gap_place_e'(place))});
      end
      tally.need({"cut before port ", name, " gap"});
      tally.need({"cut in port ", name, " gap"});
    end
    for (int v = 0; v < 3; v++) tally.need($sformatf("other type %0dvlan gap", v));
    foreach (types[i]) tally.need($sformatf("EtherType %04h", types[i]));
    tally.need("gap 1");
    tally.need("gap 2-6");
    tally.need("gap 7-20");
    tally.need("gap 21-40");
    tally.need("length short");
    tally.need("length medium");
    tally.need("length long");
    for (int i = 0; i < 2; i++) begin
      tally.need($sformatf("outer TPID %04h", i ? ETH_VLAN_S : ETH_VLAN_C));
      tally.need($sformatf("inner TPID %04h", i ? ETH_VLAN_S : ETH_VLAN_C));
    end
    tally.need("PTP L2 gap inside the hold");
    tally.need("PTP UDP4 gap inside the hold");
    tally.need("PTP UDP6 gap inside the hold");

    // Every UDP stack and gap place, then as many frames at random
    for (int round = 0; round < 2; round++) begin
      int unsigned draws = (round == 0) ? udp.size() * 5 : 300;
      gq_report::info(round == 0 ? "sending every stack and gap place" : "sending a random mix");
      for (int i = 0; i < draws; i++) begin
        gq_stack_t st = (round == 0) ? udp[i/5] : udp[urange(0, udp.size()-1)];
        gq_gap_place_e place = gq_gap_place_e'((round == 0) ? i % 5 : urange(0, 4));
        string name = q.stack_name(st);
        int unsigned l4 = l4_offset(st);
        int unsigned etype_at = 12 + 4 * st.vlans;
        int unsigned beats[$];
        string bucket;
        gq_frame f;
        logic [15:0] etype = types[urange(0, types.size()-1)];
        int unsigned length;
        if (!place_exists(st, place)) place = PLACE_CSUM;
        beats.push_back(place_beat(st, place));
        length = gap_frame_length(st, beats[0], bucket);
        f = udp_other(q, st, length, other_port(), seq++, {"UDP to another port, ", name});
        if (chance(25)) beats.push_back(urange(1, f.beats() - 1));
        place_gaps(f, beats);
        tally.hit(bucket);
        if (st.vlans >= 1) tally.hit($sformatf("outer TPID %04h", 16'(get_field(f.data, 12, 2))));
        if (st.vlans == 2) tally.hit($sformatf("inner TPID %04h", 16'(get_field(f.data, 16, 2))));
        send_gap_case(q, tally, f, KIND_UDP, name, st);

        // the same frame over TCP, to the PTP ports or others, and over another EtherType
        f = patched(f, etype_at + ((st.encap == ENCAP_UDP6) ? 8 : 11), 1, 80'd6, {"TCP, ", name});
        if (chance(50)) put_field(f.data, l4 + 2, 2, chance(50) ? UDP_PTP_EVENT : UDP_PTP_GENERAL);
        send_gap_case(q, tally, f, KIND_TCP, name, st);
        f = patched(f, etype_at, 2, 80'(etype),
                    $sformatf("EtherType %04h, %0d tags", etype, st.vlans));
        tally.hit($sformatf("EtherType %04h", etype));
        send_gap_case(q, tally, f, KIND_OTHER_TYPE, $sformatf("%0dvlan", st.vlans), st);

        // a frame that ends before or inside its destination port, which may be 319 or 320
        if (round == 1 || place == PLACE_CSUM || place == PLACE_AFTER) begin
          bit inside_port = (round == 0) ? place == PLACE_AFTER : chance(50);
          int unsigned shortest = (l4 - 4 > KEEP_W) ? l4 - 4 : KEEP_W + 1;
          logic [15:0] port = chance(70) ? UDP_PTP_EVENT : other_port();
          length = inside_port ? l4 + 3 : urange(shortest, l4 + 2);
          f = udp_other(q, st, length, port, seq++,
                        $sformatf("UDP cut at %0d bytes, %s", length, name));
          beats.delete();
          beats.push_back(urange(1, f.beats() - 1));
          place_gaps(f, beats);
          send_gap_case(q, tally, f, inside_port ? KIND_CUT_IN_PORT : KIND_CUT_BEFORE_PORT, name,
                        st);
        end

        // now and then a PTP frame, which may be held
        if (chance(35)) send_gap_case(q, tally, ptp_gapped(q, seq++), KIND_PTP, "", st);
        while (q.env.txd.queue.size() > 16) q.env.wait_cycles(8);
      end
    end
    q.env.wait_quiet();

    // Check every frame against the rule for its kind
    gq_report::check(q.env.tx_seen.size() == tally.cases.size(), $sformatf(
                     "%0d frames sent, %0d left tx_out", tally.cases.size(), q.env.tx_seen.size()));
    foreach (tally.cases[i]) begin
      gq_gap_case c = tally.cases[i];
      if (i >= q.env.tx_seen.size()) break;
      note_gaps(tally, c, q.env.tx_seen[i]);
      if (c.kind == KIND_PTP) check_held(tally, c, q.env.tx_seen[i]);
      else check_fixed(tally, c, q.env.tx_seen[i]);
    end

    // Report per stack, then the bins that were never drawn
    foreach (tally.label_order[i]) begin
      string s = tally.label_order[i];
      string places = "";
      foreach (tally.hits[bin])
      if (bin.len() > s.len() + 2 && bin.substr(0, s.len() + 1) == {s, " @"})
        places = {
          places, $sformatf(" %s %0d", bin.substr(s.len() + 2, bin.len() - 1), tally.hits[bin])
        };
      gq_report::info($sformatf(
                      "  %s: %0d frames, %0d beats, %0d late%s",
                      s,
                      tally.frames_of[s],
                      tally.beats_of[s],
                      tally.late_of[s],
                      (places == "") ? "" : {", gaps at", places}
                      ));
    end
    gq_report::info($sformatf(
                    "%0d frames that are not PTP, %0d beats checked at D_TX, %0d late in %0d frames",
                    tally.frames_checked,
                    tally.beats_checked,
                    tally.beats_late,
                    tally.frames_late
                    ));
    gq_report::info($sformatf(
                    "%0d beats of PTP frames checked, %0d held in %0d frames, %0d frames off the hold rule",
                    tally.ptp_beats,
                    tally.ptp_held_beats,
                    tally.ptp_held_frames,
                    tally.ptp_frames_bad
                    ));
    foreach (tally.required[i])
      gq_report::check(tally.hits.exists(tally.required[i]), {"drawn: ", tally.required[i]});
    q.env.expect_min[CNT_TX_DELAY_REQ] = 20;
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
      "frm_nonptp_gaps": t_nonptp_gaps(q);
      default: begin
        gq_report::error({"unknown test ", test});
        gq_report::finish(test);
      end
    endcase
  endtask

endpackage
