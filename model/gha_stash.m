-- Galago-HA cache stashing: three caches, two lines, one directory way

const
  NUM_CACHES: 3;
  NUM_LINES: 2;
  NUM_WAYS: 1;

  -- Line 0 takes every request. Line 1 is only read and evicted, one request
  -- at a time, enough to hold the way that a stash must recall and to recall
  -- line 0 in turn.
  STASH_LINE: 0;
  QUEUE_DEPTH: 5;
  MAX_ACKS: 2;

  -- Requests open at once over all caches. A stash outlives its request,
  -- because the writer's Comp and the Comp of a StashOnce do not wait for T,
  -- so a stash counts as open until its tracker ends.
  MAX_OPEN: 2;

type
  Cache: scalarset(NUM_CACHES);
  Line: 0..NUM_LINES-1;
  Way: 0..NUM_WAYS-1;
  WaySearch: 0..NUM_WAYS;
  QueueIndex: 0..QUEUE_DEPTH-1;
  QueueCount: 0..QUEUE_DEPTH;
  AckCount: 0..MAX_ACKS;

  -- One modelled byte of the line. Every write stores the value that the
  -- line did not hold when the write was sent.
  Data: scalarset(2);

  CacheState: enum { I, S, E, O, M };

  ReqOp: enum { NoReq, ReadShared, ReadUnique, Upgrade, WriteBack, Evict,
                WriteUniqueFull, WriteUniquePtl, StashOnceShared, StashOnceUnique };

  SnpOp: enum { NoSnp, SnpFwdShared, SnpFwdUnique, SnpInv, SnpCleanInv,
                SnpStashShared, SnpStashUnique };

  HomeOp: enum { NoRsp, Comp, CompData };

  -- StashHeld: the stash snoop waits for T's answer to the write's own snoop.
  StashPhase: enum { NoStash, StashHeld, StashSent, StashPulled, StashDataSent,
                     StashDone };

  -- Fields that the current op does not use are kept undefined.
  CacheLine: record
    st: CacheState;
    val: Data;
    op: ReqOp;
    gotComp: boolean;
    gotData: boolean;
    ackCnt: AckCount;
    acks: AckCount;
    grant: CacheState;
    dval: Data;
    wval: Data;
    strobe: boolean;
    bufVal: Data;
    bufDone: boolean;
    pull: boolean;
  end;

  SnpMsg: record
    op: SnpOp;
    toReq: boolean;
    req: Cache;
  end;

  -- SnpResp and its SnpRespData travel as one message, and so does
  -- SnpRespPull.
  RspMsg: record
    valid: boolean;
    kept: CacheState;
    data: boolean;
    val: Data;
    pass: boolean;
    pull: boolean;
  end;

  HomeMsg: record
    op: HomeOp;
    fwd: boolean;
    grant: CacheState;
    ackCnt: AckCount;
    val: Data;
    stash: boolean;
  end;

  FwdMsg: record
    valid: boolean;
    grant: CacheState;
    val: Data;
  end;

  ReqMsg: record
    op: ReqOp;
    target: Cache;
  end;

  DirEntry: record
    valid: boolean;
    tag: Line;
    pres: array[Cache] of boolean;
    ownerValid: boolean;
    owner: Cache;
    resv: boolean;
  end;

  QueueKind: enum { QReq, QRecall };

  QueueEntry: record
    kind: QueueKind;
    who: Cache;
    op: ReqOp;
    target: Cache;
    ahead: QueueCount;
    way: Way;
    miss: Line;
  end;

  LineQueue: record
    len: QueueCount;
    e: array[QueueIndex] of QueueEntry;
  end;

  Tracker: record
    busy: boolean;
    recall: boolean;
    op: ReqOp;
    req: Cache;
    way: Way;
    rsp: array[Cache] of boolean;
    dGot: boolean;
    dVal: Data;
    x: Cache;
    xKept: CacheState;
    xPass: boolean;
    final: boolean;
    ackWait: boolean;
    recWait: boolean;
    held: Data;

    -- write: requester's byte, merged line, memory read and write
    wrStrobe: boolean;
    wrVal: Data;
    ordered: boolean;
    lineVal: Data;
    rdWait: boolean;
    rdGot: boolean;
    rdVal: Data;
    wrWait: boolean;

    -- stash, and whether its request has been answered
    stash: boolean;
    closed: boolean;
    target: Cache;
    phase: StashPhase;
    pulled: boolean;
    grant: CacheState;
  end;

var
  cache: array[Cache] of array[Line] of CacheLine;
  reqCh: array[Cache] of array[Line] of ReqMsg;
  snpCh: array[Cache] of array[Line] of SnpMsg;
  rspCh: array[Cache] of array[Line] of RspMsg;
  ackCh: array[Cache] of array[Line] of boolean;
  homeCh: array[Cache] of array[Line] of HomeMsg;
  fwdCh: array[Cache] of array[Line] of FwdMsg;
  invCh: array[Cache] of array[Line] of AckCount;
  dir: array[Way] of DirEntry;
  mem: array[Line] of Data;
  rdBusy: array[Line] of boolean;
  wrBusy: array[Line] of boolean;
  wrData: array[Line] of Data;
  queue: array[Line] of LineQueue;
  trk: array[Line] of Tracker;
  lastWrite: array[Line] of Data;

-- helpers

function CanIssue(): boolean;
var n: 0..NUM_CACHES*NUM_LINES+NUM_LINES;
begin
  n := 0;
  for c: Cache do
    for a: Line do
      if cache[c][a].op != NoReq then
        n := n + 1;
      endif;
    endfor;
  endfor;
  for a: Line do
    if trk[a].busy then
      if trk[a].stash & trk[a].closed then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n < MAX_OPEN;
end;

function CanIssueOn(a: Line): boolean;
begin
  return CanIssue()
         & (a = STASH_LINE | forall c: Cache do cache[c][a].op = NoReq endforall);
end;

-- From its pull until its CompAck a target sends no request for the line.
function Idle(c: Cache; a: Line): boolean;
begin
  return cache[c][a].op = NoReq & !cache[c][a].pull;
end;

-- Requester rule 8. A target without a buffer declines, and a decline is always
-- allowed, so only the copy and the requests are checked here.
function CanPull(c: Cache; a: Line): boolean;
begin
  return cache[c][a].st = I & cache[c][a].op = NoReq & !cache[c][a].pull;
