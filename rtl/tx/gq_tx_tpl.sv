// Template diversion

module gq_tx_tpl
  import gq_pkg::*;
  import gq_tx_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     push,
    input  gq_tx_beat_t              push_beat,
    input  gq_parse_t                parse,
    output logic                     tpl_valid,
    output logic        [DATA_W-1:0] tpl_data,
    output logic        [KEEP_W-1:0] tpl_keep,
    output logic                     tpl_last,
    output logic                     tpl_err,
    output gq_parse_t                tpl_parse
);

  // Delay the beats by the parser latency, so the last one meets its result
  logic [PARSE_LAT-1:0]             valid_q;
  logic [PARSE_LAT-1:0][DATA_W-1:0] data_q;
  logic [PARSE_LAT-1:0][BYTE_W-1:0] last_byte_q;
  logic [PARSE_LAT-1:0]             last_q;
  logic [PARSE_LAT-1:0]             err_q;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[PARSE_LAT-2:0], push};
  end

  always_ff @(posedge clk) begin
    data_q      <= {data_q[PARSE_LAT-2:0], push_beat.data};
    last_byte_q <= {last_byte_q[PARSE_LAT-2:0], push_beat.last_byte};
    last_q      <= {last_q[PARSE_LAT-2:0], push_beat.last};
    err_q       <= {err_q[PARSE_LAT-2:0], push_beat.err};
  end

  assign tpl_valid = valid_q[PARSE_LAT-1];
  assign tpl_data  = data_q[PARSE_LAT-1];
  assign tpl_keep  = last_byte_keep(last_byte_q[PARSE_LAT-1]);
  assign tpl_last  = last_q[PARSE_LAT-1];
  assign tpl_err   = err_q[PARSE_LAT-1];

  // The parser holds each result until the next one, and the next frame ends
  // at least one cycle after the last template beat, so the template still
  // sees its own result when its last beat comes out.
  assign tpl_parse = parse;

  logic unused_idx;
  assign unused_idx = ^push_beat.idx;

endmodule
