-- SIZES

const
  NL: 3;
  NR: 2;
  NLOG: 2;
  NHOLD: 2;
  NNET: 2;
  NPC: 8;          -- two passes of a four-step program
  HIGH_WATER: 1;
  BOOT_PC: 0;
  MAX_UPSETS: 2;   -- lane upsets between supervisor resets

type
  lane_t: scalarset(NL);
  row_t: 0..NR-1;
  pc_t: 0..NPC-1;
  data_t: 0..NPC;  -- NPC stands for power-up contents
  rung_t: 0..3;
  count_t: 0..3;
  budget_t: 0..MAX_UPSETS;
  logidx_t: 0..NLOG-1;
  holdidx_t: 0..NHOLD-1;
  netidx_t: 0..NNET-1;

  lmode_t: enum { RUN, HALTED, OFF };
  fault_t: enum { NOFAULT, DIVERGED, HUNG };
  cmd_t: enum { C_NONE, C_HALT, C_FLUSH, C_READ, C_WRITE };
  rsp_t: enum { R_HALTED, R_FLUSHED, R_STATE, R_WRITTEN };
  phase_t: enum { IDLE, HALTING, FLUSHING, READING, WRITING, DRAINING,
                  RB_HALTING, REPLAYING, RB_WRITING, STOPPED };
  held_t: enum { H_HELD, H_COMMITTED, H_SENT };

  lane_r: record
    mode: lmode_t;
    pc: pc_t;
    fault: fault_t;
    cmd: cmd_t;
    arg: pc_t;
    word: pc_t;
    wordbad: boolean;
    done: boolean;
    excluded: boolean;   -- reset in this recovery
    resetreq: boolean;   -- rung 2 or joining lane
    join: boolean;
    out: boolean;        -- left out by a rollback, back at the next checkpoint
    episode: boolean;
    window: boolean;
    rung: rung_t;
    fresh: boolean;      -- upset since the last episode opened
  end;

  log_r: record
    row: row_t;
    old: data_t;
    bad: boolean;
  end;

  hold_r: record
    id: pc_t;
    gen: boolean;
    st: held_t;
  end;

  net_r: record
    id: pc_t;
    gen: boolean;
    held: boolean;
  end;

var
  lane: array[lane_t] of lane_r;
  phase: phase_t;
  voter_hold: boolean;
  ckpt_req: boolean;
  rb_req: boolean;
  rb_window: boolean;
  full_req: boolean;
  ckpt_pc: pc_t;
  voted: pc_t;

  mem: array[row_t] of data_t;
  image: array[row_t] of data_t;
  undo: array[logidx_t] of log_r;
  logn: 0..NLOG;
  unrecoverable: boolean;
  out_committed: boolean;

  hold: array[holdidx_t] of hold_r;
  holdn: 0..NHOLD;
  net: array[netidx_t] of net_r;
  netn: 0..NNET;

  gen: boolean;        -- boot generation, for the device check only
  dev_gen: boolean;
  dev_last: pc_t;
  owed: 0..NHOLD+NNET;
  upsets: budget_t;

-- HELPERS

function active(i: lane_t): boolean;
begin
  return lane[i].mode != OFF;
end;

function nactive(): count_t;
var n: count_t;
begin
  n := 0;
  for i: lane_t do
    if active(i) then n := n + 1; endif;
  endfor;
  return n;
end;

function voters(): count_t;
var n: count_t;
begin
  n := 0;
  for i: lane_t do
    if active(i) & !lane[i].excluded then n := n + 1; endif;
  endfor;
  return n;
end;

function nout(): count_t;
var n: count_t;
begin
  n := 0;
  for i: lane_t do
    if lane[i].out then n := n + 1; endif;
  endfor;
  return n;
end;

function all_done(): boolean;
begin
  return forall i: lane_t do !active(i) | lane[i].done endforall;
end;

function is_write(p: pc_t): boolean;
begin
  return p % 2 = 0;
end;

function row_of(p: pc_t): row_t;
begin
  return (p / 2) % 2;
end;

procedure send(i: lane_t; c: cmd_t);
begin
  assert lane[i].cmd = C_NONE "command overrun on state port";
  lane[i].cmd := c;
  lane[i].done := false;
end;

procedure send_all(c: cmd_t; skip_excluded: boolean);
begin
  for i: lane_t do
    if active(i) then
      if skip_excluded & lane[i].excluded then
        lane[i].done := true;
      else
        send(i, c);
      endif;
    endif;
  endfor;
