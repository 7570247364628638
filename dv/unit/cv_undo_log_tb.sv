// Unit testbench of the undo log against a reference log kept in the bench.
module cv_undo_log_tb;
  import cv_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned REPLAY_LIMIT = 4096;
  localparam int unsigned HEAD_BITS = 512;
  localparam int unsigned ADDR_BITS = SRAM_ROW_ADDR_W;
  localparam int unsigned ADDR_HAMMING = 5;
  localparam int unsigned ROW_ADDR_LSB = ROW_BITS;
  localparam int unsigned ADDR_CHECK_LSB = ROW_BITS + ADDR_BITS;
  localparam int unsigned MARK_LSB = ADDR_CHECK_LSB + ADDR_HAMMING + 1;
  localparam int unsigned MARK_BITS = 2;
  localparam int unsigned LAST_POSITION = ECC_DATA_W + ECC_CHECK_W - 1;

  // Cycles for a full log: one row per cycle plus the read and decode latency.
  localparam int unsigned FULL_REPLAY_OPEN = UNDO_ENTRIES + 8;
  // The controller's one-row replay slot takes a row every other cycle.
  localparam int unsigned FULL_REPLAY_SLOT = 2 * UNDO_ENTRIES + 8;

  typedef logic [SRAM_ROW_ADDR_W-1:0] row_addr_t;

  typedef word_mark_e [ROW_WORDS-1:0] marks_t;

  typedef struct packed {
    marks_t    mark;
    row_addr_t row_addr;
    sram_row_t row;
  } entry_t;

  typedef enum int unsigned {
    READY_ALWAYS,
    READY_SLOT,
    READY_RANDOM
  } ready_mode_e;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;
  int unsigned passed;
  int unsigned failed;
  int unsigned rng;

  // UNIT UNDER TEST
  cv_cfg_if cfg ();
  cv_undo_ctl_if ctl ();
  cv_hold_ctl_if hold ();
  cv_undo_handoff_if handoff ();
  cv_sram_row_if replay ();
  cv_event_if #(.SLOTS(1)) events ();
  cv_inject_if inject ();
  logic tmr_corrected;

  assign cfg.lane_enable = '1;
  assign cfg.lane_offset = '0;
  assign cfg.sram_base = '0;
  assign cfg.scrub_interval = SCRUB_INTERVAL_W'(SCRUB_INTERVAL_RESET);
  assign cfg.ckpt_interval = '0;
  assign cfg.sw_checkpoint = 1'b0;
  assign cfg.sw_rollback = 1'b0;
  assign hold.commit = 1'b0;
  assign hold.discard = 1'b0;
  assign hold.drained = 1'b1;
  assign hold.empty = 1'b1;

  // INJECTION REQUESTS
  // The arm is dropped after the fired pulse, as the register file drops it.
  logic inject_arm;
  logic [INJECT_BIT_W-1:0] inject_bit0;
  logic [INJECT_BIT_W-1:0] inject_bit1;
  logic inject_two;
  int unsigned fired_pulses;
  int unsigned fired_entry;

  assign inject.undo_arm  = inject_arm;
  assign inject.flip_bit0 = inject_bit0;
  assign inject.flip_bit1 = inject_bit1;
  assign inject.flip_two  = inject_two;

  always @(posedge clk) begin
    if (rst_n && inject.undo_fired) begin
      fired_pulses++;
      fired_entry = reference_entries.size() - 1;
      inject_arm <= 1'b0;
    end
  end

  cv_undo_log u_dut (
      .clk            (clk),
      .rst_ni         (rst_n),
      .cfg            (cfg),
      .ctl            (ctl),
      .hold           (hold),
      .handoff        (handoff),
      .replay         (replay),
      .events         (events),
      .inject         (inject),
      .tmr_corrected_o(tmr_corrected)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // RANDOM NUMBERS
  function automatic int unsigned next_random();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    return next_random() % limit;
  endfunction

  // REFERENCE CODES
  // SECDED(137,128): data bit j at the j-th position that is not a power of two, check bit k
  // covers the positions with bit k set, check bit 8 is overall parity.
  function automatic int unsigned data_position(int unsigned bit_index);
    int unsigned position;
    position = 2;
    for (int unsigned index = 0; index <= bit_index; index++) begin
      position++;
      while ((position & (position - 1)) == 0) position++;
    end
    return position;
  endfunction

  function automatic logic [ECC_CHECK_W-1:0] reference_check(logic [ECC_DATA_W-1:0] data);
    logic [ECC_CHECK_W-1:0] check;
    int unsigned position;
    check = '0;
    for (int unsigned bit_index = 0; bit_index < ECC_DATA_W; bit_index++) begin
      position = data_position(bit_index);
      for (int unsigned k = 0; k < 8; k++) begin
        if (position[k]) check[k] ^= data[bit_index];
      end
    end
    check[8] = (^data) ^ (^check[7:0]);
    return check;
  endfunction

  // Syndrome {p, position} of a stored codeword.
  function automatic logic [ECC_SYND_W-1:0] reference_syndrome(ecc_word_t word);
    logic [ECC_CHECK_W-1:0] expected;
    expected = reference_check(word.data);
    return {(^word.data) ^ (^word.check), expected[7:0] ^ word.check[7:0]};
  endfunction

  // Row address code: the same construction with 14 data bits and five Hamming bits.
  function automatic logic [ADDR_HAMMING:0] reference_addr_check(row_addr_t row_addr);
    logic [ADDR_HAMMING:0] check;
    int unsigned position;
    check = '0;
    for (int unsigned bit_index = 0; bit_index < ADDR_BITS; bit_index++) begin
      position = data_position(bit_index);
      for (int unsigned k = 0; k < ADDR_HAMMING; k++) begin
        if (position[k]) check[k] ^= row_addr[bit_index];
      end
    end
    check[ADDR_HAMMING] = (^row_addr) ^ (^check[ADDR_HAMMING-1:0]);
    return check;
  endfunction

  // Bit b of codeword k is physical bit 4b + k.
  function automatic ecc_word_t row_word(sram_row_t row, int unsigned word);
    ecc_word_t codeword;
    for (int unsigned position = 0; position < ECC_CODE_W; position++) begin
      codeword[position] = row[ROW_WORDS*position+word];
    end
    return codeword;
  endfunction

  function automatic sram_row_t random_row();
    sram_row_t row;
    logic [ECC_DATA_W-1:0] data;
    ecc_word_t codeword;
    row = '0;
    for (int unsigned word = 0; word < ROW_WORDS; word++) begin
      data = {next_random(), next_random(), next_random(), next_random()};
      codeword = '{check: reference_check(data), data: data};
      for (int unsigned position = 0; position < ECC_CODE_W; position++) begin
        row[ROW_WORDS*position+word] = codeword[position];
      end
    end
    return row;
  endfunction

  // REFERENCE LOG
  entry_t reference_entries[$];
  logic reference_unrecoverable;
  logic reference_output_committed;

  // REPLAY PORT MODEL
  ready_mode_e ready_mode;
  int unsigned ready_percent;
  logic slot_full;
  entry_t written[$];
  marks_t mark_upsets[int];  // mark bits flipped in the log, by entry
  logic random_ready;
  int unsigned ready_seed;

  always_ff @(posedge clk) begin
    if (replay.valid && replay.ready) begin
      written.push_back('{mark: replay.mark, row_addr: replay.row_addr, row: replay.row});
    end
    slot_full <= replay.valid && replay.ready;
  end

  always_comb begin
    unique case (ready_mode)
      READY_SLOT: replay.ready = !slot_full;
      READY_RANDOM: replay.ready = random_ready;
      default: replay.ready = 1'b1;
    endcase
  end

  // Ready is drawn from a hash of the cycle and the test seed, so it needs no state.
  function automatic int unsigned mix(int unsigned value);
    value = (value ^ (value >> 16)) * 32'h045d9f3b;
    value = (value ^ (value >> 16)) * 32'h045d9f3b;
    return value ^ (value >> 16);
  endfunction

  always_ff @(posedge clk) begin
    random_ready <= (mix(cycle ^ ready_seed) % 100) < ready_percent;
  end

  // EVENT AND PULSE MONITOR
  event_t seen_events[$];
  int unsigned done_pulses;
  int unsigned error_pulses;

  always_ff @(posedge clk) begin
    if (rst_n && events.valid[0]) seen_events.push_back(events.event_rec[0]);
    if (rst_n && ctl.replay_done) done_pulses <= done_pulses + 1;
    if (rst_n && ctl.replay_error) error_pulses <= error_pulses + 1;
  end

  // TMR CORRECTION FLAG
  // The flag must stay low unless a test has just flipped a copy
  logic copy_flipped;
  int unsigned corrected_cycles;

  always @(posedge clk) begin
    if (rst_n && tmr_corrected) begin
      corrected_cycles++;
      if (!copy_flipped) begin
        $display("ERROR: correction flag high at cycle %0d with no copy upset", cycle);
        errors++;
      end
    end
  end

  // CHECK HELPERS
  task automatic expect_value(string what, longint unsigned seen, longint unsigned expected);
    if (seen != expected) begin
      $display("ERROR: %s is %0d (0x%0h), expected %0d (0x%0h)", what, seen, seen, expected,
               expected);
      errors++;
    end
  endtask

  task automatic expect_flags(string where);
    expect_value({where, ": count"}, 64'(ctl.count), 64'(reference_entries.size()));
    expect_value({where, ": unrecoverable"}, 64'(ctl.unrecoverable), 64'(reference_unrecoverable));
    expect_value({where, ": output committed"}, 64'(ctl.output_committed),
                 64'(reference_output_committed));
    expect_value({where, ": high water"}, 64'(ctl.high_water),
                 64'(reference_entries.size() > 32'(cfg.log_high_water)));
  endtask

  task automatic expect_events(string where, event_t expected[$]);
    expect_value({where, ": events"}, seen_events.size(), expected.size());
    for (
        int unsigned index = 0; index < expected.size() && index < seen_events.size(); index++
    ) begin
      expect_value({where, ": event kind"}, 64'(seen_events[index].kind),
                   64'(expected[index].kind));
      expect_value({where, ": event addr"}, 64'(seen_events[index].addr),
                   64'(expected[index].addr));
      expect_value({where, ": event syndrome"}, 64'(seen_events[index].syndrome),
                   64'(expected[index].syndrome));
      expect_value({where, ": event lane"}, 64'(seen_events[index].lane), 0);
    end
  endtask

  function automatic event_t make_event(event_e kind, longint unsigned addr,
                                        logic [ECC_SYND_W-1:0] syndrome);
    return '{kind: kind, lane: '0, addr: AXI_ADDR_W'(addr), syndrome: syndrome};
  endfunction

  function automatic longint unsigned row_offset(row_addr_t row_addr, int unsigned word);
    return (longint'(row_addr) << BANK_SEL_LSB) | (longint'(word) << WORD_SEL_LSB);
  endfunction

  // STIMULUS
  task automatic start_test(int unsigned seed);
    @(negedge clk);
    rst_n = 1'b0;
    rng = seed * 32'd2654435761 + 1;
    ready_seed = seed * 32'd40503 + 7;
    ready_mode = READY_ALWAYS;
    ready_percent = 100;
    handoff.valid = 1'b0;
    handoff.row_addr = '0;
    handoff.row = '0;
    handoff.mark = '0;
    ctl.commit = 1'b0;
    ctl.replay_start = 1'b0;
    hold.output_commit = 1'b0;
    cfg.log_high_water = UNDO_COUNT_W'(LOG_HIGH_WATER_RESET);
    reference_entries.delete();
    mark_upsets.delete();
    reference_unrecoverable = 1'b0;
    reference_output_committed = 1'b0;
    written.delete();
    seen_events.delete();
    done_pulses = 0;
    error_pulses = 0;
    errors = 0;
    inject_arm = 1'b0;
    inject_bit0 = '0;
    inject_bit1 = '0;
    inject_two = 1'b0;
    fired_pulses = 0;
    fired_entry = 0;
    copy_flipped = 1'b0;
    corrected_cycles = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic finish_test(string name, int unsigned seed, string note);
    repeat (8) @(negedge clk);
    if (errors == 0) begin
      passed++;
      $display("TEST %s seed=%0d PASS %s", name, seed, note);
    end else begin
      failed++;
      $display("TEST %s seed=%0d FAIL %0d errors %s", name, seed, errors, note);
    end
  endtask

  // The reference decides, from the entry count before the row, whether it is logged.
  function automatic logic reference_handoff(row_addr_t row_addr, sram_row_t row, marks_t mark,
                                             logic commit);
    logic raised;
    raised = 1'b0;
    if (commit) begin
      reference_entries.delete();
      mark_upsets.delete();
      reference_unrecoverable = 1'b0;
      reference_output_committed = 1'b0;
    end
    if (reference_entries.size() < UNDO_ENTRIES) begin
      reference_entries.push_back('{mark: mark, row_addr: row_addr, row: row});
    end else begin
      raised = !reference_unrecoverable;
      reference_unrecoverable = 1'b1;
    end
    return raised;
  endfunction

  // Hands one row over in the next cycle, with or without a commit in the same cycle, with the
  // given marks.
  task automatic handoff_marked_row(row_addr_t row_addr, sram_row_t row, marks_t mark, logic commit,
                                    ref event_t expected[$]);
    handoff.valid = 1'b1;
    handoff.row_addr = row_addr;
    handoff.row = row;
    handoff.mark = mark;
    ctl.commit = commit;
    if (reference_handoff(row_addr, row, mark, commit)) begin
      expected.push_back(make_event(EVT_LOG_OVERFLOW, row_offset(row_addr, 0), '0));
    end
    @(negedge clk);
    handoff.valid = 1'b0;
    handoff.mark = '0;
    ctl.commit = 1'b0;
  endtask

  task automatic handoff_row(row_addr_t row_addr, sram_row_t row, logic commit,
                             ref event_t expected[$]);
    handoff_marked_row(row_addr, row, '{default: MARK_NONE}, commit, expected);
  endtask

  task automatic handoff_rows(int unsigned rows, int unsigned gap_percent, ref event_t expected[$]);
    row_addr_t row_addr;
    for (int unsigned index = 0; index < rows; index++) begin
      // Some rows repeat an earlier address, as a row written twice in an epoch does.
      if (reference_entries.size() > 0 && random_below(8) == 0) begin
        row_addr = reference_entries[random_below(reference_entries.size())].row_addr;
      end else begin
        row_addr = row_addr_t'(next_random());
      end
      handoff_row(row_addr, random_row(), 1'b0, expected);
      while (random_below(100) < gap_percent) @(negedge clk);
    end
  endtask

  task automatic commit_log();
    ctl.commit = 1'b1;
    reference_entries.delete();
    mark_upsets.delete();
    reference_unrecoverable = 1'b0;
    reference_output_committed = 1'b0;
    @(negedge clk);
    ctl.commit = 1'b0;
  endtask

  // Starts a replay and waits for its done or error pulse. Returns the cycles from the start
  // pulse to the done or error pulse.
  task automatic run_replay(output int unsigned cycles);
    int unsigned start_cycle;
    int unsigned pulses_before;
    pulses_before = done_pulses + error_pulses;
    written.delete();
    ctl.replay_start = 1'b1;
    start_cycle = cycle;
    @(negedge clk);
    ctl.replay_start = 1'b0;
    cycles = 0;
    while (done_pulses + error_pulses == pulses_before && cycles < REPLAY_LIMIT) begin
      @(negedge clk);
      cycles = cycle - start_cycle;
    end
    if (done_pulses + error_pulses == pulses_before) begin
      $display("ERROR: replay did not end within %0d cycles", REPLAY_LIMIT);
      errors++;
    end
    expect_value("busy after the replay", 64'(ctl.replay_busy), 0);
  endtask

  // Rows written by a replay must be the logged old rows with their marks, newest first, down
  // to the entry before stop_index.
  task automatic expect_replay(string where, int unsigned stop_index);
    int unsigned rows;
    int unsigned entry;
    marks_t mark;
    rows = reference_entries.size() - stop_index;
    expect_value({where, ": rows written"}, written.size(), rows);
    for (int unsigned index = 0; index < rows && index < written.size(); index++) begin
      entry = reference_entries.size() - 1 - index;
      mark = reference_entries[entry].mark;
      if (mark_upsets.exists(entry)) mark = mark ^ mark_upsets[entry];
      if (written[index].row_addr != reference_entries[entry].row_addr ||
          written[index].row != reference_entries[entry].row) begin
        $display("ERROR: %s: row %0d of the replay is address 0x%0h, expected entry %0d at 0x%0h",
                 where, index, written[index].row_addr, entry, reference_entries[entry].row_addr);
        errors++;
      end
      if (written[index].mark != mark) begin
        $display("ERROR: %s: row %0d of the replay carries marks 0x%0h, expected 0x%0h", where,
                 index, written[index].mark, mark);
        errors++;
      end
    end
  endtask

  task automatic after_full_replay();
    reference_entries.delete();
    mark_upsets.delete();
  endtask

  // LOG RAM UPSETS
  // Entry bit e is row bit e below 548, then the row address, its six check bits, the four UE
  // marks and their four check bits. The first 512 bits are in the head RAM and the rest in the
  // tail RAM.
  task automatic flip_entry_bit(int unsigned index, int unsigned entry_bit);
    if (entry_bit < HEAD_BITS) begin
      u_dut.u_head_ram.mem[index][entry_bit] = ~u_dut.u_head_ram.mem[index][entry_bit];
    end else begin
      u_dut.u_tail_ram.mem[index][entry_bit-HEAD_BITS] =
          ~u_dut.u_tail_ram.mem[index][entry_bit-HEAD_BITS];
    end
  endtask

  task automatic flip_entry_mark(int unsigned index, int unsigned word, int unsigned mark_index);
    flip_entry_bit(index, mark_bit(word, mark_index));
    if (!mark_upsets.exists(index)) mark_upsets[index] = '0;
    mark_upsets[index][word] = word_mark_e'(mark_upsets[index][word] ^ (2'b01 << mark_index));
  endtask

  function automatic int unsigned row_bit(int unsigned word, int unsigned code_bit);
    return ROW_WORDS * code_bit + word;
  endfunction

  // UNCORRECTABLE CODEWORDS
  function automatic logic reference_uncorrectable(logic [ECC_SYND_W-1:0] syndrome);
    logic parity;
    logic [ECC_SYND_W-2:0] position;
    {parity, position} = syndrome;
    return parity ? (32'(position) > LAST_POSITION) : (position != '0);
  endfunction

  function automatic sram_row_t flip_row_bit(sram_row_t row, int unsigned word,
                                             int unsigned code_bit);
    row[row_bit(word, code_bit)] = ~row[row_bit(word, code_bit)];
    return row;
  endfunction

  // Two distinct flips give a double error with even parity.
  function automatic sram_row_t make_double(sram_row_t row, int unsigned word);
    int unsigned first_bit;
    int unsigned second_bit;
    first_bit  = random_below(ECC_CODE_W);
    second_bit = (first_bit + 1 + random_below(ECC_CODE_W - 1)) % ECC_CODE_W;
    return flip_row_bit(flip_row_bit(row, word, first_bit), word, second_bit);
  endfunction

  // Three flips whose position syndrome lies past the last codeword bit: odd parity and
  // uncorrectable.
  function automatic sram_row_t make_triple(sram_row_t row, int unsigned word);
    sram_row_t trial;
    logic [ECC_SYND_W-1:0] syndrome;
    int unsigned bits[3];
    forever begin
      bits[0] = random_below(ECC_CODE_W);
      bits[1] = random_below(ECC_CODE_W);
      bits[2] = random_below(ECC_CODE_W);
      if (bits[0] == bits[1] || bits[0] == bits[2] || bits[1] == bits[2]) continue;
      trial = flip_row_bit(flip_row_bit(flip_row_bit(row, word, bits[0]), word, bits[1]), word,
                           bits[2]);
      syndrome = reference_syndrome(row_word(trial, word));
      if (syndrome[ECC_SYND_W-1] && reference_uncorrectable(syndrome)) return trial;
    end
  endfunction

  // Marks of a row logged as read, as the SRAM gives them: the syndrome class of each codeword.
  // A codeword with one flip is logged as read only beside an uncorrectable one.
  function automatic marks_t reference_marks(sram_row_t row);
    marks_t mark;
    logic [ECC_SYND_W-1:0] syndrome;
    logic bad_row;
    bad_row = 1'b0;
    for (int unsigned word = 0; word < ROW_WORDS; word++) begin
      bad_row |= reference_uncorrectable(reference_syndrome(row_word(row, word)));
    end
    for (int unsigned word = 0; word < ROW_WORDS; word++) begin
      syndrome = reference_syndrome(row_word(row, word));
      if (syndrome == '0) begin
        mark[word] = MARK_NONE;
      end else if (reference_uncorrectable(syndrome)) begin
        mark[word] = syndrome[ECC_SYND_W-1] ? MARK_UE_ODD : MARK_UE_EVEN;
      end else begin
        if (!bad_row) begin
          $display("ERROR: bench row with a single error and no uncorrectable codeword");
          errors++;
        end
        mark[word] = MARK_SINGLE;
      end
    end
    return mark;
  endfunction

  // Mark of codeword k in entry bits 569 + 2k and 568 + 2k
  function automatic logic [MARK_BITS*ROW_WORDS-1:0] stored_marks(int unsigned index);
    return u_dut.u_tail_ram.mem[index][MARK_LSB-HEAD_BITS+:MARK_BITS*ROW_WORDS];
  endfunction

  function automatic int unsigned mark_bit(int unsigned word, int unsigned mark_index);
    return MARK_LSB + MARK_BITS * word + mark_index;
  endfunction

  // Hamming position of a code bit: data bits as placed, check bit k at 2^k and c8 at 0.
  function automatic int unsigned code_position(int unsigned code_bit);
    if (code_bit < ECC_DATA_W) return data_position(code_bit);
    if (code_bit < ECC_CODE_W - 1) return 1 << (code_bit - ECC_DATA_W);
    return 0;
  endfunction

  task automatic handoff_as_read(row_addr_t row_addr, sram_row_t row, ref event_t expected[$]);
    handoff_marked_row(row_addr, row, reference_marks(row), 1'b0, expected);
  endtask

  // An armed injection flips the stored bits of the next entry only. One flipped bit is corrected
  // by the replay, and two in one codeword stop it at that entry.
  task automatic test_inject_entry(int unsigned seed);
    event_t expected[$];
    int unsigned cycles;
    int unsigned code_bit;
    int unsigned other_bit;
    logic [HEAD_BITS-1:0] stored;
    sram_row_t bad_row;
    start_test(seed);
    handoff_rows(10, 30, expected);
    expect_value("no pulse while idle", fired_pulses, 0);

    // One data bit of codeword 1 in entry 10
    code_bit = random_below(ECC_DATA_W);
    inject_bit0 = INJECT_BIT_W'(row_bit(1, code_bit));
    inject_arm = 1'b1;
    repeat (5) @(negedge clk);
    expect_value("no pulse without a hand-off", fired_pulses, 0);
    handoff_rows(6, 30, expected);
    expect_value("fired pulses", fired_pulses, 1);
    expect_value("fired at the first hand-off", fired_entry, 10);
    stored = u_dut.u_head_ram.mem[10];
    expect_value("stored bit flipped", stored[row_bit(1, code_bit)],
                 !reference_entries[10].row[row_bit(1, code_bit)]);
    stored[row_bit(1, code_bit)] = ~stored[row_bit(1, code_bit)];
    expect_value("rest of the entry as handed over",
                 stored == reference_entries[10].row[HEAD_BITS-1:0], 1);
    expect_value("next entry untouched",
                 u_dut.u_head_ram.mem[11] == reference_entries[11].row[HEAD_BITS-1:0], 1);
    run_replay(cycles);
    expect_replay("replay after one injected bit", 0);
    expect_value("done pulses", done_pulses, 1);
    expect_value("error pulses", error_pulses, 0);
    after_full_replay();

    // Two bits of codeword 3 in the next entry
    commit_log();
    handoff_rows(4, 0, expected);
    code_bit = random_below(ECC_CODE_W);
    other_bit = (code_bit + 1 + random_below(ECC_CODE_W - 1)) % ECC_CODE_W;
    inject_bit0 = INJECT_BIT_W'(row_bit(3, code_bit));
    inject_bit1 = INJECT_BIT_W'(row_bit(3, other_bit));
    inject_two = 1'b1;
    inject_arm = 1'b1;
    handoff_rows(3, 0, expected);
    expect_value("fired pulses after the second arm", fired_pulses, 2);
    bad_row = reference_entries[4].row;
    bad_row[row_bit(3, code_bit)] = ~bad_row[row_bit(3, code_bit)];
    bad_row[row_bit(3, other_bit)] = ~bad_row[row_bit(3, other_bit)];
    run_replay(cycles);
    repeat (50) @(negedge clk);
    expect_replay("replay stopped by two injected bits", 5);
    expect_value("error pulses", error_pulses, 1);
    expected.push_back(make_event(
                       EVT_REPLAY_ERROR,
                       row_offset(
                           reference_entries[4].row_addr, 3
                       ),
                       reference_syndrome(
                           row_word(bad_row, 3))
                       ));
    expect_events("replay stopped by two injected bits", expected);

    // One mark bit of a clean codeword: the entry still replays whole
    commit_log();
    handoff_rows(3, 0, expected);
    inject_bit0 = INJECT_BIT_W'(mark_bit(2, 1));
    inject_two  = 1'b0;
    inject_arm  = 1'b1;
    handoff_rows(2, 0, expected);
    expect_value("fired pulses after the third arm", fired_pulses, 3);
    expect_value("stored mark flipped", 64'(stored_marks(3)), 64'(MARK_UE_ODD) << (MARK_BITS * 2));
    mark_upsets[3] = '0;
    mark_upsets[3][2] = MARK_UE_ODD;
    run_replay(cycles);
    expect_replay("replay after a mark bit", 0);
    expect_value("error pulses after a mark bit", error_pulses, 1);
    after_full_replay();
    expect_events("mark bit", expected);
    finish_test("undo_inject_entry", seed, $sformatf("code bits %0d and %0d", code_bit, other_bit));
  endtask

  // TESTS
  task automatic test_replay_order(int unsigned seed);
    event_t expected[$];
    int unsigned cycles;
    start_test(seed);
    handoff_rows(100, 40, expected);
    expect_flags("after 100 rows");
    run_replay(cycles);
    expect_replay("replay", 0);
    expect_value("done pulses", done_pulses, 1);
    expect_value("error pulses", error_pulses, 0);
    after_full_replay();
    expect_flags("after the replay");
    expect_events("replay order", expected);
    finish_test("undo_replay_order", seed, $sformatf("100 rows in %0d cycles", cycles));
  endtask

  task automatic test_full_replay(int unsigned seed);
    event_t expected[$];
    int unsigned open_cycles;
    int unsigned slot_cycles;
    start_test(seed);
    handoff_rows(UNDO_ENTRIES, 0, expected);
    expect_flags("full log");
    run_replay(open_cycles);
    expect_replay("open port", 0);
    if (open_cycles > FULL_REPLAY_OPEN) begin
      $display("ERROR: 256 rows took %0d cycles on an open port, limit %0d", open_cycles,
               FULL_REPLAY_OPEN);
      errors++;
    end
    after_full_replay();
    expect_flags("after the first replay");

    handoff_rows(UNDO_ENTRIES, 0, expected);
    ready_mode = READY_SLOT;
    run_replay(slot_cycles);
    expect_replay("one-row slot", 0);
    if (slot_cycles > FULL_REPLAY_SLOT) begin
      $display("ERROR: 256 rows took %0d cycles through a one-row slot, limit %0d", slot_cycles,
               FULL_REPLAY_SLOT);
      errors++;
    end
    after_full_replay();
    expect_events("full replay", expected);
    finish_test(
        "undo_full_replay", seed, $sformatf(
        "256 rows in %0d cycles (open port), %0d cycles (one-row slot)", open_cycles, slot_cycles));
  endtask

  task automatic test_commit(int unsigned seed);
    event_t expected[$];
    int unsigned cycles;
    start_test(seed);
    handoff_rows(50, 20, expected);
    commit_log();
    expect_flags("after commit");
    handoff_rows(30, 20, expected);
    expect_flags("30 rows after commit");

    // A row handed over in the commit cycle is the first entry of the new epoch.
    handoff_row(row_addr_t'(next_random()), random_row(), 1'b1, expected);
    expect_flags("row in the commit cycle");
    handoff_rows(20, 0, expected);
    run_replay(cycles);
    expect_replay("replay after commits", 0);
    after_full_replay();
    expect_flags("after the replay");
    expect_events("commit", expected);
    finish_test("undo_commit", seed, "");
  endtask

  task automatic test_overflow(int unsigned seed);
    event_t expected[$];
    int unsigned cycles;
    start_test(seed);
    handoff_rows(UNDO_ENTRIES + 4, 10, expected);
    expect_flags("after 260 rows");
    repeat (4) @(negedge clk);
    expect_events("first overflow", expected);

    run_replay(cycles);
    expect_replay("replay of a full log", 0);
    after_full_replay();
    expect_flags("after the replay");

    commit_log();
    expect_flags("after commit");
    handoff_rows(UNDO_ENTRIES + 1, 0, expected);
    expect_flags("after 257 rows");
    repeat (4) @(negedge clk);
    expect_events("second overflow", expected);
    finish_test("undo_overflow", seed, "");
  endtask

  task automatic test_high_water(int unsigned seed);
    event_t expected[$];
    logic [UNDO_COUNT_W-1:0] marks[6];
    marks = '{9'd0, 9'd5, 9'd192, 9'd255, 9'd256, 9'd300};
    start_test(seed);
    for (int unsigned mark = 0; mark < 6; mark++) begin
      cfg.log_high_water = marks[mark];
      commit_log();
      for (int unsigned row = 0; row < UNDO_ENTRIES + 2; row++) begin
        handoff_row(row_addr_t'(next_random()), random_row(), 1'b0, expected);
        expect_flags($sformatf("mark %0d row %0d", marks[mark], row));
      end
    end
    finish_test("undo_high_water", seed, "");
  endtask

  task automatic test_correctable(int unsigned seed);
    event_t expected[$];
    int unsigned cycles;
    start_test(seed);
    handoff_rows(40, 30, expected);

    // One flip in each codeword of entries 5 to 8, covering data, Hamming and parity bits
    flip_entry_bit(5, row_bit(0, random_below(ECC_DATA_W)));
    flip_entry_bit(6, row_bit(1, ECC_DATA_W + random_below(8)));
    flip_entry_bit(7, row_bit(2, ECC_DATA_W + 8));
    flip_entry_bit(8, row_bit(3, random_below(ECC_CODE_W)));

    // Every codeword of entry 12 and the last row bit in the tail RAM
    for (int unsigned word = 0; word < ROW_WORDS; word++) begin
      flip_entry_bit(12, row_bit(word, random_below(ECC_CODE_W)));
    end
    flip_entry_bit(13, ROW_BITS - 1);

    // Row address, its Hamming bits and its parity bit
    flip_entry_bit(20, ROW_ADDR_LSB + random_below(ADDR_BITS));
    flip_entry_bit(21, ADDR_CHECK_LSB + random_below(ADDR_HAMMING));
    flip_entry_bit(22, ADDR_CHECK_LSB + ADDR_HAMMING);
    flip_entry_bit(39, ROW_ADDR_LSB + ADDR_BITS - 1);

    run_replay(cycles);
    expect_replay("corrected replay", 0);
    expect_value("done pulses", done_pulses, 1);
    expect_value("error pulses", error_pulses, 0);
    after_full_replay();
    expect_events("corrected replay", expected);
    finish_test("undo_correctable_entry", seed, "");
  endtask

  task automatic test_uncorrectable_row(int unsigned seed);
    event_t expected[$];
    int unsigned cycles;
    int unsigned first_bit;
    int unsigned second_bit;
    sram_row_t bad_row;
    start_test(seed);
    ready_mode = READY_RANDOM;
    ready_percent = 60;
    handoff_rows(60, 30, expected);

    // Two flips in codeword 2 of entry 25, with a correctable flip in codeword 0 beside them
    first_bit  = random_below(ECC_CODE_W);
    second_bit = (first_bit + 1 + random_below(ECC_CODE_W - 1)) % ECC_CODE_W;
    flip_entry_bit(25, row_bit(2, first_bit));
    flip_entry_bit(25, row_bit(2, second_bit));
    flip_entry_bit(25, row_bit(0, 7));
    bad_row = reference_entries[25].row;
    bad_row[row_bit(2, first_bit)] = ~bad_row[row_bit(2, first_bit)];
    bad_row[row_bit(2, second_bit)] = ~bad_row[row_bit(2, second_bit)];

    run_replay(cycles);
    repeat (50) @(negedge clk);
    expect_replay("stopped replay", 26);
    expect_value("done pulses", done_pulses, 0);
    expect_value("error pulses", error_pulses, 1);
    expected.push_back(make_event(
                       EVT_REPLAY_ERROR,
                       row_offset(
                           reference_entries[25].row_addr, 2
                       ),
                       reference_syndrome(
                           row_word(bad_row, 2))
                       ));
    expect_events("stopped replay", expected);
    finish_test("undo_uncorrectable_entry", seed, $sformatf(
                "flips at codeword bits %0d and %0d", first_bit, second_bit));
  endtask

  task automatic test_uncorrectable_address(int unsigned seed);
    event_t expected[$];
    int unsigned cycles;
    row_addr_t bad_addr;
    logic [ADDR_HAMMING:0] bad_check;
    start_test(seed);
    handoff_rows(30, 0, expected);
    flip_entry_bit(10, ROW_ADDR_LSB + 3);
    flip_entry_bit(10, ADDR_CHECK_LSB + 1);
    bad_addr  = reference_entries[10].row_addr ^ row_addr_t'(1 << 3);
    bad_check = reference_addr_check(reference_entries[10].row_addr) ^ 6'b000010;

    run_replay(cycles);
    repeat (20) @(negedge clk);
    expect_replay("stopped replay", 11);
    expect_value("error pulses", error_pulses, 1);
    expect_value("done pulses", done_pulses, 0);
    begin
      logic [ADDR_HAMMING:0] recomputed;
      recomputed = reference_addr_check(bad_addr);
      expected.push_back(make_event(
                         EVT_REPLAY_ERROR,
                         row_offset(
                             bad_addr, 0
                         ),
                         ECC_SYND_W'({
                           (^bad_addr) ^ (^bad_check),
                           recomputed[ADDR_HAMMING-1:0] ^ bad_check[ADDR_HAMMING-1:0]
                         })
                         ));
    end
    expect_events("bad address", expected);
    finish_test("undo_uncorrectable_address", seed, "");
  endtask

  task automatic test_output_commit(int unsigned seed);
    event_t expected[$];
    start_test(seed);
    handoff_rows(10, 0, expected);
    hold.output_commit = 1'b1;
    @(negedge clk);
    hold.output_commit = 1'b0;
    reference_output_committed = 1'b1;
    expected.push_back(make_event(EVT_OUTPUT_COMMIT, 0, '0));
    repeat (3) @(negedge clk);
    hold.output_commit = 1'b1;
    @(negedge clk);
    hold.output_commit = 1'b0;
    expect_flags("after two output commits");
    repeat (4) @(negedge clk);
    expect_events("once per epoch", expected);

    commit_log();
    expect_flags("after commit");

    // An output commit in the commit cycle belongs to the new epoch.
    hold.output_commit = 1'b1;
    commit_log();
    hold.output_commit = 1'b0;
    reference_output_committed = 1'b1;
    expected.push_back(make_event(EVT_OUTPUT_COMMIT, 0, '0));
    expect_flags("output commit in the commit cycle");

    // An overflow and an output commit in one cycle both reach the single event slot.
    commit_log();
    handoff_rows(UNDO_ENTRIES, 0, expected);
    hold.output_commit = 1'b1;
    handoff_row(row_addr_t'(next_random()), random_row(), 1'b0, expected);
    hold.output_commit = 1'b0;
    reference_output_committed = 1'b1;
    expected.push_back(make_event(EVT_OUTPUT_COMMIT, 0, '0));
    repeat (6) @(negedge clk);
    expect_flags("overflow with output commit");
    expect_events("output commit", expected);
    finish_test("undo_output_commit", seed, "");
  endtask

  task automatic test_backpressure(int unsigned seed);
    event_t expected[$];
    int unsigned cycles;
    start_test(seed);
    ready_mode = READY_RANDOM;
    ready_percent = 30;
    handoff_rows(200, 50, expected);
    run_replay(cycles);
    expect_replay("replay with backpressure", 0);
    expect_value("done pulses", done_pulses, 1);
    after_full_replay();
    expect_flags("after the replay");
    finish_test("undo_replay_backpressure", seed, $sformatf("200 rows in %0d cycles", cycles));
  endtask

  task automatic test_empty_replay(int unsigned seed);
    event_t expected[$];
    int unsigned cycles;
    start_test(seed);
    run_replay(cycles);
    expect_value("rows written", written.size(), 0);
    expect_value("done pulses", done_pulses, 1);
    if (cycles > 2) begin
      $display("ERROR: empty replay took %0d cycles", cycles);
      errors++;
    end
    handoff_rows(5, 0, expected);
    commit_log();
    run_replay(cycles);
    expect_value("rows written after commit", written.size(), 0);
    expect_value("done pulses", done_pulses, 2);
    finish_test("undo_empty_replay", seed, "");
  endtask

  // A reset in mid-replay empties the log, and a row in the first cycle after it is logged.
  task automatic test_reset_mid_replay(int unsigned seed);
    event_t expected[$];
    int unsigned cycles;
    start_test(seed);
    ready_mode = READY_SLOT;
    handoff_rows(120, 0, expected);
    ctl.replay_start = 1'b1;
    @(negedge clk);
    ctl.replay_start = 1'b0;
    repeat (40) @(negedge clk);
    expect_value("busy in mid-replay", 64'(ctl.replay_busy), 1);
    rst_n = 1'b0;
    @(negedge clk);
    expect_value("replay valid in reset", 64'(replay.valid), 0);
    expect_value("events in reset", 64'(events.valid), 0);
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    reference_entries.delete();
    mark_upsets.delete();
    expect_flags("first cycle after reset");
    expect_value("busy after reset", 64'(ctl.replay_busy), 0);
    expect_value("replay valid after reset", 64'(replay.valid), 0);
    handoff_rows(3, 0, expected);
    expect_flags("rows after reset");
    run_replay(cycles);
    expect_replay("replay after reset", 0);
    after_full_replay();
    finish_test("undo_reset_mid_replay", seed, "");
  endtask

  // MARKED CODEWORDS
  // Rows logged as read are replayed exactly as logged, next to codewords that take a
  // correctable upset in the log, and the replay ends without an error. A mark flipped on a
  // clean codeword changes nothing.
  task automatic test_marked_codeword(int unsigned seed);
    event_t expected[$];
    int unsigned cycles;
    int unsigned first;
    int unsigned single_bit;
    int unsigned marked_words;
    sram_row_t row;
    row_addr_t repeated_addr;
    start_test(seed);
    ready_mode = READY_RANDOM;
    ready_percent = 60;
    handoff_rows(12, 30, expected);

    // Entry 12: codeword 2 with a double error
    first = reference_entries.size();
    handoff_as_read(row_addr_t'(next_random()), make_double(random_row(), 2), expected);

    // Entry 13: every codeword uncorrectable, two of them with odd parity
    row = random_row();
    row = make_double(row, 0);
    row = make_triple(row, 1);
    row = make_double(row, 2);
    row = make_triple(row, 3);
    handoff_as_read(row_addr_t'(next_random()), row, expected);

    // Entry 14: codeword 1 with odd parity
    handoff_as_read(row_addr_t'(next_random()), make_triple(random_row(), 1), expected);

    // Entry 15: a double error in codeword 3 beside single errors in codewords 0 and 2
    single_bit = random_below(ECC_CODE_W);
    row = make_double(random_row(), 3);
    row = flip_row_bit(row, 0, single_bit);
    row = flip_row_bit(row, 2, random_below(ECC_CODE_W));
    handoff_as_read(row_addr_t'(next_random()), row, expected);

    // Entry 16: single error in codeword 1 beside a double error in codeword 0
    row = make_double(random_row(), 0);
    row = flip_row_bit(row, 1, random_below(ECC_CODE_W));
    handoff_as_read(row_addr_t'(next_random()), row, expected);
    handoff_rows(3, 30, expected);

    // Entries 20 and 21: a row logged with its uncorrectable codeword, then logged again after
    // the codeword was written whole
    repeated_addr = row_addr_t'(next_random());
    handoff_as_read(repeated_addr, make_double(random_row(), 0), expected);
    handoff_row(repeated_addr, random_row(), 1'b0, expected);
    handoff_rows(6, 30, expected);
    expect_flags("after the marked rows");

    foreach (reference_entries[index]) begin
      expect_value($sformatf("stored marks of entry %0d", index), 64'(stored_marks(index)),
                   64'(reference_entries[index].mark));
    end
    expect_value("mark classes", 64'(reference_entries[first+3].mark), 64'({
                 MARK_UE_EVEN, MARK_SINGLE, MARK_NONE, MARK_SINGLE}));

    // Correctable upsets in the log beside marked codewords and in a plain entry
    flip_entry_bit(first, row_bit(0, random_below(ECC_CODE_W)));
    flip_entry_bit(first + 2, row_bit(3, random_below(ECC_CODE_W)));
    flip_entry_bit(first + 3, row_bit(1, random_below(ECC_CODE_W)));
    flip_entry_bit(first + 5, row_bit(1, random_below(ECC_CODE_W)));

    // A log upset that undoes the single error of a marked codeword leaves it clean.
    flip_entry_bit(first + 3, row_bit(0, single_bit));
    reference_entries[first+3].row = flip_row_bit(reference_entries[first+3].row, 0, single_bit);

    // Marks set on clean codewords of plain entries
    flip_entry_mark(3, 0, 0);
    flip_entry_mark(4, 1, 1);
    flip_entry_mark(first + 6, 3, 0);

    run_replay(cycles);
    expect_replay("replay with marked codewords", 0);
    expect_value("done pulses", done_pulses, 1);
    expect_value("error pulses", error_pulses, 0);

    // Each codeword logged as uncorrectable reads as uncorrectable again
    marked_words = 0;
    for (int unsigned index = 0; index < written.size(); index++) begin
      automatic entry_t entry = reference_entries[reference_entries.size()-1-index];
      for (int unsigned word = 0; word < ROW_WORDS; word++) begin
        if (entry.mark[word] == MARK_UE_ODD || entry.mark[word] == MARK_UE_EVEN) begin
          marked_words++;
          expect_value($sformatf("row %0d codeword %0d uncorrectable after the replay", index, word
                       ), 64'(reference_uncorrectable(
                       reference_syndrome(row_word(written[index].row, word)))), 1);
        end
      end
    end
    expect_value("uncorrectable codewords replayed", marked_words, 9);
    after_full_replay();
    expect_flags("after the replay");
    expect_events("marked codewords", expected);
    finish_test("undo_marked_codeword", seed, $sformatf("28 rows in %0d cycles", cycles));
  endtask

  // One entry at index 8 of 14 holds the given row logged as read, and the given entry bits
  // are then flipped in the log. The replay must write the five newer rows and stop at that
  // entry, with the offset of the given codeword and either syndrome 0 (a marked codeword) or
  // the codeword's own.
  task automatic marked_stop_case(string where, sram_row_t row, int unsigned flips[$],
                                  int unsigned word, logic mark_error, ref event_t expected[$]);
    int unsigned cycles;
    int unsigned errors_before;
    sram_row_t   stored;
    commit_log();
    handoff_rows(8, 20, expected);
    handoff_as_read(row_addr_t'(next_random()), row, expected);
    handoff_rows(5, 20, expected);
    stored = row;
    foreach (flips[index]) begin
      flip_entry_bit(8, flips[index]);
      if (flips[index] < ROW_BITS) stored[flips[index]] = ~stored[flips[index]];
    end
    errors_before = error_pulses;
    run_replay(cycles);
    repeat (20) @(negedge clk);
    expect_replay(where, 9);
    expect_value({where, ": error pulses"}, error_pulses, errors_before + 1);
    expected.push_back(make_event(
                       EVT_REPLAY_ERROR,
                       row_offset(
                           reference_entries[8].row_addr, word
                       ),
                       mark_error ? '0 : reference_syndrome(
                           row_word(stored, word))
                       ));
    expect_events(where, expected);
  endtask

  task automatic test_marked_upset(int unsigned seed);
    event_t expected[$];
    int unsigned flips[$];
    int unsigned first_bit;
    int unsigned second_bit;
    int unsigned third_bit;
    int unsigned fourth_bit;
    sram_row_t row;
    sram_row_t trial;
    start_test(seed);
    ready_mode = READY_RANDOM;
    ready_percent = 70;

    flips = '{row_bit(2, random_below(ECC_CODE_W))};
    marked_stop_case("one upset in an even uncorrectable codeword", make_double(random_row(), 2),
                     flips, 2, 1'b1, expected);

    flips = '{row_bit(1, random_below(ECC_CODE_W))};
    marked_stop_case("one upset in an odd uncorrectable codeword", make_triple(random_row(), 1),
                     flips, 1, 1'b1, expected);

    // Two log upsets that turn a double error into a valid codeword: the four flipped positions
    // XOR to zero.
    forever begin
      first_bit  = random_below(ECC_CODE_W);
      second_bit = random_below(ECC_CODE_W);
      third_bit  = random_below(ECC_CODE_W);
      fourth_bit = ECC_CODE_W;
      for (int unsigned code_bit = 0; code_bit < ECC_CODE_W; code_bit++) begin
        if ((code_position(
                code_bit
            ) ^ code_position(
                first_bit
            ) ^ code_position(
                second_bit
            ) ^ code_position(
                third_bit
            )) == 0) begin
          fourth_bit = code_bit;
        end
      end
      if (first_bit != second_bit && first_bit != third_bit && second_bit != third_bit &&
          fourth_bit < ECC_CODE_W && fourth_bit != first_bit && fourth_bit != second_bit &&
          fourth_bit != third_bit) begin
        break;
      end
    end
    row   = flip_row_bit(flip_row_bit(random_row(), 0, first_bit), 0, second_bit);
    flips = '{row_bit(0, third_bit), row_bit(0, fourth_bit)};
    trial = flip_row_bit(flip_row_bit(row, 0, third_bit), 0, fourth_bit);
    expect_value("bench: four flips give a valid codeword", 64'(reference_syndrome(
                 row_word(trial, 0))), 0);
    marked_stop_case("two upsets that make a valid codeword", row, flips, 0, 1'b1, expected);

    // Two log upsets that make an odd uncorrectable codeword look correctable
    row = make_triple(random_row(), 3);
    forever begin
      first_bit = random_below(ECC_CODE_W);
      second_bit = random_below(ECC_CODE_W);
      trial = flip_row_bit(flip_row_bit(row, 3, first_bit), 3, second_bit);
      if (first_bit != second_bit && !reference_uncorrectable(
              reference_syndrome(row_word(trial, 3))
          )) begin
        break;
      end
    end
    flips = '{row_bit(3, first_bit), row_bit(3, second_bit)};
    marked_stop_case("two upsets that make a correctable codeword", row, flips, 3, 1'b1, expected);

    // A log upset beside the single error of a marked codeword
    row = make_double(random_row(), 1);
    first_bit = random_below(ECC_CODE_W);
    row = flip_row_bit(row, 2, first_bit);
    flips = '{row_bit(2, (first_bit + 1 + random_below(ECC_CODE_W - 1)) % ECC_CODE_W)};
    marked_stop_case("one upset in a codeword with one error", row, flips, 2, 1'b1, expected);

    // Mark upsets of an uncorrectable codeword
    flips = '{mark_bit(1, 1)};
    marked_stop_case("even mark read as single", make_double(random_row(), 1), flips, 1, 1'b1,
                     expected);
    flips = '{mark_bit(0, 0)};
    marked_stop_case("even mark read as odd", make_double(random_row(), 0), flips, 0, 1'b1,
                     expected);
    flips = '{mark_bit(3, 1)};
    marked_stop_case("odd mark lost", make_triple(random_row(), 3), flips, 3, 1'b0, expected);
    flips = '{mark_bit(2, 0)};
    marked_stop_case("odd mark read as even", make_triple(random_row(), 2), flips, 2, 1'b1,
                     expected);

    // A double upset in an unmarked codeword beside a marked one
    first_bit = random_below(ECC_CODE_W);
    flips = '{row_bit(3, first_bit), row_bit(3, (first_bit + 5) % ECC_CODE_W)};
    marked_stop_case("two upsets beside a marked codeword", make_double(random_row(), 1), flips, 3,
                     1'b0, expected);

    // The first failing codeword is reported, here the marked one.
    row = make_double(random_row(), 0);
    row = make_double(row, 3);
    first_bit = random_below(ECC_CODE_W);
    flips = '{
        row_bit(0, random_below(ECC_CODE_W)),
        row_bit(2, first_bit),
        row_bit(2, (first_bit + 9) % ECC_CODE_W)
    };
    marked_stop_case("marked and unmarked codewords both failing", row, flips, 0, 1'b1, expected);

    finish_test("undo_marked_upset", seed, "");
  endtask

  // MARK-ERROR REGISTER UPSETS
  // While the replay runs, one copy of the stage-2 mark-error register is flipped in every
  // cycle. A codeword out of its class must still stop the replay, and a clean log must still
  // replay in full.
  logic flip_mark_errors;
  int unsigned mark_error_flips;
  int unsigned corrected_seen;

  always @(negedge clk) begin
    if (flip_mark_errors && ctl.replay_busy) begin
      int unsigned position;
      position = random_below(ROW_WORDS);
      case (random_below(3))
        0: u_dut.u_replay.u_mark_error.g_copy[0].u_copy.copy_q[position] ^= 1'b1;
        1: u_dut.u_replay.u_mark_error.g_copy[1].u_copy.copy_q[position] ^= 1'b1;
        default: u_dut.u_replay.u_mark_error.g_copy[2].u_copy.copy_q[position] ^= 1'b1;
      endcase
      mark_error_flips++;
    end
    if (flip_mark_errors && tmr_corrected) corrected_seen++;
  end

  task automatic test_mark_error_upset(int unsigned seed);
    event_t expected[$];
    int unsigned flips[$];
    int unsigned cycles;
    start_test(seed);
    ready_mode = READY_RANDOM;
    ready_percent = 70;
    mark_error_flips = 0;
    corrected_seen = 0;
    flip_mark_errors = 1'b1;
    copy_flipped = 1'b1;

    flips = '{row_bit(2, random_below(ECC_CODE_W))};
    marked_stop_case("mark-error copies flipped, one upset in an even uncorrectable codeword",
                     make_double(random_row(), 2), flips, 2, 1'b1, expected);

    commit_log();
    handoff_rows(6, 20, expected);
    handoff_as_read(row_addr_t'(next_random()), make_double(random_row(), 1), expected);
    handoff_rows(6, 20, expected);
    run_replay(cycles);
    expect_replay("mark-error copies flipped, clean log", 0);
    after_full_replay();
    expect_events("mark-error copies flipped, clean log", expected);

    flip_mark_errors = 1'b0;
    repeat (4) @(negedge clk);
    copy_flipped = 1'b0;
    if (mark_error_flips == 0 || corrected_seen == 0) begin
      $display("ERROR: %0d mark-error copy flips, %0d corrected cycles", mark_error_flips,
               corrected_seen);
      errors++;
    end
    finish_test("undo_mark_error_upset", seed, $sformatf("%0d copy flips", mark_error_flips));
  endtask

  // One copy of the epoch register is flipped between rows. The flag rises, and the log keeps
  // every row and replays them in order.
  task automatic test_tmr_flag(int unsigned seed);
    event_t expected[$];
    int unsigned cycles;
    start_test(seed);
    handoff_rows(20, 40, expected);
    expect_value("correction flag cycles before the upset", corrected_cycles, 0);
    @(negedge clk);
    copy_flipped = 1'b1;
    u_dut.u_epoch.g_copy[1].u_copy.copy_q[0] = !u_dut.u_epoch.g_copy[1].u_copy.copy_q[0];
    repeat (4) @(negedge clk);
    copy_flipped = 1'b0;
    expect_value("correction flag rose after the upset", 64'(corrected_cycles != 0), 1);
    handoff_rows(20, 40, expected);
    expect_flags("after the copy upset");
    run_replay(cycles);
    expect_replay("replay after the copy upset", 0);
    after_full_replay();
    expect_events("replay order after the copy upset", expected);
    finish_test("undo_tmr_flag", seed, "");
  endtask

  // SEQUENCE
  initial begin
    cycle = 0;
    passed = 0;
    failed = 0;
    rst_n = 1'b0;
    ready_mode = READY_ALWAYS;
    ready_percent = 100;
    ready_seed = 1;
    handoff.valid = 1'b0;
    ctl.commit = 1'b0;
    ctl.replay_start = 1'b0;
    hold.output_commit = 1'b0;
    flip_mark_errors = 1'b0;

    test_replay_order(1);
    test_full_replay(2);
    test_commit(3);
    test_overflow(4);
    test_high_water(5);
    test_correctable(6);
    test_uncorrectable_row(7);
    test_uncorrectable_address(8);
    test_output_commit(9);
    test_backpressure(10);
    test_empty_replay(11);
    test_reset_mid_replay(12);
    test_inject_entry(13);
    test_marked_codeword(14);
    test_marked_upset(15);
    test_mark_error_upset(16);
    test_tmr_flag(16);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // CYCLE WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("ERROR: watchdog expired");
    $display("0 passed, 1 failed");
    $finish;
  end

endmodule
