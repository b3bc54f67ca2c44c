// Release tests of the single-port harness

package gq_top_tests;
  import gq_pkg::*;
  import gq_tb_pkg::*;
  import gq_frame_pkg::*;
  import gq_port_model_pkg::*;
  import gq_frame_env_pkg::*;
  import gq_frame_tests::*;

  // Tests of this package, dispatched by the harness
  function automatic bit has(string test);
    return test inside {"frm_reset_state", "frm_merge_alternate", "frm_reset_short"};
  endfunction

  // Reset in mid-traffic while the store, the template buffer and the event queue hold state
  task automatic t_reset_state(gq_frame_seq q);
    localparam int unsigned OPEN_SYNCS = 12;
    localparam int unsigned HELD_TEMPLATES = 8;
    localparam int unsigned OPEN_DREQS = 6;
    localparam int unsigned TS_REPORTS = 5;
    gq_frame_spec syncs[$];
    gq_frame_spec dreqs[$];
    gq_frame f;
    logic [31:0] rdata;
    logic [31:0] value;
    logic err;
    int unsigned records;
    q.bring_up(ROLE_MASTER, 0, 1, 200, 1000);

    // Keep the records in the queue from here on
    q.env.drain_on = 0;
    while (q.env.drain_busy) q.env.wait_cycles(1);

    // Open Syncs, Delay_Reqs and early templates, a duplicate and transmit timestamps
    for (int i = 0; i < OPEN_SYNCS; i++) begin
      gq_frame_spec s = q.spec(q.stacks[(i*5)%q.stacks.size()], MSG_SYNC, 16'(100 + i), OWN_PORT);
      syncs.push_back(s);
      q.send_tx(q.frame(s, "Sync left open before the reset"));
    end
    for (int i = 0; i < OPEN_DREQS; i++) begin
      gq_frame_spec d = q.spec(
          q.stacks[(i*7+2)%q.stacks.size()], MSG_DELAY_REQ, 16'(200 + i), PEER_PORT
      );
      dreqs.push_back(d);
      q.send_rx(q.frame(d, "Delay_Req left open before the reset"));
    end
    for (int i = 0; i < HELD_TEMPLATES; i++)
      q.send_template(q.fup_for(q.spec(q.stacks[i], MSG_SYNC, 16'(300 + i), OWN_PORT)),
                      "early template holding a slot over the reset");
    q.send_tx(q.frame(syncs[0], "duplicate Sync before the reset"));
    for (int i = 0; i < TS_REPORTS; i++) begin
      f = q.non_ptp(80, "frame with a timestamp report");
      f.ts_req = 1;
      q.send_tx(f);
    end
    q.env.wait_quiet();

    // The state that the reset must clear is in place
    q.env.reg_read(REG_EVQ_STATUS, rdata);
    records = q.env.model.events.size();
    gq_report::info($sformatf(
                    "before the reset: %0d store entries, %0d template slots, %0d records (model %0d)",
                    q.env.model.store.size(),
                    q.env.model.slots_used,
                    rdata[6:0],
                    records
                    ));
    gq_report::check(rdata[6:0] == records && records >= TS_REPORTS + 1, $sformatf(
                     "EVQ_STATUS %0d before the reset, model %0d", rdata[6:0], records));
    gq_report::check(
        q.env.model.store.size() == OPEN_SYNCS + OPEN_DREQS + HELD_TEMPLATES &&
                     q.env.model.slots_used == HELD_TEMPLATES,
        $sformatf(
        "model holds %0d entries and %0d slots before the reset",
        q.env.model.store.size(),
        q.env.model.slots_used
        ));

    // Reset with long frames in flight on both paths and a Sync waiting behind them
    q.send_rx(q.non_ptp(1200, "rx frame cut by the reset"));
    q.send_tx(q.non_ptp(1200, "tx frame cut by the reset"));
    q.send_tx(q.frame(syncs[1], "Sync waiting through the reset"));
    q.env.wait_cycles(18);
    q.env.reset_dut(5);

    // Read the queue state in the first cycle after the reset
    q.env.apb.access(1'b0, REG_EVQ_STATUS, 32'd0, 4'h0, rdata, err);
    gq_report::check(
        !err && rdata == 32'd0, $sformatf(
        "EVQ_STATUS in the first cycle after the reset reads %08x, pslverr %0d", rdata, err));
    q.env.reg_read(REG_EVQ_DATA0, rdata);
    gq_report::check(rdata == 32'd0, $sformatf("EVQ_DATA0 after the reset reads %08x", rdata));
    q.env.reg_read(12'(REG_COUNTER0 + 4 * CNT_TX_SYNC), value);
    gq_report::check(value == 32'd0, $sformatf("CNT_TX_SYNC after the reset reads %0d", value));
    q.env.reg_read(REG_STATUS, rdata);
    gq_report::check(rdata == 32'd0, $sformatf("STATUS after the reset reads %08x", rdata));

    // Configure again as a slave without valid time and pass the resync and first-frame marks
    q.env.wait_cycles(100);
    q.env.drain_on = 1;
    q.env.set_port_identity(OWN_PORT, PARENT_PORT, DOMAIN);
    q.env.set_age(12, 400);
    q.env.set_ctrl(ROLE_SLAVE, 1, 0, 0);
    q.prime();
    q.env.check_point("after the reset");

    // Frames captured before the time is valid again issue no request, so their answers are orphans
    begin
      gq_frame_spec sync = q.spec(q.stacks[20], MSG_SYNC, 16'd500, PARENT_PORT);
      gq_frame_spec fup = q.spec(q.stacks[20], MSG_FOLLOW_UP, 16'd500, PARENT_PORT);
      gq_frame_spec dreq = q.spec(q.stacks[27], MSG_DELAY_REQ, 16'd501, OWN_PORT);
      gq_frame_spec dresp = q.dresp_for(dreq);
      dresp.src_port = PARENT_PORT;
      q.send_rx(q.frame(sync, "Sync without valid time after the reset"));
      q.send_tx(q.frame(dreq, "Delay_Req without valid time after the reset"));
      q.env.wait_quiet();
      q.env.set_time(48'h0000_5F10_0000, 30'd999_999_500, 32'h0);
      q.send_rx(q.frame(fup, "Follow_Up of a Sync without valid time"));
      q.send_rx(q.frame(dresp, "Delay_Resp of a Delay_Req without valid time"));
      q.env.wait_quiet();
      q.env.check_point("requests without valid time");
    end
    q.env.set_ctrl(ROLE_MASTER, 0, 1);

    // Every slot is free: sixteen templates for keys from before the reset all wait as early
    // templates, and a seventeenth finds no slot
    for (int i = 0; i < TEMPLATE_SLOTS; i++) begin
      gq_frame_spec s = (i < OPEN_SYNCS) ? syncs[i] : q.spec(
          q.stacks[i], MSG_SYNC, 16'(300 + i - OPEN_SYNCS), OWN_PORT
      );
      q.send_template(q.fup_for(s, 64'(i)), "template for a key from before the reset");
    end
    q.wait_tx_idle();
    q.env.wait_cycles(60);
    q.send_template(q.dresp_for(dreqs[0]), "template with every slot held");
    q.wait_tx_idle();
    q.env.wait_cycles(60);
    q.env.check_point("sixteen slots after the reset");

    // The Syncs complete their templates, the old Delay_Reqs find nothing to answer
    for (int i = 0; i < OPEN_SYNCS; i++) q.send_tx(q.frame(syncs[i], "Sync sent again"));
    q.env.wait_quiet();
    for (int i = 0; i < OPEN_DREQS; i++) q.send_template(q.dresp_for(dreqs[i]), "late Delay_Resp");
    q.env.expect_min[CNT_SYNC_FOLLOW_UP] = OPEN_SYNCS;
    q.env.expect_min[CNT_ORPHAN] = 2;
    q.env.expect_min[CNT_TEMPLATE_DROP] = 1;
    q.env.expect_min[CNT_ORPHAN_TEMPLATE] = HELD_TEMPLATES;
    q.env.finish(1);
  endtask

  // Frames on rx_in that a short reset cuts
  typedef enum {
    CUT_LONG,
    CUT_ONE_BEAT,
    CUT_FULL_BUFFER
  } gq_cut_e;

  function automatic string cut_name(gq_cut_e kind);
    case (kind)
      CUT_LONG: return "frame of 10 beats";
      CUT_ONE_BEAT: return "one-beat frame";
      default: return "frame meeting a full rx buffer";
    endcase
  endfunction

  // One reset of `cycles` cycles from `delay` cycles after the start beat of a frame on rx_in
  task automatic short_reset_round(gq_frame_seq q, gq_cut_e kind, int unsigned delay,
                                   int unsigned cycles);
    string what = $sformatf(
        "%s, reset of %0d cycles from %0d cycles after its start", cut_name(kind), cycles, delay
    );
    gq_frame cut;
    int unsigned rx_out_before;
    int unsigned tx_out_before;
    gq_report::info({"round: ", what});

    // Keep the APB idle through the reset
    q.env.drain_on = 0;
    while (q.env.drain_busy) q.env.wait_cycles(1);

    // Fill the rx buffer behind a stalled rx_out, so that the start beat is discarded as it
    // leaves the delay line
    if (kind == CUT_FULL_BUFFER) begin
      q.env.rx_ready_pct = 0;
      repeat (3) q.send_rx(q.non_ptp(700, "frame filling the rx buffer"));
      q.wait_rx_idle();
      while (q.env.model.rxb.pending.size() != 0) q.env.wait_cycles(1);
      gq_report::check(q.env.model.rxb.buffer.size() == RX_BUF_BEATS, $sformatf(
                       "rx buffer holds %0d beats before the reset", q.env.model.rxb.buffer.size()
                       ));
    end

    // Reset after the start beat, with frames in flight and queued behind on both paths
    if (kind == CUT_ONE_BEAT) begin
      gq_frame_spec one = q.spec(q.stacks[0], MSG_SYNC, 16'd0, OWN_PORT);
      one.non_ptp = 1;
      one.encap = ENCAP_NONE;
      one.ethertype = 16'h88B5;
      one.pad_to = 0;
      one.truncate_to = KEEP_W;
      cut = q.frame(one, "one-beat rx frame cut by the reset");
      gq_report::check(cut.beats() == 1, "the cut frame is one beat");
    end else begin
      cut = q.non_ptp(320, "rx frame cut by the reset");
    end
    rx_out_before = q.env.rx_frames_out;
    q.env.arm_start_reset(delay, cycles);
    q.send_rx(cut);
    q.send_rx(q.non_ptp(100, "rx frame behind the cut one"));
    q.send_tx(q.non_ptp(320, "tx frame in flight at the reset"));
    q.send_tx(q.non_ptp(100, "tx frame behind it"));
    @(q.env.reset_released);
    q.env.rx_ready_pct = 100;
    q.env.wait_cycles(2);
    gq_report::check(q.env.reset_end_cycle == q.env.start_reset_beat + delay + cycles, $sformatf(
                     "start beat in cycle %0d, rst_n high again from cycle %0d",
                     q.env.start_reset_beat,
                     q.env.reset_end_cycle
                     ));
    gq_report::check(q.env.rx_frames_out == rx_out_before, $sformatf(
                     "no rx frame left rx_out between the start beat and the reset (%0d)",
                     q.env.rx_frames_out - rx_out_before
                     ));

    // Pass the next frames, first without valid time and then with it
    rx_out_before = q.env.rx_frames_out;
    tx_out_before = q.env.tx_frames_out;
    q.send_rx(q.non_ptp(100, "rx frame after the reset"));
    q.send_tx(q.non_ptp(100, "tx frame after the reset"));
    q.env.wait_quiet();
    q.env.set_ctrl(ROLE_MASTER, 0, 1);
    q.env.set_time(48'h0000_5F00_4321, 30'd999_999_000, $urandom);
    q.send_rx(q.non_ptp(100, "rx frame with valid time after the reset"));
    q.send_tx(q.non_ptp(100, "tx frame with valid time after the reset"));
    q.env.wait_quiet();
    q.env.check_point(what);
    gq_report::check(
        q.env.rx_frames_out >= rx_out_before + 2 && q.env.tx_frames_out >= tx_out_before + 2,
        $sformatf(
        "frames after the reset left rx_out (%0d) and tx_out (%0d)",
        q.env.rx_frames_out - rx_out_before,
        q.env.tx_frames_out - tx_out_before
        ));
  endtask

  // Resets of one to four cycles from one to D_RX cycles after a start beat on rx_in, each
  // with a long frame, a one-beat frame and a frame that meets a full rx buffer
  task automatic t_reset_short(gq_frame_seq q);
    localparam int unsigned LONGEST = 4;
    int unsigned power_up_edges;
    q.bring_up(ROLE_MASTER, 0, 1);

    // Check the power-up reset that the test list asks for
    if ($value$plusargs("POWER_UP_RESET=%d", power_up_edges))
      gq_report::check(q.env.reset_end_cycle == longint'(power_up_edges) + 1, $sformatf(
                       "rst_n was low for the first %0d clock edges, %0d asked for",
                       q.env.reset_end_cycle - 1,
                       power_up_edges
                       ));
    q.env.check_point("after power-up");

    // Sweep the reset offset and length for each kind of cut frame
    for (int kind = CUT_LONG; kind <= CUT_FULL_BUFFER; kind++) begin
      for (int unsigned delay = 1; delay <= D_RX; delay++) begin
        for (int unsigned cycles = 1; cycles <= LONGEST; cycles++) begin
          short_reset_round(q, gq_cut_e'(kind), delay, cycles);
        end
      end
    end
    q.env.finish(1);
  endtask

  // Filled frames and tx_in frames that both wait at a boundary alternate
  task automatic t_merge_alternate(gq_frame_seq q);
    localparam int unsigned FILLS = 6;
    localparam int unsigned PLAIN = 40;
    gq_frame_spec dreqs[FILLS];
    string order = "";
    bit filled_seen[$];
    longint accepted_at[$];
    bit watching = 1;
    longint release_at;
    int unsigned runs_checked = 0;
    q.bring_up(ROLE_MASTER, 0, 1, 200, 1000);

    // Delay_Resp templates wait in the store for their Delay_Reqs
    foreach (dreqs[i]) begin
      dreqs[i] = q.spec(q.stacks[(i*6+1)%q.stacks.size()], MSG_DELAY_REQ, 16'(40 + i), PEER_PORT);
      q.send_template(q.dresp_for(dreqs[i], 64'(i)), "Delay_Resp template");
    end
    q.wait_tx_idle();
    q.env.wait_quiet();

    // Record the kind of every frame that leaves tx_out, and when each tx_in frame was accepted
    fork
      begin
        bit out_open = 0;
        bit in_open = 0;
        gq_bytes_t b;
        while (watching) begin
          @(q.env.port.cb);
          if (q.env.tx_in.cb.tvalid && q.env.tx_in.cb.tready) begin
            if (!in_open) accepted_at.push_back(q.env.cycle);
            in_open = !q.env.tx_in.cb.tlast;
          end
          if (q.env.tx_out.cb.tvalid && q.env.tx_out.cb.tready) begin
            if (!out_open) b.delete();
            append_beat(b, q.env.tx_out.cb.tdata, q.env.tx_out.cb.tkeep);
            out_open = !q.env.tx_out.cb.tlast;
            if (!out_open) begin
              gq_pm_t p = parse_frame(b);
              filled_seen.push_back(p.ptp && p.msg_type == MSG_DELAY_RESP);
            end
          end
        end
      end
    join_none

    // A backlog of tx_in frames, then every job queues behind a stalled tx_out
    for (int i = 0; i < PLAIN; i++) q.send_tx(q.non_ptp(urange(70, 120), "tx_in frame"));
    q.env.wait_cycles(30);
    q.env.tx_stall_from = q.env.cycle + 2;
    q.env.tx_stall_to = q.env.cycle + 500;
    release_at = q.env.tx_stall_to + 1;
    q.env.wait_cycles(20);
    foreach (dreqs[i]) q.send_rx(q.frame(dreqs[i], "Delay_Req completing a template"));
    q.env.wait_quiet();
    watching = 0;
    q.env.wait_cycles(2);

    // From the first filled frame on, tx_in still had frames waiting, so the kinds alternate
    begin
      int first = -1;
      int last = -1;
      int plain_after_release = 0;
      foreach (filled_seen[i]) begin
        order = {order, filled_seen[i] ? "F" : "t"};
        if (filled_seen[i]) begin
          if (first < 0) first = i;
          last = i;
        end
      end
      gq_report::info($sformatf("tx_out order: %s", order));
      gq_report::check(first >= 0 && last >= first, "filled frames left tx_out");
      // tx_in frames keep their order, so the k-th one out is the k-th one accepted
      for (int i = 0; i < first; i++)
      if (i < accepted_at.size() && accepted_at[i] >= release_at) plain_after_release++;
      gq_report::check(plain_after_release <= 1, $sformatf(
                       "%0d tx_in frames left after the release ahead of the first filled frame",
                       plain_after_release
                       ));
      for (int i = first; i <= last; i++) begin
        gq_report::check(filled_seen[i] == ((i - first) % 2 == 0), $sformatf(
                         "frame %0d of tx_out is %0s, frames alternate from the first filled one",
                         i,
                         filled_seen[i] ? "filled" : "from tx_in"
                         ));
        runs_checked++;
      end
      gq_report::check((last - first) / 2 + 1 == FILLS && last + 1 < filled_seen.size(), $sformatf(
                       "%0d filled frames between tx_in frames", (last - first) / 2 + 1));
    end
    q.env.expect_min[CNT_DELAY_RESP_SENT] = FILLS;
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
      "frm_reset_state": t_reset_state(q);
      "frm_merge_alternate": t_merge_alternate(q);
      "frm_reset_short": t_reset_short(q);
      default: begin
        gq_report::error({"unknown test ", test});
        gq_report::finish(test);
      end
    endcase
  endtask

endpackage