end;

procedure clear_lane_port(i: lane_t);
begin
  lane[i].cmd := C_NONE;
  undefine lane[i].arg;
  undefine lane[i].word;
  lane[i].wordbad := false;
end;

-- Lane reset is a wire, not a state-port message, so it acts at once.
procedure reset_lane(i: lane_t);
begin
  clear_lane_port(i);
  lane[i].mode := HALTED;
  lane[i].fault := NOFAULT;
  undefine lane[i].pc;
  lane[i].excluded := true;
  lane[i].resetreq := false;
  if phase = WRITING | phase = RB_WRITING then
    lane[i].arg := voted;
    send(i, C_WRITE);
  else
    lane[i].done := true;
  endif;
end;

procedure halt_all_stopped();
begin
  full_req := true;
  phase := STOPPED;
  voter_hold := true;
  for i: lane_t do
    if active(i) then
      clear_lane_port(i);
      lane[i].mode := HALTED;
      lane[i].done := true;
    endif;
  endfor;
end;

function held_full(): boolean;
begin
  if holdn < NHOLD then return false; endif;
  return forall k: holdidx_t do hold[k].st = H_HELD endforall;
end;

function committed_held(): 0..NHOLD;
var n: 0..NHOLD;
begin
  n := 0;
  for k: holdidx_t do
    if k < holdn then
      if hold[k].st = H_COMMITTED then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function voted_in_flight(): boolean;
begin
  return exists k: netidx_t do k < netn & !net[k].held endexists;
end;

function owed_from_old_boot(): boolean;
begin
  return exists k: holdidx_t do k < holdn & hold[k].gen != gen endexists
    | exists k: netidx_t do k < netn & net[k].gen != gen endexists;
end;

-- LOG AND MEMORY

procedure logged_write(r: row_t; v: data_t);
begin
  if logn < NLOG then
    undo[logn].row := r;
    undo[logn].old := mem[r];
    undo[logn].bad := false;
    logn := logn + 1;
    if logn > HIGH_WATER then ckpt_req := true; endif;
  else
    unrecoverable := true;
  endif;
  mem[r] := v;
end;

-- WATCHDOG

procedure retire(i: lane_t);
begin
  clear_lane_port(i);
  lane[i].mode := OFF;
  undefine lane[i].pc;
  lane[i].fault := NOFAULT;
  lane[i].episode := false;
  lane[i].excluded := false;
  lane[i].resetreq := false;
  lane[i].done := false;
end;

procedure strike(i: lane_t);
begin
  if active(i) & !lane[i].episode & phase != STOPPED then
    if nactive() = 2 then
      -- one lane left after this, so nothing to run on
      halt_all_stopped();
    else
      assert lane[i].fresh "new episode with no upset since the last one";
      lane[i].episode := true;
      lane[i].fresh := false;
      if lane[i].window then
        if lane[i].rung < 3 then lane[i].rung := lane[i].rung + 1; endif;
      else
        lane[i].rung := 1;
      endif;

      switch lane[i].rung
      case 1:
        ckpt_req := true;
      case 2:
        ckpt_req := true;
        if phase = IDLE | phase = HALTING then
          lane[i].resetreq := true;
        elsif phase != DRAINING then
          reset_lane(i);
        endif;
      else
        retire(i);
        full_req := true;
      endswitch;
    endif;
  endif;
end;

-- A lane that misses a step of a rollback after its reset is left out, and the
-- two others run on in DMR mode. Its strike climbs the ladder as in TMR mode
-- but asks for nothing, because the lane joins at the next checkpoint unless
-- rung 3 retires it.
procedure leave_out(i: lane_t);
begin
  if !lane[i].episode then
    assert lane[i].fresh "new episode with no upset since the last one";
    lane[i].episode := true;
    lane[i].fresh := false;
    if lane[i].window then
      if lane[i].rung < 3 then lane[i].rung := lane[i].rung + 1; endif;
    else
      lane[i].rung := 1;
    endif;
  endif;
  if lane[i].rung = 3 then
    retire(i);
    full_req := true;
  else
    clear_lane_port(i);
    lane[i].mode := OFF;
    undefine lane[i].pc;
    lane[i].fault := NOFAULT;
    lane[i].excluded := false;
    lane[i].resetreq := false;
    lane[i].done := false;
    lane[i].out := true;
  endif;
  if nactive() < 2 then
    halt_all_stopped();
  endif;
