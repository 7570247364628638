// Unit testbench of the register file: new registers, refusals and the error-injection registers.
module cv_regfile_tb;
  import cv_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned SRAM_BYTES = 1 << 20;
  localparam int unsigned FIX_UNITS = 13;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;

  // Restated from the specification, not taken from the design.
  localparam logic [31:0] KEY = 32'h1C0D_E5A5;
  localparam int unsigned REGFILE_UNIT = 13;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int unsigned passed;
  int unsigned failed;
  int unsigned errors;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic pready;
  logic [APB_DATA_W-1:0] prdata;
  logic pslverr;

  // UNIT UNDER TEST
  cv_cfg_if cfg ();
  cv_lanetime_if lanetime ();
  cv_status_if status ();
  cv_event_if #(.SLOTS(LANES)) voter_events ();
  cv_event_if #(.SLOTS(2)) sram_events ();
  cv_event_if #(.SLOTS(1)) egress_events ();
  cv_event_if #(.SLOTS(1)) merge_events ();
  cv_event_if #(.SLOTS(LANES)) replicator_events ();
  cv_event_if #(.SLOTS(LANES)) sequencer_events ();
  cv_event_if #(.SLOTS(1)) undo_events ();
  cv_event_if #(.SLOTS(1)) hold_events ();
  cv_event_if #(.SLOTS(LANES)) watchdog_events ();
  cv_event_if #(.SLOTS(2)) regfile_events ();
  cv_event_if #(.SLOTS(EVENT_SLOTS)) ranked_events ();
  cv_inject_if inject ();
  cv_ring_read_if ring_read ();
  logic [FIX_UNITS-1:0] tmr_corrected;
  logic irq_error;

  cv_regfile #(
      .FIX_UNITS (FIX_UNITS),
      .SRAM_BYTES(SRAM_BYTES)
  ) u_dut (
      .clk              (clk),
      .rst_por_ni       (rst_n),
      .rst_ni           (rst_n),
      .rst_gate_ni      (rst_n),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pprot_i          (3'b000),
      .pready_o         (pready),
      .prdata_o         (prdata),
      .pslverr_o        (pslverr),
      .cfg              (cfg),
      .lanetime         (lanetime),
      .status           (status),
      .ranked_events    (ranked_events),
      .events           (regfile_events),
      .inject           (inject),
      .ring_read        (ring_read),
      .tmr_corrected_i  (tmr_corrected),
      .irq_error_o      (irq_error)
  );

  // The register file counts its own events after the gather, as in the block.
  cv_event_slots u_event_slots (
      .voter_events     (voter_events),
      .sram_events      (sram_events),
      .egress_events    (egress_events),
      .merge_events     (merge_events),
      .replicator_events(replicator_events),
      .sequencer_events (sequencer_events),
      .undo_events      (undo_events),
      .hold_events      (hold_events),
      .watchdog_events  (watchdog_events),
      .regfile_events   (regfile_events),
      .ranked_events    (ranked_events)
  );

  // IDLE SOURCES
  // The watchdog and the event log are driven here as the shells of this build drive them,
  // except where a test drives a field itself.
  assign voter_events.valid = '0;
  assign voter_events.event_rec = '0;
  assign sram_events.valid = '0;
  assign sram_events.event_rec = '0;
  assign egress_events.valid = '0;
  assign egress_events.event_rec = '0;
  assign merge_events.valid = '0;
  assign merge_events.event_rec = '0;
  assign replicator_events.valid = '0;
  assign replicator_events.event_rec = '0;
  assign sequencer_events.valid = '0;
  assign sequencer_events.event_rec = '0;
  assign undo_events.valid = '0;
  assign undo_events.event_rec = '0;
  assign hold_events.valid = '0;
  assign hold_events.event_rec = '0;

  assign lanetime.offset = '0;
  assign lanetime.skew = '0;
  logic [LANES-1:0] vote_mask;

  assign lanetime.vote_mask = vote_mask;
  assign lanetime.running = 1'b1;
  assign lanetime.grant_enable = 1'b1;
  assign lanetime.dmr = 1'b0;
  assign lanetime.draining = 1'b0;
  assign lanetime.restart = 1'b0;

  assign status.hold = 1'b0;
  assign status.sram_ready = 1'b1;
  assign status.supervisor_reset = 1'b0;
  assign status.seq_phase = PHASE_RUN;
  assign status.recovering = 1'b0;
  assign status.ckpt_slot = 1'b0;
  assign status.epoch_unrecoverable = 1'b0;
  assign status.epoch_output_committed = 1'b0;
  assign status.log_count = '0;
  assign status.held_writes = '0;
  assign status.last_recovery_cycles = '0;
  assign status.wdt_rung = '0;
  assign status.wdt_episode = '0;
  assign status.ring_head = '0;
  assign status.ring_wraps = '0;
  assign status.ring_drops = '0;

  // Driven by the tests
  logic full_reset_req;
  logic [TIMESTAMP_W-1:0] timestamp;
  logic [LANES-1:0] beat_fired;
  logic sram_fired;
  logic undo_fired;
  logic [LANES-1:0] watchdog_valid;
  event_t [LANES-1:0] watchdog_rec;

  assign status.full_reset_req = full_reset_req;
  assign status.timestamp = timestamp;
  assign watchdog_events.valid = watchdog_valid;
  assign watchdog_events.event_rec = watchdog_rec;
  for (genvar lane = 0; lane < LANES; lane++) begin : g_fired
    assign inject.beat_fired[lane] = beat_fired[lane];
  end
  assign inject.sram_fired = sram_fired;
  assign inject.undo_fired = undo_fired;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // EVENT MONITOR
  event_t injection_seen[$];
  event_t corrected_seen[$];

  always @(posedge clk) begin
    if (rst_n && regfile_events.valid[0]) corrected_seen.push_back(regfile_events.event_rec[0]);
    if (rst_n && regfile_events.valid[1]) injection_seen.push_back(regfile_events.event_rec[1]);
  end

  // CHECKS
  task automatic expect_equal(string what, longint unsigned seen, longint unsigned expected);
    if (seen !== expected) begin
      errors++;
      $display("ERROR cycle=%0d %s: expected 0x%0h, seen 0x%0h", cycle, what, expected, seen);
    end
  endtask

  // APB MASTER
  task automatic apb(input logic write, input logic [APB_ADDR_W-1:0] addr,
                     input logic [APB_DATA_W-1:0] data, input logic [3:0] strobes,
                     output logic [APB_DATA_W-1:0] rdata, output logic error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strobes : 4'b0000;
    @(negedge clk);
    penable = 1'b1;
    #0.5;
    expect_equal($sformatf("PREADY in the access phase of %03h", addr), pready, 1);
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic reg_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                           input logic error_expected = 1'b0);
    logic [APB_DATA_W-1:0] unused;
    logic error;
    apb(1'b1, addr, data, 4'hf, unused, error);
    expect_equal($sformatf("PSLVERR on write of %03h", addr), error, error_expected);
  endtask

  task automatic reg_expect(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] value,
                            input logic error_expected = 1'b0);
    logic [APB_DATA_W-1:0] data;
    logic error;
    apb(1'b0, addr, '0, 4'h0, data, error);
    expect_equal($sformatf("PSLVERR on read of %03h", addr), error, error_expected);
    expect_equal($sformatf("read of %03h", addr), data, value);
  endtask

  task automatic start_test();
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    full_reset_req = 1'b0;
    vote_mask = '1;
    timestamp = '0;
    beat_fired = '0;
    sram_fired = 1'b0;
    undo_fired = 1'b0;
    watchdog_valid = '0;
    watchdog_rec = '0;
    tmr_corrected = '0;
    ring_read.busy = 1'b0;
    ring_read.rsp_valid = 1'b0;
    ring_read.rsp_record = '0;
    ring_read.rsp_error = 1'b0;
    errors = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    injection_seen.delete();
    corrected_seen.delete();
  endtask

  task automatic finish_test(string name);
    repeat (8) @(negedge clk);
    if (errors == 0) begin
      passed++;
      $display("TEST %s seed=1 PASS", name);
    end else begin
      failed++;
      $display("TEST %s seed=1 FAIL %0d errors", name, errors);
    end
  endtask

  function automatic logic [31:0] ctrl_word(int unsigned kind, int unsigned lane,
                                            int unsigned channel, int unsigned word);
    return 32'(kind) | (32'(lane) << 4) | (32'(channel) << 8) | (32'(word) << 12);
  endfunction

  // TESTS
  task automatic test_map();
    start_test();
    reg_expect(REG_WDT_TIMEOUT, 32'd65536);
    reg_expect(REG_RECOVERY_WINDOW, 32'd1048576);
    reg_expect(REG_LANE_RESET_LEN, 32'd16);
    reg_expect(REG_WDT_STATUS, 0);
    reg_expect(REG_RING_BASE, 32'(SRAM_BYTES - 8192));
    reg_expect(REG_INJECT_KEY, 0);
    reg_expect(REG_INJECT_CTRL, 0);
    reg_expect(REG_CNT_INJECTION, 0);
    expect_equal("cfg.wdt_timeout", cfg.wdt_timeout, 65536);
    expect_equal("cfg.recovery_window", cfg.recovery_window, 1048576);
    expect_equal("cfg.lane_reset_len", cfg.lane_reset_len, 16);

    // Write and read back, with the lane-reset floor
    reg_write(REG_WDT_TIMEOUT, 32'd0);
    reg_expect(REG_WDT_TIMEOUT, 32'd0);
    reg_write(REG_RECOVERY_WINDOW, 32'h1234_5678);
    reg_expect(REG_RECOVERY_WINDOW, 32'h1234_5678);
    expect_equal("cfg.recovery_window written", cfg.recovery_window, 32'h1234_5678);
    reg_write(REG_LANE_RESET_LEN, 32'd2);
    reg_expect(REG_LANE_RESET_LEN, 32'd4);
    expect_equal("cfg.lane_reset_len floor", cfg.lane_reset_len, 4);
    reg_write(REG_LANE_RESET_LEN, 32'd200);
    reg_expect(REG_LANE_RESET_LEN, 32'd200);

    // Read-only and unmapped offsets
    reg_write(REG_ID, 32'hFFFF_FFFF, 1'b1);
    reg_expect(REG_ID, ID_VALUE);
    reg_write(REG_RING_BASE, 32'h0, 1'b1);
    reg_write(REG_WDT_STATUS, 32'h0, 1'b1);
    reg_write(REG_RING_DATA2, 32'h0, 1'b1);
    reg_write(REG_TIME_HI, 32'h0, 1'b1);
    reg_write(12'h030, 32'h1, 1'b1);
    reg_expect(12'h030, 0, 1'b1);
    reg_write(12'h158, 32'h1, 1'b1);
    reg_expect(12'h0EC, 0, 1'b1);

    // The full-reset request raises the error interrupt with IRQ_ENABLE zero
    reg_expect(REG_IRQ_ENABLE, 0);
    expect_equal("irq_error_o idle", irq_error, 0);
    full_reset_req = 1'b1;
    @(negedge clk);
    expect_equal("irq_error_o with the full-reset request", irq_error, 1);
    full_reset_req = 1'b0;
    @(negedge clk);
    expect_equal("irq_error_o after the request", irq_error, 0);
    finish_test("regfile_map");
  endtask

  task automatic test_watchdog_counters();
    start_test();
    @(negedge clk);
    watchdog_valid  = 3'b111;
    watchdog_rec[0] = '{kind: EVT_STRIKE, lane: 2'd2, addr: '0, syndrome: '0};
    watchdog_rec[1] = '{kind: EVT_WDT_TIMEOUT, lane: 2'd1, addr: '0, syndrome: '0};
    watchdog_rec[2] = '{kind: EVT_LANE_RETIRED, lane: 2'd1, addr: 48'h55, syndrome: '0};
    @(negedge clk);
    watchdog_valid  = 3'b001;
    watchdog_rec[0] = '{kind: EVT_STRIKE, lane: 2'd0, addr: '0, syndrome: '0};
    @(negedge clk);
    watchdog_valid = '0;
    reg_expect(REG_CNT_STRIKE_LANE0, 1);
    reg_expect(REG_CNT_STRIKE_LANE1, 0);
    reg_expect(REG_CNT_STRIKE_LANE2, 1);
    reg_expect(REG_CNT_WDT_TIMEOUT, 1);
    reg_expect(REG_CNT_RETIRED, 1);
    reg_expect(REG_IRQ_STATUS, 32'(1 << IRQ_RECOVERY));
    reg_expect(REG_LAST_EVENT_INFO, 32'(EVT_STRIKE));
    reg_write(REG_CNT_STRIKE_LANE2, 0);
    reg_expect(REG_CNT_STRIKE_LANE2, 0);
    finish_test("regfile_watchdog_counters");
  endtask

  task automatic test_corrected_records();
    start_test();
    @(negedge clk);
    tmr_corrected[5] = 1'b1;
    tmr_corrected[3] = 1'b1;
    @(negedge clk);
    tmr_corrected = '0;
    repeat (8) @(negedge clk);
    expect_equal("TMR_CORRECTED records", corrected_seen.size(), 2);
    if (corrected_seen.size() == 2) begin
      expect_equal("first record kind", corrected_seen[0].kind, EVT_TMR_CORRECTED);
      expect_equal("first record unit", corrected_seen[0].addr, 3);
      expect_equal("second record unit", corrected_seen[1].addr, 5);
    end
    reg_expect(REG_CNT_TMR_CORRECTED, 1);
    reg_expect(REG_IRQ_STATUS, 32'(1 << IRQ_TMR));
    finish_test("regfile_corrected_records");
  endtask

  task automatic test_ring_read();
    logic [RECORD_W-1:0] record;
    start_test();
    record = {32'hDDDD_0003, 32'hCCCC_0002, 32'hBBBB_0001, 32'hAAAA_0000};

    // Timestamp halves of one sample
    timestamp = 64'h0000_0007_8000_0001;
    reg_expect(REG_TIME_LO, 32'h8000_0001);
    timestamp = 64'h0000_0009_0000_0000;
    reg_expect(REG_TIME_HI, 32'h0000_0007);

    // A read request, a refused second write and the returned record
    fork
      reg_write(REG_RING_READ, 32'd5);
      begin
        wait (ring_read.req_valid === 1'b1);
        expect_equal("request index", ring_read.req_index, 5);
        @(posedge clk);
        #0.1;
        expect_equal("request is one cycle", ring_read.req_valid, 0);
      end
    join
    reg_expect(REG_RING_READ_STATUS, 32'b001);
    reg_write(REG_RING_READ, 32'd6, 1'b1);
    reg_expect(REG_RING_READ, 32'd5);
    @(negedge clk);
    ring_read.rsp_valid  = 1'b1;
    ring_read.rsp_record = record;
    @(negedge clk);
    ring_read.rsp_valid  = 1'b0;
    ring_read.rsp_record = '0;
    reg_expect(REG_RING_READ_STATUS, 32'b100);
    reg_expect(REG_RING_DATA0, 32'hAAAA_0000);
    reg_expect(REG_RING_DATA1, 32'hBBBB_0001);
    reg_expect(REG_RING_DATA2, 32'hCCCC_0002);
    reg_expect(REG_RING_DATA3, 32'hDDDD_0003);

    // Busy from the event log refuses a read too
    ring_read.busy = 1'b1;
    reg_write(REG_RING_READ, 32'd7, 1'b1);
    ring_read.busy = 1'b0;
    finish_test("regfile_ring_read");
  endtask

  task automatic test_inject_refusals();
    start_test();

    // Locked: nothing is armed
    reg_write(REG_INJECT_CTRL, ctrl_word(1, 0, 0, 0), 1'b1);
    reg_expect(REG_INJECT_CTRL, 0);
    expect_equal("beat not armed while locked", inject.beat_arm, 0);

    reg_write(REG_INJECT_KEY, KEY);
    reg_expect(REG_INJECT_KEY, 1);
    reg_write(REG_INJECT_KEY, KEY ^ 32'h1);
    reg_expect(REG_INJECT_KEY, 0);
    reg_write(REG_INJECT_KEY, KEY);

    // Invalid kinds, lanes and targets
    reg_write(REG_INJECT_CTRL, ctrl_word(6, 0, 0, 0), 1'b1);
    reg_write(REG_INJECT_CTRL, ctrl_word(7, 0, 0, 0), 1'b1);
    reg_write(REG_INJECT_CTRL, ctrl_word(1, 3, 0, 0), 1'b1);
    reg_write(REG_INJECT_CTRL, ctrl_word(1, 0, 3, 0), 1'b1);
    reg_write(REG_INJECT_ADDR, 32'(SRAM_BYTES));
    reg_write(REG_INJECT_CTRL, ctrl_word(2, 0, 0, 0), 1'b1);
    reg_write(REG_INJECT_ADDR, 32'h40);
    reg_write(REG_INJECT_BITS, 32'd548);
    reg_write(REG_INJECT_CTRL, ctrl_word(2, 0, 0, 0), 1'b1);
    reg_write(REG_INJECT_BITS, 32'h8000_0000 | (32'd548 << 16));
    reg_write(REG_INJECT_CTRL, ctrl_word(2, 0, 0, 0), 1'b1);
    reg_write(REG_INJECT_BITS, 32'd576);
    reg_write(REG_INJECT_CTRL, ctrl_word(4, 0, 0, 0), 1'b1);
    reg_write(REG_INJECT_ADDR, 32'(REG_STATUS));
    reg_write(REG_INJECT_CTRL, ctrl_word(3, 0, 0, 0), 1'b1);
    reg_write(REG_INJECT_ADDR, 32'(REG_CTRL) | (32'd3 << 16));
    reg_write(REG_INJECT_CTRL, ctrl_word(3, 0, 0, 0), 1'b1);
    reg_write(REG_INJECT_ADDR, 32'(REG_CTRL) | (32'd3 << 24));
    reg_write(REG_INJECT_CTRL, ctrl_word(3, 0, 0, 0), 1'b1);
    reg_expect(REG_INJECT_KEY, 1);
    reg_expect(REG_INJECT_CTRL, 0);

    // Kind 0 stores the fields and arms nothing
    reg_write(REG_INJECT_CTRL, ctrl_word(0, 2, 1, 3));
    reg_expect(REG_INJECT_CTRL, ctrl_word(0, 2, 1, 3));

    // The last valid bits are taken, and a wrong key cancels the armed injection
    reg_write(REG_INJECT_BITS, 32'd575);
    reg_write(REG_INJECT_CTRL, ctrl_word(4, 0, 0, 0));
    expect_equal("undo armed", inject.undo_arm, 1);
    reg_write(REG_INJECT_KEY, 32'h0);
    expect_equal("undo cancelled", inject.undo_arm, 0);
    reg_expect(REG_INJECT_CTRL, ctrl_word(4, 0, 0, 0));
    expect_equal("no injection record", injection_seen.size(), 0);
    reg_expect(REG_CNT_INJECTION, 0);
    finish_test("regfile_inject_refusals");
  endtask

  task automatic test_inject_beat();
    start_test();
    reg_write(REG_INJECT_KEY, KEY);
    reg_write(REG_INJECT_MASK, 32'h0000_00F0);
    reg_write(REG_INJECT_CTRL, ctrl_word(1, 1, 1, 2));
    reg_expect(REG_INJECT_CTRL, 32'h8000_0000 | ctrl_word(1, 1, 1, 2));
    expect_equal("beat_arm", inject.beat_arm, 1);
    expect_equal("beat_lane", inject.beat_lane, 1);
    expect_equal("beat_channel", inject.beat_channel, CHAN_W);
    expect_equal("beat_word", inject.beat_word, 2);
    expect_equal("beat_mask", inject.beat_mask, 32'h0000_00F0);
    expect_equal("nothing else armed", {inject.sram_arm, inject.undo_arm, inject.heartbeat_start},
                 0);

    // Parameters and a second arming are refused while armed
    reg_write(REG_INJECT_MASK, 32'h1, 1'b1);
    reg_write(REG_INJECT_ADDR, 32'h1, 1'b1);
    reg_write(REG_INJECT_BITS, 32'h1, 1'b1);
    reg_write(REG_INJECT_CTRL, ctrl_word(2, 0, 0, 0), 1'b1);
    reg_expect(REG_INJECT_MASK, 32'h0000_00F0);

    // Another lane's handshake does not fire it
    @(negedge clk);
    beat_fired[0] = 1'b1;
    @(negedge clk);
    beat_fired = '0;
    repeat (2) @(negedge clk);
    expect_equal("still armed", inject.beat_arm, 1);
    beat_fired[1] = 1'b1;
    @(negedge clk);
    beat_fired = '0;
    expect_equal("fired once", inject.beat_arm, 0);
    repeat (4) @(negedge clk);
    reg_expect(REG_INJECT_KEY, 0);
    reg_expect(REG_INJECT_CTRL, ctrl_word(1, 1, 1, 2));
    expect_equal("injection records", injection_seen.size(), 1);
    if (injection_seen.size() == 1) begin
      expect_equal("record kind", injection_seen[0].kind, EVT_INJECTION);
      expect_equal("record lane", injection_seen[0].lane, 1);
      expect_equal("record address", injection_seen[0].addr, 0);
      expect_equal("record syndrome", injection_seen[0].syndrome, 1);
    end
    reg_expect(REG_CNT_INJECTION, 1);
    reg_expect(REG_LAST_EVENT_INFO, 32'(EVT_INJECTION) | (32'd1 << 8) | (32'd1 << 16));

    // Locked again after firing
    reg_write(REG_INJECT_CTRL, ctrl_word(1, 1, 1, 2), 1'b1);
    finish_test("regfile_inject_beat");
  endtask

  task automatic test_inject_sram_undo_heartbeat();
    int unsigned starts;
    start_test();

    // SRAM
    reg_write(REG_INJECT_KEY, KEY);
    reg_write(REG_INJECT_ADDR, 32'h000F_1040);
    reg_write(REG_INJECT_BITS, 32'h8000_0000 | (32'd9 << 16) | 32'd7);
    reg_write(REG_INJECT_CTRL, ctrl_word(2, 0, 0, 0));
    expect_equal("sram_arm", inject.sram_arm, 1);
    expect_equal("sram_addr", inject.sram_addr, 20'hF_1040);
    expect_equal("flip_bit0", inject.flip_bit0, 7);
    expect_equal("flip_bit1", inject.flip_bit1, 9);
    expect_equal("flip_two", inject.flip_two, 1);
    reg_expect(REG_INJECT_BITS, 32'h8000_0000 | (32'd9 << 16) | 32'd7);
    @(negedge clk);
    sram_fired = 1'b1;
    @(negedge clk);
    sram_fired = 1'b0;
    repeat (2) @(negedge clk);
    expect_equal("sram fired once", inject.sram_arm, 0);

    // Undo
    reg_write(REG_INJECT_KEY, KEY);
    reg_write(REG_INJECT_BITS, 32'd300);
    reg_write(REG_INJECT_CTRL, ctrl_word(4, 2, 0, 0));
    expect_equal("undo_arm", inject.undo_arm, 1);
    expect_equal("undo flip_two", inject.flip_two, 0);
    @(negedge clk);
    undo_fired = 1'b1;
    @(negedge clk);
    undo_fired = 1'b0;
    repeat (2) @(negedge clk);
    expect_equal("undo fired once", inject.undo_arm, 0);

    // Heartbeat: a one-cycle start with the lane and count
    reg_write(REG_INJECT_KEY, KEY);
    reg_write(REG_INJECT_BITS, 32'd100);
    starts = 0;
    fork
      reg_write(REG_INJECT_CTRL, ctrl_word(5, 2, 0, 0));
      repeat (6) begin
        @(posedge clk);
        if (inject.heartbeat_start) begin
          starts++;
          expect_equal("heartbeat_lane", inject.heartbeat_lane, 2);
          expect_equal("heartbeat_cycles", inject.heartbeat_cycles, 100);
        end
      end
    join
    expect_equal("heartbeat start pulses", starts, 1);
    repeat (4) @(negedge clk);
    reg_expect(REG_INJECT_KEY, 0);

    expect_equal("injection records", injection_seen.size(), 3);
    if (injection_seen.size() == 3) begin
      expect_equal("sram record address", injection_seen[0].addr, 48'hF_1040);
      expect_equal("sram record syndrome", injection_seen[0].syndrome, 2);
      expect_equal("undo record lane", injection_seen[1].lane, 2);
      expect_equal("undo record syndrome", injection_seen[1].syndrome, 4);
      expect_equal("heartbeat record lane", injection_seen[2].lane, 2);
      expect_equal("heartbeat record syndrome", injection_seen[2].syndrome, 5);
    end
    reg_expect(REG_CNT_INJECTION, 3);
    finish_test("regfile_inject_sram_undo_heartbeat");
  endtask

  task automatic test_inject_tmr();
    logic [WDT_TIMEOUT_W-1:0] copy_value[3];
    logic flipped_seen;
    start_test();
    reg_write(REG_WDT_TIMEOUT, 32'h0000_1000);
    reg_write(REG_INJECT_KEY, KEY);
    reg_write(REG_INJECT_ADDR, 32'(REG_WDT_TIMEOUT) | (32'd1 << 16) | (32'd5 << 24));
    flipped_seen = 1'b0;
    fork
      reg_write(REG_INJECT_CTRL, ctrl_word(3, 0, 0, 0));
      repeat (8) begin
        @(posedge clk);
        #0.1;
        copy_value[0] = u_dut.u_wdt_timeout.copy_q[0];
        copy_value[1] = u_dut.u_wdt_timeout.copy_q[1];
        copy_value[2] = u_dut.u_wdt_timeout.copy_q[2];
        if (copy_value[1] != copy_value[0]) begin
          flipped_seen = 1'b1;
          expect_equal("copy 1 bit 5 flipped", copy_value[1], 32'h0000_1020);
          expect_equal("copy 2 kept", copy_value[2], 32'h0000_1000);
        end
        expect_equal("voted WDT_TIMEOUT kept", cfg.wdt_timeout, 32'h0000_1000);
      end
    join
    expect_equal("a copy was flipped", flipped_seen, 1);
    repeat (8) @(negedge clk);
    expect_equal("copy 1 reloaded", u_dut.u_wdt_timeout.copy_q[1], 32'h0000_1000);
    reg_expect(REG_WDT_TIMEOUT, 32'h0000_1000);
    reg_expect(REG_CNT_TMR_CORRECTED, 1);
    reg_expect(REG_IRQ_STATUS, 32'(1 << IRQ_TMR));
    reg_expect(REG_INJECT_KEY, 0);
    expect_equal("injection records", injection_seen.size(), 1);
    if (injection_seen.size() == 1) begin
      expect_equal("tmr record lane is the copy", injection_seen[0].lane, 1);
      expect_equal("tmr record address", injection_seen[0].addr, 48'(REG_WDT_TIMEOUT));
      expect_equal("tmr record syndrome", injection_seen[0].syndrome, 3);
    end
    expect_equal("corrected records", corrected_seen.size(), 1);
    if (corrected_seen.size() == 1) begin
      expect_equal("corrected unit", corrected_seen[0].addr, REGFILE_UNIT);
    end
    finish_test("regfile_inject_tmr");
  endtask

  // Two lanes vote while lane 2 is retired by the ladder or left out by a rollback, with every
  // enable bit still set. A write that clears a voting lane, alone or while it sets lane 2 again,
  // would leave one lane voting and is refused. Clearing lane 2 and enabling every lane are taken.
  task automatic test_ctrl_vote_mask();
    start_test();
    vote_mask = 3'b011;
    reg_write(REG_CTRL, 32'h6, 1'b1);
    reg_write(REG_CTRL, 32'h5, 1'b1);
    reg_expect(REG_CTRL, 32'h7);
    expect_equal("lanes enabled after the refused writes", cfg.lane_enable, 3'b111);
    reg_write(REG_CTRL, 32'h3);
    reg_expect(REG_CTRL, 32'h3);
    reg_write(REG_CTRL, 32'h7);
    reg_expect(REG_CTRL, 32'h7);
    vote_mask = 3'b111;
    reg_write(REG_CTRL, 32'h6);
    reg_expect(REG_CTRL, 32'h6);
    finish_test("regfile_ctrl_vote_mask");
  endtask

  // TEST LIST
  initial begin
    passed = 0;
    failed = 0;
    cycle  = 0;
    rst_n  = 1'b0;
    test_map();
    test_watchdog_counters();
    test_corrected_records();
    test_ring_read();
    test_inject_refusals();
    test_inject_beat();
    test_inject_sram_undo_heartbeat();
    test_inject_tmr();
    test_ctrl_vote_mask();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // CYCLE WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("ERROR: watchdog expired");
    $display("0 passed, 1 failed");
    $finish;
  end

endmodule
