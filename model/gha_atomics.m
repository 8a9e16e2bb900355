-- Galago-HA far atomics: three caches on one line, runs that pass the line

const
  NUM_CACHES: 3;
  QUEUE_DEPTH: 6;
  MAX_ACKS: 2;

  -- Requests open at once over all caches, atomics included, and among
  -- them plain requests. Races between plain requests are left to the
  -- protocol model.
  MAX_OPEN: 3;
  MAX_PLAIN: 1;

type
  Cache: scalarset(NUM_CACHES);
  QueueIndex: 0..QUEUE_DEPTH-1;
  QueueCount: 0..QUEUE_DEPTH;
  AckCount: 0..MAX_ACKS;

  -- A 2-bit counter. Every atomic adds 1, and a store (which turns E into M)
  -- adds 2, so a value taken from a stale copy shows up as a wrong old value.
  Data: 0..3;

  CacheState: enum { I, S, E, O, M };

  ReqOp: enum { NoReq, ReadShared, ReadUnique, Upgrade, WriteBack, Evict,
                AtomicLoad };

  SnpOp: enum { NoSnp, SnpFwdShared, SnpFwdUnique, SnpInv, SnpCleanInv };

  HomeOp: enum { NoRsp, Comp, CompData };

  -- Fields that the current request does not use are kept undefined.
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
    bufVal: Data;
    bufDone: boolean;

    -- the cache's atomic and its operand poison
    aop: ReqOp;
    aPoison: boolean;
  end;

  SnpMsg: record
    op: SnpOp;
    toReq: boolean;
    req: Cache;
  end;

  -- SnpResp and its SnpRespData travel as one message.
  RspMsg: record
    valid: boolean;
    kept: CacheState;
    data: boolean;
    val: Data;
    pass: boolean;
  end;

  HomeMsg: record
    op: HomeOp;
    fwd: boolean;
    grant: CacheState;
    ackCnt: AckCount;
    val: Data;
  end;

  FwdMsg: record
    valid: boolean;
    grant: CacheState;
    val: Data;
  end;

  OperandMsg: record
    valid: boolean;
    poison: boolean;
  end;

  DirEntry: record
    valid: boolean;
    pres: array[Cache] of boolean;
    ownerValid: boolean;
    owner: Cache;
  end;

  QueueEntry: record
    who: Cache;
    op: ReqOp;
    ahead: QueueCount;
  end;

  LineQueue: record
    len: QueueCount;
    e: array[QueueIndex] of QueueEntry;
  end;

  Tracker: record
    busy: boolean;
    op: ReqOp;
    req: Cache;
    rsp: array[Cache] of boolean;
    dGot: boolean;
    dVal: Data;
    x: Cache;
    xKept: CacheState;
    xPass: boolean;
    final: boolean;
    ackWait: boolean;

    -- atomic: memory read, passed line, result and memory write
    rdWait: boolean;
    rdGot: boolean;
    rdFail: boolean;
    rdVal: Data;
    passed: boolean;
    lineVal: Data;
    linePoison: boolean;
    lineOwner: boolean;
    done: boolean;
    wrWait: boolean;
  end;

  -- Home side of an operand, one atomic a cache at most.
  OperandSlot: record
    wait: boolean;
    got: boolean;
    poison: boolean;
  end;

var
  cache: array[Cache] of CacheLine;
  reqCh: array[Cache] of ReqOp;
  atomReqCh: array[Cache] of ReqOp;
  snpCh: array[Cache] of SnpMsg;
  rspCh: array[Cache] of RspMsg;
  ackCh: array[Cache] of boolean;
  homeCh: array[Cache] of HomeMsg;
  fwdCh: array[Cache] of FwdMsg;
  invCh: array[Cache] of AckCount;
  opndCh: array[Cache] of OperandMsg;
  operand: array[Cache] of OperandSlot;
  dir: DirEntry;
  mem: Data;
  rdBusy: boolean;
  wrBusy: boolean;
  wrVal: Data;
  queue: LineQueue;
  trk: Tracker;
  lastWrite: Data;

-- helpers

function OpenCount(plainOnly: boolean): 0..2*NUM_CACHES;
var n: 0..2*NUM_CACHES;
begin
  n := 0;
  for c: Cache do
    if cache[c].op != NoReq then
      n := n + 1;
    endif;
    if cache[c].aop != NoReq & !plainOnly then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function CanIssue(): boolean;
