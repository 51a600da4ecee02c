-- ============================================================================
-- kd_pipe.m
-- Cycle model of one slice pipeline
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes and rule switches
-- ----------------------------------------------------------------------------

const
  BYTES       : 2;
  TARGETS     : 2;
  STAGES      : 6;
  INGRESS     : 2;
  CORE_OPS    : 3;
  ACQUIRES    : 2;
  OTHER_LOADS : 1;
  HOST_WRITES : 1;
  EPOCHS      : 4;
  SEQS        : 4;
  MAX_VALUE   : CORE_OPS + HOST_WRITES;

  GUARD_CLOSES : 1;

  -- Corrected rules (true) or the earlier rules that fail (false).
  FIX_LOAD_HOLDS_SET       : true;
  FIX_FILL_SAMPLES_P4      : true;
  FIX_STAMP_AT_P3          : true;
  FIX_CLEAR_AT_P4          : true;
  FIX_CLEAR_SHADOW         : true;
  FIX_ANSWER_AFTER_ADVANCE : true;

  P0 : 0;
  P1 : 1;
  P2 : 2;
  P3 : 3;
  P4 : 4;
  D0 : 5;

type
  ByteId   : 0..BYTES-1;
  StageId  : 0..STAGES-1;
  TargetId : 0..TARGETS-1;
  Value    : 0..MAX_VALUE;
  Epoch    : 0..EPOCHS-1;
  Seq      : 0..SEQS-1;
  Scope    : enum { DEV, SYS };
  OpKind   : enum { LOAD, STORE, FILL, WRITEBACK, ACQ, ADV };
  Action   : enum { A_NONE, A_HIT, A_STORE, A_ALLOC, A_JOIN, A_FILL, A_WB, A_REPLAY,
                    A_CLEAR, A_ADVANCE, A_PARK };
  Data     : array [ByteId] of Value;
  Mask     : array [ByteId] of boolean;

  Op : record
    kind    : OpKind;
    scope   : Scope;
    byte    : ByteId;
    seq     : Seq;
    core    : boolean;
    -- a system load of another core, which never acquires
    other   : boolean;
    -- joined a list whose read was issued before the last clear
    refetch : boolean;
    -- acquire floor of a system load, or for an acquire the values
    -- published when it was accepted
    floor   : Data;
    -- sampled in P1
    tag_hit : boolean;
    busy    : boolean;
    current : boolean;
    wb_hit  : boolean;
    -- decided in P3
    action  : Action;
  end;

  Stage : record
    valid : boolean;
    op    : Op;
  end;

var
  pipe      : array [StageId] of Stage;
  ingress   : array [0..INGRESS-1] of Op;
  ingress_n : 0..INGRESS;
  head_sent : 0..INGRESS;

  -- tags and data of the one line
  V    : boolean;
  F    : boolean;
  S    : boolean;
  D    : boolean;
  J    : boolean;
  E    : Epoch;
  mask : Mask;
  data : Data;

  -- MSHR
  m_busy    : boolean;
  m_issued  : boolean;
  m_read    : boolean;
  m_ready   : boolean;
  m_current : boolean;
  m_merge   : Mask;
  m_fill    : Data;
  m_tgt     : array [TargetId] of Op;
  m_count   : 0..TARGETS;
  m_served  : boolean;

  -- write-back buffer, journal and memory
  wb_busy   : boolean;
  wb_data   : Data;
  wb_strobe : Mask;
  journal_n : 0..1;
  overflow  : boolean;
  epoch     : Epoch;
  mem       : Data;

  -- kd_epoch: stamp flag, parked acquire, delayed advance and a guard that
  -- may close at any time and opens when a scrub pass ends
  stamp        : boolean;
  parked       : boolean;
  parked_floor : Data;
  -- the current clear leaves kd_epoch from a flop one cycle after the
  -- acquire or delayed advance passes P3, and so does a parked answer
  clear_q      : boolean;
  answer_q     : boolean;
  adv_busy     : boolean;
  guard_closed : boolean;
  closes_left  : 0..GUARD_CLOSES;

  -- ghost state
  ver        : Data;
  dirty_ver  : Data;
  own_floor  : Data;
  stored     : Mask;
  acq_floor  : Data;
  pub_sys    : Data;
  issued_seq : Seq;
  done_seq   : Seq;
  core_left  : 0..CORE_OPS;
  acq_left   : 0..ACQUIRES;
  acq_out    : boolean;
  loads_out  : 0..CORE_OPS;
  other_left : 0..OTHER_LOADS;
  host_left  : 0..HOST_WRITES;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function Fresh(s: Scope; e: Epoch): boolean;
