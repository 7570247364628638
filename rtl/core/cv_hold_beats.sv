// W beat store of the DMR hold buffer with its read pipeline, corrected output queue and W port.
module cv_hold_beats
  import cv_pkg::*;
  import cv_hold_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_por_ni,
    input  logic                         rst_gate_ni,
    input  logic                         w_valid_i,
    input  axi_w_t [          LANES-1:0] w_copy_i,
    input  logic                         place_ready_i,
    input  logic   [HOLD_BEAT_IDX_W-1:0] place_idx_i,
    input  logic                         read_ok_i,
    input  logic   [HOLD_BEAT_IDX_W-1:0] read_idx_i,
    input  logic                         read_last_i,
    output logic                         out_valid_o,
    input  logic                         out_ready_i,
    output axi_w_t [          LANES-1:0] w_copy_o,
    output logic                         out_error_o,
    output logic                         corrected_o
);

  localparam int unsigned SLOTS = OUT_SLOTS;
  localparam int unsigned SLOT_IDX_W = OUT_SLOT_IDX_W;
  localparam int unsigned COUNT_W = OUT_CREDIT_W;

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
    logic [COUNT_W-1:0]    count;
    logic                  reading;
    logic                  reading_last;
  } queue_state_t;

  axi_w_t write_beat;
  axi_w_t out_beat;
  logic write;
  logic read;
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

  // PLACEMENT AND READ
  // The control part grants the RAM port to a placed beat first. It makes the same choice from
  // the same inputs to move its pointers.
  cv_vote3 #(
      .WIDTH($bits(axi_w_t))
  ) u_w_vote (
      .a_i(w_copy_i[0]),
      .b_i(w_copy_i[1]),
      .c_i(w_copy_i[2]),
      .y_o(write_beat)
  );

  assign write = w_valid_i && rst_gate_ni && place_ready_i;
  assign read  = read_ok_i && !write;

  // RAM
  cv_secded_enc u_strb_enc (
      .data_i (ECC_DATA_W'(write_beat.strb)),
      .check_o(strb_check)
  );

  assign write_word.strb_check = strb_check;
  assign write_word.strb = write_beat.strb;
  assign write_word.word.check = write_beat.check;
  assign write_word.word.data = write_beat.data;
  assign unused_write_last = write_beat.last;

  cv_ram_sp #(
      .DEPTH(HOLD_BEATS),
      .WIDTH($bits(stored_beat_t))
  ) u_ram (
      .clk    (clk),
      .en_i   (write || read),
      .we_i   (write),
      .addr_i (write ? place_idx_i : read_idx_i),
      .wdata_i(write_word),
      .rdata_o(read_word)
  );

  // OUTPUT QUEUE
  // The control part reads only against a free credit, so the macro data always finds a slot.
  assign out_valid_o = (state_q.count != '0);
  assign pop = out_valid_o && out_ready_i;

  always_comb begin
    state_d = state_q;
    state_d.reading = read;
    state_d.reading_last = read_last_i;

    if (state_q.reading) begin
      state_d.last[state_q.tail] = state_q.reading_last;
      state_d.tail = (state_q.tail == SLOT_IDX_W'(SLOTS - 1)) ? '0 : state_q.tail + 1'b1;
    end
    if (pop) begin
      state_d.head = (state_q.head == SLOT_IDX_W'(SLOTS - 1)) ? '0 : state_q.head + 1'b1;
    end

    state_d.count = state_q.count + COUNT_W'(state_q.reading) - COUNT_W'(pop);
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
  assign out_beat.check = head_word.word.check;
  assign out_beat.data = out_error_o ? '0 : data_fixed;
  assign out_beat.strb = out_error_o ? '0 : strb_fixed[AXI_STRB_W-1:0];
  assign out_beat.last = state_q.last[state_q.head];

  // W PORT
  // In TMR mode and for direct writes the three copies pass with no register.
  for (genvar copy = 0; copy < LANES; copy++) begin : g_w_copy
    assign w_copy_o[copy] = out_valid_o ? out_beat : w_copy_i[copy];
  end

  assign corrected_o = state_corrected;

endmodule
