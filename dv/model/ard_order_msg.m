-- Request queue ordering, message level

const
  ECC_ON              : true;
  MERGE_YOUNGEST_ONLY : true;
  FILL_BEFORE_PARENT  : true;
  ECC_RESERVE_PRIVATE : true;
  WB_CLEARS_AT_COPY   : true;
  WB_FREES_IF_CLEAN   : true;
  SCRUB_CHECKS_WRITES : true;

  WRITES     : 3;
  READS      : 2;
  SCRUBS     : 0;
  EVICTIONS  : 1;
  SBE_FAULTS : 0;
  DBE_FAULTS : 0;

  PORT_RD_ENTRIES : 2;
  PORT_WR_ENTRIES : 2;
  INT_RD_ENTRIES  : 1;
  INT_WR_ENTRIES  : 1;
  ECC_RD_ENTRIES  : 1;
  ECC_WR_ENTRIES  : 1;
  PORT_LINES      : 3;

  QSIZE : PORT_RD_ENTRIES + PORT_WR_ENTRIES + INT_RD_ENTRIES + INT_WR_ENTRIES
          + ECC_RD_ENTRIES + ECC_WR_ENTRIES;
  BYTES : 3;
  WORDS : 2;

type
  LineId  : scalarset(PORT_LINES);
  ByteIdx : 0..BYTES-1;
  WordIdx : 0..WORDS-1;
  Ver     : 0..WRITES;
  Slot    : 0..QSIZE-1;
  Pos     : 0..QSIZE;
  MaskCode : 1..7;
  WriteCode : 0..4;
  ReadCode : 0..3;

  Mask    : array [ByteIdx] of boolean;
  WordSet : array [WordIdx] of boolean;
  Bytes   : array [ByteIdx] of Ver;

  -- check byte of one word, kept as the data it was encoded from
  Check : record
    d0     : Ver;
    d1     : Ver;
    poison : boolean;
  end;
  Checks : array [WordIdx] of Check;

  Kind : enum { PORT_RD, PORT_WR, RMW_FILL, SCRUB_RD, SCRUB_WB, ECC_FILL, ECC_WB };

  Entry : record
    kind    : Kind;
    mask    : Mask;
    buf     : LineId;
    picked  : boolean;
    rmw     : boolean;
    copying : boolean;
    src     : LineId;
    srcmask : Mask;
    poison  : WordSet;
    pinned  : boolean;
    issued  : boolean;
    expect  : Bytes;
    ins_at  : Ver;
    data    : Bytes;
    bad     : WordSet;
    sbe     : WordSet;
    dirtied : boolean;
    cmask   : WordSet;
    checks  : Checks;
  end;

  CacheState : enum { ABSENT, PRESENT, EVICTING };

var
  q    : array [Slot] of Entry;
  qlen : Pos;

  line_used : array [LineId] of boolean;
  line_data : array [LineId] of Bytes;

  dram_data  : Bytes;
  dram_check : Checks;
  dram_sbe   : WordSet;
  dram_dbe   : WordSet;

  cache_state : CacheState;
  cache_valid : WordSet;
  cache_dirty : WordSet;
  cache_check : Checks;

  visible     : Bytes;
  written     : array [Ver] of Mask;
  dbe_seen    : WordSet;
  inserted    : Ver;
  writes_left : 0..WRITES;
  reads_left  : 0..READS;
  reads_done  : 0..READS;
  scrubs_left : 0..SCRUBS;
  evicts_left : 0..EVICTIONS;
  sbe_left    : 0..SBE_FAULTS;
  dbe_left    : 0..DBE_FAULTS;

-- byte and word geometry

function WordOf(b : ByteIdx) : WordIdx;
begin
  if b < 2 then return 0; else return 1; endif;
end;

function MaskOf(code : MaskCode) : Mask;
var m : Mask;
begin
  m[0] := code % 2 = 1;
  m[1] := (code / 2) % 2 = 1;
  m[2] := (code / 4) % 2 = 1;
  return m;
end;

-- writes cover the line, one word, or split a word
function WriteMask(code : WriteCode) : Mask;
begin
  switch code
    case 0: return MaskOf(7);
    case 1: return MaskOf(3);
    case 2: return MaskOf(4);
    case 3: return MaskOf(1);
  else
    return MaskOf(5);
  endswitch;
