// Status bits gathered by the register file.
interface cv_status_if;
  import cv_pkg::*;

  logic hold;
  logic sram_ready;
  logic full_reset_req;
  logic supervisor_reset;

  modport regfile(input hold, input sram_ready, input full_reset_req, input supervisor_reset);

  modport voter(output hold);
  modport sram(output sram_ready);
  modport sequencer(output full_reset_req);
  modport reset(output supervisor_reset);
endinterface
