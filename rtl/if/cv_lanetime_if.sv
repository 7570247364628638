// Active lane offsets, skew and vote mask, owned by the sequencer.
interface cv_lanetime_if;
  import cv_pkg::*;

  logic [   LANES-1:0][OFFSET_W-1:0] offset;
  logic [OFFSET_W-1:0]               skew;
  logic [   LANES-1:0]               vote_mask;
  logic                              running;
  logic                              restart;

  modport sequencer(output offset, output skew, output vote_mask, output running, output restart);

  modport unit(input offset, input skew, input vote_mask, input running, input restart);
endinterface
