-- Latur-L2 message-level coherence model

const
  NCORE: 2;
  NLINE: 2;
  NVAL: 2;
  CQ_DEPTH: 4;
  PACK_DEPTH: 2;
  FAB_DEPTH: 4;
  -- Requests one core may have outstanding
  CORE_REQS: 1;
  -- L1s may drop clean lines without EVICT
  SILENT_DROP: 1;
  -- L1s may send RD_UNIQUE
  CORE_RD_UNIQUE: 1;
  -- The peer, maintenance, stores and silent drops act on this line only; the
  -- other line is read and evicted by the cores, which makes evictions
  SNOOP_LINE: 0;
  -- Clean-line double-bit errors found by the data read of a probing hit
  DBE_BUDGET: 1;
  -- Set to 1, the refetch's completion keeps listing the cores that its
  -- invalidate acks answered S, as an older RTL did, and an UPGRADE from such
  -- a core is acked without data. The RTL lists only the requester.
  REFETCH_KEEPS_LISTING: 0;
  -- I/O writes of the snoop line, each followed by a stash
  STASH_BUDGET: 1;
  -- Reads of the peer: 2 shared and unique, 1 shared only, 3 unique only, 0 none
  PEER: 2;
  -- A shared read of the peer may be granted E, after which the peer stores
  PEER_EXCLUSIVE: 1;
  -- Maintenance cleans of the snoop line
  CLEAN: 1;

type
  Core: scalarset(NCORE);
  Line: 0..NLINE-1;
  Val: 0..NVAL-1;
  CoreSet: array [Core] of boolean;

  State: enum { I, S, E, M };
  Opcode: enum { RD_SHARED, RD_UNIQUE, UPGRADE, WRITE_BACK, EVICT, WRITE_PARTIAL,
                 READ_SHARED, READ_UNIQUE, WRITE_CLEAN, IO_WRITE };
  PrbType: enum { PRB_DOWNGRADE, PRB_INVALIDATE };
  Issuer: enum { ISS_MSHR, ISS_WBB, ISS_SNP };
  SnpType: enum { SNP_SHARED, SNP_INV, SNP_STASH };
  FillGrant: enum { DATA_S, DATA_E };

  -- Core response and probe channels
  CoreMsgKind: enum { CM_RSP, CM_PRB };
  CoreMsg: record
    kind: CoreMsgKind;
    line: Line;
    hasdata: boolean;
    data: Val;
    grant: State;
    ptype: PrbType;
    iss: Issuer;
  end;
  CqIdx: 0..CQ_DEPTH-1;
  CqFind: -1..CQ_DEPTH-1;
  CoreQueue: record
    n: 0..CQ_DEPTH;
    m: array [CqIdx] of CoreMsg;
  end;

  ProbeAck: record
    line: Line;
    iss: Issuer;
    prior: State;
    data: Val;
  end;
  PqIdx: 0..PACK_DEPTH-1;
  PackQueue: record
    n: 0..PACK_DEPTH;
    m: array [PqIdx] of ProbeAck;
  end;

  -- Fabric channels
  FabIdx: 0..FAB_DEPTH-1;
  FabCount: 0..FAB_DEPTH;
  FReq: record
    op: Opcode;
    line: Line;
  end;
  FReqQueue: record n: FabCount; m: array [FabIdx] of FReq; end;
  FSnp: record
    typ: SnpType;
    line: Line;
  end;
  FSnpQueue: record n: FabCount; m: array [FabIdx] of FSnp; end;
  FSrspKind: enum { FS_SNP_RESP, FS_COMP_ACK };
  FSrsp: record
    kind: FSrspKind;
    line: Line;
    resp: State;
    dfollow: boolean;
  end;
  FSrspQueue: record n: FabCount; m: array [FabIdx] of FSrsp; end;
  FDnKind: enum { FDN_WRITE_DATA, FDN_SNOOP_DATA };
  FDn: record
    kind: FDnKind;
    line: Line;
    data: Val;
  end;
  FDnQueue: record n: FabCount; m: array [FabIdx] of FDn; end;
  FUpKind: enum { FUP_DATA, FUP_COMP };
  FUp: record
    kind: FUpKind;
    line: Line;
    grant: FillGrant;
    data: Val;
  end;
  FUpQueue: record n: FabCount; m: array [FabIdx] of FUp; end;

  -- L1 line with its one outstanding request
  L1Line: record
    st: State;
    data: Val;
    pend: boolean;
    op: Opcode;
    wbfull: boolean;
    wbdata: Val;
  end;

  -- Request buffer slot, one per core and line
  RbSlot: record
    valid: boolean;
    op: Opcode;
    data: Val;
  end;

  -- The one way of the set, with its directory entry
  TagEntry: record
    valid: boolean;
    line: Line;
    st: State;
    data: Val;
    pres: CoreSet;
    excl: boolean;
  end;

  MshrPhase: enum { MS_FILL, MS_PROBE, MS_DONE };
  Mshr: record
    valid: boolean;
    line: Line;
    core: Core;
    op: Opcode;
    fab: boolean;
    upg: boolean;
    phase: MshrPhase;
    grant: FillGrant;
    hasdata: boolean;
    data: Val;
    pend: CoreSet;
    owe: CoreSet;
    bad: boolean;
    refetch: boolean;
    fill: boolean;
    sent: boolean;
  end;

  -- Fill queue entry of the one partition
  FillEntry: record
    valid: boolean;
    line: Line;
  end;

  WbbKind: enum { WB_VICTIM, WB_CLEAN };
  WbbPhase: enum { WB_PROBE, WB_READY, WB_SENT };
  Wbb: record
    valid: boolean;
    line: Line;
    kind: WbbKind;
    phase: WbbPhase;
    dirty: boolean;
    data: Val;
    pres: CoreSet;
    pend: CoreSet;
  end;

  SnpRow: enum { ROW_TAG, ROW_UPGRADE };
  SnpEntry: record
    valid: boolean;
    typ: SnpType;
    probing: boolean;
    row: SnpRow;
    pend: CoreSet;
    l1dirty: boolean;
    l1data: Val;
  end;

  -- Home node, with the peer agent folded in
  HomeL2: enum { H_I, H_S, H_EM };
  HomeBusy: enum { HB_NONE, HB_SNOOP, HB_ACK, HB_STASH };
  HomeLine: record
    mem: Val;
    l2: HomeL2;
    peer: State;
    pdata: Val;
    busy: HomeBusy;
    pop: Opcode;
    hasreq: boolean;
    req: Opcode;
    wvalid: boolean;
    wdata: Val;
    svalid: boolean;
    sresp: State;
    sdfollow: boolean;
    sdvalid: boolean;
    sdata: Val;
  end;

var
  l1: array [Core] of array [Line] of L1Line;
  rb: array [Core] of array [Line] of RbSlot;
  cq: array [Core] of CoreQueue;
  pq: array [Core] of PackQueue;
  tag: TagEntry;
  mshr: Mshr;
  wbb: Wbb;
  snp: array [Line] of SnpEntry;
  freq: FReqQueue;
  fsnp: FSnpQueue;
  fsrsp: FSrspQueue;
  fdn: FDnQueue;
  fup: FUpQueue;
  home: array [Line] of HomeLine;
  latest: array [Line] of Val;
  dbeLeft: 0..DBE_BUDGET;
  fillq: FillEntry;
  ioLeft: 0..STASH_BUDGET;

-- Set helpers

function AnyIn(p: CoreSet): boolean;
begin
  return exists c: Core do p[c] end;
end;

function OthersIn(p: CoreSet; c: Core): boolean;
begin
  return exists o: Core do o != c & p[o] end;
