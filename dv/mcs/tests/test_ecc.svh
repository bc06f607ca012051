// ECC correction, detection, injection and logs

function automatic logic [31:0] ecc_info(int unsigned beat, logic [7:0] syndrome);
  return {1'b1, 20'b0, 3'(beat), syndrome};
endfunction

// Every single-bit error of every beat position, data and check bits
task automatic test_ecc_single();
  addr_t       addrs[$];
  data_t       datas[$];
  int unsigned cases = BurstBeats * BeatW;
  int unsigned corrected = 0;
  longint      ce_before;
  longint      ce_after;
  longint      ue_before;
  longint      ue_after;

  bring_up(CtrlReset);
  init_bursts(cases, addrs, datas);
  reg_write(RegEccClear, 32'd1);
  read_counter(RegCeCount, ce_before);
  read_counter(RegUeCount, ue_before);
  for (int k = 0; k < cases; k++) begin
    int unsigned beat = k / BeatW;
    int unsigned bit_index = k % BeatW;
    id_t         rid = next_id();
    int          mark_rsp = rsp_log.size();
    rsp_rec_t    r;
    bit          found;

    flip_both(addrs[k], beat, 40'd1 << bit_index);
    send_read(addrs[k], rid);
    wait_rsp(rid, mark_rsp, 5000, r, found);
    if (found && r.status == RspCorrected && r.data === datas[k]) begin
      corrected++;
    end else begin
      tb_fail($sformatf("beat %0d bit %0d: %s, data %s", beat, bit_index,
                        found ? r.status.name() : "no response",
                        (found && r.data === datas[k]) ? "right" : "wrong"));
    end
    expect_reg(RegCeLastAddr, 32'(addrs[k]), '1, $sformatf("CE_LAST_ADDR, beat %0d bit %0d", beat, bit_index));
    expect_reg(RegCeLastInfo, ecc_info(beat, flip_syndrome(bit_index)), '1,
               $sformatf("CE_LAST_INFO, beat %0d bit %0d", beat, bit_index));
  end
  read_counter(RegCeCount, ce_after);
  read_counter(RegUeCount, ue_after);
  if (ce_after - ce_before != cases) tb_fail($sformatf("CE_COUNT rose by %0d for %0d bursts", ce_after - ce_before, cases));
  if (ue_after != ue_before) tb_fail("UE_COUNT rose for single-bit errors");
  expect_reg(RegCeFirstAddr, 32'(addrs[0]), '1, "CE_FIRST_ADDR kept");
  expect_reg(RegCeFirstInfo, ecc_info(0, flip_syndrome(0)), '1, "CE_FIRST_INFO kept");
  expect_irq(IrqEccCorr, 1'b1, "after corrected bursts");
  expect_irq(IrqEccUncorr, 1'b0, "after corrected bursts");
  figure("ecc_single_bit_corrected_pct", 100.0 * corrected / cases, 100.0, 1'b1);
endtask

// Every double-bit error within a beat, at every beat position
task automatic test_ecc_double();
  addr_t       addrs[$];
  data_t       datas[$];
  int unsigned first_bit[$];
  int unsigned second_bit[$];
  int unsigned pairs;
  int unsigned detected = 0;
  int          mark_rsp;
  longint      ue_before;
  longint      ue_after;
  logic [31:0] last_addr;
  logic [31:0] last_info;

  bring_up(CtrlReset);
  for (int i = 0; i < BeatW; i++) begin
    for (int j = i + 1; j < BeatW; j++) begin
      first_bit.push_back(i);
      second_bit.push_back(j);
    end
  end
  pairs = first_bit.size();
  init_bursts(BurstBeats * pairs, addrs, datas);
  read_counter(RegUeCount, ue_before);
  for (int k = 0; k < addrs.size(); k++) begin
    int unsigned beat = k / pairs;
    int unsigned pair = k % pairs;
    flip_both(addrs[k], beat, (40'd1 << first_bit[pair]) | (40'd1 << second_bit[pair]));
  end
  mark_rsp = rsp_log.size();
  foreach (addrs[k]) host_read(addrs[k]);
  wait_quiet(200000);
  for (int i = mark_rsp; i < rsp_log.size(); i++) if (rsp_log[i].status == RspUncorr) detected++;
  if (rsp_log.size() - mark_rsp != addrs.size()) tb_fail("responses missing");
  read_counter(RegUeCount, ue_after);
  if (ue_after - ue_before != addrs.size()) begin
    tb_fail($sformatf("UE_COUNT rose by %0d for %0d bursts", ue_after - ue_before, addrs.size()));
  end

  // The last record names one of the bursts with its beat and syndrome
  reg_read(RegUeLastAddr, last_addr);
  reg_read(RegUeLastInfo, last_info);
  begin
    bit matched = 1'b0;
    foreach (addrs[k]) begin
      if (32'(addrs[k]) == last_addr) begin
        int unsigned beat = k / pairs;
        int unsigned pair = k % pairs;
        logic [7:0]  syndrome = flip_syndrome(first_bit[pair]) ^ flip_syndrome(second_bit[pair]);
        matched = 1'b1;
        if (last_info !== ecc_info(beat, syndrome)) begin
          tb_fail($sformatf("UE_LAST_INFO %h for %h, expected %h", last_info, last_addr,
                            ecc_info(beat, syndrome)));
        end
      end
    end
    if (!matched) tb_fail($sformatf("UE_LAST_ADDR %h is none of the bursts read", last_addr));
  end
  expect_irq(IrqEccUncorr, 1'b1, "after uncorrectable bursts");
  figure("ecc_double_bit_detected_pct", 100.0 * detected / addrs.size(), 100.0, 1'b1);
endtask

// Injection into the next write burst, once and continuous
task automatic test_ecc_inject();
  addr_t addrs[$];
  data_t datas[$];
  int    mark_rsp;

  bring_up(CtrlReset);
  init_bursts(16, addrs, datas);

  // Once: one data bit of beat 3 of the next burst only
  reg_write(RegEccInjData, 32'h0000_0020);
  reg_write(RegEccInjCheck, 32'h0);
  u_host.tlm.inject_next_write(3, 40'h00_0000_0020);
  reg_write(RegEccInj, 32'h31);
  datas[0] = random_data();
  send_write(addrs[0], datas[0], '1, next_id());
  wait_quiet(10000);
  expect_reg(RegEccInj, 32'h30, '1, "ECC_INJ.ENABLE cleared after one burst");
  datas[1] = random_data();
  send_write(addrs[1], datas[1], '1, next_id());
  wait_quiet(10000);
  begin
    logic [7:0][39:0] beats;
    bit               written;
    peek(addrs[0], beats, written);
    if (!written) tb_fail($sformatf("%h was never written in the rank model", addrs[0]));
    for (int b = 0; b < BurstBeats; b++) begin
      logic [39:0] expected = {ecc_encode(beat_of(datas[0], b)), beat_of(datas[0], b)};
      if (b == 3) expected ^= 40'h00_0000_0020;
      if (beats[b] !== expected) tb_fail($sformatf("injected burst beat %0d stored %h, expected %h", b, beats[b], expected));
    end
  end
  expect_stored(addrs[1], datas[1], "burst after a one-shot injection");

  // Continuous: two data bits of beat 6 in every burst until ENABLE is cleared
  reg_write(RegEccInjData, 32'h0000_0003);
  reg_write(RegEccInj, 32'h63);
  for (int i = 2; i < 5; i++) begin
    u_host.tlm.inject_next_write(6, 40'h00_0000_0003);
    datas[i] = random_data();
    send_write(addrs[i], datas[i], '1, next_id());
    wait_quiet(10000);
    begin
      logic [7:0][39:0] beats;
      bit               written;
      peek(addrs[i], beats, written);
      if (!written) tb_fail($sformatf("%h was never written in the rank model", addrs[i]));
      if (beats[6] !== ({ecc_encode(beat_of(datas[i], 6)), beat_of(datas[i], 6)} ^ 40'h3)) begin
        tb_fail($sformatf("continuous injection missing in burst %0d", i));
      end
    end
  end
  expect_reg(RegEccInj, 32'h63, '1, "ECC_INJ kept in continuous mode");
  reg_write(RegEccInj, 32'h0);
  datas[5] = random_data();
  send_write(addrs[5], datas[5], '1, next_id());
  wait_quiet(10000);
  expect_stored(addrs[5], datas[5], "burst after injection stopped");

  // Check bits only, and a fill write-back taking the injection
  reg_write(RegEccInjData, 32'h0);
  reg_write(RegEccInjCheck, 32'h10);
  u_host.tlm.inject_next_write(7, 40'h10_0000_0000);
  reg_write(RegEccInj, 32'h71);
  datas[6] = random_data();
  send_write(addrs[6], datas[6], '1, next_id());
  wait_quiet(10000);
  reg_write(RegEccInjData, 32'h0000_8000);
  reg_write(RegEccInjCheck, 32'h0);
  u_host.tlm.inject_next_write(0, 40'h00_0000_8000);
  reg_write(RegEccInj, 32'h01);
  begin
    mask_t m = random_partial_mask();
    data_t d = random_data();
    send_write(addrs[7], d, m, next_id());
    datas[7] = merge_data(datas[7], d, m);
  end
  wait_quiet(10000);

  mark_rsp = rsp_log.size();
  for (int i = 0; i < 8; i++) begin
    id_t rid = next_id();
    send_read(addrs[i], rid);
    case (i)
      0, 6, 7: expect_read(rid, mark_rsp, RspCorrected, datas[i], 1'b1, $sformatf("injected burst %0d", i));
      2, 3, 4: expect_read(rid, mark_rsp, RspUncorr, '0, 1'b0, $sformatf("double injection %0d", i));
      default: expect_read(rid, mark_rsp, RspOkay, datas[i], 1'b1, $sformatf("clean burst %0d", i));
    endcase
  end
  wait_quiet(10000);
endtask

// FIRST and LAST records, the lowest beat of a burst, ECC_CLEAR, counts and causes
task automatic test_ecc_log();
  addr_t  addrs[$];
  data_t  datas[$];
  int     mark_rsp;
  longint ce_before;
  longint ue_before;
  longint ce_after;
  longint ue_after;

  bring_up(CtrlReset);
  init_bursts(8, addrs, datas);
  reg_write(RegEccClear, 32'd1);
  for (int r = RegCeFirstInfo; r <= RegUeLastInfo; r += 8) expect_reg(12'(r), 32'h0, 32'h8000_0000, "VALID after ECC_CLEAR");
  read_counter(RegCeCount, ce_before);
  read_counter(RegUeCount, ue_before);

  // Two corrected beats in one burst: the log names the lower one
  flip_both(addrs[0], 5, 40'd1 << 3);
  flip_both(addrs[0], 2, 40'd1 << 17);
  mark_rsp = rsp_log.size();
  send_read(addrs[0], 8'd200);
  expect_read(8'd200, mark_rsp, RspCorrected, datas[0], 1'b1, "two corrected beats");
  expect_reg(RegCeFirstAddr, 32'(addrs[0]), '1, "CE_FIRST_ADDR");
  expect_reg(RegCeFirstInfo, ecc_info(2, flip_syndrome(17)), '1, "CE_FIRST_INFO, lowest beat");
  expect_reg(RegCeLastInfo, ecc_info(2, flip_syndrome(17)), '1, "CE_LAST_INFO, lowest beat");

  // A later corrected burst moves LAST only
  flip_both(addrs[1], 4, 40'd1 << 36);
  send_read(addrs[1], 8'd201);
  expect_read(8'd201, mark_rsp, RspCorrected, datas[1], 1'b1, "check-bit error");
  expect_reg(RegCeFirstAddr, 32'(addrs[0]), '1, "CE_FIRST_ADDR kept");
  expect_reg(RegCeLastAddr, 32'(addrs[1]), '1, "CE_LAST_ADDR moved");
  expect_reg(RegCeLastInfo, ecc_info(4, 8'h10), '1, "CE_LAST_INFO of a check-bit error");

  // Uncorrectable bursts: the lowest uncorrectable beat and its syndrome
  flip_both(addrs[2], 6, (40'd1 << 0) | (40'd1 << 9));
  flip_both(addrs[2], 1, 40'd1 << 4);
  send_read(addrs[2], 8'd202);
  expect_read(8'd202, mark_rsp, RspUncorr, '0, 1'b0, "double and single in one burst");
  expect_reg(RegUeFirstAddr, 32'(addrs[2]), '1, "UE_FIRST_ADDR");
  expect_reg(RegUeFirstInfo, ecc_info(6, EccColumn[0] ^ EccColumn[9]), '1, "UE_FIRST_INFO");
  flip_both(addrs[3], 0, (40'd1 << 31) | (40'd1 << 39));
  send_read(addrs[3], 8'd203);
  expect_read(8'd203, mark_rsp, RspUncorr, '0, 1'b0, "data and check bit in one beat");
  expect_reg(RegUeFirstAddr, 32'(addrs[2]), '1, "UE_FIRST_ADDR kept");
  expect_reg(RegUeLastAddr, 32'(addrs[3]), '1, "UE_LAST_ADDR moved");
  expect_reg(RegUeLastInfo, ecc_info(0, EccColumn[31] ^ 8'h80), '1, "UE_LAST_INFO");
  read_counter(RegCeCount, ce_after);
  read_counter(RegUeCount, ue_after);
  if (ue_after - ue_before != 2) tb_fail($sformatf("UE_COUNT rose by %0d for 2 bursts", ue_after - ue_before));
  if (ce_after - ce_before < 2) tb_fail($sformatf("CE_COUNT rose by %0d for 2 corrected bursts", ce_after - ce_before));
  expect_irq(IrqEccCorr, 1'b1, "corrected");
  expect_irq(IrqEccUncorr, 1'b1, "uncorrectable");

  // ECC_CLEAR empties the records; the next error fills FIRST again
  reg_write(RegEccClear, 32'd1);
  for (int r = RegCeFirstInfo; r <= RegUeLastInfo; r += 8) expect_reg(12'(r), 32'h0, 32'h8000_0000, "VALID after ECC_CLEAR");
  flip_both(addrs[4], 7, 40'd1 << 30);
  send_read(addrs[4], 8'd204);
  expect_read(8'd204, mark_rsp, RspCorrected, datas[4], 1'b1, "after ECC_CLEAR");
  expect_reg(RegCeFirstAddr, 32'(addrs[4]), '1, "CE_FIRST_ADDR after ECC_CLEAR");
  expect_reg(RegCeFirstInfo, ecc_info(7, EccColumn[30]), '1, "CE_FIRST_INFO after ECC_CLEAR");
  expect_reg(RegUeFirstInfo, 32'h0, 32'h8000_0000, "UE_FIRST empty after ECC_CLEAR");

  // The causes clear on a write of 1 and come back with the next error
  reg_write(RegIrqStatus, (32'd1 << IrqEccCorr) | (32'd1 << IrqEccUncorr));
  expect_irq(IrqEccCorr, 1'b0, "cleared");
  send_read(addrs[4], 8'd205);
  expect_read(8'd205, mark_rsp, RspCorrected, datas[4], 1'b1, "again");
  expect_irq(IrqEccCorr, 1'b1, "raised again");
  expect_irq(IrqEccUncorr, 1'b0, "not raised by a corrected burst");
  wait_quiet(10000);
endtask

// Injection with many writes in flight. The reference model places each
// injection on the write burst that leaves first on DFI, and every read of
// the pool is checked against it.
task automatic inject_round(addr_t pool[$], int unsigned requests);
  for (int k = 0; k < requests; k++) begin
    addr_t a = pool[$urandom_range(0, pool.size() - 1)];
    if ($urandom_range(1, 100) <= 40) begin
      host_read(a);
    end else begin
      mask_t m = ($urandom_range(1, 100) <= 30) ? random_partial_mask() : '1;
      host_write(a, random_data(), m);
    end
  end
endtask

task automatic read_pool(addr_t pool[$]);
  foreach (pool[i]) host_read(pool[i]);
  wait_quiet(40000);
endtask

task automatic test_ecc_inject_many();
  addr_t       pool[$];
  data_t       datas[$];
  int unsigned placed0;
  int unsigned placed;
  int unsigned lost;
  bit          armed;
  logic [39:0] bits;
  int unsigned beat;

  bring_up(CtrlReset);
  init_bursts(48, pool, datas);
  models_inject_counts(placed0, lost, armed);

  // Once: one bit of one beat, data or check
  for (int round = 0; round < 6; round++) begin
    beat = $urandom_range(0, 7);
    bits = 40'(1) << $urandom_range(0, 39);
    reg_write(RegEccInjData, bits[31:0]);
    reg_write(RegEccInjCheck, 32'(bits[39:32]));
    models_inject(1'b0, beat, bits);
    reg_write(RegEccInj, 32'(beat << 4) | 32'h1);
    inject_round(pool, 48);
    wait_quiet(40000);
    expect_reg(RegEccInj, 32'(beat << 4), '1, "ECC_INJ.ENABLE cleared after one burst");
    read_pool(pool);
  end
  models_inject_counts(placed, lost, armed);
  if (placed - placed0 != 6) tb_fail($sformatf("%0d one-shot injections placed, 6 made", placed - placed0));

  // Continuous: two data bits (uncorrectable), then one check bit
  for (int round = 0; round < 2; round++) begin
    beat = $urandom_range(0, 7);
    bits = (round == 0) ? (40'h3 << $urandom_range(0, 30)) : (40'(1) << $urandom_range(32, 39));
    reg_write(RegEccInjData, bits[31:0]);
    reg_write(RegEccInjCheck, 32'(bits[39:32]));
    models_inject(1'b1, beat, bits);
    reg_write(RegEccInj, 32'(beat << 4) | 32'h3);
    inject_round(pool, 64);
    wait_quiet(40000);
    reg_write(RegEccInj, 32'h0);
    models_inject_off();
    read_pool(pool);
  end

  // Clean writes after the injection stopped
  foreach (pool[i]) host_write(pool[i], random_data(), '1);
  wait_quiet(40000);
  read_pool(pool);

  models_inject_counts(placed, lost, armed);
  tb_note($sformatf("%0d injected bursts, %0d the model could not place", placed - placed0, lost));
  if (lost != 0) tb_fail($sformatf("%0d injected bursts matched no write of the model", lost));
endtask
