-- Cycle model of one set: S and M pipes, a load pipe, store drains, commit and abort

const
  LINES: 2;                             -- lines of the modelled set
  WAYS: 1;
  MSHRS: 2;
  FBS: 1;                               -- fill buffer slots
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
  REPAIR: false;                        -- one tag repair of the modelled set in a run
  RHOLDAGE: 6;                          -- waits of a repair before the one that holds snoops
  RWAIT: 13;                            -- waits of a repair at the head, in this model's timing
  MREPAIR: 18;                          -- more waits of an install in a pass that meets the repair
  HREPAIR: 5;                           -- more cycles of a snoop hold that meets the repair
  THREADS: 2;                           -- core threads
  LOADERS: 2;                           -- threads that issue loads, thread 0 first
  STORES: true;                         -- core stores
  STORE0: true;                         -- thread 0 stores as well, with two threads
  TXN0: true;                           -- thread 0 runs transactions
  PLAIN1: true;                         -- thread 1 sends plain and suspended stores, with two threads
  TRACKPLAIN: false;                    -- plain loads are tracked to their retire, across a TBEGIN
  SENDBACK: false;                      -- C1 can send a woken replay back to wait for its slot

type
  Thr: 0..THREADS-1;
  LineId: scalarset(LINES);
  Way: 0..WAYS-1;
  WayOpt: 0..WAYS;                      -- WAYS means none
  MIdx: 0..MSHRS-1;
  MOpt: 0..MSHRS;                       -- MSHRS means none
  FIdx: 0..FBS-1;
  FOpt: 0..FBS;                         -- FBS means none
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
  LttState: enum { LT_FREE, LT_PIPE, LT_WAIT, LT_EXEC, LT_NOTICED,
                    LT_ACK_WAIT, LT_RETRY };     -- ACK_WAIT: lost line, slot not yet freed
  SlotState: enum { FB_FREE, FB_FILL, FB_FULL, FB_INSTALL, FB_REPLAY, FB_ACK };
  PeerOp: enum { PO_READ, PO_WRITE, PO_EVICT };
  ThrSet: array[Thr] of boolean;
  Event: enum { EV_SIB_W, EV_SIB_R, EV_SIB_NOTICE, EV_WINDOW, EV_WINDOW_RPL, EV_RPL, EV_REQ, EV_STALE,
                EV_RETIRE_FIRST, EV_SNOOP_BOTH, EV_PULSES, EV_DECLINE, EV_MERGE_PAST, EV_STORE_TAKES_W,
                EV_NONSPEC_TAKES_W, EV_SUSP_PLAIN_W, EV_TOKEN_RETRY, EV_ABORT_NOTICE, EV_SENT_BACK,
                EV_OWED, EV_ACK_WAIT, EV_ACK_MISS };

  WayState: record
    tag: LineId;                        -- undefined while invalid
    st: Mesi;
    r: array[Thr] of boolean;
    w: boolean;
    own: Thr;                           -- W owner, undefined while W is clear
    p: boolean;
    v: Val;
  end;

  -- snoops use S1 to S3, drains S1 to S6
  SOp: record
    valid: boolean;
    kind: SKind;
    th: Thr;                            -- thread of a drain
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
    loss: boolean;                      -- a write that the other thread sees as a loss of the line
  end;

  Entry: record
    valid: boolean;
    th: Thr;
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
    sighit: array[Thr] of boolean;
    inplace: boolean;
    vic: WayOpt;
    upg: boolean;                       -- dataless Upgrade install
    mi: MIdx;
    slot: FIdx;                         -- fill buffer slot of a fill, undefined for an Upgrade
    aged: boolean;                      -- waited HOLDAGE + 1 cycles at M0 in an earlier pass
  end;

  LoadStage: record
    valid: boolean;
    th: Thr;
    line: LineId;
    txn: boolean;
    nonspec: boolean;
    rpl: boolean;                       -- REPLAY with RPL_TXN
    req: boolean;                       -- abort request to the W owner, raised in C3
    rown: Thr;
    repoch: boolean;                    -- owner's epoch read with the line state
    sibspec: boolean;                   -- data of the other thread's transactional write
    replay: boolean;                    -- wake-up of the LTT entry
    back: boolean;                      -- C1 sends the wake-up back (busy bank and the like)
    retry: boolean;                     -- table retry after its slot's acknowledgement
    hit: boolean;
    way: Way;
    v: Val;
    noticed: boolean;
  end;

  Mshr: record
    valid: boolean;
    th: Thr;                            -- thread of the allocating request
    line: LineId;
    kind: MKind;
    granted: boolean;
    up: UpgPhase;                       -- dataless grant, from install to acknowledgement
    installed: boolean;
  end;

var
  way: array[Way] of WayState;
  tx: array[Thr] of boolean;
  pulse: array[Thr] of Pulse;
  sig: array[Thr] of array[LineId] of boolean;
  tend: array[Thr] of boolean;          -- outermost TEND waiting to commit
  suspended: array[Thr] of boolean;     -- TSUSPEND up to TRESUME or the abort
  rs: array[Thr] of array[LineId] of boolean;  -- retired reads of the transaction, ghost
  tepoch: array[Thr] of boolean;        -- toggles at each TBEGIN, with two threads only

  -- S pipe, S0 is the arbitration of the queued requests below
  sp: array[SStage] of SOp;
  snq: record valid: boolean; kind: SKind; line: LineId; op: PeerOp; end;
  halt: boolean;                        -- halt_q
  haltepoch: boolean;                   -- undefined while halt is clear
  tendwait: array[Thr] of boolean;      -- ghost, a plain drain met W under a waiting TEND
  suspwait: array[Thr] of boolean;      -- ghost, a suspended drain met W in this transaction
  fencewait: array[Thr] of boolean;     -- ghost, a plain drain met W while suspended

  -- M pipe and the fill buffer slots it installs from
  mop: MOp;
  installing: boolean;                  -- between eviction point and install
  mark: boolean;                        -- S0 takes no drain of the set
  hold: boolean;                        -- S0 takes no snoop of the set
  mage: 0..MWAIT+MREPAIR;               -- waits of the install at M0 in this pass
  hwait: 0..HOLDMAX+HREPAIR;            -- ghost, cycles in a row with the hold set
  imark: boolean;                       -- the install's own mark, kept while the repair marks
  mrep: boolean;                        -- ghost, the install's pass has met the repair
  hrep: boolean;                        -- ghost, the hold run has met the repair

  -- tag repair, from its first cycle at the head of the queue to its tag write
  rep: record
    valid: boolean;
    stage: 0..5;                        -- 0 waits, 1 holds the slot in M0, 2 to 5 are M1 to M4
  end;
  repleft: boolean;                     -- the run's repair is still to come
  rage: 0..RWAIT;                       -- waits of the repair at the head
  rhold: boolean;                       -- the repair's hold, which also closes M0
  fb: array[FIdx] of record
    st: SlotState;
    th: Thr;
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
  credits: 0..FBS;                      -- RDAT, one credit per whole response

  -- load pipe C1..C3 and a tracking entry per thread
  lp: array[1..3] of LoadStage;
  ltt: array[Thr] of record
    st: LttState; line: LineId; txn: boolean; nonspec: boolean; way: Way; v: Val;
  end;
  ldin: record valid: boolean; th: Thr; line: LineId; txn: boolean; nonspec: boolean; end;
  retire: array[Thr] of boolean;

  -- store merge buffer
  smb: array[SIdx] of Entry;
  head: SIdx;
  send: SIdx;
  stin: record valid: boolean; th: Thr; far: boolean; line: LineId; txn: boolean; susp: boolean; end;
  farown: boolean;                      -- line of another set held in E or M
  fardirty: boolean;                    -- that line is M
  farw: boolean;                        -- that line is W
  farwo: Thr;                           -- its W owner, undefined while W is clear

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
-- Each thread has its own pulse, which applies to its own bits only.
function EffTx(t: Thr): boolean;
begin
  return tx[t] & pulse[t] = PU_NONE;
end;

function WPulse(i: Way): Pulse;
begin
  if way[i].st = MI | !way[i].w then return PU_NONE; end;
  return pulse[way[i].own];
end;

function EffSt(i: Way): Mesi;
begin
  if WPulse(i) = PU_ABORT then return MI; end;
  if WPulse(i) = PU_COMMIT then return MM; end;
  return way[i].st;
