// Lane write queues and the merge of a burst's beats into one row operation per row.
module cv_sram_write_merge
  import cv_pkg::*;
  import cv_row_pkg::*;
#(
    parameter int unsigned SRAM_BYTES = SRAM_BYTES_FULL
) (
    input logic clk,
    input logic rst_ni,
    input logic enable_i,

    // Write address and data from the router
    input  logic                      aw_valid_i,
    output logic                      aw_ready_o,
    input  axi_ax_t                   aw_i,
    input  logic    [ORDER_IDX_W-1:0] aw_tag_i,
    input  logic                      w_valid_i,
    output logic                      w_ready_o,
    input  axi_w_t                    w_i,

    // Write queue fill toward the request grants
    output logic [SRAM_W_COUNT_W-1:0] w_count_o,

    // Row operation toward the row pipeline
    output logic     op_valid_o,
    output op_ctrl_t op_ctrl_o,
    output op_data_t op_data_o,
    input  logic     op_take_i,

    // Entries that failed their check: AW head lost, and one pulse per AW or refused W beat
    output logic       lost_o,
    output logic [1:0] queue_error_o,

    output logic idle_o,
    output logic tmr_corrected_o
);

  localparam offset_t OFFSET_MASK = offset_t'(SRAM_BYTES - 1);
  localparam offset_t SYSTEM_BASE = offset_t'(SRAM_BYTES - SYS_AREA_BYTES);

  typedef struct packed {
    axi_ax_t                aw;
    logic [ORDER_IDX_W-1:0] tag;
  } aw_entry_t;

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
    logic     valid;
    logic     closed;
    op_ctrl_t ctrl;
  } slot_t;

  // Slot bytes in plain flops. Whole codewords keep the lane check bits with them, every byte
  // keeps the parity bit it got from the corrected beat, and the merged strobes sit apart in
  // triplicated registers.
  typedef struct packed {
    logic [ROW_STRB_W-1:0]                 parity;
    logic [ROW_WORDS-1:0][ECC_CHECK_W-1:0] check;
    logic [ROW_WORDS-1:0][ECC_DATA_W-1:0]  data;
  } slot_data_t;

  logic [6:0] corrected;

  // INPUT QUEUES
  aw_entry_t aw_head;
  axi_w_t w_head;
  logic aw_empty;
  logic aw_full;
  logic w_empty;
  logic w_full;
  logic aw_pop;
  logic beat_take;

  logic [$clog2(SRAM_W_QUEUE_DEPTH + 1)-1:0] unused_aw_queue_count;
  logic aw_lost;
  logic w_lost;
  logic unused_w_lost_new;

  cv_sram_queue #(
      .WIDTH    ($bits(aw_entry_t)),
      .DEPTH    (SRAM_W_QUEUE_DEPTH),
      .CHECKED_W($bits(aw_entry_t))
  ) u_aw_queue (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .push_i         (aw_valid_i && aw_ready_o),
      .push_data_i    ({aw_i, aw_tag_i}),
      .pop_i          (aw_pop),
      .head_o         (aw_head),
      .empty_o        (aw_empty),
      .full_o         (aw_full),
      .count_o        (unused_aw_queue_count),
      .uncorrectable_o    (aw_lost),
      .uncorrectable_new_o(queue_error_o[0]),
      .tmr_corrected_o(corrected[0])
  );

  cv_sram_queue #(
      .WIDTH    ($bits(axi_w_t)),
      .DEPTH    (SRAM_W_QUEUE_DEPTH),
      .CHECKED_W(AXI_STRB_W + 1)
  ) u_w_queue (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .push_i         (w_valid_i && w_ready_o),
      .push_data_i    (w_i),
      .pop_i          (beat_take),
      .head_o         (w_head),
      .empty_o        (w_empty),
      .full_o         (w_full),
      .count_o        (w_count_o),
      .uncorrectable_o    (w_lost),
      .uncorrectable_new_o(unused_w_lost_new),
      .tmr_corrected_o(corrected[1])
  );

  assign aw_ready_o = enable_i && !aw_full;
  assign w_ready_o  = enable_i && !w_full;

  // BEAT DATA CHECK
  // Queued W data still carries the lane check bits, so a queue upset is corrected here before
  // the bytes are merged. A beat whose data or strobes do not decode is refused like a
  // system-area beat.
  logic [ECC_DATA_W-1:0] beat_data;
  logic beat_single_error;
  logic beat_double_error;
  logic [ECC_SYND_W-1:0] unused_beat_syndrome;
  logic unused_wlast;

  cv_secded_dec u_beat_dec (
      .word_i         ({w_head.check, w_head.data}),
      .data_o         (beat_data),
      .syndrome_o     (unused_beat_syndrome),
      .corrected_o    (beat_single_error),
      .uncorrectable_o(beat_double_error)
  );

  logic [WORD_BYTES-1:0] beat_parity;

  assign beat_parity = byte_parity(beat_data);

  // Burst length is counted here and WLAST is not needed.
  assign unused_wlast = w_head.last;

  // BURST BEATS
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
      beat_addr = aw_head.aw.addr[SRAM_OFFSET_W-1:0] & OFFSET_MASK;
      beat_last = (aw_head.aw.len == '0);
      beat_size = aw_head.aw.size;
      beat_burst = aw_head.aw.burst;
      beat_len = aw_head.aw.len;
      beat_id = aw_head.aw.id;
      beat_tag = aw_head.tag;
    end
  end

  cv_sram_burst_addr u_next (
      .addr_i (beat_addr),
      .size_i (beat_size),
      .burst_i(beat_burst),
      .len_i  (beat_len),
      .next_o (next_addr)
  );

  assign beat_valid = enable_i && !w_empty && (burst_q.active || (!aw_empty && !aw_lost));
  assign aw_pop = beat_take && !burst_q.active;

  always_comb begin
    burst_d = burst_q;
    if (beat_take) begin
      burst_d.active = !beat_last;
      burst_d.addr   = next_addr;
      if (burst_q.active) begin
        burst_d.beats_left = burst_q.beats_left - 1'b1;
      end else begin
        burst_d.beats_left = aw_head.aw.len - 1'b1;
        burst_d.size = aw_head.aw.size;
        burst_d.burst = aw_head.aw.burst;
        burst_d.len = aw_head.aw.len;
        burst_d.id = aw_head.aw.id;
        burst_d.tag = aw_head.tag;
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
      .corrected_o(corrected[2])
  );

  // OPEN ROW AND CANDIDATE SLOTS
  slot_t open_q;
  slot_t open_d;
  slot_t cand_q;
  slot_t cand_d;
  slot_data_t open_data_q;
  slot_data_t cand_data_q;
  logic [ROW_STRB_W-1:0] open_strb;
  logic [ROW_STRB_W-1:0] cand_strb;

  // BEAT MERGE
  row_addr_t beat_row;
  logic [WORD_SEL_W-1:0] beat_word;
  logic beat_refused;
  logic same_row;
  logic cand_free;
  logic move_open;
  logic direct;
  op_ctrl_t base_ctrl;
  op_data_t base_data;
  op_ctrl_t merged_ctrl;
  op_data_t merged_data;

  assign beat_row = beat_addr[SRAM_OFFSET_W-1:BANK_SEL_LSB];
  assign beat_word = beat_addr[BANK_SEL_LSB-1:WORD_SEL_LSB];
  assign beat_refused = (beat_addr >= SYSTEM_BASE) || beat_double_error || w_lost;

  assign same_row = open_q.valid && !open_q.closed && (open_q.ctrl.row_addr == beat_row);
  assign cand_free = !cand_q.valid || op_take_i;
  assign move_open = open_q.valid && (open_q.closed || (beat_valid && !same_row)) && cand_free;
  assign beat_take = beat_valid &&
      (same_row ? (!beat_last || cand_free) : (!open_q.valid || move_open));
  assign direct = beat_take && beat_last && cand_free && !move_open;

  always_comb begin
    if (same_row) begin
      base_ctrl = open_q.ctrl;
      base_data = '{
          strb: open_strb,
          parity: open_data_q.parity,
          check: open_data_q.check,
          data: open_data_q.data
      };
    end else begin
      base_ctrl = '0;
      base_ctrl.kind = OP_LANE_WRITE;
      base_ctrl.row_addr = beat_row;
      base_ctrl.id = beat_id;
      base_ctrl.tag = beat_tag;
      base_data = '0;
    end

    merged_ctrl = base_ctrl;
    merged_data = base_data;
    merged_ctrl.last = beat_last;
    merged_ctrl.refused = base_ctrl.refused || beat_refused;
    if (!beat_refused && (w_head.strb != '0)) begin
      for (int unsigned lane_byte = 0; lane_byte < WORD_BYTES; lane_byte++) begin
        if (w_head.strb[lane_byte]) begin
          merged_data.data[beat_word][lane_byte*8+:8] = beat_data[lane_byte*8+:8];
          merged_data.strb[beat_word*WORD_BYTES+lane_byte] = 1'b1;
          merged_data.parity[beat_word*WORD_BYTES+lane_byte] = beat_parity[lane_byte];
        end
      end

      // A whole codeword keeps the lane check bits unless the beat needed a correction.
      if ((w_head.strb == '1) && !beat_single_error) begin
        merged_data.check[beat_word]  = w_head.check;
        merged_ctrl.full[beat_word]   = 1'b1;
        merged_ctrl.encode[beat_word] = 1'b0;
      end else begin
        merged_ctrl.full[beat_word]   = 1'b0;
        merged_ctrl.encode[beat_word] = 1'b1;
      end
    end
  end

  // SLOT UPDATE
  always_comb begin
    open_d = open_q;
    cand_d = cand_q;
    if (op_take_i) begin
      cand_d.valid = 1'b0;
    end
    if (move_open) begin
      cand_d = open_q;
      open_d.valid = 1'b0;
    end
    if (beat_take) begin
      if (direct) begin
        cand_d = '{valid: 1'b1, closed: 1'b1, ctrl: merged_ctrl};
        if (same_row) begin
          open_d.valid = 1'b0;
        end
      end else begin
        open_d = '{valid: 1'b1, closed: beat_last, ctrl: merged_ctrl};
      end
    end
  end

  cv_tmr_reg #(
      .WIDTH(2 * $bits(slot_t))
  ) u_slots (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        ({open_d, cand_d}),
      .q_o        ({open_q, cand_q}),
      .corrected_o(corrected[3])
  );

  always_ff @(posedge clk) begin
    if (beat_take && !direct) begin
      open_data_q <= '{
          parity: merged_data.parity,
          check: merged_data.check,
          data: merged_data.data
      };
    end
    if (move_open) begin
      cand_data_q <= open_data_q;
    end else if (direct) begin
      cand_data_q <= '{
          parity: merged_data.parity,
          check: merged_data.check,
          data: merged_data.data
      };
    end
  end

  // MERGED STROBES
  // A flipped strobe would write or keep the wrong bytes under fresh check bits, so the strobes
  // are triplicated like the slot control.
  cv_tmr_reg #(
      .WIDTH(ROW_STRB_W)
  ) u_open_strb (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (beat_take && !direct),
      .d_i        (merged_data.strb),
      .q_o        (open_strb),
      .corrected_o(corrected[4])
  );

  cv_tmr_reg #(
      .WIDTH(ROW_STRB_W)
  ) u_cand_strb (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (move_open || direct),
      .d_i        (move_open ? open_strb : merged_data.strb),
      .q_o        (cand_strb),
      .corrected_o(corrected[5])
  );

  // ROW OPERATION
  // A lane row write always reads the old row, because the undo log needs it.
  logic any_write;

  assign any_write = (cand_strb != '0);

  always_comb begin
    op_ctrl_o = cand_q.ctrl;
    op_ctrl_o.touches_row = any_write;
    op_ctrl_o.needs_read = any_write;
    op_ctrl_o.logged = any_write;
  end

  assign op_valid_o = cand_q.valid;
  assign op_data_o = '{
          strb: cand_strb,
          parity: cand_data_q.parity,
          check: cand_data_q.check,
          data: cand_data_q.data
      };

  // REFUSED BEAT REPORT
  logic beat_lost;

  cv_tmr_reg #(
      .WIDTH(1)
  ) u_beat_lost (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (beat_take && (beat_double_error || w_lost)),
      .q_o        (beat_lost),
      .corrected_o(corrected[6])
  );

  assign queue_error_o[1] = beat_lost;
  assign lost_o = aw_lost;

  // IDLE
  assign idle_o = aw_empty && w_empty && !burst_q.active && !open_q.valid && !cand_q.valid;

  assign tmr_corrected_o = |corrected;

endmodule
