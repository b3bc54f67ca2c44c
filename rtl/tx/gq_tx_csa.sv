// One's complement carry-save reduction

module gq_tx_csa #(
    parameter int unsigned TERMS = 3
) (
    input  logic [TERMS-1:0][15:0] terms,
    output logic [     15:0]       sum,
    output logic [     15:0]       carry
);

  // Terms left after each level of 3:2 compressors
  function automatic int unsigned level_size(input int unsigned level);
    int unsigned size = TERMS;
    for (int unsigned l = 0; l < level; l++) size = (size / 3) * 2 + (size % 3);
    return size;
  endfunction

  function automatic int unsigned level_count();
    int unsigned levels = 0;
    while (level_size(levels) > 2) levels++;
    return levels;
  endfunction

  localparam int unsigned LEVELS = level_count();
  localparam int unsigned WIDTH = (TERMS < 2) ? 2 : TERMS;

  logic [WIDTH-1:0][15:0] first_terms;
  logic [WIDTH-1:0][15:0] last_terms;

  always_comb begin
    first_terms = '0;
    first_terms[TERMS-1:0] = terms;
  end

  // Reduce three terms to two, the carry out of bit 15 wraps to bit 0
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int unsigned IN = level_size(l);
    localparam int unsigned GROUPS = IN / 3;

    logic [WIDTH-1:0][15:0] in_terms;
    logic [WIDTH-1:0][15:0] out_terms;

    if (l == 0) begin : g_first
      assign in_terms = first_terms;
    end else begin : g_next
      assign in_terms = g_level[l-1].out_terms;
    end

    always_comb begin
      out_terms = '0;
      for (int unsigned g = 0; g < GROUPS; g++) begin
        logic [15:0] a;
        logic [15:0] b;
        logic [15:0] c;
        logic [15:0] majority;
        a = in_terms[3*g];
        b = in_terms[3*g+1];
        c = in_terms[3*g+2];
        majority = (a & b) | (a & c) | (b & c);
        out_terms[2*g] = a ^ b ^ c;
        out_terms[2*g+1] = {majority[14:0], majority[15]};
      end
      for (int r = 0; r < int'(IN - 3 * GROUPS); r++) begin
        out_terms[2*GROUPS+r] = in_terms[3*GROUPS+r];
      end
    end
  end

  if (LEVELS == 0) begin : g_pass
    assign last_terms = first_terms;
  end else begin : g_done
    assign last_terms = g_level[LEVELS-1].out_terms;
  end

  assign sum   = last_terms[0];
  assign carry = last_terms[1];

  logic unused_rest;
  assign unused_rest = ^last_terms;

endmodule
