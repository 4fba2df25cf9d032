-- Message-level model of the L1 to L2 coherence protocol with transactions

const
  QDEPTH: 4;                            -- slots per in-order channel
  LINES: 2;
  THREADS: 2;                           -- threads of the SMT L1, the other runs one
  SUSP: true;                           -- TSUSPEND and TRESUME
  PREFETCH: true;
  L2EVICT: true;                        -- L2 evictions snoop the L1s
  SOLOTXN: true;                        -- transactions in the one-thread L1
  TXSTORE: true;                        -- transactional stores
  DECLINE: true;                        -- declined demand fills in the two-thread L1
  SMTPLAIN: true;                       -- loads outside a transaction in the two-thread L1
  SQUASH: true;                         -- wrong-path loads
  SOLOEVICT: true;                      -- evictions in the one-thread L1
  SMTSTORE: true;                       -- stores in the two-thread L1
  TXPAIR: true;                         -- transactions of both threads at once
  EXTFREE: true;                        -- CTRL.RS_EXT free at each TBEGIN, else always set
  RSEXT: false;                         -- read-set marks at the L2

type
  Cpu: scalarset(2);
  Thread: scalarset(THREADS);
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
  RspKind: enum { RS_UGRANT, RS_WACK, RS_NACK, RS_CLEAR_ACK };
  SrspKind: enum { SR_SNP, SR_FACK, SR_NOTE };
  LoadPhase: enum { LD_WAIT, LD_EXEC, LD_NOTICED };
  BusyOp: enum { BO_RS, BO_RU, BO_UPG, BO_EVICT };
  BusyPhase: enum { BP_SNOOP, BP_ACK };
  TrackState: enum { TK_IDLE, TK_TRACK, TK_CLEAR_WAIT, TK_CLEAR_SENT };
  Marks: array[Thread] of boolean;

  -- L1 STATE
  CacheLine: record
    st: Mesi;
    r: array[Thread] of boolean;
    w: boolean;
    own: Thread;                        -- W owner, undefined while W is clear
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
    track: Marks;                       -- threads in TRACK at allocation
  end;

  WbEntry: record
    valid: boolean;
    op: ReqOp;
    v: Val;
    mark: Marks;                        -- live, cleared by the thread's pulse
    owed: Marks;                        -- held for the clear until acknowledged
  end;

  ReqSlot: record
    valid: boolean;
    op: ReqOp;
    keep: boolean;
    v: Val;                             -- WDAT value of a write
    mark: Marks;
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
    mark: Marks;
  end;

  RspMsg: record
    kind: RspKind;
    line: Line;
  end;

  RdatMsg: record
    line: Line;
    v: Val;
    g: Mesi;
    mark: Marks;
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
    mark: Marks;                        -- of the victim notice
  end;

  SnpQueue: record n: QCnt; m: array[QIdx] of SnpMsg; end;
  RspQueue: record n: QCnt; m: array[QIdx] of RspMsg; end;
  RdatQueue: record n: QCnt; m: array[QIdx] of RdatMsg; end;
  SrspQueue: record n: QCnt; m: array[QIdx] of SrspMsg; end;

  ThreadState: record
    tx: boolean;                        -- transaction active and not aborting
    susp: boolean;                      -- suspended flag
    sig: array[Line] of boolean;        -- exact set at this size
    rs: array[Line] of boolean;         -- retired reads of the transaction, ghost
    wr: array[Line] of boolean;         -- lines the transaction wrote, ghost
    ld: LoadEntry;
    sq: StoreEntry;
    track: TrackState;
    ext: boolean;                       -- RS_EXT at TBEGIN, undefined outside a transaction
    marked: boolean;                    -- a marked entry was allocated in this transaction
  end;

  L1: record
    line: array[Line] of CacheLine;
    mshr: array[Line] of Mshr;
    wb: array[Line] of WbEntry;
    nwait: array[Line] of boolean;      -- victim notice not yet acknowledged
    nsend: array[Line] of boolean;      -- notice owed in an outside fill's acknowledgement
    nmark: array[Line] of Marks;        -- notice entry marks, live
    nowed: array[Line] of Marks;        -- notice entry marks, held for the clear
    rsclear: record valid: boolean; mark: Marks; end;   -- ReadSetClear in flight
    creq: boolean;                      -- ReadSetClear in the REQ channel
    req: array[Line] of ReqSlot;        -- REQ and WDAT, sunk per line by the L2
    snp: SnpQueue;
    rsp: RspQueue;
    rdat: RdatQueue;
    srsp: SrspQueue;
    th: array[Thread] of ThreadState;
    smt: boolean;                       -- both threads run
    solo: Thread;                       -- the one thread of the other L1
    older: Thread;                      -- older store slot while both are full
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
    mark: array[Cpu] of Marks;
    held: array[Cpu] of boolean;        -- marked notice waiting for a snoop response
    gone: boolean;                      -- evicted by the L2 and not requested since
    heldmark: array[Cpu] of Marks;
  end;

  L2Clear: record
    busy: boolean;
    wait: array[Line] of boolean;
  end;

var
  cpu: array[Cpu] of L1;
  l2: array[Line] of L2Line;
  l2clear: array[Cpu] of L2Clear;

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

procedure Serialize(l: Line; writer: Cpu; wt: Thread);
begin
  for c: Cpu do
    for t: Thread do
      if cpu[c].th[t].tx & !(c = writer & t = wt) then
        if (cpu[c].line[l].st != MI & cpu[c].line[l].r[t]) | cpu[c].th[t].sig[l]
           | cpu[c].th[t].rs[l] then
          error "write serialized while the line is in a live read set"
        end;
      end;
      if cpu[c].th[t].ld.valid then
        if cpu[c].th[t].ld.line = l & cpu[c].th[t].ld.ph != LD_WAIT then
          AgeValue(cpu[c].th[t].ld.v);
        end;
      end;
    end;
    if cpu[c].line[l].st != MI then AgeValue(cpu[c].line[l].v); end;
    if cpu[c].wb[l].valid then AgeValue(cpu[c].wb[l].v); end;
    if cpu[c].req[l].valid then AgeValue(cpu[c].req[l].v); end;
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
function Active(c: Cpu; t: Thread): boolean;
begin
  if cpu[c].smt then return true; end;
  return cpu[c].solo = t;