begin
  return (!S & s != SYS) | (S & E = e);
end;

-- A load before P4 has not yet decided whether it misses, so it may write.
-- Acquires and the delayed advance write no set.
function WritesSet(st: StageId): boolean;
begin
  if !pipe[st].valid then
    return false;
  endif;
  if pipe[st].op.kind = ACQ | pipe[st].op.kind = ADV then
    return false;
  endif;
  if pipe[st].op.kind != LOAD then
    return true;
  endif;
  if !FIX_LOAD_HOLDS_SET then
    return false;
  endif;
  if st <= P3 then
    return true;
  endif;
  return pipe[st].op.action = A_ALLOC | pipe[st].op.action = A_JOIN;
end;

procedure Perform(o: Op);
begin
  if !o.other then
    assert o.seq = (done_seq + 1) % SEQS "same-address order per source";
    done_seq := o.seq;
    if o.kind = LOAD then
      loads_out := loads_out - 1;
    endif;
  endif;
end;

-- The acquire's answer reaches the core, whose system loads from then on
-- must see every value published before the acquire was accepted
procedure Answer(floor: Data);
begin
  acq_floor := floor;
  acq_out   := false;
end;

procedure CheckLoad(o: Op; d: Data);
begin
  if o.other then
    return;
  endif;
  for b: ByteId do
    assert d[b] >= own_floor[b] "load older than its own store";
    if o.scope = SYS then
      assert d[b] >= o.floor[b] "system load older than its acquire";
    endif;
  endfor;
end;

-- Tag side of a store, written in P4
procedure StoreTags(o: Op);
begin
  if !V then
    V := true;
    F := false;
    S := false;
    D := false;
    J := false;
    E := epoch;
  endif;
  if !Fresh(o.scope, epoch) then
    F := false;
    E := epoch;
  endif;
  if o.scope = SYS then
    S := true;
  endif;
  D := true;
  if S & !J then
    J := true;
    if journal_n = 0 then
      journal_n := 1;
    else
      overflow := true;
    endif;
  endif;
end;

-- Data side of a store, written in D0
procedure StoreData(o: Op);
begin
  if isundefined(data[0]) then
    for b: ByteId do
      mask[b] := false;
      data[b] := 0;
    endfor;
  endif;
  ver[o.byte]       := ver[o.byte] + 1;
  data[o.byte]      := ver[o.byte];
  mask[o.byte]      := true;
  dirty_ver[o.byte] := ver[o.byte];
  own_floor[o.byte] := ver[o.byte];
end;

procedure PopTarget();
begin
  for i := 0 to TARGETS-2 do
    m_tgt[i] := m_tgt[i+1];
  endfor;
  undefine m_tgt[TARGETS-1];
  m_count := m_count - 1;
end;

procedure FreeMshr();
begin
  m_busy := false;
  undefine m_issued;
  undefine m_read;
  undefine m_ready;
  undefine m_current;
  undefine m_merge;
  undefine m_fill;
  undefine m_tgt;
  m_count := 0;
  m_served := false;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------

