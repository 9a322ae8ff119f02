-- NAK and replay protocol of one link, at reduced size

const
  SEQ_SPACE: 8;
  WINDOW: 4;
  FORWARD_DEPTH: 2;
  RETURN_DEPTH: 2;
  TX_QUEUE_DEPTH: 2;
  SEGMENTS: 5;
  START_SEQ: 5;
  RESTARTS: 1;
  RESTART_SEGMENTS: 3;
  RESTART_MARKERS: 2;
  FAULTS: 2;

  -- Amendments to the replay rules. Each one set to false brings back
  -- the counterexample that the replay protocol document lists for it.
  NAK_NEEDS_SENT: true;
  CRC_FAIL_KEEPS_NEXT: true;
  RETIRE_BEYOND_WINDOW: true;

  -- A NAK for an entry whose proactive copy is booked but not yet sent
  -- takes the copy's place. The copy is withdrawn, so the entry still
  -- goes out at most twice.
  NAK_TAKES_COPY: true;

  -- Set to true, the TX answers a NAK_REPORT like a NAK, which breaks the
  -- rule that a report never causes a retransmission.
  REPORT_RETRANSMITS: false;

type
  seq_t: 0..SEQ_SPACE-1;
  distance_t: 0..SEQ_SPACE;
  index_t: 0..SEGMENTS-1;
  count_t: 0..SEGMENTS;
  epoch_t: 0..RESTARTS;

  kind_t: enum { ORIGINAL, DROP, REPLAY, CONTROL, MARKER };

  -- epoch and index name the segment the TX built, and exist only for
  -- the scoreboard
  message_t: record
    kind: kind_t;
    seq: seq_t;
    epoch: epoch_t;
    index: index_t;
  end;

  forward_lane_t: record
    count: 0..FORWARD_DEPTH;
    slot: array [0..FORWARD_DEPTH-1] of message_t;
  end;

  -- NAK asks for a retransmission, NAK_REPORT only reports a loss
  return_kind_t: enum { NAK, NAK_REPORT };

  return_message_t: record
    kind: return_kind_t;
    seq: seq_t;
  end;

  -- The return queue holds the messages that wait at the RX as well as
  -- those on the lane, oldest first
  return_lane_t: record
    count: 0..RETURN_DEPTH;
    slot: array [0..RETURN_DEPTH-1] of return_message_t;
  end;

  -- by_nak, for the scoreboard only: the booked retransmission came from
  -- a NAK
  entry_t: record
    replayed: boolean;
    nak_due: boolean;
    by_nak: boolean;
    copy_due: boolean;
  end;

  rx_state_t: enum { RECEIVED, PENDING, MISSING };

var
  -- transmitter
  tx_epoch: epoch_t;
  tx_built: count_t;
  tx_sent: count_t;
  tx_live_from: count_t;
  tx_entry: array [seq_t] of entry_t;
  tx_status_due: boolean;
  tx_markers_left: 0..RESTART_MARKERS;

  -- lanes
  forward: forward_lane_t;
  backward: return_lane_t;

  -- receiver
  rx_next: seq_t;
  rx_window: array [seq_t] of rx_state_t;
  rx_restart_armed: boolean;

  -- scoreboard
  faults: 0..FAULTS;
  resolved: array [epoch_t] of array [index_t] of boolean;

-- sequence arithmetic

function Distance(base: seq_t; s: seq_t): distance_t;
begin
  return (s + SEQ_SPACE - base) % SEQ_SPACE;
end;

function IsAhead(s: seq_t): boolean;
begin
  return Distance(rx_next, s) < WINDOW;
end;

function InWindow(s: seq_t): boolean;
var behind: distance_t;
begin
  behind := Distance(s, rx_next);
  return behind >= 1 & behind <= WINDOW;
end;

-- The first run starts with both ends at START_SEQ, as on a link that has
-- been up for a while, so that its numbers wrap. A TX reset starts at 0.
function SeqOf(e: epoch_t; a: count_t): seq_t;
begin
  if e = 0 then
    return (START_SEQ + a) % SEQ_SPACE;
  end;
  return a % SEQ_SPACE;
