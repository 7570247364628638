// Unit testbench of the reset controller's flag and port gate around pin edges and filter upsets.
module cv_reset_ctrl_tb;
  import cv_pkg::*;

  localparam int unsigned COPIES = 3;
  localparam int unsigned FILTER_W = $clog2(SUP_FILTER_CYCLES + 1);
  localparam int unsigned POR_BIT = 0;  // rst_ni in the synchronizer word
  localparam int unsigned REQUEST_BIT = 1;  // sup_reset_req_i in the synchronizer word
  localparam int unsigned QUIET_CYCLES = 16;
  localparam int unsigned WATCHDOG_CYCLES = 20_000;

  logic clk;
  logic rst_n;
  logic sup_reset_req;
  logic rst_por_n;
  logic rst_sys_n;
  logic rst_gate_n;
  logic supervisor_reset;
  logic tmr_corrected;
  int unsigned cycle;
  int unsigned passed;
  int unsigned failed;
  int unsigned errors;

  // UNIT UNDER TEST
  cv_reset_ctrl u_dut (
      .clk               (clk),
      .rst_ni            (rst_n),
      .sup_reset_req_i   (sup_reset_req),
      .rst_por_no        (rst_por_n),
      .rst_sys_no        (rst_sys_n),
      .rst_gate_no       (rst_gate_n),
      .supervisor_reset_o(supervisor_reset),
      .tmr_corrected_o   (tmr_corrected)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // MONITOR
  // Running counts of cycles, which each test reads as differences.
  int unsigned flag_cycles;
  int unsigned por_apart_cycles;
  int unsigned request_apart_cycles;
  int unsigned honored_apart_cycles;
  int unsigned sys_reset_cycles;
  int unsigned sup_reset_cycles;
  int unsigned gate_apart_cycles;
  int unsigned gate_apart_seen;

  initial begin
    cycle = 0;
    flag_cycles = 0;
    por_apart_cycles = 0;
    request_apart_cycles = 0;
    honored_apart_cycles = 0;
    sys_reset_cycles = 0;
    sup_reset_cycles = 0;
    gate_apart_cycles = 0;
    gate_apart_seen = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (tmr_corrected) flag_cycles <= flag_cycles + 1;
    if (u_dut.por_n != {COPIES{u_dut.por_n[0]}}) por_apart_cycles <= por_apart_cycles + 1;
    if (u_dut.request != {COPIES{u_dut.request[0]}}) begin
      request_apart_cycles <= request_apart_cycles + 1;
    end
    if (u_dut.honored != {COPIES{u_dut.honored[0]}}) begin
      honored_apart_cycles <= honored_apart_cycles + 1;
    end
    if (!rst_sys_n) sys_reset_cycles <= sys_reset_cycles + 1;
    if (supervisor_reset) sup_reset_cycles <= sup_reset_cycles + 1;
    if (rst_gate_n != rst_sys_n) gate_apart_cycles <= gate_apart_cycles + 1;
  end

  // CHECKS
  task automatic expect_equal(string what, int unsigned seen, int unsigned expected);
    if (seen !== expected) begin
      errors++;
      $display("ERROR cycle=%0d %s: expected %0d, seen %0d", cycle, what, expected, seen);
    end
  endtask

  task automatic expect_true(string what, logic condition);
    if (condition !== 1'b1) begin
      errors++;
      $display("ERROR cycle=%0d %s", cycle, what);
    end
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // The port gate is voted apart from the same copies, so no pin skew or upset may part it from
  // the system reset.
  task automatic finish_test(string name);
    expect_equal("cycles with rst_gate_no apart from rst_sys_no",
                 gate_apart_cycles - gate_apart_seen, 0);
    gate_apart_seen = gate_apart_cycles;
    if (errors == 0) begin
      passed++;
      $display("TEST %s seed=1 PASS", name);
    end else begin
      failed++;
      $display("TEST %s seed=1 FAIL %0d errors", name, errors);
    end
    errors = 0;
  endtask

  // PIN EDGES
  // A pin changes at a falling clock edge and every copy samples it at the next rising edge. The
  // copies in late then get the old value back in their first stage, as if that flop had resolved
  // late, so they see the edge one cycle after the others.
  task automatic pin_edge(int unsigned pin, logic value, logic [COPIES-1:0] late);
    if (pin == POR_BIT) rst_n = value;
    else sup_reset_req = value;
    @(negedge clk);
    if (late[0]) u_dut.g_copy[0].u_sync.stage_q[0][pin] = !value;
    if (late[1]) u_dut.g_copy[1].u_sync.stage_q[0][pin] = !value;
    if (late[2]) u_dut.g_copy[2].u_sync.stage_q[0][pin] = !value;
  endtask

  // One edge of a pin, after which the copies must have been apart for one cycle and the flag
  // must have stayed low.
  task automatic skewed_edge(string what, int unsigned pin, logic value, logic [COPIES-1:0] late);
    int unsigned flags;
    int unsigned apart;
    flags = flag_cycles;
    apart = (pin == POR_BIT) ? por_apart_cycles : request_apart_cycles;
    pin_edge(pin, value, late);
    idle(QUIET_CYCLES);
    expect_equal({what, ", cycles with the copies apart"},
                 ((pin == POR_BIT) ? por_apart_cycles : request_apart_cycles) - apart, 1);
    expect_equal({what, ", cycles with tmr_corrected_o high"}, flag_cycles - flags, 0);
  endtask

  // Both pins fall and rise with the copies in late one cycle behind.
  task automatic test_pin_skew(logic [COPIES-1:0] late);
    int unsigned honored_apart;
    honored_apart = honored_apart_cycles;

    // Power-on reset
    skewed_edge("rst_ni fall", POR_BIT, 1'b0, late);
    expect_true("rst_por_no low while rst_ni is low", !rst_por_n);
    skewed_edge("rst_ni release", POR_BIT, 1'b1, late);
    expect_true("rst_por_no high after rst_ni", rst_por_n);

    // Supervisor request
    skewed_edge("sup_reset_req_i rise", REQUEST_BIT, 1'b1, late);
    expect_true("supervisor reset honored", supervisor_reset && !rst_sys_n);
    skewed_edge("sup_reset_req_i fall", REQUEST_BIT, 1'b0, late);
    expect_true("supervisor reset ended", !supervisor_reset && rst_sys_n);

    // The filter copies honor and drop the request one cycle apart.
    expect_equal("cycles with the filter copies apart", honored_apart_cycles - honored_apart, 2);
    finish_test($sformatf("pin_skew_%b", late));
  endtask

  // FILTER UPSETS
  // One filter copy is set to its honoring count while the request is low. No reset may follow,
  // and the flag must rise.
  task automatic test_filter_set(int unsigned copy);
    int unsigned flags;
    int unsigned sys_resets;
    flags = flag_cycles;
    sys_resets = sys_reset_cycles;
    u_dut.filter_q[copy] = FILTER_W'(SUP_FILTER_CYCLES);
    idle(QUIET_CYCLES);
    expect_true("tmr_corrected_o high after the upset", flag_cycles != flags);
    expect_equal("cycles with rst_sys_no low", sys_reset_cycles - sys_resets, 0);
    finish_test($sformatf("filter_set_%0d", copy));
  endtask

  // One filter copy loses its count while a request is honored. The request rose with the copy
  // one cycle late, so the flag must also come back after that edge has settled.
  task automatic test_filter_clear(int unsigned copy);
    int unsigned flags;
    int unsigned sup_resets;
    pin_edge(REQUEST_BIT, 1'b1, COPIES'(1 << copy));
    idle(QUIET_CYCLES);
    flags = flag_cycles;
    sup_resets = sup_reset_cycles;
    expect_true("supervisor reset honored", supervisor_reset);
    u_dut.filter_q[copy] = '0;
    idle(QUIET_CYCLES);
    expect_true("tmr_corrected_o high after the upset", flag_cycles != flags);
    expect_equal("cycles of supervisor reset kept", sup_reset_cycles - sup_resets, QUIET_CYCLES);
    pin_edge(REQUEST_BIT, 1'b0, '0);
    idle(QUIET_CYCLES);
    finish_test($sformatf("filter_clear_%0d", copy));
  endtask

  // TEST LIST
  initial begin
    passed = 0;
    failed = 0;
    errors = 0;
    rst_n = 1'b0;
    sup_reset_req = 1'b0;
    idle(8);
    rst_n = 1'b1;
    idle(QUIET_CYCLES);
    for (int unsigned late = 1; late < (1 << COPIES) - 1; late++) begin
      test_pin_skew(COPIES'(late));
    end
    for (int unsigned copy = 0; copy < COPIES; copy++) begin
      test_filter_set(copy);
      test_filter_clear(copy);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end

  // CYCLE WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("ERROR: watchdog expired");
    $display("0 passed, 1 failed");
    $fatal(1, "FAIL");
  end

endmodule