end;

function Owns(c: Cpu; t: Thread; l: Line): boolean;
begin
  if cpu[c].line[l].st = MI | !cpu[c].line[l].w then return false; end;
  return cpu[c].line[l].own = t;
end;

-- W line of the other thread
function OtherW(c: Cpu; t: Thread; l: Line): boolean;
begin
  if cpu[c].line[l].st = MI | !cpu[c].line[l].w then return false; end;
  return cpu[c].line[l].own != t;
end;

function AnyR(c: Cpu; l: Line): boolean;
begin
  return exists t: Thread do cpu[c].line[l].r[t] end;
end;

-- MARKS
function AnyMark(m: Marks): boolean;
begin
  return exists t: Thread do m[t] end;
end;

function Tracking(c: Cpu; t: Thread): boolean;
begin
  return cpu[c].th[t].track = TK_TRACK;
end;

function InClear(c: Cpu; t: Thread): boolean;
begin
  return cpu[c].th[t].track = TK_CLEAR_WAIT | cpu[c].th[t].track = TK_CLEAR_SENT;
end;

-- live mark of t in the line's notice or WriteBack entry
function EntryMark(c: Cpu; t: Thread; l: Line): boolean;
begin
  if cpu[c].nwait[l] then
    if cpu[c].nmark[l][t] then return true; end;
  end;
  if cpu[c].wb[l].valid then
    if cpu[c].wb[l].mark[t] then return true; end;
  end;
  return false;
end;

-- a notice or WriteBack carrying t's mark is not yet acknowledged
function Owed(c: Cpu; t: Thread): boolean;
begin
  for l: Line do
    if cpu[c].nwait[l] then
      if cpu[c].nowed[l][t] then return true; end;
    end;
    if cpu[c].wb[l].valid then
      if cpu[c].wb[l].owed[t] then return true; end;
    end;
  end;
  return false;
end;

-- Commit or abort pulse of t on the tracking state, the live marks and the
-- MSHR bits. The entries keep t in owed until their acknowledgement.
procedure Pulse(c: Cpu; t: Thread);
begin
  if Tracking(c, t) then
    if cpu[c].th[t].marked then
      cpu[c].th[t].track := TK_CLEAR_WAIT;
    else
      cpu[c].th[t].track := TK_IDLE;
    end;
  end;
  cpu[c].th[t].marked := false;
  undefine cpu[c].th[t].ext;
  for l: Line do
    if cpu[c].nwait[l] then cpu[c].nmark[l][t] := false; end;
    if cpu[c].wb[l].valid then cpu[c].wb[l].mark[t] := false; end;
    if cpu[c].mshr[l].valid then cpu[c].mshr[l].track[t] := false; end;
  end;
end;

procedure Notice(c: Cpu; t: Thread; l: Line);
begin
  if cpu[c].th[t].ld.valid & cpu[c].th[t].ld.ph = LD_EXEC then
    if cpu[c].th[t].ld.line = l then cpu[c].th[t].ld.ph := LD_NOTICED; end;
  end;
end;

procedure Invalidate(c: Cpu; l: Line);
begin
  cpu[c].line[l].st := MI;
  for t: Thread do cpu[c].line[l].r[t] := false; end;
  cpu[c].line[l].w := false;
  undefine cpu[c].line[l].own;
  cpu[c].line[l].p := false;
  undefine cpu[c].line[l].v;

  -- executed loads on a line that is lost get their notice
  for t: Thread do Notice(c, t, l); end;
end;

procedure ClearLoad(c: Cpu; t: Thread);
begin
  undefine cpu[c].th[t].ld;
  cpu[c].th[t].ld.valid := false;
end;

procedure ClearStore(c: Cpu; t: Thread);
begin
  undefine cpu[c].th[t].sq;
  cpu[c].th[t].sq.valid := false;
  undefine cpu[c].older;
end;

-- the other thread's store slot is older
function Behind(c: Cpu; t: Thread): boolean;
begin
  for u: Thread do
    if u != t & cpu[c].th[u].sq.valid then
      if cpu[c].older = u then return true; end;
    end;
  end;
  return false;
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
  if RSEXT then
    for t: Thread do cpu[c].mshr[l].track[t] := Tracking(c, t); end;
  end;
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
  if RSEXT then
    for t: Thread do
      cpu[c].wb[l].mark[t] := false;
      cpu[c].wb[l].owed[t] := false;
      cpu[c].req[l].mark[t] := false;
    end;
  end;
end;

procedure SendFillAck(c: Cpu; l: Line);
var m: SrspMsg;
var track: Marks;
begin
  undefine m;
  m.kind := SR_FACK;
  m.line := l;
  m.installed := cpu[c].mshr[l].installed;
  m.keep := cpu[c].mshr[l].keep;
  m.hasvic := cpu[c].mshr[l].hasvic;
  if m.hasvic then
    m.vic := cpu[c].mshr[l].vic;
    if RSEXT then m.mark := cpu[c].nowed[m.vic]; end;
  end;
  PushSrsp(c, m);

  -- An Upgrade grant that found no S copy is reissued as ReadUnique. The
  -- MSHR is the same, so it keeps the bits of its first allocation.
  if cpu[c].mshr[l].kind = MK_RU & !cpu[c].mshr[l].installed then
    if RSEXT then track := cpu[c].mshr[l].track; end;
    AllocMshr(c, l, MK_RU);
    if RSEXT then cpu[c].mshr[l].track := track; end;
  else
    FreeMshr(c, l);
  end;
end;

-- TRANSACTIONS
procedure Abort(c: Cpu; t: Thread);
begin
  for l: Line do
    if cpu[c].line[l].st != MI then
      if Owns(c, t, l) then
        Invalidate(c, l);
      else
        cpu[c].line[l].r[t] := false;
      end;
    end;
    cpu[c].th[t].sig[l] := false;
    cpu[c].th[t].rs[l] := false;
    cpu[c].th[t].wr[l] := false;
  end;
  cpu[c].th[t].tx := false;
  cpu[c].th[t].susp := false;
  if cpu[c].th[t].ld.valid then
    if cpu[c].th[t].ld.txn then ClearLoad(c, t); end;
  end;
  if cpu[c].th[t].sq.valid then
    if cpu[c].th[t].sq.txn then ClearStore(c, t); end;
  end;
  if RSEXT then Pulse(c, t); end;
