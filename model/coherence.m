-- CONSTANTS

const
  CORES: 2;
  LINES: 2;
  QUEUE_DEPTH: 4;
  REQUESTS_PER_CORE: 1;          -- over both lines

-- TYPES

type
  Core: scalarset(CORES);
  Line: scalarset(LINES);
  Value: boolean;                -- data equals the latest write
  Way: 0..1;                     -- way 0 SRAM, way 1 MRAM
  Placement: 0..2;               -- 0 no allocation or bypass, 1 SRAM way, 2 MRAM way
  QueueIndex: 0..QUEUE_DEPTH-1;
  QueueCount: 0..QUEUE_DEPTH;
  CoreCount: 0..CORES;

  L1State: enum {I, S, E, M};
  Request: enum {NoRequest, ReadShared, ReadUnique, CleanUnique, WriteBack,
                 Evict, Atomic, CleanShared, CleanInvalid, BackInvalidate};
  Buffer: enum {BufferEmpty, BufferDirty, BufferClean, BufferGone};
  Snoop: enum {SnpShared, SnpInvalid, SnpClean};
  SnoopReply: enum {NoReply, ReplyMiss, ReplyClean, ReplyDirty};
  MessageKind: enum {ResponseData, ResponseAck, SnoopMessage};

  Message: record
    kind: MessageKind;
    line: Line;
    request: Request;
    grant: L1State;
    data: Value;
    snoop: Snoop;
  end;

  L1Line: record
    state: L1State;
    data: Value;
    pending: Request;
    buffer: Buffer;              -- write-back buffer, kept until the ack
    bufferData: Value;
  end;

  RequestSlot: record
    kind: Request;
    data: Value;
  end;

  ReplySlot: record
    kind: SnoopReply;
    data: Value;
  end;

  WayEntry: record
    valid: boolean;
    reserved: boolean;           -- held for a pending fill
    line: Line;
    dirty: boolean;
    data: Value;
  end;

  FilterEntry: record
    valid: boolean;
    line: Line;
    present: array[Core] of boolean;
    exclusive: boolean;
  end;

  Transaction: record
    kind: Request;
    requester: Core;
    snoop: Snoop;
    target: array[Core] of boolean;
    waiting: array[Core] of boolean;
    memoryRead: boolean;
    withData: boolean;
    bypass: boolean;
  end;

  OrderedQueue: record
    count: QueueCount;
    slot: array[QueueIndex] of Message;
  end;

-- STATE

var
  l1: array[Core] of array[Line] of L1Line;
  requestIn: array[Core] of array[Line] of RequestSlot;
  replyIn: array[Core] of array[Line] of ReplySlot;
  toCore: array[Core] of OrderedQueue;
  ways: array[Way] of WayEntry;
  filter: FilterEntry;
  transaction: array[Line] of Transaction;
  memory: array[Line] of Value;
  migrating: boolean;
  migrationBuffer: array[Way] of Value;

-- HOME QUERIES

function HasLine(l: Line): boolean;
begin
  return exists w: Way do ways[w].valid & ways[w].line = l endexists;
end;

function WayOf(l: Line): Way;
begin
  for w: Way do
    if ways[w].valid & ways[w].line = l then
      return w;
    endif;
  end;
  error "line not in the L2";
end;

function Busy(l: Line): boolean;
begin
  return transaction[l].kind != NoRequest | (migrating & HasLine(l));
end;

function FilterHas(l: Line): boolean;
begin
  return filter.valid & filter.line = l;
end;

function Listed(c: Core; l: Line): boolean;
begin
  return FilterHas(l) & filter.present[c];
end;

function OwnedByCore(l: Line): boolean;
begin
  return FilterHas(l) & filter.exclusive;
end;

function OtherListed(c: Core; l: Line): boolean;
begin
  return exists d: Core do d != c & Listed(d, l) endexists;
end;

function TargetCount(l: Line): CoreCount;
var n: CoreCount;
begin
  n := 0;
  for c: Core do
    if transaction[l].target[c] then
      n := n + 1;
    endif;
  end;
  return n;
end;

function NoneWaiting(l: Line): boolean;
begin
  return forall c: Core do !transaction[l].waiting[c] endforall;
end;

function NeedsData(l: Line): boolean;
begin
  return transaction[l].kind = ReadShared | transaction[l].kind = ReadUnique
       | transaction[l].kind = Atomic
       | (transaction[l].kind = CleanUnique & transaction[l].withData);
end;

