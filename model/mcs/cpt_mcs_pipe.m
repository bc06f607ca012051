-- Picker pipeline model: cpt_mcs_pick stages 1 and 2 with intake stage 2
--
-- A cycle is two rules. "clock" runs picker stage 2 and its checks, stage 1,
-- the bank unit and the maintenance unit; "intake" runs intake stage 2 and the
-- environment and writes the queue. The bank table and timers, the stage 1
-- registers, the previous cycle's picks, the slot credits, the direction,
-- urgency and the maintenance hold (PREA, REF) are all held. Three settings
-- run in one pass: one bank per group with the activate window, both banks in
-- one group, and T_CCD_S and T_RRD_S of 2 with PAGE_CLOSED.
--
-- Size: two banks, two rows, three addresses (bank 0 row 0, bank 0 row 1,
-- bank 1 row 0), two read entries, one write entry and two response slots,
-- with WR_HIGH 1 and WR_LOW 0 to suit one write entry. Left out so that a
-- run stays under five minutes: a second write entry (no write-after-write
-- chain, no drain between two thresholds), two addresses in one row, scrub
-- entries, rd_stop_i and inflight_full_i, ZQ, MRS and the firmware queue,
-- T_RC (never tighter than T_RAS plus T_RP here), the age counter (any entry
-- may age in any cycle, oldest first) and the data. The four-activate window
-- is cut to two activates: the third ACT waits T_FAW after the first.
-- The environment has at most one event a cycle besides a request.
--
-- Liveness: after "requests stop" the host takes a response every cycle and
-- a fill returns the cycle after its read. A queue that still holds entries
-- must then issue a column command at least every QUIET_BOUND cycles, and
-- with nothing arriving that bounds the wait of every entry.

const
  NUM_BANKS: 2;
  NUM_ROWS: 2;
  NUM_RD: 2;
  NUM_WR: 1;
  NUM_ENT: NUM_RD + NUM_WR;
  NUM_SLOTS: 2;
  NUM_ADDR: 3;

  -- policy
  WR_HIGH: 1;
  WR_LOW: 0;
  PAGE_IDLE: 2;

  -- timings in cycles, common to every setting
  T_RCD: 2;
  T_RP: 2;
  T_RAS: 2;
  T_RTP: 2;
  T_WR: 3;
  T_WTR_S: 2;
  T_WTR_L: 3;
  T_RTW: 2;
  T_RFC: 2;

  -- counters saturate at the largest value compared
  SAT_ACT: 4;
  SAT_ACT2: 5;
  SAT_PRE: 2;
  SAT_RD: 2;
  SAT_WR: 3;
  SAT_REF: 2;

  -- masks with the previous cycle's picks
  MASK_ENTRY: true;
  MASK_BANK: true;
  MASK_DIR: true;
  MASK_CCD_L: true;
  MASK_CCD_S: true;
  MASK_RRD_L: true;
  MASK_RRD_S: true;
  MASK_FAW: true;
  MASK_SLOT: true;
  MASK_MAINT: true;

  -- slot_avail_i one cycle behind the picks and forwards
  SLOT_LAG: false;

  -- cycles without a column command that quiet mode allows
  QUIET_BOUND: 16;

type
  bank_t: 0..NUM_BANKS-1;
  row_t: 0..NUM_ROWS-1;
  ent_t: 0..NUM_ENT-1;
  rank_t: 0..NUM_ENT-1;
  key_t: -1..NUM_ENT-1;
  count_t: 0..NUM_ENT;
  slot_cnt_t: 0..NUM_SLOTS;
  addr_t: 0..NUM_ADDR-1;
  req_t: 0..3*NUM_ADDR;
  ev_t: 0..3+NUM_WR;
  act_cnt_t: 1..SAT_ACT;
  act2_cnt_t: 1..SAT_ACT2;
  pre_cnt_t: 1..SAT_PRE;
  rd_cnt_t: 1..SAT_RD;
  wr_cnt_t: 1..SAT_WR;
  ref_cnt_t: 1..SAT_REF;

  -- CfgBase: one bank per group, T_CCD_S and T_RRD_S of 1
  -- CfgOneGroup: both banks in one group
  -- CfgShort: T_CCD_S and T_RRD_S of 2, and PAGE_CLOSED
  cfg_e: enum { CfgBase, CfgOneGroup, CfgShort };

  state_e: enum { EsFree, EsRead, EsNeedFill, EsFillWait, EsFull, EsPicked };
  need_e: enum { NdNone, NdHostRd, NdFill, NdWr };
  cls_e: enum { ClHit, ClMiss, ClConf };
  mstate_e: enum { MsIdle, MsPrea, MsRef, MsDone };
  mcmd_e: enum { McNone, McPrea, McRef };

  entry_t: record
    st: state_e;
    bank: bank_t;
    row: row_t;
    dep: ent_t;
    rank: rank_t;
    aged: boolean;
  end;

  -- stage 1 register of one entry; valid only with a command to pick
  s1_t: record
    valid: boolean;
    need: need_e;
    bank: bank_t;
    row: row_t;
    elig: boolean;
    cls: cls_e;
    ok: boolean;
    urgent: boolean;
  end;

  s1_bank_t: record
    open: boolean;
    pre_ok: boolean;
    idle: boolean;
  end;

  col_pick_t: record
    valid: boolean;
    entry: ent_t;
    bank: bank_t;
    row: row_t;
    need: need_e;
    last_slot: boolean;
  end;

  row_pick_t: record
    valid: boolean;
    act: boolean;
    bank: bank_t;
    row: row_t;
    faw_full: boolean;
  end;

