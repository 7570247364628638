// Test plan cover points of the request, response and interrupt paths and of the hold buffer.

`define CV_COVER(name, expr) \
  name : cover property (@(posedge clk) disable iff (!rst_ni) expr);

module cv_cover_points_axi
  import cv_pkg::*;
#(
    parameter int unsigned SRAM_BYTES = SRAM_BYTES_FULL
) (
    input logic                                           clk,
    input logic                                           rst_ni,
    // lane ports
    input logic    [         LANES-1:0]                   lane_awvalid,
    input logic    [         LANES-1:0]                   lane_awready,
    input logic    [         LANES-1:0][  AXI_ADDR_W-1:0] lane_awaddr,
    input logic    [         LANES-1:0]                   lane_wvalid,
    input logic    [         LANES-1:0]                   lane_wready,
    input logic    [         LANES-1:0]                   lane_arvalid,
    input logic    [         LANES-1:0]                   lane_arready,
    input logic    [         LANES-1:0][  AXI_ADDR_W-1:0] lane_araddr,
    input logic    [         LANES-1:0][       IRQ_W-1:0] lane_irq,
    input logic    [         LANES-1:0]                   lane_halt,
    input logic    [     SYS_IRQ_W-1:0]                   sys_irq,
    // egress port
    input logic                                           m_awvalid,
    input logic                                           m_awready,
    input logic    [   EGRESS_ID_W-1:0]                   m_awid,
    input logic                                           m_wvalid,
    input logic                                           m_wready,
    input logic                                           m_wlast,
    input logic                                           m_bvalid,
    input logic                                           m_bready,
    input logic    [   EGRESS_ID_W-1:0]                   m_bid,
    input logic                                           m_arvalid,
    input logic                                           m_arready,
    input logic    [   EGRESS_ID_W-1:0]                   m_arid,
    input logic                                           m_rvalid,
    input logic                                           m_rready,
    input logic    [   EGRESS_ID_W-1:0]                   m_rid,
    input logic                                           m_rlast,
    input logic                                           egress_valid,
    input event_t                                         egress_rec,
    // lane time and status
    input logic    [         LANES-1:0][    OFFSET_W-1:0] offset,
    input logic    [      OFFSET_W-1:0]                   skew,
    input logic    [         LANES-1:0]                   vote_mask,
    input logic                                           dmr,
    input logic                                           restart,
    input logic                                           supervisor_reset,
    input logic                                           hold_drained,
    input logic    [HOLD_WRITE_IDX_W:0]                   held_writes,
    input logic    [AXI_ADDR_W-1:SRAM_WINDOW_ALIGN_W]     sram_base,
    // common grants and the heads the voter takes
    input logic                                           grant_aw,
    input logic                                           grant_w,
    input logic                                           grant_ar,
    input logic    [         LANES-1:0]                   w_head_valid,
    input axi_w_t  [         LANES-1:0]                   w_head,
    input logic    [         LANES-1:0]                   w_pop,
    // voted beats
    input logic                                           voted_aw_valid,
    input logic                                           voted_aw_ready,
    input axi_ax_t [         LANES-1:0]                   voted_aw_copy,
    input logic                                           voted_ar_valid,
    input logic                                           voted_ar_ready,
    input axi_ax_t [         LANES-1:0]                   voted_ar_copy,
    input logic                                           route_aw_passed,
    // device writes into the hold buffer
    input logic                                           device_aw_valid,
    input logic                                           device_aw_ready,
    input axi_ax_t [         LANES-1:0]                   device_aw_copy,
    // order entries
    input logic                                           rd_alloc_valid,
    input logic                                           rd_alloc_ready,
    input dest_e                                          rd_alloc_dest,
    input logic    [      AXI_ID_W-1:0]                   rd_alloc_id,
    input logic                                           wr_alloc_valid,
    input logic                                           wr_alloc_ready,
    input dest_e                                          wr_alloc_dest,
    input logic    [      AXI_ID_W-1:0]                   wr_alloc_id,
    // responses toward the lanes
    input logic                                           resp_r_valid,
    input rsp_r_t                                         resp_r,
    input logic                                           resp_b_valid,
    input rsp_b_t                                         resp_b,
    // response sources of the merge
    input logic                                           sram_r_valid,
    input logic                                           sram_r_ready,
    input logic                                           sram_b_valid,
    input logic                                           device_r_valid,
    input logic                                           device_r_ready,
    input logic                                           device_r_next_valid,
    input logic                                           device_r_next_ready,
    input logic                                           device_b_valid,
    // egress R buffer
    input logic                                           buffer_r_valid,
    input logic                                           buffer_r_ready,
    input logic                                           buffer_r_next_valid,
    input logic                                           buffer_r_next_ready,
    // interrupt synchronizer copies
    input logic    [         LANES-1:0][   SYS_IRQ_W-1:0] irq_sync
);

  localparam int unsigned DELAY = 8;
  localparam int unsigned OPEN_W = 6;
  localparam logic [AXI_ADDR_W-1:0] WINDOW_BYTES = AXI_ADDR_W'(SRAM_BYTES);

  // ROUTING
  logic [AXI_ADDR_W-1:0] window_first;

  assign window_first = {sram_base, SRAM_WINDOW_ALIGN_W'(0)};

  function automatic logic in_window(input logic [AXI_ADDR_W-1:0] addr,
                                     input logic [AXI_ADDR_W-1:0] first);
    return addr >= first && addr - first < WINDOW_BYTES;
  endfunction

  // The router passes every copy on, so the address of a voted beat is their majority.
  function automatic logic [AXI_ADDR_W-1:0] majority_addr(input axi_ax_t [LANES-1:0] copy);
    return copy[0].addr == copy[1].addr ? copy[0].addr : copy[2].addr;
  endfunction

  function automatic logic [AXI_ID_W-1:0] majority_id(input axi_ax_t [LANES-1:0] copy);
    return copy[0].id == copy[1].id ? copy[0].id : copy[2].id;
  endfunction

  // LANE 0 HANDSHAKES BY AGE
  // Entry k is high when lane 0 handed over a device beat k cycles ago.
  logic [DELAY-1:0] device_aw_age_q;
  logic [DELAY-1:0] device_ar_age_q;
  logic [DELAY-1:0] aw_age_q;
  logic             device_aw_now;
  logic             device_ar_now;

  assign device_aw_now = lane_awvalid[0] && lane_awready[0] &&
      !in_window(lane_awaddr[0], window_first);
  assign device_ar_now = lane_arvalid[0] && lane_arready[0] &&
      !in_window(lane_araddr[0], window_first);

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      device_aw_age_q <= '0;
      device_ar_age_q <= '0;
      aw_age_q <= '0;
    end else begin
      device_aw_age_q <= {device_aw_age_q[DELAY-2:0], device_aw_now};
      device_ar_age_q <= {device_ar_age_q[DELAY-2:0], device_ar_now};
      aw_age_q <= {aw_age_q[DELAY-2:0], lane_awvalid[0] && lane_awready[0]};
    end
  end

  // Lane 0 hands a beat over at lane-relative t, which is absolute t + O_0, so common cycle
  // t + S + k lies S + k - O_0 cycles after its handshake.
  function automatic logic aged(input logic [DELAY-1:0] age_q, input int unsigned cycles);
    return cycles >= 1 && cycles <= DELAY && age_q[cycles-1];
  endfunction

  int unsigned latency_age;
  int unsigned w_grant_age;

  assign latency_age = int'(skew) + 3 - int'(offset[0]);
  assign w_grant_age = int'(skew) + 2 - int'(offset[0]);

  // EGRESS HISTORY
  logic m_awvalid_q;
  logic m_awready_q;
  logic m_arvalid_q;
  logic m_arready_q;
  logic aw_stalled_q;
  logic ar_stalled_q;
  logic aw_stalled_2q;
  logic ar_stalled_2q;
  logic grant_w_q;
  logic route_aw_passed_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      m_awvalid_q <= 1'b0;
      m_awready_q <= 1'b0;
      m_arvalid_q <= 1'b0;
      m_arready_q <= 1'b0;
      aw_stalled_q <= 1'b0;
      ar_stalled_q <= 1'b0;
      aw_stalled_2q <= 1'b0;
      ar_stalled_2q <= 1'b0;
      grant_w_q <= 1'b0;
      route_aw_passed_q <= 1'b0;
    end else begin
      m_awvalid_q <= m_awvalid;
      m_awready_q <= m_awready;
      m_arvalid_q <= m_arvalid;
      m_arready_q <= m_arready;
      aw_stalled_q <= m_awvalid && !m_awready;
      ar_stalled_q <= m_arvalid && !m_arready;
      aw_stalled_2q <= aw_stalled_q;
      ar_stalled_2q <= ar_stalled_q;
      grant_w_q <= grant_w;
      route_aw_passed_q <= route_aw_passed;
    end
  end

  logic aw_fresh;
  logic ar_fresh;
  logic aw_behind_stall;
  logic ar_behind_stall;

  // A beat is presented fresh when the channel showed nothing in the cycle before.
  assign aw_fresh = m_awvalid && !m_awvalid_q;
  assign ar_fresh = m_arvalid && !m_arvalid_q;

  // A beat presented right after the acceptance of a beat that had stalled
  assign aw_behind_stall = m_awvalid && m_awvalid_q && m_awready_q && aw_stalled_2q;
  assign ar_behind_stall = m_arvalid && m_arvalid_q && m_arready_q && ar_stalled_2q;

  logic idle_on_time;

  assign idle_on_time = (ar_fresh && aged(device_ar_age_q, latency_age)) ||
      (aw_fresh && aged(device_aw_age_q, latency_age));

  // EGRESS WRITES
  // Bursts whose AW was accepted and whose last W beat was not, and direct writes owed a B
  logic signed [OPEN_W-1:0] w_owed_q;
  logic        [OPEN_W-1:0] direct_open_q;
  logic        [OPEN_W-1:0] direct_by_id_q [AXI_IDS];
  logic                     direct_b_last;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      w_owed_q <= '0;
      direct_open_q <= '0;
      for (int unsigned id = 0; id < AXI_IDS; id++) direct_by_id_q[id] <= '0;
    end else begin
      w_owed_q <= w_owed_q + OPEN_W'(m_awvalid && m_awready) -
          OPEN_W'(m_wvalid && m_wready && m_wlast);
      direct_open_q <= direct_open_q + OPEN_W'(m_awvalid && m_awready && !m_awid[EGRESS_ID_W-1]) -
          OPEN_W'(m_bvalid && m_bready && !m_bid[EGRESS_ID_W-1]);
      for (int unsigned id = 0; id < AXI_IDS; id++) begin
        direct_by_id_q[id] <= direct_by_id_q[id] +
            OPEN_W'(m_awvalid && m_awready && m_awid == EGRESS_ID_W'(id)) -
            OPEN_W'(m_bvalid && m_bready && m_bid == EGRESS_ID_W'(id));
      end
    end
  end

  assign direct_b_last = m_bvalid && m_bready && !m_bid[EGRESS_ID_W-1] &&
      direct_open_q == OPEN_W'(1);

  // SUPERVISOR-RESET DRAIN
  // Egress transactions open per egress ID. A response for an ID with nothing open is a stray
  // and changes no count. The drain runs from the reset until nothing is owed.
  localparam int unsigned EGRESS_IDS = 1 << EGRESS_ID_W;

  logic [EGRESS_IDS-1:0][OPEN_W-1:0] egress_reads_q;
  logic [EGRESS_IDS-1:0][OPEN_W-1:0] egress_writes_q;
  logic                              egress_owed;
  logic                              drain_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      egress_reads_q <= '0;
      egress_writes_q <= '0;
    end else begin
      for (int unsigned id = 0; id < EGRESS_IDS; id++) begin
        logic read_done;
        logic write_done;
        read_done = m_rvalid && m_rready && m_rlast && m_rid == EGRESS_ID_W'(id) &&
            egress_reads_q[id] != '0;
        write_done = m_bvalid && m_bready && m_bid == EGRESS_ID_W'(id) &&
            egress_writes_q[id] != '0;
        egress_reads_q[id] <= egress_reads_q[id] +
            OPEN_W'(m_arvalid && m_arready && m_arid == EGRESS_ID_W'(id)) - OPEN_W'(read_done);
        egress_writes_q[id] <= egress_writes_q[id] +
            OPEN_W'(m_awvalid && m_awready && m_awid == EGRESS_ID_W'(id)) - OPEN_W'(write_done);
      end
    end
  end

  always_comb begin
    egress_owed = 1'b0;
    for (int unsigned id = 0; id < EGRESS_IDS; id++) begin
      egress_owed |= egress_reads_q[id] != '0 || egress_writes_q[id] != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      drain_q <= 1'b0;
    end else if (supervisor_reset) begin
      drain_q <= 1'b1;
    end else if (!egress_owed) begin
      drain_q <= 1'b0;
    end
  end

  // ORDER ENTRIES
  // Responses of one ID are issued in voted order, so each ID's destinations form a queue
  // that the last R beat, or the B, of that ID pops.
  logic [OPEN_W-1:0] reads_q;
  logic [OPEN_W-1:0] writes_q;
  logic [AXI_IDS-1:0][ORDER_ENTRIES-1:0] read_dest_q;
  logic [AXI_IDS-1:0][OPEN_W-1:0] read_count_q;
  logic [AXI_IDS-1:0][ORDER_ENTRIES-1:0] write_dest_q;
  logic [AXI_IDS-1:0][OPEN_W-1:0] write_count_q;
  logic rd_alloc;
  logic wr_alloc;
  logic r_done;

  assign rd_alloc = rd_alloc_valid && rd_alloc_ready;
  assign wr_alloc = wr_alloc_valid && wr_alloc_ready;
  assign r_done = resp_r_valid && resp_r.last;

  always_ff @(posedge clk) begin
    if (!rst_ni || supervisor_reset) begin
      reads_q <= '0;
      writes_q <= '0;
      read_dest_q <= '0;
      read_count_q <= '0;
      write_dest_q <= '0;
      write_count_q <= '0;
    end else begin
      reads_q <= reads_q + OPEN_W'(rd_alloc) - OPEN_W'(r_done);
      writes_q <= writes_q + OPEN_W'(wr_alloc) - OPEN_W'(resp_b_valid);
      for (int unsigned id = 0; id < AXI_IDS; id++) begin
        logic [ORDER_ENTRIES-1:0] reads;
        logic [OPEN_W-1:0] read_count;
        logic [ORDER_ENTRIES-1:0] writes;
        logic [OPEN_W-1:0] write_count;
        reads = read_dest_q[id];
        read_count = read_count_q[id];
        writes = write_dest_q[id];
        write_count = write_count_q[id];
        if (r_done && resp_r.id == AXI_ID_W'(id) && read_count != '0) begin
          reads = reads >> 1;
          read_count = read_count - 1'b1;
        end
        if (resp_b_valid && resp_b.id == AXI_ID_W'(id) && write_count != '0) begin
          writes = writes >> 1;
          write_count = write_count - 1'b1;
        end
        if (rd_alloc && rd_alloc_id == AXI_ID_W'(id) && read_count < OPEN_W'(ORDER_ENTRIES)) begin
          reads[read_count[ORDER_IDX_W-1:0]] = rd_alloc_dest == DEST_SRAM;
          read_count = read_count + 1'b1;
        end
        if (wr_alloc && wr_alloc_id == AXI_ID_W'(id) && write_count < OPEN_W'(ORDER_ENTRIES))
        begin
          writes[write_count[ORDER_IDX_W-1:0]] = wr_alloc_dest == DEST_SRAM;
          write_count = write_count + 1'b1;
        end
        read_dest_q[id] <= reads;
        read_count_q[id] <= read_count;
        write_dest_q[id] <= writes;
        write_count_q[id] <= write_count;
      end
    end
  end

  logic device_after_sram;

  assign device_after_sram = (rd_alloc && rd_alloc_dest == DEST_DEVICE &&
      read_dest_q[rd_alloc_id] != '0) || (wr_alloc && wr_alloc_dest == DEST_DEVICE &&
      write_dest_q[wr_alloc_id] != '0);

  // VOTED BEATS BY DESTINATION
  logic voted_ar_device;
  logic voted_ar_sram;
  logic voted_aw_device;
  logic voted_aw_sram;
  logic voted_ar_device_q;
  logic voted_ar_sram_q;
  logic voted_aw_device_q;
  logic voted_aw_sram_q;

  assign voted_ar_device = voted_ar_valid && voted_ar_ready &&
      !in_window(majority_addr(voted_ar_copy), window_first);
  assign voted_ar_sram = voted_ar_valid && voted_ar_ready &&
      in_window(majority_addr(voted_ar_copy), window_first);
  assign voted_aw_device = voted_aw_valid && voted_aw_ready &&
      !in_window(majority_addr(voted_aw_copy), window_first);
  assign voted_aw_sram = voted_aw_valid && voted_aw_ready &&
      in_window(majority_addr(voted_aw_copy), window_first);

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      voted_ar_device_q <= 1'b0;
      voted_ar_sram_q <= 1'b0;
      voted_aw_device_q <= 1'b0;
      voted_aw_sram_q <= 1'b0;
    end else begin
      voted_ar_device_q <= voted_ar_device;
      voted_ar_sram_q <= voted_ar_sram;
      voted_aw_device_q <= voted_aw_device;
      voted_aw_sram_q <= voted_aw_sram;
    end
  end

  // ALIGNED LANE HANDSHAKES
  // Each lane's handshake of lane-relative t is delayed to common cycle t + S. A reset is entered
  // in one absolute cycle, so a lane with a small offset may take a beat that the others never
  // see, and such a beat is dropped unvoted. The lone beat therefore counts outside a reset only.
  logic [LANES-1:0][MAX_OFFSET:0][2:0] beat_age_q;
  logic [LANES-1:0][2:0] aligned;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      beat_age_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        beat_age_q[lane] <= {beat_age_q[lane][MAX_OFFSET-1:0], {lane_arvalid[lane] &&
            lane_arready[lane], lane_wvalid[lane] && lane_wready[lane], lane_awvalid[lane] &&
            lane_awready[lane]}};
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (skew == offset[lane]) begin
        aligned[lane] = {lane_arvalid[lane] && lane_arready[lane], lane_wvalid[lane] &&
            lane_wready[lane], lane_awvalid[lane] && lane_awready[lane]};
      end else begin
        aligned[lane] = beat_age_q[lane][skew-offset[lane]-1'b1];
      end
    end
  end

  logic lone_beat;

  always_comb begin
    lone_beat = 1'b0;
    for (int unsigned channel = 0; channel < LANES; channel++) begin
      lone_beat |= vote_mask == '1 && !dmr && !supervisor_reset && skew >= offset[0] &&
          skew >= offset[1] &&
          skew >= offset[2] &&
          $countones({aligned[2][channel], aligned[1][channel], aligned[0][channel]}) == 1;
    end
  end

  // W COPIES THAT DIFFER IN CHECK BITS ONLY
  logic check_bits_only;

  always_comb begin
    check_bits_only = 1'b0;
    for (int unsigned first = 0; first < LANES; first++) begin
      for (int unsigned second = first + 1; second < LANES; second++) begin
        check_bits_only |= w_pop[first] && w_pop[second] && w_head_valid[first] &&
            w_head_valid[second] && w_head[first].data == w_head[second].data &&
            w_head[first].strb == w_head[second].strb &&
            w_head[first].last == w_head[second].last &&
            w_head[first].check != w_head[second].check;
      end
    end
  end

  // INTERRUPT EDGES
  // An edge stays pending until lane 0 sees its pulse. A second edge on the line counts as
  // merged when it comes while the lanes are halted or fewer than 4 cycles after the first.
  logic [SYS_IRQ_W-1:0] sys_irq_q;
  logic [SYS_IRQ_W-1:0] sys_rise;
  logic [SYS_IRQ_W-1:0] pending_q;
  logic [SYS_IRQ_W-1:0][2:0] pending_age_q;
  logic lane_halt_q;
  logic edge_merged;

  assign sys_rise = sys_irq & ~sys_irq_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      sys_irq_q <= '0;
      pending_q <= '0;
      pending_age_q <= '0;
      lane_halt_q <= 1'b0;
    end else begin
      sys_irq_q <= sys_irq;
      lane_halt_q <= lane_halt[0];
      for (int unsigned line = 0; line < SYS_IRQ_W; line++) begin
        if (lane_irq[0][line]) begin
          pending_q[line] <= 1'b0;
        end else if (sys_rise[line] && !pending_q[line]) begin
          pending_q[line] <= 1'b1;
          pending_age_q[line] <= '0;
        end else if (pending_age_q[line] != '1) begin
          pending_age_q[line] <= pending_age_q[line] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    edge_merged = 1'b0;
    for (int unsigned line = 0; line < SYS_IRQ_W; line++) begin
      edge_merged |= sys_rise[line] && pending_q[line] && !lane_irq[0][line] &&
          (lane_halt[0] || pending_age_q[line] < 3'd3);
    end
  end

  // INVARIANTS
  `CV_COVER(cp_latency_idle_s0, skew == OFFSET_W'(0) && idle_on_time)
  `CV_COVER(cp_latency_idle_s1, skew == OFFSET_W'(1) && idle_on_time)
  `CV_COVER(cp_latency_idle_s2, skew == OFFSET_W'(2) && idle_on_time)
  `CV_COVER(cp_latency_idle_s3, skew == OFFSET_W'(3) && idle_on_time)
  `CV_COVER(cp_latency_behind_stall, aw_behind_stall || ar_behind_stall)

  // REQUEST PATH
  `CV_COVER(cp_grant_r_plus_2, restart ##1 !(grant_aw || grant_ar) ##1 (grant_aw || grant_ar))
  `CV_COVER(cp_w_grant_at_t_s_2, grant_w && !grant_w_q && aged(aw_age_q, w_grant_age))
  // The device AW was passed on in the cycle after the egress AW channel stalled.
  `CV_COVER(cp_w_grant_after_aw_stall, grant_w && !grant_w_q && route_aw_passed_q &&
      aw_stalled_2q)
  `CV_COVER(cp_vote_majority_no_beat, lone_beat)
  `CV_COVER(cp_vote_check_bits_only, check_bits_only)
  `CV_COVER(cp_latency_exception_held, m_awvalid && m_awid[EGRESS_ID_W-1] &&
      !(m_awvalid_q && !m_awready_q))
  `CV_COVER(cp_order_table_16, reads_q == OPEN_W'(ORDER_ENTRIES) ||
      writes_q == OPEN_W'(ORDER_ENTRIES))
  `CV_COVER(cp_same_id_sram_then_device, device_after_sram)
  `CV_COVER(cp_device_beat_beside_sram, (voted_ar_device && voted_ar_sram_q) ||
      (voted_ar_sram && voted_ar_device_q) || (voted_aw_device && voted_aw_sram_q) ||
      (voted_aw_sram && voted_aw_device_q))
  `CV_COVER(cp_r_buffer_pass, buffer_r_valid && !buffer_r_ready && buffer_r_next_valid &&
      buffer_r_next_ready)

  // RESPONSE AND INTERRUPT PATH
  `CV_COVER(cp_r_contest_sram, sram_r_valid && sram_r_ready &&
      (device_r_valid || device_r_next_valid))
  `CV_COVER(cp_r_contest_device, sram_r_valid && !sram_r_ready &&
      ((device_r_valid && device_r_ready) || (device_r_next_valid && device_r_next_ready)))
  `CV_COVER(cp_b_two_ready, sram_b_valid && device_b_valid)
  `CV_COVER(cp_irq_d_equals_h, lane_halt[0] && !lane_halt_q && lane_irq[0] != '0)
  `CV_COVER(cp_irq_edges_merged, edge_merged)
  // RESETS
  `CV_COVER(cp_sup_reset_stray_other_id, (supervisor_reset || drain_q) && egress_valid &&
      egress_rec.kind == EVT_STRAY_RSP && egress_owed)
  `CV_COVER(cp_irq_sync_upset, irq_sync[0] != irq_sync[1] || irq_sync[1] != irq_sync[2])

  // DMR HOLD BUFFER
  `CV_COVER(cp_held_aw_ahead_of_w, m_awvalid && m_awready && m_awid[EGRESS_ID_W-1] &&
      w_owed_q > 0)
  `CV_COVER(cp_held_waits_direct_b, direct_b_last && !hold_drained && held_writes != '0)
  `CV_COVER(cp_posted_okay_waits, dmr && device_aw_valid && device_aw_ready &&
      direct_by_id_q[majority_id(device_aw_copy)] != '0)
endmodule

`undef CV_COVER

bind cv_top cv_cover_points_axi #(
    .SRAM_BYTES(SRAM_BYTES)
) u_cover_points_axi (
    .clk                (clk),
    .rst_ni             (rst_ni),
    .lane_awvalid       (lane_awvalid_i),
    .lane_awready       (lane_awready_o),
    .lane_awaddr        (lane_awaddr_i),
    .lane_wvalid        (lane_wvalid_i),
    .lane_wready        (lane_wready_o),
    .lane_arvalid       (lane_arvalid_i),
    .lane_arready       (lane_arready_o),
    .lane_araddr        (lane_araddr_i),
    .lane_irq           (lane_irq_o),
    .lane_halt          (lane_halt_o),
    .sys_irq            (sys_irq_i),
    .m_awvalid          (m_awvalid_o),
    .m_awready          (m_awready_i),
    .m_awid             (m_awid_o),
    .m_wvalid           (m_wvalid_o),
    .m_wready           (m_wready_i),
    .m_wlast            (m_wlast_o),
    .m_bvalid           (m_bvalid_i),
    .m_bready           (m_bready_o),
    .m_bid              (m_bid_i),
    .m_arvalid          (m_arvalid_o),
    .m_arready          (m_arready_i),
    .m_arid             (m_arid_o),
    .m_rvalid           (m_rvalid_i),
    .m_rready           (m_rready_o),
    .m_rid              (m_rid_i),
    .m_rlast            (m_rlast_i),
    .egress_valid       (egress_events.valid),
    .egress_rec         (egress_events.event_rec),
    .offset             (lanetime.offset),
    .skew               (lanetime.skew),
    .vote_mask          (lanetime.vote_mask),
    .dmr                (lanetime.dmr),
    .restart            (lanetime.restart),
    .supervisor_reset   (status.supervisor_reset),
    .hold_drained       (hold_ctl.drained),
    .held_writes        (status.held_writes),
    .sram_base          (cfg.sram_base),
    .grant_aw           (lane_req[0].grant_aw),
    .grant_w            (lane_req[0].grant_w),
    .grant_ar           (lane_req[0].grant_ar),
    .w_head_valid       ({lane_req[2].w_head_valid, lane_req[1].w_head_valid,
                          lane_req[0].w_head_valid}),
    .w_head             ({lane_req[2].w_head, lane_req[1].w_head, lane_req[0].w_head}),
    .w_pop              ({lane_req[2].w_pop, lane_req[1].w_pop, lane_req[0].w_pop}),
    .voted_aw_valid     (voted.aw_valid),
    .voted_aw_ready     (voted.aw_ready),
    .voted_aw_copy      (voted.aw_copy),
    .voted_ar_valid     (voted.ar_valid),
    .voted_ar_ready     (voted.ar_ready),
    .voted_ar_copy      (voted.ar_copy),
    .route_aw_passed    (route.aw_passed),
    .device_aw_valid    (device_voted.aw_valid),
    .device_aw_ready    (device_voted.aw_ready),
    .device_aw_copy     (device_voted.aw_copy),
    .rd_alloc_valid     (order.rd_alloc_valid),
    .rd_alloc_ready     (order.rd_alloc_ready),
    .rd_alloc_dest      (order.rd_alloc_dest),
    .rd_alloc_id        (order.rd_alloc_id),
    .wr_alloc_valid     (order.wr_alloc_valid),
    .wr_alloc_ready     (order.wr_alloc_ready),
    .wr_alloc_dest      (order.wr_alloc_dest),
    .wr_alloc_id        (order.wr_alloc_id),
    .resp_r_valid       (resp.r_valid),
    .resp_r             (resp.r),
    .resp_b_valid       (resp.b_valid),
    .resp_b             (resp.b),
    .sram_r_valid       (sram.r_valid),
    .sram_r_ready       (sram.r_ready),
    .sram_b_valid       (sram.b_valid),
    .device_r_valid     (held_rsp.r_valid),
    .device_r_ready     (held_rsp.r_ready),
    .device_r_next_valid(held_rsp.r_next_valid),
    .device_r_next_ready(held_rsp.r_next_ready),
    .device_b_valid     (held_rsp.b_valid),
    .buffer_r_valid     (egress_rsp.r_valid),
    .buffer_r_ready     (egress_rsp.r_ready),
    .buffer_r_next_valid(egress_rsp.r_next_valid),
    .buffer_r_next_ready(egress_rsp.r_next_ready),
    .irq_sync           ({u_replicator.g_irq_sync[2].u_irq_sync.q_o,
                          u_replicator.g_irq_sync[1].u_irq_sync.q_o,
                          u_replicator.g_irq_sync[0].u_irq_sync.q_o})
);
