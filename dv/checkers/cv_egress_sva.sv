// Assertions on the egress port, its owed counts and its triplicated stages.
module cv_egress_sva
  import cv_pkg::*;
#(
    localparam int unsigned OWED_W = $clog2(MAX_OUTSTANDING * (1 << AXI_LEN_W) + 1),
    localparam int unsigned OPEN_W = $clog2(MAX_OUTSTANDING + 1),
    localparam int unsigned AX_W   = $bits(axi_ax_t),
    localparam int unsigned AW_W   = AX_W + 1,
    localparam int unsigned W_W    = AXI_DATA_W + AXI_STRB_W + 1
) (
    input logic                                clk,
    input logic                                rst_por_ni,
    input logic                                rst_ni,
    input logic                                drain,
    input logic    [     OWED_W-1:0]           owed_w,
    input logic    [    AXI_IDS-1:0]           open_reads,
    input logic    [    AXI_IDS-1:0]           open_writes,
    input logic    [    AXI_IDS-1:0]           open_held,
    input logic    [    AXI_IDS-1:0][OPEN_W-1:0] read_counts,
    input logic    [    AXI_IDS-1:0][OPEN_W-1:0] write_counts,
    input logic    [    AXI_IDS-1:0][OPEN_W-1:0] held_counts,
    input logic                                held_b_valid,
    input logic                                held_b_ready,
    input logic                                burst_head_held,
    input logic                                r_push,
    input logic                                b_push,
    input logic                                r_full,
    input logic                                b_full,
    input logic                                aw_release_valid,
    input logic                                w_release_valid,
    input logic                                ar_release_valid,
    input logic    [            2:0]           stage_load,        // AR, W, AW
    input logic                                event_valid,
    input event_e                              event_kind,
    input logic    [      LANES-1:0][AW_W-1:0] aw_output_copy,
    input logic    [      LANES-1:0][ W_W-1:0] w_output_copy,
    input logic    [      LANES-1:0][AX_W-1:0] ar_output_copy,
    input logic                                device_aw_valid,
    input logic                                device_aw_ready,
    input axi_ax_t [      LANES-1:0]           device_aw_copy,
    input logic                                device_aw_held,
    input logic                                device_w_valid,
    input logic                                device_w_ready,
    input logic                                device_ar_valid,
    input logic                                device_ar_ready,
    input axi_ax_t [      LANES-1:0]           device_ar_copy,
    input logic                                m_awvalid_o,
    input logic                                m_awready_i,
    input logic    [EGRESS_ID_W-1:0]           m_awid_o,
    input logic    [ AXI_ADDR_W-1:0]           m_awaddr_o,
    input logic    [  AXI_LEN_W-1:0]           m_awlen_o,
    input logic    [ AXI_SIZE_W-1:0]           m_awsize_o,
    input logic    [AXI_BURST_W-1:0]           m_awburst_o,
    input logic                                m_awlock_o,
    input logic    [AXI_CACHE_W-1:0]           m_awcache_o,
    input logic    [ AXI_PROT_W-1:0]           m_awprot_o,
    input logic    [  AXI_QOS_W-1:0]           m_awqos_o,
    input logic                                m_wvalid_o,
    input logic                                m_wready_i,
    input logic    [ AXI_DATA_W-1:0]           m_wdata_o,
    input logic    [ AXI_STRB_W-1:0]           m_wstrb_o,
    input logic                                m_wlast_o,
    input logic                                m_bvalid_i,
    input logic                                m_bready_o,
    input logic    [EGRESS_ID_W-1:0]           m_bid_i,
    input logic                                m_arvalid_o,
    input logic                                m_arready_i,
    input logic    [EGRESS_ID_W-1:0]           m_arid_o,
    input logic    [ AXI_ADDR_W-1:0]           m_araddr_o,
    input logic    [  AXI_LEN_W-1:0]           m_arlen_o,
    input logic    [ AXI_SIZE_W-1:0]           m_arsize_o,
    input logic    [AXI_BURST_W-1:0]           m_arburst_o,
    input logic                                m_arlock_o,
    input logic    [AXI_CACHE_W-1:0]           m_arcache_o,
    input logic    [ AXI_PROT_W-1:0]           m_arprot_o,
    input logic    [  AXI_QOS_W-1:0]           m_arqos_o,
    input logic                                m_rvalid_i,
    input logic                                m_rready_o,
    input logic    [EGRESS_ID_W-1:0]           m_rid_i,
    input logic                                m_rlast_i
);

  // A testbench that forces upsets into stage copies passes +cv_allow_upsets. The strict copy
  // comparison is then off, and only the majority check below stays on.
  bit allow_upsets;
  initial allow_upsets = $test$plusargs("cv_allow_upsets");

  function automatic logic [AXI_LEN_W-1:0] majority_len(input axi_ax_t [LANES-1:0] copies);
    return (copies[0].len & copies[1].len) | (copies[0].len & copies[2].len)
        | (copies[1].len & copies[2].len);
  endfunction

  function automatic axi_ax_t majority_ax(input axi_ax_t [LANES-1:0] copies);
    return (copies[0] & copies[1]) | (copies[0] & copies[2]) | (copies[1] & copies[2]);
  endfunction

  // REFERENCE BOOKKEEPING
  // Burst lengths are taken at the egress input, which every W beat of the burst follows.
  int unsigned burst_len_q[$];
  logic burst_held_q[$];
  int unsigned burst_beat;
  int aw_lead;  // AWs shown in an earlier cycle less W bursts finished on the port
  logic aw_counted;
  logic model_head_held;
  int unsigned model_owed_w;
  // Open transactions per ID; a response is stray when its own ID has nothing open.
  int unsigned model_open_reads[AXI_IDS];
  int unsigned model_open_writes[AXI_IDS];
  int unsigned model_open_held[AXI_IDS];
  int unsigned total_reads;
  int unsigned total_writes;
  int unsigned total_held;
  logic [AXI_IDS-1:0] model_reads_open;
  logic [AXI_IDS-1:0] model_writes_open;
  logic [AXI_IDS-1:0] model_held_open;
  logic counts_match;
  logic [AXI_ID_W-1:0] r_id;
  logic [AXI_ID_W-1:0] b_id;
  logic [AXI_ID_W-1:0] aw_id;
  logic [AXI_ID_W-1:0] ar_id;
  logic model_held_b;
  logic model_len_known;
  logic model_last;
  logic model_w_owed;
  logic r_take;
  logic b_take;
  logic r_expected_stray;
  logic b_expected_stray;
  logic aw_take;
  logic w_take;
  logic ar_take;
  logic discard;
  logic owed_any;
  int unsigned stray_new;
  int unsigned dropped_new;
  int unsigned stray_owed;
  int unsigned dropped_owed;
  int unsigned stray_sum;
  logic [2:0][1:0] stage_beats;  // AR, W, AW

  assign aw_take = m_awvalid_o && m_awready_i;
  assign w_take = m_wvalid_o && m_wready_i;
  assign ar_take = m_arvalid_o && m_arready_i;
  assign r_take = m_rvalid_i && m_rready_o;
  assign b_take = m_bvalid_i && m_bready_o;
  assign r_id = m_rid_i[AXI_ID_W-1:0];
  assign b_id = m_bid_i[AXI_ID_W-1:0];
  assign aw_id = m_awid_o[AXI_ID_W-1:0];
  assign ar_id = m_arid_o[AXI_ID_W-1:0];

  always_comb begin
    total_reads  = 0;
    total_writes = 0;
    total_held   = 0;
    counts_match = 1'b1;
    for (int id = 0; id < AXI_IDS; id++) begin
      model_reads_open[id] = (model_open_reads[id] != 0);
      model_writes_open[id] = (model_open_writes[id] != 0);
      model_held_open[id] = (model_open_held[id] != 0);
      total_reads += model_open_reads[id];
      total_writes += model_open_writes[id];
      total_held += model_open_held[id];
      if (int'(read_counts[id]) != model_open_reads[id]) counts_match = 1'b0;
      if (int'(write_counts[id]) != model_open_writes[id]) counts_match = 1'b0;
      if (int'(held_counts[id]) != model_open_held[id]) counts_match = 1'b0;
    end
  end

  assign r_expected_stray = m_rid_i[EGRESS_ID_W-1] || !model_reads_open[r_id];
  assign b_expected_stray = m_bid_i[EGRESS_ID_W-1] ? !model_held_open[b_id]
      : !model_writes_open[b_id];
  always_comb model_len_known = (burst_len_q.size() != 0);
  always_comb model_last = model_len_known && (burst_beat == burst_len_q[0]);
  always_comb model_head_held = (burst_held_q.size() != 0) && burst_held_q[0];
  assign model_w_owed = (model_owed_w != 0);
  assign discard = drain || !rst_ni;
  assign owed_any = m_awvalid_o || m_wvalid_o || m_arvalid_o || aw_release_valid
      || w_release_valid || ar_release_valid || (model_owed_w != 0) || (burst_len_q.size() != 0)
      || (total_reads != 0) || (total_writes != 0) || (total_held != 0) || model_held_b;
  assign stray_new = ((r_take && r_expected_stray) ? 1 : 0)
      + ((b_take && b_expected_stray) ? 1 : 0);
  assign dropped_new = ((r_take && !r_expected_stray && discard) ? 1 : 0)
      + ((b_take && !b_expected_stray && !m_bid_i[EGRESS_ID_W-1] && discard) ? 1 : 0);
  assign stray_sum = stray_owed + stray_new
      - ((event_valid && event_kind == EVT_STRAY_RSP) ? 1 : 0);

  always_ff @(posedge clk) begin
    if (!rst_por_ni) begin
      burst_len_q.delete();
      burst_held_q.delete();
      burst_beat <= 0;
      aw_lead <= 0;
      aw_counted <= 1'b0;
      model_owed_w <= 0;
      foreach (model_open_reads[id]) begin
        model_open_reads[id]  <= 0;
        model_open_writes[id] <= 0;
        model_open_held[id]   <= 0;
      end
      model_held_b <= 1'b0;
    end else begin
      if (device_aw_valid && device_aw_ready) begin
        burst_len_q.push_back(int'(majority_len(device_aw_copy)));
        burst_held_q.push_back(device_aw_held);
      end
      aw_counted <= m_awvalid_o && !m_awready_i;
      aw_lead <= aw_lead + ((m_awvalid_o && !aw_counted) ? 1 : 0)
          - ((w_take && model_last) ? 1 : 0);
      if (w_take && model_len_known) begin
        if (model_last) begin
          void'(burst_len_q.pop_front());
          void'(burst_held_q.pop_front());
          burst_beat <= 0;
        end else begin
          burst_beat <= burst_beat + 1;
        end
      end
      model_owed_w <= model_owed_w + ((device_aw_valid && device_aw_ready) ? int'(majority_len(
          device_aw_copy
      )) + 1 : 0) - ((w_take && model_w_owed) ? 1 : 0);
      for (int id = 0; id < AXI_IDS; id++) begin
        model_open_reads[id] <= model_open_reads[id]
            + ((ar_take && ar_id == AXI_ID_W'(id)) ? 1 : 0)
            - ((r_take && m_rlast_i && !r_expected_stray && r_id == AXI_ID_W'(id)) ? 1 : 0);
        model_open_writes[id] <= model_open_writes[id]
            + ((aw_take && !m_awid_o[EGRESS_ID_W-1] && aw_id == AXI_ID_W'(id)) ? 1 : 0)
            - ((b_take && !b_expected_stray && !m_bid_i[EGRESS_ID_W-1]
                && b_id == AXI_ID_W'(id)) ? 1 : 0);
        model_open_held[id] <= model_open_held[id]
            + ((aw_take && m_awid_o[EGRESS_ID_W-1] && aw_id == AXI_ID_W'(id)) ? 1 : 0)
            - ((b_take && !b_expected_stray && m_bid_i[EGRESS_ID_W-1]
                && b_id == AXI_ID_W'(id)) ? 1 : 0);
      end
      model_held_b <= (b_take && !b_expected_stray && m_bid_i[EGRESS_ID_W-1])
          || (model_held_b && !held_b_ready);
    end
  end

  // Pending strays are allowed to saturate at 31, dropped responses never.
  always_ff @(posedge clk) begin
    if (!rst_por_ni) begin
      stray_owed   <= 0;
      dropped_owed <= 0;
      stage_beats  <= '0;
    end else begin
      stray_owed <= (stray_sum > 31) ? 31 : stray_sum;
      dropped_owed <= dropped_owed + dropped_new
          - ((event_valid && event_kind == EVT_RSP_DROPPED) ? 1 : 0);
      stage_beats[0] <= stage_beats[0] + 2'(stage_load[0]) - 2'(aw_take);
      stage_beats[1] <= stage_beats[1] + 2'(stage_load[1]) - 2'(w_take);
      stage_beats[2] <= stage_beats[2] + 2'(stage_load[2]) - 2'(ar_take);
    end
  end

  // PORT STABILITY
  // Only the power-on reset disables these, so they also hold through a supervisor reset.
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      m_awvalid_o && !m_awready_i |=> m_awvalid_o && $stable(
      {m_awid_o, m_awaddr_o, m_awlen_o, m_awsize_o, m_awburst_o, m_awlock_o, m_awcache_o,
          m_awprot_o, m_awqos_o}
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      m_wvalid_o && !m_wready_i |=> m_wvalid_o && $stable(
      {m_wdata_o, m_wstrb_o, m_wlast_o}
  ));

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      m_arvalid_o && !m_arready_i |=> m_arvalid_o && $stable(
      {m_arid_o, m_araddr_o, m_arlen_o, m_arsize_o, m_arburst_o, m_arlock_o, m_arcache_o,
          m_arprot_o, m_arqos_o}
  ));

  // Only writes from the hold buffer carry ID bit 4, and the mark travels with its AW.
  a_egress_id :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      m_arvalid_o -> !m_arid_o[EGRESS_ID_W-1]);

  a_aw_held_mark :
  assert property (@(posedge clk) disable iff (!rst_ni)
      device_aw_valid && device_aw_ready && !aw_release_valid && !m_awvalid_o
      |-> ##2 m_awvalid_o && (m_awid_o[EGRESS_ID_W-1] == $past(
      device_aw_held, 2
  )));

  // W BURSTS AND OWED COUNTS
  a_w_release_has_burst :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      device_w_valid && device_w_ready |-> model_len_known);

  a_w_has_burst :
  assert property (@(posedge clk) disable iff (!rst_por_ni) w_take |-> model_len_known);

  // A held burst shows its W beats only after its AW, even while the AW channel stalls.
  a_held_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      m_wvalid_o && model_head_held |-> aw_lead > 0);

  a_wlast_matches_awlen :
  assert property (@(posedge clk) disable iff (!rst_por_ni) w_take |-> m_wlast_o == model_last);

  a_owed_w_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_por_ni) w_take |-> model_w_owed);

  a_owed_w_count :
  assert property (@(posedge clk) disable iff (!rst_por_ni) int'(owed_w) == model_owed_w);

  a_open_reads_ids :
  assert property (@(posedge clk) disable iff (!rst_por_ni) open_reads == model_reads_open);

  a_open_writes_ids :
  assert property (@(posedge clk) disable iff (!rst_por_ni) open_writes == model_writes_open);

  a_open_counts :
  assert property (@(posedge clk) disable iff (!rst_por_ni) counts_match);

  a_open_reads_bound :
  assert property (@(posedge clk) disable iff (!rst_por_ni) total_reads <= MAX_OUTSTANDING);

  a_open_writes_bound :
  assert property (@(posedge clk) disable iff (!rst_por_ni) total_writes <= MAX_OUTSTANDING);

  a_open_held_ids :
  assert property (@(posedge clk) disable iff (!rst_por_ni) open_held == model_held_open);

  a_open_held_bound :
  assert property (@(posedge clk) disable iff (!rst_por_ni) total_held <= HOLD_WRITES);

  // RESPONSES
  a_ready_low_in_por :
  assert property (@(posedge clk) !rst_por_ni |-> !m_rready_o && !m_bready_o);

  a_rready_low_only_full :
  assert property (@(posedge clk) disable iff (!rst_por_ni) !m_rready_o |-> r_full);

  a_bready_low_only_full :
  assert property (@(posedge clk) disable iff (!rst_por_ni) !m_bready_o |-> b_full);

  a_r_stray_dropped :
  assert property (@(posedge clk) disable iff (!rst_por_ni) r_take && r_expected_stray |-> !r_push);

  a_b_stray_dropped :
  assert property (@(posedge clk) disable iff (!rst_por_ni) b_take && b_expected_stray |-> !b_push);

  a_r_forwarded :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      r_take && !r_expected_stray && !discard |-> r_push);

  a_b_forwarded :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      b_take && !b_expected_stray && !m_bid_i[EGRESS_ID_W-1] && !discard |-> b_push);

  // A held B is never dropped, not even in a supervisor reset, and is taken when shown.
  a_held_b_kept :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      b_take && !b_expected_stray && m_bid_i[EGRESS_ID_W-1] |=> held_b_valid);

  a_held_b_not_pushed :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      b_take && m_bid_i[EGRESS_ID_W-1] |-> !b_push);

  a_held_b_model :
  assert property (@(posedge clk) disable iff (!rst_por_ni) held_b_valid == model_held_b);

  a_held_b_taken :
  assert property (@(posedge clk) disable iff (!rst_por_ni) held_b_valid |-> held_b_ready);

  a_drain_drops :
  assert property (@(posedge clk) disable iff (!rst_por_ni) discard |-> !r_push && !b_push);

  // EVENTS
  a_event_kind :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      event_valid |-> event_kind inside {EVT_STRAY_RSP, EVT_RSP_DROPPED});

  a_no_event_in_reset :
  assert property (@(posedge clk) disable iff (!rst_por_ni) !rst_ni |-> !event_valid);

  a_stray_event_has_cause :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      event_valid && event_kind == EVT_STRAY_RSP |-> stray_owed != 0);

  a_dropped_event_has_cause :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      event_valid && event_kind == EVT_RSP_DROPPED |-> dropped_owed != 0);

  a_events_posted :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      rst_ni && (stray_owed != 0 || dropped_owed != 0) |-> event_valid);

  // KEPT BEATS AND DRAIN
  // The release and output stages lose a beat only to a port handshake, whatever the resets do.
  a_stage_beats_kept :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      stage_beats[0] == 2'(aw_release_valid) + 2'(m_awvalid_o)
      && stage_beats[1] == 2'(w_release_valid) + 2'(m_wvalid_o)
      && stage_beats[2] == 2'(ar_release_valid) + 2'(m_arvalid_o));

  a_drain_starts :
  assert property (@(posedge clk) disable iff (!rst_por_ni) !rst_ni && owed_any |=> drain);

  a_drain_holds :
  assert property (@(posedge clk) disable iff (!rst_por_ni) drain && owed_any |=> drain);

  a_no_drain_without_reset :
  assert property (@(posedge clk) disable iff (!rst_por_ni) !drain && rst_ni |=> !drain);

  // RELEASES
  // The W beats of a burst from the hold buffer still come from it during the drain.
  a_no_release_in_reset_or_drain :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      (!rst_ni || drain) |-> !device_aw_ready && (!device_w_ready || burst_head_held)
      && !device_ar_ready);

  a_drain_ends :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      drain && rst_ni && !m_awvalid_o && !m_wvalid_o && !m_arvalid_o && !aw_release_valid
      && !ar_release_valid && model_owed_w == 0 && total_reads == 0
      && total_writes == 0 && total_held == 0 && !model_held_b
      && burst_len_q.size() == 0 |=> !drain);

  // An idle channel presents a released beat two cycles after the release stage takes it.
  a_ar_latency :
  assert property (@(posedge clk) disable iff (!rst_ni)
      device_ar_valid && device_ar_ready && !ar_release_valid && !m_arvalid_o
      |-> ##2 m_arvalid_o && (m_araddr_o == $past(
      majority_ax(device_ar_copy).addr, 2
  )));

  a_aw_latency :
  assert property (@(posedge clk) disable iff (!rst_ni)
      device_aw_valid && device_aw_ready && !aw_release_valid && !m_awvalid_o
      |-> ##2 m_awvalid_o && (m_awaddr_o == $past(
      majority_ax(device_aw_copy).addr, 2
  )));

  a_ar_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_ni)
      device_ar_valid && !drain && (!ar_release_valid || !m_arvalid_o || m_arready_i)
      |-> device_ar_ready);

  // TRIPLICATED OUTPUT STAGES
  a_aw_copies_equal :
  assert property (@(posedge clk) disable iff (!rst_por_ni || allow_upsets)
      aw_output_copy[0] == aw_output_copy[1] && aw_output_copy[0] == aw_output_copy[2]);

  a_w_copies_equal :
  assert property (@(posedge clk) disable iff (!rst_por_ni || allow_upsets)
      w_output_copy[0] == w_output_copy[1] && w_output_copy[0] == w_output_copy[2]);

  a_ar_copies_equal :
  assert property (@(posedge clk) disable iff (!rst_por_ni || allow_upsets)
      ar_output_copy[0] == ar_output_copy[1] && ar_output_copy[0] == ar_output_copy[2]);

  a_copies_majority :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      (aw_output_copy[0] == aw_output_copy[1] || aw_output_copy[0] == aw_output_copy[2]
      || aw_output_copy[1] == aw_output_copy[2])
      && (w_output_copy[0] == w_output_copy[1] || w_output_copy[0] == w_output_copy[2]
      || w_output_copy[1] == w_output_copy[2])
      && (ar_output_copy[0] == ar_output_copy[1] || ar_output_copy[0] == ar_output_copy[2]
      || ar_output_copy[1] == ar_output_copy[2]));