var
  cfg: cfg_e;
  quiet: boolean;
  quiet_wait: 0..QUIET_BOUND;

  -- queue
  ent: array [ent_t] of entry_t;

  -- picker
  s1: array [ent_t] of s1_t;
  s1b: array [bank_t] of s1_bank_t;
  pcol: col_pick_t;
  mid: boolean;
  ncol: col_pick_t;
  n_s1: array [ent_t] of s1_t;
  n_s1b: array [bank_t] of s1_bank_t;
  prow: row_pick_t;
  pmaint: boolean;
  dir_write: boolean;

  -- maintenance unit
  hold: boolean;
  mstate: mstate_e;
  mcmd: mcmd_e;

  -- response slots
  slot_free: slot_cnt_t;
  slot_seen: slot_cnt_t;

  -- bank table, timers in cycles since the last command of each kind
  bopen: array [bank_t] of boolean;
  brow: array [bank_t] of row_t;
  unknown: boolean;
  since_act: array [bank_t] of act_cnt_t;
  since_act2: act2_cnt_t;
  since_pre: array [bank_t] of pre_cnt_t;
  since_rd: array [bank_t] of rd_cnt_t;
  since_wr: array [bank_t] of wr_cnt_t;
  since_ref: ref_cnt_t;

-- settings

function bg(b: bank_t): bank_t;
begin
  return (cfg = CfgOneGroup) ? 0 : b;
end;

-- the activate window only in CfgBase, so that the other settings keep
-- shorter counters
function t_faw(): 1..5;
begin
  return (cfg = CfgBase) ? 5 : 1;
end;

function sat_act(): act_cnt_t;
begin
  return (cfg = CfgBase) ? SAT_ACT : 2;
end;

function sat_act2(): act2_cnt_t;
begin
  return (cfg = CfgBase) ? SAT_ACT2 : 1;
end;

function t_ccd_s(): 1..2;
begin
  return (cfg = CfgShort) ? 2 : 1;
end;

function t_ccd_l(): 1..2;
begin
  return 2;
end;

function t_rrd_s(): 1..2;
begin
  return (cfg = CfgShort) ? 2 : 1;
end;

function t_rrd_l(): 1..2;
begin
  return 2;
end;

-- address map: A0 bank 0 row 0, A1 bank 0 row 1, A2 bank 1 row 0

function addr_bank(a: addr_t): bank_t;
begin
  return (a = 2) ? 1 : 0;
end;

function addr_row(a: addr_t): row_t;
begin
  return (a = 1) ? 1 : 0;
end;

function same_addr(e: ent_t; a: addr_t): boolean;
begin
  return ent[e].st != EsFree & ent[e].bank = addr_bank(a) & ent[e].row = addr_row(a);
end;

-- queue helpers

function is_write_ent(e: ent_t): boolean;
begin
  return e >= NUM_RD;
end;

function key(e: ent_t): key_t;
begin
  return (ent[e].st = EsFree) ? -1 : ent[e].rank;
end;

function valid_count(): count_t;
var n: count_t;
begin
  n := 0;
  for e: ent_t do
    if ent[e].st != EsFree then n := n + 1; end;
  end;
  return n;
end;

function wq_count(): count_t;
var n: count_t;
begin
  n := 0;
  for e: ent_t do
    if is_write_ent(e) & ent[e].st != EsFree then n := n + 1; end;
  end;
  return n;
end;

function need_of(e: ent_t): need_e;
begin
  switch ent[e].st
  case EsRead: return NdHostRd;
  case EsNeedFill: return NdFill;
  case EsFull: return NdWr;
  else return NdNone;
  end;
end;

function depended_on(e: ent_t): boolean;
begin
  return exists j: ent_t do ent[j].st != EsFree & !isundefined(ent[j].dep) & ent[j].dep = e end;