function NeedsWay(c: Core; l: Line; kind: Request): boolean;
begin
  return !HasLine(l)
       & (kind = ReadShared | kind = ReadUnique | kind = Atomic
          | (kind = CleanUnique & !Listed(c, l))
          | (kind = WriteBack & Listed(c, l) & OwnedByCore(l)));
end;

function WayFree(w: Way): boolean;
begin
  return !migrating & !ways[w].valid & !ways[w].reserved;
end;

function PlacementAllowed(c: Core; l: Line; place: Placement): boolean;
var kind: Request;
begin
  kind := requestIn[c][l].kind;
  if !NeedsWay(c, l, kind) then
    return place = 0;
  elsif place = 0 then
    return kind != Atomic;
  else
    return WayFree(place - 1);
  endif;
end;

-- A request that needs a filter entry waits while the only entry belongs to
-- a line that is itself busy, because that entry cannot be the victim.
function FilterAllowed(c: Core; l: Line): boolean;
var kind: Request;
begin
  kind := requestIn[c][l].kind;
  if kind = ReadShared | kind = ReadUnique | kind = CleanUnique then
    return !filter.valid | filter.line = l | !Busy(filter.line);
  else
    return true;
  endif;
end;

-- ORDERED QUEUE TO EACH CORE

procedure Push(c: Core; m: Message);
begin
  assert toCore[c].count < QUEUE_DEPTH "queue to core overflows";
  toCore[c].slot[toCore[c].count] := m;
  toCore[c].count := toCore[c].count + 1;
end;

procedure SendSnoop(c: Core; l: Line; k: Snoop);
var m: Message;
begin
  undefine m;
  m.kind := SnoopMessage;
  m.line := l;
  m.snoop := k;
  Push(c, m);
end;

procedure SendData(c: Core; l: Line; r: Request; g: L1State; v: Value);
var m: Message;
begin
  undefine m;
  m.kind := ResponseData;
  m.line := l;
  m.request := r;
  m.grant := g;
  m.data := v;
  Push(c, m);
end;

procedure SendAck(c: Core; l: Line; r: Request);
var m: Message;
begin
  undefine m;
  m.kind := ResponseAck;
  m.line := l;
  m.request := r;
  Push(c, m);
end;

-- A new write makes every other copy of the line stale.
procedure Supersede(l: Line);
begin
  for c: Core do
    if l1[c][l].state != I then
      l1[c][l].data := false;
    endif;
    if l1[c][l].buffer = BufferDirty | l1[c][l].buffer = BufferClean then
      l1[c][l].bufferData := false;
    endif;
    if requestIn[c][l].kind = WriteBack then
      requestIn[c][l].data := false;
    endif;
    if replyIn[c][l].kind = ReplyDirty then
      replyIn[c][l].data := false;
    endif;
    for i: QueueIndex do
      if i < toCore[c].count then
        if toCore[c].slot[i].kind = ResponseData & toCore[c].slot[i].line = l then
          toCore[c].slot[i].data := false;
        endif;
      endif;
    end;
  end;
  for w: Way do
    if ways[w].valid & ways[w].line = l then
      ways[w].data := false;
      if migrating then
        migrationBuffer[w] := false;
      endif;
    endif;
  end;
  memory[l] := false;
end;

-- HOME UPDATES

procedure ClearFilter();
begin
  undefine filter;
  filter.valid := false;
end;

procedure RemoveHolder(c: Core; l: Line);
begin
  if Listed(c, l) then
    filter.present[c] := false;
    filter.exclusive := false;
  endif;
end;

procedure FreeIfEmpty(l: Line);
begin
  if FilterHas(l) & forall c: Core do !filter.present[c] endforall then
    ClearFilter();
  endif;
end;

procedure ClearWay(w: Way);
begin
  undefine ways[w];
  ways[w].valid := false;
  ways[w].reserved := false;
end;

procedure FillWay(w: Way; l: Line; v: Value; d: boolean);
begin
  ways[w].valid := true;
  ways[w].reserved := false;
  ways[w].line := l;
  ways[w].data := v;
  ways[w].dirty := d;
end;

-- Snoop data never allocates, so it goes to the L2 copy or to memory.
procedure TakeSnoopData(l: Line; v: Value);
begin
  if HasLine(l) then
    ways[WayOf(l)].data := v;
    ways[WayOf(l)].dirty := true;
  else
    memory[l] := v;
  endif;
end;

