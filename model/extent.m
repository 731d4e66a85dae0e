-- ============================================================================
-- extent.m  Extent ownership, drain and clear protocol model
-- ============================================================================

-- ---- Sizes ----
const
  HOSTS        : 2;
  EXTENTS      : 1;
  REGIONS      : 2;
  TAGS         : 2;
  SLOTS        : 1;
  SCRUB        : false;
  STALL        : false;
  DEMAND       : true;
  SCRUB_REGION : 0;

type
  Host    : scalarset(HOSTS);
  Ext     : scalarset(EXTENTS);
  Tag     : scalarset(TAGS);
  Slot    : scalarset(SLOTS);
  Region  : 0..REGIONS-1;
  Epoch   : 0..1;
  QLength : 0..TAGS;

  ExtState: enum { FREE, ACTIVE, DRAINING, CLEARING };

  ExtEntry: record
    state    : ExtState;
    owner    : Host;
    successor: Host;
    dirty    : boolean;
  end;

  -- Owner stamp of the data held by one line. Data written before the
  -- current tenure of its extent began is OLD.
  StampKind: enum { ZERO, OLD, OWN };

  Stamp: record
    kind: StampKind;
    host: Host;
  end;

  Op    : enum { RD, WR };
  Phase : enum { IDLE, DECODED, QUEUED, HELD, CHECK, READING, ANSWERED };

  -- unclr is the uncleared flag that decode gives a write. ok and zero are
  -- the stage B registers (extent state and owner, and the zero fill of a
  -- read), and woken is the released park.
  Request: record
    phase : Phase;
    op    : Op;
    ext   : Ext;
    region: Region;
    epoch : Epoch;
    unclr : boolean;
    ok    : boolean;
    zero  : boolean;
    woken : boolean;
  end;

  HostState: record
    req    : array [Tag] of Request;
    queue  : array [0..TAGS-1] of Tag;
    queued : QLength;
    stalled: boolean;
  end;

  ScrubPhase: enum { S_IDLE, S_READ };

  Scrub: record
    phase : ScrubPhase;
    ext   : Ext;
    region: Region;
    epoch : Epoch;
    value : Stamp;
    cancel: boolean;
  end;

  -- A stopped slot is FREE but takes no new clear until its zero writes
  -- have been admitted. RESERVED holds a slot for a Reassign that drains.
  SlotState: enum { SLOT_FREE, SLOT_ACTIVE, SLOT_RESERVED };

  -- walk marks the regions that a demand walk holds
  ClearSlot: record
    state   : SlotState;
    ext     : Ext;
    map     : array [Region] of boolean;
    inflight: array [Region] of boolean;
    walk    : array [Region] of boolean;
  end;

  -- The demand that the QoS unit raises for one park at a time
  QosDemand: record
    valid : boolean;
    host  : Host;
    ext   : Ext;
    region: Region;
  end;

  -- The clear engine's demand register, with the map bits read on arrival
  EngineDemand: record
    valid : boolean;
    ext   : Ext;
    region: Region;
    bits  : array [Slot] of boolean;
  end;

  FwPhase: enum { FW_IDLE, FW_STOP, FW_DRAIN };

  Firmware: record
    phase: FwPhase;
    ext  : Ext;
    slot : Slot;
  end;

var
  ext    : array [Ext] of ExtEntry;
  line   : array [Ext] of array [Region] of Stamp;
  host   : array [Host] of HostState;
  scrub  : Scrub;
  slot   : array [Slot] of ClearSlot;
  fw     : Firmware;
  current: Epoch;
  qdem   : QosDemand;
  edem   : EngineDemand;

-- ---- Queries ----
function accessible(e: Ext; h: Host): boolean;
begin
  return (ext[e].state = ACTIVE | ext[e].state = CLEARING) & ext[e].owner = h;
end;

function owned(e: Ext; h: Host): boolean;
begin
  return (ext[e].state = ACTIVE | ext[e].state = CLEARING | ext[e].state = DRAINING)
         & ext[e].owner = h;
end;

-- Region bit of the clear that serves a Clearing extent
function region_cleared(e: Ext; r: Region): boolean;
begin
  for s: Slot do
    if slot[s].state = SLOT_ACTIVE & slot[s].ext = e then
      return slot[s].map[r];
    end;
  end;
  return false;
end;

