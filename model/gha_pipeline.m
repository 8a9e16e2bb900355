-- Galago-HA home pipeline, cycle by cycle: two sets in one bank, one way a set

-- Each requester has one credit, which comes back when its own reserved
-- tracker is freed. Tracker 3 recalls victims of set 0.
const
  NUM_REQ: 3;
  NUM_LINES: 3;
  NUM_TRK: 4;
  RECALL_TRK: 3;
  NONE: 4;

type
  Req: 0..NUM_REQ-1;
  LineId: 0..NUM_LINES-1;
  SetId: 0..1;
  TrkId: 0..NUM_TRK-1;
  TrkRef: 0..NUM_TRK;
  Stage: 2..6;
  Ahead: 1..5;
  OlderCount: 0..NUM_REQ-1;

  TrkStatus: enum { Free, Held, Live, Closing };
  TrkKind: enum { TRead, TEvict, TClean, TRecall };
  OpKind: enum { NoOp, NewOp, FinalOp, WakeOp, RecallWriteOp };

  -- Lines 0 and 1 share set 0 and its single way. Line 2 owns set 1.
  DirEntry: record
    valid: boolean;
    tag: LineId;
    pres: array[Req] of boolean;
    resv: boolean;
  end;

  Tracker: record
    status: TrkStatus;
    kind: TrkKind;
    req: Req;
    line: LineId;
    succ: TrkRef;
    started: boolean;
    waitAck: boolean;
    owed: boolean;
    snooped: boolean;
    waitRecall: boolean;
    waitResp: boolean;
    miss: TrkId;
    opReq: OpKind;
    ending: boolean;
    ahead: OlderCount;
    way: boolean;
  end;

  Op: record
    kind: OpKind;
    trk: TrkId;
    set: SetId;
    bubble: boolean;
    row: DirEntry;
    stale: boolean;
    busy: boolean;
    match: array[TrkId] of boolean;
    closes: array[TrkId] of boolean;
    grant: boolean;
    greq: Req;
    gline: LineId;
  end;

  Buffer: record
    valid: boolean;
    kind: TrkKind;
    line: LineId;
    older: array[Req] of boolean;
    ahead: OlderCount;
  end;

var
  dir: array[SetId] of DirEntry;
  trk: array[TrkId] of Tracker;
  pipe: array[Stage] of Op;
  bank: array[Ahead] of boolean;
  buf: array[Req] of Buffer;
  open: array[Req] of boolean;
  holds: array[Req] of array[LineId] of boolean;
  ackIn: array[TrkId] of boolean;
  rspIn: array[TrkId] of boolean;

-- helpers

function SetOf(l: LineId): SetId;
begin
  if l = 2 then
    return 1;
  endif;
  return 0;
end;

function OthersPresent(row: DirEntry; r: Req): boolean;
begin
  return exists q: Req do q != r & row.pres[q] endexists;
end;

function Waiting(q: Req; l: LineId): boolean;
begin
  if buf[q].valid then
    return buf[q].line = l;
  endif;
  if trk[q].status != Free then
    return !trk[q].started & trk[q].line = l;
  endif;
  return false;
end;

-- The first live member of a line's chain. A closing predecessor still
-- points at it until it is freed.
function ChainHead(l: LineId): TrkId;
begin
  for t: TrkId do
    if trk[t].status = Live & trk[t].line = l then
      if !exists p: TrkId do trk[p].status = Live & trk[p].succ = t endexists then
        return t;
      endif;
    endif;
  endfor;
  error "chain without a head";
end;

function HasHead(l: LineId): boolean;
begin
  return exists t: TrkId do
    trk[t].status = Live & trk[t].line = l
    & !exists p: TrkId do trk[p].status = Live & trk[p].succ = t endexists
  endexists;
end;

-- The busy-way rule of the specification. Every allocated tracker that holds
-- a way of the set makes it busy, except a miss waiting for its fill, whose
-- way is reserved instead. With one way a set, any holder makes the way busy.
function WayBusy(s: SetId): boolean;
begin
  return exists t: TrkId do
    trk[t].status != Free & trk[t].way & !trk[t].waitRecall & SetOf(trk[t].line) = s
  endexists;
