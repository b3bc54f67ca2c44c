// RAM property checker

module gq_ram_1r1w_fv_chk #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [ WIDTH-1:0] wr_data,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic [ WIDTH-1:0] rd_data
);

  logic [WIDTH-1:0] model       [DEPTH];
  logic [DEPTH-1:0] written;
  logic             read_q;
  logic [WIDTH-1:0] read_word_q;

  // Start with no word written, because the RAM has no reset
  initial begin
    written = '0;
    read_q  = 1'b0;
  end

  // Keep every written word, and what a read should return
  always @(posedge clk) begin
    if (wr_en) begin
      model[wr_addr]   <= wr_data;
      written[wr_addr] <= 1'b1;
    end
    read_q      <= rd_en && written[rd_addr];
    read_word_q <= model[rd_addr];
  end

  // A read returns the word as it was before the read, also when the same cycle writes it
  a_read :
  assert property (@(posedge clk) read_q |-> rd_data == read_word_q);

endmodule
