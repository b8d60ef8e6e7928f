-- A loop of three static instructions runs again and again: a plain store
-- to either doubleword and a split store that writes both, in either
-- order, then a load that reads the lower doubleword (LO), the upper one
-- (HI) or both as a split load. The two doublewords lie in two pages, so
-- each half of a split access has its own translation. Each rule firing is
-- one event of any unit, in any order the design allows. The predictor is
-- left free: at dispatch a load may name any older store whose address is
-- unknown, and a store may name its predecessor. Values are marked as in
-- dgf_lsu_order.m.
--
-- The model is checked twice. For data, every lookup hits and stores write
-- marked values. For progress, stores write no marked value, the split
-- store comes first and the predictor names nothing.
-- The DTLB then has one entry and one miss register, so the pages of the
-- two halves evict each other, and other traffic may evict the entry at any
-- time unless it is kept for the oldest access. Plain accesses hit. A miss
-- puts the oldest access to sleep until the next walk answer.
--
-- MIX chooses the program. Mix 0 is the loop above. Mix 1 is a load, a
-- plain store and a load, where both loads may be split and the store's
-- data may come from the older load, so two split loads compete for the
-- split buffers. Mix 2 is two split stores and a load, so two split stores
-- compete for the upper-page registers. One buffer and one register stand
-- for the last free one of each, which only the oldest access may take.
-- To stay small, the loads of mix 1 are always split and never fault, and
-- the load of mix 2 is never split.

const
  PROG: 3;
  ROB_SIZE: 3;
  SQ_SIZE: 2;
  PROGRESS: false;
  MIX: 0;
  BUFFERS: 1;
  REGISTERS: 1;

  -- each half of the oldest access needs at most three lookups (one behind
  -- a younger walk, one that walks, one that hits), and its one d-cache
  -- stop costs three more because the hit gives up the kept entry. A store
  -- that sets D bits at the head starts counting again at each step.
  MAX_HEAD_PASSES: 9;

  -- rules of the design; clearing one reproduces its counterexample
  SPLIT_SEARCH_BOTH: true;
  SPLIT_WAKE_AT_LO: true;
  SPLIT_KEEP_UNTIL_HI_LANDS: true;
  SPLIT_LOAD_READ_AT_LO: true;
  SPLIT_KEEP_HALF_RESULT: true;
  SPLIT_KEEP_HI_FAULT: true;
  DTLB_KEEP_OLDEST: true;
  SPLIT_BUFFER_FOR_OLDEST: true;
  PAGE_REGISTER_FOR_FRONTIER: true;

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
  -- the outcome of one half as its queue entry holds it
  Half: enum { PENDING, DONE, FAULT, UNUSED };
  PageOpt: 0..2;
  Passes: 0..MAX_HEAD_PASSES + 1;
  -- D-bit steps at the head: reread the upper PTE, set the lower D bit,
  -- set the upper D bit, write the lower address
  Step: enum { REREAD_HI, DIRTY_LO, DIRTY_HI, WRITE_LO };

  RobEntry: record
    pc: Pc;
    store: boolean;
    -- load fields
    issued: boolean;
    shape: Shape;
    half: array [Word] of Half;
    value: array [Word] of Value;
    faults: array [Word] of boolean;
    upper_first: boolean;
    marked: boolean;
    wait: SlotOpt;
    named: SlotOpt;
    -- a split buffer is held, or a first pass found none
    holds: boolean;
    no_buffer: boolean;
    -- store fields
    slot: SqIdx;
    pred: SlotOpt;
    after_load: boolean;
  end;

  SqEntry: record
    split: boolean;
    committed: boolean;
    -- the D bit of each page is clear, and the LO pass found one (STA_DIRTY)
    dirty: array [Word] of boolean;
    dirty_wait: boolean;
    step: Step;
    walked: boolean;
    -- the pages' answer, which the entry may fail to keep
    faults: array [Word] of boolean;
    half: array [Word] of Half;
    addr_valid: boolean;
    addr: Word;
    data_valid: boolean;
    data: Value;
    lo_landed: boolean;
    page_held: boolean;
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
    -- dtlb: the page held, whether it is kept for the oldest access, and
    -- the walk out
    tlb_page: PageOpt;
    tlb_kept: boolean;
    walk_busy: boolean;
    walk_page: Word;
    walk_oldest: boolean;
    head_passes: Passes;
    head_nacked: boolean;
    head_asleep: boolean;
    head_first: boolean;
  end;

