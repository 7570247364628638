// Reverse replay of the undo log: entry reads, decode and whole-row writes to the SRAM.
module cv_undo_replay
  import cv_pkg::*;
  import cv_row_pkg::*;
  import cv_undo_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_ni,
    input  logic                                    start_i,
    input  logic                 [UNDO_COUNT_W-1:0] count_i,
    output logic                                    read_o,
    output logic                 [  UNDO_IDX_W-1:0] read_index_o,
    input  entry_t                                  entry_i,
           cv_sram_row_if.source                    replay,
    output logic                                    busy_o,
    output logic                                    done_o,
    output logic                                    error_o,
    output logic                 [  AXI_ADDR_W-1:0] error_addr_o,
    output logic                 [  ECC_SYND_W-1:0] error_syndrome_o,
    output logic                                    tmr_corrected_o
);

  localparam int unsigned LAST_POSITION = ECC_CODE_W - 1;

  typedef struct packed {
    logic valid;
    logic last;
  } slot_t;

  typedef struct packed {
    logic                  active;
    logic                  reading;
    logic [UNDO_IDX_W-1:0] read_index;
    slot_t                 s0;           // read on the macro output
    slot_t                 s1;           // raw entry
    slot_t                 s2;           // raw entry and syndromes
    slot_t                 s3;           // corrected row on the replay port
    logic                  s3_error;
    row_index_t            s3_row_addr;
    word_mark_e [ROW_WORDS-1:0] s3_mark;
    logic                  done;
    logic                  error;
  } state_t;

  state_t state_q;
  state_t state_d;

  // STALL AND STOP
  // A busy port holds every stage. The macro output is not kept while the macro is idle, so the
  // entry on it is read again in every stalled cycle.
  logic   stall;
  logic   stop;
  logic   handshake;
  logic   issue;
  logic   read_again;

  assign stop = state_q.s3.valid && state_q.s3_error;
  assign stall = state_q.s3.valid && !state_q.s3_error && !replay.ready;
  assign handshake = state_q.s3.valid && !state_q.s3_error && replay.ready;
  assign issue = state_q.reading && !stall && !stop;

  assign read_again = stall && state_q.s0.valid;

  assign read_o = issue || read_again;
  assign read_index_o = read_again ? state_q.read_index + 1'b1 : state_q.read_index;

  // STAGE 1, RAW ENTRY
  entry_t s1_entry_q;

  always_ff @(posedge clk) begin
    if (!stall && state_q.s0.valid) begin
      s1_entry_q <= entry_i;
    end
  end

  // STAGE 2, SYNDROMES
  entry_t s2_entry_q;
  row_words_t s1_words;
  logic [ROW_WORDS-1:0][ECC_SYND_W-1:0] s1_syndrome;
  logic [ROW_WORDS-1:0][ECC_SYND_W-1:0] s1_kept_syndrome;
  logic [ROW_WORDS-1:0] s1_mark_error;
  logic [ROW_WORDS-1:0][ECC_SYND_W-1:0] s2_syndrome_q;
  logic [ROW_WORDS-1:0] s2_mark_error_q;

  assign s1_words = row_split(s1_entry_q.row);

  for (genvar word = 0; word < ROW_WORDS; word++) begin : g_syndrome
    cv_sram_syndrome u_syndrome (
        .word_i    (s1_words[word]),
        .syndrome_o(s1_syndrome[word])
    );
  end

  // MARKED CODEWORDS
  // A marked codeword was logged as read. It goes out without correction while its syndrome
  // still has the class it was logged with, and any other syndrome stops the replay. Its
  // syndrome is cleared here, so the correction stage passes it through and reports 0.
  logic [ROW_WORDS-1:0] zero;
  logic [ROW_WORDS-1:0] odd;
  logic [ROW_WORDS-1:0] beyond;
  logic [ROW_WORDS-1:0] class_kept;

  always_comb begin
    for (int unsigned word = 0; word < ROW_WORDS; word++) begin
      zero[word] = (s1_syndrome[word] == '0);
      odd[word] = s1_syndrome[word][ECC_SYND_W-1];
      beyond[word] = (32'(s1_syndrome[word][ECC_SYND_W-2:0]) > LAST_POSITION);
      unique case (s1_entry_q.mark[word])
        MARK_SINGLE: class_kept[word] = zero[word] || (odd[word] && !beyond[word]);
        MARK_UE_ODD: class_kept[word] = zero[word] || (odd[word] && beyond[word]);
        MARK_UE_EVEN: class_kept[word] = !odd[word] && !zero[word];
        default: class_kept[word] = 1'b1;
      endcase
      s1_mark_error[word] = !class_kept[word];
      s1_kept_syndrome[word] = (s1_entry_q.mark[word] == MARK_NONE) ? s1_syndrome[word] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall && state_q.s1.valid) begin
      s2_entry_q <= s1_entry_q;
      s2_syndrome_q <= s1_kept_syndrome;
    end
  end

  // A cleared mark-error bit would let a codeword out of its class reach the SRAM, so the bits
  // are triplicated like the stage control.
  logic mark_error_corrected;

  cv_tmr_reg #(
      .WIDTH(ROW_WORDS)
  ) u_mark_error (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (!stall && state_q.s1.valid),
      .d_i        (s1_mark_error),
      .q_o        (s2_mark_error_q),
      .corrected_o(mark_error_corrected)
  );

  // STAGE 3, CORRECTION
  row_words_t s2_words;
  row_words_t fixed_words;
  logic [ROW_WORDS-1:0] word_corrected;
  logic [ROW_WORDS-1:0] word_error;
  logic [ROW_WORDS-1:0] word_failed;
  row_index_t fixed_row_addr;
  logic [ADDR_SYND_W-1:0] addr_syndrome;
  logic unused_addr_corrected;
  logic addr_error;
  logic entry_error;

  assign s2_words = row_split(s2_entry_q.row);

  for (genvar word = 0; word < ROW_WORDS; word++) begin : g_correct
    cv_sram_correct u_correct (
        .word_i         (s2_words[word]),
        .syndrome_i     (s2_syndrome_q[word]),
        .word_o         (fixed_words[word]),
        .corrected_o    (word_corrected[word]),
        .uncorrectable_o(word_error[word])
    );
  end

  cv_undo_addr_dec u_addr_dec (
      .row_addr_i     (s2_entry_q.row_addr),
      .check_i        (s2_entry_q.addr_check),
      .row_addr_o     (fixed_row_addr),
      .syndrome_o     (addr_syndrome),
      .corrected_o    (unused_addr_corrected),
      .uncorrectable_o(addr_error)
  );

  assign word_failed = word_error | s2_mark_error_q;
  assign entry_error = addr_error || (word_failed != '0);

  // ERROR REPORT
  // A bad address is reported ahead of a bad codeword, with codeword 0 of the stored row.
  logic [WORD_SEL_W-1:0] error_word;
  logic [ECC_SYND_W-1:0] error_syndrome;
  logic [AXI_ADDR_W-1:0] error_addr_q;
  logic [ECC_SYND_W-1:0] error_syndrome_q;
  logic unused_word_corrected;

  assign unused_word_corrected = ^word_corrected;

  always_comb begin
    error_word = '0;
    for (int word = ROW_WORDS - 1; word >= 0; word--) begin
      if (word_failed[word]) begin
        error_word = WORD_SEL_W'(word);
      end
    end
    if (addr_error) begin
      error_word = '0;
    end
    error_syndrome = addr_error ? ECC_SYND_W'(addr_syndrome) : s2_syndrome_q[error_word];
  end

  sram_row_t s3_row_q;

  // The report of an entry that stops the replay must survive the stop cycle.
  always_ff @(posedge clk) begin
    if (!stall && !stop && state_q.s2.valid) begin
      s3_row_q <= row_join(fixed_words);
      error_addr_q <= AXI_ADDR_W'(codeword_offset(s2_entry_q.row_addr, error_word));
      error_syndrome_q <= error_syndrome;
    end
  end

  // CONTROL
  always_comb begin
    state_d = state_q;
    state_d.done = 1'b0;
    state_d.error = 1'b0;

    if (start_i && !state_q.active) begin
      if (count_i == '0) begin
        state_d.done = 1'b1;
      end else begin
        state_d.active = 1'b1;
        state_d.reading = 1'b1;
        state_d.read_index = UNDO_IDX_W'(count_i - 1'b1);
      end
    end

    if (issue) begin
      state_d.read_index = state_q.read_index - 1'b1;
      state_d.reading = (state_q.read_index != '0);
    end

    if (!stall) begin
      state_d.s0 = '{valid: issue, last: issue && (state_q.read_index == '0)};
      state_d.s1 = state_q.s0;
      state_d.s2 = state_q.s1;
      state_d.s3 = state_q.s2;
      state_d.s3_error = state_q.s2.valid && entry_error;
      if (state_q.s2.valid) begin
        state_d.s3_row_addr = fixed_row_addr;
        state_d.s3_mark = s2_entry_q.mark;
      end
    end

    if (handshake && state_q.s3.last) begin
      state_d.active = 1'b0;
      state_d.done   = 1'b1;
    end

    // Entries behind an uncorrectable one are older, so none of them may reach the SRAM.
    if (stop) begin
      state_d.active = 1'b0;
      state_d.reading = 1'b0;
      state_d.s0 = '0;
      state_d.s1 = '0;
      state_d.s2 = '0;
      state_d.s3 = '0;
      state_d.s3_error = 1'b0;
      state_d.error = 1'b1;
    end
  end

  logic state_corrected;

  cv_tmr_reg #(
      .WIDTH($bits(state_t))
  ) u_state (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (state_d),
      .q_o        (state_q),
      .corrected_o(state_corrected)
  );

  // OUTPUTS
  assign replay.valid = state_q.s3.valid && !state_q.s3_error;
  assign replay.row_addr = state_q.s3_row_addr;
  assign replay.row = s3_row_q;
  assign replay.mark = state_q.s3_mark;

  assign busy_o = state_q.active;
  assign done_o = state_q.done;
  assign error_o = state_q.error;
  assign error_addr_o = error_addr_q;
  assign error_syndrome_o = error_syndrome_q;
  assign tmr_corrected_o = state_corrected || mark_error_corrected;

endmodule
