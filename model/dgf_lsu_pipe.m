-- One firing of the clock rule is one cycle of the whole lsu. Each word
-- stands for a d-cache line in its own way of one set and has two bytes.
-- A store writes one value into every byte of its mask. Data never steers
-- control here, so one marked value (1) at a time is enough: a load that
-- takes a byte from the wrong store or a stale copy differs from the
-- architectural memory once the right store is the marked one.

const
  LQ_SIZE: 1;
  SQ_SIZE: 2;
  WORDS: 1;

  -- rules of the design; clearing one of the first five reproduces its
  -- counterexample
  LQ_ADDR_AT_AG: true;
  KEEP_LANDED_DATA: true;
  DRAIN_BYPASS: true;
  ATOMIC_NO_FORWARD: true;
  STA_SEARCH: true;
  VISIBLE_UNTIL_LANDING: true;

  SHAPES: WORDS * 3;
  ISSUE_CHOICES: 1 + LQ_SIZE * 2 * SHAPES;
  EV_EVICT: 5;
  EV_STA: EV_EVICT + WORDS;
  EV_STD: EV_STA + SQ_SIZE * SHAPES;
  EVENTS: EV_STD + SQ_SIZE * 2;

type
  Word: 0..WORDS-1;
  ByteIdx: 0..1;
  Bits: 0..3;
  Mask: 1..3;
  Value: 0..1;
  LqIdx: 0..LQ_SIZE-1;
  LqCount: 0..LQ_SIZE;
  SqIdx: 0..SQ_SIZE-1;
  SqCount: 0..SQ_SIZE;
  Source: 0..SQ_SIZE;
  Merge: 1..2;
  IssueChoice: 0..ISSUE_CHOICES-1;
  EventChoice: 0..EVENTS-1;

  LoadWait: enum { LW_NONE, LW_STA, LW_STD, LW_ATOMIC, LW_FILL };
  LqEntry: record
    wait: LoadWait;
    issued: boolean;
    done: boolean;
    has_addr: boolean;
    addr: Word;
    mask: Mask;
    older: SqCount;
    data: Bits;
    replay: boolean;
  end;

  DrainState: enum { DS_WAIT, DS_FLIGHT, DS_LANDED };
  SqEntry: record
    atomic: boolean;
    committed: boolean;
    drain: DrainState;
    addr_valid: boolean;
    addr: Word;
    mask: Mask;
    data_valid: boolean;
    data: Value;
  end;

  LdStage: record
    valid: boolean;
    lq: LqIdx;
    named: boolean;
    addr: Word;
    mask: Mask;
    src: array [ByteIdx] of Source;
    src_gone: boolean;
  end;

  DrStage: record
    valid: boolean;
    word: Word;
    mask: Mask;
    data: Bits;
    base: Bits;
    entries: Merge;
  end;

  Lsu: record
    lq: array [LqIdx] of LqEntry;
    lq_count: LqCount;
    sq: array [SqIdx] of SqEntry;
    sq_count: SqCount;
    dc1: LdStage;
    dc2: LdStage;
    d2: DrStage;
    d3: DrStage;
    present: array [Word] of boolean;
    fill: array [Word] of boolean;
    cache: array [Word] of Bits;
    mem: array [Word] of Bits;
    arch: array [Word] of Bits;
  end;

var
  s: Lsu;

-- byte helpers

function bit(x: Bits; b: ByteIdx): Value;
begin
  if b = 0 then
    return x % 2;
  else
    return x / 2;
  endif;
end;

function has(m: Mask; b: ByteIdx): boolean;
begin
  return bit(m, b) = 1;
end;

function overlap(a: Mask; b: Mask): boolean;
begin
  return exists i: ByteIdx do has(a, i) & has(b, i) endexists;
end;

function merge(base: Bits; m: Mask; d: Bits): Bits;
var r: Bits;
begin
  r := 0;
  for i: ByteIdx do
    if has(m, i) then
      r := r + bit(d, i) * (i + 1);
    else
      r := r + bit(base, i) * (i + 1);
    endif;
  endfor;
  return r;