begin
  return OpenCount(false) < MAX_OPEN;
end;

function CanIssuePlain(): boolean;
begin
  return OpenCount(false) < MAX_OPEN & OpenCount(true) < MAX_PLAIN;
end;

function IsRead(op: ReqOp): boolean;
begin
  return op = ReadShared | op = ReadUnique | op = Upgrade;
end;

function IsAtomic(op: ReqOp): boolean;
begin
  return op = AtomicLoad;
end;

function IsOwner(c: Cache): boolean;
begin
  if dir.ownerValid then
    return dir.owner = c;
  endif;
  return false;
end;

function Bump(v: Data; n: Data): Data;
begin
  return (v + n) % 4;
end;

procedure ClearEntry();
begin
  dir.valid := false;
  undefine dir.pres;
  dir.ownerValid := false;
  undefine dir.owner;
end;

procedure ClearOwner();
begin
  dir.ownerValid := false;
  undefine dir.owner;
end;

procedure FreeIfEmpty();
begin
  if forall c: Cache do !dir.pres[c] endforall then
    ClearEntry();
  endif;
end;

procedure WriteOwned(r: Cache);
begin
  dir.valid := true;
  for c: Cache do
    dir.pres[c] := (c = r);
  endfor;
  dir.ownerValid := true;
  dir.owner := r;
end;

procedure AddSharer(r: Cache);
begin
  if !dir.valid then
    dir.valid := true;
    for c: Cache do
      dir.pres[c] := false;
    endfor;
  endif;
  dir.pres[r] := true;
end;

-- Memory of the plain flows is read and written at once. Those flows start
-- only after the previous transaction of the line is over, so no access of
-- an atomic can still be in flight then.
function MemIdle(): boolean;
begin
  return !rdBusy & !wrBusy;
end;

-- home to cache

procedure SendSnoop(c: Cache; op: SnpOp; toReq: boolean; r: Cache);
begin
  assert snpCh[c].op = NoSnp "two snoops for one line at one cache";
  snpCh[c].op := op;
  snpCh[c].toReq := toReq;
  snpCh[c].req := r;
end;

procedure HomeSnoop(c: Cache; op: SnpOp);
begin
  assert snpCh[c].op = NoSnp "two snoops for one line at one cache";
  snpCh[c].op := op;
  snpCh[c].toReq := false;
  undefine snpCh[c].req;
  trk.rsp[c] := true;
end;

procedure ForwardSnoop(x: Cache; op: SnpOp; r: Cache);
begin
  SendSnoop(x, op, false, r);
  trk.rsp[x] := true;
  trk.x := x;
end;

procedure SendPlain(r: Cache; op: HomeOp);
begin
  assert homeCh[r].op = NoRsp "two home responses for one line at one cache";
  homeCh[r].op := op;
end;

procedure SendComp(r: Cache; fwd: boolean; n: AckCount);
begin
  SendPlain(r, Comp);
  homeCh[r].fwd := fwd;
  homeCh[r].ackCnt := n;
end;

procedure SendCompData(r: Cache; g: CacheState; n: AckCount; v: Data);
begin
  SendPlain(r, CompData);
  homeCh[r].grant := g;
  homeCh[r].ackCnt := n;
  homeCh[r].val := v;
end;

-- cache to home and cache to cache

procedure SendResp(c: Cache; kept: CacheState; pass: boolean);
begin
  assert !rspCh[c].valid "two snoop responses for one line from one cache";
  rspCh[c].valid := true;
  rspCh[c].kept := kept;
  rspCh[c].data := false;
  undefine rspCh[c].val;
  rspCh[c].pass := pass;
end;

procedure SendRespData(c: Cache; kept: CacheState; v: Data);
begin
  assert !rspCh[c].valid "two snoop responses for one line from one cache";
  rspCh[c].valid := true;
  rspCh[c].kept := kept;
  rspCh[c].data := true;
  rspCh[c].val := v;
  rspCh[c].pass := false;
end;

procedure SendFwd(r: Cache; g: CacheState; v: Data);
begin
  assert !fwdCh[r].valid "two FwdData messages for one line to one cache";
  fwdCh[r].valid := true;
  fwdCh[r].grant := g;
  fwdCh[r].val := v;
end;

procedure SendInvAck(r: Cache);
begin
  assert invCh[r] < MAX_ACKS "too many InvAcks in flight";
  invCh[r] := invCh[r] + 1;
