-- SIZES

const
  NBANK: 2;
  NROW: 3;         -- rows 0 and 1 in bank 0, row 2 in bank 1
  NWRITE: 2;
  NREAD: 1;
  NPATROL: 2;
  NCE: 1;
  NUE: 1;          -- uncorrectable upsets
  NDATA: 1;        -- flop upsets of write data on its way to the merge
  ST_R: 0;         -- bank read issue
  ST_M: 1;         -- macro data
  ST_D1: 2;        -- syndrome
  ST_D2: 3;        -- correct and merge
  ST_W: 4;         -- bank write issue
  NSTAGE: 5;

type
  bank_t: 0..NBANK-1;
  row_t: 0..NROW-1;
  stage_t: 0..NSTAGE-1;
  wid_t: 0..NWRITE-1;
  mask_t: array[wid_t] of boolean;   -- lane writes present in a row
  kind_t: enum { LANE_WRITE, LANE_READ, PATROL, REPLAY };
  phase_t: enum { TRAFFIC, REPLAYING, DONE };

  entry_r: record
    kind: kind_t;
    row: row_t;
    wid: wid_t;
    older: mask_t;   -- lane writes to the row that arrived first
    base: mask_t;    -- row as read or forwarded
    ce: boolean;
    ue: boolean;
    junk: boolean;   -- row holds corrupt data, ghost
    dirty: boolean;  -- a write to the row landed after the read
    upset: boolean;  -- dropped: its data was upset, or its row came from a dropped write
  end;

  slot_r: record
    full: boolean;
    e: entry_r;
  end;

  cell_r: record
    data: mask_t;
    ce: boolean;
    ue: boolean;
    junk: boolean;
  end;

  log_r: record
    row: row_t;
    old: mask_t;
  end;

var
  pipe: array[bank_t] of array[stage_t] of slot_r;
  request: array[bank_t] of slot_r;   -- waiting for arbitration
  overdue: array[bank_t] of boolean;
  mem: array[row_t] of cell_r;
  image: array[row_t] of mask_t;

  writes: 0..NWRITE;
  reads: 0..NREAD;
  patrols: 0..NPATROL;
  ces: 0..NCE;
  ues: 0..NUE;
  datas: 0..NDATA;
  phase: phase_t;

  undo: array[wid_t] of log_r;
  logn: 0..NWRITE;
  replayed: 0..NWRITE;

  applied: array[row_t] of mask_t;   -- lane writes landed, in order
  arrived: array[row_t] of mask_t;
  failed: mask_t;
  parked: boolean;

-- HELPERS

function bank_of(r: row_t): bank_t;
begin
  return (r = 2) ? 1 : 0;
end;

function writes_macro(e: entry_r): boolean;
begin
  switch e.kind
  case LANE_WRITE:
    return !e.ue & !e.upset;
  case LANE_READ, PATROL:
    return e.ce & !e.ue & !e.dirty & !e.upset;
  else
    return true;
  endswitch;
end;

function logged(e: entry_r): boolean;
begin
  return e.kind = LANE_WRITE;
end;

function pipe_empty(): boolean;
begin
  return forall b: bank_t do
    !request[b].full & forall s: stage_t do !pipe[b][s].full endforall
  endforall;
end;

function no_lane_request(): boolean;
begin
  return forall b: bank_t do
    (!request[b].full | request[b].e.kind = PATROL)
    & forall s: stage_t do !pipe[b][s].full | pipe[b][s].e.kind = PATROL endforall
  endforall;
end;

procedure empty_slot(var slot: slot_r);
begin
  slot.full := false;
  undefine slot.e;
end;

-- WRITE STAGE