end;

function EffR(i: Way; t: Thr): boolean;
begin
  return way[i].st != MI & way[i].r[t] & pulse[t] = PU_NONE;
end;

function EffAnyR(i: Way): boolean;
begin
  return exists t: Thr do EffR(i, t) end;
end;

function EffW(i: Way): boolean;
begin
  return way[i].st != MI & way[i].w & WPulse(i) = PU_NONE;
end;

function EffWOf(i: Way; t: Thr): boolean;
begin
  if !EffW(i) then return false; end;
  return way[i].own = t;
end;

-- Data of a W line under a pending commit is the committed value.
function EffV(i: Way): Val;
begin
  if WPulse(i) = PU_COMMIT then return V_CUR; end;
  return way[i].v;
end;

function EffSig(t: Thr; l: LineId): boolean;
begin
  return sig[t][l] & pulse[t] = PU_NONE;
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

function Peer(): ThrSet;
var s: ThrSet;
begin
  for t: Thr do s[t] := false; end;
  return s;
end;

function Only(w: Thr): ThrSet;
var s: ThrSet;
begin
  for t: Thr do s[t] := t = w; end;
  return s;
end;

-- A peer write, or a store or commit of a thread of this L1 (writer), is
-- serialized. Loads of the writing thread are ordered against its stores by
-- forwarding.
procedure Serialize(l: LineId; writer: ThrSet);
var peer: boolean;
begin
  peer := forall t: Thr do !writer[t] end;
  for t: Thr do
    if peer & EffTx(t) then
      if rs[t][l] then error "peer write serialized after a retired read of the transaction" end;
      if EffSig(t, l) then error "peer write serialized while the line is in the signature" end;
      for i: Way do
        if EffR(i, t) then
          if way[i].tag = l then error "peer write serialized while the line is R" end;
        end;
      end;
    elsif !writer[t] & EffTx(t) then
      if rs[t][l] then error "other thread's write serialized after a retired read" end;
      if EffSig(t, l) then error "other thread's write serialized while the line is in the signature" end;
      for i: Way do
        if EffR(i, t) then
          if way[i].tag = l then error "other thread's write serialized while the line is R" end;
        end;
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
  for s: FIdx do
    if fb[s].st != FB_FREE then
      if fb[s].line = l then Age(fb[s].v); end;
    end;
  end;
  for k: 1..3 do
    if lp[k].valid then
      if lp[k].line = l & !writer[lp[k].th] then Age(lp[k].v); end;
    end;
  end;
  for t: Thr do
    if ltt[t].st = LT_EXEC | ltt[t].st = LT_NOTICED then
      if ltt[t].line = l & !writer[t] then Age(ltt[t].v); end;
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
  for t: Thr do way[i].r[t] := false; end;
  way[i].w := false;
  way[i].p := false;
end;

-- A line that thread t loses notices its executed loads and its loads in C1..C3.
procedure NoticeThread(l: LineId; t: Thr);
begin
  if ltt[t].st = LT_EXEC then
    if ltt[t].line = l then ltt[t].st := LT_NOTICED; end;
  end;
  for k: 1..3 do
    if lp[k].valid then
      if lp[k].line = l & lp[k].th = t then lp[k].noticed := true; end;
    end;
  end;
end;

procedure Notice(l: LineId);
begin
  for t: Thr do NoticeThread(l, t); end;
end;

procedure ApplyPulse(t: Thr);
begin
  for i: Way do
    if way[i].st != MI then
      if way[i].w & way[i].own = t then
        if pulse[t] = PU_ABORT then
          Notice(way[i].tag);
          InvalidateWay(i);
        else
          way[i].st := MM;
          way[i].v := V_CUR;
          way[i].w := false;
          undefine way[i].own;
        end;
      end;
    end;
    if way[i].st != MI then
      way[i].r[t] := false;
    end;
  end;
  if farw & farwo = t then
    if pulse[t] = PU_ABORT then
      farown := false;
      fardirty := false;
    else
      fardirty := true;
    end;
    farw := false;
    undefine farwo;
  end;
  for l: LineId do sig[t][l] := false; rs[t][l] := false; end;
  tx[t] := false;
  suspended[t] := false;
  pulse[t] := PU_NONE;
end;

procedure FreeLtt(t: Thr);
begin
  undefine ltt[t];
  ltt[t].st := LT_FREE;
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
  if sp[k].txn & !EffTx(sp[k].th) then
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

-- The entry that the store on the port must merge into: the youngest entry of its
-- thread, live, on its line with its flags, neither in flight nor offered, with room.
-- The other thread's entries do not count.
function MergeOpen(j: SIdx; offered: boolean): boolean;
begin
  if !stin.valid | !smb[j].valid then return false; end;
  if smb[j].th != stin.th | smb[j].far != stin.far then return false; end;
  if !stin.far then
    if smb[j].line != stin.line then return false; end;
  end;
  for k: SIdx do
    if smb[k].valid then
      if smb[k].th = stin.th & Pos(k) > Pos(j) then return false; end;
    end;
  end;
  return smb[j].txn = stin.txn & smb[j].susp = stin.susp & !smb[j].dead & !smb[j].draining
         & !offered & smb[j].stores < MERGES;
end;

-- A transactional entry of the thread that can still write, or a dead one in
-- flight, holds its TEND.
function TxnBusy(t: Thr): boolean;
begin
  for i: SIdx do
    if smb[i].valid & smb[i].txn & smb[i].th = t then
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

-- TSO: every older store of the thread is written, or dropped with its
-- aborted transaction.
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
function FarPulse(): Pulse;
begin
  if !farw then return PU_NONE; end;
  return pulse[farwo];
end;

function FarOwned(): boolean;
begin
  return farown & FarPulse() != PU_ABORT;
end;

function FarW(): boolean;
begin
  return farown & farw & FarPulse() = PU_NONE;
end;

function FarWOf(t: Thr): boolean;
begin
  if !FarW() then return false; end;
  return farwo = t;
end;

function FarDirty(): boolean;
begin
  return farown & (fardirty | FarPulse() = PU_COMMIT);
end;

-- A load of thread t in C1 on line l is in the window of another thread's
-- drain, from that drain's S1 to the cycle after its write. With txn set, only
-- transactional drains count.
function InWindow(op: SOp; l: LineId; t: Thr; txn: boolean): boolean;
begin
  if !op.valid | op.kind != SK_DRAIN then return false; end;
  if op.far | !op.loss | op.th = t | (txn & !op.txn) then return false; end;
  return op.line = l;
end;

function SiblingWindow(l: LineId; t: Thr; s6: SOp; txn: boolean): boolean;
begin
  for k: 2..6 do
    if InWindow(sp[k], l, t, txn) then return true; end;
  end;
  return InWindow(s6, l, t, txn);
end;

-- In the cycle of another thread's transactional write (S5), a load of the line
-- reads the state from before it in C1, and the new data in C2.
function SiblingWrite(l: LineId; t: Thr): boolean;
begin
  if !sp[6].valid | sp[6].kind != SK_DRAIN then return false; end;
  if sp[6].far | !sp[6].txn | sp[6].th = t then return false; end;
  if sp[6].res != RS_WRITE & sp[6].res != RS_CLEAN then return false; end;
  return sp[6].line = l;
end;

function HoldsW(l: LineId; t: Thr): boolean;
var h: WayOpt;
begin
  h := Find(l);
  if h = WAYS then return false; end;
  return EffWOf(h, t);
end;

-- raw state: way i holds line l in W of thread t
function ReadsW(i: Way; l: LineId; t: Thr): boolean;
begin
  if way[i].st = MI | !way[i].w then return false; end;
  return way[i].tag = l & way[i].own = t;
end;

-- another thread's entry still waits for the fill in the slot
function OtherWaiting(l: LineId; t: Thr): boolean;
begin
  return exists u: Thr do u != t & ltt[u].st = LT_WAIT & ltt[u].line = l end;
end;

-- FILL BUFFER SLOTS, at most one a line
function InSlot(l: LineId): boolean;
begin
  return exists s: FIdx do fb[s].st != FB_FREE & fb[s].line = l end;
end;

function Woken(l: LineId): boolean;
begin
  return exists s: FIdx do fb[s].st = FB_REPLAY & fb[s].line = l end;
