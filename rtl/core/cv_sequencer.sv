// Boot sequencer: lane reset, first restart, lane retirement and the full-reset request.
module cv_sequencer
  import cv_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_ni,
           cv_cfg_if.unit                 cfg,
           cv_lanetime_if.sequencer       lanetime,
           cv_seq_ctl_if.sequencer        seq_ctl,
           cv_lane_mon_if.monitor         lane_mon       [LANES],
           cv_sram_word_if.host           ckpt_word,
           cv_status_if.sequencer         status,
           cv_undo_ctl_if.sequencer       undo,
           cv_hold_ctl_if.sequencer       hold,
           cv_drain_if.sequencer          drain,
           cv_recover_if.sequencer        recover,
           cv_event_if.source             events,
    input  logic                          sram_ready_i,
    input  logic                          hold_i,
    output logic                    [1:0] sup_fault_o,
    output logic                          tmr_corrected_o
);

  // The drop of lane reset needs the outbound register and up to MAX_OFFSET cycles to reach a
  // lane, and the lane's halted flag as long again to come back. Halted is trusted only after
  // this many cycles, so a flag left over from before the reset is never taken.
  localparam int unsigned SETTLE_CYCLES = 2 * (MAX_OFFSET + 1);
  localparam int unsigned COUNT_W = $clog2(LANE_RESET_CYCLES + 1);
  localparam logic [LANES-1:0][OFFSET_W-1:0] OFFSET_RESET = {2'd2, 2'd1, 2'd0};
  localparam logic [OFFSET_W-1:0] SKEW_RESET = 2'd2;

  typedef enum logic [1:0] {
    SEQ_LANE_RESET,
    SEQ_SETTLE,
    SEQ_WAIT,
    SEQ_RUN
  } seq_state_e;

  typedef struct packed {
    logic [LANES-1:0][OFFSET_W-1:0] offset;
    logic [OFFSET_W-1:0]            skew;
  } lane_time_t;

  typedef struct packed {
    logic             restart;
    logic             running;
    logic             halt;
    logic [LANES-1:0] lane_reset;
    logic [LANES-1:0] vote_mask;
  } control_t;

  localparam control_t CONTROL_RESET = '{
      restart: 1'b0,
      running: 1'b0,
      halt: 1'b1,
      lane_reset: {LANES{1'b1}},
      vote_mask: {LANES{1'b1}}
  };

  seq_state_e state_q;
  seq_state_e state_d;
  logic [$bits(seq_state_e)-1:0] state_bits;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_d;
  lane_time_t lane_time_q;
  lane_time_t lane_time_d;
  control_t control_q;
  control_t control_d;
  logic healthy_rail_q;
  logic fault_rail_q;

  logic [LANES-1:0] halted;
  logic lanes_ready;
  logic start;
  logic [OFFSET_W-1:0] start_skew;

  logic state_corrected;
  logic count_corrected;
  logic lane_time_corrected;
  logic control_corrected;
  logic healthy_corrected;
  logic fault_corrected;

  // LANE STATUS
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign halted[lane] = lane_mon[lane].halted;
  end

  assign lanes_ready = ((halted & cfg.lane_enable) == cfg.lane_enable);
  assign start = (state_q == SEQ_WAIT) && sram_ready_i && lanes_ready;

  always_comb begin
    start_skew = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (cfg.lane_enable[lane] && (cfg.lane_offset[lane] > start_skew)) begin
        start_skew = cfg.lane_offset[lane];
      end
    end
  end

  // BOOT STATE
  always_comb begin
    state_d = state_q;
    count_d = count_q;
    unique case (state_q)
      SEQ_LANE_RESET: begin
        count_d = count_q + 1'b1;
        if (count_q == COUNT_W'(LANE_RESET_CYCLES - 1)) begin
          state_d = SEQ_SETTLE;
          count_d = '0;
        end
      end
      SEQ_SETTLE: begin
        count_d = count_q + 1'b1;
        if (count_q == COUNT_W'(SETTLE_CYCLES - 1)) begin
          state_d = SEQ_WAIT;
          count_d = '0;
        end
      end
      SEQ_WAIT: begin
        if (start) begin
          state_d = SEQ_RUN;
        end
      end
      default: begin
      end
    endcase
  end

  cv_tmr_reg #(
      .WIDTH      ($bits(seq_state_e)),
      .RESET_VALUE(SEQ_LANE_RESET)
  ) u_state (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (state_d),
      .q_o        (state_bits),
      .corrected_o(state_corrected)
  );

  assign state_q = seq_state_e'(state_bits);

  cv_tmr_reg #(
      .WIDTH(COUNT_W)
  ) u_count (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (count_d),
      .q_o        (count_q),
      .corrected_o(count_corrected)
  );

  // LANE TIME AND VOTE MASK
  // A cleared enable retires its lane at once. A set enable waits for the next restart.
  assign lane_time_d = '{offset: cfg.lane_offset, skew: start_skew};

  always_comb begin
    control_d = control_q;
    control_d.restart = start;
    if (state_d == SEQ_LANE_RESET) begin
      control_d.lane_reset = {LANES{1'b1}};
    end else if (state_q == SEQ_RUN) begin
      control_d.vote_mask  = control_q.vote_mask & cfg.lane_enable;
      control_d.lane_reset = ~control_d.vote_mask;
    end else begin
      control_d.lane_reset = ~cfg.lane_enable;
    end
    if (start) begin
      control_d.running = 1'b1;
      control_d.halt = 1'b0;
      control_d.vote_mask = cfg.lane_enable;
    end
  end

  cv_tmr_reg #(
      .WIDTH      ($bits(lane_time_t)),
      .RESET_VALUE({OFFSET_RESET, SKEW_RESET})
  ) u_lane_time (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (start),
      .d_i        (lane_time_d),
      .q_o        (lane_time_q),
      .corrected_o(lane_time_corrected)
  );

  cv_tmr_reg #(
      .WIDTH      ($bits(control_t)),
      .RESET_VALUE(CONTROL_RESET)
  ) u_control (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (control_d),
      .q_o        (control_q),
      .corrected_o(control_corrected)
  );

  assign lanetime.offset = lane_time_q.offset;
  assign lanetime.skew = lane_time_q.skew;
  assign lanetime.vote_mask = control_q.vote_mask;
  assign lanetime.running = control_q.running;
  assign lanetime.restart = control_q.restart;
  assign lanetime.grant_enable = control_q.running;
  assign lanetime.dmr = ($countones(control_q.vote_mask) == 2);

  // Placeholders until the recovery sequence is built.
  assign seq_ctl.state_req_lanes = control_q.vote_mask;
  assign seq_ctl.irq_commit = 1'b0;
  assign seq_ctl.irq_replay = 1'b0;
  assign undo.commit = 1'b0;
  assign undo.replay_start = 1'b0;
  assign hold.commit = 1'b0;
  assign hold.discard = 1'b0;
  assign recover.busy = !control_q.running;
  assign recover.rollback_done = 1'b0;
  assign recover.restart = control_q.restart;
  assign recover.step_missed = '0;
  assign recover.state_odd = '0;
  assign events.valid = '0;
  assign events.event_rec = '0;
  assign status.seq_phase = control_q.running ? PHASE_RUN : PHASE_BOOT;
  assign status.recovering = 1'b0;
  assign status.ckpt_slot = 1'b0;
  assign status.epoch_unrecoverable = undo.unrecoverable;
  assign status.epoch_output_committed = undo.output_committed;
  assign status.log_count = undo.count;
  assign status.last_recovery_cycles = '0;

  // LANE CONTROL
  assign seq_ctl.halt = control_q.halt;
  assign seq_ctl.lane_reset = control_q.lane_reset;

  // Checkpoint and resync are not built, so the state port and the slot port stay idle.
  assign seq_ctl.state_req_valid = 1'b0;
  assign seq_ctl.state_req_op = STATE_READ;
  assign seq_ctl.state_req_index = '0;
  assign seq_ctl.state_req_wdata = '0;

  assign ckpt_word.req_valid = 1'b0;
  assign ckpt_word.req_write = 1'b0;
  assign ckpt_word.req_addr = '0;
  assign ckpt_word.req_wdata = '0;

  // State responses and slot responses belong to the checkpoint, which is not built yet.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0] unused_state_rsp;
  logic unused_slot_rsp;
  for (genvar lane = 0; lane < LANES; lane++) begin : g_unused
    assign unused_state_rsp[lane] = lane_mon[lane].state_rsp_valid ^ (^lane_mon[lane].state_rsp_rdata);
  end
  assign unused_slot_rsp = ckpt_word.req_ready ^ ckpt_word.rsp_valid ^ (^ckpt_word.rsp_rdata) ^
      ckpt_word.rsp_error;
  /* verilator lint_on UNUSEDSIGNAL */

  // FULL-RESET REQUEST
  // The two rails come from separate triplicated flops, so a single fault cannot turn 01 into 10
  // or the reverse. Both 00 and 11 then point at the indication itself.
  cv_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_healthy_rail (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (healthy_rail_q && !hold_i),
      .q_o        (healthy_rail_q),
      .corrected_o(healthy_corrected)
  );

  cv_tmr_reg #(
      .WIDTH(1)
  ) u_fault_rail (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (fault_rail_q || hold_i),
      .q_o        (fault_rail_q),
      .corrected_o(fault_corrected)
  );

  assign sup_fault_o = {fault_rail_q, healthy_rail_q};
  assign status.full_reset_req = fault_rail_q;

  assign tmr_corrected_o = state_corrected || count_corrected || lane_time_corrected ||
      control_corrected || healthy_corrected || fault_corrected;

endmodule
