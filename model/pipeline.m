-- CONSTANTS

const
  REQUESTERS: 2;
  LINES: 2;
  REPLAY_SLOTS: 2;
  QUEUE_SLOTS: 1;                -- MRAM write queue
  READ_SLOTS: 1;                 -- MRAM reads waiting for the sub-array
  SCRUB: false;                  -- patrol scrub as a pass source
  BACK_INVALIDATION: false;      -- one-entry snoop filter with its back-invalidation
  DIRTY_ANSWERS: true;           -- a back-invalidation may be answered with dirty data
  MIGRATION: true;               -- swaps and demotions

-- TYPES

type
  Requester: scalarset(REQUESTERS);
  Line: scalarset(LINES);
  Value: boolean;                -- data equals the latest write
  Way: 0..1;                     -- way 0 SRAM, way 1 MRAM
  Choice: 0..2;                  -- placement (SRAM, MRAM, bypass) or scrub outcome
  ReplaySlot: 0..REPLAY_SLOTS-1;
  QueueSlot: 0..QUEUE_SLOTS-1;
  QueueCount: 0..QUEUE_SLOTS;
  ReadSlot: 0..READ_SLOTS-1;
  Stage: 0..2;                   -- 0 none, 1 P1, 2 P2 to P4

  Operation: enum {Read, Write};
  Progress: enum {Idle, Queued, Replaying, Outstanding};
  Blocker: enum {NoBlocker, ByMshr, ByEviction, ByAwaitingWrite,
                 ByBackInvalidate, ByMigration, ByMramRead, ByReplay};
  Source: enum {NoSource, SnoopSource, FillSource, StepSource, ReplaySource,
                CoreSource, ScrubSource};
  Purpose: enum {ForHit, ForEviction, ForMigration, ForScrub};
  MshrKind: enum {MissMshr, SnoopMshr, ScrubMshr};
  MshrState: enum {MshrFree, WaitSnoop, SnoopAnswered, WaitAddress, ReadIssued,
                   WaitMram, DataReady};
  MigrationState: enum {MigrationIdle, SwapRead, SwapCommit, DemoteCommit,
                        DemoteGiveUp, MigrationReleasing};
  ScrubState: enum {ScrubIdle, ScrubWanted};

  RequestState: record
    progress: Progress;
    operation: Operation;
    line: Line;
  end;

  Pass: record
    stage: Stage;
    source: Source;
    requester: Requester;
    slot: ReplaySlot;
    blocker: Blocker;
    blockerSlot: ReplaySlot;
    blockerGone: boolean;
    fromBuffer: boolean;         -- ReadShared answered from a migration buffer
    bufferData: Value;
  end;

  ReplayEntry: record
    valid: boolean;
    requester: Requester;
    blocker: Blocker;
    blockerSlot: ReplaySlot;
    awake: boolean;
  end;

  WayEntry: record
    valid: boolean;
    reserved: boolean;
    line: Line;
    dirty: boolean;
    exclusive: boolean;          -- way state M, a core holds the line exclusively
  end;

  Mshr: record
    state: MshrState;
    kind: MshrKind;
    line: Line;
    requester: Requester;
    operation: Operation;
    way: Way;
    bypass: boolean;
    grant: boolean;              -- E for a ReadShared
    data: Value;
    superseded: boolean;         -- scrub whose line took newer data meanwhile
  end;

  Eviction: record
    valid: boolean;
    line: Line;
    hasData: boolean;
    data: Value;
  end;

  AwaitingWrite: record
    valid: boolean;
    line: Line;
    data: Value;
  end;

  QueueEntry: record
    line: Line;
    data: Value;
  end;

  WriteQueue: record
    count: QueueCount;
    writing: boolean;            -- head entry is in the array write
    entry: array[QueueSlot] of QueueEntry;
  end;

  MramRead: record
    valid: boolean;
    purpose: Purpose;
    line: Line;
    requester: Requester;
  end;

  -- One buffer, since the model has one set and the engine takes one
  -- migration per set. A swap moves H from way 1 to way 0 and C back.
  Migration: record
    state: MigrationState;
    offered: boolean;            -- the next step is offered to P0
    swap: boolean;
    hotLine: Line;
    hotIn: boolean;
    hotData: Value;
    readOwed: boolean;           -- MRAM read of H not yet answered
    partner: boolean;
    coldLine: Line;
    coldIn: boolean;
    coldData: Value;
    coldDirty: boolean;
  end;

  Exclusive: record
    valid: boolean;
    holder: Requester;
  end;

  BackInvalidation: record
    valid: boolean;
    line: Line;
    owned: boolean;              -- a core held the line exclusively
    answered: boolean;
    dirty: boolean;              -- the answer carries the core's data
  end;

-- STATE

var
  request: array[Requester] of RequestState;
  pass: Pass;
  replay: array[ReplaySlot] of ReplayEntry;
  ways: array[Way] of WayEntry;
  sramData: Value;
  mramData: Value;
  mramLine: Line;                -- line last written into the MRAM row
  mshr: Mshr;
  eviction: Eviction;
  awaiting: AwaitingWrite;
  queue: WriteQueue;
  reads: array[ReadSlot] of MramRead;
  migration: Migration;
  scrub: ScrubState;
  exclusive: array[Line] of Exclusive;  -- snoop filter: exclusive holder
  filterValid: boolean;
  filterLine: Line;
  backInvalidation: BackInvalidation;
  memory: array[Line] of Value;