end;

function Waits(l: LineId): boolean;
begin
  return exists t: Thr do ltt[t].st = LT_WAIT & ltt[t].line = l end;
end;

-- A victim notice leaves with its slot's acknowledgement, and no request for its line may go
-- before it. With one slot the next grant needs that slot's credit, so the notice always
-- leaves first, and the wait is modelled only with two slots.
function NoticeWait(l: LineId): boolean;
begin
  if FBS < 2 then return false; end;
  return exists s: FIdx do fb[s].st != FB_FREE & fb[s].hasvic & fb[s].vic = l end;
end;

-- installed, and its fill acknowledgement not yet sent
function Owed(l: LineId): boolean;
begin
  return exists s: FIdx do
    (fb[s].st = FB_REPLAY | fb[s].st = FB_ACK) & fb[s].line = l & fb[s].installed
  end;
end;

-- A woken replay of thread t has passed C1 and gives up its hold on the slot of line l.
procedure Release(l: LineId; t: Thr);
begin
  for s: FIdx do
    if fb[s].st = FB_REPLAY then
      if fb[s].line = l & !OtherWaiting(l, t) then fb[s].st := FB_ACK; end;
    end;
  end;
end;

function NonspecWaits(l: LineId): boolean;
begin
  for t: Thr do
    if ltt[t].st = LT_WAIT & ltt[t].nonspec then
      if ltt[t].line = l then return true; end;
    end;
  end;
  return false;
end;

-- The M pipe holds the modelled set in M1 to M4
function MBusy(): boolean;
begin
  return (mop.valid & mop.stage >= 1) | (rep.valid & rep.stage >= 2);
end;

function LoadsIdle(): boolean;
begin
  return !lp[1].valid & !lp[2].valid & !lp[3].valid & !ldin.valid
       & (forall t: Thr do
            !retire[t] & ltt[t].st != LT_PIPE & ltt[t].st != LT_WAIT & ltt[t].st != LT_ACK_WAIT
            & ltt[t].st != LT_RETRY
          end);
end;

function Quiet(): boolean;
begin
  return !snq.valid & !mop.valid & !rep.valid & (forall s: FIdx do fb[s].st = FB_FREE end) & LoadsIdle()
       & WbFree() = WBS & !stin.valid
       & (forall t: Thr do !tend[t] & pulse[t] = PU_NONE end)
       & (forall i: MIdx do !mshr[i].valid end)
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
      if mshr[i].granted & mshr[i].up = UP_NONE then return true; end;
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
  for t: Thr do
    tx[t] := false;
    pulse[t] := PU_NONE;
    tend[t] := false;
    suspended[t] := false;
    tepoch[t] := false;
    tendwait[t] := false;
    suspwait[t] := false;
    fencewait[t] := false;
    FreeLtt(t);
    retire[t] := false;
    for l: LineId do
      sig[t][l] := false;
      rs[t][l] := false;
    end;
  end;
  for l: LineId do
    dir[l] := DIR_I;
    mem[l] := V_CUR;
    sout[l] := false;
    gw[l] := false;
  end;
  for k: SStage do ClearS(k); end;
  halt := false;
  undefine haltepoch;
  undefine snq; snq.valid := false;
  undefine mop; mop.valid := false;
  installing := false;
  mark := false;
  hold := false;
  mage := 0;
  hwait := 0;
  imark := false;
  mrep := false;
  hrep := false;
  undefine rep; rep.valid := false;
  repleft := REPAIR;
  rage := 0;
  rhold := false;
  for s: FIdx do undefine fb[s]; fb[s].st := FB_FREE; end;
  credits := FBS;
  for k: 1..3 do ClearStage(k); end;
  undefine ldin; ldin.valid := false;
  for i: SIdx do ClearEntry(i); end;
  head := 0;
  send := 0;
  undefine stin; stin.valid := false;
  farown := true;
  fardirty := false;
  farw := false;
  undefine farwo;
  for i: MIdx do undefine mshr[i]; mshr[i].valid := false; end;
  for i: WIdx do undefine wb[i]; wb[i].valid := false; end;
end;