startstate
begin
  for st: StageId do
    undefine pipe[st].op;
    pipe[st].valid := false;
  endfor;
  undefine ingress;
  ingress_n := 0;
  head_sent := 0;
  V := false;
  undefine F;
  undefine S;
  undefine D;
  undefine J;
  undefine E;
  undefine mask;
  undefine data;
  FreeMshr();
  wb_busy := false;
  undefine wb_data;
  undefine wb_strobe;
  journal_n := 0;
  overflow  := false;
  epoch     := 0;
  stamp        := false;
  parked       := false;
  undefine parked_floor;
  clear_q      := false;
  answer_q     := false;
  adv_busy     := false;
  guard_closed := false;
  closes_left  := GUARD_CLOSES;
  for b: ByteId do
    mem[b]       := 0;
    ver[b]       := 0;
    dirty_ver[b] := 0;
    stored[b]    := false;
    own_floor[b] := 0;
    acq_floor[b] := 0;
    pub_sys[b]   := 0;
  endfor;
  issued_seq := 0;
  done_seq   := 0;
  core_left  := CORE_OPS;
  acq_left   := ACQUIRES;
  acq_out    := false;
  loads_out  := 0;
  other_left := OTHER_LOADS;
  host_left  := HOST_WRITES;
end;

-- ----------------------------------------------------------------------------
-- Core requests into the ingress
-- ----------------------------------------------------------------------------

ruleset k: OpKind; s: Scope; b: ByteId do
  rule "core request"
    (k = LOAD | k = STORE) & (k = LOAD -> b = 0) &
    core_left > 0 & ingress_n < INGRESS & !acq_out
  ==>
  var o: Op;
  begin
    undefine o;
    o.kind  := k;
    o.scope := s;
    o.byte  := b;
    o.core  := true;
    o.other := false;
    if k = STORE then
      stored[b] := true;
    else
      loads_out := loads_out + 1;
    endif;
    if s = SYS then
      o.floor := acq_floor;
    endif;
    issued_seq := (issued_seq + 1) % SEQS;
    o.seq   := issued_seq;
    ingress[ingress_n] := o;
    ingress_n := ingress_n + 1;
    core_left := core_left - 1;
  end;
endruleset;

-- A system load of a second core, one of the core operations, keeps a fill
-- in flight while the first core acquires. The global freshness property
-- covers it.
rule "other core system load"
  other_left > 0 & core_left > 0 & ingress_n < INGRESS
==>
var o: Op;
begin
  undefine o;
  o.kind  := LOAD;
  o.scope := SYS;
  o.byte  := 0;
  o.core  := true;
  o.other := true;
  ingress[ingress_n] := o;
  ingress_n  := ingress_n + 1;
  other_left := other_left - 1;
  core_left  := core_left - 1;
end;

-- ----------------------------------------------------------------------------
-- Events outside the pipeline
-- ----------------------------------------------------------------------------

rule "memory reads the line"
  m_busy & m_issued & !m_read
==>
begin
  m_fill := mem;
  m_read := true;
end;

-- An entry reads the line again only when no write-back of it is pending,
-- and takes the line's valid bytes as its merge mask then.
rule "entry issues its read"
  m_busy & !m_issued & !wb_busy
==>
begin
  m_issued  := true;
  m_current := true;
  m_merge   := mask;
end;

-- The data reaches the slice later, so a host write and an acquire may come
-- between the memory read and the fill.
rule "fill data arrives"
  m_busy & m_issued & m_read & !m_ready
==>
begin
  m_ready := true;
end;

rule "write response"
  wb_busy & !isundefined(wb_strobe[0])
==>
begin
  for b: ByteId do
    if wb_strobe[b] then
      assert wb_data[b] > mem[b] "memory write of a clean, repeated or older byte";
      mem[b] := wb_data[b];
      if dirty_ver[b] = wb_data[b] then
        dirty_ver[b] := 0;
      endif;
    endif;
  endfor;
  wb_busy := false;
  undefine wb_data;
  undefine wb_strobe;
end;

-- The host writes only bytes that no store has touched, so no race is legal.
ruleset b: ByteId do
  rule "host writes memory"
    host_left > 0 & !stored[b]
  ==>
  begin
    host_left := host_left - 1;
    ver[b] := ver[b] + 1;
    mem[b] := ver[b];
    pub_sys[b] := ver[b];
  end;
endruleset;