end;

-- SEQUENCER

procedure restart();
begin
  for i: lane_t do
    if active(i) then
      assert lane[i].mode = HALTED "restart of a lane that is not halted";
      assert !isundefined(lane[i].pc) "restart of a lane with no state";
      assert lane[i].pc = ckpt_pc "lanes restart with different state";
      assert lane[i].cmd = C_NONE "state port busy at restart";
    endif;
  endfor;
  for i: lane_t do
    if active(i) then
      lane[i].mode := RUN;
      lane[i].done := false;
      lane[i].excluded := false;
      if lane[i].episode then
        lane[i].episode := false;
        lane[i].window := true;
      endif;
    elsif lane[i].out & lane[i].episode then
      lane[i].episode := false;
      lane[i].window := true;
    endif;
  endfor;
  phase := IDLE;
  voter_hold := false;
  undefine voted;
end;

-- A restart into TMR mode waits until every committed held write has been
-- sent and its B received, because voted writes use another egress ID and
-- would overtake them.
procedure restart_or_drain();
begin
  if nactive() = 3 & holdn > 0 then
    phase := DRAINING;
  else
    restart();
  endif;
end;

procedure commit();
begin
  image := mem;
  logn := 0;
  undefine undo;
  unrecoverable := false;
  out_committed := false;
  for k: holdidx_t do
    if k < holdn then
      if hold[k].st = H_HELD then
        hold[k].st := H_COMMITTED;
        owed := owed + 1;
      endif;
    endif;
  endfor;
  ckpt_pc := voted;
  ckpt_req := false;
end;

procedure discard_uncommitted();
var n: 0..NHOLD;
begin
  n := 0;
  for k: holdidx_t do
    if k < holdn then
      if hold[k].st != H_HELD then n := n + 1; endif;
    endif;
  endfor;
  for k: holdidx_t do
    if k >= n then undefine hold[k]; endif;
  endfor;
  holdn := n;
end;

procedure start_rollback(halted: boolean);
begin
  if unrecoverable | out_committed | rb_window then
    halt_all_stopped();
  else
    rb_window := true;
    rb_req := false;
    if halted then
      for i: lane_t do
        if active(i) then reset_lane(i); endif;
      endfor;
      phase := REPLAYING;
    else
      phase := RB_HALTING;
      send_all(C_HALT, false);
    endif;
  endif;
end;

-- STARTSTATE

procedure power_up_lanes();
begin
  for i: lane_t do
    clear_lane_port(i);
    lane[i].mode := HALTED;
    lane[i].pc := BOOT_PC;
    lane[i].fault := NOFAULT;
    lane[i].done := false;
    lane[i].excluded := false;
    lane[i].resetreq := false;
    lane[i].join := false;
    lane[i].out := false;
    lane[i].episode := false;
    lane[i].window := false;
    lane[i].rung := 0;
    lane[i].fresh := false;
  endfor;
  upsets := 0;
  voter_hold := false;
  ckpt_req := true;
  rb_req := false;
  rb_window := false;
  full_req := false;
  ckpt_pc := BOOT_PC;
  undefine voted;
  image := mem;
  logn := 0;
  undefine undo;
  unrecoverable := false;
  out_committed := false;
  phase := HALTING;
  send_all(C_HALT, false);
end;

startstate "power up"
  for r: row_t do mem[r] := NPC; endfor;
  holdn := 0;
  undefine hold;
  netn := 0;
  undefine net;
  owed := 0;
  gen := false;
  dev_gen := false;
  dev_last := NPC - 1;
  power_up_lanes();
endstartstate;

-- LOCKSTEP STEP AND VOTE

rule "lanes step"
  phase = IDLE & !voter_hold
  & forall i: lane_t do !active(i) | (lane[i].mode = RUN & lane[i].fault != HUNG) endforall
