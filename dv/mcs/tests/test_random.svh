// Random traffic against the reference model

// Response backpressure that changes every few hundred cycles, until stopped
bit bp_stop = 1'b0;

task automatic backpressure(int unsigned period, bit allow_stall);
  while (!bp_stop) begin
    int unsigned choice = $urandom_range(0, allow_stall ? 4 : 3);
    case (choice)
      0: host_ready(100, 100);
      1: host_ready(50, 50);
      2: host_ready(20, 80);
      3: host_ready(80, 10);
      // Neither channel taken for a while: full slots and a full acknowledge queue
      default: host_ready(0, 0);
    endcase
    wait_cycles($urandom_range(period / 2, period));
  end
  host_ready(100, 100);
endtask

// Heavy collisions on a few addresses, partial writes, backpressure on both
// response channels, full queues and full response slots
task automatic test_rand_collide();
  traffic_t t = traffic_defaults();
  longint   forwards;

  bring_up(CtrlReset);
  bp_stop = 1'b0;
  fork
    backpressure(400, 1'b1);
  join_none
  for (int round = 0; round < 6; round++) begin
    t.requests = 1500;
    t.read_pct = 30 + 10 * round;
    t.partial_pct = 40;
    t.base = addr_t'($urandom_range(0, 32'h0FFF_0000));
    t.span = (round % 2 == 0) ? 64'd8 : 64'd65536;
    t.pool = (round % 2 == 0) ? 0 : 6;
    t.idle_pct = (round == 5) ? 5 : 0;
    t.idle_max = 40;
    run_traffic(t);
  end
  bp_stop = 1'b1;
  wait fork;
  wait_quiet(200000);
  read_counter(RegForwards, forwards);
  tb_note($sformatf("%0d reads forwarded", forwards));
  if (forwards == 0) tb_fail("no forward in a collision-heavy run");
endtask

// A longer mixed run over the whole address space
task automatic test_rand_long();
  traffic_t t = traffic_defaults();
  bring_up(CtrlReset);
  bp_stop = 1'b0;
  fork
    backpressure(2000, 1'b0);
  join_none
  t.requests = 20000;
  t.read_pct = 60;
  t.partial_pct = 25;
  t.span = 64'h1000_0000;
  t.idle_pct = 2;
  t.idle_max = 50;
  run_traffic(t);
  bp_stop = 1'b1;
  wait fork;
  wait_quiet(400000);
endtask

// Each address map, with the read data returned on a chosen phase
task automatic test_rand_map();
  string       map_name = "rbc";
  int unsigned rd_offset = 0;
  logic [31:0] ctrl = CtrlReset;
  traffic_t    t = traffic_defaults();

  void'($value$plusargs("MAP=%s", map_name));
  void'($value$plusargs("RD_PHASE_OFFSET=%d", rd_offset));
  case (map_name)
    "rbc": ;
    "stream": ctrl |= 32'd1 << CtrlMapStream;
    "hash": ctrl |= 32'd1 << CtrlMapHash;
    "stream_hash": ctrl |= (32'd1 << CtrlMapStream) | (32'd1 << CtrlMapHash);
    default: tb_fail($sformatf("unknown map '%s'", map_name));
  endcase
  models_rd_phase_offset(rd_offset);
  bring_up(ctrl);
  tb_note($sformatf("map %s, read data from phase %0d", map_name, rd_offset));

  // Sequential runs, local windows and the whole space
  t.requests = 3000;
  t.sequential = 1'b1;
  t.read_pct = 50;
  t.partial_pct = 20;
  t.base = addr_t'($urandom_range(0, 32'h0FF0_0000));
  t.span = 64'd4096;
  run_traffic(t);
  t.sequential = 1'b0;
  t.span = 64'd16384;
  run_traffic(t);
  t.span = 64'h1000_0000;
  t.base = '0;
  run_traffic(t);
  wait_quiet(200000);

  // Every column command maps back to an address the host asked for
  begin
    bit asked[addr_t];
    int checked = 0;
    foreach (acc_log[i]) asked[acc_log[i].addr] = 1'b1;
    foreach (cmd_log[i]) begin
      if (cmd_log[i].cmd == MonRd || cmd_log[i].cmd == MonWr) begin
        addr_t a = unmap_addr(cmd_log[i].bank, cmd_log[i].row, cmd_log[i].col);
        checked++;
        if (!asked.exists(a)) begin
          tb_fail($sformatf("%s to bank %0d row %h column %0d: address %h was never requested",
                            cmd_name(cmd_log[i].cmd), cmd_log[i].bank, cmd_log[i].row,
                            cmd_log[i].col, a));
          break;
        end
      end
    end
    tb_note($sformatf("%0d column commands mapped back to requested addresses", checked));
  end
endtask

// Both readies held low for stretches longer than any response takes: a
// channel that owes a response must raise valid inside each stretch
task automatic test_host_stall();
  traffic_t    t = traffic_defaults();
  int unsigned stretches;
  int unsigned owed;

  bring_up(CtrlReset);
  host_stall(600, 150);
  t.requests = 3000;
  t.read_pct = 60;
  t.partial_pct = 20;
  t.span = 64'h0001_0000;
  run_traffic(t);
  wait_quiet(400000);
  host_stall(0, 0);
  host_stall_counts(stretches, owed);
  tb_note($sformatf("%0d ready stretches, %0d of them with a response owed", stretches, owed));
  if (owed < 5) tb_fail($sformatf("only %0d stretches began with a response owed", owed));
endtask
