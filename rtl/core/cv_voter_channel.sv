// Grant, arrival tokens and two-of-three vote of one request channel.
module cv_voter_channel
  import cv_pkg::*;
#(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                           clk,
    input  logic                           rst_ni,
    input  logic                           restart_i,
    input  logic [   LANES-1:0]            vote_mask_i,
    input  logic [OFFSET_W-1:0]            skew_i,
    input  logic                           hold_i,
    input  logic                           grant_allow_i,   // may grant next cycle
    output logic                           grant_o,
    output logic [   COUNT_W:0]            pending_o,       // slots granted and not yet voted
    output logic                           slot_granted_o,  // grant whose arrival is due now
    output logic                           slot_beat_o,     // majority handed over a beat now
    input  logic [   LANES-1:0]            arrive_i,
    input  logic [   LANES-1:0]            head_valid_i,
    input  logic [   LANES-1:0][WIDTH-1:0] head_i,
    output logic [   LANES-1:0]            pop_o,
    output logic                           release_o,
    input  logic                           accept_i,
    output logic [   LANES-1:0][WIDTH-1:0] copy_o,
    output logic                           error_o,         // no majority or DMR mismatch
    output logic                           odd_o,
    output logic [  LANE_W-1:0]            odd_lane_o,
    output logic                           odd_stray_o,     // majority had no beat
    output logic                           corrected_o
);

  localparam int unsigned HISTORY = MAX_OFFSET + 1;
  localparam int unsigned INFLIGHT_W = $clog2(HISTORY + 2);

  typedef enum int unsigned {
    PAIR_01,
    PAIR_02,
    PAIR_12,
    PAIRS
  } pair_e;

  logic grant_q;
  logic grant_d;
  logic grant;
  logic [HISTORY-1:0] history_q;  // bit k is the grant of k + 1 cycles ago
  logic [HISTORY-1:0] history_d;
  logic [INFLIGHT_W-1:0] inflight;
  logic credit_ok;

  logic [LANES-1:0] arrive_masked;
  logic token_arrive;
  logic [LANES-1:0] queue_head;
  logic [COUNT_W-1:0] queue_count;
  logic queue_busy;
  logic queue_push;
  logic queue_pop;

  logic [LANES-1:0] head_token;
  logic head_token_valid;
  logic [LANES-1:0] has_beat;
  logic [LANES-1:0][WIDTH-1:0] known_head;
  logic [PAIRS-1:0] agree;
  logic full_vote;
  logic agreed;
  logic majority_beat;
  logic odd_found;
  logic [LANE_W-1:0] odd_lane;
  logic done;

  logic grant_corrected;
  logic history_corrected;
  logic queue_corrected;

  // GRANT
  assign grant = grant_q && !hold_i;

  always_comb begin
    inflight = INFLIGHT_W'(grant);
    for (int unsigned age = 0; age < MAX_OFFSET; age++) begin
      if (age < 32'(skew_i)) begin
        inflight += INFLIGHT_W'(history_q[age]);
      end
    end
  end

  // Pops of this cycle are not counted, which keeps the ready path out of the grant register at
  // the cost of one cycle of credit return.
  assign credit_ok = (COUNT_W + 1)'(queue_count) + (COUNT_W + 1)'(token_arrive) +
      (COUNT_W + 1)'(inflight) < (COUNT_W + 1)'(DEPTH);

  assign pending_o = (COUNT_W + 1)'(queue_count) + (COUNT_W + 1)'(token_arrive) +
      (COUNT_W + 1)'(inflight);

  assign grant_d = !restart_i && grant_allow_i && credit_ok;
  assign history_d = restart_i ? '0 : {history_q[HISTORY-2:0], grant};

  cv_tmr_reg #(
      .WIDTH(1)
  ) u_grant (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (grant_d),
      .q_o        (grant_q),
      .corrected_o(grant_corrected)
  );

  cv_tmr_reg #(
      .WIDTH(HISTORY)
  ) u_history (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (history_d),
      .q_o        (history_q),
      .corrected_o(history_corrected)
  );

  assign grant_o = grant;
  assign slot_granted_o = history_q[skew_i];

  // ARRIVAL TOKENS
  assign arrive_masked = arrive_i & vote_mask_i;
  assign token_arrive = |arrive_masked;
  assign slot_beat_o = (arrive_masked[0] && arrive_masked[1]) ||
      (arrive_masked[0] && arrive_masked[2]) || (arrive_masked[1] && arrive_masked[2]);

  // A token is queued only while the head cannot leave. With an empty queue the arriving token is
  // voted in its own cycle, which is the fixed-latency path.
  assign queue_busy = (queue_count != '0);
  assign queue_push = token_arrive && (queue_busy || !done);
  assign queue_pop = queue_busy && done;

  cv_voter_queue #(
      .WIDTH(LANES),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .clear_i    (restart_i),
      .push_i     (queue_push),
      .push_data_i(arrive_masked),
      .pop_i      (queue_pop),
      .head_o     (queue_head),
      .count_o    (queue_count),
      .corrected_o(queue_corrected)
  );

  assign head_token = queue_busy ? queue_head : arrive_masked;
  assign head_token_valid = queue_busy || token_arrive;

  // VOTE
  // The token is masked again so that a lane retired while its token waited no longer votes. A
  // lane named by the token whose FIFO is empty votes for no beat.
  assign has_beat = head_token & vote_mask_i & head_valid_i;

  assign agree[PAIR_01] = (has_beat[0] == has_beat[1]) && (!has_beat[0] || (head_i[0] == head_i[1]));
  assign agree[PAIR_02] = (has_beat[0] == has_beat[2]) && (!has_beat[0] || (head_i[0] == head_i[2]));
  assign agree[PAIR_12] = (has_beat[1] == has_beat[2]) && (!has_beat[1] || (head_i[1] == head_i[2]));

  assign full_vote = (vote_mask_i == {LANES{1'b1}});

  always_comb begin
    agreed = 1'b0;
    majority_beat = 1'b0;
    odd_found = 1'b0;
    odd_lane = '0;
    if (full_vote) begin
      if (agree[PAIR_01]) begin
        agreed = 1'b1;
        majority_beat = has_beat[0];
        odd_found = !agree[PAIR_02];
        odd_lane = LANE_W'(2);
      end else if (agree[PAIR_02]) begin
        agreed = 1'b1;
        majority_beat = has_beat[0];
        odd_found = 1'b1;
        odd_lane = LANE_W'(1);
      end else if (agree[PAIR_12]) begin
        agreed = 1'b1;
        majority_beat = has_beat[1];
        odd_found = 1'b1;
        odd_lane = LANE_W'(0);
      end
    end else begin
      unique case (vote_mask_i)
        3'b011: begin
          agreed = agree[PAIR_01];
          majority_beat = has_beat[0];
        end
        3'b101: begin
          agreed = agree[PAIR_02];
          majority_beat = has_beat[0];
        end
        3'b110: begin
          agreed = agree[PAIR_12];
          majority_beat = has_beat[1];
        end
        // Fewer than two lanes cannot vote. The register file refuses such a mask, and a lone
        // lane's beat is passed on rather than stopping the channel.
        default: begin
          agreed = 1'b1;
          majority_beat = |has_beat;
        end
      endcase
    end
  end

  assign release_o = head_token_valid && !hold_i && agreed && majority_beat;
  assign error_o = head_token_valid && !hold_i && !agreed;
  assign done = head_token_valid && !hold_i && agreed && (!majority_beat || accept_i);
  assign pop_o = {LANES{done}} & has_beat;

  assign odd_o = done && odd_found;
  assign odd_lane_o = odd_lane;
  assign odd_stray_o = !majority_beat;

  // PAYLOAD COPIES
  // A lane with an empty FIFO gives zeros to the vote, because its head is FIFO storage without
  // reset and the router decodes the copies in every cycle. Two agreeing lanes with beats still
  // outvote it, so a released copy is unchanged.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_known
    assign known_head[lane] = head_valid_i[lane] ? head_i[lane] : '0;
  end

  for (genvar copy = 0; copy < LANES; copy++) begin : g_copy
    cv_vote3 #(
        .WIDTH(WIDTH)
    ) u_vote (
        .a_i(known_head[0]),
        .b_i(known_head[1]),
        .c_i(known_head[2]),
        .y_o(copy_o[copy])
    );
  end

  assign corrected_o = grant_corrected || history_corrected || queue_corrected;

endmodule