end;

function empty(): boolean;
begin
  return forall e: ent_t do ent[e].st = EsFree end;
end;

-- youngest valid entry of an address, or -1
function youngest(a: addr_t): key_t;
var y: key_t;
begin
  y := -1;
  for e: ent_t do
    if same_addr(e, a) then
      if y = -1 then
        y := e;
      elsif ent[e].rank > ent[y].rank then
        y := e;
      end;
    end;
  end;
  return y;
end;

function free_entry(wr: boolean): key_t;
begin
  for e: ent_t do
    if is_write_ent(e) = wr & ent[e].st = EsFree then return e; end;
  end;
  return -1;
end;

-- bank unit outputs of this cycle: commands through the last cycle counted,
-- legality in the next cycle

function act_ok(b: bank_t): boolean;
begin
  if bopen[b] | unknown then return false; end;
  if since_pre[b] + 1 < T_RP then return false; end;
  if since_ref + 1 < T_RFC then return false; end;
  if since_act2 + 1 < t_faw() then return false; end;
  for o: bank_t do
    if o != b then
      if bg(o) = bg(b) & since_act[o] + 1 < t_rrd_l() then return false; end;
      if bg(o) != bg(b) & since_act[o] + 1 < t_rrd_s() then return false; end;
    end;
  end;
  return true;
end;

function pre_ok(b: bank_t): boolean;
begin
  return bopen[b] & since_act[b] + 1 >= T_RAS & since_rd[b] + 1 >= T_RTP &
         since_wr[b] + 1 >= T_WR;
end;

function col_ok(b: bank_t; wr: boolean): boolean;
begin
  if !bopen[b] | since_act[b] + 1 < T_RCD | since_ref + 1 < T_RFC then return false; end;
  for o: bank_t do
    if wr then
      if since_rd[o] + 1 < T_RTW then return false; end;
      if bg(o) = bg(b) & since_wr[o] + 1 < t_ccd_l() then return false; end;
      if bg(o) != bg(b) & since_wr[o] + 1 < t_ccd_s() then return false; end;
    else
      if bg(o) = bg(b) & since_wr[o] + 1 < T_WTR_L then return false; end;
      if bg(o) != bg(b) & since_wr[o] + 1 < T_WTR_S then return false; end;
      if bg(o) = bg(b) & since_rd[o] + 1 < t_ccd_l() then return false; end;
      if bg(o) != bg(b) & since_rd[o] + 1 < t_ccd_s() then return false; end;
    end;
  end;
  return true;
end;

function bank_idle(b: bank_t): boolean;
begin
  return bopen[b] & since_act[b] >= PAGE_IDLE & since_rd[b] >= PAGE_IDLE &
         since_wr[b] >= PAGE_IDLE;
end;

function min_since_act(): act_cnt_t;
var m: act_cnt_t;
begin
  m := SAT_ACT;
  for b: bank_t do
    if since_act[b] < m then m := since_act[b]; end;
  end;
  return m;
end;

-- one more ACT fills the window
function faw_last(): boolean;
begin
  return min_since_act() + 1 < t_faw();
end;

function any_open(): boolean;
begin
  return exists b: bank_t do bopen[b] end;
end;

function prea_ok(): boolean;
begin
  return forall b: bank_t do !bopen[b] | (since_act[b] + 1 >= T_RAS &
         since_rd[b] + 1 >= T_RTP & since_wr[b] + 1 >= T_WR) end;
end;

function ref_ok(): boolean;
begin
  return !unknown & !any_open() & since_ref + 1 >= T_RFC &
         (forall b: bank_t do since_pre[b] + 1 >= T_RP end);
end;

-- DRAM checks on a command issued this cycle

procedure check_act(b: bank_t);
begin
  assert !unknown "ACT with the bank state unknown";
  assert !bopen[b] "ACT to an open bank";
  assert since_pre[b] >= T_RP "tRP broken by ACT";
  assert since_ref >= T_RFC "tRFC broken by ACT";
  assert since_act2 >= t_faw() "activate window broken";
  for o: bank_t do
    if o != b then
      assert bg(o) != bg(b) | since_act[o] >= t_rrd_l() "tRRD_L broken";
      assert bg(o) = bg(b) | since_act[o] >= t_rrd_s() "tRRD_S broken";
    end;
  end;
end;

procedure check_pre(b: bank_t);
begin
  assert !unknown "PRE with the bank state unknown";
  assert bopen[b] "PRE of a closed bank";
  assert since_act[b] >= T_RAS "tRAS broken by PRE";
  assert since_rd[b] >= T_RTP "tRTP broken by PRE";
  assert since_wr[b] >= T_WR "tWR broken by PRE";
