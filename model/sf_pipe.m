-- Sandpoint-HN snoop-filter pipeline, cycle by cycle

const
  NUM_BANKS: 2;
  SETS_PER_BANK: 2;
  NUM_WAYS: 2;
  NUM_TRACKERS: 2;
  NUM_LINES: 3;
  QUEUE_DEPTH: 3;
  -- one done-ack entry, so that a tracker also keeps its line for its ack
  NUM_ENTRIES: 1;
  WB_ENTRIES: 1;
  -- A way given back without a write wakes the bank like a completion write.
  -- Without it a requester parked after a failed victim claim can wait for
  -- ever when the victim line's owner ends without writing.
  WAKE_ON_RELEASE: true;
  -- A done-ack entry or tracker letting its line go wakes the bank too.
  -- Without it a lookup parked on a set held by done-ack ways waits for ever.
  WAKE_ON_DONE_ACK: true;
  -- The model runs three times: with correctable errors and scrubs, with
  -- completions holding their way for the done-ack, and with write-backs and
  -- speculative reads. Together the three did not fit in the run time.
  ERRORS: true;
  DONE_ACK_HOLD: false;
  MEMORY_SIDE: 0;
  -- A read is compared with the write-back buffer when it goes to memory,
  -- so a write-back that passed lane E in the cycle of the read's request
  -- holds it too. Set false to compare at the request instead.
  COMPARE_AT_ISSUE: true;

type
  BankId: 0 .. NUM_BANKS - 1;
  SetId: 0 .. SETS_PER_BANK - 1;
  WayId: 0 .. NUM_WAYS - 1;
  LineId: 0 .. NUM_LINES - 1;
  TrackerId: 0 .. NUM_TRACKERS - 1;
  EntryId: 0 .. NUM_ENTRIES - 1;
  WbId: 0 .. WB_ENTRIES - 1;
  HomeId: 0 .. NUM_TRACKERS;
  Parity: 0 .. 1;
  QueueIndex: 0 .. QUEUE_DEPTH - 1;
  QueueCount: 0 .. QUEUE_DEPTH;

  -- Directory contents are reduced to a version parity per line, which is
  -- enough to tell a stale read or a lost update from the right one.
  Value: record
    present: boolean;
    version: Parity;
  end;

  Entry: record
    valid: boolean;
    line: LineId;
    version: Parity;
    corrupt: boolean;
  end;

  OpKind: enum { LOOKUP, RMW, COMPLETION, INVALIDATE, SCRUB, WRITE_BACK };

  Operation: record
    kind: OpKind;
    hid: HomeId;
    line: LineId;
    alloc: boolean;
    way: WayId;
    value: Value;
    expect: Value;
    killed: boolean;
  end;

  Compare: record
    op: Operation;
    data: array [WayId] of Entry;
    written: array [WayId] of boolean;
    wake_seen: boolean;
  end;

  ResultKind: enum { HIT, MISS, VICTIM, PARK };

  Result: record
    kind: ResultKind;
    hid: HomeId;
    way: WayId;
    victim: LineId;
    wake_seen: boolean;
  end;

  Bank: record
    writes: array [QueueIndex] of Operation;
    write_count: QueueCount;
    lookups: array [QueueIndex] of Operation;
    lookup_count: QueueCount;
    compare: Compare;
    result: Result;
  end;

  -- HELD: entry written, line and way kept for the done-ack
  TrackerPhase: enum { IDLE, WAITING, ACTIVE, PARKED, RELOOK, HELD };

  Tracker: record
    phase: TrackerPhase;
    line: LineId;
    reserved: boolean;
    way: WayId;
    expect: Value;
    victim: boolean;
    cleared: boolean;
    -- speculative read not yet on AXI
    reading: boolean;
    read_clear: boolean;
  end;

  DoneEntry: record
    busy: boolean;
    line: LineId;
    way: WayId;
  end;

  SlotPhase: enum { SLOT_IDLE, SLOT_CLAIM, SLOT_RELOOK, SLOT_LOOKUP, SLOT_INVALIDATE, SLOT_RECALL };

  Slot: record
    phase: SlotPhase;
    victim: LineId;
    way: WayId;
    requester: TrackerId;
  end;

