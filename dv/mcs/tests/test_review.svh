// Hazard cases S1, S3, S4, S5, M4 and M5

// Reads to other addresses that keep the read direction busy until stopped
bit bg_stop = 1'b0;

task automatic background_reads(addr_t pool[$]);
  while (!bg_stop) begin
    send_read(pool[$urandom_range(0, pool.size() - 1)], next_bg_id());
    throttle(3);
  end
endtask

// Send the next request once every earlier one was accepted, after a pause
task automatic pause_after_accept(int unsigned gap);
  if (gap == 0) return;
  while (n_accepted < n_queued) wait_cycles(1);
  wait_cycles(gap);
endtask

// S1: one bank group, back to back
task automatic test_s1_bank_group();
  addr_t    pool[$];
  int       group = $urandom_range(0, 3);
  int       mark_cmd;

  bring_up(CtrlReset);
  for (int ba = 0; ba < 4; ba++) begin
    for (int r = 0; r < 3; r++) begin
      for (int c = 0; c < 8; c++) begin
        pool.push_back(unmap_addr(4'(group * 4 + ba), 17'(100 + 7 * r), 7'(c * 5)));
      end
    end
  end
  mark_cmd = cmd_mark();

  // Mixed, then reads alone, then writes alone, all back to back
  for (int phase = 0; phase < 3; phase++) begin
    for (int i = 0; i < 1500; i++) begin
      addr_t a = pool[$urandom_range(0, pool.size() - 1)];
      bit    write = (phase == 0) ? ($urandom_range(0, 1) == 1) : (phase == 2);
      if (!write) host_read(a);
      else host_write(a, random_data(), ($urandom_range(0, 4) == 0) ? random_partial_mask() : '1);
    end
    wait_quiet(100000);
  end
  if (count_cmd(MonRd, mark_cmd) == 0 || count_cmd(MonWr, mark_cmd) == 0) begin
    tb_fail("no column commands seen");
  end
endtask

// S1: closed-page writes, so a precharge follows every write burst
task automatic test_s1_closed_page();
  addr_t pool[$];
  int    mark_cmd;

  bring_up(CtrlReset | (32'd1 << CtrlPageClosed));
  for (int i = 0; i < 64; i++) begin
    pool.push_back(unmap_addr(4'($urandom_range(0, 3)), 17'($urandom_range(0, 7)), 7'($urandom_range(0, 127))));
  end
  mark_cmd = cmd_mark();
  for (int i = 0; i < 3000; i++) begin
    addr_t a = pool[$urandom_range(0, pool.size() - 1)];
    if ($urandom_range(0, 3) == 0) host_read(a);
    else host_write(a, random_data(), ($urandom_range(0, 5) == 0) ? random_partial_mask() : '1);
    if ($urandom_range(0, 9) == 0) wait_cycles($urandom_range(1, 30));
  end
  wait_quiet(100000);

  // Closed pages: no bank stays open once the queues are empty
  wait_cycles(20);
  for (int b = 0; b < 16; b++) begin
    if (mon_open[b]) tb_fail($sformatf("bank %0d open with PAGE_CLOSED and nothing queued", b));
  end
  if (count_cmd(MonPre, mark_cmd) + count_cmd(MonPrea, mark_cmd) < count_cmd(MonAct, mark_cmd) - 16) begin
    tb_fail("fewer precharges than activates with PAGE_CLOSED");
  end
endtask

// S1: random activates over every bank and many rows
task automatic test_s1_random_act();
  traffic_t t = traffic_defaults();
  bring_up(CtrlReset);
  t.requests = 4000;
  t.read_pct = 60;
  t.partial_pct = 20;
  t.span = 64'h1000_0000;
  run_traffic(t);
  wait_quiet(100000);
  if (mon_count[MonAct] < 1000) tb_fail($sformatf("only %0d activates", mon_count[MonAct]));
endtask

// S1: response slots run out while the host holds rsp_ready low
task automatic test_s1_slot_exhaust();
  addr_t  addrs[$];
  data_t  datas[$];
  int     mark_cmd;
  int     mark_rsp;
  int     reads;
  id_t    held[$];
  id_t    fwd_id;
  id_t    last_id;
  data_t  fwd_data = random_data();

  bring_up(CtrlReset);
  init_bursts(96, addrs, datas);

  // 31 reads hold 31 slots. A forward needs two free slots, so it waits,
  // while a read behind it takes the last slot.
  host_ready(0, 100);
  mark_cmd = cmd_mark();
  mark_rsp = rsp_log.size();
  for (int i = 0; i < NumSlots - 1; i++) begin
    held.push_back(next_id());
    send_read(addrs[i], held[i]);
  end
  wait_cycles(500);
  reads = count_cmd(MonRd, mark_cmd);
  if (reads != NumSlots - 1) tb_fail($sformatf("%0d reads issued for %0d held reads", reads, NumSlots - 1));
  fwd_id = next_id();
  send_write(addrs[90], fwd_data, '1, next_id());
  send_read(addrs[90], fwd_id);
  last_id = next_id();
  send_read(addrs[91], last_id);
  wait_cycles(500);
  reads = count_cmd(MonRd, mark_cmd);
  if (reads > NumSlots) tb_fail($sformatf("%0d reads issued with %0d response slots", reads, NumSlots));
  host_ready(100, 100);
  foreach (held[i]) expect_read(held[i], mark_rsp, RspOkay, datas[i], 1'b1, "held read");
  expect_read(fwd_id, mark_rsp, RspOkay, fwd_data, 1'b1, "forward on the last slots");
  expect_read(last_id, mark_rsp, RspOkay, datas[91], 1'b1, "read on the last slot");
  wait_quiet(20000);
  datas[90] = fwd_data;

  // 64 reads with no response taken: 32 issue, one per slot, and the read
  // queue fills behind them
  host_ready(0, 100);
  held.delete();
  mark_cmd = cmd_mark();
  mark_rsp = rsp_log.size();
  for (int i = 0; i < 64; i++) begin
    held.push_back(next_id());
    send_read(addrs[i], held[i]);
  end
  wait_cycles(2000);
  reads = count_cmd(MonRd, mark_cmd);
  if (reads != NumSlots) tb_fail($sformatf("%0d reads issued with %0d response slots", reads, NumSlots));
  if (req_ready !== 1'b0) tb_fail("req_ready high with every read entry taken");
  host_ready(100, 100);
  foreach (held[i]) expect_read(held[i], mark_rsp, RspOkay, datas[i], 1'b1, "held read");
  wait_quiet(20000);

  // Slots near exhaustion for a long run, with forwards among the reads
  host_ready(8, 100);
  begin
    traffic_t t = traffic_defaults();
    t.requests = 2000;
    t.read_pct = 60;
    t.partial_pct = 10;
    t.base = addrs[0];
    t.pool = 24;
    t.span = 4096;
    run_traffic(t);
  end
  wait_cycles(3000);
  host_ready(100, 100);
  wait_quiet(100000);
endtask

// S3 case A: partial W1, read R, full W2 to one address: R sees W1
task automatic test_s3_case_a();
  addr_t addrs[$];
  data_t datas[$];
  addr_t other[$];
  data_t other_data[$];

  bring_up(CtrlReset);
  init_bursts(60, addrs, datas);
  init_bursts(16, other, other_data);
  foreach (addrs[i]) begin
    mask_t m1 = random_partial_mask();
    data_t d1 = random_data();
    data_t d2 = random_data();
    id_t   rid = next_id();
    int    mark_rsp = rsp_log.size();
    int    mark_cmd = cmd_mark();
    int    w1;
    int    rd;
    int    w2;

    // Reads elsewhere for one pass in three, so that the write drain comes later
    if (i % 3 == 1) for (int k = 0; k < 10; k++) send_read(other[k], next_id());
    send_write(addrs[i], d1, m1, next_id());
    pause_after_accept(i % 3);
    send_read(addrs[i], rid);
    pause_after_accept((i / 3) % 3);
    send_write(addrs[i], d2, '1, next_id());
    expect_read(rid, mark_rsp, RspOkay, merge_data(datas[i], d1, m1), 1'b1,
                $sformatf("S3 case A, pass %0d", i));
    wait_quiet(10000);
    expect_stored(addrs[i], d2, "S3 case A, after W2");

    // On the DFI: W1's write, then R's read, then W2's write
    w1 = find_col(addrs[i], 1'b1, mark_cmd);
    w2 = (w1 < 0) ? -1 : find_col(addrs[i], 1'b1, w1 + 1);
    rd = (w1 < 0) ? -1 : find_col(addrs[i], 1'b0, w1 + 1);
    if (w1 < 0 || w2 < 0 || rd < 0 || !(rd < w2)) begin
      tb_fail($sformatf("S3 case A pass %0d: W1 %0d, R %0d, W2 %0d in the command log", i, w1, rd, w2));
    end
    datas[i] = d2;
  end
endtask

// S3 case B: a read and a write meet a scrub entry of their address
task automatic test_s3_case_b();
  addr_t  addrs[$];
  data_t  datas[$];
  longint scrubs_before;
  longint scrubs_after;
  int     met = 0;

  bring_up(CtrlReset);
  init_bursts(24, addrs, datas);
  read_counter(RegScrubs, scrubs_before);
  reg_write(RegScrubInterval, 32'd64);
  foreach (addrs[i]) begin
    int    mark_cmd = cmd_mark();
    int    mark_rsp = rsp_log.size();
    int    fill;
    id_t   rid = next_id();
    data_t d = random_data();
    mask_t m = (i % 4 < 2) ? '1 : random_partial_mask();

    reg_write(RegScrubStart, 32'(addrs[i]));
    reg_write(RegScrubEnd, 32'(addrs[i]));
    set_ctrl(ctrl_now | (32'd1 << CtrlScrubEn));
    wait_col(addrs[i], 1'b0, mark_cmd, 2000, fill);
    if (fill < 0) begin
      tb_fail($sformatf("no scrub read of %h", addrs[i]));
      continue;
    end
    met++;
    if (i % 2 == 0) begin
      // Case B: the read depends on the scrub entry, the write goes behind the read
      send_read(addrs[i], rid);
      send_write(addrs[i], d, m, next_id());
      set_ctrl(ctrl_now & ~(32'd1 << CtrlScrubEn));
      expect_read(rid, mark_rsp, RspOkay, datas[i], 1'b1, $sformatf("S3 case B, pass %0d", i));
      datas[i] = merge_data(datas[i], d, m);
    end else begin
      // The write merges into the scrub entry, the read follows it
      send_write(addrs[i], d, m, next_id());
      send_read(addrs[i], rid);
      set_ctrl(ctrl_now & ~(32'd1 << CtrlScrubEn));
      datas[i] = merge_data(datas[i], d, m);
      expect_read(rid, mark_rsp, RspOkay, datas[i], 1'b1, $sformatf("write into a scrub entry, pass %0d", i));
    end
    wait_quiet(10000);
    expect_stored(addrs[i], datas[i], "after the scrub");
  end
  read_counter(RegScrubs, scrubs_after);
  if (scrubs_after - scrubs_before < met) begin
    tb_fail($sformatf("SCRUBS rose by %0d for %0d scrubs seen", scrubs_after - scrubs_before, met));
  end
endtask

// S4: a fill that finds a double-bit error poisons its entry; a read then
// sees uncorrectable, and a full overwrite makes the address good again
task automatic test_s4_poison();
  addr_t  addrs[$];
  data_t  datas[$];
  addr_t  other[$];
  data_t  other_data[$];
  longint fwd_before;
  longint fwd_after;
  longint poisoned;

  bring_up(CtrlReset);
  init_bursts(12, addrs, datas);
  init_bursts(32, other, other_data);
  read_counter(RegForwards, fwd_before);
  foreach (addrs[i]) begin
    int          beat = i % BurstBeats;
    int unsigned first = $urandom_range(0, 39);
    int unsigned second = (first + $urandom_range(1, 39)) % 40;
    mask_t       m = random_partial_mask();
    data_t       d = random_data();
    data_t       d2 = random_data();
    id_t         r1 = next_id();
    id_t         r2 = next_id();
    int          mark_cmd = cmd_mark();
    int          mark_rsp = rsp_log.size();
    int          fill;

    flip_both(addrs[i], beat, (40'd1 << first) | (40'd1 << second));

    // Reads elsewhere keep the poisoned entry in the write queue
    bg_stop = 1'b0;
    fork
      background_reads(other);
    join_none
    send_write(addrs[i], d, m, next_id());
    wait_col(addrs[i], 1'b0, mark_cmd, 3000, fill);
    if (fill < 0) tb_fail("no fill read");
    wait_cycles(cfg.rd_latency + 12);
    if (i % 3 == 2) begin
      // The poisoned write reaches the DRAM first
      bg_stop = 1'b1;
      wait fork;
      wait_quiet(10000);
      begin
        logic [7:0][39:0] beats;
        bit               written;
        peek(addrs[i], beats, written);
        if (!written) tb_fail($sformatf("%h was never written in the rank model", addrs[i]));
        for (int b = 0; b < BurstBeats; b++) begin
          if (beats[b][39:32] !== (ecc_encode(beats[b][31:0]) ^ PoisonPattern)) begin
            tb_fail($sformatf("poisoned burst at %h beat %0d stored %h: check byte not XOR %h",
                              addrs[i], b, beats[b], PoisonPattern));
          end
        end
      end
    end
    send_read(addrs[i], r1);
    expect_read(r1, mark_rsp, RspUncorr, '0, 1'b0, $sformatf("read of poisoned %h", addrs[i]));
    send_write(addrs[i], d2, '1, next_id());
    send_read(addrs[i], r2);
    expect_read(r2, mark_rsp, RspOkay, d2, 1'b1, $sformatf("read after the overwrite of %h", addrs[i]));
    bg_stop = 1'b1;
    wait fork;
    wait_quiet(10000);
    expect_stored(addrs[i], d2, "overwritten poisoned address");
  end
  read_counter(RegForwards, fwd_after);
  read_counter(RegPoisoned, poisoned);
  if (poisoned != addrs.size()) tb_fail($sformatf("POISONED %0d, %0d fills poisoned", poisoned, addrs.size()));
  if (fwd_after == fwd_before) tb_fail("no read was forwarded from a poisoned or overwritten entry");
  tb_note($sformatf("%0d reads forwarded", fwd_after - fwd_before));
  expect_irq(IrqPoison, 1'b1, "after poisoned fills");
  expect_irq(IrqEccUncorr, 1'b1, "after uncorrectable fills");
endtask

// S5: lost, late and spurious bursts in mid-stream with fills and scrubs in
// flight. Every data beat carries its burst address, so a burst that reaches
// another request or another address shows.
task automatic s5_traffic(addr_t base, int unsigned span, int unsigned requests, ref int unsigned version);
  for (int i = 0; i < requests; i++) begin
    addr_t a = base + $urandom_range(0, span - 1);
    data_t d;
    mask_t m = '0;
    version++;
    for (int b = 0; b < BurstBeats; b++) d[32*b+:32] = signature_beat(a, 8'(version));
    case ($urandom_range(0, 2))
      0: host_read(a);
      1: host_write(a, d, '1);
      default: begin
        logic [BurstBeats-1:0] beats = '0;
        while (beats == '0 || beats == '1) beats = BurstBeats'($urandom);
        for (int b = 0; b < BurstBeats; b++) m[4*b+:4] = {4{beats[b]}};
        host_write(a, d, m);
      end
    endcase
    if ($urandom_range(0, 7) == 0) wait_cycles($urandom_range(1, 8));
    throttle(8);
  end
endtask

task automatic test_s5_read_path();
  addr_t       base = addr_t'($urandom_range(0, 32'h00FF_0000));
  int unsigned span = 96;
  int unsigned version = 0;
  int unsigned faults = 0;
  int          mark_rsp;
  longint      errors;
  longint      poisoned;
  int          timeouts = 0;
  logic [31:0] v;

  bring_up(CtrlReset | (32'd1 << CtrlScrubEn));
  reg_write(RegScrubStart, 32'(base));
  reg_write(RegScrubEnd, 32'(base + span - 1));
  reg_write(RegScrubInterval, 32'd24);
  check_signatures = 1'b1;

  // Every address written whole first
  for (int i = 0; i < span; i++) begin
    data_t d;
    for (int b = 0; b < BurstBeats; b++) d[32*b+:32] = signature_beat(base + i, 8'd0);
    host_write(base + i, d, '1);
  end
  wait_quiet(20000);

  models_allow_timeout(1'b1);
  mark_rsp = rsp_log.size();
  fork
    s5_traffic(base, span, 9000, version);
    begin
      for (int k = 0; k < 9; k++) begin
        wait_cycles(1500);
        case (k % 3)
          0: phy_drop_next_read();
          1: phy_delay_next_read(cfg.rd_slack + 2 + $urandom_range(0, 3));
          default: phy_spurious_burst();
        endcase
        faults++;
      end
    end
  join
  set_ctrl(ctrl_now & ~(32'd1 << CtrlScrubEn));
  wait_quiet(100000);

  // Every request answered once, the causes raised and counted
  if (n_rsp_seen != n_rd_accepted || n_ack_seen != n_wr_accepted) begin
    tb_fail($sformatf("%0d reads and %0d writes accepted, %0d responses and %0d acknowledges",
                      n_rd_accepted, n_wr_accepted, n_rsp_seen, n_ack_seen));
  end
  expect_irq(IrqRdTimeout, 1'b1, "after lost bursts");
  expect_irq(IrqRdSpurious, 1'b1, "after spurious bursts");
  read_counter(RegRdTimeouts, errors);
  if (errors < faults || errors > 2 * faults) tb_fail($sformatf("RD_TIMEOUTS %0d after %0d faults", errors, faults));
  for (int i = mark_rsp; i < rsp_log.size(); i++) if (rsp_log[i].status == RspTimeout) timeouts++;
  read_counter(RegPoisoned, poisoned);
  tb_note($sformatf("%0d faults, %0d read path errors, %0d reads timed out, %0d fills poisoned",
                    faults, errors, timeouts, poisoned));
  if (timeouts == 0) tb_fail("no host read was in flight at a fault");
  if (poisoned == 0) tb_fail("no fill was in flight at a fault");

  // The DRAM holds no burst of another address: every clean beat carries its own
  for (int i = 0; i < span; i++) begin
    logic [7:0][39:0] beats;
    bit               written;
    peek(base + i, beats, written);
    if (!written) tb_fail($sformatf("%h was never written in the rank model", base + i));
    for (int b = 0; b < BurstBeats; b++) begin
      logic [7:0] good = ecc_encode(beats[b][31:0]);
      if (beats[b][39:32] == good) begin
        if (!beat_is_own(base + i, beats[b][31:0])) begin
          tb_fail($sformatf("DRAM at %h beat %0d holds %h, data of another address", base + i, b,
                            beats[b][31:0]));
        end
      end else if (beats[b][39:32] != (good ^ PoisonPattern)) begin
        tb_fail($sformatf("DRAM at %h beat %0d holds %h, neither clean nor poisoned", base + i, b,
                          beats[b]));
      end
    end
  end

  // Read everything back with the read path whole again
  models_allow_timeout(1'b0);
  for (int i = 0; i < span; i++) host_read(base + i);
  wait_quiet(20000);
  reg_read(RegStatus, v);
  if (v[4]) tb_fail("STATUS.RESYNC still set at the end");
endtask

// M4: a PHY-master request right after a write, a read, a refresh and an MRS
task automatic test_m4_ack_timing();
  addr_t addrs[$];
  data_t datas[$];

  bring_up(CtrlReset);
  init_bursts(32, addrs, datas);
  for (int trigger = 0; trigger < 4; trigger++) begin
    for (int rep = 0; rep < 6; rep++) begin
      int    mark_cmd = cmd_mark();
      int    index = -1;
      addr_t a = addrs[trigger * 8 + rep];
      id_t   rid = next_id();
      int    mark_rsp = rsp_log.size();
      case (trigger)
        0: begin
          datas[trigger * 8 + rep] = random_data();
          send_write(a, datas[trigger * 8 + rep], '1, next_id());
          wait_col(a, 1'b1, mark_cmd, 2000, index);
        end
        1: begin
          send_read(a, rid);
          wait_col(a, 1'b0, mark_cmd, 2000, index);
        end
        2: begin
          // A firmware refresh, or one of the refresh logic's own
          if (rep % 2 == 0) fw_push(FwRef, 3'd0, 24'd0);
          wait_cmd(MonRef, mark_cmd, 2 * cfg.t_refi + 1000, index);
        end
        default: begin
          fw_push(FwMrs, InitMr[1], 24'(InitMrValue[1]));
          wait_cmd(MonMrs, mark_cmd, 2000, index);
        end
      endcase
      if (index < 0) begin
        tb_fail($sformatf("M4 trigger %0d: the command never came", trigger));
        continue;
      end
      wait_cycles(rep % 3);
      phy_window(1'b1, rep % 4, 40);
      if (trigger == 1) expect_read(rid, mark_rsp, RspOkay, datas[trigger * 8 + rep], 1'b1, "read before the window");
    end
  end

  // Update windows right after a write and a read
  for (int rep = 0; rep < 8; rep++) begin
    int    mark_cmd = cmd_mark();
    int    index;
    addr_t a = addrs[rep];
    send_write(a, random_data(), '1, next_id());
    send_read(addrs[rep + 8], next_id());
    wait_col(addrs[rep + 8], 1'b0, mark_cmd, 2000, index);
    if (index < 0) tb_fail("M4 update window: the read command never came");
    wait_cycles(rep % 3);
    phy_window(1'b0, 0, 40);
  end
  wait_quiet(20000);
  expect_reg(RegWindows, 32'(windows_acked), '1, "WINDOWS");
endtask

// M5: a reset inside a granted window, the request held high after it
task automatic test_m5_reset_window();
  for (int pass = 0; pass < 4; pass++) begin
    bit       mstr = (pass % 2 == 0);
    longint   start;
    traffic_t t = traffic_defaults();
    addr_t    base = addr_t'(pass * 32'h0010_0000);

    bring_up(CtrlReset);
    t.requests = 200;
    t.base = base;
    t.span = 4096;
    t.read_pct = 0;
    run_traffic(t);
    wait_quiet(50000);

    // Window granted, then the block is reset in the middle of it
    phy_request(mstr, 0);
    start = cycles;
    while ((mstr ? phymstr_ack : phyupd_ack) !== 1'b1 && cycles - start < 5000) wait_cycles(1);
    if ((mstr ? phymstr_ack : phyupd_ack) !== 1'b1) tb_fail("window never acknowledged");
    wait_cycles(30);
    reset_dut(3 + pass);
    models_host_reset();

    // The request stays high: nothing issued and nothing acknowledged, even
    // with the firmware queue loaded
    fw_push(FwResetN, 3'd0, 24'd1);
    fw_push(FwWait, 3'd0, 24'd200);
    fw_push(FwCke, 3'd0, 24'd1);
    fw_push(FwWait, 3'd0, 24'd150);
    fw_push(FwMrs, InitMr[0], 24'(InitMrValue[0]));
    start = cycles;
    while (cycles - start < 400) begin
      if (phymstr_ack !== 1'b0 || phyupd_ack !== 1'b0) tb_fail("acknowledge for a window granted before the reset");
      for (int p = 0; p < NumPhases; p++) begin
        if (dfi_cmd[p].cs_n !== 1'b1) tb_fail("command while an old window's request is high");
      end
      wait_cycles(1);
    end
    phy_release(mstr);
    wait_cycles(20);
    if (phymstr_ack !== 1'b0 || phyupd_ack !== 1'b0) tb_fail("acknowledge after the old request fell");
    for (int i = 1; i < NumMrs; i++) fw_push(FwMrs, InitMr[i], 24'(InitMrValue[i]));
    fw_push(FwZqcl, 3'd0, 24'd0);

    // The block then starts afresh: a precharge-all first, traffic answered
    fw_wait_done(20000);
    if (first_cmd_after_reset != MonPrea) begin
      tb_fail($sformatf("first command after the reset is %s", cmd_name(first_cmd_after_reset)));
    end
    set_ctrl(CtrlReset | (32'd1 << CtrlInitDone));
    t.base = base + 32'h0008_0000;
    t.read_pct = 50;
    t.partial_pct = 0;
    run_traffic(t);
    wait_quiet(50000);
    reset_dut(2);
    models_host_reset();
  end
endtask
