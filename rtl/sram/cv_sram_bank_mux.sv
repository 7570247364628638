// Bank row selects of the row and read pipelines, and the injected flips of a row write.
module cv_sram_bank_mux
  import cv_pkg::*;
  import cv_row_pkg::*;
(
    input logic clk,
    input logic rst_ni,

    // Bank reads
    input  logic                        row_grant_i,
    input  logic      [SRAM_BANK_W-1:0] row_bank_i,
    input  logic                        read_grant_i,
    input  logic      [SRAM_BANK_W-1:0] read_bank_i,
    input  sram_row_t [ SRAM_BANKS-1:0] bank_data_i,
    output sram_row_t                   row_data_o,    // to the row pipeline's stage 1
    output sram_row_t                   read_data_o,   // to the read pipeline's stage 1

    // Row write injection
    input  logic                         write_i,
    input  row_addr_t                    write_row_addr_i,
    input  logic                         inject_arm_i,
    input  offset_t                      inject_addr_i,
    input  logic      [INJECT_BIT_W-1:0] inject_bit0_i,
    input  logic      [INJECT_BIT_W-1:0] inject_bit1_i,
    input  logic                         inject_two_i,
    output sram_row_t                    write_flip_o,
    output logic                         inject_fired_o,

    output logic tmr_corrected_o
);

  logic [1:0] corrected;

  // READ BANKS
  // Each select is the bank of the read granted in the cycle before. It is triplicated, because
  // a flipped select would hand a whole row of another bank, with valid check bits, to the row.
  logic [SRAM_BANK_W-1:0] row_bank_q;
  logic [SRAM_BANK_W-1:0] read_bank_q;

  cv_tmr_reg #(
      .WIDTH(SRAM_BANK_W)
  ) u_row_bank (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (row_grant_i),
      .d_i        (row_bank_i),
      .q_o        (row_bank_q),
      .corrected_o(corrected[0])
  );

  cv_tmr_reg #(
      .WIDTH(SRAM_BANK_W)
  ) u_read_bank (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (read_grant_i),
      .d_i        (read_bank_i),
      .q_o        (read_bank_q),
      .corrected_o(corrected[1])
  );

  assign row_data_o  = bank_data_i[row_bank_q];
  assign read_data_o = bank_data_i[read_bank_q];

  // INJECTION
  // An armed injection flips one or two stored bits of the next row write to the row that holds
  // its byte offset, after the row is encoded. Fill writes are not row writes.
  row_addr_t inject_row_addr;
  logic inject_hit;
  logic unused_inject_offset;

  assign inject_row_addr = inject_addr_i[SRAM_OFFSET_W-1:BANK_SEL_LSB];
  assign unused_inject_offset = ^inject_addr_i[BANK_SEL_LSB-1:0];
  assign inject_hit = inject_arm_i && write_i && (write_row_addr_i == inject_row_addr);
  assign inject_fired_o = inject_hit;

  always_comb begin
    write_flip_o = '0;
    if (inject_hit) begin
      write_flip_o[inject_bit0_i] = 1'b1;
      if (inject_two_i) begin
        write_flip_o[inject_bit1_i] = 1'b1;
      end
    end
  end

  assign tmr_corrected_o = |corrected;

endmodule