var
  ram: array [BankId] of array [SetId] of array [WayId] of Entry;
  bank: array [BankId] of Bank;
  tracker: array [TrackerId] of Tracker;
  slot: Slot;
  truth: array [LineId] of Value;
  wake: array [BankId] of boolean;
  draining: boolean;
  entry: array [EntryId] of DoneEntry;
  wb: array [WbId] of LineId;
  wb_valid: array [WbId] of boolean;

-- All three lines sit in bank 0 set 0, so the set overflows and needs a
-- victim. A line anywhere else did not fit in the run time.

function LineBank(l: LineId): BankId;
begin
  return 0;
end;

function LineSet(l: LineId): SetId;
begin
  return 0;
end;

function SLOT_HID(): HomeId;
begin
  return NUM_TRACKERS;
end;

-- A line with a tracker or slot on it absorbs its evictions
function LineActive(l: LineId): boolean;
begin
  if slot.phase != SLOT_IDLE & slot.phase != SLOT_CLAIM & slot.victim = l then
    return true;
  end;
  return exists t: TrackerId do tracker[t].phase != IDLE & tracker[t].line = l end;
end;

-- A line held by a done-ack entry is final, so only requests wait for it
function LineBusy(l: LineId): boolean;
begin
  return LineActive(l) | exists e: EntryId do entry[e].busy & entry[e].line = l end;
end;

function WriteBackPending(l: LineId): boolean;
begin
  return exists i: WbId do wb_valid[i] & wb[i] = l end;
end;

function WriteBackFree(): boolean;
begin
  return exists i: WbId do !wb_valid[i] end;
end;

-- A way stays busy until its completion write has reached the RAM, not
-- only until the write port took it, because a lookup that read the set
-- just before the write would otherwise see the way free. Ways held for a
-- done-ack are final, so scrubs may repair them.
function WayBusy(b: BankId; s: SetId; w: WayId; scrub: boolean): boolean;
begin
  if exists t: TrackerId do
       tracker[t].phase != IDLE & !(scrub & tracker[t].phase = HELD)
       & tracker[t].reserved & tracker[t].way = w
       & LineBank(tracker[t].line) = b & LineSet(tracker[t].line) = s
     end then
    return true;
  end;
  if !scrub & exists e: EntryId do
       entry[e].busy & entry[e].way = w
       & LineBank(entry[e].line) = b & LineSet(entry[e].line) = s
     end then
    return true;
  end;
  for i := 0 to QUEUE_DEPTH - 1 do
    if i < bank[b].write_count then
      if bank[b].writes[i].kind = COMPLETION & LineSet(bank[b].writes[i].line) = s
         & bank[b].writes[i].way = w then
        return true;
      end;
    end;
  end;
  return false;
end;

function SameValue(e: Entry; l: LineId; v: Value): boolean;
begin
  if !v.present then
    return !e.valid;
  end;
  if !e.valid then
    return false;
  end;
  return e.line = l & e.version = v.version;
end;

function NextValue(v: Value): Value;
var
  n: Value;
begin
  n.present := true;
  n.version := v.present ? 1 - v.version : 0;
  return n;
end;

function Absent(): Value;
var
  v: Value;
begin
  v.present := false;
  undefine v.version;
  return v;
end;

-- Queues

procedure PushWrite(b: BankId; op: Operation);
begin
  assert bank[b].write_count < QUEUE_DEPTH "write queue overflow";
  bank[b].writes[bank[b].write_count] := op;
  bank[b].write_count := bank[b].write_count + 1;
end;

procedure PushLookup(b: BankId; op: Operation);
begin
  assert bank[b].lookup_count < QUEUE_DEPTH "lookup queue overflow";
  bank[b].lookups[bank[b].lookup_count] := op;
  bank[b].lookup_count := bank[b].lookup_count + 1;
end;

procedure PopWrite(b: BankId);
begin
  for i := 0 to QUEUE_DEPTH - 2 do
    bank[b].writes[i] := bank[b].writes[i + 1];
  end;
  undefine bank[b].writes[QUEUE_DEPTH - 1];
  bank[b].write_count := bank[b].write_count - 1;
end;

