-- Sandpoint-HN coherence messages between three agents and the home

const
  NUM_AGENTS: 3;
  NUM_LINES: 2;
  -- three pointers keep the two-line run out of count mode
  MAX_POINTERS: 3;
  -- trackers and park entries together fewer than the requests that can be
  -- out, so that requests get parked and refused
  NUM_TRACKERS: 2;
  PARK_ENTRIES: 1;
  NUM_ENTRIES: 1;
  -- agent transactions in flight at once over all lines, 0 for no limit
  MAX_IN_FLIGHT: 0;
  -- a line takes a new agent transaction only once the last one has left
  -- every link and the home
  ONE_PER_LINE: true;
  -- a message may name its tracker while the entry is free
  NAME_CHOICE: false;
  ATOMICS: false;
  -- rumur's liveness pass proves about one backward step over every state per
  -- pass, too slow for the two-line run, so it is switched off there
  CHECK_PROGRESS: false;
  -- the I/O master writes lines with a stash target
  STASH: false;

type
  Agent: scalarset(NUM_AGENTS);
  Line: scalarset(NUM_LINES);
  Entry: scalarset(NUM_ENTRIES);
  AgentCount: 0 .. NUM_AGENTS;
  TrackerCount: 0 .. NUM_TRACKERS;
  ParkCount: 0 .. PARK_ENTRIES;
  QueueIndex: 0 .. NUM_AGENTS - 1;

  CacheState: enum { I, S, E, O, M };
  Pending: enum {
    NOTHING, FETCHING_SHARED, FETCHING_OWNED, UPGRADING, EVICTING, ATOMIC_PENDING,
    -- a stash accepted and its fill not yet in
    STASHING
  };

  Op: enum {
    FETCH_SHARED, FETCH_OWNED, UPGRADE, DROP, FLUSH,
    FORWARD_SHARED, FORWARD_OWNED, KILL, KILL_ALL, RECALL,
    SNOOP_ACK, FORWARD_DONE, SNOOP_DATA,
    UPGRADED, DROP_ACK, RETRY, FILL, FORWARD,
    ATOMIC, ATOMIC_OLD,
    IO_WRITE_FULL, IO_WRITE_PARTIAL, STASH_SNOOP, STASH_ACCEPT
  };

  -- The done-ack name chosen when the completion or forward is sent
  NameKind: enum { NAME_TRACKER, NAME_ENTRY };
  Name: record
    kind: NameKind;
    entry: Entry;
  end;

  -- The links are unordered, and no agent ever has two messages of one kind
  -- in flight for one line, so a slot per agent, line and kind is a multiset.
  Message: record
    op: Op;
    state: CacheState;
    fresh: boolean;
    requester: Agent;
    resent: boolean;
    name: Name;
  end;

  CacheLine: record
    state: CacheState;
    fresh: boolean;
    pending: Pending;
    held: boolean;
    -- a stash snoop held for the drop-ack
    stash_held: boolean;
    refused: boolean;
  end;

  DirKind: enum { DIR_INVALID, DIR_EXACT, DIR_COUNT };

  Directory: record
    kind: DirKind;
    owner_valid: boolean;
    owner: Agent;
    sharers: array [Agent] of boolean;
    count: AgentCount;
  end;

  Phase: enum { LOOKUP, ACTIVE };
  Plan: enum { PLAN_FORWARD, PLAN_FILL, PLAN_UPGRADE, PLAN_ATOMIC, PLAN_STASH };
  -- held back until the target's first-phase answer, offered, answered
  StashPhase: enum { STASH_HELD_BACK, STASH_OFFERED, STASH_ACCEPTED, STASH_DECLINED };
  -- cover points that some runs cannot reach
  Point: enum {
    REQUEST_REFUSED, REFUSED_OTHER_LINE_BUSY, REFUSED_BOTH_LINES,
    RESENT_STRAIGHT_ON, RESENT_JOINS_PARK, GRANT_BEFORE_RETRY,
    STASH_TO_SHARER, STASH_TO_DIRTY_OWNER, STASH_IN_COUNT_MODE,
    STASH_WITH_FIRST_PHASE, TARGET_EVICTION_CROSSES, STASH_AFTER_EVICTION,
    STASH_DURING_BROADCAST, MERGE_DURING_BROADCAST, MERGE_OWNER_DATA,
    MERGE_MEMORY_DATA, MEETS_REFUSED, MEETS_PARKED, MEETS_WAITING, HELD,
    HELD_ACCEPTED, DECLINED_BUSY, DECLINED_AT_WILL, ACCEPTED_ANSWERING,
    ACCEPTED_BEFORE_MERGE, ACCEPTED_EMPTY, ACCEPTED_POINTER, ACCEPTED_COUNT,
    DECLINED_EMPTY, DECLINED_POINTER, DECLINED_COUNT, FILL_NAMES_ENTRY,
    FILL_NAMES_TRACKER, TARGET_EVICTS, WRITE_WAITS
  };

  FirstPhase: enum { PHASE_EMPTY, PHASE_POINTER, PHASE_COUNT };
  Source: enum { SOURCE_MEMORY, SOURCE_FLUSH, SOURCE_SNOOP };
  Speculation: enum { SPEC_NONE, SPEC_PENDING, SPEC_RETURNED };

  Tracker: record
    phase: Phase;
    op: Op;
    requester: Agent;
    early_evict: array [Agent] of boolean;
    live: Directory;
    snoop: array [Agent] of Op;
    evicted_owing: array [Agent] of boolean;
    plan: Plan;
    counting: boolean;
    holders_needed: AgentCount;
    holders_seen: AgentCount;
    source: Source;
    source_fresh: boolean;
    spec: Speculation;
    spec_fresh: boolean;
    -- completion taken by the router, and started on its link
    completed: boolean;
    started: boolean;
    completion: Message;
    name: Name;
    written: boolean;
    done: boolean;
    -- a stashed write names its target as requester
    stash: StashPhase;
    first_phase: FirstPhase;
    -- the merged line is in the write-back buffer, and its data
    merged: boolean;
    line_fresh: boolean;
  end;

  DoneEntry: record
    busy: boolean;
    line: Line;
    requester: Agent;
    acked: boolean;
    handed: boolean;
  end;

  Waiter: record
    op: Op;
    agent: Agent;
  end;

  Parked: record
    op: Op;
    agent: Agent;
    line: Line;
  end;

  HomeLine: record
    dir: Directory;
    memory_fresh: boolean;
    busy: boolean;
    -- the tracker has handed the line to its done-ack entry
    handed: boolean;
    tracker: Tracker;
    queue: array [QueueIndex] of Waiter;
    queue_length: 0 .. NUM_AGENTS;
  end;

var
  cache: array [Agent] of array [Line] of CacheLine;
  home: array [Line] of HomeLine;
  request_link: array [Agent] of array [Line] of Message;
  answer_link: array [Agent] of array [Line] of Message;
  done_link: array [Agent] of array [Line] of Name;
  snoop_link: array [Agent] of array [Line] of Message;
  response_link: array [Agent] of array [Line] of Message;
  -- the stash snoop and its answer have slots of their own
  stash_link: array [Agent] of array [Line] of Message;
  stash_answer_link: array [Agent] of array [Line] of Message;
  -- an I/O write to the line has not had its response yet
  io_pending: array [Line] of boolean;
  grants_in_flight: array [Agent] of 0 .. NUM_LINES;
  grants_held: array [Agent] of 0 .. NUM_LINES;
  retries_owed: array [Agent] of 0 .. NUM_LINES;
  kept: array [Agent] of ParkCount;
  park: array [0 .. PARK_ENTRIES - 1] of Parked;
  park_length: ParkCount;
  trackers_used: TrackerCount;
  late_reads: TrackerCount;
  entries: array [Entry] of DoneEntry;

-- Refusals need two agent transactions, and waiting behind a busy line needs
-- two trackers. The start state calls every point with hit low, which counts
-- it as reached in a run that cannot reach it.