var
  s: Core;

function is_split(p: Pc): boolean;
begin
  if MIX = 0 then
    return p = s.split_pc;
  elsif MIX = 1 then
    return false;
  else
    return p != 2;
  endif;
end;

function is_store(p: Pc): boolean;
begin
  if MIX = 1 then
    return p = 1;
  else
    return p != 2;
  endif;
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

-- a split store's LO bytes are matched until its LO write lands, and its HI
-- bytes until its HI write lands
function writes(e: SqEntry; w: Word): boolean;
begin
  if !e.addr_valid then
    return false;
  elsif e.split then
    return !(e.lo_landed & (w = 0 | !SPLIT_KEEP_UNTIL_HI_LANDS));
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
            i < x.rob_count & !x.rob[i].store & x.rob[i].issued &
            exists w: Word do
              !isundefined(x.rob[i].value[w]) & x.rob[i].value[w] != 0
            endexists
          endexists);
end;

function both_decided(h: array [Word] of Half): boolean;
begin
  return h[0] != PENDING & h[1] != PENDING;
end;

function any_fault(h: array [Word] of Half): boolean;
begin
  return h[0] = FAULT | h[1] = FAULT;
end;

-- a fault of the LO pass completes a split load at once
function load_done(e: RobEntry): boolean;
begin
  return e.issued & (both_decided(e.half) | e.half[0] = FAULT);
end;

-- a load has read w once its half for w has passed
function has_read(e: RobEntry; w: Word): boolean;
begin
  if !e.issued | e.half[w] != DONE then
    return false;
  elsif e.shape = 2 & !SPLIT_LOAD_READ_AT_LO then
    return e.half[1 - w] = DONE;
  else
    return true;
  endif;
end;

-- a split load works on LO until it is decided, then on HI, unless it has
-- turned to HI first; a split store works on HI, then LO
function load_half(e: RobEntry): Word;
begin
  if e.upper_first then
    if e.half[1] = PENDING then
      return 1;
    else
      return 0;
    endif;
  elsif e.half[0] = PENDING then
    return 0;
  else
    return 1;
  endif;
end;

function store_half(e: SqEntry): Word;
begin
  if e.half[1] = PENDING then
    return 1;
  else
    return 0;
  endif;
end;

-- split buffers and upper-page registers in use

function buffers_free(var x: Core): 0..BUFFERS;
var c: 0..BUFFERS;
begin
  c := BUFFERS;
  for i: RobIdx do
    if i < x.rob_count then
      if !x.rob[i].store & x.rob[i].issued then
        if x.rob[i].holds then
          c := c - 1;
        endif;
      endif;
    endif;
  endfor;
  return c;
end;

function registers_free(var x: Core): 0..REGISTERS;
var c: 0..REGISTERS;
begin
  c := REGISTERS;
  for k: SqIdx do
    if !isundefined(x.sq[k].split) then
      if x.sq[k].split & x.sq[k].page_held then
        c := c - 1;
      endif;
    endif;
  endfor;
  return c;
end;

-- the oldest load not yet complete, or ROB_SIZE
function oldest_load(var x: Core): 0..ROB_SIZE;
var r: 0..ROB_SIZE;
begin
  r := ROB_SIZE;
  for i: RobIdx do
    if i < x.rob_count & r = ROB_SIZE then
      if !x.rob[i].store & !load_done(x.rob[i]) then
        r := i;
      endif;
    endif;
  endfor;
  return r;
end;