==>
var p: pc_t; bad: count_t; odd: lane_t; n: count_t; can_go: boolean;
begin
  n := nactive();
  bad := 0;
  for i: lane_t do
    if active(i) then
      p := lane[i].pc;
      if lane[i].fault = DIVERGED then bad := bad + 1; odd := i; endif;
    endif;
  endfor;

  -- no majority, or DMR mismatch
  if (n = 3 & bad >= 2) | (n = 2 & bad >= 1) then
    voter_hold := true;
    rb_req := true;
  else
    -- destination must take the beat
    can_go := true;
    if !is_write(p) then
      if n = 3 then
        can_go := netn < NNET;
      else
        can_go := holdn < NHOLD;
      endif;
    endif;

    if can_go then
      if bad = 1 then strike(odd); endif;

      if is_write(p) then
        logged_write(row_of(p), p);
      elsif n = 3 then
        net[netn].id := p;
        net[netn].gen := gen;
        net[netn].held := false;
        netn := netn + 1;
        owed := owed + 1;
        out_committed := true;
      else
        hold[holdn].id := p;
        hold[holdn].gen := gen;
        hold[holdn].st := H_HELD;
        holdn := holdn + 1;
      endif;

      for i: lane_t do
        if active(i) then lane[i].pc := (p + 1) % NPC; endif;
      endfor;
    endif;
  endif;
endrule;

-- The new write waits for the slot, so the lanes get no OKAY meanwhile.
rule "held write leaves early"
  phase = IDLE & !voter_hold & nactive() = 2 & held_full()
  & netn < NNET & !voted_in_flight()
  & forall i: lane_t do !active(i) | (lane[i].mode = RUN & !is_write(lane[i].pc)) endforall
==>
begin
  hold[0].st := H_SENT;
  net[netn].id := hold[0].id;
  net[netn].gen := hold[0].gen;
  net[netn].held := true;
  netn := netn + 1;
  owed := owed + 1;
  out_committed := true;
endrule;

-- UPSETS

ruleset i: lane_t; f: fault_t do
  rule "lane upset"
    active(i) & lane[i].fault = NOFAULT & f != NOFAULT & phase != STOPPED
    & upsets < MAX_UPSETS
  ==>
  begin
    lane[i].fault := f;
    lane[i].fresh := true;
    upsets := upsets + 1;
  endrule;
endruleset;

ruleset k: logidx_t do
  rule "log entry upset"
    phase = REPLAYING & k < logn & !undo[k].bad
  ==>
  begin
    undo[k].bad := true;
  endrule;
endruleset;

-- WATCHDOG EVENTS

ruleset i: lane_t do
  rule "heartbeat timeout"
    phase = IDLE & active(i) & lane[i].mode = RUN & lane[i].fault = HUNG
    & !lane[i].episode
  ==>
  begin
    strike(i);
  endrule;

  rule "recovery window expires"
    lane[i].window & !lane[i].episode & phase = IDLE
  ==>
  begin
    lane[i].window := false;
    lane[i].rung := 0;
  endrule;
endruleset;

rule "rollback window expires"
  rb_window & phase = IDLE & !rb_req
==>
begin
  rb_window := false;
endrule;

-- SOFTWARE

-- A write of SEQ_CMD.ROLLBACK while the lanes run. It is taken only before the
-- first lane upset, which keeps the state count down and leaves the upsets for
-- a lane that the rollback leaves out and for the two lanes after it.
rule "software rollback"
  phase = IDLE & !voter_hold & !rb_req & !full_req & !rb_window & upsets = 0
==>
begin
  rb_req := true;
endrule;

ruleset i: lane_t do
  rule "software retires lane"
    phase = IDLE & nactive() = 3 & !full_req & lane[i].mode = RUN
  ==>
  begin
    retire(i);
  endrule;

  rule "software enables lane"
    lane[i].mode = OFF & !lane[i].join & !lane[i].out & phase = IDLE
  ==>
  begin
    lane[i].join := true;
  endrule;
endruleset;

-- LANE STATE PORT

-- The response reaches the sequencer in the same step as the command is
-- taken, to keep the state count down.
procedure take_response(i: lane_t; r: rsp_t);
begin
  if lane[i].done then error "second response for one step"; endif;
  switch phase
  case HALTING, RB_HALTING:
    if r != R_HALTED then error "unexpected response while halting"; endif;
  case FLUSHING:
    if r != R_FLUSHED then error "unexpected response while flushing"; endif;
  case READING:
    if r != R_STATE then error "unexpected response while reading state"; endif;
  case WRITING, RB_WRITING:
    if r != R_WRITTEN then error "unexpected response while writing state"; endif;
  else
    error "response with no step in progress";
  endswitch;
  lane[i].done := true;
end;

function can_answer(i: lane_t): boolean;
begin
  return active(i) & lane[i].cmd != C_NONE & lane[i].fault != HUNG
    & !(lane[i].cmd = C_HALT & voted_in_flight());
