// APB4 protocol checker for the register port.
module cv_apb_sva #(
    parameter int unsigned ADDR_W = 12,
    parameter int unsigned DATA_W = 32
) (
    input logic clk,
    input logic rst_ni,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [ADDR_W-1:0] paddr,
    input logic [DATA_W-1:0] pwdata,
    input logic [DATA_W/8-1:0] pstrb,
    input logic [2:0] pprot,
    input logic pready,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [DATA_W-1:0] prdata,  // read data is checked by the scoreboard
    /* verilator lint_on UNUSEDSIGNAL */
    input logic pslverr
);

  // PHASES
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_ni)
                   psel && !penable |=> psel && penable)
  else $error("APB: setup phase not followed by an access phase");
  a_enable_needs_sel :
  assert property (@(posedge clk) disable iff (!rst_ni) penable |-> psel)
  else $error("APB: PENABLE without PSEL");
  a_enable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_ni)
                   $rose(penable) |-> $past(psel && !penable))
  else $error("APB: PENABLE rose without a setup cycle");
  a_enable_falls :
  assert property (@(posedge clk) disable iff (!rst_ni)
                   penable && pready |=> !penable)
  else $error("APB: PENABLE held after the transfer completed");

  // STABLE THROUGH THE TRANSFER
  a_setup_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
                   psel && !penable |=> $stable({paddr, pwrite, pwdata, pstrb, pprot}))
  else $error("APB: request changed between setup and access");
  a_wait_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
                   penable && !pready |=> psel && penable && $stable(
                       {paddr, pwrite, pwdata, pstrb, pprot}
                   ))
  else $error("APB: request changed during wait states");

  // COMPLETION ONLY IN ACCESS
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_ni) pready |-> psel && penable)
  else $error("APB: PREADY outside an access phase");
  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_ni) pslverr |-> psel && penable && pready)
  else $error("APB: PSLVERR outside a completing access phase");
  a_read_strobes :
  assert property (@(posedge clk) disable iff (!rst_ni) psel && !pwrite |-> pstrb == '0)
  else $error("APB: PSTRB set on a read");

endmodule
