// APB4 register file with triplicated configuration, counters and interrupt status.
module cv_regfile
  import cv_pkg::*;
#(
    parameter int unsigned FIX_UNITS  = 8,
    parameter int unsigned SRAM_BYTES = SRAM_BYTES_FULL
) (
    input  logic                                      clk,
    input  logic                                      rst_por_ni,
    input  logic                                      rst_ni,
    input  logic                                      rst_gate_ni,
    input  logic                                      psel_i,
    input  logic                                      penable_i,
    input  logic                                      pwrite_i,
    input  logic                   [  APB_ADDR_W-1:0] paddr_i,
    input  logic                   [  APB_DATA_W-1:0] pwdata_i,
    input  logic                   [APB_DATA_W/8-1:0] pstrb_i,
    input  logic                   [             2:0] pprot_i,
    output logic                                      pready_o,
    output logic                   [  APB_DATA_W-1:0] prdata_o,
    output logic                                      pslverr_o,
           cv_cfg_if.regfile                          cfg,
           cv_lanetime_if.unit                        lanetime,
           cv_status_if.regfile                       status,
           cv_event_if.sink                           ranked_events,
           cv_event_if.source                         events,
           cv_inject_if.regfile                       inject,
           cv_ring_read_if.regfile                    ring_read,
    input  logic                   [   FIX_UNITS-1:0] tmr_corrected_i,
    output logic                                      irq_error_o
);

  localparam int unsigned COPIES = 3;
  localparam int unsigned COPY_W = $clog2(COPIES);
  localparam int unsigned FLIP_BIT_W = $clog2(APB_DATA_W);
  localparam int unsigned LANE_ENABLE_W = LANES;
  localparam int unsigned LANE_OFFSET_W = LANES * OFFSET_W;
  localparam int unsigned SRAM_BASE_W = AXI_ADDR_W - SRAM_WINDOW_ALIGN_W;
  localparam int unsigned CAUSE_W = 2;

  localparam logic [LANE_ENABLE_W-1:0] LANE_ENABLE_RESET = '1;
  localparam logic [LANE_OFFSET_W-1:0] LANE_OFFSET_RESET = 6'h24;
  localparam logic [SRAM_BASE_W-1:0] SRAM_BASE_RESET = 28'h800;
  localparam logic [CAUSE_W-1:0] CAUSE_RESET = 2'b01;
  localparam logic [APB_DATA_W-1:0] RING_BASE = APB_DATA_W'(SRAM_BYTES - EVENT_RING_BYTES);

  localparam int unsigned HIGH_WATER_W = UNDO_COUNT_W;
  localparam logic [HIGH_WATER_W-1:0] HIGH_WATER_MAX = HIGH_WATER_W'(UNDO_ENTRIES);
  localparam int unsigned SEQ_CMD_W = 2;
  localparam int unsigned PHASE_W = $bits(seq_phase_e);
  localparam int unsigned HELD_W = HOLD_WRITE_IDX_W + 1;

  // WDT_STATUS fields
  localparam int unsigned WDT_STATUS_EPISODE_LSB = 8;

  // APB ACCESS
  logic access;
  logic read;
  logic write;
  logic [APB_ADDR_W-1:0] reg_addr;
  logic [APB_DATA_W-1:0] byte_mask;
  logic [APB_DATA_W-1:0] write_bits;
  logic mapped;
  logic read_only;
  logic refused;
  logic ctrl_rejected;
  logic unused_apb;

  assign access = psel_i && penable_i && rst_gate_ni;
  assign read = access && !pwrite_i;
  assign reg_addr = {paddr_i[APB_ADDR_W-1:2], 2'b00};
  assign unused_apb = ^{pprot_i, paddr_i[1:0]};

  for (genvar byte_index = 0; byte_index < APB_DATA_W / 8; byte_index++) begin : g_byte_mask
    assign byte_mask[byte_index*8+:8] = {8{pstrb_i[byte_index]}};
  end

  assign write_bits = pwdata_i & byte_mask;

  always_comb begin
    mapped = 1'b1;
    read_only = 1'b0;
    case (reg_addr)
      REG_CTRL, REG_LANE_OFFSET, REG_SRAM_BASE, REG_SCRUB_INTERVAL, REG_RESET_CAUSE, REG_IRQ_STATUS,
          REG_IRQ_ENABLE, REG_CNT_ODD_LANE0, REG_CNT_ODD_LANE1, REG_CNT_ODD_LANE2,
          REG_CNT_NO_MAJORITY, REG_CNT_LANE_RSP, REG_CNT_RSP_DROPPED, REG_CNT_TMR_CORRECTED,
          REG_CNT_SRAM_CE, REG_CNT_SRAM_UE, REG_CNT_PATROL_CE, REG_CNT_PATROL_UE, REG_CNT_MBU,
          REG_CKPT_INTERVAL, REG_LOG_HIGH_WATER, REG_SEQ_CMD, REG_CNT_CHECKPOINT, REG_CNT_RESYNC,
          REG_CNT_ROLLBACK, REG_CNT_LANE_RESET, REG_CNT_HELD_B_ERROR, REG_WDT_TIMEOUT,
          REG_RECOVERY_WINDOW, REG_LANE_RESET_LEN, REG_CNT_STRIKE_LANE0, REG_CNT_STRIKE_LANE1,
          REG_CNT_STRIKE_LANE2, REG_CNT_WDT_TIMEOUT, REG_CNT_RETIRED, REG_RING_READ,
          REG_INJECT_KEY, REG_INJECT_CTRL, REG_INJECT_MASK, REG_INJECT_ADDR, REG_INJECT_BITS,
          REG_CNT_INJECTION:
      ;
      REG_ID, REG_STATUS, REG_LAST_EVENT_ADDR_LO, REG_LAST_EVENT_ADDR_HI, REG_LAST_EVENT_INFO,
          REG_SEQ_STATUS, REG_LAST_RECOVERY, REG_WDT_STATUS, REG_RING_BASE, REG_RING_HEAD,
          REG_RING_WRAPS, REG_RING_DROPS, REG_TIME_LO, REG_TIME_HI, REG_RING_READ_STATUS,
          REG_RING_DATA0, REG_RING_DATA1, REG_RING_DATA2, REG_RING_DATA3:
      read_only = 1'b1;
      default: mapped = 1'b0;
    endcase
  end

  // Every register decodes its own offset, so read-only and unmapped offsets reach none of them
  // and the map decode stays off the counter clear path.
  assign write = access && pwrite_i;

  // INJECTION REGISTERS
  logic tmr_flip;
  logic [APB_ADDR_W-1:0] tmr_offset;
  logic [COPY_W-1:0] tmr_copy;
  logic [FLIP_BIT_W-1:0] tmr_bit;
  logic inject_event_valid;
  event_t inject_event;
  logic [APB_DATA_W-1:0] inject_word;
  logic inject_refused;
  logic inject_corrected;

  cv_reg_inject #(
      .SRAM_BYTES(SRAM_BYTES)
  ) u_inject (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .write_i      (write),
      .reg_addr_i   (reg_addr),
      .byte_mask_i  (byte_mask),
      .write_bits_i (write_bits),
      .inject       (inject),
      .tmr_flip_o   (tmr_flip),
      .tmr_offset_o (tmr_offset),
      .tmr_copy_o   (tmr_copy),
      .tmr_bit_o    (tmr_bit),
      .event_valid_o(inject_event_valid),
      .event_o      (inject_event),
      .read_word_o  (inject_word),
      .refused_o    (inject_refused),
      .corrected_o  (inject_corrected)
  );

  // COPY FLIPS
  // One bit of one copy, applied to the configuration register that INJECT_ADDR names.
  typedef enum int unsigned {
    CFG_CTRL,
    CFG_LANE_OFFSET,
    CFG_SRAM_BASE,
    CFG_SCRUB_INTERVAL,
    CFG_IRQ_ENABLE,
    CFG_CKPT_INTERVAL,
    CFG_HIGH_WATER,
    CFG_WDT_TIMEOUT,
    CFG_RECOVERY_WINDOW,
    CFG_LANE_RESET_LEN,
    CFG_REGS
  } config_e;

  function automatic logic [APB_ADDR_W-1:0] config_offset(int unsigned index);
    case (index)
      CFG_CTRL: return REG_CTRL;
      CFG_LANE_OFFSET: return REG_LANE_OFFSET;
      CFG_SRAM_BASE: return REG_SRAM_BASE;
      CFG_SCRUB_INTERVAL: return REG_SCRUB_INTERVAL;
      CFG_IRQ_ENABLE: return REG_IRQ_ENABLE;
      CFG_CKPT_INTERVAL: return REG_CKPT_INTERVAL;
      CFG_HIGH_WATER: return REG_LOG_HIGH_WATER;
      CFG_WDT_TIMEOUT: return REG_WDT_TIMEOUT;
      CFG_RECOVERY_WINDOW: return REG_RECOVERY_WINDOW;
      default: return REG_LANE_RESET_LEN;
    endcase
  endfunction

  logic [CFG_REGS-1:0][COPIES-1:0][APB_DATA_W-1:0] config_flip;
  logic [COPIES-1:0][LANE_ENABLE_W-1:0] lane_enable_flip;
  logic [COPIES-1:0][LANE_OFFSET_W-1:0] lane_offset_flip;
  logic [COPIES-1:0][SRAM_BASE_W-1:0] sram_base_flip;
  logic [COPIES-1:0][SCRUB_INTERVAL_W-1:0] scrub_interval_flip;
  logic [COPIES-1:0][IRQ_BITS-1:0] irq_enable_flip;
  logic [COPIES-1:0][CKPT_INTERVAL_W-1:0] ckpt_interval_flip;
  logic [COPIES-1:0][HIGH_WATER_W-1:0] high_water_flip;
  logic [COPIES-1:0][WDT_TIMEOUT_W-1:0] wdt_timeout_flip;
  logic [COPIES-1:0][RECOVERY_WINDOW_W-1:0] recovery_window_flip;
  logic [COPIES-1:0][LANE_RESET_LEN_W-1:0] lane_reset_len_flip;

  always_comb begin
    for (int index = 0; index < CFG_REGS; index++) begin
      for (int copy = 0; copy < COPIES; copy++) begin
        config_flip[index][copy] = '0;
        if (tmr_flip && (tmr_offset == config_offset(index)) && (tmr_copy == COPY_W'(copy))) begin
          config_flip[index][copy] = APB_DATA_W'(1) << tmr_bit;
        end
      end
    end
  end

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_flip
    assign lane_enable_flip[copy] = config_flip[CFG_CTRL][copy][LANE_ENABLE_W-1:0];
    assign lane_offset_flip[copy] = config_flip[CFG_LANE_OFFSET][copy][LANE_OFFSET_W-1:0];
    assign sram_base_flip[copy] = config_flip[CFG_SRAM_BASE][copy][SRAM_BASE_W-1:0];
    assign scrub_interval_flip[copy] = config_flip[CFG_SCRUB_INTERVAL][copy][SCRUB_INTERVAL_W-1:0];
    assign irq_enable_flip[copy] = config_flip[CFG_IRQ_ENABLE][copy][IRQ_BITS-1:0];
    assign ckpt_interval_flip[copy] = config_flip[CFG_CKPT_INTERVAL][copy][CKPT_INTERVAL_W-1:0];
    assign high_water_flip[copy] = config_flip[CFG_HIGH_WATER][copy][HIGH_WATER_W-1:0];
    assign wdt_timeout_flip[copy] = config_flip[CFG_WDT_TIMEOUT][copy][WDT_TIMEOUT_W-1:0];
    assign recovery_window_flip[copy] =
        config_flip[CFG_RECOVERY_WINDOW][copy][RECOVERY_WINDOW_W-1:0];
    assign lane_reset_len_flip[copy] = config_flip[CFG_LANE_RESET_LEN][copy][LANE_RESET_LEN_W-1:0];
  end

  // EVENT-RING READS AND TIMESTAMP
  logic [APB_DATA_W-1:0] ring_word;
  logic ring_refused;
  logic ring_corrected;

  cv_reg_ring u_ring (
      .clk         (clk),
      .rst_por_ni  (rst_por_ni),
      .rst_ni      (rst_ni),
      .read_i      (read),
      .write_i     (write),
      .reg_addr_i  (reg_addr),
      .byte_mask_i (byte_mask[RING_IDX_W-1:0]),
      .write_bits_i(write_bits[RING_IDX_W-1:0]),
      .timestamp_i (status.timestamp),
      .ring_read   (ring_read),
      .read_word_o (ring_word),
      .refused_o   (ring_refused),
      .corrected_o (ring_corrected)
  );

  // CONFIGURATION
  logic [LANE_ENABLE_W-1:0] lane_enable_q;
  logic [LANE_ENABLE_W-1:0] lane_enable_new;
  logic [LANE_OFFSET_W-1:0] lane_offset_q;
  logic [LANE_OFFSET_W-1:0] lane_offset_new;
  logic [SRAM_BASE_W-1:0] sram_base_q;
  logic [SRAM_BASE_W-1:0] sram_base_new;
  logic [SCRUB_INTERVAL_W-1:0] scrub_interval_q;
  logic [SCRUB_INTERVAL_W-1:0] scrub_interval_merged;
  logic [SCRUB_INTERVAL_W-1:0] scrub_interval_new;
  logic [IRQ_BITS-1:0] irq_enable_q;
  logic [IRQ_BITS-1:0] irq_enable_new;
  logic [CKPT_INTERVAL_W-1:0] ckpt_interval_q;
  logic [CKPT_INTERVAL_W-1:0] ckpt_interval_new;
  logic [HIGH_WATER_W-1:0] high_water_q;
  logic [HIGH_WATER_W-1:0] high_water_merged;
  logic [HIGH_WATER_W-1:0] high_water_new;
  logic [WDT_TIMEOUT_W-1:0] wdt_timeout_q;
  logic [WDT_TIMEOUT_W-1:0] wdt_timeout_new;
  logic [RECOVERY_WINDOW_W-1:0] recovery_window_q;
  logic [RECOVERY_WINDOW_W-1:0] recovery_window_new;
  logic [LANE_RESET_LEN_W-1:0] lane_reset_len_q;
  logic [LANE_RESET_LEN_W-1:0] lane_reset_len_merged;
  logic [LANE_RESET_LEN_W-1:0] lane_reset_len_new;
  logic [9:0] config_corrected;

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
  assign wdt_timeout_new = (wdt_timeout_q & ~byte_mask[WDT_TIMEOUT_W-1:0]) |
      write_bits[WDT_TIMEOUT_W-1:0];
  assign recovery_window_new = (recovery_window_q & ~byte_mask[RECOVERY_WINDOW_W-1:0]) |
      write_bits[RECOVERY_WINDOW_W-1:0];
  assign lane_reset_len_merged = (lane_reset_len_q & ~byte_mask[LANE_RESET_LEN_W-1:0]) |
      write_bits[LANE_RESET_LEN_W-1:0];

  // A lane that a rollback left out or the ladder retired keeps its enable bit, so the vote
  // mask decides how many lanes a write leaves.
  assign ctrl_rejected = (reg_addr == REG_CTRL) && ($countones(
      lane_enable_new & lanetime.vote_mask
  ) < 2);

  // Short intervals are stored as the floor, so the register reads back what the units use.
  assign scrub_interval_new = (scrub_interval_merged < SCRUB_INTERVAL_W'(SCRUB_INTERVAL_MIN)) ?
      SCRUB_INTERVAL_W'(SCRUB_INTERVAL_MIN) : scrub_interval_merged;
  assign high_water_new = (high_water_merged > HIGH_WATER_MAX) ? HIGH_WATER_MAX : high_water_merged;
  assign lane_reset_len_new = (lane_reset_len_merged < LANE_RESET_LEN_W'(LANE_RESET_LEN_MIN)) ?
      LANE_RESET_LEN_W'(LANE_RESET_LEN_MIN) : lane_reset_len_merged;

  cv_tmr_reg #(
      .WIDTH      (LANE_ENABLE_W),
      .RESET_VALUE(LANE_ENABLE_RESET)
  ) u_lane_enable (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (write && (reg_addr == REG_CTRL) && !ctrl_rejected),
      .d_i        (lane_enable_new),
      .flip_i     (lane_enable_flip),
      .q_o        (lane_enable_q),
      .corrected_o(config_corrected[0])
  );

  cv_tmr_reg #(
      .WIDTH      (LANE_OFFSET_W),
      .RESET_VALUE(LANE_OFFSET_RESET)
  ) u_lane_offset (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (write && (reg_addr == REG_LANE_OFFSET)),
      .d_i        (lane_offset_new),
      .flip_i     (lane_offset_flip),
      .q_o        (lane_offset_q),
      .corrected_o(config_corrected[1])
  );

  cv_tmr_reg #(
      .WIDTH      (SRAM_BASE_W),
      .RESET_VALUE(SRAM_BASE_RESET)
  ) u_sram_base (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (write && (reg_addr == REG_SRAM_BASE)),
      .d_i        (sram_base_new),
      .flip_i     (sram_base_flip),
      .q_o        (sram_base_q),
      .corrected_o(config_corrected[2])
  );

  cv_tmr_reg #(
      .WIDTH      (SCRUB_INTERVAL_W),
      .RESET_VALUE(SCRUB_INTERVAL_W'(SCRUB_INTERVAL_RESET))
  ) u_scrub_interval (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (write && (reg_addr == REG_SCRUB_INTERVAL)),
      .d_i        (scrub_interval_new),
      .flip_i     (scrub_interval_flip),
      .q_o        (scrub_interval_q),
      .corrected_o(config_corrected[3])
  );

  cv_tmr_reg #(
      .WIDTH(IRQ_BITS)
  ) u_irq_enable (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (write && (reg_addr == REG_IRQ_ENABLE)),
      .d_i        (irq_enable_new),
      .flip_i     (irq_enable_flip),
      .q_o        (irq_enable_q),
      .corrected_o(config_corrected[4])
  );

  cv_tmr_reg #(
      .WIDTH      (CKPT_INTERVAL_W),
      .RESET_VALUE(CKPT_INTERVAL_RESET)
  ) u_ckpt_interval (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (write && (reg_addr == REG_CKPT_INTERVAL)),
      .d_i        (ckpt_interval_new),
      .flip_i     (ckpt_interval_flip),
      .q_o        (ckpt_interval_q),
      .corrected_o(config_corrected[5])
  );

  cv_tmr_reg #(
      .WIDTH      (HIGH_WATER_W),
      .RESET_VALUE(HIGH_WATER_W'(LOG_HIGH_WATER_RESET))
  ) u_high_water (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (write && (reg_addr == REG_LOG_HIGH_WATER)),
      .d_i        (high_water_new),
      .flip_i     (high_water_flip),
      .q_o        (high_water_q),
      .corrected_o(config_corrected[6])
  );

  cv_tmr_reg #(
      .WIDTH      (WDT_TIMEOUT_W),
      .RESET_VALUE(WDT_TIMEOUT_RESET)
  ) u_wdt_timeout (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (write && (reg_addr == REG_WDT_TIMEOUT)),
      .d_i        (wdt_timeout_new),
      .flip_i     (wdt_timeout_flip),
      .q_o        (wdt_timeout_q),
      .corrected_o(config_corrected[7])
  );

  cv_tmr_reg #(
      .WIDTH      (RECOVERY_WINDOW_W),
      .RESET_VALUE(RECOVERY_WINDOW_RESET)
  ) u_recovery_window (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (write && (reg_addr == REG_RECOVERY_WINDOW)),
      .d_i        (recovery_window_new),
      .flip_i     (recovery_window_flip),
      .q_o        (recovery_window_q),
      .corrected_o(config_corrected[8])
  );

  cv_tmr_reg #(
      .WIDTH      (LANE_RESET_LEN_W),
      .RESET_VALUE(LANE_RESET_LEN_RESET)
  ) u_lane_reset_len (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (write && (reg_addr == REG_LANE_RESET_LEN)),
      .d_i        (lane_reset_len_new),
      .flip_i     (lane_reset_len_flip),
      .q_o        (lane_reset_len_q),
      .corrected_o(config_corrected[9])
  );

  assign cfg.lane_enable = lane_enable_q;
  assign cfg.lane_offset = lane_offset_q;
  assign cfg.sram_base = sram_base_q;
  assign cfg.scrub_interval = scrub_interval_q;
  assign cfg.ckpt_interval = ckpt_interval_q;
  assign cfg.log_high_water = high_water_q;
  assign cfg.wdt_timeout = wdt_timeout_q;
  assign cfg.recovery_window = recovery_window_q;
  assign cfg.lane_reset_len = lane_reset_len_q;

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

  // COUNTERS, INTERRUPT STATUS AND LAST EVENT
  logic [IRQ_BITS-1:0] irq_status;
  logic [APB_DATA_W-1:0] counters_word;
  logic fix_event_valid;
  event_t fix_event;
  logic counters_corrected;
  logic own_corrected;

  cv_reg_counters #(
      .FIX_UNITS(FIX_UNITS)
  ) u_counters (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .write_i          (write),
      .reg_addr_i       (reg_addr),
      .write_bits_i     (write_bits[IRQ_BITS-1:0]),
      .ranked_events    (ranked_events),
      .full_reset_req_i (status.full_reset_req),
      .unit_corrected_i ({own_corrected, tmr_corrected_i}),
      .irq_status_o     (irq_status),
      .read_word_o      (counters_word),
      .corrected_valid_o(fix_event_valid),
      .corrected_event_o(fix_event),
      .corrected_o      (counters_corrected)
  );

  assign own_corrected = (|config_corrected) || seq_cmd_corrected || cause_corrected ||
      inject_corrected || ring_corrected || counters_corrected;

  // Corrected-copy records take slot 0 and injection records slot 1.
  assign events.valid = {inject_event_valid, fix_event_valid};
  assign events.event_rec = {inject_event, fix_event};

  // The full-reset request raises the error interrupt whatever IRQ_ENABLE holds.
  assign irq_error_o = (|(irq_status & irq_enable_q)) || status.full_reset_req;

  // READ DATA
  logic [APB_DATA_W-1:0] status_word;
  logic [APB_DATA_W-1:0] seq_status_word;
  logic [APB_DATA_W-1:0] wdt_status_word;
  logic [APB_DATA_W-1:0] own_word;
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
    wdt_status_word = '0;
    wdt_status_word[LANES*RUNG_W-1:0] = status.wdt_rung;
    wdt_status_word[WDT_STATUS_EPISODE_LSB+:LANES] = status.wdt_episode;
  end

  always_comb begin
    case (reg_addr)
      REG_ID: own_word = ID_VALUE;
      REG_CTRL: own_word = APB_DATA_W'(lane_enable_q);
      REG_LANE_OFFSET: own_word = APB_DATA_W'(lane_offset_q);
      REG_SRAM_BASE: own_word = APB_DATA_W'(sram_base_q);
      REG_SCRUB_INTERVAL: own_word = APB_DATA_W'(scrub_interval_q);
      REG_STATUS: own_word = status_word;
      REG_RESET_CAUSE: own_word = APB_DATA_W'(cause_q);
      REG_IRQ_ENABLE: own_word = APB_DATA_W'(irq_enable_q);
      REG_CKPT_INTERVAL: own_word = APB_DATA_W'(ckpt_interval_q);
      REG_LOG_HIGH_WATER: own_word = APB_DATA_W'(high_water_q);
      REG_SEQ_STATUS: own_word = seq_status_word;
      REG_LAST_RECOVERY: own_word = APB_DATA_W'(status.last_recovery_cycles);
      REG_WDT_TIMEOUT: own_word = APB_DATA_W'(wdt_timeout_q);
      REG_RECOVERY_WINDOW: own_word = APB_DATA_W'(recovery_window_q);
      REG_LANE_RESET_LEN: own_word = APB_DATA_W'(lane_reset_len_q);
      REG_WDT_STATUS: own_word = wdt_status_word;
      REG_RING_BASE: own_word = RING_BASE;
      REG_RING_HEAD: own_word = APB_DATA_W'(status.ring_head);
      REG_RING_WRAPS: own_word = APB_DATA_W'(status.ring_wraps);
      REG_RING_DROPS: own_word = APB_DATA_W'(status.ring_drops);
      default: own_word = '0;
    endcase
  end

  // The blocks return zero for offsets that are not theirs.
  assign read_word = own_word | counters_word | inject_word | ring_word;

  // APB RESPONSE
  assign refused   = ctrl_rejected || inject_refused || ring_refused;
  assign pready_o  = access;
  assign prdata_o  = read ? read_word : '0;
  assign pslverr_o = access && (!mapped || (pwrite_i && (read_only || refused)));

endmodule
