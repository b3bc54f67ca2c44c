// Event queue

module gq_regs_evq
  import gq_pkg::*;
#(
    parameter  int unsigned SOURCES = 6,
    localparam int unsigned COUNT_W = $clog2(EVQ_DEPTH + 1),
    localparam int unsigned DROPS   = SOURCES + 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic      [SOURCES-1:0] src_valid,
    input  gq_event_t [SOURCES-1:0] src_rec,
    input  logic                    pop,
    output gq_event_t               head,
    output logic      [COUNT_W-1:0] count,
    output logic      [  DROPS-1:0] drop
);

  localparam int unsigned RESERVED_W = $bits(src_rec[0].reserved);
  localparam int unsigned REC_W = EVENT_W - RESERVED_W;
  localparam int unsigned ADDR_W = $clog2(EVQ_DEPTH);
  localparam int unsigned SRC_COUNT_W = $clog2(EVQ_SRC_DEPTH + 1);

  logic [SOURCES-1:0]                  fifo_empty;
  logic [SOURCES-1:0]                  fifo_full;
  logic [SOURCES-1:0]                  fifo_drop;
  logic [SOURCES-1:0]                  grant;
  logic [SOURCES-1:0]                  above_q;
  logic [  REC_W-1:0]                  fifo_data    [SOURCES];
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SOURCES-1:0][SRC_COUNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  REC_W-1:0]                  write_rec;
  logic                                write_req;
  logic                                write_act;
  logic                                queue_drop;
  logic                                pop_act;
  logic                                full;
  logic                                bypass;
  logic                                load_pending;
  logic [ ADDR_W-1:0]                  wr_ptr;
  logic [ ADDR_W-1:0]                  rd_ptr;
  logic [  REC_W-1:0]                  ram_rd_data;
  logic [  REC_W-1:0]                  head_q;

  // Source buffers carry only the fields that their source fills
  // Each buffer shifts toward slot 0 on a grant, so its oldest record is always
  // in slot 0 and no read multiplexer is needed. A slot at or above the count
  // holds nothing and takes the presented record in every cycle.
  for (genvar s = 0; s < SOURCES; s++) begin : g_src
    localparam logic [REC_W-1:0] FIELDS = REC_W'(evq_source_fields(s) >> RESERVED_W);
    localparam int unsigned FIELD_W = $countones(FIELDS);

    logic [      FIELD_W-1:0] push_fields;
    logic [        REC_W-1:0] record;
    logic [EVQ_SRC_DEPTH-1:0] load;
    logic [EVQ_SRC_DEPTH-1:0] shift;
    logic [EVQ_SRC_DEPTH-1:0] hold;
    logic [      FIELD_W-1:0] slot_q      [EVQ_SRC_DEPTH];
    logic [      FIELD_W-1:0] above       [EVQ_SRC_DEPTH];
    logic [  SRC_COUNT_W-1:0] held_q;
    logic                     push_act;

    // Pack on entry and place each field back at the queue's write port
    for (genvar b = 0; b < REC_W; b++) begin : g_bit
      if (FIELDS[b]) begin : g_field
        localparam int unsigned INDEX = $countones(FIELDS & ((REC_W'(1) << b) - 1'b1));
        assign push_fields[INDEX] = src_rec[s][RESERVED_W+b];
        assign record[b] = slot_q[0][INDEX];
      end else begin : g_zero
        assign record[b] = 1'b0;
      end
    end

    // Occupancy
    assign fifo_empty[s] = (held_q == '0);
    assign fifo_full[s]  = (held_q == SRC_COUNT_W'(EVQ_SRC_DEPTH));
    assign fifo_count[s] = held_q;
    assign push_act      = src_valid[s] && !fifo_full[s];

    always_ff @(posedge clk) begin
      if (!rst_n) held_q <= '0;
      else held_q <= held_q + SRC_COUNT_W'(push_act) - SRC_COUNT_W'(grant[s]);
    end

    // Choose what each slot takes
    // A grant leaves at most three records, so the top slot always loads on a
    // grant and never shifts. Its shift input is only a placeholder.
    for (genvar i = 0; i < EVQ_SRC_DEPTH; i++) begin : g_slot
      if (i + 1 < EVQ_SRC_DEPTH) begin : g_below
        assign above[i] = slot_q[i+1];
      end else begin : g_top
        assign above[i] = push_fields;
      end

      assign load[i]  = grant[s] ? (held_q <= SRC_COUNT_W'(i + 1)) : (held_q <= SRC_COUNT_W'(i));
      assign shift[i] = grant[s] && !load[i];
      assign hold[i]  = !grant[s] && !load[i];
    end

    // Move the slots
    always_ff @(posedge clk) begin
      for (int i = 0; i < EVQ_SRC_DEPTH; i++) begin
        slot_q[i] <= ({FIELD_W{load[i]}} & push_fields) | ({FIELD_W{shift[i]}} & above[i]) |
            ({FIELD_W{hold[i]}} & slot_q[i]);
      end
    end

    assign fifo_data[s] = record;
    assign fifo_drop[s] = src_valid[s] && fifo_full[s];
  end

  // Pick one waiting source, round robin
  always_comb begin
    logic [SOURCES-1:0] request;
    logic [SOURCES-1:0] request_above;
    logic               found;

    request = ~fifo_empty;
    request_above = request & above_q;
    grant = '0;
    found = 1'b0;
    for (int s = 0; s < SOURCES; s++) begin
      if (request_above[s] && !found) begin
        grant[s] = 1'b1;
        found = 1'b1;
      end
    end
    for (int s = 0; s < SOURCES; s++) begin
      if (request[s] && !found) begin
        grant[s] = 1'b1;
        found = 1'b1;
      end
    end
  end

  // Move the priority past the granted source
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      above_q <= '0;
    end else if (write_req) begin
      for (int s = 0; s < SOURCES; s++) begin
        above_q[s] <= 1'b0;
        for (int t = 0; t < s; t++) begin
          if (grant[t]) above_q[s] <= 1'b1;
        end
      end
    end
  end

  // Select the granted record
  always_comb begin
    write_rec = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (grant[s]) write_rec = write_rec | fifo_data[s];
    end
  end

  // Queue admission
  assign write_req  = |grant;
  assign full       = (count == COUNT_W'(EVQ_DEPTH));
  assign pop_act    = pop && (count != '0);
  assign write_act  = write_req && (!full || pop_act);
  assign queue_drop = write_req && full && !pop_act;
  assign drop       = {queue_drop, fifo_drop};

  // Pointers and count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr       <= '0;
      rd_ptr       <= '0;
      count        <= '0;
      load_pending <= 1'b0;
    end else begin
      if (write_act) wr_ptr <= wr_ptr + 1'b1;
      if (pop_act) rd_ptr <= rd_ptr + 1'b1;
      count        <= count + COUNT_W'(write_act) - COUNT_W'(pop_act);
      load_pending <= pop_act && (count > COUNT_W'(1));
    end
  end

  // Record storage
  gq_ram_1r1w #(
      .WIDTH(REC_W),
      .DEPTH(EVQ_DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (write_act),
      .wr_addr(wr_ptr),
      .wr_data(write_rec),
      .rd_en  (pop_act),
      .rd_addr(rd_ptr + 1'b1),
      .rd_data(ram_rd_data)
  );

  // Keep the head record in flops
  // A pop reads the next record from the RAM, which lands in the head one cycle
  // later. APB leaves a setup phase between two accesses, so no read sees the gap.
  assign bypass = write_act && ((count == '0) || ((count == COUNT_W'(1)) && pop_act));

  always_ff @(posedge clk) begin
    if (bypass) head_q <= write_rec;
    else if (load_pending) head_q <= ram_rd_data;
  end

  assign head = gq_event_t'({head_q, {RESERVED_W{1'b0}}});

endmodule
