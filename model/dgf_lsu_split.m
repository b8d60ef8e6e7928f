-- A loop of three static instructions runs again and again: a plain store
-- to either doubleword and a split store that writes both, in either
-- order, then a load that reads the lower doubleword (LO), the upper one
-- (HI) or both as a split load. Two doublewords are the least in which a half of S1 can
-- meet a younger load. Each rule firing is one event of any unit, in any
-- order the design allows. The predictor is left free: at dispatch a load
-- may name any older store whose address is unknown, and a store may name
-- its predecessor. Values are marked as in dgf_lsu_order.m.

const
  PROG: 3;
  ROB_SIZE: 3;
  SQ_SIZE: 2;

  -- rules of the design; clearing one reproduces its counterexample
  SPLIT_SEARCH_BOTH: true;
  SPLIT_WAKE_AT_LO: true;
  SPLIT_KEEP_UNTIL_HI_LANDS: true;
  SPLIT_LOAD_READ_AT_LO: true;

type
  Pc: 0..PROG-1;
  RobIdx: 0..ROB_SIZE-1;
  RobCount: 0..ROB_SIZE;
  SqIdx: 0..SQ_SIZE-1;
  SqCount: 0..SQ_SIZE;
  SlotOpt: 0..SQ_SIZE;
  Word: 0..1;
  Value: 0..1;
  -- a load's doublewords: LO, HI, or both
  Shape: 0..2;
  -- a split load's progress: not issued, LO read, done
  Phase: 0..2;

  RobEntry: record
    pc: Pc;
    store: boolean;
    -- load fields
    shape: Shape;
    phase: Phase;
    value: array [Word] of Value;
    marked: boolean;
    wait: SlotOpt;
    named: SlotOpt;
    -- store fields
    slot: SqIdx;
    pred: SlotOpt;
  end;

  SqEntry: record
    split: boolean;
    committed: boolean;
    needs_head: boolean;
    faults: boolean;
    hi_done: boolean;
    lo_done: boolean;
    addr_valid: boolean;
    addr: Word;
    data_valid: boolean;
    data: Value;
    lo_landed: boolean;
  end;

  Core: record
    split_pc: 0..1;
    next_pc: Pc;
    rob: array [RobIdx] of RobEntry;
    rob_count: RobCount;
    sq: array [SqIdx] of SqEntry;
    sq_head: SqIdx;
    sq_count: SqCount;
    mem: array [Word] of Value;
    arch: array [Word] of Value;
  end;

var
  s: Core;

function is_split(p: Pc): boolean;
begin
  return p = s.split_pc;
end;

function is_store(p: Pc): boolean;
begin
  return p != 2;
end;

function slot_of(var x: Core; n: SqCount): SqIdx;
begin
  return (x.sq_head + n) % SQ_SIZE;
end;

function committed_stores(var x: Core): SqCount;
var c: SqCount;
begin
  c := 0;
  for n: SqIdx do
    if n < x.sq_count then
      if x.sq[slot_of(x, n)].committed then
        c := c + 1;
      endif;
    endif;
  endfor;
  return c;
end;

function writes(e: SqEntry; w: Word): boolean;
begin
  if !e.addr_valid then
    return false;
  elsif e.split then
    return !(e.lo_landed & !SPLIT_KEEP_UNTIL_HI_LANDS);
  else
    return e.addr = w;
  endif;
end;

function in_shape(shape: Shape; w: Word): boolean;
begin
  return shape = 2 | shape = w;
end;

-- youngest store older than rob entry j that writes w, or SQ_SIZE
function source(var x: Core; j: RobIdx; w: Word): SlotOpt;
var r: SlotOpt;
    k: SqIdx;
begin
  r := SQ_SIZE;
  for n: SqIdx do
    if n < committed_stores(x) then
      k := slot_of(x, n);
      if writes(x.sq[k], w) then
        r := k;
      endif;
    endif;
  endfor;
  for i: RobIdx do
    if i < j & x.rob[i].store then
      k := x.rob[i].slot;
      if writes(x.sq[k], w) then
        r := k;
      endif;
    endif;
  endfor;
  return r;
