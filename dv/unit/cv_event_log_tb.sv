// Unit testbench of the event log and the word-port sharing against a behavioral SRAM controller.
module cv_event_log_tb;
  import cv_pkg::*;

  import "DPI-C" function int cv_dpi_check(input bit [ECC_DATA_W-1:0] data);
  import "DPI-C" function int cv_dpi_decode(
    input bit [ECC_CODE_W-1:0] word,
    output bit [ECC_CODE_W-1:0] fixed,
    output int syndrome
  );

  localparam int unsigned SRAM_BYTES = SRAM_BYTES_LAYOUT;
  localparam int unsigned SLOTS = 20;
  localparam int unsigned TAKE = 2;
  localparam int unsigned RING_BASE = SRAM_BYTES - EVENT_RING_BYTES;
  localparam int unsigned SLOT_AREA = SRAM_BYTES - SYS_AREA_BYTES;
  localparam int unsigned TIMEOUT_CYCLES = 400000;
  localparam int DECODE_UNCORRECTABLE = 2;
  localparam logic [ECC_CHECK_W-1:0] POISON = 9'h003;
  localparam logic [COUNTER_W-1:0] COUNTER_MAX = '1;

  // Slots per source in priority order, as the event interfaces of the top level
  localparam int unsigned VOTER_FIRST = 0;
  localparam int unsigned SRAM_FIRST = 3;
  localparam int unsigned EGRESS_FIRST = 5;
  localparam int unsigned MERGE_FIRST = 6;
  localparam int unsigned REPLICATOR_FIRST = 7;
  localparam int unsigned SEQUENCER_FIRST = 10;
  localparam int unsigned UNDO_FIRST = 13;
  localparam int unsigned HOLD_FIRST = 14;
  localparam int unsigned WATCHDOG_FIRST = 15;
  localparam int unsigned REGFILE_FIRST = 18;

  typedef struct {
    logic [RECORD_W-1:0] data;
    bit                  poisoned;
  } record_t;

  typedef struct {
    logic [STATE_DATA_W-1:0] rdata;
    logic                    error;
    longint                  due;
  } word_rsp_t;

  // A record handed to the controller, written to its bank at cycle due
  typedef struct {
    record_t     record;
    ecc_word_t   word;
    int unsigned index;
    longint      due;
  } landing_t;

  typedef struct {
    bit                      write;
    logic [STATE_DATA_W-1:0] rdata;
  } seq_expect_t;

  logic clk;
  logic rst_por_n;
  logic rst_n;
  longint cycle;
  int unsigned errors;
  int unsigned checks;
  string test_name;
  int unsigned seed;

  // TEST KNOBS (per mille)
  int unsigned post_rate;
  int unsigned rec_ready_rate;
  int unsigned word_ready_rate;
  int unsigned seq_rate;
  int unsigned read_rate;
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned land_min;
  int unsigned land_max;
  bit posting;

  // DUT INTERFACES
  cv_event_if #(.SLOTS(LANES)) voter_events ();
  cv_event_if #(.SLOTS(2)) sram_events ();
  cv_event_if #(.SLOTS(1)) egress_events ();
  cv_event_if #(.SLOTS(1)) merge_events ();
  cv_event_if #(.SLOTS(LANES)) replicator_events ();
  cv_event_if #(.SLOTS(LANES)) sequencer_events ();
  cv_event_if #(.SLOTS(1)) undo_events ();
  cv_event_if #(.SLOTS(1)) hold_events ();
  cv_event_if #(.SLOTS(LANES)) watchdog_events ();
  cv_event_if #(.SLOTS(2)) regfile_events ();
  cv_event_if #(.SLOTS(SLOTS)) ranked_events ();
  cv_sram_rec_if rec ();
  cv_sram_word_if ring_word ();
  cv_sram_word_if seq_word ();
  cv_sram_word_if ctrl_word ();
  cv_ring_read_if ring_read ();
  cv_status_if status ();

  logic log_corrected;
  logic arb_corrected;

  logic [SLOTS-1:0] post_valid;
  event_t [SLOTS-1:0] post_event;

  assign voter_events.valid = post_valid[VOTER_FIRST+:LANES];
  assign sram_events.valid = post_valid[SRAM_FIRST+:2];
  assign egress_events.valid = post_valid[EGRESS_FIRST+:1];
  assign merge_events.valid = post_valid[MERGE_FIRST+:1];
  assign replicator_events.valid = post_valid[REPLICATOR_FIRST+:LANES];
  assign sequencer_events.valid = post_valid[SEQUENCER_FIRST+:LANES];
  assign undo_events.valid = post_valid[UNDO_FIRST+:1];
  assign hold_events.valid = post_valid[HOLD_FIRST+:1];
  assign watchdog_events.valid = post_valid[WATCHDOG_FIRST+:LANES];
  assign regfile_events.valid = post_valid[REGFILE_FIRST+:2];
  assign voter_events.event_rec = post_event[VOTER_FIRST+:LANES];
  assign sram_events.event_rec = post_event[SRAM_FIRST+:2];
  assign egress_events.event_rec = post_event[EGRESS_FIRST+:1];
  assign merge_events.event_rec = post_event[MERGE_FIRST+:1];
  assign replicator_events.event_rec = post_event[REPLICATOR_FIRST+:LANES];
  assign sequencer_events.event_rec = post_event[SEQUENCER_FIRST+:LANES];
  assign undo_events.event_rec = post_event[UNDO_FIRST+:1];
  assign hold_events.event_rec = post_event[HOLD_FIRST+:1];
  assign watchdog_events.event_rec = post_event[WATCHDOG_FIRST+:LANES];
  assign regfile_events.event_rec = post_event[REGFILE_FIRST+:2];

  cv_event_slots u_event_slots (
      .voter_events     (voter_events),
      .sram_events      (sram_events),
      .egress_events    (egress_events),
      .merge_events     (merge_events),
      .replicator_events(replicator_events),
      .sequencer_events (sequencer_events),
      .undo_events      (undo_events),
      .hold_events      (hold_events),
      .watchdog_events  (watchdog_events),
      .regfile_events   (regfile_events),
      .ranked_events    (ranked_events)
  );

  cv_event_log #(
      .SRAM_BYTES(SRAM_BYTES)
  ) u_event_log (
      .clk              (clk),
      .rst_por_ni       (rst_por_n),
      .rst_ni           (rst_n),
      .rst_gate_ni      (rst_n),
      .ranked_events    (ranked_events),
      .rec              (rec),
      .word             (ring_word),
      .ring_read        (ring_read),
      .status           (status),
      .tmr_corrected_o  (log_corrected)
  );

  cv_word_arb u_word_arb (
      .clk            (clk),
      .rst_ni         (rst_n),
      .sequencer      (seq_word),
      .event_log      (ring_word),
      .sram           (ctrl_word),
      .tmr_corrected_o(arb_corrected)
  );

  // CLOCK AND CYCLE COUNT
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic bit chance(int unsigned rate);
    return ($urandom % 1000) < rate;
  endfunction

  function automatic logic [COUNTER_W-1:0] saturate(longint unsigned value);
    return (value > longint'(COUNTER_MAX)) ? COUNTER_MAX : COUNTER_W'(value);
  endfunction

  // TMR CORRECTION FLAGS
  // Both flags must stay low unless a test has just flipped a copy. The time and wrap tests set
  // all three copies alike, which is no upset.
  logic copy_flipped;
  int unsigned log_corrected_cycles;
  int unsigned arb_corrected_cycles;
  int unsigned flag_errors;  // added to the errors at the end

  always @(posedge clk) begin
    if (rst_n && rst_por_n && (log_corrected || arb_corrected)) begin
      if (log_corrected) log_corrected_cycles++;
      if (arb_corrected) arb_corrected_cycles++;
      if (!copy_flipped) begin
        $display("ERROR cycle %0d: correction flag high with no copy upset (log %0b, arbiter %0b)",
                 cycle, log_corrected, arb_corrected);
        flag_errors++;
      end
    end
  end

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // REFERENCE MODEL STATE
  // Built from the event-log rules of the interface specification.
  typedef struct {
    logic [RECORD_W-1:0] data;
    int unsigned         slot;
  } staged_t;

  staged_t staged[$];
  record_t queue[$];
  record_t encoding[$];
  record_t ring_model[RING_RECORDS];
  bit ring_written[RING_RECORDS];
  int unsigned ring_flips[RING_RECORDS];
  longint unsigned model_time;
  int unsigned model_head;
  logic [COUNTER_W-1:0] model_wraps;
  logic [COUNTER_W-1:0] model_drops;
  bit model_wraps_held;
  logic [COUNTER_W-1:0] model_lost;
  landing_t landing[$];
  int unsigned drop_pending;
  int unsigned drop_late;
  longint time_jump_cycle = -1;
  longint unsigned time_jump_value;
  longint upset_cycle = -1;
  int unsigned upset_slot;

  // Statistics that keep a test from passing idle
  int unsigned records_written;
  int unsigned records_dropped;
  int unsigned records_poisoned;
  int unsigned records_lost;
  int unsigned rewinds_counted;  // a reset stepped the wrap count back
  int unsigned rewinds_held;  // a reset crossed the wrap with the count held at saturation
  int unsigned reads_done;
  int unsigned reads_corrected;
  int unsigned reads_failed;
  int unsigned seq_answers;
  int unsigned refusals;

  // BEHAVIORAL CONTROLLER
  bit [ECC_CODE_W-1:0] ring_mem[int unsigned];
  logic [STATE_DATA_W-1:0] slot_mem[int unsigned];
  word_rsp_t word_rsp[$];
  longint last_due;

  // SEQUENCER HOST AND RING READER
  seq_expect_t seq_expect[$];
  logic [STATE_DATA_W-1:0] seq_shadow[int unsigned];
  bit read_pending;
  int unsigned read_index;

  function automatic logic [STATE_DATA_W-1:0] ring_half(int unsigned offset, output logic error);
    bit [ECC_CODE_W-1:0] fixed;
    int syndrome;
    int unsigned index;
    index = (offset - RING_BASE) / RECORD_BYTES;
    if (!ring_mem.exists(index)) begin
      error = 1'b0;
      return '0;
    end
    error = (cv_dpi_decode(ring_mem[index], fixed, syndrome) == DECODE_UNCORRECTABLE);
    return offset[3] ? fixed[2*STATE_DATA_W-1:STATE_DATA_W] : fixed[STATE_DATA_W-1:0];
  endfunction

  function automatic event_t random_event();
    event_t value;
    value.kind = event_e'(1 + ($urandom % 26));
    value.lane = LANE_W'($urandom % LANES);
    value.addr = AXI_ADDR_W'({$urandom, $urandom});
    value.syndrome = ECC_SYND_W'($urandom);
    return value;
  endfunction

  // MODEL, CHECKS AND STIMULUS
  always @(posedge clk) begin
    int unsigned entering;
    int unsigned dropped;
    int unsigned count;

    // Timestamp
    if (cycle == time_jump_cycle) model_time = time_jump_value;
    if (rst_por_n && status.timestamp !== model_time) begin
      fail($sformatf("timestamp %0h, expected %0h", status.timestamp, model_time));
    end
    checks++;

    // Status counters as they stand in this cycle
    if (rst_por_n) begin
      if (status.ring_head !== RING_IDX_W'(model_head)) begin
        fail($sformatf("ring head %0d, expected %0d", status.ring_head, model_head));
      end
      if (status.ring_wraps !== model_wraps) begin
        fail($sformatf("ring wraps %0d, expected %0d", status.ring_wraps, model_wraps));
      end
      if (status.ring_drops !== model_drops) begin
        fail($sformatf("ring drops %0d, expected %0d", status.ring_drops, model_drops));
      end
      checks += 3;
    end

    // Entry rule on the events staged in the previous cycle. Records waiting for the encoder
    // hold queue entries.
    count = queue.size();
    entering = 0;
    dropped = 0;
    if (rst_n) begin
      entering = staged.size();
      if (entering > TAKE) entering = TAKE;
      if (entering > EVENT_QUEUE_DEPTH - count - encoding.size()) begin
        entering = EVENT_QUEUE_DEPTH - count - encoding.size();
      end
      dropped = staged.size() - entering;
    end

    // Record port
    if (rec.req_valid !== (rst_n && (count != 0))) begin
      fail($sformatf("record valid %b with %0d queued", rec.req_valid, count));
    end
    if (rec.req_valid && rec.req_ready) begin
      record_t front;
      logic [ECC_CHECK_W-1:0] check;
      int unsigned delay;
      front = queue.pop_front();

      // A poisoned record keeps the upset payload, so only its check bits are predicted
      if (front.poisoned) begin
        front.data = rec.req_word.data;
        check = ECC_CHECK_W'(cv_dpi_check(front.data)) ^ POISON;
      end else begin
        check = ECC_CHECK_W'(cv_dpi_check(front.data));
      end
      if (rec.req_addr !== SRAM_OFFSET_W'(RING_BASE + RECORD_BYTES * model_head)) begin
        fail($sformatf("record address %0h at head %0d", rec.req_addr, model_head));
      end
      if (rec.req_word.data !== front.data || rec.req_word.check !== check) begin
        fail($sformatf(
             "record %0h/%0h, expected %0h/%0h",
             rec.req_word.check,
             rec.req_word.data,
             check,
             front.data
             ));
      end
      checks += 2;
      delay = land_min + $urandom % (land_max - land_min + 1);
      landing.push_back('{record: front, word: rec.req_word, index: model_head,
                          due: cycle + 64'(delay)});
      if (model_head == RING_RECORDS - 1) begin
        if (model_wraps != COUNTER_MAX) model_wraps++;
        else model_wraps_held = 1'b1;
      end
      model_head = (model_head + 1) % RING_RECORDS;
    end

    // A record lands in the ring in the cycle of its done pulse, also in the first reset cycle
    if (rec.req_done) begin
      landing_t front;
      if (landing.size() == 0) begin
        fail("done pulse with no record in the controller");
      end else begin
        front = landing.pop_front();
        ring_mem[front.index] = front.word;
        ring_model[front.index] = front.record;
        ring_written[front.index] = 1'b1;
        ring_flips[front.index] = 0;
        records_written++;
        records_poisoned += front.record.poisoned;
      end
    end

    // Records still in the controller at a reset are dropped, and the head steps back over them
    if (!rst_n && landing.size() != 0) begin
      int unsigned lost;
      lost = landing.size();
      records_lost += lost;
      model_lost = saturate(longint'(model_lost) + longint'(lost));
      if (model_head < lost && !model_wraps_held) begin
        model_wraps--;
        rewinds_counted++;
      end
      if (model_head < lost && model_wraps_held) rewinds_held++;
      model_head = (model_head + RING_RECORDS - lost) % RING_RECORDS;
      landing.delete();
    end

    foreach (encoding[index]) queue.push_back(encoding[index]);
    encoding.delete();
    for (int unsigned take = 0; take < entering; take++) begin
      encoding.push_back('{data: staged[take].data,
                         poisoned: (cycle == upset_cycle) && (staged[take].slot == upset_slot)});
    end
    records_dropped += dropped;
    if (!rst_n) begin
      queue.delete();
      encoding.delete();
    end

    // Drops reach the register three cycles after the staging cycle, lost records one cycle
    // after the reset cycle
    model_drops = saturate(longint'(model_drops) + longint'(drop_late) + longint'(model_lost));
    model_lost = '0;
    drop_late = rst_n ? drop_pending : 0;
    drop_pending = dropped;

    // Stage this cycle's events
    staged.delete();
    if (rst_n) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (post_valid[slot]) begin
          staged.push_back('{
                           data: {
                             post_event[slot].syndrome,
                             post_event[slot].addr,
                             post_event[slot].lane,
                             post_event[slot].kind,
                             model_time[TIMESTAMP_W-1:0]
                           },
                           slot: slot});
        end
      end
    end

    model_time = rst_por_n ? model_time + 1 : 0;
    if (!rst_por_n) begin
      model_head   = 0;
      model_wraps  = '0;
      model_drops  = '0;
      model_wraps_held = 1'b0;
      drop_pending = 0;
      drop_late    = 0;
      landing.delete();
    end

    // Next cycle's events, posted during resets too, which must discard them
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      post_valid[slot] <= posting && chance(post_rate);
      post_event[slot] <= random_event();
    end
    // The controller holds at most five records, one in its slot and four in the row stages
    rec.req_ready <= chance(rec_ready_rate) && (landing.size() < 5);
    rec.req_done  <= (landing.size() != 0) && (landing[0].due <= cycle + 1);
  end

  // CONTROLLER WORD PORT
  always @(posedge clk) begin
    if (!rst_n) begin
      word_rsp.delete();
      last_due = 0;
    end else if (ctrl_word.req_valid && ctrl_word.req_ready) begin
      word_rsp_t   answer;
      int unsigned offset;
      int unsigned latency;
      offset = 32'(ctrl_word.req_addr);
      answer.error = 1'b0;
      answer.rdata = '0;
      if (offset >= RING_BASE) begin
        if (ctrl_word.req_write) fail("write into the event ring on the word port");
        answer.rdata = ring_half(offset, answer.error);
      end else if (offset >= SLOT_AREA && offset[2:0] == 0) begin
        if (ctrl_word.req_write) begin
          slot_mem[offset] = ctrl_word.req_wdata;
        end else begin
          answer.rdata = slot_mem.exists(offset) ? slot_mem[offset] : '0;
        end
      end else begin
        fail($sformatf("word access outside the system area at %0h", offset));
      end
      latency = latency_min + ($urandom % (latency_max - latency_min + 1));
      answer.due = (cycle + longint'(latency) > last_due) ? cycle + longint'(latency) : last_due + 1;
      last_due = answer.due;
      word_rsp.push_back(answer);
    end

    if (rst_n && word_rsp.size() != 0 && word_rsp[0].due <= cycle + 1) begin
      word_rsp_t answer;
      answer = word_rsp.pop_front();
      ctrl_word.rsp_valid <= 1'b1;
      ctrl_word.rsp_rdata <= answer.rdata;
      ctrl_word.rsp_error <= answer.error;
    end else begin
      ctrl_word.rsp_valid <= 1'b0;
      ctrl_word.rsp_rdata <= '0;
      ctrl_word.rsp_error <= 1'b0;
    end
    ctrl_word.req_ready <= chance(word_ready_rate);
    refusals += seq_word.req_valid && !seq_word.req_ready && ctrl_word.req_ready;
  end

  // SEQUENCER HOST
  always @(posedge clk) begin
    bit taken;
    taken = seq_word.req_valid && seq_word.req_ready;
    if (!rst_n) begin
      seq_expect.delete();
    end else begin
      if (taken) begin
        int unsigned offset;
        offset = 32'(seq_word.req_addr);
        if (seq_word.req_write) begin
          seq_shadow[offset] = seq_word.req_wdata;
          seq_expect.push_back('{write: 1'b1, rdata: '0});
        end else begin
          seq_expect.push_back('{write: 1'b0,
                               rdata: seq_shadow.exists(offset) ? seq_shadow[offset] : '0});
        end
      end
      if (seq_word.rsp_valid) begin
        if (seq_expect.size() == 0) begin
          fail("sequencer response with nothing outstanding");
        end else begin
          seq_expect_t expect_front;
          expect_front = seq_expect.pop_front();
          if (seq_word.rsp_error || (!expect_front.write && seq_word.rsp_rdata !== expect_front.rdata))
          begin
            fail($sformatf(
                 "sequencer read %0h, expected %0h", seq_word.rsp_rdata, expect_front.rdata));
          end
          seq_answers++;
          checks++;
        end
      end
    end

    if (!rst_n) begin
      seq_word.req_valid <= 1'b0;
    end else if ((taken || !seq_word.req_valid) && posting && chance(seq_rate)) begin
      seq_word.req_valid <= 1'b1;
      seq_word.req_write <= 1'($urandom % 2);
      seq_word.req_addr  <= SRAM_OFFSET_W'(SLOT_AREA + 8 * ($urandom % 64));
      seq_word.req_wdata <= {$urandom, $urandom};
    end else if (taken) begin
      seq_word.req_valid <= 1'b0;
    end
  end

  // RING READER
  always @(posedge clk) begin
    bit start;
    start = 1'b0;
    if (!rst_n) begin
      read_pending = 1'b0;
    end else if (ring_read.rsp_valid) begin
      bit expect_error;
      expect_error = ring_model[read_index].poisoned || (ring_flips[read_index] >= 2);
      if (!read_pending) begin
        fail("ring read response with no request");
      end else if (ring_read.rsp_error !== expect_error) begin
        fail($sformatf(
             "ring read %0d error %b, expected %b", read_index, ring_read.rsp_error, expect_error));
      end else if (!expect_error && ring_read.rsp_record !== ring_model[read_index].data) begin
        fail($sformatf(
             "ring read %0d returned %0h, expected %0h",
             read_index,
             ring_read.rsp_record,
             ring_model[read_index].data
             ));
      end
      reads_done++;
      reads_corrected += !expect_error && (ring_flips[read_index] == 1);
      reads_failed += expect_error;
      checks++;
      read_pending = 1'b0;
    end

    // Read one of the 256 newest records in the ring, which no record in flight can overwrite
    if (!read_pending && !ring_read.busy && !ring_read.rsp_valid && records_written != 0 && chance(
            read_rate
        )) begin
      int unsigned back;
      back = 1 + landing.size() + ($urandom % ((records_written < 256) ? records_written : 256));
      read_index = (model_head + RING_RECORDS - back) % RING_RECORDS;
      if (ring_written[read_index]) begin
        read_pending = 1'b1;
        start = 1'b1;
      end
    end
    ring_read.req_valid <= start;
    ring_read.req_index <= RING_IDX_W'(read_index);
  end

  // ERROR PLANTING
  // Flip one or two bits of a stored record that no read is looking at.
  task automatic plant_flips(int unsigned flips);
    int unsigned back;
    int unsigned index;
    int unsigned position;
    bit [ECC_CODE_W-1:0] word;
    back  = 1 + ($urandom % ((records_written < 256) ? records_written : 256));
    index = (model_head + RING_RECORDS - back) % RING_RECORDS;
    if (!ring_written[index] || (read_pending && index == read_index) || ring_flips[index] != 0) begin
      return;
    end
    word = ring_mem[index];
    for (int unsigned flip = 0; flip < flips; flip++) begin
      position = (flip * 61 + $urandom % 61) % ECC_CODE_W;
      word[position] = !word[position];
    end
    ring_mem[index]   = word;
    ring_flips[index] = flips;
  endtask

  // UPSETS
  task automatic upset_stage();
    event_t [SLOTS-1:0] value;
    @(negedge clk);
    if (u_event_log.u_stage.staged_valid == '0) return;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (u_event_log.u_stage.staged_valid[slot]) begin
        upset_slot = slot;
        break;
      end
    end
    value = u_event_log.u_stage.staged_event;
    value[upset_slot] = value[upset_slot] ^ (64'(1) << ($urandom % $bits(event_t)));
    upset_cycle = cycle;
    force u_event_log.u_stage.staged_event = value;
    #4;
    release u_event_log.u_stage.staged_event;
  endtask

  // The timestamp assertion is paused over the jump, which no design can make.
  task automatic jump_time(longint unsigned value);
    @(negedge clk);
    $assertoff;
    time_jump_cycle = cycle;
    time_jump_value = value;
    force u_event_log.u_time.g_copy[0].u_copy.copy_q = {value, 1'b0};
    force u_event_log.u_time.g_copy[1].u_copy.copy_q = {value, 1'b0};
    force u_event_log.u_time.g_copy[2].u_copy.copy_q = {value, 1'b0};
    #4;
    release u_event_log.u_time.g_copy[0].u_copy.copy_q;
    release u_event_log.u_time.g_copy[1].u_copy.copy_q;
    release u_event_log.u_time.g_copy[2].u_copy.copy_q;
    @(negedge clk);
    $asserton;
  endtask

  // RING_WRAPS sits above drops, the pending drops, the records in the controller and the held
  // flag in the ring register of the event log.
  localparam int unsigned WRAPS_LSB = 1 + 3 + $clog2(SLOTS + 1) + COUNTER_W;

  task automatic set_wraps(logic [COUNTER_W-1:0] value);
    @(negedge clk);
    $assertoff;
    u_event_log.u_ring.g_copy[0].u_copy.copy_q[WRAPS_LSB+:COUNTER_W] = value;
    u_event_log.u_ring.g_copy[1].u_copy.copy_q[WRAPS_LSB+:COUNTER_W] = value;
    u_event_log.u_ring.g_copy[2].u_copy.copy_q[WRAPS_LSB+:COUNTER_W] = value;
    model_wraps = value;
    repeat (2) @(negedge clk);
    $asserton;
  endtask

  // Waits until the record written to the last index is still in the controller, then resets.
  task automatic reset_on_crossing();
    do @(negedge clk); while (!(landing.size() != 0 && landing[landing.size()-1].index == RING_RECORDS - 1));
    supervisor_reset(1 + $urandom % 4);
    repeat (50) @(negedge clk);
  endtask

  task automatic supervisor_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic quiesce();
    posting   = 1'b0;
    read_rate = 0;
    repeat (2000) begin
      @(posedge clk);
      if (queue.size() == 0 && encoding.size() == 0 && staged.size() == 0 && landing.size() == 0 &&
          !read_pending && seq_expect.size() == 0 &&
          !ring_read.busy && word_rsp.size() == 0) begin
        break;
      end
    end
    repeat (4) @(posedge clk);
    if (queue.size() != 0 || read_pending || seq_expect.size() != 0) fail("traffic did not drain");
  endtask

  // TESTS
  initial begin
    int unsigned run_cycles;
    if (!$value$plusargs("test=%s", test_name)) test_name = "records";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    cycle = 0;
    errors = 0;
    checks = 0;
    copy_flipped = 1'b0;
    log_corrected_cycles = 0;
    arb_corrected_cycles = 0;
    flag_errors = 0;
    post_rate = 10;
    rec_ready_rate = 700;
    word_ready_rate = 800;
    seq_rate = 200;
    read_rate = 50;
    latency_min = 2;
    latency_max = 6;
    land_min = 2;
    land_max = 8;
    model_lost = '0;
    model_wraps_held = 1'b0;
    records_lost = 0;
    rewinds_counted = 0;
    rewinds_held = 0;
    run_cycles = 20000;
    posting = 1'b0;
    post_valid = '0;
    post_event = '0;
    rec.req_ready = 1'b0;
    rec.req_done = 1'b0;
    seq_word.req_valid = 1'b0;
    seq_word.req_write = 1'b0;
    seq_word.req_addr = '0;
    seq_word.req_wdata = '0;
    ctrl_word.req_ready = 1'b0;
    ctrl_word.rsp_valid = 1'b0;
    ctrl_word.rsp_rdata = '0;
    ctrl_word.rsp_error = 1'b0;
    ring_read.req_valid = 1'b0;
    ring_read.req_index = '0;
    model_time = 0;
    model_head = 0;
    model_wraps = '0;
    model_drops = '0;
    drop_pending = 0;
    drop_late = 0;
    last_due = 0;
    read_pending = 1'b0;
    for (int unsigned index = 0; index < RING_RECORDS; index++) begin
      ring_written[index] = 1'b0;
      ring_flips[index]   = 0;
    end

    case (test_name)
      "drops": begin
        post_rate = 100;
        rec_ready_rate = 300;
        run_cycles = 5000;
      end
      "wrap": begin
        post_rate = 30;
        rec_ready_rate = 1000;
        run_cycles = 6000;
      end
      "word_share": begin
        seq_rate = 900;
        read_rate = 300;
        latency_min = 6;
        latency_max = 14;
        word_ready_rate = 900;
      end
      default: ;
    endcase

    rst_por_n = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_por_n = 1'b1;
    rst_n = 1'b1;
    posting = 1'b1;

    case (test_name)
      "records", "drops", "wrap", "word_share": begin
        repeat (run_cycles) @(negedge clk);
      end
      "ring_errors": begin
        repeat (2000) @(negedge clk);
        repeat (300) begin
          repeat (20) @(negedge clk);
          plant_flips(1 + ($urandom % 2));
        end
      end
      "sup_reset": begin
        post_rate = 60;
        repeat (8) begin
          repeat (500 + $urandom % 1000) @(negedge clk);
          supervisor_reset(1 + $urandom % 20);
        end
        repeat (1000) @(negedge clk);
      end
      "stage_upset": begin
        post_rate = 20;
        repeat (100) begin
          repeat (50) @(negedge clk);
          upset_stage();
        end
        repeat (1000) @(negedge clk);
      end
      "wrap_hold": begin
        // Resets that take back a wrap step, first below saturation and then at it
        post_rate = 60;
        rec_ready_rate = 1000;
        land_min = 4;
        repeat (200) @(negedge clk);
        set_wraps(COUNTER_MAX - 1);
        while (rewinds_counted == 0) reset_on_crossing();
        while (model_wraps != COUNTER_MAX) @(negedge clk);
        while (!model_wraps_held) @(negedge clk);
        while (rewinds_held == 0) reset_on_crossing();
        repeat (1000) @(negedge clk);
      end
      "tmr_flag": begin
        // One copy of the queue pointers and one of the arbiter tags are flipped mid-traffic
        post_rate = 50;
        repeat (2000) @(negedge clk);
        if (log_corrected_cycles != 0 || arb_corrected_cycles != 0)
          fail("correction flag cycles before the upset");
        copy_flipped = 1'b1;
        u_event_log.u_queue.u_pointers.g_copy[1].u_copy.copy_q[0] =
            !u_event_log.u_queue.u_pointers.g_copy[1].u_copy.copy_q[0];
        u_word_arb.u_tags.g_copy[2].u_copy.copy_q[0] = !u_word_arb.u_tags.g_copy[2].u_copy.copy_q[0];
        repeat (4) @(negedge clk);
        copy_flipped = 1'b0;
        if (log_corrected_cycles == 0) fail("no event-log correction flag after the upset");
        if (arb_corrected_cycles == 0) fail("no word-arbiter correction flag after the upset");
        repeat (2000) @(negedge clk);
      end
      "time_carry": begin
        post_rate = 50;
        repeat (100) @(negedge clk);
        jump_time(64'h0000_0001_ffff_ffe0);
        repeat (200) @(negedge clk);
        jump_time(64'hffff_ffff_ffff_fff0);
        repeat (200) @(negedge clk);
      end
      default: begin
        fail($sformatf("unknown test %s", test_name));
      end
    endcase

    quiesce();

    // Every test must have exercised what it names
    if (records_written == 0) fail("no record was written");
    if (test_name == "drops" && (records_dropped == 0 || status.ring_drops == 0)) begin
      fail("no record was dropped");
    end
    if (test_name == "wrap" && model_wraps < 2) fail("the ring did not wrap twice");
    if (test_name == "sup_reset" && records_lost == 0) fail("no reset met a record in the controller");
    if (test_name == "wrap_hold" && (rewinds_counted == 0 || rewinds_held == 0 ||
        model_wraps != COUNTER_MAX)) begin
      fail("no reset took back a wrap step both below and at saturation");
    end
    if ((test_name == "records" || test_name == "word_share") && (reads_done == 0 ||
        seq_answers == 0)) begin
      fail("no ring read or no sequencer access completed");
    end
    if (test_name == "word_share" && refusals == 0) fail("the tag queue never filled");
    if (test_name == "ring_errors" && (reads_corrected == 0 || reads_failed == 0)) begin
      fail("no corrected or no failed ring read");
    end
    if (test_name == "stage_upset" && (records_poisoned == 0 || reads_failed == 0)) begin
      fail("no poisoned record was written and read back");
    end

    errors += flag_errors;
    $display("TEST %s seed=%0d %s records=%0d dropped=%0d poisoned=%0d wraps=%0d reads=%0d",
             test_name, seed, (errors == 0) ? "PASS" : "FAIL", records_written, records_dropped,
             records_poisoned, model_wraps, reads_done);
    $display(
        "  corrected_reads=%0d failed_reads=%0d sequencer_answers=%0d refusals=%0d checks=%0d errors=%0d",
        reads_corrected, reads_failed, seq_answers, refusals, checks, errors);
    $finish;
  end

  initial begin
    #(longint'(TIMEOUT_CYCLES) * 10);
    $display("TEST %s seed=%0d FAIL watchdog expired", test_name, seed);
    $finish;
  end

endmodule
