-- Request queue pipeline, cycle by cycle

const
  MERGE_YOUNGEST_ONLY : true;
  NEW_ENTRY_BYPASS    : true;
  CONFIRM_BYPASS      : true;
  PICK_RECHECK        : true;

  WRITES     : 4;
  READS      : 2;
  RD_ENTRIES : 2;
  WR_ENTRIES : 3;
  LINES      : 4;
  BYTES      : 2;

type
  RdSlot  : 0..RD_ENTRIES-1;
  WrSlot  : 0..WR_ENTRIES-1;
  LineId  : 0..LINES-1;
  ByteIdx : 0..BYTES-1;
  Ver     : 0..WRITES;
  Age     : 0..WR_ENTRIES-1;
  Code    : 0..3;
  PickSel : 0..RD_ENTRIES+WR_ENTRIES;

  Mask  : array [ByteIdx] of boolean;
  Bytes : array [ByteIdx] of Ver;
  RdVec : array [RdSlot] of boolean;
  WrVec : array [WrSlot] of boolean;

  RdState : enum { UNRESOLVED, WAITING, READY, FORWARDING };
  LineState : enum { FREE, OWNED, RELEASED };

  WrEntry : record
    valid   : boolean;
    age     : Age;
    mask    : Mask;
    buf     : LineId;
    picked  : boolean;
    copying : boolean;
    src     : LineId;
    srcmask : Mask;
    beat    : ByteIdx;
    war     : RdVec;
    fresh   : boolean;
  end;

  RdEntry : record
    valid   : boolean;
    state   : RdState;
    mask    : Mask;
    vec     : WrVec;
    dep     : WrSlot;
    src     : WrSlot;
    srcline : LineId;
    beat    : ByteIdx;
    data    : Bytes;
    picked  : boolean;
    ins_arr : Ver;
    ins_res : Ver;
    fresh   : boolean;
  end;

  WrTable : array [WrSlot] of WrEntry;
  RdTable : array [RdSlot] of RdEntry;

  InsertReg : record
    valid : boolean;
    mask  : Mask;
    buf   : LineId;
    ver   : Ver;
    vw    : WrVec;
    vr    : RdVec;
  end;

  PickReg : record
    valid : boolean;
    write : boolean;
    rd    : RdSlot;
    wr    : WrSlot;
  end;

  BankReg : record
    valid : boolean;
    write : boolean;
    rd    : RdSlot;
    wr    : WrSlot;
    mask  : Mask;
    data  : Bytes;
  end;

var
  wr : WrTable;
  rd : RdTable;
  cw : InsertReg;
  s2 : PickReg;
  bk : BankReg;

  line_state : array [LineId] of LineState;
  line_data  : array [LineId] of Bytes;
  dram       : Bytes;

  visible     : Bytes;
  written     : array [Ver] of Mask;
  inserted    : Ver;
  writes_left : 0..WRITES;
  reads_left  : 0..READS;

-- masks

function MaskOf(code : Code) : Mask;
var m : Mask;
begin
  m[0] := code % 2 = 1;
  m[1] := code >= 2;
  return m;
end;

function Covers(a : Mask; b : Mask) : boolean;
begin
  return forall i : ByteIdx do b[i] -> a[i] endforall;
end;

-- table views over the registered state

function ForwardLocked(r0 : RdTable; w : WrSlot) : boolean;
begin
  return exists r : RdSlot do
    r0[r].valid & r0[r].state = FORWARDING & r0[r].src = w
  endexists;
end;

function HasDependent(r0 : RdTable; w : WrSlot) : boolean;
begin
  return exists r : RdSlot do
    r0[r].valid & r0[r].state = WAITING & r0[r].dep = w
  endexists;
end;

function WriteEligible(w : WrSlot) : boolean;
begin
  return wr[w].valid & !wr[w].picked & !wr[w].copying & !ForwardLocked(rd, w)
         & wr[w].age = 0 & forall r : RdSlot do !wr[w].war[r] endforall;
end;

-- a read still being resolved is picked at once, as the picker overlaps the match
function ReadEligible(r : RdSlot) : boolean;
begin
  return rd[r].valid & !rd[r].picked
         & (rd[r].state = READY | rd[r].state = UNRESOLVED);
end;

function Eligible(p : PickSel) : boolean;
begin
  if p = 0 then return true; endif;
  if p <= RD_ENTRIES then return ReadEligible(p - 1); endif;
  return WriteEligible(p - RD_ENTRIES - 1);
