// Scrubber check: interval, walk and wrap, SCRUB_ON_CE queue, retry, held offers

module tb_cpt_mcs_scrub;
  import cpt_mcs_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;
  initial #1 rst_n = 1'b0;

  cfg_t  cfg;
  logic  ce_valid = 1'b0;
  addr_t ce_addr = '0;
  logic  scrub_valid;
  addr_t scrub_addr;
  logic  take = 1'b0;
  logic  retry = 1'b0;
  logic  pass;

  cpt_mcs_scrub dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .ce_valid_i     (ce_valid),
      .ce_addr_i      (ce_addr),
      .scrub_valid_o  (scrub_valid),
      .scrub_addr_o   (scrub_addr),
      .scrub_take_i   (take),
      .scrub_retry_i  (retry),
      .ev_scrub_pass_o(pass)
  );

  int errors = 0;
  int checks = 0;
  int cycle = 0;
  int passes = 0;
  always @(posedge clk) begin
    cycle++;
    if (pass) passes++;
  end

  function automatic void expect_equal(string what, longint seen, longint expected);
    checks++;
    if (seen != expected) begin
      errors++;
      $error("cycle %0d: %s: seen %0h, expected %0h", cycle, what, seen, expected);
    end
  endfunction

  // Wait for the next offer, hold it `hold` cycles, take it; returns address and wait
  task automatic take_offer(output addr_t addr, output int waited, input int hold = 0,
                            input logic do_retry = 1'b0);
    waited = 0;
    while (!scrub_valid) begin
      @(negedge clk);
      waited++;
      if (waited > 100000) $fatal(1, "no offer");
    end
    addr = scrub_addr;
    repeat (hold) begin
      @(negedge clk);
      waited++;
      expect_equal("held offer valid", scrub_valid, 1);
      expect_equal("held offer address", scrub_addr, addr);
    end
    take = 1'b1;
    @(negedge clk);
    take = 1'b0;
    expect_equal("offer falls on take", scrub_valid, 0);
    if (do_retry) begin
      retry = 1'b1;
      @(negedge clk);
      retry = 1'b0;
    end
  endtask

  task automatic ce_request(addr_t addr);
    ce_valid = 1'b1;
    ce_addr  = addr;
    @(negedge clk);
    ce_valid = 1'b0;
  endtask

  int ignored_wait;

  // With SCRUB_INTERVAL 2 a tick falls in the cycle of the retry, so a new
  // offer is made before the retry is known. When that offer is retried too,
  // both addresses must still come back before the walk moves past them.
  task automatic retry_behind_offer();
    addr_t first;
    addr_t second;
    addr_t later;
    bit    first_back;
    bit    second_back;
    cfg.scrub_en = 1'b0;
    while (scrub_valid) take_offer(first, ignored_wait);
    cfg.scrub_interval = 24'd2;
    cfg.scrub_start = 28'h400;
    cfg.scrub_end = 28'h40F;
    @(negedge clk);
    cfg.scrub_en = 1'b1;
    take_offer(first, ignored_wait, 0, 1'b1);
    expect_equal("walk before the retry", first, 28'h400);
    take_offer(second, ignored_wait, 0, 1'b1);
    expect_equal("retried address next", second, first);
    first_back  = 0;
    second_back = 0;
    for (int n = 0; n < 4; n++) begin
      take_offer(later, ignored_wait);
      $display("retry behind an offer: offer %0d after the retries is %0h", n, later);
      if (later == first) first_back = 1;
      if (later == second) second_back = 1;
    end
    expect_equal("first retried address offered again", first_back, 1);
    expect_equal("second retried address offered again", second_back, 1);
  endtask

  initial begin
    addr_t addr;
    int waited;
    int start_passes;
    cfg = '0;
    cfg.scrub_interval = 24'd16;
    cfg.scrub_start = 28'h100;
    cfg.scrub_end = 28'h104;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (40) @(negedge clk);
    expect_equal("no offer while disabled", scrub_valid, 0);

    // The RetryNeedsTake assertion is armed from reset until the first take.
    // No port shows its state, so we read the scrubber's own record.
    expect_equal("retry check armed before the first take", dut.last_valid_q, 0);

    // Walk with wrap, offers every interval when taken at once
    cfg.scrub_en = 1'b1;
    start_passes = passes;
    take_offer(addr, waited);
    expect_equal("retry check after the first take", dut.last_valid_q, 1);
    for (int n = 0; n < 12; n++) begin
      expect_equal("walk address", addr, 28'h100 + (n % 5));
      take_offer(addr, waited);
      expect_equal("interval", waited, 16 - 1);
    end
    @(negedge clk);
    expect_equal("passes", passes - start_passes, 2);

    // Held offers: the walk goes on from where it was
    take_offer(addr, waited, 7);
    expect_equal("walk after held", addr, 28'h100 + 13 % 5);

    // Retry: the same address next, then the walk goes on
    take_offer(addr, waited, 0, 1'b1);
    expect_equal("walk before retry", addr, 28'h100 + 14 % 5);
    take_offer(addr, waited);
    expect_equal("retried address", addr, 28'h100 + 14 % 5);
    take_offer(addr, waited);
    expect_equal("walk after retry", addr, 28'h100 + 15 % 5);

    // Three SCRUB_ON_CE requests in one interval: two go first, the third is dropped
    ce_request(28'hA1);
    ce_request(28'hA2);
    ce_request(28'hA3);
    take_offer(addr, waited);
    expect_equal("first CE", addr, 28'hA1);
    take_offer(addr, waited, 0, 1'b1);
    expect_equal("second CE", addr, 28'hA2);
    take_offer(addr, waited);
    expect_equal("retried CE", addr, 28'hA2);
    take_offer(addr, waited);
    expect_equal("walk after CE", addr, 28'h100 + 16 % 5);

    // Disabled: the walk restarts at SCRUB_START, CE requests are still offered
    cfg.scrub_en = 1'b0;
    while (scrub_valid) take_offer(addr, waited);
    repeat (40) @(negedge clk);
    expect_equal("no walk offer while disabled", scrub_valid, 0);
    ce_request(28'hB1);
    take_offer(addr, waited);
    expect_equal("CE while disabled", addr, 28'hB1);
    cfg.scrub_start = 28'h200;
    cfg.scrub_end = 28'h200;
    @(negedge clk);
    cfg.scrub_en = 1'b1;
    start_passes = passes;
    take_offer(addr, waited);
    expect_equal("walk restarts", addr, 28'h200);
    take_offer(addr, waited);
    expect_equal("one-address walk", addr, 28'h200);
    @(negedge clk);
    expect_equal("one-address passes", passes - start_passes, 2);

    // Interval of one: an offer every other cycle when taken at once
    cfg.scrub_interval = 24'd1;
    take_offer(addr, waited);
    take_offer(addr, waited);
    expect_equal("interval one", waited, 1);

    // Retried twice: the address comes back until intake enters it
    cfg.scrub_en = 1'b0;
    while (scrub_valid) take_offer(addr, waited);
    cfg.scrub_interval = 24'd16;
    cfg.scrub_start = 28'h300;
    cfg.scrub_end = 28'h307;
    @(negedge clk);
    cfg.scrub_en = 1'b1;
    take_offer(addr, waited, 0, 1'b1);
    expect_equal("walk before two retries", addr, 28'h300);
    take_offer(addr, waited, 0, 1'b1);
    expect_equal("first retry", addr, 28'h300);
    take_offer(addr, waited);
    expect_equal("second retry", addr, 28'h300);
    // take_offer returned after the retry cycle
    expect_equal("second retry interval", waited, 16 - 2);
    take_offer(addr, waited);
    expect_equal("walk after two retries", addr, 28'h301);

    // The same for a SCRUB_ON_CE address, held before each take
    ce_request(28'hC1);
    take_offer(addr, waited, 3, 1'b1);
    expect_equal("CE before two retries", addr, 28'hC1);
    take_offer(addr, waited, 5, 1'b1);
    expect_equal("first CE retry", addr, 28'hC1);
    take_offer(addr, waited);
    expect_equal("second CE retry", addr, 28'hC1);
    take_offer(addr, waited);
    expect_equal("walk after CE retries", addr, 28'h302);

    if ($test$plusargs("RETRY_BEHIND_OFFER")) retry_behind_offer();

    if (errors == 0) begin
      $display("tb_cpt_mcs_scrub: %0d checks", checks);
      $display("TEST tb_cpt_mcs_scrub PASSED");
    end
    else $error("tb_cpt_mcs_scrub: %0d of %0d checks failed", errors, checks);
    $finish;
  end

endmodule
