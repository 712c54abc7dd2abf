-- CONSTANTS

const
  REQUESTERS: 2;
  LINES: 2;
  REPLAY_SLOTS: 2;
  QUEUE_SLOTS: 2;                -- MRAM write queue
  READ_SLOTS: 1;                 -- MRAM reads waiting for the sub-array
  SCRUB: false;                  -- patrol scrub as a pass source
  BACK_INVALIDATION: false;      -- one-entry snoop filter with its back-invalidation

-- TYPES

type
  Requester: scalarset(REQUESTERS);
  Line: scalarset(LINES);
  Value: boolean;                -- data equals the latest write
  Way: 0..1;                     -- way 0 SRAM, way 1 MRAM
  Placement: 0..2;               -- 0 SRAM, 1 MRAM, 2 bypass
  ReplaySlot: 0..REPLAY_SLOTS-1;
  QueueSlot: 0..QUEUE_SLOTS-1;
  QueueCount: 0..QUEUE_SLOTS;
  ReadSlot: 0..READ_SLOTS-1;
  Stage: 0..4;                   -- 0 no pass in P1-P4

  Operation: enum {Read, Write};
  Progress: enum {Idle, Queued, Replaying, Outstanding};
  Blocker: enum {NoBlocker, ByMshr, ByEviction, ByAwaitingWrite,
                 ByBackInvalidate, ByMigration, ByScrub, ByMramRead, ByReplay};
  Source: enum {NoSource, FillSource, SnoopSource, MigrationCommitSource,
                MigrationStartSource, ReplaySource, CoreSource, ScrubSource};
  Purpose: enum {ForHit, ForEviction, ForMigration, ForScrub};
  MshrState: enum {MshrFree, WaitAddress, ReadIssued, DataReady};
  MigrationState: enum {MigrationIdle, MigrationWanted, MigrationReading, MigrationReady};
  ScrubState: enum {ScrubIdle, ScrubWanted, ScrubReading, ScrubCorrecting};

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
  end;

  Mshr: record
    state: MshrState;
    line: Line;
    requester: Requester;
    operation: Operation;
    way: Way;
    bypass: boolean;
    data: Value;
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

  Migration: record
    state: MigrationState;
    sramData: Value;
    mramData: Value;
  end;

  Scrub: record
    state: ScrubState;
    line: Line;
    data: Value;
  end;

  BackInvalidation: record
    valid: boolean;
    line: Line;
    answered: boolean;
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
  scrub: Scrub;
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

function MigrationHolds(l: Line): boolean;
begin
  return (migration.state = MigrationReading | migration.state = MigrationReady)
       & HasLine(l);
end;

function ScrubHolds(l: Line): boolean;
begin
  return (scrub.state = ScrubReading | scrub.state = ScrubCorrecting) & scrub.line = l;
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
       | MigrationHolds(l) | ScrubHolds(l) | ReadHolds(l);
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
  if migration.state = MigrationReading | migration.state = MigrationReady then
    if ways[0].line = l then
      migration.sramData := false;
    endif;
    if migration.state = MigrationReady & ways[1].line = l then
      migration.mramData := false;
    endif;
  endif;
  if scrub.state = ScrubCorrecting & scrub.line = l then
    scrub.data := false;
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

function VictimAllowed(w: Way): boolean;
begin
  if ways[w].reserved | migration.state != MigrationIdle & migration.state != MigrationWanted then
    return false;
  endif;
  if !ways[w].valid then
    return true;
  endif;
  if Held(ways[w].line) then
    return false;
  endif;
  if ways[w].dirty then
    return !eviction.valid & (w = 0 | ReadSlotFree());
  endif;
  return true;
end;

function FilterAllowed(l: Line): boolean;
begin
  return !filterValid | filterLine = l
       | (!backInvalidation.valid & !Held(filterLine));
end;

procedure ListLine(l: Line);
begin
  if !BACK_INVALIDATION then
    return;
  endif;
  if filterValid & filterLine != l then
    backInvalidation.valid := true;
    backInvalidation.line := filterLine;
    backInvalidation.answered := false;
  endif;
  filterValid := true;
  filterLine := l;
end;

-- P1 ADDRESS CAMS

