-- ============================================================================
-- kd_msg.m
-- Message model of scoped releases, acquires and epochs
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes and rule switches
-- ----------------------------------------------------------------------------

const
  CORES        : 2;
  LINES        : 1;
  BYTES        : 2;
  TARGETS      : 2;
  WB_ENTRIES   : 2;
  JOURNAL_SIZE : 1;
  QUEUE_DEPTH  : 2;
  MAX_READS    : 1;
  MAX_WRITES   : 2;
  GPU_WRITES   : 2;
  CORE_OPS     : 4;
  HOST_WRITES  : 1;
  EPOCHS       : 4;
  L1_EPOCHS    : 2;
  SEQS         : 8;
  MAX_VALUE    : GPU_WRITES + HOST_WRITES;

  -- Each switch selects the corrected rule (true) or the earlier rule that
  -- fails (false).
  FIX_L1_SCOPED_LOADS : true;
  FIX_JOURNAL_ANY_OP  : true;
  FIX_FAR_WAITS_WB    : true;
  FIX_TARGETS_FRESH   : true;
  FIX_STORE_CLEARS_F  : true;
  FIX_FORWARD_REFETCH : true;

  -- Directed runs: core 0 issues device-scope accesses only, and core 1
  -- issues system loads and acquires only.
  ROLES : false;

type
  CoreId    : 0..CORES-1;
  LineId    : 0..LINES-1;
  ByteId    : 0..BYTES-1;
  WbId      : 0..WB_ENTRIES-1;
  TargetId  : 0..TARGETS-1;
  Value     : 0..MAX_VALUE;
  Epoch     : 0..EPOCHS-1;
  L1Epoch   : 0..L1_EPOCHS-1;
  Seq       : 0..SEQS-1;
  Scope     : enum { WG, DEV, SYS };
  OpKind    : enum { LOAD, STORE, DATOMIC, SATOMIC, RELEASE, ACQUIRE };
  RespKind  : enum { R_LOAD, R_ACK, R_ATOMIC, R_FENCE };
  Fence     : enum { F_NONE, F_REL, F_REL_WAIT, F_ACQ, F_ACQ_WAIT };
  MshrState : enum { M_IDLE, M_WAIT_WB, M_READ, M_FILL, M_REPLAY, M_ATOMIC_WB };
  Data      : array [ByteId] of Value;
  Mask      : array [ByteId] of boolean;
  LineData  : array [LineId] of Data;

  Request : record
    kind    : OpKind;
    scope   : Scope;
    core    : CoreId;
    line    : LineId;
    byte    : ByteId;
    seq     : Seq;
    alloc   : boolean;
    refetch : boolean;
  end;

  Response : record
    kind  : RespKind;
    line  : LineId;
    alloc : boolean;
    data  : Data;
  end;

  -- L1 and fence sequencer
  L1Line : record
    valid : boolean;
    data  : Data;
  end;

  L1Mshr : record
    busy   : boolean;
    line   : LineId;
    epoch  : L1Epoch;
    closed : boolean;
  end;

  Core : record
    l1       : array [LineId] of L1Line;
    mshr     : L1Mshr;
    epoch    : L1Epoch;
    reads    : 0..MAX_READS;
    writes   : 0..MAX_WRITES;
    fence    : Fence;
    scope    : Scope;
    req      : array [0..QUEUE_DEPTH-1] of Request;
    req_n    : 0..QUEUE_DEPTH;
    resp     : array [0..QUEUE_DEPTH-1] of Response;
    resp_n   : 0..QUEUE_DEPTH;
  end;

  -- L2 slice
  Line : record
    V    : boolean;
    F    : boolean;
    S    : boolean;
    J    : boolean;
    E    : Epoch;
    mask : Mask;
    data : Data;
  end;

  Mshr : record
    state     : MshrState;
    current   : boolean;
    fwd_non_s : boolean;
    merge     : Mask;
    fill      : Data;
    wb_entry  : 0..WB_ENTRIES;
    tgt       : array [TargetId] of Request;
    count     : 0..TARGETS;
  end;

  WbEntry : record
    busy    : boolean;
    issued  : boolean;
    line    : LineId;
    data    : Data;
    strobe  : Mask;
    full    : boolean;
    S       : boolean;
    current : boolean;
  end;

var
  core        : array [CoreId] of Core;
  line        : array [LineId] of Line;
  mshr        : array [LineId] of Mshr;
  wb          : array [WbId] of WbEntry;
  journal     : array [0..JOURNAL_SIZE-1] of 0..LINES;
  journal_n   : 0..JOURNAL_SIZE;
  overflow    : boolean;
  epoch       : Epoch;
  floor       : Epoch;
  -- a fill since the last advance
  stamp       : boolean;
  scrub_pos   : 0..LINES-1;
  scrub_start : Epoch;
  rel_pending : array [CoreId] of boolean;
  drain_busy  : boolean;
  drain_lines : array [LineId] of boolean;
  drain_wait  : array [WbId] of boolean;
  drain_cover : array [CoreId] of boolean;
  drain_walk  : boolean;
  drain_snap  : boolean;
  mem         : LineData;

  -- Ghost state
  ver         : LineData;
  pub_dev     : LineData;
  pub_sys     : LineData;
  own_last    : array [CoreId] of LineData;
  own_sys     : array [CoreId] of LineData;
  floor_dev   : array [CoreId] of LineData;
  floor_sys   : array [CoreId] of LineData;
  unpublished : array [CoreId] of array [LineId] of Mask;
  host_locked : array [LineId] of Mask;
  dirty_ver   : LineData;
  slice_floor : LineData;
  issue_seq   : array [CoreId] of array [LineId] of Seq;
  done_seq    : array [CoreId] of array [LineId] of Seq;
  gpu_left    : 0..GPU_WRITES;
  ops_left    : array [CoreId] of 0..CORE_OPS;
  host_left   : 0..HOST_WRITES;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function Max(a: Value; b: Value): Value;
