// Servo 36x36 signed multiplier

module gq_servo_mul
  import gq_servo_pkg::*;
#(
    localparam int unsigned SLICE_W = 12,
    localparam int unsigned SLICES = MUL_W / SLICE_W,
    localparam int unsigned PP_W = 2 * (SLICE_W + 1),
    localparam int unsigned GROUP_W = PP_W + 2,
    localparam int unsigned PAIR_W = GROUP_W + SLICE_W,
    localparam int unsigned UPPER_W = PROD_W - WORD_W,
    localparam int unsigned TOP_W = UPPER_W - WORD_W
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    input  logic signed [ MUL_W-1:0] a,
    input  logic signed [ MUL_W-1:0] b,
    output logic                     out_valid,
    output logic signed [PROD_W-1:0] product
);

  // Stage valid bits, stage 1 to the output
  logic        [MUL_LAT-1:0] valid_q;

  // Stage 1, operands
  logic signed [  MUL_W-1:0] a_q;
  logic signed [  MUL_W-1:0] b_q;

  // Stage 2, partial products of 12-bit slices, the top slice signed
  logic signed [  SLICE_W:0] a_slice      [    SLICES];
  logic signed [  SLICE_W:0] b_slice      [    SLICES];
  logic signed [   PP_W-1:0] pp_q         [    SLICES] [SLICES];

  // Stage 3, partial products summed by weight
  logic signed [GROUP_W-1:0] group_q      [2*SLICES-1];

  // Stage 4, groups paired at a 12-bit offset
  logic signed [ PAIR_W-1:0] pair_low_q;
  logic signed [ PAIR_W-1:0] pair_high_q;
  logic signed [GROUP_W-1:0] pair_top_q;

  // Stage 5, low word and the upper terms in carry-save form
  logic        [   WORD_W:0] low_sum;
  logic signed [UPPER_W-1:0] upper_a;
  logic signed [UPPER_W-1:0] upper_b;
  logic signed [UPPER_W-1:0] upper_c;
  logic        [ WORD_W-1:0] low_q;
  logic                      low_carry_q;
  logic        [UPPER_W-1:0] save_sum_q;
  logic        [UPPER_W-1:0] save_carry_q;

  // Stage 6, middle word
  logic        [   WORD_W:0] mid_sum;
  logic        [ WORD_W-1:0] low_6_q;
  logic        [ WORD_W-1:0] mid_q;
  logic                      mid_carry_q;
  logic        [  TOP_W-1:0] top_sum_q;
  logic        [  TOP_W-1:0] top_carry_q;

  // Stage 7, top bits
  logic signed [ PROD_W-1:0] product_q;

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

  // Split the operands
  always_comb begin
    for (int i = 0; i < SLICES; i++) begin
      if (i == SLICES - 1) begin
        a_slice[i] = {a_q[SLICE_W*i+SLICE_W-1], a_q[SLICE_W*i+:SLICE_W]};
        b_slice[i] = {b_q[SLICE_W*i+SLICE_W-1], b_q[SLICE_W*i+:SLICE_W]};
      end else begin
        a_slice[i] = {1'b0, a_q[SLICE_W*i+:SLICE_W]};
        b_slice[i] = {1'b0, b_q[SLICE_W*i+:SLICE_W]};
      end
    end
  end

  // Multiply the slices
  always_ff @(posedge clk) begin
    for (int i = 0; i < SLICES; i++) begin
      for (int j = 0; j < SLICES; j++) begin
        pp_q[i][j] <= a_slice[i] * b_slice[j];
      end
    end
  end

  // Sum the partial products of equal weight
  always_ff @(posedge clk) begin
    group_q[0] <= GROUP_W'(pp_q[0][0]);
    group_q[1] <= GROUP_W'(pp_q[0][1]) + GROUP_W'(pp_q[1][0]);
    group_q[2] <= GROUP_W'(pp_q[0][2]) + GROUP_W'(pp_q[1][1]) + GROUP_W'(pp_q[2][0]);
    group_q[3] <= GROUP_W'(pp_q[1][2]) + GROUP_W'(pp_q[2][1]);
    group_q[4] <= GROUP_W'(pp_q[2][2]);
  end

  // Pair the groups, each sum carries over 28 bits
  always_ff @(posedge clk) begin
    pair_low_q  <= PAIR_W'(group_q[0]) + (PAIR_W'(group_q[1]) <<< SLICE_W);
    pair_high_q <= PAIR_W'(group_q[2]) + (PAIR_W'(group_q[3]) <<< SLICE_W);
    pair_top_q  <= group_q[4];
  end

  // Add the low word and compress the upper terms
  assign low_sum = {1'b0, pair_low_q[WORD_W-1:0]} + {1'b0, pair_high_q[7:0], 24'd0};
  assign upper_a = UPPER_W'(pair_low_q >>> WORD_W);
  assign upper_b = UPPER_W'(pair_high_q >>> 8);
  assign upper_c = UPPER_W'(pair_top_q) <<< 16;

  always_ff @(posedge clk) begin
    low_q <= low_sum[WORD_W-1:0];
    low_carry_q <= low_sum[WORD_W];
    save_sum_q <= upper_a ^ upper_b ^ upper_c;
    save_carry_q <= {
      (upper_a[UPPER_W-2:0] & upper_b[UPPER_W-2:0]) |
                     (upper_a[UPPER_W-2:0] & upper_c[UPPER_W-2:0]) |
                     (upper_b[UPPER_W-2:0] & upper_c[UPPER_W-2:0]),
      1'b0
    };
  end

  // Add the middle word
  assign mid_sum = {1'b0, save_sum_q[WORD_W-1:0]} + {1'b0, save_carry_q[WORD_W-1:0]} +
      (WORD_W + 1)'(low_carry_q);

  always_ff @(posedge clk) begin
    low_6_q     <= low_q;
    mid_q       <= mid_sum[WORD_W-1:0];
    mid_carry_q <= mid_sum[WORD_W];
    top_sum_q   <= save_sum_q[UPPER_W-1:WORD_W];
    top_carry_q <= save_carry_q[UPPER_W-1:WORD_W];
  end

  // Add the top bits
  always_ff @(posedge clk) begin
    product_q <= {top_sum_q + top_carry_q + TOP_W'(mid_carry_q), mid_q, low_6_q};
  end

  assign product   = product_q;
  assign out_valid = valid_q[MUL_LAT-1];

endmodule
