// Ordering rules of the read and write queues

// Ids the tests choose: 1 to 199 for checked requests, 200 to 255 for
// background traffic next to them. The host model's own ids may still meet
// them, so tests that check by id send no traffic with automatic ids alongside.
id_t id_counter = 8'd0;
id_t bg_id_counter = 8'd200;

function automatic id_t next_id();
  id_counter = (id_counter >= 199) ? 8'd1 : id_counter + 1;
  return id_counter;
endfunction

function automatic id_t next_bg_id();
  bg_id_counter = (bg_id_counter == 255) ? 8'd200 : bg_id_counter + 1;
  return bg_id_counter;
endfunction

// The k-th of a set of distinct addresses spread over the banks and rows
int unsigned spread_row_base = 0;
bit          spread_seeded = 1'b0;

function automatic addr_t spread_addr(int unsigned k);
  return unmap_addr(4'(k % 16), 17'((spread_row_base + k / 16) % 65536), 7'((k * 37) % 128));
endfunction

// Distinct addresses written with known data and settled in the DRAM. Each
// call takes rows that earlier calls did not use.
task automatic init_bursts(int unsigned count, output addr_t addrs[$], output data_t datas[$]);
  addrs.delete();
  datas.delete();
  if (!spread_seeded) begin
    spread_row_base = $urandom_range(0, 32767);
    spread_seeded = 1'b1;
  end
  for (int i = 0; i < count; i++) begin
    addrs.push_back(spread_addr(i));
    datas.push_back(random_data());
    send_write(addrs[i], datas[i], '1, next_id());
  end
  spread_row_base += (count + 15) / 16 + 1;
  wait_quiet(20000 + 20 * count);
endtask

// The stored burst holds the data with good check bytes
task automatic expect_stored(addr_t addr, data_t data, string what);
  logic [7:0][39:0] beats;
  bit               written;
  peek(addr, beats, written);
  for (int b = 0; b < BurstBeats; b++) begin
    if (!written || beats[b][31:0] !== beat_of(data, b) ||
        beats[b][39:32] !== ecc_encode(beat_of(data, b))) begin
      tb_fail($sformatf("%s: %h beat %0d stored %h, expected data %h", what, addr, b, beats[b],
                        beat_of(data, b)));
      break;
    end
  end
endtask

// A read right behind a full write is answered from the write queue
task automatic test_order_forward();
  addr_t  addrs[$];
  data_t  datas[$];
  longint fwd_before;
  longint fwd_after;
  int     mark_rsp;
  int     mark_cmd;

  bring_up(CtrlReset);
  init_bursts(32, addrs, datas);
  read_counter(RegForwards, fwd_before);

  // Back to back: the write entry is full when the read reaches stage 2
  mark_rsp = rsp_log.size();
  mark_cmd = cmd_mark();
  foreach (addrs[i]) begin
    id_t rid;
    datas[i] = random_data();
    send_write(addrs[i], datas[i], '1, next_id());
    rid = next_id();
    send_read(addrs[i], rid);
    expect_read(rid, mark_rsp, RspOkay, datas[i], 1'b1, $sformatf("forward %0d", i));
  end
  wait_quiet(10000);
  read_counter(RegForwards, fwd_after);
  if (fwd_after - fwd_before != addrs.size()) begin
    tb_fail($sformatf("FORWARDS rose by %0d for %0d forwarded reads", fwd_after - fwd_before,
                      addrs.size()));
  end
  foreach (addrs[i]) begin
    if (count_col(addrs[i], 1'b0, mark_cmd) != 0) tb_fail("DRAM read for a forwarded read");
    expect_stored(addrs[i], datas[i], "after forwards");
  end

  // A read sent once the write command is seen may be forwarded or read
  // from the DRAM; the data is the write's either way
  foreach (addrs[i]) begin
    int  index;
    id_t rid = next_id();
    datas[i] = random_data();
    mark_cmd = cmd_mark();
    mark_rsp = rsp_log.size();
    send_write(addrs[i], datas[i], '1, next_id());
    wait_col(addrs[i], 1'b1, mark_cmd, 2000, index);
    if (index < 0) tb_fail("write command never seen");
    send_read(addrs[i], rid);
    expect_read(rid, mark_rsp, RspOkay, datas[i], 1'b1, $sformatf("read after the write command %0d", i));
  end
  wait_quiet(10000);
endtask

// A read behind a partial write waits for the fill and the write, then reads the DRAM
task automatic test_order_partial_read();
  addr_t  addrs[$];
  data_t  datas[$];
  id_t    rids[$];
  longint fwd_before;
  longint fwd_after;
  int     mark_rsp;
  int     mark_cmd;

  bring_up(CtrlReset);
  init_bursts(24, addrs, datas);
  read_counter(RegForwards, fwd_before);
  mark_rsp = rsp_log.size();
  mark_cmd = cmd_mark();
  foreach (addrs[i]) begin
    mask_t m = random_partial_mask();
    data_t d = random_data();
    id_t   rid = next_id();
    send_write(addrs[i], d, m, next_id());
    send_read(addrs[i], rid);
    datas[i] = merge_data(datas[i], d, m);
    rids.push_back(rid);
  end
  foreach (addrs[i]) begin
    expect_read(rids[i], mark_rsp, RspOkay, datas[i], 1'b1, $sformatf("read behind partial write %0d", i));
  end
  wait_quiet(10000);
  read_counter(RegForwards, fwd_after);
  if (fwd_after != fwd_before) tb_fail("a read behind an unfilled write was forwarded");

  // Fill read, write, then the dependent read, in that order on the DFI
  foreach (addrs[i]) begin
    int fill = find_col(addrs[i], 1'b0, mark_cmd);
    int write = find_col(addrs[i], 1'b1, mark_cmd);
    int host = (fill < 0) ? -1 : find_col(addrs[i], 1'b0, fill + 1);
    if (fill < 0 || write < 0 || host < 0) begin
      tb_fail($sformatf("address %h: fill %0d write %0d read %0d in the command log", addrs[i], fill,
                        write, host));
    end else if (!(fill < write && write < host)) begin
      tb_fail($sformatf("address %h: fill, write and read out of order (%0d %0d %0d)", addrs[i],
                        cmd_log[fill].cycle, cmd_log[write].cycle, cmd_log[host].cycle));
    end
    if (count_col(addrs[i], 1'b0, mark_cmd) != 2 || count_col(addrs[i], 1'b1, mark_cmd) != 1) begin
      tb_fail($sformatf("address %h: %0d reads and %0d writes, expected 2 and 1", addrs[i],
                        count_col(addrs[i], 1'b0, mark_cmd), count_col(addrs[i], 1'b1, mark_cmd)));
    end
    expect_stored(addrs[i], datas[i], "after the partial write");
  end
endtask

// Writes that meet an unpicked write entry merge into it
task automatic test_order_merge();
  addr_t addrs[$];
  data_t datas[$];
  id_t   rids[$];
  bit    strict[$];
  int    mark_rsp;
  int    mark_cmd;

  bring_up(CtrlReset);
  init_bursts(32, addrs, datas);
  mark_cmd = cmd_mark();
  foreach (addrs[i]) begin
    int unsigned merges = 2 + (i % 3);
    mask_t       seen = '0;
    // Once the mask is full the entry may become a write candidate, and a
    // later write may then take an entry of its own
    strict.push_back(1'b1);
    for (int k = 0; k < merges; k++) begin
      mask_t m;
      data_t d = random_data();
      case (i % 4)
        0: m = random_partial_mask();
        // Two halves that make the mask full while the fill is in flight
        1: m = (k % 2 == 0) ? 32'h0000_FFFF : 32'hFFFF_0000;
        // A full write merging into a partial one
        2: m = (k == 0) ? random_partial_mask() : '1;
        default: m = mask_t'(32'h1 << $urandom_range(0, 31));
      endcase
      if (seen == '1) strict[i] = 1'b0;
      seen |= m;
      send_write(addrs[i], d, m, next_id());
      datas[i] = merge_data(datas[i], d, m);
    end
  end
  wait_quiet(20000);
  foreach (addrs[i]) begin
    int writes = count_col(addrs[i], 1'b1, mark_cmd);
    if (strict[i] ? (writes != 1) : (writes < 1)) begin
      tb_fail($sformatf("address %h written %0d times, the writes should have merged", addrs[i],
                        count_col(addrs[i], 1'b1, mark_cmd)));
    end
    if (count_col(addrs[i], 1'b0, mark_cmd) > 1) tb_fail("more than one fill for merged writes");
    expect_stored(addrs[i], datas[i], "merged writes");
  end
  mark_rsp = rsp_log.size();
  foreach (addrs[i]) begin
    id_t rid = next_id();
    send_read(addrs[i], rid);
    rids.push_back(rid);
  end
  foreach (addrs[i]) expect_read(rids[i], mark_rsp, RspOkay, datas[i], 1'b1, "read of merged data");
  wait_quiet(10000);
endtask

// A write behind a read of its address never changes what the read returns
task automatic test_order_war();
  addr_t addrs[$];
  data_t datas[$];
  int    mark_rsp;
  int    mark_cmd;

  bring_up(CtrlReset);
  init_bursts(32, addrs, datas);
  mark_rsp = rsp_log.size();
  mark_cmd = cmd_mark();
  foreach (addrs[i]) begin
    id_t   r1 = next_id();
    id_t   r2 = next_id();
    id_t   r3 = next_id();
    data_t d = random_data();
    mask_t m = (i % 2 == 0) ? '1 : random_partial_mask();
    data_t merged = merge_data(datas[i], d, m);
    send_read(addrs[i], r1);
    send_read(addrs[i], r2);
    send_write(addrs[i], d, m, next_id());
    send_read(addrs[i], r3);
    expect_read(r1, mark_rsp, RspOkay, datas[i], 1'b1, "first read before the write");
    expect_read(r2, mark_rsp, RspOkay, datas[i], 1'b1, "second read before the write");
    expect_read(r3, mark_rsp, RspOkay, merged, 1'b1, "read after the write");
    datas[i] = merged;
  end
  wait_quiet(10000);
  foreach (addrs[i]) begin
    int first_read = find_col(addrs[i], 1'b0, mark_cmd);
    int write = find_col(addrs[i], 1'b1, mark_cmd);
    if (write >= 0 && first_read >= 0 && write < first_read) begin
      tb_fail($sformatf("address %h written before the earlier read", addrs[i]));
    end
    expect_stored(addrs[i], datas[i], "after write after read");
  end
endtask

// Chains of four to eight mixed requests to one address, with and without
// backpressure, checked by the reference model and against the testbench's
// own expectation
task automatic test_order_chain();
  addr_t addrs[$];
  data_t datas[$];
  id_t   rids[$];
  data_t expect_data[$];
  int    mark_rsp;

  bring_up(CtrlReset);
  init_bursts(6, addrs, datas);
  mark_rsp = rsp_log.size();
  for (int chain = 0; chain < 400; chain++) begin
    int unsigned which = $urandom_range(0, addrs.size() - 1);
    int unsigned length = $urandom_range(4, 8);

    if (chain == 100) host_ready(40, 40);
    if (chain == 200) host_gap(30);
    if (chain == 300) begin
      host_ready(100, 100);
      host_gap(0);
    end
    for (int k = 0; k < length; k++) begin
      int unsigned kind = $urandom_range(0, 2);
      if (kind == 0) begin
        id_t rid = next_id();
        send_read(addrs[which], rid);
        rids.push_back(rid);
        expect_data.push_back(datas[which]);
      end else begin
        mask_t m = (kind == 1) ? '1 : random_partial_mask();
        data_t d = random_data();
        send_write(addrs[which], d, m, next_id());
        datas[which] = merge_data(datas[which], d, m);
      end
    end

    // Four chains in flight at a time, on the same or different addresses
    if (chain % 4 == 3) begin
      foreach (rids[k]) begin
        expect_read(rids[k], mark_rsp, RspOkay, expect_data[k], 1'b1,
                    $sformatf("chain %0d read %0d", chain, k));
      end
      rids.delete();
      expect_data.delete();
      mark_rsp = rsp_log.size();
    end
  end
  wait_quiet(20000);
  foreach (addrs[i]) expect_stored(addrs[i], datas[i], "after the chains");
endtask

// A write that reaches stage 2 around the pick of a full write to its
// address: it merges only if the write was not picked yet
task automatic test_order_merge_blocked();
  addr_t addrs[$];
  data_t datas[$];
  int    merged = 0;
  int    separate = 0;

  bring_up(CtrlReset);
  init_bursts(48, addrs, datas);
  foreach (addrs[i]) begin
    int unsigned delay = i % 16;
    int          mark_cmd = cmd_mark();
    int          mark_rsp = rsp_log.size();
    data_t       d1 = random_data();
    data_t       d2 = random_data();
    mask_t       m2 = random_partial_mask();
    id_t         rid = next_id();
    longint      accepted;

    // A busy bank for one pass in three, so that the pick comes later
    if (i >= 16 && i < 32) begin
      for (int k = 0; k < 6; k++) send_read(addrs[(i + 1) % 48], next_id());
    end
    accepted = n_wr_accepted;
    send_write(addrs[i], d1, '1, next_id());
    while (n_wr_accepted == accepted) wait_cycles(1);
    wait_cycles(delay);
    send_write(addrs[i], d2, m2, next_id());
    send_read(addrs[i], rid);
    datas[i] = merge_data(d1, d2, m2);
    expect_read(rid, mark_rsp, RspOkay, datas[i], 1'b1, $sformatf("read after a write %0d cycles later", delay));
    wait_quiet(10000);
    expect_stored(addrs[i], datas[i], "write meeting a picked write");
    case (count_col(addrs[i], 1'b1, mark_cmd))
      1: merged++;
      2: separate++;
      default: tb_fail($sformatf("address %h written %0d times", addrs[i], count_col(addrs[i], 1'b1, mark_cmd)));
    endcase
  end
  tb_note($sformatf("second write merged %0d times, took its own entry %0d times", merged, separate));
  if (merged == 0 || separate == 0) tb_fail("the sweep did not reach both sides of the pick");
endtask
