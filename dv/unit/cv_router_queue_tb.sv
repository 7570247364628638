// Unit testbench of the router device queue and its pass stage against a reference queue.
module cv_router_queue_tb;
  import cv_pkg::*;

  localparam int unsigned WIDTH = 16;
  localparam int unsigned DEPTH = DEVICE_QUEUE_DEPTH;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned CYCLES = 40000;
  localparam int unsigned PHASE_CYCLES = 400;

  typedef enum int unsigned {
    PHASE_FLOW,    // egress mostly ready
    PHASE_STALL,   // egress frozen, so the queue fills and a beat waits at full
    PHASE_BURSTY,
    PHASES
  } phase_e;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [LANES-1:0][WIDTH-1:0] in_copy;
  logic out_valid;
  logic out_ready;
  logic [LANES-1:0][WIDTH-1:0] out_copy;
  logic queue_empty;
  logic out_take;
  logic [LANES-1:0][WIDTH-1:0] queue_head;
  logic [COUNT_W-1:0] count;
  logic corrected;

  logic [WIDTH-1:0] model[$];
  logic [WIDTH-1:0] next_value;
  logic [31:0] random_state;
  phase_e phase;
  int unsigned errors;
  int unsigned taken;
  int unsigned passed_through;
  int unsigned held_at_full;
  logic copy_flipped;  // a copy of the queue state was flipped in the last few cycles
  int unsigned corrected_cycles;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // The router offers a device beat to both, as here
  cv_router_queue #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk        (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_copy_i  (in_copy),
      .out_ready_i(out_ready),
      .out_take_o (out_take),
      .empty_o    (queue_empty),
      .head_copy_o(queue_head),
      .count_o    (count),
      .corrected_o(corrected)
  );

  cv_router_pass #(
      .WIDTH(WIDTH)
  ) u_pass (
      .in_valid_i   (in_valid),
      .in_copy_i    (in_copy),
      .queue_empty_i(queue_empty),
      .queue_head_i (queue_head),
      .out_valid_o  (out_valid),
      .out_copy_o   (out_copy)
  );

  // STIMULUS
  // Copy k carries the value plus k, so a copy mix-up shows. A beat stays offered until it is
  // taken, as the voter keeps a refused beat.
  function automatic logic [31:0] step(input logic [31:0] state);
    return state ^ (state << 13) ^ (state >> 17) ^ (state << 5);
  endfunction

  function automatic logic [LANES-1:0][WIDTH-1:0] copies(input logic [WIDTH-1:0] value);
    for (int unsigned copy = 0; copy < LANES; copy++) begin
      copies[copy] = value + WIDTH'(copy);
    end
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      random_state <= 32'h1234_5679;
      in_valid <= 1'b0;
      next_value <= '0;
    end else begin
      random_state <= step(random_state);
      if (!in_valid || in_ready) begin
        in_valid <= random_state[2:0] != '0;
        if (in_valid) begin
          next_value <= next_value + 1'b1;
        end
      end
    end
  end

  assign in_copy = copies(next_value);

  always_comb begin
    unique case (phase)
      PHASE_FLOW: out_ready = random_state[7:4] != '0;
      PHASE_STALL: out_ready = 1'b0;
      default: out_ready = random_state[8];
    endcase
  end

  // REFERENCE QUEUE
  always_ff @(posedge clk) begin
    int unsigned queued;
    queued = model.size();
    if (!rst_n) begin
      errors <= 0;
      taken <= 0;
      passed_through <= 0;
      held_at_full <= 0;
      corrected_cycles <= 0;
    end else begin
      if (corrected) begin
        corrected_cycles <= corrected_cycles + 1;
        if (!copy_flipped) begin
          $display("ERROR: correction flag high with no copy upset");
          errors <= errors + 1;
        end
      end
      if (in_ready != (queued < DEPTH)) begin
        $display("ERROR: in_ready %0b with %0d queued", in_ready, queued);
        errors <= errors + 1;
      end
      if (out_valid != (queued != 0 || in_valid)) begin
        $display("ERROR: out_valid %0b with %0d queued", out_valid, queued);
        errors <= errors + 1;
      end
      if (out_take != (out_valid && out_ready)) begin
        $display("ERROR: take flag %0b with valid %0b and ready %0b", out_take, out_valid,
                 out_ready);
        errors <= errors + 1;
      end
      if (32'(count) != queued) begin
        $display("ERROR: count %0d with %0d queued", count, queued);
        errors <= errors + 1;
      end
      if (in_valid && !in_ready) begin
        held_at_full <= held_at_full + 1;
      end
      if (out_valid && out_ready) begin
        if (queued == 0) begin
          passed_through <= passed_through + 1;
          if (out_copy != in_copy) begin
            $display("ERROR: passed beat %h, offered %h", out_copy, in_copy);
            errors <= errors + 1;
          end
        end else begin
          if (out_copy != copies(model[0])) begin
            $display("ERROR: head %h, expected %h", out_copy, copies(model[0]));
            errors <= errors + 1;
          end
          void'(model.pop_front());
        end
      end
      if (in_valid && in_ready) begin
        taken <= taken + 1;
        if (!(out_valid && out_ready && queued == 0)) begin
          model.push_back(next_value);
        end
      end
    end
  end

  // SEQUENCE
  initial begin
    rst_n = 1'b0;
    copy_flipped = 1'b0;
    phase = PHASE_FLOW;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % PHASE_CYCLES == 0) begin
        phase = phase_e'((cycle / PHASE_CYCLES) % PHASES);
      end

      // One copy of the queue state is flipped once, late in the run, and the queue goes on
      if (cycle == CYCLES - PHASE_CYCLES) begin
        copy_flipped = 1'b1;
        u_queue.u_state.g_copy[1].u_copy.copy_q[0] = !u_queue.u_state.g_copy[1].u_copy.copy_q[0];
      end
      if (cycle == CYCLES - PHASE_CYCLES + 4) copy_flipped = 1'b0;
      @(negedge clk);
    end
    $display("queue: %0d taken, %0d passed straight, %0d cycles held at full, %0d corrected",
             taken, passed_through, held_at_full, corrected_cycles);
    if (passed_through == 0 || held_at_full == 0 || taken == passed_through) begin
      $display("ERROR: a case was never reached");
      $display("0 passed, 1 failed");
    end else if (corrected_cycles == 0) begin
      $display("ERROR: no correction flag after the copy upset");
      $display("0 passed, 1 failed");
    end else begin
      $display("%0d passed, %0d failed", (errors == 0) ? 1 : 0, (errors == 0) ? 0 : 1);
    end
    $finish;
  end

endmodule