end;

-- reads ask for the whole line, one word or one byte
function ReadMask(code : ReadCode) : Mask;
begin
  switch code
    case 0: return MaskOf(7);
    case 1: return MaskOf(3);
    case 2: return MaskOf(2);
  else
    return MaskOf(4);
  endswitch;
end;

function FullMask() : Mask;
var m : Mask;
begin
  for b : ByteIdx do m[b] := true; endfor;
  return m;
end;

function Covers(a : Mask; b : Mask) : boolean;
begin
  return forall i : ByteIdx do b[i] -> a[i] endforall;
end;

function TouchesWord(m : Mask; w : WordIdx) : boolean;
begin
  return exists b : ByteIdx do WordOf(b) = w & m[b] endexists;
end;

function CoversWord(m : Mask; w : WordIdx) : boolean;
begin
  return forall b : ByteIdx do WordOf(b) = w -> m[b] endforall;
end;

-- a write whose strobes split a word needs read-modify-write with ECC on
function SplitsWord(m : Mask) : boolean;
begin
  return exists w : WordIdx do TouchesWord(m, w) & !CoversWord(m, w) endexists;
end;

function Encode(d : Bytes; w : WordIdx; poison : boolean) : Check;
var c : Check;
begin
  if w = 0 then
    c.d0 := d[0];
    c.d1 := d[1];
  else
    c.d0 := d[2];
    c.d1 := 0;
  endif;
  c.poison := poison;
  return c;
end;

function Matches(c : Check; d : Bytes; w : WordIdx) : boolean;
var e : Check;
begin
  e := Encode(d, w, false);
  return c.d0 = e.d0 & c.d1 = e.d1;
end;

-- queue classification

function IsRead(k : Kind) : boolean;
begin
  return k = PORT_RD | k = RMW_FILL | k = SCRUB_RD | k = ECC_FILL;
end;

function IsWrite(k : Kind) : boolean;
begin
  return k = PORT_WR | k = SCRUB_WB | k = ECC_WB;
end;

function OnEccLine(k : Kind) : boolean;
begin
  return k = ECC_FILL | k = ECC_WB;
end;

function SameLine(a : Kind; b : Kind) : boolean;
begin
  return OnEccLine(a) = OnEccLine(b);
end;

function Count(k : Kind) : Pos;
var n : Pos;
begin
  n := 0;
  for i : Slot do
    if i < qlen then
      if q[i].kind = k then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function PortRdFree() : boolean;
begin
  return Count(PORT_RD) < PORT_RD_ENTRIES;
end;

function PortWrFree() : boolean;
begin
  return Count(PORT_WR) < PORT_WR_ENTRIES;
end;

-- RMW fills and scrub reads share the internal entries, never the ECC reserve
function IntRdFree() : boolean;
begin
  if ECC_RESERVE_PRIVATE then
    return Count(RMW_FILL) + Count(SCRUB_RD) < INT_RD_ENTRIES;
  else
    return Count(RMW_FILL) + Count(SCRUB_RD) + Count(ECC_FILL)
           < INT_RD_ENTRIES + ECC_RD_ENTRIES;
  endif;
end;

function EccRdFree() : boolean;
begin
  if ECC_RESERVE_PRIVATE then
    return Count(ECC_FILL) < ECC_RD_ENTRIES;
  else
    return IntRdFree();
  endif;
end;

function IntWrFree() : boolean;
begin
  return Count(SCRUB_WB) < INT_WR_ENTRIES;
end;

function OlderWrite(i : Slot) : boolean;
begin
  return exists j : Slot do
    j < i & IsWrite(q[j].kind) & SameLine(q[j].kind, q[i].kind)
  endexists;
end;

function OlderReadWaiting(i : Slot) : boolean;
begin
  return exists j : Slot do
    j < i & IsRead(q[j].kind) & SameLine(q[j].kind, q[i].kind) & !q[j].issued
  endexists;
end;

function WaitsForWrite(i : Slot) : boolean;
begin
  return IsRead(q[i].kind) & !q[i].issued & OlderWrite(i);
end;

function DataReadWaits() : boolean;
begin
  return exists i : Slot do
    i < qlen & !OnEccLine(q[i].kind) & WaitsForWrite(i)
  endexists;
end;

