// First-in first-out queue with triplicated pointers and optional check bits on its entries.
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
    output logic               tmr_corrected_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CHECK_W = (CHECKED_W > 0) ? ECC_CHECK_W : 0;
  localparam int unsigned STORE_W = WIDTH + CHECK_W;

  if (CHECKED_W > WIDTH || CHECKED_W > ECC_DATA_W) begin : g_bad_checked
    $error("cv_sram_queue: CHECKED_W must not exceed WIDTH or the SECDED data width");
  end

  typedef struct packed {
    logic [PTR_W-1:0]   read_ptr;
    logic [PTR_W-1:0]   write_ptr;
    logic [COUNT_W-1:0] count;
  } pointers_t;

  pointers_t pointers_q;
  pointers_t pointers_d;
  logic [DEPTH-1:0][STORE_W-1:0] slot_q;
  logic [STORE_W-1:0] push_store;
  logic [STORE_W-1:0] head_store;
  logic push_ok;
  logic pop_ok;
  logic pointers_corrected;
  logic head_corrected;

  assign push_ok = push_i && (pointers_q.count != COUNT_W'(DEPTH));
  assign pop_ok  = pop_i && (pointers_q.count != '0);

  // POINTERS
  always_comb begin
    pointers_d = pointers_q;
    if (push_ok) begin
      pointers_d.write_ptr = (pointers_q.write_ptr == PTR_W'(DEPTH - 1)) ? '0 :
          pointers_q.write_ptr + 1'b1;
    end
    if (pop_ok) begin
      pointers_d.read_ptr = (pointers_q.read_ptr == PTR_W'(DEPTH - 1)) ? '0 :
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

  // STORAGE
  always_ff @(posedge clk) begin
    if (push_ok) begin
      slot_q[pointers_q.write_ptr] <= push_store;
    end
  end

  assign head_store = slot_q[pointers_q.read_ptr];

  // CHECK BITS
  // The checked field is encoded on push and corrected at the head, so one upset flop in a slot
  // never reaches the consumer.
  if (CHECKED_W > 0) begin : g_checked
    ecc_check_t push_check;
    ecc_word_t head_word;
    logic [ECC_DATA_W-1:0] head_fixed;
    logic head_single_error;
    logic [ECC_SYND_W-1:0] unused_syndrome;
    logic unused_double_error;

    cv_secded_enc u_enc (
        .data_i (ECC_DATA_W'(push_data_i[CHECKED_W-1:0])),
        .check_o(push_check)
    );

    assign push_store = {push_check, push_data_i};
    assign head_word = '{
            check: head_store[STORE_W-1:WIDTH],
            data: ECC_DATA_W'(head_store[CHECKED_W-1:0])
        };

    cv_secded_dec u_dec (
        .word_i         (head_word),
        .data_o         (head_fixed),
        .syndrome_o     (unused_syndrome),
        .corrected_o    (head_single_error),
        .uncorrectable_o(unused_double_error)
    );

    always_comb begin
      head_o = head_store[WIDTH-1:0];
      head_o[CHECKED_W-1:0] = head_fixed[CHECKED_W-1:0];
    end

    assign head_corrected = head_single_error && (pointers_q.count != '0);

    if (CHECKED_W < ECC_DATA_W) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^head_fixed[ECC_DATA_W-1:CHECKED_W];
    end
  end else begin : g_plain
    assign push_store = push_data_i;
    assign head_o = head_store;
    assign head_corrected = 1'b0;
  end

  assign empty_o = (pointers_q.count == '0);
  assign full_o = (pointers_q.count == COUNT_W'(DEPTH));
  assign count_o = pointers_q.count;
  assign tmr_corrected_o = pointers_corrected || head_corrected;

endmodule
