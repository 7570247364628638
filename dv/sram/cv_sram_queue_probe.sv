// Testbench upsets of single flops in one SRAM queue, bound into every cv_sram_queue.
module cv_sram_queue_probe #(
    parameter int unsigned WIDTH     = 8,
    parameter int unsigned DEPTH     = 4,
    parameter int unsigned CHECKED_W = 0,
    parameter int unsigned STORE_W   = 8
) (
    input logic clk,
    input logic slot_push,
    input logic head_load,
    input int   write_ptr,
    input int   read_ptr,
    input int   count
);
  import cv_sram_tb_pkg::*;

  localparam int unsigned SLOTS = DEPTH - 1;

  int id;
  bit slot_flipped [DEPTH];
  bit head_flipped;

  initial begin
    id = register_queue(STORE_W, WIDTH, CHECKED_W, $sformatf("%m"));
  end

  // FLOP FLIPS
  // The head keeps its checked field in three copies and no check bits, so a check-bit flip
  // aimed at the head lands on one copy of a checked bit instead.
  if (SLOTS > 0) begin : g_slot_flip
    task automatic flip(int slot, int bit_index);
      cv_sram_queue.g_slots.slot_q[slot][bit_index] = ~cv_sram_queue.g_slots.slot_q[slot][bit_index];
    endtask

    function automatic bit peek(int slot, int bit_index);
      return cv_sram_queue.g_slots.slot_q[slot][bit_index];
    endfunction
  end else begin : g_slot_flip
    task automatic flip(int slot, int bit_index);
      $fatal(1, "%m: queue of depth one has no slots (slot %0d bit %0d)", slot, bit_index);
    endtask

    function automatic bit peek(int slot, int bit_index);
      $fatal(1, "%m: queue of depth one has no slots (slot %0d bit %0d)", slot, bit_index);
      return 1'b0;
    endfunction
  end

  if (CHECKED_W > 0) begin : g_copy_flip
    task automatic flip(int copy, int bit_index);
      if (copy == 0) begin
        cv_sram_queue.g_head_checked.u_head.g_copy[0].u_copy.copy_q[bit_index] =
            ~cv_sram_queue.g_head_checked.u_head.g_copy[0].u_copy.copy_q[bit_index];
      end else if (copy == 1) begin
        cv_sram_queue.g_head_checked.u_head.g_copy[1].u_copy.copy_q[bit_index] =
            ~cv_sram_queue.g_head_checked.u_head.g_copy[1].u_copy.copy_q[bit_index];
      end else begin
        cv_sram_queue.g_head_checked.u_head.g_copy[2].u_copy.copy_q[bit_index] =
            ~cv_sram_queue.g_head_checked.u_head.g_copy[2].u_copy.copy_q[bit_index];
      end
    endtask
  end else begin : g_copy_flip
    task automatic flip(int copy, int bit_index);
      $fatal(1, "%m: queue without a checked field has no head copies (copy %0d bit %0d)", copy,
             bit_index);
    endtask
  end

  if (CHECKED_W < WIDTH) begin : g_plain_flip
    task automatic flip(int bit_index);
      cv_sram_queue.g_head_plain.head_q[bit_index] = ~cv_sram_queue.g_head_plain.head_q[bit_index];
    endtask
  end else begin : g_plain_flip
    task automatic flip(int bit_index);
      $fatal(1, "%m: head holds no unchecked bit %0d", bit_index);
    endtask
  end

  task automatic flip_head(int bit_index);
    int copy = $urandom_range(2);
    if (bit_index >= int'(WIDTH)) begin
      g_copy_flip.flip(copy, (bit_index - WIDTH) % CHECKED_W);
    end else if (bit_index < int'(CHECKED_W)) begin
      g_copy_flip.flip(copy, bit_index);
    end else begin
      g_plain_flip.flip(bit_index);
    end
  endtask

  // FLIP PAIRS
  always @(negedge clk) begin
    if (queue_pair_pending && queue_pair_target == id) begin
      if (SLOTS > 0 && count >= 2 && !queue_pair_head) begin
        queue_pair_value = '0;
        for (int b = 0; b < int'(STORE_W); b++) begin
          queue_pair_value[b] = g_slot_flip.peek(read_ptr, b);
        end
        g_slot_flip.flip(read_ptr, queue_pair_bit[0]);
        g_slot_flip.flip(read_ptr, queue_pair_bit[1]);
        queue_pair_pending = 0;
      end else if ((SLOTS == 0 || queue_pair_head) && count == 1 && queue_pair_plain) begin
        g_plain_flip.flip(queue_pair_bit[0]);
        g_plain_flip.flip(queue_pair_bit[1]);
        queue_pair_pending = 0;
      end else if ((SLOTS == 0 || queue_pair_head) && count == 1) begin
        g_copy_flip.flip(queue_pair_copy[0], queue_pair_bit[0]);
        g_copy_flip.flip(queue_pair_copy[1], queue_pair_bit[1]);
        queue_pair_pending = 0;
      end
    end
  end

  // A place takes at most one upset until it is loaded again, so every entry sees one flop flip
  // per place it passes through.
  always @(posedge clk) begin
    if (slot_push) slot_flipped[write_ptr] = 0;
    if (head_load) head_flipped = 0;
  end

  always @(negedge clk) begin
    if (queue_flip_pending && queue_flip_target == id && count != 0) begin
      automatic int entry = $urandom_range(count - 1);
      if (entry == 0 && !head_flipped) begin
        flip_head(queue_flip_bit);
        head_flipped = 1;
        queue_flip_pending = 0;
      end else if (entry != 0) begin
        automatic int slot = (read_ptr + entry - 1) % SLOTS;
        if (!slot_flipped[slot]) begin
          g_slot_flip.flip(slot, queue_flip_bit);
          slot_flipped[slot] = 1;
          queue_flip_pending = 0;
        end
      end
    end
  end

endmodule
