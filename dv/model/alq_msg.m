const
  PORTS: 2;
  LINES: 2;
  VICTIMS: 1;
  WRITES: 2;
  DEPTH: 2;
  SRSP_DEPTH: 2;
  CHAIN: 5;
  REQUESTS: 2;
  IO_REQUESTS: 2;
  OPEN_REQUESTS: 2;
  IO_READS: true;
  IO_ERRORS: true;
  ATOMICS: true;
  VICTIM_IN_FLIGHT: false;
  IO_IDS: 1;

  -- verification aids only: setting one to false removes a fix, and the run must then fail
  FIX_WRITEBACK_HOLDER: true;
  FIX_WRITE_HAZARD: true;
  FIX_IO_BYPASS: true;
  FIX_IO_WRITE_UNMATCH: true;
  FIX_EVICT_BEFORE_RESPONSE: true;
  FIX_IO_ID_ORDER: true;

type
  Port: scalarset(PORTS);
  Line: scalarset(LINES);
  -- a copy of a line is current when it holds the line's latest write
  Data: boolean;

  -- IA, SA, EA and MA hold the line as I, S, E and M with an Atomic outstanding
  CacheState: enum { I, S, E, M, IS_D, IM_D, SM_A, MI_A, MI_S, EI_A, SI_A, II_A, IA, SA, EA, MA };
  ReqType: enum { ReqReadShared, ReqReadUnique, ReqUpgrade, ReqWriteBack, ReqEvict, ReqAtomic };
  RspType: enum { RspGrantMNoData, RspWriteBackGo, RspWriteBackAck, RspEvictAck, RspAtomicResult };
  DatType: enum { DatGrantS, DatGrantE, DatGrantM };
  SnpType: enum { SnpInv, SnpDown, SnpFwd };
  SrspType: enum { SrspSnpAck, SrspSnpData, SrspCompAck, SrspWbData };

  TxKind: enum { TxNone, TxReadShared, TxReadUnique, TxUpgrade, TxAtomic, TxIoRead, TxIoWrite, TxWriteBack, TxVictim };
  Phase: enum { Woken, NeedWay, Fill, Snoop, Ack, WbData, Ready, BackInv };
  IoState: enum { IoIdle, IoAccepted };

  Cache: record
    state: CacheState;
    data: Data;
  end;

  ReqSlot: record
    valid: boolean;
    kind: ReqType;
  end;

  RspMsg: record kind: RspType; line: Line; end;
  DatMsg: record kind: DatType; line: Line; data: Data; end;
  SnpMsg: record kind: SnpType; line: Line; end;
  SrspMsg: record
    kind: SrspType;
    line: Line;
    dirty: boolean;
    keepShared: boolean;
    data: Data;
  end;

  RspQueue: record count: 0..DEPTH; msg: array[0..DEPTH-1] of RspMsg; end;
  DatQueue: record count: 0..DEPTH; msg: array[0..DEPTH-1] of DatMsg; end;
  SnpQueue: record count: 0..DEPTH; msg: array[0..DEPTH-1] of SnpMsg; end;
  SrspQueue: record count: 0..SRSP_DEPTH; msg: array[0..SRSP_DEPTH-1] of SrspMsg; end;

  Agent: record
    io: boolean;
    port: Port;
  end;

  Waiter: record
    who: Agent;
    kind: TxKind;
  end;

  BankLine: record
    present: boolean;
    data: Data;
    dirty: boolean;
    hasOwner: boolean;
    owner: Port;
    sharer: array[Port] of boolean;
    kind: TxKind;
    phase: Phase;
    who: Agent;
    snooped: boolean;
    pending: array[Port] of boolean;
    count: 0..CHAIN;
    chain: array[0..CHAIN-1] of Waiter;
  end;

  MemWrite: record
    line: Line;
    data: Data;
    victim: boolean;
    match: boolean;
    wait: boolean;
    dirty: boolean;
    open: boolean;
  end;

  IoWrite: record
    state: IoState;
    partial: boolean;
    id: 0..IO_IDS-1;
    age: 0..1;
    failed: boolean;
    flag: boolean;
    guarded: boolean;
  end;

var
  cache: array[Port] of array[Line] of Cache;
  req: array[Port] of array[Line] of ReqSlot;
  rsp: array[Port] of RspQueue;
  dat: array[Port] of DatQueue;
  snp: array[Port] of SnpQueue;
  srsp: array[Port] of SrspQueue;
  bank: array[Line] of BankLine;
  writes: record count: 0..WRITES; entry: array[0..WRITES-1] of MemWrite; end;
  memory: array[Line] of Data;
  ioWrite: array[Line] of IoWrite;
  ioRead: record state: IoState; line: Line; end;

  -- flag check: the line's value is a committed I/O write that followed a write of its ID
  -- to the other line, and a core has read that value
  flagValue: array[Line] of boolean;
  seenFlag: array[Port] of array[Line] of boolean;

-- channels

procedure PushRsp(p: Port; k: RspType; l: Line);
begin
  assert rsp[p].count < DEPTH "rsp credit overrun";
  rsp[p].msg[rsp[p].count].kind := k;
  rsp[p].msg[rsp[p].count].line := l;
  rsp[p].count := rsp[p].count + 1;
end;