end;

function OnlyIn(p: CoreSet; c: Core): boolean;
begin
  return p[c] & !OthersIn(p, c);
end;

procedure ClearSet(var p: CoreSet);
begin
  for c: Core do p[c] := false; end;
end;

-- Apply one store on top of the latest value
procedure Store(var v: Val; l: Line);
begin
  assert v = latest[l] "store applied to a stale copy";
  if l = SNOOP_LINE then
    v := (v + 1) % NVAL;
    latest[l] := v;
  end;
end;

-- Queue helpers

procedure CqPush(c: Core; msg: CoreMsg);
begin
  if cq[c].n = CQ_DEPTH then error "core response/probe queue overflow"; end;
  cq[c].m[cq[c].n] := msg;
  cq[c].n := cq[c].n + 1;
end;

procedure CqRemove(c: Core; i: CqIdx);
begin
  for j: CqIdx do
    if j >= i & j < cq[c].n - 1 then
      cq[c].m[j] := cq[c].m[j + 1];
    end;
  end;
  undefine cq[c].m[cq[c].n - 1];
  cq[c].n := cq[c].n - 1;
end;

procedure PqPush(c: Core; a: ProbeAck);
begin
  if pq[c].n = PACK_DEPTH then error "probe-ack queue overflow"; end;
  pq[c].m[pq[c].n] := a;
  pq[c].n := pq[c].n + 1;
end;

procedure PqPop(c: Core);
begin
  for j: PqIdx do
    if j < pq[c].n - 1 then pq[c].m[j] := pq[c].m[j + 1]; end;
  end;
  undefine pq[c].m[pq[c].n - 1];
  pq[c].n := pq[c].n - 1;
end;

procedure FreqPush(op: Opcode; l: Line);
begin
  if freq.n = FAB_DEPTH then error "FREQ overflow"; end;
  freq.m[freq.n].op := op;
  freq.m[freq.n].line := l;
  freq.n := freq.n + 1;
end;

procedure FreqPop();
begin
  for j: FabIdx do
    if j < freq.n - 1 then freq.m[j] := freq.m[j + 1]; end;
  end;
  undefine freq.m[freq.n - 1];
  freq.n := freq.n - 1;
end;

procedure FsnpPush(t: SnpType; l: Line);
begin
  if fsnp.n = FAB_DEPTH then error "FSNP overflow"; end;
  fsnp.m[fsnp.n].typ := t;
  fsnp.m[fsnp.n].line := l;
  fsnp.n := fsnp.n + 1;
end;

procedure FsnpPop();
begin
  for j: FabIdx do
    if j < fsnp.n - 1 then fsnp.m[j] := fsnp.m[j + 1]; end;
  end;
  undefine fsnp.m[fsnp.n - 1];
  fsnp.n := fsnp.n - 1;
end;

procedure FsrspPushAck(l: Line);
begin
  if fsrsp.n = FAB_DEPTH then error "FSRSP overflow"; end;
  fsrsp.m[fsrsp.n].kind := FS_COMP_ACK;
  fsrsp.m[fsrsp.n].line := l;
  fsrsp.n := fsrsp.n + 1;
end;

procedure FsrspPushSnoop(l: Line; r: State; df: boolean);
begin
  if fsrsp.n = FAB_DEPTH then error "FSRSP overflow"; end;
  fsrsp.m[fsrsp.n].kind := FS_SNP_RESP;
  fsrsp.m[fsrsp.n].line := l;
  fsrsp.m[fsrsp.n].resp := r;
  fsrsp.m[fsrsp.n].dfollow := df;
  fsrsp.n := fsrsp.n + 1;
end;

procedure FsrspPop();
begin
  for j: FabIdx do
    if j < fsrsp.n - 1 then fsrsp.m[j] := fsrsp.m[j + 1]; end;
  end;
  undefine fsrsp.m[fsrsp.n - 1];
  fsrsp.n := fsrsp.n - 1;
end;

procedure FdnPush(k: FDnKind; l: Line; d: Val);
begin
  if fdn.n = FAB_DEPTH then error "FDAT_DN overflow"; end;
  fdn.m[fdn.n].kind := k;
  fdn.m[fdn.n].line := l;
  fdn.m[fdn.n].data := d;
  fdn.n := fdn.n + 1;
end;

procedure FdnPop();
begin
  for j: FabIdx do
    if j < fdn.n - 1 then fdn.m[j] := fdn.m[j + 1]; end;
  end;
  undefine fdn.m[fdn.n - 1];
  fdn.n := fdn.n - 1;
end;

procedure FupPushData(l: Line; g: FillGrant; d: Val);
begin
  if fup.n = FAB_DEPTH then error "FDAT_UP overflow"; end;
  fup.m[fup.n].kind := FUP_DATA;
  fup.m[fup.n].line := l;
  fup.m[fup.n].grant := g;
  fup.m[fup.n].data := d;
  fup.n := fup.n + 1;
end;

procedure FupPushComp(l: Line);
begin
  if fup.n = FAB_DEPTH then error "FDAT_UP overflow"; end;
  fup.m[fup.n].kind := FUP_COMP;
  fup.m[fup.n].line := l;
  fup.n := fup.n + 1;
end;

procedure FupPop();
begin
  for j: FabIdx do
    if j < fup.n - 1 then fup.m[j] := fup.m[j + 1]; end;
  end;
  undefine fup.m[fup.n - 1];
  fup.n := fup.n - 1;
end;

-- L2 to core messages

procedure SendData(c: Core; l: Line; d: Val; g: State);
var msg: CoreMsg;
begin
  undefine msg;
  msg.kind := CM_RSP;
  msg.line := l;
  msg.hasdata := true;
  msg.data := d;
  msg.grant := g;
  CqPush(c, msg);
end;

procedure SendAck(c: Core; l: Line);
var msg: CoreMsg;
begin
  undefine msg;
  msg.kind := CM_RSP;
  msg.line := l;
  msg.hasdata := false;
  CqPush(c, msg);
end;

function SnoopProbing(l: Line): boolean;
begin
  return snp[l].valid & snp[l].probing;
end;

function ProbeOutstanding(c: Core; l: Line): boolean;
begin
  return (mshr.valid & mshr.line = l & mshr.pend[c])
       | (wbb.valid & wbb.line = l & wbb.pend[c])
       | (SnoopProbing(l) & snp[l].pend[c]);
end;

procedure SendProbe(c: Core; l: Line; t: PrbType; who: Issuer);
var msg: CoreMsg;
begin
  assert !ProbeOutstanding(c, l) "two probes outstanding to one core and line";
  undefine msg;
  msg.kind := CM_PRB;
  msg.line := l;
  msg.ptype := t;
  msg.iss := who;
  CqPush(c, msg);
end;

-- L2 line status

function LineBusy(l: Line): boolean;
begin
  return (mshr.valid & mshr.line = l)
       | (wbb.valid & wbb.line = l)
       | SnoopProbing(l);
end;

function TagHolds(l: Line): boolean;
begin
  return tag.valid & tag.line = l;
end;

function NeedsWbb(): boolean;
begin
  return tag.st = M | AnyIn(tag.pres);
end;

-- A miss needs the MSHR and its way; the way's line leaves through the WBB
function CanAllocMiss(l: Line): boolean;
begin
  if mshr.valid then return false; end;
  if !tag.valid then return true; end;
  if wbb.valid & wbb.line = tag.line then return false; end;
  if SnoopProbing(tag.line) then return false; end;
  if NeedsWbb() & wbb.valid then return false; end;
  return true;
end;

procedure FreeWbb();
begin
  undefine wbb;
  wbb.valid := false;
end;