end;

-- cache pending state

procedure ClearPending(c: Cache);
begin
  cache[c].op := NoReq;
  undefine cache[c].gotComp;
  undefine cache[c].gotData;
  undefine cache[c].ackCnt;
  undefine cache[c].acks;
  undefine cache[c].grant;
  undefine cache[c].dval;
  undefine cache[c].bufVal;
  undefine cache[c].bufDone;
end;

procedure ClearAtomic(c: Cache);
begin
  cache[c].aop := NoReq;
  undefine cache[c].aPoison;
end;

procedure Invalidate(c: Cache);
begin
  cache[c].st := I;
  undefine cache[c].val;
end;

procedure IssueRead(c: Cache; op: ReqOp);
begin
  cache[c].op := op;
  cache[c].gotComp := false;
  cache[c].gotData := false;
  cache[c].acks := 0;
  reqCh[c] := op;
end;

procedure IssueEviction(c: Cache; op: ReqOp);
begin
  cache[c].op := op;
  cache[c].bufVal := cache[c].val;
  cache[c].bufDone := false;
  Invalidate(c);
  reqCh[c] := op;
end;

procedure TryComplete(c: Cache);
begin
  if cache[c].gotComp then
    if cache[c].acks > cache[c].ackCnt then
      error "more InvAcks than the AckCnt of the completion";
    endif;
    if cache[c].gotData & cache[c].acks = cache[c].ackCnt then
      switch cache[c].op
      case ReadShared:
        if cache[c].grant = M then
          error "ReadShared granted M";
        endif;
      case ReadUnique, Upgrade:
        if cache[c].grant != M & cache[c].grant != E then
          error "ReadUnique or Upgrade granted a shared state";
        endif;
      endswitch;
      cache[c].st := cache[c].grant;
      cache[c].val := cache[c].dval;
      assert !ackCh[c] "two CompAcks for one line from one cache";
      ackCh[c] := true;
      ClearPending(c);
    endif;
  endif;
end;

-- home queue and tracker

procedure ClearTracker();
begin
  undefine trk;
  trk.busy := false;
end;

procedure InitTracker(r: Cache; op: ReqOp);
begin
  undefine trk;
  trk.busy := true;
  trk.op := op;
  trk.req := r;
  for c: Cache do
    trk.rsp[c] := false;
  endfor;
  trk.dGot := false;
  trk.final := false;
  trk.ackWait := false;
  trk.rdWait := false;
  trk.rdGot := false;
  trk.passed := false;
  trk.done := false;
  trk.wrWait := false;
end;

-- Same-line requests must start in arrival order. Each queue entry counts
-- the older requests still waiting, and must count none when it starts.
procedure PopHead();
var i: QueueCount;
begin
  i := 0;
  while i + 1 < queue.len do
    queue.e[i] := queue.e[i + 1];
    i := i + 1;
  endwhile;
  undefine queue.e[queue.len - 1];
  queue.len := queue.len - 1;
  ClearTracker();

  if queue.len > 0 then
    assert queue.e[0].ahead = 0 "same-line request started ahead of an older one";
    i := 1;
    while i < queue.len do
      queue.e[i].ahead := queue.e[i].ahead - 1;
      i := i + 1;
    endwhile;
  endif;
end;

procedure CloseRequest(r: Cache);
begin
  ClearPending(r);
end;

-- The later op of a plain transaction: final entry and completion.
procedure FinishRequest();
var r: Cache; x: Cache;
begin
  r := trk.req;
  switch trk.op
  case ReadShared:
    if trk.final then
      x := trk.x;
      if trk.xKept = I then
        dir.pres[x] := false;
        if trk.xPass then
          dir.ownerValid := true;
          dir.owner := r;
        else
          ClearOwner();
        endif;
      endif;
    endif;

  case ReadUnique, Upgrade:
    if trk.final then
      assert dir.valid "final entry of a line that lost its entry";
      WriteOwned(r);
    endif;

  else
    error "finish of a request that ends at once";
  endswitch;
  PopHead();
end;

