// PHY windows entered at chosen refresh credits

// Poll STATUS until the credit reads target; 0 at the bound
task automatic wait_credit(int target, longint bound, output bit reached);
  int     credit;
  longint start = cycles;
  reached = 1'b0;
  do begin
    read_credit(credit);
    if (credit == target) begin
      reached = 1'b1;
      return;
    end
  end while (cycles - start < bound);
  tb_fail($sformatf("credit %0d, never %0d within %0d cycles", credit, target, bound));
endtask

// The rank's count against the credit. Both tick together, so the rank owes
// what the credit says, or after a training window may hold one more in
// advance. The credit is read on both sides of the rank's count and the pair
// is taken again if a tick fell between.
task automatic check_books(string what, bit one_ahead, output int credit, output int owed);
  int credit_again;
  for (int attempt = 0; attempt < 8; attempt++) begin
    read_credit(credit);
    owed = models_rank_owed();
    read_credit(credit_again);
    if (credit == credit_again) break;
  end
  tb_note($sformatf("%s: credit %0d, rank owes %0d", what, credit, owed));
  if (owed > credit) tb_fail($sformatf("%s: rank owes %0d with the credit at %0d", what, owed, credit));
  if (owed < credit - (one_ahead ? 1 : 0)) begin
    tb_fail($sformatf("%s: rank holds %0d more in advance than the credit shows", what, credit - owed));
  end
endtask