procedure Finish(l: Line);
begin
  undefine transaction[l];
  transaction[l].kind := NoRequest;
end;

procedure Complete(l: Line);
var
  v: Value;
  r: Core;
  grant: array[Core] of L1State;
  many: boolean;
  w: Way;
begin
  r := transaction[l].requester;
  if HasLine(l) then
    v := ways[WayOf(l)].data;
  else
    v := memory[l];
  endif;

  if transaction[l].kind = ReadShared then
    assert FilterHas(l) "filter entry lost under a transaction";
    many := TargetCount(l) > 1;
    undefine grant;
    for c: Core do
      if transaction[l].target[c] then
        if many | OtherListed(c, l) then
          grant[c] := S;
        else
          grant[c] := E;
        endif;
      endif;
    end;
    for c: Core do
      if transaction[l].target[c] then
        filter.present[c] := true;
        filter.exclusive := grant[c] = E;
        SendData(c, l, ReadShared, grant[c], v);
      endif;
    end;

  elsif transaction[l].kind = ReadUnique | transaction[l].kind = CleanUnique then
    for c: Core do
      filter.present[c] := c = r;
    end;
    filter.exclusive := true;
    if transaction[l].kind = CleanUnique & !transaction[l].withData then
      SendAck(r, l, CleanUnique);
    else
      SendData(r, l, transaction[l].kind, E, v);
    endif;

  elsif transaction[l].kind = Atomic then
    assert v "atomic operand is not the latest write";
    w := WayOf(l);
    Supersede(l);
    ways[w].data := true;
    ways[w].dirty := true;
    if FilterHas(l) then
      ClearFilter();
    endif;
    SendData(r, l, Atomic, I, v);

  elsif transaction[l].kind = CleanShared then
    if HasLine(l) & ways[WayOf(l)].dirty then
      memory[l] := ways[WayOf(l)].data;
      ways[WayOf(l)].dirty := false;
    endif;
    FreeIfEmpty(l);
    assert OwnedByCore(l) | memory[l] "CleanShared left memory stale";
    SendAck(r, l, CleanShared);

  elsif transaction[l].kind = CleanInvalid then
    if HasLine(l) then
      w := WayOf(l);
      if ways[w].dirty then
        memory[l] := ways[w].data;
      endif;
      ClearWay(w);
    endif;
    if FilterHas(l) then
      ClearFilter();
    endif;
    assert memory[l] "CleanInvalid left memory stale";
    SendAck(r, l, CleanInvalid);

  else
    error "completion of an unknown transaction";
  endif;

  Finish(l);
end;

-- Data still missing after the snoops comes from memory through the MSHR.
procedure Proceed(l: Line);
begin
  if transaction[l].kind = BackInvalidate then
    Finish(l);
  elsif NeedsData(l) & !HasLine(l) then
    transaction[l].memoryRead := true;
  else
    Complete(l);
  endif;
end;

procedure SnoopHolders(l: Line; k: Snoop; skipRequester: boolean);
begin
  transaction[l].snoop := k;
  for d: Core do
    transaction[l].waiting[d] := false;
    if Listed(d, l) & !(skipRequester & d = transaction[l].requester) then
      if k != SnpShared & k != SnpClean | filter.exclusive then
        transaction[l].waiting[d] := true;
        SendSnoop(d, l, k);
      endif;
    endif;
  end;
end;

procedure StartBackInvalidation(victim: Line);
begin
  undefine transaction[victim];
  transaction[victim].kind := BackInvalidate;
  transaction[victim].memoryRead := false;
  SnoopHolders(victim, SnpInvalid, false);
  assert !NoneWaiting(victim) "filter entry with no holder";
end;

procedure Decide(c: Core; l: Line; place: Placement);
var
  kind: Request;
  v: Value;
  t: Transaction;