-- The atomic executes only when its operand, its memory read and every
-- snoop answer are in, or its operand and a passed line.
procedure Execute();
var r: Cache; old: Data; bad: boolean;
begin
  r := trk.req;
  if !trk.passed then
    if trk.dGot then
      trk.lineVal := trk.dVal;
      trk.linePoison := false;
      trk.lineOwner := true;
    else
      trk.lineVal := trk.rdVal;
      trk.linePoison := trk.rdFail;
      trk.lineOwner := false;
    endif;
  endif;

  assert forall c: Cache do
           cache[c].st = I
           & !((cache[c].op = WriteBack | cache[c].op = Evict) & !cache[c].bufDone)
         endforall "an atomic executes while a cache holds the line";
  if !trk.linePoison then
    assert trk.lineVal = lastWrite "an atomic reads a stale line";
  endif;

  old := trk.lineVal;
  bad := trk.linePoison | operand[r].poison;
  if queue.len > 1 then
    if IsAtomic(queue.e[1].op) then
      cover "poisoned operand passes a dirty owner line" operand[r].poison & trk.lineOwner;
      cover "failed read passed along a run" trk.linePoison;
      cover "third member of a run takes the line" trk.passed;
    endif;
  endif;
  if !bad then
    trk.lineVal := Bump(old, 1);
    lastWrite := trk.lineVal;
  endif;

  -- The completion reaches the requester at once. Its old value is the one
  -- checked against the last write above.
  if cache[r].aop != AtomicLoad then
    error "atomic completion that no atomic expects";
  endif;
  if operand[r].poison != cache[r].aPoison then
    error "the home took another operand than the requester sent";
  endif;
  ClearAtomic(r);

  operand[r].got := false;
  undefine operand[r].poison;
  trk.done := true;
  undefine trk.rdVal;
  undefine trk.rdFail;
  undefine trk.dVal;
end;

-- Case 1 passes the line to an atomic successor. Case 2 writes it to memory,
-- except a line from a failed read, which is not written at all.
procedure EndAtomic();
var v: Data; p: boolean; o: boolean; pass: boolean;
begin
  pass := false;
  if queue.len > 1 then
    pass := IsAtomic(queue.e[1].op);
  endif;
  if pass then
    v := trk.lineVal;
    p := trk.linePoison;
    o := trk.lineOwner;
    PopHead();
    InitTracker(queue.e[0].who, queue.e[0].op);
    trk.passed := true;
    trk.lineVal := v;
    trk.linePoison := p;
    trk.lineOwner := o;
  elsif trk.linePoison & !trk.lineOwner then
    PopHead();
  else
    assert MemIdle() "two memory accesses of one line in flight";
    wrBusy := true;
    wrVal := trk.lineVal;
    trk.wrWait := true;
    undefine trk.lineVal;
    undefine trk.linePoison;
    undefine trk.lineOwner;
  endif;
end;

procedure StartAtomic();
var r: Cache;
begin
  r := trk.req;
  if dir.valid then
    if dir.ownerValid then
      cover "atomic from the recorded owner" dir.owner = r;
    endif;
    for c: Cache do
      if dir.pres[c] then
        if IsOwner(c) then
          HomeSnoop(c, SnpCleanInv);
        else
          HomeSnoop(c, SnpInv);
        endif;
      endif;
    endfor;
    trk.final := true;
  endif;
  assert MemIdle() "two memory accesses of one line in flight";
  rdBusy := true;
  trk.rdWait := true;
end;