end;

-- transmitter helpers

function IsLive(s: seq_t): boolean;
begin
  return exists a: index_t do
    a >= tx_live_from & a < tx_built & SeqOf(tx_epoch, a) = s
  end;
end;

function IsSent(s: seq_t): boolean;
begin
  return exists a: index_t do
    a >= tx_live_from & a < tx_sent & SeqOf(tx_epoch, a) = s
  end;
end;

function LiveIndex(s: seq_t): index_t;
begin
  for a: index_t do
    if a >= tx_live_from & a < tx_built & SeqOf(tx_epoch, a) = s then
      return a;
    end;
  end;
  error "replay queued for an entry that is not live";
end;

function AnyNakDue(): boolean;
begin
  return exists s: seq_t do
    !isundefined(tx_entry[s].nak_due) & tx_entry[s].nak_due
  end;
end;

function AnyCopyDue(): boolean;
begin
  return exists s: seq_t do
    !isundefined(tx_entry[s].copy_due) & tx_entry[s].copy_due
  end;
end;

function SegmentBudget(): count_t;
begin
  if tx_epoch = 0 then
    return SEGMENTS;
  end;
  return RESTART_SEGMENTS;
end;

function LanesFree(): boolean;
begin
  return forward.count < FORWARD_DEPTH & tx_markers_left < RESTART_MARKERS;
end;

procedure RetireOldest();
begin
  undefine tx_entry[SeqOf(tx_epoch, tx_live_from)];
  tx_live_from := tx_live_from + 1;
end;

procedure Send(kind: kind_t; s: seq_t; a: index_t);
begin
  forward.slot[forward.count].kind := kind;
  forward.slot[forward.count].seq := s;
  forward.slot[forward.count].epoch := tx_epoch;
  forward.slot[forward.count].index := a;
  forward.count := forward.count + 1;
end;

procedure SendControl(next: seq_t);
begin
  forward.slot[forward.count].kind := CONTROL;
  forward.slot[forward.count].seq := next;
  forward.count := forward.count + 1;
end;

procedure SendMarker();
begin
  forward.slot[forward.count].kind := MARKER;
  forward.count := forward.count + 1;
end;

-- lane queues

procedure PopForward();
begin
  for i: 0..FORWARD_DEPTH-2 do
    if i + 1 < forward.count then
      forward.slot[i] := forward.slot[i + 1];
    else
      undefine forward.slot[i];
    end;
  end;
  undefine forward.slot[FORWARD_DEPTH - 1];
  forward.count := forward.count - 1;
end;

procedure PopReturn();
begin
  for i: 0..RETURN_DEPTH-2 do
    if i + 1 < backward.count then
      backward.slot[i] := backward.slot[i + 1];
    else
      undefine backward.slot[i];
    end;
  end;
  undefine backward.slot[RETURN_DEPTH - 1];
  backward.count := backward.count - 1;
end;

-- receiver helpers

-- A message that finds the return queue full is dropped, which the
-- protocol has to survive anyway as a lost one.
procedure SendReturn(kind: return_kind_t; s: seq_t);
begin
  if backward.count < RETURN_DEPTH then
    backward.slot[backward.count].kind := kind;
    backward.slot[backward.count].seq := s;
    backward.count := backward.count + 1;
  end;
end;

-- The newest messages of the return queue, which the RX has not sent yet
procedure Withdraw(count: 0..RETURN_DEPTH);
begin
  for i: 0..RETURN_DEPTH-1 do
    if i >= backward.count - count & i < backward.count then
      undefine backward.slot[i];
    end;
  end;
  backward.count := backward.count - count;
end;

procedure MoveNext(next: seq_t);
begin
  rx_next := next;
  for p: seq_t do
    if !InWindow(p) then
      undefine rx_window[p];
    end;
  end;
end;