end;

procedure Commit(c: Cpu; t: Thread);
begin
  for l: Line do
    if cpu[c].line[l].st != MI then
      if Owns(c, t, l) then
        Serialize(l, c, t);
        cpu[c].line[l].st := MM;
        cpu[c].line[l].v := V_CUR;
        cpu[c].line[l].w := false;
        undefine cpu[c].line[l].own;
      end;
      cpu[c].line[l].r[t] := false;
    end;
    cpu[c].th[t].sig[l] := false;
    cpu[c].th[t].rs[l] := false;
    cpu[c].th[t].wr[l] := false;
  end;
  cpu[c].th[t].tx := false;
  if RSEXT then Pulse(c, t); end;
end;

-- An R victim is marked only when every thread with R on it is in TRACK, and
-- a clean one only without an Upgrade in flight.
function MarkVictim(c: Cpu; l: Line): boolean;
begin
  if !RSEXT | cpu[c].mshr[l].valid then return false; end;
  return forall t: Thread do !cpu[c].line[l].r[t] | Tracking(c, t) end;
end;

-- Eviction of a present line. Returns true when a victim notice is owed.
function Evict(c: Cpu; l: Line): boolean;
var owner: Thread;
var mark: Marks;
begin
  if cpu[c].line[l].w then
    -- capacity abort of the owner first; the abort itself invalidates the line
    owner := cpu[c].line[l].own;
    Abort(c, owner);
    return false;
  end;
  if AnyR(c, l) & MarkVictim(c, l) then
    for t: Thread do
      mark[t] := cpu[c].line[l].r[t];
      if mark[t] then cpu[c].th[t].marked := true; end;
    end;
    if cpu[c].line[l].st = MM then
      SendWrite(c, l, RQ_WB, true, cpu[c].line[l].v);
      cpu[c].wb[l].mark := mark;
      cpu[c].wb[l].owed := mark;
      cpu[c].req[l].mark := mark;
      Invalidate(c, l);
      return false;
    end;
    cpu[c].nwait[l] := true;
    cpu[c].nmark[l] := mark;
    cpu[c].nowed[l] := mark;
    Invalidate(c, l);
    return true;
  end;
  if AnyR(c, l) then
    for t: Thread do
      if cpu[c].line[l].r[t] then cpu[c].th[t].sig[l] := true; end;
    end;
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
  if RSEXT then
    for t: Thread do
      cpu[c].nmark[l][t] := false;
      cpu[c].nowed[l][t] := false;
    end;
  end;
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

-- Install a fill and replay the loads waiting for it. A fresh fill has no W,
-- so no replay meets a transaction's data.
procedure Install(c: Cpu; l: Line; v: Val; g: Mesi; mark: Marks);
var applied: boolean;
begin
  applied := false;
  if cpu[c].line[l].st != MI then error "fill for a line already present" end;
  cpu[c].line[l].st := g;
  cpu[c].line[l].v := v;
  cpu[c].line[l].w := false;
  undefine cpu[c].line[l].own;
  for t: Thread do
    cpu[c].line[l].r[t] := cpu[c].th[t].tx & cpu[c].th[t].sig[l];
  end;
  if RSEXT then
    for t: Thread do
      if mark[t] & cpu[c].th[t].tx & cpu[c].mshr[l].track[t] then
        cpu[c].line[l].r[t] := true;
        applied := true;
      end;
    end;
  end;
  cover "an install sets R from a mark" !RSEXT | applied;
  cpu[c].line[l].p := cpu[c].mshr[l].kind = MK_PF & !AnyR(c, l);

  for t: Thread do
    if cpu[c].th[t].ld.valid then
      if cpu[c].th[t].ld.line = l & cpu[c].th[t].ld.ph = LD_WAIT then
        cpu[c].line[l].p := false;
        if cpu[c].th[t].ld.txn then
          cpu[c].th[t].ld.ph := LD_EXEC;
          cpu[c].th[t].ld.v := v;
        else
          if v = V_SPEC then error "plain or suspended load replay returned transactional data" end;
          if v != V_CUR then error "plain load replay returned a stale value" end;
          ClearLoad(c, t);
        end;
      end;
    end;
  end;

  cpu[c].mshr[l].ph := MP_ACK;
  cpu[c].mshr[l].installed := true;
  cpu[c].mshr[l].keep := false;
  cpu[c].mshr[l].hasvic := false;
end;

-- Marks on an answer. A mark of a thread in IDLE is bad input, and one that
-- the install does not apply is old and ignored.
procedure AnswerMarks(c: Cpu; l: Line; mark: Marks);
var old: boolean;
begin
  old := false;
  if RSEXT then
    for t: Thread do
      if mark[t] then
        if cpu[c].th[t].track = TK_IDLE then error "an answer carries a mark of a thread in IDLE" end;
        if !(cpu[c].th[t].tx & cpu[c].mshr[l].track[t]) then old := true; end;
      end;
    end;
  end;
  cover "an answer carries an old mark" !RSEXT | old;
end;

-- A suspended load meets its own transaction's data on a W line or on a
-- live transactional store to its line.
function MeetsTxnData(c: Cpu; t: Thread; l: Line): boolean;
begin
  if !cpu[c].th[t].tx then return false; end;
  if Owns(c, t, l) then return true; end;
  if cpu[c].th[t].sq.valid then
    if cpu[c].th[t].sq.txn & cpu[c].th[t].sq.line = l then return true; end;
  end;
  return false;
end;

-- The value a load hit returns. Only its own transaction's data may be
-- speculative, and that is never kept.
procedure CheckHit(c: Cpu; t: Thread; l: Line);
begin
  if cpu[c].line[l].v = V_SPEC & !Owns(c, t, l) then
    error "load returned another thread's transactional data"
  end;
end;

procedure IssueStore(c: Cpu; t: Thread; l: Line; txn: boolean);
begin
  cpu[c].th[t].sq.valid := true;
  cpu[c].th[t].sq.line := l;
  cpu[c].th[t].sq.txn := txn;
  for u: Thread do
    if u != t & cpu[c].th[u].sq.valid then cpu[c].older := u; end;
  end;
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
  if RSEXT then m.mark := l2[l].mark[d]; end;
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
  if RSEXT then m.mark := l2[l].mark[c]; end;
  PushRdat(c, m);
