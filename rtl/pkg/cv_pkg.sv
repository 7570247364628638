// Shared widths, payload types, register map and event codes of Covellite-TMR.
package cv_pkg;

  // LANES AND LANE TIME
  localparam int unsigned LANES = 3;
  localparam int unsigned LANE_W = 2;
  localparam int unsigned OFFSET_W = 2;
  localparam int unsigned MAX_OFFSET = 3;

  // AXI4
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ADDR_W = 48;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned EGRESS_ID_W = 5;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_SIZE_W = 3;
  localparam int unsigned AXI_BURST_W = 2;
  localparam int unsigned AXI_CACHE_W = 4;
  localparam int unsigned AXI_PROT_W = 3;
  localparam int unsigned AXI_QOS_W = 4;
  localparam int unsigned AXI_RESP_W = 2;
  localparam int unsigned AXI_IDS = 1 << AXI_ID_W;
  localparam int unsigned MAX_OUTSTANDING = 16;

  typedef enum logic [AXI_BURST_W-1:0] {
    BURST_FIXED = 2'd0,
    BURST_INCR  = 2'd1,
    BURST_WRAP  = 2'd2
  } axi_burst_e;

  typedef enum logic [AXI_RESP_W-1:0] {
    RESP_OKAY   = 2'd0,
    RESP_EXOKAY = 2'd1,
    RESP_SLVERR = 2'd2,
    RESP_DECERR = 2'd3
  } axi_resp_e;

  // SECDED(137,128)
  localparam int unsigned ECC_DATA_W = 128;
  localparam int unsigned ECC_CHECK_W = 9;
  localparam int unsigned ECC_CODE_W = ECC_DATA_W + ECC_CHECK_W;
  localparam int unsigned ECC_SYND_W = ECC_CHECK_W;

  typedef logic [ECC_CHECK_W-1:0] ecc_check_t;

  typedef struct packed {
    logic [ECC_CHECK_W-1:0] check;
    logic [ECC_DATA_W-1:0]  data;
  } ecc_word_t;

  // REQUEST PAYLOADS
  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    logic [AXI_ADDR_W-1:0]  addr;
    logic [AXI_LEN_W-1:0]   len;
    logic [AXI_SIZE_W-1:0]  size;
    axi_burst_e             burst;
    logic                   lock;
    logic [AXI_CACHE_W-1:0] cache;
    logic [AXI_PROT_W-1:0]  prot;
    logic [AXI_QOS_W-1:0]   qos;
  } axi_ax_t;

  typedef struct packed {
    logic [ECC_CHECK_W-1:0] check;
    logic [AXI_DATA_W-1:0]  data;
    logic [AXI_STRB_W-1:0]  strb;
    logic                   last;
  } axi_w_t;

  // RESPONSE PAYLOADS
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    ecc_word_t           word;
    axi_resp_e           resp;
    logic                last;
  } rsp_r_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    axi_resp_e           resp;
  } rsp_b_t;

  typedef enum logic [1:0] {
    CHAN_AW = 2'd0,
    CHAN_W  = 2'd1,
    CHAN_AR = 2'd2
  } channel_e;

  // CHANNEL FIFOS, DEVICE QUEUES AND ORDER TABLES
  localparam int unsigned REQ_FIFO_DEPTH = 8;
  localparam int unsigned W_FIFO_DEPTH = 8;
  localparam int unsigned DEVICE_QUEUE_DEPTH = 8;
  localparam int unsigned DEVICE_COUNT_W = $clog2(DEVICE_QUEUE_DEPTH + 1);
  localparam int unsigned ORDER_ENTRIES = MAX_OUTSTANDING;
  localparam int unsigned ORDER_IDX_W = $clog2(ORDER_ENTRIES);
  localparam int unsigned SRAM_W_QUEUE_DEPTH = 16;
  localparam int unsigned SRAM_W_COUNT_W = $clog2(SRAM_W_QUEUE_DEPTH + 1);

  typedef enum logic {
    DEST_SRAM   = 1'b0,
    DEST_DEVICE = 1'b1
  } dest_e;

  // HEARTBEAT, INTERRUPTS, STATE PORT
  localparam int unsigned HEARTBEAT_W = 32;
  localparam int unsigned SYS_IRQ_W = 15;
  localparam int unsigned IRQ_W = SYS_IRQ_W + 1;
  localparam int unsigned IRQ_ERROR_LINE = IRQ_W - 1;
  localparam int unsigned STATE_DATA_W = 64;
  localparam int unsigned STATE_WORDS = 512;
  localparam int unsigned STATE_INDEX_W = $clog2(STATE_WORDS);

  typedef enum logic [1:0] {
    STATE_READ  = 2'd0,
    STATE_WRITE = 2'd1,
    STATE_FLUSH = 2'd2
  } state_op_e;

  // SUPERVISOR
  localparam int unsigned SUP_FILTER_CYCLES = 4;
  localparam int unsigned LANE_RESET_CYCLES = 16;

  typedef enum logic [1:0] {
    RAIL_HEALTHY = 2'b01,
    RAIL_FAULT   = 2'b10
  } two_rail_e;

  // SHARED SRAM GEOMETRY
  localparam int unsigned SRAM_BYTES_FULL = 1 << 20;
  localparam int unsigned SRAM_BYTES_LAYOUT = 1 << 16;
  localparam int unsigned SRAM_WINDOW_ALIGN_W = 20;
  localparam int unsigned SRAM_BANKS = 8;
  localparam int unsigned SRAM_BANK_W = $clog2(SRAM_BANKS);
  localparam int unsigned ROW_BYTES = 64;
  localparam int unsigned ROW_WORDS = 4;
  localparam int unsigned ROW_DATA_W = ROW_WORDS * ECC_DATA_W;
  localparam int unsigned ROW_BITS = ROW_WORDS * ECC_CODE_W;
  localparam int unsigned WORD_SEL_LSB = 4;
  localparam int unsigned BANK_SEL_LSB = 6;
  localparam int unsigned ROW_SEL_LSB = 9;
  localparam int unsigned SYS_AREA_BYTES = 16 * 1024;
  localparam int unsigned CKPT_SLOT_BYTES = 4 * 1024;
  localparam int unsigned EVENT_RING_BYTES = 8 * 1024;
  localparam int unsigned SRAM_OFFSET_W = 20;
  localparam int unsigned SRAM_ROW_ADDR_W = SRAM_OFFSET_W - ROW_SEL_LSB + SRAM_BANK_W;
  localparam int unsigned SCRUB_INTERVAL_W = 16;
  localparam int unsigned SCRUB_INTERVAL_MIN = 64;
  localparam int unsigned SCRUB_INTERVAL_RESET = 1024;

  typedef logic [ROW_BITS-1:0] sram_row_t;

  // UNDO LOG
  localparam int unsigned UNDO_ENTRIES = 256;
  localparam int unsigned UNDO_IDX_W = $clog2(UNDO_ENTRIES);
  localparam int unsigned UNDO_COUNT_W = UNDO_IDX_W + 1;
  localparam int unsigned LOG_HIGH_WATER_RESET = 192;

  // Syndrome class of an old codeword as the log stores it. Every class but MARK_NONE is stored
  // as read and written back without correction.
  typedef enum logic [1:0] {
    MARK_NONE    = 2'd0,  // corrected
    MARK_SINGLE  = 2'd1,  // one flip, in a row that holds an uncorrectable codeword
    MARK_UE_ODD  = 2'd2,  // uncorrectable, odd parity
    MARK_UE_EVEN = 2'd3   // uncorrectable, even parity
  } word_mark_e;

  // DMR HOLD BUFFER
  localparam int unsigned HOLD_WRITES = 16;
  localparam int unsigned HOLD_BEATS = 64;
  localparam int unsigned HOLD_WRITE_IDX_W = $clog2(HOLD_WRITES);
  localparam int unsigned HOLD_BEAT_IDX_W = $clog2(HOLD_BEATS);

  // CHECKPOINT AND RECOVERY SEQUENCE
  localparam int unsigned STATE_IN_FLIGHT = 8;
  localparam int unsigned CKPT_INTERVAL_W = 32;
  localparam logic [CKPT_INTERVAL_W-1:0] CKPT_INTERVAL_RESET = 32'h0010_0000;
  localparam int unsigned HALT_TIMEOUT = 4096;
  localparam int unsigned FLUSH_TIMEOUT = 32768;
  localparam int unsigned STATE_RSP_TIMEOUT = 256;
  localparam int unsigned DRAIN_TIMEOUT = 4096;
  localparam int unsigned RESTART_DRAIN_TIMEOUT = 65536;
  localparam int unsigned CKPT_SLOTS = 2;

  typedef enum logic [3:0] {
    PHASE_BOOT       = 4'd0,
    PHASE_RUN        = 4'd1,
    PHASE_HALT       = 4'd2,
    PHASE_LANE_RESET = 4'd3,
    PHASE_FLUSH      = 4'd4,
    PHASE_STATE      = 4'd5,
    PHASE_COMMIT     = 4'd6,
    PHASE_DRAIN      = 4'd7,
    PHASE_REPLAY     = 4'd8,
    PHASE_LOAD       = 4'd9,
    PHASE_RESTART    = 4'd10,
    PHASE_STOPPED    = 4'd11
  } seq_phase_e;

  // SEFI WATCHDOG
  localparam int unsigned WDT_TIMEOUT_W = 32;
  localparam logic [WDT_TIMEOUT_W-1:0] WDT_TIMEOUT_RESET = 32'h0001_0000;
  localparam int unsigned RECOVERY_WINDOW_W = 32;
  localparam logic [RECOVERY_WINDOW_W-1:0] RECOVERY_WINDOW_RESET = 32'h0010_0000;
  localparam int unsigned LANE_RESET_LEN_W = 8;
  localparam logic [LANE_RESET_LEN_W-1:0] LANE_RESET_LEN_RESET = 8'd16;
  localparam int unsigned LANE_RESET_LEN_MIN = 4;
  localparam int unsigned RUNG_W = 2;

  typedef enum logic [3:0] {
    STRIKE_NONE      = 4'd0,
    STRIKE_ODD_VOTE  = 4'd1,  // outvoted on AW, W or AR
    STRIKE_HEARTBEAT = 4'd2,  // heartbeat differs from the other two
    STRIKE_TIMEOUT   = 4'd3,  // no heartbeat change for WDT_TIMEOUT cycles
    STRIKE_STEP      = 4'd4,  // missed a sequencer step
    STRIKE_RSP_LOW   = 4'd5,  // RREADY or BREADY low with a beat presented
    STRIKE_STATE_ODD = 4'd6   // outvoted on a state word
  } strike_cause_e;

  // EVENT LOG
  localparam int unsigned RECORD_W = 128;
  localparam int unsigned RECORD_BYTES = RECORD_W / 8;
  localparam int unsigned RING_RECORDS = EVENT_RING_BYTES / RECORD_BYTES;
  localparam int unsigned RING_IDX_W = $clog2(RING_RECORDS);
  localparam int unsigned TIMESTAMP_W = 64;
  localparam int unsigned EVENT_QUEUE_DEPTH = 8;

  // ERROR INJECTION
  localparam logic [31:0] INJECT_KEY = 32'h1C0D_E5A5;
  localparam int unsigned INJECT_BIT_W = $clog2(ROW_BITS);
  localparam int unsigned INJECT_MASK_W = 32;
  localparam int unsigned INJECT_WORD_W = 2;
  localparam int unsigned INJECT_CYCLES_W = 16;

  typedef enum logic [2:0] {
    INJECT_NONE      = 3'd0,
    INJECT_BEAT      = 3'd1,  // lane i's next beat on a channel
    INJECT_SRAM      = 3'd2,  // next SRAM row write at an address
    INJECT_TMR       = 3'd3,  // one copy of a configuration register
    INJECT_UNDO      = 3'd4,  // next undo-log entry
    INJECT_HEARTBEAT = 3'd5   // hold lane i's heartbeat
  } inject_kind_e;

  // EVENTS
  typedef enum logic [4:0] {
    EVT_NONE          = 5'd0,
    EVT_ODD_LANE      = 5'd1,
    EVT_NO_MAJORITY   = 5'd2,
    EVT_DMR_MISMATCH  = 5'd3,
    EVT_SRAM_CE       = 5'd4,
    EVT_SRAM_UE       = 5'd5,
    EVT_PATROL_CE     = 5'd6,
    EVT_PATROL_UE     = 5'd7,
    EVT_MBU           = 5'd8,
    EVT_LOG_OVERFLOW  = 5'd9,
    EVT_OUTPUT_COMMIT = 5'd10,
    EVT_REPLAY_ERROR  = 5'd11,
    EVT_CHECKPOINT    = 5'd12,
    EVT_RESYNC        = 5'd13,
    EVT_ROLLBACK      = 5'd14,
    EVT_LANE_RESET    = 5'd15,
    EVT_LANE_RETIRED  = 5'd16,
    EVT_FULL_RESET    = 5'd17,
    EVT_WDT_TIMEOUT   = 5'd18,
    EVT_TMR_CORRECTED = 5'd19,
    EVT_INJECTION     = 5'd20,
    EVT_STRAY_RSP     = 5'd21,
    EVT_LANE_RSP_LOW  = 5'd22,
    EVT_RSP_DROPPED   = 5'd23,
    EVT_HELD_B_ERROR  = 5'd24,
    EVT_STATE_ODD     = 5'd25,
    EVT_STRIKE        = 5'd26,
    EVT_QUEUE_UE      = 5'd27,
    EVT_STEP_RETRY    = 5'd28
  } event_e;

  typedef struct packed {
    event_e                kind;
    logic [LANE_W-1:0]     lane;
    logic [AXI_ADDR_W-1:0] addr;
    logic [ECC_SYND_W-1:0] syndrome;
  } event_t;

  // EVENT SLOTS
  // Sources in rank order, each with its slots numbered from its first.
  localparam int unsigned VOTER_EVENT_SLOTS = LANES;
  localparam int unsigned SRAM_EVENT_SLOTS = 2;
  localparam int unsigned EGRESS_EVENT_SLOTS = 1;
  localparam int unsigned MERGE_EVENT_SLOTS = 1;
  localparam int unsigned REPLICATOR_EVENT_SLOTS = LANES;
  localparam int unsigned SEQUENCER_EVENT_SLOTS = LANES;
  localparam int unsigned UNDO_EVENT_SLOTS = 1;
  localparam int unsigned HOLD_EVENT_SLOTS = 1;
  localparam int unsigned WATCHDOG_EVENT_SLOTS = LANES;
  localparam int unsigned REGFILE_EVENT_SLOTS = 2;

  localparam int unsigned VOTER_EVENT_FIRST = 0;
  localparam int unsigned SRAM_EVENT_FIRST = VOTER_EVENT_FIRST + VOTER_EVENT_SLOTS;
  localparam int unsigned EGRESS_EVENT_FIRST = SRAM_EVENT_FIRST + SRAM_EVENT_SLOTS;
  localparam int unsigned MERGE_EVENT_FIRST = EGRESS_EVENT_FIRST + EGRESS_EVENT_SLOTS;
  localparam int unsigned REPLICATOR_EVENT_FIRST = MERGE_EVENT_FIRST + MERGE_EVENT_SLOTS;
  localparam int unsigned SEQUENCER_EVENT_FIRST = REPLICATOR_EVENT_FIRST + REPLICATOR_EVENT_SLOTS;
  localparam int unsigned UNDO_EVENT_FIRST = SEQUENCER_EVENT_FIRST + SEQUENCER_EVENT_SLOTS;
  localparam int unsigned HOLD_EVENT_FIRST = UNDO_EVENT_FIRST + UNDO_EVENT_SLOTS;
  localparam int unsigned WATCHDOG_EVENT_FIRST = HOLD_EVENT_FIRST + HOLD_EVENT_SLOTS;
  localparam int unsigned REGFILE_EVENT_FIRST = WATCHDOG_EVENT_FIRST + WATCHDOG_EVENT_SLOTS;
  localparam int unsigned EVENT_SLOTS = REGFILE_EVENT_FIRST + REGFILE_EVENT_SLOTS;

  // REGISTER MAP (byte offsets on APB)
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned COUNTER_W = 32;

  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_LANE_OFFSET = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_SRAM_BASE = 12'h00c;
  localparam logic [APB_ADDR_W-1:0] REG_SCRUB_INTERVAL = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_RESET_CAUSE = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_ODD_LANE0 = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_ODD_LANE1 = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_ODD_LANE2 = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_NO_MAJORITY = 12'h04c;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_LANE_RSP = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_RSP_DROPPED = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_TMR_CORRECTED = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_SRAM_CE = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_SRAM_UE = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_PATROL_CE = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_PATROL_UE = 12'h06c;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_MBU = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_LAST_EVENT_ADDR_LO = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_LAST_EVENT_ADDR_HI = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_LAST_EVENT_INFO = 12'h088;
  localparam logic [APB_ADDR_W-1:0] REG_CKPT_INTERVAL = 12'h0a0;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_HIGH_WATER = 12'h0a4;
  localparam logic [APB_ADDR_W-1:0] REG_SEQ_CMD = 12'h0a8;
  localparam logic [APB_ADDR_W-1:0] REG_SEQ_STATUS = 12'h0ac;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_CHECKPOINT = 12'h0b0;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_RESYNC = 12'h0b4;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_ROLLBACK = 12'h0b8;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_LANE_RESET = 12'h0bc;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_HELD_B_ERROR = 12'h0c0;
  localparam logic [APB_ADDR_W-1:0] REG_LAST_RECOVERY = 12'h0c4;
  localparam logic [APB_ADDR_W-1:0] REG_WDT_TIMEOUT = 12'h0c8;
  localparam logic [APB_ADDR_W-1:0] REG_RECOVERY_WINDOW = 12'h0cc;
  localparam logic [APB_ADDR_W-1:0] REG_LANE_RESET_LEN = 12'h0d0;
  localparam logic [APB_ADDR_W-1:0] REG_WDT_STATUS = 12'h0d4;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_STRIKE_LANE0 = 12'h0d8;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_STRIKE_LANE1 = 12'h0dc;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_STRIKE_LANE2 = 12'h0e0;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_WDT_TIMEOUT = 12'h0e4;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_RETIRED = 12'h0e8;
  localparam logic [APB_ADDR_W-1:0] REG_RING_BASE = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_RING_HEAD = 12'h104;
  localparam logic [APB_ADDR_W-1:0] REG_RING_WRAPS = 12'h108;
  localparam logic [APB_ADDR_W-1:0] REG_RING_DROPS = 12'h10c;
  localparam logic [APB_ADDR_W-1:0] REG_TIME_LO = 12'h110;
  localparam logic [APB_ADDR_W-1:0] REG_TIME_HI = 12'h114;
  localparam logic [APB_ADDR_W-1:0] REG_RING_READ = 12'h118;
  localparam logic [APB_ADDR_W-1:0] REG_RING_READ_STATUS = 12'h11c;
  localparam logic [APB_ADDR_W-1:0] REG_RING_DATA0 = 12'h120;
  localparam logic [APB_ADDR_W-1:0] REG_RING_DATA1 = 12'h124;
  localparam logic [APB_ADDR_W-1:0] REG_RING_DATA2 = 12'h128;
  localparam logic [APB_ADDR_W-1:0] REG_RING_DATA3 = 12'h12c;
  localparam logic [APB_ADDR_W-1:0] REG_INJECT_KEY = 12'h140;
  localparam logic [APB_ADDR_W-1:0] REG_INJECT_CTRL = 12'h144;
  localparam logic [APB_ADDR_W-1:0] REG_INJECT_MASK = 12'h148;
  localparam logic [APB_ADDR_W-1:0] REG_INJECT_ADDR = 12'h14c;
  localparam logic [APB_ADDR_W-1:0] REG_INJECT_BITS = 12'h150;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_INJECTION = 12'h154;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4356_0100;

  // CTRL fields
  localparam int unsigned CTRL_LANE_ENABLE_LSB = 0;

  // STATUS fields
  localparam int unsigned STATUS_ACTIVE_LSB = 0;
  localparam int unsigned STATUS_SKEW_LSB = 4;
  localparam int unsigned STATUS_HOLD_BIT = 8;
  localparam int unsigned STATUS_RUNNING_BIT = 9;
  localparam int unsigned STATUS_SRAM_READY_BIT = 10;
  localparam int unsigned STATUS_FULL_RESET_BIT = 11;
  localparam int unsigned STATUS_DMR_BIT = 12;

  // SEQ_CMD fields (write one to request)
  localparam int unsigned SEQ_CMD_CHECKPOINT_BIT = 0;
  localparam int unsigned SEQ_CMD_ROLLBACK_BIT = 1;

  // SEQ_STATUS fields
  localparam int unsigned SEQ_STATUS_SLOT_BIT = 0;
  localparam int unsigned SEQ_STATUS_UNRECOVERABLE_BIT = 1;
  localparam int unsigned SEQ_STATUS_OUTPUT_COMMITTED_BIT = 2;
  localparam int unsigned SEQ_STATUS_BUSY_BIT = 3;
  localparam int unsigned SEQ_STATUS_PHASE_LSB = 4;
  localparam int unsigned SEQ_STATUS_LOG_COUNT_LSB = 8;
  localparam int unsigned SEQ_STATUS_HELD_LSB = 20;

  // IRQ_STATUS and IRQ_ENABLE bits
  typedef enum int unsigned {
    IRQ_ODD_LANE    = 0,
    IRQ_NO_MAJORITY = 1,
    IRQ_SRAM_CE     = 2,
    IRQ_SRAM_UE     = 3,
    IRQ_MBU         = 4,
    IRQ_LANE_RSP    = 5,
    IRQ_RSP_DROPPED = 6,
    IRQ_FULL_RESET  = 7,
    IRQ_TMR         = 8,
    IRQ_RECOVERY    = 9,
    IRQ_LOG         = 10
  } irq_bit_e;
  localparam int unsigned IRQ_BITS = 11;

  // RESET CAUSE bits
  localparam int unsigned CAUSE_POWER_ON_BIT = 0;
  localparam int unsigned CAUSE_SUPERVISOR_BIT = 1;

endpackage
