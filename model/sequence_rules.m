-- ============================================================================
-- sequence_rules.m : Class 3 sequence and exchange rules, one exchange
-- ============================================================================

-- ---- Sizes -----------------------------------------------------------------
const
  SEQUENCES   : 3;
  MAX_LENGTH  : 3;
  COUNT_MOD   : 16;
  AHEAD_LIMIT : 7;
  CHANNEL     : 2;
  FAULT_LIMIT : 2;
  SEQ_IDS     : 3;
  CI_BASE     : 13;

-- ---- Environment assumptions -----------------------------------------------
-- Each switch below is an assumption on the initiator or the fabric that the
-- engine cannot check. Setting one to false brings back the counterexample
-- that led to it.
  SEQ_ID_NO_REUSE      : true;
  NORMAL_IN_ORDER      : true;
  RA_TOV_BOUND         : true;

-- ---- Fixes -----------------------------------------------------------------
-- Each switch selects a proposed rule. Setting one to false restores the
-- rule first given and its counterexample.
  FIX_OVERSIZE_OPEN    : true;
  FIX_REFUSED_RECORD   : true;
  FIX_DE_NORMAL_MODE   : true;
  FIX_HOLD_NEW_SEQUENCE : true;
  FIX_INITIATIVE_ACCEPTED : true;

-- The ABTS reads the SSB rows that Discard Exchange closed unread, and skips
-- a row that another exchange took from the free list in between. Setting
-- this false lets other exchanges take those rows.
  UNREAD_ROWS_KEPT     : true;

-- A frame that starts a sequence in continuously increasing mode while
-- another is open ends the open one with the loss before it, flagged or not,
-- so that an exchange has one open sequence at most and the new one can take
-- its SSB. In normal mode a flagged frame of an open SEQ_ID is a copy.
-- Setting it false restores the rule that left the open sequence alone after
-- an unflagged frame, and a state with two open sequences.
  RULE_CI_START_ENDS   : true;

type
  SeqIndex   : 0..SEQUENCES-1;
  SeqTotal   : 0..SEQUENCES;
  FrameIndex : 0..MAX_LENGTH-1;
  FrameTotal : 0..MAX_LENGTH;
  Count      : 0..COUNT_MOD-1;
  SeqId      : 0..SEQ_IDS-1;
  Slot       : 0..1;
  QueueIndex : 0..CHANNEL-1;
  QueueTotal : 0..CHANNEL;

  Policy    : enum { PROCESS, DISCARD_SEQUENCE, DISCARD_EXCHANGE };
  CountMode : enum { NORMAL, CONTINUOUS };
  FrameKind : enum { DATA, ABTS };
  EndCause  : enum { END_COMPLETE, END_TIMEOUT, END_DISCARD, END_STARTED };
  Delivery  : enum { NOT_DELIVERED, DELIVERED, DELIVERED_FLAGGED, DISCARDED };

  Frame : record
    kind     : FrameKind;
    sequence : SeqIndex;
    index    : FrameIndex;
    crc_bad  : boolean;
    oversize : boolean;
  end;

  Ssb : record
    valid      : boolean;
    ended      : boolean;
    seq_id     : SeqId;
    expected   : Count;
    loss       : boolean;
    discarding : boolean;
    truth      : SeqIndex;
    anchor     : Count;
  end;

  Unread : record
    valid    : boolean;
    expected : Count;
    anchor   : Count;
  end;

var
  -- run parameters
  policy     : Policy;
  mode       : CountMode;
  open_limit : 1..2;

  -- initiator
  started     : SeqTotal;
  sent        : FrameTotal;
  seq_id_of   : array [SeqIndex] of SeqId;
  length_of   : array [SeqIndex] of FrameTotal;
  abts_sent   : boolean;

  -- fabric
  queue       : array [QueueIndex] of Frame;
  queued      : QueueTotal;
  late        : Frame;
  late_valid  : boolean;
  faults      : 0..FAULT_LIMIT;

  -- recipient ESB
  x_open       : boolean;
  x_ended      : boolean;
  x_discarding : boolean;
  x_aborting   : boolean;
  x_terminated : boolean;
  x_closed     : boolean;
  ssb          : array [Slot] of Ssb;
  older        : Slot;
  held_valid   : boolean;
  held_truth   : SeqIndex;
  recent       : Slot;
  x_next       : Count;
  refused_valid  : boolean;
  refused_seq_id : SeqId;
  resources_short : boolean;
  x_gap_covered   : boolean;
  x_high       : Count;
  unread       : array [Slot] of Unread;
  initiative   : boolean;

  -- host view and ghost state
  written      : array [SeqIndex] of array [FrameIndex] of boolean;
  seen         : array [SeqIndex] of boolean;
  covered      : array [SeqIndex] of boolean;
  opened       : array [SeqIndex] of boolean;
  ended        : array [SeqIndex] of boolean;
  delivered    : array [SeqIndex] of Delivery;
  loss_reports : array [SeqIndex] of 0..1;
  limit_reports : array [SeqIndex] of 0..1;
  timeout_reports : array [SeqIndex] of 0..1;
  x_reports    : 0..1;
  high_valid   : boolean;
  high_truth   : Count;

