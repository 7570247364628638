  // REQUESTS INSIDE A SEQUENCE
  // A request is posted in one step of a checkpoint, a resync or a rollback. The ladder model is
  // told of it, and of the host sequence and its restart, and decides what follows.
  localparam int unsigned SEQREQ_WINDOW = 600;  // RECOVERY_WINDOW, so rollbacks may follow soon
  localparam int unsigned SEQREQ_FOLLOW = 1500;  // restart to the halt of a held request's sequence
  localparam int unsigned SEQREQ_LIMIT = 60_000;  // start of a host to its restart
  localparam int unsigned SEQREQ_TRIES = 6;  // hosts to aim at a step too short to wait for
  localparam int unsigned SEQREQ_SHORT = 8;  // steps this short are aimed at by their offset
  localparam int unsigned SEQREQ_APB_LEAD = 2;  // a write called at cycle n completes in n + 2
  localparam int unsigned SEQREQ_PHASES = 16;

  typedef enum int {
    HOST_CHECKPOINT = 0,
    HOST_RESYNC     = 1,
    HOST_LANE_RESET = 2,
    HOST_ROLLBACK   = 3
  } seqreq_host_e;

  typedef enum int {
    POST_CHECKPOINT = 0,
    POST_ROLLBACK   = 1,
    POST_ENABLE     = 2,
    POST_RETIRE     = 3
  } seqreq_post_e;

  typedef struct {
    logic [APB_DATA_W-1:0] checkpoint;
    logic [APB_DATA_W-1:0] resync;
    logic [APB_DATA_W-1:0] rollback;
    logic [APB_DATA_W-1:0] lane_reset;
    logic [APB_DATA_W-1:0] strike[LANES];
  } seqreq_counts_t;

  seq_phase_e seqreq_phase;
  int unsigned seqreq_entry[SEQREQ_PHASES];
  int unsigned seqreq_exit[SEQREQ_PHASES];
  int unsigned seqreq_offset[4][SEQREQ_PHASES];  // phase entry after the halt entry, by host
  int unsigned seqreq_length[4][SEQREQ_PHASES];
  logic [SEQREQ_PHASES-1:0] seqreq_known[4];
  int unsigned seqreq_posted_at;
  seq_phase_e seqreq_posted_phase;
  logic seqreq_recovering;
  int unsigned seqreq_busy_rise;
  int unsigned seqreq_strike_at[LANES];  // first STRIKE record of the watchdog since cleared
  logic seqreq_writes_done;  // every WRITE of the state or load step has gone to the first lane
  int unsigned seqreq_writes_at;
  int unsigned seqreq_after_writes[4][SEQREQ_PHASES];  // phase entry after the last WRITE
  logic seqreq_request_seen;  // the watchdog asked for a resync while a sequence was under way
  int unsigned seqreq_strikes[LANES];  // strikes the test has provoked
  int unsigned seqreq_host_closed;  // sequences closed before the host began
  int seqreq_retire_lane;
  logic seqreq_retire_taken;  // the retirement is expected to be taken where it lands
  logic seqreq_retire_error;

  // The phase is the one SEQ_STATUS shows, taken at the clock edge that ends each cycle, as is
  // the access phase of an APB write.
  always @(posedge clk) begin
    seq_phase_e now;
    now = seq_phase_e'(u_dut.status.seq_phase);
    if (!rst_ni) begin
      seqreq_phase = PHASE_BOOT;
      seqreq_recovering = 1'b0;
    end else begin
      if (now != seqreq_phase) begin
        seqreq_entry[now] = cycle;
        seqreq_exit[seqreq_phase] = cycle;
      end
      seqreq_phase = now;
      if (psel_i && penable_i && pready_o && pwrite_i &&
          (paddr_i == REG_SEQ_CMD || paddr_i == REG_CTRL)) begin
        seqreq_posted_at = cycle;
        seqreq_posted_phase = now;
      end
      if (u_dut.status.recovering && !seqreq_recovering) seqreq_busy_rise = cycle;
      seqreq_recovering = u_dut.status.recovering;
      for (int lane = 0; lane < LANES; lane++)
        if (u_dut.u_watchdog.u_cv_watchdog_sva.event_valid[lane] &&
            u_dut.u_watchdog.u_cv_watchdog_sva.event_rec[lane].kind == EVT_STRIKE &&
            seqreq_strike_at[lane] == 0)
          seqreq_strike_at[lane] = cycle;
      if (!seq_open) seqreq_writes_done = 1'b0;
      else if (!seqreq_writes_done && seq_writes[lowest_lane(seq_active & ~seq_missed)] >=
               STATE_WORDS) begin
        seqreq_writes_done = 1'b1;
        seqreq_writes_at = cycle;
      end
      if (u_dut.status.recovering && u_dut.recover.resync_req != '0) seqreq_request_seen = 1'b1;
    end
  end

  task automatic seqreq_counts(output seqreq_counts_t counts);
    reg_read(REG_CNT_CHECKPOINT, counts.checkpoint);
    reg_read(REG_CNT_RESYNC, counts.resync);
    reg_read(REG_CNT_ROLLBACK, counts.rollback);
    reg_read(REG_CNT_LANE_RESET, counts.lane_reset);
    for (int lane = 0; lane < LANES; lane++) reg_read(strike_counter(lane), counts.strike[lane]);
  endtask

  // Epoch flags as a rollback started now would find them
  task automatic seqreq_allowed(output int allowed);
    logic [APB_DATA_W-1:0] value;
    reg_read(REG_SEQ_STATUS, value);
    allowed = int'(!value[SEQ_STATUS_UNRECOVERABLE_BIT] && !value[SEQ_STATUS_OUTPUT_COMMITTED_BIT]);
  endtask

  function automatic int seqreq_request(input seqreq_post_e post, input int allowed,
                                        output int outcome);
    return cv_ref_pkg::cv_ref_dpi_ladder_request(
        ladder, post == POST_ROLLBACK ? cv_ref_pkg::REQUEST_ROLLBACK :
        cv_ref_pkg::REQUEST_CHECKPOINT, longint'(cycle), allowed, outcome);
  endfunction

  // The offsets of a host's steps, learned from the host sequence that just closed
  function automatic void seqreq_learn(input seqreq_host_e host, input int unsigned halt_at);
    for (int phase = int'(PHASE_HALT); phase <= int'(PHASE_RESTART); phase++) begin
      if (seqreq_entry[phase] >= halt_at && seqreq_exit[phase] > seqreq_entry[phase]) begin
        seqreq_offset[host][phase] = seqreq_entry[phase] - halt_at;
        seqreq_length[host][phase] = seqreq_exit[phase] - seqreq_entry[phase];
        seqreq_known[host][phase] = 1'b1;
        if (seqreq_writes_at >= halt_at && seqreq_entry[phase] > seqreq_writes_at)
          seqreq_after_writes[host][phase] = seqreq_entry[phase] - seqreq_writes_at;
      end
    end
  endfunction

  // HOSTS
  // Each host sequence is asked for while the lanes run, and the task returns once its halt
  // step has begun, with the cycle the halt phase was entered.
  task automatic seqreq_start_host(input seqreq_host_e host, output int unsigned halt_at);
    int action;
    int outcome;
    int allowed;
    int unsigned start;
    seqreq_host_closed = seq_closed;
    case (host)
      HOST_CHECKPOINT: begin
        request_sequence(SEQ_CMD_CHECKPOINT_BIT);
        action = seqreq_request(POST_CHECKPOINT, 1, outcome);
        expect_equal("host checkpoint taken at once", 64'(action),
                     64'(cv_ref_pkg::LADDER_CHECKPOINT));
        expect_equal("host checkpoint request taken", 64'(outcome), 64'(cv_ref_pkg::LADDER_TAKEN));
      end
      HOST_ROLLBACK: begin
        seqreq_allowed(allowed);
        request_sequence(SEQ_CMD_ROLLBACK_BIT);
        action = seqreq_request(POST_ROLLBACK, allowed, outcome);
        expect_equal("host rollback taken at once", 64'(action), 64'(cv_ref_pkg::LADDER_ROLLBACK));
      end
      HOST_RESYNC, HOST_LANE_RESET: begin
        @(negedge clk);
        freeze_heartbeat(2);
        action = ladder_strike(2, STRIKE_HEARTBEAT);
        seqreq_strikes[2]++;
        expect_equal("host strike on lane 2", 64'(action),
                     host == HOST_RESYNC ? 64'(cv_ref_pkg::LADDER_RESYNC) :
                     64'(cv_ref_pkg::LADDER_LANE_RESET));
        if (host == HOST_LANE_RESET) lane_leaves_at_halt(2);
      end
      default: ;
    endcase
    start = cycle;
    while (seqreq_phase != PHASE_HALT && cycle < start + SEQREQ_LIMIT) @(negedge clk);
    expect_true($sformatf("%s reached its halt step", host.name()), seqreq_phase == PHASE_HALT);
    halt_at = seqreq_entry[PHASE_HALT];
    if (host == HOST_RESYNC || host == HOST_LANE_RESET) thaw_heartbeats();
  endtask

  // A lane-reset host needs an episode of lane 2 inside the window of its last one. A short
  // resync is run for it when lane 2's window has run out.
  task automatic seqreq_prepare_host(input seqreq_host_e host);
    int unsigned halt_at;
    if (host != HOST_LANE_RESET) return;
    seqreq_start_host(HOST_RESYNC, halt_at);
    seqreq_close_host(HOST_RESYNC, halt_at);
    repeat (100) @(negedge clk);
  endtask

  // Waits for the restart of the sequence under way and tells the ladder model of it.
  // A host with a lane that rejoins has steps of its own, so it learns nothing.
  task automatic seqreq_close_host(input seqreq_host_e host, input int unsigned halt_at,
                                   input logic learn = 1'b1);
    if (seq_closed == seqreq_host_closed) wait_sequences(1, SEQREQ_LIMIT);
    lanetime_leaving = '0;
    cv_ref_pkg::cv_ref_dpi_ladder_restart(ladder, longint'(seq_last_restart));
    expect_equal($sformatf("%s closed as a rollback or not", host.name()),
                 64'(seq_last_rollback), 64'(host == HOST_ROLLBACK));
    if (learn) seqreq_learn(host, halt_at);
  endtask

  // POSTING
  task automatic seqreq_write(input seqreq_post_e post);
    case (post)
      POST_CHECKPOINT: request_sequence(SEQ_CMD_CHECKPOINT_BIT);
      POST_ROLLBACK: request_sequence(SEQ_CMD_ROLLBACK_BIT);
      POST_RETIRE: begin
        // The harness drops the lane before the write completes, so its reset counts as the
        // retirement and not as a step of the sequence
        if (seqreq_retire_taken) begin
          vote_mask[seqreq_retire_lane] = 1'b0;
          checked_lanes[seqreq_retire_lane] = 1'b0;
        end
        u_apb.write(REG_CTRL, 32'(3'b111) & ~(32'(1) << seqreq_retire_lane), seqreq_retire_error);
      end
      default: reg_write(REG_CTRL, 32'b111);
    endcase
  endtask

  // Posts the request in the target step of the host under way. A step shorter than
  // SEQREQ_SHORT is aimed at through the offset learned from the last host of its kind, and a
  // longer one is waited for. Returns with posted set when the write was made.
  task automatic seqreq_post_in(input seqreq_host_e host, input seq_phase_e target,
                                input seqreq_post_e post, input int unsigned halt_at,
                                output logic posted);
    logic aimed;
    int unsigned closed;
    int anchor;
    int unsigned gap;
    logic after_writes;
    aimed = seqreq_known[host][target] && seqreq_length[host][target] < SEQREQ_SHORT;

    // The aim counts from the latest step that begins far enough ahead of the target, as seen in
    // this host, because earlier steps may vary in length from one host to the next
    anchor = int'(PHASE_HALT);
    for (int phase = int'(PHASE_HALT); phase <= int'(PHASE_RESTART); phase++)
      if (aimed && seqreq_known[host][phase] &&
          seqreq_offset[host][phase] + SEQREQ_APB_LEAD + 1 <= seqreq_offset[host][target] &&
          seqreq_offset[host][phase] > seqreq_offset[host][anchor])
        anchor = phase;
    gap = seqreq_offset[host][target] - seqreq_offset[host][anchor];

    // The commit or discard and the restart follow the last WRITE of the state or load step by
    // a number of cycles that does not depend on how long the step took
    after_writes = aimed && (target == PHASE_COMMIT || target == PHASE_RESTART) &&
        seqreq_after_writes[host][target] > SEQREQ_APB_LEAD;
    closed = seq_closed;
    posted = 1'b0;
    while (!posted && seq_closed == closed && cycle < halt_at + SEQREQ_LIMIT) begin
      if (after_writes ? (seqreq_writes_done &&
                          cycle + SEQREQ_APB_LEAD >=
                          seqreq_writes_at + seqreq_after_writes[host][target]) :
          aimed ? (seqreq_entry[anchor] >= halt_at &&
                   cycle + SEQREQ_APB_LEAD >= seqreq_entry[anchor] + gap) :
          (seqreq_phase == target)) begin
        seqreq_write(post);
        posted = 1'b1;
      end else begin
        @(negedge clk);
      end
    end
    $display("INFO cycle=%0d %s request in %s aimed at %s %s landed in %s (offset %0d)", cycle,
             post.name(), host.name(), target.name(),
             after_writes ? "after the last WRITE" : (aimed ? "by offset" : "by phase"),
             posted ? seqreq_posted_phase.name() : "no step", seqreq_posted_at - halt_at);
  endtask

  // What the model says follows the host's restart is checked at the ports: the sequence of a
  // held request begins within SEQREQ_FOLLOW cycles, and nothing begins when none is held.
  task automatic seqreq_follow();
    int started;
    int unsigned opened;
    int unsigned start;
    started = cv_ref_pkg::cv_ref_dpi_ladder_started(ladder);
    opened = seq_opened;
    start = cycle;
    while (seq_opened == opened && cycle < start + SEQREQ_FOLLOW) @(negedge clk);
    if (started == cv_ref_pkg::LADDER_NONE) begin
      expect_equal("no sequence after the restart", 64'(seq_opened), 64'(opened));
      return;
    end
    expect_true("a held request's sequence begins after the restart", seq_opened != opened);
    wait_sequences(1, SEQREQ_LIMIT);
    cv_ref_pkg::cv_ref_dpi_ladder_restart(ladder, longint'(seq_last_restart));
    expect_equal("held request's sequence is a rollback or a checkpoint", 64'(seq_last_rollback),
                 64'(started == cv_ref_pkg::LADDER_ROLLBACK));
    expect_equal("nothing held after the held request's sequence",
                 64'(cv_ref_pkg::cv_ref_dpi_ladder_started(ladder)), 64'(cv_ref_pkg::LADDER_NONE));
  endtask

  // A new rollback must start outside the rollback window, and a new episode on lane 2 outside
  // the window of its last one.
  task automatic seqreq_settle();
    repeat (SEQREQ_WINDOW + 200) @(negedge clk);
  endtask

  // Counters against the sequences the model took
  task automatic seqreq_expect_counts(input seqreq_counts_t prior, input int unsigned checkpoints,
                                      input int unsigned resyncs, input int unsigned rollbacks,
                                      input int unsigned lane_resets);
    seqreq_counts_t after;
    seqreq_counts(after);
    expect_equal("CNT_CHECKPOINT", 64'(after.checkpoint), 64'(prior.checkpoint + checkpoints));
    expect_equal("CNT_RESYNC", 64'(after.resync), 64'(prior.resync + resyncs));
    expect_equal("CNT_ROLLBACK", 64'(after.rollback), 64'(prior.rollback + rollbacks));
    expect_equal("CNT_LANE_RESET", 64'(after.lane_reset), 64'(prior.lane_reset + lane_resets));
    // A held heartbeat strikes its lane in every cycle up to the halt, so the provoked strikes
    // are a lower bound, and a lane the test never struck must have none.
    for (int lane = 0; lane < LANES; lane++) begin
      if (seqreq_strikes[lane] == 0)
        expect_equal($sformatf("CNT_STRIKE_LANE%0d with no strike provoked", lane),
                     64'(after.strike[lane]), 64'(prior.strike[lane]));
      else
        expect_true($sformatf("CNT_STRIKE_LANE%0d counts the strikes provoked", lane),
                    after.strike[lane] >= prior.strike[lane] + seqreq_strikes[lane]);
    end
  endtask

  // Every state word agrees once the lanes are halted in a checkpoint's state step
  task automatic seqreq_final_lockstep(input logic [2:0] mask, input logic [1:0] rails = RAIL_HEALTHY);
    int action;
    int outcome;
    request_sequence(SEQ_CMD_CHECKPOINT_BIT);
    action = seqreq_request(POST_CHECKPOINT, 1, outcome);
    expect_equal("last checkpoint taken at once", 64'(action), 64'(cv_ref_pkg::LADDER_CHECKPOINT));
    expect_equal("last checkpoint request taken", 64'(outcome), 64'(cv_ref_pkg::LADDER_TAKEN));
    wait_phase(PHASE_STATE, SEQREQ_LIMIT);
    expect_lockstep(mask);
    wait_sequences(1, SEQREQ_LIMIT);
    cv_ref_pkg::cv_ref_dpi_ladder_restart(ladder, longint'(seq_last_restart));
    expect_equal("two-rail fault indication at the end", 64'(sup_fault_o), 64'(rails));
  endtask

  task automatic seqreq_setup();
    profile = PROFILE_ALU;
    insn_limit = 50_000_000;
    start_system(3'b111);
    ladder_start_after_boot();
    reg_write(REG_RECOVERY_WINDOW, 32'(SEQREQ_WINDOW));
    cv_ref_pkg::cv_ref_dpi_ladder_set_window(ladder, SEQREQ_WINDOW);
    for (int lane = 0; lane < LANES; lane++) seqreq_strikes[lane] = 0;
    for (int host = 0; host < 4; host++) begin
      seqreq_known[host] = '0;
    end
    seqreq_request_seen = 1'b0;
    repeat (SEQREQ_WINDOW + 200) @(negedge clk);
  endtask

  // SOFTWARE REQUESTS IN EVERY STEP
  // SEQ_CMD.CHECKPOINT or SEQ_CMD.ROLLBACK is written once in each step of a checkpoint, a
  // resync, a resync with a lane reset and a rollback. A step that is too short to wait for is
  // aimed at from the offsets of the previous host of its kind, and hosts are repeated until the
  // write lands in it.
  task automatic test_seqreq_command(input seqreq_post_e post);
    seq_phase_e steps[$];
    seqreq_counts_t prior;
    int unsigned halt_at;
    int unsigned checkpoints;
    int unsigned resyncs;
    int unsigned rollbacks;
    int unsigned lane_resets;
    int action;
    int outcome;
    int allowed;
    logic landed;
    logic posted;
    logic late;
    seqreq_setup();
    seqreq_counts(prior);
    checkpoints = 0;
    resyncs = 0;
    rollbacks = 0;
    lane_resets = 0;

    for (int kind = HOST_CHECKPOINT; kind <= HOST_ROLLBACK; kind++) begin
      seqreq_host_e host;
      host = seqreq_host_e'(kind);
      case (host)
        HOST_LANE_RESET: steps = '{PHASE_LANE_RESET};
        HOST_ROLLBACK:
        steps = '{PHASE_HALT, PHASE_DRAIN, PHASE_LANE_RESET, PHASE_REPLAY, PHASE_LOAD,
                  PHASE_COMMIT, PHASE_RESTART};
        default: steps = '{PHASE_HALT, PHASE_FLUSH, PHASE_STATE, PHASE_COMMIT, PHASE_RESTART};
      endcase

      // The first host of each kind only learns its step offsets
      seqreq_prepare_host(host);
      if (host == HOST_LANE_RESET) resyncs++;
      seqreq_start_host(host, halt_at);
      seqreq_close_host(host, halt_at);
      case (host)
        HOST_CHECKPOINT: checkpoints++;
        HOST_ROLLBACK: rollbacks++;
        HOST_LANE_RESET: begin
          resyncs++;
          lane_resets++;
        end
        default: resyncs++;
      endcase
      seqreq_settle();

      foreach (steps[index]) begin
        landed = 1'b0;
        for (int try = 0; try < SEQREQ_TRIES && !landed; try++) begin
          seqreq_prepare_host(host);
          if (host == HOST_LANE_RESET) resyncs++;
          seqreq_start_host(host, halt_at);
          seqreq_post_in(host, steps[index], post, halt_at, posted);
          landed = posted && seqreq_posted_phase == steps[index];

          // A write that missed the restart and landed in the run that follows is a request
          // outside any sequence
          late = posted && seqreq_posted_phase == PHASE_RUN;
          if (posted && !late) begin
            action = seqreq_request(post, 1, outcome);
            expect_true($sformatf("request in %s of %s held or dropped",
                                  seqreq_posted_phase.name(), host.name()),
                        outcome inside {cv_ref_pkg::LADDER_HELD, cv_ref_pkg::LADDER_DROPPED});
          end
          seqreq_close_host(host, halt_at);
          case (host)
            HOST_CHECKPOINT: checkpoints++;
            HOST_ROLLBACK: rollbacks++;
            HOST_LANE_RESET: begin
              resyncs++;
              lane_resets++;
            end
            default: resyncs++;
          endcase
          if (late) begin
            seqreq_allowed(allowed);
            action = seqreq_request(post, allowed, outcome);
            expect_equal("a request after the restart is taken", 64'(outcome),
                         64'(cv_ref_pkg::LADDER_TAKEN));
            wait_sequences(1, SEQREQ_LIMIT);
            cv_ref_pkg::cv_ref_dpi_ladder_restart(ladder, longint'(seq_last_restart));
            if (action == cv_ref_pkg::LADDER_ROLLBACK) rollbacks++;
            else checkpoints++;
          end
          case (cv_ref_pkg::cv_ref_dpi_ladder_started(ladder))
            cv_ref_pkg::LADDER_CHECKPOINT: checkpoints++;
            cv_ref_pkg::LADDER_ROLLBACK: rollbacks++;
            default: ;
          endcase
          seqreq_follow();
          seqreq_expect_counts(prior, checkpoints, resyncs, rollbacks, lane_resets);
          seqreq_settle();
        end
        expect_true($sformatf("%s request landed in %s of %s", post.name(), steps[index].name(),
                              host.name()), landed);
      end
    end
    seqreq_final_lockstep(3'b111);
    checkpoints++;
    seqreq_expect_counts(prior, checkpoints, resyncs, rollbacks, lane_resets);
  endtask

  // LANE RE-ENABLED IN EVERY STEP
  // Lane 2 is retired through CTRL.LANE_ENABLE and enabled again in one step of a checkpoint or a
  // rollback. It joins at the restart of the next checkpoint that begins after the write, through
  // a lane reset and the voted state, and not at the restart of the sequence it was enabled in.
  task automatic test_seqreq_enable();
    seq_phase_e steps[$];
    seqreq_counts_t prior;
    logic [APB_DATA_W-1:0] value;
    int unsigned halt_at;
    int unsigned checkpoints;
    int unsigned rollbacks;
    int unsigned lane_resets;
    logic landed;
    logic posted;
    seqreq_setup();
    seqreq_counts(prior);
    checkpoints = 0;
    rollbacks = 0;
    lane_resets = 0;

    for (int kind = HOST_CHECKPOINT; kind <= HOST_ROLLBACK; kind += HOST_ROLLBACK) begin
      seqreq_host_e host;
      host = seqreq_host_e'(kind);
      if (host == HOST_ROLLBACK)
        steps = '{PHASE_HALT, PHASE_DRAIN, PHASE_LANE_RESET, PHASE_REPLAY, PHASE_LOAD,
                  PHASE_COMMIT, PHASE_RESTART};
      else steps = '{PHASE_HALT, PHASE_FLUSH, PHASE_STATE, PHASE_COMMIT, PHASE_RESTART};

      // Learning host, with lane 2 retired as in every later one
      retire_lanes(3'b011);
      cv_ref_pkg::cv_ref_dpi_ladder_disable(ladder, 2);
      repeat (200) @(negedge clk);
      seqreq_start_host(host, halt_at);
      seqreq_close_host(host, halt_at);
      if (host == HOST_ROLLBACK) rollbacks++;
      else checkpoints++;
      seqreq_settle();

      foreach (steps[index]) begin
        landed = 1'b0;
        for (int try = 0; try < SEQREQ_TRIES && !landed; try++) begin
          seqreq_start_host(host, halt_at);
          seqreq_post_in(host, steps[index], POST_ENABLE, halt_at, posted);
          landed = posted && seqreq_posted_phase == steps[index];
          seqreq_close_host(host, halt_at);
          if (host == HOST_ROLLBACK) rollbacks++;
          else checkpoints++;
          repeat (20) @(negedge clk);
          reg_read(REG_STATUS, value);
          if (posted && seqreq_posted_phase != PHASE_RUN) begin
            expect_equal($sformatf("lane 2 enabled in %s of %s stays out at its restart",
                                   seqreq_posted_phase.name(), host.name()),
                         64'(value[STATUS_ACTIVE_LSB+:3]), 64'(3'b011));
            expect_true("DMR until lane 2 joins", value[STATUS_DMR_BIT]);
            expect_equal("lane 2 left out of the sequence it was enabled in",
                         64'(seq_last_rejoin), 0);
          end

          // The next checkpoint takes it back through a lane reset of step 2
          seqreq_start_host(HOST_CHECKPOINT, halt_at);
          seqreq_close_host(HOST_CHECKPOINT, halt_at, 1'b0);
          checkpoints++;
          lane_resets++;
          expect_equal("lane 2 joins at the next checkpoint", 64'(seq_last_rejoin), 64'(3'b100));
          cv_ref_pkg::cv_ref_dpi_ladder_enable(ladder, 2);
          vote_mask = 3'b111;
          checked_lanes = 3'b111;
          reg_read(REG_STATUS, value);
          expect_equal("vote mask after lane 2 joins", 64'(value[STATUS_ACTIVE_LSB+:3]),
                       64'(3'b111));
          seqreq_expect_counts(prior, checkpoints, 0, rollbacks, lane_resets);
          retire_lanes(3'b011);
          cv_ref_pkg::cv_ref_dpi_ladder_disable(ladder, 2);
          seqreq_settle();
        end
        expect_true($sformatf("enable landed in %s of %s", steps[index].name(), host.name()),
                    landed);
      end
    end
    reg_write(REG_CTRL, 32'b111);
    seqreq_start_host(HOST_CHECKPOINT, halt_at);
    seqreq_close_host(HOST_CHECKPOINT, halt_at, 1'b0);
    cv_ref_pkg::cv_ref_dpi_ladder_enable(ladder, 2);
    vote_mask = 3'b111;
    checked_lanes = 3'b111;
    seqreq_final_lockstep(3'b111);
  endtask

  // WATCHDOG REQUESTS AT AND IN A SEQUENCE
  // Lane 2's heartbeat is bent at a cycle around the completion of a SEQ_CMD.CHECKPOINT write,
  // so the watchdog's resync request meets the start of the checkpoint. An episode opened before
  // the sequence was under way resyncs lane 2, in that sequence or in one after its restart, and
  // one opened while it was under way asks for none.
  localparam int SEQREQ_EARLY = 5;  // bends from this many cycles before the write completes
  localparam int SEQREQ_LATE = 3;  // to this many after it

  task automatic seqreq_boundary(input int shift);
    seqreq_counts_t prior;
    seqreq_counts_t after;
    int unsigned target;
    int unsigned opened;
    int unsigned start;
    int unsigned struck;
    int unsigned busy;
    int action;
    int outcome;
    seqreq_counts(prior);
    opened = seq_opened;
    for (int lane = 0; lane < LANES; lane++) seqreq_strike_at[lane] = 0;
    target = cycle + 8;
    fork
      begin
        while (cycle + SEQREQ_APB_LEAD < target) @(negedge clk);
        request_sequence(SEQ_CMD_CHECKPOINT_BIT);
      end
      begin
        while (cycle < target + shift) @(negedge clk);
        bend_heartbeat(2);
      end
    join
    start = cycle;
    while ((lane_halt_o & vote_mask) == '0 && cycle < start + SEQREQ_FOLLOW) @(negedge clk);
    thaw_heartbeats();
    wait_sequences(1, SEQREQ_LIMIT);
    struck = seqreq_strike_at[2];
    busy = seqreq_busy_rise;

    // The ladder model takes the two in the order the block shows them. A heartbeat bent after
    // the halt rose is not compared and strikes nothing.
    if (struck != 0 && struck < busy) begin
      action = ladder_strike(2, STRIKE_HEARTBEAT);
      expect_equal("model resyncs lane 2 for a strike before the start", 64'(action),
                   64'(cv_ref_pkg::LADDER_RESYNC));
      action = seqreq_request(POST_CHECKPOINT, 1, outcome);
      expect_equal("model holds the checkpoint request", 64'(outcome),
                   64'(cv_ref_pkg::LADDER_HELD));
      seqreq_strikes[2]++;
    end else begin
      action = seqreq_request(POST_CHECKPOINT, 1, outcome);
      expect_equal("model takes the checkpoint request", 64'(outcome),
                   64'(cv_ref_pkg::LADDER_TAKEN));
      if (struck != 0) begin
        action = ladder_strike(2, STRIKE_HEARTBEAT);
        expect_equal("model asks for no resync in the checkpoint", 64'(action),
                     64'(cv_ref_pkg::LADDER_NONE));
        seqreq_strikes[2]++;
      end
    end
    cv_ref_pkg::cv_ref_dpi_ladder_restart(ladder, longint'(seq_last_restart));
    start = cycle;
    while (seq_opened == opened + 1 && cycle < start + SEQREQ_FOLLOW) @(negedge clk);
    if (seq_opened != opened + 1) begin
      wait_sequences(1, SEQREQ_LIMIT);
      cv_ref_pkg::cv_ref_dpi_ladder_restart(ladder, longint'(seq_last_restart));
    end

    // Requests that one sequence took together leave the model a held one, closed here
    if (cv_ref_pkg::cv_ref_dpi_ladder_busy(ladder) != 0)
      cv_ref_pkg::cv_ref_dpi_ladder_restart(ladder, longint'(seq_last_restart));
    seqreq_counts(after);
    $display("INFO cycle=%0d bend at %0d: strike record %0d, busy from %0d, sequences %0d, resyncs %0d, checkpoints %0d",
             cycle, shift, struck, busy, seq_opened - opened, after.resync - prior.resync,
             after.checkpoint - prior.checkpoint);
    expect_true("a heartbeat bent before the halt strikes lane 2", shift > 1 || struck != 0);

    // Within a cycle of the start, the block's own record and SEQ_STATUS cannot tell whether the
    // sequence was under way when the episode opened, so either outcome is taken there
    if (struck == 0 || struck > busy + 1) begin
      expect_equal("episode opened in a sequence asks for no resync", 64'(after.resync),
                   64'(prior.resync));
      expect_equal("one checkpoint", 64'(after.checkpoint), 64'(prior.checkpoint + 1));
      expect_equal("one sequence", 64'(seq_opened), 64'(opened + 1));
    end else begin
      expect_true("at most one resync of lane 2", after.resync <= prior.resync + 1);
      expect_equal("every sequence counted as a resync or a checkpoint", 64'(seq_opened - opened),
                   64'(after.resync - prior.resync) + 64'(after.checkpoint - prior.checkpoint));
      expect_true("the checkpoint request served by a checkpoint or with the resync",
                  after.checkpoint > prior.checkpoint || after.resync > prior.resync);
      if (struck + 2 < busy) begin
        // Requests of one cycle may start one sequence, which is then the resync
        expect_equal("episode opened before the sequence resyncs lane 2", 64'(after.resync),
                     64'(prior.resync + 1));
        if (busy - struck > 3)
          expect_equal("checkpoint request held through the resync", 64'(seq_opened),
                       64'(opened + 2));
      end
    end
    expect_equal("two-rail fault indication", 64'(sup_fault_o), 64'(RAIL_HEALTHY));
    seqreq_settle();
  endtask

  // A state word of lane 2 is changed before its READ, so lane 2 is outvoted in the state step
  // and struck for STATE_ODD while the checkpoint is under way. At rung 1 it asks for no resync,
  // at rung 2 lane 2 is reset within the checkpoint, and at rung 3 it is retired there.
  task automatic seqreq_state_odd(input int unsigned rung);
    seqreq_counts_t prior;
    seqreq_counts_t after;
    int unsigned halt_at;
    int unsigned opened;
    int unsigned start;
    int unsigned index;
    int action;
    seqreq_counts(prior);
    for (int unsigned step = 1; step < rung; step++) begin
      seqreq_start_host(step == 1 ? HOST_RESYNC : HOST_LANE_RESET, halt_at);
      seqreq_close_host(step == 1 ? HOST_RESYNC : HOST_LANE_RESET, halt_at);
      repeat (100) @(negedge clk);
    end
    seqreq_counts(prior);
    seqreq_start_host(HOST_CHECKPOINT, halt_at);

    // Changed once lane 2 is halted, and read early in the state step, so the strike comes
    // inside the window of lane 2's last recovery
    index = 40;
    while (!lane_halted_i[2] && cycle < halt_at + SEQREQ_LIMIT) @(negedge clk);
    flip_state_word(2, index, 64'h1);
    checked_lanes[2] = 1'b0;
    seqreq_strike_at[2] = 0;
    start = cycle;
    while (seqreq_strike_at[2] == 0 && cycle < start + SEQREQ_FOLLOW) @(negedge clk);
    expect_true("STATE_ODD strike on lane 2", seqreq_strike_at[2] != 0);

    // A lane reset the ladder asks for after the flush comes late in the checkpoint
    if (rung == 2) late_reset_ok[2] = 1'b1;

    // A retired lane leaves the vote in the cycle after its record, inside the sequence
    if (rung == 3) begin
      vote_mask[2] = 1'b0;
      cv_ref_pkg::cv_ref_dpi_lane_retired(u_scoreboard.model, 2, longint'(cycle));
    end
    action = ladder_strike(2, STRIKE_STATE_ODD);
    seqreq_strikes[2]++;
    expect_equal($sformatf("STATE_ODD strike at rung %0d in a checkpoint", rung), 64'(action),
                 rung == 1 ? 64'(cv_ref_pkg::LADDER_NONE) :
                 (rung == 2 ? 64'(cv_ref_pkg::LADDER_LANE_RESET) : 64'(cv_ref_pkg::LADDER_RETIRE)));
    opened = seq_opened;
    seqreq_close_host(HOST_CHECKPOINT, halt_at);
    repeat (40) @(negedge clk);
    late_reset_ok[2] = 1'b0;
    checked_lanes[2] = rung != 3;
    start = cycle;
    while (seq_opened == opened && cycle < start + SEQREQ_FOLLOW) @(negedge clk);
    expect_equal("no sequence after the restart", 64'(seq_opened), 64'(opened));
    seqreq_counts(after);
    expect_equal("CNT_RESYNC", 64'(after.resync), 64'(prior.resync));
    expect_equal("CNT_CHECKPOINT", 64'(after.checkpoint), 64'(prior.checkpoint + 1));
    expect_equal("lane 2 reset within the checkpoint", 64'(seq_last_reset[2]), 64'(rung == 2));
    expect_equal("CNT_LANE_RESET", 64'(after.lane_reset), 64'(prior.lane_reset + (rung == 2)));
    reg_read(REG_STATUS, apb_data);
    expect_equal("vote mask after the restart", 64'(apb_data[STATUS_ACTIVE_LSB+:3]),
                 rung == 3 ? 64'(3'b011) : 64'(3'b111));
    expect_equal("full-reset request only for a retirement", 64'(apb_data[STATUS_FULL_RESET_BIT]),
                 64'(rung == 3));
    expect_wdt_status("WDT_STATUS after the checkpoint");
    seqreq_settle();
  endtask

  task automatic test_seqreq_strike();
    seqreq_setup();
    for (int shift = -SEQREQ_EARLY; shift <= SEQREQ_LATE; shift++) seqreq_boundary(shift);
    seqreq_state_odd(1);
    seqreq_state_odd(2);
    seqreq_state_odd(3);
    vote_mask = 3'b011;
    checked_lanes = 3'b011;
    seqreq_final_lockstep(3'b011, RAIL_FAULT);
    expect_true("the watchdog's resync request met a sequence under way", seqreq_request_seen);
  endtask

  // LANE RETIRED IN EVERY STEP
  // CTRL.LANE_ENABLE clears lane 0 or 1 in one step of a checkpoint, a resync of lane 2 and a
  // rollback. The lane leaves the sequence and the two others restart in DMR. The retired lane is
  // enabled again and joins at the next checkpoint. A resync with a lane reset is left out, see
  // the test plan.
  task automatic seqreq_retire_judge(input seqreq_host_e host, output logic accepted);
    accepted = cv_ref_pkg::cv_ref_dpi_ladder_retire(ladder, seqreq_retire_lane) != 0;
    expect_equal($sformatf("PSLVERR of the retirement of lane %0d in %s of %s", seqreq_retire_lane,
                           seqreq_posted_phase.name(), host.name()),
                 64'(seqreq_retire_error), 64'(!accepted));
    if (accepted) begin
      vote_mask[seqreq_retire_lane] = 1'b0;
      checked_lanes[seqreq_retire_lane] = 1'b0;

      // In the reset step of a rollback the lane's reset is already high, or rises for the step
      // just before the write completes, so the recovery check takes it for the step
      if (seq_open && lane_reset_o[seqreq_retire_lane]) begin
        u_scoreboard.u_recovery.lane_retired(seqreq_retire_lane);
        seq_active[seqreq_retire_lane] = 1'b0;
      end
    end else begin
      vote_mask[seqreq_retire_lane] = 1'b1;
      checked_lanes[seqreq_retire_lane] = 1'b1;
    end
  endtask

  task automatic test_seqreq_retire();
    seq_phase_e steps[$];
    seqreq_counts_t prior;
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] retired_prior;
    logic [2:0] expected_mask;
    int unsigned halt_at;
    int unsigned checkpoints;
    int unsigned resyncs;
    int unsigned rollbacks;
    int unsigned lane_resets;
    int unsigned retirements;
    logic landed;
    logic posted;
    logic late;
    logic accepted;
    void'($urandom(seed));
    seqreq_setup();
    seqreq_counts(prior);
    reg_read(REG_CNT_RETIRED, retired_prior);
    checkpoints = 0;
    resyncs = 0;
    rollbacks = 0;
    lane_resets = 0;
    retirements = 0;

    for (int kind = HOST_CHECKPOINT; kind <= HOST_ROLLBACK; kind++) begin
      seqreq_host_e host;
      host = seqreq_host_e'(kind);
      if (host == HOST_LANE_RESET) continue;
      case (host)
        HOST_ROLLBACK:
        steps = '{PHASE_HALT, PHASE_DRAIN, PHASE_LANE_RESET, PHASE_REPLAY, PHASE_LOAD,
                  PHASE_COMMIT, PHASE_RESTART};
        default: steps = '{PHASE_HALT, PHASE_FLUSH, PHASE_STATE, PHASE_COMMIT, PHASE_RESTART};
      endcase

      // Learning host
      seqreq_prepare_host(host);
      if (host == HOST_LANE_RESET) resyncs++;
      seqreq_start_host(host, halt_at);
      seqreq_close_host(host, halt_at);
      case (host)
        HOST_CHECKPOINT: checkpoints++;
        HOST_ROLLBACK: rollbacks++;
        HOST_LANE_RESET: begin
          resyncs++;
          lane_resets++;
        end
        default: resyncs++;
      endcase
      seqreq_settle();

      foreach (steps[index]) begin
        landed = 1'b0;
        for (int try = 0; try < SEQREQ_TRIES && !landed; try++) begin
          seqreq_retire_lane = int'($urandom % 2);
          seqreq_retire_taken = host != HOST_LANE_RESET;
          seqreq_prepare_host(host);
          if (host == HOST_LANE_RESET) resyncs++;
          seqreq_start_host(host, halt_at);
          seqreq_post_in(host, steps[index], POST_RETIRE, halt_at, posted);
          landed = posted && seqreq_posted_phase == steps[index];
          late = posted && seqreq_posted_phase == PHASE_RUN;
          accepted = 1'b0;
          if (posted && !late) seqreq_retire_judge(host, accepted);
          seqreq_close_host(host, halt_at);
          case (host)
            HOST_CHECKPOINT: checkpoints++;
            HOST_ROLLBACK: rollbacks++;
            HOST_LANE_RESET: begin
              resyncs++;
              lane_resets++;
            end
            default: resyncs++;
          endcase
          if (late) seqreq_retire_judge(host, accepted);
          if (accepted) retirements++;
          // Every lane is reset in the reset step of a rollback, so a retirement after it is
          // checked only through the restart
          if (posted && !late &&
              (host != HOST_ROLLBACK || seqreq_posted_phase inside {PHASE_HALT, PHASE_DRAIN}))
            expect_equal($sformatf("lane %0d retired in %s of %s is not reset as a step",
                                   seqreq_retire_lane, seqreq_posted_phase.name(), host.name()),
                         64'(seq_last_reset[seqreq_retire_lane]), 0);

          repeat (20) @(negedge clk);
          expected_mask = accepted ? 3'b111 & ~(3'b001 << seqreq_retire_lane) : 3'b111;
          reg_read(REG_STATUS, value);
          expect_equal("vote mask after the restart", 64'(value[STATUS_ACTIVE_LSB+:3]),
                       64'(expected_mask));
          expect_equal("DMR after a retirement only", 64'(value[STATUS_DMR_BIT]), 64'(accepted));
          expect_true("no full-reset request", !value[STATUS_FULL_RESET_BIT]);
          expect_true("running after the restart", value[STATUS_RUNNING_BIT]);
          expect_equal("ladder model vote mask", 64'(cv_ref_pkg::cv_ref_dpi_ladder_mask(ladder)),
                       64'(expected_mask));
          reg_expect("CTRL after the retirement", REG_CTRL, 32'(expected_mask));
          reg_expect("CNT_RETIRED", REG_CNT_RETIRED, retired_prior + retirements);
          seqreq_follow();
          seqreq_expect_counts(prior, checkpoints, resyncs, rollbacks, lane_resets);

          // The retired lane joins at the next checkpoint through a lane reset of step 2
          if (accepted) begin
            reg_write(REG_CTRL, 32'b111);
            seqreq_start_host(HOST_CHECKPOINT, halt_at);
            seqreq_close_host(HOST_CHECKPOINT, halt_at, 1'b0);
            checkpoints++;
            lane_resets++;
            expect_equal("retired lane joins at the next checkpoint", 64'(seq_last_rejoin),
                         64'(3'b001 << seqreq_retire_lane));
            cv_ref_pkg::cv_ref_dpi_ladder_enable(ladder, seqreq_retire_lane);
            vote_mask = 3'b111;
            checked_lanes = 3'b111;
            reg_read(REG_STATUS, value);
            expect_equal("vote mask after the rejoin", 64'(value[STATUS_ACTIVE_LSB+:3]),
                         64'(3'b111));
            expect_true("not DMR after the rejoin", !value[STATUS_DMR_BIT]);
            seqreq_expect_counts(prior, checkpoints, resyncs, rollbacks, lane_resets);
          end
          expect_equal("two-rail fault indication", 64'(sup_fault_o), 64'(RAIL_HEALTHY));
          seqreq_settle();
        end
        expect_true($sformatf("retirement landed in %s of %s", steps[index].name(), host.name()),
                    landed);
      end
    end
    seqreq_final_lockstep(3'b111);
    checkpoints++;
    seqreq_expect_counts(prior, checkpoints, resyncs, rollbacks, lane_resets);
  endtask

  // LADDER STRIKES INSIDE A CHECKPOINT OR A ROLLBACK
  // Lane 2 climbs to rung - 1 and then misses the halt step of a checkpoint, or a load WRITE of a
  // software rollback. Its STEP strike opens a rung-2 or rung-3 episode inside the sequence.
  localparam int unsigned SEQREQ_LADDER_WINDOW = 30_000;  // covers a missed halt step

  task automatic test_seqreq_ladder(input seqreq_host_e host, input int unsigned rung);
    seqreq_counts_t prior;
    seqreq_counts_t after;
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] retired_prior;
    int unsigned halt_at;
    int unsigned start;
    int action;
    int outcome;
    int allowed;
    logic retire;
    logic [2:0] after_mask;
    retire = rung == 3;
    seqreq_setup();
    reg_write(REG_RECOVERY_WINDOW, 32'(SEQREQ_LADDER_WINDOW));
    cv_ref_pkg::cv_ref_dpi_ladder_set_window(ladder, SEQREQ_LADDER_WINDOW);

    // Climb. Rung 2 comes from an outvoted state word in a checkpoint, which resets lane 2 there.
    seqreq_start_host(HOST_RESYNC, halt_at);
    seqreq_close_host(HOST_RESYNC, halt_at);
    repeat (100) @(negedge clk);
    if (rung == 3) begin
      seqreq_start_host(HOST_CHECKPOINT, halt_at);
      while (!lane_halted_i[2] && cycle < halt_at + SEQREQ_LIMIT) @(negedge clk);
      flip_state_word(2, 40, 64'h1);
      checked_lanes[2] = 1'b0;
      seqreq_strike_at[2] = 0;
      start = cycle;
      while (seqreq_strike_at[2] == 0 && cycle < start + SEQREQ_FOLLOW) @(negedge clk);
      expect_true("STATE_ODD strike on lane 2 for rung 2", seqreq_strike_at[2] != 0);
      late_reset_ok[2] = 1'b1;
      action = ladder_strike(2, STRIKE_STATE_ODD);
      expect_equal("STATE_ODD strike at rung 2", 64'(action),
                   64'(cv_ref_pkg::LADDER_LANE_RESET));
      seqreq_close_host(HOST_CHECKPOINT, halt_at);
      repeat (40) @(negedge clk);
      late_reset_ok[2] = 1'b0;
      checked_lanes[2] = 1'b1;
      repeat (60) @(negedge clk);
    end
    seqreq_counts(prior);
    reg_read(REG_CNT_RETIRED, retired_prior);
    for (int lane = 0; lane < LANES; lane++) seqreq_strike_at[lane] = 0;
    checked_lanes[2] = 1'b0;

    // The sequence, and lane 2's miss in it
    if (host == HOST_CHECKPOINT) begin
      hold_halted_low(2, 1'b1);
      seqreq_start_host(HOST_CHECKPOINT, halt_at);
    end else begin
      seqreq_allowed(allowed);
      expect_true("epoch may roll back", allowed != 0);
      seqreq_start_host(HOST_ROLLBACK, halt_at);
      wait_state_request(STATE_WRITE, SEQREQ_LIMIT);
      hold_answers_low(2, 1'b1);
    end
    start = cycle;
    while (seqreq_strike_at[2] == 0 && cycle < start + HALT_STEP_LIMIT + SEQREQ_FOLLOW)
      @(negedge clk);
    expect_true("STEP strike on lane 2 inside the sequence", seqreq_strike_at[2] != 0);
    $display("INFO cycle=%0d lane 2 struck for a missed step in phase %s", cycle,
             seqreq_phase.name());
    if (retire) begin
      vote_mask[2] = 1'b0;
      cv_ref_pkg::cv_ref_dpi_lane_retired(u_scoreboard.model, 2, longint'(cycle));
    end
    action = ladder_strike(2, STRIKE_STEP);
    seqreq_strikes[2]++;

    // Lane 2 answers again from here, so a lane reset of step 2 can find it halted
    if (host == HOST_CHECKPOINT) hold_halted_low(2, 1'b0);
    else hold_answers_low(2, 1'b0);
    expect_equal($sformatf("STEP strike at rung %0d in a %s", rung, host.name()), 64'(action),
                 retire ? 64'(cv_ref_pkg::LADDER_RETIRE) :
                 (host == HOST_CHECKPOINT ? 64'(cv_ref_pkg::LADDER_LANE_RESET) :
                  64'(cv_ref_pkg::LADDER_NONE)));

    // A lane-reset request that a rollback drops leaves lane 2 out until the next checkpoint
    if (!retire && host == HOST_ROLLBACK) begin
      cv_ref_pkg::cv_ref_dpi_ladder_left_out(ladder, 2);
      vote_mask[2] = 1'b0;
    end
    seqreq_close_host(host, halt_at, 1'b0);
    checked_lanes[2] = vote_mask[2];

    // After the restart
    repeat (20) @(negedge clk);
    after_mask = LANES'(cv_ref_pkg::cv_ref_dpi_ladder_mask(ladder));
    expect_equal("ladder model vote mask after the restart", 64'(after_mask),
                 64'(retire || host == HOST_ROLLBACK ? 3'b011 : 3'b111));
    reg_read(REG_STATUS, value);
    expect_equal("STATUS vote mask after the restart", 64'(value[STATUS_ACTIVE_LSB+:3]),
                 64'(after_mask));
    expect_equal("STATUS DMR with two lanes", 64'(value[STATUS_DMR_BIT]),
                 64'(after_mask != 3'b111));
    expect_true("STATUS running after the restart", value[STATUS_RUNNING_BIT]);
    expect_equal("STATUS full-reset request only for a retirement",
                 64'(value[STATUS_FULL_RESET_BIT]),
                 64'(cv_ref_pkg::cv_ref_dpi_ladder_full_reset(ladder)));
    expect_equal("two-rail fault indication after the restart", 64'(sup_fault_o),
                 (cv_ref_pkg::cv_ref_dpi_ladder_full_reset(ladder) != 0) ? 64'(RAIL_FAULT) :
                 64'(RAIL_HEALTHY));
    reg_expect("CNT_RETIRED", REG_CNT_RETIRED, retired_prior + retire);
    expect_wdt_status("WDT_STATUS after the restart");
    seqreq_counts(after);
    expect_equal("CNT_CHECKPOINT", 64'(after.checkpoint),
                 64'(prior.checkpoint + (host == HOST_CHECKPOINT)));
    expect_equal("CNT_ROLLBACK", 64'(after.rollback),
                 64'(prior.rollback + (host == HOST_ROLLBACK)));
    expect_equal("CNT_RESYNC", 64'(after.resync), 64'(prior.resync));

    // Whether a lane retired at the miss of the halt step was first reset in step 2 is not
    // fixed, so the lane-reset count is checked only where a rule gives it
    if (!retire && host == HOST_CHECKPOINT) begin
      expect_true("lane 2 reset within the checkpoint", seq_last_reset[2]);
      expect_equal("CNT_LANE_RESET", 64'(after.lane_reset), 64'(prior.lane_reset + 1));
    end
    if (host == HOST_ROLLBACK)
      expect_equal("CNT_LANE_RESET", 64'(after.lane_reset), 64'(prior.lane_reset));
    seqreq_follow();

    // The next checkpoint takes a left-out lane back and never a retired one
    request_sequence(SEQ_CMD_CHECKPOINT_BIT);
    action = seqreq_request(POST_CHECKPOINT, 1, outcome);
    expect_equal("next checkpoint taken", 64'(outcome), 64'(cv_ref_pkg::LADDER_TAKEN));
    wait_sequences(1, SEQREQ_LIMIT);
    cv_ref_pkg::cv_ref_dpi_ladder_restart(ladder, longint'(seq_last_restart));
    expect_equal("lane 2 rejoins at the next checkpoint only when left out",
                 64'(seq_last_rejoin), 64'(!retire && host == HOST_ROLLBACK ? 3'b100 : 3'b000));
    vote_mask = LANES'(cv_ref_pkg::cv_ref_dpi_ladder_mask(ladder));
    checked_lanes = vote_mask;
    reg_read(REG_STATUS, value);
    expect_equal("STATUS vote mask after the next checkpoint", 64'(value[STATUS_ACTIVE_LSB+:3]),
                 64'(vote_mask));
    seqreq_final_lockstep(vote_mask, (cv_ref_pkg::cv_ref_dpi_ladder_full_reset(ladder) != 0) ?
                          RAIL_FAULT : RAIL_HEALTHY);
  endtask

  // TWO LANES AFTER A ROLLBACK
  // A lane that a rollback leaves out stays out until the next checkpoint, and the other two run
  // as a DMR pair meanwhile: device writes are held until a commit, and a strike or a missed step
  // raises the full-reset request, since a retirement would leave one lane.
  localparam int unsigned LOST_LIMIT = 60_000;

  // The heartbeat a lane shows is held one away from its present value, so it differs from the
  // others at once, also while every lane waits in a delay of its script.
  task automatic bend_heartbeat(input int lane);
    case (lane)
      0: force g_lane[0].u_core.heartbeat_o = g_lane[0].u_core.heartbeat_o ^ HEARTBEAT_W'(1);
      1: force g_lane[1].u_core.heartbeat_o = g_lane[1].u_core.heartbeat_o ^ HEARTBEAT_W'(1);
      default: force g_lane[2].u_core.heartbeat_o = g_lane[2].u_core.heartbeat_o ^ HEARTBEAT_W'(1);
    endcase
  endtask

  task automatic hold_halted_low(input int lane, input logic hold);
    case (lane)
      0: if (hold) force g_lane[0].u_core.halted_o = 1'b0; else release g_lane[0].u_core.halted_o;
      1: if (hold) force g_lane[1].u_core.halted_o = 1'b0; else release g_lane[1].u_core.halted_o;
      default:
      if (hold) force g_lane[2].u_core.halted_o = 1'b0;
      else release g_lane[2].u_core.halted_o;
    endcase
  endtask

  task automatic hold_answers_low(input int lane, input logic hold);
    case (lane)
      0:
      if (hold) force g_lane[0].u_core.state_rsp_valid_o = 1'b0;
      else release g_lane[0].u_core.state_rsp_valid_o;
      1:
      if (hold) force g_lane[1].u_core.state_rsp_valid_o = 1'b0;
      else release g_lane[1].u_core.state_rsp_valid_o;
      default:
      if (hold) force g_lane[2].u_core.state_rsp_valid_o = 1'b0;
      else release g_lane[2].u_core.state_rsp_valid_o;
    endcase
  endtask

  // Rows written and read back, then with device set one device write, all in SRAM and device
  // space that a rollback may repeat
  task automatic lost_script(input logic device);
    int unsigned op;
    op = 0;
    script_op(op++, OP_DELAY, 0, 0, 0, 0, 16'd600);
    for (int unsigned row = 0; row < 8; row++)
      script_op(op++, OP_NC_STORE, 4'(row), ROW_AREA + AXI_ADDR_W'(row * 64), 8'd3, 3'd4, 0);
    script_op(op++, OP_FENCE, 0, 0, 0, 0, 0);
    script_op(op++, OP_DELAY, 0, 0, 0, 0, 16'd3000);
    for (int unsigned row = 0; row < 8; row++)
      script_op(op++, OP_NC_LOAD, 4'(row), ROW_AREA + AXI_ADDR_W'(row * 64), 8'd3, 3'd4, 0);
    script_op(op++, OP_FENCE, 0, 0, 0, 0, 0);
    if (device) begin
      script_op(op++, OP_DELAY, 0, 0, 0, 0, 16'd200);
      script_op(op++, OP_DEV_STORE, 4'd9, DEVICE_D, 0, 3'd3, 0);
      script_op(op++, OP_FENCE, 0, 0, 0, 0, 0);
    end
    script_op(op++, OP_DELAY, 0, 0, 0, 0, 16'd4000);
  endtask

  // A lane's episode before the rollback, followed to its restart
  task automatic lost_episode(input int lane, output int action);
    ladder_counts_t prior;
    read_counts(prior);
    @(negedge clk);
    bend_heartbeat(lane);
    action = ladder_strike(lane, STRIKE_HEARTBEAT);
    fork
      begin
        wait ((lane_halt_o & vote_mask) != '0 || cycle > cycle_limit - 4000);
        thaw_heartbeats();
      end
      ladder_follow(lane, action, 3'b111, prior);
    join
  endtask

  // A software rollback in which the lost lane does not answer a load WRITE, or with no_halt
  // does not report halted after the reset step. The task returns after the restart.
  task automatic lost_rollback(input int lost, input logic no_halt);
    logic [APB_DATA_W-1:0] value;
    int action;
    int outcome;
    int allowed;
    int unsigned closed;
    closed = seq_closed;
    seqreq_allowed(allowed);
    expect_true("epoch may roll back", allowed != 0);
    request_sequence(SEQ_CMD_ROLLBACK_BIT);
    action = seqreq_request(POST_ROLLBACK, allowed, outcome);
    expect_equal("the model takes the rollback", 64'(action), 64'(cv_ref_pkg::LADDER_ROLLBACK));
    expect_equal("rollback request taken", 64'(outcome), 64'(cv_ref_pkg::LADDER_TAKEN));
    if (no_halt) begin
      wait ((seq_open && lane_reset_o[lost]) || cycle > cycle_limit - 4000);
      hold_halted_low(lost, 1'b1);
    end else begin
      wait_state_request(STATE_WRITE, LOST_LIMIT);
      hold_answers_low(lost, 1'b1);
    end
    wait (seq_missed[lost] || seq_closed != closed || cycle > cycle_limit - 4000);
    expect_true($sformatf("lane %0d left out of the rollback", lost), seq_missed[lost]);
    action = ladder_strike(lost, STRIKE_STEP);
    cv_ref_pkg::cv_ref_dpi_ladder_left_out(ladder, lost);
    vote_mask[lost] = 1'b0;
    checked_lanes[lost] = 1'b0;
    while (seq_closed == closed && sup_fault_o != RAIL_FAULT && cycle < cycle_limit - 4000)
      @(negedge clk);
    if (no_halt) hold_halted_low(lost, 1'b0);
    else hold_answers_low(lost, 1'b0);
    expect_equal("two-rail fault indication after the rollback", 64'(sup_fault_o),
                 64'(RAIL_HEALTHY));
    expect_true("the rollback restarted", seq_closed != closed && seq_last_rollback);
    cv_ref_pkg::cv_ref_dpi_ladder_restart(ladder, longint'(seq_last_restart));
    repeat (20) @(negedge clk);
    reg_read(REG_STATUS, value);
    expect_equal("STATUS vote mask without the lost lane", 64'(value[STATUS_ACTIVE_LSB+:3]),
                 64'(vote_mask));
    expect_true("STATUS DMR with a lane left out", value[STATUS_DMR_BIT]);
    expect_true("STATUS running", value[STATUS_RUNNING_BIT]);
    expect_true("STATUS no full-reset request", !value[STATUS_FULL_RESET_BIT]);
    expect_equal("ladder model keeps the lost lane out", 64'(cv_ref_pkg::cv_ref_dpi_ladder_mask(
                 ladder)), 64'(vote_mask));
  endtask

  // The left-out lane rejoins at the next checkpoint, and the lanes agree at its end.
  task automatic lost_rejoin(input int lost);
    logic [APB_DATA_W-1:0] value;
    int action;
    int outcome;
    request_sequence(SEQ_CMD_CHECKPOINT_BIT);
    action = seqreq_request(POST_CHECKPOINT, 1, outcome);
    expect_equal("rejoining checkpoint taken at once", 64'(action),
                 64'(cv_ref_pkg::LADDER_CHECKPOINT));
    expect_equal("rejoining checkpoint request taken", 64'(outcome), 64'(cv_ref_pkg::LADDER_TAKEN));
    wait_sequences(1, LOST_LIMIT);
    cv_ref_pkg::cv_ref_dpi_ladder_restart(ladder, longint'(seq_last_restart));
    expect_equal("the lost lane rejoins at the checkpoint", 64'(seq_last_rejoin),
                 64'(1 << lost));
    vote_mask = 3'b111;
    checked_lanes = 3'b111;
    expect_equal("ladder model takes the lane back", 64'(cv_ref_pkg::cv_ref_dpi_ladder_mask(
                 ladder)), 64'(3'b111));
    reg_read(REG_STATUS, value);
    expect_equal("STATUS vote mask after the rejoin", 64'(value[STATUS_ACTIVE_LSB+:3]),
                 64'(3'b111));
    expect_true("STATUS not DMR after the rejoin", !value[STATUS_DMR_BIT]);
  endtask

  // A strike on a lane of the DMR pair. The lane first climbs to rung - 1 in TMR, so the
  // strike opens an episode at the given rung. With step unset its heartbeat differs from the
  // other lane's, which strikes both; with step set it misses the halt step of a checkpoint.
  task automatic test_rollback_lost_strike(input int unsigned rung);
    int lane;
    int other;
    int action;
    int first;
    int outcome;
    logic [31:0] status;
    logic step;
    ladder_counts_t prior;
    if (!$value$plusargs("lane=%d", lane)) lane = 0;
    step = $test$plusargs("step");
    other = 2 - lane;
    lost_script(1'b0);
    start_system(3'b111);
    ladder_start_after_boot();
    reg_write(REG_WDT_TIMEOUT, 32'd0);
    checked_lanes[lane] = 1'b0;
    for (int unsigned climb = 1; climb < rung; climb++) begin
      repeat (300) @(negedge clk);
      lost_episode(lane, action);
      expect_equal($sformatf("episode %0d before the rollback", climb), 64'(action),
                   climb == 1 ? 64'(cv_ref_pkg::LADDER_RESYNC) : 64'(cv_ref_pkg::LADDER_LANE_RESET));
    end
    checked_lanes[lane] = 1'b1;
    wait_retired(3'b111, 6, LOST_LIMIT);
    lost_rollback(1, 1'b0);
    expect_wdt_status("WDT_STATUS in DMR after the rollback");
    repeat (300) @(negedge clk);
    read_counts(prior);
    checked_lanes = '0;

    if (!step) begin
      // One cycle of difference, so both lanes are struck once
      @(negedge clk);
      bend_heartbeat(lane);
      @(negedge clk);
      thaw_heartbeats();
      first = ladder_strike(lane, STRIKE_HEARTBEAT);
      action = ladder_strike(other, STRIKE_HEARTBEAT);
      expect_equal("strike on the DMR pair stops the lanes", 64'(first),
                   64'(cv_ref_pkg::LADDER_FULL_RESET));
      ladder_follow(lane, first, vote_mask, prior);
    end else begin
      hold_halted_low(lane, 1'b1);
      request_sequence(SEQ_CMD_CHECKPOINT_BIT);
      action = seqreq_request(POST_CHECKPOINT, 1, outcome);
      expect_equal("checkpoint of the DMR pair taken", 64'(outcome), 64'(cv_ref_pkg::LADDER_TAKEN));
      wait ((lane_halt_o & vote_mask) == vote_mask || cycle > cycle_limit - 4000);
      repeat (HALT_STEP_LIMIT - 100) @(negedge clk);
      first = ladder_strike(lane, STRIKE_STEP);
      expect_equal("missed step in DMR stops the lanes", 64'(first),
                   64'(cv_ref_pkg::LADDER_FULL_RESET));
      ladder_follow(lane, first, vote_mask, prior);
      hold_halted_low(lane, 1'b0);
    end
    expect_wdt_status("WDT_STATUS after the strike");
    status = cv_ref_pkg::cv_ref_dpi_ladder_status(ladder, longint'(cycle));
    expect_equal($sformatf("rung of lane %0d", lane), 64'(status[2*lane+:2]), 64'(rung));
    reg_expect("CNT_RETIRED", REG_CNT_RETIRED, prior.retired);
  endtask

  // A device write of the DMR pair is held until the commit of the checkpoint at which the lost
  // lane rejoins, and then leaves once with egress ID bit 4 set.
  task automatic test_rollback_lost_held_write();
    logic [APB_DATA_W-1:0] value;
    int unsigned start;
    lost_script(1'b1);
    start_system(3'b111);
    ladder_start_after_boot();
    reg_write(REG_WDT_TIMEOUT, 32'd0);
    wait_retired(3'b111, 6, LOST_LIMIT);
    lost_rollback(1, 1'b0);
    start = cycle;
    do begin
      repeat (32) @(negedge clk);
      reg_read(REG_SEQ_STATUS, value);
    end while (value[SEQ_STATUS_HELD_LSB+:5] == 0 && held_aw_seen + voted_aw_seen == 0 &&
               cycle < start + LOST_LIMIT);
    expect_equal("SEQ_STATUS one write held in DMR", 64'(value[SEQ_STATUS_HELD_LSB+:5]), 1);
    expect_true("epoch not output-committed by the held write",
                !value[SEQ_STATUS_OUTPUT_COMMITTED_BIT]);
    repeat (1000) @(negedge clk);
    expect_equal("no device AW before the commit", 64'(held_aw_seen + voted_aw_seen), 0);
    wait_done(vote_mask, 200);
    lost_rejoin(1);
    wait_held_drained(20_000);
    expect_equal("held write leaves once with ID bit 4", 64'(held_aw_seen), 1);
    expect_equal("no device write without ID bit 4", 64'(voted_aw_seen), 0);
    expect_single_release();
    expect_equal("device writes out of program order", 64'(order_errors), 0);
    wait_done(3'b111, 200);
    expect_lockstep(3'b111);
  endtask

  // The lost lane does not report halted after the reset step of the rollback. It is left out
  // until the next checkpoint and rejoins there through a lane reset. With +climb it has had an
  // episode before, so its strike for the missed step is a rung-2 lane-reset request, which the
  // rollback drops.
  task automatic test_rollback_lost_no_halt();
    int lost;
    int action;
    if (!$value$plusargs("lane=%d", lost)) lost = 1;
    lost_script(1'b0);
    start_system(3'b111);
    ladder_start_after_boot();
    reg_write(REG_WDT_TIMEOUT, 32'd0);
    if ($test$plusargs("climb")) begin
      checked_lanes[lost] = 1'b0;
      repeat (300) @(negedge clk);
      lost_episode(lost, action);
      expect_equal("episode before the rollback", 64'(action), 64'(cv_ref_pkg::LADDER_RESYNC));
      checked_lanes[lost] = 1'b1;
    end
    wait_retired(3'b111, 6, LOST_LIMIT);
    lost_rollback(lost, 1'b1);
    expect_wdt_status("WDT_STATUS after the rollback");
    repeat (500) @(negedge clk);
    expect_equal("no sequence for the lost lane's strike", 64'(seq_opened), 64'(seq_closed));

    // A CTRL write that keeps two lanes enabled but one of the vote is refused
    reg_write(REG_CTRL, 32'(LANES'(1 << lost) | LANES'(1 << (lost == 0 ? 1 : 0))), 1'b1);
    reg_expect("CTRL after a write leaving one lane of the vote", REG_CTRL, 32'b111);
    lost_rejoin(lost);
    reg_expect("CNT_ROLLBACK", REG_CNT_ROLLBACK, 1);
    wait_done(3'b111, 200);
    expect_lockstep(3'b111);
    expect_equal("two-rail fault indication", 64'(sup_fault_o), 64'(RAIL_HEALTHY));
  endtask

  // TEST TABLE
  task automatic run_sequence_test(input string name, output logic found);
    found = 1'b1;
    case (name)
      "seqreq_checkpoint": begin
        cycle_limit = 2_000_000;
        test_seqreq_command(POST_CHECKPOINT);
      end
      "seqreq_rollback": begin
        cycle_limit = 2_000_000;
        test_seqreq_command(POST_ROLLBACK);
      end
      "seqreq_enable": begin
        cycle_limit = 2_000_000;
        test_seqreq_enable();
      end
      "seqreq_strike": begin
        cycle_limit = 1_000_000;
        test_seqreq_strike();
      end
      "seqreq_retire": begin
        cycle_limit = 3_000_000;
        test_seqreq_retire();
      end
      "seqreq_ladder_checkpoint_r2", "seqreq_ladder_checkpoint_r3": begin
        cycle_limit = 600_000;
        test_seqreq_ladder(HOST_CHECKPOINT, name == "seqreq_ladder_checkpoint_r2" ? 2 : 3);
      end
      "seqreq_ladder_rollback_r2", "seqreq_ladder_rollback_r3": begin
        cycle_limit = 600_000;
        test_seqreq_ladder(HOST_ROLLBACK, name == "seqreq_ladder_rollback_r2" ? 2 : 3);
      end
      "rollback_lost_strike_r1", "rollback_lost_strike_r2", "rollback_lost_strike_r3": begin
        profile = PROFILE_SCRIPT;
        cycle_limit = 600_000;
        test_rollback_lost_strike(name == "rollback_lost_strike_r1" ? 1 :
                                  (name == "rollback_lost_strike_r2" ? 2 : 3));
      end
      "rollback_lost_held_write": begin
        profile = PROFILE_SCRIPT;
        cycle_limit = 600_000;
        test_rollback_lost_held_write();
      end
      "rollback_lost_no_halt": begin
        profile = PROFILE_SCRIPT;
        cycle_limit = 600_000;
        test_rollback_lost_no_halt();
      end
      default: found = 1'b0;
    endcase
  endtask