procedure FreeMshr();
begin
  undefine mshr;
  mshr.valid := false;
end;

procedure InvalidateTag();
begin
  undefine tag;
  tag.valid := false;
end;

procedure NewMshr(c: Core; l: Line; op: Opcode);
begin
  undefine mshr;
  mshr.valid := true;
  mshr.line := l;
  mshr.core := c;
  mshr.op := op;
  mshr.hasdata := false;
  ClearSet(mshr.pend);
  ClearSet(mshr.owe);
  mshr.bad := false;
  mshr.refetch := false;
  mshr.fill := false;
  mshr.sent := true;
end;

procedure MoveVictim();
var v: Line;
begin
  if tag.valid then
    v := tag.line;
    if NeedsWbb() then
      undefine wbb;
      wbb.valid := true;
      wbb.line := v;
      wbb.kind := WB_VICTIM;
      wbb.dirty := (tag.st = M);
      wbb.data := tag.data;
      wbb.pres := tag.pres;
      ClearSet(wbb.pend);
      if AnyIn(tag.pres) then
        wbb.phase := WB_PROBE;
        for o: Core do
          if tag.pres[o] then
            SendProbe(o, v, PRB_INVALIDATE, ISS_WBB);
            wbb.pend[o] := true;
          end;
        end;
      else
        wbb.phase := WB_READY;
      end;
    end;
    InvalidateTag();
  end;
end;

procedure AllocMiss(c: Core; l: Line; op: Opcode);
begin
  MoveVictim();
  NewMshr(c, l, op);
  mshr.fab := true;
  mshr.upg := false;
  mshr.phase := MS_FILL;
  if op = RD_SHARED then
    FreqPush(READ_SHARED, l);
  else
    FreqPush(READ_UNIQUE, l);
  end;
end;

-- A fill's pass finds the line in its bank
function FillPresent(l: Line): boolean;
begin
  return TagHolds(l) | (mshr.valid & mshr.line = l) | (wbb.valid & wbb.line = l) | snp[l].valid;
end;

-- A fill MSHR has no primary target and sends its read in a later step
procedure AllocFill(l: Line);
begin
  MoveVictim();
  undefine mshr;
  mshr.valid := true;
  mshr.line := l;
  mshr.op := RD_SHARED;
  mshr.hasdata := false;
  ClearSet(mshr.pend);
  ClearSet(mshr.owe);
  mshr.bad := false;
  mshr.refetch := false;
  mshr.fill := true;
  mshr.sent := false;
  mshr.fab := true;
  mshr.upg := false;
  mshr.phase := MS_FILL;
end;

procedure AllocUpgrade(c: Core; l: Line; op: Opcode);
begin
  NewMshr(c, l, op);
  mshr.fab := true;
  mshr.upg := true;
  mshr.phase := MS_FILL;
  FreqPush(READ_UNIQUE, l);
end;

procedure AllocProbe(c: Core; l: Line; op: Opcode);
begin
  NewMshr(c, l, op);
  mshr.fab := false;
  mshr.upg := false;
  mshr.phase := MS_PROBE;
  for o: Core do
    if o != c & tag.pres[o] then
      if op = RD_SHARED then
        SendProbe(o, l, PRB_DOWNGRADE, ISS_MSHR);
      else
        SendProbe(o, l, PRB_INVALIDATE, ISS_MSHR);
      end;
      mshr.pend[o] := true;
    end;
  end;
end;

-- Answer a request from the tag array once the line is owned as needed
procedure AnswerFromTag(c: Core; l: Line; op: Opcode);
begin
  assert TagHolds(l) "answer without the line";
  switch op
  case RD_SHARED:
    if (tag.st = E | tag.st = M) & !OthersIn(tag.pres, c) then
      SendData(c, l, tag.data, E);
      tag.excl := true;
    else
      assert !tag.excl | OnlyIn(tag.pres, c) "shared grant beside an exclusive holder";
      SendData(c, l, tag.data, S);
      tag.excl := false;
    end;
    tag.pres[c] := true;
  case RD_UNIQUE:
    assert tag.st = E | tag.st = M "unique grant of a line not owned";
    assert !OthersIn(tag.pres, c) "unique grant beside other holders";
    SendData(c, l, tag.data, E);
    ClearSet(tag.pres);
    tag.pres[c] := true;
    tag.excl := true;
  case UPGRADE:
    assert tag.st = E | tag.st = M "upgrade grant of a line not owned";
    assert !OthersIn(tag.pres, c) "upgrade grant beside other holders";
    cover "UPGRADE answered with data after its copy was invalidated" !tag.pres[c];
    if tag.pres[c] then
      SendAck(c, l);
    else
      SendData(c, l, tag.data, E);
    end;
    ClearSet(tag.pres);
    tag.pres[c] := true;
    tag.excl := true;
  case WRITE_PARTIAL:
    assert tag.st = E | tag.st = M "store to a line not owned";
    assert !OthersIn(tag.pres, c) "store beside other holders";
    Store(tag.data, l);
    tag.st := M;
    tag.pres[c] := false;
    tag.excl := false;
    SendAck(c, l);
  else
    error "unexpected opcode answered from the tag array";
  end;
end;

-- Whether a request can take its T4 decision now; otherwise it stays parked
function CanServe(c: Core; l: Line): boolean;
var op: Opcode;
begin
  if LineBusy(l) then return false; end;
  op := rb[c][l].op;
  switch op
  case WRITE_BACK, EVICT:
    return true;
  case RD_SHARED:
    if TagHolds(l) then
      return !(tag.excl & OthersIn(tag.pres, c)) | !mshr.valid;
    else
      return CanAllocMiss(l);
    end;
  else
    if TagHolds(l) & (tag.st = E | tag.st = M) then
      return !OthersIn(tag.pres, c) | !mshr.valid;
    elsif TagHolds(l) then
      return !mshr.valid;
    else
      return CanAllocMiss(l);
    end;
  end;
end;

procedure Serve(c: Core; l: Line);
var op: Opcode; d: Val; hit: boolean;
begin
  op := rb[c][l].op;
  if op = WRITE_BACK then d := rb[c][l].data; end;
  undefine rb[c][l];
  rb[c][l].valid := false;
  hit := TagHolds(l);

  switch op
  case WRITE_BACK:
    cover "WRITE_BACK dropped after a probe took its data" !(hit & tag.excl & OnlyIn(tag.pres, c));
    if hit & tag.excl & OnlyIn(tag.pres, c) then
      assert d = latest[l] "accepted WRITE_BACK holds a stale value";
      tag.data := d;
      tag.st := M;
      tag.excl := false;
    end;
    if hit then tag.pres[c] := false; end;
    SendAck(c, l);
  case EVICT:
    if hit then
      if tag.excl & OnlyIn(tag.pres, c) then tag.excl := false; end;
      tag.pres[c] := false;
    end;
    SendAck(c, l);
  case RD_SHARED:
    if hit then
      if tag.excl & OthersIn(tag.pres, c) then
        AllocProbe(c, l, op);
      else
        AnswerFromTag(c, l, op);
      end;
    else
      AllocMiss(c, l, op);
    end;
  else
    if hit & (tag.st = E | tag.st = M) then
      if OthersIn(tag.pres, c) then
        AllocProbe(c, l, op);
      else
        AnswerFromTag(c, l, op);
      end;
    elsif hit then
      AllocUpgrade(c, l, op);
    else
      AllocMiss(c, l, op);
    end;
  end;
end;

