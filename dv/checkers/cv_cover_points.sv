// Test plan cover points that can be read from the top-level ports, events and status.

// The coverage data file merges the points of a generate loop, so every case gets its own label.
`define CV_COVER(name, expr) \
  name : cover property (@(posedge clk) disable iff (!rst_ni) expr);

module cv_cover_points
  import cv_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_ni,
    // lane ports
    input logic       [         LANES-1:0]                  lane_awvalid,
    input logic       [         LANES-1:0]                  lane_awready,
    input logic       [         LANES-1:0]                  lane_awlock,
    input logic       [         LANES-1:0][  AXI_LEN_W-1:0] lane_awlen,
    input logic       [         LANES-1:0][ AXI_SIZE_W-1:0] lane_awsize,
    input logic       [         LANES-1:0][AXI_BURST_W-1:0] lane_awburst,
    input logic       [         LANES-1:0]                  lane_arvalid,
    input logic       [         LANES-1:0]                  lane_arready,
    input logic       [         LANES-1:0]                  lane_arlock,
    input logic       [         LANES-1:0][  AXI_LEN_W-1:0] lane_arlen,
    input logic       [         LANES-1:0][ AXI_SIZE_W-1:0] lane_arsize,
    input logic       [         LANES-1:0][AXI_BURST_W-1:0] lane_arburst,
    input logic       [         LANES-1:0]                  lane_rvalid,
    input logic       [         LANES-1:0]                  lane_rready,
    input logic       [         LANES-1:0]                  lane_bvalid,
    input logic       [         LANES-1:0]                  lane_bready,
    input logic       [         LANES-1:0]                  lane_state_req_valid,
    input logic       [         LANES-1:0]                  lane_state_rsp_valid,
    input logic       [         LANES-1:0][      IRQ_W-1:0] lane_irq,
    input logic       [         LANES-1:0]                  lane_halt,
    input logic       [         LANES-1:0]                  lane_reset,
    // egress port
    input logic                                             m_awvalid,
    input logic                                             m_awready,
    input logic       [   EGRESS_ID_W-1:0]                  m_awid,
    input logic       [     AXI_LEN_W-1:0]                  m_awlen,
    input logic                                             m_wvalid,
    input logic       [    AXI_STRB_W-1:0]                  m_wstrb,
    input logic                                             m_bvalid,
    input logic                                             m_bready,
    input logic       [   EGRESS_ID_W-1:0]                  m_bid,
    input logic                                             m_arvalid,
    input logic                                             m_arready,
    input logic                                             m_rready,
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
    // recovery control
    input logic       [         LANES-1:0]                  resync_req,
    input logic       [         LANES-1:0]                  step_missed,
    input logic       [         LANES-1:0]                  state_odd,
    input logic                                             hold_commit,
    input logic                                             hold_drained,
    input logic       [  UNDO_COUNT_W-1:0]                  log_count,
    input logic                                             log_high_water,
    input logic                                             replay_start,
    input logic                                             replay_busy,
    input logic                                             replay_error,
    input logic                                             handoff_valid,
    input logic                                             handoff_ready,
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
    input logic                                             regfile_corrected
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

  // STATE REQUESTS IN FLIGHT ON LANE 0
  logic [STATE_COUNT_W-1:0] state_open_q;

  always_ff @(posedge clk) begin
    if (!rst_ni || lane_reset[0]) begin
      state_open_q <= '0;
    end else begin
      state_open_q <= state_open_q + STATE_COUNT_W'(lane_state_req_valid[0]) -
          STATE_COUNT_W'(lane_state_rsp_valid[0]);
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
  cover property (@(posedge clk) disable iff (!rst_ni)
      state_open_q == STATE_COUNT_W'(STATE_IN_FLIGHT));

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

  // UNDO LOG
  cp_log_overflow :
  cover property (@(posedge clk) disable iff (!rst_ni)
      undo_valid && undo_rec.kind == EVT_LOG_OVERFLOW);

  cp_output_commit :
  cover property (@(posedge clk) disable iff (!rst_ni)
      undo_valid && undo_rec.kind == EVT_OUTPUT_COMMIT);

  cp_handoff_not_ready :
  cover property (@(posedge clk) disable iff (!rst_ni) handoff_valid && !handoff_ready);

  cp_handoff_in_replay :
  cover property (@(posedge clk) disable iff (!rst_ni) handoff_valid && replay_busy);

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
endmodule

`undef CV_COVER

bind cv_top cv_cover_points u_cover_points (
    .clk                 (clk),
    .rst_ni              (rst_ni),
    .lane_awvalid        (lane_awvalid_i),
    .lane_awready        (lane_awready_o),
    .lane_awlock         (lane_awlock_i),
    .lane_awlen          (lane_awlen_i),
    .lane_awsize         (lane_awsize_i),
    .lane_awburst        (lane_awburst_i),
    .lane_arvalid        (lane_arvalid_i),
    .lane_arready        (lane_arready_o),
    .lane_arlock         (lane_arlock_i),
    .lane_arlen          (lane_arlen_i),
    .lane_arsize         (lane_arsize_i),
    .lane_arburst        (lane_arburst_i),
    .lane_rvalid         (lane_rvalid_o),
    .lane_rready         (lane_rready_i),
    .lane_bvalid         (lane_bvalid_o),
    .lane_bready         (lane_bready_i),
    .lane_state_req_valid(lane_state_req_valid_o),
    .lane_state_rsp_valid(lane_state_rsp_valid_i),
    .lane_irq            (lane_irq_o),
    .lane_halt           (lane_halt_o),
    .lane_reset          (lane_reset_o),
    .m_awvalid           (m_awvalid_o),
    .m_awready           (m_awready_i),
    .m_awid              (m_awid_o),
    .m_awlen             (m_awlen_o),
    .m_wvalid            (m_wvalid_o),
    .m_wstrb             (m_wstrb_o),
    .m_bvalid            (m_bvalid_i),
    .m_bready            (m_bready_o),
    .m_bid               (m_bid_i),
    .m_arvalid           (m_arvalid_o),
    .m_arready           (m_arready_i),
    .m_rready            (m_rready_o),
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
    .resync_req          (recover.resync_req),
    .step_missed         (recover.step_missed),
    .state_odd           (recover.state_odd),
    .hold_commit         (hold_ctl.commit),
    .hold_drained        (hold_ctl.drained),
    .log_count           (undo_ctl.count),
    .log_high_water      (undo_ctl.high_water),
    .replay_start        (undo_ctl.replay_start),
    .replay_busy         (undo_ctl.replay_busy),
    .replay_error        (undo_ctl.replay_error),
    .handoff_valid       (undo_handoff.valid),
    .handoff_ready       (undo_handoff.ready),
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
    .regfile_corrected   (u_regfile.own_corrected)
);