end;

function readable(var x: Core; j: RobIdx; w: Word): boolean;
begin
  return source(x, j, w) = SQ_SIZE | x.sq[source(x, j, w)].data_valid;
end;

function read(var x: Core; j: RobIdx; w: Word): Value;
begin
  if source(x, j, w) = SQ_SIZE then
    return x.mem[w];
  else
    return x.sq[source(x, j, w)].data;
  endif;
end;

function marked_live(var x: Core): boolean;
begin
  return (exists w: Word do x.mem[w] != 0 | x.arch[w] != 0 endexists) |
         (exists k: SqIdx do
            !isundefined(x.sq[k].data) & x.sq[k].data != 0
          endexists) |
         (exists i: RobIdx do
            i < x.rob_count & !x.rob[i].store & x.rob[i].phase > 0 &
            exists w: Word do
              !isundefined(x.rob[i].value[w]) & x.rob[i].value[w] != 0
            endexists
          endexists);
end;

-- a load has read w once its pass for w has run
function has_read(e: RobEntry; w: Word): boolean;
begin
  if e.phase = 2 then
    return in_shape(e.shape, w);
  elsif e.phase = 1 & SPLIT_LOAD_READ_AT_LO then
    return w = 0;
  else
    return false;
  endif;
end;

-- the address becomes known: search younger loads, then wake the waiters
procedure address_known(var x: Core; j: RobIdx; lo_only: boolean);
var k: SqIdx;
    found: boolean;
begin
  k := x.rob[j].slot;
  found := false;
  for i: RobIdx do
    if i > j & i < x.rob_count & !found then
      if !x.rob[i].store then
        if (exists w: Word do
              writes(x.sq[k], w) & has_read(x.rob[i], w) & !(lo_only & w = 1)
            endexists) then
          found := true;
          assert x.rob[i].named != k "load violated against the store it waited on";
          x.rob[i].marked := true;
        endif;
      endif;
    endif;
  endfor;
end;

procedure wake(var x: Core; k: SqIdx);
begin
  for i: RobIdx do
    if i < x.rob_count then
      if x.rob[i].store then
        if x.rob[i].pred = k then
          x.rob[i].pred := SQ_SIZE;
        endif;
      elsif x.rob[i].wait = k then
        x.rob[i].wait := SQ_SIZE;
      endif;
    endif;
  endfor;
end;

procedure squash(var x: Core; p: RobIdx);
var stores: SqCount;
begin
  x.next_pc := x.rob[p].pc;
  stores := 0;
  for i: RobIdx do
    if i >= p & i < x.rob_count then
      if x.rob[i].store then
        stores := stores + 1;
        undefine x.sq[x.rob[i].slot];
      endif;
      undefine x.rob[i];
    endif;
  endfor;
  x.rob_count := p;
  x.sq_count := x.sq_count - stores;
end;

procedure pop_head(var x: Core);
begin
  for i: RobIdx do
    if i + 1 < x.rob_count then
      x.rob[i] := x.rob[i + 1];
    else
      undefine x.rob[i];
    endif;
  endfor;
  x.rob_count := x.rob_count - 1;
end;

ruleset order: 0..1 do
  startstate "reset"
  begin
    undefine s;
    s.split_pc := order;
    s.next_pc := 0;
    s.rob_count := 0;
    s.sq_head := 0;
    s.sq_count := 0;
    for w: Word do
      s.mem[w] := 0;
      s.arch[w] := 0;
    endfor;
  end;
end;

-- dispatch; a store may need its D bit set at the head, and S1 may fault
-- in one of its halves

