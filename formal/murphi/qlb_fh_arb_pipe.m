-- Feed handler arbiter decision pipeline, one rule firing a clock cycle

const
  MAXSEQ : 4;        -- N and ends run 0 .. MAXSEQ
  MAXCNT : 2;
  READQ  : 4;        -- reader queue depth
  RESYNCS : 1;

  -- Fixes to the pipeline as first written. Set to false to reproduce the
  -- counterexample.
  FIX_LOSE_CANCEL : true;   -- a lose is applied only while N < G

  LA : 0;
  LB : 1;
  LR : 2;

type
  seq_t  : 0..MAXSEQ;
  cnt_t  : 0..MAXCNT;
  line_t : 0..2;

  head_t : record
    valid : boolean;
    seq   : seq_t;
    fin   : seq_t;    -- seq + count
  end;

  flop_t : record
    valid : boolean;
    seq   : seq_t;
    fin   : seq_t;
    dup   : boolean;
    take  : boolean;
    ahead : boolean;
  end;

var
  step     : 0..3;          -- lines 0 .. 2 present their heads, then 3 clocks
  inD      : boolean;
  N        : seq_t;
  based    : boolean;
  head     : array [line_t] of head_t;
  flop     : array [line_t] of flop_t;
  flopN    : seq_t;
  flopBase : boolean;
  flopOk   : boolean;       -- a compare is in flight
  fill     : 0..READQ;
  gapOpen  : boolean;
  G        : seq_t;
  losePend : boolean;
  loseG    : seq_t;
  taken    : array [0..MAXSEQ-1] of boolean;
  resyncs  : 0..RESYNCS;

procedure ClearFlops();
begin
  for l : line_t do
    flop[l].valid := false;
    flop[l].seq := 0;
    flop[l].fin := 0;
    flop[l].dup := false;
    flop[l].take := false;
    flop[l].ahead := false;
  end;
  flopN := 0;
  flopBase := false;
  flopOk := false;
end;

procedure ClearHead(l : line_t);
begin
  head[l].valid := false;
  head[l].seq := 0;
  head[l].fin := 0;
end;

procedure CloseGap();
begin
  gapOpen := false;
  G := 0;
end;

procedure ClearLose();
begin
  losePend := false;
  loseG := 0;
end;

-- A popped head must be exactly the head that the compare saw
procedure Pop(l : line_t);
begin
  assert flop[l].valid "pop of a head that was not compared";
  assert head[l].valid & head[l].seq = flop[l].seq & head[l].fin = flop[l].fin
    "popped head is not the compared head";
  ClearHead(l);
end;

procedure MoveN(target : seq_t);
begin
  assert target >= N "N goes down";
  N := target;
  if gapOpen & N >= G then CloseGap(); end;
end;

-- COMPARE

procedure Compare();
begin
  for l : line_t do
    flop[l].valid := head[l].valid;
    flop[l].seq := head[l].seq;
    flop[l].fin := head[l].fin;
    flop[l].dup := head[l].valid & based & head[l].fin <= N;
    flop[l].take := head[l].valid & based & head[l].seq <= N & N < head[l].fin;
    flop[l].ahead := head[l].valid & based & head[l].seq > N;
  end;
  flopN := N;
  flopBase := based;
  flopOk := true;
end;

-- DECIDE

procedure Decide();
var
  chosen  : 0..3;
  anyTake : boolean;
  lowest  : seq_t;
begin
  assert flopOk "decision with no compare";

  if !flopBase then
    -- R never sets the baseline and is popped before one exists
    if flop[LA].valid then
      N := flop[LA].seq;
      based := true;
    elsif flop[LB].valid then
      N := flop[LB].seq;
      based := true;
    end;
    if flop[LR].valid then Pop(LR); end;
    return;
  end;

  assert flopN = N "decision uses a stale N";

  chosen := 3;
  anyTake := false;
  for l : line_t do
    if flop[l].take then
      anyTake := true;
      if chosen = 3 & fill < READQ then chosen := l; end;
    end;
  end;

  -- gap report
  if !anyTake & (flop[LA].ahead | flop[LB].ahead) then
    for l : line_t do
      assert !(flop[l].valid & flop[l].seq <= N & N < flop[l].fin)
        "gap reported while a head is takeable";
    end;
    lowest := MAXSEQ;
    if flop[LA].ahead then lowest := flop[LA].seq; end;
    if flop[LB].ahead & flop[LB].seq < lowest then lowest := flop[LB].seq; end;
    if !gapOpen | lowest < G then
      gapOpen := true;
      G := lowest;
    end;
  end;

  -- lose request from recovery
  if losePend then
    if FIX_LOSE_CANCEL & loseG <= N then
      ClearLose();
    elsif anyTake then
      ClearLose();
    else
      assert loseG > N "lose of an empty gap";
      MoveN(loseG);
      CloseGap();
      ClearLose();
    end;
  end;

  for l : line_t do
    if flop[l].dup then Pop(l); end;
  end;

  if chosen != 3 then
    assert flop[chosen].seq <= N & N < flop[chosen].fin "take does not cover N";
    for s : 0..MAXSEQ-1 do
      if N <= s & s < flop[chosen].fin then
        assert !taken[s] "sequence taken twice";
        taken[s] := true;
      end;
    end;
    fill := fill + 1;
    Pop(chosen);
    MoveN(flop[chosen].fin);
  end;
end;

-- START

startstate
begin
  step := 0;
  inD := false;
  N := 0;
  based := false;
  for l : line_t do ClearHead(l); end;
  ClearFlops();
  fill := 0;
  CloseGap();
  ClearLose();
  for s : 0..MAXSEQ-1 do taken[s] := false; end;
  resyncs := RESYNCS;
end;

-- LINES

ruleset l : line_t do
  rule "line holds its head"
    step = l
  ==>
  begin
    step := step + 1;
  end;

  ruleset s : 0..MAXSEQ-1; c : cnt_t do
    rule "line presents a head"
      step = l & !head[l].valid & s + c <= MAXSEQ
    ==>
    begin
      head[l].valid := true;
      head[l].seq := s;
      head[l].fin := s + c;
      step := step + 1;
    end;
  end;
end;

-- CLOCK

ruleset resync : boolean; drain : boolean; raise : boolean do
  rule "clock"
    step = 3 & (!resync | resyncs > 0) & (!raise | (gapOpen & !losePend))
  ==>
  var
    wasOpen : boolean;
    gapAtRaise : seq_t;
  begin
    wasOpen := gapOpen;
    gapAtRaise := G;

    if resync then
      -- the decision in flight is cancelled
      resyncs := resyncs - 1;
      for l : line_t do ClearHead(l); end;
      ClearFlops();
      inD := false;
      based := false;
      N := 0;
      CloseGap();
      ClearLose();
      for s : 0..MAXSEQ-1 do taken[s] := false; end;
    elsif inD then
      Decide();
      ClearFlops();
      inD := false;
    else
      Compare();
      inD := true;
    end;

    if drain & fill > 0 then fill := fill - 1; end;

    -- recovery raises its lose from the gap state seen at the start of the cycle
    if raise & !resync & wasOpen then
      losePend := true;
      loseG := gapAtRaise;
    end;

    step := 0;
  end;
end;

-- PROPERTIES

invariant "N never goes below a gap"
  gapOpen -> G > N;

liveness "the pipeline can drain"
  !head[LA].valid & !head[LB].valid & !head[LR].valid & fill = 0 & !losePend;