-- the oldest store whose address is unknown (the frontier), or ROB_SIZE
function frontier(var x: Core): 0..ROB_SIZE;
var r: 0..ROB_SIZE;
begin
  r := ROB_SIZE;
  for i: RobIdx do
    if i < x.rob_count & r = ROB_SIZE then
      if x.rob[i].store & !x.sq[x.rob[i].slot].addr_valid then
        r := i;
      endif;
    endif;
  endfor;
  return r;
end;

-- a first pass of load j may keep its half: two buffers free, or one and
-- j is the oldest load not yet complete, or that load holds one
function buffer_for(var x: Core; j: RobIdx): boolean;
var o: 0..ROB_SIZE;
begin
  o := oldest_load(x);
  if buffers_free(x) = 0 then
    return false;
  elsif buffers_free(x) >= 2 | !SPLIT_BUFFER_FOR_OLDEST | o = j then
    return true;
  elsif o = ROB_SIZE then
    return false;
  else
    return x.rob[o].holds;
  endif;
end;

-- the HI pass of store j may take a register: both free, or one and j is
-- the frontier
function register_for(var x: Core; j: RobIdx): boolean;
begin
  return registers_free(x) >= 2 |
         (registers_free(x) = 1 & (!PAGE_REGISTER_FOR_FRONTIER | frontier(x) = j));
end;

-- the store's data comes from every older load
function data_ready(var x: Core; j: RobIdx): boolean;
begin
  return !x.rob[j].after_load |
         forall i: RobIdx do
           i >= j | x.rob[i].store | load_done(x.rob[i])
         endforall;
end;

-- the address becomes known: search younger loads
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

procedure new_head(var x: Core);
begin
  x.head_passes := 0;
  x.head_nacked := false;
  x.head_asleep := false;
  x.head_first := false;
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
  if p = 0 then
    new_head(x);
  endif;
end;

-- a trap or a flush at the head also drops the answer kept for it
procedure flush(var x: Core);
begin
  squash(x, 0);
  x.tlb_kept := false;
  x.walk_oldest := false;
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
  new_head(x);
end;

-- one dtlb lookup of page w by rob entry j; true on a hit. A miss launches
-- a walk or, for the oldest access, takes over the walk of its page. After
-- an answer the oldest access retries before any younger one launches.
function lookup(var x: Core; j: RobIdx; w: Word): boolean;
begin
  if !PROGRESS then
    return true;
  endif;
  if j = 0 then
    assert x.head_passes < MAX_HEAD_PASSES "the oldest access makes no progress";
    x.head_passes := x.head_passes + 1;
    x.head_first := false;
  endif;
  if x.tlb_page = w then
    if j = 0 then
      x.tlb_kept := false;
    endif;
    return true;
  endif;
  if j = 0 then
    x.head_asleep := true;
  endif;
  if !x.walk_busy & !(j != 0 & x.head_first) then
    x.walk_busy := true;
    x.walk_page := w;
    x.walk_oldest := j = 0 & DTLB_KEEP_OLDEST;
  elsif x.walk_busy & x.walk_page = w & j = 0 & DTLB_KEEP_OLDEST then
    x.walk_oldest := true;
  endif;
  return false;
end;

-- a lookup at the head that must read the leaf PTE from memory, so the
-- store launches a walk of its own and takes its answer. A walk already out
-- may have read the PTE before the older stores drained, so it is not taken
-- over.
function reread(var x: Core; k: SqIdx; w: Word): boolean;
begin
  if !PROGRESS then
    return true;
  endif;
  assert x.head_passes < MAX_HEAD_PASSES "the oldest access makes no progress";
  x.head_passes := x.head_passes + 1;
  x.head_first := false;
  if x.sq[k].walked & x.tlb_page = w then
    x.tlb_kept := false;
    x.sq[k].walked := false;
    return true;
  endif;
  x.head_asleep := true;
  if !x.walk_busy then
    x.walk_busy := true;
    x.walk_page := w;
    x.walk_oldest := DTLB_KEEP_OLDEST;
    x.sq[k].walked := true;
  endif;
  return false;
end;

