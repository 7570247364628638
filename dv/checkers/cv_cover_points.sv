// Test plan cover points that can be read from the top-level ports, events and status.

// The coverage data file merges the points of a generate loop, so every case gets its own label.
`define CV_COVER(name, expr) \
  name : cover property (@(posedge clk) disable iff (!rst_ni) expr);

module cv_cover_points
  import cv_pkg::*;
#(
    parameter int unsigned SRAM_BYTES = SRAM_BYTES_FULL,
    parameter int unsigned EVENT_COUNTERS = 23  // counters of the register file
) (
    input logic                                             clk,
    input logic                                             rst_ni,
    // lane ports
    input logic       [         LANES-1:0]                  lane_awvalid,
    input logic       [         LANES-1:0]                  lane_awready,
    input logic       [         LANES-1:0]                  lane_awlock,
    input logic       [         LANES-1:0][  AXI_LEN_W-1:0] lane_awlen,
    input logic       [         LANES-1:0][ AXI_SIZE_W-1:0] lane_awsize,
    input logic       [         LANES-1:0][AXI_BURST_W-1:0] lane_awburst,
    input logic       [         LANES-1:0]                  lane_wvalid,
    input logic       [         LANES-1:0]                  lane_wready,
    input logic       [         LANES-1:0]                  lane_wlast,
    input logic       [         LANES-1:0]                  lane_arvalid,
    input logic       [         LANES-1:0]                  lane_arready,
    input logic       [         LANES-1:0]                  lane_arlock,
    input logic       [         LANES-1:0][  AXI_LEN_W-1:0] lane_arlen,
    input logic       [         LANES-1:0][ AXI_SIZE_W-1:0] lane_arsize,
    input logic       [         LANES-1:0][AXI_BURST_W-1:0] lane_arburst,
    input logic       [         LANES-1:0]                  lane_rvalid,
    input logic       [         LANES-1:0]                  lane_rready,
    input logic       [         LANES-1:0]                  lane_rlast,
    input logic       [         LANES-1:0][   AXI_ID_W-1:0] lane_rid,
    input logic       [         LANES-1:0][ AXI_RESP_W-1:0] lane_rresp,
    input logic       [         LANES-1:0][  AXI_ADDR_W-1:0] lane_awaddr,
    input logic       [         LANES-1:0][  AXI_ADDR_W-1:0] lane_araddr,
    input logic       [         LANES-1:0]                  lane_bvalid,
    input logic       [         LANES-1:0]                  lane_bready,
    input logic       [         LANES-1:0]                  lane_state_req_valid,
    input logic       [         LANES-1:0]                  lane_state_rsp_valid,
    input logic       [         LANES-1:0][      IRQ_W-1:0] lane_irq,
    input logic       [         LANES-1:0]                  lane_halt,
    input logic       [         LANES-1:0]                  lane_reset,
    input logic       [         LANES-1:0]                  lane_halted,
    // egress port
    input logic                                             m_awvalid,
    input logic                                             m_awready,
    input logic       [   EGRESS_ID_W-1:0]                  m_awid,
    input logic       [     AXI_LEN_W-1:0]                  m_awlen,
    input logic                                             m_wvalid,
    input logic                                             m_wready,
    input logic                                             m_wlast,
    input logic       [    AXI_STRB_W-1:0]                  m_wstrb,
    input logic                                             m_bvalid,
    input logic                                             m_bready,
    input logic       [   EGRESS_ID_W-1:0]                  m_bid,
    input logic                                             m_arvalid,
    input logic                                             m_arready,
    input logic                                             m_rvalid,
    input logic                                             m_rready,
    input logic                                             m_rlast,
    // APB and system
    input logic                                             psel,
    input logic                                             penable,
    input logic                                             pwrite,
    input logic       [    APB_ADDR_W-1:0]                  paddr,
    input logic       [    APB_DATA_W-1:0]                  pwdata,
    input logic       [  APB_DATA_W/8-1:0]                  pstrb,
    input logic                                             pslverr,
    input logic                                             sup_reset_req,
    input logic       [               1:0]                  sup_fault,
    // lane time
    input logic       [         LANES-1:0][   OFFSET_W-1:0] offset,
    input logic       [      OFFSET_W-1:0]                  skew,
    input logic                                             running,
    input logic                                             dmr,
    input logic                                             restart,
    // status
    input logic                                             hold,
    input logic                                             supervisor_reset,
    input seq_phase_e                                       seq_phase,
    input logic                                             recovering,
    input logic       [HOLD_WRITE_IDX_W:0]                  held_writes,
    input logic       [      IRQ_BITS-1:0]                  irq_status,
    input logic                                             full_reset_req,
    input logic                                             epoch_unrecoverable,
    input logic                                             epoch_output_committed,
    input logic       [         LANES-1:0][     RUNG_W-1:0] wdt_rung,
    input logic       [         LANES-1:0]                  wdt_episode,
    input logic       [    RING_IDX_W-1:0]                  ring_head,
    input logic       [     COUNTER_W-1:0]                  ring_drops,
    // recovery control
    input logic       [         LANES-1:0]                  resync_req,
    input logic       [         LANES-1:0]                  step_missed,
    input logic       [         LANES-1:0]                  state_odd,
    input logic       [         LANES-1:0]                  retire_req,
    input logic                                             rollback_refused,
    input logic                                             rollback_req,
    input logic                                             sram_rollback,
    input logic       [         LANES-1:0]                  members,
    input logic                                             boot,
    input logic                                             timer_due,
    input logic                                             slot_error,
    input logic                                             irq_commit,
    input logic                                             irq_replay,
    input logic                                             hold_commit,
    input logic                                             hold_drained,
    input logic                                             hold_discard,
    input logic                                             hold_early,
    input logic       [           AXI_LEN_W+1:0]            hold_beats,
    input logic       [  UNDO_COUNT_W-1:0]                  log_count,
    input logic                                             log_high_water,
    input logic                                             replay_start,
    input logic                                             replay_error,
    input logic       [DEVICE_COUNT_W-1:0]                  ar_queued,
    input logic       [DEVICE_COUNT_W-1:0]                  aw_queued,
    input logic       [DEVICE_COUNT_W-1:0]                  w_queued,
    input logic       [SRAM_W_COUNT_W-1:0]                  sram_w_queued,
    input logic       [AXI_ADDR_W-1:SRAM_WINDOW_ALIGN_W]    sram_base,
    input logic       [EVENT_COUNTERS-1:0][COUNTER_W-1:0]   counters,
    input logic       [         LANES-1:0]                  beat_fired,
    input channel_e                                         beat_channel,
    input logic                                             ring_read_busy,
    // events
    input logic       [         LANES-1:0]                  voter_valid,
    input event_t     [         LANES-1:0]                  voter_rec,
    input logic       [               1:0]                  sram_valid,
    input event_t     [               1:0]                  sram_rec,
    input logic                                             egress_valid,
    input event_t                                           egress_rec,
    input logic                                             undo_valid,
    input event_t                                           undo_rec,
    input logic                                             hold_valid,
    input event_t                                           hold_rec,
    input logic                                             regfile_corrected,
    input logic       [   EVENT_SLOTS-1:0]                  ranked_valid,
    input event_t     [   EVENT_SLOTS-1:0]                  ranked_rec
);

  localparam int unsigned SECDED_POSITION_W = ECC_SYND_W - 1;
  localparam int unsigned LAST_POSITION = ECC_CODE_W - 1;
  localparam int unsigned STATE_COUNT_W = 4;

  // APB ACCESSES
  logic apb_write;
  logic apb_read;

  assign apb_write = psel && penable && pwrite;
  assign apb_read  = psel && penable && !pwrite;

  // EVENT KINDS
  function automatic logic posted(input logic [1:0] valid, input event_t [1:0] rec,
                                  input event_e kind);
    return (valid[0] && rec[0].kind == kind) || (valid[1] && rec[1].kind == kind);
  endfunction

  logic ce_check_bit;
  logic ce_c8;
  logic ue_double;
  logic ue_position;
  logic stray_after_bit4;
  logic b_bit4_q;

  always_comb begin
    ce_check_bit = 1'b0;
    ce_c8 = 1'b0;
    ue_double = 1'b0;
    ue_position = 1'b0;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (sram_valid[slot] && sram_rec[slot].kind == EVT_SRAM_CE) begin
        ce_check_bit |= $countones(sram_rec[slot].syndrome[SECDED_POSITION_W-1:0]) == 1;
        ce_c8 |= sram_rec[slot].syndrome[SECDED_POSITION_W-1:0] == '0;
      end
      if (sram_valid[slot] && sram_rec[slot].kind == EVT_SRAM_UE) begin
        ue_double |= !sram_rec[slot].syndrome[SECDED_POSITION_W];
        ue_position |= sram_rec[slot].syndrome[SECDED_POSITION_W] &&
            sram_rec[slot].syndrome[SECDED_POSITION_W-1:0] > LAST_POSITION[SECDED_POSITION_W-1:0];
      end
    end
  end

  // The egress posts a stray response one cycle after it takes the B.
  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      b_bit4_q <= 1'b0;
    end else begin
      b_bit4_q <= m_bvalid && m_bready && m_bid[EGRESS_ID_W-1];
    end
  end

  assign stray_after_bit4 = b_bit4_q && egress_valid && egress_rec.kind == EVT_STRAY_RSP;

  // PER-CHANNEL VOTES
  logic [LANES-1:0][LANES-1:0] odd_vote;
  logic [LANES-1:0]            no_majority;

  always_comb begin
    for (int unsigned channel = 0; channel < LANES; channel++) begin
      no_majority[channel] = voter_valid[channel] && voter_rec[channel].kind == EVT_NO_MAJORITY;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        odd_vote[channel][lane] = voter_valid[channel] && voter_rec[channel].kind == EVT_ODD_LANE
            && voter_rec[channel].lane == LANE_W'(lane);
      end
    end
  end

  // INTERRUPT EDGES AT LANE 0 AND IN IRQ_STATUS
  logic [   IRQ_W-1:0] irq_q;
  logic [   IRQ_W-1:0] irq_rise;
  logic [IRQ_BITS-1:0] irq_status_q;
  logic [IRQ_BITS-1:0] irq_status_rise;
  logic                phase_read;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      irq_q <= '0;
      irq_status_q <= '0;
    end else begin
      irq_q <= lane_irq[0];
      irq_status_q <= irq_status;
    end
  end

  assign irq_rise = lane_irq[0] & ~irq_q;
  assign irq_status_rise = irq_status & ~irq_status_q;
  assign phase_read = apb_read && paddr == REG_SEQ_STATUS;

  // STATE REQUESTS IN FLIGHT
  logic [LANES-1:0][STATE_COUNT_W-1:0] state_open_q;
  logic                                state_eight_open;

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (!rst_ni || lane_reset[lane]) begin
        state_open_q[lane] <= '0;
      end else begin
        state_open_q[lane] <= state_open_q[lane] + STATE_COUNT_W'(lane_state_req_valid[lane]) -
            STATE_COUNT_W'(lane_state_rsp_valid[lane]);
      end
    end
  end

  always_comb begin
    state_eight_open = 1'b0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      state_eight_open |= state_open_q[lane] == STATE_COUNT_W'(STATE_IN_FLIGHT);
    end
  end

  // LANE RESET EDGES
  logic [LANES-1:0] lane_reset_q;
  logic [LANES-1:0] lane_reset_rise;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      lane_reset_q <= '0;
    end else begin
      lane_reset_q <= lane_reset;
    end
  end

  assign lane_reset_rise = lane_reset & ~lane_reset_q;

  // OFFSETS OF THE LAST RESTART
  logic [LANES-1:0][OFFSET_W-1:0] restart_offset_q;
  logic                           restart_seen_q;
  logic                           restart_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      restart_offset_q <= '0;
      restart_seen_q <= 1'b0;
      restart_q <= 1'b0;
    end else begin
      restart_q <= restart;
      if (restart_q) begin
        restart_offset_q <= offset;
        restart_seen_q   <= 1'b1;
      end
    end
  end

  // INVARIANTS
  `CV_COVER(cp_vote_odd_lane_aw_l0, odd_vote[CHAN_AW][0])
  `CV_COVER(cp_vote_odd_lane_aw_l1, odd_vote[CHAN_AW][1])
  `CV_COVER(cp_vote_odd_lane_aw_l2, odd_vote[CHAN_AW][2])
  `CV_COVER(cp_vote_odd_lane_w_l0, odd_vote[CHAN_W][0])
  `CV_COVER(cp_vote_odd_lane_w_l1, odd_vote[CHAN_W][1])
  `CV_COVER(cp_vote_odd_lane_w_l2, odd_vote[CHAN_W][2])
  `CV_COVER(cp_vote_odd_lane_ar_l0, odd_vote[CHAN_AR][0])
  `CV_COVER(cp_vote_odd_lane_ar_l1, odd_vote[CHAN_AR][1])
  `CV_COVER(cp_vote_odd_lane_ar_l2, odd_vote[CHAN_AR][2])
  `CV_COVER(cp_vote_no_majority_aw, no_majority[CHAN_AW])
  `CV_COVER(cp_vote_no_majority_w, no_majority[CHAN_W])
  `CV_COVER(cp_vote_no_majority_ar, no_majority[CHAN_AR])

  cp_vote_dmr_mismatch :
  cover property (@(posedge clk) disable iff (!rst_ni)
      (voter_valid[0] && voter_rec[0].kind == EVT_DMR_MISMATCH) ||
      (voter_valid[1] && voter_rec[1].kind == EVT_DMR_MISMATCH) ||
      (voter_valid[2] && voter_rec[2].kind == EVT_DMR_MISMATCH));

  cp_issue_r_b_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_ni) lane_rvalid[0] && lane_bvalid[0]);

  cp_rollback_rows_replayed :
  cover property (@(posedge clk) disable iff (!rst_ni) replay_start && log_count > 16);

  cp_device_write_direct :
  cover property (@(posedge clk) disable iff (!rst_ni)
      m_awvalid && m_awready && !m_awid[EGRESS_ID_W-1]);

  // LANE TIME
  `CV_COVER(cp_skew_value_0, restart_q && skew == OFFSET_W'(0))
  `CV_COVER(cp_skew_value_1, restart_q && skew == OFFSET_W'(1))
  `CV_COVER(cp_skew_value_2, restart_q && skew == OFFSET_W'(2))
  `CV_COVER(cp_skew_value_3, restart_q && skew == OFFSET_W'(3))

  cp_offsets_equal :
  cover property (@(posedge clk) disable iff (!rst_ni)
      restart_q && (offset[0] == offset[1] || offset[1] == offset[2] || offset[0] == offset[2]));

  cp_offset_change_at_restart :
  cover property (@(posedge clk) disable iff (!rst_ni)
      restart_q && restart_seen_q && offset != restart_offset_q);

  cp_offset_write_running :
  cover property (@(posedge clk) disable iff (!rst_ni)
      apb_write && paddr == REG_LANE_OFFSET && running);

  // PORTS
  cp_held_b_taken :
  cover property (@(posedge clk) disable iff (!rst_ni)
      m_bvalid && m_bready && m_bid[EGRESS_ID_W-1]);

  cp_stray_b_bit4 :
  cover property (@(posedge clk) disable iff (!rst_ni) stray_after_bit4);

  cp_fault_rail_request :
  cover property (@(posedge clk) disable iff (!rst_ni) sup_fault == RAIL_FAULT);

  // LANE RULES
  `CV_COVER(cp_lane_rsp_low_r_l0, lane_rvalid[0] && !lane_rready[0])
  `CV_COVER(cp_lane_rsp_low_r_l1, lane_rvalid[1] && !lane_rready[1])
  `CV_COVER(cp_lane_rsp_low_r_l2, lane_rvalid[2] && !lane_rready[2])
  `CV_COVER(cp_lane_rsp_low_b_l0, lane_bvalid[0] && !lane_bready[0])
  `CV_COVER(cp_lane_rsp_low_b_l1, lane_bvalid[1] && !lane_bready[1])
  `CV_COVER(cp_lane_rsp_low_b_l2, lane_bvalid[2] && !lane_bready[2])

  cp_state_eight_in_flight :
  cover property (@(posedge clk) disable iff (!rst_ni) state_eight_open);

  // REQUEST PATH
  cp_grant_in_flush :
  cover property (@(posedge clk) disable iff (!rst_ni)
      seq_phase == PHASE_FLUSH && ((lane_awvalid & lane_awready) != '0 ||
      (lane_arvalid & lane_arready) != '0));

  cp_hold_null_beat :
  cover property (@(posedge clk) disable iff (!rst_ni) hold && m_wvalid && m_wstrb == '0);

  cp_sram_base_write :
  cover property (@(posedge clk) disable iff (!rst_ni) apb_write && paddr == REG_SRAM_BASE);

  cp_r_buffer_both_wait :
  cover property (@(posedge clk) disable iff (!rst_ni) !supervisor_reset && !m_rready);

  // RESPONSE AND INTERRUPT PATH
  cp_m_bready_low_full :
  cover property (@(posedge clk) disable iff (!rst_ni) !supervisor_reset && !m_bready);

  `CV_COVER(cp_irq_line_0, irq_rise[0])
  `CV_COVER(cp_irq_line_1, irq_rise[1])
  `CV_COVER(cp_irq_line_2, irq_rise[2])
  `CV_COVER(cp_irq_line_3, irq_rise[3])
  `CV_COVER(cp_irq_line_4, irq_rise[4])
  `CV_COVER(cp_irq_line_5, irq_rise[5])
  `CV_COVER(cp_irq_line_6, irq_rise[6])
  `CV_COVER(cp_irq_line_7, irq_rise[7])
  `CV_COVER(cp_irq_line_8, irq_rise[8])
  `CV_COVER(cp_irq_line_9, irq_rise[9])
  `CV_COVER(cp_irq_line_10, irq_rise[10])
  `CV_COVER(cp_irq_line_11, irq_rise[11])
  `CV_COVER(cp_irq_line_12, irq_rise[12])
  `CV_COVER(cp_irq_line_13, irq_rise[13])
  `CV_COVER(cp_irq_line_14, irq_rise[14])
  `CV_COVER(cp_irq_line_15, irq_rise[IRQ_ERROR_LINE])

  // Several lines rising in one cycle stands for pending edges delivered together.
  `CV_COVER(cp_irq_pending_several, $countones(irq_rise) > 1)

  cp_lane_reset_in_sequence :
  cover property (@(posedge clk) disable iff (!rst_ni)
      recovering && (lane_reset_rise & lane_halt) != '0);

  cp_lane_reset_retire :
  cover property (@(posedge clk) disable iff (!rst_ni) (lane_reset_rise & ~lane_halt) != '0);

  // SHARED SRAM AND SECDED
  cp_read_ce_check_bit_code :
  cover property (@(posedge clk) disable iff (!rst_ni) ce_check_bit);

  cp_read_ce_check_bit_c8 :
  cover property (@(posedge clk) disable iff (!rst_ni) ce_c8);

  cp_decode_outcome_single :
  cover property (@(posedge clk) disable iff (!rst_ni) posted(sram_valid, sram_rec, EVT_SRAM_CE));

  cp_decode_outcome_double :
  cover property (@(posedge clk) disable iff (!rst_ni) ue_double);

  cp_decode_outcome_position :
  cover property (@(posedge clk) disable iff (!rst_ni) ue_position);

  cp_exclusive :
  cover property (@(posedge clk) disable iff (!rst_ni)
      (lane_awvalid[0] && lane_awready[0] && lane_awlock[0]) ||
      (lane_arvalid[0] && lane_arready[0] && lane_arlock[0]));

  cp_burst_kind_len_fixed_1 :
  cover property (@(posedge clk) disable iff (!rst_ni)
      lane_awvalid[0] && lane_awready[0] && lane_awburst[0] == BURST_FIXED && lane_awlen[0] == 0);

  cp_burst_kind_len_fixed_16 :
  cover property (@(posedge clk) disable iff (!rst_ni)
      lane_awvalid[0] && lane_awready[0] && lane_awburst[0] == BURST_FIXED && lane_awlen[0] == 15);

  cp_burst_kind_len_incr_1 :
  cover property (@(posedge clk) disable iff (!rst_ni)
      lane_arvalid[0] && lane_arready[0] && lane_arburst[0] == BURST_INCR && lane_arlen[0] == 0);

  cp_burst_kind_len_incr_256 :
  cover property (@(posedge clk) disable iff (!rst_ni)
      lane_arvalid[0] && lane_arready[0] && lane_arburst[0] == BURST_INCR && lane_arlen[0] == 255);

  cp_burst_kind_len_wrap_2 :
  cover property (@(posedge clk) disable iff (!rst_ni)
      lane_arvalid[0] && lane_arready[0] && lane_arburst[0] == BURST_WRAP && lane_arlen[0] == 1);

  cp_burst_kind_len_wrap_16 :
  cover property (@(posedge clk) disable iff (!rst_ni)
      lane_arvalid[0] && lane_arready[0] && lane_arburst[0] == BURST_WRAP && lane_arlen[0] == 15);

  cp_narrow_size :
  cover property (@(posedge clk) disable iff (!rst_ni)
      (lane_awvalid[0] && lane_awready[0] && lane_awsize[0] < 3'd4) ||
      (lane_arvalid[0] && lane_arready[0] && lane_arsize[0] < 3'd4));

  // REGISTERS
  cp_apb_unmapped :
  cover property (@(posedge clk) disable iff (!rst_ni) apb_read && pslverr);

  cp_apb_ro_write :
  cover property (@(posedge clk) disable iff (!rst_ni)
      apb_write && (paddr == REG_ID || paddr == REG_STATUS || paddr == REG_SEQ_STATUS));

  cp_apb_partial_strobe :
  cover property (@(posedge clk) disable iff (!rst_ni) apb_write && pstrb != '0 && pstrb != '1);

  cp_scrub_floor :
  cover property (@(posedge clk) disable iff (!rst_ni)
      apb_write && paddr == REG_SCRUB_INTERVAL && pwdata < SCRUB_INTERVAL_MIN);

  `CV_COVER(cp_irq_status_bit_0, irq_status_rise[IRQ_ODD_LANE])
  `CV_COVER(cp_irq_status_bit_1, irq_status_rise[IRQ_NO_MAJORITY])
  `CV_COVER(cp_irq_status_bit_2, irq_status_rise[IRQ_SRAM_CE])
  `CV_COVER(cp_irq_status_bit_3, irq_status_rise[IRQ_SRAM_UE])
  `CV_COVER(cp_irq_status_bit_4, irq_status_rise[IRQ_MBU])
  `CV_COVER(cp_irq_status_bit_5, irq_status_rise[IRQ_LANE_RSP])
  `CV_COVER(cp_irq_status_bit_6, irq_status_rise[IRQ_RSP_DROPPED])
  `CV_COVER(cp_irq_status_bit_7, irq_status_rise[IRQ_FULL_RESET])
  `CV_COVER(cp_irq_status_bit_8, irq_status_rise[IRQ_TMR])
  `CV_COVER(cp_irq_status_bit_9, irq_status_rise[IRQ_RECOVERY])
  `CV_COVER(cp_irq_status_bit_10, irq_status_rise[IRQ_LOG])

  `CV_COVER(cp_phase_seen_halt, phase_read && seq_phase == PHASE_HALT)
  `CV_COVER(cp_phase_seen_lane_reset, phase_read && seq_phase == PHASE_LANE_RESET)
  `CV_COVER(cp_phase_seen_flush, phase_read && seq_phase == PHASE_FLUSH)
  `CV_COVER(cp_phase_seen_state, phase_read && seq_phase == PHASE_STATE)
  `CV_COVER(cp_phase_seen_commit, phase_read && seq_phase == PHASE_COMMIT)
  `CV_COVER(cp_phase_seen_drain, phase_read && seq_phase == PHASE_DRAIN)
  `CV_COVER(cp_phase_seen_replay, phase_read && seq_phase == PHASE_REPLAY)
  `CV_COVER(cp_phase_seen_load, phase_read && seq_phase == PHASE_LOAD)
  `CV_COVER(cp_phase_seen_restart, phase_read && seq_phase == PHASE_RESTART)

  cp_regfile_copy_upset :
  cover property (@(posedge clk) disable iff (!rst_ni) regfile_corrected);

  // CHECKPOINT, RESYNC AND ROLLBACK
  cp_trigger_software :
  cover property (@(posedge clk) disable iff (!rst_ni)
      apb_write && paddr == REG_SEQ_CMD && pwdata[SEQ_CMD_CHECKPOINT_BIT]);

  cp_trigger_high_water :
  cover property (@(posedge clk) disable iff (!rst_ni)
      seq_phase == PHASE_RUN && log_high_water ##1 seq_phase == PHASE_HALT);

  cp_odd_vote_in_sequence :
  cover property (@(posedge clk) disable iff (!rst_ni)
      recovering && voter_valid != '0 && (voter_rec[0].kind == EVT_ODD_LANE ||
      voter_rec[1].kind == EVT_ODD_LANE || voter_rec[2].kind == EVT_ODD_LANE));

  cp_request_during_sequence :
  cover property (@(posedge clk) disable iff (!rst_ni) recovering && resync_req != '0);

  cp_missed_halt :
  cover property (@(posedge clk) disable iff (!rst_ni)
      seq_phase == PHASE_HALT ##1 step_missed != '0);

  cp_missed_flush :
  cover property (@(posedge clk) disable iff (!rst_ni)
      seq_phase == PHASE_FLUSH ##1 step_missed != '0);

  cp_missed_state :
  cover property (@(posedge clk) disable iff (!rst_ni)
      seq_phase == PHASE_STATE ##1 step_missed != '0);

  cp_missed_in_dmr :
  cover property (@(posedge clk) disable iff (!rst_ni) step_missed != '0 && dmr);

  cp_state_odd :
  cover property (@(posedge clk) disable iff (!rst_ni) state_odd != '0);

  cp_state_vote_fail :
  cover property (@(posedge clk) disable iff (!rst_ni)
      seq_phase == PHASE_STATE ##1 seq_phase == PHASE_DRAIN);

  cp_commit_with_held :
  cover property (@(posedge clk) disable iff (!rst_ni) hold_commit && held_writes != '0);

  cp_tmr_restart_waits :
  cover property (@(posedge clk) disable iff (!rst_ni) seq_phase == PHASE_RESTART && !hold_drained);

  cp_hold_in_checkpoint :
  cover property (@(posedge clk) disable iff (!rst_ni)
      hold && (seq_phase == PHASE_FLUSH || seq_phase == PHASE_STATE));

  cp_trigger_rollback_software :
  cover property (@(posedge clk) disable iff (!rst_ni)
      apb_write && paddr == REG_SEQ_CMD && pwdata[SEQ_CMD_ROLLBACK_BIT]);

  cp_rollback_in_checkpoint :
  cover property (@(posedge clk) disable iff (!rst_ni)
      apb_write && paddr == REG_SEQ_CMD && pwdata[SEQ_CMD_ROLLBACK_BIT] &&
      (seq_phase == PHASE_HALT || seq_phase == PHASE_FLUSH || seq_phase == PHASE_STATE));

  cp_replay_ue :
  cover property (@(posedge clk) disable iff (!rst_ni) replay_error);

  cp_request_during_rollback :
  cover property (@(posedge clk) disable iff (!rst_ni)
      resync_req != '0 && (seq_phase == PHASE_DRAIN || seq_phase == PHASE_REPLAY ||
      seq_phase == PHASE_LOAD));

  cp_command_during_rollback :
  cover property (@(posedge clk) disable iff (!rst_ni)
      apb_write && paddr == REG_SEQ_CMD && pwdata[SEQ_CMD_ROLLBACK_BIT] &&
      (seq_phase == PHASE_DRAIN || seq_phase == PHASE_REPLAY || seq_phase == PHASE_LOAD));

  // UNDO LOG
  cp_log_overflow :
  cover property (@(posedge clk) disable iff (!rst_ni)
      undo_valid && undo_rec.kind == EVT_LOG_OVERFLOW);

  cp_output_commit :
  cover property (@(posedge clk) disable iff (!rst_ni)
      undo_valid && undo_rec.kind == EVT_OUTPUT_COMMIT);

  // DMR HOLD BUFFER
  cp_hold_16_writes :
  cover property (@(posedge clk) disable iff (!rst_ni)
      held_writes == (HOLD_WRITE_IDX_W + 1)'(HOLD_WRITES));

  cp_read_passes_held :
  cover property (@(posedge clk) disable iff (!rst_ni) m_arvalid && m_arready && held_writes != '0);

  cp_held_b_error :
  cover property (@(posedge clk) disable iff (!rst_ni)
      hold_valid && hold_rec.kind == EVT_HELD_B_ERROR);

  cp_long_write :
  cover property (@(posedge clk) disable iff (!rst_ni)
      dmr && m_awvalid && m_awready && m_awlen >= AXI_LEN_W'(HOLD_BEATS));

  cp_sup_reset_cuts_held :
  cover property (@(posedge clk) disable iff (!rst_ni) $rose(
      supervisor_reset
  ) && held_writes != '0);

  // RESETS
  cp_sup_pulse_3 :
  cover property (@(posedge clk) disable iff (!rst_ni)
      !sup_reset_req ##1 sup_reset_req ##1 sup_reset_req ##1 sup_reset_req ##1 !sup_reset_req);

  cp_sup_pulse_4 :
  cover property (@(posedge clk) disable iff (!rst_ni)
      !sup_reset_req ##1 sup_reset_req ##1 sup_reset_req ##1 sup_reset_req ##1 sup_reset_req ##1
      !sup_reset_req);

  cp_sup_reset_aw_stalled :
  cover property (@(posedge clk) disable iff (!rst_ni) $rose(
      supervisor_reset
  ) && m_awvalid && !m_awready);

  cp_access_first_cycle_apb_por :
  cover property (@(posedge clk) !rst_ni ##1 rst_ni && psel);

  cp_access_first_cycle_apb_sup :
  cover property (@(posedge clk) disable iff (!rst_ni) $fell(supervisor_reset) && psel);

  cp_access_first_cycle_b_sup :
  cover property (@(posedge clk) disable iff (!rst_ni) $fell(supervisor_reset) && m_bvalid);

  cp_ctrl_one_lane :
  cover property (@(posedge clk) disable iff (!rst_ni) apb_write && paddr == REG_CTRL && $countones(
      pwdata[LANES-1:0]
  ) < 2);

  // PHASE HISTORY
  localparam int unsigned PHASE_AGE_W = 18;
  localparam int unsigned FLUSH_COUNT_W = 12;
  localparam int unsigned DIRTY_LINES = 512;
  localparam int unsigned DRAIN_LIMIT = 4096;
  localparam int unsigned RESTART_WAIT_LIMIT = 65536;
  localparam int unsigned HALTED_TRUST = 10;

  seq_phase_e                       phase_q;
  logic       [  PHASE_AGE_W-1:0]   phase_age_q;
  logic                             full_reset_q;
  logic                             full_reset_rise;
  logic                             in_rollback_q;
  logic       [        LANES-1:0]   reset_set_q;
  logic                             missed_seen_q;
  logic       [        LANES-1:0]   missed_lanes_q;  // lanes that missed a step of the sequence
  logic       [FLUSH_COUNT_W-1:0]   flush_writes_q;
  logic       [        LANES-1:0]   members_q;  // lanes in the vote when the sequence began
  logic                             hold_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      phase_q <= PHASE_BOOT;
      hold_q <= 1'b0;
      phase_age_q <= '0;
      full_reset_q <= 1'b0;
      in_rollback_q <= 1'b0;
      reset_set_q <= '0;
      missed_seen_q <= 1'b0;
      missed_lanes_q <= '0;
      flush_writes_q <= '0;
      members_q <= '0;
    end else begin
      phase_q <= seq_phase;
      hold_q <= hold;
      full_reset_q <= full_reset_req;
      if (phase_q == PHASE_RUN && seq_phase != PHASE_RUN) begin
        members_q <= members;
      end
      if (seq_phase != phase_q) begin
        phase_age_q <= '0;
      end else if (phase_age_q != '1) begin
        phase_age_q <= phase_age_q + 1'b1;
      end
      if (seq_phase == PHASE_RUN) begin
        in_rollback_q <= 1'b0;
        reset_set_q <= '0;
        missed_seen_q <= 1'b0;
        missed_lanes_q <= '0;
      end else begin
        in_rollback_q <= in_rollback_q || seq_phase == PHASE_DRAIN;
        reset_set_q <= reset_set_q | lane_reset_rise;
        missed_seen_q <= missed_seen_q || step_missed != '0;
        missed_lanes_q <= missed_lanes_q | step_missed;
      end
      if (seq_phase == PHASE_HALT) begin
        flush_writes_q <= '0;
      end else if (seq_phase == PHASE_FLUSH && lane_awvalid[0] && lane_awready[0] &&
                   flush_writes_q != '1) begin
        flush_writes_q <= flush_writes_q + 1'b1;
      end
    end
  end

  assign full_reset_rise = full_reset_req && !full_reset_q;

  // HALTED FLAGS BEFORE THEY ARE TRUSTED
  localparam int unsigned HALT_AGE_W = 4;

  logic [LANES-1:0][HALT_AGE_W-1:0] halt_age_q;
  logic [LANES-1:0]                 lane_halt_q;
  logic                             stale_halted;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      lane_halt_q <= '0;
      halt_age_q  <= '1;
    end else begin
      lane_halt_q <= lane_halt;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (lane_halt[lane] && !lane_halt_q[lane]) begin
          halt_age_q[lane] <= '0;
        end else if (halt_age_q[lane] != '1) begin
          halt_age_q[lane] <= halt_age_q[lane] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    stale_halted = 1'b0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      stale_halted |= lane_halt[lane] && lane_halt_q[lane] && lane_halted[lane] &&
          halt_age_q[lane] < HALT_AGE_W'(HALTED_TRUST);
    end
  end

  // LANE 0 TRANSACTIONS
  localparam int unsigned OPEN_W = 6;

  logic        [OPEN_W-1:0] lane_reads_q;
  logic        [OPEN_W-1:0] lane_writes_q;
  logic signed [OPEN_W-1:0] aw_ahead_q;
  logic        [ LANES-1:0] lane_w_open_q;

  always_ff @(posedge clk) begin
    if (!rst_ni || lane_reset[0]) begin
      lane_reads_q  <= '0;
      lane_writes_q <= '0;
      aw_ahead_q    <= '0;
    end else begin
      lane_reads_q <= lane_reads_q + OPEN_W'(lane_arvalid[0] && lane_arready[0]) -
          OPEN_W'(lane_rvalid[0] && lane_rready[0] && lane_rlast[0]);
      lane_writes_q <= lane_writes_q + OPEN_W'(lane_awvalid[0] && lane_awready[0]) -
          OPEN_W'(lane_bvalid[0] && lane_bready[0]);
      aw_ahead_q <= aw_ahead_q + OPEN_W'(lane_awvalid[0] && lane_awready[0]) -
          OPEN_W'(lane_wvalid[0] && lane_wready[0] && lane_wlast[0]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      lane_w_open_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (lane_reset[lane]) begin
          lane_w_open_q[lane] <= 1'b0;
        end else if (lane_wvalid[lane] && lane_wready[lane]) begin
          lane_w_open_q[lane] <= !lane_wlast[lane];
        end
      end
    end
  end

  // EGRESS TRANSACTIONS
  localparam int unsigned EGRESS_OPEN_W = 8;

  logic                     m_w_open_q;
  logic [EGRESS_OPEN_W-1:0] m_reads_q;
  logic [EGRESS_OPEN_W-1:0] m_writes_q;
  logic                     sup_reset_q;
  logic                     sup_reset_rise;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      m_w_open_q  <= 1'b0;
      m_reads_q   <= '0;
      m_writes_q  <= '0;
      sup_reset_q <= 1'b0;
    end else begin
      sup_reset_q <= supervisor_reset;
      if (m_wvalid && m_wready) begin
        m_w_open_q <= !m_wlast;
      end
      m_reads_q <= m_reads_q + EGRESS_OPEN_W'(m_arvalid && m_arready) -
          EGRESS_OPEN_W'(m_rvalid && m_rready && m_rlast);
      m_writes_q <= m_writes_q + EGRESS_OPEN_W'(m_awvalid && m_awready) -
          EGRESS_OPEN_W'(m_bvalid && m_bready);
    end
  end

  assign sup_reset_rise = supervisor_reset && !sup_reset_q;

  // HOLD BUFFER HISTORY
  logic held_commit_q;
  logic hold_drained_q;
  logic committed_epoch_q;  // the last commit found held writes

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      held_commit_q  <= 1'b0;
      hold_drained_q <= 1'b1;
      committed_epoch_q <= 1'b0;
    end else begin
      hold_drained_q <= hold_drained;
      if (hold_commit) begin
        committed_epoch_q <= held_writes != '0;
      end else if (hold_discard) begin
        committed_epoch_q <= 1'b0;
      end
      if (hold_commit && held_writes != '0) begin
        held_commit_q <= 1'b1;
      end else if (hold_drained && !hold_drained_q) begin
        held_commit_q <= 1'b0;
      end
    end
  end

  // RANKED EVENTS
  localparam int unsigned SOURCE_W = 4;
  localparam int unsigned RECENT_W = 3;

  function automatic logic [SOURCE_W-1:0] source_of(input int unsigned slot);
    if (slot >= REGFILE_EVENT_FIRST) return SOURCE_W'(9);
    if (slot >= WATCHDOG_EVENT_FIRST) return SOURCE_W'(8);
    if (slot >= HOLD_EVENT_FIRST) return SOURCE_W'(7);
    if (slot >= UNDO_EVENT_FIRST) return SOURCE_W'(6);
    if (slot >= SEQUENCER_EVENT_FIRST) return SOURCE_W'(5);
    if (slot >= REPLICATOR_EVENT_FIRST) return SOURCE_W'(4);
    if (slot >= MERGE_EVENT_FIRST) return SOURCE_W'(3);
    if (slot >= EGRESS_EVENT_FIRST) return SOURCE_W'(2);
    if (slot >= SRAM_EVENT_FIRST) return SOURCE_W'(1);
    return SOURCE_W'(0);
  endfunction

  logic [   31:0] kind_seen;
  logic           two_sources;
  logic           injection_seen;
  logic           tmr_corrected_seen;
  logic           strike_in_episode;
  logic [RECENT_W-1:0] injection_age_q;
  logic           ranked_any_q;
  logic [RING_IDX_W-1:0] ring_head_q;
  logic [COUNTER_W-1:0]  ring_drops_q;

  always_comb begin
    kind_seen = '0;
    two_sources = 1'b0;
    strike_in_episode = 1'b0;
    for (int unsigned slot = 0; slot < EVENT_SLOTS; slot++) begin
      if (ranked_valid[slot]) begin
        kind_seen[ranked_rec[slot].kind] = 1'b1;
        if (ranked_rec[slot].kind == EVT_STRIKE && wdt_episode[ranked_rec[slot].lane]) begin
          strike_in_episode = 1'b1;
        end
        for (int unsigned other = slot + 1; other < EVENT_SLOTS; other++) begin
          if (ranked_valid[other] && source_of(other) != source_of(slot)) begin
            two_sources = 1'b1;
          end
        end
      end
    end
  end

  assign injection_seen = kind_seen[EVT_INJECTION];
  assign tmr_corrected_seen = kind_seen[EVT_TMR_CORRECTED];

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      injection_age_q <= '1;
      ranked_any_q <= 1'b0;
      ring_head_q <= '0;
      ring_drops_q <= '0;
    end else begin
      ranked_any_q <= ranked_valid != '0;
      ring_head_q <= ring_head;
      ring_drops_q <= ring_drops;
      if (injection_seen) begin
        injection_age_q <= '0;
      end else if (injection_age_q != '1) begin
        injection_age_q <= injection_age_q + 1'b1;
      end
    end
  end

  // MBU ON A ROW THAT HELD AN UNCORRECTABLE CODEWORD
  localparam int unsigned ROW_LSB = 6;

  logic                             ue_row_valid_q;
  logic [AXI_ADDR_W-1:ROW_LSB]      ue_row_q;
  logic                             mbu_on_ue_row;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      ue_row_valid_q <= 1'b0;
      ue_row_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < 2; slot++) begin
        if (sram_valid[slot] && (sram_rec[slot].kind == EVT_SRAM_UE ||
                                 sram_rec[slot].kind == EVT_PATROL_UE)) begin
          ue_row_valid_q <= 1'b1;
          ue_row_q <= sram_rec[slot].addr[AXI_ADDR_W-1:ROW_LSB];
        end
      end
    end
  end

  always_comb begin
    mbu_on_ue_row = 1'b0;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      mbu_on_ue_row |= sram_valid[slot] && sram_rec[slot].kind == EVT_MBU && ue_row_valid_q &&
          sram_rec[slot].addr[AXI_ADDR_W-1:ROW_LSB] == ue_row_q;
    end
  end

  // REGISTER WRITES AGAINST EVENTS
  function automatic logic counts_kind(input logic [APB_ADDR_W-1:0] addr, input event_t rec);
    case (addr)
      REG_CNT_ODD_LANE0: return rec.kind == EVT_ODD_LANE && rec.lane == LANE_W'(0);
      REG_CNT_ODD_LANE1: return rec.kind == EVT_ODD_LANE && rec.lane == LANE_W'(1);
      REG_CNT_ODD_LANE2: return rec.kind == EVT_ODD_LANE && rec.lane == LANE_W'(2);
      REG_CNT_NO_MAJORITY: return rec.kind == EVT_NO_MAJORITY;
      REG_CNT_LANE_RSP: return rec.kind == EVT_LANE_RSP_LOW;
      REG_CNT_RSP_DROPPED: return rec.kind == EVT_RSP_DROPPED;
      REG_CNT_TMR_CORRECTED: return rec.kind == EVT_TMR_CORRECTED;
      REG_CNT_SRAM_CE: return rec.kind == EVT_SRAM_CE;
      REG_CNT_SRAM_UE: return rec.kind == EVT_SRAM_UE;
      REG_CNT_PATROL_CE: return rec.kind == EVT_PATROL_CE;
      REG_CNT_PATROL_UE: return rec.kind == EVT_PATROL_UE;
      REG_CNT_MBU: return rec.kind == EVT_MBU;
      REG_CNT_CHECKPOINT: return rec.kind == EVT_CHECKPOINT;
      REG_CNT_RESYNC: return rec.kind == EVT_RESYNC;
      REG_CNT_ROLLBACK: return rec.kind == EVT_ROLLBACK;
      REG_CNT_LANE_RESET: return rec.kind == EVT_LANE_RESET;
      REG_CNT_HELD_B_ERROR: return rec.kind == EVT_HELD_B_ERROR;
      REG_CNT_WDT_TIMEOUT: return rec.kind == EVT_WDT_TIMEOUT;
      REG_CNT_RETIRED: return rec.kind == EVT_LANE_RETIRED;
      REG_CNT_INJECTION: return rec.kind == EVT_INJECTION;
      default: return 1'b0;
    endcase
  endfunction

  logic counter_write_event;

  always_comb begin
    counter_write_event = 1'b0;
    for (int unsigned slot = 0; slot < EVENT_SLOTS; slot++) begin
      counter_write_event |= apb_write && ranked_valid[slot] && counts_kind(paddr, ranked_rec[slot]);
    end
  end

  // A write-one-to-clear of a bit that still reads set in the next cycle was set again by an
  // event of the same cycle.
  logic [IRQ_BITS-1:0] irq_cleared_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      irq_cleared_q <= '0;
    end else if (apb_write && paddr == REG_IRQ_STATUS && pstrb[0] && pstrb[1]) begin
      irq_cleared_q <= pwdata[IRQ_BITS-1:0] & irq_status;
    end else begin
      irq_cleared_q <= '0;
    end
  end

  // INTERRUPTS DELIVERED SINCE THE COMMIT
  logic irq_delivered_q;

  always_ff @(posedge clk) begin
    if (!rst_ni || irq_commit) begin
      irq_delivered_q <= 1'b0;
    end else if (irq_rise != '0) begin
      irq_delivered_q <= 1'b1;
    end
  end

  // RE-ENABLED LANES
  logic rejoin_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      rejoin_q <= 1'b0;
    end else if (apb_write && paddr == REG_CTRL && (pwdata[LANES-1:0] & ~members) != '0) begin
      rejoin_q <= 1'b1;
    end else if (restart) begin
      rejoin_q <= 1'b0;
    end
  end

  // WATCHDOG RUNGS
  logic [LANES-1:0][RUNG_W-1:0] wdt_rung_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      wdt_rung_q <= '0;
    end else begin
      wdt_rung_q <= wdt_rung;
    end
  end

  // LANE PORTS
  `CV_COVER(cp_lane_outstanding_16_reads, lane_reads_q == OPEN_W'(16))
  `CV_COVER(cp_lane_outstanding_16_writes, lane_writes_q == OPEN_W'(16))
  `CV_COVER(cp_w_before_aw, lane_wvalid[0] && aw_ahead_q <= 0 && !(lane_awvalid[0] && lane_awready[0]))

  cp_recovery_dirty_32k :
  cover property (@(posedge clk) disable iff (!rst_ni)
      seq_phase == PHASE_FLUSH && flush_writes_q >= FLUSH_COUNT_W'(DIRTY_LINES));

  cp_grant_first_cycle_after_flush :
  cover property (@(posedge clk) disable iff (!rst_ni)
      phase_q == PHASE_FLUSH && seq_phase != PHASE_FLUSH &&
      ((lane_awvalid & lane_awready) != '0 || (lane_arvalid & lane_arready) != '0));

  // SEQUENCER
  `CV_COVER(cp_ckpt_timer, timer_due && seq_phase == PHASE_RUN)
  `CV_COVER(cp_flush_with_reset_lane, seq_phase == PHASE_FLUSH && reset_set_q != '0)
  // The phase already reads stopped in the cycle the full-reset request rises, so the points
  // of a request in a step take the phase of the cycle before, and its age, which is the number
  // of cycles in the step less one. The lanes left in the vote are counted one cycle later,
  // because the sequencer's members still hold a lane that missed the step in the cycle of the
  // rise.
  `CV_COVER(cp_state_too_few, phase_q == PHASE_STATE && full_reset_rise ##1
      $countones(members & ~missed_lanes_q) < 2)
  `CV_COVER(cp_missed_twice, step_missed != '0 && ($countones(step_missed) > 1 || missed_seen_q))
  `CV_COVER(cp_slot_write_error, slot_error)
  `CV_COVER(cp_boot_failure, boot && full_reset_rise)
  // A retired lane stays in reset, so it joins when its reset falls inside the sequence.
  `CV_COVER(cp_rejoin, rejoin_q && recovering && (lane_reset_q & ~lane_reset) != '0)
  `CV_COVER(cp_stale_halted, stale_halted)
  `CV_COVER(cp_rollback_refused, full_reset_rise &&
      (rollback_refused || epoch_unrecoverable || epoch_output_committed))
  `CV_COVER(cp_drain_timeout, phase_q == PHASE_DRAIN && full_reset_rise &&
      phase_age_q >= PHASE_AGE_W'(DRAIN_LIMIT - 1))
  `CV_COVER(cp_restart_wait_timeout, phase_q == PHASE_RESTART && full_reset_rise &&
      phase_age_q >= PHASE_AGE_W'(RESTART_WAIT_LIMIT - 1))
  `CV_COVER(cp_slot_ue, phase_q == PHASE_LOAD && full_reset_rise)
  `CV_COVER(cp_rollback_lane_lost, in_rollback_q && restart && (members_q & ~members) != '0)
  `CV_COVER(cp_irq_replayed, irq_replay && irq_delivered_q)
  `CV_COVER(cp_trigger_rollback_hold, hold && !hold_q)
  // The no-lane rollback request also rises in runs that hold, so only one without HOLD counts.
  `CV_COVER(cp_trigger_rollback_watchdog, rollback_req && !hold)
  `CV_COVER(cp_trigger_rollback_refused_w, sram_rollback)

  // HOLD BUFFER
  `CV_COVER(cp_device_write_held, held_commit_q && hold_drained && !hold_drained_q)
  // Committed writes drain before the discard, so the case is a discard of uncommitted writes
  // that were held behind committed ones.
  `CV_COVER(cp_discard_with_committed, hold_discard && committed_epoch_q && held_writes != '0)
  `CV_COVER(cp_early_release_slots, hold_early &&
      held_writes == (HOLD_WRITE_IDX_W + 1)'(HOLD_WRITES))
  `CV_COVER(cp_early_release_beats, hold_early &&
      held_writes < (HOLD_WRITE_IDX_W + 1)'(HOLD_WRITES))
  `CV_COVER(cp_hold_64_beats, hold_beats == (AXI_LEN_W + 2)'(HOLD_BEATS))

  // RESETS
  `CV_COVER(cp_retire_mid_burst, (((apb_write && paddr == REG_CTRL) ?
      ~pwdata[LANES-1:0] : retire_req) & lane_w_open_q & members) != '0)
  `CV_COVER(cp_sup_reset_mid_burst, sup_reset_rise && m_w_open_q)
  `CV_COVER(cp_sup_reset_reads_open, sup_reset_rise && m_reads_q != '0)
  `CV_COVER(cp_sup_reset_queue_full, sup_reset_rise &&
      (ar_queued == DEVICE_COUNT_W'(DEVICE_QUEUE_DEPTH) ||
      aw_queued == DEVICE_COUNT_W'(DEVICE_QUEUE_DEPTH) ||
      w_queued == DEVICE_COUNT_W'(DEVICE_QUEUE_DEPTH)))
  `CV_COVER(cp_reset_with_records, sup_reset_rise && ranked_any_q)

  // REGISTERS AND EVENT LOG
  `CV_COVER(cp_counter_write_with_event, counter_write_event)
  `CV_COVER(cp_irq_clear_with_event, (irq_cleared_q & irq_status) != '0)
  `CV_COVER(cp_events_same_cycle, $countones(ranked_valid) > 1)
  `CV_COVER(cp_last_event_two_sources, two_sources)
  `CV_COVER(cp_queue_full, ring_drops != ring_drops_q)
  `CV_COVER(cp_drop_same_cycle, ring_drops - ring_drops_q > COUNTER_W'(1))
  `CV_COVER(cp_ring_wrap, ring_head == '0 && ring_head_q == '1)
  `CV_COVER(cp_ring_read_busy, apb_write && paddr == REG_RING_READ && ring_read_busy)
  `CV_COVER(cp_inject_beat_aw, beat_fired != '0 && beat_channel == CHAN_AW)
  `CV_COVER(cp_inject_beat_w, beat_fired != '0 && beat_channel == CHAN_W)
  `CV_COVER(cp_inject_beat_ar, beat_fired != '0 && beat_channel == CHAN_AR)
  `CV_COVER(cp_inject_tmr_register, tmr_corrected_seen && (injection_seen || injection_age_q != '1))
  `CV_COVER(cp_mbu_with_ue, mbu_on_ue_row)

  `CV_COVER(cp_record_code_odd_lane, kind_seen[EVT_ODD_LANE])
  `CV_COVER(cp_record_code_no_majority, kind_seen[EVT_NO_MAJORITY])
  `CV_COVER(cp_record_code_dmr_mismatch, kind_seen[EVT_DMR_MISMATCH])
  `CV_COVER(cp_record_code_sram_ce, kind_seen[EVT_SRAM_CE])
  `CV_COVER(cp_record_code_sram_ue, kind_seen[EVT_SRAM_UE])
  `CV_COVER(cp_record_code_patrol_ce, kind_seen[EVT_PATROL_CE])
  `CV_COVER(cp_record_code_patrol_ue, kind_seen[EVT_PATROL_UE])
  `CV_COVER(cp_record_code_mbu, kind_seen[EVT_MBU])
  `CV_COVER(cp_record_code_log_overflow, kind_seen[EVT_LOG_OVERFLOW])
  `CV_COVER(cp_record_code_output_commit, kind_seen[EVT_OUTPUT_COMMIT])
  `CV_COVER(cp_record_code_replay_error, kind_seen[EVT_REPLAY_ERROR])
  `CV_COVER(cp_record_code_checkpoint, kind_seen[EVT_CHECKPOINT])
  `CV_COVER(cp_record_code_resync, kind_seen[EVT_RESYNC])
  `CV_COVER(cp_record_code_rollback, kind_seen[EVT_ROLLBACK])
  `CV_COVER(cp_record_code_lane_reset, kind_seen[EVT_LANE_RESET])
  `CV_COVER(cp_record_code_lane_retired, kind_seen[EVT_LANE_RETIRED])
  `CV_COVER(cp_record_code_full_reset, kind_seen[EVT_FULL_RESET])
  `CV_COVER(cp_record_code_wdt_timeout, kind_seen[EVT_WDT_TIMEOUT])
  `CV_COVER(cp_record_code_tmr_corrected, kind_seen[EVT_TMR_CORRECTED])
  `CV_COVER(cp_record_code_injection, kind_seen[EVT_INJECTION])
  `CV_COVER(cp_record_code_stray_rsp, kind_seen[EVT_STRAY_RSP])
  `CV_COVER(cp_record_code_lane_rsp_low, kind_seen[EVT_LANE_RSP_LOW])
  `CV_COVER(cp_record_code_rsp_dropped, kind_seen[EVT_RSP_DROPPED])
  `CV_COVER(cp_record_code_held_b_error, kind_seen[EVT_HELD_B_ERROR])
  `CV_COVER(cp_record_code_state_odd, kind_seen[EVT_STATE_ODD])
  `CV_COVER(cp_record_code_strike, kind_seen[EVT_STRIKE])
  `CV_COVER(cp_record_code_queue_ue, kind_seen[EVT_QUEUE_UE])

  // WATCHDOG
  `CV_COVER(cp_rung_l0_1, wdt_rung[0] == RUNG_W'(1) && wdt_rung_q[0] != RUNG_W'(1))
  `CV_COVER(cp_rung_l0_2, wdt_rung[0] == RUNG_W'(2) && wdt_rung_q[0] != RUNG_W'(2))
  `CV_COVER(cp_rung_l0_3, wdt_rung[0] == RUNG_W'(3) && wdt_rung_q[0] != RUNG_W'(3))
  `CV_COVER(cp_rung_l1_1, wdt_rung[1] == RUNG_W'(1) && wdt_rung_q[1] != RUNG_W'(1))
  `CV_COVER(cp_rung_l1_2, wdt_rung[1] == RUNG_W'(2) && wdt_rung_q[1] != RUNG_W'(2))
  `CV_COVER(cp_rung_l1_3, wdt_rung[1] == RUNG_W'(3) && wdt_rung_q[1] != RUNG_W'(3))
  `CV_COVER(cp_rung_l2_1, wdt_rung[2] == RUNG_W'(1) && wdt_rung_q[2] != RUNG_W'(1))
  `CV_COVER(cp_rung_l2_2, wdt_rung[2] == RUNG_W'(2) && wdt_rung_q[2] != RUNG_W'(2))
  `CV_COVER(cp_rung_l2_3, wdt_rung[2] == RUNG_W'(3) && wdt_rung_q[2] != RUNG_W'(3))
  `CV_COVER(cp_window_expired, !supervisor_reset &&
      (wdt_rung_q[0] != '0 && wdt_rung[0] == '0 || wdt_rung_q[1] != '0 && wdt_rung[1] == '0 ||
      wdt_rung_q[2] != '0 && wdt_rung[2] == '0))
  `CV_COVER(cp_logged_strike, strike_in_episode)
  // SRAM WINDOW
  localparam logic [AXI_ADDR_W-1:0] WINDOW_BYTES = AXI_ADDR_W'(SRAM_BYTES);
  localparam logic [AXI_ADDR_W-1:0] SYSTEM_BYTES = AXI_ADDR_W'(SYS_AREA_BYTES);

  logic [AXI_ADDR_W-1:0] window_first;
  logic [AXI_ADDR_W-1:0] window_last;
  logic [AXI_ADDR_W-1:0] aw_last_byte;
  logic [AXI_ADDR_W-1:0] ar_last_byte;

  // The last byte of an INCR burst, from its aligned start.
  function automatic logic [AXI_ADDR_W-1:0] last_byte(input logic [AXI_ADDR_W-1:0] addr,
                                                      input logic [AXI_LEN_W-1:0] len,
                                                      input logic [AXI_SIZE_W-1:0] size);
    logic [AXI_ADDR_W-1:0] aligned;
    aligned = (addr >> size) << size;
    return aligned + ((AXI_ADDR_W'(len) + 1'b1) << size) - 1'b1;
  endfunction

  assign window_first = {sram_base, SRAM_WINDOW_ALIGN_W'(0)};
  assign window_last = window_first + WINDOW_BYTES - 1'b1;
  assign aw_last_byte = last_byte(lane_awaddr[0], lane_awlen[0], lane_awsize[0]);
  assign ar_last_byte = last_byte(lane_araddr[0], lane_arlen[0], lane_arsize[0]);

  // R BEATS OF LANE 0
  logic                r_first_q;
  logic                r_open_q;
  logic [AXI_ID_W-1:0] r_id_q;
  logic                r_beat;

  assign r_beat = lane_rvalid[0] && lane_rready[0];

  always_ff @(posedge clk) begin
    if (!rst_ni || lane_reset[0]) begin
      r_first_q <= 1'b1;
      r_open_q <= 1'b0;
      r_id_q <= '0;
    end else if (r_beat) begin
      r_first_q <= lane_rlast[0];
      r_open_q <= !lane_rlast[0];
      r_id_q <= lane_rid[0];
    end
  end

  // An SLVERR beat inside a burst and an SRAM_UE record within 255 cycles, in either order. The
  // record may leave before the beat reaches lane 0 or after it.
  localparam int unsigned BURST_UE_W = 8;

  logic                  burst_slverr;
  logic [BURST_UE_W-1:0] burst_ue_age_q;
  logic [BURST_UE_W-1:0] burst_slverr_age_q;

  assign burst_slverr = r_beat && lane_rresp[0] == RESP_SLVERR && (!r_first_q || !lane_rlast[0]);

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      burst_ue_age_q <= '1;
      burst_slverr_age_q <= '1;
    end else begin
      if (posted(sram_valid, sram_rec, EVT_SRAM_UE)) burst_ue_age_q <= '0;
      else if (burst_ue_age_q != '1) burst_ue_age_q <= burst_ue_age_q + 1'b1;
      if (burst_slverr) burst_slverr_age_q <= '0;
      else if (burst_slverr_age_q != '1) burst_slverr_age_q <= burst_slverr_age_q + 1'b1;
    end
  end

  logic counter_saturated;

  always_comb begin
    counter_saturated = 1'b0;
    for (int unsigned counter = 0; counter < EVENT_COUNTERS; counter++) begin
      counter_saturated |= counters[counter] == '1;
    end
  end

  // ROUTING AND QUEUES
  `CV_COVER(cp_route_window_edge_first, (lane_awvalid[0] && lane_awready[0] &&
      lane_awaddr[0] == window_first) || (lane_arvalid[0] && lane_arready[0] &&
      lane_araddr[0] == window_first))
  `CV_COVER(cp_route_window_edge_last, (lane_awvalid[0] && lane_awready[0] &&
      lane_awburst[0] == BURST_INCR && aw_last_byte == window_last) || (lane_arvalid[0] &&
      lane_arready[0] && lane_arburst[0] == BURST_INCR && ar_last_byte == window_last))
  `CV_COVER(cp_system_area_write, lane_awvalid[0] && lane_awready[0] &&
      lane_awaddr[0] >= window_last - SYSTEM_BYTES + 1'b1 && lane_awaddr[0] <= window_last)
  `CV_COVER(cp_r_interleave, r_beat && r_open_q && lane_rid[0] != r_id_q)
  `CV_COVER(cp_read_ue_in_burst, (burst_slverr && (burst_ue_age_q != '1 ||
      posted(sram_valid, sram_rec, EVT_SRAM_UE))) || (posted(sram_valid, sram_rec, EVT_SRAM_UE) &&
      burst_slverr_age_q != '1))
  `CV_COVER(cp_hold_null_at_full_queue, hold && w_queued == DEVICE_COUNT_W'(DEVICE_QUEUE_DEPTH))
  `CV_COVER(cp_over_limit_wait, (lane_reads_q > OPEN_W'(16) && lane_arvalid[0] &&
      !lane_arready[0]) || (lane_writes_q > OPEN_W'(16) && lane_awvalid[0] && !lane_awready[0]))
  `CV_COVER(cp_grant_full_boundary, (ar_queued == DEVICE_COUNT_W'(DEVICE_QUEUE_DEPTH) &&
      lane_arvalid[0] && !lane_arready[0]) || (w_queued == DEVICE_COUNT_W'(DEVICE_QUEUE_DEPTH) &&
      lane_wvalid[0] && !lane_wready[0]))
  `CV_COVER(cp_grant_w_sram_boundary, sram_w_queued == SRAM_W_COUNT_W'(SRAM_W_QUEUE_DEPTH) &&
      lane_wvalid[0] && !lane_wready[0])
  `CV_COVER(cp_counter_saturate, counter_saturated)
endmodule

`undef CV_COVER

bind cv_top cv_cover_points #(
    .SRAM_BYTES(SRAM_BYTES)
) u_cover_points (
    .clk                 (clk),
    .rst_ni              (rst_ni),
    .lane_awvalid        (lane_awvalid_i),
    .lane_awready        (lane_awready_o),
    .lane_awlock         (lane_awlock_i),
    .lane_awlen          (lane_awlen_i),
    .lane_awsize         (lane_awsize_i),
    .lane_awburst        (lane_awburst_i),
    .lane_wvalid         (lane_wvalid_i),
    .lane_wready         (lane_wready_o),
    .lane_wlast          (lane_wlast_i),
    .lane_arvalid        (lane_arvalid_i),
    .lane_arready        (lane_arready_o),
    .lane_arlock         (lane_arlock_i),
    .lane_arlen          (lane_arlen_i),
    .lane_arsize         (lane_arsize_i),
    .lane_arburst        (lane_arburst_i),
    .lane_rvalid         (lane_rvalid_o),
    .lane_rready         (lane_rready_i),
    .lane_rlast          (lane_rlast_o),
    .lane_rid            (lane_rid_o),
    .lane_rresp          (lane_rresp_o),
    .lane_awaddr         (lane_awaddr_i),
    .lane_araddr         (lane_araddr_i),
    .lane_bvalid         (lane_bvalid_o),
    .lane_bready         (lane_bready_i),
    .lane_state_req_valid(lane_state_req_valid_o),
    .lane_state_rsp_valid(lane_state_rsp_valid_i),
    .lane_irq            (lane_irq_o),
    .lane_halt           (lane_halt_o),
    .lane_reset          (lane_reset_o),
    .lane_halted         (lane_halted_i),
    .m_awvalid           (m_awvalid_o),
    .m_awready           (m_awready_i),
    .m_awid              (m_awid_o),
    .m_awlen             (m_awlen_o),
    .m_wvalid            (m_wvalid_o),
    .m_wready            (m_wready_i),
    .m_wlast             (m_wlast_o),
    .m_wstrb             (m_wstrb_o),
    .m_bvalid            (m_bvalid_i),
    .m_bready            (m_bready_o),
    .m_bid               (m_bid_i),
    .m_arvalid           (m_arvalid_o),
    .m_arready           (m_arready_i),
    .m_rvalid            (m_rvalid_i),
    .m_rready            (m_rready_o),
    .m_rlast             (m_rlast_i),
    .psel                (psel_i),
    .penable             (penable_i),
    .pwrite              (pwrite_i),
    .paddr               (paddr_i),
    .pwdata              (pwdata_i),
    .pstrb               (pstrb_i),
    .pslverr             (pslverr_o),
    .sup_reset_req       (sup_reset_req_i),
    .sup_fault           (sup_fault_o),
    .offset              (lanetime.offset),
    .skew                (lanetime.skew),
    .running             (lanetime.running),
    .dmr                 (lanetime.dmr),
    .restart             (lanetime.restart),
    .hold                (status.hold),
    .supervisor_reset    (status.supervisor_reset),
    .seq_phase           (status.seq_phase),
    .recovering          (status.recovering),
    .held_writes         (status.held_writes),
    .irq_status          (u_regfile.irq_status),
    .full_reset_req      (status.full_reset_req),
    .epoch_unrecoverable (status.epoch_unrecoverable),
    .epoch_output_committed(status.epoch_output_committed),
    .wdt_rung            (status.wdt_rung),
    .wdt_episode         (status.wdt_episode),
    .ring_head           (status.ring_head),
    .ring_drops          (status.ring_drops),
    .resync_req          (recover.resync_req),
    .step_missed         (recover.step_missed),
    .state_odd           (recover.state_odd),
    .retire_req          (recover.retire_req),
    .rollback_refused    (recover.rollback_refused),
    .rollback_req        (recover.rollback_req),
    .sram_rollback       (drain.sram_rollback),
    .members             (u_sequencer.control_q.members),
    .boot                (u_sequencer.control_q.boot),
    .timer_due           (u_sequencer.timer_due),
    .slot_error          (u_sequencer.engine_slot_error),
    .irq_commit          (seq_ctl.irq_commit),
    .irq_replay          (seq_ctl.irq_replay),
    .hold_commit         (hold_ctl.commit),
    .hold_drained        (hold_ctl.drained),
    .hold_discard        (hold_ctl.discard),
    .hold_early          (u_hold_buffer.u_control.early),
    .hold_beats          (u_hold_buffer.u_control.beats_used),
    .log_count           (undo_ctl.count),
    .log_high_water      (undo_ctl.high_water),
    .replay_start        (undo_ctl.replay_start),
    .replay_error        (undo_ctl.replay_error),
    .ar_queued           (route.ar_queued),
    .aw_queued           (route.aw_queued),
    .w_queued            (route.w_queued),
    .sram_w_queued       (route.sram_w_queued),
    .sram_base           (cfg.sram_base),
    .counters            (u_regfile.u_counters.counter_q),
    .beat_fired          ({inject.beat_fired[2], inject.beat_fired[1], inject.beat_fired[0]}),
    .beat_channel        (inject.beat_channel),
    .ring_read_busy      (ring_read.busy),
    .voter_valid         (voter_events.valid),
    .voter_rec           (voter_events.event_rec),
    .sram_valid          (sram_events.valid),
    .sram_rec            (sram_events.event_rec),
    .egress_valid        (egress_events.valid),
    .egress_rec          (egress_events.event_rec),
    .undo_valid          (undo_events.valid),
    .undo_rec            (undo_events.event_rec),
    .hold_valid          (hold_events.valid),
    .hold_rec            (hold_events.event_rec),
    .regfile_corrected   (u_regfile.own_corrected),
    .ranked_valid        (ranked_events.valid),
    .ranked_rec          (ranked_events.event_rec)
);
