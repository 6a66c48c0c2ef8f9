-- Reduction aligner: upstream buffer, matching and readout

const
  SLOTS: 4;
  WINDOW: 6;
  FAR: WINDOW + 2;
  DRAIN_READOUTS: WINDOW + 3;

type
  Slot: scalarset(SLOTS);

  -- Timestamps are kept relative to the frame of the next readout start.
  -- -1 stands for every past frame and FAR for a frame of a wrong timebase
  -- that never comes within reach, so both saturate when aged.
  Stamp: -1 .. FAR;

  QueueIndex: 0 .. SLOTS - 1;
  QueueCount: 0 .. SLOTS;

  SlotState: enum { FREE, FILLING, QUEUED, READING };

  -- good stands for the verdict the frame will get. The mode of a past or
  -- far frame is left undefined because no rule reads it.
  SlotRecord: record
    state: SlotState;
    good: boolean;
    stamp: Stamp;
    same_mode: boolean;
  end;

  WriterState: enum { IDLE, WRITING, DROPPING };

  State: record
    slot: array [Slot] of SlotRecord;
    queue: array [QueueIndex] of Slot;
    queue_count: QueueCount;
    writer: WriterState;
    writer_slot: Slot;
    reading: boolean;
    matched: boolean;
    read_slot: Slot;
  end;

var
  st: State;

-- Stamps

function Matchable(stamp: Stamp): boolean;
begin
  return stamp >= 0 & stamp < FAR;
end;

function OutOfWindow(stamp: Stamp): boolean;
begin
  return stamp < 0 | stamp > WINDOW;
end;

procedure Age(var r: SlotRecord);
begin
  if r.good & Matchable(r.stamp) then
    r.stamp := r.stamp - 1;
    if r.stamp < 0 then
      undefine r.same_mode;
    end;
  end;
end;

-- Slots and queue

procedure FreeSlot(var s: State; k: Slot);
begin
  undefine s.slot[k];
  s.slot[k].state := FREE;
end;

-- Helpers take the state by reference even when they only read it, which
-- saves a copy of the whole state per call.
function HasFreeSlot(var s: State): boolean;
begin
  return exists k: Slot do s.slot[k].state = FREE end;
end;

procedure Dequeue(var s: State);
begin
  for i: QueueIndex do
    if i + 1 < s.queue_count then
      s.queue[i] := s.queue[i + 1];
    end;
  end;
  s.queue_count := s.queue_count - 1;
  undefine s.queue[s.queue_count];
end;

function HeadOutOfWindow(var s: State): boolean;
begin
  return s.queue_count > 0 & OutOfWindow(s.slot[s.queue[0]].stamp);
end;

-- Reference rule: skip past and far frames, then take the first one left
function FirstInWindow(var s: State): -1 .. SLOTS - 1;
begin
  for i: QueueIndex do
    if i < s.queue_count then
      if !OutOfWindow(s.slot[s.queue[i]].stamp) then
        return i;
      end;
    end;
  end;
  return -1;
end;

-- The purge runs every cycle and commits are many cycles apart, so at a
-- readout start it can owe at most the frame that committed in the
-- previous cycle, and only if that frame is alone in the queue. The
-- readout start discards that frame itself.
function PurgeCaughtUp(var s: State): boolean;
begin
  return !HeadOutOfWindow(s) | s.queue_count = 1;
end;

-- Upstream frames

-- Free slots are alike, so taking the first one loses no behaviour
procedure FrameStart(var s: State; good: boolean; stamp: Stamp; same_mode: boolean);
var done: boolean;
begin
  done := false;
  for k: Slot do
    if !done & s.slot[k].state = FREE then
      s.slot[k].state := FILLING;
      s.slot[k].good := good;
      if good then
        s.slot[k].stamp := stamp;
        if Matchable(stamp) then
          s.slot[k].same_mode := same_mode;
        end;
      end;
      s.writer := WRITING;
      s.writer_slot := k;
      done := true;
    end;
  end;
  if !done then
    s.writer := DROPPING;
  end;