-- ---- Header fields ---------------------------------------------------------
function StartCount(s : SeqIndex) : Count;
var total : 0..(CI_BASE + SEQUENCES * MAX_LENGTH);
begin
  if mode = NORMAL then
    return 0;
  end;
  total := CI_BASE;
  for i : SeqIndex do
    if i < s then
      total := total + length_of[i];
    end;
  end;
  return total % COUNT_MOD;
end;

function FrameCount(f : Frame) : Count;
begin
  return (StartCount(f.sequence) + f.index) % COUNT_MOD;
end;

function Distance(a : Count; b : Count) : Count;
begin
  return (a + COUNT_MOD - b) % COUNT_MOD;
end;

function IsAhead(a : Count; b : Count) : boolean;
begin
  return Distance(a, b) != 0 & Distance(a, b) <= AHEAD_LIMIT;
end;

function IsBehind(a : Count; b : Count) : boolean;
begin
  return Distance(a, b) > AHEAD_LIMIT;
end;

function OpenCount() : 0..3;
var n : 0..3;
begin
  n := 0;
  for i : Slot do
    if ssb[i].valid then
      n := n + 1;
    end;
  end;
  if held_valid then
    n := n + 1;
  end;
  return n;
end;

function InitiatorDone() : boolean;
begin
  return abts_sent | (started = SEQUENCES & sent = length_of[SEQUENCES-1]);
end;

function FramesQueuedOf(s : SeqIndex) : boolean;
begin
  for i : QueueIndex do
    if i < queued & queue[i].kind = DATA & queue[i].sequence = s then
      return true;
    end;
  end;
  return false;
end;

function SentAllOf(s : SeqIndex) : boolean;
begin
  return s + 1 < started | (s + 1 = started & sent = length_of[s]);
end;

-- ---- Host reports ----------------------------------------------------------
procedure ReportLoss(s : SeqIndex);
begin
  assert !covered[s] "loss reported again after a timeout covered it";
  assert loss_reports[s] = 0 "loss reported twice";
  assert delivered[s] != DELIVERED "loss reported for a complete sequence";
  assert delivered[s] = NOT_DELIVERED "loss entry after the sequence's result";
  loss_reports[s] := 1;
  seen[s] := true;
end;

procedure ReportLimit(s : SeqIndex);
begin
  assert limit_reports[s] = 0 "LIMIT written twice";
  assert delivered[s] = NOT_DELIVERED "LIMIT entry after the sequence's result";
  limit_reports[s] := 1;
  seen[s] := true;
end;

-- Under Discard Sequence a timeout of a discarding sequence, or a start
-- that ends it, writes a LOSS entry for its tail, the one entry after the
-- first loss.
procedure ReportDiscardingTail(s : SeqIndex);
begin
  assert policy = DISCARD_SEQUENCE "second loss entry outside Discard Sequence";
  assert loss_reports[s] = 1 | limit_reports[s] = 1 "discarding sequence without its first loss";
  assert timeout_reports[s] = 0 "timeout reported twice";
  assert delivered[s] = NOT_DELIVERED "timeout entry after the sequence's result";
  timeout_reports[s] := 1;
end;

procedure Discarded(s : SeqIndex);
begin
  assert delivered[s] = NOT_DELIVERED "sequence ended twice";
  delivered[s] := DISCARDED;
end;

-- ---- Highest SEQ_CNT -------------------------------------------------------
-- The ghost keeps the highest SEQ_CNT counted as received. The engine keeps
-- it in the ESB, and a middle frame, which writes only its SSB, leaves the
-- ESB value behind. Its sequence then keeps the ESB value at its anchor.
procedure Counted(c : Count);
begin
  if !high_valid then
    high_truth := c;
  elsif IsAhead(c, high_truth) then
    high_truth := c;
  end;
  high_valid := true;