procedure end_dirty_wait(var x: Core; k: SqIdx);
begin
  x.sq[k].dirty_wait := false;
  undefine x.sq[k].dirty;
  undefine x.sq[k].step;
  undefine x.sq[k].walked;
end;

-- guards, shared by the rules and the progress check

function can_sta(var x: Core; j: RobIdx): boolean;
begin
  return j < x.rob_count & x.rob[j].store & !x.sq[x.rob[j].slot].split &
         !x.sq[x.rob[j].slot].addr_valid & x.rob[j].pred = SQ_SIZE;
end;

function can_sta_half(var x: Core; j: RobIdx): boolean;
var k: SqIdx;
begin
  if !(j < x.rob_count & x.rob[j].store) then
    return false;
  endif;
  k := x.rob[j].slot;
  return x.sq[k].split & !both_decided(x.sq[k].half) & x.rob[j].pred = SQ_SIZE &
         (!x.sq[k].dirty_wait | (j = 0 & k = x.sq_head)) &
         (store_half(x.sq[k]) = 0 | x.sq[k].page_held | registers_free(x) > 0) &
         !(j = 0 & x.head_asleep);
end;

-- a pass that keeps its result, for the progress check
function can_sta_half_keep(var x: Core; j: RobIdx): boolean;
var k: SqIdx;
begin
  if !can_sta_half(x, j) then
    return false;
  endif;
  k := x.rob[j].slot;
  return store_half(x.sq[k]) = 0 | x.sq[k].page_held | register_for(x, j);
end;

function can_std(var x: Core; j: RobIdx): boolean;
begin
  return j < x.rob_count & x.rob[j].store & !x.sq[x.rob[j].slot].data_valid &
         data_ready(x, j);
end;

function can_issue(var x: Core; j: RobIdx): boolean;
begin
  return j < x.rob_count & !x.rob[j].store & !x.rob[j].issued & x.rob[j].wait = SQ_SIZE;
end;

function can_load_half(var x: Core; j: RobIdx): boolean;
begin
  return j < x.rob_count & !x.rob[j].store & !load_done(x.rob[j]) & x.rob[j].issued &
         !(j = 0 & x.head_asleep) &
         (!x.rob[j].no_buffer | buffer_for(x, j)) &
         readable(x, j, load_half(x.rob[j]));
end;

function can_commit(var x: Core): boolean;
var k: SqIdx;
begin
  if x.rob_count = 0 then
    return false;
  elsif !x.rob[0].store then
    return load_done(x.rob[0]);
  else
    k := x.rob[0].slot;
    return (x.sq[k].addr_valid & x.sq[k].data_valid) |
           (x.sq[k].split & both_decided(x.sq[k].half) & any_fault(x.sq[k].half));
  endif;
end;

ruleset order: 0..1 do
  startstate "reset"
  begin
    undefine s;
    if PROGRESS | MIX != 0 then
      s.split_pc := 0;
    else
      s.split_pc := order;
    endif;
    s.next_pc := 0;
    s.rob_count := 0;
    s.sq_head := 0;
    s.sq_count := 0;
    for w: Word do
      s.mem[w] := 0;
      s.arch[w] := 0;
    endfor;
    s.tlb_page := 2;
    s.tlb_kept := false;
    s.walk_busy := false;
    s.walk_oldest := false;
    s.head_passes := 0;
    s.head_nacked := false;
    s.head_asleep := false;
    s.head_first := false;
  end;
end;

-- dispatch; the split store may find either D bit clear, and one of its
-- pages may fault. In the data run a clear lower D bit comes with a clear
-- upper one, which differs only in a step that runs in the same event.