-- kd_scope sends the acquire once the core's loads are performed and takes
-- no request until it is answered.
rule "system acquire"
  acq_left > 0 & !acq_out & loads_out = 0 & ingress_n < INGRESS
==>
var o: Op;
begin
  undefine o;
  o.kind  := ACQ;
  o.scope := SYS;
  o.core  := true;
  o.other := false;
  o.floor := pub_sys;
  ingress[ingress_n] := o;
  ingress_n := ingress_n + 1;
  acq_left  := acq_left - 1;
  acq_out   := true;
end;

-- The wrap guard closes after an advance that brings the epoch next to the
-- floor, and a scrub pass opens it. Both are free here.
rule "guard closes"
  !guard_closed & closes_left > 0
==>
begin
  guard_closed := true;
  closes_left  := closes_left - 1;
end;

rule "scrub pass ends"
  guard_closed
==>
begin
  guard_closed := false;
end;

-- ----------------------------------------------------------------------------
-- Clock
-- ----------------------------------------------------------------------------

rule "clock"
  exists st: StageId do pipe[st].valid endexists |
  ingress_n > head_sent | (m_busy & m_ready & !m_served) |
  (parked & !guard_closed & !adv_busy) | clear_q | answer_q
==>
var o: Op; held: boolean; replay: boolean; clear_now: boolean; advance_now: boolean;
    answer_now: boolean; answer_floor: Data; cur: boolean; pulse: boolean;
    shadow: boolean;