end;

function Fold(v : Count; high : Count; anchor : Count) : Count;
begin
  if anchor = v | IsAhead(high, v) then
    return high;
  end;
  return v;
end;

function Below(c : Count) : Count;
begin
  return (c + COUNT_MOD - 1) % COUNT_MOD;
end;

-- Frame of slot x (2 for none) that writes the ESB.
procedure EsbWrite(x : 0..2; c : Count; opening : boolean);
begin
  Counted(c);
  if x != 2 & !opening then
    if ssb[x].anchor = x_high | IsAhead(c, x_high) then
      x_high := c;
    end;
  elsif IsAhead(c, x_high) then
    x_high := c;
  end;
  if x != 2 then
    ssb[x].anchor := c;
  end;
end;

procedure SsbWrite(x : Slot; c : Count);
begin
  Counted(c);
  if IsAhead(c, x_high) then
    ssb[x].anchor := x_high;
  end;
end;

-- An operation that reads an open SSB and ends its sequence.
procedure FoldRead(x : Slot);
begin
  x_high := Fold(x_high, Below(ssb[x].expected), ssb[x].anchor);
end;

function AbortHigh() : Count;
var v : Count;
begin
  v := x_high;
  for i : Slot do
    if ssb[i].valid then
      v := Fold(v, Below(ssb[i].expected), ssb[i].anchor);
    end;
  end;
  for i : Slot do
    if unread[i].valid then
      v := Fold(v, Below(unread[i].expected), unread[i].anchor);
    end;
  end;
  return v;
end;


-- A gap in continuously increasing mode also covers every sequence between
-- the one charged and the frame that found it. After a timeout the gap up
-- to the next start is covered by the timeout's entry.
procedure ChargeUnseenBefore(s : SeqIndex);
begin
  if mode = CONTINUOUS then
    for i : SeqIndex do
      if i < s & !seen[i] & !covered[i] then
        if x_gap_covered then
          covered[i] := true;
        else
          ReportLoss(i);
        end;
      end;
    end;
  end;
end;

procedure Deliver(s : SeqIndex; flagged : boolean);
begin
  assert delivered[s] = NOT_DELIVERED "sequence delivered twice";
  if flagged then
    assert policy = PROCESS "flagged delivery outside Process";
    delivered[s] := DELIVERED_FLAGGED;
  else
    for i : FrameIndex do
      if i < length_of[s] then
        assert written[s][i] "sequence complete with a SEQ_CNT missing";
      end;
    end;
    assert loss_reports[s] = 0 "complete delivery after a loss report";
    delivered[s] := DELIVERED;
  end;
  if policy = DISCARD_EXCHANGE then
    for i : SeqIndex do
      if i < s & (seen[i] | !FIX_DE_NORMAL_MODE | mode = CONTINUOUS) then
        assert delivered[i] = DELIVERED "Discard Exchange delivered after a loss";
      end;
    end;
  end;
end;

procedure Write(x : Slot; f : Frame);
begin
  assert ssb[x].truth = f.sequence "frame written into another sequence";
  assert !ended[f.sequence] "frame written after its sequence ended";
  assert !written[f.sequence][f.index] "frame written twice";
  written[f.sequence][f.index] := true;
end;

-- ---- Exchange level --------------------------------------------------------
procedure ClearSequences();
begin
  for i : Slot do
    if ssb[i].valid then
      ended[ssb[i].truth] := true;
    end;
    undefine ssb[i];
    ssb[i].valid := false;
    ssb[i].ended := false;
    undefine unread[i];
    unread[i].valid := false;
  end;
  undefine older;
  undefine recent;
  if held_valid then
    ended[held_truth] := true;
  end;
  held_valid := false;
  undefine held_truth;
end;

-- The operation read the SSB of slot reader (2 for none). The other open
-- sequences end unread, and their rows keep SEQ_CNTs that the ESB lacks.
procedure DiscardExchange(reader : 0..2);
var kept : array [Slot] of Unread;
begin
  x_discarding := true;
  for i : Slot do
    undefine kept[i];
    kept[i].valid := false;
    if ssb[i].valid then
      Discarded(ssb[i].truth);
      if i = reader then
        FoldRead(i);
      else
        kept[i].valid    := true;
        kept[i].expected := ssb[i].expected;
        kept[i].anchor   := ssb[i].anchor;
      end;
    end;
  end;
  if held_valid then
    Discarded(held_truth);
  end;
  ClearSequences();
  unread := kept;
