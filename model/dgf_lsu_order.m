-- A loop of four static instructions (two loads, two stores) runs again and
-- again, so the store-set tables trained by one pass steer the next. Each
-- rule firing is one event of any unit, in any order the design allows,
-- which covers every relative timing of the events the cycle model fixes.
-- Accesses are whole words. As in dgf_lsu_pipe.m, one marked value (1) is
-- live at a time, so a load that reads the wrong copy is caught.

const
  PROG: 4;
  ROB_SIZE: 4;
  SQ_SIZE: 2;
  ADDRS: 2;
  SETS: 2;

  -- rules of the design; clearing one reproduces its counterexample
  CLEAR_LFST_AT_STA: true;
  CLEAR_LFST_ON_SQUASH: true;
  RESTORE_LFST_ON_SQUASH: true;
  STORE_SET_ORDER: true;
  STA_SEARCH: true;

type
  Pc: 0..PROG-1;
  RobIdx: 0..ROB_SIZE-1;
  RobCount: 0..ROB_SIZE;
  SqIdx: 0..SQ_SIZE-1;
  SqCount: 0..SQ_SIZE;
  SlotOpt: 0..SQ_SIZE;
  Addr: scalarset(ADDRS);
  SetOpt: 0..SETS;
  Value: 0..1;
  Program: 0..1;

  RobEntry: record
    pc: Pc;
    store: boolean;
    set: SetOpt;
    -- load fields
    done: boolean;
    addr: Addr;
    value: Value;
    marked: boolean;
    mark_pc: Pc;
    wait: SlotOpt;
    -- store fields
    slot: SqIdx;
    pred: SlotOpt;
  end;

  SqEntry: record
    committed: boolean;
    addr_valid: boolean;
    addr: Addr;
    data_valid: boolean;
    data: Value;
  end;

  Core: record
    kind: array [Pc] of boolean;
    next_pc: Pc;
    rob: array [RobIdx] of RobEntry;
    rob_count: RobCount;
    sq: array [SqIdx] of SqEntry;
    sq_head: SqIdx;
    sq_count: SqCount;
    ssit: array [Pc] of SetOpt;
    lfst: array [0..SETS-1] of SlotOpt;
    mem: array [Addr] of Value;
    arch: array [Addr] of Value;
  end;

var
  s: Core;

-- store queue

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

-- youngest store older than rob entry j that writes a, or SQ_SIZE
function source(var x: Core; j: RobIdx; a: Addr): SlotOpt;
var r: SlotOpt;
    k: SqIdx;
begin
  r := SQ_SIZE;
  for n: SqIdx do
    if n < committed_stores(x) then
      k := slot_of(x, n);
      if x.sq[k].addr = a then
        r := k;
      endif;
    endif;
  endfor;
  for i: RobIdx do
    if i < j & x.rob[i].store then
      k := x.rob[i].slot;
      if x.sq[k].addr_valid & x.sq[k].addr = a then
        r := k;
      endif;
    endif;
  endfor;
  return r;
end;

function marked_live(var x: Core): boolean;
begin
  return (exists a: Addr do x.mem[a] != 0 | x.arch[a] != 0 endexists) |
         (exists k: SqIdx do
            !isundefined(x.sq[k].data) & x.sq[k].data != 0
          endexists) |
         (exists i: RobIdx do
            i < x.rob_count & !x.rob[i].store & x.rob[i].done &
            x.rob[i].value != 0
          endexists);
end;

procedure clear_entry(var e: RobEntry);
begin
  undefine e;
end;

procedure clear_slot(var e: SqEntry);
begin
  undefine e;
end;

-- the wakeup a STA broadcasts on its store-queue index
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

procedure forget_slot(var x: Core; k: SqIdx);
begin
  for t: 0..SETS-1 do
    if x.lfst[t] = k then
      x.lfst[t] := SQ_SIZE;
    endif;
  endfor;
end;