function CountedAsReached(point: Point): boolean;
begin
  switch point
  case REQUEST_REFUSED, REFUSED_OTHER_LINE_BUSY, REFUSED_BOTH_LINES,
       RESENT_STRAIGHT_ON, RESENT_JOINS_PARK, GRANT_BEFORE_RETRY:
    return MAX_IN_FLIGHT = 1;
  case MEETS_REFUSED:
    return !STASH | MAX_IN_FLIGHT = 1;
  case MEETS_WAITING, WRITE_WAITS:
    return !STASH | NUM_TRACKERS = 1;
  else
    return !STASH;
  end;
end;

procedure CoverPoint(point: Point; hit: boolean);
var
  reached: boolean;
begin
  reached := CountedAsReached(point) | hit;
  switch point
  case REQUEST_REFUSED: cover "request refused" reached;
  case REFUSED_OTHER_LINE_BUSY: cover "request refused while the other line holds a tracker" reached;
  case REFUSED_BOTH_LINES: cover "agent refused on both lines" reached;
  case RESENT_STRAIGHT_ON: cover "resent request goes straight on" reached;
  case RESENT_JOINS_PARK: cover "resent request joins the park" reached;
  case GRANT_BEFORE_RETRY: cover "grant arrives before its retry" reached;
  case STASH_TO_SHARER: cover "stash to a listed sharer" reached;
  case STASH_TO_DIRTY_OWNER: cover "stash to the dirty owner of a partial write" reached;
  case STASH_IN_COUNT_MODE: cover "stash in count mode" reached;
  case STASH_WITH_FIRST_PHASE: cover "stash snoop goes out with a first phase" reached;
  case TARGET_EVICTION_CROSSES: cover "target's eviction crosses its first-phase snoop" reached;
  case STASH_AFTER_EVICTION: cover "stash snoop sent on the target's answer after its eviction" reached;
  case STASH_DURING_BROADCAST: cover "count-mode stash snoop sent with the broadcast still going out" reached;
  case MERGE_DURING_BROADCAST: cover "count-mode merge with the broadcast still going out" reached;
  case MERGE_OWNER_DATA: cover "stashed partial write merges owner data" reached;
  case MERGE_MEMORY_DATA: cover "stashed partial write merges memory data" reached;
  case MEETS_REFUSED: cover "stash snoop meets a refused request" reached;
  case MEETS_PARKED: cover "stash snoop meets a parked request" reached;
  case MEETS_WAITING: cover "stash snoop meets a request waiting behind it" reached;
  case HELD: cover "stash snoop held for a drop-ack" reached;
  case HELD_ACCEPTED: cover "held stash snoop accepted after its drop-ack" reached;
  case DECLINED_BUSY: cover "stash declined by a target with a transaction" reached;
  case DECLINED_AT_WILL: cover "stash declined at will" reached;
  case ACCEPTED_ANSWERING: cover "stash accepted while the first phase is still answering" reached;
  case ACCEPTED_BEFORE_MERGE: cover "stash accepted before the merge" reached;
  case ACCEPTED_EMPTY: cover "stash accepted after an empty first phase" reached;
  case ACCEPTED_POINTER: cover "stash accepted after a pointer first phase" reached;
  case ACCEPTED_COUNT: cover "stash accepted after a count-mode first phase" reached;
  case DECLINED_EMPTY: cover "stash declined after an empty first phase" reached;
  case DECLINED_POINTER: cover "stash declined after a pointer first phase" reached;
  case DECLINED_COUNT: cover "stash declined after a count-mode first phase" reached;
  case FILL_NAMES_ENTRY: cover "stash fill names an entry" reached;
  case FILL_NAMES_TRACKER: cover "stash fill names its tracker" reached;
  case TARGET_EVICTS: cover "target evicts its stashed line before the hand-off" reached;
  case WRITE_WAITS: cover "I/O write waits behind a stash" reached;
  end;
end;

-- Directory helpers

function IsOwner(d: Directory; a: Agent): boolean;
begin
  if d.owner_valid then
    return d.owner = a;
  end;
  return false;
end;

function Listed(d: Directory; a: Agent): boolean;
begin
  if d.kind = DIR_INVALID then
    return false;
  end;
  if IsOwner(d, a) then
    return true;
  end;
  if d.kind = DIR_EXACT then
    return d.sharers[a];
  end;
  return d.count > 0;
end;

function SharerCount(d: Directory): AgentCount;
var
  n: AgentCount;
begin
  n := 0;
  for a: Agent do
    if d.sharers[a] then
      n := n + 1;
    end;
  end;
  return n;
end;

function HasHolders(d: Directory): boolean;
begin
  if d.owner_valid | SharerCount(d) > 0 then
    return true;
  end;
  if d.kind = DIR_COUNT then
    return d.count > 0;
  end;
  return false;
end;

function Decode(d: Directory): Directory;
var
  live: Directory;
begin
  live := d;
  if live.kind = DIR_INVALID then
    live.kind := DIR_EXACT;
  end;
  return live;
end;

function Encode(live: Directory): Directory;
var
  d: Directory;
  n: AgentCount;
begin
  d := live;
  if d.kind = DIR_EXACT then
    n := SharerCount(d);
    if n > MAX_POINTERS then
      d.kind := DIR_COUNT;
      d.count := n;
      for a: Agent do
        d.sharers[a] := false;
      end;
    elsif n = 0 & !d.owner_valid then
      d.kind := DIR_INVALID;
    end;
  elsif d.count = 0 then
    d.kind := d.owner_valid ? DIR_EXACT : DIR_INVALID;
    undefine d.count;
  end;
  return d;
end;

procedure RemoveAgent(var d: Directory; a: Agent);
begin
  if IsOwner(d, a) then
    d.owner_valid := false;
    undefine d.owner;
  elsif d.kind = DIR_EXACT then
    d.sharers[a] := false;
  elsif d.kind = DIR_COUNT & d.count > 0 then
    d.count := d.count - 1;
  end;
end;

procedure AddSharer(var d: Directory; a: Agent);
begin
  if d.kind = DIR_COUNT then
    assert d.count < NUM_AGENTS "count overflow";
    d.count := d.count + 1;
  else
    d.sharers[a] := true;
  end;
end;

procedure ClearDirectory(var d: Directory);
begin
  d.kind := DIR_EXACT;
  d.owner_valid := false;
  undefine d.owner;
  for b: Agent do
    d.sharers[b] := false;
  end;
  undefine d.count;
end;

procedure MakeExclusive(var d: Directory; a: Agent);
begin
  d.kind := DIR_EXACT;
  d.owner_valid := true;
  d.owner := a;
  for b: Agent do
    d.sharers[b] := false;
  end;
  undefine d.count;
end;

-- An agent counts as listed while it holds a copy or while its eviction is
-- still on the way to the home.

function EvictionInFlight(a: Agent; l: Line): boolean;
begin
  if isundefined(request_link[a][l].op) then
    return false;
  end;
  return request_link[a][l].op = DROP | request_link[a][l].op = FLUSH;
end;

-- A data completion still on its way counts as a copy too, because a line
-- is handed off before its requester has the data.
function DataInFlight(a: Agent; l: Line): boolean;
begin
  if isundefined(response_link[a][l].op) then
    return false;
  end;
  return response_link[a][l].op = FILL | response_link[a][l].op = FORWARD;
end;

function Holds(a: Agent; l: Line): boolean;
begin
  return cache[a][l].state != I | EvictionInFlight(a, l) | DataInFlight(a, l);
end;

function DirMatches(d: Directory; l: Line): boolean;
var
  n: AgentCount;
begin
  for a: Agent do
    if (cache[a][l].state = M | cache[a][l].state = E | cache[a][l].state = O)
       & !IsOwner(d, a) then
      return false;
    end;
  end;
  if d.kind = DIR_COUNT then
    n := 0;
    for a: Agent do
      if Holds(a, l) & !IsOwner(d, a) then
        n := n + 1;
      end;
    end;
    if n != d.count then
      return false;
    end;
    if d.owner_valid then
      return Holds(d.owner, l);
    end;
    return true;
  end;
  for a: Agent do
    if Holds(a, l) != Listed(d, a) then
      return false;
    end;
  end;
  return true;
end;

-- Sending

procedure SendRequest(a: Agent; l: Line; op: Op; resent: boolean);
begin
  assert isundefined(request_link[a][l].op) "request slot taken";
  request_link[a][l].op := op;
  request_link[a][l].resent := resent;
end;

