// Event-ring record reads and timestamp registers of the register file.
module cv_reg_ring
  import cv_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_por_ni,
    input  logic                                     rst_ni,
    input  logic                                     read_i,
    input  logic                                     write_i,
    input  logic                   [ APB_ADDR_W-1:0] reg_addr_i,
    input  logic                   [ RING_IDX_W-1:0] byte_mask_i,
    input  logic                   [ RING_IDX_W-1:0] write_bits_i,
    input  logic                   [TIMESTAMP_W-1:0] timestamp_i,
           cv_ring_read_if.regfile                   ring_read,
    output logic                   [ APB_DATA_W-1:0] read_word_o,
    output logic                                     refused_o,
    output logic                                     corrected_o
);

  localparam int unsigned DATA_WORDS = RECORD_W / APB_DATA_W;

  // RING_READ_STATUS fields
  localparam int unsigned STATUS_BUSY_BIT = 0;
  localparam int unsigned STATUS_ERROR_BIT = 1;
  localparam int unsigned STATUS_VALID_BIT = 2;

  // RECORD READ
  // Busy covers the cycle between the write and the event log taking the request, so a second
  // read cannot slip in before the first one is seen.
  logic start;
  logic request_q;
  logic read_busy;
  logic read_valid;
  logic read_error;
  logic [RING_IDX_W-1:0] read_index;
  logic [RING_IDX_W-1:0] index_merged;
  logic busy;
  logic [1:0] corrected;

  assign busy = read_busy || ring_read.busy;
  assign index_merged = (read_index & ~byte_mask_i) | write_bits_i;
  assign start = write_i && (reg_addr_i == REG_RING_READ) && !busy;
  assign refused_o = write_i && (reg_addr_i == REG_RING_READ) && busy;

  cv_ring_read_seq u_read (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .start_i    (start),
      .index_i    (index_merged),
      .finish_i   (ring_read.rsp_valid),
      .error_i    (ring_read.rsp_error),
      .busy_o     (read_busy),
      .index_o    (read_index),
      .valid_o    (read_valid),
      .error_o    (read_error),
      .corrected_o(corrected[0])
  );

  cv_tmr_reg #(
      .WIDTH(1)
  ) u_request (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (start),
      .q_o        (request_q),
      .corrected_o(corrected[1])
  );

  assign ring_read.req_valid = request_q;
  assign ring_read.req_index = read_index;
  assign corrected_o = |corrected;

  logic [DATA_WORDS-1:0][APB_DATA_W-1:0] data_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      data_q <= '0;
    end else if (ring_read.rsp_valid) begin
      data_q <= ring_read.rsp_record;
    end
  end

  // TIMESTAMP
  // A read of TIME_LO keeps the high half of the same sample for the following TIME_HI read. The
  // kept half is reset with TIME only, so a supervisor reset between the two reads, which leaves
  // TIME running, cannot tear the pair.
  logic [APB_DATA_W-1:0] time_hi_q;

  always_ff @(posedge clk) begin
    if (!rst_por_ni) begin
      time_hi_q <= '0;
    end else if (read_i && (reg_addr_i == REG_TIME_LO)) begin
      time_hi_q <= timestamp_i[TIMESTAMP_W-1:APB_DATA_W];
    end
  end

  // READ DATA
  logic [APB_DATA_W-1:0] status_word;

  always_comb begin
    status_word = '0;
    status_word[STATUS_BUSY_BIT] = busy;
    status_word[STATUS_ERROR_BIT] = read_error;
    status_word[STATUS_VALID_BIT] = read_valid;
  end

  always_comb begin
    case (reg_addr_i)
      REG_TIME_LO: read_word_o = timestamp_i[APB_DATA_W-1:0];
      REG_TIME_HI: read_word_o = time_hi_q;
      REG_RING_READ: read_word_o = APB_DATA_W'(read_index);
      REG_RING_READ_STATUS: read_word_o = status_word;
      REG_RING_DATA0: read_word_o = data_q[0];
      REG_RING_DATA1: read_word_o = data_q[1];
      REG_RING_DATA2: read_word_o = data_q[2];
      REG_RING_DATA3: read_word_o = data_q[3];
      default: read_word_o = '0;
    endcase
  end

endmodule
