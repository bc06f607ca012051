// Register block testbench: map, access rules, PSLVERR, counters, interrupts

module tb_cpt_mcs_regs;
  import cpt_mcs_pkg::*;

  localparam int unsigned Watchdog = 100_000;
  localparam int unsigned MaxReports = 20;

  typedef enum logic [1:0] {
    AccRw,
    AccRo,
    AccW1c,
    AccWo
  } access_e;

  // One row of the specification's register table
  typedef struct {
    logic [11:0] offset;
    string       name;
    access_e     access;
    logic [31:0] mask;
    logic [31:0] reset;
  } reg_row_t;

  localparam int unsigned NumRows = 54;

  reg_row_t table_rows[NumRows];

  task automatic fill_table();
    int n;
    n = 0;
    table_rows[n++] = '{12'h000, "ID", AccRo, 32'h0, 32'h4D43_5331};
    table_rows[n++] = '{12'h004, "CTRL", AccRw, 32'h0000_01FF, 32'h0000_0106};
    table_rows[n++] = '{12'h008, "STATUS", AccRo, 32'h0, 32'h0};
    table_rows[n++] = '{12'h00C, "IRQ_STATUS", AccW1c, 32'h0000_07FF, 32'h0};
    table_rows[n++] = '{12'h010, "IRQ_ENABLE", AccRw, 32'h0000_07FF, 32'h0};
    table_rows[n++] = '{12'h020, "TIM0", AccRw, 32'h7F7F_3F3F, 32'h130D_0606};
    table_rows[n++] = '{12'h024, "TIM1", AccRw, 32'h0F77_3FFF, 32'h0421_0921};
    table_rows[n++] = '{12'h028, "TIM2", AccRw, 32'h1F1F_1F3F, 32'h0408_060B};
    table_rows[n++] = '{12'h02C, "TIM3", AccRw, 32'h7F3F_F3FF, 32'h2007_208C};
    table_rows[n++] = '{12'h030, "TIM4", AccRw, 32'h03FF_FFFF, 32'h0080_0C30};
    table_rows[n++] = '{12'h034, "PHASE", AccRw, 32'h0000_0333, 32'h0000_0021};
    table_rows[n++] = '{12'h038, "DFI_TIMING", AccRw, 32'h073F_1F1F, 32'h0010_0E04};
    table_rows[n++] = '{12'h03C, "RD_TIMEOUT", AccRw, 32'h0000_00FF, 32'h0000_0040};
    table_rows[n++] = '{12'h040, "POLICY", AccRw, 32'h00FF_1F1F, 32'h0040_040C};
    table_rows[n++] = '{12'h044, "AGE_LIMIT", AccRw, 32'h0000_FFFF, 32'd256};
    table_rows[n++] = '{12'h048, "REF_CTRL", AccRw, 32'h0000_000F, 32'd4};
    table_rows[n++] = '{12'h04C, "ZQ_INTERVAL", AccRw, 32'h00FF_FFFF, 32'd400_000};
    table_rows[n++] = '{12'h050, "WIN_LIMIT", AccRw, 32'h00FF_FFFF, 32'd262_144};
    table_rows[n++] = '{12'h054, "SCRUB_INTERVAL", AccRw, 32'h00FF_FFFF, 32'd4_096};
    table_rows[n++] = '{12'h058, "SCRUB_START", AccRw, 32'h0FFF_FFFF, 32'h0};
    table_rows[n++] = '{12'h05C, "SCRUB_END", AccRw, 32'h0FFF_FFFF, 32'h07FF_FFFF};
    table_rows[n++] = '{12'h060, "ECC_INJ", AccRw, 32'h0000_0073, 32'h0};
    table_rows[n++] = '{12'h064, "ECC_INJ_DATA", AccRw, 32'hFFFF_FFFF, 32'h0};
    table_rows[n++] = '{12'h068, "ECC_INJ_CHECK", AccRw, 32'h0000_00FF, 32'h0};
    table_rows[n++] = '{12'h06C, "ECC_CLEAR", AccWo, 32'h0, 32'h0};
    table_rows[n++] = '{12'h070, "CE_COUNT", AccRo, 32'h0, 32'h0};
    table_rows[n++] = '{12'h074, "UE_COUNT", AccRo, 32'h0, 32'h0};
    table_rows[n++] = '{12'h080, "CE_FIRST_ADDR", AccRo, 32'h0, 32'h0};
    table_rows[n++] = '{12'h084, "CE_FIRST_INFO", AccRo, 32'h0, 32'h0};
    table_rows[n++] = '{12'h088, "CE_LAST_ADDR", AccRo, 32'h0, 32'h0};
    table_rows[n++] = '{12'h08C, "CE_LAST_INFO", AccRo, 32'h0, 32'h0};
    table_rows[n++] = '{12'h090, "UE_FIRST_ADDR", AccRo, 32'h0, 32'h0};
    table_rows[n++] = '{12'h094, "UE_FIRST_INFO", AccRo, 32'h0, 32'h0};
    table_rows[n++] = '{12'h098, "UE_LAST_ADDR", AccRo, 32'h0, 32'h0};
    table_rows[n++] = '{12'h09C, "UE_LAST_INFO", AccRo, 32'h0, 32'h0};
    table_rows[n++] = '{12'h0A0, "CMDQ_ARG", AccRw, 32'h00FF_FFFF, 32'h0};
    table_rows[n++] = '{12'h0A4, "CMDQ_PUSH", AccWo, 32'h0, 32'h0};
    table_rows[n++] = '{12'h0A8, "CMDQ_STATUS", AccRo, 32'h0, 32'h0};
    table_rows[n++] = '{12'h100, "PERF_CLEAR", AccWo, 32'h0, 32'h0};
    table_rows[n++] = '{12'h104, "READS", AccRo, 32'h0, 32'h0};
    table_rows[n++] = '{12'h108, "WRITES", AccRo, 32'h0, 32'h0};
    table_rows[n++] = '{12'h10C, "FORWARDS", AccRo, 32'h0, 32'h0};
    table_rows[n++] = '{12'h110, "ROW_HITS", AccRo, 32'h0, 32'h0};
    table_rows[n++] = '{12'h114, "ROW_MISSES", AccRo, 32'h0, 32'h0};
    table_rows[n++] = '{12'h118, "ROW_CONFLICTS", AccRo, 32'h0, 32'h0};
    table_rows[n++] = '{12'h11C, "REF_COUNT", AccRo, 32'h0, 32'h0};
    table_rows[n++] = '{12'h120, "REF_TICKS", AccRo, 32'h0, 32'h0};
    table_rows[n++] = '{12'h124, "WINDOWS", AccRo, 32'h0, 32'h0};
    table_rows[n++] = '{12'h128, "MAX_RD_LATENCY", AccRo, 32'h0, 32'h0};
    table_rows[n++] = '{12'h12C, "DECODE_ERRORS", AccRo, 32'h0, 32'h0};
    table_rows[n++] = '{12'h130, "REF_LATE_COUNT", AccRo, 32'h0, 32'h0};
    table_rows[n++] = '{12'h134, "RD_TIMEOUTS", AccRo, 32'h0, 32'h0};
    table_rows[n++] = '{12'h138, "SCRUBS", AccRo, 32'h0, 32'h0};
    table_rows[n++] = '{12'h13C, "POISONED", AccRo, 32'h0, 32'h0};
    if (n != NumRows) $fatal(1, "register table has %0d rows", n);
  endtask

  // Offsets used by the directed cases
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegIrqStatus = 12'h00C;
  localparam logic [11:0] RegIrqEnable = 12'h010;
  localparam logic [11:0] RegEccInj = 12'h060;
  localparam logic [11:0] RegEccInjData = 12'h064;
  localparam logic [11:0] RegEccInjCheck = 12'h068;
  localparam logic [11:0] RegEccClear = 12'h06C;
  localparam logic [11:0] RegCmdqArg = 12'h0A0;
  localparam logic [11:0] RegCmdqPush = 12'h0A4;
  localparam logic [11:0] RegCmdqStatus = 12'h0A8;
  localparam logic [11:0] RegPerfClear = 12'h100;
  localparam logic [11:0] RegPerf0 = 12'h104;
  localparam int unsigned NumPerf = 15;
  localparam int unsigned PerfMaxLatency = 9;
  localparam int unsigned PerfRdTimeouts = 12;

  // Interrupt cause bits
  localparam int unsigned CauseCmdqErr = 9;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;
  initial #1 rst_n = 1'b0;

  // DUT ports
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = 4'hF;
  logic [ 2:0] pprot = '0;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;
  cfg_t        cfg;
  status_t     status = '0;
  events_t     events;
  events_t     events_bg = '0;
  events_t     events_access = '0;
  ecc_status_t ecc_status = '0;
  logic        inj_done = 1'b0;
  logic        cmdq_push;
  fw_cmd_t     cmdq_cmd;
  logic        cmdq_full = 1'b0;
  logic        ecc_clear;
  logic        perf_clear;

  assign events = events_bg | events_access;

  cpt_mcs_regs dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .psel_i      (psel),
      .penable_i   (penable),
      .pwrite_i    (pwrite),
      .paddr_i     (paddr),
      .pwdata_i    (pwdata),
      .pstrb_i     (pstrb),
      .pprot_i     (pprot),
      .prdata_o    (prdata),
      .pready_o    (pready),
      .pslverr_o   (pslverr),
      .irq_o       (irq),
      .cfg_o       (cfg),
      .status_i    (status),
      .events_i    (events),
      .ecc_status_i(ecc_status),
      .inj_done_i  (inj_done),
      .cmdq_push_o (cmdq_push),
      .cmdq_cmd_o  (cmdq_cmd),
      .cmdq_full_i (cmdq_full),
      .ecc_clear_o (ecc_clear),
      .perf_clear_o(perf_clear)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycles = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= MaxReports) $error("cycle %0d: %s", cycles, what);
  endfunction

  function automatic void expect_equal(string what, logic [63:0] seen, logic [63:0] expected);
    checks++;
    if (seen !== expected) fail($sformatf("%s: seen %0h, expected %0h", what, seen, expected));
  endfunction

  function automatic int row_of(logic [11:0] offset);
    for (int n = 0; n < NumRows; n++) if (table_rows[n].offset == offset) return n;
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model, updated at every clock edge from the inputs of the cycle
  // ---------------------------------------------------------------------------

  logic [31:0] model_rw[logic [11:0]];
  logic [10:0] model_irq_status = '0;
  logic        model_irq = 1'b0;
  logic [31:0] model_count[NumPerf];
  int unsigned pushes = 0;
  fw_cmd_t     last_push;

  function automatic logic [10:0] cause_of(events_t ev, logic cmdq_err);
    logic [10:0] cause;
    cause[0]  = ev.decode_err;
    cause[1]  = ev.ecc_ce;
    cause[2]  = ev.ecc_ue;
    cause[3]  = ev.poison;
    cause[4]  = ev.rd_timeout;
    cause[5]  = ev.rd_spurious;
    cause[6]  = ev.refresh_late;
    cause[7]  = ev.win_limit;
    cause[8]  = ev.cmdq_done;
    cause[9]  = cmdq_err;
    cause[10] = ev.scrub_pass;
    return cause;
  endfunction

  function automatic int unsigned increment_of(events_t ev, int index);
    case (index)
      0: return ev.read_accepted;
      1: return ev.write_accepted;
      2: return ev.forward;
      3: return ev.row_hit;
      4: return ev.row_miss;
      5: return ev.row_conflict;
      6: return ev.refresh;
      7: return ev.ref_tick;
      8: return ev.window;
      10: return ev.decode_err;
      11: return ev.refresh_late;
      12: return ev.rd_timeout + ev.rd_spurious;
      13: return ev.scrub;
      14: return ev.poison;
      default: return 0;
    endcase
  endfunction

  function automatic logic mapped(logic [11:0] offset);
    return offset[1:0] == 2'b00 && row_of(offset) >= 0;
  endfunction

  // The block registers its event inputs once, so they count a cycle later
  events_t events_m = '0;

  always @(posedge clk) begin
    logic access;
    logic write_ok;
    logic push_refused;
    logic inj_written;
    int row;
    if (!rst_n) events_m = '0;
    if (rst_n) begin
      access = psel && penable;
      row = row_of(paddr);
      write_ok = access && pwrite && mapped(paddr) && table_rows[row].access != AccRo;
      push_refused = write_ok && paddr == RegCmdqPush && cmdq_full;
      write_ok = write_ok && !push_refused;
      inj_written = write_ok && paddr == RegEccInj;

      // Interrupts: the registered OR reads the state before this edge
      model_irq = |(model_irq_status & model_rw[RegIrqEnable][10:0]);
      if (write_ok && paddr == RegIrqStatus) model_irq_status &= ~pwdata[10:0];
      model_irq_status |= cause_of(events_m, push_refused);

      // Counters
      for (int index = 0; index < NumPerf; index++) begin
        longint sum;
        if (write_ok && paddr == RegPerfClear) model_count[index] = '0;
        sum = longint'(model_count[index]) + increment_of(events_m, index);
        model_count[index] = sum > 64'hFFFF_FFFF ? 32'hFFFF_FFFF : sum[31:0];
      end

      // Read-write registers, and ENABLE cleared by a one-shot injection
      if (inj_done && !inj_written) model_rw[RegEccInj][0] = 1'b0;
      if (write_ok && table_rows[row].access == AccRw) begin
        model_rw[paddr] = pwdata & table_rows[row].mask;
      end
      events_m = events;
    end
  end

  // Expected read value of a mapped offset, as the block holds it now
  function automatic logic [31:0] model_read(logic [11:0] offset);
    logic [31:0] value;
    int row;
    row = row_of(offset);
    value = '0;
    case (table_rows[row].access)
      AccRw: value = model_rw[offset];
      AccW1c: value = 32'(model_irq_status);
      AccWo: value = '0;
      default: begin
        case (offset)
          12'h000: value = 32'h4D43_5331;
          12'h008: begin
            value[0]     = status.idle;
            value[1]     = status.phymstr_ack;
            value[2]     = status.phyupd_ack;
            value[3]     = status.cmdq_busy;
            value[4]     = status.resync;
            value[5]     = status.dir_write;
            value[6]     = status.hold;
            value[12:8]  = status.rd_entries;
            value[20:16] = status.wr_entries;
            value[28:24] = status.ref_credit;
          end
          12'h070: value = ecc_status.ce_count;
          12'h074: value = ecc_status.ue_count;
          12'h080: value = 32'(ecc_status.ce_first.addr);
          12'h084: value = {ecc_status.ce_first.valid, 20'h0, ecc_status.ce_first.beat,
                            ecc_status.ce_first.syndrome};
          12'h088: value = 32'(ecc_status.ce_last.addr);
          12'h08C: value = {ecc_status.ce_last.valid, 20'h0, ecc_status.ce_last.beat,
                            ecc_status.ce_last.syndrome};
          12'h090: value = 32'(ecc_status.ue_first.addr);
          12'h094: value = {ecc_status.ue_first.valid, 20'h0, ecc_status.ue_first.beat,
                            ecc_status.ue_first.syndrome};
          12'h098: value = 32'(ecc_status.ue_last.addr);
          12'h09C: value = {ecc_status.ue_last.valid, 20'h0, ecc_status.ue_last.beat,
                            ecc_status.ue_last.syndrome};
          12'h0A8: begin
            value[3:0] = status.cmdq_count;
            value[4]   = status.cmdq_busy;
            value[5]   = status.cke;
            value[6]   = status.reset_n;
          end
          default: begin
            if (offset >= RegPerf0 && offset < RegPerf0 + 4 * NumPerf) begin
              int index;
              index = (offset - RegPerf0) / 4;
              value = index == PerfMaxLatency ? status.max_latency : model_count[index];
            end
          end
        endcase
      end
    endcase
    return value;
  endfunction

  // cfg_o against the read-write registers, field by field from the table
  task automatic check_cfg();
    logic [31:0] r;
    r = model_rw[12'h004];
    expect_equal("cfg init_done", cfg.init_done, r[0]);
    expect_equal("cfg ref_en", cfg.ref_en, r[1]);
    expect_equal("cfg zq_en", cfg.zq_en, r[2]);
    expect_equal("cfg scrub_en", cfg.scrub_en, r[3]);
    expect_equal("cfg scrub_on_ce", cfg.scrub_on_ce, r[4]);
    expect_equal("cfg page_closed", cfg.page_closed, r[5]);
    expect_equal("cfg map_stream", cfg.map_stream, r[6]);
    expect_equal("cfg map_hash", cfg.map_hash, r[7]);
    expect_equal("cfg rows_128k", cfg.rows_128k, r[8]);
    r = model_rw[12'h020];
    expect_equal("cfg t_rcd", cfg.t_rcd, r[5:0]);
    expect_equal("cfg t_rp", cfg.t_rp, r[13:8]);
    expect_equal("cfg t_ras", cfg.t_ras, r[22:16]);
    expect_equal("cfg t_rc", cfg.t_rc, r[30:24]);
    r = model_rw[12'h024];
    expect_equal("cfg t_rrd_s", cfg.t_rrd_s, r[3:0]);
    expect_equal("cfg t_rrd_l", cfg.t_rrd_l, r[7:4]);
    expect_equal("cfg t_faw", cfg.t_faw, r[13:8]);
    expect_equal("cfg t_ccd_s", cfg.t_ccd_s, r[18:16]);
    expect_equal("cfg t_ccd_l", cfg.t_ccd_l, r[22:20]);
    expect_equal("cfg t_rtp", cfg.t_rtp, r[27:24]);
    r = model_rw[12'h028];
    expect_equal("cfg t_wr", cfg.t_wr, r[5:0]);
    expect_equal("cfg t_wtr_s", cfg.t_wtr_s, r[12:8]);
    expect_equal("cfg t_wtr_l", cfg.t_wtr_l, r[20:16]);
    expect_equal("cfg t_rtw", cfg.t_rtw, r[28:24]);
    r = model_rw[12'h02C];
    expect_equal("cfg t_rfc", cfg.t_rfc, r[9:0]);
    expect_equal("cfg t_mrd", cfg.t_mrd, r[15:12]);
    expect_equal("cfg t_mod", cfg.t_mod, r[21:16]);
    expect_equal("cfg t_zqcs", cfg.t_zqcs, r[30:24]);
    r = model_rw[12'h030];
    expect_equal("cfg t_refi", cfg.t_refi, r[15:0]);
    expect_equal("cfg t_zqcl", cfg.t_zqcl, r[25:16]);
    r = model_rw[12'h034];
    expect_equal("cfg row_phase", cfg.row_phase, r[1:0]);
    expect_equal("cfg rd_phase", cfg.rd_phase, r[5:4]);
    expect_equal("cfg wr_phase", cfg.wr_phase, r[9:8]);
    r = model_rw[12'h038];
    expect_equal("cfg wr_delay", cfg.wr_delay, r[4:0]);
    expect_equal("cfg rden_delay", cfg.rden_delay, r[12:8]);
    expect_equal("cfg rd_latency", cfg.rd_latency, r[21:16]);
    expect_equal("cfg rd_slack", cfg.rd_slack, r[26:24]);
    expect_equal("cfg rd_timeout", cfg.rd_timeout, model_rw[12'h03C][7:0]);
    r = model_rw[12'h040];
    expect_equal("cfg wr_high", cfg.wr_high, r[4:0]);
    expect_equal("cfg wr_low", cfg.wr_low, r[12:8]);
    expect_equal("cfg page_idle", cfg.page_idle, r[23:16]);
    expect_equal("cfg age_limit", cfg.age_limit, model_rw[12'h044][15:0]);
    expect_equal("cfg ref_urgent", cfg.ref_urgent, model_rw[12'h048][3:0]);
    expect_equal("cfg zq_interval", cfg.zq_interval, model_rw[12'h04C][23:0]);
    expect_equal("cfg win_limit", cfg.win_limit, model_rw[12'h050][23:0]);
    expect_equal("cfg scrub_interval", cfg.scrub_interval, model_rw[12'h054][23:0]);
    expect_equal("cfg scrub_start", cfg.scrub_start, model_rw[12'h058][27:0]);
    expect_equal("cfg scrub_end", cfg.scrub_end, model_rw[12'h05C][27:0]);
    r = model_rw[12'h060];
    expect_equal("cfg inj_en", cfg.inj_en, r[0]);
    expect_equal("cfg inj_continuous", cfg.inj_continuous, r[1]);
    expect_equal("cfg inj_beat", cfg.inj_beat, r[6:4]);
    expect_equal("cfg inj_bits", cfg.inj_bits, {model_rw[12'h068][7:0], model_rw[12'h064]});
  endtask

  // ---------------------------------------------------------------------------
  // APB requester
  // ---------------------------------------------------------------------------

  // Strobes of the access cycle, sampled in it
  logic    seen_push;
  fw_cmd_t seen_cmd;
  logic    seen_ecc_clear;
  logic    seen_perf_clear;

  task automatic apb_transfer(input logic write, input logic [11:0] offset,
                              input logic [31:0] wdata, output logic [31:0] rdata,
                              output logic err, output logic [31:0] expected);
    // Setup
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = offset;
    pwdata  = write ? wdata : 32'($urandom());
    expected = mapped(offset) ? model_read(offset) : '0;
    @(negedge clk);
    cycles++;

    // Access, with any events the case wants in this cycle
    penable = 1'b1;
    #1;
    expect_equal("pready_o in access", pready, 1'b1);
    rdata           = prdata;
    err             = pslverr;
    seen_push       = cmdq_push;
    seen_cmd        = cmdq_cmd;
    seen_ecc_clear  = ecc_clear;
    seen_perf_clear = perf_clear;
    @(negedge clk);
    cycles++;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    events_access = '0;
  endtask

  task automatic apb_write(logic [11:0] offset, logic [31:0] wdata, logic exp_err);
    logic [31:0] rdata;
    logic err;
    logic [31:0] expected;
    apb_transfer(1'b1, offset, wdata, rdata, err, expected);
    expect_equal($sformatf("PSLVERR of write to %03h", offset), err, exp_err);
  endtask

  task automatic apb_read(logic [11:0] offset, logic exp_err);
    logic [31:0] rdata;
    logic err;
    logic [31:0] expected;
    apb_transfer(1'b0, offset, '0, rdata, err, expected);
    expect_equal($sformatf("PSLVERR of read of %03h", offset), err, exp_err);
    if (!exp_err) expect_equal($sformatf("read of %03h", offset), rdata, expected);
  endtask

  task automatic idle(int unsigned count);
    repeat (count) begin
      @(negedge clk);
      cycles++;
    end
  endtask

  task automatic read_all();
    for (int n = 0; n < NumRows; n++) apb_read(table_rows[n].offset, 1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------

  // irq_o against the model, and strobes only in a write access
  always @(negedge clk) begin
    if (rst_n) begin
      checks++;
      if (irq !== model_irq) fail($sformatf("irq_o %b, expected %b", irq, model_irq));
      if ((cmdq_push || ecc_clear || perf_clear) && !(psel && penable && pwrite)) begin
        fail("strobe outside a write access");
      end
      if (cycles > Watchdog) $fatal(1, "watchdog: %0d cycles", cycles);
    end
  end

  always @(posedge clk) begin
    if (rst_n && cmdq_push) begin
      pushes++;
      last_push = cmdq_cmd;
    end
  end

  // Random events in the background
  logic background = 1'b0;
  always @(negedge clk) begin
    events_t ev;
    ev = '0;
    if (background) begin
      ev = events_t'({$urandom(), $urandom()});
      for (int k = 0; k < $bits(events_t); k++) begin
        if ($urandom_range(0, 3) != 0) ev[k] = 1'b0;
      end
    end
    events_bg <= ev;
  end

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_reset();
    expect_equal("pready_o in reset", pready, 1'b0);
    for (int n = 0; n < NumRows; n++) begin
      if (table_rows[n].access == AccRw) model_rw[table_rows[n].offset] = table_rows[n].reset;
    end
    for (int index = 0; index < NumPerf; index++) model_count[index] = '0;
  endtask

  task automatic test_reset_values();
    check_cfg();
    for (int n = 0; n < NumRows; n++) begin
      logic [31:0] rdata;
      logic err;
      logic [31:0] expected;
      apb_transfer(1'b0, table_rows[n].offset, '0, rdata, err, expected);
      expect_equal($sformatf("%s PSLVERR", table_rows[n].name), err, 1'b0);
      expect_equal($sformatf("%s reset", table_rows[n].name), rdata, table_rows[n].reset);
    end
  endtask

  task automatic test_read_write();
    // Every read-write register with random values, then all ones and zeros
    for (int pass = 0; pass < 4; pass++) begin
      for (int n = 0; n < NumRows; n++) begin
        logic [31:0] value;
        if (table_rows[n].access != AccRw) continue;
        value = pass == 0 ? '1 : pass == 1 ? '0 : $urandom();
        apb_write(table_rows[n].offset, value, 1'b0);
        apb_read(table_rows[n].offset, 1'b0);
      end
      idle(1);
      check_cfg();
    end

    // Back to the reset values for the following cases
    for (int n = 0; n < NumRows; n++) begin
      if (table_rows[n].access == AccRw) apb_write(table_rows[n].offset, table_rows[n].reset, 1'b0);
    end
    idle(1);
    check_cfg();
  endtask

  task automatic test_read_only();
    logic [31:0] snapshot[logic [11:0]];
    // Writes to read-only registers fail and change nothing
    for (int n = 0; n < NumRows; n++) begin
      if (table_rows[n].access != AccRo) continue;
      apb_write(table_rows[n].offset, $urandom(), 1'b1);
      apb_read(table_rows[n].offset, 1'b0);
    end
    expect_equal("no push from read-only writes", pushes, 0);
    idle(1);
    check_cfg();
  endtask

  task automatic test_unmapped();
    logic [11:0] holes[$];
    holes = '{12'h014, 12'h018, 12'h01C, 12'h078, 12'h07C, 12'h0AC, 12'h0B0, 12'h0FC,
              12'h140, 12'h144, 12'h200, 12'h800, 12'hFFC, 12'h005, 12'h006, 12'h007,
              12'h102, 12'h0A5};
    for (int n = 0; n < 40; n++) begin
      logic [11:0] offset;
      offset = 12'($urandom());
      if (!mapped(offset)) holes.push_back(offset);
    end
    foreach (holes[n]) begin
      logic [31:0] rdata;
      logic err;
      logic [31:0] expected;
      apb_transfer(1'b0, holes[n], '0, rdata, err, expected);
      expect_equal($sformatf("PSLVERR of read of hole %03h", holes[n]), err, 1'b1);
      expect_equal($sformatf("read of hole %03h", holes[n]), rdata, '0);
      apb_write(holes[n], $urandom(), 1'b1);
    end
    expect_equal("no push from unmapped writes", pushes, 0);
    idle(1);
    check_cfg();
    read_all();
  endtask

  task automatic test_write_only();
    logic [31:0] rdata;
    logic err;
    logic [31:0] expected;

    // Reads of write-only registers give zero without an error
    apb_read(RegEccClear, 1'b0);
    apb_read(RegCmdqPush, 1'b0);
    apb_read(RegPerfClear, 1'b0);

    // ECC_CLEAR and PERF_CLEAR pulse in their access cycle
    apb_transfer(1'b1, RegEccClear, $urandom(), rdata, err, expected);
    expect_equal("ECC_CLEAR error", err, 1'b0);
    expect_equal("ecc_clear_o", seen_ecc_clear, 1'b1);
    expect_equal("perf_clear_o on ECC_CLEAR", seen_perf_clear, 1'b0);
    apb_transfer(1'b1, RegPerfClear, $urandom(), rdata, err, expected);
    expect_equal("PERF_CLEAR error", err, 1'b0);
    expect_equal("perf_clear_o", seen_perf_clear, 1'b1);
    expect_equal("ecc_clear_o on PERF_CLEAR", seen_ecc_clear, 1'b0);
    apb_transfer(1'b1, RegCtrl, 32'h106, rdata, err, expected);
    expect_equal("no clear on CTRL", {seen_ecc_clear, seen_perf_clear, seen_push}, '0);
  endtask

  task automatic test_status();
    for (int n = 0; n < 20; n++) begin
      status     = status_t'({$urandom(), $urandom(), $urandom()});
      ecc_status = ecc_status_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                                  $urandom(), $urandom(), $urandom(), $urandom()});
      apb_read(RegStatus, 1'b0);
      apb_read(RegCmdqStatus, 1'b0);
      for (logic [11:0] offset = 12'h070; offset <= 12'h09C; offset += 4) begin
        if (offset != 12'h078 && offset != 12'h07C) apb_read(offset, 1'b0);
      end
      apb_read(RegPerf0 + 4 * PerfMaxLatency, 1'b0);
    end
    status     = '0;
    ecc_status = '0;
  endtask

  task automatic test_interrupts();
    // Each cause sets its bit, with and without its enable
    apb_write(RegIrqStatus, 32'h7FF, 1'b0);
    for (int cause = 0; cause < 11; cause++) begin
      events_t ev;
      ev = '0;
      case (cause)
        0: ev.decode_err = 1'b1;
        1: ev.ecc_ce = 1'b1;
        2: ev.ecc_ue = 1'b1;
        3: ev.poison = 1'b1;
        4: ev.rd_timeout = 1'b1;
        5: ev.rd_spurious = 1'b1;
        6: ev.refresh_late = 1'b1;
        7: ev.win_limit = 1'b1;
        8: ev.cmdq_done = 1'b1;
        10: ev.scrub_pass = 1'b1;
        default: ;
      endcase
      if (cause == int'(CauseCmdqErr)) begin
        cmdq_full = 1'b1;
        apb_write(RegCmdqPush, 32'h1, 1'b1);
        cmdq_full = 1'b0;
      end else begin
        events_access = ev;
        @(negedge clk);
        cycles++;
        events_access = '0;
      end
      idle(3);
      expect_equal($sformatf("irq_o without enable, cause %0d", cause), irq, 1'b0);
      apb_read(RegIrqStatus, 1'b0);
      apb_write(RegIrqEnable, 32'(1) << cause, 1'b0);
      idle(2);
      expect_equal($sformatf("irq_o with enable, cause %0d", cause), irq, 1'b1);
      apb_write(RegIrqEnable, 32'(1) << ((cause + 1) % 11), 1'b0);
      idle(2);
      expect_equal($sformatf("irq_o with another enable, cause %0d", cause), irq, 1'b0);
      apb_write(RegIrqEnable, 32'h0, 1'b0);
      apb_write(RegIrqStatus, 32'(1) << cause, 1'b0);
      apb_read(RegIrqStatus, 1'b0);
    end

    // W1C: ones clear, zeros keep, and a cause in the clear's cycle keeps its bit
    events_access.decode_err = 1'b1;
    events_access.ecc_ue = 1'b1;
    events_access.scrub_pass = 1'b1;
    idle(1);
    events_access = '0;
    apb_write(RegIrqEnable, 32'h7FF, 1'b0);
    apb_read(RegIrqStatus, 1'b0);
    apb_write(RegIrqStatus, 32'h001, 1'b0);
    apb_read(RegIrqStatus, 1'b0);
    events_access.ecc_ue = 1'b1;
    apb_write_with_events(RegIrqStatus, 32'h7FF);
    apb_read(RegIrqStatus, 1'b0);
    expect_equal("cause kept over its clear", model_irq_status, 11'h004);
    apb_write(RegIrqStatus, 32'h004, 1'b0);
    apb_read(RegIrqStatus, 1'b0);
    idle(3);
    expect_equal("irq_o after all cleared", irq, 1'b0);

    // Random causes and clears with everything enabled
    background = 1'b1;
    for (int n = 0; n < 200; n++) begin
      if ($urandom_range(0, 1) == 0) apb_write(RegIrqStatus, $urandom(), 1'b0);
      else apb_read(RegIrqStatus, 1'b0);
      if ($urandom_range(0, 7) == 0) apb_write(RegIrqEnable, $urandom(), 1'b0);
    end
    background = 1'b0;
    idle(2);
    apb_write(RegIrqStatus, 32'h7FF, 1'b0);
    apb_write(RegIrqEnable, 32'h0, 1'b0);
  endtask

  // A write whose access cycle carries the events already set in events_access,
  // and inj_done_i when asked
  task automatic apb_write_with_events(logic [11:0] offset, logic [31:0] wdata,
                                       logic access_inj_done = 1'b0);
    events_t ev;
    logic [31:0] rdata;
    logic err;
    logic [31:0] expected;
    ev = events_access;
    events_access = '0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = offset;
    pwdata  = wdata;
    @(negedge clk);
    cycles++;
    penable = 1'b1;
    events_access = ev;
    inj_done = access_inj_done;
    #1;
    err = pslverr;
    @(negedge clk);
    cycles++;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    events_access = '0;
    inj_done      = 1'b0;
    expect_equal("PSLVERR of write with events", err, 1'b0);
  endtask

  task automatic test_counters();
    logic [31:0] rdata;
    logic err;
    logic [31:0] expected;

    // Random events, read while they run and after
    apb_write(RegPerfClear, '0, 1'b0);
    background = 1'b1;
    for (int n = 0; n < 300; n++) begin
      apb_read(RegPerf0 + 12'(4 * $urandom_range(0, NumPerf - 1)), 1'b0);
    end
    background = 1'b0;
    idle(2);
    for (int index = 0; index < NumPerf; index++) apb_read(RegPerf0 + 12'(4 * index), 1'b0);

    // Lost and spurious in one cycle count twice
    events_access.rd_timeout  = 1'b1;
    events_access.rd_spurious = 1'b1;
    idle(1);
    events_access = '0;
    apb_read(RegPerf0 + 4 * PerfRdTimeouts, 1'b0);

    // An event in the cycle of PERF_CLEAR counts from zero
    events_access.read_accepted = 1'b1;
    events_access.rd_timeout = 1'b1;
    apb_write_with_events(RegPerfClear, $urandom());
    for (int index = 0; index < NumPerf; index++) apb_read(RegPerf0 + 12'(4 * index), 1'b0);
    expect_equal("READS after clear with event", model_count[0], 1);

    // Saturation
    @(posedge clk);
    force dut.g_perf[0].g_counter.count_q = 32'hFFFF_FFFD;
    force dut.g_perf[12].g_counter.count_q = 32'hFFFF_FFFE;
    @(negedge clk);
    release dut.g_perf[0].g_counter.count_q;
    release dut.g_perf[12].g_counter.count_q;
    model_count[0]  = 32'hFFFF_FFFD;
    model_count[12] = 32'hFFFF_FFFE;
    repeat (4) begin
      events_access.read_accepted = 1'b1;
      events_access.rd_timeout = 1'b1;
      events_access.rd_spurious = 1'b1;
      idle(1);
    end
    events_access = '0;
    apb_read(RegPerf0, 1'b0);
    apb_read(RegPerf0 + 4 * PerfRdTimeouts, 1'b0);
    expect_equal("READS saturated", model_count[0], 32'hFFFF_FFFF);
    apb_write(RegPerfClear, '0, 1'b0);
    apb_read(RegPerf0, 1'b0);
  endtask

  task automatic test_injection_enable();
    // ENABLE falls after inj_done_i, the other fields stay
    apb_write(RegEccInjData, 32'hDEAD_BEEF, 1'b0);
    apb_write(RegEccInjCheck, 32'h0000_00A5, 1'b0);
    apb_write(RegEccInj, 32'h0000_0051, 1'b0);
    idle(1);
    check_cfg();
    inj_done = 1'b1;
    idle(1);
    inj_done = 1'b0;
    idle(1);
    check_cfg();
    expect_equal("ENABLE after inj_done_i", cfg.inj_en, 1'b0);
    apb_read(RegEccInj, 1'b0);

    // A write of ECC_INJ in the cycle of inj_done_i wins
    apb_write(RegEccInj, 32'h0000_0001, 1'b0);
    psel = 1'b1;
    pwrite = 1'b1;
    paddr = RegEccInj;
    pwdata = 32'h0000_0063;
    @(negedge clk);
    cycles++;
    penable  = 1'b1;
    inj_done = 1'b1;
    @(negedge clk);
    cycles++;
    psel     = 1'b0;
    penable  = 1'b0;
    pwrite   = 1'b0;
    inj_done = 1'b0;
    idle(1);
    check_cfg();
    expect_equal("ENABLE written with inj_done_i", cfg.inj_en, 1'b1);

    // A write of another register in that cycle does not keep ENABLE
    apb_write_with_events(RegEccInjData, 32'h0000_0100, 1'b1);
    idle(1);
    check_cfg();
    expect_equal("ENABLE with inj_done_i and another write", cfg.inj_en, 1'b0);
    apb_write(RegEccInj, 32'h0, 1'b0);
  endtask

  task automatic test_cmdq();
    logic [31:0] rdata;
    logic err;
    logic [31:0] expected;
    int unsigned start_pushes;

    // Every operation, with its argument and mode register
    for (int op = 0; op < 16; op++) begin
      logic [23:0] arg;
      logic [2:0] mr;
      arg = 24'($urandom());
      mr  = 3'($urandom());
      apb_write(RegCmdqArg, {8'hA5, arg}, 1'b0);
      apb_read(RegCmdqArg, 1'b0);
      apb_transfer(1'b1, RegCmdqPush, {$urandom_range(0, 1) ? 25'h1FF_FFFF : 25'h0, mr, 4'(op)},
                   rdata, err, expected);
      expect_equal("push PSLVERR", err, 1'b0);
      expect_equal("cmdq_push_o", seen_push, 1'b1);
      expect_equal("pushed op", seen_cmd.op, op < 8 ? 4'(op) : 4'(FwNop));
      expect_equal("pushed MR", seen_cmd.mr, mr);
      expect_equal("pushed argument", seen_cmd.arg, arg);
    end

    // A push into a full queue is refused, raises CMDQ_ERR and pushes nothing
    apb_write(RegIrqStatus, 32'h7FF, 1'b0);
    start_pushes = pushes;
    cmdq_full = 1'b1;
    apb_transfer(1'b1, RegCmdqPush, 32'h1, rdata, err, expected);
    expect_equal("full push PSLVERR", err, 1'b1);
    expect_equal("full push strobe", seen_push, 1'b0);
    cmdq_full = 1'b0;
    idle(1);
    expect_equal("pushes while full", pushes - start_pushes, 0);
    expect_equal("CMDQ_ERR", model_irq_status[CauseCmdqErr], 1'b1);
    apb_read(RegIrqStatus, 1'b0);

    // A read of CMDQ_PUSH with the queue full is no push and no error
    cmdq_full = 1'b1;
    apb_read(RegCmdqPush, 1'b0);
    cmdq_full = 1'b0;
    apb_write(RegIrqStatus, 32'h7FF, 1'b0);
  endtask

  // Random accesses of every kind against the model
  task automatic test_random();
    background = 1'b1;
    for (int n = 0; n < 1500; n++) begin
      logic [11:0] offset;
      int row;
      if ($urandom_range(0, 9) == 0) begin
        offset = 12'($urandom());
      end else begin
        offset = table_rows[$urandom_range(0, NumRows - 1)].offset;
      end
      row = row_of(offset);
      cmdq_full = $urandom_range(0, 3) == 0;
      inj_done = $urandom_range(0, 15) == 0;
      status = status_t'({$urandom(), $urandom(), $urandom()});
      if ($urandom_range(0, 1) == 0) begin
        apb_read(offset, !mapped(offset));
      end else begin
        logic exp_err;
        exp_err = !mapped(offset) || table_rows[row].access == AccRo
            || (offset == RegCmdqPush && cmdq_full);
        apb_write(offset, $urandom(), exp_err);
      end
      inj_done = 1'b0;
      cmdq_full = 1'b0;
      if ($urandom_range(0, 15) == 0) check_cfg();
    end
    background = 1'b0;
    status = '0;
    idle(2);
    read_all();
    check_cfg();
  endtask

  initial begin
    fill_table();
    repeat (3) @(negedge clk);
    test_reset();
    rst_n = 1'b1;
    @(negedge clk);

    test_reset_values();
    test_read_write();
    test_read_only();
    test_unmapped();
    test_write_only();
    test_status();
    test_interrupts();
    test_counters();
    test_injection_enable();
    test_cmdq();
    test_random();

    $display("tb_cpt_mcs_regs: %0d checks in %0d cycles", checks, cycles);
    if (errors == 0) begin
      $display("TEST tb_cpt_mcs_regs PASSED");
    end else begin
      $display("TEST tb_cpt_mcs_regs FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