procedure SendAnswer(a: Agent; l: Line; op: Op; state: CacheState);
begin
  assert isundefined(answer_link[a][l].op) "answer slot taken";
  answer_link[a][l].op := op;
  answer_link[a][l].state := state;
end;

procedure SendDone(a: Agent; l: Line; name: Name);
begin
  assert isundefined(done_link[a][l].kind) "done-ack slot taken";
  done_link[a][l] := name;
end;

procedure Respond(a: Agent; l: Line; op: Op);
begin
  assert isundefined(response_link[a][l].op) "response slot taken";
  response_link[a][l].op := op;
end;

procedure Deliver(a: Agent; l: Line; op: Op; state: CacheState; fresh: boolean);
begin
  assert isundefined(response_link[a][l].op) "response slot taken";
  response_link[a][l].op := op;
  response_link[a][l].state := state;
  response_link[a][l].fresh := fresh;
end;

procedure SendSnoop(a: Agent; l: Line; op: Op);
begin
  assert isundefined(snoop_link[a][l].op) "snoop slot taken";
  assert isundefined(home[l].tracker.snoop[a]) "second snoop to one agent";
  snoop_link[a][l].op := op;
  if op = FORWARD_SHARED | op = FORWARD_OWNED then
    snoop_link[a][l].requester := home[l].tracker.requester;
    snoop_link[a][l].name := home[l].tracker.name;
  end;
  home[l].tracker.snoop[a] := op;
end;

-- Done-ack naming

-- Each link is offered at most one entry a cycle, so a message may name its
-- tracker even while an entry is free. The caller chooses.
function EntryFree(): boolean;
begin
  return exists e: Entry do !entries[e].busy end;
end;

procedure NameCompletion(l: Line; use_entry: boolean);
var
  found: boolean;
begin
  alias t: home[l].tracker do
    assert isundefined(t.name.kind) "second name for one transaction";
    found := false;
    for e: Entry do
      if use_entry & !found & !entries[e].busy then
        cover "completion names an entry" true;
        found := true;
        entries[e].busy := true;
        entries[e].line := l;
        entries[e].requester := t.requester;
        entries[e].acked := false;
        entries[e].handed := false;
        t.name.kind := NAME_ENTRY;
        t.name.entry := e;
      end;
    end;
    if !found then
      cover "completion names its tracker" true;
      cover "other line holds the entry"
        NUM_LINES = 1 | exists e: Entry do entries[e].busy & entries[e].line != l end;
      t.name.kind := NAME_TRACKER;
    end;
  end;
end;

-- Home

function Owed(l: Line; a: Agent): boolean;
begin
  return !isundefined(home[l].tracker.snoop[a]);
end;

function NoneOwed(l: Line): boolean;
begin
  for a: Agent do
    if Owed(l, a) then
      return false;
    end;
  end;
  return true;
end;

-- Park entries holding a request or kept for a grant, and optionally those
-- that owed grants will take
function ParkClaims(with_owed: boolean): 0 .. PARK_ENTRIES + NUM_AGENTS * NUM_LINES;
var
  n: 0 .. PARK_ENTRIES + NUM_AGENTS * NUM_LINES;
begin
  n := park_length;
  for a: Agent do
    n := n + kept[a];
    if with_owed then
      n := n + retries_owed[a];
    end;
  end;
  return n;
end;

-- The slice keeps a free park entry for an owed grant in the cycle it frees,
-- so a new request finds an entry only beyond those the owed grants will take.
function ParkRoomForNew(): boolean;
begin
  return ParkClaims(true) < PARK_ENTRIES;
end;

function TrackerFree(): boolean;
begin
  return trackers_used < NUM_TRACKERS;
end;

procedure Activate(l: Line; op: Op; a: Agent);
begin
  home[l].busy := true;
  home[l].handed := false;
  undefine home[l].tracker;
  alias t: home[l].tracker do
    t.phase := LOOKUP;
    t.op := op;
    t.requester := a;
    for b: Agent do
      t.early_evict[b] := false;
      t.evicted_owing[b] := false;
    end;
    t.counting := false;
    t.source := SOURCE_MEMORY;
    t.completed := false;
    t.started := false;
    t.written := false;
    t.done := false;
    if op = FETCH_SHARED | op = FETCH_OWNED | op = ATOMIC | op = IO_WRITE_PARTIAL then
      t.spec := SPEC_PENDING;
      t.spec_fresh := home[l].memory_fresh;
    else
      t.spec := SPEC_NONE;
    end;
  end;
end;

-- A request that takes a tracker passes the hazard unit and waits behind the
-- line's active transaction if there is one
procedure Admit(l: Line; op: Op; a: Agent);
begin
  assert TrackerFree() "admitted without a free tracker";
  trackers_used := trackers_used + 1;
  if home[l].busy then
    home[l].queue[home[l].queue_length].op := op;
    home[l].queue[home[l].queue_length].agent := a;
    home[l].queue_length := home[l].queue_length + 1;
  else
    Activate(l, op, a);
  end;
end;

procedure ParkRequest(l: Line; op: Op; a: Agent);
begin
  assert park_length < PARK_ENTRIES "park overflow";
  park[park_length].op := op;
  park[park_length].agent := a;
  park[park_length].line := l;
  park_length := park_length + 1;
end;

-- A tracker whose speculative read is still out stays in use until the read
-- returns. Its data is dropped, so only the count of such trackers is kept.
procedure FreeTracker(l: Line);
begin
  if home[l].tracker.spec = SPEC_PENDING then
    cover "speculative read outlives its line" true;
    late_reads := late_reads + 1;
  else
    trackers_used := trackers_used - 1;
  end;
  undefine home[l].tracker;
end;

-- The line is let go and its oldest waiter becomes active
procedure ReleaseLine(l: Line);
begin
  home[l].handed := false;
  if home[l].queue_length > 0 then
    Activate(l, home[l].queue[0].op, home[l].queue[0].agent);
    for i := 0 to NUM_AGENTS - 2 do
      home[l].queue[i] := home[l].queue[i + 1];
    end;
    undefine home[l].queue[NUM_AGENTS - 1];
    home[l].queue_length := home[l].queue_length - 1;
  else
    home[l].busy := false;
  end;
end;

procedure ReleaseEntry(e: Entry);
var
  l: Line;
begin
  l := entries[e].line;
  assert home[l].busy & home[l].handed "entry releases a line it does not hold";
  undefine entries[e];
  entries[e].busy := false;
  ReleaseLine(l);
end;

procedure HandOff(l: Line);
var
  e: Entry;
begin
  e := home[l].tracker.name.entry;
  assert entries[e].busy "hand-off to a free entry";
  assert entries[e].line = l "hand-off to another line's entry";
  entries[e].handed := true;
  FreeTracker(l);
  home[l].handed := true;
  if entries[e].acked then
    ReleaseEntry(e);
  end;
end;

function AnswersIn(l: Line): boolean;
begin
  alias t: home[l].tracker do
    if !t.counting then
      return NoneOwed(l);
    end;
    if t.holders_seen != t.holders_needed then
      return false;
    end;
    -- the recalled owner and an upgrader must answer as well
    for a: Agent do
      if Owed(l, a) then
        if t.snoop[a] != KILL_ALL | a = t.requester then
          return false;
        end;
      end;
    end;
    return true;
  end;
end;

-- Every older version of the line in flight or at the home goes stale

procedure StaleMessages(b: Agent; l: Line);
begin
  if !isundefined(request_link[b][l].op) then
    if request_link[b][l].op = FLUSH then
      request_link[b][l].fresh := false;
    end;
  end;
  if !isundefined(answer_link[b][l].op) then
    if answer_link[b][l].op = SNOOP_DATA then
      answer_link[b][l].fresh := false;
    end;
  end;
  if !isundefined(response_link[b][l].op) then
    if response_link[b][l].op = FILL | response_link[b][l].op = FORWARD then
      response_link[b][l].fresh := false;
    end;
  end;
end;

