// Egress rewrite descriptors

module gq_tx_rewrite
  import gq_pkg::*;
  import gq_tx_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                frame_push,
    input  gq_tx_frame_t        frame_info,
    input  logic                frame_wide,
    input  logic                parse_valid,
    input  gq_parse_t           parse,
    input  logic         [63:0] delay_asym,
    output logic                tpl_parse_valid,
    output logic                note_push,
    output gq_tx_note_t         note,
    output logic                key_push,
    output gq_tx_key_t          key,
    output logic                fix_push,
    output gq_tx_fix_t          fix,
    output logic                fix_wide,
    output logic                frame_full,
    output logic                frame_empty,
    output logic                operand_stale
);

  // Frame facts that wait for the parse result
  typedef struct packed {
    logic               tmpl;
    logic               wide;
    logic               inj;
    logic               ts_req;
    logic               ts_write;
    logic [DELTA_W-1:0] delta;
    logic [15:0]        ts_sum;
  } pending_t;

  localparam int unsigned PENDING_W = $bits(pending_t);

  // Sum the new timestamp words at acceptance, so the queue holds 16 bits
  logic     [15:0] ts_sum;
  logic     [15:0] ts_carry;
  pending_t        pending;

  gq_tx_csa #(
      .TERMS(TS_WORDS)
  ) u_ts_sum (
      .terms(frame_info.ts),
      .sum  (ts_sum),
      .carry(ts_carry)
  );

  always_comb begin
    pending.tmpl     = frame_info.tmpl;
    pending.wide     = frame_wide;
    pending.inj      = frame_info.inj;
    pending.ts_req   = frame_info.ts_req;
    pending.ts_write = frame_info.ts_write;
    pending.delta    = frame_info.delta;
    pending.ts_sum   = ones_add(ts_sum, ts_carry);
  end

  // Frames in acceptance order, one entry per parse result
  logic     [              PENDING_W-1:0] head_bits;
  pending_t                               head;
  logic                                   head_valid;
  logic     [$clog2(FRAME_Q_DEPTH+1)-1:0] frame_count;

  gq_tx_hfifo #(
      .WIDTH(PENDING_W),
      .DEPTH(FRAME_Q_DEPTH - 1)
  ) u_frames (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (frame_push),
      .push_data (pending),
      .pop       (parse_valid),
      .head_valid(head_valid),
      .head      (head_bits),
      .full      (frame_full),
      .count     (frame_count)
  );

  assign frame_empty = !head_valid;
  assign head = pending_t'(head_bits);
  assign tpl_parse_valid = parse_valid && head.tmpl;

  // Register the addend of the head frame ahead of its parse result, so the
  // low add starts from flops. A frame of two beats or more is at the head for
  // at least one cycle before its result.
  logic [63:0] operand_q;
  logic        carry_in_q;
  logic        head_held_q;

  always_ff @(posedge clk) begin
    operand_q  <= head.inj ? CORR_W'(signed'(head.delta)) : ~delay_asym;
    carry_in_q <= !head.inj;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) head_held_q <= 1'b0;
    else head_held_q <= !frame_empty && !parse_valid;
  end

  // Stage 1: decide, low half of the add, first checksum terms
  logic                         good;
  logic                         corr_en;
  logic                         ts_en;
  logic                         csum_en;
  logic [           32:0]       lo_add;
  logic [FIRST_TERMS-1:0][15:0] first_terms;

  always_comb begin
    good = parse.cls.ptp && !parse.cls.malformed;
    corr_en = good && (head.inj || parse.cls.msg_type == MSG_DELAY_REQ);
    ts_en = good && head.inj && head.ts_write;
    csum_en = (corr_en || ts_en) && parse.csum_en
        && !(parse.cls.encap == ENCAP_UDP4 && parse.csum == 16'h0000);
    lo_add = {1'b0, parse.corr[31:0]} + {1'b0, operand_q[31:0]} + 33'(carry_in_q);

    first_terms = '0;
    first_terms[0] = ~parse.csum;
    for (int unsigned w = 0; w < CORR_WORDS; w++) begin
      if (corr_en) first_terms[1+w] = ~parse.corr[63-16*w-:16];
    end
    for (int unsigned w = 0; w < TS_WORDS; w++) begin
      if (ts_en) first_terms[1+CORR_WORDS+w] = ~parse.body_ts[79-16*w-:16];
    end
    if (ts_en) first_terms[FIRST_TERMS-1] = head.ts_sum;
  end

  assign operand_stale = parse_valid && !head.tmpl && corr_en && !head_held_q;

  // Queue the parse facts of every frame that goes down the pipe
  assign note_push = parse_valid && !head.tmpl;

  always_comb begin
    note.wide          = head.wide;
    note.ts_en         = ts_en;
    note.csum_en       = csum_en;
    note.off_idx       = parse.ptp_off[6:2];
    note.cls.ptp       = parse.cls.ptp;
    note.cls.malformed = parse.cls.malformed;
    note.cls.msg_type  = parse.cls.msg_type;
    note.two_step      = parse.flags[FLAG_TWO_STEP];
    note.domain        = parse.domain;
    note.ts_req        = head.ts_req;
  end

  // Queue the key fields of frames of two beats or more
  assign key_push     = note_push && head.wide;
  assign key.seq_id   = parse.seq_id;
  assign key.src_port = parse.src_port;

  typedef struct packed {
    logic        wide;
    logic        corr_en;
    logic [31:0] corr_hi;
  } s1_keep_t;

  typedef struct packed {
    logic wide;
    logic corr_en;
  } s2_keep_t;

  logic            s1_valid;
  s1_keep_t        s1_keep;
  logic     [31:0] s1_lo;
  logic            s1_lo_carry;
  logic     [31:0] s1_operand_hi;

  always_ff @(posedge clk) begin
    if (!rst_n) s1_valid <= 1'b0;
    else s1_valid <= note_push;
  end

  always_ff @(posedge clk) begin
    if (parse_valid) begin
      s1_keep.wide    <= head.wide;
      s1_keep.corr_en <= corr_en;
      s1_keep.corr_hi <= parse.corr[63:32];
      s1_lo           <= lo_add[31:0];
      s1_lo_carry     <= lo_add[32];
      s1_operand_hi   <= operand_q[63:32];
    end
  end

  // Stage 2: high half of the add and its overflow
  logic     [31:0] hi_add;
  logic            overflow;
  logic            s2_valid;
  s2_keep_t        s2_keep;
  logic     [31:0] s2_lo;
  logic     [31:0] s2_hi;
  logic            s2_sat_pos;
  logic            s2_sat_neg;

  always_comb begin
    hi_add   = s1_keep.corr_hi + s1_operand_hi + 32'(s1_lo_carry);
    overflow = (s1_keep.corr_hi[31] == s1_operand_hi[31]) && (hi_add[31] != s1_keep.corr_hi[31]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) s2_valid <= 1'b0;
    else s2_valid <= s1_valid;
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_keep.wide    <= s1_keep.wide;
      s2_keep.corr_en <= s1_keep.corr_en;
      s2_lo           <= s1_lo;
      s2_hi           <= hi_add;
      s2_sat_pos      <= overflow && !s1_keep.corr_hi[31];
      s2_sat_neg      <= overflow && s1_keep.corr_hi[31];
    end
  end

  // Checksum across the three stages
  logic [15:0] new_csum;

  gq_tx_csum u_csum (
      .clk        (clk),
      .first_terms(first_terms),
      .lo_words   ({s1_lo[31:16], s1_lo[15:0]}),
      .hi_words   ({s2_hi[31:16], s2_hi[15:0]}),
      .sat_pos    (s2_sat_pos),
      .sat_neg    (s2_sat_neg),
      .csum       (new_csum)
  );

  // Stage 3: saturate and hand the result to the pipe
  always_comb begin
    fix.corr_en = s2_keep.corr_en;
    fix.csum    = new_csum;
    if (s2_sat_pos) fix.corr = CORR_MAX;
    else if (s2_sat_neg) fix.corr = CORR_MIN;
    else fix.corr = {s2_hi, s2_lo};
  end

  assign fix_push = s2_valid;
  assign fix_wide = s2_keep.wide;

  logic unused_parse;
  assign unused_parse = ^{parse.version, parse.req_port, parse.flags, parse.csum_off,
      parse.ptp_off[1:0], parse.cls.encap, parse.cls.vlans, frame_count};

endmodule