function YoungestDataWrite() : Pos;
var y : Pos;
begin
  y := QSIZE;
  for i : Slot do
    if i < qlen then
      if IsWrite(q[i].kind) & !OnEccLine(q[i].kind) then y := i; endif;
    endif;
  endfor;
  return y;
end;

function Locked(i : Slot) : boolean;
begin
  return q[i].picked | q[i].rmw | q[i].copying;
end;

function HasDependentRead(i : Slot) : boolean;
begin
  return exists j : Slot do
    j > i & j < qlen & IsRead(q[j].kind) & !OnEccLine(q[j].kind) & !q[j].issued
    & !(exists k : Slot do k > i & k < j & IsWrite(q[k].kind)
                           & !OnEccLine(q[k].kind) endexists)
  endexists;
end;

function Mergeable(i : Slot) : boolean;
begin
  return q[i].kind = PORT_WR & !Locked(i) & !HasDependentRead(i);
end;

function MergeTarget() : Pos;
var y : Pos;
begin
  y := YoungestDataWrite();
  if MERGE_YOUNGEST_ONLY then
    if y < QSIZE then
      if !Mergeable(y) then y := QSIZE; endif;
    endif;
  else
    y := QSIZE;
    for i : Slot do
      if i < qlen then
        if q[i].kind = PORT_WR then
          if Mergeable(i) then y := i; endif;
        endif;
      endif;
    endfor;
  endif;
  return y;
end;

-- ECC cache

function NeedsWord(i : Slot; w : WordIdx) : boolean;
begin
  if q[i].kind = PORT_RD then
    return TouchesWord(q[i].mask, w);
  else
    return true;
  endif;
end;

function ChecksReady(i : Slot) : boolean;
begin
  return forall w : WordIdx do NeedsWord(i, w) -> cache_valid[w] endforall;
end;

function Pinned() : boolean;
begin
  return exists i : Slot do i < qlen & q[i].pinned endexists;
end;

function FillWanted() : boolean;
begin
  return exists i : Slot do
    i < qlen & q[i].pinned & IsRead(q[i].kind) & !q[i].issued & !ChecksReady(i)
  endexists;
end;

procedure Allocate();
begin
  if cache_state = ABSENT then
    cache_state := PRESENT;
    for w : WordIdx do
      cache_valid[w] := false;
      cache_dirty[w] := false;
      undefine cache_check[w];
    endfor;
  endif;
end;

procedure FreeCacheLine();
begin
  cache_state := ABSENT;
  undefine cache_valid;
  undefine cache_dirty;
  undefine cache_check;
end;

-- queue storage

procedure Blank(var e : Entry);
begin
  undefine e;
  e.picked := false;
  e.rmw := false;
  e.copying := false;
  e.pinned := false;
  e.issued := false;
end;

procedure Append(e : Entry);
begin
  assert qlen < QSIZE "queue overflow";
  q[qlen] := e;
  qlen := qlen + 1;
end;

procedure InsertAt(p : Slot; e : Entry);
begin
  assert qlen < QSIZE "queue overflow";
  for i := QSIZE - 1 to 1 by -1 do
    if i > p & i <= qlen then q[i] := q[i - 1]; endif;
  endfor;
  q[p] := e;
  qlen := qlen + 1;
end;

procedure Remove(p : Slot);
begin
  for i : Slot do
    if i >= p & i + 1 < qlen then q[i] := q[i + 1]; endif;
  endfor;
  qlen := qlen - 1;
  undefine q[qlen];
end;

procedure AppendFill();
var e : Entry;
begin
  Blank(e);
  e.kind := RMW_FILL;
  e.pinned := true;
  Allocate();
  Append(e);
end;

procedure FreeLine(l : LineId);
begin
  if !line_used[l] then error "write-buffer line freed twice"; endif;
  line_used[l] := false;
  undefine line_data[l];
end;

-- decode one word of a DRAM read with the check byte taken at RD issue; a poisoned word is
-- uncorrectable even with a single-bit error, because the poison pattern has odd weight and no
-- column of the check matrix has that weight
function Uncorrectable(w : WordIdx; c : Check) : boolean;
begin
  if !ECC_ON then return false; endif;
  if dram_dbe[w] | c.poison then return true; endif;
  if !Matches(c, dram_data, w) then error "read decoded with a stale check byte"; endif;
  return false;
end;

