-- Latur-L2 bank tag pipeline model

const
  NCORE: 2;
  NLINE: 2;
  NWAY: 2;
  NMSHR: 2;
  NWBB: 1;
  RB_SLOTS: 2;
  RSP_SLOTS: 2;
  MERGE_MAX: 2;
  MAX_OUT: 3;
  EGQ_DEPTH: 7;
  DP_DEPTH: 3;
  REQ_BUDGET: 3;
  DBE_BUDGET: 1;
  -- make model adds two snoop runs without the clean: three lines with one
  -- request per L1, and one way with two requests per L1
  SNP_BUDGET: 0;
  CLEAN_BUDGET: 1;
  -- the home node sends SNP_SHARED as well as SNP_INV
  SNP_SHARED_TOO: true;

  -- L1s may drop clean lines without EVICT
  SILENT_DROP: false;
  -- L1s send RD_SHARED only, and never store
  READS_ONLY: false;

  -- Rules under test. Each of the first four set false gives a known
  -- counterexample. Without T5 in the busy list the model finds no error.
  PARK_FREES_SLOT: true;
  DPIPE_INTERLOCK: true;
  LIVE_WAKE_CHECK: true;
  CLEAN_DBE_DISCARD: true;
  WRITE_STAGE_INTERLOCK: true;
  -- Set true, a recovery waiting for a WBB entry also holds its set against
  -- snoops and the merge and finish passes of cleans, as an older RTL did, and
  -- the model deadlocks. The RTL holds only requests and maintenance passes.
  RECOVERY_HOLDS_ALL: false;
  -- Set false, a miss may choose the way of a snoop in its probe phase as its
  -- victim, and the snoop loses its line.
  SNOOP_VICTIM_EXCLUSION: true;

type
  Core: scalarset(NCORE);
  Line: scalarset(NLINE);
  Way: 0..NWAY-1;
  MshrId: 0..NMSHR-1;
  WbbId: 0..NWBB-1;
  Slot: 0..RB_SLOTS-1;
  Txn: 0..MAX_OUT-1;
  Age: 0..NCORE*RB_SLOTS-1;
  EgIdx: 0..EGQ_DEPTH-1;
  Stage: 1..5;
  DpIdx: 0..DP_DEPTH-1;
  AckIdx: 0..MERGE_MAX-1;
  WayFind: -1..NWAY-1;
  MshrFind: -1..NMSHR-1;
  WbbFind: -1..NWBB-1;
  CoreSet: array [Core] of boolean;

  L1State: enum { I, S, E, M };
  L2State: enum { L2_I, L2_S, L2_E, L2_M };
  Opcode: enum { RD_SHARED, RD_UNIQUE, UPGRADE, WRITE_BACK, EVICT, WRITE_PARTIAL };

  -- L1 side
  L1Line: record
    st: L1State;
    fresh: boolean;
  end;
  L1Txn: record
    valid: boolean;
    op: Opcode;
    line: Line;
    rank: Txn;
    answered: boolean;
    wbfresh: boolean;
  end;
  L1Cache: record
    line: array [Line] of L1Line;
    txn: array [Txn] of L1Txn;
  end;

  -- lt_egress, one in-order queue per core
  IssuerKind: enum { IS_MSHR, IS_WBB, IS_SNP };
  MsgKind: enum { MSG_DATA, MSG_GRANT, MSG_ACK, MSG_PRB };
  Msg: record
    kind: MsgKind;
    txn: Txn;
    grant: L1State;
    fresh: boolean;
    line: Line;
    inv: boolean;
    issuer: IssuerKind;
    idx: MshrId;
  end;
  EgQueue: record
    n: 0..EGQ_DEPTH;
    m: array [EgIdx] of Msg;
  end;

  -- request buffer and replay queue
  RbStatus: enum { RB_FREE, RB_NEW, RB_PIPE, RB_PARKED, RB_DATA };
  Wake: enum { WK_MSHR, WK_WBB, WK_ANY_MSHR, WK_WAY, WK_LINE, WK_SNOOP, WK_NOW };
  RbEntry: record
    status: RbStatus;
    op: Opcode;
    line: Line;
    txn: Txn;
    wbfresh: boolean;
    age: Age;
    rsp: boolean;
    wake: Wake;
    widx: MshrId;
    woken: boolean;
    recover: boolean;
  end;

  -- tag pipeline and data pipe
  PassKind: enum { P_REQ, P_CPL, P_SNP_LOOKUP, P_SNP_COMPLETE, P_CLEAN, P_INTERNAL };
  PipeOp: record
    valid: boolean;
    kind: PassKind;
    core: Core;
    slot: Slot;
    idx: MshrId;
    wbbSeen: boolean;
    wbbIdx: WbbId;
    recover: boolean;
    replay: boolean;
  end;
  AckRef: record
    valid: boolean;
    core: Core;
    txn: Txn;
  end;
  DopKind: enum { DOP_RD_HIT, DOP_RMW, DOP_RESPOND };
  DataOp: record
    valid: boolean;
    kind: DopKind;
    core: Core;
    slot: Slot;
    freeRb: boolean;
    way: Way;
    line: Line;
    dbe: boolean;
    rspKind: MsgKind;
    rspCore: Core;
    rspTxn: Txn;
    rspGrant: L1State;
    rspFresh: boolean;
    rspValid: boolean;
    dirty: boolean;
    acks: array [AckIdx] of AckRef;
  end;

  -- bank tables
  TagEntry: record
    st: L2State;
    line: Line;
    pres: CoreSet;
    excl: boolean;
    fresh: boolean;
  end;
  MshrKind: enum { MK_MISS, MK_UPGRADE, MK_PROBE };
  Fabric: enum { FB_NONE, FB_WAIT, FB_DONE };
  Mshr: record
    valid: boolean;
    kind: MshrKind;
    line: Line;
    way: Way;
    core: Core;
    txn: Txn;
    op: Opcode;
    fabric: Fabric;
    unique: boolean;
    fillE: boolean;
    victim: boolean;
    victimIdx: WbbId;
    probing: CoreSet;
    inv: boolean;
    keep: CoreSet;
    bufFresh: boolean;
    baseFresh: boolean;
    l1Dirty: boolean;
    stores: 0..MERGE_MAX;
    acks: array [AckIdx] of AckRef;
    snoopInv: boolean;
    rsp: boolean;
    later: CoreSet;
  end;
  Wbb: record
    valid: boolean;
    line: Line;
    dirty: boolean;
    fresh: boolean;
    probing: CoreSet;
    sent: boolean;
    clean: boolean;
    way: Way;
    merge: boolean;
    finish: boolean;
    passing: boolean;
  end;
  CleanState: enum { CL_IDLE, CL_WAIT, CL_PIPE };
  Clean: record
    st: CleanState;
    line: Line;
  end;
  SnpState: enum { SN_IDLE, SN_NEW, SN_PIPE, SN_PROBING, SN_RETRY, SN_READY };
  Snoop: record
    st: SnpState;
    inv: boolean;
    line: Line;
    probing: CoreSet;
    keep: CoreSet;
    l1Dirty: boolean;
    l1Fresh: boolean;
    woken: boolean;
    upgradeRow: boolean;
  end;

var
  l1: array [Core] of L1Cache;
  egq: array [Core] of EgQueue;
  rb: array [Core] of array [Slot] of RbEntry;
  rspFree: array [Core] of 0..RSP_SLOTS;
  pipe: array [Stage] of PipeOp;
  dpq: array [DpIdx] of DataOp;
  dpn: 0..DP_DEPTH;
  tag: array [Way] of TagEntry;
  mshr: array [MshrId] of Mshr;
  wbb: array [WbbId] of Wbb;
  snp: Snoop;
  cln: Clean;
  heldQ: boolean;
  recoverQ: boolean;
  homeFresh: array [Line] of boolean;
  homeListed: array [Line] of boolean;
  reqBudget: 0..REQ_BUDGET;
  dbeBudget: 0..DBE_BUDGET;
  snpBudget: 0..SNP_BUDGET;
  cleanBudget: 0..CLEAN_BUDGET;
  idle: boolean;

-------------------------------------------------------------------------------
-- Lookups

function TagWay(l: Line): WayFind;
begin
  for w: Way do
    if tag[w].st != L2_I & tag[w].line = l then return w; end;
  end;
  return -1;
end;

function MshrOf(l: Line): MshrFind;
begin
  for m: MshrId do
    if mshr[m].valid & mshr[m].line = l then return m; end;
  end;
  return -1;
end;

function WbbOf(l: Line): WbbFind;
begin
  for e: WbbId do
    if wbb[e].valid & wbb[e].line = l then return e; end;
  end;
  return -1;
end;

function FreeMshr(): MshrFind;
begin
  for m: MshrId do
    if !mshr[m].valid then return m; end;
  end;
  return -1;
end;

function FreeWbb(): WbbFind;
begin
  for e: WbbId do
    if !wbb[e].valid then return e; end;
  end;
  return -1;
end;

-- A clean in flight keeps its line in the tag array until its finish pass, so
-- its way is locked like the target way of an MSHR.
function Locked(w: Way): boolean;
begin
  return (exists m: MshrId do mshr[m].valid & mshr[m].way = w end)
         | (exists e: WbbId do wbb[e].valid & wbb[e].clean & wbb[e].way = w end);
end;

function CleanOf(l: Line): boolean;
begin
  return exists e: WbbId do wbb[e].valid & wbb[e].clean & wbb[e].line = l end;
