-- Message-level model of the L1 to L2 coherence protocol with transactions

const
  QDEPTH: 4;                            -- slots per in-order channel
  LINES: 2;

type
  Cpu: scalarset(2);
  Line: scalarset(LINES);
  Val: enum { V_OLD, V_CUR, V_SPEC };   -- data relative to the serialization order
  QIdx: 0..QDEPTH-1;
  QCnt: 0..QDEPTH;

  Mesi: enum { MI, MS, ME, MM };
  DirState: enum { DIR_I, DIR_S, DIR_O };
  ReqOp: enum { RQ_RS, RQ_RU, RQ_UPG, RQ_WB, RQ_WC };
  MshrKind: enum { MK_RS, MK_PF, MK_RU, MK_UPG };
  MshrPhase: enum { MP_HOLD, MP_WAIT, MP_ACK };
  SnpKind: enum { SN_SH, SN_INV };
  RspKind: enum { RS_UGRANT, RS_WACK, RS_NACK };
  SrspKind: enum { SR_SNP, SR_FACK, SR_NOTE };
  LoadPhase: enum { LD_WAIT, LD_EXEC, LD_NOTICED };
  BusyOp: enum { BO_RS, BO_RU, BO_UPG, BO_EVICT };
  BusyPhase: enum { BP_SNOOP, BP_ACK };

  -- L1 STATE
  CacheLine: record
    st: Mesi;
    r: boolean;
    w: boolean;
    p: boolean;
    v: Val;                             -- undefined while invalid
  end;

  Mshr: record
    valid: boolean;
    kind: MshrKind;
    ph: MshrPhase;
    installed: boolean;                 -- fill acknowledgement fields
    keep: boolean;
    hasvic: boolean;
    vic: Line;
  end;

  WbEntry: record
    valid: boolean;
    op: ReqOp;
    v: Val;
  end;

  ReqSlot: record
    valid: boolean;
    op: ReqOp;
    keep: boolean;
    v: Val;                             -- WDAT value of a write
  end;

  LoadEntry: record
    valid: boolean;
    line: Line;
    txn: boolean;
    ph: LoadPhase;
    v: Val;
  end;

  StoreEntry: record
    valid: boolean;
    line: Line;
    txn: boolean;
  end;

  -- MESSAGES
  SnpMsg: record
    kind: SnpKind;
    line: Line;
    evict: boolean;
  end;

  RspMsg: record
    kind: RspKind;
    line: Line;
  end;

  RdatMsg: record
    line: Line;
    v: Val;
    g: Mesi;
  end;

  SrspMsg: record
    kind: SrspKind;
    line: Line;
    shared: boolean;
    hasdata: boolean;
    v: Val;
    installed: boolean;
    keep: boolean;
    hasvic: boolean;
    vic: Line;
  end;

  SnpQueue: record n: QCnt; m: array[QIdx] of SnpMsg; end;
  RspQueue: record n: QCnt; m: array[QIdx] of RspMsg; end;
  RdatQueue: record n: QCnt; m: array[QIdx] of RdatMsg; end;
  SrspQueue: record n: QCnt; m: array[QIdx] of SrspMsg; end;

  L1: record
    line: array[Line] of CacheLine;
    mshr: array[Line] of Mshr;
    wb: array[Line] of WbEntry;
    nwait: array[Line] of boolean;      -- victim notice not yet acknowledged
    nsend: array[Line] of boolean;      -- notice owed in an outside fill's acknowledgement
    req: array[Line] of ReqSlot;        -- REQ and WDAT, sunk per line by the L2
    snp: SnpQueue;
    rsp: RspQueue;
    rdat: RdatQueue;
    srsp: SrspQueue;
    tx: boolean;                        -- transaction active and not aborting
    susp: boolean;                      -- suspended flag
    sig: array[Line] of boolean;        -- exact set at this size
    rs: array[Line] of boolean;         -- retired reads of the transaction, ghost
    ld: LoadEntry;
    sq: StoreEntry;
  end;

  -- L2 STATE
  L2Line: record
    dir: array[Cpu] of DirState;
    mem: Val;
    busy: boolean;
    who: Cpu;
    op: BusyOp;
    ph: BusyPhase;
    pend: array[Cpu] of boolean;
  end;

var
  cpu: array[Cpu] of L1;
  l2: array[Line] of L2Line;

-- QUEUES
procedure PushSnp(c: Cpu; m: SnpMsg);
begin
  if cpu[c].snp.n = QDEPTH then error "SNP queue overflow" end;
  cpu[c].snp.m[cpu[c].snp.n] := m;
  cpu[c].snp.n := cpu[c].snp.n + 1;
end;

procedure PopSnp(c: Cpu);
begin
  for i: QIdx do
    if i + 1 < cpu[c].snp.n then cpu[c].snp.m[i] := cpu[c].snp.m[i + 1]; end;
  end;
  undefine cpu[c].snp.m[cpu[c].snp.n - 1];
  cpu[c].snp.n := cpu[c].snp.n - 1;
end;

procedure PushRsp(c: Cpu; m: RspMsg);
begin
  if cpu[c].rsp.n = QDEPTH then error "RSP queue overflow" end;
  cpu[c].rsp.m[cpu[c].rsp.n] := m;
  cpu[c].rsp.n := cpu[c].rsp.n + 1;
