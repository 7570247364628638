// Unit testbench of the shared SRAM controller against its own memory image and SECDED codec.
module cv_sram_tb;
  import cv_pkg::*;
  import cv_sram_tb_pkg::*;
  import cv_sram_txn_pkg::*;

  parameter int unsigned SRAM_BYTES = 65536;

  localparam int ROWS = SRAM_BYTES / ROW_BYTES;
  localparam int ROWS_PER_BANK = ROWS / SRAM_BANKS;
  localparam longint SYS_BASE = SRAM_BYTES - SYS_AREA_BYTES;
  localparam longint SLOT1_BASE = SYS_BASE + CKPT_SLOT_BYTES;
  localparam longint RING_BASE = SYS_BASE + 2 * CKPT_SLOT_BYTES;
  localparam longint WINDOW_BASE = 48'h0000_8000_0000;  // SRAM_BASE reset value
  localparam int CODEWORD_BYTES = ECC_DATA_W / 8;
  localparam real CLOCK_MHZ = 450.0;
  localparam int DISCOVERY_PATTERNS = 10;  // 2**10 > ROW_BITS

  // CLOCK AND RESETS
  logic clk = 1'b0;
  logic rst_por_n = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // UNIT UNDER TEST
  cv_cfg_if cfg ();
  cv_status_if status ();
  cv_drain_if idle ();
  cv_sram_if lane ();
  cv_sram_word_if word ();
  cv_sram_rec_if rec ();
  cv_sram_row_if replay ();
  cv_undo_handoff_if handoff ();
  cv_event_if #(.SLOTS(2)) events ();
  cv_inject_if inject ();
  logic tmr_corrected;

  // Injection requests; the arm is dropped after the fired pulse, as the register file drops it.
  logic inject_arm = 1'b0;
  logic [SRAM_OFFSET_W-1:0] inject_addr = '0;
  logic [INJECT_BIT_W-1:0] inject_bit0 = '0;
  logic [INJECT_BIT_W-1:0] inject_bit1 = '0;
  logic inject_two = 1'b0;
  int inject_fired = 0;

  assign inject.sram_arm = inject_arm;
  assign inject.sram_addr = inject_addr;
  assign inject.flip_bit0 = inject_bit0;
  assign inject.flip_bit1 = inject_bit1;
  assign inject.flip_two = inject_two;

  always @(posedge clk) begin
    if (inject.sram_fired) begin
      inject_fired++;
      inject_arm <= 1'b0;
    end
  end

  cv_sram_ctrl #(
      .SRAM_BYTES(SRAM_BYTES)
  ) dut (
      .clk            (clk),
      .rst_por_ni     (rst_por_n),
      .rst_ni         (rst_n),
      .cfg            (cfg),
      .lane           (lane),
      .word           (word),
      .rec            (rec),
      .replay         (replay),
      .handoff        (handoff),
      .events         (events),
      .status         (status),
      .idle           (idle),
      .inject         (inject),
      .tmr_corrected_o(tmr_corrected)
  );

  bind cv_ram_sp cv_sram_ram_probe #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_probe (
      .clk (clk),
      .en_i(en_i),
      .we_i(we_i)
  );

  bind cv_sram_queue cv_sram_queue_probe #(
      .WIDTH    (WIDTH),
      .DEPTH    (DEPTH),
      .CHECKED_W(CHECKED_W),
      .STORE_W  (STORE_W)
  ) u_queue_probe (
      .clk      (clk),
      .slot_push(slot_push),
      .head_load(head_load),
      .write_ptr(int'(pointers_q.write_ptr)),
      .read_ptr (int'(pointers_q.read_ptr)),
      .count    (int'(pointers_q.count))
  );

  // TEST CONTROL
  string test_name;
  int seed;
  longint watchdog_cycles;
  int checks = 0;
  int errors = 0;
  string first_error = "";
  bit finished = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR cycle=%0d %s", cycle, what);
      if (errors == 1) first_error = $sformatf("cycle=%0d %s", cycle, what);
    end
  endfunction

  task automatic finish_test(string reason = "");
    if (finished) return;
    finished = 1;
    if (reason != "") begin
      $display("TEST %s seed=%0d FAIL %s", test_name, seed, reason);
    end else if (errors != 0) begin
      $display("TEST %s seed=%0d FAIL %0d errors, first %s", test_name, seed, errors, first_error);
    end else if (checks == 0) begin
      $display("TEST %s seed=%0d FAIL no checks performed", test_name, seed);
    end else begin
      $display("TEST %s seed=%0d PASS (%0d checks)", test_name, seed, checks);
    end
    $finish;
  endtask

  // WATCHDOG
  longint progress_cycle = 0;

  always @(posedge clk) begin
    if (cycle >= watchdog_cycles) begin
      finish_test($sformatf("WATCHDOG at cycle %0d (limit)", cycle));
    end
    if ((r_expect.size() != 0 || b_expect.size() != 0) && cycle - progress_cycle > 50000) begin
      finish_test($sformatf("WATCHDOG at cycle %0d, no response for 50000 cycles", cycle));
    end
  end

  // REFERENCE IMAGE
  logic [7:0] image[SRAM_BYTES];
  bit known[SRAM_BYTES];
  int pending_rows[ROWS];

  // Planted upsets by codeword index, as flipped code bits.
  logic [ECC_CODE_W-1:0] planted[int];
  bit retired[int];
  int ce_events[int];
  int ue_events[int];
  int mbu_events[int];
  longint patrol_first[int];
  bit ignore_row[int];
  int access_ce_total = 0;
  int patrol_ce_total = 0;

  function automatic logic [ECC_DATA_W-1:0] image_codeword(longint addr);
    logic [ECC_DATA_W-1:0] data;
    longint base = addr & ~longint'(CODEWORD_BYTES - 1);
    for (int i = 0; i < CODEWORD_BYTES; i++) data[8*i+:8] = image[base+i];
    return data;
  endfunction

  function automatic sram_row_t image_row(int row);
    ecc_word_t [ROW_WORDS-1:0] words;
    for (int k = 0; k < ROW_WORDS; k++) words[k] = encode(image_codeword(row * ROW_BYTES + k * CODEWORD_BYTES));
    return interleave(words);
  endfunction

  function automatic int flip_count(logic [ECC_CODE_W-1:0] flips);
    return $countones(flips);
  endfunction

  function automatic bit codeword_uncorrectable(int index);
    return planted.exists(index) && flip_count(planted[index]) >= 2;
  endfunction

  // LANE TRANSACTION QUEUES
  sram_write aw_queue[$];
  sram_write b_expect[$];
  sram_read ar_queue[$];
  sram_read r_expect[$];
  axi_w_t w_queue[$];
  int aw_gap_pct = 20;
  int w_gap_pct = 20;
  int ar_gap_pct = 20;
  int r_ready_pct = 70;
  int b_ready_pct = 100;
  int handoff_ready_pct = 100;
  bit handoff_hold = 0;
  int handoff_gap_pct = 0;  // chance per cycle that READY drops for 3 to 12 cycles
  int handoff_gap_left = 0;
  logic [ORDER_IDX_W-1:0] next_aw_tag = '0;
  logic [ORDER_IDX_W-1:0] next_ar_tag = '0;

  typedef struct {
    int row;
    logic [ROW_DATA_W-1:0] data;
    logic [ROW_WORDS-1:0] care;
    logic [ROW_BYTES-1:0] known_bytes;
    logic [ROW_WORDS-1:0][ECC_CODE_W-1:0] flips;  // planted flips
  } handoff_expect_t;

  handoff_expect_t handoff_expect[$];
  int handoffs_seen = 0;
  int marked_handoffs = 0;

  function automatic void expect_handoff(int row);
    handoff_expect_t entry;
    entry.row = row;
    for (int k = 0; k < ROW_WORDS; k++) begin
      entry.data[k*ECC_DATA_W+:ECC_DATA_W] = image_codeword(row * ROW_BYTES + k * CODEWORD_BYTES);
      entry.care[k] = !codeword_uncorrectable(row * ROW_WORDS + k);
      entry.flips[k] = planted.exists(row * ROW_WORDS + k) ? planted[row*ROW_WORDS+k] : '0;
    end
    for (int i = 0; i < ROW_BYTES; i++) entry.known_bytes[i] = known[row*ROW_BYTES+i];
    handoff_expect.push_back(entry);
  endfunction

  // Syndrome class of an old codeword from its planted flips. A single flip is handed over as
  // read only in a row that holds an uncorrectable codeword.
  function automatic word_mark_e expected_mark(handoff_expect_t entry, int k);
    if (!entry.care[k]) return (^entry.flips[k]) ? MARK_UE_ODD : MARK_UE_EVEN;
    if (entry.flips[k] != '0 && entry.care != '1) return MARK_SINGLE;
    return MARK_NONE;
  endfunction

  // A row whose beats were all refused may or may not be rewritten and handed off. A row that a
  // burst reaches only with zero strobes, or only with partial writes onto uncorrectable
  // codewords, gets no log entry, so no hand-off of it is accepted.
  bit handoff_lenient[int];
  int zero_strobe_rows = 0;

  function automatic void refuse_handoff(int row, bit no_entry = 0, bit zero_strobes = 0);
    for (int i = handoff_expect.size() - 1; i >= 0; i--) begin
      if (handoff_expect[i].row == row) begin
        handoff_expect.delete(i);
        break;
      end
    end
    if (zero_strobes) zero_strobe_rows++;
    if (!no_entry) handoff_lenient[row] = 1;
  endfunction

  // Builds a write burst, applies it to the image in arrival order and queues it.
  // Beats that fall on the row zero_row, if one is given, carry no strobes.
  function automatic sram_write make_write(longint offset, int len, int size, axi_burst_e burst,
                                           int full_pct, logic [ECC_DATA_W-1:0] fixed_data = '0,
                                           bit use_fixed = 0, int zero_row = -1);
    sram_write write = new();
    bit system_area = offset >= SYS_BASE;
    int group_row = -1;
    bit group_applied = 0;
    bit group_zero = 0;
    write.ax = '0;
    write.ax.id = AXI_ID_W'($urandom);
    write.ax.addr = AXI_ADDR_W'(WINDOW_BASE | offset);
    write.ax.len = AXI_LEN_W'(len);
    write.ax.size = AXI_SIZE_W'(size);
    write.ax.burst = burst;
    write.ax.lock = ($urandom_range(15) == 0);
    write.ax.cache = AXI_CACHE_W'($urandom);
    write.tag = next_aw_tag;
    next_aw_tag++;
    write.resp = system_area ? RESP_SLVERR : RESP_OKAY;

    for (int beat = 0; beat <= len; beat++) begin
      axi_w_t w;
      longint addr = beat_address(offset, len, size, burst, beat);
      logic [AXI_STRB_W-1:0] lanes = beat_lanes(addr, size);
      longint base = addr & ~longint'(CODEWORD_BYTES - 1);
      int index = int'(base / CODEWORD_BYTES);
      int row = int'(addr / ROW_BYTES);
      w.data = use_fixed ? fixed_data : {$urandom, $urandom, $urandom, $urandom};
      w.check = encode(w.data).check;
      w.strb = ($urandom_range(99) < full_pct) ? lanes : lanes & AXI_STRB_W'($urandom);
      if (row == zero_row) w.strb = '0;
      w.last = (beat == len);
      write.beats.push_back(w);
      if (system_area) continue;

      if (row != group_row) begin
        if (group_row >= 0 && !group_applied) refuse_handoff(group_row, 1, group_zero);
        expect_handoff(row);
        write.rows.push_back(row);
        group_row = row;
        group_applied = 0;
        group_zero = 1;
      end
      if (w.strb != '0) group_zero = 0;

      // A partial write onto an uncorrectable codeword keeps the old bits.
      if (codeword_uncorrectable(index) && w.strb != '1) begin
        if (w.strb != '0) write.resp = RESP_SLVERR;
        continue;
      end
      if (w.strb != '0) group_applied = 1;
      if (planted.exists(index) && w.strb != '0) begin
        retired[index] = 1;
        planted.delete(index);
      end
      for (int i = 0; i < AXI_STRB_W; i++) begin
        if (w.strb[i]) begin
          image[base+i] = w.data[8*i+:8];
          known[base+i] = 1;
          write.bytes[base+i] = w.data[8*i+:8];
        end
      end
    end

    if (group_row >= 0 && !group_applied) refuse_handoff(group_row, 1, group_zero);
    foreach (write.rows[i]) pending_rows[write.rows[i]]++;
    foreach (r_expect[i]) begin
      foreach (r_expect[i].beat_addr[j]) begin
        if (overlaps_codeword(write, r_expect[i].beat_addr[j])) begin
          r_expect[i].later.push_back(write);
          break;
        end
      end
    end
    aw_queue.push_back(write);
    b_expect.push_back(write);
    return write;
  endfunction

  function automatic bit overlaps_codeword(sram_write write, longint addr);
    longint base = addr & ~longint'(CODEWORD_BYTES - 1);
    for (int i = 0; i < CODEWORD_BYTES; i++) if (write.bytes.exists(base + i)) return 1;
    return 0;
  endfunction

  // A read may not start while a write to one of its rows waits for B.
  function automatic bit read_blocked(longint offset, int len, int size, axi_burst_e burst);
    for (int beat = 0; beat <= len; beat++) begin
      longint addr = beat_address(offset, len, size, burst, beat);
      if (pending_rows[addr/ROW_BYTES] != 0) return 1;
    end
    return 0;
  endfunction

  function automatic sram_read make_read(longint offset, int len, int size, axi_burst_e burst);
    sram_read read = new();
    read.ax = '0;
    read.ax.id = AXI_ID_W'($urandom);
    read.ax.addr = AXI_ADDR_W'(WINDOW_BASE | offset);
    read.ax.len = AXI_LEN_W'(len);
    read.ax.size = AXI_SIZE_W'(size);
    read.ax.burst = burst;
    read.ax.lock = ($urandom_range(15) == 0);
    read.tag = next_ar_tag;
    next_ar_tag++;
    for (int beat = 0; beat <= len; beat++) begin
      longint addr = beat_address(offset, len, size, burst, beat);
      longint base = addr & ~longint'(CODEWORD_BYTES - 1);
      logic [AXI_STRB_W-1:0] known_lanes;
      for (int i = 0; i < CODEWORD_BYTES; i++) known_lanes[i] = known[base+i];
      read.beat_addr.push_back(addr);
      read.data.push_back(image_codeword(addr));
      read.known.push_back(known_lanes);
      read.resp.push_back(codeword_uncorrectable(int'(base / CODEWORD_BYTES)) ? RESP_SLVERR :
                          RESP_OKAY);
    end
    ar_queue.push_back(read);
    r_expect.push_back(read);
    return read;
  endfunction

  // LANE DRIVERS
  initial begin : aw_driver
    lane.aw_valid = 1'b0;
    lane.aw = '0;
    lane.aw_tag = '0;
    forever begin
      @(posedge clk);
      if (lane.aw_valid && lane.aw_ready) begin
        automatic sram_write write = aw_queue.pop_front();
        write.accepted = 1;
        foreach (write.beats[i]) w_queue.push_back(write.beats[i]);
        progress_cycle = cycle;
      end
      if (!rst_n || aw_queue.size() == 0) begin
        lane.aw_valid <= 1'b0;
      end else if (lane.aw_valid || $urandom_range(99) >= aw_gap_pct) begin
        lane.aw_valid <= 1'b1;
        lane.aw <= aw_queue[0].ax;
        lane.aw_tag <= aw_queue[0].tag;
      end else begin
        lane.aw_valid <= 1'b0;
      end
    end
  end

  // W beats follow only after their AW was taken, as the router steers them.
  initial begin : w_driver
    lane.w_valid = 1'b0;
    lane.w = '0;
    forever begin
      @(posedge clk);
      if (lane.w_valid && lane.w_ready) begin
        void'(w_queue.pop_front());
        progress_cycle = cycle;
      end
      if (!rst_n || w_queue.size() == 0) begin
        lane.w_valid <= 1'b0;
      end else if (lane.w_valid || $urandom_range(99) >= w_gap_pct) begin
        lane.w_valid <= 1'b1;
        lane.w <= w_queue[0];
      end else begin
        lane.w_valid <= 1'b0;
      end
    end
  end

  initial begin : ar_driver
    lane.ar_valid = 1'b0;
    lane.ar = '0;
    lane.ar_tag = '0;
    lane.ar_lost = 1'b0;
    forever begin
      @(posedge clk);
      if (lane.ar_valid && lane.ar_ready) begin
        void'(ar_queue.pop_front());
        progress_cycle = cycle;
      end
      if (!rst_n || ar_queue.size() == 0) begin
        lane.ar_valid <= 1'b0;
      end else if (lane.ar_valid || $urandom_range(99) >= ar_gap_pct) begin
        lane.ar_valid <= 1'b1;
        lane.ar <= ar_queue[0].ax;
        lane.ar_tag <= ar_queue[0].tag;
      end else begin
        lane.ar_valid <= 1'b0;
      end
    end
  end

  // READ DATA CHECK
  task automatic check_r_beat();
    sram_read read;
    int beat;
    bit [ECC_CODE_W-1:0] fixed;
    int syndrome;
    int result;
    if (r_expect.size() == 0) begin
      check(0, $sformatf("R beat tag %0d with no read outstanding", lane.r_tag));
      return;
    end
    read = r_expect[0];
    beat = read.beat;
    check(lane.r_tag == read.tag, $sformatf("R tag %0d, expected %0d", lane.r_tag, read.tag));
    check(lane.r.id == read.ax.id, $sformatf("R id %0d, expected %0d", lane.r.id, read.ax.id));
    check(lane.r.last == (beat == int'(read.ax.len)), $sformatf(
          "R last %0b on beat %0d of %0d", lane.r.last, beat, read.ax.len + 1));
    check(lane.r.resp == read.resp[beat], $sformatf(
          "R resp %s at 0x%0h, expected %s", lane.r.resp.name(), read.beat_addr[beat],
          read.resp[beat].name()));
    if (read.resp[beat] == RESP_OKAY && lane.r.resp == RESP_OKAY) begin
      result = cv_dpi_decode(lane.r.word, fixed, syndrome);
      check(result != DECODE_UNCORRECTABLE, $sformatf(
            "R word at 0x%0h with OKAY does not decode (syndrome 0x%0h)", read.beat_addr[beat],
            syndrome));
      for (int i = 0; i < CODEWORD_BYTES; i++) begin
        logic [7:0] got = fixed[8*i+:8];
        longint addr = (read.beat_addr[beat] & ~longint'(CODEWORD_BYTES - 1)) + i;
        bit ok = !read.known[beat][i] || got == read.data[beat][8*i+:8];
        foreach (read.later[j]) if (read.later[j].bytes.exists(addr) && read.later[j].bytes[addr] == got) ok = 1;
        if (!ok) begin
          check(0, $sformatf("R data at 0x%0h: 0x%02h, expected 0x%02h", addr, got,
                             read.data[beat][8*i+:8]));
          break;
        end
      end
      checks++;
    end
    read.beat++;
    if (beat == int'(read.ax.len)) void'(r_expect.pop_front());
  endtask

  initial begin : r_monitor
    lane.r_ready = 1'b0;
    forever begin
      @(posedge clk);
      if (lane.r_valid && lane.r_ready) begin
        check_r_beat();
        progress_cycle = cycle;
      end
      lane.r_ready <= rst_n && ($urandom_range(99) < r_ready_pct);
    end
  end

  initial begin : b_monitor
    lane.b_ready = 1'b0;
    forever begin
      @(posedge clk);
      if (lane.b_valid && lane.b_ready) begin
        progress_cycle = cycle;
        if (b_expect.size() == 0) begin
          check(0, $sformatf("B tag %0d with no write outstanding", lane.b_tag));
        end else begin
          automatic sram_write write = b_expect.pop_front();
          check(lane.b_tag == write.tag, $sformatf("B tag %0d, expected %0d", lane.b_tag, write.tag));
          check(lane.b.id == write.ax.id, $sformatf("B id %0d, expected %0d", lane.b.id, write.ax.id));
          check(lane.b.resp == write.resp, $sformatf(
                "B resp %s for write at 0x%0h, expected %s", lane.b.resp.name(), write.ax.addr,
                write.resp.name()));
          foreach (write.rows[i]) pending_rows[write.rows[i]]--;
          write.done_cycle = cycle;
        end
      end
      lane.b_ready <= rst_n && ($urandom_range(99) < b_ready_pct);
    end
  end

  // TMR copies and queue flops are upset only by the queue upset test
  bit upsets_planted = 0;
  longint corrected_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && !finished && !upsets_planted) check(!tmr_corrected, "tmr_corrected_o without an upset copy");
    if (rst_n && tmr_corrected) corrected_cycles++;
  end

  // PORTS IN RESET
  int reset_cycles = 0;

  always @(posedge clk) begin
    reset_cycles <= rst_n ? 0 : reset_cycles + 1;
    if (reset_cycles >= 1 && !rst_n && !finished) begin
      check(!lane.aw_ready && !lane.w_ready && !lane.ar_ready, "lane port ready during reset");
      check(!word.req_ready && !rec.req_ready && !replay.ready, "internal port ready during reset");
    end
  end

  // PORT TRACE
  bit trace = 0;

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (word.req_valid && word.req_ready) $display("TRACE cycle=%0d word %s 0x%0h 0x%016h", cycle,
                                                     word.req_write ? "write" : "read", word.req_addr, word.req_wdata);
      if (word.rsp_valid) $display("TRACE cycle=%0d word rsp 0x%016h err %0b", cycle, word.rsp_rdata, word.rsp_error);
      if (rec.req_valid && rec.req_ready) $display("TRACE cycle=%0d rec 0x%0h", cycle, rec.req_addr);
      if (replay.valid && replay.ready) $display("TRACE cycle=%0d replay row 0x%0h", cycle, replay.row_addr);
      if (handoff.valid) $display("TRACE cycle=%0d hand-off row 0x%0h ready %0b", cycle, handoff.row_addr,
                                  handoff.ready);
      if (lane.aw_valid && lane.aw_ready) $display("TRACE cycle=%0d AW 0x%0h len %0d size %0d %s", cycle,
                                                   lane.aw.addr, lane.aw.len, lane.aw.size, lane.aw.burst.name());
      if (lane.ar_valid && lane.ar_ready) $display("TRACE cycle=%0d AR 0x%0h len %0d size %0d %s", cycle,
                                                   lane.ar.addr, lane.ar.len, lane.ar.size, lane.ar.burst.name());
    end
  end

  // HAND-OFF CHECK
  longint handoff_time = -1;
  int handoff_bank = 0;

  initial begin : handoff_monitor
    handoff.ready = 1'b0;
    forever begin
      @(posedge clk);
      if (handoff.valid && handoff.ready) begin
        automatic int row = int'(handoff.row_addr);
        automatic int found = -1;
        handoffs_seen++;
        foreach (handoff_expect[i]) begin
          if (handoff_expect[i].row == row) begin
            found = i;
            break;
          end
        end
        check(row < ROWS, $sformatf("hand-off row address 0x%0h beyond the SRAM", row));
        check(found >= 0 || handoff_lenient.exists(row), $sformatf(
              "hand-off of row 0x%0h with no logged RMW expected", row));
        if (found >= 0) begin
          automatic ecc_word_t [ROW_WORDS-1:0] words;
          automatic handoff_expect_t entry = handoff_expect[found];
          handoff_expect.delete(found);
          deinterleave(handoff.row, words);
          for (int k = 0; k < ROW_WORDS; k++) begin
            automatic bit [ECC_CODE_W-1:0] fixed;
            automatic int syndrome;
            automatic int result = cv_dpi_decode(words[k], fixed, syndrome);
            automatic bit data_known = (entry.known_bytes[k*CODEWORD_BYTES+:CODEWORD_BYTES] == '1);
            check(handoff.mark[k] == expected_mark(entry, k), $sformatf(
                  "hand-off row 0x%0h codeword %0d: mark %s, expected %s", row, k,
                  handoff.mark[k].name(), expected_mark(entry, k).name()));
            // A row with an uncorrectable codeword leaves as read: the encoded image with the
            // planted flips.
            if (entry.care != '1) begin
              if (!entry.care[k]) marked_handoffs++;
              if (data_known) begin
                check(words[k] == (encode(entry.data[k*ECC_DATA_W+:ECC_DATA_W]) ^ entry.flips[k]),
                      $sformatf("hand-off row 0x%0h codeword %0d not as read", row, k));
              end
            end
            if (entry.care[k]) begin
              automatic logic [ECC_DATA_W-1:0] mask;
              for (int i = 0; i < CODEWORD_BYTES; i++) mask[8*i+:8] = {8{entry.known_bytes[k*CODEWORD_BYTES+i]}};
              check(result != DECODE_UNCORRECTABLE && (fixed[ECC_DATA_W-1:0] & mask) ==
                    (entry.data[k*ECC_DATA_W+:ECC_DATA_W] & mask), $sformatf(
                    "hand-off row 0x%0h codeword %0d: 0x%032h, expected 0x%032h", row, k,
                    fixed[ECC_DATA_W-1:0], entry.data[k*ECC_DATA_W+:ECC_DATA_W]));
            end
          end
        end
        handoff_time = $time;
        handoff_bank = row % SRAM_BANKS;
      end
      if (handoff_gap_left > 0) begin
        handoff_gap_left--;
      end else if (handoff_gap_pct != 0 && $urandom_range(99) < handoff_gap_pct) begin
        handoff_gap_left = $urandom_range(12, 3);
      end
      handoff.ready <= !handoff_hold && (handoff_gap_left == 0) &&
          ($urandom_range(99) < handoff_ready_pct);
    end
  end

  // The old row leaves in the cycle its row write issues.
  always @(negedge clk) begin
    if (handoff_time >= 0 && mapped) begin
      automatic bit written = 0;
      foreach (bank_probes[handoff_bank][i]) begin
        if (probe_write_time[bank_probes[handoff_bank][i]] == handoff_time) written = 1;
      end
      check(written, $sformatf("hand-off of bank %0d without a row write in its cycle", handoff_bank));
      handoff_time = -1;
    end
  end

  // IDLE FLAG CHECK
  // Checked after the edge, when the monitors have taken this edge's responses.
  always @(negedge clk) begin
    if (rst_n && idle.sram_idle && !finished) begin
      automatic int open_writes = 0;
      foreach (b_expect[i]) if (b_expect[i].accepted) open_writes++;
      check(open_writes == 0, $sformatf("idle with %0d accepted writes waiting for B", open_writes));
      check(r_expect.size() == ar_queue.size(), $sformatf(
            "idle with %0d accepted reads not finished", r_expect.size() - ar_queue.size()));
      check(word_open == 0, $sformatf("idle with %0d word requests not answered", word_open));
      check(!handoff.valid, "idle with a hand-off offered");
      check(!lane.b_valid && !lane.r_valid, "idle with a response waiting");
    end
  end

  // EVENT CHECK
  typedef struct {
    longint cycle;
    int slot;
    event_t rec;
  } event_seen_t;

  event_seen_t event_log[$];
  int queue_ue_seen[$];

  // The full-reset and rollback requests are raised only where a test loses an entry on purpose.
  bit fatal_expected = 0;
  bit fatal_reported = 0;
  int rollback_requests = 0;

  always @(posedge clk) begin
    if (rst_n && !finished && idle.sram_fatal && !fatal_expected && !fatal_reported) begin
      check(0, "full-reset request from the controller without a lost queue entry");
      fatal_reported = 1;
    end
    if (rst_n && idle.sram_rollback) rollback_requests++;
  end

  function automatic void check_event(int slot, event_t record);
    int index = int'(record.addr / CODEWORD_BYTES);
    int row = int'(record.addr / ROW_BYTES);
    event_seen_t seen;
    seen.cycle = cycle;
    seen.slot = slot;
    seen.rec = record;
    event_log.push_back(seen);
    if (record.kind == EVT_QUEUE_UE) begin
      check(slot == 0 && record.lane == '0 && record.syndrome == '0 && record.addr <= 8, $sformatf(
            "QUEUE_UE in slot %0d, lane %0d, address 0x%0h, syndrome 0x%0h", slot, record.lane,
            record.addr, record.syndrome));
      queue_ue_seen.push_back(int'(record.addr));
      return;
    end
    if (ignore_row.exists(row)) return;
    check(record.lane == '0, "event with a non-zero lane");
    check(record.addr < SRAM_BYTES, $sformatf("event address 0x%0h beyond the SRAM", record.addr));
    if (slot == 0) begin
      check(record.kind inside {EVT_SRAM_CE, EVT_SRAM_UE}, $sformatf(
            "access slot carries %s", record.kind.name()));
    end else begin
      check(record.kind inside {EVT_PATROL_CE, EVT_PATROL_UE, EVT_MBU}, $sformatf(
            "patrol slot carries %s", record.kind.name()));
    end

    if (record.kind == EVT_MBU) begin
      int dirty = 0;
      for (int k = 0; k < ROW_WORDS; k++) begin
        if (planted.exists(row * ROW_WORDS + k) || retired.exists(row * ROW_WORDS + k)) dirty++;
      end
      check(dirty >= 2, $sformatf("MBU on row 0x%0h, which holds %0d planted codewords", row, dirty));
      mbu_events[row] = mbu_events.exists(row) ? mbu_events[row] + 1 : 1;
      return;
    end

    check(record.addr % CODEWORD_BYTES == 0, $sformatf(
          "%s address 0x%0h not codeword aligned", record.kind.name(), record.addr));
    if (!planted.exists(index) && !retired.exists(index)) begin
      check(0, $sformatf("%s on clean codeword 0x%0h", record.kind.name(), record.addr));
      return;
    end
    if (planted.exists(index)) begin
      bit correctable = flip_count(planted[index]) == 1;
      check(record.syndrome == flip_syndrome(planted[index]), $sformatf(
            "%s at 0x%0h syndrome 0x%0h, expected 0x%0h", record.kind.name(), record.addr, record.syndrome,
            flip_syndrome(planted[index])));
      check(correctable == (record.kind inside {EVT_SRAM_CE, EVT_PATROL_CE}), $sformatf(
            "%s at 0x%0h with %0d planted flips", record.kind.name(), record.addr, flip_count(
            planted[index])));
    end
    if (record.kind inside {EVT_SRAM_CE, EVT_PATROL_CE}) begin
      ce_events[index] = ce_events.exists(index) ? ce_events[index] + 1 : 1;
    end else begin
      ue_events[index] = ue_events.exists(index) ? ue_events[index] + 1 : 1;
    end
    if (record.kind == EVT_SRAM_CE) access_ce_total++;
    if (record.kind == EVT_PATROL_CE) patrol_ce_total++;
    if (slot == 1 && !patrol_first.exists(row)) patrol_first[row] = cycle;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (events.valid[slot]) check_event(slot, events.event_rec[slot]);
      end
    end
  end

  // RAM ACCESS
  int bank_probes[SRAM_BANKS][$];
  int map_probe[SRAM_BANKS][ROW_BITS];
  int map_bit[SRAM_BANKS][ROW_BITS];
  bit mapped = 0;

  task automatic probe_request(probe_op_e op, int target, int addr, int bit_index = 0);
    probe_target = target;
    probe_addr = addr;
    probe_bit = bit_index;
    probe_op = op;
    wait (probe_op == PROBE_IDLE);
  endtask

  task automatic peek_row(int row, output sram_row_t value);
    int bank = row % SRAM_BANKS;
    int addr = row / SRAM_BANKS;
    bit [PROBE_DATA_W-1:0] words[MAX_PROBES];
    foreach (bank_probes[bank][i]) begin
      probe_request(PROBE_PEEK, bank_probes[bank][i], addr);
      words[bank_probes[bank][i]] = probe_data;
    end
    for (int b = 0; b < ROW_BITS; b++) value[b] = words[map_probe[bank][b]][map_bit[bank][b]];
  endtask

  task automatic flip_row_bit(int row, int row_bit);
    int bank = row % SRAM_BANKS;
    probe_request(PROBE_FLIP, map_probe[bank][row_bit], row / SRAM_BANKS, map_bit[bank][row_bit]);
  endtask

  // Flips a code bit of one codeword in the RAM and records it.
  task automatic plant(int index, int code_bit);
    int row = index / ROW_WORDS;
    int k = index % ROW_WORDS;
    logic [ECC_CODE_W-1:0] flips = planted.exists(index) ? planted[index] : '0;
    flips[code_bit] = ~flips[code_bit];
    planted[index] = flips;
    if (flips == '0) planted.delete(index);
    flip_row_bit(row, ROW_WORDS * code_bit + k);
  endtask

  // Four adjacent physical bits of a row, one in each codeword.
  task automatic plant_burst(int row, int first_bit);
    for (int b = first_bit; b < first_bit + ROW_WORDS; b++) plant(row * ROW_WORDS + b % ROW_WORDS, b / ROW_WORDS);
  endtask

  // Codewords of a row as decoded by the reference.
  task automatic row_state(int row, output int result[ROW_WORDS]);
    sram_row_t value;
    ecc_word_t [ROW_WORDS-1:0] words;
    peek_row(row, value);
    deinterleave(value, words);
    for (int k = 0; k < ROW_WORDS; k++) begin
      bit [ECC_CODE_W-1:0] fixed;
      int syndrome;
      result[k] = cv_dpi_decode(words[k], fixed, syndrome);
    end
  endtask

  // INTERNAL PORT DRIVERS
  logic [STATE_DATA_W-1:0] word_rsp_data[$];
  bit word_rsp_error[$];

  int word_open = 0;

  always @(posedge clk) begin
    if (rst_n && word.rsp_valid) begin
      word_rsp_data.push_back(word.rsp_rdata);
      word_rsp_error.push_back(word.rsp_error);
      word_open--;
    end
  end

  // Request drivers leave VALID high after a handshake and a falling-edge process drops it,
  // because back-to-back calls that cleared and set VALID with two non-blocking assignments in
  // one time step lost the second request under Verilator.
  bit word_drop;
  bit rec_drop;
  bit replay_drop;

  always @(negedge clk) begin
    if (word_drop) word.req_valid <= 1'b0;
    if (rec_drop) rec.req_valid <= 1'b0;
    if (replay_drop) replay.valid <= 1'b0;
    word_drop = 0;
    rec_drop = 0;
    replay_drop = 0;
  end

  task automatic word_request(bit write, longint offset, logic [STATE_DATA_W-1:0] data);
    word_drop = 0;
    word.req_valid <= 1'b1;
    word.req_write <= write;
    word.req_addr <= SRAM_OFFSET_W'(offset);
    word.req_wdata <= data;
    do @(posedge clk); while (!word.req_ready);
    word_drop = 1;
    word_open++;
    progress_cycle = cycle;
  endtask

  task automatic rec_request(longint offset, ecc_word_t value);
    rec_drop = 0;
    rec.req_valid <= 1'b1;
    rec.req_addr <= SRAM_OFFSET_W'(offset);
    rec.req_word <= value;
    do @(posedge clk); while (!rec.req_ready);
    rec_drop = 1;
  endtask

  task automatic replay_request(int row, sram_row_t value, word_mark_e [ROW_WORDS-1:0] mark = '0);
    replay_drop = 0;
    replay.valid <= 1'b1;
    replay.row_addr <= SRAM_ROW_ADDR_W'(row);
    replay.row <= value;
    replay.mark <= mark;
    do @(posedge clk); while (!replay.ready);
    replay_drop = 1;
  endtask

  // Applies a whole row to the image, as replay writes it.
  function automatic void image_replay(int row, sram_row_t value);
    ecc_word_t [ROW_WORDS-1:0] words;
    deinterleave(value, words);
    for (int k = 0; k < ROW_WORDS; k++) begin
      for (int i = 0; i < CODEWORD_BYTES; i++) begin
        image[row*ROW_BYTES+k*CODEWORD_BYTES+i] = words[k].data[8*i+:8];
        known[row*ROW_BYTES+k*CODEWORD_BYTES+i] = 1;
      end
      planted.delete(row * ROW_WORDS + k);
    end
  endfunction

  // SEQUENCING HELPERS
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain();
    int waited = 0;
    while (aw_queue.size() != 0 || ar_queue.size() != 0 || w_queue.size() != 0 || r_expect.size() != 0
           || b_expect.size() != 0) begin
      @(posedge clk);
    end
    wait_cycles(16);
    while (!idle.sram_idle && waited < 256) begin
      @(posedge clk);
      waited++;
    end
    check(idle.sram_idle, "controller not idle 256 cycles after the lane traffic ended");
  endtask

  task automatic wait_outstanding(int reads, int writes);
    while (r_expect.size() > reads || b_expect.size() > writes) @(posedge clk);
  endtask

  task automatic power_on();
    int nonzero = 0;
    longint start;
    rst_por_n = 1'b0;
    rst_n = 1'b0;
    wait_cycles(8);
    for (int p = 0; p < probe_count; p++) begin
      probe_request(PROBE_COUNT_NONZERO, p, ROWS_PER_BANK);
      nonzero += probe_result;
    end
    if (probe_count == 0) finish_test("no cv_ram_sp found under the controller");
    if (nonzero == 0) finish_test("RAM starts all zero, run with +verilator+rand+reset+2");
    @(posedge clk);
    rst_por_n <= 1'b1;
    rst_n <= 1'b1;
    start = cycle;
    while (!status.sram_ready) begin
      @(posedge clk);
      if (cycle - start > 4 * ROWS_PER_BANK + 1000) finish_test("WATCHDOG sram_ready never rose");
    end
    $display("INFO fill took %0d cycles for %0d rows per bank", cycle - start, ROWS_PER_BANK);
    check(cycle - start >= ROWS_PER_BANK, $sformatf("sram_ready after %0d cycles, faster than a fill",
                                                    cycle - start));
    nonzero = 0;
    for (int p = 0; p < probe_count; p++) begin
      probe_request(PROBE_COUNT_NONZERO, p, ROWS_PER_BANK);
      nonzero += probe_result;
    end
    check(nonzero == 0, $sformatf("%0d RAM words not zero when sram_ready rose", nonzero));
    for (int a = 0; a < SRAM_BYTES; a++) begin
      image[a] = '0;
      known[a] = 1;
    end
  endtask

  // Finds each row bit in the RAMs by replaying rows that spell the bit index. Those rows do not
  // decode, so the controller raises its full-reset request, and a supervisor reset clears it.
  task automatic discover_map();
    bit [PROBE_DATA_W-1:0] codes[MAX_PROBES][DISCOVERY_PATTERNS];
    int found[SRAM_BANKS];
    fatal_expected = 1;
    for (int bank = 0; bank < SRAM_BANKS; bank++) begin
      int row = (ROWS_PER_BANK - 1) * SRAM_BANKS + bank;
      ignore_row[row] = 1;
      for (int pattern = 0; pattern < DISCOVERY_PATTERNS; pattern++) begin
        sram_row_t value;
        for (int b = 0; b < ROW_BITS; b++) value[b] = 1'(((b + 1) >> pattern) & 1);
        replay_request(row, value);
        wait_cycles(24);
        for (int p = 0; p < probe_count; p++) begin
          probe_request(PROBE_PEEK, p, ROWS_PER_BANK - 1);
          codes[p][pattern] = probe_data;
        end
      end
      found[bank] = 0;
      for (int p = 0; p < probe_count; p++) begin
        bit used = 0;
        for (int b = 0; b < probe_width[p]; b++) begin
          int code = 0;
          for (int pattern = 0; pattern < DISCOVERY_PATTERNS; pattern++) code |= int'(codes[p][pattern][b]) << pattern;
          if (code != 0 && code <= ROW_BITS) begin
            map_probe[bank][code-1] = p;
            map_bit[bank][code-1] = b;
            found[bank]++;
            used = 1;
          end
        end
        if (used) bank_probes[bank].push_back(p);
      end
      replay_request(row, '0);
      wait_cycles(24);
      ignore_row.delete(row);
    end
    check(idle.sram_fatal, "replay rows that do not decode raised no full-reset request");
    check(queue_ue_seen.size() != 0, "replay rows that do not decode posted no QUEUE_UE");
    foreach (queue_ue_seen[i]) check(queue_ue_seen[i] == 6, "discovery QUEUE_UE names another queue");
    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(6);
    rst_n <= 1'b1;
    @(posedge clk);
    fatal_expected = 0;
    queue_ue_seen.delete();
    for (int bank = 0; bank < SRAM_BANKS; bank++) begin
      if (found[bank] != ROW_BITS) finish_test($sformatf("RAM map of bank %0d found %0d of %0d bits",
                                                         bank, found[bank], ROW_BITS));
    end
    mapped = 1;
    check(1, "RAM map");
  endtask

  // Reads the whole lane-visible SRAM back and compares it with the image.
  task automatic read_back_all();
    for (longint offset = 0; offset < SRAM_BYTES; offset += 4096) begin
      wait_outstanding(15, 16);
      void'(make_read(offset, 255, 4, BURST_INCR));
    end
    drain();
  endtask

  // RANDOM TRAFFIC
  int hot_rows[$];
  longint lane_limit = SYS_BASE;

  function automatic longint random_offset(bit allow_system, int size, int len, axi_burst_e burst);
    longint offset;
    longint bytes = longint'(1) << size;
    longint span = burst == BURST_FIXED ? bytes : bytes * (len + 1);
    if (hot_rows.size() != 0 && $urandom_range(99) < 40
        && longint'(hot_rows[0]) * ROW_BYTES < lane_limit) begin
      offset = longint'(hot_rows[$urandom_range(hot_rows.size() - 1)]) * ROW_BYTES + $urandom_range(ROW_BYTES - 1);
    end else begin
      offset = longint'($urandom_range(allow_system ? SRAM_BYTES - 1 : lane_limit - 1));
    end
    if (burst == BURST_WRAP) begin
      offset &= ~(bytes - 1);
    end else if (burst == BURST_INCR) begin
      // stay inside one 4 KiB page
      if ((offset % 4096) + span > 4096) offset = (offset & ~longint'(4095)) + 4096 - span;
      if ($urandom_range(3) == 0) offset &= ~(bytes - 1);
    end else begin
      offset &= ~(bytes - 1);
    end
    if (!allow_system && offset + span > lane_limit) offset = lane_limit - 4096;
    return offset;
  endfunction

  task automatic random_burst(output int len, output int size, output axi_burst_e burst);
    int pick = $urandom_range(99);
    size = $urandom_range(99) < 60 ? 4 : $urandom_range(3);
    if (pick < 15) begin
      burst = BURST_WRAP;
      len = (2 << $urandom_range(3)) - 1;
    end else if (pick < 25) begin
      burst = BURST_FIXED;
      len = $urandom_range(7);
    end else begin
      burst = BURST_INCR;
      len = $urandom_range(99) < 50 ? $urandom_range(3) : $urandom_range(99) < 90 ? $urandom_range(15) :
          $urandom_range(255);
    end
    if ($urandom_range(99) < 3) len = 255;
  endtask

  // An upset planted under an RMW in flight is overwritten, so planting waits for quiet rows.
  function automatic bit row_busy(int row);
    if (pending_rows[row] != 0) return 1;
    foreach (r_expect[i]) begin
      foreach (r_expect[i].beat_addr[j]) if (r_expect[i].beat_addr[j] / ROW_BYTES == row) return 1;
    end
    return 0;
  endfunction

  task automatic random_traffic(int count, int upset_pct, bit allow_system);
    for (int n = 0; n < count; n++) begin
      int len;
      int size;
      axi_burst_e burst;
      longint offset;
      random_burst(len, size, burst);
      offset = random_offset(allow_system, size, len, burst);
      if ($urandom_range(99) < 50) begin
        wait_outstanding(16, 15);
        void'(make_write(offset, len, size, burst, 60));
      end else begin
        int tries = 0;
        while (read_blocked(offset, len, size, burst) && tries < 200) begin
          @(posedge clk);
          tries++;
        end
        if (read_blocked(offset, len, size, burst)) continue;
        wait_outstanding(15, 16);
        void'(make_read(offset, len, size, burst));
      end
      if (upset_pct != 0 && $urandom_range(99) < upset_pct) begin
        int index = $urandom_range(SYS_BASE / CODEWORD_BYTES - 1);
        if (row_busy(index / ROW_WORDS)) begin
        end else if ($urandom_range(3) == 0) begin
          int row = index / ROW_WORDS;
          if (!planted.exists(row * ROW_WORDS) && !planted.exists(row * ROW_WORDS + 1)
              && !planted.exists(row * ROW_WORDS + 2) && !planted.exists(row * ROW_WORDS + 3)) begin
            plant_burst(row, $urandom_range(ROW_BITS - ROW_WORDS));
          end
        end else if (!planted.exists(index)) begin
          plant(index, $urandom_range(ECC_CODE_W - 1));
        end
      end
      if ($urandom_range(3) == 0) wait_cycles($urandom_range(8));
    end
    drain();
  endtask

  // Every planted single error must be reported and, once read, gone from the RAM.
  task automatic sweep_planted();
    int indices[$];
    foreach (planted[index]) indices.push_back(index);
    foreach (indices[i]) begin
      wait_outstanding(15, 16);
      void'(make_read(longint'(indices[i]) * CODEWORD_BYTES, 0, 4, BURST_INCR));
    end
    drain();
    wait_cycles(64);
    foreach (indices[i]) begin
      int state[ROW_WORDS];
      int index = indices[i];
      check(ce_events.exists(index) || ue_events.exists(index) || mbu_events.exists(index / ROW_WORDS), $sformatf(
            "planted codeword 0x%0h never reported", index * CODEWORD_BYTES));
      row_state(index / ROW_WORDS, state);
      if (flip_count(planted[index]) == 1) begin
        check(state[index%ROW_WORDS] == DECODE_CLEAN, $sformatf(
              "codeword 0x%0h still holds its error after a corrected read", index * CODEWORD_BYTES));
      end
    end
    foreach (indices[i]) if (flip_count(planted[indices[i]]) == 1) planted.delete(indices[i]);
  endtask

  function automatic void check_handoffs_done();
    check(handoff_expect.size() == 0, $sformatf(
          "%0d logged RMWs never handed off, first row 0x%0h", handoff_expect.size(),
          handoff_expect.size() != 0 ? handoff_expect[0].row : 0));
  endfunction

  // DIRECTED TESTS
  task automatic test_fill_reset();
    sram_row_t old_row;
    sram_row_t during;
    longint start;
    random_traffic(200, 0, 0);

    // supervisor reset keeps contents, a planted error included
    plant(37 * ROW_WORDS + 2, 5);
    peek_row(37, old_row);
    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(2 * ROWS_PER_BANK);
    peek_row(37, during);
    check(during == old_row, "row changed during a supervisor reset");
    rst_n <= 1'b1;
    start = cycle;

    // an access in the first cycle after reset
    void'(make_read(37 * ROW_BYTES, 3, 4, BURST_INCR));
    @(posedge clk);
    while (!status.sram_ready && cycle - start < 64) @(posedge clk);
    check(status.sram_ready, $sformatf("sram_ready not back %0d cycles after a supervisor reset",
                                      cycle - start));
    drain();
    check(ce_events.exists(37 * ROW_WORDS + 2), "error planted before the supervisor reset not reported");
    planted.delete(37 * ROW_WORDS + 2);
    read_back_all();
    check_handoffs_done();
  endtask

  task automatic test_supervisor_mid_traffic();
    fork
      random_traffic(150, 0, 0);
    join_none
    wait_cycles(300 + $urandom_range(200));
    disable fork;
    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(6);
    // Writes without a B may land in part. Their bytes become unknown.
    foreach (b_expect[i]) begin
      longint addr;
      if (b_expect[i].bytes.first(addr) != 0) begin
        do known[addr] = 0; while (b_expect[i].bytes.next(addr) != 0);
      end
      foreach (b_expect[i].rows[j]) pending_rows[b_expect[i].rows[j]]--;
    end
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    r_expect.delete();
    b_expect.delete();
    handoff_expect.delete();
    handoff_ready_pct = 100;
    wait_cycles(4);
    rst_n <= 1'b1;
    @(posedge clk);
    void'(make_write(64, 3, 4, BURST_INCR, 100));
    void'(make_read(4096, 3, 4, BURST_INCR));
    drain();
    random_traffic(100, 0, 0);
    read_back_all();
    check_handoffs_done();
  endtask

  task automatic test_system_area();
    for (int n = 0; n < 40; n++) begin
      int len;
      int size;
      axi_burst_e burst;
      random_burst(len, size, burst);
      wait_outstanding(16, 15);
      void'(make_write(SYS_BASE + longint'($urandom_range(SYS_AREA_BYTES / 4096 - 1)) * 4096, len, size,
                       burst == BURST_WRAP ? BURST_INCR : burst, 100));
    end
    drain();
    check(handoffs_seen == 0, "hand-off for a refused system-area write");
    read_back_all();
    random_traffic(200, 0, 1);
    read_back_all();
    check_handoffs_done();
  endtask

  task automatic test_word_row();
    logic [STATE_DATA_W-1:0] values[8];
    int responses;
    longint base = SYS_BASE + 5 * ROW_BYTES;
    word.req_valid = 1'b0;
    for (int round = 0; round < 4; round++) begin
      longint row_base = (round < 2 ? base : SLOT1_BASE + 9 * ROW_BYTES) + round * ROW_BYTES;
      word_rsp_data.delete();
      for (int i = 0; i < 8; i++) begin
        values[i] = {$urandom, $urandom};
        word_request(1, row_base + 8 * i, values[i]);
        for (int b = 0; b < 8; b++) image[row_base+8*i+b] = values[i][8*b+:8];
      end
      word.req_valid <= 1'b0;
      wait_cycles(32);
      responses = word_rsp_data.size();
      check(responses == 0 || responses == 8, $sformatf(
            "%0d word responses for 8 writes", responses));
      word_rsp_data.delete();
      word_rsp_error.delete();
      void'(make_read(row_base, 3, 4, BURST_INCR));
      drain();
      for (int i = 0; i < 8; i++) begin
        word_request(0, row_base + 8 * i, '0);
        word.req_valid <= 1'b0;
        while (word_rsp_data.size() == 0) @(posedge clk);
        check(word_rsp_data[0] == values[i] && !word_rsp_error[0], $sformatf(
              "word read 0x%0h: 0x%016h err %0b, expected 0x%016h", row_base + 8 * i,
              word_rsp_data[0], word_rsp_error[0], values[i]));
        void'(word_rsp_data.pop_front());
        void'(word_rsp_error.pop_front());
      end
    end
    check_handoffs_done();
  endtask

  task automatic test_rec_row();
    rec.req_valid = 1'b0;
    for (int round = 0; round < 4; round++) begin
      longint row_base = RING_BASE + (round * 7 + 3) * ROW_BYTES;
      for (int i = 0; i < 4; i++) begin
        ecc_word_t value = encode({$urandom, $urandom, $urandom, $urandom});
        rec_request(row_base + 16 * i, value);
        for (int b = 0; b < CODEWORD_BYTES; b++) image[row_base+16*i+b] = value.data[8*b+:8];
      end
      rec.req_valid <= 1'b0;
      wait_cycles(32);
      void'(make_read(row_base, 3, 4, BURST_INCR));
      drain();
    end
    check_handoffs_done();
  endtask

  // A lane keeps writing a row whose latent error the patrol keeps correcting.
  task automatic test_scrub_race();
    int row = 3 * SRAM_BANKS + 2;
    int index = row * ROW_WORDS;
    int patrol_hits = 0;
    int state[ROW_WORDS];
    cfg.scrub_interval = SCRUB_INTERVAL_W'(SCRUB_INTERVAL_MIN);
    plant(index, 17);
    for (int n = 0; n < 3000 && patrol_hits < 12; n++) begin
      wait_outstanding(16, 3);
      void'(make_write(row * ROW_BYTES + CODEWORD_BYTES * (1 + $urandom_range(2)) + $urandom_range(7) * 2,
                       0, 1, BURST_INCR, 100));
      wait_cycles($urandom_range(4));
      if (patrol_first.exists(row)) begin
        patrol_hits++;
        patrol_first.delete(row);
        drain();
        wait_cycles(16);
        row_state(row, state);
        if (state[0] == DECODE_CLEAN) begin
          planted.delete(index);
          plant(index, $urandom_range(ECC_CODE_W - 1));
        end
      end
    end
    drain();
    $display("INFO patrol corrected the raced row %0d times", patrol_hits);
    check(patrol_hits > 0, "patrol never reached the raced row");
    read_back_all();
    check_handoffs_done();
  endtask

  // A corrected read of a row is followed, after a varied gap, by a write to it.
  task automatic test_correction_race();
    for (int gap = 0; gap < 16; gap++) begin
      for (int variant = 0; variant < 2; variant++) begin
        int row = (gap * 2 + variant) * SRAM_BANKS + gap % SRAM_BANKS;
        int index = row * ROW_WORDS + 1;
        plant(index, $urandom_range(ECC_CODE_W - 1));
        void'(make_read(longint'(index) * CODEWORD_BYTES, 0, 4, BURST_INCR));
        wait_cycles(gap);
        if (variant == 0) begin
          void'(make_write(longint'(index) * CODEWORD_BYTES + 4, 0, 2, BURST_INCR, 100));
        end else begin
          void'(make_write(longint'(row) * ROW_BYTES + 3 * CODEWORD_BYTES, 0, 4, BURST_INCR, 100));
        end
        drain();
        void'(make_read(longint'(row) * ROW_BYTES, 3, 4, BURST_INCR));
        drain();
        if (variant == 1) check(ce_events.exists(index), $sformatf(
              "no SRAM_CE for the raced read at 0x%0h", index * CODEWORD_BYTES));
      end
    end
    check_handoffs_done();
  endtask

  // Single-beat writes to two banks become ready together while the hand-off is held.
  task automatic test_handoff_pair();
    for (int round = 0; round < 40; round++) begin
      int bank = $urandom_range(SRAM_BANKS - 2);
      int row_a = $urandom_range(SYS_BASE / ROW_BYTES / SRAM_BANKS - 1) * SRAM_BANKS + bank;
      int seen_before = handoffs_seen;
      handoff_hold = (round % 2 == 0);
      void'(make_read(longint'(row_a) * ROW_BYTES, 3, 4, BURST_INCR));
      void'(make_read(longint'(row_a + 1) * ROW_BYTES, 3, 4, BURST_INCR));
      void'(make_write(longint'(row_a) * ROW_BYTES + $urandom_range(3) * 16, 0, 4, BURST_INCR, 50));
      void'(make_write(longint'(row_a + 1) * ROW_BYTES + $urandom_range(3) * 16, 0, 4, BURST_INCR, 50));
      wait_cycles(20 + $urandom_range(20));
      handoff_hold = 0;
      drain();
      check(handoffs_seen - seen_before == 2, $sformatf(
            "%0d hand-offs for two logged single-beat writes", handoffs_seen - seen_before));
    end
    handoff_ready_pct = 50;
    random_traffic(300, 0, 0);
    read_back_all();
    check_handoffs_done();
  endtask

  // Row reads held in stage 1 while the hand-off waits, with lane reads in other banks.
  int held_reads = 0;
  int held_with_lane_read = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_row_pipe.u_control.stall && dut.u_row_pipe.u_control.s1_q.valid &&
        dut.u_row_pipe.u_control.s1_q.ctrl.needs_read && !dut.u_row_pipe.u_control.s1_q.forward) begin
      held_reads++;
      if (dut.read_grant) held_with_lane_read++;
    end
  end

  task automatic test_handoff_stall();
    handoff_gap_pct = 8;
    aw_gap_pct = 0;
    w_gap_pct = 0;
    ar_gap_pct = 0;
    for (int round = 0; round < 300; round++) begin
      int bank = $urandom_range(SRAM_BANKS - 1);
      int rows_per_bank = int'(SYS_BASE / ROW_BYTES / SRAM_BANKS);
      int row_a = $urandom_range(rows_per_bank - 1) * SRAM_BANKS + bank;
      int row_b = $urandom_range(rows_per_bank - 1) * SRAM_BANKS + (bank + 1) % SRAM_BANKS;
      int row_c = $urandom_range(rows_per_bank - 1) * SRAM_BANKS + (bank + 2 + $urandom_range(5)) % SRAM_BANKS;
      wait_outstanding(12, 12);
      void'(make_write(longint'(row_a) * ROW_BYTES + $urandom_range(3) * 16, 0, 4, BURST_INCR, 50));
      void'(make_write(longint'(row_b) * ROW_BYTES + $urandom_range(3) * 16, 0, 4, BURST_INCR, 50));
      if (!read_blocked(longint'(row_c) * ROW_BYTES, 3, 4, BURST_INCR)) begin
        void'(make_read(longint'(row_c) * ROW_BYTES, 3, 4, BURST_INCR));
      end
      wait_cycles($urandom_range(6));
    end
    drain();
    $display("INFO %0d held row-read cycles, %0d with a lane read", held_reads, held_with_lane_read);
    check(held_with_lane_read > 0, "no row read held through a hand-off stall next to a lane read");
    handoff_gap_pct = 0;
    read_back_all();
    check_handoffs_done();
  endtask

  // Four adjacent physical bits in a row, read and patrolled.
  task automatic test_interleave();
    for (int n = 0; n < 12; n++) begin
      int row = $urandom_range(SYS_BASE / ROW_BYTES - 1);
      int first = $urandom_range(ROW_BITS - ROW_WORDS);
      int state[ROW_WORDS];
      plant_burst(row, first);
      void'(make_read(longint'(row) * ROW_BYTES, 3, 4, BURST_INCR));
      drain();
      for (int k = 0; k < ROW_WORDS; k++) begin
        check(ce_events.exists(row * ROW_WORDS + k), $sformatf(
              "no CE for codeword %0d of row 0x%0h after a four-bit burst at bit %0d", k, row, first));
      end
      wait_cycles(32);
      row_state(row, state);
      for (int k = 0; k < ROW_WORDS; k++) begin
        check(state[k] == DECODE_CLEAN, $sformatf("row 0x%0h codeword %0d not written back", row, k));
        planted.delete(row * ROW_WORDS + k);
      end
    end

    // a burst left to the patrol gives MBU and is corrected
    cfg.scrub_interval = SCRUB_INTERVAL_W'(SCRUB_INTERVAL_MIN);
    for (int n = 0; n < 3; n++) begin
      int row = $urandom_range(ROWS - 1);
      int state[ROW_WORDS];
      longint start = cycle;
      plant_burst(row, $urandom_range(ROW_BITS - ROW_WORDS));
      while (!mbu_events.exists(row) && cycle - start < 3 * SCRUB_INTERVAL_MIN * ROWS_PER_BANK) @(posedge clk);
      check(mbu_events.exists(row), $sformatf("no MBU for a four-bit burst in row 0x%0h", row));
      wait_cycles(32);
      row_state(row, state);
      for (int k = 0; k < ROW_WORDS; k++) begin
        check(state[k] == DECODE_CLEAN, $sformatf("patrol left codeword %0d of row 0x%0h", k, row));
        planted.delete(row * ROW_WORDS + k);
      end
    end
    read_back_all();
  endtask

  // Two bits in one codeword: SLVERR, an event and no write-back.
  // An armed injection flips stored bits of the next row write to its row only.
  task automatic test_inject_row();
    for (int n = 0; n < 8; n++) begin
      int row = $urandom_range(SYS_BASE / ROW_BYTES - 2);
      int other_row = row + 1;
      int k = $urandom_range(ROW_WORDS - 1);
      int index = row * ROW_WORDS + k;
      int first = $urandom_range(ECC_CODE_W - 1);
      int second = (first + 1 + $urandom_range(ECC_CODE_W - 2)) % ECC_CODE_W;
      bit two = (n % 2) == 1;
      int fired_before = inject_fired;
      int state[ROW_WORDS];
      logic [ECC_CODE_W-1:0] flips = '0;

      inject_addr = SRAM_OFFSET_W'(row * ROW_BYTES + $urandom_range(ROW_BYTES - 1));
      inject_bit0 = INJECT_BIT_W'(ROW_WORDS * first + k);
      inject_bit1 = INJECT_BIT_W'(ROW_WORDS * second + k);
      inject_two = two;
      inject_arm = 1'b1;

      // A write to the next row leaves it armed
      void'(make_write(longint'(other_row) * ROW_BYTES, 3, 4, BURST_INCR, 100));
      drain();
      check(inject_fired == fired_before && inject_arm, $sformatf(
            "injection for row 0x%0h fired on a write to row 0x%0h", row, other_row));

      void'(make_write(longint'(row) * ROW_BYTES, 3, 4, BURST_INCR, 100));
      drain();
      check(inject_fired == fired_before + 1 && !inject_arm, $sformatf(
            "%0d injection pulses for one write to row 0x%0h", inject_fired - fired_before, row));
      flips[first] = 1'b1;
      if (two) flips[second] = 1'b1;
      planted[index] = flips;

      row_state(row, state);
      for (int codeword = 0; codeword < ROW_WORDS; codeword++) begin
        int expected_state = (codeword != k) ? DECODE_CLEAN : two ? DECODE_UNCORRECTABLE : DECODE_CORRECTED;
        check(state[codeword] == expected_state, $sformatf(
              "row 0x%0h codeword %0d decodes as %0d after the injection, expected %0d", row, codeword,
              state[codeword], expected_state));
      end

      // The read reports the flips at their position, and a single one is written back
      void'(make_read(longint'(row) * ROW_BYTES, 3, 4, BURST_INCR));
      drain();
      if (two) begin
        check(ue_events.exists(index), $sformatf("no SRAM_UE for injected codeword 0x%0h", index));
        void'(make_write(longint'(index) * CODEWORD_BYTES, 0, 4, BURST_INCR, 100));
        drain();
      end else begin
        check(ce_events.exists(index), $sformatf("no SRAM_CE for injected codeword 0x%0h", index));
        wait_cycles(32);
        row_state(row, state);
        check(state[k] == DECODE_CLEAN, $sformatf("injected codeword 0x%0h not written back", index));
      end
      planted.delete(index);
    end
    inject_two = 1'b0;
    read_back_all();
    check_handoffs_done();
  endtask

  task automatic test_double_bit();
    cfg.scrub_interval = SCRUB_INTERVAL_W'(SCRUB_INTERVAL_MIN);
    for (int n = 0; n < 8; n++) begin
      int row = $urandom_range(SYS_BASE / ROW_BYTES - 1);
      int index = row * ROW_WORDS + $urandom_range(ROW_WORDS - 1);
      int first = $urandom_range(ECC_CODE_W - 1);
      int second = (first + 1 + $urandom_range(ECC_CODE_W - 2)) % ECC_CODE_W;
      sram_row_t old_row;
      sram_row_t new_row;
      longint start = cycle;
      plant(index, first);
      plant(index, second);
      peek_row(row, old_row);
      void'(make_read(longint'(row) * ROW_BYTES, 3, 4, BURST_INCR));
      drain();
      check(ue_events.exists(index), $sformatf("no SRAM_UE at 0x%0h", index * CODEWORD_BYTES));
      while (!patrol_first.exists(row) && cycle - start < 3 * SCRUB_INTERVAL_MIN * ROWS_PER_BANK) @(posedge clk);
      check(patrol_first.exists(row), $sformatf("patrol never reported row 0x%0h", row));
      wait_cycles(32);
      peek_row(row, new_row);
      check(new_row == old_row, $sformatf("row 0x%0h with an uncorrectable codeword was written back", row));
      void'(make_write(longint'(index) * CODEWORD_BYTES, 0, 4, BURST_INCR, 100));
      drain();
      planted.delete(index);
    end
    read_back_all();
  endtask

  // Three flipped check bits whose positions XOR past the last codeword bit are uncorrectable.
  task automatic test_triple_bit();
    for (int n = 0; n < 4; n++) begin
      int row = $urandom_range(SYS_BASE / ROW_BYTES - 1);
      int index = row * ROW_WORDS + $urandom_range(ROW_WORDS - 1);
      plant(index, ECC_DATA_W + 0);
      plant(index, ECC_DATA_W + 3);
      plant(index, ECC_DATA_W + 7);
      void'(make_read(longint'(index) * CODEWORD_BYTES, 0, 4, BURST_INCR));
      drain();
      check(ue_events.exists(index), $sformatf("no SRAM_UE at 0x%0h", index * CODEWORD_BYTES));
      void'(make_write(longint'(index) * CODEWORD_BYTES, 0, 4, BURST_INCR, 100));
      drain();
      planted.delete(index);
    end
    read_back_all();
  endtask

  // Bursts over two or three rows with every beat of one row at zero strobes. Only the rows with
  // strobes are handed off, and the hand-off check refuses any other.
  task automatic test_zero_strobe_row();
    localparam int unsigned ROUNDS = 24;
    int zero_before = zero_strobe_rows;
    for (int n = 0; n < ROUNDS; n++) begin
      int row = $urandom_range(SYS_BASE / ROW_BYTES - 4);
      int seen_before = handoffs_seen;
      int written;
      int zero_row;
      if (n % 2 == 0) begin
        // INCR over rows row to row + 2, two beats in the first and the last
        zero_row = row + $urandom_range(2);
        written = 2;
        void'(make_write(longint'(row) * ROW_BYTES + 2 * CODEWORD_BYTES, 7, 4, BURST_INCR,
                         $urandom_range(100), '0, 0, zero_row));
      end else begin
        // WRAP over an aligned pair of rows, starting in the middle of one of them, so the
        // burst comes back to its first row, which is then written twice
        int pair = row & ~1;
        int start = pair + $urandom_range(1);
        zero_row = pair + $urandom_range(1);
        written = zero_row == start ? 1 : 2;
        void'(make_write(longint'(start) * ROW_BYTES +
                         (1 + $urandom_range(ROW_WORDS - 2)) * CODEWORD_BYTES, 7, 4, BURST_WRAP,
                         $urandom_range(100), '0, 0, zero_row));
      end
      drain();
      check(handoffs_seen - seen_before <= written, $sformatf(
            "%0d hand-offs for a write with %0d rows of strobes", handoffs_seen - seen_before,
            written));
    end
    check(zero_strobe_rows - zero_before >= ROUNDS, $sformatf(
          "%0d rows reached with zero strobes only in %0d writes", zero_strobe_rows - zero_before,
          ROUNDS));
    read_back_all();
    check_handoffs_done();
  endtask

  // A partial write onto an uncorrectable codeword keeps returning SLVERR.
  task automatic test_partial_on_ue();
    for (int n = 0; n < 8; n++) begin
      int row = $urandom_range(SYS_BASE / ROW_BYTES - 1);
      int index = row * ROW_WORDS + $urandom_range(ROW_WORDS - 1);
      sram_row_t old_row;
      sram_row_t new_row;
      sram_write write;
      int ue_before;
      plant(index, 2 + n);
      plant(index, 60 + n);
      peek_row(row, old_row);
      ue_before = ue_events.exists(index) ? ue_events[index] : 0;
      write = make_write(longint'(index) * CODEWORD_BYTES, 0, 3, BURST_INCR, 100);
      check(write.resp == RESP_SLVERR, "reference expects SLVERR for a partial write onto a UE");
      drain();
      check(ue_events.exists(index) && ue_events[index] > ue_before, $sformatf(
            "no SRAM_UE for the partial write at 0x%0h", index * CODEWORD_BYTES));
      peek_row(row, new_row);
      for (int b = 0; b < ROW_BITS; b++) begin
        if (b % ROW_WORDS == index % ROW_WORDS && new_row[b] != old_row[b]) begin
          check(0, $sformatf("raw bits of uncorrectable codeword 0x%0h changed", index * CODEWORD_BYTES));
          break;
        end
      end
      for (int r = 0; r < 3; r++) begin
        void'(make_read(longint'(index) * CODEWORD_BYTES, 0, 4, BURST_INCR));
        drain();
      end
      void'(make_write(longint'(index) * CODEWORD_BYTES, 0, 4, BURST_INCR, 100));
      drain();
      void'(make_read(longint'(index) * CODEWORD_BYTES, 0, 4, BURST_INCR));
      drain();
    end
    read_back_all();
    check_handoffs_done();
  endtask

  // Rows that hold an uncorrectable codeword, written whole over it, in another codeword only,
  // and partly over it beside a codeword written whole. Each hand-off carries the codeword as
  // read and marked.
  task automatic test_handoff_ue();
    for (int n = 0; n < 12; n++) begin
      int row = $urandom_range(SYS_BASE / ROW_BYTES - 1);
      int k = $urandom_range(ROW_WORDS - 2);
      int index = row * ROW_WORDS + k;
      int first = $urandom_range(ECC_CODE_W - 1);
      int marked_before = marked_handoffs;
      sram_write write;
      // Even rounds plant a double error, odd rounds three check bits whose positions XOR to 137
      if (n % 2 == 0) begin
        plant(index, first);
        plant(index, (first + 1 + $urandom_range(ECC_CODE_W - 2)) % ECC_CODE_W);
      end else begin
        plant(index, ECC_DATA_W + 0);
        plant(index, ECC_DATA_W + 3);
        plant(index, ECC_DATA_W + 7);
      end
      case (n % 3)
        0: write = make_write(longint'(index) * CODEWORD_BYTES, 0, 4, BURST_INCR, 100);
        1: write = make_write(longint'(index + 1) * CODEWORD_BYTES, 0, 4, BURST_INCR, 100);
        default: begin
          write = make_write(longint'(index) * CODEWORD_BYTES + 8, 2, 3, BURST_INCR, 100);
          check(write.resp == RESP_SLVERR, "reference expects SLVERR for the partial beat");
        end
      endcase
      drain();
      check(marked_handoffs > marked_before, $sformatf(
            "round %0d: no marked hand-off for row 0x%0h", n, row));
      void'(make_write(longint'(index) * CODEWORD_BYTES, 0, 4, BURST_INCR, 100));
      drain();
    end
    read_back_all();
    check_handoffs_done();
  endtask

  // A burst over several rows with an uncorrectable codeword in an early row answers SLVERR.
  task automatic test_burst_ue_early();
    for (int n = 0; n < 8; n++) begin
      int rows = 2 + n % 3;
      int row = $urandom_range(SYS_BASE / 4096 - 1) * 64 + $urandom_range(64 - rows);
      int index = (row + $urandom_range(rows - 2)) * ROW_WORDS + $urandom_range(ROW_WORDS - 1);
      sram_write write;
      plant(index, $urandom_range(ECC_DATA_W - 1));
      plant(index, ECC_DATA_W + $urandom_range(ECC_CHECK_W - 1));
      // One beat per codeword, so the reference judges each codeword as the row merge does
      write = make_write(longint'(row) * ROW_BYTES, rows * ROW_WORDS - 1, 4, BURST_INCR, 0);
      check(write.resp == RESP_SLVERR, "reference expects SLVERR for the burst");
      drain();
      void'(make_write(longint'(index) * CODEWORD_BYTES, 0, 4, BURST_INCR, 100));
      drain();
    end
    read_back_all();
    check_handoffs_done();
  endtask

  task automatic test_replay();
    replay.valid = 1'b0;
    lane_limit = SYS_BASE - 4096;
    foreach (hot_rows[i]) hot_rows[i] = hot_rows[i] % int'(lane_limit / ROW_BYTES);
    fork
      random_traffic(300, 0, 0);
      begin
        for (int n = 0; n < 40; n++) begin
          int row = int'(SYS_BASE / ROW_BYTES - 1 - $urandom_range(15));
          sram_row_t value;
          ecc_word_t [ROW_WORDS-1:0] words;
          if (n % 2 == 0) row = int'(SYS_BASE / ROW_BYTES + $urandom_range(SYS_AREA_BYTES / ROW_BYTES - 1));
          for (int k = 0; k < ROW_WORDS; k++) words[k] = encode({$urandom, $urandom, $urandom, $urandom});
          value = interleave(words);
          if (n % 4 == 1) begin
            replay_marked_row(row, words);
          end else begin
            replay_request(row, value);
            image_replay(row, value);
          end
          wait_cycles($urandom_range(30));
        end
      end
    join
    drain();
    check(1, "replay");
    read_back_all();
    check_handoffs_done();
  endtask

  // A replay row offered while a lane write to its row is still on its way lands after it.
  task automatic test_replay_order();
    int late_rows = 0;
    replay.valid = 1'b0;
    w_gap_pct = 60;
    for (int n = 0; n < 60; n++) begin
      int row = $urandom_range(SYS_BASE / ROW_BYTES - 1);
      int len = (n % 3 == 0) ? 0 : $urandom_range(3);
      sram_write write;
      sram_row_t value;
      ecc_word_t [ROW_WORDS-1:0] words;
      write = make_write(longint'(row) * ROW_BYTES, len, 4, BURST_INCR, 70);
      while (!write.accepted) @(posedge clk);
      for (int k = 0; k < ROW_WORDS; k++) words[k] = encode({$urandom, $urandom, $urandom, $urandom});
      value = interleave(words);
      replay_request(row, value);
      if (b_expect.size() != 0 && b_expect[b_expect.size()-1] == write) late_rows++;
      image_replay(row, value);
      if (n % 2 == 0) void'(make_write(longint'(row) * ROW_BYTES + 16 * $urandom_range(3), 0, 4, BURST_INCR, 50));
      if (n % 4 == 0) drain();
    end
    drain();
    $display("INFO %0d replay rows taken before the B of the lane write ahead", late_rows);
    read_back_all();
    check_handoffs_done();
  endtask

  // Only lane writes into the lane area are handed off.
  task automatic test_handoff_sources();
    int seen = handoffs_seen;
    int state[ROW_WORDS];
    cfg.scrub_interval = SCRUB_INTERVAL_W'(SCRUB_INTERVAL_MIN);
    word.req_valid = 1'b0;
    rec.req_valid = 1'b0;
    replay.valid = 1'b0;

    // checkpoint-slot words and event records
    for (int i = 0; i < 16; i++) begin
      longint offset = SYS_BASE + 8 * $urandom_range(2 * CKPT_SLOT_BYTES / 8 - 1);
      logic [STATE_DATA_W-1:0] value = {$urandom, $urandom};
      word_request(1, offset, value);
      for (int b = 0; b < 8; b++) image[offset+b] = value[8*b+:8];
    end
    word.req_valid <= 1'b0;
    for (int i = 0; i < 16; i++) begin
      longint offset = RING_BASE + 16 * $urandom_range((SRAM_BYTES - RING_BASE) / 16 - 1);
      ecc_word_t value = encode({$urandom, $urandom, $urandom, $urandom});
      rec_request(offset, value);
      for (int b = 0; b < CODEWORD_BYTES; b++) image[offset+b] = value.data[8*b+:8];
    end
    rec.req_valid <= 1'b0;
    wait_cycles(32);
    check(handoffs_seen == seen, "hand-off for a word or record write");

    // correction write-backs after lane reads
    for (int i = 0; i < 8; i++) begin
      int row = $urandom_range(SYS_BASE / ROW_BYTES - 1);
      int index = row * ROW_WORDS + $urandom_range(ROW_WORDS - 1);
      if (planted.exists(index)) continue;
      plant(index, $urandom_range(ECC_CODE_W - 1));
      void'(make_read(longint'(index) * CODEWORD_BYTES, 0, 4, BURST_INCR));
      drain();
      wait_cycles(32);
      row_state(row, state);
      check(state[index%ROW_WORDS] == DECODE_CLEAN, $sformatf(
            "codeword 0x%0h not written back after a corrected read", index * CODEWORD_BYTES));
      planted.delete(index);
    end
    check(handoffs_seen == seen, "hand-off for a correction write-back");

    // patrol write-backs
    for (int i = 0; i < 4; i++) begin
      int row = $urandom_range(ROWS - 1);
      int index = row * ROW_WORDS + $urandom_range(ROW_WORDS - 1);
      longint start = cycle;
      if (planted.exists(index)) continue;
      patrol_first.delete(row);
      plant(index, $urandom_range(ECC_CODE_W - 1));
      while (!patrol_first.exists(row) && cycle - start < 3 * SCRUB_INTERVAL_MIN * ROWS_PER_BANK) @(posedge clk);
      check(patrol_first.exists(row), $sformatf("patrol never reported row 0x%0h", row));
      wait_cycles(32);
      row_state(row, state);
      check(state[index%ROW_WORDS] == DECODE_CLEAN, $sformatf(
            "patrol left codeword 0x%0h uncorrected", index * CODEWORD_BYTES));
      planted.delete(index);
    end
    check(handoffs_seen == seen, "hand-off for a patrol write-back");

    // replay rows, in the lane area and the system area
    for (int i = 0; i < 16; i++) begin
      int row = int'((i % 2 == 0) ? $urandom_range(SYS_BASE / ROW_BYTES - 1) :
          SYS_BASE / ROW_BYTES + $urandom_range(SYS_AREA_BYTES / ROW_BYTES - 1));
      sram_row_t value;
      ecc_word_t [ROW_WORDS-1:0] words;
      for (int k = 0; k < ROW_WORDS; k++) words[k] = encode({$urandom, $urandom, $urandom, $urandom});
      value = interleave(words);
      replay_request(row, value);
      image_replay(row, value);
    end
    replay.valid <= 1'b0;
    wait_cycles(32);
    check(handoffs_seen == seen, "hand-off for a replay row");

    // a lane write is handed off, as a control
    void'(make_write(16, 0, 4, BURST_INCR, 100));
    drain();
    check(handoffs_seen == seen + 1, $sformatf("%0d hand-offs for one lane write", handoffs_seen - seen));
    read_back_all();
    check_handoffs_done();
  endtask

  // QUEUE UPSETS
  // One flop of a queued entry is flipped at a time. Codeword bits that carry their own check
  // bits are left out where they pass on unchanged: the record and replay slots write them into
  // the RAM, where they would show up as a planted error, and the R queue hands them to the lane
  // outputs, which correct them, while the stable-payload assertion compares raw bits.
  string upset_targets[$] = '{
      "u_write_merge.u_aw_queue", "u_write_merge.u_w_queue", "u_read_pipe.u_ar_queue",
      "u_read_pipe.u_fix_queue", "u_read_pipe.u_r_queue", "u_row_pipe.u_b_queue", "u_word_slot",
      "u_rec_slot", "u_replay_slot"
  };

  function automatic int find_queue(string suffix);
    for (int id = 0; id < queue_count; id++) begin
      string path = queue_path[id];
      string probe = ".u_queue_probe";
      int start = path.len() - suffix.len() - probe.len();
      if (start >= 0 && path.substr(start, start + suffix.len() - 1) == suffix) return id;
    end
    return -1;
  endfunction

  function automatic int upset_bit(int id, string name);
    bit codeword_slot = (name == "u_rec_slot") || (name == "u_replay_slot") ||
        (name == "u_read_pipe.u_r_queue");
    int checked = queue_checked_w[id];
    int check_bits = queue_store_w[id] - queue_width[id];
    if (!codeword_slot) return $urandom_range(queue_store_w[id] - 1);
    if ($urandom_range(1) == 0) return $urandom_range(checked - 1);
    return queue_width[id] + $urandom_range(check_bits - 1);
  endfunction

  task automatic test_queue_upsets();
    int ids[$];
    int flips[$];
    bit done = 0;
    foreach (upset_targets[i]) begin
      int id = find_queue(upset_targets[i]);
      if (id < 0) finish_test($sformatf("no queue probe for %s", upset_targets[i]));
      check(queue_checked_w[id] != 0, $sformatf("%s holds no check bits", upset_targets[i]));
      ids.push_back(id);
      flips.push_back(0);
    end
    upsets_planted = 1;
    corrected_cycles = 0;
    replay.valid = 1'b0;
    word.req_valid = 1'b0;
    rec.req_valid = 1'b0;
    lane_limit = SYS_BASE - 4096;
    foreach (hot_rows[i]) hot_rows[i] = hot_rows[i] % int'(lane_limit / ROW_BYTES);
    r_ready_pct = 40;
    b_ready_pct = 60;
    fork
      begin
        random_traffic(2500, 0, 0);
        done = 1;
      end
      begin
        // correctable read errors keep the fix queue busy
        while (!done) begin
          int index = $urandom_range(int'(lane_limit / CODEWORD_BYTES) - 1);
          if (!row_busy(index / ROW_WORDS) && !planted.exists(index)) begin
            plant(index, $urandom_range(ECC_CODE_W - 1));
            wait_outstanding(15, 16);
            void'(make_read(longint'(index) * CODEWORD_BYTES, 0, 4, BURST_INCR));
          end
          wait_cycles(20 + $urandom_range(40));
        end
      end
      begin
        // internal ports
        while (!done) begin
          int pick = $urandom_range(2);
          if (pick == 0) begin
            longint offset = SYS_BASE + 8 * $urandom_range(2 * CKPT_SLOT_BYTES / 8 - 1);
            logic [STATE_DATA_W-1:0] value = {$urandom, $urandom};
            word_request(1, offset, value);
            for (int b = 0; b < 8; b++) image[offset+b] = value[8*b+:8];
          end else if (pick == 1) begin
            longint offset = RING_BASE + 16 * $urandom_range((SRAM_BYTES - RING_BASE) / 16 - 1);
            ecc_word_t value = encode({$urandom, $urandom, $urandom, $urandom});
            rec_request(offset, value);
            for (int b = 0; b < CODEWORD_BYTES; b++) image[offset+b] = value.data[8*b+:8];
          end else begin
            int row = int'(lane_limit / ROW_BYTES) + $urandom_range(4096 / ROW_BYTES - 1);
            sram_row_t value;
            ecc_word_t [ROW_WORDS-1:0] words;
            for (int k = 0; k < ROW_WORDS; k++) words[k] = encode({$urandom, $urandom, $urandom, $urandom});
            value = interleave(words);
            replay_request(row, value);
            image_replay(row, value);
          end
          wait_cycles($urandom_range(6));
        end
      end
      begin
        // one flop flip at a time, round robin over the targets
        int turn = 0;
        while (!done) begin
          int target = turn % ids.size();
          int waited = 0;
          queue_flip_target = ids[target];
          queue_flip_bit = upset_bit(ids[target], upset_targets[target]);
          queue_flip_pending = 1;
          while (queue_flip_pending && waited < 200 && !done) begin
            @(posedge clk);
            waited++;
          end
          if (!queue_flip_pending) flips[target]++;
          queue_flip_pending = 0;
          turn++;
          wait_cycles(10 + $urandom_range(20));
        end
      end
    join
    word.req_valid <= 1'b0;
    rec.req_valid <= 1'b0;
    replay.valid <= 1'b0;
    drain();
    foreach (upset_targets[i]) begin
      $display("INFO %0d flops flipped in %s", flips[i], upset_targets[i]);
      check(flips[i] > 0, $sformatf("no flop of %s was flipped", upset_targets[i]));
    end
    check(corrected_cycles > 0, "tmr_corrected_o never rose for the queue upsets");
    sweep_planted();
    read_back_all();
    check_handoffs_done();
  endtask

  // STROBE UPSETS
  // One copy of a triplicated strobe is flipped at a time in the write-merge slots and the row
  // pipeline stages. Only strobes of a codeword that is written in part and re-encoded are
  // chosen, because those decide which bytes reach the RAM.
  localparam int STROBE_TARGETS = 5;  // open slot, candidate slot, row stages 1 to 3
  localparam int STAGE_STRB_W = ROW_WORDS * CODEWORD_BYTES;

  int strobe_flips[STROBE_TARGETS];
  int strobe_copy = -1;  // +upset_copy=N pins the flipped copy
  int strobe_target = -1;  // +strobe_target=N flips in that target only

  function automatic int pick_strobe(logic [ROW_WORDS-1:0] written);
    int words[$];
    for (int codeword = 0; codeword < ROW_WORDS; codeword++) if (written[codeword]) words.push_back(codeword);
    if (words.size() == 0) return -1;
    return words[$urandom_range(words.size() - 1)] * CODEWORD_BYTES +
        $urandom_range(CODEWORD_BYTES - 1);
  endfunction

  function automatic void flip_strobe_copy(int target, int copy, int position);
    case (target)
      0:
      case (copy)
        0: dut.u_write_merge.u_open_strb.g_copy[0].u_copy.copy_q[position] ^= 1'b1;
        1: dut.u_write_merge.u_open_strb.g_copy[1].u_copy.copy_q[position] ^= 1'b1;
        default: dut.u_write_merge.u_open_strb.g_copy[2].u_copy.copy_q[position] ^= 1'b1;
      endcase
      1:
      case (copy)
        0: dut.u_write_merge.u_cand_strb.g_copy[0].u_copy.copy_q[position] ^= 1'b1;
        1: dut.u_write_merge.u_cand_strb.g_copy[1].u_copy.copy_q[position] ^= 1'b1;
        default: dut.u_write_merge.u_cand_strb.g_copy[2].u_copy.copy_q[position] ^= 1'b1;
      endcase
      default: begin
        // strobes_t packs stage 1 highest and stage 3 lowest
        int offset = (4 - target) * STAGE_STRB_W + position;
        case (copy)
          0: dut.u_row_pipe.u_control.u_strobes.g_copy[0].u_copy.copy_q[offset] ^= 1'b1;
          1: dut.u_row_pipe.u_control.u_strobes.g_copy[1].u_copy.copy_q[offset] ^= 1'b1;
          default: dut.u_row_pipe.u_control.u_strobes.g_copy[2].u_copy.copy_q[offset] ^= 1'b1;
        endcase
      end
    endcase
  endfunction

  // Returns the strobe to flip in a target that holds a lane row write, or -1.
  function automatic int live_strobe(int target);
    case (target)
      0:
      if (dut.u_write_merge.open_q.valid) return pick_strobe(dut.u_write_merge.open_q.ctrl.encode);
      1:
      if (dut.u_write_merge.cand_q.valid) return pick_strobe(dut.u_write_merge.cand_q.ctrl.encode);
      2:
      if (dut.u_row_pipe.u_control.s1_q.valid && dut.u_row_pipe.u_control.s1_q.ctrl.kind == cv_row_pkg::OP_LANE_WRITE)
        return pick_strobe(dut.u_row_pipe.u_control.s1_q.ctrl.encode);
      3:
      if (dut.u_row_pipe.u_control.s2_q.valid && dut.u_row_pipe.u_control.s2_q.ctrl.kind == cv_row_pkg::OP_LANE_WRITE)
        return pick_strobe(dut.u_row_pipe.u_control.s2_q.ctrl.encode);
      default:
      if (dut.u_row_pipe.u_control.s3_q.valid && dut.u_row_pipe.u_control.s3_q.ctrl.kind == cv_row_pkg::OP_LANE_WRITE &&
          dut.u_row_pipe.u_control.pending_q != '0)
        return pick_strobe(dut.u_row_pipe.u_control.pending_q);
    endcase
    return -1;
  endfunction

  task automatic test_strobe_upsets();
    bit done = 0;
    if ($value$plusargs("upset_copy=%d", strobe_copy)) check(strobe_copy inside {[0 : 2]}, "upset_copy is 0, 1 or 2");
    if ($value$plusargs("strobe_target=%d", strobe_target))
      check(strobe_target inside {[0 : STROBE_TARGETS - 1]}, "strobe_target names a target");
    upsets_planted = 1;
    corrected_cycles = 0;
    foreach (strobe_flips[i]) strobe_flips[i] = 0;
    r_ready_pct = 50;
    b_ready_pct = 70;
    fork
      begin
        random_traffic(2500, 0, 0);
        done = 1;
      end
      begin
        // one copy flip at a time, round robin over the targets
        int turn = 0;
        while (!done) begin
          int target = strobe_target >= 0 ? strobe_target : turn % STROBE_TARGETS;
          int waited = 0;
          int position = -1;
          while (position < 0 && waited < 400 && !done) begin
            @(negedge clk);
            position = live_strobe(target);
            waited++;
          end
          if (position >= 0) begin
            flip_strobe_copy(target, strobe_copy >= 0 ? strobe_copy : $urandom_range(2), position);
            strobe_flips[target]++;
          end
          turn++;
          wait_cycles(2 + $urandom_range(6));
        end
      end
    join
    drain();
    foreach (strobe_flips[i]) begin
      $display("INFO %0d strobe copies flipped in target %0d", strobe_flips[i], i);
      if (strobe_target < 0 || strobe_target == i)
        check(strobe_flips[i] > 0, $sformatf("no strobe copy of target %0d was flipped", i));
    end
    check(corrected_cycles > 0, "tmr_corrected_o never rose for the strobe upsets");
    read_back_all();
    check_handoffs_done();
  endtask

  // PATROL TARGETS
  task automatic test_patrol_pass();
    longint start;
    longint last = 0;
    real ms;
    cfg.scrub_interval = SCRUB_INTERVAL_W'(SCRUB_INTERVAL_RESET);
    for (int bank = 0; bank < SRAM_BANKS; bank++) begin
      probe_request(PROBE_FLIP_EVERY_ADDR, map_probe[bank][0], 0, map_bit[bank][0]);
    end
    for (int row = 0; row < ROWS; row++) planted[row*ROW_WORDS] = ECC_CODE_W'(1);
    start = cycle;
    patrol_first.delete();
    while (patrol_first.size() < ROWS && cycle - start < 3 * 4_500_000) @(posedge clk);
    foreach (patrol_first[row]) if (patrol_first[row] > last) last = patrol_first[row];
    check(patrol_first.size() == ROWS, $sformatf("patrol reported %0d of %0d rows", patrol_first.size(),
                                                 ROWS));
    ms = real'(last - start) / (CLOCK_MHZ * 1000.0);
    $display("PATROL-PASS cycles=%0d ms=%0.3f target_ms=10", last - start, ms);
    check(ms <= 10.0, $sformatf("patrol pass took %0.3f ms", ms));
    check(patrol_ce_total >= ROWS, "fewer PATROL_CE events than rows");
  endtask

  task automatic measure_share(int interval, int window, output real share);
    longint enables_before[SRAM_BANKS];
    longint total = 0;
    cfg.scrub_interval = SCRUB_INTERVAL_W'(interval);
    wait_cycles(4 * interval);
    for (int bank = 0; bank < SRAM_BANKS; bank++) enables_before[bank] = probe_enables[bank_probes[bank][0]];
    wait_cycles(window);
    for (int bank = 0; bank < SRAM_BANKS; bank++) total += probe_enables[bank_probes[bank][0]] - enables_before[bank];
    share = real'(total) / real'(window * SRAM_BANKS);
  endtask

  task automatic test_patrol_share();
    real share;
    measure_share(SCRUB_INTERVAL_RESET, 64 * SCRUB_INTERVAL_RESET, share);
    $display("PATROL-SHARE %0.6f target=0.015625 interval=%0d", share, SCRUB_INTERVAL_RESET);
    check(share <= 1.0 / 64.0, "patrol share above 1/64 at the reset interval");
    check(share > 0.0, "no patrol reads seen at the reset interval");
    measure_share(SCRUB_INTERVAL_MIN, 64 * 1024, share);
    $display("PATROL-SHARE %0.6f target=0.015625 interval=%0d", share, SCRUB_INTERVAL_MIN);
    check(share <= 1.0 / 64.0, "patrol share above 1/64 at the minimum interval");
    // Values below the minimum act as the minimum.
    measure_share(8, 64 * 1024, share);
    $display("PATROL-SHARE %0.6f target=0.015625 interval=8", share);
    check(share <= 1.0 / 64.0, "patrol share above 1/64 with an interval below the minimum");
  endtask

  // UNCORRECTABLE QUEUE ENTRIES
  // Two bits of one waiting entry are flipped, both in the checked field or its check bits, so
  // the entry cannot be corrected on its way to the head. Queue numbers are those of QUEUE_UE.
  localparam int QUEUE_AR = 0;
  localparam int QUEUE_R = 1;
  localparam int QUEUE_FIX = 2;
  localparam int QUEUE_AW = 3;
  localparam int QUEUE_W = 4;
  localparam int QUEUE_B = 5;
  localparam int QUEUE_REPLAY = 6;

  logic [7:0] image_before[SRAM_BYTES];
  bit known_before[SRAM_BYTES];

  function automatic void snapshot_image();
    for (int a = 0; a < SRAM_BYTES; a++) begin
      image_before[a] = image[a];
      known_before[a] = known[a];
    end
  endfunction

  // Two distinct bits of the coded part of an entry, as store bit positions.
  function automatic void pick_pair(int id, output int first, output int second);
    int checked = queue_checked_w[id];
    int coded = checked + (queue_store_w[id] - queue_width[id]);
    int a = $urandom_range(coded - 1);
    int b = $urandom_range(coded - 2);
    if (b >= a) b++;
    first = a < checked ? a : queue_width[id] + a - checked;
    second = b < checked ? b : queue_width[id] + b - checked;
  endfunction

  task automatic flip_pair(string name, output bit [PROBE_DATA_W-1:0] value);
    int id = find_queue(name);
    int waited = 0;
    if (id < 0) finish_test($sformatf("no queue probe for %s", name));
    pick_pair(id, queue_pair_bit[0], queue_pair_bit[1]);
    queue_pair_target = id;
    queue_pair_pending = 1;
    while (queue_pair_pending && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    if (queue_pair_pending) finish_test($sformatf("no entry waited behind the head of %s", name));
    $display("INFO bits %0d and %0d flipped in a waiting entry of %s", queue_pair_bit[0],
             queue_pair_bit[1], name);
    value = queue_pair_value;
  endtask

  // A logged lane write that reaches the hand-off with READY low stalls the whole row pipeline.
  bit hold_after_logged = 0;

  always @(posedge clk) begin
    if (hold_after_logged && dut.u_row_pipe.u_control.issue && dut.u_row_pipe.u_control.next_op.logged) begin
      handoff_hold = 1;
      hold_after_logged = 0;
    end
  end

  task automatic stall_row_pipe(longint offset);
    hold_after_logged = 1;
    void'(make_write(offset, 0, 4, BURST_INCR, 100));
    while (!handoff_hold) @(posedge clk);
    wait_cycles(8);
    check(dut.u_row_pipe.u_control.stall, "row pipeline not stalled by a held hand-off");
  endtask

  // A write that the controller never performs leaves the image and the expectations.
  function automatic void withdraw_write(sram_write write);
    longint addr;
    if (write.bytes.first(addr) != 0) begin
      do begin
        image[addr] = image_before[addr];
        known[addr] = known_before[addr];
      end while (write.bytes.next(addr) != 0);
    end
    foreach (write.rows[i]) begin
      pending_rows[write.rows[i]]--;
      refuse_handoff(write.rows[i]);
    end
    foreach (b_expect[i]) begin
      if (b_expect[i] == write) begin
        b_expect.delete(i);
        break;
      end
    end
  endfunction

  function automatic void check_queue_events(int expected[$]);
    check(queue_ue_seen.size() == expected.size(), $sformatf(
          "%0d QUEUE_UE records, expected %0d", queue_ue_seen.size(), expected.size()));
    foreach (expected[i]) begin
      if (i < queue_ue_seen.size()) begin
        check(queue_ue_seen[i] == expected[i], $sformatf(
              "QUEUE_UE record %0d names queue %0d, expected %0d", i, queue_ue_seen[i], expected[i]));
      end
    end
  endfunction

  // A word write and its read back through the word port.
  task automatic word_round_trip(longint offset);
    logic [STATE_DATA_W-1:0] value = {$urandom, $urandom};
    int waited = 0;
    word_rsp_data.delete();
    word_rsp_error.delete();
    word_request(1, offset, value);
    for (int b = 0; b < 8; b++) image[offset+b] = value[8*b+:8];
    word_request(0, offset, '0);
    word.req_valid <= 1'b0;
    while (word_rsp_data.size() < 2 && waited < 500) begin
      @(posedge clk);
      waited++;
    end
    check(word_rsp_data.size() == 2, $sformatf("%0d word responses for a write and a read",
                                               word_rsp_data.size()));
    if (word_rsp_data.size() == 2) begin
      check(word_rsp_data[1] == value && !word_rsp_error[1], $sformatf(
            "word read 0x%0h: 0x%016h err %0b, expected 0x%016h", offset, word_rsp_data[1],
            word_rsp_error[1], value));
    end
    word_rsp_data.delete();
    word_rsp_error.delete();
  endtask

  // The full-reset request stands until a supervisor reset, which drops every open transaction.
  task automatic reset_after_fatal(bit lane_queue = 1);
    check(idle.sram_fatal, "full-reset request not raised");
    if (lane_queue) check(!idle.sram_idle, "controller idle with a lost queue entry");
    word_round_trip(SLOT1_BASE + 8 * $urandom_range(CKPT_SLOT_BYTES / 8 - 1));
    wait_cycles(50);
    check(idle.sram_fatal, "full-reset request fell before a reset");
    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(6);
    foreach (b_expect[i]) begin
      longint addr;
      if (b_expect[i].bytes.first(addr) != 0) begin
        do known[addr] = 0; while (b_expect[i].bytes.next(addr) != 0);
      end
      foreach (b_expect[i].rows[j]) pending_rows[b_expect[i].rows[j]]--;
      foreach (b_expect[i].rows[j]) handoff_lenient[b_expect[i].rows[j]] = 1;
    end
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    r_expect.delete();
    b_expect.delete();
    handoff_expect.delete();
    wait_cycles(4);
    rst_n <= 1'b1;
    @(posedge clk);
    fatal_expected = 0;
    check(!idle.sram_fatal, "full-reset request kept through a supervisor reset");
  endtask

  task automatic later_traffic();
    r_ready_pct = 70;
    b_ready_pct = 100;
    handoff_hold = 0;
    random_traffic(300, 0, 0);
    read_back_all();
    check_handoffs_done();
  endtask

  task automatic test_queue_ue_ar();
    sram_read reads[$];
    bit [PROBE_DATA_W-1:0] value;
    int lost = -1;
    r_ready_pct = 0;
    // Four-beat bursts, so the burst at the head is still issuing when the lost entry arrives.
    for (int i = 0; i < 12; i++) reads.push_back(make_read(longint'(i) * 3 * ROW_BYTES, 3, 4, BURST_INCR));
    flip_pair("u_read_pipe.u_ar_queue", value);
    foreach (reads[i]) if (lost < 0 && reads[i].tag == ORDER_IDX_W'(value)) lost = i;
    if (lost < 0) finish_test("flipped AR entry matches no read");
    fatal_expected = 1;
    r_ready_pct = 100;
    wait_cycles(1000);
    check(r_expect.size() == reads.size() - lost, $sformatf(
          "%0d reads answered, expected the %0d ahead of the lost one", reads.size() - r_expect.size(), lost));
    check(rollback_requests == 0, "rollback request for a lost AR");
    check(r_expect.size() != 0 && r_expect[0] == reads[lost] && r_expect[0].beat == 0,
          "the lost read got an R beat");
    check_queue_events('{QUEUE_AR});
    reset_after_fatal();
    later_traffic();
  endtask

  task automatic test_queue_ue_r();
    sram_read reads[$];
    bit [PROBE_DATA_W-1:0] value;
    int lost = -1;
    r_ready_pct = 0;
    for (int i = 0; i < 10; i++) reads.push_back(make_read(longint'(i) * 3 * ROW_BYTES + 32, 0, 4, BURST_INCR));
    flip_pair("u_read_pipe.u_r_queue", value);
    foreach (reads[i]) if (lost < 0 && reads[i].tag == ORDER_IDX_W'(value)) lost = i;
    if (lost < 0) finish_test("flipped R entry matches no read");
    fatal_expected = 1;
    r_ready_pct = 100;
    wait_cycles(1000);
    check(r_expect.size() == reads.size() - lost, $sformatf(
          "%0d reads answered, expected the %0d ahead of the lost beat", reads.size() - r_expect.size(), lost));
    check(r_expect.size() != 0 && r_expect[0] == reads[lost] && r_expect[0].beat == 0,
          "the lost R beat was delivered");
    check_queue_events('{QUEUE_R});
    reset_after_fatal();
    later_traffic();
  endtask

  task automatic test_queue_ue_b();
    sram_write writes[$];
    bit [PROBE_DATA_W-1:0] value;
    int lost = -1;
    b_ready_pct = 0;
    snapshot_image();
    for (int i = 0; i < 12; i++) writes.push_back(make_write(longint'(i) * 3 * ROW_BYTES + 16, 0, 4, BURST_INCR, 100));
    flip_pair("u_row_pipe.u_b_queue", value);
    foreach (writes[i]) if (lost < 0 && writes[i].tag == ORDER_IDX_W'(value)) lost = i;
    if (lost < 0) finish_test("flipped B entry matches no write");
    fatal_expected = 1;
    b_ready_pct = 100;
    wait_cycles(1000);
    check(b_expect.size() == writes.size() - lost, $sformatf(
          "%0d writes answered, expected the %0d ahead of the lost B", writes.size() - b_expect.size(), lost));
    check(b_expect.size() != 0 && b_expect[0] == writes[lost], "the lost B was delivered");
    check_queue_events('{QUEUE_B});
    // The lost B's write has been performed, so its bytes stay known.
    if (b_expect.size() != 0 && b_expect[0] == writes[lost]) begin
      foreach (writes[lost].rows[i]) pending_rows[writes[lost].rows[i]]--;
      void'(b_expect.pop_front());
    end
    reset_after_fatal();
    later_traffic();
  endtask

  task automatic test_queue_ue_aw();
    sram_write writes[$];
    bit [PROBE_DATA_W-1:0] value;
    int lost = -1;
    snapshot_image();
    handoff_hold = 1;
    for (int i = 0; i < 12; i++) writes.push_back(make_write(longint'(i) * 3 * ROW_BYTES + 48, 0, 4, BURST_INCR, 100));
    flip_pair("u_write_merge.u_aw_queue", value);
    foreach (writes[i]) if (lost < 0 && writes[i].tag == ORDER_IDX_W'(value)) lost = i;
    if (lost < 0) finish_test("flipped AW entry matches no write");
    fatal_expected = 1;
    handoff_hold = 0;
    wait_cycles(1000);
    check(b_expect.size() == writes.size() - lost, $sformatf(
          "%0d writes answered, expected the %0d ahead of the lost AW", writes.size() - b_expect.size(), lost));
    check(b_expect.size() != 0 && b_expect[0] == writes[lost], "the lost write got a B");
    check_queue_events('{QUEUE_AW});
    // Nothing behind the lost AW starts, so none of these writes reaches the RAM.
    for (int i = lost; i < writes.size(); i++) withdraw_write(writes[i]);
    reset_after_fatal();
    later_traffic();
  endtask

  task automatic test_queue_ue_w();
    sram_write writes[$];
    bit [PROBE_DATA_W-1:0] value;
    logic [AXI_DATA_W-1:0] data;
    int lost = -1;
    int lost_beat = -1;
    snapshot_image();
    handoff_hold = 1;
    // Four beats fill one row, so a refused beat leaves the row written in part.
    for (int i = 0; i < 6; i++) writes.push_back(make_write(longint'(i) * 3 * ROW_BYTES, 3, 4, BURST_INCR, 100));
    flip_pair("u_write_merge.u_w_queue", value);
    data = value[AXI_STRB_W+1+:AXI_DATA_W];
    foreach (writes[i]) begin
      foreach (writes[i].beats[j]) begin
        if (lost < 0 && writes[i].beats[j].data == data) begin
          lost = i;
          lost_beat = j;
        end
      end
    end
    if (lost < 0) finish_test("flipped W entry matches no beat");
    handoff_hold = 0;
    begin
      longint base = longint'(writes[lost].ax.addr[SRAM_OFFSET_W-1:0]) + 16 * lost_beat;
      for (longint a = base; a < base + 16; a++) begin
        image[a] = image_before[a];
        known[a] = known_before[a];
        writes[lost].bytes.delete(a);
      end
      writes[lost].resp = RESP_SLVERR;
    end
    drain();
    check_queue_events('{QUEUE_W});
    check(!idle.sram_fatal, "full-reset request for a refused W beat");
    check(rollback_requests == 1, $sformatf("%0d rollback requests for one refused W beat",
                                            rollback_requests));
    later_traffic();
  endtask

  task automatic test_queue_ue_fix();
    bit [PROBE_DATA_W-1:0] value;
    int dropped;
    int indices[$];
    snapshot_image();
    stall_row_pipe(0);
    for (int i = 0; i < 4; i++) begin
      int index = (5 + 3 * i) * ROW_WORDS + i % ROW_WORDS;
      plant(index, $urandom_range(ECC_CODE_W - 1));
      indices.push_back(index);
    end
    foreach (indices[i]) void'(make_read(longint'(indices[i]) * CODEWORD_BYTES, 0, 4, BURST_INCR));
    flip_pair("u_read_pipe.u_fix_queue", value);
    dropped = int'((value >> (ECC_SYND_W + cv_row_pkg::WORD_SEL_W)) & ((1 << SRAM_ROW_ADDR_W) - 1)) * ROW_WORDS +
        int'(value >> ECC_SYND_W) % ROW_WORDS;
    check(dropped inside {indices}, $sformatf("flipped write-back entry names codeword 0x%0h",
                                              dropped * CODEWORD_BYTES));
    handoff_hold = 0;
    drain();
    wait_cycles(64);
    check_queue_events('{QUEUE_FIX});
    check(!idle.sram_fatal, "full-reset request for a dropped write-back");
    check(rollback_requests == 0, "rollback request for a dropped write-back");
    foreach (indices[i]) begin
      int state[ROW_WORDS];
      row_state(indices[i] / ROW_WORDS, state);
      check(state[indices[i]%ROW_WORDS] == (indices[i] == dropped ? DECODE_CORRECTED : DECODE_CLEAN),
            $sformatf("codeword 0x%0h decodes as %0d after its write-back%s",
                      indices[i] * CODEWORD_BYTES, state[indices[i] % ROW_WORDS],
                      indices[i] == dropped ? " was dropped" : ""));
      if (indices[i] != dropped) planted.delete(indices[i]);
    end
    sweep_planted();
    later_traffic();
  endtask

  // Depth-one slots hold their entry only in the triplicated head, so two flipped bits are
  // outvoted unless they hit one bit in two copies.
  task automatic slot_pair(string name, int copy0, int copy1);
    int id = find_queue(name);
    int waited = 0;
    int checked = queue_checked_w[id];
    queue_pair_bit[0] = $urandom_range(checked - 1);
    queue_pair_bit[1] = $urandom_range(checked - 2);
    if (queue_pair_bit[1] >= queue_pair_bit[0]) queue_pair_bit[1]++;
    queue_pair_copy[0] = copy0;
    queue_pair_copy[1] = copy1;
    queue_pair_target = id;
    queue_pair_head = 1;
    queue_pair_pending = 1;
    while (queue_pair_pending && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    queue_pair_head = 0;
    if (queue_pair_pending) finish_test($sformatf("%s held no entry", name));
  endtask

  task automatic test_queue_ue_slots();
    upsets_planted = 1;
    for (int round = 0; round < 6; round++) begin
      int copy0 = $urandom_range(2);
      int copy1 = (round % 2 == 0) ? copy0 : (copy0 + 1 + $urandom_range(1)) % 3;
      stall_row_pipe(longint'(round) * 5 * ROW_BYTES);
      fork
        begin
          case (round / 2)
            0: begin
              longint offset = SYS_BASE + 8 * $urandom_range(2 * CKPT_SLOT_BYTES / 8 - 1);
              logic [STATE_DATA_W-1:0] data = {$urandom, $urandom};
              word_request(1, offset, data);
              word.req_valid <= 1'b0;
              for (int b = 0; b < 8; b++) image[offset+b] = data[8*b+:8];
            end
            1: begin
              longint offset = RING_BASE + 16 * $urandom_range((SRAM_BYTES - RING_BASE) / 16 - 1);
              ecc_word_t data = encode({$urandom, $urandom, $urandom, $urandom});
              rec_request(offset, data);
              rec.req_valid <= 1'b0;
              for (int b = 0; b < CODEWORD_BYTES; b++) image[offset+b] = data.data[8*b+:8];
            end
            default: begin
              int row = int'((SYS_BASE - 4096) / ROW_BYTES) + $urandom_range(4096 / ROW_BYTES - 1);
              ecc_word_t [ROW_WORDS-1:0] words;
              sram_row_t data;
              for (int k = 0; k < ROW_WORDS; k++) words[k] = encode({$urandom, $urandom, $urandom, $urandom});
              data = interleave(words);
              replay_request(row, data);
              replay.valid <= 1'b0;
              image_replay(row, data);
            end
          endcase
        end
        slot_pair(round < 2 ? "u_word_slot" : round < 4 ? "u_rec_slot" : "u_replay_slot", copy0, copy1);
      join
      handoff_hold = 0;
      drain();
    end
    wait_cycles(64);
    check_queue_events('{});
    check(!idle.sram_fatal, "full-reset request for an outvoted slot upset");
    check(rollback_requests == 0, "rollback request for an outvoted slot upset");
    lane_limit = SYS_BASE - 4096;
    later_traffic();
  endtask

  // Flips that give a syndrome with odd parity, above or up to the last codeword position.
  function automatic logic [ECC_CODE_W-1:0] odd_flips(int count, bit beyond);
    for (int attempt = 0; attempt < 1000; attempt++) begin
      logic [ECC_CODE_W-1:0] flips = '0;
      logic [ECC_SYND_W-1:0] syndrome;
      while (flip_count(flips) < count) flips[$urandom_range(ECC_CODE_W - 1)] = 1'b1;
      syndrome = flip_syndrome(flips);
      if (syndrome[ECC_SYND_W-1] && ((int'(syndrome[ECC_SYND_W-2:0]) > ECC_CODE_W - 1) == beyond)) return flips;
    end
    check(0, "no flip pattern found for the wanted syndrome class");
    return '0;
  endfunction

  // A replay row holding two uncorrectable codewords under their UE marks, one of even parity and
  // one of odd. It must be written as stored, with no QUEUE_UE and no full-reset request.
  task automatic replay_marked_row(int row, ecc_word_t [ROW_WORDS-1:0] words);
    int even_word = $urandom_range(ROW_WORDS - 1);
    int odd_word = (even_word + 1 + $urandom_range(ROW_WORDS - 2)) % ROW_WORDS;
    int first = $urandom_range(ECC_CODE_W - 1);
    int second = $urandom_range(ECC_CODE_W - 2);
    logic [ECC_CODE_W-1:0] even_flips = '0;
    logic [ECC_CODE_W-1:0] odd_pattern = odd_flips(3, 1);
    ecc_word_t [ROW_WORDS-1:0] stored = words;
    word_mark_e [ROW_WORDS-1:0] mark = '0;
    if (second >= first) second++;
    even_flips[first] = 1'b1;
    even_flips[second] = 1'b1;
    stored[even_word] = words[even_word] ^ even_flips;
    stored[odd_word] = words[odd_word] ^ odd_pattern;
    mark[even_word] = MARK_UE_EVEN;
    mark[odd_word] = MARK_UE_ODD;
    replay_request(row, interleave(stored), mark);
    image_replay(row, interleave(words));
    planted[row*ROW_WORDS+even_word] = even_flips;
    planted[row*ROW_WORDS+odd_word] = odd_pattern;
  endtask

  // Replay rows with uncorrectable codewords. Under their UE marks they are written through. A
  // UE-marked codeword that reads as correctable, and an unmarked one flipped twice in the replay
  // slot, are found in the row pipeline.
  task automatic test_queue_ue_replay();
    int id = find_queue("u_replay_slot");
    int first_row = int'((SYS_BASE - 4096) / ROW_BYTES);
    int row = first_row + $urandom_range(4096 / ROW_BYTES - 1);
    int marked_row = first_row + (row - first_row + 1 + $urandom_range(4096 / ROW_BYTES / 2 - 1)) %
        (4096 / ROW_BYTES);
    int lost_row = first_row + (marked_row - first_row + 1 + $urandom_range(4096 / ROW_BYTES / 2 - 2)) %
        (4096 / ROW_BYTES);
    int lost_word = $urandom_range(ROW_WORDS - 1);
    logic [ECC_CODE_W-1:0] lost_flips = odd_flips(3, 0);
    word_mark_e [ROW_WORDS-1:0] lost_mark = '0;
    ecc_word_t [ROW_WORDS-1:0] clean;
    ecc_word_t [ROW_WORDS-1:0] lost;
    int k = $urandom_range(ROW_WORDS - 1);
    int first = $urandom_range(ECC_CODE_W - 1);
    int second = $urandom_range(ECC_CODE_W - 2);
    int base = queue_width[id] - ROW_BITS;
    ecc_word_t [ROW_WORDS-1:0] words;
    sram_row_t data;
    logic [ECC_CODE_W-1:0] flips = '0;
    if (second >= first) second++;
    flips[first] = 1'b1;
    flips[second] = 1'b1;

    // marked, written through
    for (int w = 0; w < ROW_WORDS; w++) words[w] = encode({$urandom, $urandom, $urandom, $urandom});
    replay_marked_row(marked_row, words);
    replay.valid <= 1'b0;
    wait_cycles(64);
    check_queue_events('{});
    check(!idle.sram_fatal, "full-reset request for a replay row under its UE marks");
    check(rollback_requests == 0, "rollback request for a replay row");

    // The three flips read as one correctable error, so the row is kept away from the patrol
    // and its checks until a clean row replaces it.
    for (int w = 0; w < ROW_WORDS; w++) clean[w] = encode({$urandom, $urandom, $urandom, $urandom});
    lost = clean;
    lost[lost_word] = clean[lost_word] ^ lost_flips;
    lost_mark[lost_word] = MARK_UE_EVEN;
    ignore_row[lost_row] = 1;
    fatal_expected = 1;
    replay_request(lost_row, interleave(lost), lost_mark);
    replay.valid <= 1'b0;
    wait_cycles(64);
    check_queue_events('{QUEUE_REPLAY});
    check(idle.sram_fatal, "no full-reset request for a UE-marked codeword that reads as correctable");
    replay_request(lost_row, interleave(clean));
    replay.valid <= 1'b0;
    image_replay(lost_row, interleave(clean));
    wait_cycles(64);
    ignore_row.delete(lost_row);
    reset_after_fatal(0);
    queue_ue_seen.delete();

    // unmarked, flipped in the slot
    for (int w = 0; w < ROW_WORDS; w++) words[w] = encode({$urandom, $urandom, $urandom, $urandom});
    data = interleave(words);
    stall_row_pipe(64);
    queue_pair_bit[0] = base + ROW_WORDS * first + k;
    queue_pair_bit[1] = base + ROW_WORDS * second + k;
    queue_pair_plain = 1;
    queue_pair_target = id;
    queue_pair_pending = 1;
    fatal_expected = 1;
    replay_request(row, data);
    replay.valid <= 1'b0;
    wait_cycles(2);
    check(!queue_pair_pending, "replay row not flipped in its slot");
    queue_pair_plain = 0;
    image_replay(row, data);
    planted[row*ROW_WORDS+k] = flips;
    handoff_hold = 0;
    drain();
    wait_cycles(32);
    check_queue_events('{QUEUE_REPLAY});
    check(rollback_requests == 0, "rollback request for a replay row");
    reset_after_fatal(0);
    later_traffic();
  endtask

  // WORD SLOT ENTRY
  // Two word writes wait while the row pipeline is stalled, and two bits of the entry behind the
  // head are flipped. That write touches no row, is answered with an error and posts QUEUE_UE 8.
  task automatic test_queue_ue_word();
    bit [PROBE_DATA_W-1:0] value;
    longint offset[2];
    logic [STATE_DATA_W-1:0] data[2];
    int waited = 0;
    word_rsp_data.delete();
    word_rsp_error.delete();
    offset[0] = SLOT1_BASE + 8 * $urandom_range(CKPT_SLOT_BYTES / 8 - 1);
    offset[1] = SLOT1_BASE + 8 * ((offset[0] - SLOT1_BASE) / 8 + 1 + $urandom_range(7)) %
        CKPT_SLOT_BYTES;
    word_round_trip(offset[1]);
    stall_row_pipe(0);
    fork
      begin
        for (int i = 0; i < 2; i++) begin
          data[i] = {$urandom, $urandom};
          word_request(1, offset[i], data[i]);
        end
        word.req_valid <= 1'b0;
      end
      flip_pair("u_word_slot", value);
    join
    check(value[STATE_DATA_W-1:0] == data[1], "the flipped entry is not the second word write");
    for (int b = 0; b < 8; b++) image[offset[0]+b] = data[0][8*b+:8];
    handoff_hold = 0;
    while (word_rsp_data.size() < 2 && waited < 500) begin
      @(posedge clk);
      waited++;
    end
    check(word_rsp_data.size() == 2, $sformatf("%0d responses for two word writes",
                                               word_rsp_data.size()));
    if (word_rsp_data.size() == 2) begin
      check(!word_rsp_error[0], "word write ahead of the poisoned entry answered with an error");
      check(word_rsp_error[1], "poisoned word write answered without an error");
    end
    drain();
    wait_cycles(64);
    check_queue_events('{8});
    check(!idle.sram_fatal, "full-reset request from the controller for a poisoned word entry");
    check(rollback_requests == 0, "rollback request for a poisoned word entry");
    read_back_all();
    check_handoffs_done();
  endtask

  // WORD-PORT WRITE RATE
  // Eight rows of eight state words, written back to back as the checkpoint state step writes a
  // slot, with VALID held high. The rate is taken from the first accept to the last response.
  localparam int RATE_ROWS = 8;

  int rate_accepts = 0;
  longint rate_first = -1;
  longint rate_last_accept = 0;

  always @(posedge clk) begin
    if (rst_n && word.req_valid && word.req_ready) begin
      if (rate_first < 0) rate_first = cycle;
      rate_last_accept = cycle;
      rate_accepts++;
    end
  end

  task automatic test_word_rate();
    logic [STATE_DATA_W-1:0] values[RATE_ROWS*8];
    longint base = SLOT1_BASE + 32 * ROW_BYTES;
    longint last_response;
    int waited = 0;
    real per_write;
    word.req_valid = 1'b0;
    word_rsp_data.delete();
    word_rsp_error.delete();
    wait_cycles(8);
    rate_accepts = 0;
    rate_first = -1;
    for (int i = 0; i < RATE_ROWS * 8; i++) begin
      values[i] = {$urandom, $urandom};
      word_request(1, base + 8 * i, values[i]);
      for (int b = 0; b < 8; b++) image[base+8*i+b] = values[i][8*b+:8];
    end
    word.req_valid <= 1'b0;
    while (word_rsp_data.size() < RATE_ROWS * 8 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    last_response = cycle;
    check(word_rsp_data.size() == RATE_ROWS * 8, $sformatf("%0d responses for %0d word writes",
                                                            word_rsp_data.size(), RATE_ROWS * 8));
    foreach (word_rsp_error[i]) check(!word_rsp_error[i], "word write answered with an error");
    per_write = real'(rate_last_accept - rate_first) / real'(RATE_ROWS * 8 - 1);
    $display("WORD_RATE writes=%0d accept_span=%0d first_to_last_response=%0d cycles_per_write=%0.2f",
             RATE_ROWS * 8, rate_last_accept - rate_first, last_response - rate_first, per_write);
    check(per_write <= 1.05, $sformatf("%0.2f cycles per word write, one expected", per_write));
    word_rsp_data.delete();
    word_rsp_error.delete();
    for (int i = 0; i < RATE_ROWS * 8; i++) begin
      word_request(0, base + 8 * i, '0);
      word.req_valid <= 1'b0;
      waited = 0;
      while (word_rsp_data.size() == 0 && waited < 200) begin
        @(posedge clk);
        waited++;
      end
      if (word_rsp_data.size() == 0) begin
        check(0, "no response to a word read");
        break;
      end
      check(word_rsp_data[0] == values[i] && !word_rsp_error[0], $sformatf(
            "word read 0x%0h: 0x%016h err %0b, expected 0x%016h", base + 8 * i, word_rsp_data[0],
            word_rsp_error[0], values[i]));
      void'(word_rsp_data.pop_front());
      void'(word_rsp_error.pop_front());
    end
    read_back_all();
    check_handoffs_done();
  endtask

  // ROW STAGE DATA UPSETS
  // One data bit is flipped in mid-write wherever bytes wait on their way to a re-encoded
  // codeword: the write-merge slots, row stages 1 to 3 and the old row in stage 3, whose
  // syndromes were taken in stage 2. The flip must never reach the RAM under fresh check bits.
  // The lane write or word write it hits is not performed, answers SLVERR or a word error and
  // posts QUEUE_UE 7, and a lane write also asks for a rollback. A replay row carries its own
  // check bits, so a flip there is stored as a single-bit error that reads back corrected.
  localparam int DATA_OPEN = 0;
  localparam int DATA_CAND = 1;
  localparam int DATA_S1 = 2;
  localparam int DATA_S2 = 3;
  localparam int DATA_S3 = 4;
  localparam int DATA_OLD = 5;
  localparam int DATA_TARGETS = 6;

  int data_flips[3][DATA_TARGETS];  // lane, word, replay
  int data_target = -1;  // +data_target=N flips in that target only

  function automatic int pick_byte(logic [STAGE_STRB_W-1:0] strb, logic [ROW_WORDS-1:0] encoded,
                                   bit written);
    int bytes[$];
    for (int b = 0; b < STAGE_STRB_W; b++) begin
      if (encoded[b/CODEWORD_BYTES] && (strb[b] == written) &&
          (written || strb[b/CODEWORD_BYTES*CODEWORD_BYTES+:CODEWORD_BYTES] != '1)) begin
        bytes.push_back(b);
      end
    end
    if (bytes.size() == 0) return -1;
    return bytes[$urandom_range(bytes.size() - 1)];
  endfunction

  // Byte of the target to flip while it holds an operation of the given kind, or -1.
  function automatic int live_data_byte(int target, cv_row_pkg::row_op_e kind);
    case (target)
      DATA_OPEN:
      if (kind == cv_row_pkg::OP_LANE_WRITE && dut.u_write_merge.open_q.valid)
        return pick_byte(dut.u_write_merge.open_strb, dut.u_write_merge.open_q.ctrl.encode, 1);
      DATA_CAND:
      if (kind == cv_row_pkg::OP_LANE_WRITE && dut.u_write_merge.cand_q.valid)
        return pick_byte(dut.u_write_merge.cand_strb, dut.u_write_merge.cand_q.ctrl.encode, 1);
      DATA_S1:
      if (dut.u_row_pipe.u_control.s1_q.valid && dut.u_row_pipe.u_control.s1_q.ctrl.kind == kind)
        return pick_byte(dut.u_row_pipe.u_control.strobes_q.s1, dut.u_row_pipe.u_control.s1_q.ctrl.encode, 1);
      DATA_S2:
      if (dut.u_row_pipe.u_control.s2_q.valid && dut.u_row_pipe.u_control.s2_q.ctrl.kind == kind)
        return pick_byte(dut.u_row_pipe.u_control.strobes_q.s2, dut.u_row_pipe.u_control.s2_q.ctrl.encode, 1);
      DATA_S3:
      if (dut.u_row_pipe.u_control.s3_q.valid && dut.u_row_pipe.u_control.s3_q.ctrl.kind == kind &&
          dut.u_row_pipe.u_control.pending_q != '0)
        return pick_byte(dut.u_row_pipe.u_control.strobes_q.s3, dut.u_row_pipe.u_control.pending_q, 1);
      default:
      if (dut.u_row_pipe.u_control.s3_q.valid && dut.u_row_pipe.u_control.s3_q.ctrl.kind == kind &&
          dut.u_row_pipe.u_control.pending_q != '0)
        return pick_byte(dut.u_row_pipe.u_control.strobes_q.s3, dut.u_row_pipe.u_control.pending_q, 0);
    endcase
    return -1;
  endfunction

  // One flip in four lands on the parity bit of the byte instead, which must drop the write too.
  int parity_flips = 0;

  function automatic void flip_data_bit(int target, int position, int bit_index);
    int codeword = position / CODEWORD_BYTES;
    int data_bit = 8 * (position % CODEWORD_BYTES) + bit_index;
    if (target != DATA_OLD && $urandom_range(3) == 0) begin
      parity_flips++;
      case (target)
        DATA_OPEN: dut.u_write_merge.open_data_q.parity[position] ^= 1'b1;
        DATA_CAND: dut.u_write_merge.cand_data_q.parity[position] ^= 1'b1;
        DATA_S1: dut.u_row_pipe.u_fetch.s1_data_q.parity[position] ^= 1'b1;
        DATA_S2: dut.u_row_pipe.u_fetch.s2_data_q.parity[position] ^= 1'b1;
        default: dut.u_row_pipe.u_merge.s3_data_q.parity[position] ^= 1'b1;
      endcase
      return;
    end
    case (target)
      DATA_OPEN: dut.u_write_merge.open_data_q.data[codeword][data_bit] ^= 1'b1;
      DATA_CAND: dut.u_write_merge.cand_data_q.data[codeword][data_bit] ^= 1'b1;
      DATA_S1: dut.u_row_pipe.u_fetch.s1_data_q.data[codeword][data_bit] ^= 1'b1;
      DATA_S2: dut.u_row_pipe.u_fetch.s2_data_q.data[codeword][data_bit] ^= 1'b1;
      DATA_S3: dut.u_row_pipe.u_merge.s3_data_q.data[codeword][data_bit] ^= 1'b1;
      default: dut.u_row_pipe.u_merge.s3_raw_q[ROW_WORDS*data_bit+codeword] ^= 1'b1;
    endcase
  endfunction

  // Waits for the operation in the target and flips one bit. Returns 0 when it was missed.
  task automatic catch_data(int target, cv_row_pkg::row_op_e kind, output bit hit);
    int waited = 0;
    int position = -1;
    hit = 0;
    while (position < 0 && waited < 60) begin
      @(negedge clk);
      position = live_data_byte(target, kind);
      waited++;
    end
    if (position >= 0) begin
      flip_data_bit(target, position, $urandom_range(7));
      hit = 1;
    end
  endtask

  // A lane write whose bytes were upset is expected to change nothing and answer SLVERR.
  function automatic void lose_write(sram_write write);
    longint addr;
    if (write.bytes.first(addr) != 0) begin
      do begin
        image[addr] = image_before[addr];
        known[addr] = known_before[addr];
      end while (write.bytes.next(addr) != 0);
    end
    write.bytes.delete();
    write.resp = RESP_SLVERR;
    foreach (write.rows[i]) refuse_handoff(write.rows[i]);
  endfunction

  task automatic data_upset_lane(int target, ref int expected_events[$], ref int lost);
    int row = $urandom_range(SYS_BASE / ROW_BYTES - 1);
    int k = $urandom_range(ROW_WORDS - 1);
    longint base = longint'(row) * ROW_BYTES + k * CODEWORD_BYTES;
    sram_write write;
    bit hit;
    snapshot_image();
    if (target == DATA_OPEN) begin
      // two 8-byte beats into one codeword, the first waits in the open slot
      write = make_write(base, 1, 3, BURST_INCR, 100);
    end else begin
      int size = $urandom_range(3);
      write = make_write(base + ($urandom_range(CODEWORD_BYTES - 1) & ~((1 << size) - 1)), 0, size,
                         BURST_INCR, 100);
    end
    catch_data(target, cv_row_pkg::OP_LANE_WRITE, hit);
    if (hit) begin
      lose_write(write);
      expected_events.push_back(7);
      lost++;
      data_flips[0][target]++;
    end
    drain();
  endtask

  // Two 8-byte writes to two codewords of one row, back to back. The second takes the row from
  // stage 4 while the first is there, so when the first is dropped for an upset byte in stage 3
  // the second must be dropped too, or it would write the first one's upset byte.
  int tainted_forwards = 0;
  int pair_cases = 0;

  always @(negedge clk) begin
    if (rst_n && dut.u_row_pipe.u_control.s1_q.valid && dut.u_row_pipe.u_control.s1_q.forward &&
        dut.u_row_pipe.u_control.s4_q.valid && dut.u_row_pipe.u_control.s4_q.upset && !dut.u_row_pipe.u_control.stall)
      tainted_forwards++;
  end

  task automatic data_upset_pair(ref int expected_events[$], ref int lost);
    int row = $urandom_range(SYS_BASE / ROW_BYTES - 1);
    int k = $urandom_range(ROW_WORDS - 2);
    sram_write first;
    sram_write second;
    int forwards_before = tainted_forwards;
    bit hit;
    snapshot_image();
    first = make_write(longint'(row) * ROW_BYTES + k * CODEWORD_BYTES + 8, 0, 3, BURST_INCR, 100);
    second = make_write(longint'(row) * ROW_BYTES + (k + 1) * CODEWORD_BYTES, 0, 3, BURST_INCR,
                        100);
    catch_data(DATA_S3, cv_row_pkg::OP_LANE_WRITE, hit);
    if (hit) begin
      lose_write(first);
      expected_events.push_back(7);
      lost++;
      // Otherwise the second write reads the row from the RAM after the first was dropped.
      for (int i = 0; i < 3 && tainted_forwards == forwards_before; i++) @(negedge clk);
      if (tainted_forwards > forwards_before) begin
        lose_write(second);
        expected_events.push_back(7);
        lost++;
        pair_cases++;
      end
    end
    drain();
  endtask

  // Two word writes to one row on consecutive cycles, the second chained behind the first. The
  // first is upset in stage 3, so the second, which takes its row, is dropped as well.
  int chain_cases = 0;

  task automatic data_upset_chain(ref int expected_events[$]);
    int row = int'(SLOT1_BASE / ROW_BYTES) + $urandom_range(CKPT_SLOT_BYTES / ROW_BYTES - 1);
    int half = $urandom_range(6);
    longint offset = longint'(row) * ROW_BYTES + 8 * half;
    logic [STATE_DATA_W-1:0] previous[2];
    logic [STATE_DATA_W-1:0] value[2];
    int waited = 0;
    bit hit;
    bit chained;
    for (int i = 0; i < 2; i++) begin
      word_round_trip(offset + 8 * i);
      for (int b = 0; b < 8; b++) previous[i][8*b+:8] = image[offset+8*i+b];
    end
    word_rsp_data.delete();
    word_rsp_error.delete();
    fork
      begin
        for (int i = 0; i < 2; i++) begin
          value[i] = {$urandom, $urandom};
          word_request(1, offset + 8 * i, value[i]);
        end
        word.req_valid <= 1'b0;
      end
      begin
        // the second write must issue chained, and the first is flipped when it is in stage 3
        chained = 0;
        while (!chained && waited < 60) begin
          @(negedge clk);
          waited++;
          chained = dut.u_row_pipe.u_control.s1_q.valid && dut.u_row_pipe.u_control.s1_q.chain;
        end
        catch_data(DATA_S3, cv_row_pkg::OP_WORD_WRITE, hit);
      end
    join
    waited = 0;
    while (word_rsp_data.size() < 2 && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    check(word_rsp_data.size() == 2, "no responses to two chained word writes");
    if (chained && hit && word_rsp_data.size() == 2) begin
      chain_cases++;
      expected_events.push_back(7);
      expected_events.push_back(7);
      check(word_rsp_error[0] && word_rsp_error[1], $sformatf(
            "chained word writes behind an upset answered errors %0b and %0b", word_rsp_error[0],
            word_rsp_error[1]));
    end else begin
      // not chained or not caught: nothing dropped is expected then
      check(!hit, "a word write was flipped outside a chain");
      for (int i = 0; i < 2; i++) previous[i] = value[i];
      for (int i = 0; i < 2; i++) for (int b = 0; b < 8; b++) image[offset+8*i+b] = value[i][8*b+:8];
    end
    word_rsp_data.delete();
    word_rsp_error.delete();
    for (int i = 0; i < 2; i++) begin
      word_request(0, offset + 8 * i, '0);
      word.req_valid <= 1'b0;
      waited = 0;
      while (word_rsp_data.size() == 0 && waited < 200) begin
        @(posedge clk);
        waited++;
      end
      if (word_rsp_data.size() != 0) begin
        check(word_rsp_data[0] == previous[i] && !word_rsp_error[0], $sformatf(
              "word 0x%0h after a dropped chain: 0x%016h, expected 0x%016h", offset + 8 * i,
              word_rsp_data[0], previous[i]));
      end else begin
        check(0, "no response to a word read");
      end
      word_rsp_data.delete();
      word_rsp_error.delete();
    end
  endtask

  // A codeword with one planted flip is read, and the old row of the correction write-back that
  // follows is flipped in stage 3. The write-back is dropped and the codeword keeps its error,
  // which the final read-back corrects again.
  int fix_cases = 0;

  task automatic data_upset_fix(ref int expected_events[$]);
    int row = $urandom_range(SYS_BASE / ROW_BYTES - 1);
    int k = $urandom_range(ROW_WORDS - 1);
    int waited = 0;
    bit seen = 0;
    if (planted.exists(row * ROW_WORDS + k)) return;
    plant(row * ROW_WORDS + k, $urandom_range(ECC_CODE_W - 1));
    void'(make_read(longint'(row) * ROW_BYTES + k * CODEWORD_BYTES, 0, 4, BURST_INCR));
    while (!seen && waited < 300) begin
      @(negedge clk);
      waited++;
      seen = dut.u_row_pipe.u_control.s3_q.valid &&
          (dut.u_row_pipe.u_control.s3_q.ctrl.row_addr == cv_row_pkg::row_addr_t'(row)) &&
          (dut.u_row_pipe.u_control.s3_q.ctrl.kind inside {cv_row_pkg::OP_FIX, cv_row_pkg::OP_SCRUB});
    end
    if (seen) begin
      dut.u_row_pipe.u_merge.s3_raw_q[$urandom_range(ROW_BITS - 1)] ^= 1'b1;
      expected_events.push_back(7);
      fix_cases++;
    end
    drain();
  endtask

  task automatic data_upset_word(int target, ref int expected_events[$]);
    longint offset = SLOT1_BASE + 8 * $urandom_range(CKPT_SLOT_BYTES / 8 - 1);
    logic [STATE_DATA_W-1:0] value = {$urandom, $urandom};
    logic [STATE_DATA_W-1:0] previous;
    int waited = 0;
    bit hit;
    word_round_trip(offset);
    for (int b = 0; b < 8; b++) previous[8*b+:8] = image[offset+b];
    word_request(1, offset, value);
    word.req_valid <= 1'b0;
    catch_data(target, cv_row_pkg::OP_WORD_WRITE, hit);
    while (word_rsp_data.size() < 1 && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    check(word_rsp_data.size() == 1, "no response to a word write");
    if (hit) begin
      expected_events.push_back(7);
      data_flips[1][target]++;
      if (word_rsp_data.size() == 1) check(word_rsp_error[0], "word write with upset bytes answered without an error");
    end else begin
      for (int b = 0; b < 8; b++) image[offset+b] = value[8*b+:8];
      previous = value;
    end
    word_rsp_data.delete();
    word_rsp_error.delete();
    word_request(0, offset, '0);
    word.req_valid <= 1'b0;
    waited = 0;
    while (word_rsp_data.size() < 1 && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (word_rsp_data.size() == 1) begin
      check(word_rsp_data[0] == previous && !word_rsp_error[0], $sformatf(
            "word 0x%0h after an upset write: 0x%016h err %0b, expected 0x%016h", offset,
            word_rsp_data[0], word_rsp_error[0], previous));
    end else begin
      check(0, "no response to a word read");
    end
    word_rsp_data.delete();
    word_rsp_error.delete();
  endtask

  task automatic data_upset_replay(int target);
    int row = $urandom_range(SYS_BASE / ROW_BYTES - 1);
    int k = $urandom_range(ROW_WORDS - 1);
    int code_bit = $urandom_range(ECC_DATA_W - 1);
    ecc_word_t [ROW_WORDS-1:0] words;
    sram_row_t value;
    int waited = 0;
    bit seen = 0;
    for (int w = 0; w < ROW_WORDS; w++) words[w] = encode({$urandom, $urandom, $urandom, $urandom});
    value = interleave(words);
    replay_request(row, value);
    replay.valid <= 1'b0;
    image_replay(row, value);
    while (!seen && waited < 60) begin
      @(negedge clk);
      waited++;
      case (target)
        DATA_S1: seen = dut.u_row_pipe.u_control.s1_q.valid && dut.u_row_pipe.u_control.s1_q.ctrl.kind == cv_row_pkg::OP_REPLAY;
        DATA_S2: seen = dut.u_row_pipe.u_control.s2_q.valid && dut.u_row_pipe.u_control.s2_q.ctrl.kind == cv_row_pkg::OP_REPLAY;
        default: seen = dut.u_row_pipe.u_control.s3_q.valid && dut.u_row_pipe.u_control.s3_q.ctrl.kind == cv_row_pkg::OP_REPLAY;
      endcase
    end
    if (seen) begin
      case (target)
        DATA_S1: dut.u_row_pipe.u_fetch.s1_data_q.data[k][code_bit] ^= 1'b1;
        DATA_S2: dut.u_row_pipe.u_fetch.s2_raw_q[ROW_WORDS*code_bit+k] ^= 1'b1;
        default: dut.u_row_pipe.u_merge.s3_raw_q[ROW_WORDS*code_bit+k] ^= 1'b1;
      endcase
      planted[row*ROW_WORDS+k] = ECC_CODE_W'(1) << code_bit;
      data_flips[2][target]++;
    end
    drain();
  endtask

  task automatic test_data_upsets();
    int expected_events[$];
    int lost = 0;
    if ($value$plusargs("data_target=%d", data_target))
      check(data_target inside {[0 : DATA_TARGETS - 1]}, "data_target names a target");
    foreach (data_flips[i, j]) data_flips[i][j] = 0;
    replay.valid = 1'b0;
    word.req_valid = 1'b0;
    queue_ue_seen.delete();
    rollback_requests = 0;
    for (int round = 0; round < 6; round++) begin
      for (int target = 0; target < DATA_TARGETS; target++) begin
        if (data_target >= 0 && target != data_target) continue;
        data_upset_lane(target, expected_events, lost);
        if (target >= DATA_S1) data_upset_word(target, expected_events);
        if (target == DATA_S1 || target == DATA_S2 || target == DATA_OLD) data_upset_replay(target);
      end
      if (data_target < 0) begin
        data_upset_pair(expected_events, lost);
        data_upset_chain(expected_events);
        data_upset_fix(expected_events);
      end
    end
    wait_cycles(50);
    for (int i = 0; i < 3; i++) begin
      for (int target = 0; target < DATA_TARGETS; target++) begin
        $display("INFO %s target %0d: %0d data bits flipped", i == 0 ? "lane" : i == 1 ? "word" : "replay",
                 target, data_flips[i][target]);
      end
    end
    for (int target = 0; target < DATA_TARGETS; target++) begin
      if (data_target >= 0 && target != data_target) continue;
      check(data_flips[0][target] > 0, $sformatf("no lane write caught in data target %0d", target));
      if (target >= DATA_S1) check(data_flips[1][target] > 0, $sformatf(
            "no word write caught in data target %0d", target));
      if (target == DATA_S1 || target == DATA_S2 || target == DATA_OLD) check(
            data_flips[2][target] > 0, $sformatf("no replay row caught in data target %0d", target));
    end
    $display("INFO %0d write pairs with the second taking the dropped row", pair_cases);
    $display("INFO %0d chained word-write pairs dropped, %0d parity bits flipped, %0d write-backs dropped",
             chain_cases, parity_flips, fix_cases);
    if (data_target < 0) begin
      check(pair_cases > 0, "no write took its row from a dropped write");
      check(chain_cases > 0, "no chained word write took its row from a dropped write");
      check(parity_flips > 0, "no parity bit was flipped");
      check(fix_cases > 0, "no correction or patrol write-back was flipped");
    end
    check_queue_events(expected_events);
    check(rollback_requests == lost, $sformatf("%0d rollback requests for %0d lost lane writes",
                                               rollback_requests, lost));
    check(!idle.sram_fatal, "full-reset request for a row-stage data upset");
    read_back_all();
    check_handoffs_done();
  endtask

  // OLD ROW UPSETS OUTSIDE THE WRITE
  // A partial lane write to codeword k is caught in stage 3 and one code bit of another codeword
  // of its old row is flipped there. Rounds take turns over three kinds of old row:
  // - the other codeword is clean, so the write goes ahead with no QUEUE_UE and no rollback
  //   request, and the flip is stored as a single-bit error that the sweep reads back corrected
  // - the other codeword holds a planted single error, so the write is dropped
  // - a third codeword holds a planted uncorrectable error, so the write is dropped
  // A dropped write answers SLVERR, posts QUEUE_UE 7 and requests one rollback.
  localparam int OLD_CLEAN = 0;
  localparam int OLD_SINGLE = 1;
  localparam int OLD_UE_ROW = 2;

  task automatic test_old_row_flips();
    int expected_events[$];
    int flips[3] = '{0, 0, 0};
    int lost = 0;
    replay.valid = 1'b0;
    word.req_valid = 1'b0;
    queue_ue_seen.delete();
    rollback_requests = 0;
    for (int round = 0; round < 36; round++) begin
      int kind = round % 3;
      int row = $urandom_range(SYS_BASE / ROW_BYTES - 1);
      int k = $urandom_range(ROW_WORDS - 1);
      int size = $urandom_range(3);
      int other = (k + 1 + $urandom_range(ROW_WORDS - 2)) % ROW_WORDS;
      int bad = k;
      int code_bit = $urandom_range(ECC_CODE_W - 1);
      int planted_bit = (code_bit + 1 + $urandom_range(ECC_CODE_W - 2)) % ECC_CODE_W;
      longint base = longint'(row) * ROW_BYTES + k * CODEWORD_BYTES;
      sram_write write;
      int waited = 0;
      bit seen = 0;
      bit dirty = 0;
      for (int w = 0; w < ROW_WORDS; w++) if (planted.exists(row * ROW_WORDS + w)) dirty = 1;
      if (dirty) continue;

      // Planted errors
      if (kind == OLD_SINGLE) plant(row * ROW_WORDS + other, planted_bit);
      if (kind == OLD_UE_ROW) begin
        while (bad == k || bad == other) bad = $urandom_range(ROW_WORDS - 1);
        plant(row * ROW_WORDS + bad, planted_bit);
        plant(row * ROW_WORDS + bad, (planted_bit + 1) % ECC_CODE_W);
      end

      snapshot_image();
      write = make_write(base + ($urandom_range(CODEWORD_BYTES - 1) & ~((1 << size) - 1)), 0, size,
                         BURST_INCR, 100);
      while (!seen && waited < 60) begin
        @(negedge clk);
        waited++;
        seen = dut.u_row_pipe.u_control.s3_q.valid &&
            dut.u_row_pipe.u_control.s3_q.ctrl.kind == cv_row_pkg::OP_LANE_WRITE &&
            dut.u_row_pipe.u_control.s3_q.ctrl.row_addr == cv_row_pkg::row_addr_t'(row) &&
            dut.u_row_pipe.u_control.pending_q != '0;
      end
      check(seen, $sformatf("round %0d: the lane write never reached row stage 3", round));

      // Stage-3 flip
      if (seen) begin
        check(!dut.u_row_pipe.u_control.s3_q.ctrl.encode[other] &&
              (dut.u_row_pipe.u_control.syndrome_q[other] == '0) == (kind != OLD_SINGLE),
              $sformatf("round %0d: codeword %0d of the old row is not as planted", round, other));
        if (kind == OLD_UE_ROW) begin
          check(dut.u_row_pipe.u_control.double_error == (ROW_WORDS'(1) << bad), $sformatf(
                "round %0d: codeword %0d of the old row is not the one uncorrectable", round, bad));
        end
        dut.u_row_pipe.u_merge.s3_raw_q[ROW_WORDS*code_bit+other] ^= 1'b1;
        flips[kind]++;
        if (kind == OLD_CLEAN) begin
          planted[row*ROW_WORDS+other] = ECC_CODE_W'(1) << code_bit;
        end else begin
          lose_write(write);
          expected_events.push_back(7);
          lost++;
        end
      end
      drain();

      // The uncorrectable codeword is written whole to clear it.
      if (kind == OLD_UE_ROW) begin
        void'(make_write(longint'(row) * ROW_BYTES + bad * CODEWORD_BYTES, 0, 4, BURST_INCR, 100));
        drain();
      end
    end
    $display("INFO %0d old-row code bits flipped beside a clean codeword, %0d on a single error, %0d beside an uncorrectable codeword",
             flips[OLD_CLEAN], flips[OLD_SINGLE], flips[OLD_UE_ROW]);
    check(flips[OLD_CLEAN] > 0, "no clean old codeword was flipped");
    check(flips[OLD_SINGLE] > 0, "no old codeword with a single error was flipped");
    check(flips[OLD_UE_ROW] > 0, "no old row with an uncorrectable codeword was flipped");
    check_queue_events(expected_events);
    check(rollback_requests == lost, $sformatf("%0d rollback requests for %0d dropped lane writes",
                                               rollback_requests, lost));
    check(!idle.sram_fatal, "full-reset request for an old-row upset");
    sweep_planted();
    read_back_all();
    check_handoffs_done();
  endtask

  // MARK REGISTER UPSETS
  // One copy of the stage-4 mark register is flipped while a logged row waits for the hand-off,
  // on clean rows and on rows with an uncorrectable codeword. The hand-off check compares every
  // mark with the reference.
  function automatic void flip_mark_copy(int copy, int position);
    case (copy)
      0: dut.u_row_pipe.u_control.u_marks.g_copy[0].u_copy.copy_q[position] ^= 1'b1;
      1: dut.u_row_pipe.u_control.u_marks.g_copy[1].u_copy.copy_q[position] ^= 1'b1;
      default: dut.u_row_pipe.u_control.u_marks.g_copy[2].u_copy.copy_q[position] ^= 1'b1;
    endcase
  endfunction

  task automatic test_mark_upsets();
    int flips = 0;
    upsets_planted = 1;
    corrected_cycles = 0;
    for (int round = 0; round < 24; round++) begin
      int row = $urandom_range(SYS_BASE / ROW_BYTES - 1);
      int k = $urandom_range(ROW_WORDS - 1);
      int index = row * ROW_WORDS + k;
      int waited = 0;
      longint corrected_before = corrected_cycles;
      if (round % 2 == 1) begin
        int first = $urandom_range(ECC_CODE_W - 1);
        plant(index, first);
        plant(index, (first + 1 + $urandom_range(ECC_CODE_W - 2)) % ECC_CODE_W);
      end
      // A logged row issues only while the hand-off is ready, so the hold starts at its issue.
      hold_after_logged = 1;
      void'(make_write(longint'(row) * ROW_BYTES + ((k + 1) % ROW_WORDS) * CODEWORD_BYTES, 0, 4,
                       BURST_INCR, 100));
      while (!dut.u_row_pipe.handoff_valid_o && waited < 400) begin
        @(negedge clk);
        waited++;
      end
      check(dut.u_row_pipe.handoff_valid_o, $sformatf("round %0d: no hand-off waits", round));
      if (dut.u_row_pipe.handoff_valid_o) begin
        @(negedge clk);
        flip_mark_copy($urandom_range(2), $urandom_range($bits(word_mark_e) * ROW_WORDS - 1));
        flips++;
        wait_cycles(2);
        check(corrected_cycles > corrected_before, $sformatf(
              "round %0d: tmr_corrected_o did not rise for a mark copy upset", round));
      end
      handoff_hold = 0;
      drain();
      void'(make_write(longint'(index) * CODEWORD_BYTES, 0, 4, BURST_INCR, 100));
      drain();
    end
    $display("INFO %0d mark copies flipped", flips);
    read_back_all();
    check_handoffs_done();
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random_traffic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = 2_000_000;
    trace = $test$plusargs("TRACE");
    void'($urandom(seed));
    if ($test$plusargs("SRAM_BYTES=")) begin
      int wanted;
      void'($value$plusargs("SRAM_BYTES=%d", wanted));
      if (wanted != SRAM_BYTES) finish_test($sformatf("needs a build with SRAM_BYTES=%0d, this one has %0d",
                                                      wanted, SRAM_BYTES));
    end

    cfg.lane_enable = '1;
    cfg.lane_offset = '0;
    cfg.sram_base = '0;
    cfg.scrub_interval = SCRUB_INTERVAL_W'(SCRUB_INTERVAL_RESET);
    word.req_valid = 1'b0;
    word.req_write = 1'b0;
    word.req_addr = '0;
    word.req_wdata = '0;
    rec.req_valid = 1'b0;
    rec.req_addr = '0;
    rec.req_word = '0;
    replay.valid = 1'b0;
    replay.row_addr = '0;
    replay.row = '0;
    replay.mark = '0;
    foreach (pending_rows[i]) pending_rows[i] = 0;
    for (int i = 0; i < 8; i++) hot_rows.push_back($urandom_range(SYS_BASE / ROW_BYTES - 1));

    power_on();
    discover_map();

    case (test_name)
      "random_traffic": begin
        random_traffic(3000, 0, 0);
        read_back_all();
        check_handoffs_done();
      end
      "random_backpressure": begin
        r_ready_pct = 25;
        b_ready_pct = 60;
        handoff_ready_pct = 60;
        aw_gap_pct = 5;
        ar_gap_pct = 5;
        w_gap_pct = 5;
        random_traffic(3000, 0, 1);
        read_back_all();
        check_handoffs_done();
      end
      "random_upsets": begin
        random_traffic(3000, 10, 0);
        sweep_planted();
        read_back_all();
        check_handoffs_done();
      end
      "fill_reset": test_fill_reset();
      "supervisor_mid_traffic": test_supervisor_mid_traffic();
      "system_area": test_system_area();
      "word_row": test_word_row();
      "rec_row": test_rec_row();
      "scrub_race": test_scrub_race();
      "correction_race": test_correction_race();
      "handoff_pair": test_handoff_pair();
      "handoff_stall": test_handoff_stall();
      "replay_order": test_replay_order();
      "burst_ue_early": test_burst_ue_early();
      "queue_upsets": test_queue_upsets();
      "strobe_upsets": test_strobe_upsets();
      "mark_upsets": test_mark_upsets();
      "data_upsets": test_data_upsets();
      "old_row_flips": test_old_row_flips();
      "word_rate": test_word_rate();
      "queue_ue_word": test_queue_ue_word();
      "handoff_sources": test_handoff_sources();
      "queue_ue_ar": test_queue_ue_ar();
      "queue_ue_r": test_queue_ue_r();
      "queue_ue_fix": test_queue_ue_fix();
      "queue_ue_aw": test_queue_ue_aw();
      "queue_ue_w": test_queue_ue_w();
      "queue_ue_b": test_queue_ue_b();
      "queue_ue_slots": test_queue_ue_slots();
      "queue_ue_replay": test_queue_ue_replay();
      "interleave": test_interleave();
      "double_bit": test_double_bit();
      "inject_row": test_inject_row();
      "triple_bit": test_triple_bit();
      "partial_on_ue": test_partial_on_ue();
      "zero_strobe_row": test_zero_strobe_row();
      "handoff_ue": test_handoff_ue();
      "replay": test_replay();
      "patrol_pass": test_patrol_pass();
      "patrol_share": test_patrol_share();
      default: finish_test($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

endmodule