end;

function AnyCore(p: CoreSet): boolean;
begin
  return exists c: Core do p[c] end;
end;

function NeedsRsp(op: Opcode): boolean;
begin
  return op = RD_SHARED | op = RD_UNIQUE | op = UPGRADE;
end;

function RbValid(c: Core; s: Slot): boolean;
begin
  return rb[c][s].status != RB_FREE;
end;

function RbCount(): 0..NCORE*RB_SLOTS;
var n: 0..NCORE*RB_SLOTS;
begin
  n := 0;
  for c: Core do
    for s: Slot do
      if RbValid(c, s) then n := n + 1; end;
    end;
  end;
  return n;
end;

-- A snoop holds its line from the T4 of a lookup that sends probes to the T4
-- of its complete pass.
function SnoopHolds(): boolean;
begin
  return snp.st = SN_PROBING | snp.st = SN_READY
         | (snp.st = SN_PIPE & exists x: Stage do
              x != 5 & pipe[x].valid & pipe[x].kind = P_SNP_COMPLETE
            end);
end;

function SnoopHoldsLine(l: Line): boolean;
begin
  return SnoopHolds() & snp.line = l;
end;

function SnoopWay(w: Way): boolean;
begin
  return SnoopHolds() & tag[w].st != L2_I & tag[w].line = snp.line;
end;

-- A way can be chosen as a victim unless an MSHR or a clean has locked it or
-- a snoop in its probe phase holds its line.
function Eligible(w: Way): boolean;
begin
  return !Locked(w) & !(SNOOP_VICTIM_EXCLUSION & SnoopWay(w));
end;

function OlderSameLine(c: Core; s: Slot; parkedOnly: boolean): boolean;
begin
  return exists c2: Core do exists s2: Slot do
    RbValid(c2, s2) & !(c2 = c & s2 = s)
    & rb[c2][s2].line = rb[c][s].line & rb[c2][s2].age < rb[c][s].age
    & (!parkedOnly | rb[c2][s2].status = RB_PARKED)
  end end;
end;

function ParkedSameLine(c: Core; s: Slot): boolean;
begin
  return exists c2: Core do exists s2: Slot do
    !(c2 = c & s2 = s) & rb[c2][s2].status = RB_PARKED & rb[c2][s2].line = rb[c][s].line
  end end;
end;

-------------------------------------------------------------------------------
-- Data versions

-- Mark every copy of a line stale; the writer marks its own copy afterwards.
-- A response already in lt_egress is ordered before the store and keeps its
-- value.
procedure Stale(l: Line);
begin
  for c: Core do
    if l1[c].line[l].st != I then l1[c].line[l].fresh := false; end;
    for k: Txn do
      if l1[c].txn[k].valid & l1[c].txn[k].line = l & l1[c].txn[k].op = WRITE_BACK then
        l1[c].txn[k].wbfresh := false;
      end;
    end;
    for s: Slot do
      if RbValid(c, s) & rb[c][s].line = l & rb[c][s].op = WRITE_BACK then
        rb[c][s].wbfresh := false;
      end;
    end;
  end;
  for w: Way do
    if tag[w].st != L2_I & tag[w].line = l then tag[w].fresh := false; end;
  end;
  for m: MshrId do
    if mshr[m].valid & mshr[m].line = l then mshr[m].bufFresh := false; end;
  end;
  for e: WbbId do
    if wbb[e].valid & wbb[e].line = l then wbb[e].fresh := false; end;
  end;
  if snp.st != SN_IDLE & snp.line = l & snp.l1Dirty then snp.l1Fresh := false; end;
  homeFresh[l] := false;
end;

-------------------------------------------------------------------------------
-- Egress and L1 transactions

procedure Enqueue(c: Core; msg: Msg);
begin
  assert egq[c].n < EGQ_DEPTH "egress queue overflow";
  egq[c].m[egq[c].n] := msg;
  egq[c].n := egq[c].n + 1;
end;

-- Record the answer to a request and check its order against the core's
-- older requests to the same line.
procedure Answer(c: Core; k: Txn; kind: MsgKind; grant: L1State; fresh: boolean);
var msg: Msg;
begin
  assert l1[c].txn[k].valid & !l1[c].txn[k].answered "second answer to one request";
  for j: Txn do
    if l1[c].txn[j].valid & !l1[c].txn[j].answered & l1[c].txn[j].line = l1[c].txn[k].line
       & l1[c].txn[j].rank < l1[c].txn[k].rank then
      error "same-line requests of one core answered out of acceptance order";
    end;
  end;
  l1[c].txn[k].answered := true;
  undefine msg;
  msg.kind := kind;
  msg.txn := k;
  msg.line := l1[c].txn[k].line;
  if kind = MSG_DATA | kind = MSG_GRANT then msg.grant := grant; end;
  if kind = MSG_DATA then msg.fresh := fresh; end;
  Enqueue(c, msg);
end;

procedure Probe(cores: CoreSet; l: Line; inv: boolean; issuer: IssuerKind; idx: MshrId);
var msg: Msg;
begin
  undefine msg;
  msg.kind := MSG_PRB;
  msg.line := l;
  msg.inv := inv;
  msg.issuer := issuer;
  msg.idx := idx;
  for c: Core do
    if cores[c] then Enqueue(c, msg); end;
  end;
end;

procedure FreeTxn(c: Core; k: Txn);
var r: Txn;
begin
  r := l1[c].txn[k].rank;
  undefine l1[c].txn[k];
  l1[c].txn[k].valid := false;
  for j: Txn do
    if l1[c].txn[j].valid & l1[c].txn[j].rank > r then
      l1[c].txn[j].rank := l1[c].txn[j].rank - 1;
    end;
  end;
end;

-------------------------------------------------------------------------------
-- Request buffer and wake-ups

procedure ReleaseRsp(c: Core; s: Slot);
begin
  if rb[c][s].rsp then
    rspFree[c] := rspFree[c] + 1;
    rb[c][s].rsp := false;
  end;
end;

procedure WakeLine();
begin
  for c: Core do
    for s: Slot do
      if rb[c][s].status = RB_PARKED & !rb[c][s].woken & rb[c][s].wake = WK_LINE
         & !OlderSameLine(c, s, false) then
        rb[c][s].woken := true;
      end;
    end;
  end;
end;

procedure RbFree(c: Core; s: Slot);
var a: Age;
begin
  assert !rb[c][s].rsp "request left the buffer holding a response slot";
  a := rb[c][s].age;
  undefine rb[c][s];
  rb[c][s].status := RB_FREE;
  for c2: Core do
    for s2: Slot do
      if RbValid(c2, s2) & rb[c2][s2].age > a then
        rb[c2][s2].age := rb[c2][s2].age - 1;
      end;
    end;
  end;
  WakeLine();
end;

procedure Park(c: Core; s: Slot; wake: Wake; idx: MshrId; woken: boolean);
begin
  if PARK_FREES_SLOT then ReleaseRsp(c, s); end;
  rb[c][s].status := RB_PARKED;
  rb[c][s].wake := wake;
  if wake = WK_MSHR | wake = WK_WBB then
    rb[c][s].widx := idx;
  else
    undefine rb[c][s].widx;
  end;
  rb[c][s].woken := woken;
end;

procedure WakeOn(wake: Wake; idx: MshrId);
begin
  for c: Core do
    for s: Slot do
      if rb[c][s].status = RB_PARKED & rb[c][s].wake = wake
         & ((wake != WK_MSHR & wake != WK_WBB) | rb[c][s].widx = idx) then
        rb[c][s].woken := true;
      end;
    end;
  end;
end;

-- A free MSHR or WBB entry goes to the oldest request waiting for one. The
-- grant is kept level-sensitive so that a woken request that parks elsewhere
-- passes the resource on to the next one.
procedure WakeAny(wake: Wake; free: 0..NMSHR);
var woken: 0..NCORE*RB_SLOTS;
var best: -1..NCORE*RB_SLOTS;
var bc: Core;
var bs: Slot;
begin
  woken := 0;
  for c: Core do
    for s: Slot do
      if rb[c][s].status = RB_PARKED & rb[c][s].wake = wake & rb[c][s].woken then
        woken := woken + 1;
      end;
    end;
  end;
  if woken < free then
    best := -1;
    for c: Core do
      for s: Slot do
        if rb[c][s].status = RB_PARKED & rb[c][s].wake = wake & !rb[c][s].woken
           & (best = -1 | rb[c][s].age < best) then
          best := rb[c][s].age;
          bc := c;
          bs := s;
        end;
      end;
    end;
    if best != -1 then rb[bc][bs].woken := true; end;
  end;
end;

procedure Wakers();
var nm: 0..NMSHR;
begin
  nm := 0;
  for m: MshrId do
    if !mshr[m].valid then nm := nm + 1; end;
  end;
  WakeAny(WK_ANY_MSHR, nm);
end;

procedure SnoopWake();
begin
  if snp.st = SN_RETRY then snp.woken := true; end;
end;

-- Any WBB release wakes the requests that wait for a way, because the way
-- lock of a clean or the room for a victim may have gone with it.
procedure FreeWbbEntry(e: WbbId);
begin
  undefine wbb[e];
  wbb[e].valid := false;
  WakeOn(WK_WBB, e);
  WakeOn(WK_WAY, 0);
  Wakers();
end;