end;

procedure PopRsp(c: Cpu);
begin
  for i: QIdx do
    if i + 1 < cpu[c].rsp.n then cpu[c].rsp.m[i] := cpu[c].rsp.m[i + 1]; end;
  end;
  undefine cpu[c].rsp.m[cpu[c].rsp.n - 1];
  cpu[c].rsp.n := cpu[c].rsp.n - 1;
end;

procedure PushRdat(c: Cpu; m: RdatMsg);
begin
  if cpu[c].rdat.n = QDEPTH then error "RDAT queue overflow" end;
  cpu[c].rdat.m[cpu[c].rdat.n] := m;
  cpu[c].rdat.n := cpu[c].rdat.n + 1;
end;

procedure PopRdat(c: Cpu);
begin
  for i: QIdx do
    if i + 1 < cpu[c].rdat.n then cpu[c].rdat.m[i] := cpu[c].rdat.m[i + 1]; end;
  end;
  undefine cpu[c].rdat.m[cpu[c].rdat.n - 1];
  cpu[c].rdat.n := cpu[c].rdat.n - 1;
end;

procedure PushSrsp(c: Cpu; m: SrspMsg);
begin
  if cpu[c].srsp.n = QDEPTH then error "SRSP queue overflow" end;
  cpu[c].srsp.m[cpu[c].srsp.n] := m;
  cpu[c].srsp.n := cpu[c].srsp.n + 1;
end;

procedure PopSrsp(c: Cpu);
begin
  for i: QIdx do
    if i + 1 < cpu[c].srsp.n then cpu[c].srsp.m[i] := cpu[c].srsp.m[i + 1]; end;
  end;
  undefine cpu[c].srsp.m[cpu[c].srsp.n - 1];
  cpu[c].srsp.n := cpu[c].srsp.n - 1;
end;

-- SERIALIZATION
-- A write is serialized when it takes effect in an owned line (or at commit),
-- so every other copy of the line, wherever it is, becomes old.
procedure AgeValue(var v: Val);
begin
  if !isundefined(v) then
    if v = V_CUR then v := V_OLD; end;
  end;
end;

procedure Serialize(l: Line; writer: Cpu);
begin
  for c: Cpu do
    if cpu[c].tx & c != writer then
      if (cpu[c].line[l].st != MI & cpu[c].line[l].r) | cpu[c].sig[l] | cpu[c].rs[l] then
        error "write serialized while the line is in a live read set"
      end;
    end;
    if cpu[c].line[l].st != MI then AgeValue(cpu[c].line[l].v); end;
    if cpu[c].wb[l].valid then AgeValue(cpu[c].wb[l].v); end;
    if cpu[c].req[l].valid then AgeValue(cpu[c].req[l].v); end;
    if cpu[c].ld.valid then
      if cpu[c].ld.line = l & cpu[c].ld.ph != LD_WAIT then AgeValue(cpu[c].ld.v); end;
    end;
    for i: QIdx do
      if i < cpu[c].rdat.n then
        if cpu[c].rdat.m[i].line = l then AgeValue(cpu[c].rdat.m[i].v); end;
      end;
      if i < cpu[c].srsp.n then
        if cpu[c].srsp.m[i].kind = SR_SNP & cpu[c].srsp.m[i].line = l then
          if cpu[c].srsp.m[i].hasdata then AgeValue(cpu[c].srsp.m[i].v); end;
        end;
      end;
    end;
  end;
  AgeValue(l2[l].mem);
end;

-- L1 HELPERS
procedure Invalidate(c: Cpu; l: Line);
begin
  cpu[c].line[l].st := MI;
  cpu[c].line[l].r := false;
  cpu[c].line[l].w := false;
  cpu[c].line[l].p := false;
  undefine cpu[c].line[l].v;

  -- executed loads on a line that is lost get their notice
  if cpu[c].ld.valid & cpu[c].ld.ph = LD_EXEC then
    if cpu[c].ld.line = l then cpu[c].ld.ph := LD_NOTICED; end;
  end;
end;

procedure ClearLoad(c: Cpu);
begin
  undefine cpu[c].ld;
  cpu[c].ld.valid := false;
end;

procedure ClearStore(c: Cpu);
begin
  undefine cpu[c].sq;
  cpu[c].sq.valid := false;
end;

procedure FreeMshr(c: Cpu; l: Line);
begin
  undefine cpu[c].mshr[l];
  cpu[c].mshr[l].valid := false;
end;

procedure SendRequest(c: Cpu; l: Line);
begin
  cpu[c].req[l].valid := true;
  switch cpu[c].mshr[l].kind
    case MK_RS, MK_PF: cpu[c].req[l].op := RQ_RS;
    case MK_RU: cpu[c].req[l].op := RQ_RU;
    case MK_UPG: cpu[c].req[l].op := RQ_UPG;
  end;
  cpu[c].mshr[l].ph := MP_WAIT;
end;

-- A new request for a line waits while a write or a victim notice for it
-- is unacknowledged.
procedure AllocMshr(c: Cpu; l: Line; k: MshrKind);
begin
  undefine cpu[c].mshr[l];
  cpu[c].mshr[l].valid := true;
  cpu[c].mshr[l].kind := k;
  cpu[c].mshr[l].ph := MP_HOLD;
  if !cpu[c].wb[l].valid & !cpu[c].nwait[l] & !cpu[c].req[l].valid then
    SendRequest(c, l);
  end;
