// Follow-up and response engine checker

module gq_fup_chk
  import gq_pkg::*;
#(
    localparam int unsigned SLOT_W = $clog2(TEMPLATE_SLOTS)
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic         [TEMPLATE_SLOTS-1:0] free_q,
    input logic                              alloc_ok_q,
    input logic         [        SLOT_W-1:0] alloc_slot_q,
    input logic                              alloc_take,
    input logic                              fill_release,
    input logic         [        SLOT_W-1:0] fill_slot,
    input logic                              mreq_valid,
    input logic         [        SLOT_W-1:0] mreq_slot,
    input gq_op_e                            mreq_op,
    input logic                              job_valid,
    input logic                              job_drop,
    input logic         [        SLOT_W-1:0] job_slot,
    input gq_mclass_e                        job_mcls,
    input logic                              send_release,
    input logic         [        SLOT_W-1:0] send_slot,
    input logic                              jobs_push,
    input logic                              jobs_full,
    input logic                              out_push,
    input logic                              out_full,
    input logic                              inj_valid,
    input logic                              inj_ready,
    input logic         [        DATA_W-1:0] inj_data,
    input logic         [        KEEP_W-1:0] inj_keep,
    input logic                              inj_last,
    input gq_inj_desc_t                      inj_desc,
    input logic                              evt_valid,
    input gq_event_e                         evt_kind,
    input logic         [         CNT_N-1:0] evt_count
);

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_FILL,
    SLOT_WAIT,
    SLOT_SEND
  } slot_state_e;

  slot_state_e                      slot_state  [TEMPLATE_SLOTS];
  slot_state_e                      slot_next   [TEMPLATE_SLOTS];
  logic        [TEMPLATE_SLOTS-1:0] shadow_free;
  logic        [         CNT_N-1:0] drop_count;

  // Follow every slot through its life
  always_comb begin
    for (int unsigned s = 0; s < TEMPLATE_SLOTS; s++) begin
      slot_next[s] = slot_state[s];
      if (alloc_take && alloc_slot_q == SLOT_W'(s)) slot_next[s] = SLOT_FILL;
      if (fill_release && fill_slot == SLOT_W'(s)) slot_next[s] = SLOT_FREE;
      if (mreq_valid && mreq_slot == SLOT_W'(s)) slot_next[s] = SLOT_WAIT;
      if (job_valid && job_slot == SLOT_W'(s)) begin
        slot_next[s] = job_drop ? SLOT_FREE : SLOT_SEND;
      end
      if (send_release && send_slot == SLOT_W'(s)) slot_next[s] = SLOT_FREE;
      shadow_free[s] = slot_state[s] == SLOT_FREE;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < TEMPLATE_SLOTS; s++) begin
      if (!rst_n) slot_state[s] <= SLOT_FREE;
      else slot_state[s] <= slot_next[s];
    end
  end

  // Free list matches the slot lives
  a_free_list :
  assert property (@(posedge clk) disable iff (!rst_n) free_q == shadow_free);

  a_alloc_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_ok_q == (|free_q) && (!alloc_ok_q || free_q[alloc_slot_q]));

  // Each slot is taken only while free and handed on only by its owner
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_take |-> slot_state[alloc_slot_q] == SLOT_FREE);

  a_fill_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_release |-> slot_state[fill_slot] == SLOT_FILL ||
      (alloc_take && alloc_slot_q == fill_slot));

  a_request_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_valid |-> slot_state[mreq_slot] == SLOT_FILL && mreq_op == OP_TEMPLATE);

  a_job_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> slot_state[job_slot] == SLOT_WAIT);

  a_job_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_drop |-> job_mcls == CLS_SYNC_TX || job_mcls == CLS_DREQ_RX);

  a_send_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_release |-> slot_state[send_slot] == SLOT_SEND);

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_release && job_valid && job_drop |-> send_slot != job_slot);

  // Queues never overflow
  a_jobs_room :
  assert property (@(posedge clk) disable iff (!rst_n) jobs_push |-> !jobs_full);

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> !out_full);

  // Injected beats hold until taken
  a_inj_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      inj_valid && !inj_ready |=> inj_valid && $stable(
      inj_data
  ) && $stable(
      inj_keep
  ) && $stable(
      inj_last
  ) && $stable(
      inj_desc
  ));

  a_inj_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
      inj_valid |-> inj_keep[0] && (inj_last || inj_keep == '1));

  // Drop records come with their counter pulse
  always_comb begin
    drop_count                    = '0;
    drop_count[CNT_TEMPLATE_DROP] = evt_valid;
  end

  a_evt_count :
  assert property (@(posedge clk) disable iff (!rst_n) evt_count == drop_count);

  a_evt_kind :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid |-> evt_kind == EV_TEMPLATE_DROP);

endmodule