procedure StaleTracker(l: Line);
begin
  if home[l].busy & !home[l].handed then
    if !isundefined(home[l].tracker.spec_fresh) then
      home[l].tracker.spec_fresh := false;
    end;
    if home[l].tracker.source != SOURCE_MEMORY then
      home[l].tracker.source_fresh := false;
    end;
    if home[l].tracker.completed & !home[l].tracker.started then
      if home[l].tracker.completion.op = FILL then
        home[l].tracker.completion.fresh := false;
      end;
    end;
    if !isundefined(home[l].tracker.line_fresh) then
      home[l].tracker.line_fresh := false;
    end;
  end;
end;

procedure Store(a: Agent; l: Line);
begin
  home[l].memory_fresh := false;
  for b: Agent do
    if b != a & cache[b][l].state != I then
      cache[b][l].fresh := false;
    end;
    StaleMessages(b, l);
  end;
  StaleTracker(l);
end;

-- The I/O write's merged line goes to memory and is the only fresh version.
-- Any copy left anywhere is therefore caught as stale.
procedure IoWrite(l: Line);
begin
  for b: Agent do
    if cache[b][l].state != I then
      cache[b][l].fresh := false;
    end;
    StaleMessages(b, l);
  end;
  StaleTracker(l);
  home[l].memory_fresh := true;
  home[l].tracker.line_fresh := true;
end;

function ForwardOwed(l: Line): boolean;
begin
  return exists a: Agent do
    Owed(l, a) & (home[l].tracker.snoop[a] = FORWARD_SHARED | home[l].tracker.snoop[a] = FORWARD_OWNED)
  end;
end;

-- Data that can no longer reach a completion is cleared, so that states
-- differing only in it merge
procedure Tidy(l: Line);
begin
  if home[l].busy & !home[l].handed then
    alias t: home[l].tracker do
      if t.phase = ACTIVE then
        if t.source != SOURCE_MEMORY then
          undefine t.spec_fresh;
        end;
        if t.completed & !(t.plan = PLAN_FORWARD & ForwardOwed(l)) then
          t.source := SOURCE_MEMORY;
          undefine t.source_fresh;
          undefine t.spec_fresh;
        end;
        if t.plan = PLAN_STASH then
          if t.merged then
            t.source := SOURCE_MEMORY;
            undefine t.source_fresh;
            undefine t.spec_fresh;
          end;
          if t.completed then
            undefine t.line_fresh;
          end;
        end;
      end;
    end;
  end;
end;

-- Stashed I/O write

procedure SendStash(l: Line);
var
  r: Agent;
begin
  r := home[l].tracker.requester;
  assert isundefined(stash_link[r][l].op) "stash slot taken";
  stash_link[r][l].op := STASH_SNOOP;
  home[l].tracker.stash := STASH_OFFERED;
end;

-- No copy is left: every answer is in, or in count mode the counted holders
-- and every pointer snoop
function CopiesGone(l: Line): boolean;
begin
  alias t: home[l].tracker do
    if t.counting then
      if t.holders_seen != t.holders_needed then
        return false;
      end;
    end;
    for a: Agent do
      if Owed(l, a) then
        if !t.counting | t.snoop[a] != KILL_ALL then
          return false;
        end;
      end;
    end;
    return true;
  end;
end;

function SnoopGoingOut(l: Line): boolean;
begin
  return exists a: Agent do !isundefined(snoop_link[a][l].op) end;
end;

procedure StashStep(l: Line);
var
  settled: boolean;
  fresh: boolean;
begin
  alias t: home[l].tracker do
    -- merge into the write-back buffer and answer the I/O master
    if !t.merged & CopiesGone(l) then
      settled := true;
      if t.op = IO_WRITE_PARTIAL then
        if t.source != SOURCE_MEMORY then
          fresh := t.source_fresh;
          CoverPoint(MERGE_OWNER_DATA, true);
        elsif t.spec = SPEC_PENDING then
          settled := false;
        elsif t.spec = SPEC_RETURNED then
          fresh := t.spec_fresh;
          CoverPoint(MERGE_MEMORY_DATA, true);
        else
          fresh := home[l].memory_fresh;
        end;
        if settled then
          assert fresh "stashed partial write merges a stale line";
        end;
      end;
      if settled then
        CoverPoint(MERGE_DURING_BROADCAST, MAX_POINTERS >= NUM_AGENTS | (t.counting & SnoopGoingOut(l)));
        IoWrite(l);
        t.merged := true;
        assert io_pending[l] "I/O response without its write";
        io_pending[l] := false;
      end;
    end;

    -- held back until the target's own first-phase answer is in
    if t.stash = STASH_HELD_BACK & !Owed(l, t.requester) then
      SendStash(l);
    end;

    -- the fill waits for every first-phase answer and the merged line
    if t.stash = STASH_ACCEPTED & t.merged & NoneOwed(l) & !t.completed then
      assert t.line_fresh "stash fill of an old line";
      t.completion.op := FILL;
      t.completion.state := E;
      t.completion.fresh := t.line_fresh;
      MakeExclusive(t.live, t.requester);
      t.completed := true;
    end;
  end;
end;

procedure TryFinish(l: Line);
var
  fresh: boolean;
  grant: CacheState;
begin
  alias t: home[l].tracker do
    if t.phase != ACTIVE then
      return;
    end;
    if t.plan = PLAN_STASH then
      StashStep(l);
    elsif !t.completed & AnswersIn(l) then
      if t.plan = PLAN_UPGRADE then
        t.completion.op := UPGRADED;
        MakeExclusive(t.live, t.requester);
        t.completed := true;
      elsif (t.plan = PLAN_FILL | t.plan = PLAN_ATOMIC)
            & !(t.source = SOURCE_MEMORY & t.spec = SPEC_PENDING) then
        if t.source != SOURCE_MEMORY then
          fresh := t.source_fresh;
        elsif t.spec = SPEC_RETURNED then
          fresh := t.spec_fresh;
        else
          fresh := home[l].memory_fresh;
        end;
        if t.plan = PLAN_ATOMIC then
          assert fresh "atomic on a stale value";
          assert cache[t.requester][l].state = I "atomic requester keeps a copy";
          -- the new value goes to memory, and every other version is stale
          Store(t.requester, l);
          home[l].memory_fresh := true;
          ClearDirectory(t.live);
          t.completion.op := ATOMIC_OLD;
          t.completed := true;
        else
          if t.op = FETCH_SHARED then
            if HasHolders(t.live) then
              grant := S;
              AddSharer(t.live, t.requester);
            else
              grant := E;
              MakeExclusive(t.live, t.requester);
            end;
          else
            grant := M;
            MakeExclusive(t.live, t.requester);
          end;
          t.completion.op := FILL;
          t.completion.state := grant;
          t.completion.fresh := fresh;
          t.completed := true;
        end;
      end;
    end;

    -- the entry is written once the outcome is final and the name is out
    if t.completed & t.started & !t.written & NoneOwed(l) then
      if t.plan = PLAN_STASH then
        -- the target as owner in E, unless it has evicted since the fill
        assert SharerCount(t.live) = 0 & (t.live.owner_valid -> t.live.owner = t.requester)
          "stash leaves another holder listed";
      end;
      home[l].dir := Encode(t.live);
      cover "count mode entered" MAX_POINTERS >= NUM_AGENTS | home[l].dir.kind = DIR_COUNT;
      t.written := true;
    end;

    -- hand-off only after the completion has started and so has its name
    if t.written & t.started then
      if t.name.kind = NAME_ENTRY then
        HandOff(l);
      elsif t.done then
        FreeTracker(l);
        ReleaseLine(l);
      end;
    elsif t.plan = PLAN_STASH then
      -- a declined stash leaves the line invalid once every answer is in
      if t.stash = STASH_DECLINED & t.merged & NoneOwed(l) then
        assert home[l].memory_fresh "memory lost the stashed write";
        ClearDirectory(t.live);
        home[l].dir := Encode(t.live);
        FreeTracker(l);
        ReleaseLine(l);
      end;
    end;
  end;
  Tidy(l);
end;

procedure CountHolders(l: Line);
begin
  alias t: home[l].tracker do
    t.counting := true;
    t.holders_needed := t.live.count;
    t.holders_seen := 0;
  end;
end;

procedure KillSharers(l: Line);
begin
  for a: Agent do
    if home[l].tracker.live.sharers[a] then
      SendSnoop(a, l, KILL);
    end;
  end;
end;

procedure Decide(l: Line; use_entry: boolean);
var
  r: Agent;