end;

procedure SendWrite(c: Cpu; l: Line; op: ReqOp; keep: boolean; v: Val);
begin
  if v = V_SPEC then error "speculative data in a write" end;
  if cpu[c].wb[l].valid | cpu[c].req[l].valid then error "second write for one line" end;
  cpu[c].wb[l].valid := true;
  cpu[c].wb[l].op := op;
  cpu[c].wb[l].v := v;
  cpu[c].req[l].valid := true;
  cpu[c].req[l].op := op;
  cpu[c].req[l].keep := keep;
  cpu[c].req[l].v := v;
end;

procedure SendFillAck(c: Cpu; l: Line);
var m: SrspMsg;
begin
  undefine m;
  m.kind := SR_FACK;
  m.line := l;
  m.installed := cpu[c].mshr[l].installed;
  m.keep := cpu[c].mshr[l].keep;
  m.hasvic := cpu[c].mshr[l].hasvic;
  if m.hasvic then m.vic := cpu[c].mshr[l].vic; end;
  PushSrsp(c, m);

  -- an Upgrade grant that found no S copy is reissued as ReadUnique
  if cpu[c].mshr[l].kind = MK_RU & !cpu[c].mshr[l].installed then
    AllocMshr(c, l, MK_RU);
  else
    FreeMshr(c, l);
  end;
end;

-- TRANSACTIONS
procedure Abort(c: Cpu);
begin
  for l: Line do
    if cpu[c].line[l].st != MI then
      if cpu[c].line[l].w then
        Invalidate(c, l);
      else
        cpu[c].line[l].r := false;
      end;
    end;
    cpu[c].sig[l] := false;
    cpu[c].rs[l] := false;
  end;
  cpu[c].tx := false;
  cpu[c].susp := false;
  if cpu[c].ld.valid then
    if cpu[c].ld.txn then ClearLoad(c); end;
  end;
  if cpu[c].sq.valid then
    if cpu[c].sq.txn then ClearStore(c); end;
  end;
end;

procedure Commit(c: Cpu);
begin
  for l: Line do
    if cpu[c].line[l].st != MI then
      if cpu[c].line[l].w then
        Serialize(l, c);
        cpu[c].line[l].st := MM;
        cpu[c].line[l].v := V_CUR;
      end;
      cpu[c].line[l].r := false;
      cpu[c].line[l].w := false;
    end;
    cpu[c].sig[l] := false;
    cpu[c].rs[l] := false;
  end;
  cpu[c].tx := false;
end;

-- Eviction of a present line. Returns true when a victim notice is owed.
function Evict(c: Cpu; l: Line): boolean;
begin
  if cpu[c].line[l].w then
    -- capacity abort first; the abort itself invalidates the line
    Abort(c);
    return false;
  end;
  if cpu[c].line[l].r then
    cpu[c].sig[l] := true;
    if cpu[c].line[l].st = MM then
      SendWrite(c, l, RQ_WB, true, cpu[c].line[l].v);
    end;
    Invalidate(c, l);
    return false;
  end;
  if cpu[c].line[l].st = MM then
    SendWrite(c, l, RQ_WB, false, cpu[c].line[l].v);
    Invalidate(c, l);
    return false;
  end;
  if cpu[c].mshr[l].valid then
    -- an Upgrade is in flight and its grant settles the listing, because a
    -- notice could reach the L2 after that grant
    Invalidate(c, l);
    return false;
  end;
  cpu[c].nwait[l] := true;
  Invalidate(c, l);
  return true;
end;

function CanEvict(c: Cpu; l: Line): boolean;
begin
  if cpu[c].line[l].st = MI then return false; end;
  if cpu[c].line[l].st = MM & !cpu[c].line[l].w then
    -- the writeback buffer holds one entry per line
    return !cpu[c].wb[l].valid & !cpu[c].req[l].valid;
  end;
  return true;
end;

-- Install a fill and replay the load waiting for it.
procedure Install(c: Cpu; l: Line; v: Val; g: Mesi);
begin
  if cpu[c].line[l].st != MI then error "fill for a line already present" end;
  cpu[c].line[l].st := g;
  cpu[c].line[l].v := v;
  cpu[c].line[l].w := false;
  cpu[c].line[l].r := cpu[c].tx & cpu[c].sig[l];
  cpu[c].line[l].p := cpu[c].mshr[l].kind = MK_PF & !cpu[c].line[l].r;

  if cpu[c].ld.valid then
    if cpu[c].ld.line = l & cpu[c].ld.ph = LD_WAIT then
      cpu[c].line[l].p := false;
      if cpu[c].ld.txn then
        cpu[c].ld.ph := LD_EXEC;
        cpu[c].ld.v := v;
      else
        if v = V_SPEC then error "plain or suspended load replay returned transactional data" end;
        if v != V_CUR then error "plain load replay returned a stale value" end;
        ClearLoad(c);
      end;
    end;
  end;

  cpu[c].mshr[l].ph := MP_ACK;
  cpu[c].mshr[l].installed := true;
  cpu[c].mshr[l].keep := false;
  cpu[c].mshr[l].hasvic := false;
