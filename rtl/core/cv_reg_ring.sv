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

  typedef struct packed {
    logic                  request;  // one cycle
    logic                  busy;
    logic                  valid;
    logic                  error;
    logic [RING_IDX_W-1:0] index;
  } read_t;

  // RECORD READ
  // Busy covers the cycle between the write and the event log taking the request, so a second
  // read cannot slip in before the first one is seen.
  read_t read_q;
  read_t read_d;
  logic start;
  logic [RING_IDX_W-1:0] index_merged;
  logic busy;

  assign busy = read_q.busy || ring_read.busy;
  assign index_merged = (read_q.index & ~byte_mask_i) | write_bits_i;
  assign start = write_i && (reg_addr_i == REG_RING_READ) && !busy;
  assign refused_o = write_i && (reg_addr_i == REG_RING_READ) && busy;

  always_comb begin
    read_d = read_q;
    read_d.request = start;
    if (start) begin
      read_d.busy  = 1'b1;
      read_d.valid = 1'b0;
      read_d.error = 1'b0;
      read_d.index = index_merged;
    end else if (ring_read.rsp_valid) begin
      read_d.busy  = 1'b0;
      read_d.valid = 1'b1;
      read_d.error = ring_read.rsp_error;
    end
  end

  cv_tmr_reg #(
      .WIDTH($bits(read_t))
  ) u_read (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (read_d),
      .q_o        (read_q),
      .corrected_o(corrected_o)
  );

  assign ring_read.req_valid = read_q.request;
  assign ring_read.req_index = read_q.index;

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
    status_word[STATUS_ERROR_BIT] = read_q.error;
    status_word[STATUS_VALID_BIT] = read_q.valid;
  end

  always_comb begin
    case (reg_addr_i)
      REG_TIME_LO: read_word_o = timestamp_i[APB_DATA_W-1:0];
      REG_TIME_HI: read_word_o = time_hi_q;
      REG_RING_READ: read_word_o = APB_DATA_W'(read_q.index);
      REG_RING_READ_STATUS: read_word_o = status_word;
      REG_RING_DATA0: read_word_o = data_q[0];
      REG_RING_DATA1: read_word_o = data_q[1];
      REG_RING_DATA2: read_word_o = data_q[2];
      REG_RING_DATA3: read_word_o = data_q[3];
      default: read_word_o = '0;
    endcase
  end

endmodule