procedure PopRsp(p: Port);
begin
  for i := 0 to DEPTH - 2 do
    if i + 1 < rsp[p].count then rsp[p].msg[i] := rsp[p].msg[i + 1]; end;
  end;
  rsp[p].count := rsp[p].count - 1;
  undefine rsp[p].msg[rsp[p].count];
end;

procedure PushDat(p: Port; k: DatType; l: Line; d: Data);
begin
  assert dat[p].count < DEPTH "dat credit overrun";
  dat[p].msg[dat[p].count].kind := k;
  dat[p].msg[dat[p].count].line := l;
  dat[p].msg[dat[p].count].data := d;
  dat[p].count := dat[p].count + 1;
end;

procedure PopDat(p: Port);
begin
  for i := 0 to DEPTH - 2 do
    if i + 1 < dat[p].count then dat[p].msg[i] := dat[p].msg[i + 1]; end;
  end;
  dat[p].count := dat[p].count - 1;
  undefine dat[p].msg[dat[p].count];
end;

procedure PushSnp(p: Port; k: SnpType; l: Line);
begin
  assert snp[p].count < DEPTH "snp credit overrun";
  snp[p].msg[snp[p].count].kind := k;
  snp[p].msg[snp[p].count].line := l;
  snp[p].count := snp[p].count + 1;
end;

procedure PopSnp(p: Port);
begin
  for i := 0 to DEPTH - 2 do
    if i + 1 < snp[p].count then snp[p].msg[i] := snp[p].msg[i + 1]; end;
  end;
  snp[p].count := snp[p].count - 1;
  undefine snp[p].msg[snp[p].count];
end;

procedure PushSrsp(p: Port; k: SrspType; l: Line; dirty: boolean; keepShared: boolean; d: Data);
var n: 0..SRSP_DEPTH;
begin
  n := srsp[p].count;
  assert n < SRSP_DEPTH "srsp credit overrun";
  srsp[p].msg[n].kind := k;
  srsp[p].msg[n].line := l;
  srsp[p].msg[n].dirty := dirty;
  srsp[p].msg[n].keepShared := keepShared;
  if k = SrspSnpData | k = SrspWbData then srsp[p].msg[n].data := d; end;
  srsp[p].count := n + 1;
end;

procedure PopSrsp(p: Port);
begin
  for i := 0 to SRSP_DEPTH - 2 do
    if i + 1 < srsp[p].count then srsp[p].msg[i] := srsp[p].msg[i + 1]; end;
  end;
  srsp[p].count := srsp[p].count - 1;
  undefine srsp[p].msg[srsp[p].count];
end;

function Transient(s: CacheState): boolean;
begin
  return s != I & s != S & s != E & s != M;
end;

function L1Requests(): 0..PORTS * LINES;
var n: 0..PORTS * LINES;
begin
  n := 0;
  for p: Port do
    for l: Line do
      if Transient(cache[p][l].state) then n := n + 1; end;
    end;
  end;
  return n;
end;

function IoRequests(): 0..LINES + 1;
var n: 0..LINES + 1;
begin
  n := 0;
  for l: Line do
    if ioWrite[l].state != IoIdle then n := n + 1; end;
  end;
  if ioRead.state != IoIdle then n := n + 1; end;
  return n;
end;

-- open requests are bounded to keep the state space small
function MayRequest(): boolean;
begin
  return L1Requests() < REQUESTS & L1Requests() + IoRequests() < OPEN_REQUESTS;
end;

function MayRequestIo(): boolean;
begin
  return IoRequests() < IO_REQUESTS & L1Requests() + IoRequests() < OPEN_REQUESTS;
end;

procedure SendRequest(p: Port; l: Line; k: ReqType);
begin
  assert !req[p][l].valid "second request to one line";
  req[p][l].valid := true;
  req[p][l].kind := k;
end;

-- directory

function Holder(l: Line; p: Port): boolean;
begin
  return (bank[l].hasOwner & bank[l].owner = p) | bank[l].sharer[p];
end;

function AnyHolder(l: Line): boolean;
begin
  return exists p: Port do Holder(l, p) end;
end;

function Holding(s: CacheState): boolean;
begin
  return s = S | s = E | s = M | s = SM_A | s = SA | s = EA | s = MA;
end;

procedure ClearOwner(l: Line);
begin
  bank[l].hasOwner := false;
  undefine bank[l].owner;
end;

procedure SetOwner(l: Line; p: Port);
begin
  bank[l].hasOwner := true;
  bank[l].owner := p;
end;

procedure ClearHolders(l: Line);
begin
  ClearOwner(l);
  for p: Port do bank[l].sharer[p] := false; end;
end;

procedure DropHolder(l: Line; p: Port);
begin
  if bank[l].hasOwner then
    if bank[l].owner = p then ClearOwner(l); end;
  end;
  bank[l].sharer[p] := false;
end;

-- memory writes

function VictimEntries(): 0..WRITES;
var n: 0..WRITES;
begin
  n := 0;
  for i := 0 to WRITES - 1 do
    if i < writes.count then
      if writes.entry[i].victim then n := n + 1; end;
    end;
  end;
  return n;
end;

function WriteFor(l: Line): boolean;
begin
  return exists i: 0..WRITES - 1 do i < writes.count & writes.entry[i].line = l end;
end;

function MatchFor(l: Line): boolean;
begin
  return exists i: 0..WRITES - 1 do
    i < writes.count & writes.entry[i].line = l & writes.entry[i].match
  end;
end;