begin
  alias t: home[l].tracker do
    r := t.requester;
    t.live := Decode(home[l].dir);

    -- evictions absorbed before the lookup
    cover "eviction absorbed before the lookup"
      ONE_PER_LINE | exists a: Agent do t.early_evict[a] end;
    for a: Agent do
      if t.early_evict[a] then
        assert Listed(t.live, a) "early eviction from an unlisted agent";
        RemoveAgent(t.live, a);
        t.early_evict[a] := false;
      end;
    end;
    assert DirMatches(t.live, l) "directory disagrees with the caches at lookup";
    t.phase := ACTIVE;

    -- runs without atomics count these as reached
    cover "atomic recalls the requester's own copy" !ATOMICS | (t.op = ATOMIC & Listed(t.live, r));
    cover "atomic in count mode" !ATOMICS | (t.op = ATOMIC & t.live.kind = DIR_COUNT);

    -- runs that never enter count mode count these as reached
    cover "owner upgrades in count mode"
      MAX_POINTERS >= NUM_AGENTS | (t.op = UPGRADE & IsOwner(t.live, r) & t.live.kind = DIR_COUNT);
    cover "upgrader snooped by its own kill-all"
      MAX_POINTERS >= NUM_AGENTS | (t.op = UPGRADE & !IsOwner(t.live, r) & t.live.kind = DIR_COUNT);

    -- A stashed write kills every copy and recalls the owner of a partial
    -- line. The stash snoop goes with that first phase only when it snoops
    -- nothing at the target, because an older snoop still on its way would
    -- otherwise meet the stashed copy.
    if t.op = IO_WRITE_FULL | t.op = IO_WRITE_PARTIAL then
      t.plan := PLAN_STASH;
      t.merged := false;
      CoverPoint(STASH_TO_SHARER, t.live.kind = DIR_EXACT & t.live.sharers[r]);
      CoverPoint(STASH_TO_DIRTY_OWNER,
        t.op = IO_WRITE_PARTIAL & IsOwner(t.live, r) & (cache[r][l].state = M | cache[r][l].state = O));
      CoverPoint(STASH_IN_COUNT_MODE, MAX_POINTERS >= NUM_AGENTS | t.live.kind = DIR_COUNT);
      if t.live.owner_valid then
        SendSnoop(t.live.owner, l, (t.op = IO_WRITE_PARTIAL) ? RECALL : KILL);
      end;
      if t.live.kind = DIR_COUNT then
        CountHolders(l);
        for a: Agent do
          if !IsOwner(t.live, a) then
            SendSnoop(a, l, KILL_ALL);
          end;
        end;
      else
        KillSharers(l);
      end;
      if t.counting then
        t.first_phase := PHASE_COUNT;
      elsif NoneOwed(l) then
        t.first_phase := PHASE_EMPTY;
      else
        t.first_phase := PHASE_POINTER;
      end;
      if Owed(l, r) then
        t.stash := STASH_HELD_BACK;
      else
        CoverPoint(STASH_WITH_FIRST_PHASE, !NoneOwed(l));
        SendStash(l);
      end;

    -- an atomic recalls every copy, the requester's own included
    elsif t.op = ATOMIC then
      t.plan := PLAN_ATOMIC;
      if t.live.owner_valid then
        SendSnoop(t.live.owner, l, RECALL);
      end;
      if t.live.kind = DIR_COUNT then
        CountHolders(l);
        for a: Agent do
          if !IsOwner(t.live, a) then
            SendSnoop(a, l, KILL_ALL);
          end;
        end;
      else
        KillSharers(l);
      end;

    elsif t.op = FETCH_SHARED then
      if t.live.owner_valid then
        assert t.live.owner != r "fetch-shared from the owner";
        t.plan := PLAN_FORWARD;
        t.completed := true;
        t.started := true;
        NameCompletion(l, use_entry);
        SendSnoop(t.live.owner, l, FORWARD_SHARED);
        AddSharer(t.live, r);
      else
        t.plan := PLAN_FILL;
      end;

    elsif t.op = UPGRADE & IsOwner(t.live, r) then
      t.plan := PLAN_UPGRADE;
      if t.live.kind = DIR_COUNT then
        CountHolders(l);
        for a: Agent do
          if a != r then
            SendSnoop(a, l, KILL_ALL);
          end;
        end;
      else
        KillSharers(l);
      end;

    elsif t.op = UPGRADE & t.live.kind = DIR_EXACT & t.live.sharers[r] then
      t.plan := PLAN_UPGRADE;
      for a: Agent do
        if a != r & (t.live.sharers[a] | IsOwner(t.live, a)) then
          SendSnoop(a, l, KILL);
        end;
      end;

    elsif t.live.kind = DIR_EXACT & t.live.owner_valid & SharerCount(t.live) = 0 then
      cover "upgrade served as a full miss" ONE_PER_LINE | t.op = UPGRADE;
      assert t.live.owner != r "full miss from the owner";
      t.plan := PLAN_FORWARD;
      t.completed := true;
      t.started := true;
      NameCompletion(l, use_entry);
      SendSnoop(t.live.owner, l, FORWARD_OWNED);
      MakeExclusive(t.live, r);

    else
      t.plan := PLAN_FILL;
      if t.live.owner_valid then
        assert t.live.owner != r "full miss from the owner";
        SendSnoop(t.live.owner, l, RECALL);
      end;
      if t.live.kind = DIR_COUNT then
        CountHolders(l);
        for a: Agent do
          if !IsOwner(t.live, a) & (a != r | t.op = UPGRADE) then
            SendSnoop(a, l, KILL_ALL);
          end;
        end;
      else
        for a: Agent do
          if t.live.sharers[a] then
            assert a != r "full miss from a listed sharer";
            SendSnoop(a, l, KILL);
          end;
        end;
      end;
    end;

    TryFinish(l);
  end;
end;

function TrackerActive(l: Line): boolean;
begin
  if !home[l].busy | home[l].handed then
    return false;
  end;
  return home[l].tracker.phase = ACTIVE;
end;

-- An eviction from an agent that owes the tracker this snoop's answer
function EvictionMeets(a: Agent; l: Line; op: Op): boolean;
begin
  if !TrackerActive(l) then
    return false;
  end;
  if !Owed(l, a) then
    return false;
  end;
  return home[l].tracker.snoop[a] = op;
end;

-- An eviction that edits the live state of a tracker owed nothing by it
function Absorbed(a: Agent; l: Line): boolean;
begin
  return TrackerActive(l) & !Owed(l, a);
end;

procedure Evict(a: Agent; l: Line; m: Message);
var
  live: Directory;
begin
  -- runs with one transaction per line count these races as reached
  cover "eviction crosses a forward"
    ONE_PER_LINE | EvictionMeets(a, l, FORWARD_SHARED) | EvictionMeets(a, l, FORWARD_OWNED);
  cover "eviction crosses a recall" ONE_PER_LINE | EvictionMeets(a, l, RECALL);
  cover "eviction counted as a holder answer"
    ONE_PER_LINE | MAX_POINTERS >= NUM_AGENTS | EvictionMeets(a, l, KILL_ALL);
  cover "requester evicts before its done-ack"
    ONE_PER_LINE | (Absorbed(a, l) & a = home[l].tracker.requester & !home[l].tracker.done);
  cover "eviction rewrites a written entry" ONE_PER_LINE | (Absorbed(a, l) & home[l].tracker.written);
  CoverPoint(TARGET_EVICTION_CROSSES,
    TrackerActive(l) & home[l].tracker.plan = PLAN_STASH & a = home[l].tracker.requester
    & Owed(l, a) & !isundefined(snoop_link[a][l].op));
  CoverPoint(TARGET_EVICTS, Absorbed(a, l) & home[l].tracker.plan = PLAN_STASH & a = home[l].tracker.requester);

  Respond(a, l, DROP_ACK);
  if m.op = FLUSH then
    -- memory never goes back to an older version
    assert m.fresh "flush of an old version";
    home[l].memory_fresh := m.fresh;
  end;

  -- a line held by its done-ack entry is final, so it is treated as idle
  if !home[l].busy | home[l].handed then
    cover "eviction meets a handed-off line" ONE_PER_LINE | home[l].busy;
    cover "requester evicts after its hand-off"
      ONE_PER_LINE | exists e: Entry do
        entries[e].busy & entries[e].line = l
        & entries[e].requester = a & !entries[e].acked
      end;
    assert Listed(home[l].dir, a) "eviction from an unlisted agent";
    live := Decode(home[l].dir);
    RemoveAgent(live, a);
    home[l].dir := Encode(live);
  else
    alias t: home[l].tracker do
      if m.op = FLUSH then
        t.source := SOURCE_FLUSH;
        t.source_fresh := m.fresh;
      end;
      if t.phase = LOOKUP then
        t.early_evict[a] := true;
      elsif Owed(l, a) then
        t.evicted_owing[a] := true;
        if t.snoop[a] = KILL_ALL then
          t.holders_seen := t.holders_seen + 1;
          assert t.holders_seen <= t.holders_needed "more holders than counted";
        end;
      else
        assert Listed(t.live, a) "absorbed eviction from an unlisted agent";
        RemoveAgent(t.live, a);
        -- after the entry write the tracker writes it again
        if t.written then
          home[l].dir := Encode(t.live);
        end;
      end;
      TryFinish(l);
    end;
  end;
