// Test plan cover points

`timescale 1ns / 1ps

// Port, frame path and time counter cover points of one instance
module gq_cover_top
  import gq_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      rx_in_tvalid,
    input logic      rx_in_tready,
    input logic      rx_in_tlast,
    input logic      rx_out_tvalid,
    input logic      rx_out_tready,
    input logic      rx_out_tlast,
    input logic      tx_in_tvalid,
    input logic      tx_in_tready,
    input logic      tx_in_tlast,
    input logic      tx_out_tvalid,
    input logic      tx_out_tready,
    input logic      tx_out_tlast,
    input logic      rx_parse_valid,
    input gq_class_t rx_parse_cls,
    input logic      tx_parse_valid,
    input gq_class_t tx_parse_cls,
    input logic      corr_valid,
    input logic      corr_en,
    input logic      corr_sat_pos,
    input logic      corr_sat_neg,
    input logic      rx_cut,
    input logic      tpl_first,
    input logic      tpl_slot_free,
    input logic      word_send,
    input logic      word_new_epoch,
    input logic      word_load,
    input logic      step_operand_wrap,
    input logic      step_counter_wrap,
    input logic      first_word,
    input logic      drive_word,
    input logic      tbus_in_valid,
    input logic      tod_valid,
    input logic      slew_active,
    input logic      pps_in_count,
    input logic      pps_out
);

  // Track frames on every stream, so that a reset or a gap can be placed inside one
  logic rx_in_open = 1'b0;
  logic rx_out_open = 1'b0;
  logic tx_in_open = 1'b0;
  logic tx_out_open = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_in_open  <= 1'b0;
      rx_out_open <= 1'b0;
      tx_in_open  <= 1'b0;
      tx_out_open <= 1'b0;
    end else begin
      if (rx_in_tvalid && rx_in_tready) rx_in_open <= !rx_in_tlast;
      if (rx_out_tvalid && rx_out_tready) rx_out_open <= !rx_out_tlast;
      if (tx_in_tvalid && tx_in_tready) tx_in_open <= !tx_in_tlast;
      if (tx_out_tvalid && tx_out_tready) tx_out_open <= !tx_out_tlast;
    end
  end

  // Delay a step word of the master counter to the stages of its nanosecond adds
  logic step_word;
  logic step_word_d1 = 1'b0;
  logic step_word_d2 = 1'b0;

  assign step_word = word_send && word_new_epoch && !word_load;

  always_ff @(posedge clk) begin
    step_word_d1 <= step_word;
    step_word_d2 <= step_word_d1;
  end

  // Header stacks and message types, sampled at each parse result of a good PTP frame
  covergroup rx_stack_cg with function sample (gq_class_t cls);
    encap: coverpoint cls.encap {
      bins l2 = {ENCAP_L2}; bins udp4 = {ENCAP_UDP4}; bins udp6 = {ENCAP_UDP6};
    }
    vlans: coverpoint cls.vlans {
      bins untagged = {2'd0}; bins single = {2'd1}; bins double = {2'd2};
    }
    msg: coverpoint cls.msg_type {
      bins sync = {MSG_SYNC};
      bins delay_req = {MSG_DELAY_REQ};
      bins follow_up = {MSG_FOLLOW_UP};
      bins delay_resp = {MSG_DELAY_RESP};
      bins other = {MSG_PDELAY_REQ, MSG_PDELAY_RESP, MSG_PDELAY_RESP_FUP, MSG_ANNOUNCE,
                    MSG_SIGNALING, MSG_MANAGEMENT};
    }
    stack_x_msg: cross encap, vlans, msg;
  endgroup

  covergroup tx_stack_cg with function sample (gq_class_t cls);
    encap: coverpoint cls.encap {
      bins l2 = {ENCAP_L2}; bins udp4 = {ENCAP_UDP4}; bins udp6 = {ENCAP_UDP6};
    }
    vlans: coverpoint cls.vlans {
      bins untagged = {2'd0}; bins single = {2'd1}; bins double = {2'd2};
    }
    msg: coverpoint cls.msg_type {
      bins sync = {MSG_SYNC};
      bins delay_req = {MSG_DELAY_REQ};
      bins follow_up = {MSG_FOLLOW_UP};
      bins delay_resp = {MSG_DELAY_RESP};
      bins other = {MSG_PDELAY_REQ, MSG_PDELAY_RESP, MSG_PDELAY_RESP_FUP, MSG_ANNOUNCE,
                    MSG_SIGNALING, MSG_MANAGEMENT};
    }
    stack_x_msg: cross encap, vlans, msg;
  endgroup

  rx_stack_cg rx_stack = new();
  tx_stack_cg tx_stack = new();

  always_ff @(posedge clk) begin
    if (rst_n && rx_parse_valid && rx_parse_cls.ptp && !rx_parse_cls.malformed) begin
      rx_stack.sample(rx_parse_cls);
    end
    if (rst_n && tx_parse_valid && tx_parse_cls.ptp && !tx_parse_cls.malformed) begin
      tx_stack.sample(tx_parse_cls);
    end
  end

  // Rewrite
  c_corr_sat_pos :
  cover property (@(posedge clk) rst_n && corr_valid && corr_en && corr_sat_pos);
  c_corr_sat_neg :
  cover property (@(posedge clk) rst_n && corr_valid && corr_en && corr_sat_neg);

  // Streams
  c_rx_overflow_cut :
  cover property (@(posedge clk) rst_n && rx_cut);
  c_tx_in_gap :
  cover property (@(posedge clk) rst_n && tx_in_open && !tx_in_tvalid);
  c_reset_rx_in_frame :
  cover property (@(posedge clk) !rst_n && rx_in_open);
  c_reset_rx_out_frame :
  cover property (@(posedge clk) !rst_n && rx_out_open);
  c_reset_tx_in_frame :
  cover property (@(posedge clk) !rst_n && tx_in_open);
  c_reset_tx_out_frame :
  cover property (@(posedge clk) !rst_n && tx_out_open);

  // Template buffer
  c_template_buffer_full :
  cover property (@(posedge clk) rst_n && tpl_first && !tpl_slot_free);

  // Time counter
  c_step_ns_rollover :
  cover property (@(posedge clk)
      rst_n && ((step_word_d1 && step_operand_wrap) || (step_word_d2 && step_counter_wrap)));
  c_handover :
  cover property (@(posedge clk) rst_n && first_word && drive_word);
  c_flywheel :
  cover property (@(posedge clk) rst_n && tod_valid && !tbus_in_valid);
  c_slew :
  cover property (@(posedge clk) rst_n && slew_active);
  c_pps_in :
  cover property (@(posedge clk) rst_n && pps_in_count);
  c_pps_out :
  cover property (@(posedge clk) rst_n && !pps_out ##1 pps_out);

endmodule

// Match store cover points
module gq_cover_match
  import gq_pkg::*;
  import gq_match_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input gq_role_e                     role,
    input logic     [STORE_ENTRIES-1:0] valid_q,
    input gq_key_t                      key_q    [STORE_ENTRIES],
    input gq_mcmd_t                     cmd_d,
    input gq_mout_e                     outcome_d,
    input logic     [STORE_ENTRIES-1:0] aged_q,
    input gq_mout_e                     outcome_e,
    input gq_key_t                      key_e
);

  localparam int unsigned AGED_KEYS = 8;

  // Remember the keys of the last timestamps that aged out
  gq_key_t aged_key[AGED_KEYS];
  logic [AGED_KEYS-1:0] aged_valid = '0;
  logic [$clog2(AGED_KEYS)-1:0] aged_next = '0;
  logic late_template;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aged_valid <= '0;
    end else if (outcome_e == OUT_AGE_TS) begin
      aged_key[aged_next]   <= key_e;
      aged_valid[aged_next] <= 1'b1;
      aged_next             <= aged_next + 1'b1;
    end
  end

  always_comb begin
    late_template = 1'b0;
    for (int k = 0; k < AGED_KEYS; k++) begin
      if (aged_valid[k] && aged_key[k] == cmd_d.req.key) late_template = 1'b1;
    end
  end

  // Match sequenceId 0 after 65535 of its class matched, or while 65535 still waits
  logic [15:0] matched_seq[4];
  logic [3:0] matched_valid = '0;
  logic match_e;
  logic wrap_waiting;
  logic seq_wrap;

  assign match_e = (outcome_e == OUT_FILL_TS) || (outcome_e == OUT_FILL_TPL) || (outcome_e == OUT_MEAS);

  always_comb begin
    wrap_waiting = 1'b0;
    for (int e = 0; e < STORE_ENTRIES; e++) begin
      if (valid_q[e] && key_q[e].mcls == key_e.mcls && key_q[e].seq_id == 16'hFFFF) begin
        wrap_waiting = 1'b1;
      end
    end
  end

  assign seq_wrap = match_e && (key_e.seq_id == 16'd0) && (wrap_waiting
      || (matched_valid[key_e.mcls] && matched_seq[key_e.mcls] == 16'hFFFF));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      matched_valid <= '0;
    end else if (match_e) begin
      matched_seq[key_e.mcls]   <= key_e.seq_id;
      matched_valid[key_e.mcls] <= 1'b1;
    end
  end

  // Role of the previous cycle
  gq_role_e role_q = ROLE_DISABLED;

  always_ff @(posedge clk) role_q <= role;

  logic template_alloc;
  logic aged;

  assign template_alloc = cmd_d.valid && !cmd_d.internal && (cmd_d.req.op == OP_TEMPLATE)
      && (outcome_d == OUT_ALLOC);
  assign aged = cmd_d.valid && cmd_d.internal && aged_q[cmd_d.index];

  c_seq_wrap_matched :
  cover property (@(posedge clk) rst_n && seq_wrap);
  c_early_template :
  cover property (@(posedge clk) rst_n && template_alloc);
  c_late_template :
  cover property (@(posedge clk) rst_n && template_alloc && late_template);
  c_duplicate_timestamp :
  cover property (@(posedge clk) rst_n && outcome_d == OUT_DUP_TS);
  c_duplicate_template :
  cover property (@(posedge clk) rst_n && outcome_d == OUT_DUP_TPL);
  c_age_out_timestamp :
  cover property (@(posedge clk) rst_n && aged && outcome_d == OUT_AGE_TS);
  c_age_out_template :
  cover property (@(posedge clk) rst_n && aged && outcome_d == OUT_AGE_TPL);
  c_store_full_timestamp :
  cover property (@(posedge clk) rst_n && outcome_d == OUT_FULL_TS);
  c_store_full_template :
  cover property (@(posedge clk) rst_n && outcome_d == OUT_FULL_TPL);
  c_role_change_with_entries :
  cover property (@(posedge clk) rst_n && (role != role_q) && (valid_q != '0));

endmodule

// Event queue cover points
module gq_cover_evq (
    input logic clk,
    input logic rst_n,
    input logic full,
    input logic queue_drop
);

  c_event_queue_full :
  cover property (@(posedge clk) rst_n && full);
  c_event_queue_drop :
  cover property (@(posedge clk) rst_n && queue_drop);

endmodule

// Servo cover points
module gq_cover_servo (
    input logic clk,
    input logic rst_n,
    input logic step,
    input logic outlier
);

  c_servo_step :
  cover property (@(posedge clk) rst_n && step);
  c_servo_outlier :
  cover property (@(posedge clk) rst_n && outlier);

endmodule

bind gq_ptp_top gq_cover_top u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .rx_in_tvalid(rx_in_tvalid),
    .rx_in_tready(rx_in_tready),
    .rx_in_tlast(rx_in_tlast),
    .rx_out_tvalid(rx_out_tvalid),
    .rx_out_tready(rx_out_tready),
    .rx_out_tlast(rx_out_tlast),
    .tx_in_tvalid(tx_in_tvalid),
    .tx_in_tready(tx_in_tready),
    .tx_in_tlast(tx_in_tlast),
    .tx_out_tvalid(tx_out_tvalid),
    .tx_out_tready(tx_out_tready),
    .tx_out_tlast(tx_out_tlast),
    .rx_parse_valid(u_rx.parse_valid),
    .rx_parse_cls(u_rx.parse.cls),
    .tx_parse_valid(u_tx.parse_valid),
    .tx_parse_cls(u_tx.parse.cls),
    .corr_valid(u_tx.u_rewrite.s2_valid),
    .corr_en(u_tx.u_rewrite.s2_keep.corr_en),
    .corr_sat_pos(u_tx.u_rewrite.s2_sat_pos),
    .corr_sat_neg(u_tx.u_rewrite.s2_sat_neg),
    .rx_cut(u_rx.cut),
    .tpl_first(u_fup.tpl_first),
    .tpl_slot_free(u_fup.alloc_ok_q),
    .word_send(u_tod.u_master.c_info.send),
    .word_new_epoch(u_tod.u_master.c_info.new_epoch),
    .word_load(u_tod.u_master.c_load),
    .step_operand_wrap(u_tod.u_master.u_step.ns_wrap),
    .step_counter_wrap(u_tod.u_master.u_counter.ns_wrap),
    .first_word(u_tod.u_master.first_q),
    .drive_word(u_tod.u_master.drive_word),
    .tbus_in_valid(tbus_in_valid),
    .tod_valid(tod_valid),
    .slew_active(tod_status.slew_active),
    .pps_in_count(tod_evt.count[CNT_PPS_IN]),
    .pps_out(pps_out)
);

bind gq_match gq_cover_match u_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .role     (cfg.cfg.role),
    .valid_q  (valid_q),
    .key_q    (key_q),
    .cmd_d    (cmd_d),
    .outcome_d(outcome_d),
    .aged_q   (aged_q),
    .outcome_e(outcome_e),
    .key_e    (key_out_e)
);

bind gq_regs_evq gq_cover_evq u_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .full      (full),
    .queue_drop(queue_drop)
);

bind gq_servo gq_cover_servo u_cover (
    .clk    (clk),
    .rst_n  (rst_n),
    .step   (evt.count[CNT_SERVO_STEP]),
    .outlier(evt.count[CNT_SERVO_OUTLIER])
);
