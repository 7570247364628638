// Patrol scrubber: one row per bank on every due time of SCRUB_INTERVAL.
module cv_scrubber
  import cv_pkg::*;
  import cv_row_pkg::*;
#(
    parameter  int unsigned ROWS  = 2048,
    localparam int unsigned ROW_W = $clog2(ROWS)
) (
    input  logic                             clk,
    input  logic                             rst_ni,
    input  logic                             enable_i,
    input  logic      [SCRUB_INTERVAL_W-1:0] interval_i,
    output logic                             req_valid_o,
    output row_addr_t                        req_row_addr_o,
    output logic                             req_overdue_o,
    input  logic                             req_take_i,
    output logic                             due_o,
    output logic                             tmr_corrected_o
);

  localparam int unsigned PENDING_W = 2;
  localparam logic [PENDING_W-1:0] PENDING_MAX = '1;
  localparam logic [PENDING_W-1:0] OVERDUE = 2'd2;

  typedef struct packed {
    logic [SCRUB_INTERVAL_W-1:0]          timer;
    logic [SRAM_BANKS-1:0][PENDING_W-1:0] pending;
    logic [SRAM_BANKS-1:0][ROW_W-1:0]     row_ptr;
  } patrol_t;

  patrol_t patrol_q;
  patrol_t patrol_d;
  logic [SCRUB_INTERVAL_W-1:0] interval;
  logic due;
  logic [SRAM_BANKS-1:0] waiting;
  logic [SRAM_BANKS-1:0] late;
  logic [SRAM_BANK_W-1:0] pick;
  logic found;

  // DUE TIMES
  // The timer runs whether or not a bank was served, so due times stay on the interval grid.
  assign interval = (interval_i < SCRUB_INTERVAL_W'(SCRUB_INTERVAL_MIN)) ?
      SCRUB_INTERVAL_W'(SCRUB_INTERVAL_MIN) : interval_i;
  assign due = enable_i && (patrol_q.timer >= interval - 1'b1);

  // BANK PICK
  always_comb begin
    for (int unsigned bank = 0; bank < SRAM_BANKS; bank++) begin
      waiting[bank] = (patrol_q.pending[bank] != '0);
      late[bank] = (patrol_q.pending[bank] >= OVERDUE);
    end
    pick  = '0;
    found = 1'b0;
    for (int bank = SRAM_BANKS - 1; bank >= 0; bank--) begin
      if (waiting[bank] && (late[bank] || (late == '0))) begin
        pick  = SRAM_BANK_W'(bank);
        found = 1'b1;
      end
    end
  end

  assign req_valid_o = enable_i && found;
  assign req_row_addr_o = {ROW_FIELD_W'(patrol_q.row_ptr[pick]), pick};
  assign req_overdue_o = late[pick];
  assign due_o = due;

  // STATE
  always_comb begin
    patrol_d = patrol_q;
    if (!enable_i) begin
      patrol_d.timer = '0;
    end else if (due) begin
      patrol_d.timer = '0;
    end else begin
      patrol_d.timer = patrol_q.timer + 1'b1;
    end
    for (int unsigned bank = 0; bank < SRAM_BANKS; bank++) begin
      if (req_take_i && req_valid_o && (pick == SRAM_BANK_W'(bank))) begin
        patrol_d.pending[bank] = patrol_d.pending[bank] - 1'b1;
        patrol_d.row_ptr[bank] = patrol_q.row_ptr[bank] + 1'b1;
      end
      if (due && (patrol_d.pending[bank] != PENDING_MAX)) begin
        patrol_d.pending[bank] = patrol_d.pending[bank] + 1'b1;
      end
    end
  end

  cv_tmr_reg #(
      .WIDTH($bits(patrol_t))
  ) u_patrol (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (patrol_d),
      .q_o        (patrol_q),
      .corrected_o(tmr_corrected_o)
  );

endmodule
