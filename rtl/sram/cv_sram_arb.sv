// Bank port arbitration between the row pipeline and the read pipeline.
module cv_sram_arb
  import cv_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_ni,
    input  logic                   row_req_i,
    input  logic [SRAM_BANK_W-1:0] row_bank_i,
    input  logic                   row_scrub_i,
    input  logic                   row_overdue_i,
    output logic                   row_grant_o,
    input  logic                   read_req_i,
    input  logic [SRAM_BANK_W-1:0] read_bank_i,
    output logic                   read_grant_o,
    input  logic                   write_i,
    input  logic [SRAM_BANK_W-1:0] write_bank_i,
    output logic                   tmr_corrected_o
);

  logic row_free;
  logic read_free;
  logic clash;
  logic row_wins;
  logic read_first_q;
  logic read_first_d;

  // The row write of stage 4 owns its bank for the cycle
  assign row_free = !(write_i && (write_bank_i == row_bank_i));
  assign read_free = !(write_i && (write_bank_i == read_bank_i));

  // A patrol read takes only a free bank cycle until it is overdue. Other clashes alternate.
  assign clash = row_req_i && read_req_i && row_free && (row_bank_i == read_bank_i);
  assign row_wins = row_overdue_i || (!row_scrub_i && !read_first_q);

  assign row_grant_o = row_req_i && row_free && !(clash && !row_wins);
  assign read_grant_o = read_req_i && read_free && !(clash && row_wins);

  always_comb begin
    read_first_d = read_first_q;
    if (clash && !row_scrub_i && !row_overdue_i) begin
      read_first_d = row_wins;
    end
  end

  cv_tmr_reg #(
      .WIDTH(1)
  ) u_turn (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (read_first_d),
      .q_o        (read_first_q),
      .corrected_o(tmr_corrected_o)
  );

endmodule