end;

procedure EndExchangeReport();
begin
  assert x_reports = 0 "exchange end reported twice";
  x_reports := 1;
end;

procedure Abort();
begin
  if high_valid then
    assert AbortHigh() = high_truth "ABORTED highest SEQ_CNT is not the highest counted";
  end;
  x_aborting := true;
  ClearSequences();
  EndExchangeReport();
end;

procedure AdvanceExchange(c : Count);
begin
  if mode = CONTINUOUS & !IsBehind(c, x_next) then
    x_next := (c + 1) % COUNT_MOD;
  end;
end;

-- ---- Sequence level --------------------------------------------------------
-- The slot keeps SEQ_ID and next SEQ_CNT of the ended sequence until a new
-- sequence takes it, so that its late frames are known. OLDER is written
-- only where a sequence opens beside an open one and continues, as in the
-- design, so without FIX_HOLD_NEW_SEQUENCE it keeps a stale value.
procedure FreeSsb(x : Slot; cause : EndCause);
begin
  ended[ssb[x].truth] := true;
  ssb[x].valid := false;
  ssb[x].ended := true;
  undefine ssb[x].loss;
  undefine ssb[x].discarding;
  undefine ssb[x].truth;
  undefine ssb[x].anchor;
  recent := x;
  if FIX_HOLD_NEW_SEQUENCE then
    undefine older;
  end;
end;

procedure ReleaseHeld();
begin
  if held_valid & !ssb[0].valid & !ssb[1].valid then
    Deliver(held_truth, false);
    ended[held_truth] := true;
    held_valid := false;
    undefine held_truth;
  end;
end;

-- Loss found on an open sequence: report once, then apply the policy.
procedure LossFound(x : Slot);
begin
  if !ssb[x].loss then
    ssb[x].loss := true;
    ReportLoss(ssb[x].truth);
  end;
  switch policy
  case DISCARD_SEQUENCE:
    ssb[x].discarding := true;
  case DISCARD_EXCHANGE:
    DiscardExchange(x);
  else
  end;
end;

-- Sequence ends with its tail missing (timeout, close or a later start).
-- A discarding sequence reports its tail at a timeout or a start, never at
-- a close.
procedure EndWithLoss(x : Slot; cause : EndCause);
var s : SeqIndex;
begin
  s := ssb[x].truth;
  FoldRead(x);
  if ssb[x].discarding then
    if cause != END_DISCARD then
      ReportDiscardingTail(s);
    end;
  else
    LossFound(x);
    if x_discarding then
      return;
    end;
  end;
  if policy = PROCESS then
    Deliver(s, true);
  else
    Discarded(s);
  end;
  FreeSsb(x, cause);
  if cause = END_TIMEOUT & mode = CONTINUOUS then
    x_gap_covered := true;
  end;
end;

-- A sequence that opens in this frame is younger than any open one.
procedure Complete(x : Slot; last_sequence : boolean; opening : boolean);
var
  other : Slot;
  hold  : boolean;
begin
  other := 1 - x;
  hold  := false;
  if policy = DISCARD_EXCHANGE & ssb[other].valid then
    if opening & FIX_HOLD_NEW_SEQUENCE then
      hold := true;
    elsif older = other then
      hold := true;
    end;
  end;
  if ssb[x].loss then
    if policy = PROCESS then
      Deliver(ssb[x].truth, true);
    else
      Discarded(ssb[x].truth);
    end;
    FreeSsb(x, END_DISCARD);
  elsif hold then
    assert !held_valid "second held delivery";
    held_valid := true;
    held_truth := ssb[x].truth;
    ssb[x].valid := false;
    ssb[x].ended := true;
    undefine ssb[x].loss;
    undefine ssb[x].discarding;
    undefine ssb[x].truth;
    undefine ssb[x].anchor;
    recent := x;
    if FIX_HOLD_NEW_SEQUENCE then
      undefine older;
    end;
  else
    Deliver(ssb[x].truth, false);
    FreeSsb(x, END_COMPLETE);
    ReleaseHeld();
  end;
  if last_sequence then
    x_ended := true;
  end;
end;

procedure OpenSsb(x : Slot; f : Frame; c : Count; continues : boolean);
begin
  assert !opened[f.sequence] "sequence opened twice";
  opened[f.sequence] := true;
  if ssb[1 - x].valid & continues then
    older := 1 - x;
  end;
  ssb[x].valid      := true;
  ssb[x].ended      := false;
  ssb[x].seq_id     := seq_id_of[f.sequence];
  ssb[x].expected   := (c + 1) % COUNT_MOD;
  ssb[x].loss       := false;
  ssb[x].discarding := false;
  ssb[x].truth      := f.sequence;
  ssb[x].anchor     := c;
  seen[f.sequence]  := true;
