module cv_recovery_check
  import cv_pkg::*;
  import cv_ref_pkg::*;
#(
    parameter int unsigned SRAM_BYTES = 1 << 20
) (
    input logic [LANES-1:0] lane_state_req_valid_o,
    input logic [LANES-1:0][1:0] lane_state_req_op_o,
    input logic [LANES-1:0][STATE_INDEX_W-1:0] lane_state_req_index_o,
    input logic [LANES-1:0][STATE_DATA_W-1:0] lane_state_req_wdata_o,
    input logic [LANES-1:0] lane_state_rsp_valid_i,
    input logic [LANES-1:0][STATE_DATA_W-1:0] lane_state_rsp_rdata_i,
    input logic [LANES-1:0] lane_halted_i
);

  localparam int unsigned LANE_AREA = SRAM_BYTES - SYS_AREA_BYTES;
  localparam int unsigned RING = 16;
  localparam int unsigned ENTRY_CUT_CYCLES = 4;  // entry cycle and the largest lane offset

  typedef struct packed {
    logic [1:0] op;
    logic [STATE_INDEX_W-1:0] index;
  } pending_t;

  typedef struct packed {
    longint c;
    logic [1:0] op;
    logic [STATE_INDEX_W-1:0] index;
    logic [STATE_DATA_W-1:0] wdata;
  } issued_t;

  // SEQUENCE STATE
  logic open;
  int unsigned entry_cut;  // cycles of state-port traffic still cut by a reset's entry
  logic load_mode;
  logic read_seen;
  logic [LANES-1:0] active;  // vote mask when the sequence began
  logic [LANES-1:0] reset_set;
  logic [LANES-1:0] exempt;  // requests that an upset in the lane's outbound delay may have changed
  logic [LANES-1:0] leaving;  // retired in this cycle
  logic [LANES-1:0] retired_set;
  pending_t pending[LANES][$];
  logic [LANES-1:0] answered[STATE_WORDS];
  logic [STATE_DATA_W-1:0] answer[STATE_WORDS][LANES];
  logic [LANES-1:0] written[STATE_WORDS];
  logic [STATE_DATA_W-1:0] written_word[STATE_WORDS];
  issued_t issued[RING];

  // COMMITTED STATE
  logic committed_known;
  logic [STATE_DATA_W-1:0] committed_word[STATE_WORDS];

  int unsigned commits;
  int unsigned rollbacks;
  longint unsigned errors;
  longint unsigned checks;

  initial begin
    open = 1'b0;
    entry_cut = 0;
    load_mode = 1'b0;
    read_seen = 1'b0;
    active = '0;
    reset_set = '0;
    leaving = '0;
    retired_set = '0;
    committed_known = 1'b0;
    commits = 0;
    rollbacks = 0;
    errors = 0;
    checks = 0;
    for (int slot = 0; slot < RING; slot++)
    issued[slot] = '{c: -1, op: '0, index: '0, wdata: '0};
    forget_words();
  end

  function automatic void expect_true(input longint cycle, input string what, input logic ok);
    checks++;
    if (!ok) begin
      errors++;
      $display("SB-ERROR cycle=%0d %s", cycle, what);
    end
  endfunction

  function automatic void forget_words();
    for (int word = 0; word < STATE_WORDS; word++) begin
      answered[word] = '0;
      written[word]  = '0;
    end
  endfunction

  // SEQUENCE EVENTS
  function automatic void sequence_start(input logic [LANES-1:0] mask);
    if (open) return;
    open = 1'b1;
    load_mode = 1'b0;
    read_seen = 1'b0;
    active = mask;
    reset_set = '0;
    retired_set = '0;
    forget_words();
  endfunction

  // A power-on or supervisor reset starts the boot checkpoint.
  // Requests and answers seen in the entry cycle of the reset belong to the cut sequence, and a
  // lane with a larger offset can still answer a cut request up to 3 cycles later. They are
  // skipped rather than queued against the boot checkpoint. The logic is in reset then, so no
  // request of the boot checkpoint can fall in the skipped cycles.
  function automatic void power_reset(input logic [LANES-1:0] mask);
    open = 1'b0;
    entry_cut = ENTRY_CUT_CYCLES;
    for (int lane = 0; lane < LANES; lane++) pending[lane].delete();
    leaving = '0;
    sequence_start(mask);
  endfunction

  function automatic void power_on();
    committed_known = 1'b0;
  endfunction

  // A lane reset within a sequence. Once every active lane is reset the sequence is a
  // rollback, and its WRITE requests load the committed words.
  function automatic void lane_reset(input int lane);
    pending[lane].delete();
    if (!open) sequence_start(active);

    // A lane reset again in the load step has missed a WRITE, and the rollback leaves it out
    if (load_mode && reset_set[lane]) begin
      active[lane] = 1'b0;
      return;
    end
    reset_set[lane] = 1'b1;
    if ((active & ~reset_set) == '0) begin
      load_mode = 1'b1;
      forget_words();
    end
  endfunction

  // A lane retired through CTRL in a sequence leaves the sequence and gets no more requests.
  // Its requests in flight are dropped only after this cycle's answers, because the answer to a
  // request taken just before the reset still shows in the first reset cycle.
  function automatic void lane_retired(input int lane);
    leaving[lane] = 1'b1;
    retired_set[lane] = 1'b1;
    active[lane] = 1'b0;
  endfunction

  // STATE PORT
  function automatic void request(input longint cycle, input int lane, input longint common);
    logic [1:0] op;
    logic [STATE_INDEX_W-1:0] index;
    logic [STATE_DATA_W-1:0] wdata;
    int slot;
    op = lane_state_req_op_o[lane];
    index = lane_state_req_index_o[lane];
    wdata = lane_state_req_wdata_o[lane];

    // Kept in flight unchecked, so the lane's answer still pairs with it
    if (exempt[lane]) begin
      pending[lane].push_back('{op: op, index: index});
      if (op == STATE_WRITE) written[index][lane] = 1'b1;
      return;
    end

    expect_true(cycle, $sformatf("lane %0d state-port request while not halted", lane),
                lane_halted_i[lane]);
    expect_true(cycle, $sformatf("lane %0d state-port op %0d is not READ, WRITE or FLUSH", lane, op
                ), op != 2'd3);
    expect_true(cycle, $sformatf("lane %0d state-port request outside a sequence", lane), open);
    expect_true(cycle, $sformatf("lane %0d state-port request after its retirement", lane),
                !retired_set[lane]);

    // one request per common cycle, the same in every lane that gets it
    slot = int'(common % RING);
    if (issued[slot].c == common)
      expect_true(cycle, $sformatf(
                  "lane %0d state-port request differs at common cycle %0d", lane, common),
                  issued[slot].op == op && issued[slot].index == index &&
                  (op != STATE_WRITE || issued[slot].wdata == wdata));
    else issued[slot] = '{c: common, op: op, index: index, wdata: wdata};

    case (op)
      STATE_FLUSH: begin
        expect_true(cycle, $sformatf("FLUSH to lane %0d, which was reset in the sequence", lane),
                    !reset_set[lane]);
      end
      STATE_READ: begin
        read_seen = 1'b1;
        foreach (pending[lane][entry])
        expect_true(cycle, $sformatf("READ %0d to lane %0d before its FLUSH answered", index, lane),
                    pending[lane][entry].op != STATE_FLUSH);
      end
      STATE_WRITE: check_write(cycle, lane, index, wdata);
      default: ;
    endcase
    pending[lane].push_back('{op: op, index: index});
    expect_true(cycle, $sformatf(
                "lane %0d has more than %0d state-port requests in flight", lane, STATE_IN_FLIGHT),
                pending[lane].size() <= STATE_IN_FLIGHT);
  endfunction

  function automatic void check_write(input longint cycle, input int lane,
                                      input logic [STATE_INDEX_W-1:0] index,
                                      input logic [STATE_DATA_W-1:0] wdata);
    longint unsigned voted;
    int ok;
    int odd_lane;
    int too_few;
    if (load_mode) begin
      if (committed_known)
        expect_true(cycle, $sformatf(
                    "rollback WRITE %0d to lane %0d expected=%h seen=%h",
                    index,
                    lane,
                    committed_word[index],
                    wdata
                    ), wdata == committed_word[index]);
    end else begin
      // A lane that rejoins has been in reset since its retirement and is only written
      if (!reset_set[lane] && active[lane])
        expect_true(cycle, $sformatf("WRITE %0d to lane %0d before its READ answered", index, lane),
                    answered[index][lane]);
      cv_ref_dpi_state_vote(32'(answered[index]), answer[index][0], answer[index][1],
                            answer[index][2], voted, ok, odd_lane, too_few);
      expect_true(cycle, $sformatf(
                  "WRITE %0d with fewer than two answers (mask %b)", index, answered[index]),
                  too_few == 0);
      expect_true(cycle, $sformatf("WRITE %0d after a failed state vote", index), ok != 0);
      if (ok != 0)
        expect_true(cycle, $sformatf(
                    "WRITE %0d to lane %0d expected voted=%h seen=%h", index, lane, voted, wdata),
                    wdata == voted);
    end
    if (written[index] == '0) written_word[index] = wdata;
    written[index][lane] = 1'b1;
  endfunction

  function automatic void response(input longint cycle, input int lane);
    pending_t head;
    expect_true(cycle, $sformatf("lane %0d state-port response with nothing in flight", lane),
                pending[lane].size() != 0);
    if (pending[lane].size() == 0) return;
    head = pending[lane].pop_front();
    if (head.op == STATE_READ) begin
      answer[head.index][lane]   = lane_state_rsp_rdata_i[lane];
      answered[head.index][lane] = 1'b1;
    end
  endfunction

  // Called every cycle with the offsets the lane time of the sequence runs on.
  function automatic void sample (input longint cycle,
                                  input logic [LANES-1:0][OFFSET_W-1:0] offset);
    if (entry_cut != 0) begin
      entry_cut--;
      return;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_state_rsp_valid_i[lane]) response(cycle, lane);
      if (leaving[lane]) pending[lane].delete();
      leaving[lane] = 1'b0;
      if (lane_state_req_valid_o[lane]) request(cycle, lane, cycle - longint'(offset[lane]));
    end
  endfunction

  // RESTART
  // A sequence that read state commits; one that loaded every active lane after resetting it
  // rolls back.
  function automatic void restart(input chandle model, input longint cycle);
    logic any_write;
    if (!open) return;
    open = 1'b0;
    any_write = 1'b0;
    for (int word = 0; word < STATE_WORDS; word++) any_write |= written[word] != '0;
    if (!load_mode && !read_seen) return;

    for (int word = 0; word < STATE_WORDS; word++)
    expect_true(cycle, $sformatf(
                "state word %0d written to lanes %b of active %b", word, written[word], active),
                (written[word] & active) == active);
    if (load_mode) begin
      expect_true(cycle, "rollback loaded no state", any_write);
      cv_ref_dpi_rollback(model, cycle);
      rollbacks++;
    end else begin
      for (int word = 0; word < STATE_WORDS; word++) committed_word[word] = written_word[word];
      committed_known = 1'b1;
      cv_ref_dpi_commit(model, cycle);
      commits++;
    end
  endfunction

`ifndef CV_TB_GLS
  // SRAM BACKDOOR
  function automatic logic [ROW_BITS-1:0] read_row(input longint unsigned offset);
    int unsigned row;
    row = int'(offset >> ROW_SEL_LSB);
    case (offset[ROW_SEL_LSB-1:BANK_SEL_LSB])
      3'd0: return u_dut.u_sram_ctrl.g_bank[0].u_bank.u_ram.mem[row];
      3'd1: return u_dut.u_sram_ctrl.g_bank[1].u_bank.u_ram.mem[row];
      3'd2: return u_dut.u_sram_ctrl.g_bank[2].u_bank.u_ram.mem[row];
      3'd3: return u_dut.u_sram_ctrl.g_bank[3].u_bank.u_ram.mem[row];
      3'd4: return u_dut.u_sram_ctrl.g_bank[4].u_bank.u_ram.mem[row];
      3'd5: return u_dut.u_sram_ctrl.g_bank[5].u_bank.u_ram.mem[row];
      3'd6: return u_dut.u_sram_ctrl.g_bank[6].u_bank.u_ram.mem[row];
      default: return u_dut.u_sram_ctrl.g_bank[7].u_bank.u_ram.mem[row];
    endcase
  endfunction

  function automatic void split_row(input logic [ROW_BITS-1:0] row,
                                    output longint unsigned phys[9]);
    logic [9*64-1:0] wide;
    wide = (9 * 64)'(row);
    for (int part = 0; part < 9; part++) phys[part] = wide[part*64+:64];
  endfunction

  // The whole lane area against the model's image at the last commit. A codeword that does not
  // decode is counted apart, because its contents cannot be compared.
  function automatic void check_image(input chandle model, input longint cycle,
                                      output int unsigned mismatches,
                                      output int unsigned uncorrectable);
    longint unsigned phys[9];
    int bad;
    mismatches = 0;
    uncorrectable = 0;
    for (longint unsigned offset = 0; offset < LANE_AREA; offset += ROW_BYTES) begin
      split_row(read_row(offset), phys);
      mismatches += cv_ref_dpi_image_row(model, offset, phys, bad);
      uncorrectable += bad;
    end
    expect_true(cycle, $sformatf(
                "lane area equals the committed image (%0d bytes differ)", mismatches),
                mismatches == 0);
    expect_true(cycle, $sformatf("lane area decodes (%0d uncorrectable codewords)", uncorrectable),
                uncorrectable == 0);
  endfunction

  // A checkpoint slot against the words of the last commit.
  function automatic void check_slot(input longint cycle, input int slot,
                                     output int unsigned mismatches);
    longint unsigned phys[9];
    longint unsigned data[8];
    int bad;
    longint unsigned base;
    mismatches = 0;
    base = longint'(LANE_AREA) + longint'(slot) * CKPT_SLOT_BYTES;
    for (int word = 0; word < STATE_WORDS; word += 8) begin
      split_row(read_row(base + longint'(word) * 8), phys);
      cv_ref_dpi_decode_row(phys, data, bad);
      for (int k = 0; k < 8; k++) begin
        if (bad != 0 || data[k] != committed_word[word+k]) begin
          mismatches++;
          if (mismatches <= 4)
            $display(
                "SB-ERROR cycle=%0d slot %0d word %0d expected=%h seen=%h",
                cycle,
                slot,
                word + k,
                committed_word[word+k],
                data[k]
            );
        end
      end
    end
    expect_true(cycle, $sformatf("checkpoint slot %0d holds the committed words", slot),
                committed_known && mismatches == 0);
  endfunction

`else
  // The gate-level bench reads no RAM contents, so the lane-area image and the checkpoint slots
  // are not compared there. Every comparison left out is counted.
  int unsigned backdoor_skipped = 0;

  function automatic void check_image(input chandle model, input longint cycle,
                                      output int unsigned mismatches,
                                      output int unsigned uncorrectable);
    mismatches = 0;
    uncorrectable = 0;
    backdoor_skipped++;
  endfunction

  function automatic void check_slot(input longint cycle, input int slot,
                                     output int unsigned mismatches);
    mismatches = 0;
    backdoor_skipped++;
  endfunction

  final $display("INFO gate-level bench left out %0d recovery image and slot comparisons",
                 backdoor_skipped);
`endif

endmodule
