-- Cycle model of one set: S and M pipes, a load pipe, commit and abort

const
  WAYS: 1;
  MSHRS: 2;

type
  LineId: scalarset(2);
  Way: 0..WAYS-1;
  WayOpt: 0..WAYS;                      -- WAYS means none
  MIdx: 0..MSHRS-1;
  MOpt: 0..MSHRS;                       -- MSHRS means none

  Mesi: enum { MI, MS, ME, MM };
  Val: enum { V_OLD, V_CUR, V_SPEC };
  DirState: enum { DIR_I, DIR_S, DIR_O };
  Pulse: enum { PU_NONE, PU_COMMIT, PU_ABORT };
  SKind: enum { SK_SNP_SH, SK_SNP_INV, SK_CLEAN, SK_DRAIN };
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

  SOp: record
    valid: boolean;
    kind: SKind;
    line: LineId;
    stage: 1..3;
    txn: boolean;
    cancel: boolean;                    -- transactional drain hit by an abort
    peer: PeerOp;
    dv: Val;                            -- data read in S2
    dvalid: boolean;
  end;

  MOp: record
    valid: boolean;
    stage: 0..4;
    sighit: boolean;
    inplace: boolean;
    vic: WayOpt;
    upg: boolean;                       -- dataless Upgrade install
    mi: MIdx;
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
  rs: array[LineId] of boolean;         -- retired reads of the transaction, ghost

  -- S pipe, S0 is the arbitration of the queued requests below
  sop: SOp;
  snq: record valid: boolean; kind: SKind; line: LineId; op: PeerOp; end;

  -- M pipe and the fill buffer slot it installs from
  mop: MOp;
  installing: boolean;                  -- between eviction point and install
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

  -- store merge buffer, one entry
  smb: record valid: boolean; line: LineId; txn: boolean; end;

  mshr: array[MIdx] of Mshr;
  wb: record valid: boolean; line: LineId; wc: boolean; keep: boolean; v: Val; end;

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
  if wb.valid then
    if wb.line = l then Age(wb.v); end;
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
  if sop.valid & sop.dvalid then
    if sop.line = l then Age(sop.dv); end;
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
  for l: LineId do sig[l] := false; rs[l] := false; end;
  tx := false;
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

function Quiet(): boolean;
begin
  return !sop.valid & !snq.valid & !mop.valid & fb.st = FB_FREE
       & !lp[1].valid & !lp[2].valid & !lp[3].valid & !ldin.valid & !retire
       & ltt.st != LT_PIPE & ltt.st != LT_WAIT & !smb.valid & !wb.valid & !tend
       & pulse = PU_NONE & (forall i: MIdx do !mshr[i].valid end);
end;

-- Obligations of the L2 that let a waiting pipe move on.
function L2CanAct(): boolean;
begin
  if wb.valid then
    if !sout[wb.line] & !gw[wb.line] then return true; end;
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
  return false;
end;

startstate
begin
  for i: Way do InvalidateWay(i); end;
  tx := false;
  pulse := PU_NONE;
  tend := false;
  for l: LineId do
    sig[l] := false;
    rs[l] := false;
    dir[l] := DIR_I;
    mem[l] := V_CUR;
    sout[l] := false;
    gw[l] := false;
  end;
  undefine sop; sop.valid := false;
  undefine snq; snq.valid := false;
  undefine mop; mop.valid := false;
  installing := false;
  undefine fb; fb.st := FB_FREE;
  credits := 1;
  for k: 1..3 do ClearStage(k); end;
  FreeLtt();
  undefine ldin; ldin.valid := false;
  retire := false;
  undefine smb; smb.valid := false;
  for i: MIdx do undefine mshr[i]; mshr[i].valid := false; end;
  undefine wb; wb.valid := false;
end;

