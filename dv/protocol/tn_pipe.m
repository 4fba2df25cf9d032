-- Cycle model of one set: S and M pipes, a load pipe, store drains, commit and abort

const
  LINES: 2;                             -- lines of the modelled set
  WAYS: 1;
  MSHRS: 2;
  SMBS: 2;
  MERGES: 2;                            -- stores one entry can hold
  LOADS: true;                          -- core loads
  PREFETCH: true;
  L2EVICT: true;                        -- L2 evictions snoop this L1
  PEER: true;                           -- peer reads and writes of the modelled set
  FAR: true;                            -- stores to a line of another set
  FARTXN: true;                         -- transactional stores to that line
  MIXED: true;                          -- plain stores inside a transaction
  SUSP: true;                           -- suspended stores inside a transaction
  WBS: 2;                               -- writeback entries
  HOLDAGE: 6;                           -- waits of an install before the one that holds snoops
  MWAIT: 10;                            -- waits of an install at M0 in one pass, in this model's timing
  HOLDMAX: 7;                           -- cycles in a row that snoops of the set are held

type
  LineId: scalarset(LINES);
  Way: 0..WAYS-1;
  WayOpt: 0..WAYS;                      -- WAYS means none
  MIdx: 0..MSHRS-1;
  MOpt: 0..MSHRS;                       -- MSHRS means none
  SIdx: 0..SMBS-1;
  SStage: 1..6;
  WIdx: 0..WBS-1;
  Count: 0..MERGES;

  Mesi: enum { MI, MS, ME, MM };
  Val: enum { V_OLD, V_CUR, V_SPEC };
  DirState: enum { DIR_I, DIR_S, DIR_O };
  Pulse: enum { PU_NONE, PU_COMMIT, PU_ABORT };
  SKind: enum { SK_SNP_SH, SK_SNP_INV, SK_DRAIN };
  Result: enum { RS_WRITE, RS_CLEAN, RS_NOT_OWNED, RS_RETRY, RS_RETRY_W,
                  RS_DROPPED, RS_CANCELLED };    -- RETRY_W: plain drain on a W line
  MKind: enum { MK_RS, MK_PF, MK_RU, MK_UPG };
  UpgPhase: enum { UP_NONE, UP_INST, UP_MPIPE, UP_ACK };
  LttState: enum { LT_FREE, LT_PIPE, LT_WAIT, LT_EXEC, LT_NOTICED };
  SlotState: enum { FB_FREE, FB_FILL, FB_FULL, FB_INSTALL, FB_REPLAY, FB_ACK };
  PeerOp: enum { PO_READ, PO_WRITE, PO_EVICT };

  WayState: record
    tag: LineId;                        -- undefined while invalid
    st: Mesi;
    r: boolean;
    w: boolean;
    p: boolean;
    v: Val;
  end;

  -- snoops use S1 to S3, drains S1 to S6
  SOp: record
    valid: boolean;
    kind: SKind;
    far: boolean;                       -- drain to a line of another set
    line: LineId;
    txn: boolean;
    susp: boolean;                      -- suspended store
    peer: PeerOp;
    dv: Val;                            -- data read in S2
    dvalid: boolean;
    ent: SIdx;
    epoch: boolean;                     -- true when it differs from epoch_q
    stores: Count;                      -- stores the drain carries
    behind: boolean;                    -- txn_behind
    res: Result;
    token: boolean;
  end;

  Entry: record
    valid: boolean;
    far: boolean;
    line: LineId;
    txn: boolean;
    susp: boolean;
    dead: boolean;
    draining: boolean;
    stores: Count;
    aborted: Count;                     -- ghost, stores of an aborted transaction
    after: array[SIdx] of boolean;      -- ghost, entries holding an older store
  end;

  MOp: record
    valid: boolean;
    stage: 0..4;
    sighit: boolean;
    inplace: boolean;
    vic: WayOpt;
    upg: boolean;                       -- dataless Upgrade install
    mi: MIdx;
    aged: boolean;                      -- waited HOLDAGE + 1 cycles at M0 in an earlier pass
  end;

  LoadStage: record
    valid: boolean;
    line: LineId;
    txn: boolean;
    replay: boolean;                    -- wake-up of the LTT entry
    hit: boolean;
    way: Way;
    v: Val;
    noticed: boolean;
  end;

  Mshr: record
    valid: boolean;
    line: LineId;
    kind: MKind;
    granted: boolean;
    up: UpgPhase;                       -- dataless grant, from install to acknowledgement
    installed: boolean;
  end;

var
  way: array[Way] of WayState;
  tx: boolean;
  pulse: Pulse;
  sig: array[LineId] of boolean;
  tend: boolean;                        -- outermost TEND waiting to commit
  suspended: boolean;                   -- TSUSPEND up to TRESUME or the abort
  rs: array[LineId] of boolean;         -- retired reads of the transaction, ghost

  -- S pipe, S0 is the arbitration of the queued requests below
  sp: array[SStage] of SOp;
  snq: record valid: boolean; kind: SKind; line: LineId; op: PeerOp; end;
  halt: boolean;                        -- halt_q
  haltepoch: boolean;                   -- undefined while halt is clear
  tendwait: boolean;                    -- ghost, a plain drain met W under a waiting TEND
  suspwait: boolean;                    -- ghost, a suspended drain met W in this transaction
  fencewait: boolean;                   -- ghost, a plain drain met W while suspended

  -- M pipe and the fill buffer slot it installs from
  mop: MOp;
  installing: boolean;                  -- between eviction point and install
  mark: boolean;                        -- S0 takes no drain of the set
  hold: boolean;                        -- S0 takes no snoop of the set
  mage: 0..MWAIT;                       -- waits of the install at M0 in this pass
  hwait: 0..HOLDMAX;                    -- ghost, cycles in a row with the hold set
  fb: record
    st: SlotState;
    line: LineId;
    kind: MKind;
    g: Mesi;
    v: Val;
    beats: 0..2;
    installed: boolean;
    keep: boolean;
    hasvic: boolean;
    vic: LineId;
  end;
  credits: 0..1;                        -- RDAT, one credit per whole response

  -- load pipe C1..C3 and its tracking entry
  lp: array[1..3] of LoadStage;
  ltt: record st: LttState; line: LineId; txn: boolean; way: Way; v: Val; end;
  ldin: record valid: boolean; line: LineId; txn: boolean; end;
  retire: boolean;

  -- store merge buffer
  smb: array[SIdx] of Entry;
  head: SIdx;
  send: SIdx;
  stin: record valid: boolean; far: boolean; line: LineId; txn: boolean; susp: boolean; end;
  farown: boolean;                      -- line of another set held in E or M
  fardirty: boolean;                    -- that line is M
  farw: boolean;                        -- that line is W

  mshr: array[MIdx] of Mshr;
  wb: array[WIdx] of record
    valid: boolean;
    far: boolean;
    line: LineId;
    wc: boolean;
    keep: boolean;
    v: Val;
  end;

  -- L2 and the peer
  dir: array[LineId] of DirState;
  mem: array[LineId] of Val;
  sout: array[LineId] of boolean;       -- snoop awaiting its response
  gw: array[LineId] of boolean;         -- granted, fill acknowledgement pending