-- reads check their data against the shadow at their insert point
procedure CheckRead(mask : Mask; data : Bytes; bad : WordSet; expect : Bytes; ins_at : Ver);
begin
  for b : ByteIdx do
    if mask[b] then
      if bad[WordOf(b)] then
        if !dbe_seen[WordOf(b)] then error "SLVERR without an uncorrectable fault"; endif;
      else
        if !(data[b] = expect[b]
             | (data[b] > ins_at & written[data[b]][b])) then
          error "read returned a value that AXI ordering forbids";
        endif;
        if data[b] != expect[b] then
          error "read does not see the last write inserted before it";
        endif;
      endif;
    endif;
  endfor;
end;

startstate "reset"
begin
  for i : Slot do undefine q[i]; endfor;
  qlen := 0;
  for l : LineId do
    line_used[l] := false;
    undefine line_data[l];
  endfor;
  for b : ByteIdx do
    dram_data[b] := 0;
    visible[b] := 0;
  endfor;
  for w : WordIdx do
    dram_check[w] := Encode(dram_data, w, false);
    dram_sbe[w] := false;
    dram_dbe[w] := false;
    dbe_seen[w] := false;
  endfor;
  if !ECC_ON then undefine dram_check; endif;
  FreeCacheLine();
  for v : Ver do undefine written[v]; endfor;
  inserted := 0;
  writes_left := WRITES;
  reads_left := READS;
  reads_done := 0;
  if ECC_ON then
    scrubs_left := SCRUBS;
    evicts_left := EVICTIONS;
    sbe_left := SBE_FAULTS;
    dbe_left := DBE_FAULTS;
  else
    scrubs_left := 0;
    evicts_left := 0;
    sbe_left := 0;
    dbe_left := 0;
  endif;
end;

-- write insert: merge, new entry or hold, then B

function MergedMask(m : Mask; t : Pos) : Mask;
var r : Mask;
begin
  r := m;
  if t < QSIZE then
    for b : ByteIdx do
      if q[t].mask[b] then r[b] := true; endif;
    endfor;
  endif;
  return r;
end;

function InsertTarget(m : Mask) : Pos;
var t : Pos;
begin
  t := MergeTarget();
  if t < QSIZE then
    if ECC_ON & SplitsWord(MergedMask(m, t)) & !IntRdFree() then t := QSIZE; endif;
  endif;
  return t;
end;

function LineFree() : boolean;
begin
  return exists l : LineId do !line_used[l] endexists;
end;

-- a write is held in its port while a read of the line waits for a write
function Insertable(m : Mask) : boolean;
begin
  if DataReadWaits() | !LineFree() then return false; endif;
  if InsertTarget(m) < QSIZE then return true; endif;
  return PortWrFree() & !(ECC_ON & SplitsWord(m) & !IntRdFree());
end;

ruleset code : WriteCode; l : LineId do
  rule "write insert"
    writes_left > 0 & Insertable(WriteMask(code)) & !line_used[l]
  ==>
  var t : Pos;
      e : Entry;
      m : Mask;
      merged : Mask;
      v : Ver;
      rmw : boolean;
  begin
    m := WriteMask(code);
    writes_left := writes_left - 1;
    line_used[l] := true;
    undefine line_data[l];
    t := InsertTarget(m);
    merged := MergedMask(m, t);
    rmw := ECC_ON & SplitsWord(merged);

    -- version and shadow at the B response
    inserted := inserted + 1;
    v := inserted;
    written[v] := m;
    for b : ByteIdx do
      if m[b] then
        line_data[l][b] := v;
        visible[b] := v;
      endif;
    endfor;
    for i : Slot do
      if i < qlen then
        if q[i].kind = SCRUB_RD then q[i].dirtied := true; endif;
      endif;
    endfor;

    if t < QSIZE then
      if Covers(m, q[t].mask) then
        -- covering merge adopts the new line
        FreeLine(q[t].buf);
        q[t].buf := l;
        for w : WordIdx do
          if CoversWord(m, w) then q[t].poison[w] := false; endif;
        endfor;
      else
        q[t].copying := true;
        q[t].src := l;
        q[t].srcmask := m;
      endif;
      q[t].mask := merged;
      if rmw then
        q[t].rmw := true;
        Blank(e);
        e.kind := RMW_FILL;
        e.pinned := true;
        Allocate();
        if FILL_BEFORE_PARENT then
          InsertAt(t, e);
        else
          InsertAt(t + 1, e);
        endif;
      endif;
    else
      if rmw & FILL_BEFORE_PARENT then AppendFill(); endif;
      Blank(e);
      e.kind := PORT_WR;
      e.mask := m;
      e.buf := l;
      e.rmw := rmw;
      for w : WordIdx do e.poison[w] := false; endfor;
      Append(e);
      if rmw & !FILL_BEFORE_PARENT then AppendFill(); endif;
    endif;
  end;