end;

procedure L2Rsp(c: Cpu; l: Line; k: RspKind);
var m: RspMsg;
begin
  m.kind := k;
  m.line := l;
  PushRsp(c, m);
end;

function Marked(l: Line; d: Cpu): boolean;
begin
  if !RSEXT then return false; end;
  return AnyMark(l2[l].mark[d]);
end;

-- marks keep an L1 listed
function Listed(l: Line; d: Cpu): boolean;
begin
  return l2[l].dir[d] != DIR_I | Marked(l, d);
end;

procedure L2Mark(c: Cpu; l: Line; mark: Marks);
begin
  for t: Thread do
    if mark[t] then l2[l].mark[c][t] := true; end;
  end;
end;

procedure L2ApplyNotice(c: Cpu; l: Line; mark: Marks);
begin
  l2[l].dir[c] := DIR_I;
  if RSEXT & !l2[l].gone then L2Mark(c, l, mark); end;
  L2Rsp(c, l, RS_NACK);
end;

-- A marked notice waits while a snoop of its line to this L1 is unanswered.
procedure L2Notice(c: Cpu; l: Line; mark: Marks);
var hold: boolean;
begin
  hold := false;
  if RSEXT then
    if AnyMark(mark) & l2[l].pend[c] then hold := true; end;
  end;
  cover "a marked notice waits for a snoop response" !RSEXT | hold;
  if hold then
    l2[l].held[c] := true;
    l2[l].heldmark[c] := mark;
  else
    L2ApplyNotice(c, l, mark);
  end;
end;

procedure L2ClearDone(c: Cpu);
var m: RspMsg;
begin
  if l2clear[c].busy & forall l: Line do !l2clear[c].wait[l] end then
    undefine l2clear[c];
    l2clear[c].busy := false;
    undefine m;
    m.kind := RS_CLEAR_ACK;
    PushRsp(c, m);
  end;
end;

ruleset s: Cpu; t0: Thread do
  startstate "one two-thread L1"
  begin
    for c: Cpu do
      undefine cpu[c];
      for l: Line do
        undefine cpu[c].line[l];
        cpu[c].line[l].st := MI;
        for t: Thread do cpu[c].line[l].r[t] := false; end;
        cpu[c].line[l].w := false;
        cpu[c].line[l].p := false;
        FreeMshr(c, l);
        undefine cpu[c].wb[l];
        cpu[c].wb[l].valid := false;
        cpu[c].nwait[l] := false;
        cpu[c].nsend[l] := false;
        undefine cpu[c].req[l];
        cpu[c].req[l].valid := false;
      end;
      cpu[c].snp.n := 0;
      cpu[c].rsp.n := 0;
      cpu[c].rdat.n := 0;
      cpu[c].srsp.n := 0;
      for t: Thread do
        for l: Line do
          cpu[c].th[t].sig[l] := false;
          cpu[c].th[t].rs[l] := false;
          cpu[c].th[t].wr[l] := false;
        end;
        cpu[c].th[t].tx := false;
        cpu[c].th[t].susp := false;
        ClearLoad(c, t);
        ClearStore(c, t);
        if RSEXT then
          cpu[c].th[t].track := TK_IDLE;
          cpu[c].th[t].marked := false;
        end;
      end;
      if RSEXT then
        cpu[c].rsclear.valid := false;
        cpu[c].creq := false;
      end;
      cpu[c].smt := THREADS > 1 & c = s;
      if !cpu[c].smt then cpu[c].solo := t0; end;
    end;
    for l: Line do
      undefine l2[l];
      for d: Cpu do l2[l].dir[d] := DIR_I; end;
      l2[l].mem := V_CUR;
      L2Idle(l);
      if RSEXT then
        for d: Cpu do
          for t: Thread do l2[l].mark[d][t] := false; end;
          l2[l].held[d] := false;
        end;
        l2[l].gone := false;
      end;
    end;
    undefine l2clear;
    if RSEXT then
      for d: Cpu do l2clear[d].busy := false; end;
    end;
  end;
end;