-- QUERIES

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

function MigrationBusy(): boolean;
begin
  return migration.state != MigrationIdle;
end;

function MigrationHolds(l: Line): boolean;
begin
  return MigrationBusy()
       & ((migration.swap & migration.hotLine = l)
          | ((!migration.swap | migration.partner) & migration.coldLine = l));
end;

-- A swap names both ways of the set. A demotion names its MRAM way only in
-- its commit pass.
function BusyWay(w: Way): boolean;
begin
  return MigrationBusy() & migration.swap;
end;

function MshrHolds(l: Line): boolean;
begin
  return mshr.state != MshrFree & mshr.line = l;
end;

function EvictionHolds(l: Line): boolean;
begin
  return eviction.valid & eviction.line = l;
end;

function AwaitingHolds(l: Line): boolean;
begin
  return awaiting.valid & awaiting.line = l;
end;

function BackInvalidationHolds(l: Line): boolean;
begin
  return backInvalidation.valid & backInvalidation.line = l;
end;

-- A hit in MRAM holds its line until the data is back and the response queued.
function ReadHolds(l: Line): boolean;
begin
  return exists s: ReadSlot do
           reads[s].valid & reads[s].purpose = ForHit & reads[s].line = l
         endexists;
end;

-- Victims, swap partners and filter victims skip every held line.
function Held(l: Line): boolean;
begin
  return MshrHolds(l) | EvictionHolds(l) | BackInvalidationHolds(l)
       | MigrationHolds(l) | ReadHolds(l);
end;

-- Filter victim choice skips lines held by a request MSHR, but not by a scrub.
function FilterHeld(l: Line): boolean;
begin
  return (MshrHolds(l) & mshr.kind != ScrubMshr) | EvictionHolds(l)
       | BackInvalidationHolds(l) | MigrationHolds(l) | ReadHolds(l);
end;

function OwnedByOther(l: Line; r: Requester): boolean;
begin
  return exclusive[l].valid & exclusive[l].holder != r;
end;

function ReadSlotFree(): boolean;
begin
  return exists s: ReadSlot do !reads[s].valid endexists;
end;

function QueueHasRoom(l: Line): boolean;
begin
  if queue.count > 0 & queue.entry[queue.count - 1].line = l
     & !(queue.writing & queue.count = 1) then
    return true;
  endif;
  return queue.count < QUEUE_SLOTS;
end;

-- The buffer's copy of a line, once it is there (lookup_data_valid).
function BufferHasData(l: Line): boolean;
begin
  if !MigrationBusy() then
    return false;
  endif;
  if migration.swap & migration.hotLine = l then
    return migration.hotIn;
  endif;
  if (!migration.swap | migration.partner) & migration.coldLine = l then
    return migration.coldIn;
  endif;
  return false;
end;

function BufferData(l: Line): Value;
begin
  if migration.swap & migration.hotLine = l then
    return migration.hotData;
  endif;
  return migration.coldData;
end;

-- RELEASES

-- A release is compared with the passes in P1 to P4. The P1 CAM has already
-- sampled the tables when a release arrives in the same cycle.
procedure Release(b: Blocker; s: ReplaySlot);
begin
  for r: ReplaySlot do
    if replay[r].valid & replay[r].blocker = b & (b != ByReplay | replay[r].blockerSlot = s) then
      replay[r].awake := true;
    endif;
  end;
  if pass.stage >= 1 & pass.blocker = b & (b != ByReplay | pass.blockerSlot = s) then
    pass.blockerGone := true;
  endif;
end;

-- MRAM CONTROLLER

-- A later write to a queued line that has not started merges into its entry.
procedure QueueWrite(l: Line; v: Value);
begin
  if queue.count > 0 & queue.entry[queue.count - 1].line = l
     & !(queue.writing & queue.count = 1) then
    queue.entry[queue.count - 1].data := v;
  else
    assert queue.count < QUEUE_SLOTS "write queue overflows";
    queue.entry[queue.count].line := l;
    queue.entry[queue.count].data := v;
    queue.count := queue.count + 1;
  endif;
end;

procedure IssueRead(p: Purpose; l: Line);
var done: boolean;
begin
  done := false;
  for s: ReadSlot do
    if !done & !reads[s].valid then
      undefine reads[s];
      reads[s].valid := true;
      reads[s].purpose := p;
      reads[s].line := l;
      done := true;
    endif;
  end;
  assert done "no MRAM read slot";
end;

procedure IssueHitRead(l: Line; r: Requester);
begin
  IssueRead(ForHit, l);
  for s: ReadSlot do
    if reads[s].valid & reads[s].purpose = ForHit & reads[s].line = l
       & isundefined(reads[s].requester) then
      reads[s].requester := r;
    endif;
  end;
end;

-- Forwarding is decided at service time against the queue as it is then.
function Forwards(e: QueueEntry; l: Line): boolean;
begin
  return e.line = l;
end;

function MramValue(l: Line): Value;
var
  v: Value;
  found: boolean;
begin
  found := false;
  for q: QueueSlot do
    if q < queue.count then
      if Forwards(queue.entry[q], l) then
        v := queue.entry[q].data & queue.entry[q].line = l;
        found := true;
      endif;
    endif;
  end;
  if found then
    return v;
  endif;
  return !isundefined(mramLine) & mramLine = l & mramData;
end;

