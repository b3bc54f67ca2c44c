// Servo register file and arithmetic unit

module gq_servo_mac
  import gq_servo_pkg::*;
#(
    localparam int unsigned ACC_WORDS = 4,
    localparam int unsigned COUNT_W   = 5,
    localparam int unsigned DIV_STEPS = 63,
    localparam int unsigned RF_DEPTH  = 128,
    localparam int unsigned RF_ADDR_W = $clog2(RF_DEPTH)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 fetch,
    input  logic   [  REG_W-1:0] fetch_ra,
    input  logic                 start,
    input  instr_t               instr,
    input  logic   [VALUE_W-1:0] load_value,
    output logic                 done,
    output logic                 flag_n,
    output logic                 flag_z,
    output logic   [VALUE_W-1:0] ra_value,
    output logic   [VALUE_W-1:0] theta_est,
    output logic   [VALUE_W-1:0] freq,
    output logic   [VALUE_W-1:0] delay,
    output logic   [VALUE_W-1:0] innovation,
    output logic   [VALUE_W-1:0] p11,
    output logic   [VALUE_W-1:0] p12,
    output logic   [VALUE_W-1:0] p22,
    output logic                 mul_issue,
    output logic                 mul_valid,
    output logic                 busy
);

  typedef enum logic [3:0] {
    P_IDLE,
    P_READ_B,
    P_ADD,
    P_MUL,
    P_DIV_INIT,
    P_DIV_LOW,
    P_DIV_HIGH,
    P_MSB,
    P_FIN_SHIFT,
    P_FIN_FIT,
    P_FIN_WRITE
  } phase_e;

  // Product schedule: issue cycles and the first accumulate cycle
  localparam logic [COUNT_W-1:0] ISSUE_0 = COUNT_W'(0);
  localparam logic [COUNT_W-1:0] ISSUE_1 = COUNT_W'(4);
  localparam logic [COUNT_W-1:0] ISSUE_2 = COUNT_W'(7);
  localparam logic [COUNT_W-1:0] ISSUE_3 = COUNT_W'(10);
  localparam logic [COUNT_W-1:0] ACC_FIRST = COUNT_W'(MUL_LAT);
  localparam logic [COUNT_W-1:0] ACC_LAST = COUNT_W'(MUL_LAT + 11);

  // Register file with one read port, register 0 reads zero
  logic                      read_en;
  logic        [  REG_W-1:0] read_reg;
  logic        [VALUE_W-1:0] read_data;
  logic        [   REGS-1:0] written_q;
  logic                      read_written_q;
  logic        [VALUE_W-1:0] operand;
  logic        [VALUE_W-1:0] a_q;
  logic        [VALUE_W-1:0] b_q;
  logic                      write_en;
  logic        [VALUE_W-1:0] write_value;
  logic                      write_reg;

  // Readback copies of the published registers
  logic        [VALUE_W-1:0] theta_est_q;
  logic        [VALUE_W-1:0] freq_q;
  logic        [VALUE_W-1:0] delay_q;
  logic        [VALUE_W-1:0] innovation_q;
  logic        [VALUE_W-1:0] p11_q;
  logic        [VALUE_W-1:0] p12_q;
  logic        [VALUE_W-1:0] p22_q;

  // Sequencing
  phase_e                    phase_q;
  logic        [COUNT_W-1:0] count_q;
  logic        [        5:0] div_step_q;
  logic        [SHIFT_W-1:0] shift_q;
  logic        [SHIFT_W-1:0] shift;
  logic                      single;

  // Adder in 32-bit words
  logic        [ WORD_W-1:0] add_x;
  logic        [ WORD_W-1:0] add_y;
  logic                      add_cin;
  logic        [   WORD_W:0] add_sum;
  logic        [ WORD_W-1:0] acc_q            [ACC_WORDS];
  logic                      carry_q;

  // Multiplier operands and product
  logic signed [  MUL_W-1:0] mul_a;
  logic signed [  MUL_W-1:0] mul_b;
  logic signed [ PROD_W-1:0] mul_product;
  logic        [ WORD_W-1:0] hold_word        [ACC_WORDS];
  logic        [        3:0] acc_index;
  logic        [        1:0] word_index;
  logic        [        1:0] target_index;
  logic                      word_first;

  // Reciprocal loop
  logic        [VALUE_W-1:0] div_rem_q;
  logic        [ WORD_W-1:0] div_low_q;
  logic        [VALUE_W-1:0] div_rem_next;

  // Highest set bit
  logic                      msb_high_q;
  logic        [        4:0] msb_index_high_q;
  logic        [        4:0] msb_index_low_q;

  // Result extraction and saturation, two words per cycle
  logic        [        2:0] window_base;
  logic        [ WORD_W-1:0] shifted          [        2];
  logic        [VALUE_W-1:0] result_q;
  logic                      fit_low_q;
  logic                      fit_high_q;
  logic                      zero_low_q;
  logic                      zero_high_q;
  logic                      fit_width;
  logic                      negative;
  logic        [VALUE_W-1:0] sat_value;
  logic                      sat_zero;
  logic                      flag_n_q;
  logic                      flag_z_q;

  // Find the highest set bit of a word, halving the window at each level
  function automatic logic [4:0] top_bit(input logic [WORD_W-1:0] word);
    logic [15:0] half;
    logic [ 7:0] quarter;
    // The lowest bit of the last window can only give index 0, the default
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ 3:0] eighth;
    /* verilator lint_on UNUSEDSIGNAL */
    top_bit[4] = word[31:16] != '0;
    half = top_bit[4] ? word[31:16] : word[15:0];
    top_bit[3] = half[15:8] != '0;
    quarter = top_bit[3] ? half[15:8] : half[7:0];
    top_bit[2] = quarter[7:4] != '0;
    eighth = top_bit[2] ? quarter[7:4] : quarter[3:0];
    top_bit[1] = eighth[3:2] != '0;
    top_bit[0] = top_bit[1] ? eighth[3] : eighth[1];
  endfunction

  // Read a word of the accumulator, sign-filled above it
  function automatic logic [WORD_W-1:0] acc_word(input logic [2:0] index,
                                                 input logic [WORD_W-1:0] acc[ACC_WORDS]);
    acc_word = (index < 3'(ACC_WORDS)) ? acc[index[1:0]] : {WORD_W{acc[ACC_WORDS-1][WORD_W-1]}};
  endfunction

  // Read ra while the instruction is fetched and rb in the first cycle of an operation
  assign read_en  = fetch || (phase_q == P_IDLE && start);
  assign read_reg = fetch ? fetch_ra : instr.rb;

  // Use the 128-word macro, the smallest one-read one-write macro that the
  // wrapper maps. Registers take words 0 to 31, and the rest stay unused.
  gq_ram_1r1w #(
      .WIDTH(VALUE_W),
      .DEPTH(RF_DEPTH)
  ) u_regs (
      .clk    (clk),
      .wr_en  (write_reg),
      .wr_addr(RF_ADDR_W'(instr.rd)),
      .wr_data(write_value),
      .rd_en  (read_en),
      .rd_addr(RF_ADDR_W'(read_reg)),
      .rd_data(read_data)
  );

  // Registers never written since reset read zero, so the RAM needs no clearing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q      <= '0;
      read_written_q <= 1'b0;
    end else begin
      if (write_reg) written_q[instr.rd] <= 1'b1;
      if (read_en) read_written_q <= written_q[read_reg];
    end
  end

  assign operand  = read_written_q ? read_data : '0;
  assign ra_value = operand;
  assign shift    = instr.shift_var ? shift_q : instr.imm[SHIFT_W-1:0];
  assign single   = instr.op inside {OP_LD, OP_POW2, OP_SETSH};

  // Hold both operands for the operation
  always_ff @(posedge clk) begin
    if (phase_q == P_IDLE && start) a_q <= operand;
    if (phase_q == P_READ_B) b_q <= operand;
  end

  // Multiply one pair of 32-bit halves per issue cycle
  always_comb begin
    mul_issue = 1'b0;
    mul_a = '0;
    mul_b = '0;
    if (phase_q == P_MUL) begin
      unique case (count_q)
        ISSUE_0: begin
          mul_issue = 1'b1;
          mul_a = {4'd0, a_q[WORD_W-1:0]};
          mul_b = {4'd0, b_q[WORD_W-1:0]};
        end
        ISSUE_1: begin
          mul_issue = 1'b1;
          mul_a = {4'd0, a_q[WORD_W-1:0]};
          mul_b = {{4{b_q[VALUE_W-1]}}, b_q[VALUE_W-1:WORD_W]};
        end
        ISSUE_2: begin
          mul_issue = 1'b1;
          mul_a = {{4{a_q[VALUE_W-1]}}, a_q[VALUE_W-1:WORD_W]};
          mul_b = {4'd0, b_q[WORD_W-1:0]};
        end
        ISSUE_3: begin
          mul_issue = 1'b1;
          mul_a = {{4{a_q[VALUE_W-1]}}, a_q[VALUE_W-1:WORD_W]};
          mul_b = {{4{b_q[VALUE_W-1]}}, b_q[VALUE_W-1:WORD_W]};
        end
        default: ;
      endcase
    end
  end

  gq_servo_mul u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mul_issue),
      .a        (mul_a),
      .b        (mul_b),
      .out_valid(mul_valid),
      .product  (mul_product)
  );

  // Split the held product into sign-extended words
  assign hold_word[0] = mul_product[WORD_W-1:0];
  assign hold_word[1] = mul_product[2*WORD_W-1:WORD_W];
  assign hold_word[2] = {
    {(3 * WORD_W - PROD_W) {mul_product[PROD_W-1]}}, mul_product[PROD_W-1:2*WORD_W]
  };
  assign hold_word[3] = {WORD_W{mul_product[PROD_W-1]}};

  // Map an accumulate cycle to a product word and an accumulator word
  always_comb begin
    acc_index = 4'(count_q - ACC_FIRST);
    word_index = '0;
    target_index = '0;
    word_first = 1'b0;
    unique case (acc_index)
      4'd0: begin
        word_first = 1'b1;
      end
      4'd1, 4'd2, 4'd3: begin
        word_index   = acc_index[1:0];
        target_index = acc_index[1:0];
      end
      4'd4, 4'd7: begin
        word_first   = 1'b1;
        target_index = 2'd1;
      end
      4'd5, 4'd8: begin
        word_index   = 2'd1;
        target_index = 2'd2;
      end
      4'd6, 4'd9: begin
        word_index   = 2'd2;
        target_index = 2'd3;
      end
      4'd10: begin
        word_first   = 1'b1;
        target_index = 2'd2;
      end
      default: begin
        word_index   = 2'd1;
        target_index = 2'd3;
      end
    endcase
  end

  // Share the adder between the phases
  always_comb begin
    add_x   = '0;
    add_y   = '0;
    add_cin = 1'b0;
    unique case (phase_q)
      P_ADD: begin
        add_x = (count_q < COUNT_W'(2)) ? a_q[WORD_W*count_q[0]+:WORD_W] : {WORD_W{a_q[VALUE_W-1]}};
        add_y = (count_q < COUNT_W'(2)) ? b_q[WORD_W*count_q[0]+:WORD_W] : {WORD_W{b_q[VALUE_W-1]}};
        if (instr.op == OP_SUB) add_y = ~add_y;
        add_cin = (count_q == '0) ? (instr.op == OP_SUB) : carry_q;
      end
      P_MUL: begin
        add_x   = acc_q[target_index];
        add_y   = hold_word[word_index];
        add_cin = !word_first && carry_q;
      end
      P_DIV_LOW: begin
        add_x   = div_rem_q[WORD_W-1:0];
        add_y   = ~a_q[WORD_W-1:0];
        add_cin = 1'b1;
      end
      P_DIV_HIGH: begin
        add_x   = div_rem_q[VALUE_W-1:WORD_W];
        add_y   = ~a_q[VALUE_W-1:WORD_W];
        add_cin = carry_q;
      end
      default: ;
    endcase
  end

  assign add_sum = {1'b0, add_x} + {1'b0, add_y} + (WORD_W + 1)'(add_cin);

  // Keep the remainder when it is below the divisor, then double it
  assign div_rem_next = add_sum[WORD_W] ? {add_sum[WORD_W-1:0], div_low_q} : div_rem_q;

  // Shift the accumulator right, the result words first and the fit words next
  assign window_base = 3'(shift[6:5]) + ((phase_q == P_FIN_FIT) ? 3'd2 : 3'd0);

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      shifted[k] = WORD_W'({acc_word(window_base + 3'(k + 1), acc_q),
                            acc_word(window_base + 3'(k), acc_q)} >> shift[4:0]);
    end
  end

  // Check the saturation width in the high word
  always_comb begin
    unique case (instr.sat)
      SAT_63:  fit_width = (result_q[63:62] == 2'b00) || (result_q[63:62] == 2'b11);
      SAT_57:  fit_width = (result_q[63:56] == '0) || (result_q[63:56] == '1);
      SAT_54:  fit_width = (result_q[63:53] == '0) || (result_q[63:53] == '1);
      default: fit_width = 1'b1;
    endcase
  end

  // Saturate the result
  assign negative = acc_q[ACC_WORDS-1][WORD_W-1];

  always_comb begin
    sat_value = result_q;
    sat_zero  = zero_low_q && zero_high_q;
    unique case (instr.sat)
      SAT_WRAP: ;
      SAT_U: begin
        if (negative) begin
          sat_value = '0;
          sat_zero  = 1'b1;
        end else if (!fit_low_q || !fit_high_q || result_q[VALUE_W-1]) begin
          sat_value = {1'b0, {(VALUE_W - 1) {1'b1}}};
          sat_zero  = 1'b0;
        end
      end
      default: begin
        if (!fit_low_q || !fit_high_q || !fit_width) begin
          sat_zero = 1'b0;
          unique case (instr.sat)
            SAT_63:  sat_value = negative ? {2'b11, 62'd0} : {2'b00, {62{1'b1}}};
            SAT_57:  sat_value = negative ? {8'hFF, 56'd0} : {8'h00, {56{1'b1}}};
            SAT_54:  sat_value = negative ? {{11{1'b1}}, 53'd0} : {11'd0, {53{1'b1}}};
            default: sat_value = negative ? {1'b1, 63'd0} : {1'b0, {63{1'b1}}};
          endcase
        end
      end
    endcase
  end

  // Step through the phases of an operation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q    <= P_IDLE;
      count_q    <= '0;
      div_step_q <= '0;
      shift_q    <= '0;
      carry_q    <= 1'b0;
    end else begin
      unique case (phase_q)
        P_IDLE: begin
          count_q <= '0;
          if (start) begin
            unique case (instr.op)
              OP_ADD, OP_SUB, OP_MUL: phase_q <= P_READ_B;
              OP_DIV: phase_q <= P_DIV_INIT;
              OP_MSB: phase_q <= P_MSB;
              OP_SETSH: shift_q <= operand[SHIFT_W-1:0] + instr.imm[SHIFT_W-1:0];
              default: ;
            endcase
          end
        end
        P_READ_B: phase_q <= (instr.op == OP_MUL) ? P_MUL : P_ADD;
        P_ADD: begin
          carry_q <= add_sum[WORD_W];
          count_q <= count_q + COUNT_W'(1);
          if (count_q == COUNT_W'(2)) phase_q <= P_FIN_SHIFT;
        end
        P_MUL: begin
          if (count_q >= ACC_FIRST) carry_q <= add_sum[WORD_W];
          count_q <= count_q + COUNT_W'(1);
          if (count_q == ACC_LAST) phase_q <= P_FIN_SHIFT;
        end
        P_DIV_INIT: begin
          div_step_q <= '0;
          phase_q    <= P_DIV_LOW;
        end
        P_DIV_LOW: begin
          carry_q <= add_sum[WORD_W];
          phase_q <= P_DIV_HIGH;
        end
        P_DIV_HIGH: begin
          div_step_q <= div_step_q + 6'd1;
          phase_q    <= (div_step_q == 6'(DIV_STEPS - 1)) ? P_FIN_SHIFT : P_DIV_LOW;
        end
        P_MSB: phase_q <= P_IDLE;
        P_FIN_SHIFT: phase_q <= P_FIN_FIT;
        P_FIN_FIT: phase_q <= P_FIN_WRITE;
        P_FIN_WRITE: phase_q <= P_IDLE;
        default: phase_q <= P_IDLE;
      endcase
    end
  end

  // Accumulator and reciprocal remainder
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_q     <= '{default: '0};
      div_rem_q <= '0;
      div_low_q <= '0;
    end else begin
      unique case (phase_q)
        P_ADD: begin
          acc_q[count_q[1:0]] <= add_sum[WORD_W-1:0];
          if (count_q == COUNT_W'(2)) acc_q[3] <= {WORD_W{add_sum[WORD_W-1]}};
        end
        P_MUL: begin
          // Seed the accumulator with half an LSB of the result when rounding
          if (count_q == '0) begin
            acc_q <= '{default: '0};
            if (instr.round && shift != '0) begin
              acc_q[2'((shift-SHIFT_W'(1))>>5)] <= WORD_W'(1) << ((shift - SHIFT_W'(1)) & 7'd31);
            end
          end
          if (count_q >= ACC_FIRST) acc_q[target_index] <= add_sum[WORD_W-1:0];
        end
        P_DIV_INIT: begin
          acc_q     <= '{default: '0};
          div_rem_q <= {2'b01, 62'd0};
        end
        P_DIV_LOW: div_low_q <= add_sum[WORD_W-1:0];
        P_DIV_HIGH: begin
          div_rem_q <= {div_rem_next[VALUE_W-2:0], 1'b0};
          {acc_q[1], acc_q[0]} <= {acc_q[1][WORD_W-2:0], acc_q[0], add_sum[WORD_W]};
        end
        default:   ;
      endcase
    end
  end

  // Highest set bit of the operand
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      msb_high_q       <= 1'b0;
      msb_index_high_q <= '0;
      msb_index_low_q  <= '0;
    end else if (phase_q == P_IDLE && start && instr.op == OP_MSB) begin
      msb_high_q       <= operand[VALUE_W-1:WORD_W] != '0;
      msb_index_high_q <= top_bit(operand[VALUE_W-1:WORD_W]);
      msb_index_low_q  <= top_bit(operand[WORD_W-1:0]);
    end
  end

  // Extract, check the fit of the upper words, and set the flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_q    <= '0;
      fit_low_q   <= 1'b0;
      fit_high_q  <= 1'b0;
      zero_low_q  <= 1'b0;
      zero_high_q <= 1'b0;
      flag_n_q    <= 1'b0;
      flag_z_q    <= 1'b0;
    end else begin
      unique case (phase_q)
        P_FIN_SHIFT: result_q <= {shifted[1], shifted[0]};
        P_FIN_FIT: begin
          fit_low_q   <= shifted[0] == {WORD_W{result_q[VALUE_W-1]}};
          fit_high_q  <= shifted[1] == {WORD_W{result_q[VALUE_W-1]}};
          zero_low_q  <= result_q[WORD_W-1:0] == '0;
          zero_high_q <= result_q[VALUE_W-1:WORD_W] == '0;
        end
        P_FIN_WRITE: begin
          flag_n_q <= sat_value[VALUE_W-1];
          flag_z_q <= sat_zero;
        end
        default: ;
      endcase
    end
  end

  // Write one result per operation
  always_comb begin
    write_en    = 1'b0;
    write_value = '0;
    if (phase_q == P_FIN_WRITE) begin
      write_en    = 1'b1;
      write_value = sat_value;
    end else if (phase_q == P_MSB) begin
      write_en    = 1'b1;
      write_value = VALUE_W'(msb_high_q ? {1'b1, msb_index_high_q} : {1'b0, msb_index_low_q});
    end else if (phase_q == P_IDLE && start) begin
      unique case (instr.op)
        OP_LD: begin
          write_en    = 1'b1;
          write_value = load_value;
        end
        OP_POW2: begin
          write_en    = 1'b1;
          write_value = VALUE_W'(1) << (instr.imm[5:0] - operand[5:0]);
        end
        default: ;
      endcase
    end
  end

  assign write_reg = write_en && instr.rd != R_ZERO;

  // Follow the writes of the registers that the readback shows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      theta_est_q  <= '0;
      freq_q       <= '0;
      delay_q      <= '0;
      innovation_q <= '0;
      p11_q        <= '0;
      p12_q        <= '0;
      p22_q        <= '0;
    end else if (write_reg) begin
      unique case (instr.rd)
        R_THETA_EST: theta_est_q <= write_value;
        R_Y: freq_q <= write_value;
        R_D: delay_q <= write_value;
        R_NU: innovation_q <= write_value;
        R_P11: p11_q <= write_value;
        R_P12: p12_q <= write_value;
        R_P22: p22_q <= write_value;
        default: ;
      endcase
    end
  end

  assign done       = (phase_q == P_IDLE && start && single) || phase_q == P_MSB ||
      phase_q == P_FIN_WRITE;
  assign busy = phase_q != P_IDLE;
  assign flag_n = flag_n_q;
  assign flag_z = flag_z_q;
  assign theta_est = theta_est_q;
  assign freq = freq_q;
  assign delay = delay_q;
  assign innovation = innovation_q;
  assign p11 = p11_q;
  assign p12 = p12_q;
  assign p22 = p22_q;

  // The condition field is the sequencer's, ra is read at fetch, and bit 63 of the doubled
  // remainder is always zero
  logic unused_bits;
  assign unused_bits = ^{instr.cond, instr.ra, div_rem_next[VALUE_W-1]};

endmodule
