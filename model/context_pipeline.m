-- ============================================================================
-- context_pipeline.m : context pipeline, cycle by cycle
-- ============================================================================

-- ---- Sizes -----------------------------------------------------------------
const
  KEYS       : 2;
  EXCHANGES  : 2;
  SEQUENCES  : 2;
  OP_LIMIT   : 7;
  WAIT_LIMIT : 4;

-- ---- Plan options ----------------------------------------------------------
-- The planned stall of an opening header pass at L behind an unresolved
-- insert. The stage refresh makes it unnecessary, and the model passes with
-- either setting.
  OPEN_STALL : false;

-- ---- Fixes -----------------------------------------------------------------
-- Each switch selects a proposed rule. Setting one to false restores the
-- pipeline as first planned and its counterexample.
  FIX_STAGE_REFRESH     : true;
  FIX_POINTER_WITH_ROW  : true;
  FIX_HELD_TAG          : true;
  FIX_PROVISIONAL_APART : true;
  FIX_END_LOGIN_CHECK   : true;

-- A frame that starts a sequence while another is open (continuously
-- increasing mode) ends the open one, which it read, and parks the new
-- sequence's state in the ESB under the SSB index of the ended one. The next
-- frame of the new sequence writes its SSB row. Setting this false restores
-- the SSB write at the opening frame and its fourth context access.
  FIX_PARKED_OPEN       : true;

-- A header pass waits behind an end pass of its exchange that moves a
-- sequence pointer, and takes the plan of the frame before from its header
-- pass while that has not passed D. A header pass also waits behind the
-- second pass of a timer check of its exchange. Setting either false
-- restores a header pass that reads an SSB it does not use.
  FIX_WAIT_PLAN_AT_D    : true;
  FIX_WAIT_BEHIND_TIMER : true;

-- An ABTS that names no exchange carries its own login in the held
-- register, and its end pass drops it when that login went stale in its
-- window. Setting this false takes the login from the held row, which for
-- such an ABTS names no login, and writes it to the unsolicited ring.
  FIX_ABTS_OWN_LOGIN    : true;

-- A frame that starts a sequence while another is open ends the open one
-- (continuously increasing mode). Setting this false sends no such frame.
  RULE_CI_START_ENDS    : true;

type
  Key      : 0..KEYS-1;
  Index    : 0..EXCHANGES-1;
  SsbIndex : 0..SEQUENCES-1;
  Way      : 0..1;
  Gen      : 0..1;
  OpCount  : 0..OP_LIMIT;

  EsbState  : enum { E_FREE, E_OPEN, E_ENDED, E_ABORT, E_TERM };
  OpKind    : enum { HEADER, END_PASS, TIMER_FIRST, TIMER, POST, CLOSE, ABORT, RECLAIM };
  FrameKind : enum { F_OPEN, F_MIDDLE, F_END_SEQ, F_END_EXCH, F_NEW_SEQ, F_ABTS };
  Drop      : enum { D_CRC, D_NO_LOGIN, D_RX_ID, D_ABORTING, D_DISCARD };

  EsbRow : record
    state    : EsbState;
    key      : Key;
    gen      : Gen;
    buffer   : boolean;
    seq      : boolean;
    ssb      : SsbIndex;
    parked   : boolean;
    pcount   : 0..1;
    pactive  : boolean;
  end;

  SsbRow : record
    open     : boolean;
    owner    : Index;
    count    : 0..1;
    activity : boolean;
  end;

  TagEntry : record
    valid : boolean;
    key   : Key;
    index : Index;
    gen   : Gen;
  end;

  -- way 0 is the hashed set (one way), way 1 the overflow CAM
  TagRow : array [Way] of TagEntry;

  Op : record
    valid      : boolean;
    kind       : OpKind;
    frame      : FrameKind;
    key        : Key;
    index      : Index;
    ssb_index  : SsbIndex;
    instance   : boolean;
    crc_good   : boolean;
    has_esb    : boolean;
    esb        : EsbRow;
    has_ssb    : boolean;
    ssb        : SsbRow;
    has_tag    : boolean;
    tag        : TagRow;
    write_esb  : boolean;
    write_ssb  : boolean;
    write_tag  : boolean;
    reads      : 0..2;
  end;

var
  -- pipeline stages
  stage_l  : Op;
  stage_e  : Op;
  stage_s  : Op;
  stage_d  : Op;
  stage_w  : Op;

  -- RAMs and write buffers (one entry each)
  esb_ram   : array [Index] of EsbRow;
  ssb_ram   : array [SsbIndex] of SsbRow;
  tag_ram   : TagRow;
  esb_wb_valid : boolean;
  esb_wb_index : Index;
  esb_wb       : EsbRow;
  ssb_wb_valid : boolean;
  ssb_wb_index : SsbIndex;
  ssb_wb       : SsbRow;

  -- held register of the frame in its window
  held_valid    : boolean;
  held_dropped  : boolean;
  held_frame    : FrameKind;
  held_index    : Index;
  held_esb      : EsbRow;
  held_has_ssb  : boolean;
  held_ssb_new  : boolean;
  held_ssb_index : SsbIndex;
  held_ssb      : SsbRow;
  held_parked   : boolean;
  held_reads    : 0..2;
  held_opens    : boolean;
  held_way      : Way;
  held_old_valid : boolean;
  held_old_index : Index;
  held_tag      : TagRow;
  held_key      : Key;
  held_gen      : Gen;
  held_no_exchange : boolean;

  -- what happened to the held frame's exchange and login in its window
  window_stale  : boolean;
  window_closed : boolean;
  window_ended  : boolean;

  -- free lists (flops)
  esb_free : array [Index] of boolean;
  ssb_free : array [SsbIndex] of boolean;

  -- frame stream
  in_window    : boolean;

  -- timer check between its passes (one at a time)
  check_busy    : boolean;
  check_pending : boolean;
  check_ssb     : SsbIndex;
  check_owner   : Index;

  -- login liveness
  login_gen     : Gen;
  reclaim_due   : array [Index] of boolean;

  -- reference state, applied in issue order at stage D
  ref_esb  : array [Index] of EsbRow;
  ref_ssb  : array [SsbIndex] of SsbRow;
  ref_tag  : TagRow;
  ref_instance : array [Index] of boolean;
  abort_reported : array [Index] of boolean;
  issued   : OpCount;
  waited   : 0..WAIT_LIMIT + 1;

