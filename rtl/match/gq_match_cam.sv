// Match store keys and compare

module gq_match_cam
  import gq_pkg::*;
  import gq_match_pkg::*;
#(
    parameter int unsigned ENTRIES = STORE_ENTRIES
) (
    input  logic                  clk,
    input  gq_key_t               key_b,
    input  gq_key_t               key_c,
    input  gq_key_t               key_d,
    input  gq_key_t               key_e,
    input  logic    [ENTRIES-1:0] key_write,
    input  gq_key_t               key_write_data,
    output gq_key_t               key_q         [ENTRIES],
    output logic    [ENTRIES-1:0] hit_c,
    output logic    [        2:0] same_ahead_c
);

  logic [KEY_CHUNKS-1:0] entry_eq_c[ENTRIES];
  logic [KEY_CHUNKS-1:0] ahead_eq_c[3];

  // Write keys one cycle after the allocation, from registered enables
  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (key_write[e]) key_q[e] <= key_write_data;
    end
  end

  // Compare chunks against every entry and the three requests ahead
  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      for (int k = 0; k < KEY_CHUNKS; k++) begin
        entry_eq_c[e][k] <= key_chunk(key_q[e], k) == key_chunk(key_b, k);
      end
    end
    for (int k = 0; k < KEY_CHUNKS; k++) begin
      ahead_eq_c[0][k] <= key_chunk(key_c, k) == key_chunk(key_b, k);
      ahead_eq_c[1][k] <= key_chunk(key_d, k) == key_chunk(key_b, k);
      ahead_eq_c[2][k] <= key_chunk(key_e, k) == key_chunk(key_b, k);
    end
  end

  // Reduce the chunk equalities
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) hit_c[e] = &entry_eq_c[e];
    for (int a = 0; a < 3; a++) same_ahead_c[a] = &ahead_eq_c[a];
  end

endmodule