end;

function spread(v: Value): Bits;
begin
  return v * 3;
end;

-- a store may write the marked value only while no copy of it is live
function marked_live(var x: Lsu): boolean;
begin
  return (exists w: Word do
            (!isundefined(x.cache[w]) & x.cache[w] != 0) |
            (!isundefined(x.mem[w]) & x.mem[w] != 0) |
            x.arch[w] != 0
          endexists) |
         (exists k: SqIdx do
            k < x.sq_count & x.sq[k].data_valid & x.sq[k].data != 0
          endexists) |
         (exists j: LqIdx do
            j < x.lq_count & x.lq[j].done & x.lq[j].data != 0
          endexists) |
         (x.d2.valid & x.d2.data != 0) |
         (x.d3.valid & (x.d3.data != 0 | x.d3.base != 0));
end;

-- store-queue search

function searchable(e: SqEntry): boolean;
begin
  if VISIBLE_UNTIL_LANDING then
    return e.drain != DS_LANDED;
  else
    return e.drain = DS_WAIT;
  endif;
end;

-- youngest older store that writes byte b, or SQ_SIZE for the cache
function source(var x: Lsu; older: SqCount; w: Word; m: Mask; b: ByteIdx): Source;
var r: Source;
begin
  r := SQ_SIZE;
  for k: SqIdx do
    if k < older then
      if searchable(x.sq[k]) & x.sq[k].addr_valid then
        if x.sq[k].addr = w & has(x.sq[k].mask, b) & has(m, b) then
          r := k;
        endif;
      endif;
    endif;
  endfor;
  return r;
end;

function unknown_older(var x: Lsu; older: SqCount): boolean;
begin
  return exists k: SqIdx do
    k < older & searchable(x.sq[k]) & !x.sq[k].addr_valid
  endexists;
end;

function needs_atomic(var x: Lsu; older: SqCount; w: Word; m: Mask): boolean;
var k: Source;
begin
  for b: ByteIdx do
    k := source(x, older, w, m, b);
    if k != SQ_SIZE then
      if x.sq[k].atomic & ATOMIC_NO_FORWARD then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function needs_std(var x: Lsu; older: SqCount; w: Word; m: Mask): boolean;
var k: Source;
begin
  for b: ByteIdx do
    k := source(x, older, w, m, b);
    if k != SQ_SIZE then
      if !x.sq[k].data_valid then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function needs_cache(var x: Lsu; older: SqCount; w: Word; m: Mask): boolean;
begin
  return exists b: ByteIdx do
    has(m, b) & source(x, older, w, m, b) = SQ_SIZE
  endexists;
end;

-- a waiting load may reissue once its reason is gone
function can_issue(var x: Lsu; i: LqIdx): boolean;
var e: LqEntry;
begin
  e := x.lq[i];
  if e.issued | e.done then
    return false;
  endif;
  switch e.wait
  case LW_NONE:
    return true;
  case LW_STA:
    return !unknown_older(x, e.older);
  case LW_ATOMIC:
    return !needs_atomic(x, e.older, e.addr, e.mask);
  case LW_STD:
    return !needs_std(x, e.older, e.addr, e.mask);
  case LW_FILL:
    return !x.fill[e.addr];
  endswitch;
end;

function committed_count(var x: Lsu): SqCount;
var c: SqCount;
begin
  c := 0;
  for k: SqIdx do
    if k < x.sq_count then
      if x.sq[k].committed then
        c := c + 1;
      endif;
    endif;
  endfor;
  return c;
end;

function load_on_word(x: LdStage; w: Word): boolean;
begin
  return x.valid & x.addr = w;
end;

procedure clear_stage(var x: LdStage);
begin
  x.valid := false;
  undefine x.lq;
  undefine x.named;
  undefine x.addr;
  undefine x.mask;
  undefine x.src;
  undefine x.src_gone;