end;

-- A suspended load meets the running transaction's data on a W line or on a
-- live transactional store to its line.
function MeetsTxnData(c: Cpu; l: Line): boolean;
begin
  if !cpu[c].tx then return false; end;
  if cpu[c].line[l].st != MI & cpu[c].line[l].w then return true; end;
  if cpu[c].sq.valid then
    if cpu[c].sq.txn & cpu[c].sq.line = l then return true; end;
  end;
  return false;
end;

procedure IssueStore(c: Cpu; l: Line; txn: boolean);
begin
  cpu[c].sq.valid := true;
  cpu[c].sq.line := l;
  cpu[c].sq.txn := txn;
  if (cpu[c].line[l].st = MI | cpu[c].line[l].st = MS) & !cpu[c].mshr[l].valid then
    if cpu[c].line[l].st = MS then AllocMshr(c, l, MK_UPG); else AllocMshr(c, l, MK_RU); end;
  end;
end;

-- L2 HELPERS
procedure L2Idle(l: Line);
begin
  l2[l].busy := false;
  undefine l2[l].who;
  undefine l2[l].op;
  undefine l2[l].ph;
  for d: Cpu do l2[l].pend[d] := false; end;
end;

procedure L2Snoop(l: Line; d: Cpu; k: SnpKind; evict: boolean);
var m: SnpMsg;
begin
  m.kind := k;
  m.line := l;
  m.evict := evict;
  l2[l].pend[d] := true;
  PushSnp(d, m);
end;

procedure L2Fill(c: Cpu; l: Line; g: Mesi);
var m: RdatMsg;
begin
  if l2[l].mem != V_CUR then error "L2 fills a stale value" end;
  m.line := l;
  m.v := l2[l].mem;
  m.g := g;
  PushRdat(c, m);
end;

procedure L2Rsp(c: Cpu; l: Line; k: RspKind);
var m: RspMsg;
begin
  m.kind := k;
  m.line := l;
  PushRsp(c, m);
end;

procedure L2Notice(c: Cpu; l: Line);
begin
  l2[l].dir[c] := DIR_I;
  L2Rsp(c, l, RS_NACK);
end;

startstate
begin
  for c: Cpu do
    undefine cpu[c];
    for l: Line do
      undefine cpu[c].line[l];
      cpu[c].line[l].st := MI;
      cpu[c].line[l].r := false;
      cpu[c].line[l].w := false;
      cpu[c].line[l].p := false;
      FreeMshr(c, l);
      undefine cpu[c].wb[l];
      cpu[c].wb[l].valid := false;
      cpu[c].nwait[l] := false;
      cpu[c].nsend[l] := false;
      undefine cpu[c].req[l];
      cpu[c].req[l].valid := false;
      cpu[c].sig[l] := false;
      cpu[c].rs[l] := false;
    end;
    cpu[c].snp.n := 0;
    cpu[c].rsp.n := 0;
    cpu[c].rdat.n := 0;
    cpu[c].srsp.n := 0;
    cpu[c].tx := false;
    cpu[c].susp := false;
    ClearLoad(c);
    ClearStore(c);
  end;
  for l: Line do
    undefine l2[l];
    for d: Cpu do l2[l].dir[d] := DIR_I; end;
    l2[l].mem := V_CUR;
    L2Idle(l);
  end;
end;

