// One bank of the shared SRAM: port selection in front of the row RAM.
module cv_sram_bank
  import cv_pkg::*;
#(
    parameter  int unsigned ROWS  = 2048,
    parameter  int unsigned BANK  = 0,
    localparam int unsigned ROW_W = $clog2(ROWS)
) (
    input  logic                            clk,
    input  logic                            fill_i,
    input  logic      [          ROW_W-1:0] fill_row_i,
    input  logic                            row_grant_i,
    input  logic      [SRAM_ROW_ADDR_W-1:0] row_addr_i,
    input  logic                            read_grant_i,
    input  logic      [SRAM_ROW_ADDR_W-1:0] read_addr_i,
    input  logic                            write_i,
    input  logic      [SRAM_ROW_ADDR_W-1:0] write_addr_i,
    input  sram_row_t                       write_data_i,
    input  sram_row_t                       write_flip_i,  // injected bit flips of this write
    output sram_row_t                       read_data_o
);

  // BANK DECODE
  logic row_read;
  logic lane_read;
  logic bank_write;
  logic [ROW_W-1:0] read_row;
  logic [ROW_W-1:0] write_row;

  assign row_read = row_grant_i && (row_addr_i[SRAM_BANK_W-1:0] == SRAM_BANK_W'(BANK));
  assign lane_read = read_grant_i && (read_addr_i[SRAM_BANK_W-1:0] == SRAM_BANK_W'(BANK));
  assign bank_write = write_i && (write_addr_i[SRAM_BANK_W-1:0] == SRAM_BANK_W'(BANK));
  assign read_row = row_read ? ROW_W'(row_addr_i[SRAM_ROW_ADDR_W-1:SRAM_BANK_W]) :
      ROW_W'(read_addr_i[SRAM_ROW_ADDR_W-1:SRAM_BANK_W]);
  assign write_row = ROW_W'(write_addr_i[SRAM_ROW_ADDR_W-1:SRAM_BANK_W]);

  // PORT SELECTION
  // Fill and row writes win over reads. The arbiter never grants a read into a write cycle.
  logic ram_en;
  logic ram_we;
  logic [ROW_W-1:0] ram_addr;
  sram_row_t ram_wdata;

  always_comb begin
    ram_en = fill_i || bank_write || row_read || lane_read;
    ram_we = fill_i || bank_write;
    ram_addr = read_row;
    ram_wdata = write_data_i ^ write_flip_i;
    if (fill_i) begin
      ram_addr  = fill_row_i;
      ram_wdata = '0;
    end else if (bank_write) begin
      ram_addr = write_row;
    end
  end

  cv_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(ROW_BITS)
  ) u_ram (
      .clk    (clk),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(read_data_o)
  );

endmodule