end;

procedure ClearOp(s: Stage);
begin
  undefine pipe[s];
  pipe[s].kind := NoOp;
end;

procedure FreeTracker(t: TrkId);
begin
  undefine trk[t];
  trk[t].status := Free;
  trk[t].opReq := NoOp;
end;

procedure Ending(t: TrkId);
begin
  trk[t].ending := true;
end;

-- Same-line requests start in arrival order. A request counts the older
-- requests of its line that have not started, and must count none itself.
procedure MarkStarted(t: TrkId);
var l: LineId;
begin
  assert !trk[t].started "chain member started twice";
  trk[t].started := true;
  trk[t].ending := false;
  if trk[t].kind != TRecall then
    assert trk[t].ahead = 0 "same-line request started ahead of an older one";
    l := trk[t].line;
    for q: Req do
      if q != trk[t].req & Waiting(q, l) then
        if buf[q].valid then
          buf[q].ahead := buf[q].ahead - 1;
        else
          trk[q].ahead := trk[q].ahead - 1;
        endif;
      endif;
    endfor;
  endif;
end;

-- S5 grants leave at S6, after the row that carries the new bit is written.
procedure Grant(s: Stage; r: Req; l: LineId);
begin
  assert !pipe[s].grant "two grants in one op";
  pipe[s].grant := true;
  pipe[s].greq := r;
  pipe[s].gline := l;
end;

procedure WriteMissEntry(s: Stage; m: TrkId);
begin
  pipe[s].row.valid := true;
  pipe[s].row.tag := trk[m].line;
  for r: Req do
    pipe[s].row.pres[r] := (r = trk[m].req);
  endfor;
  assert pipe[s].row.resv "miss entry written into a way it did not reserve";
  pipe[s].row.resv := false;
  assert trk[m].waitRecall "recall ends with no miss waiting";
  trk[m].waitRecall := false;
  Grant(s, trk[m].req, trk[m].line);
end;

