-- Feed handler arbitration and recovery at the level of messages and packets

const
  NSEQ       : 3;      -- messages 0 .. NSEQ-1 in the stream
  MAXPKT     : 4;      -- packets in the stream, heartbeat included
  LINECAP    : 2;      -- packets held by each line buffer
  HOLD_LIMIT : 2;      -- held packets that trip the hold guard
  READQ      : 2;      -- takes waiting for the reader
  SERVQ      : 2;      -- requests queued at the replay server
  REQ_MAX    : 1;
  RETRIES    : 1;
  REPEATS    : 1;      -- packets repeated by lines A and B together
  RESYNCS    : 1;

  -- Fixes to the rules as first written. Set either to false to reproduce
  -- its counterexample.
  FIX_LOSE_HOLD    : true;   -- a lose that meets a takeable head is kept, not dropped
  FIX_RESYNC_FLOOR : true;   -- the baseline after a resync is at least the old N

  LA : 0;
  LB : 1;
  LR : 2;

type
  seq_t   : 0..NSEQ;
  cnt_t   : 0..2;
  line_t  : 0..2;
  state_t : enum { Queued, Taken, Done };

  slot_t : record
    seq : seq_t;
    cnt : cnt_t;
    st  : state_t;
  end;

  buffer_t : record
    fill : 0..LINECAP;
    slot : array [0..LINECAP-1] of slot_t;
  end;

  packet_t : record
    seq : seq_t;
    cnt : cnt_t;
  end;

  -- A loss or resync marker rides in front of the next take, or at the tail
  mark_t : record
    valid  : boolean;
    resync : boolean;
    hi     : seq_t;
  end;

  take_t : record
    line  : line_t;
    seq   : seq_t;
    cnt   : cnt_t;
    start : seq_t;
    mark  : mark_t;
  end;

  request_t : record
    lo : seq_t;
    hi : seq_t;
  end;

var
  -- STREAM AND LINES
  stream     : array [0..MAXPKT-1] of packet_t;
  streamLen  : 0..MAXPKT;
  streamEnd  : seq_t;
  streamDone : boolean;
  heartbeat  : boolean;
  cursor     : array [LA..LB] of 0..MAXPKT;
  repeats    : 0..REPEATS;
  buf        : array [line_t] of buffer_t;

  -- ARBITER
  based     : boolean;
  N         : seq_t;
  floorOk   : boolean;   -- oldN holds the N of before a resync
  oldN      : seq_t;
  resyncs   : 0..RESYNCS;

  -- RECOVERY
  recoveryOn : boolean;
  gapOpen    : boolean;
  confirmed  : boolean;
  G          : seq_t;
  reqEnd     : seq_t;
  retries    : 0..RETRIES;
  losePend   : boolean;

  -- READER
  takes    : 0..READQ;
  readq    : array [0..READQ-1] of take_t;
  tailMark : mark_t;

  -- REPLAY SERVER
  servFill : 0..SERVQ;
  servq    : array [0..SERVQ-1] of request_t;
  servCur  : seq_t;
  twice    : boolean;

  -- SCOREBOARD
  delivered : array [0..NSEQ-1] of boolean;
  lost      : array [0..NSEQ-1] of boolean;
  firstBase : seq_t;
  everBased : boolean;
  maxN      : seq_t;
  outNext   : seq_t;
  outFree   : boolean;

-- BUFFER HELPERS

function HasHead(l : line_t) : boolean;
begin
  for i : 0..LINECAP-1 do
    if i < buf[l].fill & buf[l].slot[i].st = Queued then return true; end;
  end;
  return false;
end;

function HeadIdx(l : line_t) : 0..LINECAP-1;
begin
  for i : 0..LINECAP-1 do
    if i < buf[l].fill & buf[l].slot[i].st = Queued then return i; end;
  end;
  error "no head";
  return 0;
end;

function HeadSeq(l : line_t) : seq_t;
begin
  return buf[l].slot[HeadIdx(l)].seq;
end;

function HeadEnd(l : line_t) : seq_t;
var i : 0..LINECAP-1;
begin
  i := HeadIdx(l);
  return buf[l].slot[i].seq + buf[l].slot[i].cnt;
end;

function IsDup(l : line_t) : boolean;
begin
  return HasHead(l) & HeadEnd(l) <= N;
end;

function IsTakeable(l : line_t) : boolean;
begin
  return HasHead(l) & HeadSeq(l) <= N & N < HeadEnd(l);
end;

function IsAhead(l : line_t) : boolean;
begin
  return HasHead(l) & HeadSeq(l) > N;
end;

