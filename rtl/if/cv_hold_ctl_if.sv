// Commit and discard of DMR held writes, and the drain flag the sequencer waits on.
interface cv_hold_ctl_if;
  logic commit;         // one cycle: every held write becomes committed
  logic discard;        // one cycle: drop every uncommitted held write
  logic drained;        // no committed write waits to be sent or for its B
  logic empty;          // no held write at all
  logic output_commit;  // one cycle: a device write left in TMR mode or by early release

  modport sequencer(output commit, output discard, input drained, input empty);

  modport hold_buffer(
      input commit,
      input discard,
      output drained,
      output empty,
      output output_commit
  );

  modport log(input output_commit);
endinterface
