// Event staging, compaction of the first two posted events and record encoding.
module cv_evlog_stage
  import cv_pkg::*;
#(
    parameter  int unsigned SLOTS   = 20,
    parameter  int unsigned TAKE    = 2,
    localparam int unsigned COUNT_W = $clog2(SLOTS + 1),
    localparam int unsigned FREE_W  = $clog2(EVENT_QUEUE_DEPTH + 1)
) (
    input  logic                        clk,
    input  logic                        rst_ni,
    input  logic      [      SLOTS-1:0] post_valid_i,
    input  event_t    [      SLOTS-1:0] post_event_i,
    input  logic      [TIMESTAMP_W-1:0] timestamp_i,
    input  logic      [     FREE_W-1:0] free_i,
    output logic      [       TAKE-1:0] push_o,
    output ecc_word_t [       TAKE-1:0] push_word_o,
    output logic      [    COUNT_W-1:0] dropped_o,
    output logic                        tmr_corrected_o
);

  localparam int unsigned EVENT_W = $bits(event_t);
  localparam ecc_check_t POISON = ECC_CHECK_W'(2'b11);
  localparam int unsigned GROUP = 4;
  localparam int unsigned GROUPS = (SLOTS + GROUP - 1) / GROUP;
  localparam int unsigned GROUP_W = $clog2(GROUP + 1);

  if (TAKE != 2 || EVENT_QUEUE_DEPTH < TAKE || SLOTS < TAKE) begin : g_bad_take
    $error("cv_evlog_stage: the slot select is built for two records a cycle");
  end

  typedef struct packed {
    logic [TAKE-1:0]  push;
    logic [SLOTS-1:0] left;  // staged events that found no room
  } compact_t;

  logic [1:0] corrected;

  // STAGING REGISTER
  // Payloads and the timestamp are plain flops with one parity bit each. The parity follows the
  // record to the encoder, and a mismatch there poisons the check bits so a wrong record is
  // never written with valid check bits.
  logic [SLOTS-1:0] staged_valid;
  event_t [SLOTS-1:0] staged_event;
  logic [SLOTS-1:0] staged_parity;
  logic [TIMESTAMP_W-1:0] staged_time;
  logic staged_time_parity;

  cv_tmr_reg #(
      .WIDTH(SLOTS)
  ) u_staged_valid (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (post_valid_i),
      .q_o        (staged_valid),
      .corrected_o(corrected[0])
  );

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      staged_event[slot]  <= post_event_i[slot];
      staged_parity[slot] <= ^post_event_i[slot];
    end
    staged_time <= timestamp_i;
    staged_time_parity <= ^timestamp_i;
  end

  // SLOT SELECT
  // Record 0 takes the first valid slot and record 1 the second. Each slot looks at the slots
  // ahead of it through OR trees rather than a running count, to keep the select shallow.
  logic [TAKE-1:0][SLOTS-1:0] pick;
  logic [SLOTS-1:0] any_ahead;
  logic [SLOTS-1:0] two_ahead;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_pick
    if (slot == 0) begin : g_first
      assign any_ahead[slot] = 1'b0;
      assign two_ahead[slot] = 1'b0;
    end else begin : g_rest
      assign any_ahead[slot] = |staged_valid[slot-1:0];
      assign two_ahead[slot] = |(staged_valid[slot-1:0] & any_ahead[slot-1:0]);
    end

    assign pick[0][slot] = staged_valid[slot] && !any_ahead[slot];
    assign pick[1][slot] = staged_valid[slot] && any_ahead[slot] && !two_ahead[slot];
  end

  // ACCEPT
  // Records held for the encoder count as queue entries, so the queue never overflows.
  compact_t compact_q;
  compact_t compact_d;
  logic [FREE_W-1:0] room;

  assign room = free_i - FREE_W'(compact_q.push[0]) - FREE_W'(compact_q.push[1]);

  always_comb begin
    compact_d.push[0] = (|staged_valid) && (room != '0);
    compact_d.push[1] = (|(staged_valid & any_ahead)) && (room > FREE_W'(1));
    compact_d.left = staged_valid & ~(pick[0] & {SLOTS{compact_d.push[0]}}) &
        ~(pick[1] & {SLOTS{compact_d.push[1]}});
  end

  cv_tmr_reg #(
      .WIDTH($bits(compact_t))
  ) u_compact (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (compact_d),
      .q_o        (compact_q),
      .corrected_o(corrected[1])
  );

  // COMPACTED RECORDS
  logic [TAKE-1:0][RECORD_W-1:0] record_q;
  logic [TAKE-1:0] record_parity_q;

  for (genvar take = 0; take < TAKE; take++) begin : g_compact
    event_t chosen;
    logic   chosen_parity;

    always_comb begin
      chosen = '0;
      chosen_parity = 1'b0;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        chosen = chosen | (staged_event[slot] & {EVENT_W{pick[take][slot]}});
        chosen_parity = chosen_parity | (staged_parity[slot] & pick[take][slot]);
      end
    end

    always_ff @(posedge clk) begin
      record_q[take] <= {chosen.syndrome, chosen.addr, chosen.lane, chosen.kind, staged_time};
      record_parity_q[take] <= chosen_parity ^ staged_time_parity;
    end
  end

  // ENCODE
  for (genvar take = 0; take < TAKE; take++) begin : g_encode
    ecc_check_t check;
    logic bad;

    cv_secded_enc u_enc (
        .data_i (record_q[take]),
        .check_o(check)
    );

    assign bad = (^record_q[take]) != record_parity_q[take];
    assign push_word_o[take].data = record_q[take];
    assign push_word_o[take].check = bad ? check ^ POISON : check;
  end

  assign push_o = compact_q.push;

  // DROP COUNT
  // Dropped slots are counted by groups of four and a short adder tree.
  logic [GROUPS*GROUP-1:0] left;
  logic [GROUPS-1:0][GROUP_W-1:0] group_count;

  assign left = (GROUPS * GROUP)'(compact_q.left);

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    assign group_count[group] = GROUP_W'(left[group*GROUP]) + GROUP_W'(left[group*GROUP+1]) +
        GROUP_W'(left[group*GROUP+2]) + GROUP_W'(left[group*GROUP+3]);
  end

  always_comb begin
    logic [COUNT_W-1:0] low_sum;
    logic [COUNT_W-1:0] high_sum;
    low_sum  = '0;
    high_sum = '0;
    for (int unsigned group = 0; group < GROUPS; group++) begin
      if (group < GROUPS / 2) begin
        low_sum = low_sum + COUNT_W'(group_count[group]);
      end else begin
        high_sum = high_sum + COUNT_W'(group_count[group]);
      end
    end
    dropped_o = low_sum + high_sum;
  end

  assign tmr_corrected_o = |corrected;

endmodule
