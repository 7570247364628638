// Error-injection registers: unlock key, one-shot arming, firing and the injection record.
module cv_reg_inject
  import cv_pkg::*;
  import cv_undo_pkg::ENTRY_W;
#(
    parameter  int unsigned SRAM_BYTES = SRAM_BYTES_FULL,
    localparam int unsigned COPIES     = 3,
    localparam int unsigned COPY_W     = $clog2(COPIES),
    localparam int unsigned FLIP_BIT_W = $clog2(APB_DATA_W)
) (
    input  logic                                 clk,
    input  logic                                 rst_ni,
    input  logic                                 write_i,
    input  logic                [APB_ADDR_W-1:0] reg_addr_i,
    input  logic                [APB_DATA_W-1:0] byte_mask_i,
    input  logic                [APB_DATA_W-1:0] write_bits_i,
           cv_inject_if.regfile                  inject,
    output logic                                 tmr_flip_o,
    output logic                [APB_ADDR_W-1:0] tmr_offset_o,
    output logic                [    COPY_W-1:0] tmr_copy_o,
    output logic                [FLIP_BIT_W-1:0] tmr_bit_o,
    output logic                                 event_valid_o,
    output event_t                               event_o,
    output logic                [APB_DATA_W-1:0] read_word_o,
    output logic                                 refused_o,
    output logic                                 corrected_o
);

  localparam int unsigned KIND_W = $bits(inject_kind_e);
  localparam int unsigned CHANNEL_W = $bits(channel_e);
  localparam int unsigned BITS_W = 1 + INJECT_BIT_W + INJECT_CYCLES_W;

  // INJECT_CTRL fields
  localparam int unsigned CTRL_KIND_LSB = 0;
  localparam int unsigned CTRL_LANE_LSB = 4;
  localparam int unsigned CTRL_CHANNEL_LSB = 8;
  localparam int unsigned CTRL_WORD_LSB = 12;
  localparam int unsigned CTRL_ARMED_BIT = 31;

  // INJECT_ADDR fields of the TMR kind
  localparam int unsigned ADDR_COPY_LSB = 16;
  localparam int unsigned ADDR_BIT_LSB = 24;

  // INJECT_BITS fields
  localparam int unsigned BITS_BIT1_LSB = 16;
  localparam int unsigned BITS_TWO_BIT = 31;

  typedef struct packed {
    inject_kind_e             kind;
    logic [LANE_W-1:0]        lane;
    logic [CHANNEL_W-1:0]     channel;
    logic [INJECT_WORD_W-1:0] word;
  } ctrl_t;

  typedef struct packed {
    logic unlocked;
    logic armed;
    logic event_valid;
  } state_t;

  // Width of each configuration register, zero for any other offset.
  function automatic int unsigned config_width(logic [APB_ADDR_W-1:0] offset);
    case (offset)
      REG_CTRL: return LANES;
      REG_LANE_OFFSET: return LANES * OFFSET_W;
      REG_SRAM_BASE: return AXI_ADDR_W - SRAM_WINDOW_ALIGN_W;
      REG_SCRUB_INTERVAL: return SCRUB_INTERVAL_W;
      REG_IRQ_ENABLE: return IRQ_BITS;
      REG_CKPT_INTERVAL: return CKPT_INTERVAL_W;
      REG_LOG_HIGH_WATER: return UNDO_COUNT_W;
      REG_WDT_TIMEOUT: return WDT_TIMEOUT_W;
      REG_RECOVERY_WINDOW: return RECOVERY_WINDOW_W;
      REG_LANE_RESET_LEN: return LANE_RESET_LEN_W;
      default: return 0;
    endcase
  endfunction

  logic [4:0] corrected;

  // STORED REGISTERS
  state_t state_q;
  state_t state_d;
  ctrl_t ctrl_q;
  ctrl_t ctrl_new;
  logic [INJECT_MASK_W-1:0] mask_q;
  logic [APB_DATA_W-1:0] addr_q;
  logic [BITS_W-1:0] bits_q;
  logic [APB_DATA_W-1:0] ctrl_word;
  logic [APB_DATA_W-1:0] bits_word;
  logic [APB_DATA_W-1:0] ctrl_merged;
  logic [APB_DATA_W-1:0] mask_merged;
  logic [APB_DATA_W-1:0] addr_merged;
  logic [APB_DATA_W-1:0] bits_merged;

  logic [INJECT_BIT_W-1:0] bit0;
  logic [INJECT_BIT_W-1:0] bit1;
  logic flip_two;
  logic [INJECT_CYCLES_W-1:0] cycles;

  assign bit0 = bits_q[INJECT_BIT_W-1:0];
  assign cycles = bits_q[INJECT_CYCLES_W-1:0];
  assign bit1 = bits_q[INJECT_CYCLES_W+:INJECT_BIT_W];
  assign flip_two = bits_q[BITS_W-1];

  always_comb begin
    ctrl_word = '0;
    ctrl_word[CTRL_KIND_LSB+:KIND_W] = ctrl_q.kind;
    ctrl_word[CTRL_LANE_LSB+:LANE_W] = ctrl_q.lane;
    ctrl_word[CTRL_CHANNEL_LSB+:CHANNEL_W] = ctrl_q.channel;
    ctrl_word[CTRL_WORD_LSB+:INJECT_WORD_W] = ctrl_q.word;
  end

  always_comb begin
    bits_word = '0;
    bits_word[INJECT_CYCLES_W-1:0] = cycles;
    bits_word[BITS_BIT1_LSB+:INJECT_BIT_W] = bit1;
    bits_word[BITS_TWO_BIT] = flip_two;
  end

  // BYTE MERGE
  assign ctrl_merged = (ctrl_word & ~byte_mask_i) | write_bits_i;
  assign mask_merged = (mask_q & ~byte_mask_i) | write_bits_i;
  assign addr_merged = (addr_q & ~byte_mask_i) | write_bits_i;
  assign bits_merged = (bits_word & ~byte_mask_i) | write_bits_i;

  logic unused_ctrl_bits;

  assign unused_ctrl_bits = ^{ctrl_merged[APB_DATA_W-1:CTRL_WORD_LSB+INJECT_WORD_W],
                              ctrl_merged[CTRL_WORD_LSB-1:CTRL_CHANNEL_LSB+CHANNEL_W],
                              ctrl_merged[CTRL_CHANNEL_LSB-1:CTRL_LANE_LSB+LANE_W],
                              ctrl_merged[CTRL_LANE_LSB-1:CTRL_KIND_LSB+KIND_W]};

  assign ctrl_new = '{
          kind: inject_kind_e'(ctrl_merged[CTRL_KIND_LSB+:KIND_W]),
          lane: ctrl_merged[CTRL_LANE_LSB+:LANE_W],
          channel: ctrl_merged[CTRL_CHANNEL_LSB+:CHANNEL_W],
          word: ctrl_merged[CTRL_WORD_LSB+:INJECT_WORD_W]
      };

  // ARMING CHECKS
  // The target of an injection is checked against the stored INJECT_ADDR and INJECT_BITS, which
  // cannot change while an injection is armed.
  logic key_write;
  logic ctrl_write;
  logic param_write;
  logic key_match;
  logic target_valid;
  logic ctrl_refused;
  logic ctrl_accept;
  int unsigned tmr_width;

  assign key_write = write_i && (reg_addr_i == REG_INJECT_KEY);
  assign ctrl_write = write_i && (reg_addr_i == REG_INJECT_CTRL);
  assign param_write = write_i && ((reg_addr_i == REG_INJECT_MASK) ||
      (reg_addr_i == REG_INJECT_ADDR) || (reg_addr_i == REG_INJECT_BITS));
  assign key_match = (write_bits_i == INJECT_KEY);
  assign tmr_width = config_width(addr_q[APB_ADDR_W-1:0]);

  always_comb begin
    case (ctrl_new.kind)
      INJECT_NONE: target_valid = 1'b1;
      INJECT_BEAT: target_valid = ctrl_new.channel <= CHAN_AR;
      INJECT_SRAM:
      target_valid = (addr_q < SRAM_BYTES) && (int'(bit0) < ROW_BITS) &&
          (!flip_two || int'(bit1) < ROW_BITS);
      INJECT_TMR:
      target_valid = (tmr_width != 0) && (addr_q[ADDR_COPY_LSB+:COPY_W] < COPY_W'(COPIES)) &&
          (int'(addr_q[ADDR_BIT_LSB+:FLIP_BIT_W]) < tmr_width);
      INJECT_UNDO: target_valid = (int'(bit0) < ENTRY_W) && (!flip_two || int'(bit1) < ENTRY_W);
      INJECT_HEARTBEAT: target_valid = 1'b1;
      default: target_valid = 1'b0;
    endcase
  end

  assign ctrl_refused = !state_q.unlocked || state_q.armed || !target_valid ||
      (ctrl_new.lane == LANE_W'(LANES));
  assign ctrl_accept = ctrl_write && !ctrl_refused;
  assign refused_o = (ctrl_write && ctrl_refused) || (param_write && state_q.armed);

  // FIRING
  logic [LANES-1:0] beat_fired;
  logic fired;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_beat_fired
    assign beat_fired[lane] = inject.beat_fired[lane];
  end

  always_comb begin
    case (ctrl_q.kind)
      INJECT_BEAT: fired = beat_fired[ctrl_q.lane];
      INJECT_SRAM: fired = inject.sram_fired;
      INJECT_UNDO: fired = inject.undo_fired;
      INJECT_TMR, INJECT_HEARTBEAT: fired = 1'b1;
      default: fired = 1'b0;
    endcase
    fired = fired && state_q.armed;
  end

  // A key write of any other value locks and cancels an armed injection. Firing locks too.
  always_comb begin
    state_d.unlocked = (key_write ? key_match : state_q.unlocked) && !fired;
    state_d.armed = state_q.armed && !fired && !(key_write && !key_match);
    if (ctrl_accept) begin
      state_d.armed = ctrl_new.kind != INJECT_NONE;
    end
    state_d.event_valid = fired;
  end

  cv_tmr_reg #(
      .WIDTH($bits(state_t))
  ) u_state (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (state_d),
      .q_o        (state_q),
      .corrected_o(corrected[0])
  );

  cv_tmr_reg #(
      .WIDTH($bits(ctrl_t))
  ) u_ctrl (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (ctrl_accept),
      .d_i        (ctrl_new),
      .q_o        (ctrl_q),
      .corrected_o(corrected[1])
  );

  cv_tmr_reg #(
      .WIDTH(INJECT_MASK_W)
  ) u_mask (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (write_i && (reg_addr_i == REG_INJECT_MASK) && !state_q.armed),
      .d_i        (mask_merged),
      .q_o        (mask_q),
      .corrected_o(corrected[2])
  );

  cv_tmr_reg #(
      .WIDTH(APB_DATA_W)
  ) u_addr (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (write_i && (reg_addr_i == REG_INJECT_ADDR) && !state_q.armed),
      .d_i        (addr_merged),
      .q_o        (addr_q),
      .corrected_o(corrected[3])
  );

  cv_tmr_reg #(
      .WIDTH(BITS_W)
  ) u_bits (
      .clk(clk),
      .rst_ni(rst_ni),
      .en_i(write_i && (reg_addr_i == REG_INJECT_BITS) && !state_q.armed),
      .d_i({
        bits_merged[BITS_TWO_BIT],
        bits_merged[BITS_BIT1_LSB+:INJECT_BIT_W],
        bits_merged[INJECT_CYCLES_W-1:0]
      }),
      .q_o(bits_q),
      .corrected_o(corrected[4])
  );

  assign corrected_o = |corrected;

  // REQUESTS TO THE UNITS
  assign inject.beat_arm = state_q.armed && (ctrl_q.kind == INJECT_BEAT);
  assign inject.beat_lane = ctrl_q.lane;
  assign inject.beat_channel = channel_e'(ctrl_q.channel);
  assign inject.beat_word = ctrl_q.word;
  assign inject.beat_mask = mask_q;
  assign inject.heartbeat_start = state_q.armed && (ctrl_q.kind == INJECT_HEARTBEAT);
  assign inject.heartbeat_lane = ctrl_q.lane;
  assign inject.heartbeat_cycles = cycles;
  assign inject.sram_arm = state_q.armed && (ctrl_q.kind == INJECT_SRAM);
  assign inject.sram_addr = addr_q[SRAM_OFFSET_W-1:0];
  assign inject.undo_arm = state_q.armed && (ctrl_q.kind == INJECT_UNDO);
  assign inject.flip_bit0 = bit0;
  assign inject.flip_bit1 = bit1;
  assign inject.flip_two = flip_two;

  assign tmr_flip_o = state_q.armed && (ctrl_q.kind == INJECT_TMR);
  assign tmr_offset_o = addr_q[APB_ADDR_W-1:0];
  assign tmr_copy_o = addr_q[ADDR_COPY_LSB+:COPY_W];
  assign tmr_bit_o = addr_q[ADDR_BIT_LSB+:FLIP_BIT_W];

  // INJECTION RECORD
  event_t event_q;

  always_ff @(posedge clk) begin
    if (fired) begin
      event_q.kind <= EVT_INJECTION;
      event_q.lane <= (ctrl_q.kind == INJECT_TMR) ? tmr_copy_o : ctrl_q.lane;
      event_q.syndrome <= ECC_SYND_W'(ctrl_q.kind);
      case (ctrl_q.kind)
        INJECT_SRAM: event_q.addr <= AXI_ADDR_W'(addr_q[SRAM_OFFSET_W-1:0]);
        INJECT_TMR: event_q.addr <= AXI_ADDR_W'(tmr_offset_o);
        default: event_q.addr <= '0;
      endcase
    end
  end

  assign event_valid_o = state_q.event_valid;
  assign event_o = event_q;

  // READ DATA
  always_comb begin
    case (reg_addr_i)
      REG_INJECT_KEY: read_word_o = APB_DATA_W'(state_q.unlocked);
      REG_INJECT_CTRL: begin
        read_word_o = ctrl_word;
        read_word_o[CTRL_ARMED_BIT] = state_q.armed;
      end
      REG_INJECT_MASK: read_word_o = mask_q;
      REG_INJECT_ADDR: read_word_o = addr_q;
      REG_INJECT_BITS: read_word_o = bits_word;
      default: read_word_o = '0;
    endcase
  end

endmodule
