// Shared read pipeline for lane reads: burst beats, macro read, two-cycle decode, R queue.
module cv_sram_read_pipe
  import cv_pkg::*;
  import cv_row_pkg::*;
#(
    parameter int unsigned SRAM_BYTES = SRAM_BYTES_FULL
) (
    input logic clk,
    input logic rst_ni,
    input logic enable_i,

    // Read address from the router
    input  logic                      ar_valid_i,
    output logic                      ar_ready_o,
    input  axi_ax_t                   ar_i,
    input  logic    [ORDER_IDX_W-1:0] ar_tag_i,

    // Bank read
    output logic                       read_req_o,
    output row_addr_t                  read_row_addr_o,
    input  logic                       read_grant_i,
    input  sram_row_t                  bank_row_i,   // row of the bank read in the cycle before

    // Read data
    output logic                     r_valid_o,
    input  logic                     r_ready_i,
    output rsp_r_t                   r_o,
    output logic   [ORDER_IDX_W-1:0] r_tag_o,

    // Correction write-back requests
    output logic                       fix_valid_o,
    output row_addr_t                  fix_row_addr_o,
    output logic      [WORD_SEL_W-1:0] fix_word_o,
    output logic      [ECC_SYND_W-1:0] fix_syndrome_o,
    input  logic                       fix_take_i,

    // Access events
    output logic   event_valid_o,
    output event_t event_o,
    input  logic   event_take_i,

    // Entries that failed their queue check: AR and R heads lost, and one pulse per queue
    output logic       lost_o,
    output logic [2:0] queue_error_o,

    output logic idle_o,
    output logic tmr_corrected_o
);

  localparam offset_t OFFSET_MASK = offset_t'(SRAM_BYTES - 1);
  localparam int unsigned AR_DEPTH = 4;
  localparam int unsigned R_DEPTH = 6;
  localparam int unsigned FIX_DEPTH = 4;
  localparam int unsigned EVENT_DEPTH = 8;
  localparam int unsigned STAGES = 3;

  typedef struct packed {
    axi_ax_t                ar;
    logic [ORDER_IDX_W-1:0] tag;
  } ar_entry_t;

  typedef struct packed {
    logic                   active;
    logic [AXI_LEN_W-1:0]   beats_left;
    offset_t                addr;
    logic [AXI_SIZE_W-1:0]  size;
    logic [AXI_BURST_W-1:0] burst;
    logic [AXI_LEN_W-1:0]   len;
    logic [AXI_ID_W-1:0]    id;
    logic [ORDER_IDX_W-1:0] tag;
  } burst_t;

  typedef struct packed {
    logic                   valid;
    row_addr_t              row_addr;
    logic [WORD_SEL_W-1:0]  word_sel;
    logic [AXI_ID_W-1:0]    id;
    logic [ORDER_IDX_W-1:0] tag;
    logic                   last;
  } beat_t;

  // Everything but the word sits in the low bits, under the queue check bits.
  typedef struct packed {
    ecc_word_t              word;
    logic [AXI_ID_W-1:0]    id;
    axi_resp_e              resp;
    logic                   last;
    logic [ORDER_IDX_W-1:0] tag;
  } r_entry_t;

  localparam int unsigned R_CHECKED_W = $bits(r_entry_t) - $bits(ecc_word_t);

  typedef struct packed {
    logic                       uncorrectable;
    logic [CODEWORD_ADDR_W-1:0] codeword;
    logic [ECC_SYND_W-1:0]      syndrome;
  } event_entry_t;

  typedef struct packed {
    row_addr_t             row_addr;
    logic [WORD_SEL_W-1:0] word_sel;
    logic [ECC_SYND_W-1:0] syndrome;
  } fix_entry_t;

  localparam int unsigned R_COUNT_W = $clog2(R_DEPTH + 1);
  localparam int unsigned FIX_COUNT_W = $clog2(FIX_DEPTH + 1);
  localparam int unsigned EVENT_COUNT_W = $clog2(EVENT_DEPTH + 1);

  logic [1:0] inflight;

  logic [5:0] corrected;

  // READ ADDRESS QUEUE
  ar_entry_t ar_head;
  logic ar_empty;
  logic ar_full;
  logic ar_pop;

  logic [$clog2(AR_DEPTH + 1)-1:0] unused_ar_queue_count;
  logic ar_lost;

  cv_sram_queue #(
      .WIDTH    ($bits(ar_entry_t)),
      .DEPTH    (AR_DEPTH),
      .CHECKED_W($bits(ar_entry_t))
  ) u_ar_queue (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .push_i         (ar_valid_i && ar_ready_o),
      .push_data_i    ({ar_i, ar_tag_i}),
      .pop_i          (ar_pop),
      .head_o         (ar_head),
      .empty_o        (ar_empty),
      .full_o         (ar_full),
      .count_o        (unused_ar_queue_count),
      .uncorrectable_o    (ar_lost),
      .uncorrectable_new_o(queue_error_o[0]),
      .tmr_corrected_o(corrected[0])
  );

  assign ar_ready_o = enable_i && !ar_full;

  // BURST BEATS
  // The first beat of a burst leaves straight from the queue head to save a cycle.
  burst_t burst_q;
  burst_t burst_d;
  logic beat_valid;
  offset_t beat_addr;
  offset_t next_addr;
  logic beat_last;
  logic [AXI_SIZE_W-1:0] beat_size;
  logic [AXI_BURST_W-1:0] beat_burst;
  logic [AXI_LEN_W-1:0] beat_len;
  logic [AXI_ID_W-1:0] beat_id;
  logic [ORDER_IDX_W-1:0] beat_tag;
  logic issue;
  logic credit_ok;

  always_comb begin
    if (burst_q.active) begin
      beat_addr = burst_q.addr & OFFSET_MASK;
      beat_last = (burst_q.beats_left == '0);
      beat_size = burst_q.size;
      beat_burst = burst_q.burst;
      beat_len = burst_q.len;
      beat_id = burst_q.id;
      beat_tag = burst_q.tag;
    end else begin
      beat_addr = ar_head.ar.addr[SRAM_OFFSET_W-1:0] & OFFSET_MASK;
      beat_last = (ar_head.ar.len == '0);
      beat_size = ar_head.ar.size;
      beat_burst = ar_head.ar.burst;
      beat_len = ar_head.ar.len;
      beat_id = ar_head.ar.id;
      beat_tag = ar_head.tag;
    end
  end

  cv_sram_burst_addr u_next (
      .addr_i (beat_addr),
      .size_i (beat_size),
      .burst_i(beat_burst),
      .len_i  (beat_len),
      .next_o (next_addr)
  );

  assign beat_valid = enable_i && (burst_q.active || (!ar_empty && !ar_lost));
  assign read_req_o = beat_valid && credit_ok;
  assign read_row_addr_o = beat_addr[SRAM_OFFSET_W-1:BANK_SEL_LSB];
  assign issue = read_req_o && read_grant_i;
  assign ar_pop = issue && !burst_q.active;

  always_comb begin
    burst_d = burst_q;
    if (issue) begin
      burst_d.active = !beat_last;
      burst_d.addr   = next_addr;
      if (burst_q.active) begin
        burst_d.beats_left = burst_q.beats_left - 1'b1;
      end else begin
        burst_d.beats_left = ar_head.ar.len - 1'b1;
        burst_d.size = ar_head.ar.size;
        burst_d.burst = ar_head.ar.burst;
        burst_d.len = ar_head.ar.len;
        burst_d.id = ar_head.ar.id;
        burst_d.tag = ar_head.tag;
      end
    end
  end

  cv_tmr_reg #(
      .WIDTH($bits(burst_t))
  ) u_burst (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (burst_d),
      .q_o        (burst_q),
      .corrected_o(corrected[1])
  );

  // PIPELINE CONTROL
  beat_t [STAGES:1] stage_q;
  beat_t [STAGES:1] stage_d;
  logic [ECC_SYND_W-1:0] syndrome_q;
  logic [ECC_SYND_W-1:0] syndrome_d;
  logic [ECC_SYND_W-1:0] syndrome_next;

  // Stage 1 and the syndrome load only with a beat, because the AR queue storage and the macro
  // output behind them have no reset.
  always_comb begin
    stage_d[1] = '0;
    if (issue) begin
      stage_d[1] = '{
          valid: 1'b1,
          row_addr: beat_addr[SRAM_OFFSET_W-1:BANK_SEL_LSB],
          word_sel: beat_addr[BANK_SEL_LSB-1:WORD_SEL_LSB],
          id: beat_id,
          tag: beat_tag,
          last: beat_last
      };
    end
    for (int unsigned stage = 2; stage <= STAGES; stage++) begin
      stage_d[stage] = stage_q[stage-1];
    end
  end

  cv_tmr_reg #(
      .WIDTH($bits(stage_q) + ECC_SYND_W)
  ) u_stage (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        ({stage_d, syndrome_next}),
      .q_o        ({stage_q, syndrome_q}),
      .corrected_o(corrected[2])
  );

  assign inflight = 2'(stage_q[1].valid) + 2'(stage_q[2].valid) + 2'(stage_q[3].valid);

  // MACRO OUTPUT
  ecc_word_t  s2_word_q;
  ecc_word_t  s3_word_q;
  row_words_t macro_words;

  assign macro_words = row_split(bank_row_i);

  always_ff @(posedge clk) begin
    s2_word_q <= macro_words[stage_q[1].word_sel];
  end

  // SYNDROME
  cv_sram_syndrome u_syndrome (
      .word_i    (s2_word_q),
      .syndrome_o(syndrome_d)
  );

  assign syndrome_next = stage_q[2].valid ? syndrome_d : '0;

  always_ff @(posedge clk) begin
    s3_word_q <= s2_word_q;
  end

  // CORRECTION
  ecc_word_t corrected_word;
  logic single_error;
  logic double_error;

  cv_sram_correct u_correct (
      .word_i         (s3_word_q),
      .syndrome_i     (syndrome_q),
      .word_o         (corrected_word),
      .corrected_o    (single_error),
      .uncorrectable_o(double_error)
  );

  // R QUEUE
  r_entry_t r_push;
  r_entry_t r_head;
  logic r_empty;
  logic [R_COUNT_W-1:0] r_count;

  assign r_push = '{
          word: double_error ? s3_word_q : corrected_word,
          id: stage_q[3].id,
          resp: double_error ? RESP_SLVERR : RESP_OKAY,
          last: stage_q[3].last,
          tag: stage_q[3].tag
      };

  logic unused_r_queue_full;
  logic r_lost;

  cv_sram_queue #(
      .WIDTH    ($bits(r_entry_t)),
      .DEPTH    (R_DEPTH),
      .CHECKED_W(R_CHECKED_W)
  ) u_r_queue (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .push_i         (stage_q[3].valid),
      .push_data_i    (r_push),
      .pop_i          (r_valid_o && r_ready_i),
      .head_o         (r_head),
      .empty_o        (r_empty),
      .full_o         (unused_r_queue_full),
      .count_o        (r_count),
      .uncorrectable_o    (r_lost),
      .uncorrectable_new_o(queue_error_o[1]),
      .tmr_corrected_o(corrected[3])
  );

  assign r_valid_o = !r_empty && !r_lost;
  assign r_o = '{id: r_head.id, word: r_head.word, resp: r_head.resp, last: r_head.last};
  assign r_tag_o = r_head.tag;

  // CORRECTION WRITE-BACK REQUESTS
  // Every corrected beat asks for its own codeword to be fixed. A request that finds its error
  // already gone writes nothing.
  fix_entry_t fix_push_data;
  fix_entry_t fix_head;
  logic fix_push;
  logic fix_empty;
  logic [FIX_COUNT_W-1:0] fix_count;

  assign fix_push = stage_q[3].valid && single_error;
  assign fix_push_data = '{
          row_addr: stage_q[3].row_addr,
          word_sel: stage_q[3].word_sel,
          syndrome: syndrome_q
      };

  logic unused_fix_queue_full;
  logic fix_lost;

  cv_sram_queue #(
      .WIDTH    ($bits(fix_entry_t)),
      .DEPTH    (FIX_DEPTH),
      .CHECKED_W($bits(fix_entry_t))
  ) u_fix_queue (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .push_i         (fix_push),
      .push_data_i    (fix_push_data),
      .pop_i          (fix_take_i || fix_lost),
      .head_o         (fix_head),
      .empty_o        (fix_empty),
      .full_o         (unused_fix_queue_full),
      .count_o        (fix_count),
      .uncorrectable_o    (fix_lost),
      .uncorrectable_new_o(queue_error_o[2]),
      .tmr_corrected_o(corrected[4])
  );

  // A write-back request that failed its check is dropped. The codeword keeps its error until the
  // next read or patrol pass finds it again.
  assign fix_valid_o = !fix_empty && !fix_lost;
  assign fix_row_addr_o = fix_head.row_addr;
  assign fix_word_o = fix_head.word_sel;
  assign fix_syndrome_o = fix_head.syndrome;

  // ACCESS EVENTS
  event_entry_t event_push;
  event_entry_t event_head;
  logic event_empty;
  logic [EVENT_COUNT_W-1:0] event_count;

  assign event_push = '{
          uncorrectable: double_error,
          codeword: {stage_q[3].row_addr, stage_q[3].word_sel},
          syndrome: syndrome_q
      };

  logic unused_event_queue_full;
  logic [1:0] unused_event_queue_check;

  cv_sram_queue #(
      .WIDTH($bits(event_entry_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_event_queue (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .push_i         (stage_q[3].valid && (single_error || double_error)),
      .push_data_i    (event_push),
      .pop_i          (event_take_i),
      .head_o         (event_head),
      .empty_o        (event_empty),
      .full_o         (unused_event_queue_full),
      .count_o        (event_count),
      .uncorrectable_o    (unused_event_queue_check[0]),
      .uncorrectable_new_o(unused_event_queue_check[1]),
      .tmr_corrected_o(corrected[5])
  );

  assign event_valid_o = !event_empty;
  assign event_o = '{
          kind: event_head.uncorrectable ? EVT_SRAM_UE : EVT_SRAM_CE,
          lane: '0,
          addr: AXI_ADDR_W'({event_head.codeword, {WORD_SHIFT{1'b0}}}),
          syndrome: event_head.syndrome
      };

  // ISSUE CREDITS
  // Every beat in flight may still push an R beat, an event and a write-back request, so a
  // beat issues only while all three queues keep a place for it.
  assign credit_ok =
      (32'(r_count) + 32'(inflight) < R_DEPTH) &&
      (32'(fix_count) + 32'(inflight) < FIX_DEPTH) &&
      (32'(event_count) + 32'(inflight) < EVENT_DEPTH);

  // IDLE
  // Events still queued do not count, as they neither touch the RAM nor answer a lane.
  assign idle_o = ar_empty && !burst_q.active && (inflight == '0) && r_empty && fix_empty;

  assign lost_o = ar_lost || r_lost;
  assign tmr_corrected_o = |corrected;

endmodule