-- Completion pass of the MSHR
procedure CompleteMshr();
var l: Line; c: Core;
begin
  l := mshr.line;
  if mshr.fab then
    assert mshr.data = latest[l] "fill is not the latest value";
    if !TagHolds(l) then
      assert !tag.valid "fill way not reserved";
      undefine tag;
      tag.valid := true;
      tag.line := l;
      ClearSet(tag.pres);
      tag.excl := false;
    end;
    tag.data := mshr.data;
    if mshr.grant = DATA_E then tag.st := E; else tag.st := S; end;
    FsrspPushAck(l);
  else
    assert TagHolds(l) "probe-only MSHR lost its line";
    if mshr.hasdata then
      tag.data := mshr.data;
      tag.st := M;
    end;
  end;

  if mshr.fill then
    assert !AnyIn(mshr.owe) | tag.st = E "store merged into a fill that was not granted E";
  else
    c := mshr.core;
    AnswerFromTag(c, l, mshr.op);
  end;

  -- Apply merged stores and owe their acks
  for o: Core do
    if mshr.owe[o] then
      Store(tag.data, l);
      tag.st := M;
      tag.pres[o] := false;
      SendAck(o, l);
    end;
  end;
  FreeMshr();
end;

-- Snoop answers

procedure SnoopAnswer(l: Line; r: State; df: boolean; d: Val);
begin
  FsrspPushSnoop(l, r, df);
  if df then FdnPush(FDN_SNOOP_DATA, l, d); end;
  undefine snp[l];
  snp[l].valid := false;
end;

procedure SnoopFinish(l: Line);
var dirty: boolean; d: Val;
begin
  assert TagHolds(l) "snoop lost the tag entry";
  if snp[l].row = ROW_UPGRADE then
    InvalidateTag();
    SnoopAnswer(l, I, false, 0);
    return;
  end;

  dirty := snp[l].l1dirty | tag.st = M;
  if snp[l].l1dirty then d := snp[l].l1data; else d := tag.data; end;

  -- A clean in flight is cancelled if its WRITE_CLEAN has not gone out
  cover "snoop cancels a WRITE_CLEAN"
    CLEAN = 0 | (wbb.valid & wbb.line = l & wbb.kind = WB_CLEAN & wbb.phase = WB_READY);
  cover "snoop crosses a sent WRITE_CLEAN"
    CLEAN = 0 | (wbb.valid & wbb.line = l & wbb.kind = WB_CLEAN & wbb.phase = WB_SENT);
  if wbb.valid & wbb.line = l & wbb.kind = WB_CLEAN then
    assert wbb.phase != WB_PROBE "snoop overtook the probe phase of a clean";
    if wbb.phase = WB_READY then FreeWbb(); end;
  end;

  if snp[l].typ = SNP_SHARED then
    tag.data := d;
    tag.st := S;
    tag.excl := false;
    SnoopAnswer(l, S, dirty, d);
  else
    InvalidateTag();
    SnoopAnswer(l, I, dirty, d);
  end;
end;

function SnoopWaits(l: Line): boolean;
begin
  return (mshr.valid & mshr.line = l & mshr.phase != MS_FILL)
       | (wbb.valid & wbb.line = l & wbb.phase = WB_PROBE);
end;

function SnoopMeetsUpgrade(l: Line; op: Opcode): boolean;
begin
  return snp[l].typ = SNP_INV & !(wbb.valid & wbb.line = l & wbb.kind = WB_VICTIM)
       & mshr.valid & mshr.line = l & (mshr.upg | mshr.refetch) & TagHolds(l) & mshr.op = op;
end;

procedure SnoopLookup(l: Line);
begin
  -- Row 3 races, counted at every lookup so that a run without the peer's
  -- unique reads passes them at once
  cover "SNP_INV meets an UPGRADE on an S line" PEER < 2 | SnoopMeetsUpgrade(l, UPGRADE);
  cover "SNP_INV meets an RD_UNIQUE on an S line" PEER < 2 | SnoopMeetsUpgrade(l, RD_UNIQUE);
  cover "SNP_INV meets a WRITE_PARTIAL on an S line" PEER < 2 | SnoopMeetsUpgrade(l, WRITE_PARTIAL);

  if wbb.valid & wbb.line = l & wbb.kind = WB_VICTIM then
    -- Row 1: the line is being evicted
    cover "snoop meets an eviction before its WRITE_BACK" wbb.phase = WB_READY;
    cover "snoop meets an eviction after its WRITE_BACK" wbb.phase = WB_SENT;
    SnoopAnswer(l, I, wbb.dirty, wbb.data);
    if wbb.phase = WB_READY then
      FreeWbb();
    else
      wbb.dirty := false;
    end;

  elsif mshr.valid & mshr.line = l & (mshr.upg | mshr.refetch) & TagHolds(l) then
    -- Row 3: the S copy of an upgrade waiting for the fabric
    if snp[l].typ = SNP_SHARED then
      SnoopAnswer(l, S, false, 0);
    else
      snp[l].row := ROW_UPGRADE;
      snp[l].l1dirty := false;
      ClearSet(snp[l].pend);
      for o: Core do
        if tag.pres[o] then
          SendProbe(o, l, PRB_INVALIDATE, ISS_SNP);
          snp[l].pend[o] := true;
        end;
      end;
      if AnyIn(snp[l].pend) then
        snp[l].probing := true;
      else
        SnoopFinish(l);
      end;
    end;

  elsif mshr.valid & mshr.line = l then
    -- Row 5: the fabric read is outstanding and the L2 has no copy
    SnoopAnswer(l, I, false, 0);

  elsif TagHolds(l) then
    -- Row 2, which also covers a clean in flight
    snp[l].row := ROW_TAG;
    snp[l].l1dirty := false;
    ClearSet(snp[l].pend);
    if snp[l].typ = SNP_SHARED then
      if tag.excl then
        for o: Core do
          if tag.pres[o] then
            SendProbe(o, l, PRB_DOWNGRADE, ISS_SNP);
            snp[l].pend[o] := true;
          end;
        end;
      end;
    else
      for o: Core do
        if tag.pres[o] then
          SendProbe(o, l, PRB_INVALIDATE, ISS_SNP);
          snp[l].pend[o] := true;
        end;
      end;
    end;
    if AnyIn(snp[l].pend) then
      snp[l].probing := true;
    else
      SnoopFinish(l);
    end;

  else
    SnoopAnswer(l, I, false, 0);
  end;
end;

-- Clean: merge L1 dirty data into the line, then write it if dirty
procedure CleanReady();
begin
  assert TagHolds(wbb.line) "clean lost its line";
  if wbb.dirty then
    tag.data := wbb.data;
    tag.st := M;
  end;
  if tag.st = M then
    wbb.data := tag.data;
    wbb.dirty := true;
    wbb.phase := WB_READY;
  else
    FreeWbb();
  end;
end;

-- I/O write of a full line once no cache holds it, then the stash
procedure IoWrite(l: Line);
begin
  alias h: home[l] do
    assert h.l2 = H_I "stash sent to a listed holder";
    h.peer := I;
    undefine h.pdata;
    latest[l] := (latest[l] + 1) % NVAL;
    h.mem := latest[l];
    FsnpPush(SNP_STASH, l);
    h.busy := HB_STASH;
  end;
end;

-- Home node grants to the peer

procedure PeerGrant(l: Line; op: Opcode);
begin
  alias h: home[l] do
    assert h.mem = latest[l] "home grants a stale value to the peer";
    if op = READ_SHARED then
      if h.l2 = H_I & PEER_EXCLUSIVE = 1 then h.peer := E; else h.peer := S; end;
    else
      assert h.l2 = H_I "peer made unique while the L2 is listed";
      h.peer := E;
    end;
    h.pdata := h.mem;
  end;
end;