end;

procedure answer(i: lane_t);
var r: rsp_t;
begin
  switch lane[i].cmd
  case C_HALT:
    lane[i].mode := HALTED;
    r := R_HALTED;
  case C_FLUSH:
    if lane[i].mode != HALTED then error "flush to a running lane"; endif;
    r := R_FLUSHED;
  case C_READ:
    if lane[i].mode != HALTED then error "state read from a running lane"; endif;
    if isundefined(lane[i].pc) then error "state read from a reset lane"; endif;
    lane[i].word := lane[i].pc;
    lane[i].wordbad := lane[i].fault = DIVERGED;
    r := R_STATE;
  case C_WRITE:
    if lane[i].mode != HALTED then error "state write to a running lane"; endif;
    lane[i].pc := lane[i].arg;
    undefine lane[i].arg;
    lane[i].fault := NOFAULT;
    r := R_WRITTEN;
  else
    error "unknown command";
  endswitch;
  lane[i].cmd := C_NONE;
  take_response(i, r);
end;

-- Lanes act on a common cycle, so every lane able to answer does so in one
-- step. An upset lands before or after its own lane's answer either way.
rule "lanes take commands"
  exists i: lane_t do can_answer(i) endexists
==>
begin
  for i: lane_t do
    if can_answer(i) then answer(i); endif;
  endfor;
endrule;

ruleset i: lane_t do
  rule "sequencer step timeout"
    active(i) & !lane[i].done & lane[i].fault = HUNG
    & (phase = HALTING | phase = FLUSHING | phase = READING | phase = WRITING
       | phase = RB_HALTING | phase = RB_WRITING)
  ==>
  begin
    if phase = RB_WRITING then
      leave_out(i);
    else
      strike(i);
      if active(i) & phase != STOPPED then
        if phase = RB_HALTING then
          clear_lane_port(i);
          lane[i].mode := HALTED;
          lane[i].done := true;
        else
          reset_lane(i);
        endif;
      endif;
    endif;
  endrule;
endruleset;

-- SEQUENCER STEPS

rule "sequencer starts"
  phase = IDLE & (ckpt_req | rb_req)
==>
begin
  if rb_req then
    start_rollback(false);
  else
    phase := HALTING;
    send_all(C_HALT, false);
  endif;
endrule;

rule "halt complete"
  phase = HALTING & all_done()
==>
begin
  for i: lane_t do
    if lane[i].join then
      lane[i].join := false;
      lane[i].mode := HALTED;
      lane[i].done := false;
      lane[i].episode := false;
      lane[i].window := false;
      lane[i].rung := 0;
      lane[i].fresh := false;
      reset_lane(i);
    elsif lane[i].out then
      lane[i].out := false;
      lane[i].mode := HALTED;
      lane[i].done := false;
      reset_lane(i);
    elsif active(i) & lane[i].resetreq then
      reset_lane(i);
    endif;
  endfor;
  if voters() < 2 then
    halt_all_stopped();
  else
    phase := FLUSHING;
    send_all(C_FLUSH, true);
  endif;
endrule;

rule "flush complete"
  phase = FLUSHING & all_done()
==>
begin
  phase := READING;
  send_all(C_READ, true);
endrule;

rule "state vote"
  phase = READING & all_done()
==>
var n: count_t; good: count_t;
begin
  n := voters();
  good := 0;
  for i: lane_t do
    if active(i) & !lane[i].excluded & !lane[i].wordbad then
      if good > 0 then
        assert lane[i].word = voted "lockstep lanes hold different state";
      endif;
      voted := lane[i].word;
      good := good + 1;
    endif;
  endfor;

  if n < 2 then
    halt_all_stopped();
  elsif (n = 3 & good >= 2) | (n = 2 & good = 2) then
    for i: lane_t do
      if active(i) & !lane[i].excluded & lane[i].wordbad then strike(i); endif;
    endfor;
    if phase != STOPPED then
      for i: lane_t do
        if active(i) then
          undefine lane[i].word;
          lane[i].wordbad := false;
        endif;
      endfor;
      phase := WRITING;
      for i: lane_t do
        if active(i) then
          lane[i].arg := voted;
          send(i, C_WRITE);
        endif;
      endfor;
    endif;
  else
    undefine voted;
    for i: lane_t do
      if active(i) then
        undefine lane[i].word;
        lane[i].wordbad := false;
      endif;
    endfor;
    start_rollback(true);
  endif;