end;

-- Frame of an open sequence, in place after any loss handling. The end
-- frame of sequence 0 carries the sequence initiative.
procedure TakeFrame(x : Slot; f : Frame; c : Count; last_frame : boolean; opening : boolean);
begin
  ssb[x].expected := (c + 1) % COUNT_MOD;
  AdvanceExchange(c);
  if last_frame | opening then
    EsbWrite(x, c, opening);
  else
    SsbWrite(x, c);
  end;
  if f.oversize then
    LossFound(x);
    if x_discarding then
      return;
    end;
  elsif !ssb[x].discarding then
    Write(x, f);
    if last_frame & f.sequence = 0 & FIX_INITIATIVE_ACCEPTED then
      initiative := true;
    end;
  end;
  if last_frame then
    if f.sequence = 0 & !FIX_INITIATIVE_ACCEPTED then
      initiative := true;
    end;
    Complete(x, f.sequence = SEQUENCES-1, opening);
  end;
end;

procedure StartSequence(f : Frame; c : Count; flagged : boolean; last_frame : boolean);
var
  x     : Slot;
  retry : boolean;
begin
  retry := refused_valid & refused_seq_id = seq_id_of[f.sequence];
  if !flagged then
    ChargeUnseenBefore(f.sequence);
  end;
  x_gap_covered := false;

  -- refused for the limit or for a shared resource, reported once, with
  -- FIRST_MISSING ahead of the limit check in continuously increasing mode
  if OpenCount() >= open_limit | resources_short then
    if !retry then
      if !flagged & mode = CONTINUOUS then
        ReportLoss(f.sequence);
        if policy != DISCARD_EXCHANGE then
          ReportLimit(f.sequence);
        end;
      else
        ReportLimit(f.sequence);
      end;
    end;
    if FIX_REFUSED_RECORD then
      refused_valid  := true;
      refused_seq_id := seq_id_of[f.sequence];
    end;
    AdvanceExchange(c);
    EsbWrite(2, c, false);
    if policy = DISCARD_EXCHANGE then
      DiscardExchange(2);
    end;
    return;
  end;

  if !ssb[0].valid & !ssb[0].ended then
    x := 0;
  elsif !ssb[1].valid & !ssb[1].ended then
    x := 1;
  elsif ssb[0].valid then
    x := 1;
  elsif ssb[1].valid then
    x := 0;
  else
    x := 1 - recent;
  end;
  OpenSsb(x, f, c, !last_frame);
  if !flagged then
    if retry then
      ssb[x].loss := true;
    end;
    LossFound(x);
    if x_discarding then
      EsbWrite(2, c, false);
      return;
    end;
  end;
  if retry then
    refused_valid := false;
    undefine refused_seq_id;
  end;
  TakeFrame(x, f, c, last_frame, true);
end;

-- ---- Frame receive ---------------------------------------------------------
procedure Receive(f : Frame);
var
  c          : Count;
  sid        : SeqId;
  flagged    : boolean;
  last_frame : boolean;
  found      : boolean;
  x          : Slot;
  y          : Slot;
