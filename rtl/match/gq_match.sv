// Match store

module gq_match
  import gq_pkg::*;
  import gq_match_pkg::*;
#(
    parameter  int unsigned ENTRIES    = STORE_ENTRIES,
    parameter  int unsigned DATA_WORDS = ENTRIES,
    localparam int unsigned INDEX_W    = $clog2(ENTRIES),
    localparam int unsigned DATA_AW    = $clog2(DATA_WORDS)
) (
    input logic            clk,
    input logic            rst_n,
          gq_cfg_if.unit   cfg,
          gq_mreq_if.store rx_req,
          gq_mreq_if.store tx_req,
          gq_mreq_if.store fup_req,
          gq_job_if.store  job,
          gq_meas_if.store meas,
          gq_evt_if.src    evt
);

  if ((ENTRIES < 2) || (ENTRIES > STORE_ENTRIES)) begin : g_size_check
    $error("ENTRIES must lie between 2 and STORE_ENTRIES");
  end

  // A store with fewer entries can keep its entry RAMs at the full depth, so
  // that they map to the same macros as in the full store
  if ((DATA_WORDS < ENTRIES) || (DATA_WORDS > STORE_ENTRIES)) begin : g_words_check
    $error("DATA_WORDS must lie between ENTRIES and STORE_ENTRIES");
  end

  // The package helpers take STORE_ENTRIES bits, so pad a smaller store with
  // entries that are never free
  function automatic logic [ENTRIES-1:0] first_entry(logic [ENTRIES-1:0] bits);
    return ENTRIES'(first64(STORE_ENTRIES'(bits)));
  endfunction

  function automatic logic [INDEX_W-1:0] lowest_entry(logic [ENTRIES-1:0] bits);
    return INDEX_W'(lowest64(STORE_ENTRIES'(bits)));
  endfunction

  function automatic logic [INDEX_W-1:0] encode_entry(logic [ENTRIES-1:0] onehot);
    return INDEX_W'(encode64(STORE_ENTRIES'(onehot)));
  endfunction

  // Payload of an ingress or egress request
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic gq_mload_t request_load(gq_mreq_t req);
    gq_mload_t load;
    load.epoch      = req.epoch;
    load.time_field = (req.op == OP_LOOKUP) ? TS_W'(req.body_ts) : req.ts;
    load.corr       = req.corr;
    return load;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  gq_missue_t                  cmd_b;
  gq_mcmd_t                    cmd_c;
  gq_mcmd_t                    cmd_d;
  gq_mpay_t                    pay_e;
  logic       [REQUESTERS-2:0] fifo_push;
  logic       [REQUESTERS-2:0] fifo_full;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [           4:0] fifo_count      [REQUESTERS-1];
  gq_mreq_t                    fup_other;
  gq_key_t                     key_q           [     ENTRIES];
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        age_pick_valid;
  logic                        age_grant;
  logic       [   INDEX_W-1:0] age_pick_index;
  logic       [     GEN_W-1:0] age_pick_gen;
  logic       [     GEN_W-1:0] gen_q           [     ENTRIES];
  logic       [   ENTRIES-1:0] aged_q;
  gq_mclass_e                  entry_class     [     ENTRIES];
  logic       [   ENTRIES-1:0] hit_c;
  logic       [           2:0] same_ahead_c;
  logic       [   ENTRIES-1:0] hit_pre_c;
  logic       [   ENTRIES-1:0] hit_pre_d;
  logic                        any_hit_pre_d;
  logic                        hit_tpl_pre_d;
  logic       [   INDEX_W-1:0] hit_index_pre_d;
  logic                        same_ahead_d;
  logic       [   INDEX_W-1:0] entry_d;
  logic       [PAYLOAD_AW-1:0] rx_load_addr;
  logic       [PAYLOAD_AW-1:0] tx_load_addr;
  gq_mload_t                   rx_load_e;
  gq_mload_t                   tx_load_e;
  logic                        load_tx_e;
  logic                        ts_valid_e;
  logic       [           3:0] slot_e;

  // Entry state
  logic       [   ENTRIES-1:0] valid_q;
  logic       [   ENTRIES-1:0] tpl_q;
  logic       [   ENTRIES-1:0] alloc_e_q;
  logic       [   ENTRIES-1:0] alloc_f_q;
  logic       [   ENTRIES-1:0] write_e_q;
  logic       [   ENTRIES-1:0] write_f_q;

  // Decision stage
  logic       [   ENTRIES-1:0] hit_vec;
  logic                        any_hit;
  logic       [   INDEX_W-1:0] hit_index;
  logic                        hit_tpl;
  logic                        ahead_alloc;
  logic                        ahead_free;
  logic                        new_hit;
  logic                        killed;
  logic                        any_free;
  logic       [   ENTRIES-1:0] free_onehot;
  logic       [   ENTRIES-1:0] index_onehot;
  logic                        same_owner;
  logic                        flushable;
  logic                        aged;
  logic                        target_ok;
  gq_role_e                    role_q;
  logic                        role_change;
  logic       [           3:0] role_change_q;
  logic                        role_moved;
  logic       [   INDEX_W-1:0] target_index;
  gq_mout_e                    outcome_d;
  logic       [   ENTRIES-1:0] alloc_now;
  logic       [   ENTRIES-1:0] free_now;
  logic       [   ENTRIES-1:0] write_now;

  // Data RAM and forwarding
  gq_mout_e                    outcome_e;
  logic                        tpl_e;
  logic       [   INDEX_W-1:0] index_e;
  gq_key_t                     key_e;
  gq_key_t                     key_copy_e;
  gq_key_t                     key_out_e;
  logic                        ram_wr_en;
  gq_mdata_t                   ram_wr_word;
  gq_mdata_t                   ram_rd_data;
  logic                        forward_q;
  gq_mdata_t                   forward_word_q;
  gq_mdata_t                   stored_e;

  // Outputs
  logic                        job_valid;
  gq_job_t                     job_data;
  logic                        meas_valid;
  gq_meas_t                    meas_data;
  logic                        evt_valid;
  gq_event_t                   evt_rec;
  logic       [     CNT_N-1:0] evt_count;

  // Source FIFOs and arbiter
  gq_match_arb u_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .rx_valid    (rx_req.valid),
      .rx_req      (rx_req.req),
      .tx_valid    (tx_req.valid),
      .tx_req      (tx_req.req),
      .fup_valid   (fup_req.valid),
      .fup_key     (fup_req.req.key),
      .fup_slot    (fup_req.req.slot),
      .age_valid   (age_pick_valid),
      .age_index   (ENTRY_W'(age_pick_index)),
      .age_gen     (age_pick_gen),
      .age_grant   (age_grant),
      .cmd_b       (cmd_b),
      .fifo_push   (fifo_push),
      .fifo_full   (fifo_full),
      .fifo_count  (fifo_count),
      .rx_load_addr(rx_load_addr),
      .tx_load_addr(tx_load_addr)
  );

  // Engine requests are templates and carry only a key and a slot
  assign fup_other = fup_req.req;

  // Compare stages
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cmd_c.valid    <= cmd_b.valid;
      cmd_c.internal <= cmd_b.internal;
      cmd_d.valid    <= cmd_c.valid;
      cmd_d.internal <= cmd_c.internal;
    end else begin
      cmd_c.valid    <= 1'b0;
      cmd_c.internal <= 1'b0;
      cmd_d.valid    <= 1'b0;
      cmd_d.internal <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    cmd_c.index <= cmd_b.index;
    cmd_c.gen   <= cmd_b.gen;
    cmd_c.req   <= cmd_b.word;
    cmd_d.index <= cmd_c.index;
    cmd_d.gen   <= cmd_c.gen;
    cmd_d.req   <= cmd_c.req;
  end

  gq_match_cam #(
      .ENTRIES(ENTRIES)
  ) u_cam (
      .clk           (clk),
      .key_b         (cmd_b.word.key),
      .key_c         (cmd_c.req.key),
      .key_d         (cmd_d.req.key),
      .key_e         (key_e),
      .key_write     (alloc_e_q),
      .key_write_data(key_e),
      .key_q         (key_q),
      .hit_c         (hit_c),
      .same_ahead_c  (same_ahead_c)
  );

  // Age-out and role flush


  gq_match_age #(
      .ENTRIES(ENTRIES)
  ) u_age (
      .clk         (clk),
      .rst_n       (rst_n),
      .role        (cfg.cfg.role),
      .age_limit   (cfg.cfg.age_limit),
      .age_tick    (cfg.cfg.age_tick),
      .valid_q     (valid_q),
      .entry_class (entry_class),
      .gen_q       (gen_q),
      .gen_step    (alloc_e_q),
      .restamp     (write_e_q),
      .aged_q      (aged_q),
      .pick_grant  (age_grant),
      .pick_valid_q(age_pick_valid),
      .pick_index_q(age_pick_index),
      .pick_gen_q  (age_pick_gen)
  );

  // A request compares against the keys two cycles before its decision, and a
  // key is written one cycle after its allocation, so three commits are missed.
  // Fold the two older of them into the hit vector here.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (alloc_e_q[e]) hit_pre_c[e] = valid_q[e] && same_ahead_c[1];
      else if (alloc_f_q[e]) hit_pre_c[e] = valid_q[e] && same_ahead_c[2];
      else hit_pre_c[e] = valid_q[e] && hit_c[e];
    end
  end

  always_ff @(posedge clk) begin
    hit_pre_d       <= hit_pre_c;
    any_hit_pre_d   <= |hit_pre_c;
    hit_tpl_pre_d   <= |(hit_pre_c & tpl_q);
    hit_index_pre_d <= encode_entry(hit_pre_c);
    same_ahead_d    <= same_ahead_c[0];
  end

  // Apply the commit of the request one ahead, which may have freed the hit
  // entry or allocated the same key
  assign ahead_alloc = (outcome_e == OUT_ALLOC);
  assign ahead_free = (outcome_e == OUT_FILL_TS) || (outcome_e == OUT_FILL_TPL) ||
      (outcome_e == OUT_MEAS) || (outcome_e == OUT_AGE_TS) || (outcome_e == OUT_AGE_TPL);
  assign new_hit = ahead_alloc && same_ahead_d;
  assign killed = ahead_free && (index_e == hit_index_pre_d);
  assign any_hit = new_hit || (any_hit_pre_d && !killed);
  assign hit_index = new_hit ? index_e : hit_index_pre_d;
  assign hit_tpl = new_hit ? tpl_e : hit_tpl_pre_d;
  assign hit_vec = new_hit ? alloc_e_q : (killed ? '0 : hit_pre_d);

  assign entry_d = INDEX_W'(cmd_d.index);
  assign any_free = ~&valid_q;
  assign free_onehot = first_entry(~valid_q);
  assign index_onehot = ENTRIES'(1) << entry_d;

  // Keep the role changes of the last four cycles
  assign role_change = (cfg.cfg.role != role_q);
  assign role_moved = role_change || (|role_change_q);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      role_q        <= cfg.cfg.role;
      role_change_q <= {role_change_q[2:0], role_change};
    end else begin
      role_q        <= ROLE_DISABLED;
      role_change_q <= '0;
    end
  end

  // Recheck an age-out target. It must still hold the owner it was chosen
  // for, whose key was read in the stage before. The allocation count lags a
  // cycle, so an allocation in the last cycle also means a new owner. The
  // class and role are current, but the age vector has not seen the writes of
  // the last two decisions yet.
  assign same_owner = valid_q[entry_d] && !alloc_e_q[entry_d] && (gen_q[entry_d] == cmd_d.gen);
  assign flushable = !role_owns(cfg.cfg.role, entry_class[entry_d]);
  assign aged = aged_q[entry_d] && !write_e_q[entry_d] && !write_f_q[entry_d];

  // The entry was chosen under the role of two cycles before the issue. Void
  // the request when the role has changed since then, because a new role can
  // make the entry flushable before its own first flush is due.
  assign target_ok = same_owner && !role_moved && (flushable || aged);

  // Decide the outcome
  always_comb begin
    outcome_d = OUT_NONE;
    if (cmd_d.valid && cmd_d.internal) begin
      if (target_ok) outcome_d = tpl_q[entry_d] ? OUT_AGE_TPL : OUT_AGE_TS;
    end else if (cmd_d.valid) begin
      case (cmd_d.req.op)
        OP_TS_INSERT: begin
          if (!cmd_d.req.ts_valid) outcome_d = OUT_NO_TIME;
          else if (any_hit) outcome_d = hit_tpl ? OUT_FILL_TS : OUT_DUP_TS;
          else if (any_free) outcome_d = OUT_ALLOC;
          else outcome_d = OUT_FULL_TS;
        end
        OP_TEMPLATE: begin
          if (any_hit) outcome_d = hit_tpl ? OUT_DUP_TPL : OUT_FILL_TPL;
          else if (any_free) outcome_d = OUT_ALLOC;
          else outcome_d = OUT_FULL_TPL;
        end
        OP_LOOKUP: begin
          if (any_hit && !hit_tpl) outcome_d = OUT_MEAS;
          else outcome_d = OUT_ORPHAN;
        end
        default: outcome_d = OUT_NONE;
      endcase
    end
  end

  always_comb begin
    if (cmd_d.internal) target_index = entry_d;
    else if (any_hit) target_index = hit_index;
    else target_index = lowest_entry(~valid_q);
  end

  always_comb begin
    alloc_now = '0;
    free_now  = '0;
    write_now = '0;
    case (outcome_d)
      OUT_ALLOC: begin
        alloc_now = free_onehot;
        write_now = free_onehot;
      end
      OUT_DUP_TS, OUT_DUP_TPL: write_now = hit_vec;
      OUT_FILL_TS, OUT_FILL_TPL, OUT_MEAS: free_now = hit_vec;
      OUT_AGE_TS, OUT_AGE_TPL: free_now = index_onehot;
      default: begin
      end
    endcase
  end

  // Commit the entry state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q   <= '0;
      tpl_q     <= '0;
      alloc_e_q <= '0;
      alloc_f_q <= '0;
      for (int e = 0; e < ENTRIES; e++) entry_class[e] <= CLS_SYNC_TX;
      for (int e = 0; e < ENTRIES; e++) gen_q[e] <= '0;
      write_e_q <= '0;
      write_f_q <= '0;
    end else begin
      valid_q   <= (valid_q & ~free_now) | alloc_now;
      tpl_q     <= (tpl_q & ~alloc_now) | (cmd_d.req.op == OP_TEMPLATE ? alloc_now : '0);
      alloc_e_q <= alloc_now;
      alloc_f_q <= alloc_e_q;
      for (int e = 0; e < ENTRIES; e++) begin
        if (alloc_now[e]) entry_class[e] <= cmd_d.req.key.mcls;
        if (alloc_e_q[e]) gen_q[e] <= gen_q[e] + 1'b1;
      end
      write_e_q <= write_now;
      write_f_q <= write_e_q;
    end
  end

  // Carry the decision to the RAM read stage
  always_ff @(posedge clk) begin
    if (!rst_n) outcome_e <= OUT_NONE;
    else outcome_e <= outcome_d;
  end

  always_ff @(posedge clk) begin
    index_e    <= target_index;
    tpl_e      <= (cmd_d.req.op == OP_TEMPLATE);
    key_e      <= cmd_d.req.key;
    ts_valid_e <= cmd_d.req.ts_valid;
    slot_e     <= cmd_d.req.slot;
    load_tx_e  <= cmd_d.req.load_tx;
  end

  // Keep the payloads of the ingress and egress requests from their push to
  // the read in the decision stage
  gq_ram_1r1w #(
      .WIDTH($bits(gq_mload_t)),
      .DEPTH(PAYLOAD_DEPTH)
  ) u_rx_load (
      .clk    (clk),
      .wr_en  (fifo_push[REQ_RX] && !fifo_full[REQ_RX]),
      .wr_addr(rx_load_addr),
      .wr_data(request_load(rx_req.req)),
      .rd_en  (cmd_d.valid),
      .rd_addr(cmd_d.req.load_addr),
      .rd_data(rx_load_e)
  );

  gq_ram_1r1w #(
      .WIDTH($bits(gq_mload_t)),
      .DEPTH(PAYLOAD_DEPTH)
  ) u_tx_load (
      .clk    (clk),
      .wr_en  (fifo_push[REQ_TX] && !fifo_full[REQ_TX]),
      .wr_addr(tx_load_addr),
      .wr_data(request_load(tx_req.req)),
      .rd_en  (cmd_d.valid),
      .rd_addr(cmd_d.req.load_addr),
      .rd_data(tx_load_e)
  );

  always_comb begin
    gq_mload_t load;
    load             = load_tx_e ? tx_load_e : rx_load_e;
    pay_e.ts_valid   = ts_valid_e;
    pay_e.epoch      = load.epoch;
    pay_e.time_field = load.time_field;
    pay_e.corr       = load.corr;
    pay_e.slot       = slot_e;
  end

  // Keep a copy of every key for the records of age-out outcomes, which read
  // it by entry index
  gq_ram_1r1w #(
      .WIDTH($bits(gq_key_t)),
      .DEPTH(DATA_WORDS)
  ) u_key_copy (
      .clk    (clk),
      .wr_en  (outcome_e == OUT_ALLOC),
      .wr_addr(DATA_AW'(index_e)),
      .wr_data(key_e),
      .rd_en  (cmd_d.valid && cmd_d.internal),
      .rd_addr(DATA_AW'(entry_d)),
      .rd_data(key_copy_e)
  );

  assign key_out_e = ((outcome_e == OUT_AGE_TS) || (outcome_e == OUT_AGE_TPL)) ? key_copy_e : key_e;

  // Write the entry data one stage after the decision
  assign ram_wr_en = (outcome_e == OUT_ALLOC) || (outcome_e == OUT_DUP_TS) ||
      (outcome_e == OUT_DUP_TPL);

  always_comb begin
    ram_wr_word.slot  = pay_e.slot;
    ram_wr_word.epoch = pay_e.epoch;
    ram_wr_word.ts    = pay_e.time_field;
    ram_wr_word.corr  = pay_e.corr;
  end

  gq_ram_1r1w #(
      .WIDTH($bits(gq_mdata_t)),
      .DEPTH(DATA_WORDS)
  ) u_data (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(DATA_AW'(index_e)),
      .wr_data(ram_wr_word),
      .rd_en  (cmd_d.valid),
      .rd_addr(DATA_AW'(target_index)),
      .rd_data(ram_rd_data)
  );

  // Forward a write that meets a read of the same word
  always_ff @(posedge clk) begin
    if (!rst_n) forward_q <= 1'b0;
    else forward_q <= cmd_d.valid && ram_wr_en && (target_index == index_e);
  end

  always_ff @(posedge clk) begin
    forward_word_q <= ram_wr_word;
  end

  assign stored_e = forward_q ? forward_word_q : ram_rd_data;

  // Outcome stages
  gq_match_out u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .outcome_e (outcome_e),
      .req_e     (pay_e),
      .key_e     (key_out_e),
      .stored_e  (stored_e),
      .job_valid (job_valid),
      .job_data  (job_data),
      .meas_valid(meas_valid),
      .meas_data (meas_data),
      .evt_valid (evt_valid),
      .evt_rec   (evt_rec),
      .evt_count (evt_count)
  );

  assign job.valid     = job_valid;
  assign job.job       = job_data;
  assign meas.valid    = meas_valid;
  assign meas.meas     = meas_data;
  assign evt.valid     = evt_valid;
  assign evt.event_rec = evt_rec;
  assign evt.count     = evt_count;

endmodule