end;

procedure clear_drain(var x: DrStage);
begin
  x.valid := false;
  undefine x.word;
  undefine x.mask;
  undefine x.data;
  undefine x.base;
  undefine x.entries;
end;

procedure cancel(var n: Lsu; i: LqIdx; why: LoadWait);
begin
  n.lq[i].issued := false;
  n.lq[i].wait := why;
end;

procedure pop_load(var n: Lsu);
begin
  for j: LqIdx do
    if j + 1 < n.lq_count then
      n.lq[j] := n.lq[j + 1];
    else
      undefine n.lq[j];
    endif;
  endfor;
  n.lq_count := n.lq_count - 1;
  if n.dc1.valid then
    assert n.dc1.lq > 0 "committed load still in the pipe";
    n.dc1.lq := n.dc1.lq - 1;
  endif;
  if n.dc2.valid then
    assert n.dc2.lq > 0 "committed load still in the pipe";
    n.dc2.lq := n.dc2.lq - 1;
  endif;
end;

procedure free_stores(var n: Lsu; r: SqCount);
begin
  if r > 0 then
    for k: SqIdx do
      if k + r < n.sq_count then
        n.sq[k] := n.sq[k + r];
      else
        undefine n.sq[k];
      endif;
    endfor;
    n.sq_count := n.sq_count - r;
    for j: LqIdx do
      if j < n.lq_count then
        if n.lq[j].older > r then
          n.lq[j].older := n.lq[j].older - r;
        else
          n.lq[j].older := 0;
        endif;
      endif;
    endfor;
    if n.dc2.valid then
      for b: ByteIdx do
        if !isundefined(n.dc2.src[b]) then
          if n.dc2.src[b] != SQ_SIZE then
            if n.dc2.src[b] < r then
              n.dc2.src_gone := true;
              undefine n.dc2.src[b];
            else
              n.dc2.src[b] := n.dc2.src[b] - r;
            endif;
          endif;
        endif;
      endfor;
    endif;
  endif;
end;

startstate "reset"
begin
  undefine s;
  s.lq_count := 0;
  s.sq_count := 0;
  clear_stage(s.dc1);
  clear_stage(s.dc2);
  clear_drain(s.d2);
  clear_drain(s.d3);
  for w: Word do
    s.present[w] := false;
    s.fill[w] := false;
    s.mem[w] := 0;
    s.arch[w] := 0;
  endfor;
end;