begin
  if f.kind = ABTS then
    if x_open & !x_aborting & !x_terminated & !x_closed then
      Abort();
    end;
    return;
  end;

  -- no state from a corrupt header
  if f.crc_bad then
    return;
  end;

  c          := FrameCount(f);
  sid        := seq_id_of[f.sequence];
  flagged    := f.index = 0;
  last_frame := f.index + 1 = length_of[f.sequence];

  -- exchange lookup
  if !x_open then
    if f.sequence != 0 then
      return;
    end;
    if f.oversize & !FIX_OVERSIZE_OPEN then
      ReportLoss(f.sequence);
      return;
    end;
    x_open := true;
    x_high := c;
    if mode = CONTINUOUS then
      x_next := CI_BASE;
    end;
  elsif x_ended | x_closed then
    assert f.sequence != 0 "late first-sequence frame opens a new exchange";
    return;
  end;
  if x_terminated | x_aborting | x_discarding then
    return;
  end;

  found := false;
  for i : Slot do
    if ssb[i].valid & ssb[i].seq_id = sid then
      found := true;
      x := i;
    end;
  end;

  if found then
    if IsBehind(c, ssb[x].expected) then
      return;
    end;
    -- in normal mode every first frame has SEQ_CNT 0, so this is a copy
    if flagged & mode = NORMAL & RULE_CI_START_ENDS then
      return;
    end;
    if flagged then
      -- the open sequence lost its tail
      if mode = CONTINUOUS & c != ssb[x].expected then
        ChargeUnseenBefore(f.sequence);
      end;
      EndWithLoss(x, END_STARTED);
      if x_discarding then
        EsbWrite(2, c, false);
        return;
      end;
      StartSequence(f, c, true, last_frame);
      return;
    end;
    if ssb[x].discarding then
      ssb[x].expected := (c + 1) % COUNT_MOD;
      AdvanceExchange(c);
      if last_frame then
        EsbWrite(x, c, false);
        Discarded(ssb[x].truth);
        FreeSsb(x, END_DISCARD);
        if f.sequence = SEQUENCES-1 then
          x_ended := true;
        end;
      else
        SsbWrite(x, c);
      end;
      return;
    end;
    if c != ssb[x].expected then
      LossFound(x);
      if x_discarding then
        EsbWrite(2, c, false);
        return;
      end;
    end;
    TakeFrame(x, f, c, last_frame, false);
    return;
  end;

  -- frame of the last ended sequence that is not a legal new start
  for i : Slot do
    if ssb[i].ended & ssb[i].seq_id = sid then
      if !flagged then
        return;
      end;
      if mode = CONTINUOUS & IsBehind(c, x_next) then
        return;
      end;
    end;
  end;

  if mode = CONTINUOUS & IsBehind(c, x_next) then
    return;
  end;

  if mode = CONTINUOUS & !flagged & RULE_CI_START_ENDS & policy != DISCARD_EXCHANGE
     & (ssb[0].valid | ssb[1].valid) then
    -- the open sequence lost its tail and this sequence its first frames
    if ssb[0].valid & ssb[1].valid then
      y := 1 - older;
    elsif ssb[0].valid then
      y := 0;
    else
      y := 1;
    end;
    EndWithLoss(y, END_STARTED);
  end;

  if flagged then
    assert mode = CONTINUOUS | c = 0 "normal-mode start not at zero";
    if mode = CONTINUOUS
       & (c != x_next | (RULE_CI_START_ENDS & (ssb[0].valid | ssb[1].valid))) then
      -- gap before a flagged frame goes to the youngest open sequence
      found := ssb[0].valid | ssb[1].valid;
      if ssb[0].valid & ssb[1].valid then
        y := 1 - older;
      elsif ssb[0].valid then
        y := 0;
      else
        y := 1;
      end;
      ChargeUnseenBefore(f.sequence);
      if found then
        EndWithLoss(y, END_STARTED);
      elsif policy = DISCARD_EXCHANGE then
        DiscardExchange(2);
      end;
      if x_discarding then
        EsbWrite(2, c, false);
        return;
      end;
    end;
  end;
  StartSequence(f, c, flagged, last_frame);
end;

-- ---- Queue -----------------------------------------------------------------
procedure Pop();
begin
  for i : QueueIndex do
    if i + 1 < queued then
      queue[i] := queue[i + 1];
    end;
  end;
  queued := queued - 1;
  undefine queue[queued];
end;

procedure Push(f : Frame);
begin
  queue[queued] := f;
  queued := queued + 1;
end;

function DataFrame(s : SeqIndex; i : FrameIndex; big : boolean) : Frame;
var f : Frame;
begin
  f.kind     := DATA;
  f.sequence := s;
  f.index    := i;
  f.crc_bad  := false;
  f.oversize := big;
  return f;
end;

-- Frames of the first sequence are not delivered once the exchange has ended.
-- A late copy could not be told from a new exchange with the same OX_ID, and
-- the fabric's R_A_TOV is what keeps it away.
function Expired(f : Frame) : boolean;
begin
  return RA_TOV_BOUND & f.kind = DATA & f.sequence = 0 & (x_ended | x_closed);
end;

-- In normal mode only the SEQ_IDs held in the ESB tell a late or repeated
-- frame from a frame of a newer sequence, and two records are not enough.
-- The model keeps the fabric in order there.
function InOrder() : boolean;
begin
  return NORMAL_IN_ORDER & mode = NORMAL;
end;

