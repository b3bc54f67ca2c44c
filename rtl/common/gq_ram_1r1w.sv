// One-read one-write RAM wrapper

module gq_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [WIDTH-1:0]  wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [WIDTH-1:0]  rd_data
);

`ifdef GQ_RAM_MACROS
  localparam int unsigned MACRO_W = 64;
  localparam int unsigned TILES = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam bit USE_MACRO = (WIDTH * DEPTH > 4096) && (DEPTH == 64 || DEPTH == 128);

  if (USE_MACRO) begin : g_macro
    logic [TILES*MACRO_W-1:0] wr_wide;
    logic [TILES*MACRO_W-1:0] rd_wide;

    assign wr_wide = {{(TILES * MACRO_W - WIDTH) {1'b0}}, wr_data};
    assign rd_data = rd_wide[WIDTH-1:0];

    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      if (DEPTH == 64) begin : g_64
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_addr),
            .rdata_out(rd_wide[tile*MACRO_W+:MACRO_W]),
            .wen_in   (wr_en),
            .waddr_in (wr_addr),
            .wdata_in (wr_wide[tile*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}})
        );
      end else begin : g_128
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_addr),
            .rdata_out(rd_wide[tile*MACRO_W+:MACRO_W]),
            .wen_in   (wr_en),
            .waddr_in (wr_addr),
            .wdata_in (wr_wide[tile*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}})
        );
      end
    end
  end else begin : g_flops
`else
  begin : g_flops
`endif
    logic [WIDTH-1:0] mem[DEPTH];

    // Write port
    always_ff @(posedge clk) begin
      if (wr_en) mem[wr_addr] <= wr_data;
    end

    // Registered read port
    always_ff @(posedge clk) begin
      if (rd_en) rd_data <= mem[rd_addr];
    end
  end

endmodule