procedure FreeSnoop();
begin
  undefine snp;
  snp.st := SN_IDLE;
  WakeOn(WK_SNOOP, 0);
  WakeOn(WK_WAY, 0);
end;

-------------------------------------------------------------------------------
-- Data pipe

procedure ClearDop(var d: DataOp);
begin
  undefine d;
  d.valid := false;
end;

procedure NewRespond(var d: DataOp);
begin
  undefine d;
  d.valid := true;
  d.kind := DOP_RESPOND;
  d.freeRb := false;
  d.rspValid := false;
  d.dirty := false;
  for a: AckIdx do
    undefine d.acks[a];
    d.acks[a].valid := false;
  end;
end;

-- Start the clean-line recovery: withhold the answer and replay the request,
-- which invalidates the line before anything else reaches the set.
procedure StartRecovery(c: Core; s: Slot);
begin
  if PARK_FREES_SLOT then ReleaseRsp(c, s); end;
  rb[c][s].status := RB_PARKED;
  rb[c][s].wake := WK_NOW;
  undefine rb[c][s].widx;
  rb[c][s].woken := true;
  rb[c][s].recover := true;
end;

-- The data array is one-port and shared with fills and victim reads, so an
-- operation waits in the in-order queue for any number of cycles.
procedure DataDone();
var d: DataOp;
var f: boolean;
var k: Txn;
begin
  d := dpq[0];
  for i: DpIdx do
    if i + 1 < dpn then dpq[i] := dpq[i + 1]; end;
  end;
  dpn := dpn - 1;
  ClearDop(dpq[dpn]);
  if d.valid then
    switch d.kind
    case DOP_RD_HIT:
      if d.dbe then
        StartRecovery(d.core, d.slot);
      else
        k := rb[d.core][d.slot].txn;
        Answer(d.core, k, MSG_DATA, d.rspGrant, tag[d.way].fresh);
        rb[d.core][d.slot].rsp := false;
        RbFree(d.core, d.slot);
      end;
    case DOP_RMW:
      k := rb[d.core][d.slot].txn;
      if d.dbe & CLEAN_DBE_DISCARD then
        StartRecovery(d.core, d.slot);
      else
        -- a store merged into a word with a double-bit error cannot be the
        -- line's current value
        f := tag[d.way].fresh & !d.dbe;
        Stale(d.line);
        tag[d.way].fresh := f;
        tag[d.way].st := L2_M;
        Answer(d.core, k, MSG_ACK, I, false);
        RbFree(d.core, d.slot);
      end;
    case DOP_RESPOND:
      if d.rspValid then
        Answer(d.rspCore, d.rspTxn, d.rspKind, d.rspGrant, d.rspFresh);
      end;
      for a: AckIdx do
        if d.acks[a].valid then
          Answer(d.acks[a].core, d.acks[a].txn, MSG_ACK, I, false);
        end;
      end;
      if d.freeRb then
        rb[d.core][d.slot].rsp := false;
        RbFree(d.core, d.slot);
      end;
    end;
  end;
end;

-------------------------------------------------------------------------------
-- T4 decisions

procedure AllocWbb(e: WbbId; w: Way);
begin
  wbb[e].valid := true;
  wbb[e].line := tag[w].line;
  wbb[e].dirty := tag[w].st = L2_M;
  wbb[e].fresh := tag[w].fresh;
  wbb[e].probing := tag[w].pres;
  wbb[e].sent := false;
  wbb[e].clean := false;
  wbb[e].way := w;
  wbb[e].merge := false;
  wbb[e].finish := false;
  wbb[e].passing := false;
  Probe(tag[w].pres, tag[w].line, true, IS_WBB, e);
end;

procedure InvalidateTag(w: Way);
begin
  undefine tag[w];
  tag[w].st := L2_I;
end;

procedure NewMshr(m: MshrId; kind: MshrKind; c: Core; s: Slot; w: Way);
begin
  undefine mshr[m];
  mshr[m].valid := true;
  mshr[m].kind := kind;
  mshr[m].line := rb[c][s].line;
  mshr[m].way := w;
  mshr[m].core := c;
  mshr[m].txn := rb[c][s].txn;
  mshr[m].op := rb[c][s].op;
  mshr[m].fabric := FB_NONE;
  mshr[m].unique := rb[c][s].op != RD_SHARED;
  mshr[m].victim := false;
  for c2: Core do
    mshr[m].probing[c2] := false;
    mshr[m].keep[c2] := false;
  end;
  mshr[m].l1Dirty := false;
  mshr[m].stores := 0;
  for a: AckIdx do
    undefine mshr[m].acks[a];
    mshr[m].acks[a].valid := false;
  end;
  mshr[m].snoopInv := false;
  mshr[m].rsp := false;
  for c2: Core do mshr[m].later[c2] := false; end;
end;

-- Add a store to an MSHR. Before the fill the store rides on the value the
-- fill will bring, after it on the buffer.
procedure MergeStore(m: MshrId; c: Core; k: Txn);
var f: boolean;
begin
  if mshr[m].kind = MK_PROBE then
    -- applied by the completion pass, after the L1 data is in
  elsif mshr[m].fabric = FB_DONE then
    f := mshr[m].bufFresh;
    Stale(mshr[m].line);
    mshr[m].bufFresh := f;
  else
    if mshr[m].stores = 0 then mshr[m].baseFresh := homeFresh[mshr[m].line]; end;
    Stale(mshr[m].line);
  end;
  mshr[m].acks[mshr[m].stores].valid := true;
  mshr[m].acks[mshr[m].stores].core := c;
  mshr[m].acks[mshr[m].stores].txn := k;
  mshr[m].stores := mshr[m].stores + 1;
end;

function MergeOk(m: MshrId): boolean;
begin
  return mshr[m].kind != MK_PROBE & mshr[m].op = WRITE_PARTIAL & mshr[m].unique
         & mshr[m].stores < MERGE_MAX;
end;

-- Hand the request over to a new MSHR
procedure TakeOver(c: Core; s: Slot);
begin
  ReleaseRsp(c, s);
  RbFree(c, s);
end;

-- Clean-line recovery: drop the L2 copy without writing it back, invalidating
-- its L1 copies through a WBB entry
procedure DecideRecover(op: PipeOp);
var c: Core;
var s: Slot;
var w: WayFind;
var e: WbbFind;
begin
  c := op.core;
  s := op.slot;
  rb[c][s].recover := false;
  w := TagWay(rb[c][s].line);
  if w = -1 then
    Park(c, s, WK_NOW, 0, true);
  elsif !AnyCore(tag[w].pres) then
    InvalidateTag(w);
    Park(c, s, WK_NOW, 0, true);
  else
    e := FreeWbb();
    assert e != -1 "recovery pass without a WBB entry";
    AllocWbb(e, w);
    wbb[e].dirty := false;
    InvalidateTag(w);
    Park(c, s, WK_WBB, e, false);
  end;
end;