procedure StartRequest();
var r: Cache; op: ReqOp; n: AckCount; x: Cache; done: boolean;
begin
  r := queue.e[0].who;
  op := queue.e[0].op;

  -- upgrade whose copy was invalidated meanwhile
  if op = Upgrade then
    cover "Upgrade whose copy an atomic took" cache[r].st = I & cache[r].aop != NoReq;
    if !dir.valid then
      op := ReadUnique;
    elsif !dir.pres[r] then
      op := ReadUnique;
    endif;
  endif;
  InitTracker(r, op);
  done := false;

  switch op
  case ReadShared:
    trk.ackWait := true;
    if !dir.valid then
      assert MemIdle() "memory read while an access is in flight";
      WriteOwned(r);
      SendCompData(r, E, 0, mem);
    elsif dir.ownerValid then
      x := dir.owner;
      if x = r then
        error "ReadShared from the recorded owner";
      endif;
      ForwardSnoop(x, SnpFwdShared, r);
      SendComp(r, true, 0);
      dir.pres[r] := true;
      trk.final := true;
    else
      assert MemIdle() "memory read while an access is in flight";
      AddSharer(r);
      SendCompData(r, S, 0, mem);
    endif;

  case ReadUnique:
    trk.ackWait := true;
    if !dir.valid then
      assert MemIdle() "memory read while an access is in flight";
      WriteOwned(r);
      SendCompData(r, E, 0, mem);
    else
      n := 0;
      if dir.ownerValid then
        x := dir.owner;
        if x = r then
          error "ReadUnique from the recorded owner";
        endif;
        ForwardSnoop(x, SnpFwdUnique, r);
      endif;
      for c: Cache do
        if dir.pres[c] & c != r & !IsOwner(c) then
          SendSnoop(c, SnpInv, true, r);
          n := n + 1;
        endif;
      endfor;
      if dir.ownerValid then
        SendComp(r, true, n);
      else
        assert MemIdle() "memory read while an access is in flight";
        SendCompData(r, E, n, mem);
      endif;
      if dir.ownerValid | n > 0 then
        dir.pres[r] := true;
        trk.final := true;
      else
        WriteOwned(r);
      endif;
    endif;

  case Upgrade:
    trk.ackWait := true;
    n := 0;
    for c: Cache do
      if dir.pres[c] & c != r then
        SendSnoop(c, SnpInv, true, r);
        n := n + 1;
      endif;
    endfor;
    SendComp(r, false, n);
    if n > 0 then
      trk.final := true;
    else
      WriteOwned(r);
    endif;

  case WriteBack:
    if dir.valid & IsOwner(r) then
      dir.pres[r] := false;
      ClearOwner();
      FreeIfEmpty();

      -- DBIDResp and WrData
      if cache[r].bufDone then
        error "DBIDResp for a WriteBack whose buffer answered a snoop";
      endif;
      assert MemIdle() "memory write while an access is in flight";
      mem := cache[r].bufVal;
    else
      cover "stale WriteBack" cache[r].bufDone;
      if dir.valid then
        dir.pres[r] := false;
        FreeIfEmpty();
      endif;
    endif;
    CloseRequest(r);
    done := true;

  case Evict:
    if dir.valid then
      dir.pres[r] := false;
      if IsOwner(r) then
        ClearOwner();
      endif;
      FreeIfEmpty();
    endif;
    CloseRequest(r);
    done := true;

  case AtomicLoad:
    StartAtomic();

  else
    error "unknown request";
  endswitch;

  if done then
    PopHead();
  endif;
end;

procedure Progress();
begin
  if trk.busy then
    if IsAtomic(trk.op) then
      if forall c: Cache do !trk.rsp[c] endforall & trk.final then
        ClearEntry();
        trk.final := false;
      endif;
      if !trk.done & operand[trk.req].got
         & (trk.passed | (trk.rdGot & forall c: Cache do !trk.rsp[c] endforall)) then
        Execute();
        EndAtomic();
      endif;
    elsif forall c: Cache do !trk.rsp[c] endforall & !trk.ackWait then
      FinishRequest();
    endif;
  endif;
end;

-- A member that took a passed line runs as soon as its operand is in, and
-- may pass the line on in turn.
procedure RunQueue();
var moved: boolean;
begin
  moved := true;
  while moved do
    moved := false;
    if !trk.busy then
      if queue.len > 0 then
        StartRequest();
        moved := true;
      endif;
    elsif trk.passed & !trk.done then
      if operand[trk.req].got then
        Progress();
        moved := true;
      endif;
    endif;
  endwhile;
end;

procedure Step();
begin
  Progress();
  RunQueue();
end;

startstate
begin
  for c: Cache do
    cache[c].st := I;
    undefine cache[c].val;
    ClearPending(c);
    ClearAtomic(c);
    reqCh[c] := NoReq;
    atomReqCh[c] := NoReq;
    snpCh[c].op := NoSnp;
    undefine snpCh[c].toReq;
    undefine snpCh[c].req;
    undefine rspCh[c];
    rspCh[c].valid := false;
    ackCh[c] := false;
    undefine homeCh[c];
    homeCh[c].op := NoRsp;
    undefine fwdCh[c];
    fwdCh[c].valid := false;
    invCh[c] := 0;
    undefine opndCh[c];
    opndCh[c].valid := false;
    operand[c].wait := false;
    operand[c].got := false;
    undefine operand[c].poison;
  endfor;
  undefine dir;
  dir.valid := false;
  dir.ownerValid := false;
  mem := 0;
  lastWrite := 0;
  rdBusy := false;
  wrBusy := false;
  undefine wrVal;
  undefine queue;
  queue.len := 0;
  ClearTracker();