-- The decision of a chain head, made at S5 on the row that the op read at S2.
procedure Decide(s: Stage; t: TrkId);
var l: LineId; r: Req; hit: boolean; h: TrkId;
begin
  MarkStarted(t);
  l := trk[t].line;
  hit := pipe[s].row.valid;
  if hit then
    hit := pipe[s].row.tag = l;
  endif;

  switch trk[t].kind
  case TRead:
    r := trk[t].req;
    trk[t].waitAck := true;
    trk[t].owed := false;
    trk[t].snooped := false;
    trk[t].waitRecall := false;
    trk[t].way := true;
    if hit then
      if OthersPresent(pipe[s].row, r) then
        -- snoop to the other holder, final entry on CompAck
        trk[t].snooped := true;
        trk[t].owed := true;
        pipe[s].row.pres[r] := true;
      else
        pipe[s].row.pres[r] := true;
        Grant(s, r, l);
      endif;
    elsif !pipe[s].row.valid & !pipe[s].row.resv then
      pipe[s].row.valid := true;
      pipe[s].row.tag := l;
      for q: Req do
        pipe[s].row.pres[q] := (q = r);
      endfor;
      Grant(s, r, l);
    elsif pipe[s].row.valid & !pipe[s].row.resv then
      -- victim reservation
      pipe[s].row.resv := true;
      trk[t].waitRecall := true;
      assert trk[RECALL_TRK].status = Free "recall tracker busy";
      trk[RECALL_TRK].kind := TRecall;
      trk[RECALL_TRK].line := pipe[s].row.tag;
      trk[RECALL_TRK].miss := t;
      trk[RECALL_TRK].succ := NONE;
      trk[RECALL_TRK].started := false;
      trk[RECALL_TRK].opReq := NoOp;
      trk[RECALL_TRK].way := true;
      trk[RECALL_TRK].waitRecall := false;
      if pipe[s].busy & !HasHead(pipe[s].row.tag) then
        -- busy way whose line has no live chain: woken at once
        cover "recall of a busy way woken at once" true;
        trk[RECALL_TRK].status := Live;
        trk[RECALL_TRK].opReq := WakeOp;
      elsif pipe[s].busy then
        -- Linked here, directly behind the head of the victim's chain. A
        -- separate op would leave a window in which the head hands the line
        -- to a waiting request that then finds the way reserved.
        h := ChainHead(pipe[s].row.tag);
        cover "recall linked behind a busy head" true;
        cover "recall linked ahead of a waiting request" trk[h].succ != NONE;
        trk[RECALL_TRK].status := Live;
        trk[RECALL_TRK].succ := trk[h].succ;
        trk[h].succ := RECALL_TRK;
      else
        -- starts here and joins the address match at once
        cover "recall starts from the miss" true;
        trk[RECALL_TRK].status := Live;
        MarkStarted(RECALL_TRK);
        trk[RECALL_TRK].waitResp := true;
      endif;
    else
      error "miss finds the only way reserved";
    endif;

  case TEvict:
    r := trk[t].req;
    trk[t].way := hit;
    if hit then
      pipe[s].row.pres[r] := false;
      if !OthersPresent(pipe[s].row, r) then
        pipe[s].row.valid := false;
        undefine pipe[s].row.tag;
        undefine pipe[s].row.pres;
      endif;
    endif;
    pipe[s].closes[t] := true;
    Ending(t);

  -- CleanInvalid: snoops to every holder, entry freed by a later op
  case TClean:
    trk[t].way := hit;
    trk[t].waitResp := hit;
    if hit then
      trk[t].waitResp := true;
    else
      pipe[s].closes[t] := true;
      Ending(t);
    endif;

  case TRecall:
    trk[t].waitResp := hit;
    if hit then
    else
      cover "recall finds its victim gone" true;
      WriteMissEntry(s, trk[t].miss);
      pipe[s].closes[t] := true;
      Ending(t);
    endif;
  endswitch;
end;

-- stage work

procedure StageSix();
var s: SetId; t: TrkId;
begin
  if pipe[6].kind != NoOp & !pipe[6].bubble then
    assert pipe[2].kind = NoOp "bank read and write in one cycle";
    s := pipe[6].set;
    dir[s] := pipe[6].row;
    for k: Stage do
      if k < 6 & pipe[k].kind != NoOp then
        if pipe[k].set = s & !pipe[k].bubble then
          pipe[k].stale := true;
        endif;
      endif;
    endfor;
    if pipe[6].grant then
      holds[pipe[6].greq][pipe[6].gline] := true;
    endif;
  endif;
end;

procedure StageFive();
var t: TrkId; n: TrkRef;
begin
  if pipe[5].kind = NoOp | pipe[5].bubble then
    return;
  endif;
  assert !pipe[5].stale "op decides on a row older than the last write of its set";
  t := pipe[5].trk;

  switch pipe[5].kind
  case NewOp, WakeOp:
    cover "wake op decides" pipe[5].kind = WakeOp;
    Decide(5, t);

  -- handoff or finalize
  case FinalOp:
    if trk[t].kind = TClean then
      assert pipe[5].row.valid & pipe[5].row.tag = trk[t].line "clean frees another line";
      pipe[5].row.valid := false;
      undefine pipe[5].row.tag;
      undefine pipe[5].row.pres;
    elsif trk[t].owed then
      assert pipe[5].row.valid & pipe[5].row.tag = trk[t].line "final entry of a line that left its way";
      for q: Req do
        pipe[5].row.pres[q] := (q = trk[t].req);
      endfor;
      trk[t].owed := false;
    endif;
    pipe[5].closes[t] := true;
    Ending(t);
    n := trk[t].succ;
    if n != NONE then
      trk[t].succ := NONE;
      Decide(5, n);
      cover "handoff ends its successor too" pipe[5].closes[n];
      cover "handoff to a recall" trk[n].kind = TRecall;
    endif;

  case RecallWriteOp:
    assert pipe[5].row.valid & pipe[5].row.tag = trk[t].line "recall write finds another line";
    WriteMissEntry(5, trk[t].miss);
    pipe[5].closes[t] := true;
    Ending(t);
  endswitch;
  undefine pipe[5].busy;
