// Order of the lane reset and the flush inside a checkpoint or resync sequence
module cv_step_order_check
  import cv_pkg::*;
(
    input logic clk,
    input logic rst_ni,
    input logic [LANES-1:0] lane_halt_o,
    input logic [LANES-1:0] lane_reset_o,
    input logic [LANES-1:0] lane_state_req_valid_o,
    input logic [LANES-1:0][1:0] lane_state_req_op_o,
    input logic [LANES-1:0] lane_state_rsp_valid_i,
    input logic [LANES-1:0] port_upset_i,
    input logic sup_reset_req_i,
    input logic [LANES-1:0] run_mask_i,  // lanes the reference model keeps running
    input logic [LANES-1:0] late_reset_ok_i,  // the ladder asked for their reset in the sequence
    output logic [31:0] errors_o,
    output logic [31:0] checks_o
);

  // Every lane-relative cycle lies at most MAX_OFFSET cycles after its common cycle
  localparam longint MAX_OFFSET = 3;
  localparam longint ANSWER_LIMIT = 256;
  localparam longint FLUSH_LIMIT = longint'(FLUSH_TIMEOUT);
  // A supervisor request is honored after its synchronizer and filter, and the entry to the reset
  // reaches the lane ports up to MAX_OFFSET cycles later still.
  localparam int SUP_WINDOW = 16;

  typedef struct packed {
    logic [1:0] op;
    longint issued;
  } pending_t;

  longint cycle;
  logic [LANES-1:0] halt_last;
  logic [LANES-1:0] reset_last;
  longint rise_cycle[LANES];

  // SEQUENCE STATE
  logic open;
  logic flush_seen;  // a FLUSH was issued in this sequence
  longint flush_cycle;  // the first one
  logic [LANES-1:0] reset_seen;  // in reset at the open, or reset since
  logic [LANES-1:0] late;  // in reset at or after the first FLUSH
  logic [LANES-1:0] missed;  // a state-port request went unanswered past its limit
  logic [LANES-1:0] step_reset;  // reset alone inside the sequence, so a reset of step 2
  logic rolled;  // the reset step of a rollback or the entry to a reset came in the sequence
  int sup_recent;  // cycles left in which a lane reset rise may be the entry to a reset
  pending_t pending[LANES][$];

  int unsigned errors;
  int unsigned checks;

  assign errors_o = errors;
  assign checks_o = checks;

  initial begin
    cycle = 0;
    errors = 0;
    checks = 0;
    open = 1'b0;
    sup_recent = 0;
    for (int lane = 0; lane < LANES; lane++) rise_cycle[lane] = -1;
  end

  function automatic void expect_true(input string what, input logic condition);
    checks++;
    if (!condition) begin
      errors++;
      $display("CHECK %s cycle=%0d failed", what, cycle);
    end
  endfunction

  function automatic void start_sequence(input logic [LANES-1:0] in_reset);
    open = 1'b1;
    flush_seen = 1'b0;
    reset_seen = in_reset;
    late = '0;
    missed = '0;
    step_reset = '0;
    rolled = 1'b0;
  endfunction

  // The monitor uses blocking assignments, so every event of a cycle sees the ones before it
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    logic [LANES-1:0] halt;
    logic [LANES-1:0] reset;
    logic [LANES-1:0] rise;
    logic group;
    cycle = cycle + 1;

    // An upset in a lane's outbound delay shows edges the block never made, so the lane's last
    // values are held while it passes.
    halt = (lane_halt_o & ~port_upset_i) | (halt_last & port_upset_i);
    reset = (lane_reset_o & ~port_upset_i) | (reset_last & port_upset_i);

    if (!rst_ni) begin
      start_sequence('0);
      for (int lane = 0; lane < LANES; lane++) begin
        pending[lane].delete();
        rise_cycle[lane] = -1;
      end
    end else begin
      // SEQUENCE OPEN AND CLOSE
      if (!open && (halt & ~halt_last & ~reset) != '0) start_sequence(reset_last);
      // A lane that misses a load WRITE after the reset step of a rollback stays in reset.
      if (open && (halt_last & ~halt & ~reset) != '0) begin
        for (int lane = 0; lane < LANES; lane++)
          if (step_reset[lane] && run_mask_i[lane] && !(rolled && missed[lane]))
            expect_true($sformatf("lane %0d reset of step 2 (rise at %0d) ends before the restart",
                                  lane, rise_cycle[lane]), !reset[lane]);
        open = 1'b0;
        flush_seen = 1'b0;
      end

      // MISSED STEPS
      // The block times an answer after re-aligning it, which can add up to MAX_OFFSET cycles,
      // so a lane is taken as late that much before its limit.
      for (int lane = 0; lane < LANES; lane++) begin
        if (pending[lane].size() != 0) begin
          longint limit;
          limit = (pending[lane][0].op == STATE_FLUSH) ? FLUSH_LIMIT : ANSWER_LIMIT;
          if (cycle - pending[lane][0].issued >= limit - MAX_OFFSET) missed[lane] = 1'b1;
        end
      end

      // LANE RESET RISES
      // Rises of two or more lanes within MAX_OFFSET cycles are the reset step of a rollback or
      // the entry to either reset. Neither has a flush after it, except the boot checkpoint,
      // which starts afresh. Lanes already in reset show no rise at the entry, so any rise close
      // to a supervisor request is taken as the entry too.
      if (sup_reset_req_i) sup_recent = SUP_WINDOW;
      else if (sup_recent != 0) sup_recent--;
      rise = reset & ~reset_last;
      group = ($countones(rise) > 1) || (rise != '0 && sup_recent != 0);
      for (int lane = 0; lane < LANES; lane++) begin
        if (!rise[lane]) continue;
        for (int other = 0; other < LANES; other++)
          if (other != lane && rise_cycle[other] >= 0 && cycle - rise_cycle[other] <= MAX_OFFSET)
            group = 1'b1;
        rise_cycle[lane] = cycle;
      end
      if (group) begin
        start_sequence('0);
        rolled = 1'b1;
        for (int lane = 0; lane < LANES; lane++) pending[lane].delete();
      end else begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (!rise[lane]) continue;
          pending[lane].delete();
          if (open) begin
            reset_seen[lane] = 1'b1;
            step_reset[lane] = 1'b1;
          end

          // A rollback has no step 2, so a lane reset alone after its reset step holds a lane
          // that did not come back from that reset
          if (open && rolled) missed[lane] = 1'b1;
        end
      end
      if (flush_seen) late = late | reset;

      // LANE RESET FALLS
      // A lane reset of step 2 ends before the flush starts. Only a lane that missed the flush or
      // state step is reset after it. A lane retired in the sequence stays in reset. A reset that
      // the restart leaves high and that falls later is still checked.
      for (int lane = 0; lane < LANES; lane++) begin
        if (!reset[lane] && reset_last[lane] && !group) begin
          expect_true($sformatf("lane %0d reset (last rise at %0d) ends before the first FLUSH at %0d",
                                lane, rise_cycle[lane], flush_cycle),
                      !late[lane] || missed[lane] || late_reset_ok_i[lane]);
          late[lane] = 1'b0;
        end
      end

      // STATE PORT
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_state_req_valid_o[lane]) begin
          if (lane_state_req_op_o[lane] == STATE_FLUSH && !port_upset_i[lane]) begin
            if (open && !flush_seen) begin
              flush_seen = 1'b1;
              flush_cycle = cycle;
              late = late | reset;
            end
            expect_true($sformatf("FLUSH to lane %0d, which is in reset or was reset in the sequence",
                                  lane), !reset_seen[lane] && !reset[lane]);
          end
          pending[lane].push_back('{op: lane_state_req_op_o[lane], issued: cycle});
        end
        if (lane_state_rsp_valid_i[lane] && pending[lane].size() != 0) void'(pending[lane].pop_front());
      end
    end
    halt_last = halt;
    reset_last = reset;
  end
  /* verilator lint_on BLKSEQ */

endmodule
