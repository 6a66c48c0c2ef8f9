-- Link receiver to upstream buffer: frame messages across the clock crossing

const
  SLOTS: 6;
  FIFO_DEPTH: 4;

type
  Slot: scalarset(SLOTS);

  -- Frames in flight carry different sequence numbers. A FIFO of n messages
  -- holds parts of at most n / 2 + 1 frames, and one more value is needed
  -- for the next header.
  Seq: scalarset(FIFO_DEPTH / 2 + 2);

  FifoIndex: 0 .. FIFO_DEPTH - 1;
  FifoCount: 0 .. FIFO_DEPTH;

  MessageKind: enum { START, VERDICT };

  -- good is a ghost on START, what the trailer will say, and the verdict
  -- itself on VERDICT
  Message: record
    kind: MessageKind;
    seq: Seq;
    good: boolean;
  end;

  SlotState: enum { FREE, FILLING, QUEUED };

  SlotRecord: record
    state: SlotState;
    good: boolean;
  end;

  WriterState: enum { IDLE, WRITING, DROPPING };

  State: record
    link_busy: boolean;
    rx_skip: boolean;
    rx_seq: Seq;
    rx_good: boolean;
    flush: boolean;
    fifo: array [FifoIndex] of Message;
    fifo_count: FifoCount;
    writer: WriterState;
    writer_slot: Slot;
    writer_seq: Seq;
    slot: array [Slot] of SlotRecord;
  end;

var
  st: State;

-- FIFO

procedure Push(var s: State; kind: MessageKind; seq: Seq; good: boolean);
begin
  s.fifo[s.fifo_count].kind := kind;
  s.fifo[s.fifo_count].seq := seq;
  s.fifo[s.fifo_count].good := good;
  s.fifo_count := s.fifo_count + 1;
end;

procedure Pop(var s: State);
begin
  for i: FifoIndex do
    if i + 1 < s.fifo_count then
      s.fifo[i] := s.fifo[i + 1];
    end;
  end;
  s.fifo_count := s.fifo_count - 1;
  undefine s.fifo[s.fifo_count];
end;

-- Helpers take the state by reference even when they only read it, which
-- saves a copy of the whole state per call.
function SeqInFlight(var s: State; q: Seq): boolean;
begin
  if s.writer != IDLE & s.writer_seq = q then
    return true;
  end;
  for i: FifoIndex do
    if i < s.fifo_count & s.fifo[i].seq = q then
      return true;
    end;
  end;
  return false;
end;

-- Receive side

-- The write side of the FIFO stays in reset until a flush completes, so a
-- frame whose header arrives meanwhile is dropped whole.
procedure FrameHeader(var s: State; q: Seq; good: boolean);
begin
  s.link_busy := true;
  if s.flush then
    s.rx_skip := true;
  else
    s.rx_skip := false;
    s.rx_seq := q;
    s.rx_good := good;
    Push(s, START, q, good);
  end;
end;

procedure FrameTrailer(var s: State);
begin
  if !s.rx_skip then
    Push(s, VERDICT, s.rx_seq, s.rx_good);
  end;
  s.link_busy := false;
  s.rx_skip := false;
  undefine s.rx_seq;
  undefine s.rx_good;
end;

-- The receiver gives up the frame and searches for the next one, so it
-- closes the frame with a release itself.
procedure AlignmentLoss(var s: State);
begin
  Push(s, VERDICT, s.rx_seq, false);
  s.rx_skip := true;
  undefine s.rx_seq;
  undefine s.rx_good;
end;

procedure RxReset(var s: State);
begin
  s.flush := true;
  if s.link_busy then
    s.rx_skip := true;
  end;
  undefine s.rx_seq;
  undefine s.rx_good;
end;

-- Both sides of the FIFO empty. The reader drops the frame it had started,
-- and the receive side drops the rest of the frame it was sending, trailer
-- included, so no verdict for the cut frame is ever sent.
procedure FlushDone(var s: State);
begin
  undefine s.fifo;
  s.fifo_count := 0;
  if s.writer = WRITING then
    undefine s.slot[s.writer_slot];
    s.slot[s.writer_slot].state := FREE;
  end;
  s.writer := IDLE;
  undefine s.writer_slot;
  undefine s.writer_seq;
  if s.link_busy then
    s.rx_skip := true;
    undefine s.rx_seq;
    undefine s.rx_good;
  end;
  s.flush := false;
end;

-- Core side

procedure CoreReset(var s: State);
begin
  for k: Slot do
    undefine s.slot[k];
    s.slot[k].state := FREE;
  end;
  s.writer := IDLE;
  undefine s.writer_slot;
  undefine s.writer_seq;
  s.flush := true;
end;

procedure Allocate(var s: State; k: Slot);
begin
  s.slot[k].state := FILLING;
  s.slot[k].good := s.fifo[0].good;
  s.writer := WRITING;
  s.writer_slot := k;
  s.writer_seq := s.fifo[0].seq;
  Pop(s);