endrule;

rule "commit"
  phase = WRITING & all_done()
==>
begin
  commit();
  restart_or_drain();
endrule;

rule "drain complete"
  phase = DRAINING & holdn = 0
==>
begin
  restart();
endrule;

-- ROLLBACK

rule "rollback halt complete"
  phase = RB_HALTING & all_done()
==>
begin
  for i: lane_t do
    if active(i) then reset_lane(i); endif;
  endfor;
  phase := REPLAYING;
endrule;

rule "replay entry"
  phase = REPLAYING & logn > 0
==>
begin
  if undo[logn - 1].bad then
    halt_all_stopped();
  else
    mem[undo[logn - 1].row] := undo[logn - 1].old;
    undefine undo[logn - 1];
    logn := logn - 1;
  endif;
endrule;

rule "replay complete"
  phase = REPLAYING & logn = 0
==>
begin
  assert mem = image "memory differs from its image at the last commit";
  discard_uncommitted();
  voted := ckpt_pc;
  phase := RB_WRITING;
  for i: lane_t do
    if active(i) then
      lane[i].arg := ckpt_pc;
      send(i, C_WRITE);
    endif;
  endfor;
endrule;

rule "rollback restart"
  phase = RB_WRITING & all_done()
==>
begin
  rb_req := false;
  unrecoverable := false;
  out_committed := false;
  restart_or_drain();
endrule;

-- SUPERVISOR RESET

-- The hold buffer keeps its committed writes, which still drain, because
-- they have left the lanes' epoch and the interconnect is not reset.
rule "supervisor reset"
  full_req & !owed_from_old_boot()
==>
begin
  discard_uncommitted();
  gen := !gen;
  if owed = 0 then
    dev_gen := gen;
    dev_last := NPC - 1;
  endif;
  power_up_lanes();
endrule;

-- EGRESS AND DEVICE

-- A held write waits for the B of every voted write sent before it.
rule "held write drains"
  exists k: holdidx_t do k < holdn & hold[k].st = H_COMMITTED endexists
  & netn < NNET & !voted_in_flight()
==>
var k: holdidx_t;
begin
  k := 0;
  while hold[k].st = H_SENT do k := k + 1; endwhile;
  assert hold[k].st = H_COMMITTED "held writes drain out of order";
  hold[k].st := H_SENT;
  net[netn].id := hold[k].id;
  net[netn].gen := hold[k].gen;
  net[netn].held := true;
  netn := netn + 1;
endrule;

-- Held and voted writes use different egress IDs, so only same-ID order holds.
ruleset k: netidx_t do
  rule "device takes write"
    k < netn
    & forall j: netidx_t do j >= k | net[j].held != net[k].held endforall
  ==>
  begin
    if net[k].gen = dev_gen then
      assert net[k].id = (dev_last + 2) % NPC "device write out of order, repeated or lost";
    else
      assert net[k].id = (BOOT_PC + 1) % NPC "device write out of order after reset";
      assert forall j: holdidx_t do j >= holdn | hold[j].gen != dev_gen | hold[j].st = H_HELD endforall
        & forall j: netidx_t do j >= netn | j = k | net[j].gen != dev_gen endforall
        "new write overtook a write owed from before reset";
      dev_gen := net[k].gen;
    endif;
    dev_last := net[k].id;
    owed := owed - 1;

    if net[k].held then
      assert holdn > 0 & hold[0].st = H_SENT & hold[0].id = net[k].id "B for a write not held";
      for j: holdidx_t do
        if j + 1 < holdn then hold[j] := hold[j + 1]; endif;
      endfor;
      undefine hold[holdn - 1];
      holdn := holdn - 1;
    endif;

    for j: netidx_t do
      if j >= k & j + 1 < netn then net[j] := net[j + 1]; endif;
    endfor;
    undefine net[netn - 1];
    netn := netn - 1;
  endrule;
endruleset;

-- INVARIANTS

invariant "no device write lost"
  owed = netn + committed_held();

invariant "running lanes in lockstep"
  forall i: lane_t do forall j: lane_t do
    !(active(i) & active(j) & lane[i].mode = RUN & lane[j].mode = RUN)
    | lane[i].pc = lane[j].pc
  endforall endforall;

liveness "lanes run again"
  phase = IDLE & !voter_hold;