begin
  clear_now   := false;
  advance_now := false;
  answer_now  := false;
  undefine answer_floor;

  -- The registered clear of the acquire that passed P3 one cycle ago, and
  -- the reader's own view of an acquire or delayed advance in P3 now
  pulse  := clear_q;
  shadow := pipe[P3].valid & (pipe[P3].op.kind = ACQ | pipe[P3].op.kind = ADV);

  -- P1: tag, MSHR and write-back buffer read at the start of the cycle
  if pipe[P1].valid then
    o := pipe[P1].op;
    if o.kind = WRITEBACK then
      o.tag_hit := V & S & D;
    else
      o.tag_hit := V & F & Fresh(o.scope, epoch);
    endif;
    o.busy    := m_busy & !m_served;
    o.current := m_busy & m_issued & m_current;
    o.wb_hit  := wb_busy;
    pipe[P1].op := o;
  endif;

  -- P3: action, and replay of this core request and every younger one
  replay := false;
  if pipe[P3].valid then
    o := pipe[P3].op;
    if o.kind = ACQ then
      -- Served at once with a clear or an advance, or parked
      if !parked & !stamp then
        o.action  := A_CLEAR;
        clear_now := true;
      elsif !parked & !guard_closed then
        o.action    := A_ADVANCE;
        advance_now := true;
      else
        o.action     := A_PARK;
        parked       := true;
        parked_floor := o.floor;
        if !FIX_ANSWER_AFTER_ADVANCE then
          answer_now   := true;
          answer_floor := o.floor;
        endif;
      endif;
    elsif o.kind = ADV then
      o.action := A_NONE;
      if !guard_closed then
        advance_now := true;
        if FIX_ANSWER_AFTER_ADVANCE then
          answer_q := true;
        else
          undefine parked_floor;
        endif;
        parked := false;
      endif;
      adv_busy := false;
    elsif o.kind = FILL then
      -- Only a fill of an S line may leave a fresh S line
      o.action := A_FILL;
      if FIX_STAMP_AT_P3 & S then
        stamp := true;
      endif;
    elsif o.kind = WRITEBACK then
      if o.tag_hit & !wb_busy then
        o.action := A_WB;
      else
        o.action := A_NONE;
      endif;
    elsif o.busy then
      if m_count < TARGETS then
        o.action := A_JOIN;
      else
        o.action := A_REPLAY;
      endif;
    elsif o.kind = STORE then
      o.action := A_STORE;
    elsif o.tag_hit then
      o.action := A_HIT;
    elsif o.wb_hit then
      o.action := A_REPLAY;
    else
      o.action := A_ALLOC;
    endif;
    replay := o.action = A_REPLAY;
    pipe[P3].op := o;
  endif;

  -- P4: tag, MSHR, journal and write-back buffer writes
  if pipe[P4].valid then
    o := pipe[P4].op;
    if o.action = A_ALLOC then
      if !V then
        V := true;
        F := false;
        S := o.scope = SYS;
        D := false;
        J := false;
        E := epoch;
        for b: ByteId do
          mask[b] := false;
          data[b] := 0;
        endfor;
      elsif o.scope = SYS then
        S := true;
      endif;
      m_busy    := true;
      m_issued  := true;
      m_read    := false;
      m_ready   := false;
      m_current := true;
      m_merge   := mask;
      m_tgt[0]  := o;
      m_tgt[0].refetch := false;
      m_count   := 1;
    elsif o.action = A_JOIN then
      -- A read issued before the clear pulse, one in its cycle included,
      -- cannot serve the new target, which then waits for a read of its own.
      -- kd_mshr sees only the pulse.
      assert m_busy & !m_served "join to a closed target list";
      m_tgt[m_count] := o;
      m_tgt[m_count].refetch := m_issued & !(m_current & !pulse);
      m_count := m_count + 1;
    elsif o.action = A_FILL then
      -- The list closes here, in the stage that decides joins, unless a
      -- refetch-marked target keeps the entry. E and the current bit are
      -- read here. The acquire's P3 cycle and the pulse cycle both count as
      -- earlier than the bit.
      m_served := true;
      for i: TargetId do
        if i < m_count & m_tgt[i].refetch then
          m_served := false;
        endif;
      endfor;
      if FIX_FILL_SAMPLES_P4 then
        cur := m_busy & m_issued & m_current &
               !(FIX_CLEAR_AT_P4 & (pulse | (FIX_CLEAR_SHADOW & shadow)));
      else
        cur := o.current;
      endif;
      F := cur;
      E := epoch;
      if !FIX_STAMP_AT_P3 & S then
        stamp := true;
      endif;
    elsif o.action = A_STORE then
      StoreTags(o);
    elsif o.action = A_WB then
      assert !wb_busy "write-back buffer overrun";
      wb_busy := true;
      D := false;
      J := false;
      -- A partial line has no valid bytes left once written back.
      if !F & !m_busy then
        V := false;
        undefine F; undefine S; undefine D; undefine J; undefine E;
      endif;
    endif;
  endif;

  -- The epoch and the stamp flag change at the end of the acquire's P3
  -- cycle, and the current bits at the end of the next one, with the answer
  -- of a parked acquire
  if pulse then
    if m_busy & m_issued then
      m_current := false;
    endif;
    if answer_q then
      Answer(parked_floor);
      undefine parked_floor;
      answer_q := false;
    endif;
  endif;
  clear_q := clear_now | advance_now;
  if advance_now then
    epoch := (epoch + 1) % EPOCHS;
    stamp := false;
  endif;
  if answer_now then
    Answer(answer_floor);
  endif;

  -- D0: data and mask access
  if pipe[D0].valid then
    o := pipe[D0].op;
    if o.kind = ACQ & (o.action = A_CLEAR | o.action = A_ADVANCE) then
      Answer(o.floor);
    elsif o.action = A_HIT then
      Perform(o);
      CheckLoad(o, data);
    elsif o.action = A_STORE then
      Perform(o);
      StoreData(o);
    elsif o.action = A_WB then
      wb_data   := data;
      wb_strobe := mask;
      if V then
        for b: ByteId do
          mask[b] := false;
        endfor;
      else
        undefine mask;
        undefine data;
      endif;
    elsif o.action = A_FILL then
      for b: ByteId do
        if !m_merge[b] then
          data[b] := m_fill[b];
        endif;
      endfor;
      while m_count > 0 & !m_tgt[0].refetch do
        if m_tgt[0].kind = LOAD then
          Perform(m_tgt[0]);
          CheckLoad(m_tgt[0], data);
        else
          Perform(m_tgt[0]);
          StoreTags(m_tgt[0]);
          StoreData(m_tgt[0]);
        endif;
        PopTarget();
      end;
      if m_count = 0 then
        FreeMshr();
      else
        -- The entry reads the line again for the refetch-marked head
        m_tgt[0].refetch := false;
        m_issued  := false;
        m_read    := false;
        m_ready   := false;
        m_current := false;
        m_served  := false;
      endif;
    endif;
  endif;

  -- Advance, cancelling the replayed request and every younger core request
  pipe[D0] := pipe[P4];
  if replay then
    for st := P0 to P3 do
      if pipe[st].valid & pipe[st].op.core then
        pipe[st].valid := false;
        undefine pipe[st].op;
        head_sent := head_sent - 1;
      endif;
    endfor;
  endif;
  if pipe[P3].valid then
    pipe[P4] := pipe[P3];
  else
    undefine pipe[P4].op;
    pipe[P4].valid := false;
  endif;
  pipe[P3] := pipe[P2];
  pipe[P2] := pipe[P1];
  undefine pipe[P1].op;
  pipe[P1].valid := false;

  -- P0: set-conflict hold. An acquire reads and writes no line, and in the
  -- RTL its set is another line's, so it is let through here.
  held := exists st: StageId do st >= P1 & st <= P4 & WritesSet(st) endexists;
  if pipe[P0].valid & (pipe[P0].op.kind = ADV | pipe[P0].op.kind = ACQ) then
    held := false;
  endif;
  if pipe[P0].valid & !held then
    pipe[P1] := pipe[P0];
    undefine pipe[P0].op;
    pipe[P0].valid := false;
  endif;

  -- Arbitration: the delayed advance first, then the fill, then core requests
  if !pipe[P0].valid then
    if parked & !guard_closed & !adv_busy then
      undefine o;
      o.kind  := ADV;
      o.scope := SYS;
      o.core  := false;
      o.other := false;
      pipe[P0].valid := true;
      pipe[P0].op    := o;
      adv_busy := true;
    elsif m_busy & m_ready & !m_served &
       !(exists st: StageId do pipe[st].valid & pipe[st].op.kind = FILL endexists) then
      undefine o;
      o.kind := FILL;
      o.core := false;
      o.other := false;
      pipe[P0].valid := true;
      pipe[P0].op    := o;
    elsif ingress_n > head_sent then
      pipe[P0].valid := true;
      pipe[P0].op    := ingress[head_sent];
      head_sent := head_sent + 1;
    endif;
  endif;

  -- The ingress frees an entry once its request has passed P3.
  if pipe[P4].valid & pipe[P4].op.core then
    for i := 0 to INGRESS-2 do
      ingress[i] := ingress[i+1];
    endfor;
    undefine ingress[INGRESS-1];
    ingress_n := ingress_n - 1;
    head_sent := head_sent - 1;
  endif;
end;

-- The release engine sends a write-back op for the journaled line, but not
-- under the hold of a parked acquire.
rule "release write-back op"
  !pipe[P0].valid & (journal_n = 1 | overflow) & !(parked & !guard_closed)
==>
var o: Op;
begin
  undefine o;
  o.kind := WRITEBACK;
  o.core := false;
  o.other := false;
  pipe[P0].valid := true;
  pipe[P0].op    := o;
  journal_n := 0;
  overflow  := false;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "no dirty byte lost"
  forall b: ByteId do
    dirty_ver[b] != 0 ->
      ((!isundefined(mask[b]) & mask[b] & data[b] = dirty_ver[b]) |
       (wb_busy & !isundefined(wb_strobe[b]) & wb_strobe[b] & wb_data[b] = dirty_ver[b]))
  endforall;

invariant "fresh system line newer than last acquire"
  (V & F & S & E = epoch & !m_busy & !isundefined(data[0])) ->
    forall b: ByteId do mask[b] | data[b] >= acq_floor[b] endforall;

liveness "pipeline drains"
  !(exists st: StageId do pipe[st].valid endexists) & ingress_n = 0 & !m_busy & !acq_out;