-- CORE OPERATIONS
ruleset c: Cpu; t: Thread; l: Line do

  -- A load of the other thread's W line replays without nonspec, and nothing
  -- changes, so only the nonspec issue is a rule.
  rule "load"
    Active(c, t) & !cpu[c].th[t].susp & !cpu[c].th[t].ld.valid
    & (SMTPLAIN | cpu[c].th[t].tx | !cpu[c].smt)
    & !(cpu[c].th[t].sq.valid & cpu[c].th[t].sq.line = l) & !OtherW(c, t, l)
  ==>
  begin
    alias h: cpu[c].th[t] do
    if cpu[c].line[l].st != MI then
      cpu[c].line[l].p := false;
      CheckHit(c, t, l);
      if Owns(c, t, l) then
        -- reads its own transactional write
      elsif h.tx then
        h.ld.valid := true;
        h.ld.line := l;
        h.ld.txn := true;
        h.ld.ph := LD_EXEC;
        h.ld.v := cpu[c].line[l].v;
      else
        if cpu[c].line[l].v != V_CUR then error "plain load hit returned a stale value" end;
      end;
    else
      h.ld.valid := true;
      h.ld.line := l;
      h.ld.txn := h.tx;
      h.ld.ph := LD_WAIT;
      if cpu[c].mshr[l].valid then
        if cpu[c].mshr[l].kind = MK_PF then cpu[c].mshr[l].kind := MK_RS; end;
      else
        AllocMshr(c, l, MK_RS);
      end;
    end;
    end;
  end;

  -- A suspended load runs as a plain load, but one that meets the
  -- transaction's data replays (next rule). Its value is checked where it
  -- returns and not kept, because no rule reads it later.
  rule "suspended load"
    Active(c, t) & cpu[c].th[t].susp & !cpu[c].th[t].ld.valid
    & !(cpu[c].th[t].sq.valid & cpu[c].th[t].sq.line = l)
    & !MeetsTxnData(c, t, l) & !OtherW(c, t, l)
  ==>
  begin
    alias h: cpu[c].th[t] do
    if cpu[c].line[l].st != MI then
      cpu[c].line[l].p := false;
      CheckHit(c, t, l);
      if cpu[c].line[l].v = V_SPEC then error "suspended load hit returned transactional data" end;
      if cpu[c].line[l].v != V_CUR then error "suspended load hit returned a stale value" end;
    else
      h.ld.valid := true;
      h.ld.line := l;
      h.ld.txn := false;
      h.ld.ph := LD_WAIT;
      if cpu[c].mshr[l].valid then
        if cpu[c].mshr[l].kind = MK_PF then cpu[c].mshr[l].kind := MK_RS; end;
      else
        AllocMshr(c, l, MK_RS);
      end;
    end;
    end;
  end;

  -- Issued without nonspec, a suspended load on its transaction's data, or any
  -- load on the other thread's W line, replays and nothing changes, so only the
  -- nonspec issue is a rule. It aborts the owner, and the load issued again
  -- finds the W line invalid and the transactional store dropped.
  rule "nonspec load meets transactional data"
    Active(c, t) & !cpu[c].th[t].ld.valid
    & ((cpu[c].th[t].susp & MeetsTxnData(c, t, l))
       | (OtherW(c, t, l) & !(cpu[c].th[t].sq.valid & cpu[c].th[t].sq.line = l)))
  ==>
  var owner: Thread;
  begin
    if OtherW(c, t, l) then
      owner := cpu[c].line[l].own;
      Abort(c, owner);
    else
      Abort(c, t);
    end;
    cover "a nonspec load aborts the other thread" THREADS < 2 | !TXSTORE | !isundefined(owner);
  end;

  rule "store"
    Active(c, t) & !cpu[c].th[t].susp & !cpu[c].th[t].sq.valid & (TXSTORE | !cpu[c].th[t].tx)
    & (SMTSTORE | !cpu[c].smt)
    & !(cpu[c].th[t].ld.valid & cpu[c].th[t].ld.line = l)
  ==>
  begin
    IssueStore(c, t, l, cpu[c].th[t].tx);
  end;

  rule "suspended store"
    Active(c, t) & cpu[c].th[t].susp & !cpu[c].th[t].sq.valid
    & !(cpu[c].th[t].ld.valid & cpu[c].th[t].ld.line = l)
  ==>
  begin
    IssueStore(c, t, l, false);
  end;

end;

ruleset c: Cpu; l: Line do

  rule "prefetch"
    PREFETCH & cpu[c].line[l].st = MI & !cpu[c].mshr[l].valid & !cpu[c].wb[l].valid
    & !cpu[c].nwait[l]
  ==>
  begin
    AllocMshr(c, l, MK_PF);
  end;

  rule "evict"
    CanEvict(c, l) & (SOLOEVICT | cpu[c].smt)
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
    if RSEXT then m.mark := cpu[c].nowed[l]; end;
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

ruleset c: Cpu; t: Thread do

  rule "load miss allocate"
    cpu[c].th[t].ld.valid & cpu[c].th[t].ld.ph = LD_WAIT
    & cpu[c].line[cpu[c].th[t].ld.line].st = MI & !cpu[c].mshr[cpu[c].th[t].ld.line].valid
  ==>
  begin
    AllocMshr(c, cpu[c].th[t].ld.line, MK_RS);
  end;

  rule "load squash"
    SQUASH & cpu[c].th[t].ld.valid & cpu[c].th[t].ld.ph != LD_WAIT
  ==>
  begin
    ClearLoad(c, t);
  end;

  rule "load retire"
    cpu[c].th[t].ld.valid & cpu[c].th[t].ld.txn & cpu[c].th[t].ld.ph != LD_WAIT
  ==>
  begin
    alias h: cpu[c].th[t] do
    if h.ld.ph = LD_NOTICED then
      Abort(c, t);
    else
      alias x: cpu[c].line[h.ld.line] do
        if x.st = MI then error "executed load on a lost line without notice" end;
        if OtherW(c, t, h.ld.line) then error "retire sets R on the other thread's W line" end;
        x.r[t] := true;
        x.p := false;
      end;
      h.rs[h.ld.line] := true;
      if h.ld.v != V_CUR then error "transactional load retires a value that is not current" end;
    end;
    ClearLoad(c, t);
    end;
  end;

  rule "store ownership miss"
    cpu[c].th[t].sq.valid
    & (cpu[c].line[cpu[c].th[t].sq.line].st = MI | cpu[c].line[cpu[c].th[t].sq.line].st = MS)
    & !cpu[c].mshr[cpu[c].th[t].sq.line].valid
  ==>
  begin
    if cpu[c].line[cpu[c].th[t].sq.line].st = MS then
      AllocMshr(c, cpu[c].th[t].sq.line, MK_UPG);
    else
      AllocMshr(c, cpu[c].th[t].sq.line, MK_RU);
    end;
  end;

  -- The two store slots drain in age order. A drain is the other thread's
  -- invalidating snoop: it aborts that thread on its W line (and answers
  -- RETRY) or its R line (and writes), and its executed loads get notices.
  rule "store drain"
    cpu[c].th[t].sq.valid & !Behind(c, t)
    & (cpu[c].line[cpu[c].th[t].sq.line].st = ME | cpu[c].line[cpu[c].th[t].sq.line].st = MM)
    & !(cpu[c].th[t].sq.txn & cpu[c].line[cpu[c].th[t].sq.line].st = MM
        & !cpu[c].line[cpu[c].th[t].sq.line].w
        & (cpu[c].wb[cpu[c].th[t].sq.line].valid | cpu[c].req[cpu[c].th[t].sq.line].valid))
  ==>
  var written: boolean;
  var owner: Thread;
  var metr: boolean;
  var noticed: boolean;
  begin
    written := true;
    metr := false;
    noticed := false;
    alias h: cpu[c].th[t] do
    alias l: h.sq.line do
    alias x: cpu[c].line[l] do
      if OtherW(c, t, l) then
        -- sent again, it finds the line invalid and asks for ownership
        owner := x.own;
        Abort(c, owner);
        written := false;
      elsif x.w & !h.sq.txn then
        -- A suspended store aborts before it writes, and then asks again for
        -- the line as it was before the transaction. Only a suspended store
        -- gets here: a plain store from before TBEGIN holds its thread's only
        -- store slot until it is written, so no W line of its own exists
        -- before it drains.
        Abort(c, t);
        written := false;
      else
        for u: Thread do
          if u != t then
            if cpu[c].th[u].ld.valid then
              if cpu[c].th[u].ld.line = l & cpu[c].th[u].ld.ph = LD_EXEC then noticed := true; end;
            end;
            Notice(c, u, l);
            if x.r[u] then
              metr := true;
              Abort(c, u);
            end;
          end;
        end;
        if h.sq.txn then
          if x.st = MM & !x.w then
            -- clean before the first speculative write
            SendWrite(c, l, RQ_WC, false, x.v);
            x.st := ME;
          end;
          x.v := V_SPEC;
          x.w := true;
          x.own := t;
          x.p := false;
          h.wr[l] := true;
        else
          -- R stays on a suspended store to a read-set line
          Serialize(l, c, t);
          x.v := V_CUR;
          x.st := MM;
          x.p := false;
        end;
      end;
    end;
    end;
    if written then ClearStore(c, t); end;
    end;
    cover "a drain meets the other thread's W line" THREADS < 2 | !TXSTORE | !isundefined(owner);
    cover "a drain aborts the other thread on its read set" THREADS < 2 | !SMTSTORE | metr;
    cover "a drain notices the other thread's executed load" THREADS < 2 | !SMTSTORE | noticed;
  end;

  -- CTRL.RS_EXT is a free choice at each TBEGIN. A thread in CLEAR starts
  -- tracking at the clear's acknowledgement.
  ruleset ext: boolean do
    rule "tbegin"
      Active(c, t) & !cpu[c].th[t].tx & (SOLOTXN | cpu[c].smt)
      & (TXPAIR | !exists u: Thread do cpu[c].th[u].tx end)
      & ((RSEXT & (EXTFREE | ext)) | (!RSEXT & !ext))
    ==>
    begin
      cpu[c].th[t].tx := true;
      if RSEXT then
        cpu[c].th[t].ext := ext;
        if ext & cpu[c].th[t].track = TK_IDLE then cpu[c].th[t].track := TK_TRACK; end;
      end;
    end;
  end;

  -- TEND and TBEGIN while suspended abort like TABORT and are not separate rules
  rule "tend"
    cpu[c].th[t].tx & !cpu[c].th[t].susp
    & !(cpu[c].th[t].sq.valid & cpu[c].th[t].sq.txn)
    & !(cpu[c].th[t].ld.valid & cpu[c].th[t].ld.txn)
  ==>
  begin
    Commit(c, t);
  end;

  rule "tabort"
    cpu[c].th[t].tx
  ==>
  begin
    Abort(c, t);
  end;

  rule "tsuspend"
    SUSP & cpu[c].th[t].tx & !cpu[c].th[t].susp
  ==>
  begin
    cpu[c].th[t].susp := true;
  end;

  rule "tresume"
    cpu[c].th[t].susp
  ==>
  begin
    cpu[c].th[t].susp := false;
  end;

