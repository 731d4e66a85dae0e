-- ============================================================================
-- tracker.m  Admission and same-line hazard pipeline model
-- ============================================================================

-- ---- Sizes ----
const
  READS  : 2;
  WRITES : 2;
  LINES  : 2;
  AGE_MAX: 3;

  -- With the bypass, allocation counts a command issued in its own cycle as
  -- issued. Without it, a wait also clears on the free of the older entry.
  BYPASS : false;

type
  RdIdx: scalarset(READS);
  WrIdx: scalarset(WRITES);
  Line : scalarset(LINES);

  -- Data is the number of writes to its line admitted after the one that
  -- produced it, so the last admitted value is always 0. Ages saturate at
  -- AGE_MAX.
  Age: 0..AGE_MAX;

  RdKind : enum { HOST_DRAM, HOST_FORWARD, HOST_ZERO, SCRUB };
  RdPhase: enum { R_WAIT, R_ISSUED, R_CORRECTED };

  RdEntry: record
    valid : boolean;
    line  : Line;
    kind  : RdKind;
    phase : RdPhase;
    source: WrIdx;
    expect: Age;
    data  : Age;
    cancel: boolean;
  end;

  WrKind : enum { HOST_WR, ZERO_WR, SCRUB_WB };
  WrPhase: enum { W_WAIT, W_ISSUED, W_DONE };

  WrEntry: record
    valid : boolean;
    line  : Line;
    kind  : WrKind;
    phase : WrPhase;
    data  : Age;
    tail  : boolean;
    waw   : boolean;
    older : WrIdx;
    war   : array [RdIdx] of boolean;
  end;

  -- Stage B decides what it can from the live state and places the request
  -- in the request register, and the entry is allocated in the next cycle.
  ReqKind: enum { Q_HOST_RD, Q_ZERO_RD, Q_SCRUB_RD, Q_HOST_WR, Q_ZERO_WR, Q_SCRUB_WB };

  -- One core cycle runs column issue, then the allocation of the request
  -- register, then stage B, then the other events. Allocation still sees the
  -- tables of the start of the cycle unless BYPASS.
  Step: enum { ISSUE, ALLOC, ADMIT, EVENTS };

var
  rd       : array [RdIdx] of RdEntry;
  wr       : array [WrIdx] of WrEntry;
  dram     : array [Line] of Age;
  zeroed   : array [Line] of boolean;
  cleared  : boolean;
  step     : Step;
  fresh_rd : RdIdx;
  fresh_wr : WrIdx;
  issued_rd: RdIdx;
  issued_wr: WrIdx;
  req_valid: boolean;
  req_kind : ReqKind;
  req_line : Line;
  req_data : Age;

-- ---- Queries ----
function rd_fresh(r: RdIdx): boolean;
begin
  return !isundefined(fresh_rd) & fresh_rd = r;
end;

function wr_fresh(w: WrIdx): boolean;
begin
  return !isundefined(fresh_wr) & fresh_wr = w;
end;

function will_issue_rd(r: RdIdx; l: Line): boolean;
begin
  return rd[r].valid & rd[r].line = l
         & (rd[r].kind = HOST_DRAM | rd[r].kind = SCRUB) & rd[r].phase = R_WAIT;
end;

function pinned(w: WrIdx): boolean;
begin
  return exists r: RdIdx do
           rd[r].valid & rd[r].kind = HOST_FORWARD & rd[r].source = w
         endexists;
end;

function scrub_busy(): boolean;
begin
  return (exists r: RdIdx do rd[r].valid & rd[r].kind = SCRUB endexists)
         | (req_valid & req_kind = Q_SCRUB_RD);
end;

function req_read(): boolean;
begin
  return req_kind = Q_HOST_RD | req_kind = Q_ZERO_RD | req_kind = Q_SCRUB_RD;
end;

-- ---- Allocation view of issue state ----
function wr_unissued(w: WrIdx): boolean;
begin
  return wr[w].phase = W_WAIT
         | (!BYPASS & !isundefined(issued_wr) & issued_wr = w);
end;

function rd_unissued(r: RdIdx; l: Line): boolean;
begin
  return rd[r].valid & rd[r].line = l
         & (rd[r].kind = HOST_DRAM | rd[r].kind = SCRUB)
         & (rd[r].phase = R_WAIT
            | (!BYPASS & !isundefined(issued_rd) & issued_rd = r));
