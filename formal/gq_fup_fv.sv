// Template slot formal harness

module gq_fup_fv
  import gq_pkg::*;
#(
    localparam int unsigned SLOT_W    = $clog2(TEMPLATE_SLOTS),
    localparam int unsigned JOB_CNT_W = $clog2(TEMPLATE_SLOTS + 1),
    localparam int unsigned STALL_MAX = TEMPLATE_BEATS
) (
    input logic                   clk,
    input logic                   rst_n,
    input gq_cfg_t                cfg_value,
    input logic                   tpl_valid,
    input logic      [DATA_W-1:0] tpl_data,
    input logic      [KEEP_W-1:0] tpl_keep,
    input logic                   tpl_last,
    input logic                   tpl_err,
    input gq_parse_t              tpl_parse,
    input logic                   job_valid,
    input gq_job_t                job_value,
    input logic                   inj_ready
);

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_FILL,
    SLOT_WAIT,
    SLOT_SEND
  } slot_state_e;

  gq_cfg_if cfg ();
  gq_tpl_if tpl ();
  gq_mreq_if mreq ();
  gq_job_if job ();
  gq_inj_if inj ();
  gq_evt_if evt ();

  logic                             init_q = 1'b1;
  slot_state_e                      slot_q        [TEMPLATE_SLOTS];
  slot_state_e                      slot_d        [TEMPLATE_SLOTS];
  logic        [TEMPLATE_SLOTS-1:0] shadow_free;
  logic        [TEMPLATE_SLOTS-1:0] shadow_send;
  logic        [     JOB_CNT_W-1:0] sending;
  logic        [               4:0] stall_q;
  logic                             alloc_take;
  logic        [        SLOT_W-1:0] alloc_slot;
  logic                             fill_release;
  logic        [        SLOT_W-1:0] fill_slot;
  logic                             send_release;
  logic        [        SLOT_W-1:0] send_slot;
  logic        [TEMPLATE_SLOTS-1:0] free_q;
  logic                             alloc_ok;
  logic        [     JOB_CNT_W-1:0] jobs_count;
  logic        [        SLOT_W-1:0] queued_slot   [TEMPLATE_SLOTS];
  logic        [TEMPLATE_SLOTS-1:0] queued;
  logic        [        SLOT_W-1:0] queue_addr_q  [TEMPLATE_SLOTS];
  logic                             fill_ok;
  logic                             sender_ok;
  logic                             stall_ok;
  logic                             map_ok;

  gq_fup u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .tpl  (tpl),
      .mreq (mreq),
      .job  (job),
      .inj  (inj),
      .evt  (evt)
  );

  // Drive the engine's inputs freely
  assign cfg.cfg   = cfg_value;
  assign tpl.valid = tpl_valid;
  assign tpl.data  = tpl_data;
  assign tpl.keep  = tpl_keep;
  assign tpl.last  = tpl_last;
  assign tpl.err   = tpl_err;
  assign tpl.parse = tpl_parse;
  assign job.valid = job_valid;
  assign job.job   = job_value;
  assign inj.ready = inj_ready;

  // Start in reset
  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // The store answers each template request once, in a later cycle
  always_comb begin
    if (rst_n && job_valid) assume (slot_q[job_value.slot] == SLOT_WAIT);
  end

  // Look at the slot events inside the engine
  assign alloc_take   = u_dut.alloc_take;
  assign alloc_slot   = u_dut.alloc_slot_q;
  assign fill_release = u_dut.fill_release;
  assign fill_slot    = u_dut.beat_slot;
  assign send_release = u_dut.send_release;
  assign send_slot    = u_dut.send_slot;
  assign free_q       = u_dut.free_q;
  assign alloc_ok     = u_dut.alloc_ok_q;
  assign jobs_count   = u_dut.jobs_count;

  // Follow every slot through its life
  always_comb begin
    for (int unsigned s = 0; s < TEMPLATE_SLOTS; s++) begin
      slot_d[s] = slot_q[s];
      if (alloc_take && alloc_slot == SLOT_W'(s)) slot_d[s] = SLOT_FILL;
      if (fill_release && fill_slot == SLOT_W'(s)) slot_d[s] = SLOT_FREE;
      if (mreq.valid && mreq.req.slot == SLOT_W'(s)) slot_d[s] = SLOT_WAIT;
      if (job_valid && job_value.slot == SLOT_W'(s)) begin
        slot_d[s] = job_value.drop ? SLOT_FREE : SLOT_SEND;
      end
      if (send_release && send_slot == SLOT_W'(s)) slot_d[s] = SLOT_FREE;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < TEMPLATE_SLOTS; s++) begin
      if (!rst_n) slot_q[s] <= SLOT_FREE;
      else slot_q[s] <= slot_d[s];
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < TEMPLATE_SLOTS; s++) begin
      shadow_free[s] = slot_q[s] == SLOT_FREE;
      shadow_send[s] = slot_q[s] == SLOT_SEND;
    end
    sending = JOB_CNT_W'($countones(shadow_send));
  end

  // Remember where each job was queued
  always_ff @(posedge clk) begin
    if (u_dut.jobs_push) queue_addr_q[job_value.slot] <= u_dut.u_jobs.wr_ptr;
  end

  // Count cycles in which a queued job waits on a ready merge without finishing
  always_ff @(posedge clk) begin
    if (!rst_n || !inj_ready || u_dut.jobs_empty || send_release) stall_q <= '0;
    else if (stall_q != '1) stall_q <= stall_q + 1'b1;
  end

  // Strengthen the induction with the job queue contents
  for (genvar a = 0; a < TEMPLATE_SLOTS; a++) begin : g_queue
    assign queued_slot[a] = u_dut.u_jobs.mem[a][$bits(gq_ts_t)+2+:SLOT_W];
    assign queued[a] = {1'b0, SLOT_W'(SLOT_W'(a) - u_dut.u_jobs.rd_ptr)} < jobs_count;
  end

  // Filling slots are the template in progress and the one whose request leaves now
  always_comb begin
    fill_ok = !(u_dut.in_frame_q && u_dut.fill_own_q && mreq.valid &&
        mreq.req.slot == u_dut.fill_slot_q);
    for (int unsigned s = 0; s < TEMPLATE_SLOTS; s++) begin
      if ((slot_q[s] == SLOT_FILL) != ((u_dut.in_frame_q && u_dut.fill_own_q &&
          u_dut.fill_slot_q == SLOT_W'(s)) || (mreq.valid && mreq.req.slot == SLOT_W'(s)))) begin
        fill_ok = 1'b0;
      end
    end
  end

  // The sender sits inside the head job and its output queue
  always_comb begin
    sender_ok = u_dut.out_reserved <= 3 && (!u_dut.jobs_empty || u_dut.send_beat_q == '0) &&
        (u_dut.jobs_empty || u_dut.send_beat_q <= u_dut.slot_last_beat[u_dut.jobs_head.slot]);
    stall_ok = u_dut.jobs_empty || 32'(stall_q) + 32'(u_dut.out_reserved >= 3) +
        32'(u_dut.slot_last_beat[u_dut.jobs_head.slot] - u_dut.send_beat_q) <= STALL_MAX;
  end

  // Each queued word names a sending slot that points back at it
  always_comb begin
    map_ok = u_dut.u_jobs.wr_ptr == u_dut.u_jobs.rd_ptr + SLOT_W'(jobs_count) &&
        32'(jobs_count) <= TEMPLATE_SLOTS;
    for (int a = 0; a < TEMPLATE_SLOTS; a++) begin
      for (int unsigned s = 0; s < TEMPLATE_SLOTS; s++) begin
        if (queued[a] && queued_slot[a] == SLOT_W'(s) &&
            (slot_q[s] != SLOT_SEND || queue_addr_q[s] != SLOT_W'(a))) begin
          map_ok = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // Each slot is taken only while free and handed on only by its owner
      a_alloc_free : assert (!alloc_take || slot_q[alloc_slot] == SLOT_FREE);
      a_fill_owned :
      assert (!fill_release || slot_q[fill_slot] == SLOT_FILL ||
          (alloc_take && alloc_slot == fill_slot));
      a_request_owned :
      assert (!mreq.valid || (slot_q[mreq.req.slot] == SLOT_FILL && mreq.req.op == OP_TEMPLATE));
      a_send_owned : assert (!send_release || slot_q[send_slot] == SLOT_SEND);

      // Freed slots return to the free list and are offered again
      a_free_list : assert (free_q == shadow_free);
      a_alloc_offer : assert (alloc_ok == (|free_q) && (!alloc_ok || free_q[alloc_slot]));

      // The job queue holds each sending slot exactly once and never overflows
      a_jobs_exact : assert (jobs_count == sending && !(u_dut.jobs_push && u_dut.jobs_full));

      // A queued job finishes within a bound while the merge is ready
      a_progress : assert (32'(stall_q) <= STALL_MAX);

      a_layout_fill : assert (fill_ok);
      a_layout_sender : assert (sender_ok);
      a_layout_stall : assert (stall_ok);
      a_layout_map : assert (map_ok);
    end
  end

endmodule
