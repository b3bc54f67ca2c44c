// Follow-up and response engine

module gq_fup
  import gq_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          gq_cfg_if.unit   cfg,
          gq_tpl_if.engine tpl,
          gq_mreq_if.src   mreq,
          gq_job_if.engine job,
          gq_inj_if.engine inj,
          gq_evt_if.src    evt
);

  localparam int unsigned SLOT_W = $clog2(TEMPLATE_SLOTS);
  localparam int unsigned BEAT_W = $clog2(TEMPLATE_BEATS);
  localparam int unsigned FILL_W = BEAT_W + 1;
  localparam int unsigned ADDR_W = SLOT_W + BEAT_W;
  localparam int unsigned BUF_WORDS = TEMPLATE_SLOTS * TEMPLATE_BEATS;
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned JOB_CNT_W = $clog2(TEMPLATE_SLOTS + 1);
  localparam int unsigned FRAC_DELTA_W = 16;

  typedef struct packed {
    logic [KEEP_W-1:0] keep;
    logic              last;
    gq_inj_desc_t      desc;
  } gq_fup_side_t;

  // Queued job, without the drop flag and the epoch
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    gq_mclass_e        mcls;
    gq_ts_t            ts;
  } gq_fup_job_t;

  localparam int unsigned JOB_W = $bits(gq_fup_job_t);
  localparam int unsigned SIDE_W = $bits(gq_fup_side_t);
  localparam int unsigned OUT_W = DATA_W + SIDE_W;

  // Lowest set bit of a slot vector
  function automatic logic [SLOT_W-1:0] lowest_slot(input logic [TEMPLATE_SLOTS-1:0] vector);
    lowest_slot = '0;
    for (int unsigned i = TEMPLATE_SLOTS; i > 0; i--) begin
      if (vector[i-1]) lowest_slot = SLOT_W'(i - 1);
    end
  endfunction

  // Configuration is not used by the engine
  gq_cfg_t unused_cfg;
  assign unused_cfg = cfg.cfg;

  // Free list
  logic         [TEMPLATE_SLOTS-1:0] free_q;
  logic         [TEMPLATE_SLOTS-1:0] free_d;
  logic                              alloc_ok_q;
  logic         [        SLOT_W-1:0] alloc_slot_q;
  logic                              alloc_take;
  logic                              fill_release;
  logic                              drop_release;
  logic                              send_release;
  logic         [        SLOT_W-1:0] send_slot;

  // Template intake
  logic                              in_frame_q;
  logic                              fill_own_q;
  logic         [        SLOT_W-1:0] fill_slot_q;
  logic         [        FILL_W-1:0] fill_count_q;
  logic                              tpl_first;
  logic                              beat_own;
  logic         [        SLOT_W-1:0] beat_slot;
  logic         [        FILL_W-1:0] beat_count;
  logic                              beat_fits;
  logic                              buf_write;
  logic         [        ADDR_W-1:0] buf_write_addr;
  logic                              tpl_end;
  logic                              is_follow_up;
  logic                              is_delay_resp;
  logic                              tpl_good;

  // Per-slot frame shape
  logic         [        BEAT_W-1:0] slot_last_beat [TEMPLATE_SLOTS];
  logic         [        KEEP_W-1:0] slot_last_keep [TEMPLATE_SLOTS];

  // Outputs to the store and the event queue
  logic                              mreq_valid_q;
  gq_mreq_t                          mreq_req_q;
  logic                              evt_valid_q;
  gq_event_t                         evt_rec_q;

  // Sender
  logic                              jobs_push;
  logic                              jobs_pop;
  logic         [         JOB_W-1:0] jobs_head_bits;
  gq_fup_job_t                       jobs_tail;
  gq_fup_job_t                       jobs_head;
  logic                              jobs_empty;
  logic                              jobs_full;
  logic         [     JOB_CNT_W-1:0] jobs_count;
  logic         [        BEAT_W-1:0] send_beat_q;
  logic                              send_space;
  logic                              send_issue;
  logic                              send_last;
  logic         [        ADDR_W-1:0] buf_read_addr;
  logic         [        DATA_W-1:0] buf_read_data;
  gq_inj_desc_t                      send_desc;
  logic         [  FRAC_DELTA_W-1:0] frac_delta;
  logic                              read_pending_q;
  gq_fup_side_t                      read_side_q;
  logic                              out_push;
  logic                              out_pop;
  logic         [         OUT_W-1:0] out_head_bits;
  gq_fup_side_t                      out_head_side;
  logic                              out_empty;
  logic                              out_full;
  logic         [     OUT_CNT_W-1:0] out_count;
  logic         [       OUT_CNT_W:0] out_reserved;
  logic                              unused_status;

  // Classify the incoming beat
  assign tpl_first = tpl.valid && !in_frame_q;
  assign beat_own = tpl_first ? alloc_ok_q : fill_own_q;
  assign beat_slot = tpl_first ? alloc_slot_q : fill_slot_q;
  assign beat_count = tpl_first ? '0 : fill_count_q;
  assign beat_fits = !beat_count[BEAT_W];
  assign alloc_take = tpl_first && alloc_ok_q;
  assign buf_write = tpl.valid && beat_own && beat_fits;
  assign buf_write_addr = {beat_slot, beat_count[BEAT_W-1:0]};
  assign tpl_end = tpl.valid && tpl.last;

  // Decide the template at its last beat
  assign is_follow_up = tpl.parse.cls.msg_type == MSG_FOLLOW_UP;
  assign is_delay_resp = tpl.parse.cls.msg_type == MSG_DELAY_RESP;
  assign tpl_good = beat_own && beat_fits && !tpl.err && tpl.parse.cls.ptp &&
      !tpl.parse.cls.malformed && (is_follow_up || is_delay_resp);
  assign fill_release = tpl_end && beat_own && !tpl_good;

  // Track the template in progress
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame_q   <= 1'b0;
      fill_own_q   <= 1'b0;
      fill_slot_q  <= '0;
      fill_count_q <= '0;
    end else if (tpl.valid) begin
      in_frame_q   <= !tpl.last;
      fill_own_q   <= beat_own;
      fill_slot_q  <= beat_slot;
      fill_count_q <= beat_fits ? beat_count + 1'b1 : beat_count;
    end
  end

  // Record the shape of a kept template
  always_ff @(posedge clk) begin
    if (tpl_end && tpl_good) begin
      slot_last_beat[beat_slot] <= beat_count[BEAT_W-1:0];
      slot_last_keep[beat_slot] <= tpl.keep;
    end
  end

  // Update the free list
  always_comb begin
    free_d = free_q;
    if (alloc_take) free_d[alloc_slot_q] = 1'b0;
    if (fill_release) free_d[beat_slot] = 1'b1;
    if (drop_release) free_d[job.job.slot] = 1'b1;
    if (send_release) free_d[send_slot] = 1'b1;
  end

  // Pick the next slot one cycle ahead, so the first beat sees a registered choice
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_q       <= '1;
      alloc_ok_q   <= 1'b1;
      alloc_slot_q <= '0;
    end else begin
      free_q       <= free_d;
      alloc_ok_q   <= |free_d;
      alloc_slot_q <= lowest_slot(free_d);
    end
  end

  // Issue the template request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mreq_valid_q <= 1'b0;
      mreq_req_q   <= '0;
    end else begin
      mreq_valid_q <= tpl_end && tpl_good;
      if (tpl_end && tpl_good) begin
        mreq_req_q             <= '0;
        mreq_req_q.op          <= OP_TEMPLATE;
        mreq_req_q.key.mcls    <= is_delay_resp ? CLS_DREQ_RX : CLS_SYNC_TX;
        mreq_req_q.key.domain  <= tpl.parse.domain;
        mreq_req_q.key.port_id <= is_delay_resp ? tpl.parse.req_port : tpl.parse.src_port;
        mreq_req_q.key.seq_id  <= tpl.parse.seq_id;
        mreq_req_q.slot        <= beat_slot;
      end
    end
  end

  assign mreq.valid = mreq_valid_q;
  assign mreq.req   = mreq_req_q;

  // Report a dropped template
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt_valid_q <= 1'b0;
      evt_rec_q   <= '0;
    end else begin
      evt_valid_q <= tpl_end && !tpl_good;
      if (tpl_end && !tpl_good) begin
        evt_rec_q          <= '0;
        evt_rec_q.kind     <= EV_TEMPLATE_DROP;
        evt_rec_q.slot     <= beat_own ? beat_slot : '0;
        evt_rec_q.msg_type <= tpl.parse.cls.msg_type;
        evt_rec_q.domain   <= tpl.parse.domain;
        evt_rec_q.seq_id   <= tpl.parse.seq_id;
        evt_rec_q.port_id  <= is_delay_resp ? tpl.parse.req_port : tpl.parse.src_port;
      end
    end
  end

  always_comb begin
    evt.valid                    = evt_valid_q;
    evt.event_rec                = evt_rec_q;
    evt.count                    = '0;
    evt.count[CNT_TEMPLATE_DROP] = evt_valid_q;
  end

  // Template buffer
  gq_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(BUF_WORDS)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (buf_write),
      .wr_addr(buf_write_addr),
      .wr_data(tpl.data),
      .rd_en  (send_issue),
      .rd_addr(buf_read_addr),
      .rd_data(buf_read_data)
  );

  // Queue jobs, and free the slot of a drop job at once
  assign jobs_push    = job.valid && !job.job.drop;
  assign drop_release = job.valid && job.job.drop;
  assign jobs_tail.slot = job.job.slot;
  assign jobs_tail.mcls = job.job.mcls;
  assign jobs_tail.ts = job.job.ts;

  gq_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(TEMPLATE_SLOTS)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (jobs_push),
      .push_data(jobs_tail),
      .pop      (jobs_pop),
      .pop_data (jobs_head_bits),
      .empty    (jobs_empty),
      .full     (jobs_full),
      .count    (jobs_count)
  );

  assign jobs_head = gq_fup_job_t'(jobs_head_bits);

  // Read ahead while the output queue and the read in flight leave room, so inj.ready
  // never reaches the RAM read port.
  assign out_reserved = {1'b0, out_count} + {{OUT_CNT_W{1'b0}}, read_pending_q};
  assign send_space = out_reserved < (OUT_CNT_W + 1)'(OUT_DEPTH);
  assign send_issue = !jobs_empty && send_space;
  assign send_last = send_beat_q == slot_last_beat[jobs_head.slot];
  assign buf_read_addr = {jobs_head.slot, send_beat_q};
  assign jobs_pop = send_issue && send_last;
  assign send_release = send_issue && send_last;
  assign send_slot = jobs_head.slot;

  // Build the descriptor
  // The delta is at most 16 bits wide, so its negation needs no 64-bit carry chain.
  assign frac_delta = jobs_head.ts.frac[FRAC_VIS_W-1-:FRAC_DELTA_W];

  always_comb begin
    send_desc.ts_write = 1'b1;
    send_desc.ts.sec   = jobs_head.ts.sec;
    send_desc.ts.ns    = 32'(jobs_head.ts.ns);
    if (jobs_head.mcls == CLS_DREQ_RX) begin
      send_desc.delta = {{(CORR_W - FRAC_DELTA_W) {frac_delta != '0}}, -frac_delta};
    end else begin
      send_desc.delta = CORR_W'(frac_delta);
    end
  end

  // Step through the beats of the head job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      send_beat_q    <= '0;
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= send_issue;
      if (send_issue) send_beat_q <= send_last ? '0 : send_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (send_issue) begin
      read_side_q.keep <= send_last ? slot_last_keep[jobs_head.slot] : '1;
      read_side_q.last <= send_last;
      read_side_q.desc <= send_desc;
    end
  end

  // Output queue
  assign out_push = read_pending_q;
  assign out_pop  = inj.valid && inj.ready;

  gq_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (out_push),
      .push_data({buf_read_data, read_side_q}),
      .pop      (out_pop),
      .pop_data (out_head_bits),
      .empty    (out_empty),
      .full     (out_full),
      .count    (out_count)
  );

  assign out_head_side = gq_fup_side_t'(out_head_bits[SIDE_W-1:0]);
  assign inj.valid = !out_empty;
  assign inj.data = out_head_bits[OUT_W-1-:DATA_W];
  assign inj.keep = out_head_side.keep;
  assign inj.last = out_head_side.last;
  assign inj.desc = out_head_side.desc;

  // Status used only by the checker
  assign unused_status = ^{jobs_full, jobs_count, out_full, job.job.epoch};

endmodule