procedure write_stage(b: bank_t; var port_busy: boolean; var handoffs: 0..NBANK);
var e: entry_r; r: row_t; data: mask_t; junk: boolean;
begin
  port_busy := false;
  if pipe[b][ST_W].full then
    e := pipe[b][ST_W].e;
    r := e.row;

    if e.kind = LANE_WRITE & (e.ue | e.upset) then
      -- keep the old raw bits and answer SLVERR
      failed[e.wid] := true;
    endif;


    if writes_macro(e) then
      port_busy := true;
      switch e.kind
      case LANE_WRITE:
        assert forall w: wid_t do !e.older[w] | applied[r][w] | failed[w] endforall
          "lane writes to one row out of order";
        assert e.base = applied[r] "stale row under a lane write";
        data := e.base;
        data[e.wid] := true;
        applied[r] := data;
      case REPLAY:
        data := e.base;
        applied[r] := data;
        e.junk := false;
        e.ue := false;
      else
        assert e.base = applied[r] "stale row written back over newer data";
        data := e.base;
      endswitch;

      if logged(e) then
        handoffs := handoffs + 1;
        assert handoffs <= 1 "two undo-log hand-offs in one cycle";
        undo[logn].row := r;
        undo[logn].old := e.base;
        logn := logn + 1;
      endif;

      -- new check bits make a corrupt row look clean
      junk := e.junk | e.ue;
      mem[r].data := data;
      mem[r].ce := false;
      mem[r].ue := false;
      mem[r].junk := junk;

      -- mark younger accesses that already read the row
      for s: stage_t do
        if s > ST_R & s < ST_W & pipe[b][s].full then
          if pipe[b][s].e.row = r then pipe[b][s].e.dirty := true; endif;
        endif;
      endfor;

      -- forward to younger accesses
      for s: stage_t do
        if s < ST_W & pipe[b][s].full then
          if pipe[b][s].e.row = r & pipe[b][s].e.kind != REPLAY then
            pipe[b][s].e.base := data;
            pipe[b][s].e.ce := false;
            pipe[b][s].e.ue := false;
            pipe[b][s].e.junk := junk;
          endif;
        endif;
      endfor;
    endif;

    -- The RTL forwards the stage-4 row before the write is dropped, so the dropped bytes reach
    -- the younger row operations of the row, and the taint drops them in turn. Lane reads do
    -- not use the row pipeline there.
    if e.upset & e.kind = LANE_WRITE then
      data := e.base;
      data[e.wid] := true;
      for s: stage_t do
        if s < ST_W & pipe[b][s].full then
          if pipe[b][s].e.row = r & pipe[b][s].e.kind != REPLAY & pipe[b][s].e.kind != LANE_READ then
            pipe[b][s].e.base := data;
            pipe[b][s].e.upset := true;
          endif;
        endif;
      endfor;
    endif;

    empty_slot(pipe[b][ST_W]);
  endif;
end;

-- DECODE STAGE 2

procedure respond(b: bank_t);
var e: entry_r;
begin
  if pipe[b][ST_D2].full then
    e := pipe[b][ST_D2].e;
    if e.kind = LANE_READ & !e.ue then
      assert !e.junk "corrupt row returned with OKAY";
      assert forall w: wid_t do e.base[w] = (e.older[w] & !failed[w]) endforall
        "read returned the wrong row";
    endif;
  endif;
end;

-- READ ISSUE AND ARBITRATION

procedure advance(b: bank_t; port_busy: boolean; var logged_starts: 0..NBANK);
var issue: boolean; e: entry_r;
begin
  for s: stage_t do
    if s = ST_W then
      pipe[b][ST_W] := pipe[b][ST_D2];
    elsif s = ST_D2 then
      pipe[b][ST_D2] := pipe[b][ST_D1];
    elsif s = ST_D1 then
      pipe[b][ST_D1] := pipe[b][ST_M];
    endif;
  endfor;

  issue := false;
  if pipe[b][ST_R].full then
    e := pipe[b][ST_R].e;
    -- one logged RMW per cycle, counted when its read issues
    issue := !port_busy & (!logged(e) | logged_starts = 0);
    if issue then
      if logged(e) then logged_starts := logged_starts + 1; endif;
      if e.kind != REPLAY then
        e.base := mem[e.row].data;
        e.ce := mem[e.row].ce;
        e.ue := mem[e.row].ue;
        e.junk := mem[e.row].junk;
      endif;
      e.dirty := false;
      pipe[b][ST_M].full := true;
      pipe[b][ST_M].e := e;
      empty_slot(pipe[b][ST_R]);
    endif;
  endif;
  if !issue then
    empty_slot(pipe[b][ST_M]);
  endif;

  if !pipe[b][ST_R].full & request[b].full then
    e := request[b].e;
    if e.kind = LANE_WRITE | e.kind = LANE_READ then
      e.older := arrived[e.row];
      if e.kind = LANE_WRITE then
        arrived[e.row][e.wid] := true;
      endif;
    endif;
    pipe[b][ST_R].full := true;
    pipe[b][ST_R].e := e;
    empty_slot(request[b]);
  endif;
end;

-- STARTSTATE

startstate "idle"
  parked := false;
  for b: bank_t do
    for s: stage_t do empty_slot(pipe[b][s]); endfor;
    empty_slot(request[b]);
    overdue[b] := false;
  endfor;
  for r: row_t do
    for w: wid_t do
      mem[r].data[w] := false;
      arrived[r][w] := false;
    endfor;
    mem[r].ce := false;
    mem[r].ue := false;
    mem[r].junk := false;
    image[r] := mem[r].data;
    applied[r] := mem[r].data;
  endfor;
  for w: wid_t do failed[w] := false; endfor;
  writes := 0;
  reads := 0;
  patrols := 0;
  ces := 0;
  ues := 0;
  datas := 0;
  phase := TRAFFIC;
  undefine undo;
  logn := 0;
  replayed := 0;