-- ---- Row helpers -----------------------------------------------------------
procedure ClearEsb(var row : EsbRow);
begin
  undefine row;
  row.state := E_FREE;
end;

procedure ClearSsb(var row : SsbRow);
begin
  undefine row;
  row.open := false;
end;

procedure ClearTagEntry(var entry : TagEntry);
begin
  undefine entry;
  entry.valid := false;
end;

procedure ClearOp(var op : Op);
begin
  undefine op;
  op.valid := false;
end;

function EsbEqual(a : EsbRow; b : EsbRow) : boolean;
begin
  if a.state != b.state then
    return false;
  end;
  if a.state = E_FREE then
    return true;
  end;
  if a.key != b.key | a.gen != b.gen | a.buffer != b.buffer | a.seq != b.seq then
    return false;
  end;
  if !a.seq then
    return true;
  end;
  if a.ssb != b.ssb | a.parked != b.parked then
    return false;
  end;
  return !a.parked | (a.pcount = b.pcount & a.pactive = b.pactive);
end;

-- Ends the sequence of an ESB row.
procedure EndSeq(var row : EsbRow);
begin
  row.seq := false;
  undefine row.ssb;
  row.parked := false;
  undefine row.pcount;
  undefine row.pactive;
end;

function SsbEqual(a : SsbRow; b : SsbRow) : boolean;
begin
  if a.open != b.open then
    return false;
  end;
  if !a.open then
    return true;
  end;
  return a.owner = b.owner & a.count = b.count & a.activity = b.activity;
end;

function TagEqual(a : TagRow; b : TagRow) : boolean;
begin
  for w : Way do
    if a[w].valid != b[w].valid then
      return false;
    end;
    if a[w].valid & (a[w].key != b[w].key | a[w].index != b[w].index
                     | a[w].gen != b[w].gen) then
      return false;
    end;
  end;
  return true;
end;

-- ---- Read network ----------------------------------------------------------
-- Newest first: held register, the write leaving W, the write buffer, RAM.
function ReadEsb(i : Index) : EsbRow;
begin
  if held_valid & !held_dropped & held_index = i then
    return held_esb;
  end;
  if stage_w.valid & stage_w.write_esb & stage_w.index = i then
    return stage_w.esb;
  end;
  if esb_wb_valid & esb_wb_index = i then
    return esb_wb;
  end;
  return esb_ram[i];
end;

function ReadSsb(j : SsbIndex) : SsbRow;
begin
  if held_valid & !held_dropped & held_has_ssb & held_ssb_index = j then
    return held_ssb;
  end;
  if stage_w.valid & stage_w.write_ssb & stage_w.ssb_index = j then
    return stage_w.ssb;
  end;
  if ssb_wb_valid & ssb_wb_index = j then
    return ssb_wb;
  end;
  return ssb_ram[j];
end;

function ReadTag() : TagRow;
var row : TagRow;
begin
  if FIX_HELD_TAG & held_valid & !held_dropped & held_opens then
    row := held_tag;
    if !FIX_PROVISIONAL_APART then
      row[held_way].valid := true;
      row[held_way].key   := held_key;
      row[held_way].index := held_index;
      row[held_way].gen   := held_gen;
    end;
    return row;
  end;
  if stage_w.valid & stage_w.write_tag then
    return stage_w.tag;
  end;
  return tag_ram;
end;

-- ---- Which rows an operation needs -----------------------------------------
function NeedsTag(op : Op) : boolean;
begin
  return (op.kind = HEADER & op.frame = F_OPEN) | op.kind = CLOSE
         | op.kind = RECLAIM | op.kind = END_PASS;
end;

function NeedsEsb(op : Op) : boolean;
begin
  return op.kind != END_PASS & op.kind != TIMER_FIRST & !(op.kind = HEADER & op.frame = F_OPEN);
end;

function NeedsSsb(op : Op) : boolean;
begin
  if op.kind = TIMER | op.kind = TIMER_FIRST then
    return true;
  end;
  if op.kind = HEADER then
    if op.frame = F_ABTS then
      return false;
    end;
  end;
  return (op.kind = HEADER | op.kind = CLOSE | op.kind = RECLAIM)
         & op.has_esb & op.esb.state != E_FREE & op.esb.seq & !op.esb.parked;
end;

function SsbOf(op : Op) : SsbIndex;
begin
  if op.kind = TIMER | op.kind = TIMER_FIRST then
    return op.ssb_index;
  end;
  return op.esb.ssb;
end;

-- Operands already read pick up the write leaving W in every stage up to D.
procedure Refresh(var op : Op);
begin
  if !op.valid | !stage_w.valid then
    return;
  end;
  if op.has_tag & stage_w.write_tag then
    op.tag := stage_w.tag;
  end;
  if op.has_esb & stage_w.write_esb & stage_w.index = op.index then
    op.esb := stage_w.esb;
  end;
  if op.has_ssb & stage_w.write_ssb & stage_w.ssb_index = op.ssb_index then
    op.ssb := stage_w.ssb;
  end;

  -- a changed SSB pointer comes with the row it points to
  if FIX_POINTER_WITH_ROW & NeedsSsb(op) & stage_w.write_ssb
     & stage_w.ssb_index = SsbOf(op)
     & (!op.has_ssb | op.ssb_index != SsbOf(op)) then
    op.ssb_index := SsbOf(op);
    op.ssb := stage_w.ssb;
    op.has_ssb := true;
  end;
