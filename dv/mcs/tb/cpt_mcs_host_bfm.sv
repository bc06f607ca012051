// Host bus-functional model: request driver, response checker against the reference model
//
// Knobs (set any time): req_gap_pct (chance of an idle cycle before a queued
// request, 0), rsp_ready_pct and ack_ready_pct (100 = always ready), verbose,
// soft_errors (mismatches as warnings, for checker self-tests only).
// stall_cycles and stall_gap (0 = off): both readies are held low for
// stall_cycles, then run by their pct for stall_gap, and so on. A channel that
// owed a response at the start of such a stretch must raise valid within it,
// so stall_cycles must exceed the longest response time of the test's traffic.
// Tasks and functions:
//   read(addr_t addr), write(addr_t addr, data_t data, mask_t mask)    queue, id from a rolling counter
//   read_id(id_t id, addr_t addr), write_id(id_t id, addr_t addr, data_t data, mask_t mask)
//   read_wait(addr_t addr, output data_t data, output rsp_status_e status)   send and wait for the response
//   write_wait(addr_t addr, data_t data, mask_t mask, output ack_status_e status)   (error if a reset drops it)
//   wait_sent(int max_cycles)      every queued request accepted ($fatal at the bound)
//   wait_idle(int max_cycles)      every request sent has its response ($fatal at the bound)
//   clear_queue()                  drop requests not yet presented
//   flush()                        drop owed responses, model loses queued writes (done at every
//                                  reset; call it before traffic restarts, never during it)
//   report(), final_check()        summary line; $error for anything still owed
// Counters: n_sent, n_reads_sent, n_writes_sent, n_rsp, n_ack, n_errors, n_lost_at_reset,
// rsp_count[status], ack_decode_errors, n_rule_errors (channel rules, included in
// n_errors), n_stalls and n_stalls_owed (stretches checked, and those that began with a
// response owed); first_error keeps the first message. Read latency (cycles from the request
// handshake to the first cycle of response valid): latency_min, latency_max, latency_sum,
// latency_count, latency_mean(). Reference model handle: tlm (see cpt_mcs_dv_pkg).

module cpt_mcs_host_bfm
  import cpt_mcs_pkg::*;
  import cpt_mcs_dv_pkg::*;
