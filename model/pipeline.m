-- ============================================================================
-- pipeline.m
-- Queue, WDB, merge and replay tables, cycle by cycle
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes and switches
-- ----------------------------------------------------------------------------

const
  NumReq      : 3;
  NumLine     : 2;
  NumRq       : 2;
  NumWq       : 2;
  MergeDepth  : 1;
  Window      : 3;   -- cycles a record stays inside the replay window
  HistDepth   : 3;
  NumAlert    : 1;
  AlertSel    : 7;   -- failing record and executed subset, see alertFail

  -- Case O2, as in the message-level model
  WarAfterWindow : true;

  -- Case P1: the read-queue CAM of a new write drops a read whose CAS
  -- leaves the window, and frees its slot, in the same cycle.
  WarCamSeesFrees : true;

  -- Case P2: a chain link is dropped when the older entry's write CAS is
  -- picked, and the CAM of a new write ignores an entry whose CAS is picked
  -- in the same cycle.
  LinkClearOnCas : true;

  -- Case P3: the second retire step frees the slot only if no forward
  -- registered a hit on it in the meantime.
  FreeChecksPins : true;

type
  ReqIdx   : 1..NumReq;
  ReqRef   : 0..NumReq;
  Version  : 0..NumReq;
  Line     : 0..NumLine-1;
  RqIdx    : 0..NumRq-1;
  WqIdx    : 0..NumWq-1;
  WqRef    : 0..NumWq;          -- slot + 1, 0 is none
  HistIdx  : 0..HistDepth-1;
  HistCnt  : 0..HistDepth;
  Age      : 0..Window;
  RqMask   : 0..3;              -- one bit per read-queue slot

  ReadIn   : 0..NumLine;        -- 0 none, l+1 read of line l
  WriteIn  : 0..3*NumLine;      -- 0 none, then kind-major per line
  PickSel  : 0..NumRq+NumWq;    -- 0 none, then read slots, then write slots

  Kind : enum { KindRead, KindFull, KindPartial, KindScrub };

  RqState : enum { RqFree, RqNew, RqWait, RqFwd, RqIssued };
  WqState : enum { WqFree, WqNew, WqLive, WqRetiring };
  ReqState: enum { ReqNone, ReqLive, ReqReady, ReqDone };
  Cmd     : enum { CmdRd, CmdRmw, CmdWr };
  Recovery: enum { RecNormal, RecPrea, RecReplay };

  LineData : record
    ver    : Version;
    poison : boolean;
  end;

  Request : record
    state  : ReqState;
    kind   : Kind;
    line   : Line;
    expect : LineData;
    data   : LineData;
  end;

  RqEntry : record
    state   : RqState;
    req     : ReqIdx;
    line    : Line;
    fwd     : WqRef;     -- 0 for a DRAM read
    fwdReq  : ReqIdx;    -- owner of the slot at the hit, for the table check
  end;

  WqEntry : record
    state     : WqState;
    req       : ReqIdx;
    line      : Line;
    kind      : Kind;
    inCam     : boolean;
    stale     : boolean;
    full      : boolean;
    pred      : WqRef;
    predReq   : ReqIdx;
    warMask   : RqMask;
    rmwIssued : boolean;
    casIssued : boolean;
  end;

  HistEntry : record
    cmd    : Cmd;
    slot   : 0..1;       -- read-queue slot for CmdRd, write-queue slot otherwise
    req    : ReqIdx;
    age    : Age;
    lost   : boolean;
    data   : LineData;
  end;

  WqTable : array [WqIdx] of WqEntry;

  Fetch : record
    valid  : boolean;
    isFwd  : boolean;
    slot   : WqIdx;
    req    : ReqIdx;     -- owner of the WDB word
    rq     : RqIdx;
    hist   : HistIdx;
  end;

  MergeEntry : record
    valid  : boolean;
    slot   : WqIdx;
    req    : ReqIdx;
    data   : LineData;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------