procedure PopLookup(b: BankId);
begin
  for i := 0 to QUEUE_DEPTH - 2 do
    bank[b].lookups[i] := bank[b].lookups[i + 1];
  end;
  undefine bank[b].lookups[QUEUE_DEPTH - 1];
  bank[b].lookup_count := bank[b].lookup_count - 1;
end;

-- A write entering the bank kills queued scrubs of its way and marks the
-- way in the lookup that is between its read and its compare.
procedure NoteWrite(b: BankId; s: SetId; w: WayId);
begin
  for i := 0 to QUEUE_DEPTH - 1 do
    if i < bank[b].write_count then
      if bank[b].writes[i].kind = SCRUB & LineSet(bank[b].writes[i].line) = s
         & bank[b].writes[i].way = w then
        bank[b].writes[i].killed := true;
      end;
    end;
  end;
  if !isundefined(bank[b].compare.op.kind) then
    if LineSet(bank[b].compare.op.line) = s then
      bank[b].compare.written[w] := true;
    end;
  end;
end;

procedure AcceptWrite(op: Operation);
var
  b: BankId;
begin
  b := LineBank(op.line);
  NoteWrite(b, LineSet(op.line), op.way);
  PushWrite(b, op);
end;

-- Bank issue

procedure PerformWrite(b: BankId; op: Operation);
var
  s: SetId;
begin
  s := LineSet(op.line);
  alias e: ram[b][s][op.way] do
    switch op.kind
    case COMPLETION:
      assert SameValue(e, op.line, op.expect) "completion write overwrites a newer entry";
      if op.value.present then
        e.valid := true;
        e.line := op.line;
        e.version := op.value.version;
        e.corrupt := false;
      else
        undefine e;
        e.valid := false;
      end;
    case INVALIDATE:
      assert !e.valid | e.line = op.line "victim invalidation hits another line";
      undefine e;
      e.valid := false;
      tracker[op.hid].cleared := true;
    case SCRUB:
      if !op.killed then
        assert SameValue(e, op.line, op.expect) "scrub write overwrites a newer entry";
        e.corrupt := false;
      end;
    case WRITE_BACK:
      assert SameValue(e, op.line, op.expect) "eviction write-back overwrites a newer entry";
      if op.value.present then
        e.version := op.value.version;
        e.corrupt := false;
      else
        undefine e;
        e.valid := false;
      end;
    else
      error "not a write";
    end;
  end;
end;

function LineRead(b: BankId; l: LineId): Value;
var
  v: Value;
begin
  v := Absent();
  for w: WayId do
    alias e: ram[b][LineSet(l)][w] do
      if e.valid then
        if e.line = l then
          v.present := true;
          v.version := e.version;
        end;
      end;
    end;
  end;
  return v;
end;

procedure Issue(b: BankId; comparing: boolean; compared_set: SetId);
var
  op: Operation;
  s: SetId;
begin
  undefine bank[b].compare;
  if bank[b].write_count > 0 then
    op := bank[b].writes[0];
    PopWrite(b);
    PerformWrite(b, op);
  -- ordering rule 1
  elsif bank[b].lookup_count > 0
        & !(comparing & LineSet(bank[b].lookups[0].line) = compared_set) then
    op := bank[b].lookups[0];
    s := LineSet(op.line);
    PopLookup(b);
    bank[b].compare.op := op;
    for w: WayId do
      bank[b].compare.data[w] := ram[b][s][w];
      bank[b].compare.written[w] := false;
    end;
    bank[b].compare.wake_seen := false;
    assert LineRead(b, op.line) = (op.kind = RMW ? op.expect : truth[op.line])
      "lookup reads stale state";
  end;
end;

-- Compare stage

procedure CompareStage(b: BankId);
var
  hit_found: boolean;
  hit: WayId;
  free_found: boolean;
  free: WayId;
  victim_found: boolean;
  victim: WayId;
  s: SetId;
  l: LineId;
  scrub: Operation;
  back: Operation;
  r: Result;