end;

-- Agents

procedure AnswerSnoop(a: Agent; l: Line; op: Op; requester: Agent; name: Name);
begin
  alias c: cache[a][l] do
    switch op
    case FORWARD_SHARED:
      if c.state = M | c.state = O | c.state = E then
        Deliver(requester, l, FORWARD, S, c.fresh);
        response_link[requester][l].name := name;
        c.state := (c.state = E) ? S : O;
        SendAnswer(a, l, FORWARD_DONE, c.state);
      else
        SendAnswer(a, l, SNOOP_ACK, c.state);
      end;
    case FORWARD_OWNED:
      if c.state = M | c.state = O | c.state = E then
        Deliver(requester, l, FORWARD, M, c.fresh);
        response_link[requester][l].name := name;
        c.state := I;
        undefine c.fresh;
        SendAnswer(a, l, FORWARD_DONE, I);
      else
        SendAnswer(a, l, SNOOP_ACK, c.state);
      end;
    case KILL, KILL_ALL:
      SendAnswer(a, l, SNOOP_ACK, c.state);
      c.state := I;
      undefine c.fresh;
    case RECALL:
      if c.state = M | c.state = O | c.state = E then
        SendAnswer(a, l, SNOOP_DATA, c.state);
        undefine answer_link[a][l].state;
        answer_link[a][l].fresh := c.fresh;
      else
        SendAnswer(a, l, SNOOP_ACK, c.state);
      end;
      c.state := I;
      undefine c.fresh;
    else
      error "unknown snoop";
    end;
  end;
end;

function LineQuiet(l: Line): boolean;
begin
  if home[l].busy then
    return false;
  end;
  for a: Agent do
    if cache[a][l].pending != NOTHING
       | !isundefined(request_link[a][l].op) | !isundefined(answer_link[a][l].op)
       | !isundefined(done_link[a][l].kind) | !isundefined(snoop_link[a][l].op)
       | !isundefined(response_link[a][l].op)
       | !isundefined(stash_link[a][l].op) | !isundefined(stash_answer_link[a][l].op) then
      return false;
    end;
  end;
  return true;
end;

function InFlightRoom(l: Line): boolean;
var
  n: 0 .. NUM_AGENTS * NUM_LINES;
begin
  if ONE_PER_LINE & !LineQuiet(l) then
    return false;
  end;
  if MAX_IN_FLIGHT = 0 then
    return true;
  end;
  n := 0;
  for a: Agent do
    for k: Line do
      if cache[a][k].pending != NOTHING then
        n := n + 1;
      end;
    end;
  end;
  return n < MAX_IN_FLIGHT;
end;

function RequestOp(p: Pending): Op;
begin
  switch p
  case FETCHING_SHARED: return FETCH_SHARED;
  case FETCHING_OWNED: return FETCH_OWNED;
  case ATOMIC_PENDING: return ATOMIC;
  else return UPGRADE;
  end;
end;

-- Agent rule 10: accept only with no transaction on the line, or decline
procedure AnswerStash(a: Agent; l: Line; accept: boolean);
begin
  alias c: cache[a][l] do
    assert isundefined(stash_answer_link[a][l].op) "stash answer slot taken";
    CoverPoint(MEETS_REFUSED, c.refused);
    CoverPoint(MEETS_PARKED,
      exists i: 0 .. PARK_ENTRIES - 1 do
        i < park_length & park[i].agent = a & park[i].line = l
      end);
    CoverPoint(MEETS_WAITING,
      exists i: QueueIndex do
        i < home[l].queue_length & home[l].queue[i].agent = a
        & home[l].queue[i].op != IO_WRITE_FULL & home[l].queue[i].op != IO_WRITE_PARTIAL
      end);
    if accept & c.pending = NOTHING then
      stash_answer_link[a][l].op := STASH_ACCEPT;
      c.pending := STASHING;
    else
      CoverPoint(DECLINED_BUSY, c.pending != NOTHING);
      CoverPoint(DECLINED_AT_WILL, c.pending = NOTHING);
      stash_answer_link[a][l].op := SNOOP_ACK;
      stash_answer_link[a][l].state := I;
    end;
  end;
end;

startstate
begin
  undefine cache;
  undefine home;
  undefine request_link;
  undefine answer_link;
  undefine snoop_link;
  undefine response_link;
  undefine stash_link;
  undefine stash_answer_link;
  undefine done_link;
  undefine entries;
  undefine park;
  park_length := 0;
  for a: Agent do
    for l: Line do
      cache[a][l].state := I;
      cache[a][l].pending := NOTHING;
      cache[a][l].held := false;
      cache[a][l].stash_held := false;
      cache[a][l].refused := false;
    end;
    grants_in_flight[a] := 0;
    grants_held[a] := 0;
    retries_owed[a] := 0;
    kept[a] := 0;
  end;
  for l: Line do
    home[l].dir.kind := DIR_INVALID;
    home[l].dir.owner_valid := false;
    for a: Agent do
      home[l].dir.sharers[a] := false;
    end;
    home[l].memory_fresh := true;
    home[l].busy := false;
    home[l].handed := false;
    home[l].queue_length := 0;
    io_pending[l] := false;
  end;
  for e: Entry do
    entries[e].busy := false;
  end;
  trackers_used := 0;
  late_reads := 0;
  for point: Point do
    CoverPoint(point, false);
  end;
end;