-- CORE OPERATIONS
ruleset c: Cpu; l: Line do

  rule "load"
    !cpu[c].susp & !cpu[c].ld.valid & !(cpu[c].sq.valid & cpu[c].sq.line = l)
  ==>
  begin
    if cpu[c].line[l].st != MI then
      cpu[c].line[l].p := false;
      if cpu[c].line[l].w then
        -- reads its own transactional write
      elsif cpu[c].tx then
        cpu[c].ld.valid := true;
        cpu[c].ld.line := l;
        cpu[c].ld.txn := true;
        cpu[c].ld.ph := LD_EXEC;
        cpu[c].ld.v := cpu[c].line[l].v;
      else
        if cpu[c].line[l].v != V_CUR then error "plain load hit returned a stale value" end;
      end;
    else
      cpu[c].ld.valid := true;
      cpu[c].ld.line := l;
      cpu[c].ld.txn := cpu[c].tx;
      cpu[c].ld.ph := LD_WAIT;
      if cpu[c].mshr[l].valid then
        if cpu[c].mshr[l].kind = MK_PF then cpu[c].mshr[l].kind := MK_RS; end;
      else
        AllocMshr(c, l, MK_RS);
      end;
    end;
  end;

  -- A suspended load runs as a plain load, but one that meets the
  -- transaction's data replays (next rule). Its value is checked where it
  -- returns and not kept, because no rule reads it later.
  rule "suspended load"
    cpu[c].susp & !cpu[c].ld.valid & !(cpu[c].sq.valid & cpu[c].sq.line = l)
    & !MeetsTxnData(c, l)
  ==>
  begin
    if cpu[c].line[l].st != MI then
      cpu[c].line[l].p := false;
      if cpu[c].line[l].v = V_SPEC then error "suspended load hit returned transactional data" end;
      if cpu[c].line[l].v != V_CUR then error "suspended load hit returned a stale value" end;
    else
      cpu[c].ld.valid := true;
      cpu[c].ld.line := l;
      cpu[c].ld.txn := false;
      cpu[c].ld.ph := LD_WAIT;
      if cpu[c].mshr[l].valid then
        if cpu[c].mshr[l].kind = MK_PF then cpu[c].mshr[l].kind := MK_RS; end;
      else
        AllocMshr(c, l, MK_RS);
      end;
    end;
  end;

  -- Issued without nonspec, such a load replays and nothing changes, so only
  -- the nonspec issue is a rule. It aborts, and the replay then finds the W
  -- line invalid and the transactional store dropped.
  rule "nonspec suspended load meets the transaction's data"
    cpu[c].susp & !cpu[c].ld.valid & MeetsTxnData(c, l)
  ==>
  begin
    Abort(c);
  end;

  rule "store"
    !cpu[c].susp
    & !cpu[c].sq.valid & !(cpu[c].ld.valid & cpu[c].ld.line = l)
  ==>
  begin
    IssueStore(c, l, cpu[c].tx);
  end;

  rule "suspended store"
    cpu[c].susp & !cpu[c].sq.valid & !(cpu[c].ld.valid & cpu[c].ld.line = l)
  ==>
  begin
    IssueStore(c, l, false);
  end;

  rule "prefetch"
    cpu[c].line[l].st = MI & !cpu[c].mshr[l].valid & !cpu[c].wb[l].valid
    & !cpu[c].nwait[l]
  ==>
  begin
    AllocMshr(c, l, MK_PF);
  end;

  rule "evict"
    CanEvict(c, l)
  ==>
  begin
    -- victim of a fill of a line outside the model, whose acknowledgement
    -- carries the notice once that fill's loads have replayed
    if Evict(c, l) then cpu[c].nsend[l] := true; end;
  end;

  rule "victim notice"
    cpu[c].nsend[l]
  ==>
  var m: SrspMsg;
  begin
    undefine m;
    m.kind := SR_NOTE;
    m.line := l;
    PushSrsp(c, m);
    cpu[c].nsend[l] := false;
  end;

  rule "miss request"
    cpu[c].mshr[l].valid & cpu[c].mshr[l].ph = MP_HOLD
    & !cpu[c].wb[l].valid & !cpu[c].nwait[l] & !cpu[c].req[l].valid
  ==>
  begin
    SendRequest(c, l);
  end;

  rule "fill acknowledgement"
    cpu[c].mshr[l].valid & cpu[c].mshr[l].ph = MP_ACK
  ==>
  begin
    SendFillAck(c, l);
  end;


end;