var
  req        : array [ReqIdx] of Request;
  nextReq    : 1..NumReq+1;
  rq         : array [RqIdx] of RqEntry;
  wq         : array [WqIdx] of WqEntry;
  wdb        : array [WqIdx] of LineData;
  hist       : array [HistIdx] of HistEntry;
  histCount  : HistCnt;
  fetch      : Fetch;
  merge      : MergeEntry;   -- merge FIFO, one deep
  writeback  : MergeEntry;   -- merged line on its way to the WDB
  mem        : array [Line] of LineData;
  writeMode  : boolean;
  recovery   : Recovery;
  alertsLeft : 0..NumAlert;
  newest     : array [Line] of LineData;
  lastRet    : array [Line] of Version;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function bit(mask : RqMask; i : RqIdx) : boolean;
begin
  return ((mask >> i) & 1) = 1;
end;

function wqBusy(j : WqIdx) : boolean;
begin
  return wq[j].state != WqFree;
end;

function freeRq() : ReqRef;    -- slot + 1
begin
  for i : RqIdx do
    if rq[i].state = RqFree then
      return i + 1;
    end;
  end;
  return 0;
end;

function freeWq() : WqRef;
begin
  for j : WqIdx do
    if wq[j].state = WqFree then
      return j + 1;
    end;
  end;
  return 0;
end;

function wqCount() : 0..NumWq;
var n : 0..NumWq;
begin
  n := 0;
  for j : WqIdx do
    if wqBusy(j) then
      n := n + 1;
    end;
  end;
  return n;
end;

-- newest older same-line entry that the CAM matches
function camHit(t : WqTable; l : Line; r : ReqIdx) : WqRef;
var hit : WqRef;
    best : ReqRef;
begin
  hit  := 0;
  best := 0;
  for j : WqIdx do
    if t[j].state = WqLive | t[j].state = WqNew then
      if t[j].inCam & !t[j].stale & t[j].line = l & t[j].req < r &
         t[j].req > best then
        hit  := j + 1;
        best := t[j].req;
      end;
    end;
  end;
  return hit;
end;

function rmwInFlight() : HistCnt;
var n : HistCnt;
begin
  n := 0;
  for h : HistIdx do
    if h < histCount then
      if hist[h].cmd = CmdRmw then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function mergeCredit() : boolean;
begin
  return rmwInFlight() + (merge.valid ? 1 : 0) < MergeDepth;
end;

function histHasWrite(j : WqIdx) : boolean;
begin
  return exists h : HistIdx do
    h < histCount & hist[h].cmd != CmdRd & hist[h].slot = j
  end;
end;

function forwardPins(j : WqIdx) : boolean;
begin
  return (exists i : RqIdx do rq[i].state = RqFwd & rq[i].fwd = j + 1 end) |
         (fetch.valid & fetch.slot = j);
end;

function predClear(j : WqIdx) : boolean;
begin
  if wq[j].pred = 0 then
    return true;
  end;
  assert wqBusy(wq[j].pred - 1) "chain link points at a freed slot";
  return wq[wq[j].pred - 1].casIssued;
end;

function readEligible(i : RqIdx) : boolean;
begin
  switch rq[i].state
  case RqWait:
    -- same-line DRAM reads issue in insertion order
    return !exists k : RqIdx do
      rq[k].state = RqWait & rq[k].line = rq[i].line & rq[k].req < rq[i].req
    end;
  case RqFwd:
    return wq[rq[i].fwd - 1].full;
  else
    return false;
  end;
end;

function rmwEligible(j : WqIdx) : boolean;
begin
  return wq[j].state = WqLive & !wq[j].full & !wq[j].rmwIssued &
         predClear(j) & mergeCredit();
end;

function casEligible(j : WqIdx) : boolean;
begin
  return wq[j].state = WqLive & wq[j].full & !wq[j].casIssued &
         predClear(j) & wq[j].warMask = 0;
end;

function anyReadClass() : boolean;
begin
  return (exists i : RqIdx do readEligible(i) end) |
         (exists j : WqIdx do rmwEligible(j) end);
end;

function anyWriteClass() : boolean;
begin
  return exists j : WqIdx do casEligible(j) end;
end;

-- a read waiting on a write lends it its class
function writeInherits() : boolean;
begin
  return exists i : RqIdx do rq[i].state = RqFwd end;
end;