end;

-- ---- Reference semantics ---------------------------------------------------
function FindKey(row : TagRow; k : Key) : 0..2;
begin
  for w : Way do
    if row[w].valid & row[w].key = k then
      return w;
    end;
  end;
  return 2;
end;

function FreeWay(row : TagRow) : 0..2;
begin
  for w : Way do
    if !row[w].valid then
      return w;
    end;
  end;
  return 2;
end;

function FreeEsb() : 0..EXCHANGES;
begin
  for i : Index do
    if esb_free[i] then
      return i;
    end;
  end;
  return EXCHANGES;
end;

function FreeSsb() : 0..SEQUENCES;
begin
  for j : SsbIndex do
    if ssb_free[j] then
      return j;
    end;
  end;
  return SEQUENCES;
end;

procedure DeleteTag(var row : TagRow; k : Key; i : Index);
var w : 0..2;
begin
  w := FindKey(row, k);
  if w != 2 then
    if row[w].index = i then
      ClearTagEntry(row[w]);
    end;
  end;
end;

-- Another operation on a held row updates the held copy as well.
procedure UpdateHeld(op : Op);
begin
  if !held_valid | held_dropped then
    return;
  end;
  if op.write_esb & held_index = op.index then
    held_esb := op.esb;
  end;
  if op.write_ssb & held_has_ssb & held_ssb_index = op.ssb_index then
    held_ssb := op.ssb;
  end;
  if FIX_HELD_TAG & op.write_tag & held_opens then
    held_tag := op.tag;
  end;
end;

-- The sequence of SSB j is parked in ESB i.
function ParkedAt(i : Index; j : SsbIndex) : boolean;
begin
  if ref_esb[i].state = E_FREE then
    return false;
  end;
  if !ref_esb[i].seq then
    return false;
  end;
  return ref_esb[i].ssb = j & ref_esb[i].parked;
end;

-- A frame of ESB i that reads or charges the sequence of SSB j is between its
-- header and end pass, which counts as activity of that sequence.
function InWindow(i : Index; j : SsbIndex) : boolean;
begin
  if !held_valid | held_dropped then
    return false;
  end;
  if held_has_ssb & held_ssb_index = j then
    return true;
  end;
  if held_opens | held_index != i | held_frame = F_ABTS then
    return false;
  end;
  if !held_esb.seq then
    return false;
  end;
  return held_esb.ssb = j;
end;

-- ---- Drop precedence at the end pass ---------------------------------------
-- The end pass drops a frame for the first reason found in the held row and
-- its login. The reference reason comes from what happened in the window.
function HeldDrop(good : boolean) : Drop;
begin
  if !good then
    return D_CRC;
  end;
  if held_gen != login_gen then
    return D_NO_LOGIN;
  end;
  if held_esb.state = E_FREE then
    return D_RX_ID;
  end;
  if held_esb.state = E_ABORT | held_esb.state = E_TERM then
    return D_ABORTING;
  end;
  return D_DISCARD;
end;

function WindowDrop(good : boolean) : Drop;
begin
  if !good then
    return D_CRC;
  end;
  if window_stale then
    return D_NO_LOGIN;
  end;
  if window_closed then
    return D_RX_ID;
  end;
  if window_ended then
    return D_ABORTING;
  end;
  return D_DISCARD;
end;

-- A close, abort or termination of the held frame's exchange.
procedure WindowEvent(i : Index; closed : boolean);
begin
  if held_valid & !held_dropped & !held_opens & held_index = i then
    if closed then
      window_closed := true;
    else
      window_ended := true;
    end;
  end;
end;

-- ---- Stage D ---------------------------------------------------------------
-- Checks the operands against the reference rows, then applies the
-- operation to the reference and forms the writes.
procedure Decide(var op : Op);
var
  w        : 0..2;
  expected : TagRow;
  i        : 0..EXCHANGES;
  j     : 0..SEQUENCES;
  live  : boolean;
  writes : 0..2;