ruleset c: Cpu do

  rule "load miss allocate"
    cpu[c].ld.valid & cpu[c].ld.ph = LD_WAIT
    & cpu[c].line[cpu[c].ld.line].st = MI & !cpu[c].mshr[cpu[c].ld.line].valid
  ==>
  begin
    AllocMshr(c, cpu[c].ld.line, MK_RS);
  end;

  rule "load squash"
    cpu[c].ld.valid & cpu[c].ld.ph != LD_WAIT
  ==>
  begin
    ClearLoad(c);
  end;

  rule "load retire"
    cpu[c].ld.valid & cpu[c].ld.txn & cpu[c].ld.ph != LD_WAIT
  ==>
  begin
    if cpu[c].ld.ph = LD_NOTICED then
      Abort(c);
    else
      alias x: cpu[c].line[cpu[c].ld.line] do
        if x.st = MI then error "executed load on a lost line without notice" end;
        x.r := true;
        x.p := false;
      end;
      cpu[c].rs[cpu[c].ld.line] := true;
      if cpu[c].ld.v != V_CUR then error "transactional load retires a value that is not current" end;
    end;
    ClearLoad(c);
  end;

  rule "store ownership miss"
    cpu[c].sq.valid
    & (cpu[c].line[cpu[c].sq.line].st = MI | cpu[c].line[cpu[c].sq.line].st = MS)
    & !cpu[c].mshr[cpu[c].sq.line].valid
  ==>
  begin
    if cpu[c].line[cpu[c].sq.line].st = MS then
      AllocMshr(c, cpu[c].sq.line, MK_UPG);
    else
      AllocMshr(c, cpu[c].sq.line, MK_RU);
    end;
  end;

  rule "store drain"
    cpu[c].sq.valid
    & (cpu[c].line[cpu[c].sq.line].st = ME | cpu[c].line[cpu[c].sq.line].st = MM)
    & !(cpu[c].sq.txn & cpu[c].line[cpu[c].sq.line].st = MM & !cpu[c].line[cpu[c].sq.line].w
        & (cpu[c].wb[cpu[c].sq.line].valid | cpu[c].req[cpu[c].sq.line].valid))
  ==>
  var written: boolean;
  begin
    written := true;
    alias l: cpu[c].sq.line do
    alias x: cpu[c].line[l] do
      if cpu[c].sq.txn then
        if x.st = MM & !x.w then
          -- clean before the first speculative write
          SendWrite(c, l, RQ_WC, false, x.v);
          x.st := ME;
        end;
        x.v := V_SPEC;
        x.w := true;
        x.p := false;
      elsif x.w then
        -- A suspended store aborts before it writes, and then asks again for
        -- the line as it was before the transaction. Only a suspended store
        -- gets here: a plain store from before TBEGIN holds the only store
        -- slot until it is written, so no W line exists before it drains.
        Abort(c);
        written := false;
      else
        -- R stays on a suspended store to a read-set line
        Serialize(l, c);
        x.v := V_CUR;
        x.st := MM;
        x.p := false;
      end;
    end;
    end;
    if written then ClearStore(c); end;
  end;

  rule "tbegin"
    !cpu[c].tx
  ==>
  begin
    cpu[c].tx := true;
  end;

  -- TEND and TBEGIN while suspended abort like TABORT and are not separate rules
  rule "tend"
    cpu[c].tx & !cpu[c].susp
    & !(cpu[c].sq.valid & cpu[c].sq.txn) & !(cpu[c].ld.valid & cpu[c].ld.txn)
  ==>
  begin
    Commit(c);
  end;

  rule "tabort"
    cpu[c].tx
  ==>
  begin
    Abort(c);
  end;

  rule "tsuspend"
    cpu[c].tx & !cpu[c].susp
  ==>
  begin
    cpu[c].susp := true;
  end;

  rule "tresume"
    cpu[c].susp
  ==>
  begin
    cpu[c].susp := false;
  end;

  -- INCOMING CHANNELS
  rule "snoop"
    cpu[c].snp.n > 0
  ==>
  var m: SnpMsg;
  var r: SrspMsg;
  var l: Line;
  begin
    m := cpu[c].snp.m[0];
    PopSnp(c);
    l := m.line;
    if cpu[c].mshr[l].valid then
      if cpu[c].mshr[l].ph = MP_ACK then error "snoop between grant and fill acknowledgement" end;
    end;

    -- conflict check, abort before the response is formed
    if cpu[c].tx then
      if cpu[c].line[l].st != MI & cpu[c].line[l].w then
        Abort(c);
      elsif m.kind = SN_INV
            & ((cpu[c].line[l].st != MI & cpu[c].line[l].r) | cpu[c].sig[l]) then
        Abort(c);
      end;
    end;

    undefine r;
    r.kind := SR_SNP;
    r.line := l;
    r.hasdata := false;
    switch cpu[c].line[l].st
      case MM:
        if cpu[c].line[l].w then error "speculative line answers a snoop" end;
        r.hasdata := true;
        r.v := cpu[c].line[l].v;
        if m.kind = SN_SH then
          cpu[c].line[l].st := MS;
          r.shared := true;
        else
          Invalidate(c, l);
          r.shared := false;
        end;
      case ME, MS:
        if cpu[c].line[l].w then error "speculative line answers a snoop" end;
        if m.kind = SN_SH then
          cpu[c].line[l].st := MS;
          r.shared := true;
        else
          Invalidate(c, l);
          r.shared := false;
        end;
      case MI:
        if cpu[c].wb[l].valid then
          r.hasdata := true;
          r.v := cpu[c].wb[l].v;
        end;
        r.shared := m.kind = SN_SH & cpu[c].tx & cpu[c].sig[l];
    end;
    if r.hasdata then
      if r.v = V_SPEC then error "speculative data in a snoop response" end;
    end;
    PushSrsp(c, r);
  end;

  rule "response"
    cpu[c].rsp.n > 0
  ==>
  var m: RspMsg;
  begin
    m := cpu[c].rsp.m[0];
    PopRsp(c);
    alias l: m.line do
    switch m.kind
      case RS_WACK:
        if !cpu[c].wb[l].valid then error "write acknowledgement with no write" end;
        undefine cpu[c].wb[l];
        cpu[c].wb[l].valid := false;
      case RS_NACK:
        if !cpu[c].nwait[l] then error "notice acknowledgement with no notice" end;
        cpu[c].nwait[l] := false;
      case RS_UGRANT:
        if !cpu[c].mshr[l].valid then error "grant with no MSHR" end;
        if cpu[c].mshr[l].kind != MK_UPG | cpu[c].mshr[l].ph != MP_WAIT then
          error "grant for a request that is not an Upgrade in flight"
        end;
        cpu[c].mshr[l].ph := MP_ACK;
        cpu[c].mshr[l].hasvic := false;
        if cpu[c].line[l].st = MS then
          cpu[c].line[l].st := ME;
          cpu[c].line[l].p := false;
          cpu[c].mshr[l].installed := true;
          cpu[c].mshr[l].keep := false;
        elsif cpu[c].line[l].st = MI then
          cpu[c].mshr[l].kind := MK_RU;
          cpu[c].mshr[l].installed := false;
          cpu[c].mshr[l].keep := true;
        else
          error "Upgrade grant for a line held in E or M";
        end;
        SendFillAck(c, l);
    end;
    end;
  end;

  rule "fill"
    cpu[c].rdat.n > 0
  ==>
  var m: RdatMsg;
  begin
    m := cpu[c].rdat.m[0];
    if !cpu[c].mshr[m.line].valid then error "fill with no MSHR" end;
    if cpu[c].mshr[m.line].ph != MP_WAIT then error "fill for an MSHR not waiting" end;
    PopRdat(c);
    Install(c, m.line, m.v, m.g);
    SendFillAck(c, m.line);
  end;

  rule "prefetch fill declined"
    cpu[c].rdat.n > 0
    & cpu[c].mshr[cpu[c].rdat.m[0].line].valid
    & cpu[c].mshr[cpu[c].rdat.m[0].line].kind = MK_PF
    & cpu[c].mshr[cpu[c].rdat.m[0].line].ph = MP_WAIT
  ==>
  var l: Line;
  begin
    l := cpu[c].rdat.m[0].line;
    PopRdat(c);
    -- every way of the set is R or W
    cpu[c].mshr[l].ph := MP_ACK;
    cpu[c].mshr[l].installed := false;
    cpu[c].mshr[l].keep := cpu[c].tx & cpu[c].sig[l];
    cpu[c].mshr[l].hasvic := false;
    SendFillAck(c, l);
  end;

  ruleset o: Line do
    rule "fill with victim"
      cpu[c].rdat.n > 0
      & cpu[c].rdat.m[0].line != o
      & cpu[c].mshr[cpu[c].rdat.m[0].line].valid
      & cpu[c].mshr[cpu[c].rdat.m[0].line].ph = MP_WAIT
      & CanEvict(c, o)
    ==>
    var m: RdatMsg;
    var notice: boolean;
    begin
      m := cpu[c].rdat.m[0];
      PopRdat(c);
      notice := Evict(c, o);
      Install(c, m.line, m.v, m.g);
      -- the acknowledgement carrying a notice waits for the replays
      if notice then
        cpu[c].mshr[m.line].hasvic := true;
        cpu[c].mshr[m.line].vic := o;
      else
        SendFillAck(c, m.line);
      end;
    end;
  end;

