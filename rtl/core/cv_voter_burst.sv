// Open write bursts in AW order, with their destinations and the point up to which W is owed.
module cv_voter_burst
  import cv_pkg::*;
#(
    localparam int unsigned DEPTH   = MAX_OUTSTANDING,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                  clk,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    input  logic                  push_i,
    input  logic  [AXI_LEN_W-1:0] push_len_i,
    input  dest_e                 push_dest_i,
    input  logic                  passed_i,     // a device AW left the router
    input  logic                  pop_i,        // last W beat of the head burst
    output logic  [AXI_LEN_W-1:0] head_len_o,
    output dest_e                 head_dest_o,
    output logic  [  COUNT_W-1:0] count_o,
    output logic                  open_o,       // an added burst still owes W beats
    output logic                  add_o,
    output logic  [AXI_LEN_W-1:0] add_len_o,
    output logic                  corrected_o
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  typedef struct packed {
    logic [AXI_LEN_W-1:0] len;
    dest_e                dest;
  } burst_t;

  typedef struct packed {
    logic [PTR_W-1:0] read_ptr;
    logic [PTR_W-1:0] write_ptr;
    logic [PTR_W-1:0] add_ptr;
    logic [COUNT_W-1:0] count;
    logic [COUNT_W-1:0] waiting;  // pushed, not yet added
    logic [COUNT_W-1:0] passed;  // device AWs passed on, not yet added
  } burst_state_t;

  if ((1 << PTR_W) != DEPTH) begin : g_depth_check
    $error("cv_voter_burst needs a power-of-two depth");
  end

  burst_state_t state_q;
  burst_state_t state_d;
  burst_t [DEPTH-1:0] entry_q;
  logic [DEPTH-1:0] entry_corrected;
  logic state_corrected;
  burst_t oldest;
  logic oldest_valid;
  logic add;
  logic push_ok;
  logic pop_ok;

  assign push_ok = push_i && (state_q.count != COUNT_W'(DEPTH));
  assign pop_ok = pop_i && (state_q.count != state_q.waiting);

  // ADD
  // With no burst waiting, this cycle's AW is added at once when it is an SRAM burst or when it
  // leaves the router in the same cycle, so an idle AW channel keeps its W grant timing.
  assign oldest_valid = (state_q.waiting != '0) || push_ok;
  assign oldest = (state_q.waiting != '0) ? entry_q[state_q.add_ptr] : '{
          len: push_len_i,
          dest: push_dest_i
      };
  assign add = oldest_valid && ((oldest.dest == DEST_SRAM) || (state_q.passed != '0) || passed_i);

  // POINTERS AND COUNTS
  always_comb begin
    state_d = state_q;
    if (push_ok) begin
      state_d.write_ptr = state_q.write_ptr + 1'b1;
    end
    if (pop_ok) begin
      state_d.read_ptr = state_q.read_ptr + 1'b1;
    end
    if (add) begin
      state_d.add_ptr = state_q.add_ptr + 1'b1;
    end
    state_d.count = state_q.count + COUNT_W'(push_ok) - COUNT_W'(pop_ok);
    state_d.waiting = state_q.waiting + COUNT_W'(push_ok) - COUNT_W'(add);
    state_d.passed = state_q.passed + COUNT_W'(passed_i) -
        COUNT_W'(add && (oldest.dest == DEST_DEVICE));
    if (clear_i) begin
      state_d = '0;
    end
  end

  cv_tmr_reg #(
      .WIDTH($bits(burst_state_t))
  ) u_state (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (state_d),
      .q_o        (state_q),
      .corrected_o(state_corrected)
  );

  // ENTRIES
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    cv_tmr_reg #(
        .WIDTH($bits(burst_t))
    ) u_entry (
        .clk        (clk),
        .rst_ni     (rst_ni),
        .en_i       (push_ok && (state_q.write_ptr == PTR_W'(entry))),
        .d_i        ({push_len_i, push_dest_i}),
        .q_o        (entry_q[entry]),
        .corrected_o(entry_corrected[entry])
    );
  end

  assign head_len_o = entry_q[state_q.read_ptr].len;
  assign head_dest_o = entry_q[state_q.read_ptr].dest;
  assign count_o = state_q.count;
  assign open_o = (state_q.count != state_q.waiting);
  assign add_o = add;
  assign add_len_o = oldest.len;
  assign corrected_o = state_corrected || (|entry_corrected);

endmodule