endruleset;

-- merge copy completes

ruleset i : Slot do
  rule "merge copy done"
    i < qlen & q[i].kind = PORT_WR & q[i].copying
  ==>
  begin
    if !line_used[q[i].src] then error "merge copy from a free line"; endif;
    for b : ByteIdx do
      if q[i].srcmask[b] then
        line_data[q[i].buf][b] := line_data[q[i].src][b];
      endif;
    endfor;
    for w : WordIdx do
      if CoversWord(q[i].srcmask, w) then q[i].poison[w] := false; endif;
    endfor;
    FreeLine(q[i].src);
    q[i].copying := false;
    undefine q[i].src;
    undefine q[i].srcmask;
  end;
endruleset;

-- AR: forward from the youngest write or queue the read

ruleset code : ReadCode do
  rule "port read insert"
    reads_left > 0 & PortRdFree()
  ==>
  var y : Pos;
      e : Entry;
      bad : WordSet;
      fwd : boolean;
  begin
    reads_left := reads_left - 1;
    y := YoungestDataWrite();
    Blank(e);
    e.kind := PORT_RD;
    e.mask := ReadMask(code);
    e.expect := visible;
    e.ins_at := inserted;

    fwd := false;
    if y < QSIZE then
      if q[y].kind = PORT_WR then
        fwd := !Locked(y) & Covers(q[y].mask, e.mask);
      endif;
    endif;

    if fwd then
      -- answer from the buffer line
      for w : WordIdx do bad[w] := q[y].poison[w]; endfor;
      CheckRead(e.mask, line_data[q[y].buf], bad, e.expect, e.ins_at);
      reads_done := reads_done + 1;
    else
      if ECC_ON then
        Allocate();
        e.pinned := true;
      endif;
      Append(e);
    endif;
  end;
endruleset;

-- RD issue for port reads, RMW fills and scrub reads

ruleset i : Slot do
  rule "data read issue"
    i < qlen & IsRead(q[i].kind) & !OnEccLine(q[i].kind) & !q[i].issued
    & !OlderWrite(i) & (!ECC_ON | ChecksReady(i))
  ==>
  var bad : WordSet;
      c : Check;
  begin
    if ECC_ON & !q[i].pinned then error "read issued without its ECC line"; endif;
    for w : WordIdx do
      bad[w] := false;
      if ECC_ON & NeedsWord(i, w) then
        c := cache_check[w];
        bad[w] := Uncorrectable(w, c);
      endif;
    endfor;

    if q[i].kind = PORT_RD then
      CheckRead(q[i].mask, dram_data, bad, q[i].expect, q[i].ins_at);
      reads_done := reads_done + 1;
      Remove(i);
    else
      q[i].issued := true;
      q[i].pinned := false;
      q[i].data := dram_data;
      q[i].bad := bad;
      if q[i].kind = SCRUB_RD then q[i].sbe := dram_sbe; endif;
    endif;
  end;
endruleset;

-- RMW fill data: merge under the inverted mask, parent becomes a full write

ruleset i : Slot do
  rule "rmw fill data"
    i < qlen & q[i].kind = RMW_FILL & q[i].issued
  ==>
  var p : Pos;
  begin
    if FILL_BEFORE_PARENT then p := i + 1; else p := i - 1; endif;
    if p >= qlen then error "RMW fill data without a parent"; endif;
    if q[p].kind != PORT_WR then error "RMW fill data without a parent"; endif;
    if !q[p].rmw then error "RMW fill data for a parent not waiting"; endif;
    alias par : q[p] do
      for b : ByteIdx do
        if !par.mask[b] then line_data[par.buf][b] := q[i].data[b]; endif;
      endfor;
      for w : WordIdx do
        if !CoversWord(par.mask, w) & q[i].bad[w] then par.poison[w] := true; endif;
      endfor;
      par.mask := FullMask();
      par.rmw := false;
    endalias;
    Remove(i);
  end;
