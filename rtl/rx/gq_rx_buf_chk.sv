// Ingress output buffer checker

module gq_rx_buf_chk #(
    parameter  int unsigned WIDTH = 64,
    parameter  int unsigned DEPTH = 64,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [CNT_W-1:0] held,
    input logic [      1:0] head_count,
    input logic [CNT_W-1:0] ram_count,
    input logic             read_pending,
    input logic             read_go,
    input logic             to_ram,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_word
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Occupancy adds up and never exceeds the RAM
  a_held_sum :
  assert property (32'(held) == 32'(head_count) + 32'(ram_count) + 32'(read_pending));
  a_held_max :
  assert property (32'(held) <= DEPTH);
  a_no_push_full :
  assert property (!(in_valid && 32'(held) == DEPTH));
  a_head_max :
  assert property (head_count <= 2'd2);

  // The oldest beat is always in the head while the RAM holds beats
  a_head_filled :
  assert property ((ram_count != '0 || read_pending) |-> head_count != '0);
  a_read_has_data :
  assert property (read_go |-> ram_count != '0);
  a_write_room :
  assert property (to_ram |-> 32'(ram_count) < DEPTH);

  // Presented beat is held until taken
  a_valid_held :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_word));
  a_valid_when_held :
  assert property (held != '0 |-> out_valid);

endmodule