endstartstate;

-- CLOCK

rule "clock"
  true
==>
var busy: array[bank_t] of boolean; handoffs: 0..NBANK; starts: 0..NBANK;
begin
  handoffs := 0;
  starts := 0;
  for b: bank_t do write_stage(b, busy[b], handoffs); endfor;
  for b: bank_t do respond(b); endfor;
  for b: bank_t do advance(b, busy[b], starts); endfor;
  if phase = REPLAYING & replayed = logn & pipe_empty() then
    assert mem[0].data = image[0] & mem[1].data = image[1] & mem[2].data = image[2]
      "memory after replay differs from its image at commit";
    phase := DONE;
  endif;
endrule;

-- REQUESTERS

-- Both request registers can fill between two clocks, as they do after a
-- bank conflict.
ruleset r: row_t do
  rule "lane write"
    phase = TRAFFIC & writes < NWRITE & !request[bank_of(r)].full
  ==>
  begin
    request[bank_of(r)].full := true;
    request[bank_of(r)].e.kind := LANE_WRITE;
    request[bank_of(r)].e.row := r;
    request[bank_of(r)].e.upset := false;
    request[bank_of(r)].e.wid := writes;
    writes := writes + 1;
  endrule;

  rule "lane read"
    phase = TRAFFIC & reads < NREAD & !request[bank_of(r)].full
  ==>
  begin
    request[bank_of(r)].full := true;
    request[bank_of(r)].e.kind := LANE_READ;
    request[bank_of(r)].e.row := r;
    request[bank_of(r)].e.upset := false;
    reads := reads + 1;
  endrule;

  -- Patrol waits for a free request register unless its row is overdue,
  -- then it goes ahead of the waiting lane request.
  rule "patrol read"
    patrols < NPATROL & !request[bank_of(r)].full
    | (patrols < NPATROL & overdue[bank_of(r)] & !pipe[bank_of(r)][ST_R].full)
  ==>
  var b: bank_t;
  begin
    b := bank_of(r);
    if request[b].full then
      pipe[b][ST_R].full := true;
      pipe[b][ST_R].e.kind := PATROL;
      pipe[b][ST_R].e.row := r;
      pipe[b][ST_R].e.upset := false;
    else
      request[b].full := true;
      request[b].e.kind := PATROL;
      request[b].e.row := r;
      request[b].e.upset := false;
    endif;
    overdue[b] := false;
    patrols := patrols + 1;
  endrule;

  rule "correctable upset"
    ces < NCE & !mem[r].ce & !mem[r].ue
  ==>
  begin
    mem[r].ce := true;
    ces := ces + 1;
  endrule;

  rule "uncorrectable upset"
    ues < NUE & !mem[r].ue
  ==>
  begin
    mem[r].ue := true;
    mem[r].ce := false;
    mem[r].junk := true;
    ues := ues + 1;
  endrule;
endruleset;

-- A flop upset of a lane write's data between its read and its write, found by the stage-3
-- check, drops the write. The upset is placed in the macro data stage only, to keep the state
-- space small. The clock moves that stage's entry on to the write stage through copies in the
-- two decode stages.
ruleset b: bank_t; s: stage_t do
  rule "data upset"
    datas < NDATA & s = ST_M & pipe[b][s].full
    & pipe[b][s].e.kind = LANE_WRITE & !pipe[b][s].e.upset
  ==>
  begin
    pipe[b][s].e.upset := true;
    datas := datas + 1;
  endrule;
endruleset;

ruleset b: bank_t do
  rule "patrol overdue"
    !overdue[b] & patrols < NPATROL
  ==>
  begin
    overdue[b] := true;
  endrule;
endruleset;

-- Lanes are halted and reset before the log is replayed.
rule "start replay"
  phase = TRAFFIC & no_lane_request()
==>
begin
  phase := REPLAYING;
  replayed := 0;
endrule;

rule "replay write"
  phase = REPLAYING & replayed < logn
  & !request[bank_of(undo[logn - 1 - replayed].row)].full
==>
var k: wid_t; b: bank_t;
begin
  k := logn - 1 - replayed;
  b := bank_of(undo[k].row);
  request[b].full := true;
  request[b].e.kind := REPLAY;
  request[b].e.row := undo[k].row;
  request[b].e.base := undo[k].old;
  request[b].e.upset := false;
  replayed := replayed + 1;
endrule;

-- END OF RUN

-- The finished state loops here, so that only a pipeline that stops moving
-- with work left in it is reported as a deadlock.
rule "finished"
  phase = DONE & pipe_empty()
==>
begin
  parked := !parked;
endrule;
