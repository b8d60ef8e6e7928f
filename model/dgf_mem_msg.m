-- Two cacheable lines share the single d-cache way and the single l2 way,
-- so every fill evicts. One i/o register sits behind the uncached path.
-- Every store writes the complement of the line's current value, so any
-- stale copy returned to a load shows up as a data mismatch.
-- A line fill waits in the l2 fill buffer, which has a place for each l2
-- mshr, until it has been both forwarded to the d-cache and written into
-- the l2 array, in either order.

const
  LINES: 2;
  DC_MSHRS: 2;
  L2_MSHRS: 2;
  L2_WBS: 2;
  UC_WRITES: 2;
  -- the two runs: cacheable traffic alone, and with the uncached path
  UNCACHED: false;

  -- hazard rules of the design; clearing one reproduces its counterexample
  WAIT_DC_WB: true;
  WAIT_AXI_WB: true;
  WAIT_UC_WRITES: true;
  DROP_FAILED_STORE: true;
  KEEP_FILL_MSHR: true;
  WB_REPLACES_BUFFER: true;

type
  LineId: 0..LINES-1;
  Value: 0..1;
  DcMshrId: 0..DC_MSHRS-1;
  L2MshrId: 0..L2_MSHRS-1;
  L2WbId: 0..L2_WBS-1;
  UcCount: 0..UC_WRITES;
  UcIndex: 0..UC_WRITES-1;

  CacheLine: record
    valid: boolean;
    tag: LineId;
    dirty: boolean;
    data: Value;
  end;

  DcMshrState: enum { DM_IDLE, DM_REQ, DM_WAIT, DM_FILLED };
  DcMshr: record
    state: DcMshrState;
    line: LineId;
    load: boolean;
    store: boolean;
    store_data: Value;
    data: Value;
    err: boolean;
  end;

  DcWbState: enum { DW_IDLE, DW_PUT, DW_ACK };
  DcWb: record
    state: DcWbState;
    line: LineId;
    data: Value;
  end;

  L2MshrState: enum { LM_IDLE, LM_AR, LM_BUF };
  L2Mshr: record
    state: L2MshrState;
    line: LineId;
    requester: DcMshrId;
    data: Value;
    dirty: boolean;
    answered: boolean;
    written: boolean;
  end;

  L2Wb: record
    busy: boolean;
    line: LineId;
    data: Value;
  end;

  DrainState: enum { DR_IDLE, DR_STORE, DR_MISS, DR_UNCACHED };
  Drain: record
    state: DrainState;
    line: LineId;
    data: Value;
  end;

  LoadState: enum { LD_IDLE, LD_MISS };
  UcReadState: enum { UR_IDLE, UR_HELD, UR_AR };

  BusErrKind: 0..3;
  BusErr: record
    valid: boolean;
    kind: BusErrKind;
    line: LineId;
    uncached: boolean;
    overflow: boolean;
  end;

var
  -- d-cache
  dc: CacheLine;
  dc_mshr: array [DcMshrId] of DcMshr;
  dc_wb: DcWb;
  load_state: LoadState;
  load_line: LineId;
  drain: Drain;

  -- l2 and its axi master
  l2: CacheLine;
  l2_mshr: array [L2MshrId] of L2Mshr;
  l2_wb: array [L2WbId] of L2Wb;
  uc_wq: array [UcIndex] of Value;
  uc_wcount: UcCount;
  uc_read: UcReadState;
  mbuserr: BusErr;

  -- axi slave
  mem: array [LineId] of Value;
  dev: Value;

  -- reference values in program order
  ghost: array [LineId] of Value;
  lost: array [LineId] of boolean;
  ghost_dev: Value;
  dev_unknown: boolean;

-- helpers

procedure report_bus_error(kind: BusErrKind; line: LineId; uncached: boolean);
begin
  if mbuserr.valid then
    mbuserr.overflow := true;
  else
    mbuserr.valid := true;
    mbuserr.kind := kind;
    mbuserr.uncached := uncached;
    if uncached then
      undefine mbuserr.line;
    else
      mbuserr.line := line;
    endif;
  endif;