function pickOk(p : PickSel) : boolean;
begin
  if p = 0 then
    return true;
  end;
  if recovery != RecNormal then
    return false;
  end;
  if p <= NumRq then
    return !writeMode & readEligible(p - 1);
  end;
  if writeMode then
    return casEligible(p - NumRq - 1);
  end;
  return rmwEligible(p - NumRq - 1);
end;

-- alert selector: 0 none, 1 record 0 fails, 2..3 record 1 fails with record 0
-- executed or not, 4..7 record 2 fails with any subset of records 0 and 1
function alertFail(a : 0..AlertSel) : HistIdx;
begin
  if a >= 4 then return 2; end;
  if a >= 2 then return 1; end;
  return 0;
end;

function alertExec(a : 0..AlertSel; h : HistIdx) : boolean;
var m : 0..3;
begin
  if a >= 4 then
    m := a - 4;
  elsif a >= 2 then
    m := a - 2;
  else
    m := 0;
  end;
  return h < alertFail(a) & ((m >> h) & 1) = 1;
end;

function alertOk(a : 0..AlertSel) : boolean;
begin
  if a = 0 then
    return true;
  end;
  return alertsLeft > 0 & recovery = RecNormal & alertFail(a) < histCount;
end;

function allDone() : boolean;
begin
  return nextReq = NumReq + 1 & histCount = 0 & !fetch.valid &
         !merge.valid & !writeback.valid & recovery = RecNormal &
         (forall i : RqIdx do rq[i].state = RqFree end) &
         (forall j : WqIdx do wq[j].state = WqFree end) &
         (forall r : ReqIdx do
            req[r].state = ReqDone | req[r].kind != KindRead
          end);
end;

procedure dropHead();
begin
  for h : HistIdx do
    if h + 1 < histCount then
      hist[h] := hist[h + 1];
    end;
  end;
  histCount := histCount - 1;
  undefine hist[histCount];
  if fetch.valid & !fetch.isFwd then
    assert fetch.hist > 0 "record left the window before its data";
    fetch.hist := fetch.hist - 1;
  end;
end;

procedure pushHist(c : Cmd; s : 0..1; r : ReqIdx);
begin
  assert histCount < HistDepth "history overflow";
  hist[histCount].cmd  := c;
  hist[histCount].slot := s;
  hist[histCount].req  := r;
  hist[histCount].age  := 0;
  hist[histCount].lost := false;
  histCount := histCount + 1;
end;

-- ----------------------------------------------------------------------------
-- Reset
-- ----------------------------------------------------------------------------

startstate "reset"
  for r : ReqIdx do
    undefine req[r];
    req[r].state := ReqNone;
  end;
  nextReq := 1;
  for i : RqIdx do
    undefine rq[i];
    rq[i].state := RqFree;
  end;
  for j : WqIdx do
    undefine wq[j];
    wq[j].state := WqFree;
  end;
  undefine wdb;
  undefine hist;
  histCount := 0;
  undefine fetch;
  fetch.valid := false;
  undefine merge;
  merge.valid := false;
  undefine writeback;
  writeback.valid := false;
  for l : Line do
    mem[l].ver    := 0;
    mem[l].poison := (l = 0);
    newest[l]     := mem[l];
    lastRet[l]    := 0;
  end;
  writeMode  := false;
  recovery   := RecNormal;
  alertsLeft := NumAlert;
end;

-- ----------------------------------------------------------------------------
-- One controller cycle
-- ----------------------------------------------------------------------------