-- EFFECTIVE STATE
function EffTx(): boolean;
begin
  return tx & pulse = PU_NONE;
end;

function EffSt(i: Way): Mesi;
begin
  if way[i].st != MI & way[i].w then
    if pulse = PU_ABORT then return MI; end;
    if pulse = PU_COMMIT then return MM; end;
  end;
  return way[i].st;
end;

function EffR(i: Way): boolean;
begin
  return way[i].st != MI & way[i].r & pulse = PU_NONE;
end;

function EffW(i: Way): boolean;
begin
  return way[i].st != MI & way[i].w & pulse = PU_NONE;
end;

-- Data of a W line under a pending commit is the committed value.
function EffV(i: Way): Val;
begin
  if way[i].w & pulse = PU_COMMIT then return V_CUR; end;
  return way[i].v;
end;

function EffSig(l: LineId): boolean;
begin
  return sig[l] & pulse = PU_NONE;
end;

function Find(l: LineId): WayOpt;
begin
  for i: Way do
    if EffSt(i) != MI then
      if way[i].tag = l then return i; end;
    end;
  end;
  return WAYS;
end;

function FindMshr(l: LineId): MOpt;
begin
  for i: MIdx do
    if mshr[i].valid then
      if mshr[i].line = l then return i; end;
    end;
  end;
  return MSHRS;
end;

-- SERIALIZATION
procedure Age(var v: Val);
begin
  if !isundefined(v) then
    if v = V_CUR then v := V_OLD; end;
  end;
end;

-- A peer write or a store of this L1 is serialized.
procedure Serialize(l: LineId; own: boolean);
begin
  if !own & EffTx() then
    if rs[l] then error "peer write serialized after a retired read of the transaction" end;
    if EffSig(l) then error "peer write serialized while the line is in the signature" end;
    for i: Way do
      if EffR(i) then
        if way[i].tag = l then error "peer write serialized while the line is R" end;
      end;
    end;
  end;
  for i: Way do
    if way[i].st != MI then
      if way[i].tag = l then Age(way[i].v); end;
    end;
  end;
  for i: WIdx do
    if wb[i].valid & !wb[i].far then
      if wb[i].line = l then Age(wb[i].v); end;
    end;
  end;
  if fb.st != FB_FREE then
    if fb.line = l then Age(fb.v); end;
  end;
  -- loads of this core are ordered against its own stores by forwarding
  if !own then
    for k: 1..3 do
      if lp[k].valid then
        if lp[k].line = l then Age(lp[k].v); end;
      end;
    end;
    if ltt.st = LT_EXEC | ltt.st = LT_NOTICED then
      if ltt.line = l then Age(ltt.v); end;
    end;
  end;
  for k: SStage do
    if sp[k].valid & sp[k].dvalid then
      if !sp[k].far & sp[k].line = l then Age(sp[k].dv); end;
    end;
  end;
  Age(mem[l]);
end;

-- HELPERS
procedure InvalidateWay(i: Way);
begin
  undefine way[i];
  way[i].st := MI;
  way[i].r := false;
  way[i].w := false;
  way[i].p := false;
end;

-- A line that loses ownership notices executed loads and loads in C1..C3.
procedure Notice(l: LineId);
begin
  if ltt.st = LT_EXEC then
    if ltt.line = l then ltt.st := LT_NOTICED; end;
  end;
  for k: 1..3 do
    if lp[k].valid then
      if lp[k].line = l then lp[k].noticed := true; end;
    end;
  end;
end;

procedure ApplyPulse();
begin
  for i: Way do
    if way[i].st != MI then
      if way[i].w then
        if pulse = PU_ABORT then
          Notice(way[i].tag);
          InvalidateWay(i);
        else
          way[i].st := MM;
          way[i].v := V_CUR;
        end;
      end;
    end;
    if way[i].st != MI then
      way[i].r := false;
      way[i].w := false;
    end;
  end;
  if farw then
    if pulse = PU_ABORT then
      farown := false;
      fardirty := false;
    else
      fardirty := true;
    end;
    farw := false;
  end;
  for l: LineId do sig[l] := false; rs[l] := false; end;
  tx := false;
  suspended := false;
  pulse := PU_NONE;
end;

procedure FreeLtt();
begin
  undefine ltt;
  ltt.st := LT_FREE;
end;

procedure ClearStage(k: 1..3);
begin
  undefine lp[k];
  lp[k].valid := false;
end;

procedure ClearS(k: SStage);
begin
  undefine sp[k];
  sp[k].valid := false;
end;

-- A transactional drain that sees no active transaction in S1 to S5 is dropped.
procedure Drop(k: SStage);
begin
  if sp[k].txn & !EffTx() then
    if sp[k].res = RS_WRITE | sp[k].res = RS_CLEAN then sp[k].res := RS_DROPPED; end;
  end;
end;

procedure ClearEntry(i: SIdx);
begin
  undefine smb[i];
  smb[i].valid := false;
end;

function Pos(i: SIdx): SIdx;
begin
  return (i + SMBS - head) % SMBS;
end;

function Owned(l: LineId): boolean;
var h: WayOpt;
begin
  h := Find(l);
  if h = WAYS then return false; end;
  return EffSt(h) = ME | EffSt(h) = MM;
end;

-- A transactional entry that can still write, or a dead one in flight, holds the TEND.
function TxnBusy(): boolean;
begin
  for i: SIdx do
    if smb[i].valid & smb[i].txn then
      if !smb[i].dead | smb[i].draining then return true; end;
    end;
  end;
  return false;
end;

-- A store leaves the buffer written, or dropped with its aborted transaction.
procedure FreeHead(written: boolean);
var old: SIdx;
begin
  if !written & smb[head].stores != smb[head].aborted then
    error "a store left the buffer without being written";
  end;
  for j: SIdx do
    if smb[j].valid then smb[j].after[head] := false; end;
  end;
  old := head;
  ClearEntry(head);
  head := (head + 1) % SMBS;
  if send = old then send := head; end;
end;

-- TSO: every older store is written, or dropped with its aborted transaction.
procedure CheckOrder(i: SIdx);
begin
  for j: SIdx do
    if j != i & smb[i].after[j] then
      if !smb[j].valid then error "ghost order names a free entry" end;
      if smb[j].stores != smb[j].aborted then
        error "a younger store is written before an older one";
      end;
    end;
  end;
end;

-- A clean-before-write with its reservation counts as the line's writeback entry. The
-- miss CAM searches in C2 and probes wait at M0, both after S6 has filled the entry.
function WbLine(l: LineId): boolean;
begin
  for i: WIdx do
    if wb[i].valid & !wb[i].far then
      if wb[i].line = l then return true; end;
    end;
  end;
  for k: SStage do
    if sp[k].valid & sp[k].token & !sp[k].far then
      if sp[k].line = l then return true; end;
    end;
  end;
  return false;
end;

function WbFar(): boolean;
begin
  for i: WIdx do
    if wb[i].valid & wb[i].far then return true; end;
  end;
  for k: SStage do
    if sp[k].valid & sp[k].token & sp[k].far then return true; end;
  end;
  return false;