function Matches(l: Line): 0..WRITES;
var n: 0..WRITES;
begin
  n := 0;
  for i := 0 to WRITES - 1 do
    if i < writes.count then
      if writes.entry[i].line = l & writes.entry[i].match then n := n + 1; end;
    end;
  end;
  return n;
end;

function OlderWrite(i: 0..WRITES - 1): boolean;
begin
  return exists j: 0..WRITES - 1 do j < i & writes.entry[j].line = writes.entry[i].line end;
end;

procedure AddWrite(l: Line; d: Data; victim: boolean; match: boolean; wait: boolean; dirty: boolean);
var n: 0..WRITES;
begin
  n := writes.count;
  assert n < WRITES "write queue overrun";
  writes.entry[n].line := l;
  writes.entry[n].data := d;
  writes.entry[n].victim := victim;
  writes.entry[n].match := match;
  writes.entry[n].wait := wait;
  writes.entry[n].dirty := dirty;
  writes.entry[n].open := false;
  writes.count := n + 1;
end;

procedure RemoveWrite(i: 0..WRITES - 1);
begin
  for j := 0 to WRITES - 2 do
    if j >= i & j + 1 < writes.count then writes.entry[j] := writes.entry[j + 1]; end;
  end;
  writes.count := writes.count - 1;
  undefine writes.entry[writes.count];
end;

-- a write makes every other copy of the line stale
procedure Supersede(l: Line);
begin
  for p: Port do
    if !isundefined(cache[p][l].data) then cache[p][l].data := false; end;
    for i := 0 to DEPTH - 1 do
      if i < dat[p].count then
        if dat[p].msg[i].line = l then dat[p].msg[i].data := false; end;
      end;
    end;
    for i := 0 to SRSP_DEPTH - 1 do
      if i < srsp[p].count then
        if srsp[p].msg[i].line = l & !isundefined(srsp[p].msg[i].data) then srsp[p].msg[i].data := false; end;
      end;
    end;
  end;
  if bank[l].present & !isundefined(bank[l].data) then bank[l].data := false; end;
  for i := 0 to WRITES - 1 do
    if i < writes.count then
      if writes.entry[i].line = l then writes.entry[i].data := false; end;
    end;
  end;
  memory[l] := false;
  flagValue[l] := false;
end;

-- way of the single-line bank

function VictimNeedsEntry(v: Line): boolean;
begin
  return bank[v].dirty | bank[v].hasOwner;
end;

function WayFor(l: Line): boolean;
begin
  for v: Line do
    if bank[v].present then
      if bank[v].kind != TxNone then return false; end;
      if VictimNeedsEntry(v) & !(VictimEntries() < VICTIMS & writes.count < WRITES) then
        return false;
      end;
    end;
  end;
  return true;
end;

procedure Victimize(v: Line);
var holders: boolean;
begin
  holders := AnyHolder(v);
  if VictimNeedsEntry(v) then
    AddWrite(v, bank[v].data, true, true, holders, bank[v].dirty);
  end;
  if holders then
    bank[v].kind := TxVictim;
    bank[v].phase := BackInv;
    undefine bank[v].who;
    for p: Port do
      if Holder(v, p) then
        bank[v].pending[p] := true;
        PushSnp(p, SnpInv, v);
      end;
    end;
  end;
  ClearHolders(v);
  bank[v].present := false;
  bank[v].dirty := false;
  undefine bank[v].data;
end;

procedure Allocate(l: Line);
begin
  for v: Line do
    if bank[v].present then Victimize(v); end;
  end;
  bank[l].present := true;
  bank[l].dirty := false;
  undefine bank[l].data;
end;

-- transactions

procedure Complete(l: Line);
begin
  if bank[l].count > 0 then
    bank[l].kind := bank[l].chain[0].kind;
    bank[l].who := bank[l].chain[0].who;
    bank[l].phase := Woken;
    for i := 0 to CHAIN - 2 do
      if i + 1 < bank[l].count then bank[l].chain[i] := bank[l].chain[i + 1]; end;
    end;
    bank[l].count := bank[l].count - 1;
    undefine bank[l].chain[bank[l].count];
  else
    bank[l].kind := TxNone;
    undefine bank[l].phase;
    undefine bank[l].who;
  end;
  bank[l].snooped := false;
end;

procedure Chain(l: Line; a: Agent; k: TxKind);
var n: 0..CHAIN;
begin
  n := bank[l].count;
  assert n < CHAIN "chain overrun";
  bank[l].chain[n].who := a;
  bank[l].chain[n].kind := k;
  bank[l].count := n + 1;
end;

procedure Start(l: Line; a: Agent; k: TxKind);
begin
  bank[l].kind := k;
  bank[l].who := a;
end;

function PortAgent(p: Port): Agent;
var a: Agent;
begin
  a.io := false;
  a.port := p;
  return a;
end;

function IoAgent(): Agent;
var a: Agent;
begin
  a.io := true;
  undefine a.port;
  return a;
end;

-- an atomic snoops its own requester as well
function SnoopExcept(l: Line): Agent;
begin
  if bank[l].kind = TxAtomic then return IoAgent(); end;
  return bank[l].who;
end;

-- flag check

function DataPending(m: Line): boolean;
begin
  return ioWrite[m].state != IoIdle & ioWrite[m].guarded;
end;

