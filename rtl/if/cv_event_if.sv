// Event records posted by one unit, up to SLOTS in a cycle.
interface cv_event_if #(
    parameter int unsigned SLOTS = 1
);
  import cv_pkg::*;

  logic   [SLOTS-1:0] valid;
  event_t [SLOTS-1:0] event_rec;

  modport source(output valid, output event_rec);

  modport sink(input valid, input event_rec);
endinterface
