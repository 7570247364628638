// W beat store of the DMR hold buffer with its read pipeline and corrected output queue.
module cv_hold_beats
  import cv_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_por_ni,
    input  logic                         write_i,
    input  logic   [HOLD_BEAT_IDX_W-1:0] write_idx_i,
    input  axi_w_t                       write_beat_i,
    input  logic                         read_i,
    input  logic   [HOLD_BEAT_IDX_W-1:0] read_idx_i,
    input  logic                         read_last_i,
    output logic                         read_ready_o,
    output logic                         out_valid_o,
    input  logic                         out_ready_i,
    output axi_w_t                       out_beat_o,
    output logic                         out_error_o,
    output logic                         corrected_o
);

  // Three queue slots cover the one-cycle macro read and the issue decision made one cycle
  // ahead, so reads stream at one beat per cycle.
  localparam int unsigned SLOTS = 3;
  localparam int unsigned SLOT_IDX_W = 2;
  localparam int unsigned CREDIT_W = 2;

  // Data keeps the lane check bits, strobes get check bits of their own.
  typedef struct packed {
    ecc_check_t            strb_check;
    logic [AXI_STRB_W-1:0] strb;
    ecc_word_t             word;
  } stored_beat_t;

  typedef struct packed {
    logic [SLOTS-1:0]      last;
    logic [SLOT_IDX_W-1:0] head;
    logic [SLOT_IDX_W-1:0] tail;
    logic [CREDIT_W-1:0]   count;
    logic [CREDIT_W-1:0]   credits;
    logic                  reading;
    logic                  reading_last;
  } queue_state_t;

  stored_beat_t write_word;
  stored_beat_t read_word;
  stored_beat_t [SLOTS-1:0] slot_q;
  stored_beat_t head_word;
  ecc_check_t strb_check;
  queue_state_t state_q;
  queue_state_t state_d;
  logic state_corrected;
  logic pop;

  logic [ECC_DATA_W-1:0] data_fixed;
  logic [ECC_DATA_W-1:0] strb_fixed;
  logic [ECC_SYND_W-1:0] unused_data_syndrome;
  logic [ECC_SYND_W-1:0] unused_strb_syndrome;
  logic unused_data_corrected;
  logic unused_strb_corrected;
  logic data_uncorrectable;
  logic strb_uncorrectable;
  logic unused_strb_pad;
  logic unused_write_last;

  // RAM
  cv_secded_enc u_strb_enc (
      .data_i (ECC_DATA_W'(write_beat_i.strb)),
      .check_o(strb_check)
  );

  assign write_word.strb_check = strb_check;
  assign write_word.strb = write_beat_i.strb;
  assign write_word.word.check = write_beat_i.check;
  assign write_word.word.data = write_beat_i.data;
  assign unused_write_last = write_beat_i.last;

  cv_ram_sp #(
      .DEPTH(HOLD_BEATS),
      .WIDTH($bits(stored_beat_t))
  ) u_ram (
      .clk    (clk),
      .en_i   (write_i || read_i),
      .we_i   (write_i),
      .addr_i (write_i ? write_idx_i : read_idx_i),
      .wdata_i(write_word),
      .rdata_o(read_word)
  );

  // OUTPUT QUEUE
  // A read is issued only against a free credit, so the macro data always finds a slot.
  assign read_ready_o = (state_q.credits != CREDIT_W'(SLOTS));
  assign out_valid_o = (state_q.count != '0);
  assign pop = out_valid_o && out_ready_i;

  always_comb begin
    state_d = state_q;
    state_d.reading = read_i && !write_i;
    state_d.reading_last = read_last_i;

    if (state_q.reading) begin
      state_d.last[state_q.tail] = state_q.reading_last;
      state_d.tail = (state_q.tail == SLOT_IDX_W'(SLOTS - 1)) ? '0 : state_q.tail + 1'b1;
    end
    if (pop) begin
      state_d.head = (state_q.head == SLOT_IDX_W'(SLOTS - 1)) ? '0 : state_q.head + 1'b1;
    end

    state_d.count   = state_q.count + CREDIT_W'(state_q.reading) - CREDIT_W'(pop);
    state_d.credits = state_q.credits + CREDIT_W'(read_i && !write_i) - CREDIT_W'(pop);
  end

  cv_tmr_reg #(
      .WIDTH($bits(queue_state_t))
  ) u_state (
      .clk        (clk),
      .rst_ni     (rst_por_ni),
      .en_i       (1'b1),
      .d_i        (state_d),
      .q_o        (state_q),
      .corrected_o(state_corrected)
  );

  always_ff @(posedge clk) begin
    if (state_q.reading) begin
      slot_q[state_q.tail] <= read_word;
    end
  end

  // CORRECTION AT THE HEAD
  assign head_word = slot_q[state_q.head];

  cv_secded_dec u_data_dec (
      .word_i         (head_word.word),
      .data_o         (data_fixed),
      .syndrome_o     (unused_data_syndrome),
      .corrected_o    (unused_data_corrected),
      .uncorrectable_o(data_uncorrectable)
  );

  cv_secded_dec u_strb_dec (
      .word_i         ({head_word.strb_check, ECC_DATA_W'(head_word.strb)}),
      .data_o         (strb_fixed),
      .syndrome_o     (unused_strb_syndrome),
      .corrected_o    (unused_strb_corrected),
      .uncorrectable_o(strb_uncorrectable)
  );

  assign unused_strb_pad = ^strb_fixed[ECC_DATA_W-1:AXI_STRB_W];

  // An uncorrectable beat leaves with null strobes, so no corrupt byte reaches the device.
  assign out_error_o = out_valid_o && (data_uncorrectable || strb_uncorrectable);
  assign out_beat_o.check = head_word.word.check;
  assign out_beat_o.data = out_error_o ? '0 : data_fixed;
  assign out_beat_o.strb = out_error_o ? '0 : strb_fixed[AXI_STRB_W-1:0];
  assign out_beat_o.last = state_q.last[state_q.head];

  assign corrected_o = state_corrected;

endmodule