end;

function IsRead(op: ReqOp): boolean;
begin
  return op = ReadShared | op = ReadUnique | op = Upgrade;
end;

function IsWrite(op: ReqOp): boolean;
begin
  return op = WriteUniqueFull | op = WriteUniquePtl;
end;

function IsStashOnce(op: ReqOp): boolean;
begin
  return op = StashOnceShared | op = StashOnceUnique;
end;

function FindWay(a: Line): WaySearch;
begin
  for w: Way do
    if dir[w].valid then
      if dir[w].tag = a then
        return w;
      endif;
    endif;
  endfor;
  return NUM_WAYS;
end;

function IsOwner(w: Way; c: Cache): boolean;
begin
  if dir[w].ownerValid then
    return dir[w].owner = c;
  endif;
  return false;
end;

function FreeWay(): WaySearch;
begin
  for w: Way do
    if !dir[w].valid & !dir[w].resv then
      return w;
    endif;
  endfor;
  return NUM_WAYS;
end;

-- Victim choice prefers a line with no live tracker.
function VictimWay(): WaySearch;
var pick: WaySearch;
begin
  pick := NUM_WAYS;
  for w: Way do
    if dir[w].valid & !dir[w].resv then
      if queue[dir[w].tag].len = 0 then
        return w;
      endif;
      pick := w;
    endif;
  endfor;
  return pick;
end;

function MemIdle(a: Line): boolean;
begin
  return !rdBusy[a] & !wrBusy[a];
end;

function OwnAnswersIn(a: Line): boolean;
begin
  return forall c: Cache do !trk[a].rsp[c] endforall;
end;

procedure ClearEntry(w: Way);
begin
  dir[w].valid := false;
  undefine dir[w].tag;
  undefine dir[w].pres;
  dir[w].ownerValid := false;
  undefine dir[w].owner;
end;

procedure ClearOwner(w: Way);
begin
  dir[w].ownerValid := false;
  undefine dir[w].owner;
end;

procedure FreeIfEmpty(w: Way);
begin
  if forall c: Cache do !dir[w].pres[c] endforall then
    ClearEntry(w);
  endif;
end;

procedure WriteOwned(w: Way; a: Line; r: Cache);
begin
  dir[w].valid := true;
  dir[w].tag := a;
  for c: Cache do
    dir[w].pres[c] := (c = r);
  endfor;
  dir[w].ownerValid := true;
  dir[w].owner := r;
end;

-- memory of the plain flows, read and written at once

procedure ReadAtOnce(a: Line; var v: Data);
begin
  assert MemIdle(a) "memory read while an access of the line is in flight";
  v := mem[a];
end;

procedure WriteAtOnce(a: Line; v: Data);
begin
  assert MemIdle(a) "memory write while an access of the line is in flight";
  mem[a] := v;
end;

-- home to cache

procedure SendSnoop(c: Cache; a: Line; op: SnpOp; toReq: boolean; r: Cache);
begin
  assert snpCh[c][a].op = NoSnp "two snoops for one line at one cache";
  snpCh[c][a].op := op;
  snpCh[c][a].toReq := toReq;
  snpCh[c][a].req := r;
end;

procedure HomeSnoop(a: Line; c: Cache; op: SnpOp);
begin
  assert snpCh[c][a].op = NoSnp "two snoops for one line at one cache";
  snpCh[c][a].op := op;
  snpCh[c][a].toReq := false;
  trk[a].rsp[c] := true;
end;

procedure ForwardSnoop(a: Line; x: Cache; op: SnpOp; r: Cache);
begin
  SendSnoop(x, a, op, false, r);
  trk[a].rsp[x] := true;
  trk[a].x := x;
end;

-- A job sends a target one snoop at most, and the home could not tell the
-- two answers apart.
procedure StashSnoop(a: Line);
var t: Cache;
begin
  t := trk[a].target;
  assert !trk[a].rsp[t] "stash snoop to a target that still owes an answer";
  assert snpCh[t][a].op = NoSnp "two snoops for one line at one cache";
  if trk[a].op = StashOnceShared then
    snpCh[t][a].op := SnpStashShared;
  else
    snpCh[t][a].op := SnpStashUnique;
  endif;
  snpCh[t][a].toReq := false;
  trk[a].phase := StashSent;
end;

procedure SendPlain(r: Cache; a: Line; op: HomeOp);
begin
  assert homeCh[r][a].op = NoRsp "two home responses for one line at one cache";
  homeCh[r][a].op := op;
  homeCh[r][a].stash := false;
end;

procedure SendComp(r: Cache; a: Line; fwd: boolean; n: AckCount);
begin
  SendPlain(r, a, Comp);
  homeCh[r][a].fwd := fwd;
  homeCh[r][a].ackCnt := n;
end;

procedure SendCompData(r: Cache; a: Line; g: CacheState; n: AckCount; v: Data);
begin
  SendPlain(r, a, CompData);
  homeCh[r][a].grant := g;
  homeCh[r][a].ackCnt := n;
  homeCh[r][a].val := v;
end;

-- cache to home and cache to cache

procedure SendResp(c: Cache; a: Line; kept: CacheState; pass: boolean);
begin
  assert !rspCh[c][a].valid "two snoop responses for one line from one cache";
  rspCh[c][a].valid := true;
  rspCh[c][a].kept := kept;
  rspCh[c][a].data := false;
  rspCh[c][a].pass := pass;
  rspCh[c][a].pull := false;
end;

procedure SendRespData(c: Cache; a: Line; kept: CacheState; v: Data);
begin
  assert !rspCh[c][a].valid "two snoop responses for one line from one cache";
  rspCh[c][a].valid := true;
  rspCh[c][a].kept := kept;
  rspCh[c][a].data := true;
  rspCh[c][a].val := v;
  rspCh[c][a].pass := false;
  rspCh[c][a].pull := false;
end;

procedure SendFwd(r: Cache; a: Line; g: CacheState; v: Data);
begin
  assert !fwdCh[r][a].valid "two FwdData messages for one line to one cache";
  fwdCh[r][a].valid := true;
  fwdCh[r][a].grant := g;
  fwdCh[r][a].val := v;
end;

procedure SendInvAck(r: Cache; a: Line);
begin
  assert invCh[r][a] < MAX_ACKS "too many InvAcks in flight";
  invCh[r][a] := invCh[r][a] + 1;
