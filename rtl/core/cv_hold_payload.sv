// AW fields that the DMR hold buffer carries for each held write, and its error event slot.
module cv_hold_payload
  import cv_pkg::*;
  import cv_hold_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_por_ni,
    input  logic                   rst_ni,
    input  logic                   rst_gate_ni,
    input  logic                   dmr_i,
    input  logic                   aw_valid_i,
    input  logic                   aw_ready_i,
    input  axi_ax_t    [LANES-1:0] aw_copy_i,
    input  write_idx_t             take_idx_i,
    input  logic                   device_aw_held_i,
    input  logic                   device_aw_ready_i,
    output payload_t               issue_now_o,
    output payload_t               issue_next_o,
    input  logic                   error_i,
    input  write_idx_t             error_idx_i,
    output logic                   event_valid_o,
    output event_t                 event_rec_o,
    output logic                   corrected_o
);

  localparam int unsigned SPACE_W = AXI_LEN_W + 2;

  typedef struct packed {
    logic   valid;
    event_t rec;
  } event_slot_t;

  axi_ax_t aw_in;
  payload_t take_payload;
  logic unused_id;
  logic take;
  logic issue;
  write_idx_t issue_q;
  write_idx_t issue_d;
  event_slot_t event_q;
  event_slot_t event_d;

  payload_t [HOLD_WRITES-1:0] payload_q;
  logic [HOLD_WRITES-1:0] payload_en;
  logic [HOLD_WRITES-1:0] payload_corrected;
  logic issue_corrected;
  logic event_corrected;

  // INTAKE
  // A held write is taken on the AW handshake in DMR mode. Longer writes go to the device
  // directly and leave their slot alone.
  cv_vote3 #(
      .WIDTH($bits(axi_ax_t))
  ) u_aw_vote (
      .a_i(aw_copy_i[0]),
      .b_i(aw_copy_i[1]),
      .c_i(aw_copy_i[2]),
      .y_o(aw_in)
  );

  assign take = aw_valid_i && aw_ready_i && dmr_i
      && (SPACE_W'(aw_in.len) + 1'b1 <= SPACE_W'(HOLD_BEATS));

  assign take_payload.addr = aw_in.addr;
  assign take_payload.size = aw_in.size;
  assign take_payload.burst = aw_in.burst;
  assign take_payload.lock = aw_in.lock;
  assign take_payload.cache = aw_in.cache;
  assign take_payload.prot = aw_in.prot;
  assign take_payload.qos = aw_in.qos;
  assign unused_id = ^aw_in.id;

  // SLOTS
  for (genvar index = 0; index < HOLD_WRITES; index++) begin : g_payload
    assign payload_en[index] = take && (take_idx_i == HOLD_WRITE_IDX_W'(index));

    cv_tmr_reg #(
        .WIDTH($bits(payload_t))
    ) u_slot (
        .clk        (clk),
        .rst_ni     (rst_por_ni),
        .en_i       (payload_en[index]),
        .d_i        (take_payload),
        .q_o        (payload_q[index]),
        .corrected_o(payload_corrected[index])
    );
  end

  // ISSUE POINTER
  // Own copy of the ring's next AW to send, moved by the same handshake
  assign issue   = device_aw_held_i && device_aw_ready_i;
  assign issue_d = issue_q + HOLD_WRITE_IDX_W'(issue);

  cv_tmr_reg #(
      .WIDTH(HOLD_WRITE_IDX_W)
  ) u_issue (
      .clk        (clk),
      .rst_ni     (rst_por_ni),
      .en_i       (1'b1),
      .d_i        (issue_d),
      .q_o        (issue_q),
      .corrected_o(issue_corrected)
  );

  assign issue_now_o  = payload_q[issue_q];
  assign issue_next_o = payload_q[issue_q+1'b1];

  // EVENTS
  // An error taken during a supervisor reset waits for the register file to leave reset.
  always_comb begin
    event_d = event_q;
    event_d.valid = error_i || (event_q.valid && !rst_ni);
    if (error_i) begin
      event_d.rec.kind = EVT_HELD_B_ERROR;
      event_d.rec.lane = '0;
      event_d.rec.addr = payload_q[error_idx_i].addr;
      event_d.rec.syndrome = '0;
    end
  end

  cv_tmr_reg #(
      .WIDTH($bits(event_slot_t))
  ) u_event (
      .clk        (clk),
      .rst_ni     (rst_por_ni),
      .en_i       (1'b1),
      .d_i        (event_d),
      .q_o        (event_q),
      .corrected_o(event_corrected)
  );

  assign event_valid_o = event_q.valid && rst_gate_ni;
  assign event_rec_o   = event_q.rec;

  assign corrected_o   = (payload_corrected != '0) || issue_corrected || event_corrected;

endmodule