begin
  if a > b then return a; else return b; endif;
end;

function LoadFloor(c: CoreId; l: LineId; b: ByteId; s: Scope): Value;
begin
  if s = SYS then
    return Max(floor_dev[c][l][b], floor_sys[c][l][b]);
  endif;
  return floor_dev[c][l][b];
end;

function Dirty(l: LineId): boolean;
begin
  return exists b: ByteId do line[l].mask[b] endexists;
end;

function Fresh(l: LineId; s: Scope): boolean;
begin
  return (!line[l].S & s != SYS) | (line[l].S & line[l].E = epoch);
end;

function Hit(l: LineId; s: Scope): boolean;
begin
  return line[l].V & line[l].F & Fresh(l, s);
end;

function WbFree(): boolean;
begin
  return exists e: WbId do !wb[e].busy endexists;
end;

function WbForLine(l: LineId): boolean;
begin
  return exists e: WbId do wb[e].busy & wb[e].line = l endexists;
end;

function WbCanTake(l: LineId): boolean;
begin
  return WbFree() | exists e: WbId do wb[e].busy & !wb[e].issued & wb[e].line = l endexists;
end;

function ClearLine(): Line;
var result: Line;
begin
  undefine result;
  result.V := false;
  return result;
end;

function ClearMshr(): Mshr;
var result: Mshr;
begin
  undefine result;
  result.state := M_IDLE;
  result.count := 0;
  return result;
end;

function ClearWb(): WbEntry;
var result: WbEntry;
begin
  undefine result;
  result.busy := false;
  return result;
end;

-- ----------------------------------------------------------------------------
-- Core queues
-- ----------------------------------------------------------------------------

procedure Send(c: CoreId; r: Request);
begin
  assert core[c].req_n < QUEUE_DEPTH "request queue overrun";
  core[c].req[core[c].req_n] := r;
  core[c].req_n := core[c].req_n + 1;
end;

procedure PopRequest(c: CoreId);
begin
  for i := 0 to QUEUE_DEPTH-2 do
    core[c].req[i] := core[c].req[i+1];
  endfor;
  undefine core[c].req[QUEUE_DEPTH-1];
  core[c].req_n := core[c].req_n - 1;
end;

procedure Respond(c: CoreId; k: RespKind; l: LineId; alloc: boolean; d: Data);
var r: Response;
begin
  assert core[c].resp_n < QUEUE_DEPTH "response queue overrun";
  undefine r;
  r.kind := k;
  if k = R_LOAD then
    r.line  := l;
    r.alloc := alloc;
    if alloc then
      r.data := d;
    endif;
  endif;
  core[c].resp[core[c].resp_n] := r;
  core[c].resp_n := core[c].resp_n + 1;
end;

procedure PopResponse(c: CoreId);
begin
  for i := 0 to QUEUE_DEPTH-2 do
    core[c].resp[i] := core[c].resp[i+1];
  endfor;
  undefine core[c].resp[QUEUE_DEPTH-1];
  core[c].resp_n := core[c].resp_n - 1;
end;

function RespSpace(c: CoreId): boolean;
begin
  return core[c].resp_n < QUEUE_DEPTH;
end;

-- ----------------------------------------------------------------------------
-- Perform points
-- ----------------------------------------------------------------------------

procedure CheckOrder(r: Request);
begin
  assert r.seq = (done_seq[r.core][r.line] + 1) % SEQS "same-address order per source";
  done_seq[r.core][r.line] := r.seq;
  if r.seq = issue_seq[r.core][r.line] then
    issue_seq[r.core][r.line] := 0;
    done_seq[r.core][r.line]  := 0;
  endif;
end;

procedure CheckByte(c: CoreId; l: LineId; b: ByteId; s: Scope; v: Value);
begin
  assert v >= LoadFloor(c, l, b, s) "atomic returned a value older than allowed";
end;

procedure CheckLoad(c: CoreId; l: LineId; s: Scope; d: Data);
begin
  for b: ByteId do
    assert d[b] >= LoadFloor(c, l, b, s) "load returned a value older than allowed";
  endfor;
end;

-- Record a new GPU write of one byte and return its version.
procedure GpuWrite(c: CoreId; l: LineId; b: ByteId; s: Scope; in_memory: boolean; var v: Value);
begin
  v := ver[l][b] + 1;
  ver[l][b] := v;
  own_last[c][l][b]  := v;
  floor_dev[c][l][b] := v;
  if s = SYS then
    own_sys[c][l][b] := v;
    if !in_memory then
      unpublished[c][l][b] := true;
    endif;
  else
    host_locked[l][b] := true;
  endif;
  if !in_memory then
    dirty_ver[l][b] := v;
  endif;
