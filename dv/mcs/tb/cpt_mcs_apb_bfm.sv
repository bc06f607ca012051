// APB4 master for the scheduler's register port

module cpt_mcs_apb_bfm
  import cpt_mcs_regmap_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        psel_o,
    output logic        penable_o,
    output logic        pwrite_o,
    output logic [11:0] paddr_o,
    output logic [31:0] pwdata_o,
    output logic [ 3:0] pstrb_o,
    output logic [ 2:0] pprot_o,
    input  logic [31:0] prdata_i,
    input  logic        pready_i,
    input  logic        pslverr_i
);

  // Knobs
  int ready_timeout = 64;  // access cycles before a transfer is abandoned
  bit expect_no_wait = 1;  // the register port answers in the first access cycle
  int poll_limit = 200_000;  // status reads before a firmware queue wait gives up
  logic [3:0] write_strobe = 4'hF;
  logic [2:0] prot = 3'b000;
  bit verbose = 0;
  bit wait_for_reset = 1;  // hold transfers until the block is out of reset

  // Initialization. The waits are sized for simulation and must cover the
  // rank model's InitResetWait and InitCkeWait.
  int init_reset_wait = 100;
  int init_cke_wait = 150;
  logic [13:0] mode_value[7] = '{
      14'h0D50,  // MR0: BL8, CL 22, WR 24, DLL reset
      14'h0001,  // MR1: DLL on
      14'h0028,  // MR2: CWL 16
      14'h0000,  // MR3
      14'h0000,  // MR4
      14'h0000,  // MR5
      14'h1000  // MR6: tCCD_L 8
  };

  // Statistics
  int n_writes = 0;
  int n_reads = 0;
  int n_slverr = 0;
  int n_wait_states = 0;
  int n_errors = 0;
  string first_error = "";

  semaphore bus = new(1);
  int edges_out_of_reset = 0;

  // The block leaves reset on the second edge after rst_ni rises
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) edges_out_of_reset <= 0;
    else if (edges_out_of_reset < 2) edges_out_of_reset <= edges_out_of_reset + 1;
  end

  initial begin
    psel_o    = 1'b0;
    penable_o = 1'b0;
    pwrite_o  = 1'b0;
    paddr_o   = '0;
    pwdata_o  = '0;
    pstrb_o   = '0;
    pprot_o   = '0;
  end

  // A failed check of this model, counted for the test's summary
  function automatic void fail(string message);
    n_errors++;
    if (first_error == "") first_error = message;
    $error("%s", message);
  endfunction

  // One transfer, setup then access, with a bound on PREADY
  task automatic transfer(input bit write_access, input reg_addr_t addr, input reg_data_t wdata,
                          output reg_data_t rdata, output bit err);
    int waits;
    bus.get(1);
    if (wait_for_reset) wait (rst_ni === 1'b1 && edges_out_of_reset >= 2);
    @(posedge clk_i);
    psel_o    <= 1'b1;
    penable_o <= 1'b0;
    pwrite_o  <= write_access;
    paddr_o   <= addr;
    pwdata_o  <= write_access ? wdata : '0;
    pstrb_o   <= write_access ? write_strobe : 4'h0;
    pprot_o   <= prot;
    @(posedge clk_i);
    penable_o <= 1'b1;
    waits = 0;
    rdata = '0;
    err   = 1'b1;
    forever begin
      @(posedge clk_i);
      if (pready_i === 1'b1) begin
        rdata = prdata_i;
        err   = (pslverr_i === 1'b1);
        if ($isunknown(pslverr_i)) fail($sformatf("APB %s: PSLVERR unknown", reg_name(addr)));
        if (!write_access && $isunknown(prdata_i))
          fail($sformatf("APB read %s: PRDATA unknown (%h)", reg_name(addr), prdata_i));
        break;
      end
      if (pready_i !== 1'b0) fail($sformatf("APB %s: PREADY unknown", reg_name(addr)));
      waits++;
      if (waits >= ready_timeout) begin
        fail($sformatf("APB %s at 0x%03h: no PREADY in %0d cycles", write_access ? "write" : "read", addr,
               ready_timeout));
        break;
      end
    end
    if (waits > 0 && waits < ready_timeout) begin
      n_wait_states += waits;
      if (expect_no_wait)
        fail($sformatf("APB %s: PREADY came after %0d wait states, the port answers in one cycle",
               reg_name(addr), waits));
    end
    psel_o    <= 1'b0;
    penable_o <= 1'b0;
    pwrite_o  <= 1'b0;
    if (write_access) n_writes++;
    else n_reads++;
    if (err) n_slverr++;
    if (verbose)
      $display("%t APB %s %s = 0x%08h%s", $time, write_access ? "wr" : "rd", reg_name(addr),
               write_access ? wdata : rdata, err ? " PSLVERR" : "");
    bus.put(1);
  endtask

  // Write, returning PSLVERR
  task automatic write(input reg_addr_t addr, input reg_data_t data, output bit err);
    reg_data_t unused;
    transfer(1'b1, addr, data, unused, err);
  endtask

  // Read, returning PSLVERR
  task automatic read(input reg_addr_t addr, output reg_data_t data, output bit err);
    transfer(1'b0, addr, '0, data, err);
  endtask

  // Write that must not fail
  task automatic wr(input reg_addr_t addr, input reg_data_t data);
    bit err;
    write(addr, data, err);
    if (err) fail($sformatf("APB write %s = 0x%08h: PSLVERR", reg_name(addr), data));
  endtask

  // Read that must not fail
  task automatic rd(input reg_addr_t addr, output reg_data_t data);
    bit err;
    read(addr, data, err);
    if (err) fail($sformatf("APB read %s: PSLVERR", reg_name(addr)));
  endtask

  // Read and compare the bits under mask
  task automatic rd_expect(input reg_addr_t addr, input reg_data_t expected,
                           input reg_data_t mask = '1);
    reg_data_t data;
    rd(addr, data);
    if ((data & mask) !== (expected & mask))
      fail($sformatf("APB read %s: 0x%08h, expected 0x%08h under mask 0x%08h", reg_name(addr), data,
             expected, mask));
  endtask

  // Read-modify-write of a field
  task automatic rmw(input reg_addr_t addr, input reg_data_t mask, input reg_data_t value);
    reg_data_t data;
    rd(addr, data);
    wr(addr, (data & ~mask) | (value & mask));
  endtask

  // Push one firmware queue entry, waiting for room first
  task automatic cmdq_push(input cmdq_op_e op, input int unsigned arg = 0,
                           input int unsigned mr = 0);
    reg_data_t status;
    int polls;
    polls = 0;
    forever begin
      rd(RegCmdqStatus, status);
      if (status[CmdqStatusCountLsb+:4] < CmdqEntries) break;
      polls++;
      if (polls >= poll_limit) begin
        fail($sformatf("firmware queue stayed full for %0d polls", poll_limit));
        return;
      end
    end
    wr(RegCmdqArg, reg_data_t'(arg[23:0]));
    wr(RegCmdqPush, cmdq_push_word(op, mr));
  endtask

  // Wait until the firmware queue has run every entry
  task automatic cmdq_wait_done();
    reg_data_t status;
    int polls;
    polls = 0;
    forever begin
      rd(RegCmdqStatus, status);
      if (status[CmdqStatusCountLsb+:4] == 0 && !status[CmdqStatusBusy]) break;
      polls++;
      if (polls >= poll_limit) begin
        fail($sformatf("firmware queue not done after %0d polls (CMDQ_STATUS 0x%08h)", poll_limit, status));
        return;
      end
    end
    rd(RegIrqStatus, status);
    if (!status[IrqCmdqDoneBit])
      fail($sformatf("firmware queue empty and idle but IRQ_STATUS.CMDQ_DONE is clear (0x%08h)", status));
    wr(RegIrqStatus, reg_data_t'(1) << IrqCmdqDoneBit);
  endtask

  // DRAM power-up through the firmware queue, then CTRL with INIT_DONE set.
  // The mode registers go in the order MR3, MR6, MR5, MR4, MR2, MR1, MR0.
  task automatic init_dram(input reg_data_t ctrl = CtrlReset);
    static int mode_order[7] = '{3, 6, 5, 4, 2, 1, 0};
    wr(RegIrqStatus, reg_data_t'(1) << IrqCmdqDoneBit);
    cmdq_push(OpResetN, 1);
    cmdq_push(OpWait, init_reset_wait);
    cmdq_push(OpCke, 1);
    cmdq_push(OpWait, init_cke_wait);
    foreach (mode_order[index]) begin
      cmdq_push(OpMrs, mode_value[mode_order[index]], mode_order[index]);
    end
    cmdq_push(OpZqcl);
    cmdq_wait_done();
    wr(RegCtrl, ctrl | (reg_data_t'(1) << CtrlInitDone));
  endtask

endmodule