-- Every transactional entry of the thread is dead from the cycle after the
-- abort decision.
procedure AbortStores(t: Thr);
begin
  for i: SIdx do
    if smb[i].valid then
      if smb[i].txn & smb[i].th = t then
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
var abortnow: array[Thr] of boolean;
var commitnow: array[Thr] of boolean;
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
var sl: FOpt;
var rsp_shared: boolean;
var rsp_data: boolean;
var rsp_v: Val;
var token: boolean;
var waited: boolean;
var swait: boolean;
var slot: boolean;
var mhold: boolean;
var repnow: boolean;
var ask: boolean;
var rmarknew: boolean;
var rholdnew: boolean;
var imarknew: boolean;
var found: boolean;
var slotdone: boolean;
var s6: SOp;
var ld: Thr;
var nhit: 0..THREADS;
var seen: array[Event] of boolean;      -- events for the covers
begin
  progress := false;
  for v: Event do seen[v] := false; end;
  for t: Thr do
    abortnow[t] := false;
    commitnow[t] := false;
  end;

  -- ALLOCATION TOKEN: M2 takes it for a dirty victim that owes no fill acknowledgement, while
  -- no drain in S2 to S6 holds a reservation, and a clean-before-write deciding in S1 in the
  -- same cycle then retries.
  token := false;
  if mop.valid & mop.stage = 2 & !mop.upg & !mop.inplace then
    if EffSt(mop.vic) = MM & !EffW(mop.vic) & WbFree() > 0 & Reserved() = 0 then
      token := !Owed(way[mop.vic].tag);
    end;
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

  -- REPAIR SLOT: S0 and M0 take nothing else
  repnow := rep.valid;
  slot := rep.valid & rep.stage = 1;
  mhold := mop.valid & mop.stage >= 1 & mop.stage <= 3;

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

  -- STORE INPUT: merge only into the thread's youngest live entry, neither in flight nor
  -- offered, even when the other thread has younger entries
  if stin.valid then
    count := 0;
    found := false;
    for i: SIdx do
      if smb[i].valid then
        count := count + 1;
        if smb[i].th = stin.th then
          if !found then
            e := i;
            found := true;
          elsif Pos(i) > Pos(e) then
            e := i;
          end;
        end;
      end;
    end;
    same := false;
    if found then
      if smb[e].far & stin.far then same := true; end;
      if !smb[e].far & !stin.far then same := smb[e].line = stin.line; end;
      -- a store of a new transaction must not merge into a dead entry of the old one
      same := same & smb[e].txn = stin.txn & smb[e].susp = stin.susp & !smb[e].dead & !smb[e].draining
              & !(offer & e = send) & smb[e].stores < MERGES;
    end;

    -- the port's merge rule, checked apart from the choice above
    for j: SIdx do
      if same & j = e then
        if !MergeOpen(j, offer & j = send) then error "a store merged into an entry that is not open" end;
        for k: SIdx do
          if smb[k].valid then
            if smb[k].th != stin.th & Pos(k) > Pos(j) then seen[EV_MERGE_PAST] := true; end;
          end;
        end;
      elsif MergeOpen(j, offer & j = send) then
        error "a store passes over an open entry of its own thread";
      end;
    end;

    if same then
      progress := true;
      smb[e].stores := smb[e].stores + 1;
      if stin.txn & !EffTx(stin.th) then smb[e].aborted := smb[e].aborted + 1; end;
      for j: SIdx do
        if j != e & smb[j].valid & smb[j].th = stin.th then smb[e].after[j] := true; end;
      end;
      undefine stin;
      stin.valid := false;
    elsif count < SMBS then
      progress := true;
      e := (head + count) % SMBS;
      smb[e].valid := true;
      smb[e].th := stin.th;
      smb[e].far := stin.far;
      if !stin.far then smb[e].line := stin.line; end;
      smb[e].txn := stin.txn;
      smb[e].susp := stin.susp;
      smb[e].dead := stin.txn & !EffTx(stin.th);
      smb[e].draining := false;
      smb[e].stores := 1;
      if smb[e].dead then smb[e].aborted := 1; else smb[e].aborted := 0; end;
      -- store order is checked within each thread
      for j: SIdx do
        smb[e].after[j] := j != e & smb[j].valid & smb[j].th = stin.th;
      end;
      undefine stin;
      stin.valid := false;
    end;
  end;

  -- RETIRE, ordered before the snoop check and the other thread's drain check of the same cycle
  for t: Thr do
    if retire[t] then
      progress := true;
      retire[t] := false;
      if ltt[t].st = LT_NOTICED then
        if EffTx(t) & ltt[t].txn then abortnow[t] := true; end;
        FreeLtt(t);
      elsif ltt[t].st = LT_EXEC then
        -- Raw state, because a retire in the cycle of an abort pulse is ordered before it.
        if way[ltt[t].way].st = MI then error "retire to a lost line without notice" end;
        if way[ltt[t].way].tag != ltt[t].line then error "retire to a lost line without notice" end;
        if ltt[t].txn & EffTx(t) then
          if ltt[t].v = V_OLD then error "retired transactional read is not current" end;
          if EffSt(ltt[t].way) = MI then error "retire to a lost line without notice" end;
          if EffW(ltt[t].way) & !EffWOf(ltt[t].way, t) then
            error "retire sets R on the other thread's W line";
          end;
          way[ltt[t].way].r[t] := true;
          way[ltt[t].way].p := false;
          rs[t][ltt[t].line] := true;
          if sp[1].valid & sp[1].kind = SK_DRAIN then
            if !sp[1].far & sp[1].th != t & sp[1].line = ltt[t].line then seen[EV_RETIRE_FIRST] := true; end;
          end;
        end;
        FreeLtt(t);
      end;
    end;
  end;

  -- S PIPE S6: drain answer, WriteClean and token release
  rewound := false;
  s6 := sp[6];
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
          if sp[6].res = RS_RETRY_W & tend[sp[6].th] & EffTx(sp[6].th) then
            if tendwait[sp[6].th] then
              error "a TEND and a plain store on the write set wait for each other";
            end;
            tendwait[sp[6].th] := true;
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
          if FarW() & !FarWOf(sp[5].th) then error "a drain writes the other thread's W line" end;
          farw := true;
          farwo := sp[5].th;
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
          if EffW(hit) & !EffWOf(hit, sp[5].th) then error "a drain writes the other thread's W line" end;
          way[hit].v := V_SPEC;
          way[hit].w := true;
          way[hit].own := sp[5].th;
        else
          if EffW(hit) then error "plain store written into the write set" end;
          Serialize(sp[5].line, Only(sp[5].th));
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
        rsp_shared := sp[3].kind = SK_SNP_SH & exists t: Thr do EffTx(t) & EffSig(t, sp[3].line) end;
      end;

      -- L2 and peer
      sout[sp[3].line] := false;
      if rsp_data & dir[sp[3].line] = DIR_O then
        if rsp_v != V_CUR then error "snoop data taken by the L2 is not current" end;
        mem[sp[3].line] := rsp_v;
      end;
      if rsp_shared then dir[sp[3].line] := DIR_S; else dir[sp[3].line] := DIR_I; end;
      if sp[3].peer = PO_WRITE then
        Serialize(sp[3].line, Peer());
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
      alias th: sp[1].th do
      if sp[1].txn & !EffTx(th) then
        sp[1].res := RS_DROPPED;
      elsif halt & haltepoch = sp[1].epoch then
        sp[1].res := RS_CANCELLED;
      elsif sp[1].far then
        if !FarOwned() then
          sp[1].res := RS_NOT_OWNED;
        elsif FarW() & !FarWOf(th) then
          -- the other thread's W line: its owner aborts, and the drain is sent again
          sp[1].res := RS_RETRY;
          abortnow[farwo] := true;
        elsif !sp[1].txn & FarW() then
          sp[1].res := RS_RETRY_W;
          if sp[1].behind | sp[1].susp | suspended[th] then abortnow[th] := true; end;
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
        elsif EffW(hit) & !EffWOf(hit, th) then
          -- the other thread's W line: its owner aborts, and the drain is sent again
          sp[1].res := RS_RETRY;
          abortnow[way[hit].own] := true;
          seen[EV_SIB_W] := true;
        elsif !sp[1].txn & EffW(hit) then
          -- The live transactional entry behind would hold the TEND, and W would never clear.
          -- While the core is suspended, the commit needs a TRESUME that waits for this store.
          sp[1].res := RS_RETRY_W;
          if sp[1].behind | sp[1].susp | suspended[th] then abortnow[th] := true; end;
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

        -- a write is a loss of the line for the other thread: R aborts, loads get notices
        if sp[1].res = RS_WRITE | sp[1].res = RS_CLEAN then
          sp[1].loss := THREADS > 1;
          for t: Thr do
            if t != th then
              if EffTx(t) & EffR(hit, t) then
                abortnow[t] := true;
                seen[EV_SIB_R] := true;
              end;
              if ltt[t].st = LT_EXEC & ltt[t].line = sp[1].line then seen[EV_SIB_NOTICE] := true; end;
              NoticeThread(sp[1].line, t);
            end;
          end;
        end;
      end;

      if sp[1].res = RS_RETRY_W & sp[1].susp then
        if suspwait[th] then error "a suspended store waits on the write set" end;
        suspwait[th] := true;
      end;
      if sp[1].res = RS_RETRY_W & !sp[1].susp & suspended[th] then
        if fencewait[th] then error "a plain store ahead of TRESUME waits on the write set" end;
        fencewait[th] := true;
      end;
      if sp[1].res = RS_RETRY_W & !sp[1].susp & suspended[th] then seen[EV_SUSP_PLAIN_W] := true; end;
      if token & sp[1].far & sp[1].res = RS_RETRY & !WbFar() then seen[EV_TOKEN_RETRY] := true; end;
      end;

      if sp[1].res = RS_NOT_OWNED | sp[1].res = RS_RETRY | sp[1].res = RS_RETRY_W then
        halt := true;
        haltepoch := sp[1].epoch;
      elsif halt & haltepoch != sp[1].epoch then
        halt := false;
        undefine haltepoch;
      end;
    else
      -- each thread is checked on its own bits, and both can abort in this cycle
      hit := Find(sp[1].line);
      nhit := 0;
      for t: Thr do
        found := false;
        if EffTx(t) then
          if hit != WAYS then
            if EffWOf(hit, t) then found := true; end;
            if sp[1].kind = SK_SNP_INV & EffR(hit, t) then found := true; end;
          end;
          if sp[1].kind = SK_SNP_INV & EffSig(t, sp[1].line) then found := true; end;
        end;
        if found then
          abortnow[t] := true;
          nhit := nhit + 1;
        end;
      end;
      if nhit > 1 then seen[EV_SNOOP_BOTH] := true; end;

      -- an invalidating snoop gives its notices at its ordering point
      if sp[1].kind = SK_SNP_INV then Notice(sp[1].line); end;
    end;
  end;

  -- S PIPE S0: snoops first, then the offered entry, each after the same-set wait and outside
  -- the install's mark and hold
  s0 := false;
  undefine next;
  next.valid := false;
  if snq.valid & !setbusy & !MBusy() & !hold & !slot then
    s0 := true;
    next.valid := true;
    next.kind := snq.kind;
    next.loss := false;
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
      s0 := !farbusy & !slot;
    else
      s0 := !setbusy & !MBusy() & !mark & !slot;
    end;
    if s0 then
      if rewound then error "an offer is taken in the cycle of a rewind" end;
      next.valid := true;
      next.kind := SK_DRAIN;
      next.th := smb[e].th;
      next.loss := false;
      next.far := smb[e].far;
      if !smb[e].far then next.line := smb[e].line; end;
      next.txn := smb[e].txn;
      next.susp := smb[e].susp;
      next.dvalid := false;
      next.ent := e;
      next.epoch := false;
      next.stores := smb[e].stores;
      next.behind := false;
      -- only the thread's own entries behind hold its TEND
      for j: SIdx do
        if smb[j].valid & Pos(j) > Pos(e) then
          if smb[j].txn & !smb[j].dead & smb[j].th = smb[e].th then next.behind := true; end;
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

  -- M PIPE, a fill from the first full slot
  waited := false;
  swait := false;
  sl := FBS;
  if mop.valid then
    if !mop.upg then sl := mop.slot; end;
  else
    for s: FIdx do
      if sl = FBS & fb[s].st = FB_FULL then sl := s; end;
    end;
  end;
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
        way[m].tag := fb[sl].line;
        way[m].st := fb[sl].g;
        way[m].v := fb[sl].v;
        way[m].w := false;
        undefine way[m].own;
        for t: Thr do
          way[m].r[t] := (mop.sighit[t] | (mop.inplace & EffR(m, t))) & EffTx(t);
        end;
        way[m].p := fb[sl].kind = MK_PF & !(exists t: Thr do way[m].r[t] end);
        undefine mop;
        mop.valid := false;
        installing := false;
        fb[sl].installed := true;
        fb[sl].st := FB_REPLAY;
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
          -- capacity abort of the owner first, then the victim is chosen again
          progress := true;
          if way[m].own != fb[sl].th then
            if fb[sl].kind = MK_RU then
              seen[EV_STORE_TAKES_W] := true;
            elsif NonspecWaits(fb[sl].line) then
              seen[EV_NONSPEC_TAKES_W] := true;
            else
              error "a fill without a store or a nonspec load aborts the other thread";
            end;
          end;
          abortnow[way[m].own] := true;
          mop.stage := 1;
        elsif Owed(way[m].tag) then
          -- the victim's woken loads may still read it: release the set and retry from M0
          progress := true;
          seen[EV_OWED] := true;
          mop.stage := 0;
        elsif EffSt(m) = MM & !token then
          -- no buffer entry, or a clean-before-write holds a reservation: release the set and retry from M0
          progress := true;
          mop.stage := 0;
        else
          progress := true;
          for t: Thr do
            if EffR(m, t) then sig[t][way[m].tag] := true; end;
          end;
          if EffSt(m) = MM then
            if EffV(m) != V_CUR then error "writeback of old or speculative data" end;
            WbAlloc(way[m].tag, false, EffAnyR(m), EffV(m));
          elsif !EffAnyR(m) then
            -- no notice while the line's Upgrade is in flight: the grant settles the listing
            mi := FindMshr(way[m].tag);
            if mi = MSHRS then
              fb[sl].hasvic := true;
              fb[sl].vic := way[m].tag;
            elsif mshr[mi].kind != MK_UPG then
              fb[sl].hasvic := true;
              fb[sl].vic := way[m].tag;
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
        m := Find(fb[sl].line);
        mop.inplace := m != WAYS;
        for i: Way do
          if m = WAYS & EffSt(i) = MI then m := i; end;
        end;
        for i: Way do
          if m = WAYS & !EffAnyR(i) & !EffW(i) & way[i].p then m := i; end;
        end;
        for i: Way do
          if m = WAYS & !EffAnyR(i) & !EffW(i) then m := i; end;
        end;
        if m = WAYS & fb[sl].kind = MK_PF then
          -- a prefetch never takes an R or W way
          fb[sl].installed := false;
          fb[sl].keep := exists t: Thr do EffTx(t) & mop.sighit[t] end;
          fb[sl].st := FB_ACK;
          undefine mop;
          mop.valid := false;
        else
          for i: Way do
            if m = WAYS & !EffW(i) then m := i; end;
          end;
          for i: Way do
            if m = WAYS & EffWOf(i, fb[sl].th) then m := i; end;
          end;
          for i: Way do
            if m = WAYS then m := i; end;
          end;
          if m != WAYS & !mop.inplace & EffW(m) & !EffWOf(m, fb[sl].th) & fb[sl].kind = MK_RS
             & !(exists t: Thr do
                   ltt[t].st = LT_WAIT & ltt[t].nonspec & ltt[t].line = fb[sl].line
                 end) then
            -- a load fill takes the other thread's W way only for a nonspec load: declined,
            -- and its waiting loads replay
            for t: Thr do
              if ltt[t].st = LT_WAIT & ltt[t].line = fb[sl].line then FreeLtt(t); end;
            end;
            seen[EV_DECLINE] := true;
            fb[sl].installed := false;
            fb[sl].keep := exists t: Thr do EffTx(t) & mop.sighit[t] end;
            fb[sl].st := FB_ACK;
            undefine mop;
            mop.valid := false;
          else
            mop.vic := m;
            mop.stage := 2;
          end;
        end;
        end;
      case 0:
        -- set interlock, the S pipe first in a tie, and M0 closed for the repair
        if !sethold & !(s0 & !next.far) & !rhold & !slot & !(rep.valid & rep.stage >= 2) then
          progress := true;
          if !mop.upg then
            for t: Thr do mop.sighit[t] := EffSig(t, fb[sl].line); end;
          end;
          mop.aged := mop.aged | mage > HOLDAGE;
          mop.stage := 1;
        else
          waited := true;
          swait := sethold | (s0 & !next.far);
        end;
    end;
  elsif sl != FBS then
    progress := true;
    undefine mop;
    mop.valid := true;
    mop.stage := 0;
    mop.upg := false;
    mop.slot := sl;
    mop.aged := false;
    fb[sl].st := FB_INSTALL;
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

  -- TAG REPAIR: the head asks for the slot when the set is in neither the S0 pick, S1 to S5,
  -- the M0 pick nor M1 to M3. The slot is never lost here, because the model has no other set
  -- in the M pipe to stall M1.
  rmarknew := false;
  rholdnew := false;
  if rep.valid then
    switch rep.stage
      case 0:
        ask := !setbusy & !(s0 & !next.far) & !mhold & !(mop.valid & mop.stage = 1);
        if ask then
          progress := true;
          rep.stage := 1;
        end;
        rmarknew := rage >= 1;
        rholdnew := rmarknew & rage >= RHOLDAGE;
        if rage = RWAIT then error "a repair waits at the head beyond its bound" end;
        rage := rage + 1;
      case 5:
        progress := true;
        undefine rep;
        rep.valid := false;
      else
        progress := true;
        rep.stage := rep.stage + 1;
        rage := 0;
    end;
  end;

  -- INSTALL PRIORITY: the install marks its set after a wait on the S pipe and keeps the mark
  -- while it waits. The registers take effect in the next cycle, and a pass sent back by M2
  -- starts without them. While the repair has its mark, the registers carry the repair's, and
  -- the install, always of the same set here, keeps its hold.
  imarknew := waited & (swait | imark);
  imark := imarknew;
  rhold := rholdnew;
  if rmarknew then
    mark := true;
    hold := rholdnew | (imarknew & (mop.aged | mage >= HOLDAGE));
  else
    mark := imarknew;
    hold := imarknew & (mop.aged | mage >= HOLDAGE);
  end;
  if waited then
    if repnow then mrep := true; end;
    if mrep then
      if mage = MWAIT + MREPAIR then error "an install waits at M0 beyond its bound" end;
    else
      if mage = MWAIT then error "an install waits at M0 beyond its bound" end;
    end;
    mage := mage + 1;
  else
    mage := 0;
    mrep := false;
  end;
  if hold then
    if repnow then hrep := true; end;
    if hrep then
      if hwait = HOLDMAX + HREPAIR then error "snoops of a set are held beyond their bound" end;
    else
      if hwait = HOLDMAX then error "snoops of a set are held beyond their bound" end;
    end;
    hwait := hwait + 1;
  else
    hwait := 0;
    hrep := false;
  end;

  -- LOAD PIPE C3: response and tracking entry
  if lp[3].valid then
    progress := true;
    ld := lp[3].th;
    if lp[3].rpl then
      -- REPLAY with RPL_TXN. The abort request of a nonspec load is dropped when the owner's
      -- transaction has ended since C1.
      if lp[3].req then
        if tepoch[lp[3].rown] = lp[3].repoch then
          if EffTx(lp[3].rown) & !HoldsW(lp[3].line, lp[3].rown) then
            error "a load's abort request reaches a transaction without its W line";
          end;
          abortnow[lp[3].rown] := true;
          seen[EV_REQ] := true;
        else
          seen[EV_STALE] := true;
        end;
      end;
      FreeLtt(ld);
    elsif lp[3].hit then
      if lp[3].sibspec then error "a load returned the other thread's transactional data" end;
      if lp[3].txn & EffTx(ld) then
        ltt[ld].st := LT_EXEC;
        ltt[ld].line := lp[3].line;
        ltt[ld].txn := true;
        ltt[ld].way := lp[3].way;
        ltt[ld].v := lp[3].v;
        if lp[3].noticed then ltt[ld].st := LT_NOTICED; end;
      else
        -- a noticed plain load is replayed by the core
        if !lp[3].noticed & lp[3].v = V_OLD then error "plain load returned an old value" end;
        if TRACKPLAIN & !lp[3].txn & !lp[3].noticed then
          ltt[ld].st := LT_EXEC;
          ltt[ld].line := lp[3].line;
          ltt[ld].txn := false;
          ltt[ld].way := lp[3].way;
          ltt[ld].v := lp[3].v;
        else
          FreeLtt(ld);
        end;
      end;
    end;
    ClearStage(3);
  end;

  -- LOAD PIPE C2: data read, after a write of the same cycle
  if lp[2].valid then
    progress := true;
    if lp[2].hit & SiblingWrite(lp[2].line, lp[2].th) then
      lp[2].v := V_SPEC;
      lp[2].sibspec := true;
    end;
    lp[3] := lp[2];
    ClearStage(2);
  end;

  -- LOAD PIPE C1: tag compare on the effective state
  if lp[1].valid then
    progress := true;
    ld := lp[1].th;
    hit := Find(lp[1].line);
    lp[1].hit := false;
    if installing then
      -- set between eviction and install: replay
      if lp[1].replay then
        ltt[ld].st := LT_WAIT;
        ltt[ld].line := lp[1].line;
        ltt[ld].txn := lp[1].txn;
        ltt[ld].nonspec := lp[1].nonspec;
      else
        FreeLtt(ld);
      end;
      ClearStage(1);
    elsif hit != WAYS & ((EffW(hit) & !EffWOf(hit, ld)) | SiblingWindow(lp[1].line, ld, s6, true)) then
      -- The other thread's W line, or a line that its transactional drain will write or has
      -- just written. A hit there could read the new row in C2, before the state shows W.
      lp[1].rpl := true;
      if EffW(hit) & !EffWOf(hit, ld) then
        seen[EV_RPL] := true;
      else
        seen[EV_WINDOW_RPL] := true;
      end;
      if lp[1].nonspec & EffW(hit) & !EffWOf(hit, ld) then
        lp[1].req := true;
        lp[1].rown := way[hit].own;
        lp[1].repoch := tepoch[way[hit].own];
      end;
      if lp[1].replay then Release(lp[1].line, ld); end;
      lp[2] := lp[1];
      ClearStage(1);
    elsif hit != WAYS & lp[1].back then
      -- sent back: the entry waits for the slot again and keeps its hold, so the
      -- acknowledgement waits until it has read the line or been answered
      ltt[ld].st := LT_WAIT;
      seen[EV_SENT_BACK] := true;
      ClearStage(1);
    elsif hit != WAYS then
      lp[1].hit := true;
      lp[1].way := hit;
      if SiblingWrite(lp[1].line, ld) then
        lp[1].v := V_SPEC;
        lp[1].sibspec := true;
      else
        lp[1].v := EffV(hit);
        if lp[1].v = V_SPEC & !EffWOf(hit, ld) then
          error "a load read the other thread's transactional data";
        end;
      end;
      way[hit].p := false;

      -- a hit behind an invalidating snoop's ordering point is noticed at once
      for j: 2..3 do
        if sp[j].valid & sp[j].kind = SK_SNP_INV then
          if sp[j].line = lp[1].line then lp[1].noticed := true; end;
        end;
      end;

      -- so is a hit from the other thread's drain check up to the cycle after its write
      if SiblingWindow(lp[1].line, ld, s6, false) then
        lp[1].noticed := true;
        seen[EV_WINDOW] := true;
      end;
      if lp[1].replay then Release(lp[1].line, ld); end;
      lp[2] := lp[1];
      ClearStage(1);
    else
      -- miss, or a store to the line still waits for ownership
      mi := FindMshr(lp[1].line);
      if lp[1].replay then Release(lp[1].line, ld); end;
      if mi != MSHRS then
        -- promotion reaches the fill buffer slot once data has started
        if mshr[mi].kind = MK_PF then mshr[mi].kind := MK_RS; end;
        if mshr[mi].granted & mshr[mi].up = UP_NONE then
          for s: FIdx do
            if fb[s].st = FB_FILL & fb[s].line = lp[1].line & fb[s].kind = MK_PF then fb[s].kind := MK_RS; end;
          end;
        end;
        if lp[1].retry then seen[EV_ACK_MISS] := true; end;
        ltt[ld].st := LT_WAIT;
        ltt[ld].line := lp[1].line;
        ltt[ld].txn := lp[1].txn;
        ltt[ld].nonspec := lp[1].nonspec;
      elsif WbLine(lp[1].line) | NoticeWait(lp[1].line) then
        FreeLtt(ld);
      elsif InSlot(lp[1].line) & lp[1].replay then
        -- The line was lost after its install, by an abort. The entry has given up its hold and
        -- misses again once the slot is freed, so that its request goes to the L2.
        ltt[ld].st := LT_ACK_WAIT;
        ltt[ld].line := lp[1].line;
        ltt[ld].txn := lp[1].txn;
        ltt[ld].nonspec := lp[1].nonspec;
        seen[EV_ACK_WAIT] := true;
      elsif InSlot(lp[1].line) then
        FreeLtt(ld);
      else
        mi := MSHRS;
        for i: MIdx do
          if mi = MSHRS & !mshr[i].valid then mi := i; end;
        end;
        if mi = MSHRS then
          FreeLtt(ld);
        else
          if lp[1].retry then seen[EV_ACK_MISS] := true; end;
          mshr[mi].valid := true;
          mshr[mi].th := ld;
          mshr[mi].line := lp[1].line;
          mshr[mi].kind := MK_RS;
          mshr[mi].granted := false;
          mshr[mi].up := UP_NONE;
          ltt[ld].st := LT_WAIT;
          ltt[ld].line := lp[1].line;
          ltt[ld].txn := lp[1].txn;
          ltt[ld].nonspec := lp[1].nonspec;
        end;
      end;
      ClearStage(1);
    end;
  end;

  -- LOAD PIPE C0: a woken entry goes ahead of a retry and the core, thread 0 first
  found := false;
  for t: Thr do
    if !found & ltt[t].st = LT_WAIT then
      if Woken(ltt[t].line) then
        found := true;
        progress := true;
        lp[1].valid := true;
        lp[1].th := t;
        lp[1].line := ltt[t].line;
        lp[1].txn := ltt[t].txn & EffTx(t);
        lp[1].nonspec := ltt[t].nonspec;
        lp[1].rpl := false;
        lp[1].req := false;
        lp[1].sibspec := false;
        lp[1].replay := true;
        lp[1].back := false;
        lp[1].retry := false;
        lp[1].noticed := false;
        ltt[t].st := LT_PIPE;
      end;
    end;
  end;

  -- slot done, when no entry waits for the slot and its last woken replay has passed C1
  slotdone := false;
  for s: FIdx do
    if fb[s].st = FB_REPLAY & !Waits(fb[s].line) then
      if !found then
        slotdone := true;
        fb[s].st := FB_ACK;
      elsif lp[1].line != fb[s].line then
        slotdone := true;
        fb[s].st := FB_ACK;
      end;
    end;
  end;
  if slotdone then progress := true; end;

  if !found & !slotdone then
    for t: Thr do
      if !found & ltt[t].st = LT_RETRY then
        found := true;
        progress := true;
        lp[1].valid := true;
        lp[1].th := t;
        lp[1].line := ltt[t].line;
        lp[1].txn := ltt[t].txn & EffTx(t);
        lp[1].nonspec := ltt[t].nonspec;
        lp[1].rpl := false;
        lp[1].req := false;
        lp[1].sibspec := false;
        lp[1].replay := false;
        lp[1].back := false;
        lp[1].retry := true;
        lp[1].noticed := false;
        ltt[t].st := LT_PIPE;
      end;
    end;
  end;
  if found | slotdone then
  elsif ldin.valid then
    progress := true;
    lp[1].valid := true;
    lp[1].th := ldin.th;
    lp[1].line := ldin.line;
    lp[1].txn := ldin.txn & EffTx(ldin.th);
    lp[1].nonspec := ldin.nonspec;
    lp[1].rpl := false;
    lp[1].req := false;
    lp[1].sibspec := false;
    lp[1].replay := false;
    lp[1].back := false;
    lp[1].retry := false;
    lp[1].noticed := false;
    undefine ldin;
    ldin.valid := false;
  end;

  -- FILL ACKNOWLEDGEMENT, one a cycle, after the last replay of its slot passed C1
  sl := FBS;
  for s: FIdx do
    if sl = FBS & fb[s].st = FB_ACK then sl := s; end;
  end;
  if sl != FBS then
    progress := true;
    if Waits(fb[sl].line) then error "fill acknowledged while a woken load waits for it" end;
    if lp[1].valid & lp[1].replay then
      if lp[1].line = fb[sl].line then error "fill acknowledged while a woken load waits for it" end;
    end;
    gw[fb[sl].line] := false;
    if !fb[sl].installed then
      if fb[sl].keep then dir[fb[sl].line] := DIR_S; else dir[fb[sl].line] := DIR_I; end;
    end;
    if fb[sl].hasvic then
      if gw[fb[sl].vic] then error "victim notice sent before the fill acknowledgement of its line" end;
      dir[fb[sl].vic] := DIR_I;
    end;

    -- entries that lost the line retry now, and their misses go to the L2
    for t: Thr do
      if ltt[t].st = LT_ACK_WAIT then
        if ltt[t].line = fb[sl].line then ltt[t].st := LT_RETRY; end;
      end;
    end;
    undefine fb[sl];
    fb[sl].st := FB_FREE;
    credits := credits + 1;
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
           & !InSlot(smb[i].line) & !NoticeWait(smb[i].line) then
          mi := MSHRS;
          for j: MIdx do
            if mi = MSHRS & !mshr[j].valid then mi := j; end;
          end;
          if mi != MSHRS then
            progress := true;
            same := true;
            mshr[mi].valid := true;
            mshr[mi].th := smb[i].th;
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

  -- TRANSACTION DECISIONS, one per thread, applied one cycle later
  for t: Thr do
    if pulse[t] = PU_ABORT then
      for u: Thr do
        if ltt[u].st = LT_EXEC & !ltt[u].txn then
          if ReadsW(ltt[u].way, ltt[u].line, t) then seen[EV_ABORT_NOTICE] := true; end;
        end;
      end;
    end;
    if pulse[t] != PU_NONE then
      progress := true;
      ApplyPulse(t);
    end;
  end;
  for t: Thr do
    if tend[t] & !abortnow[t] & EffTx(t) then
      if !TxnBusy(t) then
        progress := true;
        commitnow[t] := true;
        tend[t] := false;
      end;
    end;
    if abortnow[t] & tx[t] & pulse[t] = PU_NONE then
      pulse[t] := PU_ABORT;
      tend[t] := false;
      AbortStores(t);
    elsif commitnow[t] then
      -- the commit decision is the serialization point of the write set
      for i: Way do
        if way[i].st != MI & way[i].w then
          if way[i].own = t then Serialize(way[i].tag, Only(t)); end;
        end;
      end;
      pulse[t] := PU_COMMIT;
    end;
    if !tx[t] then tend[t] := false; end;
    if !tend[t] | !EffTx(t) then tendwait[t] := false; end;
    if !tx[t] then suspwait[t] := false; end;
    if !suspended[t] then fencewait[t] := false; end;
  end;
  if forall t: Thr do pulse[t] != PU_NONE end then seen[EV_PULSES] := true; end;

  -- DRAIN COVERS
  cover "a plain drain meets a W line while the core is suspended" !SUSP | seen[EV_SUSP_PLAIN_W];
  cover "a clean-before-write in S1 meets M2 taking the token"
    !FAR | !FARTXN | LINES < 2 | seen[EV_TOKEN_RETRY];

  -- TWO-THREAD COVERS, each held at once in a cut that leaves its case out. A read set
  -- needs a loading thread with transactions, the noticed load in a window needs a plain
  -- drain of the other thread, and a snoop aborts both threads only on a line that both
  -- have read, because a W line is in no set of the other thread.
  cover "a drain aborts the other thread's W owner" THREADS < 2 | !STORES | !STORE0 | seen[EV_SIB_W];
  cover "a drain aborts the other thread on its read set"
    THREADS < 2 | !STORES | !LOADS | (LOADERS < 2 & !TXN0) | seen[EV_SIB_R];
  cover "a drain notices the other thread's executed load"
    THREADS < 2 | !STORES | !LOADS | (LOADERS < 2 & !TXN0) | seen[EV_SIB_NOTICE];
  cover "a load in the other thread's drain window is noticed"
    THREADS < 2 | !STORES | !LOADS | (LOADERS < 2 & !PLAIN1) | seen[EV_WINDOW];
  cover "a load meets the other thread's W line" THREADS < 2 | !STORES | !LOADS | seen[EV_RPL];
  cover "a load in the other thread's transactional drain window replays"
    THREADS < 2 | !STORES | !LOADS | seen[EV_WINDOW_RPL];
  cover "a nonspec load aborts the W owner" THREADS < 2 | !STORES | !LOADS | seen[EV_REQ];
  cover "a stale abort request is dropped" THREADS < 2 | !STORES | !LOADS | seen[EV_STALE];
  cover "a retire goes before the other thread's drain check"
    THREADS < 2 | !STORES | !LOADS | (LOADERS < 2 & !TXN0) | seen[EV_RETIRE_FIRST];
  cover "a snoop aborts both threads"
    THREADS < 2 | (!PEER & !L2EVICT) | !LOADS | LOADERS < 2 | !TXN0 | seen[EV_SNOOP_BOTH];
  cover "both threads have a pulse in one cycle" THREADS < 2 | !TXN0 | seen[EV_PULSES];
  cover "a load fill is declined" THREADS < 2 | !STORES | !LOADS | LINES < 2 | seen[EV_DECLINE];
  cover "a store merges past the other thread's younger entry"
    THREADS < 2 | !STORES | !STORE0 | SMBS < 2 | MERGES < 2 | seen[EV_MERGE_PAST];
  cover "a store's fill evicts the other thread's W line"
    THREADS < 2 | !STORES | !STORE0 | LINES < 2 | seen[EV_STORE_TAKES_W];
  cover "a nonspec load's fill evicts the other thread's W line"
    THREADS < 2 | !STORES | !LOADS | LINES < 2 | seen[EV_NONSPEC_TAKES_W];

  -- LOAD TRACKING COVERS
  cover "an abort pulse notices an executed plain load"
    !TRACKPLAIN | !LOADS | !STORES | !TXN0 | seen[EV_ABORT_NOTICE];
  cover "a woken replay is sent back" !SENDBACK | !LOADS | seen[EV_SENT_BACK];
  cover "a woken replay waits for its slot's acknowledgement"
    !SENDBACK | !LOADS | !STORES | !TXN0 | seen[EV_ACK_WAIT];
  cover "a load that waited for an acknowledgement misses to the L2"
    !SENDBACK | !LOADS | !STORES | !TXN0 | seen[EV_ACK_MISS];

  -- FILL BUFFER COVER, which needs a second slot and a woken replay kept waiting
  cover "an install waits for its victim's fill acknowledgement"
    FBS < 2 | LINES < 2 | !LOADS | !SENDBACK | (!STORES & THREADS < 2) | seen[EV_OWED];

  if !progress & !L2CanAct() & !Quiet() then
    error "no stage can advance";
  end;