end;

function CopyActive() : boolean;
begin
  return (exists w : WrSlot do wr[w].valid & wr[w].copying endexists)
         | (exists r : RdSlot do rd[r].valid & rd[r].state = FORWARDING endexists);
end;

function RdFree() : boolean;
begin
  return exists r : RdSlot do !rd[r].valid endexists;
end;

function LineFree() : boolean;
begin
  return exists l : LineId do line_state[l] = FREE endexists;
end;

function Readers(l : LineId) : boolean;
begin
  return (exists r : RdSlot do
            rd[r].valid & rd[r].state = FORWARDING & rd[r].srcline = l endexists)
         | (exists w : WrSlot do wr[w].valid & wr[w].copying & wr[w].src = l endexists);
end;

-- storage

procedure ReleaseLine(l : LineId);
begin
  if line_state[l] != OWNED then error "write-buffer line released twice"; endif;
  line_state[l] := RELEASED;
end;

procedure FreeWrite(w : WrSlot);
var a : Age;
begin
  a := wr[w].age;
  ReleaseLine(wr[w].buf);
  if wr[w].copying then ReleaseLine(wr[w].src); endif;
  undefine wr[w];
  wr[w].valid := false;
  for x : WrSlot do
    if wr[x].valid then
      if wr[x].age > a then wr[x].age := wr[x].age - 1; endif;
    endif;
  endfor;
end;

procedure FreeRead(r : RdSlot);
begin
  undefine rd[r];
  rd[r].valid := false;
end;

-- value of a byte after the first n writes
function LastWriter(b : ByteIdx; n : Ver) : Ver;
var v : Ver;
begin
  v := 0;
  for x : Ver do
    if x > 0 & x <= n then
      if written[x][b] then v := x; endif;
    endif;
  endfor;
  return v;
end;

-- the AXI bound is taken at arrival, the queue's own order at resolution
procedure CheckRead(r : RdSlot; data : Bytes);
begin
  for b : ByteIdx do
    if rd[r].mask[b] then
      if !(data[b] = LastWriter(b, rd[r].ins_arr)
           | (data[b] > rd[r].ins_arr & written[data[b]][b])) then
        error "read returned a value that AXI ordering forbids";
      endif;
      if data[b] != LastWriter(b, rd[r].ins_res) then
        error "read does not see the last write inserted before it";
      endif;
    endif;
  endfor;
end;

startstate "reset"
begin
  for w : WrSlot do
    undefine wr[w];
    wr[w].valid := false;
  endfor;
  for r : RdSlot do
    undefine rd[r];
    rd[r].valid := false;
  endfor;
  undefine cw;
  cw.valid := false;
  undefine s2;
  s2.valid := false;
  undefine bk;
  bk.valid := false;
  for l : LineId do
    line_state[l] := FREE;
    undefine line_data[l];
  endfor;
  for b : ByteIdx do
    dram[b] := 0;
    visible[b] := 0;
  endfor;
  for v : Ver do undefine written[v]; endfor;
  inserted := 0;
  writes_left := WRITES;
  reads_left := READS;
end;

-- one clock cycle: read arrival, write arrival, pick, bank response, copy stall

