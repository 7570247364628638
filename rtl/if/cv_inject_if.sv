// One-shot error-injection requests from the register file and their firing reports.
interface cv_inject_if;
  import cv_pkg::*;

  // LANE BEAT
  logic beat_arm;  // held until a lane fires it
  logic [LANE_W-1:0] beat_lane;
  channel_e beat_channel;
  logic [INJECT_WORD_W-1:0] beat_word;  // 32-bit slice of the payload
  logic [INJECT_MASK_W-1:0] beat_mask;
  logic beat_fired[LANES];  // one cycle, gathered from the ingresses

  // LANE HEARTBEAT
  logic heartbeat_start;  // one cycle
  logic [LANE_W-1:0] heartbeat_lane;
  logic [INJECT_CYCLES_W-1:0] heartbeat_cycles;

  // SRAM ROW WRITE AND UNDO-LOG ENTRY
  logic sram_arm;  // held until fired
  logic [SRAM_OFFSET_W-1:0] sram_addr;  // byte offset, selects bank and row
  logic sram_fired;
  logic undo_arm;  // held until fired
  logic undo_fired;
  logic [INJECT_BIT_W-1:0] flip_bit0;
  logic [INJECT_BIT_W-1:0] flip_bit1;
  logic flip_two;  // flip bit1 too

  modport regfile(
      output beat_arm,
      output beat_lane,
      output beat_channel,
      output beat_word,
      output beat_mask,
      input beat_fired,
      output heartbeat_start,
      output heartbeat_lane,
      output heartbeat_cycles,
      output sram_arm,
      output sram_addr,
      input sram_fired,
      output undo_arm,
      input undo_fired,
      output flip_bit0,
      output flip_bit1,
      output flip_two
  );

  modport lane(
      input beat_arm,
      input beat_lane,
      input beat_channel,
      input beat_word,
      input beat_mask,
      input heartbeat_start,
      input heartbeat_lane,
      input heartbeat_cycles
  );

  modport sram(
      input sram_arm,
      input sram_addr,
      output sram_fired,
      input flip_bit0,
      input flip_bit1,
      input flip_two
  );

  modport undo(input undo_arm, output undo_fired, input flip_bit0, input flip_bit1, input flip_two);
endinterface