end;

procedure MemoryWrite(l: LineId; d: Data; strobe: Mask);
begin
  for b: ByteId do
    if strobe[b] then
      assert d[b] > mem[l][b] "memory write of a clean, repeated or older byte";
      mem[l][b] := d[b];
      if dirty_ver[l][b] = d[b] then
        dirty_ver[l][b] := 0;
      endif;
    endif;
  endfor;
end;

-- ----------------------------------------------------------------------------
-- Journal
-- ----------------------------------------------------------------------------

procedure JournalCheck(l: LineId; was_dirty: boolean; is_write: boolean);
var append: boolean;
begin
  if FIX_JOURNAL_ANY_OP then
    append := line[l].V & line[l].S & Dirty(l) & !line[l].J;
  else
    append := is_write & line[l].V & line[l].S & !was_dirty & Dirty(l) & !line[l].J;
  endif;
  if append then
    line[l].J := true;
    if journal_n < JOURNAL_SIZE then
      journal[journal_n] := l;
      journal_n := journal_n + 1;
    else
      overflow := true;
    endif;
  endif;
end;

-- ----------------------------------------------------------------------------
-- Write-back buffer
-- ----------------------------------------------------------------------------

procedure WbPut(l: LineId; d: Data; strobe: Mask; full: boolean; s: boolean; cur: boolean; var slot: WbId);
var merged: boolean;
begin
  merged := false;
  for e: WbId do
    if !merged & wb[e].busy & !wb[e].issued & wb[e].line = l then
      for b: ByteId do
        if strobe[b] | full then
          wb[e].data[b] := d[b];
        endif;
        wb[e].strobe[b] := wb[e].strobe[b] | strobe[b];
      endfor;
      -- A combined entry is only as current as its older bytes, unless the
      -- new line replaces all of them.
      if full then
        wb[e].current := cur;
      else
        wb[e].current := wb[e].current & cur;
      endif;
      wb[e].full := wb[e].full | full;
      wb[e].S    := wb[e].S | s;
      slot := e;
      merged := true;
    endif;
  endfor;
  for e: WbId do
    if !merged & !wb[e].busy then
      wb[e].busy    := true;
      wb[e].issued  := false;
      wb[e].line    := l;
      wb[e].data    := d;
      wb[e].strobe  := strobe;
      wb[e].full    := full;
      wb[e].S       := s;
      wb[e].current := cur;
      slot := e;
      merged := true;
    endif;
  endfor;
  assert merged "write-back buffer overrun";
end;

-- Send the dirty bytes of a line to the write-back buffer and clean it.
procedure WriteBackLine(l: LineId);
var slot: WbId;
begin
  WbPut(l, line[l].data, line[l].mask, line[l].F, line[l].S,
        line[l].S & line[l].E = epoch, slot);
  for b: ByteId do
    line[l].mask[b] := false;
  endfor;
  line[l].J := false;
end;

-- ----------------------------------------------------------------------------
-- MSHR
-- ----------------------------------------------------------------------------

function ForwardOk(e: WbId; s: Scope): boolean;
begin
  return wb[e].full & ((!wb[e].S & s != SYS) | (wb[e].S & wb[e].current));
end;

procedure IssueRead(l: LineId);
var s: Scope; found: boolean; ok: boolean; source: WbId;
begin
  s := mshr[l].tgt[0].scope;
  for b: ByteId do
    mshr[l].merge[b] := line[l].V & line[l].mask[b];
  endfor;
  found := false;
  ok := true;
  for e: WbId do
    if wb[e].busy & wb[e].line = l then
      found := true;
      if !ForwardOk(e, s) then
        ok := false;
      endif;
      if !wb[e].issued | isundefined(source) then
        source := e;
      endif;
    endif;
  endfor;
  undefine mshr[l].fill;
  if !found then
    mshr[l].state     := M_READ;
    mshr[l].current   := true;
    mshr[l].fwd_non_s := false;
  elsif ok then
    mshr[l].state     := M_FILL;
    mshr[l].current   := true;
    mshr[l].fwd_non_s := !wb[source].S;
    mshr[l].fill      := wb[source].data;
  else
    mshr[l].state := M_WAIT_WB;
    undefine mshr[l].current;
    undefine mshr[l].fwd_non_s;
  endif;
end;

-- A join or refetch of a system request makes the line S here, where the
-- RTL leaves it to the fill. F is cleared with it, so, as in the RTL, only a
-- fill leaves an S line full.
procedure MakeSys(l: LineId);
begin
  if !line[l].S then
    line[l].F := false;
    line[l].E := epoch;
  endif;
  line[l].S := true;
end;

procedure Join(r: Request);
var l: LineId; plain: boolean; t: Request;
begin
  l := r.line;
  t := r;
  if mshr[l].state = M_WAIT_WB | mshr[l].state = M_ATOMIC_WB then
    plain := true;
  else
    plain := mshr[l].current;
    if FIX_FORWARD_REFETCH & r.scope = SYS & mshr[l].fwd_non_s then
      plain := false;
    endif;
  endif;
  t.refetch := !plain;
  mshr[l].tgt[mshr[l].count] := t;
  mshr[l].count := mshr[l].count + 1;
  if r.scope = SYS & line[l].V then
    MakeSys(l);
    JournalCheck(l, Dirty(l), false);
  endif;