(
  input  logic      clk_i,
  input  logic      rst_ni,
  output logic      req_valid_o,
  input  logic      req_ready_i,
  output host_req_t req_o,
  input  logic      rsp_valid_i,
  output logic      rsp_ready_o,
  input  rd_rsp_t   rsp_i,
  input  logic      ack_valid_i,
  output logic      ack_ready_o,
  input  wr_ack_t   ack_i
);

  localparam int NumStatus = 5;

  // Knobs
  int req_gap_pct = 0;
  int rsp_ready_pct = 100;
  int ack_ready_pct = 100;
  bit verbose = 1'b0;
  bit soft_errors = 1'b0;
  int stall_cycles = 0;
  int stall_gap = 0;

  cpt_mcs_tlm tlm = new();

  // Counters
  int unsigned n_sent = 0;
  int unsigned n_reads_sent = 0;
  int unsigned n_writes_sent = 0;
  int unsigned n_rsp = 0;
  int unsigned n_ack = 0;
  int unsigned n_errors = 0;
  int unsigned n_rule_errors = 0;
  int unsigned n_stalls = 0;
  int unsigned n_stalls_owed = 0;
  string       first_error = "";
  int unsigned n_lost_at_reset = 0;
  int unsigned rsp_count[NumStatus] = '{default: 0};
  int unsigned ack_decode_errors = 0;

  // Read latency
  longint unsigned latency_min = '1;
  longint unsigned latency_max = 0;
  longint unsigned latency_sum = 0;
  int unsigned     latency_count = 0;

  longint unsigned cycle = 0;

  cpt_mcs_txn pending[$];
  cpt_mcs_txn current;
  cpt_mcs_txn rd_owed[$];
  cpt_mcs_txn wr_owed[$];
  id_t        next_id = '0;

  // Channel state seen at the last edge
  int unsigned     reset_edges = 0;
  bit              rsp_stalled = 1'b0;
  bit              ack_stalled = 1'b0;
  rd_rsp_t         rsp_last;
  wr_ack_t         ack_last;
  longint unsigned rsp_valid_cycle = 0;

  // Ready stretches
  int stall_left = 0;
  int run_left = 0;
  bit rsp_owed_at_stall = 1'b0;
  bit ack_owed_at_stall = 1'b0;
  bit rsp_seen_in_stall = 1'b0;
  bit ack_seen_in_stall = 1'b0;

  initial begin
    req_valid_o = 1'b0;
    req_o = '0;
    rsp_ready_o = 1'b0;
    ack_ready_o = 1'b0;
  end

  function automatic void fail(string message);
    n_errors++;
    if (first_error == "") first_error = message;
    if (soft_errors) $warning("%m: %s", message);
    else $error("%m: %s", message);
  endfunction

  function automatic real latency_mean();
    return latency_count == 0 ? 0.0 : real'(latency_sum) / real'(latency_count);
  endfunction

  // ---------------------------------------------------------------------------
  // Queueing
  // ---------------------------------------------------------------------------

  function automatic cpt_mcs_txn make_txn(bit write, bit auto_id, id_t id, addr_t addr,
                                          data_t data, mask_t mask);
    cpt_mcs_txn txn;
    txn = new();
    txn.req.write = write;
    txn.req.id = id;
    txn.req.addr = addr;
    txn.req.data = data;
    txn.req.mask = mask;
    txn.auto_id = auto_id;
    return txn;
  endfunction

  // Reads carry random data and mask, which the block must ignore
  task automatic read(addr_t addr);
    pending.push_back(make_txn(1'b0, 1'b1, '0, addr, random_data(), mask_t'($urandom())));
  endtask

  task automatic write(addr_t addr, data_t data, mask_t mask);
    pending.push_back(make_txn(1'b1, 1'b1, '0, addr, data, mask));
  endtask

  task automatic read_id(id_t id, addr_t addr);
    pending.push_back(make_txn(1'b0, 1'b0, id, addr, random_data(), mask_t'($urandom())));
  endtask

  task automatic write_id(id_t id, addr_t addr, data_t data, mask_t mask);
    pending.push_back(make_txn(1'b1, 1'b0, id, addr, data, mask));
  endtask

  task automatic read_wait(addr_t addr, output data_t data, output rsp_status_e status);
    cpt_mcs_txn txn;
    txn = make_txn(1'b0, 1'b1, '0, addr, random_data(), mask_t'($urandom()));
    pending.push_back(txn);
    wait (txn.done);
    if (txn.lost) fail($sformatf("read_wait: read of %07h lost at a reset", addr));
    data = txn.rsp.data;
    status = txn.rsp.status;
  endtask

  task automatic write_wait(addr_t addr, data_t data, mask_t mask, output ack_status_e status);
    cpt_mcs_txn txn;
    txn = make_txn(1'b1, 1'b1, '0, addr, data, mask);
    pending.push_back(txn);
    wait (txn.done);
    if (txn.lost) fail($sformatf("write_wait: write of %07h lost at a reset", addr));
    status = txn.ack.status;
  endtask

  function automatic void clear_queue();
    pending.delete();
  endfunction

  task automatic wait_sent(int max_cycles);
    int waited = 0;
    while (pending.size() != 0 || current != null) begin
      if (waited >= max_cycles) begin
        $fatal(1, "%m: %0d requests still unsent after %0d cycles", pending.size() + (current != null),
               max_cycles);
      end
      @(posedge clk_i);
      waited++;
    end
  endtask

  task automatic wait_idle(int max_cycles);
    int waited = 0;
    while (pending.size() != 0 || current != null || rd_owed.size() != 0 || wr_owed.size() != 0) begin
      if (waited >= max_cycles) begin
        $fatal(1, "%m: after %0d cycles %0d unsent, %0d reads and %0d writes owed%s", max_cycles,
               pending.size() + (current != null), rd_owed.size(), wr_owed.size(),
               rd_owed.size() != 0 ? $sformatf(", oldest read id %02h addr %07h", rd_owed[0].req.id,
                                               rd_owed[0].req.addr) : "");
      end
      @(posedge clk_i);
      waited++;
    end
  endtask

  function automatic void report();
    $display("%m: sent %0d (%0d reads, %0d writes), %0d responses, %0d acks, %0d errors (%0d channel rules), %0d ready stretches, read latency min %0d max %0d mean %0.1f",
             n_sent, n_reads_sent, n_writes_sent, n_rsp, n_ack, n_errors, n_rule_errors, n_stalls,
             latency_count == 0 ? 0 : latency_min, latency_max, latency_mean());
  endfunction

  function automatic void final_check();
    if (rd_owed.size() != 0 || wr_owed.size() != 0) begin
      fail($sformatf("%0d reads and %0d writes still owed a response", rd_owed.size(), wr_owed.size()));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Ids
  // ---------------------------------------------------------------------------

  function automatic bit id_owed(id_t id);
    foreach (rd_owed[i]) if (rd_owed[i].req.id == id) return 1'b1;
    foreach (wr_owed[i]) if (wr_owed[i].req.id == id) return 1'b1;
    return 1'b0;
  endfunction

  // Skip ids still owed so that automatic ids stay unique in flight
  function automatic id_t take_id();
    id_t id;
    for (int tries = 0; tries < (1 << IdW); tries++) begin
      id = next_id;
      next_id++;
      if (!id_owed(id)) return id;
    end
    return id;
  endfunction

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  // The oldest owed read of the id whose prediction the response meets; ids
  // reused on purpose may answer in any order
  function automatic void take_response(rd_rsp_t rsp);
    int         candidates[$];
    int         match;
    cpt_mcs_txn txn;

    foreach (rd_owed[i]) if (rd_owed[i].req.id == rsp.id) candidates.push_back(i);
    if (candidates.size() == 0) begin
      fail($sformatf("read response id %02h with no read of that id owed, status %s data %h", rsp.id,
                     rsp.status.name(), rsp.data));
      return;
    end

    match = -1;
    foreach (candidates[i]) begin
      if (tlm.check_read(rd_owed[candidates[i]], rsp, candidates.size() == 1)) begin
        match = candidates[i];
        break;
      end
    end
    if (match < 0) begin
      match = candidates[0];
      txn = rd_owed[match];
      fail($sformatf("read id %02h addr %07h: expected %s; seen %s data %h", rsp.id, txn.req.addr,
                     txn.describe_expected(), rsp.status.name(), rsp.data));
    end

    txn = rd_owed[match];
    rd_owed.delete(match);
    txn.rsp = rsp;
    txn.valid_cycle = rsp_valid_cycle;
    txn.done = 1'b1;
    n_rsp++;
    if (int'(rsp.status) < NumStatus) rsp_count[rsp.status]++;

    latency_count++;
    latency_sum += rsp_valid_cycle - txn.accept_cycle;
    if (rsp_valid_cycle - txn.accept_cycle < latency_min) latency_min = rsp_valid_cycle - txn.accept_cycle;
    if (rsp_valid_cycle - txn.accept_cycle > latency_max) latency_max = rsp_valid_cycle - txn.accept_cycle;
    if (verbose) begin
      $display("%m: %0t read id %02h addr %07h %s latency %0d", $time, rsp.id, txn.req.addr,
               rsp.status.name(), rsp_valid_cycle - txn.accept_cycle);
    end
  endfunction

  function automatic void take_ack(wr_ack_t ack);
    int         match;
    cpt_mcs_txn txn;

    match = -1;
    foreach (wr_owed[i]) begin
      if (wr_owed[i].req.id == ack.id && tlm.check_ack(wr_owed[i], ack)) begin
        match = i;
        break;
      end
    end
    if (match < 0) begin
      foreach (wr_owed[i]) begin
        if (wr_owed[i].req.id == ack.id) begin
          match = i;
          break;
        end
      end
      if (match < 0) begin
        fail($sformatf("write ack id %02h with no write of that id owed, status %s", ack.id,
                       ack.status.name()));
        return;
      end
      fail($sformatf("write id %02h addr %07h: expected %s; seen %s", ack.id, wr_owed[match].req.addr,
                     wr_owed[match].ack_status.name(), ack.status.name()));
    end

    txn = wr_owed[match];
    wr_owed.delete(match);
    txn.ack = ack;
    txn.done = 1'b1;
    n_ack++;
    if (ack.status == AckDecodeErr) ack_decode_errors++;
    if (verbose) begin
      $display("%m: %0t write ack id %02h addr %07h %s", $time, ack.id, txn.req.addr, ack.status.name());
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Channel rules
  // ---------------------------------------------------------------------------

  function automatic void rule_fail(string message);
    n_rule_errors++;
    fail(message);
  endfunction

  function automatic void check_channels();
    if ($isunknown({req_ready_i, rsp_valid_i, ack_valid_i})) begin
      rule_fail($sformatf("unknown handshake input: req_ready %b rsp_valid %b ack_valid %b", req_ready_i,
                     rsp_valid_i, ack_valid_i));
    end
    if (rsp_valid_i === 1'b1 && $isunknown({rsp_i.id, rsp_i.status})) begin
      rule_fail($sformatf("read response with unknown id or status: id %h status %h", rsp_i.id, rsp_i.status));
    end
    if (ack_valid_i === 1'b1 && $isunknown(ack_i)) begin
      rule_fail($sformatf("write ack with unknown id or status: %h", ack_i));
    end

    if (rsp_stalled) begin
      if (rsp_valid_i !== 1'b1) rule_fail($sformatf("rsp_valid fell before ready, id %02h", rsp_last.id));
      else if (rsp_i !== rsp_last) begin
        rule_fail($sformatf("read response changed while stalled: id %02h status %s data %h became id %02h status %s data %h",
                       rsp_last.id, rsp_last.status.name(), rsp_last.data, rsp_i.id, rsp_i.status.name(),
                       rsp_i.data));
      end
    end
    if (ack_stalled) begin
      if (ack_valid_i !== 1'b1) rule_fail($sformatf("ack_valid fell before ready, id %02h", ack_last.id));
      else if (ack_i !== ack_last) begin
        rule_fail($sformatf("write ack changed while stalled: %h became %h", ack_last, ack_i));
      end
    end
  endfunction

  // A response the block holds is offered whatever ready does, so a channel
  // that owed one through a whole stretch of ready low must have raised valid
  function automatic void end_stall();
    n_stalls++;
    if (rsp_owed_at_stall || ack_owed_at_stall) n_stalls_owed++;
    if (rsp_owed_at_stall && !rsp_seen_in_stall) begin
      rule_fail($sformatf("rsp_valid stayed low through %0d cycles of rsp_ready low with %0d reads owed (oldest id %02h): valid waits for ready",
                          stall_cycles, rd_owed.size(), rd_owed.size() != 0 ? rd_owed[0].req.id : 0));
    end
    if (ack_owed_at_stall && !ack_seen_in_stall) begin
      rule_fail($sformatf("ack_valid stayed low through %0d cycles of ack_ready low with %0d writes owed: valid waits for ready",
                          stall_cycles, wr_owed.size()));
    end
  endfunction

  // Next readies, low for the whole of a stretch
  function automatic void drive_ready();
    bit hold;
    hold = 1'b0;
    if (stall_cycles > 0) begin
      if (stall_left > 0) begin
        rsp_seen_in_stall |= (rsp_valid_i === 1'b1);
        ack_seen_in_stall |= (ack_valid_i === 1'b1);
        stall_left--;
        if (stall_left == 0) begin
          end_stall();
          run_left = stall_gap;
        end else begin
          hold = 1'b1;
        end
      end else if (run_left > 0) begin
        run_left--;
      end else begin
        stall_left = stall_cycles;
        rsp_owed_at_stall = rd_owed.size() != 0;
        ack_owed_at_stall = wr_owed.size() != 0;
        rsp_seen_in_stall = 1'b0;
        ack_seen_in_stall = 1'b0;
        hold = 1'b1;
      end
    end
    rsp_ready_o <= !hold && ($urandom_range(99) < rsp_ready_pct);
    ack_ready_o <= !hold && ($urandom_range(99) < ack_ready_pct);
  endfunction

  // ---------------------------------------------------------------------------
  // Clocked behavior
  // ---------------------------------------------------------------------------

  // Inputs are sampled before the edge and outputs change after it, so the
  // block's flops never race the BFM.
  always @(posedge clk_i) begin
    cycle++;

    if (!rst_ni) begin
      // A reset held from time zero gives the block's flops no reset edge
      // before the first clock edge, so the check starts at the second one.
      reset_edges++;
      if (reset_edges > 1 && (req_ready_i !== 1'b0 || rsp_valid_i !== 1'b0 || ack_valid_i !== 1'b0)) begin
        fail($sformatf("in reset: req_ready %b rsp_valid %b ack_valid %b", req_ready_i, rsp_valid_i,
                       ack_valid_i));
      end
      rsp_stalled = 1'b0;
      ack_stalled = 1'b0;
      stall_left = 0;
      run_left = 0;
      req_valid_o <= 1'b0;
      rsp_ready_o <= 1'b0;
      ack_ready_o <= 1'b0;
    end else begin
      reset_edges = 0;
      check_channels();

      // Responses first, so that a write accepted at this edge does not stop pruning
      if (rsp_valid_i === 1'b1 && !rsp_stalled) rsp_valid_cycle = cycle;
      if (rsp_valid_i === 1'b1 && rsp_ready_o) take_response(rsp_i);
      if (ack_valid_i === 1'b1 && ack_ready_o) take_ack(ack_i);
      rsp_stalled = rsp_valid_i === 1'b1 && !rsp_ready_o;
      ack_stalled = ack_valid_i === 1'b1 && !ack_ready_o;
      rsp_last = rsp_i;
      ack_last = ack_i;

      // Request handshake is the ordering point
      if (req_valid_o && req_ready_i === 1'b1) begin
        current.accept_cycle = cycle;
        tlm.accept(current);
        n_sent++;
        if (current.req.write) begin
          n_writes_sent++;
          wr_owed.push_back(current);
        end else begin
          n_reads_sent++;
          rd_owed.push_back(current);
        end
        if (verbose) begin
          $display("%m: %0t accept %s id %02h addr %07h mask %h", $time, current.req.write ? "write" : "read",
                   current.req.id, current.req.addr, current.req.mask);
        end
        current = null;
      end

      // Next request, held until taken
      if (current == null && pending.size() != 0 && $urandom_range(99) >= req_gap_pct) begin
        current = pending.pop_front();
        if (current.auto_id) current.req.id = take_id();
      end
      req_valid_o <= (current != null);
      if (current != null) req_o <= current.req;

      drive_ready();
    end
  end

  // Drop every owed response and let the model lose queued writes. The
  // BFM does this itself at a reset; calling it again changes nothing.
  function automatic void flush();
    n_lost_at_reset += rd_owed.size() + wr_owed.size();
    foreach (rd_owed[i]) {rd_owed[i].lost, rd_owed[i].done} = 2'b11;
    foreach (wr_owed[i]) {wr_owed[i].lost, wr_owed[i].done} = 2'b11;
    rd_owed.delete();
    wr_owed.delete();
    tlm.lose_queued_writes();
  endfunction

  // Everything queued in the block is lost at a reset. The request on the
  // channel was not taken and goes again after the reset.
  always @(negedge rst_ni) begin
    req_valid_o <= 1'b0;
    if (n_sent != 0) begin
      flush();
      tlm.reset_seen();
    end
  end

endmodule