end;

-- cache actions

ruleset c: Cache do

  rule "store"
    cache[c].op = NoReq & cache[c].st = E
  ==>
  begin
    cache[c].val := Bump(cache[c].val, 2);
    cache[c].st := M;
    lastWrite := cache[c].val;
  end;

  rule "ReadShared"
    CanIssuePlain() & cache[c].op = NoReq & cache[c].st = I
  ==>
  begin
    IssueRead(c, ReadShared);
  end;

  rule "Upgrade"
    CanIssuePlain() & cache[c].op = NoReq & (cache[c].st = S | cache[c].st = O)
  ==>
  begin
    IssueRead(c, Upgrade);
  end;

  rule "silent drop"
    cache[c].op = NoReq & cache[c].st = S
  ==>
  begin
    Invalidate(c);
  end;

  rule "Evict"
    CanIssuePlain() & cache[c].op = NoReq & (cache[c].st = S | cache[c].st = E)
  ==>
  begin
    IssueEviction(c, Evict);
  end;

  rule "WriteBack"
    CanIssuePlain() & cache[c].op = NoReq & (cache[c].st = M | cache[c].st = O)
  ==>
  begin
    IssueEviction(c, WriteBack);
  end;

  -- An atomic can be sent in any line state and beside the cache's own
  -- read, but not while its WriteBack or Evict is outstanding.
  rule "AtomicLoad"
    CanIssue() & cache[c].aop = NoReq
    & cache[c].op != WriteBack & cache[c].op != Evict
  ==>
  begin
    cache[c].aop := AtomicLoad;
    atomReqCh[c] := AtomicLoad;
  end;

endruleset;

-- cache receives

