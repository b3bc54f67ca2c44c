// Frame tests

package gq_frame_tests;
  import gq_pkg::*;
  import gq_tb_pkg::*;
  import gq_frame_pkg::*;
  import gq_port_model_pkg::*;
  import gq_frame_env_pkg::*;

  localparam logic [79:0] OWN_PORT = 80'h0011_22FF_FE33_4455_0001;
  localparam logic [79:0] PARENT_PORT = 80'hAABB_CCFF_FEDD_EEFF_0007;
  localparam logic [79:0] PEER_PORT = 80'h5566_77FF_FE88_99AA_0003;
  localparam logic [79:0] OTHER_PORT = 80'h0102_03FF_FE04_0506_0009;
  localparam logic [7:0] DOMAIN = 8'd24;
  localparam int unsigned SEQ_HOLD = 3000;
  localparam int unsigned SEQ_TRIES = 8;

  // Header stacks that the parser accepts
  typedef struct {
    gq_encap_e   encap;
    int unsigned vlans;
    int unsigned ihl;
  } gq_stack_t;

  class gq_frame_seq;
    gq_frame_env env;
    gq_stack_t stacks[$];
    int unsigned sent = 0;

    function new(gq_frame_env env);
      this.env = env;
      for (int v = 0; v < 3; v++) begin
        stacks.push_back('{ENCAP_L2, v, 5});
        for (int ihl = 5; ihl <= 15; ihl++) stacks.push_back('{ENCAP_UDP4, v, ihl});
        stacks.push_back('{ENCAP_UDP6, v, 5});
      end
    endfunction

    function string stack_name(gq_stack_t s);
      case (s.encap)
        ENCAP_L2: return $sformatf("L2/%0dvlan", s.vlans);
        ENCAP_UDP4: return $sformatf("UDP4-IHL%0d/%0dvlan", s.ihl, s.vlans);
        default: return $sformatf("UDP6/%0dvlan", s.vlans);
      endcase
    endfunction

    function gq_frame_spec spec(gq_stack_t st, logic [3:0] msg_type, logic [15:0] seq,
                                logic [79:0] src_port, logic [7:0] domain = DOMAIN);
      gq_frame_spec s = new();
      s.encap = st.encap;
      s.vlans = st.vlans;
      s.ihl = st.ihl;
      s.ihl_field = st.ihl;
      s.msg_type = msg_type;
      s.seq = seq;
      s.src_port = src_port;
      s.domain = domain;
      s.flags = (msg_type == MSG_SYNC) ? 16'h0200 : 16'h0000;
      s.corr = 64'd0;
      if (st.vlans == 2 && ($urandom % 2)) s.tpid = '{ETH_VLAN_C, ETH_VLAN_S};
      return s;
    endfunction

    function gq_frame frame(gq_frame_spec s, string name);
      gq_frame f = new(name);
      f.data = s.build();
      return f;
    endfunction

    function gq_frame non_ptp(int unsigned len, string name = "non-PTP");
      gq_frame f = new(name);
      int unsigned kind = $urandom % 4;
      gq_frame_spec s = new();
      s.non_ptp = 1;
      s.encap = ENCAP_NONE;
      s.vlans = $urandom % 3;
      s.ethertype = (kind == 0) ? 16'h0806 : (kind == 1) ? 16'h88CC : 16'h0800;
      if (kind >= 2) begin
        // UDP on ports other than 319 and 320
        s.non_ptp = 0;
        s.encap = (kind == 2) ? ENCAP_UDP4 : ENCAP_UDP6;
        s.udp_dport = 16'd1234 + 16'($urandom % 100);
      end
      s.payload_extra = (len > 120) ? len - 120 : 0;
      s.pad_to = len;
      f.data = s.build();
      return f;
    endfunction

    // Common bring-up: identities, latencies, role and valid time
    task automatic bring_up(gq_role_e role, bit servo_en, bit hw_fup_en, logic [7:0] age_limit = 30,
                            logic [31:0] age_tick = 200, bit with_time = 1,
                            logic [29:0] start_ns = 30'd999_990_000);
      env.drain_on = 1;
      env.set_port_identity(OWN_PORT, PARENT_PORT, DOMAIN);
      env.set_latency(32'($urandom % 32'h0008_0000), 32'($urandom % 32'h0008_0000), 64'($signed(
                      32'($urandom % 32'h0010_0000)) - 32'sh0008_0000));
      env.set_age(age_limit, age_tick);
      env.set_ctrl(role, servo_en, hw_fup_en, with_time);
      if (with_time) env.set_time(48'h0000_5F00_1234 + 48'($urandom % 1000), start_ns, $urandom);
      prime();
    endtask

    // Frames that pass the resync and first-frame marks after reset
    task automatic prime();
      env.rxd.send(non_ptp(64, "rx after reset"));
      env.txd.send(non_ptp(64, "tx discarded after reset"));
      env.txd.send(non_ptp(64, "tx first after reset"));
      env.wait_quiet();
    endtask

    task automatic send_rx(gq_frame f);
      env.rxd.send(f);
    endtask

    task automatic send_tx(gq_frame f);
      env.txd.send(f);
    endtask

    task automatic send_template(gq_frame_spec s, string name);
      gq_frame f = frame(s, name);
      f.tmpl = 1;
      env.txd.send(f);
    endtask

    // Follow_Up template for a Sync that this port sends
    function gq_frame_spec fup_for(gq_frame_spec sync, logic [63:0] base = 64'd0);
      gq_frame_spec s = new();
      s.encap = sync.encap;
      s.vlans = sync.vlans;
      s.tpid = sync.tpid;
      s.ihl = sync.ihl;
      s.ihl_field = sync.ihl_field;
      s.msg_type = MSG_FOLLOW_UP;
      s.flags = 16'h0000;
      s.seq = sync.seq;
      s.domain = sync.domain;
      s.src_port = sync.src_port;
      s.corr = base;
      s.udp_dport = UDP_PTP_GENERAL;
      return s;
    endfunction

    // Delay_Resp template answering a Delay_Req
    function gq_frame_spec dresp_for(gq_frame_spec dreq, logic [63:0] base = 64'd0);
      gq_frame_spec s = new();
      s.encap = dreq.encap;
      s.vlans = dreq.vlans;
      s.tpid = dreq.tpid;
      s.ihl = dreq.ihl;
      s.ihl_field = dreq.ihl_field;
      s.msg_type = MSG_DELAY_RESP;
      s.seq = dreq.seq;
      s.domain = dreq.domain;
      s.src_port = OWN_PORT;
      s.req_port = dreq.src_port;
      s.corr = base;
      s.flags = 16'h0000;
      s.udp_dport = UDP_PTP_GENERAL;
      return s;
    endfunction

    // Frame with a third VLAN tag, which the parser does not skip
    function gq_frame three_tags(gq_frame_spec s, string name);
      gq_frame f = new(name);
      logic [31:0] tag = {($urandom % 2) ? ETH_VLAN_S : ETH_VLAN_C, 16'h012C};
      s.vlans = 2;
      f.data  = s.build();
      for (int i = 0; i < 4; i++) f.data.insert(20 + i, tag[31-8*i-:8]);
      return f;
    endfunction

    // Overwrite the UDP checksum; the core does not verify it, it only updates it
    function void force_csum(gq_frame f, logic [15:0] value);
      gq_pm_t p = parse_frame(f.data);
      if (p.csum_en) put_field(f.data, p.csum_off, 2, 80'(value));
    endfunction

    // A gap before every beat but the first
    function void gap_every_beat(gq_frame f, int unsigned max_gap);
      f.gap.delete();
      f.gap.push_back(0);
      for (int k = 1; k < f.beats(); k++) f.gap.push_back(urange(1, max_gap));
    endfunction

    task automatic wait_tx_idle();
      while (env.txd.busy || env.txd.queue.size() != 0) env.wait_cycles(1);
    endtask

    // Let every tx_in frame leave tx_out and its insert settle, so that a later rx request on
    // the same key cannot race it through the store arbiter
    task automatic wait_tx_drained();
      wait_tx_idle();
      while (env.txi_cur != null || env.txo_active || env.model.pass_q.size() != 0)
        env.wait_cycles(1);
      env.wait_cycles(CAPTURE_LAT + 16);
    endtask

    // Draws of the random tests. sequenceIds still open in the store or sent recently are
    // drawn again, because two exchanges on one key could race through the store arbiter.
    gq_spec_stats stats = new("random");
    longint seq_last_use[int unsigned];
    int unsigned seq_redraws = 0;
    int unsigned seq_draws = 0;
    int unsigned seq_wrap_draws = 0;
    int unsigned seq_forced = 0;
    int unsigned seq_moves = 0;

    function void draw_check(bit ok, string what);
      gq_report::check(ok, {"randomize() of the ", what});
    endfunction

    function bit seq_busy(logic [15:0] seq);
      if (seq_last_use.exists(seq) && env.cycle - seq_last_use[seq] < SEQ_HOLD) return 1;
      foreach (env.model.store[i]) if (env.model.store[i].key.seq_id == seq) return 1;
      return 0;
    endfunction

    // Count the draw and tell whether it has to be drawn again
    function bit seq_redraw(logic [15:0] seq);
      seq_draws++;
      if (seq >= 16'd65533 || seq <= 16'd2) seq_wrap_draws++;
      if (!seq_busy(seq)) return 0;
      seq_redraws++;
      return 1;
    endfunction

    // Move a sequenceId in use to a free one of the same weight bucket, which keeps the weights
    // without another draw of the whole frame
    function bit seq_move(gq_frame_spec s);
      int unsigned lo = 3;
      int unsigned hi = 65532;
      if (s.seq >= 16'd65533) begin
        lo = 65533;
        hi = 65535;
      end else if (s.seq <= 16'd2) begin
        lo = 0;
        hi = 2;
      end
      for (int k = 0; k < SEQ_TRIES; k++) begin
        logic [15:0] pick = 16'(urange(lo, hi));
        if (!seq_busy(pick)) begin
          s.seq = pick;
          seq_moves++;
          return 1;
        end
      end
      return 0;
    endfunction

    // Keep the last draw, moved off the wrap if every try was still in use
    function void take_seq(gq_frame_spec s);
      while (seq_busy(
          s.seq
      )) begin
        s.seq = 16'(urange(3, 65532));
        seq_forced++;
      end
      seq_last_use[s.seq] = env.cycle;
      stats.note(s);
    endfunction

    // Fields that a draw fixes are set and kept out of the solver, which spends its time on
    // every random bit, so the port identity and a fixed message type are not random here
    function void fix_port(gq_frame_spec s, logic [79:0] port);
      s.home_domain = DOMAIN;
      s.src_port = port;
      s.src_port.rand_mode(0);
    endfunction

    function gq_frame_spec draw_ptp(logic [3:0] kind, logic [79:0] port);
      gq_frame_spec s = new();
      fix_port(s, port);
      s.msg_type = kind;
      s.msg_type.rand_mode(0);
      for (int tries = 0; tries < SEQ_TRIES; tries++) begin
        draw_check(s.randomize(), "PTP frame");
        if (!seq_redraw(s.seq) || seq_move(s)) break;
      end
      take_seq(s);
      return s;
    endfunction

    function gq_frame_spec draw_dreq(logic [79:0] port);
      gq_dreq_spec s = new();
      fix_port(s, port);
      for (int tries = 0; tries < SEQ_TRIES; tries++) begin
        draw_check(s.randomize(), "Delay_Req");
        if (!seq_redraw(s.seq) || seq_move(s)) break;
      end
      take_seq(s);
      return s;
    endfunction

    function gq_frame_spec draw_other_ptp(logic [79:0] port);
      gq_frame_spec s = new();
      fix_port(s, port);
      draw_check(s.randomize() with {
                 msg_type inside {MSG_ANNOUNCE, MSG_SIGNALING, MSG_PDELAY_REQ, MSG_MANAGEMENT,
                         MSG_PDELAY_RESP, MSG_PDELAY_RESP_FUP};
                 }, "other PTP frame");
      stats.note(s);
      return s;
    endfunction

    function gq_template_spec draw_template(gq_frame_spec answered, logic [79:0] responder);
      gq_template_spec s = new(answered, responder);
      s.home_domain = DOMAIN;
      draw_check(s.randomize(), "template");
      stats.note(s);
      return s;
    endfunction

    task automatic wait_rx_idle();
      while (env.rxd.busy || env.rxd.queue.size() != 0) env.wait_cycles(1);
    endtask
  endclass

  // Master: two-step Sync with Follow_Up, Delay_Req answered by Delay_Resp
  task automatic t_master_basic(gq_frame_seq q);
    q.env.tx_ready_pct = 85;
    q.env.rx_ready_pct = 90;
    q.bring_up(ROLE_MASTER, 0, 1);
    for (int i = 0; i < 12; i++) begin
      gq_stack_t st = q.stacks[(i*7)%q.stacks.size()];
      gq_frame_spec sync = q.spec(st, MSG_SYNC, 16'(100 + i), OWN_PORT);
      gq_frame_spec dreq = q.spec(
          q.stacks[(i*5+3)%q.stacks.size()], MSG_DELAY_REQ, 16'(200 + i), PEER_PORT
      );
      dreq.corr = 64'(i * 1000);
      q.send_tx(q.frame(sync, {"Sync ", q.stack_name(st)}));
      if (i % 3 == 0) q.send_tx(q.non_ptp(60 + 37 * i));
      q.send_template(q.fup_for(sync, 64'(i) << 20), "Follow_Up template");
      q.send_rx(q.frame(dreq, "Delay_Req"));
      q.send_rx(q.non_ptp(64 + 50 * i));
      q.env.wait_cycles(150);
      q.send_template(q.dresp_for(dreq, -64'(i)), "Delay_Resp template");
      q.env.wait_cycles(40);
    end
    q.env.expect_min[CNT_SYNC_FOLLOW_UP]  = 12;
    q.env.expect_min[CNT_DELAY_RESP_SENT] = 12;
    q.env.finish(1);
  endtask

  // Slave: Sync, Follow_Up and Delay_Resp in, Delay_Req out
  task automatic t_slave_basic(gq_frame_seq q);
    q.env.tx_ready_pct = 90;
    q.env.rx_ready_pct = 85;
    q.bring_up(ROLE_SLAVE, 1, 0);
    for (int i = 0; i < 10; i++) begin
      gq_stack_t st = q.stacks[(i*11)%q.stacks.size()];
      gq_frame_spec sync = q.spec(st, MSG_SYNC, 16'(300 + i), PARENT_PORT);
      gq_frame_spec fup = q.spec(st, MSG_FOLLOW_UP, 16'(300 + i), PARENT_PORT);
      gq_frame_spec dreq = q.spec(
          q.stacks[(i*3+1)%q.stacks.size()], MSG_DELAY_REQ, 16'(400 + i), OWN_PORT
      );
      gq_frame_spec dresp;
      sync.corr = urand64() >> 20;
      fup.corr = 64'(i) << 16;
      fup.body_ts = {48'(1000 + i), 32'(i * 7)};
      dreq.corr = 64'(i);
      q.send_rx(q.frame(sync, "Sync from parent"));
      q.send_rx(q.non_ptp(100));
      q.send_tx(q.frame(dreq, "Delay_Req"));
      q.send_tx(q.non_ptp(80 + 13 * i));
      q.env.wait_cycles(60);
      q.send_rx(q.frame(fup, "Follow_Up from parent"));
      q.env.wait_cycles(100);
      dresp = q.dresp_for(dreq, 64'(i));
      dresp.src_port = PARENT_PORT;
      dresp.body_ts = {48'(2000 + i), 32'(i * 3)};
      q.send_rx(q.frame(dresp, "Delay_Resp for this port"));
    end

    // messages that must not match
    begin
      gq_frame_spec s = q.spec(q.stacks[0], MSG_SYNC, 16'd500, OTHER_PORT);
      q.send_rx(q.frame(s, "Sync from another port"));
      s = q.spec(q.stacks[0], MSG_SYNC, 16'd501, PARENT_PORT, DOMAIN + 1);
      q.send_rx(q.frame(s, "Sync in another domain"));
      s = q.spec(q.stacks[0], MSG_FOLLOW_UP, 16'd502, PARENT_PORT);
      q.send_rx(q.frame(s, "Follow_Up without Sync"));
      s = q.spec(q.stacks[0], MSG_DELAY_RESP, 16'd503, PARENT_PORT);
      s.req_port = OTHER_PORT;
      q.send_rx(q.frame(s, "Delay_Resp for another port"));
      s = q.spec(q.stacks[0], MSG_SYNC, 16'd504, OWN_PORT);
      q.send_tx(q.frame(s, "Sync sent in slave role"));
    end
    q.env.expect_min[CNT_MATCH_SYNC_RX] = 10;
    q.env.expect_min[CNT_MATCH_DELAY_TX] = 10;
    q.env.expect_min[CNT_ORPHAN] = 1;
    q.env.expect_min[CNT_SYNC_TX_TIMESTAMP] = 1;
    q.env.finish(1);
  endtask

  // Non-PTP traffic both ways: unchanged and at fixed latency
  task automatic t_nonptp(gq_frame_seq q);
    q.bring_up(ROLE_MASTER, 0, 1);
    for (int i = 0; i < 40; i++) begin
      q.send_rx(q.non_ptp(urange(60, 600)));
      q.send_tx(q.non_ptp(urange(60, 600)));
    end
    q.env.wait_quiet();
    q.env.rx_ready_pct = 70;
    q.env.tx_ready_pct = 70;
    q.env.rxd.gap_percent = 20;
    q.env.txd.gap_percent = 20;
    q.env.rxd.ifg_max = 4;
    q.env.txd.ifg_max = 4;
    for (int i = 0; i < 40; i++) begin
      q.send_rx(q.non_ptp(urange(60, 1500)));
      q.send_tx(q.non_ptp(urange(60, 1500)));
    end
    q.env.wait_quiet();
    q.env.rx_ready_pct = 100;
    q.env.tx_ready_pct = 100;
    q.env.rxd.gap_percent = 0;
    q.env.txd.gap_percent = 0;
    for (int i = 0; i < 20; i++) begin
      q.send_rx(q.non_ptp(urange(60, 300)));
      q.send_tx(q.non_ptp(urange(60, 300)));
    end
    q.env.finish();
  endtask

  // Every header stack for every message type, both ways, with fills
  task automatic t_stacks(gq_frame_seq q);
    logic [3:0] types[10] = '{
        MSG_SYNC,
        MSG_DELAY_REQ,
        MSG_PDELAY_REQ,
        MSG_PDELAY_RESP,
        MSG_FOLLOW_UP,
        MSG_DELAY_RESP,
        MSG_PDELAY_RESP_FUP,
        MSG_ANNOUNCE,
        MSG_SIGNALING,
        MSG_MANAGEMENT
    };
    int unsigned seq = 1000;
    q.env.tx_ready_pct = 90;
    q.bring_up(ROLE_MASTER, 0, 1);
    foreach (q.stacks[k]) begin
      gq_stack_t st = q.stacks[k];
      foreach (types[t]) begin
        gq_frame_spec s = q.spec(st, types[t], 16'(seq++), PEER_PORT);
        if (types[t] == MSG_SYNC) s.flags = 16'h0000;
        s.corr = urand64();
        q.send_rx(q.frame(s, $sformatf("rx type %0d %s", types[t], q.stack_name(st))));
        s = q.spec(st, types[t], 16'(seq++), OTHER_PORT);
        s.corr = urand64();
        if (types[t] == MSG_SYNC) s.flags = 16'h0000;
        q.send_tx(q.frame(s, $sformatf("tx type %0d %s", types[t], q.stack_name(st))));
      end

      // Sync with Follow_Up and Delay_Req with Delay_Resp on this stack
      begin
        gq_frame_spec sync = q.spec(st, MSG_SYNC, 16'(seq++), OWN_PORT);
        gq_frame_spec dreq = q.spec(st, MSG_DELAY_REQ, 16'(seq++), PEER_PORT);
        q.send_tx(q.frame(sync, {"Sync ", q.stack_name(st)}));
        q.send_template(q.fup_for(sync, urand64() >> 2), "Follow_Up template");
        q.send_rx(q.frame(dreq, {"Delay_Req ", q.stack_name(st)}));
        q.wait_rx_idle();
        q.env.wait_cycles(30);
        q.send_template(q.dresp_for(dreq, -(urand64() >> 2)), "Delay_Resp template");
      end
      q.wait_tx_idle();
    end
    q.env.expect_min[CNT_SYNC_FOLLOW_UP] = 39;
    q.env.expect_min[CNT_DELAY_RESP_SENT] = 39;
    q.env.expect_min[CNT_RX_OTHER_PTP] = 234;
    q.env.finish(1);
  endtask

  // Frames of the scapy corpus, both ways
  task automatic t_corpus(gq_frame_seq q);
    string path;
    int fd;
    int n = 0;
    if (!$value$plusargs("CORPUS=%s", path)) path = "dv/tests/cases/frames.hex";
    q.env.rx_ready_pct = 90;
    q.env.tx_ready_pct = 90;
    q.bring_up(ROLE_PASSIVE, 0, 0);
    fd = $fopen(path, "r");
    gq_report::check(fd != 0, {"corpus file opens: ", path});
    if (fd == 0) begin
      q.env.expect_min[CNT_RX_MALFORMED] = 100;
      q.env.expect_min[CNT_TX_MALFORMED] = 100;
      q.env.finish();
      return;
    end
    while (!$feof(
        fd
    )) begin
      string line;
      string name;
      string hex;
      int unsigned want_cls;
      gq_frame f;
      gq_pm_t p;
      if ($fgets(line, fd) == 0) break;
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%s %h %s", name, want_cls, hex) != 3) continue;
      f = new(name);
      for (int i = 0; i + 1 < hex.len(); i += 2)
      f.data.push_back(8'(hex.substr(i, i + 1).atohex()));
      p = parse_frame(f.data);
      gq_report::check(class_of(p) == gq_class_t'(want_cls), $sformatf(
                       "parser model agrees with the generator on %s: model %h generator %h",
                       name,
                       class_of(
                           p
                       ),
                       want_cls
                       ));
      q.send_rx(f);
      f = new(name);
      f.data = q.env.rxd.queue[$].data;
      q.send_tx(f);
      n++;
      if (n % 16 == 0) q.wait_tx_idle();
    end
    $fclose(fd);
    gq_report::check(n > 100, $sformatf("corpus holds %0d frames", n));
    q.env.finish();
  endtask

  // correctionField bit-exact with negative values and saturation
  task automatic t_correction(gq_frame_seq q);
    logic [63:0] bases[8] = '{
        64'h0,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'h7FFF_FFFF_FFFF_FFFF,
        64'h7FFF_FFFF_FFFF_8000,
        64'h8000_0000_0000_0000,
        64'h8000_0000_0000_7FFF,
        64'hFFFF_FFFF_FFFF_0000,
        64'h0000_0000_FFFF_FFFF
    };
    logic [63:0] asyms[6] = '{
        64'h1,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'h7FFF_FFFF_FFFF_FFFF,
        64'h8000_0000_0000_0000,
        64'h0000_0001_0000_0000,
        64'hFFFF_FFFF_0000_0000
    };
    q.bring_up(ROLE_MASTER, 0, 1);
    foreach (bases[i]) begin
      gq_stack_t st = q.stacks[(i*13)%q.stacks.size()];
      gq_frame_spec sync = q.spec(st, MSG_SYNC, 16'(700 + i), OWN_PORT);
      gq_frame_spec dreq = q.spec(st, MSG_DELAY_REQ, 16'(800 + i), PEER_PORT);
      q.send_tx(q.frame(sync, "Sync"));
      q.send_template(q.fup_for(sync, bases[i]), $sformatf("Follow_Up base %h", bases[i]));
      q.send_rx(q.frame(dreq, "Delay_Req"));
      q.wait_rx_idle();
      q.env.wait_cycles(40);
      q.send_template(q.dresp_for(dreq, bases[i]), $sformatf("Delay_Resp base %h", bases[i]));
    end
    q.env.wait_quiet();

    // Delay_Req asymmetry against every base
    foreach (asyms[a]) begin
      q.env.set_latency(q.env.model.cfg.rx_latency, q.env.model.cfg.tx_latency, asyms[a]);
      foreach (bases[i]) begin
        gq_frame_spec dreq = q.spec(
            q.stacks[(a*8+i)%q.stacks.size()], MSG_DELAY_REQ, 16'(900 + 8 * a + i), OWN_PORT
        );
        dreq.corr = bases[i];
        q.send_tx(q.frame(dreq, $sformatf("Delay_Req base %h asym %h", bases[i], asyms[a])));
      end
      q.env.wait_quiet();
    end
    q.env.expect_min[CNT_SYNC_FOLLOW_UP] = 8;
    q.env.expect_min[CNT_DELAY_RESP_SENT] = 8;
    q.env.expect_min[CNT_TX_DELAY_REQ] = 48;
    // UDP checksums at their edges: zero in IPv4 stays zero, a computed zero goes out as 0xFFFF
    q.env.set_latency(q.env.model.cfg.rx_latency, q.env.model.cfg.tx_latency, 64'h1234_5678);
    for (int i = 0; i < 4; i++) begin
      gq_stack_t st = '{(i % 2) ? ENCAP_UDP6 : ENCAP_UDP4, i / 2, 5 + 5 * i};
      gq_frame_spec dreq = q.spec(st, MSG_DELAY_REQ, 16'(950 + i), OWN_PORT);
      gq_frame_spec sync = q.spec(st, MSG_SYNC, 16'(960 + i), OWN_PORT);
      gq_frame_spec fup;
      gq_bytes_t b;
      gq_bytes_t r;
      gq_pm_t p;
      dreq.corr = urand64();
      b = dreq.build();
      p = parse_frame(b);
      r = rewrite_ptp(b, p, sat64($signed({{2{p.corr[63]}}, p.corr}) - 66'sh1234_5678), 1'b0, '0);
      dreq.type_specific = {get_field(r, p.csum_off, 2), 16'h0};
      b = dreq.build();
      p = parse_frame(b);
      r = rewrite_ptp(b, p, sat64($signed({{2{p.corr[63]}}, p.corr}) - 66'sh1234_5678), 1'b0, '0);
      gq_report::check(get_field(r, p.csum_off, 2) == 16'hFFFF, $sformatf(
                       "the crafted Delay_Req has a rewritten checksum of zero, sent as 0xFFFF: %h, built %h",
                       get_field(
                           r, p.csum_off, 2
                       ),
                       get_field(
                           b, p.csum_off, 2
                       )
                       ));
      q.send_tx(q.frame(dreq, "Delay_Req whose new checksum computes to zero"));
      if (st.encap == ENCAP_UDP4) begin
        dreq.seq += 16'd100;
        dreq.udp_zero_csum = 1;
        q.send_tx(q.frame(dreq, "Delay_Req without UDP checksum"));
        fup = q.fup_for(sync, urand64());
        fup.udp_zero_csum = 1;
        q.send_tx(q.frame(sync, "Sync"));
        q.send_template(fup, "Follow_Up template without UDP checksum");
      end
    end
    q.env.finish(1);
  endtask

  // sequenceId wrap from 65535 to 0
  task automatic t_seq_wrap(gq_frame_seq q);
    logic [15:0] seqs[5] = '{16'd65534, 16'd65535, 16'd0, 16'd1, 16'd65535};
    q.bring_up(ROLE_MASTER, 0, 1, 8, 200);
    foreach (seqs[i]) begin
      gq_frame_spec sync = q.spec(q.stacks[i], MSG_SYNC, seqs[i], OWN_PORT);
      gq_frame_spec dreq = q.spec(q.stacks[i+13], MSG_DELAY_REQ, seqs[i], PEER_PORT);
      if (i == 4) begin
        // repeat of 65535 after the wrap, as a fresh entry
        q.env.wait_quiet();
      end
      q.send_tx(q.frame(sync, $sformatf("Sync seq %0d", seqs[i])));
      q.send_rx(q.frame(dreq, $sformatf("Delay_Req seq %0d", seqs[i])));
      q.env.wait_cycles(60);
    end
    // templates in reverse order so no key is matched by its neighbour
    for (int i = 4; i >= 0; i--) begin
      gq_frame_spec sync = q.spec(q.stacks[i], MSG_SYNC, seqs[i], OWN_PORT);
      gq_frame_spec dreq = q.spec(q.stacks[i+13], MSG_DELAY_REQ, seqs[i], PEER_PORT);
      if (i == 4) continue;
      q.send_template(q.fup_for(sync), $sformatf("Follow_Up seq %0d", seqs[i]));
      q.send_template(q.dresp_for(dreq), $sformatf("Delay_Resp seq %0d", seqs[i]));
    end
    q.env.wait_quiet();
    begin
      gq_frame_spec sync = q.spec(q.stacks[4], MSG_SYNC, 16'd65535, OWN_PORT);
      gq_frame_spec dreq = q.spec(q.stacks[17], MSG_DELAY_REQ, 16'd65535, PEER_PORT);
      q.send_template(q.fup_for(sync), "Follow_Up seq 65535 again");
      q.send_template(q.dresp_for(dreq), "Delay_Resp seq 65535 again");
    end

    // slave side wrap
    q.env.wait_quiet();
    q.env.set_ctrl(ROLE_SLAVE, 1, 0);
    foreach (seqs[i]) begin
      gq_frame_spec s = q.spec(q.stacks[i], MSG_SYNC, seqs[i], PARENT_PORT);
      if (i == 4) continue;
      q.send_rx(q.frame(s, "Sync from parent"));
    end
    q.env.wait_cycles(100);
    for (int i = 3; i >= 0; i--) begin
      gq_frame_spec s = q.spec(q.stacks[i], MSG_FOLLOW_UP, seqs[i], PARENT_PORT);
      q.send_rx(q.frame(s, "Follow_Up from parent"));
    end
    q.env.expect_min[CNT_SYNC_FOLLOW_UP]  = 4;
    q.env.expect_min[CNT_DELAY_RESP_SENT] = 4;
    q.env.expect_min[CNT_MATCH_SYNC_RX]   = 4;
    q.env.finish(1);
  endtask

  // Templates before the Sync timestamp, late templates, duplicates
  task automatic t_template_order(gq_frame_seq q);
    gq_frame_spec sync;
    gq_frame_spec dreq;
    q.bring_up(ROLE_MASTER, 0, 1, 6, 100);

    // template ahead of its Sync on tx_in
    for (int i = 0; i < 4; i++) begin
      sync = q.spec(q.stacks[i*9], MSG_SYNC, 16'(10 + i), OWN_PORT);
      q.send_template(q.fup_for(sync, 64'(i)), "early Follow_Up template");
      q.env.wait_cycles(50);
      q.send_tx(q.frame(sync, "Sync after its template"));
    end

    // template while the Sync is held by tx_out backpressure
    sync = q.spec(q.stacks[5], MSG_SYNC, 16'd20, OWN_PORT);
    q.env.tx_stall_from = q.env.cycle + 4;
    q.env.tx_stall_to = q.env.cycle + 200;
    q.send_tx(q.frame(sync, "Sync held at tx_out"));
    q.send_template(q.fup_for(sync), "Follow_Up template during the stall");
    q.env.wait_cycles(250);

    // Delay_Resp template before its Delay_Req
    dreq = q.spec(q.stacks[30], MSG_DELAY_REQ, 16'd30, PEER_PORT);
    q.send_template(q.dresp_for(dreq), "early Delay_Resp template");
    q.env.wait_cycles(60);
    q.send_rx(q.frame(dreq, "Delay_Req after its template"));
    q.env.wait_quiet();

    // late template: the Sync has timed out, the template ages out as an orphan
    sync = q.spec(q.stacks[2], MSG_SYNC, 16'd40, OWN_PORT);
    q.send_tx(q.frame(sync, "Sync without template"));
    q.env.wait_quiet(2000, 1);
    q.send_template(q.fup_for(sync), "late Follow_Up template");
    q.env.wait_quiet(2000, 1);

    // template late but still inside the age limit
    sync = q.spec(q.stacks[6], MSG_SYNC, 16'd45, OWN_PORT);
    q.send_tx(q.frame(sync, "Sync with a slow template"));
    q.env.wait_quiet();
    q.env.wait_cycles(300);
    q.send_template(q.fup_for(sync), "Follow_Up template before the age limit");
    q.env.wait_quiet();

    // duplicate timestamps: the newer one is filled
    sync = q.spec(q.stacks[3], MSG_SYNC, 16'd50, OWN_PORT);
    q.send_tx(q.frame(sync, "Sync seq 50"));
    q.env.wait_cycles(40);
    q.send_tx(q.frame(sync, "Sync seq 50 again"));
    q.env.wait_cycles(40);
    q.send_template(q.fup_for(sync), "Follow_Up seq 50");

    // duplicate templates: the newer one is filled
    sync = q.spec(q.stacks[4], MSG_SYNC, 16'd60, OWN_PORT);
    q.send_template(q.fup_for(sync, 64'd111), "Follow_Up seq 60 first");
    q.env.wait_cycles(40);
    q.send_template(q.fup_for(sync, 64'd222), "Follow_Up seq 60 second");
    q.env.wait_cycles(40);
    q.send_tx(q.frame(sync, "Sync seq 60"));

    // duplicate Delay_Req
    dreq = q.spec(q.stacks[31], MSG_DELAY_REQ, 16'd70, PEER_PORT);
    q.send_rx(q.frame(dreq, "Delay_Req seq 70"));
    q.env.wait_cycles(60);
    q.send_rx(q.frame(dreq, "Delay_Req seq 70 again"));
    q.env.wait_cycles(60);
    q.send_template(q.dresp_for(dreq), "Delay_Resp seq 70");

    // filled frames wait behind a stalled tx_out and leave in job order, not template order
    q.env.wait_quiet(4000, 1);
    q.env.set_age(200, 1000);
    begin
      int unsigned  order[6] = '{3, 0, 5, 1, 4, 2};
      gq_frame_spec dreqs[6];
      foreach (dreqs[i]) begin
        dreqs[i] = q.spec(q.stacks[(i*6+1)%q.stacks.size()], MSG_DELAY_REQ, 16'(80 + i), PEER_PORT);
        q.send_template(q.dresp_for(dreqs[i], 64'(i)), "Delay_Resp template for a later Delay_Req");
      end
      q.wait_tx_idle();
      q.env.wait_cycles(40);
      q.env.tx_stall_from = q.env.cycle + 2;
      q.env.tx_stall_to   = q.env.cycle + 800;
      foreach (order[k]) begin
        q.send_rx(q.frame(dreqs[order[k]], "Delay_Req completing a waiting template"));
        q.env.wait_cycles(100);
      end
      q.env.wait_quiet();
      gq_report::check(q.env.job_order_checked >= 6, $sformatf(
                       "%0d filled frames checked against job order", q.env.job_order_checked));
    end
    q.env.expect_min[CNT_SYNC_DUPLICATE] = 1;
    q.env.expect_min[CNT_TEMPLATE_DUP] = 1;
    q.env.expect_min[CNT_ORPHAN_TEMPLATE] = 1;
    q.env.expect_min[CNT_DUPLICATE_OTHER] = 1;
    q.env.expect_min[CNT_SYNC_TIMEOUT] = 1;
    q.env.finish(1);
  endtask

  // Age-out of every class, role change with entries outstanding
  task automatic t_age_role(gq_frame_seq q);
    q.bring_up(ROLE_MASTER, 1, 1, 6, 80);
    for (int i = 0; i < 3; i++) begin
      q.send_tx(q.frame(q.spec(q.stacks[i], MSG_SYNC, 16'(i), OWN_PORT), "Sync, no template"));
      q.send_rx(q.frame(
                q.spec(q.stacks[i+3], MSG_DELAY_REQ, 16'(i), PEER_PORT), "Delay_Req, no template"));
      q.send_template(q.fup_for(q.spec(q.stacks[i+6], MSG_SYNC, 16'(100 + i), OWN_PORT)),
                      "template, no Sync");
    end
    q.env.wait_quiet(4000, 1);

    // slave classes age out too
    q.env.set_ctrl(ROLE_SLAVE, 1, 0);
    for (int i = 0; i < 3; i++) begin
      q.send_rx(q.frame(q.spec(q.stacks[i], MSG_SYNC, 16'(i), PARENT_PORT), "Sync, no Follow_Up"));
      q.send_tx(q.frame(
                q.spec(q.stacks[i+4], MSG_DELAY_REQ, 16'(i), OWN_PORT), "Delay_Req, no Delay_Resp"
                ));
    end
    q.env.wait_quiet(4000, 1);

    // role change flushes what the new role does not own
    q.env.set_age(200, 1000);
    for (int i = 0; i < 3; i++) begin
      q.send_rx(q.frame(q.spec(q.stacks[i], MSG_SYNC, 16'(10 + i), PARENT_PORT), "Sync, open"));
      q.send_tx(q.frame(
                q.spec(q.stacks[i+4], MSG_DELAY_REQ, 16'(10 + i), OWN_PORT), "Delay_Req, open"));
    end
    q.env.wait_quiet();
    q.env.set_ctrl(ROLE_MASTER, 1, 1);
    for (int i = 0; i < 3; i++) begin
      q.send_tx(q.frame(q.spec(q.stacks[i], MSG_SYNC, 16'(20 + i), OWN_PORT), "Sync, open"));
      q.send_rx(q.frame(
                q.spec(q.stacks[i+3], MSG_DELAY_REQ, 16'(20 + i), PEER_PORT), "Delay_Req, open"));
      q.send_template(q.fup_for(q.spec(q.stacks[i+6], MSG_SYNC, 16'(120 + i), OWN_PORT)),
                      "template, open");
    end
    q.env.wait_quiet();
    q.env.set_ctrl(ROLE_PASSIVE, 1, 1);
    q.env.wait_quiet();
    q.env.check_point("after role changes");

    // age-out disabled: nothing expires
    q.env.set_ctrl(ROLE_MASTER, 1, 1);
    q.env.set_age(4, 0);
    q.send_tx(q.frame(q.spec(q.stacks[1], MSG_SYNC, 16'd30, OWN_PORT), "Sync, age off"));
    q.env.wait_cycles(3000);
    q.env.set_ctrl(ROLE_DISABLED, 0, 0);
    q.env.expect_min[CNT_SYNC_TIMEOUT] = 6;
    q.env.expect_min[CNT_TIMEOUT_OTHER] = 15;
    q.env.expect_min[CNT_ORPHAN_TEMPLATE] = 6;
    q.env.finish(1);
  endtask

  // Store full and template buffer full
  task automatic t_full(gq_frame_seq q);
    gq_frame_spec s;
    q.bring_up(ROLE_MASTER, 0, 1, 8, 1000);
    for (int i = 0; i < STORE_ENTRIES; i++) begin
      q.send_tx(q.frame(q.spec(q.stacks[0], MSG_SYNC, 16'(i), OWN_PORT), "Sync filling the store"));
    end
    q.wait_tx_idle();
    q.env.wait_cycles(60);
    q.send_tx(q.frame(q.spec(q.stacks[1], MSG_SYNC, 16'd64, OWN_PORT), "Sync, store full"));
    q.send_rx(q.frame(q.spec(q.stacks[2], MSG_DELAY_REQ, 16'd64, PEER_PORT), "Delay_Req, store full"
              ));
    q.env.wait_cycles(60);
    q.send_template(q.fup_for(q.spec(q.stacks[0], MSG_SYNC, 16'd65, OWN_PORT)),
                    "template, store full");
    q.env.wait_cycles(60);
    q.send_template(q.fup_for(q.spec(q.stacks[0], MSG_SYNC, 16'd3, OWN_PORT)),
                    "template for a stored Sync");
    q.env.wait_quiet();
    q.send_tx(q.frame(q.spec(q.stacks[1], MSG_SYNC, 16'd66, OWN_PORT), "Sync into the freed entry"
              ));
    q.env.wait_quiet();
    q.env.set_ctrl(ROLE_PASSIVE, 0, 1);
    q.env.wait_quiet();
    q.env.check_point("store full");

    // template buffer: 16 early templates hold every slot
    q.env.set_ctrl(ROLE_MASTER, 0, 1);
    for (int i = 0; i < TEMPLATE_SLOTS; i++)
      q.send_template(q.fup_for(q.spec(q.stacks[i], MSG_SYNC, 16'(200 + i), OWN_PORT)),
                      "template holding a slot");
    q.wait_tx_idle();
    q.env.wait_cycles(40);
    q.send_template(q.fup_for(q.spec(q.stacks[0], MSG_SYNC, 16'd300, OWN_PORT)),
                    "template with no free slot");
    q.env.wait_cycles(40);
    s = q.spec(q.stacks[0], MSG_SYNC, 16'd200, OWN_PORT);
    q.send_tx(q.frame(s, "Sync for the first held template"));
    q.env.wait_quiet();
    q.send_template(q.fup_for(q.spec(q.stacks[0], MSG_SYNC, 16'd301, OWN_PORT)),
                    "template into the freed slot");
    q.env.wait_cycles(40);

    // templates that the engine drops
    s = q.fup_for(q.spec(q.stacks[0], MSG_SYNC, 16'd302, OWN_PORT));
    s.payload_extra = 230;
    q.send_template(s, "template of 9 beats");
    s = q.spec(q.stacks[0], MSG_ANNOUNCE, 16'd303, OWN_PORT);
    q.send_template(s, "Announce as template");
    s = q.fup_for(q.spec(q.stacks[0], MSG_SYNC, 16'd304, OWN_PORT));
    s.truncate_to = 50;
    q.send_template(s, "truncated template");
    q.env.set_ctrl(ROLE_PASSIVE, 0, 1);
    q.env.expect_min[CNT_SYNC_STORE_FULL] = 1;
    q.env.expect_min[CNT_STORE_FULL_OTHER] = 1;
    q.env.expect_min[CNT_TEMPLATE_DROP] = 5;
    q.env.finish(1);
  endtask

  // Back-to-back minimum-size Syncs on double-tagged IPv6, with and without Follow_Up
  task automatic t_b2b_sync6(gq_frame_seq q);
    gq_stack_t st = '{ENCAP_UDP6, 2, 5};
    gq_frame_spec syncs[$];
    q.bring_up(ROLE_MASTER, 0, 1, 40, 100);
    for (int i = 0; i < 40; i++) begin
      gq_frame_spec s = q.spec(st, MSG_SYNC, 16'(1000 + i), OWN_PORT);
      syncs.push_back(s);
      q.send_tx(q.frame(s, "back-to-back Sync"));
      q.send_rx(q.frame(q.spec(st, MSG_SYNC, 16'(i), PARENT_PORT), "back-to-back Sync in"));
    end
    foreach (syncs[i]) q.send_template(q.fup_for(syncs[i]), "Follow_Up template");
    q.env.wait_quiet();
    q.env.check_point("with Follow_Up");

    // transmit timestamps overrun the event queue
    q.env.set_ctrl(ROLE_MASTER, 0, 0);
    for (int i = 0; i < 120; i++) begin
      q.send_tx(q.frame(q.spec(st, MSG_SYNC, 16'(2000 + i), OWN_PORT), "back-to-back Sync"));
    end
    q.env.expect_min[CNT_SYNC_FOLLOW_UP] = 40;
    q.env.expect_min[CNT_SYNC_TX_TIMESTAMP] = 120;
    q.env.expect_min[CNT_EVQ_DROP] = 1;
    q.env.finish(1);
  endtask

  // Back-to-back minimum-size L2 PTP frames in both directions
  task automatic t_b2b_l2(gq_frame_seq q);
    logic [3:0] types[4] = '{MSG_SYNC, MSG_DELAY_REQ, MSG_FOLLOW_UP, MSG_ANNOUNCE};
    q.bring_up(ROLE_PASSIVE, 0, 0);
    for (int i = 0; i < 160; i++) begin
      gq_frame_spec s = q.spec('{ENCAP_L2, 0, 5}, types[i%4], 16'(i), OTHER_PORT);
      s.corr = urand64();
      q.send_rx(q.frame(s, "minimum L2 in"));
      s = q.spec('{ENCAP_L2, 0, 5}, types[(i+1)%4], 16'(i), OWN_PORT);
      s.corr = urand64();
      q.send_tx(q.frame(s, "minimum L2 out"));
    end
    q.env.expect_min[CNT_RX_PTP] = 160;
    q.env.expect_min[CNT_TX_DELAY_REQ] = 40;
    q.env.finish(1);
  endtask

  // Random gaps on tx_in for every stack
  task automatic t_tx_gaps(gq_frame_seq q);
    q.env.tx_ready_pct = 80;
    q.bring_up(ROLE_MASTER, 0, 1);
    q.env.txd.gap_percent = 50;
    q.env.txd.gap_max = 10;
    q.env.rxd.gap_percent = 30;
    foreach (q.stacks[k]) begin
      gq_stack_t st = q.stacks[k];
      gq_frame_spec dreq = q.spec(st, MSG_DELAY_REQ, 16'(k), OWN_PORT);
      gq_frame_spec sync = q.spec(st, MSG_SYNC, 16'(100 + k), OWN_PORT);
      gq_frame_spec rdreq = q.spec(st, MSG_DELAY_REQ, 16'(200 + k), PEER_PORT);
      gq_frame f;
      dreq.corr = urand64();
      f = q.frame(dreq, {"Delay_Req with gaps ", q.stack_name(st)});
      f.gap = '{0, 10, 3, 1, 7};
      q.send_tx(f);
      q.send_tx(q.frame(sync, {"Sync with gaps ", q.stack_name(st)}));
      q.send_template(q.fup_for(sync, urand64() >> 3), "Follow_Up template with gaps");
      q.send_tx(q.non_ptp(urange(60, 400)));
      q.send_rx(q.frame(rdreq, "Delay_Req in"));
      q.wait_rx_idle();
      q.env.wait_cycles(30);
      q.send_template(q.dresp_for(rdreq), "Delay_Resp template with gaps");
    end
    q.env.expect_min[CNT_SYNC_FOLLOW_UP] = 39;
    q.env.expect_min[CNT_DELAY_RESP_SENT] = 39;
    q.env.expect_min[CNT_TX_DELAY_REQ] = 39;
    q.env.finish(1);
  endtask

  // A long rx_out stall overflows the 64-beat buffer
  task automatic t_rx_overflow(gq_frame_seq q);
    q.bring_up(ROLE_MASTER, 0, 1);
    q.env.rx_stall_from = q.env.cycle + 20;
    q.env.rx_stall_to   = q.env.cycle + 260;
    for (int i = 0; i < 30; i++) begin
      if (i % 5 == 2)
        q.send_rx(q.frame(
                  q.spec(q.stacks[i], MSG_DELAY_REQ, 16'(i), PEER_PORT), "Delay_Req in the stall"));
      else q.send_rx(q.non_ptp(urange(200, 400)));
    end
    q.wait_rx_idle();
    q.env.wait_quiet();

    // overflow with random backpressure and back-to-back beats
    q.env.rx_ready_pct = 30;
    for (int i = 0; i < 20; i++) q.send_rx(q.non_ptp(urange(60, 700)));
    q.wait_rx_idle();
    q.env.rx_ready_pct = 100;
    q.env.set_ctrl(ROLE_PASSIVE, 0, 1);
    q.env.expect_min[CNT_RX_OVERFLOW] = 3;
    q.env.finish(1);
  endtask

  // Frame limit of the rx buffer, reached with frames cut to one beat
  task automatic t_rx_frame_limit(gq_frame_seq q);
    gq_rx_buffer_model rxb = q.env.model.rxb;
    bit pacing = 1;
    q.bring_up(ROLE_MASTER, 0, 1);

    // fill the buffer with long frames behind a stall
    q.env.rx_ready_pct = 0;
    for (int i = 0; i < 8; i++) q.send_rx(q.non_ptp(urange(290, 320), "long frame in the stall"));
    q.wait_rx_idle();
    while (rxb.pending.size() != 0) q.env.wait_cycles(1);
    gq_report::info(
        $sformatf(
        "stall filled the buffer: %0d beats, %0d frame ends", rxb.buffer.size(), rxb.ends_held()));

    // Drain one cycle in four while minimum frames arrive every five cycles. Most arrivals then
    // meet 63 held beats and are cut to one beat, which fills the 32 sideband entries first.
    fork
      while (pacing) begin
        q.env.rx_ready_pct = (q.env.cycle % 4 == 0) ? 100 : 0;
        q.env.wait_cycles(1);
      end
    join_none
    q.env.rxd.ifg_min = 3;
    q.env.rxd.ifg_max = 3;
    for (int i = 0; i < 120; i++) begin
      if (i % 8 == 5)
        q.send_rx(q.frame(
                  q.spec(q.stacks[0], MSG_DELAY_REQ, 16'(i), PEER_PORT), "Delay_Req at the limit"));
      else q.send_rx(q.non_ptp(urange(60, 64), "minimum frame"));
    end
    q.wait_rx_idle();
    gq_report::info($sformatf(
                    "paced phase sent: %0d cycles at 32 frame ends, %0d frames dropped at the limit",
                    rxb.frames_full_cycles,
                    rxb.frame_drops
                    ));
    gq_report::info($sformatf(
                    "%0d of those drops below 63 held beats, lowest %0d held",
                    rxb.frame_drops_short,
                    rxb.frame_drop_min_held
                    ));

    // release rx_out and settle
    pacing = 0;
    q.env.wait_cycles(2);
    q.env.rx_ready_pct = 100;
    q.env.rxd.ifg_min  = 0;
    q.env.rxd.ifg_max  = 0;
    gq_report::check(rxb.frames_full_cycles > 0, $sformatf(
                     "buffer held 32 frame ends in %0d cycles", rxb.frames_full_cycles));
    gq_report::check(rxb.frame_drops_short > 0, $sformatf(
                     "%0d frames dropped by the frame limit below 63 held beats, lowest %0d",
                     rxb.frame_drops_short,
                     rxb.frame_drop_min_held
                     ));
    q.env.set_ctrl(ROLE_PASSIVE, 0, 1);
    q.env.expect_min[CNT_RX_OVERFLOW] = rxb.frame_drops;
    q.env.finish(1);
  endtask

  // MAC error frames, switch aborts, aborted template and aborted Sync
  task automatic t_errors(gq_frame_seq q);
    gq_frame f;
    gq_frame_spec sync;
    q.bring_up(ROLE_MASTER, 0, 1, 6, 100);
    for (int i = 0; i < 4; i++) begin
      f = q.frame(q.spec(q.stacks[i*7], MSG_DELAY_REQ, 16'(i), PEER_PORT), "errored Delay_Req in");
      f.err = 1;
      q.send_rx(f);
      f = q.non_ptp(urange(60, 300), "errored frame in");
      f.err = 1;
      q.send_rx(f);
      f = q.frame(q.spec(q.stacks[i*5], MSG_DELAY_REQ, 16'(i), OWN_PORT), "aborted Delay_Req");
      f.err = 1;
      q.send_tx(f);
      f = q.non_ptp(urange(60, 300), "aborted frame out");
      f.err = 1;
      q.send_tx(f);
    end

    // aborted Sync: no insert, so its template waits and ages out
    sync = q.spec(q.stacks[2], MSG_SYNC, 16'd10, OWN_PORT);
    f = q.frame(sync, "aborted Sync");
    f.err = 1;
    q.send_tx(f);
    q.send_template(q.fup_for(sync), "template of the aborted Sync");

    // aborted template: dropped, the Sync times out
    sync = q.spec(q.stacks[3], MSG_SYNC, 16'd11, OWN_PORT);
    q.send_tx(q.frame(sync, "Sync of the aborted template"));
    f = q.frame(q.fup_for(sync), "aborted template");
    f.tmpl = 1;
    f.err = 1;
    q.send_tx(f);

    // a resent copy of an aborted template still matches
    sync = q.spec(q.stacks[4], MSG_SYNC, 16'd12, OWN_PORT);
    q.send_tx(q.frame(sync, "Sync of a resent template"));
    f = q.frame(q.fup_for(sync), "aborted template, resent below");
    f.tmpl = 1;
    f.err = 1;
    q.send_tx(f);
    q.env.wait_cycles(40);
    q.send_template(q.fup_for(sync), "resent template");
    q.env.expect_min[CNT_SYNC_FOLLOW_UP] = 1;
    q.env.expect_min[CNT_RX_ERRORED] = 8;
    q.env.expect_min[CNT_TX_ERRORED] = 10;
    q.env.expect_min[CNT_TEMPLATE_DROP] = 2;
    q.env.expect_min[CNT_SYNC_TIMEOUT] = 1;
    q.env.expect_min[CNT_ORPHAN_TEMPLATE] = 1;
    q.env.finish(1);
  endtask

  // Sync while local time is invalid
  task automatic t_invalid_time(gq_frame_seq q);
    gq_frame_spec sync;
    q.bring_up(ROLE_MASTER, 0, 1, 6, 100, 0);
    sync = q.spec(q.stacks[0], MSG_SYNC, 16'd1, OWN_PORT);
    q.send_tx(q.frame(sync, "Sync without valid time"));
    q.send_template(q.fup_for(sync), "template of that Sync");
    q.send_rx(q.frame(
              q.spec(q.stacks[1], MSG_DELAY_REQ, 16'd1, PEER_PORT), "Delay_Req without valid time"
              ));
    q.env.wait_quiet(2000, 1);
    q.env.check_point("without time");

    // the same exchange with valid time completes
    q.env.set_time(48'd1000, 30'd5, 32'h0);
    sync = q.spec(q.stacks[0], MSG_SYNC, 16'd2, OWN_PORT);
    q.send_tx(q.frame(sync, "Sync with valid time"));
    q.send_template(q.fup_for(sync), "template of that Sync");
    q.env.expect_min[CNT_SYNC_TIMEOUT] = 1;
    q.env.expect_min[CNT_SYNC_FOLLOW_UP] = 1;
    q.env.expect_min[CNT_ORPHAN_TEMPLATE] = 1;
    q.env.finish(1);
  endtask

  // Transmit timestamp requests
  task automatic t_ts_req(gq_frame_seq q);
    gq_frame f;
    q.bring_up(ROLE_MASTER, 0, 1);
    f = q.non_ptp(100, "non-PTP with ts_req");
    f.ts_req = 1;
    q.send_tx(f);
    f = q.frame(q.spec(q.stacks[3], MSG_DELAY_REQ, 16'd5, OWN_PORT), "Delay_Req with ts_req");
    f.ts_req = 1;
    q.send_tx(f);
    f = q.frame(q.spec(q.stacks[4], MSG_ANNOUNCE, 16'd6, OWN_PORT), "Announce with ts_req");
    f.ts_req = 1;
    q.send_tx(f);
    q.env.wait_quiet();
    q.env.set_ctrl(ROLE_PASSIVE, 0, 1);
    f = q.frame(q.spec(q.stacks[5], MSG_SYNC, 16'd7, OWN_PORT), "Sync with ts_req, passive");
    f.ts_req = 1;
    q.send_tx(f);
    f = q.frame(q.spec(q.stacks[6], MSG_SYNC, 16'd8, OWN_PORT), "Sync, passive");
    q.send_tx(f);
    q.env.expect_min[CNT_TX_TIMESTAMPS] = 4;
    q.env.finish(1);
  endtask

  // Reset in mid-frame on each path, then a frame and an access in the first cycle
  task automatic t_reset(gq_frame_seq q, bit on_tx);
    gq_frame f;
    logic [31:0] rdata;
    logic err;
    q.bring_up(ROLE_MASTER, 0, 1);
    for (int round = 0; round < 2; round++) begin
      q.env.wait_quiet();
      q.env.check_point("before reset");
      q.env.drain_on = 0;
      if (round == 0) begin
        // a long frame on the path under test is cut by the reset
        f = q.non_ptp(1200, "frame cut by reset");
        if (on_tx) q.send_tx(f);
        else q.send_rx(f);
        q.send_rx(q.non_ptp(300));
        q.send_tx(q.non_ptp(300));
        q.env.wait_cycles(20);
        q.env.reset_dut(6);
      end else begin
        // the next frame waits with its first beat through the reset
        fork
          q.env.reset_dut(6);
        join_none
        q.env.wait_cycles(1);
        if (on_tx)
          q.send_tx(q.frame(q.spec(q.stacks[1], MSG_SYNC, 16'd9, OWN_PORT), "Sync waiting in reset"
                    ));
        else
          q.send_rx(q.frame(
                    q.spec(q.stacks[1], MSG_SYNC, 16'd9, PARENT_PORT), "Sync waiting in reset"));
        @(q.env.reset_released);
      end

      // access in the first cycle after reset
      q.env.apb.access(round == 0 ? 1'b0 : 1'b1, round == 0 ? REG_ID : REG_DOMAIN, 32'd77, 4'hF,
                       rdata, err);
      gq_report::check(!err && (round == 1 || rdata == GQ_ID), $sformatf(
                       "APB access in the first cycle after reset: rdata %h err %0d", rdata, err));
      if (round == 1) begin
        q.env.mirror(REG_DOMAIN, 32'd77);
        q.env.reg_read(REG_DOMAIN, rdata);
        gq_report::check(rdata == 32'd77, "write in the first cycle after reset took effect");
      end
      q.env.wait_cycles(200);
      q.env.drain_on = 1;
      q.env.set_port_identity(OWN_PORT, PARENT_PORT, DOMAIN);
      q.env.set_ctrl(ROLE_MASTER, 0, 1);
      q.env.set_time(48'h1234, 30'd999_999_000, 32'h0);
      q.send_rx(q.non_ptp(100, "rx after reset"));
      q.send_tx(q.non_ptp(100, "tx after reset"));
      q.send_tx(q.non_ptp(100, "tx after reset"));
      q.env.wait_quiet();
      q.env.check_point("after reset");
    end
    q.env.finish(1);
  endtask

  // One step of the random tests
  typedef enum bit [2:0] {
    XCH_SYNC,
    XCH_DELAY,
    XCH_SLAVE,
    XCH_TX_OTHER,
    XCH_RX_OTHER,
    XCH_TX_PTP,
    XCH_RX_PTP
  } gq_exchange_e;

  class gq_exchange;
    gq_role_e role;
    rand gq_exchange_e kind;
    rand bit tx_dreq;
    rand bit ts_req;
    rand bit err;
    // as wide as its range, because the solver spends a round on every bit the weights fix
    rand bit [4:0] idle;

    constraint c_kind {
      if (role == ROLE_MASTER)
      kind dist {
        XCH_SYNC := 25,
        XCH_DELAY := 20,
        XCH_TX_OTHER := 15,
        XCH_RX_OTHER := 15,
        XCH_TX_PTP := 13,
        XCH_RX_PTP := 12
      };
      if (role != ROLE_MASTER)
      kind dist {
        XCH_SLAVE := 45,
        XCH_TX_OTHER := 15,
        XCH_RX_OTHER := 15,
        XCH_TX_PTP := 13,
        XCH_RX_PTP := 12
      };
    }

    constraint c_flags {
      tx_dreq dist {
        1'b1 := 2,
        1'b0 := 3
      };
      ts_req dist {
        1'b1 := 1,
        1'b0 := 9
      };
      err dist {
        1'b1 := 1,
        1'b0 := 24
      };
      idle dist {
        0 := 2,
        [1 : 10] :/ 4,
        [11 : 30] :/ 4
      };
    }

    function new(gq_role_e role);
      this.role = role;
    endfunction
  endclass

  // Random mix of every exchange, drawn with randomize(), with backpressure and gaps
  task automatic t_random(gq_frame_seq q, gq_role_e role, int unsigned n);
    localparam int unsigned GAP_REDRAW = 8;
    localparam int unsigned READY_REDRAW = 25;
    localparam int unsigned OTHER_REUSE = 2;
    gq_frame due_frame[$];
    longint due_cycle[$];
    gq_exchange x = new(role);
    gq_gap_spec gaps = new();
    gq_ready_spec rx_ready = new();
    gq_ready_spec tx_ready = new();
    gq_other_spec other = new();
    int unsigned other_frames = 0;
    int unsigned other_draws = 0;
    int unsigned kinds[gq_exchange_e];
    int unsigned gap_kinds[gq_gap_kind_e];
    int unsigned ready_kinds[gq_ready_kind_e];
    int unsigned early = 0;
    int unsigned one_step = 0;
    q.bring_up(role, 1, 1, 60, 200);
    q.env.rx_ready = rx_ready;
    q.env.tx_ready = tx_ready;
    for (int i = 0; i < n || due_frame.size() > 0; i++) begin
      gq_frame f;

      // send the templates that are due
      for (int k = 0; k < due_frame.size(); k++) begin
        if (due_cycle[k] <= q.env.cycle) begin
          while (q.env.model.slots_used >= 10) q.env.wait_cycles(8);
          q.send_tx(due_frame[k]);
          due_frame.delete(k);
          due_cycle.delete(k);
          k--;
        end
      end
      if (i >= n) begin
        q.env.wait_cycles(10);
        continue;
      end
      while (q.env.model.store.size() > 40) q.env.wait_cycles(8);

      // redraw the sink and gap patterns now and then
      if (i % READY_REDRAW == 0) begin
        q.draw_check(rx_ready.randomize(), "rx_out ready pattern");
        q.draw_check(tx_ready.randomize(), "tx_out ready pattern");
        ready_kinds[rx_ready.kind]++;
        ready_kinds[tx_ready.kind]++;
      end
      if (i % GAP_REDRAW == 0) begin
        q.draw_check(gaps.randomize(), "gap pattern");
        gap_kinds[gaps.kind]++;
      end
      q.draw_check(x.randomize(), "exchange");
      kinds[x.kind]++;

      case (x.kind)
        XCH_SYNC: begin
          gq_frame_spec sync = q.draw_ptp(MSG_SYNC, OWN_PORT);
          gq_template_spec fup = q.draw_template(sync, OWN_PORT);
          gq_frame tmpl = q.frame(fup, "Follow_Up template");
          tmpl.tmpl = 1;
          f = q.frame(sync, "Sync");
          gaps.apply(f);
          gaps.apply(tmpl);
          if (!sync.flags[FLAG_TWO_STEP]) begin
            // software sends no Follow_Up for a one-step Sync
            one_step++;
            q.send_tx(f);
          end else if (fup.early) begin
            early++;
            q.send_tx(tmpl);
            q.send_tx(f);
          end else begin
            q.send_tx(f);
            due_frame.push_back(tmpl);
            due_cycle.push_back(q.env.cycle + fup.delay);
          end
        end
        XCH_DELAY: begin
          gq_frame_spec dreq = q.draw_dreq(PEER_PORT);
          gq_template_spec dresp = q.draw_template(dreq, OWN_PORT);
          gq_frame tmpl = q.frame(dresp, "Delay_Resp template");
          tmpl.tmpl = 1;
          gaps.apply(tmpl);
          f = q.frame(dreq, "Delay_Req in");
          gaps.apply(f);
          q.send_rx(f);
          due_frame.push_back(tmpl);
          due_cycle.push_back(q.env.cycle + 100 + dresp.delay);
        end
        XCH_SLAVE: begin
          // Sync and Follow_Up in, Delay_Req out and Delay_Resp in
          gq_frame_spec sync = q.draw_ptp(MSG_SYNC, PARENT_PORT);
          gq_template_spec fup = q.draw_template(sync, PARENT_PORT);
          gq_frame_spec dreq = q.draw_dreq(OWN_PORT);
          gq_template_spec dresp = q.draw_template(dreq, PARENT_PORT);
          f = q.frame(sync, "Sync in");
          gaps.apply(f);
          q.send_rx(f);
          f = q.frame(dreq, "Delay_Req out");
          gaps.apply(f);
          q.send_tx(f);
          q.env.wait_cycles(20 + fup.delay / 4);
          f = q.frame(fup, "Follow_Up in");
          gaps.apply(f);
          q.send_rx(f);
          q.wait_tx_drained();
          f = q.frame(dresp, "Delay_Resp in");
          gaps.apply(f);
          q.send_rx(f);
        end
        XCH_TX_OTHER, XCH_RX_OTHER: begin
          // A drawn non-PTP frame serves two exchanges with new payload bytes, because these
          // frames carry no weighted corner and each draw costs the solver as much as a PTP one
          if (other_frames % OTHER_REUSE == 0) begin
            q.draw_check(other.randomize(), "non-PTP frame");
            other_draws++;
          end else begin
            foreach (other.payload[k]) other.payload[k] = urand_byte();
          end
          other_frames++;
          f = q.frame(other, "non-PTP");
          gaps.apply(f);
          f.err = x.err;
          if (x.kind == XCH_TX_OTHER) begin
            f.ts_req = x.ts_req;
            q.send_tx(f);
          end else begin
            q.send_rx(f);
          end
        end
        XCH_TX_PTP: begin
          gq_frame_spec s = x.tx_dreq ? q.draw_dreq(OWN_PORT) : q.draw_other_ptp(OWN_PORT);
          f = q.frame(s, "other PTP out");
          gaps.apply(f);
          f.ts_req = x.ts_req;
          f.err = x.err;
          q.send_tx(f);
        end
        default: begin
          f = q.frame(q.draw_other_ptp(OTHER_PORT), "other PTP in");
          gaps.apply(f);
          f.err = x.err;
          q.send_rx(f);
        end
      endcase
      q.env.wait_cycles(x.idle);
    end
    q.stats.report();
    q.stats.check_spread();
    begin
      string line = "";
      foreach (kinds[k]) line = {line, $sformatf(" %s %0d", k.name(), kinds[k])};
      gq_report::info({"random: exchanges", line});
      gq_report::info($sformatf(
                      "random: %0d non-PTP frames from %0d draws", other_frames, other_draws));
      line = "";
      foreach (gap_kinds[k]) line = {line, $sformatf(" %s %0d", k.name(), gap_kinds[k])};
      foreach (ready_kinds[k]) line = {line, $sformatf(" %s %0d", k.name(), ready_kinds[k])};
      gq_report::info($sformatf(
                      "random:%s; rx_out stalled %0d cycles, tx_out %0d; %0d early templates, %0d one-step Syncs",
                      line,
                      rx_ready.stall_cycles,
                      tx_ready.stall_cycles,
                      early,
                      one_step
                      ));
      gq_report::info($sformatf(
                      "random: %0d sequenceId draws, %0d within 2 of the wrap, %0d still in use (%0d moved within their weight bucket, the others drawn again), %0d moved off the wrap",
                      q.seq_draws,
                      q.seq_wrap_draws,
                      q.seq_redraws,
                      q.seq_moves,
                      q.seq_forced
                      ));
    end
    q.env.finish(1);
  endtask

  // Delay_Resp templates dropped by the engine and by the store, with the slot of every record
  task automatic t_tmpl_drop(gq_frame_seq q);
    gq_frame f;
    gq_frame_spec dreq;
    gq_frame_spec s;
    gq_frame partner[TEMPLATE_SLOTS];
    bit partner_rx[TEMPLATE_SLOTS];
    q.bring_up(ROLE_MASTER, 0, 1, 10, 1000);

    // aborted Delay_Resp template: dropped, then a resent copy still matches
    dreq = q.spec(q.stacks[14], MSG_DELAY_REQ, 16'd500, PEER_PORT);
    q.send_rx(q.frame(dreq, "Delay_Req of an aborted template"));
    q.wait_rx_idle();
    q.env.wait_cycles(40);
    f = q.frame(q.dresp_for(dreq, 64'd5), "aborted Delay_Resp template");
    f.tmpl = 1;
    f.err = 1;
    q.send_tx(f);
    q.wait_tx_idle();
    q.env.wait_cycles(60);
    q.send_template(q.dresp_for(dreq, 64'd5), "resent Delay_Resp template");
    q.env.wait_quiet();
    q.env.check_point("aborted Delay_Resp template");

    // Delay_Resp templates that the engine cannot use
    s = q.dresp_for(q.spec(q.stacks[25], MSG_DELAY_REQ, 16'd510, OTHER_PORT));
    s.payload_extra = 160;
    f = q.frame(s, "Delay_Resp template of 9 beats");
    gq_report::check(f.beats() == TEMPLATE_BEATS + 1, $sformatf(
                     "long Delay_Resp template has %0d beats", f.beats()));
    f.tmpl = 1;
    q.send_tx(f);
    q.wait_tx_idle();
    q.env.wait_cycles(60);
    s = q.dresp_for(q.spec('{ENCAP_L2, 0, 5}, MSG_DELAY_REQ, 16'd511, PEER_PORT));
    s.pad_to = 0;
    s.truncate_to = 14 + PTP_OFF_REQ_PORT + 6;
    q.send_template(s, "Delay_Resp template cut inside requestingPortIdentity");
    q.wait_tx_idle();
    q.env.wait_cycles(60);
    s = q.dresp_for(q.spec(q.stacks[38], MSG_DELAY_REQ, 16'd512, PEER_PORT));
    s.version = 4'd1;
    q.send_template(s, "Delay_Resp template of version 1");
    q.wait_tx_idle();
    q.env.wait_cycles(60);
    q.env.check_point("unusable Delay_Resp templates");

    // every slot held by an early template, mostly Delay_Resp
    for (int i = 0; i < TEMPLATE_SLOTS; i++) begin
      gq_stack_t st = q.stacks[(i*5)%q.stacks.size()];
      if (i % 4 == 3) begin
        gq_frame_spec sync = q.spec(st, MSG_SYNC, 16'(600 + i), OWN_PORT);
        partner[i] = q.frame(sync, "Sync for a held Follow_Up template");
        partner_rx[i] = 0;
        q.send_template(q.fup_for(sync, 64'(i)), "Follow_Up template holding a slot");
      end else begin
        dreq = q.spec(st, MSG_DELAY_REQ, 16'(600 + i), (i % 2) ? PEER_PORT : OTHER_PORT);
        partner[i] = q.frame(dreq, "Delay_Req for a held Delay_Resp template");
        partner_rx[i] = 1;
        q.send_template(q.dresp_for(dreq, 64'(i)), "Delay_Resp template holding a slot");
      end
    end
    q.wait_tx_idle();
    q.env.wait_cycles(60);
    q.send_template(q.dresp_for(q.spec(q.stacks[7], MSG_DELAY_REQ, 16'd650, PEER_PORT)),
                    "Delay_Resp template with no free slot");
    q.wait_tx_idle();
    q.env.wait_cycles(40);
    q.send_template(q.fup_for(q.spec(q.stacks[8], MSG_SYNC, 16'd651, OWN_PORT)),
                    "Follow_Up template with no free slot");
    q.wait_tx_idle();
    q.env.wait_cycles(40);
    q.env.check_point("template buffer full");

    // complete slots 2, 7 and 9, so the next template takes slot 2
    foreach (partner[i]) begin
      if (!(i inside {2, 7, 9})) continue;
      if (partner_rx[i]) q.send_rx(partner[i]);
      else q.send_tx(partner[i]);
    end
    q.env.wait_quiet();
    f = q.frame(
        q.dresp_for(
            q.spec(q.stacks[20], MSG_DELAY_REQ, 16'd660, OTHER_PORT)
        ),
        "aborted Delay_Resp template in the lowest free slot"
    );
    f.tmpl = 1;
    f.err = 1;
    q.send_tx(f);
    q.wait_tx_idle();
    q.env.wait_cycles(60);

    // duplicate Delay_Resp templates: the record names the older slot
    dreq = q.spec(q.stacks[21], MSG_DELAY_REQ, 16'd661, PEER_PORT);
    q.send_template(q.dresp_for(dreq, 64'd1), "Delay_Resp template, first copy");
    q.wait_tx_idle();
    q.env.wait_cycles(60);
    q.send_template(q.dresp_for(dreq, 64'd2), "Delay_Resp template, second copy");
    q.wait_tx_idle();
    q.env.wait_cycles(60);
    q.send_rx(q.frame(dreq, "Delay_Req of the duplicate templates"));
    q.env.wait_quiet();
    q.env.check_point("lowest free slot and duplicate");

    // the rest age out as orphans, each record with its own slot
    q.env.wait_quiet(30000, 1);
    q.env.check_point("orphan templates");

    // store full: the store drops the Delay_Resp template and names its slot
    for (int i = 0; i < STORE_ENTRIES; i++)
      q.send_tx(q.frame(
                q.spec(q.stacks[0], MSG_SYNC, 16'(800 + i), OWN_PORT), "Sync filling the store"));
    q.wait_tx_idle();
    q.env.wait_cycles(60);
    q.send_template(q.dresp_for(q.spec(q.stacks[9], MSG_DELAY_REQ, 16'd900, PEER_PORT), 64'd3),
                    "Delay_Resp template, store full");
    q.wait_tx_idle();
    q.env.wait_cycles(60);
    q.env.check_point("store full");
    gq_report::check(
        q.env.model.slot_events >= 20, $sformatf(
        "%0d template records had their slot predicted and checked", q.env.model.slot_events));
    q.env.set_ctrl(ROLE_PASSIVE, 0, 1);
    q.env.expect_min[CNT_TEMPLATE_DROP] = 8;
    q.env.expect_min[CNT_DELAY_RESP_SENT] = 4;
    q.env.expect_min[CNT_ORPHAN_TEMPLATE] = 12;
    q.env.expect_min[CNT_TEMPLATE_DUP] = 1;
    q.env.finish(1);
  endtask

  // Parent and port identity compared in every part, in slave role with the servo on
  task automatic t_parent_match(gq_frame_seq q);
    int unsigned  flips[15] = '{79, 72, 64, 63, 56, 48, 47, 40, 32, 31, 24, 16, 15, 8, 0};
    gq_frame_spec s;
    q.bring_up(ROLE_SLAVE, 1, 0, 200, 1000);
    foreach (flips[k]) begin
      logic [79:0] other = PARENT_PORT ^ (80'd1 << flips[k]);
      gq_stack_t st = q.stacks[(k*7)%q.stacks.size()];
      string note = $sformatf(" (bit %0d differs)", flips[k]);

      // Sync and Follow_Up from the other port: neither insert nor lookup
      s = q.spec(st, MSG_SYNC, 16'(1000 + k), other);
      q.send_rx(q.frame(s, {"Sync from a non-parent", note}));
      s = q.spec(st, MSG_FOLLOW_UP, 16'(1000 + k), other);
      s.body_ts = {48'h5F00_1234, 32'd500};
      q.send_rx(q.frame(s, {"Follow_Up from a non-parent", note}));

      // the parent's Follow_Up of that sequenceId finds nothing
      s = q.spec(st, MSG_FOLLOW_UP, 16'(1000 + k), PARENT_PORT);
      q.send_rx(q.frame(s, "Follow_Up from the parent without its Sync"));

      // the parent's Sync waits through the other port's Follow_Up and matches its own
      s = q.spec(st, MSG_SYNC, 16'(2000 + k), PARENT_PORT);
      q.send_rx(q.frame(s, "Sync from the parent"));
      s = q.spec(st, MSG_FOLLOW_UP, 16'(2000 + k), other);
      q.send_rx(q.frame(s, {"Follow_Up from a non-parent", note}));
      s = q.spec(st, MSG_FOLLOW_UP, 16'(2000 + k), PARENT_PORT);
      s.body_ts = {48'h5F00_1234, 32'd700};
      q.send_rx(q.frame(s, "Follow_Up from the parent"));

      // Syncs left open from both, seen by the flush below
      s = q.spec(st, MSG_SYNC, 16'(3000 + k), other);
      q.send_rx(q.frame(s, {"open Sync from a non-parent", note}));
      s = q.spec(st, MSG_SYNC, 16'(3000 + k), PARENT_PORT);
      q.send_rx(q.frame(s, "open Sync from the parent"));
      q.wait_rx_idle();
      q.env.wait_cycles(20);
    end
    q.env.wait_quiet();
    q.env.check_point("sourcePortIdentity");

    // the parent in another domain
    foreach (flips[k]) begin
      if (k >= 8) break;
      s = q.spec(q.stacks[k], MSG_SYNC, 16'(1500 + k), PARENT_PORT, DOMAIN ^ (8'd1 << k));
      q.send_rx(q.frame(s, "Sync from the parent in another domain"));
      s = q.spec(q.stacks[k], MSG_FOLLOW_UP, 16'(1500 + k), PARENT_PORT, DOMAIN ^ (8'd1 << k));
      q.send_rx(q.frame(s, "Follow_Up from the parent in another domain"));
      s = q.spec(q.stacks[k], MSG_FOLLOW_UP, 16'(1500 + k), PARENT_PORT);
      q.send_rx(q.frame(s, "Follow_Up from the parent in the domain, no Sync"));
    end
    q.env.wait_quiet();
    q.env.check_point("domain");

    // Delay_Resp for this port and for ports that differ in one bit
    foreach (flips[k]) begin
      gq_stack_t st = q.stacks[(k*5+2)%q.stacks.size()];
      gq_frame_spec dreq = q.spec(st, MSG_DELAY_REQ, 16'(4000 + k), OWN_PORT);
      gq_frame_spec dresp;
      q.send_tx(q.frame(dreq, "Delay_Req from this port"));
      q.wait_tx_idle();
      q.env.wait_cycles(40);
      dresp = q.dresp_for(dreq, 64'(k));
      dresp.src_port = PARENT_PORT;
      dresp.req_port = OWN_PORT ^ (80'd1 << flips[k]);
      q.send_rx(q.frame(dresp, $sformatf("Delay_Resp for a port differing in bit %0d", flips[k])));
      dresp.req_port = OWN_PORT;
      dresp.body_ts  = {48'h5F00_1234, 32'd900};
      q.send_rx(q.frame(dresp, "Delay_Resp for this port"));
      q.wait_rx_idle();
      q.env.wait_cycles(20);
    end
    q.env.wait_quiet();
    q.env.check_point("requestingPortIdentity");

    // the flush times out exactly the parent's open Syncs
    q.env.set_ctrl(ROLE_PASSIVE, 1, 0);
    q.env.expect_min[CNT_MATCH_SYNC_RX] = 15;
    q.env.expect_min[CNT_MATCH_DELAY_TX] = 15;
    q.env.expect_min[CNT_ORPHAN] = 23;
    q.env.expect_min[CNT_TIMEOUT_OTHER] = 15;
    q.env.finish(1);
  endtask

  // Gapped frames whose header stack can never be held keep the fixed latency
  task automatic t_tx_hold(gq_frame_seq q);
    q.bring_up(ROLE_MASTER, 0, 1);
    for (int i = 0; i < 64; i++) begin
      gq_stack_t st = q.stacks[(i*11)%q.stacks.size()];
      gq_frame_spec s = q.spec(st, (i % 2) ? MSG_DELAY_REQ : MSG_SYNC, 16'(i), OWN_PORT);
      gq_frame f;
      s.corr = urand64();
      s.payload_extra = urange(40, 200);
      case (i % 8)
        0, 1, 2: begin
          s.encap = (i % 8 == 0) ? ENCAP_L2 : (i % 8 == 1) ? ENCAP_UDP4 : ENCAP_UDP6;
          f = q.three_tags(s, "PTP behind a third VLAN tag");
        end
        3: begin
          s.encap = ENCAP_UDP4;
          s.ip_proto = 8'd6;
          f = q.frame(s, "IPv4 TCP to port 319");
        end
        4: begin
          s.encap = ENCAP_UDP4;
          s.ipv4_frag = 1;
          f = q.frame(s, "IPv4 UDP fragment to port 319");
        end
        5: begin
          s.encap = ENCAP_UDP6;
          s.ip_proto = 8'd6;
          f = q.frame(s, "IPv6 TCP to port 319");
        end
        6: begin
          s.encap = ENCAP_NONE;
          s.non_ptp = 1;
          s.ethertype = (i % 16 == 6) ? 16'h0806 : 16'h88CC;
          f = q.frame(s, "ARP or LLDP");
        end
        default: f = q.frame(s, {"held PTP ", q.stack_name(st)});
      endcase
      q.gap_every_beat(f, 10);
      q.send_tx(f);
      q.wait_tx_idle();
      q.env.wait_cycles(2 * D_TX);
    end
    q.env.wait_quiet();
    gq_report::check(q.env.tx_gapped_latency_checked >= 56, $sformatf(
                     "%0d gapped frames that cannot be held had their latency checked",
                     q.env.tx_gapped_latency_checked
                     ));
    q.env.expect_min[CNT_TX_DELAY_REQ] = 4;
    q.env.finish(1);
  endtask

  // UDP checksum update over random and edge words, old checksums and asymmetries
  task automatic t_csum(gq_frame_seq q);
    logic [15:0] csums[7] = '{16'h0000, 16'hFFFF, 16'h0001, 16'hFFFE, 16'h8000, 16'h7FFF, 16'h00FF};
    logic [63:0] words[8] = '{
        64'h0,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'h7FFF_FFFF_FFFF_FFFF,
        64'h8000_0000_0000_0000,
        64'h0000_FFFF_0000_FFFF,
        64'hFFFF_0000_FFFF_0000,
        64'h0000_0000_0001_0000,
        64'h1
    };
    gq_stack_t udp[$];
    foreach (q.stacks[k]) if (q.stacks[k].encap != ENCAP_L2) udp.push_back(q.stacks[k]);
    q.env.tx_ready_pct = 90;
    q.bring_up(ROLE_MASTER, 0, 1, 100, 1000);
    for (int i = 0; i < 480; i++) begin
      gq_stack_t st = udp[$urandom%udp.size()];
      gq_frame_spec dreq = q.spec(st, MSG_DELAY_REQ, 16'(i), OWN_PORT);
      gq_frame f;
      // change the asymmetry only while no Delay_Req is in flight
      if (i % 40 == 0) begin
        logic [63:0] asym = chance(50) ? words[$urandom%8] : urand64() >> ($urandom % 64);
        if (chance(30)) asym = -asym;
        q.env.wait_quiet();
        q.env.set_latency(q.env.model.cfg.rx_latency, q.env.model.cfg.tx_latency, asym);
      end

      // Delay_Req out, rewritten with the asymmetry
      dreq.corr = chance(50) ? words[$urandom%8] : urand64();
      f = q.frame(dreq, "Delay_Req with a forced checksum");
      q.force_csum(f, chance(60) ? csums[$urandom%7] : 16'($urandom));
      q.send_tx(f);

      // filled Follow_Up and Delay_Resp from templates with forced checksums
      if (i % 3 == 0) begin
        gq_frame_spec sync = q.spec(st, MSG_SYNC, 16'(i), OWN_PORT);
        gq_frame_spec fup = q.fup_for(sync, chance(50) ? words[$urandom%8] : urand64());
        fup.body_ts = {urand64(), 16'($urandom)};
        q.send_tx(q.frame(sync, "Sync"));
        f = q.frame(fup, "Follow_Up template with a forced checksum");
        f.tmpl = 1;
        q.force_csum(f, chance(60) ? csums[$urandom%7] : 16'($urandom));
        q.send_tx(f);
      end
      if (i % 3 == 1) begin
        gq_frame_spec rdreq = q.spec(st, MSG_DELAY_REQ, 16'(i), PEER_PORT);
        gq_frame_spec dresp = q.dresp_for(rdreq, chance(50) ? -words[$urandom%8] : urand64());
        dresp.body_ts = {urand64(), 16'($urandom)};
        q.send_rx(q.frame(rdreq, "Delay_Req in"));
        q.wait_rx_idle();
        q.env.wait_cycles(30);
        f = q.frame(dresp, "Delay_Resp template with a forced checksum");
        f.tmpl = 1;
        q.force_csum(f, chance(60) ? csums[$urandom%7] : 16'($urandom));
        q.send_tx(f);
      end
      while (q.env.model.slots_used >= 10 || q.env.txd.queue.size() > 8) q.env.wait_cycles(8);
    end
    q.env.expect_min[CNT_TX_DELAY_REQ] = 400;
    q.env.expect_min[CNT_SYNC_FOLLOW_UP] = 150;
    q.env.expect_min[CNT_DELAY_RESP_SENT] = 150;
    q.env.finish(1);
  endtask

  // The model against the generator's fill vectors
  task automatic t_model(gq_frame_seq q);
    string path;
    int fd;
    int n = 0;
    if (!$value$plusargs("FILLS=%s", path)) path = "dv/tests/cases/fills.hex";
    fd = $fopen(path, "r");
    gq_report::check(fd != 0, {"fill vectors open: ", path});
    if (fd == 0) gq_report::finish("frm_model");
    while (!$feof(
        fd
    )) begin
      string line;
      string name;
      string tmpl_hex;
      string want_hex;
      string kind;
      longint unsigned sec;
      int unsigned ns;
      int unsigned frac;
      gq_bytes_t tmpl;
      gq_bytes_t want;
      gq_port_model m;
      gq_tmpl_model t;
      gq_ts_t ts;
      if ($fgets(line, fd) == 0) break;
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%s %s %h %h %h %s %s", name, kind, sec, ns, frac, tmpl_hex, want_hex) != 7)
        continue;
      for (int i = 0; i + 1 < tmpl_hex.len(); i += 2)
      tmpl.push_back(8'(tmpl_hex.substr(i, i + 1).atohex()));
      for (int i = 0; i + 1 < want_hex.len(); i += 2)
      want.push_back(8'(want_hex.substr(i, i + 1).atohex()));
      m = new();
      t = new();
      t.data = tmpl;
      t.pm = parse_frame(tmpl);
      ts.sec = sec[47:0];
      ts.ns = ns[29:0];
      ts.frac = frac;
      if (kind == "dreq") begin
        logic signed [65:0] exact = $signed(
            {{2{t.pm.corr[63]}}, t.pm.corr}
        ) - $signed(
            {{2{sec[63]}}, sec}
        );
        gq_bytes_t got = rewrite_ptp(tmpl, t.pm, sat64(exact), 1'b0, '0);
        gq_report::check(bytes_equal(got, want), {"Delay_Req rewrite vector ", name});
      end else begin
        t.mcls = (kind == "fup") ? CLS_SYNC_TX : CLS_DREQ_RX;
        m.job(t, ts);
        gq_report::check(bytes_equal(m.inj_q[0].data, want), {"fill vector ", name});
        if (!bytes_equal(m.inj_q[0].data, want))
          gq_report::info(
              {"  model ", bytes_hex(m.inj_q[0].data, 200), "\n  want  ", bytes_hex(want, 200)});
      end
      n++;
    end
    gq_report::check(n >= 50, $sformatf("%0d fill vectors", n));
    gq_report::finish("frm_model");
  endtask

  task automatic run(
      string test, virtual gq_apb_vif apb, virtual gq_axis_vif #(.USER_W(RX_IN_USER_W)) rx_in,
      virtual gq_axis_vif #(.USER_W(RX_OUT_USER_W)) rx_out,
      virtual gq_axis_vif #(.USER_W(TX_IN_USER_W)) tx_in,
      virtual gq_axis_vif #(.USER_W(TX_OUT_USER_W)) tx_out, virtual gq_port_vif port);
    gq_frame_env env;
    gq_frame_seq q;
    int unsigned seed = 1;
    longint limit = 200000;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    if (test == "frm_model") begin
      t_model(null);
      return;
    end
    env = new(test, apb, rx_in, rx_out, tx_in, tx_out, port);
    q   = new(env);
    gq_report::info($sformatf("frame test %s, seed %0d", test, seed));
    env.start();
    if (test.substr(0, 9) == "frm_random") limit = 1000000;
    env.watchdog(limit);
    case (test)
      "frm_master_basic": t_master_basic(q);
      "frm_slave_basic": t_slave_basic(q);
      "frm_nonptp": t_nonptp(q);
      "frm_stacks": t_stacks(q);
      "frm_corpus": t_corpus(q);
      "frm_correction": t_correction(q);
      "frm_seq_wrap": t_seq_wrap(q);
      "frm_template_order": t_template_order(q);
      "frm_age_role": t_age_role(q);
      "frm_full": t_full(q);
      "frm_b2b_sync6": t_b2b_sync6(q);
      "frm_b2b_l2": t_b2b_l2(q);
      "frm_tx_gaps": t_tx_gaps(q);
      "frm_rx_overflow": t_rx_overflow(q);
      "frm_rx_frame_limit": t_rx_frame_limit(q);
      "frm_errors": t_errors(q);
      "frm_invalid_time": t_invalid_time(q);
      "frm_ts_req": t_ts_req(q);
      "frm_random_master": t_random(q, ROLE_MASTER, 600);
      "frm_random_slave": t_random(q, ROLE_SLAVE, 400);
      "frm_reset_rx": t_reset(q, 0);
      "frm_reset_tx": t_reset(q, 1);
      "frm_tmpl_drop": t_tmpl_drop(q);
      "frm_parent_match": t_parent_match(q);
      "frm_tx_hold": t_tx_hold(q);
      "frm_csum": t_csum(q);
      default: begin
        gq_report::error({"unknown test ", test});
        gq_report::finish(test);
      end
    endcase
  endtask

endpackage