function AnyTakeable() : boolean;
begin
  return based & (IsTakeable(LA) | IsTakeable(LB) | IsTakeable(LR));
end;

function Held(l : line_t) : 0..LINECAP;
var count : 0..LINECAP;
begin
  count := 0;
  if IsAhead(l) then
    for i : 0..LINECAP-1 do
      if i < buf[l].fill & buf[l].slot[i].st = Queued then count := count + 1; end;
    end;
  end;
  return count;
end;

-- Release frees words in packet order only, from the oldest packet
procedure Release(l : line_t);
begin
  while buf[l].fill > 0 & buf[l].slot[0].st = Done do
    for i : 0..LINECAP-2 do
      buf[l].slot[i] := buf[l].slot[i+1];
    end;
    undefine buf[l].slot[LINECAP-1];
    buf[l].fill := buf[l].fill - 1;
  end;
end;

procedure Push(l : line_t; s : seq_t; c : cnt_t);
begin
  assert buf[l].fill < LINECAP "push into a full buffer";
  buf[l].slot[buf[l].fill].seq := s;
  buf[l].slot[buf[l].fill].cnt := c;
  buf[l].slot[buf[l].fill].st := Queued;
  buf[l].fill := buf[l].fill + 1;
end;

procedure PopDup(l : line_t);
begin
  buf[l].slot[HeadIdx(l)].st := Done;
  Release(l);
end;

-- READER QUEUE

procedure ClearMark();
begin
  tailMark.valid := false;
  tailMark.resync := false;
  tailMark.hi := 0;
end;

procedure PushMark(resync : boolean; hi : seq_t);
begin
  if tailMark.valid then
    tailMark.resync := tailMark.resync | resync;
    tailMark.hi := hi;
  else
    tailMark.valid := true;
    tailMark.resync := resync;
    tailMark.hi := hi;
  end;
end;

procedure ApplyMark(m : mark_t);
begin
  if m.valid then
    if m.resync then
      outFree := true;
    else
      if !outFree then
        assert m.hi > outNext "loss marker behind the output";
      end;
      outNext := m.hi;
    end;
  end;
end;

-- RECOVERY

function Min(a : seq_t; b : seq_t) : seq_t;
begin
  if a < b then return a; else return b; end;
end;

procedure SendRequest();
begin
  assert N < G "request for an empty range";
  reqEnd := N + Min(G - N, REQ_MAX);
  if servFill < SERVQ then
    servq[servFill].lo := N;
    servq[servFill].hi := reqEnd;
    if servFill = 0 then servCur := N; end;
    servFill := servFill + 1;
  end;
end;

procedure CloseGap();
begin
  gapOpen := false;
  confirmed := false;
  losePend := false;
  G := 0;
  reqEnd := 0;
  retries := RETRIES;
end;

procedure MarkLost(lo : seq_t; hi : seq_t);
begin
  for s : 0..NSEQ-1 do
    if lo <= s & s < hi then
      assert !delivered[s] "lost sequence was delivered";
      assert !lost[s] "sequence lost twice";
      lost[s] := true;
    end;
  end;
end;

procedure MoveN(target : seq_t);
begin
  assert target > N "N does not move forward";
  N := target;
  if N > maxN then maxN := N; end;
  retries := RETRIES;
  if gapOpen then
    if N >= G then
      CloseGap();
    elsif confirmed & recoveryOn & N >= reqEnd then
      SendRequest();
    end;
  end;
end;

-- A lose that finds a takeable head is dropped as first written, or kept
-- pending for the next decision that takes nothing
procedure Lose();
begin
  assert gapOpen "lose with no gap";
  if AnyTakeable() then
    if FIX_LOSE_HOLD then losePend := true; end;
  else
    MarkLost(N, G);
    PushMark(false, G);
    N := G;
    if N > maxN then maxN := N; end;
    CloseGap();
  end;
end;

procedure Confirm();
begin
  confirmed := true;
  retries := RETRIES;
  if recoveryOn then
    SendRequest();
  else
    Lose();
  end;
end;

-- DECISION

procedure SetBaseline(l : line_t);
var b : seq_t;
begin
  b := HeadSeq(l);
  if floorOk & FIX_RESYNC_FLOOR & b < oldN then b := oldN; end;
  if floorOk & b > oldN then MarkLost(oldN, b); end;
  based := true;
  floorOk := false;
  N := b;
  if N > maxN then maxN := N; end;
  if !everBased then
    everBased := true;
    firstBase := b;
    outNext := b;
  end;
end;