procedure DecideRequest(op: PipeOp; var d: DataOp);
var c: Core;
var s: Slot;
var l: Line;
var w: WayFind;
var m: MshrFind;
var e: WbbFind;
var v: WayFind;
var others: CoreSet;
var holder: boolean;
var grant: L1State;
begin
  c := op.core;
  s := op.slot;
  l := rb[c][s].line;
  rb[c][s].status := RB_PIPE;

  cover "a request of another line reaches T4 during a snoop's probe phase"
    SNP_BUDGET = 0 | (SnoopHolds() & snp.line != l);

  -- snoop in its probe phase on the line
  if SnoopHoldsLine(l) then
    Park(c, s, WK_SNOOP, 0, false);
    return;
  end;

  -- WBB entry seen by the T1 CAM, dropped if it was released since
  if op.wbbSeen then
    if LIVE_WAKE_CHECK then
      Park(c, s, WK_WBB, op.wbbIdx, !(wbb[op.wbbIdx].valid & wbb[op.wbbIdx].line = l));
    else
      Park(c, s, WK_WBB, op.wbbIdx, false);
    end;
    return;
  end;

  -- MSHR on the line
  m := MshrOf(l);
  if m != -1 then
    if rb[c][s].op = WRITE_PARTIAL & MergeOk(m) & (op.replay | !ParkedSameLine(c, s)) then
      MergeStore(m, c, rb[c][s].txn);
      TakeOver(c, s);
    else
      Park(c, s, WK_MSHR, m, false);
    end;
    return;
  end;

  -- a new request queues behind a parked request of its line
  if !op.replay & ParkedSameLine(c, s) then
    Park(c, s, WK_LINE, 0, !OlderSameLine(c, s, false));
    return;
  end;

  w := TagWay(l);

  -- hit
  if w != -1 then
    others := tag[w].pres;
    others[c] := false;
    holder := false;
    for c2: Core do
      if others[c2] then holder := true; end;
    end;

    switch rb[c][s].op
    case WRITE_BACK:
      NewRespond(d);
      if tag[w].excl & tag[w].pres[c] & !holder then
        tag[w].fresh := rb[c][s].wbfresh;
        tag[w].st := L2_M;
        tag[w].excl := false;
      end;
      if tag[w].excl & tag[w].pres[c] then tag[w].excl := false; end;
      tag[w].pres[c] := false;
      d.rspValid := true;
      d.rspKind := MSG_ACK;
      d.rspCore := c;
      d.rspTxn := rb[c][s].txn;
      d.core := c;
      d.slot := s;
      d.freeRb := true;
      rb[c][s].status := RB_DATA;
      return;
    case EVICT:
      NewRespond(d);
      if tag[w].excl & tag[w].pres[c] then tag[w].excl := false; end;
      tag[w].pres[c] := false;
      d.rspValid := true;
      d.rspKind := MSG_ACK;
      d.rspCore := c;
      d.rspTxn := rb[c][s].txn;
      d.core := c;
      d.slot := s;
      d.freeRb := true;
      rb[c][s].status := RB_DATA;
      return;
    case RD_SHARED:
      if !(tag[w].excl & holder) then
        if (tag[w].st = L2_E | tag[w].st = L2_M) & !holder then grant := E; else grant := S; end;
        tag[w].pres[c] := true;
        tag[w].excl := grant = E;
        undefine d;
        d.valid := true;
        d.kind := DOP_RD_HIT;
        d.core := c;
        d.slot := s;
        d.way := w;
        d.line := l;
        d.dbe := false;
        d.dirty := tag[w].st = L2_M;
        d.rspGrant := grant;
        rb[c][s].status := RB_DATA;
        return;
      end;
    case RD_UNIQUE, UPGRADE, WRITE_PARTIAL:
      if tag[w].st != L2_S & !holder then
        if rb[c][s].op = WRITE_PARTIAL then
          undefine d;
          d.valid := true;
          d.kind := DOP_RMW;
          d.core := c;
          d.slot := s;
          d.way := w;
          d.line := l;
          d.dbe := false;
          d.dirty := tag[w].st = L2_M;
          rb[c][s].status := RB_DATA;
        elsif rb[c][s].op = UPGRADE & tag[w].pres[c] then
          tag[w].excl := true;
          NewRespond(d);
          d.rspValid := true;
          d.rspKind := MSG_GRANT;
          d.rspGrant := E;
          d.rspCore := c;
          d.rspTxn := rb[c][s].txn;
          d.core := c;
          d.slot := s;
          d.freeRb := true;
          rb[c][s].status := RB_DATA;
        else
          tag[w].pres[c] := true;
          tag[w].excl := true;
          undefine d;
          d.valid := true;
          d.kind := DOP_RD_HIT;
          d.core := c;
          d.slot := s;
          d.way := w;
          d.line := l;
          d.dbe := false;
          d.dirty := tag[w].st = L2_M;
          d.rspGrant := E;
          rb[c][s].status := RB_DATA;
        end;
        return;
      end;
    end;

    -- hit that needs an MSHR: probes of other holders, or an upgrade of S
    m := FreeMshr();
    if m = -1 then
      Park(c, s, WK_ANY_MSHR, 0, false);
      return;
    end;
    if tag[w].st = L2_S & rb[c][s].op != RD_SHARED then
      NewMshr(m, MK_UPGRADE, c, s, w);
      mshr[m].fabric := FB_WAIT;
      mshr[m].unique := true;
      mshr[m].later := others;
      mshr[m].inv := true;
    else
      NewMshr(m, MK_PROBE, c, s, w);
      mshr[m].bufFresh := tag[w].fresh;
      if rb[c][s].op = RD_SHARED then
        mshr[m].inv := false;
      else
        mshr[m].inv := true;
      end;
      mshr[m].probing := others;
      Probe(others, l, mshr[m].inv, IS_MSHR, m);
    end;
    if rb[c][s].op = WRITE_PARTIAL then MergeStore(m, c, rb[c][s].txn); end;
    TakeOver(c, s);
    return;
  end;

  -- miss of a WRITE_BACK or EVICT: the line left already
  if rb[c][s].op = WRITE_BACK | rb[c][s].op = EVICT then
    NewRespond(d);
    d.rspValid := true;
    d.rspKind := MSG_ACK;
    d.rspCore := c;
    d.rspTxn := rb[c][s].txn;
    d.core := c;
    d.slot := s;
    d.freeRb := true;
    rb[c][s].status := RB_DATA;
    return;
  end;

  -- miss: MSHR, victim way, WBB entry for a victim that needs one
  m := FreeMshr();
  if m = -1 then
    Park(c, s, WK_ANY_MSHR, 0, false);
    return;
  end;
  v := -1;
  for x: Way do
    if v = -1 & Eligible(x) & tag[x].st = L2_I then v := x; end;
  end;
  for x: Way do
    if v = -1 & Eligible(x) then v := x; end;
  end;
  cover "a miss passes over the way of a snoop in its probe phase"
    SNP_BUDGET = 0 | NLINE <= NWAY | NWAY = 1
    | (v != -1 & tag[v].st != L2_I & exists x: Way do SnoopWay(x) & !Locked(x) end);
  cover "a miss waits for a snoop because no other way can be chosen"
    SNP_BUDGET = 0 | NLINE <= NWAY
    | (v = -1 & exists x: Way do SnoopWay(x) end & forall x: Way do Locked(x) | SnoopWay(x) end);
  if v = -1 then
    Park(c, s, WK_WAY, 0, false);
    return;
  end;
  e := -1;
  if tag[v].st != L2_I & (tag[v].st = L2_M | AnyCore(tag[v].pres)) then
    e := FreeWbb();
    if e = -1 then
      Park(c, s, WK_WAY, 0, false);
      return;
    end;
    AllocWbb(e, v);
  end;
  if tag[v].st != L2_I then InvalidateTag(v); end;
  NewMshr(m, MK_MISS, c, s, v);
  mshr[m].fabric := FB_WAIT;
  if e != -1 then
    if AnyCore(wbb[e].probing) then
      mshr[m].victim := true;
      mshr[m].victimIdx := e;
    end;
  end;
  if rb[c][s].op = WRITE_PARTIAL then MergeStore(m, c, rb[c][s].txn); end;
  TakeOver(c, s);
end;

procedure DecideCompletion(m: MshrId; var d: DataOp);
var w: Way;
var c: Core;
var f: boolean;
var present: boolean;
var st: L2State;
var grant: L1State;
begin
  w := mshr[m].way;
  c := mshr[m].core;
  assert !SnoopHoldsLine(mshr[m].line) "completion pass during a snoop's probe phase on its line";
  cover "a completion pass of another line runs during a snoop's probe phase"
    SNP_BUDGET = 0 | NWAY = 1 | SnoopHolds();

  -- line value: fill or L2 copy, L1 dirty data first, then the primary store
  -- of a probe MSHR
  f := mshr[m].bufFresh;
  if mshr[m].kind = MK_PROBE & mshr[m].op = WRITE_PARTIAL then
    Stale(mshr[m].line);
  end;

  if mshr[m].kind = MK_PROBE then
    st := tag[w].st;
    present := tag[w].pres[c];
  elsif mshr[m].kind = MK_UPGRADE & !mshr[m].snoopInv then
    st := L2_S;
    present := tag[w].pres[c];
  else
    st := L2_I;
    present := false;
  end;
  if mshr[m].kind != MK_PROBE then
    if mshr[m].fillE | mshr[m].unique then st := L2_E; else st := L2_S; end;
  end;
  if mshr[m].stores > 0 | mshr[m].l1Dirty then st := L2_M; end;

  tag[w].st := st;
  tag[w].line := mshr[m].line;
  tag[w].fresh := f;
  for c2: Core do
    tag[w].pres[c2] := mshr[m].keep[c2];
  end;
  tag[w].excl := false;

  NewRespond(d);
  if mshr[m].op != WRITE_PARTIAL then
    if mshr[m].op = RD_SHARED then
      if mshr[m].kind = MK_PROBE | !mshr[m].fillE | AnyCore(mshr[m].keep) then
        grant := S;
      else
        grant := E;
      end;
    else
      grant := E;
    end;
    tag[w].pres[c] := true;
    tag[w].excl := grant = E;
    d.rspValid := true;
    d.rspCore := c;
    d.rspTxn := mshr[m].txn;
    d.rspGrant := grant;
    if mshr[m].op = UPGRADE & present then
      d.rspKind := MSG_GRANT;
    else
      d.rspKind := MSG_DATA;
      d.rspFresh := f;
    end;
    assert mshr[m].rsp "completion pass without a response slot";
  end;
  for a: AckIdx do
    d.acks[a] := mshr[m].acks[a];
  end;

  undefine mshr[m];
  mshr[m].valid := false;
  WakeOn(WK_MSHR, m);
  WakeOn(WK_WAY, 0);
  SnoopWake();
end;

-- Answer a snoop to the fabric. Data goes to the home node.
procedure SnoopAnswer(hasData: boolean; fresh: boolean);
begin
  assert !hasData | fresh "snoop answer carries stale data";
  if hasData then homeFresh[snp.line] := fresh; end;
  if snpBudget > 0 then snpBudget := snpBudget - 1; end;
  FreeSnoop();
end;