end;

function WbFree(): 0..WBS;
var n: 0..WBS;
begin
  n := 0;
  for i: WIdx do
    if !wb[i].valid then n := n + 1; end;
  end;
  return n;
end;

-- Clean-before-write reservations, one for each drain from its S1 to its S6
function Reserved(): 0..6;
var n: 0..6;
begin
  n := 0;
  for k: SStage do
    if sp[k].valid & sp[k].token then n := n + 1; end;
  end;
  return n;
end;

procedure WbAlloc(l: LineId; wc: boolean; keep: boolean; v: Val);
var done: boolean;
begin
  done := false;
  for i: WIdx do
    if !done & !wb[i].valid then
      done := true;
      wb[i].valid := true;
      wb[i].far := false;
      wb[i].line := l;
      wb[i].wc := wc;
      wb[i].keep := keep;
      wb[i].v := v;
    end;
  end;
  if !done then error "writeback entry taken with none free" end;
end;

-- A WriteClean of the line of another set carries no modelled value
procedure WbAllocFar();
var done: boolean;
begin
  done := false;
  for i: WIdx do
    if !done & !wb[i].valid then
      done := true;
      undefine wb[i];
      wb[i].valid := true;
      wb[i].far := true;
      wb[i].wc := true;
      wb[i].keep := false;
    end;
  end;
  if !done then error "writeback entry taken with none free" end;
end;

-- The line of another set, on the effective state
function FarOwned(): boolean;
begin
  return farown & !(farw & pulse = PU_ABORT);
end;

function FarW(): boolean;
begin
  return farown & farw & pulse = PU_NONE;
end;

function FarDirty(): boolean;
begin
  return farown & (fardirty | (farw & pulse = PU_COMMIT));
end;

function Quiet(): boolean;
begin
  return !snq.valid & !mop.valid & fb.st = FB_FREE
       & !lp[1].valid & !lp[2].valid & !lp[3].valid & !ldin.valid & !retire
       & ltt.st != LT_PIPE & ltt.st != LT_WAIT & WbFree() = WBS & !tend & !stin.valid
       & pulse = PU_NONE & (forall i: MIdx do !mshr[i].valid end)
       & (forall k: SStage do !sp[k].valid end) & (forall i: SIdx do !smb[i].valid end);
end;

-- Obligations of the L2 that let a waiting pipe move on.
function L2CanAct(): boolean;
begin
  for i: WIdx do
    if wb[i].valid then
      if wb[i].far then return true; end;
      if !sout[wb[i].line] & !gw[wb[i].line] then return true; end;
    end;
  end;
  for i: MIdx do
    if mshr[i].valid then
      if !mshr[i].granted & credits > 0 & !sout[mshr[i].line] & !gw[mshr[i].line] then
        return true;
      end;
      if !mshr[i].granted & mshr[i].kind = MK_UPG & dir[mshr[i].line] = DIR_S
         & !sout[mshr[i].line] & !gw[mshr[i].line] then
        return true;
      end;
      if mshr[i].granted & mshr[i].up = UP_NONE & fb.st = FB_FILL then return true; end;
    end;
  end;
  for i: SIdx do
    if smb[i].valid & smb[i].far & !farown then return true; end;
  end;
  return false;
end;

startstate
begin
  for i: Way do InvalidateWay(i); end;
  tx := false;
  pulse := PU_NONE;
  tend := false;
  suspended := false;
  for l: LineId do
    sig[l] := false;
    rs[l] := false;
    dir[l] := DIR_I;
    mem[l] := V_CUR;
    sout[l] := false;
    gw[l] := false;
  end;
  for k: SStage do ClearS(k); end;
  halt := false;
  undefine haltepoch;
  tendwait := false;
  suspwait := false;
  fencewait := false;
  undefine snq; snq.valid := false;
  undefine mop; mop.valid := false;
  installing := false;
  mark := false;
  hold := false;
  mage := 0;
  hwait := 0;
  undefine fb; fb.st := FB_FREE;
  credits := 1;
  for k: 1..3 do ClearStage(k); end;
  FreeLtt();
  undefine ldin; ldin.valid := false;
  retire := false;
  for i: SIdx do ClearEntry(i); end;
  head := 0;
  send := 0;
  undefine stin; stin.valid := false;
  farown := true;
  fardirty := false;
  farw := false;
  for i: MIdx do undefine mshr[i]; mshr[i].valid := false; end;
  for i: WIdx do undefine wb[i]; wb[i].valid := false; end;
end;

-- Every transactional entry is dead from the cycle after the abort decision.
procedure AbortStores();
begin
  for i: SIdx do
    if smb[i].valid then
      if smb[i].txn then
        smb[i].dead := true;
        smb[i].aborted := smb[i].stores;
      end;
    end;
  end;
end;

-- CLOCK
rule "cycle"
  !Quiet()
