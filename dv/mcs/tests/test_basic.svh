// Initialization, write and read, register map, decode errors

// Initialization by hand through the firmware queue, watched on the DFI
task automatic test_init_fwq();
  logic [31:0] v;
  int          mark;
  int          mrs_seen = 0;
  addr_t       a = 28'h0123_456;

  // Nothing runs and no request is taken before firmware acts
  expect_reg(RegCmdqStatus, 32'h0, 32'h7F, "CMDQ_STATUS after reset");
  expect_reg(RegCtrl, CtrlReset, 32'h1FF, "CTRL after reset");
  models_set_map(CtrlReset);
  send_read(a, 8'h11);
  wait_cycles(100);
  if (n_accepted != 0) tb_fail("host request accepted while INIT_DONE is 0");
  if (dfi_cmd[0].cke !== 1'b0 || dfi_cmd[0].reset_n !== 1'b0) begin
    tb_fail("cke or reset_n high before the firmware set them");
  end
  if (cmd_log.size() != 0) tb_fail("DRAM command before initialization");

  // The initialization sequence
  mark = cmd_mark();
  fw_push(FwResetN, 3'd0, 24'd1);
  fw_push(FwWait, 3'd0, 24'd300);
  fw_push(FwCke, 3'd0, 24'd1);
  fw_push(FwWait, 3'd0, 24'd150);
  for (int i = 0; i < NumMrs; i++) fw_push(FwMrs, InitMr[i], 24'(InitMrValue[i]));
  fw_push(FwZqcl, 3'd0, 24'd0);
  reg_read(RegCmdqStatus, v);
  if (!v[4] || v[3:0] == 0) tb_fail($sformatf("CMDQ_STATUS %h while the queue runs", v));
  reg_read(RegStatus, v);
  if (!v[StatusCmdqBusy]) tb_fail("STATUS.CMDQ_BUSY low while the queue runs");
  fw_wait_done(20000);
  expect_reg(RegCmdqStatus, 32'h60, 32'h7F, "CMDQ_STATUS after initialization (CKE, RESET_N)");
  expect_irq(IrqCmdqDone, 1'b1, "after the last entry");

  // reset_n before cke, the precharge-all first, then the MRS entries in order and ZQCL
  if (reset_n_rise_cycle < 0 || cke_rise_cycle < 0 || cke_rise_cycle <= reset_n_rise_cycle) begin
    tb_fail($sformatf("reset_n rose at %0d and cke at %0d", reset_n_rise_cycle, cke_rise_cycle));
  end
  if (cmd_log.size() <= mark || cmd_log[mark].cmd != MonPrea) begin
    tb_fail("the first command after initialization starts is not a precharge-all");
  end
  for (int i = mark; i < cmd_log.size(); i++) begin
    if (cmd_log[i].cycle < cke_rise_cycle) tb_fail("command while cke was low");
    if (cmd_log[i].cmd == MonMrs) begin
      logic [2:0]  mr = {cmd_log[i].bank[2], cmd_log[i].bank[1:0]};
      logic [13:0] value = cmd_log[i].address[13:0];
      if (mrs_seen < NumMrs && (mr != InitMr[mrs_seen] || value != InitMrValue[mrs_seen])) begin
        tb_fail($sformatf("MRS %0d wrote MR%0d = %h, pushed MR%0d = %h", mrs_seen, mr, value,
                          InitMr[mrs_seen], InitMrValue[mrs_seen]));
      end
      if (cmd_log[i].address[17] !== 1'b0) tb_fail("MRS with address[17] set");
      mrs_seen++;
    end
    if (cmd_log[i].cmd == MonZqcl && mrs_seen != NumMrs) tb_fail("ZQCL before the last MRS");
  end
  if (mrs_seen != NumMrs) tb_fail($sformatf("%0d MRS commands, %0d pushed", mrs_seen, NumMrs));
  if (count_cmd(MonZqcl, mark) != 1) tb_fail("no ZQCL after the MRS entries");

  // The done cause reaches irq_o once enabled, and clears on a write of 1
  if (irq !== 1'b0) tb_fail("irq_o high with no cause enabled");
  reg_write(RegIrqEnable, 32'd1 << IrqCmdqDone);
  wait_cycles(3);
  if (irq !== 1'b1) tb_fail("irq_o low with CMDQ_DONE set and enabled");
  reg_write(RegIrqStatus, 32'd1 << IrqCmdqDone);
  wait_cycles(3);
  if (irq !== 1'b0) tb_fail("irq_o high after CMDQ_DONE was cleared");
  expect_irq(IrqCmdqDone, 1'b0, "after the clear");
  reg_write(RegIrqEnable, 32'd0);

  // INIT_DONE lets the waiting read in
  set_ctrl(CtrlReset | (32'd1 << CtrlInitDone));
  expect_read(8'h11, 0, RspOkay, '0, 1'b1, "read held through initialization");
  wait_quiet(5000);
  expect_reg(RegReads, 32'd1, '1, "READS");
endtask

// A few writes and reads, the DRAM contents checked against the specification's code
task automatic test_write_read();
  addr_t       addrs[$];
  data_t       datas[$];
  int          mark;
  logic [31:0] v;

  bring_up(CtrlReset);
  for (int b = 0; b < 16; b++) begin
    addrs.push_back(unmap_addr(4'(b), 17'($urandom_range(0, 65535)), 7'($urandom_range(0, 127))));
    datas.push_back(random_data());
  end
  mark = rsp_log.size();
  foreach (addrs[i]) send_write(addrs[i], datas[i], '1, id_t'(i));
  wait_quiet(5000);
  foreach (addrs[i]) send_read(addrs[i], id_t'(100 + i));
  foreach (addrs[i]) begin
    expect_read(id_t'(100 + i), mark, RspOkay, datas[i], 1'b1, $sformatf("read %0d", i));
  end
  wait_quiet(5000);

  // Stored beats: data in bits 31:0, the check byte in 39:32
  foreach (addrs[i]) begin
    logic [7:0][39:0] beats;
    bit               written;
    peek(addrs[i], beats, written);
    if (!written) tb_fail($sformatf("address %h not written in the rank model", addrs[i]));
    for (int b = 0; b < BurstBeats; b++) begin
      if (beats[b][31:0] !== beat_of(datas[i], b) ||
          beats[b][39:32] !== ecc_encode(beats[b][31:0])) begin
        tb_fail($sformatf("address %h beat %0d stored %h, expected %h with check %h", addrs[i], b,
                          beats[b], beat_of(datas[i], b), ecc_encode(beat_of(datas[i], b))));
      end
    end
  end

  // Partial writes merge with the stored data
  foreach (addrs[i]) begin
    mask_t m = random_partial_mask();
    data_t d = random_data();
    send_write(addrs[i], d, m, id_t'(i));
    datas[i] = merge_data(datas[i], d, m);
  end
  mark = rsp_log.size();
  foreach (addrs[i]) send_read(addrs[i], id_t'(100 + i));
  foreach (addrs[i]) begin
    expect_read(id_t'(100 + i), mark, RspOkay, datas[i], 1'b1, $sformatf("merged read %0d", i));
  end
  wait_quiet(5000);
  expect_reg(RegReads, 32'd32, '1, "READS");
  expect_reg(RegWrites, 32'd32, '1, "WRITES");
  reg_read(RegMaxRdLatency, v);
  if (v == 0) tb_fail("MAX_RD_LATENCY is 0 after reads");
endtask

// Reset values, field widths, read-only and unmapped addresses
typedef struct {
  logic [ApbAw-1:0] addr;
  logic [31:0]      reset_value;
  logic [31:0]      mask;
} reg_rw_t;

task automatic test_reg_map();
  reg_rw_t     rw[$];
  logic [31:0] ro_addr[$];
  logic [31:0] unmapped[$];
  logic [31:0] v;
  bit          err;

  // Read-write registers with their reset values and field masks
  rw.push_back('{RegTim0, 32'h130D_0606, 32'h7F7F_3F3F});
  rw.push_back('{RegTim1, 32'h0421_0921, 32'h0F77_3FFF});
  rw.push_back('{RegTim2, 32'h0408_060B, 32'h1F1F_1F3F});
  rw.push_back('{RegTim3, 32'h2007_208C, 32'h7F3F_F3FF});
  rw.push_back('{RegTim4, 32'h0080_0C30, 32'h03FF_FFFF});
  rw.push_back('{RegPhase, 32'h0000_0021, 32'h0000_0333});
  rw.push_back('{RegDfiTiming, 32'h0010_0E04, 32'h073F_1F1F});
  rw.push_back('{RegRdTimeout, 32'd64, 32'h0000_00FF});
  rw.push_back('{RegPolicy, 32'h0040_040C, 32'h00FF_1F1F});
  rw.push_back('{RegAgeLimit, 32'd256, 32'h0000_FFFF});
  rw.push_back('{RegRefCtrl, 32'd4, 32'h0000_000F});
  rw.push_back('{RegZqInterval, 32'd400_000, 32'h00FF_FFFF});
  rw.push_back('{RegWinLimit, 32'd262_144, 32'h00FF_FFFF});
  rw.push_back('{RegScrubInterval, 32'd4096, 32'h00FF_FFFF});
  rw.push_back('{RegScrubStart, 32'd0, 32'h0FFF_FFFF});
  rw.push_back('{RegScrubEnd, 32'h07FF_FFFF, 32'h0FFF_FFFF});
  rw.push_back('{RegEccInj, 32'd0, 32'h0000_0073});
  rw.push_back('{RegEccInjData, 32'd0, 32'hFFFF_FFFF});
  rw.push_back('{RegEccInjCheck, 32'd0, 32'h0000_00FF});
  rw.push_back('{RegIrqEnable, 32'd0, 32'h0000_07FF});
  rw.push_back('{RegCmdqArg, 32'd0, 32'h00FF_FFFF});
  rw.push_back('{RegCtrl, CtrlReset, 32'h0000_01FF});

  ro_addr = '{
    RegId, RegStatus, RegCeCount, RegUeCount, RegCeFirstAddr, RegCeFirstInfo, RegCeLastAddr,
    RegCeLastInfo, RegUeFirstAddr, RegUeFirstInfo, RegUeLastAddr, RegUeLastInfo, RegCmdqStatus,
    RegReads, RegWrites, RegForwards, RegRowHits, RegRowMisses, RegRowConflicts, RegRefCount,
    RegRefTicks, RegWindows, RegMaxRdLatency, RegDecodeErrors, RegRefLateCount, RegRdTimeouts,
    RegScrubs, RegPoisoned
  };
  unmapped = '{
    32'h014, 32'h018, 32'h01C, 32'h078, 32'h07C, 32'h0AC, 32'h0B0, 32'h0FC, 32'h140, 32'h200,
    32'h800, 32'hFFC
  };

  // Reset values
  expect_reg(RegId, 32'h4D43_5331, '1, "ID");
  foreach (rw[i]) expect_reg(rw[i].addr, rw[i].reset_value, '1, "reset value");
  foreach (ro_addr[i]) begin
    if (ro_addr[i] != RegId && ro_addr[i] != RegStatus) begin
      expect_reg(12'(ro_addr[i]), 32'd0, '1, "read-only reset value");
    end
  end
  expect_reg(RegIrqStatus, 32'd0, '1, "IRQ_STATUS after reset");
  reg_read(RegStatus, v);
  if (!v[StatusIdle] || v[20:8] != 0 || credit_of(v) != 0 || v[StatusPhymstrAck] ||
      v[StatusPhyupdAck] || v[StatusCmdqBusy]) begin
    tb_fail($sformatf("STATUS after reset %h", v));
  end

  // Every read-write field takes ones and zeros, unused bits read zero
  foreach (rw[i]) begin
    if (rw[i].addr == RegCtrl) continue;
    u_apb.write(rw[i].addr, 32'hFFFF_FFFF, err);
    if (err) tb_fail($sformatf("PSLVERR on a write to %h", rw[i].addr));
    expect_reg(rw[i].addr, rw[i].mask, '1, "all ones written");
    u_apb.write(rw[i].addr, 32'h0, err);
    expect_reg(rw[i].addr, 32'h0, '1, "zero written");
    reg_write(rw[i].addr, rw[i].reset_value);
  end
  // CTRL without INIT_DONE, so that nothing starts
  reg_write(RegCtrl, 32'hFFFF_FFFE);
  expect_reg(RegCtrl, 32'h0000_01FE, '1, "CTRL ones");
  reg_write(RegCtrl, CtrlReset);
  expect_reg(RegCtrl, CtrlReset, '1, "CTRL restored");

  // Writes to read-only registers: PSLVERR and no change
  foreach (ro_addr[i]) begin
    logic [31:0] value_before;
    logic [31:0] value_after;
    if (ro_addr[i] == RegStatus) continue;
    reg_read(12'(ro_addr[i]), value_before);
    u_apb.write(12'(ro_addr[i]), 32'hA5A5_5A5A, err);
    if (!err) tb_fail($sformatf("no PSLVERR on a write to read-only %h", ro_addr[i]));
    reg_read(12'(ro_addr[i]), value_after);
    if (value_after !== value_before) tb_fail($sformatf("write to read-only %h changed it", ro_addr[i]));
  end
  u_apb.write(RegStatus, 32'hFFFF_FFFF, err);
  if (!err) tb_fail("no PSLVERR on a write to STATUS");

  // Unmapped addresses: PSLVERR both ways, and a write lands nowhere
  foreach (unmapped[i]) begin
    u_apb.read(12'(unmapped[i]), v, err);
    if (!err) tb_fail($sformatf("no PSLVERR on a read of unmapped %h", unmapped[i]));
    u_apb.write(12'(unmapped[i]), 32'hFFFF_FFFF, err);
    if (!err) tb_fail($sformatf("no PSLVERR on a write to unmapped %h", unmapped[i]));
  end
  foreach (rw[i]) expect_reg(rw[i].addr, rw[i].reset_value, '1, "after unmapped writes");

  // Write-only registers take a write without error; a read is not an error either
  for (int i = 0; i < 2; i++) begin
    logic [ApbAw-1:0] wo = (i == 0) ? RegEccClear : RegPerfClear;
    u_apb.write(wo, 32'h1, err);
    if (err) tb_fail($sformatf("PSLVERR on a write to write-only %h", wo));
    u_apb.read(wo, v, err);
    if (err) tb_fail($sformatf("PSLVERR on a read of write-only %h", wo));
  end

  // A push into a full firmware queue: PSLVERR, CMDQ_ERR and no change. The
  // queue runs with cke low, so long waits keep it full.
  begin
    int  accepted = 0;
    bit  refused = 1'b0;
    for (int i = 0; i < CmdqDepth + 2 && !refused; i++) begin
      fw_push_err(FwWait, 3'd0, 24'd4000, err);
      if (err) refused = 1'b1;
      else accepted++;
    end
    if (!refused) tb_fail($sformatf("%0d pushes accepted into an eight-entry queue", accepted));
    if (accepted < CmdqDepth) tb_fail($sformatf("push refused after %0d entries", accepted));
    expect_irq(IrqCmdqErr, 1'b1, "after the refused push");
    reg_read(RegCmdqStatus, v);
    if (v[3:0] > CmdqDepth || !v[4]) tb_fail($sformatf("CMDQ_STATUS %h with a full queue", v));
    expect_irq(IrqCmdqDone, 1'b0, "while the queue runs");
    fw_wait_done((accepted + 1) * 4200);
    expect_irq(IrqCmdqDone, 1'b1, "after the waits");
    reg_write(RegIrqStatus, (32'd1 << IrqCmdqErr));
    expect_irq(IrqCmdqErr, 1'b0, "after clearing CMDQ_ERR");
    expect_irq(IrqCmdqDone, 1'b1, "CMDQ_DONE kept by a clear of another bit");
  end

  // APB write strobes are ignored: a write with no strobes writes the word
  force pstrb = 4'b0000;
  reg_write(RegAgeLimit, 32'd77);
  release pstrb;
  expect_reg(RegAgeLimit, 32'd77, '1, "write with PSTRB 0");
  reg_write(RegAgeLimit, 32'd256);
endtask

// Decode errors: immediate answers, no DRAM access, the counter and the cause
task automatic test_decode_err();
  addr_t       bad[$];
  addr_t       good;
  int          mark_rsp;
  int          mark_ack;
  int          mark_cmd;
  data_t       d = random_data();

  bring_up(CtrlReset & ~(32'd1 << CtrlRows128k));
  bad = '{28'h800_0000, 28'h800_0005, 28'hFFF_FFFF, 28'hC12_3456};
  good = 28'h7FF_FFFF;
  reg_write(RegIrqEnable, 32'd1 << IrqDecodeErr);
  mark_rsp = rsp_log.size();
  mark_ack = ack_log.size();
  mark_cmd = cmd_mark();
  foreach (bad[i]) begin
    send_read(bad[i], id_t'(i));
    send_write(bad[i], d, '1, id_t'(16 + i));
  end
  foreach (bad[i]) begin
    rsp_rec_t r;
    ack_rec_t k;
    bit       found;
    expect_read(id_t'(i), mark_rsp, RspDecodeErr, '0, 1'b1, $sformatf("read of %h", bad[i]));
    wait_rsp(id_t'(i), mark_rsp, 100, r, found);
    if (found && r.cycle - r.accept_cycle > 8) begin
      tb_fail($sformatf("decode error answered %0d cycles after acceptance", r.cycle - r.accept_cycle));
    end
    wait_ack(id_t'(16 + i), mark_ack, 1000, k, found);
    if (!found || k.status != AckDecodeErr) tb_fail($sformatf("write to %h not AckDecodeErr", bad[i]));
  end
  wait_cycles(200);
  for (int i = mark_cmd; i < cmd_log.size(); i++) begin
    if (cmd_log[i].cmd inside {MonAct, MonRd, MonWr}) tb_fail("DRAM access for a decode error");
  end
  expect_reg(RegDecodeErrors, 32'(2 * bad.size()), '1, "DECODE_ERRORS");
  expect_irq(IrqDecodeErr, 1'b1, "after decode errors");
  wait_cycles(2);
  if (irq !== 1'b1) tb_fail("irq_o low with DECODE_ERR enabled");
  reg_write(RegIrqStatus, 32'd1 << IrqDecodeErr);
  wait_cycles(3);
  if (irq !== 1'b0) tb_fail("irq_o high after DECODE_ERR was cleared");

  // The last address below the capacity is an ordinary one, and decode errors
  // between requests to it change nothing
  mark_rsp = rsp_log.size();
  send_write(good, d, '1, 8'd40);
  send_read(bad[0], 8'd41);
  send_write(bad[1], ~d, '1, 8'd42);
  send_read(good, 8'd43);
  expect_read(8'd43, mark_rsp, RspOkay, d, 1'b1, "read below the capacity");
  expect_read(8'd41, mark_rsp, RspDecodeErr, '0, 1'b1, "decode error between");

  // With ROWS_128K the same addresses are inside the capacity
  wait_quiet(5000);
  set_ctrl(ctrl_now | (32'd1 << CtrlRows128k));
  mark_rsp = rsp_log.size();
  foreach (bad[i]) send_write(bad[i], d ^ data_t'(i), '1, id_t'(60 + i));
  foreach (bad[i]) send_read(bad[i], id_t'(70 + i));
  foreach (bad[i]) begin
    expect_read(id_t'(70 + i), mark_rsp, RspOkay, d ^ data_t'(i), 1'b1,
                $sformatf("read of %h with ROWS_128K", bad[i]));
  end
  wait_quiet(5000);
  expect_reg(RegDecodeErrors, 32'(2 * bad.size() + 2), '1, "DECODE_ERRORS at the end");
  reg_write(RegIrqEnable, 32'd0);
endtask

// The testbench's own address map and ECC helpers against the reference
// model's and the package's, with no traffic
task automatic test_tb_helpers();
  logic [31:0] saved = ctrl_now;
  for (int map = 0; map < 4; map++) begin
    ctrl_now = CtrlReset | (map[0] ? (32'd1 << CtrlMapStream) : 0) | (map[1] ? (32'd1 << CtrlMapHash) : 0);
    for (int i = 0; i < 2000; i++) begin
      addr_t      a = addr_t'({$urandom, $urandom});
      tb_dram_t   d = map_addr(a);
      dram_addr_t m = cpt_mcs_dv_pkg::map_address(a, map[0], map[1]);
      if (d.bank != m.bank || d.row != m.row || d.col != m.col) begin
        tb_fail($sformatf("map %0d: %h maps to %h here and %h in the model", map, a, d, m));
      end
      if (unmap_addr(d.bank, d.row, d.col) != a) tb_fail($sformatf("map %0d: %h does not map back", map, a));
    end
  end
  ctrl_now = saved;

  for (int i = 0; i < 4000; i++) begin
    logic [31:0] x = (i < 32) ? (32'd1 << i) : $urandom;
    if (ecc_encode(x) != cpt_mcs_dv_pkg::ecc_check_byte(x) || ecc_encode(x) != ecc_check(x)) begin
      tb_fail($sformatf("check byte of %h: %h here, %h in the model, %h in the package", x,
                        ecc_encode(x), cpt_mcs_dv_pkg::ecc_check_byte(x), ecc_check(x)));
    end
  end

  // Single flips give distinct odd syndromes, double flips even nonzero ones
  for (int i = 0; i < BeatW; i++) begin
    if ($countones(flip_syndrome(i)) % 2 != 1) tb_fail($sformatf("column of bit %0d has even weight", i));
    for (int j = i + 1; j < BeatW; j++) begin
      logic [7:0] s = flip_syndrome(i) ^ flip_syndrome(j);
      if (s == 0 || $countones(s) % 2 != 0) tb_fail($sformatf("bits %0d and %0d: syndrome %h", i, j, s));
    end
  end
endtask