-- Quiet line: nothing in flight for it anywhere
function LineQuiet(l: Line): boolean;
begin
  for c: Core do
    if l1[c][l].pend then return false; end;
    for j: CqIdx do
      if j < cq[c].n & cq[c].m[j].line = l then return false; end;
    end;
    for j: PqIdx do
      if j < pq[c].n & pq[c].m[j].line = l then return false; end;
    end;
  end;
  if LineBusy(l) | snp[l].valid then return false; end;
  if fillq.valid & fillq.line = l then return false; end;
  alias h: home[l] do
    if h.busy != HB_NONE | h.hasreq | h.wvalid | h.svalid | h.sdvalid then return false; end;
  end;
  for j: FabIdx do
    if j < freq.n & freq.m[j].line = l then return false; end;
    if j < fsnp.n & fsnp.m[j].line = l then return false; end;
    if j < fsrsp.n & fsrsp.m[j].line = l then return false; end;
    if j < fdn.n & fdn.m[j].line = l then return false; end;
    if j < fup.n & fup.m[j].line = l then return false; end;
  end;
  return true;
end;

-- The copy that owns a quiet line holds the latest value
function QuietValueOk(l: Line): boolean;
begin
  if home[l].peer = M then return home[l].pdata = latest[l]; end;
  for c: Core do
    if l1[c][l].st = M then return l1[c][l].data = latest[l]; end;
  end;
  if TagHolds(l) then
    if tag.data != latest[l] then return false; end;
    if tag.st = M then return true; end;
  end;
  return home[l].mem = latest[l];
end;

function FirstRsp(c: Core): CqFind;
var r: CqFind;
begin
  r := -1;
  for j: CqIdx do
    if r = -1 & j < cq[c].n & cq[c].m[j].kind = CM_RSP then r := j; end;
  end;
  return r;
end;

-- First probe, presented only when no earlier response to its line is waiting
function DeliverablePrb(c: Core): CqFind;
var r: CqFind; blocked: boolean;
begin
  r := -1;
  for j: CqIdx do
    if r = -1 & j < cq[c].n & cq[c].m[j].kind = CM_PRB then r := j; end;
  end;
  if r = -1 then return -1; end;
  blocked := false;
  for j: CqIdx do
    if j < r & cq[c].m[j].kind = CM_RSP & cq[c].m[j].line = cq[c].m[r].line then
      blocked := true;
    end;
  end;
  if blocked then return -1; end;
  return r;
end;

------------------------------------------------------------------------
-- Start state

startstate "reset"
begin
  undefine l1;
  undefine rb;
  undefine cq;
  undefine pq;
  undefine snp;
  undefine freq;
  undefine fsnp;
  undefine fsrsp;
  undefine fdn;
  undefine fup;
  undefine home;
  for c: Core do
    for l: Line do
      l1[c][l].st := I;
      l1[c][l].pend := false;
      l1[c][l].wbfull := false;
      rb[c][l].valid := false;
    end;
    cq[c].n := 0;
    pq[c].n := 0;
  end;
  InvalidateTag();
  FreeMshr();
  FreeWbb();
  for l: Line do
    snp[l].valid := false;
    home[l].mem := 0;
    home[l].l2 := H_I;
    home[l].peer := I;
    home[l].busy := HB_NONE;
    home[l].hasreq := false;
    home[l].wvalid := false;
    home[l].svalid := false;
    home[l].sdvalid := false;
    latest[l] := 0;
  end;
  freq.n := 0;
  fsnp.n := 0;
  fsrsp.n := 0;
  fdn.n := 0;
  fup.n := 0;
  dbeLeft := DBE_BUDGET;
  undefine fillq;
  fillq.valid := false;
  ioLeft := STASH_BUDGET;
end;

------------------------------------------------------------------------
-- L1 behaviour

function CoreMayIssue(c: Core): boolean;
var n: 0..NLINE;
begin
  n := 0;
  for l: Line do
    if l1[c][l].pend then n := n + 1; end;
  end;
  return n < CORE_REQS;
end;

procedure SendReq(c: Core; l: Line; op: Opcode);
begin
  alias ln: l1[c][l] do
    ln.pend := true;
    ln.op := op;
    undefine rb[c][l];
    rb[c][l].valid := true;
    rb[c][l].op := op;
    if op = WRITE_BACK then
      -- The line leaves at once and its data waits for the first probe or the ack
      rb[c][l].data := ln.data;
      ln.wbfull := true;
      ln.wbdata := ln.data;
      ln.st := I;
      undefine ln.data;
    elsif op = EVICT then
      ln.st := I;
      undefine ln.data;
    end;
  end;
end;

ruleset c: Core; l: Line do
  alias ln: l1[c][l] do

    rule "L1 sends RD_SHARED"
      CoreMayIssue(c) & !ln.pend & ln.st = I
    ==>
    begin
      SendReq(c, l, RD_SHARED);
    end;

    rule "L1 sends RD_UNIQUE"
      CORE_RD_UNIQUE = 1 & l = SNOOP_LINE & CoreMayIssue(c) & !ln.pend & ln.st = I
    ==>
    begin
      SendReq(c, l, RD_UNIQUE);
    end;

    rule "L1 sends WRITE_PARTIAL"
      l = SNOOP_LINE & CoreMayIssue(c) & !ln.pend & ln.st = I
    ==>
    begin
      SendReq(c, l, WRITE_PARTIAL);
    end;

    rule "L1 sends UPGRADE"
      l = SNOOP_LINE & CoreMayIssue(c) & !ln.pend & ln.st = S
    ==>
    begin
      SendReq(c, l, UPGRADE);
    end;

    rule "L1 sends EVICT"
      CoreMayIssue(c) & !ln.pend & (ln.st = S | ln.st = E)
    ==>
    begin
      SendReq(c, l, EVICT);
    end;

    rule "L1 sends WRITE_BACK"
      CoreMayIssue(c) & !ln.pend & ln.st = M
    ==>
    begin
      SendReq(c, l, WRITE_BACK);
    end;

    rule "L1 drops a clean line"
      SILENT_DROP = 1 & l = SNOOP_LINE & !ln.pend & (ln.st = S | ln.st = E)
    ==>
    begin
      ln.st := I;
      undefine ln.data;
    end;

    rule "L1 stores"
      l = SNOOP_LINE & (ln.st = E | ln.st = M)
    ==>
    begin
      Store(ln.data, l);
      ln.st := M;
    end;

  end;
end;