procedure ReadValue(p: Port; l: Line);
begin
  for m: Line do
    if m != l then
      assert !(seenFlag[p][m] & DataPending(l)) "core reads data older than a flag it has seen";
    end;
  end;
  if flagValue[l] then seenFlag[p][l] := true; end;
end;

procedure Finish(l: Line);
var p: Port;
begin
  switch bank[l].kind
  case TxReadShared:
    p := bank[l].who.port;
    if bank[l].snooped | AnyHolder(l) then
      bank[l].sharer[p] := true;
      PushDat(p, DatGrantS, l, bank[l].data);
    else
      SetOwner(l, p);
      PushDat(p, DatGrantE, l, bank[l].data);
    end;
    bank[l].phase := Ack;
  case TxReadUnique:
    p := bank[l].who.port;
    ClearHolders(l);
    SetOwner(l, p);
    PushDat(p, DatGrantM, l, bank[l].data);
    bank[l].phase := Ack;
  case TxUpgrade:
    p := bank[l].who.port;
    ClearHolders(l);
    SetOwner(l, p);
    PushRsp(p, RspGrantMNoData, l);
    bank[l].phase := Ack;
  case TxIoRead:
    assert bank[l].data "I/O read returns stale data";
    ioRead.state := IoIdle;
    undefine ioRead.line;
    Complete(l);
  case TxAtomic:
    p := bank[l].who.port;
    assert bank[l].data "atomic reads stale data";
    assert !AnyHolder(l) "atomic executes while an L1 holds the line";
    ReadValue(p, l);
    Supersede(l);
    bank[l].data := true;
    bank[l].dirty := true;
    PushRsp(p, RspAtomicResult, l);
    Complete(l);
  case TxIoWrite:
    if ioWrite[l].partial then
      assert bank[l].data "partial I/O write merges stale data";
    end;
    bank[l].phase := Ready;
  else
    error "finish of an idle line";
  end;
end;

procedure SnoopAll(l: Line; k: SnpType; except: Agent);
begin
  for q: Port do
    if Holder(l, q) & (except.io | q != except.port) then
      bank[l].pending[q] := true;
      PushSnp(q, k, l);
      bank[l].snooped := true;
    end;
  end;
end;

procedure Hit(l: Line);
var q: Port;
begin
  bank[l].snooped := false;
  switch bank[l].kind
  case TxReadShared, TxIoRead:
    if bank[l].hasOwner then
      q := bank[l].owner;
      assert bank[l].who.io | q != bank[l].who.port "read from the recorded owner";
      bank[l].pending[q] := true;
      PushSnp(q, SnpDown, l);
      bank[l].snooped := true;
    end;
  case TxReadUnique:
    assert !Holder(l, bank[l].who.port) "read unique from a recorded holder";
    if bank[l].hasOwner then
      q := bank[l].owner;
      bank[l].pending[q] := true;
      PushSnp(q, SnpFwd, l);
      bank[l].snooped := true;
    else
      SnoopAll(l, SnpInv, bank[l].who);
    end;
  case TxUpgrade, TxIoWrite, TxAtomic:
    SnoopAll(l, SnpInv, SnoopExcept(l));
  end;
  if bank[l].snooped then
    bank[l].phase := Snoop;
  else
    Finish(l);
  end;
end;

procedure Open(l: Line);
begin
  if bank[l].kind = TxUpgrade & !(bank[l].present & bank[l].sharer[bank[l].who.port]) then
    bank[l].kind := TxReadUnique;
  end;
  if bank[l].kind = TxIoWrite & !bank[l].present then
    -- a full write takes no data from a victim entry, which then no longer holds the only copy
    if !ioWrite[l].partial & FIX_IO_WRITE_UNMATCH then
      for i := 0 to WRITES - 1 do
        if i < writes.count then
          if writes.entry[i].line = l then writes.entry[i].match := false; end;
        end;
      end;
    end;
    -- an I/O write allocates only when a way is free at once, and otherwise writes memory at commit
    if WayFor(l) then Allocate(l); end;
    if ioWrite[l].partial then
      bank[l].phase := Fill;
    else
      bank[l].phase := Ready;
    end;
  elsif bank[l].present then
    Hit(l);
  elsif WayFor(l) then
    Allocate(l);
    bank[l].phase := Fill;
  else
    bank[l].phase := NeedWay;
  end;
end;

function CanOpen(l: Line; k: TxKind): boolean;
begin
  return k = TxIoWrite | bank[l].present | WayFor(l);
end;

function TxOf(k: ReqType): TxKind;
begin
  switch k
  case ReqReadShared: return TxReadShared;
  case ReqReadUnique: return TxReadUnique;
  case ReqUpgrade: return TxUpgrade;
  case ReqAtomic: return TxAtomic;
  else return TxNone;
  end;
end;

function OwnGrant(l: Line; p: Port): boolean;
begin
  return (bank[l].kind = TxReadShared | bank[l].kind = TxReadUnique | bank[l].kind = TxUpgrade)
       & bank[l].phase = Ack & !bank[l].who.io & bank[l].who.port = p;
end;

function RecordedHolder(l: Line; p: Port): boolean;
begin
  return Holder(l, p) | bank[l].pending[p];
end;