-- A new write makes every other copy of the line stale.
procedure Supersede(l: Line);
begin
  if ways[0].valid & ways[0].line = l then
    sramData := false;
  endif;
  if !isundefined(mramLine) & mramLine = l then
    mramData := false;
  endif;
  for q: QueueSlot do
    if q < queue.count then
      if queue.entry[q].line = l then
        queue.entry[q].data := false;
      endif;
    endif;
  end;
  if eviction.valid & eviction.line = l & eviction.hasData then
    eviction.data := false;
  endif;
  if awaiting.valid & awaiting.line = l then
    awaiting.data := false;
  endif;
  if mshr.state = DataReady & mshr.line = l then
    mshr.data := false;
  endif;
  if MigrationBusy() then
    if migration.swap & migration.hotLine = l & migration.hotIn then
      migration.hotData := false;
    endif;
    if (!migration.swap | migration.partner) & migration.coldLine = l & migration.coldIn then
      migration.coldData := false;
    endif;
  endif;
  memory[l] := false;
end;

-- ARRAY AND TABLE UPDATES

procedure ClearWay(w: Way);
begin
  undefine ways[w];
  ways[w].valid := false;
  ways[w].reserved := false;
end;

procedure FreeMshr();
begin
  undefine mshr;
  mshr.state := MshrFree;
  Release(ByMshr, 0);
end;

procedure Respond(r: Requester; v: Value);
begin
  assert v "read returns a stale value";
  undefine request[r];
  request[r].progress := Idle;
end;

procedure Acknowledge(r: Requester);
begin
  undefine request[r];
  request[r].progress := Idle;
end;

-- The grant of a ReadShared goes to the filter and to the way state of the line.
procedure Grant(l: Line; r: Requester; e: boolean);
begin
  if e then
    exclusive[l].valid := true;
    exclusive[l].holder := r;
  endif;
  if HasLine(l) then
    ways[WayOf(l)].exclusive := exclusive[l].valid;
  endif;
end;

procedure ClearExclusive(l: Line);
begin
  undefine exclusive[l];
  exclusive[l].valid := false;
  if HasLine(l) then
    ways[WayOf(l)].exclusive := false;
  endif;
end;

-- A dirty victim moves to the eviction entry, reading MRAM first if needed.
procedure EvictVictim(w: Way);
begin
  if ways[w].valid & ways[w].dirty then
    eviction.valid := true;
    eviction.line := ways[w].line;
    if w = 0 then
      eviction.hasData := true;
      eviction.data := sramData;
    else
      eviction.hasData := false;
      IssueRead(ForEviction, ways[w].line);
    endif;
  endif;
  if w = 0 then
    undefine sramData;
  endif;
  ClearWay(w);
  ways[w].reserved := true;
end;

function VictimAllowed(w: Way; demote: boolean): boolean;
begin
  if ways[w].reserved | BusyWay(w) then
    return false;
  endif;
  if !ways[w].valid then
    return true;
  endif;
  if Held(ways[w].line) then
    return false;
  endif;
  if ways[w].dirty & !demote then
    return !eviction.valid & (w = 0 | ReadSlotFree());
  endif;
  return true;
end;

function FilterAllowed(l: Line): boolean;
begin
  return !filterValid | filterLine = l
       | (!backInvalidation.valid & !FilterHeld(filterLine));
end;

-- A back-invalidated line is no longer listed, so it has no exclusive holder.
procedure ListLine(l: Line);
begin
  if !BACK_INVALIDATION then
    return;
  endif;
  if filterValid & filterLine != l then
    backInvalidation.valid := true;
    backInvalidation.line := filterLine;
    backInvalidation.owned := exclusive[filterLine].valid;
    backInvalidation.answered := false;
    undefine exclusive[filterLine];
    exclusive[filterLine].valid := false;
  endif;
  filterValid := true;
  filterLine := l;
end;

-- MIGRATION REQUESTS

-- A write hit in MRAM asks to swap H with the SRAM way that victim choice gives.
function SwapAllowed(h: Line): boolean;
begin
  return !MigrationBusy()
       & !MshrHolds(h) & !EvictionHolds(h) & !BackInvalidationHolds(h)
       & VictimAllowed(0, true)
       & (!ways[0].valid
          | (!ways[0].exclusive & !MshrHolds(ways[0].line)
             & !EvictionHolds(ways[0].line) & !BackInvalidationHolds(ways[0].line)));
end;

procedure RequestSwap(h: Line);
begin
  undefine migration;
  migration.state := SwapRead;
  migration.offered := true;
  migration.swap := true;
  migration.hotLine := h;
  migration.hotIn := false;
  migration.readOwed := false;
  migration.partner := ways[0].valid;
  if ways[0].valid then
    migration.coldLine := ways[0].line;
  endif;
  migration.coldIn := false;
end;

-- An allocating pass hands a live SRAM victim to the engine instead of evicting it.
function DemoteAllowed(place: Choice): boolean;
begin
  return place = 0 & !MigrationBusy()
       & ways[0].valid & !ways[0].exclusive & VictimAllowed(0, true);
end;

procedure Demote();
begin
  undefine migration;
  migration.state := DemoteCommit;
  migration.offered := false;
  migration.swap := false;
  migration.readOwed := false;
  migration.coldLine := ways[0].line;
  migration.coldIn := true;
  migration.coldData := sramData;
  migration.coldDirty := ways[0].dirty;
  undefine sramData;
  ClearWay(0);
  ways[0].reserved := true;