begin
  undefine bank[b].result;
  if isundefined(bank[b].compare.op.kind) then
    return;
  end;
  alias c: bank[b].compare do
    l := c.op.line;
    s := LineSet(l);
    hit_found := false;
    free_found := false;
    victim_found := false;
    for w: WayId do
      if c.data[w].valid then
        if c.data[w].line = l then
          assert !hit_found "two entries for one line";
          hit_found := true;
          hit := w;
        elsif !WayBusy(b, s, w, false) & !victim_found then
          victim_found := true;
          victim := w;
        end;
      elsif !WayBusy(b, s, w, false) & !free_found then
        free_found := true;
        free := w;
      end;
    end;

    -- corrected entries go back only to ways that are not busy
    for w: WayId do
      if c.data[w].valid & c.data[w].corrupt & !WayBusy(b, s, w, true) & !c.written[w]
         & !(hit_found & hit = w & c.op.kind = RMW) then
        undefine scrub;
        scrub.kind := SCRUB;
        scrub.line := c.data[w].line;
        scrub.way := w;
        scrub.expect.present := true;
        scrub.expect.version := c.data[w].version;
        scrub.killed := false;
        PushWrite(b, scrub);
      end;
    end;

    if c.op.kind = RMW then
      assert hit_found "eviction for a line the filter does not hold";
      undefine back;
      back.kind := WRITE_BACK;
      back.line := l;
      back.way := hit;
      back.value := c.op.value;
      back.expect := c.op.expect;
      -- the write-back takes the bank's next cycle, ahead of every other write
      for i := QUEUE_DEPTH - 1 to 1 by -1 do
        bank[b].writes[i] := bank[b].writes[i - 1];
      end;
      assert bank[b].write_count < QUEUE_DEPTH "write queue overflow";
      bank[b].writes[0] := back;
      bank[b].write_count := bank[b].write_count + 1;
    else
      undefine r;
      r.hid := c.op.hid;
      r.wake_seen := c.wake_seen;
      if hit_found then
        r.kind := HIT;
        r.way := hit;
      elsif !c.op.alloc then
        r.kind := MISS;
      elsif free_found then
        r.kind := MISS;
        r.way := free;
      elsif victim_found then
        r.kind := VICTIM;
        r.way := victim;
        r.victim := c.data[victim].line;
      else
        r.kind := PARK;
      end;
      if c.op.alloc & r.kind != PARK then
        tracker[c.op.hid].reserved := true;
        tracker[c.op.hid].way := r.way;
      end;
      bank[b].result := r;
    end;
  end;
  undefine bank[b].compare;
end;

-- Result stage

procedure GiveBack(t: TrackerId);
begin
  tracker[t].reserved := false;
  undefine tracker[t].way;
  if WAKE_ON_RELEASE then
    wake[LineBank(tracker[t].line)] := true;
  end;
end;

procedure Deliver(b: BankId);
var
  t: TrackerId;
begin
  if isundefined(bank[b].result.kind) then
    return;
  end;
  alias r: bank[b].result do
    if r.hid = SLOT_HID() then
      assert slot.phase = SLOT_LOOKUP "result for an idle slot";
      if r.kind = HIT then
        assert r.way = slot.way "victim moved";
      end;
      slot.phase := SLOT_INVALIDATE;
    else
      t := r.hid;
      switch r.kind
      case HIT:
        tracker[t].phase := ACTIVE;
        tracker[t].expect := truth[tracker[t].line];
      case MISS:
        tracker[t].phase := ACTIVE;
        tracker[t].expect := Absent();
      case VICTIM:
        if slot.phase = SLOT_IDLE then
          tracker[t].phase := ACTIVE;
          tracker[t].expect := Absent();
          tracker[t].victim := true;
          tracker[t].cleared := false;
          slot.phase := SLOT_CLAIM;
          slot.victim := r.victim;
          slot.way := r.way;
          slot.requester := t;
        else
          GiveBack(t);
          tracker[t].phase := r.wake_seen ? RELOOK : PARKED;
        end;
      case PARK:
        tracker[t].phase := r.wake_seen ? RELOOK : PARKED;
      end;
    end;
  end;
  undefine bank[b].result;
end;

procedure ClaimVictim();
var
  t: TrackerId;
