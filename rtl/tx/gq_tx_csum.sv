// Incremental UDP checksum

module gq_tx_csum
  import gq_tx_pkg::*;
(
    input  logic                         clk,
    input  logic [FIRST_TERMS-1:0][15:0] first_terms,
    input  logic [            1:0][15:0] lo_words,
    input  logic [            1:0][15:0] hi_words,
    input  logic                         sat_pos,
    input  logic                         sat_neg,
    output logic [           15:0]       csum
);

  // Sums of the saturated correctionField words, modulo 0xFFFF
  localparam logic [15:0] SAT_POS_SUM = 16'h7FFF;
  localparam logic [15:0] SAT_NEG_SUM = 16'h8000;

  // Stage 1: complement of the old checksum, old words and the new timestamp sum
  logic [15:0] first_sum;
  logic [15:0] first_carry;
  logic [15:0] s1_sum;
  logic [15:0] s1_carry;

  gq_tx_csa #(
      .TERMS(FIRST_TERMS)
  ) u_first (
      .terms(first_terms),
      .sum  (first_sum),
      .carry(first_carry)
  );

  always_ff @(posedge clk) begin
    s1_sum   <= first_sum;
    s1_carry <= first_carry;
  end

  // Stage 2: low correction words, and both saturated outcomes in full
  logic [15:0] lo_sum;
  logic [15:0] lo_carry;
  logic [15:0] pos_sum;
  logic [15:0] pos_carry;
  logic [15:0] neg_sum;
  logic [15:0] neg_carry;
  logic [15:0] s2_sum;
  logic [15:0] s2_carry;
  logic [15:0] s2_pos;
  logic [15:0] s2_neg;

  gq_tx_csa #(
      .TERMS(4)
  ) u_lo (
      .terms({s1_sum, s1_carry, lo_words}),
      .sum  (lo_sum),
      .carry(lo_carry)
  );

  gq_tx_csa #(
      .TERMS(3)
  ) u_pos (
      .terms({s1_sum, s1_carry, SAT_POS_SUM}),
      .sum  (pos_sum),
      .carry(pos_carry)
  );

  gq_tx_csa #(
      .TERMS(3)
  ) u_neg (
      .terms({s1_sum, s1_carry, SAT_NEG_SUM}),
      .sum  (neg_sum),
      .carry(neg_carry)
  );

  always_ff @(posedge clk) begin
    s2_sum   <= lo_sum;
    s2_carry <= lo_carry;
    s2_pos   <= ones_add(pos_sum, pos_carry);
    s2_neg   <= ones_add(neg_sum, neg_carry);
  end

  // Stage 3: high correction words, pick, complement
  logic [15:0] hi_sum;
  logic [15:0] hi_carry;
  logic [15:0] total;
  logic [15:0] flipped;

  gq_tx_csa #(
      .TERMS(4)
  ) u_hi (
      .terms({s2_sum, s2_carry, hi_words}),
      .sum  (hi_sum),
      .carry(hi_carry)
  );

  always_comb begin
    if (sat_pos) total = s2_pos;
    else if (sat_neg) total = s2_neg;
    else total = ones_add(hi_sum, hi_carry);
    flipped = ~total;
    csum = (flipped == 16'h0000) ? 16'hFFFF : flipped;
  end

endmodule
