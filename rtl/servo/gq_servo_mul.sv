// Servo 36x36 signed multiplier

module gq_servo_mul
  import gq_servo_pkg::*;
#(
    localparam int unsigned DIGITS  = MUL_W / 2,
    localparam int unsigned PP_W    = MUL_W + 1,
    localparam int unsigned ROWS    = DIGITS + 1,
    localparam int unsigned UPPER_W = PROD_W - WORD_W,
    localparam int unsigned TOP_W   = UPPER_W - WORD_W
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    input  logic signed [ MUL_W-1:0] a,
    input  logic signed [ MUL_W-1:0] b,
    output logic                     out_valid,
    output logic signed [PROD_W-1:0] product
);

  // Sign terms of every partial product, folded into one constant row
  function automatic logic [PROD_W-1:0] sign_constant();
    sign_constant = '0;
    for (int i = 0; i < DIGITS; i++)
    sign_constant = sign_constant - (PROD_W'(1) << (PP_W - 1 + 2 * i));
  endfunction

  localparam logic [PROD_W-1:0] SIGN_ROWS = sign_constant();

  // Carry-save adder, sum and shifted carry
  function automatic logic [PROD_W-1:0] csa_sum(
      input logic [PROD_W-1:0] x, input logic [PROD_W-1:0] y, input logic [PROD_W-1:0] z);
    csa_sum = x ^ y ^ z;
  endfunction

  function automatic logic [PROD_W-1:0] csa_carry(
      input logic [PROD_W-1:0] x, input logic [PROD_W-1:0] y, input logic [PROD_W-1:0] z);
    csa_carry = ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  // Stage valid bits, stage 1 to the output
  logic [MUL_LAT-1:0] valid_q;

  // Stage 1, operands
  logic [  MUL_W-1:0] a_q;
  logic [  MUL_W-1:0] b_q;

  // Stage 2, radix-4 Booth partial products reduced to two rows
  logic [   PP_W-1:0] a_once;
  logic [   PP_W-1:0] a_twice;
  logic [    MUL_W:0] b_ext;
  logic [ DIGITS-1:0] one;
  logic [ DIGITS-1:0] two;
  logic [ DIGITS-1:0] neg;
  logic [   PP_W-1:0] pp            [DIGITS];
  logic [ PROD_W-1:0] level_0       [  ROWS];
  logic [ PROD_W-1:0] level_1       [    13];
  logic [ PROD_W-1:0] level_2       [     9];
  logic [ PROD_W-1:0] level_3       [     6];
  logic [ PROD_W-1:0] level_4       [     4];
  logic [ PROD_W-1:0] level_5       [     3];
  logic [ PROD_W-1:0] row_sum_q;
  logic [ PROD_W-1:0] row_carry_q;

  // Stage 3, low word
  logic [   WORD_W:0] low_sum;
  logic [ WORD_W-1:0] low_q;
  logic               low_carry_q;
  logic [UPPER_W-1:0] upper_sum_q;
  logic [UPPER_W-1:0] upper_carry_q;

  // Stage 4, middle word
  logic [   WORD_W:0] mid_sum;
  logic [ WORD_W-1:0] low_4_q;
  logic [ WORD_W-1:0] mid_q;
  logic               mid_carry_q;
  logic [  TOP_W-1:0] top_sum_q;
  logic [  TOP_W-1:0] top_carry_q;

  // Stage 5, top bits
  logic [ PROD_W-1:0] product_q;

  // Track the valid bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[MUL_LAT-2:0], in_valid};
    end
  end

  // Register the operands
  always_ff @(posedge clk) begin
    a_q <= a;
    b_q <= b;
  end

  // Recode the multiplier in digits of -2 to 2, each scaling a by one or two and maybe negating
  assign a_once  = {a_q[MUL_W-1], a_q};
  assign a_twice = {a_q, 1'b0};
  assign b_ext   = {b_q, 1'b0};

  always_comb begin
    for (int i = 0; i < DIGITS; i++) begin
      one[i] = b_ext[2*i+1] ^ b_ext[2*i];
      two[i] = (b_ext[2*i+2] && !b_ext[2*i+1] && !b_ext[2*i]) ||
          (!b_ext[2*i+2] && b_ext[2*i+1] && b_ext[2*i]);
      neg[i] = b_ext[2*i+2];
      pp[i] = (({PP_W{one[i]}} & a_once) | ({PP_W{two[i]}} & a_twice)) ^ {PP_W{neg[i]}};
    end
  end

  // Place each product with its sign bit inverted, and its negation bit in the next row
  always_comb begin
    for (int i = 0; i < DIGITS; i++) begin
      level_0[i] = PROD_W'({!pp[i][PP_W-1], pp[i][PP_W-2:0]}) << (2 * i);
      if (i > 0) level_0[i][2*i-2] = neg[i-1];
    end
    level_0[DIGITS] = SIGN_ROWS;
    level_0[DIGITS][2*DIGITS-2] = neg[DIGITS-1];
  end

  // Reduce 19 rows to 2 in six carry-save levels
  always_comb begin
    for (int g = 0; g < 6; g++) begin
      level_1[2*g]   = csa_sum(level_0[3*g], level_0[3*g+1], level_0[3*g+2]);
      level_1[2*g+1] = csa_carry(level_0[3*g], level_0[3*g+1], level_0[3*g+2]);
    end
    level_1[12] = level_0[18];

    for (int g = 0; g < 4; g++) begin
      level_2[2*g]   = csa_sum(level_1[3*g], level_1[3*g+1], level_1[3*g+2]);
      level_2[2*g+1] = csa_carry(level_1[3*g], level_1[3*g+1], level_1[3*g+2]);
    end
    level_2[8] = level_1[12];

    for (int g = 0; g < 3; g++) begin
      level_3[2*g]   = csa_sum(level_2[3*g], level_2[3*g+1], level_2[3*g+2]);
      level_3[2*g+1] = csa_carry(level_2[3*g], level_2[3*g+1], level_2[3*g+2]);
    end

    for (int g = 0; g < 2; g++) begin
      level_4[2*g]   = csa_sum(level_3[3*g], level_3[3*g+1], level_3[3*g+2]);
      level_4[2*g+1] = csa_carry(level_3[3*g], level_3[3*g+1], level_3[3*g+2]);
    end

    level_5[0] = csa_sum(level_4[0], level_4[1], level_4[2]);
    level_5[1] = csa_carry(level_4[0], level_4[1], level_4[2]);
    level_5[2] = level_4[3];
  end

  always_ff @(posedge clk) begin
    row_sum_q   <= csa_sum(level_5[0], level_5[1], level_5[2]);
    row_carry_q <= csa_carry(level_5[0], level_5[1], level_5[2]);
  end

  // Add the low word
  assign low_sum = {1'b0, row_sum_q[WORD_W-1:0]} + {1'b0, row_carry_q[WORD_W-1:0]};

  always_ff @(posedge clk) begin
    low_q         <= low_sum[WORD_W-1:0];
    low_carry_q   <= low_sum[WORD_W];
    upper_sum_q   <= row_sum_q[PROD_W-1:WORD_W];
    upper_carry_q <= row_carry_q[PROD_W-1:WORD_W];
  end

  // Add the middle word
  assign mid_sum = {1'b0, upper_sum_q[WORD_W-1:0]} + {1'b0, upper_carry_q[WORD_W-1:0]} +
      (WORD_W + 1)'(low_carry_q);

  always_ff @(posedge clk) begin
    low_4_q     <= low_q;
    mid_q       <= mid_sum[WORD_W-1:0];
    mid_carry_q <= mid_sum[WORD_W];
    top_sum_q   <= upper_sum_q[UPPER_W-1:WORD_W];
    top_carry_q <= upper_carry_q[UPPER_W-1:WORD_W];
  end

  // Add the top bits, and hold the product until the next one
  always_ff @(posedge clk) begin
    if (valid_q[MUL_LAT-2])
      product_q <= {top_sum_q + top_carry_q + TOP_W'(mid_carry_q), mid_q, low_4_q};
  end

  assign product   = product_q;
  assign out_valid = valid_q[MUL_LAT-1];

endmodule
