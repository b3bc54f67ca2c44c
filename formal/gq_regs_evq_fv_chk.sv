// Event queue property checker

module gq_regs_evq_fv_chk
  import gq_pkg::*;
#(
    parameter  int unsigned SOURCES     = 6,
    localparam int unsigned COUNT_W     = $clog2(EVQ_DEPTH + 1),
    localparam int unsigned DROPS       = SOURCES + 1,
    localparam int unsigned SRC_COUNT_W = $clog2(EVQ_SRC_DEPTH + 1),
    localparam gq_event_t   BLANK       = '0,
    localparam int unsigned RECORD_W    = EVENT_W - $bits(BLANK.reserved),
    localparam int unsigned QUIET_MAX   = 32,
    localparam int unsigned DRAIN       = SOURCES * EVQ_SRC_DEPTH
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic      [ SOURCES-1:0]                  src_valid,
    input gq_event_t [ SOURCES-1:0]                  src_rec,
    input logic                                      pop,
    input gq_event_t                                 head,
    input logic      [ COUNT_W-1:0]                  count,
    input logic      [   DROPS-1:0]                  drop,
    input logic      [ SOURCES-1:0]                  fifo_full,
    input logic      [ SOURCES-1:0]                  fifo_empty,
    input logic      [ SOURCES-1:0][SRC_COUNT_W-1:0] fifo_count,
    input logic      [ SOURCES-1:0]                  grant,
    input logic      [RECORD_W-1:0]                  write_rec,
    input logic                                      write_act,
    input logic                                      pop_act
);

  logic        [RECORD_W-1:0] source_model [SOURCES] [$];
  logic        [RECORD_W-1:0] queue_model  [      $];
  logic        [RECORD_W-1:0] queue_head;
  logic        [RECORD_W-1:0] granted_head;
  int unsigned                queue_size;
  logic        [         7:0] balance_q;
  logic        [         7:0] buffered;
  logic        [         5:0] quiet_q;
  logic        [         2:0] wait_q       [SOURCES];
  logic        [ SOURCES-1:0] alone_q;
  logic                       wait_ok;
  logic                       alone_ok;

  // Keep the records of every source buffer and of the queue in order
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SOURCES; s++) source_model[s].delete();
      queue_model.delete();
    end else begin
      if (pop_act && queue_model.size() != 0) queue_model.pop_front();
      for (int s = 0; s < SOURCES; s++) begin
        if (grant[s] && source_model[s].size() != 0) begin
          if (write_act) queue_model.push_back(source_model[s][0]);
          source_model[s].pop_front();
        end
        if (src_valid[s] && !fifo_full[s])
          source_model[s].push_back(src_rec[s][EVENT_W-1-:RECORD_W]);
      end
    end
  end

  always_comb begin
    queue_head   = (queue_model.size() != 0) ? queue_model[0] : '0;
    queue_size   = queue_model.size();
    granted_head = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (grant[s] && source_model[s].size() != 0) granted_head = source_model[s][0];
    end
  end

  // Count records presented, popped and dropped
  always_comb begin
    buffered = '0;
    for (int s = 0; s < SOURCES; s++) buffered = buffered + 8'(fifo_count[s]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      balance_q <= '0;
      quiet_q   <= 6'(QUIET_MAX);
    end else begin
      balance_q <= balance_q + 8'($countones(src_valid)) - 8'(pop_act) - 8'($countones(drop));
      if (src_valid != '0) quiet_q <= 6'd1;
      else if (quiet_q != 6'(QUIET_MAX)) quiet_q <= quiet_q + 1'b1;
    end
  end

  // Count waits without a grant, and note the sources that have presented alone
  always_ff @(posedge clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      if (!rst_n || fifo_empty[s] || grant[s]) wait_q[s] <= '0;
      else wait_q[s] <= wait_q[s] + 1'b1;
      if (!rst_n) alone_q[s] <= 1'b1;
      else if ((src_valid & ~(SOURCES'(1) << s)) != '0) alone_q[s] <= 1'b0;
    end
  end

  always_comb begin
    wait_ok  = 1'b1;
    alone_ok = 1'b1;
    for (int s = 0; s < SOURCES; s++) begin
      if (32'(wait_q[s]) >= SOURCES) wait_ok = 1'b0;
      if (alone_q[s] && 32'(fifo_count[s]) > 1) alone_ok = 1'b0;
    end
  end

  // Every record is buffered, queued, popped or dropped with a drop pulse
  a_account :
  assert property (@(posedge clk) disable iff (!rst_n) balance_q == 8'(count) + buffered);

  a_quiet_account :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(quiet_q) >= QUIET_MAX |-> balance_q == 8'(count));

  a_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffered != '0 |-> 32'(buffered) + 32'(quiet_q) <= DRAIN + 1);

  // Records of one source leave in order and unchanged, and the head is shown at once
  a_source_order :
  assert property (@(posedge clk) disable iff (!rst_n) write_act |-> write_rec == granted_head);

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) count != '0 && !$past(
      pop_act
  ) |-> head[EVENT_W-1-:RECORD_W] == queue_head);

  a_tracked_held :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) == queue_size);

  a_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n) head.reserved == '0);

  // Pop of an empty queue is ignored
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(
      count
  ) + COUNT_W'($past(
      write_act
  )) - COUNT_W'($past(
      pop && count != '0
  )));

  // Round robin serves a waiting buffer within one turn
  a_wait :
  assert property (@(posedge clk) disable iff (!rst_n) wait_ok);

  // A source alone never fills its buffer
  a_alone :
  assert property (@(posedge clk) disable iff (!rst_n) alone_ok);

endmodule