function uncleared(e: Ext; r: Region): boolean;
begin
  return ext[e].state = CLEARING & !region_cleared(e, r);
end;

function in_slot(e: Ext): boolean;
begin
  return exists s: Slot do slot[s].state = SLOT_ACTIVE & slot[s].ext = e endexists;
end;

function quiet(s: Slot): boolean;
begin
  return forall r: Region do !slot[s].inflight[r] endforall;
end;

function usable(s: Slot): boolean;
begin
  return slot[s].state = SLOT_FREE & quiet(s);
end;

function decoding(h: Host): boolean;
begin
  return exists t: Tag do host[h].req[t].phase = DECODED endexists;
end;

function holding(h: Host): boolean;
begin
  return exists t: Tag do host[h].req[t].phase = HELD endexists;
end;

function checking(h: Host): boolean;
begin
  return exists t: Tag do host[h].req[t].phase = CHECK endexists;
end;

-- A park that the QoS unit may raise a demand for
function waiting(h: Host): boolean;
begin
  return exists t: Tag do
           host[h].req[t].phase = HELD & !host[h].req[t].woken & in_slot(host[h].req[t].ext)
         endexists;
end;

function drained(p: Epoch): boolean;
begin
  for h: Host do
    for t: Tag do
      if (host[h].req[t].phase = READING | host[h].req[t].phase = CHECK)
         & host[h].req[t].epoch = p then
        return false;
      end;
    end;
  end;
  if scrub.phase != S_IDLE & scrub.epoch = p then
    return false;
  end;
  return true;
end;

-- A region the engine may hand out now
function open_region(s: Slot; r: Region): boolean;
begin
  return slot[s].state = SLOT_ACTIVE & !slot[s].map[r] & !slot[s].inflight[r];
end;

-- Regions of demand walks go first, otherwise each slot walks in region
-- order
function next_region(s: Slot; r: Region): boolean;
begin
  if exists u: Slot do
       exists q: Region do open_region(u, q) & slot[u].walk[q] endexists
     endexists then
    return slot[s].walk[r];
  end;
  for q: Region do
    if q < r & open_region(s, q) then
      return false;
    end;
  end;
  return true;
end;

-- A read may see zeros or data its own host wrote in this tenure
function visible(v: Stamp; h: Host): boolean;
begin
  return v.kind = ZERO | (v.kind = OWN & v.host = h);
end;

-- ---- Actions ----
procedure snoop_write(e: Ext; r: Region);
begin
  if scrub.phase = S_READ & scrub.ext = e & scrub.region = r then
    scrub.cancel := true;
  end;
end;

procedure clear_request(var q: Request);
begin
  undefine q;
  q.phase := IDLE;
end;

-- A host that has not stalled takes its response at once
procedure answer(h: Host; t: Tag);
begin
  clear_request(host[h].req[t]);
  if host[h].stalled then
    host[h].req[t].phase := ANSWERED;
  end;
end;

procedure pop_queue(h: Host);
begin
  for i: QLength do
    if i + 1 < host[h].queued then
      host[h].queue[i] := host[h].queue[i + 1];
    end;
  end;
  host[h].queued := host[h].queued - 1;
  undefine host[h].queue[host[h].queued];
end;

procedure drop_queued(h: Host; t: Tag);
var found: boolean;
begin
  found := false;
  for i: QLength do
    if i < host[h].queued then
      if host[h].queue[i] = t then
        found := true;
      end;
      if found & i + 1 < host[h].queued then
        host[h].queue[i] := host[h].queue[i + 1];
      end;
    end;
  end;
  assert found "stale request missing from its queue";
  host[h].queued := host[h].queued - 1;
  undefine host[h].queue[host[h].queued];
end;

-- The recheck passed on the stage B registers. The extent may have flipped
-- to Draining since the read, and its count then holds the request.
procedure admit_write(h: Host; t: Tag);
begin
  alias q: host[h].req[t] do
    assert owned(q.ext, h) "write admitted to an extent its host does not own";
    line[q.ext][q.region].kind := OWN;
    line[q.ext][q.region].host := h;
    snoop_write(q.ext, q.region);
    answer(h, t);
  end;
end;