function RequestMoves(p: Port; l: Line): boolean;
begin
  switch req[p][l].kind
  case ReqWriteBack:
    if bank[l].kind = TxNone then return true; end;
    if OwnGrant(l, p) then return false; end;
    if FIX_WRITEBACK_HOLDER & RecordedHolder(l, p) then return false; end;
    return true;
  case ReqEvict:
    return true;
  else
    return bank[l].kind != TxNone | CanOpen(l, TxOf(req[p][l].kind));
  end;
end;

-- invariant helpers

function Writers(l: Line): 0..PORTS;
var n: 0..PORTS;
begin
  n := 0;
  for p: Port do
    if cache[p][l].state = E | cache[p][l].state = M | cache[p][l].state = EA | cache[p][l].state = MA then
      n := n + 1;
    end;
  end;
  return n;
end;

function Readers(l: Line): 0..PORTS;
var n: 0..PORTS;
begin
  n := 0;
  for p: Port do
    if cache[p][l].state = S | cache[p][l].state = SM_A | cache[p][l].state = SA then n := n + 1; end;
  end;
  return n;
end;

function Quiet(l: Line): boolean;
begin
  return !bank[l].present & bank[l].kind = TxNone & !WriteFor(l)
       & forall p: Port do
           cache[p][l].state != M & cache[p][l].state != MA & cache[p][l].state != MI_A
         end;
end;

startstate
begin
  for p: Port do
    for l: Line do
      cache[p][l].state := I;
      undefine cache[p][l].data;
      req[p][l].valid := false;
      undefine req[p][l].kind;
    end;
    rsp[p].count := 0;
    undefine rsp[p].msg;
    dat[p].count := 0;
    undefine dat[p].msg;
    snp[p].count := 0;
    undefine snp[p].msg;
    srsp[p].count := 0;
    undefine srsp[p].msg;
  end;
  for l: Line do
    bank[l].present := false;
    undefine bank[l].data;
    bank[l].dirty := false;
    bank[l].hasOwner := false;
    undefine bank[l].owner;
    for p: Port do
      bank[l].sharer[p] := false;
      bank[l].pending[p] := false;
    end;
    bank[l].kind := TxNone;
    undefine bank[l].phase;
    undefine bank[l].who;
    bank[l].snooped := false;
    bank[l].count := 0;
    undefine bank[l].chain;
    memory[l] := true;
    ioWrite[l].state := IoIdle;
    undefine ioWrite[l].partial;
    undefine ioWrite[l].id;
    undefine ioWrite[l].age;
    undefine ioWrite[l].failed;
    undefine ioWrite[l].flag;
    undefine ioWrite[l].guarded;
    flagValue[l] := false;
    for p: Port do seenFlag[p][l] := false; end;
  end;
  writes.count := 0;
  undefine writes.entry;
  ioRead.state := IoIdle;
  undefine ioRead.line;
end;

-- L1 caches

ruleset p: Port; l: Line do

  rule "l1 read shared"
    cache[p][l].state = I & MayRequest()
  ==>
  begin
    SendRequest(p, l, ReqReadShared);
    cache[p][l].state := IS_D;
  end;

  rule "l1 read unique"
    cache[p][l].state = I & MayRequest()
  ==>
  begin
    SendRequest(p, l, ReqReadUnique);
    cache[p][l].state := IM_D;
  end;

  rule "l1 upgrade"
    cache[p][l].state = S & MayRequest()
  ==>
  begin
    SendRequest(p, l, ReqUpgrade);
    cache[p][l].state := SM_A;
  end;

  rule "l1 atomic"
    ATOMICS & MayRequest()
    & (cache[p][l].state = I | cache[p][l].state = S | cache[p][l].state = E | cache[p][l].state = M)
  ==>
  begin
    SendRequest(p, l, ReqAtomic);
    switch cache[p][l].state
    case I: cache[p][l].state := IA;
    case S: cache[p][l].state := SA;
    case E: cache[p][l].state := EA;
    else cache[p][l].state := MA;
    end;
  end;

  rule "l1 store"
    cache[p][l].state = E | cache[p][l].state = M | cache[p][l].state = EA | cache[p][l].state = MA
  ==>
  begin
    Supersede(l);
    cache[p][l].data := true;
    if cache[p][l].state = E | cache[p][l].state = M then
      cache[p][l].state := M;
    else
      cache[p][l].state := MA;
    end;
  end;

  rule "l1 evict"
    (cache[p][l].state = S | cache[p][l].state = E) & MayRequest()
  ==>
  begin
    SendRequest(p, l, ReqEvict);
    if cache[p][l].state = S then cache[p][l].state := SI_A; else cache[p][l].state := EI_A; end;
    undefine cache[p][l].data;
  end;

  rule "l1 writeback"
    cache[p][l].state = M & MayRequest()
  ==>
  begin
    SendRequest(p, l, ReqWriteBack);
    cache[p][l].state := MI_A;
  end;

end;