end;

-- CORE
-- One load of each thread is in flight. Only with two threads may a load be
-- nonspec, because only the other thread's W line reacts to it here.
ruleset h: Thr; l: LineId; t: boolean; n: boolean do
  rule "core load"
    LOADS & h < LOADERS & !suspended[h] & !ldin.valid & ltt[h].st = LT_FREE
    & !(exists k: 1..3 do lp[k].valid & lp[k].th = h end)
    & t = EffTx(h) & (n -> THREADS > 1)
  ==>
  begin
    ldin.valid := true;
    ldin.th := h;
    ldin.line := l;
    ldin.txn := t;
    ldin.nonspec := n;
    ltt[h].st := LT_PIPE;
    ltt[h].txn := t;
    ltt[h].nonspec := n;
  end;
end;

-- A suspended store is a plain store sent inside a transaction while suspended.
ruleset h: Thr; l: LineId; t: boolean; u: boolean do
  rule "core store"
    STORES & !stin.valid & (h = 0 & THREADS > 1 -> STORE0) & (h = 1 & !PLAIN1 -> t)
    & (t -> (EffTx(h) & !tend[h] & !suspended[h])) & (u -> (!t & EffTx(h) & suspended[h]))
    & ((EffTx(h) & suspended[h]) -> u) & (!MIXED -> (t | u) = EffTx(h))
    & (MERGES > 1 | exists i: SIdx do !smb[i].valid end)
  ==>
  begin
    stin.valid := true;
    stin.th := h;
    stin.far := false;
    stin.line := l;
    stin.txn := t;
    stin.susp := u;
  end;