ruleset c: Core do

  rule "L1 takes response"
    FirstRsp(c) != -1
  ==>
  var i: CqIdx; msg: CoreMsg;
  begin
    i := FirstRsp(c);
    msg := cq[c].m[i];
    CqRemove(c, i);
    alias ln: l1[c][msg.line] do
      if !ln.pend then error "response without an outstanding request"; end;
      switch ln.op
      case RD_SHARED:
        if !msg.hasdata then error "RD_SHARED answered without data"; end;
        if ln.st != I then error "RD_SHARED data for a held line"; end;
        ln.st := msg.grant;
        ln.data := msg.data;
        assert ln.data = latest[msg.line] "RD_SHARED returned a stale value";
      case RD_UNIQUE:
        if !msg.hasdata | msg.grant != E then error "RD_UNIQUE not answered with E data"; end;
        ln.st := E;
        ln.data := msg.data;
        assert ln.data = latest[msg.line] "RD_UNIQUE returned a stale value";
      case UPGRADE:
        if msg.hasdata then
          if msg.grant != E then error "UPGRADE data not granted E"; end;
          ln.st := E;
          ln.data := msg.data;
          assert ln.data = latest[msg.line] "UPGRADE returned a stale value";
        else
          if ln.st != S then error "UPGRADE acknowledged without data for a line no longer held"; end;
          ln.st := E;
          assert ln.data = latest[msg.line] "UPGRADE kept a stale copy";
        end;
      case WRITE_PARTIAL, EVICT:
        if msg.hasdata then error "data for a request owed an ack"; end;
      case WRITE_BACK:
        if msg.hasdata then error "data for a WRITE_BACK"; end;
        ln.wbfull := false;
        undefine ln.wbdata;
      else
        error "response to an unknown request";
      end;
      ln.pend := false;
      undefine ln.op;
    end;
  end;

  rule "L1 takes probe"
    DeliverablePrb(c) != -1
  ==>
  var i: CqIdx; msg: CoreMsg; a: ProbeAck;
  begin
    i := DeliverablePrb(c);
    msg := cq[c].m[i];
    CqRemove(c, i);
    undefine a;
    a.line := msg.line;
    a.iss := msg.iss;
    alias ln: l1[c][msg.line] do
      cover "back-invalidation meets a WRITE_BACK in flight" ln.wbfull & msg.iss = ISS_WBB;
      if ln.wbfull then
        -- First probe after a WRITE_BACK takes its data
        a.prior := M;
        a.data := ln.wbdata;
        ln.wbfull := false;
        undefine ln.wbdata;
      else
        a.prior := ln.st;
        if ln.st = M then a.data := ln.data; end;
      end;
      if msg.ptype = PRB_DOWNGRADE & ln.st != I then
        ln.st := S;
      else
        ln.st := I;
        undefine ln.data;
      end;
    end;
    PqPush(c, a);
  end;

end;

------------------------------------------------------------------------
-- L2 request handling

ruleset c: Core; l: Line do

  rule "L2 serves request"
    rb[c][l].valid & CanServe(c, l)
  ==>
  begin
    Serve(c, l);
  end;

  rule "L2 merges store into miss"
    rb[c][l].valid & rb[c][l].op = WRITE_PARTIAL
    & mshr.valid & mshr.line = l & mshr.fab & mshr.op = WRITE_PARTIAL
  ==>
  begin
    cover "store merges into a miss waiting for its fill" mshr.phase = MS_FILL;
    mshr.owe[c] := true;
    undefine rb[c][l];
    rb[c][l].valid := false;
  end;

  -- Only before its read goes out; later the store waits and runs as a hit
  rule "L2 merges store into a fill"
    rb[c][l].valid & rb[c][l].op = WRITE_PARTIAL
    & mshr.valid & mshr.line = l & mshr.fill & !mshr.sent
  ==>
  begin
    mshr.owe[c] := true;
    undefine rb[c][l];
    rb[c][l].valid := false;
  end;

end;

-- Probe acks
ruleset c: Core do

  rule "L2 takes probe ack"
    pq[c].n > 0
  ==>
  var a: ProbeAck; l: Line;
  begin
    a := pq[c].m[0];
    PqPop(c);
    l := a.line;
    if a.prior = M then
      assert a.data = latest[l] "dirty probe ack holds a stale value";
    end;

    switch a.iss
    case ISS_MSHR:
      if !(mshr.valid & mshr.line = l & mshr.pend[c]) then error "probe ack with no MSHR probe"; end;
      mshr.pend[c] := false;
      assert TagHolds(l) "MSHR probe without a tag entry";
      if a.prior = M then
        if mshr.fab then error "dirty ack to an upgrade probe"; end;
        mshr.data := a.data;
        mshr.hasdata := true;
      end;
      if mshr.op = RD_SHARED & !mshr.fab & (REFETCH_KEEPS_LISTING = 1 | !mshr.refetch) then
        tag.pres[c] := (a.prior != I);
      else
        tag.pres[c] := false;
      end;
      tag.excl := false;
      if !AnyIn(mshr.pend) then mshr.phase := MS_DONE; end;

    case ISS_WBB:
      if !(wbb.valid & wbb.line = l & wbb.pend[c]) then error "probe ack with no WBB probe"; end;
      wbb.pend[c] := false;
      if a.prior = M then
        wbb.data := a.data;
        wbb.dirty := true;
      end;
      if wbb.kind = WB_VICTIM then
        wbb.pres[c] := false;
        if !AnyIn(wbb.pend) then
          if wbb.dirty then wbb.phase := WB_READY; else FreeWbb(); end;
        end;
      else
        tag.pres[c] := (a.prior != I);
        tag.excl := false;
        if !AnyIn(wbb.pend) then CleanReady(); end;
      end;

    case ISS_SNP:
      if !(snp[l].valid & snp[l].probing & snp[l].pend[c]) then error "probe ack with no snoop probe"; end;
      snp[l].pend[c] := false;
      if a.prior = M then
        snp[l].l1dirty := true;
        snp[l].l1data := a.data;
      end;
      if snp[l].typ = SNP_SHARED then
        tag.pres[c] := (a.prior != I);
      else
        tag.pres[c] := false;
      end;
      tag.excl := false;
      if !AnyIn(snp[l].pend) then SnoopFinish(l); end;
    end;
  end;

end;

rule "MSHR completes"
  mshr.valid & mshr.phase = MS_DONE & !(mshr.bad & !mshr.hasdata & !mshr.fab)
  & !(wbb.valid & wbb.kind = WB_VICTIM & wbb.phase = WB_PROBE)
==>
begin
  CompleteMshr();
end;

-- A probing hit whose L2 data read found a clean-line double-bit error, and
-- which got no M data from its probes, refetches the line. The L1 copies that
-- the hit left (downgraded holders, an UPGRADE requester) are invalidated
-- first, because the home node takes the read as a drop of this L2's copy.
rule "MSHR read finds a clean-line double-bit error"
  dbeLeft > 0 & mshr.valid & !mshr.fab & !mshr.bad & mshr.phase != MS_FILL
  & TagHolds(mshr.line) & tag.st != M
==>
begin
  mshr.bad := true;
  dbeLeft := dbeLeft - 1;
end;

rule "MSHR starts a refetch"
  mshr.valid & mshr.phase = MS_DONE & mshr.bad & !mshr.hasdata & !mshr.fab & !mshr.refetch
==>
var l: Line;
begin
  l := mshr.line;
  mshr.refetch := true;
  for o: Core do
    if tag.pres[o] & (o != mshr.core | mshr.op = UPGRADE) then
      SendProbe(o, l, PRB_INVALIDATE, ISS_MSHR);
      mshr.pend[o] := true;
    end;
  end;
  if AnyIn(mshr.pend) then mshr.phase := MS_PROBE; end;
end;

rule "MSHR sends the refetch read"
  mshr.valid & mshr.phase = MS_DONE & mshr.refetch & !mshr.fab
==>
begin
  mshr.fab := true;
  mshr.phase := MS_FILL;
  if mshr.op = RD_SHARED then
    FreqPush(READ_SHARED, mshr.line);
  else
    FreqPush(READ_UNIQUE, mshr.line);
  end;
end;

rule "fill MSHR sends its read"
  mshr.valid & mshr.fill & !mshr.sent
==>
begin
  mshr.sent := true;
  if AnyIn(mshr.owe) then
    FreqPush(READ_UNIQUE, mshr.line);
  else
    FreqPush(READ_SHARED, mshr.line);
  end;
end;

-- Present, allocated or dropped, decided at the fill's own pass. A request
-- still in the request buffer is taken as not yet passed, so a parked
-- request of the line does not make the fill present here.
rule "fill takes its pass"
  fillq.valid
==>
var l: Line;
begin
  l := fillq.line;
  undefine fillq;
  fillq.valid := false;
  if !FillPresent(l) & CanAllocMiss(l) then
    AllocFill(l);
  end;