ruleset named: SlotOpt; dirty_lo: boolean; dirty_hi: boolean; fault_lo: boolean;
        fault_hi: boolean; after: boolean do
  rule "dispatch"
    s.rob_count < ROB_SIZE &
    (!after | MIX = 1 & is_store(s.next_pc) &
     exists i: RobIdx do i < s.rob_count & !s.rob[i].store endexists) &
    (!is_store(s.next_pc) | s.sq_count < SQ_SIZE) &
    (named = SQ_SIZE |
     !PROGRESS & exists i: RobIdx do
       i < s.rob_count & s.rob[i].store & s.rob[i].slot = named &
       !s.sq[named].addr_valid
     endexists) &
    (!(dirty_lo | dirty_hi) | is_split(s.next_pc)) &
    (!dirty_lo | dirty_hi | PROGRESS) &
    (!(fault_lo | fault_hi) | is_split(s.next_pc)) &
    !(fault_lo & fault_hi)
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
      s.rob[j].after_load := after;
      s.sq[k].split := is_split(s.next_pc);
      s.sq[k].committed := false;
      s.sq[k].addr_valid := false;
      s.sq[k].data_valid := false;
      s.sq[k].lo_landed := false;
      if s.sq[k].split then
        s.sq[k].page_held := false;
        s.sq[k].dirty[0] := dirty_lo;
        s.sq[k].dirty[1] := dirty_hi;
        s.sq[k].dirty_wait := false;
        s.sq[k].faults[0] := fault_lo;
        s.sq[k].faults[1] := fault_hi;
        s.sq[k].half[0] := PENDING;
        s.sq[k].half[1] := PENDING;
      endif;
      s.sq_count := s.sq_count + 1;
    else
      s.rob[j].issued := false;
      s.rob[j].holds := false;
      s.rob[j].no_buffer := false;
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
    can_sta(s, j)
  ==>
  begin
    s.sq[s.rob[j].slot].addr_valid := true;
    s.sq[s.rob[j].slot].addr := w;
    address_known(s, j, false);
    wake(s, s.rob[j].slot);
  end;
end;

-- one retry of a store that sets D bits at the head, at one step. The
-- reread of the upper PTE may find that it no longer allows the store (a
-- PTE changed without sfence.vma), which faults the store.
procedure head_step(var x: Core; j: RobIdx; lost: boolean);
var k: SqIdx;
begin
  k := x.rob[j].slot;
  switch x.sq[k].step
  case REREAD_HI:
    if reread(x, k, 1) then
      x.head_passes := 0;
      if lost then
        x.sq[k].faults[1] := true;
        x.sq[k].half[1] := FAULT;
        x.sq[k].half[0] := DONE;
        end_dirty_wait(x, k);
      else
        x.sq[k].step := DIRTY_LO;
      endif;
    endif;
  case DIRTY_LO:
    if reread(x, k, 0) then
      assert !x.sq[k].faults[0] & !x.sq[k].faults[1] & x.sq[k].half[1] = DONE
        "a D bit was set before both pages were checked";
      x.head_passes := 0;
      x.sq[k].dirty[0] := false;
      if x.sq[k].dirty[1] then
        x.sq[k].step := DIRTY_HI;
      else
        x.sq[k].step := WRITE_LO;
      endif;
    endif;
  case DIRTY_HI:
    if reread(x, k, 1) then
      assert !x.sq[k].faults[0] & !x.sq[k].faults[1] & x.sq[k].half[1] = DONE
        "a D bit was set before both pages were checked";
      x.head_passes := 0;
      x.sq[k].dirty[1] := false;
      x.sq[k].step := WRITE_LO;
    endif;
  case WRITE_LO:
    if lookup(x, j, 0) then
      x.sq[k].half[0] := DONE;
      end_dirty_wait(x, k);
      x.sq[k].addr_valid := true;
      address_known(x, j, !SPLIT_SEARCH_BOTH);
      wake(x, k);
    endif;
  endswitch;
end;

-- one pass of a split store's half. The HI half goes first and never waits
-- for the head. A LO pass that finds no fault but either D bit clear waits
-- (STA_DIRTY) until the store is at the head with the store queue drained,
-- and then runs the D-bit steps. Once both halves are decided, the store
-- faults as a whole or its address becomes known.