end;

-- S3: reduce the S2 compare. A new request that matches joins behind the
-- tail of its line's chain, then passes on as a bubble and gives back its
-- write slot.
procedure StageThree();
var t: TrkId; tail: TrkRef; members: 0..NUM_TRK;
begin
  if pipe[3].kind != NewOp then
    return;
  endif;
  t := pipe[3].trk;
  tail := NONE;
  members := 0;
  for m: TrkId do
    if pipe[3].match[m] then
      members := members + 1;
      if trk[m].succ = NONE then
        assert tail = NONE "two tails on one chain";
        tail := m;
      endif;
    endif;
  endfor;

  if members > 0 then
    assert tail != NONE "chain without a tail";
    cover "append in the closing cycle of the tail" trk[tail].status = Closing;
    cover "third member of one chain" members > 1;
    trk[tail].succ := t;
    pipe[3].bubble := true;
    bank[3] := false;
    undefine pipe[3].row;
    undefine pipe[3].stale;
    undefine pipe[3].busy;
  endif;
  undefine pipe[3].match;
end;

-- S2: allocation, RAM read, address compare against every tracker
procedure StageTwo();
var t: TrkId;
begin
  if pipe[2].kind = NoOp then
    return;
  endif;
  t := pipe[2].trk;
  pipe[2].row := dir[pipe[2].set];
  pipe[2].stale := false;
  if pipe[2].kind = NewOp then
    for m: TrkId do
      pipe[2].match[m] := m != t & trk[m].status = Live & trk[m].line = trk[t].line;
      cover "compare skips a closing tracker of the line"
        trk[m].status = Closing & trk[m].line = trk[t].line;
    endfor;
    trk[t].status := Live;
  endif;
end;

-- S1 candidates, judged on the registers at the start of the cycle

-- set interlock: S2 to S5; the bank slot keeps the S6 write apart
function SetBusy(s: SetId): boolean;
begin
  return exists k: Stage do
    k <= 5 & pipe[k].kind != NoOp & pipe[k].set = s & !pipe[k].bubble
  endexists;
end;

function BankFree(): boolean;
begin
  return !bank[1] & !bank[5];
end;

-- A buffered request waits for every older buffered request of its line.
function Eligible(r: Req): boolean;
begin
  if !buf[r].valid then
    return false;
  endif;
  if exists q: Req do
       q != r & buf[r].older[q] & buf[q].valid & buf[q].line = buf[r].line
     endexists then
    return false;
  endif;
  return BankFree() & !SetBusy(SetOf(buf[r].line));
end;

function Oldest(r: Req): boolean;
begin
  return !exists q: Req do q != r & buf[r].older[q] & Eligible(q) endexists;
end;

function OpReady(t: TrkId; k: OpKind): boolean;
begin
  return trk[t].opReq = k & BankFree() & !SetBusy(SetOf(trk[t].line));
end;

procedure Issue(var next: Op; k: OpKind; t: TrkId);
begin
  next.kind := k;
  next.trk := t;
  next.set := SetOf(trk[t].line);
  next.bubble := false;
  for u: TrkId do
    next.closes[u] := false;
  endfor;
  next.grant := false;
  bank[1] := true;
  bank[5] := true;
  if k != NewOp then
    trk[t].opReq := NoOp;
  endif;
end;