end;

ruleset c: Cpu do

  -- One clear in flight, carrying every thread in CLEAR_WAIT whose marked
  -- notices and WriteBacks are all acknowledged.
  rule "read-set clear"
    RSEXT & !cpu[c].rsclear.valid
    & exists t: Thread do cpu[c].th[t].track = TK_CLEAR_WAIT & !Owed(c, t) end
  ==>
  begin
    cpu[c].rsclear.valid := true;
    for t: Thread do
      cpu[c].rsclear.mark[t] := cpu[c].th[t].track = TK_CLEAR_WAIT & !Owed(c, t);
      if cpu[c].rsclear.mark[t] then cpu[c].th[t].track := TK_CLEAR_SENT; end;
    end;
    cpu[c].creq := true;
  end;

end;

ruleset c: Cpu do

  -- INCOMING CHANNELS
  rule "snoop"
    cpu[c].snp.n > 0
  ==>
  var m: SnpMsg;
  var r: SrspMsg;
  var l: Line;
  var hit: array[Thread] of boolean;
  var markhit: array[Thread] of boolean;
  var old: boolean;
  begin
    m := cpu[c].snp.m[0];
    PopSnp(c);
    l := m.line;
    if cpu[c].mshr[l].valid then
      if cpu[c].mshr[l].ph = MP_ACK then error "snoop between grant and fill acknowledgement" end;
    end;

    -- marks of the snoop and of the line's live entries
    old := false;
    for t: Thread do
      markhit[t] := false;
      if RSEXT then
        if m.mark[t] & cpu[c].th[t].track = TK_IDLE then error "a snoop carries a mark of a thread in IDLE" end;
        if m.mark[t] & InClear(c, t) then old := true; end;
        markhit[t] := cpu[c].th[t].tx & Tracking(c, t) & (m.mark[t] | EntryMark(c, t, l));
        if markhit[t] & m.kind = SN_INV & !cpu[c].th[t].rs[l] then
          error "a mark aborts a transaction that did not read the line"
        end;
      end;
    end;
    cover "a snoop carries an old mark" !RSEXT | old;

    -- conflict check of both threads, aborts before the response is formed
    for t: Thread do
      hit[t] := cpu[c].th[t].tx
                & (Owns(c, t, l)
                   | (m.kind = SN_INV
                      & ((cpu[c].line[l].st != MI & cpu[c].line[l].r[t]) | cpu[c].th[t].sig[l]
                         | markhit[t])));
    end;
    cover "a SnpInvalid aborts through a mark of an absent line"
      !RSEXT | (m.kind = SN_INV & cpu[c].line[l].st = MI & exists t: Thread do markhit[t] end);
    cover "a SnpInvalid aborts through a live entry"
      !RSEXT | (m.kind = SN_INV & exists t: Thread do markhit[t] & !m.mark[t] end);
    for t: Thread do
      if hit[t] then Abort(c, t); end;
    end;
    cover "a snoop aborts both threads" THREADS < 2 | !TXPAIR | forall t: Thread do hit[t] end;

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
        r.shared := m.kind = SN_SH
                    & exists t: Thread do cpu[c].th[t].tx & cpu[c].th[t].sig[l] end;
        -- a live mark keeps the peer at S
        if m.kind = SN_SH & exists t: Thread do markhit[t] end then r.shared := true; end;
        cover "a SnpShared is answered shared through a mark"
          !RSEXT | (m.kind = SN_SH & exists t: Thread do markhit[t] end);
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
    cover "a clear acknowledgement moves both threads"
      !RSEXT | (m.kind = RS_CLEAR_ACK & forall t: Thread do cpu[c].rsclear.mark[t] end);
    alias l: m.line do
    switch m.kind
      case RS_WACK:
        if !cpu[c].wb[l].valid then error "write acknowledgement with no write" end;
        undefine cpu[c].wb[l];
        cpu[c].wb[l].valid := false;
      case RS_NACK:
        if !cpu[c].nwait[l] then error "notice acknowledgement with no notice" end;
        cpu[c].nwait[l] := false;
        undefine cpu[c].nmark[l];
        undefine cpu[c].nowed[l];
      case RS_CLEAR_ACK:
        if !cpu[c].rsclear.valid then error "clear acknowledgement with no clear in flight" end;
        for t: Thread do
          if cpu[c].rsclear.mark[t] then
            if cpu[c].th[t].tx & cpu[c].th[t].ext then
              cpu[c].th[t].track := TK_TRACK;
            else
              cpu[c].th[t].track := TK_IDLE;
            end;
          end;
        end;
        undefine cpu[c].rsclear;
        cpu[c].rsclear.valid := false;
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
    AnswerMarks(c, m.line, m.mark);
    Install(c, m.line, m.v, m.g, m.mark);
    SendFillAck(c, m.line);
  end;

  -- A prefetch fill is declined when every way of the set is R or W. In the
  -- two-thread L1, a demand read fill whose only victims are W ways of a
  -- thread that none of its loads may abort is declined too, and its waiting
  -- loads replay. The ways are outside the model, so any such fill may be
  -- declined while a transaction runs.
  rule "fill declined"
    cpu[c].rdat.n > 0
    & cpu[c].mshr[cpu[c].rdat.m[0].line].valid
    & cpu[c].mshr[cpu[c].rdat.m[0].line].ph = MP_WAIT
    & (cpu[c].mshr[cpu[c].rdat.m[0].line].kind = MK_PF
       | (DECLINE & cpu[c].smt & cpu[c].mshr[cpu[c].rdat.m[0].line].kind = MK_RS
          & exists t: Thread do cpu[c].th[t].tx end))
  ==>
  var l: Line;
  begin
    l := cpu[c].rdat.m[0].line;
    cover "a demand fill is declined" THREADS < 2 | cpu[c].mshr[l].kind = MK_RS;
    AnswerMarks(c, l, cpu[c].rdat.m[0].mark);
    PopRdat(c);
    for t: Thread do
      if cpu[c].th[t].ld.valid then
        if cpu[c].th[t].ld.line = l & cpu[c].th[t].ld.ph = LD_WAIT then ClearLoad(c, t); end;
      end;
    end;
    cpu[c].mshr[l].ph := MP_ACK;
    cpu[c].mshr[l].installed := false;
    cpu[c].mshr[l].keep := exists t: Thread do cpu[c].th[t].tx & cpu[c].th[t].sig[l] end;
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
      AnswerMarks(c, m.line, m.mark);
      Install(c, m.line, m.v, m.g, m.mark);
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
    if RSEXT then l2[l].gone := false; end;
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
          if Listed(l, d) then L2Snoop(l, d, SN_INV, false); end;
        end;
      end;
    end;
    undefine cpu[c].req[l];
    cpu[c].req[l].valid := false;
  end;

  -- A write waits for an idle line, so a marked WriteBack is applied only after
  -- every snoop of the line to this L1 has been answered.
  rule "L2 write"
    cpu[c].req[l].valid & (cpu[c].req[l].op = RQ_WB | cpu[c].req[l].op = RQ_WC)
    & !l2[l].busy
  ==>
  var taken: boolean;
  begin
    -- taken only from the owner, otherwise dropped and still acknowledged
    taken := l2[l].dir[c] = DIR_O;
    cover "a dropped WriteBack sets its marks"
      !RSEXT | !SMTSTORE | (!taken & cpu[c].req[l].op = RQ_WB & AnyMark(cpu[c].req[l].mark));
    if RSEXT & !l2[l].gone then L2Mark(c, l, cpu[c].req[l].mark); end;
    if taken then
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
        for d: Cpu do
          l2[l].dir[d] := DIR_I;
          if RSEXT then
            for t: Thread do l2[l].mark[d][t] := false; end;
          end;
        end;
        if RSEXT then l2[l].gone := true; end;
        L2Idle(l);
      case BO_RS:
        -- a marked line is granted to a peer only in S
        if exists d: Cpu do d != c & (l2[l].dir[d] != DIR_I | Marked(l, d)) end then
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
    L2EVICT & !l2[l].busy & (exists d: Cpu do Listed(l, d) end)
  ==>
  begin
    l2[l].busy := true;
    l2[l].op := BO_EVICT;
    l2[l].ph := BP_SNOOP;
    for d: Cpu do
      if Listed(l, d) then L2Snoop(l, d, SN_INV, true); end;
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
        if RSEXT then
          if l2clear[c].busy then l2clear[c].wait[l] := false; end;
        end;
      case SR_FACK:
        if !l2[l].busy then error "fill acknowledgement with no grant" end;
        if l2[l].ph != BP_ACK | l2[l].who != c then error "fill acknowledgement with no grant" end;
        if !m.installed then
          if m.keep then l2[l].dir[c] := DIR_S; else l2[l].dir[c] := DIR_I; end;
        end;
        L2Idle(l);
        if RSEXT then
          if l2clear[c].busy then l2clear[c].wait[l] := false; end;
        end;
        if m.hasvic then L2Notice(c, m.vic, m.mark); end;
      case SR_NOTE:
        L2Notice(c, l, m.mark);
    end;
    end;
    cover "a clear acknowledgement waits for a snoop or a fill acknowledgement"
      !RSEXT | (l2clear[c].busy & (exists l: Line do l2clear[c].wait[l] end));
    if RSEXT then L2ClearDone(c); end;
  end;

  -- A clear removes the marks of its threads at once, but is acknowledged
  -- only when no snoop to this L1 and no answer to one of its requests that
  -- was sent before the clear is outstanding.
  rule "L2 read-set clear"
    RSEXT & cpu[c].creq
  ==>
  begin
    if l2clear[c].busy then error "second clear in flight" end;
    cpu[c].creq := false;
    l2clear[c].busy := true;
    for l: Line do
      for t: Thread do
        if cpu[c].rsclear.mark[t] then l2[l].mark[c][t] := false; end;
      end;
      l2clear[c].wait[l] := l2[l].pend[c];
      if l2[l].busy & l2[l].ph = BP_ACK then
        if l2[l].who = c then l2clear[c].wait[l] := true; end;
      end;
    end;
    L2ClearDone(c);
  end;