end;

-- P1 ADDRESS CAMS

-- An earlier waiting request for the line is checked first, so that
-- requests for one line replay in arrival order.
function FindBlocker(l: Line; fromReplay: boolean): Blocker;
begin
  if !fromReplay
     & exists s: ReplaySlot do
         replay[s].valid & request[replay[s].requester].line = l
       endexists then
    return ByReplay;
  endif;
  if MshrHolds(l) then return ByMshr; endif;
  if EvictionHolds(l) then return ByEviction; endif;
  if AwaitingHolds(l) then return ByAwaitingWrite; endif;
  if BackInvalidationHolds(l) then return ByBackInvalidate; endif;
  if MigrationHolds(l) then return ByMigration; endif;
  if ReadHolds(l) then return ByMramRead; endif;
  return NoBlocker;
end;

function EarlierWaiter(l: Line): ReplaySlot;
begin
  for s: ReplaySlot do
    if replay[s].valid & request[replay[s].requester].line = l then
      return s;
    endif;
  end;
  error "no waiter";
end;

-- P4 DECISIONS

-- Resources are checked before anything is written, so a pass that cannot
-- commit leaves no trace and its request stays where it was.
function RequestCanCommit(r: Requester; place: Choice; ask: boolean): boolean;
var l: Line;
begin
  l := request[r].line;
  if request[r].operation = Read then
    if !FilterAllowed(l) then
      return false;
    endif;
    if pass.fromBuffer then
      return place = 0;
    endif;
    if OwnedByOther(l, r) then
      return place = 0 & mshr.state = MshrFree;
    endif;
  elsif OwnedByOther(l, r) then
    return place = 0;
  endif;
  if HasLine(l) then
    if request[r].operation = Read then
      return place = 0 & (WayOf(l) = 0 | ReadSlotFree());
    else
      return place = 0 & (WayOf(l) = 0 | QueueHasRoom(l));
    endif;
  endif;
  if place = 2 then
    return request[r].operation = Write & !eviction.valid
         | request[r].operation = Read & mshr.state = MshrFree;
  endif;
  return mshr.state = MshrFree & VictimAllowed(place, ask & DemoteAllowed(place));
end;

-- Whether the free choice of a swap or demotion request changes anything.
function AskMatters(r: Requester; place: Choice): boolean;
var l: Line;
begin
  l := request[r].line;
  if !MIGRATION | pass.fromBuffer | pass.blocker != NoBlocker | OwnedByOther(l, r) then
    return false;
  endif;
  if HasLine(l) then
    return request[r].operation = Write & WayOf(l) = 1 & SwapAllowed(l);
  endif;
  return place != 2 & DemoteAllowed(place);
end;

function GrantMatters(r: Requester): boolean;
begin
  return request[r].operation = Read & pass.blocker = NoBlocker
       & !OwnedByOther(request[r].line, r);
end;

procedure Allocate(r: Requester; place: Choice; demote: boolean);
var l: Line;
begin
  l := request[r].line;
  undefine mshr;
  mshr.kind := MissMshr;
  mshr.line := l;
  mshr.requester := r;
  mshr.operation := request[r].operation;
  mshr.bypass := place = 2;
  if place != 2 then
    mshr.way := place;
    if demote then
      Demote();
    else
      EvictVictim(place);
    endif;
  endif;
end;

procedure CommitRequest(r: Requester; place: Choice; ask: boolean; grant: boolean);
var
  l: Line;
  w: Way;
  demote: boolean;
begin
  l := request[r].line;
  assert !MigrationHolds(l) "a request is decided on a line in migration";
  demote := ask & !HasLine(l) & DemoteAllowed(place);

  if request[r].operation = Read then
    ListLine(l);
    if OwnedByOther(l, r) then
      undefine mshr;
      mshr.state := WaitSnoop;
      mshr.kind := SnoopMshr;
      mshr.line := l;
      mshr.requester := r;
      mshr.operation := Read;
      request[r].progress := Outstanding;
    elsif HasLine(l) then
      Grant(l, r, grant);
      w := WayOf(l);
      if w = 0 then
        Respond(r, sramData);
      else
        IssueHitRead(l, r);
        request[r].progress := Outstanding;
      endif;
    else
      Allocate(r, place, demote);
      mshr.state := WaitAddress;
      mshr.grant := grant;
      request[r].progress := Outstanding;
    endif;

  -- a WriteBack from a core that is not the exclusive holder is dropped
  elsif OwnedByOther(l, r) then
    Acknowledge(r);

  else
    Supersede(l);
    ClearExclusive(l);
    if HasLine(l) then
      w := WayOf(l);
      ways[w].dirty := true;
      if w = 0 then
        sramData := true;
      else
        QueueWrite(l, true);
        if ask then
          RequestSwap(l);
        endif;
      endif;
    elsif place = 2 then
      eviction.valid := true;
      eviction.line := l;
      eviction.hasData := true;
      eviction.data := true;
    else
      Allocate(r, place, demote);
      mshr.state := DataReady;
      mshr.grant := false;
      mshr.data := true;
    endif;
    Acknowledge(r);
  endif;
end;

procedure RemoveReplay(s: ReplaySlot);
begin
  undefine replay[s];
  replay[s].valid := false;
  Release(ByReplay, s);
end;

procedure RequestPass(place: Choice; ask: boolean; grant: boolean);
var
  r: Requester;
  s: ReplaySlot;
  free: boolean;
