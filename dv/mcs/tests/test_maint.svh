// Refresh, PHY windows, urgency, scrubbing and the firmware queue

// Refresh credit samples taken by a background process
int credit_min = 0;
int credit_max = 0;
bit credit_stop = 1'b0;

task automatic sample_credit(int unsigned period);
  credit_min = 100;
  credit_max = -100;
  while (!credit_stop) begin
    int credit;
    read_credit(credit);
    if (credit < credit_min) credit_min = credit;
    if (credit > credit_max) credit_max = credit;
    if (credit < -8 || credit > 9) tb_fail($sformatf("refresh credit %0d outside -8 to 9", credit));
    wait_cycles(period);
  end
endtask

// Refreshes issued equal ticks minus the change of the credit, between two snapshots
function automatic void check_refresh_balance(longint ticks0, longint count0, int credit0,
                                              longint ticks1, longint count1, int credit1,
                                              string what);
  longint expected = (ticks1 - ticks0) - (credit1 - credit0);
  if (count1 - count0 != expected) begin
    tb_fail($sformatf("%s: %0d refreshes for %0d ticks and credit %0d to %0d (expected %0d)", what,
                      count1 - count0, ticks1 - ticks0, credit0, credit1, expected));
  end
endfunction

function automatic tb_cfg_t short_refi_cfg(int unsigned refi);
  tb_cfg_t c = reset_cfg();
  c.t_refi = refi;
  return c;
endfunction

// REF commands on the DFI against REF_COUNT plus firmware refreshes, read
// where no refresh is due
task automatic check_ref_commands(longint firmware_refs, string what);
  longint count;
  longint count_again;
  longint seen;
  for (int attempt = 0; attempt < 10; attempt++) begin
    read_counter(RegRefCount, count);
    seen = mon_count[MonRef];
    wait_cycles(4);
    read_counter(RegRefCount, count_again);
    if (count == count_again && seen == mon_count[MonRef]) break;
  end
  if (seen != count + firmware_refs) begin
    tb_fail($sformatf("%s: %0d REF commands, REF_COUNT %0d and %0d from firmware", what, seen, count,
                      firmware_refs));
  end
endtask

