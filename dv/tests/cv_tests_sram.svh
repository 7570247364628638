  // SHARED SRAM ERRORS
  // A line is stored, upset in the SRAM while the lanes wait, and read back.
  localparam logic [AXI_ADDR_W-1:0] SRAM_UPSET_ADDR = SRAM_BASE + 48'h1_0480;

  task automatic wait_script_step(input int unsigned retired);
    wait (g_lane[0].u_core.retired >= retired && g_lane[1].u_core.retired >= retired &&
          g_lane[2].u_core.retired >= retired);
    @(negedge clk);
  endtask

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
    len = (queue == QUEUE_W) ? 8'd15 : 8'd3;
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
      "sram_queue_ue_w": begin
        profile = PROFILE_SCRIPT;
        cycle_limit = 600_000;
        test_queue_w();
      end
      default: found = 1'b0;
    endcase
  endtask
