-- Segment checker window update as a two-stage pipeline, against the
-- one-step replay rules

const
  SEQ_SPACE: 6;
  WINDOW: 3;

  -- what stage 1 sees of the write that stage 2 makes in the same cycle
  BYPASS_NONE: 0;
  BYPASS_SAME_NUMBER: 1;
  BYPASS_FULL: 2;
  BYPASS: BYPASS_FULL;

type
  seq_t: 0..SEQ_SPACE-1;
  distance_t: 0..SEQ_SPACE;
  gap_t: 0..WINDOW-1;

  -- a good original and a DROP update the window alike, and a segment
  -- whose header check fails never reaches the update
  kind_t: enum { ORIGINAL, REPLAY, CRC_FAIL, CONTROL, MARKER };
  rx_state_t: enum { RECEIVED, PENDING, MISSING };

  segment_t: record
    kind: kind_t;
    seq: seq_t;
  end;

  window_t: record
    next: seq_t;
    entry: array [seq_t] of rx_state_t;
    restart_armed: boolean;
  end;

  read_t: record
    next: seq_t;
    entry: rx_state_t;
    restart_armed: boolean;
  end;

  outcome_t: record
    delivered: boolean;
    nak_from: seq_t;
    nak_count: gap_t;
  end;

  stage1_t: record
    valid: boolean;
    segment: segment_t;
  end;

  stage2_t: record
    valid: boolean;
    segment: segment_t;
    read: read_t;
  end;

var
  reference: window_t;
  pipe: window_t;
  stage1: stage1_t;
  stage2: stage2_t;

function Distance(base: seq_t; s: seq_t): distance_t;
begin
  return (s + SEQ_SPACE - base) % SEQ_SPACE;
end;

function IsAhead(next: seq_t; s: seq_t): boolean;
begin
  return Distance(next, s) < WINDOW;
end;

function InWindow(next: seq_t; s: seq_t): boolean;
var behind: distance_t;
begin
  behind := Distance(s, next);
  return behind >= 1 & behind <= WINDOW;
end;

-- Entries outside the window are forgotten. The RTL leaves stale values
-- there, and a decision that used one would read an undefined value here
-- and stop the run.
procedure Trim(var w: window_t);
begin
  for p: seq_t do
    if !InWindow(w.next, p) then
      undefine w.entry[p];
    end;
  end;
end;

procedure ClearWindow(var w: window_t; next: seq_t);
begin
  w.next := next;
  for p: seq_t do
    if InWindow(next, p) then
      w.entry[p] := RECEIVED;
    end;
  end;
end;

-- numbers from the E that was read up to s - 1 become missing, E = last
procedure Gap(var w: window_t; var o: outcome_t; base: seq_t; s: seq_t; last: seq_t);
begin
  for i: 0..WINDOW-1 do
    if i < Distance(base, s) then
      w.entry[(base + i) % SEQ_SPACE] := MISSING;
    end;
  end;
  if s != base then
    o.nak_from := base;
    o.nak_count := Distance(base, s);
  end;
  w.next := last;
end;

-- One step of the rules. Every decision uses r, the values read for the
-- segment. The writes go to w.
procedure Update(var w: window_t; var o: outcome_t; m: segment_t; r: read_t);
var s: seq_t;
begin
  s := m.seq;
  o.delivered := false;
  o.nak_from := 0;
  o.nak_count := 0;

  switch m.kind
  case MARKER:
    w.restart_armed := true;

  case ORIGINAL:
    o.delivered := true;
    if r.restart_armed then
      ClearWindow(w, (s + 1) % SEQ_SPACE);
      w.restart_armed := false;
    elsif IsAhead(r.next, s) then
      Gap(w, o, r.next, s, (s + 1) % SEQ_SPACE);
      w.entry[s] := RECEIVED;
    else
      ClearWindow(w, (s + 1) % SEQ_SPACE);
    end;

  case REPLAY:
    if IsAhead(r.next, s) then
      o.delivered := true;
      Gap(w, o, r.next, s, (s + 1) % SEQ_SPACE);
      w.entry[s] := RECEIVED;
    elsif r.entry != RECEIVED then
      o.delivered := true;
      w.entry[s] := RECEIVED;
    end;

  case CRC_FAIL:
    if !IsAhead(r.next, s) then
      if r.entry = MISSING then
        w.entry[s] := PENDING;
      end;
    end;

  case CONTROL:
    if IsAhead(r.next, s) then
      Gap(w, o, r.next, s, s);
    else
      ClearWindow(w, s);
    end;
  end;