-- kill rob entries from p on and refetch from the first of them
procedure squash(var x: Core; p: RobIdx);
var stores: SqCount;
begin
  x.next_pc := x.rob[p].pc;
  stores := 0;
  for i: RobIdx do
    if i >= p & i < x.rob_count then
      if x.rob[i].store then
        stores := stores + 1;
        if CLEAR_LFST_ON_SQUASH then
          forget_slot(x, x.rob[i].slot);
        endif;
        clear_slot(x.sq[x.rob[i].slot]);
      endif;
      clear_entry(x.rob[i]);
    endif;
  endfor;
  x.rob_count := p;
  x.sq_count := x.sq_count - stores;

  -- a set whose youngest store was killed falls back to its youngest
  -- surviving store that still waits for its address
  if RESTORE_LFST_ON_SQUASH then
    for t: 0..SETS-1 do
      if x.lfst[t] = SQ_SIZE then
        for i: RobIdx do
          if i < p then
            if x.rob[i].store & x.rob[i].set = t &
               !x.sq[x.rob[i].slot].addr_valid then
              x.lfst[t] := x.rob[i].slot;
            endif;
          endif;
        endfor;
      endif;
    endfor;
  endif;
end;

procedure pop_head(var x: Core);
begin
  for i: RobIdx do
    if i + 1 < x.rob_count then
      x.rob[i] := x.rob[i + 1];
    else
      clear_entry(x.rob[i]);
    endif;
  endfor;
  x.rob_count := x.rob_count - 1;
end;

-- load and store pcs join one set, the lower id when both have one
procedure train(var x: Core; load_pc: Pc; store_pc: Pc);
var t: SetOpt;
begin
  if x.ssit[load_pc] = SETS & x.ssit[store_pc] = SETS then
    t := store_pc % SETS;
  elsif x.ssit[load_pc] = SETS then
    t := x.ssit[store_pc];
  elsif x.ssit[store_pc] = SETS then
    t := x.ssit[load_pc];
  elsif x.ssit[load_pc] < x.ssit[store_pc] then
    t := x.ssit[load_pc];
  else
    t := x.ssit[store_pc];
  endif;
  x.ssit[load_pc] := t;
  x.ssit[store_pc] := t;
end;

-- the two orders of two loads and two stores up to rotation, which the loop
-- reaches anyway, as bit masks of stores
function program_mask(p: Program): 0..15;
begin
  if p = 0 then
    return 3;
  else
    return 5;
  endif;
end;

ruleset p: Program do
  startstate "reset"
  begin
    undefine s;
    for i: Pc do
      s.kind[i] := (program_mask(p) / (1 << i)) % 2 = 1;
      s.ssit[i] := SETS;
    endfor;
    s.next_pc := 0;
    s.rob_count := 0;
    s.sq_head := 0;
    s.sq_count := 0;
    for t: 0..SETS-1 do
      s.lfst[t] := SQ_SIZE;
    endfor;
    for a: Addr do
      s.mem[a] := 0;
      s.arch[a] := 0;
    endfor;
  end;
end;

-- dispatch, with the store-set lookup

rule "dispatch"
    s.rob_count < ROB_SIZE &
    (!s.kind[s.next_pc] | s.sq_count < SQ_SIZE)
  ==>
  var j: RobIdx;
      k: SqIdx;
      t: SetOpt;
  begin
    j := s.rob_count;
    s.rob[j].pc := s.next_pc;
    s.rob[j].store := s.kind[s.next_pc];
    t := s.ssit[s.next_pc];
    s.rob[j].set := t;
    if s.rob[j].store then
      k := slot_of(s, s.sq_count);
      s.rob[j].slot := k;
      s.rob[j].pred := SQ_SIZE;
      if t != SETS then
        if STORE_SET_ORDER then
          s.rob[j].pred := s.lfst[t];
        endif;
        s.lfst[t] := k;
      endif;
      s.sq[k].committed := false;
      s.sq[k].addr_valid := false;
      s.sq[k].data_valid := false;
      s.sq_count := s.sq_count + 1;
    else
      s.rob[j].done := false;
      s.rob[j].marked := false;
      s.rob[j].wait := SQ_SIZE;
      if t != SETS then
        s.rob[j].wait := s.lfst[t];
      endif;
    endif;
    s.rob_count := j + 1;
    s.next_pc := (s.next_pc + 1) % PROG;
  end;

-- STA, with the search for younger executed loads

