  // MIXED RANDOM TRAFFIC
  // Lane 0's handshakes are sorted by destination, so the test can show what it mixed.
  localparam int unsigned MIXED_TRANSACTIONS = 100_000;
  localparam int unsigned MIXED_INSNS = 200_000;
  localparam int unsigned MIXED_FOCUS_PERCENT = 50;
  localparam logic [2:0] MIXED_FOCUS_BANK = 3'd5;
  localparam int unsigned MIXED_SCRUB_INTERVAL = 64;
  localparam int unsigned MIXED_LEAST = 1000;  // least count of every kind of traffic mixed in
  localparam int unsigned ROWS_PER_BANK = SRAM_BYTES / (ROW_BYTES * SRAM_BANKS);

  typedef struct {
    int unsigned requests;  // AW and AR handshakes
    int unsigned beats[CHANNELS];  // handshakes on each channel
    int unsigned bursts[CHANNELS];  // AW and AR of two beats or more, W beats inside them
    int unsigned partial;  // W beats with some strobes low
    int unsigned focused;  // requests that start in the focus bank
  } mix_count_t;

  logic mixed_on;
  mix_count_t mixed_sram;
  mix_count_t mixed_device;
  logic [1:0] mixed_bursts_open[$];  // {to SRAM, two beats or more} of lane 0's AW in order
  int unsigned mixed_w_orphans;  // W handshakes with no AW taken before them
  int unsigned mixed_stalls[CHANNELS];  // egress cycles with VALID high and READY low
  int unsigned mixed_accepted[CHANNELS];  // egress handshakes

  // Every device beat's presentation is timed here as well as in the reference model, because
  // the model excuses the beats voted while it takes an SRAM queue as full.
  int unsigned mixed_due_t[CHANNELS][$];  // lane-relative handshake cycles at lane 0
  logic mixed_presenting[CHANNELS];
  logic mixed_accepted_once[CHANNELS];
  int unsigned mixed_last_accept[CHANNELS];
  int unsigned mixed_skew;
  int unsigned mixed_timed;
  int mixed_late_most;
  int mixed_late_least;
  int unsigned mixed_misplaced;

  initial begin
    mixed_on = 1'b0;
    mixed_sram = '{0, '{0, 0, 0}, '{0, 0, 0}, 0, 0};
    mixed_device = '{0, '{0, 0, 0}, '{0, 0, 0}, 0, 0};
    mixed_w_orphans = 0;
    mixed_skew = 0;
    mixed_timed = 0;
    mixed_late_most = -1_000_000;
    mixed_late_least = 1_000_000;
    mixed_misplaced = 0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      mixed_stalls[channel] = 0;
      mixed_accepted[channel] = 0;
      mixed_presenting[channel] = 1'b0;
      mixed_accepted_once[channel] = 1'b0;
      mixed_last_accept[channel] = 0;
    end
  end

  function automatic logic in_sram(input logic [AXI_ADDR_W-1:0] addr);
    return addr >= SRAM_BASE && addr < SRAM_BASE + AXI_ADDR_W'(SRAM_BYTES);
  endfunction

  function automatic void mixed_request(input channel_e channel, input logic [AXI_ADDR_W-1:0] addr,
                                        input logic [AXI_LEN_W-1:0] len);
    if (in_sram(addr)) begin
      mixed_sram.requests++;
      mixed_sram.beats[channel]++;
      if (len != 0) mixed_sram.bursts[channel]++;
      if (addr[BANK_SEL_LSB+:3] == MIXED_FOCUS_BANK) mixed_sram.focused++;
    end else begin
      mixed_device.requests++;
      mixed_device.beats[channel]++;
      if (len != 0) mixed_device.bursts[channel]++;
      mixed_due_t[channel].push_back(cycle - offset_of[0]);
    end
  endfunction

  function automatic void mixed_w_beat(input logic to_sram, input logic burst,
                                       input logic [AXI_STRB_W-1:0] strb);
    if (to_sram) begin
      mixed_sram.beats[CHAN_W]++;
      if (burst) mixed_sram.bursts[CHAN_W]++;
      if (strb != '0 && strb != '1) mixed_sram.partial++;
    end else begin
      mixed_device.beats[CHAN_W]++;
      if (burst) mixed_device.bursts[CHAN_W]++;
      mixed_due_t[CHAN_W].push_back(cycle - offset_of[0]);
    end
  endfunction

  // P = max(t + S + 3, A + 1), with A the previous acceptance on the channel
  function automatic void mixed_egress(input channel_e channel, input logic valid,
                                       input logic ready);
    int unsigned rule;
    int late;
    if (valid && !mixed_presenting[channel]) begin
      if (mixed_due_t[channel].size() == 0) begin
        mixed_misplaced++;
        if (mixed_misplaced <= 8)
          $display("MIXED %s beat presented at cycle %0d with no lane handshake due", channel.name(),
                   cycle);
      end else begin
        rule = mixed_due_t[channel].pop_front() + mixed_skew + 3;
        if (mixed_accepted_once[channel] && mixed_last_accept[channel] + 1 > rule)
          rule = mixed_last_accept[channel] + 1;
        late = int'(cycle) - int'(rule);
        mixed_timed++;
        if (late > mixed_late_most) mixed_late_most = late;
        if (late < mixed_late_least) mixed_late_least = late;
        if (late != 0) begin
          mixed_misplaced++;
          if (mixed_misplaced <= 8)
            $display("MIXED %s beat presented at cycle %0d, P=%0d", channel.name(), cycle, rule);
        end
      end
    end
    mixed_presenting[channel] = valid && !ready;
    if (valid && ready) begin
      mixed_accepted_once[channel] = 1'b1;
      mixed_last_accept[channel] = cycle;
    end
  endfunction

  // W handshakes follow their AW at the lane port, because a W grant waits for the voted AW
  always @(posedge clk) begin
    if (mixed_on && rst_ni) begin
      if (lane_awvalid_i[0] && lane_awready_o[0]) begin
        mixed_request(CHAN_AW, lane_awaddr_i[0], lane_awlen_i[0]);
        mixed_bursts_open.push_back({in_sram(lane_awaddr_i[0]), lane_awlen_i[0] != 0});
      end
      if (lane_arvalid_i[0] && lane_arready_o[0])
        mixed_request(CHAN_AR, lane_araddr_i[0], lane_arlen_i[0]);
      if (lane_wvalid_i[0] && lane_wready_o[0]) begin
        if (mixed_bursts_open.size() == 0) begin
          mixed_w_orphans++;
        end else begin
          mixed_w_beat(mixed_bursts_open[0][1], mixed_bursts_open[0][0], lane_wstrb_i[0]);
          if (lane_wlast_i[0]) void'(mixed_bursts_open.pop_front());
        end
      end
      if (m_awvalid_o && !m_awready_i) mixed_stalls[CHAN_AW]++;
      if (m_wvalid_o && !m_wready_i) mixed_stalls[CHAN_W]++;
      if (m_arvalid_o && !m_arready_i) mixed_stalls[CHAN_AR]++;
      if (m_awvalid_o && m_awready_i) mixed_accepted[CHAN_AW]++;
      if (m_wvalid_o && m_wready_i) mixed_accepted[CHAN_W]++;
      if (m_arvalid_o && m_arready_i) mixed_accepted[CHAN_AR]++;
      mixed_egress(CHAN_AW, m_awvalid_o, m_awready_i);
      mixed_egress(CHAN_W, m_wvalid_o, m_wready_i);
      mixed_egress(CHAN_AR, m_arvalid_o, m_arready_i);
    end
  end

  // A single-bit upset in a row no lane touches, in the focus bank, must be found by the patrol
  // within one pass at SCRUB_INTERVAL 64 cycles.
  task automatic patrol_probe(input logic [AXI_ADDR_W-1:0] addr, input int unsigned code_bit);
    logic original;
    int unsigned pass;
    pass = ROWS_PER_BANK * MIXED_SCRUB_INTERVAL;
    original = sram_bit(addr, code_bit);
    sram_flip(addr, code_bit);
    repeat (pass + MIXED_SCRUB_INTERVAL) @(negedge clk);
    expect_equal($sformatf("bit %0d at %h written back by the patrol within %0d cycles", code_bit,
                           addr, pass + MIXED_SCRUB_INTERVAL), 64'(sram_bit(addr, code_bit)),
                 64'(original));
  endtask

  task automatic test_mixed();
    logic [APB_DATA_W-1:0] value;
    logic [AXI_ADDR_W-1:0] probe;
    longint beats;
    longint dev_max;
    longint dev_min;
    longint excused;
    longint idle_beats;
    longint idle_max;
    longint idle_min;
    int unsigned total;
    for (int lane = 0; lane < LANES; lane++) begin
      case (lane)
        0: g_lane[0].u_core.set_bank_focus(MIXED_FOCUS_PERCENT, MIXED_FOCUS_BANK);
        1: g_lane[1].u_core.set_bank_focus(MIXED_FOCUS_PERCENT, MIXED_FOCUS_BANK);
        default: g_lane[2].u_core.set_bank_focus(MIXED_FOCUS_PERCENT, MIXED_FOCUS_BANK);
      endcase
    end
    power_on_reset(10);
    configure_after_reset();
    reg_write(REG_SCRUB_INTERVAL, 32'(MIXED_SCRUB_INTERVAL));
    reg_expect("SCRUB_INTERVAL", REG_SCRUB_INTERVAL, 32'(MIXED_SCRUB_INTERVAL));
    mixed_skew = skew_of(lane_offset, 3'b111);
    mixed_on = 1'b1;
    wait_running(3'b111);

    probe = SRAM_BASE + AXI_ADDR_W'(SRAM_BYTES / 2) + AXI_ADDR_W'(MIXED_FOCUS_BANK) * ROW_BYTES +
        48'h20;
    fork
      patrol_probe(probe, 7);
    join_none
    finish_traffic(3'b111);
    wait fork;
    mixed_on = 1'b0;
    expect_clean_counters();

    // What was mixed
    total = mixed_sram.requests + mixed_device.requests;
    $display("MIXED requests=%0d sram=%0d device=%0d focus_bank=%0d partial_sram_w=%0d",
             total, mixed_sram.requests, mixed_device.requests, mixed_sram.focused,
             mixed_sram.partial);
    $display("MIXED bursts sram aw=%0d w=%0d ar=%0d device aw=%0d w=%0d ar=%0d",
             mixed_sram.bursts[CHAN_AW], mixed_sram.bursts[CHAN_W], mixed_sram.bursts[CHAN_AR],
             mixed_device.bursts[CHAN_AW], mixed_device.bursts[CHAN_W],
             mixed_device.bursts[CHAN_AR]);
    $display("MIXED egress stall cycles aw=%0d w=%0d ar=%0d", mixed_stalls[CHAN_AW],
             mixed_stalls[CHAN_W], mixed_stalls[CHAN_AR]);
    expect_true($sformatf("%0d lane transactions", MIXED_TRANSACTIONS), total >= MIXED_TRANSACTIONS);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      expect_true($sformatf("SRAM bursts on %s", channel_e'(channel)),
                  mixed_sram.bursts[channel] >= MIXED_LEAST);
      expect_true($sformatf("device bursts on %s", channel_e'(channel)),
                  mixed_device.bursts[channel] >= MIXED_LEAST);
      expect_true($sformatf("egress backpressure on %s", channel_e'(channel)),
                  mixed_stalls[channel] >= MIXED_LEAST);
    end
    expect_true("partial SRAM writes", mixed_sram.partial >= MIXED_LEAST);
    expect_true("most SRAM requests in the focus bank", mixed_sram.focused * 2 > mixed_sram.requests);
    expect_equal("W beats with no AW before them", 64'(mixed_w_orphans), 0);

    // Patrol at the shortest interval found the planted upset once, and nothing else
    reg_expect("CNT_PATROL_CE", REG_CNT_PATROL_CE, 1);
    reg_expect("CNT_PATROL_UE", REG_CNT_PATROL_UE, 0);
    reg_expect("CNT_SRAM_CE", REG_CNT_SRAM_CE, 0);
    reg_expect("CNT_SRAM_UE", REG_CNT_SRAM_UE, 0);
    reg_expect("CNT_MBU", REG_CNT_MBU, 0);
    reg_read(REG_IRQ_STATUS, value);
    expect_true("IRQ_STATUS PATROL_CE", value[IRQ_SRAM_CE]);

    // Every device beat was timed against P here, and the model timed those it does not excuse
    cv_ref_pkg::cv_ref_dpi_latency(u_scoreboard.model, beats, dev_max, dev_min, excused,
                                   idle_beats, idle_max, idle_min);
    total = mixed_device.beats[CHAN_AW] + mixed_device.beats[CHAN_W] + mixed_device.beats[CHAN_AR];
    $display("EGRESS-LATENCY-EVERY-BEAT beats=%0d deviation_max=%0d deviation_min=%0d model_excused=%0d",
             mixed_timed, mixed_late_most, mixed_late_least, excused);
    expect_equal("device beats timed against lane 0's handshakes", 64'(mixed_timed), 64'(total));
    expect_equal("device beats away from P", 64'(mixed_misplaced), 0);
    expect_equal("device beats timed by the model", 64'(beats + excused), 64'(total));
    expect_equal("device beats the model excuses", 64'(excused), 0);
    expect_equal("latest presentation against P (model)", 64'(dev_max), 0);
    expect_equal("earliest presentation against P (model)", 64'(dev_min), 0);
  endtask


  // STRAY RESPONSE JUDGED PER ID
  // ID 1 is owed a B through a supervisor reset while the interconnect sends a B for ID 3, which
  // has nothing open. The held B is let go only after the lanes run again.
  localparam logic [AXI_ADDR_W-1:0] STRAY_OWED_ADDR = DEV_BASE + 48'h300;
  localparam logic [EGRESS_ID_W-1:0] STRAY_OWED_ID = 5'h01;
  localparam logic [EGRESS_ID_W-1:0] STRAY_OTHER_ID = 5'h03;

  task automatic load_stray_script();
    script_op(0, OP_DEV_STORE, 4'(STRAY_OWED_ID), STRAY_OWED_ADDR, 0, 3'd3, 0);
    script_op(1, OP_FENCE, 0, 0, 0, 0, 0);
    script_op(2, OP_DEV_LOAD, 4'(STRAY_OTHER_ID), DEV_BASE + 48'h340, 0, 3'd3, 0);
    script_op(3, OP_DEV_STORE, 4'(STRAY_OTHER_ID), DEV_BASE + 48'h380, 0, 3'd3, 0);
    script_op(4, OP_FENCE, 0, 0, 0, 0, 0);
  endtask

  task automatic expect_last_event(input string what, input event_e code);
    logic [APB_DATA_W-1:0] info;
    reg_read(REG_LAST_EVENT_INFO, info);
    expect_equal($sformatf("LAST_EVENT_INFO type %s", what), 64'(info[4:0]), 64'(code));
  endtask

  // Exactly count records of the code among the last eight in the ring
  task automatic expect_ring_event(input string what, input event_e code, input int unsigned count);
    int unsigned head;
    int unsigned seen;
    ev_record_t record;
    logic uncorrectable;
    ev_read_head(head);
    seen = 0;
    for (int back = 1; back <= 8; back++) begin
      ev_ring_read((head + RING_RECORDS - back) % RING_RECORDS, record, uncorrectable);
      expect_true($sformatf("ring record %0d back readable", back), !uncorrectable);
      if (!uncorrectable && record.code == code) seen++;
    end
    expect_equal($sformatf("%s records among the last eight %s", code.name(), what), 64'(seen),
                 64'(count));
  endtask

  task automatic test_stray_per_id();
    logic [APB_DATA_W-1:0] value;
    int unsigned reset_end;
    int unsigned early_aw;
    int unsigned early_ar;
    u_fabric.add_b_hold_range(STRAY_OWED_ADDR, STRAY_OWED_ADDR + 48'hf);
    start_system(3'b111);
    while (u_fabric.held_b_count() != 1) @(negedge clk);
    repeat (20) @(negedge clk);

    lanetime_enable = 1'b0;
    supervisor_reset(12);
    wait (lane_reset_o[0]);
    wait (!lane_reset_o[0]);
    @(negedge clk);
    reset_end = cycle;
    reg_expect("CNT_RSP_DROPPED before any response", REG_CNT_RSP_DROPPED, 0);

    // The stray B for ID 3 while ID 1 is still owed
    u_fabric.stray_id = STRAY_OTHER_ID;
    fabric_stray_b = 1'b1;
    @(negedge clk);
    fabric_stray_b = 1'b0;
    wait (m_bvalid_i && stray_b_shown && m_bready_o);
    @(negedge clk);
    repeat (4) @(negedge clk);
    reg_expect("CNT_RSP_DROPPED after the stray B", REG_CNT_RSP_DROPPED, 1);
    expect_last_event("after the stray B", EVT_STRAY_RSP);
    reg_read(REG_IRQ_STATUS, value);
    expect_true("IRQ_STATUS RSP_DROPPED or STRAY_RSP", value[IRQ_RSP_DROPPED]);

    // The drain goes on: nothing new leaves while ID 1 is owed, though the lanes run again
    lanetime_enable = 1'b1;
    restart_checked = 1'b0;
    reg_write(REG_LANE_OFFSET, 32'(lane_offset));
    early_aw = 0;
    early_ar = 0;
    fork
      wait_running(3'b111);
      while (cycle < reset_end + 20_000 && (lane_awvalid_i[0] == 1'b0 || !lane_awready_o[0]))
        @(negedge clk);
    join
    repeat (200) begin
      @(negedge clk);
      if (m_awvalid_o) early_aw++;
      if (m_arvalid_o) early_ar++;
    end
    expect_equal("egress AW presented while ID 1 is owed", 64'(early_aw), 0);
    expect_equal("egress AR presented while ID 1 is owed", 64'(early_ar), 0);
    expect_equal("held B still held", 64'(u_fabric.held_b_count()), 1);

    // The owed B comes back and is dropped
    u_fabric.clear_b_hold_ranges();
    wait (m_bvalid_i && m_bready_o && !stray_b_shown && m_bid_i == STRAY_OWED_ID);
    @(negedge clk);
    repeat (4) @(negedge clk);
    reg_expect("CNT_RSP_DROPPED after the owed B", REG_CNT_RSP_DROPPED, 2);
    // Other units post in the same window (an OUTPUT_COMMIT of the restart, say), so the record of
    // the dropped B is looked up in the ring, not in LAST_EVENT_INFO.
    expect_ring_event("after the owed B", EVT_RSP_DROPPED, 1);

    finish_traffic(3'b111);
    for (int lane = 0; lane < LANES; lane++)
      expect_equal($sformatf("lane %0d stray responses", lane), 64'(lane_strays(lane)), 0);
    reg_expect("CNT_RSP_DROPPED at the end", REG_CNT_RSP_DROPPED, 2);
    reg_expect("CNT_NO_MAJORITY", REG_CNT_NO_MAJORITY, 0);
    expect_equal("two-rail fault indication", 64'(sup_fault_o), 64'(RAIL_HEALTHY));
  endtask


  // STRAY B IN THE FIRST CYCLE AFTER A SUPERVISOR RESET
  // A supervisor reset does not reset the egress B channel, so the stray B is timed. A first
  // reset gives the cycles from the request's fall to the first cycle after the reset, and a
  // stray B sent in the drain after it the cycles from the trigger to the B on the port. A second
  // stray is then sent to reach the port in the first cycle after a second reset, while ID 1 is
  // still owed, and is taken and posted as a stray like the first.
  task automatic send_stray_b();
    u_fabric.stray_id = STRAY_OTHER_ID;
    fabric_stray_b = 1'b1;
    @(negedge clk);
    fabric_stray_b = 1'b0;
  endtask

  task automatic test_stray_at_reset_end();
    int unsigned request_low;
    int unsigned reset_delay;
    int unsigned trigger;
    int unsigned stray_delay;
    u_fabric.add_b_hold_range(STRAY_OWED_ADDR, STRAY_OWED_ADDR + 48'hf);
    start_system(3'b111);
    while (u_fabric.held_b_count() != 1) @(negedge clk);
    repeat (20) @(negedge clk);
    lanetime_enable = 1'b0;

    supervisor_reset(12);
    request_low = cycle;
    while (u_dut.status.supervisor_reset) @(negedge clk);
    reset_delay = cycle - request_low;
    wait (lane_reset_o[0]);
    wait (!lane_reset_o[0]);
    @(negedge clk);
    trigger = cycle;
    send_stray_b();
    while (!(m_bvalid_i && stray_b_shown)) @(negedge clk);
    stray_delay = cycle - trigger;
    expect_true("stray B taken", m_bready_o);
    $display("INFO reset ends %0d cycles after the request falls, a stray B shows %0d after",
             reset_delay, stray_delay);
    expect_true("stray B can be sent before the reset ends", stray_delay <= reset_delay);
    repeat (20) @(negedge clk);

    supervisor_reset(12);
    request_low = cycle;
    fork
      begin
        while (cycle < request_low + reset_delay - stray_delay) @(negedge clk);
        send_stray_b();
      end
      while (u_dut.status.supervisor_reset) @(negedge clk);
    join
    expect_equal("first cycle after the second reset", 64'(cycle), 64'(request_low + reset_delay));
    expect_true("stray B on the port in the first cycle after the reset",
                m_bvalid_i && stray_b_shown);
    expect_true("stray B taken in the first cycle after the reset", m_bready_o);
    wait (lane_reset_o[0]);
    wait (!lane_reset_o[0]);
    repeat (4) @(negedge clk);
    // The second reset cleared the count of the first stray, and the ring keeps both records
    reg_expect("CNT_RSP_DROPPED after the second stray B", REG_CNT_RSP_DROPPED, 1);
    expect_ring_event("after the two stray B responses", EVT_STRAY_RSP, 2);

    // The owed B comes back and is dropped once the lanes run again
    lanetime_enable = 1'b1;
    restart_checked = 1'b0;
    reg_write(REG_LANE_OFFSET, 32'(lane_offset));
    wait_running(3'b111);
    u_fabric.clear_b_hold_ranges();
    wait (m_bvalid_i && m_bready_o && !stray_b_shown && m_bid_i == STRAY_OWED_ID);
    finish_traffic(3'b111);
    for (int lane = 0; lane < LANES; lane++)
      expect_equal($sformatf("lane %0d stray responses", lane), 64'(lane_strays(lane)), 0);
    reg_expect("CNT_RSP_DROPPED at the end", REG_CNT_RSP_DROPPED, 2);
    reg_expect("CNT_NO_MAJORITY", REG_CNT_NO_MAJORITY, 0);
    expect_equal("two-rail fault indication", 64'(sup_fault_o), 64'(RAIL_HEALTHY));
  endtask


  // ODD-LANE EVENT ADDRESSES
  // Four device bursts of four beats. One W beat of lane 1 inside the third burst is flipped, and
  // the event must carry the start address of that burst.
  localparam logic [AXI_ADDR_W-1:0] EVENT_BURST_BASE = DEV_BASE + 48'h1000;
  localparam int unsigned EVENT_BURSTS = 4;
  localparam int unsigned EVENT_BURST_BEATS = 4;
  localparam logic [AXI_ADDR_W-1:0] EVENT_LOAD_BASE = DEV_BASE + 48'h400;
  localparam int unsigned EVENT_LOADS = 6;

  int unsigned lane_w_taken[LANES];

  initial for (int lane = 0; lane < LANES; lane++) lane_w_taken[lane] = 0;

  always @(posedge clk)
    for (int lane = 0; lane < LANES; lane++)
      if (lane_wvalid_i[lane] && lane_wready_o[lane]) lane_w_taken[lane]++;

  // A device write first, so the epoch's OUTPUT_COMMIT event is over before the upset
  task automatic load_event_script(input logic bursts);
    int unsigned op;
    op = 0;
    script_op(op++, OP_DEV_STORE, 4'd4, DEV_BASE + 48'h200, 0, 3'd3, 0);
    script_op(op++, OP_FENCE, 0, 0, 0, 0, 0);
    script_op(op++, OP_DELAY, 0, 0, 0, 0, 16'd200);
    if (bursts) begin
      for (int unsigned burst = 0; burst < EVENT_BURSTS; burst++)
        script_op(op++, OP_DEV_BURST_WR, 4'(burst), EVENT_BURST_BASE + 48'(burst * 48'h100),
                  8'(EVENT_BURST_BEATS - 1), 3'd4, 0);
    end else begin
      for (int unsigned load = 0; load < EVENT_LOADS; load++)
        script_op(op++, OP_DEV_LOAD, 4'(load), EVENT_LOAD_BASE + 48'(load * 48'h40), 0, 3'd3, 0);
    end
    script_op(op++, OP_FENCE, 0, 0, 0, 0, 0);
  endtask

  // The watchdog's STRIKE record follows the event at once, so the event is looked up in the ring
  // and not in LAST_EVENT_INFO.
  task automatic expect_odd_event(input int lane, input logic [AXI_ADDR_W-1:0] addr);
    int unsigned head;
    ev_record_t record;
    logic uncorrectable;
    logic found;
    repeat (200) @(negedge clk);
    ev_read_head(head);
    found = 1'b0;
    for (int back = 1; back <= 8 && !found; back++) begin
      ev_ring_read((head + RING_RECORDS - back) % RING_RECORDS, record, uncorrectable);
      if (!uncorrectable && record.code == EVT_ODD_LANE) begin
        found = 1'b1;
        expect_equal("ODD_LANE record lane", 64'(record.lane), 64'(lane));
        expect_equal("ODD_LANE record address", 64'(record.addr), 64'(addr));
      end
    end
    expect_true("ODD_LANE record among the last eight in the ring", found);
  endtask

  task automatic test_odd_w_address(input int unsigned target_beat);
    int unsigned beat;
    int unsigned burst;
    int unsigned first_w;
    gap_percent = 0;
    stall_percent = 0;
    load_event_script(1'b1);
    start_system(3'b111);
    checked_lanes[1] = 1'b0;

    // The store's own beat comes first, then the bursts
    first_w = 1;
    wait (lane_w_taken[1] >= first_w + target_beat);
    g_lane[1].u_upset.beat_upset(UPSET_FLIP, CHAN_W, 0, {32'h0, 32'h0100_0000, 64'h0});
    beat = lane_w_taken[1] - 1 - first_w;
    burst = beat / EVENT_BURST_BEATS;
    $display("INFO W upset on beat %0d of burst %0d", beat % EVENT_BURST_BEATS, burst);
    expect_true("upset beat inside the bursts", burst < EVENT_BURSTS);
    expect_odd_event(1, EVENT_BURST_BASE + AXI_ADDR_W'(burst * 32'h100));
    finish_traffic(3'b111);
    expect_masked(1, 1'b1);
  endtask

  // Lane 2 drops the first device AR of the loads, so the odd lane has no beat of its own and
  // the event must carry the address that lanes 0 and 1 agree on.
  task automatic test_odd_ar_drop_address();
    load_event_script(1'b0);
    start_system(3'b111);
    checked_lanes[2] = 1'b0;
    lane_unchecked[2] = 1'b1;
    g_lane[2].u_upset.beat_upset(UPSET_DROP, CHAN_AR, 0, '0);
    expect_true("dropped AR is a script load", g_lane[2].u_upset.fired_addr == EVENT_LOAD_BASE);
    expect_odd_event(2, g_lane[2].u_upset.fired_addr);
    finish_traffic(3'b111);
    expect_masked(2, 1'b1);
  endtask


  // TMR COPIES OF THE RESPONSE MERGE
  // One copy of the R issue register and then one of the B issue register are flipped. Each
  // disagreement must be counted.
  task automatic test_merge_copy_upset();
    logic [APB_DATA_W-1:0] previous;
    logic [APB_DATA_W-1:0] current;
    start_system(3'b111);
    repeat (500) @(negedge clk);
    reg_read(REG_CNT_TMR_CORRECTED, previous);
    expect_equal("CNT_TMR_CORRECTED before the upsets", 64'(previous), 0);
    u_dut.u_resp_merge.u_r_issue.g_copy[1].u_copy.copy_q[0] =
        !u_dut.u_resp_merge.u_r_issue.g_copy[1].u_copy.copy_q[0];
    repeat (20) @(negedge clk);
    reg_read(REG_CNT_TMR_CORRECTED, current);
    expect_true("CNT_TMR_CORRECTED counts the R issue copy", current > previous);
    previous = current;
    u_dut.u_resp_merge.u_b_issue.g_copy[2].u_copy.copy_q[0] =
        !u_dut.u_resp_merge.u_b_issue.g_copy[2].u_copy.copy_q[0];
    repeat (20) @(negedge clk);
    reg_read(REG_CNT_TMR_CORRECTED, current);
    expect_true("CNT_TMR_CORRECTED counts the B issue copy", current > previous);
    reg_read(REG_IRQ_STATUS, current);
    expect_true("IRQ_STATUS TMR copy corrected", current[IRQ_TMR]);
    finish_traffic(3'b111);
    expect_equal("two-rail fault indication", 64'(sup_fault_o), 64'(RAIL_HEALTHY));
    expect_clean_counters();
  endtask


  // EGRESS FROZEN
  // Egress READY stays low while the lanes issue device traffic, so a channel fills up to its
  // bound: 8 beats granted or waiting in front of the egress release stage, plus the presented
  // beat and the one waiting behind it in the egress port. Device beats taken by lane 0 and not
  // yet accepted on the egress port are counted while the port is frozen.
  localparam int unsigned FROZEN_CYCLES = 3000;
  localparam int unsigned FROZEN_BOUND = 8 + 2;

  int unsigned frozen_most[CHANNELS];
  logic frozen_on;

  initial begin
    frozen_on = 1'b0;
    for (int channel = 0; channel < CHANNELS; channel++) frozen_most[channel] = 0;
  end

  always @(negedge clk) begin
    if (frozen_on) begin
      for (int channel = 0; channel < CHANNELS; channel++)
        if (mixed_device.beats[channel] - mixed_accepted[channel] > frozen_most[channel])
          frozen_most[channel] = mixed_device.beats[channel] - mixed_accepted[channel];
    end
  end

  // FREEZE TRACE
  // With +frozen_trace, lane 0's program counter, the operation it waits on and its read slots
  // are printed whenever the program counter moves or an AR is taken while the port is frozen.
  localparam int unsigned FROZEN_OP_W = 4 + AXI_ID_W + AXI_ADDR_W + AXI_LEN_W + AXI_SIZE_W +
      AXI_BURST_W + 3 * 4 + 16 + 1;  // packed operation of the lane model, kind first

  logic frozen_trace;
  logic [63:0] frozen_trace_pc;

  initial begin
    frozen_trace = $test$plusargs("frozen_trace");
    frozen_trace_pc = '1;
  end

  always @(negedge clk) begin
    if (frozen_trace && frozen_on) begin
      if (g_lane[0].u_core.pc != frozen_trace_pc || (lane_arvalid_i[0] && lane_arready_o[0])) begin
        logic [FROZEN_OP_W-1:0] op;
        int unsigned reads_open;
        op = g_lane[0].u_core.decode(g_lane[0].u_core.pc);
        reads_open = 0;
        for (int slot = 0; slot < MAX_OUTSTANDING; slot++)
          if (g_lane[0].u_core.reads[slot].valid) reads_open++;
        $display("FROZEN cycle=%0d pc=%0d op=%0d addr=%h fill_pending=%0d reads=%0d writes+reads=%0d ar_queue=%0d ar_taken=%0d ar_in_flight=%0d",
                 cycle, g_lane[0].u_core.pc, op[FROZEN_OP_W-1-:4],
                 op[FROZEN_OP_W-5-AXI_ID_W-:AXI_ADDR_W], g_lane[0].u_core.fill_pending, reads_open,
                 g_lane[0].u_core.outstanding_count(), g_lane[0].u_core.ar_queue.size(),
                 lane_arvalid_i[0] && lane_arready_o[0],
                 mixed_device.beats[CHAN_AR] - mixed_accepted[CHAN_AR]);
        frozen_trace_pc = g_lane[0].u_core.pc;
      end
    end
  end

  task automatic freeze_egress(input logic [2:0] channels, input channel_e measured);
    for (int channel = 0; channel < CHANNELS; channel++) frozen_most[channel] = 0;
    fabric_freeze = channels;
    frozen_on = 1'b1;
    repeat (FROZEN_CYCLES) @(negedge clk);
    frozen_on = 1'b0;
    fabric_freeze = '0;
    $display("INFO %s device beats taken and not accepted while frozen: %0d", measured.name(),
             frozen_most[measured]);
    expect_true($sformatf("%s beats in flight while frozen at most %0d", measured.name(),
                          FROZEN_BOUND), frozen_most[measured] <= FROZEN_BOUND);
    expect_equal($sformatf("%s bound reached while frozen", measured.name()),
                 64'(frozen_most[measured]), 64'(FROZEN_BOUND));
  endtask

  // The lanes run device accesses drawn from the seed, with no cached access and no fence while
  // the port is frozen. A random program can stall on a line fill from external memory or on a
  // fence before it hands over ten reads, and then the bound is never reached. Each block holds
  // 12 reads and 12 writes, below the lane model's 16 open reads and 16 open writes, so every
  // request of the block is handed over without waiting for a response.
  localparam int unsigned FROZEN_BLOCK = 12;

  task automatic frozen_block(inout int unsigned op);
    logic [1:0] kinds[$];
    for (int unsigned count = 0; count < FROZEN_BLOCK; count++) begin
      kinds.push_back(2'($urandom_range(1)));
      kinds.push_back(2'(2 + $urandom_range(1)));
    end
    kinds.shuffle();
    foreach (kinds[index]) begin
      logic [AXI_ID_W-1:0] id;
      logic [AXI_LEN_W-1:0] len;
      logic [AXI_ADDR_W-1:0] burst_addr;
      id = AXI_ID_W'($urandom_range(AXI_IDS - 1));
      len = AXI_LEN_W'($urandom_range(7));
      burst_addr = DEV_BASE + 48'h1000 + AXI_ADDR_W'($urandom_range(255 - int'(len)) * 16);
      case (kinds[index])
        2'd0: script_op(op++, OP_DEV_LOAD, id, DEV_BASE + AXI_ADDR_W'($urandom_range(511) * 8), 0,
                        3'd3, 0);
        2'd1: script_op(op++, OP_DEV_BURST_RD, id, burst_addr, len, 3'd4, 0);
        2'd2: script_op(op++, OP_DEV_STORE, id, DEV_BASE + AXI_ADDR_W'($urandom_range(511) * 8), 0,
                        3'($urandom_range(2, 3)), 0);
        default: script_op(op++, OP_DEV_BURST_WR, id, burst_addr, len, 3'd4, 0);
      endcase
    end
  endtask

  // The first block starts after the whole port is frozen and the second after W alone is.
  task automatic load_frozen_script();
    int unsigned op;
    void'($urandom(seed));
    op = 0;
    script_op(op++, OP_DELAY, 0, 0, 0, 0, 16'd600);
    frozen_block(op);
    script_op(op++, OP_FENCE, 0, 0, 0, 0, 0);
    script_op(op++, OP_DELAY, 0, 0, 0, 0, 16'd1500);
    frozen_block(op);
    script_op(op++, OP_FENCE, 0, 0, 0, 0, 0);
  endtask

  // AR and then W fill up. AW is not measured, because the lane model does not run ahead with
  // write addresses while its W beats wait.
  task automatic test_egress_frozen();
    power_on_reset(10);
    configure_after_reset();
    mixed_on = 1'b1;
    wait_running(3'b111);
    repeat (300) @(negedge clk);
    freeze_egress(3'b111, CHAN_AR);
    repeat (500) @(negedge clk);
    freeze_egress(3'b010, CHAN_W);
    finish_traffic(3'b111);
    mixed_on = 1'b0;
    expect_equal("W beats with no AW before them", 64'(mixed_w_orphans), 0);
    expect_clean_counters();
  endtask


  // READS OVER THE OUTSTANDING LIMIT
  // Every lane hands over 32 SRAM read bursts of 256 beats that its own model never issued, in
  // the same lane-relative cycles, so a full majority keeps more than 16 reads outstanding. The
  // 17th voted read must wait for an order entry, the lane FIFOs fill behind it and AR READY
  // falls, and every burst is still answered in full.
  localparam int unsigned EXTRA_READS = 32;
  localparam logic [AXI_ADDR_W-1:0] EXTRA_READ_BASE = SRAM_BASE + 48'h8000;

  int unsigned extra_ready_low;  // cycles lane 0 waited for AR READY with an extra read shown
  int unsigned extra_bursts_done;

  task automatic force_extra_ar(input int lane, input int unsigned item);
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    id = AXI_ID_W'(item % AXI_IDS);
    addr = EXTRA_READ_BASE + AXI_ADDR_W'(item % 8) * 48'h1000;
    case (lane)
      0: begin
        force g_lane[0].u_core.arvalid_o = 1'b1;
        force g_lane[0].u_core.arid_o = id;
        force g_lane[0].u_core.araddr_o = addr;
        force g_lane[0].u_core.arlen_o = 8'd255;
        force g_lane[0].u_core.arsize_o = 3'd4;
        force g_lane[0].u_core.arburst_o = BURST_INCR;
      end
      1: begin
        force g_lane[1].u_core.arvalid_o = 1'b1;
        force g_lane[1].u_core.arid_o = id;
        force g_lane[1].u_core.araddr_o = addr;
        force g_lane[1].u_core.arlen_o = 8'd255;
        force g_lane[1].u_core.arsize_o = 3'd4;
        force g_lane[1].u_core.arburst_o = BURST_INCR;
      end
      default: begin
        force g_lane[2].u_core.arvalid_o = 1'b1;
        force g_lane[2].u_core.arid_o = id;
        force g_lane[2].u_core.araddr_o = addr;
        force g_lane[2].u_core.arlen_o = 8'd255;
        force g_lane[2].u_core.arsize_o = 3'd4;
        force g_lane[2].u_core.arburst_o = BURST_INCR;
      end
    endcase
  endtask

  // A released variable keeps its forced value until the lane model next assigns it, so VALID is
  // forced low first. Otherwise the last extra read is shown again for one cycle.
  task automatic release_extra_ar(input int lane);
    case (lane)
      0: begin
        force g_lane[0].u_core.arvalid_o = 1'b0;
        release g_lane[0].u_core.arvalid_o;
        release g_lane[0].u_core.arid_o;
        release g_lane[0].u_core.araddr_o;
        release g_lane[0].u_core.arlen_o;
        release g_lane[0].u_core.arsize_o;
        release g_lane[0].u_core.arburst_o;
      end
      1: begin
        force g_lane[1].u_core.arvalid_o = 1'b0;
        release g_lane[1].u_core.arvalid_o;
        release g_lane[1].u_core.arid_o;
        release g_lane[1].u_core.araddr_o;
        release g_lane[1].u_core.arlen_o;
        release g_lane[1].u_core.arsize_o;
        release g_lane[1].u_core.arburst_o;
      end
      default: begin
        force g_lane[2].u_core.arvalid_o = 1'b0;
        release g_lane[2].u_core.arvalid_o;
        release g_lane[2].u_core.arid_o;
        release g_lane[2].u_core.araddr_o;
        release g_lane[2].u_core.arlen_o;
        release g_lane[2].u_core.arsize_o;
        release g_lane[2].u_core.arburst_o;
      end
    endcase
  endtask

  // READY changes only at clock edges, so the value seen at the negative edge is the one the
  // handshake at the next rising edge uses.
  task automatic inject_extra_reads(input int lane, input int unsigned start);
    int unsigned item;
    item = 0;
    while (cycle < start + offset_of[lane]) @(negedge clk);
    while (item < EXTRA_READS) begin
      force_extra_ar(lane, item);
      if (lane_arready_o[lane]) item++;
      else if (lane == 0) extra_ready_low++;
      @(negedge clk);
    end
    release_extra_ar(lane);
  endtask

  always @(posedge clk)
    if (lane_rvalid_o[0] && lane_rlast_o[0] && lane_rresp_o[0] == RESP_OKAY)
      extra_bursts_done <= extra_bursts_done + 1;

  task automatic test_over_limit();
    int unsigned start;
    extra_ready_low = 0;
    extra_bursts_done = 0;
    start_system(3'b111);
    checked_lanes = '0;
    repeat (20) @(negedge clk);
    start = cycle;
    fork
      inject_extra_reads(0, start);
      inject_extra_reads(1, start);
      inject_extra_reads(2, start);
    join
    $display("INFO lane 0 waited %0d cycles for AR READY", extra_ready_low);
    while (extra_bursts_done < EXTRA_READS && cycle < start + 40_000) @(negedge clk);
    expect_equal("extra read bursts answered in full with OKAY", 64'(extra_bursts_done),
                 64'(EXTRA_READS));
    expect_true("AR READY low while over the limit", extra_ready_low != 0);
    finish_traffic(3'b111);
    expect_clean_counters();
  endtask


  // WRITES OVER THE OUTSTANDING LIMIT
  // Every lane hands over SRAM write bursts that its own model never issued, with the AW stream
  // running ahead of the W beats, in the same lane-relative cycles, so a full majority keeps
  // more than 16 writes open. A voted AW must then wait for room, AW READY falls, and every
  // burst must still be written into its own slot and answered with one OKAY B. The seed chooses
  // the number of bursts, their lengths, IDs and slots.
  localparam int unsigned EXTRA_WRITES_MAX = 40;
  localparam int unsigned EXTRA_WRITE_SLOTS = 64;
  localparam int unsigned EXTRA_SLOT_BYTES = 256;  // a burst fills at most half its slot
  localparam logic [AXI_ADDR_W-1:0] EXTRA_WRITE_BASE = SRAM_BASE + 48'h1_0000;

  int unsigned extra_writes;
  logic [AXI_ID_W-1:0] extra_write_id[EXTRA_WRITES_MAX];
  int unsigned extra_write_beats[EXTRA_WRITES_MAX];
  int unsigned extra_write_slot[EXTRA_WRITES_MAX];
  int unsigned extra_aw_ready_low;  // cycles lane 0 waited for AW READY with an extra AW shown
  int unsigned extra_b_okay[LANES];
  int unsigned extra_b_other[LANES];
  int unsigned extra_open;  // lane 0 AW handshakes less B responses
  int unsigned extra_open_most;

  function automatic logic [AXI_DATA_W-1:0] extra_write_data(input int unsigned burst,
                                                             input int unsigned beat);
    return {32'h5752_4c4d ^ seed, 32'(burst), 32'(beat), ~32'(burst * 16 + beat)};
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] extra_write_addr(input int unsigned burst);
    return EXTRA_WRITE_BASE + AXI_ADDR_W'(extra_write_slot[burst] * EXTRA_SLOT_BYTES);
  endfunction

  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_bvalid_o[lane] && lane_bready_i[lane]) begin
        if (lane_bresp_o[lane] == RESP_OKAY) extra_b_okay[lane] <= extra_b_okay[lane] + 1;
        else extra_b_other[lane] <= extra_b_other[lane] + 1;
      end
    end
    if (lane_awvalid_i[0] && lane_awready_o[0] && !(lane_bvalid_o[0] && lane_bready_i[0])) begin
      extra_open <= extra_open + 1;
      if (extra_open + 1 > extra_open_most) extra_open_most <= extra_open + 1;
    end else if (!(lane_awvalid_i[0] && lane_awready_o[0]) && lane_bvalid_o[0] && lane_bready_i[0] &&
                 extra_open != 0) begin
      extra_open <= extra_open - 1;
    end
  end

  task automatic force_extra_aw(input int lane, input int unsigned burst);
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0] len;
    id = extra_write_id[burst];
    addr = extra_write_addr(burst);
    len = AXI_LEN_W'(extra_write_beats[burst] - 1);
    case (lane)
      0: begin
        force g_lane[0].u_core.awvalid_o = 1'b1;
        force g_lane[0].u_core.awid_o = id;
        force g_lane[0].u_core.awaddr_o = addr;
        force g_lane[0].u_core.awlen_o = len;
        force g_lane[0].u_core.awsize_o = 3'd4;
        force g_lane[0].u_core.awburst_o = BURST_INCR;
      end
      1: begin
        force g_lane[1].u_core.awvalid_o = 1'b1;
        force g_lane[1].u_core.awid_o = id;
        force g_lane[1].u_core.awaddr_o = addr;
        force g_lane[1].u_core.awlen_o = len;
        force g_lane[1].u_core.awsize_o = 3'd4;
        force g_lane[1].u_core.awburst_o = BURST_INCR;
      end
      default: begin
        force g_lane[2].u_core.awvalid_o = 1'b1;
        force g_lane[2].u_core.awid_o = id;
        force g_lane[2].u_core.awaddr_o = addr;
        force g_lane[2].u_core.awlen_o = len;
        force g_lane[2].u_core.awsize_o = 3'd4;
        force g_lane[2].u_core.awburst_o = BURST_INCR;
      end
    endcase
  endtask

  task automatic release_extra_aw(input int lane);
    case (lane)
      0: begin
        force g_lane[0].u_core.awvalid_o = 1'b0;
        release g_lane[0].u_core.awvalid_o;
        release g_lane[0].u_core.awid_o;
        release g_lane[0].u_core.awaddr_o;
        release g_lane[0].u_core.awlen_o;
        release g_lane[0].u_core.awsize_o;
        release g_lane[0].u_core.awburst_o;
      end
      1: begin
        force g_lane[1].u_core.awvalid_o = 1'b0;
        release g_lane[1].u_core.awvalid_o;
        release g_lane[1].u_core.awid_o;
        release g_lane[1].u_core.awaddr_o;
        release g_lane[1].u_core.awlen_o;
        release g_lane[1].u_core.awsize_o;
        release g_lane[1].u_core.awburst_o;
      end
      default: begin
        force g_lane[2].u_core.awvalid_o = 1'b0;
        release g_lane[2].u_core.awvalid_o;
        release g_lane[2].u_core.awid_o;
        release g_lane[2].u_core.awaddr_o;
        release g_lane[2].u_core.awlen_o;
        release g_lane[2].u_core.awsize_o;
        release g_lane[2].u_core.awburst_o;
      end
    endcase
  endtask

  task automatic force_extra_w(input int lane, input logic [AXI_DATA_W-1:0] data,
                               input logic last);
    case (lane)
      0: begin
        force g_lane[0].u_core.wvalid_o = 1'b1;
        force g_lane[0].u_core.wdata_o = data;
        force g_lane[0].u_core.wstrb_o = '1;
        force g_lane[0].u_core.wlast_o = last;
      end
      1: begin
        force g_lane[1].u_core.wvalid_o = 1'b1;
        force g_lane[1].u_core.wdata_o = data;
        force g_lane[1].u_core.wstrb_o = '1;
        force g_lane[1].u_core.wlast_o = last;
      end
      default: begin
        force g_lane[2].u_core.wvalid_o = 1'b1;
        force g_lane[2].u_core.wdata_o = data;
        force g_lane[2].u_core.wstrb_o = '1;
        force g_lane[2].u_core.wlast_o = last;
      end
    endcase
  endtask

  task automatic release_extra_w(input int lane);
    case (lane)
      0: begin
        force g_lane[0].u_core.wvalid_o = 1'b0;
        release g_lane[0].u_core.wvalid_o;
        release g_lane[0].u_core.wdata_o;
        release g_lane[0].u_core.wstrb_o;
        release g_lane[0].u_core.wlast_o;
      end
      1: begin
        force g_lane[1].u_core.wvalid_o = 1'b0;
        release g_lane[1].u_core.wvalid_o;
        release g_lane[1].u_core.wdata_o;
        release g_lane[1].u_core.wstrb_o;
        release g_lane[1].u_core.wlast_o;
      end
      default: begin
        force g_lane[2].u_core.wvalid_o = 1'b0;
        release g_lane[2].u_core.wvalid_o;
        release g_lane[2].u_core.wdata_o;
        release g_lane[2].u_core.wstrb_o;
        release g_lane[2].u_core.wlast_o;
      end
    endcase
  endtask

  task automatic inject_extra_aw(input int lane, input int unsigned start);
    int unsigned burst;
    burst = 0;
    while (cycle < start + offset_of[lane]) @(negedge clk);
    while (burst < extra_writes) begin
      force_extra_aw(lane, burst);
      if (lane_awready_o[lane]) burst++;
      else if (lane == 0) extra_aw_ready_low++;
      @(negedge clk);
    end
    release_extra_aw(lane);
  endtask

  task automatic inject_extra_w(input int lane, input int unsigned start);
    int unsigned burst;
    int unsigned beat;
    burst = 0;
    beat = 0;
    while (cycle < start + offset_of[lane]) @(negedge clk);
    while (burst < extra_writes) begin
      force_extra_w(lane, extra_write_data(burst, beat), beat + 1 == extra_write_beats[burst]);
      if (lane_wready_o[lane]) begin
        beat++;
        if (beat == extra_write_beats[burst]) begin
          burst++;
          beat = 0;
        end
      end
      @(negedge clk);
    end
    release_extra_w(lane);
  endtask

  // Every beat of a slot up to the burst length holds the burst's data, and the rest of the
  // slot keeps the zero codewords of the power-on fill.
  function automatic int unsigned extra_slot_mismatches(input int unsigned burst);
    int unsigned mismatches;
    mismatches = 0;
    for (int unsigned beat = 0; beat < EXTRA_SLOT_BYTES / 16; beat++) begin
      logic [AXI_DATA_W-1:0] expected;
      logic [AXI_DATA_W-1:0] seen;
      logic [AXI_ADDR_W-1:0] addr;
      addr = extra_write_addr(burst) + AXI_ADDR_W'(beat * 16);
      expected = beat < extra_write_beats[burst] ? extra_write_data(burst, beat) : '0;
      for (int unsigned data_bit = 0; data_bit < AXI_DATA_W; data_bit++)
        seen[data_bit] = sram_bit(addr, data_bit);
      if (seen != expected) begin
        mismatches++;
        if (mismatches <= 2)
          $display("INFO burst %0d beat %0d at %h: expected %h seen %h", burst, beat, addr,
                   expected, seen);
      end
    end
    return mismatches;
  endfunction

  task automatic test_writes_over_limit();
    int unsigned slots[EXTRA_WRITE_SLOTS];
    int unsigned start;
    int unsigned mismatches;
    int unsigned beats;
    int unsigned gate_waits_before;
    void'($urandom(seed));
    extra_writes = 24 + $urandom % (EXTRA_WRITES_MAX - 24 + 1);
    for (int unsigned slot = 0; slot < EXTRA_WRITE_SLOTS; slot++) slots[slot] = slot;
    for (int unsigned slot = EXTRA_WRITE_SLOTS - 1; slot > 0; slot--) begin
      int unsigned other;
      int unsigned swap;
      other = $urandom % (slot + 1);
      swap = slots[slot];
      slots[slot] = slots[other];
      slots[other] = swap;
    end
    beats = 0;
    for (int unsigned burst = 0; burst < extra_writes; burst++) begin
      extra_write_id[burst] = AXI_ID_W'($urandom);
      extra_write_beats[burst] = 1 + $urandom % 8;
      extra_write_slot[burst] = slots[burst];
      beats += extra_write_beats[burst];
    end
    $display("INFO extra writes: %0d bursts, %0d beats, first bursts id/beats/slot %0d/%0d/%0d %0d/%0d/%0d %0d/%0d/%0d",
             extra_writes, beats, extra_write_id[0], extra_write_beats[0], extra_write_slot[0],
             extra_write_id[1], extra_write_beats[1], extra_write_slot[1], extra_write_id[2],
             extra_write_beats[2], extra_write_slot[2]);

    extra_aw_ready_low = 0;
    extra_open = 0;
    extra_open_most = 0;
    start_system(3'b111);
    checked_lanes = '0;
    repeat (20) @(negedge clk);
    for (int lane = 0; lane < LANES; lane++) begin
      extra_b_okay[lane] = 0;
      extra_b_other[lane] = 0;
    end
    start = cycle;
    gate_waits_before = u_dut.u_router.u_router_sva.aw_waits_over_limit;
    fork
      inject_extra_aw(0, start);
      inject_extra_aw(1, start);
      inject_extra_aw(2, start);
      inject_extra_w(0, start);
      inject_extra_w(1, start);
      inject_extra_w(2, start);
    join
    while (extra_b_okay[2] + extra_b_other[2] < extra_writes && cycle < start + 40_000)
      @(negedge clk);
    repeat (200) @(negedge clk);
    $display("INFO lane 0 kept up to %0d writes open and waited %0d cycles for AW READY",
             extra_open_most, extra_aw_ready_low);
    $display("INFO voted AWs waited %0d cycles with the router checker's write-side gate closed",
             u_dut.u_router.u_router_sva.aw_waits_over_limit - gate_waits_before);
    expect_true("a majority of lanes over 16 open writes", extra_open_most > MAX_OUTSTANDING);
    expect_true("AW READY low while over the limit", extra_aw_ready_low != 0);
    expect_true("voted AW held back with the router checker's write-side gate closed",
                u_dut.u_router.u_router_sva.aw_waits_over_limit != gate_waits_before);
    for (int lane = 0; lane < LANES; lane++) begin
      expect_equal($sformatf("lane %0d OKAY B responses", lane), 64'(extra_b_okay[lane]),
                   64'(extra_writes));
      expect_equal($sformatf("lane %0d other B responses", lane), 64'(extra_b_other[lane]), 0);
    end
    mismatches = 0;
    for (int unsigned burst = 0; burst < extra_writes; burst++)
      mismatches += extra_slot_mismatches(burst);
    expect_equal("SRAM beats unlike the bursts written", 64'(mismatches), 0);
    finish_traffic(3'b111);
    expect_clean_counters();
  endtask


  // TEST TABLE
  task automatic run_mixed_test(input string name, output logic found);
    found = 1'b1;
    case (name)
      "mixed_traffic": begin
        gap_percent = 5;
        fabric_latency = 4;
        fabric_jitter = 8;
        if (!$value$plusargs("insns=%d", insn_limit)) insn_limit = MIXED_INSNS;
        cycle_limit = 4_000_000;
        test_mixed();
      end
      "stray_per_id": begin
        profile = PROFILE_SCRIPT;
        load_stray_script();
        test_stray_per_id();
      end
      "stray_at_reset_end": begin
        profile = PROFILE_SCRIPT;
        load_stray_script();
        test_stray_at_reset_end();
      end
      "odd_w_address": begin
        profile = PROFILE_SCRIPT;
        test_odd_w_address(10);
      end
      "odd_ar_drop_address": begin
        profile = PROFILE_SCRIPT;
        test_odd_ar_drop_address();
      end
      "merge_copy_upset": test_merge_copy_upset();
      "reads_over_limit": begin
        profile = PROFILE_SCRIPT;
        script_op(0, OP_DELAY, 0, 0, 0, 0, 16'd30000);
        script_op(1, OP_FENCE, 0, 0, 0, 0, 0);
        test_over_limit();
      end
      "writes_over_limit": begin
        profile = PROFILE_SCRIPT;
        script_op(0, OP_DELAY, 0, 0, 0, 0, 16'd30000);
        script_op(1, OP_FENCE, 0, 0, 0, 0, 0);
        test_writes_over_limit();
      end
      "egress_frozen": begin
        profile = PROFILE_SCRIPT;
        load_frozen_script();
        test_egress_frozen();
      end
      default: found = 1'b0;
    endcase
  endtask