end;

procedure PopTarget(l: LineId);
begin
  for i := 0 to TARGETS-2 do
    mshr[l].tgt[i] := mshr[l].tgt[i+1];
  endfor;
  undefine mshr[l].tgt[TARGETS-1];
  mshr[l].count := mshr[l].count - 1;
end;

procedure AllocLine(l: LineId; s: Scope);
begin
  if !line[l].V then
    line[l].V := true;
    line[l].F := false;
    line[l].S := s = SYS;
    line[l].J := false;
    line[l].E := epoch;
    for b: ByteId do
      line[l].mask[b] := false;
      line[l].data[b] := 0;
    endfor;
  elsif s = SYS then
    MakeSys(l);
  endif;
end;

-- Start the system-atomic sequence for the head target of the line.
procedure StartSystemAtomic(l: LineId);
var slot: WbId;
begin
  mshr[l].wb_entry := WB_ENTRIES;
  if line[l].V & Dirty(l) then
    WbPut(l, line[l].data, line[l].mask, false, line[l].S, false, slot);
    mshr[l].wb_entry := slot;
  endif;
  line[l] := ClearLine();
  mshr[l].state := M_ATOMIC_WB;
  undefine mshr[l].current;
  undefine mshr[l].fwd_non_s;
  undefine mshr[l].merge;
  undefine mshr[l].fill;
end;

-- Serve or advance the list once its head has changed.
procedure NextTarget(l: LineId);
begin
  if mshr[l].count = 0 then
    mshr[l] := ClearMshr();
  elsif mshr[l].tgt[0].refetch then
    mshr[l].tgt[0].refetch := false;
    AllocLine(l, mshr[l].tgt[0].scope);
    IssueRead(l);
  else
    mshr[l].state := M_REPLAY;
  endif;
end;

-- ----------------------------------------------------------------------------
-- Slice operations
-- ----------------------------------------------------------------------------

procedure DoLoad(r: Request);
begin
  CheckOrder(r);
  CheckLoad(r.core, r.line, r.scope, line[r.line].data);
  Respond(r.core, R_LOAD, r.line, r.alloc, line[r.line].data);
end;

procedure DoStore(r: Request);
var l: LineId; v: Value; was_dirty: boolean;
begin
  l := r.line;
  CheckOrder(r);
  AllocLine(l, DEV);
  was_dirty := Dirty(l);
  if !Fresh(l, r.scope) then
    if FIX_STORE_CLEARS_F then
      line[l].F := false;
      line[l].E := epoch;
    endif;
  endif;
  if r.scope = SYS then
    line[l].S := true;
  endif;
  GpuWrite(r.core, l, r.byte, r.scope, false, v);
  line[l].data[r.byte] := v;
  line[l].mask[r.byte] := true;
  JournalCheck(l, was_dirty, true);
  Respond(r.core, R_ACK, l, false, line[l].data);
end;

procedure DoDeviceAtomic(r: Request);
var l: LineId; v: Value; old: Data; was_dirty: boolean;
begin
  l := r.line;
  CheckOrder(r);
  old := line[l].data;
  CheckByte(r.core, l, r.byte, r.scope, old[r.byte]);
  was_dirty := Dirty(l);
  GpuWrite(r.core, l, r.byte, r.scope, false, v);
  line[l].data[r.byte] := v;
  line[l].mask[r.byte] := true;
  JournalCheck(l, was_dirty, true);
  Respond(r.core, R_ATOMIC, l, false, old);
end;

-- True when the request can be taken from the ingress now.
function CanAccept(r: Request): boolean;
var l: LineId;
begin
  l := r.line;
  if !RespSpace(r.core) then
    return false;
  endif;
  if mshr[l].state != M_IDLE then
    return mshr[l].count < TARGETS;
  endif;
  if r.kind = SATOMIC then
    return !(line[l].V & Dirty(l)) | WbCanTake(l);
  endif;
  return true;
end;

procedure Access(r: Request);
var l: LineId; was_dirty: boolean;
begin
  l := r.line;
  if mshr[l].state != M_IDLE then
    Join(r);
  elsif r.kind = STORE then
    DoStore(r);
  elsif r.kind = SATOMIC then
    mshr[l].count  := 1;
    mshr[l].tgt[0] := r;
    mshr[l].tgt[0].refetch := false;
    StartSystemAtomic(l);
  elsif Hit(l, r.scope) then
    if r.kind = LOAD then
      DoLoad(r);
    else
      DoDeviceAtomic(r);
    endif;
  else
    was_dirty := line[l].V & Dirty(l);
    AllocLine(l, r.scope);
    JournalCheck(l, was_dirty, false);
    mshr[l].count  := 1;
    mshr[l].tgt[0] := r;
    mshr[l].tgt[0].refetch := false;
    mshr[l].wb_entry := WB_ENTRIES;
    IssueRead(l);
  endif;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------