procedure AbortStores();
begin
  if smb.valid then
    if smb.txn then undefine smb; smb.valid := false; end;
  end;
  if sop.valid then
    if (sop.kind = SK_DRAIN | sop.kind = SK_CLEAN) & sop.txn then sop.cancel := true; end;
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
var k: SKind;
var m: WayOpt;
var mi: MOpt;
var rsp_shared: boolean;
var rsp_data: boolean;
var rsp_v: Val;
begin
  progress := false;
  abortnow := false;
  commitnow := false;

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

  -- S PIPE S3: response and state write
  if sop.valid & sop.stage = 3 then
    progress := true;
    hit := Find(sop.line);
    switch sop.kind
      case SK_SNP_SH, SK_SNP_INV:
        rsp_data := sop.dvalid;
        if rsp_data then
          rsp_v := sop.dv;
          if rsp_v = V_SPEC then error "speculative data in a snoop response" end;
        end;
        if hit != WAYS then
          if EffW(hit) then error "snoop answered from a W line" end;
          if sop.kind = SK_SNP_SH then
            if way[hit].st = MM | way[hit].st = ME then way[hit].st := MS; end;
            rsp_shared := true;
          else
            Notice(sop.line);
            InvalidateWay(hit);
            rsp_shared := false;
          end;
        else
          rsp_shared := sop.kind = SK_SNP_SH & EffTx() & EffSig(sop.line);
        end;

        -- L2 and peer
        sout[sop.line] := false;
        if rsp_data & dir[sop.line] = DIR_O then
          if rsp_v != V_CUR then error "snoop data taken by the L2 is not current" end;
          mem[sop.line] := rsp_v;
        end;
        if rsp_shared then dir[sop.line] := DIR_S; else dir[sop.line] := DIR_I; end;
        if sop.peer = PO_WRITE then
          Serialize(sop.line, false);
          mem[sop.line] := V_CUR;
        end;
      case SK_CLEAN:
        -- the clean and the first speculative write are one operation
        if sop.cancel then
          -- dropped with its store
        else
          if hit = WAYS then error "clean-before-write lost its line" end;
          if wb.valid then error "buffer entry taken under a clean-before-write" end;
          wb.valid := true;
          wb.line := sop.line;
          wb.wc := true;
          wb.keep := false;
          wb.v := sop.dv;
          if wb.v != V_CUR then error "clean-before-write carries old or speculative data" end;
          way[hit].st := ME;
          way[hit].v := V_SPEC;
          way[hit].w := true;
          way[hit].p := false;
          undefine smb;
          smb.valid := false;
        end;
      case SK_DRAIN:
        -- a transactional drain that has not written is cancelled by an abort
        if sop.cancel then
          -- dropped
        elsif hit = WAYS then
          -- lost since S1, retried
        elsif EffSt(hit) = MM | EffSt(hit) = ME then
          if sop.txn then
            if EffSt(hit) = MM & !EffW(hit) then error "speculative write over a dirty line" end;
            way[hit].v := V_SPEC;
            way[hit].w := true;
          else
            Serialize(sop.line, true);
            way[hit].v := V_CUR;
            way[hit].st := MM;
          end;
          way[hit].p := false;
          undefine smb;
          smb.valid := false;
        end;
    end;
    undefine sop;
    sop.valid := false;
  end;

  -- S PIPE S2: data read from the cache if present with W clear, else the buffer
  if sop.valid & sop.stage = 2 then
    progress := true;
    hit := Find(sop.line);
    sop.dvalid := false;
    if sop.kind = SK_CLEAN then
      sop.dvalid := true;
      sop.dv := EffV(hit);
    elsif sop.kind = SK_SNP_SH | sop.kind = SK_SNP_INV then
      if hit != WAYS then
        if EffSt(hit) = MM then
          sop.dvalid := true;
          sop.dv := EffV(hit);
        end;
      elsif wb.valid then
        if wb.line = sop.line then
          sop.dvalid := true;
          sop.dv := wb.v;
        end;
      end;
    end;
    sop.stage := 3;
  end;

  -- S PIPE S1: tag and state read, conflict check (snoop ordering point)
  if sop.valid & sop.stage = 1 then
    progress := true;
    hit := Find(sop.line);
    if EffTx() & (sop.kind = SK_SNP_SH | sop.kind = SK_SNP_INV) then
      if hit != WAYS then
        if EffW(hit) then abortnow := true; end;
        if sop.kind = SK_SNP_INV & EffR(hit) then abortnow := true; end;
      end;
      if sop.kind = SK_SNP_INV & EffSig(sop.line) then abortnow := true; end;
    end;

    -- an invalidating snoop gives its notices at its ordering point
    if sop.kind = SK_SNP_INV then Notice(sop.line); end;
    sop.stage := 2;
  end;

  -- S PIPE S0: snoop, clean-before-write, store drain; waits for the set
  s0 := false;
  if !sop.valid & !(mop.valid & mop.stage >= 1) then
    if snq.valid then
      s0 := true;
      k := snq.kind;
      sop.line := snq.line;
      sop.peer := snq.op;
      sop.txn := false;
    elsif smb.valid then
      hit := Find(smb.line);
      if hit != WAYS then
        if EffSt(hit) = MM | EffSt(hit) = ME then
          if smb.txn & EffSt(hit) = MM & !EffW(hit) then
            -- clean before the first speculative write
            if !wb.valid then
              s0 := true;
              k := SK_CLEAN;
              sop.line := smb.line;
              sop.txn := true;
            end;
          else
            s0 := true;
            k := SK_DRAIN;
            sop.line := smb.line;
            sop.txn := smb.txn;
          end;
        end;
      end;
    end;
  end;
  if s0 then
    progress := true;
    sop.valid := true;
    sop.kind := k;
    sop.stage := 1;
    sop.dvalid := false;
    sop.cancel := false;
    if k = SK_SNP_SH | k = SK_SNP_INV then
      undefine snq;
      snq.valid := false;
    end;
  else
    if !sop.valid then
      undefine sop;
      sop.valid := false;
    end;
  end;

  -- M PIPE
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
        elsif EffSt(m) = MM & wb.valid then
          -- no buffer entry: release the set and retry from M0
          progress := true;
          mop.stage := 0;
        else
          progress := true;
          if EffR(m) then sig[way[m].tag] := true; end;
          if EffSt(m) = MM then
            wb.valid := true;
            wb.line := way[m].tag;
            wb.wc := false;
            wb.keep := EffR(m);
            wb.v := EffV(m);
            if wb.v != V_CUR then error "writeback of old or speculative data" end;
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
        -- set interlock; snoops and the other S pipe requests go first
        if !sop.valid & !s0 then
          progress := true;
          if !mop.upg then mop.sighit := EffSig(fb.line); end;
          mop.stage := 1;
        end;
    end;
  elsif fb.st = FB_FULL then
    progress := true;
    undefine mop;
    mop.valid := true;
    mop.stage := 0;
    mop.upg := false;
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
      mshr[mi].up := UP_MPIPE;
    end;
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
      if sop.valid & sop.stage >= 2 & sop.kind = SK_SNP_INV then
        if sop.line = lp[1].line then lp[1].noticed := true; end;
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
      elsif wb.valid & wb.line = lp[1].line then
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

  -- STORE OWNERSHIP, asked again when the line was lost while waiting
  if smb.valid then
    hit := Find(smb.line);
    if (hit = WAYS | (hit != WAYS & EffSt(hit) = MS)) & FindMshr(smb.line) = MSHRS
       & !(wb.valid & wb.line = smb.line) & !(fb.st != FB_FREE & fb.line = smb.line) then
      mi := MSHRS;
      for i: MIdx do
        if mi = MSHRS & !mshr[i].valid then mi := i; end;
      end;
      if mi != MSHRS then
        progress := true;
        mshr[mi].valid := true;
        mshr[mi].line := smb.line;
        if hit != WAYS then mshr[mi].kind := MK_UPG; else mshr[mi].kind := MK_RU; end;
        mshr[mi].granted := false;
          mshr[mi].up := UP_NONE;
      end;
    end;
  end;

  -- TRANSACTION DECISION, applied one cycle later
  if pulse != PU_NONE then
    progress := true;
    ApplyPulse();
  end;
  if tend & !abortnow & EffTx() then
    if !(smb.valid & smb.txn) & !(sop.valid & sop.txn) then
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
  if !smb.valid then undefine smb; smb.valid := false; end;

  if !progress & !L2CanAct() & !Quiet() then
    error "no stage can advance";
  end;