end;

ruleset h: Thr; t: boolean; u: boolean do
  rule "core store to another set"
    FAR & STORES & !stin.valid & (h = 0 & THREADS > 1 -> STORE0) & (h = 1 & !PLAIN1 -> t)
    & (t -> (FARTXN & EffTx(h) & !tend[h] & !suspended[h]))
    & (u -> (!t & EffTx(h) & suspended[h])) & ((EffTx(h) & suspended[h]) -> u)
    & (!MIXED -> (t | u) = EffTx(h))
    & (MERGES > 1 | exists i: SIdx do !smb[i].valid end)
  ==>
  begin
    stin.valid := true;
    stin.th := h;
    stin.far := true;
    stin.txn := t;
    stin.susp := u;
  end;
end;

ruleset h: Thr; l: LineId do
  rule "prefetch"
    PREFETCH & Find(l) = WAYS & FindMshr(l) = MSHRS
    & !WbLine(l) & !InSlot(l) & !NoticeWait(l)
    & exists i: MIdx do !mshr[i].valid end
  ==>
  var mi: MOpt;
  begin
    mi := MSHRS;
    for i: MIdx do
      if mi = MSHRS & !mshr[i].valid then mi := i; end;
    end;
    mshr[mi].valid := true;
    mshr[mi].th := h;
    mshr[mi].line := l;
    mshr[mi].kind := MK_PF;
    mshr[mi].granted := false;
    mshr[mi].up := UP_NONE;
  end;
