// Host BFM against a behavioral responder: reordering, backpressure, id reuse, reset, checker faults

`timescale 1ns / 1ps

module tb_cpt_mcs_host_loop;
  import cpt_mcs_pkg::*;
  import cpt_mcs_dv_pkg::*;

  localparam int NumAddrs = 48;
  localparam int MaxHeldReads = 32;
  localparam int MaxHeldAcks = 4;

  logic      clk = 1'b0;
  logic      rst_n = 1'b0;
  logic      req_valid;
  logic      req_ready = 1'b0;
  host_req_t req;
  logic      rsp_valid = 1'b0;
  logic      rsp_ready;
  rd_rsp_t   rsp = '0;
  logic      ack_valid = 1'b0;
  logic      ack_ready;
  wr_ack_t   ack = '0;

  always #1.25 clk = ~clk;

  cpt_mcs_host_bfm u_host (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .req_valid_o(req_valid),
    .req_ready_i(req_ready),
    .req_o      (req),
    .rsp_valid_i(rsp_valid),
    .rsp_ready_o(rsp_ready),
    .rsp_i      (rsp),
    .ack_valid_i(ack_valid),
    .ack_ready_o(ack_ready),
    .ack_i      (ack)
  );

  // ---------------------------------------------------------------------------
  // Responder: plain byte memory, answers in any order after random delays
  // ---------------------------------------------------------------------------

  typedef struct {
    rd_rsp_t         rsp;
    longint unsigned due;
  } held_rsp_t;

  typedef struct {
    wr_ack_t         ack;
    longint unsigned due;
  } held_ack_t;

  int              ready_pct = 70;
  bit              small_capacity = 1'b1;
  data_t           memory[addr_t];
  held_rsp_t       held_rsps[$];
  held_ack_t       held_acks[$];
  longint unsigned now = 0;
  int              out_of_reset = 0;

  // Deliberate responder faults for the checker self-test
  bit              corrupt_next = 1'b0;
  bit              drop_valid_next = 1'b0;
  bit              stray_id_next = 1'b0;

  function automatic bit beyond_capacity(addr_t addr);
    return small_capacity && addr >= (1 << 27);
  endfunction

  function automatic data_t byte_merge(data_t old, data_t data, mask_t mask);
    data_t merged;
    merged = old;
    for (int byte_index = 0; byte_index < MaskW; byte_index++) begin
      if (mask[byte_index]) merged[byte_index*8+:8] = data[byte_index*8+:8];
    end
    return merged;
  endfunction

  function automatic int pick_due_rsp();
    int choices[$];
    foreach (held_rsps[i]) if (held_rsps[i].due <= now) choices.push_back(i);
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size() - 1)];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_rsps.delete();
      held_acks.delete();
      out_of_reset <= 0;
      req_ready <= 1'b0;
      rsp_valid <= 1'b0;
      ack_valid <= 1'b0;
    end else begin
      now++;

      if (req_valid && req_ready) begin
        if (req.write) begin
          held_ack_t entry;
          entry.ack.id = req.id;
          entry.ack.status = beyond_capacity(req.addr) ? AckDecodeErr : AckOkay;
          entry.due = now + $urandom_range(6);
          held_acks.push_back(entry);
          if (!beyond_capacity(req.addr)) begin
            memory[req.addr] = byte_merge(memory.exists(req.addr) ? memory[req.addr] : '0, req.data,
                                          req.mask);
          end
        end else begin
          held_rsp_t entry;
          entry.rsp.id = req.id;
          if (beyond_capacity(req.addr)) begin
            entry.rsp.status = RspDecodeErr;
            entry.rsp.data = '0;
          end else begin
            entry.rsp.status = RspOkay;
            entry.rsp.data = memory.exists(req.addr) ? memory[req.addr] : '0;
          end
          entry.due = now + 2 + $urandom_range(40);
          held_rsps.push_back(entry);
        end
      end

      // Read responses
      if (rsp_valid && rsp_ready) rsp_valid <= 1'b0;
      if (rsp_valid && !rsp_ready && drop_valid_next) begin
        held_rsp_t entry;
        drop_valid_next = 1'b0;
        entry.rsp = rsp;
        entry.due = now + 20;
        held_rsps.push_back(entry);
        rsp_valid <= 1'b0;
      end else if (!rsp_valid || rsp_ready) begin
        int index;
        index = pick_due_rsp();
        if (stray_id_next) begin
          stray_id_next = 1'b0;
          rsp.id <= 8'hEE;
          rsp.status <= RspOkay;
          rsp.data <= '0;
          rsp_valid <= 1'b1;
        end else if (index >= 0) begin
          rd_rsp_t next;
          next = held_rsps[index].rsp;
          held_rsps.delete(index);
          if (corrupt_next && next.status == RspOkay) begin
            corrupt_next = 1'b0;
            next.data[100] = ~next.data[100];
          end
          rsp <= next;
          rsp_valid <= 1'b1;
        end
      end

      // Write acknowledges, in order
      if (ack_valid && ack_ready) ack_valid <= 1'b0;
      if ((!ack_valid || ack_ready) && held_acks.size() != 0 && held_acks[0].due <= now) begin
        ack <= held_acks[0].ack;
        ack_valid <= 1'b1;
        void'(held_acks.pop_front());
      end

      // Ready never looks at valid; the block also leaves reset two edges late
      out_of_reset <= out_of_reset + (out_of_reset < 2);
      req_ready <= out_of_reset >= 2 && held_rsps.size() < MaxHeldReads && held_acks.size() < MaxHeldAcks
                   && $urandom_range(99) < ready_pct;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  addr_t addrs[NumAddrs];

  function automatic addr_t random_addr();
    if ($urandom_range(49) == 0) return addr_t'((1 << 27) + $urandom_range(1000));
    return addrs[$urandom_range(NumAddrs - 1)];
  endfunction

  task automatic random_traffic(int count);
    for (int request = 0; request < count; request++) begin
      int choice;
      choice = $urandom_range(9);
      if (choice < 4) u_host.read(random_addr());
      else if (choice < 7) u_host.write(random_addr(), random_data(), '1);
      else u_host.write(random_addr(), random_data(), mask_t'($urandom()));
    end
  endtask

  int unsigned failures = 0;

  function automatic void expect_that(bit condition, string what);
    if (!condition) begin
      failures++;
      $error("%s", what);
    end
  endfunction

  initial begin
    data_t       data;
    rsp_status_e status;
    ack_status_e ack_status;
    int unsigned reads_before;

    foreach (addrs[i]) addrs[i] = addr_t'($urandom()) & 28'h7FF_FFFF;
    u_host.tlm.set_map(1'b0, 1'b0, 1'b0);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Random traffic with gaps and backpressure on both response channels
    u_host.req_gap_pct = 30;
    u_host.rsp_ready_pct = 60;
    u_host.ack_ready_pct = 50;
    random_traffic(3000);
    u_host.wait_idle(40000);
    expect_that(u_host.n_errors == 0, "errors in random traffic");
    expect_that(u_host.n_rsp == u_host.n_reads_sent && u_host.n_ack == u_host.n_writes_sent,
                "every request answered once");
    expect_that(u_host.rsp_count[RspDecodeErr] != 0 && u_host.ack_decode_errors != 0, "decode errors seen");

    // One id on two reads of different data: either response may come first
    u_host.rsp_ready_pct = 100;
    for (int round = 0; round < 40; round++) begin
      u_host.write(addrs[0], random_data(), '1);
      u_host.write(addrs[1], random_data(), '1);
      u_host.read_id(8'h55, addrs[0]);
      u_host.read_id(8'h55, addrs[1]);
      u_host.read_id(8'h56, addrs[1]);
      u_host.read_id(8'h56, addrs[1]);
    end
    u_host.wait_idle(10000);
    expect_that(u_host.n_errors == 0, "errors with reused ids");

    // Blocking helpers
    u_host.write_wait(addrs[2], 256'hABCD, '1, ack_status);
    u_host.read_wait(addrs[2], data, status);
    expect_that(ack_status == AckOkay && status == RspOkay && data == 256'hABCD, "read_wait and write_wait");
    u_host.read_wait(28'hFFF_FFFF, data, status);
    expect_that(status == RspDecodeErr, "read_wait of a decode error");

    // Reset with requests in flight: owed responses are dropped and queued writes may be lost
    reads_before = u_host.n_reads_sent;
    u_host.tlm.quiet();
    random_traffic(400);
    repeat (150) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    u_host.tlm.set_map(1'b0, 1'b0, 1'b0);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    u_host.flush();
    foreach (addrs[i]) u_host.read(addrs[i]);
    u_host.wait_idle(40000);
    expect_that(u_host.n_lost_at_reset != 0, "requests lost at reset");
    expect_that(u_host.n_errors == 0, "errors around the reset");
    expect_that(u_host.n_reads_sent > reads_before, "reads after the reset");

    // The checker catches a corrupted response, an unowed id and a dropped valid
    u_host.soft_errors = 1'b1;
    u_host.write(addrs[3], random_data(), '1);
    corrupt_next = 1'b1;
    u_host.read(addrs[3]);
    u_host.wait_idle(2000);
    expect_that(u_host.n_errors == 1, $sformatf("corrupted data caught: %0d errors", u_host.n_errors));
    stray_id_next = 1'b1;
    repeat (10) @(posedge clk);
    expect_that(u_host.n_errors == 2, $sformatf("stray id caught: %0d errors", u_host.n_errors));
    u_host.rsp_ready_pct = 0;
    drop_valid_next = 1'b1;
    u_host.read(addrs[3]);
    repeat (80) @(posedge clk);
    u_host.rsp_ready_pct = 100;
    u_host.wait_idle(2000);
    expect_that(u_host.n_errors == 3, $sformatf("dropped valid caught: %0d errors", u_host.n_errors));
    u_host.soft_errors = 1'b0;

    u_host.final_check();
    u_host.report();
    $display("model: %0d reads, %0d writes, %0d partial, %0d decode errors, %0d pruned", u_host.tlm.n_reads,
             u_host.tlm.n_writes, u_host.tlm.n_partial, u_host.tlm.n_decode_errors, u_host.tlm.n_pruned);
    if (failures == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin
    #2ms;
    $fatal(1, "watchdog: loopback test did not finish");
  end

endmodule