ruleset iss: IssueChoice; ev: EventChoice do
  rule "clock"
    -- load issue: none, or an lq entry with its address, mask and the
    -- predictor's choice for older stores of unknown address
    (iss = 0 |
     ((iss - 1) / (2 * SHAPES) < s.lq_count &
      can_issue(s, (iss - 1) / (2 * SHAPES)) &
      (!s.lq[(iss - 1) / (2 * SHAPES)].has_addr |
       (s.lq[(iss - 1) / (2 * SHAPES)].addr = ((iss - 1) % SHAPES) / 3 &
        s.lq[(iss - 1) / (2 * SHAPES)].mask = (iss - 1) % 3 + 1)) &
      ((iss - 1) % (2 * SHAPES) < SHAPES |
       unknown_older(s, s.lq[(iss - 1) / (2 * SHAPES)].older)))) &
    -- one other event: 0 none, 1 load, 2 store, 3 atomic, 4 refill, then
    -- eviction of each word, then STA and STD of each store-queue entry
    (ev = 0 |
     (ev = 1 & s.lq_count < LQ_SIZE) |
     ((ev = 2 | ev = 3) & s.sq_count < SQ_SIZE) |
     (ev = 4 & exists w: Word do s.fill[w] endexists) |
     (ev >= EV_EVICT & ev < EV_STA &
      s.present[ev - EV_EVICT] &
      !load_on_word(s.dc1, ev - EV_EVICT) & !load_on_word(s.dc2, ev - EV_EVICT) &
      !(exists k: SqIdx do
          k < s.sq_count & s.sq[k].addr_valid & s.sq[k].addr = ev - EV_EVICT &
          s.sq[k].drain != DS_LANDED & (s.sq[k].committed | s.sq[k].atomic)
        endexists)) |
     (ev >= EV_STA & ev < EV_STD &
      (ev - EV_STA) / SHAPES < s.sq_count &
      !s.sq[(ev - EV_STA) / SHAPES].addr_valid) |
     (ev >= EV_STD &
      (ev - EV_STD) / 2 < s.sq_count &
      !s.sq[(ev - EV_STD) / 2].data_valid &
      ((ev - EV_STD) % 2 = 0 | !marked_live(s))))
  ==>
  var n: Lsu;
      c: SqCount;
      r: SqCount;
      flush: boolean;
      popped: boolean;
      i: LqIdx;
      k: SqIdx;
      w: Word;
      m: Mask;
      src: Source;
      d: Bits;
      gets_cache: boolean;
      read_word: boolean;
      start: boolean;
      landed: 0..2;
  begin
    n := s;
    flush := false;
    popped := false;
    r := 0;
    c := committed_count(s);

    -- commit
    if s.lq_count > 0 & s.lq[0].older <= c then
      if s.lq[0].done then
        if s.lq[0].replay then
          flush := true;
        else
          for b: ByteIdx do
            if has(s.lq[0].mask, b) then
              assert bit(s.lq[0].data, b) = bit(s.arch[s.lq[0].addr], b)
                "load did not return the youngest older store";
            endif;
          endfor;
          popped := true;
        endif;
      endif;
    elsif c < s.sq_count then
      if s.sq[c].addr_valid & s.sq[c].data_valid then
        w := s.sq[c].addr;
        if !s.sq[c].atomic then
          n.sq[c].committed := true;
          n.arch[w] := merge(s.arch[w], s.sq[c].mask, spread(s.sq[c].data));
        elsif c = 0 & !s.d2.valid & !s.d3.valid then
          -- the atomic runs at the head once every older store has drained
          if !s.present[w] then
            n.fill[w] := true;
          elsif !load_on_word(s.dc2, w) then
            d := merge(s.cache[w], s.sq[c].mask, spread(1 - s.sq[c].data));
            n.cache[w] := d;
            n.arch[w] := d;
            r := 1;
          endif;
        endif;
      endif;
    endif;

    -- drain write
    if s.d3.valid then
      w := s.d3.word;
      assert s.present[w] "drain writes a word that is not present";
      n.cache[w] := merge(s.d3.base, s.d3.mask, s.d3.data);
      landed := 0;
      for k2: SqIdx do
        if k2 < s.sq_count then
          if s.sq[k2].drain = DS_FLIGHT & landed < s.d3.entries then
            n.sq[k2].drain := DS_LANDED;
            landed := landed + 1;
          endif;
        endif;
      endfor;
      assert landed = s.d3.entries "drain lost its store-queue entries";
    endif;
    clear_drain(n.d3);

    -- drain read, with the word of an older drain still being written
    if s.d2.valid then
      n.d3 := s.d2;
      w := s.d2.word;
      if DRAIN_BYPASS & s.d3.valid & s.d3.word = w then
        n.d3.base := merge(s.d3.base, s.d3.mask, s.d3.data);
      else
        n.d3.base := s.cache[w];
      endif;
    endif;
    clear_drain(n.d2);

    -- drain tag read, in a cycle without a load in DC1
    if !s.dc1.valid then
      start := false;
      for k2: SqIdx do
        if k2 < s.sq_count & !start then
          if s.sq[k2].drain = DS_WAIT then
            start := true;
            if s.sq[k2].committed & !s.sq[k2].atomic then
              w := s.sq[k2].addr;
              if !s.present[w] then
                n.fill[w] := true;
              else
                n.d2.valid := true;
                n.d2.word := w;
                n.d2.mask := s.sq[k2].mask;
                n.d2.data := spread(s.sq[k2].data);
                n.d2.entries := 1;
                n.sq[k2].drain := DS_FLIGHT;
                if k2 + 1 < s.sq_count then
                  if s.sq[k2 + 1].committed & !s.sq[k2 + 1].atomic &
                     s.sq[k2 + 1].addr = w then
                    n.d2.mask := merge(s.sq[k2].mask, s.sq[k2 + 1].mask, 3);
                    n.d2.data := merge(n.d2.data, s.sq[k2 + 1].mask,
                                       spread(s.sq[k2 + 1].data));
                    n.d2.entries := 2;
                    n.sq[k2 + 1].drain := DS_FLIGHT;
                  endif;
                endif;
              endif;
            endif;
          endif;
        endif;
      endfor;
    endif;

    -- DC2 reads the hit way and the forwarded bytes, and the result is
    -- written back one cycle later in DC3, which the model folds into DC2
    clear_stage(n.dc2);
    if s.dc2.valid then
      i := s.dc2.lq;
      w := s.dc2.addr;
      m := s.dc2.mask;
      if s.dc2.src_gone then
        error "forwarding source left the store queue before DC2";
      endif;
      gets_cache := exists b: ByteIdx do
        has(m, b) & s.dc2.src[b] = SQ_SIZE
      endexists;
      read_word := s.d2.valid & s.d2.word = w &
                   !(DRAIN_BYPASS & s.d3.valid & s.d3.word = w);
      if gets_cache & (read_word | (s.d3.valid & s.d3.word = w)) then
        -- the drain holds the way's single port this cycle
        cancel(n, i, LW_NONE);
      else
        d := 0;
        for b: ByteIdx do
          if has(m, b) then
            src := s.dc2.src[b];
            if src = SQ_SIZE then
              assert s.present[w] "load reads a word that is not present";
              d := d + bit(s.cache[w], b) * (b + 1);
            else
              assert src < s.sq_count & s.sq[src].data_valid
                "forwarding source has no data";
              d := d + s.sq[src].data * (b + 1);
            endif;
          endif;
        endfor;
        n.lq[i].data := d;
        n.lq[i].done := true;
        n.lq[i].issued := false;
      endif;
    endif;

    -- DC1 tag compare and store-queue search
    clear_stage(n.dc1);
    if s.dc1.valid then
      i := s.dc1.lq;
      w := s.dc1.addr;
      m := s.dc1.mask;
      if !LQ_ADDR_AT_AG then
        n.lq[i].has_addr := true;
        n.lq[i].addr := w;
        n.lq[i].mask := m;
      endif;
      if s.dc1.named & unknown_older(s, s.lq[i].older) then
        cancel(n, i, LW_STA);
      elsif needs_atomic(s, s.lq[i].older, w, m) then
        cancel(n, i, LW_ATOMIC);
      elsif needs_std(s, s.lq[i].older, w, m) then
        cancel(n, i, LW_STD);
      elsif needs_cache(s, s.lq[i].older, w, m) & !s.present[w] then
        cancel(n, i, LW_FILL);
        n.fill[w] := true;
      else
        n.dc2 := s.dc1;
        undefine n.dc2.named;
        n.dc2.src_gone := false;
        for b: ByteIdx do
          if has(m, b) then
            n.dc2.src[b] := source(s, s.lq[i].older, w, m, b);
          endif;
        endfor;
      endif;
    endif;

    -- issue and AG, folded into one step: the address reaches the lq in
    -- AG, the cycle before the load's DC1
    if iss != 0 then
      i := (iss - 1) / (2 * SHAPES);
      n.lq[i].issued := true;
      n.lq[i].wait := LW_NONE;
      n.dc1.valid := true;
      n.dc1.lq := i;
      n.dc1.named := ((iss - 1) % (2 * SHAPES)) >= SHAPES;
      n.dc1.addr := ((iss - 1) % SHAPES) / 3;
      n.dc1.mask := (iss - 1) % 3 + 1;
      if LQ_ADDR_AT_AG then
        n.lq[i].has_addr := true;
        n.lq[i].addr := n.dc1.addr;
        n.lq[i].mask := n.dc1.mask;
      endif;
    endif;

    -- STA writes the address and marks younger loads that already searched
    if ev >= EV_STA & ev < EV_STD then
      k := (ev - EV_STA) / SHAPES;
      w := ((ev - EV_STA) % SHAPES) / 3;
      m := (ev - EV_STA) % 3 + 1;
      n.sq[k].addr_valid := true;
      n.sq[k].addr := w;
      n.sq[k].mask := m;
      if STA_SEARCH then
        for j: LqIdx do
          if j < s.lq_count then
            if s.lq[j].older > k & s.lq[j].has_addr then
              if s.lq[j].addr = w & overlap(s.lq[j].mask, m) &
                 (s.lq[j].done |
                  (s.dc1.valid & s.dc1.lq = j) |
                  (s.dc2.valid & s.dc2.lq = j)) then
                n.lq[j].replay := true;
              endif;
            endif;
          endif;
        endfor;
      endif;
    endif;

    -- STD
    if ev >= EV_STD then
      k := (ev - EV_STD) / 2;
      n.sq[k].data_valid := true;
      n.sq[k].data := (ev - EV_STD) % 2;
    endif;

    -- refill and eviction
    if ev = 4 then
      for w2: Word do
        if s.fill[w2] then
          n.fill[w2] := false;
          n.present[w2] := true;
          n.cache[w2] := s.mem[w2];
          undefine n.mem[w2];
        endif;
      endfor;
    endif;
    if ev >= EV_EVICT & ev < EV_STA then
      w := ev - EV_EVICT;
      n.mem[w] := s.cache[w];
      n.present[w] := false;
      undefine n.cache[w];
    endif;

    -- a load marked by a STA flushes itself and everything younger at the head
    if flush then
      for j: LqIdx do
        undefine n.lq[j];
      endfor;
      n.lq_count := 0;
      for k2: SqIdx do
        if k2 >= c then
          undefine n.sq[k2];
        endif;
      endfor;
      n.sq_count := c;
      clear_stage(n.dc1);
      clear_stage(n.dc2);
    elsif ev = 1 then
      i := s.lq_count;
      n.lq[i].wait := LW_NONE;
      n.lq[i].issued := false;
      n.lq[i].done := false;
      n.lq[i].has_addr := false;
      n.lq[i].older := s.sq_count;
      n.lq[i].replay := false;
      n.lq_count := s.lq_count + 1;
    elsif ev = 2 | ev = 3 then
      k := s.sq_count;
      n.sq[k].atomic := ev = 3;
      n.sq[k].committed := false;
      n.sq[k].drain := DS_WAIT;
      n.sq[k].addr_valid := false;
      n.sq[k].data_valid := false;
      n.sq_count := s.sq_count + 1;
    endif;

    if popped then
      pop_load(n);
    endif;

    -- free the head entries whose array write has landed; their data stays
    -- one more cycle for a load that selected them in DC1
    if r = 0 then
      for k2: SqIdx do
        if k2 < n.sq_count & k2 < s.sq_count then
          if (KEEP_LANDED_DATA & s.sq[k2].drain = DS_LANDED) |
             (!KEEP_LANDED_DATA & n.sq[k2].drain = DS_LANDED) then
            r := r + 1;
          endif;
        endif;
      endfor;
    endif;
    free_stores(n, r);

    -- a wait whose reason is gone is the same state as no wait
    for j: LqIdx do
      if j < n.lq_count then
        if n.lq[j].wait != LW_NONE & can_issue(n, j) then
          n.lq[j].wait := LW_NONE;
        endif;
      endif;
    endfor;

    s := n;
  end;
end;

liveness "the queues can empty"
  s.lq_count = 0 & s.sq_count = 0;