end;

function dc_has_mshr(line: LineId): boolean;
begin
  return exists m: DcMshrId do
    dc_mshr[m].state != DM_IDLE & dc_mshr[m].line = line
  endexists;
end;

function dc_wb_holds(line: LineId): boolean;
begin
  return dc_wb.state != DW_IDLE & dc_wb.line = line;
end;

-- an mshr holds its line until its buffered fill is written
function l2_mshr_holds(m: L2MshrId): boolean;
begin
  return l2_mshr[m].state != LM_IDLE &
    (KEEP_FILL_MSHR | l2_mshr[m].state != LM_BUF | !l2_mshr[m].answered);
end;

function l2_has_mshr(line: LineId): boolean;
begin
  return exists m: L2MshrId do
    l2_mshr_holds(m) & l2_mshr[m].line = line
  endexists;
end;

-- the line's fill sits in the buffer and the d-cache already has it
function l2_buffered(line: LineId): boolean;
begin
  return exists m: L2MshrId do
    l2_mshr_holds(m) & l2_mshr[m].line = line &
    l2_mshr[m].state = LM_BUF & l2_mshr[m].answered
  endexists;
end;

function l2_wb_holds(line: LineId): boolean;
begin
  return exists w: L2WbId do
    l2_wb[w].busy & l2_wb[w].line = line
  endexists;
end;

function l2_wb_free(): boolean;
begin
  return exists w: L2WbId do !l2_wb[w].busy endexists;
end;

procedure l2_evict();
begin
  if l2.valid & l2.dirty then
    for w: L2WbId do
      if !l2_wb[w].busy & l2.valid then
        l2_wb[w].busy := true;
        l2_wb[w].line := l2.tag;
        l2_wb[w].data := l2.data;
        l2.valid := false;
      endif;
    endfor;
    assert !l2.valid "l2 victim without a write-back slot";
  endif;
  l2.valid := false;
  undefine l2.tag;
  undefine l2.dirty;
  undefine l2.data;
end;

procedure check_load(line: LineId; data: Value);
begin
  if !lost[line] then
    assert data = ghost[line] "load returned a value that is not the last one written";
  endif;
end;

procedure free_dc_mshr(m: DcMshrId);
begin
  dc_mshr[m].state := DM_IDLE;
  undefine dc_mshr[m].line;
  undefine dc_mshr[m].load;
  undefine dc_mshr[m].store;
  undefine dc_mshr[m].store_data;
  undefine dc_mshr[m].data;
  undefine dc_mshr[m].err;
end;

procedure free_l2_mshr(m: L2MshrId);
begin
  l2_mshr[m].state := LM_IDLE;
  undefine l2_mshr[m].line;
  undefine l2_mshr[m].requester;
  undefine l2_mshr[m].data;
  undefine l2_mshr[m].dirty;
  undefine l2_mshr[m].answered;
  undefine l2_mshr[m].written;
end;

procedure idle_drain();
begin
  drain.state := DR_IDLE;
  undefine drain.line;
  undefine drain.data;
end;

startstate "reset"
begin
  dc.valid := false;
  undefine dc.tag;
  undefine dc.dirty;
  undefine dc.data;
  for m: DcMshrId do
    free_dc_mshr(m);
  endfor;
  dc_wb.state := DW_IDLE;
  undefine dc_wb.line;
  undefine dc_wb.data;
  load_state := LD_IDLE;
  undefine load_line;
  idle_drain();

  l2.valid := false;
  undefine l2.tag;
  undefine l2.dirty;
  undefine l2.data;
  for m: L2MshrId do
    free_l2_mshr(m);
  endfor;
  for w: L2WbId do
    l2_wb[w].busy := false;
    undefine l2_wb[w].line;
    undefine l2_wb[w].data;
  endfor;
  undefine uc_wq;
  uc_wcount := 0;
  uc_read := UR_IDLE;
  mbuserr.valid := false;
  mbuserr.overflow := false;
  undefine mbuserr.kind;
  undefine mbuserr.line;
  undefine mbuserr.uncached;

  for l: LineId do
    mem[l] := 0;
    ghost[l] := 0;
    lost[l] := false;
  endfor;
  dev := 0;
  ghost_dev := 0;
  dev_unknown := false;
