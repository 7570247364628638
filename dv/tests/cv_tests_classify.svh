  // SINGLE-LANE UPSET CLASSIFICATION
  // Upsets are spaced so that each one's recovery ends, and RECOVERY_WINDOW more cycles pass,
  // before the next one is applied. The lanes then never carry two episodes into one window.
  localparam int unsigned CLASSIFY_WINDOW = 512;  // written to RECOVERY_WINDOW
  localparam int unsigned CLASSIFY_GAP = CLASSIFY_WINDOW + 100;
  localparam int unsigned CLASSIFY_SPREAD = 512;  // random cycles before each upset
  localparam int unsigned CLASSIFY_OBSERVE = 1500;
  localparam int unsigned CLASSIFY_SETTLE = 600;  // cycles in lockstep that end a recovery
  localparam int unsigned CLASSIFY_RECOVERIES = 4;  // sequences one upset may take
  localparam int unsigned CLASSIFY_SEQUENCE_LIMIT = 150_000;
  localparam int unsigned CLASSIFY_UPSETS = 128;
  localparam int unsigned CLASSIFY_RATE_MIN = 99;  // percent masked without rollback
  localparam int unsigned PORT_WINDOW = 2 * MAX_OFFSET + 4;  // cycles a delay upset lasts

  typedef enum int unsigned {
    TARGET_PC,
    TARGET_REGISTER,
    TARGET_STATE_WORD,
    TARGET_L1_DATA,
    TARGET_L1_TAG,
    TARGET_HEARTBEAT,
    TARGET_AW_FIFO,
    TARGET_W_FIFO,
    TARGET_AR_FIFO,
    TARGET_FIFO_POINTER,
    TARGET_HANDSHAKE,
    TARGET_ARRIVE_DELAY,
    TARGET_MONITOR_DELAY,
    TARGET_READY_DELAY,
    TARGET_TRAFFIC_DELAY,
    TARGET_CONTROL_DELAY,
    TARGET_PRESENTED_DELAY,
    TARGET_COUNT
  } classify_target_e;

  typedef enum int unsigned {
    OUTCOME_MASKED,
    OUTCOME_ROLLBACK,
    OUTCOME_FULL_RESET,
    OUTCOME_CORRUPTION,
    OUTCOME_HANG,
    OUTCOME_COUNT
  } classify_outcome_e;

  // Counts read before and after one upset
  typedef struct {
    logic [APB_DATA_W-1:0] rollbacks;
    logic [APB_DATA_W-1:0] resyncs;
    logic [APB_DATA_W-1:0] lane_resets;
    logic [APB_DATA_W-1:0] odd_votes;
    logic [APB_DATA_W-1:0] no_majority;
    int unsigned seq_rollbacks;
    int unsigned seq_commits;
    int unsigned model_errors;
    int unsigned fabric_errors;
    int unsigned order_errors;
    int unsigned image_mismatches;
    int unsigned memory_errors;
    int unsigned lane_errors[LANES];
    int unsigned repeats;
  } classify_counts_t;

  // Widths taken from the declarations of the lane-side units
  localparam int unsigned AX_BEAT_W = $bits(axi_ax_t);
  localparam int unsigned W_BEAT_W = $bits(axi_w_t);
  localparam int unsigned FIFO_PTR_W = $clog2(REQ_FIFO_DEPTH);
  localparam int unsigned FIFO_COUNT_W = $clog2(REQ_FIFO_DEPTH + 1);
  localparam int unsigned MONITOR_W = 4 + HEARTBEAT_W + STATE_DATA_W;
  localparam int unsigned TRAFFIC_W = 1 + $bits(rsp_r_t) + 1 + $bits(rsp_b_t) + IRQ_W + 1 +
      $bits(state_op_e) + STATE_INDEX_W + STATE_DATA_W;
  localparam int unsigned L1_LINE_COUNT = L1_BYTES / 64;
  localparam int unsigned L1_TAG_LSB = 6 + $clog2(L1_BYTES / 64);

  logic [63:0] classify_random;
  int unsigned classify_only;  // one target kind only, for a rerun of that kind
  int classify_lane;  // lane of the upset under way, -1 between upsets
  logic classify_hooked;  // the open sequence has had its state-step check
  logic classify_closing;  // the closing checkpoint of an upset is under way
  int unsigned classify_memory_errors;
  int unsigned classify_memory_beats;  // beats compared with a clean lane's memory image
  string classify_site;
  int unsigned classify_outcomes[TARGET_COUNT][OUTCOME_COUNT];
  int unsigned classify_quiet;  // masked with no counter moved; a state-vote outvote has none
  int unsigned classify_outvoted;  // masked by votes alone, no resync
  int unsigned classify_resynced;
  int unsigned classify_lane_reset;

  function automatic logic [63:0] classify_next();
    logic [63:0] z;
    classify_random = classify_random + 64'h9e37_79b9_7f4a_7c15;
    z = classify_random;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return z ^ (z >> 31);
  endfunction

  function automatic string classify_target_name(input classify_target_e target);
    case (target)
      TARGET_PC: return "pc";
      TARGET_REGISTER: return "register";
      TARGET_STATE_WORD: return "state_word";
      TARGET_L1_DATA: return "l1_data";
      TARGET_L1_TAG: return "l1_tag";
      TARGET_HEARTBEAT: return "heartbeat";
      TARGET_AW_FIFO: return "aw_fifo";
      TARGET_W_FIFO: return "w_fifo";
      TARGET_AR_FIFO: return "ar_fifo";
      TARGET_FIFO_POINTER: return "fifo_pointer";
      TARGET_HANDSHAKE: return "handshake";
      TARGET_ARRIVE_DELAY: return "arrive_delay";
      TARGET_MONITOR_DELAY: return "monitor_delay";
      TARGET_READY_DELAY: return "ready_delay";
      TARGET_TRAFFIC_DELAY: return "traffic_delay";
      TARGET_CONTROL_DELAY: return "control_delay";
      default: return "presented_delay";
    endcase
  endfunction

  function automatic string classify_outcome_name(input classify_outcome_e outcome);
    case (outcome)
      OUTCOME_MASKED: return "masked";
      OUTCOME_ROLLBACK: return "rollback";
      OUTCOME_FULL_RESET: return "full_reset";
      OUTCOME_CORRUPTION: return "corruption";
      default: return "hang";
    endcase
  endfunction

  // Targets whose upset changes what the block presents to one lane
  function automatic logic classify_outbound(input classify_target_e target);
    return target inside {TARGET_READY_DELAY, TARGET_TRAFFIC_DELAY, TARGET_CONTROL_DELAY,
                          TARGET_PRESENTED_DELAY};
  endfunction

  // PORT WINDOW
  // An upset in a delay stage of one lane breaks, for the few cycles it takes to pass, the very
  // rule that the checkers of that stage watch: the lane's READY, responses, halt and reset
  // against the other lanes', and its arrivals against its own handshakes. Those checks of that
  // lane alone are suspended for the window. An upset FIFO pointer or count breaks the FIFO
  // checks of that lane until the restart clears the FIFO. Everything the lanes send on is still
  // voted and checked.
  `define CLASSIFY_INGRESS_EXEMPT(L) \
    u_dut.g_ingress[L].u_ingress.u_cv_lane_ingress_sva.upset_exempt = exempt;

  task automatic classify_port_window(input int lane, input classify_target_e target,
                                      input logic exempt);
    if (classify_outbound(target)) begin
      port_upset[lane] = exempt;
      lanetime_enable = !exempt;
      if (exempt) u_scoreboard.port_upset(lane, PORT_WINDOW);
      if (target != TARGET_READY_DELAY)
        u_dut.u_replicator.u_replicator_sva.upset_exempt[lane] = exempt;
    end
    if (target inside {TARGET_READY_DELAY, TARGET_ARRIVE_DELAY, TARGET_HANDSHAKE,
                       TARGET_FIFO_POINTER}) begin
      case (lane)
        0: `CLASSIFY_INGRESS_EXEMPT(0)
        1: `CLASSIFY_INGRESS_EXEMPT(1)
        default: `CLASSIFY_INGRESS_EXEMPT(2)
      endcase
    end
  endtask

  // LANE MODEL UPSETS
  // The n-th valid line, or line n when no line is valid
  `define CLASSIFY_PICK_LINE(L) \
    begin \
      int unsigned valid_lines; \
      int unsigned wanted; \
      valid_lines = 0; \
      for (int line = 0; line < L1_LINE_COUNT; line++) \
        if (g_lane[L].u_core.l1_valid[line]) valid_lines++; \
      line_pick = int'(pick % 64'(L1_LINE_COUNT)); \
      if (valid_lines != 0) begin \
        wanted = int'(pick % 64'(valid_lines)); \
        for (int line = 0; line < L1_LINE_COUNT; line++) begin \
          if (g_lane[L].u_core.l1_valid[line]) begin \
            if (wanted == 0) line_pick = line; \
            wanted--; \
          end \
        end \
      end \
      line_valid = g_lane[L].u_core.l1_valid[line_pick]; \
      line_dirty = g_lane[L].u_core.l1_dirty[line_pick]; \
    end

  `define CLASSIFY_CORE_UPSET(L) \
    case (target) \
      TARGET_PC: g_lane[L].u_core.pc[bit_index%64] = !g_lane[L].u_core.pc[bit_index%64]; \
      TARGET_REGISTER: \
        g_lane[L].u_core.regs[index%16][bit_index%64] = \
            !g_lane[L].u_core.regs[index%16][bit_index%64]; \
      TARGET_STATE_WORD: \
        g_lane[L].u_core.state_write(STATE_INDEX_W'(index), \
            g_lane[L].u_core.state_read(STATE_INDEX_W'(index)) ^ (64'd1 << bit_index)); \
      TARGET_L1_DATA: begin \
        `CLASSIFY_PICK_LINE(L) \
        g_lane[L].u_core.l1_data[line_pick][bit_index/AXI_DATA_W][bit_index%AXI_DATA_W] = \
            !g_lane[L].u_core.l1_data[line_pick][bit_index/AXI_DATA_W][bit_index%AXI_DATA_W]; \
      end \
      TARGET_L1_TAG: begin \
        `CLASSIFY_PICK_LINE(L) \
        g_lane[L].u_core.l1_tag[line_pick][bit_index] = \
            !g_lane[L].u_core.l1_tag[line_pick][bit_index]; \
      end \
      default: \
        g_lane[L].u_core.heartbeat_o[bit_index] = !g_lane[L].u_core.heartbeat_o[bit_index]; \
    endcase

  // BLOCK UPSETS
  // Delay taps 1 to MAX_OFFSET are the stages behind the input.
  `define CLASSIFY_FLIP(PATH) PATH = !PATH
  `define CLASSIFY_OUTBOUND(L) u_dut.u_replicator.g_lane[L].u_outbound

  `define CLASSIFY_BLOCK_UPSET(L) \
    case (target) \
      TARGET_AW_FIFO: \
        `CLASSIFY_FLIP(u_dut.g_ingress[L].u_ingress.u_aw_fifo.slot_q[index][bit_index]); \
      TARGET_W_FIFO: \
        `CLASSIFY_FLIP(u_dut.g_ingress[L].u_ingress.u_w_fifo.slot_q[index][bit_index]); \
      TARGET_AR_FIFO: \
        `CLASSIFY_FLIP(u_dut.g_ingress[L].u_ingress.u_ar_fifo.slot_q[index][bit_index]); \
      TARGET_FIFO_POINTER: \
        case (field) \
          0: `CLASSIFY_FLIP(u_dut.g_ingress[L].u_ingress.u_aw_fifo.read_ptr_q[bit_index]); \
          1: `CLASSIFY_FLIP(u_dut.g_ingress[L].u_ingress.u_aw_fifo.write_ptr_q[bit_index]); \
          2: `CLASSIFY_FLIP(u_dut.g_ingress[L].u_ingress.u_aw_fifo.count_q[bit_index]); \
          3: `CLASSIFY_FLIP(u_dut.g_ingress[L].u_ingress.u_w_fifo.read_ptr_q[bit_index]); \
          4: `CLASSIFY_FLIP(u_dut.g_ingress[L].u_ingress.u_w_fifo.write_ptr_q[bit_index]); \
          5: `CLASSIFY_FLIP(u_dut.g_ingress[L].u_ingress.u_w_fifo.count_q[bit_index]); \
          6: `CLASSIFY_FLIP(u_dut.g_ingress[L].u_ingress.u_ar_fifo.read_ptr_q[bit_index]); \
          7: `CLASSIFY_FLIP(u_dut.g_ingress[L].u_ingress.u_ar_fifo.write_ptr_q[bit_index]); \
          default: `CLASSIFY_FLIP(u_dut.g_ingress[L].u_ingress.u_ar_fifo.count_q[bit_index]); \
        endcase \
      TARGET_HANDSHAKE: `CLASSIFY_FLIP(u_dut.g_ingress[L].u_ingress.handshake_q[bit_index]); \
      TARGET_ARRIVE_DELAY: \
        `CLASSIFY_FLIP(u_dut.g_ingress[L].u_ingress.u_arrive_delay.tap[index][bit_index]); \
      TARGET_MONITOR_DELAY: \
        `CLASSIFY_FLIP(u_dut.g_ingress[L].u_ingress.u_mon_delay.tap[index][bit_index]); \
      TARGET_READY_DELAY: \
        `CLASSIFY_FLIP(u_dut.g_ingress[L].u_ingress.u_ready_delay.tap[index][bit_index]); \
      TARGET_TRAFFIC_DELAY: \
        `CLASSIFY_FLIP(`CLASSIFY_OUTBOUND(L).u_traffic_delay.tap[index][bit_index]); \
      TARGET_CONTROL_DELAY: \
        `CLASSIFY_FLIP(`CLASSIFY_OUTBOUND(L).u_control_delay.tap[index][bit_index]); \
      default: \
        if (field == 0) `CLASSIFY_FLIP(`CLASSIFY_OUTBOUND(L).rsp_low_q); \
        else `CLASSIFY_FLIP(`CLASSIFY_OUTBOUND(L).u_presented_delay.tap[index][bit_index]); \
    endcase

  // Applies one upset between two clock edges and names its site.
  task automatic classify_apply(input int lane, input classify_target_e target,
                                input logic [63:0] pick);
    int unsigned index;
    int unsigned bit_index;
    int unsigned field;
    int line_pick;
    logic line_valid;
    logic line_dirty;
    field = int'(pick[63:56]);
    line_pick = -1;
    line_valid = 1'b0;
    line_dirty = 1'b0;
    case (target)
      TARGET_PC: begin
        index = 0;
        bit_index = int'(pick[13:8]);
        classify_site = $sformatf("bit %0d", bit_index);
      end
      TARGET_REGISTER: begin
        index = int'(pick[3:0]);
        bit_index = int'(pick[13:8]);
        classify_site = $sformatf("r%0d bit %0d", index, bit_index);
      end
      TARGET_STATE_WORD: begin
        index = int'(pick[8:0]);
        // The retired count and the serial are 32-bit words in the lane
        bit_index = (index == 17 || index == 19) ? int'(pick[20:16]) : int'(pick[21:16]);
        classify_site = $sformatf("word %0d bit %0d", index, bit_index);
      end
      TARGET_L1_DATA: begin
        index = 0;
        bit_index = int'(pick[40:16]) % (4 * AXI_DATA_W);
      end
      TARGET_L1_TAG: begin
        index = 0;
        bit_index = L1_TAG_LSB + int'(pick[40:16]) % (AXI_ADDR_W - L1_TAG_LSB);
      end
      TARGET_HEARTBEAT: begin
        index = 0;
        bit_index = int'(pick[12:8]);
        classify_site = $sformatf("bit %0d", bit_index);
      end
      TARGET_AW_FIFO, TARGET_AR_FIFO: begin
        index = int'(pick[7:0]) % REQ_FIFO_DEPTH;
        bit_index = int'(pick[40:16]) % AX_BEAT_W;
        classify_site = $sformatf("slot %0d bit %0d", index, bit_index);
      end
      TARGET_W_FIFO: begin
        index = int'(pick[7:0]) % W_FIFO_DEPTH;
        bit_index = int'(pick[40:16]) % W_BEAT_W;
        classify_site = $sformatf("slot %0d bit %0d", index, bit_index);
      end
      TARGET_FIFO_POINTER: begin
        field = field % 9;
        index = 0;
        bit_index = int'(pick[15:8]) % ((field % 3 == 2) ? FIFO_COUNT_W : FIFO_PTR_W);
        if (field < 3) classify_site = "aw";
        else if (field < 6) classify_site = "w";
        else classify_site = "ar";
        if (field % 3 == 0) classify_site = {classify_site, " read_ptr"};
        else if (field % 3 == 1) classify_site = {classify_site, " write_ptr"};
        else classify_site = {classify_site, " count"};
        classify_site = $sformatf("%s bit %0d", classify_site, bit_index);
      end
      TARGET_HANDSHAKE: begin
        index = 0;
        bit_index = int'(pick[15:8]) % 3;
        classify_site = $sformatf("bit %0d", bit_index);
      end
      TARGET_ARRIVE_DELAY, TARGET_READY_DELAY: begin
        index = 1 + int'(pick[7:0]) % MAX_OFFSET;
        bit_index = int'(pick[15:8]) % 3;
        classify_site = $sformatf("tap %0d bit %0d", index, bit_index);
      end
      TARGET_MONITOR_DELAY: begin
        index = 1 + int'(pick[7:0]) % MAX_OFFSET;
        bit_index = int'(pick[40:16]) % MONITOR_W;
        classify_site = $sformatf("tap %0d bit %0d", index, bit_index);
      end
      TARGET_TRAFFIC_DELAY: begin
        index = 1 + int'(pick[7:0]) % MAX_OFFSET;
        bit_index = int'(pick[40:16]) % TRAFFIC_W;
        classify_site = $sformatf("tap %0d bit %0d", index, bit_index);
      end
      TARGET_CONTROL_DELAY: begin
        index = 1 + int'(pick[7:0]) % MAX_OFFSET;
        bit_index = int'(pick[15:8]) % 2;
        classify_site = $sformatf("tap %0d bit %0d", index, bit_index);
      end
      default: begin
        // One rsp_low flop and two bits in each of the delay taps
        field = field % (1 + 2 * MAX_OFFSET);
        index = 1 + (field - 1) / 2;
        bit_index = (field + 1) % 2;
        if (field == 0) classify_site = "rsp_low";
        else classify_site = $sformatf("tap %0d bit %0d", index, bit_index);
      end
    endcase

    @(negedge clk);
    if (target <= TARGET_HEARTBEAT) begin
      case (lane)
        0: `CLASSIFY_CORE_UPSET(0)
        1: `CLASSIFY_CORE_UPSET(1)
        default: `CLASSIFY_CORE_UPSET(2)
      endcase
    end else begin
      case (lane)
        0: `CLASSIFY_BLOCK_UPSET(0)
        1: `CLASSIFY_BLOCK_UPSET(1)
        default: `CLASSIFY_BLOCK_UPSET(2)
      endcase
    end
    if (target == TARGET_L1_DATA || target == TARGET_L1_TAG) begin
      if (!line_valid) classify_site = "invalid";
      else if (line_dirty) classify_site = "dirty";
      else classify_site = "clean";
      classify_site = $sformatf("line %0d %s bit %0d", line_pick, classify_site, bit_index);
    end
  endtask

  // REFERENCE IMAGES
  // The lane-area rows and the external memory against the memory image of a lane that ran
  // clean. Called inside the state step, when the lanes are halted and flushed and every write
  // has been answered.
  // The codeword is decoded by the model's SECDED, so a row that fails to decode is a mismatch.
  function automatic logic classify_sram_data(input logic [AXI_ADDR_W-1:0] addr,
                                              output logic [AXI_DATA_W-1:0] data);
    logic [AXI_ADDR_W-1:0] offset;
    logic [9*64-1:0] wide;
    longint unsigned phys[9];
    longint unsigned words[8];
    int uncorrectable;
    int unsigned word;
    offset = addr - SRAM_BASE;
    wide = (9 * 64)'(sram_row(int'(offset[ROW_SEL_LSB-1:BANK_SEL_LSB]),
                              int'(offset >> ROW_SEL_LSB)));
    for (int part = 0; part < 9; part++) phys[part] = wide[part*64+:64];
    cv_ref_pkg::cv_ref_dpi_decode_row(phys, words, uncorrectable);
    word = int'(offset[5:4]);
    data = {words[2*word+1], words[2*word]};
    return uncorrectable == 0;
  endfunction

  `define CLASSIFY_MEMORY_CHECK(L) \
    foreach (g_lane[L].u_core.shadow[key]) begin \
      logic [AXI_ADDR_W-1:0] at; \
      logic [AXI_DATA_W-1:0] seen; \
      logic decoded; \
      at = {key, 4'h0}; \
      if (g_lane[L].u_core.unknown_beat.exists(key)) continue; \
      decoded = 1'b1; \
      if (at >= SRAM_BASE && at < SRAM_BASE + AXI_ADDR_W'(SRAM_BYTES - SYS_AREA_BYTES)) \
        decoded = classify_sram_data(at, seen); \
      else if (at >= MEM_BASE && at < MEM_BASE + 48'h10_0000) \
        seen = u_fabric.memory.exists(key) ? u_fabric.memory[key] : u_fabric.memory_init(key); \
      else continue; \
      checked++; \
      if (!decoded || seen != g_lane[L].u_core.shadow[key]) begin \
        mismatches++; \
        if (mismatches <= 4) \
          $display("MEMORY cycle=%0d %h holds %h, the memory image of lane %0d has %h", cycle, \
                   at, seen, L, g_lane[L].u_core.shadow[key]); \
      end \
    end

  function automatic void classify_memory_check(input int reference);
    int unsigned mismatches;
    int unsigned checked;
    mismatches = 0;
    checked = 0;
    case (reference)
      0: `CLASSIFY_MEMORY_CHECK(0)
      1: `CLASSIFY_MEMORY_CHECK(1)
      default: `CLASSIFY_MEMORY_CHECK(2)
    endcase
    checks += checked;
    classify_memory_beats += checked;
    classify_memory_errors += mismatches;
    expect_equal("memory beats unlike the lane memory image", 64'(mismatches), 0);
  endfunction

  // The memory image, acknowledged serials and rollback copies are testbench books, not lane
  // state, so an upset lane that wrote or read wrongly takes them from a lane that ran clean.
  `define CLASSIFY_COPY_BOOKS(S, T) \
    begin \
      g_lane[T].u_core.shadow = g_lane[S].u_core.shadow; \
      g_lane[T].u_core.unknown_beat = g_lane[S].u_core.unknown_beat; \
      g_lane[T].u_core.versions = g_lane[S].u_core.versions; \
      g_lane[T].u_core.version_count = g_lane[S].u_core.version_count; \
      g_lane[T].u_core.acked_serial = g_lane[S].u_core.acked_serial; \
      g_lane[T].u_core.discarded_serial = g_lane[S].u_core.discarded_serial; \
      g_lane[T].u_core.committed_shadow = g_lane[S].u_core.committed_shadow; \
      g_lane[T].u_core.committed_unknown = g_lane[S].u_core.committed_unknown; \
      g_lane[T].u_core.committed_acked = g_lane[S].u_core.committed_acked; \
      g_lane[T].u_core.committed_versions = g_lane[S].u_core.committed_versions; \
    end

  function automatic void classify_copy_books(input int source);
    case (source)
      0: begin
        `CLASSIFY_COPY_BOOKS(0, 1)
        `CLASSIFY_COPY_BOOKS(0, 2)
      end
      1: begin
        `CLASSIFY_COPY_BOOKS(1, 0)
        `CLASSIFY_COPY_BOOKS(1, 2)
      end
      default: begin
        `CLASSIFY_COPY_BOOKS(2, 0)
        `CLASSIFY_COPY_BOOKS(2, 1)
      end
    endcase
  endfunction

  // Once per sequence with a state step, half way through its READs
  function automatic void classify_state_hook();
    logic [LANES-1:0] clean;
    int reference;
    if (!seq_open) begin
      classify_hooked = 1'b0;
      return;
    end
    if (classify_hooked) return;
    clean = seq_active & ~seq_reset & ~seq_missed;
    if (classify_lane >= 0) clean[classify_lane] = 1'b0;
    if (clean == '0) return;
    reference = lowest_lane(clean);
    if (seq_reads[reference] < STATE_WORDS / 2) return;
    classify_hooked = 1'b1;
    classify_memory_check(reference);
    classify_copy_books(reference);
    if (classify_closing) lane_unchecked = '0;
  endfunction

  task automatic classify_tick();
    @(negedge clk);
    classify_state_hook();
  endtask

  // COUNTS
  function automatic int unsigned classify_lane_errors(input int lane);
    return lane_errors(lane) + lane_strays(lane);
  endfunction

  task automatic classify_read_counts(input int lane, output classify_counts_t counts);
    reg_read(REG_CNT_ROLLBACK, counts.rollbacks);
    reg_read(REG_CNT_RESYNC, counts.resyncs);
    reg_read(REG_CNT_LANE_RESET, counts.lane_resets);
    reg_read(odd_counter(lane), counts.odd_votes);
    reg_read(REG_CNT_NO_MAJORITY, counts.no_majority);
    counts.seq_rollbacks = seq_rollbacks;
    counts.seq_commits = seq_commits;
    counts.model_errors = model_errors;
    counts.fabric_errors = fabric_errors;
    counts.order_errors = order_errors;
    counts.image_mismatches = image_mismatches;
    counts.memory_errors = classify_memory_errors;
    counts.repeats = u_fabric.ledger_repeats();
    for (int other = 0; other < LANES; other++)
      counts.lane_errors[other] = classify_lane_errors(other);
  endtask

  // SYSTEM SET-UP
  task automatic classify_configure();
    reg_write(REG_RECOVERY_WINDOW, 32'(CLASSIFY_WINDOW));
    reg_expect("RECOVERY_WINDOW", REG_RECOVERY_WINDOW, 32'(CLASSIFY_WINDOW));
  endtask

  task automatic classify_start();
    start_system(3'b111);
    classify_configure();
  endtask

  // A miss that stops the lanes is ended with a power-on reset, as the supervisor would.
  task automatic classify_restart();
    @(negedge clk);
    lanetime_enable = 1'b0;
    rst_ni = 1'b0;
    repeat (6) @(negedge clk);
    for (int lane = 0; lane < LANES; lane++) irq_due[lane].delete();
    rst_ni = 1'b1;
    g_lane[0].u_core.forget_sram();
    g_lane[1].u_core.forget_sram();
    g_lane[2].u_core.forget_sram();

    // The lanes are in reset, so their protocol checkers start again from nothing
    lane_unchecked = '0;
    repeat (8) @(negedge clk);
    reg_write(REG_LANE_OFFSET, 32'(lane_offset));
    wait_running(3'b111);
    classify_configure();
    restart_checked = 1'b0;
    lanetime_enable = 1'b1;
  endtask

  // ONE UPSET
  // Waits for the lanes to run again, up to the limit. Returns 0 on a time-out or a full-reset
  // request.
  task automatic classify_wait_running(output logic running);
    int unsigned start;
    start = cycle;
    while ((seq_open || (lane_halt_o & vote_mask) != '0) && sup_fault_o != RAIL_FAULT &&
           cycle < start + CLASSIFY_SEQUENCE_LIMIT)
      classify_tick();
    running = !seq_open && (lane_halt_o & vote_mask) == '0 && sup_fault_o != RAIL_FAULT;
  endtask

  task automatic classify_one(input int unsigned number);
    classify_outcome_e outcome;
    classify_counts_t opening;
    classify_counts_t closing;
    classify_target_e target;
    logic [63:0] pick;
    logic [APB_DATA_W-1:0] status;
    int lane;
    int reference;
    int unsigned delay;
    int unsigned upset_cycle;
    int unsigned closed_before;
    int unsigned progress;
    int unsigned corruption;
    int unsigned recoveries;
    logic settled;
    logic running;
    logic hang;
    logic fault;

    lane = int'(classify_next() % 64'(LANES));
    target = classify_target_e'(classify_next() % 64'(TARGET_COUNT));
    if (classify_only < TARGET_COUNT) target = classify_target_e'(classify_only);
    pick = classify_next();
    delay = int'(classify_next() % 64'(CLASSIFY_SPREAD));
    reference = (lane == 0) ? 1 : 0;
    repeat (CLASSIFY_GAP) classify_tick();
    classify_read_counts(lane, opening);
    repeat (delay) classify_tick();

    // Upset
    classify_lane = lane;
    lane_unchecked[lane] = 1'b1;
    u_scoreboard.lane_upset(lane);
    if (target == TARGET_MONITOR_DELAY) u_scoreboard.strike_monitor_upset(lane);
    classify_apply(lane, target, pick);
    classify_port_window(lane, target, 1'b1);
    upset_cycle = cycle;
    closed_before = seq_closed;
    repeat (PORT_WINDOW) classify_tick();
    if (target != TARGET_FIFO_POINTER) classify_port_window(lane, target, 1'b0);

    // Recovery. The lanes must then run in lockstep for a whole settle period, so a recovery
    // that ends in a new divergence is seen. Past the recovery limit the lanes are judged hung.
    hang = 1'b0;
    for (int unsigned step = 0; step < CLASSIFY_OBSERVE && sup_fault_o != RAIL_FAULT; step++) begin
      classify_tick();
      if (seq_closed != closed_before && !seq_open) break;
    end
    classify_wait_running(running);
    recoveries = seq_closed - closed_before;
    settled = 1'b0;
    while (running && !settled && recoveries <= CLASSIFY_RECOVERIES) begin
      settled = 1'b1;
      progress = lane_heartbeat_i[reference];
      for (int unsigned step = 0; step < CLASSIFY_SETTLE && sup_fault_o != RAIL_FAULT; step++) begin
        classify_tick();
        if (seq_open) begin
          settled = 1'b0;
          recoveries++;
          classify_wait_running(running);
          break;
        end
      end
      if (settled && lane_heartbeat_i[reference] == progress) begin
        settled = 1'b0;
        running = 1'b0;
        $display("INFO cycle=%0d lane %0d retired count stuck at %0d", cycle, reference, progress);
      end
    end
    if (running && !settled) begin
      running = 1'b0;
      $display("INFO cycle=%0d %0d recoveries after the upset and the lanes still diverge", cycle,
               recoveries);
    end

    // A closing checkpoint votes out a latent difference in the lane's state before the next
    // upset, and its state step releases the upset lane's own checks.
    if (running) begin
      classify_closing = 1'b1;
      closed_before = seq_closed;
      request_sequence(SEQ_CMD_CHECKPOINT_BIT);
      while (seq_closed == closed_before && sup_fault_o != RAIL_FAULT &&
             cycle < upset_cycle + CLASSIFY_SEQUENCE_LIMIT)
        classify_tick();
      classify_wait_running(running);
      classify_closing = 1'b0;
    end
    if (!running && sup_fault_o != RAIL_FAULT) hang = 1'b1;
    if (target == TARGET_FIFO_POINTER) classify_port_window(lane, target, 1'b0);
    fault = sup_fault_o == RAIL_FAULT;
    reg_read(REG_STATUS, status);
    if (status[STATUS_FULL_RESET_BIT]) fault = 1'b1;
    classify_read_counts(lane, closing);

    // Outcome, worst first
    corruption = (closing.model_errors - opening.model_errors) +
        (closing.fabric_errors - opening.fabric_errors) +
        (closing.order_errors - opening.order_errors) +
        (closing.image_mismatches - opening.image_mismatches) +
        (closing.memory_errors - opening.memory_errors) + (closing.repeats - opening.repeats);
    for (int other = 0; other < LANES; other++)
      if (other != lane) corruption += closing.lane_errors[other] - opening.lane_errors[other];
    if (corruption != 0) outcome = OUTCOME_CORRUPTION;
    else if (hang) outcome = OUTCOME_HANG;
    else if (fault) outcome = OUTCOME_FULL_RESET;
    else if (closing.rollbacks != opening.rollbacks ||
             closing.seq_rollbacks != opening.seq_rollbacks)
      outcome = OUTCOME_ROLLBACK;
    else outcome = OUTCOME_MASKED;

    if (outcome == OUTCOME_MASKED) begin
      if (closing.lane_resets != opening.lane_resets) classify_lane_reset++;
      else if (closing.resyncs != opening.resyncs) classify_resynced++;
      else if (closing.odd_votes != opening.odd_votes) classify_outvoted++;
      else classify_quiet++;
    end
    classify_outcomes[target][outcome]++;
    $display("UPSET %0d target=%s lane=%0d cycle=%0d site=\"%s\" outcome=%s odd=%0d resync=%0d lane_reset=%0d rollback=%0d no_majority=%0d corruption=%0d",
             number, classify_target_name(target), lane, upset_cycle, classify_site,
             classify_outcome_name(outcome), closing.odd_votes - opening.odd_votes,
             closing.resyncs - opening.resyncs, closing.lane_resets - opening.lane_resets,
             closing.rollbacks - opening.rollbacks, closing.no_majority - opening.no_majority,
             corruption);
    if (outcome != OUTCOME_MASKED)
      $display("MISS target=%s lane=%0d cycle=%0d outcome=%s site=\"%s\"",
               classify_target_name(target), lane, upset_cycle, classify_outcome_name(outcome),
               classify_site);

    classify_lane = -1;
    if (outcome == OUTCOME_FULL_RESET || outcome == OUTCOME_HANG) classify_restart();
  endtask

  // CAMPAIGN
  // Lanes run the mixed program without end, so traffic never stops between upsets. At the end
  // the program is cut at one retired count in every lane, a last checkpoint is taken, and the
  // SRAM is compared with the model's committed image.
  task automatic test_classify();
    int unsigned upsets;
    int unsigned masked;
    int unsigned total[OUTCOME_COUNT];
    int unsigned rate_centi;
    int unsigned mismatches;
    int unsigned uncorrectable;
    int unsigned closed_before;
    logic running;

    if (!$value$plusargs("upsets=%d", upsets)) upsets = CLASSIFY_UPSETS;
    if (!$value$plusargs("target=%d", classify_only)) classify_only = TARGET_COUNT;
    classify_random = {32'h636c_6173, seed};
    classify_lane = -1;
    classify_hooked = 1'b0;
    classify_closing = 1'b0;
    classify_memory_errors = 0;
    classify_memory_beats = 0;
    classify_quiet = 0;
    classify_outvoted = 0;
    classify_resynced = 0;
    classify_lane_reset = 0;
    for (int target = 0; target < TARGET_COUNT; target++)
      for (int kind = 0; kind < OUTCOME_COUNT; kind++) classify_outcomes[target][kind] = 0;
    cycle_limit = 200_000 + upsets * 60_000;
    insn_limit = 32'hffff_ffff;
    checked_lanes = '0;
    classify_start();

    for (int unsigned number = 0; number < upsets; number++) classify_one(number);

    // Final image
    insn_limit = lane_heartbeat_i[0] + 2000;
    wait_done(3'b111, 200);
    closed_before = seq_closed;
    request_sequence(SEQ_CMD_CHECKPOINT_BIT);
    while (seq_closed == closed_before && cycle < cycle_limit - 1000) classify_tick();
    classify_wait_running(running);
    expect_true("last checkpoint ended", running);
    repeat (200) @(negedge clk);
    u_scoreboard.check_rollback_image(mismatches, uncorrectable);
    expect_equal("lane-area bytes unlike the model's committed image", 64'(mismatches), 0);
    expect_equal("lane-area codewords that do not decode", 64'(uncorrectable), 0);
    checked_lanes = 3'b001;
    expect_single_release();
    checked_lanes = '0;
    expect_lockstep(3'b111);

    // Figures
    for (int kind = 0; kind < OUTCOME_COUNT; kind++) begin
      total[kind] = 0;
      for (int target = 0; target < TARGET_COUNT; target++)
        total[kind] += classify_outcomes[target][kind];
    end
    masked = total[OUTCOME_MASKED];
    rate_centi = upsets == 0 ? 0 : masked * 10000 / upsets;
    for (int target = 0; target < TARGET_COUNT; target++) begin
      int unsigned count;
      count = 0;
      for (int kind = 0; kind < OUTCOME_COUNT; kind++) count += classify_outcomes[target][kind];
      $display("CLASSIFY-TARGET %s upsets=%0d masked=%0d rollback=%0d full_reset=%0d corruption=%0d hang=%0d",
               classify_target_name(classify_target_e'(target)), count,
               classify_outcomes[target][OUTCOME_MASKED],
               classify_outcomes[target][OUTCOME_ROLLBACK],
               classify_outcomes[target][OUTCOME_FULL_RESET],
               classify_outcomes[target][OUTCOME_CORRUPTION],
               classify_outcomes[target][OUTCOME_HANG]);
    end
    $display("CLASSIFY-MASKED quiet=%0d outvoted=%0d resync=%0d lane_reset=%0d", classify_quiet,
             classify_outvoted, classify_resynced, classify_lane_reset);
    $display("CLASSIFICATION upsets=%0d masked=%0d rate=%0d.%02d%% rollback=%0d full_reset=%0d corruption=%0d hang=%0d",
             upsets, masked, rate_centi / 100, rate_centi % 100, total[OUTCOME_ROLLBACK],
             total[OUTCOME_FULL_RESET], total[OUTCOME_CORRUPTION], total[OUTCOME_HANG]);
    $display("CLASSIFY-MEMORY beats=%0d mismatches=%0d", classify_memory_beats,
             classify_memory_errors);
    expect_true("upsets applied", upsets != 0);
    expect_true("memory images compared", classify_memory_beats != 0);
    expect_true($sformatf("%0d%% of upsets masked without rollback", CLASSIFY_RATE_MIN),
                masked * 100 >= upsets * CLASSIFY_RATE_MIN);
    expect_equal("upsets with data corruption", 64'(total[OUTCOME_CORRUPTION]), 0);
  endtask

  // TEST TABLE
  task automatic run_classify_test(input string name, output logic found);
    found = 1'b1;
    case (name)
      "classify": test_classify();
      default: found = 1'b0;
    endcase
  endtask