end;

procedure Read(var r: read_t; w: window_t; s: seq_t);
begin
  r.next := w.next;
  r.restart_armed := w.restart_armed;
  if isundefined(w.entry[s]) then
    undefine r.entry;
  else
    r.entry := w.entry[s];
  end;
end;

procedure Compare(pipe_outcome: outcome_t; reference_outcome: outcome_t);
begin
  assert pipe_outcome = reference_outcome "pipeline decision differs";
  assert pipe.next = reference.next "pipeline E differs";
  assert pipe.restart_armed = reference.restart_armed
    "pipeline restart flag differs";
  for p: seq_t do
    if InWindow(reference.next, p) then
      assert pipe.entry[p] = reference.entry[p] "pipeline window differs";
    end;
  end;
end;

-- One clock. Stage 2 writes the segment it holds, the reference takes
-- the same segment in one step, and stage 1 reads for the next one.
procedure Clock(arriving: boolean; m: segment_t);
var
  before: window_t;
  pipe_outcome: outcome_t;
  reference_outcome: outcome_t;
  reference_read: read_t;
  stage1_read: read_t;
begin
  if BYPASS != BYPASS_FULL then
    before := pipe;
  end;

  if stage2.valid then
    Update(pipe, pipe_outcome, stage2.segment, stage2.read);
    Trim(pipe);
    Read(reference_read, reference, stage2.segment.seq);
    Update(reference, reference_outcome, stage2.segment, reference_read);
    Trim(reference);
    Compare(pipe_outcome, reference_outcome);
  end;

  if stage1.valid then
    if BYPASS = BYPASS_FULL then
      Read(stage1_read, pipe, stage1.segment.seq);
    elsif BYPASS = BYPASS_SAME_NUMBER then
      if stage2.valid & stage2.segment.seq = stage1.segment.seq then
        Read(stage1_read, pipe, stage1.segment.seq);
      else
        Read(stage1_read, before, stage1.segment.seq);
        stage1_read.next := pipe.next;
        stage1_read.restart_armed := pipe.restart_armed;
      end;
    else
      Read(stage1_read, before, stage1.segment.seq);
    end;
    stage2.valid := true;
    stage2.segment := stage1.segment;
    stage2.read := stage1_read;
  else
    stage2.valid := false;
    undefine stage2.segment;
    undefine stage2.read;
  end;

  if arriving then
    stage1.valid := true;
    stage1.segment := m;
  else
    stage1.valid := false;
    undefine stage1.segment;
  end;
end;

-- The rules do not change when every number is shifted by the same
-- amount, so each state is stored with the reference E at 0.
function Shift(s: seq_t; d: seq_t): seq_t;
begin
  return (s + SEQ_SPACE - d) % SEQ_SPACE;
end;

procedure ShiftWindow(var w: window_t; d: seq_t);
var old: window_t;
begin
  old := w;
  w.next := Shift(old.next, d);
  for p: seq_t do
    if isundefined(old.entry[p]) then
      undefine w.entry[Shift(p, d)];
    else
      w.entry[Shift(p, d)] := old.entry[p];
    end;
  end;
end;

procedure Normalize();
var d: seq_t;
begin
  d := reference.next;
  if d = 0 then
    return;
  end;
  ShiftWindow(reference, d);
  ShiftWindow(pipe, d);
  if stage1.valid & stage1.segment.kind != MARKER then
    stage1.segment.seq := Shift(stage1.segment.seq, d);
  end;
  if stage2.valid then
    if stage2.segment.kind != MARKER then
      stage2.segment.seq := Shift(stage2.segment.seq, d);
    end;
    stage2.read.next := Shift(stage2.read.next, d);
  end;
end;

startstate "reset"
  reference.next := 0;
  reference.restart_armed := false;
  for p: seq_t do
    reference.entry[p] := RECEIVED;
  end;
  Trim(reference);
  pipe := reference;
  stage1.valid := false;
  undefine stage1.segment;
  stage2.valid := false;
  undefine stage2.segment;
  undefine stage2.read;
end;

ruleset k: kind_t; s: seq_t do
  rule "segment arrives"
    k != MARKER | s = 0
  ==>
  var m: segment_t;
  begin
    m.kind := k;
    m.seq := s;
    Clock(true, m);
    Normalize();
  end;
end;

rule "idle cycle"
  stage1.valid | stage2.valid
==>
var m: segment_t;
begin
  undefine m;
  Clock(false, m);
  Normalize();
end;
