-- ============================================================================
-- ordering.m
-- Line ordering, forwarding and alert replay, message level
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes and switches
-- ----------------------------------------------------------------------------

const
  NumReq      : 3;   -- requests over the whole run
  NumLine     : 2;
  NumId       : 2;
  HistDepth   : 6;   -- two commands per request at most
  NumAlert    : 2;
  MaskRange   : 63;  -- 2^HistDepth - 1

  -- Case O1: a write entry stops matching the CAM once a newer write to
  -- its line is inserted.
  SupersedeOnInsert : true;

  -- Case O2: a write CAS waits until every older same-line DRAM read has
  -- left the replay window, not merely issued.
  WarAfterWindow : true;

type
  ReqIdx   : 1..NumReq;
  ReqRef   : 0..NumReq;     -- 0 is none
  Version  : 0..NumReq;     -- 0 is the initial line, k is the line after write k
  Line     : 0..NumLine-1;
  Id       : 0..NumId-1;
  HistIdx  : 0..HistDepth-1;
  HistCnt  : 0..HistDepth;

  Kind : enum { KindRead, KindFull, KindPartial, KindScrub };

  Phase : enum {
    Free,
    RdWaitIssue,    -- DRAM-bound, CAS not issued
    RdWaitFwd,      -- waits for its write-queue entry to hold a full line
    RdIssued,       -- CAS in the history
    RdReady,        -- line in the ROB
    RdDone,
    WrNeedRmw,
    WrRmwIssued,
    WrRmwDone,      -- old line held for the merge
    WrFull,
    WrCasIssued,
    WrCommitted,    -- latest write CAS older than the window
    WrRetired
  };

  Cmd : enum { CmdRd, CmdRmw, CmdWr };

  LineData : record
    ver    : Version;
    poison : boolean;
  end;

  Req : record
    phase  : Phase;
    kind   : Kind;
    line   : Line;
    id     : Id;
    fwd    : ReqRef;     -- read: entry it forwards from
    pred   : ReqRef;     -- write: older same-line entry
    stale  : boolean;    -- write: a newer same-line write exists, no CAM match
    expect : LineData;   -- read: line it must return, write: old line its RMW must see
    data   : LineData;   -- read: returned line, write: WDB word or old line
  end;

  HistEntry : record
    req    : ReqIdx;
    cmd    : Cmd;
    lost   : boolean;
    data   : LineData;   -- write data fetched at the CAS
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------

var
  req        : array [ReqIdx] of Req;
  nextReq    : 1..NumReq+1;
  mem        : array [Line] of LineData;
  hist       : array [HistIdx] of HistEntry;
  histCount  : HistCnt;
  recovering : boolean;
  replayNext : HistCnt;
  alertsLeft : 0..NumAlert;
  newest     : array [Line] of LineData;   -- line after the newest inserted write
  lastRet    : array [Id] of array [Line] of Version;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function isWrite(k : Kind) : boolean;
begin
  return k != KindRead;
end;

function inWriteQueue(r : ReqIdx) : boolean;
begin
  return req[r].phase = WrNeedRmw | req[r].phase = WrRmwIssued |
         req[r].phase = WrRmwDone | req[r].phase = WrFull |
         req[r].phase = WrCasIssued | req[r].phase = WrCommitted;
end;

function liveRead(r : ReqIdx) : boolean;
begin
  return req[r].phase = RdWaitIssue | req[r].phase = RdWaitFwd |
         req[r].phase = RdIssued | req[r].phase = RdReady;
end;

function casIssued(r : ReqRef) : boolean;
begin
  return r = 0 | req[r].phase = WrCasIssued | req[r].phase = WrCommitted |
         req[r].phase = WrRetired;
end;

function newestEntry(l : Line) : ReqRef;
var found : ReqRef;
begin
  found := 0;
  for j : ReqIdx do
    if inWriteQueue(j) & req[j].line = l & !req[j].stale then
      found := j;
    end;
  end;
  return found;
end;

-- older same-line DRAM reads that still block a write CAS
function warClear(r : ReqIdx) : boolean;
begin
  for j : ReqIdx do
    if j < r & liveRead(j) & req[j].line = req[r].line then
      if req[j].phase = RdWaitIssue then
        return false;
      end;
      if WarAfterWindow & req[j].phase = RdIssued then
        return false;
      end;
    end;
  end;
  return true;
