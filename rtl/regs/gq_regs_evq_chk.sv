// Event queue checker

module gq_regs_evq_chk
  import gq_pkg::*;
#(
    parameter  int unsigned SOURCES     = 6,
    localparam int unsigned COUNT_W     = $clog2(EVQ_DEPTH + 1),
    localparam int unsigned SRC_COUNT_W = $clog2(EVQ_SRC_DEPTH + 1),
    localparam gq_event_t   BLANK       = '0,
    localparam int unsigned RESERVED_W  = $bits(BLANK.reserved)
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic      [SOURCES-1:0]                  src_valid,
    input gq_event_t [SOURCES-1:0]                  src_rec,
    input logic      [SOURCES-1:0]                  fifo_empty,
    input logic      [SOURCES-1:0]                  fifo_full,
    input logic      [SOURCES-1:0][SRC_COUNT_W-1:0] fifo_count,
    input logic      [SOURCES-1:0]                  grant,
    input logic      [COUNT_W-1:0]                  count,
    input logic                                     write_req,
    input logic                                     write_act,
    input logic                                     pop_act,
    input logic                                     queue_drop,
    input logic                                     full
);

  // Queue occupancy
  a_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(EVQ_DEPTH));

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (count == $past(
      count
  ) + COUNT_W'($past(
      write_act
  )) - COUNT_W'($past(
      pop_act
  ))));

  // Admission
  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) write_act |-> (!full || pop_act));

  a_drop_only_full :
  assert property (@(posedge clk) disable iff (!rst_n) queue_drop |-> (full && !pop_act));

  a_record_kept_or_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) write_req |-> (write_act != queue_drop));

  // Arbiter
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_grant_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & fifo_empty) == '0);

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) (~fifo_empty != '0) |-> (grant != '0));

  // Source buffers
  for (genvar s = 0; s < SOURCES; s++) begin : g_src
    localparam logic [EVENT_W-1:0] OUTSIDE = ~evq_source_fields(
        s
    ) & {{(EVENT_W - RESERVED_W) {1'b1}}, {RESERVED_W{1'b0}}};

    // A source fills only the fields that its buffer carries
    a_fields_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        src_valid[s] |-> (src_rec[s] & OUTSIDE) == '0);

    a_depth :
    assert property (@(posedge clk) disable iff (!rst_n)
        fifo_count[s] <= SRC_COUNT_W'(EVQ_SRC_DEPTH));

    a_push_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        (src_valid[s] && !fifo_full[s]) |=> !fifo_empty[s]);

    a_fifo_step :
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (fifo_count[s] == $past(
        fifo_count[s]
    ) + SRC_COUNT_W'($past(
        src_valid[s] && !fifo_full[s]
    )) - SRC_COUNT_W'($past(
        grant[s]
    ))));
  end

endmodule