end;

-- Age limit, a full entry or the MSHR reserve
rule "fill dropped in the queue"
  fillq.valid
==>
begin
  undefine fillq;
  fillq.valid := false;
end;

rule "WBB sends its write"
  wbb.valid & wbb.phase = WB_READY
==>
begin
  if wbb.kind = WB_VICTIM then
    FreqPush(WRITE_BACK, wbb.line);
  else
    FreqPush(WRITE_CLEAN, wbb.line);
  end;
  FdnPush(FDN_WRITE_DATA, wbb.line, wbb.data);
  wbb.phase := WB_SENT;
end;

ruleset l: Line do

  rule "maintenance cleans line"
    CLEAN = 1 & l = SNOOP_LINE & TagHolds(l) & !wbb.valid & !LineBusy(l) & (tag.st = M | tag.excl)
  ==>
  begin
    undefine wbb;
    wbb.valid := true;
    wbb.line := l;
    wbb.kind := WB_CLEAN;
    wbb.dirty := false;
    ClearSet(wbb.pend);
    if tag.excl then
      wbb.phase := WB_PROBE;
      for o: Core do
        if tag.pres[o] then
          SendProbe(o, l, PRB_DOWNGRADE, ISS_WBB);
          wbb.pend[o] := true;
        end;
      end;
    else
      CleanReady();
    end;
  end;

  rule "L2 looks up snoop"
    snp[l].valid & !snp[l].probing & !SnoopWaits(l)
  ==>
  begin
    SnoopLookup(l);
  end;

end;

------------------------------------------------------------------------
-- L2 fabric inputs

rule "L2 takes snoop"
  fsnp.n > 0
==>
var l: Line;
begin
  l := fsnp.m[0].line;
  if snp[l].valid then error "second snoop to one line"; end;
  if fsnp.m[0].typ = SNP_STASH then
    -- Answered at once without a lookup, then a fill is pushed
    FsnpPop();
    FsrspPushSnoop(l, I, false);
    if !fillq.valid then
      fillq.valid := true;
      fillq.line := l;
    end;
  else
    undefine snp[l];
    snp[l].valid := true;
    snp[l].typ := fsnp.m[0].typ;
    snp[l].probing := false;
    FsnpPop();
  end;
end;

rule "L2 takes FDAT_UP"
  fup.n > 0
==>
var u: FUp; l: Line;
begin
  u := fup.m[0];
  FupPop();
  l := u.line;
  if u.kind = FUP_DATA then
    if !(mshr.valid & mshr.line = l & mshr.fab & mshr.phase = MS_FILL & mshr.sent) then
      error "fill with no MSHR waiting for it";
    end;
    mshr.grant := u.grant;
    mshr.data := u.data;
    mshr.hasdata := true;
    -- An upgrade invalidates the other S holders once it owns the line
    if mshr.upg & TagHolds(l) & OthersIn(tag.pres, mshr.core) then
      for o: Core do
        if o != mshr.core & tag.pres[o] then
          SendProbe(o, l, PRB_INVALIDATE, ISS_MSHR);
          mshr.pend[o] := true;
        end;
      end;
      mshr.phase := MS_PROBE;
    else
      mshr.phase := MS_DONE;
    end;
  else
    if !(wbb.valid & wbb.line = l & wbb.phase = WB_SENT) then
      error "COMP with no WBB entry waiting for it";
    end;
    if wbb.kind = WB_CLEAN & TagHolds(l) & tag.st = M then
      tag.st := E;
    end;
    FreeWbb();
  end;
end;

------------------------------------------------------------------------
-- Home node and peer

rule "home takes FREQ"
  freq.n > 0
==>
var l: Line;
begin
  l := freq.m[0].line;
  if home[l].hasreq then error "second L2 request to one line"; end;
  home[l].hasreq := true;
  home[l].req := freq.m[0].op;
  FreqPop();
end;

rule "home takes FDAT_DN"
  fdn.n > 0
==>
var l: Line;
begin
  l := fdn.m[0].line;
  if fdn.m[0].kind = FDN_WRITE_DATA then
    if home[l].wvalid then error "second write data for one line"; end;
    home[l].wvalid := true;
    home[l].wdata := fdn.m[0].data;
  else
    if home[l].sdvalid then error "second snoop data for one line"; end;
    home[l].sdvalid := true;
    home[l].sdata := fdn.m[0].data;
  end;
  FdnPop();
end;

rule "home takes FSRSP"
  fsrsp.n > 0
==>
var l: Line;
begin
  l := fsrsp.m[0].line;
  if fsrsp.m[0].kind = FS_COMP_ACK then
    if home[l].busy != HB_ACK then error "COMP_ACK with no read waiting for it"; end;
    home[l].busy := HB_NONE;
  elsif home[l].busy = HB_STASH then
    if fsrsp.m[0].resp != I | fsrsp.m[0].dfollow then error "stash answered with a state or data"; end;
    home[l].busy := HB_NONE;
  else
    if home[l].busy != HB_SNOOP | home[l].svalid then error "snoop response with no snoop"; end;
    home[l].svalid := true;
    home[l].sresp := fsrsp.m[0].resp;
    home[l].sdfollow := fsrsp.m[0].dfollow;
  end;
  FsrspPop();
end;

ruleset l: Line do
  alias h: home[l] do

    rule "peer reads shared"
      (PEER = 1 | PEER = 2) & l = SNOOP_LINE & h.busy = HB_NONE & h.peer = I
    ==>
    begin
      if h.l2 = H_EM then
        FsnpPush(SNP_SHARED, l);
        h.busy := HB_SNOOP;
        h.pop := READ_SHARED;
      else
        PeerGrant(l, READ_SHARED);
      end;
    end;

    rule "peer reads unique"
      (PEER = 2 | PEER = 3) & l = SNOOP_LINE & h.busy = HB_NONE & (h.peer = I | h.peer = S)
    ==>
    begin
      if h.l2 != H_I then
        FsnpPush(SNP_INV, l);
        h.busy := HB_SNOOP;
        h.pop := READ_UNIQUE;
      else
        PeerGrant(l, READ_UNIQUE);
      end;
    end;

    rule "I/O agent writes the line"
      l = SNOOP_LINE & ioLeft > 0 & h.busy = HB_NONE
    ==>
    begin
      ioLeft := ioLeft - 1;
      if h.l2 != H_I then
        FsnpPush(SNP_INV, l);
        h.busy := HB_SNOOP;
        h.pop := IO_WRITE;
      else
        IoWrite(l);
      end;
    end;

    rule "peer stores"
      h.peer = E | h.peer = M
    ==>
    begin
      Store(h.pdata, l);
      h.peer := M;
    end;

    rule "peer evicts"
      h.busy = HB_NONE & h.peer != I
    ==>
    begin
      if h.peer = M then h.mem := h.pdata; end;
      h.peer := I;
      undefine h.pdata;
    end;

    rule "home completes snoop"
      h.busy = HB_SNOOP & h.svalid & (!h.sdfollow | h.sdvalid)
    ==>
    begin
      if h.sdfollow then h.mem := h.sdata; end;
      if h.pop != READ_SHARED & h.sresp != I then error "SNP_INV not answered I"; end;
      if h.sresp = S then h.l2 := H_S; else h.l2 := H_I; end;
      h.busy := HB_NONE;
      h.svalid := false;
      h.sdvalid := false;
      undefine h.sresp;
      undefine h.sdfollow;
      undefine h.sdata;
      if h.pop = IO_WRITE then
        IoWrite(l);
      else
        PeerGrant(l, h.pop);
      end;
      undefine h.pop;
    end;

    rule "home serves L2 read"
      h.busy = HB_NONE & h.hasreq & (h.req = READ_SHARED | h.req = READ_UNIQUE)
    ==>
    var g: FillGrant;
    begin
      -- A read from a listed holder first drops its clean copy
      h.l2 := H_I;
      if h.peer = M then h.mem := h.pdata; end;
      if h.req = READ_SHARED & h.peer != I then
        h.peer := S;
        g := DATA_S;
      else
        h.peer := I;
        undefine h.pdata;
        g := DATA_E;
      end;
      assert h.mem = latest[l] "home fills the L2 with a stale value";
      if g = DATA_E then h.l2 := H_EM; else h.l2 := H_S; end;
      FupPushData(l, g, h.mem);
      h.busy := HB_ACK;
      h.hasreq := false;
      undefine h.req;
    end;

    rule "home serves L2 write"
      h.busy = HB_NONE & h.hasreq & (h.req = WRITE_BACK | h.req = WRITE_CLEAN) & h.wvalid
    ==>
    begin
      -- Data from a non-owner is dropped
      if h.l2 = H_EM then
        h.mem := h.wdata;
        if h.req = WRITE_BACK then h.l2 := H_I; end;
      end;
      FupPushComp(l);
      h.hasreq := false;
      undefine h.req;
      h.wvalid := false;
      undefine h.wdata;
    end;

  end;
