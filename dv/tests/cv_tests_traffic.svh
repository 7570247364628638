  // TRAFFIC AND LATENCY
  task automatic test_traffic();
    start_system(3'b111);
    finish_traffic(3'b111);
    expect_clean_counters();
    if (profile != PROFILE_SCRIPT) begin
      expect_true("egress saw device reads", egress_ar_count != 0);
      expect_true("egress saw device writes", egress_aw_count != 0);
    end
  endtask


  // A device AR after a long stall and a long idle gap is presented at exactly S + 3.
  task automatic test_latency_after_stall();
    int unsigned skew;
    start_system(3'b111);
    skew = skew_of(lane_offset, 3'b111);
    probe_on = 1'b1;
    wait (probe_presented != 0);
    expect_equal("probe AR presented at lane-relative handshake + S + 3", 64'(probe_presented),
                 64'(probe_handshake) - 64'(offset_of[0]) + 64'(skew) + 3);
    finish_traffic(3'b111);
    expect_clean_counters();
  endtask

  // Device reads and then device write bursts, with no backpressure and no lane gaps.
  task automatic expect_stream(input channel_e channel, input int unsigned beats);
    stream_count_t own;
    for (int lane = 0; lane < LANES; lane++) begin
      own = lane_stream[lane][channel];
      expect_equal($sformatf("lane %0d %s stream beats", lane, channel.name()), 64'(own.beats),
                   64'(beats));
      expect_equal($sformatf("lane %0d %s stream cycles", lane, channel.name()),
                   64'(own.last) - 64'(own.first) + 1, 64'(beats));
      expect_equal($sformatf("lane %0d %s READY low inside the stream", lane, channel.name()),
                   64'(own.ready_low), 0);
      expect_equal($sformatf("lane %0d %s stream start against lane 0 (lane-relative)", lane,
                             channel.name()), 64'(own.first), 64'(lane_stream[0][channel].first));
      expect_equal($sformatf("lane %0d %s stream end against lane 0 (lane-relative)", lane,
                             channel.name()), 64'(own.last), 64'(lane_stream[0][channel].last));
    end

    own = egress_stream[channel];
    expect_equal($sformatf("egress %s stream beats", channel.name()), 64'(own.beats), 64'(beats));
    expect_equal($sformatf("egress %s stream cycles, one beat per cycle", channel.name()),
                 64'(own.last) - 64'(own.first) + 1, 64'(own.beats));
    expect_equal($sformatf("egress %s beats away from t + S + 3", channel.name()),
                 64'(stream_misplaced[channel]), 0);
    expect_equal($sformatf("egress %s beats that met READY low", channel.name()),
                 64'(stream_stalled[channel]), 0);
    expect_equal($sformatf("lane %s handshakes never presented on egress", channel.name()),
                 64'(stream_due[channel].size()), 0);
  endtask

  task automatic test_throughput();
    int unsigned w_start;
    stream_skew = skew_of(lane_offset, 3'b111);
    stream_limit[CHAN_AR] = STREAM_READS;
    stream_limit[CHAN_AW] = STREAM_BURSTS;
    stream_limit[CHAN_W] = STREAM_BURSTS * STREAM_BURST_BEATS;
    stream_on = 1'b1;
    test_traffic();
    stream_on = 1'b0;

    expect_stream(CHAN_AR, STREAM_READS);
    expect_stream(CHAN_AW, STREAM_BURSTS);
    expect_stream(CHAN_W, STREAM_BURSTS * STREAM_BURST_BEATS);

    // W grants open at lane-relative t + S + 2 after the first AW, never earlier
    w_start = lane_stream[0][CHAN_W].first - lane_stream[0][CHAN_AW].first;
    expect_true("first W grant no earlier than AW + S + 2", w_start >= stream_skew + 2);
    $display("INFO first W grant %0d cycles after the first AW, S=%0d", w_start, stream_skew);
    $display("THROUGHPUT ar_beats=%0d ar_cycles=%0d aw_beats=%0d aw_cycles=%0d w_beats=%0d w_cycles=%0d",
             egress_stream[CHAN_AR].beats,
             egress_stream[CHAN_AR].last - egress_stream[CHAN_AR].first + 1,
             egress_stream[CHAN_AW].beats,
             egress_stream[CHAN_AW].last - egress_stream[CHAN_AW].first + 1,
             egress_stream[CHAN_W].beats,
             egress_stream[CHAN_W].last - egress_stream[CHAN_W].first + 1);
  endtask

  // ERROR RESPONSES
  // The interconnect answers a share of device reads and writes with SLVERR or DECERR. Each lane
  // must see every such response at the same lane-relative cycle with the same ID and code, and
  // the model checks each against the response taken on the egress port.
  localparam int unsigned ERROR_PERCENT = 10;

  typedef struct packed {
    longint relative;
    logic write;
    logic [AXI_ID_W-1:0] id;
    logic [AXI_RESP_W-1:0] resp;
  } error_rsp_t;

  error_rsp_t lane_error_rsp[LANES][$];
  int unsigned egress_error_r[4];
  int unsigned egress_error_b[4];
  logic error_watch = 1'b0;
  logic error_armed = 1'b0;  // the egress counts start from zero when this rises

  always @(posedge clk) begin
    if (!error_armed) begin
      egress_error_r <= '{default: 0};
      egress_error_b <= '{default: 0};
    end else if (error_watch) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_rvalid_o[lane] && lane_rresp_o[lane] != RESP_OKAY)
          lane_error_rsp[lane].push_back('{relative: longint'(cycle) - longint'(offset_of[lane]),
                                           write: 1'b0, id: lane_rid_o[lane],
                                           resp: lane_rresp_o[lane]});
        if (lane_bvalid_o[lane] && lane_bresp_o[lane] != RESP_OKAY)
          lane_error_rsp[lane].push_back('{relative: longint'(cycle) - longint'(offset_of[lane]),
                                           write: 1'b1, id: lane_bid_o[lane],
                                           resp: lane_bresp_o[lane]});
      end
      if (m_rvalid_i && m_rready_o && m_rresp_i != RESP_OKAY)
        egress_error_r[m_rresp_i] <= egress_error_r[m_rresp_i] + 1;
      if (m_bvalid_i && m_bready_o && m_bresp_i != RESP_OKAY)
        egress_error_b[m_bresp_i] <= egress_error_b[m_bresp_i] + 1;
    end
  end

  function automatic int unsigned error_count(ref error_rsp_t list[$], input logic write,
                                              input logic [AXI_RESP_W-1:0] resp);
    int unsigned count;
    count = 0;
    foreach (list[index]) if (list[index].write == write && list[index].resp == resp) count++;
    return count;
  endfunction

  function automatic int unsigned lane_error_count(input logic [1:0] lane, input logic write,
                                                   input logic [AXI_RESP_W-1:0] resp);
    case (lane)
      2'd0: return error_count(lane_error_rsp[0], write, resp);
      2'd1: return error_count(lane_error_rsp[1], write, resp);
      default: return error_count(lane_error_rsp[2], write, resp);
    endcase
  endfunction

  task automatic test_egress_errors();
    int unsigned misplaced;
    u_fabric.set_random_errors(ERROR_PERCENT);
    start_system(3'b111);
    error_watch = 1'b1;
    error_armed = 1'b1;
    finish_traffic(3'b111);
    repeat (8) @(negedge clk);
    error_watch = 1'b0;

    for (int lane = 1; lane < LANES; lane++) begin
      misplaced = 0;
      foreach (lane_error_rsp[0][index])
        if (index >= lane_error_rsp[lane].size() ||
            lane_error_rsp[lane][index] != lane_error_rsp[0][index])
          misplaced++;
      expect_equal($sformatf("lane %0d error responses", lane), 64'(lane_error_rsp[lane].size()),
                   64'(lane_error_rsp[0].size()));
      expect_equal($sformatf("lane %0d error responses away from lane 0 (lane-relative)", lane),
                   64'(misplaced), 0);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      expect_true($sformatf("lane %0d got SLVERR on reads", lane),
                  lane_error_count(2'(lane), 1'b0, RESP_SLVERR) != 0);
      expect_true($sformatf("lane %0d got SLVERR on writes", lane),
                  lane_error_count(2'(lane), 1'b1, RESP_SLVERR) != 0);
      expect_equal($sformatf("lane %0d DECERR on reads against the egress port", lane),
                   64'(lane_error_count(2'(lane), 1'b0, RESP_DECERR)),
                   64'(egress_error_r[RESP_DECERR]));
      expect_equal($sformatf("lane %0d DECERR on writes against the egress port", lane),
                   64'(lane_error_count(2'(lane), 1'b1, RESP_DECERR)),
                   64'(egress_error_b[RESP_DECERR]));
      expect_true($sformatf("lane %0d SLVERR on reads at least as on the egress port", lane),
                  lane_error_count(2'(lane), 1'b0, RESP_SLVERR) >= egress_error_r[RESP_SLVERR]);
      expect_true($sformatf("lane %0d SLVERR on writes at least as on the egress port", lane),
                  lane_error_count(2'(lane), 1'b1, RESP_SLVERR) >= egress_error_b[RESP_SLVERR]);
    end
    expect_true("egress DECERR on reads", egress_error_r[RESP_DECERR] != 0);
    expect_true("egress DECERR on writes", egress_error_b[RESP_DECERR] != 0);
    $display("INFO error responses lane0 R SLVERR=%0d DECERR=%0d B SLVERR=%0d DECERR=%0d",
             lane_error_count(2'd0, 1'b0, RESP_SLVERR), lane_error_count(2'd0, 1'b0, RESP_DECERR),
             lane_error_count(2'd0, 1'b1, RESP_SLVERR), lane_error_count(2'd0, 1'b1, RESP_DECERR));
    expect_clean_counters();
  endtask

  // SCRIPTS
  task automatic load_traffic_script(input string name);
    logic [AXI_ADDR_W-1:0] row;
    row = SRAM_BASE + 48'h1_0000 + 48'h240;
    case (name)
      "deadlock": begin
        script_op(0, OP_NC_STORE, 4'd3, row, 8'd3, 3'd4, 0);
        script_op(1, OP_FENCE, 0, 0, 0, 0, 0);
        script_op(2, OP_DEV_LOAD, 4'd1, DEV_BASE + 48'h40, 0, 3'd3, 0);
        script_op(3, OP_NC_LOAD, 4'd1, row, 8'd0, 3'd4, 0);
        script_op(4, OP_NC_LOAD, 4'd2, row + 48'h10, 8'd0, 3'd4, 0);
        script_op(5, OP_DEV_LOAD, 4'd2, DEV_BASE + 48'h80, 0, 3'd3, 0);
        script_op(6, OP_FENCE, 0, 0, 0, 0, 0);
        script_op(7, OP_DEV_LOAD, 4'd1, DEV_BASE + 48'hc0, 0, 3'd3, 0);
        script_op(8, OP_NC_LOAD, 4'd1, row + 48'h20, 8'd1, 3'd4, 0);
        script_op(9, OP_NC_LOAD, 4'd2, row, 8'd3, 3'd4, 0);
        script_op(10, OP_DEV_BURST_RD, 4'd2, DEV_BASE + 48'h1100, 8'd3, 3'd4, 0);
        script_op(11, OP_FENCE, 0, 0, 0, 0, 0);
      end
      "stall": begin
        for (int unsigned op = 0; op < 5; op++)
          script_op(op, OP_DEV_LOAD, 4'(op), DEV_BASE + 48'(op * 8), 0, 3'd3, 0);
        script_op(5, OP_DELAY, 0, 0, 0, 0, 16'd300);
        script_op(6, OP_DEV_LOAD, 4'd7, PROBE_ADDR, 0, 3'd3, 0);
        script_op(7, OP_FENCE, 0, 0, 0, 0, 0);
      end
      "stream": begin
        for (int unsigned op = 0; op < STREAM_READS; op++)
          script_op(op, OP_DEV_LOAD, 4'(op % 4), STREAM_READ_BASE + 48'(op * 8), 0, 3'd3, 0);
        script_op(STREAM_READS, OP_FENCE, 0, 0, 0, 0, 0);
        for (int unsigned op = 0; op < STREAM_BURSTS; op++)
          script_op(STREAM_READS + 1 + op, OP_DEV_BURST_WR, 4'(op % 4),
                    STREAM_WRITE_BASE + 48'(op * STREAM_BURST_BEATS * 16),
                    8'(STREAM_BURST_BEATS - 1), 3'd4, 0);
        script_op(STREAM_READS + 1 + STREAM_BURSTS, OP_FENCE, 0, 0, 0, 0, 0);
      end
      default: ;
    endcase
  endtask

  // FIXED, WRAP AND EXCLUSIVE ACCESSES
  // Each round writes a known line, then FIXED writes of 1 and 16 beats, WRAP reads of 2 and 16
  // beats over them, and an exclusive write and read. The lane models check every read beat
  // against their shadow memory and every exclusive response for OKAY.
  localparam int unsigned BURST_ROUNDS = 4;

  task automatic load_burst_script(input logic [AXI_ADDR_W-1:0] base);
    int unsigned op;
    op = 0;
    script_op(op++, OP_DELAY, 0, 0, 0, 0, 16'd50);
    for (int unsigned round = 0; round < BURST_ROUNDS; round++) begin
      logic [AXI_ADDR_W-1:0] area;
      logic [AXI_ID_W-1:0] id;
      area = base + AXI_ADDR_W'(round * 48'h400);
      id = AXI_ID_W'(round * 3);
      script_op(op++, OP_NC_STORE, id, area, 8'd3, 3'd4, 0);
      script_op(op++, OP_FENCE, 0, 0, 0, 0, 0);
      script_access(op++, OP_NC_STORE, id + 1, area + 48'h100, 8'd0, 3'd4, BURST_FIXED, 1'b0, 0);
      script_access(op++, OP_NC_STORE, id + 2, area + 48'h110, 8'd15, 3'd4, BURST_FIXED, 1'b0, 0);
      script_op(op++, OP_FENCE, 0, 0, 0, 0, 0);
      script_access(op++, OP_NC_LOAD, id, area + 48'h10, 8'd1, 3'd4, BURST_WRAP, 1'b0, 0);
      script_access(op++, OP_NC_LOAD, id + 1, area + AXI_ADDR_W'(48'h100 + round * 48'h30), 8'd15,
                    3'd4, BURST_WRAP, 1'b0, 0);
      script_access(op++, OP_NC_STORE, id + 2, area + 48'h200, 8'd0, 3'd4, BURST_INCR, 1'b1, 0);
      script_op(op++, OP_FENCE, 0, 0, 0, 0, 0);
      script_access(op++, OP_NC_LOAD, id, area + 48'h200, 8'd0, 3'd4, BURST_INCR, 1'b1, 0);
      script_access(op++, OP_NC_LOAD, id + 1, area + 48'h100, 8'd1, 3'd4, BURST_INCR, 1'b0, 0);
      script_op(op++, OP_DELAY, 0, 0, 0, 0, 16'(seed % 40));
      script_op(op++, OP_FENCE, 0, 0, 0, 0, 0);
      script_op(op++, OP_DELAY, 0, 0, 0, 0, 16'd20);
    end
  endtask

  // Lane-port handshakes counted by kind: FIXED 1 and 16 beats, WRAP 2 and 16 beats, exclusive
  // AW and AR
  localparam int unsigned BURST_KINDS = 6;

  int unsigned burst_seen[LANES][BURST_KINDS];

  initial
    for (int lane = 0; lane < LANES; lane++)
      for (int kind = 0; kind < BURST_KINDS; kind++) burst_seen[lane][kind] = 0;

  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_awvalid_i[lane] && lane_awready_o[lane]) begin
        if (lane_awburst_i[lane] == BURST_FIXED && lane_awlen_i[lane] == 8'd0)
          burst_seen[lane][0] <= burst_seen[lane][0] + 1;
        if (lane_awburst_i[lane] == BURST_FIXED && lane_awlen_i[lane] == 8'd15)
          burst_seen[lane][1] <= burst_seen[lane][1] + 1;
        if (lane_awlock_i[lane]) burst_seen[lane][4] <= burst_seen[lane][4] + 1;
      end
      if (lane_arvalid_i[lane] && lane_arready_o[lane]) begin
        if (lane_arburst_i[lane] == BURST_WRAP && lane_arlen_i[lane] == 8'd1)
          burst_seen[lane][2] <= burst_seen[lane][2] + 1;
        if (lane_arburst_i[lane] == BURST_WRAP && lane_arlen_i[lane] == 8'd15)
          burst_seen[lane][3] <= burst_seen[lane][3] + 1;
        if (lane_arlock_i[lane]) burst_seen[lane][5] <= burst_seen[lane][5] + 1;
      end
    end
  end

  function automatic string burst_kind_name(input int kind);
    case (kind)
      0: return "FIXED writes of 1 beat";
      1: return "FIXED writes of 16 beats";
      2: return "WRAP reads of 2 beats";
      3: return "WRAP reads of 16 beats";
      4: return "exclusive writes";
      default: return "exclusive reads";
    endcase
  endfunction

  task automatic test_burst_kinds();
    start_system(3'b111);
    finish_traffic(3'b111);
    for (int lane = 0; lane < LANES; lane++)
      for (int kind = 0; kind < BURST_KINDS; kind++)
        expect_equal($sformatf("lane %0d %s", lane, burst_kind_name(kind)),
                     64'(burst_seen[lane][kind]), 64'(BURST_ROUNDS));
    expect_clean_counters();
  endtask

  // TEST TABLE
  task automatic run_traffic_test(input string name, output logic found);
    found = 1'b1;
    case (name)
      "traffic_s0": begin
        lane_offset = 6'h00;
        test_traffic();
      end
      "traffic_s1": begin
        lane_offset = 6'h14;
        test_traffic();
      end
      "traffic_s2": test_traffic();
      "traffic_s3": begin
        lane_offset = 6'h1b;
        w_before_aw = 1'b1;
        test_traffic();
      end
      "egress_errors": test_egress_errors();
      "sram_traffic": begin
        profile = PROFILE_SRAM;
        test_traffic();
      end
      "egress_latency": begin
        profile = PROFILE_DEVICE;
        w_before_aw = 1'b1;
        insn_limit = 150_000;
        cycle_limit = 4_000_000;
        test_traffic();
        expect_true("100,000 egress transactions",
                    egress_ar_count + egress_aw_count >= 100_000);
      end
      "latency_after_stall": begin
        profile = PROFILE_SCRIPT;
        load_traffic_script("stall");
        gap_percent = 0;
        stall_percent = 0;
        fork
          test_latency_after_stall();
          begin
            // The first five ARs wait behind a frozen ARREADY
            fabric_freeze = 3'b100;
            wait (egress_ar_count == 0 && m_arvalid_o);
            repeat (40) @(negedge clk);
            fabric_freeze = '0;
          end
        join
      end
      "burst_kinds": begin
        profile = PROFILE_SCRIPT;
        load_burst_script(SRAM_BASE + 48'h1_0000 + 48'h1000 * AXI_ADDR_W'(seed % 4));
        test_burst_kinds();
      end
      "deadlock_merge": begin
        profile = PROFILE_SCRIPT;
        load_traffic_script("deadlock");
        device_latency = 150;
        test_traffic();
      end
      "throughput": begin
        profile = PROFILE_SCRIPT;
        load_traffic_script("stream");
        gap_percent = 0;
        stall_percent = 0;
        fabric_latency = 0;
        fabric_jitter = 0;
        test_throughput();
      end
      default: found = 1'b0;
    endcase
  endtask