begin
  kind := requestIn[c][l].kind;
  if kind = WriteBack then
    v := requestIn[c][l].data;
  endif;
  undefine requestIn[c][l];
  requestIn[c][l].kind := NoRequest;

  -- single-pass requests
  if kind = WriteBack then
    if Listed(c, l) & OwnedByCore(l) then
      if HasLine(l) then
        ways[WayOf(l)].data := v;
        ways[WayOf(l)].dirty := true;
      elsif place = 0 then
        memory[l] := v;
      else
        FillWay(place - 1, l, v, true);
      endif;
    endif;
    RemoveHolder(c, l);
    FreeIfEmpty(l);
    SendAck(c, l, WriteBack);
    return;
  endif;

  if kind = Evict then
    RemoveHolder(c, l);
    FreeIfEmpty(l);
    SendAck(c, l, Evict);
    return;
  endif;

  -- filter entry, with back-invalidation of the other line
  if kind = ReadShared | kind = ReadUnique | kind = CleanUnique then
    if !FilterHas(l) then
      if filter.valid then
        StartBackInvalidation(filter.line);
      endif;
      undefine filter;
      filter.valid := true;
      filter.line := l;
      for d: Core do
        filter.present[d] := false;
      end;
      filter.exclusive := false;
    endif;
  endif;

  undefine t;
  t.kind := kind;
  t.requester := c;
  t.memoryRead := false;
  t.withData := false;
  t.bypass := place = 0;
  for d: Core do
    t.target[d] := d = c;
  end;
  if kind = CleanUnique then
    t.withData := !Listed(c, l);
  endif;
  transaction[l] := t;
  if place != 0 then
    ways[place - 1].reserved := true;
  endif;

  if kind = ReadShared then
    assert !Listed(c, l) "ReadShared from a listed core";
    SnoopHolders(l, SnpShared, true);
  elsif kind = ReadUnique then
    assert !Listed(c, l) "ReadUnique from a listed core";
    SnoopHolders(l, SnpInvalid, true);
  elsif kind = CleanUnique then
    SnoopHolders(l, SnpInvalid, true);
  elsif kind = Atomic then
    SnoopHolders(l, SnpInvalid, false);
  elsif kind = CleanShared then
    SnoopHolders(l, SnpClean, false);
  elsif kind = CleanInvalid then
    SnoopHolders(l, SnpInvalid, false);
  else
    error "unknown request";
  endif;

  if NoneWaiting(l) then
    Proceed(l);
  endif;
end;

-- START STATE

startstate
  for c: Core do
    for l: Line do
      undefine l1[c][l];
      l1[c][l].state := I;
      l1[c][l].pending := NoRequest;
      l1[c][l].buffer := BufferEmpty;
      undefine requestIn[c][l];
      requestIn[c][l].kind := NoRequest;
      undefine replyIn[c][l];
      replyIn[c][l].kind := NoReply;
    end;
    undefine toCore[c];
    toCore[c].count := 0;
  end;
  for w: Way do
    ClearWay(w);
  end;
  ClearFilter();
  for l: Line do
    Finish(l);
    memory[l] := true;
  end;
  migrating := false;
  undefine migrationBuffer;
end;

-- CORES

function CanIssue(c: Core; l: Line): boolean;
var n: 0..LINES;
begin
  n := 0;
  for k: Line do
    if l1[c][k].pending != NoRequest then
      n := n + 1;
    endif;
  end;
  return l1[c][l].pending = NoRequest & n < REQUESTS_PER_CORE;
end;

ruleset c: Core; l: Line do

  rule "store hit"
    l1[c][l].state = E
  ==>
  begin
    Supersede(l);
    l1[c][l].state := M;
    l1[c][l].data := true;
  end;

  rule "load miss sends ReadShared"
    l1[c][l].state = I & CanIssue(c, l)
  ==>
  begin
    l1[c][l].pending := ReadShared;
    requestIn[c][l].kind := ReadShared;
  end;

  rule "store miss sends ReadUnique"
    l1[c][l].state = I & CanIssue(c, l)
  ==>
  begin
    l1[c][l].pending := ReadUnique;
    requestIn[c][l].kind := ReadUnique;
  end;

  rule "store to S sends CleanUnique"
    l1[c][l].state = S & CanIssue(c, l)
  ==>
  begin
    l1[c][l].pending := CleanUnique;
    requestIn[c][l].kind := CleanUnique;
  end;

  rule "clean eviction sends Evict"
    (l1[c][l].state = S | l1[c][l].state = E) & CanIssue(c, l)
  ==>
  begin
    l1[c][l].pending := Evict;
    requestIn[c][l].kind := Evict;
    undefine l1[c][l].data;
    l1[c][l].state := I;
  end;

  rule "dirty eviction sends WriteBack"
    l1[c][l].state = M & CanIssue(c, l)
  ==>
  begin
    l1[c][l].pending := WriteBack;
    requestIn[c][l].kind := WriteBack;
    requestIn[c][l].data := l1[c][l].data;
    l1[c][l].buffer := BufferDirty;
    l1[c][l].bufferData := l1[c][l].data;
    undefine l1[c][l].data;
    l1[c][l].state := I;
  end;

  ruleset kind: Request do
    rule "core sends Atomic or maintenance"
      (kind = Atomic | kind = CleanShared | kind = CleanInvalid)
      & CanIssue(c, l)
    ==>
    begin
      l1[c][l].pending := kind;
      requestIn[c][l].kind := kind;
    end;
  end;