begin
  writes := 0;
  -- data check
  if op.has_esb then
    assert EsbEqual(op.esb, ref_esb[op.index]) "stale ESB operand at decide";
  end;
  if NeedsSsb(op) then
    assert op.has_ssb & op.ssb_index = SsbOf(op) "SSB read from a stale pointer";
    assert SsbEqual(op.ssb, ref_ssb[op.ssb_index]) "stale SSB operand at decide";
  end;
  if op.has_tag & op.kind != END_PASS then
    assert TagEqual(op.tag, ref_tag) "stale tag set operand at decide";
  end;

  op.write_esb := false;
  op.write_ssb := false;
  op.write_tag := false;

  switch op.kind

  -- ---- header pass: provisional, writes nothing
  case HEADER:
    held_valid   := true;
    held_dropped := true;
    held_frame   := op.frame;
    held_opens   := false;
    held_has_ssb := false;
    held_ssb_new := false;
    held_old_valid := false;
    undefine held_old_index;
    undefine held_index;
    undefine held_esb;
    undefine held_ssb_index;
    undefine held_ssb;
    held_parked := false;
    held_reads  := op.reads;
    held_no_exchange := false;
    window_stale  := false;
    window_closed := false;
    window_ended  := false;
    undefine held_way;
    undefine held_tag;
    if op.frame = F_OPEN then
      w := FindKey(ref_tag, op.key);
      live := false;
      if w != 2 then
        live := ref_tag[w].gen = login_gen;
      end;
      if !live then
        if w = 2 then
          w := FreeWay(ref_tag);
        else
          held_old_valid := true;
          held_old_index := ref_tag[w].index;
        end;
        i := FreeEsb();
        j := FreeSsb();
        if w != 2 & i != EXCHANGES & j != SEQUENCES then
          esb_free[i] := false;
          ssb_free[j] := false;
          held_dropped   := false;
          held_opens     := true;
          held_index     := i;
          held_way       := w;
          held_tag       := ref_tag;
          held_key       := op.key;
          held_gen       := login_gen;
          held_esb       := ref_esb[i];
          held_has_ssb   := true;
          held_ssb_new   := true;
          held_ssb_index := j;
          held_ssb       := ref_ssb[j];
        end;
      end;
    elsif op.frame = F_ABTS then
      -- an ABTS keeps its own login; the row is held only when it is the
      -- exchange's, so that no other row is forwarded
      held_index := op.index;
      held_key   := op.key;
      held_gen   := login_gen;
      if (op.esb.state = E_OPEN | op.esb.state = E_ENDED)
         & op.esb.key = op.key & op.esb.gen = login_gen then
        held_dropped := false;
        held_esb     := op.esb;
      else
        held_no_exchange := true;
      end;
    else
      if op.esb.state = E_OPEN & op.esb.key = op.key & op.esb.gen = login_gen then
        held_dropped := false;
        held_index   := op.index;
        held_key     := op.key;
        held_gen     := login_gen;
        held_esb     := op.esb;
        if op.esb.seq & op.esb.parked then
          held_parked    := true;
          held_ssb_index := op.esb.ssb;
        elsif op.esb.seq then
          held_has_ssb   := true;
          held_ssb_index := op.ssb_index;
          held_ssb       := op.ssb;
        elsif op.frame = F_MIDDLE | op.frame = F_NEW_SEQ then
          j := FreeSsb();
          if j != SEQUENCES then
            ssb_free[j]    := false;
            held_has_ssb   := true;
            held_ssb_new   := true;
            held_ssb_index := j;
            held_ssb       := ref_ssb[j];
          else
            held_dropped := true;
          end;
        end;
      end;
    end;

  -- ---- end pass: commits from the held copy
  case END_PASS:
    assert held_valid "end pass without its header pass";
    if held_no_exchange then
      if FIX_ABTS_OWN_LOGIN then
        live := op.crc_good & held_gen = login_gen;
      else
        live := op.crc_good;
      end;
      if live then
        assert !window_stale "ABTS of a stale login written to the unsolicited ring";
      end;
    end;
    if !held_dropped then
      op.index := held_index;
      op.esb   := held_esb;
      assert EsbEqual(held_esb, ref_esb[held_index]) "held ESB copy lost an update";
      if held_parked then
        op.ssb_index := held_ssb_index;
      end;
      if held_has_ssb then
        op.ssb_index := held_ssb_index;
        op.ssb       := held_ssb;
        assert SsbEqual(held_ssb, ref_ssb[held_ssb_index]) "held SSB copy lost an update";
      end;
      if held_opens then
        live := op.crc_good & (held_gen = login_gen | !FIX_END_LOGIN_CHECK);
      elsif held_frame = F_ABTS then
        live := op.crc_good & held_gen = login_gen
                & (held_esb.state = E_OPEN | held_esb.state = E_ENDED);
      elsif !op.crc_good | held_esb.state != E_OPEN | held_esb.gen != login_gen then
        live := false;
      elsif held_has_ssb & !held_ssb_new & !held_ssb.open then
        -- sequence timed out in the window
        live := false;
      elsif held_parked & !held_esb.seq then
        live := false;
      else
        live := true;
      end;

      if !held_opens & !live then
        if HeldDrop(op.crc_good) != D_DISCARD | WindowDrop(op.crc_good) != D_DISCARD then
          assert HeldDrop(op.crc_good) = WindowDrop(op.crc_good)
                 "end pass drop reason breaks the drop precedence";
        end;
      end;

      if held_opens then
        if live then
          assert held_gen = login_gen "frame of a removed login opened an exchange";
          expected := ref_tag;
          expected[held_way].valid := true;
          expected[held_way].key   := held_key;
          expected[held_way].index := held_index;
          expected[held_way].gen   := held_gen;
          op.tag := held_tag;
          op.tag[held_way] := expected[held_way];
          assert TagEqual(op.tag, expected) "held tag row lost an update";
          ref_tag := expected;
          ref_esb[held_index].state  := E_OPEN;
          ref_esb[held_index].key    := held_key;
          ref_esb[held_index].gen    := held_gen;
          ref_esb[held_index].buffer := false;
          ref_esb[held_index].seq    := true;
          ref_esb[held_index].ssb    := held_ssb_index;
          ref_esb[held_index].parked := false;
          ref_ssb[held_ssb_index].open     := true;
          ref_ssb[held_ssb_index].owner    := held_index;
          ref_ssb[held_ssb_index].count    := 1;
          ref_ssb[held_ssb_index].activity := true;
          if held_old_valid then
            reclaim_due[held_old_index] := true;
          end;
          ref_instance[held_index] := !ref_instance[held_index];
          op.write_esb := true;
          op.write_ssb := true;
          op.write_tag := true;
          -- login read, ESB write, SSB write
          assert held_reads + 3 <= 3 "frame made more than three context accesses";
        else
          esb_free[held_index] := true;
          ssb_free[held_ssb_index] := true;
        end;
      elsif held_frame = F_ABTS then
        if live then
          ref_esb[held_index].state := E_ABORT;
          op.write_esb := true;
        end;
      else
        if live then
          assert !abort_reported[held_index] "frame committed after its abort was reported";
          if held_ssb_new then
            ref_ssb[held_ssb_index].open     := true;
            ref_ssb[held_ssb_index].owner    := held_index;
            ref_ssb[held_ssb_index].count    := 1;
            ref_ssb[held_ssb_index].activity := true;
            ref_esb[held_index].seq    := true;
            ref_esb[held_index].ssb    := held_ssb_index;
            ref_esb[held_index].parked := false;
            op.write_esb := true;
            op.write_ssb := true;
            writes := 2;
          elsif held_frame = F_NEW_SEQ & (held_has_ssb | held_parked) then
            -- the open sequence ends with its loss, and the new one is
            -- parked under its SSB index, whose row still names this ESB
            if FIX_PARKED_OPEN then
              writes := 1;
            else
              writes := 2;
            end;
            ref_esb[held_index].parked  := true;
            ref_esb[held_index].pcount  := 1;
            ref_esb[held_index].pactive := true;
            op.write_esb := true;
          elsif held_parked then
            switch held_frame
            case F_MIDDLE:
              -- the parked state moves into the SSB row
              ref_ssb[held_ssb_index].open     := true;
              ref_ssb[held_ssb_index].owner    := held_index;
              ref_ssb[held_ssb_index].count    := 1 - ref_esb[held_index].pcount;
              ref_ssb[held_ssb_index].activity := true;
              ref_esb[held_index].parked := false;
              undefine ref_esb[held_index].pcount;
              undefine ref_esb[held_index].pactive;
              op.write_esb := true;
              op.write_ssb := true;
              writes := 2;
            else
              -- the model clears a freed row, which the design leaves alone
              ClearSsb(ref_ssb[held_ssb_index]);
              ssb_free[held_ssb_index] := true;
              EndSeq(ref_esb[held_index]);
              op.write_ssb := true;
              op.write_esb := true;
              writes := 1;
            end;
          elsif held_has_ssb then
            switch held_frame
            case F_MIDDLE:
              ref_ssb[held_ssb_index].count    := 1 - ref_ssb[held_ssb_index].count;
              ref_ssb[held_ssb_index].activity := true;
              op.write_ssb := true;
              writes := 1;
            else
              ClearSsb(ref_ssb[held_ssb_index]);
              ssb_free[held_ssb_index] := true;
              EndSeq(ref_esb[held_index]);
              op.write_ssb := true;
              op.write_esb := true;
              writes := 1;
            end;
          end;
          if held_frame = F_END_EXCH then
            assert TagEqual(op.tag, ref_tag) "stale tag set operand at decide";
            ref_esb[held_index].state := E_ENDED;
            DeleteTag(ref_tag, ref_esb[held_index].key, held_index);
            op.tag := ref_tag;
            if !op.write_esb then
              writes := writes + 1;
            end;
            op.write_esb := true;
            op.write_tag := true;
          end;
          assert held_reads + writes <= 3 "frame made more than three context accesses";
        elsif held_ssb_new then
          ssb_free[held_ssb_index] := true;
        end;
      end;
      op.esb := ref_esb[held_index];
      if held_has_ssb | held_parked then
        op.ssb := ref_ssb[held_ssb_index];
      end;
    end;
    held_valid := false;
    held_parked := false;
    undefine held_reads;
    held_dropped := false;
    undefine held_frame;
    undefine held_index;
    undefine held_esb;
    held_has_ssb := false;
    held_ssb_new := false;
    undefine held_ssb_index;
    undefine held_ssb;
    held_opens := false;
    undefine held_way;
    held_old_valid := false;
    undefine held_old_index;
    undefine held_tag;
    undefine held_key;
    undefine held_gen;
    held_no_exchange := false;
    window_stale  := false;
    window_closed := false;
    window_ended  := false;

  -- ---- timer check, first pass: the owner of an open SSB
  case TIMER_FIRST:
    if op.ssb.open then
      check_pending := true;
      check_owner   := op.ssb.owner;
    else
      check_busy := false;
      undefine check_ssb;
    end;

  -- ---- timer check, second pass
  case TIMER:
    if ParkedAt(op.index, op.ssb_index) then
      -- the state of a parked sequence is in its ESB
      if ref_esb[op.index].pactive | InWindow(op.index, op.ssb_index) then
        ref_esb[op.index].pactive := false;
      else
        ClearSsb(ref_ssb[op.ssb_index]);
        ssb_free[op.ssb_index] := true;
        EndSeq(ref_esb[op.index]);
        op.write_ssb := true;
      end;
      op.write_esb := true;
    elsif ref_ssb[op.ssb_index].open & ref_ssb[op.ssb_index].owner = op.index then
      if ref_ssb[op.ssb_index].activity | InWindow(op.index, op.ssb_index) then
        ref_ssb[op.ssb_index].activity := false;
      else
        ClearSsb(ref_ssb[op.ssb_index]);
        ssb_free[op.ssb_index] := true;
        if ref_esb[op.index].state != E_FREE then
          if ref_esb[op.index].seq then
            if ref_esb[op.index].ssb = op.ssb_index then
              EndSeq(ref_esb[op.index]);
              op.write_esb := true;
            end;
          end;
        end;
      end;
      op.write_ssb := true;
    end;

  -- ---- host post buffer
  case POST:
    if ref_esb[op.index].state = E_OPEN & ref_esb[op.index].key = op.key then
      assert ref_instance[op.index] = op.instance "command acts on a reused index";
      ref_esb[op.index].buffer := true;
      op.write_esb := true;
    end;

  -- ---- host close
  case CLOSE:
    if (ref_esb[op.index].state = E_ENDED | ref_esb[op.index].state = E_ABORT
        | ref_esb[op.index].state = E_TERM)
       & ref_esb[op.index].key = op.key then
      assert ref_instance[op.index] = op.instance "command acts on a reused index";
      WindowEvent(op.index, true);
      if ref_esb[op.index].seq then
        op.ssb_index := ref_esb[op.index].ssb;
        ClearSsb(ref_ssb[op.ssb_index]);
        ssb_free[op.ssb_index] := true;
        op.write_ssb := true;
      end;
      DeleteTag(ref_tag, op.key, op.index);
      ClearEsb(ref_esb[op.index]);
      esb_free[op.index] := true;
      abort_reported[op.index] := false;
      op.write_esb := true;
      op.write_tag := true;
    end;

  -- ---- ABTS or host abort
  case ABORT:
    if (ref_esb[op.index].state = E_OPEN | ref_esb[op.index].state = E_ENDED)
       & ref_esb[op.index].key = op.key then
      WindowEvent(op.index, false);
      ref_esb[op.index].state := E_ABORT;
      op.write_esb := true;
    end;

  -- ---- reclaim after login removal
  case RECLAIM:
    if (ref_esb[op.index].state = E_OPEN | ref_esb[op.index].state = E_ENDED
        | ref_esb[op.index].state = E_ABORT)
       & ref_esb[op.index].gen != login_gen then
      WindowEvent(op.index, false);
      if ref_esb[op.index].seq then
        op.ssb_index := ref_esb[op.index].ssb;
        ClearSsb(ref_ssb[op.ssb_index]);
        ssb_free[op.ssb_index] := true;
        op.write_ssb := true;
        EndSeq(ref_esb[op.index]);
      end;
      DeleteTag(ref_tag, ref_esb[op.index].key, op.index);
      ref_esb[op.index].state := E_TERM;
      op.write_esb := true;
      op.write_tag := true;
    end;
    reclaim_due[op.index] := false;
  end;

  if op.kind != END_PASS & op.kind != HEADER then
    if op.write_esb then
      op.esb := ref_esb[op.index];
    end;
    if op.write_ssb then
      op.ssb := ref_ssb[op.ssb_index];
    end;
    if op.write_tag then
      op.tag := ref_tag;
    end;
    UpdateHeld(op);
  end;
