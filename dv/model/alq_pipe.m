const
  PORTS: 2;
  LINES: 3;
  WAYS: 2;
  ENTRIES: 2;
  VICTIMS: 1;

  -- verification aids only: setting one to false removes a fix, and the run must then fail
  FIX_AHEAD_MATCH: true;
  FIX_SAME_CYCLE_HEAD: true;
  FIX_EARLY_COMPLETION: true;
  FIX_ROW_MERGE: true;
  FIX_VICTIM_LOCK: true;

type
  Port: scalarset(PORTS);
  Line: scalarset(LINES);
  Way: 0..WAYS - 1;
  Entry: 0..ENTRIES - 1;
  EventPick: 0..ENTRIES;

  Kind: enum { ReadShared, ReadUnique };
  Hold: enum { None, Shared, Owned };
  Source: enum { NewRequest, Wake, Resume, Install };
  EntryState: enum { Waiting, Issue, Busy, Snoop, Fill, Ack, Linger };
  PortState: enum { Idle, Queued, InPipe, Accepted };
  SnoopKind: enum { SnpInv, SnpDown, SnpFwd };

  Dir: record
    valid: boolean;
    hasOwner: boolean;
    owner: Port;
    sharer: array[Port] of boolean;
  end;

  Row: array[Way] of Dir;

  Op: record
    valid: boolean;
    source: Source;
    port: Port;
    line: Line;
    kind: Kind;
    entry: Entry;
    view: Row;
    hit: boolean;
    way: Way;
    hasTail: boolean;
    tail: Entry;
    ahead: boolean;
    hasVictim: boolean;
    victimWay: Way;
  end;

  TrackerEntry: record
    valid: boolean;
    state: EntryState;
    issue: Source;
    line: Line;
    port: Port;
    kind: Kind;
    way: Way;
    hasPrev: boolean;
    prev: Entry;
    hasVictim: boolean;
    victim: Line;
    backInv: array[Port] of boolean;
    snoop: array[Port] of boolean;
    snoopKind: SnoopKind;
  end;

  Tracker: array[Entry] of TrackerEntry;

var
  holds: array[Port] of array[Line] of Hold;
  ports: array[Port] of record state: PortState; line: Line; kind: Kind; end;
  tags: array[Way] of Line;
  rows: Row;
  landing: record valid: boolean; row: Row; end;
  plru: Way;
  stage: array[0..3] of Op;
  tracker: Tracker;
  lastAlloc: record valid: boolean; entry: Entry; line: Line; end;
  victims: 0..VICTIMS;

-- helpers

procedure ClearOp(var op: Op);
begin
  undefine op;
  op.valid := false;
end;

procedure ClearEntry(e: Entry);
begin
  undefine tracker[e];
  tracker[e].valid := false;
end;

function AnyBackInv(t: Tracker; e: Entry): boolean;
begin
  return t[e].valid & t[e].hasVictim & exists q: Port do t[e].backInv[q] end;
end;

-- an entry holds line x as its own line, or as the victim of its miss until the back-invalidation ends
function Locks(t: Tracker; e: Entry; x: Line; victimLock: boolean): boolean;
begin
  if !t[e].valid then return false; end;
  if t[e].line = x & t[e].state != Linger then return true; end;
  return victimLock & t[e].hasVictim & t[e].victim = x & AnyBackInv(t, e);
end;

function Successor(t: Tracker; e: Entry; x: Line): boolean;
begin
  return exists f: Entry do
    t[f].valid & t[f].state = Waiting & t[f].hasPrev & t[f].prev = e & t[f].line = x
  end;
end;

function AnyHolder(d: Dir): boolean;
begin
  return d.hasOwner | exists q: Port do d.sharer[q] end;
end;

function OtherWay(w: Way): Way;
begin
  return (w + 1) % WAYS;
end;

function FreeEntries(exclude: EventPick): 0..ENTRIES;
var n: 0..ENTRIES;
begin
  n := 0;
  for e: Entry do
    if !tracker[e].valid & e != exclude then n := n + 1; end;
  end;
  return n;
end;

function FreeEntry(exclude: EventPick): Entry;
begin
  for e: Entry do
    if !tracker[e].valid & e != exclude then return e; end;
  end;
  error "no free tracker entry";
end;

procedure WakeNext(x: Line; e: Entry);
begin
  for f: Entry do
    if tracker[f].valid & tracker[f].state = Waiting & tracker[f].hasPrev then
      if tracker[f].prev = e & tracker[f].line = x then
        tracker[f].state := Issue;
        tracker[f].issue := Wake;
        tracker[f].hasPrev := false;
        undefine tracker[f].prev;
      end;
    end;
  end;