==>
var progress: boolean;
var abortnow: boolean;
var commitnow: boolean;
var hit: WayOpt;
var s0: boolean;
var next: SOp;
var offer: boolean;
var rewound: boolean;
var setbusy: boolean;
var farbusy: boolean;
var sethold: boolean;
var e: SIdx;
var count: 0..SMBS;
var same: boolean;
var m: WayOpt;
var mi: MOpt;
var rsp_shared: boolean;
var rsp_data: boolean;
var rsp_v: Val;
var token: boolean;
var waited: boolean;
begin
  progress := false;
  abortnow := false;
  commitnow := false;

  -- ALLOCATION TOKEN: M2 takes it for a dirty victim while no drain in S2 to S6 holds a
  -- reservation, and a clean-before-write deciding in S1 in the same cycle then retries.
  token := false;
  if mop.valid & mop.stage = 2 & !mop.upg & !mop.inplace then
    if EffSt(mop.vic) = MM & !EffW(mop.vic) & WbFree() > 0 & Reserved() = 0 then token := true; end;
  end;

  -- BUFFER OFFER, from the registers at the start of the cycle
  offer := false;
  if smb[send].valid then
    if !smb[send].draining & !smb[send].dead & !(halt & !haltepoch) then
      if smb[send].far then
        offer := farown;
      else
        offer := Owned(smb[send].line);
      end;
    end;
  end;

  -- SET HOLDS: S1 to S5 for the same-set wait, S1 to S6 for M0
  setbusy := false;
  farbusy := false;
  sethold := false;
  for k: SStage do
    if sp[k].valid then
      if sp[k].far then
        if k <= 5 then farbusy := true; end;
      else
        sethold := true;
        if k <= 5 then setbusy := true; end;
      end;
    end;
  end;

  -- STORE INPUT: merge only into the youngest live entry, neither in flight nor offered
  if stin.valid then
    count := 0;
    for i: SIdx do
      if smb[i].valid then count := count + 1; end;
    end;
    same := false;
    if count > 0 then
      e := (head + count - 1) % SMBS;
      if smb[e].far & stin.far then same := true; end;
      if !smb[e].far & !stin.far then same := smb[e].line = stin.line; end;
      -- a store of a new transaction must not merge into a dead entry of the old one
      same := same & smb[e].txn = stin.txn & smb[e].susp = stin.susp & !smb[e].dead & !smb[e].draining
              & !(offer & e = send) & smb[e].stores < MERGES;
    end;
    if same then
      progress := true;
      smb[e].stores := smb[e].stores + 1;
      if stin.txn & !EffTx() then smb[e].aborted := smb[e].aborted + 1; end;
      for j: SIdx do
        if j != e & smb[j].valid then smb[e].after[j] := true; end;
      end;
      undefine stin;
      stin.valid := false;
    elsif count < SMBS then
      progress := true;
      e := (head + count) % SMBS;
      smb[e].valid := true;
      smb[e].far := stin.far;
      if !stin.far then smb[e].line := stin.line; end;
      smb[e].txn := stin.txn;
      smb[e].susp := stin.susp;
      smb[e].dead := stin.txn & !EffTx();
      smb[e].draining := false;
      smb[e].stores := 1;
      if smb[e].dead then smb[e].aborted := 1; else smb[e].aborted := 0; end;
      for j: SIdx do
        smb[e].after[j] := j != e & smb[j].valid;
      end;
      undefine stin;
      stin.valid := false;
    end;
  end;

  -- RETIRE, ordered before the snoop check of the same cycle
  if retire then
    progress := true;
    retire := false;
    if ltt.st = LT_NOTICED then
      if EffTx() & ltt.txn then abortnow := true; end;
      FreeLtt();
    elsif ltt.st = LT_EXEC then
      if ltt.txn & EffTx() then
        if ltt.v = V_OLD then error "retired transactional read is not current" end;
        if EffSt(ltt.way) = MI then error "retire to a lost line without notice" end;
        way[ltt.way].r := true;
        way[ltt.way].p := false;
        rs[ltt.line] := true;
      end;
      FreeLtt();
    end;
  end;

  -- S PIPE S6: drain answer, WriteClean and token release
  rewound := false;
  if sp[6].valid then
    progress := true;
    if sp[6].token & sp[6].res = RS_CLEAN then
      if sp[6].far then
        WbAllocFar();
      else
        if sp[6].dv != V_CUR then error "clean-before-write carries old or speculative data" end;
        WbAlloc(sp[6].line, true, false, sp[6].dv);
      end;
    end;

    -- answers of a rewound epoch are ignored
    if sp[6].epoch then
      if sp[6].res = RS_WRITE | sp[6].res = RS_CLEAN then error "a drain of a rewound epoch wrote" end;
    else
      e := sp[6].ent;
      if !smb[e].valid | e != head then error "an answer of the current epoch does not name the head" end;
      switch sp[6].res
        case RS_WRITE, RS_CLEAN:
          if smb[e].stores != sp[6].stores then error "a store merged into an entry in flight is lost" end;
          FreeHead(true);
        case RS_DROPPED:
          FreeHead(false);
        case RS_NOT_OWNED, RS_RETRY, RS_RETRY_W:
          if sp[6].res = RS_RETRY_W & tend & EffTx() then
            if tendwait then error "a TEND and a plain store on the write set wait for each other" end;
            tendwait := true;
          end;
          if smb[e].dead then FreeHead(false); end;
          send := head;
          for i: SIdx do
            if smb[i].valid then smb[i].draining := false; end;
          end;
          -- epochs are kept relative to epoch_q, so the flip of epoch_q flips every recorded one
          for k: SStage do
            if sp[k].valid & sp[k].kind = SK_DRAIN then sp[k].epoch := !sp[k].epoch; end;
          end;
          if halt then haltepoch := !haltepoch; end;
          rewound := true;
        case RS_CANCELLED:
          error "a cancelled drain answers with the current epoch";
      end;
    end;
    ClearS(6);
  end;

  -- S PIPE S5: store write
  if sp[5].valid then
    progress := true;
    Drop(5);
    if sp[5].res = RS_WRITE | sp[5].res = RS_CLEAN then
      e := sp[5].ent;
      if !smb[e].valid then error "a drain writes for a free entry" end;
      CheckOrder(e);
      if sp[5].far then
        if !FarOwned() then error "a drain writes a line it does not own" end;
        if sp[5].txn then
          if FarDirty() & !FarW() & sp[5].res != RS_CLEAN then
            error "speculative write over a dirty line";
          end;
          farw := true;
        else
          if FarW() then error "plain store written into the write set" end;
          fardirty := FARTXN;
        end;
      else
        hit := Find(sp[5].line);
        if hit = WAYS then error "a drain writes a line it does not hold" end;
        if EffSt(hit) != MM & EffSt(hit) != ME then error "a drain writes a line it does not own" end;
        if sp[5].txn then
          if EffSt(hit) = MM & !EffW(hit) & sp[5].res != RS_CLEAN then
            error "speculative write over a dirty line";
          end;
          way[hit].v := V_SPEC;
          way[hit].w := true;
        else
          if EffW(hit) then error "plain store written into the write set" end;
          Serialize(sp[5].line, true);
          way[hit].v := V_CUR;
          way[hit].st := MM;
        end;
        way[hit].p := false;
      end;
    end;
  end;

  -- S PIPE S4
  if sp[4].valid then
    progress := true;
    Drop(4);
  end;

  -- S PIPE S3: snoop response and state write
  if sp[3].valid then
    progress := true;
    if sp[3].kind = SK_DRAIN then
      Drop(3);
    else
      hit := Find(sp[3].line);
      rsp_data := sp[3].dvalid;
      if rsp_data then
        rsp_v := sp[3].dv;
        if rsp_v = V_SPEC then error "speculative data in a snoop response" end;
      end;
      if hit != WAYS then
        if EffW(hit) then error "snoop answered from a W line" end;
        if sp[3].kind = SK_SNP_SH then
          if way[hit].st = MM | way[hit].st = ME then way[hit].st := MS; end;
          rsp_shared := true;
        else
          Notice(sp[3].line);
          InvalidateWay(hit);
          rsp_shared := false;
        end;
      else
        rsp_shared := sp[3].kind = SK_SNP_SH & EffTx() & EffSig(sp[3].line);
      end;

      -- L2 and peer
      sout[sp[3].line] := false;
      if rsp_data & dir[sp[3].line] = DIR_O then
        if rsp_v != V_CUR then error "snoop data taken by the L2 is not current" end;
        mem[sp[3].line] := rsp_v;
      end;
      if rsp_shared then dir[sp[3].line] := DIR_S; else dir[sp[3].line] := DIR_I; end;
      if sp[3].peer = PO_WRITE then
        Serialize(sp[3].line, false);
        mem[sp[3].line] := V_CUR;
      end;
      ClearS(3);
    end;
  end;

  -- S PIPE S2: data read from the cache if present with W clear, else the buffer
  if sp[2].valid then
    progress := true;
    if sp[2].kind = SK_DRAIN then
      Drop(2);
      if sp[2].res = RS_CLEAN & !sp[2].far then
        hit := Find(sp[2].line);
        sp[2].dvalid := true;
        sp[2].dv := EffV(hit);
      end;
    else
      hit := Find(sp[2].line);
      sp[2].dvalid := false;
      if hit != WAYS then
        if EffSt(hit) = MM then
          sp[2].dvalid := true;
          sp[2].dv := EffV(hit);
        end;
      else
        for i: WIdx do
          if wb[i].valid & !wb[i].far then
            if wb[i].line = sp[2].line then
              sp[2].dvalid := true;
              sp[2].dv := wb[i].v;
            end;
          end;
        end;
      end;
    end;
  end;

  -- S PIPE S1: snoop ordering point, drain decision and halt
  if sp[1].valid then
    progress := true;
    if sp[1].kind = SK_DRAIN then
      if sp[1].txn & !EffTx() then
        sp[1].res := RS_DROPPED;
      elsif halt & haltepoch = sp[1].epoch then
        sp[1].res := RS_CANCELLED;
      elsif sp[1].far then
        if !FarOwned() then
          sp[1].res := RS_NOT_OWNED;
        elsif !sp[1].txn & FarW() then
          sp[1].res := RS_RETRY_W;
          if sp[1].behind | sp[1].susp | suspended then abortnow := true; end;
        elsif sp[1].txn & FarDirty() & !FarW() then
          if WbFar() | token | WbFree() <= Reserved() then
            sp[1].res := RS_RETRY;
          else
            sp[1].res := RS_CLEAN;
            sp[1].token := true;
          end;
        else
          sp[1].res := RS_WRITE;
        end;
      else
        hit := Find(sp[1].line);
        if hit = WAYS then
          sp[1].res := RS_NOT_OWNED;
        elsif EffSt(hit) != ME & EffSt(hit) != MM then
          sp[1].res := RS_NOT_OWNED;
        elsif !sp[1].txn & EffW(hit) then
          -- The live transactional entry behind would hold the TEND, and W would never clear.
          -- While the core is suspended, the commit needs a TRESUME that waits for this store.
          sp[1].res := RS_RETRY_W;
          if sp[1].behind | sp[1].susp | suspended then abortnow := true; end;
        elsif sp[1].txn & EffSt(hit) = MM & !EffW(hit) then
          if WbLine(sp[1].line) | token | WbFree() <= Reserved() then
            sp[1].res := RS_RETRY;
          else
            sp[1].res := RS_CLEAN;
            sp[1].token := true;
          end;
        else
          sp[1].res := RS_WRITE;
        end;
      end;

      if sp[1].res = RS_RETRY_W & sp[1].susp then
        if suspwait then error "a suspended store waits on the write set" end;
        suspwait := true;
      end;
      if sp[1].res = RS_RETRY_W & !sp[1].susp & suspended then
        if fencewait then error "a plain store ahead of TRESUME waits on the write set" end;
        fencewait := true;
      end;
      cover "a plain drain meets a W line while the core is suspended"
        !SUSP | (sp[1].res = RS_RETRY_W & !sp[1].susp & suspended);
      cover "a clean-before-write in S1 meets M2 taking the token"
        !FAR | !FARTXN | LINES < 2 | (token & sp[1].far & sp[1].res = RS_RETRY & !WbFar());

      if sp[1].res = RS_NOT_OWNED | sp[1].res = RS_RETRY | sp[1].res = RS_RETRY_W then
        halt := true;
        haltepoch := sp[1].epoch;
      elsif halt & haltepoch != sp[1].epoch then
        halt := false;
        undefine haltepoch;
      end;
    else
      hit := Find(sp[1].line);
      if EffTx() & (sp[1].kind = SK_SNP_SH | sp[1].kind = SK_SNP_INV) then
        if hit != WAYS then
          if EffW(hit) then abortnow := true; end;
          if sp[1].kind = SK_SNP_INV & EffR(hit) then abortnow := true; end;
        end;
        if sp[1].kind = SK_SNP_INV & EffSig(sp[1].line) then abortnow := true; end;
      end;

      -- an invalidating snoop gives its notices at its ordering point
      if sp[1].kind = SK_SNP_INV then Notice(sp[1].line); end;

      -- an invalidating snoop gives its notices at its ordering point
      if sp[1].kind = SK_SNP_INV then Notice(sp[1].line); end;
    end;
  end;

  -- S PIPE S0: snoops first, then the offered entry, each after the same-set wait and outside
  -- the install's mark and hold
  s0 := false;
  undefine next;
  next.valid := false;
  if snq.valid & !setbusy & !(mop.valid & mop.stage >= 1) & !hold then
    s0 := true;
    next.valid := true;
    next.kind := snq.kind;
    next.far := false;
    next.line := snq.line;
    next.peer := snq.op;
    next.txn := false;
    next.susp := false;
    next.dvalid := false;
    next.token := false;
    undefine snq;
    snq.valid := false;
  elsif offer then
    e := send;
    if smb[e].far then
      s0 := !farbusy;
    else
      s0 := !setbusy & !(mop.valid & mop.stage >= 1) & !mark;
    end;
    if s0 then
      if rewound then error "an offer is taken in the cycle of a rewind" end;
      next.valid := true;
      next.kind := SK_DRAIN;
      next.far := smb[e].far;
      if !smb[e].far then next.line := smb[e].line; end;
      next.txn := smb[e].txn;
      next.susp := smb[e].susp;
      next.dvalid := false;
      next.ent := e;
      next.epoch := false;
      next.stores := smb[e].stores;
      next.behind := false;
      for j: SIdx do
        if smb[j].valid & Pos(j) > Pos(e) then
          if smb[j].txn & !smb[j].dead then next.behind := true; end;
        end;
      end;
      next.token := false;
      smb[e].draining := true;
      send := (send + 1) % SMBS;
    end;
  end;
  if s0 then progress := true; end;

  -- S PIPE SHIFT
  sp[6] := sp[5];
  sp[5] := sp[4];
  sp[4] := sp[3];
  sp[3] := sp[2];
  sp[2] := sp[1];
  sp[1] := next;

  -- M PIPE
  waited := false;
  if mop.valid then
    switch mop.stage
      case 4:
        -- install point
        progress := true;
        if mop.upg then
          -- a dataless grant makes the S copy M in place, or finds it gone
          mi := mop.mi;
          m := Find(mshr[mi].line);
          mshr[mi].installed := false;
          if m != WAYS then
            if EffSt(m) = MS then
              if way[m].v != V_CUR then error "Upgrade installed over an old copy" end;
              way[m].st := MM;
              mshr[mi].installed := true;
            else
              error "dataless grant for a line held in E or M";
            end;
          end;
          mshr[mi].up := UP_ACK;
          undefine mop;
          mop.valid := false;
        else
        m := mop.vic;
        way[m].tag := fb.line;
        way[m].st := fb.g;
        way[m].v := fb.v;
        way[m].w := false;
        way[m].r := (mop.sighit | (mop.inplace & EffR(m))) & EffTx();
        way[m].p := fb.kind = MK_PF & !way[m].r;
        undefine mop;
        mop.valid := false;
        installing := false;
        fb.installed := true;
        fb.st := FB_REPLAY;
        end;
      case 3:
        progress := true;
        mop.stage := 4;
      case 2:
        -- eviction point, nothing to evict for a dataless Upgrade
        if mop.upg then
          progress := true;
          mop.stage := 3;
        else
          m := mop.vic;
        end;
        if mop.upg then
        elsif mop.inplace then
          -- ownership fill over this L1's own S copy, which stays readable
          progress := true;
          mop.stage := 3;
        elsif EffSt(m) = MI then
          progress := true;
          installing := true;
          mop.stage := 3;
        elsif EffW(m) then
          -- capacity abort first, then the victim is chosen again
          progress := true;
          abortnow := true;
          mop.stage := 1;
        elsif EffSt(m) = MM & !token then
          -- no buffer entry, or a clean-before-write holds a reservation: release the set and retry from M0
          progress := true;
          mop.stage := 0;
        else
          progress := true;
          if EffR(m) then sig[way[m].tag] := true; end;
          if EffSt(m) = MM then
            if EffV(m) != V_CUR then error "writeback of old or speculative data" end;
            WbAlloc(way[m].tag, false, EffR(m), EffV(m));
          elsif !EffR(m) then
            -- no notice while the line's Upgrade is in flight: the grant settles the listing
            mi := FindMshr(way[m].tag);
            if mi = MSHRS then
              fb.hasvic := true;
              fb.vic := way[m].tag;
            elsif mshr[mi].kind != MK_UPG then
              fb.hasvic := true;
              fb.vic := way[m].tag;
            end;
          end;
          Notice(way[m].tag);
          InvalidateWay(m);
          installing := true;
          mop.stage := 3;
        end;
      case 1:
        -- victim choice on the effective state
        progress := true;
        if mop.upg then
          mop.stage := 2;
        else
        m := Find(fb.line);
        mop.inplace := m != WAYS;
        for i: Way do
          if m = WAYS & EffSt(i) = MI then m := i; end;
        end;
        for i: Way do
          if m = WAYS & !EffR(i) & !EffW(i) & way[i].p then m := i; end;
        end;
        for i: Way do
          if m = WAYS & !EffR(i) & !EffW(i) then m := i; end;
        end;
        if m = WAYS & fb.kind = MK_PF then
          -- a prefetch never takes an R or W way
          fb.installed := false;
          fb.keep := EffTx() & mop.sighit;
          fb.st := FB_ACK;
          undefine mop;
          mop.valid := false;
        else
          for i: Way do
            if m = WAYS & !EffW(i) then m := i; end;
          end;
          for i: Way do
            if m = WAYS then m := i; end;
          end;
          mop.vic := m;
          mop.stage := 2;
        end;
        end;
      case 0:
        -- set interlock; the S pipe goes first in a tie
        if !sethold & !(s0 & !next.far) then
          progress := true;
          if !mop.upg then mop.sighit := EffSig(fb.line); end;
          mop.aged := mop.aged | mage > HOLDAGE;
          mop.stage := 1;
        else
          waited := true;
        end;
    end;
  elsif fb.st = FB_FULL then
    progress := true;
    undefine mop;
    mop.valid := true;
    mop.stage := 0;
    mop.upg := false;
    mop.aged := false;
    fb.st := FB_INSTALL;
  else
    mi := MSHRS;
    for i: MIdx do
      if mi = MSHRS & mshr[i].valid then
        if mshr[i].up = UP_INST then mi := i; end;
      end;
    end;
    if mi != MSHRS then
      progress := true;
      undefine mop;
      mop.valid := true;
      mop.stage := 0;
      mop.upg := true;
      mop.mi := mi;
      mop.aged := false;
      mshr[mi].up := UP_MPIPE;
    end;
  end;

  -- INSTALL PRIORITY: an install at M0 waits only on the S pipe here, so every wait marks the
  -- set. Both registers take effect in the next cycle, and a pass sent back by M2 starts
  -- without them.
  mark := waited;
  hold := waited & (mop.aged | mage >= HOLDAGE);
  if waited then
    if mage = MWAIT then error "an install waits at M0 beyond its bound" end;
    mage := mage + 1;
  else
    mage := 0;
  end;
  if hold then
    if hwait = HOLDMAX then error "snoops of a set are held beyond their bound" end;
    hwait := hwait + 1;
  else
    hwait := 0;
  end;

  -- LOAD PIPE C3: response and tracking entry
  if lp[3].valid then
    progress := true;
    if lp[3].hit then
      if lp[3].txn & EffTx() then
        ltt.st := LT_EXEC;
        ltt.line := lp[3].line;
        ltt.txn := true;
        ltt.way := lp[3].way;
        ltt.v := lp[3].v;
        if lp[3].noticed then ltt.st := LT_NOTICED; end;
      else
        -- a noticed plain load is replayed by the core
        if !lp[3].noticed & lp[3].v = V_OLD then error "plain load returned an old value" end;
        FreeLtt();
      end;
    end;
    ClearStage(3);
  end;

  -- LOAD PIPE C2: data read
  if lp[2].valid then
    progress := true;
    lp[3] := lp[2];
    ClearStage(2);
  end;

  -- LOAD PIPE C1: tag compare on the effective state
  if lp[1].valid then
    progress := true;
    hit := Find(lp[1].line);
    lp[1].hit := false;
    if installing then
      -- set between eviction and install: replay
      if lp[1].replay then
        ltt.st := LT_WAIT;
        ltt.line := lp[1].line;
        ltt.txn := lp[1].txn;
      else
        FreeLtt();
      end;
      ClearStage(1);
    elsif hit != WAYS then
      lp[1].hit := true;
      lp[1].way := hit;
      lp[1].v := EffV(hit);
      way[hit].p := false;

      -- a hit behind an invalidating snoop's ordering point is noticed at once
      for j: 2..3 do
        if sp[j].valid & sp[j].kind = SK_SNP_INV then
          if sp[j].line = lp[1].line then lp[1].noticed := true; end;
        end;
      end;
      if lp[1].replay & fb.st = FB_REPLAY then fb.st := FB_ACK; end;
      lp[2] := lp[1];
      ClearStage(1);
    else
      -- miss, or a store to the line still waits for ownership
      mi := FindMshr(lp[1].line);
      if lp[1].replay & fb.st = FB_REPLAY then fb.st := FB_ACK; end;
      if mi != MSHRS then
        -- promotion reaches the fill buffer slot once data has started
        if mshr[mi].kind = MK_PF then mshr[mi].kind := MK_RS; end;
        if mshr[mi].granted & mshr[mi].up = UP_NONE then
          if fb.kind = MK_PF then fb.kind := MK_RS; end;
        end;
        ltt.st := LT_WAIT;
        ltt.line := lp[1].line;
        ltt.txn := lp[1].txn;
      elsif WbLine(lp[1].line) then
        FreeLtt();
      elsif (fb.st != FB_FREE & fb.line = lp[1].line) then
        FreeLtt();
      else
        mi := MSHRS;
        for i: MIdx do
          if mi = MSHRS & !mshr[i].valid then mi := i; end;
        end;
        if mi = MSHRS then
          FreeLtt();
        else
          mshr[mi].valid := true;
          mshr[mi].line := lp[1].line;
          mshr[mi].kind := MK_RS;
          mshr[mi].granted := false;
          mshr[mi].up := UP_NONE;
          ltt.st := LT_WAIT;
          ltt.line := lp[1].line;
          ltt.txn := lp[1].txn;
        end;
      end;
      ClearStage(1);
    end;
  end;

  -- LOAD PIPE C0: the woken entry goes ahead of the core
  if fb.st = FB_REPLAY & ltt.st = LT_WAIT & ltt.line = fb.line then
    progress := true;
    lp[1].valid := true;
    lp[1].line := ltt.line;
    lp[1].txn := ltt.txn & EffTx();
    lp[1].replay := true;
    lp[1].noticed := false;
    ltt.st := LT_PIPE;
  elsif fb.st = FB_REPLAY then
    progress := true;
    fb.st := FB_ACK;
  elsif ldin.valid then
    progress := true;
    lp[1].valid := true;
    lp[1].line := ldin.line;
    lp[1].txn := ldin.txn & EffTx();
    lp[1].replay := false;
    lp[1].noticed := false;
    undefine ldin;
    ldin.valid := false;
  end;

  -- FILL ACKNOWLEDGEMENT, after the last replay passed C1
  if fb.st = FB_ACK then
    progress := true;
    gw[fb.line] := false;
    if !fb.installed then
      if fb.keep then dir[fb.line] := DIR_S; else dir[fb.line] := DIR_I; end;
    end;
    if fb.hasvic then dir[fb.vic] := DIR_I; end;
    undefine fb;
    fb.st := FB_FREE;
    credits := 1;
  end;

  -- UPGRADE ACKNOWLEDGEMENT: a grant that found no S copy keeps the listing and is sent again as ReadUnique
  for i: MIdx do
    if mshr[i].valid then
      if mshr[i].up = UP_ACK then
        progress := true;
        gw[mshr[i].line] := false;
        if mshr[i].installed then
          undefine mshr[i];
          mshr[i].valid := false;
        else
          dir[mshr[i].line] := DIR_S;
          mshr[i].kind := MK_RU;
          mshr[i].granted := false;
          mshr[i].up := UP_NONE;
          undefine mshr[i].installed;
        end;
      end;
    end;
  end;

  -- STORE OWNERSHIP, one request a cycle, asked again when a line was lost
  same := false;
  for i: SIdx do
    if !same & smb[i].valid then
      if !smb[i].far & !smb[i].dead then
        hit := Find(smb[i].line);
        if (hit = WAYS | (hit != WAYS & EffSt(hit) = MS)) & FindMshr(smb[i].line) = MSHRS
           & !WbLine(smb[i].line)
           & !(fb.st != FB_FREE & fb.line = smb[i].line) then
          mi := MSHRS;
          for j: MIdx do
            if mi = MSHRS & !mshr[j].valid then mi := j; end;
          end;
          if mi != MSHRS then
            progress := true;
            same := true;
            mshr[mi].valid := true;
            mshr[mi].line := smb[i].line;
            if hit != WAYS then mshr[mi].kind := MK_UPG; else mshr[mi].kind := MK_RU; end;
            mshr[mi].granted := false;
            mshr[mi].up := UP_NONE;
          end;
        end;
      end;
    end;
  end;

  -- DEAD HEAD, freed when nothing is in flight
  if smb[head].valid then
    if smb[head].dead & !(exists i: SIdx do smb[i].valid & smb[i].draining end) then
      progress := true;
      FreeHead(false);
    end;
  end;

  -- TRANSACTION DECISION, applied one cycle later
  if pulse != PU_NONE then
    progress := true;
    ApplyPulse();
  end;
  if tend & !abortnow & EffTx() then
    if !TxnBusy() then
      progress := true;
      commitnow := true;
      tend := false;
    end;
  end;
  if abortnow & tx & pulse = PU_NONE then
    pulse := PU_ABORT;
    tend := false;
    AbortStores();
  elsif commitnow then
    -- the commit decision is the serialization point of the write set
    for i: Way do
      if way[i].st != MI & way[i].w then Serialize(way[i].tag, true); end;
    end;
    pulse := PU_COMMIT;
  end;
  if !tx then tend := false; end;
  if !tend | !EffTx() then tendwait := false; end;
  if !tx then suspwait := false; end;
  if !suspended then fencewait := false; end;

  if !progress & !L2CanAct() & !Quiet() then
    error "no stage can advance";
  end;
