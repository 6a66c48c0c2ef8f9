-- Link receiver: lane alignment search, one link cycle per step

const
  LANES: 3;
  DATA_COLUMNS: 2;
  MAX_SKEW: 1;
  DEPTH: 6;
  SEQS: 2 * DEPTH;
  WINDOW: SEQS / 2;
  IDLE_ALIGN: 3;
  DARK_LIMIT: 2 * IDLE_ALIGN;
  MAX_FAULTS: 2;
  RELOCK_CYCLES: 22;

  -- Link cycles by which one fault may delay the take of a later frame's
  -- ALIGN column, counted from when every lane FIFO holds it
  TAKE_LAG: 2;

  -- Rule variants, so that the counterexamples can be replayed
  FLUSH_ALL_LANES: true;
  DARK_FLUSH: true;
  WINDOW_INCLUSIVE: false;
  POP_ON_LOSS: false;
  CRC_SEES_PLACEMENT: true;
  SKIP_TO_ALIGN: true;

type
  Lane: scalarset(LANES);
  Delay: 0 .. MAX_SKEW;
  Column: 0 .. DATA_COLUMNS - 1;
  Seq: 0 .. SEQS - 1;

  -- Ghost identity of an ALIGN column, counted backwards from the newest one
  -- sent. Ages wrap at twice the sequence modulus, so a stale ALIGN that
  -- aliases on the sequence number still shows a different age.
  Age: 0 .. 2 * SEQS - 1;

  Entry: 0 .. DEPTH - 1;
  Count: 0 .. DEPTH;
  FaultCount: 0 .. MAX_FAULTS;
  Quiet: 0 .. RELOCK_CYCLES;

  WordKind: enum { IDLE, ALIGN, DATA };

  -- age and column are ghosts except for the sequence number of an ALIGN
  -- (seq = -age mod SEQS). framed marks an ALIGN that starts a frame. A DATA
  -- word with good false is corrupted or inserted, and its ghosts are
  -- undefined.
  Word: record
    kind: WordKind;
    age: Age;
    column: Column;
    framed: boolean;
    good: boolean;
  end;

  LaneState: record
    delay: Delay;
    dark: boolean;
    dark_for: 0 .. DARK_LIMIT;
    fifo: array [Entry] of Word;
    count: Count;
  end;

  FaultKind: enum { NO_FAULT, CORRUPT, DROP, INSERT, SLIP_LATER, SLIP_EARLIER, DARK };
  TxChoice: enum { SEND_IDLE, SEND_ALIGN, SEND_FRAME };

  State: record
    tx_next: 0 .. DATA_COLUMNS;
    tx_quiet: 0 .. IDLE_ALIGN - 1;
    history: array [Delay] of Word;
    lane: array [Lane] of LaneState;

    aligned: boolean;
    after_align: boolean;
    in_frame: boolean;
    taken: 0 .. DATA_COLUMNS - 1;
    align_age: Age;
    frame_age: Age;
    content_age: Age;
    content_good: boolean;
    content_clean: boolean;

    faults: FaultCount;
    single: boolean;
    hit: Age;
    hit_none: boolean;
    first_fault: FaultKind;
    hit_align: boolean;
    quiet: Quiet;

    -- Oldest framed ALIGN column held by every lane and not yet taken
    lag_on: boolean;
    lag_age: Age;
    lag_wait: 0 .. TAKE_LAG;
    lag_next: boolean;
  end;

var
  st: State;

-- Words

function SeqOf(var w: Word): Seq;
begin
  return (2 * SEQS - w.age) % SEQS;
end;

procedure Garbage(var w: Word);
begin
  undefine w;
  w.kind := DATA;
  w.good := false;
end;

procedure AgeWord(var w: Word);
begin
  if w.kind != IDLE & !isundefined(w.age) then
    w.age := (w.age + 1) % (2 * SEQS);
  end;
end;

function FrameOf(var w: Word; var age: Age): boolean;
begin
  if w.kind = DATA & w.good then
    age := w.age;
    return true;
  elsif w.kind = ALIGN & w.framed then
    age := w.age;
    return true;
  end;
  return false;
end;

-- Single-fault cost

-- With at most one fault and no dark lane, a word may be thrown away only if
-- it belongs to the frame the fault hit.
procedure Discard(var s: State; var w: Word);
var age: Age;
begin
  if s.single & FrameOf(w, age) then
    assert !s.hit_none & age = s.hit "a fault costs a frame it did not hit";
  end;