ruleset p: Port do

  rule "l1 takes dat"
    dat[p].count > 0
  ==>
  var l: Line;
      k: DatType;
  begin
    l := dat[p].msg[0].line;
    k := dat[p].msg[0].kind;
    switch cache[p][l].state
    case IS_D:
      if k = DatGrantS then cache[p][l].state := S;
      elsif k = DatGrantE then cache[p][l].state := E;
      else error "GrantM for a read shared";
      end;
    case IM_D:
      if k != DatGrantM then error "GrantS or DatGrantE for a read unique"; end;
      cache[p][l].state := M;
    else
      error "grant on dat with no request";
    end;
    assert dat[p].msg[0].data "grant carries stale data";
    ReadValue(p, l);
    cache[p][l].data := dat[p].msg[0].data;
    PopDat(p);
    PushSrsp(p, SrspCompAck, l, false, false, false);
  end;

  rule "l1 takes rsp"
    rsp[p].count > 0
  ==>
  var l: Line;
  begin
    l := rsp[p].msg[0].line;
    switch rsp[p].msg[0].kind
    case RspGrantMNoData:
      if cache[p][l].state != SM_A then error "GrantM on rsp without an upgrade"; end;
      assert cache[p][l].data "upgrade keeps stale data";
      cache[p][l].state := M;
      PushSrsp(p, SrspCompAck, l, false, false, false);
    case RspWriteBackGo:
      if cache[p][l].state != MI_A then error "RspWriteBackGo without data to write"; end;
      PushSrsp(p, SrspWbData, l, true, false, cache[p][l].data);
      cache[p][l].state := I;
      undefine cache[p][l].data;
    case RspWriteBackAck:
      if cache[p][l].state != MI_A & cache[p][l].state != MI_S then error "RspWriteBackAck without a writeback"; end;
      cache[p][l].state := I;
      undefine cache[p][l].data;
    case RspEvictAck:
      if cache[p][l].state != EI_A & cache[p][l].state != SI_A & cache[p][l].state != II_A then
        error "RspEvictAck without an evict";
      end;
      cache[p][l].state := I;
    case RspAtomicResult:
      if cache[p][l].state != IA then error "atomic result without an atomic"; end;
      cache[p][l].state := I;
    end;
    PopRsp(p);
  end;

  rule "l1 takes snp"
    snp[p].count > 0
  ==>
  var l: Line;
      k: SnpType;
      hasData: boolean;
      dirty: boolean;
      keepShared: boolean;
      d: Data;
  begin
    l := snp[p].msg[0].line;
    k := snp[p].msg[0].kind;
    hasData := false;
    dirty := false;
    keepShared := false;
    d := false;
    switch cache[p][l].state
    case M, MA:
      hasData := true;
      dirty := true;
      d := cache[p][l].data;
      if k = SnpDown then
        keepShared := true;
        if cache[p][l].state = M then cache[p][l].state := S; else cache[p][l].state := SA; end;
      else
        if cache[p][l].state = M then cache[p][l].state := I; else cache[p][l].state := IA; end;
        undefine cache[p][l].data;
      end;
    case E, EA:
      if k = SnpFwd then
        hasData := true;
        d := cache[p][l].data;
      end;
      if k = SnpDown then
        keepShared := true;
        if cache[p][l].state = E then cache[p][l].state := S; else cache[p][l].state := SA; end;
      else
        if cache[p][l].state = E then cache[p][l].state := I; else cache[p][l].state := IA; end;
        undefine cache[p][l].data;
      end;
    case S, SA:
      if k != SnpInv then error "SnpDown or SnpFwd to a sharer"; end;
      if cache[p][l].state = S then cache[p][l].state := I; else cache[p][l].state := IA; end;
      undefine cache[p][l].data;
    case SM_A:
      if k != SnpInv then error "SnpDown or SnpFwd to a sharer with an upgrade"; end;
      cache[p][l].state := IM_D;
      undefine cache[p][l].data;
    case MI_A:
      hasData := true;
      dirty := true;
      d := cache[p][l].data;
      cache[p][l].state := MI_S;
      undefine cache[p][l].data;
    case EI_A:
      cache[p][l].state := II_A;
    case SI_A:
      if k != SnpInv then error "SnpDown or SnpFwd to an evicting sharer"; end;
      cache[p][l].state := II_A;
    case I, IS_D, IM_D, IA:
    else
      error "second snoop to a line already answered";
    end;
    PopSnp(p);
    if hasData then
      PushSrsp(p, SrspSnpData, l, dirty, keepShared, d);
    else
      PushSrsp(p, SrspSnpAck, l, false, keepShared, false);
    end;
  end;

end;

-- L2 bank, request side

ruleset p: Port; l: Line do

  rule "bank takes request"
    req[p][l].valid & RequestMoves(p, l)
  ==>
  begin
    switch req[p][l].kind
    case ReqWriteBack:
      if bank[l].kind = TxNone & bank[l].hasOwner & bank[l].owner = p then
        ClearOwner(l);
        Start(l, PortAgent(p), TxWriteBack);
        bank[l].phase := WbData;
        PushRsp(p, RspWriteBackGo, l);
      else
        PushRsp(p, RspWriteBackAck, l);
      end;
    case ReqEvict:
      DropHolder(l, p);
      PushRsp(p, RspEvictAck, l);
    else
      if bank[l].kind != TxNone then
        Chain(l, PortAgent(p), TxOf(req[p][l].kind));
      else
        Start(l, PortAgent(p), TxOf(req[p][l].kind));
        Open(l);
      end;
    end;
    req[p][l].valid := false;
    undefine req[p][l].kind;
  end;

end;

