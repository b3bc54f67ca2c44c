// Match store formal harness

module gq_match_fv
  import gq_pkg::*;
  import gq_match_pkg::*;
#(
    parameter  int unsigned ENTRIES = 4,
    parameter  int unsigned SLOTS   = 4,
    parameter  int unsigned CHECK   = 0,
    localparam int unsigned INDEX_W = $clog2(ENTRIES),
    localparam int unsigned SLOT_W  = $clog2(TEMPLATE_SLOTS),
    localparam int unsigned COUNT_W = INDEX_W + 1
) (
    input logic           clk,
    input logic           rst_n,
    input gq_role_e       role,
    input logic           rx_valid,
    input gq_mreq_t       rx_value,
    input logic           tx_valid,
    input gq_mreq_t       tx_value,
    input logic           fup_valid,
    input gq_mreq_t       fup_value,
    input logic           track,
    input logic     [1:0] track_source
);

  localparam int unsigned LINK_PTR_W = $clog2(LINK_FIFO_DEPTH);
  localparam int unsigned FUP_PTR_W = $clog2(FUP_FIFO_DEPTH);
  localparam int unsigned SOURCES = REQUESTERS - 1;

  // Holders of a slot: entries, engine FIFO words, three request stages,
  // three outcome stages and the job output
  localparam int unsigned HOLDERS = ENTRIES + FUP_FIFO_DEPTH + 7;

  // Token stages from the FIFO to the outputs
  localparam int unsigned TOKEN_FIFO = 1;
  localparam int unsigned TOKEN_OUT = 8;

  gq_cfg_if cfg ();
  gq_mreq_if rx_req ();
  gq_mreq_if tx_req ();
  gq_mreq_if fup_req ();
  gq_job_if job ();
  gq_meas_if meas ();
  gq_evt_if evt ();

  logic                           init_q = 1'b1;
  gq_cfg_t                        cfg_const;
  gq_cfg_t                        cfg_value;
  logic      [       ENTRIES-1:0] valid_q;
  logic      [       ENTRIES-1:0] tpl_q;
  logic      [       ENTRIES-1:0] alloc_now;
  logic      [       ENTRIES-1:0] free_now;
  gq_key_t                        entry_key       [        ENTRIES];
  logic      [        SLOT_W-1:0] entry_slot      [        ENTRIES];
  logic      [       COUNT_W-1:0] entries_q;
  logic      [TEMPLATE_SLOTS-1:0] owned_q;
  logic      [       SOURCES-1:0] push;
  logic      [       SOURCES-1:0] pop;
  logic      [       SOURCES-1:0] full;
  logic      [               4:0] count           [        SOURCES];
  gq_msrc_t                       rx_word         [LINK_FIFO_DEPTH];
  gq_msrc_t                       tx_word         [LINK_FIFO_DEPTH];
  gq_mtpl_t                       fup_word        [ FUP_FIFO_DEPTH];
  logic      [       HOLDERS-1:0] holder_valid;
  logic      [        SLOT_W-1:0] holder_slot     [        HOLDERS];
  logic      [               5:0] holders         [ TEMPLATE_SLOTS];
  logic      [               5:0] issued_q;
  logic      [               3:0] token_stage_q;
  logic      [               1:0] token_source_q;
  logic      [               4:0] token_ahead_q;
  gq_op_e                         token_op_q;
  gq_key_t                        token_key_q;
  logic      [        SLOT_W-1:0] token_slot_q;
  gq_mout_e                       token_outcome_q;
  logic                           token_start;
  gq_mlink_t                      token_word;
  gq_mlink_t                      token_head;
  logic      [       SOURCES-1:0] word_legal;
  logic                           duplicate_key;
  logic                           entries_ok;
  logic                           request_c;
  logic                           request_d;
  logic      [       ENTRIES-1:0] prior_valid;
  logic                           compare_ok;
  logic                           decide_ok;
  logic      [TEMPLATE_SLOTS-1:0] holders_exact;
  logic                           slots_in_range;

  gq_match #(
      .ENTRIES(ENTRIES)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .rx_req (rx_req),
      .tx_req (tx_req),
      .fup_req(fup_req),
      .job    (job),
      .meas   (meas),
      .evt    (evt)
  );

  // Drive the store's inputs freely
  assign cfg.cfg       = cfg_value;
  assign rx_req.valid  = rx_valid;
  assign rx_req.req    = rx_value;
  assign tx_req.valid  = tx_valid;
  assign tx_req.req    = tx_value;
  assign fup_req.valid = fup_valid;
  assign fup_req.req   = fup_value;

  // Start in reset
  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // Look into the store
  assign valid_q   = u_dut.valid_q;
  assign tpl_q     = u_dut.tpl_q;
  assign alloc_now = u_dut.alloc_now;
  assign free_now  = u_dut.free_now;
  assign push      = u_dut.fifo_push;
  assign full      = u_dut.fifo_full;
  assign count     = u_dut.fifo_count;

  for (genvar s = 0; s < SOURCES; s++) begin : g_pop
    assign pop[s] = u_dut.u_arb.fifo_pop[s] && !u_dut.u_arb.fifo_empty[s];
  end

  for (genvar i = 0; i < LINK_FIFO_DEPTH; i++) begin : g_link_words
    assign rx_word[i] = u_dut.u_arb.u_rx_fifo.mem[LINK_PTR_W'(u_dut.u_arb.u_rx_fifo.rd_ptr+i)];
    assign tx_word[i] = u_dut.u_arb.u_tx_fifo.mem[LINK_PTR_W'(u_dut.u_arb.u_tx_fifo.rd_ptr+i)];
  end

  for (genvar i = 0; i < FUP_FIFO_DEPTH; i++) begin : g_fup_words
    assign fup_word[i] = u_dut.u_arb.u_fup_fifo.mem[FUP_PTR_W'(u_dut.u_arb.u_fup_fifo.rd_ptr+i)];
  end

  // A key is written one cycle after its allocation, and a slot one cycle
  // after its decision, so take both from the write stage then
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    gq_mdata_t stored;
    assign stored = u_dut.u_data.g_flops.mem[e];
    assign entry_key[e] = u_dut.alloc_e_q[e] ? u_dut.key_e : u_dut.key_q[e];
    assign entry_slot[e] = (u_dut.ram_wr_en && (u_dut.index_e == INDEX_W'(e))) ?
        u_dut.ram_wr_word.slot : stored.slot;
  end

  // Sources pair each operation with its classes, never overrun their FIFOs,
  // and the engine asks once per slot
  function automatic logic rx_legal(gq_op_e op, gq_mclass_e mcls);
    return (op == OP_TS_INSERT && (mcls == CLS_SYNC_RX || mcls == CLS_DREQ_RX)) ||
        (op == OP_LOOKUP && (mcls == CLS_SYNC_RX || mcls == CLS_DREQ_TX));
  endfunction

  function automatic logic tx_legal(gq_op_e op, gq_mclass_e mcls);
    return op == OP_TS_INSERT && (mcls == CLS_SYNC_TX || mcls == CLS_DREQ_TX);
  endfunction

  function automatic logic fup_legal(gq_mclass_e mcls);
    return mcls == CLS_SYNC_TX || mcls == CLS_DREQ_RX;
  endfunction

  always_comb begin
    if (rst_n && rx_valid) assume (rx_legal(rx_value.op, rx_value.key.mcls) && !full[REQ_RX]);
    if (rst_n && tx_valid) assume (tx_legal(tx_value.op, tx_value.key.mcls) && !full[REQ_TX]);
    if (rst_n && fup_valid) begin
      assume (fup_value.op == OP_TEMPLATE && fup_legal(fup_value.key.mcls) &&
              5'(fup_value.slot) < 5'(SLOTS) && !owned_q[fup_value.slot[SLOT_W-1:0]]);
    end
  end

  // Draw keys and payloads from a small space. One free bit in each 32-bit compare chunk
  // and the class keep every key equality pattern reachable, and the payload never steers
  // the store.
  function automatic logic small_request(gq_mreq_t value);
    logic [KEY_W-1:0] key_bits;
    key_bits = value.key;
    key_bits[0] = 1'b0;
    key_bits[32] = 1'b0;
    key_bits[64] = 1'b0;
    key_bits[96] = 1'b0;
    key_bits[KEY_W-1-:2] = '0;
    return key_bits == '0 && value.epoch == '0 && value.ts == '0 && value.corr == '0 &&
        value.body_ts == '0;
  endfunction

  always_comb begin
    if (rx_valid) assume (small_request(rx_value));
    if (tx_valid) assume (small_request(tx_value));
    if (fup_valid) assume (small_request(fup_value));
  end

  // Pick the configuration once, as a register without reset that never
  // changes. The role follows its input, so flushes can start in any cycle.
  always_ff @(posedge clk) cfg_const <= cfg_const;

  always_comb begin
    cfg_value      = cfg_const;
    cfg_value.role = role;
    assume (cfg_const.age_tick < 32'd4 && cfg_const.age_limit < 8'd4);
  end

  // Count allocations minus frees
  always_ff @(posedge clk) begin
    if (!rst_n) entries_q <= '0;
    else entries_q <= entries_q + COUNT_W'($countones(alloc_now)) - COUNT_W'($countones(free_now));
  end

  // A slot is owned from its template request until its one job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else begin
      owned_q <= (owned_q & ~(job.valid ? TEMPLATE_SLOTS'(1) << job.job.slot : '0)) |
          (fup_valid ? TEMPLATE_SLOTS'(1) << fup_value.slot[SLOT_W-1:0] : '0);
    end
  end

  // List everything that holds a slot
  function automatic logic job_from_stored(gq_mout_e outcome);
    return outcome == OUT_FILL_TS || outcome == OUT_DUP_TPL || outcome == OUT_AGE_TPL;
  endfunction

  function automatic logic job_from_request(gq_mout_e outcome);
    return outcome == OUT_FILL_TPL || outcome == OUT_FULL_TPL;
  endfunction

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      holder_valid[e] = valid_q[e] && tpl_q[e];
      holder_slot[e]  = entry_slot[e];
    end
    for (int i = 0; i < FUP_FIFO_DEPTH; i++) begin
      holder_valid[ENTRIES+i] = 5'(i) < count[REQ_FUP];
      holder_slot[ENTRIES+i]  = fup_word[i].slot;
    end
    holder_valid[HOLDERS-7] = u_dut.cmd_b.valid && !u_dut.cmd_b.internal &&
        u_dut.cmd_b.word.op == OP_TEMPLATE;
    holder_slot[HOLDERS-7] = u_dut.cmd_b.word.slot;
    holder_valid[HOLDERS-6] = u_dut.cmd_c.valid && !u_dut.cmd_c.internal &&
        u_dut.cmd_c.req.op == OP_TEMPLATE;
    holder_slot[HOLDERS-6] = u_dut.cmd_c.req.slot;
    holder_valid[HOLDERS-5] = u_dut.cmd_d.valid && !u_dut.cmd_d.internal &&
        u_dut.cmd_d.req.op == OP_TEMPLATE;
    holder_slot[HOLDERS-5] = u_dut.cmd_d.req.slot;
    holder_valid[HOLDERS-4] = job_from_stored(u_dut.outcome_e) || job_from_request(u_dut.outcome_e);
    holder_slot[HOLDERS-4] = job_from_stored(u_dut.outcome_e) ? u_dut.stored_e.slot :
        u_dut.pay_e.slot;
    holder_valid[HOLDERS-3] = job_from_stored(u_dut.u_out.outcome_f) ||
        job_from_request(u_dut.u_out.outcome_f);
    holder_slot[HOLDERS-3] = job_from_stored(u_dut.u_out.outcome_f) ? u_dut.u_out.stored_f.slot :
        u_dut.u_out.req_f.slot;
    holder_valid[HOLDERS-2] = job_from_stored(u_dut.u_out.outcome_g) ||
        job_from_request(u_dut.u_out.outcome_g);
    holder_slot[HOLDERS-2] = u_dut.u_out.pick_g.slot;
    holder_valid[HOLDERS-1] = job.valid;
    holder_slot[HOLDERS-1] = job.job.slot;
  end

  // Count the holders of each slot
  always_comb begin
    for (int s = 0; s < TEMPLATE_SLOTS; s++) begin
      holders[s] = '0;
      if (s >= SLOTS) continue;
      for (int h = 0; h < HOLDERS; h++) begin
        holders[s] = holders[s] + 6'(holder_valid[h] && (holder_slot[h] == SLOT_W'(s)));
      end
    end
  end

  // Outcomes and counters that each operation may produce
  function automatic logic outcome_allowed(gq_op_e op, gq_mout_e outcome);
    case (op)
      OP_TS_INSERT:
      return outcome inside {OUT_ALLOC, OUT_FILL_TS, OUT_DUP_TS, OUT_FULL_TS, OUT_NO_TIME};
      OP_TEMPLATE: return outcome inside {OUT_ALLOC, OUT_FILL_TPL, OUT_DUP_TPL, OUT_FULL_TPL};
      OP_LOOKUP: return outcome inside {OUT_MEAS, OUT_ORPHAN};
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [CNT_N-1:0] op_counters(gq_op_e op);
    logic [CNT_N-1:0] counters;
    counters = '0;
    case (op)
      OP_TS_INSERT: begin
        counters[CNT_SYNC_FOLLOW_UP]   = 1'b1;
        counters[CNT_DELAY_RESP_SENT]  = 1'b1;
        counters[CNT_SYNC_DUPLICATE]   = 1'b1;
        counters[CNT_DUPLICATE_OTHER]  = 1'b1;
        counters[CNT_SYNC_STORE_FULL]  = 1'b1;
        counters[CNT_STORE_FULL_OTHER] = 1'b1;
        counters[CNT_SYNC_TIMEOUT]     = 1'b1;
        counters[CNT_TIMEOUT_OTHER]    = 1'b1;
      end
      OP_TEMPLATE: begin
        counters[CNT_SYNC_FOLLOW_UP]  = 1'b1;
        counters[CNT_DELAY_RESP_SENT] = 1'b1;
        counters[CNT_TEMPLATE_DUP]    = 1'b1;
        counters[CNT_TEMPLATE_DROP]   = 1'b1;
      end
      default: begin
        counters[CNT_MATCH_SYNC_RX]  = 1'b1;
        counters[CNT_MATCH_DELAY_TX] = 1'b1;
        counters[CNT_ORPHAN]         = 1'b1;
      end
    endcase
    return counters;
  endfunction

  // Compare every pair of entries, and count the holders of every slot
  always_comb begin
    duplicate_key = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = i + 1; j < ENTRIES; j++) begin
        if (valid_q[i] && valid_q[j] && entry_key[i] == entry_key[j]) duplicate_key = 1'b1;
      end
    end
    for (int s = 0; s < TEMPLATE_SLOTS; s++) holders_exact[s] = holders[s] == 6'(owned_q[s]);
    slots_in_range = 1'b1;
    for (int h = 0; h < HOLDERS; h++) begin
      if (holder_valid[h] && 5'(holder_slot[h]) >= 5'(SLOTS)) slots_in_range = 1'b0;
    end
    for (int s = SLOTS; s < TEMPLATE_SLOTS; s++) begin
      if (owned_q[s]) slots_in_range = 1'b0;
    end
  end

  // Remember which cycles issued a request
  always_ff @(posedge clk) begin
    if (!rst_n) issued_q <= '0;
    else issued_q <= {issued_q[4:0], u_dut.cmd_b.valid};
  end

  // Follow one request, chosen freely, from its FIFO to its outcome
  always_comb begin
    token_word = '0;
    case (track_source)
      2'(REQ_RX): begin
        token_word.op  = u_dut.u_arb.rx_word.op;
        token_word.key = u_dut.u_arb.rx_word.key;
      end
      2'(REQ_TX): begin
        token_word.op  = u_dut.u_arb.tx_word.op;
        token_word.key = u_dut.u_arb.tx_word.key;
      end
      default: begin
        token_word.op   = OP_TEMPLATE;
        token_word.key  = fup_value.key;
        token_word.slot = fup_value.slot;
      end
    endcase
    token_start = track && token_stage_q == '0 && track_source < 2'(SOURCES) &&
        push[track_source] && !full[track_source];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_stage_q <= '0;
    end else if (token_start) begin
      token_stage_q  <= 4'(TOKEN_FIFO);
      token_source_q <= track_source;
      token_ahead_q  <= count[track_source] - 5'(pop[track_source]);
      token_op_q     <= token_word.op;
      token_key_q    <= token_word.key;
      token_slot_q   <= token_word.slot[SLOT_W-1:0];
    end else if (token_stage_q == 4'(TOKEN_FIFO)) begin
      if (pop[token_source_q]) begin
        if (token_ahead_q == '0) token_stage_q <= token_stage_q + 1'b1;
        else token_ahead_q <= token_ahead_q - 1'b1;
      end
    end else if (token_stage_q == 4'(TOKEN_OUT)) begin
      token_stage_q <= '0;
    end else if (token_stage_q != '0) begin
      token_stage_q <= token_stage_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (token_stage_q == 4'd4) token_outcome_q <= u_dut.outcome_d;
  end

  // The tracked request as it waits at position token_ahead_q of its FIFO
  always_comb begin
    token_head = '0;
    case (token_source_q)
      2'(REQ_RX): begin
        token_head.op  = rx_word[token_ahead_q[LINK_PTR_W-1:0]].op;
        token_head.key = rx_word[token_ahead_q[LINK_PTR_W-1:0]].key;
      end
      2'(REQ_TX): begin
        token_head.op  = tx_word[token_ahead_q[LINK_PTR_W-1:0]].op;
        token_head.key = tx_word[token_ahead_q[LINK_PTR_W-1:0]].key;
      end
      default: begin
        token_head.op   = OP_TEMPLATE;
        token_head.key  = fup_word[token_ahead_q[FUP_PTR_W-1:0]].key;
        token_head.slot = fup_word[token_ahead_q[FUP_PTR_W-1:0]].slot;
      end
    endcase
  end

  // Every request word held in a FIFO is legal
  always_comb begin
    word_legal = '1;
    for (int i = 0; i < LINK_FIFO_DEPTH; i++) begin
      if (5'(i) < count[REQ_RX] && !rx_legal(rx_word[i].op, rx_word[i].key.mcls)) begin
        word_legal[REQ_RX] = 1'b0;
      end
      if (5'(i) < count[REQ_TX] && !tx_legal(tx_word[i].op, tx_word[i].key.mcls)) begin
        word_legal[REQ_TX] = 1'b0;
      end
    end
    for (int i = 0; i < FUP_FIFO_DEPTH; i++) begin
      if (5'(i) < count[REQ_FUP] && !fup_legal(fup_word[i].key.mcls)) word_legal[REQ_FUP] = 1'b0;
    end
  end

  // Lemmas on the FIFO layout, shared by every check
  always_comb begin
    if (rst_n) begin
      a_layout_rx :
      assert (count[REQ_RX] <= 5'(LINK_FIFO_DEPTH) && u_dut.u_arb.u_rx_fifo.wr_ptr ==
          LINK_PTR_W'(u_dut.u_arb.u_rx_fifo.rd_ptr + count[REQ_RX]));
      a_layout_tx :
      assert (count[REQ_TX] <= 5'(LINK_FIFO_DEPTH) && u_dut.u_arb.u_tx_fifo.wr_ptr ==
          LINK_PTR_W'(u_dut.u_arb.u_tx_fifo.rd_ptr + count[REQ_TX]));
      a_layout_fup :
      assert (count[REQ_FUP] <= 5'(FUP_FIFO_DEPTH) && u_dut.u_arb.u_fup_fifo.wr_ptr ==
          FUP_PTR_W'(u_dut.u_arb.u_fup_fifo.rd_ptr + count[REQ_FUP]));
      a_layout_words : assert (word_legal == '1);
      a_layout_token :
      assert (token_stage_q <= 4'(TOKEN_OUT) && (token_stage_q == '0 ||
          (token_source_q == 2'(REQ_RX) && token_op_q inside {OP_TS_INSERT, OP_LOOKUP}) ||
          (token_source_q == 2'(REQ_TX) && token_op_q == OP_TS_INSERT) ||
          (token_source_q == 2'(REQ_FUP) && token_op_q == OP_TEMPLATE)));
    end
  end

  // Relate the compare stage to the entries. Its chunk equalities were taken one cycle
  // before, against the keys stored then, the key being written and the requests ahead.
  function automatic logic chunk_eq(gq_key_t left, gq_key_t right, int unsigned k);
    return key_chunk(left, k) == key_chunk(right, k);
  endfunction

  assign request_c = u_dut.cmd_c.valid && !u_dut.cmd_c.internal;
  assign request_d = u_dut.cmd_d.valid && !u_dut.cmd_d.internal;

  always_comb begin
    gq_key_t key_c;
    logic    ahead_same;
    logic    entry_same;
    logic    write_same;

    key_c = u_dut.cmd_c.req.key;
    compare_ok = 1'b1;
    for (int k = 0; k < KEY_CHUNKS; k++) begin
      ahead_same = chunk_eq(u_dut.cmd_d.req.key, key_c, k);
      write_same = chunk_eq(u_dut.key_e, key_c, k);
      if (u_dut.u_cam.ahead_eq_c[0][k] != ahead_same) compare_ok = 1'b0;
      for (int e = 0; e < ENTRIES; e++) begin
        entry_same = chunk_eq(u_dut.key_q[e], key_c, k);
        if (request_c && valid_q[e] && !u_dut.alloc_e_q[e] && !u_dut.alloc_f_q[e] &&
            u_dut.u_cam.entry_eq_c[e][k] != entry_same) begin
          compare_ok = 1'b0;
        end
        if (request_c && u_dut.alloc_e_q[e] && u_dut.u_cam.ahead_eq_c[1][k] != write_same) begin
          compare_ok = 1'b0;
        end
        if (request_c && valid_q[e] && u_dut.alloc_f_q[e] &&
            u_dut.u_cam.ahead_eq_c[2][k] != entry_same) begin
          compare_ok = 1'b0;
        end
      end
    end
  end

  // Relate the decision stage to the entries. Its hits are the entries valid one cycle
  // before whose keys match, and the request one ahead allocated or freed exactly the entry
  // that it names.
  always_comb begin
    prior_valid = (valid_q & ~u_dut.alloc_e_q) |
        (u_dut.ahead_free ? ENTRIES'(1) << u_dut.index_e : '0);
    decide_ok = (u_dut.outcome_e == OUT_ALLOC) ?
        u_dut.alloc_e_q == ENTRIES'(1) << u_dut.index_e &&
        u_dut.same_ahead_d == (u_dut.key_e == u_dut.cmd_d.req.key) : u_dut.alloc_e_q == '0;
    if (u_dut.ahead_free && valid_q[u_dut.index_e]) decide_ok = 1'b0;
    if ((u_dut.hit_pre_d & u_dut.alloc_e_q) != '0) decide_ok = 1'b0;
    if (u_dut.any_hit_pre_d != (u_dut.hit_pre_d != '0)) decide_ok = 1'b0;
    if (u_dut.hit_index_pre_d != u_dut.encode_entry(u_dut.hit_pre_d)) decide_ok = 1'b0;
    if (request_d) begin
      if ((u_dut.hit_pre_d & (u_dut.hit_pre_d - 1'b1)) != '0) decide_ok = 1'b0;
      if (u_dut.hit_tpl_pre_d != ((u_dut.hit_pre_d & tpl_q) != '0)) decide_ok = 1'b0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (u_dut.hit_pre_d[e] != (prior_valid[e] && u_dut.key_q[e] == u_dut.cmd_d.req.key)) begin
          decide_ok = 1'b0;
        end
      end
    end
  end

  // Check the entries in their own run and in the bounded run of every
  // property, and assume them in the slot proof
  assign entries_ok = compare_ok && decide_ok && !duplicate_key &&
      (alloc_now & (alloc_now - 1'b1)) == '0 && (alloc_now & valid_q) == '0 &&
      (free_now & (free_now - 1'b1)) == '0 && (free_now & ~valid_q) == '0;

  if (CHECK == 0 || CHECK == 3) begin : g_entries
    always_comb begin
      if (rst_n) begin
        // No two valid entries hold one key
        a_unique_key : assert (!duplicate_key);

        // Allocate only free entries, free only valid ones, and count what is held
        a_alloc_free :
        assert ((alloc_now & (alloc_now - 1'b1)) == '0 && (alloc_now & valid_q) == '0);
        a_free_valid : assert ((free_now & (free_now - 1'b1)) == '0 && (free_now & ~valid_q) == '0);
        a_entry_count : assert (COUNT_W'($countones(valid_q)) == entries_q);

        a_layout_compare : assert (compare_ok);
        a_layout_decide : assert (decide_ok);
      end
    end
  end else if (CHECK == 1) begin : g_entries_proven
    always_comb begin
      if (rst_n) assume (entries_ok);
    end
  end

  if (CHECK == 1 || CHECK == 3) begin : g_slots
    always_comb begin
      if (rst_n) begin
        // Each owned slot has exactly one holder and a free slot has none
        a_layout_slots : assert (slots_in_range);
        a_slot_holders : assert (holders_exact == '1);
        a_slot_job : assert (!job.valid || owned_q[job.job.slot]);
        a_engine_room : assert (!(push[REQ_FUP] && full[REQ_FUP]));
      end
    end
  end

  if (CHECK == 3 || CHECK == 4) begin : g_order
    always_comb begin
      if (rst_n) begin
        // The tracked request leaves its FIFO in order and unchanged
        if (token_stage_q == 4'(TOKEN_FIFO)) begin
          a_token_held :
          assert (token_ahead_q < count[token_source_q] && token_head.op == token_op_q &&
              token_head.key == token_key_q && token_head.slot[SLOT_W-1:0] == token_slot_q);
        end
        if (token_stage_q == 4'd2) begin
          a_token_issue :
          assert (u_dut.cmd_b.valid && !u_dut.cmd_b.internal && u_dut.cmd_b.word.op == token_op_q &&
              u_dut.cmd_b.word.key == token_key_q &&
              u_dut.cmd_b.word.slot[SLOT_W-1:0] == token_slot_q);
        end

        if (token_stage_q == 4'd3) begin
          a_token_compare :
          assert (u_dut.cmd_c.valid && !u_dut.cmd_c.internal && u_dut.cmd_c.req.op == token_op_q &&
              u_dut.cmd_c.req.key == token_key_q &&
              u_dut.cmd_c.req.slot[SLOT_W-1:0] == token_slot_q);
        end

        // It is decided with an outcome of its own kind
        if (token_stage_q == 4'd4) begin
          a_token_decide :
          assert (u_dut.cmd_d.valid && !u_dut.cmd_d.internal && u_dut.cmd_d.req.op == token_op_q &&
              u_dut.cmd_d.req.key == token_key_q &&
              u_dut.cmd_d.req.slot[SLOT_W-1:0] == token_slot_q);
          a_token_outcome : assert (outcome_allowed(token_op_q, u_dut.outcome_d));
        end

        // Carry the outcome through the output stages
        if (token_stage_q == 4'd5) a_token_stage_e : assert (u_dut.outcome_e == token_outcome_q);
        if (token_stage_q == 4'd6) begin
          a_token_stage_f : assert (u_dut.u_out.outcome_f == token_outcome_q);
        end
        if (token_stage_q == 4'd7) begin
          a_token_stage_g : assert (u_dut.u_out.outcome_g == token_outcome_q);
        end
        if (token_stage_q > 4'd4) begin
          a_token_kind : assert (outcome_allowed(token_op_q, token_outcome_q));
        end

        // Its one outcome reaches the outputs, and an allocation shows nothing
        if (token_stage_q == 4'(TOKEN_OUT)) begin
          a_token_output :
          assert ((token_outcome_q == OUT_ALLOC) ? evt.count == '0 :
              evt.count != '0 && (evt.count & ~op_counters(
              token_op_q
          )) == '0);
        end
      end
    end
  end

  if (CHECK == 2 || CHECK == 3) begin : g_outcomes
    always_comb begin
      if (rst_n) begin
        // Outputs come only from issued requests, one counter at a time
        a_layout_issued :
        assert (u_dut.cmd_c.valid == issued_q[0] && u_dut.cmd_d.valid == issued_q[1] &&
            (u_dut.outcome_e == OUT_NONE || issued_q[2]) &&
            (u_dut.u_out.outcome_f == OUT_NONE || issued_q[3]) &&
            (u_dut.u_out.outcome_g == OUT_NONE || issued_q[4]));
        a_output_issued :
        assert (issued_q[5] || !(job.valid || meas.valid || evt.valid || evt.count != '0));
        a_output_single : assert ((evt.count & (evt.count - 1'b1)) == '0);
        a_output_counted : assert (!(job.valid || meas.valid || evt.valid) || evt.count != '0);

        // Age-out requests end in an age-out or nothing
        a_internal_outcome :
        assert (!(u_dut.cmd_d.valid && u_dut.cmd_d.internal) ||
            u_dut.outcome_d inside {OUT_NONE, OUT_AGE_TS, OUT_AGE_TPL});
      end
    end
  end

endmodule
