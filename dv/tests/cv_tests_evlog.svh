  // EVENT LOG, ERROR INJECTION AND RING READS
  // The testbench tells the reference model what it did or saw at the ports: the injections it
  // armed, the lane handshakes it watched, the sequences it saw at the lane ports and the ring
  // reads it made, each with the cycles in which its event can have been posted. The model
  // predicts the ring from them, and every record read back is checked against it. The list
  // below mirrors the model's predictions so that tests can name them.
  localparam int unsigned EV_RING_BASE = SRAM_BYTES - EVENT_RING_BYTES;
  localparam int unsigned EV_ADDRS = 6;
  localparam logic [AXI_ADDR_W-1:0] EV_STORE_AREA = SRAM_BASE + 48'h3000;
  localparam int unsigned EV_STORE_ROWS = 64;
  localparam int unsigned EV_RING_POLLS = 2000;

  typedef struct {
    event_e kind;
    int lane;  // -1 for any
    int unsigned addr_count;  // 0 for any
    logic [AXI_ADDR_W-1:0] addr[EV_ADDRS];
    logic [ECC_SYND_W-1:0] syndrome;
    logic [ECC_SYND_W-1:0] syndrome_mask;
    int unsigned lo;  // testbench cycles
    int unsigned hi;
    logic optional;
    logic matched;
    string label;
  } ev_expect_t;

  chandle ev_model;

  typedef struct packed {
    logic [ECC_SYND_W-1:0] syndrome;
    logic [AXI_ADDR_W-1:0] addr;
    logic [LANE_W-1:0] lane;
    logic [4:0] code;
    logic [TIMESTAMP_W-1:0] stamp;
  } ev_record_t;

  ev_expect_t ev_expected[$];
  ev_record_t ev_ring[$];  // records of the last ring check, in ring order
  logic ev_on;
  logic ev_show_ring;
  int unsigned ev_time_zero;
  logic ev_rst_last;
  int unsigned ev_injections;
  int unsigned ev_opened_seen;
  int unsigned ev_commits_seen;
  int unsigned ev_rollbacks_seen;
  int unsigned ev_open_cycle;
  int ev_resync_lane;
  logic ev_commit_optional;
  logic ev_output_on;  // predict OUTPUT_COMMIT from the device writes at the egress port
  logic ev_output_committed;

  initial begin
    ev_model = cv_ref_pkg::cv_ref_dpi_evlog_new();
    ev_on = 1'b0;
    ev_show_ring = $test$plusargs("evlog_show");
    ev_time_zero = 0;
    ev_rst_last = 1'b0;
    ev_injections = 0;
    ev_opened_seen = 0;
    ev_commits_seen = 0;
    ev_rollbacks_seen = 0;
    ev_open_cycle = 0;
    ev_resync_lane = -1;
    ev_commit_optional = 1'b0;
    ev_output_on = 1'b0;
    ev_output_committed = 1'b0;
  end

  // TIMESTAMP ORIGIN
  // TIME is 0 in the first cycle after the power-on reset, found from lane 0's reset.
  always @(posedge clk) begin
    if (rst_ni && !ev_rst_last) ev_time_zero <= cycle;
    if (!reset_exit_open && reset_exit_por) ev_time_zero <= por_exit;
    ev_rst_last <= rst_ni;
  end

  function automatic logic [TIMESTAMP_W-1:0] ev_time_lo(input int unsigned at);
    return (at > ev_time_zero) ? TIMESTAMP_W'(at - ev_time_zero) : '0;
  endfunction

  // RECORD PORT
  // The power-on fill ends, and the record port opens, after the last STATUS read that shows
  // SRAM_READY low and no later than the first that shows it high.
  int unsigned ev_fill_lo;
  int unsigned ev_fill_hi;

  initial begin
    ev_fill_lo = 0;
    ev_fill_hi = 0;
  end

  always @(posedge clk) begin
    if (!rst_ni) begin
      ev_fill_lo <= cycle;
      ev_fill_hi <= 0;
    end else if (psel_i && penable_i && pready_o && !pwrite_i && paddr_i == REG_STATUS) begin
      if (!prdata_o[STATUS_SRAM_READY_BIT]) ev_fill_lo <= cycle;
      else if (ev_fill_hi == 0) ev_fill_hi <= cycle;
    end
  end

  function automatic void ev_model_sync();
    cv_ref_pkg::cv_ref_dpi_evlog_origin(ev_model, longint'(ev_time_zero));
    cv_ref_pkg::cv_ref_dpi_evlog_port_open(ev_model, longint'(ev_fill_lo),
                                           ev_fill_hi == 0 ? 64'h7fff_ffff_ffff_ffff :
                                                             longint'(ev_fill_hi));
  endfunction

  // Predictions and their mirror are cleared together, before the power-on reset of a test
  function automatic void ev_clear();
    ev_expected.delete();
    cv_ref_pkg::cv_ref_dpi_evlog_power_on(ev_model, 0);
  endfunction

  function automatic logic [TIMESTAMP_W-1:0] ev_time_hi(input int unsigned at);
    return TIMESTAMP_W'(at - ev_time_zero + 1);
  endfunction

  // PREDICTIONS
  // Slot of each source in rank order; lane events take the slot of their lane
  function automatic int unsigned ev_slot(input event_e kind, input int lane);
    int unsigned own;
    own = lane < 0 ? 0 : lane;
    case (kind)
      EVT_ODD_LANE, EVT_NO_MAJORITY, EVT_DMR_MISMATCH: return cv_ref_pkg::EVENT_SLOT_VOTER;
      EVT_SRAM_CE, EVT_SRAM_UE: return cv_ref_pkg::EVENT_SLOT_SRAM;
      EVT_PATROL_CE, EVT_PATROL_UE, EVT_MBU: return cv_ref_pkg::EVENT_SLOT_SRAM + 1;
      EVT_STRAY_RSP, EVT_RSP_DROPPED: return cv_ref_pkg::EVENT_SLOT_EGRESS;
      EVT_LANE_RSP_LOW: return cv_ref_pkg::EVENT_SLOT_REPLICATOR + own;
      EVT_RESYNC, EVT_LANE_RESET, EVT_STATE_ODD: return cv_ref_pkg::EVENT_SLOT_SEQUENCER + own;
      EVT_CHECKPOINT, EVT_ROLLBACK, EVT_FULL_RESET: return cv_ref_pkg::EVENT_SLOT_SEQUENCER;
      EVT_LOG_OVERFLOW, EVT_OUTPUT_COMMIT, EVT_REPLAY_ERROR: return cv_ref_pkg::EVENT_SLOT_UNDO;
      EVT_HELD_B_ERROR: return cv_ref_pkg::EVENT_SLOT_HOLD;
      EVT_STRIKE, EVT_LANE_RETIRED: return cv_ref_pkg::EVENT_SLOT_WATCHDOG + own;
      EVT_WDT_TIMEOUT: return cv_ref_pkg::EVENT_SLOT_WATCHDOG;
      EVT_TMR_CORRECTED: return cv_ref_pkg::EVENT_SLOT_REGFILE;
      default: return cv_ref_pkg::EVENT_SLOT_REGFILE + 1;
    endcase
  endfunction

  // An entry for an event that the model was told about through one of its actions
  function automatic void ev_mirror(input event_e kind, input int lane, input int unsigned lo,
                                    input int unsigned hi, input string label);
    ev_expect_t entry;
    entry.kind = kind;
    entry.lane = lane;
    entry.addr_count = 0;
    for (int i = 0; i < EV_ADDRS; i++) entry.addr[i] = '0;
    entry.syndrome = '0;
    entry.syndrome_mask = '0;
    entry.lo = lo;
    entry.hi = hi;
    entry.optional = 1'b0;
    entry.matched = 1'b0;
    entry.label = label;
    ev_expected.push_back(entry);
  endfunction

  function automatic void ev_expect(input event_e kind, input int lane, input int unsigned lo,
                                    input int unsigned hi, input string label);
    void'(cv_ref_pkg::cv_ref_dpi_evlog_post(ev_model, longint'(lo), longint'(hi),
                                            ev_slot(kind, lane), int'(kind), lane, label));
    ev_mirror(kind, lane, lo, hi, label);
  endfunction

  function automatic void ev_last_addr(input logic [AXI_ADDR_W-1:0] addr);
    int unsigned last;
    last = ev_expected.size() - 1;
    cv_ref_pkg::cv_ref_dpi_evlog_addr(ev_model, int'(last), longint'(addr));
    if (ev_expected[last].addr_count < EV_ADDRS) begin
      ev_expected[last].addr[ev_expected[last].addr_count] = addr;
      ev_expected[last].addr_count++;
    end
  endfunction

  function automatic void ev_last_syndrome(input logic [ECC_SYND_W-1:0] value,
                                           input logic [ECC_SYND_W-1:0] mask);
    cv_ref_pkg::cv_ref_dpi_evlog_syndrome_is(ev_model, ev_expected.size() - 1, int'(value),
                                             int'(mask));
    ev_expected[ev_expected.size()-1].syndrome = value;
    ev_expected[ev_expected.size()-1].syndrome_mask = mask;
  endfunction

  function automatic void ev_last_optional();
    cv_ref_pkg::cv_ref_dpi_evlog_optional(ev_model, ev_expected.size() - 1);
    ev_expected[ev_expected.size()-1].optional = 1'b1;
  endfunction

  // Sequences seen at the lane ports. A commit posts CHECKPOINT, or RESYNC for the lane whose
  // odd vote asked for it, and a rollback posts ROLLBACK at its restart.
  always @(negedge clk) begin
    if (seq_opened != ev_opened_seen) begin
      ev_opened_seen = seq_opened;
      ev_open_cycle = cycle;
    end
    if (seq_commits != ev_commits_seen) begin
      ev_commits_seen = seq_commits;
      if (ev_on) begin
        if (ev_resync_lane >= 0)
          ev_expect(EVT_RESYNC, ev_resync_lane, ev_open_cycle, cycle + 4, "resync");
        else ev_expect(EVT_CHECKPOINT, 0, ev_open_cycle, cycle + 4, "checkpoint");
        if (ev_commit_optional) ev_last_optional();
        for (int lane = 0; lane < LANES; lane++)
          if (seq_last_reset[lane])
            ev_expect(EVT_LANE_RESET, lane, ev_open_cycle, cycle + 4, "lane reset in a sequence");
      end
      ev_resync_lane = -1;
      ev_commit_optional = 1'b0;
      ev_output_committed = 1'b0;
    end
    if (seq_rollbacks != ev_rollbacks_seen) begin
      ev_rollbacks_seen = seq_rollbacks;
      if (ev_on) ev_expect(EVT_ROLLBACK, 0, ev_open_cycle, cycle + 4, "rollback");
      ev_output_committed = 1'b0;
    end

    // The first device write released in an epoch posts OUTPUT_COMMIT when it is voted, a few
    // cycles before the egress port first presents its AW.
    if (ev_on && ev_output_on && rst_ni && m_awvalid_o && !m_awid_o[EGRESS_ID_W-1] &&
        !ev_output_committed &&
        m_awaddr_o >= DEV_BASE && m_awaddr_o < DEV_BASE + AXI_ADDR_W'(DEV_BYTES)) begin
      ev_expect(EVT_OUTPUT_COMMIT, -1, cycle - 12, cycle + 4, "first device write of an epoch");
      ev_last_addr('0);
      ev_output_committed = 1'b1;
    end
  end

  // LANE BEATS
  // Handshakes of one lane on one channel are kept while a beat injection is armed. The address
  // of a W beat is the start address of its burst, taken from the lane's own AW handshakes.
  logic ev_watch_on;
  int ev_watch_lane;
  channel_e ev_watch_channel;
  int unsigned ev_watch_cycle[$];
  logic [AXI_ADDR_W-1:0] ev_watch_addr[$];
  logic [AXI_ADDR_W-1:0] ev_burst_addr[LANES][$];

  initial ev_watch_on = 1'b0;

  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [AXI_ADDR_W-1:0] w_addr;
      if (!rst_ni || lane_reset_o[lane]) begin
        ev_burst_addr[lane].delete();
        continue;
      end
      w_addr = (ev_burst_addr[lane].size() != 0) ? ev_burst_addr[lane][0] : '1;
      if (ev_watch_on && lane == ev_watch_lane) begin
        if (ev_watch_channel == CHAN_AW && lane_awvalid_i[lane] && lane_awready_o[lane]) begin
          ev_watch_cycle.push_back(cycle);
          ev_watch_addr.push_back(lane_awaddr_i[lane]);
        end
        if (ev_watch_channel == CHAN_AR && lane_arvalid_i[lane] && lane_arready_o[lane]) begin
          ev_watch_cycle.push_back(cycle);
          ev_watch_addr.push_back(lane_araddr_i[lane]);
        end
        if (ev_watch_channel == CHAN_W && lane_wvalid_i[lane] && lane_wready_o[lane]) begin
          ev_watch_cycle.push_back(cycle);
          ev_watch_addr.push_back(w_addr);
        end
      end
      if (lane_awvalid_i[lane] && lane_awready_o[lane])
        ev_burst_addr[lane].push_back(lane_awaddr_i[lane]);
      if (lane_wvalid_i[lane] && lane_wready_o[lane] && lane_wlast_i[lane] &&
          ev_burst_addr[lane].size() != 0)
        void'(ev_burst_addr[lane].pop_front());
    end
  end

  // SYNDROMES
  // Codeword bit b is data bit b below 128 and check bit c(b - 128) above, as the model numbers
  // them.
  function automatic logic [ECC_SYND_W-1:0] ev_syndrome1(input int unsigned code_bit);
    return ECC_SYND_W'(cv_ref_pkg::cv_ref_dpi_evlog_syndrome(1, code_bit, 0));
  endfunction

  function automatic logic [ECC_SYND_W-1:0] ev_syndrome2(input int unsigned bit0,
                                                         input int unsigned bit1);
    return ECC_SYND_W'(cv_ref_pkg::cv_ref_dpi_evlog_syndrome(2, bit0, bit1));
  endfunction

  // APB HELPERS
  function automatic logic [APB_DATA_W-1:0] ev_ctrl(input inject_kind_e kind, input int lane,
                                                    input int unsigned channel,
                                                    input int unsigned word);
    return APB_DATA_W'(kind) | (APB_DATA_W'(lane) << 4) | (APB_DATA_W'(channel) << 8) |
        (APB_DATA_W'(word) << 12);
  endfunction

  task automatic ev_read_time(output logic [TIMESTAMP_W-1:0] value, output int unsigned at);
    logic [APB_DATA_W-1:0] low;
    logic [APB_DATA_W-1:0] high;
    reg_read(REG_TIME_LO, low);
    at = cycle;
    reg_read(REG_TIME_HI, high);
    value = {high, low};
  endtask

  task automatic ev_check_time(input string what);
    logic [TIMESTAMP_W-1:0] value;
    int unsigned at;
    ev_read_time(value, at);
    expect_true($sformatf("%s: TIME %0d within %0d..%0d", what, value, ev_time_lo(at - 2),
                          ev_time_hi(at)),
                value >= ev_time_lo(at - 2) && value <= ev_time_hi(at));
  endtask

  task automatic ev_ring_read(input int unsigned index, output ev_record_t record,
                              output logic uncorrectable);
    logic [APB_DATA_W-1:0] status;
    logic [RECORD_W-1:0] data;
    int unsigned polls;
    reg_write(REG_RING_READ, APB_DATA_W'(index));
    polls = 0;
    do begin
      reg_read(REG_RING_READ_STATUS, status);
      polls++;
    end while (status[0] && polls < EV_RING_POLLS);
    expect_true($sformatf("ring read of record %0d finished", index), !status[0]);
    expect_true($sformatf("ring read of record %0d returned data or the error flag", index),
                status[1] || status[2]);
    uncorrectable = status[1];
    for (int word = 0; word < 4; word++) begin
      logic [APB_DATA_W-1:0] value;
      reg_read(REG_RING_DATA0 + APB_ADDR_W'(4 * word), value);
      data[32*word+:32] = value;
    end
    record = data;
  endtask

  function automatic string ev_show(input ev_record_t record);
    return $sformatf("code=%0d lane=%0d addr=%h syndrome=%h time=%0d", record.code, record.lane,
                     record.addr, record.syndrome, record.stamp);
  endfunction

  // The model checks the record against its prediction for the ring, and the mirror entry it
  // matched is marked.
  function automatic string ev_model_check(input int unsigned index, input ev_record_t record);
    string problem;
    int hit;
    problem = cv_ref_pkg::cv_ref_dpi_evlog_check_record(ev_model, index, record[63:0],
                                                        record[127:64]);
    hit = cv_ref_pkg::cv_ref_dpi_evlog_last_match(ev_model);
    if (hit >= 0 && hit < ev_expected.size()) ev_expected[hit].matched = 1'b1;
    if (ev_show_ring)
      $display("EVLOG record %0d %s: %s", index, cv_ref_pkg::cv_ref_dpi_evlog_last_label(ev_model),
               ev_show(record));
    return problem;
  endfunction

  function automatic void ev_model_start();
    ev_model_sync();
    cv_ref_pkg::cv_ref_dpi_evlog_check_start(ev_model);
    foreach (ev_expected[i]) ev_expected[i].matched = 1'b0;
  endfunction

  // Reads count records from first on in ring order and matches each. Records in skip are not
  // matched because their codeword was made uncorrectable on purpose.
  task automatic ev_check_ring(input int unsigned first, input int unsigned count,
                               input logic strict, input int skip);
    ev_record_t record;
    logic uncorrectable;
    logic [TIMESTAMP_W-1:0] last_stamp;
    int unsigned unmatched;
    int unsigned equal_stamps;
    unmatched = 0;
    equal_stamps = 0;
    last_stamp = '0;
    ev_ring.delete();
    ev_model_start();
    for (int unsigned k = 0; k < count; k++) begin
      int unsigned index;
      string problem;
      index = (first + k) % RING_RECORDS;
      ev_ring_read(index, record, uncorrectable);
      if (int'(index) == skip) begin
        expect_true($sformatf("record %0d read back uncorrectable", index), uncorrectable);
        continue;
      end
      expect_true($sformatf("record %0d correctable", index), !uncorrectable);
      ev_ring.push_back(record);
      if (k != 0) begin
        expect_true($sformatf("record %0d timestamp %0d not below the one before (%0d)", index,
                              record.stamp, last_stamp), record.stamp >= last_stamp);
        if (record.stamp == last_stamp) equal_stamps++;
      end
      last_stamp = record.stamp;
      problem = ev_model_check(index, record);
      if (problem != "") begin
        unmatched++;
        $display("EVLOG %s", problem);
      end
    end
    expect_equal("ring records unlike the model's prediction", 64'(unmatched), 0);
    if (strict) expect_equal("ring neighbours with equal timestamps", 64'(equal_stamps), 0);
  endtask

  // Every record that the model has in the ring was found there.
  function automatic void ev_expect_all_matched();
    string problem;
    problem = cv_ref_pkg::cv_ref_dpi_evlog_check_end(ev_model);
    if (problem != "") $display("EVLOG %s", problem);
    expect_true("every record the model predicts found in the ring", problem == "");
  endfunction

  // An empty record is a zero codeword left by the power-on fill.
  task automatic ev_expect_empty(input int unsigned index);
    ev_record_t record;
    logic uncorrectable;
    ev_ring_read(index, record, uncorrectable);
    expect_true($sformatf("record %0d correctable", index), !uncorrectable);
    expect_equal($sformatf("record %0d empty", index), 64'(record.code), 64'(EVT_NONE));
    expect_equal($sformatf("record %0d timestamp of an empty record", index), record.stamp, 0);
  endtask

  // Looks for a record of one code and address among the last depth records of the ring.
  task automatic ev_find_recent(input event_e code, input logic [AXI_ADDR_W-1:0] addr,
                                input int unsigned depth, output logic found);
    int unsigned head;
    ev_record_t record;
    logic uncorrectable;
    ev_read_head(head);
    found = 1'b0;
    for (int unsigned back = 1; back <= depth && !found; back++) begin
      ev_ring_read((head + RING_RECORDS - back) % RING_RECORDS, record, uncorrectable);
      if (!uncorrectable && record.code == code && record.addr == addr) found = 1'b1;
    end
  endtask

  task automatic ev_read_head(output int unsigned head);
    logic [APB_DATA_W-1:0] value;
    reg_read(REG_RING_HEAD, value);
    head = value;
  endtask

  // RING_HEAD with RING_WRAPS counts the records handed to the ring, and RING_DROPS the
  // dropped ones, each within the bounds the model gives for the read cycles.
  task automatic ev_ring_state(output int unsigned head, output int unsigned wraps,
                               output int unsigned drops);
    logic [APB_DATA_W-1:0] value;
    int unsigned from;
    int unsigned records_min;
    int unsigned records_max;
    int unsigned drops_min;
    int unsigned drops_max;
    int unsigned uncertain;
    int unsigned unused_min;
    int unsigned unused_max;
    from = cycle;
    reg_read(REG_RING_HEAD, value);
    head = value;
    reg_read(REG_RING_WRAPS, value);
    wraps = value;
    reg_read(REG_RING_DROPS, value);
    drops = value;
    ev_model_sync();
    cv_ref_pkg::cv_ref_dpi_evlog_counts(ev_model, longint'(from), records_min, unused_max,
                                        drops_min, unused_max, uncertain);
    cv_ref_pkg::cv_ref_dpi_evlog_counts(ev_model, longint'(cycle), unused_min, records_max,
                                        unused_min, drops_max, uncertain);
    if (uncertain != 0)
      $display("INFO %0d event(s) whose fate the model leaves open", uncertain);
    expect_true($sformatf("records handed to the ring (%0d) within the model's %0d..%0d",
                          head + wraps * RING_RECORDS, records_min, records_max),
                head + wraps * RING_RECORDS >= records_min &&
                head + wraps * RING_RECORDS <= records_max);
    expect_true($sformatf("RING_DROPS %0d within the model's %0d..%0d", drops, drops_min,
                          drops_max), drops >= drops_min && drops <= drops_max);
    cv_ref_pkg::cv_ref_dpi_evlog_drops_seen(ev_model, drops);
  endtask

  // Every episode is kept at rung 1 (a resync), since the recovery window is one cycle long
  function automatic void ev_expect_strike(input int lane, input int unsigned cause,
                                           input int unsigned lo, input int unsigned hi,
                                           input string label);
    ev_expect(EVT_STRIKE, lane, lo, hi, label);
    ev_last_addr(AXI_ADDR_W'(1));
    ev_last_syndrome(ECC_SYND_W'(cause), ECC_SYND_W'(15));
  endfunction

  // INJECTIONS
  task automatic ev_unlock();
    reg_write(REG_INJECT_KEY, INJECT_KEY);
    reg_expect("INJECT_KEY unlocked", REG_INJECT_KEY, 1);
  endtask

  // Polls INJECT_CTRL until the armed bit falls, and returns the cycle in which it was seen low.
  task automatic ev_wait_fired(input int unsigned limit, output int unsigned fired_by);
    logic [APB_DATA_W-1:0] value;
    int unsigned start;
    start = cycle;
    do begin
      reg_read(REG_INJECT_CTRL, value);
    end while (value[31] && cycle < start + limit);
    fired_by = cycle;
    expect_true($sformatf("injection fired within %0d cycles", limit), !value[31]);
    reg_expect("INJECT_KEY locked again by the firing", REG_INJECT_KEY, 0);
  endtask

  task automatic ev_expect_injection(input inject_kind_e kind, input int lane,
                                     input logic [AXI_ADDR_W-1:0] addr, input int unsigned lo,
                                     input int unsigned hi);
    ev_injections++;
    cv_ref_pkg::cv_ref_dpi_evlog_injection(ev_model, longint'(lo), longint'(hi), int'(kind), lane,
                                           longint'(addr));
    ev_mirror(EVT_INJECTION, lane, lo + 1, hi + 1, $sformatf("injection kind %0d", kind));
  endtask

  // Configuration registers that the TMR kind reaches, with their widths
  function automatic void ev_tmr_target(input int unsigned pick,
                                        output logic [APB_ADDR_W-1:0] offset,
                                        output int unsigned width);
    case (pick % 10)
      0: begin offset = REG_CTRL; width = 3; end
      1: begin offset = REG_LANE_OFFSET; width = 6; end
      2: begin offset = REG_SRAM_BASE; width = 28; end
      3: begin offset = REG_SCRUB_INTERVAL; width = 16; end
      4: begin offset = REG_IRQ_ENABLE; width = IRQ_BITS; end
      5: begin offset = REG_CKPT_INTERVAL; width = 32; end
      6: begin offset = REG_LOG_HIGH_WATER; width = 9; end
      7: begin offset = REG_WDT_TIMEOUT; width = 32; end
      8: begin offset = REG_RECOVERY_WINDOW; width = 32; end
      default: begin offset = REG_LANE_RESET_LEN; width = 8; end
    endcase
  endfunction

  // One copy of a configuration register is flipped, outvoted and reloaded: the register keeps
  // its value, one cycle is counted and two records are posted.
  task automatic ev_inject_tmr(input logic [APB_ADDR_W-1:0] offset, input int unsigned copy,
                               input int unsigned bit_index, input logic check);
    logic [APB_DATA_W-1:0] original_value;
    int unsigned armed_at;
    if (check) reg_read(offset, original_value);
    ev_unlock();
    reg_write(REG_INJECT_ADDR, APB_DATA_W'(offset) | (APB_DATA_W'(copy) << 16) |
                               (APB_DATA_W'(bit_index) << 24));
    armed_at = cycle;
    reg_write(REG_INJECT_CTRL, ev_ctrl(INJECT_TMR, 0, 0, 0));
    ev_injections++;
    cv_ref_pkg::cv_ref_dpi_evlog_tmr_injection(ev_model, longint'(apb_done_cycle), int'(offset),
                                               copy);
    ev_mirror(EVT_INJECTION, int'(copy), apb_done_cycle + 2, apb_done_cycle + 2, "TMR injection");
    ev_mirror(EVT_TMR_CORRECTED, 0, apb_done_cycle + 4, apb_done_cycle + 16,
              "corrected copy after an injection");
    if (check) begin
      int unsigned fired_by;
      ev_wait_fired(64, fired_by);
      expect_true("TMR injection fired right after the arming write", fired_by <= armed_at + 16);
      reg_expect($sformatf("register %03h unchanged by a copy flip", offset), offset, original_value);
    end
  endtask

  task automatic ev_inject_heartbeat(input int lane, input int unsigned hold);
    int unsigned armed_at;
    int unsigned fired_by;
    ev_unlock();
    reg_write(REG_INJECT_BITS, APB_DATA_W'(hold));
    armed_at = cycle;
    reg_write(REG_INJECT_CTRL, ev_ctrl(INJECT_HEARTBEAT, lane, 0, 0));
    ev_wait_fired(64, fired_by);
    ev_expect_injection(INJECT_HEARTBEAT, lane, '0, armed_at, fired_by);
  endtask

  // The next handshake of the lane on the channel is flipped inside the subsystem, so the odd
  // lane is outvoted and resynced. The model is told that the lane's votes are its own.
  task automatic ev_inject_beat(input int lane, input channel_e channel, input int unsigned word,
                                input logic [APB_DATA_W-1:0] mask);
    int unsigned armed_at;
    int unsigned fired_by;
    int unsigned armed_by;
    int unsigned commits;
    int unsigned first;
    ev_unlock();
    reg_write(REG_INJECT_MASK, mask);
    ev_watch_cycle.delete();
    ev_watch_addr.delete();
    ev_watch_lane = lane;
    ev_watch_channel = channel;
    ev_watch_on = 1'b1;
    u_scoreboard.lane_upset(lane);
    armed_at = cycle;
    commits = seq_commits;
    reg_write(REG_INJECT_CTRL, ev_ctrl(INJECT_BEAT, lane, int'(channel), word));
    armed_by = cycle;
    ev_resync_lane = lane;
    ev_wait_fired(20_000, fired_by);
    ev_watch_on = 1'b0;
    ev_expect_injection(INJECT_BEAT, lane, '0, armed_at, fired_by);

    // The firing handshake is the first one after the arming write has completed, or one
    // during that write
    first = 0;
    while (first < ev_watch_cycle.size() && ev_watch_cycle[first] < armed_at) first++;
    expect_true($sformatf("lane %0d %s handshake after the arming write", lane, channel.name()),
                first < ev_watch_cycle.size());
    if (first < ev_watch_cycle.size()) begin
      int unsigned last;
      last = first;
      while (last + 1 < ev_watch_cycle.size() && ev_watch_cycle[last] <= armed_by + 1 &&
             last + 1 < first + EV_ADDRS)
        last++;
      ev_expect(EVT_ODD_LANE, lane, ev_watch_cycle[first], ev_watch_cycle[last] + 24,
                $sformatf("odd %s beat of lane %0d", channel.name(), lane));
      for (int unsigned i = first; i <= last; i++) ev_last_addr(ev_watch_addr[i]);
      cv_ref_pkg::cv_ref_dpi_evlog_strike(ev_model, longint'(ev_watch_cycle[first]),
                                          longint'(ev_watch_cycle[last] + 28), lane, 1, 1, 1);
      ev_mirror(EVT_STRIKE, lane, ev_watch_cycle[first] + 2, ev_watch_cycle[last] + 30,
                "strike for the odd vote, opening rung 1");
    end
    while (seq_commits == commits && cycle < fired_by + 40_000) @(negedge clk);
    expect_true($sformatf("resync of lane %0d after its odd beat", lane), seq_commits != commits);
  endtask

  // The next record write to the row of ring record index flips one or two bits of its
  // codeword. The record is then read back through RING_READ.
  task automatic ev_inject_sram(input int unsigned index, input int lane,
                                input int unsigned bit0, input int unsigned bit1,
                                input logic two, output int unsigned armed_at);
    int unsigned offset;
    int unsigned codeword;
    offset = EV_RING_BASE + index * RECORD_BYTES;
    codeword = index % ROW_WORDS;
    ev_unlock();
    reg_write(REG_INJECT_ADDR, APB_DATA_W'(offset));
    reg_write(REG_INJECT_BITS, APB_DATA_W'(bit0 * ROW_WORDS + codeword) |
                               (APB_DATA_W'(bit1 * ROW_WORDS + codeword) << 16) |
                               (APB_DATA_W'(two) << 31));
    armed_at = cycle;
    reg_write(REG_INJECT_CTRL, ev_ctrl(INJECT_SRAM, lane, 0, 0));
  endtask

  // Heartbeat injections post one record each, so they move RING_HEAD to a wanted row position.
  task automatic ev_pad_head(input int unsigned position, output int unsigned head);
    ev_read_head(head);
    while (head % ROW_WORDS != position) begin
      ev_inject_heartbeat(0, 4);
      repeat (16) @(negedge clk);
      ev_read_head(head);
    end
  endtask

  // SELF-TEST SCRIPT
  // Single-beat SRAM stores and loads, spaced so that every lane handshake stands alone. One
  // store can go to a device instead.
  task automatic ev_load_script(input int unsigned iterations, input int unsigned gap,
                                input int device_at = -1);
    int unsigned op;
    op = 0;
    script_op(op++, OP_DELAY, 0, 0, 0, 0, 16'd200);
    for (int unsigned i = 0; i < iterations; i++) begin
      logic [AXI_ADDR_W-1:0] addr;
      addr = EV_STORE_AREA + AXI_ADDR_W'((i % EV_STORE_ROWS) * ROW_BYTES + (i / EV_STORE_ROWS % 4) * 16);
      if (int'(i) == device_at) script_op(op++, OP_DEV_STORE, 4'd4, DEV_BASE + 48'h200, 0, 3'd3, 0);
      else script_op(op++, OP_NC_STORE, 4'(i % 16), addr, 8'd0, 3'd4, 0);
      script_op(op++, OP_DELAY, 0, 0, 0, 0, 16'(gap));
      script_op(op++, OP_NC_LOAD, 4'((i + 7) % 16), addr, 8'd0, 3'd4, 0);
      script_op(op++, OP_DELAY, 0, 0, 0, 0, 16'(gap));
    end
  endtask

  task automatic ev_start(input int unsigned iterations, input int unsigned gap,
                          input int device_at = -1);
    profile = PROFILE_SCRIPT;
    ev_load_script(iterations, gap, device_at);
    ev_clear();
    ev_on = 1'b1;
    start_system(3'b111);
    ev_configure();
  endtask

  task automatic ev_configure();
    // Patrol reads are slowed down so that they do not meet the rows the tests upset. The
    // heartbeat timeout is off, because idle lanes would time out, and the one-cycle recovery
    // window keeps every watchdog episode at rung 1.
    reg_write(REG_SCRUB_INTERVAL, 32'hffff);
    reg_write(REG_WDT_TIMEOUT, 32'd0);
    reg_write(REG_RECOVERY_WINDOW, 32'd1);
    reg_expect("RING_BASE", REG_RING_BASE, EV_RING_BASE);
    reg_expect("INJECT_KEY locked after reset", REG_INJECT_KEY, 0);
  endtask

  task automatic ev_expect_counter(input string name, input logic [APB_ADDR_W-1:0] addr,
                                   input int unsigned expected);
    reg_expect(name, addr, APB_DATA_W'(expected));
  endtask

  // CLEARS IN THE CYCLE OF AN EVENT
  // A TMR injection fires in the cycle after its arming write and posts INJECTION in the cycle
  // after that, where a write issued right behind the arming write lands. The flipped copy sets
  // IRQ_STATUS bit 8 one cycle later, where a write issued as a separate transfer lands.
  task automatic ev_inject_tmr_then_write(input logic [APB_ADDR_W-1:0] offset,
                                          input int unsigned copy, input int unsigned bit_index,
                                          input logic adjacent,
                                          input logic [APB_ADDR_W-1:0] next_addr,
                                          input logic [APB_DATA_W-1:0] next_data);
    int unsigned armed_done;
    logic arm_error;
    logic error;
    ev_unlock();
    reg_write(REG_INJECT_ADDR, APB_DATA_W'(offset) | (APB_DATA_W'(copy) << 16) |
                               (APB_DATA_W'(bit_index) << 24));
    if (adjacent) begin
      u_apb.write_pair(REG_INJECT_CTRL, ev_ctrl(INJECT_TMR, 0, 0, 0), next_addr, next_data,
                       arm_error, error);
      armed_done = apb_done_cycle - 2;
    end else begin
      u_apb.write(REG_INJECT_CTRL, ev_ctrl(INJECT_TMR, 0, 0, 0), arm_error);
      armed_done = apb_done_cycle;
      u_apb.write(next_addr, next_data, error);
      expect_equal("write three cycles after the arming write", 64'(apb_done_cycle),
                   64'(armed_done + 3));
    end
    expect_equal("PSLVERR on the arming write", 64'(arm_error), 0);
    expect_equal($sformatf("PSLVERR on write of %03h", next_addr), 64'(error), 0);
    ev_injections++;
    cv_ref_pkg::cv_ref_dpi_evlog_tmr_injection(ev_model, longint'(armed_done), int'(offset), copy);
    ev_mirror(EVT_INJECTION, int'(copy), armed_done + 2, armed_done + 2, "TMR injection");
    ev_mirror(EVT_TMR_CORRECTED, 0, armed_done + 4, armed_done + 16,
              "corrected copy after an injection");
    repeat (32) @(negedge clk);
  endtask

  task automatic test_evlog_clear_race();
    int unsigned head;
    int unsigned wraps;
    int unsigned drops;
    logic [APB_DATA_W-1:0] value;
    void'($urandom(seed));
    ev_start(40, 110);

    ev_inject_tmr(REG_LOG_HIGH_WATER, 0, 3, 1'b1);
    reg_read(REG_IRQ_STATUS, value);
    expect_true("IRQ_STATUS bit 8 after the first copy flip", value[IRQ_TMR]);
    ev_inject_tmr_then_write(REG_LOG_HIGH_WATER, 1, 4, 1'b0, REG_IRQ_STATUS,
                             APB_DATA_W'(1) << IRQ_TMR);
    reg_read(REG_IRQ_STATUS, value);
    expect_true("IRQ_STATUS bit 8 set again by the correction of the clearing cycle",
                value[IRQ_TMR]);

    ev_inject_tmr_then_write(REG_SCRUB_INTERVAL, 2, 5, 1'b1, REG_CNT_INJECTION, '0);
    ev_expect_counter("CNT_INJECTION cleared in the cycle of an INJECTION event",
                      REG_CNT_INJECTION, 1);
    ev_expect_counter("CNT_TMR_CORRECTED", REG_CNT_TMR_CORRECTED, 3);

    wait_done(3'b111, 200);
    ev_ring_state(head, wraps, drops);
    expect_equal("RING_WRAPS", 64'(wraps), 0);
    expect_equal("RING_DROPS", 64'(drops), 0);
    ev_check_ring(0, head, 1'b0, -1);
    ev_expect_all_matched();
  endtask

  // FLIGHT-SOFTWARE SELF-TEST
  task automatic test_evlog_selftest();
    logic [APB_ADDR_W-1:0] tmr_offset;
    int unsigned tmr_width;
    int unsigned odd[LANES];
    int unsigned head;
    int unsigned wraps;
    int unsigned drops;
    int unsigned fired_by;
    int unsigned ce_reads;
    int unsigned ue_reads;
    int unsigned ce_seen;
    int unsigned ue_seen;
    int ue_index;
    ev_record_t record;
    logic uncorrectable;
    logic [APB_DATA_W-1:0] value;
    void'($urandom(seed));
    ev_start(250, 110);
    for (int lane = 0; lane < LANES; lane++) odd[lane] = 0;
    ce_reads = 0;
    ue_reads = 0;

    // TMR copy
    ev_tmr_target($urandom, tmr_offset, tmr_width);
    ev_inject_tmr(tmr_offset, $urandom % 3, $urandom % tmr_width, 1'b1);
    ev_expect_counter("CNT_TMR_CORRECTED after one copy flip", REG_CNT_TMR_CORRECTED, 1);
    reg_read(REG_IRQ_STATUS, value);
    expect_true("IRQ_STATUS TMR copy corrected", value[IRQ_TMR]);

    // Heartbeat hold, short of any watchdog timeout
    ev_inject_heartbeat($urandom % 3, 16 + $urandom % 64);

    // A beat on each channel
    for (int channel = 0; channel < 3; channel++) begin
      int lane;
      int unsigned word;
      logic [APB_DATA_W-1:0] mask;
      lane = $urandom % 3;
      word = $urandom % 4;
      mask = $urandom;
      if (channel != CHAN_W)
        case (word)
          1: mask = mask & 32'hffff;
          2: mask = mask & 32'h1fff;
          3: mask = mask & 32'hf;
          default: ;
        endcase
      if (mask == 0) mask = 1;
      ev_inject_beat(lane, channel_e'(channel), word, mask);
      odd[lane]++;
    end

    // SRAM row, one bit: the checkpoint record written next is read back corrected
    begin
      int unsigned bit0;
      int lane;
      int unsigned armed_at;
      int unsigned read_from;
      bit0 = $urandom % ECC_CODE_W;
      lane = $urandom % 3;
      ev_pad_head(ROW_WORDS - 1, head);
      ev_inject_sram(head, lane, bit0, 0, 1'b0, armed_at);
      request_sequence(SEQ_CMD_CHECKPOINT_BIT);
      ev_wait_fired(20_000, fired_by);
      ev_expect_injection(INJECT_SRAM, lane, AXI_ADDR_W'(EV_RING_BASE + head * RECORD_BYTES),
                          armed_at, fired_by);
      read_from = cycle;
      ev_ring_read(head, record, uncorrectable);
      expect_true("single injected bit corrected on the ring read", !uncorrectable);
      expect_equal("corrected record is the checkpoint", 64'(record.code), 64'(EVT_CHECKPOINT));
      ce_reads++;

      // Both words of the record sit in one codeword, and the specification does not say
      // whether the second word read still sees the error before the write-back lands.
      for (int second = 0; second < 2; second++) begin
        cv_ref_pkg::cv_ref_dpi_evlog_sram_read_error(
            ev_model, longint'(read_from), longint'(cycle + 8),
            longint'(EV_RING_BASE + head * RECORD_BYTES),
            longint'(SRAM_BASE + AXI_ADDR_W'(EV_RING_BASE + head * RECORD_BYTES)), 1, bit0, 0,
            second);
        ev_mirror(EVT_SRAM_CE, -1, read_from, cycle + 8, "ring read of a one-bit row injection");
      end
    end

    // SRAM row, two bits of one codeword: uncorrectable on the ring read
    begin
      int unsigned bit0;
      int unsigned bit1;
      int lane;
      int unsigned armed_at;
      int unsigned read_from;
      bit0 = $urandom % ECC_CODE_W;
      bit1 = (bit0 + 1 + $urandom % (ECC_CODE_W - 1)) % ECC_CODE_W;
      lane = $urandom % 3;
      ev_pad_head(ROW_WORDS - 1, head);
      ev_inject_sram(head, lane, bit0, bit1, 1'b1, armed_at);
      ev_commit_optional = 1'b1;
      request_sequence(SEQ_CMD_CHECKPOINT_BIT);
      ev_wait_fired(20_000, fired_by);
      ev_expect_injection(INJECT_SRAM, lane, AXI_ADDR_W'(EV_RING_BASE + head * RECORD_BYTES),
                          armed_at, fired_by);
      read_from = cycle;
      ev_ring_read(head, record, uncorrectable);
      expect_true("two injected bits of one codeword uncorrectable on the ring read", uncorrectable);
      ue_reads++;
      ue_index = head;
      for (int second = 0; second < 2; second++) begin
        cv_ref_pkg::cv_ref_dpi_evlog_sram_read_error(
            ev_model, longint'(read_from), longint'(cycle + 8),
            longint'(EV_RING_BASE + head * RECORD_BYTES),
            longint'(SRAM_BASE + AXI_ADDR_W'(EV_RING_BASE + head * RECORD_BYTES)), 2, bit0, bit1,
            second);
        ev_mirror(EVT_SRAM_UE, -1, read_from, cycle + 8, "ring read of a two-bit row injection");
      end
    end

    // Undo-log entry, one bit: corrected when the rollback replays it
    begin
      int lane;
      int unsigned armed_at;
      int unsigned rollbacks;
      lane = $urandom % 3;
      ev_unlock();
      reg_write(REG_INJECT_BITS, APB_DATA_W'($urandom % 576));
      armed_at = cycle;
      reg_write(REG_INJECT_CTRL, ev_ctrl(INJECT_UNDO, lane, 0, 0));
      ev_wait_fired(20_000, fired_by);
      ev_expect_injection(INJECT_UNDO, lane, '0, armed_at, fired_by);
      rollbacks = seq_rollbacks;
      request_sequence(SEQ_CMD_ROLLBACK_BIT);
      while (seq_rollbacks == rollbacks && cycle < fired_by + 40_000) @(negedge clk);
      expect_equal("rollbacks after the undo-log injection", 64'(seq_rollbacks - rollbacks), 1);
    end

    // COUNTERS AND RING
    finish_traffic(3'b111);
    ev_check_time("self-test end");
    ev_expect_counter("CNT_INJECTION", REG_CNT_INJECTION, ev_injections);
    ev_expect_counter("CNT_TMR_CORRECTED", REG_CNT_TMR_CORRECTED, 1);
    for (int lane = 0; lane < LANES; lane++)
      ev_expect_counter($sformatf("CNT_ODD_LANE%0d", lane), odd_counter(lane), odd[lane]);
    ev_expect_counter("CNT_NO_MAJORITY", REG_CNT_NO_MAJORITY, 0);
    ev_expect_counter("CNT_RESYNC", REG_CNT_RESYNC, 3);
    ev_expect_counter("CNT_ROLLBACK", REG_CNT_ROLLBACK, 1);
    reg_read(REG_CNT_SRAM_CE, value);
    ce_seen = value;
    expect_true($sformatf("CNT_SRAM_CE %0d for %0d ring read(s) of a corrected record", ce_seen,
                          ce_reads), ce_seen >= ce_reads && ce_seen <= 2 * ce_reads);
    reg_read(REG_CNT_SRAM_UE, value);
    ue_seen = value;
    expect_true($sformatf("CNT_SRAM_UE %0d for %0d ring read(s) of an uncorrectable record",
                          ue_seen, ue_reads), ue_seen >= ue_reads && ue_seen <= 2 * ue_reads);
    ev_ring_state(head, wraps, drops);
    expect_equal("RING_WRAPS", 64'(wraps), 0);
    expect_equal("RING_DROPS", 64'(drops), 0);
    ev_check_ring(0, head, 1'b0, ue_index);
    ev_expect_all_matched();
    ev_expect_empty(head + 4);
    ev_expect_empty(RING_RECORDS - 1);

    // The corrected record was written back, so reading it again posts nothing
    reg_read(REG_CNT_SRAM_CE, value);
    expect_equal("CNT_SRAM_CE unchanged by the second reading of the ring", 64'(value),
                 64'(ce_seen));
    expect_equal("two-rail fault indication", 64'(sup_fault_o), 64'(RAIL_HEALTHY));
  endtask

  // RING WRAP
  // Each TMR injection posts two records, so more than 512 records wrap the ring once. The
  // records are then read from RING_HEAD on, oldest first.
  task automatic test_evlog_ring_wrap();
    int unsigned injections;
    int unsigned head;
    int unsigned wraps;
    int unsigned drops;
    int unsigned total;
    void'($urandom(seed));
    ev_start(0, 0);
    injections = 270 + $urandom % 20;
    for (int unsigned i = 0; i < injections; i++) begin
      logic [APB_ADDR_W-1:0] offset;
      int unsigned width;
      ev_tmr_target($urandom, offset, width);
      ev_inject_tmr(offset, $urandom % 3, $urandom % width, 1'b0);
      repeat (8) @(negedge clk);
    end
    repeat (100) @(negedge clk);
    total = ev_expected.size();
    ev_ring_state(head, wraps, drops);
    expect_equal("RING_WRAPS after more than 512 records", 64'(wraps), 64'(total / RING_RECORDS));
    expect_equal("RING_HEAD after the wrap", 64'(head), 64'(total % RING_RECORDS));
    expect_equal("RING_DROPS", 64'(drops), 0);
    ev_expect_counter("CNT_INJECTION", REG_CNT_INJECTION, injections);
    ev_expect_counter("CNT_TMR_CORRECTED", REG_CNT_TMR_CORRECTED, injections);

    // The oldest records were overwritten, so only the last 512 predictions stay in the ring
    for (int unsigned i = 0; i + RING_RECORDS < total; i++) ev_expected[i].optional = 1'b1;
    ev_check_ring(head, RING_RECORDS, 1'b1, -1);
    ev_expect_all_matched();
    for (int unsigned i = 0; i + RING_RECORDS < total; i++)
      expect_true($sformatf("overwritten prediction %0d not found in the ring", i),
                  !ev_expected[i].matched);
    finish_traffic(3'b111);
  endtask

  // QUEUE OVERFLOW
  // The SRAM controller takes no record before its power-on fill ends, so records posted during
  // the fill stay in the 8-entry queue and every later one is dropped and counted.
  task automatic test_evlog_drop_burst();
    int unsigned injections;
    int unsigned head;
    int unsigned wraps;
    int unsigned drops;
    logic [APB_DATA_W-1:0] status;
    void'($urandom(seed));
    profile = PROFILE_SCRIPT;
    ev_clear();
    ev_on = 1'b1;
    power_on_reset(10);
    configure_after_reset();
    injections = 12 + $urandom % 8;
    for (int unsigned i = 0; i < injections; i++) begin
      logic [APB_ADDR_W-1:0] offset;
      int unsigned width;
      ev_tmr_target($urandom, offset, width);
      ev_inject_tmr(offset, $urandom % 3, $urandom % width, 1'b0);
    end
    repeat (8) @(negedge clk);
    reg_read(REG_STATUS, status);
    expect_true("the burst lies inside the power-on fill", !status[STATUS_SRAM_READY_BIT]);
    ev_ring_state(head, wraps, drops);
    expect_equal("RING_DROPS after the burst", 64'(drops),
                 64'(2 * injections - EVENT_QUEUE_DEPTH));
    expect_equal("RING_HEAD before the fill ends", 64'(head), 0);
    expect_equal("RING_WRAPS", 64'(wraps), 0);
    ev_expect_counter("CNT_INJECTION counts dropped records too", REG_CNT_INJECTION, injections);
    ev_expect_counter("CNT_TMR_CORRECTED counts dropped records too", REG_CNT_TMR_CORRECTED,
                      injections);

    // The first eight records in posting order reach the ring, the boot checkpoint after them
    for (int unsigned i = EVENT_QUEUE_DEPTH; i < 2 * injections; i++) ev_expected[i].optional = 1'b1;
    wait_running(3'b111);
    ev_ring_state(head, wraps, drops);
    expect_equal("RING_HEAD after the fill", 64'(head), 64'(EVENT_QUEUE_DEPTH + 1));
    expect_equal("RING_DROPS unchanged after the fill", 64'(drops),
                 64'(2 * injections - EVENT_QUEUE_DEPTH));
    ev_check_ring(0, head, 1'b1, -1);
    for (int unsigned i = 0; i < 2 * injections; i++)
      expect_equal($sformatf("prediction %0d in the ring exactly when it was queued", i),
                   64'(ev_expected[i].matched), 64'(i < EVENT_QUEUE_DEPTH));
    ev_expect_all_matched();
    ev_expect_empty(head);
    finish_traffic(3'b111);
  endtask

  // RING UPSET
  // One bit of a stored record is flipped through the bank model and corrected by a ring read.
  task automatic test_evlog_ring_upset();
    ev_record_t clean;
    ev_record_t read_back;
    logic uncorrectable;
    int unsigned head;
    int unsigned wraps;
    int unsigned drops;
    int unsigned index;
    int unsigned code_bit;
    logic [AXI_ADDR_W-1:0] addr;
    logic original;
    logic [APB_DATA_W-1:0] value;
    void'($urandom(seed));
    ev_start(0, 0);
    for (int unsigned i = 0; i < 6; i++) begin
      logic [APB_ADDR_W-1:0] offset;
      int unsigned width;
      ev_tmr_target($urandom, offset, width);
      ev_inject_tmr(offset, $urandom % 3, $urandom % width, 1'b0);
      repeat (8) @(negedge clk);
    end
    repeat (100) @(negedge clk);
    ev_ring_state(head, wraps, drops);
    expect_equal("RING_HEAD", 64'(head), 64'(ev_expected.size()));
    expect_equal("RING_WRAPS", 64'(wraps), 0);
    expect_equal("RING_DROPS", 64'(drops), 0);
    index = $urandom % head;
    code_bit = $urandom % ECC_CODE_W;
    addr = SRAM_BASE + AXI_ADDR_W'(EV_RING_BASE + index * RECORD_BYTES);
    ev_ring_read(index, clean, uncorrectable);
    expect_true("record correctable before the upset", !uncorrectable);
    ev_expect_counter("CNT_SRAM_CE before the upset", REG_CNT_SRAM_CE, 0);
    original = sram_bit(addr, code_bit);
    @(negedge clk);
    sram_flip(addr, code_bit);
    ev_ring_read(index, read_back, uncorrectable);
    expect_true("upset record corrected on the ring read", !uncorrectable);
    expect_equal("upset record reads as before, low half", 64'(read_back[63:0]), 64'(clean[63:0]));
    expect_equal("upset record reads as before, high half", 64'(read_back[127:64]),
                 64'(clean[127:64]));
    repeat (20) @(negedge clk);
    expect_equal("upset bit written back corrected", 64'(sram_bit(addr, code_bit)),
                 64'(original));
    ev_expect(EVT_SRAM_CE, -1, cycle - 300, cycle, "ring read of an upset record");
    ev_last_addr(AXI_ADDR_W'(EV_RING_BASE + index * RECORD_BYTES));
    ev_last_addr(AXI_ADDR_W'(EV_RING_BASE + index * RECORD_BYTES + 8));
    ev_last_addr(addr);
    ev_last_addr(addr + 8);
    ev_last_syndrome(ev_syndrome1(code_bit), '1);
    ev_expect(EVT_SRAM_CE, -1, cycle - 300, cycle, "second word of the same read");
    ev_last_syndrome(ev_syndrome1(code_bit), '1);
    ev_last_optional();
    reg_read(REG_CNT_SRAM_CE, value);
    expect_true($sformatf("CNT_SRAM_CE %0d after one corrected ring read", value),
                value >= 1 && value <= 2);
    reg_read(REG_LAST_EVENT_INFO, value);
    expect_equal("LAST_EVENT_INFO type", 64'(value[4:0]), 64'(EVT_SRAM_CE));
    expect_equal("LAST_EVENT_INFO syndrome {p, position}", 64'(value[24:16]),
                 64'(ev_syndrome1(code_bit)));
    repeat (20) @(negedge clk);
    ev_ring_state(head, wraps, drops);
    ev_check_ring(0, head, 1'b0, -1);
    ev_expect_all_matched();
    reg_read(REG_CNT_SRAM_CE, value);
    expect_true("no correction when the ring is read again", value <= 2);
    finish_traffic(3'b111);
  endtask

  // RESETS WHILE RECORDS ARE WRITTEN
  // TMR injections keep records flowing while a reset is applied. An APB read of RING_HEAD is
  // presented in the first cycle after the reset and completes in the next.
  task automatic ev_stream(input int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      logic [APB_ADDR_W-1:0] offset;
      int unsigned width;
      ev_tmr_target($urandom, offset, width);
      ev_inject_tmr(offset, $urandom % 3, $urandom % width, 1'b0);
      repeat ($urandom % 6) @(negedge clk);
    end
  endtask


  task automatic test_evlog_reset(input logic power_on);
    int unsigned head_before;
    int unsigned head;
    int unsigned wraps;
    int unsigned drops;
    int unsigned reset_from;
    int unsigned reset_to;
    int unsigned at;
    logic [APB_DATA_W-1:0] first_head;
    logic [APB_DATA_W-1:0] time_low;
    logic [TIMESTAMP_W-1:0] time_before;
    int unsigned time_before_at;
    logic error;
    void'($urandom(seed));
    ev_start(0, 0);
    if (!power_on) begin
      measure_supervisor_settle();
      ev_configure();
    end
    ev_stream(20);
    repeat (40) @(negedge clk);
    ev_ring_state(head_before, wraps, drops);
    ev_read_time(time_before, time_before_at);
    expect_true($sformatf("TIME %0d before the reset", time_before),
                time_before >= ev_time_lo(time_before_at - 2) &&
                time_before <= ev_time_hi(time_before_at));

    // The reset comes while the records of the last injections are still on their way
    ev_stream(10 + $urandom % 20);
    repeat ($urandom % 12) @(negedge clk);
    reset_from = cycle;
    lanetime_enable = 1'b0;
    access_after_reset(power_on, power_on ? 10 : 12, REG_RING_HEAD, first_head, error);
    expect_equal("no PSLVERR on the first access after the reset", 64'(error), 0);
    reset_to = cycle;
    u_apb.read(REG_TIME_LO, time_low, error);
    at = cycle;
    expect_equal("no PSLVERR on TIME_LO after the reset", 64'(error), 0);
    repeat (40) @(negedge clk);
    lanetime_enable = 1'b1;
    restart_checked = 1'b0;
    reg_write(REG_LANE_OFFSET, 32'(lane_offset));

    // Records on their way when the reset came may be lost. One already handed to the SRAM
    // controller is counted as dropped, and one still in the event log is not.
    if (!power_on)
      cv_ref_pkg::cv_ref_dpi_evlog_supervisor_reset(ev_model, longint'(reset_from),
                                                    longint'(reset_to));
    if (power_on) begin
      expect_equal("RING_HEAD in the first cycle after rst_ni", 64'(first_head), 0);
      expect_true($sformatf("TIME_LO %0d restarted by rst_ni", time_low),
                  64'(time_low) >= ev_time_lo(at - 2) && 64'(time_low) <= ev_time_hi(at));
      ev_clear();
    end else begin
      expect_true($sformatf("RING_HEAD %0d kept through the supervisor reset (was %0d)",
                            first_head, head_before), first_head >= head_before);
      expect_true($sformatf("TIME_LO %0d kept counting through the supervisor reset", time_low),
                  64'(time_low) > time_before && 64'(time_low) >= ev_time_lo(at - 2) &&
                  64'(time_low) <= ev_time_hi(at));
    end
    reg_expect("INJECT_KEY locked by the reset", REG_INJECT_KEY, 0);
    wait_running(3'b111);
    repeat (100) @(negedge clk);
    ev_ring_state(head, wraps, drops);
    expect_equal("RING_WRAPS", 64'(wraps), 0);
    if (power_on) expect_equal("RING_DROPS, discarded records not counted", 64'(drops), 0);
    ev_check_time("after the reset");
    if (power_on) begin
      expect_equal("RING_HEAD after rst_ni and the boot checkpoint", 64'(head), 1);
      ev_check_ring(0, head, 1'b1, -1);
      ev_expect_all_matched();
      ev_expect_empty(1);
      ev_expect_empty(head_before);
    end else begin
      ev_record_t record;
      logic uncorrectable;

      // A lost record gives its index back, so every index below RING_HEAD holds a record
      ev_model_start();
      for (int unsigned index = 0; index < head; index++) begin
        string problem;
        ev_ring_read(index, record, uncorrectable);
        expect_true($sformatf("record %0d correctable", index), !uncorrectable);
        problem = ev_model_check(index, record);
        if (problem != "") $display("EVLOG %s", problem);
        expect_true($sformatf("record %0d as the model predicts", index), problem == "");
      end
      ev_expect_all_matched();
    end
    finish_traffic(3'b111);
  endtask

  // TIME PAIRS ACROSS RESETS
  // TIME is moved to just before a carry into its high half, so a pair torn by a reset is off by
  // 2^32 and cannot pass the window check. Assertions are off for the two edges around the move,
  // because the checker sees TIME jump.
  logic [TIMESTAMP_W-1:0] ev_time_shift;

  task automatic ev_set_time(input logic [TIMESTAMP_W-1:0] value);
    logic [TIMESTAMP_W:0] copy;
    copy = {value, value[APB_DATA_W-1:0] == '1};
    @(negedge clk);
    $assertoff;
    u_dut.u_event_log.u_time.g_copy[0].u_copy.copy_q = copy;
    u_dut.u_event_log.u_time.g_copy[1].u_copy.copy_q = copy;
    u_dut.u_event_log.u_time.g_copy[2].u_copy.copy_q = copy;
    ev_time_shift = value - ev_time_lo(cycle);
    repeat (2) @(negedge clk);
    $asserton;
  endtask

  task automatic ev_check_pair(input string what, input logic [APB_DATA_W-1:0] high,
                               input logic [APB_DATA_W-1:0] low, input int unsigned at);
    logic [TIMESTAMP_W-1:0] value;
    logic [TIMESTAMP_W-1:0] lo;
    logic [TIMESTAMP_W-1:0] hi;
    value = {high, low};
    lo = ev_time_lo(at - 2) + ev_time_shift - 2;
    hi = ev_time_hi(at) + ev_time_shift + 2;
    expect_true($sformatf("%s: TIME pair %h within %h..%h of the TIME_LO read", what, value, lo,
                          hi), value >= lo && value <= hi);
  endtask

  task automatic ev_restart_after_reset();
    repeat (40) @(negedge clk);
    lanetime_enable = 1'b1;
    restart_checked = 1'b0;
    reg_write(REG_LANE_OFFSET, 32'(lane_offset));
    wait_running(3'b111);
  endtask

  task automatic test_evlog_time_pair();
    logic [APB_DATA_W-1:0] low;
    logic [APB_DATA_W-1:0] high;
    logic [APB_DATA_W-1:0] base;
    logic error;
    int unsigned at;
    void'($urandom(seed));
    ev_time_shift = '0;
    start_system(3'b111);
    measure_supervisor_settle();
    base = 32'h0000_0007 + APB_DATA_W'($urandom % 64);

    // Supervisor reset between the reads, TIME_HI in the first cycle after it. The low half
    // carries while the reset lasts.
    ev_set_time({base, 32'hffff_ffff - 32'd10 - 32'($urandom % 8)});
    reg_read(REG_TIME_LO, low);
    at = cycle;
    lanetime_enable = 1'b0;
    access_after_reset(1'b0, 12, REG_TIME_HI, high, error);
    expect_equal("no PSLVERR on TIME_HI after the reset", 64'(error), 0);
    expect_true($sformatf("TIME_LO %h read before the carry", low), low > 32'hffff_ff00);
    expect_equal("TIME_HI is the half kept by TIME_LO before the reset", 64'(high), 64'(base));
    ev_check_pair("supervisor reset between the reads", high, low, at);
    ev_restart_after_reset();

    // The same in mid-traffic, TIME_HI read some time after the reset
    for (int unsigned round = 0; round < 4; round++) begin
      int unsigned length;
      length = 4 + $urandom % 20;
      ev_set_time({base + 32'(round) + 32'd1, 32'hffff_ffff - 32'($urandom % 24)});
      reg_read(REG_TIME_LO, low);
      at = cycle;
      lanetime_enable = 1'b0;
      supervisor_reset(length);
      repeat (20 + $urandom % 40) @(negedge clk);
      reg_read(REG_TIME_HI, high);
      ev_check_pair($sformatf("round %0d, reset of %0d cycles between the reads", round, length),
                    high, low, at);
      ev_restart_after_reset();
    end

    // TIME_LO in the first cycle after a supervisor reset, then TIME_HI
    ev_set_time({base + 32'd8, 32'hffff_ffff - 32'd20 - 32'($urandom % 12)});
    lanetime_enable = 1'b0;
    access_after_reset(1'b0, 12, REG_TIME_LO, low, error);
    at = apb_done_cycle + 1;
    reg_read(REG_TIME_HI, high);
    expect_equal("no PSLVERR on TIME_LO after the reset", 64'(error), 0);
    ev_check_pair("TIME_LO in the first cycle after the reset", high, low, at);
    ev_restart_after_reset();

    // rst_ni between the reads clears the kept half along with TIME
    ev_set_time({base + 32'd9, 32'h8000_0000});
    reg_read(REG_TIME_LO, low);
    lanetime_enable = 1'b0;
    access_after_reset(1'b1, 10, REG_TIME_HI, high, error);
    ev_time_shift = '0;
    expect_equal("no PSLVERR on TIME_HI after rst_ni", 64'(error), 0);
    expect_equal("TIME_HI after rst_ni between the reads", 64'(high), 0);
    ev_restart_after_reset();
    reg_read(REG_TIME_LO, low);
    at = cycle;
    reg_read(REG_TIME_HI, high);
    ev_check_pair("first pair after rst_ni", high, low, at);
    finish_traffic(3'b111);
  endtask

  // SUPERVISOR RESET ALONG ONE RECORD'S PATH
  // A TMR injection posts INJECTION two cycles after its arming write and TMR_CORRECTED a few
  // cycles later. One supervisor reset is placed per point, on every cycle from before the
  // INJECTION post until both records are in the ring. At each point every record must be
  // written, counted as dropped or discarded as the model allows, and the ring, RING_HEAD and
  // RING_DROPS must tell the same story.
  localparam int unsigned EV_FATE_DISCARDED = 1;
  localparam int unsigned EV_FATE_DROPPED = 2;
  localparam int unsigned EV_FATE_WRITTEN = 4;

  int unsigned ev_reset_first;
  logic ev_rst_seen;

  always @(posedge clk) begin
    if (ev_rst_seen && !u_dut.rst_sys_n) ev_reset_first <= cycle;
    ev_rst_seen <= u_dut.rst_sys_n;
  end

  function automatic string ev_fate_name(input int unsigned fate);
    case (fate)
      EV_FATE_DISCARDED: return "discarded";
      EV_FATE_DROPPED: return "dropped";
      EV_FATE_WRITTEN: return "written";
      default: return "none";
    endcase
  endfunction

  // The reset request rises `lead` cycles before the arming write is issued, or `-lead` cycles
  // after it, and the fate of the INJECTION record is returned.
  task automatic ev_sweep_point(input int lead, output int unsigned fate, output int gap);
    logic [APB_DATA_W-1:0] value;
    logic error;
    int unsigned head_before;
    int unsigned wraps_before;
    int unsigned drops_before;
    int unsigned written;
    int unsigned dropped;
    int unsigned write_cycle;
    int unsigned copy;
    int unsigned allowed[2];
    int unsigned fates[2];
    chandle model;
    ev_record_t record;
    logic uncorrectable;

    repeat (100) @(negedge clk);
    reg_read(REG_RING_HEAD, value);
    head_before = value;
    reg_read(REG_RING_WRAPS, value);
    wraps_before = value;
    reg_read(REG_RING_DROPS, value);
    drops_before = value;
    copy = $urandom % 3;
    ev_unlock();
    reg_write(REG_INJECT_ADDR, APB_DATA_W'(REG_SCRUB_INTERVAL) | (APB_DATA_W'(copy) << 16) |
                               (APB_DATA_W'($urandom % 16) << 24));
    lanetime_enable = 1'b0;
    fork
      begin
        if (lead > 0) repeat (lead) @(negedge clk);
        reg_write(REG_INJECT_CTRL, ev_ctrl(INJECT_TMR, 0, 0, 0));
        write_cycle = apb_done_cycle;
      end
      begin
        if (lead < 0) repeat (-lead) @(negedge clk);
        access_after_reset(1'b0, 12, REG_RING_DROPS, value, error);
      end
    join
    expect_equal("no PSLVERR on RING_DROPS after the reset", 64'(error), 0);
    gap = int'(ev_reset_first) - int'(write_cycle);
    expect_true($sformatf("arming write in cycle %0d before the reset in %0d", write_cycle,
                          ev_reset_first), gap > 0);
    dropped = value - drops_before;
    reg_read(REG_RING_HEAD, value);
    written = (value + RING_RECORDS - head_before) % RING_RECORDS;
    reg_read(REG_RING_WRAPS, value);
    expect_equal("RING_WRAPS unchanged", 64'(value), 64'(wraps_before));
    expect_true($sformatf("reset %0d cycles after the write: %0d written and %0d dropped of two",
                          gap, written, dropped), written + dropped <= 2);

    // Model of the two records alone; the port has been open since the power-on fill
    model = cv_ref_pkg::cv_ref_dpi_evlog_new();
    cv_ref_pkg::cv_ref_dpi_evlog_power_on(model, 0);
    cv_ref_pkg::cv_ref_dpi_evlog_origin(model, longint'(ev_time_zero));
    cv_ref_pkg::cv_ref_dpi_evlog_port_open(model, longint'(ev_fill_hi), longint'(ev_fill_hi));
    cv_ref_pkg::cv_ref_dpi_evlog_tmr_injection(model, longint'(write_cycle),
                                               int'(REG_SCRUB_INTERVAL), copy);
    for (int unsigned handle = 0; handle < 2; handle++) begin
      allowed[handle] = cv_ref_pkg::cv_ref_dpi_evlog_reset_fates(model, int'(handle),
                                                                 longint'(ev_reset_first));
    end

    // Written records come first in ring order, and the lost ones are the newest handed over
    for (int unsigned handle = 0; handle < 2; handle++) begin
      if (handle < written) fates[handle] = EV_FATE_WRITTEN;
      else if (handle < written + dropped) fates[handle] = EV_FATE_DROPPED;
      else fates[handle] = EV_FATE_DISCARDED;
      expect_true($sformatf("reset %0d cycles after the write: record %0d %s, model allows %b", gap,
                            handle, ev_fate_name(fates[handle]), allowed[handle]),
                  (fates[handle] & allowed[handle]) != 0);
    end

    // The ring holds the written records at the old head and nothing after them
    cv_ref_pkg::cv_ref_dpi_evlog_check_start(model);
    for (int unsigned k = 0; k <= written && k < 2; k++) begin
      int unsigned index;
      index = (head_before + k) % RING_RECORDS;
      ev_ring_read(index, record, uncorrectable);
      expect_true($sformatf("record %0d correctable", index), !uncorrectable);
      if (k < written) begin
        string problem;
        problem = cv_ref_pkg::cv_ref_dpi_evlog_check_record(model, index, record[63:0],
                                                            record[127:64]);
        expect_true($sformatf("record %0d as the model predicts: %s", index, problem),
                    problem == "");
        expect_equal($sformatf("record %0d in posting order", index),
                     64'(cv_ref_pkg::cv_ref_dpi_evlog_last_match(model)), 64'(k));
      end else begin
        expect_true($sformatf("record %0d after the new head still empty", index), record == '0);
      end
    end
    cv_ref_pkg::cv_ref_dpi_evlog_free(model);
    fate = fates[0];
    $display("INFO reset %0d cycles after the arming write: INJECTION %s, TMR_CORRECTED %s", gap,
             ev_fate_name(fates[0]), ev_fate_name(fates[1]));
    ev_restart_after_reset();
  endtask

  task automatic test_evlog_sup_reset_sweep();
    int unsigned fate;
    int unsigned last_fate;
    int unsigned seen[int unsigned];
    int gap;
    int last_gap;
    void'($urandom(seed));
    ev_start(0, 0);
    measure_supervisor_settle();
    ev_configure();
    last_fate = EV_FATE_DISCARDED;
    last_gap = -1000;
    for (int lead = 4; lead >= -44; lead--) begin
      ev_sweep_point(lead, fate, gap);
      expect_true($sformatf("reset points move by one cycle (%0d after %0d)", gap, last_gap),
                  last_gap == -1000 || gap == last_gap + 1);
      expect_true($sformatf("INJECTION %s after %s: fates come in the order discarded, dropped, written",
                            ev_fate_name(fate), ev_fate_name(last_fate)), fate >= last_fate);
      if (seen.exists(fate)) seen[fate]++;
      else seen[fate] = 1;
      last_fate = fate;
      last_gap = gap;
    end

    // Long after the path, the record must be in the ring
    ev_sweep_point(-150, fate, gap);
    expect_equal("INJECTION written long before the reset", 64'(fate), 64'(EV_FATE_WRITTEN));
    expect_true("a reset met INJECTION before its hand-over", seen.exists(EV_FATE_DISCARDED));
    expect_true("a reset met INJECTION in the SRAM controller", seen.exists(EV_FATE_DROPPED));
    expect_true("a reset met INJECTION in the ring", seen.exists(EV_FATE_WRITTEN));
    finish_traffic(3'b111);
  endtask

  // LOCK, REFUSALS AND READ-ONLY REGISTERS
  task automatic ev_refused(input string what, input logic [APB_ADDR_W-1:0] addr,
                            input logic [APB_DATA_W-1:0] data);
    u_apb.write(addr, data, apb_error);
    expect_true($sformatf("PSLVERR for %s", what), apb_error);
  endtask

  task automatic test_evlog_inject_refusals();
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] original_value;
    logic [APB_ADDR_W-1:0] read_only[18];
    logic [APB_ADDR_W-1:0] unmapped[9];
    ev_record_t record;
    logic uncorrectable;
    int unsigned head;
    int unsigned wraps;
    int unsigned drops;
    ev_start(0, 0);

    // Locked: no kind arms and nothing fires
    ev_refused("INJECT_CTRL while locked", REG_INJECT_CTRL, ev_ctrl(INJECT_TMR, 0, 0, 0));
    ev_refused("INJECT_CTRL heartbeat while locked", REG_INJECT_CTRL,
               ev_ctrl(INJECT_HEARTBEAT, 1, 0, 0));
    reg_write(REG_INJECT_KEY, INJECT_KEY ^ 32'h1);
    reg_expect("INJECT_KEY stays locked after a wrong key", REG_INJECT_KEY, 0);
    ev_refused("INJECT_CTRL after a wrong key", REG_INJECT_CTRL, ev_ctrl(INJECT_TMR, 0, 0, 0));
    repeat (50) @(negedge clk);
    reg_read(REG_INJECT_CTRL, value);
    expect_true("INJECT_CTRL not armed while locked", !value[31]);
    ev_expect_counter("CNT_INJECTION while locked", REG_CNT_INJECTION, 0);
    ev_expect_counter("CNT_TMR_CORRECTED while locked", REG_CNT_TMR_CORRECTED, 0);

    // A key followed by another value locks again
    reg_write(REG_INJECT_KEY, INJECT_KEY);
    reg_expect("INJECT_KEY unlocked", REG_INJECT_KEY, 1);
    reg_write(REG_INJECT_KEY, 32'h0);
    reg_expect("INJECT_KEY locked by another value", REG_INJECT_KEY, 0);
    ev_refused("INJECT_CTRL after relocking", REG_INJECT_CTRL, ev_ctrl(INJECT_TMR, 0, 0, 0));

    // Values refused while unlocked
    ev_unlock();
    ev_refused("kind 6", REG_INJECT_CTRL, APB_DATA_W'(6));
    ev_refused("kind 7", REG_INJECT_CTRL, APB_DATA_W'(7));
    ev_refused("lane 3", REG_INJECT_CTRL, ev_ctrl(INJECT_HEARTBEAT, 3, 0, 0));
    ev_refused("beat channel 3", REG_INJECT_CTRL, ev_ctrl(INJECT_BEAT, 0, 3, 0));
    reg_write(REG_INJECT_ADDR, APB_DATA_W'(SRAM_BYTES));
    ev_refused("SRAM offset at the SRAM size", REG_INJECT_CTRL, ev_ctrl(INJECT_SRAM, 0, 0, 0));
    reg_write(REG_INJECT_ADDR, 32'h40);
    reg_write(REG_INJECT_BITS, 32'd548);
    ev_refused("SRAM bit 548", REG_INJECT_CTRL, ev_ctrl(INJECT_SRAM, 0, 0, 0));
    reg_write(REG_INJECT_BITS, 32'h8000_0001 | (32'd600 << 16));
    ev_refused("SRAM second bit 600", REG_INJECT_CTRL, ev_ctrl(INJECT_SRAM, 0, 0, 0));
    reg_write(REG_INJECT_ADDR, APB_DATA_W'(REG_STATUS));
    ev_refused("TMR kind on a status register", REG_INJECT_CTRL, ev_ctrl(INJECT_TMR, 0, 0, 0));
    reg_write(REG_INJECT_ADDR, APB_DATA_W'(REG_CTRL) | (32'd3 << 16));
    ev_refused("TMR copy 3", REG_INJECT_CTRL, ev_ctrl(INJECT_TMR, 0, 0, 0));
    reg_write(REG_INJECT_ADDR, APB_DATA_W'(REG_CTRL) | (32'd3 << 24));
    ev_refused("TMR bit 3 of the 3-bit CTRL", REG_INJECT_CTRL, ev_ctrl(INJECT_TMR, 0, 0, 0));
    reg_write(REG_INJECT_BITS, 32'd576);
    ev_refused("undo bit 576", REG_INJECT_CTRL, ev_ctrl(INJECT_UNDO, 0, 0, 0));
    reg_expect("INJECT_KEY still unlocked after refusals", REG_INJECT_KEY, 1);
    ev_expect_counter("CNT_INJECTION after refusals", REG_CNT_INJECTION, 0);

    // Armed: the target is frozen until a wrong key cancels the injection. The lanes run no
    // program, so no row write reaches the lane-area row and the injection stays armed.
    reg_write(REG_INJECT_ADDR, 32'h1_0000);
    reg_write(REG_INJECT_BITS, 32'd5);
    reg_write(REG_INJECT_CTRL, ev_ctrl(INJECT_SRAM, 1, 0, 0));
    reg_read(REG_INJECT_CTRL, value);
    expect_true("INJECT_CTRL armed", value[31]);
    expect_equal("INJECT_CTRL kind and lane read back", 64'(value[5:0]),
                 64'(ev_ctrl(INJECT_SRAM, 1, 0, 0)));
    ev_refused("INJECT_CTRL while armed", REG_INJECT_CTRL, ev_ctrl(INJECT_TMR, 0, 0, 0));
    ev_refused("INJECT_MASK while armed", REG_INJECT_MASK, 32'h1);
    ev_refused("INJECT_ADDR while armed", REG_INJECT_ADDR, 32'h40);
    ev_refused("INJECT_BITS while armed", REG_INJECT_BITS, 32'h7);
    reg_expect("INJECT_ADDR kept while armed", REG_INJECT_ADDR, 32'h1_0000);
    reg_expect("INJECT_BITS kept while armed", REG_INJECT_BITS, 32'd5);
    reg_write(REG_INJECT_KEY, 32'h1234_5678);
    reg_read(REG_INJECT_CTRL, value);
    expect_true("a wrong key cancels the armed injection", !value[31]);
    reg_expect("INJECT_KEY locked by the wrong key", REG_INJECT_KEY, 0);
    ev_expect_counter("CNT_INJECTION after the cancel", REG_CNT_INJECTION, 0);

    // Read-only registers refuse writes and keep their values
    read_only = '{REG_ID, REG_STATUS, REG_LAST_EVENT_ADDR_LO, REG_LAST_EVENT_ADDR_HI,
                  REG_LAST_EVENT_INFO, REG_SEQ_STATUS, REG_LAST_RECOVERY, REG_WDT_STATUS,
                  REG_RING_BASE, REG_RING_HEAD, REG_RING_WRAPS, REG_RING_DROPS, REG_TIME_HI,
                  REG_RING_READ_STATUS, REG_RING_DATA0, REG_RING_DATA1, REG_RING_DATA2,
                  REG_RING_DATA3};
    foreach (read_only[i]) begin
      reg_read(read_only[i], original_value);
      ev_refused($sformatf("a write to read-only %03h", read_only[i]), read_only[i], ~original_value);
      if (read_only[i] != REG_STATUS && read_only[i] != REG_SEQ_STATUS &&
          read_only[i] != REG_LAST_RECOVERY)
        reg_expect($sformatf("read-only %03h unchanged by the write", read_only[i]),
                   read_only[i], original_value);
    end
    ev_refused("a write to read-only TIME_LO", REG_TIME_LO, 32'hffff_ffff);
    ev_check_time("after a write to TIME_LO");

    // Unmapped offsets answer PSLVERR and read zero
    unmapped = '{12'h01c, 12'h028, 12'h05c, 12'h0ec, 12'h0fc, 12'h130, 12'h13c, 12'h158, 12'hffc};
    foreach (unmapped[i]) begin
      ev_refused($sformatf("a write to unmapped %03h", unmapped[i]), unmapped[i], 32'h5a5a_5a5a);
      u_apb.read(unmapped[i], value, apb_error);
      expect_true($sformatf("PSLVERR on a read of unmapped %03h", unmapped[i]), apb_error);
      expect_equal($sformatf("unmapped %03h reads zero", unmapped[i]), 64'(value), 0);
    end

    // A second ring read while one is busy is refused, and the first one completes
    ev_ring_state(head, wraps, drops);
    reg_write(REG_RING_READ, 32'd0);
    ev_refused("RING_READ while a ring read is busy", REG_RING_READ, 32'd1);
    do reg_read(REG_RING_READ_STATUS, value); while (value[0]);
    expect_equal("RING_READ_STATUS after a finished read", 64'(value[2:0]), 64'(3'b100));
    reg_read(REG_RING_DATA2, value);
    expect_equal("the busy read delivered record 0, the boot checkpoint", 64'(value[4:0]),
                 64'(EVT_CHECKPOINT));
    ev_ring_read(0, record, uncorrectable);
    expect_true("record 0 correctable", !uncorrectable);
    expect_equal("boot checkpoint in record 0", 64'(record.code), 64'(EVT_CHECKPOINT));
    expect_equal("RING_WRAPS", 64'(wraps), 0);
    expect_equal("RING_DROPS", 64'(drops), 0);
    ev_check_ring(0, head, 1'b1, -1);
    ev_expect_all_matched();
    finish_traffic(3'b111);
  endtask


  // EVENT TYPES
  // A state word outvoted at a checkpoint, three different copies of one AR, the first device
  // write of an epoch, and a replay that meets an uncorrectable undo-log entry, in that order.
  task automatic test_evlog_event_types();
    int unsigned head;
    int unsigned wraps;
    int unsigned drops;
    int unsigned commits;
    int unsigned rollbacks;
    int unsigned fired_by;
    logic [APB_DATA_W-1:0] value;
    void'($urandom(seed));
    ev_start(200, 110, 60);
    ev_output_on = 1'b1;

    // STATE_ODD
    begin
      int lane;
      int unsigned index;
      int unsigned flipped_at;
      lane = $urandom % 3;
      commits = seq_commits;
      request_sequence(SEQ_CMD_CHECKPOINT_BIT);
      wait_state_request(STATE_READ, 40_000);
      index = unread_word(3'b111);
      expect_true("a state word not yet read", index != 0);
      flipped_at = cycle;
      flip_state_word(lane, index, {$urandom, $urandom} | 64'h1);
      while (seq_commits == commits && cycle < flipped_at + 40_000) @(negedge clk);
      expect_true("checkpoint with an outvoted state word committed", seq_commits != commits);
      ev_expect(EVT_STATE_ODD, lane, flipped_at, cycle, "outvoted state word");
      ev_expect_strike(lane, 6, flipped_at, cycle, "strike for the outvoted state word");
    end

    // NO_MAJORITY and the rollback it asks for
    begin
      int unsigned start;
      int unsigned upset_at;
      rollbacks = seq_rollbacks;
      start = g_lane[0].u_core.lane_cycle + 40;
      upset_at = cycle;
      fork
        g_lane[0].u_upset.beat_upset(UPSET_FLIP, CHAN_AR, start, AXI_DATA_W'(48'h40));
        g_lane[1].u_upset.beat_upset(UPSET_FLIP, CHAN_AR, start, AXI_DATA_W'(48'h80));
        g_lane[2].u_upset.beat_upset(UPSET_FLIP, CHAN_AR, start, AXI_DATA_W'(48'h100));
      join
      while (seq_rollbacks == rollbacks && cycle < upset_at + 40_000) @(negedge clk);
      expect_equal("rollbacks after three different AR copies", 64'(seq_rollbacks - rollbacks), 1);
      ev_expect(EVT_NO_MAJORITY, -1, upset_at, cycle, "three different AR copies");
      ev_expect_counter("CNT_NO_MAJORITY", REG_CNT_NO_MAJORITY, 1);
    end

    // OUTPUT_COMMIT, then a checkpoint opens an epoch that can roll back again
    begin
      int unsigned waited;
      waited = cycle;
      while (!ev_output_committed && cycle < waited + 60_000) @(negedge clk);
      expect_true("device write of the program released", ev_output_committed);
      reg_read(REG_SEQ_STATUS, value);
      expect_true("SEQ_STATUS output-committed", value[SEQ_STATUS_OUTPUT_COMMITTED_BIT]);
      commits = seq_commits;
      request_sequence(SEQ_CMD_CHECKPOINT_BIT);
      while (seq_commits == commits && cycle < waited + 100_000) @(negedge clk);
      expect_true("checkpoint after the device write", seq_commits != commits);
    end

    // REPLAY_ERROR and FULL_RESET: two bits of one codeword of the next undo-log entry
    begin
      int lane;
      int unsigned codeword;
      int unsigned bit0;
      int unsigned bit1;
      int unsigned armed_at;
      int unsigned requested_at;
      int unsigned first;
      lane = $urandom % 3;
      codeword = $urandom % ROW_WORDS;
      bit0 = $urandom % ECC_CODE_W;
      bit1 = (bit0 + 1 + $urandom % (ECC_CODE_W - 1)) % ECC_CODE_W;
      ev_unlock();
      reg_write(REG_INJECT_BITS, APB_DATA_W'(bit0 * ROW_WORDS + codeword) |
                                 (APB_DATA_W'(bit1 * ROW_WORDS + codeword) << 16) | 32'h8000_0000);
      ev_watch_cycle.delete();
      ev_watch_addr.delete();
      ev_watch_lane = 0;
      ev_watch_channel = CHAN_AW;
      ev_watch_on = 1'b1;
      armed_at = cycle;
      reg_write(REG_INJECT_CTRL, ev_ctrl(INJECT_UNDO, lane, 0, 0));
      ev_wait_fired(20_000, fired_by);
      ev_watch_on = 1'b0;
      ev_expect_injection(INJECT_UNDO, lane, '0, armed_at, fired_by);

      // The entry is the row of the first lane write after the arming
      first = 0;
      while (first < ev_watch_cycle.size() && ev_watch_cycle[first] < armed_at) first++;
      expect_true("lane write after the undo-log arming", first < ev_watch_cycle.size());
      requested_at = cycle;
      request_sequence(SEQ_CMD_ROLLBACK_BIT);
      wait (sup_fault_o == RAIL_FAULT || cycle > requested_at + 40_000);
      expect_full_reset_stop(3'b111);
      expect_true("irq_error_o high with the full-reset request", irq_error_o);
      ev_expect(EVT_REPLAY_ERROR, -1, requested_at, cycle, "uncorrectable undo-log entry");
      for (int unsigned i = first; i < ev_watch_cycle.size() && i < first + EV_ADDRS; i++)
        ev_last_addr(AXI_ADDR_W'(((ev_watch_addr[i] - SRAM_BASE) & ~AXI_ADDR_W'(ROW_BYTES - 1)) +
                                 AXI_ADDR_W'(codeword * 16)));
      ev_last_syndrome(ev_syndrome2(bit0, bit1), '1);
      ev_expect(EVT_FULL_RESET, 0, requested_at, cycle, "full-reset request after the replay");
      ev_expect_counter("CNT_ROLLBACK", REG_CNT_ROLLBACK, 1);
    end

    // RING
    repeat (100) @(negedge clk);
    ev_ring_state(head, wraps, drops);
    expect_equal("RING_WRAPS", 64'(wraps), 0);
    expect_equal("RING_DROPS", 64'(drops), 0);
    ev_check_ring(0, head, 1'b0, -1);
    ev_expect_all_matched();

    // Events of one cycle leave in rank order, the sequencer ahead of the undo log
    begin
      int full_reset;
      int replay_error;
      full_reset = -1;
      replay_error = -1;
      foreach (ev_ring[i]) begin
        if (ev_ring[i].code == EVT_FULL_RESET) full_reset = i;
        if (ev_ring[i].code == EVT_REPLAY_ERROR) replay_error = i;
      end
      if (full_reset >= 0 && replay_error >= 0 &&
          ev_ring[full_reset].stamp == ev_ring[replay_error].stamp)
        expect_true("FULL_RESET ahead of REPLAY_ERROR of the same cycle", full_reset < replay_error);
    end
  endtask

  // PATROL EVENTS
  // Rows of three banks are upset through the bank model while the lanes are idle: one bit of
  // one codeword, two bits of one codeword, and one bit in each of two codewords. The patrol
  // scrubber then finds them at 64 cycles a row.
  task automatic ev_expect_patrol(input event_e kind, input logic [AXI_ADDR_W-1:0] addr,
                                  input int unsigned from, input string label);
    ev_expect(kind, -1, from, cycle, label);
    ev_last_addr(addr - SRAM_BASE);
    ev_last_addr((addr - SRAM_BASE) & ~AXI_ADDR_W'(ROW_BYTES - 1));
    ev_last_addr(addr);
    ev_last_addr(addr & ~AXI_ADDR_W'(ROW_BYTES - 1));
  endtask

  task automatic test_evlog_patrol();
    localparam int unsigned LANE_ROWS = (SRAM_BYTES - SYS_AREA_BYTES) / (ROW_BYTES * SRAM_BANKS);
    int unsigned bank[3];
    int unsigned row[3];
    int unsigned word[4];
    int unsigned code_bit[5];
    logic [AXI_ADDR_W-1:0] ce_addr;
    logic [AXI_ADDR_W-1:0] ue_addr;
    logic [AXI_ADDR_W-1:0] mbu_addr[2];
    logic ce_original;
    logic mbu_original[2];
    logic [APB_DATA_W-1:0] count_ce;
    logic [APB_DATA_W-1:0] count_ue;
    logic [APB_DATA_W-1:0] count_mbu;
    int unsigned flipped_at;
    int unsigned head;
    int unsigned wraps;
    int unsigned drops;
    void'($urandom(seed));
    ev_start(0, 0);
    reg_write(REG_SCRUB_INTERVAL, APB_DATA_W'(SCRUB_INTERVAL_MIN));
    bank[0] = $urandom % SRAM_BANKS;
    bank[1] = (bank[0] + 1 + $urandom % (SRAM_BANKS - 1)) % SRAM_BANKS;
    do bank[2] = $urandom % SRAM_BANKS; while (bank[2] == bank[0] || bank[2] == bank[1]);
    for (int i = 0; i < 3; i++) row[i] = $urandom % LANE_ROWS;
    for (int i = 0; i < 3; i++) word[i] = $urandom % ROW_WORDS;
    word[3] = (word[2] + 1 + $urandom % (ROW_WORDS - 1)) % ROW_WORDS;
    for (int i = 0; i < 5; i++) code_bit[i] = $urandom % ECC_CODE_W;
    if (code_bit[2] == code_bit[1]) code_bit[2] = (code_bit[1] + 1) % ECC_CODE_W;
    ce_addr = SRAM_BASE + AXI_ADDR_W'(row[0] * ROW_BYTES * SRAM_BANKS + bank[0] * ROW_BYTES + word[0] * 16);
    ue_addr = SRAM_BASE + AXI_ADDR_W'(row[1] * ROW_BYTES * SRAM_BANKS + bank[1] * ROW_BYTES + word[1] * 16);
    mbu_addr[0] = SRAM_BASE + AXI_ADDR_W'(row[2] * ROW_BYTES * SRAM_BANKS + bank[2] * ROW_BYTES + word[2] * 16);
    mbu_addr[1] = SRAM_BASE + AXI_ADDR_W'(row[2] * ROW_BYTES * SRAM_BANKS + bank[2] * ROW_BYTES + word[3] * 16);
    ce_original = sram_bit(ce_addr, code_bit[0]);
    mbu_original[0] = sram_bit(mbu_addr[0], code_bit[3]);
    mbu_original[1] = sram_bit(mbu_addr[1], code_bit[4]);
    @(negedge clk);
    flipped_at = cycle;
    sram_flip(ce_addr, code_bit[0]);
    sram_flip(ue_addr, code_bit[1]);
    sram_flip(ue_addr, code_bit[2]);
    sram_flip(mbu_addr[0], code_bit[3]);
    sram_flip(mbu_addr[1], code_bit[4]);

    // One pass over every row of a bank takes LANE_ROWS and the system rows at 64 cycles each
    do begin
      repeat (2000) @(negedge clk);
      reg_read(REG_CNT_PATROL_CE, count_ce);
      reg_read(REG_CNT_PATROL_UE, count_ue);
      reg_read(REG_CNT_MBU, count_mbu);
    end while ((count_ce == 0 || count_ue == 0 || count_mbu == 0) &&
               cycle < flipped_at + 2 * SRAM_BYTES / (ROW_BYTES * SRAM_BANKS) * SCRUB_INTERVAL_MIN);
    expect_true("patrol found the correctable row", count_ce != 0);
    expect_true("patrol found the uncorrectable row", count_ue != 0);
    expect_equal("CNT_MBU, one row with two erroneous codewords", 64'(count_mbu), 1);

    // The correctable rows are written back, so each is reported once. The uncorrectable row
    // is not, so a second pass may report it again. Whether the MBU row also posts PATROL_CE
    // for its codewords is not specified.
    ev_expect_patrol(EVT_PATROL_CE, ce_addr, flipped_at, "patrol of a one-bit codeword");
    ev_last_syndrome(ev_syndrome1(code_bit[0]), '1);
    for (int pass = 0; pass < 2; pass++) begin
      ev_expect_patrol(EVT_PATROL_UE, ue_addr, flipped_at, "patrol of a two-bit codeword");
      ev_last_syndrome(ev_syndrome2(code_bit[1], code_bit[2]), '1);
      if (pass != 0) ev_last_optional();
    end
    ev_expect_patrol(EVT_MBU, mbu_addr[0], flipped_at, "patrol of a row with two upset codewords");
    ev_last_addr(mbu_addr[1] - SRAM_BASE);
    ev_last_addr(mbu_addr[1]);
    for (int i = 0; i < 2; i++) begin
      ev_expect_patrol(EVT_PATROL_CE, mbu_addr[i], flipped_at, "codeword of the MBU row");
      ev_last_syndrome(ev_syndrome1(code_bit[3+i]), '1);
      ev_last_optional();
    end
    expect_equal("patrol wrote the correctable row back", 64'(sram_bit(ce_addr, code_bit[0])),
                 64'(ce_original));
    expect_equal("patrol wrote the first codeword of the MBU row back",
                 64'(sram_bit(mbu_addr[0], code_bit[3])), 64'(mbu_original[0]));
    expect_equal("patrol wrote the second codeword of the MBU row back",
                 64'(sram_bit(mbu_addr[1], code_bit[4])), 64'(mbu_original[1]));
    ev_ring_state(head, wraps, drops);
    expect_equal("RING_WRAPS", 64'(wraps), 0);
    expect_equal("RING_DROPS", 64'(drops), 0);
    ev_check_ring(0, head, 1'b0, -1);
    ev_expect_all_matched();
    finish_traffic(3'b111);
  endtask

  // DROPPED AND STRAY RESPONSES
  // Device reads with a slow device are open at the egress port when a supervisor reset comes.
  // Every R beat accepted from then until the lanes restart belongs to a read from before the
  // reset and is dropped with an RSP_DROPPED event. The lanes issue no device write. A B with
  // nothing open is sent once the program has ended.
  logic ev_drop_watch;
  int unsigned ev_drop_cycle[$];

  initial ev_drop_watch = 1'b0;

  always @(posedge clk) if (ev_drop_watch && m_rvalid_i && m_rready_o) ev_drop_cycle.push_back(cycle);

  task automatic test_evlog_dropped_rsp();
    int unsigned op;
    int unsigned request_at;
    int unsigned quiet_until;
    int unsigned stray_at;
    int unsigned required;
    int unsigned found;
    int unsigned head;
    int unsigned wraps;
    int unsigned drops;
    logic [APB_DATA_W-1:0] value;
    void'($urandom(seed));
    profile = PROFILE_SCRIPT;
    op = 0;
    for (int unsigned i = 0; i < 120; i++)
      script_op(op++, OP_DEV_BURST_RD, 4'(i % 16), DEV_BASE + 48'h1000 + AXI_ADDR_W'((i % 32) * 64),
                8'd3, 3'd4, 0);
    ev_clear();
    ev_on = 1'b1;
    start_system(3'b111);
    reg_write(REG_SCRUB_INTERVAL, 32'hffff);
    wait (egress_ar_count >= 10 + $urandom % 20);

    // Responses during the reset may be dropped before the event log is out of reset
    lanetime_enable = 1'b0;
    ev_drop_cycle.delete();
    ev_drop_watch = 1'b1;
    request_at = cycle;
    supervisor_reset(12);
    quiet_until = cycle + 12;
    while (lane_halt_o != '0 && cycle < request_at + 40_000) @(negedge clk);
    expect_true("lanes restarted after the supervisor reset", lane_halt_o == '0);
    ev_drop_watch = 1'b0;
    lanetime_enable = 1'b1;
    restart_checked = 1'b0;
    required = 0;
    foreach (ev_drop_cycle[i]) begin
      ev_expect(EVT_RSP_DROPPED, -1, ev_drop_cycle[i], ev_drop_cycle[i] + 10,
                "R beat of a read from before the reset");
      ev_last_optional();
      if (ev_drop_cycle[i] > quiet_until) required++;
    end
    expect_true($sformatf("R beats dropped after the reset (%0d)", required), required != 0);
    finish_traffic(3'b111);

    // Stray B
    fabric_stray_b = 1'b1;
    @(negedge clk);
    fabric_stray_b = 1'b0;
    stray_at = cycle;
    while (!(stray_b_shown && m_bvalid_i && m_bready_o) && cycle < stray_at + 200) @(negedge clk);
    expect_true("stray B accepted", stray_b_shown && m_bvalid_i && m_bready_o);
    ev_expect(EVT_STRAY_RSP, -1, cycle - 1, cycle + 10, "B with nothing open");
    repeat (100) @(negedge clk);

    ev_ring_state(head, wraps, drops);
    expect_equal("RING_WRAPS", 64'(wraps), 0);
    ev_check_ring(0, head, 1'b0, -1);
    ev_expect_all_matched();
    found = 0;
    foreach (ev_expected[i])
      if (ev_expected[i].kind == EVT_RSP_DROPPED && ev_expected[i].matched) found++;
    $display("INFO dropped R beats %0d after the reset, %0d RSP_DROPPED records, RING_DROPS %0d",
             required, found, drops);
    expect_true($sformatf("RSP_DROPPED records (%0d) and RING_DROPS (%0d) account for the %0d R beats dropped after the reset",
                          found, drops, required), found + drops >= required);
    reg_read(REG_CNT_RSP_DROPPED, value);
    expect_true($sformatf("CNT_RSP_DROPPED %0d counts the records", value), value >= found + 1);
  endtask

  // LANE_RSP_LOW AND DMR_MISMATCH
  // One lane holds RREADY low for a while, so every R beat presented to it then names it. A
  // lane is then retired, and an AR upset in one of the two remaining lanes is a DMR mismatch,
  // which holds and rolls back.
  task automatic ev_force_rready(input int lane, input logic low);
    case (lane)
      0: if (low) force g_lane[0].u_core.rready_o = 1'b0; else release g_lane[0].u_core.rready_o;
      1: if (low) force g_lane[1].u_core.rready_o = 1'b0; else release g_lane[1].u_core.rready_o;
      default: if (low) force g_lane[2].u_core.rready_o = 1'b0; else release g_lane[2].u_core.rready_o;
    endcase
  endtask

  task automatic test_evlog_dmr_rsp_low();
    int lane;
    int retired;
    int upset_lane;
    int unsigned beats;
    int unsigned rollbacks;
    int unsigned upset_at;
    int unsigned head;
    int unsigned wraps;
    int unsigned drops;
    logic [2:0] mask;
    void'($urandom(seed));
    ev_start(200, 110);

    // LANE_RSP_LOW
    lane = $urandom % 3;
    beats = 0;
    // RREADY low breaks AXI at the lane's own port on purpose, so its checker is cleared then
    @(negedge clk);
    lane_unchecked[lane] = 1'b1;
    ev_force_rready(lane, 1'b1);
    repeat (600) begin
      @(posedge clk);
      if (lane_rvalid_o[lane]) begin
        beats++;
        ev_expect(EVT_LANE_RSP_LOW, lane, cycle - 8, cycle + 12, "R beat with RREADY low");
        ev_expect_strike(lane, 5, cycle - 8, cycle + 16, "strike for RREADY low");
        ev_resync_lane = lane;
      end
      @(negedge clk);
    end
    ev_force_rready(lane, 1'b0);
    @(negedge clk);
    lane_unchecked[lane] = 1'b0;
    expect_true($sformatf("R beats presented to lane %0d with RREADY low (%0d)", lane, beats),
                beats != 0);
    ev_expect_counter("CNT_LANE_RSP", REG_CNT_LANE_RSP, beats);

    // DMR_MISMATCH
    retired = $urandom % 3;
    mask = 3'b111 & ~(3'b001 << retired);
    ev_expect(EVT_LANE_RETIRED, retired, cycle, cycle + 20, "lane retired by software");
    retire_lanes(mask);
    upset_lane = (retired + 1 + $urandom % 2) % 3;
    checked_lanes[upset_lane] = 1'b0;
    repeat (400) @(negedge clk);
    rollbacks = seq_rollbacks;
    upset_at = cycle;
    case (upset_lane)
      0: g_lane[0].u_upset.beat_upset(UPSET_FLIP, CHAN_AR, g_lane[0].u_core.lane_cycle + 20,
                                      AXI_DATA_W'(48'h40));
      1: g_lane[1].u_upset.beat_upset(UPSET_FLIP, CHAN_AR, g_lane[1].u_core.lane_cycle + 20,
                                      AXI_DATA_W'(48'h40));
      default: g_lane[2].u_upset.beat_upset(UPSET_FLIP, CHAN_AR, g_lane[2].u_core.lane_cycle + 20,
                                            AXI_DATA_W'(48'h40));
    endcase
    while (seq_rollbacks == rollbacks && cycle < upset_at + 40_000) @(negedge clk);
    expect_equal("rollbacks after a DMR mismatch", 64'(seq_rollbacks - rollbacks), 1);
    ev_expect(EVT_DMR_MISMATCH, -1, upset_at, cycle, "AR of one lane in DMR");
    ev_expect_counter("CNT_NO_MAJORITY counts the DMR mismatch", REG_CNT_NO_MAJORITY, 1);
    finish_traffic(mask);
    ev_ring_state(head, wraps, drops);
    expect_equal("RING_WRAPS", 64'(wraps), 0);
    expect_equal("RING_DROPS", 64'(drops), 0);
    ev_check_ring(0, head, 1'b0, -1);
    ev_expect_all_matched();
  endtask

  // LANE_RSP_LOW ON EVERY LANE
  // Each lane in turn holds RREADY low and then BREADY low, so R and B beats presented then name
  // that lane and strike it.
  task automatic ev_force_bready(input int lane, input logic low);
    case (lane)
      0: if (low) force g_lane[0].u_core.bready_o = 1'b0; else release g_lane[0].u_core.bready_o;
      1: if (low) force g_lane[1].u_core.bready_o = 1'b0; else release g_lane[1].u_core.bready_o;
      default: if (low) force g_lane[2].u_core.bready_o = 1'b0; else release g_lane[2].u_core.bready_o;
    endcase
  endtask

  task automatic test_evlog_rsp_low_lanes();
    int unsigned beats;
    int unsigned total;
    int unsigned head;
    int unsigned wraps;
    int unsigned drops;
    logic        shown;
    void'($urandom(seed));
    ev_start(600, 110);
    total = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int unsigned channel = 0; channel < 2; channel++) begin
        beats = 0;
        // A low READY breaks AXI at the lane's own port on purpose, so its checker is cleared then
        @(negedge clk);
        lane_unchecked[lane] = 1'b1;
        if (channel == 0) ev_force_rready(lane, 1'b1);
        else ev_force_bready(lane, 1'b1);
        // At most 20 beats each, so the records of all six windows fit in the ring
        for (int unsigned waited = 0; waited < 2000 && beats < 20; waited++) begin
          @(posedge clk);
          shown = channel == 0 ? lane_rvalid_o[lane] : lane_bvalid_o[lane];
          if (shown) begin
            beats++;
            ev_expect(EVT_LANE_RSP_LOW, lane, cycle - 8, cycle + 12, "beat with READY low");
            ev_expect_strike(lane, 5, cycle - 8, cycle + 16, "strike for READY low");
            ev_resync_lane = lane;
          end
          @(negedge clk);
        end
        if (channel == 0) ev_force_rready(lane, 1'b0);
        else ev_force_bready(lane, 1'b0);
        @(negedge clk);
        lane_unchecked[lane] = 1'b0;
        expect_true($sformatf("%s beats presented to lane %0d with READY low (%0d)",
                              channel == 0 ? "R" : "B", lane, beats), beats != 0);
        total += beats;
        repeat (400) @(negedge clk);
      end
    end
    ev_expect_counter("CNT_LANE_RSP", REG_CNT_LANE_RSP, total);
    finish_traffic(3'b111);
    ev_ring_state(head, wraps, drops);
    expect_equal("RING_WRAPS", 64'(wraps), 0);
    expect_equal("RING_DROPS", 64'(drops), 0);
    ev_check_ring(0, head, 1'b0, -1);
    ev_expect_all_matched();
  endtask

  // LANE_RESET
  // One lane stops answering in the state step of a requested checkpoint, so it misses the step,
  // is reset inside the sequence and loaded from the spare slot.
  task automatic ev_silence_state(input int lane, input logic silent);
    case (lane)
      0: if (silent) force g_lane[0].u_core.state_rsp_valid_o = 1'b0;
         else release g_lane[0].u_core.state_rsp_valid_o;
      1: if (silent) force g_lane[1].u_core.state_rsp_valid_o = 1'b0;
         else release g_lane[1].u_core.state_rsp_valid_o;
      default: if (silent) force g_lane[2].u_core.state_rsp_valid_o = 1'b0;
               else release g_lane[2].u_core.state_rsp_valid_o;
    endcase
  endtask

  task automatic test_evlog_lane_reset();
    int lane;
    int unsigned commits;
    int unsigned silent_from;
    int unsigned head;
    int unsigned wraps;
    int unsigned drops;
    void'($urandom(seed));
    ev_start(200, 110);
    lane = $urandom % 3;
    commits = seq_commits;
    request_sequence(SEQ_CMD_CHECKPOINT_BIT);
    wait_state_request(STATE_READ, 40_000);
    repeat ($urandom % 200) @(negedge clk);
    ev_silence_state(lane, 1'b1);
    silent_from = cycle;
    wait (lane_reset_o[lane] || cycle > silent_from + 40_000);
    ev_silence_state(lane, 1'b0);
    expect_true($sformatf("lane %0d reset after it fell silent", lane), lane_reset_o[lane]);
    while (seq_commits == commits && cycle < silent_from + 60_000) @(negedge clk);
    expect_true("checkpoint committed after the lane reset", seq_commits != commits);
    expect_equal("lane reset inside the checkpoint", 64'(seq_last_reset), 64'(3'b001 << lane));
    ev_expect_counter("CNT_LANE_RESET", REG_CNT_LANE_RESET, 1);
    ev_expect_strike(lane, 4, silent_from, cycle, "strike for the missed step");
    finish_traffic(3'b111);
    expect_lockstep(3'b111);
    ev_ring_state(head, wraps, drops);
    expect_equal("RING_WRAPS", 64'(wraps), 0);
    expect_equal("RING_DROPS", 64'(drops), 0);
    ev_check_ring(0, head, 1'b0, -1);
    ev_expect_all_matched();
  endtask

  // LOG_OVERFLOW
  // With the high-water mark at 256 and the timer off, no checkpoint empties the log, so the
  // 257th logged row of the epoch finds it full. Every single-beat store logs one entry.
  task automatic test_evlog_log_overflow();
    int unsigned op;
    logic [APB_DATA_W-1:0] value;
    logic [AXI_ADDR_W-1:0] row;
    int unsigned head;
    int unsigned wraps;
    int unsigned drops;
    profile = PROFILE_SCRIPT;
    op = 0;
    script_op(op++, OP_DELAY, 0, 0, 0, 0, 16'd200);
    for (int unsigned i = 0; i < UNDO_ENTRIES + 20; i++) begin
      script_op(op++, OP_NC_STORE, 4'(i % 16),
                EV_STORE_AREA + AXI_ADDR_W'((i % EV_STORE_ROWS) * ROW_BYTES + (i / EV_STORE_ROWS % 4) * 16),
                8'd0, 3'd4, 0);
      script_op(op++, OP_DELAY, 0, 0, 0, 0, 16'd4);
    end
    ev_clear();
    ev_on = 1'b1;
    power_on_reset(10);
    configure_after_reset();
    reg_write(REG_LOG_HIGH_WATER, APB_DATA_W'(UNDO_ENTRIES));
    reg_write(REG_CKPT_INTERVAL, 32'd0);
    wait_running(3'b111);
    reg_write(REG_SCRUB_INTERVAL, 32'hffff);
    wait_retired(3'b111, op, 200_000);
    repeat (200) @(negedge clk);
    reg_read(REG_SEQ_STATUS, value);
    expect_true("SEQ_STATUS epoch unrecoverable after the overflow", value[SEQ_STATUS_UNRECOVERABLE_BIT]);
    expect_equal("sequences after the boot", 64'(seq_commits), 1);

    // Store i goes to its own offset, so the first row that finds the log full is that of
    // store 256
    row = (EV_STORE_AREA - SRAM_BASE) + AXI_ADDR_W'((UNDO_ENTRIES % EV_STORE_ROWS) * ROW_BYTES);
    ev_expect(EVT_LOG_OVERFLOW, -1, ev_time_zero, cycle, "first row that finds the log full");
    ev_last_addr(row);
    ev_last_addr(row + SRAM_BASE);
    request_sequence(SEQ_CMD_CHECKPOINT_BIT);
    wait_sequences(1, 60_000);
    reg_read(REG_SEQ_STATUS, value);
    expect_true("SEQ_STATUS recoverable after the commit", !value[SEQ_STATUS_UNRECOVERABLE_BIT]);
    finish_traffic(3'b111);
    ev_ring_state(head, wraps, drops);
    expect_equal("RING_WRAPS", 64'(wraps), 0);
    expect_equal("RING_DROPS", 64'(drops), 0);
    ev_check_ring(0, head, 1'b0, -1);
    ev_expect_all_matched();
  endtask

  // Records of one event code among those written since the power-on reset
  task automatic ev_find_records(input logic [4:0] code, output int unsigned found,
                                output logic [AXI_ADDR_W-1:0] addr,
                                output logic [ECC_SYND_W-1:0] syndrome);
    ev_record_t record;
    logic uncorrectable;
    logic [APB_DATA_W-1:0] head;
    logic [APB_DATA_W-1:0] wraps;
    found = 0;
    addr = '0;
    syndrome = '0;
    reg_read(REG_RING_HEAD, head);
    reg_read(REG_RING_WRAPS, wraps);
    expect_equal("RING_WRAPS", 64'(wraps), 0);
    for (int unsigned index = 0; index < head; index++) begin
      ev_ring_read(index, record, uncorrectable);
      expect_true($sformatf("record %0d correctable", index), !uncorrectable);
      if (record.code != code) continue;
      if (found == 0) begin
        addr = record.addr;
        syndrome = record.syndrome;
      end
      found++;
    end
  endtask

  // HELD_B_ERROR
  // With one lane retired, device writes are held until a commit and then drain with egress ID
  // bit 4 set. The interconnect answers half of the device writes with SLVERR, and each held
  // write answered so names its address.
  logic ev_held_on;
  logic [AXI_ADDR_W-1:0] ev_held_addr[AXI_IDS][$];
  int unsigned ev_held_errors;

  initial begin
    ev_held_on = 1'b0;
    ev_held_errors = 0;
  end

  always @(posedge clk) begin
    if (ev_held_on && m_awvalid_o && m_awready_i && m_awid_o[EGRESS_ID_W-1])
      ev_held_addr[m_awid_o[AXI_ID_W-1:0]].push_back(m_awaddr_o);
    if (ev_held_on && m_bvalid_i && m_bready_o && m_bid_i[EGRESS_ID_W-1] &&
        ev_held_addr[m_bid_i[AXI_ID_W-1:0]].size() != 0) begin
      logic [AXI_ADDR_W-1:0] addr;
      addr = ev_held_addr[m_bid_i[AXI_ID_W-1:0]].pop_front();
      if (m_bresp_i != RESP_OKAY) begin
        ev_held_errors++;
        ev_expect(EVT_HELD_B_ERROR, -1, cycle - 2, cycle + 10, "held write answered with an error");
        ev_last_addr(addr);
      end
    end
  end

  task automatic test_evlog_held_b_error();
    int unsigned op;
    int retired;
    logic [2:0] mask;
    int unsigned commits;
    int unsigned head;
    int unsigned wraps;
    int unsigned drops;
    void'($urandom(seed));
    profile = PROFILE_SCRIPT;
    slverr_percent = 50;
    op = 0;
    script_op(op++, OP_DELAY, 0, 0, 0, 0, 16'd200);
    for (int unsigned i = 0; i < 120; i++) begin
      if (i % 3 == 0)
        script_op(op++, OP_DEV_STORE, 4'(i % 16), DEV_BASE + 48'h200 + AXI_ADDR_W'((i % 32) * 8),
                  0, 3'd3, 0);
      else
        script_op(op++, OP_NC_STORE, 4'(i % 16), EV_STORE_AREA + AXI_ADDR_W'((i % EV_STORE_ROWS) * ROW_BYTES),
                  8'd0, 3'd4, 0);
      script_op(op++, OP_DELAY, 0, 0, 0, 0, 16'd100);
    end
    ev_clear();
    ev_on = 1'b1;
    ev_output_on = 1'b1;
    start_system(3'b111);
    reg_write(REG_SCRUB_INTERVAL, 32'hffff);
    repeat (3000) @(negedge clk);

    retired = $urandom % 3;
    mask = 3'b111 & ~(3'b001 << retired);
    ev_held_on = 1'b1;
    ev_expect(EVT_LANE_RETIRED, retired, cycle, cycle + 20, "lane retired by software");
    retire_lanes(mask);
    repeat (6000) @(negedge clk);
    commits = seq_commits;
    request_sequence(SEQ_CMD_CHECKPOINT_BIT);
    while (seq_commits == commits && cycle < cycle_limit - 100_000) @(negedge clk);
    expect_true("checkpoint committed the held writes", seq_commits != commits);
    wait_done(mask, 200);
    request_sequence(SEQ_CMD_CHECKPOINT_BIT);
    wait_sequences(1, 60_000);
    wait_held_drained(40_000);

    // A device write answered with SLVERR does not land in the interconnect model, so the
    // single-release check does not apply here
    expect_lanes_agree();
    ev_held_on = 1'b0;
    expect_true($sformatf("held writes answered with an error (%0d)", ev_held_errors),
                ev_held_errors != 0);
    ev_expect_counter("CNT_HELD_B_ERROR", REG_CNT_HELD_B_ERROR, ev_held_errors);
    ev_ring_state(head, wraps, drops);
    expect_equal("RING_WRAPS", 64'(wraps), 0);
    expect_equal("RING_DROPS", 64'(drops), 0);
    ev_check_ring(0, head, 1'b0, -1);
    ev_expect_all_matched();
  endtask

  // WDT_TIMEOUT
  // Every heartbeat is frozen at one lane-relative cycle, so every lane in the vote mask times
  // out in one cycle, h + WDT_TIMEOUT + 2 with h the common cycle of the last change. That names
  // no lane: the record carries lane 0 and the rollback it asks for follows.
  int unsigned ev_beat_change[LANES];
  logic [HEARTBEAT_W-1:0] ev_beat_last[LANES];

  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_heartbeat_i[lane] != ev_beat_last[lane]) ev_beat_change[lane] <= cycle;
      ev_beat_last[lane] <= lane_heartbeat_i[lane];
    end
  end

  task automatic test_evlog_wdt_timeout();
    int unsigned timeout;
    int unsigned rollbacks;
    int unsigned at;
    int unsigned changed;
    int unsigned struck;
    int unsigned halt_at;
    int unsigned head;
    int unsigned wraps;
    int unsigned drops;
    int found;
    void'($urandom(seed));
    ev_start(150, 30);
    timeout = 300 + $urandom % 400;
    reg_write(REG_WDT_TIMEOUT, APB_DATA_W'(timeout));
    repeat (200 + $urandom % 200) @(negedge clk);
    rollbacks = seq_rollbacks;

    // Frozen at lane-relative cycle at in every lane
    at = cycle + 8;
    fork
      begin
        while (cycle < at + 32'(offset_of[0])) @(negedge clk);
        freeze_heartbeat(0);
      end
      begin
        while (cycle < at + 32'(offset_of[1])) @(negedge clk);
        freeze_heartbeat(1);
      end
      begin
        while (cycle < at + 32'(offset_of[2])) @(negedge clk);
        freeze_heartbeat(2);
      end
    join
    @(negedge clk);
    changed = ev_beat_change[0] - 32'(offset_of[0]);
    for (int lane = 1; lane < LANES; lane++)
      expect_equal($sformatf("lane %0d heartbeat last changed at the lane-relative cycle of lane 0",
                             lane), 64'(ev_beat_change[lane] - 32'(offset_of[lane])),
                   64'(changed));
    changed += 32'(skew_of(lane_offset, 3'b111));
    struck = changed + timeout + 2;
    while ((lane_halt_o & 3'b111) == '0 && cycle < struck + 20_000) @(negedge clk);
    halt_at = cycle;
    expect_true("halt after every heartbeat stopped", (lane_halt_o & 3'b111) != '0);
    expect_true($sformatf("halt at %0d not before the timeout in %0d", halt_at, struck),
                halt_at > struck);

    // The timeout is turned off while the lanes are halted, so it is taken before the restart
    reg_write(REG_WDT_TIMEOUT, 32'd0);
    thaw_heartbeats();
    while (seq_rollbacks == rollbacks && cycle < halt_at + 40_000) @(negedge clk);
    expect_equal("rollbacks after the timeout of every lane", 64'(seq_rollbacks - rollbacks), 1);
    cv_ref_pkg::cv_ref_dpi_evlog_wdt_timeout(ev_model, longint'(changed), timeout);
    ev_mirror(EVT_WDT_TIMEOUT, 0, struck, struck, "every lane timed out");
    finish_traffic(3'b111);
    ev_expect_counter("CNT_WDT_TIMEOUT", REG_CNT_WDT_TIMEOUT, 1);
    ev_expect_counter("CNT_ROLLBACK", REG_CNT_ROLLBACK, 1);
    for (int lane = 0; lane < LANES; lane++)
      ev_expect_counter($sformatf("CNT_STRIKE_LANE%0d", lane),
                        REG_CNT_STRIKE_LANE0 + APB_ADDR_W'(4 * lane), 0);

    // RING
    ev_ring_state(head, wraps, drops);
    expect_equal("RING_WRAPS", 64'(wraps), 0);
    expect_equal("RING_DROPS", 64'(drops), 0);
    ev_check_ring(0, head, 1'b1, -1);
    ev_expect_all_matched();
    found = -1;
    foreach (ev_ring[i]) if (ev_ring[i].code == EVT_WDT_TIMEOUT) found = i;
    expect_true("WDT_TIMEOUT record read from the ring", found >= 0);
    if (found >= 0) begin
      expect_equal("WDT_TIMEOUT record lane", 64'(ev_ring[found].lane), 0);
      expect_equal("WDT_TIMEOUT record timestamp, TIME of h + WDT_TIMEOUT + 2",
                   64'(ev_ring[found].stamp), 64'(ev_time_lo(struck)));
      expect_true("ROLLBACK record after the WDT_TIMEOUT record",
                  found + 1 < ev_ring.size() && ev_ring[found+1].code == EVT_ROLLBACK);
    end
  endtask

  task automatic run_evlog_test(input string name, output logic found);
    found = 1'b1;
    case (name)
      "evlog_selftest": test_evlog_selftest();
      "evlog_clear_race": test_evlog_clear_race();
      "evlog_ring_wrap": test_evlog_ring_wrap();
      "evlog_drop_burst": test_evlog_drop_burst();
      "evlog_ring_upset": test_evlog_ring_upset();
      "evlog_reset_por": test_evlog_reset(1'b1);
      "evlog_reset_sup": test_evlog_reset(1'b0);
      "evlog_time_pair": test_evlog_time_pair();
      "evlog_sup_reset_sweep": test_evlog_sup_reset_sweep();
      "evlog_inject_refusals": test_evlog_inject_refusals();
      "evlog_event_types": test_evlog_event_types();
      "evlog_dropped_rsp": begin
        device_latency = 200;
        test_evlog_dropped_rsp();
      end
      "evlog_dmr_rsp_low": test_evlog_dmr_rsp_low();
      "evlog_rsp_low_lanes": test_evlog_rsp_low_lanes();
      "evlog_lane_reset": test_evlog_lane_reset();
      "evlog_log_overflow": test_evlog_log_overflow();
      "evlog_held_b_error": test_evlog_held_b_error();
      "evlog_wdt_timeout": test_evlog_wdt_timeout();
      "evlog_patrol": begin
        cycle_limit = 800_000;
        test_evlog_patrol();
      end
      default: found = 1'b0;
    endcase
  endtask