end;

-- L2
ruleset c: Cpu; l: Line do

  rule "L2 request"
    cpu[c].req[l].valid & !l2[l].busy
    & (cpu[c].req[l].op = RQ_RS | cpu[c].req[l].op = RQ_RU | cpu[c].req[l].op = RQ_UPG)
  ==>
  begin
    l2[l].busy := true;
    l2[l].who := c;
    l2[l].ph := BP_SNOOP;
    switch cpu[c].req[l].op
      case RQ_RS: l2[l].op := BO_RS;
      case RQ_RU: l2[l].op := BO_RU;
      case RQ_UPG: l2[l].op := BO_UPG;
    end;
    for d: Cpu do
      if d != c then
        if l2[l].op = BO_RS then
          if l2[l].dir[d] = DIR_O then L2Snoop(l, d, SN_SH, false); end;
        else
          if l2[l].dir[d] != DIR_I then L2Snoop(l, d, SN_INV, false); end;
        end;
      end;
    end;
    undefine cpu[c].req[l];
    cpu[c].req[l].valid := false;
  end;

  rule "L2 write"
    cpu[c].req[l].valid & !l2[l].busy
    & (cpu[c].req[l].op = RQ_WB | cpu[c].req[l].op = RQ_WC)
  ==>
  begin
    -- taken only from the owner, otherwise dropped and still acknowledged
    if l2[l].dir[c] = DIR_O then
      l2[l].mem := cpu[c].req[l].v;
      if cpu[c].req[l].op = RQ_WB then
        if cpu[c].req[l].v != V_CUR then error "writeback carries a value that is not current" end;
        if cpu[c].req[l].keep then l2[l].dir[c] := DIR_S; else l2[l].dir[c] := DIR_I; end;
      end;
    end;
    undefine cpu[c].req[l];
    cpu[c].req[l].valid := false;
    L2Rsp(c, l, RS_WACK);
  end;

end;

ruleset l: Line do

  rule "L2 grant"
    l2[l].busy & l2[l].ph = BP_SNOOP & !(exists d: Cpu do l2[l].pend[d] end)
  ==>
  begin
    alias c: l2[l].who do
    switch l2[l].op
      case BO_EVICT:
        for d: Cpu do l2[l].dir[d] := DIR_I; end;
        L2Idle(l);
      case BO_RS:
        if exists d: Cpu do d != c & l2[l].dir[d] != DIR_I end then
          l2[l].dir[c] := DIR_S;
          L2Fill(c, l, MS);
        else
          l2[l].dir[c] := DIR_O;
          L2Fill(c, l, ME);
        end;
        l2[l].ph := BP_ACK;
      case BO_RU:
        l2[l].dir[c] := DIR_O;
        L2Fill(c, l, ME);
        l2[l].ph := BP_ACK;
      case BO_UPG:
        -- an Upgrade that lost its S copy to an earlier snoop gets data
        if l2[l].dir[c] = DIR_S then
          L2Rsp(c, l, RS_UGRANT);
        else
          L2Fill(c, l, ME);
        end;
        l2[l].dir[c] := DIR_O;
        l2[l].ph := BP_ACK;
    end;
    end;
  end;

  rule "L2 eviction"
    !l2[l].busy & (exists d: Cpu do l2[l].dir[d] != DIR_I end)
  ==>
  begin
    l2[l].busy := true;
    l2[l].op := BO_EVICT;
    l2[l].ph := BP_SNOOP;
    for d: Cpu do
      if l2[l].dir[d] != DIR_I then L2Snoop(l, d, SN_INV, true); end;
    end;
  end;

end;