function DecisionWork() : boolean;
var lowest : seq_t;
begin
  if !based then
    return HasHead(LA) | HasHead(LB) | HasHead(LR);
  end;
  if IsDup(LA) | IsDup(LB) | IsDup(LR) then return true; end;
  if AnyTakeable() then return takes < READQ; end;
  if losePend then return true; end;
  if IsAhead(LA) | IsAhead(LB) then
    if !gapOpen then return true; end;
    if !confirmed & IsAhead(LA) & IsAhead(LB) then return true; end;
    lowest := NSEQ;
    if IsAhead(LA) then lowest := HeadSeq(LA); end;
    if IsAhead(LB) & HeadSeq(LB) < lowest then lowest := HeadSeq(LB); end;
    return lowest < G;
  end;
  return false;
end;

procedure Decide();
var
  dup     : array [line_t] of boolean;
  chosen  : 0..3;
  lowest  : seq_t;
  idx     : 0..LINECAP-1;
  t       : line_t;
begin
  if !based then
    if HasHead(LA) then
      SetBaseline(LA);
    elsif HasHead(LB) then
      SetBaseline(LB);
    elsif HasHead(LR) then
      PopDup(LR);
    end;
  end;
  if !based then return; end;

  -- classify against the N of this decision
  chosen := 3;
  for l : line_t do
    dup[l] := IsDup(l);
    if chosen = 3 & IsTakeable(l) & takes < READQ then chosen := l; end;
  end;

  if chosen = 3 & !AnyTakeable() & losePend then
    Lose();
    return;
  end;

  if chosen = 3 & !AnyTakeable() & (IsAhead(LA) | IsAhead(LB)) then
    lowest := NSEQ;
    if IsAhead(LA) then lowest := HeadSeq(LA); end;
    if IsAhead(LB) & HeadSeq(LB) < lowest then lowest := HeadSeq(LB); end;
    if !gapOpen then
      gapOpen := true;
      confirmed := false;
      G := lowest;
    elsif lowest < G then
      G := lowest;
    end;
  end;

  for l : line_t do
    if dup[l] then PopDup(l); end;
  end;

  if chosen != 3 then
    t := chosen;
    idx := HeadIdx(t);
    buf[t].slot[idx].st := Taken;
    readq[takes].line := t;
    readq[takes].seq := buf[t].slot[idx].seq;
    readq[takes].cnt := buf[t].slot[idx].cnt;
    readq[takes].start := N;
    readq[takes].mark := tailMark;
    ClearMark();
    takes := takes + 1;
    MoveN(buf[t].slot[idx].seq + buf[t].slot[idx].cnt);
  end;

  if gapOpen & !confirmed & IsAhead(LA) & IsAhead(LB) & !AnyTakeable() then
    Confirm();
  end;
end;

-- START

ruleset rec : boolean do
startstate
begin
  undefine stream;
  streamLen := 0;
  streamEnd := 0;
  streamDone := false;
  heartbeat := false;
  for l : LA..LB do cursor[l] := 0; end;
  repeats := REPEATS;
  for l : line_t do
    buf[l].fill := 0;
    undefine buf[l].slot;
  end;
  based := false;
  N := 0;
  floorOk := false;
  oldN := 0;
  resyncs := RESYNCS;
  recoveryOn := rec;
  gapOpen := false;
  confirmed := false;
  G := 0;
  reqEnd := 0;
  retries := RETRIES;
  losePend := false;
  takes := 0;
  undefine readq;
  ClearMark();
  servFill := 0;
  undefine servq;
  servCur := 0;
  twice := true;
  for s : 0..NSEQ-1 do
    delivered[s] := false;
    lost[s] := false;
  end;
  firstBase := 0;
  everBased := false;
  maxN := 0;
  outNext := 0;
  outFree := false;
end;
end;

-- SENDER

ruleset c : cnt_t do
rule "send packet"
  !streamDone & streamLen < MAXPKT & streamEnd + c <= NSEQ & (c > 0 | !heartbeat)
==>
begin
  stream[streamLen].seq := streamEnd;
  stream[streamLen].cnt := c;
  streamLen := streamLen + 1;
  streamEnd := streamEnd + c;
  if c = 0 then heartbeat := true; end;
end;
end;

rule "end stream"
  !streamDone & streamEnd = NSEQ
==>
begin
  streamDone := true;
end;

-- LINES A AND B

ruleset l : LA..LB do
  rule "line delivers"
    cursor[l] < streamLen
  ==>
  begin
    -- a full line drops and counts overflow
    if buf[l].fill < LINECAP then
      Push(l, stream[cursor[l]].seq, stream[cursor[l]].cnt);
    end;
    cursor[l] := cursor[l] + 1;
  end;

  rule "line loses"
    cursor[l] < streamLen
  ==>
  begin
    cursor[l] := cursor[l] + 1;
  end;

  rule "line repeats"
    cursor[l] > 0 & repeats > 0 & buf[l].fill < LINECAP
  ==>
  begin
    Push(l, stream[cursor[l]-1].seq, stream[cursor[l]-1].cnt);
    repeats := repeats - 1;
  end;