procedure ClearWindow(next: seq_t);
begin
  rx_next := next;
  for p: seq_t do
    if InWindow(p) then
      rx_window[p] := RECEIVED;
    else
      undefine rx_window[p];
    end;
  end;
end;

-- E up to s - 1 become missing, one NAK each. When the retry of the
-- first one does not fit, it gets a NAK_REPORT instead.
procedure MarkGap(s: seq_t; retry_fits: boolean);
var p: seq_t;
begin
  for i: 0..WINDOW-1 do
    if i < Distance(rx_next, s) then
      p := (rx_next + i) % SEQ_SPACE;
      rx_window[p] := MISSING;
      if i = 0 & !retry_fits then
        SendReturn(NAK_REPORT, p);
      else
        SendReturn(NAK, p);
      end;
    end;
  end;
end;

procedure SetPending(s: seq_t);
begin
  assert isundefined(rx_window[s]) | rx_window[s] != RECEIVED
    "received entry returned to pending";
  rx_window[s] := PENDING;
end;

-- Every segment the RX takes in (a DROP included) is resolved once. The
-- RX never takes an older segment of a number after a newer one, nor a
-- segment of an older TX epoch after a newer one.
procedure Resolve(m: message_t);
begin
  assert SeqOf(m.epoch, m.index) = m.seq "payload of another number";
  assert !resolved[m.epoch][m.index] "segment delivered twice";
  for e: epoch_t do
    for a: index_t do
      if !isundefined(resolved[e][a]) & resolved[e][a] then
        assert e <= m.epoch "segment of an older TX epoch delivered";
        assert !(e = m.epoch & a > m.index & SeqOf(e, a) = m.seq)
          "older segment of a number delivered";
      end;
    end;
  end;
  resolved[m.epoch][m.index] := true;
end;

-- A clear makes every entry received, so it also withdraws the messages
-- that the RX has not sent yet
procedure ClearAndWithdraw(next: seq_t; unsent: 0..RETURN_DEPTH);
begin
  ClearWindow(next);
  Withdraw(unsent);
end;

-- rules 1 and 5, and rule 2 ahead of E
procedure AcceptNew(m: message_t; retry_fits: boolean; unsent: 0..RETURN_DEPTH);
begin
  if rx_restart_armed & m.kind != REPLAY then
    ClearAndWithdraw((m.seq + 1) % SEQ_SPACE, unsent);
    rx_restart_armed := false;
  elsif IsAhead(m.seq) then
    MarkGap(m.seq, retry_fits);
    rx_window[m.seq] := RECEIVED;
    MoveNext((m.seq + 1) % SEQ_SPACE);
  else
    ClearAndWithdraw((m.seq + 1) % SEQ_SPACE, unsent);
  end;
  Resolve(m);
end;

procedure ReceiveGood(m: message_t; retry_fits: boolean; unsent: 0..RETURN_DEPTH);
begin
  switch m.kind
  case MARKER:
    rx_restart_armed := true;

  case ORIGINAL, DROP:
    AcceptNew(m, retry_fits, unsent);

  case REPLAY:
    if IsAhead(m.seq) then
      AcceptNew(m, retry_fits, unsent);
    elsif rx_window[m.seq] != RECEIVED then
      rx_window[m.seq] := RECEIVED;
      Resolve(m);
    end;

  case CONTROL:
    if IsAhead(m.seq) then
      MarkGap(m.seq, retry_fits);
      MoveNext(m.seq);
    else
      ClearAndWithdraw(m.seq, unsent);
    end;
  end;
end;

-- rule 3 on the number that the header shows
procedure ReceiveCrcFail(kind: kind_t; s: seq_t; nak_allowed: boolean);
begin
  if kind = CONTROL then
    return;
  end;

  if IsAhead(s) then
    if CRC_FAIL_KEEPS_NEXT then
      return;
    end;
    MarkGap(s, true);
    SetPending(s);
    MoveNext((s + 1) % SEQ_SPACE);
    if nak_allowed then
      SendReturn(NAK, s);
    else
      SendReturn(NAK_REPORT, s);
    end;
  elsif rx_window[s] = MISSING then
    SetPending(s);
  end;