ruleset l: Line do

  rule "bank wakes chained request"
    bank[l].kind != TxNone & bank[l].phase = Woken
  ==>
  begin
    Open(l);
  end;

  rule "bank retries for a way"
    bank[l].kind != TxNone & bank[l].phase = NeedWay & WayFor(l)
  ==>
  begin
    Open(l);
  end;

  -- a woken request short of a way lets the first chained I/O write go ahead, because that
  -- write can be the one that the write holding the way waits for
  rule "bank lets I/O write pass a request short of a way"
    FIX_IO_BYPASS & bank[l].kind != TxNone & bank[l].phase = NeedWay
    & exists i: 0..CHAIN - 1 do i < bank[l].count & bank[l].chain[i].kind = TxIoWrite end
  ==>
  var first: 0..CHAIN - 1;
      found: boolean;
      held: Waiter;
  begin
    found := false;
    first := 0;
    for i := 0 to CHAIN - 1 do
      if !found & i < bank[l].count then
        if bank[l].chain[i].kind = TxIoWrite then
          first := i;
          found := true;
        end;
      end;
    end;
    held.who := bank[l].who;
    held.kind := bank[l].kind;
    for i := CHAIN - 1 to 1 by -1 do
      if i <= first then bank[l].chain[i] := bank[l].chain[i - 1]; end;
    end;
    bank[l].chain[0] := held;
    bank[l].kind := TxIoWrite;
    bank[l].who.io := true;
    undefine bank[l].who.port;
    bank[l].phase := Woken;
  end;

  rule "bank fills line"
    bank[l].kind != TxNone & bank[l].phase = Fill
    & (MatchFor(l) | !FIX_WRITE_HAZARD | !WriteFor(l))
  ==>
  var d: Data;
      taken: boolean;
  begin
    taken := false;
    d := memory[l];
    for i := 0 to WRITES - 1 do
      if !taken & i < writes.count then
        if writes.entry[i].line = l & writes.entry[i].match then
          d := writes.entry[i].data;
          writes.entry[i].match := false;
          taken := true;
        end;
      end;
    end;
    assert d "fill returns stale data";
    if bank[l].kind = TxIoWrite then
      bank[l].phase := Ready;
    else
      bank[l].data := d;
      bank[l].dirty := false;
      Finish(l);
    end;
  end;

  -- the ready then carries StatusBusError
  rule "memory fill for an I/O write fails"
    IO_ERRORS & bank[l].kind = TxIoWrite & bank[l].phase = Fill
    & !MatchFor(l) & (!FIX_WRITE_HAZARD | !WriteFor(l))
  ==>
  begin
    ioWrite[l].failed := true;
    bank[l].phase := Ready;
  end;

  -- the ready has reached the I/O port, which commits the writes of one ID in AW order
  rule "I/O write commits"
    bank[l].kind = TxIoWrite & bank[l].phase = Ready & (ioWrite[l].age = 0 | !FIX_IO_ID_ORDER)
    & (bank[l].present | ioWrite[l].failed | writes.count < WRITES)
  ==>
  begin
    assert forall p: Port do !Holding(cache[p][l].state) end "I/O write commits while an L1 holds the line";
    if ioWrite[l].failed then
      -- data discarded, and a way allocated for the write is given back
      if bank[l].present then
        bank[l].present := false;
        bank[l].dirty := false;
        undefine bank[l].data;
      end;
    else
      Supersede(l);
      if bank[l].present then
        bank[l].data := true;
        bank[l].dirty := true;
      else
        AddWrite(l, true, false, false, false, true);
      end;
      flagValue[l] := ioWrite[l].flag;
    end;
    for m: Line do
      if ioWrite[m].state != IoIdle & m != l then
        if ioWrite[m].id = ioWrite[l].id then ioWrite[m].age := 0; end;
      end;
    end;
    ioWrite[l].state := IoIdle;
    undefine ioWrite[l].partial;
    undefine ioWrite[l].id;
    undefine ioWrite[l].age;
    undefine ioWrite[l].failed;
    undefine ioWrite[l].flag;
    undefine ioWrite[l].guarded;
    Complete(l);
  end;

end;

-- L2 bank, response side

ruleset p: Port do

  rule "bank takes srsp"
    srsp[p].count > 0
  ==>
  var l: Line;
      m: SrspMsg;
      done: boolean;
  begin
    m := srsp[p].msg[0];
    l := m.line;
    switch m.kind
    case SrspCompAck:
      if !OwnGrant(l, p) then error "acknowledgment with no grant"; end;
      Complete(l);
    case SrspWbData:
      if !(bank[l].kind = TxWriteBack & bank[l].phase = WbData & bank[l].who.port = p) then
        error "writeback data not pulled";
      end;
      bank[l].data := m.data;
      bank[l].dirty := true;
      Complete(l);
    case SrspSnpAck, SrspSnpData:
      if !bank[l].pending[p] then error "snoop response with no snoop"; end;
      bank[l].pending[p] := false;
      if bank[l].kind = TxVictim then
        done := forall q: Port do !bank[l].pending[q] end;
        for i := 0 to WRITES - 1 do
          if i < writes.count then
            if writes.entry[i].line = l & writes.entry[i].wait then
              if m.kind = SrspSnpData & m.dirty then
                writes.entry[i].data := m.data;
                writes.entry[i].dirty := true;
              end;
              if done then writes.entry[i].wait := false; end;
            end;
          end;
        end;
        if done then
          for i := WRITES - 1 to 0 by -1 do
            if i < writes.count then
              if writes.entry[i].line = l & !writes.entry[i].dirty then RemoveWrite(i); end;
            end;
          end;
          Complete(l);
        end;
      else
        -- an Evict decided ahead of this response has already removed the holder
        if m.keepShared then
          if !FIX_EVICT_BEFORE_RESPONSE | (bank[l].hasOwner & bank[l].owner = p) then
            ClearOwner(l);
            bank[l].sharer[p] := true;
          end;
        else
          DropHolder(l, p);
        end;
        if m.kind = SrspSnpData then
          if m.dirty then
            bank[l].data := m.data;
            bank[l].dirty := true;
          else
            assert m.data & bank[l].data "clean snoop data is not current";
          end;
        end;
        if forall q: Port do !bank[l].pending[q] end then Finish(l); end;
      end;
    end;
    PopSrsp(p);
  end;

