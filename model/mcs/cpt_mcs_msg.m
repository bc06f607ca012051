-- Message model of the scheduler's ordering rules
--
-- Run: rumur model/mcs/cpt_mcs_msg.m --output build/mcs/msg.c, then
-- gcc -O2 -mcx16 -o build/mcs/msg build/mcs/msg.c -lpthread and run the
-- result. It must end with "No error found".
--
-- The model works on messages, not cycles. A host request is decided in
-- the step that accepts it, and every command, burst and response is one
-- step. A burst is two bytes of one bit each, and only one host write of a
-- run writes ones (see the host write rules). There are two addresses, two
-- read entries, two write entries, two response slots and an acknowledge
-- queue of two. A DRAM write lands when its write command is picked, and a
-- DRAM read sees the contents at its pick. A fill burst comes back clean,
-- corrected, uncorrectable or timed out, and one of a poisoned burst only
-- uncorrectable or timed out. A host read is checked at its pick, since its
-- burst carries the data read then or an error status that is always
-- allowed on the way back. Progress is checked as the invariant that the
-- block can always take a step while it holds anything. A rumur liveness
-- property was tried at this size and did not finish, so it is not used.
--
-- Left out, as cycle rules for the pipeline model: the forward's second
-- response slot and the response array's write port, the resynchronization
-- of the read path (each burst may time out on its own here), the picker's
-- masks and bank state, and the reuse of a read entry in the cycle after
-- its pick (here a read entry is reused only after its dependants are
-- released). Left out as well: decode errors, which take no entry, host
-- writes with an empty mask, the scrubber's reserve of two write entries (a
-- scrub may take the last free one here), and a single-bit error on top of
-- a poisoned beat, which the code can decode as corrected.

const
  NumSlot : 2;
  AckDepth : 2;
  MaxReads : 4;
  MaxWrites : 2;
  ScrubMinFree : 1;

type
  Addr : scalarset(2);
  RdIdx : scalarset(2);
  WrIdx : scalarset(2);
  Half : scalarset(2);
  Value : 0 .. 1;
  Data : array [Half] of Value;
  Mask : array [Half] of boolean;

  EntState : enum { EntFree, EntLive, EntIssued, EntDrain };
  FillState : enum { FillNone, FillNeed, FillFlight, FillDone };
  Outcome : enum { BurstClean, BurstCorrected, BurstUncorr, BurstTimeout };
  RefKind : enum { RefNone, RefRead, RefWrite };

  -- A dependency, or the youngest entry of an address
  EntRef : record
    kind : RefKind;
    r : RdIdx;
    w : WrIdx;
  end;

  -- Reference of the ordering rules for a host read: the data of the
  -- writes accepted before it. may_uncorr is set once that data is known to
  -- be lost to a failed fill, and src names the write entry that holds it
  -- until that entry is freed.
  Expect : record
    data : Data;
    may_uncorr : boolean;
    has_src : boolean;
    src : WrIdx;
  end;

  RdEntry : record
    st : EntState;
    addr : Addr;
    dep : EntRef;
    expect : Expect;
  end;

  WrEntry : record
    st : EntState;
    addr : Addr;
    dep : EntRef;
    data : Data;
    hmask : Mask;
    fill : FillState;
    poison : boolean;
    scrub : boolean;
    retired : boolean;
  end;

  -- Fill read in flight, named by its write entry
  FillMsg : record
    busy : boolean;
    data : Data;
    pois : boolean;
  end;

  Burst : record
    val : Data;
    pois : boolean;
  end;