end;

-- run control

function Quiescent(): boolean;
begin
  return forward.count = 0 & backward.count = 0 & tx_sent = tx_built
    & tx_live_from = tx_built & !tx_status_due & tx_markers_left = 0;
end;

function InFlight(e: epoch_t; a: index_t): boolean;
begin
  return exists i: 0..FORWARD_DEPTH-1 do
    i < forward.count & forward.slot[i].kind != CONTROL
    & forward.slot[i].kind != MARKER
    & forward.slot[i].epoch = e & forward.slot[i].index = a
  end;
end;

-- A segment that can no longer reach the RX keeps no scoreboard bit, so
-- that runs which differ only in such bits merge.
procedure ForgetDead();
begin
  for e: epoch_t do
    for a: index_t do
      if (e < tx_epoch | (e = tx_epoch & a < tx_live_from & a < tx_sent))
         & !InFlight(e, a) then
        undefine resolved[e][a];
      end;
    end;
  end;
end;

procedure ResetAll();
begin
  tx_epoch := 0;
  tx_built := 0;
  tx_sent := 0;
  tx_live_from := 0;
  undefine tx_entry;
  tx_status_due := false;
  tx_markers_left := 0;

  forward.count := 0;
  undefine forward.slot;
  backward.count := 0;
  undefine backward.slot;

  rx_restart_armed := false;
  ClearWindow(START_SEQ);

  for e: epoch_t do
    for a: index_t do
      resolved[e][a] := false;
    end;
  end;
  faults := 0;
end;

startstate "reset"
  ResetAll();
end;

-- transmitter

rule "TX builds a segment"
  tx_built < SegmentBudget() & tx_built - tx_sent < TX_QUEUE_DEPTH
==>
var s: seq_t;
begin
  if tx_built - tx_live_from = SEQ_SPACE then
    RetireOldest();
  end;
  if RETIRE_BEYOND_WINDOW & tx_built - tx_live_from >= WINDOW then
    RetireOldest();
  end;

  s := SeqOf(tx_epoch, tx_built);
  tx_entry[s].replayed := false;
  tx_entry[s].nak_due := false;
  tx_entry[s].by_nak := false;
  tx_entry[s].copy_due := false;
  tx_built := tx_built + 1;
  ForgetDead();
end;

rule "TX deadline passes"
  tx_live_from < tx_built
==>
begin
  RetireOldest();
  ForgetDead();
end;

rule "TX sends a restart marker"
  tx_markers_left > 0 & forward.count < FORWARD_DEPTH
==>
begin
  SendMarker();
  tx_markers_left := tx_markers_left - 1;
end;

rule "TX ends the restart markers"
  tx_markers_left = 1
==>
begin
  tx_markers_left := 0;
end;

ruleset s: seq_t do
  rule "TX sends a NAK replay"
    !isundefined(tx_entry[s].nak_due) & tx_entry[s].nak_due & LanesFree()
  ==>
  begin
    assert tx_entry[s].by_nak "retransmission for a NAK_REPORT";
    Send(REPLAY, s, LiveIndex(s));
    tx_entry[s].nak_due := false;
    tx_entry[s].by_nak := false;
  end;
end;

ruleset late: boolean do
  rule "TX sends a new segment"
    tx_sent < tx_built & !AnyNakDue() & LanesFree()
  ==>
  var s: seq_t;
  begin
    s := SeqOf(tx_epoch, tx_sent);
    if tx_sent < tx_live_from then
      Send(DROP, s, tx_sent);
    else
      Send(ORIGINAL, s, tx_sent);
      -- The copy is booked as the original ends. A NAK that comes later
      -- finds the entry replayed and may only take the copy's place.
      if late & !tx_entry[s].replayed then
        tx_entry[s].replayed := true;
        tx_entry[s].copy_due := true;
      end;
    end;

    tx_sent := tx_sent + 1;
    if tx_sent = tx_built then
      tx_status_due := true;
    end;
    ForgetDead();
  end;
