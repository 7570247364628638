// Record queue that takes several encoded records in a cycle and gives one.
module cv_evlog_queue
  import cv_pkg::*;
#(
    parameter  int unsigned DEPTH   = EVENT_QUEUE_DEPTH,
    parameter  int unsigned PUSHES  = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                    clk,
    input  logic                    rst_ni,
    input  logic      [ PUSHES-1:0] push_i,
    input  ecc_word_t [ PUSHES-1:0] push_word_i,
    input  logic                    pop_i,
    output ecc_word_t               head_o,
    output logic                    empty_o,
    output logic      [COUNT_W-1:0] free_o,
    output logic                    tmr_corrected_o
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  if ((DEPTH & (DEPTH - 1)) != 0 || DEPTH < PUSHES) begin : g_bad_depth
    $error("cv_evlog_queue: DEPTH must be a power of two and at least PUSHES");
  end

  typedef struct packed {
    logic [PTR_W-1:0]   read_ptr;
    logic [PTR_W-1:0]   write_ptr;
    logic [COUNT_W-1:0] count;
  } pointers_t;

  pointers_t pointers_q;
  pointers_t pointers_d;
  ecc_word_t [DEPTH-1:0] slot_q;
  logic [COUNT_W-1:0] pushed;
  logic pop_ok;

  // Pushes are packed from index 0, so push k lands k entries past the write pointer. The
  // producer never pushes more than the free entries at the start of the cycle.
  always_comb begin
    pushed = '0;
    for (int unsigned push = 0; push < PUSHES; push++) begin
      pushed = pushed + COUNT_W'(push_i[push]);
    end
  end

  assign pop_ok = pop_i && (pointers_q.count != '0);

  // POINTERS
  always_comb begin
    pointers_d = pointers_q;
    pointers_d.write_ptr = pointers_q.write_ptr + PTR_W'(pushed);
    pointers_d.read_ptr = pointers_q.read_ptr + PTR_W'(pop_ok);
    pointers_d.count = pointers_q.count + pushed - COUNT_W'(pop_ok);
  end

  cv_tmr_reg #(
      .WIDTH($bits(pointers_t))
  ) u_pointers (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (pointers_d),
      .q_o        (pointers_q),
      .corrected_o(tmr_corrected_o)
  );

  // STORAGE
  // Entries keep the record's own check bits, so an upset entry reaches the ring as a
  // correctable error.
  always_ff @(posedge clk) begin
    for (int unsigned push = 0; push < PUSHES; push++) begin
      if (push_i[push]) begin
        slot_q[pointers_q.write_ptr+PTR_W'(push)] <= push_word_i[push];
      end
    end
  end

  assign head_o  = slot_q[pointers_q.read_ptr];
  assign empty_o = (pointers_q.count == '0);
  assign free_o  = COUNT_W'(DEPTH) - pointers_q.count;

endmodule
