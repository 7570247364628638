// Busy flag, record index and result flags of one event-ring record read.
module cv_ring_read_seq
  import cv_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_ni,
    input  logic                  start_i,     // taken only while idle
    input  logic [RING_IDX_W-1:0] index_i,
    input  logic                  finish_i,
    input  logic                  error_i,
    output logic                  busy_o,
    output logic [RING_IDX_W-1:0] index_o,
    output logic                  valid_o,     // the last read has finished
    output logic                  error_o,     // it met an uncorrectable codeword
    output logic                  corrected_o
);

  typedef struct packed {
    logic                  busy;
    logic                  valid;
    logic                  error;
    logic [RING_IDX_W-1:0] index;
  } read_t;

  read_t read_q;
  read_t read_d;

  always_comb begin
    read_d = read_q;
    if (!read_q.busy && start_i) begin
      read_d.busy  = 1'b1;
      read_d.valid = 1'b0;
      read_d.error = 1'b0;
      read_d.index = index_i;
    end else if (read_q.busy && finish_i) begin
      read_d.busy  = 1'b0;
      read_d.valid = 1'b1;
      read_d.error = error_i;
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

  assign busy_o  = read_q.busy;
  assign index_o = read_q.index;
  assign valid_o = read_q.valid;
  assign error_o = read_q.error;

endmodule