end;

ruleset s: seq_t do
  rule "TX sends a proactive copy"
    !isundefined(tx_entry[s].copy_due) & tx_entry[s].copy_due
    & tx_sent = tx_built & !AnyNakDue() & LanesFree()
  ==>
  begin
    Send(REPLAY, s, LiveIndex(s));
    tx_entry[s].copy_due := false;
  end;
end;

rule "TX sends its status"
  tx_status_due & tx_sent = tx_built & !AnyNakDue() & !AnyCopyDue()
  & LanesFree()
==>
begin
  SendControl(SeqOf(tx_epoch, tx_built));
  tx_status_due := false;
end;

-- A NAK_REPORT only sets the key-needed flag of the segment's patch,
-- which the model leaves out
rule "TX takes a return-lane message"
  backward.count > 0
==>
var m: return_message_t;
    s: seq_t;
begin
  m := backward.slot[0];
  s := m.seq;
  PopReturn();
  if (m.kind = NAK | REPORT_RETRANSMITS)
     & IsLive(s) & (!NAK_NEEDS_SENT | IsSent(s)) then
    if !tx_entry[s].replayed then
      tx_entry[s].replayed := true;
      tx_entry[s].nak_due := true;
      tx_entry[s].by_nak := m.kind = NAK;
    elsif NAK_TAKES_COPY & tx_entry[s].copy_due then
      tx_entry[s].copy_due := false;
      tx_entry[s].nak_due := true;
      tx_entry[s].by_nak := m.kind = NAK;
    end;
  end;
end;

rule "TX resets"
  tx_epoch < RESTARTS
==>
begin
  tx_epoch := tx_epoch + 1;
  tx_built := 0;
  tx_sent := 0;
  tx_live_from := 0;
  undefine tx_entry;
  tx_status_due := false;
  tx_markers_left := RESTART_MARKERS;
  ForgetDead();
end;

-- lane faults

rule "return lane loses a message"
  backward.count > 0 & faults < FAULTS
==>
begin
  faults := faults + 1;
  PopReturn();
end;

-- the RX sees nothing of a lost segment or of one whose header check fails
rule "forward lane loses a segment"
  forward.count > 0 & faults < FAULTS
==>
begin
  faults := faults + 1;
  PopForward();
  ForgetDead();
end;

-- receiver

ruleset retry_fits: boolean; unsent: 0..RETURN_DEPTH do
  rule "RX takes a good segment"
    forward.count > 0 & unsent <= backward.count
  ==>
  var m: message_t;
  begin
    m := forward.slot[0];
    PopForward();
    ReceiveGood(m, retry_fits, unsent);
    ForgetDead();
  end;
end;

ruleset nak_allowed: boolean do
  rule "RX takes a segment whose CRC-32 fails"
    forward.count > 0 & forward.slot[0].kind != MARKER & faults < FAULTS
  ==>
  var m: message_t;
  begin
    faults := faults + 1;
    m := forward.slot[0];
    PopForward();
    ReceiveCrcFail(m.kind, m.seq, nak_allowed);
    ForgetDead();
  end;
end;

ruleset false_seq: seq_t; nak_allowed: boolean do
  rule "RX takes a header that passes its check with another number"
    forward.count > 0 & forward.slot[0].kind != MARKER
    & forward.slot[0].kind != CONTROL & forward.slot[0].seq != false_seq
    & faults < FAULTS
  ==>
  var m: message_t;
  begin
    faults := faults + 1;
    m := forward.slot[0];
    PopForward();
    ReceiveCrcFail(m.kind, false_seq, nak_allowed);
    ForgetDead();
  end;
end;

-- a finished run starts again, so its last state is no deadlock
rule "run ends"
  Quiescent() & tx_built = SegmentBudget() & tx_epoch = RESTARTS
==>
begin
  ResetAll();
end;

liveness "quiescence is always reachable"
  Quiescent();