-- An earlier waiting request for the line is checked first, so that
-- requests for one line replay in arrival order.
function FindBlocker(l: Line; self: Requester; fromReplay: boolean): Blocker;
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
  if ScrubHolds(l) then return ByScrub; endif;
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
function RequestCanCommit(r: Requester; place: Placement): boolean;
var l: Line;
begin
  l := request[r].line;
  if HasLine(l) then
    if request[r].operation = Read then
      return place = 0 & FilterAllowed(l) & (WayOf(l) = 0 | ReadSlotFree());
    else
      return place = 0 & (WayOf(l) = 0 | QueueHasRoom(l));
    endif;
  endif;
  if request[r].operation = Read & !FilterAllowed(l) then
    return false;
  endif;
  if place = 2 then
    return request[r].operation = Write & !eviction.valid
         | request[r].operation = Read & mshr.state = MshrFree;
  endif;
  return mshr.state = MshrFree & VictimAllowed(place);
end;

procedure CommitRequest(r: Requester; place: Placement);
var
  l: Line;
  w: Way;
  v: Value;
begin
  l := request[r].line;
  if request[r].operation = Read then
    ListLine(l);
    if HasLine(l) then
      w := WayOf(l);
      if w = 0 then
        Respond(r, sramData);
      else
        IssueHitRead(l, r);
        request[r].progress := Outstanding;
      endif;
    else
      undefine mshr;
      mshr.state := WaitAddress;
      mshr.line := l;
      mshr.requester := r;
      mshr.operation := Read;
      mshr.bypass := place = 2;
      if place != 2 then
        mshr.way := place;
        EvictVictim(place);
      endif;
      request[r].progress := Outstanding;
    endif;

  else
    Supersede(l);
    v := true;
    if HasLine(l) then
      w := WayOf(l);
      ways[w].dirty := true;
      if w = 0 then
        sramData := v;
      else
        QueueWrite(l, v);
      endif;
    elsif place = 2 then
      eviction.valid := true;
      eviction.line := l;
      eviction.hasData := true;
      eviction.data := v;
    else
      undefine mshr;
      mshr.state := DataReady;
      mshr.line := l;
      mshr.requester := r;
      mshr.operation := Write;
      mshr.bypass := false;
      mshr.way := place;
      mshr.data := v;
      EvictVictim(place);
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

procedure RequestPass(place: Placement);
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
  if !RequestCanCommit(r, place) then
    if pass.source = ReplaySource then
      replay[pass.slot].awake := true;
    endif;
    return;
  endif;
  if pass.source = ReplaySource then
    RemoveReplay(pass.slot);
  endif;
  CommitRequest(r, place);
end;

procedure FillPass();
var
  r: Requester;
  l: Line;
begin
  r := mshr.requester;
  l := mshr.line;
  if mshr.bypass then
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
  if mshr.way = 0 then
    sramData := mshr.data;
  else
    QueueWrite(l, mshr.data);
  endif;
  if mshr.operation = Read then
    Respond(r, mshr.data);
  endif;
  FreeMshr();
end;

procedure MigrationStartPass();
begin
  if !(ways[0].valid & ways[1].valid) | ways[0].reserved | ways[1].reserved
     | Held(ways[0].line) | Held(ways[1].line) | !ReadSlotFree() then
    migration.state := MigrationIdle;
    return;
  endif;
  migration.state := MigrationReading;
  migration.sramData := sramData;
  IssueRead(ForMigration, ways[1].line);
end;

-- The commit swaps the tag entries as this pass reads them.
procedure MigrationCommitPass();
var held: WayEntry;
begin
  if !QueueHasRoom(ways[0].line) then
    return;
  endif;
  held := ways[0];
  ways[0] := ways[1];
  ways[1] := held;
  sramData := migration.mramData;
  QueueWrite(ways[1].line, migration.sramData);
  undefine migration;
  migration.state := MigrationIdle;
  Release(ByMigration, 0);
end;

procedure ScrubPass();
begin
  if !ways[1].valid | Held(ways[1].line) | !ReadSlotFree() then
    undefine scrub;
    scrub.state := ScrubIdle;
    return;
  endif;
  scrub.state := ScrubReading;
  scrub.line := ways[1].line;
  IssueRead(ForScrub, ways[1].line);
end;

