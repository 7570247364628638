// Next beat address of an AXI burst within the SRAM offset space.
module cv_sram_burst_addr
  import cv_pkg::*;
  import cv_row_pkg::*;
(
    input  offset_t                   addr_i,
    input  logic    [ AXI_SIZE_W-1:0] size_i,
    input  logic    [AXI_BURST_W-1:0] burst_i,
    input  logic    [  AXI_LEN_W-1:0] len_i,
    output offset_t                   next_o
);

  offset_t beat_bytes;
  offset_t aligned;
  offset_t incremented;
  offset_t wrap_mask;

  assign beat_bytes = offset_t'(1) << size_i;
  assign aligned = addr_i & ~(beat_bytes - 1'b1);
  assign incremented = aligned + beat_bytes;

  // Wrap length is a power of two times the beat size, so the mask is a shift.
  assign wrap_mask = ((offset_t'(len_i) + 1'b1) << size_i) - 1'b1;

  always_comb begin
    case (axi_burst_e'(burst_i))
      BURST_FIXED: next_o = addr_i;
      BURST_WRAP:  next_o = (addr_i & ~wrap_mask) | (incremented & wrap_mask);
      default:     next_o = incremented;
    endcase
  end

endmodule
