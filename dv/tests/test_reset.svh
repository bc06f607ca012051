// Each reset alone under controller traffic, and an APB access in the first cycle after it

typedef struct packed {
  code_t [NumBits-1:0]  rd_dq;
  code_t [NumBits-1:0]  wr_dq;
  code_t [NumLanes-1:0] wr_dqs;
  code_t [NumLanes-1:0] rd_gate;
  code_t [NumLanes-1:0] rd_vref;
} codes_t;

function automatic codes_t port_codes();
  codes_t codes;
  codes.rd_dq = rd_dq_dly;
  codes.wr_dq = wr_dq_dly;
  codes.wr_dqs = wr_dqs_dly;
  codes.rd_gate = rd_gate_dly;
  codes.rd_vref = rd_vref;
  return codes;
endfunction

// First access after a reset ends: it starts at the edge the block leaves reset and
// must complete without wait states
task automatic first_access(string which);
  logic [31:0] data;
  u_apb.read(RegId, data);
  if (data != 32'h4350_5453) tb_fail($sformatf("%s: first read of ID returned 0x%08h", which, data));
  if (u_apb.last_waits != 0) tb_fail($sformatf("%s: first access took %0d wait states", which, u_apb.last_waits));
  u_apb.write(RegParam0, 32'hA5A5_0001);
  if (u_apb.last_waits != 0) tb_fail($sformatf("%s: second access took %0d wait states", which, u_apb.last_waits));
  u_apb.check(RegParam0, 32'hA5A5_0001, '1, {which, ": PARAM[0] after reset"});
endtask

task automatic check_codes_equal(codes_t expected, string which);
  codes_t now = port_codes();
  logic [31:0] data;
  if (now != expected) tb_fail($sformatf("%s: PHY codes at the port changed", which));
  for (int l = 0; l < NumLanes; l++) begin
    u_apb.read(RegWrDqs0 + 16'(4 * l), data);
    if (data[5:0] != expected.wr_dqs[l]) tb_fail($sformatf("%s: WR_DQS[%0d] reads %0d, port had %0d", which, l,
                                                         data[5:0], expected.wr_dqs[l]));
  end
endtask

// The registers are back at their reset values, and so is the models' view of them
task automatic registers_reset();
  timing = default_timing();
  u_mc.timing = timing;
  u_phy.u_rank.timing = timing;
  settle = 4;
  u_phy.settle = 4;
  cmd_phase = 0;
  dut.u_tb_checks.cmd_phase = 2'd0;
endtask

task automatic block_works(string which);
  logic [31:0] causes;
  bit seen;
  u_apb.write(RegIrqEnable, 32'd1 << IrqJobDone);
  u_apb.write(RegCmd, JobTrack);
  wait_irq(2000, seen);
  if (!seen) tb_fail($sformatf("%s: no interrupt for command 6 after the reset", which));
  u_apb.read(RegIrqStatus, causes);
  clear_irq(causes);
  u_apb.write(RegIrqEnable, 0);
endtask

task automatic test_reset_each();
  bit seen;
  int unsigned overlay_pcs;
  codes_t saved;
  int unsigned commands_before;
  logic [31:0] data;
  bringup(1'b1);

  // Train first so that the codes are not all zero
  run_job(JobWl, 400000, 1'b0, overlay_pcs, seen);
  if (seen) check_job_end(JobWl, StateDone, 0);
  u_apb.write(RegRetryLimit, 7);
  // Let the controller's first commands after the release, a refresh among them, run out
  wait_cycles(400);

  // Block reset alone in mid-traffic
  saved = port_codes();
  commands_before = u_mc.mc_commands;
  #(ClockPeriod * 0.3);
  rst_n = 1'b0;
  repeat (12 + $urandom_range(0, 8)) begin
    wait_cycles(1);
    if (port_codes() != saved) tb_fail("block reset: PHY codes changed during the reset");
    if (pready !== 1'b0 && dut.u_tb_checks.in_reset) tb_fail("block reset: pready high in reset");
  end
  #(ClockPeriod * 0.6);
  rst_n = 1'b1;
  wait_cycles(4);
  registers_reset();
  first_access("block reset");
  $display("[tb] block reset: controller issued %0d commands across the reset", u_mc.mc_commands - commands_before);
  if (u_mc.mc_commands == commands_before) tb_fail("block reset: controller traffic stopped");
  check_codes_equal(saved, "block reset");
  u_apb.check(RegRetryLimit, 3, '1, "RETRY_LIMIT after the block reset");
  block_works("block reset");
  wait_cycles(200);

  // PHY reset alone in mid-traffic
  u_apb.write(RegRetryLimit, 7);
  commands_before = u_mc.mc_commands;
  #(ClockPeriod * 0.4);
  phy_rst_n = 1'b0;
  #(ClockPeriod * 0.1);
  if (port_codes() != '0) tb_fail("PHY reset: codes not zero at once");
  wait_cycles(12 + $urandom_range(0, 8));
  #(ClockPeriod * 0.7);
  phy_rst_n = 1'b1;
  wait_cycles(2);
  registers_reset();
  first_access("PHY reset");
  if (u_mc.mc_commands == commands_before) tb_fail("PHY reset: controller traffic stopped");
  check_codes_equal('0, "PHY reset");
  u_apb.check(RegRetryLimit, 3, '1, "RETRY_LIMIT after the PHY reset");
  block_works("PHY reset");

  // Both together, released together
  #(ClockPeriod * 0.2);
  rst_n = 1'b0;
  phy_rst_n = 1'b0;
  wait_cycles(10);
  #(ClockPeriod * 0.5);
  rst_n = 1'b1;
  phy_rst_n = 1'b1;
  wait_cycles(4);
  registers_reset();
  first_access("both resets");
  u_apb.read(RegStatus, data);
  if (data[StatusHalted]) tb_fail("sequencer halted after both resets");
  wait_cycles(500);
endtask
