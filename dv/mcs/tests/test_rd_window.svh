// Decoy bursts inside a read's window, and own bursts late in it

typedef enum {
  WindowDecoyFirst,
  WindowOwnFirst,
  WindowOwnOnly
} rd_window_kind_e;

// Cycles after the due cycle and first-beat phases; followers are reads
// sent right behind the victim
typedef struct {
  rd_window_kind_e kind;
  int              own_cycle;
  int              own_phase;
  int              decoy_cycle;
  int              decoy_phase;
  int              followers;
} rd_window_case_t;

function automatic void rd_window_cases(int slack, ref rd_window_case_t cases[$]);
  // Decoy first, the own burst right behind it, later, or on phase 3 of the last cycle
  for (int decoy = 0; decoy < slack; decoy++) begin
    for (int phase = 0; phase < NumPhases; phase++) begin
      for (int own = decoy + 1; own <= slack; own++)
        cases.push_back('{WindowDecoyFirst, own, phase, decoy, phase, 0});
      if (phase != NumPhases - 1)
        cases.push_back('{WindowDecoyFirst, slack, NumPhases - 1, decoy, phase, 0});
    end
  end

  // Reads in flight behind the victim, own burst first, then the decoy
  if (slack > 0) begin
    cases.push_back('{WindowDecoyFirst, slack, 0, 0, 0, 3});
    cases.push_back('{WindowOwnFirst, 0, 0, slack, 0, 0});
    cases.push_back('{WindowOwnFirst, 0, 3, slack, 3, 0});
  end

  // Controls: the own burst alone
  cases.push_back('{WindowOwnOnly, slack, 3, -1, 0, 0});
  cases.push_back('{WindowOwnOnly, slack, 1, -1, 0, 0});
  if (slack > 0) cases.push_back('{WindowOwnOnly, 0, 3, -1, 0, 0});
  if (slack > 1) cases.push_back('{WindowOwnOnly, slack - 1, 2, -1, 0, 0});
endfunction

// What the PHY did in a case, in the terms of the failure message
function automatic string rd_window_stimulus(rd_window_case_t w, int slack, addr_t victim,
                                             id_t id, longint issue, longint due, addr_t decoy);
  string own = $sformatf("its own burst from cycle %0d phase %0d", due + w.own_cycle, w.own_phase);
  string other = $sformatf("a burst of %07h from cycle %0d phase %0d", decoy, due + w.decoy_cycle,
                           w.decoy_phase);
  string bursts;
  case (w.kind)
    WindowDecoyFirst: bursts = {other, ", then ", own};
    WindowOwnFirst: bursts = {own, ", then ", other};
    default: bursts = {own, " alone"};
  endcase
  return $sformatf("RD_SLACK %0d: read of %07h (id %0d), RD in cycle %0d, due in cycle %0d, window %0d to %0d; %s",
                   slack, victim, id, issue, due, due, due + slack, bursts);
endfunction

function automatic string rd_window_seen(rsp_rec_t r, addr_t near);
  logic [31:0] beat = beat_of(r.data, 0);
  return $sformatf("seen %s in cycle %0d with beat 0 %h (data of %07h)", r.status.name(), r.cycle,
                   beat, {near[AddrW-1:24], beat[31:8]});
endfunction

task automatic rd_window_case(int number, rd_window_case_t w, addr_t pool[$], data_t pool_data[$],
                              int slack, ref int timeouts);
  int       victim = number % pool.size();
  int       decoy = (victim + 5) % pool.size();
  int       picks[$];
  id_t      ids[$];
  rsp_rec_t rsps[$];
  int       mark_rsp = rsp_log.size();
  int       mark_cmd = cmd_mark();
  int       index;
  int       faults = phy_window_count();
  longint   errors_before;
  longint   errors;
  longint   issue;
  longint   due;
  longint   start;
  addr_t    hit;
  int       hit_index = -1;
  int       answers = 0;
  string    stimulus;
  string    followers = "";
  bit       spurious = w.kind != WindowOwnOnly;
  bit       set;
  logic [31:0] v;

  for (int f = 0; f <= w.followers; f++) picks.push_back((victim + f) % pool.size());
  reg_write(RegIrqStatus, (32'd1 << IrqRdTimeout) | (32'd1 << IrqRdSpurious));
  read_counter(RegRdTimeouts, errors_before);
  models_allow_timeout(spurious);
  phy_window_next_read(w.own_cycle, w.own_phase, pool[decoy], spurious ? w.decoy_cycle : -1,
                       w.decoy_phase);
  foreach (picks[i]) begin
    ids.push_back(next_id());
    send_read(pool[picks[i]], ids[i]);
  end

  foreach (ids[i]) begin
    rsp_rec_t r;
    bit       found;
    wait_rsp(ids[i], mark_rsp, 5000, r, found);
    if (!found) begin
      tb_fail($sformatf("case %0d: read of %07h (id %0d) not answered in 5000 cycles", number,
                        pool[picks[i]], ids[i]));
      return;
    end
    rsps.push_back(r);
  end
  if (phy_window_count() != faults + 1) begin
    tb_fail($sformatf("case %0d: no RD took the planned bursts", number));
    return;
  end
  phy_window_fault(faults, issue, hit, due);
  foreach (picks[i]) if (pool[picks[i]] == hit) hit_index = i;
  if (hit_index < 0) begin
    tb_fail($sformatf("case %0d: the planned bursts went to the RD of %07h, which the case did not read",
                      number, hit));
    return;
  end
  index = find_col(hit, 1'b0, mark_cmd);
  if (index < 0 || cmd_log[index].cycle != issue) begin
    tb_fail($sformatf("case %0d: the PHY model saw the RD of %07h in cycle %0d, the monitor in cycle %0d",
                      number, hit, issue, index < 0 ? -1 : cmd_log[index].cycle));
  end
  stimulus = rd_window_stimulus(w, slack, hit, ids[hit_index], issue, due, pool[decoy]);

  // The victim's answer
  begin
    rsp_rec_t r = rsps[hit_index];
    bit own = r.status == RspOkay && r.data === pool_data[picks[hit_index]];
    bit lost = r.status == RspTimeout && r.data === '0;
    if (lost) timeouts++;
    if (spurious && !lost) tb_fail({stimulus, "; expected RspTimeout, ", rd_window_seen(r, hit)});
    if (!spurious && !own) tb_fail({stimulus, "; expected RspOkay with its own data, ", rd_window_seen(r, hit)});
  end

  // Followers: own data or time-out
  foreach (rsps[i]) begin
    if (i == hit_index) continue;
    followers = {followers, followers == "" ? "; reads behind it " : ", ", rsps[i].status.name()};
    if (!(rsps[i].status == RspTimeout && rsps[i].data === '0) &&
        !(rsps[i].status == RspOkay && rsps[i].data === pool_data[picks[i]])) begin
      tb_fail($sformatf("%s; read of %07h (id %0d) behind it expected its own data or RspTimeout, %s",
                        stimulus, pool[picks[i]], ids[i], rd_window_seen(rsps[i], pool[picks[i]])));
    end
  end
  tb_note({stimulus, "; answered ", rsps[hit_index].status.name(), followers});

  // The read path recovers
  while (cycles < due + slack + 8) wait_cycles(1);
  start = cycles;
  do reg_read(RegStatus, v); while (v[cpt_mcs_regmap_pkg::StatusResync] && cycles - start < 2000);
  if (v[cpt_mcs_regmap_pkg::StatusResync]) tb_fail({stimulus, "; STATUS.RESYNC stuck"});

  // Exactly one answer each, one read path error for a decoy
  for (int i = mark_rsp; i < rsp_log.size(); i++) foreach (ids[k]) if (rsp_log[i].id == ids[k]) answers++;
  if (answers != ids.size()) tb_fail($sformatf("%s; %0d answers to %0d reads", stimulus, answers, ids.size()));
  read_counter(RegRdTimeouts, errors);
  if (errors != errors_before + longint'(spurious)) begin
    tb_fail($sformatf("%s; RD_TIMEOUTS went from %0d to %0d, expected %0d", stimulus, errors_before,
                      errors, errors_before + longint'(spurious)));
  end
  irq_bit(IrqRdSpurious, set);
  if (set != spurious) tb_fail($sformatf("%s; IRQ_STATUS.RD_SPURIOUS is %b, expected %b", stimulus, set, spurious));
  irq_bit(IrqRdTimeout, set);
  if (set) tb_fail({stimulus, "; IRQ_STATUS.RD_TIMEOUT is set, but no burst was lost"});
  wait_cycles(2);
  if (irq !== spurious) tb_fail($sformatf("%s; irq_o is %b with RD_SPURIOUS enabled", stimulus, irq));

  // Reads resume with their own data
  models_allow_timeout(1'b0);
  picks.push_back(decoy);
  mark_rsp = rsp_log.size();
  ids.delete();
  foreach (picks[i]) begin
    ids.push_back(next_id());
    send_read(pool[picks[i]], ids[i]);
  end
  foreach (picks[i]) begin
    expect_read(ids[i], mark_rsp, RspOkay, pool_data[picks[i]], 1'b1,
                $sformatf("%s; read of %07h after the recovery", stimulus, pool[picks[i]]));
  end
  wait_quiet(20000);
endtask

task automatic test_rd_window();
  int unsigned     slack = 1;
  int unsigned     latency = 16;
  int unsigned     rden = 0;
  int unsigned     timeout = 0;
  int unsigned     offset = 0;
  tb_cfg_t         c = reset_cfg();
  addr_t           base = addr_t'($urandom_range(1, 16'hFFFF)) << 11;
  addr_t           pool[$];
  data_t           pool_data[$];
  rd_window_case_t cases[$];
  int              timeouts = 0;
  int              decoy_cases = 0;
  longint          errors;
  logic [31:0]     v;

  void'($value$plusargs("RD_SLACK=%d", slack));
  void'($value$plusargs("RD_LATENCY=%d", latency));
  void'($value$plusargs("RDEN_DELAY=%d", rden));
  void'($value$plusargs("RD_TIMEOUT=%d", timeout));
  void'($value$plusargs("RD_PHASE_OFFSET=%d", offset));
  if (rden == 0) rden = latency - 1;
  if (timeout == 0) timeout = latency + slack + 4;
  if (slack > 7 || latency < 8 || latency > 31 || rden > latency || timeout < latency + slack + 4 ||
      timeout > 255 || offset >= NumPhases) begin
    tb_fail($sformatf("RD_SLACK %0d, RD_LATENCY %0d, RDEN_DELAY %0d, RD_TIMEOUT %0d, RD_PHASE_OFFSET %0d out of range",
                      slack, latency, rden, timeout, offset));
    return;
  end

  // DFI timing, programmed before the DRAM is brought up
  c.rd_slack = slack;
  c.rd_latency = latency;
  c.rden_delay = rden;
  c.rd_timeout = timeout;
  u_phy.rd_slack = int'(slack);
  u_phy.rd_latency = int'(latency);
  u_phy.rden_delay = int'(rden);
  models_rd_phase_offset(offset);
  reg_write(RegDfiTiming, {5'b0, 3'(slack), 2'b0, 6'(latency), 3'b0, 5'(rden), 3'b0,
                           5'(c.wr_delay)});
  bring_up_cfg(CtrlReset, c);
  reg_write(RegIrqEnable, (32'd1 << IrqRdTimeout) | (32'd1 << IrqRdSpurious));
  tb_note($sformatf("RD_SLACK %0d, RD_LATENCY %0d, RDEN_DELAY %0d, RD_TIMEOUT %0d, read data on phase %0d",
                    slack, latency, rden, timeout, offset));

  // One burst in every bank of one row, each with its own data
  for (int bank = 0; bank < NumBanks; bank++) begin
    addr_t a = base | addr_t'({bank[3:0], 7'($urandom_range(0, 127))});
    data_t d;
    logic [7:0] version = 8'($urandom);
    for (int b = 0; b < BurstBeats; b++) d[32*b+:32] = signature_beat(a, version);
    pool.push_back(a);
    pool_data.push_back(d);
    send_write(a, d, '1, next_id());
  end
  wait_quiet(20000);
  foreach (pool[i]) send_read(pool[i], next_id());
  wait_quiet(20000);
  read_counter(RegRdTimeouts, errors);
  if (errors != 0) tb_fail($sformatf("RD_TIMEOUTS %0d before any fault", errors));

  // A read answered with another address's data must not pass the reference
  // model, so every address must have exactly one outcome there
  foreach (pool[i]) begin
    data_t       d;
    rsp_status_e s;
    if (!models_predict(pool[i], d, s) || s != RspOkay || d !== pool_data[i])
      tb_fail($sformatf("the reference model does not hold the data of %07h alone", pool[i]));
  end

  rd_window_cases(int'(slack), cases);
  foreach (cases[k]) begin
    if (cases[k].kind == WindowDecoyFirst) decoy_cases++;
    rd_window_case(k, cases[k], pool, pool_data, int'(slack), timeouts);
  end

  if (n_rsp_seen != n_rd_accepted || n_ack_seen != n_wr_accepted) begin
    tb_fail($sformatf("%0d reads and %0d writes accepted, %0d responses and %0d acknowledges",
                      n_rd_accepted, n_wr_accepted, n_rsp_seen, n_ack_seen));
  end
  reg_read(RegStatus, v);
  if (v[cpt_mcs_regmap_pkg::StatusResync]) tb_fail("STATUS.RESYNC still set at the end");
  read_counter(RegRdTimeouts, errors);
  tb_note($sformatf("%0d cases, %0d with a decoy first; %0d victims answered RspTimeout; RD_TIMEOUTS %0d",
                    cases.size(), decoy_cases, timeouts, errors));
endtask