-- A SEQ_ID is not reused within the exchange. With SEQ_ID_NO_REUSE false
-- the initiator may reuse any SEQ_ID but the one of the sequence before.
function FreshSeqId(id : SeqId) : boolean;
begin
  for i : SeqIndex do
    if i < started & seq_id_of[i] = id & (SEQ_ID_NO_REUSE | i + 1 = started) then
      return false;
    end;
  end;
  return true;
end;

-- ---- Start -----------------------------------------------------------------
ruleset p : Policy; m : CountMode; limit : 1..2 do
  startstate "start"
    policy     := p;
    mode       := m;
    open_limit := limit;
    started    := 0;
    sent       := 0;
    abts_sent  := false;
    for s : SeqIndex do
      undefine seq_id_of[s];
      length_of[s] := 0;
      for i : FrameIndex do
        written[s][i] := false;
      end;
      seen[s]         := false;
      covered[s]      := false;
      opened[s]       := false;
      ended[s]        := false;
      delivered[s]    := NOT_DELIVERED;
      loss_reports[s] := 0;
      limit_reports[s] := 0;
      timeout_reports[s] := 0;
    end;
    undefine queue;
    queued       := 0;
    undefine late;
    late_valid   := false;
    faults       := 0;
    x_open       := false;
    x_ended      := false;
    x_discarding := false;
    x_aborting   := false;
    x_terminated := false;
    x_closed     := false;
    for i : Slot do
      undefine ssb[i];
      ssb[i].valid := false;
      ssb[i].ended := false;
    end;
    if FIX_HOLD_NEW_SEQUENCE then
      undefine older;
    else
      older := 0;
    end;
    held_valid   := false;
    undefine held_truth;
    undefine recent;
    undefine x_next;
    refused_valid := false;
    undefine refused_seq_id;
    resources_short := false;
    x_gap_covered := false;
    undefine x_high;
    for i : Slot do
      undefine unread[i];
      unread[i].valid := false;
    end;
    initiative   := false;
    x_reports    := 0;
    high_valid   := false;
    undefine high_truth;
  end;
end;

-- ---- Initiator -------------------------------------------------------------
ruleset len : 1..MAX_LENGTH; id : SeqId; big : boolean do
  rule "initiator starts a sequence"
    !abts_sent & started < SEQUENCES & queued < CHANNEL
    & (started = 0 | sent = length_of[started - 1])
    & (!big | faults < FAULT_LIMIT)
    & (len <= 2 | started = 0)
    & FreshSeqId(id)
  ==>
    seq_id_of[started] := id;
    length_of[started] := len;
    Push(DataFrame(started, 0, big));
    if big then
      faults := faults + 1;
    end;
    started := started + 1;
    sent    := 1;
  end;
end;

ruleset big : boolean do
  rule "initiator sends a frame"
    !abts_sent & started > 0 & sent < length_of[started - 1] & queued < CHANNEL
    & (!big | faults < FAULT_LIMIT)
  ==>
    Push(DataFrame(started - 1, sent, big));
    if big then
      faults := faults + 1;
    end;
    sent := sent + 1;
  end;
end;

rule "initiator sends ABTS"
  !abts_sent & started > 0 & queued < CHANNEL
==>
  var f : Frame;
  begin
    undefine f;
    f.kind := ABTS;
    Push(f);
    abts_sent := true;
  end;

-- ---- Fabric ----------------------------------------------------------------
rule "fabric delivers"
  queued > 0 & !Expired(queue[0])
==>
  var f : Frame;
  begin
    f := queue[0];
    Pop();
    Receive(f);
  end;

rule "fabric expires a first-sequence frame"
  queued > 0 & Expired(queue[0])
==>
  Pop();
end;



rule "fabric loses a frame"
  queued > 0 & queue[0].kind = DATA & faults < FAULT_LIMIT
==>
  Pop();
  faults := faults + 1;
end;

rule "fabric corrupts a frame"
  queued > 0 & queue[0].kind = DATA & faults < FAULT_LIMIT & !Expired(queue[0])
==>
  var f : Frame;
  begin
    f := queue[0];
    f.crc_bad := true;
    Pop();
    faults := faults + 1;
    Receive(f);
  end;

rule "fabric duplicates a frame"
  queued > 0 & queue[0].kind = DATA & faults < FAULT_LIMIT & !InOrder()
  & !Expired(queue[0])
==>
  faults := faults + 1;
  Receive(queue[0]);
end;

rule "fabric delays a frame"
  queued > 0 & queue[0].kind = DATA & faults < FAULT_LIMIT & !late_valid
  & !InOrder()
