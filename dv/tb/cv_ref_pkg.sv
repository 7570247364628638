package cv_ref_pkg;

  // MODEL LIFETIME
  import "DPI-C" function chandle cv_ref_dpi_new(longint unsigned sram_bytes, int verbose);
  import "DPI-C" function void cv_ref_dpi_free(chandle handle);

  // ABSOLUTE-CYCLE EVENTS
  import "DPI-C" function void cv_ref_dpi_cycle(chandle handle, longint cycle);
  import "DPI-C" function void cv_ref_dpi_por(chandle handle, longint cycle, int active);
  import "DPI-C" function void cv_ref_dpi_sup_request(chandle handle, longint cycle, int level);
  import "DPI-C" function void cv_ref_dpi_lane_reset_rise(chandle handle, longint cycle);
  import "DPI-C" function void cv_ref_dpi_apb(chandle handle, longint cycle, int write, int unsigned addr,
                                              int unsigned wdata, int unsigned strb, int unsigned rdata,
                                              int slverr);
  import "DPI-C" function void cv_ref_dpi_sys_irq(chandle handle, longint cycle, int unsigned lines);
  import "DPI-C" function void cv_ref_dpi_irq_error(chandle handle, longint cycle, int level);
  import "DPI-C" function void cv_ref_dpi_fault(chandle handle, longint cycle, int unsigned rails,
                                                int in_sequence);
  import "DPI-C" function longint cv_ref_dpi_halt_fall(chandle handle, int lane, longint cycle);

  // REQUEST SIDE, LANE-RELATIVE
  import "DPI-C" function void cv_ref_dpi_lane_req(
    chandle handle, int lane, longint t, int unsigned beats, int unsigned ready, int halt,
    int reset, int unsigned aw_id, longint unsigned aw_addr, int unsigned aw_fields, longint unsigned w_lo,
    longint unsigned w_hi, int unsigned w_strb, int w_last, int unsigned ar_id,
    longint unsigned ar_addr, int unsigned ar_fields);
  import "DPI-C" function void cv_ref_dpi_align(chandle handle, longint t);

  // EGRESS PORT
  import "DPI-C" function void cv_ref_dpi_egress_req(
    chandle handle, longint cycle, int channel, int valid, int ready, int unsigned id,
    longint unsigned addr, int unsigned fields, longint unsigned w_lo, longint unsigned w_hi,
    int unsigned w_strb, int w_last);
  import "DPI-C" function void cv_ref_dpi_egress_r(chandle handle, longint cycle, int handshake,
                                                   int unsigned id, longint unsigned lo,
                                                   longint unsigned hi, int unsigned resp, int last);
  import "DPI-C" function void cv_ref_dpi_egress_b(chandle handle, longint cycle, int handshake,
                                                   int unsigned id, int unsigned resp);
  import "DPI-C" function void cv_ref_dpi_egress_ready(chandle handle, longint cycle, int rready,
                                                       int bready);

  // RESPONSE SIDE, COMMON CYCLE
  import "DPI-C" function void cv_ref_dpi_lane_rsp(
    chandle handle, int lane, longint c, int rvalid, int rready, int unsigned rid,
    longint unsigned r_lo, longint unsigned r_hi, int unsigned rresp, int rlast, int bvalid,
    int bready, int unsigned bid, int unsigned bresp, int unsigned irq, int halt, int reset);
  import "DPI-C" function void cv_ref_dpi_common_end(chandle handle, longint c);

  // INJECTION AND QUERIES
  import "DPI-C" function void cv_ref_dpi_sram_flip(chandle handle, longint cycle,
                                                    longint unsigned offset,
                                                    int unsigned phys_bit);
  import "DPI-C" function void cv_ref_dpi_sram_queue_upset(chandle handle, longint cycle,
                                                          int unsigned queue_number,
                                                          longint unsigned w_lo,
                                                          longint unsigned w_hi);
  import "DPI-C" function void cv_ref_dpi_lane_upset(chandle handle, longint cycle, int lane);
  import "DPI-C" function void cv_ref_dpi_lane_port_upset(chandle handle, int lane,
                                                         longint first_cycle,
                                                         longint last_cycle);
  import "DPI-C" function int unsigned cv_ref_dpi_active_offset(chandle handle, int lane);
  import "DPI-C" function int unsigned cv_ref_dpi_skew(chandle handle);
  import "DPI-C" function int unsigned cv_ref_dpi_vote_mask(chandle handle);
  import "DPI-C" function int unsigned cv_ref_dpi_run_mask(chandle handle);

  // RESULTS
  import "DPI-C" function void cv_ref_dpi_finish(chandle handle, longint cycle);
  import "DPI-C" function string cv_ref_dpi_next_error(chandle handle);
  import "DPI-C" function longint unsigned cv_ref_dpi_errors(chandle handle);
  import "DPI-C" function longint unsigned cv_ref_dpi_checks(chandle handle);
  import "DPI-C" function void cv_ref_dpi_latency(chandle handle, output longint beats,
                                                  output longint dev_max, output longint dev_min,
                                                  output longint excused,
                                                  output longint idle_beats,
                                                  output longint idle_max,
                                                  output longint idle_min);
  import "DPI-C" function longint unsigned cv_ref_dpi_device_writes(chandle handle,
                                                                    longint unsigned addr);

  // RECOVERY
  import "DPI-C" function void cv_ref_dpi_halt_rise(chandle handle, longint c);
  import "DPI-C" function void cv_ref_dpi_recovery_reset(chandle handle, int lane, longint cycle);
  import "DPI-C" function void cv_ref_dpi_lane_missed(chandle handle, int lane, longint cycle);
  import "DPI-C" function void cv_ref_dpi_lane_left_out(chandle handle, int lane, longint cycle);
  import "DPI-C" function void cv_ref_dpi_lane_retired(chandle handle, int lane, longint cycle);
  import "DPI-C" function void cv_ref_dpi_commit(chandle handle, longint cycle);
  import "DPI-C" function void cv_ref_dpi_rollback(chandle handle, longint cycle);
  import "DPI-C" function int cv_ref_dpi_sup_suspect(chandle handle);
  import "DPI-C" function int cv_ref_dpi_sup_honored(chandle handle);
  import "DPI-C" function int unsigned cv_ref_dpi_undo_entries(chandle handle);
  import "DPI-C" function int cv_ref_dpi_undo_unrecoverable(chandle handle);
  import "DPI-C" function longint unsigned cv_ref_dpi_lane_area(chandle handle);
  import "DPI-C" function int cv_ref_dpi_image_row(chandle handle, longint unsigned offset,
                                                   input longint unsigned phys[9],
                                                   output int uncorrectable);
  import "DPI-C" function int cv_ref_dpi_row_now(chandle handle, longint unsigned offset,
                                                 input longint unsigned phys[9],
                                                 output longint unsigned decoded);
  import "DPI-C" function void cv_ref_dpi_decode_row(input longint unsigned phys[9],
                                                     output longint unsigned data[8],
                                                     output int uncorrectable);
  import "DPI-C" function void cv_ref_dpi_state_vote(int unsigned mask, longint unsigned w0,
                                                     longint unsigned w1, longint unsigned w2,
                                                     output longint unsigned word, output int ok,
                                                     output int odd_lane, output int too_few);

  // DMR HOLD BUFFER ORDER
  import "DPI-C" function chandle cv_ref_dpi_hold_new();
  import "DPI-C" function void cv_ref_dpi_hold_free(chandle hold);
  import "DPI-C" function int cv_ref_dpi_hold_place(chandle hold, longint unsigned addr,
                                                    int unsigned serial, int unsigned beats,
                                                    int unsigned id, output int unsigned early);
  import "DPI-C" function int unsigned cv_ref_dpi_hold_count(chandle hold);
  import "DPI-C" function void cv_ref_dpi_hold_commit(chandle hold);
  import "DPI-C" function int unsigned cv_ref_dpi_hold_rollback(chandle hold);
  import "DPI-C" function int cv_ref_dpi_hold_drain_one(chandle hold);
  import "DPI-C" function int unsigned cv_ref_dpi_hold_released_count(chandle hold);
  import "DPI-C" function int unsigned cv_ref_dpi_hold_released_serial(chandle hold,
                                                                       int unsigned index);
  import "DPI-C" function int cv_ref_dpi_hold_b(chandle hold, int unsigned id, int unsigned resp);

  // ESCALATION LADDER
  // Actions and strike outcomes as the model numbers them
  typedef enum int {
    LADDER_NONE       = 0,
    LADDER_RESYNC     = 1,
    LADDER_LANE_RESET = 2,
    LADDER_RETIRE     = 3,
    LADDER_ROLLBACK   = 4,
    LADDER_FULL_RESET = 5,
    LADDER_CHECKPOINT = 6
  } ladder_action_e;

  typedef enum int {
    LADDER_OPENED  = 0,
    LADDER_LOGGED  = 1,
    LADDER_IGNORED = 2,
    LADDER_FAULT   = 3,
    LADDER_TAKEN   = 4,
    LADDER_HELD    = 5,
    LADDER_DROPPED = 6
  } ladder_outcome_e;

  typedef enum int {
    REQUEST_CHECKPOINT = 0,
    REQUEST_ROLLBACK   = 1
  } seq_request_e;

  import "DPI-C" function chandle cv_ref_dpi_ladder_new(int unsigned window);
  import "DPI-C" function void cv_ref_dpi_ladder_free(chandle ladder);
  import "DPI-C" function void cv_ref_dpi_ladder_set_window(chandle ladder, int unsigned window);
  import "DPI-C" function void cv_ref_dpi_ladder_reset(chandle ladder, int unsigned enabled);
  import "DPI-C" function int cv_ref_dpi_ladder_strike(chandle ladder, int lane, int unsigned cause,
                                                       longint cycle, output int outcome,
                                                       output int unsigned rung);
  import "DPI-C" function int cv_ref_dpi_ladder_fault(chandle ladder, longint cycle, int allowed);
  import "DPI-C" function void cv_ref_dpi_ladder_checkpoint(chandle ladder, longint cycle);
  import "DPI-C" function void cv_ref_dpi_ladder_disable(chandle ladder, int lane);
  import "DPI-C" function int cv_ref_dpi_ladder_retire(chandle ladder, int lane);
  import "DPI-C" function void cv_ref_dpi_ladder_enable(chandle ladder, int lane);
  import "DPI-C" function void cv_ref_dpi_ladder_restart(chandle ladder, longint cycle);
  import "DPI-C" function int cv_ref_dpi_ladder_request(chandle ladder, int unsigned request,
                                                        longint cycle, int allowed,
                                                        output int outcome);
  import "DPI-C" function void cv_ref_dpi_ladder_left_out(chandle ladder, int lane);
  import "DPI-C" function int cv_ref_dpi_ladder_started(chandle ladder);
  import "DPI-C" function int cv_ref_dpi_ladder_rollback(chandle ladder);
  import "DPI-C" function int unsigned cv_ref_dpi_ladder_status(chandle ladder, longint cycle);
  import "DPI-C" function int unsigned cv_ref_dpi_ladder_mask(chandle ladder);
  import "DPI-C" function int cv_ref_dpi_ladder_full_reset(chandle ladder);
  import "DPI-C" function int cv_ref_dpi_ladder_halted(chandle ladder);
  import "DPI-C" function int cv_ref_dpi_ladder_busy(chandle ladder);

  // WATCHDOG STRIKE PREDICTION
  localparam int unsigned STRIKE_STATE_WINDOW = 64;
  localparam int unsigned STRIKE_STEP_BEFORE = 16;
  localparam int unsigned STRIKE_STEP_AFTER = 64;

  import "DPI-C" function chandle cv_ref_dpi_strike_new();
  import "DPI-C" function void cv_ref_dpi_strike_attach(chandle model, chandle strike);
  import "DPI-C" function void cv_ref_dpi_strike_reset(chandle strike, longint cycle);
  import "DPI-C" function void cv_ref_dpi_strike_apb_write(chandle strike, longint cycle,
                                                           int unsigned addr, int unsigned wdata,
                                                           int slverr);
  import "DPI-C" function void cv_ref_dpi_strike_restart(chandle strike, longint restart);
  import "DPI-C" function void cv_ref_dpi_strike_halt(chandle strike, longint c);
  import "DPI-C" function void cv_ref_dpi_strike_retire(chandle strike, int lane, longint cycle);
  import "DPI-C" function void cv_ref_dpi_strike_stopped(chandle strike, longint cycle);
  import "DPI-C" function void cv_ref_dpi_strike_heartbeat(chandle strike, longint c,
                                                           int unsigned mask,
                                                           int unsigned heartbeat0,
                                                           int unsigned heartbeat1,
                                                           int unsigned heartbeat2);
  import "DPI-C" function void cv_ref_dpi_strike_expect(chandle strike, int lane,
                                                        int unsigned cause, longint lo,
                                                        longint hi, int pending, string label);
  import "DPI-C" function void cv_ref_dpi_strike_sequence_end(chandle strike, int rollback);
  import "DPI-C" function void cv_ref_dpi_strike_excuse_monitor(chandle strike, int lane,
                                                                longint cycle);
  import "DPI-C" function void cv_ref_dpi_strike_record(chandle strike, int lane,
                                                        int unsigned cause, longint cycle);
  import "DPI-C" function void cv_ref_dpi_strike_settle(chandle strike, longint now);
  import "DPI-C" function void cv_ref_dpi_strike_finish(chandle strike, longint now);
  import "DPI-C" function string cv_ref_dpi_strike_next_error(chandle strike);
  import "DPI-C" function longint unsigned cv_ref_dpi_strike_errors(chandle strike);
  import "DPI-C" function longint unsigned cv_ref_dpi_strike_checks(chandle strike);
  import "DPI-C" function void cv_ref_dpi_strike_counts(
      chandle strike, output longint unsigned records, output longint unsigned explained,
      output longint unsigned excused, output longint unsigned matched,
      output longint unsigned waived, output longint unsigned unjudged);

  // EVENT LOG
  // First slot of each source in rank order, as the model numbers them
  localparam int unsigned EVENT_SLOT_VOTER = 0;
  localparam int unsigned EVENT_SLOT_SRAM = 3;
  localparam int unsigned EVENT_SLOT_EGRESS = 5;
  localparam int unsigned EVENT_SLOT_REPLICATOR = 7;
  localparam int unsigned EVENT_SLOT_SEQUENCER = 10;
  localparam int unsigned EVENT_SLOT_UNDO = 13;
  localparam int unsigned EVENT_SLOT_HOLD = 14;
  localparam int unsigned EVENT_SLOT_WATCHDOG = 15;
  localparam int unsigned EVENT_SLOT_REGFILE = 18;

  import "DPI-C" function chandle cv_ref_dpi_evlog_new();
  import "DPI-C" function void cv_ref_dpi_evlog_free(chandle log);
  import "DPI-C" function void cv_ref_dpi_evlog_power_on(chandle log, longint first_cycle);
  import "DPI-C" function void cv_ref_dpi_evlog_origin(chandle log, longint first_cycle);
  import "DPI-C" function void cv_ref_dpi_evlog_port_open(chandle log, longint lo, longint hi);
  import "DPI-C" function void cv_ref_dpi_evlog_supervisor_reset(chandle log, longint from_cycle,
                                                                 longint to_cycle);
  import "DPI-C" function int cv_ref_dpi_evlog_post(chandle log, longint lo, longint hi,
                                                    int unsigned slot, int unsigned code, int lane,
                                                    string label);
  import "DPI-C" function void cv_ref_dpi_evlog_addr(chandle log, int handle,
                                                     longint unsigned addr);
  import "DPI-C" function void cv_ref_dpi_evlog_syndrome_is(chandle log, int handle,
                                                            int unsigned value,
                                                            int unsigned mask);
  import "DPI-C" function void cv_ref_dpi_evlog_optional(chandle log, int handle);
  import "DPI-C" function void cv_ref_dpi_evlog_injection(chandle log, longint fired_lo,
                                                          longint fired_hi, int unsigned kind,
                                                          int lane, longint unsigned addr);
  import "DPI-C" function void cv_ref_dpi_evlog_tmr_injection(chandle log, longint write_cycle,
                                                              int unsigned offset,
                                                              int unsigned copy);
  import "DPI-C" function void cv_ref_dpi_evlog_strike(chandle log, longint cause_lo,
                                                       longint cause_hi, int lane,
                                                       int unsigned cause, int opened,
                                                       int unsigned rung);
  import "DPI-C" function void cv_ref_dpi_evlog_wdt_timeout(chandle log, longint changed,
                                                            int unsigned timeout);
  import "DPI-C" function void cv_ref_dpi_evlog_sram_read_error(chandle log, longint lo,
                                                                longint hi,
                                                                longint unsigned offset,
                                                                longint unsigned window,
                                                                int unsigned count,
                                                                int unsigned bit0,
                                                                int unsigned bit1,
                                                                int second_word);
  import "DPI-C" function int unsigned cv_ref_dpi_evlog_syndrome(int unsigned count,
                                                                 int unsigned bit0,
                                                                 int unsigned bit1);
  import "DPI-C" function void cv_ref_dpi_evlog_counts(chandle log, longint at,
                                                       output int unsigned records_min,
                                                       output int unsigned records_max,
                                                       output int unsigned drops_min,
                                                       output int unsigned drops_max,
                                                       output int unsigned uncertain);
  import "DPI-C" function void cv_ref_dpi_evlog_drops_seen(chandle log, int unsigned drops);
  // Fates at a supervisor reset: bit 0 discarded, bit 1 dropped and counted, bit 2 written
  import "DPI-C" function int unsigned cv_ref_dpi_evlog_reset_fates(chandle log, int handle,
                                                                    longint reset_first);
  import "DPI-C" function void cv_ref_dpi_evlog_check_start(chandle log);
  import "DPI-C" function string cv_ref_dpi_evlog_check_record(chandle log, int unsigned index,
                                                               longint unsigned lo,
                                                               longint unsigned hi);
  import "DPI-C" function string cv_ref_dpi_evlog_check_end(chandle log);
  import "DPI-C" function string cv_ref_dpi_evlog_last_label(chandle log);
  import "DPI-C" function int cv_ref_dpi_evlog_last_match(chandle log);

  // AX fields as {qos, prot, cache, lock, burst, size, len}
  function automatic int unsigned pack_ax(logic [7:0] len, logic [2:0] size, logic [1:0] burst,
                                          logic lock, logic [3:0] cache, logic [2:0] prot,
                                          logic [3:0] qos);
    return int'({qos, prot, cache, lock, burst, size, len});
  endfunction

endpackage
