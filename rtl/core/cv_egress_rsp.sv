// Egress R and B intake with per-ID open counts, drop and stray handling.
module cv_egress_rsp
  import cv_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_por_ni,
    input  logic                                     rst_ni,
    input  logic                                     rst_gate_ni,
    input  logic                                     drain_i,
    input  logic                                     ar_accept_i,
    input  logic                   [   AXI_ID_W-1:0] ar_id_i,
    input  logic                                     aw_accept_i,
    input  logic                   [   AXI_ID_W-1:0] aw_id_i,
    input  logic                                     aw_held_i,
           cv_egress_rsp_if.egress                   rsp,
           cv_event_if.source                        events,
    input  logic                                     m_rvalid_i,
    output logic                                     m_rready_o,
    input  logic                   [EGRESS_ID_W-1:0] m_rid_i,
    input  logic                   [ AXI_DATA_W-1:0] m_rdata_i,
    input  logic                   [ AXI_RESP_W-1:0] m_rresp_i,
    input  logic                                     m_rlast_i,
    input  logic                                     m_bvalid_i,
    output logic                                     m_bready_o,
    input  logic                   [EGRESS_ID_W-1:0] m_bid_i,
    input  logic                   [ AXI_RESP_W-1:0] m_bresp_i,
    output logic                   [    AXI_IDS-1:0] open_reads_o,
    output logic                   [    AXI_IDS-1:0] open_writes_o,
    output logic                   [    AXI_IDS-1:0] open_held_o,
    output logic                                     held_b_o,
    output logic                                     corrected_o
);

  // Every owed R beat and B can be dropped while the register file is in reset, so the dropped
  // count holds all of them. Strays have no bound and saturate in a short count.
  localparam int unsigned OPEN_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int unsigned STRAY_W = 5;
  localparam int unsigned DROPPED_W = $clog2(MAX_OUTSTANDING * ((1 << AXI_LEN_W) + 1) + 1);
  localparam logic [STRAY_W-1:0] STRAY_MAX = '1;
  localparam logic [DROPPED_W-1:0] DROPPED_MAX = '1;

  // A response is matched by its ID, so every ID keeps its own open count.
  typedef logic [AXI_IDS-1:0][OPEN_W-1:0] id_counts_t;

  typedef struct packed {
    id_counts_t           open_reads;
    id_counts_t           open_writes;
    id_counts_t           open_held;
    logic [STRAY_W-1:0]   stray_pending;
    logic [DROPPED_W-1:0] dropped_pending;
  } rsp_state_t;

  // B of a held write, kept through a supervisor reset like the write itself
  typedef struct packed {
    logic   valid;
    rsp_b_t b;
  } held_b_t;

  // R beat as buffered: ID, response and last sit in the low, triplicated bits
  typedef struct packed {
    ecc_word_t           word;
    logic [AXI_ID_W-1:0] id;
    axi_resp_e           resp;
    logic                last;
  } r_store_t;

  localparam int unsigned R_TRIPLE_W = $bits(r_store_t) - $bits(ecc_word_t);

  rsp_state_t state_q;
  rsp_state_t state_d;
  logic state_corrected;
  held_b_t held_q;
  held_b_t held_d;
  logic held_corrected;
  logic held_pop;

  logic r_full;
  logic b_full;
  logic r_corrected;
  logic b_corrected;
  logic discard;
  logic r_take;
  logic r_stray;
  logic r_drop;
  logic r_push;
  logic b_take;
  logic b_held;
  logic b_held_take;
  logic b_stray;
  logic b_drop;
  logic b_push;
  logic emit;
  logic emit_stray;
  logic [1:0] stray_new;
  logic [1:0] dropped_new;
  logic [AXI_ID_W-1:0] r_id;
  logic [AXI_ID_W-1:0] b_id;
  logic [AXI_IDS-1:0] reads_open;
  logic [AXI_IDS-1:0] writes_open;
  logic [AXI_IDS-1:0] held_open;
  r_store_t r_entry;
  r_store_t r_head;
  r_store_t r_next;
  rsp_b_t b_entry;

  // OPEN IDS
  for (genvar id = 0; id < AXI_IDS; id++) begin : g_open
    assign reads_open[id]  = (state_q.open_reads[id] != '0);
    assign writes_open[id] = (state_q.open_writes[id] != '0);
    assign held_open[id]   = (state_q.open_held[id] != '0);
  end

  // CLASSIFICATION
  // A set fifth ID bit marks a write from the hold buffer. Its B is legal while held writes are
  // open, never dropped, and handed to the hold buffer through its own register.
  assign m_rready_o = rst_por_ni && !r_full;
  assign m_bready_o = rst_por_ni && !b_full && !(held_q.valid && !held_pop);

  // The drain flag is set one cycle into a supervisor reset. A response taken in that first cycle
  // would land in a buffer that is being cleared, so it is dropped and counted here as well.
  assign discard = drain_i || !rst_ni;

  assign r_id = m_rid_i[AXI_ID_W-1:0];
  assign b_id = m_bid_i[AXI_ID_W-1:0];

  assign r_take = m_rvalid_i && m_rready_o;
  assign r_stray = r_take && (m_rid_i[EGRESS_ID_W-1] || !reads_open[r_id]);
  assign r_drop = r_take && !r_stray && discard;
  assign r_push = r_take && !r_stray && !discard;

  assign b_take = m_bvalid_i && m_bready_o;
  assign b_held = m_bid_i[EGRESS_ID_W-1];
  assign b_stray = b_take && (b_held ? !held_open[b_id] : !writes_open[b_id]);
  assign b_held_take = b_take && b_held && !b_stray;
  assign b_drop = b_take && !b_held && !b_stray && discard;
  assign b_push = b_take && !b_held && !b_stray && !discard;

  // READ DATA BUFFER
  assign r_entry.id = r_id;
  assign r_entry.word.data = m_rdata_i;
  assign r_entry.resp = axi_resp_e'(m_rresp_i);
  assign r_entry.last = m_rlast_i;

  cv_secded_enc u_r_enc (
      .data_i (m_rdata_i),
      .check_o(r_entry.word.check)
  );

  cv_egress_buffer #(
      .WIDTH   ($bits(r_store_t)),
      .TRIPLE_W(R_TRIPLE_W)
  ) u_r_buffer (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .push_i      (r_push),
      .push_data_i (r_entry),
      .pop_i       (rsp.r_ready),
      .head_o      (r_head),
      .pop_next_i  (rsp.r_next_ready),
      .next_o      (r_next),
      .next_valid_o(rsp.r_next_valid),
      .valid_o     (rsp.r_valid),
      .full_o      (r_full),
      .corrected_o (r_corrected)
  );

  assign rsp.r = '{id: r_head.id, word: r_head.word, resp: r_head.resp, last: r_head.last};
  assign rsp.r_next = '{id: r_next.id, word: r_next.word, resp: r_next.resp, last: r_next.last};

  // WRITE RESPONSE BUFFER
  // The merge takes every B from the head.
  /* verilator lint_off UNUSEDSIGNAL */
  rsp_b_t unused_b_next;
  logic   unused_b_next_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  rsp_b_t b_lane;
  logic   b_lane_valid;

  assign b_entry.id   = b_id;
  assign b_entry.resp = axi_resp_e'(m_bresp_i);

  cv_egress_buffer #(
      .WIDTH($bits(rsp_b_t))
  ) u_b_buffer (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .push_i      (b_push),
      .push_data_i (b_entry),
      .pop_i       (rsp.b_ready && !held_q.valid),
      .head_o      (b_lane),
      .pop_next_i  (1'b0),
      .next_o      (unused_b_next),
      .next_valid_o(unused_b_next_valid),
      .valid_o     (b_lane_valid),
      .full_o      (b_full),
      .corrected_o (b_corrected)
  );

  // HELD WRITE RESPONSE
  // The held B goes first, and the hold buffer takes it in the cycle it is shown.
  assign held_pop = held_q.valid && rsp.b_ready;
  assign held_d.valid = b_held_take || (held_q.valid && !held_pop);
  assign held_d.b = b_held_take ? b_entry : held_q.b;

  cv_tmr_reg #(
      .WIDTH($bits(held_b_t))
  ) u_held_b (
      .clk        (clk),
      .rst_ni     (rst_por_ni),
      .en_i       (1'b1),
      .d_i        (held_d),
      .q_o        (held_q),
      .corrected_o(held_corrected)
  );

  assign rsp.b_valid = held_q.valid || b_lane_valid;
  assign rsp.b = held_q.valid ? held_q.b : b_lane;
  assign rsp.b_held = held_q.valid;
  assign held_b_o = held_q.valid;

  // OPEN COUNTS AND PENDING EVENTS
  // Events wait while the register file is in reset and are posted one a cycle afterwards.
  assign emit = rst_gate_ni && ((state_q.stray_pending != '0) || (state_q.dropped_pending != '0));
  assign emit_stray = emit && (state_q.stray_pending != '0);
  assign stray_new = 2'(r_stray) + 2'(b_stray);
  assign dropped_new = 2'(r_drop) + 2'(b_drop);

  always_comb begin
    logic [  STRAY_W:0] stray_sum;
    logic [DROPPED_W:0] dropped_sum;

    state_d = state_q;
    for (int unsigned id = 0; id < AXI_IDS; id++) begin
      state_d.open_reads[id] = state_q.open_reads[id]
          + OPEN_W'(ar_accept_i && (ar_id_i == AXI_ID_W'(id)))
          - OPEN_W'((r_drop || r_push) && m_rlast_i && (r_id == AXI_ID_W'(id)));
      state_d.open_writes[id] = state_q.open_writes[id]
          + OPEN_W'(aw_accept_i && !aw_held_i && (aw_id_i == AXI_ID_W'(id)))
          - OPEN_W'((b_drop || b_push) && (b_id == AXI_ID_W'(id)));
      state_d.open_held[id] = state_q.open_held[id]
          + OPEN_W'(aw_accept_i && aw_held_i && (aw_id_i == AXI_ID_W'(id)))
          - OPEN_W'(b_held_take && (b_id == AXI_ID_W'(id)));
    end

    stray_sum = {1'b0, state_q.stray_pending} + (STRAY_W + 1)'(stray_new)
        - (STRAY_W + 1)'(emit_stray);
    dropped_sum = {1'b0, state_q.dropped_pending} + (DROPPED_W + 1)'(dropped_new)
        - (DROPPED_W + 1)'(emit && !emit_stray);
    state_d.stray_pending = stray_sum[STRAY_W] ? STRAY_MAX : stray_sum[STRAY_W-1:0];
    state_d.dropped_pending = dropped_sum[DROPPED_W] ? DROPPED_MAX : dropped_sum[DROPPED_W-1:0];
  end

  cv_tmr_reg #(
      .WIDTH($bits(rsp_state_t))
  ) u_state (
      .clk        (clk),
      .rst_ni     (rst_por_ni),
      .en_i       (1'b1),
      .d_i        (state_d),
      .q_o        (state_q),
      .corrected_o(state_corrected)
  );

  assign open_reads_o = reads_open;
  assign open_writes_o = writes_open;
  assign open_held_o = held_open;

  // EVENTS
  assign events.valid[0] = emit;
  assign events.event_rec[0].kind = emit_stray ? EVT_STRAY_RSP : EVT_RSP_DROPPED;
  assign events.event_rec[0].lane = '0;
  assign events.event_rec[0].addr = '0;
  assign events.event_rec[0].syndrome = '0;

  assign corrected_o = state_corrected || r_corrected || b_corrected || held_corrected;

endmodule