procedure admit_read(h: Host; t: Tag);
var v: Stamp;
begin
  alias q: host[h].req[t] do
    assert owned(q.ext, h) "read admitted to an extent its host does not own";
    if q.zero then
      v.kind := ZERO;
    else
      v := line[q.ext][q.region];
    end;
    assert visible(v, h) "read sees data of another owner or an old tenure";
    q.phase := READING;
    undefine q.op;
    undefine q.region;
    undefine q.ok;
    undefine q.zero;
  end;
end;

-- Stage B reads the extent entry and the map bits into registers for the
-- recheck. Table writes of the read's own step are seen, and the request is
-- counted in the epoch of that step. The recheck compares the clear slots of
-- the next cycle, which hold the commands of the read's cycle as the
-- forwarded entry does, so the zero fill is decided here on one state.
procedure stage_b_read(h: Host; t: Tag);
begin
  alias q: host[h].req[t] do
    q.phase := CHECK;
    q.ok    := accessible(q.ext, h);
    q.epoch := current;
    q.zero  := q.op = RD & uncleared(q.ext, q.region);
    undefine q.unclr;
    undefine q.woken;
  end;
end;

-- A done event releases every park on its region
procedure region_done(e: Ext; r: Region);
begin
  for h: Host do
    for t: Tag do
      if host[h].req[t].phase = HELD & host[h].req[t].ext = e & host[h].req[t].region = r then
        host[h].req[t].woken := true;
      end;
    end;
  end;
end;

-- A new demand is registered with the map bits of its arrival
procedure demand_arrives(e: Ext; r: Region);
begin
  edem.valid  := true;
  edem.ext    := e;
  edem.region := r;
  for s: Slot do
    edem.bits[s] := slot[s].state = SLOT_ACTIVE & slot[s].ext = e & slot[s].map[r];
  end;
end;

-- Data written before a new tenure becomes old data (ghost relabel)
procedure new_tenure(e: Ext);
begin
  for r: Region do
    if line[e][r].kind = OWN then
      line[e][r].kind := OLD;
      undefine line[e][r].host;
    end;
  end;
  if scrub.phase != S_IDLE & scrub.ext = e then
    if !isundefined(scrub.value.kind) then
      if scrub.value.kind = OWN then
        scrub.value.kind := OLD;
        undefine scrub.value.host;
      end;
    end;
  end;
end;

-- A slot that is free and quiet keeps nothing
procedure tidy_slot(s: Slot);
begin
  if usable(s) then
    undefine slot[s].ext;
    undefine slot[s].map;
    undefine slot[s].walk;
    for r: Region do
      slot[s].inflight[r] := false;
    end;
  end;
end;

procedure start_clear(e: Ext; h: Host; s: Slot);
begin
  ext[e].state := CLEARING;
  ext[e].owner := h;
  new_tenure(e);
  undefine ext[e].successor;
  slot[s].state := SLOT_ACTIVE;
  slot[s].ext   := e;
  for r: Region do
    slot[s].map[r]  := false;
    slot[s].walk[r] := false;
  end;
  -- A start clears the slot's bit of a demand waiting to be resolved, as the
  -- RTL's pending demand register does
  if edem.valid then
    edem.bits[s] := false;
  end;
end;

-- Every request of the extent still queued or held at the flip was decoded
-- before the command. It is marked stale and refused, here at once. So is a
-- request between its table read and the queue, which the decoder marks when
-- the flip falls in its stage 1 and the pool marks on arrival otherwise. A
-- flip in the stage B read step of a request comes before the read here,
-- where the request is still queued. A request whose read came first is not
-- marked and stays counted in the old epoch.
procedure flip();
begin
  assert drained(1 - current) "epoch flipped onto a count that is not zero";
  current  := 1 - current;
  fw.phase := FW_DRAIN;
  for h: Host do
    for t: Tag do
      if (host[h].req[t].phase = DECODED | host[h].req[t].phase = QUEUED
          | host[h].req[t].phase = HELD)
         & host[h].req[t].ext = fw.ext then
        if host[h].req[t].phase = QUEUED then
          drop_queued(h, t);
        end;
        answer(h, t);
      end;
    end;
  end;
end;

-- ---- Firmware commands ----
-- A command refused with an invalid or busy status changes no state, so only
-- accepted commands appear as rules.
ruleset e: Ext; h: Host do
  rule "fw add"
    fw.phase = FW_IDLE & ext[e].state = FREE & !ext[e].dirty
  ==>
  begin
    ext[e].state := ACTIVE;
    ext[e].owner := h;
    new_tenure(e);
  end;
