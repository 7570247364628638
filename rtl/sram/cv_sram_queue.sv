// First-in first-out queue with triplicated pointers, a registered head and optional check bits.
module cv_sram_queue
  import cv_pkg::*;
#(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned CHECKED_W = 0,  // low entry bits kept under SECDED check bits
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_ni,
    input  logic               push_i,
    input  logic [  WIDTH-1:0] push_data_i,
    input  logic               pop_i,
    output logic [  WIDTH-1:0] head_o,
    output logic               empty_o,
    output logic               full_o,
    output logic [COUNT_W-1:0] count_o,
    output logic               uncorrectable_o,      // the head failed its check on the way in
    output logic               uncorrectable_new_o,  // first cycle of such a head
    output logic               tmr_corrected_o
);

  // The head entry has a register of its own and the entries behind it wait in the slots.
  localparam int unsigned SLOTS = DEPTH - 1;
  localparam int unsigned PTR_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned CHECK_W = (CHECKED_W > 0) ? ECC_CHECK_W : 0;
  localparam int unsigned STORE_W = WIDTH + CHECK_W;

  if (CHECKED_W > WIDTH || CHECKED_W > ECC_DATA_W) begin : g_bad_checked
    $error("cv_sram_queue: CHECKED_W must not exceed WIDTH or the SECDED data width");
  end

  if (DEPTH == 0) begin : g_bad_depth
    $error("cv_sram_queue: DEPTH must be at least one");
  end

  typedef struct packed {
    logic [PTR_W-1:0]   read_ptr;
    logic [PTR_W-1:0]   write_ptr;
    logic [COUNT_W-1:0] count;
  } pointers_t;

  pointers_t pointers_q;
  pointers_t pointers_d;
  logic push_ok;
  logic pop_ok;
  logic slots_busy;
  logic slot_push;
  logic slot_pop;
  logic head_load;
  logic [WIDTH-1:0] slot_head;
  logic [WIDTH-1:0] head_d;
  logic pointers_corrected;
  logic slot_corrected;
  logic slot_uncorrectable;
  logic head_corrected;
  logic poison_corrected;

  assign push_ok = push_i && (pointers_q.count != COUNT_W'(DEPTH));
  assign pop_ok = pop_i && (pointers_q.count != '0);

  // ENTRY MOVES
  // A push skips the slots when the head is free and nothing waits in them. The next head is
  // chosen without pop_i, which arrives late from the consumer's arbitration.
  assign slot_pop = pop_ok && slots_busy;
  assign slot_push = push_ok && (slots_busy || ((pointers_q.count == COUNT_W'(1)) && !pop_ok));
  assign head_load = slot_pop || (push_ok && !slot_push);
  assign head_d = slots_busy ? slot_head : push_data_i;

  // POINTERS
  always_comb begin
    pointers_d = pointers_q;
    if (slot_push) begin
      pointers_d.write_ptr = (SLOTS < 2 || pointers_q.write_ptr == PTR_W'(SLOTS - 1)) ? '0 :
          pointers_q.write_ptr + 1'b1;
    end
    if (slot_pop) begin
      pointers_d.read_ptr = (SLOTS < 2 || pointers_q.read_ptr == PTR_W'(SLOTS - 1)) ? '0 :
          pointers_q.read_ptr + 1'b1;
    end
    pointers_d.count = pointers_q.count + COUNT_W'(push_ok) - COUNT_W'(pop_ok);
  end

  cv_tmr_reg #(
      .WIDTH($bits(pointers_t))
  ) u_pointers (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (pointers_d),
      .q_o        (pointers_q),
      .corrected_o(pointers_corrected)
  );

  // SLOTS
  if (SLOTS > 0) begin : g_slots
    logic [SLOTS-1:0][STORE_W-1:0] slot_q;
    logic [STORE_W-1:0] push_store;
    logic [STORE_W-1:0] read_store;

    assign slots_busy = (pointers_q.count > COUNT_W'(1));

    always_ff @(posedge clk) begin
      if (slot_push) begin
        slot_q[pointers_q.write_ptr] <= push_store;
      end
    end

    assign read_store = slot_q[pointers_q.read_ptr];

    // The checked field is encoded on its way into a slot and corrected on its way to the head
    if (CHECKED_W > 0) begin : g_checked
      ecc_check_t push_check;
      ecc_word_t read_word;
      logic [ECC_DATA_W-1:0] read_fixed;
      logic read_single_error;
      logic read_double_error;
      logic [ECC_SYND_W-1:0] unused_syndrome;

      cv_secded_enc u_enc (
          .data_i (ECC_DATA_W'(push_data_i[CHECKED_W-1:0])),
          .check_o(push_check)
      );

      assign push_store = {push_check, push_data_i};
      assign read_word = '{
              check: read_store[STORE_W-1:WIDTH],
              data: ECC_DATA_W'(read_store[CHECKED_W-1:0])
          };

      cv_secded_dec u_dec (
          .word_i         (read_word),
          .data_o         (read_fixed),
          .syndrome_o     (unused_syndrome),
          .corrected_o    (read_single_error),
          .uncorrectable_o(read_double_error)
      );

      always_comb begin
        slot_head = read_store[WIDTH-1:0];
        slot_head[CHECKED_W-1:0] = read_fixed[CHECKED_W-1:0];
      end

      assign slot_corrected = read_single_error && slots_busy;
      assign slot_uncorrectable = read_double_error && slots_busy;

      if (CHECKED_W < ECC_DATA_W) begin : g_pad
        logic unused_pad;
        assign unused_pad = ^read_fixed[ECC_DATA_W-1:CHECKED_W];
      end
    end else begin : g_plain
      assign push_store = push_data_i;
      assign slot_head = read_store;
      assign slot_corrected = 1'b0;
      assign slot_uncorrectable = 1'b0;
    end
  end else begin : g_no_slots
    logic unused_pointers;

    assign slots_busy = 1'b0;
    assign slot_head = '0;
    assign slot_corrected = 1'b0;
    assign slot_uncorrectable = 1'b0;
    assign unused_pointers = ^{pointers_q.read_ptr, pointers_q.write_ptr};
  end

  // HEAD REGISTER
  // The checked field of the head is held in three copies rather than under check bits, so the
  // consumer takes it from a voter instead of a decoder.
  if (CHECKED_W > 0) begin : g_head_checked
    cv_tmr_reg #(
        .WIDTH(CHECKED_W)
    ) u_head (
        .clk        (clk),
        .rst_ni     (rst_ni),
        .en_i       (head_load),
        .d_i        (head_d[CHECKED_W-1:0]),
        .q_o        (head_o[CHECKED_W-1:0]),
        .corrected_o(head_corrected)
    );
  end else begin : g_head_unchecked
    assign head_corrected = 1'b0;
  end

  if (CHECKED_W < WIDTH) begin : g_head_plain
    logic [WIDTH-1:CHECKED_W] head_q;

    always_ff @(posedge clk) begin
      if (head_load) begin
        head_q <= head_d[WIDTH-1:CHECKED_W];
      end
    end

    assign head_o[WIDTH-1:CHECKED_W] = head_q;
  end

  // POISONED HEAD
  // The decoder's verdict is loaded with the entry, so the consumer gates its valid with a
  // register and never waits for the decoder.
  if (CHECKED_W > 0 && SLOTS > 0) begin : g_poison
    typedef struct packed {
      logic poisoned;
      logic fresh;
    } poison_t;

    poison_t poison_q;
    poison_t poison_d;

    always_comb begin
      poison_d.poisoned = poison_q.poisoned && !pop_ok;
      poison_d.fresh = 1'b0;
      if (head_load) begin
        poison_d.poisoned = slot_uncorrectable;
        poison_d.fresh = slot_uncorrectable;
      end
    end

    cv_tmr_reg #(
        .WIDTH($bits(poison_t))
    ) u_poison (
        .clk        (clk),
        .rst_ni     (rst_ni),
        .en_i       (1'b1),
        .d_i        (poison_d),
        .q_o        (poison_q),
        .corrected_o(poison_corrected)
    );

    assign uncorrectable_o = poison_q.poisoned;
    assign uncorrectable_new_o = poison_q.fresh;
  end else begin : g_no_poison
    logic unused_slot_uncorrectable;

    assign unused_slot_uncorrectable = slot_uncorrectable;
    assign uncorrectable_o = 1'b0;
    assign uncorrectable_new_o = 1'b0;
    assign poison_corrected = 1'b0;
  end

  assign empty_o = (pointers_q.count == '0);
  assign full_o = (pointers_q.count == COUNT_W'(DEPTH));
  assign count_o = pointers_q.count;
  assign tmr_corrected_o = pointers_corrected || slot_corrected || head_corrected ||
      poison_corrected;

endmodule
