// Record of device write bursts whose W beats are still owed to the egress port.
module cv_egress_burst
  import cv_pkg::*;
#(
    localparam int unsigned DEPTH   = MAX_OUTSTANDING,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned OWED_W  = $clog2(DEPTH * (1 << AXI_LEN_W) + 1)
) (
    input  logic                 clk,
    input  logic                 rst_por_ni,
    input  logic                 push_i,
    input  logic [AXI_LEN_W-1:0] push_len_i,
    input  logic                 push_held_i,
    input  logic                 beat_i,
    input  logic                 accept_i,
    input  logic                 aw_release_i,
    output logic                 pending_o,
    output logic                 full_o,
    output logic                 last_o,
    output logic                 head_held_o,
    output logic                 head_aw_staged_o,
    output logic [   OWED_W-1:0] owed_o,
    output logic                 corrected_o
);

  typedef struct packed {
    logic [DEPTH-1:0][AXI_LEN_W-1:0] len;
    logic [DEPTH-1:0]                held;
    logic [PTR_W-1:0]                read_ptr;
    logic [PTR_W-1:0]                write_ptr;
    logic [COUNT_W-1:0]              count;
    logic [AXI_LEN_W-1:0]            beat;
    logic [OWED_W-1:0]               owed;
  } burst_state_t;

  burst_state_t state_q;
  burst_state_t state_d;
  logic pop;

  if ((1 << PTR_W) != DEPTH) begin : g_depth_check
    $error("cv_egress_burst needs a power-of-two depth");
  end

  // BEAT POSITION
  assign pending_o = (state_q.count != '0);
  assign full_o = (state_q.count == COUNT_W'(DEPTH));
  assign last_o = (state_q.beat == state_q.len[state_q.read_ptr]);
  assign head_held_o = pending_o && state_q.held[state_q.read_ptr];

  // Only the newest AW can still sit in the release stage, so the head burst's AW is there only
  // when the head is the one burst recorded.
  assign head_aw_staged_o = aw_release_i && (state_q.count == COUNT_W'(1));

  assign pop = beat_i && pending_o && last_o;
  assign owed_o = state_q.owed;

  // NEXT STATE
  always_comb begin
    state_d = state_q;
    if (push_i) begin
      state_d.len[state_q.write_ptr] = push_len_i;
      state_d.held[state_q.write_ptr] = push_held_i;
      state_d.write_ptr = state_q.write_ptr + 1'b1;
    end
    if (beat_i) begin
      state_d.beat = last_o ? '0 : state_q.beat + 1'b1;
    end
    if (pop) begin
      state_d.read_ptr = state_q.read_ptr + 1'b1;
    end
    state_d.count = state_q.count + COUNT_W'(push_i) - COUNT_W'(pop);
    state_d.owed  = state_q.owed + (push_i ? OWED_W'(push_len_i) + 1'b1 : '0) - OWED_W'(accept_i);
  end

  cv_tmr_reg #(
      .WIDTH($bits(burst_state_t))
  ) u_state (
      .clk        (clk),
      .rst_ni     (rst_por_ni),
      .en_i       (1'b1),
      .d_i        (state_d),
      .q_o        (state_q),
      .corrected_o(corrected_o)
  );

endmodule