end;

procedure check_col(b: bank_t; r: row_t; wr: boolean);
begin
  assert !unknown "column command with the bank state unknown";
  assert bopen[b] "column command to a closed bank";
  assert brow[b] = r "column command to the wrong row";
  assert since_act[b] >= T_RCD "tRCD broken";
  assert since_ref >= T_RFC "tRFC broken by a column command";
  for o: bank_t do
    if wr then
      assert since_rd[o] >= T_RTW "tRTW broken";
      assert bg(o) != bg(b) | since_wr[o] >= t_ccd_l() "tCCD_L broken by WR";
      assert bg(o) = bg(b) | since_wr[o] >= t_ccd_s() "tCCD_S broken by WR";
    else
      assert bg(o) != bg(b) | since_wr[o] >= T_WTR_L "tWTR_L broken";
      assert bg(o) = bg(b) | since_wr[o] >= T_WTR_S "tWTR_S broken";
      assert bg(o) != bg(b) | since_rd[o] >= t_ccd_l() "tCCD_L broken by RD";
      assert bg(o) = bg(b) | since_rd[o] >= t_ccd_s() "tCCD_S broken by RD";
    end;
  end;
end;

procedure check_prea();
begin
  for b: bank_t do
    if bopen[b] then
      assert since_act[b] >= T_RAS "tRAS broken by PREA";
      assert since_rd[b] >= T_RTP "tRTP broken by PREA";
      assert since_wr[b] >= T_WR "tWR broken by PREA";
    end;
  end;
end;

procedure check_ref();
begin
  assert !unknown "REF with the bank state unknown";
  assert !any_open() "REF with a bank open";
  assert since_ref >= T_RFC "tRFC broken by REF";
  for b: bank_t do
    assert since_pre[b] >= T_RP "tRP broken by REF";
  end;
end;

-- picker stage 2 helpers

function in_dir(n: need_e): boolean;
begin
  return dir_write ? (n = NdWr | n = NdFill) : (n = NdHostRd | n = NdFill);
end;

function bank_masked(b: bank_t): boolean;
begin
  return MASK_BANK & ((pcol.valid & pcol.bank = b) | (prow.valid & prow.bank = b));
end;

function act_masked(b: bank_t): boolean;
begin
  if !prow.valid | !prow.act then return false; end;
  if MASK_RRD_L & t_rrd_l() > 1 & bg(prow.bank) = bg(b) then return true; end;
  if MASK_RRD_S & t_rrd_s() > 1 then return true; end;
  if MASK_FAW & prow.faw_full then return true; end;
  return false;
end;

function col_masked(e: ent_t): boolean;
var wr: boolean;
begin
  if !pcol.valid then return false; end;
  wr := s1[e].need = NdWr;
  if MASK_ENTRY & pcol.entry = e then return true; end;
  if MASK_DIR & (pcol.need = NdWr) != wr then return true; end;
  if MASK_CCD_L & t_ccd_l() > 1 & bg(pcol.bank) = bg(s1[e].bank) then return true; end;
  if MASK_CCD_S & t_ccd_s() > 1 then return true; end;
  return false;
end;

function slot_avail(): slot_cnt_t;
begin
  return SLOT_LAG ? slot_seen : slot_free;
end;

function wr_cand(e: ent_t): boolean;
begin
  return s1[e].valid & s1[e].need = NdWr & s1[e].elig & s1[e].cls = ClHit & s1[e].ok;
end;

-- intake stage 2 can take request rq this cycle
function intake_ok(rq: req_t): boolean;
var a: addr_t; y: key_t;
begin
  if rq = 0 then return true; end;
  a := (rq - 1) % NUM_ADDR;
  y := youngest(a);
  if rq <= NUM_ADDR then
    if y >= 0 & is_write_ent(y) & (ent[y].st = EsFull | ent[y].st = EsPicked) then
      return slot_avail() >= 2;
    end;
    return free_entry(false) >= 0;
  end;
  if y >= 0 & is_write_ent(y) & ent[y].st != EsPicked & !wr_cand(y) then
    return true;
  end;
  return free_entry(true) >= 0;
end;

-- environment events, at most one a cycle: 1 the host takes a response,
-- 2 an entry ages, 3 the maintenance unit raises its hold, 4 and up the fill
-- of write entry ev - 4 returns
function first_fill(): ev_t;
begin
  for w: 0..NUM_WR-1 do
    if ent[w + NUM_RD].st = EsFillWait then return w + 4; end;
  end;
  return 0;
end;