ruleset ri : ReadIn; wi : WriteIn; p : PickSel; a : 0..AlertSel do
  rule "cycle"
    (wi = 0 | (nextReq <= NumReq & freeWq() != 0 & !writeback.valid)) &
    (ri = 0 | (nextReq + (wi = 0 ? 0 : 1) <= NumReq & freeRq() != 0)) &
    (a = 0 | p = 0) & alertOk(a) & pickOk(p)
  ==>
  var preWq    : WqTable;
      preRq    : array [RqIdx] of RqEntry;
      preWdb   : array [WqIdx] of LineData;
      preWb    : MergeEntry;
      preFetch : Fetch;
      preMerge : MergeEntry;
      leave    : array [WqIdx] of boolean;
      release  : array [WqIdx] of boolean;
      wqSlot   : WqRef;
      rqSlot   : ReqRef;
      hit      : WqRef;
      r        : ReqIdx;
      j        : WqIdx;
      l        : Line;
      k        : Kind;
      h        : HistCnt;
      oldest   : ReqRef;
  begin
    preWq    := wq;
    preRq    := rq;
    preWdb   := wdb;
    preWb    := writeback;
    preFetch := fetch;
    preMerge := merge;
    wqSlot   := freeWq();
    rqSlot   := freeRq();

    -- retire decisions from registered state
    for e : WqIdx do
      leave[e]   := preWq[e].state = WqLive & preWq[e].casIssued &
                    !histHasWrite(e) & !forwardPins(e) &
                    !(preMerge.valid & preMerge.slot = e) &
                    !(preWb.valid & preWb.slot = e);
      release[e] := preWq[e].state = WqRetiring &
                    (!FreeChecksPins | !forwardPins(e));
    end;

    -- WDB write port: a merged line goes back as a full line
    if preWb.valid then
      j := preWb.slot;
      if !(wqBusy(j) & wq[j].req = preWb.req & !wq[j].full) then
        error "merge writeback for a slot that does not expect it";
      end;
      wdb[j]      := preWb.data;
      wq[j].full  := true;
      undefine writeback;
      writeback.valid := false;
    end;

    -- WDB read port: a write fetch or forward wins, else the merge FIFO
    if preFetch.valid then
      j := preFetch.slot;
      if preFetch.isFwd then
        if rq[preFetch.rq].state != RqIssued then
          error "forward data for a read that does not expect it";
        end;
        r := rq[preFetch.rq].req;
        req[r].data  := preWdb[j];
        req[r].state := ReqReady;
        undefine rq[preFetch.rq];
        rq[preFetch.rq].state := RqFree;
      else
        h := preFetch.hist;
        if !isundefined(hist[h].data.ver) then
          assert hist[h].data = preWdb[j] "WDB word changed under a lost write";
        end;
        hist[h].data := preWdb[j];
      end;
      undefine fetch;
      fetch.valid := false;
    elsif preMerge.valid then
      j := preMerge.slot;
      if !(wqBusy(j) & wq[j].req = preMerge.req & !wq[j].full) then
        error "merge for a slot that does not expect it";
      end;
      assert preMerge.data = req[preMerge.req].expect
        "RMW old line misses an older write";
      writeback := preMerge;
      if wq[j].kind = KindPartial then
        writeback.data.ver := preMerge.req;
      end;
      undefine merge;
      merge.valid := false;
    end;

    -- alert: halt, mark the window lost, keep what the DRAM executed
    if a != 0 then
      for e : HistIdx do
        if e < histCount then
          if alertExec(a, e) & hist[e].cmd = CmdWr then
            mem[req[hist[e].req].line] := hist[e].data;
          end;
          hist[e].lost := true;
        end;
      end;
      alertsLeft := alertsLeft - 1;
      recovery   := RecPrea;
    end;

    -- window: age records, the oldest leaves executed
    for e : HistIdx do
      if e < histCount then
        if !hist[e].lost then
          hist[e].age := hist[e].age + 1;
        end;
      end;
    end;
    while histCount > 0 & !hist[0].lost & hist[0].age = Window do
      r := hist[0].req;
      l := req[r].line;
      switch hist[0].cmd
      case CmdRd:
        j := hist[0].slot;
        if !(rq[j].state = RqIssued & rq[j].req = r) then
          error "read data for a slot that does not expect it";
        end;
        req[r].data  := mem[l];
        req[r].state := ReqReady;
        undefine rq[j];
        rq[j].state := RqFree;
        for e : WqIdx do
          if wq[e].state = WqLive | wq[e].state = WqRetiring then
            if bit(wq[e].warMask, j) then
              wq[e].warMask := wq[e].warMask - (j = 0 ? 1 : 2);
            end;
          end;
        end;
      case CmdRmw:
        assert !merge.valid "merge FIFO overflow";
        merge.valid := true;
        merge.slot  := hist[0].slot;
        merge.req   := r;
        merge.data  := mem[l];
      case CmdWr:
        assert !isundefined(hist[0].data.ver) "write left the window without data";
        mem[l] := hist[0].data;
      end;
      dropHead();
    end;

    -- recovery: PREA, then one lost record per cycle in original order
    if a = 0 then
      switch recovery
      case RecPrea:
        recovery := RecReplay;
      case RecReplay:
        h := histCount;
        for e : HistIdx do
          if e < histCount & h = histCount then
            if hist[e].lost then
              h := e;
            end;
          end;
        end;
        if h = histCount then
          recovery := RecNormal;
        else
          hist[h].lost := false;
          hist[h].age  := 0;
          if hist[h].cmd = CmdWr then
            assert !fetch.valid "fetch port busy during replay";
            fetch.valid := true;
            fetch.isFwd := false;
            fetch.slot  := hist[h].slot;
            fetch.req   := hist[h].req;
            fetch.hist  := h;
          end;
        end;
      else
      end;
    end;

    -- retire, two steps
    for e : WqIdx do
      if release[e] then
        undefine wq[e];
        wq[e].state := WqFree;
        undefine wdb[e];
      elsif leave[e] then
        wq[e].state := WqRetiring;
        wq[e].inCam := false;
      end;
    end;

    -- CAM of last cycle's insertions, against registered state
    for e : RqIdx do
      if preRq[e].state = RqNew then
        hit := camHit(preWq, preRq[e].line, preRq[e].req);
        if hit = 0 then
          rq[e].state := RqWait;
          rq[e].fwd   := 0;
        else
          rq[e].state  := RqFwd;
          rq[e].fwd    := hit;
          rq[e].fwdReq := preWq[hit - 1].req;
        end;
      end;
    end;
    for e : WqIdx do
      if preWq[e].state = WqNew then
        wq[e].state   := WqLive;
        wq[e].warMask := 0;
        for i : RqIdx do
          if (preRq[i].state = RqWait | preRq[i].state = RqIssued) &
             preRq[i].fwd = 0 &
             !(WarCamSeesFrees & rq[i].state = RqFree) &
             preRq[i].line = preWq[e].line & preRq[i].req < preWq[e].req then
            wq[e].warMask := wq[e].warMask + (i = 0 ? 1 : 2);
          end;
        end;
        hit := camHit(preWq, preWq[e].line, preWq[e].req);
        if hit != 0 then
          wq[hit - 1].stale := true;
          if LinkClearOnCas &
             (preWq[hit - 1].casIssued | writeMode & p = NumRq + hit) then
            hit := 0;
          end;
        end;
        wq[e].pred := hit;
        if hit != 0 then
          wq[e].predReq := preWq[hit - 1].req;
        end;
      end;
    end;

    -- issue
    if p != 0 & p <= NumRq then
      j := p - 1;
      if preRq[j].state = RqWait then
        pushHist(CmdRd, j, preRq[j].req);
        if !WarAfterWindow then
          for e : WqIdx do
            if wq[e].state = WqLive | wq[e].state = WqRetiring then
              if bit(wq[e].warMask, j) then
                wq[e].warMask := wq[e].warMask - (j = 0 ? 1 : 2);
              end;
            end;
          end;
        end;
      else
        fetch.valid := true;
        fetch.isFwd := true;
        fetch.slot  := preRq[j].fwd - 1;
        fetch.req   := preRq[j].fwdReq;
        fetch.rq    := j;
      end;
      rq[j].state := RqIssued;
    elsif p > NumRq then
      j := p - NumRq - 1;
      if writeMode then
        pushHist(CmdWr, j, preWq[j].req);
        fetch.valid := true;
        fetch.isFwd := false;
        fetch.slot  := j;
        fetch.req   := preWq[j].req;
        fetch.hist  := histCount - 1;
        wq[j].casIssued := true;
        if LinkClearOnCas then
          for e : WqIdx do
            if wqBusy(e) then
              if wq[e].pred = j + 1 then
                wq[e].pred := 0;
                undefine wq[e].predReq;
              end;
            end;
          end;
        end;
      else
        pushHist(CmdRmw, j, preWq[j].req);
        wq[j].rmwIssued := true;
      end;
    end;

    -- insertion, the write is the older of the two
    if wi != 0 then
      r := nextReq;
      nextReq := nextReq + 1;
      j := wqSlot - 1;
      l := (wi - 1) % NumLine;
      switch (wi - 1) / NumLine
      case 0: k := KindFull;
      case 1: k := KindPartial;
      else    k := KindScrub;
      end;
      req[r].state  := ReqLive;
      req[r].kind   := k;
      req[r].line   := l;
      req[r].expect := newest[l];
      wq[j].state     := WqNew;
      wq[j].req       := r;
      wq[j].line      := l;
      wq[j].kind      := k;
      wq[j].inCam     := true;
      wq[j].stale     := false;
      wq[j].full      := (k = KindFull);
      wq[j].rmwIssued := false;
      wq[j].casIssued := false;
      switch k
      case KindFull:
        wdb[j].ver    := r;
        wdb[j].poison := false;
        newest[l]     := wdb[j];
      case KindPartial:
        newest[l].ver := r;
      else
      end;
    end;
    if ri != 0 then
      r := nextReq;
      nextReq := nextReq + 1;
      j := rqSlot - 1;
      req[r].state  := ReqLive;
      req[r].kind   := KindRead;
      req[r].line   := ri - 1;
      req[r].expect := newest[ri - 1];
      rq[j].state   := RqNew;
      rq[j].req     := r;
      rq[j].line    := ri - 1;
    end;

    -- R channel, one read per cycle in AXI order
    oldest := 0;
    for e : ReqIdx do
      if oldest = 0 & req[e].state != ReqNone & req[e].state != ReqDone then
        if req[e].kind = KindRead then
          oldest := e;
        end;
      end;
    end;
    if oldest != 0 then
      if req[oldest].state = ReqReady then
        assert req[oldest].data = req[oldest].expect
          "read returned a line it may not see";
        assert lastRet[req[oldest].line] <= req[oldest].data.ver
          "same-ID reads went backwards";
        lastRet[req[oldest].line] := req[oldest].data.ver;
        req[oldest].state := ReqDone;
        undefine req[oldest].data;
        undefine req[oldest].expect;
      end;
    end;

    -- mode for the next cycle
    if writeMode then
      writeMode := anyWriteClass();
    else
      writeMode := anyWriteClass() &
                   (wqCount() = NumWq | !anyReadClass() | writeInherits());
    end;
  end;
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
    (forall e : WqIdx do !(wqBusy(e) & wq[e].line = l) end) -> mem[l] = newest[l]
  end;