begin
  r := pass.requester;

  -- wait on the blocker seen in P1
  if pass.blocker != NoBlocker then
    if pass.source = ReplaySource then
      s := pass.slot;
    else
      free := false;
      for x: ReplaySlot do
        if !free & !replay[x].valid then
          s := x;
          free := true;
        endif;
      end;
      if !free then
        return;
      endif;
    endif;
    replay[s].valid := true;
    replay[s].requester := r;
    replay[s].blocker := pass.blocker;
    if pass.blocker = ByReplay then
      replay[s].blockerSlot := pass.blockerSlot;
    else
      undefine replay[s].blockerSlot;
    endif;
    replay[s].awake := pass.blockerGone;
    request[r].progress := Replaying;
    return;
  endif;

  -- commit
  if !RequestCanCommit(r, place, ask) then
    if pass.source = ReplaySource then
      replay[pass.slot].awake := true;
    endif;
    return;
  endif;
  if pass.source = ReplaySource then
    RemoveReplay(pass.slot);
  endif;

  -- ReadShared answered from a migration buffer with the data taken in P1
  if pass.fromBuffer then
    ListLine(request[r].line);
    Grant(request[r].line, r, grant);
    Respond(r, pass.bufferData);
    return;
  endif;

  CommitRequest(r, place, ask, grant);
end;

-- Fills, and the completion of a scrub read with its outcome.
procedure FillPass(outcome: Choice);
var
  r: Requester;
  l: Line;
begin
  l := mshr.line;

  if mshr.kind = ScrubMshr then
    assert HasLine(l) & WayOf(l) = mshr.way "scrubbed line moved";
    if mshr.superseded then
      FreeMshr();
      return;
    endif;
    if outcome = 1 then
      if mshr.way = 1 & !QueueHasRoom(l) then
        return;
      endif;
      if mshr.way = 0 then
        sramData := mshr.data;
      else
        QueueWrite(l, mshr.data);
      endif;
    elsif outcome = 2 & !ways[mshr.way].dirty then
      if mshr.way = 0 then
        undefine sramData;
      endif;
      ClearWay(mshr.way);
    endif;
    FreeMshr();
    return;
  endif;

  r := mshr.requester;
  if mshr.bypass then
    if mshr.operation = Read then
      Grant(l, r, mshr.grant);
    endif;
    Respond(r, mshr.data);
    FreeMshr();
    return;
  endif;
  if mshr.way = 1 & !QueueHasRoom(l) then
    return;
  endif;
  ways[mshr.way].valid := true;
  ways[mshr.way].reserved := false;
  ways[mshr.way].line := l;
  ways[mshr.way].dirty := mshr.operation = Write;
  ways[mshr.way].exclusive := false;
  if mshr.way = 0 then
    sramData := mshr.data;
  else
    QueueWrite(l, mshr.data);
  endif;
  if mshr.operation = Read then
    Grant(l, r, mshr.grant);
    Respond(r, mshr.data);
  endif;
  FreeMshr();
end;

-- MIGRATION STEPS

procedure Finish();
begin
  migration.state := MigrationReleasing;
  migration.offered := false;
end;

-- A retried step is offered again some cycles later.
procedure Retry();
begin
  migration.offered := false;
end;

-- Read step: C from the SRAM way with the result, H from MRAM later.
procedure SwapReadStep();
var h: Line;
begin
  h := migration.hotLine;
  if !(ways[1].valid & ways[1].line = h)
     | (migration.partner & !(ways[0].valid & ways[0].line = migration.coldLine))
     | (!migration.partner & ways[0].valid)
     | ways[1].exclusive | (migration.partner & ways[0].exclusive)
     | MshrHolds(h) | EvictionHolds(h) | BackInvalidationHolds(h) | ReadHolds(h)
     | (migration.partner
        & (MshrHolds(migration.coldLine) | EvictionHolds(migration.coldLine)
           | BackInvalidationHolds(migration.coldLine))) then
    Finish();
    return;
  endif;
  if !ReadSlotFree() then
    Retry();
    return;
  endif;
  if migration.partner then
    migration.coldIn := true;
    migration.coldData := sramData;
  endif;
  IssueRead(ForMigration, h);
  migration.readOwed := true;
  migration.state := SwapCommit;
  migration.offered := false;
end;

-- The commit rewrites both tag entries as this pass reads them.
procedure SwapCommitStep();
var held: WayEntry;
begin
  if !(ways[1].valid & ways[1].line = migration.hotLine)
     | (migration.partner & !(ways[0].valid & ways[0].line = migration.coldLine))
     | (!migration.partner & ways[0].valid) then
    Finish();
    return;
  endif;
  if migration.partner & !QueueHasRoom(migration.coldLine) then
    Retry();
    return;
  endif;
  held := ways[0];
  ways[0] := ways[1];
  if migration.partner then
    ways[1] := held;
    QueueWrite(migration.coldLine, migration.coldData);
  else
    ClearWay(1);
  endif;
  sramData := migration.hotData;
  Finish();
end;

-- The MRAM victim W is evicted as in an allocating pass and V takes its way.
-- V's way state comes from the filter as this pass reads it, because a
-- ReadShared answered from the buffer may have granted E since the hand-over.
procedure DemoteCommitStep();
var v: Line;
begin
  v := migration.coldLine;
  if !VictimAllowed(1, false) | !QueueHasRoom(v) then
    Retry();
    return;
  endif;
  EvictVictim(1);
  ways[1].valid := true;
  ways[1].reserved := false;
  ways[1].line := v;
  ways[1].dirty := migration.coldDirty;
  ways[1].exclusive := exclusive[v].valid;
  QueueWrite(v, migration.coldData);
  Finish();