end;

function tail_pending(l: Line): boolean;
begin
  return exists w: WrIdx do
           wr[w].valid & wr[w].line = l & wr[w].tail & wr_unissued(w)
         endexists;
end;

function write_eligible(w: WrIdx): boolean;
begin
  return wr[w].valid & wr[w].phase = W_WAIT & !wr[w].waw
         & forall r: RdIdx do !wr[w].war[r] endforall;
end;

-- ---- Actions ----
function older_age(a: Age): Age;
begin
  if a < AGE_MAX then
    return a + 1;
  else
    return AGE_MAX;
  end;
end;

-- Every stored value of a line ages by one when a new value is admitted
procedure age_all(l: Line);
begin
  dram[l] := older_age(dram[l]);
  for w: WrIdx do
    if wr[w].valid & wr[w].line = l then
      wr[w].data := older_age(wr[w].data);
    end;
  end;
  for r: RdIdx do
    if rd[r].valid & rd[r].line = l & rd[r].kind != HOST_ZERO then
      if rd[r].kind = SCRUB then
        if rd[r].phase != R_WAIT then
          rd[r].data := older_age(rd[r].data);
        end;
      else
        rd[r].expect := older_age(rd[r].expect);
      end;
    end;
  end;
end;

-- Without the bypass a write-after-read bit also clears here, because the
-- read may have issued in the cycle the write was allocated
procedure free_rd(r: RdIdx);
begin
  undefine rd[r];
  rd[r].valid := false;
  if !BYPASS then
    for w: WrIdx do
      if wr[w].valid & !wr_fresh(w) then
        wr[w].war[r] := false;
      end;
    end;
  end;
end;

-- Without the bypass a write-after-write wait also clears here, because the
-- older write may have issued in the cycle the younger one was admitted
procedure free_wr(w: WrIdx);
begin
  undefine wr[w];
  wr[w].valid := false;
  if !BYPASS then
    for v: WrIdx do
      if wr[v].valid & !wr_fresh(v) & wr[v].waw & wr[v].older = w then
        wr[v].waw := false;
        undefine wr[v].older;
      end;
    end;
  end;
end;

-- The allocation of a write takes the tail and records its hazards. The clears
-- of an issue or free in the same cycle do not reach the new entry.
procedure admit_write(w: WrIdx; l: Line; k: WrKind; d: Age);
var prior: WrIdx;
begin
  undefine prior;
  for v: WrIdx do
    if wr[v].valid & wr[v].line = l & wr[v].tail then
      prior := v;
    end;
  end;

  alias n: wr[w] do
    n.valid := true;
    n.line  := l;
    n.kind  := k;
    n.phase := W_WAIT;
    n.data  := d;
    n.tail  := true;
    n.waw   := false;
    undefine n.older;
    if !isundefined(prior) then
      wr[prior].tail := false;
      if wr_unissued(prior) then
        n.waw   := true;
        n.older := prior;
      end;
    end;
    for r: RdIdx do
      n.war[r] := rd_unissued(r, l);
    end;
  end;
  fresh_wr := w;
end;

-- Stage B of a host or clear write makes its value the last admitted one and
-- cancels the write-back of a scrub read of its line
procedure stage_b_write(l: Line);
begin
  age_all(l);
  for r: RdIdx do
    if rd[r].valid & rd[r].line = l & rd[r].kind = SCRUB then
      rd[r].cancel := true;
    end;
  end;
end;

procedure hold(k: ReqKind; l: Line; d: Age);
begin
  req_valid := true;
  req_kind  := k;
  req_line  := l;
  req_data  := d;
end;

procedure release_req();
begin
  req_valid := false;
  undefine req_kind;
  undefine req_line;
  undefine req_data;
end;

procedure admit_read(r: RdIdx; l: Line; k: RdKind);
begin
  alias n: rd[r] do
    n.valid := true;
    n.line  := l;
    n.kind  := k;
    n.phase := R_WAIT;
    undefine n.source;
    undefine n.expect;
    undefine n.data;
    undefine n.cancel;
  end;
  fresh_rd := r;
end;

-- ---- Column command issue ----
rule "issue nothing"
  step = ISSUE