end;

-- memory

ruleset i: 0..WRITES - 1 do

  rule "memory takes write"
    !VICTIM_IN_FLIGHT & i < writes.count & !writes.entry[i].wait & (!FIX_WRITE_HAZARD | !OlderWrite(i))
  ==>
  begin
    memory[writes.entry[i].line] := writes.entry[i].data;
    RemoveWrite(i);
  end;

  -- a victim entry keeps matching while its write is open
  rule "memory write sent"
    VICTIM_IN_FLIGHT & i < writes.count & !writes.entry[i].wait & !writes.entry[i].open
    & (!FIX_WRITE_HAZARD | !OlderWrite(i))
  ==>
  begin
    writes.entry[i].open := true;
  end;

  rule "memory answers write"
    VICTIM_IN_FLIGHT & i < writes.count & writes.entry[i].open
  ==>
  begin
    memory[writes.entry[i].line] := writes.entry[i].data;
    RemoveWrite(i);
  end;

  -- the victim buffer is nearly full
  rule "pressure release"
    VICTIM_IN_FLIGHT & i < writes.count & writes.entry[i].open & writes.entry[i].match
  ==>
  begin
    writes.entry[i].match := false;
  end;

end;

-- I/O port with IO_IDS write IDs and one read ID, each request taken by its bank as it is sent

ruleset l: Line; partial: boolean; id: 0..IO_IDS - 1 do

  rule "dma write"
    ioWrite[l].state = IoIdle & MayRequestIo()
  ==>
  begin
    ioWrite[l].state := IoAccepted;
    ioWrite[l].partial := partial;
    ioWrite[l].id := id;
    ioWrite[l].failed := false;
    ioWrite[l].age := 0;
    ioWrite[l].flag := false;
    ioWrite[l].guarded := false;
    for m: Line do
      if ioWrite[m].state != IoIdle & m != l then
        if ioWrite[m].id = id then ioWrite[l].age := 1; end;
      end;
    end;

    -- the flag check runs only with two IDs, so that the one-ID runs keep their state space
    if IO_IDS > 1 & ioWrite[l].age = 1 then
      ioWrite[l].flag := true;
      for m: Line do
        if ioWrite[m].state != IoIdle & m != l then
          if ioWrite[m].id = id then ioWrite[m].guarded := true; end;
        end;
      end;
      for p: Port do seenFlag[p][l] := false; end;
    end;

    if bank[l].kind != TxNone then
      Chain(l, IoAgent(), TxIoWrite);
    else
      Start(l, IoAgent(), TxIoWrite);
      Open(l);
    end;
  end;

end;

ruleset l: Line do

  rule "dma read"
    IO_READS & ioRead.state = IoIdle & MayRequestIo() & (bank[l].kind != TxNone | CanOpen(l, TxIoRead))
  ==>
  begin
    ioRead.state := IoAccepted;
    ioRead.line := l;
    if bank[l].kind != TxNone then
      Chain(l, IoAgent(), TxIoRead);
    else
      Start(l, IoAgent(), TxIoRead);
      Open(l);
    end;
  end;

end;

-- properties

invariant "single writer or many readers"
  forall l: Line do
    Writers(l) <= 1 & (Writers(l) = 1 -> Readers(l) = 0)
  end;

invariant "every holder sees the latest write"
  forall p: Port do forall l: Line do
    Holding(cache[p][l].state) -> cache[p][l].data
  end end;

invariant "directory covers every holder"
  forall p: Port do forall l: Line do
    (cache[p][l].state = S | cache[p][l].state = SA) -> (bank[l].sharer[p] | bank[l].pending[p])
  end end
  &
  forall p: Port do forall l: Line do
    cache[p][l].state = SM_A -> (Holder(l, p) | bank[l].pending[p])
  end end
  &
  forall p: Port do forall l: Line do
    (cache[p][l].state = E | cache[p][l].state = M | cache[p][l].state = EA | cache[p][l].state = MA)
      -> ((bank[l].hasOwner & bank[l].owner = p) | bank[l].pending[p])
  end end;

invariant "owner excludes sharers"
  forall l: Line do
    bank[l].hasOwner -> forall p: Port do !bank[l].sharer[p] end
  end;

invariant "a victim hit is the only copy"
  forall l: Line do
    MatchFor(l) -> (!bank[l].present | (bank[l].kind != TxNone & bank[l].phase = Fill))
  end;

invariant "no dirty data lost"
  forall l: Line do Quiet(l) -> memory[l] end;

invariant "one matchable victim entry per line"
  forall l: Line do Matches(l) <= 1 end;

invariant "a core that has seen a flag holds no older data"
  forall p: Port do forall l: Line do forall m: Line do
    (m != l & seenFlag[p][l] & DataPending(m)) -> !Holding(cache[p][m].state)
  end end end;