startstate
begin
  for c: CoreId do
    undefine core[c];
    for l: LineId do
      core[c].l1[l].valid := false;
      for b: ByteId do
        own_last[c][l][b]    := 0;
        own_sys[c][l][b]     := 0;
        floor_dev[c][l][b]   := 0;
        floor_sys[c][l][b]   := 0;
        unpublished[c][l][b] := false;
      endfor;
      issue_seq[c][l] := 0;
      done_seq[c][l]  := 0;
    endfor;
    core[c].mshr.busy := false;
    core[c].epoch     := 0;
    core[c].reads     := 0;
    core[c].writes    := 0;
    core[c].fence     := F_NONE;
    ops_left[c]       := CORE_OPS;
    core[c].req_n     := 0;
    core[c].resp_n    := 0;
    rel_pending[c]    := false;
    drain_cover[c]    := false;
  endfor;
  for l: LineId do
    line[l] := ClearLine();
    mshr[l] := ClearMshr();
    drain_lines[l] := false;
    for b: ByteId do
      mem[l][b]         := 0;
      ver[l][b]         := 0;
      pub_dev[l][b]     := 0;
      pub_sys[l][b]     := 0;
      host_locked[l][b] := false;
      dirty_ver[l][b]   := 0;
      slice_floor[l][b] := 0;
    endfor;
  endfor;
  for e: WbId do
    wb[e] := ClearWb();
    drain_wait[e] := false;
  endfor;
  undefine journal;
  journal_n    := 0;
  overflow     := false;
  epoch        := 0;
  floor        := 0;
  stamp        := false;
  scrub_pos    := 0;
  undefine scrub_start;
  drain_busy   := false;
  drain_walk   := false;
  drain_snap   := false;
  gpu_left     := GPU_WRITES;
  host_left    := HOST_WRITES;
end;

-- ----------------------------------------------------------------------------
-- Core requests
-- ----------------------------------------------------------------------------

ruleset c: CoreId; l: LineId; s: Scope do
  rule "core load"
    (ROLES -> (c = 0 & s = DEV) | (c = 1 & s = SYS)) &
    ops_left[c] > 0 & core[c].fence = F_NONE & core[c].req_n < QUEUE_DEPTH & core[c].reads < MAX_READS
  ==>
  var r: Request; bypass: boolean;
  begin
    ops_left[c] := ops_left[c] - 1;
    bypass := FIX_L1_SCOPED_LOADS & s != WG;
    if core[c].l1[l].valid & !bypass then
      CheckLoad(c, l, s, core[c].l1[l].data);
    else
      if bypass then
        undefine core[c].l1[l].data;
        core[c].l1[l].valid := false;
        if core[c].mshr.busy & core[c].mshr.line = l then
          core[c].mshr.closed := true;
        endif;
      endif;
      undefine r;
      r.kind    := LOAD;
      r.scope   := s;
      r.core    := c;
      r.line    := l;
      r.refetch := false;
      r.alloc   := !core[c].mshr.busy & !bypass;
      if r.alloc then
        core[c].mshr.busy   := true;
        core[c].mshr.line   := l;
        core[c].mshr.epoch  := core[c].epoch;
        core[c].mshr.closed := false;
      endif;
      issue_seq[c][l] := (issue_seq[c][l] + 1) % SEQS;
      r.seq := issue_seq[c][l];
      core[c].reads := core[c].reads + 1;
      Send(c, r);
    endif;
  end;
endruleset;

ruleset c: CoreId; l: LineId; b: ByteId; s: Scope; k: OpKind do
  rule "core store or atomic"
    (k = STORE | k = DATOMIC | k = SATOMIC) & s != WG &
    (k = SATOMIC -> s = SYS) & (k = DATOMIC -> s = DEV) &
    (ROLES -> c = 0 & s = DEV) &
    ops_left[c] > 0 & core[c].fence = F_NONE & core[c].req_n < QUEUE_DEPTH & gpu_left > 0 &
    core[c].writes < MAX_WRITES & (k != STORE -> core[c].reads < MAX_READS)
  ==>
  var r: Request;
  begin
    gpu_left := gpu_left - 1;
    ops_left[c] := ops_left[c] - 1;
    undefine core[c].l1[l].data;
    core[c].l1[l].valid := false;
    if core[c].mshr.busy & core[c].mshr.line = l then
      core[c].mshr.closed := true;
    endif;
    undefine r;
    r.kind    := k;
    r.scope   := s;
    r.core    := c;
    r.line    := l;
    r.byte    := b;
    r.refetch := false;
    r.alloc   := false;
    issue_seq[c][l] := (issue_seq[c][l] + 1) % SEQS;
    r.seq := issue_seq[c][l];
    core[c].writes := core[c].writes + 1;
    if k != STORE then
      core[c].reads := core[c].reads + 1;
    endif;
    Send(c, r);
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Fences
-- ----------------------------------------------------------------------------

procedure Publish(c: CoreId; s: Scope);
begin
  for l: LineId do
    for b: ByteId do
      pub_dev[l][b] := Max(pub_dev[l][b], own_last[c][l][b]);
      if s = SYS then
        pub_sys[l][b] := Max(pub_sys[l][b], own_sys[c][l][b]);
        unpublished[c][l][b] := false;
      endif;
    endfor;
  endfor;
end;

procedure EndFence(c: CoreId);
begin
  undefine core[c].scope;
  core[c].fence := F_NONE;
end;