begin
  if slot.phase != SLOT_CLAIM then
    return;
  end;
  t := slot.requester;
  if LineBusy(slot.victim) then
    GiveBack(t);
    tracker[t].victim := false;
    undefine tracker[t].cleared;
    undefine tracker[t].expect;
    tracker[t].phase := PARKED;
    undefine slot;
    slot.phase := SLOT_IDLE;
  else
    slot.phase := SLOT_RELOOK;
  end;
end;

function NewLookup(hid: HomeId; l: LineId; alloc: boolean): Operation;
var
  op: Operation;
begin
  undefine op;
  op.kind := LOOKUP;
  op.hid := hid;
  op.line := l;
  op.alloc := alloc;
  return op;
end;

function Room(b: BankId): boolean;
begin
  return bank[b].lookup_count + 2 <= QUEUE_DEPTH;
end;

procedure FreeTracker(t: TrackerId);
begin
  undefine tracker[t];
  tracker[t].phase := IDLE;
  tracker[t].reserved := false;
  tracker[t].victim := false;
  tracker[t].reading := false;
end;

-- A tracker hands its line and way to a free done-ack entry, or keeps them
procedure HandOff(t: TrackerId);
var
  found: boolean;
begin
  found := false;
  for e: EntryId do
    if !found & !entry[e].busy then
      found := true;
      entry[e].busy := true;
      entry[e].line := tracker[t].line;
      entry[e].way := tracker[t].way;
    end;
  end;
  if found then
    FreeTracker(t);
  else
    tracker[t].phase := HELD;
    undefine tracker[t].expect;
  end;
end;

function LowestIdle(): HomeId;
begin
  for t: TrackerId do
    if tracker[t].phase = IDLE then
      return t;
    end;
  end;
  return SLOT_HID();
end;

startstate
begin
  undefine ram;
  undefine bank;
  undefine tracker;
  undefine slot;
  for b: BankId do
    for s: SetId do
      for w: WayId do
        ram[b][s][w].valid := false;
      end;
    end;
    bank[b].write_count := 0;
    bank[b].lookup_count := 0;
    wake[b] := false;
  end;
  for t: TrackerId do
    FreeTracker(t);
  end;
  slot.phase := SLOT_IDLE;
  for l: LineId do
    truth[l].present := false;
  end;
  draining := false;
  undefine entry;
  for e: EntryId do
    entry[e].busy := false;
  end;
  undefine wb;
  for i: WbId do
    wb_valid[i] := false;
  end;
end;

-- Events of a cycle besides the lanes and the write port: the end of the
-- slot's recall, and a write-back's response in the run with the memory side
const
  EVENT_RECALLED: 1;
  EVENT_WRITTEN: 2;
  EVENT_LAST: 1 + MEMORY_SIDE;

function EventReady(event: 0 .. EVENT_LAST): boolean;
begin
  if event = 0 then
    return true;
  elsif event = EVENT_RECALLED then
    return slot.phase = SLOT_RECALL;
  else
    return wb_valid[0];
  end;
end;

-- The write port's number: a tracker's completion (odd for a new version)
-- or, for a tracker that keeps its line, its done-ack, and past the
-- trackers a done-ack entry's done-ack.
function FinishReady(finish: 0 .. 2 * NUM_TRACKERS + NUM_ENTRIES): boolean;
var
  t: TrackerId;
begin
  if finish = 0 then
    return true;
  elsif finish > 2 * NUM_TRACKERS then
    return entry[finish - 2 * NUM_TRACKERS - 1].busy;
  end;
  t := (finish - 1) / 2;
  if tracker[t].phase = HELD then
    return finish % 2 = 1;
  end;
  return tracker[t].phase = ACTIVE & !(tracker[t].victim & !tracker[t].cleared)
         & !tracker[t].reading;
end;