end;

-- cache pending state

procedure ClearPending(c: Cache; a: Line);
begin
  cache[c][a].op := NoReq;
  undefine cache[c][a].gotComp;
  undefine cache[c][a].gotData;
  undefine cache[c][a].ackCnt;
  undefine cache[c][a].acks;
  undefine cache[c][a].grant;
  undefine cache[c][a].dval;
  undefine cache[c][a].wval;
  undefine cache[c][a].strobe;
  undefine cache[c][a].bufVal;
  undefine cache[c][a].bufDone;
end;

procedure Invalidate(c: Cache; a: Line);
begin
  cache[c][a].st := I;
  undefine cache[c][a].val;
end;

procedure SendRequest(c: Cache; a: Line; op: ReqOp);
begin
  cache[c][a].op := op;
  reqCh[c][a].op := op;
end;

procedure IssueRead(c: Cache; a: Line; op: ReqOp);
begin
  cache[c][a].gotComp := false;
  cache[c][a].gotData := false;
  cache[c][a].acks := 0;
  SendRequest(c, a, op);
end;

procedure IssueEviction(c: Cache; a: Line; op: ReqOp);
begin
  cache[c][a].bufVal := cache[c][a].val;
  cache[c][a].bufDone := false;
  Invalidate(c, a);
  SendRequest(c, a, op);
end;

-- A read ends when the data, the completion and every InvAck it counts are
-- in. Only then is CompAck sent.
procedure TryComplete(c: Cache; a: Line);
begin
  if cache[c][a].gotComp then
    if cache[c][a].acks > cache[c][a].ackCnt then
      error "more InvAcks than the AckCnt of the completion";
    endif;
    if cache[c][a].gotData & cache[c][a].acks = cache[c][a].ackCnt then
      switch cache[c][a].op
      case ReadShared:
        if cache[c][a].grant = M then
          error "ReadShared granted M";
        endif;
      case ReadUnique, Upgrade:
        if cache[c][a].grant != M & cache[c][a].grant != E then
          error "ReadUnique or Upgrade granted a shared state";
        endif;
      endswitch;
      cache[c][a].st := cache[c][a].grant;
      cache[c][a].val := cache[c][a].dval;
      assert !ackCh[c][a] "two CompAcks for one line from one cache";
      ackCh[c][a] := true;
      ClearPending(c, a);
    endif;
  endif;
end;

-- Completions that only close a request (Comp of an eviction, a write or a
-- StashOnce, CompStale) are taken by the cache at once, and WrData is folded
-- into the DBIDResp. The home has ordered the line by then, so no snoop can
-- meet them.
procedure CloseRequest(r: Cache; a: Line);
begin
  ClearPending(r, a);
end;

-- home queue and tracker

procedure ClearTracker(a: Line);
begin
  undefine trk[a];
  trk[a].busy := false;
end;

procedure InitTracker(a: Line);
begin
  undefine trk[a];
  trk[a].busy := true;
  for c: Cache do
    trk[a].rsp[c] := false;
  endfor;
  trk[a].dGot := false;
  trk[a].final := false;
  trk[a].ackWait := false;
  trk[a].recWait := false;
  trk[a].ordered := false;
  trk[a].rdWait := false;
  trk[a].rdGot := false;
  trk[a].wrWait := false;
  trk[a].stash := false;
  trk[a].phase := NoStash;
end;

-- Same-line requests must start in arrival order. Each queue entry counts
-- the older requests still waiting, and must count none when it starts.
procedure PopHead(a: Line);
var i: QueueCount;
begin
  i := 0;
  while i + 1 < queue[a].len do
    queue[a].e[i] := queue[a].e[i + 1];
    i := i + 1;
  endwhile;
  undefine queue[a].e[queue[a].len - 1];
  queue[a].len := queue[a].len - 1;
  ClearTracker(a);

  if queue[a].len > 0 then
    if queue[a].e[0].kind = QReq then
      assert queue[a].e[0].ahead = 0 "same-line request started ahead of an older one";
      i := 1;
      while i < queue[a].len do
        if queue[a].e[i].kind = QReq then
          queue[a].e[i].ahead := queue[a].e[i].ahead - 1;
        endif;
        i := i + 1;
      endwhile;
    endif;
  endif;
end;

-- The entry that a miss or a stash waited for. A stash writes T's bit
-- alone, which may be set before T holds the line.
procedure FillEntry(w: Way; a: Line);
var r: Cache;
begin
  if trk[a].stash then
    dir[w].valid := true;
    dir[w].tag := a;
    for c: Cache do
      dir[w].pres[c] := (c = trk[a].target);
    endfor;
    ClearOwner(w);
  else
    r := trk[a].req;
    WriteOwned(w, a, r);
    SendCompData(r, a, E, 0, trk[a].held);
    undefine trk[a].held;
  endif;
end;

procedure RecallDone(v: Line);
var w: Way; b: Line;
begin
  w := trk[v].way;
  b := queue[v].e[0].miss;
  if trk[v].dGot then
    WriteAtOnce(v, trk[v].dVal);
  endif;
  if dir[w].valid then
    assert dir[w].tag = v "recalled way holds another line";
    ClearEntry(w);
  endif;
  dir[w].resv := false;
  PopHead(v);

  if !trk[b].busy then
    error "recall writes the entry of a transaction that has ended";
  endif;
  if !trk[b].recWait then
    error "recall writes the entry of a transaction that does not wait for it";
  endif;
  FillEntry(w, b);
  trk[b].recWait := false;
end;

procedure StartRecall(v: Line);
var w: Way; sent: boolean;
begin
  w := queue[v].e[0].way;
  InitTracker(v);
  trk[v].recall := true;
  trk[v].way := w;
  sent := false;
  if dir[w].valid then
    if dir[w].tag = v then
      for c: Cache do
        if dir[w].pres[c] then
          if IsOwner(w, c) then
            HomeSnoop(v, c, SnpCleanInv);
          else
            HomeSnoop(v, c, SnpInv);
          endif;
          sent := true;
        endif;
      endfor;
    endif;
  endif;
  if !sent then
    cover "recall finds its victim gone" true;
    RecallDone(v);
  endif;
end;