end;

function olderReadWaiting(r : ReqIdx) : boolean;
begin
  return exists j : ReqIdx do
    j < r & req[j].phase = RdWaitIssue & req[j].line = req[r].line
  end;
end;

function forwardPending(r : ReqIdx) : boolean;
begin
  return exists j : ReqIdx do
    req[j].phase = RdWaitFwd & req[j].fwd = r
  end;
end;

function bitSet(mask : 0..MaskRange; i : HistIdx) : boolean;
begin
  return ((mask >> i) & 1) = 1;
end;

-- records issued since the last alert, so not lost
function replayed() : HistCnt;
begin
  if recovering then
    return replayNext;
  end;
  return histCount;
end;

procedure push(r : ReqIdx; c : Cmd);
begin
  assert histCount < HistDepth "history overflow";
  hist[histCount].req  := r;
  hist[histCount].cmd  := c;
  hist[histCount].lost := false;
  if c = CmdWr then
    hist[histCount].data := req[r].data;
  end;
  histCount := histCount + 1;
end;

procedure popHead();
begin
  for i : HistIdx do
    if i + 1 < histCount then
      hist[i] := hist[i + 1];
    end;
  end;
  histCount := histCount - 1;
  undefine hist[histCount];
  if recovering then
    assert replayNext > 0 "committed record not replayed";
    replayNext := replayNext - 1;
  end;
end;

function allDone() : boolean;
begin
  return nextReq = NumReq + 1 & !recovering & histCount = 0 &
         forall r : ReqIdx do
           req[r].phase = RdDone | req[r].phase = WrRetired
         end;
end;

-- ----------------------------------------------------------------------------
-- Start
-- ----------------------------------------------------------------------------

-- line 0 may start with an uncorrectable error
ruleset ue : boolean do
  startstate "reset"
    for r : ReqIdx do
      undefine req[r];
      req[r].phase := Free;
    end;
    nextReq := 1;
    for l : Line do
      mem[l].ver    := 0;
      mem[l].poison := (l = 0 & ue);
      newest[l]     := mem[l];
      for i : Id do
        lastRet[i][l] := 0;
      end;
    end;
    undefine hist;
    histCount  := 0;
    recovering := false;
    replayNext := 0;
    alertsLeft := NumAlert;
  end;
end;

-- ----------------------------------------------------------------------------
-- Insertion
-- ----------------------------------------------------------------------------

ruleset k : Kind; l : Line; i : Id do
  rule "insert"
    nextReq <= NumReq & (k = KindRead | i = 0)
  ==>
  var r : ReqIdx;
      hit : ReqRef;
  begin
    r   := nextReq;
    hit := newestEntry(l);
    nextReq := nextReq + 1;

    req[r].kind := k;
    req[r].line := l;
    if isWrite(k) then
      req[r].stale := false;
      if hit != 0 & SupersedeOnInsert then
        req[hit].stale := true;
      end;
    end;

    switch k
    case KindRead:
      req[r].id     := i;
      req[r].expect := newest[l];
      req[r].fwd    := hit;
      if hit = 0 then
        req[r].phase := RdWaitIssue;
      else
        req[r].phase := RdWaitFwd;
      end;

    case KindFull:
      req[r].pred        := hit;
      req[r].data.ver    := r;
      req[r].data.poison := false;
      req[r].phase       := WrFull;
      newest[l]          := req[r].data;

    case KindPartial:
      req[r].pred   := hit;
      req[r].expect := newest[l];
      req[r].phase  := WrNeedRmw;
      newest[l].ver := r;

    case KindScrub:
      req[r].pred   := hit;
      req[r].expect := newest[l];
      req[r].phase  := WrNeedRmw;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Queue commands
-- ----------------------------------------------------------------------------