end;

ruleset e: Ext; h: Host; s: Slot do
  rule "fw add with clear"
    fw.phase = FW_IDLE & ext[e].state = FREE & usable(s)
  ==>
  begin
    start_clear(e, h, s);
  end;
end;

-- Release of a Clearing extent stops its clear at once. The flip waits
-- until every zero write the slot handed to admission has been admitted.
ruleset e: Ext do
  rule "fw release"
    fw.phase = FW_IDLE & (ext[e].state = ACTIVE | ext[e].state = CLEARING)
  ==>
  begin
    fw.ext := e;
    if ext[e].state = CLEARING then
      for s: Slot do
        if slot[s].state = SLOT_ACTIVE & slot[s].ext = e then
          slot[s].state := SLOT_FREE;
          undefine slot[s].map;
          undefine slot[s].walk;
          fw.slot := s;
        end;
      end;
      ext[e].state := DRAINING;
      fw.phase     := FW_STOP;
    else
      ext[e].state := DRAINING;
      flip();
    end;
  end;
end;

-- Reassign of an Active extent reserves a free slot. A Clearing extent
-- keeps its own slot, which waits for its zero writes before the flip.
ruleset e: Ext; h: Host; s: Slot do
  rule "fw reassign"
    fw.phase = FW_IDLE
    & ((ext[e].state = ACTIVE & usable(s))
       | (ext[e].state = CLEARING & slot[s].state = SLOT_ACTIVE & slot[s].ext = e))
  ==>
  begin
    ext[e].successor := h;
    slot[s].state    := SLOT_RESERVED;
    slot[s].ext      := e;
    undefine slot[s].map;
    undefine slot[s].walk;
    fw.ext  := e;
    fw.slot := s;
    if ext[e].state = CLEARING then
      ext[e].state := DRAINING;
      fw.phase     := FW_STOP;
    else
      ext[e].state := DRAINING;
      flip();
    end;
  end;
end;

rule "fw flip after the stopped zero writes"
  fw.phase = FW_STOP & quiet(fw.slot)
==>
begin
  flip();
  tidy_slot(fw.slot);
end;

-- The command stays in progress until the old epoch count is zero
rule "release drained"
  fw.phase = FW_DRAIN & drained(1 - current)
==>
begin
  alias x: ext[fw.ext] do
    assert x.state = DRAINING "drain completion for an extent that is not draining";
    if isundefined(x.successor) then
      x.state := FREE;
      x.dirty := true;
      undefine x.owner;
    else
      assert slot[fw.slot].state = SLOT_RESERVED & slot[fw.slot].ext = fw.ext
             "reassign lost its clear slot";
      assert quiet(fw.slot) "reassign restarts a slot with zero writes in flight";
      start_clear(fw.ext, x.successor, fw.slot);
    end;
  end;
  fw.phase := FW_IDLE;
  undefine fw.ext;
  undefine fw.slot;
end;

-- ---- Hosts ----
-- A request refused by decode is answered at once and leaves no state. One
-- that passes holds the result of its table read until it reaches the queue,
-- and table writes in between are not seen. The RTL bounds that window to
-- one cycle and the model leaves it open. One request per host is between
-- the two, which keeps the queue in issue order and removes no order. Decode
-- flags a write to an uncleared region, which then parks at the queue head.
ruleset h: Host; t: Tag; op: Op; e: Ext; r: Region do
  rule "host issue"
    host[h].req[t].phase = IDLE & !host[h].stalled & !decoding(h) & accessible(e, h)
  ==>
  begin
    alias q: host[h].req[t] do
      q.phase  := DECODED;
      q.op     := op;
      q.ext    := e;
      q.region := r;
      if op = WR then
        q.unclr := uncleared(e, r);
      end;
    end;
  end;
end;

ruleset h: Host; t: Tag do
  rule "decoded request queued"
    host[h].req[t].phase = DECODED
  ==>
  begin
    host[h].req[t].phase := QUEUED;
    host[h].queue[host[h].queued] := t;
    host[h].queued := host[h].queued + 1;
  end;
end;

