// Field patch of one beat

module gq_tx_patch
  import gq_pkg::*;
  import gq_tx_pkg::*;
(
    input  logic                     apply,
    input  gq_tx_desc_t              desc,
    input  logic        [ IDX_W-1:0] idx,
    input  logic        [DATA_W-1:0] data_in,
    output logic        [DATA_W-1:0] data_out
);

  localparam int unsigned POS_W = 8;

  // Both the beat start and the checksum sit on even halfwords, so every
  // field word lands where (word - halfword) / 2 equals the beat offset below
  localparam int HIT_MIN = -((HW_PER_BEAT - 2) / 2);
  localparam int HIT_MAX = (HW_TS + TS_WORDS - 1) / 2;
  localparam int HIT_N = HIT_MAX - HIT_MIN + 1;

  // Beat start relative to the checksum, in pairs of halfwords
  logic signed [POS_W-1:0] beat_pos;
  logic        [HIT_N-1:0] at;

  assign beat_pos = $signed({1'b0, idx, 3'b000}) - $signed({2'b00, desc.off_idx});

  always_comb begin
    for (int k = HIT_MIN; k <= HIT_MAX; k++) at[k-HIT_MIN] = beat_pos == POS_W'(k);
  end

  // Each halfword has at most one source, so the picks are ORed
  always_comb begin
    for (int j = 0; j < int'(HW_PER_BEAT); j++) begin
      logic [15:0] word;
      logic [15:0] pick;
      logic        hit;
      word = {data_in[16*j+:8], data_in[16*j+8+:8]};
      hit  = 1'b0;
      pick = '0;
      if ((int'(HW_CSUM) - j) % 2 == 0 && (int'(HW_CSUM) - j) / 2 >= HIT_MIN) begin
        if (desc.csum_en && at[(int'(HW_CSUM)-j)/2-HIT_MIN]) begin
          hit  = 1'b1;
          pick = pick | desc.csum;
        end
      end
      for (int k = 0; k < int'(CORR_WORDS); k++) begin
        if ((int'(HW_CORR) + k - j) % 2 == 0 && (int'(HW_CORR) + k - j) / 2 >= HIT_MIN) begin
          if (desc.corr_en && at[(int'(HW_CORR)+k-j)/2-HIT_MIN]) begin
            hit  = 1'b1;
            pick = pick | desc.corr[63-16*k-:16];
          end
        end
      end
      for (int k = 0; k < int'(TS_WORDS); k++) begin
        if ((int'(HW_TS) + k - j) % 2 == 0 && (int'(HW_TS) + k - j) / 2 >= HIT_MIN) begin
          if (desc.ts_en && at[(int'(HW_TS)+k-j)/2-HIT_MIN]) begin
            hit  = 1'b1;
            pick = pick | desc.ts[79-16*k-:16];
          end
        end
      end
      if (apply && hit) word = pick;
      data_out[16*j+:16] = {word[7:0], word[15:8]};
    end
  end

endmodule