end;

ruleset h: Thr do
  rule "core retire"
    !retire[h] & (ltt[h].st = LT_EXEC | ltt[h].st = LT_NOTICED)
  ==>
  begin
    retire[h] := true;
  end;

  rule "core squash"
    !retire[h] & (ltt[h].st = LT_EXEC | ltt[h].st = LT_NOTICED)
  ==>
  begin
    FreeLtt(h);
  end;

  rule "tbegin"
    (h = 0 -> TXN0) & !tx[h] & pulse[h] = PU_NONE
    & (ltt[h].st = LT_FREE | (ltt[h].st = LT_EXEC & !ltt[h].txn) | (ltt[h].st = LT_NOTICED & !ltt[h].txn))
    & !(ldin.valid & ldin.th = h) & !(stin.valid & stin.th = h)
  ==>
  begin
    tx[h] := true;
    if THREADS > 1 then tepoch[h] := !tepoch[h]; end;
  end;

  rule "tend"
    tx[h] & pulse[h] = PU_NONE & !tend[h] & !suspended[h] & ltt[h].st = LT_FREE
    & !(ldin.valid & ldin.th = h) & !retire[h] & !(stin.valid & stin.th = h)
  ==>
  begin
    tend[h] := true;
  end;

  rule "tsuspend"
    SUSP & tx[h] & pulse[h] = PU_NONE & !tend[h] & !suspended[h]
  ==>
  begin
    suspended[h] := true;
  end;

  -- The core resumes only after a fence on its thread's idle stores.
  rule "tresume"
    suspended[h] & pulse[h] = PU_NONE & !(stin.valid & stin.th = h)
    & (forall i: SIdx do !(smb[i].valid & smb[i].th = h) end)
  ==>
  begin
    suspended[h] := false;
    fencewait[h] := false;
  end;

  rule "tabort"
    tx[h] & pulse[h] = PU_NONE & !tend[h]
  ==>
  begin
    pulse[h] := PU_ABORT;
    AbortStores(h);
  end;