-- A miss or a stash takes a free way or reserves a victim. A victim line
-- with no live tracker is recalled at once. Otherwise the recall is linked
-- directly behind the head of the victim's chain.
procedure TakeWay(a: Line);
var w: WaySearch; v: Line; i: QueueCount;
begin
  w := FreeWay();
  if w != NUM_WAYS then
    trk[a].way := w;
    FillEntry(w, a);
  else
    w := VictimWay();
    if w = NUM_WAYS then
      error "miss finds no victim way";
    endif;
    dir[w].resv := true;
    v := dir[w].tag;
    trk[a].way := w;
    trk[a].recWait := true;
    if queue[v].len = 0 then
      queue[v].len := 1;
      queue[v].e[0].kind := QRecall;
      queue[v].e[0].way := w;
      queue[v].e[0].miss := a;
      StartRecall(v);
      assert trk[v].busy "recall of a present victim sent no snoop";
    else
      cover "stash recall linked behind a busy victim chain" trk[a].stash;
      assert queue[v].len < QUEUE_DEPTH "line queue overflow";
      i := queue[v].len;
      while i > 1 do
        queue[v].e[i] := queue[v].e[i - 1];
        i := i - 1;
      endwhile;
      undefine queue[v].e[1];
      queue[v].e[1].kind := QRecall;
      queue[v].e[1].way := w;
      queue[v].e[1].miss := a;
      queue[v].len := queue[v].len + 1;
    endif;
  endif;
end;

procedure Miss(a: Line);
var v: Data;
begin
  trk[a].ackWait := true;
  ReadAtOnce(a, v);
  trk[a].held := v;
  TakeWay(a);
end;

-- T's part of a stash is a read from T: its bit is set now, in a way of its
-- own when the line has no entry.
procedure StashEntry(a: Line);
var w: WaySearch;
begin
  w := FindWay(a);
  if w != NUM_WAYS then
    trk[a].way := w;
    dir[w].pres[trk[a].target] := true;
  else
    TakeWay(a);
  endif;
end;

procedure StashRead(a: Line);
begin
  assert MemIdle(a) "memory read while an access of the line is in flight";
  rdBusy[a] := true;
  trk[a].rdWait := true;
end;

-- The later op of a read: its final entry.
procedure FinishRead(a: Line);
var r: Cache; w: Way; x: Cache;
begin
  r := trk[a].req;
  switch trk[a].op
  case ReadShared:
    if trk[a].final then
      w := trk[a].way;
      x := trk[a].x;
      if trk[a].xKept = I then
        dir[w].pres[x] := false;
        if trk[a].xPass then
          dir[w].ownerValid := true;
          dir[w].owner := r;
        else
          ClearOwner(w);
        endif;
      endif;
    endif;

  case ReadUnique, Upgrade:
    if trk[a].final then
      w := trk[a].way;
      assert dir[w].valid & dir[w].tag = a "final entry of a line that left its way";
      WriteOwned(w, a, r);
    endif;

  else
    error "finish of a request that ends at once";
  endswitch;
  PopHead(a);
end;

-- The final op of a write or a StashOnce. A declined stash clears T's bit,
-- and with it the entry of a write or a StashOnceUnique.
procedure FinishStash(a: Line);
var w: WaySearch; t: Cache;
begin
  w := FindWay(a);
  if trk[a].stash then
    t := trk[a].target;
    if trk[a].pulled then
      assert w != NUM_WAYS "final entry of a pulled stash whose line left its way";
      if trk[a].grant = E then
        WriteOwned(w, a, t);
      else
        assert dir[w].pres[t] "S grant without the target's bit";
      endif;
    elsif w != NUM_WAYS then
      if trk[a].op = StashOnceShared then
        dir[w].pres[t] := false;
        FreeIfEmpty(w);
      else
        ClearEntry(w);
      endif;
    endif;
  elsif trk[a].final then
    ClearEntry(trk[a].way);
  endif;
  PopHead(a);
end;

procedure StartRequest(a: Line);
var r: Cache; t: Cache; op: ReqOp; w: WaySearch; n: AckCount; x: Cache;
    done: boolean; v: Data; keep: boolean;
