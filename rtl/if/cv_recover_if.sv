// Recovery requests into the sequencer and the step results it reports back.
interface cv_recover_if;
  import cv_pkg::*;

  logic [LANES-1:0] resync_req;  // strike on a lane: resync it
  logic [LANES-1:0] lane_reset_req;  // reset the lane, then resync it
  logic [LANES-1:0] retire_req;  // leave the lane out of the vote for good
  logic             rollback_req;  // a fault that names no lane
  logic             full_reset_req;  // give up: halt the lanes and raise the fault rails
  logic             fault_req;  // raise the fault rails and keep running (lane retired)
  logic             rollback_refused;  // a rollback started now would be the second in the window
  logic             busy;  // a recovery sequence is under way
  logic             rollback_done;  // one cycle at the restart that ends a rollback
  logic             restart;  // one cycle at every restart
  logic [LANES-1:0] step_missed;  // one cycle: the lane missed a sequencer step
  logic [LANES-1:0] state_odd;  // one cycle: the lane was outvoted on a state word
  logic [LANES-1:0] left_out;  // lanes a rollback left out of the vote, not yet back

  modport requester(
      output resync_req,
      output lane_reset_req,
      output retire_req,
      output rollback_req,
      output full_reset_req,
      output fault_req,
      output rollback_refused,
      input busy,
      input rollback_done,
      input restart,
      input step_missed,
      input state_odd,
      input left_out
  );

  modport sequencer(
      input resync_req,
      input lane_reset_req,
      input retire_req,
      input rollback_req,
      input full_reset_req,
      input fault_req,
      input rollback_refused,
      output busy,
      output rollback_done,
      output restart,
      output step_missed,
      output state_odd,
      output left_out
  );
endinterface
