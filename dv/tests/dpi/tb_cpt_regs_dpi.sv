// Register map test driven from C through the software register header

module tb_cpt_regs_dpi;
  import cpt_pkg::*;

  parameter bit PatchEnable = 1'b1;
  parameter bit EccEnable = 1'b1;
  localparam int unsigned NumLanes = EccEnable ? 5 : 4;
  localparam int unsigned NumBits = NumLanes * LaneBits;
  localparam int unsigned MaxWaits = 64;
  localparam int unsigned WatchdogCycles = 2_000_000;

  logic clk = 1'b0;
  always #5 clk = ~clk;
  logic rst_n = 1'b1;
  logic phy_rst_n = 1'b1;

  // APB
  logic              psel = 1'b0;
  logic              penable = 1'b0;
  logic              pwrite = 1'b0;
  logic [ApbAw-1:0]  paddr = '0;
  logic [ApbDw-1:0]  pwdata = '0;
  logic [3:0]        pstrb = '0;
  logic [2:0]        pprot = '0;
  logic [ApbDw-1:0]  prdata;
  logic              pready;
  logic              pslverr;
  logic              irq;

  // DFI, acknowledges never given
  logic       phymstr_req;
  logic [1:0] phymstr_type;
  logic       phymstr_state_sel;
  logic       phymstr_cs_state;
  logic       phyupd_req;
  logic [1:0] phyupd_type;
  dfi_cmd_t [NumPhases-1:0] mc_cmd;
  dfi_cmd_t [NumPhases-1:0] phy_cmd;

  always_comb begin
    for (int p = 0; p < NumPhases; p++) mc_cmd[p] = DfiDeselect;
  end

  // PHY
  code_t [NumBits-1:0]  rd_dq_dly;
  code_t [NumBits-1:0]  wr_dq_dly;
  code_t [NumLanes-1:0] wr_dqs_dly;
  code_t [NumLanes-1:0] rd_gate_dly;
  code_t [NumLanes-1:0] rd_vref;
  logic                               trn_wrdata_valid;
  logic [BurstBeats-1:0][NumBits-1:0] trn_wrdata;
  logic                               wl_pulse;
  logic                               cap_valid = 1'b0;

  cpt_top #(
    .PatchEnable(PatchEnable),
    .EccEnable(EccEnable)
  ) u_dut (
    .clk_i                   (clk),
    .rst_ni                  (rst_n),
    .phy_rst_ni              (phy_rst_n),
    .psel_i                  (psel),
    .penable_i               (penable),
    .pwrite_i                (pwrite),
    .paddr_i                 (paddr),
    .pwdata_i                (pwdata),
    .pstrb_i                 (pstrb),
    .pprot_i                 (pprot),
    .prdata_o                (prdata),
    .pready_o                (pready),
    .pslverr_o               (pslverr),
    .irq_o                   (irq),
    .dfi_phymstr_req_o       (phymstr_req),
    .dfi_phymstr_ack_i       (1'b0),
    .dfi_phymstr_type_o      (phymstr_type),
    .dfi_phymstr_state_sel_o (phymstr_state_sel),
    .dfi_phymstr_cs_state_o  (phymstr_cs_state),
    .dfi_phyupd_req_o        (phyupd_req),
    .dfi_phyupd_ack_i        (1'b0),
    .dfi_phyupd_type_o       (phyupd_type),
    .dfi_mc_cmd_i            (mc_cmd),
    .dfi_phy_cmd_o           (phy_cmd),
    .phy_rd_dq_dly_o         (rd_dq_dly),
    .phy_wr_dq_dly_o         (wr_dq_dly),
    .phy_wr_dqs_dly_o        (wr_dqs_dly),
    .phy_rd_gate_dly_o       (rd_gate_dly),
    .phy_rd_vref_o           (rd_vref),
    .phy_trn_wrdata_valid_o  (trn_wrdata_valid),
    .phy_trn_wrdata_o        (trn_wrdata),
    .phy_wl_pulse_o          (wl_pulse),
    .phy_cap_valid_i         (cap_valid),
    .phy_cap_data_i          ('0),
    .phy_cap_gate_i          ('0)
  );

  // APB master for the C side
  int unsigned last_waits = 0;
  int unsigned bus_timeouts = 0;

  // Requests are set at a rising edge and reach the pins at the next falling edge,
  // so they never race the block's flops.
  logic             req_sel = 1'b0;
  logic             req_enable = 1'b0;
  logic             req_write = 1'b0;
  logic [ApbAw-1:0] req_addr = '0;
  logic [ApbDw-1:0] req_wdata = '0;
  logic [3:0]       req_strb = '0;
  logic [2:0]       req_prot = '0;

  always @(negedge clk) begin
    psel = req_sel;
    penable = req_enable;
    pwrite = req_write;
    paddr = req_addr;
    pwdata = req_wdata;
    pstrb = req_strb;
    pprot = req_prot;
  end

  task automatic bus_access(input bit write, input int addr, input int wdata, input int strb,
                            output int rdata, output int slverr);
    int unsigned waits;
    waits = 0;
    req_sel = 1'b1;
    req_enable = 1'b0;
    req_write = write;
    req_addr = addr[ApbAw-1:0];
    req_wdata = write ? wdata : $urandom;
    req_strb = write ? strb[3:0] : 4'h0;
    req_prot = 3'($urandom);
    @(posedge clk);
    req_enable = 1'b1;
    @(posedge clk);
    while (pready !== 1'b1 && waits <= MaxWaits) begin
      waits++;
      @(posedge clk);
    end
    if (waits > MaxWaits) begin
      bus_timeouts++;
      $error("APB %s 0x%04h: no PREADY within %0d wait states", write ? "write" : "read",
             addr[ApbAw-1:0], MaxWaits);
    end
    rdata = prdata;
    slverr = (pslverr === 1'b1) ? 1 : 0;
    if (!write && $isunknown(prdata)) begin
      $display("note: read 0x%04h returned unknown bits %h", addr[ApbAw-1:0], prdata);
    end
    last_waits = waits;
    req_sel = 1'b0;
    req_enable = 1'b0;
  endtask

  task automatic tb_wait_cycles(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // One capture with no command outstanding, which the block must flag
  task automatic tb_capture_pulse();
    @(negedge clk);
    cap_valid = 1'b1;
    @(negedge clk);
    cap_valid = 1'b0;
    @(posedge clk);
  endtask

  function automatic int irq_level();
    return (irq === 1'b1) ? 1 : (irq === 1'b0) ? 0 : -1;
  endfunction

`ifndef VERILATOR
  // C interface
  export "DPI-C" task apb_write;
  export "DPI-C" task apb_read;
  export "DPI-C" task tb_wait_cycles;
  export "DPI-C" task tb_capture_pulse;
  export "DPI-C" function tb_last_waits;
  export "DPI-C" function tb_irq_level;
  export "DPI-C" function tb_patch_enable;
  export "DPI-C" function tb_ecc_enable;
  import "DPI-C" context task cpt_regs_test(output int failures);

  task automatic apb_write(input int addr, input int data, input int strb, output int slverr);
    int rdata;
    bus_access(1'b1, addr, data, strb, rdata, slverr);
  endtask

  task automatic apb_read(input int addr, output int data, output int slverr);
    bus_access(1'b0, addr, 0, 0, data, slverr);
  endtask

  function automatic int tb_last_waits();
    return int'(last_waits);
  endfunction

  function automatic int tb_irq_level();
    return irq_level();
  endfunction

  function automatic int tb_patch_enable();
    return PatchEnable ? 1 : 0;
  endfunction

  function automatic int tb_ecc_enable();
    return EccEnable ? 1 : 0;
  endfunction

  task automatic run_c_test(output int failures);
    cpt_regs_test(failures);
  endtask
`else
  // Under Verilator an exported task may not hold a timing control, so the C test
  // runs in a thread of its own and the testbench carries out each step it posts.
  import "DPI-C" function void cpt_regs_bridge_start(input int patch, input int ecc);
  import "DPI-C" function void cpt_regs_bridge_poll(output int kind, output int addr,
                                                    output int data, output int strobe);
  import "DPI-C" function void cpt_regs_bridge_reply(input int data, input int slverr,
                                                     input int waits, input int irq);
  import "DPI-C" function void cpt_regs_bridge_finish();

  localparam int StepRead = 1;
  localparam int StepWrite = 2;
  localparam int StepWait = 3;
  localparam int StepCapture = 4;
  localparam int StepDone = 5;

  task automatic run_c_test(output int failures);
    int kind, addr, data, strobe, rdata, slverr;
    cpt_regs_bridge_start(PatchEnable ? 1 : 0, EccEnable ? 1 : 0);
    forever begin
      cpt_regs_bridge_poll(kind, addr, data, strobe);
      rdata = 0;
      slverr = 0;
      case (kind)
        StepRead: bus_access(1'b0, addr, 0, 0, rdata, slverr);
        StepWrite: bus_access(1'b1, addr, data, strobe, rdata, slverr);
        StepWait: tb_wait_cycles(data);
        StepCapture: tb_capture_pulse();
        StepDone: break;
        default: begin
          $error("C test posted unknown step %0d", kind);
          break;
        end
      endcase
      cpt_regs_bridge_reply(rdata, slverr, int'(last_waits), irq_level());
    end
    failures = (kind == StepDone) ? data : 1;
    cpt_regs_bridge_finish();
  endtask
`endif

  // The block must stay off the bus: no acknowledge is ever given
  always @(posedge clk) begin
    if (rst_n && phy_rst_n && phy_cmd !== mc_cmd) begin
      $error("dfi_phy_cmd_o differs from dfi_mc_cmd_i without a window");
    end
  end

  // Assertions wait for the first clock edge. A reset that one of the block's
  // flops makes acts only at that edge when the flop starts at a random value.
  initial begin
    $assertoff;
    @(posedge clk);
    @(negedge clk);
    $asserton;
  end

  initial begin
    int failures;
    failures = 0;
    // Resets fall after time 0 so that every simulator sees the edge
    #1;
    phy_rst_n = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    phy_rst_n = 1'b1;
    rst_n = 1'b1;
    repeat (8) @(posedge clk);
    run_c_test(failures);
    if (bus_timeouts != 0) failures += int'(bus_timeouts);
    if (failures == 0) begin
      $display("TEST regs_dpi PASSED");
    end else begin
      $display("TEST regs_dpi FAILED (%0d failures)", failures);
      $error("regs_dpi: %0d failures", failures);
    end
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST regs_dpi FAILED (watchdog)");
    $error("regs_dpi: watchdog after %0d cycles", WatchdogCycles);
    $finish;
  end

endmodule
