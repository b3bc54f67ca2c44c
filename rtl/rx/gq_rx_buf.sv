// Ingress output buffer

module gq_rx_buf #(
    parameter  int unsigned WIDTH = 64,
    parameter  int unsigned DEPTH = 64,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  logic [WIDTH-1:0] in_word,
    output logic [CNT_W-1:0] held,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_word
);

  localparam int unsigned HEAD_DEPTH = 2;

  // Two head registers in front of the RAM keep the oldest beat in flops, so the
  // output never waits for the registered RAM read.
  logic [WIDTH-1:0] head         [HEAD_DEPTH];
  logic [      1:0] head_count;
  logic [CNT_W-1:0] ram_count;
  logic             read_pending;
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [WIDTH-1:0] ram_data;
  logic             ram_idle;
  logic             pop;
  logic             bypass;
  logic             to_head;
  logic             to_ram;
  logic             read_go;
  logic             pop_head;
  logic [      1:0] head_base;
  logic             ram_slot;
  logic             in_slot;

  // Present the oldest beat, or the entering one when nothing is held
  always_comb begin
    ram_idle  = (ram_count == '0) && !read_pending;
    out_valid = (head_count != '0) || (in_valid && ram_idle);
    out_word  = (head_count != '0) ? head[0] : in_word;
    pop       = out_valid && out_ready;
    pop_head  = pop && (head_count != '0);
  end

  // Route the entering beat behind a RAM word that arrives in the same cycle
  always_comb begin
    head_base = head_count - 2'(pop_head) + 2'(read_pending);
    bypass    = in_valid && ram_idle && (head_count == '0) && out_ready;
    to_head   = in_valid && !bypass && (ram_count == '0) && (head_base < 2'(HEAD_DEPTH));
    to_ram    = in_valid && !bypass && !to_head;
    read_go   = (ram_count != '0) && (head_base < 2'(HEAD_DEPTH));
    ram_slot  = 1'(head_count - 2'(pop_head));
    in_slot   = 1'(head_base);
  end

  always_ff @(posedge clk) begin
    if (pop_head) head[0] <= head[1];
    if (read_pending) head[ram_slot] <= ram_data;
    if (to_head) head[in_slot] <= in_word;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_count   <= '0;
      ram_count    <= '0;
      read_pending <= 1'b0;
      wr_ptr       <= '0;
      rd_ptr       <= '0;
      held         <= '0;
    end else begin
      head_count   <= head_base + 2'(to_head);
      ram_count    <= ram_count + CNT_W'(to_ram) - CNT_W'(read_go);
      read_pending <= read_go;
      if (to_ram) wr_ptr <= wr_ptr + 1'b1;
      if (read_go) rd_ptr <= rd_ptr + 1'b1;
      held <= held + CNT_W'(in_valid) - CNT_W'(pop);
    end
  end

  gq_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (to_ram),
      .wr_addr(wr_ptr),
      .wr_data(in_word),
      .rd_en  (read_go),
      .rd_addr(rd_ptr),
      .rd_data(ram_data)
  );

endmodule