==>
begin
  step := ALLOC;
end;

ruleset r: RdIdx do
  rule "issue RD"
    step = ISSUE & will_issue_rd(r, rd[r].line)
  ==>
  begin
    if rd[r].kind = HOST_DRAM then
      assert dram[rd[r].line] = rd[r].expect
        "read returns a value other than the last admitted write";
    else
      rd[r].data := dram[rd[r].line];
    end;
    rd[r].phase := R_ISSUED;
    issued_rd := r;
    for w: WrIdx do
      if wr[w].valid then
        wr[w].war[r] := false;
      end;
    end;
    step := ALLOC;
  end;
end;

ruleset w: WrIdx do
  rule "issue WR"
    step = ISSUE & write_eligible(w)
  ==>
  begin
    dram[wr[w].line] := wr[w].data;
    wr[w].phase := W_ISSUED;
    issued_wr := w;
    for v: WrIdx do
      if wr[v].valid & wr[v].waw & wr[v].older = w then
        wr[v].waw := false;
        undefine wr[v].older;
      end;
    end;
    step := ALLOC;
  end;
end;

-- ---- Allocation of the request register ----
rule "allocate nothing"
  step = ALLOC & !req_valid
==>
begin
  step := ADMIT;
end;

-- A scrub read that finds a pending tail write is forwarded and writes
-- nothing back, so it is modelled as skipped
ruleset r: RdIdx do
  rule "allocate read"
    step = ALLOC & req_valid & req_read() & !rd[r].valid
  ==>
  var l: Line;
  begin
    l := req_line;
    switch req_kind
    case Q_ZERO_RD:
      admit_read(r, l, HOST_ZERO);
    case Q_SCRUB_RD:
      if !tail_pending(l) then
        admit_read(r, l, SCRUB);
        rd[r].cancel := false;
      end;
    else
      if tail_pending(l) then
        admit_read(r, l, HOST_FORWARD);
        for w: WrIdx do
          if wr[w].valid & wr[w].line = l & wr[w].tail then
            assert wr[w].data = 0 "tail write does not hold the last admitted value";
            rd[r].source := w;
          end;
        end;
      else
        admit_read(r, l, HOST_DRAM);
      end;
      rd[r].expect := 0;
    end;
    release_req();
    step := ADMIT;
  end;
end;

ruleset w: WrIdx do
  rule "allocate write"
    step = ALLOC & req_valid & !req_read() & !wr[w].valid
  ==>
  var k: WrKind;
  begin
    switch req_kind
    case Q_ZERO_WR:
      k := ZERO_WR;
    case Q_SCRUB_WB:
      k := SCRUB_WB;
    else
      k := HOST_WR;
    end;
    admit_write(w, req_line, k, req_data);
    release_req();
    step := ADMIT;
  end;
end;

-- ---- Admission stage B ----
-- A request is admitted here and needs a free entry of its kind. The request
-- register is empty again once allocation has run.
rule "admit nothing"
  step = ADMIT
==>
begin
  step := EVENTS;
end;

ruleset l: Line do
  rule "admit host read"
    step = ADMIT & exists r: RdIdx do !rd[r].valid endexists
  ==>
  begin
    if cleared then
      hold(Q_HOST_RD, l, 0);
    else
      hold(Q_ZERO_RD, l, 0);
    end;
    step := EVENTS;
  end;
end;

ruleset l: Line do
  rule "admit host write"
    step = ADMIT & cleared & exists w: WrIdx do !wr[w].valid endexists
  ==>
  begin
    stage_b_write(l);
    hold(Q_HOST_WR, l, 0);
    step := EVENTS;
  end;
end;

-- Both lines share one region, whose bit is set once both zero writes are
-- admitted
ruleset l: Line do
  rule "admit clear zero write"
    step = ADMIT & !zeroed[l] & exists w: WrIdx do !wr[w].valid endexists
  ==>
  begin
    stage_b_write(l);
    hold(Q_ZERO_WR, l, 0);
    zeroed[l] := true;
    cleared := forall m: Line do zeroed[m] endforall;
    step := EVENTS;
  end;
end;

ruleset l: Line do
  rule "admit scrub read"
    step = ADMIT & !scrub_busy() & exists r: RdIdx do !rd[r].valid endexists
  ==>
  begin
    hold(Q_SCRUB_RD, l, 0);
    step := EVENTS;
  end;
