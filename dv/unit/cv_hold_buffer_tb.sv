// Unit testbench of the DMR hold buffer together with the egress port it feeds.
module cv_hold_buffer_tb;
  import cv_pkg::*;

  localparam int unsigned MAX_WRITES = 256;
  localparam int unsigned MAX_BEATS = 8192;
  localparam int unsigned TIMEOUT_CYCLES = 100000;
  localparam int unsigned EGRESS_STAGES = 2;
  localparam int unsigned NO_WRITE = 32'hffff_ffff;

  typedef enum int unsigned {
    PATH_DIRECT,
    PATH_HELD
  } path_e;

  // Reference state of one device write, built from the port events and the specification only
  typedef struct {
    axi_ax_t     aw;
    int unsigned first_beat;
    int unsigned beats;
    axi_resp_e   device_resp;
    path_e       path;
    bit          taken;
    longint      taken_cycle;
    int unsigned placed_beats;
    bit          placed;
    bit          committed;
    bit          early;
    bit          dropped;
    bit          sent;
    bit          answered;
    bit          posted;
    bit          freed;
  } write_t;

  logic clk;
  logic rst_por_n;
  logic rst_n;
  longint cycle;
  int unsigned errors;
  string test_name;
  int unsigned seed;

  // UNIT INTERFACES
  cv_lanetime_if lanetime ();
  cv_hold_ctl_if hold_ctl ();
  cv_req_if voted ();
  cv_req_if device ();
  cv_egress_rsp_if egress_rsp ();
  cv_egress_rsp_if merge_rsp ();
  cv_status_if status ();
  cv_drain_if drain ();
  cv_event_if #(.SLOTS(1)) hold_events ();
  cv_event_if #(.SLOTS(1)) egress_events ();

  logic hold_corrected;
  logic egress_corrected;

  // EGRESS PORT SIGNALS
  logic m_awvalid;
  logic m_awready;
  logic [EGRESS_ID_W-1:0] m_awid;
  axi_ax_t m_aw;
  logic m_wvalid;
  logic m_wready;
  logic [AXI_DATA_W-1:0] m_wdata;
  logic [AXI_STRB_W-1:0] m_wstrb;
  logic m_wlast;
  logic m_bvalid;
  logic m_bready;
  logic [EGRESS_ID_W-1:0] m_bid;
  logic [AXI_RESP_W-1:0] m_bresp;
  logic m_arvalid;
  logic m_arready;
  logic [EGRESS_ID_W-1:0] m_arid;
  axi_ax_t m_ar;
  logic m_rvalid;
  logic m_rready;
  logic [EGRESS_ID_W-1:0] m_rid;
  logic [AXI_DATA_W-1:0] m_rdata;
  logic [AXI_RESP_W-1:0] m_rresp;
  logic m_rlast;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // UNITS UNDER TEST
  cv_hold_buffer u_hold_buffer (
      .clk            (clk),
      .rst_por_ni     (rst_por_n),
      .rst_ni         (rst_n),
      .rst_gate_ni    (rst_n),
      .lanetime       (lanetime),
      .ctl            (hold_ctl),
      .voted          (voted),
      .device         (device),
      .egress_rsp     (egress_rsp),
      .merge_rsp      (merge_rsp),
      .status         (status),
      .events         (hold_events),
      .tmr_corrected_o(hold_corrected)
  );

  cv_egress u_egress (
      .clk            (clk),
      .rst_por_ni     (rst_por_n),
      .rst_ni         (rst_n),
      .rst_gate_ni    (rst_n),
      .device         (device),
      .rsp            (egress_rsp),
      .idle           (drain),
      .events         (egress_events),
      .m_awvalid_o    (m_awvalid),
      .m_awready_i    (m_awready),
      .m_awid_o       (m_awid),
      .m_awaddr_o     (m_aw.addr),
      .m_awlen_o      (m_aw.len),
      .m_awsize_o     (m_aw.size),
      .m_awburst_o    (m_aw.burst),
      .m_awlock_o     (m_aw.lock),
      .m_awcache_o    (m_aw.cache),
      .m_awprot_o     (m_aw.prot),
      .m_awqos_o      (m_aw.qos),
      .m_wvalid_o     (m_wvalid),
      .m_wready_i     (m_wready),
      .m_wdata_o      (m_wdata),
      .m_wstrb_o      (m_wstrb),
      .m_wlast_o      (m_wlast),
      .m_bvalid_i     (m_bvalid),
      .m_bready_o     (m_bready),
      .m_bid_i        (m_bid),
      .m_bresp_i      (m_bresp),
      .m_arvalid_o    (m_arvalid),
      .m_arready_i    (m_arready),
      .m_arid_o       (m_arid),
      .m_araddr_o     (m_ar.addr),
      .m_arlen_o      (m_ar.len),
      .m_arsize_o     (m_ar.size),
      .m_arburst_o    (m_ar.burst),
      .m_arlock_o     (m_ar.lock),
      .m_arcache_o    (m_ar.cache),
      .m_arprot_o     (m_ar.prot),
      .m_arqos_o      (m_ar.qos),
      .m_rvalid_i     (m_rvalid),
      .m_rready_o     (m_rready),
      .m_rid_i        (m_rid),
      .m_rdata_i      (m_rdata),
      .m_rresp_i      (m_rresp),
      .m_rlast_i      (m_rlast),
      .tmr_corrected_o(egress_corrected)
  );

  assign m_aw.id = m_awid[AXI_ID_W-1:0];
  assign m_ar.id = m_arid[AXI_ID_W-1:0];

  // KNOBS
  int unsigned aw_rate;  // percent of cycles a new voted AW may start
  int unsigned w_rate;
  int unsigned device_aw_rate;
  int unsigned device_w_rate;
  int unsigned b_latency_max;
  int unsigned merge_b_rate;
  bit b_stall;
  bit intake_pause;
  bit stop_on_cut;

  // PROGRAM AND REFERENCE STATE
  write_t writes[MAX_WRITES];
  axi_w_t beat_store[MAX_BEATS];
  bit beat_ue[MAX_BEATS];  // stored uncorrectable, so it must leave with null strobes
  int unsigned write_count;
  int unsigned beat_count;
  int unsigned next_aw;
  int unsigned w_pending[$];
  int unsigned w_beat;
  bit aw_active;
  bit w_active;
  int unsigned device_seen[$];
  int unsigned merge_expect[AXI_IDS][$];
  int unsigned error_addr_expect[$];
  int unsigned output_commits_seen;
  int unsigned output_commits_expect;
  int unsigned held_events_seen;
  int unsigned egress_events_seen;
  int unsigned device_writes;
  int unsigned merge_responses;
  int unsigned timing_checks;
  longint last_aw_accept;
  longint last_w_accept;
  longint aw_expect_q[$];
  longint w_expect_q[$];
  bit aw_presented;
  bit w_presented;

  // Check bits of the driven W data, as a lane computes them
  ecc_check_t w_check;
  logic [AXI_DATA_W-1:0] w_data_driven;

  cv_secded_enc u_lane_enc (
      .data_i (w_data_driven),
      .check_o(w_check)
  );

  // TMR CORRECTION FLAGS
  // Both flags must stay low unless a test has just flipped a copy. The RAM upset test flips
  // stored beats, which are guarded by check bits and not by copies, so it is held to the same rule.
  logic copy_flipped;
  int unsigned hold_corrected_cycles;
  int unsigned egress_corrected_cycles;
  int unsigned flag_errors;  // added to the errors at the end

  always @(posedge clk) begin
    if (rst_n && rst_por_n && (hold_corrected || egress_corrected)) begin
      if (hold_corrected) hold_corrected_cycles++;
      if (egress_corrected) egress_corrected_cycles++;
      if (!copy_flipped) begin
        $display("ERROR [%0d]: correction flag high with no copy upset (hold %0b, egress %0b)",
                 cycle, hold_corrected, egress_corrected);
        flag_errors++;
      end
    end
  end

  function automatic void fail(input string what);
    $display("ERROR [%0d]: %s", cycle, what);
    errors++;
  endfunction

  function automatic void expect_value(input string what, input longint seen, input longint want);
    if (seen != want) begin
      fail($sformatf("%s: %0d, expected %0d", what, seen, want));
    end
  endfunction

  // PROGRAM BUILDER
  function automatic void add_write(input int unsigned id, input int unsigned len,
                                    input axi_resp_e resp);
    write_t write;
    write = '{device_resp: RESP_OKAY, path: PATH_DIRECT, aw: '0, default: 0};
    write.aw = '{
        id: 4'(id),
        addr: {16'h00ff, 32'($urandom) & 32'hffff_fff0},
        len: 8'(len),
        size: 3'd4,
        burst: BURST_INCR,
        lock: 1'b0,
        cache: 4'($urandom),
        prot: 3'($urandom),
        qos: 4'($urandom)
    };
    write.first_beat = beat_count;
    write.beats = len + 1;
    write.device_resp = resp;
    for (int unsigned beat = 0; beat <= len; beat++) begin
      beat_store[beat_count].data  = {4{32'($urandom)}};
      beat_store[beat_count].strb  = 16'($urandom) | 16'h0001;
      beat_store[beat_count].last  = (beat == len);
      beat_store[beat_count].check = '0;
      beat_count++;
    end
    writes[write_count] = write;
    write_count++;
  endfunction

  function automatic void add_random_writes(input int unsigned count, input int unsigned max_len);
    for (int unsigned index = 0; index < count; index++) begin
      add_write($urandom_range(0, AXI_IDS - 1), $urandom_range(0, max_len), RESP_OKAY);
    end
  endfunction

  // REFERENCE HELPERS
  function automatic bit occupies(input int unsigned index);
    return writes[index].taken && writes[index].path == PATH_HELD && !writes[index].dropped
        && !writes[index].freed;
  endfunction

  function automatic int unsigned held_count();
    int unsigned count = 0;
    for (int unsigned index = 0; index < write_count; index++) begin
      if (occupies(index)) count++;
    end
    return count;
  endfunction

  // Space is counted in slots and beats of writes that still sit in the buffer.
  function automatic bit model_fits(input int unsigned len);
    int unsigned slots = 0;
    int unsigned beats = 0;
    for (int unsigned index = 0; index < write_count; index++) begin
      if (occupies(index)) begin
        slots++;
        if (!writes[index].sent) beats += writes[index].beats;
      end
    end
    return (len + 1 <= HOLD_BEATS) && (slots < HOLD_WRITES) && (beats + len + 1 <= HOLD_BEATS);
  endfunction

  function automatic int unsigned oldest_uncommitted();
    for (int unsigned index = 0; index < write_count; index++) begin
      if (occupies(index) && !writes[index].committed && !writes[index].early) return index;
    end
    return NO_WRITE;
  endfunction

  function automatic bit released_occupied();
    for (int unsigned index = 0; index < write_count; index++) begin
      if (occupies(index) && (writes[index].committed || writes[index].early)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int unsigned oldest_unsent();
    for (int unsigned index = 0; index < write_count; index++) begin
      if (writes[index].taken && !writes[index].dropped && !writes[index].sent) return index;
    end
    return NO_WRITE;
  endfunction

  function automatic bit held_owed();
    for (int unsigned index = 0; index < write_count; index++) begin
      if (writes[index].path == PATH_HELD && !writes[index].dropped
          && (writes[index].committed || writes[index].early) && !writes[index].answered) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit direct_waiting();
    for (int unsigned index = 0; index < write_count; index++) begin
      if (writes[index].path == PATH_DIRECT && writes[index].sent && !writes[index].answered) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int unsigned lane_writes_open();
    int unsigned count = 0;
    for (int unsigned id = 0; id < AXI_IDS; id++) count += merge_expect[id].size();
    return count;
  endfunction

  // LANE SIDE DRIVER
  // Beats change at the falling edge and are sampled at the rising edge, as the router does.
  always @(negedge clk) begin
    if (!rst_n) begin
      aw_active = 1'b0;
      w_active  = 1'b0;
    end else begin
      // The lanes keep at most MAX_OUTSTANDING writes waiting for their B.
      if (!aw_active && !intake_pause && (next_aw < write_count)
          && (lane_writes_open() < MAX_OUTSTANDING)
          && ($urandom_range(
              0, 99
          ) < aw_rate)) begin
        aw_active = 1'b1;
      end
      if (!w_active && (w_pending.size() != 0) && ($urandom_range(0, 99) < w_rate)) begin
        w_active = 1'b1;
      end
    end
    voted.aw_valid = aw_active;
    voted.aw_held  = 1'b0;
    for (int copy = 0; copy < LANES; copy++) begin
      voted.aw_copy[copy] = aw_active ? writes[next_aw].aw : '0;
    end
    voted.w_valid = w_active;
    w_data_driven = w_active ? beat_store[writes[w_pending[0]].first_beat+w_beat].data : '0;
  end

  always_comb begin
    for (int copy = 0; copy < LANES; copy++) begin
      voted.w_copy[copy] = '0;
      if (w_active) begin
        voted.w_copy[copy] = beat_store[writes[w_pending[0]].first_beat+w_beat];
        voted.w_copy[copy].check = w_check;
      end
    end
  end

  assign voted.ar_valid = 1'b0;
  assign voted.ar_copy  = '0;

  // DEVICE MODEL
  typedef struct {
    logic [EGRESS_ID_W-1:0] id;
    axi_resp_e              resp;
    longint                 due;
  } device_b_t;

  axi_ax_t dev_aw_q[$];
  logic [EGRESS_ID_W-1:0] dev_awid_q[$];
  axi_w_t dev_w_q[$];
  device_b_t dev_b_q[$];
  int unsigned dev_b_write[$];

  always @(negedge clk) begin
    m_awready = ($urandom_range(0, 99) < device_aw_rate);
    m_wready = ($urandom_range(0, 99) < device_w_rate);
    m_arready = 1'b1;
    m_rvalid = 1'b0;
    m_rid = '0;
    m_rdata = '0;
    m_rresp = '0;
    m_rlast = 1'b0;
    m_bvalid = 1'b0;
    m_bid = '0;
    m_bresp = '0;
    if (!b_stall && (dev_b_q.size() != 0) && (dev_b_q[0].due <= cycle)) begin
      m_bvalid = 1'b1;
      m_bid = dev_b_q[0].id;
      m_bresp = dev_b_q[0].resp;
    end
    merge_rsp.b_ready = ($urandom_range(0, 99) < merge_b_rate);
    merge_rsp.r_ready = 1'b1;
    merge_rsp.r_next_ready = 1'b0;
  end

  // The lanes issue no reads in this bench
  always @(posedge clk) begin
    if (rst_n && m_arvalid) fail($sformatf("AR id %0h addr %h reached the device", m_arid, m_ar.addr));
  end

  // REFERENCE MODEL AND CHECKS AT THE RISING EDGE
  always @(posedge clk) begin
    int unsigned index;
    axi_w_t want;
    if (rst_por_n) begin
      // Voted AW taken by the buffer
      if (voted.aw_valid && voted.aw_ready) begin
        index = next_aw;
        writes[index].taken = 1'b1;
        writes[index].taken_cycle = cycle;
        writes[index].path = (lanetime.dmr && (writes[index].beats <= HOLD_BEATS)) ? PATH_HELD
            : PATH_DIRECT;
        if (writes[index].path == PATH_DIRECT) begin
          output_commits_expect++;
          aw_expect_q.push_back(cycle);
        end
        merge_expect[writes[index].aw.id].push_back(index);
        w_pending.push_back(index);
        next_aw++;
        aw_active = 1'b0;
      end

      // Voted W beat taken
      if (voted.w_valid && voted.w_ready) begin
        index = w_pending[0];
        writes[index].placed_beats++;
        if (writes[index].path == PATH_DIRECT) w_expect_q.push_back(cycle);
        if (w_beat + 1 == writes[index].beats) begin
          writes[index].placed = 1'b1;
          void'(w_pending.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
        w_active = 1'b0;
      end

      // Device AW: order, payload, hold mark and the wait for direct B responses
      if (m_awvalid && m_awready) begin
        index = oldest_unsent();
        if (index == NO_WRITE) begin
          fail("device AW with no write owed");
        end else begin
          if (m_aw != writes[index].aw) begin
            fail($sformatf("device AW out of order or corrupt, expected write %0d", index));
          end
          if (m_awid[EGRESS_ID_W-1] != (writes[index].path == PATH_HELD)) begin
            fail($sformatf("write %0d left with ID bit 4 = %0b", index, m_awid[EGRESS_ID_W-1]));
          end
          if (writes[index].path == PATH_HELD && !writes[index].committed
              && !writes[index].early) begin
            fail($sformatf("uncommitted write %0d left the buffer", index));
          end
          if (writes[index].path == PATH_HELD && direct_waiting()) begin
            fail($sformatf("held write %0d left while a direct write waits for its B", index));
          end
          if (writes[index].path == PATH_DIRECT && held_owed()) begin
            fail($sformatf("direct write %0d left while a held write is owed", index));
          end
          writes[index].sent = 1'b1;
          device_writes++;
          device_seen.push_back(index);
        end
        dev_aw_q.push_back(m_aw);
        dev_awid_q.push_back(m_awid);
      end

      // Device W beats are matched to the AWs in order
      if (m_wvalid && m_wready) begin
        dev_w_q.push_back('{check: '0, data: m_wdata, strb: m_wstrb, last: m_wlast});
      end
      while ((device_seen.size() != 0) && (dev_aw_q.size() != 0)
             && (dev_w_q.size() >= writes[device_seen[0]].beats)) begin
        index = device_seen[0];
        for (int unsigned beat = 0; beat < writes[index].beats; beat++) begin
          want = beat_store[writes[index].first_beat+beat];
          if (beat_ue[writes[index].first_beat+beat]) begin
            if (dev_w_q[beat].strb != '0 || dev_w_q[beat].last != want.last) begin
              fail($sformatf("write %0d beat %0d left uncorrectable without null strobes", index,
                             beat));
            end
          end else if (dev_w_q[beat].data != want.data || dev_w_q[beat].strb != want.strb
              || dev_w_q[beat].last != want.last) begin
            fail($sformatf("write %0d beat %0d reached the device corrupt", index, beat));
          end
        end
        repeat (writes[index].beats) void'(dev_w_q.pop_front());
        dev_b_q.push_back('{id: dev_awid_q[0], resp: writes[index].device_resp,
                          due: cycle + $urandom_range(1, b_latency_max)});
        dev_b_write.push_back(index);
        void'(dev_aw_q.pop_front());
        void'(dev_awid_q.pop_front());
        void'(device_seen.pop_front());
      end

      // Device B
      if (m_bvalid && m_bready) begin
        index = dev_b_write.pop_front();
        void'(dev_b_q.pop_front());
        writes[index].answered = 1'b1;
        if (writes[index].path == PATH_HELD && writes[index].device_resp != RESP_OKAY) begin
          error_addr_expect.push_back(writes[index].aw.addr[31:0]);
        end
      end

      // B toward the merge: per ID in voted order, posted OKAY only once placed
      if (merge_rsp.b_valid && merge_rsp.b_ready) begin
        if (merge_expect[merge_rsp.b.id].size() == 0) begin
          fail($sformatf("B for ID %0d at the merge with no write owed", merge_rsp.b.id));
        end else begin
          index = merge_expect[merge_rsp.b.id].pop_front();
          merge_responses++;
          if (writes[index].path == PATH_HELD) begin
            if (!writes[index].placed)
              fail($sformatf("posted B of write %0d before its last beat", index));
            if (merge_rsp.b.resp != RESP_OKAY) fail("posted B is not OKAY");
            writes[index].posted = 1'b1;
          end else begin
            if (!writes[index].answered) fail($sformatf("B of write %0d before the device", index));
            if (merge_rsp.b.resp != writes[index].device_resp) fail("direct B response changed");
          end
        end
      end
      if (merge_rsp.b_valid && merge_rsp.b_held) fail("held B reached the merge");

      // Slots free once the B is back and the posted OKAY has gone
      for (int unsigned write = 0; write < write_count; write++) begin
        if (occupies(write) && writes[write].answered && writes[write].posted) begin
          writes[write].freed = 1'b1;
        end
      end

      // Early release by the specification's rule
      if (rst_n && lanetime.dmr && voted.aw_valid && !(voted.aw_valid && voted.aw_ready)
          && !model_fits(
              writes[next_aw].aw.len
          ) && !released_occupied()) begin
        index = oldest_uncommitted();
        if (index != NO_WRITE && writes[index].placed) begin
          writes[index].early = 1'b1;
          output_commits_expect++;
        end
      end

      // Commit, discard and the supervisor reset
      if (hold_ctl.commit) begin
        for (int unsigned write = 0; write < write_count; write++) begin
          if (occupies(write)) writes[write].committed = 1'b1;
        end
      end else if (hold_ctl.discard) begin
        for (int unsigned write = 0; write < write_count; write++) begin
          if (occupies(write) && !writes[write].committed && !writes[write].early) begin
            writes[write].dropped = 1'b1;
          end
        end
      end
      if (!rst_n) begin
        for (int unsigned write = 0; write < write_count; write++) begin
          if (writes[write].taken && !writes[write].placed && writes[write].path == PATH_DIRECT
              && stop_on_cut) begin
            fail($sformatf("direct write %0d cut by the reset", write));
          end
          if (occupies(
                  write
              ) && (!(writes[write].committed || writes[write].early) ||
                    !writes[write].placed)) begin
            writes[write].dropped = 1'b1;
          end
          if (occupies(write)) writes[write].posted = 1'b1;
        end
        for (int unsigned id = 0; id < AXI_IDS; id++) merge_expect[id].delete();
        w_pending.delete();
        w_beat = 0;
        aw_expect_q.delete();
        w_expect_q.delete();
      end

      // Observed pulses and events
      if (hold_ctl.output_commit) output_commits_seen++;
      if (egress_events.valid[0]) egress_events_seen++;
      if (hold_events.valid[0]) begin
        held_events_seen++;
        if (hold_events.event_rec[0].kind != EVT_HELD_B_ERROR) fail("hold buffer event kind");
        if (error_addr_expect.size() == 0) begin
          fail("HELD_B_ERROR with no failed held write");
        end else if (hold_events.event_rec[0].addr[31:0] != error_addr_expect.pop_front()) begin
          fail("HELD_B_ERROR names the wrong address");
        end
      end
    end
  end

  // TMR PASS-THROUGH TIMING
  // A direct beat taken at cycle c is presented at c + 2, or on the cycle after the beat ahead of
  // it on the same channel was accepted.
  always @(posedge clk) begin
    if (rst_n) begin
      if (m_awvalid && !aw_presented && !m_awid[EGRESS_ID_W-1]) begin
        if (aw_expect_q.size() == 0) begin
          fail("direct AW presented with no voted AW");
        end else begin
          timing_checks++;
          expect_value("direct AW presentation cycle", cycle,
                       (aw_expect_q[0] + EGRESS_STAGES > last_aw_accept + 1)
                       ? aw_expect_q[0] + EGRESS_STAGES : last_aw_accept + 1);
          void'(aw_expect_q.pop_front());
        end
      end
      if (m_wvalid && !w_presented && (w_expect_q.size() != 0)) begin
        timing_checks++;
        expect_value("direct W presentation cycle", cycle,
                     (w_expect_q[0] + EGRESS_STAGES > last_w_accept + 1)
                     ? w_expect_q[0] + EGRESS_STAGES : last_w_accept + 1);
        void'(w_expect_q.pop_front());
      end
    end
    aw_presented <= m_awvalid && !m_awready;
    w_presented  <= m_wvalid && !m_wready;
    if (m_awvalid && m_awready) last_aw_accept <= cycle;
    if (m_wvalid && m_wready) last_w_accept <= cycle;
  end

  // SEQUENCE HELPERS
  task automatic reset_all();
    rst_por_n = 1'b0;
    rst_n = 1'b0;
    hold_ctl.commit = 1'b0;
    hold_ctl.discard = 1'b0;
    lanetime.dmr = 1'b0;
    lanetime.offset = '0;
    lanetime.skew = '0;
    lanetime.vote_mask = '1;
    lanetime.running = 1'b1;
    lanetime.grant_enable = 1'b1;
    lanetime.draining = 1'b0;
    lanetime.restart = 1'b0;
    repeat (4) @(negedge clk);
    rst_por_n = 1'b1;
    rst_n = 1'b1;
  endtask

  task automatic pulse_commit();
    @(negedge clk);
    hold_ctl.commit = 1'b1;
    @(negedge clk);
    hold_ctl.commit = 1'b0;
  endtask

  function automatic bit posted_owed();
    for (int unsigned index = 0; index < write_count; index++) begin
      if (writes[index].path == PATH_HELD && writes[index].placed && !writes[index].posted
          && !writes[index].dropped) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A rollback discards only after the merge has no open transaction, so every posted OKAY of a
  // placed write has gone by then.
  task automatic pulse_discard();
    int unsigned waited = 0;
    while (posted_owed() && waited < TIMEOUT_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    if (posted_owed()) fail("posted OKAYs still owed before the discard");
    @(negedge clk);
    hold_ctl.discard = 1'b1;
    @(negedge clk);
    hold_ctl.discard = 1'b0;
  endtask

  function automatic bit all_taken();
    return next_aw == write_count && w_pending.size() == 0;
  endfunction

  // Every write is settled: dropped, or answered at the device when it left
  function automatic bit all_settled();
    if (!all_taken()) return 1'b0;
    for (int unsigned index = 0; index < write_count; index++) begin
      if (writes[index].dropped) continue;
      if (writes[index].path == PATH_HELD && !writes[index].freed) return 1'b0;
      if (writes[index].path == PATH_DIRECT && !writes[index].answered) return 1'b0;
    end
    return (dev_b_q.size() == 0);
  endfunction

  task automatic settle(input string what);
    bit done = 1'b0;
    int unsigned waited = 0;
    while (!done && waited < TIMEOUT_CYCLES) begin
      @(negedge clk);
      done = all_settled();
      waited++;
    end
    if (!done) begin
      fail($sformatf("timed out settling %s", what));
      for (int unsigned index = 0; index < write_count; index++) begin
        $display({"  write %0d path=%0d taken=%0b placed=%0b committed=%0b early=%0b",
                  " dropped=%0b sent=%0b answered=%0b posted=%0b freed=%0b"}, index,
                   writes[index].path, writes[index].taken, writes[index].placed,
                   writes[index].committed, writes[index].early, writes[index].dropped,
                   writes[index].sent, writes[index].answered, writes[index].posted,
                   writes[index].freed);
      end
    end
    repeat (20) @(negedge clk);
  endtask

  task automatic take_all(input string what);
    bit done = 1'b0;
    int unsigned waited = 0;
    while (!done && waited < TIMEOUT_CYCLES) begin
      @(negedge clk);
      done = all_taken();
      waited++;
    end
    if (!done) fail($sformatf("timed out taking %s", what));
  endtask

  function automatic void check_end_state(input bit want_empty);
    int unsigned seen = 0;
    for (int unsigned index = 0; index < write_count; index++) begin
      if (writes[index].dropped && writes[index].sent)
        fail($sformatf("dropped write %0d left", index));
      if (!writes[index].dropped && writes[index].taken && !writes[index].sent
          && (writes[index].path == PATH_DIRECT || writes[index].committed
              || writes[index].early)) begin
        fail($sformatf("released write %0d never reached the device", index));
      end
      if (writes[index].sent) seen++;
    end
    for (int unsigned id = 0; id < AXI_IDS; id++) begin
      if (merge_expect[id].size() != 0)
        fail($sformatf("ID %0d still owed %0d B at the merge", id, merge_expect[id].size()));
    end
    expect_value("output commits", output_commits_seen, output_commits_expect);
    expect_value("HELD_B_ERROR events still owed", error_addr_expect.size(), 0);
    expect_value("egress stray or dropped events", egress_events_seen, 0);
    if (want_empty) begin
      expect_value("empty", hold_ctl.empty, 1);
      expect_value("drained", hold_ctl.drained, 1);
      expect_value("held writes", status.held_writes, 0);
      expect_value("egress idle", drain.egress_idle, 1);
    end
  endfunction

  // TESTS
  task automatic test_tmr_pass();
    lanetime.dmr = 1'b0;
    merge_b_rate = $urandom_range(40, 100);
    add_random_writes(120, 7);
    take_all("TMR writes");
    settle("TMR writes");
    check_end_state(1'b1);
  endtask

  task automatic test_dmr_hold();
    int unsigned sent_before;
    lanetime.dmr = 1'b1;
    add_random_writes(10, 3);
    take_all("held writes");
    repeat (200) @(negedge clk);
    sent_before = 0;
    for (int unsigned index = 0; index < write_count; index++) begin
      if (writes[index].sent) sent_before++;
    end
    expect_value("writes at the device before commit", sent_before, 0);
    expect_value("held writes before commit", status.held_writes, 10);
    expect_value("drained before commit", hold_ctl.drained, 1);
    expect_value("empty before commit", hold_ctl.empty, 0);
    for (int id = 0; id < AXI_IDS; id++) begin
      expect_value($sformatf("posted B owed for ID %0d", id), merge_expect[id].size(), 0);
    end
    pulse_commit();
    settle("held writes");
    check_end_state(1'b1);
  endtask

  task automatic test_commit_drain();
    lanetime.dmr  = 1'b1;
    b_latency_max = 40;
    add_random_writes(12, 3);
    take_all("first epoch");
    repeat (20) @(negedge clk);
    b_stall = 1'b1;
    pulse_commit();
    add_random_writes(12, 3);
    repeat (300) @(negedge clk);
    expect_value("drained while B stalled", hold_ctl.drained, 0);
    b_stall = 1'b0;
    take_all("second epoch");
    repeat (400) @(negedge clk);
    pulse_commit();
    settle("both epochs");
    check_end_state(1'b1);
  endtask

  // One copy of a hold-buffer register and one of an egress register are flipped while held
  // writes wait. Each unit raises its flag, and every write still reaches the device after the
  // commit.
  task automatic test_tmr_flag();
    lanetime.dmr = 1'b1;
    add_random_writes(8, 3);
    take_all("held writes");
    repeat (20) @(negedge clk);
    expect_value("hold correction flag cycles before the upset", hold_corrected_cycles, 0);
    expect_value("egress correction flag cycles before the upset", egress_corrected_cycles, 0);
    copy_flipped = 1'b1;
    u_hold_buffer.u_control.u_live.g_copy[1].u_copy.copy_q[0] = !u_hold_buffer.u_control.u_live.g_copy[1].u_copy.copy_q[0];
    u_egress.u_drain.g_copy[2].u_copy.copy_q[0] = !u_egress.u_drain.g_copy[2].u_copy.copy_q[0];
    repeat (4) @(negedge clk);
    copy_flipped = 1'b0;
    expect_value("hold correction flag rose after the upset", hold_corrected_cycles != 0, 1);
    expect_value("egress correction flag rose after the upset", egress_corrected_cycles != 0, 1);
    pulse_commit();
    settle("held writes after the upset");
    check_end_state(1'b1);
  endtask

  task automatic test_discard();
    lanetime.dmr = 1'b1;
    add_random_writes(6, 3);
    take_all("committed epoch");
    repeat (10) @(negedge clk);
    b_stall = 1'b1;
    pulse_commit();
    add_random_writes(7, 3);
    take_all("discarded epoch");
    repeat (30) @(negedge clk);
    pulse_discard();
    expect_value("held writes after discard", status.held_writes, 6);
    b_stall = 1'b0;
    settle("discard");
    for (int unsigned index = 6; index < 13; index++) begin
      if (!writes[index].dropped) fail($sformatf("write %0d was not discarded", index));
    end
    check_end_state(1'b1);
  endtask

  task automatic test_early_full(input bit by_beats);
    lanetime.dmr = 1'b0;
    b_stall = 1'b1;
    add_write(3, 0, RESP_OKAY);
    take_all("TMR write");
    repeat (20) @(negedge clk);
    lanetime.dmr = 1'b1;
    if (by_beats) begin
      for (int unsigned index = 0; index < 4; index++) add_write(index, 15, RESP_OKAY);
      add_write(9, 7, RESP_OKAY);
    end else begin
      for (int unsigned index = 0; index <= HOLD_WRITES; index++) begin
        add_write((index % 15 >= 3) ? index % 15 + 1 : index % 15, 0, RESP_OKAY);
      end
    end
    repeat (400) @(negedge clk);
    expect_value("writes taken while full", next_aw, write_count - 1);
    expect_value("early write waits for the TMR B", writes[1].sent, 0);
    if (!writes[1].early) fail("oldest held write was not released early");
    b_stall = 1'b0;
    take_all("write behind the full buffer");
    repeat (300) @(negedge clk);
    if (writes[2].early) fail("more than one write released early");
    pulse_discard();
    settle("early release");
    check_end_state(1'b1);
  endtask

  // With to_tmr set the reset also ends DMR mode, as the sequencer's reset does, and TMR writes
  // must wait until the committed held writes are answered.
  task automatic test_sup_reset(input bit to_tmr);
    int unsigned direct_taken;
    lanetime.dmr  = 1'b1;
    stop_on_cut   = 1'b1;
    device_w_rate = 30;
    add_write(1, 15, RESP_OKAY);
    add_write(2, 15, RESP_OKAY);
    add_write(1, 3, RESP_OKAY);
    take_all("committed writes");
    repeat (10) @(negedge clk);
    b_stall = 1'b1;
    pulse_commit();
    add_write(5, 7, RESP_OKAY);
    add_write(6, 7, RESP_OKAY);
    take_all("uncommitted writes");
    add_write(7, 15, RESP_OKAY);
    wait (writes[1].sent);
    repeat (3) @(negedge clk);
    rst_n = 1'b0;
    if (to_tmr) lanetime.dmr = 1'b0;
    repeat (6) @(negedge clk);
    rst_n = 1'b1;
    if (to_tmr) begin
      add_random_writes(4, 3);
      repeat (300) @(negedge clk);
      direct_taken = 0;
      for (int unsigned index = 0; index < write_count; index++) begin
        if (writes[index].taken && writes[index].path == PATH_DIRECT) direct_taken++;
      end
      expect_value("TMR writes taken while held writes are owed", direct_taken, 0);
    end
    b_stall = 1'b0;
    for (int unsigned index = 0; index < 3; index++) begin
      if (writes[index].dropped) fail($sformatf("committed write %0d dropped by the reset", index));
    end
    device_w_rate = 100;
    add_random_writes(8, 3);
    take_all("writes after the reset");
    pulse_commit();
    settle("writes after the reset");
    check_end_state(1'b1);
  endtask

  task automatic test_b_error();
    lanetime.dmr = 1'b1;
    add_write(4, 1, RESP_OKAY);
    add_write(5, 0, RESP_SLVERR);
    add_write(4, 2, RESP_DECERR);
    add_write(6, 0, RESP_OKAY);
    take_all("error writes");
    pulse_commit();
    settle("error writes");
    expect_value("HELD_B_ERROR events", held_events_seen, 2);
    check_end_state(1'b1);
  endtask

  task automatic test_long_write();
    lanetime.dmr = 1'b1;
    add_random_writes(3, 3);
    add_write(8, 79, RESP_OKAY);
    add_random_writes(2, 3);
    take_all("long write");
    pulse_commit();
    settle("long write");
    if (writes[3].path != PATH_DIRECT) fail("long write was held");
    for (int unsigned index = 0; index < 3; index++) begin
      if (!writes[index].early)
        fail($sformatf("write %0d ahead of the long write not released", index));
    end
    check_end_state(1'b1);
  endtask

  task automatic test_ram_upset();
    int unsigned slot;
    int unsigned position;
    lanetime.dmr = 1'b1;
    add_write(2, 3, RESP_OKAY);
    add_write(3, 3, RESP_OKAY);
    take_all("upset writes");
    repeat (10) @(negedge clk);

    // Draw the bit first, because Verilator expands ^= and would draw a random index twice
    for (int unsigned beat = 0; beat < 8; beat++) begin
      slot = beat;
      position = $urandom_range(0, AXI_DATA_W+AXI_STRB_W+8);
      u_hold_buffer.u_beats.u_ram.mem[slot][position] ^= 1'b1;
    end
    pulse_commit();
    settle("upset writes");
    check_end_state(1'b1);
  endtask

  // Two data bits of one held beat are flipped, which it cannot correct. The data is found in
  // the stored word first, because the test does not assume the word's layout.
  task automatic test_ram_ue();
    int unsigned slot;
    int unsigned first;
    int unsigned second;
    int offset;
    lanetime.dmr = 1'b1;
    add_write(2, 3, RESP_OKAY);
    add_write(3, 3, RESP_OKAY);
    take_all("uncorrectable beat");
    repeat (10) @(negedge clk);

    slot = $urandom_range(0, 7);
    offset = -1;
    for (int position = 0;
         position + AXI_DATA_W <= $bits(u_hold_buffer.u_beats.u_ram.mem[slot]); position++) begin
      if (offset < 0 && u_hold_buffer.u_beats.u_ram.mem[slot][position+:AXI_DATA_W] ==
          beat_store[slot].data) begin
        offset = position;
      end
    end
    if (offset < 0) begin
      fail($sformatf("data of beat %0d not found in its stored word", slot));
      return;
    end
    first = $urandom_range(0, AXI_DATA_W - 1);
    second = (first + $urandom_range(1, AXI_DATA_W - 1)) % AXI_DATA_W;
    u_hold_buffer.u_beats.u_ram.mem[slot][offset+first] ^= 1'b1;
    u_hold_buffer.u_beats.u_ram.mem[slot][offset+second] ^= 1'b1;
    beat_ue[slot] = 1'b1;
    pulse_commit();
    settle("uncorrectable beat");
    check_end_state(1'b1);
  endtask

  // The lane is retired while TMR bursts are still streaming, so direct and held writes meet.
  task automatic test_retire_mid_burst();
    lanetime.dmr  = 1'b0;
    device_w_rate = 50;
    add_random_writes(40, 15);
    repeat ($urandom_range(20, 120)) @(negedge clk);
    lanetime.dmr = 1'b1;
    take_all("writes across the retire");
    pulse_commit();
    settle("writes across the retire");
    check_end_state(1'b1);
  endtask

  // The mode returns to TMR while committed writes still wait for their B, which the sequencer
  // avoids, so the buffer's own wait is what keeps the order.
  task automatic test_tmr_after_commit();
    lanetime.dmr = 1'b1;
    add_random_writes(8, 3);
    take_all("held writes");
    b_stall = 1'b1;
    pulse_commit();
    lanetime.dmr = 1'b0;
    add_random_writes(8, 3);
    repeat (300) @(negedge clk);
    expect_value("TMR writes taken while held writes are owed", next_aw, 8);
    b_stall = 1'b0;
    take_all("TMR writes");
    settle("TMR writes after the commit");
    check_end_state(1'b1);
  endtask

  task automatic test_dmr_random();
    lanetime.dmr   = 1'b1;
    merge_b_rate   = $urandom_range(40, 100);
    device_aw_rate = $urandom_range(30, 100);
    device_w_rate  = $urandom_range(30, 100);
    b_latency_max  = $urandom_range(1, 40);
    for (int unsigned epoch = 0; epoch < 12; epoch++) begin
      add_random_writes($urandom_range(1, 20), $urandom_range(0, 15));
      take_all("random epoch");
      repeat ($urandom_range(0, 60)) @(negedge clk);
      if ($urandom_range(0, 3) == 0) begin
        pulse_discard();
      end else begin
        pulse_commit();
      end
      repeat ($urandom_range(0, 60)) @(negedge clk);
    end
    pulse_commit();
    settle("random epochs");
    check_end_state(1'b1);
  endtask

  // MAIN SEQUENCE
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "tmr_pass";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    write_count = 0;
    beat_count = 0;
    next_aw = 0;
    w_beat = 0;
    aw_active = 1'b0;
    w_active = 1'b0;
    aw_rate = 60;
    w_rate = 80;
    device_aw_rate = 70;
    device_w_rate = 70;
    b_latency_max = 12;
    merge_b_rate = 100;
    b_stall = 1'b0;
    intake_pause = 1'b0;
    stop_on_cut = 1'b0;
    output_commits_seen = 0;
    output_commits_expect = 0;
    held_events_seen = 0;
    egress_events_seen = 0;
    device_writes = 0;
    merge_responses = 0;
    timing_checks = 0;
    last_aw_accept = 0;
    last_w_accept = 0;
    copy_flipped = 1'b0;
    hold_corrected_cycles = 0;
    egress_corrected_cycles = 0;
    flag_errors = 0;
    reset_all();

    case (test_name)
      "tmr_pass": test_tmr_pass();
      "dmr_hold": test_dmr_hold();
      "commit_drain": test_commit_drain();
      "discard": test_discard();
      "early_full_writes": test_early_full(1'b0);
      "early_full_beats": test_early_full(1'b1);
      "sup_reset": test_sup_reset(1'b0);
      "sup_reset_tmr": test_sup_reset(1'b1);
      "b_error": test_b_error();
      "long_write": test_long_write();
      "ram_upset": test_ram_upset();
      "ram_ue": test_ram_ue();
      "dmr_random": test_dmr_random();
      "tmr_after_commit": test_tmr_after_commit();
      "retire_mid_burst": test_retire_mid_burst();
      "tmr_flag": test_tmr_flag();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    errors += flag_errors;

    $display("TEST %s seed=%0d %s writes=%0d device=%0d merge_b=%0d timed=%0d errors=%0d",
             test_name, seed, (errors == 0) ? "PASS" : "FAIL", write_count, device_writes,
             merge_responses, timing_checks, errors);
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES * 4) @(posedge clk);
    $display("TEST %s seed=%0d FAIL watchdog expired", test_name, seed);
    $finish;
  end

endmodule