==>
  late := queue[0];
  late_valid := true;
  Pop();
  faults := faults + 1;
end;

rule "fabric delivers the late frame"
  late_valid
==>
  var f : Frame;
  begin
    f := late;
    undefine late;
    late_valid := false;
    if !Expired(f) then
      Receive(f);
    end;
  end;

-- ---- Timer -----------------------------------------------------------------
-- E_D_TOV fires only once the initiator has sent the whole sequence and no
-- frame of it is in order in the fabric. A delayed frame arrives after it.
ruleset x : Slot do
  rule "E_D_TOV expires"
    ssb[x].valid & !x_aborting & !x_terminated
    & SentAllOf(ssb[x].truth) & !FramesQueuedOf(ssb[x].truth)
  ==>
    EndWithLoss(x, END_TIMEOUT);
  end;
end;

-- ---- Other exchanges -------------------------------------------------------
-- The per-login sequence counter or the free SSB list runs out because of
-- other exchanges of the port.
rule "shared sequence resources run out"
  !resources_short & x_open & !x_closed & !InitiatorDone()
==>
  resources_short := true;
end;

-- Another exchange takes from the free list an SSB that Discard Exchange
-- closed unread.
ruleset i : Slot do
  rule "another exchange takes an unread SSB"
    !UNREAD_ROWS_KEPT & unread[i].valid
  ==>
    undefine unread[i];
    unread[i].valid := false;
  end;
end;

rule "shared sequence resources return"
  resources_short
==>
  resources_short := false;
end;

-- ---- Host and login --------------------------------------------------------
rule "host aborts the exchange"
  x_open & !x_aborting & !x_terminated & !x_closed
==>
  Abort();
end;

rule "login removed"
  x_open & !x_terminated & !x_closed & !x_aborting
==>
  x_terminated := true;
  ClearSequences();
  EndExchangeReport();
end;

-- The host closes only after it has seen the exchange end. A held last
-- sequence has not been delivered yet, so that end is not visible.
rule "host closes the exchange"
  x_open & !x_closed
  & ((x_ended & !held_valid) | x_discarding | x_aborting | x_terminated)
==>
  for i : Slot do
    if ssb[i].valid & !x_discarding then
      EndWithLoss(i, END_DISCARD);
    end;
  end;
  ClearSequences();
  x_closed := true;
end;

-- ---- End of run ------------------------------------------------------------
function Quiet() : boolean;
begin
  return InitiatorDone() & queued = 0 & !late_valid;
end;

rule "run finished"
  Quiet() & (x_closed | !x_open)
==>
  faults := faults;
end;

invariant "every seen sequence is delivered or reported"
  (Quiet() & !ssb[0].valid & !ssb[1].valid & !held_valid)
  ->
  forall s : SeqIndex do
    (seen[s] & delivered[s] = NOT_DELIVERED & loss_reports[s] = 0 & limit_reports[s] = 0)
    -> (x_discarding | x_aborting | x_terminated)
  end;

invariant "every lost sequence is reported in continuously increasing mode"
  (Quiet() & mode = CONTINUOUS & !ssb[0].valid & !ssb[1].valid & !held_valid
   & !x_discarding & !x_aborting & !x_terminated)
  ->
  forall s : SeqIndex do
    forall t : SeqIndex do
      (s < t & seen[t] & !seen[s] & !covered[s]) -> false
    end
  end;

invariant "every opened sequence has its result"
  (Quiet() & !ssb[0].valid & !ssb[1].valid & !held_valid & !x_aborting & !x_terminated)
  ->
  forall s : SeqIndex do
    opened[s] -> delivered[s] != NOT_DELIVERED
  end;

invariant "the initiative passes exactly with an accepted end frame"
  initiative
  = exists i : FrameIndex do
      i + 1 = length_of[0] & written[0][i]
    end;

invariant "unread rows only in a discarding exchange"
  (unread[0].valid | unread[1].valid) -> (x_discarding & !ssb[0].valid & !ssb[1].valid);

invariant "open sequences within the limits"
  OpenCount() <= open_limit;

invariant "one open sequence in continuously increasing mode"
  (RULE_CI_START_ENDS & mode = CONTINUOUS) -> OpenCount() <= 1;

invariant "one held delivery, behind an open sequence"
  held_valid -> (policy = DISCARD_EXCHANGE & (ssb[0].valid | ssb[1].valid) & !x_discarding);

liveness "the exchange can always be closed"
  x_closed | !x_open;