ruleset c: CoreId; s: Scope do
  rule "core release"
    !ROLES & s != WG & core[c].fence = F_NONE
  ==>
  begin
    core[c].fence := F_REL;
    core[c].scope := s;
  end;

  -- Floors are raised when the acquire starts, which is after every earlier
  -- read has completed and before any later load can be issued.
  rule "core acquire"
    (ROLES -> c = 1 & s = SYS) &
    s != WG & core[c].fence = F_NONE & core[c].reads = 0
  ==>
  begin
    core[c].fence := F_ACQ;
    core[c].scope := s;
    for l: LineId do
      for b: ByteId do
        floor_dev[c][l][b] := Max(floor_dev[c][l][b], pub_dev[l][b]);
        if s = SYS then
          floor_sys[c][l][b] := Max(floor_sys[c][l][b], pub_sys[l][b]);
        endif;
      endfor;
    endfor;
  end;
endruleset;

ruleset c: CoreId do
  rule "release drained at core"
    core[c].fence = F_REL & core[c].reads = 0 & core[c].writes = 0 &
    core[c].req_n < QUEUE_DEPTH
  ==>
  var r: Request;
  begin
    if core[c].scope = DEV then
      Publish(c, DEV);
      undefine core[c].scope;
      core[c].fence := F_NONE;
    else
      undefine r;
      r.kind := RELEASE;
      r.core := c;
      Send(c, r);
      core[c].fence := F_REL_WAIT;
    endif;
  end;

  -- The epoch may not advance onto the value held by an open MSHR.
  rule "acquire invalidates L1"
    core[c].fence = F_ACQ & core[c].reads = 0 & core[c].req_n < QUEUE_DEPTH &
    !(core[c].mshr.busy & core[c].mshr.epoch = (core[c].epoch + 1) % L1_EPOCHS)
  ==>
  var r: Request;
  begin
    for l: LineId do
      core[c].l1[l].valid := false;
      undefine core[c].l1[l].data;
    endfor;
    core[c].epoch := (core[c].epoch + 1) % L1_EPOCHS;
    if core[c].scope = DEV then
      EndFence(c);
    else
      undefine r;
      r.kind := ACQUIRE;
      r.core := c;
      Send(c, r);
      core[c].fence := F_ACQ_WAIT;
    endif;
  end;

  rule "core response"
    core[c].resp_n > 0
  ==>
  var p: Response;
  begin
    p := core[c].resp[0];
    PopResponse(c);
    if p.kind = R_LOAD then
      assert core[c].reads > 0 "load response without a load";
      core[c].reads := core[c].reads - 1;
      if p.alloc then
        assert core[c].mshr.busy & core[c].mshr.line = p.line "fill without an MSHR";
        if core[c].mshr.epoch = core[c].epoch & !core[c].mshr.closed then
          for b: ByteId do
            assert p.data[b] >= floor_dev[c][p.line][b] "L1 installs data older than its acquire";
          endfor;
          core[c].l1[p.line].valid := true;
          core[c].l1[p.line].data  := p.data;
        endif;
        undefine core[c].mshr;
        core[c].mshr.busy := false;
      endif;
    elsif p.kind = R_ACK then
      assert core[c].writes > 0 "store ack without a store";
      core[c].writes := core[c].writes - 1;
    elsif p.kind = R_ATOMIC then
      assert core[c].reads > 0 & core[c].writes > 0 "atomic response without an atomic";
      core[c].reads  := core[c].reads - 1;
      core[c].writes := core[c].writes - 1;
    else
      if core[c].fence = F_REL_WAIT then
        Publish(c, SYS);
        undefine core[c].scope;
        core[c].fence := F_NONE;
      elsif core[c].fence = F_ACQ_WAIT then
        EndFence(c);
      else
        error "fence response without a fence";
      endif;
    endif;
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Slice ingress
-- ----------------------------------------------------------------------------

ruleset c: CoreId do
  rule "slice takes request"
    core[c].req_n > 0 &
    (core[c].req[0].kind = RELEASE |
     -- an acquire that must advance waits at the head while the next
     -- epoch is the floor
     (core[c].req[0].kind = ACQUIRE & (!stamp | (epoch + 1) % EPOCHS != floor) &
      RespSpace(c)) |
     (core[c].req[0].kind != RELEASE & core[c].req[0].kind != ACQUIRE &
      CanAccept(core[c].req[0])))
  ==>
  var r: Request; dummy: Data;
  begin
    r := core[c].req[0];
    if r.kind = RELEASE then
      assert !rel_pending[c] & !drain_cover[c] "second release from one core";
      rel_pending[c] := true;
      PopRequest(c);
    elsif r.kind = ACQUIRE then
      -- Without a fill since the last advance no S line with F set holds
      -- the epoch, and clearing the current bits is enough
      if stamp then
        epoch := (epoch + 1) % EPOCHS;
        stamp := false;
      endif;
      for l: LineId do
        if mshr[l].state = M_READ | mshr[l].state = M_FILL | mshr[l].state = M_REPLAY then
          mshr[l].current := false;
        endif;
      endfor;
      for e: WbId do
        if wb[e].busy then
          wb[e].current := false;
        endif;
      endfor;
      slice_floor := pub_sys;
      undefine dummy;
      Respond(c, R_FENCE, 0, false, dummy);
      PopRequest(c);
    else
      PopRequest(c);
      Access(r);
    endif;
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- MSHR progress
-- ----------------------------------------------------------------------------

