// Assertions on router releases, order allocation, W steering, device queues and the SRAM read table.
module cv_router_sva
  import cv_pkg::*;
#(
    parameter int unsigned SRAM_BYTES = SRAM_BYTES_FULL
) (
    input logic                                                     clk,
    input logic                                                     rst_ni,
    input logic    [AXI_ADDR_W-1:SRAM_WINDOW_ALIGN_W]               sram_base,
    input logic                                                     voted_aw_valid,
    input logic                                                     voted_aw_ready,
    input axi_ax_t [                       LANES-1:0]               voted_aw_copy,
    input logic                                                     voted_w_valid,
    input logic                                                     voted_w_ready,
    input axi_w_t  [                       LANES-1:0]               voted_w_copy,
    input logic                                                     voted_ar_valid,
    input logic                                                     voted_ar_ready,
    input axi_ax_t [                       LANES-1:0]               voted_ar_copy,
    input logic                                                     device_aw_valid,
    input logic                                                     device_aw_ready,
    input axi_ax_t [                       LANES-1:0]               device_aw_copy,
    input logic                                                     device_w_valid,
    input logic                                                     device_w_ready,
    input axi_w_t  [                       LANES-1:0]               device_w_copy,
    input logic                                                     device_ar_valid,
    input logic                                                     device_ar_ready,
    input axi_ax_t [                       LANES-1:0]               device_ar_copy,
    input logic                                                     sram_ar_valid,
    input logic                                                     sram_ar_ready,
    input axi_ax_t                                                  sram_ar,
    input logic    [                 ORDER_IDX_W-1:0]               sram_ar_tag,
    input logic                                                     sram_ar_lost,
    input logic                                                     sram_aw_valid,
    input logic                                                     sram_aw_ready,
    input axi_ax_t                                                  sram_aw,
    input logic    [                 ORDER_IDX_W-1:0]               sram_aw_tag,
    input logic                                                     sram_w_valid,
    input logic                                                     sram_w_ready,
    input axi_w_t                                                   sram_w,
    input logic    [              SRAM_W_COUNT_W-1:0]               sram_w_count,
    input dest_e                                                    route_w_dest,
    input logic                                                     route_aw_passed,
    input logic    [              DEVICE_COUNT_W-1:0]               ar_queued,
    input logic    [              DEVICE_COUNT_W-1:0]               aw_queued,
    input logic    [              DEVICE_COUNT_W-1:0]               w_queued,
    input logic                                                     ar_offered,
    input logic                                                     aw_offered,
    input logic                                                     w_offered,
    input logic                                                     rd_alloc_valid,
    input logic                                                     rd_alloc_ready,
    input dest_e                                                    rd_alloc_dest,
    input logic    [                    AXI_ID_W-1:0]               rd_alloc_id,
    input logic    [                 ORDER_IDX_W-1:0]               rd_alloc_idx,
    input logic                                                     wr_alloc_valid,
    input logic                                                     wr_alloc_ready,
    input dest_e                                                    wr_alloc_dest,
    input logic    [                    AXI_ID_W-1:0]               wr_alloc_id,
    input logic    [                 ORDER_IDX_W-1:0]               wr_alloc_idx,
    input logic                                                     sram_rd_start_valid,
    input logic    [                 ORDER_IDX_W-1:0]               sram_rd_start_idx,
    input logic                                                     sram_rd_start_ack,
    input logic    [                       LANES-1:0]               lane_reset,
    input logic    [                       LANES-1:0]               lane_arvalid,
    input logic    [                       LANES-1:0]               lane_arready,
    input logic    [                       LANES-1:0]               lane_rvalid,
    input logic    [                       LANES-1:0]               lane_rlast,
    input logic    [                       LANES-1:0]               lane_awvalid,
    input logic    [                       LANES-1:0]               lane_awready,
    input logic    [                       LANES-1:0]               lane_bvalid,
    input logic    [                       LANES-1:0][OFFSET_W-1:0] offset,
    input logic    [                    OFFSET_W-1:0]               skew
);

  function automatic axi_ax_t majority_ax(input axi_ax_t [LANES-1:0] copies);
    return (copies[0] & copies[1]) | (copies[0] & copies[2]) | (copies[1] & copies[2]);
  endfunction

  function automatic axi_w_t majority_w(input axi_w_t [LANES-1:0] copies);
    return (copies[0] & copies[1]) | (copies[0] & copies[2]) | (copies[1] & copies[2]);
  endfunction

  function automatic int unsigned next_open(input int unsigned open, input logic opened,
                                            input logic closed);
    int unsigned count;
    count = open + 32'(opened);
    return (closed && count != 0) ? count - 1 : count;
  endfunction

  // Window test written as a range compare, independent of the masked compare in the design.
  function automatic dest_e expected_dest(input logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_ADDR_W-1:0] base;
    base = {sram_base, {SRAM_WINDOW_ALIGN_W{1'b0}}};
    return (addr >= base && addr - base < AXI_ADDR_W'(SRAM_BYTES)) ? DEST_SRAM : DEST_DEVICE;
  endfunction

  axi_ax_t ar_majority;
  axi_ax_t aw_majority;
  axi_w_t w_majority;
  dest_e ar_dest;
  dest_e aw_dest;
  logic ar_release;
  logic aw_release;
  logic w_release;
  logic w_dest_known;
  dest_e w_dest;
  logic device_ar_take;
  logic device_aw_take;
  logic device_w_take;
  int unsigned device_bursts_open;  // AWs taken on the device side whose last beat is owed there

  assign ar_majority = majority_ax(voted_ar_copy);
  assign aw_majority = majority_ax(voted_aw_copy);
  assign w_majority = majority_w(voted_w_copy);
  assign ar_dest = expected_dest(ar_majority.addr);
  assign aw_dest = expected_dest(aw_majority.addr);
  assign ar_release = voted_ar_valid && voted_ar_ready;
  assign aw_release = voted_aw_valid && voted_aw_ready;
  assign w_release = voted_w_valid && voted_w_ready;
  assign device_ar_take = device_ar_valid && device_ar_ready;
  assign device_aw_take = device_aw_valid && device_aw_ready;
  assign device_w_take = device_w_valid && device_w_ready;

  // OUTSTANDING AT THE LANE PORTS
  // A read is open from its AR handshake to its last R beat and a write from its AW handshake to
  // its B, counted per lane in absolute cycles. A response beat counts as delivered with READY low.
  localparam int unsigned MAJORITY = LANES / 2 + 1;

  int unsigned lane_reads[LANES];
  int unsigned lane_writes[LANES];
  logic [LANES-1:0] reads_over;
  logic [LANES-1:0] writes_over;
  logic [MAX_OFFSET-1:0][LANES-1:0] reads_over_q;  // entry k is reads_over of k + 1 cycles ago
  logic [MAX_OFFSET-1:0][LANES-1:0] writes_over_q;
  logic [LANES-1:0] reads_over_at_vote;
  logic [LANES-1:0] writes_over_at_vote;
  logic reads_within_limit;
  logic writes_within_limit;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (!rst_ni || lane_reset[lane]) begin
        lane_reads[lane]  <= 0;
        lane_writes[lane] <= 0;
      end else begin
        lane_reads[lane] <= next_open(
            lane_reads[lane],
            lane_arvalid[lane] && lane_arready[lane],
            lane_rvalid[lane] && lane_rlast[lane]
        );
        lane_writes[lane] <= next_open(
            lane_writes[lane], lane_awvalid[lane] && lane_awready[lane], lane_bvalid[lane]
        );
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      reads_over[lane]  = lane_reads[lane] > MAX_OUTSTANDING;
      writes_over[lane] = lane_writes[lane] > MAX_OUTSTANDING;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      reads_over_q  <= '0;
      writes_over_q <= '0;
    end else begin
      reads_over_q  <= {reads_over_q[MAX_OFFSET-2:0], reads_over};
      writes_over_q <= {writes_over_q[MAX_OFFSET-2:0], writes_over};
    end
  end

  // A beat voted in common cycle v left each lane no later than its lane-relative v - S - 1, and
  // every entry still held at v is open in that lane then too. The lane's count after that cycle
  // is therefore read S - O_i cycles back.
  always_comb begin
    int unsigned lag;
    for (int lane = 0; lane < LANES; lane++) begin
      lag = (skew >= offset[lane]) ? 32'(skew) - 32'(offset[lane]) : 0;
      reads_over_at_vote[lane] = (lag == 0) ? reads_over[lane] : reads_over_q[lag-1][lane];
      writes_over_at_vote[lane] = (lag == 0) ? writes_over[lane] : writes_over_q[lag-1][lane];
    end
  end

  assign reads_within_limit  = 32'($countones(reads_over_at_vote)) < MAJORITY;
  assign writes_within_limit = 32'($countones(writes_over_at_vote)) < MAJORITY;

  // OVER-LIMIT WAITS
  // Cycles in which a voted AW waited with the write-side gate closed. The over-limit test reads
  // the count to show that its lanes closed the gate and that a beat was held back under it.
  int unsigned aw_waits_over_limit;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      aw_waits_over_limit <= 0;
    end else if (voted_aw_valid && !voted_aw_ready && !writes_within_limit) begin
      aw_waits_over_limit <= aw_waits_over_limit + 1;
    end
  end

  // REFERENCE RECORDS
  dest_e aw_dest_q[$];
  axi_ax_t table_model[ORDER_ENTRIES];
  axi_ax_t [LANES-1:0] ar_queue_model[$];
  axi_ax_t [LANES-1:0] aw_queue_model[$];
  axi_w_t [LANES-1:0] w_queue_model[$];
  logic [ORDER_IDX_W-1:0] started_q[$];
  axi_ax_t started_payload_q[$];
  logic start_known;
  logic [ORDER_IDX_W-1:0] start_head;
  axi_ax_t start_head_payload;

  always_comb w_dest_known = (aw_dest_q.size() != 0);
  always_comb w_dest = w_dest_known ? aw_dest_q[0] : DEST_DEVICE;
  always_comb start_known = (started_q.size() != 0);
  always_comb start_head = start_known ? started_q[0] : '0;
  always_comb start_head_payload = start_known ? started_payload_q[0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      aw_dest_q.delete();
      started_q.delete();
      started_payload_q.delete();
      ar_queue_model.delete();
      aw_queue_model.delete();
      w_queue_model.delete();
      device_bursts_open <= 0;
    end else begin
      if (ar_release && ar_dest == DEST_DEVICE) begin
        ar_queue_model.push_back(voted_ar_copy);
      end
      if (device_ar_take && ar_queue_model.size() != 0) begin
        void'(ar_queue_model.pop_front());
      end
      if (aw_release && aw_dest == DEST_DEVICE) begin
        aw_queue_model.push_back(voted_aw_copy);
      end
      if (device_aw_take && aw_queue_model.size() != 0) begin
        void'(aw_queue_model.pop_front());
      end
      if (w_release && w_dest == DEST_DEVICE) begin
        w_queue_model.push_back(voted_w_copy);
      end
      if (device_w_take && w_queue_model.size() != 0) begin
        void'(w_queue_model.pop_front());
      end
      device_bursts_open <= device_bursts_open + 32'(device_aw_take) -
          32'(device_w_take && majority_w(
          device_w_copy
      ).last);
      if (aw_release) begin
        aw_dest_q.push_back(aw_dest);
      end
      if (w_release && w_majority.last && w_dest_known) begin
        void'(aw_dest_q.pop_front());
      end
      if (ar_release && ar_dest == DEST_SRAM) begin
        table_model[rd_alloc_idx] <= ar_majority;
      end
      if (sram_rd_start_valid && sram_rd_start_ack) begin
        started_q.push_back(sram_rd_start_idx);
        started_payload_q.push_back(table_model[sram_rd_start_idx]);
      end
      if (sram_ar_valid && sram_ar_ready && start_known) begin
        void'(started_q.pop_front());
        void'(started_payload_q.pop_front());
      end
    end
  end

  // ORDER ALLOCATION
  a_rd_alloc_with_release :
  assert property (@(posedge clk) disable iff (!rst_ni)
      ar_release == (rd_alloc_valid && rd_alloc_ready));

  a_wr_alloc_with_release :
  assert property (@(posedge clk) disable iff (!rst_ni)
      aw_release == (wr_alloc_valid && wr_alloc_ready));

  a_rd_alloc_fields :
  assert property (@(posedge clk) disable iff (!rst_ni)
      ar_release |-> rd_alloc_dest == ar_dest && rd_alloc_id == ar_majority.id);

  a_wr_alloc_fields :
  assert property (@(posedge clk) disable iff (!rst_ni)
      aw_release |-> wr_alloc_dest == aw_dest && wr_alloc_id == aw_majority.id);

  // VOTED BEATS NEVER WAIT
  // Order entries, the SRAM AW queue and the SRAM read table cannot fill unless a majority of
  // lanes keeps more than MAX_OUTSTANDING of the channel open, and the grants leave room in the
  // device queues, so an AR or AW is taken in its vote cycle otherwise. Over the limit a voted
  // beat may wait, which is not checked here. The voter checker covers the W credits.
  a_ar_taken_at_vote :
  assert property (@(posedge clk) disable iff (!rst_ni)
      voted_ar_valid && reads_within_limit |-> voted_ar_ready);

  a_aw_taken_at_vote :
  assert property (@(posedge clk) disable iff (!rst_ni)
      voted_aw_valid && writes_within_limit |-> voted_aw_ready);

  a_rd_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_ni)
      voted_ar_valid && reads_within_limit |-> rd_alloc_ready);

  a_wr_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_ni)
      voted_aw_valid && writes_within_limit |->
      wr_alloc_ready && (aw_dest == DEST_DEVICE || sram_aw_ready));

  a_sram_aw_only_released :
  assert property (@(posedge clk) disable iff (!rst_ni)
      sram_aw_valid && sram_aw_ready |-> aw_release && aw_dest == DEST_SRAM);

  a_sram_aw_with_release :
  assert property (@(posedge clk) disable iff (!rst_ni)
      aw_release && aw_dest == DEST_SRAM |-> sram_aw_valid && sram_aw_ready);

  // DEVICE QUEUES
  a_queue_bounds :
  assert property (@(posedge clk) disable iff (!rst_ni)
      32'(ar_queued) <= DEVICE_QUEUE_DEPTH && 32'(aw_queued) <= DEVICE_QUEUE_DEPTH &&
      32'(w_queued) <= DEVICE_QUEUE_DEPTH && 32'(sram_w_count) <= SRAM_W_QUEUE_DEPTH);

  a_queue_counts :
  assert property (@(posedge clk) disable iff (!rst_ni)
      32'(ar_queued) == ar_queue_model.size() && 32'(aw_queued) == aw_queue_model.size() &&
      32'(w_queued) == w_queue_model.size());

  a_device_ar_in_order :
  assert property (@(posedge clk) disable iff (!rst_ni)
      device_ar_valid |-> (ar_queue_model.size() != 0) ? device_ar_copy == ar_queue_model[0] :
      (ar_release && ar_dest == DEST_DEVICE && device_ar_copy == voted_ar_copy));

  a_device_aw_in_order :
  assert property (@(posedge clk) disable iff (!rst_ni)
      device_aw_valid |-> (aw_queue_model.size() != 0) ? device_aw_copy == aw_queue_model[0] :
      (aw_release && aw_dest == DEST_DEVICE && device_aw_copy == voted_aw_copy));

  a_device_w_in_order :
  assert property (@(posedge clk) disable iff (!rst_ni)
      device_w_valid |-> (w_queue_model.size() != 0) ? device_w_copy == w_queue_model[0] :
      (w_release && w_dest == DEST_DEVICE && device_w_copy == voted_w_copy));

  // A device beat is presented from its queue, or straight from the vote while the queue is empty
  a_device_valid_from_queue_or_vote :
  assert property (@(posedge clk) disable iff (!rst_ni)
      device_ar_valid == (ar_queued != '0 || ar_offered) &&
      device_aw_valid == (aw_queued != '0 || aw_offered) &&
      device_w_valid == (w_queued != '0 || w_offered));

  a_offered_device_beat :
  assert property (@(posedge clk) disable iff (!rst_ni)
      ar_offered == (voted_ar_valid && ar_dest == DEST_DEVICE && rd_alloc_ready) &&
      aw_offered == (voted_aw_valid && aw_dest == DEST_DEVICE && wr_alloc_ready) &&
      w_offered == (voted_w_valid && route_w_dest == DEST_DEVICE));

  a_aw_passed_is_take :
  assert property (@(posedge clk) disable iff (!rst_ni) route_aw_passed == device_aw_take);

  a_device_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_ni) device_w_valid |-> device_bursts_open != 0);

  // A beat the router takes must find room, null beats in HOLD included.
  a_no_push_into_full_w :
  assert property (@(posedge clk) disable iff (!rst_ni)
      w_release |-> (w_dest == DEST_SRAM) ? (32'(sram_w_count) < SRAM_W_QUEUE_DEPTH) :
      (32'(w_queued) < DEVICE_QUEUE_DEPTH));

  a_sram_aw_payload :
  assert property (@(posedge clk) disable iff (!rst_ni)
      sram_aw_valid |-> sram_aw == aw_majority && sram_aw_tag == wr_alloc_idx);

  // W STEERING
  a_w_follows_aw :
  assert property (@(posedge clk) disable iff (!rst_ni) w_release |-> w_dest_known);

  a_w_dest_named :
  assert property (@(posedge clk) disable iff (!rst_ni)
      voted_w_valid && w_dest_known |-> route_w_dest == w_dest);

  a_w_steered :
  assert property (@(posedge clk) disable iff (!rst_ni)
      w_release && w_dest == DEST_SRAM |-> sram_w_valid && sram_w_ready);

  a_sram_w_only_voted :
  assert property (@(posedge clk) disable iff (!rst_ni)
      sram_w_valid |-> voted_w_valid && w_dest == DEST_SRAM);

  a_sram_w_payload :
  assert property (@(posedge clk) disable iff (!rst_ni) sram_w_valid |-> sram_w == w_majority);

  // SRAM READ TABLE
  a_start_not_same_cycle :
  assert property (@(posedge clk) disable iff (!rst_ni)
      sram_rd_start_valid && ar_release && ar_dest == DEST_SRAM
      |-> sram_rd_start_idx != rd_alloc_idx);

  a_sram_ar_in_start_order :
  assert property (@(posedge clk) disable iff (!rst_ni)
      sram_ar_valid |-> start_known && sram_ar_tag == start_head);

  a_sram_ar_payload :
  assert property (@(posedge clk) disable iff (!rst_ni)
      sram_ar_valid |-> sram_ar == start_head_payload);

  // A presented AR stays until taken, unless its issue register fails its check while the SRAM
  // holds the AR back. It is then withdrawn in the next cycle, together with the report.
  a_sram_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
      sram_ar_valid && !sram_ar_ready |=> !sram_ar_valid || $stable(
      {sram_ar, sram_ar_tag}
  ));

  a_sram_ar_drop_reported :
  assert property (@(posedge clk) disable iff (!rst_ni)
      sram_ar_valid && !sram_ar_ready |=> sram_ar_valid || sram_ar_lost);

  // LOST TABLE ENTRIES
  // After a report the table presents no AR and takes no start until a reset, and it reports once.
  logic lost_seen;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      lost_seen <= 1'b0;
    end else if (sram_ar_lost) begin
      lost_seen <= 1'b1;
    end
  end

  a_lost_reported_once :
  assert property (@(posedge clk) disable iff (!rst_ni) sram_ar_lost |-> !lost_seen);

  a_lost_reported_on_start :
  assert property (@(posedge clk) disable iff (!rst_ni) sram_ar_lost |-> start_known);

  a_no_ar_after_lost :
  assert property (@(posedge clk) disable iff (!rst_ni)
      (lost_seen || sram_ar_lost) |-> !sram_ar_valid);

  a_no_start_after_lost :
  assert property (@(posedge clk) disable iff (!rst_ni) lost_seen |-> !sram_rd_start_ack);

  // The failed entry is found at its start or while it is presented, and no start is taken
  // in the cycle of its report.
  a_no_start_at_lost :
  assert property (@(posedge clk) disable iff (!rst_ni) sram_ar_lost |-> !sram_rd_start_ack);

endmodule

bind cv_router cv_router_sva #(
    .SRAM_BYTES(SRAM_BYTES)
) u_router_sva (
    .clk                (clk),
    .rst_ni             (rst_ni),
    .sram_base          (cfg.sram_base),
    .voted_aw_valid     (voted.aw_valid),
    .voted_aw_ready     (voted.aw_ready),
    .voted_aw_copy      (voted.aw_copy),
    .voted_w_valid      (voted.w_valid),
    .voted_w_ready      (voted.w_ready),
    .voted_w_copy       (voted.w_copy),
    .voted_ar_valid     (voted.ar_valid),
    .voted_ar_ready     (voted.ar_ready),
    .voted_ar_copy      (voted.ar_copy),
    .device_aw_valid    (device.aw_valid),
    .device_aw_ready    (device.aw_ready),
    .device_aw_copy     (device.aw_copy),
    .device_w_valid     (device.w_valid),
    .device_w_ready     (device.w_ready),
    .device_w_copy      (device.w_copy),
    .device_ar_valid    (device.ar_valid),
    .device_ar_ready    (device.ar_ready),
    .device_ar_copy     (device.ar_copy),
    .sram_ar_valid      (sram.ar_valid),
    .sram_ar_ready      (sram.ar_ready),
    .sram_ar            (sram.ar),
    .sram_ar_tag        (sram.ar_tag),
    .sram_ar_lost       (sram.ar_lost),
    .sram_aw_valid      (sram.aw_valid),
    .sram_aw_ready      (sram.aw_ready),
    .sram_aw            (sram.aw),
    .sram_aw_tag        (sram.aw_tag),
    .sram_w_valid       (sram.w_valid),
    .sram_w_ready       (sram.w_ready),
    .sram_w             (sram.w),
    .sram_w_count       (sram.w_count),
    .route_w_dest       (route.w_dest),
    .route_aw_passed    (route.aw_passed),
    .ar_queued          (route.ar_queued),
    .aw_queued          (route.aw_queued),
    .w_queued           (route.w_queued),
    .ar_offered         (ar_queue_valid),
    .aw_offered         (aw_queue_valid),
    .w_offered          (w_queue_valid),
    .rd_alloc_valid     (order.rd_alloc_valid),
    .rd_alloc_ready     (order.rd_alloc_ready),
    .rd_alloc_dest      (order.rd_alloc_dest),
    .rd_alloc_id        (order.rd_alloc_id),
    .rd_alloc_idx       (order.rd_alloc_idx),
    .wr_alloc_valid     (order.wr_alloc_valid),
    .wr_alloc_ready     (order.wr_alloc_ready),
    .wr_alloc_dest      (order.wr_alloc_dest),
    .wr_alloc_id        (order.wr_alloc_id),
    .wr_alloc_idx       (order.wr_alloc_idx),
    .sram_rd_start_valid(order.sram_rd_start_valid),
    .sram_rd_start_idx  (order.sram_rd_start_idx),
    .sram_rd_start_ack  (order.sram_rd_start_ack),
    // The router sees neither the lane ports nor lane time, so they are taken from cv_top by an
    // upward reference through its module name.
    .lane_reset         (cv_top.lane_reset_o),
    .lane_arvalid       (cv_top.lane_arvalid_i),
    .lane_arready       (cv_top.lane_arready_o),
    .lane_rvalid        (cv_top.lane_rvalid_o),
    .lane_rlast         (cv_top.lane_rlast_o),
    .lane_awvalid       (cv_top.lane_awvalid_i),
    .lane_awready       (cv_top.lane_awready_o),
    .lane_bvalid        (cv_top.lane_bvalid_o),
    .offset             (cv_top.lanetime.offset),
    .skew               (cv_top.lanetime.skew)
);