// Idle: owed refreshes paid and eight pulled in, one refresh a tick after that
task automatic test_ref_idle();
  longint ticks0;
  longint count0;
  longint ticks1;
  longint count1;
  int     credit0;
  int     credit1;
  longint start;
  int unsigned refi = 400;

  bring_up_cfg(CtrlReset, short_refi_cfg(refi));
  refresh_snapshot(ticks0, count0, credit0);
  start = cycles;
  credit_stop = 1'b0;
  fork
    sample_credit(37);
  join_none
  wait_cycles(60 * refi);
  credit_stop = 1'b1;
  wait fork;
  refresh_snapshot(ticks1, count1, credit1);
  check_refresh_balance(ticks0, count0, credit0, ticks1, count1, credit1, "idle");
  if (ticks1 - ticks0 < (cycles - start) / refi - 1 || ticks1 - ticks0 > (cycles - start) / refi + 1) begin
    tb_fail($sformatf("%0d ticks in %0d cycles with T_REFI %0d", ticks1 - ticks0, cycles - start, refi));
  end
  if (credit_min != -8) tb_fail($sformatf("idle credit reached %0d, not -8", credit_min));
  if (credit_max > 0) tb_fail($sformatf("idle credit rose to %0d", credit_max));
  if (credit1 > -7) tb_fail($sformatf("idle credit %0d at the end", credit1));
  check_ref_commands(0, "idle");
  expect_irq(IrqRefreshLate, 1'b0, "idle");
endtask

// Under load: refreshes wait for REF_URGENT, the books still balance
task automatic test_ref_load();
  longint   ticks0;
  longint   count0;
  longint   ticks1;
  longint   count1;
  int       credit0;
  int       credit1;
  traffic_t t = traffic_defaults();
  int unsigned refi = 400;

  bring_up_cfg(CtrlReset, short_refi_cfg(refi));
  refresh_snapshot(ticks0, count0, credit0);
  credit_stop = 1'b0;
  fork
    sample_credit(41);
  join_none
  t.requests = 16000;
  t.read_pct = 60;
  t.partial_pct = 20;
  t.span = 64'h0100_0000;
  run_traffic(t);
  wait_quiet(400000);
  credit_stop = 1'b1;
  wait fork;
  refresh_snapshot(ticks1, count1, credit1);
  check_refresh_balance(ticks0, count0, credit0, ticks1, count1, credit1, "under load");
  tb_note($sformatf("credit from %0d to %0d under load, %0d ticks", credit_min, credit_max, ticks1 - ticks0));
  if (credit_max > int'(cfg.ref_urgent) + 1) begin
    tb_fail($sformatf("credit reached %0d with REF_URGENT %0d", credit_max, cfg.ref_urgent));
  end
  if (credit_max < 1) tb_fail("the load never let a refresh be owed");
  check_ref_commands(0, "under load");
  expect_irq(IrqRefreshLate, 1'b0, "under load");
  expect_reg(RegRefLateCount, 32'h0, '1, "REF_LATE_COUNT under load");
endtask

// M1: training windows (type 3) with refreshes on the PHY side
task automatic test_m1_training_window();
  int unsigned refi = 400;
  longint      ticks_a;
  longint      ticks_b;
  int          credit;
  int          mark_cmd;
  longint      start;
  traffic_t    t = traffic_defaults();

  bring_up_cfg(CtrlReset, short_refi_cfg(refi));
  models_phy_refresh(1'b1);

  for (int pass = 0; pass < 2; pass++) begin
    bit loaded = (pass == 1);
    if (loaded) begin
      // Load until refreshes are owed
      t.requests = 100000;
      t.read_pct = 70;
      t.span = 64'h0100_0000;
      fork
        run_traffic(t);
      join_none
      start = cycles;
      do begin
        wait_cycles(50);
        read_credit(credit);
      end while (credit < 2 && cycles - start < 20 * refi);
      if (credit < 2) tb_fail($sformatf("credit %0d under load", credit));
    end else begin
      wait_cycles(12 * refi);
    end

    // A long training window: acknowledged with nothing owed, ticks frozen
    start = cycles;
    fork
      phy_window(1'b1, 3, 25 * refi);
    join_none
    while (phymstr_ack !== 1'b1 && cycles - start < 10 * refi) wait_cycles(1);
    if (phymstr_ack !== 1'b1) begin
      tb_fail("training window never acknowledged");
    end else begin
      read_credit(credit);
      if (credit > 0) tb_fail($sformatf("training window acknowledged with %0d refreshes owed", credit));
      read_counter(RegRefTicks, ticks_a);
      wait_cycles(20 * refi);
      read_counter(RegRefTicks, ticks_b);
      if (ticks_b != ticks_a) tb_fail($sformatf("%0d ticks inside a training window", ticks_b - ticks_a));
    end
    while (phymstr_ack === 1'b1) wait_cycles(1);

    // No burst of paybacks after it
    mark_cmd = cmd_mark();
    wait_cycles(2 * refi);
    if (count_cmd(MonRef, mark_cmd) > (loaded ? 2 : 3)) begin
      tb_fail($sformatf("%0d refreshes in the two tREFI after a training window", count_cmd(MonRef, mark_cmd)));
    end
    if (loaded) begin
      traffic_stop = 1'b1;
      wait fork;
      traffic_stop = 1'b0;
      wait_quiet(200000);
    end
    expect_irq(IrqRefreshLate, 1'b0, "after a training window");
  end

  // Any other window type lets the ticks go on. With +SETTLE the idle
  // pull-in finishes first, so the window starts from eight pulled in.
  if ($test$plusargs("SETTLE")) begin
    start = cycles;
    do begin
      wait_cycles(refi / 2);
      read_credit(credit);
    end while (credit > -8 && cycles - start < 30 * refi);
  end
  read_counter(RegRefTicks, ticks_a);
  phy_window(1'b1, 1, 6 * refi);
  read_counter(RegRefTicks, ticks_b);
  if (ticks_b - ticks_a < 5) tb_fail($sformatf("%0d ticks across a tracking window of 6 tREFI", ticks_b - ticks_a));
  models_phy_refresh(1'b0);
  wait_quiet(100000);
endtask

// A non-training window held past eight owed refreshes: REFRESH_LATE, the
// credit stops at 9, and the owed refreshes are paid afterwards
task automatic test_ref_late_window();
  int unsigned refi = 400;
  longint      ticks0;
  longint      count0;
  longint      ticks1;
  longint      count1;
  int          credit0;
  int          credit1;
  int          credit;
  longint      late;
  longint      start;

  bring_up_cfg(CtrlReset, short_refi_cfg(refi));
  wait_cycles(12 * refi);
  refresh_snapshot(ticks0, count0, credit0);

  // The rank model's refresh interval check would flag this gap; it is the
  // case under test, so that check is off for the window
  models_refresh_check(1'b0);
  fork
    phy_window(1'b1, 0, (8 + 9 + 4) * refi);
  join_none
  start = cycles;
  while (phymstr_ack !== 1'b1 && cycles - start < 2000) wait_cycles(1);
  wait_cycles((8 + 9 + 3) * refi);
  read_credit(credit);
  if (credit != 9) tb_fail($sformatf("credit %0d after more ticks than eight owed allow", credit));
  wait fork;
  expect_irq(IrqRefreshLate, 1'b1, "after the long window");
  read_counter(RegRefLateCount, late);
  if (late < 1) tb_fail("REF_LATE_COUNT 0 after a late refresh");
  tb_note($sformatf("REF_LATE_COUNT %0d", late));

  // Owed refreshes paid, then the idle pull-in again. Each refresh takes
  // T_RP and T_RFC, so seventeen take several tREFI.
  start = cycles;
  do begin
    wait_cycles(refi / 2);
    read_credit(credit);
  end while (credit > -7 && cycles - start < 20 * refi);
  if (credit > -7) tb_fail($sformatf("credit %0d %0d cycles after the window", credit, cycles - start));
  tb_note($sformatf("credit back to %0d %0d cycles after the window", credit, cycles - start));
  models_refresh_check(1'b1);
  refresh_snapshot(ticks1, count1, credit1);
  // Ticks that find the credit at 9 raise it no further, so the books do not
  // balance across this window; the figures are printed, not checked
  tb_note($sformatf("%0d refreshes for %0d ticks across the window, credit %0d to %0d",
                    count1 - count0, ticks1 - ticks0, credit0, credit1));
  check_ref_commands(0, "after a late window");
endtask

// WIN_LIMIT: raised once per window, the acknowledge stays until the request falls
task automatic test_win_limit();
  int unsigned limit = 1000;
  tb_cfg_t     c = reset_cfg();
  longint      irq_rise;
  longint      windows_before;

  c.win_limit = limit;
  bring_up_cfg(CtrlReset, c);
  reg_write(RegIrqEnable, 32'd1 << IrqWinLimit);
  read_counter(RegWindows, windows_before);
  for (int pass = 0; pass < 3; pass++) begin
    bit     mstr = (pass != 1);
    longint start = cycles;
    fork
      phy_window(mstr, 1, (pass == 2) ? limit / 2 : 3 * limit);
    join_none
    while ((mstr ? phymstr_ack : phyupd_ack) !== 1'b1 && cycles - start < 2000) wait_cycles(1);
    start = cycles;
    irq_rise = -1;
    while ((mstr ? phymstr_ack : phyupd_ack) === 1'b1) begin
      if (irq === 1'b1 && irq_rise < 0) begin
        irq_rise = cycles - start;
        reg_write(RegIrqStatus, 32'd1 << IrqWinLimit);
      end
      wait_cycles(1);
    end
    wait fork;
    if (pass == 2) begin
      if (irq_rise >= 0) tb_fail("WIN_LIMIT for a window shorter than the limit");
    end else begin
      if (irq_rise < 0) tb_fail("no WIN_LIMIT for a window past the limit");
      else if (irq_rise < limit || irq_rise > limit + 4) begin
        tb_fail($sformatf("WIN_LIMIT raised %0d cycles into the window, limit %0d", irq_rise, limit));
      end
      expect_irq(IrqWinLimit, 1'b0, "raised only once per window");
    end
  end
  expect_reg(RegWindows, 32'(windows_before + 3), '1, "WINDOWS");
  reg_write(RegIrqEnable, 32'd0);
endtask

// Windows of both kinds meeting host traffic, refresh urgency and each other
task automatic test_win_traffic();
  tb_cfg_t  c = short_refi_cfg(500);
  traffic_t t = traffic_defaults();
  longint   windows_before;
  int       urgent_hits = 0;

  c.ref_urgent = 2;
  bring_up_cfg(CtrlReset, c);
  read_counter(RegWindows, windows_before);
  windows_acked = 0;
  t.requests = 12000;
  t.read_pct = 60;
  t.partial_pct = 20;
  t.span = 64'h0010_0000;
  t.idle_pct = 3;
  t.idle_max = 100;
  models_phy_refresh(1'b1);
  fork
    run_traffic(t);
    begin
      for (int w = 0; w < 40; w++) begin
        wait_cycles($urandom_range(100, 1200));
        case ($urandom_range(0, 3))
          0: phy_window(1'b1, $urandom_range(0, 3), $urandom_range(20, 300));
          1: phy_window(1'b0, 0, $urandom_range(20, 200));
          // Both at once: PHY-master first, then the update
          default: begin
            fork
              phy_window(1'b1, $urandom_range(0, 2), $urandom_range(20, 100));
              phy_window(1'b0, 0, $urandom_range(20, 100));
            join
          end
        endcase
      end
    end
    // At every PHY-master acknowledge, no urgent refresh is left
    begin
      longint seen = -1;
      while (n_accepted < t.requests) begin
        if (phymstr_ack === 1'b1 && mstr_ack_rise_cycle != seen) begin
          int credit;
          seen = mstr_ack_rise_cycle;
          read_credit(credit);
          if (credit > int'(c.ref_urgent)) begin
            tb_fail($sformatf("PHY-master window acknowledged with %0d refreshes owed", credit));
          end
          urgent_hits++;
        end
        wait_cycles(1);
      end
    end
  join
  wait_quiet(200000);
  models_phy_refresh(1'b0);
  expect_reg(RegWindows, 32'(windows_before + windows_acked), '1, "WINDOWS");
  tb_note($sformatf("%0d windows, %0d PHY-master acknowledges checked, simultaneous order %0d",
                    windows_acked, urgent_hits, both_pending_first));
  if (both_pending_first == 0) tb_fail("the two kinds of request never met");
endtask

// S2: misses of other rows behind a row-hit stream in one bank
task automatic test_s2_urgent();
  int unsigned misses = 2;
  logic [3:0]  bank = 4'($urandom_range(0, 15));
  logic [16:0] hit_row = 17'($urandom_range(0, 60000));
  id_t         miss_id[$];
  addr_t       miss_addr[$];
  bit          miss_write[$];
  longint      worst = 0;

  void'($value$plusargs("MISSES=%d", misses));
  bring_up(CtrlReset);

  // The stream, with the misses together in the middle of it
  for (int i = 0; i < 4000; i++) begin
    if (i == 800) begin
      for (int m = 0; m < misses; m++) begin
        addr_t a = unmap_addr(bank, hit_row + 17'(5 * (m + 1)), 7'($urandom_range(0, 127)));
        id_t   id = next_id();
        bit    write = (misses >= 4 && m == 2);
        miss_id.push_back(id);
        miss_addr.push_back(a);
        miss_write.push_back(write);
        if (write) send_write(a, random_data(), '1, id);
        else send_read(a, id);
      end
    end
    host_read(unmap_addr(bank, hit_row, 7'(i % 128)));
  end
  wait_quiet(400000);

  foreach (miss_id[m]) begin
    longint accepted = -1;
    int     issued = -1;
    foreach (acc_log[i]) begin
      if (acc_log[i].id == miss_id[m] && acc_log[i].addr == miss_addr[m] &&
          acc_log[i].write == miss_write[m]) begin
        accepted = acc_log[i].cycle;
      end
    end
    foreach (cmd_log[i]) begin
      if (issued < 0 && cmd_log[i].cycle > accepted &&
          cmd_log[i].cmd == (miss_write[m] ? MonWr : MonRd)) begin
        tb_dram_t d = map_addr(miss_addr[m]);
        if (cmd_log[i].bank == d.bank && cmd_log[i].row == d.row && cmd_log[i].col == d.col) issued = i;
      end
    end
    if (accepted < 0 || issued < 0) begin
      tb_fail($sformatf("miss %0d: accepted %0d, issued %0d", m, accepted, issued));
    end else begin
      longint wait_time = cmd_log[issued].cycle - accepted;
      tb_note($sformatf("miss %0d (%s) issued %0d cycles after acceptance", m,
                        miss_write[m] ? "write" : "read", wait_time));
      if (wait_time > worst) worst = wait_time;
    end
  end
  figure($sformatf("s2_miss_issue_cycles_max_%0d_misses", misses), worst, cfg.age_limit + 64, 1'b0);
endtask

// Scrubs meeting host reads and writes of their addresses, write-back of
// corrected bursts, SCRUB_ON_CE and a walk across the capacity
task automatic test_scrub_meet();
  addr_t    base = addr_t'($urandom_range(0, 32'h07F0_0000));
  traffic_t t = traffic_defaults();
  longint   scrubs;

  bring_up(CtrlReset | (32'd1 << CtrlScrubEn));
  reg_write(RegScrubStart, 32'(base));
  reg_write(RegScrubEnd, 32'(base + 15));
  reg_write(RegScrubInterval, 32'd16);
  bp_stop = 1'b0;
  fork
    backpressure(500, 1'b0);
  join_none
  t.requests = 5000;
  t.read_pct = 40;
  t.partial_pct = 40;
  t.base = base;
  t.span = 16;
  t.idle_pct = 10;
  t.idle_max = 30;
  run_traffic(t);
  bp_stop = 1'b1;
  wait fork;
  expect_irq(IrqScrubPass, 1'b1, "after the walk wrapped");

  // The walk keeps the block busy, so it stops before the block can go idle
  set_ctrl(ctrl_now & ~(32'd1 << CtrlScrubEn));
  wait_quiet(200000);
  read_counter(RegScrubs, scrubs);
  if (scrubs == 0) tb_fail("no scrub entry made");
  tb_note($sformatf("%0d scrub entries", scrubs));

  // A corrected burst is written back clean. The reference model is not
  // told of this flip: the address is not read before it is clean again.
  begin
    addr_t            a = base + 3;
    logic [7:0][39:0] beats_before;
    logic [7:0][39:0] beats_after;
    bit               written;
    int               index;
    int               mark_cmd = cmd_mark();
    peek(a, beats_before, written);
    if (!written) tb_fail($sformatf("%h was never written in the rank model", a));
    u_phy.flip(a, 5, 40'd1 << 11);
    reg_write(RegScrubStart, 32'(a));
    reg_write(RegScrubEnd, 32'(a));
    set_ctrl(ctrl_now | (32'd1 << CtrlScrubEn));
    wait_col(a, 1'b1, mark_cmd, 5000, index);
    set_ctrl(ctrl_now & ~(32'd1 << CtrlScrubEn));
    if (index < 0) tb_fail("corrected burst not written back by the scrub");
    wait_quiet(10000);
    peek(a, beats_after, written);
    if (!written) tb_fail($sformatf("%h was never written in the rank model", a));
    if (beats_after !== beats_before) tb_fail($sformatf("scrubbed burst %h differs from the burst before the flip", a));
    expect_reg(RegCeLastAddr, 32'(a), '1, "CE_LAST_ADDR of the scrubbed burst");
  end

  // SCRUB_ON_CE: a host read with a corrected error asks for a scrub of its
  // address, offered at the next interval ahead of the walk. The walk stays
  // on one clean address meanwhile.
  reg_write(RegScrubStart, 32'(base + 200));
  reg_write(RegScrubEnd, 32'(base + 200));
  reg_write(RegScrubInterval, 32'd64);
  set_ctrl(ctrl_now | (32'd1 << CtrlScrubEn) | (32'd1 << CtrlScrubOnCe));
  begin
    addr_t            b = base + 5;
    logic [7:0][39:0] beats_before;
    logic [7:0][39:0] beats_after;
    bit               written;
    int               index;
    int               mark_cmd = cmd_mark();
    peek(b, beats_before, written);
    if (!written) tb_fail($sformatf("%h was never written in the rank model", b));
    flip_both(b, 2, 40'd1 << 33);
    host_read(b);
    wait_col(b, 1'b1, mark_cmd, 5000, index);
    if (index < 0) tb_fail("SCRUB_ON_CE did not write the corrected burst back");
    wait_quiet(10000);
    peek(b, beats_after, written);
    if (!written) tb_fail($sformatf("%h was never written in the rank model", b));
    if (beats_after !== beats_before) tb_fail("burst after SCRUB_ON_CE differs from the burst before the flip");
    // A full write makes the address plain again for the reference model
    host_write(b, random_data(), '1);
    host_read(b);
    wait_quiet(10000);
  end
  set_ctrl(ctrl_now & ~((32'd1 << CtrlScrubEn) | (32'd1 << CtrlScrubOnCe)));
  wait_quiet(10000);

  // A walk that crosses the capacity: addresses above it are dropped
  set_ctrl(ctrl_now & ~(32'd1 << CtrlRows128k));
  reg_write(RegScrubStart, 32'h07FF_FFF8);
  reg_write(RegScrubEnd, 32'h0800_0007);
  reg_write(RegScrubInterval, 32'd16);
  reg_write(RegIrqStatus, 32'd1 << IrqScrubPass);
  begin
    int mark_cmd = cmd_mark();
    set_ctrl(ctrl_now | (32'd1 << CtrlScrubEn));
    wait_cycles(16 * 16 * 3);
    set_ctrl(ctrl_now & ~(32'd1 << CtrlScrubEn));
    wait_quiet(10000);
    for (int i = mark_cmd; i < cmd_log.size(); i++) begin
      if (cmd_log[i].cmd == MonAct && cmd_log[i].row[16]) tb_fail("activate of a row above the capacity");
    end
    if (count_cmd(MonRd, mark_cmd) == 0) tb_fail("no scrub read below the capacity");
    expect_irq(IrqScrubPass, 1'b1, "after a walk across the capacity");
  end
endtask

// Firmware queue entries while traffic runs
task automatic test_fwq_traffic();
  traffic_t t = traffic_defaults();
  longint   fw_refs = 0;
  longint   ticks0;
  longint   count0;
  longint   ticks1;
  longint   count1;
  int       credit0;
  int       credit1;

  bring_up(CtrlReset);
  reg_write(RegIrqStatus, 32'd1 << IrqCmdqDone);
  refresh_snapshot(ticks0, count0, credit0);
  t.requests = 6000;
  t.read_pct = 60;
  t.partial_pct = 20;
  t.span = 64'h0010_0000;
  fork
    run_traffic(t);
    begin
      for (int i = 0; i < 16; i++) begin
        wait_cycles($urandom_range(50, 500));
        case ($urandom_range(0, 6))
          0, 1: begin
            fw_push(FwRef, 3'd0, 24'd0);
            fw_refs++;
          end
          2: fw_push(FwMrs, InitMr[1], 24'(InitMrValue[1]));
          3: fw_push(FwZqcl, 3'd0, 24'd0);
          4: fw_push(FwPrea, 3'd0, 24'd0);
          5: fw_push(FwWait, 3'd0, 24'd50);
          default: fw_push(FwNop, 3'd0, 24'd0);
        endcase
      end
    end
  join
  fw_wait_done(20000);
  wait_quiet(200000);
  expect_irq(IrqCmdqDone, 1'b1, "after the entries ran");
  refresh_snapshot(ticks1, count1, credit1);
  check_refresh_balance(ticks0, count0, credit0, ticks1, count1, credit1, "with firmware refreshes");
  check_ref_commands(fw_refs, "with firmware refreshes");
endtask