end;

procedure Replay(var op: Op);
begin
  if op.source = NewRequest then
    ports[op.port].state := Queued;
  else
    tracker[op.entry].state := Issue;
  end;
end;

startstate
begin
  for p: Port do
    for l: Line do holds[p][l] := None; end;
    ports[p].state := Idle;
    undefine ports[p].line;
    undefine ports[p].kind;
  end;
  for w: Way do
    undefine tags[w];
    undefine rows[w];
    rows[w].valid := false;
  end;
  undefine landing;
  landing.valid := false;
  plru := 0;
  for s := 0 to 3 do ClearOp(stage[s]); end;
  for e: Entry do ClearEntry(e); end;
  undefine lastAlloc;
  lastAlloc.valid := false;
  victims := 0;
end;

-- requesters

ruleset p: Port; l: Line; k: Kind do

  rule "port request"
    ports[p].state = Idle & (k = ReadUnique | holds[p][l] = None) & holds[p][l] != Owned
  ==>
  begin
    ports[p].state := Queued;
    ports[p].line := l;
    ports[p].kind := k;
  end;

end;

rule "victim buffer drains"
  victims > 0
==>
begin
  victims := victims - 1;
end;

-- one clock of the lookup pipe

ruleset event: EventPick; backInv: boolean; take: Port do

  rule "clock"
    (event = ENTRIES -> !backInv)
    & (event < ENTRIES ->
        (backInv & AnyBackInv(tracker, event))
        | (!backInv & tracker[event].valid
           & (tracker[event].state = Snoop | tracker[event].state = Fill | tracker[event].state = Ack)))
    & (ports[take].state = Queued | forall p: Port do ports[p].state != Queued end)
  ==>
  var
    before: Tracker;
    previous: record valid: boolean; entry: Entry; line: Line; end;
    op: Op;
    d: Dir;
    row: Row;
    write: boolean;
    flush: boolean;
    replay: boolean;
    freed: EventPick;
    pred: Entry;
    hasPred: boolean;
    head: boolean;
    e: Entry;
    w: Way;
    x: Line;
    p: Port;
    busy: array[Way] of boolean;
    found: boolean;
  begin
    before := tracker;
    op := stage[3];
    write := false;
    flush := false;
    freed := ENTRIES;

    -- completions and responses of this cycle
    if event < ENTRIES then
      e := event;
      x := tracker[e].line;
      if backInv then
        for q: Port do
          if tracker[e].backInv[q] then holds[q][tracker[e].victim] := None; end;
          tracker[e].backInv[q] := false;
        end;
        WakeNext(tracker[e].victim, e);
        tracker[e].hasVictim := false;
        undefine tracker[e].victim;
        if tracker[e].state = Linger then
          ClearEntry(e);
          freed := e;
        end;
      else
        switch tracker[e].state
        case Snoop:
          for q: Port do
            if tracker[e].snoop[q] then
              if tracker[e].snoopKind = SnpDown then holds[q][x] := Shared; else holds[q][x] := None; end;
            end;
          end;
          tracker[e].state := Issue;
          tracker[e].issue := Resume;
        case Fill:
          tracker[e].state := Issue;
          tracker[e].issue := Install;
        case Ack:
          ports[tracker[e].port].state := Idle;
          undefine ports[tracker[e].port].line;
          undefine ports[tracker[e].port].kind;
          WakeNext(x, e);
          if AnyBackInv(tracker, e) then
            tracker[e].state := Linger;
          else
            ClearEntry(e);
            freed := e;
          end;
        end;
      end;
    end;

    -- P3
    previous := lastAlloc;
    undefine lastAlloc;
    lastAlloc.valid := false;
    if op.valid then
      replay := false;
      x := op.line;
      p := op.port;
      row := op.view;
      hasPred := false;
      head := false;

      if op.source = NewRequest then
        if FIX_AHEAD_MATCH & op.ahead & previous.valid & previous.line = x then
          pred := previous.entry;
          hasPred := true;
        elsif op.hasTail then
          pred := op.tail;
          hasPred := true;
        end;
        -- a predecessor that completed since P2, or completes now, can no longer wake this one
        if hasPred & FIX_EARLY_COMPLETION then
          head := !Locks(tracker, pred, x, FIX_VICTIM_LOCK);
        elsif hasPred & FIX_SAME_CYCLE_HEAD & event = pred then
          head := (!backInv & before[pred].state = Ack & before[pred].line = x)
                | (backInv & before[pred].hasVictim & before[pred].victim = x);
        end;
        if head then hasPred := false; end;
        if FreeEntries(freed) = 0 then
          replay := true;
        elsif hasPred | head then
          e := FreeEntry(freed);
          tracker[e].valid := true;
          tracker[e].line := x;
          tracker[e].port := p;
          tracker[e].kind := op.kind;
          tracker[e].hasVictim := false;
          for q: Port do
            tracker[e].backInv[q] := false;
            tracker[e].snoop[q] := false;
          end;
          if head then
            tracker[e].state := Issue;
            tracker[e].issue := Wake;
            tracker[e].hasPrev := false;
          else
            tracker[e].state := Waiting;
            tracker[e].hasPrev := true;
            tracker[e].prev := pred;
          end;
          ports[p].state := Accepted;
          lastAlloc.valid := true;
          lastAlloc.entry := e;
          lastAlloc.line := x;
        end;
      end;

      if !replay & !hasPred & !head & (op.source = NewRequest | op.source = Wake) then
        if !op.hit & (!op.hasVictim | (row[op.victimWay].valid & row[op.victimWay].hasOwner & victims = VICTIMS)) then
          replay := true;
        else
          if op.source = NewRequest then
            e := FreeEntry(freed);
            tracker[e].valid := true;
            tracker[e].line := x;
            tracker[e].port := p;
            tracker[e].kind := op.kind;
            tracker[e].hasPrev := false;
            tracker[e].hasVictim := false;
            for q: Port do
              tracker[e].backInv[q] := false;
              tracker[e].snoop[q] := false;
            end;
            ports[p].state := Accepted;
            lastAlloc.valid := true;
            lastAlloc.entry := e;
            lastAlloc.line := x;
          else
            e := op.entry;
          end;

          if op.hit then
            w := op.way;
            d := row[w];
            tracker[e].way := w;
            plru := OtherWay(w);
            if d.hasOwner & d.owner != p then
              tracker[e].snoop[d.owner] := true;
              if op.kind = ReadShared then
                tracker[e].snoopKind := SnpDown;
              else
                tracker[e].snoopKind := SnpFwd;
              end;
              tracker[e].state := Snoop;
            elsif op.kind = ReadUnique & exists q: Port do d.sharer[q] & q != p end then
              for q: Port do
                if d.sharer[q] & q != p then tracker[e].snoop[q] := true; end;
              end;
              tracker[e].snoopKind := SnpInv;
              tracker[e].state := Snoop;
            else
              assert !(d.hasOwner & op.kind = ReadShared) "read shared from the recorded owner";
              if op.kind = ReadShared & AnyHolder(d) then
                row[w].sharer[p] := true;
                holds[p][x] := Shared;
              else
                for q: Port do row[w].sharer[q] := false; end;
                row[w].hasOwner := true;
                row[w].owner := p;
                holds[p][x] := Owned;
              end;
              write := true;
              tracker[e].state := Ack;
            end;
          else
            w := op.victimWay;
            d := row[w];
            tracker[e].way := w;
            plru := OtherWay(w);
            if d.valid then
              if d.hasOwner then victims := victims + 1; end;
              if AnyHolder(d) then
                tracker[e].hasVictim := true;
                tracker[e].victim := tags[w];
                for q: Port do
                  tracker[e].backInv[q] := (d.hasOwner & d.owner = q) | d.sharer[q];
                end;
              end;
            end;
            tags[w] := x;
            undefine row[w];
            row[w].valid := true;
            row[w].hasOwner := false;
            for q: Port do row[w].sharer[q] := false; end;
            write := true;
            flush := true;
            tracker[e].state := Fill;
          end;
        end;
      end;

      if op.source = Resume then
        e := op.entry;
        w := tracker[e].way;
        if op.kind = ReadShared then
          if row[w].hasOwner then
            row[w].sharer[row[w].owner] := true;
            row[w].hasOwner := false;
            undefine row[w].owner;
          end;
          row[w].sharer[p] := true;
          holds[p][x] := Shared;
        else
          for q: Port do row[w].sharer[q] := false; end;
          row[w].hasOwner := true;
          row[w].owner := p;
          holds[p][x] := Owned;
        end;
        write := true;
        tracker[e].state := Ack;
      end;

      if op.source = Install then
        e := op.entry;
        w := tracker[e].way;
        assert !AnyHolder(row[w]) "fill into a way with holders";
        row[w].hasOwner := true;
        row[w].owner := p;
        holds[p][x] := Owned;
        write := true;
        tracker[e].state := Ack;
      end;

      if replay then Replay(op); end;
    end;

    -- P2
    if stage[2].valid then
      x := stage[2].line;
      stage[2].hit := false;
      for v: Way do
        if stage[2].view[v].valid & tags[v] = x then
          stage[2].hit := true;
          stage[2].way := v;
        end;
      end;
      stage[2].hasTail := false;
      for f: Entry do
        if Locks(before, f, x, FIX_VICTIM_LOCK) & !Successor(before, f, x) then
          stage[2].hasTail := true;
          stage[2].tail := f;
        end;
      end;
      stage[2].ahead := op.valid & op.line = x;
      for v: Way do
        busy[v] := false;
        if stage[2].view[v].valid then
          for f: Entry do
            if Locks(before, f, tags[v], true) then busy[v] := true; end;
          end;
        end;
      end;
      if op.valid then
        if op.hit then busy[op.way] := true; elsif op.hasVictim then busy[op.victimWay] := true; end;
      end;
      stage[2].hasVictim := false;
      found := false;
      for v: Way do
        if !found & !stage[2].view[v].valid & !busy[v] then
          stage[2].hasVictim := true;
          stage[2].victimWay := v;
          found := true;
        end;
      end;
      if !found & !busy[plru] then
        stage[2].hasVictim := true;
        stage[2].victimWay := plru;
        found := true;
      end;
      if !found & !busy[OtherWay(plru)] then
        stage[2].hasVictim := true;
        stage[2].victimWay := OtherWay(plru);
      end;
    end;

    -- P1 reads the row as it stood before the write that lands this cycle
    if stage[1].valid then
      stage[1].view := rows;
      if FIX_ROW_MERGE & landing.valid then stage[1].view := landing.row; end;
    end;

    -- state row write and forwarding
    if landing.valid then rows := landing.row; end;
    if write then
      if stage[2].valid then stage[2].view := row; end;
      if stage[1].valid then stage[1].view := row; end;
      landing.valid := true;
      landing.row := row;
    else
      undefine landing;
      landing.valid := false;
    end;

    -- advance
    if flush then
      for s := 0 to 2 do
        if stage[s].valid then Replay(stage[s]); end;
      end;
    end;
    stage[3] := stage[2];
    stage[2] := stage[1];
    stage[1] := stage[0];
    if flush then
      ClearOp(stage[3]);
      ClearOp(stage[2]);
      ClearOp(stage[1]);
    end;
    ClearOp(stage[0]);

    -- P0 issue: tracker first, then the arbiter
    if !flush then
      found := false;
      for f: Entry do
        if !found & tracker[f].valid & tracker[f].state = Issue then
          found := true;
          tracker[f].state := Busy;
          stage[0].valid := true;
          stage[0].source := tracker[f].issue;
          stage[0].entry := f;
          stage[0].port := tracker[f].port;
          stage[0].line := tracker[f].line;
          stage[0].kind := tracker[f].kind;
        end;
      end;
      if !found & ports[take].state = Queued then
        ports[take].state := InPipe;
        stage[0].valid := true;
        stage[0].source := NewRequest;
        stage[0].port := take;
        stage[0].line := ports[take].line;
        stage[0].kind := ports[take].kind;
      end;
    end;
  end;

end;

-- properties

invariant "single writer or many readers"
  forall l: Line do
    (exists p: Port do holds[p][l] = Owned end)
      -> forall p: Port do forall q: Port do
           (holds[p][l] != None & holds[q][l] != None) -> p = q
         end end
  end;

invariant "one active transaction per line"
  forall l: Line do forall e: Entry do forall f: Entry do
    (Locks(tracker, e, l, true) & tracker[e].state != Waiting
     & Locks(tracker, f, l, true) & tracker[f].state != Waiting) -> e = f
  end end end;

invariant "every waiting entry has a live predecessor"
  forall e: Entry do
    (tracker[e].valid & tracker[e].state = Waiting)
      -> (tracker[e].hasPrev & Locks(tracker, tracker[e].prev, tracker[e].line, true))
  end;

invariant "chains do not fork"
  forall e: Entry do forall f: Entry do
    (e != f & tracker[e].valid & tracker[f].valid
     & tracker[e].state = Waiting & tracker[f].state = Waiting
     & tracker[e].hasPrev & tracker[f].hasPrev
     & tracker[e].line = tracker[f].line)
      -> tracker[e].prev != tracker[f].prev
  end end;

liveness "every request completes"
  forall p: Port do ports[p].state = Idle end;