end;

-- ---- Clock -----------------------------------------------------------------
-- One cycle: L, E and S read the state at the start of the cycle, the write
-- in W moves to the write buffers, D decides, and a write buffer drains when
-- its RAM port has no read.
function WriteStall() : boolean;
begin
  return stage_w.valid & ((stage_w.write_esb & esb_wb_valid)
                          | (stage_w.write_ssb & ssb_wb_valid));
end;

function OpenStall() : boolean;
begin
  return OPEN_STALL & stage_l.valid & stage_l.kind = HEADER & stage_l.frame = F_OPEN
         & held_valid & held_opens;
end;

procedure DrainEsb();
begin
  esb_ram[esb_wb_index] := esb_wb;
  esb_wb_valid := false;
  undefine esb_wb_index;
  undefine esb_wb;
end;

procedure DrainSsb();
begin
  ssb_ram[ssb_wb_index] := ssb_wb;
  ssb_wb_valid := false;
  undefine ssb_wb_index;
  undefine ssb_wb;
end;

procedure Cycle(incoming : Op);
var
  esb_port_busy : boolean;
  ssb_port_busy : boolean;
  stall_l       : boolean;
begin
  if WriteStall() | OpenStall() then
    if waited <= WAIT_LIMIT then
      waited := waited + 1;
    end;
  else
    waited := 0;
  end;

  -- a full write buffer holds every stage and drains
  if WriteStall() then
    if esb_wb_valid then
      DrainEsb();
    end;
    if ssb_wb_valid then
      DrainSsb();
    end;
    return;
  end;

  esb_port_busy := false;
  ssb_port_busy := false;
  stall_l := OpenStall();

  if FIX_STAGE_REFRESH then
    Refresh(stage_e);
    Refresh(stage_s);
    Refresh(stage_d);
  end;

  -- reads
  if stage_l.valid & NeedsTag(stage_l) & !stall_l then
    stage_l.tag := ReadTag();
    stage_l.has_tag := true;
  end;
  if stage_e.valid & NeedsEsb(stage_e) then
    stage_e.esb := ReadEsb(stage_e.index);
    stage_e.has_esb := true;
    esb_port_busy := true;
    if stage_e.kind = HEADER then
      stage_e.reads := stage_e.reads + 1;
    end;
  end;
  if stage_s.valid & NeedsSsb(stage_s) then
    stage_s.ssb_index := SsbOf(stage_s);
    stage_s.ssb := ReadSsb(stage_s.ssb_index);
    stage_s.has_ssb := true;
    ssb_port_busy := true;
    if stage_s.kind = HEADER then
      stage_s.reads := stage_s.reads + 1;
    end;
  end;

  -- W retires into the write buffers and the tag RAM
  if stage_w.valid then
    if stage_w.write_esb then
      esb_wb_valid := true;
      esb_wb_index := stage_w.index;
      esb_wb       := stage_w.esb;
    end;
    if stage_w.write_ssb then
      ssb_wb_valid := true;
      ssb_wb_index := stage_w.ssb_index;
      ssb_wb       := stage_w.ssb;
    end;
    if stage_w.write_tag then
      tag_ram := stage_w.tag;
    end;
  end;

  -- D
  if stage_d.valid then
    Decide(stage_d);
  end;

  -- shift
  stage_w := stage_d;
  stage_d := stage_s;
  stage_s := stage_e;
  if stall_l then
    ClearOp(stage_e);
  else
    stage_e := stage_l;
    stage_l := incoming;
  end;

  -- write buffers drain on a free port
  if esb_wb_valid & !esb_port_busy then
    DrainEsb();
  end;
  if ssb_wb_valid & !ssb_port_busy then
    DrainSsb();
  end;