procedure SnoopPass();
begin
  undefine backInvalidation;
  backInvalidation.valid := false;
  Release(ByBackInvalidate, 0);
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

function SelectSource(): Source;
begin
  if backInvalidation.valid & backInvalidation.answered then return SnoopSource; endif;
  if mshr.state = DataReady then return FillSource; endif;
  if migration.state = MigrationReady then return MigrationCommitSource; endif;
  if migration.state = MigrationWanted then return MigrationStartSource; endif;
  if AnyAwake() then return ReplaySource; endif;
  if exists r: Requester do request[r].progress = Queued endexists then
    return CoreSource;
  endif;
  if scrub.state = ScrubWanted then return ScrubSource; endif;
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
  undefine scrub;
  scrub.state := ScrubIdle;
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

-- P4 actions of the pass, with the placement decision as a free choice
procedure Execute(place: Placement);
begin
  if pass.source = CoreSource | pass.source = ReplaySource then
    RequestPass(place);
  elsif pass.source = FillSource then
    FillPass();
  elsif pass.source = SnoopSource then
    SnoopPass();
  elsif pass.source = MigrationStartSource then
    MigrationStartPass();
  elsif pass.source = MigrationCommitSource then
    MigrationCommitPass();
  elsif pass.source = ScrubSource then
    ScrubPass();
  endif;
  undefine pass;
  pass.stage := 0;
end;

-- P0 selection and the P1 address CAMs
procedure Enter(source: Source; r: Requester);
var slot: ReplaySlot;
begin
  undefine pass;
  pass.stage := 1;
  pass.source := source;
  pass.blocker := NoBlocker;
  pass.blockerGone := false;
  if source = CoreSource | source = ReplaySource then
    if source = ReplaySource then
      slot := FirstAwake();
      pass.slot := slot;
      pass.requester := replay[slot].requester;
      replay[slot].awake := false;
    else
      pass.requester := r;
    endif;
    pass.blocker := FindBlocker(request[pass.requester].line, pass.requester,
                                source = ReplaySource);
    if pass.blocker = ByReplay then
      pass.blockerSlot := EarlierWaiter(request[pass.requester].line);
    endif;
  endif;
end;

rule "cycle, pass in P1 to P3"
  pass.stage >= 1 & pass.stage <= 3
==>
begin
  pass.stage := pass.stage + 1;
end;

ruleset place: Placement do
  rule "cycle, pass in P4"
    pass.stage = 4
    & (place = 0 | pass.source = CoreSource | pass.source = ReplaySource)
  ==>
  begin
    Execute(place);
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

ruleset r: Requester; op: Operation; l: Line do
  rule "request arrives"
    request[r].progress = Idle
  ==>
  begin
    request[r].progress := Queued;
    request[r].operation := op;
    request[r].line := l;
  end;
end;

rule "migration requested"
  migration.state = MigrationIdle
==>
begin
  migration.state := MigrationWanted;
end;

rule "scrub requested"
  SCRUB & scrub.state = ScrubIdle
==>
begin
  scrub.state := ScrubWanted;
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

-- SNOOP RESPONSE

rule "back-invalidation answered"
  backInvalidation.valid & !backInvalidation.answered
==>
begin
  backInvalidation.answered := true;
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
      migration.mramData := v;
      migration.state := MigrationReady;
    else
      scrub.data := v;
      scrub.state := ScrubCorrecting;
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

rule "scrub correction queued"
  scrub.state = ScrubCorrecting & QueueHasRoom(scrub.line)
==>
begin
  QueueWrite(scrub.line, scrub.data);
  undefine scrub;
  scrub.state := ScrubIdle;
  Release(ByScrub, 0);
end;

-- PROPERTIES

function Settled(): boolean;
begin
  return forall r: Requester do request[r].progress = Idle endforall;
end;

invariant "a line is in at most one way"
  forall l: Line do
    !(ways[0].valid & ways[1].valid & ways[0].line = l & ways[1].line = l)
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
  & (mshr.state = DataReady -> mshr.data);

invariant "memory holds the latest write of a line the bank does not hold"
  forall l: Line do
    (!HasLine(l) & !EvictionHolds(l) & !AwaitingHolds(l) & !MshrHolds(l))
    -> memory[l]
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