invariant "forward hit points at its own write"
  forall i : RqIdx do
    rq[i].state = RqFwd ->
      (wqBusy(rq[i].fwd - 1) & wq[rq[i].fwd - 1].req = rq[i].fwdReq)
  end;

invariant "chain link points at its own write"
  forall e : WqIdx do
    (wqBusy(e) & wq[e].state != WqNew) -> (wq[e].pred = 0 |
      (wqBusy(wq[e].pred - 1) & wq[wq[e].pred - 1].req = wq[e].predReq))
  end;

invariant "read-after-write mask points at older reads"
  forall e : WqIdx do
    wq[e].state = WqLive ->
      forall i : RqIdx do
        bit(wq[e].warMask, i) ->
          ((rq[i].state = RqWait | rq[i].state = RqIssued) & rq[i].fwd = 0 &
           rq[i].line = wq[e].line & rq[i].req < wq[e].req)
      end
  end;

invariant "fetch reads the word of its own write"
  fetch.valid -> (wqBusy(fetch.slot) & wq[fetch.slot].req = fetch.req);

invariant "merge targets its own write"
  (merge.valid -> (wqBusy(merge.slot) & wq[merge.slot].req = merge.req)) &
  (writeback.valid -> (wqBusy(writeback.slot) & wq[writeback.slot].req = writeback.req));

invariant "history records point at their own entries"
  forall h : HistIdx do
    h < histCount ->
      (hist[h].cmd = CmdRd ->
         (rq[hist[h].slot].state = RqIssued & rq[hist[h].slot].req = hist[h].req)) &
      (hist[h].cmd != CmdRd ->
         (wqBusy(hist[h].slot) & wq[hist[h].slot].req = hist[h].req))
  end;

liveness "every request completes"
  allDone();