begin
  r := queue[a].e[0].who;
  op := queue[a].e[0].op;
  w := FindWay(a);
  InitTracker(a);
  trk[a].recall := false;
  trk[a].req := r;
  done := false;

  -- upgrade whose copy was invalidated meanwhile
  if op = Upgrade then
    if w = NUM_WAYS then
      op := ReadUnique;
    elsif !dir[w].pres[r] then
      op := ReadUnique;
    endif;
  endif;
  trk[a].op := op;
  if w != NUM_WAYS then
    trk[a].way := w;
  endif;

  switch op
  case ReadShared:
    trk[a].ackWait := true;
    if w = NUM_WAYS then
      Miss(a);
    elsif dir[w].ownerValid then
      x := dir[w].owner;
      if x = r then
        error "ReadShared from the recorded owner";
      endif;
      ForwardSnoop(a, x, SnpFwdShared, r);
      SendComp(r, a, true, 0);
      dir[w].pres[r] := true;
      trk[a].final := true;
    else
      dir[w].pres[r] := true;
      ReadAtOnce(a, v);
      SendCompData(r, a, S, 0, v);
    endif;

  case ReadUnique:
    trk[a].ackWait := true;
    if w = NUM_WAYS then
      Miss(a);
    else
      n := 0;
      if dir[w].ownerValid then
        x := dir[w].owner;
        if x = r then
          error "ReadUnique from the recorded owner";
        endif;
        ForwardSnoop(a, x, SnpFwdUnique, r);
      endif;
      for c: Cache do
        if dir[w].pres[c] & c != r & !IsOwner(w, c) then
          SendSnoop(c, a, SnpInv, true, r);
          n := n + 1;
        endif;
      endfor;
      if dir[w].ownerValid then
        SendComp(r, a, true, n);
      else
        ReadAtOnce(a, v);
        SendCompData(r, a, E, n, v);
      endif;
      if dir[w].ownerValid | n > 0 then
        dir[w].pres[r] := true;
        trk[a].final := true;
      else
        WriteOwned(w, a, r);
      endif;
    endif;

  -- Grants M, because an O holder may be among the invalidated.
  case Upgrade:
    trk[a].ackWait := true;
    n := 0;
    for c: Cache do
      if dir[w].pres[c] & c != r then
        SendSnoop(c, a, SnpInv, true, r);
        n := n + 1;
      endif;
    endfor;
    SendComp(r, a, false, n);
    if n > 0 then
      trk[a].final := true;
    else
      WriteOwned(w, a, r);
    endif;

  case WriteBack:
    if w != NUM_WAYS & IsOwner(w, r) then
      dir[w].pres[r] := false;
      ClearOwner(w);
      FreeIfEmpty(w);

      -- DBIDResp and WrData
      if cache[r][a].bufDone then
        error "DBIDResp for a WriteBack whose buffer answered a snoop";
      endif;
      WriteAtOnce(a, cache[r][a].bufVal);
    else
      -- CompStale
      if w != NUM_WAYS then
        dir[w].pres[r] := false;
        FreeIfEmpty(w);
      endif;
    endif;
    CloseRequest(r, a);
    done := true;

  case Evict:
    if w != NUM_WAYS then
      dir[w].pres[r] := false;
      if IsOwner(w, r) then
        ClearOwner(w);
      endif;
      FreeIfEmpty(w);
    endif;
    CloseRequest(r, a);
    done := true;

  case WriteUniqueFull, WriteUniquePtl:
    t := queue[a].e[0].target;
    keep := t != r;
    cover "write stash dropped, target is the requester" !keep;

    -- the write's own row
    if w != NUM_WAYS then
      for c: Cache do
        if dir[w].pres[c] then
          if op = WriteUniquePtl & IsOwner(w, c) then
            HomeSnoop(a, c, SnpCleanInv);
          else
            HomeSnoop(a, c, SnpInv);
          endif;
        endif;
      endfor;
      trk[a].final := true;
    endif;

    -- DBIDResp and WrData
    trk[a].wrStrobe := cache[r][a].strobe;
    if cache[r][a].strobe then
      trk[a].wrVal := cache[r][a].wval;
    endif;

    if keep then
      trk[a].stash := true;
      trk[a].closed := false;
      trk[a].target := t;
      trk[a].pulled := false;
      if trk[a].rsp[t] then
        cover "stash snoop held for the target's answer to the write" true;
        trk[a].phase := StashHeld;
      else
        StashSnoop(a);
      endif;
      StashEntry(a);
      if op = WriteUniquePtl then
        StashRead(a);
      endif;
    endif;

  -- Comp to the requester at its decision, whatever happens to the stash.
  case StashOnceShared, StashOnceUnique:
    t := queue[a].e[0].target;
    CloseRequest(r, a);
    keep := t != r;
    if w != NUM_WAYS then
      if dir[w].ownerValid | dir[w].pres[t] then
        keep := false;
      endif;
    endif;
    cover "StashOnce dropped for an owner or a present target"
      keep = false & t != r;
    if keep then
      trk[a].stash := true;
      trk[a].closed := true;
      trk[a].target := t;
      trk[a].pulled := false;
      if op = StashOnceUnique & w != NUM_WAYS then
        for c: Cache do
          if dir[w].pres[c] then
            HomeSnoop(a, c, SnpInv);
          endif;
        endfor;
      endif;
      StashSnoop(a);
      StashEntry(a);
      StashRead(a);
    else
      done := true;
    endif;

  else
    error "unknown request";
  endswitch;

  if done then
    PopHead(a);
  endif;
end;

-- The write takes its place in the write order once no old copy can be read
-- any more and its line is whole. Memory is written from that line.
procedure OrderWrite(a: Line);
var v: Data;
begin
  if trk[a].wrStrobe then
    v := trk[a].wrVal;
  elsif trk[a].dGot then
    cover "partial write keeps the owner's dirty byte" trk[a].op = WriteUniquePtl;
    v := trk[a].dVal;
  elsif trk[a].rdGot then
    v := trk[a].rdVal;
  else
    v := mem[a];
  endif;
  trk[a].ordered := true;
  trk[a].lineVal := v;
  lastWrite[a] := v;
  assert MemIdle(a) "memory write while an access of the line is in flight";
  wrBusy[a] := true;
  wrData[a] := v;
  trk[a].wrWait := true;
end;

procedure SendStashData(a: Line);
var t: Cache; v: Data; g: CacheState; w: Way;
begin
  t := trk[a].target;
  w := trk[a].way;
  if IsWrite(trk[a].op) then
    v := trk[a].lineVal;
  else
    v := trk[a].rdVal;
  endif;
  g := E;
  if trk[a].op = StashOnceShared then
    if exists c: Cache do c != t & dir[w].pres[c] endexists then
      g := S;
    endif;
  endif;
  trk[a].grant := g;
  SendPlain(t, a, CompData);
  homeCh[t][a].grant := g;
  homeCh[t][a].ackCnt := 0;
  homeCh[t][a].val := v;
  homeCh[t][a].stash := true;
  trk[a].phase := StashDataSent;
end;

procedure Progress(a: Line; var moved: boolean);
var own: boolean;
begin
  if trk[a].busy then
    own := OwnAnswersIn(a);
    if trk[a].recall then
      if own then
        RecallDone(a);
        moved := true;
      endif;

    elsif IsWrite(trk[a].op) | IsStashOnce(trk[a].op) then
      if trk[a].phase = StashHeld & !trk[a].rsp[trk[a].target] then
        StashSnoop(a);
        moved := true;
      endif;
      if IsWrite(trk[a].op) & !trk[a].ordered & own & !trk[a].rdWait then
        OrderWrite(a);
        moved := true;
      endif;

      -- CompData to T does not wait for the write's B
      if trk[a].phase = StashPulled & own & !trk[a].rdWait & !trk[a].recWait
         & (trk[a].ordered | !IsWrite(trk[a].op)) then
        cover "stash data sent before the write's B" trk[a].wrWait;
        SendStashData(a);
        moved := true;
      endif;

      if own & !trk[a].rdWait & !trk[a].wrWait & !trk[a].recWait
         & (trk[a].ordered | !IsWrite(trk[a].op))
         & (trk[a].phase = NoStash | trk[a].phase = StashDone) then
        FinishStash(a);
        moved := true;
      endif;

    elsif own & !trk[a].ackWait & !trk[a].recWait then
      FinishRead(a);
      moved := true;
    endif;
  endif;
end;