endruleset;

-- scrubber

rule "scrub read insert"
  scrubs_left > 0 & IntRdFree()
==>
var e : Entry;
begin
  scrubs_left := scrubs_left - 1;
  Blank(e);
  e.kind := SCRUB_RD;
  e.dirtied := false;
  e.pinned := true;
  Allocate();
  Append(e);
end;

ruleset i : Slot do
  rule "scrub read data"
    i < qlen & q[i].kind = SCRUB_RD & q[i].issued
  ==>
  var e : Entry;
      fix : boolean;
  begin
    fix := (exists w : WordIdx do q[i].sbe[w] endexists)
           & !(exists w : WordIdx do q[i].bad[w] endexists)
           & !(SCRUB_CHECKS_WRITES & q[i].dirtied) & IntWrFree();
    Blank(e);
    if fix then
      e.kind := SCRUB_WB;
      e.mask := FullMask();
      e.data := q[i].data;
    endif;
    Remove(i);
    if fix then Append(e); endif;
  end;
endruleset;

-- WR issue of a data write: DRAM bytes and, with ECC, its check bytes

procedure WriteData(i : Slot);
var d : Bytes;
begin
  if q[i].kind = PORT_WR then
    d := line_data[q[i].buf];
  else
    d := q[i].data;
  endif;
  for b : ByteIdx do
    if q[i].mask[b] then dram_data[b] := d[b]; endif;
  endfor;

  if ECC_ON then
    if !q[i].pinned | cache_state = ABSENT then error "write encoded without its ECC line"; endif;
    for w : WordIdx do
      if TouchesWord(q[i].mask, w) then
        if !CoversWord(q[i].mask, w) then error "partial-word write reached DRAM with ECC on"; endif;
        dram_sbe[w] := false;
        dram_dbe[w] := false;
        cache_valid[w] := true;
        cache_dirty[w] := true;
        if q[i].kind = PORT_WR then
          cache_check[w] := Encode(d, w, q[i].poison[w]);
        else
          cache_check[w] := Encode(d, w, false);
        endif;
      endif;
    endfor;
  endif;

  if q[i].kind = PORT_WR then FreeLine(q[i].buf); endif;
  Remove(i);
end;

-- write pick, drop and WR issue

ruleset i : Slot do
  rule "write pick"
    i < qlen & IsWrite(q[i].kind) & !Locked(i)
    & !OlderWrite(i) & !OlderReadWaiting(i)
  ==>
  begin
    q[i].picked := true;
    if ECC_ON & !OnEccLine(q[i].kind) then
      Allocate();
      q[i].pinned := true;
    endif;
  end;

  rule "write drop"
    i < qlen & IsWrite(q[i].kind) & q[i].picked
  ==>
  begin
    q[i].picked := false;
    q[i].pinned := false;
  end;

  rule "write issue"
    i < qlen & IsWrite(q[i].kind) & q[i].picked
  ==>
  begin
    if q[i].copying | q[i].rmw then error "WR issued while locked"; endif;

    if q[i].kind = ECC_WB then
      if cache_state != EVICTING then error "write-back for a line not being evicted"; endif;
      for w : WordIdx do
        if q[i].cmask[w] then
          dram_check[w] := q[i].checks[w];
          if !WB_CLEARS_AT_COPY then cache_dirty[w] := false; endif;
        endif;
      endfor;
      Remove(i);
      if !Pinned()
         & (!WB_FREES_IF_CLEAN | !(exists w : WordIdx do cache_dirty[w] endexists)) then
        FreeCacheLine();
      else
        cache_state := PRESENT;
      endif;
    else
      WriteData(i);
    endif;
  end;
endruleset;

-- ECC line eviction, write-back and fill

rule "ecc evict"
  evicts_left > 0 & cache_state = PRESENT & !Pinned()
  & Count(ECC_FILL) = 0 & Count(ECC_WB) < ECC_WR_ENTRIES