end;

procedure MarkHit(var s: State; var w: Word);
var age: Age;
begin
  s.hit_align := w.kind = ALIGN;
  if FrameOf(w, age) then
    s.hit := age;
    s.hit_none := false;
  end;
end;

-- Lane FIFOs

procedure Pop(var l: LaneState);
begin
  for i: Entry do
    if i + 1 < l.count then
      l.fifo[i] := l.fifo[i + 1];
    end;
  end;
  l.count := l.count - 1;
  undefine l.fifo[l.count];
end;

-- A skip drops the head and every data word behind it, up to the lane's next
-- ALIGN word or the end of what it holds
procedure Skip(var s: State; var l: LaneState);
begin
  Discard(s, l.fifo[0]);
  Pop(l);
  if SKIP_TO_ALIGN then
    while l.count > 0 & l.fifo[0].kind != ALIGN do
      Discard(s, l.fifo[0]);
      Pop(l);
    end;
  end;
end;

procedure Flush(var s: State; var l: LaneState);
begin
  for i: Entry do
    if i < l.count then
      Discard(s, l.fifo[i]);
    end;
  end;
  undefine l.fifo;
  l.count := 0;
end;

-- Receiver output

procedure Release(var s: State);
begin
  assert s.in_frame "verdict with no frame open";
  if s.single then
    assert !s.hit_none & s.frame_age = s.hit "a fault costs a frame it did not hit";
  end;
  s.in_frame := false;
  undefine s.taken;
  undefine s.frame_age;
  undefine s.content_age;
  undefine s.content_good;
  undefine s.content_clean;
end;

-- The CRC fails if any word taken is not the word its frame sent at that
-- place. With CRC_SEES_PLACEMENT false it only sees corrupted words, which
-- leaves the framing to the alignment checks alone.
procedure Verdict(var s: State);
var good: boolean;
begin
  assert s.in_frame "verdict with no frame open";
  if CRC_SEES_PLACEMENT then
    good := s.content_good;
  else
    good := s.content_clean;
  end;
  if !good then
    Release(s);
    return;
  end;

  assert s.content_good "a frame is committed with columns of another frame or out of order";
  s.in_frame := false;
  undefine s.taken;
  undefine s.frame_age;
  undefine s.content_age;
  undefine s.content_good;
  undefine s.content_clean;
end;

procedure Loss(var s: State);
begin
  if s.in_frame then
    Release(s);
  end;
  s.aligned := false;
  s.after_align := false;
  undefine s.align_age;
end;

procedure Overflow(var s: State; k: Lane);
begin
  if s.aligned then
    Loss(s);
  end;
  if FLUSH_ALL_LANES then
    for m: Lane do
      Flush(s, s.lane[m]);
    end;
  else
    Flush(s, s.lane[k]);
  end;
end;

-- Receiver

function AllHeld(var s: State): boolean;
begin
  return forall k: Lane do s.lane[k].count > 0 end;
end;

function AllHeads(var s: State; kind: WordKind): boolean;
begin
  return forall k: Lane do s.lane[k].count > 0 & s.lane[k].fifo[0].kind = kind end;
end;

function SameSeq(var s: State): boolean;
begin
  return forall k: Lane do forall m: Lane do
    SeqOf(s.lane[k].fifo[0]) = SeqOf(s.lane[m].fifo[0])
  end end;
end;

function Ahead(var s: State; k: Lane; m: Lane): boolean;
var d: Seq;
begin
  d := (SeqOf(s.lane[m].fifo[0]) + SEQS - SeqOf(s.lane[k].fifo[0])) % SEQS;
  if WINDOW_INCLUSIVE then
    return d >= 1 & d <= WINDOW;
  else
    return d >= 1 & d < WINDOW;
  end;
end;

function Behind(var s: State; k: Lane): boolean;
begin
  return exists m: Lane do Ahead(s, k, m) end;
end;

-- An ALIGN column is taken only on one transmitted ALIGN column
procedure TakeAlign(var s: State);
var age: Age;
begin
  for k: Lane do
    age := s.lane[k].fifo[0].age;
  end;
  assert forall k: Lane do s.lane[k].fifo[0].age = age end
    "aligned on ALIGN words of different columns";
  for k: Lane do
    Pop(s.lane[k]);
  end;
  s.aligned := true;
  s.after_align := true;
  s.align_age := age;