procedure RunQueue(a: Line; var moved: boolean);
begin
  while queue[a].len > 0 & !trk[a].busy do
    if queue[a].e[0].kind = QRecall then
      StartRecall(a);
    else
      StartRequest(a);
    endif;
    moved := true;
  endwhile;
end;

-- Every event may let either line move on, through a recall or its entry.
procedure Settle();
var moved: boolean;
begin
  moved := true;
  while moved do
    moved := false;
    for a: Line do
      Progress(a, moved);
      RunQueue(a, moved);
    endfor;
  endwhile;
end;

ruleset v: Data do
startstate
begin
  for c: Cache do
    for a: Line do
      cache[c][a].st := I;
      undefine cache[c][a].val;
      ClearPending(c, a);
      cache[c][a].pull := false;
      reqCh[c][a].op := NoReq;
      undefine reqCh[c][a].target;
      snpCh[c][a].op := NoSnp;
      undefine snpCh[c][a].toReq;
      undefine snpCh[c][a].req;
      undefine rspCh[c][a];
      rspCh[c][a].valid := false;
      ackCh[c][a] := false;
      undefine homeCh[c][a];
      homeCh[c][a].op := NoRsp;
      undefine fwdCh[c][a];
      fwdCh[c][a].valid := false;
      invCh[c][a] := 0;
    endfor;
  endfor;
  for w: Way do
    undefine dir[w];
    dir[w].valid := false;
    dir[w].ownerValid := false;
    dir[w].resv := false;
  endfor;
  for a: Line do
    mem[a] := v;
    lastWrite[a] := v;
    rdBusy[a] := false;
    wrBusy[a] := false;
    undefine wrData[a];
    undefine queue[a];
    queue[a].len := 0;
    ClearTracker(a);
  endfor;
end;
endruleset;

-- cache actions

ruleset c: Cache; a: Line do

  -- A cache stores once, when it turns E into M.
  ruleset v: Data do
    rule "store"
      a = STASH_LINE & cache[c][a].op = NoReq & cache[c][a].st = E & cache[c][a].val != v
    ==>
    begin
      cache[c][a].val := v;
      cache[c][a].st := M;
      lastWrite[a] := v;
    end;
  endruleset;

  rule "ReadShared"
    CanIssueOn(a) & Idle(c, a) & cache[c][a].st = I
  ==>
  begin
    IssueRead(c, a, ReadShared);
  end;

  rule "Upgrade"
    a = STASH_LINE & CanIssue() & Idle(c, a) & (cache[c][a].st = S | cache[c][a].st = O)
  ==>
  begin
    IssueRead(c, a, Upgrade);
  end;

  rule "Evict"
    CanIssueOn(a) & Idle(c, a) & (cache[c][a].st = S | cache[c][a].st = E)
  ==>
  begin
    IssueEviction(c, a, Evict);
  end;

  rule "WriteBack"
    a = STASH_LINE & CanIssue() & Idle(c, a) & (cache[c][a].st = M | cache[c][a].st = O)
  ==>
  begin
    IssueEviction(c, a, WriteBack);
  end;

  -- A write names a target, the writer itself for a write without a stash,
  -- which the home drops.
  ruleset t: Cache do
    rule "WriteUniqueFull"
      a = STASH_LINE & CanIssue() & Idle(c, a) & cache[c][a].st = I
    ==>
    begin
      cache[c][a].strobe := true;
      for v: Data do
        if v != lastWrite[a] then
          cache[c][a].wval := v;
        endif;
      endfor;
      SendRequest(c, a, WriteUniqueFull);
      reqCh[c][a].target := t;
    end;

    -- The requester's bytes miss the modelled byte, which then comes from
    -- an owner's dirty data or from the memory read.
    rule "WriteUniquePtl"
      a = STASH_LINE & t != c & CanIssue() & Idle(c, a) & cache[c][a].st = I
    ==>
    begin
      cache[c][a].strobe := false;
      SendRequest(c, a, WriteUniquePtl);
      reqCh[c][a].target := t;
    end;

    rule "StashOnceShared"
      a = STASH_LINE & t != c & CanIssue() & Idle(c, a) & cache[c][a].st = I
    ==>
    begin
      SendRequest(c, a, StashOnceShared);
      reqCh[c][a].target := t;
    end;

    rule "StashOnceUnique"
      a = STASH_LINE & t != c & CanIssue() & Idle(c, a) & cache[c][a].st = I
    ==>
    begin
      SendRequest(c, a, StashOnceUnique);
      reqCh[c][a].target := t;
    end;
  endruleset;

endruleset;

-- cache receives

