// AW fields that the DMR hold buffer carries for each held write, from intake to the device.
module cv_hold_payload
  import cv_pkg::*;
  import cv_hold_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_por_ni,
    input  logic                        take_i,
    input  write_idx_t                  take_idx_i,
    input  payload_t                    take_payload_i,
    input  write_idx_t                  issue_idx_i,
    output payload_t                    issue_payload_o,
    input  write_idx_t                  held_b_idx_i,
    output logic       [AXI_ADDR_W-1:0] held_b_addr_o,
    output logic                        corrected_o
);

  payload_t [HOLD_WRITES-1:0] payload_q;
  logic [HOLD_WRITES-1:0] payload_en;
  logic [HOLD_WRITES-1:0] payload_corrected;

  // SLOTS
  for (genvar index = 0; index < HOLD_WRITES; index++) begin : g_payload
    assign payload_en[index] = take_i && (take_idx_i == HOLD_WRITE_IDX_W'(index));

    cv_tmr_reg #(
        .WIDTH($bits(payload_t))
    ) u_slot (
        .clk        (clk),
        .rst_ni     (rst_por_ni),
        .en_i       (payload_en[index]),
        .d_i        (take_payload_i),
        .q_o        (payload_q[index]),
        .corrected_o(payload_corrected[index])
    );
  end

  // READ PORTS
  assign issue_payload_o = payload_q[issue_idx_i];
  assign held_b_addr_o = payload_q[held_b_idx_i].addr;

  assign corrected_o = (payload_corrected != '0);

endmodule