end;

procedure DemoteGiveUpStep();
begin
  if migration.coldDirty then
    if eviction.valid then
      Retry();
      return;
    endif;
    eviction.valid := true;
    eviction.line := migration.coldLine;
    eviction.hasData := true;
    eviction.data := migration.coldData;
  endif;
  Finish();
end;

procedure StepPass();
begin
  if migration.state = SwapRead then
    SwapReadStep();
  elsif migration.state = SwapCommit then
    SwapCommitStep();
  elsif migration.state = DemoteCommit then
    DemoteCommitStep();
  else
    DemoteGiveUpStep();
  endif;
end;

-- SCRUB AND SNOOP PASSES

-- The scrub reads one way into an MSHR, which holds the line until the outcome.
procedure ScrubPass(w: Way);
begin
  scrub := ScrubIdle;
  if !ways[w].valid | Held(ways[w].line) | BusyWay(w) | mshr.state != MshrFree
     | (w = 1 & !ReadSlotFree()) then
    return;
  endif;
  undefine mshr;
  mshr.kind := ScrubMshr;
  mshr.line := ways[w].line;
  mshr.way := w;
  mshr.superseded := false;
  if w = 0 then
    mshr.data := sramData;
    mshr.state := DataReady;
  else
    IssueRead(ForScrub, ways[w].line);
    mshr.state := WaitMram;
  endif;
end;

-- A snooped ReadShared is then answered like a hit, or from memory.
procedure SnoopPass();
var
  l: Line;
  r: Requester;
begin
  if backInvalidation.valid & backInvalidation.answered then
    l := backInvalidation.line;
    if backInvalidation.dirty & HasLine(l) then
      if WayOf(l) = 1 & !QueueHasRoom(l) then
        return;
      endif;
      Supersede(l);
      ways[WayOf(l)].dirty := true;
      if WayOf(l) = 0 then
        sramData := true;
      else
        QueueWrite(l, true);
      endif;
      if mshr.state != MshrFree & mshr.kind = ScrubMshr & mshr.line = l then
        mshr.superseded := true;
      endif;
    elsif backInvalidation.dirty then
      -- a scrub dropped the clean line meanwhile, so the data goes to memory
      if eviction.valid then
        return;
      endif;
      Supersede(l);
      eviction.valid := true;
      eviction.line := l;
      eviction.hasData := true;
      eviction.data := true;
    endif;
    if HasLine(backInvalidation.line) then
      ways[WayOf(backInvalidation.line)].exclusive := false;
    endif;
    undefine backInvalidation;
    backInvalidation.valid := false;
    Release(ByBackInvalidate, 0);
    return;
  endif;
  l := mshr.line;
  r := mshr.requester;
  if HasLine(l) & WayOf(l) = 1 & !ReadSlotFree() then
    return;
  endif;
  ClearExclusive(l);
  if HasLine(l) then
    if WayOf(l) = 0 then
      Respond(r, sramData);
    else
      IssueHitRead(l, r);
    endif;
    FreeMshr();
  else
    mshr.state := WaitAddress;
    mshr.kind := MissMshr;
    mshr.bypass := true;
    mshr.grant := false;
  endif;
end;

-- P0 SOURCE SELECTION

function FirstAwake(): ReplaySlot;
begin
  for s: ReplaySlot do
    if replay[s].valid & replay[s].awake then
      return s;
    endif;
  end;
  error "no awake entry";
end;

function AnyAwake(): boolean;
begin
  return exists s: ReplaySlot do replay[s].valid & replay[s].awake endexists;
end;

function StepOffered(): boolean;
begin
  return MigrationBusy() & migration.offered;
end;

function SelectSource(): Source;
begin
  if backInvalidation.valid & backInvalidation.answered
     | mshr.state = SnoopAnswered then
    return SnoopSource;
  endif;
  if mshr.state = DataReady then return FillSource; endif;
  if StepOffered() then return StepSource; endif;
  if AnyAwake() then return ReplaySource; endif;
  if exists r: Requester do request[r].progress = Queued endexists then
    return CoreSource;
  endif;
  if scrub = ScrubWanted then return ScrubSource; endif;
  return NoSource;
end;

-- START STATE

startstate
  for r: Requester do
    undefine request[r];
    request[r].progress := Idle;
  end;
  undefine pass;
  pass.stage := 0;
  for s: ReplaySlot do
    undefine replay[s];
    replay[s].valid := false;
  end;
  for w: Way do
    ClearWay(w);
  end;
  undefine sramData;
  undefine mramData;
  undefine mramLine;
  undefine mshr;
  mshr.state := MshrFree;
  undefine eviction;
  eviction.valid := false;
  undefine awaiting;
  awaiting.valid := false;
  undefine queue;
  queue.count := 0;
  queue.writing := false;
  for s: ReadSlot do
    undefine reads[s];
    reads[s].valid := false;
  end;
  undefine migration;
  migration.state := MigrationIdle;
  scrub := ScrubIdle;
  for l: Line do
    undefine exclusive[l];
    exclusive[l].valid := false;
  end;
  filterValid := false;
  undefine filterLine;
  undefine backInvalidation;
  backInvalidation.valid := false;
  for l: Line do
    memory[l] := true;
  end;