// One window (+WIN=train, track or update) requested at one credit
// (+CREDIT=-8, -7, 0, urgent or 8). A window of the other kind holds the bus
// while the ticks raise the credit from the idle -8 to the target, and the
// window under test is requested before that one ends. A further update
// window then holds the credit at 8, the most the block may owe, so that a
// rank whose count has drifted from the credit reaches nine owed there.
task automatic test_win_credit();
  int unsigned refi = 400;
  tb_cfg_t     c = short_refi_cfg(refi);
  string       window = "train";
  string       level = "-8";
  bit          mstr;
  int          kind;
  int          target;
  int          hold;
  bit          reached;
  bit          granted;
  longint      ticks0;
  longint      count0;
  longint      ticks1;
  longint      count1;
  int          credit0;
  int          credit1;
  int          credit;
  int          owed;
  int          owed_before;
  int          credit_before;
  longint      ticks_at_ack;
  longint      ticks_at_end;
  longint      late;
  longint      start;
  int          mark_cmd;
  int          refs_before_ack;
  int          entry;
  bit          training;
  traffic_t    t = traffic_defaults();

  void'($value$plusargs("WIN=%s", window));
  void'($value$plusargs("CREDIT=%s", level));
  case (window)
    "train": {mstr, kind, hold} = {1'b1, 32'd3, 32'(5 * refi / 2)};
    "track": {mstr, kind, hold} = {1'b1, 32'd1, 32'(3 * refi / 2)};
    "update": {mstr, kind, hold} = {1'b0, 32'd0, 32'(3 * refi / 2)};
    default: begin
      tb_fail($sformatf("unknown window %s", window));
      return;
    end
  endcase
  case (level)
    "-8": target = -8;
    "-7": target = -7;
    "0": target = 0;
    "urgent": target = int'(c.ref_urgent);
    "8": target = 8;
    default: begin
      tb_fail($sformatf("unknown credit %s", level));
      return;
    end
  endcase
  training = mstr && kind == 3;
  // Training waits for a tick at -8, and refreshes first with any owed
  entry = (training && target == -8) ? -7 : target;
  tb_note($sformatf("%s window (type %0d) requested at credit %0d, REF_URGENT %0d", window, kind,
                    target, c.ref_urgent));

  bring_up_cfg(CtrlReset, c);
  models_phy_refresh(1'b1);

  // Idle pull-in to eight ahead
  wait_credit(-8, 30 * refi, reached);
  if (!reached) return;
  refresh_snapshot(ticks0, count0, credit0);
  check_books("idle", 1'b0, credit_before, owed_before);

  // Ticks raise the credit under a window of the other kind. At -8 the
  // request follows the refresh that answers a tick, so that the next tick
  // comes well after the acknowledge.
  if (target == -8) begin
    wait_credit(-7, 2 * refi, reached);
    wait_credit(-8, 2 * refi, reached);
  end else begin
    phy_request(!mstr, 1);
    phy_wait_grant(!mstr, 4 * refi, granted);
    if (!granted) begin
      tb_fail("the window that raises the credit was not acknowledged");
      return;
    end
    wait_credit(target, (target + 10) * refi, reached);
  end

  // The window under test, requested while the other one still holds
  mark_cmd = cmd_mark();
  fork
    phy_window(mstr, kind, hold);
  join_none
  start = cycles;
  while ((mstr ? phymstr_req : phyupd_req) !== 1'b1 && cycles - start < 100) wait_cycles(1);
  if (target > -8) phy_release(!mstr);
  while ((mstr ? phymstr_ack : phyupd_ack) !== 1'b1 && cycles - start < 8 * refi) wait_cycles(1);
  if ((mstr ? phymstr_ack : phyupd_ack) !== 1'b1) begin
    tb_fail($sformatf("%s window not acknowledged within %0d cycles", window, 8 * refi));
    wait fork;
    return;
  end
  if (training && target == -8 && cycles - start > refi + 50) begin
    tb_fail($sformatf("training at -8 acknowledged %0d cycles after the request, T_REFI %0d",
                      cycles - start, refi));
  end
  refs_before_ack = count_cmd(MonRef, mark_cmd);
  read_credit(credit);
  read_counter(RegRefTicks, ticks_at_ack);
  tb_note($sformatf("acknowledged %0d cycles after the request at credit %0d, %0d refreshes first",
                    cycles - start, credit, refs_before_ack));

  // Refreshes ahead of the acknowledge: while at REF_URGENT or above, and for
  // training until none is owed
  if (credit >= int'(c.ref_urgent)) begin
    tb_fail($sformatf("acknowledged at credit %0d, REF_URGENT %0d", credit, c.ref_urgent));
  end
  if (training && (credit > 0 || credit < -7)) begin
    tb_fail($sformatf("training acknowledged at credit %0d, outside -7 to 0", credit));
  end
  if (target < int'(c.ref_urgent) && !(training && target > 0)) begin
    if (refs_before_ack != 0) begin
      tb_fail($sformatf("%0d refreshes ahead of a window requested at credit %0d", refs_before_ack, target));
    end
    if (credit != entry) begin
      tb_fail($sformatf("acknowledged at credit %0d, %0d expected", credit, entry));
    end
  end
  if (target >= int'(c.ref_urgent) && refs_before_ack == 0) begin
    tb_fail($sformatf("no refresh ahead of a window entered at credit %0d", target));
  end

  // Ticks of a training window are dropped, all but one within four cycles
  // of the request falling
  wait fork;
  if (training) begin
    read_counter(RegRefTicks, ticks_at_end);
    if (ticks_at_end - ticks_at_ack > 1) begin
      tb_fail($sformatf("%0d ticks counted across the training acknowledge", ticks_at_end - ticks_at_ack));
    end
  end
  check_books("after the window", training, credit, owed);

  // Traffic resumes
  t.requests = 200;
  t.read_pct = 50;
  t.partial_pct = 20;
  t.span = 64'h0001_0000;
  run_traffic(t);
  wait_quiet(20 * refi);

  // Back to the idle -8 through a refresh from -7, which the rank ignores
  // if it was one ahead, so the counts agree again
  wait_credit(-8, 40 * refi, reached);
  wait_credit(-7, 2 * refi, reached);
  wait_credit(-8, 2 * refi, reached);
  check_books("idle after the window", 1'b0, credit, owed);

  // Credit held at its highest: the rank must not reach nine owed
  phy_request(1'b0, 0);
  phy_wait_grant(1'b0, 4 * refi, granted);
  if (!granted) begin
    tb_fail("the probe update window was not acknowledged");
    return;
  end
  wait_credit(8, 20 * refi, reached);
  check_books("credit held at 8", 1'b0, credit, owed);
  phy_release(1'b0);
  wait_credit(-8, 40 * refi, reached);

  refresh_snapshot(ticks1, count1, credit1);
  check_refresh_balance(ticks0, count0, credit0, ticks1, count1, credit1, "across the windows");
  expect_irq(IrqRefreshLate, 1'b0, "after the windows");
  read_counter(RegRefLateCount, late);
  if (late != 0) tb_fail($sformatf("REF_LATE_COUNT %0d", late));
  if (models_rank_refresh_errors() != 0) begin
    tb_fail($sformatf("%0d refresh interval errors in the rank", models_rank_refresh_errors()));
  end
  models_phy_refresh(1'b0);
  wait_quiet(20 * refi);
endtask