endmodule

bind cv_egress cv_egress_sva u_egress_sva (
    .clk             (clk),
    .rst_por_ni      (rst_por_ni),
    .rst_ni          (rst_ni),
    .drain           (drain),
    .owed_w          (owed_w),
    .open_reads      (open_reads),
    .open_writes     (open_writes),
    .open_held       (open_held),
    .read_counts     (u_rsp.state_q.open_reads),
    .write_counts    (u_rsp.state_q.open_writes),
    .held_counts     (u_rsp.state_q.open_held),
    .held_b_valid    (u_rsp.held_q.valid),
    .held_b_ready    (rsp.b_ready),
    .burst_head_held (burst_head_held),
    .r_push          (u_rsp.r_push),
    .b_push          (u_rsp.b_push),
    .r_full          (u_rsp.r_full),
    .b_full          (u_rsp.b_full),
    .aw_release_valid(aw_release_valid),
    .w_release_valid (w_release_valid),
    .ar_release_valid(ar_release_valid),
    .stage_load      ({u_ar_stage.release_load, u_w_stage.release_load, u_aw_stage.release_load}),
    .event_valid     (events.valid[0]),
    .event_kind      (events.event_rec[0].kind),
    .aw_output_copy  (u_aw_stage.output_copy),
    .w_output_copy   (u_w_stage.output_copy),
    .ar_output_copy  (u_ar_stage.output_copy),
    .device_aw_valid (device.aw_valid),
    .device_aw_ready (device.aw_ready),
    .device_aw_copy  (device.aw_copy),
    .device_aw_held  (device.aw_held),
    .device_w_valid  (device.w_valid),
    .device_w_ready  (device.w_ready),
    .device_ar_valid (device.ar_valid),
    .device_ar_ready (device.ar_ready),
    .device_ar_copy  (device.ar_copy),
    .m_awvalid_o     (m_awvalid_o),
    .m_awready_i     (m_awready_i),
    .m_awid_o        (m_awid_o),
    .m_awaddr_o      (m_awaddr_o),
    .m_awlen_o       (m_awlen_o),
    .m_awsize_o      (m_awsize_o),
    .m_awburst_o     (m_awburst_o),
    .m_awlock_o      (m_awlock_o),
    .m_awcache_o     (m_awcache_o),
    .m_awprot_o      (m_awprot_o),
    .m_awqos_o       (m_awqos_o),
    .m_wvalid_o      (m_wvalid_o),
    .m_wready_i      (m_wready_i),
    .m_wdata_o       (m_wdata_o),
    .m_wstrb_o       (m_wstrb_o),
    .m_wlast_o       (m_wlast_o),
    .m_bvalid_i      (m_bvalid_i),
    .m_bready_o      (m_bready_o),
    .m_bid_i         (m_bid_i),
    .m_arvalid_o     (m_arvalid_o),
    .m_arready_i     (m_arready_i),
    .m_arid_o        (m_arid_o),
    .m_araddr_o      (m_araddr_o),
    .m_arlen_o       (m_arlen_o),
    .m_arsize_o      (m_arsize_o),
    .m_arburst_o     (m_arburst_o),
    .m_arlock_o      (m_arlock_o),
    .m_arcache_o     (m_arcache_o),
    .m_arprot_o      (m_arprot_o),
    .m_arqos_o       (m_arqos_o),
    .m_rvalid_i      (m_rvalid_i),
    .m_rready_o      (m_rready_o),
    .m_rid_i         (m_rid_i),
    .m_rlast_i       (m_rlast_i)
);