ruleset j: RobIdx; lost: boolean do
  rule "sta half"
    can_sta_half(s, j) &
    (!lost | (s.sq[s.rob[j].slot].dirty_wait & s.sq[s.rob[j].slot].step = REREAD_HI))
  ==>
  var k: SqIdx;
      w: Word;
  begin
    k := s.rob[j].slot;
    w := store_half(s.sq[k]);
    if s.sq[k].dirty_wait & PROGRESS then
      head_step(s, j, lost);
    elsif s.sq[k].dirty_wait then
      -- nothing watches the steps in the data run, so they run as one event
      while s.sq[k].dirty_wait do
        head_step(s, j, lost);
      end;
    elsif w = 1 & !s.sq[k].page_held & !register_for(s, j) then
      -- SA2 keeps nothing, and the HI pass is offered again
    elsif lookup(s, j, w) then
      if w = 1 then
        s.sq[k].page_held := true;
      endif;
      if s.sq[k].faults[w] & (w = 0 | SPLIT_KEEP_HI_FAULT) then
        s.sq[k].half[w] := FAULT;
      elsif w = 0 & s.sq[k].half[1] = DONE & (s.sq[k].dirty[0] | s.sq[k].dirty[1]) then
        s.sq[k].dirty_wait := true;
        s.sq[k].walked := false;
        if s.sq[k].dirty[0] then
          s.sq[k].step := REREAD_HI;
        else
          s.sq[k].step := DIRTY_HI;
        endif;
      else
        s.sq[k].half[w] := DONE;
      endif;
      if w = 1 & !SPLIT_WAKE_AT_LO then
        wake(s, k);
      endif;
      if both_decided(s.sq[k].half) then
        undefine s.sq[k].dirty;
      endif;
      if both_decided(s.sq[k].half) & !any_fault(s.sq[k].half) then
        s.sq[k].addr_valid := true;
        address_known(s, j, !SPLIT_SEARCH_BOTH);
        wake(s, k);
      endif;
    elsif !SPLIT_KEEP_HALF_RESULT then
      s.sq[k].half[1 - w] := PENDING;
    endif;
  end;
end;

ruleset j: RobIdx; v: Value do
  rule "std"
    can_std(s, j) &
    (v = 0 | (!PROGRESS & !marked_live(s)))
  ==>
  begin
    s.sq[s.rob[j].slot].data_valid := true;
    s.sq[s.rob[j].slot].data := v;
  end;
end;

-- a load issues: one doubleword is read at once, a split load only records
-- whether each of its pages will fault

ruleset j: RobIdx; shape: Shape; fault_lo: boolean; fault_hi: boolean do
  rule "load"
    can_issue(s, j) &
    (shape = 2 | (!fault_lo & !fault_hi)) &
    (MIX != 1 | (shape = 2 & !fault_lo & !fault_hi)) &
    (MIX != 2 | shape != 2) &
    !(fault_lo & fault_hi) &
    (shape != 1 | readable(s, j, 1)) &
    (shape != 0 | readable(s, j, 0))
  ==>
  begin
    s.rob[j].issued := true;
    s.rob[j].upper_first := false;
    s.rob[j].shape := shape;
    s.rob[j].faults[0] := fault_lo;
    s.rob[j].faults[1] := fault_hi;
    if shape = 2 then
      s.rob[j].half[0] := PENDING;
      s.rob[j].half[1] := PENDING;
    else
      s.rob[j].half[shape] := DONE;
      s.rob[j].half[1 - shape] := UNUSED;
      s.rob[j].value[shape] := read(s, j, shape);
    endif;
  end;
end;

-- one pass of a split load's half, which may miss in the dtlb, be stopped
-- by the d-cache (a nack or a miss) or fault. The oldest access is stopped
-- at most once, as the d-cache's forward-progress rules allow. A LO pass
-- that the d-cache stops while no half is kept may turn the load to its HI
-- half first, once.