end;

-- The drop is decided from the cancel bit, which a write sets in its own
-- stage B, so a write still in the request register has already set it
ruleset r: RdIdx do
  rule "admit scrub write-back"
    step = ADMIT & rd[r].valid & rd[r].kind = SCRUB
    & rd[r].phase = R_CORRECTED & !rd[r].cancel
    & exists w: WrIdx do !wr[w].valid endexists
  ==>
  var d: Age;
      l: Line;
  begin
    d := rd[r].data;
    l := rd[r].line;
    assert d = 0 "scrub write-back would replace a newer write";
    free_rd(r);
    hold(Q_SCRUB_WB, l, d);
    step := EVENTS;
  end;
end;

ruleset r: RdIdx do
  rule "drop cancelled scrub write-back"
    step = ADMIT & rd[r].valid & rd[r].kind = SCRUB
    & rd[r].phase = R_CORRECTED & rd[r].cancel
  ==>
  begin
    free_rd(r);
    step := EVENTS;
  end;
end;

-- ---- Data movement and end of cycle ----
-- At most one read and one write event a cycle. A read event moves a line
-- into the response buffer (DRAM data, forwarding copy or zeros) or reports a
-- scrub result. A write event reads its data out to the PHY.
function rd_event_ok(r: RdIdx; corrected: boolean): boolean;
begin
  if !rd[r].valid | rd_fresh(r) then
    return false;
  end;
  if corrected then
    return rd[r].kind = SCRUB & rd[r].phase = R_ISSUED
           & (isundefined(issued_rd) | issued_rd != r);
  end;
  switch rd[r].kind
  case HOST_DRAM, SCRUB:
    return rd[r].phase = R_ISSUED & (isundefined(issued_rd) | issued_rd != r);
  case HOST_FORWARD, HOST_ZERO:
    return true;
  end;
  return false;
end;

procedure rd_event(r: RdIdx; corrected: boolean);
begin
  if corrected then
    rd[r].phase := R_CORRECTED;
  else
    if rd[r].kind = HOST_FORWARD then
      assert wr[rd[r].source].valid "forwarding source was freed before the copy";
      assert wr[rd[r].source].data = rd[r].expect
        "read returns a value other than the last admitted write";
    end;
    free_rd(r);
  end;
end;

function wr_event_ok(w: WrIdx): boolean;
begin
  return wr[w].valid & wr[w].phase = W_ISSUED
         & (isundefined(issued_wr) | issued_wr != w);
end;

procedure end_cycle();
begin
  for w: WrIdx do
    if wr[w].valid & wr[w].phase = W_DONE & !pinned(w) then
      free_wr(w);
    end;
  end;
  undefine fresh_rd;
  undefine fresh_wr;
  undefine issued_rd;
  undefine issued_wr;
  step := ISSUE;
end;

rule "cycle ends"
  step = EVENTS
==>
begin
  end_cycle();
end;

ruleset r: RdIdx; corrected: boolean do
  rule "read data moves"
    step = EVENTS & rd_event_ok(r, corrected)
  ==>
  begin
    rd_event(r, corrected);
    end_cycle();
  end;
end;

ruleset w: WrIdx do
  rule "write data read out"
    step = EVENTS & wr_event_ok(w)
  ==>
  begin
    wr[w].phase := W_DONE;
    end_cycle();
  end;
end;

ruleset r: RdIdx; corrected: boolean; w: WrIdx do
  rule "read data moves and write data read out"
    step = EVENTS & rd_event_ok(r, corrected) & wr_event_ok(w)
  ==>
  begin
    rd_event(r, corrected);
    wr[w].phase := W_DONE;
    end_cycle();
  end;
end;

-- ---- Extent reassigned ----
-- After the old owner's requests have drained the line's region may become
-- uncleared again. Scrub entries carry on across the change.
rule "region reassigned"
  step = ISSUE & cleared
  & (!req_valid | req_kind = Q_SCRUB_RD | req_kind = Q_SCRUB_WB)
  & (forall r: RdIdx do
       rd[r].valid -> rd[r].kind = SCRUB
     endforall)
  & (forall w: WrIdx do
       wr[w].valid -> wr[w].kind = SCRUB_WB
     endforall)