end;

-- CORE
ruleset l: LineId; t: boolean do
  rule "core load"
    !ldin.valid & ltt.st = LT_FREE & !lp[1].valid & !lp[2].valid & !lp[3].valid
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

ruleset l: LineId do
  rule "core store"
    !smb.valid & Find(l) != WAYS & EffSt(Find(l)) != MS
  ==>
  begin
    smb.valid := true;
    smb.line := l;
    smb.txn := EffTx();
  end;

  rule "core store upgrade"
    !smb.valid & Find(l) != WAYS & FindMshr(l) = MSHRS
    & exists i: MIdx do !mshr[i].valid end
  ==>
  var mi: MOpt;
  begin
    if EffSt(Find(l)) = MS then
      smb.valid := true;
      smb.line := l;
      smb.txn := EffTx();
      mi := MSHRS;
      for i: MIdx do
        if mi = MSHRS & !mshr[i].valid then mi := i; end;
      end;
      mshr[mi].valid := true;
      mshr[mi].line := l;
      mshr[mi].kind := MK_UPG;
      mshr[mi].granted := false;
      mshr[mi].up := UP_NONE;
    end;
  end;

  rule "core store miss"
    !smb.valid & Find(l) = WAYS & FindMshr(l) = MSHRS
    & !(wb.valid & wb.line = l) & !(fb.st != FB_FREE & fb.line = l)
    & exists i: MIdx do !mshr[i].valid end
  ==>
  var mi: MOpt;
  begin
    smb.valid := true;
    smb.line := l;
    smb.txn := EffTx();
    mi := MSHRS;
    for i: MIdx do
      if mi = MSHRS & !mshr[i].valid then mi := i; end;
    end;
    mshr[mi].valid := true;
    mshr[mi].line := l;
    mshr[mi].kind := MK_RU;
    mshr[mi].granted := false;
          mshr[mi].up := UP_NONE;
  end;

  rule "prefetch"
    Find(l) = WAYS & FindMshr(l) = MSHRS
    & !(wb.valid & wb.line = l) & !(fb.st != FB_FREE & fb.line = l)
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
  !tx & pulse = PU_NONE & ltt.st = LT_FREE & !ldin.valid