ruleset c: Cache do

  rule "cache takes snoop"
    snpCh[c].op != NoSnp
  ==>
  var m: SnpMsg; st: CacheState; buf: ReqOp; v: Data;
  begin
    m := snpCh[c];
    snpCh[c].op := NoSnp;
    undefine snpCh[c].toReq;
    undefine snpCh[c].req;

    if IsRead(cache[c].op) then
      if cache[c].gotComp | cache[c].gotData then
        error "snoop meets a read that the home has already answered";
      endif;
    endif;

    st := cache[c].st;
    buf := NoReq;
    if st = I & (cache[c].op = WriteBack | cache[c].op = Evict) then
      if !cache[c].bufDone then
        buf := cache[c].op;
        v := cache[c].bufVal;
      endif;
    endif;

    switch m.op
    case SnpFwdShared:
      if st = M | st = O | st = E then
        SendFwd(m.req, S, cache[c].val);
        cache[c].st := O;
        SendResp(c, O, false);
      elsif buf = WriteBack then
        SendFwd(m.req, O, v);
        cache[c].bufDone := true;
        SendResp(c, I, true);
      elsif buf = Evict then
        SendFwd(m.req, S, v);
        cache[c].bufDone := true;
        SendResp(c, I, false);
      else
        error "SnpFwdShared finds no owner copy";
      endif;

    case SnpFwdUnique:
      if st = M | st = O then
        SendFwd(m.req, M, cache[c].val);
        Invalidate(c);
        SendResp(c, I, false);
      elsif st = E then
        SendFwd(m.req, E, cache[c].val);
        Invalidate(c);
        SendResp(c, I, false);
      elsif buf = WriteBack then
        SendFwd(m.req, M, v);
        cache[c].bufDone := true;
        SendResp(c, I, true);
      elsif buf = Evict then
        SendFwd(m.req, E, v);
        cache[c].bufDone := true;
        SendResp(c, I, false);
      else
        error "SnpFwdUnique finds no owner copy";
      endif;

    case SnpInv:
      if st != I then
        Invalidate(c);
      elsif buf != NoReq then
        cache[c].bufDone := true;
      endif;
      if m.toReq then
        SendInvAck(m.req);
      else
        SendResp(c, I, false);
      endif;

    case SnpCleanInv:
      if st = M | st = O then
        cover "dirty owner with an atomic of its own answers SnpCleanInv" cache[c].aop != NoReq;
        SendRespData(c, I, cache[c].val);
        Invalidate(c);
      elsif buf = WriteBack then
        cover "WriteBack buffer answers an atomic" true;
        SendRespData(c, I, v);
        cache[c].bufDone := true;
      else
        if st != I then
          Invalidate(c);
        elsif buf = Evict then
          cache[c].bufDone := true;
        endif;
        SendResp(c, I, false);
      endif;
    endswitch;
  end;

  rule "cache takes home response"
    homeCh[c].op != NoRsp
  ==>
  var m: HomeMsg;
  begin
    m := homeCh[c];
    undefine homeCh[c];
    homeCh[c].op := NoRsp;

    switch m.op
    case Comp:
      switch cache[c].op
      case ReadShared, ReadUnique:
        if !m.fwd | cache[c].gotComp then
          error "unexpected Comp for a read";
        endif;
        cache[c].gotComp := true;
        cache[c].ackCnt := m.ackCnt;
        TryComplete(c);
      case Upgrade:
        if cache[c].gotComp then
          error "second Comp for an Upgrade";
        endif;
        cache[c].gotComp := true;
        cache[c].ackCnt := m.ackCnt;
        if !m.fwd then
          if cache[c].st != S & cache[c].st != O then
            error "dataless Upgrade Comp for a copy that is gone";
          endif;
          cache[c].gotData := true;
          cache[c].grant := M;
          cache[c].dval := cache[c].val;
        endif;
        TryComplete(c);
      else
        error "unexpected Comp";
      endswitch;

    case CompData:
      if !IsRead(cache[c].op) then
        error "CompData without a read";
      endif;
      if cache[c].gotComp | cache[c].gotData then
        error "CompData for a read that has its data or completion";
      endif;
      cache[c].gotComp := true;
      cache[c].gotData := true;
      cache[c].grant := m.grant;
      cache[c].dval := m.val;
      cache[c].ackCnt := m.ackCnt;
      TryComplete(c);
    endswitch;
  end;

  rule "cache takes FwdData"
    fwdCh[c].valid
  ==>
  begin
    if !IsRead(cache[c].op) then
      error "FwdData without a read";
    endif;
    if cache[c].gotData then
      error "second data for one read";
    endif;
    cache[c].gotData := true;
    cache[c].grant := fwdCh[c].grant;
    cache[c].dval := fwdCh[c].val;
    undefine fwdCh[c];
    fwdCh[c].valid := false;
    TryComplete(c);
  end;

  rule "cache takes InvAck"
    invCh[c] > 0
  ==>
  begin
    invCh[c] := invCh[c] - 1;
    if cache[c].op != ReadUnique & cache[c].op != Upgrade then
      error "InvAck without an exclusive read";
    endif;
    cache[c].acks := cache[c].acks + 1;
    TryComplete(c);
  end;

endruleset;

-- home receives

ruleset c: Cache do

  rule "home takes request"
    reqCh[c] != NoReq
  ==>
  begin
    assert queue.len < QUEUE_DEPTH "line queue overflow";
    queue.e[queue.len].who := c;
    queue.e[queue.len].op := reqCh[c];
    queue.e[queue.len].ahead := queue.len - (trk.busy ? 1 : 0);
    queue.len := queue.len + 1;
    reqCh[c] := NoReq;
    RunQueue();
  end;

  -- DBIDResp leaves at the first pass, wherever the atomic sits in the
  -- queue. It reaches the cache at once, and the operand it sends back may
  -- be poisoned.
  ruleset p: boolean do
    rule "home takes atomic"
      atomReqCh[c] != NoReq
    ==>
    begin
      assert queue.len < QUEUE_DEPTH "line queue overflow";
      if trk.busy then
        cover "atomic arrives while a run writes memory" trk.wrWait;
      endif;
      queue.e[queue.len].who := c;
      queue.e[queue.len].op := atomReqCh[c];
      queue.e[queue.len].ahead := queue.len - (trk.busy ? 1 : 0);
      queue.len := queue.len + 1;
      atomReqCh[c] := NoReq;
      assert !operand[c].wait & !operand[c].got "two atomics of one cache at the home";
      operand[c].wait := true;
      cache[c].aPoison := p;
      assert !opndCh[c].valid "two operands in flight from one cache";
      opndCh[c].valid := true;
      opndCh[c].poison := p;
      RunQueue();
    end;
  endruleset;

  rule "home takes operand"
    opndCh[c].valid
  ==>
  begin
    if !operand[c].wait then
      error "WrData that no atomic expects";
    endif;
    operand[c].wait := false;
    operand[c].got := true;
    operand[c].poison := opndCh[c].poison;
    undefine opndCh[c];
    opndCh[c].valid := false;
    Step();
  end;

  rule "home takes SnpResp"
    rspCh[c].valid
  ==>
  var m: RspMsg;
  begin
    m := rspCh[c];
    undefine rspCh[c];
    rspCh[c].valid := false;
    if !trk.busy then
      error "SnpResp for an idle line";
    endif;
    if !trk.rsp[c] then
      error "SnpResp that the tracker does not expect";
    endif;
    trk.rsp[c] := false;
    if m.data then
      if trk.dGot then
        error "dirty data from two caches";
      endif;
      cover "owner data after the read and the operand" IsAtomic(trk.op) & trk.rdGot
        & operand[trk.req].got;
      trk.dGot := true;
      trk.dVal := m.val;
    endif;
    if !isundefined(trk.x) then
      if trk.x = c then
        trk.xKept := m.kept;
        trk.xPass := m.pass;
      endif;
    endif;
    cover "slow sharer answers after the read and the operand" IsAtomic(trk.op) & !m.data
      & trk.rdGot & operand[trk.req].got;
    Step();
  end;

  rule "home takes CompAck"
    ackCh[c]
  ==>
  begin
    ackCh[c] := false;
    if !trk.busy then
      error "CompAck for an idle line";
    endif;
    if !trk.ackWait | trk.req != c then
      error "CompAck that the tracker does not expect";
    endif;
    trk.ackWait := false;
    Step();
  end;

