// Egress rewrite descriptors

module gq_tx_rewrite
  import gq_pkg::*;
  import gq_tx_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                frame_push,
    input  gq_tx_frame_t        frame_info,
    input  logic                parse_valid,
    input  gq_parse_t           parse,
    input  logic         [63:0] delay_asym,
    output logic                tpl_parse_valid,
    output logic                desc_push,
    output gq_tx_desc_t         desc,
    output logic                frame_full,
    output logic                frame_empty,
    output logic                operand_stale
);

  localparam int unsigned FRAME_W = $bits(gq_tx_frame_t);
  localparam int unsigned FIRST_TERMS = 1 + CORR_WORDS + 2 * TS_WORDS;

  // Frames in acceptance order, one entry per parse result
  logic         [FRAME_W-1:0] head_bits;
  gq_tx_frame_t               head;
  logic                       head_valid;

  gq_tx_hfifo #(
      .WIDTH(FRAME_W),
      .DEPTH(FRAME_Q_DEPTH - 1)
  ) u_frames (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (frame_push),
      .push_data (frame_info),
      .pop       (parse_valid),
      .head_valid(head_valid),
      .head      (head_bits),
      .full      (frame_full)
  );

  assign frame_empty = !head_valid;
  assign head = gq_tx_frame_t'(head_bits);
  assign tpl_parse_valid = parse_valid && head.tmpl;

  // Register the addend of the head frame ahead of its parse result, so the
  // low add starts from flops. A frame of two beats or more is at the head for
  // at least one cycle before its result.
  logic [63:0] operand_q;
  logic        carry_in_q;
  logic        head_held_q;

  always_ff @(posedge clk) begin
    operand_q  <= head.inj ? head.desc.delta : ~delay_asym;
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
    ts_en = good && head.inj && head.desc.ts_write;
    csum_en = (corr_en || ts_en) && parse.csum_en
        && !(parse.cls.encap == ENCAP_UDP4 && parse.csum == 16'h0000);
    lo_add = {1'b0, parse.corr[31:0]} + {1'b0, operand_q[31:0]} + 33'(carry_in_q);

    first_terms = '0;
    first_terms[0] = ~parse.csum;
    for (int unsigned w = 0; w < CORR_WORDS; w++) begin
      if (corr_en) first_terms[1+w] = ~parse.corr[63-16*w-:16];
    end
    for (int unsigned w = 0; w < TS_WORDS; w++) begin
      if (ts_en) begin
        first_terms[1+CORR_WORDS+w] = ~parse.body_ts[79-16*w-:16];
        first_terms[1+CORR_WORDS+TS_WORDS+w] = head.desc.ts[79-16*w-:16];
      end
    end
  end

  assign operand_stale = parse_valid && !head.tmpl && corr_en && !head_held_q;

  typedef struct packed {
    logic                 corr_en;
    logic                 ts_en;
    logic                 csum_en;
    logic [OFF_IDX_W-1:0] off_idx;
    gq_ptp_ts_t           ts;
    gq_tx_info_t          info;
  } carry_t;

  logic          s1_valid;
  carry_t        s1_keep;
  logic   [31:0] s1_lo;
  logic          s1_lo_carry;
  logic   [31:0] s1_operand_hi;

  always_ff @(posedge clk) begin
    if (!rst_n) s1_valid <= 1'b0;
    else s1_valid <= parse_valid && !head.tmpl;
  end

  always_ff @(posedge clk) begin
    if (parse_valid) begin
      s1_keep.corr_en       <= corr_en;
      s1_keep.ts_en         <= ts_en;
      s1_keep.csum_en       <= csum_en;
      s1_keep.off_idx       <= parse.ptp_off[6:2];
      s1_keep.ts            <= head.desc.ts;
      s1_keep.info.cls      <= parse.cls;
      s1_keep.info.two_step <= parse.flags[FLAG_TWO_STEP];
      s1_keep.info.domain   <= parse.domain;
      s1_keep.info.seq_id   <= parse.seq_id;
      s1_keep.info.src_port <= parse.src_port;
      s1_keep.info.corr     <= parse.corr;
      s1_keep.info.ts_req   <= head.ts_req;
      s1_lo                 <= lo_add[31:0];
      s1_lo_carry           <= lo_add[32];
      s1_operand_hi         <= operand_q[63:32];
    end
  end

  // Stage 2: high half of the add and its overflow
  logic   [31:0] hi_add;
  logic          overflow;
  logic          s2_valid;
  carry_t        s2_keep;
  logic   [31:0] s2_lo;
  logic   [31:0] s2_hi;
  logic          s2_sat_pos;
  logic          s2_sat_neg;

  always_comb begin
    hi_add = s1_keep.info.corr[63:32] + s1_operand_hi + 32'(s1_lo_carry);
    overflow = (s1_keep.info.corr[63] == s1_operand_hi[31]) && (hi_add[31] != s1_keep.info.corr[63]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) s2_valid <= 1'b0;
    else s2_valid <= s1_valid;
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_keep    <= s1_keep;
      s2_lo      <= s1_lo;
      s2_hi      <= hi_add;
      s2_sat_pos <= overflow && !s1_keep.info.corr[63];
      s2_sat_neg <= overflow && s1_keep.info.corr[63];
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

  // Stage 3: saturate and hand the descriptor to the pipe
  logic [63:0] new_corr;

  always_comb begin
    if (s2_sat_pos) new_corr = CORR_MAX;
    else if (s2_sat_neg) new_corr = CORR_MIN;
    else new_corr = {s2_hi, s2_lo};

    desc.corr_en = s2_keep.corr_en;
    desc.ts_en   = s2_keep.ts_en;
    desc.csum_en = s2_keep.csum_en;
    desc.off_idx = s2_keep.off_idx;
    desc.ts      = s2_keep.ts;
    desc.csum    = new_csum;
    desc.info    = s2_keep.info;
    if (s2_keep.corr_en) desc.info.corr = new_corr;
  end

  assign desc_push = s2_valid;

  logic unused_parse;
  assign unused_parse = ^{parse.version, parse.req_port, parse.flags, parse.csum_off,
      parse.ptp_off[1:0]};

endmodule
