// APB register block of the scheduler
//
// A transfer is decoded in its setup cycle, where its read data and error are
// registered, so the access cycle finishes at once with both coming from
// flops. Writes take effect at the end of the access cycle. The block also
// keeps the sticky interrupt causes, the performance counters and the
// firmware queue push, and hands the configuration to every unit as cfg_o.

module cpt_mcs_regs
  import cpt_mcs_pkg::*;
(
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

    // Configuration, status and events
    output cfg_t        cfg_o,
    input  status_t     status_i,
    input  events_t     events_i,
    input  ecc_status_t ecc_status_i,
    input  logic        inj_done_i,

    // Firmware DRAM command queue
    output logic    cmdq_push_o,
    output fw_cmd_t cmdq_cmd_o,
    input  logic    cmdq_full_i,

    output logic ecc_clear_o,
    output logic perf_clear_o
);

  `include "cpt_mcs_assert.svh"

  localparam int unsigned WordAw = ApbAw - 2;

  typedef logic [WordAw-1:0] word_t;
  typedef logic [ApbDw-1:0] reg_data_t;

  // Word addresses
  localparam word_t WordId = word_t'(12'h000 >> 2);
  localparam word_t WordCtrl = word_t'(12'h004 >> 2);
  localparam word_t WordStatus = word_t'(12'h008 >> 2);
  localparam word_t WordIrqStatus = word_t'(12'h00C >> 2);
  localparam word_t WordIrqEnable = word_t'(12'h010 >> 2);
  localparam word_t WordTim0 = word_t'(12'h020 >> 2);
  localparam word_t WordTim1 = word_t'(12'h024 >> 2);
  localparam word_t WordTim2 = word_t'(12'h028 >> 2);
  localparam word_t WordTim3 = word_t'(12'h02C >> 2);
  localparam word_t WordTim4 = word_t'(12'h030 >> 2);
  localparam word_t WordPhase = word_t'(12'h034 >> 2);
  localparam word_t WordDfiTiming = word_t'(12'h038 >> 2);
  localparam word_t WordRdTimeout = word_t'(12'h03C >> 2);
  localparam word_t WordPolicy = word_t'(12'h040 >> 2);
  localparam word_t WordAgeLimit = word_t'(12'h044 >> 2);
  localparam word_t WordRefCtrl = word_t'(12'h048 >> 2);
  localparam word_t WordZqInterval = word_t'(12'h04C >> 2);
  localparam word_t WordWinLimit = word_t'(12'h050 >> 2);
  localparam word_t WordScrubInterval = word_t'(12'h054 >> 2);
  localparam word_t WordScrubStart = word_t'(12'h058 >> 2);
  localparam word_t WordScrubEnd = word_t'(12'h05C >> 2);
  localparam word_t WordEccInj = word_t'(12'h060 >> 2);
  localparam word_t WordEccInjData = word_t'(12'h064 >> 2);
  localparam word_t WordEccInjCheck = word_t'(12'h068 >> 2);
  localparam word_t WordEccClear = word_t'(12'h06C >> 2);
  localparam word_t WordCeCount = word_t'(12'h070 >> 2);
  localparam word_t WordUeCount = word_t'(12'h074 >> 2);
  localparam word_t WordCeFirstAddr = word_t'(12'h080 >> 2);
  localparam word_t WordCeFirstInfo = word_t'(12'h084 >> 2);
  localparam word_t WordCeLastAddr = word_t'(12'h088 >> 2);
  localparam word_t WordCeLastInfo = word_t'(12'h08C >> 2);
  localparam word_t WordUeFirstAddr = word_t'(12'h090 >> 2);
  localparam word_t WordUeFirstInfo = word_t'(12'h094 >> 2);
  localparam word_t WordUeLastAddr = word_t'(12'h098 >> 2);
  localparam word_t WordUeLastInfo = word_t'(12'h09C >> 2);
  localparam word_t WordCmdqArg = word_t'(12'h0A0 >> 2);
  localparam word_t WordCmdqPush = word_t'(12'h0A4 >> 2);
  localparam word_t WordCmdqStatus = word_t'(12'h0A8 >> 2);
  localparam word_t WordPerfClear = word_t'(12'h100 >> 2);
  localparam word_t WordPerf0 = word_t'(12'h104 >> 2);

  localparam reg_data_t IdValue = 32'h4D43_5331;

  // Performance counters from 0x104, in address order
  localparam int unsigned NumPerf = 15;
  localparam int unsigned PerfReads = 0;
  localparam int unsigned PerfWrites = 1;
  localparam int unsigned PerfForwards = 2;
  localparam int unsigned PerfRowHits = 3;
  localparam int unsigned PerfRowMisses = 4;
  localparam int unsigned PerfRowConflicts = 5;
  localparam int unsigned PerfRefCount = 6;
  localparam int unsigned PerfRefTicks = 7;
  localparam int unsigned PerfWindows = 8;
  localparam int unsigned PerfMaxLatency = 9;
  localparam int unsigned PerfDecodeErrors = 10;
  localparam int unsigned PerfRefLate = 11;
  localparam int unsigned PerfRdTimeouts = 12;
  localparam int unsigned PerfScrubs = 13;
  localparam int unsigned PerfPoisoned = 14;
  localparam int unsigned PerfIncW = 2;

  localparam cfg_t CfgReset = '{
      init_done: 1'b0,
      ref_en: 1'b1,
      zq_en: 1'b1,
      scrub_en: 1'b0,
      scrub_on_ce: 1'b0,
      page_closed: 1'b0,
      map_stream: 1'b0,
      map_hash: 1'b0,
      rows_128k: 1'b1,
      t_rcd: 6'd6,
      t_rp: 6'd6,
      t_ras: 7'd13,
      t_rc: 7'd19,
      t_rrd_s: 4'd1,
      t_rrd_l: 4'd2,
      t_faw: 6'd9,
      t_ccd_s: 3'd1,
      t_ccd_l: 3'd2,
      t_rtp: 4'd4,
      t_wr: 6'd11,
      t_wtr_s: 5'd6,
      t_wtr_l: 5'd8,
      t_rtw: 5'd4,
      t_rfc: 10'd140,
      t_mrd: 4'd2,
      t_mod: 6'd7,
      t_zqcs: 7'd32,
      t_zqcl: 10'd128,
      t_refi: 16'd3120,
      row_phase: 2'd1,
      rd_phase: 2'd2,
      wr_phase: 2'd0,
      wr_delay: 5'd4,
      rden_delay: 5'd14,
      rd_latency: 6'd16,
      rd_slack: 3'd0,
      rd_timeout: 8'd64,
      wr_high: 5'd12,
      wr_low: 5'd4,
      page_idle: 8'd64,
      age_limit: 16'd256,
      ref_urgent: 4'd4,
      zq_interval: 24'd400_000,
      win_limit: 24'd262_144,
      scrub_interval: 24'd4_096,
      scrub_start: 28'h000_0000,
      scrub_end: 28'h7FF_FFFF,
      inj_en: 1'b0,
      inj_continuous: 1'b0,
      inj_beat: 3'd0,
      inj_bits: '0
  };

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  cfg_t                                  cfg_q;
  cfg_t                                  cfg_d;
  logic      [       23:0]               cmdq_arg_q;
  logic      [ NumIrq-1:0]               irq_status_q;
  logic      [ NumIrq-1:0]               irq_status_d;
  logic      [ NumIrq-1:0]               irq_enable_q;
  logic      [ NumIrq-1:0]               irq_cause;
  logic                                  irq_q;
  logic                                  ready_q;
  logic      [NumPerf-1:0][  CountW-1:0] perf_count;
  logic      [NumPerf-1:0][PerfIncW-1:0] perf_inc;

  // ---------------------------------------------------------------------------
  // Read decode
  // ---------------------------------------------------------------------------

  word_t                                 word;
  logic                                  unaligned;
  logic                                  reg_hit;
  logic                                  reg_ro;
  reg_data_t                             reg_rdata;

  assign word      = paddr_i[ApbAw-1:2];
  assign unaligned = paddr_i[1:0] != 2'b00;

  function automatic reg_data_t log_addr(addr_t addr);
    reg_data_t value;
    value = '0;
    value[AddrW-1:0] = addr;
    return value;
  endfunction

  function automatic reg_data_t log_info(logic valid, logic [2:0] beat,
                                         logic [CheckW-1:0] syndrome);
    reg_data_t value;
    value = '0;
    value[31] = valid;
    value[10:8] = beat;
    value[7:0] = syndrome;
    return value;
  endfunction

  always_comb begin
    reg_hit   = 1'b1;
    reg_ro    = 1'b0;
    reg_rdata = '0;
    case (word)
      WordId: begin
        reg_ro    = 1'b1;
        reg_rdata = IdValue;
      end
      WordCtrl: begin
        reg_rdata[0] = cfg_q.init_done;
        reg_rdata[1] = cfg_q.ref_en;
        reg_rdata[2] = cfg_q.zq_en;
        reg_rdata[3] = cfg_q.scrub_en;
        reg_rdata[4] = cfg_q.scrub_on_ce;
        reg_rdata[5] = cfg_q.page_closed;
        reg_rdata[6] = cfg_q.map_stream;
        reg_rdata[7] = cfg_q.map_hash;
        reg_rdata[8] = cfg_q.rows_128k;
      end
      WordStatus: begin
        reg_ro           = 1'b1;
        reg_rdata[0]     = status_i.idle;
        reg_rdata[1]     = status_i.phymstr_ack;
        reg_rdata[2]     = status_i.phyupd_ack;
        reg_rdata[3]     = status_i.cmdq_busy;
        reg_rdata[4]     = status_i.resync;
        reg_rdata[5]     = status_i.dir_write;
        reg_rdata[6]     = status_i.hold;
        reg_rdata[12:8]  = status_i.rd_entries;
        reg_rdata[20:16] = status_i.wr_entries;
        reg_rdata[28:24] = status_i.ref_credit;
      end
      WordIrqStatus:     reg_rdata[NumIrq-1:0] = irq_status_q;
      WordIrqEnable:     reg_rdata[NumIrq-1:0] = irq_enable_q;
      WordTim0: begin
        reg_rdata[5:0]   = cfg_q.t_rcd;
        reg_rdata[13:8]  = cfg_q.t_rp;
        reg_rdata[22:16] = cfg_q.t_ras;
        reg_rdata[30:24] = cfg_q.t_rc;
      end
      WordTim1: begin
        reg_rdata[3:0]   = cfg_q.t_rrd_s;
        reg_rdata[7:4]   = cfg_q.t_rrd_l;
        reg_rdata[13:8]  = cfg_q.t_faw;
        reg_rdata[18:16] = cfg_q.t_ccd_s;
        reg_rdata[22:20] = cfg_q.t_ccd_l;
        reg_rdata[27:24] = cfg_q.t_rtp;
      end
      WordTim2: begin
        reg_rdata[5:0]   = cfg_q.t_wr;
        reg_rdata[12:8]  = cfg_q.t_wtr_s;
        reg_rdata[20:16] = cfg_q.t_wtr_l;
        reg_rdata[28:24] = cfg_q.t_rtw;
      end
      WordTim3: begin
        reg_rdata[9:0]   = cfg_q.t_rfc;
        reg_rdata[15:12] = cfg_q.t_mrd;
        reg_rdata[21:16] = cfg_q.t_mod;
        reg_rdata[30:24] = cfg_q.t_zqcs;
      end
      WordTim4: begin
        reg_rdata[15:0]  = cfg_q.t_refi;
        reg_rdata[25:16] = cfg_q.t_zqcl;
      end
      WordPhase: begin
        reg_rdata[1:0] = cfg_q.row_phase;
        reg_rdata[5:4] = cfg_q.rd_phase;
        reg_rdata[9:8] = cfg_q.wr_phase;
      end
      WordDfiTiming: begin
        reg_rdata[4:0]   = cfg_q.wr_delay;
        reg_rdata[12:8]  = cfg_q.rden_delay;
        reg_rdata[21:16] = cfg_q.rd_latency;
        reg_rdata[26:24] = cfg_q.rd_slack;
      end
      WordRdTimeout:     reg_rdata[7:0] = cfg_q.rd_timeout;
      WordPolicy: begin
        reg_rdata[4:0]   = cfg_q.wr_high;
        reg_rdata[12:8]  = cfg_q.wr_low;
        reg_rdata[23:16] = cfg_q.page_idle;
      end
      WordAgeLimit:      reg_rdata[15:0] = cfg_q.age_limit;
      WordRefCtrl:       reg_rdata[3:0] = cfg_q.ref_urgent;
      WordZqInterval:    reg_rdata[23:0] = cfg_q.zq_interval;
      WordWinLimit:      reg_rdata[23:0] = cfg_q.win_limit;
      WordScrubInterval: reg_rdata[23:0] = cfg_q.scrub_interval;
      WordScrubStart:    reg_rdata[AddrW-1:0] = cfg_q.scrub_start;
      WordScrubEnd:      reg_rdata[AddrW-1:0] = cfg_q.scrub_end;
      WordEccInj: begin
        reg_rdata[0]   = cfg_q.inj_en;
        reg_rdata[1]   = cfg_q.inj_continuous;
        reg_rdata[6:4] = cfg_q.inj_beat;
      end
      WordEccInjData:    reg_rdata = cfg_q.inj_bits[BeatDataW-1:0];
      WordEccInjCheck:   reg_rdata[CheckW-1:0] = cfg_q.inj_bits[BeatW-1:BeatDataW];
      WordEccClear:      ;
      WordCeCount: begin
        reg_ro    = 1'b1;
        reg_rdata = ecc_status_i.ce_count;
      end
      WordUeCount: begin
        reg_ro    = 1'b1;
        reg_rdata = ecc_status_i.ue_count;
      end
      WordCeFirstAddr: begin
        reg_ro    = 1'b1;
        reg_rdata = log_addr(ecc_status_i.ce_first.addr);
      end
      WordCeFirstInfo: begin
        reg_ro = 1'b1;
        reg_rdata = log_info(ecc_status_i.ce_first.valid, ecc_status_i.ce_first.beat,
                             ecc_status_i.ce_first.syndrome);
      end
      WordCeLastAddr: begin
        reg_ro    = 1'b1;
        reg_rdata = log_addr(ecc_status_i.ce_last.addr);
      end
      WordCeLastInfo: begin
        reg_ro = 1'b1;
        reg_rdata = log_info(ecc_status_i.ce_last.valid, ecc_status_i.ce_last.beat,
                             ecc_status_i.ce_last.syndrome);
      end
      WordUeFirstAddr: begin
        reg_ro    = 1'b1;
        reg_rdata = log_addr(ecc_status_i.ue_first.addr);
      end
      WordUeFirstInfo: begin
        reg_ro = 1'b1;
        reg_rdata = log_info(ecc_status_i.ue_first.valid, ecc_status_i.ue_first.beat,
                             ecc_status_i.ue_first.syndrome);
      end
      WordUeLastAddr: begin
        reg_ro    = 1'b1;
        reg_rdata = log_addr(ecc_status_i.ue_last.addr);
      end
      WordUeLastInfo: begin
        reg_ro = 1'b1;
        reg_rdata = log_info(ecc_status_i.ue_last.valid, ecc_status_i.ue_last.beat,
                             ecc_status_i.ue_last.syndrome);
      end
      WordCmdqArg:       reg_rdata[23:0] = cmdq_arg_q;
      WordCmdqPush:      ;
      WordCmdqStatus: begin
        reg_ro         = 1'b1;
        reg_rdata[3:0] = status_i.cmdq_count;
        reg_rdata[4]   = status_i.cmdq_busy;
        reg_rdata[5]   = status_i.cke;
        reg_rdata[6]   = status_i.reset_n;
      end
      WordPerfClear:     ;
      default: begin
        reg_hit = 1'b0;
        for (int unsigned index = 0; index < NumPerf; index++) begin
          if (word == WordPerf0 + word_t'(index)) begin
            reg_hit   = 1'b1;
            reg_ro    = 1'b1;
            reg_rdata = perf_count[index];
          end
        end
      end
    endcase
  end

  // Event pulses are registered once here: some come straight from the
  // picker's issue late in the cycle, and the counters behind them are wide
  events_t events_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q <= events_i;
    end
  end

  // ---------------------------------------------------------------------------
  // APB transfer: decode in setup, complete in access
  // ---------------------------------------------------------------------------

  logic      setup;
  logic      setup_err;
  logic      acc_q;
  logic      acc_write_q;
  word_t     acc_word_q;
  logic      acc_err_q;
  logic      acc_push_q;
  reg_data_t acc_rdata_q;
  logic      write_en;
  logic      push_refused;

  assign setup     = psel_i && !penable_i;
  assign setup_err = unaligned || !reg_hit || (pwrite_i && reg_ro);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q     <= 1'b0;
      acc_q       <= 1'b0;
      acc_write_q <= 1'b0;
      acc_word_q  <= '0;
      acc_err_q   <= 1'b0;
      acc_push_q  <= 1'b0;
      acc_rdata_q <= '0;
    end else begin
      ready_q <= 1'b1;
      acc_q   <= setup;
      if (setup) begin
        acc_write_q <= pwrite_i;
        acc_word_q  <= word;
        acc_err_q   <= setup_err;
        acc_push_q  <= pwrite_i && !setup_err && word == WordCmdqPush;
        acc_rdata_q <= pwrite_i || setup_err ? '0 : reg_rdata;
      end else begin
        acc_write_q <= 1'b0;
        acc_err_q   <= 1'b0;
        acc_push_q  <= 1'b0;
        acc_rdata_q <= '0;
      end
    end
  end

  // A push into a full queue is refused in its access cycle and changes nothing
  assign push_refused = acc_push_q && cmdq_full_i;
  assign write_en     = acc_write_q && !acc_err_q && !push_refused;

  assign pready_o     = ready_q;
  assign prdata_o     = acc_rdata_q;
  assign pslverr_o    = acc_err_q || push_refused;

  // ---------------------------------------------------------------------------
  // Configuration registers
  // ---------------------------------------------------------------------------

  function automatic fw_op_e push_op(logic [3:0] code);
    fw_op_e op;
    // Codes above CKE have no operation and are pushed as NOP
    op = code[3] ? FwNop : fw_op_e'(code);
    return op;
  endfunction

  always_comb begin
    cfg_d = cfg_q;

    // A one-shot injection clears ENABLE, unless firmware writes ECC_INJ now
    if (inj_done_i) cfg_d.inj_en = 1'b0;

    if (write_en) begin
      case (acc_word_q)
        WordCtrl: begin
          cfg_d.init_done   = pwdata_i[0];
          cfg_d.ref_en      = pwdata_i[1];
          cfg_d.zq_en       = pwdata_i[2];
          cfg_d.scrub_en    = pwdata_i[3];
          cfg_d.scrub_on_ce = pwdata_i[4];
          cfg_d.page_closed = pwdata_i[5];
          cfg_d.map_stream  = pwdata_i[6];
          cfg_d.map_hash    = pwdata_i[7];
          cfg_d.rows_128k   = pwdata_i[8];
        end
        WordTim0: begin
          cfg_d.t_rcd = pwdata_i[5:0];
          cfg_d.t_rp  = pwdata_i[13:8];
          cfg_d.t_ras = pwdata_i[22:16];
          cfg_d.t_rc  = pwdata_i[30:24];
        end
        WordTim1: begin
          cfg_d.t_rrd_s = pwdata_i[3:0];
          cfg_d.t_rrd_l = pwdata_i[7:4];
          cfg_d.t_faw   = pwdata_i[13:8];
          cfg_d.t_ccd_s = pwdata_i[18:16];
          cfg_d.t_ccd_l = pwdata_i[22:20];
          cfg_d.t_rtp   = pwdata_i[27:24];
        end
        WordTim2: begin
          cfg_d.t_wr    = pwdata_i[5:0];
          cfg_d.t_wtr_s = pwdata_i[12:8];
          cfg_d.t_wtr_l = pwdata_i[20:16];
          cfg_d.t_rtw   = pwdata_i[28:24];
        end
        WordTim3: begin
          cfg_d.t_rfc  = pwdata_i[9:0];
          cfg_d.t_mrd  = pwdata_i[15:12];
          cfg_d.t_mod  = pwdata_i[21:16];
          cfg_d.t_zqcs = pwdata_i[30:24];
        end
        WordTim4: begin
          cfg_d.t_refi = pwdata_i[15:0];
          cfg_d.t_zqcl = pwdata_i[25:16];
        end
        WordPhase: begin
          cfg_d.row_phase = pwdata_i[1:0];
          cfg_d.rd_phase  = pwdata_i[5:4];
          cfg_d.wr_phase  = pwdata_i[9:8];
        end
        WordDfiTiming: begin
          cfg_d.wr_delay   = pwdata_i[4:0];
          cfg_d.rden_delay = pwdata_i[12:8];
          cfg_d.rd_latency = pwdata_i[21:16];
          cfg_d.rd_slack   = pwdata_i[26:24];
        end
        WordRdTimeout:     cfg_d.rd_timeout = pwdata_i[7:0];
        WordPolicy: begin
          cfg_d.wr_high   = pwdata_i[4:0];
          cfg_d.wr_low    = pwdata_i[12:8];
          cfg_d.page_idle = pwdata_i[23:16];
        end
        WordAgeLimit:      cfg_d.age_limit = pwdata_i[15:0];
        WordRefCtrl:       cfg_d.ref_urgent = pwdata_i[3:0];
        WordZqInterval:    cfg_d.zq_interval = pwdata_i[23:0];
        WordWinLimit:      cfg_d.win_limit = pwdata_i[23:0];
        WordScrubInterval: cfg_d.scrub_interval = pwdata_i[23:0];
        WordScrubStart:    cfg_d.scrub_start = pwdata_i[AddrW-1:0];
        WordScrubEnd:      cfg_d.scrub_end = pwdata_i[AddrW-1:0];
        WordEccInj: begin
          cfg_d.inj_en         = pwdata_i[0];
          cfg_d.inj_continuous = pwdata_i[1];
          cfg_d.inj_beat       = pwdata_i[6:4];
        end
        WordEccInjData:    cfg_d.inj_bits[BeatDataW-1:0] = pwdata_i;
        WordEccInjCheck:   cfg_d.inj_bits[BeatW-1:BeatDataW] = pwdata_i[CheckW-1:0];
        default:           ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q        <= CfgReset;
      cmdq_arg_q   <= '0;
      irq_enable_q <= '0;
    end else begin
      cfg_q <= cfg_d;
      if (write_en && acc_word_q == WordCmdqArg) cmdq_arg_q <= pwdata_i[23:0];
      if (write_en && acc_word_q == WordIrqEnable) irq_enable_q <= pwdata_i[NumIrq-1:0];
    end
  end

  assign cfg_o          = cfg_q;

  // Strobes of the access cycle
  assign ecc_clear_o    = write_en && acc_word_q == WordEccClear;
  assign perf_clear_o   = write_en && acc_word_q == WordPerfClear;
  assign cmdq_push_o    = write_en && acc_push_q;
  assign cmdq_cmd_o.op  = push_op(pwdata_i[3:0]);
  assign cmdq_cmd_o.mr  = pwdata_i[6:4];
  assign cmdq_cmd_o.arg = cmdq_arg_q;

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------

  always_comb begin
    irq_cause                 = '0;
    irq_cause[IrqDecodeErr]   = events_q.decode_err;
    irq_cause[IrqEccCorr]     = events_q.ecc_ce;
    irq_cause[IrqEccUncorr]   = events_q.ecc_ue;
    irq_cause[IrqPoison]      = events_q.poison;
    irq_cause[IrqRdTimeout]   = events_q.rd_timeout;
    irq_cause[IrqRdSpurious]  = events_q.rd_spurious;
    irq_cause[IrqRefreshLate] = events_q.refresh_late;
    irq_cause[IrqWinLimit]    = events_q.win_limit;
    irq_cause[IrqCmdqDone]    = events_q.cmdq_done;
    irq_cause[IrqCmdqErr]     = push_refused;
    irq_cause[IrqScrubPass]   = events_q.scrub_pass;
  end

  // A cause in the cycle of its W1C clear keeps the bit set
  always_comb begin
    irq_status_d = irq_status_q;
    if (write_en && acc_word_q == WordIrqStatus) begin
      irq_status_d = irq_status_d & ~pwdata_i[NumIrq-1:0];
    end
    irq_status_d = irq_status_d | irq_cause;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_q        <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // ---------------------------------------------------------------------------
  // Performance counters
  // ---------------------------------------------------------------------------

  // Lost and spurious bursts are separate read path errors, so both count
  always_comb begin
    perf_inc                   = '0;
    perf_inc[PerfReads]        = PerfIncW'(events_q.read_accepted);
    perf_inc[PerfWrites]       = PerfIncW'(events_q.write_accepted);
    perf_inc[PerfForwards]     = PerfIncW'(events_q.forward);
    perf_inc[PerfRowHits]      = PerfIncW'(events_q.row_hit);
    perf_inc[PerfRowMisses]    = PerfIncW'(events_q.row_miss);
    perf_inc[PerfRowConflicts] = PerfIncW'(events_q.row_conflict);
    perf_inc[PerfRefCount]     = PerfIncW'(events_q.refresh);
    perf_inc[PerfRefTicks]     = PerfIncW'(events_q.ref_tick);
    perf_inc[PerfWindows]      = PerfIncW'(events_q.window);
    perf_inc[PerfDecodeErrors] = PerfIncW'(events_q.decode_err);
    perf_inc[PerfRefLate]      = PerfIncW'(events_q.refresh_late);
    perf_inc[PerfRdTimeouts]   = PerfIncW'(events_q.rd_timeout) + PerfIncW'(events_q.rd_spurious);
    perf_inc[PerfScrubs]       = PerfIncW'(events_q.scrub);
    perf_inc[PerfPoisoned]     = PerfIncW'(events_q.poison);
  end

  for (genvar index = 0; index < NumPerf; index++) begin : g_perf
    if (index == PerfMaxLatency) begin : g_latency
      // Kept by the response unit, which takes perf_clear_o too
      logic unused_inc;
      assign unused_inc        = ^perf_inc[index];
      assign perf_count[index] = status_i.max_latency;
    end else begin : g_counter
      logic [CountW-1:0] count_q;
      logic [CountW-1:0] count_d;
      logic [CountW-1:0] count_base;
      logic [  CountW:0] count_sum;

      // An event in the cycle of PERF_CLEAR counts from zero
      assign count_base = perf_clear_o ? '0 : count_q;
      assign count_sum  = {1'b0, count_base} + (CountW + 1)'(perf_inc[index]);
      assign count_d    = count_sum[CountW] ? '1 : count_sum[CountW-1:0];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          count_q <= '0;
        end else begin
          count_q <= count_d;
        end
      end

      assign perf_count[index] = count_q;

      `CPT_MCS_ASSERT(CountNeverWraps, perf_clear_o || count_d >= count_q)
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // APB protocol of the requester
  `CPT_MCS_ASSERT(ApbEnableNeedsSelect, penable_i |-> psel_i)
  `CPT_MCS_ASSERT(ApbAccessAfterSetup, psel_i && penable_i |-> acc_q)
  `CPT_MCS_ASSERT(ApbSetupThenAccess, psel_i && !penable_i |=> psel_i && penable_i)
  `CPT_MCS_ASSERT(ApbStableInTransfer, psel_i && !penable_i |=> $stable(paddr_i) && $stable
                                       (pwrite_i) && (!pwrite_i || $stable(pwdata_i)))

  // Completion and side effects
  `CPT_MCS_ASSERT(ReadyInAccess, psel_i && penable_i |-> pready_o)
  `CPT_MCS_ASSERT(ErrorOnlyInAccess, pslverr_o |-> psel_i && penable_i)
  `CPT_MCS_ASSERT(PushNeverIntoFull, cmdq_push_o |-> !cmdq_full_i)
  `CPT_MCS_ASSERT(StrobesOnlyOnWrite,
                  ecc_clear_o || perf_clear_o || cmdq_push_o |-> psel_i && penable_i && pwrite_i)
  `CPT_MCS_ASSERT(IrqCauseSticks, (irq_status_q & $past(irq_cause)) == $past(irq_cause))

  `CPT_MCS_ASSERT_KNOWN(PreadyKnown, pready_o)
  `CPT_MCS_ASSERT_KNOWN(PslverrKnown, pslverr_o)
  `CPT_MCS_ASSERT_KNOWN(IrqKnown, irq_o)
  `CPT_MCS_ASSERT_KNOWN(StrobesKnown, {cmdq_push_o, ecc_clear_o, perf_clear_o})
  `CPT_MCS_ASSERT_KNOWN(CfgKnown, cfg_o)

  `CPT_MCS_COVER(CoverPushRefused, push_refused)
  `CPT_MCS_COVER(
      CoverClearMeetsCause,
      write_en && acc_word_q == WordIrqStatus && (pwdata_i[NumIrq-1:0] & irq_cause) != '0)

  // Write strobes and protection carry nothing for this block
  logic unused_apb;
  assign unused_apb = ^{pstrb_i, pprot_i};

endmodule