procedure DecideSnoopLookup();
var l: Line;
var e: WbbFind;
var m: MshrFind;
var w: WayFind;
var targets: CoreSet;
begin
  l := snp.line;

  -- WBB entry of a victim, or of a clean still collecting or merging L1 data
  e := WbbOf(l);
  if e != -1 then
    if AnyCore(wbb[e].probing) | wbb[e].merge then
      snp.st := SN_RETRY;
      snp.woken := false;
      return;
    elsif !wbb[e].clean then
      SnoopAnswer(wbb[e].dirty, wbb[e].fresh);
      if !wbb[e].sent then FreeWbbEntry(e); end;
      return;
    end;

    -- the snoop takes the line over from a clean, which is withdrawn unless
    -- its WRITE_CLEAN has gone
    if !wbb[e].sent then FreeWbbEntry(e); end;
  end;

  -- MSHR on the line
  m := MshrOf(l);
  if m != -1 then
    if mshr[m].kind = MK_UPGRADE & mshr[m].fabric = FB_WAIT & !mshr[m].snoopInv then
      if snp.inv then
        -- the S copy goes, and so do the L1 copies, the requester included
        w := mshr[m].way;
        targets := tag[w].pres;
        InvalidateTag(w);
        mshr[m].snoopInv := true;
        snp.upgradeRow := true;
        snp.probing := targets;
        snp.l1Dirty := false;
        for c: Core do snp.keep[c] := false; end;
        if AnyCore(targets) then
          Probe(targets, l, true, IS_SNP, 0);
          snp.st := SN_PROBING;
        else
          SnoopAnswer(false, false);
        end;
      else
        SnoopAnswer(false, false);
      end;
    elsif mshr[m].kind = MK_MISS & mshr[m].fabric = FB_WAIT then
      SnoopAnswer(false, false);
    elsif mshr[m].kind = MK_UPGRADE & mshr[m].fabric = FB_WAIT then
      SnoopAnswer(false, false);
    else
      snp.st := SN_RETRY;
      snp.woken := false;
    end;
    return;
  end;

  -- tag array
  w := TagWay(l);
  if w = -1 then
    SnoopAnswer(false, false);
    return;
  end;
  if snp.inv then
    targets := tag[w].pres;
  else
    for c: Core do
      targets[c] := tag[w].excl & tag[w].pres[c];
    end;
  end;
  snp.upgradeRow := false;
  snp.l1Dirty := false;
  snp.probing := targets;
  snp.keep := tag[w].pres;
  if AnyCore(targets) then
    Probe(targets, l, snp.inv, IS_SNP, 0);
    snp.st := SN_PROBING;
    return;
  end;
  if snp.inv then
    SnoopAnswer(tag[w].st = L2_M, tag[w].fresh);
    InvalidateTag(w);
  else
    SnoopAnswer(tag[w].st = L2_M, tag[w].fresh);
    tag[w].st := L2_S;
    tag[w].excl := false;
  end;
end;

procedure DecideSnoopComplete();
var w: WayFind;
var l: Line;
var dirty: boolean;
var f: boolean;
begin
  l := snp.line;
  if snp.upgradeRow then
    SnoopAnswer(false, false);
    return;
  end;
  w := TagWay(l);
  assert w != -1 "snoop lost its line during the probe phase";
  dirty := snp.l1Dirty | tag[w].st = L2_M;
  if snp.l1Dirty then f := snp.l1Fresh; else f := tag[w].fresh; end;
  if snp.inv then
    SnoopAnswer(dirty, f);
    InvalidateTag(w);
  else
    tag[w].fresh := f;
    tag[w].st := L2_S;
    tag[w].excl := false;
    tag[w].pres := snp.keep;
    SnoopAnswer(dirty, f);
  end;
end;

-- A completion pass answers from the line buffer through the data pipe, so
-- its response counts as busy like a hit read until lt_egress has it.
function DataBusy(): boolean;
begin
  return exists x: DpIdx do
    x < dpn & (dpq[x].kind = DOP_RD_HIT | dpq[x].kind = DOP_RMW
               | (dpq[x].kind = DOP_RESPOND & dpq[x].rspValid & dpq[x].rspKind != MSG_ACK))
  end;
end;

-- Maintenance clean by address: probe an exclusive L1 with a downgrade and
-- keep the line in place, locked by its WBB entry until the finish pass
procedure DecideClean();
var l: Line;
var w: WayFind;
var e: WbbFind;
var probes: CoreSet;
begin
  l := cln.line;
  w := TagWay(l);

  -- wait for an MSHR, a clean or a probing snoop on the line
  if MshrOf(l) != -1 | (w != -1 & Locked(w)) | SnoopHoldsLine(l) then
    cln.st := CL_WAIT;
    return;
  end;
  if w = -1 then
    cln.st := CL_IDLE;
    return;
  end;

  for c: Core do probes[c] := tag[w].excl & tag[w].pres[c]; end;
  if tag[w].st != L2_M & !AnyCore(probes) then
    cln.st := CL_IDLE;
    return;
  end;
  e := FreeWbb();
  if e = -1 then
    cln.st := CL_WAIT;
    return;
  end;

  wbb[e].valid := true;
  wbb[e].line := l;
  wbb[e].dirty := tag[w].st = L2_M;
  wbb[e].fresh := tag[w].fresh;
  wbb[e].probing := probes;
  wbb[e].sent := false;
  wbb[e].clean := true;
  wbb[e].way := w;
  wbb[e].merge := false;
  wbb[e].finish := false;
  wbb[e].passing := false;
  Probe(probes, l, false, IS_WBB, e);
  tag[w].excl := false;
  cln.st := CL_IDLE;
end;

-- Merge and finish passes of a clean
procedure DecideInternal(e: WbbId);
var w: Way;
var present: boolean;
begin
  w := wbb[e].way;
  present := tag[w].st != L2_I & tag[w].line = wbb[e].line;
  assert !SnoopHoldsLine(wbb[e].line) "internal pass during a snoop's probe phase on its line";
  wbb[e].passing := false;
  if wbb[e].merge then
    wbb[e].merge := false;
    if present then
      tag[w].st := L2_M;
      tag[w].fresh := wbb[e].fresh;
    end;
    SnoopWake();
  else
    assert wbb[e].finish "internal pass with nothing to do";
    if present & tag[w].st = L2_M then tag[w].st := L2_E; end;
    FreeWbbEntry(e);
  end;
end;

procedure Decide(op: PipeOp; var d: DataOp);
begin
  -- every earlier answer of the set must already sit in lt_egress
  if DataBusy() then
    error "operation reached T4 before an earlier answer of its set was queued";
  end;
  ClearDop(d);
  switch op.kind
  case P_REQ:
    if op.recover then
      DecideRecover(op);
    else
      DecideRequest(op, d);
    end;
  case P_CPL:
    DecideCompletion(op.idx, d);
  case P_SNP_LOOKUP:
    DecideSnoopLookup();
  case P_SNP_COMPLETE:
    DecideSnoopComplete();
  case P_CLEAN:
    DecideClean();
  case P_INTERNAL:
    DecideInternal(op.wbbIdx);
  end;
end;

-------------------------------------------------------------------------------
-- T0 arbitration

-- Every line of the model is in one set. The set is held by a pass in T1 to
-- T5 and by a data-pipe operation that reads the line or answers with data. A
-- snoop in its probe phase holds only its line, at T4.
function SetBusy(): boolean;
begin
  return (exists x: Stage do pipe[x].valid & (x != 5 | WRITE_STAGE_INTERLOCK) end)
         | (DPIPE_INTERLOCK & DataBusy());
end;

-- Waiting requests and MSHRs are checked against the busy sets of the cycle
-- before, and against the pass that has just entered T1.
function HeldAhead(): boolean;
begin
  return heldQ | pipe[1].valid;
end;

function Recovering(): boolean;
begin
  return exists c: Core do exists s: Slot do
    rb[c][s].status = RB_PARKED & rb[c][s].recover
  end end;
end;

-- The data pipe must have room for every pass in T1 to T4 and the new one.
function DataRoom(): boolean;
var n: 0..4;
begin
  n := 0;
  for x: Stage do
    if x != 5 & pipe[x].valid then n := n + 1; end;
  end;
  return DP_DEPTH - dpn > n;
end;

-- A recovery that needs a WBB entry and finds none keeps its set held and
-- tries again, so it is offered only while an entry is free.
function RecoveryReady(c: Core; s: Slot): boolean;
var w: WayFind;
begin
  if !(rb[c][s].status = RB_PARKED & rb[c][s].recover) | HeldAhead() | !DataRoom()
     | SnoopHoldsLine(rb[c][s].line) then
    return false;
  end;
  w := TagWay(rb[c][s].line);
  return w = -1 | !AnyCore(tag[w].pres) | FreeWbb() != -1;
end;

function CplReady(m: MshrId): boolean;
var ready: boolean;
begin
  if !mshr[m].valid | AnyCore(mshr[m].probing) | HeldAhead() | !DataRoom() then
    return false;
  end;
  if mshr[m].kind = MK_PROBE then
    ready := true;
  else
    ready := mshr[m].fabric = FB_DONE;
  end;
  if mshr[m].victim then ready := false; end;
  return ready & (mshr[m].op = WRITE_PARTIAL | rspFree[mshr[m].core] > 0);
end;

-- Snoops and maintenance passes see the live busy list and every set held by
-- a recovery.
function SnoopReady(): boolean;
begin
  return (snp.st = SN_NEW | (snp.st = SN_RETRY & snp.woken) | snp.st = SN_READY)
         & !((exists x: Stage do pipe[x].valid & (x != 5 | WRITE_STAGE_INTERLOCK) end)
             | (DPIPE_INTERLOCK & DataBusy()))
         & (!RECOVERY_HOLDS_ALL | !Recovering()) & DataRoom();
end;

function AuxFree(internal: boolean): boolean;
begin
  return !SetBusy() & (!Recovering() | (internal & !RECOVERY_HOLDS_ALL)) & DataRoom();
end;

function SlotOk(c: Core; s: Slot): boolean;
begin
  return !NeedsRsp(rb[c][s].op) | rb[c][s].rsp | rspFree[c] > 0;