==>
begin
  tx := true;
end;

rule "tend"
  tx & pulse = PU_NONE & !tend & ltt.st = LT_FREE & !ldin.valid & !retire
==>
begin
  tend := true;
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
  ==>
  begin
    snq.valid := true;
    snq.line := l;
    snq.op := o;
    if o = PO_READ then snq.kind := SK_SNP_SH; else snq.kind := SK_SNP_INV; end;
    sout[l] := true;
  end;

  rule "peer write to a line not listed"
    o = PO_WRITE & dir[l] = DIR_I & !sout[l] & !gw[l]
  ==>
  begin
    Serialize(l, false);
    mem[l] := V_CUR;
  end;
end;

ruleset i: MIdx; g: boolean do
  rule "L2 grant"
    mshr[i].valid & !mshr[i].granted & credits > 0
    & !sout[mshr[i].line] & !gw[mshr[i].line]
    & !(wb.valid & wb.line = mshr[i].line)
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
    & !sout[mshr[i].line] & !gw[mshr[i].line] & !(wb.valid & wb.line = mshr[i].line)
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

rule "L2 write"
  wb.valid & !sout[wb.line] & !gw[wb.line]
==>
begin
  -- taken only from the owner, otherwise dropped and still acknowledged
  if dir[wb.line] = DIR_O then
    mem[wb.line] := wb.v;
    if !wb.wc then
      if wb.v != V_CUR then error "writeback taken with an old value" end;
      if wb.keep then dir[wb.line] := DIR_S; else dir[wb.line] := DIR_I; end;
    end;
  end;
  undefine wb;
  wb.valid := false;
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
  end;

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
    ((forall i: Way do !way[i].r & !way[i].w end) & (forall l: LineId do !sig[l] end))
