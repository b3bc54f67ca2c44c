// Match store checker

// The checker reads whole structs and uses a few fields of each
/* verilator lint_off UNUSEDSIGNAL */
module gq_match_chk
  import gq_pkg::*;
  import gq_match_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input gq_missue_t                     cmd_b,
    input gq_mcmd_t                       cmd_d,
    input gq_mreq_t                       fup_other,
    input logic       [   REQUESTERS-2:0] fifo_push,
    input logic       [   REQUESTERS-2:0] fifo_full,
    input logic       [STORE_ENTRIES-1:0] valid_q,
    input logic       [STORE_ENTRIES-1:0] tpl_q,
    input gq_key_t                        key_q       [STORE_ENTRIES],
    input logic       [STORE_ENTRIES-1:0] alloc_e_q,
    input gq_key_t                        key_e,
    input logic       [STORE_ENTRIES-1:0] hit_vec,
    input logic                           any_hit,
    input logic       [      ENTRY_W-1:0] hit_index,
    input logic       [      ENTRY_W-1:0] target_index,
    input gq_mout_e                       outcome_d,
    input logic       [STORE_ENTRIES-1:0] alloc_now,
    input logic       [STORE_ENTRIES-1:0] free_now,
    input logic       [STORE_ENTRIES-1:0] write_now,
    input logic                           job_valid,
    input gq_job_t                        job_data,
    input logic                           meas_valid,
    input logic                           evt_valid,
    input gq_event_t                      evt_rec
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam logic [2:0] OUT_DELAY = 3'd4;
  localparam int unsigned COUNT_W = ENTRY_W + 1;

  logic                         duplicate_key;
  gq_key_t                      entry_key      [STORE_ENTRIES];
  logic                         shared_slot;
  logic                         unowned_slot;
  logic    [       COUNT_W-1:0] entries_q;
  logic    [TEMPLATE_SLOTS-1:0] owned_q;
  logic    [               3:0] slot_q         [STORE_ENTRIES];
  logic                         issue_template;
  logic                         issue_lookup;
  logic                         output_free;
  logic    [               2:0] settled_q;

  // Source FIFOs never overflow
  for (genvar s = 0; s < REQUESTERS - 1; s++) begin : g_fifo
    a_fifo_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_push[s] |-> !fifo_full[s]);
  end

  // No two valid entries hold one key. A key is written one cycle after its
  // allocation, so take it from the write stage in that cycle.
  always_comb begin
    for (int e = 0; e < STORE_ENTRIES; e++) entry_key[e] = alloc_e_q[e] ? key_e : key_q[e];
    duplicate_key = 1'b0;
    for (int i = 0; i < STORE_ENTRIES; i++) begin
      for (int j = i + 1; j < STORE_ENTRIES; j++) begin
        if (valid_q[i] && valid_q[j] && (entry_key[i] == entry_key[j])) duplicate_key = 1'b1;
      end
    end
  end

  a_unique_key :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate_key);

  // The hit vector, its index and the allocated entry agree
  a_hit_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_d.valid && !cmd_d.internal |-> hit_vec == (any_hit ? STORE_ENTRIES'(1) << hit_index : '0));

  a_alloc_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      outcome_d == OUT_ALLOC |-> alloc_now == STORE_ENTRIES'(1) << target_index);

  a_hit_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hit_vec));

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
    for (int e = 0; e < STORE_ENTRIES; e++) begin
      if (write_now[e] && (cmd_d.req.op == OP_TEMPLATE)) slot_q[e] <= cmd_d.req.slot;
    end
  end

  always_comb begin
    shared_slot  = 1'b0;
    unowned_slot = 1'b0;
    for (int i = 0; i < STORE_ENTRIES; i++) begin
      if (valid_q[i] && tpl_q[i] && !owned_q[slot_q[i]]) unowned_slot = 1'b1;
      for (int j = i + 1; j < STORE_ENTRIES; j++) begin
        if (valid_q[i] && tpl_q[i] && valid_q[j] && tpl_q[j] && (slot_q[i] == slot_q[j])) begin
          shared_slot = 1'b1;
        end
      end
    end
  end

  a_slot_single :
  assert property (@(posedge clk) disable iff (!rst_n) !shared_slot && !unowned_slot);

endmodule