end;

-- A woken replay in C1 can be sent back, as for a busy bank or a partial store overlap.
rule "replay sent back"
  SENDBACK & lp[1].valid & lp[1].replay & !lp[1].back
==>
begin
  lp[1].back := true;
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
    Serialize(l, Peer());
    mem[l] := V_CUR;
  end;
end;

-- A lookup finds a bad tag entry in the modelled set and queues its repair.
rule "tag parity error"
  repleft & !rep.valid
==>
begin
  rep.valid := true;
  rep.stage := 0;
  repleft := false;
  rage := 0;
end;

-- The line of another set is lost to a snoop of that set, and granted again.
-- A snoop of a W line aborts, and the abort pulse then invalidates the line.
rule "far line lost"
  farown & !(exists k: SStage do sp[k].valid & sp[k].far & k <= 5 end)
  & FarPulse() != PU_ABORT
==>
begin
  if FarPulse() = PU_NONE & farw then
    pulse[farwo] := PU_ABORT;
    tend[farwo] := false;
    AbortStores(farwo);
  else
    farown := false;
    fardirty := false;
    farw := false;
    undefine farwo;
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
  var sl: FOpt;
  begin
    if mem[mshr[i].line] != V_CUR then error "L2 grants an old value" end;
    credits := credits - 1;
    mshr[i].granted := true;
    gw[mshr[i].line] := true;
    if g then dir[mshr[i].line] := DIR_S; else dir[mshr[i].line] := DIR_O; end;
    sl := FBS;
    for s: FIdx do
      if sl = FBS & fb[s].st = FB_FREE then sl := s; end;
    end;
    if sl = FBS then error "response without a fill buffer slot" end;
    fb[sl].st := FB_FILL;
    fb[sl].th := mshr[i].th;
    fb[sl].line := mshr[i].line;
    fb[sl].kind := mshr[i].kind;
    if g then fb[sl].g := MS; else fb[sl].g := ME; end;
    fb[sl].v := mem[mshr[i].line];
    fb[sl].beats := 0;
    fb[sl].hasvic := false;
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
    mshr[i].valid & mshr[i].granted & mshr[i].up = UP_NONE
  ==>
  var sl: FOpt;
  begin
    sl := FBS;
    for s: FIdx do
      if fb[s].st = FB_FILL & fb[s].line = mshr[i].line then sl := s; end;
    end;
    if sl = FBS then error "beat without a fill buffer slot" end;
    fb[sl].beats := fb[sl].beats + 1;
    if fb[sl].beats = 2 then
      -- the MSHR frees at its last beat
      undefine mshr[i];
      mshr[i].valid := false;
      fb[sl].st := FB_FULL;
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

invariant "an entry waits for an acknowledgement only while its slot is in use"
  forall t: Thr do
    ltt[t].st = LT_ACK_WAIT -> InSlot(ltt[t].line)
  end;

invariant "prefetched lines stay outside the read sets and the signatures"
  forall i: Way do
    (way[i].st != MI & way[i].p)
    -> (!way[i].w & forall t: Thr do !way[i].r[t] & !sig[t][way[i].tag] end)
  end;

invariant "a present line that hits the signature is in the read set"
  forall i: Way do forall t: Thr do
    (EffSt(i) != MI & EffSig(t, way[i].tag)) -> (EffR(i, t) | EffWOf(i, t))
  end end;

invariant "no transactional state outside a transaction"
  forall t: Thr do
    (!tx[t] & pulse[t] = PU_NONE) ->
      ((forall i: Way do !way[i].r[t] & !(way[i].w & way[i].own = t) end)
       & (forall l: LineId do !sig[t][l] end) & !(farw & farwo = t))
  end;

invariant "a line in one thread's write set is in no other thread's read set"
  forall i: Way do forall t: Thr do forall u: Thr do
    (u != t & EffWOf(i, t) & EffTx(u))
    -> (!EffR(i, u) & !EffSig(u, way[i].tag) & !rs[u][way[i].tag])
  end end end;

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

cover "a repair holds a snoop of its set"
  !REPAIR | LINES < 2 | (!PEER & !L2EVICT) | (rhold & snq.valid);

cover "an install waits while the repair closes M0"
  !REPAIR | (rhold & mop.valid & mop.stage = 0);