ruleset a: Agent; l: Line do
  alias c: cache[a][l] do

    -- Agent requests

    rule "fetch shared"
      c.state = I & c.pending = NOTHING & InFlightRoom(l)
    ==>
    begin
      c.pending := FETCHING_SHARED;
      SendRequest(a, l, FETCH_SHARED, false);
    end;

    rule "fetch owned"
      c.state = I & c.pending = NOTHING & InFlightRoom(l)
    ==>
    begin
      c.pending := FETCHING_OWNED;
      SendRequest(a, l, FETCH_OWNED, false);
    end;

    rule "upgrade"
      (c.state = S | c.state = O) & c.pending = NOTHING & InFlightRoom(l)
    ==>
    begin
      c.pending := UPGRADING;
      SendRequest(a, l, UPGRADE, false);
    end;

    rule "drop"
      (c.state = S | c.state = E) & c.pending = NOTHING & InFlightRoom(l)
    ==>
    begin
      SendRequest(a, l, DROP, false);
      c.state := I;
      undefine c.fresh;
      c.pending := EVICTING;
    end;

    rule "flush"
      (c.state = O | c.state = M) & c.pending = NOTHING & InFlightRoom(l)
    ==>
    begin
      SendRequest(a, l, FLUSH, false);
      request_link[a][l].fresh := c.fresh;
      c.state := I;
      undefine c.fresh;
      c.pending := EVICTING;
    end;

    rule "atomic"
      ATOMICS & c.pending = NOTHING & InFlightRoom(l)
    ==>
    begin
      c.pending := ATOMIC_PENDING;
      SendRequest(a, l, ATOMIC, false);
    end;

    rule "store"
      (c.state = E | c.state = M) & c.pending = NOTHING
    ==>
    begin
      c.state := M;
      Store(a, l);
    end;

    rule "resend"
      c.refused & grants_held[a] > 0
    ==>
    begin
      grants_held[a] := grants_held[a] - 1;
      c.refused := false;
      SendRequest(a, l, RequestOp(c.pending), true);
    end;

    -- Agent receives

    rule "snoop arrives"
      !isundefined(snoop_link[a][l].op)
    ==>
    var
      m: Message;
    begin
      m := snoop_link[a][l];
      undefine snoop_link[a][l];
      assert c.pending != STASHING "snoop meets an accepted stash";
      cover "snoop overtaken by its drop-ack"
        ONE_PER_LINE | c.pending != EVICTING & home[l].busy & !home[l].handed & home[l].tracker.evicted_owing[a];
      cover "snoop meets a pending upgrade" ONE_PER_LINE | (c.pending = UPGRADING & c.state = S);
      cover "snoop answer held for a drop-ack" ONE_PER_LINE | c.pending = EVICTING;
      if c.pending = EVICTING then
        assert !c.held "second held snoop";
        c.held := true;
      else
        AnswerSnoop(a, l, m.op, m.requester, m.name);
      end;
    end;

    -- The slice sends a stash snoop only to an agent that holds no copy and
    -- owes no other answer on the line, with nothing of the first phase still
    -- on its way to it.
    ruleset accept: boolean do
      rule "stash snoop arrives"
        !isundefined(stash_link[a][l].op)
      ==>
      begin
        undefine stash_link[a][l];
        assert c.state = I & !DataInFlight(a, l) "stash snoop to a holder";
        assert isundefined(snoop_link[a][l].op) "stash snoop overtakes a first-phase snoop";
        assert !c.held & !c.stash_held "stash snoop meets a held answer";
        if c.pending = EVICTING then
          CoverPoint(HELD, true);
          c.stash_held := true;
        else
          AnswerStash(a, l, accept);
        end;
      end;

      rule "drop-ack releases a held stash snoop"
        c.stash_held & !isundefined(response_link[a][l].op)
      ==>
      begin
        assert response_link[a][l].op = DROP_ACK "held stash snoop meets another response";
        assert c.pending = EVICTING "held stash snoop without an eviction";
        assert !c.held "snoop and stash snoop both held";
        undefine response_link[a][l];
        c.pending := NOTHING;
        c.stash_held := false;
        CoverPoint(HELD_ACCEPTED, accept);
        AnswerStash(a, l, accept);
      end;
    end;

    rule "response arrives"
      !isundefined(response_link[a][l].op) & !c.stash_held
    ==>
    var
      m: Message;
    begin
      m := response_link[a][l];
      undefine response_link[a][l];
      switch m.op
      case DROP_ACK:
        assert c.pending = EVICTING "drop-ack without an eviction";
        c.pending := NOTHING;
        if c.held then
          c.held := false;
          SendAnswer(a, l, SNOOP_ACK, I);
        end;
      case UPGRADED:
        assert c.pending = UPGRADING "upgraded without an upgrade";
        assert c.state = S | c.state = O "upgraded without a copy";
        c.state := M;
        c.pending := NOTHING;
        SendDone(a, l, m.name);
      case FILL, FORWARD:
        if c.pending = STASHING then
          assert m.op = FILL & m.state = E "stash completion not a fill in E";
        else
          assert c.pending = FETCHING_SHARED | c.pending = FETCHING_OWNED
                 | c.pending = UPGRADING "data without a request";
          assert !c.refused "data for a refused request";
          if c.pending = FETCHING_SHARED then
            assert m.state = S | m.state = E "wrong state for fetch-shared";
          else
            assert m.state = M "wrong state for a store";
          end;
        end;
        assert c.state = I "data for a holder";
        c.state := m.state;
        c.fresh := m.fresh;
        c.pending := NOTHING;
        SendDone(a, l, m.name);
      case ATOMIC_OLD:
        assert c.pending = ATOMIC_PENDING "atomic-old without an atomic";
        assert !c.refused "atomic-old for a refused request";
        assert c.state = I "atomic-old for a holder";
        c.pending := NOTHING;
        SendDone(a, l, m.name);
      case RETRY:
        assert (c.pending = FETCHING_SHARED | c.pending = FETCHING_OWNED
                | c.pending = UPGRADING | c.pending = ATOMIC_PENDING)
               & !c.refused "retry without a request";
        CoverPoint(REFUSED_BOTH_LINES, NUM_LINES = 1 | exists k: Line do k != l & cache[a][k].refused end);
        c.refused := true;
      else
        error "unexpected response";
      end;
    end;

    -- Home receives

    rule "request or eviction arrives"
      !isundefined(request_link[a][l].op)
    ==>
    var
      m: Message;
    begin
      m := request_link[a][l];
      undefine request_link[a][l];
      if m.op = DROP | m.op = FLUSH then
        Evict(a, l, m);
      elsif m.resent then
        -- the kept entry is spent whether the request parks or goes on
        assert kept[a] > 0 "resend without a kept park entry";
        kept[a] := kept[a] - 1;
        if park_length = 0 & TrackerFree() then
          CoverPoint(RESENT_STRAIGHT_ON, true);
          Admit(l, m.op, a);
        else
          CoverPoint(RESENT_JOINS_PARK, true);
          ParkRequest(l, m.op, a);
        end;
      elsif park_length = 0 & TrackerFree() then
        Admit(l, m.op, a);
      elsif ParkRoomForNew() then
        cover "request parked" true;
        ParkRequest(l, m.op, a);
      else
        Respond(a, l, RETRY);
        retries_owed[a] := retries_owed[a] + 1;
        CoverPoint(REQUEST_REFUSED, true);
        CoverPoint(REFUSED_OTHER_LINE_BUSY,
          NUM_LINES = 1 | ONE_PER_LINE | exists k: Line do k != l & home[k].busy end);
      end;
    end;

    rule "answer arrives"
      !isundefined(answer_link[a][l].op)
    ==>
    var
      m: Message;
      op: Op;
    begin
      m := answer_link[a][l];
      undefine answer_link[a][l];
      assert home[l].busy & !home[l].handed "answer to a line without its tracker";
      assert Owed(l, a) "answer nobody waits for";
      alias t: home[l].tracker do
        op := t.snoop[a];
        undefine t.snoop[a];
        cover "home fill replaces a forward"
          ONE_PER_LINE | MAX_IN_FLIGHT = 1 | (m.op = SNOOP_ACK & (op = FORWARD_SHARED | op = FORWARD_OWNED));
        CoverPoint(STASH_AFTER_EVICTION, t.plan = PLAN_STASH & a = t.requester & t.evicted_owing[a]);
        CoverPoint(STASH_DURING_BROADCAST,
          MAX_POINTERS >= NUM_AGENTS | (t.plan = PLAN_STASH & a = t.requester & op = KILL_ALL & SnoopGoingOut(l)));
        switch m.op
        case SNOOP_ACK:
          if op = KILL_ALL & m.state != I then
            assert !t.evicted_owing[a] "holder answer after its eviction";
            t.holders_seen := t.holders_seen + 1;
            assert t.holders_seen <= t.holders_needed "more holders than counted";
          end;
          if op = FORWARD_SHARED | op = FORWARD_OWNED | op = RECALL then
            assert m.state = I "owner answered with a copy and no data";
            assert t.evicted_owing[a] "owner lost its copy without an eviction";
            RemoveAgent(t.live, a);
          end;
          -- the home fill that replaces the forward keeps its name
          if op = FORWARD_SHARED | op = FORWARD_OWNED then
            RemoveAgent(t.live, t.requester);
            t.plan := PLAN_FILL;
            t.completed := false;
            t.started := false;
          end;
        case FORWARD_DONE:
          if op = FORWARD_SHARED then
            assert m.state = O | m.state = S "bad forward-done state";
            if t.evicted_owing[a] then
              RemoveAgent(t.live, a);
            elsif m.state = S then
              RemoveAgent(t.live, a);
              AddSharer(t.live, a);
            end;
          elsif op = FORWARD_OWNED then
            assert m.state = I "bad forward-done state";
          else
            error "forward-done without a forward";
          end;
        case SNOOP_DATA:
          assert op = RECALL "snoop data without a recall";
          assert t.source != SOURCE_FLUSH "recall data and flush data";
          t.source := SOURCE_SNOOP;
          t.source_fresh := m.fresh;
        else
          error "unexpected answer";
        end;
        t.evicted_owing[a] := false;
      end;
      TryFinish(l);
    end;

    rule "stash answer arrives"
      !isundefined(stash_answer_link[a][l].op)
    ==>
    var
      m: Message;
    begin
      m := stash_answer_link[a][l];
      undefine stash_answer_link[a][l];
      assert home[l].busy & !home[l].handed "stash answer to a line without its tracker";
      alias t: home[l].tracker do
        assert t.phase = ACTIVE "stash answer before the decision";
        assert t.plan = PLAN_STASH & t.requester = a & t.stash = STASH_OFFERED "stash answer nobody waits for";
        -- a snoop-ack for the stash could not be told from a first-phase one
        assert !Owed(l, a) "stash answer while a first-phase answer is owed";
        if m.op = STASH_ACCEPT then
          CoverPoint(ACCEPTED_ANSWERING, !NoneOwed(l));
          CoverPoint(ACCEPTED_BEFORE_MERGE, !t.merged);
          CoverPoint(ACCEPTED_EMPTY, t.first_phase = PHASE_EMPTY);
          CoverPoint(ACCEPTED_POINTER, t.first_phase = PHASE_POINTER);
          CoverPoint(ACCEPTED_COUNT, MAX_POINTERS >= NUM_AGENTS | t.first_phase = PHASE_COUNT);
          t.stash := STASH_ACCEPTED;
        else
          assert m.op = SNOOP_ACK & m.state = I "bad stash answer";
          CoverPoint(DECLINED_EMPTY, t.first_phase = PHASE_EMPTY);
          CoverPoint(DECLINED_POINTER, t.first_phase = PHASE_POINTER);
          CoverPoint(DECLINED_COUNT, MAX_POINTERS >= NUM_AGENTS | t.first_phase = PHASE_COUNT);
          t.stash := STASH_DECLINED;
        end;
        undefine t.first_phase;
      end;
      TryFinish(l);
    end;

    rule "done-ack arrives"
      !isundefined(done_link[a][l].kind)
    ==>
    var
      n: Name;
    begin
      n := done_link[a][l];
      undefine done_link[a][l];
      cover "early done-ack recorded" n.kind = NAME_ENTRY & !home[l].handed;
      if n.kind = NAME_ENTRY then
        alias d: entries[n.entry] do
          assert d.busy "done-ack for a free entry";
          assert d.line = l & d.requester = a & !d.acked "done-ack for another transaction";
          d.acked := true;
          if d.handed then
            ReleaseEntry(n.entry);
          end;
        end;
      else
        assert home[l].busy & !home[l].handed "done-ack names a tracker that left its line";
        alias t: home[l].tracker do
          assert t.phase = ACTIVE & t.requester = a & !t.done "unexpected done-ack";
          assert t.name.kind = NAME_TRACKER "done-ack names the tracker, not its entry";
          t.done := true;
        end;
        TryFinish(l);
      end;
    end;

  end;
