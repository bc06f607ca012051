// Register file unit test: directed checks of the APB map

module tb_cpt_regs;
  import cpt_pkg::*;

  parameter bit PatchEnable = 1'b1;
  parameter bit EccEnable = 1'b1;
  localparam int unsigned NumLanes = EccEnable ? 5 : 4;
  localparam int unsigned NumBits = NumLanes * LaneBits;
  localparam int unsigned PatchWaits = 3;
  localparam int unsigned ResWaits = 2;
  localparam int unsigned Watchdog = 100;

  logic clk = 1'b0;
  always #5 clk = ~clk;
  logic rst_n = 1'b1;

  // APB
  logic              psel;
  logic              penable;
  logic              pwrite;
  logic [ApbAw-1:0]  paddr;
  logic [ApbDw-1:0]  pwdata;
  logic [3:0]        pstrb;
  logic [ApbDw-1:0]  prdata;
  logic              pready;
  logic              pslverr;
  logic              irq;

  sub_req_t   patch_req;
  sub_rsp_t   patch_rsp;
  sub_rsp_t   patch_rsp_bfm;
  sub_req_t   res_req;
  sub_rsp_t   res_rsp;
  dce_cfg_t   dce_cfg;
  track_cfg_t track_cfg;
  cfc_cfg_t   cfc_cfg;
  logic       cmd_evt;
  logic       abort;
  ureg_req_t  ureg_req;
  ureg_rsp_t  ureg_rsp;
  stat_wr_t   stat_wr;
  err_t       err;
  cfc_stat_t  cfc_stat;
  logic       halted;
  logic [PcW-1:0] seq_pc;
  phy_set_t   live;
  win_kind_e  win_kind;
  logic [3:0] patch_evt;
  logic       ref_owed;
  logic       skip;
  win_kind_e  skip_kind;
  logic       win_len_valid;
  logic [15:0] win_len;

  // A build without the patch manager ties the window as the top level does
  if (PatchEnable) begin : g_patch_bfm
    assign patch_rsp = patch_rsp_bfm;
  end else begin : g_patch_tie
    assign patch_rsp = '{ready: 1'b1, err: patch_req.write, rdata: '0};
  end

  cpt_regs #(
    .PatchEnable (PatchEnable),
    .EccEnable   (EccEnable)
  ) u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .psel_i          (psel),
    .penable_i       (penable),
    .pwrite_i        (pwrite),
    .paddr_i         (paddr),
    .pwdata_i        (pwdata),
    .pstrb_i         (pstrb),
    .pprot_i         (3'b000),
    .prdata_o        (prdata),
    .pready_o        (pready),
    .pslverr_o       (pslverr),
    .irq_o           (irq),
    .patch_req_o     (patch_req),
    .patch_rsp_i     (patch_rsp),
    .res_req_o       (res_req),
    .res_rsp_i       (res_rsp),
    .dce_cfg_o       (dce_cfg),
    .track_cfg_o     (track_cfg),
    .cfc_cfg_o       (cfc_cfg),
    .cmd_evt_o       (cmd_evt),
    .abort_o         (abort),
    .ureg_req_i      (ureg_req),
    .ureg_rsp_o      (ureg_rsp),
    .stat_wr_i       (stat_wr),
    .err_i           (err),
    .cfc_stat_i      (cfc_stat),
    .halted_i        (halted),
    .seq_pc_i        (seq_pc),
    .live_i          (live),
    .win_kind_i      (win_kind),
    .patch_evt_i     (patch_evt),
    .ref_owed_evt_i  (ref_owed),
    .skip_i          (skip),
    .skip_kind_i     (skip_kind),
    .win_len_valid_i (win_len_valid),
    .win_len_i       (win_len)
  );

  int unsigned errors = 0;
  int unsigned cmd_pulses = 0;
  int unsigned abort_pulses = 0;

  function automatic void fail(string what);
    errors++;
    $error("%s", what);
  endfunction

  always @(posedge clk) begin
    if (cmd_evt) cmd_pulses++;
    if (abort) abort_pulses++;
  end

  // ---------------------------------------------------------------------------
  // Window responders: a fixed number of wait states, data from the address
  // ---------------------------------------------------------------------------

  function automatic logic [31:0] window_data(logic [SubAw-1:0] addr, bit patch);
    return {patch ? 8'hA5 : 8'h5A, 12'h000, addr};
  endfunction

  initial begin : patch_responder
    patch_rsp_bfm = '0;
    forever begin
      @(posedge clk);
      if (PatchEnable && patch_req.valid) begin
        sub_req_t held;
        held = patch_req;
        repeat (PatchWaits - 1) begin
          @(posedge clk);
          if (patch_req !== held) fail("patch request changed while waiting");
        end
        #1;
        patch_rsp_bfm = '{
          ready: 1'b1,
          err: held.addr == 12'hFF0,
          rdata: held.write ? '0 : window_data(held.addr, 1'b1)
        };
        @(posedge clk);
        #1;
        patch_rsp_bfm = '0;
      end
    end
  end

  initial begin : res_responder
    res_rsp = '0;
    forever begin
      @(posedge clk);
      if (res_req.valid) begin
        sub_req_t held;
        held = res_req;
        repeat (ResWaits - 1) begin
          @(posedge clk);
          if (res_req !== held) fail("result request changed while waiting");
        end
        #1;
        res_rsp = '{
          ready: 1'b1,
          err: held.write,
          rdata: held.write ? '0 : window_data(held.addr, 1'b0)
        };
        @(posedge clk);
        #1;
        res_rsp = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------

  task automatic apb(input bit write, input logic [ApbAw-1:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit slverr,
                     output int unsigned waits);
    @(posedge clk);
    #1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = strb;
    @(posedge clk);
    #1;
    penable = 1'b1;
    waits = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      waits++;
      if (waits > Watchdog) begin
        fail($sformatf("watchdog: APB access to %h never completed", addr));
        break;
      end
    end
    rdata = prdata;
    slverr = pslverr;
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_ok(logic [ApbAw-1:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    bit slverr;
    int unsigned waits;
    apb(1'b1, addr, data, 4'hF, rdata, slverr, waits);
    if (slverr) fail($sformatf("write %h: unexpected PSLVERR", addr));
    if (waits != 0) fail($sformatf("write %h: %0d wait states", addr, waits));
  endtask

  task automatic write_err(logic [ApbAw-1:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit slverr;
    int unsigned waits;
    apb(1'b1, addr, data, strb, rdata, slverr, waits);
    if (!slverr) fail($sformatf("write %h strobe %b: PSLVERR expected", addr, strb));
  endtask

  task automatic read_expect(logic [ApbAw-1:0] addr, logic [31:0] expected);
    logic [31:0] rdata;
    bit slverr;
    int unsigned waits;
    apb(1'b0, addr, '0, 4'h0, rdata, slverr, waits);
    if (slverr) fail($sformatf("read %h: unexpected PSLVERR", addr));
    if (waits != 0) fail($sformatf("read %h: %0d wait states", addr, waits));
    if (rdata !== expected) fail($sformatf("read %h: %h, expected %h", addr, rdata, expected));
  endtask

  task automatic read_err(logic [ApbAw-1:0] addr);
    logic [31:0] rdata;
    bit slverr;
    int unsigned waits;
    apb(1'b0, addr, '0, 4'h0, rdata, slverr, waits);
    if (!slverr) fail($sformatf("read %h: PSLVERR expected", addr));
  endtask

  // ---------------------------------------------------------------------------
  // Map
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [15:0] addr;
    logic [31:0] reset;
    logic [31:0] mask;
  } rw_reg_t;

  rw_reg_t rw_regs[$];

  function automatic void add_rw(logic [15:0] addr, logic [31:0] reset, int unsigned width);
    logic [31:0] mask;
    mask = width == 32 ? '1 : (32'd1 << width) - 1;
    rw_regs.push_back('{addr: addr, reset: reset, mask: mask});
  endfunction

  function automatic void build_map();
    add_rw(16'h018, 32'h0, 12);
    add_rw(16'h020, 32'd3, 8);
    add_rw(16'h024, 32'd4, 8);
    add_rw(16'h028, 32'd256, 16);
    add_rw(16'h02C, 32'd262144, 24);
    add_rw(16'h030, 32'd5000, 24);
    add_rw(16'h034, 32'd64, 16);
    add_rw(16'h038, 32'd4, 8);
    add_rw(16'h03C, 32'd2, 4);
    add_rw(16'h080, 32'd6, 8);
    add_rw(16'h084, 32'd6, 8);
    add_rw(16'h088, 32'd13, 8);
    add_rw(16'h08C, 32'd140, 10);
    add_rw(16'h090, 32'd3120, 16);
    add_rw(16'h094, 32'd1, 4);
    add_rw(16'h098, 32'd2, 4);
    add_rw(16'h09C, 32'd1, 6);
    add_rw(16'h0A0, 32'd3, 6);
    add_rw(16'h0A4, 32'd4, 6);
    add_rw(16'h0A8, 32'd3, 6);
    add_rw(16'h0AC, 32'd6, 6);
    add_rw(16'h0B0, 32'd6, 6);
    add_rw(16'h0B4, 32'd2, 6);
    add_rw(16'h0B8, 32'd10, 6);
    add_rw(16'h0BC, 32'd3, 6);
    add_rw(16'h0C0, 32'd4, 4);
    add_rw(16'h0C4, 32'd0, 2);
    add_rw(16'h0C8, 32'd6, 4);
    add_rw(16'h0CC, 32'd32, 8);
    add_rw(16'h0D0, 32'd0, 17);
    add_rw(16'h0D4, 32'd0, 4);
    for (int unsigned i = 0; i < 16; i++) add_rw(16'h100 + 16'(4 * i), 32'h0, 32);
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_reset_values();
    logic [31:0] hwcfg;
    hwcfg = {11'b0, 3'(NumLanes), EccEnable, PatchEnable, 8'd1, 8'd0};
    read_expect(16'h000, 32'h4350_5453);
    read_expect(16'h004, hwcfg);
    read_expect(16'h008, 32'h0);
    read_expect(16'h00C, 32'h0);
    read_expect(16'h014, 32'h0);
    read_expect(16'h01C, 32'h0);
    read_expect(16'h040, 32'h0);
    read_expect(16'h044, 32'h0);
    read_expect(16'h048, 32'h0);
    read_expect(16'h04C, 32'h0);
    foreach (rw_regs[i]) read_expect(rw_regs[i].addr, rw_regs[i].reset);
    if (irq !== 1'b0) fail("irq set after reset");
    if (track_cfg.enable !== 1'b0) fail("tracking enabled after reset");
    if (dce_cfg.t_refi !== 16'd3120 || dce_cfg.t_rfc !== 10'd140 ||
        dce_cfg.capture_timeout !== 8'd32) begin
      fail("dce_cfg reset values");
    end
    if (cfc_cfg.timeout !== 16'd256 || cfc_cfg.retry_limit !== 8'd3 ||
        cfc_cfg.err_limit !== 8'd4) begin
      fail("cfc_cfg reset values");
    end
  endtask

  task automatic test_rw();
    logic [31:0] value;
    foreach (rw_regs[i]) begin
      value = $urandom;
      write_ok(rw_regs[i].addr, value);
      read_expect(rw_regs[i].addr, value & rw_regs[i].mask);
    end
    // Configuration outputs follow the registers
    write_ok(16'h08C, 32'd200);
    write_ok(16'h0D0, 32'h1_2345);
    write_ok(16'h0D4, 32'd9);
    write_ok(16'h028, 32'd77);
    write_ok(16'h030, 32'h00AB_CDEF);
    if (dce_cfg.t_rfc !== 10'd200 || dce_cfg.train_row !== 17'h1_2345 ||
        dce_cfg.train_bank !== 4'd9) begin
      fail("dce_cfg does not follow the timing registers");
    end
    if (cfc_cfg.timeout !== 16'd77) fail("cfc_cfg does not follow CFC_TIMEOUT");
    if (track_cfg.interval !== 24'hAB_CDEF) fail("track_cfg does not follow TRACK_INTERVAL");
  endtask

  task automatic test_errors();
    // Read-only registers refuse writes and keep their value
    write_err(16'h000, 32'h1);
    write_err(16'h004, 32'h1);
    write_err(16'h010, 32'h1);
    write_err(16'h01C, 32'h1);
    write_err(16'h040, 32'h1);
    write_err(16'h200, 32'h1);
    write_err(16'h240, 32'h1);
    write_err(16'h400, 32'h1);
    write_err(16'h580, 32'h1);
    read_expect(16'h000, 32'h4350_5453);
    // Unaligned and partial accesses change nothing
    write_ok(16'h020, 32'h11);
    read_err(16'h002);
    write_err(16'h021, 32'h1);
    write_err(16'h020, 32'h55, 4'b0111);
    write_err(16'h020, 32'h55, 4'b0000);
    write_err(16'h2000 + 16'h3, 32'h0);
    read_expect(16'h020, 32'h11);
    // Holes in the map
    read_err(16'h050);
    read_err(16'h07C);
    read_err(16'h0D8);
    read_err(16'h140);
    read_err(16'h234);
    read_err(16'h248);
    if (!EccEnable) begin
      read_err(16'h400 + 16'(4 * NumBits));
      read_err(16'h4A0 + 16'(4 * NumBits));
    end
    read_err(16'h540 + 16'(4 * NumLanes));
    read_err(16'h560 + 16'(4 * NumLanes));
    read_err(16'h580 + 16'(4 * NumLanes));
    read_err(16'h2400);
    read_err(16'hFFFC);
    write_err(16'h050, 32'h1);
  endtask

  task automatic test_ctrl_cmd();
    int unsigned pulses;
    pulses = abort_pulses;
    write_ok(16'h008, 32'h3);
    run(2);
    if (abort_pulses != pulses + 1) fail("CTRL.ABORT did not pulse once");
    if (track_cfg.enable !== 1'b1) fail("TRACK_ENABLE not set");
    read_expect(16'h008, 32'h2);
    write_ok(16'h008, 32'h0);
    if (track_cfg.enable !== 1'b0) fail("TRACK_ENABLE not cleared");
    pulses = cmd_pulses;
    write_ok(16'h00C, 32'hDEAD_1234);
    run(2);
    if (cmd_pulses != pulses + 1) fail("CMD write did not pulse once");
    read_expect(16'h00C, 32'h1234);
  endtask

  task automatic pulse_inputs(input int unsigned cause);
    @(posedge clk);
    #1;
    case (cause)
      0: stat_wr = '{valid: 1'b1, kind: WbIrq, data: 32'h0000_0001};
      1: stat_wr = '{valid: 1'b1, kind: WbIrq, data: 32'h0000_0002};
      2: halted = 1'b1;
      3: err = '{valid: 1'b1, cls: ErrSignature};
      4, 5, 6, 7: patch_evt[cause-4] = 1'b1;
      8: begin
        skip = 1'b1;
        skip_kind = WinTracking;
      end
      9: ref_owed = 1'b1;
      10: err = '{valid: 1'b1, cls: ErrCapture};
      11: err = '{valid: 1'b1, cls: ErrDfi};
      default: begin
      end
    endcase
    @(posedge clk);
    #1;
    stat_wr = '0;
    err = '0;
    patch_evt = '0;
    skip = 1'b0;
    ref_owed = 1'b0;
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic test_irq();
    // Each cause alone sets exactly its bit
    write_ok(16'h018, 32'h0);
    for (int unsigned cause = 0; cause < 12; cause++) begin
      pulse_inputs(cause);
      run(1);
      read_expect(16'h014, 32'd1 << cause);
      if (irq !== 1'b0) fail("irq with nothing enabled");
      write_ok(16'h018, 32'd1 << cause);
      if (irq !== 1'b1) fail($sformatf("irq not raised for cause %0d", cause));
      write_ok(16'h014, 32'd1 << cause);
      run(1);
      if (irq !== 1'b0) fail($sformatf("irq not cleared for cause %0d", cause));
      read_expect(16'h014, 32'h0);
      write_ok(16'h018, 32'h0);
      halted = 1'b0;
    end
    // Causes that are not interrupts
    err = '{valid: 1'b1, cls: ErrAbort};
    skip = 1'b1;
    skip_kind = WinTraining;
    run(1);
    #1;
    err = '0;
    skip = 1'b0;
    run(1);
    read_expect(16'h014, 32'h0);
    // Halt level held high does not set FATAL again
    halted = 1'b1;
    run(3);
    write_ok(16'h014, 32'hFFF);
    run(3);
    read_expect(16'h014, 32'h0);
    halted = 1'b0;
    // A cause in the cycle of its clear stays set
    fork
      write_ok(16'h014, 32'h1);
      begin
        @(posedge clk);
        @(posedge clk);
        #1;
        stat_wr = '{valid: 1'b1, kind: WbIrq, data: 32'h0000_0001};
        @(posedge clk);
        #1;
        stat_wr = '0;
      end
    join
    read_expect(16'h014, 32'h1);
    write_ok(16'h014, 32'h1);
    read_expect(16'h014, 32'h0);
  endtask

  task automatic test_status();
    // Status and cause words from the write buffer
    @(posedge clk);
    #1;
    stat_wr = '{valid: 1'b1, kind: WbStatus, data: 32'hFFFF_ABCD};
    @(posedge clk);
    #1;
    stat_wr = '{valid: 1'b1, kind: WbIrq, data: 32'h1234_5600};
    @(posedge clk);
    #1;
    stat_wr = '0;
    seq_pc = 12'hA5C;
    win_kind = WinTracking;
    halted = 1'b0;
    run(1);
    read_expect(16'h010, {12'hA5C, 1'b1, 2'(WinTracking), 1'b0, 16'hABCD});
    read_expect(16'h01C, 32'h1234_5600);
    win_kind = WinNone;
    read_expect(16'h010, {12'hA5C, 1'b0, 2'(WinNone), 1'b0, 16'hABCD});
    read_expect(16'h014, 32'h0);

    // Window counters
    for (int unsigned k = 0; k < 3; k++) begin
      @(posedge clk);
      #1;
      skip = 1'b1;
      skip_kind = k == 1 ? WinUpdate : WinTracking;
      win_len_valid = 1'b1;
      win_len = k == 1 ? 16'd150 : 16'(40 + k);
      @(posedge clk);
      #1;
      skip = 1'b0;
      win_len_valid = 1'b0;
    end
    run(1);
    // The skip pulse of the interrupt test counted too
    read_expect(16'h040, 32'd3);
    read_expect(16'h044, 32'd3);
    read_expect(16'h048, 32'd150);
    read_expect(16'h04C, 32'd42);
    write_ok(16'h014, 32'hFFF);

    // Checker statistics
    for (int unsigned c = 0; c < NumErrClasses; c++) cfc_stat.count[c] = 16'(c * 3 + 1);
    cfc_stat.first_cls = ErrTimeout;
    cfc_stat.first_pc = 12'h123;
    cfc_stat.last_cls = ErrDfi;
    cfc_stat.last_pc = 12'h7FE;
    cfc_stat.logged = 1'b1;
    for (int unsigned c = 0; c < NumErrClasses; c++) read_expect(16'h200 + 16'(4 * c), c * 3 + 1);
    read_expect(16'h240, {1'b1, 3'b0, 12'h123, 12'h0, 4'(ErrTimeout)});
    read_expect(16'h244, {1'b1, 3'b0, 12'h7FE, 12'h0, 4'(ErrDfi)});

    // Live codes
    for (int unsigned b = 0; b < MaxBits; b++) begin
      live.rd_dq[b] = code_t'(b);
      live.wr_dq[b] = code_t'(63 - b);
    end
    for (int unsigned l = 0; l < MaxLanes; l++) begin
      live.wr_dqs[l] = code_t'(10 + l);
      live.rd_gate[l] = code_t'(20 + l);
      live.rd_vref[l] = code_t'(30 + l);
    end
    for (int unsigned b = 0; b < NumBits; b++) begin
      read_expect(16'h400 + 16'(4 * b), b);
      read_expect(16'h4A0 + 16'(4 * b), 63 - b);
    end
    for (int unsigned l = 0; l < NumLanes; l++) begin
      read_expect(16'h540 + 16'(4 * l), 10 + l);
      read_expect(16'h560 + 16'(4 * l), 20 + l);
      read_expect(16'h580 + 16'(4 * l), 30 + l);
    end
  endtask

  task automatic test_windows();
    logic [31:0] rdata;
    bit slverr;
    int unsigned waits;
    // Patch window: stretched by the manager's wait states
    apb(1'b0, 16'h1004, '0, 4'h0, rdata, slverr, waits);
    if (PatchEnable) begin
      if (waits != PatchWaits || slverr || rdata !== window_data(12'h004, 1'b1)) begin
        fail($sformatf("patch read: waits %0d err %0d data %h", waits, slverr, rdata));
      end
    end else if (waits != 0 || slverr || rdata !== '0) begin
      fail("patch read in a build without the patch manager");
    end
    apb(1'b1, 16'h1800, 32'h1111_2222, 4'hF, rdata, slverr, waits);
    if (PatchEnable) begin
      if (waits != PatchWaits || slverr) fail("patch write");
      if (patch_req.valid) fail("patch request after the transfer");
    end else if (!slverr) begin
      fail("patch write accepted in a build without the patch manager");
    end
    if (PatchEnable) begin
      apb(1'b1, 16'h1FF0, 32'h0, 4'hF, rdata, slverr, waits);
      if (!slverr) fail("refused patch access without PSLVERR");
    end
    // Result window: read stretched, write refused by the guard
    apb(1'b0, 16'h23FC, '0, 4'h0, rdata, slverr, waits);
    if (waits != ResWaits || slverr || rdata !== window_data(12'h3FC, 1'b0)) begin
      fail($sformatf("result read: waits %0d err %0d data %h", waits, slverr, rdata));
    end
    apb(1'b1, 16'h2010, 32'h5, 4'hF, rdata, slverr, waits);
    if (!slverr) fail("result window write without PSLVERR");
  endtask

  task automatic test_ureg();
    logic [31:0] params[16];
    for (int unsigned i = 0; i < 16; i++) begin
      params[i] = $urandom;
      write_ok(16'h100 + 16'(4 * i), params[i]);
    end
    write_ok(16'h00C, 32'h0000_0042);
    write_ok(16'h020, 32'd5);
    write_ok(16'h024, 32'd7);
    write_ok(16'h034, 32'h0000_BEEF);
    write_ok(16'h038, 32'd9);
    write_ok(16'h03C, 32'd3);
    write_ok(16'h008, 32'h2);
    for (int unsigned i = 0; i < 16; i++) ureg_read(RegsIdxParam0 + 12'(i), params[i]);
    ureg_read(RegsIdxCmd, 32'h42);
    ureg_read(RegsIdxRetryLimit, 32'd5);
    ureg_read(RegsIdxErrLimit, 32'd7);
    ureg_read(RegsIdxTrackCfg, {16'hBEEF, 8'd9, 4'd3, 3'b0, 1'b1});
    ureg_read(12'h020, 32'h0);
    // Other spaces get no answer from the registers
    @(posedge clk);
    #1;
    ureg_req = '{valid: 1'b1, write: 1'b0, addr: '{space: SpacePhy, index: 12'h0}, wdata: '0};
    @(posedge clk);
    #1;
    ureg_req = '0;
    @(posedge clk);
    if (ureg_rsp !== '0) fail("registers answered another space");

    // A microcode read in the cycle of an APB write returns the old value
    fork
      write_ok(16'h104, 32'h600D_F00D);
      begin
        @(posedge clk);
        @(posedge clk);
        #1;
        ureg_req = '{
          valid: 1'b1,
          write: 1'b0,
          addr: '{space: SpaceRegs, index: RegsIdxParam0 + 12'd1},
          wdata: '0
        };
        @(posedge clk);
        #1;
        ureg_req = '0;
        @(posedge clk);
        if (!ureg_rsp.valid || ureg_rsp.rdata !== params[1])
          fail("read in the write cycle not old value");
      end
    join
    ureg_read(RegsIdxParam0 + 12'd1, 32'h600D_F00D);
  endtask

  task automatic ureg_read(logic [11:0] index, logic [31:0] expected);
    @(posedge clk);
    #1;
    ureg_req = '{
      valid: 1'b1,
      write: 1'b0,
      addr: '{space: SpaceRegs, index: index},
      wdata: '0
    };
    @(posedge clk);
    #1;
    ureg_req = '0;
    @(posedge clk);
    if (!ureg_rsp.valid || ureg_rsp.rdata !== expected) begin
      fail($sformatf("ureg index %h: %h, expected %h", index, ureg_rsp.rdata, expected));
    end
  endtask

  task automatic test_reset();
    logic [31:0] rdata;
    bit slverr;
    int unsigned waits;
    // PREADY stays low in reset, and a setup cycle inside reset costs one wait
    write_ok(16'h020, 32'd99);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 16'h020;
    pstrb = 4'h0;
    @(posedge clk);
    #1;
    penable = 1'b1;
    repeat (3) begin
      @(posedge clk);
      if (pready) fail("PREADY high in reset");
    end
    #1;
    rst_n = 1'b1;
    waits = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      waits++;
      if (waits > Watchdog) break;
    end
    if (waits != 1 || prdata !== 32'd3 || pslverr) begin
      fail($sformatf("access across reset: waits %0d data %h", waits, prdata));
    end
    #1;
    psel = 1'b0;
    penable = 1'b0;

    // An access whose setup is the first cycle out of reset has no wait state
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    psel = 1'b1;
    pwrite = 1'b0;
    paddr = 16'h000;
    @(posedge clk);
    #1;
    penable = 1'b1;
    @(posedge clk);
    if (!pready || prdata !== 32'h4350_5453) fail("first access after reset");
    #1;
    psel = 1'b0;
    penable = 1'b0;
    apb(1'b0, 16'h020, '0, 4'h0, rdata, slverr, waits);
    if (rdata !== 32'd3) fail("RETRY_LIMIT not reset");
  endtask

  initial begin
    $display("tb_cpt_regs: PatchEnable %0d EccEnable %0d", PatchEnable, EccEnable);
    // Released resets fall in the update region of time zero, so every flop sees the edge
    rst_n <= 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    ureg_req = '0;
    stat_wr = '0;
    err = '0;
    cfc_stat = '0;
    halted = 1'b0;
    seq_pc = '0;
    live = '0;
    win_kind = WinNone;
    patch_evt = '0;
    ref_owed = 1'b0;
    skip = 1'b0;
    skip_kind = WinNone;
    win_len_valid = 1'b0;
    win_len = '0;
    build_map();
    rst_n = 1'b0;
    run(3);
    #1;
    rst_n = 1'b1;

    test_reset_values();
    test_rw();
    test_errors();
    test_ctrl_cmd();
    test_irq();
    test_status();
    test_windows();
    test_ureg();
    test_reset();

    if (errors == 0) begin
      $display("TEST tb_cpt_regs PASSED");
    end else begin
      $display("TEST tb_cpt_regs FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (20000) @(posedge clk);
    $error("watchdog: test did not finish");
    $finish;
  end

endmodule
