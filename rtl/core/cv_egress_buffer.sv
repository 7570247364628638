// Two-entry response buffer with triplicated pointers and triplicated low entry bits.
module cv_egress_buffer #(
    parameter int unsigned WIDTH    = 8,
    parameter int unsigned TRIPLE_W = WIDTH  // low entry bits held in three voted copies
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
  localparam int unsigned PLAIN_W = WIDTH - TRIPLE_W;

  if (TRIPLE_W == 0 || TRIPLE_W > WIDTH) begin : g_bad_triple
    $error("cv_egress_buffer: TRIPLE_W must lie between 1 and WIDTH");
  end

  typedef struct packed {
    logic [1:0] count;
    logic       head;
  } buffer_state_t;

  buffer_state_t state_q;
  buffer_state_t state_d;
  logic [ENTRIES-1:0][WIDTH-1:0] entry_q;
  logic [ENTRIES-1:0] entry_corrected;
  logic state_corrected;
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
      .corrected_o(state_corrected)
  );

  // ENTRIES
  // The triplicated bits steer a response to its lanes, so an upset there would reach every
  // lane alike. The plain bits are data that carries its own check bits.
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    logic load;

    assign load = push_ok && (write_index == 1'(entry));

    cv_tmr_reg #(
        .WIDTH(TRIPLE_W)
    ) u_triple (
        .clk        (clk),
        .rst_ni     (rst_ni),
        .en_i       (load),
        .d_i        (push_data_i[TRIPLE_W-1:0]),
        .q_o        (entry_q[entry][TRIPLE_W-1:0]),
        .corrected_o(entry_corrected[entry])
    );

    if (PLAIN_W > 0) begin : g_plain
      logic [PLAIN_W-1:0] plain_q;

      always_ff @(posedge clk) begin
        if (load) begin
          plain_q <= push_data_i[WIDTH-1:TRIPLE_W];
        end
      end

      assign entry_q[entry][WIDTH-1:TRIPLE_W] = plain_q;
    end
  end

  assign head_o = entry_q[state_q.head];
  assign next_o = entry_q[!state_q.head];
  assign next_valid_o = full_o;
  assign corrected_o = state_corrected || (entry_corrected != '0);

endmodule
