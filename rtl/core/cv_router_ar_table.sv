// SRAM read requests parked under check bits until the response merge starts them.
module cv_router_ar_table
  import cv_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_ni,
    input  logic                      write_i,
    input  logic    [ORDER_IDX_W-1:0] write_idx_i,
    input  axi_ax_t                   write_payload_i,
    input  logic                      start_valid_i,
    input  logic    [ORDER_IDX_W-1:0] start_idx_i,
    output logic                      start_ack_o,
    output logic                      ar_valid_o,
    input  logic                      ar_ready_i,
    output axi_ax_t                   ar_o,
    output logic    [ORDER_IDX_W-1:0] ar_tag_o,
    output logic                      lost_o,
    output logic                      corrected_o
);

  localparam int unsigned PAYLOAD_W = $bits(axi_ax_t);
  localparam int unsigned PAD_W = ECC_DATA_W - PAYLOAD_W;

  typedef struct packed {
    logic [ECC_CHECK_W-1:0] check;
    axi_ax_t                payload;
  } entry_t;

  typedef struct packed {
    logic                   valid;
    logic [ORDER_IDX_W-1:0] tag;
    logic                   lost;    // an entry failed its check, start nothing until a reset
    logic                   report;  // first cycle of lost
    logic                   fixed;   // the presented entry had a single-bit error
  } issue_state_t;

  entry_t [ORDER_ENTRIES-1:0] entry_q;
  entry_t write_entry;
  entry_t issue_entry_q;
  issue_state_t issue_q;
  issue_state_t issue_d;
  logic issue_load;
  logic issue_pass;
  logic [ECC_DATA_W-1:0] decoded;
  logic [PAD_W-1:0] unused_decoded_pad;
  logic [ECC_SYND_W-1:0] unused_syndrome;
  logic single_error;
  logic uncorrectable;
  logic state_corrected;

  // TABLE
  assign write_entry.payload = write_payload_i;

  cv_secded_enc u_enc (
      .data_i ({{PAD_W{1'b0}}, write_payload_i}),
      .check_o(write_entry.check)
  );

  always_ff @(posedge clk) begin
    if (write_i) begin
      entry_q[write_idx_i] <= write_entry;
    end
  end

  // ISSUE REGISTER
  // The start is taken into a register before the SRAM sees it, so the merge's pick and the
  // table read stay off the decoder and the SRAM queue input. The entry keeps its check bits here.
  // An entry that does not decode is never presented and never leaves, so the decoder's flag
  // reaches the start acknowledge. That path is no deeper than the decoded AR into the SRAM
  // queue's encoder.
  assign issue_pass  = ar_valid_o && ar_ready_i;
  assign issue_load  = start_valid_i && !issue_q.lost && (!issue_q.valid || issue_pass);
  assign start_ack_o = issue_load;

  always_comb begin
    issue_d = issue_q;
    if (issue_load) begin
      issue_d.valid = 1'b1;
      issue_d.tag   = start_idx_i;
    end else if (issue_pass) begin
      issue_d.valid = 1'b0;
    end
    issue_d.lost   = issue_q.lost || (issue_q.valid && uncorrectable);
    issue_d.report = issue_q.valid && uncorrectable && !issue_q.lost;
    issue_d.fixed  = issue_q.valid && single_error;
  end

  cv_tmr_reg #(
      .WIDTH($bits(issue_state_t))
  ) u_issue (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (issue_d),
      .q_o        (issue_q),
      .corrected_o(state_corrected)
  );

  always_ff @(posedge clk) begin
    if (issue_load) begin
      issue_entry_q <= entry_q[start_idx_i];
    end
  end

  // CORRECTION ON THE WAY OUT
  cv_secded_dec u_dec (
      .word_i         ({issue_entry_q.check, {PAD_W{1'b0}}, issue_entry_q.payload}),
      .data_o         (decoded),
      .syndrome_o     (unused_syndrome),
      .corrected_o    (single_error),
      .uncorrectable_o(uncorrectable)
  );

  assign ar_o = axi_ax_t'(decoded[PAYLOAD_W-1:0]);
  assign unused_decoded_pad = decoded[ECC_DATA_W-1:PAYLOAD_W];
  assign ar_valid_o = issue_q.valid && !issue_q.lost && !uncorrectable;
  assign ar_tag_o = issue_q.tag;

  // REPORTS
  // A single-bit error counts as a corrected copy, as in the SRAM controller queues. The report
  // of a lost entry leaves from the triplicated state, so one flop upset cannot raise it.
  assign lost_o = issue_q.report;
  assign corrected_o = state_corrected || issue_q.fixed;

endmodule
