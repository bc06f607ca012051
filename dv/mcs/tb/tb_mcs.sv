// Scheduler testbench: cpt_mcs_top between the host, APB and DFI PHY models

`timescale 1ns / 1ps

module tb_mcs
  import cpt_mcs_pkg::*;
();

  localparam realtime ClockPeriod = 2.5ns;

  // Register map
  localparam logic [ApbAw-1:0] RegId = 12'h000;
  localparam logic [ApbAw-1:0] RegCtrl = 12'h004;
  localparam logic [ApbAw-1:0] RegStatus = 12'h008;
  localparam logic [ApbAw-1:0] RegIrqStatus = 12'h00C;
  localparam logic [ApbAw-1:0] RegIrqEnable = 12'h010;
  localparam logic [ApbAw-1:0] RegTim0 = 12'h020;
  localparam logic [ApbAw-1:0] RegTim1 = 12'h024;
  localparam logic [ApbAw-1:0] RegTim2 = 12'h028;
  localparam logic [ApbAw-1:0] RegTim3 = 12'h02C;
  localparam logic [ApbAw-1:0] RegTim4 = 12'h030;
  localparam logic [ApbAw-1:0] RegPhase = 12'h034;
  localparam logic [ApbAw-1:0] RegDfiTiming = 12'h038;
  localparam logic [ApbAw-1:0] RegRdTimeout = 12'h03C;
  localparam logic [ApbAw-1:0] RegPolicy = 12'h040;
  localparam logic [ApbAw-1:0] RegAgeLimit = 12'h044;
  localparam logic [ApbAw-1:0] RegRefCtrl = 12'h048;
  localparam logic [ApbAw-1:0] RegZqInterval = 12'h04C;
  localparam logic [ApbAw-1:0] RegWinLimit = 12'h050;
  localparam logic [ApbAw-1:0] RegScrubInterval = 12'h054;
  localparam logic [ApbAw-1:0] RegScrubStart = 12'h058;
  localparam logic [ApbAw-1:0] RegScrubEnd = 12'h05C;
  localparam logic [ApbAw-1:0] RegEccInj = 12'h060;
  localparam logic [ApbAw-1:0] RegEccInjData = 12'h064;
  localparam logic [ApbAw-1:0] RegEccInjCheck = 12'h068;
  localparam logic [ApbAw-1:0] RegEccClear = 12'h06C;
  localparam logic [ApbAw-1:0] RegCeCount = 12'h070;
  localparam logic [ApbAw-1:0] RegUeCount = 12'h074;
  localparam logic [ApbAw-1:0] RegCeFirstAddr = 12'h080;
  localparam logic [ApbAw-1:0] RegCeFirstInfo = 12'h084;
  localparam logic [ApbAw-1:0] RegCeLastAddr = 12'h088;
  localparam logic [ApbAw-1:0] RegCeLastInfo = 12'h08C;
  localparam logic [ApbAw-1:0] RegUeFirstAddr = 12'h090;
  localparam logic [ApbAw-1:0] RegUeFirstInfo = 12'h094;
  localparam logic [ApbAw-1:0] RegUeLastAddr = 12'h098;
  localparam logic [ApbAw-1:0] RegUeLastInfo = 12'h09C;
  localparam logic [ApbAw-1:0] RegCmdqArg = 12'h0A0;
  localparam logic [ApbAw-1:0] RegCmdqPush = 12'h0A4;
  localparam logic [ApbAw-1:0] RegCmdqStatus = 12'h0A8;
  localparam logic [ApbAw-1:0] RegPerfClear = 12'h100;
  localparam logic [ApbAw-1:0] RegReads = 12'h104;
  localparam logic [ApbAw-1:0] RegWrites = 12'h108;
  localparam logic [ApbAw-1:0] RegForwards = 12'h10C;
  localparam logic [ApbAw-1:0] RegRowHits = 12'h110;
  localparam logic [ApbAw-1:0] RegRowMisses = 12'h114;
  localparam logic [ApbAw-1:0] RegRowConflicts = 12'h118;
  localparam logic [ApbAw-1:0] RegRefCount = 12'h11C;
  localparam logic [ApbAw-1:0] RegRefTicks = 12'h120;
  localparam logic [ApbAw-1:0] RegWindows = 12'h124;
  localparam logic [ApbAw-1:0] RegMaxRdLatency = 12'h128;
  localparam logic [ApbAw-1:0] RegDecodeErrors = 12'h12C;
  localparam logic [ApbAw-1:0] RegRefLateCount = 12'h130;
  localparam logic [ApbAw-1:0] RegRdTimeouts = 12'h134;
  localparam logic [ApbAw-1:0] RegScrubs = 12'h138;
  localparam logic [ApbAw-1:0] RegPoisoned = 12'h13C;

  // CTRL bits
  localparam int unsigned CtrlInitDone = 0;
  localparam int unsigned CtrlScrubEn = 3;
  localparam int unsigned CtrlScrubOnCe = 4;
  localparam int unsigned CtrlPageClosed = 5;
  localparam int unsigned CtrlMapStream = 6;
  localparam int unsigned CtrlMapHash = 7;
  localparam int unsigned CtrlRows128k = 8;
  localparam logic [31:0] CtrlReset = 32'h0000_0106;

  // STATUS bits
  localparam int unsigned StatusIdle = 0;
  localparam int unsigned StatusPhymstrAck = 1;
  localparam int unsigned StatusPhyupdAck = 2;
  localparam int unsigned StatusCmdqBusy = 3;

  // ECC columns of the data bits, typed from the specification's table
  localparam logic [7:0] EccColumn[32] = '{
    8'h07, 8'h0B, 8'h13, 8'h83, 8'h0D, 8'h15, 8'h25, 8'h45,
    8'h89, 8'h51, 8'hA1, 8'hC1, 8'h0E, 8'h16, 8'h26, 8'h2A,
    8'h4A, 8'h32, 8'hA2, 8'hC2, 8'h1C, 8'h34, 8'h64, 8'hC4,
    8'h38, 8'h58, 8'h98, 8'h68, 8'hC8, 8'hB0, 8'hD0, 8'hE0
  };
  localparam logic [7:0] PoisonPattern = 8'h03;

  // Mode register values used by the tests' own initialization (CL 22, CWL 16, BL8)
  localparam int unsigned NumMrs = 7;
  localparam logic [2:0] InitMr[NumMrs] = '{3'd3, 3'd6, 3'd5, 3'd4, 3'd2, 3'd1, 3'd0};
  localparam logic [13:0] InitMrValue[NumMrs] = '{
    14'h0000, 14'h1000, 14'h0000, 14'h0000, 14'h0028, 14'h0001, 14'h0D50
  };

  // ---------------------------------------------------------------------------
  // Clock, reset and the block
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #(ClockPeriod / 2) clk = ~clk;

  logic             psel;
  logic             penable;
  logic             pwrite;
  logic [ApbAw-1:0] paddr;
  logic [ApbDw-1:0] pwdata;
  logic [      3:0] pstrb;
  logic [      2:0] pprot;
  logic [ApbDw-1:0] prdata;
  logic             pready;
  logic             pslverr;
  logic             irq;

  logic      req_valid;
  logic      req_ready;
  host_req_t req;
  logic      rsp_valid;
  logic      rsp_ready;
  rd_rsp_t   rsp;
  logic      ack_valid;
  logic      ack_ready;
  wr_ack_t   ack;

  dfi_cmd_t  [NumPhases-1:0] dfi_cmd;
  logic      [NumPhases-1:0] dfi_wrdata_en;
  dfi_data_t                 dfi_wrdata;
  logic      [NumPhases-1:0] dfi_rddata_en;
  logic      [NumPhases-1:0] dfi_rddata_valid;
  dfi_data_t                 dfi_rddata;

  logic       phymstr_req;
  logic [1:0] phymstr_type;
  logic       phymstr_state_sel;
  logic       phymstr_cs_state;
  logic       phymstr_ack;
  logic       phyupd_req;
  logic [1:0] phyupd_type;
  logic       phyupd_ack;

  cpt_mcs_top u_dut (
    .clk_i                  (clk),
    .rst_ni                 (rst_n),
    .psel_i                 (psel),
    .penable_i              (penable),
    .pwrite_i               (pwrite),
    .paddr_i                (paddr),
    .pwdata_i               (pwdata),
    .pstrb_i                (pstrb),
    .pprot_i                (pprot),
    .prdata_o               (prdata),
    .pready_o               (pready),
    .pslverr_o              (pslverr),
    .irq_o                  (irq),
    .req_valid_i            (req_valid),
    .req_ready_o            (req_ready),
    .req_i                  (req),
    .rsp_valid_o            (rsp_valid),
    .rsp_ready_i            (rsp_ready),
    .rsp_o                  (rsp),
    .ack_valid_o            (ack_valid),
    .ack_ready_i            (ack_ready),
    .ack_o                  (ack),
    .dfi_cmd_o              (dfi_cmd),
    .dfi_wrdata_en_o        (dfi_wrdata_en),
    .dfi_wrdata_o           (dfi_wrdata),
    .dfi_rddata_en_o        (dfi_rddata_en),
    .dfi_rddata_valid_i     (dfi_rddata_valid),
    .dfi_rddata_i           (dfi_rddata),
    .dfi_phymstr_req_i      (phymstr_req),
    .dfi_phymstr_type_i     (phymstr_type),
    .dfi_phymstr_state_sel_i(phymstr_state_sel),
    .dfi_phymstr_cs_state_i (phymstr_cs_state),
    .dfi_phymstr_ack_o      (phymstr_ack),
    .dfi_phyupd_req_i       (phyupd_req),
    .dfi_phyupd_type_i      (phyupd_type),
    .dfi_phyupd_ack_o       (phyupd_ack)
  );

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

  cpt_mcs_apb_bfm u_apb (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .psel_o   (psel),
    .penable_o(penable),
    .pwrite_o (pwrite),
    .paddr_o  (paddr),
    .pwdata_o (pwdata),
    .pstrb_o  (pstrb),
    .pprot_o  (pprot),
    .prdata_i (prdata),
    .pready_i (pready),
    .pslverr_i(pslverr)
  );

  cpt_mcs_dfi_phy u_phy (
    .clk_i                  (clk),
    .rst_ni                 (rst_n),
    .dfi_cmd_i              (dfi_cmd),
    .dfi_wrdata_en_i        (dfi_wrdata_en),
    .dfi_wrdata_i           (dfi_wrdata),
    .dfi_rddata_en_i        (dfi_rddata_en),
    .dfi_rddata_valid_o     (dfi_rddata_valid),
    .dfi_rddata_o           (dfi_rddata),
    .dfi_phymstr_req_o      (phymstr_req),
    .dfi_phymstr_type_o     (phymstr_type),
    .dfi_phymstr_state_sel_o(phymstr_state_sel),
    .dfi_phymstr_cs_state_o (phymstr_cs_state),
    .dfi_phymstr_ack_i      (phymstr_ack),
    .dfi_phyupd_req_o       (phyupd_req),
    .dfi_phyupd_type_o      (phyupd_type),
    .dfi_phyupd_ack_i       (phyupd_ack)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------

  string       test_name = "";
  bit          test_go = 1'b0;
  bit          test_claimed = 1'b0;
  bit          test_done = 1'b0;
  string       test_randstate;
  int unsigned tb_errors = 0;
  int unsigned tb_notes = 0;
  longint      cycles = 0;
  longint      max_cycles = 4_000_000;
  bit          trace = 1'b0;
  longint      n_queued = 0;

  always @(posedge clk) cycles <= cycles + 1;

  function automatic void tb_fail(string msg);
    tb_errors++;
    $error("[tb] %0d: %s", cycles, msg);
  endfunction

  function automatic void tb_note(string msg);
    tb_notes++;
    $display("[tb] %0d: %s", cycles, msg);
  endfunction

  task automatic wait_cycles(longint count);
    repeat (count) @(posedge clk);
  endtask

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycles >= max_cycles) begin
      $display("[tb] watchdog at %0d cycles in test %s", cycles, test_name);
      $fatal(1, "cycle watchdog expired");
    end
  end

  // A figure and its target. A missed target fails the test.
  function automatic void figure(string name, real value, real target, bit at_least);
    $display("FIGURE %s %0.2f %0.2f", name, value, target);
    if (at_least ? (value < target) : (value > target)) begin
      tb_fail($sformatf("figure %s is %0.2f, target %s %0.2f", name, value, at_least ? ">=" : "<=",
                        target));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reset state. The block leaves reset on the second rising edge after rst_n
  // rises; out_of_reset is sampled at an edge, so it is 1 from the edge after.
  // ---------------------------------------------------------------------------

  int unsigned release_edges = 0;
  logic        out_of_reset = 1'b0;
  bit          check_reset_outputs = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_edges <= 0;
      out_of_reset <= 1'b0;
    end else if (!out_of_reset) begin
      release_edges <= release_edges + 1;
      if (release_edges == 1) out_of_reset <= 1'b1;
    end
  end

  function automatic bit phase_in_reset(dfi_cmd_t cmd);
    return cmd.cs_n === 1'b1 && cmd.act_n === 1'b1 && cmd.address === '1 && cmd.bg === 2'b00 &&
        cmd.ba === 2'b00 && cmd.cke === 1'b0 && cmd.odt === 1'b0 && cmd.reset_n === 1'b0;
  endfunction

  // Outputs while in reset
  always @(posedge clk) begin
    if (!out_of_reset && check_reset_outputs && cycles > 0) begin
      if (req_ready !== 1'b0 || rsp_valid !== 1'b0 || ack_valid !== 1'b0 || pready !== 1'b0) begin
        tb_fail($sformatf("in reset: req_ready %b rsp_valid %b ack_valid %b pready %b", req_ready,
                          rsp_valid, ack_valid, pready));
      end
      for (int p = 0; p < NumPhases; p++) begin
        if (!phase_in_reset(dfi_cmd[p])) begin
          tb_fail($sformatf("in reset: phase %0d is not deselect with cke and reset_n low (%h)", p,
                            dfi_cmd[p]));
        end
      end
      if (dfi_wrdata_en !== '0 || dfi_rddata_en !== '0 || phymstr_ack !== 1'b0 ||
          phyupd_ack !== 1'b0 || irq !== 1'b0) begin
        tb_fail($sformatf("in reset: wrdata_en %b rddata_en %b phymstr_ack %b phyupd_ack %b irq %b",
                          dfi_wrdata_en, dfi_rddata_en, phymstr_ack, phyupd_ack, irq));
      end
    end
  end

  // Known outputs once out of reset
  always @(posedge clk) begin
    if (out_of_reset) begin
      if ($isunknown(
              {req_ready, rsp_valid, ack_valid, pready, irq, dfi_wrdata_en, dfi_rddata_en,
               phymstr_ack, phyupd_ack}
          )) begin
        tb_fail("control output unknown out of reset");
      end
      for (int p = 0; p < NumPhases; p++) begin
        if ($isunknown(dfi_cmd[p].cs_n) || $isunknown(dfi_cmd[p].cke) ||
            $isunknown(dfi_cmd[p].reset_n)) begin
          tb_fail($sformatf("dfi_cmd phase %0d control unknown", p));
        end
      end
    end
  end

  // Reset the block: rst_n falls and rises between edges. Returns at the edge
  // on which the block leaves reset, so the caller's next cycle is its first.
  task automatic reset_dut(int unsigned low_cycles);
    #(ClockPeriod / 4);
    rst_n = 1'b0;
    wait_cycles(low_cycles);
    #(ClockPeriod / 4);
    rst_n = 1'b1;
    wait_cycles(2);
  endtask

  // ---------------------------------------------------------------------------
  // Configuration mirrored in the testbench (controller cycles)
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned t_rcd;
    int unsigned t_rp;
    int unsigned t_ras;
    int unsigned t_rc;
    int unsigned t_rrd_s;
    int unsigned t_rrd_l;
    int unsigned t_faw;
    int unsigned t_ccd_s;
    int unsigned t_ccd_l;
    int unsigned t_rtp;
    int unsigned t_wr;
    int unsigned t_wtr_s;
    int unsigned t_wtr_l;
    int unsigned t_rtw;
    int unsigned t_rfc;
    int unsigned t_mrd;
    int unsigned t_mod;
    int unsigned t_zqcs;
    int unsigned t_zqcl;
    int unsigned t_refi;
    int unsigned row_phase;
    int unsigned rd_phase;
    int unsigned wr_phase;
    int unsigned wr_delay;
    int unsigned rden_delay;
    int unsigned rd_latency;
    int unsigned rd_slack;
    int unsigned rd_timeout;
    int unsigned age_limit;
    int unsigned ref_urgent;
    int unsigned win_limit;
  } tb_cfg_t;

  function automatic tb_cfg_t reset_cfg();
    tb_cfg_t c;
    c.t_rcd = 6;
    c.t_rp = 6;
    c.t_ras = 13;
    c.t_rc = 19;
    c.t_rrd_s = 1;
    c.t_rrd_l = 2;
    c.t_faw = 9;
    c.t_ccd_s = 1;
    c.t_ccd_l = 2;
    c.t_rtp = 4;
    c.t_wr = 11;
    c.t_wtr_s = 6;
    c.t_wtr_l = 8;
    c.t_rtw = 4;
    c.t_rfc = 140;
    c.t_mrd = 2;
    c.t_mod = 7;
    c.t_zqcs = 32;
    c.t_zqcl = 128;
    c.t_refi = 3120;
    c.row_phase = 1;
    c.rd_phase = 2;
    c.wr_phase = 0;
    c.wr_delay = 4;
    c.rden_delay = 14;
    c.rd_latency = 16;
    c.rd_slack = 0;
    c.rd_timeout = 64;
    c.age_limit = 256;
    c.ref_urgent = 4;
    c.win_limit = 262144;
    return c;
  endfunction

  tb_cfg_t     cfg = reset_cfg();
  logic [31:0] ctrl_now = CtrlReset;

  // ---------------------------------------------------------------------------
  // Address map, from the specification
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [3:0]  bank;
    logic [16:0] row;
    logic [6:0]  col;
  } tb_dram_t;

  function automatic tb_dram_t map_addr(addr_t addr);
    tb_dram_t   d;
    logic [1:0] bg;
    logic [1:0] ba;
    d.row = addr[27:11];
    if (ctrl_now[CtrlMapStream]) begin
      bg = addr[1:0];
      ba = addr[10:9];
      d.col = addr[8:2];
    end else begin
      bg = addr[10:9];
      ba = addr[8:7];
      d.col = addr[6:0];
    end
    if (ctrl_now[CtrlMapHash]) begin
      bg ^= d.row[1:0];
      ba ^= d.row[3:2];
    end
    d.bank = {bg, ba};
    return d;
  endfunction

  function automatic addr_t unmap_addr(logic [3:0] bank, logic [16:0] row, logic [6:0] col);
    logic [1:0] bg;
    logic [1:0] ba;
    addr_t      a;
    bg = bank[3:2];
    ba = bank[1:0];
    if (ctrl_now[CtrlMapHash]) begin
      bg ^= row[1:0];
      ba ^= row[3:2];
    end
    a = '0;
    a[27:11] = row;
    if (ctrl_now[CtrlMapStream]) begin
      a[1:0] = bg;
      a[10:9] = ba;
      a[8:2] = col;
    end else begin
      a[10:9] = bg;
      a[8:7] = ba;
      a[6:0] = col;
    end
    return a;
  endfunction

  // ---------------------------------------------------------------------------
  // ECC and data helpers, from the specification
  // ---------------------------------------------------------------------------

  function automatic logic [7:0] ecc_encode(logic [31:0] data);
    logic [7:0] check = '0;
    for (int i = 0; i < 32; i++) begin
      if (data[i]) check ^= EccColumn[i];
    end
    return check;
  endfunction

  // Syndrome that a flip of bit i of a beat gives (bits 32 to 39 are the check byte)
  function automatic logic [7:0] flip_syndrome(int unsigned bit_index);
    return (bit_index < 32) ? EccColumn[bit_index] : 8'(1 << (bit_index - 32));
  endfunction

  function automatic logic [31:0] beat_of(data_t data, int unsigned beat);
    return data[32*beat+:32];
  endfunction

  function automatic data_t merge_data(data_t old_data, data_t new_data, mask_t mask);
    data_t d = old_data;
    for (int j = 0; j < MaskW; j++) begin
      if (mask[j]) d[8*j+:8] = new_data[8*j+:8];
    end
    return d;
  endfunction

  function automatic data_t random_data();
    data_t d;
    for (int i = 0; i < DataW / 32; i++) d[32*i+:32] = $urandom;
    return d;
  endfunction

  // A mask that is neither empty nor full
  function automatic mask_t random_partial_mask();
    mask_t m;
    do begin
      m = $urandom;
    end while (m == '0 || m == '1);
    return m;
  endfunction

  // ---------------------------------------------------------------------------
  // DFI command monitor
  // ---------------------------------------------------------------------------

  typedef enum int {
    MonNone,
    MonAct,
    MonRd,
    MonWr,
    MonPre,
    MonPrea,
    MonRef,
    MonMrs,
    MonZqcs,
    MonZqcl,
    MonOther
  } mon_cmd_e;

  localparam int unsigned NumMonCmds = 11;

  typedef struct {
    longint      cycle;
    int unsigned phase;
    mon_cmd_e    cmd;
    logic [3:0]  bank;
    logic [16:0] row;
    logic [6:0]  col;
    logic [17:0] address;
  } mon_rec_t;

  function automatic mon_cmd_e decode_phase(dfi_cmd_t c);
    if (c.cs_n) return MonNone;
    if (!c.act_n) return MonAct;
    case (c.address[AddrRasN:AddrWeN])
      3'b101: return MonRd;
      3'b100: return MonWr;
      3'b010: return c.address[AddrAp] ? MonPrea : MonPre;
      3'b001: return MonRef;
      3'b000: return MonMrs;
      3'b110: return c.address[AddrAp] ? MonZqcl : MonZqcs;
      default: return MonOther;
    endcase
  endfunction

  function automatic string cmd_name(mon_cmd_e c);
    case (c)
      MonAct: return "ACT";
      MonRd: return "RD";
      MonWr: return "WR";
      MonPre: return "PRE";
      MonPrea: return "PREA";
      MonRef: return "REF";
      MonMrs: return "MRS";
      MonZqcs: return "ZQCS";
      MonZqcl: return "ZQCL";
      MonNone: return "none";
      default: return "other";
    endcase
  endfunction

  longint      mon_count[NumMonCmds];
  bit          mon_open[16];
  logic [16:0] mon_row[16];
  longint      bank_last_act[16];
  longint      bank_last_pre[16];
  longint      bank_last_rd[16];
  longint      bank_last_wr[16];
  longint      group_last_act[4];
  longint      group_last_col[4];
  bit          group_last_col_write[4];
  longint      last_col = -1000;
  longint      last_rd_any = -1000;
  longint      act_history[$];
  longint      last_ref_any = -1000;
  longint      last_mrs_any = -1000;
  longint      last_zq_end = -1000;
  mon_cmd_e    first_cmd_after_reset = MonNone;
  bit          first_cmd_seen = 1'b0;
  mon_rec_t    cmd_log[$];
  bit          keep_cmd_log = 1'b1;
  bit          check_cmd_timing = 1'b1;
  longint      cmd_timing_errors = 0;
  longint      busy_cycles = 0;
  longint      last_busy_cycle = 0;
  longint      cke_rise_cycle = -1;
  longint      reset_n_rise_cycle = -1;
  logic        cke_q = 1'b0;
  logic        dram_reset_n_q = 1'b0;

  function automatic void mon_clear_banks();
    for (int b = 0; b < 16; b++) begin
      mon_open[b] = 1'b0;
      mon_row[b] = '0;
      bank_last_act[b] = -1000;
      bank_last_pre[b] = -1000;
      bank_last_rd[b] = -1000;
      bank_last_wr[b] = -1000;
    end
    for (int g = 0; g < 4; g++) begin
      group_last_act[g] = -1000;
      group_last_col[g] = -1000;
      group_last_col_write[g] = 1'b0;
    end
    act_history.delete();
  endfunction

  initial begin
    mon_clear_banks();
    for (int c = 0; c < NumMonCmds; c++) mon_count[c] = 0;
  end

  // Timing in controller cycles between issue cycles, as the registers give it
  function automatic void timing_check(bit ok, string rule, mon_cmd_e cmd, int unsigned bank,
                                       longint since, int unsigned need);
    if (!ok && check_cmd_timing) begin
      cmd_timing_errors++;
      tb_fail($sformatf("%s to bank %0d breaks %s: %0d cycles, %0d needed", cmd_name(cmd), bank,
                        rule, since, need));
    end
  endfunction

  function automatic void mon_command(mon_cmd_e cmd, int unsigned phase, dfi_cmd_t c);
    longint     now = cycles;
    logic [3:0] bank = {c.bg, c.ba};
    int unsigned group = c.bg;
    mon_rec_t   rec;

    if (!first_cmd_seen) begin
      first_cmd_seen = 1'b1;
      first_cmd_after_reset = cmd;
    end
    mon_count[cmd]++;

    // Shared rules
    if (cmd != MonRd && cmd != MonWr) begin
      if (phase != cfg.row_phase) begin
        tb_fail($sformatf("%s on phase %0d, ROW_PHASE is %0d", cmd_name(cmd), phase, cfg.row_phase));
      end
    end
    timing_check(now - last_ref_any >= cfg.t_rfc, "T_RFC", cmd, bank, now - last_ref_any, cfg.t_rfc);
    timing_check(now >= last_zq_end, "T_ZQ", cmd, bank, now - last_zq_end, 0);
    if (cmd != MonMrs) begin
      timing_check(now - last_mrs_any >= cfg.t_mod, "T_MOD", cmd, bank, now - last_mrs_any,
                   cfg.t_mod);
    end

    rec.cycle = now;
    rec.phase = phase;
    rec.cmd = cmd;
    rec.bank = bank;
    rec.row = mon_row[bank];
    rec.col = c.address[9:3];
    rec.address = c.address;

    case (cmd)
      MonAct: begin
        if (mon_open[bank]) tb_fail($sformatf("ACT to open bank %0d", bank));
        timing_check(now - bank_last_pre[bank] >= cfg.t_rp, "T_RP", cmd, bank,
                     now - bank_last_pre[bank], cfg.t_rp);
        timing_check(now - bank_last_act[bank] >= cfg.t_rc, "T_RC", cmd, bank,
                     now - bank_last_act[bank], cfg.t_rc);
        timing_check(now - group_last_act[group] >= cfg.t_rrd_l, "T_RRD_L", cmd, bank,
                     now - group_last_act[group], cfg.t_rrd_l);
        if (act_history.size() > 0) begin
          timing_check(now - act_history[$] >= cfg.t_rrd_s, "T_RRD_S", cmd, bank,
                       now - act_history[$], cfg.t_rrd_s);
        end
        if (act_history.size() >= 4) begin
          timing_check(now - act_history[$-3] >= cfg.t_faw, "T_FAW", cmd, bank,
                       now - act_history[$-3], cfg.t_faw);
        end
        act_history.push_back(now);
        if (act_history.size() > 4) void'(act_history.pop_front());
        mon_open[bank] = 1'b1;
        mon_row[bank] = c.address[16:0];
        rec.row = c.address[16:0];
        bank_last_act[bank] = now;
        group_last_act[group] = now;
      end
      MonPre, MonPrea: begin
        for (int b = 0; b < 16; b++) begin
          if (cmd == MonPrea || b == bank) begin
            if (mon_open[b]) begin
              timing_check(now - bank_last_act[b] >= cfg.t_ras, "T_RAS", cmd, b,
                           now - bank_last_act[b], cfg.t_ras);
              timing_check(now - bank_last_rd[b] >= cfg.t_rtp, "T_RTP", cmd, b,
                           now - bank_last_rd[b], cfg.t_rtp);
              timing_check(now - bank_last_wr[b] >= cfg.t_wr, "T_WR", cmd, b,
                           now - bank_last_wr[b], cfg.t_wr);
            end
            mon_open[b] = 1'b0;
            bank_last_pre[b] = now;
          end
        end
      end
      MonRd, MonWr: begin
        bit write = (cmd == MonWr);
        if (phase != (write ? cfg.wr_phase : cfg.rd_phase)) begin
          tb_fail($sformatf("%s on phase %0d, expected %0d", cmd_name(cmd), phase,
                            write ? cfg.wr_phase : cfg.rd_phase));
        end
        if (!mon_open[bank]) tb_fail($sformatf("%s to closed bank %0d", cmd_name(cmd), bank));
        if (c.address[AddrBcN] !== 1'b1 || c.address[AddrAp] !== 1'b0) begin
          tb_fail($sformatf("%s with address %h: BC_n must be 1 and AP 0", cmd_name(cmd), c.address));
        end
        timing_check(now - bank_last_act[bank] >= cfg.t_rcd, "T_RCD", cmd, bank,
                     now - bank_last_act[bank], cfg.t_rcd);
        timing_check(now - group_last_col[group] >= cfg.t_ccd_l, "T_CCD_L", cmd, bank,
                     now - group_last_col[group], cfg.t_ccd_l);
        timing_check(now - last_col >= cfg.t_ccd_s, "T_CCD_S", cmd, bank, now - last_col,
                     cfg.t_ccd_s);
        if (write) begin
          timing_check(now - last_rd_any >= cfg.t_rtw, "T_RTW", cmd, bank, now - last_rd_any,
                       cfg.t_rtw);
        end else begin
          for (int g = 0; g < 4; g++) begin
            if (group_last_col_write[g]) begin
              int unsigned need = (g == group) ? cfg.t_wtr_l : cfg.t_wtr_s;
              timing_check(now - group_last_col[g] >= need, (g == group) ? "T_WTR_L" : "T_WTR_S",
                           cmd, bank, now - group_last_col[g], need);
            end
          end
        end
        last_col = now;
        group_last_col[group] = now;
        group_last_col_write[group] = write;
        if (write) begin
          bank_last_wr[bank] = now;
        end else begin
          bank_last_rd[bank] = now;
          last_rd_any = now;
        end
      end
      MonRef, MonMrs, MonZqcs, MonZqcl: begin
        for (int b = 0; b < 16; b++) begin
          if (mon_open[b]) tb_fail($sformatf("%s with bank %0d open", cmd_name(cmd), b));
          timing_check(now - bank_last_pre[b] >= cfg.t_rp, "T_RP", cmd, b, now - bank_last_pre[b],
                       cfg.t_rp);
        end
        if (cmd == MonMrs) begin
          timing_check(now - last_mrs_any >= cfg.t_mrd, "T_MRD", cmd, bank, now - last_mrs_any,
                       cfg.t_mrd);
          last_mrs_any = now;
        end
        if (cmd == MonRef) last_ref_any = now;
        if (cmd == MonZqcs) last_zq_end = now + cfg.t_zqcs;
        if (cmd == MonZqcl) last_zq_end = now + cfg.t_zqcl;
      end
      default: tb_fail($sformatf("unknown command on phase %0d: %h", phase, c));
    endcase
    if (keep_cmd_log) cmd_log.push_back(rec);
    if (trace) begin
      $display("[trace] %0d: %s phase %0d bank %0d row %h col %0d address %h", now, cmd_name(cmd),
               phase, bank, rec.row, rec.col, c.address);
    end
  endfunction

  always @(posedge clk) begin
    if (!out_of_reset) begin
      first_cmd_seen <= 1'b0;
      cke_q <= 1'b0;
      dram_reset_n_q <= 1'b0;
      if (!rst_n) mon_clear_banks();
    end else begin
      automatic int unsigned commands = 0;
      automatic logic [15:0] banks_used = '0;
      for (int p = 0; p < NumPhases; p++) begin
        automatic mon_cmd_e c = decode_phase(dfi_cmd[p]);
        if (dfi_cmd[p].cke !== dfi_cmd[0].cke || dfi_cmd[p].reset_n !== dfi_cmd[0].reset_n ||
            dfi_cmd[p].odt !== 1'b0) begin
          tb_fail($sformatf("phase %0d: cke, reset_n or odt differ from phase 0", p));
        end
        if (c != MonNone) begin
          automatic logic [3:0] bank = {dfi_cmd[p].bg, dfi_cmd[p].ba};
          commands++;
          if (dfi_cmd[p].cke !== 1'b1 || dfi_cmd[p].reset_n !== 1'b1) begin
            tb_fail($sformatf("%s with cke %b reset_n %b", cmd_name(c), dfi_cmd[p].cke,
                              dfi_cmd[p].reset_n));
          end
          if ((c == MonAct || c == MonRd || c == MonWr || c == MonPre) && banks_used[bank]) begin
            tb_fail($sformatf("two commands to bank %0d in one cycle", bank));
          end
          if (c == MonAct || c == MonRd || c == MonWr || c == MonPre) banks_used[bank] = 1'b1;
          mon_command(c, p, dfi_cmd[p]);
        end
      end
      if (commands > 2) tb_fail($sformatf("%0d commands in one cycle", commands));
      if (dfi_cmd[0].cke === 1'b1 && cke_q !== 1'b1) cke_rise_cycle <= cycles;
      if (dfi_cmd[0].reset_n === 1'b1 && dram_reset_n_q !== 1'b1) reset_n_rise_cycle <= cycles;
      cke_q <= dfi_cmd[0].cke;
      dram_reset_n_q <= dfi_cmd[0].reset_n;
      if (dfi_wrdata_en !== '0 && dfi_wrdata_en !== '1) begin
        tb_fail($sformatf("dfi_wrdata_en %b: all four phases or none", dfi_wrdata_en));
      end
      if (dfi_rddata_en !== '0 && dfi_rddata_en !== '1) begin
        tb_fail($sformatf("dfi_rddata_en %b: all four phases or none", dfi_rddata_en));
      end
      if (dfi_wrdata_en != '0 || dfi_rddata_valid != '0) begin
        busy_cycles <= busy_cycles + 1;
        last_busy_cycle <= cycles;
      end
    end
  end

  // Index of the next command record, for scans that start now
  function automatic int cmd_mark();
    return cmd_log.size();
  endfunction

  // Find a column command to an address in the log from a mark
  function automatic int find_col(addr_t addr, bit write, int from);
    tb_dram_t d = map_addr(addr);
    for (int i = from; i < cmd_log.size(); i++) begin
      if (cmd_log[i].cmd == (write ? MonWr : MonRd) && cmd_log[i].bank == d.bank &&
          cmd_log[i].row == d.row && cmd_log[i].col == d.col) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic int count_col(addr_t addr, bit write, int from);
    tb_dram_t d = map_addr(addr);
    int       n = 0;
    for (int i = from; i < cmd_log.size(); i++) begin
      if (cmd_log[i].cmd == (write ? MonWr : MonRd) && cmd_log[i].bank == d.bank &&
          cmd_log[i].row == d.row && cmd_log[i].col == d.col) begin
        n++;
      end
    end
    return n;
  endfunction

  function automatic int count_cmd(mon_cmd_e cmd, int from);
    int n = 0;
    for (int i = from; i < cmd_log.size(); i++) if (cmd_log[i].cmd == cmd) n++;
    return n;
  endfunction

  task automatic wait_col(addr_t addr, bit write, int from, longint bound, output int index);
    longint start = cycles;
    index = find_col(addr, write, from);
    while (index < 0 && cycles - start < bound) begin
      wait_cycles(1);
      index = find_col(addr, write, from);
    end
  endtask

  task automatic wait_cmd(mon_cmd_e cmd, int from, longint bound, output int index);
    longint start = cycles;
    index = -1;
    while (cycles - start < bound) begin
      for (int i = from; i < cmd_log.size(); i++) begin
        if (cmd_log[i].cmd == cmd) begin
          index = i;
          return;
        end
      end
      wait_cycles(1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Host channel monitor: acceptances and responses with their cycles
  // ---------------------------------------------------------------------------

  typedef struct {
    longint cycle;
    logic   write;
    id_t    id;
    addr_t  addr;
    data_t  data;
    mask_t  mask;
  } acc_rec_t;

  typedef struct {
    longint      cycle;
    id_t         id;
    rsp_status_e status;
    data_t       data;
    addr_t       addr;
    longint      accept_cycle;
  } rsp_rec_t;

  typedef struct {
    longint      cycle;
    id_t         id;
    ack_status_e status;
    addr_t       addr;
  } ack_rec_t;

  acc_rec_t acc_log[$];
  rsp_rec_t rsp_log[$];
  ack_rec_t ack_log[$];
  longint   n_accepted = 0;
  longint   n_rd_accepted = 0;
  longint   n_wr_accepted = 0;
  longint   n_rsp_seen = 0;
  longint   n_ack_seen = 0;
  bit       keep_host_log = 1'b1;

  // Outstanding reads and writes per id, oldest first
  acc_rec_t rd_open[256][$];
  acc_rec_t wr_open[256][$];

  always @(posedge clk) begin
    if (!out_of_reset) begin
      for (int i = 0; i < 256; i++) begin
        rd_open[i].delete();
        wr_open[i].delete();
      end
    end else begin
      if (req_valid === 1'b1 && req_ready === 1'b1) begin
        acc_rec_t a;
        a.cycle = cycles;
        a.write = req.write;
        a.id = req.id;
        a.addr = req.addr;
        a.data = req.data;
        a.mask = req.mask;
        n_accepted++;
        if (a.write) begin
          n_wr_accepted++;
          wr_open[a.id].push_back(a);
        end else begin
          n_rd_accepted++;
          rd_open[a.id].push_back(a);
        end
        if (keep_host_log) acc_log.push_back(a);
        if (trace) begin
          $display("[trace] %0d: accept %s id %0d addr %h mask %h", cycles, a.write ? "write" : "read",
                   a.id, a.addr, a.mask);
        end
      end
      if (rsp_valid === 1'b1 && rsp_ready === 1'b1) begin
        rsp_rec_t r;
        r.cycle = cycles;
        r.id = rsp.id;
        r.status = rsp.status;
        r.data = rsp.data;
        r.addr = '0;
        r.accept_cycle = -1;
        if (rd_open[rsp.id].size() > 0) begin
          automatic acc_rec_t a = rd_open[rsp.id].pop_front();
          r.addr = a.addr;
          r.accept_cycle = a.cycle;
        end else begin
          tb_fail($sformatf("read response with id %0d and no read outstanding", rsp.id));
        end
        n_rsp_seen++;
        if (keep_host_log) rsp_log.push_back(r);
        if (trace) $display("[trace] %0d: response id %0d %s", cycles, r.id, r.status.name());
        rsp_hook(r);
      end
      if (ack_valid === 1'b1 && ack_ready === 1'b1) begin
        ack_rec_t k;
        k.cycle = cycles;
        k.id = ack.id;
        k.status = ack.status;
        k.addr = '0;
        if (wr_open[ack.id].size() > 0) begin
          automatic acc_rec_t a = wr_open[ack.id].pop_front();
          k.addr = a.addr;
        end else begin
          tb_fail($sformatf("write acknowledge with id %0d and no write outstanding", ack.id));
        end
        n_ack_seen++;
        if (keep_host_log) ack_log.push_back(k);
        if (trace) $display("[trace] %0d: acknowledge id %0d %s", cycles, k.id, k.status.name());
      end
    end
  end

  // Per-response check that a test may switch on: every beat of the data of
  // an okay or corrected read carries its own address (see test_s5)
  bit check_signatures = 1'b0;

  function automatic logic [31:0] signature_beat(addr_t addr, logic [7:0] version);
    return {addr[23:0], version};
  endfunction

  function automatic bit beat_is_own(addr_t addr, logic [31:0] beat);
    return beat == '0 || beat[31:8] == addr[23:0];
  endfunction

  function automatic void rsp_hook(rsp_rec_t r);
    if (check_signatures && (r.status == RspOkay || r.status == RspCorrected)) begin
      for (int b = 0; b < BurstBeats; b++) begin
        if (!beat_is_own(r.addr, beat_of(r.data, b))) begin
          tb_fail($sformatf("read of %h (id %0d) returned beat %0d = %h, data of another address",
                            r.addr, r.id, b, beat_of(r.data, b)));
        end
      end
    end
  endfunction

  // Wait for the response of a read with a given id, from a log position
  task automatic wait_rsp(id_t id, int from, longint bound, output rsp_rec_t r, output bit found);
    longint start = cycles;
    found = 1'b0;
    while (!found && cycles - start < bound) begin
      for (int i = from; i < rsp_log.size(); i++) begin
        if (rsp_log[i].id == id) begin
          r = rsp_log[i];
          found = 1'b1;
          break;
        end
      end
      if (!found) wait_cycles(1);
    end
  endtask

  task automatic wait_ack(id_t id, int from, longint bound, output ack_rec_t k, output bit found);
    longint start = cycles;
    found = 1'b0;
    while (!found && cycles - start < bound) begin
      for (int i = from; i < ack_log.size(); i++) begin
        if (ack_log[i].id == id) begin
          k = ack_log[i];
          found = 1'b1;
          break;
        end
      end
      if (!found) wait_cycles(1);
    end
  endtask

  // Check a read response against the test's own expectation
  task automatic expect_read(id_t id, int from, rsp_status_e status, data_t data, bit check_data,
                             string what);
    rsp_rec_t r;
    bit       found;
    wait_rsp(id, from, 20000, r, found);
    if (!found) begin
      tb_fail($sformatf("%s: no response for id %0d", what, id));
    end else if (r.status != status) begin
      tb_fail($sformatf("%s: status %s, expected %s", what, r.status.name(), status.name()));
    end else if (check_data && r.data !== data) begin
      tb_fail($sformatf("%s: data %h, expected %h", what, r.data, data));
    end
  endtask

  // ---------------------------------------------------------------------------
  // PHY window monitor
  // ---------------------------------------------------------------------------

  logic   mstr_req_q = 1'b0;
  logic   mstr_ack_q = 1'b0;
  logic   upd_req_q = 1'b0;
  logic   upd_ack_q = 1'b0;
  longint windows_acked = 0;
  longint mstr_acks = 0;
  longint upd_acks = 0;
  longint mstr_ack_rise_cycle = -1;
  longint mstr_req_rise_cycle = -1;
  longint upd_req_rise_cycle = -1;
  longint both_pending_first = 0;  // 1: PHY-master first, 2: update first
  bit     both_pending = 1'b0;
  bit     check_window_ack_timing = 1'b1;

  always @(posedge clk) begin
    if (!out_of_reset) begin
      mstr_req_q <= phymstr_req;
      upd_req_q <= phyupd_req;
      mstr_ack_q <= 1'b0;
      upd_ack_q <= 1'b0;
      both_pending <= 1'b0;
    end else begin
      if (phymstr_ack === 1'b1 && phyupd_ack === 1'b1) tb_fail("both window acknowledges high");
      if (phymstr_ack === 1'b1 || phyupd_ack === 1'b1) begin
        for (int p = 0; p < NumPhases; p++) begin
          if (dfi_cmd[p].cs_n !== 1'b1) begin
            tb_fail($sformatf("command on phase %0d while a window is acknowledged", p));
          end
        end
        if (dfi_wrdata_en !== '0 || dfi_rddata_en !== '0) begin
          tb_fail("data enable while a window is acknowledged");
        end
        if (dfi_rddata_valid !== '0) begin
          tb_fail("read data returned inside a window: a read was still in flight at the acknowledge");
        end
      end

      // The acknowledge rises only on a request and falls the cycle after it falls
      if (phymstr_ack === 1'b1 && mstr_req_q !== 1'b1) begin
        tb_fail("phymstr acknowledge high the cycle after the request was low");
      end
      if (phyupd_ack === 1'b1 && upd_req_q !== 1'b1) begin
        tb_fail("phyupd acknowledge high the cycle after the request was low");
      end

      if (phymstr_req === 1'b1 && mstr_req_q !== 1'b1) mstr_req_rise_cycle <= cycles;
      if (phyupd_req === 1'b1 && upd_req_q !== 1'b1) upd_req_rise_cycle <= cycles;

      // Both pending, the PHY-master request no later than the update one:
      // PHY-master goes first. An update request that came first may already
      // have been decided on, so that order is not checked.
      if (phymstr_req === 1'b1 && phyupd_req === 1'b1 && phymstr_ack !== 1'b1 &&
          phyupd_ack !== 1'b1) begin
        both_pending <= (mstr_req_rise_cycle <= upd_req_rise_cycle);
      end else if (both_pending) begin
        if (phymstr_ack === 1'b1) both_pending_first <= 1;
        else if (phyupd_ack === 1'b1) begin
          both_pending_first <= 2;
          tb_fail("update window acknowledged ahead of an earlier PHY-master request");
        end
        both_pending <= 1'b0;
      end

      if (trace && phymstr_req !== mstr_req_q) $display("[trace] %0d: phymstr request %b", cycles, phymstr_req);
      if (trace && phyupd_req !== upd_req_q) $display("[trace] %0d: phyupd request %b", cycles, phyupd_req);
      if (trace && phymstr_ack !== mstr_ack_q) $display("[trace] %0d: phymstr acknowledge %b", cycles, phymstr_ack);
      if (trace && phyupd_ack !== upd_ack_q) $display("[trace] %0d: phyupd acknowledge %b", cycles, phyupd_ack);
      if (phymstr_ack === 1'b1 && mstr_ack_q !== 1'b1) begin
        mstr_acks <= mstr_acks + 1;
        windows_acked <= windows_acked + 1;
        mstr_ack_rise_cycle <= cycles;
        if (check_window_ack_timing) check_mstr_ack(cycles);
      end
      if (phyupd_ack === 1'b1 && upd_ack_q !== 1'b1) begin
        upd_acks <= upd_acks + 1;
        windows_acked <= windows_acked + 1;
      end
      // The bank table is taken as all closed after a PHY-master window
      if (phymstr_ack !== 1'b1 && mstr_ack_q === 1'b1) mon_clear_banks();

      mstr_req_q <= phymstr_req;
      upd_req_q <= phyupd_req;
      mstr_ack_q <= phymstr_ack;
      upd_ack_q <= phyupd_ack;
    end
  end

  // At the PHY-master acknowledge every bank is closed, and the acknowledge
  // comes more than each covering timing after its command on the port, so a
  // PHY command on any phase of the acknowledge cycle is legal
  function automatic void check_mstr_ack(longint ack_cycle);
    for (int b = 0; b < 16; b++) begin
      if (mon_open[b]) tb_fail($sformatf("phymstr acknowledge with bank %0d open", b));
      if (ack_cycle - bank_last_pre[b] <= cfg.t_rp) begin
        tb_fail($sformatf("phymstr acknowledge %0d cycles after PRE of bank %0d, T_RP %0d",
                          ack_cycle - bank_last_pre[b], b, cfg.t_rp));
      end
      if (ack_cycle - bank_last_wr[b] <= cfg.t_wr) begin
        tb_fail($sformatf("phymstr acknowledge %0d cycles after WR to bank %0d, T_WR %0d",
                          ack_cycle - bank_last_wr[b], b, cfg.t_wr));
      end
      if (ack_cycle - bank_last_rd[b] <= cfg.t_rtp) begin
        tb_fail($sformatf("phymstr acknowledge %0d cycles after RD to bank %0d, T_RTP %0d",
                          ack_cycle - bank_last_rd[b], b, cfg.t_rtp));
      end
    end
    if (ack_cycle - last_ref_any <= cfg.t_rfc) begin
      tb_fail($sformatf("phymstr acknowledge %0d cycles after REF, T_RFC %0d", ack_cycle - last_ref_any,
                        cfg.t_rfc));
    end
    if (ack_cycle - last_mrs_any <= cfg.t_mod) begin
      tb_fail($sformatf("phymstr acknowledge %0d cycles after MRS, T_MOD %0d", ack_cycle - last_mrs_any,
                        cfg.t_mod));
    end
    if (ack_cycle <= last_zq_end) tb_fail("phymstr acknowledge inside T_ZQCS or T_ZQCL");
  endfunction

  // ---------------------------------------------------------------------------
  // Model glue: the only place that names the models' own variables
  // ---------------------------------------------------------------------------

  // Address map and scrubbing into the reference model and the rank model
  task automatic models_set_map(logic [31:0] ctrl);
    u_host.tlm.set_map(ctrl[CtrlMapStream], ctrl[CtrlMapHash], ctrl[CtrlRows128k]);
    u_host.tlm.set_scrub(ctrl[CtrlScrubEn] || ctrl[CtrlScrubOnCe]);
    u_phy.set_map(ctrl[CtrlMapStream], ctrl[CtrlMapHash], ctrl[CtrlRows128k]);
  endtask

  // Refresh interval into the rank model's refresh check (DRAM clocks)
  task automatic models_set_refi(int unsigned refi_cycles);
    u_phy.t_refi = 4 * refi_cycles;
  endtask

  // Stop or restart the rank model's refresh interval check
  task automatic models_refresh_check(bit on);
    u_phy.check_refresh = on;
  endtask

  // Refreshes the PHY issues itself inside training windows, one a tREFI
  task automatic models_phy_refresh(bit on);
    u_phy.refresh_in_training = on;
    u_phy.phy_ref_period = cfg.t_refi;
  endtask

  // Read data return phase of the PHY model
  task automatic models_rd_phase_offset(int unsigned phase);
    u_phy.rd_phase_offset = phase;
  endtask

  // Requests and responses the block loses at reset are dropped from the
  // reference model's books, and requests not yet presented are dropped too.
  // The one on the channel goes again once the block takes requests.
  task automatic models_host_reset();
    u_host.clear_queue();
    u_host.flush();
    n_queued = n_accepted + ((u_host.current != null) ? 1 : 0);
  endtask

  // Reads of every address may be answered with time-out, and partial writes
  // in flight may be poisoned, while the test breaks the read path
  task automatic models_allow_timeout(bit on);
    u_host.tlm.allow_timeout_all(on);
  endtask

  // Read path faults in the PHY model
  task automatic phy_drop_next_read();
    u_phy.drop_next_read();
  endtask

  task automatic phy_delay_next_read(int unsigned delay);
    u_phy.delay_next_read(delay);
  endtask

  task automatic phy_spurious_burst();
    u_phy.spurious_burst();
  endtask

  // The next RD's own burst and a decoy burst placed in its window, as cycles
  // after its due cycle and first-beat phases
  task automatic phy_window_next_read(int own_cycle, int own_phase, addr_t decoy, int decoy_cycle,
                                      int decoy_phase);
    u_phy.window_next_read(own_cycle, own_phase, decoy, decoy_cycle, decoy_phase);
  endtask

  function automatic int phy_window_count();
    return u_phy.window_faults.size();
  endfunction

  function automatic void phy_window_fault(int index, output longint issue, output addr_t addr,
                                           output longint due);
    issue = u_phy.window_faults[index].issue;
    addr = u_phy.unmap_addr(dram_addr_t'(u_phy.window_faults[index].key));
    due = u_phy.window_faults[index].due;
  endfunction

  // The reference model's answer for a read of addr; 1 when it allows only that one
  function automatic bit models_predict(addr_t addr, output data_t data, output rsp_status_e status);
    return u_host.tlm.predict(addr, data, status);
  endfunction

  // A whole window: request, acknowledge, hold, release (mstr 0: update)
  task automatic phy_window(bit mstr, int unsigned kind, int unsigned hold);
    if (mstr) u_phy.phymstr_window(kind, hold);
    else u_phy.phyupd_window(hold);
  endtask

  // The request alone, left high until phy_release
  task automatic phy_request(bit mstr, int unsigned kind);
    if (mstr) u_phy.phymstr_request(kind);
    else u_phy.phyupd_request();
  endtask

  task automatic phy_release(bit mstr);
    if (mstr) u_phy.phymstr_release();
    else u_phy.phyupd_release();
  endtask

  // Acknowledge of a raised request, the request withdrawn at the bound
  task automatic phy_wait_grant(bit mstr, int bound, output bit granted);
    if (mstr) u_phy.phymstr_wait_grant(granted, bound);
    else u_phy.phyupd_wait_grant(granted, bound);
  endtask

  // Refreshes the rank owes by its own count, and its retention errors
  function automatic int models_rank_owed();
    return -u_phy.ref_balance;
  endfunction

  function automatic int models_rank_refresh_errors();
    return u_phy.n_refresh_errors;
  endfunction

  // Errors counted by the models
  function automatic longint model_errors();
    return longint'(u_host.n_errors) + longint'(u_phy.n_violations) + longint'(u_apb.n_errors);
  endfunction

  // Requests, with an id from the host model or an explicit one
  task automatic host_read(addr_t addr);
    n_queued++;
    u_host.read(addr);
  endtask

  task automatic host_write(addr_t addr, data_t data, mask_t mask);
    n_queued++;
    u_host.write(addr, data, mask);
  endtask

  task automatic send_read(addr_t addr, id_t id);
    n_queued++;
    u_host.read_id(id, addr);
  endtask

  task automatic send_write(addr_t addr, data_t data, mask_t mask, id_t id);
    n_queued++;
    u_host.write_id(id, addr, data, mask);
  endtask

  // Flip stored bits in the rank model and tell the reference model
  task automatic flip_both(addr_t addr, int unsigned beat, logic [39:0] bits);
    u_phy.flip(addr, beat, bits);
    u_host.tlm.flip(addr, beat, bits);
  endtask

  task automatic peek(addr_t addr, output logic [7:0][39:0] beats, output bit written);
    u_phy.peek(addr, beats, written);
  endtask

  // Backpressure knobs
  task automatic host_ready(int unsigned rsp_pct, int unsigned ack_pct);
    u_host.rsp_ready_pct = rsp_pct;
    u_host.ack_ready_pct = ack_pct;
  endtask

  task automatic host_gap(int unsigned pct);
    u_host.req_gap_pct = pct;
  endtask

  // Both readies low for stretches of low_cycles, every low_cycles + gap_cycles
  task automatic host_stall(int unsigned low_cycles, int unsigned gap_cycles);
    u_host.stall_cycles = low_cycles;
    u_host.stall_gap = gap_cycles;
  endtask

  task automatic host_stall_counts(output int unsigned stretches, output int unsigned owed);
    stretches = u_host.n_stalls;
    owed = u_host.n_stalls_owed;
  endtask

  // ECC_INJ in the reference model: once or continuous, or off
  task automatic models_inject(bit continuous, int unsigned beat, logic [39:0] bits);
    if (continuous) u_host.tlm.inject_every_write(beat, bits);
    else u_host.tlm.inject_next_write(beat, bits);
  endtask

  task automatic models_inject_off();
    u_host.tlm.inject_off();
  endtask

  // Injections placed on a burst, those the model could not place, and
  // whether one is still armed
  task automatic models_inject_counts(output int unsigned placed, output int unsigned lost,
                                      output bit armed);
    placed = u_host.tlm.n_injected;
    lost = u_host.tlm.n_inject_lost;
    armed = u_host.tlm.inject_armed;
  endtask

  // ---------------------------------------------------------------------------
  // Register helpers
  // ---------------------------------------------------------------------------

  task automatic reg_write(logic [ApbAw-1:0] addr, logic [31:0] data);
    u_apb.wr(addr, data);
  endtask

  task automatic reg_read(logic [ApbAw-1:0] addr, output logic [31:0] data);
    u_apb.rd(addr, data);
  endtask

  task automatic expect_reg(logic [ApbAw-1:0] addr, logic [31:0] expected, logic [31:0] mask,
                            string what);
    logic [31:0] value;
    reg_read(addr, value);
    if ((value & mask) !== (expected & mask)) begin
      tb_fail($sformatf("%s: register %h reads %h, expected %h (mask %h)", what, addr, value,
                        expected, mask));
    end
  endtask

  task automatic read_counter(logic [ApbAw-1:0] addr, output longint value);
    logic [31:0] v;
    reg_read(addr, v);
    value = v;
  endtask

  task automatic irq_bit(irq_e cause, output bit set);
    logic [31:0] v;
    reg_read(RegIrqStatus, v);
    set = v[cause];
  endtask

  task automatic expect_irq(irq_e cause, bit expected, string what);
    bit set;
    irq_bit(cause, set);
    if (set !== expected) begin
      tb_fail($sformatf("%s: IRQ_STATUS.%s is %b, expected %b", what, cause.name(), set, expected));
    end
  endtask

  function automatic int credit_of(logic [31:0] status);
    logic signed [4:0] credit = status[28:24];
    return int'(credit);
  endfunction

  task automatic read_credit(output int credit);
    logic [31:0] v;
    reg_read(RegStatus, v);
    credit = credit_of(v);
  endtask

  // A consistent view of the refresh books: neither count moved between two reads
  task automatic refresh_snapshot(output longint ticks, output longint count, output int credit);
    longint ticks_again;
    longint count_again;
    for (int attempt = 0; attempt < 20; attempt++) begin
      read_counter(RegRefTicks, ticks);
      read_counter(RegRefCount, count);
      read_credit(credit);
      read_counter(RegRefTicks, ticks_again);
      read_counter(RegRefCount, count_again);
      if (ticks == ticks_again && count == count_again) return;
    end
    tb_fail("refresh counters never held still for a snapshot");
  endtask

  task automatic set_ctrl(logic [31:0] value);
    reg_write(RegCtrl, value);
    ctrl_now = value;
    models_set_map(value);
  endtask

  task automatic set_tim(tb_cfg_t c);
    cfg = c;
    reg_write(RegTim0, {1'b0, 7'(c.t_rc), 1'b0, 7'(c.t_ras), 2'b0, 6'(c.t_rp), 2'b0, 6'(c.t_rcd)});
    reg_write(RegTim1, {4'b0, 4'(c.t_rtp), 1'b0, 3'(c.t_ccd_l), 1'b0, 3'(c.t_ccd_s), 2'b0,
                        6'(c.t_faw), 4'(c.t_rrd_l), 4'(c.t_rrd_s)});
    reg_write(RegTim2, {3'b0, 5'(c.t_rtw), 3'b0, 5'(c.t_wtr_l), 3'b0, 5'(c.t_wtr_s), 2'b0,
                        6'(c.t_wr)});
    reg_write(RegTim3, {1'b0, 7'(c.t_zqcs), 2'b0, 6'(c.t_mod), 4'(c.t_mrd), 2'b0, 10'(c.t_rfc)});
    reg_write(RegTim4, {6'b0, 10'(c.t_zqcl), 16'(c.t_refi)});
    reg_write(RegAgeLimit, 32'(c.age_limit));
    reg_write(RegRefCtrl, 32'(c.ref_urgent));
    reg_write(RegWinLimit, 32'(c.win_limit));
    reg_write(RegRdTimeout, 32'(c.rd_timeout));
    models_set_refi(c.t_refi);
  endtask

  // Firmware queue entry, pushed once the queue has room. One place is left
  // free, because an entry that runs may still count as queued.
  task automatic fw_push(fw_op_e op, logic [2:0] mr, logic [23:0] arg);
    logic [31:0] v;
    longint      start = cycles;
    reg_read(RegCmdqStatus, v);
    while (v[3:0] >= CmdqDepth - 1) begin
      if (cycles - start > 200000) begin
        tb_fail("firmware queue never had room");
        return;
      end
      wait_cycles(20);
      reg_read(RegCmdqStatus, v);
    end
    reg_write(RegCmdqArg, 32'(arg));
    reg_write(RegCmdqPush, {25'b0, mr, op});
  endtask

  task automatic fw_push_err(fw_op_e op, logic [2:0] mr, logic [23:0] arg, output bit err);
    reg_write(RegCmdqArg, 32'(arg));
    u_apb.write(RegCmdqPush, {25'b0, mr, op}, err);
  endtask

  // Wait until the firmware queue is empty and idle
  task automatic fw_wait_done(longint bound);
    logic [31:0] v;
    longint      start = cycles;
    do begin
      reg_read(RegCmdqStatus, v);
      if (cycles - start > bound) begin
        tb_fail($sformatf("firmware queue still busy after %0d cycles (CMDQ_STATUS %h)", bound, v));
        return;
      end
    end while (v[3:0] != 0 || v[4]);
  endtask

  // Initialization through the firmware queue with short waits, then CTRL
  task automatic fw_push_init();
    fw_push(FwResetN, 3'd0, 24'd1);
    fw_push(FwWait, 3'd0, 24'd200);
    fw_push(FwCke, 3'd0, 24'd1);
    fw_push(FwWait, 3'd0, 24'd150);
    for (int i = 0; i < NumMrs; i++) fw_push(FwMrs, InitMr[i], 24'(InitMrValue[i]));
    fw_push(FwZqcl, 3'd0, 24'd0);
  endtask

  task automatic fw_init(logic [31:0] ctrl);
    fw_push_init();
    fw_wait_done(20000);
    set_ctrl(ctrl | (32'd1 << CtrlInitDone));
  endtask

  // Wait until every host request has its response, the block is idle and the
  // last write burst has left
  task automatic wait_quiet(longint bound);
    logic [31:0] v;
    longint      start = cycles;
    u_host.wait_idle(int'(bound));
    do begin
      reg_read(RegStatus, v);
      if (cycles - start > bound) begin
        tb_fail($sformatf("block not idle after %0d cycles (STATUS %h)", bound, v));
        return;
      end
    end while (!v[StatusIdle]);

    // IDLE alone is not trusted to cover queued writes: the DFI must also
    // have carried no column command and no data for a while
    while (cycles - last_col < 64 || cycles - last_busy_cycle < 64) begin
      if (cycles - start > bound) begin
        tb_fail($sformatf("DFI still busy after %0d cycles", bound));
        return;
      end
      wait_cycles(1);
    end
    u_host.tlm.quiet();
  endtask

  // Reset state of a test: timings and limits programmed, DRAM initialized,
  // traffic allowed
  task automatic bring_up_cfg(logic [31:0] ctrl, tb_cfg_t c);
    ctrl_now = CtrlReset;
    models_set_map(ctrl);
    host_ready(100, 100);
    host_gap(0);
    set_tim(c);
    fw_init(ctrl);
  endtask

  task automatic bring_up(logic [31:0] ctrl);
    bring_up_cfg(ctrl, reset_cfg());
  endtask

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------

  typedef struct {
    int          requests;
    int unsigned read_pct;
    int unsigned partial_pct;
    addr_t       base;
    longint      span;        // addresses from base
    int unsigned pool;        // above 0: that many distinct addresses from the span
    bit          sequential;
    int unsigned idle_pct;    // chance of a pause after a request
    int unsigned idle_max;    // longest pause in cycles
  } traffic_t;

  function automatic traffic_t traffic_defaults();
    traffic_t t;
    t.requests = 1000;
    t.read_pct = 50;
    t.partial_pct = 25;
    t.base = '0;
    t.span = 64'h1000_0000;
    t.pool = 0;
    t.sequential = 1'b0;
    t.idle_pct = 0;
    t.idle_max = 0;
    return t;
  endfunction

  // Queue a stream of requests in the host model, at most 64 ahead of the
  // block, until done or until traffic_stop; pauses wait in this process
  bit traffic_stop = 1'b0;

  task automatic run_traffic(traffic_t t);
    addr_t pool_addr[$];
    for (int i = 0; i < t.pool; i++) begin
      pool_addr.push_back(addr_t'(t.base + ({$urandom, $urandom} % t.span)));
    end
    for (int i = 0; i < t.requests; i++) begin
      addr_t a;
      if (t.sequential) a = addr_t'(t.base + (i % t.span));
      else if (t.pool > 0) a = pool_addr[$urandom_range(0, t.pool - 1)];
      else a = addr_t'(t.base + ({$urandom, $urandom} % t.span));
      if ($urandom_range(1, 100) <= t.read_pct) begin
        host_read(a);
      end else begin
        mask_t m = ($urandom_range(1, 100) <= t.partial_pct) ? random_partial_mask() : '1;
        host_write(a, random_data(), m);
      end
      if (t.idle_pct > 0 && $urandom_range(1, 100) <= t.idle_pct) begin
        wait_cycles($urandom_range(1, t.idle_max));
      end
      while (n_queued - n_accepted > 64 && !traffic_stop) wait_cycles(1);
      if (traffic_stop) break;
    end
  endtask

  // Keep at most a few requests waiting in the host model, so that a test's
  // later requests are not stuck behind a long queue
  task automatic throttle(int unsigned waiting);
    while (n_queued - n_accepted > waiting) wait_cycles(1);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  `include "test_basic.svh"
  `include "test_order.svh"
  `include "test_review.svh"
  `include "test_ecc.svh"
  `include "test_random.svh"
  `include "test_reset.svh"
  `include "test_maint.svh"
  `include "test_figures.svh"
  `include "test_win_credit.svh"
  `include "test_ack_gap.svh"
  `include "test_rd_slack.svh"
  `include "test_rd_window.svh"

  task automatic finish_test();
    longint errors;
    errors = tb_errors + model_errors();
    $display("[tb] %s: %0d accepted (%0d reads, %0d writes), %0d responses, %0d acknowledges",
             test_name, n_accepted, n_rd_accepted, n_wr_accepted, n_rsp_seen, n_ack_seen);
    $display("[tb] commands: ACT %0d RD %0d WR %0d PRE %0d PREA %0d REF %0d MRS %0d ZQ %0d",
             mon_count[MonAct], mon_count[MonRd], mon_count[MonWr], mon_count[MonPre],
             mon_count[MonPrea], mon_count[MonRef], mon_count[MonMrs],
             mon_count[MonZqcs] + mon_count[MonZqcl]);
    $display("[tb] errors: testbench %0d, host model %0d (%0d channel rules), APB model %0d, PHY model %0d; %0d windows, %0d ready stretches",
             tb_errors, u_host.n_errors, u_host.n_rule_errors, u_apb.n_errors, u_phy.n_violations,
             windows_acked, u_host.n_stalls);
    $display("[tb] reference model: %0d write bursts, %0d injected, %0d injections it could not place",
             u_host.tlm.n_bursts, u_host.tlm.n_injected, u_host.tlm.n_inject_lost);
    if (u_host.n_errors != 0) $display("[tb] first host model error: %s", u_host.first_error);
    if (u_apb.n_errors != 0) $display("[tb] first APB model error: %s", u_apb.first_error);
    if (u_phy.n_violations != 0) $display("[tb] last PHY model rule broken: %s", u_phy.last_rule);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  endtask

  // rst_n falls in the update region of time zero, so every flop sees an
  // assertion edge whatever it starts from
  initial begin
    rst_n <= 1'b0;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    trace = $test$plusargs("TRACE");
    $display("[tb] test %s", test_name);
    #(ClockPeriod * 4 + ClockPeriod / 4);
    rst_n = 1'b1;
    wait_cycles(2);
    test_randstate = process::self().get_randstate();
    test_go = 1'b1;
    wait_cycles(1);
    if (test_claimed) begin
      wait (test_done);
    end else begin
      tb_fail($sformatf("unknown test '%s'", test_name));
    end
    finish_test();
  end

  // Each test runs in a process of its own: one process calling every test
  // would be built as one very large function, which compiles slowly
`define TB_MCS_TEST(NAME, CALL) \
  initial begin \
    wait (test_go); \
    if (test_name == NAME) begin \
      test_claimed = 1'b1; \
      process::self().set_randstate(test_randstate); \
      CALL; \
      test_done = 1'b1; \
    end \
  end

  `TB_MCS_TEST("tb_helpers", test_tb_helpers())
  `TB_MCS_TEST("init_fwq", test_init_fwq())
  `TB_MCS_TEST("write_read", test_write_read())
  `TB_MCS_TEST("reg_map", test_reg_map())
  `TB_MCS_TEST("decode_err", test_decode_err())
  `TB_MCS_TEST("order_forward", test_order_forward())
  `TB_MCS_TEST("order_partial_read", test_order_partial_read())
  `TB_MCS_TEST("order_merge", test_order_merge())
  `TB_MCS_TEST("order_war", test_order_war())
  `TB_MCS_TEST("order_chain", test_order_chain())
  `TB_MCS_TEST("order_merge_blocked", test_order_merge_blocked())
  `TB_MCS_TEST("s1_bank_group", test_s1_bank_group())
  `TB_MCS_TEST("s1_closed_page", test_s1_closed_page())
  `TB_MCS_TEST("s1_random_act", test_s1_random_act())
  `TB_MCS_TEST("s1_slot_exhaust", test_s1_slot_exhaust())
  `TB_MCS_TEST("s3_case_a", test_s3_case_a())
  `TB_MCS_TEST("s3_case_b", test_s3_case_b())
  `TB_MCS_TEST("s4_poison", test_s4_poison())
  `TB_MCS_TEST("s5_read_path", test_s5_read_path())
  `TB_MCS_TEST("m4_ack_timing", test_m4_ack_timing())
  `TB_MCS_TEST("m5_reset_window", test_m5_reset_window())
  `TB_MCS_TEST("ecc_single", test_ecc_single())
  `TB_MCS_TEST("ecc_double", test_ecc_double())
  `TB_MCS_TEST("ecc_inject", test_ecc_inject())
  `TB_MCS_TEST("ecc_inject_many", test_ecc_inject_many())
  `TB_MCS_TEST("host_stall", test_host_stall())
  `TB_MCS_TEST("ecc_log", test_ecc_log())
  `TB_MCS_TEST("rand_collide", test_rand_collide())
  `TB_MCS_TEST("rand_long", test_rand_long())
  `TB_MCS_TEST("rand_map", test_rand_map())
  `TB_MCS_TEST("reset_traffic", test_reset_traffic())
  `TB_MCS_TEST("reset_first_cycle", test_reset_first_cycle())
  `TB_MCS_TEST("ref_idle", test_ref_idle())
  `TB_MCS_TEST("ref_load", test_ref_load())
  `TB_MCS_TEST("m1_training_window", test_m1_training_window())
  `TB_MCS_TEST("ref_late_window", test_ref_late_window())
  `TB_MCS_TEST("win_limit", test_win_limit())
  `TB_MCS_TEST("win_traffic", test_win_traffic())
  `TB_MCS_TEST("s2_urgent", test_s2_urgent())
  `TB_MCS_TEST("scrub_meet", test_scrub_meet())
  `TB_MCS_TEST("fwq_traffic", test_fwq_traffic())
  `TB_MCS_TEST("fig_stream", test_fig_stream())
  `TB_MCS_TEST("fig_rand_read", test_fig_rand_read())
  `TB_MCS_TEST("fig_rand_mix", test_fig_rand_mix())
  `TB_MCS_TEST("fig_idle_latency", test_fig_idle_latency())
  `TB_MCS_TEST("fig_refresh", test_fig_refresh())
  `TB_MCS_TEST("win_credit", test_win_credit())
  `TB_MCS_TEST("ack_gap", test_ack_gap())
  `TB_MCS_TEST("rd_slack", test_rd_slack())
  `TB_MCS_TEST("rd_window", test_rd_window())

`undef TB_MCS_TEST

  // Every write burst the rank stores goes to the reference model, which
  // places ECC injections by it. These processes come after the others so
  // that the random streams of the tests stay as they were.
  initial begin
    u_host.tlm.tie_bursts(1'b1);
    u_phy.log_bursts = 1'b1;
  end

  always @(u_phy.sampled) begin
    while (u_phy.burst_log.size() != 0) begin
      string mismatch;
      mismatch = u_host.tlm.write_burst(u_phy.burst_log[0].key, u_phy.burst_log[0].beats);
      void'(u_phy.burst_log.pop_front());
      if (mismatch != "") u_host.fail(mismatch);
    end
  end

endmodule