end;

ruleset c: Cpu; l: Line do

  rule "L2 held notice"
    RSEXT & l2[l].held[c] & !l2[l].pend[c]
  ==>
  var mark: Marks;
  begin
    mark := l2[l].heldmark[c];
    l2[l].held[c] := false;
    undefine l2[l].heldmark[c];
    L2ApplyNotice(c, l, mark);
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

invariant "prefetched lines stay outside the read sets and the signatures"
  forall l: Line do forall c: Cpu do
    cpu[c].line[l].p -> (!cpu[c].line[l].w
                         & forall t: Thread do !cpu[c].line[l].r[t] & !cpu[c].th[t].sig[l] end)
  end end;

invariant "a present line that hits a signature is in that thread's read or write set"
  forall l: Line do forall c: Cpu do forall t: Thread do
    (cpu[c].line[l].st != MI & cpu[c].th[t].sig[l]) -> (cpu[c].line[l].r[t] | Owns(c, t, l))
  end end end;

invariant "no transactional state outside a transaction"
  forall c: Cpu do forall t: Thread do
    !cpu[c].th[t].tx -> forall l: Line do
      !cpu[c].line[l].r[t] & !Owns(c, t, l) & !cpu[c].th[t].sig[l]
    end
  end end;

invariant "a thread that does not run stays idle"
  forall c: Cpu do forall t: Thread do
    !Active(c, t) -> (!cpu[c].th[t].tx & !cpu[c].th[t].ld.valid & !cpu[c].th[t].sq.valid)
  end end;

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
  & forall c: Cpu do forall t: Thread do
    ((cpu[c].th[t].ld.valid & cpu[c].th[t].ld.ph != LD_WAIT) -> cpu[c].th[t].ld.v != V_SPEC)
  end end
  & forall c: Cpu do forall i: QIdx do
    (i < cpu[c].rdat.n -> cpu[c].rdat.m[i].v != V_SPEC)
    & ((i < cpu[c].srsp.n & cpu[c].srsp.m[i].kind = SR_SNP) ->
       (cpu[c].srsp.m[i].hasdata -> cpu[c].srsp.m[i].v != V_SPEC))
  end end;

