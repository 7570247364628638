// Row operations and interleave helpers shared by the SRAM controller's sub-units.
package cv_row_pkg;
  import cv_pkg::*;

  // GEOMETRY
  localparam int unsigned WORD_SEL_W = $clog2(ROW_WORDS);
  localparam int unsigned WORD_BYTES = ECC_DATA_W / 8;
  localparam int unsigned ROW_STRB_W = ROW_DATA_W / 8;
  localparam int unsigned HALF_W = STATE_DATA_W;
  localparam int unsigned HALVES = ECC_DATA_W / HALF_W;
  localparam int unsigned CODEWORD_ADDR_W = SRAM_ROW_ADDR_W + WORD_SEL_W;
  localparam int unsigned WORD_SHIFT = WORD_SEL_LSB;
  localparam int unsigned ROW_FIELD_W = SRAM_ROW_ADDR_W - SRAM_BANK_W;

  typedef logic [SRAM_ROW_ADDR_W-1:0] row_addr_t;  // {row, bank}
  typedef logic [SRAM_OFFSET_W-1:0] offset_t;

  // ROW OPERATIONS
  typedef enum logic [2:0] {
    OP_LANE_WRITE = 3'd0,
    OP_WORD_WRITE = 3'd1,
    OP_WORD_READ  = 3'd2,
    OP_REC_WRITE  = 3'd3,
    OP_REPLAY     = 3'd4,
    OP_FIX        = 3'd5,
    OP_SCRUB      = 3'd6
  } row_op_e;

  // Row pipeline requesters, highest priority first except an overdue patrol row
  localparam int unsigned CAND_REPLAY = 0;
  localparam int unsigned CAND_FIX = 1;
  localparam int unsigned CAND_WORD = 2;
  localparam int unsigned CAND_REC = 3;
  localparam int unsigned CAND_LANE = 4;
  localparam int unsigned CAND_SCRUB = 5;
  localparam int unsigned CANDS = 6;

  // Control part of a row operation, held in triplicated registers in the pipeline.
  typedef struct packed {
    row_op_e                kind;
    row_addr_t              row_addr;
    logic                   touches_row;  // reads the row or replaces it whole
    logic                   needs_read;
    logic                   logged;
    logic                   last;
    logic                   refused;
    logic                   overdue;
    logic [AXI_ID_W-1:0]    id;
    logic [ORDER_IDX_W-1:0] tag;
    logic [WORD_SEL_W-1:0]  word_sel;
    logic                   half_sel;
    logic [ROW_WORDS-1:0]   full;         // taken whole with the given check bits
    logic [ROW_WORDS-1:0]   encode;       // written in part, merged and re-encoded
    word_mark_e [ROW_WORDS-1:0] mark;     // replay row, logged class of each codeword
  } op_ctrl_t;

  // Payload part, plain flops. Bytes that stage 3 re-encodes carry an even parity bit each from
  // their source on.
  typedef struct packed {
    logic [ROW_STRB_W-1:0]                 strb;
    logic [ROW_STRB_W-1:0]                 parity;
    logic [ROW_WORDS-1:0][ECC_CHECK_W-1:0] check;
    logic [ROW_WORDS-1:0][ECC_DATA_W-1:0]  data;
  } op_data_t;

  // Row bytes of a row pipeline stage with their check bits or byte parity, in plain flops
  typedef struct packed {
    logic [ROW_STRB_W-1:0]                 parity;
    logic [ROW_WORDS-1:0][ECC_CHECK_W-1:0] check;
    logic [ROW_WORDS-1:0][ECC_DATA_W-1:0]  data;
  } row_payload_t;

  // Row pipeline stage before the write
  typedef struct packed {
    logic     valid;
    logic     forward;  // old row comes from the row write stage
    logic     chain;    // old row comes from the word write one stage ahead
    logic     tainted;  // old row came from a row write that was dropped
    op_ctrl_t ctrl;
  } row_stage_t;

  typedef ecc_word_t [ROW_WORDS-1:0] row_words_t;

  // SLOT ENTRIES
  typedef struct packed {
    logic                    write;
    offset_t                 addr;
    logic [STATE_DATA_W-1:0] wdata;
  } word_entry_t;

  // Addresses sit in the low bits, under the queue check bits. Data carries its own.
  typedef struct packed {
    ecc_word_t word;
    offset_t   addr;
  } rec_entry_t;

  // The marks sit in the checked field with the address, which the slot holds in three copies.
  typedef struct packed {
    sram_row_t                  row;
    word_mark_e [ROW_WORDS-1:0] mark;
    row_addr_t                  row_addr;
  } replay_entry_t;

  // Write response queue entry
  typedef struct packed {
    rsp_b_t                 b;
    logic [ORDER_IDX_W-1:0] tag;
  } b_entry_t;

  localparam int unsigned PICK_W = $clog2(CANDS);

  // INTERLEAVE
  function automatic row_words_t row_split(sram_row_t row);
    row_words_t words;
    for (int unsigned word = 0; word < ROW_WORDS; word++) begin
      for (int unsigned position = 0; position < ECC_CODE_W; position++) begin
        words[word][position] = row[ROW_WORDS*position+word];
      end
    end
    return words;
  endfunction

  function automatic sram_row_t row_join(row_words_t words);
    sram_row_t row;
    for (int unsigned word = 0; word < ROW_WORDS; word++) begin
      for (int unsigned position = 0; position < ECC_CODE_W; position++) begin
        row[ROW_WORDS*position+word] = words[word][position];
      end
    end
    return row;
  endfunction

  // BYTE PARITY
  function automatic logic [WORD_BYTES-1:0] byte_parity(logic [ECC_DATA_W-1:0] data);
    logic [WORD_BYTES-1:0] parity;
    for (int unsigned index = 0; index < WORD_BYTES; index++) begin
      parity[index] = ^data[index*8+:8];
    end
    return parity;
  endfunction

  // REQUESTER SELECT
  function automatic logic [PICK_W-1:0] row_pick(logic [CANDS-1:0] valid, logic overdue);
    logic [PICK_W-1:0] pick;
    pick = PICK_W'(CAND_SCRUB);
    if (valid[CAND_REPLAY]) begin
      pick = PICK_W'(CAND_REPLAY);
    end else if (valid[CAND_SCRUB] && overdue) begin
      pick = PICK_W'(CAND_SCRUB);
    end else if (valid[CAND_FIX]) begin
      pick = PICK_W'(CAND_FIX);
    end else if (valid[CAND_WORD]) begin
      pick = PICK_W'(CAND_WORD);
    end else if (valid[CAND_REC]) begin
      pick = PICK_W'(CAND_REC);
    end else if (valid[CAND_LANE]) begin
      pick = PICK_W'(CAND_LANE);
    end
    return pick;
  endfunction

  // ADDRESSES
  function automatic offset_t codeword_offset(row_addr_t row_addr, logic [WORD_SEL_W-1:0] word);
    return {row_addr, word, {WORD_SHIFT{1'b0}}};
  endfunction

endpackage