ruleset c: Cpu do

  rule "L2 snoop response and acknowledgement"
    cpu[c].srsp.n > 0
  ==>
  var m: SrspMsg;
  begin
    m := cpu[c].srsp.m[0];
    PopSrsp(c);
    alias l: m.line do
    switch m.kind
      case SR_SNP:
        if !l2[l].busy then error "unsolicited snoop response" end;
        if l2[l].ph != BP_SNOOP | !l2[l].pend[c] then error "unsolicited snoop response" end;
        -- snoop data is taken only from the owner, as writes are
        if m.hasdata & l2[l].dir[c] = DIR_O then
          if m.v != V_CUR then error "snoop data is not the current value" end;
          l2[l].mem := m.v;
        end;
        l2[l].pend[c] := false;
        if m.shared then
          if l2[l].op != BO_RS then error "invalidating snoop answered shared" end;
          l2[l].dir[c] := DIR_S;
        else
          l2[l].dir[c] := DIR_I;
        end;
      case SR_FACK:
        if !l2[l].busy then error "fill acknowledgement with no grant" end;
        if l2[l].ph != BP_ACK | l2[l].who != c then error "fill acknowledgement with no grant" end;
        if !m.installed then
          if m.keep then l2[l].dir[c] := DIR_S; else l2[l].dir[c] := DIR_I; end;
        end;
        L2Idle(l);
        if m.hasvic then L2Notice(c, m.vic); end;
      case SR_NOTE:
        L2Notice(c, l);
    end;
    end;
  end;

end;

-- PROPERTIES
invariant "one writer among the L1s"
  forall l: Line do forall c: Cpu do forall d: Cpu do
    (c != d & (cpu[c].line[l].st = ME | cpu[c].line[l].st = MM)) -> cpu[d].line[l].st = MI
  end end end;

invariant "the L2 lists every holder and the owner"
  forall l: Line do forall c: Cpu do
    (cpu[c].line[l].st != MI -> l2[l].dir[c] != DIR_I)
    & ((cpu[c].line[l].st = ME | cpu[c].line[l].st = MM) -> l2[l].dir[c] = DIR_O)
  end end;

invariant "an L2 owner excludes every other listing"
  forall l: Line do forall c: Cpu do forall d: Cpu do
    (c != d & l2[l].dir[c] = DIR_O) -> l2[l].dir[d] = DIR_I
  end end end;

invariant "every non-speculative copy holds the latest value"
  forall l: Line do forall c: Cpu do
    (cpu[c].line[l].st != MI & !cpu[c].line[l].w) -> cpu[c].line[l].v = V_CUR
  end end;

invariant "the L2 copy is current when no L1 owns the line"
  forall l: Line do
    (forall c: Cpu do l2[l].dir[c] != DIR_O end) -> l2[l].mem = V_CUR
  end;

invariant "W lines are owned"
  forall l: Line do forall c: Cpu do
    cpu[c].line[l].w -> (cpu[c].line[l].st = ME | cpu[c].line[l].st = MM)
  end end;

invariant "prefetched lines stay outside the read set and the signature"
  forall l: Line do forall c: Cpu do
    cpu[c].line[l].p -> (!cpu[c].line[l].r & !cpu[c].line[l].w & !cpu[c].sig[l])
  end end;

invariant "a present line that hits the signature is in the read set"
  forall l: Line do forall c: Cpu do
    (cpu[c].line[l].st != MI & cpu[c].sig[l]) -> (cpu[c].line[l].r | cpu[c].line[l].w)
  end end;

invariant "no transactional state outside a transaction"
  forall c: Cpu do
    !cpu[c].tx -> forall l: Line do
      !cpu[c].line[l].r & !cpu[c].line[l].w & !cpu[c].sig[l]
    end
  end;

invariant "strong isolation: transactional data stays in its own W lines"
  forall l: Line do
    l2[l].mem != V_SPEC
    & forall c: Cpu do
      ((cpu[c].line[l].st != MI & cpu[c].line[l].v = V_SPEC) -> cpu[c].line[l].w)
      & (cpu[c].wb[l].valid -> cpu[c].wb[l].v != V_SPEC)
      & ((cpu[c].req[l].valid & (cpu[c].req[l].op = RQ_WB | cpu[c].req[l].op = RQ_WC))
         -> cpu[c].req[l].v != V_SPEC)
    end
  end
  & forall c: Cpu do
    ((cpu[c].ld.valid & cpu[c].ld.ph != LD_WAIT) -> cpu[c].ld.v != V_SPEC)
  end
  & forall c: Cpu do forall i: QIdx do
    (i < cpu[c].rdat.n -> cpu[c].rdat.m[i].v != V_SPEC)
    & ((i < cpu[c].srsp.n & cpu[c].srsp.m[i].kind = SR_SNP) ->
       (cpu[c].srsp.m[i].hasdata -> cpu[c].srsp.m[i].v != V_SPEC))
  end end;

invariant "a read-set line was read by a retired load or hits the signature"
  forall l: Line do forall c: Cpu do
    (cpu[c].line[l].st != MI & cpu[c].line[l].r) -> (cpu[c].rs[l] | cpu[c].sig[l])
  end end;

invariant "the suspended flag is set only in a transaction"
  forall c: Cpu do
    cpu[c].susp -> cpu[c].tx
  end;
