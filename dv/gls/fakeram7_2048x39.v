// Simulation model of the ASAP7 fakeram7_2048x39 macro for gate-level runs.
module fakeram7_2048x39 (
    input              clk,
    input              ce_in,
    input              we_in,
    input  [10:0]       addr_in,
    input  [38:0]     wd_in,
    output [38:0]     rd_out
);

  cv_gls_fakeram #(
      .DEPTH (2048),
      .ADDR_W(11),
      .DATA_W(39)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