ruleset named: SlotOpt; head: boolean; fault: boolean do
  rule "dispatch"
    s.rob_count < ROB_SIZE &
    (!is_store(s.next_pc) | s.sq_count < SQ_SIZE) &
    (named = SQ_SIZE |
     exists i: RobIdx do
       i < s.rob_count & s.rob[i].store & s.rob[i].slot = named &
       !s.sq[named].addr_valid
     endexists) &
    (!head | is_split(s.next_pc)) &
    (!fault | is_split(s.next_pc))
  ==>
  var j: RobIdx;
      k: SqIdx;
  begin
    j := s.rob_count;
    s.rob[j].pc := s.next_pc;
    s.rob[j].store := is_store(s.next_pc);
    if s.rob[j].store then
      k := slot_of(s, s.sq_count);
      s.rob[j].slot := k;
      s.rob[j].pred := named;
      s.sq[k].split := is_split(s.next_pc);
      s.sq[k].committed := false;
      s.sq[k].needs_head := head;
      s.sq[k].faults := fault;
      s.sq[k].hi_done := false;
      s.sq[k].lo_done := false;
      s.sq[k].addr_valid := false;
      s.sq[k].data_valid := false;
      s.sq[k].lo_landed := false;
      s.sq_count := s.sq_count + 1;
    else
      s.rob[j].phase := 0;
      s.rob[j].marked := false;
      s.rob[j].wait := named;
      s.rob[j].named := named;
    endif;
    s.rob_count := j + 1;
    s.next_pc := (s.next_pc + 1) % PROG;
  end;
end;

-- address of the plain store

ruleset j: RobIdx; w: Word do
  rule "sta"
    j < s.rob_count &
    s.rob[j].store &
    !s.sq[s.rob[j].slot].split &
    !s.sq[s.rob[j].slot].addr_valid &
    s.rob[j].pred = SQ_SIZE
  ==>
  begin
    s.sq[s.rob[j].slot].addr_valid := true;
    s.sq[s.rob[j].slot].addr := w;
    address_known(s, j, false);
    wake(s, s.rob[j].slot);
  end;
end;

-- the split store's HI pass, then its LO pass, which decides the fault and
-- makes the address known

ruleset j: RobIdx do
  rule "sta hi"
    j < s.rob_count &
    s.rob[j].store &
    s.sq[s.rob[j].slot].split &
    !s.sq[s.rob[j].slot].hi_done &
    s.rob[j].pred = SQ_SIZE &
    (!s.sq[s.rob[j].slot].needs_head | j = 0)
  ==>
  begin
    s.sq[s.rob[j].slot].hi_done := true;
    if !SPLIT_WAKE_AT_LO then
      wake(s, s.rob[j].slot);
    endif;
  end;

  rule "sta lo"
    j < s.rob_count &
    s.rob[j].store &
    s.sq[s.rob[j].slot].split &
    s.sq[s.rob[j].slot].hi_done &
    !s.sq[s.rob[j].slot].lo_done
  ==>
  begin
    s.sq[s.rob[j].slot].lo_done := true;
    if !s.sq[s.rob[j].slot].faults then
      s.sq[s.rob[j].slot].addr_valid := true;
      address_known(s, j, !SPLIT_SEARCH_BOTH);
      wake(s, s.rob[j].slot);
    endif;
  end;
end;

ruleset j: RobIdx; v: Value do
  rule "std"
    j < s.rob_count &
    s.rob[j].store &
    !s.sq[s.rob[j].slot].data_valid &
    (v = 0 | !marked_live(s))
  ==>
  begin
    s.sq[s.rob[j].slot].data_valid := true;
    s.sq[s.rob[j].slot].data := v;
  end;
end;

-- load passes: a one-doubleword load reads in one pass, a split load reads
-- LO and then HI

ruleset j: RobIdx; shape: Shape do
  rule "load"
    j < s.rob_count &
    !s.rob[j].store &
    s.rob[j].phase = 0 &
    s.rob[j].wait = SQ_SIZE &
    ((shape = 1 & readable(s, j, 1)) | (shape != 1 & readable(s, j, 0)))
  ==>
  begin
    s.rob[j].shape := shape;
    if shape = 1 then
      s.rob[j].value[1] := read(s, j, 1);
      s.rob[j].phase := 2;
    elsif shape = 0 then
      s.rob[j].value[0] := read(s, j, 0);
      s.rob[j].phase := 2;
    else
      s.rob[j].value[0] := read(s, j, 0);
      s.rob[j].phase := 1;
    endif;
  end;