endruleset;

-- memory

ruleset ok: boolean do
  rule "memory returns the read"
    rdBusy
  ==>
  begin
    rdBusy := false;
    if !trk.busy then
      error "read data for an idle line";
    endif;
    if !trk.rdWait then
      error "read data that the tracker does not expect";
    endif;
    trk.rdWait := false;
    trk.rdGot := true;
    trk.rdFail := !ok;
    if ok then
      trk.rdVal := mem;
    else
      -- a failed read returns some other value, poisoned
      trk.rdVal := Bump(mem, 3);
    endif;
    Step();
  end;
endruleset;

rule "memory returns B"
  wrBusy
==>
begin
  mem := wrVal;
  wrBusy := false;
  undefine wrVal;
  if !trk.busy then
    error "B for an idle line";
  endif;
  if !trk.wrWait then
    error "B that the tracker does not expect";
  endif;
  PopHead();
  RunQueue();
end;

-- properties

invariant "single writer"
  forall c: Cache do
    (cache[c].st = M | cache[c].st = E) ->
      forall d: Cache do d = c | cache[d].st = I endforall
  endforall
  &
  forall c: Cache do
    forall d: Cache do
      (cache[c].st = O & cache[d].st = O) -> c = d
    endforall
  endforall;

invariant "every copy holds the last write"
  forall c: Cache do
    cache[c].st != I -> cache[c].val = lastWrite
  endforall;

invariant "inclusion"
  forall c: Cache do
    cache[c].st != I -> (dir.valid & dir.pres[c])
  endforall;

invariant "owner has its presence bit"
  (dir.valid & dir.ownerValid) -> dir.pres[dir.owner];

-- With nothing dirty in a cache or a buffer and no transaction open,
-- memory must hold the last write.
invariant "memory holds the last write when the line is at rest"
  (queue.len = 0 & !wrBusy
   & forall c: Cache do
       cache[c].st != M & cache[c].st != O
       & !(cache[c].op = WriteBack & !cache[c].bufDone)
       & !rspCh[c].valid
     endforall)
  -> mem = lastWrite;

invariant "a message is in flight while a transaction is open"
  (exists c: Cache do cache[c].op != NoReq | cache[c].aop != NoReq endexists
   | queue.len > 0)
  ->
  (rdBusy | wrBusy
   | exists c: Cache do
       reqCh[c] != NoReq | atomReqCh[c] != NoReq | snpCh[c].op != NoSnp
       | rspCh[c].valid | ackCh[c] | homeCh[c].op != NoRsp | fwdCh[c].valid
       | invCh[c] > 0 | opndCh[c].valid
     endexists);

cover "three atomics wait on the line"
  queue.len = 3 & forall i: QueueIndex do i >= 3 | IsAtomic(queue.e[i].op) endforall;