end;

function SlotFree(): boolean;
begin
  return !HeldAhead() & !recoverQ & DataRoom();
end;

-- A parked request is at the head of its line when no older request of the
-- line has parked and is still in the buffer. A replay keeps its place while
-- it is in the pipeline or waits for its data.
function LineHead(c: Core; s: Slot): boolean;
begin
  return !exists c2: Core do exists s2: Slot do
    !(c2 = c & s2 = s) & RbValid(c2, s2) & rb[c2][s2].status != RB_NEW
    & rb[c2][s2].line = rb[c][s].line & rb[c2][s2].age < rb[c][s].age
  end end;
end;

function ReplayEligible(c: Core; s: Slot): boolean;
begin
  return rb[c][s].status = RB_PARKED & rb[c][s].woken & !rb[c][s].recover & LineHead(c, s);
end;

function ReplayReady(c: Core; s: Slot): boolean;
begin
  if !ReplayEligible(c, s) | !SlotFree() then
    return false;
  end;
  -- only the oldest eligible request is offered
  if exists c2: Core do exists s2: Slot do
       ReplayEligible(c2, s2) & rb[c2][s2].age < rb[c][s].age
     end end then
    return false;
  end;
  return SlotOk(c, s);
end;

function NewReady(c: Core; s: Slot): boolean;
begin
  if rb[c][s].status != RB_NEW | !SlotFree() then return false; end;
  if exists s2: Slot do rb[c][s2].status = RB_NEW & rb[c][s2].age < rb[c][s].age end then
    return false;
  end;
  return SlotOk(c, s);
end;

-- Priority at T0: completions, snoops, recoveries, the offered replay, new
-- requests. A maintenance or internal pass may go at any time its set is free,
-- which covers both its lowest priority and its starvation bound.
function Level(): 0..5;
begin
  if exists m: MshrId do CplReady(m) end then return 5; end;
  if SnoopReady() then return 4; end;
  if exists c: Core do exists s: Slot do RecoveryReady(c, s) end end then return 3; end;
  if exists c: Core do exists s: Slot do ReplayReady(c, s) end end then return 2; end;
  if exists c: Core do exists s: Slot do NewReady(c, s) end end then return 1; end;
  return 0;
end;

function InFlight(): boolean;
begin
  return (exists x: Stage do pipe[x].valid end) | dpn > 0;
end;

-- One clock edge: T5 leaves, T4 decides, every stage moves on and T0 enters
-- T1. The held flags take the busy list of the cycle that ends.
procedure Clock(sel: PipeOp);
var d: DataOp;
var l: Line;
begin
  heldQ := SetBusy();
  recoverQ := Recovering();

  ClearDop(d);
  if pipe[4].valid then Decide(pipe[4], d); end;
  if d.valid then
    assert dpn < DP_DEPTH "data pipe overflow";
    dpq[dpn] := d;
    dpn := dpn + 1;
  end;

  pipe[5] := pipe[4];
  pipe[4] := pipe[3];
  pipe[3] := pipe[2];
  pipe[2] := pipe[1];

  -- T1 CAM of the WBB, carried to T4
  if pipe[2].valid & pipe[2].kind = P_REQ then
    l := rb[pipe[2].core][pipe[2].slot].line;
    pipe[2].wbbSeen := WbbOf(l) != -1;
    if pipe[2].wbbSeen then pipe[2].wbbIdx := WbbOf(l); end;
  end;

  pipe[1] := sel;

  -- The model applies a decided row at T4, so a T1 read in the cycle of its T5
  -- write would have read the old row.
  assert !(pipe[1].valid & pipe[5].valid) "arrays read at T1 in the cycle of a T5 write of the set";
  Wakers();
end;

procedure NoPass(var p: PipeOp);
begin
  undefine p;
  p.valid := false;
end;

procedure Pass(var p: PipeOp; kind: PassKind);
begin
  undefine p;
  p.valid := true;
  p.kind := kind;
  p.recover := false;
end;

-- A pass chosen by the registered check must find its set free now as well.
procedure Select(p: PipeOp; registered: boolean);
begin
  if registered then
    assert !SetBusy() "T0 took a pass whose set the check one cycle ahead missed";
  end;
  Clock(p);
end;

procedure SelectRequest(c: Core; s: Slot);
var p: PipeOp;
begin
  assert !Recovering() | rb[c][s].recover "request taken while its set waits for a recovery";
  Pass(p, P_REQ);
  p.core := c;
  p.slot := s;
  p.wbbSeen := false;
  p.recover := rb[c][s].recover;
  p.replay := rb[c][s].status = RB_PARKED;
  if NeedsRsp(rb[c][s].op) & !rb[c][s].rsp & !p.recover then
    rspFree[c] := rspFree[c] - 1;
    rb[c][s].rsp := true;
  end;
  rb[c][s].status := RB_PIPE;
  undefine rb[c][s].wake;
  undefine rb[c][s].widx;
  undefine rb[c][s].woken;
  Select(p, true);
end;

-------------------------------------------------------------------------------
-- Start state

startstate
begin
  for c: Core do
    for l: Line do
      l1[c].line[l].st := I;
      l1[c].line[l].fresh := false;
    end;
    for k: Txn do
      undefine l1[c].txn[k];
      l1[c].txn[k].valid := false;
    end;
    undefine egq[c].m;
    egq[c].n := 0;
    for s: Slot do
      undefine rb[c][s];
      rb[c][s].status := RB_FREE;
    end;
    rspFree[c] := RSP_SLOTS;
  end;
  for x: Stage do NoPass(pipe[x]); end;
  for x: DpIdx do ClearDop(dpq[x]); end;
  dpn := 0;
  for w: Way do InvalidateTag(w); end;
  for m: MshrId do
    undefine mshr[m];
    mshr[m].valid := false;
  end;
  for e: WbbId do
    undefine wbb[e];
    wbb[e].valid := false;
  end;
  undefine snp;
  snp.st := SN_IDLE;
  undefine cln;
  cln.st := CL_IDLE;
  heldQ := false;
  recoverQ := false;
  for l: Line do
    homeFresh[l] := true;
    homeListed[l] := false;
  end;
  reqBudget := REQ_BUDGET;
  dbeBudget := DBE_BUDGET;
  snpBudget := SNP_BUDGET;
  cleanBudget := CLEAN_BUDGET;
  idle := false;
end;

-------------------------------------------------------------------------------
-- Clock rules, one per T0 choice

ruleset m: MshrId do
  rule "T0 completion pass"
    mshr[m].valid & CplReady(m) & Level() = 5
  ==>
  var p: PipeOp;
  begin
    if mshr[m].op != WRITE_PARTIAL then
      rspFree[mshr[m].core] := rspFree[mshr[m].core] - 1;
      mshr[m].rsp := true;
    end;
    Pass(p, P_CPL);
    p.idx := m;
    Select(p, true);
  end;
end;

rule "T0 snoop pass"
  SnoopReady() & Level() = 4
==>
var p: PipeOp;
begin
  if snp.st = SN_READY then
    Pass(p, P_SNP_COMPLETE);
  else
    Pass(p, P_SNP_LOOKUP);
  end;
  snp.st := SN_PIPE;
  undefine snp.woken;
  Select(p, false);
end;

ruleset c: Core; s: Slot do
  rule "T0 recovery pass"
    RecoveryReady(c, s) & Level() = 3
  ==>
  begin
    SelectRequest(c, s);
  end;

  rule "T0 woken replay"
    ReplayReady(c, s) & Level() = 2
  ==>
  begin
    SelectRequest(c, s);
  end;

  rule "T0 new request"
    NewReady(c, s) & Level() = 1
  ==>
  begin
    SelectRequest(c, s);
  end;
end;

rule "T0 maintenance clean"
  cln.st = CL_WAIT & AuxFree(false)
==>
var p: PipeOp;
begin
  cln.st := CL_PIPE;
  Pass(p, P_CLEAN);
  Select(p, false);
end;

ruleset e: WbbId do
  rule "T0 merge or finish pass of a clean"
    wbb[e].valid & wbb[e].clean & !wbb[e].passing
    & ((wbb[e].merge & !AnyCore(wbb[e].probing)) | wbb[e].finish) & AuxFree(true)
  ==>
  var p: PipeOp;
  begin
    wbb[e].passing := true;
    Pass(p, P_INTERNAL);
    p.wbbIdx := e;
    Select(p, false);
  end;
end;

-- With one set no other pass overlaps the one in flight, so the edges from T1
-- to T4 are taken together, and so are the edges into and out of T5 while T5
-- holds the set. Events still fall between the T1 CAM and the T4 decision, and
-- in the cycle after T5 in which only the registered check holds the set.
rule "clock, T0 idle"
  Level() = 0
  & ((exists x: Stage do pipe[x].valid end) | heldQ != SetBusy() | recoverQ != Recovering())
==>
var p: PipeOp;
begin
  NoPass(p);
  Clock(p);
  while pipe[2].valid | pipe[3].valid | (WRITE_STAGE_INTERLOCK & pipe[5].valid) do
    Clock(p);
  end;
end;

-------------------------------------------------------------------------------
-- Environment: L1s

function LineBusy(c: Core; l: Line; allowed: Opcode): boolean;
begin
  return exists k: Txn do
    l1[c].txn[k].valid & l1[c].txn[k].line = l & l1[c].txn[k].op != allowed
  end;
end;

