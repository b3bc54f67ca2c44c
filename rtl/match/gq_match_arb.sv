// Match request FIFOs and arbiter

module gq_match_arb
  import gq_pkg::*;
  import gq_match_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        rx_valid,
    input  gq_mreq_t                    rx_req,
    input  logic                        tx_valid,
    input  gq_mreq_t                    tx_req,
    input  logic                        fup_valid,
    input  gq_key_t                     fup_key,
    input  logic       [           3:0] fup_slot,
    input  logic                        age_valid,
    input  logic       [   ENTRY_W-1:0] age_index,
    input  logic       [     GEN_W-1:0] age_gen,
    output logic                        age_grant,
    output gq_missue_t                  cmd_b,
    output logic       [REQUESTERS-2:0] fifo_push,
    output logic       [REQUESTERS-2:0] fifo_full,
    output logic       [           4:0] fifo_count  [REQUESTERS-1],
    output logic       [PAYLOAD_AW-1:0] rx_load_addr,
    output logic       [PAYLOAD_AW-1:0] tx_load_addr
);

  localparam int unsigned SOURCES = REQUESTERS - 1;
  localparam int unsigned PICK_W = $clog2(REQUESTERS);
  localparam int unsigned LINK_CNT_W = $clog2(LINK_FIFO_DEPTH + 1);
  localparam int unsigned FUP_CNT_W = $clog2(FUP_FIFO_DEPTH + 1);

  gq_msrc_t                   rx_word;
  gq_msrc_t                   tx_word;
  gq_mtpl_t                   fup_word;
  gq_msrc_t                   rx_head;
  gq_msrc_t                   tx_head;
  gq_mtpl_t                   fup_head;
  gq_mlink_t                  head       [SOURCES];
  logic      [   SOURCES-1:0] fifo_empty;
  logic      [   SOURCES-1:0] fifo_pop;
  logic      [REQUESTERS-1:0] request;
  logic      [    PICK_W-1:0] priority_q;
  logic      [    PICK_W-1:0] pick;
  logic                       any;
  logic      [LINK_CNT_W-1:0] rx_count;
  logic      [LINK_CNT_W-1:0] tx_count;
  logic      [ FUP_CNT_W-1:0] fup_count;

  assign fifo_push[REQ_RX]  = rx_valid;
  assign fifo_push[REQ_TX]  = tx_valid;
  assign fifo_push[REQ_FUP] = fup_valid;

  // Pack the FIFO words. The payload goes to the payload buffer word that
  // the push takes.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic gq_msrc_t pack_source(gq_mreq_t req, logic [PAYLOAD_AW-1:0] addr);
    gq_msrc_t word;
    word.op        = req.op;
    word.key       = req.key;
    word.ts_valid  = req.ts_valid;
    word.load_addr = addr;
    return word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic gq_mlink_t widen_source(gq_msrc_t word, logic load_tx);
    gq_mlink_t link;
    link.op        = word.op;
    link.key       = word.key;
    link.ts_valid  = word.ts_valid;
    link.slot      = '0;
    link.load_tx   = load_tx;
    link.load_addr = word.load_addr;
    return link;
  endfunction

  assign rx_word       = pack_source(rx_req, rx_load_addr);
  assign tx_word       = pack_source(tx_req, tx_load_addr);
  assign fup_word.key  = fup_key;
  assign fup_word.slot = fup_slot;

  // Advance the payload buffer addresses with every accepted push
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_load_addr <= '0;
      tx_load_addr <= '0;
    end else begin
      if (rx_valid && !fifo_full[REQ_RX]) rx_load_addr <= rx_load_addr + 1'b1;
      if (tx_valid && !fifo_full[REQ_TX]) tx_load_addr <= tx_load_addr + 1'b1;
    end
  end

  // Source FIFOs
  gq_fifo #(
      .WIDTH($bits(gq_msrc_t)),
      .DEPTH(LINK_FIFO_DEPTH)
  ) u_rx_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rx_valid),
      .push_data(rx_word),
      .pop      (fifo_pop[REQ_RX]),
      .pop_data (rx_head),
      .empty    (fifo_empty[REQ_RX]),
      .full     (fifo_full[REQ_RX]),
      .count    (rx_count)
  );

  gq_fifo #(
      .WIDTH($bits(gq_msrc_t)),
      .DEPTH(LINK_FIFO_DEPTH)
  ) u_tx_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (tx_valid),
      .push_data(tx_word),
      .pop      (fifo_pop[REQ_TX]),
      .pop_data (tx_head),
      .empty    (fifo_empty[REQ_TX]),
      .full     (fifo_full[REQ_TX]),
      .count    (tx_count)
  );

  gq_fifo #(
      .WIDTH($bits(gq_mtpl_t)),
      .DEPTH(FUP_FIFO_DEPTH)
  ) u_fup_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fup_valid),
      .push_data(fup_word),
      .pop      (fifo_pop[REQ_FUP]),
      .pop_data (fup_head),
      .empty    (fifo_empty[REQ_FUP]),
      .full     (fifo_full[REQ_FUP]),
      .count    (fup_count)
  );

  assign fifo_count[REQ_RX] = 5'(rx_count);
  assign fifo_count[REQ_TX] = 5'(tx_count);
  assign fifo_count[REQ_FUP] = 5'(fup_count);

  // Widen the heads to link words
  assign head[REQ_RX] = widen_source(rx_head, 1'b0);
  assign head[REQ_TX] = widen_source(tx_head, 1'b1);

  always_comb begin
    head[REQ_FUP]      = '0;
    head[REQ_FUP].op   = OP_TEMPLATE;
    head[REQ_FUP].key  = fup_head.key;
    head[REQ_FUP].slot = fup_head.slot;
  end

  assign request = {age_valid, ~fifo_empty};

  // Pick the first requester at or after the priority pointer
  always_comb begin
    logic [PICK_W-1:0] candidate;
    any  = 1'b0;
    pick = priority_q;
    for (int offset = REQUESTERS - 1; offset >= 0; offset--) begin
      candidate = priority_q + PICK_W'(offset);
      if (request[candidate]) begin
        any  = 1'b1;
        pick = candidate;
      end
    end
  end

  for (genvar s = 0; s < SOURCES; s++) begin : g_pop
    assign fifo_pop[s] = any && (pick == PICK_W'(s));
  end

  assign age_grant = any && (pick == PICK_W'(REQ_AGE));

  // Rotate the pointer past the winner
  always_ff @(posedge clk) begin
    if (!rst_n) priority_q <= '0;
    else if (any) priority_q <= pick + 1'b1;
  end

  // Issue register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_b.valid    <= 1'b0;
      cmd_b.internal <= 1'b0;
    end else begin
      cmd_b.valid    <= any;
      cmd_b.internal <= age_grant;
    end
  end

  always_ff @(posedge clk) begin
    cmd_b.index <= age_index;
    cmd_b.gen   <= age_gen;
    case (pick)
      PICK_W'(REQ_RX):  cmd_b.word <= head[REQ_RX];
      PICK_W'(REQ_TX):  cmd_b.word <= head[REQ_TX];
      PICK_W'(REQ_FUP): cmd_b.word <= head[REQ_FUP];
      default:          cmd_b.word <= '0;
    endcase
  end

endmodule
