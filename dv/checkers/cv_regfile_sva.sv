// Assertions on the register file: APB completion, error responses and register invariants.
module cv_regfile_sva
  import cv_pkg::*;
#(
    parameter int unsigned COUNTERS = 23,
    parameter int unsigned SLOTS = 20
) (
    input logic                                             clk,
    input logic                                             rst_ni,
    input logic                                             psel_i,
    input logic                                             penable_i,
    input logic                                             pwrite_i,
    input logic       [      APB_ADDR_W-1:0]                word_addr,
    input logic       [      APB_DATA_W-1:0]                pwdata_i,
    input logic       [    APB_DATA_W/8-1:0]                pstrb_i,
    input logic                                             pready_o,
    input logic       [      APB_DATA_W-1:0]                prdata_o,
    input logic                                             pslverr_o,
    input logic       [           LANES-1:0]                lane_enable,
    input logic       [SCRUB_INTERVAL_W-1:0]                scrub_interval,
    input logic       [ CKPT_INTERVAL_W-1:0]                ckpt_interval,
    input logic       [    UNDO_COUNT_W-1:0]                log_high_water,
    input logic                                             sw_checkpoint,
    input logic                                             sw_rollback,
    input logic                                             dmr,
    input logic       [           LANES-1:0]                vote_mask,
    input seq_phase_e                                       seq_phase,
    input logic                                             recovering,
    input logic                                             ckpt_slot,
    input logic                                             epoch_unrecoverable,
    input logic                                             epoch_output_committed,
    input logic       [    UNDO_COUNT_W-1:0]                log_count,
    input logic       [  HOLD_WRITE_IDX_W:0]                held_writes,
    input logic       [                31:0]                last_recovery_cycles,
    input logic       [        IRQ_BITS-1:0]                irq_status,
    input logic       [        IRQ_BITS-1:0]                irq_enable,
    input logic                                             full_reset_req,
    input logic                                             irq_error_o,
    input logic       [        COUNTERS-1:0][COUNTER_W-1:0] counter,
    input logic       [           SLOTS-1:0]                event_valid,
    input event_t     [           SLOTS-1:0]                event_list,
    input event_t                                           last_event,
    input logic                                             inject_unlocked,
    input logic                                             beat_arm,
    input logic                                             sram_arm,
    input logic                                             undo_arm,
    input logic                                             heartbeat_start,
    input logic                                             tmr_flip
);

  // Counter index of the corrected-copy counter, the only one not fed by event records.
  localparam int unsigned TMR_COUNTER = 6;

  logic access;
  logic read;
  logic write;
  logic listed;
  logic read_only;
  logic [4:0] armed_count;
  logic [APB_DATA_W-1:0] seq_status_word;
  logic [COUNTERS-1:0] counter_written;
  logic [COUNTERS-1:0][COUNTER_W-1:0] counter_expected;
  logic [COUNTER_W-1:0] counter_step;
  logic [SLOTS-1:0] recovery_event;
  logic [SLOTS-1:0] log_event;
  event_t first_event;

  assign access = psel_i && penable_i;
  assign read = access && !pwrite_i;
  assign write = access && pwrite_i && rst_ni;

  // The map, field layout and event codes are restated here from the specification instead of
  // taken from the design.
  always_comb begin
    listed = 1'b0;
    for (int offset = 'h000; offset <= 'h018; offset += 4) begin
      if (word_addr == APB_ADDR_W'(offset)) listed = 1'b1;
    end
    for (int offset = 'h020; offset <= 'h024; offset += 4) begin
      if (word_addr == APB_ADDR_W'(offset)) listed = 1'b1;
    end
    for (int offset = 'h040; offset <= 'h058; offset += 4) begin
      if (word_addr == APB_ADDR_W'(offset)) listed = 1'b1;
    end
    for (int offset = 'h060; offset <= 'h070; offset += 4) begin
      if (word_addr == APB_ADDR_W'(offset)) listed = 1'b1;
    end
    for (int offset = 'h080; offset <= 'h088; offset += 4) begin
      if (word_addr == APB_ADDR_W'(offset)) listed = 1'b1;
    end
    for (int offset = 'h0a0; offset <= 'h0e8; offset += 4) begin
      if (word_addr == APB_ADDR_W'(offset)) listed = 1'b1;
    end
    for (int offset = 'h100; offset <= 'h12c; offset += 4) begin
      if (word_addr == APB_ADDR_W'(offset)) listed = 1'b1;
    end
    for (int offset = 'h140; offset <= 'h154; offset += 4) begin
      if (word_addr == APB_ADDR_W'(offset)) listed = 1'b1;
    end
  end

  always_comb begin
    read_only = 1'b0;
    case (word_addr)
      'h000, 'h014, 'h080, 'h084, 'h088, 'h0ac, 'h0c4, 'h0d4: read_only = 1'b1;
      default: ;
    endcase
    for (int offset = 'h100; offset <= 'h12c; offset += 4) begin
      if (word_addr == APB_ADDR_W'(offset) && offset != 'h118) read_only = 1'b1;
    end
  end

  assign armed_count = 5'(beat_arm) + 5'(sram_arm) + 5'(undo_arm) + 5'(heartbeat_start) +
      5'(tmr_flip);

  function automatic int unsigned counter_address(int unsigned index);
    if (index < 7) return 'h040 + 4 * index;
    if (index < 12) return 'h060 + 4 * (index - 7);
    if (index < 17) return 'h0b0 + 4 * (index - 12);
    if (index < 22) return 'h0d8 + 4 * (index - 17);
    return 'h154;
  endfunction

  function automatic logic counts(int unsigned index, event_t record);
    logic [4:0] code;
    code = record.kind;
    case (index)
      0, 1, 2: return (code == 5'd1) && (record.lane == LANE_W'(index));
      3: return (code == 5'd2) || (code == 5'd3);
      4: return code == 5'd22;
      5: return (code == 5'd23) || (code == 5'd21);
      7: return code == 5'd4;
      8: return code == 5'd5;
      9: return code == 5'd6;
      10: return code == 5'd7;
      11: return code == 5'd8;
      12: return code == 5'd12;
      13: return code == 5'd13;
      14: return code == 5'd14;
      15: return code == 5'd15;
      16: return code == 5'd24;
      17, 18, 19: return (code == 5'd26) && (record.lane == LANE_W'(index - 17));
      20: return code == 5'd18;
      21: return code == 5'd16;
      22: return code == 5'd20;
      default: return 1'b0;
    endcase
  endfunction

  always_comb begin
    for (int index = 0; index < COUNTERS; index++) begin
      counter_written[index] = write && (word_addr == APB_ADDR_W'(counter_address(index)));
    end
  end

  // Expected counter values
  always_comb begin
    for (int index = 0; index < COUNTERS; index++) begin
      logic [COUNTER_W:0] sum;
      counter_step = '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        counter_step += COUNTER_W'(event_valid[slot] && counts(index, event_list[slot]));
      end
      sum = (counter_written[index] ? '0 : {1'b0, counter[index]}) + {1'b0, counter_step};
      counter_expected[index] = sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0];
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [4:0] code;
      code = event_list[slot].kind;
      recovery_event[slot] = event_valid[slot] &&
          ((code == 5'd13) || (code == 5'd14) || (code == 5'd15) || (code == 5'd11) ||
           (code == 5'd18) || (code == 5'd16) || (code == 5'd28));
      log_event[slot] = event_valid[slot] && ((code == 5'd9) || (code == 5'd24));
    end
  end

  always_comb begin
    first_event = last_event;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (event_valid[slot]) first_event = event_list[slot];
    end
  end

  always_comb begin
    seq_status_word = '0;
    seq_status_word[0] = ckpt_slot;
    seq_status_word[1] = epoch_unrecoverable;
    seq_status_word[2] = epoch_output_committed;
    seq_status_word[3] = recovering;
    seq_status_word[7:4] = seq_phase;
    seq_status_word[16:8] = log_count;
    seq_status_word[24:20] = held_writes;
  end

  // APB COMPLETION
  a_pready :
  assert property (@(posedge clk) disable iff (!rst_ni) pready_o == access);
  a_pready_reset :
  assert property (@(posedge clk) !rst_ni |-> !pready_o);
  a_pslverr_phase :
  assert property (@(posedge clk) pslverr_o |-> pready_o);
  a_unmapped :
  assert property (@(posedge clk) disable iff (!rst_ni) access && !listed |-> pslverr_o);
  a_unmapped_zero :
  assert property (@(posedge clk) disable iff (!rst_ni) read && !listed |-> prdata_o == '0);
  a_mapped_read :
  assert property (@(posedge clk) disable iff (!rst_ni) read && listed |-> !pslverr_o);
  a_read_only_write :
  assert property (@(posedge clk) disable iff (!rst_ni) write && read_only |-> pslverr_o);
  a_id_read :
  assert property (@(posedge clk) disable iff (!rst_ni)
    read && word_addr == 12'h000 |-> prdata_o == 32'h4356_0100);

  // LANE ENABLE
  a_two_lanes :
  assert property (@(posedge clk) disable iff (!rst_ni) $countones(lane_enable) >= 2);
  a_ctrl_reject :
  assert property (@(posedge clk) disable iff (!rst_ni)
    write && word_addr == 12'h004 && pstrb_i[0] && $countones(
      pwdata_i[LANES-1:0] & vote_mask
  ) < 2 |-> pslverr_o ##1 $stable(
      lane_enable
  ));

  // CONFIGURATION LIMITS AND READ-BACK
  a_scrub_floor :
  assert property (@(posedge clk) disable iff (!rst_ni) scrub_interval >= 16'd64);
  a_high_water_cap :
  assert property (@(posedge clk) disable iff (!rst_ni) log_high_water <= 9'd256);
  a_ckpt_interval_read :
  assert property (@(posedge clk) disable iff (!rst_ni)
    read && word_addr == 12'h0a0 |-> prdata_o == ckpt_interval);
  a_high_water_read :
  assert property (@(posedge clk) disable iff (!rst_ni)
    read && word_addr == 12'h0a4 |-> prdata_o == 32'(log_high_water));
  a_high_water_write :
  assert property (@(posedge clk) disable iff (!rst_ni)
    write && word_addr == 12'h0a4 && (pstrb_i[1:0] == 2'b11) |=>
        log_high_water == (($past(
      pwdata_i[8:0]
  ) > 9'd256) ? 9'd256 : $past(
      pwdata_i[8:0]
  )));
  a_ckpt_interval_write :
  assert property (@(posedge clk) disable iff (!rst_ni)
    write && word_addr == 12'h0a0 && (pstrb_i == '1) |=> ckpt_interval == $past(
      pwdata_i
  ));

  // SEQUENCER COMMANDS AND STATUS
  a_sw_checkpoint :
  assert property (@(posedge clk) disable iff (!rst_ni) sw_checkpoint == $past(
      write && word_addr == 12'h0a8 && pstrb_i[0] && pwdata_i[0]
  ));
  a_sw_rollback :
  assert property (@(posedge clk) disable iff (!rst_ni) sw_rollback == $past(
      write && word_addr == 12'h0a8 && pstrb_i[0] && pwdata_i[1]
  ));
  a_seq_cmd_read :
  assert property (@(posedge clk) disable iff (!rst_ni)
    read && word_addr == 12'h0a8 |-> prdata_o == '0);
  a_seq_status_read :
  assert property (@(posedge clk) disable iff (!rst_ni)
    read && word_addr == 12'h0ac |-> prdata_o == seq_status_word);
  a_last_recovery_read :
  assert property (@(posedge clk) disable iff (!rst_ni)
    read && word_addr == 12'h0c4 |-> prdata_o == last_recovery_cycles);
  a_status_dmr :
  assert property (@(posedge clk) disable iff (!rst_ni)
    read && word_addr == 12'h014 |-> prdata_o[12] == dmr);

  // INTERRUPT
  a_irq_error :
  assert property (@(posedge clk) disable iff (!rst_ni)
    irq_error_o == ((|(irq_status & irq_enable)) || full_reset_req));
  a_irq_recovery :
  assert property (@(posedge clk) disable iff (!rst_ni) recovery_event != '0 |=> irq_status[9]);
  a_irq_log :
  assert property (@(posedge clk) disable iff (!rst_ni) log_event != '0 |=> irq_status[10]);

  // LAST EVENT
  a_last_event :
  assert property (@(posedge clk) disable iff (!rst_ni) event_valid != '0 |=> last_event == $past(
      first_event
  ));
  a_last_event_kept :
  assert property (@(posedge clk) disable iff (!rst_ni) event_valid == '0 |=> $stable(last_event));

  // ERROR INJECTION
  a_inject_locked_ctrl :
  assert property (@(posedge clk) disable iff (!rst_ni)
    write && word_addr == 12'h144 && !inject_unlocked |-> pslverr_o);
  a_inject_needs_key :
  assert property (@(posedge clk) disable iff (!rst_ni) armed_count != 0 |-> inject_unlocked);
  a_inject_one_armed :
  assert property (@(posedge clk) disable iff (!rst_ni) armed_count <= 1);
  a_inject_wrong_key :
  assert property (@(posedge clk) disable iff (!rst_ni)
    write && word_addr == 12'h140 && pwdata_i != 32'h1C0D_E5A5 |=> !inject_unlocked &&
        armed_count == 0);
  a_inject_one_shot_pulse :
  assert property (@(posedge clk) disable iff (!rst_ni)
    heartbeat_start || tmr_flip |=> armed_count == 0 && !inject_unlocked);

  // COUNTERS
  for (genvar index = 0; index < COUNTERS; index++) begin : g_counter
    a_monotonic :
    assert property (@(posedge clk) disable iff (!rst_ni)
      !counter_written[index] |=> counter[index] >= $past(
        counter[index]
    ));
    a_saturate :
    assert property (@(posedge clk) disable iff (!rst_ni)
      !counter_written[index] && counter[index] == '1 |=> counter[index] == '1);
    a_clear :
    assert property (@(posedge clk) disable iff (!rst_ni)
      counter_written[index] |=> counter[index] <= COUNTER_W'(SLOTS + 1));
    if (index != TMR_COUNTER) begin : g_event_count
      a_count :
      assert property (@(posedge clk) disable iff (!rst_ni) 1'b1 |=> counter[index] == $past(
          counter_expected[index]
      ));
    end
  end

endmodule

bind cv_regfile cv_regfile_sva #(
    .SLOTS(ranked_events.SLOTS)
) u_regfile_sva (
    .clk                   (clk),
    .rst_ni                (rst_ni),
    .psel_i                (psel_i),
    .penable_i             (penable_i),
    .pwrite_i              (pwrite_i),
    .word_addr             ({paddr_i[APB_ADDR_W-1:2], 2'b00}),
    .pwdata_i              (pwdata_i),
    .pstrb_i               (pstrb_i),
    .pready_o              (pready_o),
    .prdata_o              (prdata_o),
    .pslverr_o             (pslverr_o),
    .lane_enable           (cfg.lane_enable),
    .scrub_interval        (cfg.scrub_interval),
    .ckpt_interval         (cfg.ckpt_interval),
    .log_high_water        (cfg.log_high_water),
    .sw_checkpoint         (cfg.sw_checkpoint),
    .sw_rollback           (cfg.sw_rollback),
    .dmr                   (lanetime.dmr),
    .vote_mask             (lanetime.vote_mask),
    .seq_phase             (status.seq_phase),
    .recovering            (status.recovering),
    .ckpt_slot             (status.ckpt_slot),
    .epoch_unrecoverable   (status.epoch_unrecoverable),
    .epoch_output_committed(status.epoch_output_committed),
    .log_count             (status.log_count),
    .held_writes           (status.held_writes),
    .last_recovery_cycles  (status.last_recovery_cycles),
    .irq_status            (irq_status),
    .irq_enable            (irq_enable_q),
    .full_reset_req        (status.full_reset_req),
    .irq_error_o           (irq_error_o),
    .counter               (u_counters.counter_q),
    .event_valid           (ranked_events.valid),
    .event_list            (ranked_events.event_rec),
    .last_event            (u_counters.last_event_q),
    .inject_unlocked       (u_inject.state_q.unlocked),
    .beat_arm              (inject.beat_arm),
    .sram_arm              (inject.sram_arm),
    .undo_arm              (inject.undo_arm),
    .heartbeat_start       (inject.heartbeat_start),
    .tmr_flip              (tmr_flip)
);