ruleset r : ReqIdx do

  rule "read CAS"
    !recovering & req[r].phase = RdWaitIssue & !olderReadWaiting(r)
  ==>
  begin
    push(r, CmdRd);
    req[r].phase := RdIssued;
  end;

  rule "forward"
    req[r].phase = RdWaitFwd &
    (req[req[r].fwd].phase = WrFull | req[req[r].fwd].phase = WrCasIssued |
     req[req[r].fwd].phase = WrCommitted)
  ==>
  begin
    req[r].data  := req[req[r].fwd].data;
    req[r].phase := RdReady;
  end;

  rule "RMW read"
    !recovering & req[r].phase = WrNeedRmw & casIssued(req[r].pred)
  ==>
  begin
    push(r, CmdRmw);
    req[r].phase := WrRmwIssued;
  end;

  rule "merge"
    req[r].phase = WrRmwDone
  ==>
  begin
    assert req[r].data = req[r].expect "RMW old line misses an older write";
    if req[r].kind = KindPartial then
      req[r].data.ver := r;
    end;
    req[r].phase := WrFull;
  end;

  rule "write CAS"
    !recovering & req[r].phase = WrFull & casIssued(req[r].pred) & warClear(r)
  ==>
  begin
    push(r, CmdWr);
    req[r].phase := WrCasIssued;
  end;

  rule "retire"
    req[r].phase = WrCommitted & !forwardPending(r)
  ==>
  begin
    undefine req[r];
    req[r].phase := WrRetired;
  end;

  rule "R to master"
    req[r].phase = RdReady &
    forall j : ReqIdx do
      !(j < r & liveRead(j) & req[j].id = req[r].id)
    end
  ==>
  begin
    assert req[r].data = req[r].expect "read returned a line it may not see";
    assert lastRet[req[r].id][req[r].line] <= req[r].data.ver
      "same-ID reads went backwards";
    lastRet[req[r].id][req[r].line] := req[r].data.ver;
    undefine req[r];
    req[r].phase := RdDone;
  end;

end;

-- ----------------------------------------------------------------------------
-- Window and DRAM
-- ----------------------------------------------------------------------------

-- The oldest record leaves the window, so it was executed at its latest issue.
rule "record leaves window"
  histCount > 0 & !hist[0].lost
==>
var r : ReqIdx;
begin
  r := hist[0].req;
  switch hist[0].cmd
  case CmdRd:
    if req[r].phase != RdIssued then
      error "read data for a request that expects none";
    end;
    req[r].data  := mem[req[r].line];
    req[r].phase := RdReady;

  case CmdRmw:
    if req[r].phase != WrRmwIssued then
      error "RMW data for a request that expects none";
    end;
    req[r].data  := mem[req[r].line];
    req[r].phase := WrRmwDone;

  case CmdWr:
    if req[r].phase != WrCasIssued then
      error "write CAS completes for a request not waiting on it";
    end;
    mem[req[r].line] := hist[0].data;
    req[r].phase     := WrCommitted;
  end;
  popHead();
end;

-- Record f fails parity. The DRAM ignores it and every later record, and
-- executes any subset of the earlier ones still inside the window.
ruleset f : HistIdx; mask : 0..MaskRange do
  rule "alert"
    alertsLeft > 0 & f < replayed() & (mask >> f) = 0
  ==>
  begin
    for i : HistIdx do
      if i < f & bitSet(mask, i) & hist[i].cmd = CmdWr then
        mem[req[hist[i].req].line] := hist[i].data;
      end;
    end;
    for i : HistIdx do
      if i < histCount then
        hist[i].lost := true;
      end;
    end;
    alertsLeft := alertsLeft - 1;
    recovering := true;
    replayNext := 0;
  end;
end;

rule "replay"
  recovering & replayNext < histCount
==>
var r : ReqIdx;
begin
  r := hist[replayNext].req;
  assert hist[replayNext].lost "replaying a record that is not lost";
  if hist[replayNext].cmd = CmdWr then
    assert hist[replayNext].data = req[r].data "WDB word changed under a lost write";
  end;
  hist[replayNext].lost := false;
  replayNext := replayNext + 1;
end;

rule "recovery done"
  recovering & replayNext = histCount
==>
begin
  recovering := false;
  replayNext := 0;
end;

rule "idle"
  allDone()
==>
begin
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "line without queued writes holds the newest write"
  forall l : Line do
    (forall r : ReqIdx do
       !(inWriteQueue(r) & req[r].line = l)
     end) -> mem[l] = newest[l]
  end;

invariant "forward source stays queued"
  forall r : ReqIdx do
    req[r].phase = RdWaitFwd -> inWriteQueue(req[r].fwd)
  end;

liveness "every request completes"
  allDone();