var
  rd : array [RdIdx] of RdEntry;
  wr : array [WrIdx] of WrEntry;

  -- Age within one address, [x][y] set when x is older than y. Age between
  -- addresses is not kept, since no rule reads it.
  rr_older : array [RdIdx] of array [RdIdx] of boolean;
  rw_older : array [RdIdx] of array [WrIdx] of boolean;
  wr_older : array [WrIdx] of array [RdIdx] of boolean;
  ww_older : array [WrIdx] of array [WrIdx] of boolean;

  fill_msg : array [WrIdx] of FillMsg;

  -- Write entries whose data is still to be read out, in issue order
  drain_q : array [0 .. 1] of WrIdx;
  drain_n : 0 .. 2;

  -- Response slots held by host reads in flight or waiting for the host
  slot_busy : 0 .. NumSlot;
  ack_n : 0 .. AckDepth;

  dram : array [Addr] of Burst;

  -- Requests accepted and not yet answered, as the host counts them
  host_reads : 0 .. MaxReads;
  host_writes : 0 .. MaxWrites;

  -- Set once a host write has written a one (see the rules' comment)
  marked : boolean;

  -- Reference per address, in acceptance order
  ref_val : array [Addr] of Data;
  ref_lost : array [Addr] of boolean;
  has_latest : array [Addr] of boolean;
  latest : array [Addr] of WrIdx;

-- Entry references

function ref_none() : EntRef;
var x : EntRef;
begin
  undefine x;
  x.kind := RefNone;
  return x;
end;

function ref_rd(r : RdIdx) : EntRef;
var x : EntRef;
begin
  undefine x;
  x.kind := RefRead;
  x.r := r;
  return x;
end;

function ref_wr(w : WrIdx) : EntRef;
var x : EntRef;
begin
  undefine x;
  x.kind := RefWrite;
  x.w := w;
  return x;
end;

function ref_eq(x : EntRef; y : EntRef) : boolean;
begin
  if x.kind != y.kind then
    return false;
  elsif x.kind = RefRead then
    return x.r = y.r;
  elsif x.kind = RefWrite then
    return x.w = y.w;
  else
    return true;
  endif;
end;

function ref_state(x : EntRef) : EntState;
begin
  if x.kind = RefRead then
    return rd[x.r].st;
  elsif x.kind = RefWrite then
    return wr[x.w].st;
  else
    return EntFree;
  endif;
end;

function ref_addr(x : EntRef) : Addr;
begin
  if x.kind = RefRead then
    return rd[x.r].addr;
  else
    return wr[x.w].addr;
  endif;
end;

function ref_older(x : EntRef; y : EntRef) : boolean;
begin
  if x.kind = RefRead & y.kind = RefRead then
    return rr_older[x.r][y.r];
  elsif x.kind = RefRead & y.kind = RefWrite then
    return rw_older[x.r][y.w];
  elsif x.kind = RefWrite & y.kind = RefRead then
    return wr_older[x.w][y.r];
  else
    return ww_older[x.w][y.w];
  endif;
end;

-- Entry helpers

function host_full(w : WrIdx) : boolean;
begin
  return forall h : Half do wr[w].hmask[h] endforall;
end;

function host_bytes(w : WrIdx) : boolean;
begin
  return exists h : Half do wr[w].hmask[h] endexists;
end;

function full(w : WrIdx) : boolean;
begin
  return host_full(w) | wr[w].fill = FillDone;
end;

-- Youngest entry of an address, of either queue
function youngest(a : Addr) : EntRef;
var y : EntRef;
begin
  y := ref_none();
  for r : RdIdx do
    if rd[r].st != EntFree & rd[r].addr = a then
      if y.kind = RefNone then
        y := ref_rd(r);
      elsif ref_older(y, ref_rd(r)) then
        y := ref_rd(r);
      endif;
    endif;
  endfor;
  for w : WrIdx do
    if wr[w].st != EntFree & wr[w].addr = a then
      if y.kind = RefNone then
        y := ref_wr(w);
      elsif ref_older(y, ref_wr(w)) then
        y := ref_wr(w);
      endif;
    endif;
  endfor;
  return y;
end;

-- A dependency is recorded only on an entry that has not issued, or whose
-- issue has not yet released its dependants
function dep_on(y : EntRef) : EntRef;
begin
  if ref_state(y) = EntLive | ref_state(y) = EntIssued then
    return y;
  else
    return ref_none();
  endif;
end;

-- The picker may take the entry's write command now
function write_ready(w : WrIdx) : boolean;
begin
  return wr[w].st = EntLive & full(w) & wr[w].dep.kind = RefNone
         & wr[w].fill != FillFlight;
end;

function free_write_count() : 0 .. 2;
var n : 0 .. 2;
begin
  n := 0;
  for w : WrIdx do
    if wr[w].st = EntFree then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function write_entry_of(a : Addr) : boolean;
begin
  return exists w : WrIdx do
    wr[w].st != EntFree & wr[w].addr = a
  endexists;
end;

-- Stage 2 outcomes

-- The youngest entry is a write entry with all bytes valid
function forwardable(y : EntRef) : boolean;
begin
  return y.kind = RefWrite & full(y.w);
end;

-- A fill of the youngest entry completes in the read's stage 2 cycle, so
-- the read sees the entry as not yet full
function fill_race(y : EntRef) : boolean;
begin
  return y.kind = RefWrite & wr[y.w].st = EntLive & !host_full(y.w)
         & wr[y.w].fill = FillDone;
end;

function mergeable(y : EntRef) : boolean;
begin
  return y.kind = RefWrite & wr[y.w].st = EntLive;
end;

-- The youngest entry may be a write candidate of the picker in this cycle
function candidate(y : EntRef) : boolean;
begin
  return y.kind = RefWrite & write_ready(y.w);
end;

function write_mask(h : Half; whole : boolean) : Mask;
var m : Mask;
begin
  for h2 : Half do
    m[h2] := whole | h2 = h;
  endfor;
  return m;
end;

function write_data(h : Half; whole : boolean; v : Value; u : Value) : Data;
var d : Data;
begin
  undefine d;
  for h2 : Half do
    if h2 = h then
      d[h2] := v;
    elsif whole then
      d[h2] := u;
    endif;
  endfor;
  return d;
end;

function poisoned_forward(a : Addr) : boolean;
var y : EntRef;
begin
  y := youngest(a);
  return forwardable(y) & wr[y.w].poison;
end;

function race_at(a : Addr) : boolean;
var y : EntRef;
begin
  y := youngest(a);
  return fill_race(y);
end;

function candidate_at(a : Addr) : boolean;
var y : EntRef;
begin
  y := youngest(a);
  return candidate(y);
end;

-- Guards of the block's own steps

function can_pick_read(r : RdIdx) : boolean;
begin
  return rd[r].st = EntLive & rd[r].dep.kind = RefNone & slot_busy < NumSlot;
end;

function can_pick_fill(w : WrIdx) : boolean;
begin
  return wr[w].st = EntLive & wr[w].fill = FillNeed & wr[w].dep.kind = RefNone;
end;

function can_read_out() : boolean;
begin
  return drain_n > 0 & wr[drain_q[0]].st = EntDrain;
end;

function can_step() : boolean;
begin
  return slot_busy > 0 | ack_n > 0 | can_read_out()
         | exists r : RdIdx do can_pick_read(r) | rd[r].st = EntIssued endexists
         | exists w : WrIdx do
             can_pick_fill(w) | write_ready(w) | wr[w].st = EntIssued
             | fill_msg[w].busy
           endexists;
end;

function busy() : boolean;
begin
  return host_reads > 0 | host_writes > 0
         | exists r : RdIdx do rd[r].st != EntFree endexists
         | exists w : WrIdx do wr[w].st != EntFree endexists;
end;

-- Host reads held inside the block
function reads_held() : 0 .. MaxReads;
var n : 0 .. MaxReads;
begin
  n := slot_busy;
  for r : RdIdx do
    if rd[r].st = EntLive then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function dep_ok(dep : EntRef; self : EntRef; a : Addr) : boolean;
begin
  if dep.kind = RefNone then
    return true;
  endif;
  return (ref_state(dep) = EntLive | ref_state(dep) = EntIssued)
         & ref_addr(dep) = a & ref_older(dep, self);
end;

function rd_dep_ok(r : RdIdx) : boolean;
var self : EntRef;
begin
  self := ref_rd(r);
  return rd[r].st = EntFree | dep_ok(rd[r].dep, self, rd[r].addr);
end;

function wr_dep_ok(w : WrIdx) : boolean;
var self : EntRef;
begin
  self := ref_wr(w);
  return wr[w].st = EntFree | dep_ok(wr[w].dep, self, wr[w].addr);
end;

-- Reference of a read accepted now
function expect_now(a : Addr) : Expect;
var x : Expect;
begin
  undefine x;
  x.may_uncorr := ref_lost[a];
  if !ref_lost[a] then
    x.data := ref_val[a];
  endif;
  x.has_src := has_latest[a];
  if has_latest[a] then
    x.src := latest[a];
  endif;
  return x;
end;

-- Checks of a read's data against its reference

procedure check_forward(x : Expect; d : Data; poisoned : boolean);
begin
  if poisoned then
    assert x.may_uncorr "forwarded uncorrectable where the data was not lost";
  else
    assert !x.may_uncorr "forwarded okay although the data was lost";
    assert d = x.data "forward returned data other than the last write";
  endif;
end;

procedure check_dram_read(x : Expect; b : Burst);
begin
  if b.pois then
    assert x.may_uncorr "read a poisoned burst where the data was not lost";
  else
    assert !x.may_uncorr "read a clean burst although the data was lost";
    assert b.val = x.data "read returned data other than the last write";
  endif;
end;

-- State updates

procedure age_new_rd(r : RdIdx; a : Addr);
begin
  for r2 : RdIdx do
    rr_older[r][r2] := false;
    rr_older[r2][r] := r2 != r & rd[r2].st != EntFree & rd[r2].addr = a;
  endfor;
  for w : WrIdx do
    rw_older[r][w] := false;
    wr_older[w][r] := wr[w].st != EntFree & wr[w].addr = a;
  endfor;
end;

procedure age_new_wr(w : WrIdx; a : Addr);
begin
  for w2 : WrIdx do
    ww_older[w][w2] := false;
    ww_older[w2][w] := w2 != w & wr[w2].st != EntFree & wr[w2].addr = a;
  endfor;
  for r : RdIdx do
    wr_older[w][r] := false;
    rw_older[r][w] := rd[r].st != EntFree & rd[r].addr = a;
  endfor;
end;

procedure free_rd(r : RdIdx);
begin
  for r2 : RdIdx do
    rr_older[r][r2] := false;
    rr_older[r2][r] := false;
  endfor;
  for w : WrIdx do
    rw_older[r][w] := false;
    wr_older[w][r] := false;
  endfor;
  undefine rd[r];
  rd[r].st := EntFree;
end;

procedure free_wr(w : WrIdx);
var a : Addr;
begin
  a := wr[w].addr;
  if has_latest[a] & latest[a] = w then
    has_latest[a] := false;
    undefine latest[a];
    -- Bytes of lost data are never compared
    if ref_lost[a] then
      clear ref_val[a];
    endif;
  endif;
  for r : RdIdx do
    if rd[r].st = EntLive & rd[r].expect.has_src & rd[r].expect.src = w then
      rd[r].expect.has_src := false;
      undefine rd[r].expect.src;
    endif;
  endfor;
  for w2 : WrIdx do
    ww_older[w][w2] := false;
    ww_older[w2][w] := false;
  endfor;
  for r : RdIdx do
    wr_older[w][r] := false;
    rw_older[r][w] := false;
  endfor;
  undefine wr[w];
  wr[w].st := EntFree;
end;

-- Every dependency on the entry clears
procedure release(x : EntRef);
begin
  for r : RdIdx do
    if rd[r].st != EntFree & ref_eq(rd[r].dep, x) then
      rd[r].dep := ref_none();
    endif;
  endfor;
  for w : WrIdx do
    if wr[w].st != EntFree & ref_eq(wr[w].dep, x) then
      wr[w].dep := ref_none();
    endif;
  endfor;
end;

-- Reference: a fill of entry w failed while bytes were missing, so the
-- data of every read that expects w's contents is lost
procedure note_lost(w : WrIdx);
begin
  for r : RdIdx do
    if rd[r].st = EntLive & rd[r].expect.has_src & rd[r].expect.src = w then
      rd[r].expect.may_uncorr := true;
      undefine rd[r].expect.data;
    endif;
  endfor;
  if has_latest[wr[w].addr] & latest[wr[w].addr] = w then
    ref_lost[wr[w].addr] := true;
  endif;
end;

-- Reference: a host write accepted into entry w
procedure note_write(a : Addr; m : Mask; d : Data; w : WrIdx);
begin
  for h : Half do
    if m[h] then
      ref_val[a][h] := d[h];
    endif;
  endfor;
  if host_full(w) then
    ref_lost[a] := false;
  endif;
  has_latest[a] := true;
  latest[a] := w;
end;

procedure new_write_entry(w : WrIdx; a : Addr; m : Mask; d : Data; scrub : boolean);
var y : EntRef;
begin
  y := youngest(a);
  age_new_wr(w, a);
  wr[w].st := EntLive;
  wr[w].addr := a;
  wr[w].dep := dep_on(y);
  for h : Half do
    wr[w].hmask[h] := m[h];
    if m[h] then
      wr[w].data[h] := d[h];
    endif;
  endfor;
  if host_full(w) then
    wr[w].fill := FillNone;
  else
    wr[w].fill := FillNeed;
  endif;
  wr[w].poison := false;
  wr[w].scrub := scrub;
  wr[w].retired := false;
end;

startstate "reset"
begin
  for r : RdIdx do
    undefine rd[r];
    rd[r].st := EntFree;
    for r2 : RdIdx do
      rr_older[r][r2] := false;
    endfor;
    for w : WrIdx do
      rw_older[r][w] := false;
      wr_older[w][r] := false;
    endfor;
  endfor;
  for w : WrIdx do
    undefine wr[w];
    wr[w].st := EntFree;
    for w2 : WrIdx do
      ww_older[w][w2] := false;
    endfor;
    undefine fill_msg[w];
    fill_msg[w].busy := false;
  endfor;
  undefine drain_q;
  drain_n := 0;
  slot_busy := 0;
  ack_n := 0;
  host_reads := 0;
  host_writes := 0;
  marked := false;
  for a : Addr do
    for h : Half do
      dram[a].val[h] := 0;
      ref_val[a][h] := 0;
    endfor;
    dram[a].pois := false;
    ref_lost[a] := false;
    has_latest[a] := false;
    undefine latest[a];
  endfor;
end;

-- Intake. A request is accepted only when its stage 2 outcome can be
-- carried out, which is what the stall of stage 1 gives at the host port.

ruleset a : Addr do
  rule "host read, forward"
    host_reads < MaxReads & slot_busy < NumSlot & forwardable(youngest(a))
  ==>
  var y : EntRef;
  begin
    y := youngest(a);
    check_forward(expect_now(a), wr[y.w].data, wr[y.w].poison);
    host_reads := host_reads + 1;
    slot_busy := slot_busy + 1;
  end;
end;

ruleset a : Addr; r : RdIdx do
  rule "host read, new entry"
    host_reads < MaxReads & rd[r].st = EntFree
    & (!forwardable(youngest(a)) | fill_race(youngest(a)))
  ==>
  var y : EntRef;
  begin
    y := youngest(a);
    age_new_rd(r, a);
    rd[r].st := EntLive;
    rd[r].addr := a;
    rd[r].dep := dep_on(y);
    rd[r].expect := expect_now(a);
    host_reads := host_reads + 1;
  end;
end;

-- A host write sets byte h to v and, when it is a full write, the other
-- byte to u. Nothing here depends on data, so one write that writes ones,
-- among writes of zeros, shows any read that returns the wrong write or
-- the wrong byte. Only one write of a run may therefore write a one.
ruleset a : Addr; h : Half; whole : boolean; v : Value; u : Value do
  rule "host write, merge"
    host_writes < MaxWrites & ack_n < AckDepth & (whole | u = 0)
    & (!marked | (v = 0 & u = 0))
    & mergeable(youngest(a))
  ==>
  var y : EntRef;
      w : WrIdx;
      m : Mask;
      d : Data;
  begin
    m := write_mask(h, whole);
    d := write_data(h, whole, v, u);
    y := youngest(a);
    w := y.w;
    -- New bytes win, masks are ORed
    for b : Half do
      if m[b] then
        wr[w].data[b] := d[b];
        wr[w].hmask[b] := true;
      endif;
    endfor;
    if host_full(w) then
      wr[w].poison := false;
      if wr[w].fill = FillNeed then
        wr[w].fill := FillNone;
      endif;
    endif;
    note_write(a, m, d, w);
    marked := marked | v = 1 | u = 1;
    host_writes := host_writes + 1;
    ack_n := ack_n + 1;
  end;
end;

ruleset a : Addr; w : WrIdx; h : Half; whole : boolean; v : Value; u : Value do
  rule "host write, new entry"
    host_writes < MaxWrites & ack_n < AckDepth & wr[w].st = EntFree
    & (whole | u = 0) & (!marked | (v = 0 & u = 0))
    & (!mergeable(youngest(a)) | candidate(youngest(a)))
  ==>
  var m : Mask;
      d : Data;
  begin
    m := write_mask(h, whole);
    d := write_data(h, whole, v, u);
    new_write_entry(w, a, m, d, false);
    note_write(a, m, d, w);
    marked := marked | v = 1 | u = 1;
    host_writes := host_writes + 1;
    ack_n := ack_n + 1;
  end;
end;

-- A scrub is dropped when a write entry of its address exists, and waits
-- for the next interval when too few write entries are free
ruleset a : Addr; w : WrIdx do
  rule "scrub"
    wr[w].st = EntFree & !write_entry_of(a)
    & free_write_count() >= ScrubMinFree
  ==>
  var m : Mask;
      d : Data;
  begin
    for h : Half do
      m[h] := false;
    endfor;
    undefine d;
    new_write_entry(w, a, m, d, true);
  end;
end;

-- Picks

ruleset r : RdIdx do
  rule "pick host read"
    can_pick_read(r)
  ==>
  begin
    check_dram_read(rd[r].expect, dram[rd[r].addr]);
    slot_busy := slot_busy + 1;
    undefine rd[r].expect;
    rd[r].st := EntIssued;
  end;

  -- The cycle after the pick every dependency on the entry clears
  rule "release read entry"
    rd[r].st = EntIssued
  ==>
  begin
    release(ref_rd(r));
    free_rd(r);
  end;
end;

ruleset w : WrIdx do
  rule "pick fill read"
    can_pick_fill(w)
  ==>
  begin
    assert !fill_msg[w].busy "two fill reads in flight for one entry";
    fill_msg[w].busy := true;
    fill_msg[w].data := dram[wr[w].addr].val;
    fill_msg[w].pois := dram[wr[w].addr].pois;
    wr[w].fill := FillFlight;
  end;

  rule "pick write"
    write_ready(w)
  ==>
  var a : Addr;
  begin
    a := wr[w].addr;
    for w2 : WrIdx do
      if w2 != w & wr[w2].st = EntLive & wr[w2].addr = a then
        assert !ww_older[w2][w] "a write passed an older write of its address";
      endif;
    endfor;
    dram[a].pois := wr[w].poison;
    if wr[w].poison then
      clear dram[a].val;
    else
      dram[a].val := wr[w].data;
    endif;
    wr[w].st := EntIssued;
    drain_q[drain_n] := w;
    drain_n := drain_n + 1;
  end;

  -- The cycle after the issue (a write pick or a scrub retirement) every
  -- dependency on the entry clears
  rule "release write entry"
    wr[w].st = EntIssued
  ==>
  begin
    release(ref_wr(w));
    if wr[w].retired then
      free_wr(w);
    else
      wr[w].st := EntDrain;
    endif;
  end;
end;

-- The write data path has a fixed delay, so entries free in issue order
rule "write data read out"
  can_read_out()
==>
begin
  free_wr(drain_q[0]);
  if drain_n > 1 then
    drain_q[0] := drain_q[1];
  endif;
  drain_n := drain_n - 1;
  undefine drain_q[drain_n];
end;

-- Fill bursts

ruleset w : WrIdx; oc : Outcome do
  rule "fill burst"
    fill_msg[w].busy
    & (!fill_msg[w].pois | oc = BurstUncorr | oc = BurstTimeout)
  ==>
  var bad : boolean;
  begin
    assert wr[w].st = EntLive & wr[w].fill = FillFlight
      "fill burst for an entry that is not waiting for one";
    bad := oc = BurstUncorr | oc = BurstTimeout;
    if wr[w].scrub & !host_bytes(w) then
      if oc = BurstCorrected then
        -- Written back with the corrected data
        wr[w].data := fill_msg[w].data;
        wr[w].fill := FillDone;
      else
        wr[w].fill := FillNone;
        wr[w].retired := true;
        wr[w].st := EntIssued;
      endif;
    else
      -- The bytes of a failed fill are not specified: zero here
      for h : Half do
        if !wr[w].hmask[h] then
          if bad then
            wr[w].data[h] := 0;
          else
            wr[w].data[h] := fill_msg[w].data[h];
          endif;
        endif;
      endfor;
      if bad & !host_full(w) then
        wr[w].poison := true;
        note_lost(w);
      endif;
      wr[w].fill := FillDone;
    endif;
    undefine fill_msg[w];
    fill_msg[w].busy := false;
  end;
end;

-- The host takes responses and acknowledges

rule "host takes read response"
  slot_busy > 0
==>
begin
  assert host_reads > 0 "read response for no outstanding read";
  host_reads := host_reads - 1;
  slot_busy := slot_busy - 1;
end;

rule "host takes write acknowledge"
  ack_n > 0
==>
begin
  assert host_writes > 0 "write acknowledge for no outstanding write";
  host_writes := host_writes - 1;
  ack_n := ack_n - 1;
end;

-- Properties

invariant "every outstanding request is held in exactly one place"
  reads_held() = host_reads & ack_n = host_writes;

invariant "a dependency names an older live entry of its address"
  forall r : RdIdx do rd_dep_ok(r) endforall
  & forall w : WrIdx do wr_dep_ok(w) endforall;

invariant "a fill read is in flight exactly while its entry waits for it"
  forall w : WrIdx do
    fill_msg[w].busy = (wr[w].st != EntFree & wr[w].fill = FillFlight)
  endforall;

invariant "with no write of an address queued the DRAM holds its last write"
  forall a : Addr do
    !has_latest[a]
    -> (dram[a].pois = ref_lost[a] & (ref_lost[a] | dram[a].val = ref_val[a]))
  endforall;

-- Deadlock. Each step of the block moves an entry, a fill or a response
-- forward and none moves one back, so with no new requests the block
-- stops after a finite number of steps. Where it stops it must be idle, and
-- then every accepted request has been answered.
invariant "a block that holds anything can take a step"
  busy() -> can_step();

-- Covers: the model reaches the meetings the rules are about

cover "forward from a poisoned entry possible"
  exists a : Addr do poisoned_forward(a) endexists;

cover "fill burst racing a read"
  exists a : Addr do race_at(a) endexists;

cover "write entry that may be a write candidate is youngest"
  exists a : Addr do candidate_at(a) endexists;

cover "write entry waits on a read entry"
  exists w : WrIdx do wr[w].st = EntLive & wr[w].dep.kind = RefRead endexists;

cover "read entry waits on a scrub entry"
  exists r : RdIdx do
    rd[r].st = EntLive & rd[r].dep.kind = RefWrite & wr[rd[r].dep.w].scrub
  endexists;

cover "scrub entry with merged bytes waits for its fill"
  exists w : WrIdx do
    wr[w].st = EntLive & wr[w].scrub & host_bytes(w) & wr[w].fill = FillFlight
  endexists;

cover "dependency on an entry picked but not yet released"
  exists r : RdIdx do
    rd[r].st = EntLive & rd[r].dep.kind != RefNone
    & ref_state(rd[r].dep) = EntIssued
  endexists;

cover "both write entries hold one address, neither issued"
  exists a : Addr do
    forall w : WrIdx do wr[w].st = EntLive & wr[w].addr = a endforall
  endexists;

cover "poisoned burst in the DRAM"
  exists a : Addr do dram[a].pois endexists;

cover "a one read back"
  exists r : RdIdx do
    rd[r].st = EntLive & !rd[r].expect.may_uncorr
    & exists h : Half do rd[r].expect.data[h] = 1 endexists
  endexists;