ruleset l: LineId do
  rule "write-back clears for read"
    mshr[l].state = M_WAIT_WB & !WbForLine(l)
  ==>
  begin
    IssueRead(l);
  end;

  rule "memory serves read"
    mshr[l].state = M_READ
  ==>
  begin
    mshr[l].fill  := mem[l];
    mshr[l].state := M_FILL;
  end;

  rule "fill"
    mshr[l].state = M_FILL &
    RespSpace(mshr[l].tgt[0].core)
  ==>
  var fresh: boolean;
  begin
    assert line[l].V "fill for an unallocated way";
    for b: ByteId do
      if !mshr[l].merge[b] then
        line[l].data[b] := mshr[l].fill[b];
      endif;
    endfor;
    fresh := mshr[l].current;
    if FIX_FORWARD_REFETCH & mshr[l].fwd_non_s & line[l].S then
      fresh := false;
    endif;
    line[l].F := fresh;
    line[l].E := epoch;
    if line[l].S & fresh then
      stamp := true;
    endif;
    undefine mshr[l].fill;
    undefine mshr[l].merge;

    -- Leading loads take the merged line, one response per rule firing.
    if mshr[l].tgt[0].kind = LOAD then
      DoLoad(mshr[l].tgt[0]);
      PopTarget(l);
      while mshr[l].count > 0 & mshr[l].tgt[0].kind = LOAD & !mshr[l].tgt[0].refetch &
            RespSpace(mshr[l].tgt[0].core) do
        DoLoad(mshr[l].tgt[0]);
        PopTarget(l);
      end;
    endif;
    NextTarget(l);
  end;

  rule "re-issued target"
    mshr[l].state = M_REPLAY & RespSpace(mshr[l].tgt[0].core) &
    (mshr[l].tgt[0].kind = SATOMIC -> (!(line[l].V & Dirty(l)) | WbCanTake(l)))
  ==>
  var r: Request; served: boolean;
  begin
    r := mshr[l].tgt[0];
    PopTarget(l);
    served := true;
    if r.kind = STORE then
      DoStore(r);
    elsif r.kind = SATOMIC then
      mshr[l].count := mshr[l].count + 1;
      for i := TARGETS-1 to 1 by -1 do
        mshr[l].tgt[i] := mshr[l].tgt[i-1];
      endfor;
      mshr[l].tgt[0] := r;
      StartSystemAtomic(l);
      served := false;
    elsif FIX_TARGETS_FRESH | Hit(l, r.scope) then
      if r.kind = LOAD then
        DoLoad(r);
      else
        DoDeviceAtomic(r);
      endif;
    else
      -- Earlier rule: a miss rejoins its own list at the tail.
      Join(r);
    endif;
    if served then
      NextTarget(l);
    endif;
  end;

  -- The far atomic is performed in memory by the interconnect.
  rule "far atomic"
    mshr[l].state = M_ATOMIC_WB & RespSpace(mshr[l].tgt[0].core) &
    (FIX_FAR_WAITS_WB -> !WbForLine(l)) &
    (mshr[l].wb_entry != WB_ENTRIES -> !wb[mshr[l].wb_entry].busy)
  ==>
  var r: Request; old: Data; v: Value; dummy: Data;
  begin
    r := mshr[l].tgt[0];
    assert r.kind = SATOMIC "far atomic without a system atomic";
    CheckOrder(r);
    old := mem[l];
    CheckByte(r.core, l, r.byte, SYS, old[r.byte]);
    GpuWrite(r.core, l, r.byte, SYS, true, v);
    assert v > mem[l][r.byte] "far atomic older than memory";
    mem[l][r.byte] := v;
    Respond(r.core, R_ATOMIC, l, false, old);
    PopTarget(l);
    mshr[l].wb_entry := WB_ENTRIES;
    if mshr[l].count = 0 then
      mshr[l] := ClearMshr();
    else
      -- Re-armed as a fill with an empty merge mask.
      mshr[l].tgt[0].refetch := false;
      AllocLine(l, SYS);
      IssueRead(l);
    endif;
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Eviction, write-back and memory
-- ----------------------------------------------------------------------------

ruleset l: LineId do
  rule "evict"
    line[l].V & mshr[l].state = M_IDLE & (Dirty(l) -> WbCanTake(l))
  ==>
  begin
    if Dirty(l) then
      WriteBackLine(l);
    endif;
    line[l] := ClearLine();
  end;
endruleset;

ruleset e: WbId do
  rule "issue write"
    wb[e].busy & !wb[e].issued &
    !(exists f: WbId do wb[f].busy & wb[f].issued & wb[f].line = wb[e].line endexists)
  ==>
  begin
    wb[e].issued := true;
  end;

  rule "write response"
    wb[e].busy & wb[e].issued
  ==>
  begin
    MemoryWrite(wb[e].line, wb[e].data, wb[e].strobe);
    wb[e] := ClearWb();
    drain_wait[e] := false;
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Release drain
-- ----------------------------------------------------------------------------

rule "drain starts"
  !drain_busy & exists c: CoreId do rel_pending[c] endexists
