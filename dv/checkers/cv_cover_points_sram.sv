// Test plan cover points read from the SRAM controller's ports and the links between its parts.

`define CV_COVER_SRAM(name, expr) \
  name : cover property (@(posedge clk) disable iff (!rst_ni) expr);

module cv_cover_points_sram
  import cv_pkg::*;
  import cv_row_pkg::*;
#(
    parameter int unsigned SRAM_BYTES = SRAM_BYTES_FULL
) (
    input logic clk,
    input logic rst_ni,
    input logic sram_idle,

    // Lane port
    input logic                      ar_valid,
    input logic                      ar_ready,
    input axi_ax_t                   ar,
    input logic    [ORDER_IDX_W-1:0] ar_tag,
    input logic                      aw_valid,
    input logic                      aw_ready,
    input axi_ax_t                   aw,
    input logic    [ORDER_IDX_W-1:0] aw_tag,
    input logic                      r_valid,
    input logic                      r_ready,
    input logic                      r_last,
    input logic    [ORDER_IDX_W-1:0] r_tag,
    input logic                      b_valid,
    input logic                      b_ready,
    input logic    [ORDER_IDX_W-1:0] b_tag,

    // Row pipeline requesters
    input logic                       lane_valid,
    input op_ctrl_t                   lane_ctrl,
    input logic      [ROW_STRB_W-1:0] lane_strb,
    input row_addr_t                  word_row,
    input row_addr_t                  rec_row,
    input row_addr_t                  replay_row,
    input row_addr_t                  scrub_row,
    input row_addr_t                  fix_row,
    input logic      [     CANDS-1:0] cand_take,
    input logic                       scrub_overdue,
    input logic                       fix_push,
    input logic                       fix_pop,

    // Bank ports
    input logic      row_req,
    input row_addr_t row_addr,
    input logic      row_scrub,
    input logic      row_overdue,
    input logic      row_grant,
    input logic      read_req,
    input row_addr_t read_addr,
    input logic      row_write,
    input row_addr_t row_write_addr,
    input sram_row_t row_write_data,

    // Undo-log hand-off
    input logic                       handoff_valid,
    input logic                       handoff_ready,
    input row_addr_t                  handoff_row_addr,
    input word_mark_e [ROW_WORDS-1:0] handoff_mark,

    // Row pipeline events
    input logic   access_valid,
    input event_t access_event
);

  localparam int unsigned ROWS = SRAM_BYTES / ROW_BYTES / SRAM_BANKS;
  localparam int unsigned LANE_BYTES = SRAM_BYTES - SYS_AREA_BYTES;
  localparam int unsigned HISTORY = 16;
  localparam int unsigned FIX_DEPTH = 16;
  localparam int unsigned PIPE_WINDOW = 3;  // takes this close share the row pipeline
  localparam int unsigned ORDER_SLOTS = 1 << ORDER_IDX_W;
  localparam int unsigned CODEWORD_W = SRAM_OFFSET_W - WORD_SEL_LSB;

  typedef logic [31:0] stamp_t;
  typedef logic [CODEWORD_W-1:0] codeword_t;

  function automatic logic [SRAM_BANK_W-1:0] bank_of(row_addr_t addr);
    return addr[SRAM_BANK_W-1:0];
  endfunction

  function automatic logic [ROW_FIELD_W-1:0] row_of(row_addr_t addr);
    return addr[SRAM_ROW_ADDR_W-1:SRAM_BANK_W];
  endfunction

  function automatic codeword_t codeword_of(logic [AXI_ADDR_W-1:0] addr);
    return addr[SRAM_OFFSET_W-1:WORD_SEL_LSB];
  endfunction

  function automatic logic ue_mark(word_mark_e mark);
    return (mark == MARK_UE_ODD) || (mark == MARK_UE_EVEN);
  endfunction

  // CYCLE STAMP
  stamp_t now_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) now_q <= '0;
    else now_q <= now_q + 1'b1;
  end

  // TAKES INTO THE ROW PIPELINE
  logic lane_take;
  logic scrub_take;
  logic write_take;
  logic fix_take;
  row_addr_t lane_row;

  assign lane_take = cand_take[CAND_LANE];
  assign scrub_take = cand_take[CAND_SCRUB];
  assign fix_take = cand_take[CAND_FIX];
  assign write_take = cand_take[CAND_LANE] || cand_take[CAND_WORD] || cand_take[CAND_REC] ||
      cand_take[CAND_REPLAY];
  assign lane_row = lane_ctrl.row_addr;

  // Recent lane writes, scrubs and other row writes, newest first
  row_addr_t [HISTORY-1:0] lane_rows_q;
  stamp_t    [HISTORY-1:0] lane_stamps_q;
  logic      [HISTORY-1:0] lane_live_q;
  logic      [HISTORY-1:0] lane_written_q;
  row_addr_t [PIPE_WINDOW-1:0] scrub_rows_q;
  logic      [PIPE_WINDOW-1:0] scrub_live_q;
  row_addr_t [PIPE_WINDOW-1:0] write_rows_q;
  logic      [PIPE_WINDOW-1:0] write_live_q;
  row_addr_t write_row;

  always_comb begin
    write_row = lane_row;
    if (cand_take[CAND_WORD]) write_row = word_row;
    if (cand_take[CAND_REC]) write_row = rec_row;
    if (cand_take[CAND_REPLAY]) write_row = replay_row;
  end

  // The oldest lane write of the written row that is still unwritten lands now.
  logic [HISTORY-1:0] lands;

  always_comb begin
    lands = '0;
    if (row_write) begin
      for (int index = HISTORY - 1; index >= 0; index--) begin
        if (lane_live_q[index] && !lane_written_q[index] && lane_rows_q[index] == row_write_addr &&
            lands == '0) begin
          lands[index] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      lane_rows_q <= '0;
      lane_stamps_q <= '0;
      lane_live_q <= '0;
      lane_written_q <= '0;
      scrub_rows_q <= '0;
      scrub_live_q <= '0;
      write_rows_q <= '0;
      write_live_q <= '0;
    end else begin
      if (lane_take) begin
        lane_rows_q <= {lane_rows_q[HISTORY-2:0], lane_row};
        lane_stamps_q <= {lane_stamps_q[HISTORY-2:0], now_q};
        lane_live_q <= {lane_live_q[HISTORY-2:0], 1'b1};
        lane_written_q <= {lane_written_q[HISTORY-2:0] | lands[HISTORY-2:0], 1'b0};
      end else begin
        lane_written_q <= lane_written_q | lands;
      end
      scrub_rows_q <= {scrub_rows_q[PIPE_WINDOW-2:0], scrub_row};
      scrub_live_q <= {scrub_live_q[PIPE_WINDOW-2:0], scrub_take};
      write_rows_q <= {write_rows_q[PIPE_WINDOW-2:0], write_row};
      write_live_q <= {write_live_q[PIPE_WINDOW-2:0], write_take};
    end
  end

  // BANK CONFLICT
  // Two requests meet at one bank in one cycle: the row pipeline's read, the lane read port or
  // the row write.
  logic bank_conflict;

  assign bank_conflict = (read_req && row_req && bank_of(read_addr) == bank_of(row_addr)) ||
      (read_req && row_write && bank_of(read_addr) == bank_of(row_write_addr)) ||
      (row_req && row_write && bank_of(row_addr) == bank_of(row_write_addr));

  `CV_COVER_SRAM(cp_bank_conflict, bank_conflict)

  // WRITES ONTO AN UNCORRECTABLE CODEWORD
  // A partial write onto such a codeword writes nothing and posts SRAM_UE from the row pipeline,
  // which only lane writes do in the lane area. A full write replaces it, so the old row on the
  // hand-off holds the mark and the row written beside it decodes clean there.
  row_words_t new_words;
  logic [ROW_WORDS-1:0][ECC_SYND_W-1:0] new_syndrome;
  logic full_on_ue;
  logic partial_on_ue;
  row_addr_t event_row;

  assign new_words = row_split(row_write_data);

  for (genvar word = 0; word < ROW_WORDS; word++) begin : g_new_syndrome
    cv_sram_syndrome u_syndrome (
        .word_i    (new_words[word]),
        .syndrome_o(new_syndrome[word])
    );
  end

  always_comb begin
    full_on_ue = 1'b0;
    for (int unsigned word = 0; word < ROW_WORDS; word++) begin
      if (ue_mark(handoff_mark[word]) && new_syndrome[word] == '0) full_on_ue = 1'b1;
    end
  end

  assign event_row = access_event.addr[SRAM_OFFSET_W-1:BANK_SEL_LSB];

  always_comb begin
    partial_on_ue = 1'b0;
    if (access_valid && access_event.kind == EVT_SRAM_UE &&
        32'(access_event.addr[SRAM_OFFSET_W-1:0]) < LANE_BYTES) begin
      for (int unsigned index = 0; index < HISTORY; index++) begin
        if (lane_live_q[index] && lane_rows_q[index] == event_row &&
            now_q - lane_stamps_q[index] < 32'(HISTORY)) begin
          partial_on_ue = 1'b1;
        end
      end
    end
  end

  `CV_COVER_SRAM(cp_full_write_on_ue, handoff_valid && handoff_ready && row_write && full_on_ue)
  `CV_COVER_SRAM(cp_partial_on_ue, partial_on_ue)

  // HAND-OFFS
  logic handoff_fire;
  logic handoff_fire_q;
  row_addr_t handoff_row_q;

  assign handoff_fire = handoff_valid && handoff_ready;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      handoff_fire_q <= 1'b0;
      handoff_row_q <= '0;
    end else begin
      handoff_fire_q <= handoff_fire;
      handoff_row_q <= handoff_row_addr;
    end
  end

  `CV_COVER_SRAM(cp_handoff_two_banks, handoff_fire && handoff_fire_q &&
      bank_of(handoff_row_addr) != bank_of(handoff_row_q))

  // PATROL
  // The pointer of a bank wraps when a patrol read of its row 0 follows one of its last row.
  logic [SRAM_BANKS-1:0][ROW_FIELD_W-1:0] patrol_row_q;
  logic [SRAM_BANKS-1:0] patrol_seen_q;
  logic [SRAM_BANKS-1:0] patrol_wrap;
  logic patrol_behind_write;
  logic write_behind_patrol;
  logic patrol_behind_lane;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      patrol_row_q <= '0;
      patrol_seen_q <= '0;
    end else if (scrub_take) begin
      patrol_row_q[bank_of(scrub_row)] <=
          row_of(scrub_row);
      patrol_seen_q[bank_of(scrub_row)] <= 1'b1;
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < SRAM_BANKS; bank++) begin
      patrol_wrap[bank] = scrub_take &&
          bank_of(scrub_row) == SRAM_BANK_W'(bank) &&
          row_of(scrub_row) == '0 && patrol_seen_q[bank] &&
          32'(patrol_row_q[bank]) == ROWS - 1;
    end
  end

  // A patrol read and a row write of one row taken within the pipeline's length, either first
  always_comb begin
    patrol_behind_write = 1'b0;
    write_behind_patrol = 1'b0;
    for (int unsigned index = 0; index < PIPE_WINDOW; index++) begin
      if (scrub_take && write_live_q[index] &&
          write_rows_q[index] == scrub_row) begin
        patrol_behind_write = 1'b1;
      end
      if (write_take && scrub_live_q[index] && scrub_rows_q[index] == write_row) begin
        write_behind_patrol = 1'b1;
      end
    end
  end

  // A patrol taken before the row write of a lane write to its row reads the row as that write
  // leaves it, so a write-back due before the write is not made.
  always_comb begin
    patrol_behind_lane = 1'b0;
    for (int unsigned index = 0; index < HISTORY; index++) begin
      if (scrub_take && lane_live_q[index] && !lane_written_q[index] && !lands[index] &&
          lane_rows_q[index] == scrub_row &&
          now_q - lane_stamps_q[index] <= 32'(PIPE_WINDOW)) begin
        patrol_behind_lane = 1'b1;
      end
    end
  end

  `CV_COVER_SRAM(cp_patrol_wrap_b0, patrol_wrap[0])
  `CV_COVER_SRAM(cp_patrol_wrap_b1, patrol_wrap[1])
  `CV_COVER_SRAM(cp_patrol_wrap_b2, patrol_wrap[2])
  `CV_COVER_SRAM(cp_patrol_wrap_b3, patrol_wrap[3])
  `CV_COVER_SRAM(cp_patrol_wrap_b4, patrol_wrap[4])
  `CV_COVER_SRAM(cp_patrol_wrap_b5, patrol_wrap[5])
  `CV_COVER_SRAM(cp_patrol_wrap_b6, patrol_wrap[6])
  `CV_COVER_SRAM(cp_patrol_wrap_b7, patrol_wrap[7])
  `CV_COVER_SRAM(cp_patrol_same_row_write_first, patrol_behind_write)
  `CV_COVER_SRAM(cp_patrol_same_row_patrol_first, write_behind_patrol)
  `CV_COVER_SRAM(cp_patrol_overdue, (row_grant && row_scrub && row_overdue && read_req &&
      bank_of(read_addr) == bank_of(row_addr)) ||
      (scrub_take && scrub_overdue && lane_valid))
  `CV_COVER_SRAM(cp_idle_with_patrol, sram_idle && row_req && row_scrub)

  // SAME-ROW LANE WRITES
  // The younger write is taken before the older one's row write, so it must take the forwarded
  // row.
  logic same_row_pending;

  always_comb begin
    same_row_pending = 1'b0;
    for (int unsigned index = 0; index < HISTORY; index++) begin
      if (lane_take && lane_live_q[index] && !lane_written_q[index] && !lands[index] &&
          lane_rows_q[index] == lane_row && now_q - lane_stamps_q[index] <= 32'(PIPE_WINDOW)) begin
        same_row_pending = 1'b1;
      end
    end
  end

  `CV_COVER_SRAM(cp_same_row_back_to_back, same_row_pending)

  // DROPPED CORRECTION WRITE-BACK
  // A lane write of the row issues after the correction was queued and before the write-back
  // issues, so the write-back re-reads a row that carries no error.
  localparam int unsigned FIX_COUNT_W = $clog2(FIX_DEPTH + 1);

  stamp_t [FIX_DEPTH-1:0] fix_stamps_q;
  logic [FIX_COUNT_W-1:0] fix_count_q;
  logic writeback_dropped;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      fix_stamps_q <= '0;
      fix_count_q <= '0;
    end else begin
      if (fix_pop) begin
        for (int unsigned index = 0; index + 1 < FIX_DEPTH; index++) begin
          fix_stamps_q[index] <= fix_stamps_q[index+1];
        end
      end
      if (fix_push) begin
        fix_stamps_q[fix_count_q-FIX_COUNT_W'(fix_pop)] <= now_q;
      end
      fix_count_q <= fix_count_q + FIX_COUNT_W'(fix_push) - FIX_COUNT_W'(fix_pop);
    end
  end

  always_comb begin
    writeback_dropped = 1'b0;
    if (fix_take && fix_count_q != '0) begin
      for (int unsigned index = 0; index < HISTORY; index++) begin
        if (lane_live_q[index] && lane_rows_q[index] == fix_row &&
            lane_stamps_q[index] >= fix_stamps_q[0]) begin
          writeback_dropped = 1'b1;
        end
      end
    end
  end

  `CV_COVER_SRAM(cp_writeback_dropped_correction, writeback_dropped)
  `CV_COVER_SRAM(cp_writeback_dropped_patrol, patrol_behind_lane)

  // READ AND WRITE OF ONE CODEWORD IN FLIGHT
  // Taken between the AR or AW handshake and the last R beat or the B of the same order tag
  logic [ORDER_SLOTS-1:0] read_open_q;
  logic [ORDER_SLOTS-1:0] write_open_q;
  codeword_t [ORDER_SLOTS-1:0] read_codeword_q;
  codeword_t [ORDER_SLOTS-1:0] write_codeword_q;
  logic read_write_overlap;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      read_open_q <= '0;
      write_open_q <= '0;
      read_codeword_q <= '0;
      write_codeword_q <= '0;
    end else begin
      if (r_valid && r_ready && r_last) read_open_q[r_tag] <= 1'b0;
      if (b_valid && b_ready) write_open_q[b_tag] <= 1'b0;
      if (ar_valid && ar_ready) begin
        read_open_q[ar_tag] <= 1'b1;
        read_codeword_q[ar_tag] <= codeword_of(ar.addr);
      end
      if (aw_valid && aw_ready) begin
        write_open_q[aw_tag] <= 1'b1;
        write_codeword_q[aw_tag] <= codeword_of(aw.addr);
      end
    end
  end

  always_comb begin
    read_write_overlap = 1'b0;
    for (int unsigned slot = 0; slot < ORDER_SLOTS; slot++) begin
      if (ar_valid && ar_ready && write_open_q[slot] &&
          write_codeword_q[slot] == codeword_of(ar.addr)) begin
        read_write_overlap = 1'b1;
      end
      if (aw_valid && aw_ready && read_open_q[slot] &&
          read_codeword_q[slot] == codeword_of(aw.addr)) begin
        read_write_overlap = 1'b1;
      end
    end
  end

  `CV_COVER_SRAM(cp_read_write_overlap, read_write_overlap)

  // BURSTS AND ROWS
  // A burst's row operations share its order tag. One that comes back to the burst's first row
  // after another row is a second entry, and one with no strobe set reaches its row only with
  // zero strobes.
  logic in_burst_q;
  logic [ORDER_IDX_W-1:0] burst_tag_q;
  row_addr_t burst_row_q;
  logic burst_left_q;
  logic same_burst;
  logic reenters;

  assign same_burst = in_burst_q && lane_ctrl.tag == burst_tag_q;
  assign reenters = lane_take && same_burst && burst_left_q && lane_row == burst_row_q &&
      lane_ctrl.logged;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      in_burst_q <= 1'b0;
      burst_tag_q <= '0;
      burst_row_q <= '0;
      burst_left_q <= 1'b0;
    end else if (lane_take) begin
      in_burst_q <= !lane_ctrl.last;
      burst_tag_q <= lane_ctrl.tag;
      if (!same_burst) begin
        burst_row_q <= lane_row;
        burst_left_q <= 1'b0;
      end else if (lane_row != burst_row_q) begin
        burst_left_q <= 1'b1;
      end
    end
  end

  `CV_COVER_SRAM(cp_wrap_reenters_row, reenters)
  `CV_COVER_SRAM(cp_zero_strobe_row, lane_take && lane_strb == '0 &&
      32'({lane_row, {BANK_SEL_LSB{1'b0}}}) < LANE_BYTES)

endmodule

bind cv_sram_ctrl cv_cover_points_sram #(
    .SRAM_BYTES(SRAM_BYTES)
) u_cover_points_sram (
    .clk              (clk),
    .rst_ni           (rst_ni),
    .sram_idle        (idle.sram_idle),
    .ar_valid         (lane.ar_valid),
    .ar_ready         (lane.ar_ready),
    .ar               (lane.ar),
    .ar_tag           (lane.ar_tag),
    .aw_valid         (lane.aw_valid),
    .aw_ready         (lane.aw_ready),
    .aw               (lane.aw),
    .aw_tag           (lane.aw_tag),
    .r_valid          (lane.r_valid),
    .r_ready          (lane.r_ready),
    .r_last           (lane.r.last),
    .r_tag            (lane.r_tag),
    .b_valid          (lane.b_valid),
    .b_ready          (lane.b_ready),
    .b_tag            (lane.b_tag),
    .lane_valid       (lane_valid),
    .lane_ctrl        (lane_ctrl),
    .lane_strb        (lane_data.strb),
    .word_row         (word_head.addr[SRAM_OFFSET_W-1:BANK_SEL_LSB]),
    .rec_row          (rec_head.addr[SRAM_OFFSET_W-1:BANK_SEL_LSB]),
    .replay_row       (replay_head.row_addr),
    .scrub_row        (scrub_row_addr),
    .fix_row          (fix_row_addr),
    .cand_take        (cand_take),
    .scrub_overdue    (scrub_overdue),
    .fix_push         (u_read_pipe.u_fix_queue.push_i),
    .fix_pop          (u_read_pipe.u_fix_queue.pop_i),
    .row_req          (row_req),
    .row_addr         (row_addr),
    .row_scrub        (row_scrub),
    .row_overdue      (row_overdue),
    .row_grant        (row_grant),
    .read_req         (read_req),
    .read_addr        (read_addr),
    .row_write        (row_write),
    .row_write_addr   (row_write_addr),
    .row_write_data   (row_write_data),
    .handoff_valid    (handoff.valid),
    .handoff_ready    (handoff.ready),
    .handoff_row_addr (handoff.row_addr),
    .handoff_mark     (handoff.mark),
    .access_valid     (access_valid),
    .access_event     (access_event)
);
