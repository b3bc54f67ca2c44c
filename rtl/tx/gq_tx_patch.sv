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

  localparam int unsigned POS_W = 9;

  // Halfword position of the beat relative to the checksum halfword
  logic signed [POS_W-1:0] beat_pos;

  assign beat_pos = $signed({2'b00, idx, 4'b0000}) - $signed({3'b000, desc.off_idx, 1'b0});

  // Each halfword has at most one source, so the picks are ORed
  always_comb begin
    for (int unsigned j = 0; j < HW_PER_BEAT; j++) begin
      logic signed [POS_W-1:0] pos;
      logic        [     15:0] word;
      logic        [     15:0] pick;
      logic                    hit;
      pos  = beat_pos + POS_W'(j);
      word = {data_in[16*j+:8], data_in[16*j+8+:8]};
      hit  = 1'b0;
      pick = '0;
      if (desc.csum_en && pos == POS_W'(HW_CSUM)) begin
        hit  = 1'b1;
        pick = pick | desc.csum;
      end
      for (int unsigned k = 0; k < CORR_WORDS; k++) begin
        if (desc.corr_en && pos == POS_W'(HW_CORR + k)) begin
          hit  = 1'b1;
          pick = pick | desc.corr[63-16*k-:16];
        end
      end
      for (int unsigned k = 0; k < TS_WORDS; k++) begin
        if (desc.ts_en && pos == POS_W'(HW_TS + k)) begin
          hit  = 1'b1;
          pick = pick | desc.ts[79-16*k-:16];
        end
      end
      if (apply && hit) word = pick;
      data_out[16*j+:16] = {word[7:0], word[15:8]};
    end
  end

endmodule
