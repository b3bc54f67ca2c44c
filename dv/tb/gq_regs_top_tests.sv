// Event queue and counter tests of the single-port harness

package gq_regs_top_tests;
  import gq_pkg::*;
  import gq_tb_pkg::*;
  import gq_frame_pkg::*;
  import gq_port_model_pkg::*;
  import gq_frame_env_pkg::*;
  import gq_frame_tests::*;

  localparam int unsigned SOURCES = 6;
  localparam int unsigned SRC_TOD = 0;
  localparam int unsigned SRC_TX = 2;
  localparam int unsigned SRC_MATCH = 3;
  localparam int unsigned SRC_DEPTH = 4;
  localparam int unsigned QUEUE_DEPTH = 64;
  localparam logic [11:0] A_CNT_EVQ_DROP = 12'h200 + 12'(4 * 40);

  // Cycles from a stimulus to the record that its source presents
  localparam int unsigned PPS_TO_RECORD = 3;
  localparam int unsigned TX_LAST_TO_RECORD = 5;
  localparam int unsigned ROLE_TO_FLUSH = 9;
  localparam int unsigned COUNTER_READ_LAT = 3;

  function automatic bit has(string test);
    return test inside {"frm_evq_order", "frm_evq_full", "frm_event_fields",
                        "frm_count_double", "frm_arb_order"};
  endfunction

  // Record fields at the bit positions of the record table of the specification
  typedef struct {
    int unsigned kind;
    logic [1:0]  mcls;
    bit          ts_valid;
    logic [3:0]  epoch;
    logic [3:0]  slot;
    logic [3:0]  msg_type;
    logic [7:0]  domain;
    logic [15:0] seq_id;
    logic [79:0] port_id;
    logic [47:0] sec;
    logic [29:0] ns;
    logic [31:0] frac;
  } gq_spec_record_t;

  function automatic logic [255:0] encode(gq_spec_record_t r);
    logic [255:0] v = '0;
    v[255:252] = 4'(r.kind);
    v[251:250] = r.mcls;
    v[249] = r.ts_valid;
    v[248:245] = r.epoch;
    v[244:241] = r.slot;
    v[240:237] = r.msg_type;
    v[236:229] = r.domain;
    v[228:213] = r.seq_id;
    v[212:133] = r.port_id;
    v[132:85] = r.sec;
    v[84:55] = r.ns;
    v[54:23] = r.frac;
    return v;
  endfunction

  // Bits of the named field in the record table
  function automatic logic [255:0] field_mask(string name);
    logic [255:0] m = '0;
    case (name)
      "kind": m[255:252] = '1;
      "mcls": m[251:250] = '1;
      "ts_valid": m[249] = 1'b1;
      "epoch": m[248:245] = '1;
      "slot": m[244:241] = '1;
      "msg_type": m[240:237] = '1;
      "domain": m[236:229] = '1;
      "seq_id": m[228:213] = '1;
      "port_id": m[212:133] = '1;
      "ts": m[132:23] = '1;
      default: m = '0;
    endcase
    return m;
  endfunction

  // Expected record of the port model, placed by the specification's table
  function automatic gq_spec_record_t from_model(gq_event_t e);
    gq_spec_record_t r;
    r.kind = e.kind;
    r.mcls = e.mcls;
    r.ts_valid = e.ts_valid;
    r.epoch = e.epoch;
    r.slot = e.slot;
    r.msg_type = e.msg_type;
    r.domain = e.domain;
    r.seq_id = e.seq_id;
    r.port_id = e.port_id;
    r.sec = e.ts.sec;
    r.ns = e.ts.ns;
    r.frac = e.ts.frac;
    return r;
  endfunction

  // The model's field mask moved to the table's positions
  function automatic logic [255:0] mask_from_model(logic [EVENT_W-1:0] m);
    logic [255:0] v = '1;
    v[22:0] = '0;
    if (m[244:241] == '0) v &= ~field_mask("slot");
    if (m[132:23] == '0) v &= ~field_mask("ts");
    return v;
  endfunction

  function automatic string rec_str(logic [255:0] r);
    return $sformatf(
        "kind %0d mcls %0d valid %0d epoch %0d slot %0d type %0d dom %0d seq %0d port %h ts %0d.%09d+%08x rsv %h",
        r[255:252], r[251:250], r[249], r[248:245], r[244:241], r[240:237], r[236:229],
        r[228:213], r[212:133], r[132:85], r[84:55], r[54:23], r[22:0]);
  endfunction

  // One record presented to the queue
  class gq_evq_item;
    int unsigned source;
    longint presented;
    logic [255:0] want;
    // records of the match store leave in a free order, so they match any of their set
    bit from_set;
    string name;
  endclass

  typedef struct {
    longint cycle;
    logic [11:0] addr;
    logic [31:0] data;
  } gq_apb_read_t;

  // Cycle probe and event queue model. Every port is sampled at the falling edge, and the cycle
  // of a sample is the env cycle count, which the rising edge that opens the cycle set.
  class gq_evq_probe;
    gq_frame_env env;
    longint now = -1;
    bit pps_high[longint];

    // observations
    longint pps_edge[$];
    gq_tod_sample_t pps_tod[$];
    longint tx_last[$];
    longint ctrl_access[$];
    bit pops[longint];
    gq_apb_read_t reads[$];

    // model results
    gq_evq_item presented[longint][$];
    gq_evq_item queue[$];
    gq_evq_item set_left[$];
    int unsigned count_at[longint];
    int unsigned drops_at[longint];
    longint drops_total = 0;
    int unsigned multi_present = 0;
    int unsigned triple_present = 0;
    int unsigned multi_drop = 0;
    int unsigned pop_meets_full = 0;
    int unsigned dropped[SOURCES];
    int unsigned last_source = SRC_TOD;
    int unsigned drop_base = 0;

    function new(gq_frame_env env);
      this.env = env;
      foreach (dropped[s]) dropped[s] = 0;
    endfunction

    // Drive pps_in at the falling edge, so that the rising edge that ends the cycle samples it
    task automatic run();
      forever begin
        @(negedge env.port.clk);
        now = env.cycle;
        sample();
        env.port.pps_in = pps_high.exists(now);
        if (pps_high.exists(now) && !pps_high.exists(now - 1)) begin
          gq_tod_sample_t t;
          t.valid = env.port.tod_valid;
          t.epoch = env.port.tod_epoch;
          t.sec = env.port.tod_sec;
          t.ns = env.port.tod_ns;
          t.frac = env.port.tod_frac;
          pps_edge.push_back(now);
          pps_tod.push_back(t);
          env.model.count(CNT_PPS_IN);
        end
      end
    endtask

    function void sample();
      if (env.tx_out.tvalid && env.tx_out.tready && env.tx_out.tlast) tx_last.push_back(now);
      if (env.apb_vif.psel && env.apb_vif.penable && env.apb_vif.pready) begin
        if (!env.apb_vif.pwrite) begin
          gq_apb_read_t r;
          r.cycle = now;
          r.addr = env.apb_vif.paddr;
          r.data = env.apb_vif.prdata;
          reads.push_back(r);
        end else if (env.apb_vif.paddr == REG_CTRL) begin
          ctrl_access.push_back(now);
        end else if (env.apb_vif.paddr == REG_EVQ_POP) begin
          pops[now] = 1;
        end
      end
    endfunction

    // Wait for the falling edge of cycle c
    task automatic wait_cycle(longint c);
      do @(negedge env.port.clk); while (env.cycle < c);
    endtask

    // pps_in high in cycle c, so its record is presented in cycle c + 3
    function void pps_pulse(longint c);
      pps_high[c] = 1;
    endfunction

    // APB access with its access phase in cycle a; the caller holds the APB lock. An access
    // that returns leaves the bus at the edge that opens cycle a + 1, so the next one can
    // start there without a wait.
    realtime free_at = -1;
    longint free_cycle = -1;

    task automatic access_at(longint a, bit write, logic [11:0] addr, logic [31:0] wdata,
                             output logic [31:0] rdata);
      logic err;
      if (!($realtime == free_at && free_cycle == a - 1)) begin
        wait_cycle(a - 2);
        gq_report::check(env.cycle == a - 2, $sformatf(
                         "access for cycle %0d asked after cycle %0d", a, env.cycle));
        @(env.apb_vif.cb);
      end
      env.apb.access(write, addr, wdata, write ? 4'hF : 4'h0, rdata, err);
      free_at = $realtime;
      free_cycle = a + 1;
      gq_report::check(!err, $sformatf("access to 0x%03x in cycle %0d answered pslverr", addr, a));
    endtask

    task automatic read_record(output logic [255:0] rec);
      logic [31:0] word;
      for (int i = 0; i < 8; i++) begin
        env.apb.read(12'(REG_EVQ_DATA0 + 4 * i), word);
        rec[32*i+:32] = word;
      end
    endtask

    function void present(gq_evq_item it);
      presented[it.presented].push_back(it);
    endfunction

    // Records of the observed 1PPS edges and last beats, in the specification's cycles
    function void add_pps_records();
      foreach (pps_edge[i]) begin
        gq_evq_item it = new();
        gq_spec_record_t r = '{default: '0};
        r.kind = 7;
        r.ts_valid = pps_tod[i].valid;
        r.epoch = pps_tod[i].epoch;
        r.sec = pps_tod[i].sec;
        r.ns = pps_tod[i].ns;
        r.frac = pps_tod[i].frac;
        it.source = SRC_TOD;
        it.presented = pps_edge[i] + PPS_TO_RECORD;
        it.want = encode(r);
        it.name = $sformatf("1PPS edge of cycle %0d", pps_edge[i]);
        present(it);
      end
    endfunction

    // Every tx_out frame that ends from cycle `from` on asked for a timestamp report
    function void add_tx_records(gq_event_t reports[$], longint from);
      int unsigned first = 0;
      while (first < tx_last.size() && tx_last[first] < from) first++;
      gq_report::check(reports.size() == tx_last.size() - first, $sformatf(
                       "%0d transmit timestamps in the port model for %0d frames",
                       reports.size(),
                       tx_last.size() - first
                       ));
      for (int i = first; i < tx_last.size() && i - first < reports.size(); i++) begin
        gq_evq_item it = new();
        it.source = SRC_TX;
        it.presented = tx_last[i] + TX_LAST_TO_RECORD;
        it.want = encode(from_model(reports[i-first]));
        it.name = $sformatf("transmit timestamp of the frame ending in cycle %0d", tx_last[i]);
        present(it);
      end
    endfunction

    // Cycles in which each source presents, from cycle r on
    function void show(longint r);
      string line = "";
      for (int src = 0; src < SOURCES; src++) begin
        string cycles = "";
        foreach (presented[t]) foreach (presented[t][i])
          if (presented[t][i].source == src) cycles = {cycles, $sformatf(" %0d", t - r)};
        if (cycles != "") line = {line, $sformatf(" source %0d at r +%s;", src, cycles)};
      end
      gq_report::info({"presented:", line});
    endfunction

    // Flush records of n entries after the role change of the CTRL write in access phase a
    function void add_flush_records(longint a, gq_event_t expected[$]);
      foreach (expected[i]) begin
        gq_evq_item it = new();
        it.source = SRC_MATCH;
        it.presented = a + 1 + ROLE_TO_FLUSH + i;
        it.from_set = 1;
        it.want = encode(from_model(expected[i]));
        it.name = $sformatf("flush record %0d", i);
        present(it);
        set_left.push_back(it);
      end
    endfunction

    // Step the source buffers, the round robin, the queue and the pops from cycle `from` to `to`
    function void model_run(longint from, longint to);
      gq_evq_item held[SOURCES][$];
      for (longint t = from; t <= to; t++) begin
        int unsigned start_held[SOURCES];
        int mover = -1;
        int unsigned drops = 0;
        foreach (held[s]) start_held[s] = held[s].size();
        count_at[t] = queue.size();

        // pop and move of this cycle act together
        for (int k = 1; k <= SOURCES; k++) begin
          int unsigned s = (last_source + k) % SOURCES;
          if (start_held[s] > 0) begin
            mover = s;
            break;
          end
        end
        if (pops.exists(t) && queue.size() == QUEUE_DEPTH && mover >= 0) pop_meets_full++;
        if (pops.exists(t) && queue.size() > 0) void'(queue.pop_front());
        if (mover >= 0) begin
          gq_evq_item it = held[mover].pop_front();
          last_source = mover;
          if (queue.size() >= QUEUE_DEPTH) begin
            drops++;
            dropped[it.source]++;
          end else begin
            queue.push_back(it);
          end
        end

        // records presented in this cycle enter their buffers
        if (presented.exists(t)) begin
          int unsigned sources = 0;
          bit seen[SOURCES];
          foreach (presented[t][i]) begin
            gq_evq_item it = presented[t][i];
            if (!seen[it.source]) sources++;
            seen[it.source] = 1;
            if (start_held[it.source] >= SRC_DEPTH) begin
              drops++;
              dropped[it.source]++;
            end else begin
              held[it.source].push_back(it);
            end
          end
          if (sources >= 2) multi_present++;
          if (sources >= 3) triple_present++;
        end
        drops_at[t] = drops;
        drops_total += drops;
        if (drops >= 2) multi_drop++;
      end
      foreach (held[s])
        gq_report::check(held[s].size() == 0, $sformatf(
                         "model: source %0d still holds %0d records at cycle %0d", s, held[s].size(), to
                         ));
    endfunction

    function int unsigned drops_in(longint c);
      return drops_at.exists(c) ? drops_at[c] : 0;
    endfunction

    function longint drops_before(longint c);
      longint n = 0;
      foreach (drops_at[t]) if (t <= c) n += drops_at[t];
      return n;
    endfunction

    // Compare every read of the window with the model
    function void check_reads(longint from, longint to, output int unsigned checked,
                              output int unsigned latency_hits);
      checked = 0;
      latency_hits = 0;
      foreach (reads[i]) begin
        gq_apb_read_t r = reads[i];
        if (r.cycle < from || r.cycle > to) continue;
        if (r.addr == REG_EVQ_STATUS) begin
          gq_report::check(r.data == 32'(count_at[r.cycle]), $sformatf(
                           "EVQ_STATUS in cycle %0d reads %0d, model %0d",
                           r.cycle,
                           r.data,
                           count_at[r.cycle]
                           ));
          checked++;
        end else if (r.addr == A_CNT_EVQ_DROP) begin
          longint want = drop_base + drops_before(r.cycle - COUNTER_READ_LAT);
          gq_report::check(r.data == 32'(want), $sformatf(
                           "CNT_EVQ_DROP in cycle %0d reads %0d, model %0d (%0d drops in cycle %0d, %0d in cycle %0d)",
                           r.cycle,
                           r.data,
                           want,
                           drops_in(r.cycle - 3),
                           r.cycle - 3,
                           drops_in(r.cycle - 2),
                           r.cycle - 2
                           ));
          // a read that a latency of 2 or 4 cycles would change
          if (drops_in(r.cycle - 2) > 0 && drops_in(r.cycle - 3) > 0) latency_hits++;
          checked++;
        end else if (r.addr == REG_STATUS) begin
          bit want = drops_before(r.cycle - 1) > 0;
          gq_report::check(r.data[ST_EVQ_OVERFLOW] == want, $sformatf(
                           "STATUS.evq_overflow in cycle %0d reads %0d, model %0d",
                           r.cycle,
                           r.data[ST_EVQ_OVERFLOW],
                           want
                           ));
          checked++;
        end
      end
    endfunction

    // Read the queue out record by record against the model queue
    task automatic read_out(string where, ref gq_event_t seen[$]);
      logic [31:0] status;
      env.apb.read(REG_EVQ_STATUS, status);
      gq_report::check(status[6:0] == queue.size(), $sformatf(
                       "%s: EVQ_STATUS %0d before the read-out, model %0d",
                       where,
                       status[6:0],
                       queue.size()
                       ));
      for (int k = 0; k < queue.size(); k++) begin
        logic [255:0] rec;
        gq_evq_item it = queue[k];
        read_record(rec);
        env.apb.write(REG_EVQ_POP, 32'h1);
        if (it.source != SRC_TOD) seen.push_back(rec);
        if (!it.from_set) begin
          gq_report::check(rec === it.want, $sformatf(
                           "%s: record %0d is %s\n   model: %s (%s)",
                           where,
                           k,
                           rec_str(
                               rec
                           ),
                           rec_str(
                               it.want
                           ),
                           it.name
                           ));
        end else begin
          int hit = -1;
          foreach (set_left[j]) if (set_left[j].want === rec) hit = j;
          gq_report::check(hit >= 0, $sformatf(
                           "%s: record %0d is %s, model: a match store record not yet read",
                           where,
                           k,
                           rec_str(
                               rec
                           )
                           ));
          if (hit >= 0) set_left.delete(hit);
        end
      end
      env.apb.read(REG_EVQ_STATUS, status);
      gq_report::check(status[6:0] == 0, $sformatf("%s: EVQ_STATUS %0d after the read-out", where,
                                                   status[6:0]));
    endtask
  endclass

  // Bring-up for the queue tests: master with hardware Follow_Up, entries that never age
  task automatic queue_bring_up(gq_frame_seq q, gq_evq_probe p);
    logic [31:0] v;
    q.bring_up(ROLE_MASTER, 0, 1, 255, 600000);
    q.env.drain_on = 0;
    while (q.env.drain_busy) q.env.wait_cycles(1);
    fork
      p.run();
    join_none
    q.env.wait_cycles(4);
    q.env.reg_read(REG_EVQ_STATUS, v);
    gq_report::check(v == 0, $sformatf("EVQ_STATUS %0d after bring-up", v));
    q.env.reg_read(A_CNT_EVQ_DROP, v);
    p.drop_base = v;
  endtask

  // Sync entries for a later flush, sent five cycles apart as the MAC rule asks
  task automatic fill_store(gq_frame_seq q, int unsigned n, int unsigned seq0);
    for (int i = 0; i < n; i++) begin
      gq_frame f = q.frame(q.spec('{ENCAP_L2, 0, 5}, MSG_SYNC, 16'(seq0 + i), OWN_PORT),
                           "Sync held for the flush");
      f.gap.push_back(4);
      q.send_tx(f);
    end
    q.env.wait_quiet();
  endtask

  // A lone 1PPS record puts the round robin after the time counter
  task automatic settle_round_robin(gq_frame_seq q, gq_evq_probe p);
    logic [31:0] v;
    logic [255:0] rec;
    p.pps_pulse(p.now + 4);
    q.env.wait_cycles(20);
    q.env.apb_lock.get(1);
    p.read_record(rec);
    q.env.apb.write(REG_EVQ_POP, 32'h1);
    q.env.apb.read(REG_EVQ_STATUS, v);
    q.env.apb_lock.put(1);
    gq_report::check(rec[255:252] == 4'd7 && v == 0, $sformatf(
                     "lone 1PPS record %s, then EVQ_STATUS %0d", rec_str(rec), v));
    p.pps_edge.delete();
    p.pps_tod.delete();
  endtask

  // Transmit timestamp records of the port model, in order, removed from its list
  function automatic void take_tx_reports(gq_frame_seq q, ref gq_event_t reports[$]);
    for (int i = 0; i < q.env.model.events.size(); i++) begin
      if (q.env.model.events[i].ev.kind == EV_TX_TIMESTAMP) begin
        reports.push_back(q.env.model.events[i].ev);
        gq_report::check(q.env.model.events[i].mask == q.env.model.mask_all(),
                         "transmit timestamp fully predicted");
      end
    end
  endfunction

  function automatic void take_flush_records(gq_frame_seq q, ref gq_event_t records[$]);
    foreach (q.env.model.events[i])
    if (q.env.model.events[i].ev.kind == EV_TIMEOUT) records.push_back(q.env.model.events[i].ev);
  endfunction

  // A two-beat LLDP frame, so that every report frame takes the same time to tx_out
  function automatic gq_frame report_frame(bit ts_req = 1);
    gq_frame f = new(ts_req ? "frame with a timestamp report" : "frame timing tx_out");
    gq_frame_spec s = new();
    s.non_ptp = 1;
    s.encap = ENCAP_NONE;
    s.vlans = 0;
    s.ethertype = 16'h88CC;
    s.payload_extra = 0;
    s.pad_to = 60;
    f.data = s.build();
    f.ts_req = ts_req;
    return f;
  endfunction

  // Measure the cycles from a send at a falling edge to the last beat on tx_out
  task automatic time_tx(gq_frame_seq q, gq_evq_probe p, output int unsigned latency);
    longint sent;
    p.wait_cycle(p.now + 2);
    sent = q.env.cycle;
    q.send_tx(report_frame(0));
    q.env.wait_cycles(40);
    latency = 0;
    foreach (p.tx_last[i]) if (p.tx_last[i] >= sent) latency = p.tx_last[i] - sent;
    gq_report::info($sformatf("a frame sent in cycle %0d ends on tx_out %0d cycles later", sent,
                              latency));
    gq_report::check(latency > D_TX, "frame timed on tx_out");
  endtask

  // Send a report frame so that its record is presented in cycle c
  task automatic report_at(gq_frame_seq q, gq_evq_probe p, longint c, int unsigned latency);
    p.wait_cycle(c - TX_LAST_TO_RECORD - latency);
    q.send_tx(report_frame());
  endtask

  // Records from three sources in the same and in consecutive cycles, without drops
  task automatic t_evq_order(gq_frame_seq q);
    localparam int unsigned FLUSHED = 6;
    gq_evq_probe p = new(q.env);
    gq_event_t reports[$];
    gq_event_t flushed[$];
    logic [31:0] v;
    longint r;
    longint from;
    int unsigned checked;
    int unsigned latency_hits;
    int unsigned latency;
    queue_bring_up(q, p);
    fill_store(q, FLUSHED, 100);
    settle_round_robin(q, p);

    // Role change in cycle r: flush records in r + 9 to r + 14, 1PPS records in r + 9 and
    // r + 11, transmit timestamps in r + 11 and r + 14
    time_tx(q, p, latency);
    q.env.apb_lock.get(1);
    from = p.now + 8;
    r = from + latency + 4;
    fork
      begin
        p.pps_pulse(r + ROLE_TO_FLUSH - PPS_TO_RECORD);
        p.pps_pulse(r + ROLE_TO_FLUSH + 2 - PPS_TO_RECORD);
        report_at(q, p, r + ROLE_TO_FLUSH + 2, latency);
        report_at(q, p, r + ROLE_TO_FLUSH + 5, latency);
      end
    join_none
    p.access_at(r - 1, 1'b1, REG_CTRL, 32'(ROLE_DISABLED) | (32'(1) << CTRL_DRIVE_EN) |
                (32'(1) << CTRL_HW_FUP_EN), v);
    q.env.mirror(REG_CTRL, 32'(ROLE_DISABLED) | (32'(1) << CTRL_DRIVE_EN) |
                 (32'(1) << CTRL_HW_FUP_EN));

    // Read the queue length while the records move
    for (longint a = r + ROLE_TO_FLUSH + 1; a <= r + ROLE_TO_FLUSH + 21; a += 2)
      p.access_at(a, 1'b0, REG_EVQ_STATUS, 0, v);
    q.env.apb_lock.put(1);
    q.env.wait_quiet();

    // Model the window from the observed stimulus
    take_tx_reports(q, reports);
    take_flush_records(q, flushed);
    gq_report::check(flushed.size() == FLUSHED && p.ctrl_access.size() > 0 &&
                     p.ctrl_access[$] == r - 1, $sformatf(
                     "%0d flush records expected from the CTRL write of cycle %0d",
                     flushed.size(),
                     p.ctrl_access[$]
                     ));
    p.add_pps_records();
    p.add_tx_records(reports, from);
    p.add_flush_records(r - 1, flushed);
    p.show(r);
    p.model_run(from, p.now);
    gq_report::info($sformatf(
                    "%0d records, %0d cycles with two sources, %0d with three, %0d drops",
                    p.queue.size(),
                    p.multi_present,
                    p.triple_present,
                    p.drops_total
                    ));
    gq_report::check(p.triple_present == 1 && p.multi_present >= 3 && p.drops_total == 0,
                     "scenario reached: three sources in one cycle, no drop");
    p.check_reads(from, p.now, checked, latency_hits);
    gq_report::check(checked >= 10, $sformatf("%0d reads compared with the model", checked));

    // Read the records in queue order
    q.env.apb_lock.get(1);
    p.read_out("order", q.env.ev_seen);
    q.env.apb_lock.put(1);
    q.env.drain_on = 1;
    q.env.expect_min[CNT_SYNC_TIMEOUT] = FLUSHED;
    q.env.expect_min[CNT_TX_TIMESTAMPS] = 2;
    q.env.finish();
  endtask

  // A full queue, source buffers that fill, and several drops counted in one cycle
  task automatic t_evq_full(gq_frame_seq q);
    localparam int unsigned PREFILL = 52;
    localparam int unsigned FLUSHED = STORE_ENTRIES;
    gq_evq_probe p = new(q.env);
    gq_event_t reports[$];
    gq_event_t flushed[$];
    logic [31:0] v;
    longint r;
    longint from;
    longint pop_at;
    int unsigned checked;
    int unsigned latency_hits;
    int unsigned pps_drops;
    int unsigned latency;
    queue_bring_up(q, p);
    fill_store(q, FLUSHED, 400);
    settle_round_robin(q, p);

    // 1PPS records fill the queue up to PREFILL, then a flush of the whole store meets a 1PPS
    // edge every other cycle and a report every six cycles
    time_tx(q, p, latency);
    q.env.apb_lock.get(1);
    from = p.now + 8;
    for (int i = 0; i < PREFILL; i++) p.pps_pulse(from + 2 * i);
    r = from + 2 * PREFILL + 8;
    for (int i = 0; i < 40; i++) p.pps_pulse(r + ROLE_TO_FLUSH - PPS_TO_RECORD + 2 * i);
    fork
      for (int i = 0; i < 10; i++) report_at(q, p, r + ROLE_TO_FLUSH + 6 * i, latency);
    join_none
    p.access_at(r - 1, 1'b1, REG_CTRL, 32'(ROLE_DISABLED) | (32'(1) << CTRL_DRIVE_EN) |
                (32'(1) << CTRL_HW_FUP_EN), v);
    q.env.mirror(REG_CTRL, 32'(ROLE_DISABLED) | (32'(1) << CTRL_DRIVE_EN) |
                 (32'(1) << CTRL_HW_FUP_EN));

    // Read the drop counter back to back through the burst, with one pop while it is full
    pop_at = r + ROLE_TO_FLUSH + 41;
    for (longint a = r + ROLE_TO_FLUSH + 1; a <= r + ROLE_TO_FLUSH + 90; a += 2) begin
      if (a == pop_at) p.access_at(a, 1'b1, REG_EVQ_POP, 32'h1, v);
      else if (a % 10 == 3) p.access_at(a, 1'b0, REG_EVQ_STATUS, 0, v);
      else if (a % 10 == 7) p.access_at(a, 1'b0, REG_STATUS, 0, v);
      else p.access_at(a, 1'b0, A_CNT_EVQ_DROP, 0, v);
    end
    q.env.apb_lock.put(1);
    q.env.wait_quiet();

    take_tx_reports(q, reports);
    take_flush_records(q, flushed);
    gq_report::check(flushed.size() == FLUSHED && p.ctrl_access[$] == r - 1, $sformatf(
                     "%0d flush records expected from the CTRL write of cycle %0d",
                     flushed.size(),
                     p.ctrl_access[$]
                     ));
    p.add_pps_records();
    p.add_tx_records(reports, from);
    p.add_flush_records(r - 1, flushed);
    p.show(r);
    p.model_run(from, p.now);
    gq_report::info($sformatf(
                    "%0d records kept, %0d dropped, %0d cycles with two or more drops, %0d with three sources",
                    p.queue.size(),
                    p.drops_total,
                    p.multi_drop,
                    p.triple_present
                    ));
    gq_report::check(p.queue.size() == QUEUE_DEPTH && p.multi_drop >= 1 && p.triple_present >= 1,
                     "scenario reached: full queue and two drops in one cycle");
    gq_report::check(p.pops.exists(pop_at) && p.pop_meets_full == 1, $sformatf(
                     "scenario reached: the pop of cycle %0d meets a move into a full queue", pop_at));
    p.check_reads(from, p.now, checked, latency_hits);
    gq_report::info($sformatf("%0d reads compared, %0d of them with drops 2 and 3 cycles before",
                              checked, latency_hits));
    gq_report::check(latency_hits >= 4, "scenario reached: counter reads next to increments");
    q.env.reg_read(A_CNT_EVQ_DROP, v);
    gq_report::check(v == p.drop_base + p.drops_total, $sformatf(
                     "CNT_EVQ_DROP %0d at the end, model %0d", v, p.drop_base + p.drops_total));

    // The queue holds the model's 64 records in order
    q.env.apb_lock.get(1);
    p.read_out("full", q.env.ev_seen);
    q.env.apb_lock.put(1);

    // Dropped 1PPS records are no part of the port model's account
    pps_drops = p.dropped[SRC_TOD];
    q.env.drops_seen += pps_drops;
    q.env.drain_on = 1;
    q.env.expect_min[CNT_SYNC_TIMEOUT] = FLUSHED;
    q.env.expect_min[CNT_EVQ_DROP] = 2;
    q.env.finish();
  endtask

  // The record type of the package against the record table
  function automatic void check_layout();
    string names[10] = '{
        "kind",
        "mcls",
        "ts_valid",
        "epoch",
        "slot",
        "msg_type",
        "domain",
        "seq_id",
        "port_id",
        "ts"
    };
    foreach (names[i]) begin
      gq_event_t e = '0;
      case (names[i])
        "kind": e.kind = gq_event_e'('1);
        "mcls": e.mcls = gq_mclass_e'('1);
        "ts_valid": e.ts_valid = 1'b1;
        "epoch": e.epoch = '1;
        "slot": e.slot = '1;
        "msg_type": e.msg_type = '1;
        "domain": e.domain = '1;
        "seq_id": e.seq_id = '1;
        "port_id": e.port_id = '1;
        default: e.ts = '1;
      endcase
      gq_report::check(256'(e) === field_mask(names[i]), $sformatf(
                       "gq_event_t places %s at the bits of the record table", names[i]));
    end
    begin
      gq_event_t e = '0;
      e.ts.sec = 48'h8000_0000_0001;
      e.ts.ns = 30'h2000_0001;
      e.ts.frac = 32'h8000_0001;
      gq_report::check(
          256'(e) == (256'h8000_0000_0001 << 85 | 256'h2000_0001 << 55 | 256'h8000_0001 << 23),
          "gq_ts_t holds seconds, nanoseconds and fraction from the MSB");
    end
    gq_report::check(EV_TIMEOUT == 1 && EV_DUPLICATE == 2 && EV_STORE_FULL == 3 &&
                     EV_TEMPLATE_DROP == 4 && EV_ORPHAN_TEMPLATE == 5 && EV_TX_TIMESTAMP == 6 &&
                     EV_PPS_IN == 7 && EV_SERVO_STEP == 8 && EV_SERVO_OUTLIER == 9 &&
                     EV_TEMPLATE_DUP == 10, "event kinds of the package");
    gq_report::check(CLS_SYNC_TX == 0 && CLS_DREQ_RX == 1 && CLS_SYNC_RX == 2 && CLS_DREQ_TX == 3,
                     "match classes of the package");
  endfunction

  // Compare every drained record with the port model at the table's bit positions
  class gq_field_check;
    gq_frame_seq q;
    gq_evq_probe p;
    int unsigned pps_taken = 0;
    int unsigned full[16];
    int unsigned slot_checked[16];
    int unsigned invalid_ts[16];
    int unsigned engine_drops = 0;
    int unsigned store_drops = 0;
    int unsigned ptp_reports = 0;

    function new(gq_frame_seq q, gq_evq_probe p);
      this.q = q;
      this.p = p;
    endfunction

    task automatic at(string where);
      gq_event_t kept[$];
      q.env.wait_quiet();
      q.env.drain_all();
      foreach (q.env.ev_seen[i]) begin
        logic [255:0] raw = q.env.ev_seen[i];
        int unsigned kind = raw[255:252];
        int hit = -1;
        gq_report::check(raw[22:0] == '0, $sformatf("%s: reserved bits of %s", where, rec_str(
                         raw)));
        if (kind == 7) begin
          gq_spec_record_t r = '{default: '0};
          gq_report::check(pps_taken < p.pps_tod.size(), $sformatf(
                           "%s: 1PPS record without an edge", where));
          if (pps_taken < p.pps_tod.size()) begin
            r.kind = 7;
            r.ts_valid = p.pps_tod[pps_taken].valid;
            r.epoch = p.pps_tod[pps_taken].epoch;
            r.sec = p.pps_tod[pps_taken].sec;
            r.ns = p.pps_tod[pps_taken].ns;
            r.frac = p.pps_tod[pps_taken].frac;
            gq_report::check(raw === encode(r), $sformatf(
                             "%s: 1PPS record %s\n   expected %s", where, rec_str(raw), rec_str(
                             encode(r))));
            if (raw === encode(r)) full[7]++;
            pps_taken++;
          end
          continue;
        end
        kept.push_back(q.env.ev_seen[i]);
        foreach (q.env.model.events[j]) begin
          gq_event_exp e = q.env.model.events[j];
          logic [255:0] want = encode(from_model(e.ev));
          logic [255:0] mask = mask_from_model(e.mask);
          // a transmit timestamp carries its time also when it is not valid
          if (kind == 6) mask |= field_mask("ts");
          if (((raw ^ want) & mask) == '0) begin
            hit = j;
            if ((mask & field_mask("slot")) != '0) slot_checked[kind]++;
            if ((mask & field_mask("ts")) != '0 || kind inside {4, 5, 10}) full[kind]++;
            break;
          end
        end
        if (hit < 0) begin
          gq_report::error($sformatf("%s: record %s matches no record of the port model", where,
                                     rec_str(raw)));
          foreach (q.env.model.events[j])
          if (q.env.model.events[j].ev.kind == kind)
            gq_report::info($sformatf(
                            "   model: %s", rec_str(encode(from_model(q.env.model.events[j].ev)))));
          continue;
        end
        gq_report::check(1'b1, "record fields at the table's positions");

        // a timestamp that is not valid is no timestamp for the store
        if (kind == 1 && !raw[249]) begin
          gq_report::check(raw[248:245] == 0 && raw[132:23] == '0, $sformatf(
                           "%s: timeout of an insert without valid time carries no time: %s",
                           where,
                           rec_str(
                               raw
                           )));
          invalid_ts[kind]++;
        end
        if (kind == 6 && !raw[249]) invalid_ts[kind]++;
        if (kind == 6 && raw[212:133] != '0) ptp_reports++;
        if (kind == 4 && raw[240:237] != 0) engine_drops++;
        if (kind == 4 && raw[240:237] == 0) store_drops++;
      end
      q.env.ev_seen = kept;
      q.env.check_point(where);
    endtask
  endclass

  // Every event kind of the frame paths and the time counter read through EVQ_DATA
  task automatic t_event_fields(gq_frame_seq q);
    gq_evq_probe p = new(q.env);
    gq_field_check c = new(q, p);
    gq_frame_spec s;
    gq_frame_spec dreq;
    gq_frame f;
    check_layout();
    fork
      p.run();
    join_none

    // Records without valid time
    q.bring_up(ROLE_MASTER, 0, 1, 4, 400, 0);
    q.send_tx(q.frame(q.spec(q.stacks[14], MSG_SYNC, 16'd1, OWN_PORT), "Sync without valid time"));
    q.send_tx(report_frame());
    p.pps_pulse(p.now + 30);
    c.at("without valid time");

    // Duplicate timestamp, duplicate template, engine drop, report of a Sync, 1PPS
    q.env.set_time(48'h0000_6A00_0042, 30'd999_999_000, 32'h1234_5678);
    s = q.spec(q.stacks[5], MSG_SYNC, 16'd10, OWN_PORT);
    q.send_tx(q.frame(s, "Sync"));
    q.env.wait_quiet();
    s.corr = 64'd77;
    q.send_tx(q.frame(s, "duplicate Sync"));
    q.send_template(q.fup_for(q.spec(q.stacks[30], MSG_SYNC, 16'd20, OWN_PORT)), "early template");
    q.env.wait_quiet();
    q.send_template(q.fup_for(q.spec(q.stacks[30], MSG_SYNC, 16'd20, OWN_PORT)),
                    "duplicate template");
    q.env.wait_quiet();
    s = q.spec(q.stacks[34], MSG_ANNOUNCE, 16'd21, PEER_PORT);
    q.send_template(s, "Announce as template");
    dreq = q.spec(q.stacks[22], MSG_DELAY_REQ, 16'd22, PEER_PORT);
    q.send_rx(q.frame(dreq, "Delay_Req left to age out"));
    p.pps_pulse(p.now + 20);
    q.env.wait_quiet();
    q.env.set_ctrl(ROLE_MASTER, 0, 0);
    q.send_tx(q.frame(q.spec(q.stacks[33], MSG_SYNC, 16'd30, OWN_PORT), "Sync with a report"));
    q.env.wait_quiet();
    q.env.set_ctrl(ROLE_MASTER, 0, 1);
    c.at("duplicates and reports");

    // Age-out of a timestamp of each master class and of a template
    q.env.wait_cycles(q.env.age_wait());
    c.at("age-out");

    // Store full for a timestamp and for a template
    for (int i = 0; i < STORE_ENTRIES; i++) begin
      f = q.frame(q.spec(q.stacks[0], MSG_SYNC, 16'(100 + i), OWN_PORT), "Sync filling the store");
      f.gap.push_back(4);
      q.send_tx(f);
    end
    q.wait_tx_idle();
    q.env.wait_cycles(60);
    q.send_tx(q.frame(q.spec(q.stacks[12], MSG_SYNC, 16'd200, OWN_PORT), "Sync, store full"));
    q.env.wait_cycles(60);
    q.send_template(q.dresp_for(q.spec(q.stacks[3], MSG_DELAY_REQ, 16'd201, PEER_PORT)),
                    "Delay_Resp template, store full");
    q.env.wait_cycles(60);
    c.at("store full");

    // Every kind was compared in full, slots included
    foreach (c.full[k])
    if (k inside {[1 : 7], 10})
      gq_report::check(c.full[k] > 0, $sformatf("record kind %0d compared in every field", k));
    foreach (c.slot_checked[k])
    if (k inside {4, 5, 10})
      gq_report::check(c.slot_checked[k] > 0, $sformatf("slot of record kind %0d compared", k));
    gq_report::check(c.invalid_ts[1] > 0 && c.invalid_ts[6] > 0,
                     "timeout and report without valid time");
    gq_report::check(c.engine_drops > 0 && c.store_drops > 0 && c.ptp_reports > 0,
                     "template drops of the engine and of the store, report of a PTP frame");
    q.env.expect_min[CNT_SYNC_DUPLICATE] = 1;
    q.env.expect_min[CNT_TEMPLATE_DUP] = 1;
    q.env.expect_min[CNT_ORPHAN_TEMPLATE] = 1;
    q.env.expect_min[CNT_TIMEOUT_OTHER] = 1;
    q.env.expect_min[CNT_SYNC_STORE_FULL] = 1;
    q.env.expect_min[CNT_PPS_IN] = 2;
    q.env.finish(1);
  endtask

  // Template drops of the engine and the store meeting in one cycle
  localparam logic [11:0] A_CNT_TEMPLATE_DROP = 12'(REG_COUNTER0 + 4 * CNT_TEMPLATE_DROP);
  localparam int unsigned STORE_OUTCOME_LAT = 8;
  localparam int unsigned RECORD_TO_IRQ = 2;
  localparam int unsigned PAIR_READS_MAX = 60;
  localparam int unsigned PAIR_SETTLE = 64;

  // Last beats on tx_in and irq rises, sampled at the falling edge like the queue probe
  class gq_drop_probe extends gq_evq_probe;
    longint tx_in_last[$];
    longint irq_rise[$];
    bit irq_was = 0;

    function new(gq_frame_env env);
      super.new(env);
    endfunction

    task automatic watch();
      forever begin
        @(negedge env.port.clk);
        if (env.tx_in.tvalid && env.tx_in.tready && env.tx_in.tlast)
          tx_in_last.push_back(env.cycle);
        if (env.port.irq === 1'b1 && !irq_was) irq_rise.push_back(env.cycle);
        irq_was = env.port.irq === 1'b1;
      end
    endtask

    // Wait for irq rise number `seen` (from zero), at most `limit` cycles
    task automatic wait_irq(int unsigned seen, int unsigned limit, output longint rise);
      int unsigned waited = 0;
      while (irq_rise.size() <= seen && waited < limit) begin
        @(negedge env.port.clk);
        waited++;
      end
      rise = (irq_rise.size() > seen) ? irq_rise[seen] : -1;
    endtask
  endclass

  // One pair of templates after its primer, as seen at the ports
  class gq_pair_run;
    int unsigned offset;
    // the store's record moved last before the pair, so the engine's wins a tie
    bit engine_wins;
    longint a = -1;
    longint b = -1;
    longint first_record = -1;
    bit head_store = 0;
    longint read_at[$];
    int added[$];
  endclass

  // One sweep of the second template's offset
  class gq_drop_sweep;
    string name;
    bit no_slot;
    int unsigned lo;
    int unsigned hi;
    int lone_store[$];
    int lone_engine[$];
    int store_lat[$];
    int engine_lat[$];
    int unsigned met[$];
    int unsigned engine_first = 0;
    int unsigned store_first = 0;
    string width;

    function new(string name, bit no_slot, int unsigned lo, int unsigned hi, string width);
      this.name = name;
      this.no_slot = no_slot;
      this.lo = lo;
      this.hi = hi;
      this.width = width;
    endfunction
  endclass

  function automatic string source_name(bit store);
    if (store) return "store";
    return "engine";
  endfunction

  // Follow_Up template of the one shape that every drop of the test uses
  function automatic gq_frame drop_template(gq_frame_seq q, int unsigned seq, string name);
    gq_frame f = q.frame(q.fup_for(q.spec('{ENCAP_L2, 0, 5}, MSG_SYNC, 16'(seq), OWN_PORT)), name);
    f.tmpl = 1;
    f.gap  = '{0, 0};
    gq_report::check(f.beats() == 2, $sformatf("%s has %0d beats", name, f.beats()));
    return f;
  endfunction

  function automatic bit drop_record(logic [255:0] rec, int unsigned seq, bit by_store);
    return rec[255:252] == 4'(EV_TEMPLATE_DROP) && rec[228:213] == 16'(seq) &&
        rec[240:237] == (by_store ? 4'd0 : MSG_FOLLOW_UP);
  endfunction

  // A lone drop by the store or the engine, which leaves its source as the last one moved
  task automatic prime_order(gq_frame_seq q, gq_drop_probe p, gq_drop_sweep sw, bit by_store,
                             ref int unsigned seq);
    gq_frame f = drop_template(
        q, seq, by_store ? "lone template, store full" : "lone aborted template"
    );
    int unsigned rises = p.irq_rise.size();
    int unsigned lasts = p.tx_in_last.size();
    longint rise;
    logic [255:0] rec;
    logic [31:0] status;
    logic [31:0] count;
    f.err = !by_store;
    q.send_tx(f);
    p.wait_irq(rises, 400, rise);
    gq_report::check(rise >= 0 && p.tx_in_last.size() > lasts, $sformatf(
                     "%s: irq rises on the record of the %s", sw.name, f.name));
    if (rise < 0 || p.tx_in_last.size() <= lasts) return;
    if (by_store) sw.lone_store.push_back(int'(rise - RECORD_TO_IRQ - p.tx_in_last[lasts]));
    else sw.lone_engine.push_back(int'(rise - RECORD_TO_IRQ - p.tx_in_last[lasts]));

    // Read and pop the record, then the counter, starting at a rising edge
    q.env.apb_lock.get(1);
    @(q.env.apb_vif.cb);
    p.read_record(rec);
    q.env.apb.write(REG_EVQ_POP, 32'h1);
    q.env.apb.read(REG_EVQ_STATUS, status);
    q.env.apb.read(A_CNT_TEMPLATE_DROP, count);
    q.env.apb_lock.put(1);
    q.env.ev_seen.push_back(rec);
    gq_report::check(drop_record(rec, seq, by_store) && status == 0, $sformatf(
                     "%s: %s gives %s, then EVQ_STATUS %0d", sw.name, f.name, rec_str(rec), status
                     ));
    gq_report::check(longint'(count) == q.env.model.counters[CNT_TEMPLATE_DROP], $sformatf(
                     "%s: CNT_TEMPLATE_DROP %0d after the %s, model %0d",
                     sw.name,
                     count,
                     f.name,
                     q.env.model.counters[CNT_TEMPLATE_DROP]
                     ));
    seq++;
  endtask

  // Tell the model to hold the second template once it has taken the first
  task automatic hold_second(gq_frame_seq q, gq_drop_probe p, int unsigned lasts);
    while (p.tx_in_last.size() <= lasts) @(negedge q.env.port.clk);
    p.wait_cycle(p.tx_in_last[lasts] + 1);
    gq_report::check(p.tx_in_last.size() == lasts + 1,
                     "second template still on tx_in when the model is told to hold it");
    q.env.model.hold_next_template = 1;
  endtask

  // A template that the full store drops, and one that the engine drops `offset` cycles after
  // it, with the counter read every other cycle until both increments show
  task automatic drop_pair(gq_frame_seq q, gq_drop_probe p, gq_drop_sweep sw, gq_pair_run r,
                           ref int unsigned seq);
    gq_frame first = drop_template(q, seq, "template, store full");
    gq_frame second = drop_template(
        q, seq + 1, sw.no_slot ? "template without a free slot" : "aborted template"
    );
    int unsigned rises = p.irq_rise.size();
    int unsigned lasts = p.tx_in_last.size();
    longint base = q.env.model.counters[CNT_TEMPLATE_DROP];
    longint sent;
    int unsigned reached = 0;
    logic [255:0] rec[2];
    logic [31:0] status;
    logic [31:0] v;
    second.err = !sw.no_slot;
    second.gap = '{r.offset - 2, 0};

    // Send both at a falling edge, so the first one's last beat is two cycles later
    p.wait_cycle(q.env.cycle + 1);
    sent = q.env.cycle;
    q.send_tx(first);
    q.send_tx(second);
    if (sw.no_slot)
      fork
        hold_second(q, p, lasts);
      join_none

    // Read the counter in every other cycle, on the opposite phase for the two tie rules
    q.env.apb_lock.get(1);
    for (int k = 0; k < PAIR_READS_MAX && reached < 3; k++) begin
      longint at = sent + 3 + 2 * k + (r.engine_wins ? 1 : 0);
      p.access_at(at, 1'b0, A_CNT_TEMPLATE_DROP, 0, v);
      r.read_at.push_back(at);
      r.added.push_back(int'(longint'(v) - base));
      if (longint'(v) - base >= 2) reached++;
    end

    // Both records, head first
    q.env.apb.read(REG_EVQ_STATUS, status);
    gq_report::check(status == 2, $sformatf(
                     "%s offset %0d: EVQ_STATUS %0d after the pair", sw.name, r.offset, status));
    for (int i = 0; i < 2 && i < status; i++) begin
      p.read_record(rec[i]);
      q.env.apb.write(REG_EVQ_POP, 32'h1);
      q.env.ev_seen.push_back(rec[i]);
    end
    q.env.apb.read(REG_EVQ_STATUS, status);
    q.env.apb_lock.put(1);
    gq_report::check(status == 0, $sformatf(
                     "%s offset %0d: EVQ_STATUS %0d after the read-out", sw.name, r.offset, status
                     ));

    // Settle the second template in the model: its first beat comes before the first one's
    // slot is freed, so no slot is free for it
    if (sw.no_slot) begin
      gq_report::check(q.env.model.held_frame != null, "the second template reached the model");
      if (q.env.model.held_frame != null) q.env.model.settle_held(1, 0);
    end

    // What the ports show
    gq_report::check(p.tx_in_last.size() == lasts + 2, $sformatf(
                     "%s offset %0d: two templates on tx_in", sw.name, r.offset));
    if (p.tx_in_last.size() >= lasts + 2) begin
      r.a = p.tx_in_last[lasts];
      r.b = p.tx_in_last[lasts+1];
    end
    gq_report::check(r.b - r.a == r.offset && r.a == sent + 2, $sformatf(
                     "%s: last beats in cycles %0d and %0d for offset %0d, sent in %0d",
                     sw.name,
                     r.a,
                     r.b,
                     r.offset,
                     sent
                     ));
    gq_report::check(
        p.irq_rise.size() == rises + 1, $sformatf(
        "%s offset %0d: irq rose %0d times", sw.name, r.offset, p.irq_rise.size() - rises));
    if (p.irq_rise.size() > rises) r.first_record = p.irq_rise[rises] - RECORD_TO_IRQ;
    r.head_store = drop_record(rec[0], seq, 1'b1);
    gq_report::check((drop_record(rec[0], seq, 1'b1) && drop_record(rec[1], seq + 1, 1'b0
                     )) || (drop_record(rec[0], seq + 1, 1'b0) && drop_record(rec[1], seq, 1'b1)),
                     $sformatf(
                     "%s offset %0d: one store and one engine record: %s, %s",
                     sw.name,
                     r.offset,
                     rec_str(
                         rec[0]
                     ),
                     rec_str(
                         rec[1]
                     )
                     ));
    gq_report::check(r.added[$] == 2 && longint'(v) == q.env.model.counters[CNT_TEMPLATE_DROP],
                     $sformatf(
                     "%s offset %0d: the pair adds %0d to CNT_TEMPLATE_DROP, now %0d, model %0d",
                     sw.name,
                     r.offset,
                     r.added[$],
                     v,
                     q.env.model.counters[CNT_TEMPLATE_DROP]
                     ));
    gq_report::info($sformatf(
                    "%s offset %0d, tie to the %s: last beats %0d and %0d, first record in a + %0d (%s), %0d counter reads, count +%0d",
                    sw.name,
                    r.offset,
                    source_name(
                        !r.engine_wins
                    ),
                    r.a,
                    r.b,
                    r.first_record - r.a,
                    source_name(
                        r.head_store
                    ),
                    r.read_at.size(),
                    r.added[$]
                    ));
    seq += 2;
  endtask

  // Place both drops of one offset from the two runs, whose counter reads interleave
  function automatic void judge_offset(gq_drop_sweep sw, gq_pair_run runs[2]);
    int seen[int];
    int first_x = 0;
    int last_x = 1 << 30;
    int drops[$];
    bit ok = 1;
    int store_y;
    int engine_y;
    string note = "";
    string where = $sformatf("%s offset %0d", sw.name, runs[0].offset);
    foreach (runs[k]) begin
      if (runs[k].a < 0 || runs[k].read_at.size() == 0) return;
      if (int'(runs[k].read_at[0] - runs[k].a) > first_x)
        first_x = int'(runs[k].read_at[0] - runs[k].a);
      if (int'(runs[k].read_at[$] - runs[k].a) < last_x)
        last_x = int'(runs[k].read_at[$] - runs[k].a);
      foreach (runs[k].read_at[i]) seen[int'(runs[k].read_at[i]-runs[k].a)] = runs[k].added[i];
    end

    // A read in cycle a + x counts the increments up to a + x - 3
    for (int x = first_x; x <= last_x; x++) if (!seen.exists(x)) ok = 0;
    gq_report::check(
        ok && last_x > first_x, $sformatf(
        "%s: counter reads cover every cycle from a + %0d to a + %0d", where, first_x, last_x));
    if (!ok || last_x <= first_x) return;
    gq_report::check(seen[first_x] == 0 && seen[last_x] == 2, $sformatf(
                     "%s: counter adds %0d from a + %0d to a + %0d",
                     where,
                     seen[last_x] - seen[first_x],
                     first_x,
                     last_x
                     ));
    for (int x = first_x + 1; x <= last_x; x++) begin
      gq_report::check(seen[x] >= seen[x-1], $sformatf(
                       "%s: counter reads of the two runs agree at a + %0d", where, x));
      for (int n = seen[x-1]; n < seen[x]; n++) drops.push_back(x - int'(COUNTER_READ_LAT));
    end
    if (drops.size() != 2) begin
      gq_report::error($sformatf("%s: the counter shows %0d increments", where, drops.size()));
      return;
    end

    // The first record shows the earlier drop, and its source breaks a tie
    foreach (runs[k])
    gq_report::check(runs[k].first_record - runs[k].a == drops[0], $sformatf(
                     "%s, tie to the %s: first record in a + %0d, first increment in a + %0d",
                     where,
                     source_name(
                         !runs[k].engine_wins
                     ),
                     runs[k].first_record - runs[k].a,
                     drops[0]
                     ));
    if (drops[0] == drops[1]) begin
      gq_report::check(runs[0].head_store && !runs[1].head_store, $sformatf(
                       "%s: drops in one cycle, and the round robin puts the %s record first, then the %s record",
                       where,
                       source_name(
                           runs[0].head_store
                       ),
                       source_name(
                           runs[1].head_store
                       )
                       ));
      store_y  = drops[0];
      engine_y = drops[0];
    end else begin
      gq_report::check(runs[0].head_store == runs[1].head_store, $sformatf(
                       "%s: drops in a + %0d and a + %0d, and the earlier record is the same in both runs",
                       where,
                       drops[0],
                       drops[1]
                       ));
      store_y  = runs[0].head_store ? drops[0] : drops[1];
      engine_y = runs[0].head_store ? drops[1] : drops[0];
    end
    sw.store_lat.push_back(store_y);
    sw.engine_lat.push_back(engine_y - int'(runs[0].offset));
    if (store_y == engine_y) sw.met.push_back(runs[0].offset);
    else if (engine_y < store_y) sw.engine_first++;
    else sw.store_first++;
    if (store_y == engine_y)
      note = $sformatf(" in one cycle, counter read up by two from a + %0d to a + %0d",
                       drops[0] + int'(COUNTER_READ_LAT) - 1, drops[0] + int'(COUNTER_READ_LAT));
    else
      note = $sformatf(", counter read up by one in a + %0d and in a + %0d",
                       drops[0] + int'(COUNTER_READ_LAT), drops[1] + int'(COUNTER_READ_LAT));
    gq_report::info($sformatf(
                    "%s: store drop in a + %0d, engine drop in a + %0d%s", where, store_y, engine_y, note
                    ));
  endfunction

  function automatic bit all_equal(int values[$], int want);
    foreach (values[i]) if (values[i] != want) return 0;
    return values.size() > 0;
  endfunction

  // Every offset of the sweep with both tie rules, then the meeting
  task automatic drop_sweep(gq_frame_seq q, gq_drop_probe p, gq_drop_sweep sw,
                            ref int unsigned seq);
    int store_lat;
    int engine_lat;
    gq_report::info($sformatf("%s: second template %0d to %0d cycles after the first, %s", sw.name,
                              sw.lo, sw.hi, sw.width));
    for (int unsigned d = sw.lo; d <= sw.hi; d++) begin
      gq_pair_run runs[2];
      for (int k = 0; k < 2; k++) begin
        runs[k] = new();
        runs[k].offset = d;
        runs[k].engine_wins = k;
        prime_order(q, p, sw, runs[k].engine_wins, seq);
        q.env.wait_cycles(PAIR_SETTLE);
        drop_pair(q, p, sw, runs[k], seq);
        q.env.wait_cycles(PAIR_SETTLE);
      end
      judge_offset(sw, runs);
    end

    // One latency for each source over the whole sweep, lone drops included
    store_lat  = (sw.lone_store.size() > 0) ? sw.lone_store[0] : -1;
    engine_lat = (sw.lone_engine.size() > 0) ? sw.lone_engine[0] : -1;
    gq_report::check(all_equal(sw.lone_store, store_lat) && all_equal(sw.store_lat, store_lat),
                     $sformatf("%s: every store drop in a + %0d", sw.name, store_lat));
    gq_report::check(all_equal(sw.lone_engine, engine_lat) && all_equal(sw.engine_lat, engine_lat),
                     $sformatf("%s: every engine drop in b + %0d", sw.name, engine_lat));
    gq_report::check(store_lat - engine_lat == STORE_OUTCOME_LAT, $sformatf(
                     "%s: store drop %0d cycles after the engine would drop the same template, %0d expected",
                     sw.name,
                     store_lat - engine_lat,
                     STORE_OUTCOME_LAT
                     ));
    gq_report::info($sformatf(
                    "%s: store drop in a + %0d and engine drop in b + %0d throughout, so they meet at offset %0d; engine drop first at %0d offsets, one cycle at %0d, store drop first at %0d",
                    sw.name,
                    store_lat,
                    engine_lat,
                    store_lat - engine_lat,
                    sw.engine_first,
                    sw.met.size(),
                    sw.store_first
                    ));
    gq_report::check(sw.met.size() == 1 && sw.met[0] == store_lat - engine_lat, $sformatf(
                     "scenario reached: %s, both drops in one cycle at exactly one offset", sw.name
                     ));
    gq_report::check(sw.engine_first >= 2 && sw.store_first >= 2, $sformatf(
                     "scenario reached: %s, drops apart on both sides of the meeting", sw.name));
  endtask

  // Engine and store drops of CNT_TEMPLATE_DROP swept through one cycle
  task automatic t_count_double(gq_frame_seq q);
    localparam int unsigned HELD = TEMPLATE_SLOTS - 1;
    gq_drop_probe p = new(q.env);
    gq_drop_sweep aborted = new(
        "aborted", 0, 2, 20,
        "which holds every store outcome latency from 3 to 19 with offsets apart on both sides");
    gq_drop_sweep no_slot = new(
        "no free slot", 1, 2, 10,
        "every offset at which the second one starts no later than the first one's slot is freed");
    gq_stack_t l2 = '{ENCAP_L2, 0, 5};
    int unsigned seq = 1000;
    logic [31:0] v;
    q.bring_up(ROLE_MASTER, 0, 1, 255, 600000);
    q.env.drain_on = 0;
    while (q.env.drain_busy) q.env.wait_cycles(1);
    fork
      p.watch();
    join_none
    q.env.reg_write(REG_IRQ_EN, 32'(1) << ST_EVQ_NONEMPTY);
    q.env.wait_cycles(4);
    q.env.reg_read(REG_EVQ_STATUS, v);
    gq_report::check(v == 0 && q.env.port.irq === 1'b0, $sformatf(
                     "EVQ_STATUS %0d and irq low after bring-up", v));

    // Store full of Sync timestamps, every slot free
    fill_store(q, STORE_ENTRIES, 100);
    q.env.check_point("store full");
    drop_sweep(q, p, aborted, seq);
    q.env.check_point("aborted templates");

    // Complete fifteen Syncs, then hold fifteen slots with early templates
    for (int i = 0; i < HELD; i++)
      q.send_template(q.fup_for(q.spec(l2, MSG_SYNC, 16'(100 + i), OWN_PORT)),
                      "template completing a Sync");
    q.env.wait_quiet();
    for (int i = 0; i < HELD; i++)
      q.send_template(q.fup_for(q.spec(l2, MSG_SYNC, 16'(300 + i), OWN_PORT)),
                      "early template holding a slot");
    q.env.wait_quiet();
    q.env.check_point("fifteen slots held");
    gq_report::check(q.env.model.slots_used == HELD && q.env.model.store.size() == STORE_ENTRIES,
                     "the model holds fifteen slots and a full store");
    drop_sweep(q, p, no_slot, seq);
    q.env.check_point("templates without a free slot");

    // Each offset has two runs of one lone drop and one pair
    q.env.expect_min[CNT_TEMPLATE_DROP] = 6 * (aborted.hi - aborted.lo + no_slot.hi - no_slot.lo + 2);
    q.env.expect_min[CNT_SYNC_FOLLOW_UP] = HELD;
    q.env.finish();
  endtask

  // Store arbiter order and outcome cycles seen from the ports
  localparam int unsigned ARB_INGRESS = 0;
  localparam int unsigned ARB_EGRESS = 1;
  localparam int unsigned ARB_ENGINE = 2;
  localparam int unsigned ARB_REQUESTERS = 4;
  localparam int unsigned ARB_FIFO_DEPTH = 8;
  localparam int unsigned ISSUE_TO_OUTCOME = 7;
  localparam int unsigned RX_LAST_TO_REQUEST = D_RX + 1;
  localparam int unsigned TX_LAST_TO_REQUEST = CAPTURE_LAT + 1;
  localparam int unsigned ARB_WAIT_MAX = 400;
  localparam int unsigned BURST_READ_START = 6;
  localparam int unsigned BURST_READS_MAX = 80;
  localparam logic [11:0] A_CNT_SYNC_STORE_FULL = 12'(REG_COUNTER0 + 4 * CNT_SYNC_STORE_FULL);
  localparam logic [11:0] A_CNT_STORE_FULL_OTHER = 12'(REG_COUNTER0 + 4 * CNT_STORE_FULL_OTHER);

  function automatic string requester_name(int unsigned r);
    case (r)
      ARB_INGRESS: return "ingress";
      ARB_EGRESS: return "egress";
      ARB_ENGINE: return "engine";
      default: return "age-out";
    endcase
  endfunction

  // One request presented to the store: an insert from the ingress or the egress path, or a
  // Follow_Up template from the engine
  class gq_arb_request;
    int unsigned source;
    longint presented;
    logic [15:0] seq;
    longint issued = -1;

    function new(int unsigned source, longint presented, logic [15:0] seq);
      this.source = source;
      this.presented = presented;
      this.seq = seq;
    endfunction

    function gq_mclass_e mcls();
      return (source == ARB_INGRESS) ? CLS_DREQ_RX : CLS_SYNC_TX;
    endfunction

    // Outcome in a full store
    function gq_event_e kind();
      return (source == ARB_ENGINE) ? EV_TEMPLATE_DROP : EV_STORE_FULL;
    endfunction

    function longint outcome();
      return issued + ISSUE_TO_OUTCOME;
    endfunction

    function string name();
      case (source)
        ARB_INGRESS: return $sformatf("Delay_Req seq %0d", seq);
        ARB_EGRESS: return $sformatf("Sync seq %0d", seq);
        default: return $sformatf("Follow_Up template seq %0d", seq);
      endcase
    endfunction
  endclass

  // Round robin of the match store over the requests of one stimulus
  class gq_arb_model;
    int unsigned last;
    gq_arb_request requests[$];
    gq_arb_request order[$];
    int unsigned contested = 0;
    int unsigned not_ingress_first = 0;
    int unsigned not_egress_first = 0;
    int unsigned deepest = 0;
    int unsigned most_waiting = 0;
    int unsigned three_way = 0;
    bit bound_ok = 1;

    function new(int unsigned last);
      this.last = last;
    endfunction

    // The first waiting requester after the one issued last
    function int choose(bit waiting[ARB_REQUESTERS]);
      for (int k = 1; k <= ARB_REQUESTERS; k++) begin
        int unsigned r = (last + k) % ARB_REQUESTERS;
        if (waiting[r]) return r;
      end
      return -1;
    endfunction

    // At most one request per cycle and 7 + floor(n / 4) in any n cycles from one source
    function void check_bound(gq_arb_request fifo[$]);
      for (int i = 0; i < fifo.size(); i++)
      for (int j = i + 1; j < fifo.size(); j++) begin
        longint span = fifo[j].presented - fifo[i].presented + 1;
        if (span < 2 || longint'(j - i + 1) > 7 + span / 4) bound_ok = 0;
      end
    endfunction

    // Issue one request per cycle from the FIFOs, each from the cycle after it was presented
    function void run();
      gq_arb_request fifo[ARB_REQUESTERS][$];
      longint t = -1;
      int unsigned left = requests.size();
      foreach (requests[i]) begin
        fifo[requests[i].source].push_back(requests[i]);
        if (t < 0 || requests[i].presented < t) t = requests[i].presented;
      end
      check_bound(fifo[ARB_INGRESS]);
      check_bound(fifo[ARB_EGRESS]);
      t++;
      while (left > 0) begin
        bit waiting[ARB_REQUESTERS];
        int unsigned count = 0;
        int pick;
        foreach (fifo[s]) begin
          int unsigned held = 0;
          int unsigned ready = 0;
          waiting[s] = fifo[s].size() > 0 && fifo[s][0].presented < t;
          if (waiting[s]) count++;
          for (int k = 0; k < fifo[s].size(); k++) begin
            if (fifo[s][k].presented <= t) held++;
            if (fifo[s][k].presented < t) ready++;
          end
          if (s != ARB_ENGINE && held > deepest) deepest = held;
          if (ready > most_waiting) most_waiting = ready;
        end
        pick = choose(waiting);
        if (pick >= 0) begin
          gq_arb_request r = fifo[pick].pop_front();
          if (count >= 3) three_way++;
          if (count >= 2) begin
            contested++;
            if (pick != ARB_INGRESS) not_ingress_first++;
            if (pick != ARB_EGRESS) not_egress_first++;
          end
          r.issued = t;
          order.push_back(r);
          last = pick;
          left--;
        end
        t++;
      end
    endfunction

    function string show(longint base);
      string letters = "IET";
      string s = "";
      foreach (order[i])
      s = {s, $sformatf(" %s%0d@%0d", letters.substr(order[i].source, order[i].source),
                        order[i].seq, order[i].issued - base)};
      return s;
    endfunction
  endclass

  // Last beats on rx_in, besides the tx_in, tx_out and irq cycles of the other probes
  class gq_arb_probe extends gq_drop_probe;
    longint rx_in_last[$];

    function new(gq_frame_env env);
      super.new(env);
    endfunction

    task automatic watch_rx();
      forever begin
        @(negedge env.port.clk);
        if (env.rx_in.tvalid && env.rx_in.tready && env.rx_in.tlast)
          rx_in_last.push_back(env.cycle);
      end
    endtask

    // Wait until a queue of last beats holds `count` cycles
    task automatic wait_lasts(bit rx, int unsigned count, string where);
      int unsigned waited = 0;
      while ((rx ? rx_in_last.size() : tx_last.size()) < count && waited < ARB_WAIT_MAX) begin
        @(negedge env.port.clk);
        waited++;
      end
      gq_report::check((rx ? rx_in_last.size() : tx_last.size()) >= count, $sformatf(
                       "%s: %0d last beats on %s", where, count, rx ? "rx_in" : "tx_out"));
    endtask
  endclass

  // Stimulus of the arbiter test and what it reached
  class gq_arb_run;
    gq_frame_seq q;
    gq_arb_probe p;
    gq_stack_t l2 = '{ENCAP_L2, 0, 5};
    gq_frame_spec fill_in[$];
    gq_frame_spec fill_out[$];
    gq_frame_spec winner = null;
    bit winner_in = 0;
    int unsigned lones = 0;
    int unsigned seq_in = 300;
    int unsigned seq_out = 400;
    int unsigned met[ARB_REQUESTERS];
    int unsigned lost[ARB_REQUESTERS];
    int unsigned contested = 0;
    int unsigned not_ingress_first = 0;
    int unsigned not_egress_first = 0;
    int unsigned deepest = 0;
    int unsigned most_waiting = 0;
    int unsigned three_way = 0;
    int engine_latency[$];
    int unsigned status_reads = 0;
    int unsigned read_parity[2];
    int unsigned deferred = 0;

    function new(gq_frame_seq q, gq_arb_probe p);
      this.q = q;
      this.p = p;
      foreach (met[r]) met[r] = 0;
      foreach (lost[r]) lost[r] = 0;
      read_parity = '{0, 0};
    endfunction

    function gq_frame_spec dreq(int unsigned seq);
      return q.spec(l2, MSG_DELAY_REQ, 16'(seq), PEER_PORT);
    endfunction

    function gq_frame_spec sync(int unsigned seq);
      return q.spec(l2, MSG_SYNC, 16'(seq), OWN_PORT);
    endfunction

    // A two-beat frame after `gap` idle cycles
    function gq_frame build(gq_frame_spec s, int unsigned gap, string name);
      gq_frame f = q.frame(s, name);
      f.gap = '{gap, 0};
      gq_report::check(f.beats() == 2, $sformatf("%s has %0d beats", name, f.beats()));
      return f;
    endfunction

    // Queue frames on both paths at one falling edge, so both drivers start at the next edge
    task automatic send_both(gq_frame rx[$], gq_frame tx[$], output longint sent);
      p.wait_cycle(q.env.cycle + 1);
      sent = q.env.cycle;
      foreach (rx[i]) q.send_rx(rx[i]);
      foreach (tx[i]) q.send_tx(tx[i]);
    endtask

    function gq_frame template(gq_frame_spec sync, int unsigned gap);
      gq_frame f = q.frame(q.fup_for(sync), "Follow_Up template");
      f.tmpl = 1;
      f.gap  = '{gap, 0};
      gq_report::check(f.beats() == 2, $sformatf("Follow_Up template has %0d beats", f.beats()));
      return f;
    endfunction

    function bit record_is(logic [255:0] rec, gq_event_e kind, gq_arb_request r);
      return rec[255:252] == 4'(kind) && rec[251:250] == 2'(r.mcls()) && rec[228:213] == r.seq;
    endfunction

    // Read and pop every record, which must number `count`, with EVQ_STATUS before and after
    task automatic take_records(int unsigned count, string where, ref logic [255:0] recs[$]);
      logic [31:0] status;
      logic [31:0] after;
      q.env.apb_lock.get(1);
      @(q.env.apb_vif.cb);
      q.env.apb.read(REG_EVQ_STATUS, status);
      for (int i = 0; i < status[6:0]; i++) begin
        logic [255:0] rec;
        p.read_record(rec);
        q.env.apb.write(REG_EVQ_POP, 32'h1);
        recs.push_back(rec);
        q.env.ev_seen.push_back(rec);
      end
      q.env.apb.read(REG_EVQ_STATUS, after);
      q.env.apb_lock.put(1);
      gq_report::check(status == count && after == 0, $sformatf(
                       "%s: EVQ_STATUS %0d, %0d expected, then %0d after the read-out",
                       where,
                       status,
                       count,
                       after
                       ));
    endtask

    // A register read that starts at a rising edge, also when called at a falling one
    task automatic read_at_edge(logic [11:0] addr, output logic [31:0] data);
      q.env.apb_lock.get(1);
      @(q.env.apb_vif.cb);
      q.env.apb.read(addr, data);
      q.env.apb_lock.put(1);
    endtask

    // Put one queue of last beats into the model as requests
    function void add_requests(gq_arb_model m, bit rx, int unsigned base, gq_frame_spec specs[$]);
      foreach (specs[k]) begin
        longint last = rx ? p.rx_in_last[base+k] : p.tx_last[base+k];
        gq_arb_request r = new(
            rx ? ARB_INGRESS : ARB_EGRESS,
            last + (rx ? RX_LAST_TO_REQUEST : TX_LAST_TO_REQUEST),
            specs[k].seq
        );
        m.requests.push_back(r);
      end
    endfunction

    function void note(gq_arb_model m);
      contested += m.contested;
      not_ingress_first += m.not_ingress_first;
      not_egress_first += m.not_egress_first;
      if (m.deepest > deepest) deepest = m.deepest;
      if (m.most_waiting > most_waiting) most_waiting = m.most_waiting;
      three_way += m.three_way;
      gq_report::check(m.bound_ok && m.deepest <= ARB_FIFO_DEPTH,
                       "stimulus within the request bound of the store");
    endfunction

    // Fill the store to one free entry with entries of both sources
    task automatic fill(int unsigned from_in, int unsigned from_out);
      for (int i = 0; i < from_in; i++) begin
        gq_frame_spec s = dreq(200 + i);
        fill_in.push_back(s);
        q.send_rx(build(s, 4, "Delay_Req filling the store"));
      end
      for (int i = 0; i < from_out; i++) begin
        gq_frame_spec s = sync(100 + i);
        fill_out.push_back(s);
        q.send_tx(build(s, 4, "Sync filling the store"));
      end
      q.env.wait_quiet();
      q.env.check_point("store filled");
      gq_report::check(q.env.model.store.size() == from_in + from_out, $sformatf(
                       "the model holds %0d entries", q.env.model.store.size()));
    endtask

    // A lone duplicate insert, which leaves its source as the requester issued last
    task automatic lone(int unsigned source, string where);
      bit rx = source == ARB_INGRESS;
      gq_frame_spec s = rx ? fill_in[lones%fill_in.size()] : fill_out[lones%fill_out.size()];
      gq_frame f[$];
      gq_frame none[$];
      gq_frame_spec specs[$];
      gq_arb_model m = new(ARB_ENGINE);
      int unsigned rises = p.irq_rise.size();
      int unsigned base = rx ? p.rx_in_last.size() : p.tx_last.size();
      logic [255:0] recs[$];
      longint sent;
      longint rise;
      lones++;
      f.push_back(build(s, 0, "lone duplicate"));
      specs.push_back(s);
      if (rx) send_both(f, none, sent);
      else send_both(none, f, sent);
      p.wait_lasts(rx, base + 1, where);
      if ((rx ? p.rx_in_last.size() : p.tx_last.size()) <= base) return;
      add_requests(m, rx, base, specs);
      m.run();
      p.wait_irq(rises, ARB_WAIT_MAX, rise);
      gq_report::check(rise == m.order[0].outcome() + RECORD_TO_IRQ, $sformatf(
                       "%s: lone %s duplicate presented in cycle %0d, irq in %0d, expected %0d",
                       where,
                       requester_name(
                           source
                       ),
                       m.order[0].presented,
                       rise,
                       m.order[0].outcome() + RECORD_TO_IRQ
                       ));
      q.env.wait_cycles(4);
      take_records(1, where, recs);
      gq_report::check(recs.size() == 1 && record_is(recs[0], EV_DUPLICATE, m.order[0]),
                       $sformatf("%s: lone %s gives a duplicate record for its key", where,
                                 m.order[0].name()));
    endtask

    // A lone template for a key that the full store lacks, which leaves the engine as the
    // requester issued last and gives the cycles from its last beat on tx_in to its request
    task automatic lone_template(string where, output int latency);
      gq_frame_spec s = sync(seq_out++);
      gq_frame f[$];
      gq_frame none[$];
      gq_arb_request r;
      int unsigned rises = p.irq_rise.size();
      int unsigned base = p.tx_in_last.size();
      logic [255:0] recs[$];
      longint sent;
      longint rise;
      latency = -1;
      f.push_back(template(s, 0));
      send_both(none, f, sent);
      p.wait_irq(rises, ARB_WAIT_MAX, rise);
      gq_report::check(rise >= 0 && p.tx_in_last.size() > base, $sformatf(
                       "%s: lone template dropped by the full store", where));
      if (rise < 0 || p.tx_in_last.size() <= base) return;
      latency = int'(rise - RECORD_TO_IRQ - ISSUE_TO_OUTCOME - 1 - p.tx_in_last[base]);
      engine_latency.push_back(latency);
      r = new(ARB_ENGINE, p.tx_in_last[base] + latency, s.seq);
      r.issued = r.presented + 1;
      q.env.wait_cycles(4);
      take_records(1, where, recs);
      gq_report::check(recs.size() == 1 && record_is(recs[0], EV_TEMPLATE_DROP, r), $sformatf(
                       "%s: lone template gives a template drop for its key", where));
      gq_report::info($sformatf(
                      "%s: lone template, last beat on tx_in in %0d, store drop in %0d, so the engine presents it %0d cycles after the last beat",
                      where,
                      p.tx_in_last[base] - sent,
                      r.outcome() - sent,
                      latency
                      ));
    endtask

    // The port model runs requests at the edge that opens their presentation cycle, the egress
    // one first, so hand it an egress insert that the round robin issues after an ingress one
    task automatic defer_egress(logic [15:0] seq, longint tx_last, longint ingress_presented);
      gq_tx_action held = null;
      p.wait_cycle(tx_last + 1);
      foreach (q.env.tx_actions[i]) begin
        gq_pm_t pm = parse_frame(q.env.tx_actions[i].x.data);
        if (held == null && pm.msg_type == MSG_SYNC && pm.seq == seq) begin
          held = q.env.tx_actions[i];
          q.env.tx_actions.delete(i);
        end
      end
      gq_report::check(held != null, $sformatf("egress insert of Sync seq %0d held back", seq));
      if (held == null) return;
      p.wait_cycle(ingress_presented);
      gq_report::check(q.env.model.rx_requests.size() == 0, "ingress insert taken by the model");
      q.env.model.tx_out_frame(held.x, held.err, held.tod, held.lane, held.pcs, held.last_cycle);
      deferred++;
    endtask

    // Free the entry that the last pair gave away, with its template
    task automatic free_winner();
      if (winner == null) return;
      if (winner_in) q.send_template(q.dresp_for(winner), "Delay_Resp template freeing an entry");
      else q.send_template(q.fup_for(winner), "Follow_Up template freeing an entry");
      q.env.wait_quiet();
      winner = null;
      gq_report::check(q.env.model.store.size() == STORE_ENTRIES - 1, $sformatf(
                       "one entry free before the next pair, model holds %0d",
                       q.env.model.store.size()
                       ));
    endtask

    // An ingress and an egress insert for the last free entry, the egress one `offset`
    // cycles after the ingress one, with `lead` the requester issued last
    task automatic pair(int unsigned lead, int offset);
      gq_frame_spec si = dreq(seq_in++);
      gq_frame_spec so = sync(seq_out++);
      int unsigned gap_out = 2;
      int unsigned gap_in = int'(gap_out + D_TX + TX_LAST_TO_REQUEST - RX_LAST_TO_REQUEST) - offset;
      gq_frame fi[$];
      gq_frame fo[$];
      gq_frame_spec specs_in[$];
      gq_frame_spec specs_out[$];
      gq_arb_model m = new(lead);
      gq_arb_request first;
      gq_arb_request second;
      gq_arb_request ingress;
      gq_arb_request egress;
      string where = $sformatf("pair after the %s, offset %0d", requester_name(lead), offset);
      int unsigned rises;
      int unsigned base_rx;
      int unsigned base_tx;
      logic [31:0] full_sync[2];
      logic [31:0] full_other[2];
      logic [255:0] recs[$];
      longint sent;
      longint rise;

      // Free an entry, then set the round robin with a lone request. The template that frees
      // the entry is the engine's lone request, and a lone ingress one goes ahead of it, so that
      // an engine issue that leaves the round robin alone is seen.
      if (lead == ARB_ENGINE) lone(ARB_INGRESS, where);
      free_winner();
      if (lead != ARB_ENGINE) lone(lead, where);
      read_at_edge(A_CNT_SYNC_STORE_FULL, full_sync[0]);
      read_at_edge(A_CNT_STORE_FULL_OTHER, full_other[0]);

      // Send both inserts so that they are presented `offset` cycles apart
      rises = p.irq_rise.size();
      base_rx = p.rx_in_last.size();
      base_tx = p.tx_last.size();
      fi.push_back(build(si, gap_in, "Delay_Req of a pair"));
      fo.push_back(build(so, gap_out, "Sync of a pair"));
      specs_in.push_back(si);
      specs_out.push_back(so);
      send_both(fi, fo, sent);
      p.wait_lasts(1, base_rx + 1, where);
      p.wait_lasts(0, base_tx + 1, where);
      if (p.rx_in_last.size() <= base_rx || p.tx_last.size() <= base_tx) return;
      add_requests(m, 1, base_rx, specs_in);
      add_requests(m, 0, base_tx, specs_out);
      ingress = m.requests[0];
      egress = m.requests[1];
      m.run();
      note(m);
      first = m.order[0];
      second = m.order[1];
      gq_report::info($sformatf(
                      "%s: presented ingress in %0d, egress in %0d, issue order%s",
                      where,
                      ingress.presented - sent,
                      egress.presented - sent,
                      m.show(
                          sent
                      )
                      ));
      if (first.source == ARB_INGRESS && egress.presented <= ingress.presented)
        defer_egress(so.seq, p.tx_last[base_tx], ingress.presented);
      gq_report::check(!(first.source == ARB_EGRESS && ingress.presented < egress.presented),
                       $sformatf("%s: the port model can follow the issue order", where));

      // The second one finds the store full
      p.wait_irq(rises, ARB_WAIT_MAX, rise);
      gq_report::check(rise == second.outcome() + RECORD_TO_IRQ, $sformatf(
                       "%s: store full of the %s in cycle %0d, irq in %0d, expected %0d",
                       where,
                       requester_name(
                           second.source
                       ),
                       second.outcome() - sent,
                       rise - sent,
                       second.outcome() + RECORD_TO_IRQ - sent
                       ));
      p.wait_cycle(second.outcome() + 12);
      take_records(1, where, recs);
      gq_report::check(recs.size() == 1 && record_is(recs[0], EV_STORE_FULL, second), $sformatf(
                       "%s: the one record is the store full of %s: %s",
                       where,
                       second.name(),
                       recs.size() ? rec_str(
                           recs[0]
                       ) : "none"
                       ));
      read_at_edge(A_CNT_SYNC_STORE_FULL, full_sync[1]);
      read_at_edge(A_CNT_STORE_FULL_OTHER, full_other[1]);
      gq_report::check(full_sync[1] - full_sync[0] == ((second.source == ARB_EGRESS) ? 1 : 0) &&
                       full_other[1] - full_other[0] == ((second.source == ARB_INGRESS) ? 1 : 0),
                       $sformatf(
                       "%s: CNT_SYNC_STORE_FULL +%0d and CNT_STORE_FULL_OTHER +%0d for the %s",
                       where,
                       full_sync[1] - full_sync[0],
                       full_other[1] - full_other[0],
                       requester_name(
                           second.source
                       )
                       ));
      if (ingress.presented == egress.presented) met[lead]++;
      lost[second.source]++;
      winner = (first.source == ARB_INGRESS) ? si : so;
      winner_in = first.source == ARB_INGRESS;
      q.env.wait_quiet();
      q.env.check_point(where);
    endtask

    // Space templates and Syncs on tx_in so that a template reaches the store in the cycle of an
    // earlier Sync's insert, and shift the ingress frames onto the parity of those cycles. The
    // frames start with a Sync whose last beat is two cycles after the send.
    function void align(int latency, ref int unsigned gaps_in[$], ref int unsigned gaps_out[$],
                        input bit tmpl[$]);
      int lag = int'(D_TX + TX_LAST_TO_REQUEST) - latency;
      int unsigned to_tmpl = 0;
      int unsigned to_sync = 0;
      bit found = 0;
      for (int unsigned gs = 0; gs < 4 && !found; gs++)
      for (int unsigned gt = 0; gt < 4 && !found; gt++) begin
        int period = int'(4 + gt + gs);
        if ((((lag - 2 - int'(gt)) % period) + period) % period == 0) begin
          to_tmpl = gt;
          to_sync = gs;
          found = 1;
        end
      end
      gq_report::check(found, $sformatf("spacing found for an engine latency of %0d", latency));
      for (int k = 1; k < gaps_out.size(); k++) gaps_out[k] = tmpl[k] ? to_tmpl : to_sync;
      if (((int'(RX_LAST_TO_REQUEST + 2 + gaps_in[0]) - int'(gaps_out[0] + 4 + to_tmpl) -
            latency) % 2) != 0)
        gaps_in[0]++;
    endfunction

    // Requests queued from both paths, and from the engine where `tmpl` marks a tx_in frame as a
    // template, into a full store, so every one gives a record. EVQ_STATUS is read every other
    // cycle, starting on the cycle parity `phase`.
    task automatic burst(string name, int unsigned lead, int unsigned gaps_in[$],
                         int unsigned gaps_out[$], bit tmpl[$], int unsigned phase);
      gq_frame fi[$];
      gq_frame fo[$];
      gq_frame_spec specs_in[$];
      gq_frame_spec specs_out[$];
      gq_arb_model m = new(lead);
      string where = $sformatf("%s burst after the %s, reads on parity %0d", name, requester_name(
                               lead), phase);
      int unsigned total = gaps_in.size() + gaps_out.size();
      int unsigned templates = 0;
      int unsigned rises;
      int unsigned base_rx;
      int unsigned base_tx;
      int unsigned base_tx_in;
      int unsigned complete = 0;
      int unsigned first_read;
      int unsigned last_read;
      int latency = 0;
      logic [31:0] full_sync[2];
      logic [31:0] full_other[2];
      logic [31:0] drops[2];
      logic [31:0] v;
      logic [255:0] recs[$];
      longint sent;
      longint rise;
      bit order_ok = 1;

      // Set the round robin, then queue the frames
      foreach (tmpl[k]) if (tmpl[k]) templates++;
      if (templates > 0 || lead == ARB_ENGINE) lone_template(where, latency);
      if (lead != ARB_ENGINE) lone(lead, where);
      if (templates > 0) align(latency, gaps_in, gaps_out, tmpl);
      read_at_edge(A_CNT_SYNC_STORE_FULL, full_sync[0]);
      read_at_edge(A_CNT_STORE_FULL_OTHER, full_other[0]);
      read_at_edge(A_CNT_TEMPLATE_DROP, drops[0]);
      foreach (gaps_in[k]) begin
        gq_frame_spec s = dreq(seq_in++);
        specs_in.push_back(s);
        fi.push_back(build(s, gaps_in[k], "Delay_Req of a burst"));
      end
      foreach (gaps_out[k]) begin
        gq_frame_spec s = sync(seq_out++);
        specs_out.push_back(s);
        if (k < tmpl.size() && tmpl[k]) fo.push_back(template(s, gaps_out[k]));
        else fo.push_back(build(s, gaps_out[k], "Sync of a burst"));
      end
      rises = p.irq_rise.size();
      base_rx = p.rx_in_last.size();
      base_tx = p.tx_last.size();
      base_tx_in = p.tx_in_last.size();
      first_read = p.reads.size();
      q.env.apb_lock.get(1);
      send_both(fi, fo, sent);

      // Read EVQ_STATUS until it has shown every record twice
      for (int k = 0; k < BURST_READS_MAX && complete < 2; k++) begin
        p.access_at(sent + BURST_READ_START + 2 * k + phase, 1'b0, REG_EVQ_STATUS, 0, v);
        if (v == total) complete++;
      end
      last_read = p.reads.size();
      q.env.apb_lock.put(1);
      gq_report::check(complete == 2, $sformatf("%s: EVQ_STATUS reached %0d", where, total));
      q.env.wait_cycles(8);
      take_records(total, where, recs);

      // Predict the issue order from the cycles of the last beats: inserts from rx_in and tx_out,
      // templates from tx_in with the latency of the lone template
      p.wait_lasts(1, base_rx + gaps_in.size(), where);
      p.wait_lasts(0, base_tx + gaps_out.size() - templates, where);
      if (p.rx_in_last.size() < base_rx + gaps_in.size() ||
          p.tx_last.size() < base_tx + gaps_out.size() - templates ||
          p.tx_in_last.size() < base_tx_in + gaps_out.size())
        return;
      add_requests(m, 1, base_rx, specs_in);
      foreach (specs_out[k]) begin
        gq_arb_request r;
        if (k < tmpl.size() && tmpl[k]) begin
          r = new(ARB_ENGINE, p.tx_in_last[base_tx_in+k] + latency, specs_out[k].seq);
        end else begin
          r = new(ARB_EGRESS, p.tx_last[base_tx] + TX_LAST_TO_REQUEST, specs_out[k].seq);
          base_tx++;
        end
        m.requests.push_back(r);
      end
      m.run();
      note(m);
      gq_report::info($sformatf(
                      "%s: %0d issues, %0d contested, %0d by three, issue order (request@cycle after the send)%s",
                      where,
                      m.order.size(),
                      m.contested,
                      m.three_way,
                      m.show(
                          sent
                      )
                      ));

      // Records in issue order, each for its own key
      foreach (m.order[k]) begin
        if (k >= recs.size() || !record_is(recs[k], m.order[k].kind(), m.order[k])) begin
          order_ok = 0;
          gq_report::error($sformatf(
                           "%s: record %0d is %s, model: %s of %s issued in cycle %0d",
                           where,
                           k,
                           (k < recs.size()) ? rec_str(
                               recs[k]
                           ) : "missing",
                           m.order[k].kind().name(),
                           m.order[k].name(),
                           m.order[k].issued - sent
                           ));
        end
      end
      gq_report::check(order_ok, $sformatf("%s: %0d records in the issue order of the model", where,
                                           total));

      // First record on irq, then every EVQ_STATUS read against the outcome cycles
      p.wait_irq(rises, 1, rise);
      gq_report::check(rise == m.order[0].outcome() + RECORD_TO_IRQ, $sformatf(
                       "%s: first outcome in %0d, irq in %0d, expected %0d",
                       where,
                       m.order[0].outcome() - sent,
                       rise - sent,
                       m.order[0].outcome() + RECORD_TO_IRQ - sent
                       ));
      for (int i = first_read; i < last_read; i++) begin
        gq_apb_read_t r = p.reads[i];
        int unsigned want = 0;
        foreach (m.order[k]) if (m.order[k].outcome() + RECORD_TO_IRQ <= r.cycle) want++;
        gq_report::check(r.data == want, $sformatf(
                         "%s: EVQ_STATUS in cycle %0d reads %0d, model %0d", where, r.cycle - sent,
                         r.data, want));
        status_reads++;
        read_parity[(r.cycle^m.order[0].outcome())&1]++;
      end

      // Counters of the three outcomes
      read_at_edge(A_CNT_SYNC_STORE_FULL, full_sync[1]);
      read_at_edge(A_CNT_STORE_FULL_OTHER, full_other[1]);
      read_at_edge(A_CNT_TEMPLATE_DROP, drops[1]);
      gq_report::check(full_sync[1] - full_sync[0] == gaps_out.size() - templates &&
                       full_other[1] - full_other[0] == gaps_in.size() &&
                       drops[1] - drops[0] == templates, $sformatf(
                       "%s: CNT_SYNC_STORE_FULL +%0d, CNT_STORE_FULL_OTHER +%0d, CNT_TEMPLATE_DROP +%0d",
                       where,
                       full_sync[1] - full_sync[0],
                       full_other[1] - full_other[0],
                       drops[1] - drops[0]
                       ));
      q.env.wait_quiet();
      q.env.check_point(where);
    endtask
  endclass

  // Round robin of the store between the ingress and the egress path, from the ports
  task automatic t_arb_order(gq_frame_seq q);
    localparam int unsigned FILL_IN = 31;
    localparam int unsigned FILL_OUT = 32;
    localparam int unsigned MEET_FRAMES = 8;
    localparam int unsigned MIXED_FRAMES = 10;
    gq_arb_probe p = new(q.env);
    gq_arb_run a = new(q, p);
    int offsets[5] = '{0, 1, -1, 2, -2};
    int unsigned meet_gap = 2 + D_TX + TX_LAST_TO_REQUEST - RX_LAST_TO_REQUEST;
    int unsigned gaps_in[$];
    int unsigned gaps_out[$];
    bit no_templates[$];
    bit tmpl[$];
    logic [31:0] v;

    // Master with hardware Follow_Up and age-out off, so only the sent requests are issued
    q.bring_up(ROLE_MASTER, 0, 1, 0, 600000);
    q.env.drain_on = 0;
    while (q.env.drain_busy) q.env.wait_cycles(1);
    fork
      p.run();
      p.watch();
      p.watch_rx();
    join_none
    q.env.reg_write(REG_IRQ_EN, 32'(1) << ST_EVQ_NONEMPTY);
    q.env.wait_cycles(4);
    q.env.reg_read(REG_EVQ_STATUS, v);
    gq_report::check(v == 0 && q.env.port.irq === 1'b0, $sformatf(
                     "EVQ_STATUS %0d and irq low after bring-up", v));
    a.fill(FILL_IN, FILL_OUT);

    // Pairs for the last free entry after each requester, presented together and apart
    foreach (offsets[i])
    for (int unsigned lead = ARB_INGRESS; lead <= ARB_ENGINE; lead++) a.pair(lead, offsets[i]);
    gq_report::check(q.env.model.store.size() == STORE_ENTRIES, "store full after the pairs");

    // Bursts meeting every other cycle, after each path
    for (int unsigned lead = ARB_INGRESS; lead <= ARB_EGRESS; lead++) begin
      gaps_in  = '{meet_gap};
      gaps_out = '{2};
      for (int k = 1; k < MEET_FRAMES; k++) begin
        gaps_in.push_back(0);
        gaps_out.push_back(0);
      end
      for (int unsigned phase = 0; phase < 2; phase++)
      a.burst("meeting", lead, gaps_in, gaps_out, no_templates, phase);
    end

    // Bursts with drawn spacing
    for (int n = 0; n < 3; n++) begin
      int unsigned lead = urange(ARB_INGRESS, ARB_EGRESS);
      gaps_in  = '{urange(meet_gap - 2, meet_gap + 2)};
      gaps_out = '{2};

      // Draw one spacing for both paths and stretch one side now and then, so the two
      // streams keep meeting and pass each other
      for (int k = urange(6, 10); k > 1; k--) begin
        int unsigned gap = urange(0, 2);
        int unsigned stretch = urange(0, 5);
        gaps_in.push_back(gap + ((stretch == 0) ? 1 : 0));
        gaps_out.push_back(gap + ((stretch == 1) ? 1 : 0));
      end
      for (int unsigned phase = 0; phase < 2; phase++)
      a.burst("drawn", lead, gaps_in, gaps_out, no_templates, phase);
    end

    // Bursts with a template after every Sync, so that the engine takes part and the ingress
    // FIFO backs up
    for (int n = 0; n < 2; n++) begin
      int unsigned lead = (n == 0) ? ARB_ENGINE : urange(ARB_INGRESS, ARB_EGRESS);
      gaps_in  = '{urange(4, 10)};
      gaps_out = '{2};
      tmpl = '{0};
      for (int k = 1; k < MIXED_FRAMES; k++) begin
        gaps_in.push_back(0);
        gaps_out.push_back(0);
        tmpl.push_back(k % 2);
      end
      for (int unsigned phase = 0; phase < 2; phase++)
      a.burst("mixed", lead, gaps_in, gaps_out, tmpl, phase);
    end

    // What the test reached
    gq_report::info($sformatf(
                    "pairs met after ingress %0d, egress %0d, engine %0d; store full for ingress %0d, egress %0d; %0d egress inserts handed to the model after the ingress one",
                    a.met[ARB_INGRESS],
                    a.met[ARB_EGRESS],
                    a.met[ARB_ENGINE],
                    a.lost[ARB_INGRESS],
                    a.lost[ARB_EGRESS],
                    a.deferred
                    ));
    gq_report::info($sformatf(
                    "%0d contested issues, %0d among three, %0d not to the ingress and %0d not to the egress path, at most %0d requests in the ingress or egress FIFO, at most %0d waiting to issue in one FIFO, engine latency %p, %0d EVQ_STATUS reads (%0d and %0d on the two cycle parities)",
                    a.contested,
                    a.three_way,
                    a.not_ingress_first,
                    a.not_egress_first,
                    a.deepest,
                    a.most_waiting,
                    a.engine_latency,
                    a.status_reads,
                    a.read_parity[0],
                    a.read_parity[1]
                    ));
    gq_report::check(a.met[ARB_INGRESS] == 1 && a.met[ARB_EGRESS] == 1 && a.met[ARB_ENGINE] == 1,
                     "scenario reached: one pair presented in one cycle after each requester");
    gq_report::check(a.lost[ARB_INGRESS] >= 3 && a.lost[ARB_EGRESS] >= 3,
                     "scenario reached: each path loses the last entry");
    gq_report::check(a.not_ingress_first >= 8 && a.not_egress_first >= 8,
                     "scenario reached: contested issues that neither fixed priority gives");
    gq_report::check(a.engine_latency.size() >= 4 &&
                     all_equal(a.engine_latency, a.engine_latency[0]),
                     "every lone template presented at one latency after its last beat on tx_in");
    gq_report::check(a.three_way >= 4 && a.most_waiting >= 2,
                     "scenario reached: three requesters at once, two waiting in one FIFO");
    gq_report::check(a.read_parity[0] >= 20 && a.read_parity[1] >= 20,
                     "scenario reached: EVQ_STATUS read on both cycle parities of the outcomes");
    q.env.expect_min[CNT_SYNC_STORE_FULL] = 20;
    q.env.expect_min[CNT_STORE_FULL_OTHER] = 20;
    q.env.expect_min[CNT_SYNC_DUPLICATE] = 5;
    q.env.expect_min[CNT_DUPLICATE_OTHER] = 5;
    q.env.expect_min[CNT_SYNC_FOLLOW_UP] = 3;
    q.env.expect_min[CNT_DELAY_RESP_SENT] = 3;
    q.env.expect_min[CNT_TEMPLATE_DROP] = 20;
    q.env.finish();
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
    gq_report::info($sformatf("register test %s, seed %0d", test, seed));
    env.start();
    env.watchdog(200000);
    case (test)
      "frm_evq_order": t_evq_order(q);
      "frm_evq_full": t_evq_full(q);
      "frm_event_fields": t_event_fields(q);
      "frm_count_double": t_count_double(q);
      "frm_arb_order": t_arb_order(q);
      default: begin
        gq_report::error({"unknown test ", test});
        gq_report::finish(test);
      end
    endcase
  endtask

endpackage
