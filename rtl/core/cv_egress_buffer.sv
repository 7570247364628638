// Two-entry response buffer with triplicated pointers.
module cv_egress_buffer #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_ni,
    input  logic             push_i,
    input  logic [WIDTH-1:0] push_data_i,
    input  logic             pop_i,
    output logic [WIDTH-1:0] head_o,
    input  logic             pop_next_i,
    output logic [WIDTH-1:0] next_o,
    output logic             next_valid_o,
    output logic             valid_o,
    output logic             full_o,
    output logic             corrected_o
);

  localparam int unsigned ENTRIES = 2;

  typedef struct packed {
    logic [1:0] count;
    logic       head;
  } buffer_state_t;

  buffer_state_t state_q;
  buffer_state_t state_d;
  logic [ENTRIES-1:0][WIDTH-1:0] entry_q;
  logic push_ok;
  logic pop_ok;
  logic pop_next_ok;
  logic write_index;

  assign valid_o = (state_q.count != 2'd0);
  assign full_o = (state_q.count == 2'(ENTRIES));
  assign push_ok = push_i && !full_o;
  assign pop_ok = pop_i && valid_o;
  assign pop_next_ok = pop_next_i && full_o && !pop_i;
  assign write_index = state_q.head ^ state_q.count[0];

  // POINTERS
  always_comb begin
    state_d = state_q;
    state_d.count = state_q.count + 2'(push_ok) - 2'(pop_ok) - 2'(pop_next_ok);
    if (pop_ok) begin
      state_d.head = !state_q.head;
    end
  end

  cv_tmr_reg #(
      .WIDTH($bits(buffer_state_t))
  ) u_state (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (state_d),
      .q_o        (state_q),
      .corrected_o(corrected_o)
  );

  // ENTRIES
  always_ff @(posedge clk) begin
    if (push_ok) begin
      entry_q[write_index] <= push_data_i;
    end
  end

  assign head_o = entry_q[state_q.head];
  assign next_o = entry_q[!state_q.head];
  assign next_valid_o = full_o;

endmodule