end;

-- Responses and snoops are taken in order, without waiting on own requests.
ruleset c: Core do
  rule "core takes queue head"
    toCore[c].count > 0
  ==>
  var
    m: Message;
    l: Line;
    reply: SnoopReply;
  begin
    m := toCore[c].slot[0];
    for i: QueueIndex do
      if i + 1 < toCore[c].count then
        toCore[c].slot[i] := toCore[c].slot[i + 1];
      endif;
    end;
    toCore[c].count := toCore[c].count - 1;
    undefine toCore[c].slot[toCore[c].count];
    l := m.line;

    if m.kind = SnoopMessage then
      assert replyIn[c][l].kind = NoReply "second snoop for one line";
      undefine replyIn[c][l];
      if l1[c][l].state != I then
        if l1[c][l].state = M then
          reply := ReplyDirty;
          replyIn[c][l].data := l1[c][l].data;
        else
          reply := ReplyClean;
        endif;
        if m.snoop = SnpInvalid then
          undefine l1[c][l].data;
          l1[c][l].state := I;
        else
          l1[c][l].state := S;
        endif;
      elsif l1[c][l].buffer = BufferDirty | l1[c][l].buffer = BufferClean then
        assert l1[c][l].bufferData "snoop answered with stale buffer data";
        if l1[c][l].buffer = BufferDirty then
          reply := ReplyDirty;
          replyIn[c][l].data := l1[c][l].bufferData;
        else
          reply := ReplyClean;
        endif;
        if m.snoop = SnpInvalid then
          undefine l1[c][l].bufferData;
          l1[c][l].buffer := BufferGone;
        else
          l1[c][l].buffer := BufferClean;
        endif;
      else
        reply := ReplyMiss;
      endif;
      replyIn[c][l].kind := reply;

    else
      if l1[c][l].pending != m.request then
        error "response for no outstanding request";
      endif;
      if m.request = ReadShared then
        assert l1[c][l].state = I & (m.grant = S | m.grant = E) "bad ReadShared response";
        assert m.data "read returns a stale value";
        l1[c][l].state := m.grant;
        l1[c][l].data := m.data;
      elsif m.request = ReadUnique | m.request = CleanUnique then
        if m.kind = ResponseAck then
          assert l1[c][l].state = S "CleanUnique ack to a core without a copy";
        else
          assert l1[c][l].state = I & m.grant = E "bad unique data response";
          assert m.data "read returns a stale value";
          l1[c][l].data := m.data;
        endif;
        l1[c][l].state := E;
      elsif m.request = WriteBack then
        assert l1[c][l].buffer != BufferEmpty "WriteBack ack without a buffer";
        undefine l1[c][l].bufferData;
        l1[c][l].buffer := BufferEmpty;
      elsif m.request = Atomic | m.request = CleanInvalid then
        assert l1[c][l].state = I "copy survives Atomic or CleanInvalid";
      endif;
      l1[c][l].pending := NoRequest;
    endif;
  end;
end;

-- HOME

ruleset c: Core; l: Line; place: Placement do
  rule "home decides request"
    requestIn[c][l].kind != NoRequest & !Busy(l)
    & FilterAllowed(c, l) & PlacementAllowed(c, l, place)
  ==>
  begin
    Decide(c, l, place);
  end;
end;

ruleset c: Core; l: Line do
  rule "home merges ReadShared into a reading MSHR"
    requestIn[c][l].kind = ReadShared & transaction[l].kind = ReadShared
    & transaction[l].memoryRead & !transaction[l].target[c]
  ==>
  begin
    undefine requestIn[c][l];
    requestIn[c][l].kind := NoRequest;
    transaction[l].target[c] := true;
  end;

  rule "home takes snoop reply"
    replyIn[c][l].kind != NoReply
  ==>
  var
    reply: SnoopReply;
  begin
    if transaction[l].kind = NoRequest then
      error "snoop reply with no transaction";
    endif;
    assert transaction[l].waiting[c] "unexpected snoop reply";
    reply := replyIn[c][l].kind;
    if reply = ReplyDirty then
      TakeSnoopData(l, replyIn[c][l].data);
    endif;
    undefine replyIn[c][l];
    replyIn[c][l].kind := NoReply;
    transaction[l].waiting[c] := false;

    if transaction[l].snoop = SnpInvalid | reply = ReplyMiss then
      RemoveHolder(c, l);
    elsif (transaction[l].snoop = SnpShared | transaction[l].snoop = SnpClean) & Listed(c, l) then
      filter.exclusive := false;
    endif;

    if NoneWaiting(l) then
      Proceed(l);
    endif;
  end;