end;

-- CLOCK

-- One pass per set is in P1-P4 at a time, because every pass of this model
-- has the same set and the stall rule holds P0 on a set match.

-- Which free choices of the P4 rule change anything for the pass in P4
function ChoiceMatters(choice: Choice): boolean;
begin
  if pass.source = CoreSource | pass.source = ReplaySource then
    return true;
  endif;
  if pass.source = FillSource then
    return mshr.kind = ScrubMshr;
  endif;
  if pass.source = ScrubSource then
    return choice <= 1;
  endif;
  return choice = 0;
end;

function AskAllowed(choice: Choice): boolean;
begin
  if pass.source = CoreSource | pass.source = ReplaySource then
    return AskMatters(pass.requester, choice);
  endif;
  return false;
end;

function GrantAllowed(): boolean;
begin
  if pass.source = CoreSource | pass.source = ReplaySource then
    return GrantMatters(pass.requester);
  endif;
  return false;
end;

procedure Execute(choice: Choice; ask: boolean; grant: boolean);
begin
  if pass.source = CoreSource | pass.source = ReplaySource then
    RequestPass(choice, ask, grant);
  elsif pass.source = FillSource then
    FillPass(choice);
  elsif pass.source = SnoopSource then
    SnoopPass();
  elsif pass.source = StepSource then
    StepPass();
  elsif pass.source = ScrubSource then
    ScrubPass(choice);
  endif;
  undefine pass;
  pass.stage := 0;
end;

-- P0 selection and the P1 address CAMs. A ReadShared that needs no snoop
-- takes the buffer's copy of its line in P1.
procedure Enter(source: Source; r: Requester);
var
  slot: ReplaySlot;
  l: Line;
begin
  undefine pass;
  pass.stage := 1;
  pass.source := source;
  pass.blocker := NoBlocker;
  pass.blockerGone := false;
  pass.fromBuffer := false;
  if source = CoreSource | source = ReplaySource then
    if source = ReplaySource then
      slot := FirstAwake();
      pass.slot := slot;
      pass.requester := replay[slot].requester;
      replay[slot].awake := false;
    else
      pass.requester := r;
    endif;
    l := request[pass.requester].line;
    pass.blocker := FindBlocker(l, source = ReplaySource);
    if pass.blocker = ByReplay then
      pass.blockerSlot := EarlierWaiter(l);
    endif;
    if pass.blocker = ByMigration & request[pass.requester].operation = Read
       & !OwnedByOther(l, pass.requester) & BufferHasData(l) then
      pass.blocker := NoBlocker;
      pass.fromBuffer := true;
      pass.bufferData := BufferData(l);
    endif;
  endif;
end;

rule "cycle, pass in P1"
  pass.stage = 1
==>
begin
  pass.stage := 2;
end;

ruleset choice: Choice; ask: boolean; grant: boolean do
  rule "cycle, pass in P4"
    pass.stage = 2
    & (choice = 0 | ChoiceMatters(choice))
    & (!ask | AskAllowed(choice))
    & (!grant | GrantAllowed())
  ==>
  begin
    Execute(choice, ask, grant);
  end;
end;

ruleset r: Requester do
  rule "cycle, core request enters"
    pass.stage = 0 & SelectSource() = CoreSource & request[r].progress = Queued
  ==>
  begin
    Enter(CoreSource, r);
  end;
end;

rule "cycle, other source enters"
  pass.stage = 0 & SelectSource() != NoSource & SelectSource() != CoreSource
==>
var r: Requester;
begin
  undefine r;
  Enter(SelectSource(), r);
end;

-- REQUESTERS

-- A core reads a line it does not hold exclusively, and writes back a line
-- that no other core holds exclusively.
ruleset r: Requester; op: Operation; l: Line do
  rule "request arrives"
    request[r].progress = Idle
    & (op = Read -> !(exclusive[l].valid & exclusive[l].holder = r))
    & (op = Write -> !OwnedByOther(l, r))
  ==>
  begin
    request[r].progress := Queued;
    request[r].operation := op;
    request[r].line := l;
  end;
end;

rule "scrub requested"
  SCRUB & scrub = ScrubIdle
==>
begin
  scrub := ScrubWanted;
end;

-- MIGRATION ENGINE

-- A commit is offered once the MRAM line is in and the write queue is below
-- its threshold, and a retried step after its gap.
rule "migration step offered"
  MigrationBusy() & migration.state != MigrationReleasing & !migration.offered
  & !migration.readOwed
==>
begin
  migration.offered := true;
end;

-- After the backoff a swap ends without a write and a demotion gives up.
rule "migration backoff expires"
  ((migration.state = SwapCommit & !migration.readOwed) | migration.state = DemoteCommit)
  & !migration.offered
==>
begin
  if migration.swap then
    Finish();
  else
    migration.state := DemoteGiveUp;
    migration.offered := true;
  endif;
end;

rule "migration buffer released"
  migration.state = MigrationReleasing
==>
begin
  undefine migration;
  migration.state := MigrationIdle;
  Release(ByMigration, 0);
end;

-- AXI

rule "read address issued"
  mshr.state = WaitAddress & !EvictionHolds(mshr.line) & !AwaitingHolds(mshr.line)
==>
begin
  mshr.state := ReadIssued;
end;

rule "read data returns"
  mshr.state = ReadIssued