ruleset rin : Code; win : Code; pick : PickSel; resp : 0..2; stall : boolean do
  rule "cycle"
    (resp = 0 | bk.valid)
    & (rin = 0 | reads_left > 0)
    & (win = 0 | writes_left > 0)
    & (!stall | CopyActive())
    & (rin = 0 | RdFree())
    & (win = 0 | LineFree())
    & Eligible(pick)
  ==>
  var w0 : WrTable;
      r0 : RdTable;
      c0 : InsertReg;
      lines0 : array [LineId] of LineState;
      inserted0 : Ver;
      confirmed_wr : WrVec;
      confirmed_rd : RdVec;
      forward_from : WrVec;
      waits_on : WrVec;
      cand_wr : WrVec;
      cand_rd : RdVec;
      y : 0..WR_ENTRIES;
      t : 0..WR_ENTRIES;
      n : 0..WR_ENTRIES;
      ok : boolean;
      held : boolean;
      v : Ver;
      b : ByteIdx;
      read_in : boolean;
      write_in : boolean;
  begin
    read_in := rin > 0;
    write_in := win > 0;
    w0 := wr;
    r0 := rd;
    c0 := cw;
    lines0 := line_state;
    inserted0 := inserted;
    for w : WrSlot do
      confirmed_wr[w] := false;
      forward_from[w] := false;
      waits_on[w] := false;
      if wr[w].valid then wr[w].fresh := false; endif;
    endfor;
    for r : RdSlot do
      confirmed_rd[r] := false;
      if rd[r].valid then rd[r].fresh := false; endif;
    endfor;

    -- bank unit confirms, drops or holds the command in flight
    if bk.valid & resp = 1 then
      if bk.write then
        for i : ByteIdx do
          if bk.mask[i] then dram[i] := bk.data[i]; endif;
        endfor;
        confirmed_wr[bk.wr] := true;
        FreeWrite(bk.wr);
        for r : RdSlot do
          if rd[r].valid then
            if rd[r].state = WAITING & rd[r].dep = bk.wr then
              rd[r].state := READY;
              undefine rd[r].dep;
            endif;
          endif;
        endfor;
      else
        CheckRead(bk.rd, dram);
        confirmed_rd[bk.rd] := true;
        FreeRead(bk.rd);
        for w : WrSlot do
          if wr[w].valid then wr[w].war[bk.rd] := false; endif;
        endfor;
      endif;
      undefine bk;
      bk.valid := false;
    elsif bk.valid & resp = 2 then
      if bk.write then
        wr[bk.wr].picked := false;
      else
        rd[bk.rd].picked := false;
      endif;
      undefine bk;
      bk.valid := false;
    endif;

    -- merge and forward copies move one beat unless the buffer port is busy
    if !stall then
      for w : WrSlot do
        if w0[w].valid & w0[w].copying & wr[w].valid then
          b := w0[w].beat;
          if w0[w].srcmask[b] then
            line_data[w0[w].buf][b] := line_data[w0[w].src][b];
          endif;
          if b = BYTES - 1 then
            ReleaseLine(w0[w].src);
            wr[w].copying := false;
            undefine wr[w].src;
            undefine wr[w].srcmask;
            undefine wr[w].beat;
          else
            wr[w].beat := b + 1;
          endif;
        endif;
      endfor;
      for r : RdSlot do
        if r0[r].valid & r0[r].state = FORWARDING then
          b := r0[r].beat;
          if r0[r].mask[b] then
            rd[r].data[b] := line_data[r0[r].srcline][b];
          endif;
          if b = BYTES - 1 then
            CheckRead(r, rd[r].data);
            FreeRead(r);
          else
            rd[r].beat := b + 1;
          endif;
        endif;
      endfor;
    endif;

    -- commit: resolve the read compared last cycle
    for r : RdSlot do
      if r0[r].valid & r0[r].state = UNRESOLVED then
        y := WR_ENTRIES;
        for w : WrSlot do
          if w0[w].valid
             & (r0[r].vec[w] | (NEW_ENTRY_BYPASS & w0[w].fresh))
             & !(CONFIRM_BYPASS & confirmed_wr[w]) then
            if y = WR_ENTRIES then
              y := w;
            elsif w0[w].age > w0[y].age then
              y := w;
            endif;
          endif;
        endfor;
        undefine rd[r].vec;
        rd[r].ins_res := inserted;
        if y = WR_ENTRIES then
          rd[r].state := READY;
        elsif Covers(w0[y].mask, r0[r].mask) & !w0[y].picked & !w0[y].copying then
          rd[r].state := FORWARDING;
          rd[r].src := y;
          rd[r].srcline := w0[y].buf;
          rd[r].beat := 0;
          forward_from[y] := true;
        else
          rd[r].state := WAITING;
          rd[r].dep := y;
          waits_on[y] := true;
        endif;
      endif;
    endfor;

    -- commit: pick from stage two, lock re-checked
    if s2.valid then
      if s2.write then
        ok := !PICK_RECHECK | (!w0[s2.wr].copying & !ForwardLocked(r0, s2.wr));
        ok := ok & wr[s2.wr].valid & !bk.valid;
        if ok then
          bk.valid := true;
          bk.write := true;
          bk.wr := s2.wr;
          bk.mask := wr[s2.wr].mask;
          for i : ByteIdx do
            if bk.mask[i] then
              if isundefined(line_data[wr[s2.wr].buf][i]) then
                error "WR took a byte that its merge copy had not written";
              endif;
              bk.data[i] := line_data[wr[s2.wr].buf][i];
            endif;
          endfor;
        elsif wr[s2.wr].valid then
          wr[s2.wr].picked := false;
        endif;
      else
        ok := !PICK_RECHECK | rd[s2.rd].state = READY;
        ok := ok & rd[s2.rd].valid & !bk.valid;
        if ok then
          bk.valid := true;
          bk.write := false;
          bk.rd := s2.rd;
        elsif rd[s2.rd].valid then
          rd[s2.rd].picked := false;
        endif;
      endif;
      undefine s2;
      s2.valid := false;
    endif;

    -- commit: write from the insert stage merges, becomes an entry or is held
    if c0.valid then
      for w : WrSlot do
        cand_wr[w] := w0[w].valid
                      & (c0.vw[w] | (NEW_ENTRY_BYPASS & w0[w].fresh))
                      & !(CONFIRM_BYPASS & confirmed_wr[w]);
      endfor;
      for r : RdSlot do
        cand_rd[r] := r0[r].valid
                      & (c0.vr[r] | (NEW_ENTRY_BYPASS & r0[r].fresh))
                      & !(CONFIRM_BYPASS & confirmed_rd[r]);
      endfor;
      held := exists r : RdSlot do
                cand_rd[r] & (r0[r].state = WAITING | r0[r].state = UNRESOLVED)
              endexists;

      -- merge target: the youngest write, or with the old rule any unlocked one
      t := WR_ENTRIES;
      y := WR_ENTRIES;
      for w : WrSlot do
        if cand_wr[w] then
          ok := !w0[w].picked & !w0[w].copying & !ForwardLocked(r0, w)
                & !HasDependent(r0, w) & !forward_from[w] & !waits_on[w];
          if y = WR_ENTRIES then
            y := w;
          elsif w0[w].age > w0[y].age then
            y := w;
          endif;
          if ok & !MERGE_YOUNGEST_ONLY then
            if t = WR_ENTRIES then
              t := w;
            elsif w0[w].age > w0[t].age then
              t := w;
            endif;
          endif;
        endif;
      endfor;
      if MERGE_YOUNGEST_ONLY & y < WR_ENTRIES then
        if !w0[y].picked & !w0[y].copying & !ForwardLocked(r0, y)
           & !HasDependent(r0, y) & !forward_from[y] & !waits_on[y] then
          t := y;
        endif;
      endif;
      if t < WR_ENTRIES then
        if !wr[t].valid then t := WR_ENTRIES; endif;
      endif;

      n := WR_ENTRIES;
      for w : WrSlot do
        if !w0[w].valid & n = WR_ENTRIES then n := w; endif;
      endfor;
      if t = WR_ENTRIES & n = WR_ENTRIES then held := true; endif;

      if held then
        -- compare again next cycle
        for w : WrSlot do cw.vw[w] := w0[w].valid; endfor;
        for r : RdSlot do cw.vr[r] := r0[r].valid; endfor;
      else
        if t < WR_ENTRIES then
          if Covers(c0.mask, wr[t].mask) then
            -- covering merge adopts the new line
            ReleaseLine(wr[t].buf);
            wr[t].buf := c0.buf;
            wr[t].mask := c0.mask;
          else
            wr[t].copying := true;
            wr[t].src := c0.buf;
            wr[t].srcmask := c0.mask;
            wr[t].beat := 0;
            for i : ByteIdx do
              if c0.mask[i] then wr[t].mask[i] := true; endif;
            endfor;
          endif;
        else
          wr[n].valid := true;
          wr[n].age := 0;
          for w : WrSlot do
            if wr[w].valid & w != n then wr[n].age := wr[n].age + 1; endif;
          endfor;
          wr[n].mask := c0.mask;
          wr[n].buf := c0.buf;
          wr[n].picked := false;
          wr[n].copying := false;
          for r : RdSlot do
            wr[n].war[r] := cand_rd[r] & r0[r].state != FORWARDING
                            & !(rd[r].valid & rd[r].state = FORWARDING);
          endfor;
          wr[n].fresh := true;
        endif;

        -- B response: the write is visible from here on
        for i : ByteIdx do
          if c0.mask[i] then visible[i] := c0.ver; endif;
        endfor;
        inserted := c0.ver;
        undefine cw;
        cw.valid := false;
      endif;
    endif;

    -- pick stage one masks its winner
    if pick > 0 then
      s2.valid := true;
      if pick <= RD_ENTRIES then
        s2.write := false;
        s2.rd := pick - 1;
        rd[pick - 1].picked := true;
      else
        s2.write := true;
        s2.wr := pick - RD_ENTRIES - 1;
        wr[pick - RD_ENTRIES - 1].picked := true;
      endif;
    endif;

    -- insert stage: compare arrivals against the registered entries
    if read_in then
      for r : RdSlot do
        if !r0[r].valid & !rd[r].valid then
          if read_in then
            rd[r].valid := true;
            rd[r].state := UNRESOLVED;
            rd[r].mask := MaskOf(rin);
            for w : WrSlot do rd[r].vec[w] := w0[w].valid; endfor;
            rd[r].picked := false;
            rd[r].ins_arr := inserted0;
            rd[r].fresh := true;
            reads_left := reads_left - 1;
            read_in := false;
          endif;
        endif;
      endfor;
    endif;

    if write_in & !cw.valid then
      for l : LineId do
        if lines0[l] = FREE & line_state[l] = FREE & write_in then
          v := WRITES - writes_left + 1;
          writes_left := writes_left - 1;
          line_state[l] := OWNED;
          undefine line_data[l];
          written[v] := MaskOf(win);
          for i : ByteIdx do
            if written[v][i] then line_data[l][i] := v; endif;
          endfor;
          cw.valid := true;
          cw.mask := MaskOf(win);
          cw.buf := l;
          cw.ver := v;
          for w : WrSlot do cw.vw[w] := w0[w].valid; endfor;
          for r : RdSlot do cw.vr[r] := r0[r].valid; endfor;
          write_in := false;
        endif;
      endfor;
    endif;

    -- released lines free once no copy reads them
    for l : LineId do
      if line_state[l] = RELEASED & !Readers(l) then
        line_state[l] := FREE;
        undefine line_data[l];
      endif;
    endfor;
  end;