end;

-- REPLAY SERVER

procedure ServerNext();
begin
  for i : 0..SERVQ-2 do servq[i] := servq[i+1]; end;
  undefine servq[SERVQ-1];
  servFill := servFill - 1;
  if servFill > 0 then servCur := servq[0].lo; else servCur := 0; end;
end;

ruleset c : 1..2 do
rule "server sends"
  servFill > 0 & buf[LR].fill < LINECAP & servCur + c <= servq[0].hi
==>
begin
  Push(LR, servCur, c);
  servCur := servCur + c;
  if servCur = servq[0].hi then
    if twice then
      twice := false;
      servCur := servq[0].lo;
    else
      ServerNext();
    end;
  end;
end;
end;

rule "server stops answering"
  servFill > 0
==>
begin
  ServerNext();
end;

-- ARBITER

rule "decision"
  DecisionWork()
==>
begin
  Decide();
end;

rule "ARB_WAIT expires"
  based & gapOpen & !confirmed
==>
begin
  Confirm();
end;

rule "REQ_TIMEOUT expires"
  based & gapOpen & confirmed & recoveryOn & !losePend
==>
begin
  if retries > 0 then
    retries := retries - 1;
    SendRequest();
  else
    Lose();
  end;
end;

ruleset l : LA..LB do
rule "hold guard"
  based & gapOpen & !losePend & Held(l) >= HOLD_LIMIT
==>
begin
  Lose();
end;
end;

rule "resync"
  resyncs > 0
==>
begin
  resyncs := resyncs - 1;
  for l : line_t do
    for i : 0..LINECAP-1 do
      if i < buf[l].fill & buf[l].slot[i].st = Queued then
        buf[l].slot[i].st := Done;
      end;
    end;
    Release(l);
  end;
  if based then
    floorOk := true;
    oldN := N;
  end;
  based := false;
  N := 0;
  CloseGap();
  PushMark(true, 0);
end;

-- READER

rule "reader reads a take"
  takes > 0
==>
var
  t     : take_t;
  found : boolean;
begin
  t := readq[0];
  ApplyMark(t.mark);

  -- the oldest taken packet of the line is the one in the queue
  found := false;
  for i : 0..LINECAP-1 do
    if !found & i < buf[t.line].fill & buf[t.line].slot[i].st = Taken then
      assert buf[t.line].slot[i].seq = t.seq & buf[t.line].slot[i].cnt = t.cnt
        "reader finds another packet in the buffer";
      buf[t.line].slot[i].st := Done;
      found := true;
    end;
  end;
  assert found "taken packet freed before it was read";

  for s : 0..NSEQ-1 do
    if t.start <= s & s < t.seq + t.cnt then
      assert !delivered[s] "sequence delivered twice";
      assert !lost[s] "lost sequence delivered";
      delivered[s] := true;
    end;
  end;
  if !outFree then
    assert t.start = outNext "output out of order";
  end;
  outFree := false;
  outNext := t.seq + t.cnt;

  for i : 0..READQ-2 do readq[i] := readq[i+1]; end;
  undefine readq[READQ-1];
  takes := takes - 1;
  Release(t.line);
end;

rule "reader passes a marker"
  takes = 0 & tailMark.valid
==>
begin
  ApplyMark(tailMark);
  ClearMark();
end;

-- END OF RUN

function Finished() : boolean;
begin
  return streamDone & cursor[LA] = streamLen & cursor[LB] = streamLen
       & buf[LA].fill = 0 & buf[LB].fill = 0 & buf[LR].fill = 0
       & takes = 0 & !tailMark.valid & servFill = 0;
end;

rule "finished"
  Finished()
==>
begin
  if everBased then
    for s : 0..NSEQ-1 do
      if firstBase <= s & s < maxN then
        assert delivered[s] | lost[s] "sequence neither delivered nor counted lost";
      end;
    end;
  end;
end;

-- INVARIANTS

invariant "taken packets stay in their buffer"
  forall l : line_t do
    forall i : 0..LINECAP-1 do
      (i < buf[l].fill & buf[l].slot[i].st = Taken) ->
        exists k : 0..READQ-1 do k < takes & readq[k].line = l end
    end
  end;

invariant "gap bounds"
  gapOpen -> (based & G > N);