function CanIssue(c: Core; l: Line; op: Opcode): boolean;
var st: L1State;
begin
  if reqBudget = 0 | (READS_ONLY & op != RD_SHARED) | !(exists k: Txn do !l1[c].txn[k].valid end)
     | !(exists s: Slot do !RbValid(c, s) end) then
    return false;
  end;
  st := l1[c].line[l].st;
  switch op
  case RD_SHARED, RD_UNIQUE:
    -- a read may follow a WRITE_BACK or EVICT of the line
    return st = I & !(exists k: Txn do
      l1[c].txn[k].valid & l1[c].txn[k].line = l
      & l1[c].txn[k].op != WRITE_BACK & l1[c].txn[k].op != EVICT
    end);
  case UPGRADE:
    return st = S & !(exists k: Txn do l1[c].txn[k].valid & l1[c].txn[k].line = l end);
  case WRITE_PARTIAL:
    return st = I & !LineBusy(c, l, WRITE_PARTIAL);
  case WRITE_BACK:
    return st = M & !(exists k: Txn do l1[c].txn[k].valid & l1[c].txn[k].line = l end);
  case EVICT:
    return (st = S | st = E) & !(exists k: Txn do l1[c].txn[k].valid & l1[c].txn[k].line = l end);
  end;
  return false;
end;

ruleset c: Core; l: Line; op: Opcode do
  rule "L1 sends request"
    CanIssue(c, l, op)
  ==>
  var k: Txn;
  var s: Slot;
  var n: 0..MAX_OUT;
  begin
    n := 0;
    for j: Txn do
      if l1[c].txn[j].valid then n := n + 1; end;
    end;
    for j: Txn do
      if !l1[c].txn[j].valid then k := j; end;
    end;
    for j: Slot do
      if !RbValid(c, j) then s := j; end;
    end;
    l1[c].txn[k].valid := true;
    l1[c].txn[k].op := op;
    l1[c].txn[k].line := l;
    l1[c].txn[k].rank := n;
    l1[c].txn[k].answered := false;
    if op = WRITE_BACK then
      l1[c].txn[k].wbfresh := l1[c].line[l].fresh;
    end;
    reqBudget := reqBudget - 1;

    rb[c][s].status := RB_NEW;
    rb[c][s].op := op;
    rb[c][s].line := l;
    rb[c][s].txn := k;
    if op = WRITE_BACK then rb[c][s].wbfresh := l1[c].line[l].fresh; end;
    rb[c][s].age := RbCount() - 1;
    rb[c][s].rsp := false;
    rb[c][s].recover := false;

    if op = WRITE_BACK | op = EVICT then
      l1[c].line[l].st := I;
      l1[c].line[l].fresh := false;
    end;
  end;
end;

ruleset c: Core; l: Line do
  rule "L1 store to an E line"
    !READS_ONLY & l1[c].line[l].st = E
  ==>
  var f: boolean;
  begin
    f := l1[c].line[l].fresh;
    Stale(l);
    l1[c].line[l].st := M;
    l1[c].line[l].fresh := f;
  end;

  rule "L1 drops a clean line"
    SILENT_DROP & (l1[c].line[l].st = S | l1[c].line[l].st = E)
    & !(exists k: Txn do l1[c].txn[k].valid & l1[c].txn[k].line = l end)
  ==>
  begin
    l1[c].line[l].st := I;
    l1[c].line[l].fresh := false;
  end;
end;

function PendingWriteBack(c: Core; l: Line): boolean;
begin
  return exists k: Txn do
    l1[c].txn[k].valid & l1[c].txn[k].line = l & l1[c].txn[k].op = WRITE_BACK
    & !l1[c].txn[k].answered
  end;
end;

ruleset c: Core do
  rule "L1 takes RSP or PRB"
    egq[c].n > 0
  ==>
  var msg: Msg;
  var prior: L1State;
  var data: boolean;
  var k: Txn;
  var keep: boolean;
  begin
    msg := egq[c].m[0];
    for i: EgIdx do
      if i + 1 < egq[c].n then egq[c].m[i] := egq[c].m[i + 1]; end;
    end;
    egq[c].n := egq[c].n - 1;
    undefine egq[c].m[egq[c].n];

    switch msg.kind
    case MSG_DATA:
      assert msg.fresh "response carries stale data";
      assert l1[c].line[msg.line].st = I "data response to a line the L1 holds";
      l1[c].line[msg.line].st := msg.grant;
      l1[c].line[msg.line].fresh := msg.fresh;
      rspFree[c] := rspFree[c] + 1;
      FreeTxn(c, msg.txn);
    case MSG_GRANT:
      assert l1[c].line[msg.line].st = S "upgrade granted without data to a core that lost the line";
      l1[c].line[msg.line].st := E;
      rspFree[c] := rspFree[c] + 1;
      FreeTxn(c, msg.txn);
    case MSG_ACK:
      FreeTxn(c, msg.txn);
    case MSG_PRB:
      -- a WRITE_BACK still waiting for its ack answers as the M copy
      if PendingWriteBack(c, msg.line) then
        prior := M;
        for j: Txn do
          if l1[c].txn[j].valid & l1[c].txn[j].line = msg.line & l1[c].txn[j].op = WRITE_BACK then
            k := j;
          end;
        end;
        data := l1[c].txn[k].wbfresh;
        keep := false;
      else
        prior := l1[c].line[msg.line].st;
        data := l1[c].line[msg.line].fresh;
        if msg.inv | prior = I then
          l1[c].line[msg.line].st := I;
          l1[c].line[msg.line].fresh := false;
          keep := false;
        else
          l1[c].line[msg.line].st := S;
          keep := true;
        end;
      end;

      -- probe ack to its issuer
      switch msg.issuer
      case IS_MSHR:
        mshr[msg.idx].probing[c] := false;
        if prior = M then
          mshr[msg.idx].l1Dirty := true;
          mshr[msg.idx].bufFresh := data;
        end;
        mshr[msg.idx].keep[c] := keep;
        if !AnyCore(mshr[msg.idx].probing) then SnoopWake(); end;
      case IS_WBB:
        wbb[msg.idx].probing[c] := false;
        if prior = M then
          wbb[msg.idx].dirty := true;
          wbb[msg.idx].fresh := data;
          if wbb[msg.idx].clean then wbb[msg.idx].merge := true; end;
        end;
        if !AnyCore(wbb[msg.idx].probing) then
          for m: MshrId do
            if mshr[m].valid & mshr[m].victim & mshr[m].victimIdx = msg.idx then
              mshr[m].victim := false;
              undefine mshr[m].victimIdx;
            end;
          end;
          SnoopWake();
        end;
      case IS_SNP:
        snp.probing[c] := false;
        if prior = M then
          snp.l1Dirty := true;
          snp.l1Fresh := data;
        end;
        snp.keep[c] := keep;
        if !AnyCore(snp.probing) then snp.st := SN_READY; end;
      end;
    end;
  end;
end;

-------------------------------------------------------------------------------
-- Environment: home node and fabric

ruleset m: MshrId; exclusive: boolean do
  rule "fill arrives"
    mshr[m].valid & mshr[m].fabric = FB_WAIT & (exclusive | !mshr[m].unique)
    & !(snp.st != SN_IDLE & snp.line = mshr[m].line)
  ==>
  begin
    mshr[m].fabric := FB_DONE;
    mshr[m].fillE := exclusive;
    if snpBudget > 0 then homeListed[mshr[m].line] := true; end;
    if mshr[m].stores > 0 then
      mshr[m].bufFresh := mshr[m].baseFresh;
    else
      mshr[m].bufFresh := homeFresh[mshr[m].line];
    end;
    undefine mshr[m].baseFresh;

    -- an upgrade of an S copy probes the other holders once its fill is in
    if mshr[m].kind = MK_UPGRADE & AnyCore(mshr[m].later) then
      mshr[m].probing := mshr[m].later;
      Probe(mshr[m].later, mshr[m].line, true, IS_MSHR, m);
      for c: Core do mshr[m].later[c] := false; end;
    end;
  end;
end;

ruleset e: WbbId do
  rule "WBB sends WRITE_BACK"
    wbb[e].valid & !AnyCore(wbb[e].probing) & wbb[e].dirty & !wbb[e].sent
  ==>
  begin
    assert wbb[e].fresh "write-back carries stale data";
    wbb[e].sent := true;
    homeFresh[wbb[e].line] := wbb[e].fresh;
  end;

  rule "WBB drops a clean line"
    wbb[e].valid & !AnyCore(wbb[e].probing) & !wbb[e].dirty
  ==>
  begin
    FreeWbbEntry(e);
  end;

  -- COMP frees a victim's entry with no pipeline pass, and asks for the finish
  -- pass of a clean. The home node serializes each line, so no COMP comes while
  -- its snoop of the line is unanswered.
  rule "COMP arrives"
    wbb[e].valid & wbb[e].sent & !wbb[e].finish
    & !(snp.st != SN_IDLE & snp.line = wbb[e].line)
  ==>
  begin
    if wbb[e].clean then
      wbb[e].finish := true;
    else
      FreeWbbEntry(e);
    end;
  end;
end;