end;

ruleset l: Line do
  rule "memory fill"
    transaction[l].kind != NoRequest & transaction[l].memoryRead
  ==>
  var
    w: Way;
  begin
    transaction[l].memoryRead := false;
    if !transaction[l].bypass then
      for x: Way do
        if ways[x].reserved then
          w := x;
        endif;
      end;
      FillWay(w, l, memory[l], false);
    endif;
    Complete(l);
  end;
end;

ruleset w: Way do
  rule "L2 replaces a line"
    ways[w].valid & !Busy(ways[w].line)
  ==>
  begin
    if ways[w].dirty then
      memory[ways[w].line] := ways[w].data;
    endif;
    ClearWay(w);
  end;
end;

-- MIGRATION

-- A swap starts only when neither line is owned by a core or held by a
-- transaction, so no snoop data can reach either way before the commit.
function MigrationAllowed(): boolean;
begin
  return forall w: Way do
           !ways[w].reserved
           & (!ways[w].valid | (!Busy(ways[w].line) & !OwnedByCore(ways[w].line)))
         endforall;
end;

rule "migration starts"
  !migrating & (ways[0].valid | ways[1].valid) & MigrationAllowed()
==>
begin
  migrating := true;
  for w: Way do
    if ways[w].valid then
      migrationBuffer[w] := ways[w].data;
    endif;
  end;
end;

-- The commit swaps the entries as they are now and takes the data read at the start.
rule "migration commits"
  migrating
==>
var
  held: WayEntry;
begin
  held := ways[0];
  ways[0] := ways[1];
  ways[1] := held;
  if ways[0].valid then
    ways[0].data := migrationBuffer[1];
  endif;
  if ways[1].valid then
    ways[1].data := migrationBuffer[0];
  endif;
  migrating := false;
  undefine migrationBuffer;
end;

-- PROPERTIES

function Quiet(): boolean;
begin
  return !migrating
       & forall c: Core do toCore[c].count = 0 endforall
       & forall l: Line do transaction[l].kind = NoRequest endforall
       & forall c: Core do forall l: Line do
           l1[c][l].pending = NoRequest & replyIn[c][l].kind = NoReply
         endforall endforall;
end;

invariant "single writer or many readers"
  forall l: Line do forall c: Core do
    (l1[c][l].state = E | l1[c][l].state = M)
    -> forall d: Core do d = c | l1[d][l].state = I endforall
  endforall endforall;

invariant "every copy holds the latest write"
  forall l: Line do forall c: Core do
    (l1[c][l].state != I -> l1[c][l].data)
    & ((requestIn[c][l].kind = WriteBack & l1[c][l].buffer != BufferGone)
       -> l1[c][l].bufferData)
  endforall endforall;

invariant "a line is in at most one way"
  forall l: Line do
    !(ways[0].valid & ways[1].valid & ways[0].line = l & ways[1].line = l)
  endforall;

invariant "every holder is listed or being back-invalidated"
  forall l: Line do forall c: Core do
    l1[c][l].state != I
    -> Listed(c, l)
       | (transaction[l].kind = BackInvalidate & transaction[l].waiting[c])
  endforall endforall;

invariant "an exclusive entry names one core"
  filter.valid & filter.exclusive
  -> exists c: Core do filter.present[c]
       & forall d: Core do d = c | !filter.present[d] endforall
     endexists;

invariant "the filter is exact at rest"
  Quiet() -> forall l: Line do forall c: Core do
               Listed(c, l) = (l1[c][l].state != I)
             endforall endforall;

invariant "the home copy is the latest at rest"
  Quiet() -> forall l: Line do
    (forall c: Core do l1[c][l].state != M endforall
     -> (HasLine(l) & ways[WayOf(l)].data) | (!HasLine(l) & memory[l]))
    & ((HasLine(l) & !ways[WayOf(l)].dirty) -> ways[WayOf(l)].data = memory[l])
  endforall;

liveness "every request can be answered"
  Quiet();