==>
var e : Entry;
begin
  evicts_left := evicts_left - 1;
  if exists w : WordIdx do cache_dirty[w] endexists then
    -- the write-back copies the dirty bytes and clears their dirty bits at once
    Blank(e);
    e.kind := ECC_WB;
    for w : WordIdx do
      e.cmask[w] := cache_dirty[w];
      if cache_dirty[w] then e.checks[w] := cache_check[w]; endif;
      if WB_CLEARS_AT_COPY then cache_dirty[w] := false; endif;
    endfor;
    Append(e);
    cache_state := EVICTING;
  else
    FreeCacheLine();
  endif;
end;

rule "ecc fill insert"
  ECC_ON & cache_state != ABSENT & FillWanted()
  & Count(ECC_FILL) = 0 & EccRdFree()
==>
var e : Entry;
begin
  Blank(e);
  e.kind := ECC_FILL;
  Append(e);
end;

ruleset i : Slot do
  rule "ecc fill issue"
    i < qlen & q[i].kind = ECC_FILL & !q[i].issued & !OlderWrite(i)
  ==>
  begin
    q[i].issued := true;
    q[i].checks := dram_check;
  end;

  rule "ecc fill data"
    i < qlen & q[i].kind = ECC_FILL & q[i].issued
  ==>
  begin
    if cache_state = ABSENT then error "ECC fill data for an absent line"; endif;
    for w : WordIdx do
      if !cache_valid[w] then
        cache_valid[w] := true;
        cache_check[w] := q[i].checks[w];
      endif;
    endfor;
    Remove(i);
  end;
endruleset;

-- DRAM bit flips

ruleset w : WordIdx do
  rule "single-bit error"
    sbe_left > 0 & !dram_sbe[w] & !dram_dbe[w]
  ==>
  begin
    sbe_left := sbe_left - 1;
    dram_sbe[w] := true;
  end;

  rule "double-bit error"
    dbe_left > 0 & !dram_dbe[w]
  ==>
  begin
    dbe_left := dbe_left - 1;
    dram_sbe[w] := false;
    dram_dbe[w] := true;
    dbe_seen[w] := true;
  end;
endruleset;

function Quiet() : boolean;
begin
  return qlen = 0;
end;

rule "all done"
  Quiet() & writes_left = 0 & reads_left = 0 & scrubs_left = 0
==>
begin
end;

-- properties

invariant "every write-buffer line has exactly one owner"
  forall l : LineId do
    line_used[l] =
      ((exists i : Slot do i < qlen & q[i].kind = PORT_WR & q[i].buf = l endexists)
       | (exists i : Slot do i < qlen & q[i].kind = PORT_WR & q[i].copying & q[i].src = l endexists))
  endforall;

invariant "a buffer line is held by one entry or copy"
  forall i : Slot do forall j : Slot do
    (i < qlen & j < qlen & i != j & q[i].kind = PORT_WR & q[j].kind = PORT_WR)
    -> q[i].buf != q[j].buf
  endforall endforall;

invariant "reads complete once"
  reads_done + Count(PORT_RD) + reads_left = READS;

function Holds(l : LineId; b : ByteIdx; v : Ver) : boolean;
begin
  if isundefined(line_data[l][b]) then return false; endif;
  return line_data[l][b] = v;
end;

invariant "the last write to each byte is in DRAM or queued"
  forall b : ByteIdx do
    dram_data[b] = visible[b]
    | exists i : Slot do
        i < qlen & q[i].kind = PORT_WR
        & ((q[i].mask[b] & Holds(q[i].buf, b, visible[b]))
           | (q[i].copying & q[i].srcmask[b] & Holds(q[i].src, b, visible[b])))
      endexists
  endforall;

invariant "DRAM holds the last write when idle"
  Quiet() -> forall b : ByteIdx do dram_data[b] = visible[b] endforall;

invariant "check bytes match DRAM data when idle"
  (ECC_ON & Quiet()) ->
  forall w : WordIdx do
    ((cache_state != ABSENT & cache_valid[w])
       ? (Matches(cache_check[w], dram_data, w)
          & (!cache_check[w].poison | dbe_seen[w]))
       : (Matches(dram_check[w], dram_data, w)
          & (!dram_check[w].poison | dbe_seen[w])))
    & ((cache_state != ABSENT & cache_valid[w] & !cache_dirty[w])
       -> dram_check[w] = cache_check[w])
  endforall;

invariant "no pin outlives its request"
  Quiet() -> !Pinned();