end;

------------------------------------------------------------------------
-- Properties

invariant "one writer or many readers"
  forall l: Line do
    (forall c: Core do
       (l1[c][l].st = E | l1[c][l].st = M)
       -> ((forall o: Core do o = c | l1[o][l].st = I end) & home[l].peer = I)
     end)
    & ((home[l].peer = E | home[l].peer = M)
       -> (forall c: Core do l1[c][l].st = I end) & !TagHolds(l))
    -- the E copy of a refetch is never read again, and a SNP_SHARED answers S
    -- without changing it
    & ((TagHolds(l) & (tag.st = E | tag.st = M) & !(mshr.valid & mshr.line = l & mshr.refetch))
       -> home[l].peer = I)
  end;

invariant "every L1 line is present in the L2"
  forall c: Core do
    forall l: Line do
      l1[c][l].st != I
      -> ((TagHolds(l) & tag.pres[c])
          | (wbb.valid & wbb.line = l & wbb.kind = WB_VICTIM & wbb.pres[c]))
    end
  end;

invariant "an L1 in E or M is listed as the exclusive holder"
  forall c: Core do
    forall l: Line do
      (l1[c][l].st = E | l1[c][l].st = M)
      -> ((TagHolds(l) & tag.excl & OnlyIn(tag.pres, c))
          | (wbb.valid & wbb.line = l & wbb.kind = WB_VICTIM & wbb.pres[c]))
    end
  end;

invariant "every valid copy holds the latest value"
  forall l: Line do
    (forall c: Core do l1[c][l].st != I -> l1[c][l].data = latest[l] end)
    & (home[l].peer != I -> home[l].pdata = latest[l])
  end;

invariant "a quiet line keeps its latest value"
  forall l: Line do
    LineQuiet(l) -> QuietValueOk(l)
  end;

liveness "every request is answered and the L2 drains"
  (forall c: Core do forall l: Line do !l1[c][l].pend end end)
  & !mshr.valid & !wbb.valid & !fillq.valid
  & (forall l: Line do !snp[l].valid & home[l].busy = HB_NONE end);

cover "fill held back by a victim probe"
  mshr.valid & mshr.fab & mshr.phase = MS_DONE & wbb.valid & wbb.kind = WB_VICTIM & wbb.phase = WB_PROBE;

cover "snoop waits for an MSHR holding L1 dirty data"
  exists l: Line do
    snp[l].valid & !snp[l].probing & mshr.valid & mshr.line = l & !mshr.fab & mshr.hasdata
  end;

cover "snoop waits for a victim probe phase"
  exists l: Line do
    snp[l].valid & !snp[l].probing & wbb.valid & wbb.line = l & wbb.phase = WB_PROBE
  end;

cover "store parks behind a clean"
  CLEAN = 0 |
  exists c: Core do
    rb[c][SNOOP_LINE].valid & rb[c][SNOOP_LINE].op = WRITE_PARTIAL
    & wbb.valid & wbb.kind = WB_CLEAN & wbb.line = SNOOP_LINE
  end;

-- Stash and refetch covers hold at once in a run without stashes or errors
cover "I/O write invalidates the L2 copy"
  STASH_BUDGET = 0
  | (home[SNOOP_LINE].busy = HB_SNOOP & home[SNOOP_LINE].pop = IO_WRITE);

cover "stash meets a miss of its line"
  STASH_BUDGET = 0
  | (fsnp.n > 0 & fsnp.m[0].typ = SNP_STASH
     & mshr.valid & mshr.line = fsnp.m[0].line & !mshr.fill);

cover "fill finds the line in the tag array"
  STASH_BUDGET = 0 | (fillq.valid & TagHolds(fillq.line));

cover "fill finds an MSHR of the line"
  STASH_BUDGET = 0 | (fillq.valid & mshr.valid & mshr.line = fillq.line);

cover "fill finds a WBB entry of the line"
  STASH_BUDGET = 0 | (fillq.valid & wbb.valid & wbb.line = fillq.line);

cover "fill dropped for want of resources"
  STASH_BUDGET = 0 | (fillq.valid & !FillPresent(fillq.line) & !CanAllocMiss(fillq.line));

cover "fill allocates an MSHR"
  STASH_BUDGET = 0 | (mshr.valid & mshr.fill);

cover "store merges into a fill before its read"
  STASH_BUDGET = 0 | (mshr.valid & mshr.fill & !mshr.sent & AnyIn(mshr.owe));

cover "fill completes with no target"
  STASH_BUDGET = 0 | (mshr.valid & mshr.fill & mshr.phase = MS_DONE & !AnyIn(mshr.owe));

cover "fill completes with a merged store"
  STASH_BUDGET = 0 | (mshr.valid & mshr.fill & mshr.phase = MS_DONE & AnyIn(mshr.owe));

cover "read parks on a fill MSHR"
  STASH_BUDGET = 0 |
  exists c: Core do
    rb[c][SNOOP_LINE].valid & rb[c][SNOOP_LINE].op = RD_SHARED
    & mshr.valid & mshr.fill & mshr.line = SNOOP_LINE
  end;

cover "store waits for a fill whose read was sent"
  STASH_BUDGET = 0 |
  exists c: Core do
    rb[c][SNOOP_LINE].valid & rb[c][SNOOP_LINE].op = WRITE_PARTIAL
    & mshr.valid & mshr.fill & mshr.sent & mshr.line = SNOOP_LINE
  end;

cover "SNP_SHARED downgrade meets a WRITE_BACK in flight"
  PEER = 0 | PEER = 3 |
  exists c: Core do
    DeliverablePrb(c) != -1
    & cq[c].m[DeliverablePrb(c)].iss = ISS_SNP & cq[c].m[DeliverablePrb(c)].ptype = PRB_DOWNGRADE
    & l1[c][cq[c].m[DeliverablePrb(c)].line].wbfull
  end;

cover "refetch after a clean-line double-bit error"
  DBE_BUDGET = 0 | (mshr.valid & mshr.refetch & mshr.fab);

cover "snoop meets a refetch"
  DBE_BUDGET = 0 |
  exists l: Line do
    snp[l].valid & !snp[l].probing & !SnoopWaits(l)
    & mshr.valid & mshr.line = l & mshr.refetch & TagHolds(l)
  end;