end;

-- ---- Operation sources -----------------------------------------------------
function NewOp(kind : OpKind) : Op;
var op : Op;
begin
  undefine op;
  op.valid     := true;
  op.kind      := kind;
  op.has_esb   := false;
  op.has_ssb   := false;
  op.has_tag   := false;
  op.write_esb := false;
  op.write_ssb := false;
  op.write_tag := false;
  if kind = HEADER then
    op.reads := 0;
  end;
  return op;
end;

-- The header pass of a frame of ESB i, not yet past D, whose end pass will
-- move the sequence pointer. A frame that opens a sequence is known by the
-- ESB row it read.
function HeaderMoves(op : Op; i : Index) : boolean;
begin
  if !op.valid | op.kind != HEADER | op.frame = F_OPEN | op.frame = F_ABTS then
    return false;
  end;
  if op.index != i then
    return false;
  end;
  if op.frame = F_MIDDLE then
    if !op.has_esb then
      return true;
    end;
    if op.esb.state = E_FREE then
      return false;
    end;
    return !op.esb.seq;
  end;
  return true;
end;

-- A header pass waits while the end pass of the frame before it, which moves
-- the sequence pointer of the same exchange, is still ahead of D, so that its
-- SSB read follows the pointer it will find at D. The plan of the frame
-- before is taken from its header pass while that is still in the pipeline.
function EndPassMoves(i : Index) : boolean;
var ahead : boolean;
begin
  ahead := (stage_l.valid & stage_l.kind = END_PASS)
           | (stage_e.valid & stage_e.kind = END_PASS)
           | (stage_s.valid & stage_s.kind = END_PASS);
  if !ahead then
    return false;
  end;
  if FIX_WAIT_PLAN_AT_D
     & (HeaderMoves(stage_e, i) | HeaderMoves(stage_s, i) | HeaderMoves(stage_d, i)) then
    return true;
  end;
  if !held_valid | held_dropped then
    return false;
  end;
  if held_index != i then
    return false;
  end;
  return held_ssb_new | held_frame = F_END_SEQ | held_frame = F_END_EXCH
         | held_frame = F_NEW_SEQ;