==>
begin
  mshr.data := memory[mshr.line];
  mshr.state := DataReady;
end;

rule "write data accepted"
  eviction.valid & eviction.hasData & !awaiting.valid
==>
begin
  awaiting.valid := true;
  awaiting.line := eviction.line;
  awaiting.data := eviction.data;
  undefine eviction;
  eviction.valid := false;
  Release(ByEviction, 0);
end;

rule "write response returns"
  awaiting.valid
==>
begin
  memory[awaiting.line] := awaiting.data;
  undefine awaiting;
  awaiting.valid := false;
  Release(ByAwaitingWrite, 0);
end;

-- SNOOP RESPONSES

-- Only a core that held the line exclusively can answer with dirty data. The
-- model leaves out a dirty answer for a line with no L2 copy when it arrives.
ruleset dirty: boolean do
  rule "back-invalidation answered"
    backInvalidation.valid & !backInvalidation.answered
    & (dirty -> DIRTY_ANSWERS & backInvalidation.owned & HasLine(backInvalidation.line))
  ==>
  begin
    backInvalidation.answered := true;
    backInvalidation.dirty := dirty;
  end;
end;

rule "snoop answered"
  mshr.state = WaitSnoop
==>
begin
  mshr.state := SnoopAnswered;
end;

-- MRAM SUB-ARRAY

-- Reads go ahead of writes, but never into a write already in the array.
ruleset s: ReadSlot do
  rule "MRAM read served"
    reads[s].valid & !queue.writing
  ==>
  var v: Value;
  begin
    v := MramValue(reads[s].line);
    if reads[s].purpose = ForHit then
      Respond(reads[s].requester, v);
    elsif reads[s].purpose = ForEviction then
      assert eviction.valid & eviction.line = reads[s].line "eviction read lost";
      eviction.hasData := true;
      eviction.data := v;
    elsif reads[s].purpose = ForMigration then
      migration.hotData := v;
      migration.hotIn := true;
      migration.readOwed := false;
    else
      assert mshr.kind = ScrubMshr & mshr.state = WaitMram "scrub read lost";
      mshr.data := v;
      mshr.state := DataReady;
    endif;
    undefine reads[s];
    reads[s].valid := false;
    Release(ByMramRead, 0);
  end;
end;

rule "MRAM write starts"
  queue.count > 0 & !queue.writing & forall s: ReadSlot do !reads[s].valid endforall
==>
begin
  queue.writing := true;
end;

rule "MRAM write completes"
  queue.writing
==>
begin
  mramData := queue.entry[0].data;
  mramLine := queue.entry[0].line;
  for q: QueueSlot do
    if q + 1 < queue.count then
      queue.entry[q] := queue.entry[q + 1];
    endif;
  end;
  queue.count := queue.count - 1;
  undefine queue.entry[queue.count];
  queue.writing := false;
end;

-- PROPERTIES

function Settled(): boolean;
begin
  return forall r: Requester do request[r].progress = Idle endforall;
end;

function Demoting(l: Line): boolean;
begin
  return (migration.state = DemoteCommit | migration.state = DemoteGiveUp)
       & migration.coldLine = l;
end;

invariant "a line is in at most one way"
  forall l: Line do
    !(ways[0].valid & ways[1].valid & ways[0].line = l & ways[1].line = l)
  endforall;

invariant "a demoted line is in no way until its commit"
  forall l: Line do
    Demoting(l) -> !HasLine(l) & !MshrHolds(l) & !EvictionHolds(l)
  endforall;

invariant "a line is in at most one of MSHR, eviction entry and write list"
  forall l: Line do
    !(MshrHolds(l) & EvictionHolds(l)) & !(MshrHolds(l) & AwaitingHolds(l))
    & !(EvictionHolds(l) & AwaitingHolds(l))
  endforall;

invariant "the L2 copy is the latest write"
  forall l: Line do
    HasLine(l)
    -> (WayOf(l) = 0 & sramData) | (WayOf(l) = 1 & MramValue(l))
  endforall;

invariant "written-back data is the latest write"
  (eviction.valid & eviction.hasData -> eviction.data)
  & (awaiting.valid -> awaiting.data)
  & (mshr.state = DataReady & !(mshr.kind = ScrubMshr & mshr.superseded) -> mshr.data);

invariant "a migration buffer holds the latest write"
  MigrationBusy()
  -> (migration.swap & migration.hotIn -> migration.hotData)
     & ((!migration.swap | migration.partner) & migration.coldIn -> migration.coldData);

invariant "memory holds the latest write of a line the bank does not hold"
  forall l: Line do
    (!HasLine(l) & !EvictionHolds(l) & !AwaitingHolds(l) & !MshrHolds(l) & !Demoting(l))
    -> memory[l]
  endforall;

invariant "the way state agrees with the snoop filter"
  forall w: Way do
    (ways[w].valid & !BackInvalidationHolds(ways[w].line))
    -> ways[w].exclusive = exclusive[ways[w].line].valid
  endforall;

invariant "replay order per line"
  forall s: ReplaySlot do forall t: ReplaySlot do
    (s != t & replay[s].valid & replay[t].valid
     & request[replay[s].requester].line = request[replay[t].requester].line)
    -> (replay[s].blocker = ByReplay & replay[s].blockerSlot = t)
       | (replay[t].blocker = ByReplay & replay[t].blockerSlot = s)
  endforall endforall;

liveness "every request can be answered"
  Settled();
