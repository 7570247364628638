  // SHARED SRAM ERRORS
  // A line is stored, upset in the SRAM while the lanes wait, and read back.
  localparam logic [AXI_ADDR_W-1:0] SRAM_UPSET_ADDR = SRAM_BASE + 48'h1_0480;

  task automatic wait_script_step(input int unsigned retired);
    wait (g_lane[0].u_core.retired >= retired && g_lane[1].u_core.retired >= retired &&
          g_lane[2].u_core.retired >= retired);
    @(negedge clk);
  endtask

  // Lane 0 R beats by position in their burst, and SRAM_UE records as the controller posts them
  int unsigned ue_beat_at[$];
  int unsigned ue_beat_index[$];
  int unsigned ue_record_at[$];
  int unsigned ue_beat_count;

  initial ue_beat_count = 0;

  always @(posedge clk) begin
    if (!rst_ni || lane_reset_o[0]) begin
      ue_beat_count = 0;
    end else if (lane_rvalid_o[0] && lane_rready_i[0]) begin
      if (lane_rresp_o[0] == RESP_SLVERR) begin
        ue_beat_at.push_back(cycle);
        ue_beat_index.push_back(ue_beat_count);
      end
      ue_beat_count = lane_rlast_o[0] ? 0 : ue_beat_count + 1;
    end
    for (int slot = 0; slot < SRAM_EVENT_SLOTS; slot++)
      if (u_dut.sram_events.valid[slot] &&
          u_dut.sram_events.event_rec[slot].kind == EVT_SRAM_UE)
        ue_record_at.push_back(cycle);
  end

  function automatic int unsigned sram_slverrs();
    return g_lane[0].u_core.slverr_reads + g_lane[0].u_core.slverr_writes;
  endfunction

  task automatic read_sram_counters(output logic [APB_DATA_W-1:0] access_ce,
                                    output logic [APB_DATA_W-1:0] access_ue,
                                    output logic [APB_DATA_W-1:0] patrol_ce,
                                    output logic [APB_DATA_W-1:0] patrol_ue);
    reg_read(REG_CNT_SRAM_CE, access_ce);
    reg_read(REG_CNT_SRAM_UE, access_ue);
    reg_read(REG_CNT_PATROL_CE, patrol_ce);
    reg_read(REG_CNT_PATROL_UE, patrol_ue);
  endtask

  // Code bits 128 to 135 are check bits c0 to c7 at positions 1 to 128, and 136 is c8, which a
  // single error reports at position 0.
  task automatic test_sram_correct_on_read(input int unsigned code_bit = 10);
    logic [7:0] position;
    logic [APB_DATA_W-1:0] access_ce;
    logic [APB_DATA_W-1:0] access_ue;
    logic [APB_DATA_W-1:0] patrol_ce;
    logic [APB_DATA_W-1:0] patrol_ue;
    logic [APB_DATA_W-1:0] info;
    logic original;
    if (code_bit < 128) position = 8'(data_position(code_bit));
    else if (code_bit == 136) position = 8'd0;
    else position = 8'd1 << (code_bit - 128);
    start_system(3'b111);
    wait_script_step(2);
    original = sram_bit(SRAM_UPSET_ADDR, code_bit);
    sram_flip(SRAM_UPSET_ADDR, code_bit);
    finish_traffic(3'b111);
    expect_equal("SLVERR seen by the lanes", 64'(sram_slverrs()), 0);
    expect_equal("upset bit written back corrected", 64'(sram_bit(SRAM_UPSET_ADDR, code_bit)),
                 64'(original));
    read_sram_counters(access_ce, access_ue, patrol_ce, patrol_ue);
    expect_true("one correction counted", access_ce + patrol_ce >= 1 && access_ce + patrol_ce <= 2);
    expect_equal("no uncorrectable error counted", 64'(access_ue + patrol_ue), 0);
    reg_read(REG_IRQ_STATUS, info);
    expect_true("IRQ_STATUS SRAM_CE", info[IRQ_SRAM_CE]);
    reg_read(REG_LAST_EVENT_INFO, info);
    expect_true("LAST_EVENT_INFO type SRAM_CE or PATROL_CE",
                info[4:0] == EVT_SRAM_CE || info[4:0] == EVT_PATROL_CE);
    expect_equal("LAST_EVENT_INFO syndrome {p, position}", 64'(info[24:16]),
                 64'({1'b1, position}));
    expect_clean_counters();
  endtask

  task automatic test_sram_uncorrectable();
    logic [APB_DATA_W-1:0] access_ce;
    logic [APB_DATA_W-1:0] access_ue;
    logic [APB_DATA_W-1:0] patrol_ce;
    logic [APB_DATA_W-1:0] patrol_ue;
    logic [APB_DATA_W-1:0] info;
    logic first;
    logic second;
    start_system(3'b111);
    wait_script_step(2);
    sram_flip(SRAM_UPSET_ADDR, 10);
    sram_flip(SRAM_UPSET_ADDR, 77);
    first  = sram_bit(SRAM_UPSET_ADDR, 10);
    second = sram_bit(SRAM_UPSET_ADDR, 77);
    finish_traffic(3'b111);
    expect_true("SLVERR seen by the lanes", sram_slverrs() != 0);

    // The upset codeword is the first beat of a 4-beat load, and only that beat fails.
    $display("INFO lane 0 SLVERR beats at cycles %p, positions %p, SRAM_UE records at %p",
             ue_beat_at, ue_beat_index, ue_record_at);
    expect_equal("lane 0 SLVERR beats", 64'(ue_beat_index.size()), 1);
    if (ue_beat_index.size() == 1)
      expect_equal("position of the SLVERR beat in its burst", 64'(ue_beat_index[0]), 0);
    expect_equal("SRAM_UE records", 64'(ue_record_at.size()), 1);
    expect_true("uncorrectable codeword left as it was",
                sram_bit(SRAM_UPSET_ADDR, 10) == first && sram_bit(SRAM_UPSET_ADDR, 77) == second);
    read_sram_counters(access_ce, access_ue, patrol_ce, patrol_ue);
    expect_true("uncorrectable error counted", access_ue + patrol_ue >= 1);
    expect_equal("no correction counted", 64'(access_ce + patrol_ce), 0);
    reg_read(REG_IRQ_STATUS, info);
    expect_true("IRQ_STATUS SRAM_UE", info[IRQ_SRAM_UE]);
    expect_clean_counters();
  endtask

  // Three flips at positions 136, 17 and 2 (data bits 127 and 11, check bit c1) give p = 1 and a
  // position of 155, beyond the code, so the read is refused like a double error.
  task automatic test_sram_position_ue();
    localparam int unsigned FLIPS = 3;
    localparam int unsigned FLIP_BITS[FLIPS] = '{127, 11, 129};
    logic [APB_DATA_W-1:0] access_ce;
    logic [APB_DATA_W-1:0] access_ue;
    logic [APB_DATA_W-1:0] patrol_ce;
    logic [APB_DATA_W-1:0] patrol_ue;
    logic [APB_DATA_W-1:0] info;
    logic [FLIPS-1:0]      flipped;
    start_system(3'b111);
    wait_script_step(2);
    for (int flip = 0; flip < FLIPS; flip++) begin
      sram_flip(SRAM_UPSET_ADDR, FLIP_BITS[flip]);
      flipped[flip] = sram_bit(SRAM_UPSET_ADDR, FLIP_BITS[flip]);
    end
    finish_traffic(3'b111);
    expect_true("SLVERR seen by the lanes", sram_slverrs() != 0);
    for (int flip = 0; flip < FLIPS; flip++)
      expect_equal("uncorrectable codeword left as it was",
                   64'(sram_bit(SRAM_UPSET_ADDR, FLIP_BITS[flip])), 64'(flipped[flip]));
    read_sram_counters(access_ce, access_ue, patrol_ce, patrol_ue);
    expect_true("uncorrectable error counted", access_ue + patrol_ue >= 1);
    expect_equal("no correction counted", 64'(access_ce + patrol_ce), 0);
    reg_read(REG_LAST_EVENT_INFO, info);
    expect_equal("LAST_EVENT_INFO syndrome {p, position}", 64'(info[24:16]), 64'({1'b1, 8'd155}));
    expect_clean_counters();
  endtask

  // A double error in codeword 0 and a single error in codeword 1 of one row: the patrol read of
  // the row posts MBU and does not write it back, so the single error stays in place. At the
  // 64-cycle floor a patrol pass over a bank's 2,048 rows takes 131,072 cycles.
  task automatic test_sram_mbu_with_ue();
    localparam logic [AXI_ADDR_W-1:0] SECOND_WORD = SRAM_UPSET_ADDR + 48'h10;
    logic [APB_DATA_W-1:0] mbu;
    logic [APB_DATA_W-1:0] access_ce;
    logic [APB_DATA_W-1:0] access_ue;
    logic [APB_DATA_W-1:0] patrol_ce;
    logic [APB_DATA_W-1:0] patrol_ue;
    logic                  single;
    int unsigned           waited;
    start_system(3'b111);
    reg_write(REG_SCRUB_INTERVAL, 32'd64);
    wait_script_step(2);
    sram_flip(SRAM_UPSET_ADDR, 10);
    sram_flip(SRAM_UPSET_ADDR, 77);
    sram_flip(SECOND_WORD, 20);
    single = sram_bit(SECOND_WORD, 20);
    finish_traffic(3'b111);
    expect_true("SLVERR seen by the lanes", sram_slverrs() != 0);
    waited = 0;
    do begin
      repeat (1000) @(negedge clk);
      waited += 1000;
      reg_read(REG_CNT_MBU, mbu);
    end while (mbu == 0 && waited < 150_000);
    expect_true("MBU counted by the patrol", mbu != 0);
    expect_equal("single error not written back", 64'(sram_bit(SECOND_WORD, 20)), 64'(single));
    read_sram_counters(access_ce, access_ue, patrol_ce, patrol_ue);
    expect_true("uncorrectable error counted", access_ue + patrol_ue >= 1);
    expect_clean_counters();
  endtask

  // Two bits flipped in bytes 8 to 15, then bytes 0 to 7 are written: the write is refused
  // and the codeword keeps its raw bits. A full write afterwards replaces it.
  task automatic test_sram_partial_on_ue();
    logic [APB_DATA_W-1:0] access_ce;
    logic [APB_DATA_W-1:0] access_ue;
    logic [APB_DATA_W-1:0] patrol_ce;
    logic [APB_DATA_W-1:0] patrol_ue;
    logic [ECC_CODE_W-1:0] raw_before;
    logic [ECC_CODE_W-1:0] raw_after;
    start_system(3'b111);
    wait_script_step(2);
    sram_flip(SRAM_UPSET_ADDR, 70);
    sram_flip(SRAM_UPSET_ADDR, 101);
    for (int b = 0; b < ECC_CODE_W; b++) raw_before[b] = sram_bit(SRAM_UPSET_ADDR, b);
    wait_script_step(5);
    for (int b = 0; b < ECC_CODE_W; b++) raw_after[b] = sram_bit(SRAM_UPSET_ADDR, b);
    expect_equal("codeword raw bits after the refused partial write", 64'(raw_after ^ raw_before),
                 0);
    expect_equal("refused partial write seen by the lanes", 64'(g_lane[0].u_core.slverr_writes),
                 1);
    finish_traffic(3'b111);
    expect_equal("read of the uncorrectable codeword refused", 64'(g_lane[0].u_core.slverr_reads),
                 1);
    read_sram_counters(access_ce, access_ue, patrol_ce, patrol_ue);
    expect_true("partial write and read counted as SRAM_UE", access_ue >= 2);
    expect_clean_counters();
  endtask

  // SYSTEM AREA
  // A lane write to the last 16 bytes of the window, which lie in the system area, answers
  // SLVERR and leaves both codewords there as they were.
  task automatic test_system_area_write();
    localparam logic [AXI_ADDR_W-1:0] LAST_BEAT = SRAM_BASE + AXI_ADDR_W'(SRAM_BYTES - 16);
    logic [1:0][ECC_CODE_W-1:0] raw_before;
    logic [1:0][ECC_CODE_W-1:0] raw_after;
    script_op(0, OP_DELAY, 0, 0, 0, 0, 16'd4000);
    script_op(1, OP_NC_STORE, 4'd1, LAST_BEAT, 0, 3'd4, 0);
    script_op(2, OP_FENCE, 0, 0, 0, 0, 0);
    start_system(3'b111);
    for (int word = 0; word < 2; word++)
      for (int b = 0; b < ECC_CODE_W; b++)
        raw_before[word][b] = sram_bit(LAST_BEAT + AXI_ADDR_W'(word * 8), b);
    expect_equal("no SLVERR before the first read", 64'(g_lane[0].u_core.slverr_writes), 0);
    finish_traffic(3'b111);
    for (int word = 0; word < 2; word++)
      for (int b = 0; b < ECC_CODE_W; b++)
        raw_after[word][b] = sram_bit(LAST_BEAT + AXI_ADDR_W'(word * 8), b);
    expect_true("system-area codewords kept by the refused write", raw_after == raw_before);
    expect_equal("SLVERR for the system-area write", 64'(g_lane[0].u_core.slverr_writes), 1);
    expect_clean_counters();
  endtask

  // UNCORRECTABLE SRAM QUEUE ENTRIES
  // Two bits of the checked field are flipped in the entry that waits next behind the head of one
  // SRAM controller queue. Queues are numbered as in their QUEUE_UE event.
  localparam int unsigned QUEUE_AR = 0;
  localparam int unsigned QUEUE_AW = 3;
  localparam int unsigned QUEUE_W = 4;
  localparam int unsigned QUEUE_AR_TABLE = 9;
  localparam logic [AXI_ADDR_W-1:0] QUEUE_AREA = SRAM_BASE + 48'h2_8000;
  localparam logic [AXI_ADDR_W-1:0] QUEUE_READ_AREA = SRAM_BASE + 48'h3_0000;
  localparam int unsigned QUEUE_BURSTS = 8;
  localparam int unsigned QUEUE_SLOT_W = 256;
  localparam int unsigned QUEUE_FIND_LIMIT = 20_000;
  localparam int unsigned QUEUE_FAULT_LIMIT = 2_000;

  typedef struct packed {
    axi_ax_t ax;
    logic [ORDER_IDX_W-1:0] tag;
  } queue_ax_entry_t;

  function automatic int unsigned queue_count(input int unsigned queue);
    case (queue)
      QUEUE_AR: return 32'(u_dut.u_sram_ctrl.u_read_pipe.u_ar_queue.pointers_q.count);
      QUEUE_AW: return 32'(u_dut.u_sram_ctrl.u_write_merge.u_aw_queue.pointers_q.count);
      default: return 32'(u_dut.u_sram_ctrl.u_write_merge.u_w_queue.pointers_q.count);
    endcase
  endfunction

  function automatic int unsigned queue_next_slot(input int unsigned queue);
    case (queue)
      QUEUE_AR: return 32'(u_dut.u_sram_ctrl.u_read_pipe.u_ar_queue.pointers_q.read_ptr);
      QUEUE_AW: return 32'(u_dut.u_sram_ctrl.u_write_merge.u_aw_queue.pointers_q.read_ptr);
      default: return 32'(u_dut.u_sram_ctrl.u_write_merge.u_w_queue.pointers_q.read_ptr);
    endcase
  endfunction

  function automatic logic [QUEUE_SLOT_W-1:0] queue_slot(input int unsigned queue,
                                                         input int unsigned slot);
    case (queue)
      QUEUE_AR: return QUEUE_SLOT_W'(u_dut.u_sram_ctrl.u_read_pipe.u_ar_queue.g_slots.slot_q[slot]);
      QUEUE_AW: return QUEUE_SLOT_W'(u_dut.u_sram_ctrl.u_write_merge.u_aw_queue.g_slots.slot_q[slot]);
      default: return QUEUE_SLOT_W'(u_dut.u_sram_ctrl.u_write_merge.u_w_queue.g_slots.slot_q[slot]);
    endcase
  endfunction

  task automatic queue_flip(input int unsigned queue, input int unsigned slot,
                            input int unsigned bit_index);
    case (queue)
      QUEUE_AR:
        u_dut.u_sram_ctrl.u_read_pipe.u_ar_queue.g_slots.slot_q[slot][bit_index] =
            ~u_dut.u_sram_ctrl.u_read_pipe.u_ar_queue.g_slots.slot_q[slot][bit_index];
      QUEUE_AW:
        u_dut.u_sram_ctrl.u_write_merge.u_aw_queue.g_slots.slot_q[slot][bit_index] =
            ~u_dut.u_sram_ctrl.u_write_merge.u_aw_queue.g_slots.slot_q[slot][bit_index];
      default:
        u_dut.u_sram_ctrl.u_write_merge.u_w_queue.g_slots.slot_q[slot][bit_index] =
            ~u_dut.u_sram_ctrl.u_write_merge.u_w_queue.g_slots.slot_q[slot][bit_index];
    endcase
  endtask

  // Waits for an entry behind the head, flips two bits of its checked field and returns the entry
  // as it was.
  task automatic queue_upset(input int unsigned queue, output logic found,
                             output logic [QUEUE_SLOT_W-1:0] entry);
    int unsigned checked;
    int unsigned start;
    int unsigned slot;
    int unsigned first;
    int unsigned second;
    checked = (queue == QUEUE_W) ? AXI_STRB_W + 1 : $bits(queue_ax_entry_t);
    start = cycle;
    found = 1'b0;
    entry = '0;
    while (!found && cycle < start + QUEUE_FIND_LIMIT) begin
      @(negedge clk);
      if (queue_count(queue) >= 2) found = 1'b1;
    end
    expect_true($sformatf("queue %0d held an entry behind its head within %0d cycles", queue,
                          QUEUE_FIND_LIMIT), found);
    if (!found) return;
    slot = queue_next_slot(queue);
    entry = queue_slot(queue, slot);
    first = $urandom % checked;
    second = (first + 1 + $urandom % (checked - 1)) % checked;
    queue_flip(queue, slot, first);
    queue_flip(queue, slot, second);
    $display("INFO cycle=%0d queue %0d slot %0d bits %0d and %0d flipped, %0d entries", cycle,
             queue, slot, first, second, queue_count(queue));
  endtask

  // Lane 0 responses while a queue test watches
  logic queue_watch = 1'b0;
  int unsigned queue_r_beats[AXI_IDS];
  int unsigned queue_b_errors;
  logic [AXI_ID_W-1:0] queue_b_error_id;

  always @(posedge clk) begin
    if (queue_watch && lane_rvalid_o[0] && lane_rready_i[0])
      queue_r_beats[lane_rid_o[0]] <= queue_r_beats[lane_rid_o[0]] + 1;
    if (queue_watch && lane_bvalid_o[0] && lane_bready_i[0] && lane_bresp_o[0] != RESP_OKAY) begin
      queue_b_errors <= queue_b_errors + 1;
      queue_b_error_id <= lane_bid_o[0];
    end
  end

  task automatic queue_watch_start();
    for (int id = 0; id < AXI_IDS; id++) queue_r_beats[id] = 0;
    queue_b_errors = 0;
    queue_b_error_id = '0;
    queue_watch = 1'b1;
  endtask

  task automatic queue_expect_record(input int unsigned queue);
    int unsigned found;
    logic [AXI_ADDR_W-1:0] addr;
    logic [ECC_SYND_W-1:0] syndrome;
    ev_find_records(EVT_QUEUE_UE, found, addr, syndrome);
    expect_equal("QUEUE_UE records", 64'(found), 1);
    expect_equal("QUEUE_UE queue number", 64'(addr), 64'(queue));
    expect_equal("QUEUE_UE syndrome", 64'(syndrome), 0);
  endtask

  // Each burst i has ID i + 1 and takes its data from register i + 1, so every beat is unique.
  task automatic load_queue_script(input int unsigned queue);
    int unsigned op;
    logic [AXI_LEN_W-1:0] len;
    len = (queue == QUEUE_W || queue == QUEUE_AR_TABLE) ? 8'd15 : 8'd3;
    op = 0;
    script_op(op++, OP_DELAY, 0, 0, 0, 0, 16'd600);
    for (int unsigned burst = 0; burst < QUEUE_BURSTS; burst++) begin
      // Reads of other rows keep the row pipeline busy, so W beats wait in their queue
      if (queue == QUEUE_W)
        script_op(op++, OP_NC_LOAD, 4'(9 + burst % 7), QUEUE_READ_AREA + AXI_ADDR_W'(burst * 1024),
                  len, 3'd4, 0);
      script_store(op++, 4'(1 + burst), QUEUE_AREA + AXI_ADDR_W'(burst * 1024), len, 3'd4,
                   4'(1 + burst));
    end
    script_op(op++, OP_FENCE, 0, 0, 0, 0, 0);
    script_op(op++, OP_DELAY, 0, 0, 0, 0, 16'd300);
    for (int unsigned burst = 0; burst < QUEUE_BURSTS; burst++)
      script_op(op++, OP_NC_LOAD, 4'(1 + burst), QUEUE_AREA + AXI_ADDR_W'(burst * 1024), len, 3'd4,
                0);
    script_op(op++, OP_FENCE, 0, 0, 0, 0, 0);
    script_op(op++, OP_DELAY, 0, 0, 0, 0, 16'd300);
  endtask

  // The lanes come back through a supervisor reset and run their program again from the start
  task automatic queue_supervisor_restart();
    lanetime_enable = 1'b0;
    supervisor_reset(12);
    repeat (40) @(negedge clk);
    lanetime_enable = 1'b1;
    restart_checked = 1'b0;
    reg_write(REG_LANE_OFFSET, 32'(lane_offset));
    wait_running(3'b111);
    finish_traffic(3'b111);
    for (int lane = 0; lane < LANES; lane++)
      expect_equal($sformatf("lane %0d stray responses", lane), 64'(lane_strays(lane)), 0);
    expect_lockstep(3'b111);
    expect_equal("two-rail fault indication after the restart", 64'(sup_fault_o), 64'(RAIL_HEALTHY));
  endtask

  // AR or AW: the lost request is not performed, nothing behind it is served, and the full-reset
  // request follows at once.
  task automatic test_queue_lost(input int unsigned queue);
    logic found;
    logic [QUEUE_SLOT_W-1:0] entry;
    queue_ax_entry_t lost;
    int unsigned position;
    int unsigned flipped_at;
    sram_row_t initial_rows[QUEUE_BURSTS];
    load_queue_script(queue);
    start_system(3'b111);
    for (int unsigned burst = 0; burst < QUEUE_BURSTS; burst++)
      initial_rows[burst] = row_at(QUEUE_AREA + AXI_ADDR_W'(burst * 1024));
    if (queue == QUEUE_AR) wait_retired(3'b111, QUEUE_BURSTS + 2, 40_000);
    queue_watch_start();
    queue_upset(queue, found, entry);
    if (!found) return;
    flipped_at = cycle;
    lost = queue_ax_entry_t'(entry[$bits(queue_ax_entry_t)-1:0]);
    position = int'(lost.ax.id) - 1;
    $display("INFO lost request id=%0d addr=%h", lost.ax.id, lost.ax.addr);
    expect_true("lost request is one of the script's bursts",
                position < QUEUE_BURSTS &&
                lost.ax.addr == QUEUE_AREA + AXI_ADDR_W'(position * 1024));
    u_scoreboard.sram_queue_upset(queue, '0);

    wait (sup_fault_o == RAIL_FAULT || cycle > flipped_at + QUEUE_FAULT_LIMIT);
    expect_true($sformatf("full-reset request within %0d cycles", QUEUE_FAULT_LIMIT),
                sup_fault_o == RAIL_FAULT);
    $display("INFO full-reset request %0d cycles after the flip", cycle - flipped_at);
    expect_full_reset_stop(3'b111);
    queue_watch = 1'b0;
    expect_equal("rollbacks seen at the lane ports", 64'(seq_rollbacks), 0);

    // Older requests done, the lost one and every younger one not
    for (int unsigned burst = 0; burst < QUEUE_BURSTS; burst++) begin
      if (queue == QUEUE_AR) begin
        expect_equal($sformatf("R beats of read %0d (lost read %0d)", burst, position),
                     64'(queue_r_beats[1+burst]), 64'(burst < position ? 4 : 0));
      end else begin
        expect_equal($sformatf("row of write %0d changed (lost write %0d)", burst, position),
                     64'(row_at(QUEUE_AREA + AXI_ADDR_W'(burst * 1024)) != initial_rows[burst]),
                     64'(burst < position));
      end
    end
    queue_expect_record(queue);
    queue_supervisor_restart();
  endtask

  // W: the beat writes no byte, its burst answers SLVERR, and the rollback it asks for puts the
  // memory back to the commit.
  task automatic test_queue_w();
    logic found;
    logic [QUEUE_SLOT_W-1:0] entry;
    logic [AXI_DATA_W-1:0] data;
    int position;
    int unsigned flipped_at;
    logic [APB_DATA_W-1:0] value;
    load_queue_script(QUEUE_W);
    start_system(3'b111);
    queue_watch_start();

    // The write pipeline keeps up with the lanes, so the undo-log hand-off is held off to make W
    // beats wait in their queue. The log checker requires the hand-off to be always ready, so
    // assertions are off while it is held.
    flipped_at = cycle;
    while (queue_count(QUEUE_W) == 0 && cycle < flipped_at + QUEUE_FIND_LIMIT) @(negedge clk);
    $assertoff;
    force u_dut.undo_handoff.ready = 1'b0;
    queue_upset(QUEUE_W, found, entry);
    repeat (4) @(negedge clk);
    release u_dut.undo_handoff.ready;
    repeat (4) @(negedge clk);
    $asserton;
    if (!found) return;
    flipped_at = cycle;
    data = entry[AXI_STRB_W+1+:AXI_DATA_W];
    position = -1;
    for (int burst = 0; burst < QUEUE_BURSTS; burst++)
      if (data[63:0] == (g_lane[0].u_core.regs[1+burst] ^ 64'(g_lane[0].u_core.serial_next)))
        position = burst;
    $display("INFO refused beat data=%h of write %0d", data, position);
    expect_true("refused beat belongs to one of the script's bursts", position >= 0);
    u_scoreboard.sram_queue_upset(QUEUE_W, data);

    wait (queue_b_errors != 0 || cycle > flipped_at + QUEUE_FAULT_LIMIT);
    expect_equal("SLVERR B responses", 64'(queue_b_errors), 1);
    expect_equal("ID of the SLVERR B", 64'(queue_b_error_id), 64'(1 + position));

    // The refused data is in no codeword of its burst's rows
    for (int row = 0; row < 4; row++) begin
      sram_row_t raw;
      raw = row_at(QUEUE_AREA + AXI_ADDR_W'(position * 1024 + row * ROW_BYTES));
      for (int word = 0; word < ROW_WORDS; word++) begin
        logic [AXI_DATA_W-1:0] stored;
        for (int b = 0; b < AXI_DATA_W; b++) stored[b] = raw[b*ROW_WORDS+word];
        expect_true($sformatf("refused beat not in row %0d codeword %0d", row, word),
                    stored != data);
      end
    end

    wait_sequence_or_fault(60_000);
    expect_true("the refused beat's rollback", seq_last_rollback && sup_fault_o == RAIL_HEALTHY);
    queue_watch = 1'b0;
    reg_read(REG_STATUS, value);
    expect_true("STATUS no full-reset request", !value[STATUS_FULL_RESET_BIT]);
    expect_equal("two-rail fault indication", 64'(sup_fault_o), 64'(RAIL_HEALTHY));
    reg_expect("CNT_ROLLBACK", REG_CNT_ROLLBACK, 1);
    queue_expect_record(QUEUE_W);
    if (!seq_last_rollback || sup_fault_o != RAIL_HEALTHY) return;
    finish_traffic(3'b111);
    expect_lockstep(3'b111);
    expect_equal("two-rail fault indication at the end", 64'(sup_fault_o), 64'(RAIL_HEALTHY));
  endtask

  // ROUTER AR TABLE ENTRIES
  // The script's 16-beat reads fill the SRAM AR queue, so later reads wait in the router's AR
  // table or in its issue register. Bits are flipped either in the table entry of the oldest read
  // not yet started, or in the issue register while the SRAM holds its AR back. Older reads are
  // still open at the upset.
  localparam int unsigned TABLE_ENTRY_W = ECC_CHECK_W + $bits(axi_ax_t);
  localparam int unsigned TABLE_BEATS = 16;

  function automatic int unsigned oldest_waiting_read(input logic [ORDER_ENTRIES-1:0] waiting);
    int unsigned oldest_entry;
    oldest_entry = 0;
    for (int candidate = 0; candidate < ORDER_ENTRIES; candidate++) begin
      logic oldest;
      oldest = waiting[candidate];
      for (int other = 0; other < ORDER_ENTRIES; other++)
        if (waiting[other] && u_dut.u_resp_merge.rd_older[other][candidate]) oldest = 1'b0;
      if (oldest) oldest_entry = 32'(candidate);
    end
    return oldest_entry;
  endfunction

  task automatic table_upset(input int unsigned bits, input logic held, output logic found,
                             output axi_ax_t ar);
    int unsigned start;
    int unsigned entry;
    int unsigned first;
    int unsigned second;
    int unsigned open_reads;
    logic [ORDER_ENTRIES-1:0] open_sram;
    logic [ORDER_ENTRIES-1:0] waiting;
    logic held_before;
    int unsigned min_open;
    min_open = held ? 2 : 2 + $urandom % 5;
    start = cycle;
    found = 1'b0;
    held_before = 1'b0;
    entry = 0;
    ar = '0;
    while (!found && cycle < start + QUEUE_FIND_LIMIT) begin
      logic held_now;
      @(negedge clk);
      open_sram = u_dut.u_resp_merge.rd_valid & ~u_dut.u_resp_merge.rd_device;
      waiting = open_sram & ~u_dut.u_resp_merge.rd_started;
      open_reads = $countones(open_sram);
      held_now = u_dut.u_router.u_ar_table.issue_q.valid && !u_dut.sram.ar_ready;
      // The held AR must have been presented in the cycle before the flip as well.
      if (held) found = held_now && held_before && open_reads >= min_open;
      else found = (waiting != '0) && open_reads >= min_open;
      held_before = held_now;
    end
    expect_true($sformatf("an SRAM read waited %s within %0d cycles",
                          held ? "in the issue register" : "in the AR table", QUEUE_FIND_LIMIT),
                found);
    if (!found) return;
    first = $urandom % TABLE_ENTRY_W;
    second = (first + 1 + $urandom % (TABLE_ENTRY_W - 1)) % TABLE_ENTRY_W;
    if (held) begin
      entry = 32'(u_dut.u_router.u_ar_table.issue_q.tag);
      ar = axi_ax_t'(u_dut.u_router.u_ar_table.issue_entry_q[$bits(axi_ax_t)-1:0]);
      u_dut.u_router.u_ar_table.issue_entry_q[first] =
          ~u_dut.u_router.u_ar_table.issue_entry_q[first];
      if (bits == 2)
        u_dut.u_router.u_ar_table.issue_entry_q[second] =
            ~u_dut.u_router.u_ar_table.issue_entry_q[second];
    end else begin
      entry = oldest_waiting_read(waiting);
      ar = axi_ax_t'(u_dut.u_router.u_ar_table.entry_q[entry][$bits(axi_ax_t)-1:0]);
      u_dut.u_router.u_ar_table.entry_q[entry][first] =
          ~u_dut.u_router.u_ar_table.entry_q[entry][first];
      if (bits == 2)
        u_dut.u_router.u_ar_table.entry_q[entry][second] =
            ~u_dut.u_router.u_ar_table.entry_q[entry][second];
    end
    $display("INFO cycle=%0d %s of order entry %0d id=%0d addr=%h, %0d bit(s) flipped (%0d, %0d), %0d SRAM reads open",
             cycle, held ? "issue register" : "AR table entry", entry, ar.id, ar.addr, bits, first,
             second, open_reads);
  endtask

  // Two bits: the read is never performed, no later read starts, QUEUE_UE 9 and the full-reset
  // request follow, and a supervisor reset brings the lanes back.
  task automatic test_table_lost(input logic held);
    logic found;
    axi_ax_t lost;
    int unsigned position;
    int unsigned flipped_at;
    load_queue_script(QUEUE_AR_TABLE);
    start_system(3'b111);
    wait_retired(3'b111, QUEUE_BURSTS + 2, 40_000);
    queue_watch_start();
    table_upset(2, held, found, lost);
    if (!found) return;
    flipped_at = cycle;
    position = int'(lost.id) - 1;
    expect_true("lost read is one of the script's bursts",
                position < QUEUE_BURSTS && lost.addr == QUEUE_AREA + AXI_ADDR_W'(position * 1024));
    u_scoreboard.sram_queue_upset(QUEUE_AR_TABLE, '0);

    wait (sup_fault_o == RAIL_FAULT || cycle > flipped_at + QUEUE_FAULT_LIMIT);
    expect_true($sformatf("full-reset request within %0d cycles", QUEUE_FAULT_LIMIT),
                sup_fault_o == RAIL_FAULT);
    $display("INFO full-reset request %0d cycles after the flip", cycle - flipped_at);
    expect_full_reset_stop(3'b111);
    queue_watch = 1'b0;
    expect_equal("rollbacks seen at the lane ports", 64'(seq_rollbacks), 0);
    for (int unsigned burst = 0; burst < QUEUE_BURSTS; burst++)
      expect_equal($sformatf("R beats of read %0d (lost read %0d)", burst, position),
                   64'(queue_r_beats[1+burst]), 64'(burst < position ? TABLE_BEATS : 0));
    queue_expect_record(QUEUE_AR_TABLE);
    queue_supervisor_restart();
  endtask

  // One bit: corrected on the way out, every read as the model predicts, and only the router's
  // corrected-copy flag shows it.
  task automatic test_table_corrected();
    logic found;
    axi_ax_t upset;
    int unsigned records;
    logic [AXI_ADDR_W-1:0] addr;
    logic [ECC_SYND_W-1:0] syndrome;
    logic [APB_DATA_W-1:0] value;
    load_queue_script(QUEUE_AR_TABLE);
    start_system(3'b111);
    wait_retired(3'b111, QUEUE_BURSTS + 2, 40_000);
    reg_expect("CNT_TMR_CORRECTED before the upset", REG_CNT_TMR_CORRECTED, 0);
    queue_watch_start();
    table_upset(1, 1'b0, found, upset);
    if (!found) return;
    expect_true("upset read is one of the script's bursts",
                int'(upset.id) >= 1 && int'(upset.id) <= QUEUE_BURSTS &&
                upset.addr == QUEUE_AREA + AXI_ADDR_W'(int'(upset.id) - 1) * 1024);
    finish_traffic(3'b111);
    queue_watch = 1'b0;
    for (int unsigned burst = 0; burst < QUEUE_BURSTS; burst++)
      expect_equal($sformatf("R beats of read %0d", burst), 64'(queue_r_beats[1+burst]),
                   64'(TABLE_BEATS));
    reg_read(REG_STATUS, value);
    expect_true("STATUS no full-reset request", !value[STATUS_FULL_RESET_BIT]);
    ev_find_records(EVT_QUEUE_UE, records, addr, syndrome);
    expect_equal("QUEUE_UE records", 64'(records), 0);
    if (records != 0) $display("INFO QUEUE_UE record of queue %0d, syndrome %0d", addr, syndrome);
    reg_read(REG_CNT_TMR_CORRECTED, value);
    expect_true("CNT_TMR_CORRECTED counts the correction", value >= 1);
    ev_find_recent(EVT_TMR_CORRECTED, AXI_ADDR_W'(1), 16, found);
    expect_true("TMR_CORRECTED record of the router among the last 16 in the ring", found);
    expect_lockstep(3'b111);
    expect_clean_counters();
  endtask


  // PATH OF AN AR TABLE ENTRY
  // Two bits of one SRAM read are flipped in one cycle of its way through the router: the cycle
  // its table entry is written, its first cycle in the table, the cycle the merge starts it, its
  // first cycle in the issue register with the SRAM controller holding it back, a later such
  // cycle, the cycle the controller takes it, and the cycle after, when only its table entry is
  // left. The cycle the controller takes it can be the read's first in the issue register. The
  // outcome each rule of the specification gives is checked, and the reference model and the
  // scoreboard judge every R beat that reaches the lanes.
  typedef enum int unsigned {
    PATH_WRITE,
    PATH_TABLE,
    PATH_START,
    PATH_ISSUE,
    PATH_HELD,
    PATH_TAKEN,
    PATH_AFTER
  } table_path_e;

  function automatic int unsigned open_sram_reads();
    return $countones(u_dut.u_resp_merge.rd_valid & ~u_dut.u_resp_merge.rd_device);
  endfunction

  task automatic table_flip_entry(input int unsigned entry, input int unsigned first,
                                  input int unsigned second);
    u_dut.u_router.u_ar_table.entry_q[entry][first] =
        ~u_dut.u_router.u_ar_table.entry_q[entry][first];
    u_dut.u_router.u_ar_table.entry_q[entry][second] =
        ~u_dut.u_router.u_ar_table.entry_q[entry][second];
  endtask

  task automatic table_flip_issue(input int unsigned first, input int unsigned second);
    u_dut.u_router.u_ar_table.issue_entry_q[first] =
        ~u_dut.u_router.u_ar_table.issue_entry_q[first];
    u_dut.u_router.u_ar_table.issue_entry_q[second] =
        ~u_dut.u_router.u_ar_table.issue_entry_q[second];
  endtask

  // Waits for the cycle of the path, flips two bits there before the clock edge and tells whether
  // the controller takes the read's AR in that cycle.
  task automatic table_path_upset(input table_path_e where, output logic found,
                                  output axi_ax_t ar, output logic taken_now);
    int unsigned start;
    int unsigned first;
    int unsigned second;
    int unsigned entry;
    logic [ORDER_IDX_W-1:0] last_written;
    logic [ORDER_IDX_W-1:0] last_started;
    logic [ORDER_IDX_W-1:0] last_taken;
    logic written_before;
    logic started_before;
    logic taken_before;
    logic held_before;
    start = cycle;
    found = 1'b0;
    taken_now = 1'b0;
    entry = 0;
    ar = '0;
    written_before = 1'b0;
    started_before = 1'b0;
    taken_before = 1'b0;
    held_before = 1'b0;
    last_written = '0;
    last_started = '0;
    last_taken = '0;
    first = $urandom % TABLE_ENTRY_W;
    second = (first + 1 + $urandom % (TABLE_ENTRY_W - 1)) % TABLE_ENTRY_W;
    while (!found && cycle < start + QUEUE_FIND_LIMIT) begin
      logic writing;
      logic starting;
      logic issued;
      logic taking;
      logic enough;
      @(negedge clk);
      writing = u_dut.order.rd_alloc_valid && u_dut.order.rd_alloc_ready &&
          u_dut.order.rd_alloc_dest == DEST_SRAM;
      starting = u_dut.order.sram_rd_start_valid && u_dut.order.sram_rd_start_ack;
      issued = u_dut.sram.ar_valid;
      taking = issued && u_dut.sram.ar_ready;
      // Older reads are still open, so the read waits behind them
      enough = open_sram_reads() >= 2;
      taken_now = taking;
      unique case (where)
        PATH_WRITE: begin
          found = writing && enough;
          entry = 32'(u_dut.order.rd_alloc_idx);
        end
        PATH_TABLE: begin
          found = written_before && enough && !(starting &&
                                                u_dut.order.sram_rd_start_idx == last_written);
          entry = 32'(last_written);
        end
        PATH_START: begin
          found = starting && enough;
          entry = 32'(u_dut.order.sram_rd_start_idx);
        end
        PATH_ISSUE: begin
          found = started_before && issued && !taking && u_dut.sram.ar_tag == last_started;
          entry = 32'(last_started);
        end
        PATH_HELD: begin
          found = held_before && issued && !taking && enough;
          entry = 32'(u_dut.sram.ar_tag);
        end
        PATH_TAKEN: begin
          found = taking && enough;
          entry = 32'(u_dut.sram.ar_tag);
        end
        default: begin
          found = taken_before && enough;
          entry = 32'(last_taken);
        end
      endcase
      if (found) begin
        // A read being written is taken from the vote, the others from their table entry
        if (where == PATH_WRITE) ar = u_dut.u_router.table_payload;
        else ar = axi_ax_t'(u_dut.u_router.u_ar_table.entry_q[entry][$bits(axi_ax_t)-1:0]);
        if (where inside {PATH_ISSUE, PATH_HELD, PATH_TAKEN}) table_flip_issue(first, second);
        else table_flip_entry(entry, first, second);
      end
      written_before = writing;
      last_written = u_dut.order.rd_alloc_idx;
      started_before = starting;
      last_started = u_dut.order.sram_rd_start_idx;
      taken_before = taking;
      last_taken = u_dut.sram.ar_tag;
      held_before = issued && !taking;
    end
    expect_true($sformatf("path cycle %s reached within %0d cycles", where.name(),
                          QUEUE_FIND_LIMIT), found);
    if (!found) return;
    $display("INFO cycle=%0d %s: order entry %0d id=%0d addr=%h, bits %0d and %0d flipped, %0d SRAM reads open, AR taken in this cycle %0b",
             cycle, where.name(), entry, ar.id, ar.addr, first, second, open_sram_reads(),
             taken_now);
  endtask

  task automatic test_table_path(input table_path_e where);
    logic found;
    axi_ax_t upset;
    logic taken_now;
    logic lost;
    int unsigned position;
    int unsigned flipped_at;
    int unsigned records;
    logic [AXI_ADDR_W-1:0] addr;
    logic [ECC_SYND_W-1:0] syndrome;
    logic [APB_DATA_W-1:0] value;
    load_queue_script(QUEUE_AR_TABLE);
    start_system(3'b111);
    wait_retired(3'b111, QUEUE_BURSTS + 2, 40_000);
    queue_watch_start();
    table_path_upset(where, found, upset, taken_now);
    if (!found) return;
    flipped_at = cycle;
    position = int'(upset.id) - 1;
    expect_true("upset read is one of the script's bursts",
                position < QUEUE_BURSTS && upset.addr == QUEUE_AREA + AXI_ADDR_W'(position * 1024));

    // The write replaces the flipped bits, a started read has left the table, and an AR taken in
    // the flip cycle comes from the table copy. Every other cycle loses the read.
    lost = where inside {PATH_TABLE, PATH_START, PATH_HELD} || (where == PATH_ISSUE && !taken_now);
    if (lost) begin
      u_scoreboard.sram_queue_upset(QUEUE_AR_TABLE, '0);
      wait (sup_fault_o == RAIL_FAULT || cycle > flipped_at + QUEUE_FAULT_LIMIT);
      expect_true($sformatf("full-reset request within %0d cycles", QUEUE_FAULT_LIMIT),
                  sup_fault_o == RAIL_FAULT);
      expect_full_reset_stop(3'b111);
      queue_watch = 1'b0;
      expect_equal("R beats of the lost read", 64'(queue_r_beats[1+position]), 0);
      for (int unsigned burst = 0; burst < QUEUE_BURSTS; burst++)
        expect_true($sformatf("read %0d whole or not performed", burst),
                    queue_r_beats[1+burst] == TABLE_BEATS || queue_r_beats[1+burst] == 0);
      queue_expect_record(QUEUE_AR_TABLE);
      queue_supervisor_restart();
      return;
    end

    finish_traffic(3'b111);
    queue_watch = 1'b0;
    for (int unsigned burst = 0; burst < QUEUE_BURSTS; burst++)
      expect_equal($sformatf("R beats of read %0d", burst), 64'(queue_r_beats[1+burst]),
                   64'(TABLE_BEATS));
    reg_read(REG_STATUS, value);
    expect_true("STATUS no full-reset request", !value[STATUS_FULL_RESET_BIT]);
    ev_find_records(EVT_QUEUE_UE, records, addr, syndrome);
    expect_equal("QUEUE_UE records", 64'(records), 0);
    if (records != 0) $display("INFO QUEUE_UE record of queue %0d, syndrome %0d", addr, syndrome);
    if (where inside {PATH_ISSUE, PATH_TAKEN}) begin
      ev_find_recent(EVT_TMR_CORRECTED, AXI_ADDR_W'(1), 16, found);
      expect_true("TMR_CORRECTED record of the router among the last 16 in the ring", found);
    end
    expect_lockstep(3'b111);
    expect_clean_counters();
  endtask


  // PATROL AGAINST A LANE WRITE
  // The patrol runs at its shortest interval. One codeword of a row holds a single-bit upset, and a
  // lane writes the row at a swept distance from the patrol's visit: the whole line, a few bytes of
  // the upset codeword, or a few bytes of the next codeword. The patrol is found from upsets
  // planted in rows spread over one bank, and its visits are then taken as one row of the bank
  // every interval, upward. Each case is judged from the row as it changes, cycle by cycle, from
  // the SRAM event counters and from the reference model's memory.
  localparam logic [3:0] OP_NC_STORE_ORDERED = 4'd13;
  localparam int unsigned RACE_INTERVAL = SCRUB_INTERVAL_MIN;
  localparam int unsigned RACE_ROWS = SRAM_BYTES / (ROW_BYTES * SRAM_BANKS);  // rows of one bank
  localparam int unsigned RACE_PASS = RACE_ROWS * RACE_INTERVAL;
  localparam int unsigned RACE_PROBES = 32;
  localparam int unsigned RACE_PROBE_STEP = RACE_ROWS / RACE_PROBES;
  localparam int unsigned RACE_PROBE_BIT = 5;
  localparam int RACE_EARLIEST = -24;  // lane row write minus patrol write-back, in cycles
  localparam int RACE_LATEST = 8;
  localparam int unsigned RACE_STEPS = RACE_LATEST - RACE_EARLIEST + 1;
  localparam int unsigned RACE_KINDS = 3;
  localparam int unsigned RACE_CASES = RACE_KINDS * RACE_STEPS;
  localparam int unsigned RACE_ROW_STEP = 10;  // rows between the rows of two cases
  localparam int unsigned RACE_SLACK = 4;  // cycles a patrol write-back may move from its due time
  localparam logic [15:0] RACE_HOLD = 16'hffff;  // a delay that the test ends
  localparam int unsigned RACE_FIRST_OP = 4;  // ops 0 to 3 wait and time the lanes
  localparam int unsigned RACE_DONE_OP = RACE_FIRST_OP + 3 * RACE_CASES;
  localparam int unsigned RACE_PIPE = 3;  // takes this close share the row pipeline
  localparam int RACE_NO_GAP = 100000;

  typedef enum int unsigned {
    RACE_FULL,
    RACE_SAME,
    RACE_OTHER
  } race_kind_e;

  typedef enum int unsigned {
    RACE_CLEAN,  // lane write first, and the patrol found no error
    RACE_FOUND,  // lane write first, and the patrol found the error
    RACE_AFTER  // lane write after the patrol write-back
  } race_class_e;

  typedef struct {
    race_kind_e kind;
    int unsigned row;
    int unsigned due;  // cycle of the patrol write-back
    int distance;  // lane row write minus due
    logic patrol_ce;
    race_class_e order;
    int take_gap;  // patrol take minus lane take, in cycles
    int read_gap;  // lane row write minus the patrol's bank read, in cycles
  } race_result_t;

  logic race_watch;
  int unsigned race_bank;
  int unsigned race_row;
  sram_row_t race_last;
  int unsigned race_change_at[$];
  sram_row_t race_change_before[$];
  sram_row_t race_change_after[$];

  initial race_watch = 1'b0;

  always @(negedge clk) begin
    if (race_watch) begin
      sram_row_t now;
      now = sram_row(race_bank, race_row);
      if (now != race_last) begin
        race_change_at.push_back(cycle);
        race_change_before.push_back(race_last);
        race_change_after.push_back(now);
        race_last = now;
      end
    end
  end

  // Row operations of the watched row as the SRAM controller's row pipeline takes them, and the
  // patrol's bank reads of the row
  int unsigned race_patrol_take_at[$];
  int unsigned race_lane_take_at[$];
  int unsigned race_patrol_read_at[$];

  always @(posedge clk) begin
    if (race_watch) begin
      automatic logic [SRAM_ROW_ADDR_W-1:0] watched = SRAM_ROW_ADDR_W'(race_row * SRAM_BANKS +
                                                                        race_bank);
      if (u_dut.u_sram_ctrl.cand_take[cv_row_pkg::CAND_SCRUB] &&
          u_dut.u_sram_ctrl.scrub_row_addr == watched)
        race_patrol_take_at.push_back(cycle);
      if (u_dut.u_sram_ctrl.cand_take[cv_row_pkg::CAND_LANE] &&
          u_dut.u_sram_ctrl.lane_ctrl.row_addr == watched)
        race_lane_take_at.push_back(cycle);
      if (u_dut.u_sram_ctrl.row_grant && u_dut.u_sram_ctrl.row_scrub &&
          u_dut.u_sram_ctrl.row_addr == watched)
        race_patrol_read_at.push_back(cycle);
    end
  end

  task automatic race_watch_row(input int unsigned bank, input int unsigned row);
    race_bank = bank;
    race_row = row;
    race_last = sram_row(bank, row);
    race_change_at.delete();
    race_change_before.delete();
    race_change_after.delete();
    race_patrol_take_at.delete();
    race_lane_take_at.delete();
    race_patrol_read_at.delete();
    race_watch = 1'b1;
  endtask

  function automatic logic [AXI_ADDR_W-1:0] race_addr(input int unsigned bank, input int unsigned row,
                                                       input int unsigned word);
    return SRAM_BASE + AXI_ADDR_W'(row * ROW_BYTES * SRAM_BANKS + bank * ROW_BYTES +
                                   word * ECC_DATA_W / 8);
  endfunction

  // For codeword k, decoded holds the syndrome in bits 16k + 8 to 16k and the result in bits
  // 16k + 10 and 16k + 9 (0 clean, 1 corrected, 2 uncorrectable). Returns the bytes that differ
  // from the model's memory.
  function automatic int race_decode(input sram_row_t value, input logic [AXI_ADDR_W-1:0] addr,
                                     output longint unsigned decoded);
    logic [9*64-1:0] wide;
    longint unsigned phys[9];
    logic [AXI_ADDR_W-1:0] offset;
    wide = (9 * 64)'(value);
    for (int part = 0; part < 9; part++) phys[part] = wide[part*64+:64];
    offset = addr - SRAM_BASE;
    return cv_ref_pkg::cv_ref_dpi_row_now(u_scoreboard.model, longint'(offset), phys, decoded);
  endfunction

  function automatic int unsigned race_class(input longint unsigned decoded, input int unsigned word);
    return int'(decoded[16*word+9+:2]);
  endfunction

  // The row against the model: every byte as expected, and no error left but the ones allowed
  function automatic void race_expect_row(input string what, input int unsigned bank,
                                          input int unsigned row, input logic [3:0] may_hold);
    longint unsigned decoded;
    int differ;
    differ = race_decode(sram_row(bank, row), race_addr(bank, row, 0), decoded);
    expect_equal($sformatf("%s: bytes unlike the model's memory", what), 64'(differ), 0);
    for (int word = 0; word < ROW_WORDS; word++) begin
      if (may_hold[word])
        expect_true($sformatf("%s: codeword %0d clean or correctable", what, word),
                    race_class(decoded, word) <= 1);
      else
        expect_equal($sformatf("%s: codeword %0d clean", what, word),
                     64'(race_class(decoded, word)), 0);
    end
  endfunction

  task automatic race_imm(input int unsigned op, input logic [15:0] imm);
    g_lane[0].u_core.script[op].imm = imm;
    g_lane[1].u_core.script[op].imm = imm;
    g_lane[2].u_core.script[op].imm = imm;
  endtask

  task automatic race_store(input int unsigned op, input logic [AXI_ADDR_W-1:0] addr,
                            input logic [AXI_LEN_W-1:0] len, input logic [AXI_SIZE_W-1:0] size,
                            input logic [3:0] source);
    for (int lane = 0; lane < LANES; lane++) begin
      case (lane)
        0: begin
          g_lane[0].u_core.script[op].addr = addr;
          g_lane[0].u_core.script[op].len = len;
          g_lane[0].u_core.script[op].size = size;
          g_lane[0].u_core.script[op].rt = source;
        end
        1: g_lane[1].u_core.script[op] = g_lane[0].u_core.script[op];
        default: g_lane[2].u_core.script[op] = g_lane[0].u_core.script[op];
      endcase
    end
  endtask

  // Lane 0 waits inside a held delay, and the others, which started it up to 3 cycles later, too.
  task automatic race_at_delay(input int unsigned op);
    while (!(g_lane[0].u_core.pc == 64'(op) && g_lane[0].u_core.delay_count >= 8)) @(negedge clk);
  endtask

  // Each lane ends the delay once it has counted to the new limit, so the lanes keep their offsets.
  // Lane 0 then counts `more` further cycles.
  task automatic race_release(input int unsigned op, input int unsigned more);
    race_at_delay(op);
    race_imm(op, 16'(g_lane[0].u_core.delay_count + more));
  endtask

  // Counters are read and then cleared by a write.
  task automatic race_counters(output logic [APB_DATA_W-1:0] access_ce,
                               output logic [APB_DATA_W-1:0] patrol_ce);
    logic [APB_DATA_W-1:0] access_ue;
    logic [APB_DATA_W-1:0] patrol_ue;
    logic [APB_DATA_W-1:0] mbu;
    read_sram_counters(access_ce, access_ue, patrol_ce, patrol_ue);
    reg_read(REG_CNT_MBU, mbu);
    for (logic [APB_ADDR_W-1:0] addr = REG_CNT_SRAM_CE; addr <= REG_CNT_MBU; addr += 4)
      reg_write(addr, 0);
    expect_equal("CNT_SRAM_UE", 64'(access_ue), 0);
    expect_equal("CNT_PATROL_UE", 64'(patrol_ue), 0);
    expect_equal("CNT_MBU", 64'(mbu), 0);
  endtask

  task automatic load_race_script();
    int unsigned op;
    op = 0;
    script_op(op++, OP_DELAY, 0, 0, 0, 0, RACE_HOLD);
    script_op(op++, OP_DELAY, 0, 0, 0, 0, RACE_HOLD);
    script_op(op++, OP_NC_STORE, 4'd1, SRAM_BASE, 8'd3, 3'd4, 0);
    script_op(op++, OP_FENCE, 0, 0, 0, 0, 0);
    for (int unsigned index = 0; index < RACE_CASES; index++) begin
      script_op(op++, OP_DELAY, 0, 0, 0, 0, RACE_HOLD);
      script_op(op++, OP_NC_STORE, 4'(index % AXI_IDS), SRAM_BASE, 8'd0, 3'd4, 0);
      script_op(op++, OP_FENCE, 0, 0, 0, 0, 0);
    end
    for (int unsigned hold = 0; hold < 3; hold++) script_op(op++, OP_DELAY, 0, 0, 0, 0, RACE_HOLD);
    for (int unsigned index = 0; index < RACE_CASES; index++)
      script_op(op++, OP_NC_LOAD, 4'(index % AXI_IDS), SRAM_BASE, 8'd3, 3'd4, 0);
    script_op(op++, OP_FENCE, 0, 0, 0, 0, 0);
  endtask

  // Probe upsets in every 64th row of the bank: the first two the patrol corrects give its row
  // and phase, and the rest are taken out again.
  task automatic race_find_patrol(input int unsigned bank, output int unsigned row,
                                  output int unsigned due);
    int unsigned found[$];
    int unsigned found_at[$];
    logic [RACE_PROBES-1:0] planted;
    logic original[RACE_PROBES];
    int unsigned start;
    int unsigned next;
    logic [APB_DATA_W-1:0] access_ce;
    logic [APB_DATA_W-1:0] patrol_ce;
    for (int probe = 0; probe < RACE_PROBES; probe++) begin
      logic [AXI_ADDR_W-1:0] addr;
      addr = race_addr(bank, probe * RACE_PROBE_STEP, ROW_WORDS - 1);
      original[probe] = sram_bit(addr, RACE_PROBE_BIT);
      sram_flip(addr, RACE_PROBE_BIT);
    end
    planted = '1;
    start = cycle;
    while (found.size() < 2 && cycle < start + 3 * RACE_PROBE_STEP * RACE_INTERVAL) begin
      @(negedge clk);
      for (int probe = 0; probe < RACE_PROBES; probe++) begin
        if (planted[probe] &&
            sram_bit(race_addr(bank, probe * RACE_PROBE_STEP, ROW_WORDS - 1), RACE_PROBE_BIT) ==
            original[probe]) begin
          planted[probe] = 1'b0;
          found.push_back(probe * RACE_PROBE_STEP);
          found_at.push_back(cycle);
        end
      end
    end
    for (int probe = 0; probe < RACE_PROBES; probe++)
      if (planted[probe])
        sram_flip(race_addr(bank, probe * RACE_PROBE_STEP, ROW_WORDS - 1), RACE_PROBE_BIT);
    expect_equal("probe rows the patrol corrected", 64'(found.size()), 2);
    if (found.size() < 2) begin
      row = 0;
      due = 0;
      return;
    end
    $display("INFO patrol corrected probe rows %0d and %0d of bank %0d at cycles %0d and %0d",
             found[0], found[1], bank, found_at[0], found_at[1]);
    next = (found[0] + RACE_PROBE_STEP) % RACE_ROWS;
    expect_equal("patrol walks the bank upward", 64'(found[1]), 64'(next));
    expect_equal("patrol reaches the next probe row after 64 intervals",
                 64'(found_at[1] - found_at[0]), 64'(RACE_PROBE_STEP * RACE_INTERVAL));
    race_counters(access_ce, patrol_ce);
    expect_equal("CNT_PATROL_CE after the probes", 64'(patrol_ce), 2);
    expect_equal("CNT_SRAM_CE after the probes", 64'(access_ce), 0);
    row = found[1];
    due = found_at[1];
  endtask

  task automatic test_patrol_lane_race();
    int unsigned bank;
    int unsigned word;
    int unsigned reference_row;
    int unsigned reference_due;
    int unsigned distance;
    int unsigned timing_row;
    int unsigned released_at;
    int latency;
    int kind_latency[RACE_KINDS];
    int unsigned latent;
    int unsigned last_due;
    race_result_t results[$];
    logic [APB_DATA_W-1:0] access_ce;
    logic [APB_DATA_W-1:0] patrol_ce;
    logic [AXI_ADDR_W-1:0] row_addrs[$];

    void'($urandom(seed));
    bank = $urandom_range(SRAM_BANKS - 1);
    word = $urandom_range(ROW_WORDS - 1);
    load_race_script();
    start_system(3'b111);
    reg_write(REG_SCRUB_INTERVAL, APB_DATA_W'(RACE_INTERVAL));
    reg_expect("SCRUB_INTERVAL", REG_SCRUB_INTERVAL, APB_DATA_W'(RACE_INTERVAL));
    race_counters(access_ce, patrol_ce);
    race_find_patrol(bank, reference_row, reference_due);
    if (errors != 0) return;

    // LANE TIMING
    // A whole-line write to a row half a pass from the patrol gives the cycles from the end of a
    // delay to the row write.
    timing_row = (reference_row + RACE_ROWS / 2) % RACE_ROWS;
    if (timing_row >= LANE_AREA_ROWS) timing_row -= RACE_PROBE_STEP / 2;
    race_store(2, race_addr(bank, timing_row, 0), 8'd3, 3'd4, 4'd1);
    race_release(0, 1);
    race_at_delay(1);
    race_watch_row(bank, timing_row);
    released_at = cycle;
    race_release(1, 20);
    while (race_change_at.size() == 0 && cycle < released_at + 2000) @(negedge clk);
    race_watch = 1'b0;
    expect_equal("timing write landed", 64'(race_change_at.size()), 1);
    if (race_change_at.size() == 0) return;
    latency = int'(race_change_at[0]) - int'(released_at) - 20;
    $display("INFO lane row write %0d cycles after the delay's end", latency);
    for (int kind = 0; kind < RACE_KINDS; kind++) kind_latency[kind] = latency;

    // RACES
    distance = 24;
    latent = 0;
    for (int unsigned index = 0; index < RACE_CASES; index++) begin
      race_kind_e kind;
      int target;
      int unsigned row;
      int unsigned due;
      int unsigned code_bit;
      int unsigned phys;
      int unsigned op;
      int more;
      logic original;
      logic [AXI_ADDR_W-1:0] upset_addr;
      int unsigned lane_writes;
      int unsigned fixes;
      int landed;
      int fixed;
      logic fixed_first;
      logic error_kept;
      longint unsigned decoded;
      race_result_t result;

      kind = race_kind_e'(index % RACE_KINDS);
      target = RACE_EARLIEST + int'(index / RACE_KINDS);
      while ((reference_row + distance) % RACE_ROWS >= LANE_AREA_ROWS ||
             (reference_row + distance) % RACE_ROWS == timing_row)
        distance += RACE_ROW_STEP;
      row = (reference_row + distance) % RACE_ROWS;
      due = reference_due + distance * RACE_INTERVAL;
      distance += RACE_ROW_STEP;
      code_bit = 64 + $urandom_range(ECC_CODE_W - 65);
      phys = code_bit * ROW_WORDS + word;
      upset_addr = race_addr(bank, row, word);
      op = RACE_FIRST_OP + 3 * index;
      case (kind)
        RACE_FULL: race_store(op + 1, race_addr(bank, row, 0), 8'd3, 3'd4, 4'(index));
        RACE_SAME: race_store(op + 1, upset_addr + 4, 8'd0, 3'd2, 4'(index));
        default: race_store(op + 1, race_addr(bank, row, (word + 1) % ROW_WORDS) + 8, 8'd0, 3'd3,
                            4'(index));
      endcase
      row_addrs.push_back(race_addr(bank, row, 0));

      race_at_delay(op);
      original = sram_bit(upset_addr, code_bit);
      sram_flip(upset_addr, code_bit);
      race_watch_row(bank, row);
      more = int'(due) + target - kind_latency[kind] - int'(cycle);
      expect_true($sformatf("case %0d placed ahead of its row write", index), more >= 4);
      race_imm(op, 16'(int'(g_lane[0].u_core.delay_count) + more));
      while (!(g_lane[0].u_core.pc > 64'(op + 2) && cycle >= due + RACE_INTERVAL)) @(negedge clk);
      race_watch = 1'b0;
      race_counters(access_ce, patrol_ce);

      // ROW HISTORY
      // A change that puts back the upset bit alone is a correction write-back, and any other
      // change is the lane write.
      lane_writes = 0;
      fixes = 0;
      landed = -1;
      fixed = -1;
      fixed_first = 1'b0;
      error_kept = 1'b0;
      foreach (race_change_at[change]) begin
        if ((race_change_before[change] ^ race_change_after[change]) == (sram_row_t'(1) << phys) &&
            race_change_after[change][phys] == original) begin
          fixes++;
          fixed = int'(race_change_at[change]);
          if (lane_writes == 0) fixed_first = 1'b1;
        end else begin
          lane_writes++;
          landed = int'(race_change_at[change]);
          void'(race_decode(race_change_after[change], upset_addr, decoded));
          error_kept = race_class(decoded, word) == 1;
        end
      end

      result.kind = kind;
      result.row = row;
      result.due = due;
      result.distance = landed - int'(due);
      result.patrol_ce = patrol_ce != 0;
      expect_equal($sformatf("case %0d row writes of the lane store", index), 64'(lane_writes), 1);
      expect_true($sformatf("case %0d at most one correction write-back", index), fixes <= 1);
      expect_true($sformatf("case %0d CNT_PATROL_CE 0 or 1", index), patrol_ce <= 1);
      if (kind == RACE_FULL)
        expect_equal($sformatf("case %0d CNT_SRAM_CE after a whole-line write", index),
                     64'(access_ce), 0);
      else
        expect_true($sformatf("case %0d CNT_SRAM_CE 0 or 1", index), access_ce <= 1);
      if (fixes != 0)
        expect_true($sformatf("case %0d patrol write-back at cycle %0d, due %0d", index, fixed,
                              due), fixed + int'(RACE_SLACK) >= int'(due) &&
                    fixed <= int'(due) + int'(RACE_SLACK));
      if (!fixed_first)
        expect_true($sformatf("case %0d lane write at %0d before the due write-back at %0d",
                              index, landed, due), landed <= int'(due) + int'(RACE_SLACK));
      if (kind != RACE_OTHER)
        expect_true($sformatf("case %0d written codeword clean after the lane write", index),
                    !error_kept);

      // A patrol that found no error read the row after the lane write had cleared it. For the
      // whole-line and same-codeword writes, one that found the error without writing back before
      // the lane write read the row between the lane write and its own write-back.
      if (fixed_first) begin
        result.order = RACE_AFTER;
        expect_equal($sformatf("case %0d PATROL_CE of a write-back before the lane write", index),
                     64'(patrol_ce), 1);
      end else if (error_kept) begin
        result.order = RACE_FOUND;
        expect_equal($sformatf("case %0d PATROL_CE of an error the lane write kept", index),
                     64'(patrol_ce), 1);
        if (fixes == 0) latent++;
      end else begin
        result.order = patrol_ce != 0 ? RACE_FOUND : RACE_CLEAN;
      end
      // SAME-ROW ORDER IN THE ROW PIPELINE
      // The lane write and the patrol are taken in one order and take effect in it. A patrol
      // taken behind the lane write reads the row the write leaves, so after a whole-line or
      // same-codeword write it has nothing to write back, also when it was taken before the
      // write had written the row.
      expect_equal($sformatf("case %0d lane write taken once", index),
                   64'(race_lane_take_at.size()), 1);
      expect_equal($sformatf("case %0d patrol of the row taken once", index),
                   64'(race_patrol_take_at.size()), 1);
      result.take_gap = RACE_NO_GAP;
      if (race_lane_take_at.size() == 1 && race_patrol_take_at.size() == 1) begin
        result.take_gap = int'(race_patrol_take_at[0]) - int'(race_lane_take_at[0]);
        if (result.take_gap > 0) begin
          expect_true($sformatf("case %0d no write-back ahead of the lane write taken first",
                                index), !fixed_first);
          if (kind != RACE_OTHER) begin
            expect_equal($sformatf("case %0d patrol behind the lane write writes nothing back",
                                   index), 64'(fixes), 0);
            expect_equal($sformatf("case %0d patrol behind the lane write posts no PATROL_CE",
                                   index), 64'(patrol_ce), 0);
          end
        end else if (fixes != 0) begin
          expect_true($sformatf("case %0d write-back of the patrol taken first lands first", index),
                      fixed_first);
        end
      end

      // No lane write lands after the patrol's bank read of the row and before the patrol's row
      // write stage has passed. The monitor sees a row write one cycle after it is made.
      result.read_gap = RACE_NO_GAP;
      if (race_patrol_read_at.size() == 1 && landed >= 0) begin
        int read;
        int window_end;
        read = int'(race_patrol_read_at[0]);
        window_end = fixes != 0 ? fixed - 1 : read + int'(RACE_PIPE);
        result.read_gap = landed - 1 - read;
        expect_true($sformatf("case %0d lane write at %0d between the patrol's bank read at %0d and %0d",
                              index, landed - 1, read, window_end),
                    !(landed - 1 > read && landed - 1 <= window_end));
      end
      expect_true($sformatf("case %0d patrol read the bank at most once", index),
                  race_patrol_read_at.size() <= 1);
      race_expect_row($sformatf("case %0d", index), bank, row,
                      (kind == RACE_OTHER && error_kept && fixes == 0) ? 4'(1 << word) : 4'h0);
      results.push_back(result);

      // The first case of each kind is far from the patrol and corrects the kind's latency, as a
      // single beat lands sooner than a whole line.
      if (index < RACE_KINDS) kind_latency[kind] += result.distance - target;
      $display("INFO case %0d %s row %0d aimed at %0d, lane write at %0d, write-back at %0d, %s, PATROL_CE %0d, SRAM_CE %0d, patrol taken %0d cycles after the lane write",
               index, kind.name(), row, target, result.distance,
               fixes != 0 ? fixed - int'(due) : 9999, result.order.name(), patrol_ce, access_ce,
               result.take_gap);
      last_due = due;
      if (errors > 8) return;
    end

    // SWEEP
    for (int kind = 0; kind < RACE_KINDS; kind++) begin
      race_kind_e kind_name;
      int unsigned count[3];
      int earliest[3];
      int latest[3];
      kind_name = race_kind_e'(kind);
      count = '{0, 0, 0};
      earliest = '{1000, 1000, 1000};
      latest = '{-1000, -1000, -1000};
      foreach (results[first]) begin
        if (results[first].kind != kind_name) continue;
        count[results[first].order]++;
        if (results[first].distance < earliest[results[first].order])
          earliest[results[first].order] = results[first].distance;
        if (results[first].distance > latest[results[first].order])
          latest[results[first].order] = results[first].distance;
        foreach (results[second])
          if (results[second].kind == kind_name &&
              results[second].distance > results[first].distance)
            expect_true($sformatf("%s: PATROL_CE at distance %0d but not at %0d",
                                  kind_name.name(), results[first].distance,
                                  results[second].distance),
                        !(results[first].patrol_ce && !results[second].patrol_ce));
      end
      $display("INFO %s lane write first with no PATROL_CE %0d (%0d to %0d), lane write first with PATROL_CE %0d (%0d to %0d), after the write-back %0d (%0d to %0d)",
               kind_name.name(), count[0], earliest[0], latest[0], count[1], earliest[1],
               latest[1], count[2], earliest[2], latest[2]);

      // The sweep must reach the patrol's row operation from both sides, in steps no wider than
      // the slack of the patrol's due time.
      expect_true($sformatf("%s: lane write after the patrol write-back", kind_name.name()),
                  count[RACE_AFTER] != 0);
      expect_true($sformatf("%s: lane write before the patrol write-back", kind_name.name()),
                  count[RACE_CLEAN] + count[RACE_FOUND] != 0);
      expect_true($sformatf("%s: lane writes on both sides of the patrol write-back within %0d cycles",
                            kind_name.name(), RACE_SLACK),
                  earliest[RACE_AFTER] - (latest[RACE_FOUND] > latest[RACE_CLEAN] ?
                                          latest[RACE_FOUND] : latest[RACE_CLEAN]) <=
                  int'(RACE_SLACK));

      // Same-row pairs in the pipeline at once: the patrol taken while the lane write had not
      // yet written its row, and the lane write taken while the patrol had not yet written back
      begin
        int unsigned patrol_behind;
        int unsigned lane_behind;
        string gaps;
        string reads;
        patrol_behind = 0;
        lane_behind = 0;
        gaps = "";
        reads = "";
        foreach (results[index])
          if (results[index].kind == kind_name && results[index].read_gap >= -8 &&
              results[index].read_gap <= 8)
            reads = {reads, $sformatf(" %0d", results[index].read_gap)};
        $display("INFO %s lane row write minus the patrol's bank read, near 0:%s", kind_name.name(),
                 reads);
        foreach (results[index]) begin
          if (results[index].kind != kind_name || results[index].take_gap == RACE_NO_GAP) continue;
          if (results[index].take_gap > 0 && results[index].take_gap <= int'(RACE_PIPE))
            patrol_behind++;
          if (results[index].take_gap < 0 && results[index].take_gap >= -int'(RACE_PIPE))
            lane_behind++;
          if (results[index].take_gap >= -8 && results[index].take_gap <= 8)
            gaps = {gaps, $sformatf(" %0d", results[index].take_gap)};
        end
        $display("INFO %s patrol taken within %0d cycles behind the lane write %0d, lane write within %0d cycles behind the patrol %0d, take gaps near 0:%s",
                 kind_name.name(), RACE_PIPE, patrol_behind, RACE_PIPE, lane_behind, gaps);
        expect_true($sformatf("%s: patrol taken while the lane write was in the row pipeline",
                              kind_name.name()), patrol_behind != 0);
        expect_true($sformatf("%s: lane write taken while the patrol was in the row pipeline",
                              kind_name.name()), lane_behind != 0);
      end
    end

    // NEXT PASS
    // Upsets left by a dropped write-back must be corrected at the next visit. Every other row was
    // found clean at the end of its case, so the pass is waited for only when an upset is left.
    $display("INFO %0d upsets left behind a dropped patrol write-back", latent);
    if (latent != 0) begin
      while (cycle < last_due + RACE_PASS + RACE_INTERVAL) @(negedge clk);
      race_counters(access_ce, patrol_ce);
      expect_equal("CNT_PATROL_CE of the next pass", 64'(patrol_ce), 64'(latent));
      expect_equal("CNT_SRAM_CE of the next pass", 64'(access_ce), 0);
      foreach (results[index])
        race_expect_row($sformatf("row %0d after the next pass", results[index].row), bank,
                        results[index].row, 4'h0);
    end

    // READ BACK
    foreach (row_addrs[index]) begin
      int unsigned op;
      op = RACE_DONE_OP + 3 + index;
      g_lane[0].u_core.script[op].addr = row_addrs[index];
      g_lane[1].u_core.script[op].addr = row_addrs[index];
      g_lane[2].u_core.script[op].addr = row_addrs[index];
    end
    while (!(g_lane[0].u_core.pc >= 64'(RACE_DONE_OP) && g_lane[0].u_core.delay_count >= 8))
      @(negedge clk);
    for (int unsigned op = int'(g_lane[0].u_core.pc) + 1; op < RACE_DONE_OP + 3; op++) race_imm(op, 0);
    race_release(int'(g_lane[0].u_core.pc), 20);
    finish_traffic(3'b111);
    race_counters(access_ce, patrol_ce);
    expect_equal("CNT_SRAM_CE of the read-back", 64'(access_ce), 0);
    expect_equal("CNT_PATROL_CE of the read-back", 64'(patrol_ce), 0);
    expect_equal("SLVERR seen by the lanes", 64'(sram_slverrs()), 0);
    expect_clean_counters();
  endtask

  // TWO LANE WRITES TO ONE ROW ON CONSECUTIVE CYCLES
  // Each case writes one row twice with ordered stores, which the lanes hand over on consecutive
  // cycles: two codewords, one codeword in overlapping bytes, a whole codeword and then part of
  // it, and part of a codeword and then all of it. A row holds no upset, a single-bit upset in the
  // codeword written first, or one in a codeword neither store writes. After the pair the row is
  // compared with the model's memory and read back, the undo log must hold two more rows, and a
  // rollback at the end must bring the lane area back to the boot checkpoint.
  localparam int unsigned PAIR_KINDS = 4;
  localparam int unsigned PAIR_UPSETS = 3;
  localparam int unsigned PAIR_CASES = PAIR_KINDS * PAIR_UPSETS;
  localparam int unsigned PAIR_OPS = 7;  // store, store, fence, delay, load, fence, delay
  localparam int unsigned PAIR_FIRST_OP = 1;
  localparam int unsigned PAIR_DELAY = 200;

  typedef enum int unsigned {
    PAIR_TWO_WORDS,
    PAIR_OVERLAP,
    PAIR_WHOLE_FIRST,
    PAIR_WHOLE_SECOND
  } pair_kind_e;

  typedef enum int unsigned {
    PAIR_CLEAN,
    PAIR_UPSET_WRITTEN,
    PAIR_UPSET_ASIDE
  } pair_upset_e;

  typedef struct {
    pair_kind_e kind;
    pair_upset_e upset;
    int unsigned row;  // row of the bank
    int unsigned first_word;
    int unsigned upset_word;
    int unsigned code_bit;
  } pair_case_t;

  logic pair_watch;
  int unsigned pair_aw_at[$];
  int unsigned pair_w_at[$];

  initial pair_watch = 1'b0;

  always @(posedge clk) begin
    if (pair_watch && lane_awvalid_i[0] && lane_awready_o[0]) pair_aw_at.push_back(cycle);
    if (pair_watch && lane_wvalid_i[0] && lane_wready_o[0]) pair_w_at.push_back(cycle);
  end

  function automatic int unsigned pair_log_count(input logic [APB_DATA_W-1:0] status);
    return int'(status[SEQ_STATUS_LOG_COUNT_LSB+:9]);
  endfunction

  // One beat, data from register source
  task automatic pair_store(input int unsigned index, input logic [AXI_ID_W-1:0] id,
                            input logic [AXI_ADDR_W-1:0] addr, input logic [AXI_SIZE_W-1:0] size,
                            input logic [3:0] source);
    script_op(index, OP_NC_STORE_ORDERED, id, addr, 8'd0, size, 0);
    g_lane[0].u_core.script[index].rt = source;
    g_lane[1].u_core.script[index].rt = source;
    g_lane[2].u_core.script[index].rt = source;
  endtask

  task automatic pair_script(input pair_case_t pair, input int unsigned bank, input int unsigned index,
                             inout int unsigned op);
    logic [AXI_ADDR_W-1:0] first;
    logic [AXI_ADDR_W-1:0] second_word;
    logic [AXI_ID_W-1:0] id;
    first = race_addr(bank, pair.row, pair.first_word);
    second_word = race_addr(bank, pair.row, (pair.first_word + 1) % ROW_WORDS);
    id = AXI_ID_W'(2 * index);
    case (pair.kind)
      PAIR_TWO_WORDS: begin
        pair_store(op++, id, first, 3'd3, 4'd1);
        pair_store(op++, id + 1, second_word + 8, 3'd3, 4'd2);
      end
      PAIR_OVERLAP: begin
        pair_store(op++, id, first, 3'd3, 4'd1);
        pair_store(op++, id + 1, first + 4, 3'd2, 4'd2);
      end
      PAIR_WHOLE_FIRST: begin
        pair_store(op++, id, first, 3'd4, 4'd1);
        pair_store(op++, id + 1, first + 8, 3'd2, 4'd2);
      end
      default: begin
        pair_store(op++, id, first + 12, 3'd2, 4'd1);
        pair_store(op++, id + 1, first, 3'd4, 4'd2);
      end
    endcase
    script_op(op++, OP_FENCE, 0, 0, 0, 0, 0);
    script_op(op++, OP_DELAY, 0, 0, 0, 0, 16'(PAIR_DELAY));
    script_op(op++, OP_NC_LOAD, id, race_addr(bank, pair.row, 0), 8'd3, 3'd4, 0);
    script_op(op++, OP_FENCE, 0, 0, 0, 0, 0);
    script_op(op++, OP_DELAY, 0, 0, 0, 0, 16'(PAIR_DELAY));
  endtask

  task automatic test_same_row_pair();
    pair_case_t pairs[PAIR_CASES];
    int unsigned op;
    int unsigned bank;
    int unsigned base_row;
    int unsigned rollbacks;
    int unsigned requested_at;
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] access_ce;
    logic [APB_DATA_W-1:0] patrol_ce;
    int unsigned log_before;
    int unsigned model_before;

    void'($urandom(seed));
    bank = $urandom_range(SRAM_BANKS - 1);
    base_row = $urandom_range(LANE_AREA_ROWS / 2);
    op = 0;
    script_op(op++, OP_DELAY, 0, 0, 0, 0, 16'd400);
    for (int unsigned index = 0; index < PAIR_CASES; index++) begin
      int unsigned pick;
      pairs[index].kind = pair_kind_e'(index % PAIR_KINDS);
      pairs[index].upset = pair_upset_e'(index / PAIR_KINDS);
      pairs[index].row = base_row + 3 * index;
      pairs[index].first_word = $urandom_range(ROW_WORDS - 1);

      // Aside: the codeword after the two that the stores may write
      pairs[index].upset_word = pairs[index].upset == PAIR_UPSET_ASIDE ?
          (pairs[index].first_word + 2) % ROW_WORDS : pairs[index].first_word;

      // Data bits 64 to 95 or a check bit, which no first store writes
      pick = $urandom_range(ECC_CHECK_W + 31);
      pairs[index].code_bit = pick < 32 ? 64 + pick : ECC_DATA_W + pick - 32;
      pair_script(pairs[index], bank, index, op);
    end
    pair_store(op++, 4'd1, race_addr(bank, base_row + 3 * PAIR_CASES, 0), 3'd4, 4'd1);
    pair_store(op++, 4'd2, race_addr(bank, base_row + 3 * PAIR_CASES + 1, 0), 3'd4, 4'd2);
    script_op(op++, OP_FENCE, 0, 0, 0, 0, 0);
    script_op(op++, OP_DELAY, 0, 0, 0, 0, 16'(PAIR_DELAY));
    script_op(op++, OP_DELAY, 0, 0, 0, 0, 16'd2000);

    // The patrol is slowed to its longest interval, so it does not correct an upset first.
    start_system(3'b111);
    reg_write(REG_SCRUB_INTERVAL, APB_DATA_W'(16'hffff));
    race_counters(access_ce, patrol_ce);
    expect_equal("CNT_SRAM_CE at the start", 64'(access_ce), 0);
    expect_equal("CNT_PATROL_CE at the start", 64'(patrol_ce), 0);
    reg_read(REG_SEQ_STATUS, status);
    log_before = pair_log_count(status);
    model_before = u_scoreboard.undo_entries();

    foreach (pairs[index]) begin
      int unsigned first_op;
      int unsigned row;
      logic upset_left;
      int unsigned lane_writes;
      logic upset_seen;
      longint unsigned decoded;
      pair_kind_e kind;
      pair_upset_e upset;
      string what;
      kind = pairs[index].kind;
      upset = pairs[index].upset;
      what = $sformatf("pair %0d (%s, %s)", index, kind.name(), upset.name());
      first_op = PAIR_FIRST_OP + PAIR_OPS * index;
      row = pairs[index].row;
      while (g_lane[0].u_core.pc != 64'(first_op - 1)) @(negedge clk);
      if (upset != PAIR_CLEAN)
        sram_flip(race_addr(bank, row, pairs[index].upset_word), pairs[index].code_bit);
      pair_aw_at.delete();
      pair_w_at.delete();
      pair_watch = 1'b1;
      race_watch_row(bank, row);

      // Stores handed over, responses back
      while (g_lane[0].u_core.pc != 64'(first_op + 3) || g_lane[0].u_core.delay_count < 8)
        @(negedge clk);
      pair_watch = 1'b0;
      race_watch = 1'b0;
      expect_equal($sformatf("%s AW handshakes", what), 64'(pair_aw_at.size()), 2);
      expect_equal($sformatf("%s W handshakes", what), 64'(pair_w_at.size()), 2);
      if (pair_aw_at.size() == 2 && pair_w_at.size() == 2) begin
        expect_equal($sformatf("%s AW handshakes on consecutive cycles", what),
                     64'(pair_aw_at[1] - pair_aw_at[0]), 1);
        expect_equal($sformatf("%s W handshakes on consecutive cycles", what),
                     64'(pair_w_at[1] - pair_w_at[0]), 1);
      end

      // Two row writes, the first onto the row with its upset still in place
      lane_writes = race_change_at.size();
      upset_seen = 1'b0;
      if (lane_writes != 0) begin
        void'(race_decode(race_change_before[0], race_addr(bank, row, 0), decoded));
        upset_seen = race_class(decoded, pairs[index].upset_word) == 1;
      end
      $display("INFO %s row writes at cycles %p, lane AW at %p, taken into the row pipeline at %p",
               what, race_change_at, pair_aw_at, race_lane_take_at);
      expect_equal($sformatf("%s row writes", what), 64'(lane_writes), 2);

      // The second write enters the row pipeline while the first has not written its row, so
      // it must take the row forwarded from the write stage.
      expect_equal($sformatf("%s lane writes taken into the row pipeline", what),
                   64'(race_lane_take_at.size()), 2);
      if (race_lane_take_at.size() == 2)
        expect_true($sformatf("%s second write taken %0d cycles after the first, within %0d",
                              what, race_lane_take_at[1] - race_lane_take_at[0], RACE_PIPE),
                    race_lane_take_at[1] - race_lane_take_at[0] <= RACE_PIPE);
      expect_equal($sformatf("%s upset in place at the first row write", what), 64'(upset_seen),
                   64'(pairs[index].upset != PAIR_CLEAN));
      reg_read(REG_SEQ_STATUS, status);
      expect_equal($sformatf("%s undo-log entries", what), 64'(pair_log_count(status) - log_before), 2);
      expect_equal($sformatf("%s undo-log entries of the model", what),
                   64'(u_scoreboard.undo_entries() - model_before), 2);
      log_before = pair_log_count(status);
      model_before = u_scoreboard.undo_entries();

      // The upset aside may be left for a later read
      void'(race_decode(sram_row(bank, row), race_addr(bank, row, 0), decoded));
      upset_left = pairs[index].upset == PAIR_UPSET_ASIDE &&
          race_class(decoded, pairs[index].upset_word) == 1;
      race_expect_row($sformatf("%s after the stores", what), bank, row,
                      upset_left ? 4'(1 << pairs[index].upset_word) : 4'h0);

      // Read back: a correction only where an upset was left
      while (g_lane[0].u_core.pc != 64'(first_op + 6) || g_lane[0].u_core.delay_count < 8)
        @(negedge clk);
      race_counters(access_ce, patrol_ce);
      expect_equal($sformatf("%s CNT_PATROL_CE", what), 64'(patrol_ce), 0);
      if (upset_left)
        expect_equal($sformatf("%s CNT_SRAM_CE of the read-back", what), 64'(access_ce), 1);
      else if (pairs[index].upset == PAIR_CLEAN)
        expect_equal($sformatf("%s CNT_SRAM_CE", what), 64'(access_ce), 0);
      else
        expect_true($sformatf("%s CNT_SRAM_CE 0 or 1", what), access_ce <= 1);
      race_expect_row($sformatf("%s after the read-back", what), bank, row, 4'h0);
    end

    // TWO ROWS
    // For comparison, two stores to neighbouring rows of the bank on consecutive cycles
    begin
      int unsigned first_op;
      sram_row_t old_rows[2];
      int landed[2];
      first_op = PAIR_FIRST_OP + PAIR_OPS * PAIR_CASES;
      old_rows[0] = sram_row(bank, base_row + 3 * PAIR_CASES);
      old_rows[1] = sram_row(bank, base_row + 3 * PAIR_CASES + 1);
      landed = '{-1, -1};
      pair_aw_at.delete();
      pair_watch = 1'b1;
      while (g_lane[0].u_core.pc != 64'(first_op + 3) || g_lane[0].u_core.delay_count < 8) begin
        @(negedge clk);
        for (int which = 0; which < 2; which++)
          if (landed[which] < 0 && sram_row(bank, base_row + 3 * PAIR_CASES + which) != old_rows[which])
            landed[which] = int'(cycle);
      end
      pair_watch = 1'b0;
      $display("INFO neighbouring rows: lane AW at %p, row writes at %0d and %0d", pair_aw_at,
               landed[0], landed[1]);
      expect_true("neighbouring rows written", landed[0] >= 0 && landed[1] >= 0);
    end

    // ROLLBACK
    // The log replays every pair's two old rows, newest first, back to the boot checkpoint.
    op = PAIR_FIRST_OP + PAIR_OPS * PAIR_CASES + 4;
    while (g_lane[0].u_core.pc != 64'(op) ||
           g_lane[0].u_core.delay_count < 8)
      @(negedge clk);
    rollbacks = seq_rollbacks;
    request_sequence(SEQ_CMD_ROLLBACK_BIT);
    requested_at = cycle;
    while (seq_rollbacks == rollbacks && cycle < requested_at + 40_000) @(negedge clk);
    expect_equal("rollbacks", 64'(seq_rollbacks - rollbacks), 1);
    for (int row = 0; row < 3 * PAIR_CASES + 2; row++)
      expect_equal($sformatf("row %0d back to zero codewords", base_row + row),
                   64'(sram_row(bank, base_row + row) != '0), 0);
    finish_traffic(3'b111);
    expect_equal("SLVERR seen by the lanes", 64'(sram_slverrs()), 0);
    expect_clean_counters();
  endtask



  // ROW STAGE DATA UPSETS
  // One data bit of a write is flipped in row stage 1, 2 or 3 of the SRAM controller while the
  // write is under way, in a written byte of a codeword that stage 3 re-encodes. The seed chooses
  // the stage, byte and bit. A lane's 8-byte store must write nothing, answer SLVERR and ask for a
  // rollback, which puts the memory back to the commit. A state word on its way to the spare slot
  // must be answered with an error, and the sequencer runs the state step again.
  localparam int unsigned QUEUE_ROW_DATA = 7;
  localparam logic [AXI_ADDR_W-1:0] ROW_UPSET_AREA = SRAM_BASE + 48'h2_c000;
  localparam int unsigned ROW_UPSET_STORES = 12;
  localparam int unsigned ROW_UPSET_FIND_LIMIT = 40_000;

  logic [AXI_DATA_W-1:0] row_beat_data;

  always @(posedge clk) begin
    if (u_dut.u_sram_ctrl.u_write_merge.beat_take)
      row_beat_data <= u_dut.u_sram_ctrl.u_write_merge.w_head.data;
  end

  function automatic logic row_stage_holds(input int unsigned stage, input cv_row_pkg::row_op_e kind);
    case (stage)
      0: return u_dut.u_sram_ctrl.u_row_pipe.u_control.s1_q.valid &&
                u_dut.u_sram_ctrl.u_row_pipe.u_control.s1_q.ctrl.kind == kind &&
                u_dut.u_sram_ctrl.u_row_pipe.u_control.s1_q.ctrl.encode != '0;
      1: return u_dut.u_sram_ctrl.u_row_pipe.u_control.s2_q.valid &&
                u_dut.u_sram_ctrl.u_row_pipe.u_control.s2_q.ctrl.kind == kind &&
                u_dut.u_sram_ctrl.u_row_pipe.u_control.s2_q.ctrl.encode != '0;
      default: return u_dut.u_sram_ctrl.u_row_pipe.u_control.s3_q.valid &&
                      u_dut.u_sram_ctrl.u_row_pipe.u_control.s3_q.ctrl.kind == kind &&
                      u_dut.u_sram_ctrl.u_row_pipe.u_control.pending_q != '0;
    endcase
  endfunction

  function automatic logic [cv_row_pkg::ROW_STRB_W-1:0] row_stage_strobes(input int unsigned stage);
    case (stage)
      0: return u_dut.u_sram_ctrl.u_row_pipe.u_control.strobes_q.s1;
      1: return u_dut.u_sram_ctrl.u_row_pipe.u_control.strobes_q.s2;
      default: return u_dut.u_sram_ctrl.u_row_pipe.u_control.strobes_q.s3;
    endcase
  endfunction

  // Flips one bit of a strobed byte in the stage and returns its byte position, or -1.
  function automatic int row_stage_flip(input int unsigned stage);
    logic [cv_row_pkg::ROW_STRB_W-1:0] strobes;
    int unsigned bytes[$];
    int unsigned position;
    int unsigned word;
    int unsigned data_bit;
    strobes = row_stage_strobes(stage);
    for (int unsigned b = 0; b < cv_row_pkg::ROW_STRB_W; b++) if (strobes[b]) bytes.push_back(b);
    if (bytes.size() == 0) return -1;
    position = bytes[$urandom % bytes.size()];
    word = position / cv_row_pkg::WORD_BYTES;
    data_bit = 8 * (position % cv_row_pkg::WORD_BYTES) + $urandom % 8;
    case (stage)
      0: u_dut.u_sram_ctrl.u_row_pipe.u_fetch.s1_data_q.data[word][data_bit] =
          ~u_dut.u_sram_ctrl.u_row_pipe.u_fetch.s1_data_q.data[word][data_bit];
      1: u_dut.u_sram_ctrl.u_row_pipe.u_fetch.s2_data_q.data[word][data_bit] =
          ~u_dut.u_sram_ctrl.u_row_pipe.u_fetch.s2_data_q.data[word][data_bit];
      default: u_dut.u_sram_ctrl.u_row_pipe.u_merge.s3_data_q.data[word][data_bit] =
          ~u_dut.u_sram_ctrl.u_row_pipe.u_merge.s3_data_q.data[word][data_bit];
    endcase
    return int'(position);
  endfunction

  task automatic load_row_upset_script();
    int unsigned op;
    op = 0;
    script_op(op++, OP_DELAY, 0, 0, 0, 0, 16'd600);
    for (int unsigned store = 0; store < ROW_UPSET_STORES; store++) begin
      int unsigned offset;
      offset = store * 64 + 8 * (store % 2);
      script_store(op++, 4'(1 + store), ROW_UPSET_AREA + AXI_ADDR_W'(offset), 8'd0, 3'd3,
                   4'(1 + store));
      script_op(op++, OP_FENCE, 0, 0, 0, 0, 0);
      script_op(op++, OP_DELAY, 0, 0, 0, 0, 16'd40);
    end
    for (int unsigned store = 0; store < ROW_UPSET_STORES; store++)
      script_op(op++, OP_NC_LOAD, 4'(1 + store), ROW_UPSET_AREA + AXI_ADDR_W'(store * 64), 8'd3,
                3'd4, 0);
    script_op(op++, OP_FENCE, 0, 0, 0, 0, 0);
    script_op(op++, OP_DELAY, 0, 0, 0, 0, 16'd300);
  endtask

  task automatic test_row_upset_lane();
    int unsigned stage;
    int unsigned start;
    int position;
    logic [APB_DATA_W-1:0] value;
    stage = $urandom % 3;
    load_row_upset_script();
    start_system(3'b111);
    queue_watch_start();
    start = cycle;
    position = -1;
    while (position < 0 && cycle < start + ROW_UPSET_FIND_LIMIT) begin
      @(negedge clk);
      if (row_stage_holds(stage, cv_row_pkg::OP_LANE_WRITE)) position = row_stage_flip(stage);
    end
    expect_true($sformatf("a lane store reached row stage %0d", stage + 1), position >= 0);
    if (position < 0) return;
    $display("INFO cycle=%0d row stage %0d byte %0d of a lane store flipped, beat data=%h", cycle,
             stage + 1, position, row_beat_data);
    u_scoreboard.sram_queue_upset(QUEUE_W, row_beat_data);
    start = cycle;
    wait (queue_b_errors != 0 || cycle > start + QUEUE_FAULT_LIMIT);
    expect_equal("SLVERR B responses", 64'(queue_b_errors), 1);
    wait_sequence_or_fault(60_000);
    expect_true("the lost store's rollback", seq_last_rollback && sup_fault_o == RAIL_HEALTHY);
    queue_watch = 1'b0;
    reg_read(REG_STATUS, value);
    expect_true("STATUS no full-reset request", !value[STATUS_FULL_RESET_BIT]);
    reg_expect("CNT_ROLLBACK", REG_CNT_ROLLBACK, 1);
    queue_expect_record(QUEUE_ROW_DATA);
    if (!seq_last_rollback || sup_fault_o != RAIL_HEALTHY) return;
    finish_traffic(3'b111);
    expect_lockstep(3'b111);
    expect_equal("two-rail fault indication at the end", 64'(sup_fault_o), 64'(RAIL_HEALTHY));
  endtask

  task automatic test_row_upset_word();
    int unsigned stage;
    int unsigned start;
    int position;
    stage = $urandom % 3;
    profile = PROFILE_SCRIPT;
    load_sram_script("sram_read");
    power_on_reset(10);
    configure_after_reset();
    start = cycle;
    position = -1;
    while (position < 0 && cycle < start + ROW_UPSET_FIND_LIMIT) begin
      @(negedge clk);
      // skip a seed-chosen number of state words, so the flip lands anywhere in the slot
      if (row_stage_holds(stage, cv_row_pkg::OP_WORD_WRITE) && ($urandom % 64 == 0))
        position = row_stage_flip(stage);
    end
    expect_true($sformatf("a state word reached row stage %0d", stage + 1), position >= 0);
    if (position < 0) return;
    $display("INFO cycle=%0d row stage %0d byte %0d of a state word flipped", cycle, stage + 1,
             position);
    u_scoreboard.sram_queue_upset(QUEUE_ROW_DATA, '0);
    wait_running(3'b111);
    expect_equal("two-rail fault indication after the boot checkpoint", 64'(sup_fault_o),
                 64'(RAIL_HEALTHY));
    expect_retry_records(PHASE_STATE);
    expect_equal("boot checkpoint committed, not rolled back", 64'(seq_last_rollback), 0);
    finish_traffic(3'b111);
    expect_lockstep(3'b111);
  endtask

  // SLOT ERRORS IN A RUNNING SYSTEM
  // The spec code of the event that a checkpoint-slot retry posts
  localparam logic [4:0] EVT_CODE_STEP_RETRY = 5'd28;
  localparam logic [AXI_ADDR_W-1:0] SLOT_RETRY_AREA = SRAM_BASE + 48'h3_0000;

  // Every state word that the SRAM controller drops posts QUEUE_UE with queue 7, and the words
  // chained behind it may add records. One retry posts one STEP_RETRY with the step's phase.
  task automatic expect_retry_records(input seq_phase_e phase);
    int unsigned found;
    logic [AXI_ADDR_W-1:0] addr;
    logic [ECC_SYND_W-1:0] syndrome;
    ev_find_records(EVT_QUEUE_UE, found, addr, syndrome);
    expect_true("QUEUE_UE records", found >= 1);
    expect_equal("QUEUE_UE queue number", 64'(addr), 64'(QUEUE_ROW_DATA));
    ev_find_records(EVT_CODE_STEP_RETRY, found, addr, syndrome);
    expect_equal("STEP_RETRY records", 64'(found), 1);
    expect_equal("STEP_RETRY phase", 64'(addr), 64'(phase));
    expect_equal("STEP_RETRY syndrome", 64'(syndrome), 0);
  endtask

  // The lanes write SRAM rows, and one device store when asked, then idle for a long time.
  task automatic load_slot_retry_script(input logic device_store);
    int unsigned op;
    op = 0;
    script_op(op++, OP_DELAY, 0, 0, 0, 0, 16'd600);
    if (device_store) script_op(op++, OP_DEV_STORE, 4'd1, DEV_BASE + 48'h40, 0, 3'd3, 0);
    for (int unsigned store = 0; store < 6; store++)
      script_store(op++, 4'(2 + store), SLOT_RETRY_AREA + AXI_ADDR_W'(store * 64), 8'd0, 3'd3,
                   4'(2 + store));
    script_op(op++, OP_FENCE, 0, 0, 0, 0, 0);
    for (int unsigned pause = 0; pause < 8; pause++)
      script_op(op++, OP_DELAY, 0, 0, 0, 0, 16'd4000);
  endtask

  // Waits for a state word in the row stage within the sequence under way and flips it.
  task automatic flip_state_word_in_stage(input int unsigned stage, input int unsigned spread,
                                          output int position);
    int unsigned start;
    start = cycle;
    position = -1;
    while (position < 0 && cycle < start + ROW_UPSET_FIND_LIMIT) begin
      @(negedge clk);
      if (row_stage_holds(stage, cv_row_pkg::OP_WORD_WRITE) && ($urandom % spread == 0))
        position = row_stage_flip(stage);
    end
    expect_true($sformatf("a state word reached row stage %0d", stage + 1), position >= 0);
    if (position >= 0) begin
      $display("INFO cycle=%0d row stage %0d byte %0d of a state word flipped", cycle, stage + 1,
               position);
      u_scoreboard.sram_queue_upset(QUEUE_ROW_DATA, '0);
    end
  endtask

  // One flip in a checkpoint of an output-committed epoch, where a rollback would end in the
  // full-reset request: the state step runs again and the checkpoint commits. With flips = 2 the
  // second flip lands in the step run again, in an epoch that can roll back, so the checkpoint
  // becomes a rollback. With +held_rollback, SEQ_CMD.ROLLBACK is also written in the halt step,
  // and no second rollback may follow the restart.
  task automatic test_slot_retry(input int unsigned flips);
    logic held_rollback;
    int unsigned stage;
    int unsigned closed;
    int position;
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] checkpoints;
    held_rollback = (flips == 2) && $test$plusargs("held_rollback");
    stage = $urandom % 3;
    load_slot_retry_script(flips == 1);
    start_system(3'b111);
    wait_retired(3'b111, flips == 1 ? 8 : 7, 40_000);
    reg_read(REG_SEQ_STATUS, value);
    expect_equal("epoch output-committed before the checkpoint",
                 64'(value[SEQ_STATUS_OUTPUT_COMMITTED_BIT]), 64'(flips == 1));
    reg_read(REG_CNT_CHECKPOINT, checkpoints);
    closed = seq_closed;
    request_sequence(SEQ_CMD_CHECKPOINT_BIT);
    if (held_rollback) begin
      // A rollback request held by the checkpoint is dropped when the checkpoint becomes one.
      while (u_dut.u_sequencer.control_q.state != cv_seq_pkg::SEQ_HALT && cycle < cycle_limit)
        @(negedge clk);
      request_sequence(SEQ_CMD_ROLLBACK_BIT);
      expect_true("SEQ_CMD.ROLLBACK written in the halt step",
                  u_dut.u_sequencer.control_q.state == cv_seq_pkg::SEQ_HALT);
    end
    flip_state_word_in_stage(stage, 32, position);
    if (position < 0) return;
    if (flips == 2) begin
      // The first run stops and waits for its requests in flight before the second starts.
      repeat (200) @(negedge clk);
      flip_state_word_in_stage($urandom % 3, 16, position);
      if (position < 0) return;
    end
    while (seq_closed == closed && sup_fault_o != RAIL_FAULT && cycle < cycle_limit - 4000)
      @(negedge clk);
    expect_equal("two-rail fault indication after the sequence", 64'(sup_fault_o),
                 64'(RAIL_HEALTHY));
    if (seq_closed == closed) begin
      show_sequencer();
      expect_true("sequence completed", 1'b0);
      return;
    end
    expect_equal("sequence rolled back", 64'(seq_last_rollback), 64'(flips == 2));
    reg_read(REG_STATUS, value);
    expect_true("STATUS no full-reset request", !value[STATUS_FULL_RESET_BIT]);
    reg_expect("CNT_ROLLBACK", REG_CNT_ROLLBACK, flips == 2 ? 1 : 0);
    reg_expect("CNT_CHECKPOINT", REG_CNT_CHECKPOINT, checkpoints + (flips == 2 ? 0 : 1));
    expect_retry_records(PHASE_STATE);
    if (held_rollback) begin
      repeat (6000) @(negedge clk);
      expect_equal("two-rail fault indication after the held request", 64'(sup_fault_o),
                   64'(RAIL_HEALTHY));
      reg_expect("CNT_ROLLBACK with the held request dropped", REG_CNT_ROLLBACK, 1);
    end
    finish_traffic(3'b111);
    expect_lockstep(3'b111);
    expect_equal("two-rail fault indication at the end", 64'(sup_fault_o), 64'(RAIL_HEALTHY));
  endtask

  // Flips one bit of the old row in row stage 3 while it holds a word read of a checkpoint slot,
  // which fails the row's parity check and answers the read with an error.
  task automatic flip_slot_read(output logic flipped);
    int unsigned start;
    int unsigned data_bit;
    start = cycle;
    flipped = 1'b0;
    while (!flipped && cycle < start + ROW_UPSET_FIND_LIMIT) begin
      @(negedge clk);
      if (u_dut.u_sram_ctrl.u_row_pipe.u_control.s3_q.valid &&
          u_dut.u_sram_ctrl.u_row_pipe.u_control.s3_q.ctrl.kind == cv_row_pkg::OP_WORD_READ &&
          ($urandom % 32 == 0)) begin
        data_bit = $urandom % ROW_BITS;
        u_dut.u_sram_ctrl.u_row_pipe.u_merge.s3_raw_q[data_bit] =
            ~u_dut.u_sram_ctrl.u_row_pipe.u_merge.s3_raw_q[data_bit];
        $display("INFO cycle=%0d row stage 3 bit %0d of a slot read flipped", cycle, data_bit);
        u_scoreboard.sram_queue_upset(QUEUE_ROW_DATA, '0);
        flipped = 1'b1;
      end
    end
    expect_true("a slot read reached row stage 3", flipped);
  endtask

  // A software rollback whose load step gets one slot read answered with an error runs the load
  // again and completes.
  task automatic test_load_retry();
    int unsigned closed;
    logic flipped;
    logic [APB_DATA_W-1:0] value;
    load_slot_retry_script(1'b0);
    start_system(3'b111);
    wait_retired(3'b111, 7, 40_000);
    closed = seq_closed;
    request_sequence(SEQ_CMD_ROLLBACK_BIT);
    wait_phase(PHASE_LOAD, 40_000);
    flip_slot_read(flipped);
    if (!flipped) return;
    while (seq_closed == closed && sup_fault_o != RAIL_FAULT && cycle < cycle_limit - 4000)
      @(negedge clk);
    expect_equal("two-rail fault indication after the rollback", 64'(sup_fault_o),
                 64'(RAIL_HEALTHY));
    if (seq_closed == closed) begin
      show_sequencer();
      expect_true("rollback completed", 1'b0);
      return;
    end
    expect_true("the sequence was a rollback", seq_last_rollback);
    reg_read(REG_STATUS, value);
    expect_true("STATUS no full-reset request", !value[STATUS_FULL_RESET_BIT]);
    reg_expect("CNT_ROLLBACK", REG_CNT_ROLLBACK, 1);
    expect_retry_records(PHASE_LOAD);
    finish_traffic(3'b111);
    expect_lockstep(3'b111);
  endtask

  // STATE-WORD THROUGHPUT
  // The boot checkpoint's state step writes the 512 voted words into slot 0 through the SRAM word
  // port. The step is timed from the cycle the sequencer enters it to the cycle it leaves, and the
  // word port by the spacing of the slot-write accepts.
  logic state_rate_watch = 1'b0;
  logic state_rate_done;
  int state_step_first;
  int state_step_last;
  int slot_write_first;
  int slot_write_last;
  int unsigned slot_writes;

  always @(posedge clk) begin
    if (state_rate_watch && !state_rate_done) begin
      if (u_dut.u_sequencer.control_q.state == cv_seq_pkg::SEQ_STATE) begin
        if (state_step_first < 0) state_step_first <= cycle;
        state_step_last <= cycle;
      end else if (state_step_first >= 0) begin
        state_rate_done <= 1'b1;
      end
      if (u_dut.ckpt_word.req_valid && u_dut.ckpt_word.req_ready && u_dut.ckpt_word.req_write) begin
        if (slot_write_first < 0) slot_write_first <= cycle;
        slot_write_last <= cycle;
        slot_writes <= slot_writes + 1;
      end
    end
  end

  task automatic test_state_rate();
    int step_cycles;
    real per_write;
    state_step_first = -1;
    state_step_last = -1;
    slot_write_first = -1;
    slot_write_last = -1;
    slot_writes = 0;
    state_rate_done = 1'b0;
    state_rate_watch = 1'b1;
    start_system(3'b111);
    state_rate_watch = 1'b0;
    expect_true("the boot state step was seen", state_rate_done);
    step_cycles = state_step_last - state_step_first + 1;
    per_write = real'(slot_write_last - slot_write_first) / real'(slot_writes > 1 ? slot_writes - 1 : 1);
    $display("STATE_STEP cycles=%0d slot_writes=%0d cycles_per_slot_write=%0.2f", step_cycles,
             slot_writes, per_write);
    expect_equal("slot writes in the boot state step", 64'(slot_writes), 64'(STATE_WORDS));
    // Two state-port requests per word bound the step, so the word port must keep up with them.
    expect_true($sformatf("state step of %0d cycles within %0d", step_cycles, 2 * STATE_WORDS + 64),
                step_cycles <= 2 * STATE_WORDS + 64);
    finish_traffic(3'b111);
  endtask

  // SCRIPTS
  task automatic load_sram_script(input string name);
    case (name)
      "sram_read": begin
        script_op(0, OP_NC_STORE, 4'd2, SRAM_UPSET_ADDR, 8'd3, 3'd4, 0);
        script_op(1, OP_FENCE, 0, 0, 0, 0, 0);
        script_op(2, OP_DELAY, 0, 0, 0, 0, 16'd400);
        script_op(3, OP_NC_LOAD, 4'd2, SRAM_UPSET_ADDR, 8'd3, 3'd4, 0);
        script_op(4, OP_FENCE, 0, 0, 0, 0, 0);
      end
      "sram_partial": begin
        script_op(0, OP_NC_STORE, 4'd2, SRAM_UPSET_ADDR, 8'd0, 3'd4, 0);
        script_op(1, OP_FENCE, 0, 0, 0, 0, 0);
        script_op(2, OP_DELAY, 0, 0, 0, 0, 16'd400);
        script_op(3, OP_NC_STORE, 4'd3, SRAM_UPSET_ADDR, 8'd0, 3'd3, 0);
        script_op(4, OP_FENCE, 0, 0, 0, 0, 0);
        script_op(5, OP_NC_LOAD, 4'd3, SRAM_UPSET_ADDR, 8'd0, 3'd4, 0);
        script_op(6, OP_FENCE, 0, 0, 0, 0, 0);
        script_op(7, OP_NC_STORE, 4'd4, SRAM_UPSET_ADDR, 8'd0, 3'd4, 0);
        script_op(8, OP_FENCE, 0, 0, 0, 0, 0);
        script_op(9, OP_NC_LOAD, 4'd4, SRAM_UPSET_ADDR, 8'd0, 3'd4, 0);
        script_op(10, OP_FENCE, 0, 0, 0, 0, 0);
      end
      default: ;
    endcase
  endtask

  // TEST TABLE
  task automatic run_sram_test(input string name, output logic found);
    found = 1'b1;
    case (name)
      "sram_correct_on_read": begin
        profile = PROFILE_SCRIPT;
        load_sram_script("sram_read");
        test_sram_correct_on_read();
      end
      "sram_correct_check_bit": begin
        profile = PROFILE_SCRIPT;
        load_sram_script("sram_read");
        test_sram_correct_on_read(131);
      end
      "sram_correct_c8": begin
        profile = PROFILE_SCRIPT;
        load_sram_script("sram_read");
        test_sram_correct_on_read(136);
      end
      "sram_position_ue": begin
        profile = PROFILE_SCRIPT;
        load_sram_script("sram_read");
        test_sram_position_ue();
      end
      "sram_mbu_with_ue": begin
        profile = PROFILE_SCRIPT;
        load_sram_script("sram_read");
        test_sram_mbu_with_ue();
      end
      "sram_uncorrectable": begin
        profile = PROFILE_SCRIPT;
        load_sram_script("sram_read");
        test_sram_uncorrectable();
      end
      "sram_system_area_write": begin
        profile = PROFILE_SCRIPT;
        test_system_area_write();
      end
      "sram_partial_on_ue": begin
        profile = PROFILE_SCRIPT;
        load_sram_script("sram_partial");
        test_sram_partial_on_ue();
      end
      "sram_queue_ue_ar", "sram_queue_ue_aw": begin
        profile = PROFILE_SCRIPT;
        test_queue_lost(name == "sram_queue_ue_ar" ? QUEUE_AR : QUEUE_AW);
      end
      "router_table_ue", "router_table_ue_held": begin
        profile = PROFILE_SCRIPT;
        test_table_lost(name == "router_table_ue_held");
      end
      "router_table_ce": begin
        profile = PROFILE_SCRIPT;
        test_table_corrected();
      end
      "router_path_write": begin
        profile = PROFILE_SCRIPT;
        test_table_path(PATH_WRITE);
      end
      "router_path_table": begin
        profile = PROFILE_SCRIPT;
        test_table_path(PATH_TABLE);
      end
      "router_path_start": begin
        profile = PROFILE_SCRIPT;
        test_table_path(PATH_START);
      end
      "router_path_issue": begin
        profile = PROFILE_SCRIPT;
        test_table_path(PATH_ISSUE);
      end
      "router_path_held": begin
        profile = PROFILE_SCRIPT;
        test_table_path(PATH_HELD);
      end
      "router_path_taken": begin
        profile = PROFILE_SCRIPT;
        test_table_path(PATH_TAKEN);
      end
      "router_path_after": begin
        profile = PROFILE_SCRIPT;
        test_table_path(PATH_AFTER);
      end
      "sram_row_upset_lane": begin
        profile = PROFILE_SCRIPT;
        cycle_limit = 600_000;
        test_row_upset_lane();
      end
      "sram_row_upset_word": begin
        cycle_limit = 600_000;
        test_row_upset_word();
      end
      "ckpt_slot_retry": begin
        profile = PROFILE_SCRIPT;
        test_slot_retry(1);
      end
      "ckpt_slot_retry_twice": begin
        profile = PROFILE_SCRIPT;
        test_slot_retry(2);
      end
      "rollback_load_retry": begin
        profile = PROFILE_SCRIPT;
        test_load_retry();
      end
      "sram_state_rate": begin
        profile = PROFILE_SCRIPT;
        load_sram_script("sram_read");
        test_state_rate();
      end
      "sram_queue_ue_w": begin
        profile = PROFILE_SCRIPT;
        cycle_limit = 600_000;
        test_queue_w();
      end
      "sram_patrol_lane_race": begin
        profile = PROFILE_SCRIPT;
        gap_percent = 0;
        cycle_limit = 600_000;
        test_patrol_lane_race();
      end
      "sram_same_row_pair": begin
        profile = PROFILE_SCRIPT;
        gap_percent = 0;
        test_same_row_pair();
      end
      default: found = 1'b0;
    endcase
  endtask