procedure Pick(var next: Op);
var done: boolean; r: Req;
begin
  done := false;

  -- handoff and finalize, wake, back-invalidation
  for t: TrkId do
    if !done & OpReady(t, FinalOp) then
      Issue(next, FinalOp, t);
      done := true;
    endif;
  endfor;
  for t: TrkId do
    if !done & OpReady(t, WakeOp) then
      Issue(next, WakeOp, t);
      done := true;
    endif;
  endfor;
  for t: TrkId do
    if !done & OpReady(t, RecallWriteOp) then
      Issue(next, RecallWriteOp, t);
      done := true;
    endif;
  endfor;

  -- new requests, oldest first
  for q: Req do
    if !done & Eligible(q) & Oldest(q) then
      done := true;
      r := q;
    endif;
  endfor;
  if done & next.kind = NoOp then
    assert trk[r].status = Free "requester tracker still busy";
    trk[r].kind := buf[r].kind;
    trk[r].req := r;
    trk[r].line := buf[r].line;
    trk[r].succ := NONE;
    trk[r].started := false;
    trk[r].opReq := NoOp;
    trk[r].ahead := buf[r].ahead;
    trk[r].way := false;
    trk[r].waitRecall := false;
    trk[r].status := Held;
    Issue(next, NewOp, r);
    undefine buf[r];
    buf[r].valid := false;
    for q: Req do
      if buf[q].valid then
        buf[q].older[r] := false;
      endif;
    endfor;
  endif;
end;

startstate
begin
  for s: SetId do
    undefine dir[s];
    dir[s].valid := false;
    dir[s].resv := false;
  endfor;
  for t: TrkId do
    FreeTracker(t);
    ackIn[t] := false;
    rspIn[t] := false;
  endfor;
  for k: Stage do
    ClearOp(k);
  endfor;
  for a: Ahead do
    bank[a] := false;
  endfor;
  for r: Req do
    undefine buf[r];
    buf[r].valid := false;
    open[r] := false;
    for l: LineId do
      holds[r][l] := false;
    endfor;
  endfor;
end;

-- inputs of the coming cycle

procedure Arrive(r: Req; l: LineId; k: TrkKind);
begin
  open[r] := true;
  buf[r].valid := true;
  buf[r].line := l;
  buf[r].kind := k;
  buf[r].ahead := 0;
  for q: Req do
    buf[r].older[q] := q != r & buf[q].valid;
    if q != r & Waiting(q, l) then
      buf[r].ahead := buf[r].ahead + 1;
    endif;
  endfor;
end;

ruleset r: Req; l: LineId do
  rule "read arrives"
    !open[r] & !holds[r][l]
  ==>
  begin
    Arrive(r, l, TRead);
  end;

  rule "CleanInvalid arrives"
    !open[r] & !holds[r][l]
  ==>
  begin
    Arrive(r, l, TClean);
  end;

  -- the copy leaves the cache when the Evict is sent
  rule "Evict arrives"
    !open[r] & holds[r][l]
  ==>
  begin
    holds[r][l] := false;
    Arrive(r, l, TEvict);
  end;
endruleset;

ruleset t: TrkId do
  rule "CompAck arrives"
    !ackIn[t] & trk[t].status = Live & trk[t].kind = TRead & trk[t].started
    & trk[t].waitAck & !trk[t].waitRecall & trk[t].opReq = NoOp
    & !trk[t].ending & (trk[t].snooped | holds[trk[t].req][trk[t].line])
    & forall k: Stage do pipe[k].kind = NoOp | pipe[k].trk != t | pipe[k].bubble endforall
  ==>
  begin
    ackIn[t] := true;
  end;
endruleset;

ruleset t: TrkId do
  rule "snoop responses arrive"
    !rspIn[t] & trk[t].status = Live & (trk[t].kind = TRecall | trk[t].kind = TClean)
    & trk[t].started & trk[t].waitResp
  ==>
  begin
    rspIn[t] := true;
  end;
endruleset;

-- one clock edge

rule "clock"
  true