end;

-- core side

ruleset l: LineId do
  rule "load issue"
    load_state = LD_IDLE
  ==>
  begin
    if dc.valid & dc.tag = l then
      check_load(l, dc.data);
    else
      load_state := LD_MISS;
      load_line := l;
    endif;
  end;

  rule "store commit"
    drain.state = DR_IDLE & uc_read = UR_IDLE
  ==>
  begin
    drain.state := DR_STORE;
    drain.line := l;
    drain.data := 1 - ghost[l];
  end;
end;

-- an i/o load at the head of the rob holds back the commit of younger stores
rule "uncached store commit"
  UNCACHED & drain.state = DR_IDLE & uc_read = UR_IDLE
==>
begin
  drain.state := DR_UNCACHED;
  undefine drain.line;
  drain.data := 1 - ghost_dev;
end;

-- an i/o load is sent only when it is oldest and no store is left in the queue
rule "uncached load issue"
  UNCACHED & uc_read = UR_IDLE & drain.state = DR_IDLE
==>
begin
  uc_read := UR_HELD;
end;

rule "software clears mbuserr"
  mbuserr.valid
==>
begin
  mbuserr.valid := false;
  mbuserr.overflow := false;
  undefine mbuserr.kind;
  undefine mbuserr.line;
  undefine mbuserr.uncached;
end;

-- d-cache

rule "drain store hit"
  drain.state = DR_STORE & dc.valid & dc.tag = drain.line
==>
begin
  dc.data := drain.data;
  dc.dirty := true;
  ghost[drain.line] := drain.data;
  lost[drain.line] := false;
  idle_drain();
end;

-- a miss joins the line's mshr, or takes a free one once no write-back of
-- the line is pending
rule "load miss to mshr"
  load_state = LD_MISS &
  !(exists m: DcMshrId do
      dc_mshr[m].state != DM_IDLE & dc_mshr[m].line = load_line & dc_mshr[m].load
    endexists) &
  ((dc.valid & dc.tag = load_line) | dc_has_mshr(load_line) |
   (!(WAIT_DC_WB & dc_wb_holds(load_line)) &
    exists m: DcMshrId do dc_mshr[m].state = DM_IDLE endexists))
==>
begin
  if dc.valid & dc.tag = load_line then
    check_load(load_line, dc.data);
    load_state := LD_IDLE;
    undefine load_line;
  elsif dc_has_mshr(load_line) then
    for m: DcMshrId do
      if dc_mshr[m].state != DM_IDLE & dc_mshr[m].line = load_line then
        dc_mshr[m].load := true;
      endif;
    endfor;
  elsif !(WAIT_DC_WB & dc_wb_holds(load_line)) &
        exists m: DcMshrId do dc_mshr[m].state = DM_IDLE endexists then
    for m: DcMshrId do
      if dc_mshr[m].state = DM_IDLE & !dc_has_mshr(load_line) then
        dc_mshr[m].state := DM_REQ;
        dc_mshr[m].line := load_line;
        dc_mshr[m].load := true;
        dc_mshr[m].store := false;
        undefine dc_mshr[m].store_data;
        undefine dc_mshr[m].data;
        undefine dc_mshr[m].err;
      endif;
    endfor;
  endif;
end;