-- Stage B takes the head of the queue into its registers, or parks a flagged
-- write. One request per host is in the recheck at a time.
ruleset h: Host do
  rule "stage B read"
    host[h].queued > 0 & !holding(h) & !checking(h)
  ==>
  var t: Tag;
  begin
    t := host[h].queue[0];
    pop_queue(h);
    alias q: host[h].req[t] do
      assert q.phase = QUEUED "stage B took a request that is not queued";
      if q.op = WR & q.unclr then
        q.phase := HELD;
        q.woken := false;
        undefine q.unclr;
      else
        stage_b_read(h, t);
      end;
    end;
  end;
end;

-- The recheck decides on the registers of the read
ruleset h: Host; t: Tag do
  rule "stage B recheck"
    host[h].req[t].phase = CHECK
  ==>
  begin
    alias q: host[h].req[t] do
      if !q.ok then
        answer(h, t);
      elsif q.op = RD then
        admit_read(h, t);
      else
        admit_write(h, t);
      end;
    end;
  end;
end;

-- A park goes back to stage B on a done event of its region, or once its
-- extent has left the clear slots
ruleset h: Host; t: Tag do
  rule "park released"
    host[h].req[t].phase = HELD & !checking(h)
    & (host[h].req[t].woken | !in_slot(host[h].req[t].ext))
  ==>
  begin
    stage_b_read(h, t);
  end;
end;

-- ---- Demand clears ----
-- The QoS unit raises one demand at a time and passes it on to another
-- waiting park. The clear engine takes a demand only when its extent or
-- region differs from the last cycle's, or after a gap.
ruleset h: Host; t: Tag do
  rule "demand raised"
    DEMAND & host[h].req[t].phase = HELD & !host[h].req[t].woken & in_slot(host[h].req[t].ext)
    & (!qdem.valid | qdem.host != h)
  ==>
  var fresh: boolean;
  begin
    alias q: host[h].req[t] do
      fresh := !qdem.valid | qdem.ext != q.ext | qdem.region != q.region;
      qdem.valid  := true;
      qdem.host   := h;
      qdem.ext    := q.ext;
      qdem.region := q.region;
      if fresh then
        demand_arrives(q.ext, q.region);
      end;
    end;
  end;
end;

rule "demand dropped"
  qdem.valid & !waiting(qdem.host)
==>
begin
  undefine qdem;
  qdem.valid := false;
end;

-- The engine resolves a demand against its registered map bits and the live
-- slots and walks. A demand of an extent that no slot clears, or of a
-- cleared region, is answered by a done event. One for a region in flight,
-- walked or held by a demand walk waits for the region's own done event.
rule "demand resolved"
  edem.valid
==>
begin
  if forall s: Slot do
       !(slot[s].state = SLOT_ACTIVE & slot[s].ext = edem.ext) | edem.bits[s]
     endforall then
    region_done(edem.ext, edem.region);
  else
    for s: Slot do
      if slot[s].state = SLOT_ACTIVE & slot[s].ext = edem.ext
         & !slot[s].map[edem.region] & !slot[s].inflight[edem.region] then
        slot[s].walk[edem.region] := true;
      end;
    end;
  end;
  undefine edem;
  edem.valid := false;
end;

-- The read entry is freed when its line moves into the response buffer
ruleset h: Host; t: Tag do
  rule "read entry freed"
    host[h].req[t].phase = READING
  ==>
  begin
    answer(h, t);
  end;
end;

-- A stalled host never takes another response. One stalled host is enough
-- to show that a host cannot hold back a release.
ruleset h: Host do
  rule "host stalls"
    STALL & forall g: Host do !host[g].stalled endforall
  ==>
  begin
    host[h].stalled := true;
  end;
end;

-- ---- Clear engine ----
-- A zero write is handed to admission, and admitted later. One is in flight
-- per slot at a time, to keep the run within its time limit.
ruleset s: Slot; r: Region do
  rule "clear zero write handed"
    open_region(s, r) & quiet(s) & ext[slot[s].ext].state = CLEARING & next_region(s, r)
  ==>
  begin
    slot[s].inflight[r] := true;
  end;
end;

-- The bit is set only while the slot still clears, and its done event
-- releases the parks of the region. A stopped or reserved slot's zero write
-- lands in the DRAM and sets nothing.
ruleset s: Slot; r: Region do
  rule "clear zero write admitted"
    slot[s].inflight[r]
  ==>
  begin
    assert line[slot[s].ext][r].kind != OWN "zero write lands on data of the current tenure";
    line[slot[s].ext][r].kind := ZERO;
    undefine line[slot[s].ext][r].host;
    snoop_write(slot[s].ext, r);
    slot[s].inflight[r] := false;
    if slot[s].state = SLOT_ACTIVE then
      slot[s].map[r]  := true;
      slot[s].walk[r] := false;
      region_done(slot[s].ext, r);
    end;
    tidy_slot(s);
  end;
