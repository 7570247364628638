// One bank of the shared SRAM: port selection in front of the row RAM.
module cv_sram_bank
  import cv_pkg::*;
#(
    parameter  int unsigned ROWS  = 2048,
    localparam int unsigned ROW_W = $clog2(ROWS)
) (
    input  logic                  clk,
    input  logic                  fill_i,
    input  logic      [ROW_W-1:0] fill_row_i,
    input  logic                  write_i,
    input  logic      [ROW_W-1:0] write_row_i,
    input  sram_row_t             write_data_i,
    input  sram_row_t             write_flip_i,  // injected bit flips of this write
    input  logic                  read_i,
    input  logic      [ROW_W-1:0] read_row_i,
    output sram_row_t             read_data_o
);

  logic ram_en;
  logic ram_we;
  logic [ROW_W-1:0] ram_addr;
  sram_row_t ram_wdata;

  // PORT SELECTION
  // Fill and row writes win over reads. The arbiter never grants a read into a write cycle.
  always_comb begin
    ram_en = fill_i || write_i || read_i;
    ram_we = fill_i || write_i;
    ram_addr = read_row_i;
    ram_wdata = write_data_i ^ write_flip_i;
    if (fill_i) begin
      ram_addr  = fill_row_i;
      ram_wdata = '0;
    end else if (write_i) begin
      ram_addr = write_row_i;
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
