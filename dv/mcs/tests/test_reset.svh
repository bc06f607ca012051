// Resets in traffic and the first cycle after reset

// Registers and status right after a reset
task automatic expect_reset_state(string what);
  logic [31:0] v;
  expect_reg(RegCtrl, CtrlReset, '1, {what, ": CTRL"});
  expect_reg(RegIrqStatus, 32'h0, '1, {what, ": IRQ_STATUS"});
  expect_reg(RegCmdqStatus, 32'h0, '1, {what, ": CMDQ_STATUS"});
  expect_reg(RegReads, 32'h0, '1, {what, ": READS"});
  expect_reg(RegWrites, 32'h0, '1, {what, ": WRITES"});
  expect_reg(RegRefTicks, 32'h0, '1, {what, ": REF_TICKS"});
  expect_reg(RegTim4, 32'h0080_0C30, '1, {what, ": TIM4"});
  reg_read(RegStatus, v);
  if (!v[StatusIdle] || v[20:8] != 0 || credit_of(v) != 0) begin
    tb_fail($sformatf("%s: STATUS %h", what, v));
  end
endtask

task automatic test_reset_traffic();
  for (int pass = 0; pass < 4; pass++) begin
    traffic_t t = traffic_defaults();
    addr_t    fresh = addr_t'(32'h0800_0000 + pass * 32'h0010_0000);
    id_t      rid = next_id();
    longint   accepted;
    int       mark_rsp;

    bring_up(CtrlReset);
    t.requests = 4000;
    t.read_pct = 50;
    t.partial_pct = 30;
    t.base = addr_t'(pass * 32'h0010_0000);
    t.span = 64'd65536;
    fork
      run_traffic(t);
    join_none
    case (pass)
      // Heavy traffic, responses flowing
      0: wait_cycles($urandom_range(300, 1500));
      // Responses and acknowledges held in the block
      1: begin
        wait_cycles(400);
        host_ready(0, 0);
        wait_cycles(300);
      end
      // Firmware queue running a refresh and a wait under traffic
      2: begin
        wait_cycles(500);
        fw_push(FwRef, 3'd0, 24'd0);
        fw_push(FwWait, 3'd0, 24'd400);
        wait_cycles($urandom_range(1, 60));
      end
      // A PHY update window open
      default: begin
        wait_cycles(500);
        phy_request(1'b0, 0);
        wait_cycles(200);
      end
    endcase
    traffic_stop = 1'b1;
    reset_dut(2 + pass * 3);
    wait fork;
    traffic_stop = 1'b0;
    models_host_reset();
    if (pass == 3) phy_release(1'b0);
    host_ready(100, 100);
    wait_cycles(5);
    expect_reset_state($sformatf("reset pass %0d", pass));

    // Requests wait for INIT_DONE; then the block starts with a precharge-all.
    // The request left on the channel by the reset keeps its automatic id.
    if (u_host.current != null && u_host.current.req.id == rid) rid = next_id();
    accepted = n_accepted;
    mark_rsp = rsp_log.size();
    send_read(fresh, rid);
    wait_cycles(100);
    if (n_accepted != accepted) tb_fail("request accepted after a reset before INIT_DONE");
    fw_init(CtrlReset);
    if (first_cmd_after_reset != MonPrea) begin
      tb_fail($sformatf("first command after the reset is %s", cmd_name(first_cmd_after_reset)));
    end
    expect_read(rid, mark_rsp, RspOkay, '0, 1'b1, "read held over the reset");

    // Traffic in a region untouched before the reset
    t.requests = 800;
    t.base = fresh + 1;
    t.span = 4096;
    run_traffic(t);
    wait_quiet(100000);
    reset_dut(3);
    models_host_reset();
  end
endtask

// An APB access in the first cycle out of reset, driven pin by pin, and a
// host request presented from that cycle on
logic             first_write;
logic [ApbAw-1:0] first_addr;
logic [31:0]      first_data;

task automatic test_reset_first_cycle();
  for (int pass = 0; pass < 4; pass++) begin
    logic [31:0] value = 32'h0000_05A5 + pass;
    longint      accepted;
    id_t         rid = next_id();
    addr_t       a = addr_t'(32'h0100_0000 + pass * 32'h100);
    int          mark_rsp;

    bring_up(CtrlReset);
    host_write(a + 1, random_data(), '1);
    wait_quiet(10000);

    // The read is queued while the block is in reset, so the host model
    // presents it from the first cycle out of reset
    #(ClockPeriod / 4);
    rst_n = 1'b0;
    wait_cycles(1 + pass);
    models_host_reset();
    mark_rsp = rsp_log.size();
    accepted = n_accepted;
    send_read(a, rid);
    #(ClockPeriod / 4);
    rst_n = 1'b1;
    wait_cycles(2);

    // Setup phase in the cycle after the edge that ended the reset. The pins
    // change a quarter period after each edge, so no flop sees them at the edge.
    #(ClockPeriod / 4);
    if (req_valid !== 1'b1) tb_fail("host request not presented in the first cycle out of reset");
    first_write = pass[0];
    first_addr = pass[0] ? RegIrqEnable : RegId;
    first_data = value;
    force psel = 1'b1;
    force penable = 1'b0;
    force pwrite = first_write;
    force paddr = first_addr;
    force pwdata = first_data;
    force pstrb = 4'hF;
    force pprot = 3'b000;
    @(posedge clk);
    #(ClockPeriod / 4);
    force penable = 1'b1;
    #(ClockPeriod / 2);
    if (pready !== 1'b1) tb_fail($sformatf("pass %0d: pready low in the first access phase", pass));
    if (pslverr !== 1'b0) tb_fail($sformatf("pass %0d: PSLVERR in the first access", pass));
    if (!pass[0] && prdata !== 32'h4D43_5331) tb_fail($sformatf("pass %0d: ID reads %h", pass, prdata));
    @(posedge clk);
    #(ClockPeriod / 4);
    release psel;
    release penable;
    release pwrite;
    release paddr;
    release pwdata;
    release pstrb;
    release pprot;
    if (pass[0]) expect_reg(RegIrqEnable, value, 32'h7FF, "IRQ_ENABLE written in the first cycle");

    // The request waits for the initialization, then is answered
    wait_cycles(50);
    if (n_accepted != accepted) tb_fail("request accepted before INIT_DONE");
    reg_write(RegIrqEnable, 32'h0);
    fw_init(CtrlReset);
    expect_read(rid, mark_rsp, RspOkay, '0, 1'b1, "request from the first cycle");
    wait_quiet(10000);
    reset_dut(2);
    models_host_reset();
  end
endtask
