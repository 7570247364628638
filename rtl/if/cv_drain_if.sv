// Idle flags of the response sources, read by the sequencer before a replay and a restart.
interface cv_drain_if;
  logic egress_idle;  // nothing presented, owed or open on the egress port
  logic resp_idle;    // both order tables empty, nothing waiting to issue
  logic sram_idle;    // request queues, row pipeline and replay slot empty
  logic sram_fatal;   // a lane queue entry or a replay row was lost, raise the full-reset request
  logic sram_rollback;  // one cycle: a refused W beat lost lane data, roll back

  modport egress(output egress_idle);
  modport merge(output resp_idle);
  modport sram(output sram_idle, output sram_fatal, output sram_rollback);
  modport sequencer(
      input egress_idle,
      input resp_idle,
      input sram_idle,
      input sram_fatal,
      input sram_rollback
  );
endinterface