function env_ok(rq: req_t; ev: ev_t): boolean;
begin
  switch ev
  case 1: if slot_free = NUM_SLOTS then return false; end;
  case 2: if !(exists e: ent_t do ent[e].st != EsFree & !ent[e].aged end) then return false; end;
  case 3: if mstate != MsIdle then return false; end;
  else
    if ev >= 4 then
      if ent[ev - 4 + NUM_RD].st != EsFillWait then return false; end;
    end;
  end;
  if quiet then
    -- no requests, no new hold, no ageing, and the read path and the host
    -- keep up: a fill returns if one is out, else the host takes a response
    if rq != 0 then return false; end;
    if first_fill() != 0 then return ev = first_fill(); end;
    return ev = ((slot_free < NUM_SLOTS) ? 1 : 0);
  end;
  return intake_ok(rq);
end;

-- start: reset, bank state unknown, the maintenance unit holds for its PREA

ruleset c: cfg_e do
  startstate "reset"
  begin
    cfg := c;
    quiet := false;
    undefine quiet_wait;
    for e: ent_t do
      undefine ent[e];
      ent[e].st := EsFree;
      undefine s1[e];
      s1[e].valid := false;
    end;
    for b: bank_t do
      s1b[b].open := false;
      s1b[b].pre_ok := false;
      s1b[b].idle := false;
      bopen[b] := false;
      undefine brow[b];
      since_act[b] := sat_act();
      since_pre[b] := SAT_PRE;
      since_rd[b] := SAT_RD;
      since_wr[b] := SAT_WR;
    end;
    since_act2 := sat_act2();
    since_ref := SAT_REF;
    unknown := true;
    undefine pcol;
    pcol.valid := false;
    undefine prow;
    prow.valid := false;
    pmaint := false;
    mid := false;
    undefine ncol;
    undefine n_s1;
    undefine n_s1b;
    dir_write := false;
    hold := true;
    mstate := MsPrea;
    mcmd := McNone;
    slot_free := NUM_SLOTS;
    if SLOT_LAG then slot_seen := NUM_SLOTS; else undefine slot_seen; end;
  end;
end;

rule "requests stop" !mid & !quiet ==>
begin
  quiet := true;
  quiet_wait := 0;
end;

rule "requests resume" !mid & quiet & empty() ==>
begin
  quiet := false;
  undefine quiet_wait;
end;

-- first half of a cycle: the picker, the bank unit and the maintenance unit
rule "clock" !mid ==>
var
  no_cmd: boolean;
  urg_valid: array [bank_t] of boolean;
  urg_e: array [bank_t] of ent_t;
  top_valid: boolean;
  top_e: ent_t;
  hit_pend: array [bank_t] of boolean;
  any_hit: array [bank_t] of boolean;
  cand: boolean;
  col: col_pick_t;
  row: row_pick_t;
  row_key: key_t;
  row_class: 0..3;
  e_class: 0..3;
  b: bank_t;
  u: ent_t;
  rd_work: boolean;
  wr_work: boolean;
  dir_next: boolean;
  avail: slot_cnt_t;
  act_b: array [bank_t] of boolean;
  pre_b: array [bank_t] of boolean;
  mcmd_next: mcmd_e;