end;

ruleset j: RobIdx do
  rule "load hi"
    j < s.rob_count &
    !s.rob[j].store &
    s.rob[j].phase = 1 &
    readable(s, j, 1)
  ==>
  begin
    s.rob[j].value[1] := read(s, j, 1);
    s.rob[j].phase := 2;
  end;
end;

-- commit, trap and drain

rule "commit load"
  s.rob_count > 0 &
  !s.rob[0].store &
  s.rob[0].phase = 2
==>
begin
  if s.rob[0].marked then
    squash(s, 0);
  else
    for w: Word do
      if in_shape(s.rob[0].shape, w) then
        assert s.rob[0].value[w] = s.arch[w] "load did not return the youngest older store";
      endif;
    endfor;
    pop_head(s);
  endif;
end;

rule "commit store"
  s.rob_count > 0 &
  s.rob[0].store &
  s.sq[s.rob[0].slot].addr_valid &
  s.sq[s.rob[0].slot].data_valid
==>
var k: SqIdx;
begin
  k := s.rob[0].slot;
  s.sq[k].committed := true;
  for w: Word do
    if writes(s.sq[k], w) then
      s.arch[w] := s.sq[k].data;
    endif;
  endfor;
  pop_head(s);
end;

rule "trap"
  s.rob_count > 0 &
  s.rob[0].store &
  s.sq[s.rob[0].slot].lo_done &
  s.sq[s.rob[0].slot].faults
==>
begin
  squash(s, 0);
  s.next_pc := (s.next_pc + 1) % PROG;
end;

rule "drain"
  s.sq_count > 0 &
  s.sq[s.sq_head].committed
==>
var k: SqIdx;
begin
  k := s.sq_head;
  if s.sq[k].split & !s.sq[k].lo_landed then
    s.mem[0] := s.sq[k].data;
    s.sq[k].lo_landed := true;
  else
    if s.sq[k].split then
      s.mem[1] := s.sq[k].data;
    else
      s.mem[s.sq[k].addr] := s.sq[k].data;
    endif;
    undefine s.sq[k];
    s.sq_head := (k + 1) % SQ_SIZE;
    s.sq_count := s.sq_count - 1;
  endif;
end;

ruleset p: RobIdx do
  rule "mispredict"
    p < s.rob_count
  ==>
  begin
    squash(s, p);
  end;
end;

-- Every state must be able to finish its own instructions without a new
-- dispatch or a mispredict, which could otherwise hide a hang.
invariant "a load or store cannot proceed"
  s.rob_count = 0 |
  (!s.rob[0].store & s.rob[0].phase = 2) |
  (s.rob[0].store & s.sq[s.rob[0].slot].addr_valid & s.sq[s.rob[0].slot].data_valid) |
  (s.rob[0].store & s.sq[s.rob[0].slot].lo_done & s.sq[s.rob[0].slot].faults) |
  (exists j: RobIdx do
     j < s.rob_count &
     ((s.rob[j].store &
       ((!s.sq[s.rob[j].slot].split & !s.sq[s.rob[j].slot].addr_valid &
         s.rob[j].pred = SQ_SIZE) |
        (s.sq[s.rob[j].slot].split & !s.sq[s.rob[j].slot].hi_done & s.rob[j].pred = SQ_SIZE &
         (!s.sq[s.rob[j].slot].needs_head | j = 0)) |
        (s.sq[s.rob[j].slot].split & s.sq[s.rob[j].slot].hi_done &
         !s.sq[s.rob[j].slot].lo_done) |
        !s.sq[s.rob[j].slot].data_valid)) |
      (!s.rob[j].store & s.rob[j].phase = 0 & s.rob[j].wait = SQ_SIZE) |
      (!s.rob[j].store & s.rob[j].phase = 1 & readable(s, j, 1)))
   endexists);
