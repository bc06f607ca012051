// APB register file, the patch and result windows, and the interrupt logic.
// Every transfer is decoded in its setup cycle and the read data registered, so
// register accesses finish in their first access cycle. Window accesses go out
// on a sub-bus and finish when the unit behind it is ready.

`include "cpt_assert.svh"

module cpt_regs
  import cpt_pkg::*;
#(
    parameter bit PatchEnable = 1'b1,
    parameter bit EccEnable = 1'b1,
    localparam int unsigned NumLanes = EccEnable ? 5 : 4,
    localparam int unsigned NumBits = NumLanes * LaneBits
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic             psel_i,
    input  logic             penable_i,
    input  logic             pwrite_i,
    input  logic [ApbAw-1:0] paddr_i,
    input  logic [ApbDw-1:0] pwdata_i,
    input  logic [      3:0] pstrb_i,
    input  logic [      2:0] pprot_i,
    output logic [ApbDw-1:0] prdata_o,
    output logic             pready_o,
    output logic             pslverr_o,

    output logic irq_o,

    // Windows
    output sub_req_t patch_req_o,
    input  sub_rsp_t patch_rsp_i,
    output sub_req_t res_req_o,
    input  sub_rsp_t res_rsp_i,

    // Configuration
    output dce_cfg_t   dce_cfg_o,
    output track_cfg_t track_cfg_o,
    output cfc_cfg_t   cfc_cfg_o,
    output logic       cmd_evt_o,
    output logic       abort_o,

    // Unit registers
    input  ureg_req_t ureg_req_i,
    output ureg_rsp_t ureg_rsp_o,

    // Status sources
    input stat_wr_t            stat_wr_i,
    input err_t                err_i,
    input cfc_stat_t           cfc_stat_i,
    input logic                halted_i,
    input logic      [PcW-1:0] seq_pc_i,
    input phy_set_t            live_i,
    input win_kind_e           win_kind_i,
    input logic      [    3:0] patch_evt_i,
    input logic                ref_owed_evt_i,
    input logic                skip_i,
    input win_kind_e           skip_kind_i,
    input logic                win_len_valid_i,
    input logic      [   15:0] win_len_i
);

  localparam int unsigned WordAw = ApbAw - 2;
  localparam int unsigned NumParams = 16;
  localparam int unsigned NumIrq = 12;
  localparam int unsigned NumTiming = 22;
  localparam logic [31:0] IdValue = 32'h4350_5453;
  localparam logic [7:0] VersionMajor = 8'd1;
  localparam logic [7:0] VersionMinor = 8'd0;

  typedef logic [WordAw-1:0] word_addr_t;

  // Word addresses of the fixed registers
  localparam word_addr_t WordId = word_addr_t'(16'h000 >> 2);
  localparam word_addr_t WordHwcfg = word_addr_t'(16'h004 >> 2);
  localparam word_addr_t WordCtrl = word_addr_t'(16'h008 >> 2);
  localparam word_addr_t WordCmd = word_addr_t'(16'h00C >> 2);
  localparam word_addr_t WordStatus = word_addr_t'(16'h010 >> 2);
  localparam word_addr_t WordIrqStatus = word_addr_t'(16'h014 >> 2);
  localparam word_addr_t WordIrqEnable = word_addr_t'(16'h018 >> 2);
  localparam word_addr_t WordUcodeIrq = word_addr_t'(16'h01C >> 2);
  localparam word_addr_t WordRetryLimit = word_addr_t'(16'h020 >> 2);
  localparam word_addr_t WordErrLimit = word_addr_t'(16'h024 >> 2);
  localparam word_addr_t WordCfcTimeout = word_addr_t'(16'h028 >> 2);
  localparam word_addr_t WordWaitLimit = word_addr_t'(16'h02C >> 2);
  localparam word_addr_t WordTrackInterval = word_addr_t'(16'h030 >> 2);
  localparam word_addr_t WordTrackGrantBound = word_addr_t'(16'h034 >> 2);
  localparam word_addr_t WordTrackProbeBursts = word_addr_t'(16'h038 >> 2);
  localparam word_addr_t WordTrackHysteresis = word_addr_t'(16'h03C >> 2);
  localparam word_addr_t WordTrackSkipCount = word_addr_t'(16'h040 >> 2);
  localparam word_addr_t WordWinCount = word_addr_t'(16'h044 >> 2);
  localparam word_addr_t WordWinLenMax = word_addr_t'(16'h048 >> 2);
  localparam word_addr_t WordWinLenLast = word_addr_t'(16'h04C >> 2);
  localparam word_addr_t WordErrFirst = word_addr_t'(16'h240 >> 2);
  localparam word_addr_t WordErrLast = word_addr_t'(16'h244 >> 2);

  // Word addresses of the register arrays
  localparam word_addr_t WordTiming0 = word_addr_t'(16'h080 >> 2);
  localparam word_addr_t WordParam0 = word_addr_t'(16'h100 >> 2);
  localparam word_addr_t WordErrCount0 = word_addr_t'(16'h200 >> 2);
  localparam word_addr_t WordRdDq0 = word_addr_t'(16'h400 >> 2);
  localparam word_addr_t WordWrDq0 = word_addr_t'(16'h4A0 >> 2);
  localparam word_addr_t WordWrDqs0 = word_addr_t'(16'h540 >> 2);
  localparam word_addr_t WordRdGate0 = word_addr_t'(16'h560 >> 2);
  localparam word_addr_t WordRdVref0 = word_addr_t'(16'h580 >> 2);

  // Windows, by the byte address bits above their span
  localparam logic [3:0] PatchWinTop = 4'h1;
  localparam logic [5:0] ResWinTop = 6'b001000;

  // Interrupt causes
  localparam int unsigned IrqJobDone = 0;
  localparam int unsigned IrqJobFailed = 1;
  localparam int unsigned IrqFatal = 2;
  localparam int unsigned IrqChecker = 3;
  localparam int unsigned IrqPatch0 = 4;
  localparam int unsigned IrqTrackSkip = 8;
  localparam int unsigned IrqRefOwed = 9;
  localparam int unsigned IrqCaptureErr = 10;
  localparam int unsigned IrqDfiErr = 11;

  localparam dce_cfg_t DceCfgReset = '{
      t_rcd: 8'd6,
      t_rp: 8'd6,
      t_ras: 8'd13,
      t_rfc: 10'd140,
      t_refi: 16'd3120,
      t_ccd_s: 4'd1,
      t_ccd_l: 4'd2,
      t_wtr_s: 6'd1,
      t_wtr_l: 6'd3,
      t_rtw: 6'd4,
      t_rtp: 6'd3,
      t_wr: 6'd6,
      t_mod: 6'd6,
      t_mrd: 6'd2,
      t_wlmrd: 6'd10,
      t_wlo: 6'd3,
      settle: 4'd4,
      cmd_phase: 2'd0,
      ref_owed_limit: 4'd6,
      capture_timeout: 8'd32,
      train_row: 17'd0,
      train_bank: 4'd0
  };

  typedef enum logic [1:0] {
    DecReg,
    DecPatch,
    DecRes
  } dec_kind_e;

  // ---------------------------------------------------------------------------
  // Register state
  // ---------------------------------------------------------------------------

  logic                             track_enable_q;
  logic       [         15:0]       cmd_q;
  logic       [NumParams-1:0][31:0] param_q;
  logic       [   NumIrq-1:0]       irq_status_q;
  logic       [   NumIrq-1:0]       irq_status_d;
  logic       [   NumIrq-1:0]       irq_enable_q;
  logic       [   NumIrq-1:0]       irq_enable_d;
  logic       [   NumIrq-1:0]       irq_set;
  logic                             irq_q;
  logic       [         15:0]       ucode_status_q;
  logic       [         31:0]       ucode_irq_q;
  logic       [          7:0]       retry_limit_q;
  logic       [          7:0]       err_limit_q;
  logic       [ TimeoutW-1:0]       cfc_timeout_q;
  logic       [    WaitW-1:0]       wait_limit_q;
  logic       [   TimerW-1:0]       track_interval_q;
  logic       [         15:0]       grant_bound_q;
  logic       [          7:0]       probe_bursts_q;
  logic       [          3:0]       hysteresis_q;
  logic       [         15:0]       skip_count_q;
  logic       [         15:0]       win_count_q;
  logic       [         15:0]       win_len_max_q;
  logic       [         15:0]       win_len_last_q;
  dce_cfg_t                         dce_cfg_q;
  logic                             halted_q;
  logic                             cmd_evt_q;
  logic                             abort_q;

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------

  word_addr_t                       word;
  logic                             unaligned;
  logic                             partial_write;
  logic                             reg_hit;
  logic                             reg_ro;
  logic       [         31:0]       reg_rdata;
  dec_kind_e                        dec_kind;
  logic                             dec_err;

  assign word = paddr_i[ApbAw-1:2];
  assign unaligned = paddr_i[1:0] != 2'b00;
  assign partial_write = pwrite_i && pstrb_i != 4'hF;

  // Live code reads: bits and lanes past the build's width are holes
  function automatic logic in_range(word_addr_t addr, word_addr_t base, word_addr_t count);
    return addr >= base && addr < base + count;
  endfunction

  function automatic logic [31:0] timing_read(dce_cfg_t cfg, word_addr_t index);
    logic [31:0] value;
    value = '0;
    case (index)
      word_addr_t'(0):  value[7:0] = cfg.t_rcd;
      word_addr_t'(1):  value[7:0] = cfg.t_rp;
      word_addr_t'(2):  value[7:0] = cfg.t_ras;
      word_addr_t'(3):  value[9:0] = cfg.t_rfc;
      word_addr_t'(4):  value[15:0] = cfg.t_refi;
      word_addr_t'(5):  value[3:0] = cfg.t_ccd_s;
      word_addr_t'(6):  value[3:0] = cfg.t_ccd_l;
      word_addr_t'(7):  value[5:0] = cfg.t_wtr_s;
      word_addr_t'(8):  value[5:0] = cfg.t_wtr_l;
      word_addr_t'(9):  value[5:0] = cfg.t_rtw;
      word_addr_t'(10): value[5:0] = cfg.t_rtp;
      word_addr_t'(11): value[5:0] = cfg.t_wr;
      word_addr_t'(12): value[5:0] = cfg.t_mod;
      word_addr_t'(13): value[5:0] = cfg.t_mrd;
      word_addr_t'(14): value[5:0] = cfg.t_wlmrd;
      word_addr_t'(15): value[5:0] = cfg.t_wlo;
      word_addr_t'(16): value[3:0] = cfg.settle;
      word_addr_t'(17): value[1:0] = cfg.cmd_phase;
      word_addr_t'(18): value[3:0] = cfg.ref_owed_limit;
      word_addr_t'(19): value[7:0] = cfg.capture_timeout;
      word_addr_t'(20): value[16:0] = cfg.train_row;
      word_addr_t'(21): value[3:0] = cfg.train_bank;
      default:          value = '0;
    endcase
    return value;
  endfunction

  always_comb begin
    logic [5:0] index;
    reg_hit = 1'b1;
    reg_ro = 1'b1;
    reg_rdata = '0;
    index = '0;
    case (word)
      WordId: reg_rdata = IdValue;
      WordHwcfg: begin
        reg_rdata[7:0] = VersionMinor;
        reg_rdata[15:8] = VersionMajor;
        reg_rdata[16] = PatchEnable;
        reg_rdata[17] = EccEnable;
        reg_rdata[20:18] = 3'(NumLanes);
      end
      WordCtrl: begin
        reg_ro = 1'b0;
        reg_rdata[1] = track_enable_q;
      end
      WordCmd: begin
        reg_ro = 1'b0;
        reg_rdata[15:0] = cmd_q;
      end
      WordStatus: begin
        reg_rdata[15:0] = ucode_status_q;
        reg_rdata[16] = halted_i;
        reg_rdata[18:17] = win_kind_i;
        reg_rdata[19] = win_kind_i != WinNone;
        reg_rdata[31:20] = seq_pc_i;
      end
      WordIrqStatus: begin
        reg_ro = 1'b0;
        reg_rdata[NumIrq-1:0] = irq_status_q;
      end
      WordIrqEnable: begin
        reg_ro = 1'b0;
        reg_rdata[NumIrq-1:0] = irq_enable_q;
      end
      WordUcodeIrq: reg_rdata = ucode_irq_q;
      WordRetryLimit: begin
        reg_ro = 1'b0;
        reg_rdata[7:0] = retry_limit_q;
      end
      WordErrLimit: begin
        reg_ro = 1'b0;
        reg_rdata[7:0] = err_limit_q;
      end
      WordCfcTimeout: begin
        reg_ro = 1'b0;
        reg_rdata[TimeoutW-1:0] = cfc_timeout_q;
      end
      WordWaitLimit: begin
        reg_ro = 1'b0;
        reg_rdata[WaitW-1:0] = wait_limit_q;
      end
      WordTrackInterval: begin
        reg_ro = 1'b0;
        reg_rdata[TimerW-1:0] = track_interval_q;
      end
      WordTrackGrantBound: begin
        reg_ro = 1'b0;
        reg_rdata[15:0] = grant_bound_q;
      end
      WordTrackProbeBursts: begin
        reg_ro = 1'b0;
        reg_rdata[7:0] = probe_bursts_q;
      end
      WordTrackHysteresis: begin
        reg_ro = 1'b0;
        reg_rdata[3:0] = hysteresis_q;
      end
      WordTrackSkipCount: reg_rdata[15:0] = skip_count_q;
      WordWinCount: reg_rdata[15:0] = win_count_q;
      WordWinLenMax: reg_rdata[15:0] = win_len_max_q;
      WordWinLenLast: reg_rdata[15:0] = win_len_last_q;
      WordErrFirst: begin
        reg_rdata[3:0] = cfc_stat_i.first_cls;
        reg_rdata[27:16] = cfc_stat_i.first_pc;
        reg_rdata[31] = cfc_stat_i.logged;
      end
      WordErrLast: begin
        reg_rdata[3:0] = cfc_stat_i.last_cls;
        reg_rdata[27:16] = cfc_stat_i.last_pc;
        reg_rdata[31] = cfc_stat_i.logged;
      end
      default: begin
        reg_hit = 1'b0;
        if (in_range(word, WordTiming0, word_addr_t'(NumTiming))) begin
          reg_hit = 1'b1;
          reg_ro = 1'b0;
          reg_rdata = timing_read(dce_cfg_q, word - WordTiming0);
        end else if (in_range(word, WordParam0, word_addr_t'(NumParams))) begin
          reg_hit = 1'b1;
          reg_ro = 1'b0;
          index = 6'(word - WordParam0);
          reg_rdata = param_q[index[3:0]];
        end else if (in_range(word, WordErrCount0, word_addr_t'(NumErrClasses))) begin
          reg_hit = 1'b1;
          index   = 6'(word - WordErrCount0);
          for (int unsigned c = 0; c < NumErrClasses; c++) begin
            if (index == 6'(c)) reg_rdata[ErrCntW-1:0] = cfc_stat_i.count[c];
          end
        end else if (in_range(word, WordRdDq0, word_addr_t'(NumBits))) begin
          reg_hit = 1'b1;
          index   = 6'(word - WordRdDq0);
          for (int unsigned b = 0; b < NumBits; b++) begin
            if (index == 6'(b)) reg_rdata[DelayW-1:0] = live_i.rd_dq[b];
          end
        end else if (in_range(word, WordWrDq0, word_addr_t'(NumBits))) begin
          reg_hit = 1'b1;
          index   = 6'(word - WordWrDq0);
          for (int unsigned b = 0; b < NumBits; b++) begin
            if (index == 6'(b)) reg_rdata[DelayW-1:0] = live_i.wr_dq[b];
          end
        end else if (in_range(word, WordWrDqs0, word_addr_t'(NumLanes))) begin
          reg_hit = 1'b1;
          index   = 6'(word - WordWrDqs0);
          for (int unsigned l = 0; l < NumLanes; l++) begin
            if (index == 6'(l)) reg_rdata[DelayW-1:0] = live_i.wr_dqs[l];
          end
        end else if (in_range(word, WordRdGate0, word_addr_t'(NumLanes))) begin
          reg_hit = 1'b1;
          index   = 6'(word - WordRdGate0);
          for (int unsigned l = 0; l < NumLanes; l++) begin
            if (index == 6'(l)) reg_rdata[DelayW-1:0] = live_i.rd_gate[l];
          end
        end else if (in_range(word, WordRdVref0, word_addr_t'(NumLanes))) begin
          reg_hit = 1'b1;
          index   = 6'(word - WordRdVref0);
          for (int unsigned l = 0; l < NumLanes; l++) begin
            if (index == 6'(l)) reg_rdata[DelayW-1:0] = live_i.rd_vref[l];
          end
        end
      end
    endcase
  end

  always_comb begin
    dec_kind = DecReg;
    dec_err  = unaligned || partial_write;
    if (paddr_i[ApbAw-1:SubAw] == PatchWinTop) begin
      dec_kind = DecPatch;
    end else if (paddr_i[ApbAw-1:SubAw-2] == ResWinTop) begin
      dec_kind = DecRes;
    end else if (!reg_hit || (pwrite_i && reg_ro)) begin
      dec_err = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // APB transfer
  // ---------------------------------------------------------------------------
  //
  // The decode is taken in the first cycle of PSEL, normally the setup cycle.
  // If the setup cycle fell inside the block reset, it is taken in the first
  // access cycle instead and that access gets one wait state.

  logic                  decoded_q;
  dec_kind_e             dec_kind_q;
  logic                  dec_err_q;
  logic      [     31:0] dec_rdata_q;
  logic                  sub_write_q;
  logic      [SubAw-1:0] sub_addr_q;
  logic      [     31:0] sub_wdata_q;
  logic                  access;
  logic                  sub_valid;
  sub_rsp_t              sub_rsp;
  logic                  reg_write;

  assign access = psel_i && penable_i && decoded_q;
  assign sub_valid = access && dec_kind_q != DecReg && !dec_err_q;
  assign sub_rsp = dec_kind_q == DecPatch ? patch_rsp_i : res_rsp_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decoded_q   <= 1'b0;
      dec_kind_q  <= DecReg;
      dec_err_q   <= 1'b0;
      dec_rdata_q <= '0;
      sub_write_q <= 1'b0;
      sub_addr_q  <= '0;
      sub_wdata_q <= '0;
    end else begin
      if (psel_i && !decoded_q) begin
        decoded_q   <= 1'b1;
        dec_kind_q  <= dec_kind;
        dec_err_q   <= dec_err;
        dec_rdata_q <= pwrite_i ? '0 : reg_rdata;
        sub_write_q <= pwrite_i;
        sub_addr_q  <= paddr_i[SubAw-1:0];
        sub_wdata_q <= pwdata_i;
      end else if (!psel_i || (access && pready_o)) begin
        decoded_q <= 1'b0;
      end
    end
  end

  always_comb begin
    pready_o  = 1'b0;
    pslverr_o = 1'b0;
    prdata_o  = '0;
    if (access) begin
      if (!sub_valid) begin
        pready_o  = 1'b1;
        pslverr_o = dec_err_q;
        prdata_o  = dec_rdata_q;
      end else begin
        pready_o  = sub_rsp.ready;
        pslverr_o = sub_rsp.ready && sub_rsp.err;
        prdata_o  = sub_rsp.ready && !sub_write_q ? sub_rsp.rdata : '0;
      end
    end
  end

  always_comb begin
    // The window requests come from flops loaded in the setup phase, so no
    // port-to-unit path runs through the patch or result window decode
    patch_req_o = '{
        valid: sub_valid && dec_kind_q == DecPatch,
        write: sub_write_q,
        addr: sub_addr_q,
        wdata: sub_wdata_q
    };
    res_req_o = '{
        valid: sub_valid && dec_kind_q == DecRes,
        write: sub_write_q,
        addr: sub_addr_q,
        wdata: sub_wdata_q
    };
  end

  // ---------------------------------------------------------------------------
  // Register writes
  // ---------------------------------------------------------------------------

  logic        wr_ctrl;
  logic        wr_cmd;
  logic        wr_irq_status;
  logic [31:0] wdata;

  assign reg_write = access && pwrite_i && dec_kind_q == DecReg && !dec_err_q;
  assign wdata = pwdata_i;
  assign wr_ctrl = reg_write && word == WordCtrl;
  assign wr_cmd = reg_write && word == WordCmd;
  assign wr_irq_status = reg_write && word == WordIrqStatus;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_enable_q <= 1'b0;
      cmd_q <= '0;
      param_q <= '0;
      retry_limit_q <= 8'd3;
      err_limit_q <= 8'd4;
      cfc_timeout_q <= TimeoutW'(256);
      wait_limit_q <= WaitW'(262144);
      track_interval_q <= TimerW'(40000);
      grant_bound_q <= 16'd64;
      probe_bursts_q <= 8'd4;
      hysteresis_q <= 4'd2;
      dce_cfg_q <= DceCfgReset;
      cmd_evt_q <= 1'b0;
      abort_q <= 1'b0;
    end else begin
      cmd_evt_q <= wr_cmd;
      abort_q   <= wr_ctrl && wdata[0];
      if (wr_ctrl) begin
        track_enable_q <= wdata[1];
      end
      if (wr_cmd) begin
        cmd_q <= wdata[15:0];
      end
      if (reg_write) begin
        case (word)
          WordRetryLimit: retry_limit_q <= wdata[7:0];
          WordErrLimit: err_limit_q <= wdata[7:0];
          WordCfcTimeout: cfc_timeout_q <= wdata[TimeoutW-1:0];
          WordWaitLimit: wait_limit_q <= wdata[WaitW-1:0];
          WordTrackInterval: track_interval_q <= wdata[TimerW-1:0];
          WordTrackGrantBound: grant_bound_q <= wdata[15:0];
          WordTrackProbeBursts: probe_bursts_q <= wdata[7:0];
          WordTrackHysteresis: hysteresis_q <= wdata[3:0];
          default: begin
          end
        endcase
        for (int unsigned i = 0; i < NumParams; i++) begin
          if (word == WordParam0 + word_addr_t'(i)) begin
            param_q[i] <= wdata;
          end
        end
        case (word)
          WordTiming0 + word_addr_t'(0):  dce_cfg_q.t_rcd <= wdata[7:0];
          WordTiming0 + word_addr_t'(1):  dce_cfg_q.t_rp <= wdata[7:0];
          WordTiming0 + word_addr_t'(2):  dce_cfg_q.t_ras <= wdata[7:0];
          WordTiming0 + word_addr_t'(3):  dce_cfg_q.t_rfc <= wdata[9:0];
          WordTiming0 + word_addr_t'(4):  dce_cfg_q.t_refi <= wdata[15:0];
          WordTiming0 + word_addr_t'(5):  dce_cfg_q.t_ccd_s <= wdata[3:0];
          WordTiming0 + word_addr_t'(6):  dce_cfg_q.t_ccd_l <= wdata[3:0];
          WordTiming0 + word_addr_t'(7):  dce_cfg_q.t_wtr_s <= wdata[5:0];
          WordTiming0 + word_addr_t'(8):  dce_cfg_q.t_wtr_l <= wdata[5:0];
          WordTiming0 + word_addr_t'(9):  dce_cfg_q.t_rtw <= wdata[5:0];
          WordTiming0 + word_addr_t'(10): dce_cfg_q.t_rtp <= wdata[5:0];
          WordTiming0 + word_addr_t'(11): dce_cfg_q.t_wr <= wdata[5:0];
          WordTiming0 + word_addr_t'(12): dce_cfg_q.t_mod <= wdata[5:0];
          WordTiming0 + word_addr_t'(13): dce_cfg_q.t_mrd <= wdata[5:0];
          WordTiming0 + word_addr_t'(14): dce_cfg_q.t_wlmrd <= wdata[5:0];
          WordTiming0 + word_addr_t'(15): dce_cfg_q.t_wlo <= wdata[5:0];
          WordTiming0 + word_addr_t'(16): dce_cfg_q.settle <= wdata[3:0];
          WordTiming0 + word_addr_t'(17): dce_cfg_q.cmd_phase <= wdata[1:0];
          WordTiming0 + word_addr_t'(18): dce_cfg_q.ref_owed_limit <= wdata[3:0];
          WordTiming0 + word_addr_t'(19): dce_cfg_q.capture_timeout <= wdata[7:0];
          WordTiming0 + word_addr_t'(20): dce_cfg_q.train_row <= wdata[16:0];
          WordTiming0 + word_addr_t'(21): dce_cfg_q.train_bank <= wdata[3:0];
          default: begin
          end
        endcase
      end
    end
  end

  assign dce_cfg_o = dce_cfg_q;
  assign track_cfg_o = '{
          interval: track_interval_q,
          grant_bound: grant_bound_q,
          probe_bursts: probe_bursts_q,
          hysteresis: hysteresis_q,
          enable: track_enable_q
      };
  assign cfc_cfg_o = '{
          timeout: cfc_timeout_q,
          wait_limit: wait_limit_q,
          retry_limit: retry_limit_q,
          err_limit: err_limit_q
      };
  assign cmd_evt_o = cmd_evt_q;
  assign abort_o = abort_q;

  // ---------------------------------------------------------------------------
  // Microcode status, interrupts and counters
  // ---------------------------------------------------------------------------

  logic stat_status;
  logic stat_irq;
  logic track_skip;

  assign stat_status = stat_wr_i.valid && stat_wr_i.kind == WbStatus;
  assign stat_irq = stat_wr_i.valid && stat_wr_i.kind == WbIrq;
  assign track_skip = skip_i && skip_kind_i == WinTracking;

  always_comb begin
    irq_set = '0;
    irq_set[IrqJobDone] = stat_irq && stat_wr_i.data[0];
    irq_set[IrqJobFailed] = stat_irq && stat_wr_i.data[1];
    irq_set[IrqFatal] = halted_i && !halted_q;
    irq_set[IrqChecker] = err_i.valid && is_cf_fault(err_i.cls);
    irq_set[IrqPatch0+:4] = patch_evt_i;
    irq_set[IrqTrackSkip] = track_skip;
    irq_set[IrqRefOwed] = ref_owed_evt_i;
    irq_set[IrqCaptureErr] = err_i.valid && err_i.cls == ErrCapture;
    irq_set[IrqDfiErr] = err_i.valid && err_i.cls == ErrDfi;
  end

  // A cause that sets in the cycle of its write-1-to-clear stays set
  always_comb begin
    irq_status_d = irq_status_q;
    irq_enable_d = irq_enable_q;
    if (wr_irq_status) begin
      irq_status_d = irq_status_q & ~wdata[NumIrq-1:0];
    end
    irq_status_d |= irq_set;
    if (reg_write && word == WordIrqEnable) begin
      irq_enable_d = wdata[NumIrq-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
      halted_q <= 1'b0;
      ucode_status_q <= '0;
      ucode_irq_q <= '0;
      skip_count_q <= '0;
      win_count_q <= '0;
      win_len_max_q <= '0;
      win_len_last_q <= '0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q <= |(irq_status_d & irq_enable_d);
      halted_q <= halted_i;
      if (stat_status) begin
        ucode_status_q <= stat_wr_i.data[15:0];
      end
      if (stat_irq) begin
        ucode_irq_q <= stat_wr_i.data;
      end
      if (track_skip && skip_count_q != '1) begin
        skip_count_q <= skip_count_q + 16'd1;
      end
      if (win_len_valid_i) begin
        if (win_count_q != '1) begin
          win_count_q <= win_count_q + 16'd1;
        end
        win_len_last_q <= win_len_i;
        if (win_len_i > win_len_max_q) begin
          win_len_max_q <= win_len_i;
        end
      end
    end
  end

  assign irq_o = irq_q;

  // ---------------------------------------------------------------------------
  // Microcode reads
  // ---------------------------------------------------------------------------

  logic             ureg_read;
  logic      [31:0] ureg_data;
  ureg_rsp_t        ureg_rsp_q;

  assign ureg_read = ureg_req_i.valid && !ureg_req_i.write && ureg_req_i.addr.space == SpaceRegs;

  always_comb begin
    ureg_data = '0;
    if (ureg_req_i.addr.index < RegsIdxParam0 + 12'(NumParams)) begin
      ureg_data = param_q[ureg_req_i.addr.index[3:0]];
    end else begin
      case (ureg_req_i.addr.index)
        RegsIdxCmd: ureg_data[15:0] = cmd_q;
        RegsIdxRetryLimit: ureg_data[7:0] = retry_limit_q;
        RegsIdxErrLimit: ureg_data[7:0] = err_limit_q;
        RegsIdxTrackCfg: begin
          ureg_data[0] = track_enable_q;
          ureg_data[7:4] = hysteresis_q;
          ureg_data[15:8] = probe_bursts_q;
          ureg_data[31:16] = grant_bound_q;
        end
        default: ureg_data = '0;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ureg_rsp_q <= '0;
    end else begin
      ureg_rsp_q.valid <= ureg_read;
      ureg_rsp_q.rdata <= ureg_read ? ureg_data : '0;
    end
  end

  assign ureg_rsp_o = ureg_rsp_q;

  logic unused_inputs;
  assign unused_inputs = ^{pprot_i, ureg_req_i.wdata, live_i};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `CPT_ASSERT(ApbAccessAfterSetup, psel_i && penable_i |-> $past(psel_i))
  `CPT_ASSERT(ApbAddrStable, psel_i && penable_i |-> $stable(paddr_i) && $stable(pwrite_i))
  `CPT_ASSERT(SubReqHeld, sub_valid && !sub_rsp.ready |=> $stable({patch_req_o, res_req_o}))
  `CPT_ASSERT(SubOneWindow, !(patch_req_o.valid && res_req_o.valid))
  `CPT_ASSERT(RegZeroWait, access && dec_kind_q == DecReg |-> pready_o)
  `CPT_ASSERT(IrqLevel, irq_o == |(irq_status_q & irq_enable_q))
  `CPT_ASSERT_KNOWN(ApbOutKnown, {pready_o, pslverr_o, irq_o})
  `CPT_COVER(IrqSetAndClear, wr_irq_status && |(irq_set & wdata[NumIrq-1:0]))
  `CPT_COVER(WindowStretch, sub_valid && !sub_rsp.ready)

endmodule