end;

ruleset s: Slot do
  rule "clear complete"
    slot[s].state = SLOT_ACTIVE & quiet(s)
    & (forall r: Region do slot[s].map[r] endforall)
  ==>
  begin
    assert ext[slot[s].ext].state = CLEARING "clear completes an extent that is not clearing";
    ext[slot[s].ext].state := ACTIVE;
    ext[slot[s].ext].dirty := false;
    slot[s].state := SLOT_FREE;
    tidy_slot(s);
  end;
end;

-- ---- Patrol scrub ----
-- The scrub visits one region only, and only where SCRUB is set, to keep the
-- run within its time limit
ruleset e: Ext do
  rule "scrub read"
    SCRUB & scrub.phase = S_IDLE
  ==>
  begin
    scrub.phase  := S_READ;
    scrub.ext    := e;
    scrub.region := SCRUB_REGION;
    scrub.epoch  := current;
    scrub.value  := line[e][SCRUB_REGION];
    scrub.cancel := false;
  end;
end;

-- A clean read, or a corrected one whose write-back was cancelled
rule "scrub done without write-back"
  scrub.phase = S_READ
==>
begin
  undefine scrub;
  scrub.phase := S_IDLE;
end;

-- The read entry, with its epoch and cancel bit, lives until this point
rule "scrub write-back"
  scrub.phase = S_READ & !scrub.cancel
==>
begin
  line[scrub.ext][scrub.region] := scrub.value;
  undefine scrub;
  scrub.phase := S_IDLE;
end;

-- ---- Core reset outcome ----
startstate "after core reset"
begin
  for e: Ext do
    ext[e].state  := FREE;
    ext[e].dirty  := true;
    undefine ext[e].owner;
    undefine ext[e].successor;
    for r: Region do
      line[e][r].kind := OLD;
      undefine line[e][r].host;
    end;
  end;
  for h: Host do
    for t: Tag do
      clear_request(host[h].req[t]);
    end;
    undefine host[h].queue;
    host[h].queued  := 0;
    host[h].stalled := false;
  end;
  undefine scrub;
  scrub.phase := S_IDLE;
  undefine slot;
  for s: Slot do
    slot[s].state := SLOT_FREE;
    for r: Region do
      slot[s].inflight[r] := false;
    end;
  end;
  undefine fw;
  fw.phase := FW_IDLE;
  current := 0;
  undefine qdem;
  qdem.valid := false;
  undefine edem;
  edem.valid := false;
end;

-- ---- Safety ----
invariant "in-flight host reads belong to the owner"
  forall h: Host do
    forall t: Tag do
      host[h].req[t].phase = READING -> owned(host[h].req[t].ext, h)
    endforall
  endforall;

invariant "every clearing extent holds exactly one active slot"
  forall e: Ext do
    ext[e].state = CLEARING
    -> exists s: Slot do slot[s].state = SLOT_ACTIVE & slot[s].ext = e endexists
  endforall
  & forall s: Slot do
      forall u: Slot do
        (slot[s].state = SLOT_ACTIVE & slot[u].state = SLOT_ACTIVE
         & slot[s].ext = slot[u].ext) -> s = u
      endforall
    endforall;

invariant "an active slot serves a clearing extent"
  forall s: Slot do
    slot[s].state = SLOT_ACTIVE -> ext[slot[s].ext].state = CLEARING
  endforall;

invariant "a reserved slot belongs to the reassign in progress"
  forall s: Slot do
    slot[s].state = SLOT_RESERVED
    -> (fw.phase != FW_IDLE & fw.slot = s & fw.ext = slot[s].ext
        & ext[fw.ext].state = DRAINING & !isundefined(ext[fw.ext].successor))
  endforall;

invariant "a cleared region holds zeros or its owner's data"
  forall s: Slot do
    slot[s].state = SLOT_ACTIVE
    -> forall r: Region do
         slot[s].map[r] -> line[slot[s].ext][r].kind != OLD
       endforall
  endforall;