-- The home node snoops a line only after a fill of it has been sent to this
-- L2, and only while no read of it from this L2 has been answered without its
-- COMP_ACK. The listing is not cleared by a WRITE_BACK, which allows more
-- snoops than the home node sends, and is dropped once the last snoop has come.
ruleset l: Line; inv: boolean do
  rule "snoop arrives"
    snpBudget > 0 & snp.st = SN_IDLE & homeListed[l] & (inv | SNP_SHARED_TOO)
    & !(exists m: MshrId do mshr[m].valid & mshr[m].line = l & mshr[m].fabric = FB_DONE end)
  ==>
  begin
    undefine snp;
    snp.st := SN_NEW;
    snp.line := l;
    snp.inv := inv;
    snp.l1Dirty := false;
    snpBudget := snpBudget - 1;
    if snpBudget = 0 then
      for x: Line do homeListed[x] := false; end;
    end;
  end;
end;

-- Software asks for a clean by address
ruleset l: Line do
  rule "clean command"
    cleanBudget > 0 & cln.st = CL_IDLE
  ==>
  begin
    cln.st := CL_WAIT;
    cln.line := l;
    cleanBudget := cleanBudget - 1;
  end;
end;

rule "data pipe finishes an operation"
  dpn > 0
==>
begin
  DataDone();
  Wakers();
end;

-- A double-bit error in a clean line, found by a hit read or a partial store
ruleset x: DpIdx do
  rule "data check finds a double-bit error"
    dbeBudget > 0 & x < dpn & (dpq[x].kind = DOP_RD_HIT | dpq[x].kind = DOP_RMW)
    & !dpq[x].dbe & !dpq[x].dirty
  ==>
  begin
    dpq[x].dbe := true;
    dbeBudget := dbeBudget - 1;
  end;
end;

function RspHeld(c: Core): 0..RSP_SLOTS+MAX_OUT+NMSHR+DP_DEPTH+EGQ_DEPTH;
var n: 0..RSP_SLOTS+MAX_OUT+NMSHR+DP_DEPTH+EGQ_DEPTH;
begin
  n := 0;
  for s: Slot do
    if RbValid(c, s) & rb[c][s].rsp then n := n + 1; end;
  end;
  for m: MshrId do
    if mshr[m].valid & mshr[m].core = c & mshr[m].rsp then n := n + 1; end;
  end;
  for x: DpIdx do
    if x < dpn & dpq[x].kind = DOP_RESPOND & dpq[x].rspValid & !dpq[x].freeRb
       & dpq[x].rspCore = c & dpq[x].rspKind != MSG_ACK then
      n := n + 1;
    end;
  end;
  for i: EgIdx do
    if i < egq[c].n & (egq[c].m[i].kind = MSG_DATA | egq[c].m[i].kind = MSG_GRANT) then
      n := n + 1;
    end;
  end;
  return n;
end;

function FreeCount(wake: Wake): 0..NMSHR;
var n: 0..NMSHR;
begin
  n := 0;
  if wake = WK_ANY_MSHR then
    for m: MshrId do
      if !mshr[m].valid then n := n + 1; end;
    end;
  else
    for e: WbbId do
      if !wbb[e].valid then n := n + 1; end;
    end;
  end;
  return n;
end;

function WokenCount(wake: Wake): 0..NCORE*RB_SLOTS;
var n: 0..NCORE*RB_SLOTS;
begin
  n := 0;
  for c: Core do
    for s: Slot do
      if rb[c][s].status = RB_PARKED & rb[c][s].wake = wake & rb[c][s].woken then n := n + 1; end;
    end;
  end;
  return n;
end;

function Quiescent(): boolean;
begin
  return !InFlight() & snp.st = SN_IDLE & cln.st = CL_IDLE
    & (forall c: Core do
         egq[c].n = 0
         & (forall s: Slot do !RbValid(c, s) end)
         & (forall k: Txn do !l1[c].txn[k].valid end)
       end)
    & (forall m: MshrId do !mshr[m].valid end)
    & (forall e: WbbId do !wbb[e].valid end);
end;

-- Only a quiescent bank may stop, so a state with nothing left to fire is a
-- deadlock.
rule "quiet"
  Quiescent() & reqBudget = 0
==>
begin
  idle := !idle;
end;

-------------------------------------------------------------------------------
-- Properties

invariant "one owner per line"
  forall l: Line do
    (forall w1: Way do forall w2: Way do
       !(w1 != w2 & tag[w1].st != L2_I & tag[w2].st != L2_I & tag[w1].line = l & tag[w2].line = l)
     end end)
    & (forall m1: MshrId do forall m2: MshrId do
       !(m1 != m2 & mshr[m1].valid & mshr[m2].valid & mshr[m1].line = l & mshr[m2].line = l)
     end end)
    & !(MshrOf(l) != -1 & WbbOf(l) != -1)
    & !(WbbOf(l) != -1 & TagWay(l) != -1 & !(wbb[WbbOf(l)].clean & TagWay(l) = wbb[WbbOf(l)].way))
    & (forall m: MshrId do
         mshr[m].valid & mshr[m].line = l ->
           (mshr[m].kind = MK_MISS & TagWay(l) = -1)
           | (mshr[m].kind = MK_PROBE & TagWay(l) = mshr[m].way)
           | (mshr[m].kind = MK_UPGRADE & (TagWay(l) = mshr[m].way | (mshr[m].snoopInv & TagWay(l) = -1)))
       end)
  end;

invariant "one writer or many readers across the L1s"
  forall l: Line do forall c1: Core do forall c2: Core do
    c1 != c2 & (l1[c1].line[l].st = E | l1[c1].line[l].st = M) -> l1[c2].line[l].st = I
  end end end;

invariant "an exclusive L1 copy is current"
  forall l: Line do forall c: Core do
    (l1[c].line[l].st = E | l1[c].line[l].st = M) -> l1[c].line[l].fresh
  end end;

invariant "every L1 line is listed in the bank"
  forall l: Line do forall c: Core do
    l1[c].line[l].st != I ->
      (TagWay(l) != -1 & tag[TagWay(l)].pres[c])
      | (WbbOf(l) != -1 & wbb[WbbOf(l)].probing[c])
      | (snp.st = SN_PROBING & snp.line = l & snp.probing[c])
  end end;

invariant "response slots add up"
  forall c: Core do rspFree[c] + RspHeld(c) = RSP_SLOTS end;

invariant "retried snoop waits on a condition not yet met"
  snp.st = SN_RETRY & !snp.woken ->
    (WbbOf(snp.line) != -1 & (AnyCore(wbb[WbbOf(snp.line)].probing) | wbb[WbbOf(snp.line)].merge))
    | MshrOf(snp.line) != -1;

invariant "parked request waits on a condition not yet met"
  forall c: Core do forall s: Slot do
    rb[c][s].status = RB_PARKED & !rb[c][s].woken ->
      (rb[c][s].wake = WK_MSHR & mshr[rb[c][s].widx].valid & mshr[rb[c][s].widx].line = rb[c][s].line)
      | (rb[c][s].wake = WK_WBB & wbb[rb[c][s].widx].valid & wbb[rb[c][s].widx].line = rb[c][s].line)
      | (rb[c][s].wake = WK_ANY_MSHR & FreeCount(WK_ANY_MSHR) <= WokenCount(WK_ANY_MSHR))
      | (rb[c][s].wake = WK_WAY & ((forall w: Way do !Eligible(w) end) | FreeWbb() = -1))
      | (rb[c][s].wake = WK_LINE & OlderSameLine(c, s, false))
      | (rb[c][s].wake = WK_SNOOP & SnoopHoldsLine(rb[c][s].line))
  end end;

-- Races that each run must reach. A cover of an event that a run leaves out
-- holds at once.
cover "a clean command waits while an MSHR holds its line"
  CLEAN_BUDGET = 0 | (cln.st = CL_WAIT & MshrOf(cln.line) != -1);

cover "a request parks behind a clean"
  CLEAN_BUDGET = 0
  | (exists c: Core do exists s: Slot do
       rb[c][s].status = RB_PARKED & rb[c][s].wake = WK_WBB & wbb[rb[c][s].widx].valid
       & wbb[rb[c][s].widx].clean
     end end);

cover "a clean waits for the merge pass of L1 dirty data"
  CLEAN_BUDGET = 0 | (exists e: WbbId do wbb[e].valid & wbb[e].clean & wbb[e].merge end);

cover "a clean waits for its finish pass after the COMP"
  CLEAN_BUDGET = 0 | (exists e: WbbId do wbb[e].valid & wbb[e].clean & wbb[e].finish end);

cover "a snoop meets a victim whose WRITE_BACK has gone"
  SNP_BUDGET = 0
  | (snp.st != SN_IDLE & WbbOf(snp.line) != -1 & wbb[WbbOf(snp.line)].sent
     & !wbb[WbbOf(snp.line)].clean);

cover "a request waits for a snoop of its line in its probe phase"
  SNP_BUDGET = 0
  | (exists c: Core do exists s: Slot do
       rb[c][s].status = RB_PARKED & rb[c][s].wake = WK_SNOOP & SnoopHoldsLine(rb[c][s].line)
     end end);

-- With one way the recovering line holds the only way, so no other line can
-- have an MSHR to complete.
cover "a completion pass runs while a recovery waits"
  NWAY = 1 | (Recovering() & exists x: Stage do pipe[x].valid & pipe[x].kind = P_CPL end);

cover "only the check one cycle ahead holds the set"
  heldQ & !SetBusy();

cover "an UPGRADE of an S line probes after its fill"
  exists m: MshrId do
    mshr[m].valid & mshr[m].kind = MK_UPGRADE & mshr[m].fabric = FB_DONE & AnyCore(mshr[m].probing)
  end;
