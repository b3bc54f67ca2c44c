// Match store formal harness

module gq_match_fv
  import gq_pkg::*;
  import gq_match_pkg::*;
#(
    parameter  int unsigned CHECK   = 0,
    localparam int unsigned SLOT_W  = $clog2(TEMPLATE_SLOTS),
    localparam int unsigned COUNT_W = ENTRY_W + 1
) (
    input logic     clk,
    input logic     rst_n,
    input gq_role_e role,
    input logic     rx_valid,
    input gq_mreq_t rx_value,
    input logic     tx_valid,
    input gq_mreq_t tx_value,
    input logic     fup_valid,
    input gq_mreq_t fup_value
);

  gq_cfg_if cfg ();
  gq_mreq_if rx_req ();
  gq_mreq_if tx_req ();
  gq_mreq_if fup_req ();
  gq_job_if job ();
  gq_meas_if meas ();
  gq_evt_if evt ();

  logic                         init_q = 1'b1;
  gq_cfg_t                      cfg_const;
  gq_cfg_t                      cfg_value;
  logic    [       ENTRY_W-1:0] first_q;
  logic    [       ENTRY_W-1:0] second_q;
  logic    [ STORE_ENTRIES-1:0] valid_q;
  logic    [ STORE_ENTRIES-1:0] tpl_q;
  logic    [ STORE_ENTRIES-1:0] alloc_now;
  logic    [ STORE_ENTRIES-1:0] free_now;
  logic    [ STORE_ENTRIES-1:0] write_now;
  gq_key_t                      first_key;
  gq_key_t                      second_key;
  logic    [       COUNT_W-1:0] entries_q;
  logic    [TEMPLATE_SLOTS-1:0] owned_q;
  logic    [        SLOT_W-1:0] slot_q        [STORE_ENTRIES];
  logic                         fup_push;
  logic                         fup_full;

  gq_match u_dut (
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

  // Sources pair each operation with its classes, and the engine asks once per slot
  always_comb begin
    if (rst_n && rx_valid) begin
      assume ((rx_value.op == OP_TS_INSERT &&
               (rx_value.key.mcls == CLS_SYNC_RX || rx_value.key.mcls == CLS_DREQ_RX)) ||
              (rx_value.op == OP_LOOKUP &&
               (rx_value.key.mcls == CLS_SYNC_RX || rx_value.key.mcls == CLS_DREQ_TX)));
    end
    if (rst_n && tx_valid) begin
      assume (tx_value.op == OP_TS_INSERT &&
              (tx_value.key.mcls == CLS_SYNC_TX || tx_value.key.mcls == CLS_DREQ_TX));
    end
    if (rst_n && fup_valid) begin
      assume (fup_value.op == OP_TEMPLATE && !owned_q[fup_value.slot[SLOT_W-1:0]] &&
              (fup_value.key.mcls == CLS_SYNC_TX || fup_value.key.mcls == CLS_DREQ_RX));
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

  // Pick two entries and the configuration once, as registers without reset that never
  // change. The role follows its input, so flushes can start in any cycle.
  always_ff @(posedge clk) begin
    first_q   <= first_q;
    second_q  <= second_q;
    cfg_const <= cfg_const;
  end

  always_comb begin
    cfg_value      = cfg_const;
    cfg_value.role = role;
    assume (cfg_const.age_tick < 32'd4 && cfg_const.age_limit < 8'd4);
  end

  // Look into the store
  assign valid_q    = u_dut.valid_q;
  assign tpl_q      = u_dut.tpl_q;
  assign alloc_now  = u_dut.alloc_now;
  assign free_now   = u_dut.free_now;
  assign write_now  = u_dut.write_now;
  assign fup_push   = u_dut.fifo_push[REQ_FUP];
  assign fup_full   = u_dut.fifo_full[REQ_FUP];

  // A key is written one cycle after its allocation, so take it from the write stage then
  assign first_key  = u_dut.alloc_e_q[first_q] ? u_dut.key_e : u_dut.key_q[first_q];
  assign second_key = u_dut.alloc_e_q[second_q] ? u_dut.key_e : u_dut.key_q[second_q];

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

  // Track the slot of every template entry
  always_ff @(posedge clk) begin
    for (int e = 0; e < STORE_ENTRIES; e++) begin
      if (write_now[e] && u_dut.cmd_d.req.op == OP_TEMPLATE) begin
        slot_q[e] <= u_dut.cmd_d.req.slot[SLOT_W-1:0];
      end
    end
  end

  // Check the keys and entries in one run and the template slots in another
  if (CHECK == 0) begin : g_entries
    always_comb begin
      if (rst_n) begin
        // No two valid entries hold one key
        a_unique_key :
        assert (first_q == second_q || !valid_q[first_q] || !valid_q[second_q] ||
            first_key != second_key);

        // Allocate only free entries, free only valid ones, and count what is held
        a_alloc_free :
        assert ((alloc_now & (alloc_now - 1'b1)) == '0 && (alloc_now & valid_q) == '0);
        a_free_valid : assert ((free_now & (free_now - 1'b1)) == '0 && (free_now & ~valid_q) == '0);
        a_entry_count : assert (COUNT_W'($countones(valid_q)) == entries_q);
      end
    end
  end else begin : g_slots
    always_comb begin
      if (rst_n) begin
        // Each template slot is held by at most one entry, only while it is owned,
        // and answered by one job
        a_slot_single :
        assert (first_q == second_q || !(valid_q[first_q] && tpl_q[first_q]) ||
            !(valid_q[second_q] && tpl_q[second_q]) || slot_q[first_q] != slot_q[second_q]);
        a_slot_owned : assert (!(valid_q[first_q] && tpl_q[first_q]) || owned_q[slot_q[first_q]]);
        a_slot_job : assert (!job.valid || owned_q[job.job.slot]);
        a_engine_room : assert (!(fup_push && fup_full));
      end
    end
  end

endmodule