end;

-- CORE
ruleset l: LineId; t: boolean do
  rule "core load"
    LOADS & !suspended & !ldin.valid & ltt.st = LT_FREE & !lp[1].valid & !lp[2].valid & !lp[3].valid
    & t = EffTx()
  ==>
  begin
    ldin.valid := true;
    ldin.line := l;
    ldin.txn := t;
    ltt.st := LT_PIPE;
    ltt.txn := t;
  end;
end;

-- A suspended store is a plain store sent inside a transaction while suspended.
ruleset l: LineId; t: boolean; u: boolean do
  rule "core store"
    !stin.valid & (t -> (EffTx() & !tend & !suspended)) & (u -> (!t & EffTx() & suspended))
    & ((EffTx() & suspended) -> u) & (!MIXED -> (t | u) = EffTx())
    & (MERGES > 1 | exists i: SIdx do !smb[i].valid end)
  ==>
  begin
    stin.valid := true;
    stin.far := false;
    stin.line := l;
    stin.txn := t;
    stin.susp := u;
  end;
end;

ruleset t: boolean; u: boolean do
  rule "core store to another set"
    FAR & !stin.valid & (t -> (FARTXN & EffTx() & !tend & !suspended))
    & (u -> (!t & EffTx() & suspended)) & ((EffTx() & suspended) -> u) & (!MIXED -> (t | u) = EffTx())
    & (MERGES > 1 | exists i: SIdx do !smb[i].valid end)
  ==>
  begin
    stin.valid := true;
    stin.far := true;
    stin.txn := t;
    stin.susp := u;
  end;