endruleset;

-- properties

function Idle() : boolean;
begin
  return !cw.valid & !s2.valid & !bk.valid
         & (forall w : WrSlot do !wr[w].valid endforall)
         & (forall r : RdSlot do !rd[r].valid endforall);
end;

function Progress() : boolean;
begin
  return (cw.valid & !(exists r : RdSlot do
                         rd[r].valid & (rd[r].state = WAITING | rd[r].state = UNRESOLVED)
                       endexists))
         | (exists r : RdSlot do rd[r].valid & rd[r].state = UNRESOLVED endexists)
         | s2.valid | bk.valid | CopyActive()
         | (exists p : PickSel do p > 0 & Eligible(p) endexists)
         | (reads_left > 0 & RdFree())
         | (writes_left > 0 & LineFree() & !cw.valid);
end;

invariant "some request can move while work is pending"
  Idle() | Progress();

function Holds(l : LineId; b : ByteIdx; v : Ver) : boolean;
begin
  if isundefined(line_data[l][b]) then return false; endif;
  return line_data[l][b] = v;
end;

invariant "the last write to each byte is in DRAM or queued"
  forall b : ByteIdx do
    dram[b] = visible[b]
    | (bk.valid & bk.write & bk.mask[b] & bk.data[b] = visible[b])
    | exists w : WrSlot do
        wr[w].valid
        & ((wr[w].mask[b] & Holds(wr[w].buf, b, visible[b]))
           | (wr[w].copying & wr[w].srcmask[b] & Holds(wr[w].src, b, visible[b])))
      endexists
  endforall;

invariant "DRAM holds the last write when idle"
  Idle() -> forall i : ByteIdx do dram[i] = visible[i] endforall;

invariant "no line leaks"
  Idle() -> forall l : LineId do line_state[l] = FREE endforall;

invariant "every owned line has one owner"
  forall l : LineId do
    line_state[l] = OWNED ->
      ((cw.valid & cw.buf = l)
       | (exists w : WrSlot do wr[w].valid & wr[w].buf = l endexists)
       | (exists w : WrSlot do wr[w].valid & wr[w].copying & wr[w].src = l endexists))
  endforall;

invariant "write entries have distinct ages"
  forall w : WrSlot do forall x : WrSlot do
    (wr[w].valid & wr[x].valid & w != x) -> wr[w].age != wr[x].age
  endforall endforall;