==>
var closing: array[TrkId] of boolean; closeNow: array[TrkId] of boolean; t: TrkId; next: Op;
begin
  for u: TrkId do
    closing[u] := trk[u].status = Closing;
    closeNow[u] := false;
  endfor;

  -- response port
  for u: TrkId do
    if ackIn[u] then
      ackIn[u] := false;
      trk[u].waitAck := false;
      if trk[u].snooped then
        for q: Req do
          holds[q][trk[u].line] := (q = trk[u].req);
        endfor;
      endif;
      if trk[u].succ != NONE | trk[u].owed then
        trk[u].opReq := FinalOp;
      else
        Ending(u);
        closeNow[u] := true;
      endif;
    endif;
  endfor;
  for u: TrkId do
    if rspIn[u] then
      rspIn[u] := false;
      trk[u].waitResp := false;
      for r: Req do
        holds[r][trk[u].line] := false;
      endfor;
      if trk[u].kind = TRecall then
        trk[u].opReq := RecallWriteOp;
      else
        trk[u].opReq := FinalOp;
      endif;
    endif;
  endfor;

  -- S3 reads the way holders of its set from the registers of this cycle
  if pipe[3].kind != NoOp then
    pipe[3].busy := WayBusy(pipe[3].set);
  endif;

  -- S1 sees the registers of this cycle, so it runs before the stages
  undefine next;
  next.kind := NoOp;
  Pick(next);
  StageSix();
  StageFive();
  StageThree();
  StageTwo();

  -- an op closes the trackers it ended after its row write, which can be
  -- two for a handoff whose successor ends at its own decision
  if pipe[6].kind != NoOp then
    if !pipe[6].bubble then
      for u: TrkId do
        if pipe[6].closes[u] then
          closeNow[u] := true;
        endif;
      endfor;
    endif;
  endif;

  -- free one cycle after the close, waking a successor linked up to and
  -- including the closing cycle
  for u: TrkId do
    if closing[u] then
      assert trk[u].started "chain member freed without being woken";
      if trk[u].succ != NONE then
        t := trk[u].succ;
        assert trk[t].opReq = NoOp & !trk[t].started "successor woken twice";
        trk[t].opReq := WakeOp;
        if !trk[t].way then
          trk[t].way := trk[u].way;
        endif;
      endif;
      if trk[u].kind != TRecall then
        open[trk[u].req] := false;
      endif;
      FreeTracker(u);
    endif;
  endfor;
  for u: TrkId do
    if closeNow[u] then
      trk[u].status := Closing;
    endif;
  endfor;

  -- advance
  pipe[6] := pipe[5];
  pipe[5] := pipe[4];
  pipe[4] := pipe[3];
  pipe[3] := pipe[2];
  pipe[2] := next;
  for a: Ahead do
    if a < 5 then
      bank[a] := bank[a + 1];
    else
      bank[a] := false;
    endif;
  endfor;
end;

-- properties

cover "both sets in the pipeline"
  exists j: Stage do exists k: Stage do
    pipe[j].kind != NoOp & pipe[k].kind != NoOp & pipe[j].set = 0 & pipe[k].set = 1
  endexists endexists;

invariant "inclusion"
  forall r: Req do forall l: LineId do
    holds[r][l] -> (dir[SetOf(l)].valid & dir[SetOf(l)].tag = l & dir[SetOf(l)].pres[r])
  endforall endforall;

invariant "one head per chain"
  forall t: TrkId do forall u: TrkId do
    (t != u & trk[t].status = Live & trk[u].status = Live
     & trk[t].started & trk[u].started & !trk[t].ending & !trk[u].ending)
    -> trk[t].line != trk[u].line
  endforall endforall;

invariant "one predecessor per chain member"
  forall t: TrkId do forall u: TrkId do forall v: TrkId do
    (t != u & trk[t].status != Free & trk[u].status != Free & trk[t].succ = v)
    -> trk[u].succ != v
  endforall endforall endforall;

invariant "no lost or duplicated request"
  forall r: Req do
    open[r] = (buf[r].valid | trk[r].status != Free)
    & !(buf[r].valid & trk[r].status != Free)
  endforall;

liveness "every request can finish"
  forall r: Req do !open[r] endforall
  & forall t: TrkId do trk[t].status = Free endforall;
