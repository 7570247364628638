module cv_axi_fabric
  import cv_pkg::*;
#(
    parameter logic [AXI_ADDR_W-1:0] SRAM_BASE = 48'h0000_8000_0000,
    parameter logic [AXI_ADDR_W-1:0] DEV_BASE = 48'h0000_1000_0000,
    parameter int unsigned DEV_BYTES = 64 * 1024
) (
    input logic clk,
    input logic rst_ni,
    input logic [63:0] seed_i,
    input logic [15:0] latency_i,
    input logic [15:0] jitter_i,
    input logic [15:0] device_latency_i,  // extra cycles for the device region
    input logic [7:0] stall_percent_i,
    input logic [7:0] slverr_percent_i,
    input logic [2:0] freeze_i,  // READY low on AW, W, AR
    input logic b_hold_i,  // no new B from a write while set
    input logic stray_b_i,  // present one B with nothing open, ID stray_id, at the next free cycle
    output logic stray_b_o,  // the B on the port is the stray one
    output logic landed_valid_o,  // one landed beat, oldest first
    output logic [AXI_ADDR_W-1:0] landed_addr_o,
    output logic [AXI_DATA_W-1:0] landed_data_o,  // the whole beat after the write

    input logic m_awvalid_o,
    output logic m_awready_i,
    input logic [EGRESS_ID_W-1:0] m_awid_o,
    input logic [AXI_ADDR_W-1:0] m_awaddr_o,
    input logic [AXI_LEN_W-1:0] m_awlen_o,
    input logic [AXI_SIZE_W-1:0] m_awsize_o,
    input logic [AXI_BURST_W-1:0] m_awburst_o,
    input logic m_wvalid_o,
    output logic m_wready_i,
    input logic [AXI_DATA_W-1:0] m_wdata_o,
    input logic [AXI_STRB_W-1:0] m_wstrb_o,
    input logic m_wlast_o,
    output logic m_bvalid_i,
    input logic m_bready_o,
    output logic [EGRESS_ID_W-1:0] m_bid_i,
    output logic [AXI_RESP_W-1:0] m_bresp_i,
    input logic m_arvalid_o,
    output logic m_arready_i,
    input logic [EGRESS_ID_W-1:0] m_arid_o,
    input logic [AXI_ADDR_W-1:0] m_araddr_o,
    input logic [AXI_LEN_W-1:0] m_arlen_o,
    input logic [AXI_SIZE_W-1:0] m_arsize_o,
    input logic [AXI_BURST_W-1:0] m_arburst_o,
    output logic m_rvalid_i,
    input logic m_rready_o,
    output logic [EGRESS_ID_W-1:0] m_rid_i,
    output logic [AXI_DATA_W-1:0] m_rdata_i,
    output logic [AXI_RESP_W-1:0] m_rresp_i,
    output logic m_rlast_i,

    output logic [31:0] checks_o,
    output logic [31:0] errors_o
);

  // MIXING FUNCTIONS
  function automatic logic [63:0] mix64(input logic [63:0] value);
    logic [63:0] z;
    z = value + 64'h9e37_79b9_7f4a_7c15;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return z ^ (z >> 31);
  endfunction

  logic [63:0] random_state;

  function automatic logic [63:0] next_random();
    random_state = random_state + 64'h9e37_79b9_7f4a_7c15;
    return mix64(random_state);
  endfunction

  function automatic logic [AXI_DATA_W-1:0] memory_init(input logic [AXI_ADDR_W-5:0] key);
    return {mix64({16'h0, key, 4'h1}), mix64({16'h0, key, 4'h2})};
  endfunction

  function automatic logic is_device(input logic [AXI_ADDR_W-1:0] addr);
    return addr >= DEV_BASE && addr < DEV_BASE + AXI_ADDR_W'(DEV_BYTES);
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] beat_address(input logic [AXI_ADDR_W-1:0] start,
                                                         input logic [AXI_LEN_W-1:0] len,
                                                         input logic [AXI_SIZE_W-1:0] size,
                                                         input logic [AXI_BURST_W-1:0] burst,
                                                         input int unsigned beat);
    logic [AXI_ADDR_W-1:0] bytes;
    logic [AXI_ADDR_W-1:0] aligned;
    logic [AXI_ADDR_W-1:0] span;
    logic [AXI_ADDR_W-1:0] base;
    bytes   = AXI_ADDR_W'(1) << size;
    aligned = start & ~(bytes - 1);
    if (burst == BURST_FIXED || beat == 0) return start;
    if (burst == BURST_INCR) return aligned + AXI_ADDR_W'(beat) * bytes;
    span = (AXI_ADDR_W'(len) + 1) * bytes;
    base = start & ~(span - 1);
    return base + ((aligned - base + AXI_ADDR_W'(beat) * bytes) & (span - 1));
  endfunction

  // STORAGE AND COUNTERS
  logic [AXI_DATA_W-1:0] memory[logic [AXI_ADDR_W-5:0]];
  int unsigned device_write_count[logic [AXI_ADDR_W-5:0]];  // beats with a byte written
  int unsigned serial_seen[int unsigned];
  int unsigned checks;
  int unsigned errors;
  int unsigned reads_accepted;
  int unsigned writes_accepted;
  int unsigned device_beats;
  int unsigned null_beats;
  int unsigned strays_sent;
  int unsigned cycle;
  logic b_stray;

  // TEST HOOKS
  typedef struct {
    logic [AXI_ADDR_W-1:0] low;
    logic [AXI_ADDR_W-1:0] high;
    logic write;
    logic [AXI_RESP_W-1:0] resp;
  } error_range_t;

  typedef struct {
    logic [AXI_ADDR_W-1:0] low;
    logic [AXI_ADDR_W-1:0] high;
  } hold_range_t;

  int write_latency;  // B latency in place of latency_i when not negative
  int latency_override;  // +fabric_latency=N, in place of latency_i when not negative
  int error_percent;  // transactions answered SLVERR or DECERR, half each
  logic [EGRESS_ID_W-1:0] stray_id;  // ID of the B sent on stray_b_i
  error_range_t error_ranges[$];
  hold_range_t hold_ranges[$];

  // WRITE LEDGER
  typedef struct {
    int unsigned cycle;
    logic [EGRESS_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic [AXI_RESP_W-1:0] resp;
    int unsigned serial;  // 0 outside the device region
  } landed_t;

  landed_t ledger[$];

  initial begin
    checks = 0;
    errors = 0;
    reads_accepted = 0;
    writes_accepted = 0;
    device_beats = 0;
    null_beats = 0;
    strays_sent = 0;
    write_latency = -1;
    error_percent = 0;
    if (!$value$plusargs("fabric_latency=%d", latency_override)) latency_override = -1;
    stray_id = 5'h1f;
  end

  function automatic void set_write_latency(input int cycles);
    write_latency = cycles;
  endfunction

  function automatic void set_random_errors(input int percent);
    error_percent = percent;
  endfunction

  // Reads or writes starting in [low, high] are answered with resp instead of OKAY.
  function automatic void add_error_range(input logic [AXI_ADDR_W-1:0] low,
                                          input logic [AXI_ADDR_W-1:0] high, input logic write,
                                          input logic [AXI_RESP_W-1:0] resp);
    error_ranges.push_back('{low: low, high: high, write: write, resp: resp});
  endfunction

  function automatic void clear_error_ranges();
    error_ranges.delete();
  endfunction

  // The B of a write starting in [low, high] stays back until the ranges are cleared.
  function automatic void add_b_hold_range(input logic [AXI_ADDR_W-1:0] low,
                                           input logic [AXI_ADDR_W-1:0] high);
    hold_ranges.push_back('{low: low, high: high});
  endfunction

  function automatic void clear_b_hold_ranges();
    hold_ranges.delete();
  endfunction

  function automatic logic b_held(input logic [AXI_ADDR_W-1:0] addr);
    foreach (hold_ranges[index])
      if (addr >= hold_ranges[index].low && addr <= hold_ranges[index].high) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int unsigned held_b_count();
    int unsigned count;
    count = 0;
    foreach (b_jobs[index]) if (b_held(b_jobs[index].addr)) count++;
    return count;
  endfunction

  function automatic logic [AXI_RESP_W-1:0] chosen_resp(input logic [AXI_ADDR_W-1:0] addr,
                                                        input logic write);
    foreach (error_ranges[index])
      if (error_ranges[index].write == write && addr >= error_ranges[index].low &&
          addr <= error_ranges[index].high)
        return error_ranges[index].resp;
    return RESP_OKAY;
  endfunction

  // Device beats that landed more than once, by serial
  function automatic int unsigned ledger_repeats();
    int unsigned count;
    count = 0;
    foreach (serial_seen[serial]) if (serial_seen[serial] > 1) count++;
    return count;
  endfunction

  // Serials acknowledged to a lane that never landed
  function automatic int unsigned ledger_lost(input bit acked[int unsigned]);
    int unsigned count;
    count = 0;
    foreach (acked[serial]) if (!serial_seen.exists(serial)) count++;
    return count;
  endfunction

  // Writes from the hold buffer (egress ID bit 4) leave in the order the lanes issued them, so
  // their serials rise in landing order. A rollback re-issues only writes that never landed.
  function automatic int unsigned ledger_order_errors();
    int unsigned count;
    int unsigned last;
    logic any;
    count = 0;
    any = 1'b0;
    foreach (ledger[index]) begin
      if (ledger[index].id[EGRESS_ID_W-1] && ledger[index].serial != 0) begin
        if (any && ledger[index].serial <= last) count++;
        last = ledger[index].serial;
        any  = 1'b1;
      end
    end
    return count;
  endfunction

  // Voted device writes still owed a B by the interconnect
  function automatic int unsigned voted_writes_open();
    int unsigned count;
    count = 0;
    foreach (aw_jobs[index]) if (!aw_jobs[index].id[EGRESS_ID_W-1]) count++;
    foreach (b_jobs[index]) if (!b_jobs[index].id[EGRESS_ID_W-1]) count++;
    if (b_valid && !b_stray && !b_id[EGRESS_ID_W-1]) count++;
    return count;
  endfunction

  // Number of landed device beats that carry serial
  function automatic int unsigned ledger_landings(input int unsigned serial);
    return serial_seen.exists(serial) ? serial_seen[serial] : 0;
  endfunction

  // TRANSACTION QUEUES
  typedef struct {
    logic [EGRESS_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0] len;
    logic [AXI_SIZE_W-1:0] size;
    logic [AXI_BURST_W-1:0] burst;
    int unsigned beat;
    int unsigned ready_at;
    logic [AXI_RESP_W-1:0] resp;
  } job_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
  } w_beat_t;

  job_t aw_jobs[$];
  w_beat_t w_beats[$];

  // Several beats can land in one cycle, so they are reported one a cycle
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_DATA_W-1:0] data;
  } landing_t;

  landing_t landings[$];
  logic landed_valid;
  landing_t landed;
  job_t b_jobs[$];
  job_t r_jobs[$];

  logic b_valid;
  logic [EGRESS_ID_W-1:0] b_id;
  logic [AXI_RESP_W-1:0] b_resp;
  logic r_valid;
  logic [EGRESS_ID_W-1:0] r_id;
  logic [AXI_DATA_W-1:0] r_data;
  logic [AXI_RESP_W-1:0] r_resp;
  logic r_last;
  logic aw_ready;
  logic w_ready;
  logic ar_ready;

  function automatic int unsigned response_time(input logic [AXI_ADDR_W-1:0] addr,
                                               input logic write);
    int unsigned extra;
    int unsigned base;
    extra = 0;
    if (jitter_i != 0) extra = int'(next_random() % (64'(jitter_i) + 1));
    base = latency_override >= 0 ? 32'(latency_override) : 32'(latency_i);
    if (write && write_latency >= 0) base = 32'(write_latency);
    return cycle + base + extra + (is_device(addr) ? 32'(device_latency_i) : 0);
  endfunction

  function automatic logic [AXI_RESP_W-1:0] draw_resp(input logic [AXI_ADDR_W-1:0] addr,
                                                      input logic write);
    logic [AXI_RESP_W-1:0] resp;
    logic [63:0] pick;
    resp = chosen_resp(addr, write);
    if (resp != RESP_OKAY) return resp;
    if (error_percent != 0) begin
      pick = next_random();
      if (pick % 100 < 64'(error_percent)) begin
        pick = next_random();
        return pick[0] ? RESP_DECERR : RESP_SLVERR;
      end
    end
    if (slverr_percent_i == 0) return RESP_OKAY;
    return (next_random() % 100 < 64'(slverr_percent_i)) ? RESP_SLVERR : RESP_OKAY;
  endfunction

  // WRITE COMPLETION
  function automatic void apply_beat(input job_t job, input w_beat_t beat);
    logic [AXI_ADDR_W-1:0] at;
    logic [AXI_ADDR_W-5:0] key;
    logic [AXI_DATA_W-1:0] word;
    int first;
    at  = beat_address(job.addr, job.len, job.size, job.burst, job.beat);
    key = at[AXI_ADDR_W-1:4];

    checks++;
    if (beat.last != (job.beat == int'(job.len))) begin
      errors++;
      $display("FABRIC cycle=%0d WLAST=%0d on beat %0d of len %0d id=%0d addr=%h", cycle,
               beat.last, job.beat, job.len, job.id, job.addr);
    end
    if (beat.strb == '0) begin
      null_beats++;
      return;
    end
    ledger.push_back('{cycle: cycle, id: job.id, addr: at, data: beat.data, strb: beat.strb,
                       resp: job.resp, serial: 0});
    if (job.resp != RESP_OKAY) return;

    word = memory.exists(key) ? memory[key] : memory_init(key);
    for (int b = 0; b < AXI_STRB_W; b++) if (beat.strb[b]) word[b*8+:8] = beat.data[b*8+:8];
    memory[key] = word;
    landings.push_back('{addr: at, data: word});

    // Each device beat carries a serial in its lowest written word, so a second copy shows
    if (is_device(at)) begin
      int unsigned serial;
      device_beats++;
      device_write_count[key] = device_write_count.exists(key) ? device_write_count[key] + 1 : 1;
      first = 0;
      while (first < AXI_STRB_W && !beat.strb[first]) first++;
      serial = beat.data[first*8+:32];
      ledger[$].serial = serial;
      serial_seen[serial] = serial_seen.exists(serial) ? serial_seen[serial] + 1 : 1;
      if (serial_seen[serial] > 1) begin
        errors++;
        $display("FABRIC cycle=%0d device write serial %0d released %0d times addr=%h", cycle,
                 serial, serial_seen[serial], at);
      end
    end
  endfunction

  // RESPONSE PICK
  // Oldest job per ID that is due; one of them is chosen at random so IDs overtake each other.
  function automatic int pick(ref job_t jobs[$]);
    int candidates[$];
    logic [AXI_IDS*2-1:0] seen;
    seen = '0;
    for (int index = 0; index < jobs.size(); index++) begin
      if (!seen[jobs[index].id]) begin
        seen[jobs[index].id] = 1'b1;
        if (jobs[index].ready_at <= cycle) candidates.push_back(index);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[next_random()%candidates.size()];
  endfunction

  // As pick, but a held write is never chosen and keeps younger writes of its ID back.
  function automatic int pick_b();
    int candidates[$];
    logic [AXI_IDS*2-1:0] seen;
    seen = '0;
    for (int index = 0; index < b_jobs.size(); index++) begin
      if (!seen[b_jobs[index].id]) begin
        seen[b_jobs[index].id] = 1'b1;
        if (b_jobs[index].ready_at <= cycle && !b_held(b_jobs[index].addr))
          candidates.push_back(index);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[next_random()%candidates.size()];
  endfunction

  // CYCLE
  always @(posedge clk) begin
    if (!rst_ni) begin
      aw_jobs.delete();
      w_beats.delete();
      b_jobs.delete();
      r_jobs.delete();
      b_valid = 1'b0;
      b_stray = 1'b0;
      r_valid = 1'b0;
      aw_ready = 1'b0;
      w_ready = 1'b0;
      ar_ready = 1'b0;
      b_id = '0;
      b_resp = '0;
      r_id = '0;
      r_data = '0;
      r_resp = '0;
      r_last = 1'b0;
      random_state = seed_i ^ 64'hfab1_c0de_0000_0001;
      cycle = 0;
      landed_valid = 1'b0;
    end else begin
      cycle++;
      landed_valid = 1'b0;

      // Handshakes of the cycle that just ended
      if (m_awvalid_o && aw_ready) begin
        job_t job;
        if (m_awid_o[EGRESS_ID_W-1]) begin
          checks++;
          if (voted_writes_open() != 0) begin
            errors++;
            $display("FABRIC cycle=%0d held write id=%0h addr=%h left while %0d voted writes wait for their B",
                     cycle, m_awid_o, m_awaddr_o, voted_writes_open());
          end
        end
        job = '{
            id: m_awid_o,
            addr: m_awaddr_o,
            len: m_awlen_o,
            size: m_awsize_o,
            burst: m_awburst_o,
            beat: 0,
            ready_at: 0,
            resp: draw_resp(m_awaddr_o, 1'b1)
        };
        aw_jobs.push_back(job);
        writes_accepted++;
      end
      if (m_wvalid_o && w_ready) w_beats.push_back('{m_wdata_o, m_wstrb_o, m_wlast_o});
      if (m_arvalid_o && ar_ready) begin
        job_t job;
        job = '{
            id: m_arid_o,
            addr: m_araddr_o,
            len: m_arlen_o,
            size: m_arsize_o,
            burst: m_arburst_o,
            beat: 0,
            ready_at: response_time(m_araddr_o, 1'b0),
            resp: draw_resp(m_araddr_o, 1'b0)
        };
        r_jobs.push_back(job);
        checks++;
        if (m_arid_o[EGRESS_ID_W-1]) begin
          errors++;
          $display("FABRIC cycle=%0d AR with egress ID bit 4 set id=%0h addr=%h", cycle, m_arid_o,
                   m_araddr_o);
        end
        reads_accepted++;
      end
      if (b_valid && m_bready_o) begin
        b_valid = 1'b0;
        b_stray = 1'b0;
      end
      if (r_valid && m_rready_o) r_valid = 1'b0;

      // W beats complete the oldest write in order; they may arrive before their AW
      while (aw_jobs.size() != 0 && w_beats.size() != 0) begin
        w_beat_t beat;
        beat = w_beats.pop_front();
        apply_beat(aw_jobs[0], beat);
        aw_jobs[0].beat++;
        if (aw_jobs[0].beat > int'(aw_jobs[0].len) || beat.last) begin
          job_t done;
          done = aw_jobs.pop_front();
          done.ready_at = response_time(done.addr, 1'b1);
          b_jobs.push_back(done);
        end
      end

      // B channel
      if (!b_valid && stray_b_i) begin
        b_valid = 1'b1;
        b_stray = 1'b1;
        b_id = stray_id;
        b_resp = RESP_OKAY;
        strays_sent++;
      end
      if (!b_valid && !b_hold_i) begin
        int index;
        index = pick_b();
        if (index >= 0) begin
          b_valid = 1'b1;
          b_id = b_jobs[index].id;
          b_resp = b_jobs[index].resp;
          b_jobs.delete(index);
        end
      end

      // R channel; beats of different IDs interleave
      if (!r_valid) begin
        int index;
        index = pick(r_jobs);
        if (index >= 0) begin
          logic [AXI_ADDR_W-1:0] at;
          logic [AXI_ADDR_W-5:0] key;
          job_t job;
          job = r_jobs[index];
          at = beat_address(job.addr, job.len, job.size, job.burst, job.beat);
          key = at[AXI_ADDR_W-1:4];
          r_valid = 1'b1;
          r_id = job.id;
          r_resp = job.resp;
          r_last = job.beat == int'(job.len);
          if (is_device(at))
            r_data = {
              32'(device_write_count.exists(key) ? device_write_count[key] : 0),
              mix64({16'h0, key, 4'h7}),
              32'(cycle)
            };
          else r_data = memory.exists(key) ? memory[key] : memory_init(key);
          if (r_last) r_jobs.delete(index);
          else r_jobs[index].beat++;
        end
      end

      if (landings.size() != 0) begin
        landed = landings.pop_front();
        landed_valid = 1'b1;
      end

      // Backpressure on every channel
      aw_ready = next_random() % 100 >= 64'(stall_percent_i);
      w_ready = next_random() % 100 >= 64'(stall_percent_i);
      ar_ready = next_random() % 100 >= 64'(stall_percent_i);
      aw_ready &= !freeze_i[0];
      w_ready &= !freeze_i[1];
      ar_ready &= !freeze_i[2];
    end

    m_awready_i <= aw_ready;
    m_wready_i <= w_ready;
    m_arready_i <= ar_ready;
    m_bvalid_i <= b_valid;
    stray_b_o <= b_stray;
    m_bid_i <= b_id;
    m_bresp_i <= b_resp;
    m_rvalid_i <= r_valid;
    m_rid_i <= r_id;
    m_rdata_i <= r_data;
    m_rresp_i <= r_resp;
    m_rlast_i <= r_last;
    landed_valid_o <= landed_valid;
    landed_addr_o <= landed.addr;
    landed_data_o <= landed.data;
    checks_o <= checks;
    errors_o <= errors;
  end

endmodule
