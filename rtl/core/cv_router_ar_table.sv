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
    logic                   fixed;   // the presented entry had an error that was corrected
  } issue_state_t;

  entry_t [ORDER_ENTRIES-1:0] entry_q;
  entry_t write_entry;
  logic [ORDER_ENTRIES-1:0] entry_failed;
  entry_t issue_entry_q;
  entry_t spare_entry_q;
  issue_state_t issue_q;
  issue_state_t issue_d;
  logic issue_load;
  logic issue_pass;
  logic start_failed;
  logic issue_failed;
  logic [ECC_DATA_W-1:0] issue_decoded;
  logic issue_single_error;
  logic issue_uncorrectable;
  logic [ECC_DATA_W-1:0] spare_decoded;
  logic spare_uncorrectable;
  logic [ECC_SYND_W-1:0] unused_issue_syndrome;
  logic [ECC_SYND_W-1:0] unused_spare_syndrome;
  logic unused_spare_single_error;
  logic [2*PAD_W-1:0] unused_decoded_pad;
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

  // ENTRY CHECKS
  // Every entry is checked straight from its flops, because the merge's pick arrives too late for
  // a decoder behind the table read. The start takes only the flag of its entry.
  for (genvar entry = 0; entry < ORDER_ENTRIES; entry++) begin : g_check
    logic [ECC_DATA_W-1:0] unused_data;
    logic [ECC_SYND_W-1:0] unused_syndrome;
    logic unused_single_error;

    cv_secded_dec u_check (
        .word_i         ({entry_q[entry].check, {PAD_W{1'b0}}, entry_q[entry].payload}),
        .data_o         (unused_data),
        .syndrome_o     (unused_syndrome),
        .corrected_o    (unused_single_error),
        .uncorrectable_o(entry_failed[entry])
    );
  end

  assign start_failed = entry_failed[start_idx_i];

  // ISSUE REGISTERS
  // The started entry is loaded with its check bits into the issue register and into a spare of
  // it, and is presented from the next cycle on. VALID leaves a register, and no decoder reaches
  // the start acknowledge. An entry that failed its check at the start is never presented.
  assign issue_pass   = issue_q.valid && ar_ready_i;
  assign issue_load   = start_valid_i && !issue_q.lost && (!issue_q.valid || ar_ready_i);
  assign start_ack_o  = issue_load;

  always_ff @(posedge clk) begin
    if (issue_load) begin
      issue_entry_q <= entry_q[start_idx_i];
    end
  end

  // Synthesis would merge two equal registers, so the spare sits in a kept module
  cv_keep_reg #(
      .WIDTH($bits(entry_t))
  ) u_spare (
      .clk (clk),
      .en_i(issue_load),
      .d_i (entry_q[start_idx_i]),
      .q_o (spare_entry_q)
  );

  // CORRECTION ON THE WAY OUT
  // The spare stands in when the issue register fails its check, so an upset in the cycle the
  // controller takes the AR costs nothing. A held AR whose issue register fails is withdrawn in
  // the next cycle instead, as a lost entry.
  cv_secded_dec u_issue_dec (
      .word_i         ({issue_entry_q.check, {PAD_W{1'b0}}, issue_entry_q.payload}),
      .data_o         (issue_decoded),
      .syndrome_o     (unused_issue_syndrome),
      .corrected_o    (issue_single_error),
      .uncorrectable_o(issue_uncorrectable)
  );

  cv_secded_dec u_spare_dec (
      .word_i         ({spare_entry_q.check, {PAD_W{1'b0}}, spare_entry_q.payload}),
      .data_o         (spare_decoded),
      .syndrome_o     (unused_spare_syndrome),
      .corrected_o    (unused_spare_single_error),
      .uncorrectable_o(spare_uncorrectable)
  );

  assign unused_decoded_pad = {
    issue_decoded[ECC_DATA_W-1:PAYLOAD_W], spare_decoded[ECC_DATA_W-1:PAYLOAD_W]
  };
  assign ar_o = axi_ax_t'(issue_uncorrectable ? spare_decoded[PAYLOAD_W-1:0] :
                          issue_decoded[PAYLOAD_W-1:0]);

  // Both copies failing in the hand-over cycle takes two multi-bit upsets. That AR has left, so
  // it is reported as lost one cycle later.
  assign issue_failed = issue_q.valid && issue_uncorrectable && (!ar_ready_i || spare_uncorrectable);

  always_comb begin
    issue_d = issue_q;
    if (issue_load) begin
      issue_d.tag = start_idx_i;
    end
    issue_d.valid = (issue_load && !start_failed) || (issue_q.valid && !issue_pass);
    if (issue_failed) begin
      issue_d.valid = 1'b0;
    end
    issue_d.lost = issue_q.lost || issue_failed || (issue_load && start_failed);
    issue_d.report = issue_d.lost && !issue_q.lost;
    issue_d.fixed = issue_q.valid && (issue_single_error || (issue_uncorrectable && !issue_failed));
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

  assign ar_valid_o = issue_q.valid;
  assign ar_tag_o = issue_q.tag;

  // REPORTS
  // A corrected error counts as a corrected copy, as in the SRAM controller queues. The report
  // of a lost entry leaves from the triplicated state, so one flop upset cannot raise it.
  assign lost_o = issue_q.report;
  assign corrected_o = state_corrected || issue_q.fixed;

endmodule