end;

function CleanColumn(var s: State; age: Age; c: Column): boolean;
begin
  return forall k: Lane do
    s.lane[k].fifo[0].good
    & s.lane[k].fifo[0].age = age
    & s.lane[k].fifo[0].column = c
  end;
end;

procedure TakeData(var s: State);
var age: Age;
begin
  if s.after_align then
    assert !s.in_frame "frame start while a frame is open";
    s.in_frame := true;
    s.taken := 0;
    s.frame_age := s.align_age;
    s.content_good := forall k: Lane do s.lane[k].fifo[0].good end;
    s.content_clean := s.content_good;
    if s.content_good then
      for k: Lane do
        age := s.lane[k].fifo[0].age;
      end;
      s.content_age := age;
      s.content_good := CleanColumn(s, age, 0);
    end;
    s.after_align := false;
  else
    s.taken := s.taken + 1;
    s.content_clean := s.content_clean & forall k: Lane do s.lane[k].fifo[0].good end;
    if s.content_good then
      s.content_good := CleanColumn(s, s.content_age, s.taken);
    end;
  end;
  for k: Lane do
    Pop(s.lane[k]);
  end;
  if s.taken = DATA_COLUMNS - 1 then
    Verdict(s);
  end;
end;

procedure AlignedStep(var s: State);
begin
  if !AllHeld(s) then
    return;
  end;

  if AllHeads(s, ALIGN) & SameSeq(s) then
    if s.in_frame then
      Release(s);
    end;
    TakeAlign(s);
  elsif AllHeads(s, DATA) & (s.after_align | s.in_frame) then
    TakeData(s);
  else
    -- The loss column stays in the FIFOs for the search. Popping it would
    -- throw away an ALIGN that one lane may already hold.
    Loss(s);
    if POP_ON_LOSS then
      for k: Lane do
        Discard(s, s.lane[k].fifo[0]);
        Pop(s.lane[k]);
      end;
    end;
  end;
end;

procedure SearchStep(var s: State);
var popped: boolean;
var behind: array [Lane] of boolean;
begin
  popped := false;
  for k: Lane do
    if s.lane[k].count > 0 & s.lane[k].fifo[0].kind = DATA then
      Skip(s, s.lane[k]);
      popped := true;
    end;
  end;
  if popped | !AllHeld(s) then
    return;
  end;

  if SameSeq(s) then
    TakeAlign(s);
    return;
  end;

  -- Compare every head before any lane pops
  for k: Lane do
    behind[k] := Behind(s, k);
  end;
  for k: Lane do
    if behind[k] then
      Skip(s, s.lane[k]);
    end;
  end;
end;

procedure Receive(var s: State);
begin
  if s.aligned then
    AlignedStep(s);
  else
    SearchStep(s);
  end;
end;

-- Transmitter

procedure AgeAll(var s: State);
begin
  for i: Delay do
    AgeWord(s.history[i]);
  end;
  for k: Lane do
    for i: Entry do
      if i < s.lane[k].count then
        AgeWord(s.lane[k].fifo[i]);
      end;
    end;
  end;
  if !isundefined(s.align_age) then
    s.align_age := (s.align_age + 1) % (2 * SEQS);
  end;
  if !isundefined(s.frame_age) then
    s.frame_age := (s.frame_age + 1) % (2 * SEQS);
  end;
  if !isundefined(s.content_age) then
    s.content_age := (s.content_age + 1) % (2 * SEQS);
  end;
  if s.single & !s.hit_none then
    s.hit := (s.hit + 1) % (2 * SEQS);
  end;
  if s.lag_on then
    s.lag_age := (s.lag_age + 1) % (2 * SEQS);
  end;
end;

function TxAllowed(var s: State; choice: TxChoice): boolean;
begin
  if s.tx_next < DATA_COLUMNS then
    return choice = SEND_FRAME;
  end;
  switch choice
  case SEND_IDLE:
    return s.tx_quiet < IDLE_ALIGN - 1;
  case SEND_ALIGN:
    return s.tx_quiet = IDLE_ALIGN - 1;
  else
    return true;
  end;
end;