ruleset c: Cache; a: Line do

  rule "cache takes snoop"
    snpCh[c][a].op != NoSnp & snpCh[c][a].op != SnpStashShared
    & snpCh[c][a].op != SnpStashUnique
  ==>
  var m: SnpMsg; st: CacheState; buf: ReqOp; v: Data;
  begin
    m := snpCh[c][a];
    snpCh[c][a].op := NoSnp;
    undefine snpCh[c][a].toReq;
    undefine snpCh[c][a].req;

    if IsRead(cache[c][a].op) then
      if cache[c][a].gotComp | cache[c][a].gotData then
        error "snoop meets a read that the home has already answered";
      endif;
    endif;
    if cache[c][a].pull then
      error "snoop meets a pulled stash";
    endif;

    -- answering copy: the line, else an eviction buffer that has not answered
    st := cache[c][a].st;
    buf := NoReq;
    if st = I & (cache[c][a].op = WriteBack | cache[c][a].op = Evict) then
      if !cache[c][a].bufDone then
        buf := cache[c][a].op;
        v := cache[c][a].bufVal;
      endif;
    endif;

    switch m.op
    case SnpFwdShared:
      if st = M | st = O | st = E then
        SendFwd(m.req, a, S, cache[c][a].val);
        cache[c][a].st := O;
        SendResp(c, a, O, false);
      elsif buf = WriteBack then
        SendFwd(m.req, a, O, v);
        cache[c][a].bufDone := true;
        SendResp(c, a, I, true);
      elsif buf = Evict then
        SendFwd(m.req, a, S, v);
        cache[c][a].bufDone := true;
        SendResp(c, a, I, false);
      else
        error "SnpFwdShared finds no owner copy";
      endif;

    case SnpFwdUnique:
      if st = M | st = O then
        SendFwd(m.req, a, M, cache[c][a].val);
        Invalidate(c, a);
        SendResp(c, a, I, false);
      elsif st = E then
        SendFwd(m.req, a, E, cache[c][a].val);
        Invalidate(c, a);
        SendResp(c, a, I, false);
      elsif buf = WriteBack then
        SendFwd(m.req, a, M, v);
        cache[c][a].bufDone := true;
        SendResp(c, a, I, true);
      elsif buf = Evict then
        SendFwd(m.req, a, E, v);
        cache[c][a].bufDone := true;
        SendResp(c, a, I, false);
      else
        error "SnpFwdUnique finds no owner copy";
      endif;

    case SnpInv:
      if st != I then
        Invalidate(c, a);
      elsif buf != NoReq then
        cache[c][a].bufDone := true;
      endif;
      if m.toReq then
        SendInvAck(m.req, a);
      else
        SendResp(c, a, I, false);
      endif;

    case SnpCleanInv:
      if st = M | st = O then
        SendRespData(c, a, I, cache[c][a].val);
        Invalidate(c, a);
      elsif buf = WriteBack then
        SendRespData(c, a, I, v);
        cache[c][a].bufDone := true;
      else
        if st != I then
          Invalidate(c, a);
        elsif buf = Evict then
          cache[c][a].bufDone := true;
        endif;
        SendResp(c, a, I, false);
      endif;
    endswitch;
  end;

  -- T answers at once, with a pull only within rule 7.
  ruleset pull: boolean do
    rule "cache takes stash snoop"
      (snpCh[c][a].op = SnpStashShared | snpCh[c][a].op = SnpStashUnique)
      & (!pull | CanPull(c, a))
    ==>
    begin
      snpCh[c][a].op := NoSnp;
      undefine snpCh[c][a].toReq;
      undefine snpCh[c][a].req;
      if cache[c][a].st != I then
        error "stash offered to a cache that holds the line";
      endif;
      if (cache[c][a].op = WriteBack | cache[c][a].op = Evict) & !cache[c][a].bufDone then
        error "stash offered to a cache whose eviction buffer can still answer";
      endif;
      if pull then
        cache[c][a].pull := true;
        SendResp(c, a, I, false);
        rspCh[c][a].pull := true;
      else
        cover "target declines with its Evict outstanding" cache[c][a].op = Evict;
        cover "target declines with its WriteBack outstanding" cache[c][a].op = WriteBack;
        cover "target declines with its own write outstanding" IsWrite(cache[c][a].op);
        cover "target declines with its own read outstanding" IsRead(cache[c][a].op);
        SendResp(c, a, I, false);
      endif;
    end;
  endruleset;

  rule "cache takes home response"
    homeCh[c][a].op != NoRsp
  ==>
  var m: HomeMsg;
  begin
    m := homeCh[c][a];
    undefine homeCh[c][a];
    homeCh[c][a].op := NoRsp;

    switch m.op
    case Comp:
      switch cache[c][a].op
      case ReadShared, ReadUnique:
        if !m.fwd | cache[c][a].gotComp then
          error "unexpected Comp for a read";
        endif;
        cache[c][a].gotComp := true;
        cache[c][a].ackCnt := m.ackCnt;
        TryComplete(c, a);
      case Upgrade:
        if cache[c][a].gotComp then
          error "second Comp for an Upgrade";
        endif;
        cache[c][a].gotComp := true;
        cache[c][a].ackCnt := m.ackCnt;
        if !m.fwd then
          if cache[c][a].st != S & cache[c][a].st != O then
            error "dataless Upgrade Comp for a copy that is gone";
          endif;
          cache[c][a].gotData := true;
          cache[c][a].grant := M;
          cache[c][a].dval := cache[c][a].val;
        endif;
        TryComplete(c, a);
      else
        error "unexpected Comp";
      endswitch;

    case CompData:
      if m.stash then
        if !cache[c][a].pull then
          error "stash CompData that no pull expects";
        endif;
        if m.grant != E & m.grant != S then
          error "stash granted a dirty state";
        endif;
        cache[c][a].st := m.grant;
        cache[c][a].val := m.val;
        cache[c][a].pull := false;
        assert !ackCh[c][a] "two CompAcks for one line from one cache";
        ackCh[c][a] := true;
      else
        if !IsRead(cache[c][a].op) then
          error "CompData without a read";
        endif;
        if cache[c][a].gotComp | cache[c][a].gotData then
          error "CompData for a read that has its data or completion";
        endif;
        cache[c][a].gotComp := true;
        cache[c][a].gotData := true;
        cache[c][a].grant := m.grant;
        cache[c][a].dval := m.val;
        cache[c][a].ackCnt := m.ackCnt;
        TryComplete(c, a);
      endif;
    endswitch;
  end;

  rule "cache takes FwdData"
    fwdCh[c][a].valid
  ==>
  begin
    if !IsRead(cache[c][a].op) then
      error "FwdData without a read";
    endif;
    if cache[c][a].gotData then
      error "second data for one read";
    endif;
    cache[c][a].gotData := true;
    cache[c][a].grant := fwdCh[c][a].grant;
    cache[c][a].dval := fwdCh[c][a].val;
    undefine fwdCh[c][a];
    fwdCh[c][a].valid := false;
    TryComplete(c, a);
  end;

  rule "cache takes InvAck"
    invCh[c][a] > 0
  ==>
  begin
    invCh[c][a] := invCh[c][a] - 1;
    if cache[c][a].op != ReadUnique & cache[c][a].op != Upgrade then
      error "InvAck without an exclusive read";
    endif;
    cache[c][a].acks := cache[c][a].acks + 1;
    TryComplete(c, a);
  end;

endruleset;

-- home receives