-- the committed store stays at the head of the drain until its fill returns
rule "drain store miss"
  drain.state = DR_STORE & !(dc.valid & dc.tag = drain.line) &
  (dc_has_mshr(drain.line) |
   (!(WAIT_DC_WB & dc_wb_holds(drain.line)) &
    exists m: DcMshrId do dc_mshr[m].state = DM_IDLE endexists))
==>
begin
  if dc_has_mshr(drain.line) then
    for m: DcMshrId do
      if dc_mshr[m].state != DM_IDLE & dc_mshr[m].line = drain.line then
        dc_mshr[m].store := true;
        dc_mshr[m].store_data := drain.data;
      endif;
    endfor;
  else
    for m: DcMshrId do
      if dc_mshr[m].state = DM_IDLE & !dc_has_mshr(drain.line) then
        dc_mshr[m].state := DM_REQ;
        dc_mshr[m].line := drain.line;
        dc_mshr[m].load := false;
        dc_mshr[m].store := true;
        dc_mshr[m].store_data := drain.data;
        undefine dc_mshr[m].data;
        undefine dc_mshr[m].err;
      endif;
    endfor;
  endif;
  drain.state := DR_MISS;
end;

ruleset m: DcMshrId do
  rule "d-cache fill installs"
    dc_mshr[m].state = DM_FILLED &
    !dc_mshr[m].err &
    !(dc.valid & dc.dirty & dc_wb.state != DW_IDLE)
  ==>
  var line: LineId;
  begin
    line := dc_mshr[m].line;
    if dc.valid & dc.tag = line then
      error "fill of a line already in the d-cache";
    endif;
    if dc.valid & dc.dirty then
      dc_wb.state := DW_PUT;
      dc_wb.line := dc.tag;
      dc_wb.data := dc.data;
    endif;
    dc.valid := true;
    dc.tag := line;
    dc.data := dc_mshr[m].data;
    dc.dirty := false;
    if dc_mshr[m].store then
      dc.data := dc_mshr[m].store_data;
      dc.dirty := true;
      ghost[line] := dc_mshr[m].store_data;
      lost[line] := false;
      assert drain.state = DR_MISS & drain.line = line "store fill without a waiting store";
      idle_drain();
    endif;
    if dc_mshr[m].load then
      assert load_state = LD_MISS & load_line = line "load fill without a waiting load";
      check_load(line, dc.data);
      load_state := LD_IDLE;
      undefine load_line;
    endif;
    free_dc_mshr(m);
  end;

  -- a failed fill installs nothing; the load takes an access fault and a
  -- committed store is dropped and reported
  rule "d-cache fill error"
    dc_mshr[m].state = DM_FILLED & dc_mshr[m].err
  ==>
  begin
    if dc_mshr[m].store then
      report_bus_error(3, dc_mshr[m].line, false);
      if DROP_FAILED_STORE then
        idle_drain();
      endif;
    endif;
    if dc_mshr[m].load then
      load_state := LD_IDLE;
      undefine load_line;
    endif;
    if DROP_FAILED_STORE | !dc_mshr[m].store then
      free_dc_mshr(m);
    else
      dc_mshr[m].state := DM_WAIT;
      dc_mshr[m].load := false;
      undefine dc_mshr[m].data;
      undefine dc_mshr[m].err;
    endif;
  end;
end;

rule "d-cache write-back ack"
  dc_wb.state = DW_ACK
==>
begin
  dc_wb.state := DW_IDLE;
  undefine dc_wb.line;
  undefine dc_wb.data;
end;

-- l2