ruleset j: RobIdx; nack: boolean; turn: boolean do
  rule "load half"
    can_load_half(s, j) &
    (!nack | !PROGRESS | j != 0 | !s.head_nacked) &
    (!turn | (nack & load_half(s.rob[j]) = 0 & s.rob[j].half[1] = PENDING &
              !s.rob[j].upper_first))
  ==>
  var w: Word;
      hit: boolean;
  begin
    w := load_half(s.rob[j]);
    hit := lookup(s, j, w);
    if hit & nack & !s.rob[j].faults[w] then
      if j = 0 then
        s.head_nacked := true;
      endif;
      if turn then
        s.rob[j].upper_first := true;
      endif;
      if !SPLIT_KEEP_HALF_RESULT then
        s.rob[j].half[1 - w] := PENDING;
        s.rob[j].holds := false;
      endif;
    elsif hit then
      if s.rob[j].faults[w] then
        s.rob[j].half[w] := FAULT;
      elsif s.rob[j].half[1 - w] = PENDING & !buffer_for(s, j) then
        -- a first pass with no buffer for it keeps nothing
        s.rob[j].no_buffer := true;
      else
        s.rob[j].half[w] := DONE;
        s.rob[j].value[w] := read(s, j, w);
        s.rob[j].no_buffer := false;
        s.rob[j].holds := s.rob[j].half[1 - w] = PENDING;
      endif;
      if load_done(s.rob[j]) then
        s.rob[j].holds := false;
      endif;
    elsif !SPLIT_KEEP_HALF_RESULT then
      s.rob[j].half[1 - w] := PENDING;
      s.rob[j].holds := false;
    endif;
  end;
end;

-- the dtlb

rule "walk answer"
  PROGRESS & s.walk_busy
==>
begin
  if !s.tlb_kept | s.walk_oldest then
    s.tlb_page := s.walk_page;
    s.tlb_kept := s.walk_oldest;
  endif;
  s.walk_busy := false;
  s.walk_oldest := false;
  s.head_first := s.head_asleep;
  s.head_asleep := false;
  undefine s.walk_page;
end;

rule "other traffic evicts"
  PROGRESS & s.tlb_page != 2 & !s.tlb_kept
==>
begin
  s.tlb_page := 2;
end;

-- commit, trap and drain

rule "commit load"
  s.rob_count > 0 &
  !s.rob[0].store &
  load_done(s.rob[0])
==>
begin
  if any_fault(s.rob[0].half) then
    flush(s);
    s.next_pc := (s.next_pc + 1) % PROG;
  elsif s.rob[0].marked then
    flush(s);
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
  assert !(s.sq[k].split & (s.sq[k].faults[0] | s.sq[k].faults[1]))
    "a split store with a faulting half became drainable";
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
  s.sq[s.rob[0].slot].split &
  both_decided(s.sq[s.rob[0].slot].half) &
  any_fault(s.sq[s.rob[0].slot].half)
==>
begin
  flush(s);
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
      -- the HI write lands and frees the upper-page register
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
    p > 0 & p < s.rob_count
  ==>
  begin
    squash(s, p);
  end;
end;

rule "interrupt"
  s.rob_count > 0
==>
begin
  flush(s);
end;

-- A faulting store must never show its bytes, so no load can take them and
-- no drain can write them.
invariant "a split store with a faulting half is visible"
  forall k: SqIdx do
    (isundefined(s.sq[k].split) | !s.sq[k].split | !s.sq[k].addr_valid |
     !(s.sq[k].faults[0] | s.sq[k].faults[1]))
  endforall;

-- Every state must be able to finish its own instructions without a new
-- dispatch, a mispredict or an interrupt, which could otherwise hide a hang.
-- A dtlb miss finishes through the walk answer, and a register held by a
-- committed store through the drain.
invariant "a load or store cannot proceed"
  s.rob_count = 0 |
  can_commit(s) |
  s.walk_busy |
  (s.sq_count > 0 & s.sq[s.sq_head].committed) |
  (exists j: RobIdx do
     can_sta(s, j) | can_sta_half_keep(s, j) | can_std(s, j) | can_issue(s, j) |
     can_load_half(s, j)
   endexists);