end;

ruleset l: LineId do
  rule "prefetch"
    PREFETCH & Find(l) = WAYS & FindMshr(l) = MSHRS
    & !WbLine(l) & !(fb.st != FB_FREE & fb.line = l)
    & exists i: MIdx do !mshr[i].valid end
  ==>
  var mi: MOpt;
  begin
    mi := MSHRS;
    for i: MIdx do
      if mi = MSHRS & !mshr[i].valid then mi := i; end;
    end;
    mshr[mi].valid := true;
    mshr[mi].line := l;
    mshr[mi].kind := MK_PF;
    mshr[mi].granted := false;
          mshr[mi].up := UP_NONE;
  end;
end;

rule "core retire"
  !retire & (ltt.st = LT_EXEC | ltt.st = LT_NOTICED)
==>
begin
  retire := true;
end;

rule "core squash"
  !retire & (ltt.st = LT_EXEC | ltt.st = LT_NOTICED)
==>
begin
  FreeLtt();
end;

rule "tbegin"
  !tx & pulse = PU_NONE & ltt.st = LT_FREE & !ldin.valid & !stin.valid
==>
begin
  tx := true;
end;

rule "tend"
  tx & pulse = PU_NONE & !tend & !suspended & ltt.st = LT_FREE & !ldin.valid & !retire & !stin.valid
