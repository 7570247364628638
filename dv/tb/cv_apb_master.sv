module cv_apb_master
  import cv_pkg::*;
(
    input logic clk,
    output logic psel_o,
    output logic penable_o,
    output logic pwrite_o,
    output logic [APB_ADDR_W-1:0] paddr_o,
    output logic [APB_DATA_W-1:0] pwdata_o,
    output logic [APB_DATA_W/8-1:0] pstrb_o,
    output logic [2:0] pprot_o,
    input logic pready_i,
    input logic [APB_DATA_W-1:0] prdata_i,
    input logic pslverr_i
);

  localparam int unsigned WAIT_LIMIT = 64;

  int unsigned transfers;
  int unsigned timeouts;

  initial begin
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
    transfers = 0;
    timeouts = 0;
  end

  // Drives one transfer from the falling edge, so the setup phase is seen at the next rising edge.
  task automatic transfer(input logic write, input logic [APB_ADDR_W-1:0] addr,
                          input logic [APB_DATA_W-1:0] wdata,
                          input logic [APB_DATA_W/8-1:0] strb,
                          output logic [APB_DATA_W-1:0] rdata, output logic slverr);
    int unsigned waited;

    // Setup phase
    @(negedge clk);
    psel_o = 1'b1;
    penable_o = 1'b0;
    pwrite_o = write;
    paddr_o = addr;
    pwdata_o = write ? wdata : '0;
    pstrb_o = write ? strb : '0;

    // Access phase
    @(negedge clk);
    penable_o = 1'b1;
    waited = 0;
    forever begin
      @(posedge clk);
      if (pready_i || waited >= WAIT_LIMIT) break;
      waited++;
    end
    if (!pready_i) timeouts++;
    rdata  = prdata_i;
    slverr = pslverr_i;
    transfers++;

    @(negedge clk);
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
  endtask

  // Two writes back to back: the second setup phase comes in the cycle after the first access
  // phase, so the second write lands two cycles after the first.
  task automatic write_pair(input logic [APB_ADDR_W-1:0] first_addr,
                            input logic [APB_DATA_W-1:0] first_data,
                            input logic [APB_ADDR_W-1:0] second_addr,
                            input logic [APB_DATA_W-1:0] second_data,
                            output logic first_slverr, output logic second_slverr);
    int unsigned waited;
    @(negedge clk);
    psel_o = 1'b1;
    penable_o = 1'b0;
    pwrite_o = 1'b1;
    paddr_o = first_addr;
    pwdata_o = first_data;
    pstrb_o = '1;
    for (int unsigned index = 0; index < 2; index++) begin
      @(negedge clk);
      penable_o = 1'b1;
      waited = 0;
      forever begin
        @(posedge clk);
        if (pready_i || waited >= WAIT_LIMIT) break;
        waited++;
      end
      if (!pready_i) timeouts++;
      if (index == 0) first_slverr = pslverr_i;
      else second_slverr = pslverr_i;
      transfers++;
      @(negedge clk);
      penable_o = 1'b0;
      paddr_o = second_addr;
      pwdata_o = second_data;
    end
    psel_o = 1'b0;
    pwrite_o = 1'b0;
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                       output logic slverr);
    logic [APB_DATA_W-1:0] unused;
    transfer(1'b1, addr, data, '1, unused, slverr);
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                      output logic slverr);
    transfer(1'b0, addr, '0, '0, data, slverr);
  endtask

endmodule