-- a request for a line whose fill is still buffered waits for its write
ruleset d: DcMshrId do
  rule "l2 takes a fill request"
    dc_mshr[d].state = DM_REQ &
    !(WAIT_AXI_WB & l2_wb_holds(dc_mshr[d].line)) &
    !l2_buffered(dc_mshr[d].line) &
    ((l2.valid & l2.tag = dc_mshr[d].line) |
     exists m: L2MshrId do l2_mshr[m].state = LM_IDLE endexists)
  ==>
  var line: LineId;
  begin
    line := dc_mshr[d].line;
    if l2_has_mshr(line) then
      error "second fill request for a line the l2 is already filling";
    endif;
    if l2.valid & l2.tag = line then
      dc_mshr[d].state := DM_FILLED;
      dc_mshr[d].data := l2.data;
      dc_mshr[d].err := false;
    elsif exists m: L2MshrId do l2_mshr[m].state = LM_IDLE endexists then
      for m: L2MshrId do
        if l2_mshr[m].state = LM_IDLE & dc_mshr[d].state = DM_REQ then
          l2_mshr[m].state := LM_AR;
          l2_mshr[m].line := line;
          l2_mshr[m].requester := d;
          l2_mshr[m].answered := false;
          l2_mshr[m].written := false;
          l2_mshr[m].dirty := false;
          dc_mshr[d].state := DM_WAIT;
        endif;
      endfor;
    endif;
  end;
end;

-- a buffered fill is forwarded to the d-cache and written into the l2
-- array in either order, and leaves the buffer after both
ruleset m: L2MshrId do
  rule "l2 forwards a buffered fill"
    l2_mshr[m].state = LM_BUF & !l2_mshr[m].answered
  ==>
  var line: LineId;
      d: DcMshrId;
  begin
    line := l2_mshr[m].line;
    d := l2_mshr[m].requester;
    if dc_mshr[d].state != DM_WAIT | dc_mshr[d].line != line then
      error "fill data for a d-cache mshr that does not expect it";
    endif;
    dc_mshr[d].state := DM_FILLED;
    dc_mshr[d].data := l2_mshr[m].data;
    dc_mshr[d].err := false;
    l2_mshr[m].answered := true;
    undefine l2_mshr[m].requester;
    if l2_mshr[m].written then
      free_l2_mshr(m);
    endif;
  end;

  -- the bank write takes the line's own way when the array has it
  rule "l2 writes a buffered fill"
    l2_mshr[m].state = LM_BUF & !l2_mshr[m].written &
    ((l2.valid & l2.tag = l2_mshr[m].line) | !(l2.valid & l2.dirty) | l2_wb_free())
  ==>
  begin
    if !(l2.valid & l2.tag = l2_mshr[m].line) then
      l2_evict();
    endif;
    l2.valid := true;
    l2.tag := l2_mshr[m].line;
    l2.dirty := l2_mshr[m].dirty;
    l2.data := l2_mshr[m].data;
    l2_mshr[m].written := true;
    undefine l2_mshr[m].dirty;
    if l2_mshr[m].answered then
      free_l2_mshr(m);
    endif;
  end;
end;

-- a write-back to the l2 is a request for the line and waits for an axi
-- write-back of the same line; one to a line whose fill is still buffered
-- replaces the buffered data
rule "l2 takes a write-back"
  dc_wb.state = DW_PUT &
  !(WAIT_AXI_WB & l2_wb_holds(dc_wb.line)) &
  (l2_buffered(dc_wb.line) |
   (l2.valid & l2.tag = dc_wb.line) | !(l2.valid & l2.dirty) | l2_wb_free())
==>
var line: LineId;
begin
  line := dc_wb.line;
  if l2_has_mshr(line) & !l2_buffered(line) then
    error "write-back of a line the l2 is filling";
  endif;
  if l2_buffered(line) & WB_REPLACES_BUFFER then
    for m: L2MshrId do
      if l2_mshr_holds(m) & l2_mshr[m].line = line then
        l2_mshr[m].data := dc_wb.data;
        l2_mshr[m].dirty := true;
      endif;
    endfor;
  else
    if !(l2.valid & l2.tag = line) then
      l2_evict();
    endif;
    l2.valid := true;
    l2.tag := line;
    l2.dirty := true;
    l2.data := dc_wb.data;
  endif;
  dc_wb.state := DW_ACK;
end;

rule "l2 takes an uncached store"
  drain.state = DR_UNCACHED & uc_wcount < UC_WRITES