==>
begin
  tend := true;
end;

rule "tsuspend"
  SUSP & tx & pulse = PU_NONE & !tend & !suspended
==>
begin
  suspended := true;
end;

-- The core resumes only after a fence on an idle store buffer.
rule "tresume"
  suspended & pulse = PU_NONE & !stin.valid & (forall i: SIdx do !smb[i].valid end)
==>
begin
  suspended := false;
  fencewait := false;
end;

rule "tabort"
  tx & pulse = PU_NONE & !tend
==>
begin
  pulse := PU_ABORT;
  AbortStores();
end;

-- L2 AND PEER
ruleset l: LineId; o: PeerOp do
  rule "peer request"
    !snq.valid & !sout[l] & !gw[l]
    & (o = PO_READ -> dir[l] = DIR_O) & (o != PO_READ -> dir[l] != DIR_I)
    & (o = PO_EVICT -> L2EVICT) & (o != PO_EVICT -> PEER)
  ==>
  begin
    snq.valid := true;
    snq.line := l;
    snq.op := o;
    if o = PO_READ then snq.kind := SK_SNP_SH; else snq.kind := SK_SNP_INV; end;
    sout[l] := true;
  end;

  rule "peer write to a line not listed"
    PEER & o = PO_WRITE & dir[l] = DIR_I & !sout[l] & !gw[l]
  ==>
  begin
    Serialize(l, false);
    mem[l] := V_CUR;
  end;