end;

-- A header pass waits while the second pass of a timer check of its exchange
-- is ahead of D, because a timeout there moves the sequence pointer.
function TimerAhead(i : Index) : boolean;
begin
  if !FIX_WAIT_BEHIND_TIMER then
    return false;
  end;
  if stage_l.valid & stage_l.kind = TIMER then
    if stage_l.index = i then
      return true;
    end;
  end;
  if stage_e.valid & stage_e.kind = TIMER then
    if stage_e.index = i then
      return true;
    end;
  end;
  if stage_s.valid & stage_s.kind = TIMER then
    if stage_s.index = i then
      return true;
    end;
  end;
  return false;
end;

function CanIssue() : boolean;
begin
  return issued < OP_LIMIT & !WriteStall() & !OpenStall();
end;

procedure Issue(op : Op);
begin
  if issued < OP_LIMIT then
    issued := issued + 1;
  end;
  Cycle(op);
end;

function PipelineEmpty() : boolean;
begin
  return !stage_l.valid & !stage_e.valid & !stage_s.valid & !stage_d.valid
         & !stage_w.valid & !esb_wb_valid & !ssb_wb_valid;
end;

-- ---- Start -----------------------------------------------------------------
startstate "reset"
  ClearOp(stage_l);
  ClearOp(stage_e);
  ClearOp(stage_s);
  ClearOp(stage_d);
  ClearOp(stage_w);
  for i : Index do
    ClearEsb(esb_ram[i]);
    ClearEsb(ref_esb[i]);
    esb_free[i] := true;
    reclaim_due[i] := false;
    ref_instance[i] := false;
    abort_reported[i] := false;
  end;
  for j : SsbIndex do
    ClearSsb(ssb_ram[j]);
    ClearSsb(ref_ssb[j]);
    ssb_free[j] := true;
  end;
  for w : Way do
    ClearTagEntry(tag_ram[w]);
    ClearTagEntry(ref_tag[w]);
  end;
  esb_wb_valid := false;
  undefine esb_wb_index;
  undefine esb_wb;
  ssb_wb_valid := false;
  undefine ssb_wb_index;
  undefine ssb_wb;
  held_valid := false;
  held_dropped := false;
  undefine held_frame;
  undefine held_index;
  undefine held_esb;
  held_has_ssb := false;
  held_ssb_new := false;
  undefine held_ssb_index;
  undefine held_ssb;
  held_parked := false;
  undefine held_reads;
  held_opens := false;
  undefine held_way;
  held_old_valid := false;
  undefine held_old_index;
  undefine held_tag;
  undefine held_key;
  undefine held_gen;
  held_no_exchange := false;
  window_stale  := false;
  window_closed := false;
  window_ended  := false;
  in_window := false;
  check_busy := false;
  check_pending := false;
  undefine check_ssb;
  undefine check_owner;
  login_gen := 0;
  issued := 0;
  waited := 0;
end;

-- ---- Cycle rules -----------------------------------------------------------
rule "idle cycle"
  !PipelineEmpty()
==>
  var op : Op;
  begin
    ClearOp(op);
    Cycle(op);
  end;

-- frame header pass
ruleset k : Key do
  rule "header pass, first frame of an exchange"
    CanIssue() & !in_window
  ==>
    var op : Op;
    begin
      op := NewOp(HEADER);
      op.frame := F_OPEN;
      op.key   := k;
      in_window    := true;
      Issue(op);
    end;
end;

ruleset i : Index; f : FrameKind do
  rule "header pass, frame of an open exchange"
    CanIssue() & !in_window & f != F_OPEN & ref_esb[i].state != E_FREE
    & (RULE_CI_START_ENDS | f != F_NEW_SEQ) & f != F_ABTS
    & !EndPassMoves(i) & !TimerAhead(i)
  ==>
    var op : Op;
    begin
      op := NewOp(HEADER);
      op.frame := f;
      op.index := i;
      op.key   := ref_esb[i].key;
      in_window    := true;
      Issue(op);
    end;
end;