-- In a frame, SEND_FRAME sends the next data column
procedure Transmit(var s: State; choice: TxChoice);
var w: Word;
begin
  undefine w;
  if s.tx_next < DATA_COLUMNS then
    w.kind := DATA;
    w.age := 0;
    w.column := s.tx_next;
    w.good := true;
    s.tx_next := s.tx_next + 1;
    s.tx_quiet := 0;
  elsif choice = SEND_IDLE then
    w.kind := IDLE;
    s.tx_quiet := s.tx_quiet + 1;
  else
    AgeAll(s);
    w.kind := ALIGN;
    w.age := 0;
    w.framed := choice = SEND_FRAME;
    if choice = SEND_FRAME then
      s.tx_next := 0;
    end;
    s.tx_quiet := 0;
  end;

  for i := MAX_SKEW to 1 by -1 do
    s.history[i] := s.history[i - 1];
  end;
  s.history[0] := w;
end;

-- Lanes

procedure Write(var s: State; k: Lane; var w: Word);
begin
  if s.lane[k].count = DEPTH then
    Discard(s, w);
    Overflow(s, k);
  else
    s.lane[k].fifo[s.lane[k].count] := w;
    s.lane[k].count := s.lane[k].count + 1;
  end;
end;

procedure CountFault(var s: State; fault: FaultKind);
begin
  s.faults := s.faults + 1;
  s.quiet := 0;
  s.first_fault := fault;
  s.hit_align := false;
  if fault = DARK | s.faults > 1 then
    s.single := false;
    undefine s.hit;
    undefine s.hit_none;
    undefine s.first_fault;
    undefine s.hit_align;
  end;
end;

-- A fault that would change nothing (corrupting an IDLE, say) is not applied
-- and not counted.
procedure Arrive(var s: State; k: Lane; fault: FaultKind);
var w: Word;
var extra: Word;
begin
  if s.lane[k].dark then
    if s.lane[k].dark_for < DARK_LIMIT then
      s.lane[k].dark_for := s.lane[k].dark_for + 1;
      if DARK_FLUSH & s.lane[k].dark_for = DARK_LIMIT then
        Flush(s, s.lane[k]);
      end;
    end;
    return;
  end;

  switch fault
  case SLIP_LATER:
    if s.lane[k].delay < MAX_SKEW then
      s.lane[k].delay := s.lane[k].delay + 1;
      CountFault(s, fault);
      if s.single then
        MarkHit(s, s.history[s.lane[k].delay]);
      end;
    end;
  case SLIP_EARLIER:
    if s.lane[k].delay > 0 then
      CountFault(s, fault);
      if s.single then
        MarkHit(s, s.history[s.lane[k].delay]);
      end;
      s.lane[k].delay := s.lane[k].delay - 1;
    end;
  end;

  w := s.history[s.lane[k].delay];

  switch fault
  case CORRUPT:
    if w.kind != IDLE then
      CountFault(s, fault);
      if s.single then
        MarkHit(s, w);
      end;
      Garbage(w);
    end;
  case DROP:
    if w.kind != IDLE then
      CountFault(s, fault);
      if s.single then
        MarkHit(s, w);
      end;
      undefine w;
      w.kind := IDLE;
    end;
  case INSERT:
    CountFault(s, fault);
    if s.single & w.kind = DATA then
      MarkHit(s, w);
    end;
    Garbage(extra);
    Write(s, k, extra);
  case DARK:
    CountFault(s, fault);
    s.lane[k].dark := true;
    s.lane[k].dark_for := 0;
    return;
  end;

  if w.kind != IDLE then
    Write(s, k, w);
  end;
end;

-- Every link cycle the receiver acts on what the FIFOs held at the start of
-- the cycle, then the transmitter sends a column and the lanes write it.
function Holds(var l: LaneState; a: Age): boolean;
begin
  return exists i: Entry do
    i < l.count & l.fifo[i].kind = ALIGN & l.fifo[i].framed & l.fifo[i].age = a
  end;
end;

function Complete(var s: State; a: Age): boolean;
begin
  if !s.hit_none & a = s.hit then
    return false;
  end;
  return forall k: Lane do Holds(s.lane[k], a) end;
end;

