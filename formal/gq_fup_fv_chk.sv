// Template slot property checker

module gq_fup_fv_chk
  import gq_pkg::*;
#(
    localparam int unsigned SLOT_W    = $clog2(TEMPLATE_SLOTS),
    localparam int unsigned JOB_CNT_W = $clog2(TEMPLATE_SLOTS + 1),
    localparam int unsigned STALL_MAX = TEMPLATE_BEATS
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 job_valid,
    input logic                 job_drop,
    input logic [   SLOT_W-1:0] job_slot,
    input logic                 send_release,
    input logic [   SLOT_W-1:0] send_slot,
    input logic [JOB_CNT_W-1:0] jobs_count,
    input logic                 jobs_empty,
    input logic                 inj_ready
);

  logic [TEMPLATE_SLOTS-1:0] sending_q;
  logic [TEMPLATE_SLOTS-1:0] sending_d;
  logic [               4:0] stall_q;

  // Note the slots whose job waits in the queue
  always_comb begin
    sending_d = sending_q;
    if (job_valid) sending_d[job_slot] = !job_drop;
    if (send_release) sending_d[send_slot] = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) sending_q <= '0;
    else sending_q <= sending_d;
  end

  // Count cycles in which a queued job waits on a ready merge without finishing
  always_ff @(posedge clk) begin
    if (!rst_n || !inj_ready || jobs_empty || send_release) stall_q <= '0;
    else if (stall_q != '1) stall_q <= stall_q + 1'b1;
  end

  // The job queue holds each sending slot exactly once
  a_jobs_exact :
  assert property (@(posedge clk) disable iff (!rst_n) jobs_count == JOB_CNT_W'($countones(
      sending_q
  )));

  // A queued job finishes within a bound while the merge is ready
  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(stall_q) <= STALL_MAX);

endmodule