-- One clock cycle. request is a new lookup on lane R (NUM_LINES for none),
-- eviction a read-modify-write on lane E (0 for none, even numbers are
-- write-backs with data), finish a completion on the write port or a
-- done-ack as above (0 for none) and event one of the events above. A pending victim claim
-- takes lane R in its cycle, because it passes the hazard unit like a
-- request.
ruleset request: 0 .. NUM_LINES;
        eviction: 0 .. 2 * NUM_LINES;
        finish: 0 .. 2 * NUM_TRACKERS + NUM_ENTRIES;
        event: 0 .. EVENT_LAST do
  rule "cycle"
    (request = NUM_LINES
     | (!draining & LowestIdle() != SLOT_HID() & !LineBusy(request) & Room(LineBank(request))
        & slot.phase != SLOT_CLAIM))
    & (eviction = 0
       | (!draining & !LineActive((eviction - 1) / 2) & truth[(eviction - 1) / 2].present
          & Room(LineBank((eviction - 1) / 2))
          & (eviction % 2 = 1 | MEMORY_SIDE = 0 | WriteBackFree())))
    & FinishReady(finish)
    & EventReady(event)
  ==>
  var
    op: Operation;
    t: TrackerId;
    l: LineId;
    b: BankId;
    write_port_free: boolean;
    relook_port_free: boolean;
    comparing: boolean;
    compared_set: SetId;
    found: boolean;
    pending_before: boolean;
  begin
    for i: BankId do
      wake[i] := false;
    end;

    -- speculative reads registered in earlier cycles go to memory
    for i: TrackerId do
      if tracker[i].reading then
        if !WriteBackPending(tracker[i].line) | (!COMPARE_AT_ISSUE & tracker[i].read_clear) then
          assert !WriteBackPending(tracker[i].line)
            "read reaches memory ahead of an earlier write-back of its line";
          tracker[i].reading := false;
          undefine tracker[i].read_clear;
        end;
      end;
    end;
    if request != NUM_LINES then
      pending_before := WriteBackPending(request);
    end;

    -- claim registered last cycle
    ClaimVictim();

    -- pipeline stages, oldest first
    for i: BankId do
      comparing := !isundefined(bank[i].compare.op.kind);
      if comparing then
        compared_set := LineSet(bank[i].compare.op.line);
      else
        undefine compared_set;
      end;
      Deliver(i);
      CompareStage(i);
      Issue(i, comparing, compared_set);
    end;

    -- write port, the slot's invalidation first
    write_port_free := true;
    if slot.phase = SLOT_INVALIDATE then
      undefine op;
      op.kind := INVALIDATE;
      op.hid := slot.requester;
      op.line := slot.victim;
      op.way := slot.way;
      AcceptWrite(op);
      truth[slot.victim] := Absent();
      slot.phase := SLOT_RECALL;
      write_port_free := false;
    end;
    -- done-acks let their lines go and wake the bank
    if finish > 2 * NUM_TRACKERS then
      alias d: entry[finish - 2 * NUM_TRACKERS - 1] do
        if WAKE_ON_DONE_ACK then
          wake[LineBank(d.line)] := true;
        end;
        undefine d;
        d.busy := false;
      end;
    elsif finish != 0 & tracker[(finish - 1) / 2].phase = HELD then
      t := (finish - 1) / 2;
      if WAKE_ON_DONE_ACK then
        wake[LineBank(tracker[t].line)] := true;
      end;
      FreeTracker(t);
    elsif finish != 0 then
      t := (finish - 1) / 2;
      if write_port_free then
        alias tr: tracker[t] do
          l := tr.line;
          b := LineBank(l);
          if finish % 2 = 1 then
            undefine op;
            op.kind := COMPLETION;
            op.hid := t;
            op.line := l;
            op.way := tr.way;
            op.value := NextValue(truth[l]);
            op.expect := tr.expect;
            AcceptWrite(op);
            truth[l] := op.value;
            wake[b] := true;
          elsif tr.expect.present then
            undefine op;
            op.kind := COMPLETION;
            op.hid := t;
            op.line := l;
            op.way := tr.way;
            op.value := Absent();
            op.expect := tr.expect;
            AcceptWrite(op);
            truth[l] := Absent();
            wake[b] := true;
          elsif WAKE_ON_RELEASE then
            wake[b] := true;
          end;
          -- a new version keeps its line and way until the done-ack
          if DONE_ACK_HOLD & finish % 2 = 1 then
            HandOff(t);
          else
            FreeTracker(t);
          end;
        end;
      end;
    end;

    -- slot end, write-back response
    if event = EVENT_RECALLED then
      undefine slot;
      slot.phase := SLOT_IDLE;
      for i: BankId do
        wake[i] := true;
      end;
    elsif event = EVENT_WRITTEN then
      wb_valid[0] := false;
      undefine wb[0];
    end;

    -- lane E ahead of lane R
    if eviction != 0 then
      l := (eviction - 1) / 2;
      b := LineBank(l);
      undefine op;
      op.kind := RMW;
      op.line := l;
      op.expect := truth[l];
      op.value := (eviction % 2 = 1) ? NextValue(truth[l]) : Absent();
      PushLookup(b, op);
      truth[l] := op.value;
      -- a write-back takes its buffer entry as it passes
      if MEMORY_SIDE = 1 & eviction % 2 = 0 then
        found := false;
        for i: WbId do
          if !found & !wb_valid[i] then
            found := true;
            wb_valid[i] := true;
            wb[i] := l;
          end;
        end;
      end;
    end;

    -- lane R
    if request != NUM_LINES then
      l := request;
      t := LowestIdle();
      tracker[t].phase := WAITING;
      tracker[t].line := l;
      tracker[t].reserved := false;
      tracker[t].victim := false;
      tracker[t].reading := MEMORY_SIDE = 1;
      if MEMORY_SIDE = 1 & !COMPARE_AT_ISSUE then
        tracker[t].read_clear := !pending_before;
      end;
      PushLookup(LineBank(l), NewLookup(t, l, true));
    end;

    -- look-up-again port, the slot first
    relook_port_free := true;
    if slot.phase = SLOT_RELOOK & bank[LineBank(slot.victim)].lookup_count < QUEUE_DEPTH then
      PushLookup(LineBank(slot.victim), NewLookup(SLOT_HID(), slot.victim, false));
      slot.phase := SLOT_LOOKUP;
      relook_port_free := false;
    end;
    for i: TrackerId do
      if relook_port_free & tracker[i].phase = RELOOK
         & bank[LineBank(tracker[i].line)].lookup_count < QUEUE_DEPTH then
        PushLookup(LineBank(tracker[i].line), NewLookup(i, tracker[i].line, true));
        tracker[i].phase := WAITING;
        relook_port_free := false;
      end;
    end;

    -- wake pulses
    for i: BankId do
      if wake[i] then
        if !isundefined(bank[i].compare.op.kind) then
          bank[i].compare.wake_seen := true;
        end;
        if !isundefined(bank[i].result.kind) then
          bank[i].result.wake_seen := true;
        end;
      end;
    end;
    for i: TrackerId do
      if tracker[i].phase = PARKED then
        if wake[LineBank(tracker[i].line)] then
          tracker[i].phase := RELOOK;
        end;
      end;
    end;
    for i: BankId do
      wake[i] := false;
    end;
  end;
