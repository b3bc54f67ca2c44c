// Template diversion

module gq_tx_tpl
  import gq_pkg::*;
  import gq_tx_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     push,
    input  gq_tx_beat_t              push_beat,
    input  logic                     parse_valid,
    input  gq_parse_t                parse,
    output logic                     tpl_valid,
    output logic        [DATA_W-1:0] tpl_data,
    output logic        [KEEP_W-1:0] tpl_keep,
    output logic                     tpl_last,
    output logic                     tpl_err,
    output gq_parse_t                tpl_parse
);

  // Delay the beats by the parser latency, so the last one meets its result
  logic        [PARSE_LAT-1:0] valid_q;
  gq_tx_beat_t                 beat_q  [PARSE_LAT];
  gq_parse_t                   parse_q;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[PARSE_LAT-2:0], push};
  end

  always_ff @(posedge clk) begin
    beat_q[0] <= push_beat;
    for (int unsigned s = 1; s < PARSE_LAT; s++) beat_q[s] <= beat_q[s-1];
  end

  // A cut template has its result before its last beat, so hold it
  always_ff @(posedge clk) begin
    if (parse_valid) parse_q <= parse;
  end

  assign tpl_valid = valid_q[PARSE_LAT-1];
  assign tpl_data  = beat_q[PARSE_LAT-1].data;
  assign tpl_keep  = beat_q[PARSE_LAT-1].keep;
  assign tpl_last  = beat_q[PARSE_LAT-1].last;
  assign tpl_err   = beat_q[PARSE_LAT-1].err;
  assign tpl_parse = parse_valid ? parse : parse_q;

  logic unused_idx;
  assign unused_idx = ^beat_q[PARSE_LAT-1].idx;

endmodule
