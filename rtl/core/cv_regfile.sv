// APB4 register file with triplicated configuration, counters and interrupt status.
module cv_regfile
  import cv_pkg::*;
#(
    parameter int unsigned FIX_UNITS = 8
) (
    input  logic                                   clk,
    input  logic                                   rst_por_ni,
    input  logic                                   rst_ni,
    input  logic                                   psel_i,
    input  logic                                   penable_i,
    input  logic                                   pwrite_i,
    input  logic                [  APB_ADDR_W-1:0] paddr_i,
    input  logic                [  APB_DATA_W-1:0] pwdata_i,
    input  logic                [APB_DATA_W/8-1:0] pstrb_i,
    input  logic                [             2:0] pprot_i,
    output logic                                   pready_o,
    output logic                [  APB_DATA_W-1:0] prdata_o,
    output logic                                   pslverr_o,
           cv_cfg_if.regfile                       cfg,
           cv_lanetime_if.unit                     lanetime,
           cv_status_if.regfile                    status,
           cv_event_if.sink                        voter_events,
           cv_event_if.sink                        sram_events,
           cv_event_if.sink                        egress_events,
           cv_event_if.sink                        merge_events,
           cv_event_if.sink                        replicator_events,
           cv_event_if.sink                        sequencer_events,
           cv_event_if.sink                        undo_events,
           cv_event_if.sink                        hold_events,
    input  logic                [   FIX_UNITS-1:0] tmr_corrected_i,
    output logic                                   irq_error_o
);

  // Counter order follows the register map.
  typedef enum int unsigned {
    CNT_ODD_LANE0,
    CNT_ODD_LANE1,
    CNT_ODD_LANE2,
    CNT_NO_MAJORITY,
    CNT_LANE_RSP,
    CNT_RSP_DROPPED,
    CNT_TMR_CORRECTED,
    CNT_SRAM_CE,
    CNT_SRAM_UE,
    CNT_PATROL_CE,
    CNT_PATROL_UE,
    CNT_MBU,
    CNT_CHECKPOINT,
    CNT_RESYNC,
    CNT_ROLLBACK,
    CNT_LANE_RESET,
    CNT_HELD_B_ERROR,
    COUNTERS
  } counter_e;

  localparam int unsigned LANE_ENABLE_W = LANES;
  localparam int unsigned LANE_OFFSET_W = LANES * OFFSET_W;
  localparam int unsigned SRAM_BASE_W = AXI_ADDR_W - SRAM_WINDOW_ALIGN_W;
  localparam int unsigned CAUSE_W = 2;

  localparam logic [LANE_ENABLE_W-1:0] LANE_ENABLE_RESET = '1;
  localparam logic [LANE_OFFSET_W-1:0] LANE_OFFSET_RESET = 6'h24;
  localparam logic [SRAM_BASE_W-1:0] SRAM_BASE_RESET = 28'h800;
  localparam logic [CAUSE_W-1:0] CAUSE_RESET = 2'b01;

  localparam int unsigned HIGH_WATER_W = UNDO_COUNT_W;
  localparam logic [HIGH_WATER_W-1:0] HIGH_WATER_MAX = HIGH_WATER_W'(UNDO_ENTRIES);
  localparam int unsigned SEQ_CMD_W = 2;
  localparam int unsigned PHASE_W = $bits(seq_phase_e);
  localparam int unsigned HELD_W = HOLD_WRITE_IDX_W + 1;

  localparam int unsigned VOTER_SLOTS = voter_events.SLOTS;
  localparam int unsigned SRAM_SLOTS = sram_events.SLOTS;
  localparam int unsigned EGRESS_SLOTS = egress_events.SLOTS;
  localparam int unsigned MERGE_SLOTS = merge_events.SLOTS;
  localparam int unsigned REPLICATOR_SLOTS = replicator_events.SLOTS;
  localparam int unsigned SEQUENCER_SLOTS = sequencer_events.SLOTS;
  localparam int unsigned UNDO_SLOTS = undo_events.SLOTS;
  localparam int unsigned HOLD_SLOTS = hold_events.SLOTS;
  localparam int unsigned VOTER_FIRST = 0;
  localparam int unsigned SRAM_FIRST = VOTER_FIRST + VOTER_SLOTS;
  localparam int unsigned EGRESS_FIRST = SRAM_FIRST + SRAM_SLOTS;
  localparam int unsigned MERGE_FIRST = EGRESS_FIRST + EGRESS_SLOTS;
  localparam int unsigned REPLICATOR_FIRST = MERGE_FIRST + MERGE_SLOTS;
  localparam int unsigned SEQUENCER_FIRST = REPLICATOR_FIRST + REPLICATOR_SLOTS;
  localparam int unsigned UNDO_FIRST = SEQUENCER_FIRST + SEQUENCER_SLOTS;
  localparam int unsigned HOLD_FIRST = UNDO_FIRST + UNDO_SLOTS;
  localparam int unsigned EVENT_SLOTS = HOLD_FIRST + HOLD_SLOTS;
  localparam int unsigned AMOUNT_W = $clog2(EVENT_SLOTS + 1);

  function automatic logic [APB_ADDR_W-1:0] counter_offset(int unsigned counter);
    if (counter < CNT_SRAM_CE) begin
      return REG_CNT_ODD_LANE0 + APB_ADDR_W'(4 * counter);
    end
    if (counter < CNT_CHECKPOINT) begin
      return REG_CNT_SRAM_CE + APB_ADDR_W'(4 * (counter - CNT_SRAM_CE));
    end
    return REG_CNT_CHECKPOINT + APB_ADDR_W'(4 * (counter - CNT_CHECKPOINT));
  endfunction

  function automatic logic counts_event(int unsigned counter, event_e kind,
                                        logic [LANE_W-1:0] lane);
    case (counter)
      CNT_ODD_LANE0, CNT_ODD_LANE1, CNT_ODD_LANE2:
      return (kind == EVT_ODD_LANE) && (lane == LANE_W'(counter - CNT_ODD_LANE0));
      CNT_NO_MAJORITY: return (kind == EVT_NO_MAJORITY) || (kind == EVT_DMR_MISMATCH);
      CNT_LANE_RSP: return kind == EVT_LANE_RSP_LOW;
      CNT_RSP_DROPPED: return (kind == EVT_RSP_DROPPED) || (kind == EVT_STRAY_RSP);
      CNT_SRAM_CE: return kind == EVT_SRAM_CE;
      CNT_SRAM_UE: return kind == EVT_SRAM_UE;
      CNT_PATROL_CE: return kind == EVT_PATROL_CE;
      CNT_PATROL_UE: return kind == EVT_PATROL_UE;
      CNT_MBU: return kind == EVT_MBU;
      CNT_CHECKPOINT: return kind == EVT_CHECKPOINT;
      CNT_RESYNC: return kind == EVT_RESYNC;
      CNT_ROLLBACK: return kind == EVT_ROLLBACK;
      CNT_LANE_RESET: return kind == EVT_LANE_RESET;
      CNT_HELD_B_ERROR: return kind == EVT_HELD_B_ERROR;
      default: return 1'b0;
    endcase
  endfunction

  // APB ACCESS
  logic access;
  logic write;
  logic [APB_ADDR_W-1:0] reg_addr;
  logic [APB_DATA_W-1:0] byte_mask;
  logic [APB_DATA_W-1:0] write_bits;
  logic mapped;
  logic ctrl_rejected;
  logic unused_apb;

  assign access = psel_i && penable_i && rst_ni;
  assign write = access && pwrite_i;
  assign reg_addr = {paddr_i[APB_ADDR_W-1:2], 2'b00};
  assign unused_apb = ^{pprot_i, paddr_i[1:0]};

  for (genvar byte_index = 0; byte_index < APB_DATA_W / 8; byte_index++) begin : g_byte_mask
    assign byte_mask[byte_index*8+:8] = {8{pstrb_i[byte_index]}};
  end

  assign write_bits = pwdata_i & byte_mask;

  always_comb begin
    case (reg_addr)
      REG_ID, REG_CTRL, REG_LANE_OFFSET, REG_SRAM_BASE, REG_SCRUB_INTERVAL, REG_STATUS,
          REG_RESET_CAUSE, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_CNT_ODD_LANE0, REG_CNT_ODD_LANE1,
          REG_CNT_ODD_LANE2, REG_CNT_NO_MAJORITY, REG_CNT_LANE_RSP, REG_CNT_RSP_DROPPED,
          REG_CNT_TMR_CORRECTED, REG_CNT_SRAM_CE, REG_CNT_SRAM_UE, REG_CNT_PATROL_CE,
          REG_CNT_PATROL_UE, REG_CNT_MBU, REG_LAST_EVENT_ADDR_LO, REG_LAST_EVENT_ADDR_HI,
          REG_LAST_EVENT_INFO, REG_CKPT_INTERVAL, REG_LOG_HIGH_WATER, REG_SEQ_CMD, REG_SEQ_STATUS,
          REG_CNT_CHECKPOINT, REG_CNT_RESYNC, REG_CNT_ROLLBACK, REG_CNT_LANE_RESET,
          REG_CNT_HELD_B_ERROR, REG_LAST_RECOVERY:
      mapped = 1'b1;
      default: mapped = 1'b0;
    endcase
  end

  // EVENT SLOTS IN PRIORITY ORDER
  logic   [EVENT_SLOTS-1:0] event_valid;
  event_t [EVENT_SLOTS-1:0] event_list;

  assign event_valid[VOTER_FIRST+:VOTER_SLOTS] = voter_events.valid;
  assign event_valid[SRAM_FIRST+:SRAM_SLOTS] = sram_events.valid;
  assign event_valid[EGRESS_FIRST+:EGRESS_SLOTS] = egress_events.valid;
  assign event_valid[MERGE_FIRST+:MERGE_SLOTS] = merge_events.valid;
  assign event_valid[REPLICATOR_FIRST+:REPLICATOR_SLOTS] = replicator_events.valid;
  assign event_valid[SEQUENCER_FIRST+:SEQUENCER_SLOTS] = sequencer_events.valid;
  assign event_valid[UNDO_FIRST+:UNDO_SLOTS] = undo_events.valid;
  assign event_valid[HOLD_FIRST+:HOLD_SLOTS] = hold_events.valid;

  assign event_list[VOTER_FIRST+:VOTER_SLOTS] = voter_events.event_rec;
  assign event_list[SRAM_FIRST+:SRAM_SLOTS] = sram_events.event_rec;
  assign event_list[EGRESS_FIRST+:EGRESS_SLOTS] = egress_events.event_rec;
  assign event_list[MERGE_FIRST+:MERGE_SLOTS] = merge_events.event_rec;
  assign event_list[REPLICATOR_FIRST+:REPLICATOR_SLOTS] = replicator_events.event_rec;
  assign event_list[SEQUENCER_FIRST+:SEQUENCER_SLOTS] = sequencer_events.event_rec;
  assign event_list[UNDO_FIRST+:UNDO_SLOTS] = undo_events.event_rec;
  assign event_list[HOLD_FIRST+:HOLD_SLOTS] = hold_events.event_rec;

  // CONFIGURATION
  logic [LANE_ENABLE_W-1:0] lane_enable_q;
  logic [LANE_ENABLE_W-1:0] lane_enable_new;
  logic [LANE_OFFSET_W-1:0] lane_offset_q;
  logic [SRAM_BASE_W-1:0] sram_base_q;
  logic [SCRUB_INTERVAL_W-1:0] scrub_interval_q;
  logic [SCRUB_INTERVAL_W-1:0] scrub_interval_new;
  logic [IRQ_BITS-1:0] irq_enable_q;
  logic [LANE_OFFSET_W-1:0] lane_offset_new;
  logic [SRAM_BASE_W-1:0] sram_base_new;
  logic [SCRUB_INTERVAL_W-1:0] scrub_interval_merged;
  logic [IRQ_BITS-1:0] irq_enable_new;
  logic [CKPT_INTERVAL_W-1:0] ckpt_interval_q;
  logic [CKPT_INTERVAL_W-1:0] ckpt_interval_new;
  logic [HIGH_WATER_W-1:0] high_water_q;
  logic [HIGH_WATER_W-1:0] high_water_merged;
  logic [HIGH_WATER_W-1:0] high_water_new;
  logic ctrl_write;
  logic offset_write;
  logic base_write;
  logic scrub_write;
  logic irq_enable_write;
  logic ckpt_interval_write;
  logic high_water_write;
  logic ctrl_corrected;
  logic offset_corrected;
  logic base_corrected;
  logic scrub_corrected;
  logic irq_enable_corrected;
  logic ckpt_interval_corrected;
  logic high_water_corrected;

  // BYTE MERGE
  assign lane_enable_new = (lane_enable_q & ~byte_mask[CTRL_LANE_ENABLE_LSB+:LANE_ENABLE_W]) |
      write_bits[CTRL_LANE_ENABLE_LSB+:LANE_ENABLE_W];
  assign lane_offset_new = (lane_offset_q & ~byte_mask[LANE_OFFSET_W-1:0]) |
      write_bits[LANE_OFFSET_W-1:0];
  assign sram_base_new = (sram_base_q & ~byte_mask[SRAM_BASE_W-1:0]) | write_bits[SRAM_BASE_W-1:0];
  assign scrub_interval_merged = (scrub_interval_q & ~byte_mask[SCRUB_INTERVAL_W-1:0]) |
      write_bits[SCRUB_INTERVAL_W-1:0];
  assign irq_enable_new = (irq_enable_q & ~byte_mask[IRQ_BITS-1:0]) | write_bits[IRQ_BITS-1:0];
  assign ckpt_interval_new = (ckpt_interval_q & ~byte_mask[CKPT_INTERVAL_W-1:0]) |
      write_bits[CKPT_INTERVAL_W-1:0];
  assign high_water_merged = (high_water_q & ~byte_mask[HIGH_WATER_W-1:0]) |
      write_bits[HIGH_WATER_W-1:0];

  assign ctrl_rejected = (reg_addr == REG_CTRL) && ($countones(lane_enable_new) < 2);
  assign ctrl_write = write && (reg_addr == REG_CTRL) && !ctrl_rejected;
  assign offset_write = write && (reg_addr == REG_LANE_OFFSET);
  assign base_write = write && (reg_addr == REG_SRAM_BASE);
  assign scrub_write = write && (reg_addr == REG_SCRUB_INTERVAL);
  assign irq_enable_write = write && (reg_addr == REG_IRQ_ENABLE);
  assign ckpt_interval_write = write && (reg_addr == REG_CKPT_INTERVAL);
  assign high_water_write = write && (reg_addr == REG_LOG_HIGH_WATER);

  // Short intervals are stored as the floor, so the register reads back what the scrubber uses.
  assign scrub_interval_new = (scrub_interval_merged < SCRUB_INTERVAL_W'(SCRUB_INTERVAL_MIN)) ?
      SCRUB_INTERVAL_W'(SCRUB_INTERVAL_MIN) : scrub_interval_merged;
  assign high_water_new = (high_water_merged > HIGH_WATER_MAX) ? HIGH_WATER_MAX : high_water_merged;

  cv_tmr_reg #(
      .WIDTH      (LANE_ENABLE_W),
      .RESET_VALUE(LANE_ENABLE_RESET)
  ) u_lane_enable (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (ctrl_write),
      .d_i        (lane_enable_new),
      .q_o        (lane_enable_q),
      .corrected_o(ctrl_corrected)
  );

  cv_tmr_reg #(
      .WIDTH      (LANE_OFFSET_W),
      .RESET_VALUE(LANE_OFFSET_RESET)
  ) u_lane_offset (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (offset_write),
      .d_i        (lane_offset_new),
      .q_o        (lane_offset_q),
      .corrected_o(offset_corrected)
  );

  cv_tmr_reg #(
      .WIDTH      (SRAM_BASE_W),
      .RESET_VALUE(SRAM_BASE_RESET)
  ) u_sram_base (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (base_write),
      .d_i        (sram_base_new),
      .q_o        (sram_base_q),
      .corrected_o(base_corrected)
  );

  cv_tmr_reg #(
      .WIDTH      (SCRUB_INTERVAL_W),
      .RESET_VALUE(SCRUB_INTERVAL_W'(SCRUB_INTERVAL_RESET))
  ) u_scrub_interval (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (scrub_write),
      .d_i        (scrub_interval_new),
      .q_o        (scrub_interval_q),
      .corrected_o(scrub_corrected)
  );

  cv_tmr_reg #(
      .WIDTH(IRQ_BITS)
  ) u_irq_enable (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (irq_enable_write),
      .d_i        (irq_enable_new),
      .q_o        (irq_enable_q),
      .corrected_o(irq_enable_corrected)
  );

  cv_tmr_reg #(
      .WIDTH      (CKPT_INTERVAL_W),
      .RESET_VALUE(CKPT_INTERVAL_RESET)
  ) u_ckpt_interval (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (ckpt_interval_write),
      .d_i        (ckpt_interval_new),
      .q_o        (ckpt_interval_q),
      .corrected_o(ckpt_interval_corrected)
  );

  cv_tmr_reg #(
      .WIDTH      (HIGH_WATER_W),
      .RESET_VALUE(HIGH_WATER_W'(LOG_HIGH_WATER_RESET))
  ) u_high_water (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (high_water_write),
      .d_i        (high_water_new),
      .q_o        (high_water_q),
      .corrected_o(high_water_corrected)
  );

  assign cfg.lane_enable = lane_enable_q;
  assign cfg.lane_offset = lane_offset_q;
  assign cfg.sram_base = sram_base_q;
  assign cfg.scrub_interval = scrub_interval_q;
  assign cfg.ckpt_interval = ckpt_interval_q;
  assign cfg.log_high_water = high_water_q;

  // SEQUENCER COMMANDS
  // A write is one access cycle long, so the registered requests are one-cycle pulses.
  logic [SEQ_CMD_W-1:0] seq_cmd_q;
  logic [SEQ_CMD_W-1:0] seq_cmd_d;
  logic seq_cmd_corrected;

  assign seq_cmd_d = (write && (reg_addr == REG_SEQ_CMD)) ? write_bits[SEQ_CMD_W-1:0] : '0;

  cv_tmr_reg #(
      .WIDTH(SEQ_CMD_W)
  ) u_seq_cmd (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (seq_cmd_d),
      .q_o        (seq_cmd_q),
      .corrected_o(seq_cmd_corrected)
  );

  assign cfg.sw_checkpoint = seq_cmd_q[SEQ_CMD_CHECKPOINT_BIT];
  assign cfg.sw_rollback   = seq_cmd_q[SEQ_CMD_ROLLBACK_BIT];

  // RESET CAUSE
  logic [CAUSE_W-1:0] cause_q;
  logic [CAUSE_W-1:0] cause_d;
  logic [CAUSE_W-1:0] cause_clear;
  logic [CAUSE_W-1:0] cause_set;
  logic cause_corrected;

  assign cause_clear = (write && (reg_addr == REG_RESET_CAUSE)) ? write_bits[CAUSE_W-1:0] : '0;

  always_comb begin
    cause_set = '0;
    cause_set[CAUSE_SUPERVISOR_BIT] = status.supervisor_reset;
  end

  assign cause_d = (cause_q & ~cause_clear) | cause_set;

  // Only the power-on reset clears the cause, so a supervisor reset stays visible.
  cv_tmr_reg #(
      .WIDTH      (CAUSE_W),
      .RESET_VALUE(CAUSE_RESET)
  ) u_reset_cause (
      .clk        (clk),
      .rst_ni     (rst_por_ni),
      .en_i       (1'b1),
      .d_i        (cause_d),
      .q_o        (cause_q),
      .corrected_o(cause_corrected)
  );

  // INTERRUPT STATUS
  logic [IRQ_BITS-1:0] irq_status_q;
  logic [IRQ_BITS-1:0] irq_status_d;
  logic [IRQ_BITS-1:0] irq_set;
  logic [IRQ_BITS-1:0] irq_clear;
  logic full_reset_prev_q;
  logic any_corrected;
  logic own_corrected;
  logic irq_status_corrected;
  logic full_reset_prev_corrected;
  logic unit_corrected_q;
  logic unit_corrected_corrected;

  // The corrected flags of the other units come from deep decode logic, such as the checked
  // SRAM queue heads, so they are registered here before they reach the counter adder.
  cv_tmr_reg #(
      .WIDTH(1)
  ) u_unit_corrected (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (|tmr_corrected_i),
      .q_o        (unit_corrected_q),
      .corrected_o(unit_corrected_corrected)
  );

  assign any_corrected = unit_corrected_q || own_corrected;

  always_comb begin
    irq_set = '0;
    for (int slot = 0; slot < EVENT_SLOTS; slot++) begin
      if (event_valid[slot]) begin
        case (event_list[slot].kind)
          EVT_ODD_LANE: irq_set[IRQ_ODD_LANE] = 1'b1;
          EVT_NO_MAJORITY, EVT_DMR_MISMATCH: irq_set[IRQ_NO_MAJORITY] = 1'b1;
          EVT_SRAM_CE, EVT_PATROL_CE: irq_set[IRQ_SRAM_CE] = 1'b1;
          EVT_SRAM_UE, EVT_PATROL_UE: irq_set[IRQ_SRAM_UE] = 1'b1;
          EVT_MBU: irq_set[IRQ_MBU] = 1'b1;
          EVT_LANE_RSP_LOW: irq_set[IRQ_LANE_RSP] = 1'b1;
          EVT_RSP_DROPPED, EVT_STRAY_RSP: irq_set[IRQ_RSP_DROPPED] = 1'b1;
          EVT_RESYNC, EVT_ROLLBACK, EVT_LANE_RESET, EVT_REPLAY_ERROR: irq_set[IRQ_RECOVERY] = 1'b1;
          EVT_LOG_OVERFLOW, EVT_HELD_B_ERROR: irq_set[IRQ_LOG] = 1'b1;
          default: ;
        endcase
      end
    end
    irq_set[IRQ_FULL_RESET] = status.full_reset_req && !full_reset_prev_q;
    irq_set[IRQ_TMR] = any_corrected;
  end

  assign irq_clear = (write && (reg_addr == REG_IRQ_STATUS)) ? write_bits[IRQ_BITS-1:0] : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set;

  cv_tmr_reg #(
      .WIDTH(IRQ_BITS)
  ) u_irq_status (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (irq_status_d),
      .q_o        (irq_status_q),
      .corrected_o(irq_status_corrected)
  );

  cv_tmr_reg #(
      .WIDTH(1)
  ) u_full_reset_prev (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (status.full_reset_req),
      .q_o        (full_reset_prev_q),
      .corrected_o(full_reset_prev_corrected)
  );

  assign irq_error_o = |(irq_status_q & irq_enable_q);

  // EVENT COUNTERS
  logic [COUNTERS-1:0][COUNTER_W-1:0] counter_q;
  logic [COUNTERS-1:0] counter_corrected;

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
    logic [ AMOUNT_W-1:0] amount;
    logic [COUNTER_W-1:0] base;
    logic [  COUNTER_W:0] sum;

    always_comb begin
      amount = '0;
      if (counter == CNT_TMR_CORRECTED) begin
        amount = AMOUNT_W'(any_corrected);
      end else begin
        for (int slot = 0; slot < EVENT_SLOTS; slot++) begin
          amount += AMOUNT_W'(event_valid[slot] &&
                              counts_event(counter, event_list[slot].kind, event_list[slot].lane));
        end
      end
    end

    // A write clears the counter before the events of the same cycle are added.
    assign base = (write && (reg_addr == counter_offset(counter))) ? '0 : counter_q[counter];
    assign sum  = {1'b0, base} + (COUNTER_W + 1)'(amount);

    cv_tmr_reg #(
        .WIDTH(COUNTER_W)
    ) u_count (
        .clk        (clk),
        .rst_ni     (rst_ni),
        .en_i       (1'b1),
        .d_i        (sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0]),
        .q_o        (counter_q[counter]),
        .corrected_o(counter_corrected[counter])
    );
  end

  // LAST EVENT
  event_t last_event_q;
  event_t last_event_d;
  logic   last_event_corrected;

  always_comb begin
    last_event_d = last_event_q;
    for (int slot = EVENT_SLOTS - 1; slot >= 0; slot--) begin
      if (event_valid[slot]) begin
        last_event_d = event_list[slot];
      end
    end
  end

  cv_tmr_reg #(
      .WIDTH($bits(event_t))
  ) u_last_event (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (last_event_d),
      .q_o        (last_event_q),
      .corrected_o(last_event_corrected)
  );

  assign own_corrected = ctrl_corrected || offset_corrected || base_corrected ||
      scrub_corrected || irq_enable_corrected || ckpt_interval_corrected ||
      high_water_corrected || seq_cmd_corrected || cause_corrected || irq_status_corrected ||
      full_reset_prev_corrected || (|counter_corrected) || last_event_corrected ||
      unit_corrected_corrected;

  // READ DATA
  logic [APB_DATA_W-1:0] status_word;
  logic [APB_DATA_W-1:0] seq_status_word;
  logic [APB_DATA_W-1:0] info_word;
  logic [APB_DATA_W-1:0] read_word;

  always_comb begin
    status_word = '0;
    status_word[STATUS_ACTIVE_LSB+:LANES] = lanetime.vote_mask;
    status_word[STATUS_SKEW_LSB+:OFFSET_W] = lanetime.skew;
    status_word[STATUS_HOLD_BIT] = status.hold;
    status_word[STATUS_RUNNING_BIT] = lanetime.running;
    status_word[STATUS_SRAM_READY_BIT] = status.sram_ready;
    status_word[STATUS_FULL_RESET_BIT] = status.full_reset_req;
    status_word[STATUS_DMR_BIT] = lanetime.dmr;
  end

  always_comb begin
    seq_status_word = '0;
    seq_status_word[SEQ_STATUS_SLOT_BIT] = status.ckpt_slot;
    seq_status_word[SEQ_STATUS_UNRECOVERABLE_BIT] = status.epoch_unrecoverable;
    seq_status_word[SEQ_STATUS_OUTPUT_COMMITTED_BIT] = status.epoch_output_committed;
    seq_status_word[SEQ_STATUS_BUSY_BIT] = status.recovering;
    seq_status_word[SEQ_STATUS_PHASE_LSB+:PHASE_W] = status.seq_phase;
    seq_status_word[SEQ_STATUS_LOG_COUNT_LSB+:UNDO_COUNT_W] = status.log_count;
    seq_status_word[SEQ_STATUS_HELD_LSB+:HELD_W] = status.held_writes;
  end

  always_comb begin
    info_word = '0;
    info_word[4:0] = last_event_q.kind;
    info_word[9:8] = last_event_q.lane;
    info_word[24:16] = last_event_q.syndrome;
  end

  always_comb begin
    read_word = '0;
    for (int counter = 0; counter < COUNTERS; counter++) begin
      if (reg_addr == counter_offset(counter)) begin
        read_word = counter_q[counter];
      end
    end
    case (reg_addr)
      REG_ID: read_word = ID_VALUE;
      REG_CTRL: read_word = APB_DATA_W'(lane_enable_q);
      REG_LANE_OFFSET: read_word = APB_DATA_W'(lane_offset_q);
      REG_SRAM_BASE: read_word = APB_DATA_W'(sram_base_q);
      REG_SCRUB_INTERVAL: read_word = APB_DATA_W'(scrub_interval_q);
      REG_STATUS: read_word = status_word;
      REG_RESET_CAUSE: read_word = APB_DATA_W'(cause_q);
      REG_IRQ_STATUS: read_word = APB_DATA_W'(irq_status_q);
      REG_IRQ_ENABLE: read_word = APB_DATA_W'(irq_enable_q);
      REG_LAST_EVENT_ADDR_LO: read_word = last_event_q.addr[APB_DATA_W-1:0];
      REG_LAST_EVENT_ADDR_HI: read_word = APB_DATA_W'(last_event_q.addr[AXI_ADDR_W-1:APB_DATA_W]);
      REG_LAST_EVENT_INFO: read_word = info_word;
      REG_CKPT_INTERVAL: read_word = APB_DATA_W'(ckpt_interval_q);
      REG_LOG_HIGH_WATER: read_word = APB_DATA_W'(high_water_q);
      REG_SEQ_STATUS: read_word = seq_status_word;
      REG_LAST_RECOVERY: read_word = APB_DATA_W'(status.last_recovery_cycles);
      default: ;
    endcase
  end

  // APB RESPONSE
  assign pready_o  = access;
  assign prdata_o  = (access && !pwrite_i) ? read_word : '0;
  assign pslverr_o = access && (!mapped || (pwrite_i && ctrl_rejected));

endmodule