end;

-- The I/O master writes a line, whole or in part, with a stash target. The
-- bridge takes a free tracker on its turn and is never parked or refused, and
-- it starts the next write to a line once the last one has had its response.

ruleset l: Line; target: Agent; partial: boolean do
  rule "I/O write with a stash"
    STASH & !io_pending[l] & TrackerFree()
  ==>
  begin
    CoverPoint(WRITE_WAITS, home[l].busy & !home[l].handed
      & (home[l].tracker.op = IO_WRITE_FULL | home[l].tracker.op = IO_WRITE_PARTIAL));
    io_pending[l] := true;
    Admit(l, partial ? IO_WRITE_PARTIAL : IO_WRITE_FULL, target);
  end;
end;

-- The park's head takes the next free tracker

rule "parked request takes a tracker"
  park_length > 0 & TrackerFree()
==>
begin
  cover "parked request goes on behind a busy line" ONE_PER_LINE | home[park[0].line].busy;
  Admit(park[0].line, park[0].op, park[0].agent);
  for i: 0 .. PARK_ENTRIES - 1 do
    if i + 1 < PARK_ENTRIES then
      park[i] := park[i + 1];
    end;
  end;
  undefine park[PARK_ENTRIES - 1];
  park_length := park_length - 1;
end;

-- Resend grants keep a park entry, in any order over agents

ruleset a: Agent do
  rule "grant resend"
    retries_owed[a] > 0 & ParkClaims(false) < PARK_ENTRIES
  ==>
  begin
    retries_owed[a] := retries_owed[a] - 1;
    kept[a] := kept[a] + 1;
    grants_in_flight[a] := grants_in_flight[a] + 1;
  end;

  rule "grant arrives"
    grants_in_flight[a] > 0
  ==>
  begin
    grants_in_flight[a] := grants_in_flight[a] - 1;
    grants_held[a] := grants_held[a] + 1;
    CoverPoint(GRANT_BEFORE_RETRY, forall l: Line do !cache[a][l].refused end);
  end;
end;

ruleset l: Line; use_entry: boolean do
  rule "lookup and decide"
    home[l].busy & !home[l].handed & home[l].tracker.phase = LOOKUP
    & (use_entry -> EntryFree()) & (NAME_CHOICE | use_entry = EntryFree())
  ==>
  begin
    Decide(l, use_entry);
  end;

  rule "completion starts on its link"
    home[l].busy & !home[l].handed & home[l].tracker.phase = ACTIVE
    & home[l].tracker.completed & !home[l].tracker.started
    & (use_entry -> EntryFree()) & (NAME_CHOICE | use_entry = EntryFree())
  ==>
  begin
    alias t: home[l].tracker do
      if isundefined(t.name.kind) then
        NameCompletion(l, use_entry);
      end;
      CoverPoint(FILL_NAMES_ENTRY, t.plan = PLAN_STASH & t.name.kind = NAME_ENTRY);
      CoverPoint(FILL_NAMES_TRACKER, t.plan = PLAN_STASH & t.name.kind = NAME_TRACKER);
      assert isundefined(response_link[t.requester][l].op) "response slot taken";
      response_link[t.requester][l] := t.completion;
      response_link[t.requester][l].name := t.name;
      undefine t.completion;
      t.started := true;
    end;
    TryFinish(l);
  end;
end;

ruleset l: Line do
  rule "speculative read returns"
    home[l].busy & !home[l].handed & home[l].tracker.spec = SPEC_PENDING
  ==>
  begin
    home[l].tracker.spec := SPEC_RETURNED;
    cover "speculative read dropped"
      home[l].tracker.phase = ACTIVE
      & (home[l].tracker.source != SOURCE_MEMORY | home[l].tracker.plan = PLAN_FORWARD);
    TryFinish(l);
  end;
end;

rule "late speculative read returns"
  late_reads > 0
==>
begin
  late_reads := late_reads - 1;
  trackers_used := trackers_used - 1;
end;

-- Properties

invariant "single writer or many readers"
  forall l: Line do
    forall a: Agent do
      forall b: Agent do
        a != b ->
          ((cache[a][l].state = M | cache[a][l].state = E) -> cache[b][l].state = I)
          & (cache[a][l].state = O -> cache[b][l].state != O)
      end
    end
  end;

invariant "every copy holds the last write"
  forall l: Line do
    forall a: Agent do
      cache[a][l].state != I -> cache[a][l].fresh
    end
  end;

invariant "idle or handed-off directory matches the caches"
  forall l: Line do
    (!home[l].busy | home[l].handed) -> DirMatches(home[l].dir, l)
  end;

invariant "pointer limit"
  forall l: Line do
    home[l].dir.kind = DIR_EXACT -> SharerCount(home[l].dir) <= MAX_POINTERS
  end;

liveness "every transaction can complete"
  !CHECK_PROGRESS
  | (forall l: Line do
       !home[l].busy
       & forall a: Agent do
           cache[a][l].pending = NOTHING & !cache[a][l].refused
         end
     end
     & forall e: Entry do !entries[e].busy end
     & forall l: Line do !io_pending[l] end
     & trackers_used = 0
     & park_length = 0);