end;

procedure FrameEnd(var s: State);
begin
  if s.writer = WRITING then
    if s.slot[s.writer_slot].good then
      s.slot[s.writer_slot].state := QUEUED;
      s.queue[s.queue_count] := s.writer_slot;
      s.queue_count := s.queue_count + 1;
    else
      FreeSlot(s, s.writer_slot);
    end;
  end;
  s.writer := IDLE;
  undefine s.writer_slot;
end;

-- A receive reset cuts the frame in progress and no verdict follows
procedure FrameCut(var s: State);
begin
  if s.writer = WRITING then
    FreeSlot(s, s.writer_slot);
  end;
  s.writer := IDLE;
  undefine s.writer_slot;
end;

procedure CoreReset(var s: State);
begin
  undefine s;
  for k: Slot do
    s.slot[k].state := FREE;
  end;
  s.queue_count := 0;
  s.writer := IDLE;
  s.reading := false;
end;

-- Aligner

procedure Purge(var s: State);
var k: Slot;
begin
  k := s.queue[0];
  Dequeue(s);
  FreeSlot(s, k);
end;

procedure ReadoutStart(var s: State);
var
  first: -1 .. SLOTS - 1;
  expected: Slot;
  promised: boolean;
  taken: boolean;
  k: Slot;
begin
  -- Reference rule on the same queue
  first := FirstInWindow(s);
  undefine expected;
  promised := false;
  if first >= 0 then
    if s.slot[s.queue[first]].stamp = 0 then
      expected := s.queue[first];
      promised := s.slot[expected].same_mode;
    end;
  end;

  -- Head only
  taken := false;
  s.matched := false;
  if s.queue_count > 0 & s.slot[s.queue[0]].stamp = 0 then
    k := s.queue[0];
    taken := true;
    Dequeue(s);
    if s.slot[k].same_mode then
      s.slot[k].state := READING;
      s.matched := true;
      s.read_slot := k;
    else
      FreeSlot(s, k);
    end;
  elsif HeadOutOfWindow(s) then
    Purge(s);
  end;
  assert taken = !isundefined(expected) & (!taken | k = expected)
    "head rule and reference rule disagree";
  assert !promised | s.matched
    "a good frame for this readout with nothing in the window ahead of it is not matched";

  -- Next frame
  for i: QueueIndex do
    if i < s.queue_count then
      Age(s.slot[s.queue[i]]);
    end;
  end;
  if s.writer = WRITING then
    Age(s.slot[s.writer_slot]);
  end;

  s.reading := true;
end;

-- Rows stream out between start and end, so the slot is checked here
procedure ReadoutEnd(var s: State);
begin
  if s.matched then
    alias r: s.slot[s.read_slot] do
      assert r.state = READING "rows read from a slot the readout does not own";
      assert r.good "rows added from a bad frame";
      assert r.stamp = 0 "rows added from a frame with another timestamp";
      assert r.same_mode "rows added from a frame of another mode";
    end;
    FreeSlot(s, s.read_slot);
  end;
  undefine s.matched;
  undefine s.read_slot;
  s.reading := false;
end;

-- Progress

-- With the upstream quiet after the frame in progress, every slot is free
-- again within DRAIN_READOUTS readouts.
function Drains(start: State): boolean;
var s: State;
begin
  s := start;
  if s.writer != IDLE then
    FrameEnd(s);
  end;
  if s.reading then
    ReadoutEnd(s);
  end;
  for n := 1 to DRAIN_READOUTS do
    for i := 1 to SLOTS do
      if HeadOutOfWindow(s) then
        Purge(s);
      end;
    end;
    ReadoutStart(s);
    ReadoutEnd(s);
  end;
  for i := 1 to SLOTS do
    if HeadOutOfWindow(s) then
      Purge(s);
    end;
  end;
  return forall k: Slot do s.slot[k].state = FREE end;
end;

-- The purge alone, one frame per cycle, lets a readout start in time
function StartsAfterPurge(start: State): boolean;
var s: State;
begin
  s := start;
  for i := 1 to SLOTS do
    if !PurgeCaughtUp(s) then
      Purge(s);
    end;
  end;
  return PurgeCaughtUp(s);
