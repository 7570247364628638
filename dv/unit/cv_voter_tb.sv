// Unit testbench of the request path: three lane ingresses and the voter.
module cv_voter_tb;
  import cv_pkg::*;

  localparam int unsigned AR_BEATS = 160;
  localparam int unsigned AW_BURSTS = 48;
  localparam int unsigned MAX_BURST_BEATS = 4;
  localparam int unsigned W_BEATS_MAX = AW_BURSTS * MAX_BURST_BEATS;
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned NO_FAULT = 32'hffff_ffff;
  localparam int unsigned SLOT_AR_INDEX = 2;
  localparam int unsigned SLOT_AW_INDEX = 0;
  localparam int unsigned SLOT_W_INDEX = 1;

  typedef struct packed {
    axi_ax_t    beat;
    logic [1:0] gap;
  } ax_item_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
    logic [1:0]            gap;
  } w_item_t;

  logic clk;
  logic rst_n;
  logic sram_ready;
  int unsigned cycle;
  int unsigned errors;

  // PROGRAM SHARED BY THE LANES
  ax_item_t ar_program[AR_BEATS];
  ax_item_t aw_program[AW_BURSTS];
  w_item_t w_program[W_BEATS_MAX];
  int unsigned w_beats;

  // FAULT KNOBS
  int unsigned corrupt_ar_lane;
  int unsigned corrupt_ar_index;
  logic [LANES-1:0] corrupt_w_lanes;
  int unsigned corrupt_w_index;
  int unsigned skip_ar_lane;
  int unsigned skip_ar_index;
  logic sink_backpressure;
  logic sink_stall;
  int unsigned ready_seed;

  // UNIT INTERFACES
  cv_lanetime_if lanetime ();
  cv_cfg_if cfg ();
  cv_lane_req_if lane_req[LANES] ();
  cv_lane_mon_if lane_mon[LANES] ();
  cv_req_if voted ();
  cv_route_if route ();
  cv_finish_if finish ();
  cv_seq_ctl_if seq_ctl ();
  cv_event_if #(.SLOTS(LANES)) voter_events ();
  cv_inject_if inject ();

  // INJECTION REQUESTS
  // The arm is dropped after a fired pulse, as the register file drops it.
  logic beat_arm;
  logic [LANE_W-1:0] beat_lane;
  channel_e beat_channel;
  logic [INJECT_WORD_W-1:0] beat_word;
  logic [INJECT_MASK_W-1:0] beat_mask;
  logic heartbeat_start;
  logic [LANE_W-1:0] heartbeat_lane;
  logic [INJECT_CYCLES_W-1:0] heartbeat_cycles;
  int unsigned fired_pulses[LANES];
  logic [LANES-1:0][HEARTBEAT_W-1:0] mon_heartbeat;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_mon_heartbeat
    assign mon_heartbeat[lane] = lane_mon[lane].heartbeat;
  end

  assign inject.beat_arm = beat_arm;
  assign inject.beat_lane = beat_lane;
  assign inject.beat_channel = beat_channel;
  assign inject.beat_word = beat_word;
  assign inject.beat_mask = beat_mask;
  assign inject.heartbeat_start = heartbeat_start;
  assign inject.heartbeat_lane = heartbeat_lane;
  assign inject.heartbeat_cycles = heartbeat_cycles;

  always @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (inject.beat_fired[lane]) begin
        fired_pulses[lane]++;
        beat_arm <= 1'b0;
      end
    end
  end

  logic hold;
  logic voter_corrected;

  // TMR CORRECTION FLAG
  // The flag must stay low unless a test has just flipped a copy
  logic copy_flipped;
  int unsigned corrected_cycles;
  int unsigned flag_errors;  // added to the errors at the end

  always @(posedge clk) begin
    if (rst_n && voter_corrected) begin
      corrected_cycles++;
      if (!copy_flipped) begin
        $display("ERROR: correction flag high at cycle %0d with no copy upset", cycle);
        flag_errors++;
      end
    end
  end

  // LANE PORTS
  logic [LANES-1:0] awvalid;
  logic [LANES-1:0] awready;
  axi_ax_t [LANES-1:0] aw;
  logic [LANES-1:0] wvalid;
  logic [LANES-1:0] wready;
  logic [LANES-1:0][AXI_DATA_W-1:0] wdata;
  logic [LANES-1:0][AXI_STRB_W-1:0] wstrb;
  logic [LANES-1:0] wlast;
  logic [LANES-1:0] arvalid;
  logic [LANES-1:0] arready;
  axi_ax_t [LANES-1:0] ar;
  logic [LANES-1:0] halted;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // UNITS UNDER TEST
  for (genvar lane = 0; lane < LANES; lane++) begin : g_ingress
    cv_lane_ingress #(
        .LANE(lane)
    ) u_ingress (
        .clk              (clk),
        .rst_ni           (rst_n),
        .rst_gate_ni      (rst_n),
        .lanetime         (lanetime),
        .req              (lane_req[lane]),
        .mon              (lane_mon[lane]),
        .inject           (inject),
        .beat_fired_o     (inject.beat_fired[lane]),
        .awvalid_i        (awvalid[lane]),
        .awready_o        (awready[lane]),
        .awid_i           (aw[lane].id),
        .awaddr_i         (aw[lane].addr),
        .awlen_i          (aw[lane].len),
        .awsize_i         (aw[lane].size),
        .awburst_i        (aw[lane].burst),
        .awlock_i         (aw[lane].lock),
        .awcache_i        (aw[lane].cache),
        .awprot_i         (aw[lane].prot),
        .awqos_i          (aw[lane].qos),
        .wvalid_i         (wvalid[lane]),
        .wready_o         (wready[lane]),
        .wdata_i          (wdata[lane]),
        .wstrb_i          (wstrb[lane]),
        .wlast_i          (wlast[lane]),
        .arvalid_i        (arvalid[lane]),
        .arready_o        (arready[lane]),
        .arid_i           (ar[lane].id),
        .araddr_i         (ar[lane].addr),
        .arlen_i          (ar[lane].len),
        .arsize_i         (ar[lane].size),
        .arburst_i        (ar[lane].burst),
        .arlock_i         (ar[lane].lock),
        .arcache_i        (ar[lane].cache),
        .arprot_i         (ar[lane].prot),
        .arqos_i          (ar[lane].qos),
        .rready_i         (1'b1),
        .bready_i         (1'b1),
        .heartbeat_i      (32'(cycle)),
        .halted_i         (halted[lane]),
        .state_rsp_valid_i(1'b0),
        .state_rsp_rdata_i('0)
    );
  end

  cv_voter u_voter (
      .clk            (clk),
      .rst_ni         (rst_n),
      .lanetime       (lanetime),
      .lane_req       (lane_req),
      .voted          (voted),
      .route          (route),
      .finish         (finish),
      .events         (voter_events),
      .hold_o         (hold),
      .tmr_corrected_o(voter_corrected)
  );

  // LANE TIME
  // The bench stands in for the sequencer's boot: lane reset, wait for halted lanes and the SRAM,
  // one restart, and retirement at once when an enable bit clears.
  localparam int unsigned BOOT_SETTLE = LANE_RESET_CYCLES + 2 * (MAX_OFFSET + 1);

  int unsigned boot_count;
  logic [OFFSET_W-1:0] start_skew;

  always_comb begin
    start_skew = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (cfg.lane_enable[lane] && cfg.lane_offset[lane] > start_skew) begin
        start_skew = cfg.lane_offset[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      boot_count <= 0;
      lanetime.offset <= {2'd2, 2'd1, 2'd0};
      lanetime.skew <= 2'd2;
      lanetime.vote_mask <= '1;
      lanetime.running <= 1'b0;
      lanetime.grant_enable <= 1'b0;
      lanetime.restart <= 1'b0;
      seq_ctl.halt <= 1'b1;
      seq_ctl.lane_reset <= '1;
    end else begin
      lanetime.restart <= 1'b0;
      if (!lanetime.running) begin
        if (boot_count < BOOT_SETTLE) boot_count <= boot_count + 1;
        seq_ctl.lane_reset <= (boot_count + 1 < LANE_RESET_CYCLES) ? '1 : ~cfg.lane_enable;
        if (boot_count == BOOT_SETTLE && sram_ready &&
            (halted & cfg.lane_enable) == cfg.lane_enable) begin
          lanetime.offset <= cfg.lane_offset;
          lanetime.skew <= start_skew;
          lanetime.vote_mask <= cfg.lane_enable;
          lanetime.running <= 1'b1;
          lanetime.grant_enable <= 1'b1;
          lanetime.restart <= 1'b1;
          seq_ctl.halt <= 1'b0;
          seq_ctl.lane_reset <= ~cfg.lane_enable;
        end
      end else begin
        lanetime.vote_mask <= lanetime.vote_mask & cfg.lane_enable;
        seq_ctl.lane_reset <= ~(lanetime.vote_mask & cfg.lane_enable);
      end
    end
  end

  assign lanetime.dmr = ($countones(lanetime.vote_mask) == 2);
  assign lanetime.draining = 1'b0;

  // REFERENCE CHECK BITS
  // Written from the code definition: data bit j sits at the j-th position that is not a power of
  // two, check bit k covers the positions with bit k set, and bit 8 is overall parity.
  function automatic ecc_check_t reference_check(logic [AXI_DATA_W-1:0] data);
    ecc_check_t check;
    int unsigned position;
    logic parity;
    check = '0;
    parity = 1'b0;
    position = 2;
    for (int unsigned bit_index = 0; bit_index < AXI_DATA_W; bit_index++) begin
      position++;
      while ((position & (position - 1)) == 0) position++;
      for (int unsigned k = 0; k < 8; k++) begin
        if (position[k]) check[k] ^= data[bit_index];
      end
      parity ^= data[bit_index];
    end
    check[8] = parity ^ (^check[7:0]);
    return check;
  endfunction

  // LANE MODELS
  // Every lane runs the same program in its own lane time: halt and reset reach lane i O_i
  // cycles after the common cycle, as the replicator delivers them.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [MAX_OFFSET:0] halt_line;
    logic [MAX_OFFSET:0] reset_line;
    logic halt_seen;
    logic reset_seen;
    int unsigned ar_index;
    int unsigned aw_index;
    int unsigned w_index;
    int unsigned ar_wait;
    int unsigned aw_wait;
    int unsigned w_wait;
    logic ar_skipped;
    logic ar_skip_now;
    logic ar_valid_q;
    logic ar_take;

    assign halt_line[0]  = seq_ctl.halt;
    assign reset_line[0] = seq_ctl.lane_reset[lane];
    always_ff @(posedge clk) begin
      halt_line[MAX_OFFSET:1]  <= halt_line[MAX_OFFSET-1:0];
      reset_line[MAX_OFFSET:1] <= reset_line[MAX_OFFSET-1:0];
    end
    assign halt_seen = !rst_n || halt_line[lanetime.offset[lane]];
    assign reset_seen = !rst_n || reset_line[lanetime.offset[lane]];
    assign halted[lane] = halt_seen && !reset_seen;

    // A skipped handshake stands for an upset that cleared this lane's READY for one cycle.
    assign ar_skip_now = ar_valid_q && (lane == skip_ar_lane) && (ar_index == skip_ar_index) &&
        !ar_skipped &&
        arready[lane];
    assign arvalid[lane] = ar_valid_q && !ar_skip_now;
    assign ar_take = arvalid[lane] && arready[lane];

    always_comb begin
      ar[lane] = ar_program[ar_index%AR_BEATS].beat;
      if (lane == corrupt_ar_lane && ar_index == corrupt_ar_index) ar[lane].addr[7] ^= 1'b1;
      aw[lane] = aw_program[aw_index%AW_BURSTS].beat;
      wdata[lane] = w_program[w_index%W_BEATS_MAX].data;
      if (corrupt_w_lanes[lane] && w_index == corrupt_w_index) wdata[lane] ^= 128'(lane + 1);
      wstrb[lane] = w_program[w_index%W_BEATS_MAX].strb;
      wlast[lane] = w_program[w_index%W_BEATS_MAX].last;
    end

    always_ff @(posedge clk) begin
      if (reset_seen || halt_seen) begin
        ar_index <= 0;
        aw_index <= 0;
        w_index <= 0;
        ar_wait <= 32'(ar_program[0].gap);
        aw_wait <= 32'(aw_program[0].gap);
        w_wait <= 32'(w_program[0].gap);
        ar_valid_q <= 1'b0;
        awvalid[lane] <= 1'b0;
        wvalid[lane] <= 1'b0;
        ar_skipped <= 1'b0;
      end else begin
        if (ar_skip_now) ar_skipped <= 1'b1;
        if (ar_take) begin
          ar_valid_q <= 1'b0;
          ar_index   <= ar_index + 1;
          if (ar_index + 1 < AR_BEATS) ar_wait <= 32'(ar_program[ar_index+1].gap);
        end else if (!ar_valid_q && ar_index < AR_BEATS) begin
          if (ar_wait == 0) ar_valid_q <= 1'b1;
          else ar_wait <= ar_wait - 1;
        end

        if (awvalid[lane] && awready[lane]) begin
          awvalid[lane] <= 1'b0;
          aw_index <= aw_index + 1;
          if (aw_index + 1 < AW_BURSTS) aw_wait <= 32'(aw_program[aw_index+1].gap);
        end else if (!awvalid[lane] && aw_index < AW_BURSTS) begin
          if (aw_wait == 0) awvalid[lane] <= 1'b1;
          else aw_wait <= aw_wait - 1;
        end

        if (wvalid[lane] && wready[lane]) begin
          wvalid[lane] <= 1'b0;
          w_index <= w_index + 1;
          if (w_index + 1 < w_beats) w_wait <= 32'(w_program[w_index+1].gap);
        end else if (!wvalid[lane] && w_index < w_beats) begin
          if (w_wait == 0) wvalid[lane] <= 1'b1;
          else w_wait <= w_wait - 1;
        end
      end
    end
  end

  // VOTED SINK
  logic [31:0] ready_state;
  always_ff @(posedge clk) begin
    if (!rst_n) ready_state <= ready_seed | 32'h1;
    else
      ready_state <= ready_state ^ (ready_state << 13) ^ (ready_state >> 17) ^ (ready_state << 5);
  end

  // The sink stands in for the router with every AW bound for the device and taken there at once,
  // and with empty queues, so the grants are limited by the lane FIFOs alone.
  assign route.aw_dest = DEST_DEVICE;
  assign route.aw_passed = voted.aw_valid && voted.aw_ready;
  assign route.ar_queued = '0;
  assign route.aw_queued = '0;
  assign route.w_queued = '0;
  assign route.sram_w_queued = '0;

  assign voted.aw_ready = !sink_stall && (!sink_backpressure || ready_state[0]);
  assign voted.w_ready = !sink_stall && (!sink_backpressure || ready_state[1]);
  assign voted.ar_ready = !sink_stall && (!sink_backpressure || (ready_state[4:2] != '0));

  int unsigned ar_seen;
  int unsigned aw_seen;
  int unsigned w_seen;
  int unsigned w_null_seen;
  int unsigned odd_events[LANES][LANES];
  int unsigned error_events;
  int unsigned latency_errors;
  logic check_latency;
  int unsigned ar_hand_cycle[AR_BEATS];
  int unsigned aw_lens[$];
  int unsigned burst_beat;

  // Lane 0's handshake cycle gives the lane-relative time of each AR.
  always @(posedge clk) begin
    if (rst_n && g_lane[0].ar_take) begin
      ar_hand_cycle[g_lane[0].ar_index] <= cycle - 32'(lanetime.offset[0]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_seen <= 0;
      aw_seen <= 0;
      w_seen <= 0;
      w_null_seen <= 0;
      burst_beat <= 0;
    end else begin
      if (voted.ar_valid && voted.ar_ready) begin
        if (voted.ar_copy[0] !== ar_program[ar_seen].beat) begin
          $display("ERROR cycle %0d: voted AR %0d is %h, expected %h", cycle, ar_seen,
                   voted.ar_copy[0], ar_program[ar_seen].beat);
          errors++;
        end
        if (check_latency && cycle != ar_hand_cycle[ar_seen] + 32'(lanetime.skew) + 1) begin
          $display("ERROR cycle %0d: AR %0d voted %0d cycles after lane-relative %0d", cycle,
                   ar_seen, cycle - ar_hand_cycle[ar_seen], ar_hand_cycle[ar_seen]);
          latency_errors++;
          errors++;
        end
        ar_seen <= ar_seen + 1;
      end
      if (voted.aw_valid && voted.aw_ready) begin
        if (voted.aw_copy[0] !== aw_program[aw_seen].beat) begin
          $display("ERROR cycle %0d: voted AW %0d mismatch", cycle, aw_seen);
          errors++;
        end
        aw_lens.push_back(32'(voted.aw_copy[0].len) + 1);
        aw_seen <= aw_seen + 1;
      end
      if (voted.w_valid && voted.w_ready) begin
        if (aw_lens.size() == 0) begin
          $display("ERROR cycle %0d: W beat with no voted AW", cycle);
          errors++;
        end else begin
          if (voted.w_copy[0].last != (burst_beat + 1 == aw_lens[0])) begin
            $display("ERROR cycle %0d: W last %0b at beat %0d of %0d", cycle, voted.w_copy[0].last,
                     burst_beat, aw_lens[0]);
            errors++;
          end
          if (burst_beat + 1 == aw_lens[0]) begin
            void'(aw_lens.pop_front());
            burst_beat <= 0;
          end else begin
            burst_beat <= burst_beat + 1;
          end
        end
        if (voted.w_copy[0].strb == '0 && voted.w_copy[0].data == '0 && hold) begin
          w_null_seen <= w_null_seen + 1;
        end else if (voted.w_copy[0] !== {reference_check(
                w_program[w_seen].data
            ), w_program[w_seen].data, w_program[w_seen].strb, w_program[w_seen].last}) begin
          $display("ERROR cycle %0d: voted W %0d mismatch", cycle, w_seen);
          errors++;
        end
        if (!hold) w_seen <= w_seen + 1;
      end
      for (int unsigned slot = 0; slot < LANES; slot++) begin
        if (voter_events.valid[slot]) begin
          if (voter_events.event_rec[slot].kind == EVT_ODD_LANE) begin
            odd_events[slot][voter_events.event_rec[slot].lane]++;
          end else begin
            error_events++;
          end
        end
      end
    end
  end

  // PROGRAM AND SCENARIOS
  task automatic make_program(int unsigned seed);
    int unsigned state;
    state = seed;
    void'($urandom(state));
    for (int unsigned index = 0; index < AR_BEATS; index++) begin
      ar_program[index].beat = '{
          id: 4'($urandom),
          addr: {16'($urandom), 32'($urandom)},
          len: 8'($urandom_range(0, 15)),
          size: 3'($urandom_range(0, 4)),
          burst: BURST_INCR,
          lock: 1'b0,
          cache: 4'($urandom),
          prot: 3'($urandom),
          qos: 4'($urandom)
      };
      ar_program[index].gap = ($urandom_range(0, 1) == 0) ? 2'd0 : 2'($urandom);
    end
    w_beats = 0;
    for (int unsigned index = 0; index < AW_BURSTS; index++) begin
      aw_program[index].beat = '{
          id: 4'($urandom),
          addr: {16'($urandom), 32'($urandom)},
          len: 8'($urandom_range(0, MAX_BURST_BEATS - 1)),
          size: 3'd4,
          burst: BURST_INCR,
          lock: 1'b0,
          cache: 4'($urandom),
          prot: 3'($urandom),
          qos: 4'($urandom)
      };
      aw_program[index].gap = 2'($urandom);
      for (int unsigned beat = 0; beat <= 32'(aw_program[index].beat.len); beat++) begin
        w_program[w_beats] = '{
            data: {$urandom, $urandom, $urandom, $urandom},
            strb: 16'($urandom),
            last: (beat == 32'(aw_program[index].beat.len)),
            gap: ($urandom_range(0, 2) == 0) ? 2'($urandom) : 2'd0
        };
        w_beats++;
      end
    end
  endtask

  task automatic start_run(int unsigned seed, logic [LANES-1:0][OFFSET_W-1:0] offsets,
                           logic backpressure);
    @(negedge clk);
    rst_n = 1'b0;
    copy_flipped = 1'b0;
    corrected_cycles = 0;
    sram_ready = 1'b0;
    make_program(seed);
    cfg.lane_enable = 3'b111;
    cfg.lane_offset = offsets;
    sink_backpressure = backpressure;
    sink_stall = 1'b0;
    ready_seed = seed * 32'd2654435761;
    corrupt_ar_lane = NO_FAULT;
    corrupt_w_lanes = '0;
    skip_ar_lane = NO_FAULT;
    check_latency = !backpressure;
    aw_lens.delete();
    for (int unsigned slot = 0; slot < LANES; slot++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) odd_events[slot][lane] = 0;
    end
    error_events = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (30) @(negedge clk);
    sram_ready = 1'b1;
    wait (lanetime.running);
    @(negedge clk);
  endtask

  task automatic wait_cycles_or(int unsigned limit, const ref int unsigned counter,
                                input int unsigned target);
    int unsigned waited;
    waited = 0;
    while (counter < target && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (counter < target) begin
      $display("ERROR: timed out at %0d of %0d", counter, target);
      errors++;
    end
  endtask

  task automatic expect_value(string what, int unsigned seen, int unsigned expected);
    if (seen != expected) begin
      $display("ERROR: %s is %0d, expected %0d", what, seen, expected);
      errors++;
    end
  endtask

  task automatic run_clean(int unsigned seed, logic [LANES-1:0][OFFSET_W-1:0] offsets,
                           logic backpressure, logic upset_copy = 1'b0);
    int unsigned widest;
    start_run(seed, offsets, backpressure);

    // One copy of the hold flag is flipped in mid-traffic, and the run must still end clean
    if (upset_copy) begin
      repeat (200) @(negedge clk);
      expect_value("correction flag cycles before the upset", corrected_cycles, 0);
      copy_flipped = 1'b1;
      u_voter.u_hold.g_copy[1].u_copy.copy_q[0] = !u_voter.u_hold.g_copy[1].u_copy.copy_q[0];
      repeat (4) @(negedge clk);
      copy_flipped = 1'b0;
      expect_value("correction flag rose after the upset", 32'(corrected_cycles != 0), 1);
    end
    widest = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (32'(offsets[lane]) > widest) widest = 32'(offsets[lane]);
    end
    expect_value("skew", 32'(lanetime.skew), widest);
    wait_cycles_or(WATCHDOG_CYCLES, ar_seen, AR_BEATS);
    wait_cycles_or(WATCHDOG_CYCLES, w_seen, w_beats);
    expect_value("voted AWs", aw_seen, AW_BURSTS);
    expect_value("error events", error_events, 0);
    for (int unsigned slot = 0; slot < LANES; slot++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        expect_value("odd-lane events", odd_events[slot][lane], 0);
      end
    end
    $display("run seed %0d offsets %h backpressure %0b: %0d AR, %0d AW, %0d W", seed, offsets,
             backpressure, ar_seen, aw_seen, w_seen);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    copy_flipped = 1'b0;
    corrected_cycles = 0;
    flag_errors = 0;
    sram_ready = 1'b0;
    sink_backpressure = 1'b0;
    sink_stall = 1'b0;
    ready_seed = 1;
    corrupt_ar_lane = NO_FAULT;
    corrupt_ar_index = 0;
    corrupt_w_lanes = '0;
    corrupt_w_index = 0;
    skip_ar_lane = NO_FAULT;
    skip_ar_index = 0;
    check_latency = 1'b0;
    cfg.lane_enable = 3'b111;
    cfg.lane_offset = {2'd2, 2'd1, 2'd0};
    beat_arm = 1'b0;
    beat_lane = '0;
    beat_channel = CHAN_AW;
    beat_word = '0;
    beat_mask = '0;
    heartbeat_start = 1'b0;
    heartbeat_lane = '0;
    heartbeat_cycles = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) fired_pulses[lane] = 0;

    // Clean traffic, fixed latency and backpressure
    run_clean(11, {2'd2, 2'd1, 2'd0}, 1'b0);
    run_clean(12, {2'd0, 2'd3, 2'd1}, 1'b0);
    run_clean(13, {2'd1, 2'd1, 2'd1}, 1'b0);
    run_clean(14, {2'd2, 2'd1, 2'd0}, 1'b1);
    run_clean(15, {2'd3, 2'd0, 2'd2}, 1'b1);

    // A long stall fills the FIFOs up to their credits. Once the backlog has drained, the latency
    // is back to S + 1 at the voted port.
    start_run(16, {2'd1, 2'd0, 2'd3}, 1'b0);
    check_latency = 1'b0;
    repeat (40) @(negedge clk);
    sink_stall = 1'b1;
    repeat (200) @(negedge clk);
    expect_value("AR tokens held at the stall", 32'(u_voter.u_ar.queue_count), REQ_FIFO_DEPTH);
    sink_stall = 1'b0;
    wait_cycles_or(WATCHDOG_CYCLES, ar_seen, 110);
    check_latency = 1'b1;
    wait_cycles_or(WATCHDOG_CYCLES, ar_seen, AR_BEATS);
    wait_cycles_or(WATCHDOG_CYCLES, w_seen, w_beats);
    expect_value("voted AWs", aw_seen, AW_BURSTS);
    $display("stall: %0d AR, %0d AW, %0d W", ar_seen, aw_seen, w_seen);

    // One corrupt AR copy is outvoted and reported
    start_run(21, {2'd2, 2'd1, 2'd0}, 1'b0);
    corrupt_ar_lane  = 1;
    corrupt_ar_index = 40;
    wait_cycles_or(WATCHDOG_CYCLES, ar_seen, AR_BEATS);
    expect_value("odd AR events on lane 1", odd_events[SLOT_AR_INDEX][1], 1);
    expect_value("error events", error_events, 0);
    $display("corrupt AR copy: %0d AR voted", ar_seen);

    // A lane that misses one AR handshake slips out of step and is outvoted without a stall
    start_run(22, {2'd2, 2'd1, 2'd0}, 1'b0);
    skip_ar_lane  = 2;
    skip_ar_index = 10;
    check_latency = 1'b0;
    wait_cycles_or(WATCHDOG_CYCLES, ar_seen, AR_BEATS);
    wait_cycles_or(WATCHDOG_CYCLES, w_seen, w_beats);
    expect_value("error events", error_events, 0);
    if (odd_events[SLOT_AR_INDEX][2] == 0) begin
      $display("ERROR: slipped lane 2 never reported");
      errors++;
    end
    $display("slipped lane: %0d AR voted, %0d odd reports on lane 2", ar_seen,
             odd_events[SLOT_AR_INDEX][2]);

    // Two different W copies stop the voter and the open bursts finish with null beats
    start_run(23, {2'd2, 2'd1, 2'd0}, 1'b1);
    corrupt_w_lanes = 3'b011;
    corrupt_w_index = 30;
    wait (hold);
    repeat (400) @(negedge clk);
    expect_value("error events", error_events, 1);
    expect_value("open bursts after HOLD", aw_lens.size(), 0);
    expect_value("W beats before HOLD", w_seen, 30);
    expect_value("HOLD kept until a restart", 32'(hold), 1);
    if (w_null_seen == 0 && aw_seen * MAX_BURST_BEATS > w_seen) begin
      $display("note: no null beats were needed");
    end
    $display("HOLD: %0d AW, %0d W, %0d null W", aw_seen, w_seen, w_null_seen);

    // Retiring lane 2 leaves DMR, and a DMR mismatch stops the voter
    start_run(24, {2'd2, 2'd1, 2'd0}, 1'b0);
    check_latency = 1'b0;
    wait_cycles_or(WATCHDOG_CYCLES, ar_seen, 20);
    cfg.lane_enable  = 3'b011;
    corrupt_ar_lane  = 2;
    corrupt_ar_index = 60;
    wait_cycles_or(WATCHDOG_CYCLES, ar_seen, 100);
    expect_value("vote mask", 32'(lanetime.vote_mask), 3);
    expect_value("lane 2 reset", 32'(seq_ctl.lane_reset[2]), 1);
    expect_value("error events", error_events, 0);
    corrupt_ar_lane  = 0;
    corrupt_ar_index = 120;
    wait (hold);
    repeat (20) @(negedge clk);
    expect_value("AR voted before DMR mismatch", ar_seen, 120);
    expect_value("error events", error_events, 1);
    $display("DMR: %0d AR voted", ar_seen);

    // Injected flips in one lane's beats are outvoted and name that lane
    start_run(25, {2'd2, 2'd1, 2'd0}, 1'b0);
    check_latency = 1'b0;
    wait_cycles_or(WATCHDOG_CYCLES, ar_seen, 10);
    inject_beat(2, CHAN_AW, 0, 32'h0000_0100);
    inject_beat(0, CHAN_W, 3, 32'h8000_0001);
    inject_beat(1, CHAN_AR, 2, 32'h0000_0020);
    wait_cycles_or(WATCHDOG_CYCLES, ar_seen, AR_BEATS);
    wait_cycles_or(WATCHDOG_CYCLES, w_seen, w_beats);
    expect_value("voted AWs", aw_seen, AW_BURSTS);
    expect_value("error events", error_events, 0);
    expect_value("odd AW events on lane 2", odd_events[SLOT_AW_INDEX][2], 1);
    expect_value("odd W events on lane 0", odd_events[SLOT_W_INDEX][0], 1);
    expect_value("odd AR events on lane 1", odd_events[SLOT_AR_INDEX][1], 1);
    expect_value("other odd AW events", odd_events[SLOT_AW_INDEX][0] + odd_events[SLOT_AW_INDEX][1],
                 0);
    expect_value("other odd W events", odd_events[SLOT_W_INDEX][1] + odd_events[SLOT_W_INDEX][2],
                 0);
    expect_value("other odd AR events", odd_events[SLOT_AR_INDEX][0] + odd_events[SLOT_AR_INDEX][2],
                 0);
    expect_value("fired pulses lane 0", fired_pulses[0], 1);
    expect_value("fired pulses lane 1", fired_pulses[1], 1);
    expect_value("fired pulses lane 2", fired_pulses[2], 1);
    $display("injected beats: %0d AR, %0d AW, %0d W", ar_seen, aw_seen, w_seen);

    run_clean(26, {2'd2, 2'd1, 2'd0}, 1'b0, 1'b1);

    // A held heartbeat keeps its value for the requested cycles after the start
    test_heartbeat_hold(1, 20);
    test_heartbeat_hold(2, 1);

    errors += flag_errors;
    $display("%0d passed, %0d failed", (errors == 0) ? 1 : 0, (errors == 0) ? 0 : 1);
    $finish;
  end

  // Arms one beat injection and waits until it has fired.
  task automatic inject_beat(int unsigned lane, channel_e channel, int unsigned word,
                             logic [INJECT_MASK_W-1:0] mask);
    int unsigned fired_before;
    int unsigned waited;
    fired_before = fired_pulses[lane];
    beat_lane = LANE_W'(lane);
    beat_channel = channel;
    beat_word = INJECT_WORD_W'(word);
    beat_mask = mask;
    beat_arm = 1'b1;
    waited = 0;
    while (fired_pulses[lane] == fired_before && waited < WATCHDOG_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    expect_value("injection fired", fired_pulses[lane], fired_before + 1);
    repeat (50) @(negedge clk);
  endtask

  task automatic test_heartbeat_hold(int unsigned lane, int unsigned cycles);
    logic [HEARTBEAT_W-1:0] held;
    logic [HEARTBEAT_W-1:0] other_start;
    @(negedge clk);
    heartbeat_lane = LANE_W'(lane);
    heartbeat_cycles = INJECT_CYCLES_W'(cycles);
    heartbeat_start = 1'b1;
    held = mon_heartbeat[lane];
    other_start = mon_heartbeat[(lane+1)%LANES];
    @(negedge clk);
    heartbeat_start = 1'b0;
    for (int unsigned step = 0; step < cycles; step++) begin
      expect_value("held heartbeat", mon_heartbeat[lane], held);
      @(negedge clk);
    end
    expect_value("heartbeat moves after the hold", 32'(mon_heartbeat[lane] != held), 1);
    expect_value("other lane not held", 32'(mon_heartbeat[(lane+1)%LANES] != other_start), 1);
  endtask

  // CYCLE WATCHDOG
  initial begin
    repeat (400000) @(posedge clk);
    $display("ERROR: watchdog expired");
    $display("0 passed, 1 failed");
    $finish;
  end

endmodule