ruleset c: Cache; a: Line do

  rule "home takes request"
    reqCh[c][a].op != NoReq
  ==>
  var n: QueueCount; i: QueueCount;
  begin
    assert queue[a].len < QUEUE_DEPTH "line queue overflow";
    n := 0;
    i := 1;
    while i < queue[a].len do
      if queue[a].e[i].kind = QReq then
        n := n + 1;
      endif;
      i := i + 1;
    endwhile;
    if trk[a].busy then
      cover "request of the target waits behind its own stash"
        trk[a].stash & trk[a].target = c;
    endif;
    i := queue[a].len;
    queue[a].e[i].kind := QReq;
    queue[a].e[i].who := c;
    queue[a].e[i].op := reqCh[c][a].op;
    if !isundefined(reqCh[c][a].target) then
      queue[a].e[i].target := reqCh[c][a].target;
    endif;
    queue[a].e[i].ahead := n;
    queue[a].len := i + 1;
    reqCh[c][a].op := NoReq;
    undefine reqCh[c][a].target;
    Settle();
  end;

  rule "home takes SnpResp"
    rspCh[c][a].valid
  ==>
  var m: RspMsg;
  begin
    m := rspCh[c][a];
    undefine rspCh[c][a];
    rspCh[c][a].valid := false;
    if !trk[a].busy then
      error "SnpResp for an idle line";
    endif;

    if trk[a].rsp[c] then
      if m.pull then
        error "SnpRespPull for a snoop that offers no stash";
      endif;
      trk[a].rsp[c] := false;
      if m.data then
        if trk[a].dGot then
          error "dirty data from two caches";
        endif;
        trk[a].dGot := true;
        trk[a].dVal := m.val;
      endif;
      if !isundefined(trk[a].x) then
        if trk[a].x = c then
          trk[a].xKept := m.kept;
          trk[a].xPass := m.pass;
        endif;
      endif;

    elsif trk[a].phase = StashSent & trk[a].target = c then
      if m.data then
        error "stash answer with data";
      endif;
      cover "stash answer before the write's own answers"
        !OwnAnswersIn(a) & IsWrite(trk[a].op);
      cover "writer's Comp before the stash answer"
        IsWrite(trk[a].op) & trk[a].ordered & !trk[a].wrWait;
      cover "target declines a stash that waits for a recall"
        !m.pull & trk[a].recWait;
      trk[a].pulled := m.pull;
      if m.pull then
        trk[a].phase := StashPulled;
      else
        trk[a].phase := StashDone;
      endif;

    else
      error "SnpResp that the tracker does not expect";
    endif;
    Settle();
  end;

  rule "home takes CompAck"
    ackCh[c][a]
  ==>
  begin
    ackCh[c][a] := false;
    if !trk[a].busy then
      error "CompAck for an idle line";
    endif;
    if trk[a].phase = StashDataSent & trk[a].target = c then
      cover "target's CompAck before the write's B" trk[a].wrWait;
      cover "pulled StashOnceShared granted S" trk[a].grant = S;
      trk[a].phase := StashDone;
    elsif !trk[a].recall & trk[a].ackWait & !trk[a].recWait & trk[a].req = c then
      trk[a].ackWait := false;
    else
      error "CompAck that the tracker does not expect";
    endif;
    Settle();
  end;

endruleset;

-- memory

ruleset a: Line do
  rule "memory returns the read"
    rdBusy[a]
  ==>
  begin
    rdBusy[a] := false;
    if !trk[a].busy then
      error "read data for an idle line";
    endif;
    if !trk[a].rdWait then
      error "read data that the tracker does not expect";
    endif;
    trk[a].rdWait := false;
    trk[a].rdGot := true;
    trk[a].rdVal := mem[a];
    Settle();
  end;

  -- The writer's Comp leaves with the B. Its invalidation answers are in,
  -- because the write was sent after them.
  rule "memory returns B"
    wrBusy[a]
  ==>
  begin
    mem[a] := wrData[a];
    wrBusy[a] := false;
    undefine wrData[a];
    if !trk[a].busy then
      error "B for an idle line";
    endif;
    if !trk[a].wrWait then
      error "B that the tracker does not expect";
    endif;
    trk[a].wrWait := false;
    cover "writer's Comp while the target still owes its CompAck"
      trk[a].phase = StashPulled | trk[a].phase = StashDataSent;
    CloseRequest(trk[a].req, a);
    if trk[a].stash then
      trk[a].closed := true;
    endif;
    Settle();
  end;
endruleset;

-- properties

invariant "single writer"
  forall a: Line do
    forall c: Cache do
      (cache[c][a].st = M | cache[c][a].st = E) ->
        forall d: Cache do d = c | cache[d][a].st = I endforall
    endforall
    &
    forall c: Cache do
      forall d: Cache do
        (cache[c][a].st = O & cache[d][a].st = O) -> c = d
      endforall
    endforall
  endforall;

invariant "every copy holds the last write"
  forall a: Line do
    forall c: Cache do
      cache[c][a].st != I -> cache[c][a].val = lastWrite[a]
    endforall
  endforall;

invariant "inclusion"
  forall a: Line do
    forall c: Cache do
      cache[c][a].st != I ->
        exists w: Way do
          dir[w].valid & dir[w].tag = a & dir[w].pres[c]
        endexists
    endforall
  endforall;

invariant "owner has its presence bit"
  forall w: Way do
    (dir[w].valid & dir[w].ownerValid) -> dir[w].pres[dir[w].owner]
  endforall;

-- A write is sent from I. A copy that arrives while it is outstanding would
-- let the cache read a value older than its own store.
invariant "no copy beside the cache's own write"
  forall a: Line do
    forall c: Cache do
      IsWrite(cache[c][a].op) -> cache[c][a].st = I
    endforall
  endforall;

-- With nothing dirty in a cache or a buffer and no transaction open,
-- memory must hold the last write.
invariant "memory holds the last write when the line is at rest"
  forall a: Line do
    (queue[a].len = 0 & !wrBusy[a]
     & forall c: Cache do
         cache[c][a].st != M & cache[c][a].st != O
         & !(cache[c][a].op = WriteBack & !cache[c][a].bufDone)
         & !rspCh[c][a].valid
       endforall)
    -> mem[a] = lastWrite[a]
  endforall;

-- Every message can always be taken, so while a transaction is open some
-- message or memory access must be in flight, or nothing could finish it.
invariant "a message is in flight while a transaction is open"
  (exists c: Cache do exists a: Line do
     cache[c][a].op != NoReq | cache[c][a].pull endexists endexists
   | exists a: Line do queue[a].len > 0 endexists)
  ->
  (exists a: Line do rdBusy[a] | wrBusy[a] endexists
   | exists c: Cache do exists a: Line do
       reqCh[c][a].op != NoReq | snpCh[c][a].op != NoSnp | rspCh[c][a].valid
       | ackCh[c][a]
       | homeCh[c][a].op != NoRsp | fwdCh[c][a].valid | invCh[c][a] > 0
     endexists endexists);
