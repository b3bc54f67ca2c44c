// Match store age-out and role flush

module gq_match_age
  import gq_pkg::*;
  import gq_match_pkg::*;
#(
    parameter  int unsigned ENTRIES = STORE_ENTRIES,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  gq_role_e                 role,
    input  logic       [        7:0] age_limit,
    input  logic       [       31:0] age_tick,
    input  logic       [ENTRIES-1:0] valid_q,
    input  gq_mclass_e               entry_class [ENTRIES],
    input  logic       [  GEN_W-1:0] gen_q       [ENTRIES],
    input  logic       [ENTRIES-1:0] gen_step,
    input  logic       [ENTRIES-1:0] restamp,
    input  logic                     pick_grant,
    output logic       [ENTRIES-1:0] aged_q,
    output logic                     pick_valid_q,
    output logic       [INDEX_W-1:0] pick_index_q,
    output logic       [  GEN_W-1:0] pick_gen_q
);

  localparam int unsigned AGE_W = 8;

  logic [       31:0] tick_period_q;
  logic [       31:0] tick_count_q;
  logic [  AGE_W-1:0] age_count_q;
  logic               age_en;
  logic [  AGE_W-1:0] stamp_q       [ENTRIES];
  logic [ENTRIES-1:0] old_q;
  logic [ENTRIES-1:0] candidates;
  logic [ENTRIES-1:0] expire_q;
  logic [ENTRIES-1:0] busy;
  logic [ENTRIES-1:0] first;
  logic [ENTRIES-1:0] pick_onehot_q;
  logic [ENTRIES-1:0] flight_q      [      4];
  logic [  GEN_W-1:0] expire_gen_q  [ENTRIES];

  // Pad a smaller store to the width of the package helpers
  function automatic logic [ENTRIES-1:0] first_entry(logic [ENTRIES-1:0] bits);
    return ENTRIES'(first64(STORE_ENTRIES'(bits)));
  endfunction

  function automatic logic [INDEX_W-1:0] encode_entry(logic [ENTRIES-1:0] onehot);
    return INDEX_W'(encode64(STORE_ENTRIES'(onehot)));
  endfunction

  assign age_en = (age_limit != '0) && (age_tick != '0);

  // Advance the age counter every age_tick cycles
  always_ff @(posedge clk) begin
    if (rst_n) begin
      tick_period_q <= age_tick;
      if ((age_tick == '0) || (age_tick != tick_period_q)) begin
        tick_count_q <= 32'd1;
      end else if (tick_count_q == age_tick) begin
        tick_count_q <= 32'd1;
        age_count_q  <= age_count_q + 1'b1;
      end else begin
        tick_count_q <= tick_count_q + 1'b1;
      end
    end else begin
      tick_period_q <= '0;
      tick_count_q  <= 32'd1;
      age_count_q   <= '0;
    end
  end

  // Stamp on every write and keep the limit crossing. The stamp is taken one
  // cycle after the write, and a free entry drops its crossing so that a new
  // owner never inherits it.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (restamp[e]) begin
          stamp_q[e] <= age_count_q;
          old_q[e]   <= 1'b0;
        end else if (!valid_q[e]) begin
          old_q[e] <= 1'b0;
        end else if (age_en && (AGE_W'(age_count_q - stamp_q[e]) >= age_limit)) begin
          old_q[e] <= 1'b1;
        end
      end
    end else begin
      old_q <= '0;
      for (int e = 0; e < ENTRIES; e++) stamp_q[e] <= '0;
    end
  end

  // Register the expiry vector
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < ENTRIES; e++) begin
        aged_q[e]   <= valid_q[e] && old_q[e] && age_en;
        expire_q[e] <= valid_q[e] && ((old_q[e] && age_en) || !role_owns(role, entry_class[e]));
      end
    end else begin
      aged_q   <= '0;
      expire_q <= '0;
    end
  end

  // Take the allocation count of the same state as the expiry vector. The
  // count lags its allocation by a cycle, so add the pending step.
  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) expire_gen_q[e] <= gen_q[e] + GEN_W'(gen_step[e]);
  end

  // Track granted picks through the four stages before their decision is seen
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < 4; k++) flight_q[k] <= '0;
    end else begin
      flight_q[0] <= pick_grant ? pick_onehot_q : '0;
      for (int k = 1; k < 4; k++) flight_q[k] <= flight_q[k-1];
    end
  end

  assign busy = flight_q[0] | flight_q[1] | flight_q[2] | flight_q[3];

  // Register the lowest expired entry not already in flight
  assign candidates = expire_q & ~busy & ~(pick_grant ? pick_onehot_q : '0);
  assign first = first_entry(candidates);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      pick_valid_q  <= |candidates;
      pick_onehot_q <= first;
    end else begin
      pick_valid_q  <= 1'b0;
      pick_onehot_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    pick_index_q <= encode_entry(first);
    pick_gen_q   <= '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (first[e]) pick_gen_q <= expire_gen_q[e];
    end
  end

endmodule