-- One W owner per line is given by the state, so only the read side is checked
invariant "a line in one thread's write set is in no other thread's read set"
  forall l: Line do forall c: Cpu do forall t: Thread do forall u: Thread do
    (u != t & Owns(c, t, l))
    -> (!cpu[c].line[l].r[u] & !cpu[c].th[u].sig[l] & !cpu[c].th[u].rs[l])
  end end end end;

invariant "a transaction's writes stay in its own W lines"
  forall l: Line do forall c: Cpu do forall t: Thread do
    cpu[c].th[t].wr[l] -> Owns(c, t, l)
  end end end;

invariant "a read-set line was read by a retired load or hits the signature"
  forall l: Line do forall c: Cpu do forall t: Thread do
    (cpu[c].line[l].st != MI & cpu[c].line[l].r[t]) -> (cpu[c].th[t].rs[l] | cpu[c].th[t].sig[l])
  end end end;

invariant "the suspended flag is set only in a transaction"
  forall c: Cpu do forall t: Thread do
    cpu[c].th[t].susp -> cpu[c].th[t].tx
  end end;

-- The tracking table holds: IDLE leaves no mark anywhere, TRACK runs a
-- transaction, and CLEAR_SENT names the threads of the clear in flight.
invariant "a thread in IDLE has no mark at the L2 or in an entry"
  RSEXT -> forall c: Cpu do forall t: Thread do
    cpu[c].th[t].track = TK_IDLE -> forall l: Line do
      !l2[l].mark[c][t]
      & !(l2[l].held[c] & l2[l].heldmark[c][t])
      & !(cpu[c].nwait[l] & cpu[c].nowed[l][t])
      & !(cpu[c].wb[l].valid & cpu[c].wb[l].owed[t])
    end
  end end;

invariant "a thread in TRACK has an active transaction"
  RSEXT -> forall c: Cpu do forall t: Thread do
    Tracking(c, t) -> cpu[c].th[t].tx
  end end;

invariant "CLEAR_SENT names the threads of the clear in flight"
  RSEXT -> forall c: Cpu do forall t: Thread do
    (cpu[c].th[t].track = TK_CLEAR_SENT) = (cpu[c].rsclear.valid & cpu[c].rsclear.mark[t])
  end end;

invariant "a mark of a thread in TRACK names a line that its transaction read"
  RSEXT -> forall c: Cpu do forall t: Thread do forall l: Line do
    (Tracking(c, t)
     & (l2[l].mark[c][t] | (l2[l].held[c] & l2[l].heldmark[c][t]) | EntryMark(c, t, l)))
    -> cpu[c].th[t].rs[l]
  end end end;

-- Rumur's stuttering check cannot see a wait while the core can still act,
-- so from every state a path must lead to a state with nothing outstanding.
liveness "every access can complete and the fabric can drain"
  (forall l: Line do !l2[l].busy end)
  & forall c: Cpu do
    cpu[c].snp.n = 0 & cpu[c].rsp.n = 0 & cpu[c].rdat.n = 0 & cpu[c].srsp.n = 0
    & (forall t: Thread do !cpu[c].th[t].ld.valid & !cpu[c].th[t].sq.valid end)
    & (forall l: Line do
         !cpu[c].mshr[l].valid & !cpu[c].wb[l].valid & !cpu[c].req[l].valid
         & !cpu[c].nwait[l] & !cpu[c].nsend[l]
       end)
    & (!RSEXT
       | (!cpu[c].rsclear.valid & !cpu[c].creq & !l2clear[c].busy
          & (forall t: Thread do !InClear(c, t) end)
          & (forall l: Line do !l2[l].held[c] end)))
  end;