begin
  ---------------------------------------------------------------------------
  -- picker stage 2
  ---------------------------------------------------------------------------
  no_cmd := hold | unknown | (MASK_MAINT & pmaint);
  avail := slot_avail();

  -- oldest urgent entry of each bank, and overall
  top_valid := false;
  undefine top_e;
  for bb: bank_t do
    urg_valid[bb] := false;
    undefine urg_e[bb];
    hit_pend[bb] := false;
    any_hit[bb] := false;
  end;
  for e: ent_t do
    if s1[e].valid then
      if s1[e].urgent then
        b := s1[e].bank;
        if !urg_valid[b] then
          urg_valid[b] := true;
          urg_e[b] := e;
        elsif key(e) < key(urg_e[b]) then
          urg_e[b] := e;
        end;
        if !top_valid then
          top_valid := true;
          top_e := e;
        elsif key(e) < key(top_e) then
          top_e := e;
        end;
      end;
      if s1[e].cls = ClHit & s1[e].elig then
        any_hit[s1[e].bank] := true;
        if in_dir(s1[e].need) then hit_pend[s1[e].bank] := true; end;
      end;
    end;
  end;

  -- column command: oldest ready row hit of the direction
  undefine col;
  col.valid := false;
  for e: ent_t do
    if s1[e].valid then
      cand := !no_cmd & s1[e].elig & s1[e].cls = ClHit & s1[e].ok & in_dir(s1[e].need) &
              !bank_masked(s1[e].bank) & !col_masked(e);
      if cand & s1[e].need = NdHostRd then
        cand := avail >= 1 & !(MASK_SLOT & pcol.valid & pcol.last_slot);
      end;
      if cand & urg_valid[s1[e].bank] then
        cand := s1[urg_e[s1[e].bank]].row = s1[e].row;
      end;
      if cand then
        if !col.valid then
          col.valid := true;
          col.entry := e;
        elsif key(e) < key(col.entry) then
          col.entry := e;
        end;
      end;
    end;
  end;
  if col.valid then
    col.bank := s1[col.entry].bank;
    col.row := s1[col.entry].row;
    col.need := s1[col.entry].need;
    col.last_slot := col.need = NdHostRd & avail = 1;
  end;

  -- row command: urgent entries first (class 1), then the oldest entry of the
  -- direction (class 2), then idle and closed-page precharges (class 3)
  undefine row;
  row.valid := false;
  row_class := 0;
  row_key := -1;
  for e: ent_t do
    if s1[e].valid & !no_cmd then
      b := s1[e].bank;
      e_class := 0;
      if urg_valid[b] then
        if urg_e[b] = e then e_class := 1; end;
      elsif s1[e].elig & in_dir(s1[e].need) then
        e_class := 2;
      end;
      cand := false;
      if e_class != 0 & s1[e].ok & !bank_masked(b) then
        if s1[e].cls = ClMiss then
          cand := !act_masked(b);
        elsif s1[e].cls = ClConf then
          cand := e_class = 1 | !hit_pend[b];
        end;
      end;
      if cand then
        if !row.valid | e_class < row_class | (e_class = row_class & key(e) < row_key) then
          row.valid := true;
          row.act := s1[e].cls = ClMiss;
          row.bank := b;
          row.row := s1[e].row;
          row_class := e_class;
          row_key := key(e);
        end;
      end;
    end;
  end;
  if !row.valid & !no_cmd then
    for bb: bank_t do
      if !row.valid & !urg_valid[bb] & !hit_pend[bb] & !bank_masked(bb) then
        if s1b[bb].idle | (cfg = CfgShort & s1b[bb].open & !any_hit[bb]) then
          if s1b[bb].pre_ok then
            row.valid := true;
            row.act := false;
            row.bank := bb;
          end;
        end;
      end;
    end;
  end;
  if row.valid then
    if !row.act then undefine row.row; end;
    row.faw_full := row.act & faw_last();
  end;

  -- direction for the next cycle
  rd_work := exists e: ent_t do s1[e].valid & (s1[e].need = NdHostRd | s1[e].need = NdFill) end;
  wr_work := exists e: ent_t do s1[e].valid & s1[e].need = NdWr end;
  if top_valid & s1[top_e].need != NdFill then
    dir_next := s1[top_e].need = NdWr;
  elsif top_valid then
    dir_next := dir_write;
  elsif !dir_write then
    dir_next := wr_work & (wq_count() >= WR_HIGH | !rd_work);
  else
    dir_next := !(!wr_work | (wq_count() <= WR_LOW & rd_work));
  end;

  ---------------------------------------------------------------------------
  -- checks on what goes to the DRAM this cycle
  ---------------------------------------------------------------------------
  if mcmd != McNone then
    assert hold "maintenance command without a hold";
    assert !row.valid "row command picked beside a maintenance command";
    if mcmd = McPrea then check_prea(); else check_ref(); end;
  end;
  if row.valid then
    assert !hold "row command under a hold";
    if row.act then check_act(row.bank); else check_pre(row.bank); end;
  end;
  if col.valid then
    assert !hold "column command under a hold";
    assert !row.valid | row.bank != col.bank "two commands to one bank in one cycle";
    check_col(col.bank, col.row, col.need = NdWr);
    u := col.entry;
    switch col.need
    case NdHostRd:
      assert ent[u].st = EsRead "read entry issued twice or after its free";
    case NdWr:
      assert ent[u].st = EsFull "write entry issued twice or before its fill";
      assert wr_cand(u) "write picked that was not a write candidate";
    case NdFill:
      assert ent[u].st = EsNeedFill | ent[u].st = EsFull "fill read issued twice";
    end;
    assert isundefined(ent[u].dep) | ent[ent[u].dep].st = EsFree | ent[ent[u].dep].st = EsPicked
      "pick ahead of the entry it depends on";
    if col.need = NdHostRd then
      assert slot_free >= 1 "read picked with no response slot";
    end;
  end;

  ---------------------------------------------------------------------------
  -- picker stage 1, on the queue and bank unit outputs of this cycle
  ---------------------------------------------------------------------------
  for e: ent_t do
    undefine n_s1[e];
    n_s1[e].valid := false;
    if need_of(e) != NdNone then
      b := ent[e].bank;
      n_s1[e].valid := true;
      n_s1[e].need := need_of(e);
      n_s1[e].bank := b;
      n_s1[e].row := ent[e].row;
      n_s1[e].elig := isundefined(ent[e].dep);
      n_s1[e].urgent := ent[e].aged | depended_on(e);
      if !bopen[b] then
        n_s1[e].cls := ClMiss;
        n_s1[e].ok := act_ok(b);
      elsif brow[b] = ent[e].row then
        n_s1[e].cls := ClHit;
        n_s1[e].ok := col_ok(b, need_of(e) = NdWr);
      else
        n_s1[e].cls := ClConf;
        n_s1[e].ok := pre_ok(b);
      end;
    end;
  end;
  for bb: bank_t do
    n_s1b[bb].open := bopen[bb];
    n_s1b[bb].pre_ok := pre_ok(bb);
    n_s1b[bb].idle := bank_idle(bb);
  end;

  ---------------------------------------------------------------------------
  -- maintenance unit: registered hold and command, from this cycle's outputs
  ---------------------------------------------------------------------------
  mcmd_next := McNone;
  switch mstate
  case MsIdle:
    -- the hold rises in the intake half, on an environment event
  case MsPrea:
    if hold & mcmd = McNone then
      if unknown | any_open() then
        if prea_ok() then
          mcmd_next := McPrea;
          mstate := MsRef;
        end;
      elsif ref_ok() then
        mcmd_next := McRef;
        mstate := MsDone;
      end;
    end;
  case MsRef:
    if mcmd = McNone & ref_ok() then
      mcmd_next := McRef;
      mstate := MsDone;
    end;
  case MsDone:
    -- The hold falls as soon as the REF is out, the earliest the spec allows,
    -- so the picker sees no hold in a cycle whose stage 1 missed the REF.
    if mcmd = McRef then
      hold := false;
      mstate := MsIdle;
    end;
  end;

  ---------------------------------------------------------------------------
  -- bank table and timers
  ---------------------------------------------------------------------------
  for bb: bank_t do
    act_b[bb] := row.valid & row.act & row.bank = bb;
    pre_b[bb] := (row.valid & !row.act & row.bank = bb) | mcmd = McPrea;
  end;
  if row.valid & row.act then
    since_act2 := (min_since_act() + 1 > sat_act2()) ? sat_act2() : min_since_act() + 1;
  elsif since_act2 < sat_act2() then
    since_act2 := since_act2 + 1;
  end;
  for bb: bank_t do
    if act_b[bb] then
      since_act[bb] := 1;
      bopen[bb] := true;
      brow[bb] := row.row;
    elsif since_act[bb] < sat_act() then
      since_act[bb] := since_act[bb] + 1;
    end;
    if pre_b[bb] then
      since_pre[bb] := 1;
      bopen[bb] := false;
      undefine brow[bb];
    elsif since_pre[bb] < SAT_PRE then
      since_pre[bb] := since_pre[bb] + 1;
    end;
    if col.valid & col.bank = bb & col.need != NdWr then
      since_rd[bb] := 1;
    elsif since_rd[bb] < SAT_RD then
      since_rd[bb] := since_rd[bb] + 1;
    end;
    if col.valid & col.bank = bb & col.need = NdWr then
      since_wr[bb] := 1;
    elsif since_wr[bb] < SAT_WR then
      since_wr[bb] := since_wr[bb] + 1;
    end;
  end;
  if mcmd = McRef then
    since_ref := 1;
  elsif since_ref < SAT_REF then
    since_ref := since_ref + 1;
  end;
  if mcmd = McPrea then unknown := false; end;

  -- once requests stop, a queue that holds entries issues within the bound
  if quiet then
    if col.valid | empty() then
      quiet_wait := 0;
    else
      assert quiet_wait + 1 < QUIET_BOUND "entries left waiting with no column command";
      quiet_wait := quiet_wait + 1;
    end;
  end;

  ---------------------------------------------------------------------------
  -- picker registers; the column pick and stage 1 wait for the queue update
  ---------------------------------------------------------------------------
  ncol := col;
  prow := row;
  pmaint := mcmd != McNone;
  mcmd := mcmd_next;
  dir_write := dir_next;
  mid := true;