-- An ABTS names the exchange at its RX_ID, or names none when that index
-- holds no exchange that an ABTS can abort.
ruleset i : Index do
  rule "header pass, ABTS"
    CanIssue() & !in_window & !EndPassMoves(i) & !TimerAhead(i)
  ==>
    var op : Op;
    begin
      op := NewOp(HEADER);
      op.frame := F_ABTS;
      op.index := i;
      if ref_esb[i].state = E_OPEN | ref_esb[i].state = E_ENDED then
        op.key := ref_esb[i].key;
      else
        op.key := 0;
      end;
      in_window := true;
      Issue(op);
    end;
end;

ruleset good : boolean do
  rule "end pass"
    in_window & !WriteStall() & !OpenStall()
  ==>
    var op : Op;
    begin
      op := NewOp(END_PASS);
      op.crc_good := good;
      in_window := false;
                  Issue(op);
    end;
end;

-- timer check: the first pass reads the SSB for its owner, the second pass
-- reads ESB and SSB and decides
ruleset j : SsbIndex do
  rule "timer check, first pass"
    CanIssue() & !check_busy & ref_ssb[j].open
  ==>
    var op : Op;
    begin
      op := NewOp(TIMER_FIRST);
      op.ssb_index := j;
      check_busy := true;
      check_ssb  := j;
      Issue(op);
    end;
end;

rule "timer check, second pass"
  CanIssue() & check_pending
==>
  var op : Op;
  begin
    op := NewOp(TIMER);
    op.ssb_index := check_ssb;
    op.index := check_owner;
    check_pending := false;
    check_busy := false;
    undefine check_ssb;
    undefine check_owner;
    Issue(op);
  end;

ruleset i : Index do
  rule "host post buffer"
    CanIssue() & ref_esb[i].state = E_OPEN
  ==>
    var op : Op;
    begin
      op := NewOp(POST);
      op.index := i;
      op.key := ref_esb[i].key;
      op.instance := ref_instance[i];
      Issue(op);
    end;

  rule "host close"
    CanIssue() & (ref_esb[i].state = E_ENDED | ref_esb[i].state = E_ABORT
                  | ref_esb[i].state = E_TERM)
  ==>
    var op : Op;
    begin
      op := NewOp(CLOSE);
      op.index := i;
      op.key := ref_esb[i].key;
      op.instance := ref_instance[i];
      Issue(op);
    end;

  rule "host abort"
    CanIssue() & (ref_esb[i].state = E_OPEN | ref_esb[i].state = E_ENDED)
  ==>
    var op : Op;
    begin
      op := NewOp(ABORT);
      op.index := i;
      op.key := ref_esb[i].key;
      Issue(op);
    end;

  rule "reclaim"
    CanIssue() & reclaim_due[i]
  ==>
    var op : Op;
    begin
      op := NewOp(RECLAIM);
      op.index := i;
      Issue(op);
    end;

  -- the abort unit reports once no accepted frame of the exchange is in flight
  rule "abort reported"
    ref_esb[i].state = E_ABORT & !abort_reported[i]
    & !(held_valid & !held_dropped & held_index = i)
  ==>
    abort_reported[i] := true;
  end;
end;

-- The login generation does not come round again within a frame's window.
rule "login removed"
  !(held_valid & window_stale)
  & forall i : Index do
    ref_esb[i].state = E_FREE | ref_esb[i].state = E_TERM
    | ref_esb[i].gen = login_gen
  end
  & exists i : Index do ref_esb[i].state != E_FREE & ref_esb[i].state != E_TERM end
==>
  if held_valid & (!held_dropped | held_no_exchange) then
    window_stale := true;
  end;
  login_gen := 1 - login_gen;
  for i : Index do
    if ref_esb[i].state != E_FREE & ref_esb[i].state != E_TERM then
      reclaim_due[i] := true;
    end;
  end;
end;

rule "run finished"
  PipelineEmpty() & !in_window & (issued = OP_LIMIT)
==>
  issued := issued;
end;

-- ---- Ownership -------------------------------------------------------------
invariant "no ESB index held twice"
  forall w : Way do
    forall v : Way do
      (w != v & ref_tag[w].valid & ref_tag[v].valid) -> ref_tag[w].index != ref_tag[v].index
    end
  end;

invariant "a tag never points at a free index"
  forall w : Way do
    ref_tag[w].valid -> (!esb_free[ref_tag[w].index] & ref_esb[ref_tag[w].index].state != E_FREE
                         | (held_valid & held_opens & held_index = ref_tag[w].index))
  end;

invariant "free ESB index is not in use"
  forall i : Index do
    esb_free[i] -> ref_esb[i].state = E_FREE
  end;

invariant "SSB owned by exactly its exchange"
  forall i : Index do
    (ref_esb[i].state != E_FREE & ref_esb[i].seq)
    -> (ref_ssb[ref_esb[i].ssb].open & ref_ssb[ref_esb[i].ssb].owner = i
        & !ssb_free[ref_esb[i].ssb])
  end;

invariant "no SSB held by two exchanges"
  forall i : Index do
    forall h : Index do
      (i != h & ref_esb[i].state != E_FREE & ref_esb[h].state != E_FREE
       & ref_esb[i].seq & ref_esb[h].seq) -> ref_esb[i].ssb != ref_esb[h].ssb
    end
  end;

invariant "free SSB is not in use"
  forall j : SsbIndex do
    ssb_free[j] -> !ref_ssb[j].open
  end;

invariant "RAMs match the reference when the pipeline is empty"
  PipelineEmpty() ->
  ((forall i : Index do EsbEqual(esb_ram[i], ref_esb[i]) end)
   & (forall j : SsbIndex do SsbEqual(ssb_ram[j], ref_ssb[j]) end)
   & TagEqual(tag_ram, ref_tag));

invariant "no stage waits without bound"
  waited <= WAIT_LIMIT;