end;

-- Slot ownership

function OwnerCount(var s: State; k: Slot): 0 .. SLOTS + 2;
var n: 0 .. SLOTS + 2;
begin
  n := 0;
  if s.writer = WRITING & s.writer_slot = k then
    n := n + 1;
  end;
  for i: QueueIndex do
    if i < s.queue_count & s.queue[i] = k then
      n := n + 1;
    end;
  end;
  if s.reading & s.matched & s.read_slot = k then
    n := n + 1;
  end;
  return n;
end;

function OwnedOnce(var s: State; k: Slot): boolean;
begin
  switch s.slot[k].state
  case FREE:
    return OwnerCount(s, k) = 0;
  case FILLING:
    return OwnerCount(s, k) = 1 & s.writer = WRITING & s.writer_slot = k;
  case QUEUED:
    return OwnerCount(s, k) = 1 & s.slot[k].good;
  case READING:
    return OwnerCount(s, k) = 1 & s.reading & s.matched & s.read_slot = k;
  end;
end;

-- Rules

startstate "reset"
begin
  CoreReset(st);
end;

ruleset stamp: Stamp; same_mode: boolean do
  rule "good frame starts"
    st.writer = IDLE & (Matchable(stamp) | same_mode)
  ==>
  begin
    FrameStart(st, true, stamp, same_mode);
  end;
end;

rule "bad frame starts"
  st.writer = IDLE
==>
begin
  FrameStart(st, false, 0, true);
end;

rule "frame ends"
  st.writer != IDLE
==>
begin
  FrameEnd(st);
end;

rule "receive domain reset"
  st.writer != IDLE
==>
begin
  FrameCut(st);
end;

rule "core domain reset"
  true
==>
begin
  CoreReset(st);
end;

rule "purge head"
  HeadOutOfWindow(st)
==>
begin
  Purge(st);
end;

rule "readout start"
  !st.reading & PurgeCaughtUp(st)
==>
begin
  ReadoutStart(st);
end;

rule "readout end"
  st.reading
==>
begin
  ReadoutEnd(st);
end;

-- Properties

invariant "every slot has exactly the owner its state names"
  forall k: Slot do OwnedOnce(st, k) end;

-- Every state reaches one with the writer idle and no readout running by
-- rules alone, so the check is made only there
invariant "every slot drains once the upstream is quiet"
  st.writer = IDLE & !st.reading -> Drains(st);

invariant "a readout start waits for nothing but the purge"
  !st.reading -> StartsAfterPurge(st);

-- Collisions the checks above depend on

cover "a frame is dropped on a full buffer"
  st.writer = DROPPING;

cover "a readout and a frame being written share a full buffer"
  st.reading & st.matched & st.writer = WRITING & st.queue_count = SLOTS - 2;

cover "a frame for this readout waits behind a frame for a later one"
  st.queue_count >= 2 & !st.reading
  & st.slot[st.queue[0]].stamp > 0 & st.slot[st.queue[0]].stamp <= WINDOW
  & st.slot[st.queue[1]].stamp = 0;

cover "a past frame waits behind a frame for a later readout"
  st.queue_count >= 2
  & st.slot[st.queue[0]].stamp > 0 & st.slot[st.queue[0]].stamp <= WINDOW
  & st.slot[st.queue[1]].stamp = -1;

cover "a far frame waits behind a frame for a later readout"
  st.queue_count >= 2
  & st.slot[st.queue[0]].stamp > 0 & st.slot[st.queue[0]].stamp <= WINDOW
  & st.slot[st.queue[1]].stamp > WINDOW;

cover "a frame for the next readout has another mode"
  st.queue_count > 0 & st.slot[st.queue[0]].stamp = 0 & !st.slot[st.queue[0]].same_mode;

cover "a readout may start while the purge owes a frame just committed"
  !st.reading & st.queue_count = 1 & HeadOutOfWindow(st);