ruleset j: RobIdx; a: Addr do
  rule "sta"
    j < s.rob_count &
    s.rob[j].store &
    !s.sq[s.rob[j].slot].addr_valid &
    s.rob[j].pred = SQ_SIZE
  ==>
  var k: SqIdx;
      found: boolean;
  begin
    k := s.rob[j].slot;
    s.sq[k].addr_valid := true;
    s.sq[k].addr := a;

    -- the oldest younger load that read a is marked
    found := false;
    if STA_SEARCH then
      for i: RobIdx do
        if i > j & i < s.rob_count & !found then
          if !s.rob[i].store & s.rob[i].done & s.rob[i].addr = a then
            found := true;
            assert !(s.rob[i].set != SETS & s.rob[i].set = s.rob[j].set)
              "load violated against a store of the set it waited on";
            if !s.rob[i].marked then
              s.rob[i].marked := true;
              s.rob[i].mark_pc := s.rob[j].pc;
            endif;
          endif;
        endif;
      endfor;
    endif;

    wake(s, k);
    if CLEAR_LFST_AT_STA then
      forget_slot(s, k);
    endif;
  end;
end;

-- STD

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

-- load issue: older stores of unknown address are passed over unless the
-- load waits on one by prediction

ruleset j: RobIdx; a: Addr do
  rule "load"
    j < s.rob_count &
    !s.rob[j].store &
    !s.rob[j].done &
    s.rob[j].wait = SQ_SIZE &
    (source(s, j, a) = SQ_SIZE | s.sq[source(s, j, a)].data_valid)
  ==>
  var k: SlotOpt;
  begin
    k := source(s, j, a);
    s.rob[j].addr := a;
    s.rob[j].done := true;
    if k = SQ_SIZE then
      s.rob[j].value := s.mem[a];
    else
      s.rob[j].value := s.sq[k].data;
    endif;
  end;
end;

-- commit

rule "commit load"
  s.rob_count > 0 &
  !s.rob[0].store &
  s.rob[0].done
==>
var load_pc: Pc;
    store_pc: Pc;
begin
  if s.rob[0].marked then
    load_pc := s.rob[0].pc;
    store_pc := s.rob[0].mark_pc;
    squash(s, 0);
    train(s, load_pc, store_pc);
  else
    assert s.rob[0].value = s.arch[s.rob[0].addr]
      "load did not return the youngest older store";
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
  s.arch[s.sq[k].addr] := s.sq[k].data;
  pop_head(s);
end;

rule "drain"
  s.sq_count > 0 &
  s.sq[s.sq_head].committed
==>
var k: SqIdx;
begin
  k := s.sq_head;
  s.mem[s.sq[k].addr] := s.sq[k].data;
  if !CLEAR_LFST_AT_STA then
    forget_slot(s, k);
  endif;
  clear_slot(s.sq[k]);
  s.sq_head := (k + 1) % SQ_SIZE;
  s.sq_count := s.sq_count - 1;
end;

-- mispredict of a branch just before rob entry p

ruleset p: RobIdx do
  rule "mispredict"
    p < s.rob_count
  ==>
  begin
    squash(s, p);
  end;
end;

-- the periodic clear of the store-set id table

rule "clear ssit"
  exists i: Pc do s.ssit[i] != SETS endexists
==>
begin
  for i: Pc do
    s.ssit[i] := SETS;
  endfor;
end;

-- Every state must be able to finish its own instructions without a new
-- dispatch or a mispredict, which could otherwise hide a hang.
invariant "a load or store cannot proceed"
  s.rob_count = 0 |
  (!s.rob[0].store & s.rob[0].done) |
  (s.rob[0].store & s.sq[s.rob[0].slot].addr_valid &
   s.sq[s.rob[0].slot].data_valid) |
  (exists j: RobIdx do
     j < s.rob_count &
     ((s.rob[j].store &
       ((!s.sq[s.rob[j].slot].addr_valid & s.rob[j].pred = SQ_SIZE) |
        !s.sq[s.rob[j].slot].data_valid)) |
      (!s.rob[j].store & !s.rob[j].done & s.rob[j].wait = SQ_SIZE &
       exists a: Addr do
         source(s, j, a) = SQ_SIZE | s.sq[source(s, j, a)].data_valid
       endexists))
   endexists);
