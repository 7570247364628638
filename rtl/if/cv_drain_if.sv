// Idle flags of the response sources, read by the sequencer before a replay and a restart.
interface cv_drain_if;
  logic egress_idle;  // nothing presented, owed or open on the egress port
  logic resp_idle;    // both order tables empty, nothing waiting to issue
  logic sram_idle;    // request queues, row pipeline and replay slot empty

  modport egress(output egress_idle);
  modport merge(output resp_idle);
  modport sram(output sram_idle);
  modport sequencer(input egress_idle, input resp_idle, input sram_idle);
endinterface