invariant "every free extent is dirty"
  forall e: Ext do
    ext[e].state = FREE -> ext[e].dirty
  endforall;

invariant "at most one held write per host"
  forall h: Host do
    forall t: Tag do
      forall u: Tag do
        (host[h].req[t].phase = HELD & host[h].req[u].phase = HELD) -> t = u
      endforall
    endforall
  endforall;

-- ---- Progress ----
-- From every reachable state the block can return to rest: no command in
-- progress, every request answered, no clear running or in flight and both
-- epoch counts zero. A stalled host keeps its answered requests.
liveness "every command, request, clear and drain completes"
  fw.phase = FW_IDLE & drained(0) & drained(1) & !qdem.valid & !edem.valid
  & forall s: Slot do usable(s) endforall
  & forall h: Host do
      forall t: Tag do
        host[h].req[t].phase = IDLE | host[h].req[t].phase = ANSWERED
      endforall
    endforall;

-- ---- Scenarios that must be reached ----
cover "release pending while a stalled host holds a response"
  !STALL
  | (fw.phase = FW_DRAIN
     & exists h: Host do
         host[h].stalled
         & exists t: Tag do host[h].req[t].phase = ANSWERED endexists
       endexists);

cover "reassign draining"
  exists e: Ext do
    ext[e].state = DRAINING & !isundefined(ext[e].successor)
  endexists;

cover "release of a clearing extent waits for its zero writes"
  fw.phase = FW_STOP & isundefined(ext[fw.ext].successor) & !quiet(fw.slot);

cover "reassign of a clearing extent waits for its zero writes"
  fw.phase = FW_STOP & !isundefined(ext[fw.ext].successor) & !quiet(fw.slot);

cover "write held while its extent is released"
  fw.phase != FW_IDLE & exists h: Host do holding(h) endexists;

cover "write held for a demand clear"
  exists h: Host do holding(h) endexists;

cover "decoded request whose extent changed after its table read"
  exists h: Host do
    exists t: Tag do
      host[h].req[t].phase = DECODED & !accessible(host[h].req[t].ext, h)
    endexists
  endexists;

cover "stage B read whose extent flips before the recheck"
  exists h: Host do
    exists t: Tag do
      host[h].req[t].phase = CHECK & host[h].req[t].ok
      & ext[host[h].req[t].ext].state = DRAINING
    endexists
  endexists;

cover "park entered after the done event of its region"
  exists h: Host do
    exists t: Tag do
      host[h].req[t].phase = HELD & !host[h].req[t].woken
      & in_slot(host[h].req[t].ext) & region_cleared(host[h].req[t].ext, host[h].req[t].region)
    endexists
  endexists;

cover "demand resolved on map bits read before its region completed"
  !DEMAND
  | edem.valid
    & exists s: Slot do
        slot[s].state = SLOT_ACTIVE & slot[s].ext = edem.ext & !edem.bits[s]
        & slot[s].map[edem.region]
      endexists;

cover "demand walk started"
  !DEMAND
  | exists s: Slot do
      exists r: Region do slot[s].state = SLOT_ACTIVE & slot[s].walk[r] endexists
    endexists;

cover "queued request that stage B will refuse"
  exists h: Host do
    exists t: Tag do
      host[h].req[t].phase = QUEUED & !accessible(host[h].req[t].ext, h)
    endexists
  endexists;

cover "scrub write-back pending and cancelled"
  !SCRUB | (scrub.phase = S_READ & scrub.cancel);

-- The next three need a second extent and hold trivially with one
cover "release waits while a stalled host reads another extent"
  EXTENTS = 1 | !STALL
  | (fw.phase = FW_DRAIN
     & exists h: Host do
         host[h].stalled
         & exists t: Tag do
             host[h].req[t].phase = READING & host[h].req[t].ext != fw.ext
             & host[h].req[t].epoch != current
           endexists
       endexists);

cover "two extents clearing at once"
  EXTENTS = 1 | SLOTS = 1
  | exists s: Slot do
      exists u: Slot do
        s != u & slot[s].state = SLOT_ACTIVE & slot[u].state = SLOT_ACTIVE
      endexists
    endexists;

cover "add of a dirty extent refused while every slot is busy"
  EXTENTS <= SLOTS
  | (fw.phase = FW_IDLE
     & (forall s: Slot do !usable(s) endforall)
     & exists e: Ext do ext[e].state = FREE endexists);
