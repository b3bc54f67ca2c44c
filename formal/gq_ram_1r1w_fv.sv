// RAM formal harness

module gq_ram_1r1w_fv
  import gq_pkg::*;
#(
    localparam gq_event_t   BLANK  = '0,
    parameter  int unsigned WIDTH  = EVENT_W - $bits(BLANK.reserved),
    parameter  int unsigned DEPTH  = EVQ_DEPTH,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned BIT_W  = $clog2(WIDTH)
) (
    input logic              clk,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [ WIDTH-1:0] wr_data,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr
);

  logic [ WIDTH-1:0] rd_data;
  logic              init_q = 1'b1;
  logic [ADDR_W-1:0] track_word;
  logic [ BIT_W-1:0] track_bit;
  logic              word_bit_q;
  logic              word_read_q;
  logic              word_read_bit_q;
  logic              stored;

  gq_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // Pick one word and bit once, as registers without reset that never change
  always_ff @(posedge clk) begin
    init_q     <= 1'b0;
    track_word <= track_word;
    track_bit  <= track_bit;
  end

  // Model the picked bit as the event queue harness does, starting from the stored bit
  always_ff @(posedge clk) begin
    if (wr_en && wr_addr == track_word) word_bit_q <= wr_data[track_bit];
    word_read_q     <= rd_en && rd_addr == track_word;
    word_read_bit_q <= word_bit_q;
  end

  assign stored = u_dut.g_flops.mem[track_word][track_bit];

  always_comb begin
    assume (32'(track_bit) < WIDTH);
    if (init_q) assume (word_bit_q == stored && !word_read_q);
  end

  // A read returns the word as it was before the read, also when the same cycle writes it
  always_comb begin
    a_layout_word : assert (word_bit_q == stored);
    if (word_read_q) a_read : assert (rd_data[track_bit] == word_read_bit_q);
  end

endmodule