-- Take lag. The wait starts when the last lane writes a frame's ALIGN word,
-- which a link without the fault takes in the next cycle. When the column
-- followed changes while a second one was already waiting, the new one keeps
-- the count, which can only overstate its wait.
procedure LagStep(var s: State);
var oldest: Age;
var found: boolean;
var others: boolean;
begin
  if !s.single then
    s.lag_on := false;
    undefine s.lag_age;
    undefine s.lag_wait;
    undefine s.lag_next;
    return;
  end;

  found := false;
  others := false;
  for a: Age do
    if Complete(s, a) then
      if found then
        others := true;
      end;
      oldest := a;
      found := true;
    end;
  end;

  if !found then
    s.lag_on := false;
    undefine s.lag_age;
    undefine s.lag_wait;
    undefine s.lag_next;
    return;
  end;

  if !s.lag_on then
    s.lag_wait := 0;
  elsif s.lag_age = oldest | s.lag_next then
    assert s.lag_wait < TAKE_LAG "a fault delays the take of a later frame";
    s.lag_wait := s.lag_wait + 1;
  else
    s.lag_wait := 0;
  end;
  s.lag_on := true;
  s.lag_age := oldest;
  s.lag_next := others;
end;

procedure EndCycle(var s: State);
begin
  if exists k: Lane do s.lane[k].dark end then
    s.quiet := 0;
  elsif s.quiet < RELOCK_CYCLES then
    s.quiet := s.quiet + 1;
  end;
  LagStep(s);
end;

-- Rules

ruleset skewed: 0 .. LANES do
  startstate "lanes idle, receiver searching"
  var n: 0 .. LANES;
  begin
    undefine st;
    st.tx_next := DATA_COLUMNS;
    st.tx_quiet := 0;
    for i: Delay do
      st.history[i].kind := IDLE;
    end;
    n := 0;
    for k: Lane do
      st.lane[k].delay := n < skewed ? MAX_SKEW : 0;
      n := n + 1;
      st.lane[k].dark := false;
      st.lane[k].count := 0;
    end;
    st.aligned := false;
    st.after_align := false;
    st.in_frame := false;
    st.faults := 0;
    st.single := true;
    st.hit_none := true;
    st.quiet := 0;
    st.lag_on := false;
  end;
end;

ruleset choice: TxChoice do
  rule "link cycle"
    TxAllowed(st, choice)
  ==>
  begin
    Receive(st);
    Transmit(st, choice);
    for k: Lane do
      Arrive(st, k, NO_FAULT);
    end;
    EndCycle(st);
  end;
end;

ruleset choice: TxChoice; fault: FaultKind; target: Lane do
  rule "link cycle with a fault on one lane"
    TxAllowed(st, choice) & fault != NO_FAULT & st.faults < MAX_FAULTS
  ==>
  begin
    Receive(st);
    Transmit(st, choice);
    for k: Lane do
      if k = target then
        Arrive(st, k, fault);
      else
        Arrive(st, k, NO_FAULT);
      end;
    end;
    EndCycle(st);
  end;
end;

ruleset k: Lane do
  rule "dark lane comes back"
    st.lane[k].dark
  ==>
  begin
    st.lane[k].dark := false;
    undefine st.lane[k].dark_for;
  end;
end;

-- Properties

function Stalled(var s: State): boolean;
begin
  return !s.aligned & AllHeads(s, ALIGN) & !SameSeq(s)
    & forall k: Lane do !Behind(s, k) end;
end;

invariant "aligned again within RELOCK_CYCLES link cycles after the faults stop"
  st.quiet = RELOCK_CYCLES -> st.aligned;

-- Collisions the checks above depend on

cover "heads are ALIGN with different sequence numbers"
  !st.aligned & AllHeads(st, ALIGN) & !SameSeq(st);

cover "the search stalls on heads half the sequence range apart"
  Stalled(st);

function SkewsDiffer(var s: State): boolean;
begin
  return exists k: Lane do exists m: Lane do s.lane[k].delay != s.lane[m].delay end end;
end;

cover "realigned after a corrupted ALIGN with zero skew"
  st.single & st.faults = 1 & st.first_fault = CORRUPT & st.hit_align
  & st.aligned & !SkewsDiffer(st);

cover "realigned after a corrupted ALIGN with one lane late"
  st.single & st.faults = 1 & st.first_fault = CORRUPT & st.hit_align
  & st.aligned & SkewsDiffer(st);

cover "one fault fills a lane FIFO to one word short of the brim"
  st.single & st.faults = 1 & exists k: Lane do st.lane[k].count = DEPTH - 1 end;

cover "a frame is open while a lane is dark"
  st.in_frame & exists k: Lane do st.lane[k].dark end;

cover "one fault delays the take of a later frame by TAKE_LAG"
  st.single & st.faults = 1 & st.lag_on & st.lag_wait = TAKE_LAG;
