module cv_lane_tb
  import cv_pkg::*;
  import cv_ref_pkg::*;
;

  localparam int unsigned L1_BYTES = 32 * 1024;
  localparam int unsigned DIRTY_KIB = 32;
  localparam int unsigned DIRTY_LINES = DIRTY_KIB * 1024 / 64;
  localparam logic [3:0] PROFILE_DIRTY = 4'd5;
  localparam int unsigned ODD_LANE = 2;
  localparam int unsigned LOCKSTEP_CYCLES = 6000;

  logic clk;
  logic rst_ni;
  int unsigned cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // LANE CONTROL
  logic enable;
  logic [LANES-1:0] halt;
  logic [LANES-1:0] lane_reset;
  logic [LANES-1:0] halted;
  logic [LANES-1:0] req_valid;
  logic [1:0] req_op;
  logic [STATE_INDEX_W-1:0] req_index;
  logic [LANES-1:0][STATE_DATA_W-1:0] req_wdata;
  logic [LANES-1:0] rsp_valid;
  logic [LANES-1:0][STATE_DATA_W-1:0] rsp_rdata;
  logic [LANES-1:0][HEARTBEAT_W-1:0] heartbeat;

  // Request-side outputs of every lane, compared cycle by cycle
  typedef struct packed {
    logic awvalid;
    logic [AXI_ID_W-1:0] awid;
    logic [AXI_ADDR_W-1:0] awaddr;
    logic [AXI_LEN_W-1:0] awlen;
    logic wvalid;
    logic [AXI_DATA_W-1:0] wdata;
    logic [AXI_STRB_W-1:0] wstrb;
    logic wlast;
    logic arvalid;
    logic [AXI_ID_W-1:0] arid;
    logic [AXI_ADDR_W-1:0] araddr;
    logic [AXI_LEN_W-1:0] arlen;
  } lane_view_t;

  lane_view_t view[LANES];

  // Payload counts only with its VALID, as in the vote
  function automatic lane_view_t shown(input lane_view_t raw);
    lane_view_t result;
    result = '0;
    result.awvalid = raw.awvalid;
    result.wvalid = raw.wvalid;
    result.arvalid = raw.arvalid;
    if (raw.awvalid) {result.awid, result.awaddr, result.awlen} = {raw.awid, raw.awaddr, raw.awlen};
    if (raw.wvalid) {result.wdata, result.wstrb, result.wlast} = {raw.wdata, raw.wstrb, raw.wlast};
    if (raw.arvalid) {result.arid, result.araddr, result.arlen} = {raw.arid, raw.araddr, raw.arlen};
    return result;
  endfunction

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic awvalid;
    logic awready;
    logic [AXI_ID_W-1:0] awid;
    logic [AXI_ADDR_W-1:0] awaddr;
    logic [AXI_LEN_W-1:0] awlen;
    logic [AXI_SIZE_W-1:0] awsize;
    logic [AXI_BURST_W-1:0] awburst;
    logic wvalid;
    logic wready;
    logic [AXI_DATA_W-1:0] wdata;
    logic [AXI_STRB_W-1:0] wstrb;
    logic wlast;
    logic bvalid;
    logic [EGRESS_ID_W-1:0] bid;
    logic [AXI_RESP_W-1:0] bresp;
    logic arvalid;
    logic arready;
    logic [AXI_ID_W-1:0] arid;
    logic [AXI_ADDR_W-1:0] araddr;
    logic [AXI_LEN_W-1:0] arlen;
    logic [AXI_SIZE_W-1:0] arsize;
    logic [AXI_BURST_W-1:0] arburst;
    logic rvalid;
    logic [EGRESS_ID_W-1:0] rid;
    logic [AXI_DATA_W-1:0] rdata;
    logic [AXI_RESP_W-1:0] rresp;
    logic rlast;
    logic [31:0] fabric_errors;
    logic landed_valid;
    logic [AXI_ADDR_W-1:0] landed_addr;
    logic [AXI_DATA_W-1:0] landed_data;

    /* verilator lint_off PINCONNECTEMPTY */
    cv_lane_core #(
        .L1_BYTES(L1_BYTES)
    ) u_core (
        .clk              (clk),
        .seed_i           (64'h6c61_6e65_0000_0007),
        .profile_i        (PROFILE_DIRTY),
        .w_before_aw_i    (1'b0),
        .gap_percent_i    (8'd20),
        .insn_limit_i     (32'hffff_ffff),
        .awvalid_o        (awvalid),
        .awready_i        (awready),
        .awid_o           (awid),
        .awaddr_o         (awaddr),
        .awlen_o          (awlen),
        .awsize_o         (awsize),
        .awburst_o        (awburst),
        .awlock_o         (),
        .awcache_o        (),
        .awprot_o         (),
        .awqos_o          (),
        .wvalid_o         (wvalid),
        .wready_i         (wready),
        .wdata_o          (wdata),
        .wstrb_o          (wstrb),
        .wlast_o          (wlast),
        .bvalid_i         (bvalid),
        .bready_o         (),
        .bid_i            (bid[AXI_ID_W-1:0]),
        .bresp_i          (bresp),
        .arvalid_o        (arvalid),
        .arready_i        (arready),
        .arid_o           (arid),
        .araddr_o         (araddr),
        .arlen_o          (arlen),
        .arsize_o         (arsize),
        .arburst_o        (arburst),
        .arlock_o         (),
        .arcache_o        (),
        .arprot_o         (),
        .arqos_o          (),
        .rvalid_i         (rvalid),
        .rready_o         (),
        .rid_i            (rid[AXI_ID_W-1:0]),
        .rdata_i          (rdata),
        .rresp_i          (rresp),
        .rlast_i          (rlast),
        .heartbeat_o      (heartbeat[lane]),
        .state_req_valid_i(req_valid[lane]),
        .state_req_op_i   (req_op),
        .state_req_index_i(req_index),
        .state_req_wdata_i(req_wdata[lane]),
        .state_rsp_valid_o(rsp_valid[lane]),
        .state_rsp_rdata_o(rsp_rdata[lane]),
        .halted_o         (halted[lane]),
        .irq_i            ('0),
        .halt_i           (halt[lane]),
        .reset_i          (lane_reset[lane]),
        .enable_i         (enable),
        .reset_epoch_i    (32'd1),
        .landed_valid_i   (landed_valid),
        .landed_addr_i    (landed_addr),
        .landed_data_i    (landed_data),
        .done_o           ()
    );

    // Every lane has its own interconnect with the same seed, so equal requests get equal
    // responses at equal cycles.
    cv_axi_fabric u_fabric (
        .clk             (clk),
        .rst_ni          (rst_ni),
        .seed_i          (64'h1234_5678),
        .latency_i       (16'd40),
        .jitter_i        (16'd0),
        .device_latency_i(16'd0),
        .stall_percent_i (8'd30),
        .slverr_percent_i(8'd0),
        .freeze_i        (3'b000),
        .b_hold_i        (1'b0),
        .stray_b_i       (1'b0),
        .stray_b_o       (),
        .landed_valid_o  (landed_valid),
        .landed_addr_o   (landed_addr),
        .landed_data_o   (landed_data),
        .m_awvalid_o     (awvalid),
        .m_awready_i     (awready),
        .m_awid_o        ({1'b0, awid}),
        .m_awaddr_o      (awaddr),
        .m_awlen_o       (awlen),
        .m_awsize_o      (awsize),
        .m_awburst_o     (awburst),
        .m_wvalid_o      (wvalid),
        .m_wready_i      (wready),
        .m_wdata_o       (wdata),
        .m_wstrb_o       (wstrb),
        .m_wlast_o       (wlast),
        .m_bvalid_i      (bvalid),
        .m_bready_o      (1'b1),
        .m_bid_i         (bid),
        .m_bresp_i       (bresp),
        .m_arvalid_o     (arvalid),
        .m_arready_i     (arready),
        .m_arid_o        ({1'b0, arid}),
        .m_araddr_o      (araddr),
        .m_arlen_o       (arlen),
        .m_arsize_o      (arsize),
        .m_arburst_o     (arburst),
        .m_rvalid_i      (rvalid),
        .m_rready_o      (1'b1),
        .m_rid_i         (rid),
        .m_rdata_i       (rdata),
        .m_rresp_i       (rresp),
        .m_rlast_i       (rlast),
        .checks_o        (),
        .errors_o        (fabric_errors)
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign view[lane] = '{
            awvalid: awvalid,
            awid: awid,
            awaddr: awaddr,
            awlen: awlen,
            wvalid: wvalid,
            wdata: wdata,
            wstrb: wstrb,
            wlast: wlast,
            arvalid: arvalid,
            arid: arid,
            araddr: araddr,
            arlen: arlen
        };
  end

  // LANE INTERNALS
  function automatic int unsigned dirty_lines(input int lane);
    case (lane)
      0: return g_lane[0].u_core.dirty_count();
      1: return g_lane[1].u_core.dirty_count();
      default: return g_lane[2].u_core.dirty_count();
    endcase
  endfunction

  function automatic int unsigned outstanding(input int lane);
    case (lane)
      0: return g_lane[0].u_core.outstanding_count();
      1: return g_lane[1].u_core.outstanding_count();
      default: return g_lane[2].u_core.outstanding_count();
    endcase
  endfunction

  function automatic int unsigned lane_errors(input int lane);
    case (lane)
      0: return g_lane[0].u_core.errors;
      1: return g_lane[1].u_core.errors;
      default: return g_lane[2].u_core.errors;
    endcase
  endfunction

  function automatic int unsigned interconnect_errors(input int lane);
    case (lane)
      0: return g_lane[0].fabric_errors;
      1: return g_lane[1].fabric_errors;
      default: return g_lane[2].fabric_errors;
    endcase
  endfunction

  function automatic int unsigned fabric_open(input int lane);
    case (lane)
      0: return g_lane[0].u_fabric.aw_jobs.size() + g_lane[0].u_fabric.b_jobs.size();
      1: return g_lane[1].u_fabric.aw_jobs.size() + g_lane[1].u_fabric.b_jobs.size();
      default: return g_lane[2].u_fabric.aw_jobs.size() + g_lane[2].u_fabric.b_jobs.size();
    endcase
  endfunction

  function automatic int unsigned fabric_writes(input int lane);
    case (lane)
      0: return g_lane[0].u_fabric.writes_accepted;
      1: return g_lane[1].u_fabric.writes_accepted;
      default: return g_lane[2].u_fabric.writes_accepted;
    endcase
  endfunction

  // CHECKS
  int unsigned passed;
  int unsigned failed;

  function automatic void expect_true(input string what, input logic ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s (cycle %0d)", what, cycle);
    end
  endfunction

  // STATE PORT MONITOR
  logic [STATE_DATA_W-1:0] answers[LANES][$];
  int unsigned answered[LANES];
  logic [LANES-1:0] halted_early;
  logic [LANES-1:0] halted_last;

  always @(posedge clk) halted_last <= halted;

  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (rsp_valid[lane]) begin
        answers[lane].push_back(rsp_rdata[lane]);
        answered[lane]++;
      end

      // halted rises only with every write answered
      if (halted[lane] && !halted_last[lane] && (outstanding(lane) != 0 || fabric_open(lane) != 0))
        halted_early[lane] <= 1'b1;
    end
  end

  // One request per call in consecutive cycles; quiet ends a burst of them.
  task automatic send(input logic [LANES-1:0] mask, input logic [1:0] op,
                      input logic [STATE_INDEX_W-1:0] index,
                      input logic [LANES-1:0][STATE_DATA_W-1:0] wdata);
    @(negedge clk);
    req_valid = mask;
    req_op = op;
    req_index = index;
    req_wdata = wdata;
  endtask

  task automatic quiet();
    @(negedge clk);
    req_valid = '0;
  endtask

  task automatic wait_answers(input logic [LANES-1:0] mask, input int unsigned count);
    int unsigned waited;
    waited = 0;
    while (waited < 100_000) begin
      logic done;
      done = 1'b1;
      for (int lane = 0; lane < LANES; lane++)
      if (mask[lane] && answered[lane] < count) done = 1'b0;
      if (done) break;
      @(negedge clk);
      waited++;
    end
  endtask

  // INTERCONNECT HOOKS
  localparam logic [AXI_ADDR_W-1:0] DEV_LOW = 48'h0000_1000_0000;
  localparam logic [AXI_ADDR_W-1:0] DEV_HIGH = 48'h0000_1000_ffff;

  function automatic int unsigned lane_write_errors(input int lane);
    case (lane)
      0: return g_lane[0].u_core.slverr_writes;
      1: return g_lane[1].u_core.slverr_writes;
      default: return g_lane[2].u_core.slverr_writes;
    endcase
  endfunction

  task automatic interconnect_hooks();
    int unsigned held;
    int unsigned errors_before;
    int unsigned decerr_landed;
    g_lane[0].u_fabric.add_b_hold_range(DEV_LOW, DEV_HIGH);
    g_lane[1].u_fabric.add_b_hold_range(DEV_LOW, DEV_HIGH);
    g_lane[2].u_fabric.add_b_hold_range(DEV_LOW, DEV_HIGH);
    repeat (3000) @(negedge clk);
    held = g_lane[0].u_fabric.held_b_count();
    halt = '1;
    repeat (2000) @(negedge clk);
    expect_true($sformatf("device B responses held (%0d)", held), held != 0);
    expect_true("no lane reports halted while its B responses are held", halted == '0);
    g_lane[0].u_fabric.clear_b_hold_ranges();
    g_lane[1].u_fabric.clear_b_hold_ranges();
    g_lane[2].u_fabric.clear_b_hold_ranges();
    repeat (2000) @(negedge clk);
    expect_true("lanes report halted once the B responses are let go", halted == '1);

    errors_before = lane_write_errors(0);
    g_lane[0].u_fabric.add_error_range(DEV_LOW, DEV_HIGH, 1'b1, RESP_DECERR);
    g_lane[1].u_fabric.add_error_range(DEV_LOW, DEV_HIGH, 1'b1, RESP_DECERR);
    g_lane[2].u_fabric.add_error_range(DEV_LOW, DEV_HIGH, 1'b1, RESP_DECERR);
    halt = '0;
    repeat (3000) @(negedge clk);
    decerr_landed = 0;
    foreach (g_lane[0].u_fabric.ledger[index])
      if (g_lane[0].u_fabric.ledger[index].resp == RESP_DECERR) decerr_landed++;
    expect_true($sformatf(
                "lane 0 saw DECERR on device writes (%0d)", lane_write_errors(0) - errors_before),
                lane_write_errors(0) > errors_before);
    expect_true($sformatf("ledger records the refused writes (%0d)", decerr_landed),
                decerr_landed != 0);
    expect_true("ledger: no device write landed twice", g_lane[0].u_fabric.ledger_repeats() == 0);
    expect_true("ledger: every acknowledged device write landed", g_lane[0].u_fabric.ledger_lost(
                g_lane[0].u_core.acked_serial) == 0);
  endtask

  // TEST
  logic [STATE_DATA_W-1:0] voted[STATE_WORDS];
  int skip_word;

  initial begin
    int unsigned flush_writes[LANES];
    int unsigned odd_words;
    int unsigned diverged_cycles;
    int unsigned first_divergence;
    logic [LANES-1:0][STATE_DATA_W-1:0] data;

    passed = 0;
    failed = 0;
    halted_early = '0;
    if (!$value$plusargs("skip_word=%d", skip_word)) skip_word = -1;
    for (int lane = 0; lane < LANES; lane++) answered[lane] = 0;
    rst_ni = 1'b0;
    enable = 1'b0;
    halt = '1;
    lane_reset = '1;
    req_valid = '0;
    req_op = '0;
    req_index = '0;
    req_wdata = '0;
    repeat (4) @(negedge clk);
    enable = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      case (lane)
        0: g_lane[0].u_core.set_dirty(DIRTY_KIB, 1'b0);
        1: g_lane[1].u_core.set_dirty(DIRTY_KIB, 1'b0);
        default: g_lane[2].u_core.set_dirty(DIRTY_KIB, 1'b0);
      endcase
    end
    repeat (16) @(negedge clk);
    rst_ni = 1'b1;
    lane_reset = '0;
    repeat (4) @(negedge clk);
    halt = '0;

    // Dirty the whole L1, then keep running
    wait (heartbeat[0] >= DIRTY_LINES + 400 && heartbeat[1] >= DIRTY_LINES + 400 &&
          heartbeat[2] >= DIRTY_LINES + 400);
    for (int lane = 0; lane < LANES; lane++)
    expect_true($sformatf(
                "lane %0d holds 32 KiB of dirty lines (%0d lines)", lane, dirty_lines(lane)),
                dirty_lines(lane) == DIRTY_LINES);

    // Halt at one cycle
    @(negedge clk);
    halt = '1;
    wait (halted == '1);
    expect_true("lanes halt together", 1'b1);

    // One lane goes odd while halted
    g_lane[ODD_LANE].u_core.regs[5] ^= 64'h1;
    g_lane[ODD_LANE].u_core.driver_random ^= 64'h100;

    // Flush
    for (int lane = 0; lane < LANES; lane++) flush_writes[lane] = fabric_writes(lane);
    send('1, STATE_FLUSH, '0, '0);
    quiet();
    wait_answers('1, 1);
    for (int lane = 0; lane < LANES; lane++) begin
      expect_true($sformatf("lane %0d FLUSH answered with no write open", lane), fabric_open(lane
                  ) == 0 && outstanding(lane) == 0);
      expect_true($sformatf(
                  "lane %0d FLUSH wrote back every dirty line (%0d)",
                  lane,
                  fabric_writes(
                      lane
                  ) - flush_writes[lane]
                  ), fabric_writes(lane) - flush_writes[lane] == DIRTY_LINES);
      expect_true($sformatf("lane %0d L1 clean after FLUSH", lane), dirty_lines(lane) == 0);
      void'(answers[lane].pop_front());
    end

    // Read and vote every word, eight in flight
    odd_words = 0;
    for (int unsigned base = 0; base < STATE_WORDS; base += STATE_IN_FLIGHT) begin
      for (int unsigned word = base; word < base + STATE_IN_FLIGHT; word++)
      send('1, STATE_READ, STATE_INDEX_W'(word), '0);
      quiet();
      wait_answers('1, 1 + base + STATE_IN_FLIGHT);
    end
    for (int unsigned word = 0; word < STATE_WORDS; word++) begin
      longint unsigned value;
      int ok;
      int odd;
      int too_few;
      cv_ref_dpi_state_vote(32'h7, answers[0][word], answers[1][word], answers[2][word], value, ok,
                            odd, too_few);
      voted[word] = value;
      if (odd >= 0) odd_words++;
      expect_true($sformatf("state word %0d has a majority", word), ok != 0);
      if (odd >= 0)
        expect_true($sformatf("state word %0d outvotes lane %0d", word, odd), odd == ODD_LANE);
    end
    expect_true($sformatf("two odd words in lane %0d (%0d)", ODD_LANE, odd_words), odd_words == 2);

    // Reset the odd lane, then load the voted words into every lane
    @(negedge clk);
    lane_reset[ODD_LANE] = 1'b1;
    repeat (LANE_RESET_CYCLES) @(negedge clk);
    lane_reset[ODD_LANE] = 1'b0;
    repeat (2) @(negedge clk);
    expect_true("reset lane reports halted", halted[ODD_LANE]);
    for (int unsigned base = 0; base < STATE_WORDS; base += STATE_IN_FLIGHT) begin
      for (int unsigned word = base; word < base + STATE_IN_FLIGHT; word++) begin
        logic [LANES-1:0] mask;
        mask = (int'(word) == skip_word) ? LANES'(3'b011) : '1;
        for (int lane = 0; lane < LANES; lane++) data[lane] = voted[word];
        send(mask, STATE_WRITE, STATE_INDEX_W'(word), data);
      end
      quiet();
      wait_answers(3'b011, 1 + STATE_WORDS + base + STATE_IN_FLIGHT);
    end
    repeat (20) @(negedge clk);

    // Restart at one cycle and compare every request the lanes make
    halt = '0;
    diverged_cycles = 0;
    first_divergence = 0;
    repeat (LOCKSTEP_CYCLES) begin
      @(negedge clk);
      if (shown(
              view[0]
          ) != shown(
              view[1]
          ) || shown(
              view[0]
          ) != shown(
              view[2]
          ) || heartbeat[0] != heartbeat[1] || heartbeat[0] != heartbeat[2]) begin
        if (diverged_cycles == 0) first_divergence = cycle;
        if (diverged_cycles < 3)
          for (int lane = 0; lane < LANES; lane++)
          $display(
              "DIVERGE cycle=%0d lane %0d aw=%b %h w=%b %h ar=%b %h retired=%0d",
              cycle,
              lane,
              view[lane].awvalid,
              view[lane].awaddr,
              view[lane].wvalid,
              view[lane].wdata,
              view[lane].arvalid,
              view[lane].araddr,
              heartbeat[lane]
          );
        diverged_cycles++;
      end
    end
    if (skip_word < 0) begin
      expect_true($sformatf(
                  "lanes run in lockstep after the load (%0d cycles differ from %0d)",
                  diverged_cycles,
                  first_divergence
                  ), diverged_cycles == 0);
      expect_true("lanes retired instructions after the restart", heartbeat[0] > DIRTY_LINES + 400);
    end else begin
      expect_true($sformatf(
                  "leaving state word %0d out of the load makes the lane diverge", skip_word),
                  diverged_cycles != 0);
    end

    // Held B responses keep the lanes from reporting halted, and errors reach the lanes
    if (skip_word < 0) interconnect_hooks();
    expect_true("halted never reported with a write open", halted_early == '0);
    for (int lane = 0; lane < LANES; lane++)
    expect_true($sformatf("lane %0d own read checks clean", lane), lane_errors(lane) == 0);
    for (int lane = 0; lane < LANES; lane++)
    expect_true($sformatf("lane %0d interconnect checks clean", lane), interconnect_errors(lane) == 0);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #2_000_000;
    $display("FAIL time limit");
    $display("0 passed, 1 failed");
    $finish;
  end

endmodule
