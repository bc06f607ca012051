// Performance and refresh figures against their targets

int unsigned fig_requests = 20000;

// Share of cycles with a burst on the read or write data bus, from the first
// acceptance of a run to its last data cycle
task automatic measure_bus(traffic_t t, output real pct, output longint span);
  longint accepted_before = n_accepted;
  longint busy_before;
  longint first;

  busy_before = busy_cycles;
  fork
    run_traffic(t);
  join_none
  while (n_accepted == accepted_before) wait_cycles(1);
  first = cycles - 1;
  wait fork;
  wait_quiet(20 * t.requests + 100000);
  span = last_busy_cycle - first + 1;
  if (busy_cycles == busy_before || span <= 0) begin
    tb_fail("no data moved on the bus");
    span = 0;
    pct = 0.0;
  end else begin
    pct = 100.0 * (busy_cycles - busy_before) / span;
  end
  $display("[tb] %0d requests: %0d data cycles in %0d cycles", t.requests, busy_cycles - busy_before, span);
endtask

// Sequential writes, then sequential reads of the same bursts, streaming map
task automatic test_fig_stream();
  traffic_t t = traffic_defaults();
  real      pct;
  longint   span;

  void'($value$plusargs("FIG_REQUESTS=%d", fig_requests));
  bring_up(CtrlReset | (32'd1 << CtrlMapStream));
  t.requests = fig_requests;
  t.sequential = 1'b1;
  t.base = addr_t'($urandom_range(0, 32'h0F00_0000));
  t.span = fig_requests;
  t.read_pct = 0;
  t.partial_pct = 0;
  measure_bus(t, pct, span);
  figure("seq_write_bus_pct", pct, 80.0, 1'b1);
  t.read_pct = 100;
  measure_bus(t, pct, span);
  figure("seq_read_bus_pct", pct, 85.0, 1'b1);
endtask

// Uniform random reads over the device
task automatic test_fig_rand_read();
  traffic_t t = traffic_defaults();
  real      pct;
  longint   span;

  void'($value$plusargs("FIG_REQUESTS=%d", fig_requests));
  bring_up(CtrlReset);
  t.requests = fig_requests;
  t.read_pct = 100;
  t.span = 64'h1000_0000;
  measure_bus(t, pct, span);
  figure("rand_read_bus_pct", pct, 40.0, 1'b1);
endtask

// Two reads to one write, one write in four partial, uniform over the device
task automatic test_fig_rand_mix();
  traffic_t t = traffic_defaults();
  real      pct;
  longint   span;

  void'($value$plusargs("FIG_REQUESTS=%d", fig_requests));
  bring_up(CtrlReset);
  t.requests = fig_requests;
  t.read_pct = 67;
  t.partial_pct = 25;
  t.span = 64'h1000_0000;
  measure_bus(t, pct, span);
  figure("rand_mix_bus_pct", pct, 30.0, 1'b1);
endtask

// Added latency of a read on an idle block, to a precharged bank and to an
// open row. A sample that met a refresh or another command is left out.
task automatic idle_read(addr_t a, bit expect_hit, output longint latency, output bit clean);
  id_t      rid = next_id();
  int       mark_rsp = rsp_log.size();
  int       mark_cmd = cmd_mark();
  tb_dram_t d = map_addr(a);
  rsp_rec_t r;
  bit       found;

  clean = (mon_open[d.bank] == expect_hit) && (!expect_hit || mon_row[d.bank] == d.row);
  send_read(a, rid);
  wait_rsp(rid, mark_rsp, 5000, r, found);
  if (!found) begin
    tb_fail($sformatf("no response to the idle read of %h", a));
    clean = 1'b0;
    return;
  end
  latency = r.cycle - r.accept_cycle;
  for (int i = mark_cmd; i < cmd_log.size(); i++) begin
    if (cmd_log[i].cycle <= r.cycle && !(cmd_log[i].cmd inside {MonAct, MonRd})) clean = 1'b0;
  end

  // A refresh shortly before acceptance still holds the bus for T_RFC
  for (int i = mark_cmd - 1; i >= 0; i--) begin
    if (cmd_log[i].cycle < r.accept_cycle - longint'(cfg.t_rfc + cfg.t_rp + 4)) break;
    if (!(cmd_log[i].cmd inside {MonAct, MonRd})) clean = 1'b0;
  end
  if (trace) $display("[trace] idle read of %h: %0d cycles, %s", a, latency, clean ? "clean" : "left out");
endtask

task automatic test_fig_idle_latency();
  longint worst_miss = -1;
  longint worst_hit = -1;
  int     samples_miss = 0;
  int     samples_hit = 0;

  bring_up(CtrlReset);
  for (int k = 0; k < 48; k++) begin
    logic [3:0]  bank = 4'(k % 16);
    logic [16:0] row = 17'($urandom_range(0, 65535));
    longint      latency;
    bit          clean;

    // Pages close after PAGE_IDLE cycles without a column command
    wait_cycles(200);
    idle_read(unmap_addr(bank, row, 7'($urandom_range(0, 127))), 1'b0, latency, clean);
    if (clean) begin
      samples_miss++;
      latency -= cfg.t_rcd + cfg.rd_latency;
      if (latency > worst_miss) worst_miss = latency;
    end
    idle_read(unmap_addr(bank, row, 7'($urandom_range(0, 127))), 1'b1, latency, clean);
    if (clean) begin
      samples_hit++;
      latency -= cfg.rd_latency;
      if (latency > worst_hit) worst_hit = latency;
    end
  end
  wait_quiet(10000);
  tb_note($sformatf("%0d row-miss and %0d row-hit samples", samples_miss, samples_hit));
  if (samples_miss < 24 || samples_hit < 24) tb_fail("too few clean latency samples");
  figure("idle_read_miss_added_cycles", worst_miss, 10.0, 1'b0);
  figure("idle_read_hit_added_cycles", worst_hit, 8.0, 1'b0);
endtask

// Refresh accounting over 1,000 tREFI, idle and loaded spans in turn
task automatic test_fig_refresh();
  int unsigned periods = 1000;
  tb_cfg_t     c = reset_cfg();
  longint      ticks0;
  longint      count0;
  longint      ticks1;
  longint      count1;
  int          credit0;
  int          credit1;
  longint      late;
  traffic_t    t = traffic_defaults();

  void'($value$plusargs("REFI_PERIODS=%d", periods));
  void'($value$plusargs("T_REFI=%d", c.t_refi));
  max_cycles = cycles + longint'(periods + 20) * c.t_refi + 2_000_000;
  bring_up_cfg(CtrlReset, c);
  refresh_snapshot(ticks0, count0, credit0);
  credit_stop = 1'b0;
  fork
    sample_credit(97);
  join_none
  // Ten tREFI with a request about every ten cycles, then ten idle
  t.read_pct = 60;
  t.partial_pct = 20;
  t.span = 64'h1000_0000;
  t.idle_pct = 100;
  t.idle_max = 20;
  t.requests = c.t_refi;
  forever begin
    longint ticks_now;
    read_counter(RegRefTicks, ticks_now);
    if (ticks_now - ticks0 >= periods) break;
    run_traffic(t);
    wait_quiet(200000);
    wait_cycles(10 * c.t_refi);
  end
  credit_stop = 1'b1;
  wait fork;
  refresh_snapshot(ticks1, count1, credit1);
  check_refresh_balance(ticks0, count0, credit0, ticks1, count1, credit1, "over the run");
  check_ref_commands(0, "over the run");
  read_counter(RegRefLateCount, late);
  if (late != 0) tb_fail($sformatf("REF_LATE_COUNT %0d", late));
  figure("refresh_ticks", ticks1 - ticks0, periods, 1'b1);
  begin
    longint balance = (count1 - count0) - ((ticks1 - ticks0) - (credit1 - credit0));
    figure("refresh_balance_error", (balance < 0) ? -balance : balance, 0.0, 1'b0);
  end
  figure("refresh_owed_max", credit_max, 8.0, 1'b0);
  figure("refresh_pulled_in_max", -credit_min, 8.0, 1'b0);
endtask