end;

-- The line of another set is lost to a snoop of that set, and granted again.
-- A snoop of a W line aborts, and the abort pulse then invalidates the line.
rule "far line lost"
  farown & !(exists k: SStage do sp[k].valid & sp[k].far & k <= 5 end)
  & !(farw & pulse = PU_ABORT)
==>
begin
  if farw & pulse = PU_NONE then
    pulse := PU_ABORT;
    tend := false;
    AbortStores();
  else
    farown := false;
    fardirty := false;
    farw := false;
  end;
end;

rule "far line granted"
  !farown & exists i: SIdx do smb[i].valid & smb[i].far end
==>
begin
  farown := true;
  fardirty := false;
end;

ruleset i: MIdx; g: boolean do
  rule "L2 grant"
    mshr[i].valid & !mshr[i].granted & credits > 0
    & !sout[mshr[i].line] & !gw[mshr[i].line]
    & !(exists w: WIdx do wb[w].valid & !wb[w].far & wb[w].line = mshr[i].line end)
    & (g -> (mshr[i].kind != MK_RU & mshr[i].kind != MK_UPG))
    & (mshr[i].kind = MK_UPG -> dir[mshr[i].line] != DIR_S)
  ==>
  begin
    if mem[mshr[i].line] != V_CUR then error "L2 grants an old value" end;
    credits := 0;
    mshr[i].granted := true;
    gw[mshr[i].line] := true;
    if g then dir[mshr[i].line] := DIR_S; else dir[mshr[i].line] := DIR_O; end;
    if fb.st != FB_FREE then error "response without a fill buffer slot" end;
    fb.st := FB_FILL;
    fb.line := mshr[i].line;
    fb.kind := mshr[i].kind;
    if g then fb.g := MS; else fb.g := ME; end;
    fb.v := mem[mshr[i].line];
    fb.beats := 0;
    fb.hasvic := false;
  end;
end;

ruleset i: MIdx do
  rule "L2 dataless Upgrade grant"
    mshr[i].valid & !mshr[i].granted & mshr[i].kind = MK_UPG & dir[mshr[i].line] = DIR_S
    & !sout[mshr[i].line] & !gw[mshr[i].line]
    & !(exists w: WIdx do wb[w].valid & !wb[w].far & wb[w].line = mshr[i].line end)
  ==>
  begin
    mshr[i].granted := true;
    mshr[i].up := UP_INST;
    gw[mshr[i].line] := true;
    dir[mshr[i].line] := DIR_O;
  end;

  rule "RDAT beat"
    mshr[i].valid & mshr[i].granted & mshr[i].up = UP_NONE & fb.st = FB_FILL & fb.beats < 2
  ==>
  begin
    if fb.line != mshr[i].line then error "beat without a fill buffer slot" end;
    fb.beats := fb.beats + 1;
    if fb.beats = 2 then
      -- the MSHR frees at its last beat
      undefine mshr[i];
      mshr[i].valid := false;
      fb.st := FB_FULL;
    end;
  end;
end;

ruleset i: WIdx do
  rule "L2 write"
    wb[i].valid & (wb[i].far | (!sout[wb[i].line] & !gw[wb[i].line]))
  ==>
  begin
    -- taken only from the owner, otherwise dropped and still acknowledged
    if !wb[i].far then
      if dir[wb[i].line] = DIR_O then
        mem[wb[i].line] := wb[i].v;
        if !wb[i].wc then
          if wb[i].v != V_CUR then error "writeback taken with an old value" end;
          if wb[i].keep then dir[wb[i].line] := DIR_S; else dir[wb[i].line] := DIR_I; end;
        end;
      end;
    end;
    undefine wb[i];
    wb[i].valid := false;
  end;
end;

-- PROPERTIES
invariant "the L2 lists every holder and the owner"
  forall i: Way do
    (EffSt(i) != MI -> dir[way[i].tag] != DIR_I)
    & ((EffSt(i) = ME | EffSt(i) = MM) -> dir[way[i].tag] = DIR_O)
  end;

invariant "every non-speculative copy holds the latest value"
  forall i: Way do
    (way[i].st != MI & !way[i].w) -> way[i].v = V_CUR
  end;

invariant "the L2 copy is current when this L1 does not own the line"
  forall l: LineId do
    dir[l] != DIR_O -> mem[l] = V_CUR
  end;

invariant "W lines are owned"
  forall i: Way do
    way[i].w -> (way[i].st = ME | way[i].st = MM)
  end
  & (farw -> farown);

invariant "prefetched lines stay outside the read set and the signature"
  forall i: Way do
    (way[i].st != MI & way[i].p) -> (!way[i].r & !way[i].w & !sig[way[i].tag])
  end;

invariant "a present line that hits the signature is in the read set"
  forall i: Way do
    (EffSt(i) != MI & EffSig(way[i].tag)) -> (EffR(i) | EffW(i))
  end;

invariant "no transactional state outside a transaction"
  (!tx & pulse = PU_NONE) ->
    ((forall i: Way do !way[i].r & !way[i].w end) & (forall l: LineId do !sig[l] end) & !farw)

-- COVERS
-- Each cover holds at once in a cut that leaves its case out, and must be reached otherwise
function SuspOnW(): boolean;
begin
  for k: 2..6 do
    if sp[k].valid & sp[k].kind = SK_DRAIN then
      if sp[k].susp & sp[k].res = RS_RETRY_W then return true; end;
    end;
  end;
  return false;
end;

cover "two clean-before-writes hold reservations"
  !FAR | !FARTXN | WBS < 2 | Reserved() = 2;

cover "a suspended drain meets a W line"
  !SUSP | SuspOnW();

cover "an install holds a snoop of its set"
  LINES < 2 | (!PEER & !L2EVICT) | (hold & snq.valid);