==>
begin
  cleared := false;
  for l: Line do
    zeroed[l] := false;
  end;
end;

-- ---- Start ----
ruleset c: boolean do
  startstate "idle"
  begin
    for r: RdIdx do
      undefine rd[r];
      rd[r].valid := false;
    end;
    for w: WrIdx do
      undefine wr[w];
      wr[w].valid := false;
    end;
    for l: Line do
      dram[l]   := 0;
      zeroed[l] := c;
    end;
    cleared := c;
    step    := ISSUE;
    undefine fresh_rd;
    undefine fresh_wr;
    undefine issued_rd;
    undefine issued_wr;
    release_req();
  end;
end;

-- ---- Safety ----
invariant "at most one tail write per line"
  forall v: WrIdx do
    forall w: WrIdx do
      (wr[v].valid & wr[v].tail & wr[w].valid & wr[w].tail
       & wr[v].line = wr[w].line) -> v = w
    endforall
  endforall;

invariant "forwarding source stays allocated"
  forall r: RdIdx do
    (rd[r].valid & rd[r].kind = HOST_FORWARD) -> wr[rd[r].source].valid
  endforall;

invariant "DRAM holds the last write once every write has issued"
  forall l: Line do
    (step = ISSUE & !(req_valid & !req_read() & req_line = l)
     & forall w: WrIdx do
         (wr[w].valid & wr[w].line = l) -> wr[w].phase != W_WAIT
       endforall)
    -> dram[l] = 0
  endforall;

-- ---- Progress ----
liveness "every entry is freed"
  !req_valid
  & forall r: RdIdx do !rd[r].valid endforall
  & forall w: WrIdx do !wr[w].valid endforall;

-- ---- Scenarios that must be reached ----
-- Write, forwarded read, then write to one line
cover "write, forwarded read, write pending together"
  exists v: WrIdx do
    exists w: WrIdx do
      exists r: RdIdx do
        wr[v].valid & wr[v].kind = HOST_WR & wr[v].phase = W_WAIT
        & wr[w].valid & wr[w].kind = HOST_WR & wr[w].waw & wr[w].older = v
        & rd[r].valid & rd[r].kind = HOST_FORWARD & rd[r].source = v
      endexists
    endexists
  endexists;

cover "write waits on an older read"
  exists w: WrIdx do
    exists r: RdIdx do wr[w].valid & wr[w].war[r] endexists
  endexists;

cover "write allocated in the cycle its line's read issues its RD"
  step = ALLOC & req_valid & req_kind = Q_HOST_WR & !isundefined(issued_rd)
  & rd[issued_rd].valid & rd[issued_rd].line = req_line;

cover "write-back pending while the write that cancels it waits"
  step = ALLOC & req_valid & (req_kind = Q_HOST_WR | req_kind = Q_ZERO_WR)
  & exists r: RdIdx do
      rd[r].valid & rd[r].kind = SCRUB & rd[r].phase = R_CORRECTED
      & rd[r].line = req_line & rd[r].cancel
    endexists;

-- Both come from an admission in the cycle of the older command's issue, and
-- hold trivially with the bypass
cover "write still waits on an older write that has issued"
  BYPASS
  | exists v: WrIdx do
      exists w: WrIdx do
        wr[w].valid & wr[w].waw & wr[w].older = v
        & wr[v].valid & wr[v].phase != W_WAIT
      endexists
    endexists;

cover "write still waits on an older read that has issued"
  BYPASS
  | exists w: WrIdx do
      exists r: RdIdx do
        wr[w].valid & wr[w].war[r] & rd[r].valid & rd[r].phase != R_WAIT
      endexists
    endexists;

cover "issued write pinned by a forwarding read"
  exists w: WrIdx do
    wr[w].valid & wr[w].phase = W_DONE & pinned(w)
  endexists;

cover "zero-filled read"
  exists r: RdIdx do rd[r].valid & rd[r].kind = HOST_ZERO endexists;

cover "scrub write-back cancelled"
  exists r: RdIdx do
    rd[r].valid & rd[r].kind = SCRUB & rd[r].phase = R_CORRECTED & rd[r].cancel
  endexists;

cover "scrub write-back pending"
  exists w: WrIdx do wr[w].valid & wr[w].kind = SCRUB_WB endexists;
