// Testbench upsets of single flops in one SRAM queue, bound into every cv_sram_queue.
module cv_sram_queue_probe #(
    parameter int unsigned WIDTH     = 8,
    parameter int unsigned DEPTH     = 4,
    parameter int unsigned CHECKED_W = 0,
    parameter int unsigned STORE_W   = 8
) (
    input logic clk,
    input logic push_ok,
    input int   write_ptr,
    input int   read_ptr,
    input int   count
);
  import cv_sram_tb_pkg::*;

  int id;
  bit flipped[DEPTH];

  initial begin
    id = register_queue(STORE_W, WIDTH, CHECKED_W, $sformatf("%m"));
  end

  // A slot takes at most one upset until it is written again, so every entry sees one flop flip.
  always @(posedge clk) begin
    if (push_ok) flipped[write_ptr] = 0;
  end

  always @(negedge clk) begin
    if (queue_flip_pending && queue_flip_target == id && count != 0) begin
      automatic int slot = (read_ptr + $urandom_range(count - 1)) % DEPTH;
      if (!flipped[slot]) begin
        cv_sram_queue.slot_q[slot][queue_flip_bit] = ~cv_sram_queue.slot_q[slot][queue_flip_bit];
        flipped[slot] = 1;
        queue_flip_slot = slot;
        queue_flip_pending = 0;
      end
    end
  end

endmodule