end;

-- second half: intake stage 2, the environment and the queue update
ruleset rq: req_t; ev: ev_t do
rule "intake" mid & env_ok(rq, ev) ==>
var
  fwd: boolean;
  alloc: boolean;
  alloc_e: ent_t;
  alloc_st: state_e;
  alloc_dep: key_t;
  merge_e: key_t;
  merge_full: boolean;
  a: addr_t;
  y: key_t;
  rank_new: count_t;
  old_rank: array [ent_t] of key_t;
  n: count_t;
  oldest_unaged: key_t;
  free_next: 0..NUM_SLOTS+1;
begin
  ---------------------------------------------------------------------------
  -- intake stage 2, on the queue as registered at the start of the cycle
  ---------------------------------------------------------------------------
  fwd := false;
  alloc := false;
  undefine alloc_e;
  undefine alloc_st;
  alloc_dep := -1;
  merge_e := -1;
  merge_full := false;
  if rq != 0 then
    a := (rq - 1) % NUM_ADDR;
    y := youngest(a);
    if rq <= NUM_ADDR then
      if y >= 0 & is_write_ent(y) & (ent[y].st = EsFull | ent[y].st = EsPicked) then
        fwd := true;
      else
        alloc := true;
        alloc_e := free_entry(false);
        alloc_st := EsRead;
      end;
    elsif y >= 0 & is_write_ent(y) & ent[y].st != EsPicked & !wr_cand(y) then
      merge_e := y;
      merge_full := rq <= 2 * NUM_ADDR;
      assert !(ncol.valid & ncol.entry = y & ncol.need = NdWr) "merge into a write picked this cycle";
    else
      alloc := true;
      alloc_e := free_entry(true);
      alloc_st := (rq <= 2 * NUM_ADDR) ? EsFull : EsNeedFill;
    end;
    if alloc & y >= 0 then
      if ent[y].st != EsPicked then alloc_dep := y; end;
    end;
  end;

  -- response slots
  free_next := slot_free;
  if ncol.valid & ncol.need = NdHostRd then free_next := free_next - 1; end;
  if fwd then
    assert free_next >= 1 "forward with no response slot";
    free_next := free_next - 1;
  end;
  if ev = 1 then free_next := free_next + 1; end;

  -- maintenance hold
  if ev = 3 then
    hold := true;
    mstate := MsPrea;
  end;

  ---------------------------------------------------------------------------
  -- queue
  ---------------------------------------------------------------------------
  -- dependencies on last cycle's issue clear now
  if pcol.valid & pcol.need != NdFill then
    for e: ent_t do
      if ent[e].st != EsFree & !isundefined(ent[e].dep) then
        if ent[e].dep = pcol.entry then undefine ent[e].dep; end;
      end;
    end;
  end;

  -- write data read out: the entry frees
  for e: ent_t do
    if ent[e].st = EsPicked then ent[e].st := EsFree; end;
  end;

  -- issue
  if ncol.valid then
    switch ncol.need
    case NdHostRd: ent[ncol.entry].st := EsFree;
    case NdWr: ent[ncol.entry].st := EsPicked;
    case NdFill: ent[ncol.entry].st := EsFillWait;
    end;
  end;

  -- fill burst back
  if ev >= 4 then
    ent[ev - 4 + NUM_RD].st := EsFull;
  end;

  -- merge that fills the mask before the fill read is picked
  if merge_e >= 0 & merge_full then
    if ent[merge_e].st = EsNeedFill then ent[merge_e].st := EsFull; end;
  end;

  -- free and renumber ages
  for e: ent_t do
    old_rank[e] := key(e);
  end;
  for e: ent_t do
    if ent[e].st = EsFree then
      undefine ent[e];
      ent[e].st := EsFree;
    else
      n := 0;
      for j: ent_t do
        if ent[j].st != EsFree & old_rank[j] < old_rank[e] then n := n + 1; end;
      end;
      ent[e].rank := n;
    end;
  end;

  -- ageing, oldest first
  if ev = 2 then
    oldest_unaged := -1;
    for e: ent_t do
      if ent[e].st != EsFree & !ent[e].aged then
        if oldest_unaged = -1 then
          oldest_unaged := e;
        elsif ent[e].rank < ent[oldest_unaged].rank then
          oldest_unaged := e;
        end;
      end;
    end;
    if oldest_unaged >= 0 then ent[oldest_unaged].aged := true; end;
  end;

  -- new entry, youngest
  if alloc then
    rank_new := valid_count();
    ent[alloc_e].st := alloc_st;
    ent[alloc_e].bank := addr_bank(a);
    ent[alloc_e].row := addr_row(a);
    ent[alloc_e].rank := rank_new;
    ent[alloc_e].aged := false;
    if alloc_dep >= 0 then ent[alloc_e].dep := alloc_dep; end;
  end;

  ---------------------------------------------------------------------------
  -- registers of the picker and the slots
  ---------------------------------------------------------------------------
  s1 := n_s1;
  s1b := n_s1b;
  pcol := ncol;
  undefine n_s1;
  undefine n_s1b;
  undefine ncol;
  if SLOT_LAG then slot_seen := slot_free; end;
  slot_free := free_next;
  mid := false;
end;
end;

invariant "slot count in range" slot_free <= NUM_SLOTS;