==>
begin
  drain_busy := true;
  for c: CoreId do
    drain_cover[c] := rel_pending[c];
    rel_pending[c] := false;
  endfor;
  if overflow then
    for l: LineId do
      drain_lines[l] := true;
    endfor;
  else
    for i := 0 to JOURNAL_SIZE-1 do
      if i < journal_n then
        if journal[i] != LINES then
          drain_lines[journal[i]] := true;
        endif;
      endif;
    endfor;
  endif;
  drain_walk := overflow;
  overflow   := false;
  journal_n := 0;
  undefine journal;
end;

ruleset l: LineId do
  rule "drain writes back line"
    drain_busy & drain_lines[l] &
    (line[l].V & line[l].S & Dirty(l) -> WbCanTake(l))
  ==>
  begin
    if line[l].V & line[l].S & Dirty(l) then
      WriteBackLine(l);
      if !line[l].F & mshr[l].state = M_IDLE then
        line[l] := ClearLine();
      endif;
    elsif line[l].V & drain_walk then
      line[l].J := false;
    endif;
    drain_lines[l] := false;
  end;
endruleset;

rule "drain snapshots write-backs"
  drain_busy & !(exists l: LineId do drain_lines[l] endexists) &
  !(exists e: WbId do drain_wait[e] endexists) &
  (exists c: CoreId do drain_cover[c] endexists) & !drain_snap
==>
begin
  for e: WbId do
    drain_wait[e] := wb[e].busy;
  endfor;
  drain_snap := true;
end;

ruleset c: CoreId do
  rule "drain acknowledges release"
    drain_busy & drain_snap & drain_cover[c] & RespSpace(c) &
    !(exists l: LineId do drain_lines[l] endexists) &
    !(exists e: WbId do drain_wait[e] endexists)
  ==>
  var dummy: Data;
  begin
    undefine dummy;
    Respond(c, R_FENCE, 0, false, dummy);
    drain_cover[c] := false;
    if !(exists d: CoreId do drain_cover[d] endexists) then
      drain_busy := false;
      drain_walk := false;
      drain_snap := false;
    endif;
  end;
endruleset;

-- Entries of lines outside the model fill the journal, so that appends can
-- overflow and releases fall back to the walk.
rule "journal takes another line"
  journal_n < JOURNAL_SIZE
==>
begin
  journal[journal_n] := LINES;
  journal_n := journal_n + 1;
end;

-- ----------------------------------------------------------------------------
-- Scrubber
-- ----------------------------------------------------------------------------

-- The scrubber is only run while an acquire waits on the floor. Passes in
-- other idle slots retire lines earlier and add no new behaviour.
rule "scrub line"
  exists c: CoreId do
    core[c].req_n > 0 & core[c].req[0].kind = ACQUIRE
  endexists &
  stamp & (epoch + 1) % EPOCHS = floor
==>
var l: LineId;
begin
  l := scrub_pos;
  if l = 0 then
    scrub_start := epoch;
  endif;
  if line[l].V & line[l].S & line[l].E != epoch then
    -- A way locked by an MSHR only loses F, because it cannot be freed.
    line[l].F := false;
    if !Dirty(l) & mshr[l].state = M_IDLE then
      line[l] := ClearLine();
    endif;
  endif;
  if l = LINES-1 then
    floor := scrub_start;
    scrub_pos := 0;
    undefine scrub_start;
  else
    scrub_pos := l + 1;
  endif;
end;

-- ----------------------------------------------------------------------------
-- Host
-- ----------------------------------------------------------------------------

ruleset l: LineId; b: ByteId do
  rule "host writes memory"
    host_left > 0 & !host_locked[l][b] & dirty_ver[l][b] = 0 &
    !(exists c: CoreId do unpublished[c][l][b] endexists)
  ==>
  begin
    host_left := host_left - 1;
    ver[l][b] := ver[l][b] + 1;
    mem[l][b] := ver[l][b];
    pub_sys[l][b] := ver[l][b];
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "host sees every released byte"
  forall l: LineId do forall b: ByteId do
    mem[l][b] >= pub_sys[l][b]
  endforall endforall;

invariant "no dirty byte lost"
  forall l: LineId do forall b: ByteId do
    dirty_ver[l][b] != 0 ->
      ((line[l].V & line[l].mask[b] & line[l].data[b] = dirty_ver[l][b]) |
       exists e: WbId do
         wb[e].busy & wb[e].line = l & wb[e].strobe[b] & wb[e].data[b] = dirty_ver[l][b]
       endexists)
  endforall endforall;

invariant "fresh system line newer than last acquire"
  forall l: LineId do
    (line[l].V & line[l].F & line[l].S & line[l].E = epoch & mshr[l].state = M_IDLE) ->
      forall b: ByteId do
        line[l].mask[b] | line[l].data[b] >= slice_floor[l][b]
      endforall
  endforall;

invariant "journaled or walked"
  forall l: LineId do
    (line[l].V & line[l].S & Dirty(l)) -> (line[l].J | drain_lines[l])
  endforall;

liveness "every fence completes"
  forall c: CoreId do core[c].fence = F_NONE endforall;

liveness "every miss completes"
  forall l: LineId do mshr[l].state = M_IDLE endforall;

liveness "every write-back completes"
  forall e: WbId do !wb[e].busy endforall;