==>
begin
  uc_wq[uc_wcount] := drain.data;
  uc_wcount := uc_wcount + 1;
  ghost_dev := drain.data;
  dev_unknown := false;
  idle_drain();
end;

-- axi reads and writes are not ordered against each other
rule "l2 sends the uncached read"
  uc_read = UR_HELD & !(WAIT_UC_WRITES & uc_wcount > 0)
==>
begin
  uc_read := UR_AR;
end;

-- axi slave

ruleset m: L2MshrId; e: boolean do
  rule "axi read data"
    l2_mshr[m].state = LM_AR
  ==>
  var d: DcMshrId;
  begin
    if e then
      d := l2_mshr[m].requester;
      if dc_mshr[d].state != DM_WAIT | dc_mshr[d].line != l2_mshr[m].line then
        error "fill error for a d-cache mshr that does not expect it";
      endif;
      dc_mshr[d].state := DM_FILLED;
      undefine dc_mshr[d].data;
      dc_mshr[d].err := true;
      free_l2_mshr(m);
    else
      l2_mshr[m].state := LM_BUF;
      l2_mshr[m].data := mem[l2_mshr[m].line];
    endif;
  end;
end;

ruleset w: L2WbId; e: boolean do
  rule "axi write-back response"
    l2_wb[w].busy
  ==>
  begin
    if e then
      report_bus_error(1, l2_wb[w].line, false);
      lost[l2_wb[w].line] := true;
    else
      mem[l2_wb[w].line] := l2_wb[w].data;
    endif;
    l2_wb[w].busy := false;
    undefine l2_wb[w].line;
    undefine l2_wb[w].data;
  end;
end;

-- one axi id for uncached writes, so they complete in order
ruleset e: boolean do
  rule "axi uncached write response"
    uc_wcount > 0
  ==>
  begin
    if e then
      report_bus_error(2, 0, true);
      dev_unknown := true;
    else
      dev := uc_wq[0];
    endif;
    for i: UcIndex do
      if i + 1 < uc_wcount then
        uc_wq[i] := uc_wq[i + 1];
      else
        undefine uc_wq[i];
      endif;
    endfor;
    uc_wcount := uc_wcount - 1;
  end;

  rule "axi uncached read data"
    uc_read = UR_AR
  ==>
  begin
    if !e & !dev_unknown then
      assert dev = ghost_dev "uncached read passed an older uncached write";
    endif;
    uc_read := UR_IDLE;
  end;
end;

-- properties

invariant "one mshr per line in the d-cache"
  forall a: DcMshrId do forall b: DcMshrId do
    (a != b & dc_mshr[a].state != DM_IDLE & dc_mshr[b].state != DM_IDLE)
      -> dc_mshr[a].line != dc_mshr[b].line
  endforall endforall;

invariant "one mshr per line in the l2"
  forall a: L2MshrId do forall b: L2MshrId do
    (a != b & l2_mshr_holds(a) & l2_mshr_holds(b))
      -> l2_mshr[a].line != l2_mshr[b].line
  endforall endforall;

invariant "at most one axi write-back per line"
  forall a: L2WbId do forall b: L2WbId do
    (a != b & l2_wb[a].busy & l2_wb[b].busy) -> l2_wb[a].line != l2_wb[b].line
  endforall endforall;

invariant "a clean d-cache line matches the last write"
  (dc.valid & !dc.dirty & !lost[dc.tag]) -> dc.data = ghost[dc.tag];

liveness "every request completes"
  load_state = LD_IDLE & drain.state = DR_IDLE & uc_read = UR_IDLE &
  uc_wcount = 0 & dc_wb.state = DW_IDLE &
  (forall m: DcMshrId do dc_mshr[m].state = DM_IDLE endforall) &
  (forall m: L2MshrId do l2_mshr[m].state = LM_IDLE endforall) &
  (forall w: L2WbId do !l2_wb[w].busy endforall);