end;

function CanAllocate(var s: State): boolean;
begin
  return s.fifo_count > 0 & s.fifo[0].kind = START & s.writer = IDLE
    & exists k: Slot do s.slot[k].state = FREE end;
end;

-- Every message that the writer does not expect is an error
procedure ReaderStep(var s: State);
begin
  if s.fifo[0].kind = START then
    if s.writer != IDLE then
      error "frame start while a frame is open";
    end;
    s.writer := DROPPING;
    s.writer_seq := s.fifo[0].seq;
  else
    if s.writer = IDLE then
      error "verdict with no frame open";
    end;
    if s.fifo[0].seq != s.writer_seq then
      error "verdict for another frame";
    end;
    if s.writer = WRITING then
      if s.fifo[0].good then
        s.slot[s.writer_slot].state := QUEUED;
      else
        undefine s.slot[s.writer_slot];
        s.slot[s.writer_slot].state := FREE;
      end;
    end;
    s.writer := IDLE;
    undefine s.writer_slot;
    undefine s.writer_seq;
  end;
  Pop(s);
end;

-- The aligner reads a committed frame and frees its slot
procedure Consume(var s: State; k: Slot);
begin
  assert s.slot[k].good "a bad frame reaches the adder";
  undefine s.slot[k];
  s.slot[k].state := FREE;
end;

-- Progress

-- With the upstream quiet after the frame in progress and the aligner
-- reading out, the writer goes idle and every slot comes free.
function Drains(start: State): boolean;
var s: State;
begin
  s := start;
  for step := 1 to FIFO_DEPTH + 3 do
    if s.flush then
      FlushDone(s);
    elsif CanAllocate(s) then
      for k: Slot do
        if CanAllocate(s) & s.slot[k].state = FREE then
          Allocate(s, k);
        end;
      end;
    elsif s.fifo_count > 0 then
      ReaderStep(s);
    elsif s.link_busy then
      FrameTrailer(s);
    end;
  end;
  for k: Slot do
    if s.slot[k].state = QUEUED then
      Consume(s, k);
    end;
  end;
  return s.writer = IDLE & s.fifo_count = 0 & !s.link_busy
    & forall k: Slot do s.slot[k].state = FREE end;
end;

-- Rules

startstate "reset"
begin
  undefine st;
  st.link_busy := false;
  st.rx_skip := false;
  st.flush := false;
  st.fifo_count := 0;
  CoreReset(st);
  st.flush := false;
end;

ruleset q: Seq; good: boolean do
  rule "link sends a frame header"
    !st.link_busy & (st.flush | (st.fifo_count < FIFO_DEPTH & !SeqInFlight(st, q)))
  ==>
  begin
    FrameHeader(st, q, good);
  end;
end;

rule "link sends the frame trailer"
  st.link_busy & (st.rx_skip | st.fifo_count < FIFO_DEPTH)
==>
begin
  FrameTrailer(st);
end;

rule "receiver loses alignment"
  st.link_busy & !st.rx_skip & st.fifo_count < FIFO_DEPTH
==>
begin
  AlignmentLoss(st);
end;

rule "receive domain reset"
  true
==>
begin
  RxReset(st);
end;

rule "core domain reset"
  true
==>
begin
  CoreReset(st);
end;

rule "FIFO flush completes"
  st.flush
==>
begin
  FlushDone(st);
end;

ruleset k: Slot do
  rule "writer allocates a slot"
    !st.flush & CanAllocate(st) & st.slot[k].state = FREE
  ==>
  begin
    Allocate(st, k);
  end;
end;

rule "writer takes a message"
  !st.flush & st.fifo_count > 0 & !CanAllocate(st)
==>
begin
  ReaderStep(st);
end;

ruleset k: Slot do
  rule "aligner reads a committed frame"
    st.slot[k].state = QUEUED
  ==>
  begin
    Consume(st, k);
  end;
end;

-- Properties

invariant "the writer fills exactly its own slot and only good frames commit"
  forall k: Slot do
    ((st.slot[k].state = FILLING) = (st.writer = WRITING & st.writer_slot = k))
    & (st.slot[k].state = QUEUED -> st.slot[k].good)
  end;

invariant "the writer and the FIFO drain once the upstream is quiet"
  Drains(st);

invariant "a sequence number is free for the next header"
  exists q: Seq do !SeqInFlight(st, q) end;

-- Collisions the checks above depend on

cover "a frame is dropped on a full buffer"
  st.writer = DROPPING;

cover "a flush cuts a frame being written"
  st.flush & st.writer = WRITING;

cover "a flush finds a verdict and the next header in the FIFO"
  st.flush & st.fifo_count >= 2 & st.fifo[0].kind = VERDICT & st.fifo[1].kind = START;

cover "the receive side drops the rest of a frame"
  st.link_busy & st.rx_skip;

cover "the FIFO is full while the writer drops a frame"
  st.writer = DROPPING & st.fifo_count = FIFO_DEPTH;
