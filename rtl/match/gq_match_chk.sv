// Match store checker

// The checker reads whole structs and uses a few fields of each
/* verilator lint_off UNUSEDSIGNAL */
module gq_match_chk
  import gq_pkg::*;
  import gq_match_pkg::*;
#(
    parameter  int unsigned ENTRIES = STORE_ENTRIES,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input logic                        clk,
    input logic                        rst_n,
    input gq_mreq_t                    rx_value,
    input gq_mreq_t                    tx_value,
    input gq_missue_t                  cmd_b,
    input gq_mcmd_t                    cmd_c,
    input gq_mcmd_t                    cmd_d,
    input gq_mreq_t                    fup_other,
    input logic       [REQUESTERS-2:0] fifo_push,
    input logic       [REQUESTERS-2:0] fifo_full,
    input logic       [           4:0] fifo_count  [REQUESTERS-1],
    input logic       [   ENTRIES-1:0] valid_q,
    input logic       [   ENTRIES-1:0] tpl_q,
    input gq_key_t                     key_q       [     ENTRIES],
    input logic       [   ENTRIES-1:0] alloc_e_q,
    input gq_key_t                     key_e,
    input logic       [   ENTRIES-1:0] hit_vec,
    input logic                        any_hit,
    input logic       [   INDEX_W-1:0] hit_index,
    input logic       [   INDEX_W-1:0] target_index,
    input gq_mout_e                    outcome_d,
    input logic       [   ENTRIES-1:0] alloc_now,
    input logic       [   ENTRIES-1:0] free_now,
    input logic       [   ENTRIES-1:0] write_now,
    input logic                        job_valid,
    input gq_job_t                     job_data,
    input logic                        meas_valid,
    input logic                        evt_valid,
    input gq_event_t                   evt_rec,
    input logic       [     CNT_N-1:0] evt_count
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam logic [2:0] OUT_DELAY = 3'd4;
  localparam int unsigned COUNT_W = INDEX_W + 1;
  localparam int unsigned SOURCES = REQUESTERS - 1;

  // Decision to job output
  localparam int unsigned JOB_STAGES = 4;

  logic                          duplicate_key;
  gq_key_t                       entry_key        [       ENTRIES];
  logic                          shared_slot;
  logic                          unowned_slot;
  logic     [       COUNT_W-1:0] entries_q;
  logic     [TEMPLATE_SLOTS-1:0] owned_q;
  logic     [               3:0] slot_q           [       ENTRIES];
  logic                          issue_template;
  logic                          issue_lookup;
  logic                          output_free;
  logic     [               2:0] settled_q;
  logic     [       SOURCES-1:0] push_ok;
  gq_mreq_t                      pushed           [       SOURCES];
  gq_mreq_t                      queue            [       SOURCES] [$];
  logic     [               4:0] prev_count_q     [       SOURCES];
  logic     [       SOURCES-1:0] prev_push_q;
  logic                          popped_q;
  logic     [       SOURCES-1:0] popped;
  logic     [               1:0] issue_source;
  /* verilator lint_off UNUSEDSIGNAL */
  gq_mreq_t                      queue_front;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          job_expect_valid;
  logic     [               3:0] job_expect_slot;
  logic     [    JOB_STAGES-1:0] job_pipe_valid_q;
  logic     [               3:0] job_pipe_slot_q  [    JOB_STAGES];
  logic     [TEMPLATE_SLOTS-1:0] held_q;
  logic     [               7:0] holders          [TEMPLATE_SLOTS];
  logic                          holders_exact;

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

  // Source FIFOs never overflow
  for (genvar s = 0; s < SOURCES; s++) begin : g_fifo
    a_fifo_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_push[s] |-> !fifo_full[s]);
  end

  // No two valid entries hold one key. A key is written one cycle after its
  // allocation, so take it from the write stage in that cycle.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) entry_key[e] = alloc_e_q[e] ? key_e : key_q[e];
    duplicate_key = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = i + 1; j < ENTRIES; j++) begin
        if (valid_q[i] && valid_q[j] && (entry_key[i] == entry_key[j])) duplicate_key = 1'b1;
      end
    end
  end

  a_unique_key :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate_key);

  // The hit vector, its index and the allocated entry agree
  a_hit_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_d.valid && !cmd_d.internal |-> hit_vec == (any_hit ? ENTRIES'(1) << hit_index : '0));

  a_alloc_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      outcome_d == OUT_ALLOC |-> alloc_now == ENTRIES'(1) << target_index);

  // Skip the first cycle after reset, in which the hit vector still comes from a compare stage
  // that reset does not clear
  a_hit_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) settled_q != '0 |-> $onehot0(hit_vec));

  // Allocate only free entries and free only valid ones
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      alloc_now
  ) && ((alloc_now & valid_q) == '0));

  a_free_valid :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      free_now
  ) && ((free_now & ~valid_q) == '0));

  // Count allocations minus frees
  always_ff @(posedge clk) begin
    if (!rst_n) entries_q <= '0;
    else entries_q <= entries_q + COUNT_W'($countones(alloc_now)) - COUNT_W'($countones(free_now));
  end

  a_entry_count :
  assert property (@(posedge clk) disable iff (!rst_n) COUNT_W'($countones(valid_q)) == entries_q);

  // Every free leaves as a job, a measurement or an event
  assign output_free = (job_valid && !job_data.drop) || meas_valid ||
      (evt_valid && (evt_rec.kind == EV_TIMEOUT) && evt_rec.ts_valid) ||
      (evt_valid && (evt_rec.kind == EV_ORPHAN_TEMPLATE));

  // Skip the first cycles after reset, whose history lies inside the reset
  always_ff @(posedge clk) begin
    if (!rst_n) settled_q <= '0;
    else if (settled_q != OUT_DELAY) settled_q <= settled_q + 1'b1;
  end

  a_free_output :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled_q == OUT_DELAY |-> output_free == $past(
      |free_now, 4
  ));

  // Legal requests from the sources
  assign issue_template = cmd_b.valid && !cmd_b.internal && (cmd_b.word.op == OP_TEMPLATE);
  assign issue_lookup   = cmd_b.valid && !cmd_b.internal && (cmd_b.word.op == OP_LOOKUP);

  a_legal_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_b.valid && !cmd_b.internal |-> cmd_b.word.op != 2'd3);

  a_engine_template :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_push[REQ_FUP] |-> fup_other.op == OP_TEMPLATE);

  a_template_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_template |-> (cmd_b.word.key.mcls == CLS_SYNC_TX) || (cmd_b.word.key.mcls == CLS_DREQ_RX));

  a_lookup_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_lookup |-> (cmd_b.word.key.mcls == CLS_SYNC_RX) || (cmd_b.word.key.mcls == CLS_DREQ_TX));

  // A slot is owned from its template request until its one job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else begin
      owned_q <= (owned_q & ~(job_valid ? TEMPLATE_SLOTS'(1) << job_data.slot : '0)) |
          (issue_template ? TEMPLATE_SLOTS'(1) << cmd_b.word.slot : '0);
    end
  end

  a_slot_request :
  assert property (@(posedge clk) disable iff (!rst_n) issue_template |-> !owned_q[cmd_b.word.slot]);

  a_slot_job :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> owned_q[job_data.slot]);

  // Track the slot of every template entry
  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (write_now[e] && (cmd_d.req.op == OP_TEMPLATE)) slot_q[e] <= cmd_d.req.slot;
    end
  end

  always_comb begin
    shared_slot  = 1'b0;
    unowned_slot = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (valid_q[i] && tpl_q[i] && !owned_q[slot_q[i]]) unowned_slot = 1'b1;
      for (int j = i + 1; j < ENTRIES; j++) begin
        if (valid_q[i] && tpl_q[i] && valid_q[j] && tpl_q[j] && (slot_q[i] == slot_q[j])) begin
          shared_slot = 1'b1;
        end
      end
    end
  end

  a_slot_single :
  assert property (@(posedge clk) disable iff (!rst_n) !shared_slot && !unowned_slot);

  // Model each source FIFO as a queue of the requests it accepted
  always_comb begin
    for (int s = 0; s < SOURCES; s++) push_ok[s] = fifo_push[s] && !fifo_full[s];
    pushed[REQ_RX]  = rx_value;
    pushed[REQ_TX]  = tx_value;
    pushed[REQ_FUP] = fup_other;
  end

  // A pop shows one cycle later as a count that fell short of the pushes, and
  // its word is in the issue register in that cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SOURCES; s++) queue[s].delete();
      popped_q <= '0;
    end else begin
      for (int s = 0; s < SOURCES; s++) begin
        prev_count_q[s] <= fifo_count[s];
        prev_push_q[s]  <= push_ok[s];
      end
      popped_q <= 1'b1;
      for (int s = 0; s < SOURCES; s++) begin
        if (popped[s] && queue[s].size() != 0) void'(queue[s].pop_front());
        if (push_ok[s]) queue[s].push_back(pushed[s]);
      end
    end
  end

  always_comb begin
    issue_source = '0;
    popped = '0;
    for (int s = 0; s < SOURCES; s++) begin
      popped[s] = popped_q && (fifo_count[s] != prev_count_q[s] + 5'(prev_push_q[s]));
      if (popped[s]) issue_source = 2'(s);
    end
    queue_front = '0;
    if (popped != '0 && queue[issue_source].size() != 0) queue_front = queue[issue_source][0];
  end

  // Requests leave their FIFO one at a time, in order and unchanged
  a_issue_order :
  assert property (@(posedge clk) disable iff (!rst_n) popped != '0 |-> $onehot(
      popped
  ) && cmd_b.valid && !cmd_b.internal && queue[issue_source].size() != 0 && cmd_b.word.op ==
      queue_front.op && cmd_b.word.key == queue_front.key && cmd_b.word.slot == queue_front.slot);

  a_issue_popped :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_b.valid && !cmd_b.internal |-> popped != '0);

  // Every request is decided with one outcome of its own kind
  a_request_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_d.valid && !cmd_d.internal |-> outcome_allowed(
      cmd_d.req.op, outcome_d
  ));

  a_internal_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_d.valid && cmd_d.internal |-> outcome_d inside {OUT_NONE, OUT_AGE_TS, OUT_AGE_TPL});

  // The outcome reaches the outputs four cycles after the decision, and an
  // allocation shows nothing
  a_outcome_output :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_d.valid && !cmd_d.internal |-> ##4
      ($past(
      outcome_d, 4
  ) == OUT_ALLOC) ? evt_count == '0 : (evt_count != '0 && (evt_count & ~op_counters(
      $past(cmd_d.req.op, 4)
  )) == '0));

  // Outputs come only from issued requests, one counter at a time
  a_output_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid || meas_valid || evt_valid || evt_count != '0 |-> $past(
      cmd_b.valid, 6
  ));

  a_output_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(evt_count));

  a_output_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid || meas_valid || evt_valid |-> evt_count != '0);

  // Follow the slot that each decision sends to a job
  always_comb begin
    job_expect_valid = 1'b1;
    job_expect_slot  = cmd_d.req.slot;
    case (outcome_d)
      OUT_FILL_TS, OUT_DUP_TPL: job_expect_slot = slot_q[hit_index];
      OUT_AGE_TPL: job_expect_slot = slot_q[INDEX_W'(cmd_d.index)];
      OUT_FILL_TPL, OUT_FULL_TPL: job_expect_slot = cmd_d.req.slot;
      default: job_expect_valid = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_pipe_valid_q <= '0;
    end else begin
      job_pipe_valid_q <= {job_pipe_valid_q[JOB_STAGES-2:0], job_expect_valid};
    end
    job_pipe_slot_q[0] <= job_expect_slot;
    for (int k = 1; k < JOB_STAGES; k++) job_pipe_slot_q[k] <= job_pipe_slot_q[k-1];
  end

  a_job_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid == job_pipe_valid_q[JOB_STAGES-1] &&
      (!job_valid || job_data.slot == job_pipe_slot_q[JOB_STAGES-1]));

  // A slot is held from its engine request until its job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= (held_q & ~(job_valid ? TEMPLATE_SLOTS'(1) << job_data.slot : '0)) |
          (push_ok[REQ_FUP] ? TEMPLATE_SLOTS'(1) << fup_other.slot : '0);
    end
  end

  a_slot_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_push[REQ_FUP] |-> !held_q[fup_other.slot]);

  // Count every holder of each slot: entries, engine requests waiting or in
  // the request stages, jobs on their way and the job output. The model drops
  // a popped request at the end of the cycle in which it is issued, so skip it
  // here.
  always_comb begin
    for (int t = 0; t < TEMPLATE_SLOTS; t++) holders[t] = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (valid_q[e] && tpl_q[e]) holders[slot_q[e]] = holders[slot_q[e]] + 1'b1;
    end
    for (int i = int'(popped[REQ_FUP]); i < queue[REQ_FUP].size(); i++) begin
      holders[queue[REQ_FUP][i].slot] = holders[queue[REQ_FUP][i].slot] + 1'b1;
    end
    if (cmd_b.valid && !cmd_b.internal && cmd_b.word.op == OP_TEMPLATE) begin
      holders[cmd_b.word.slot] = holders[cmd_b.word.slot] + 1'b1;
    end
    if (cmd_c.valid && !cmd_c.internal && cmd_c.req.op == OP_TEMPLATE) begin
      holders[cmd_c.req.slot] = holders[cmd_c.req.slot] + 1'b1;
    end
    if (cmd_d.valid && !cmd_d.internal && cmd_d.req.op == OP_TEMPLATE) begin
      holders[cmd_d.req.slot] = holders[cmd_d.req.slot] + 1'b1;
    end
    for (int k = 0; k < JOB_STAGES - 1; k++) begin
      if (job_pipe_valid_q[k]) holders[job_pipe_slot_q[k]] = holders[job_pipe_slot_q[k]] + 1'b1;
    end
    if (job_valid) holders[job_data.slot] = holders[job_data.slot] + 1'b1;
    holders_exact = 1'b1;
    for (int t = 0; t < TEMPLATE_SLOTS; t++) begin
      if (holders[t] != 8'(held_q[t])) holders_exact = 1'b0;
    end
  end

  a_slot_holders :
  assert property (@(posedge clk) disable iff (!rst_n) holders_exact);

endmodule
