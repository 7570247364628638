// Rollback rule of the sequencer: a discard follows a drain step that ended with the port idle.
module cv_rollback_rule_sva
  import cv_seq_pkg::*;
(
    input logic       clk,
    input logic       rst_ni,
    input seq_state_e state,
    input seq_state_e next_state,
    input logic       egress_idle,
    input logic       resp_idle,
    input logic       grant_enable,
    input logic       discard
);

  // Set when the drain step ends with the egress port and both order tables idle, cleared by the
  // first cycle that grants a lane. The hold buffer's discard relies on it, because with the port
  // and order tables idle every held write is wholly placed and answered, and without a grant no
  // lane starts another.
  logic quiet_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      quiet_q <= 1'b0;
    end else if (state == SEQ_RB_DRAIN && next_state != SEQ_RB_DRAIN) begin
      quiet_q <= egress_idle && resp_idle && !grant_enable;
    end else if (grant_enable) begin
      quiet_q <= 1'b0;
    end
  end

  discard_after_quiet_drain :
  assert property (@(posedge clk) disable iff (!rst_ni) !discard || (quiet_q && !grant_enable));

  discard_once :
  assert property (@(posedge clk) disable iff (!rst_ni) !discard || next_state != SEQ_DISCARD);

endmodule

`ifndef FORMAL
bind cv_sequencer cv_rollback_rule_sva u_cv_rollback_rule_sva (
    .clk         (clk),
    .rst_ni      (rst_ni),
    .state       (control_q.state),
    .next_state  (control_d.state),
    .egress_idle (drain.egress_idle),
    .resp_idle   (drain.resp_idle),
    .grant_enable(lanetime.grant_enable),
    .discard     (hold.discard)
);
`endif