end;

-- A single-bit error appears in a valid entry, one at a time
ruleset b: BankId; s: SetId; w: WayId do
  rule "single-bit error"
    ERRORS & !draining & ram[b][s][w].valid & !ram[b][s][w].corrupt
    & !(exists i: BankId do exists j: SetId do exists k: WayId do ram[i][j][k].valid & ram[i][j][k].corrupt end end end)
  ==>
  begin
    ram[b][s][w].corrupt := true;
  end;
end;

function Quiet(): boolean;
begin
  return (forall t: TrackerId do tracker[t].phase = IDLE end)
         & (forall e: EntryId do !entry[e].busy end)
         & slot.phase = SLOT_IDLE
         & (forall b: BankId do
              bank[b].write_count = 0 & bank[b].lookup_count = 0
              & isundefined(bank[b].compare.op.kind) & isundefined(bank[b].result.kind)
            end);
end;

-- Draining stops new traffic. A lookup left parked with nothing in flight
-- to wake it then shows up as a deadlock.
rule "stop new traffic"
  !draining
==>
begin
  draining := true;
end;

rule "resume traffic"
  draining & Quiet()
==>
begin
  draining := false;
end;

invariant "no line has two entries in a set"
  forall b: BankId do
    forall s: SetId do
      forall w: WayId do
        forall v: WayId do
          (w != v & ram[b][s][w].valid & ram[b][s][v].valid) -> ram[b][s][w].line != ram[b][s][v].line
        end
      end
    end
  end;
