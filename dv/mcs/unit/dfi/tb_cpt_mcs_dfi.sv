// DFI unit testbench: read path against a model of the pairing and
// resynchronization rules, with command phases and write data timing

module tb_cpt_mcs_dfi;

  import cpt_mcs_pkg::*;

  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned QuietLimit = 2000;

  typedef logic [BurstBeats-1:0][BeatW-1:0] beats_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  int   cyc = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cyc <= cyc + 1;

  cfg_t                      cfg;
  row_cmd_t                  row_issue;
  col_cmd_t                  col_issue;
  logic                      window;
  logic                      cke;
  logic                      reset_n;
  dfi_cmd_t  [NumPhases-1:0] dfi_cmd;
  logic      [NumPhases-1:0] wrdata_en;
  dfi_data_t                 wrdata;
  logic      [NumPhases-1:0] rddata_en;
  logic      [NumPhases-1:0] rddata_valid;
  dfi_data_t                 rddata;
  logic                      wdata_req;
  logic      [   WrIdxW-1:0] wdata_entry;
  logic                      enc_valid;
  beats_t                    enc_beats;
  rd_burst_t                 rd_burst;
  logic                      rd_stop;
  logic                      inflight_full;
  logic                      idle;
  logic                      resync;
  logic                      ev_timeout;
  logic                      ev_spurious;

  cpt_mcs_dfi u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .row_issue_i       (row_issue),
      .col_issue_i       (col_issue),
      .window_i          (window),
      .cke_i             (cke),
      .reset_n_i         (reset_n),
      .dfi_cmd_o         (dfi_cmd),
      .dfi_wrdata_en_o   (wrdata_en),
      .dfi_wrdata_o      (wrdata),
      .dfi_rddata_en_o   (rddata_en),
      .dfi_rddata_valid_i(rddata_valid),
      .dfi_rddata_i      (rddata),
      .wdata_req_o       (wdata_req),
      .wdata_entry_o     (wdata_entry),
      .enc_valid_i       (enc_valid),
      .enc_beats_i       (enc_beats),
      .rd_burst_o        (rd_burst),
      .rd_stop_o         (rd_stop),
      .inflight_full_o   (inflight_full),
      .idle_o            (idle),
      .resync_o          (resync),
      .ev_rd_timeout_o   (ev_timeout),
      .ev_rd_spurious_o  (ev_spurious)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------

  int errors = 0;
  string scenario = "reset";

  task automatic fail(string msg);
    errors++;
    if (errors <= 40) $error("[cycle %0d] %s: %s", cyc, scenario, msg);
  endtask

  // Cycle watchdog
  always @(posedge clk) begin
    if (cyc > WatchdogCycles) begin
      $error("watchdog: %0d cycles, errors %0d", cyc, errors);
      $display("TEST tb_cpt_mcs_dfi FAILED");
      $finish;
    end
  end

  // Payloads of read n (spurious bursts use negative n) and of write w
  function automatic beats_t read_beats(int n);
    beats_t beats;
    for (int k = 0; k < BurstBeats; k++) begin
      beats[k] = {8'(n * 13 + k), 32'(n * 32'h9E37_79B1) ^ 32'(k * 32'h0101_0101)};
    end
    return beats;
  endfunction

  function automatic beats_t write_beats(int w);
    beats_t beats;
    for (int k = 0; k < BurstBeats; k++) begin
      beats[k] = {8'(w * 5 + k + 8'h80), 32'(w * 32'h85EB_CA6B) ^ 32'(k * 32'h1357_9BDF)};
    end
    return beats;
  endfunction

  function automatic rd_tag_t read_tag(int n, rd_kind_e kind);
    rd_tag_t tag;
    tag.kind  = kind;
    tag.entry = ent_idx_t'(n);
    tag.slot  = slot_idx_t'(n + 7);
    tag.id    = id_t'(n * 3);
    tag.addr  = addr_t'(n);
    tag.stamp = stamp_t'(n * 11);
    return tag;
  endfunction

  // Truth table of the specification, one phase
  function automatic dfi_cmd_t spec_deselect(logic cke_level, logic reset_level);
    dfi_cmd_t c;
    c.cs_n    = 1'b1;
    c.act_n   = 1'b1;
    c.address = '1;
    c.bg      = '0;
    c.ba      = '0;
    c.cke     = cke_level;
    c.odt     = 1'b0;
    c.reset_n = reset_level;
    return c;
  endfunction

  function automatic dfi_cmd_t spec_row(row_cmd_t r, logic cke_level, logic reset_level);
    dfi_cmd_t c;
    c      = spec_deselect(cke_level, reset_level);
    c.cs_n = 1'b0;
    case (r.cmd)
      CmdAct: begin
        c.act_n         = 1'b0;
        c.address[16:0] = r.arg[16:0];
        c.bg            = r.bank[3:2];
        c.ba            = r.bank[1:0];
      end
      CmdPre: begin
        c.address[16:14] = 3'b010;
        c.address[10]    = 1'b0;
        c.bg             = r.bank[3:2];
        c.ba             = r.bank[1:0];
      end
      CmdPrea: c.address[16:14] = 3'b010;
      CmdRef:  c.address[16:14] = 3'b001;
      CmdMrs: begin
        c.address[16:14] = 3'b000;
        c.address[13:0]  = r.arg[13:0];
        c.address[17]    = 1'b0;
        c.bg[0]          = r.bank[2];
        c.ba             = r.bank[1:0];
      end
      CmdZqcs: begin
        c.address[16:14] = 3'b110;
        c.address[10]    = 1'b0;
      end
      CmdZqcl: c.address[16:14] = 3'b110;
      default: c = spec_deselect(cke_level, reset_level);
    endcase
    return c;
  endfunction

  function automatic dfi_cmd_t spec_col(col_cmd_t k, logic cke_level, logic reset_level);
    dfi_cmd_t c;
    c                = spec_deselect(cke_level, reset_level);
    c.cs_n           = 1'b0;
    c.address[16:14] = k.write ? 3'b100 : 3'b101;
    c.address[9:0]   = {k.col, 3'b000};
    c.address[12]    = 1'b1;
    c.address[10]    = 1'b0;
    c.bg             = k.bank[3:2];
    c.ba             = k.bank[1:0];
    return c;
  endfunction

  // ---------------------------------------------------------------------------
  // PHY bus: what the testbench drives on the read data port, per cycle
  // ---------------------------------------------------------------------------

  logic      [NumPhases-1:0] bus_valid     [int];
  dfi_data_t                 bus_data      [int];
  int                        start_n       [int];
  int                        start_phase   [int];
  bit                        head_hole     [int];
  bit                        tail_hole     [int];

  // Per-read faults and placement. An extra burst is a spurious one sent
  // relative to a read's due cycle.
  int                        drop          [int];
  int                        delay         [int];
  int                        phase_of      [int];
  int                        extra_at      [int];
  int                        extra_phase   [int];
  int                        default_phase;

  // A burst may leave one phase slot out (hole), to make a malformed burst
  task automatic send_burst(int n, int first, int phase, int hole = -1);
    beats_t beats;
    beats = read_beats(n);
    if (start_n.exists(first)) fail($sformatf("stimulus: two bursts start in cycle %0d", first));
    start_n[first]     = n;
    start_phase[first] = phase;
    for (int j = 0; j < NumPhases; j++) begin
      int c;
      int p;
      c = first + (phase + j) / NumPhases;
      p = (phase + j) % NumPhases;
      if (!bus_valid.exists(c)) begin
        bus_valid[c] = '0;
        bus_data[c]  = '0;
      end
      if (bus_valid[c][p]) fail($sformatf("stimulus: bursts overlap in cycle %0d phase %0d", c, p));
      if (j == hole) begin
        if (c == first) head_hole[first] = 1'b1;
        else tail_hole[c] = 1'b1;
        continue;
      end
      bus_valid[c][p] = 1'b1;
      bus_data[c][p]  = {beats[2*j+1], beats[2*j]};
    end
  endtask

  // ---------------------------------------------------------------------------
  // Model of the read path rules
  // ---------------------------------------------------------------------------

  typedef struct {
    int       n;
    int       due;
    rd_kind_e kind;
  } mtag_t;

  typedef struct {
    int       n;
    int       data_n;
    rd_kind_e kind;
    bit       timeout;
  } mexp_t;

  mtag_t                    m_tags                [$];
  mexp_t                    m_exp                 [int];
  bit                       m_ev_timeout          [int];
  bit                       m_ev_spurious         [int];
  bit                       m_resync;
  int                       m_err_cycle;
  int                       m_lost_count;
  int                       m_spurious_count;
  int                       m_paired;
  int                       m_timed_out;
  int                       error_cycle_picks = 0;
  int                       suppressed;

  // The answer of the last paired read, held until its window has closed
  bit                       m_held;
  int                       m_held_close;
  int                       m_held_at;

  // What the port answered, by read, and each read's due cycle
  int                       answer_at             [int];
  bit                       answer_timeout        [int];
  bit                       answer_data_ok        [int];
  int                       due_of                [int];

  // Expectations of the command and write paths, per cycle
  dfi_cmd_t [NumPhases-1:0] exp_cmd               [int];
  int                       exp_rden              [int];
  int                       exp_wreq              [int];
  int                       exp_wdata             [int];
  int                       enc_plan              [int];
  int                       read_at               [int];
  rd_kind_e                 kind_of               [int];
  int                       write_at              [int];
  int                       wreq_seq              [int];

  int                       next_n = 1;
  int                       next_w = 1;
  int                       last_read_t;
  int                       full_seen;
  int                       stop_cycles;

  task automatic model_error(int t, bit lost);
    m_err_cycle = t;
    if (lost) begin
      m_ev_timeout[t+1] = 1'b1;
      m_lost_count++;
    end else begin
      m_ev_spurious[t+1] = 1'b1;
      m_spurious_count++;
    end
  endtask

  task automatic expect_burst(int t, mtag_t tag, bit timeout, int data_n);
    mexp_t e;
    if (m_exp.exists(t)) fail($sformatf("model: two bursts due in cycle %0d", t));
    e.n       = tag.n;
    e.data_n  = data_n;
    e.kind    = tag.kind;
    e.timeout = timeout;
    m_exp[t]  = e;
  endtask

  // The held answer leaves in the next cycle as a time-out
  task automatic cut_held(int t);
    mexp_t e;
    if (!m_held || !m_exp.exists(m_held_at)) begin
      fail("model: no held answer to cut short");
      return;
    end
    e         = m_exp[m_held_at];
    e.timeout = 1'b1;
    m_exp.delete(m_held_at);
    if (m_exp.exists(t + 1)) fail($sformatf("model: two bursts due in cycle %0d", t + 1));
    m_exp[t+1] = e;
    m_held     = 1'b0;
  endtask

  // The held answer leaves with data in the next cycle. Windows never
  // overlap, so with no second start the burst must be the read's own.
  task automatic release_held(int t);
    if (m_held && t + 1 == m_held_at) begin
      if (m_exp[m_held_at].data_n != m_exp[m_held_at].n) begin
        fail($sformatf("read %0d answered with burst %0d", m_exp[m_held_at].n,
                       m_exp[m_held_at].data_n));
      end
      m_held = 1'b0;
    end
  endtask

  // One cycle of the rules: pairing within [due, due + RD_SLACK], the answer
  // held until the window closes or a second start times it out, spurious
  // and lost bursts, then the answers and the discard of a resynchronization
  task automatic model_cycle(int t);
    bit resync_next;
    bit error;
    bit extra;
    resync_next = m_resync;
    error       = 1'b0;
    extra       = 1'b0;

    // The burst paired last cycle is cut short, or a second burst starts in
    // the held read's window: either way the read times out
    if (!m_resync && tail_hole.exists(t)) begin
      cut_held(t);
    end else if (!m_resync && start_n.exists(t) && m_held && t <= m_held_close) begin
      cut_held(t);
      extra = 1'b1;
    end

    release_held(t);

    if (!m_resync && tail_hole.exists(t)) begin
      model_error(t, 1'b0);
      resync_next = 1'b1;
    end else if (!m_resync) begin
      if (start_n.exists(t) && head_hole.exists(t)) begin
        model_error(t, 1'b0);
        error = 1'b1;
      end else if (start_n.exists(t)) begin
        if (m_tags.size() == 0 || t < m_tags[0].due) begin
          model_error(t, 1'b0);
          error = 1'b1;
        end else if (t <= m_tags[0].due + int'(cfg.rd_slack)) begin
          int close;
          int answer;
          if (m_held) fail("model: a pair while an answer is held");
          close        = m_tags[0].due + int'(cfg.rd_slack);
          answer       = (start_phase[t] == 0) ? t : t + 1;
          answer       = ((answer > close) ? answer : close) + 1;
          expect_burst(answer, m_tags[0], 1'b0, start_n[t]);
          m_held       = 1'b1;
          m_held_close = close;
          m_held_at    = answer;
          m_tags.pop_front();
          m_paired++;
          release_held(t);
        end else begin
          model_error(t, 1'b1);
          error = 1'b1;
        end
      end else if (m_tags.size() != 0 && t >= m_tags[0].due + int'(cfg.rd_slack)) begin
        model_error(t, 1'b1);
        error = 1'b1;
      end
      if (extra && !error) fail("model: a second start in a window made no error");
      if (error) resync_next = 1'b1;
    end else begin
      if (m_tags.size() != 0) begin
        expect_burst(t + 1, m_tags[0], 1'b1, 0);
        m_tags.pop_front();
        m_timed_out++;
      end else if (t >= m_err_cycle + int'(cfg.rd_timeout)) begin
        resync_next = 1'b0;
      end
    end
    m_resync = resync_next;
  endtask

  // ---------------------------------------------------------------------------
  // One cycle: watch the port, check, step the model, drive the next inputs
  // ---------------------------------------------------------------------------

  typedef struct {
    bit read;
    bit write;
    bit row;
  } wish_t;

  bit window_next;
  bit cke_next;
  bit reset_n_next;

  task automatic observe(int t);
    // The PHY answers each read command it sees on the port
    for (int p = 0; p < NumPhases; p++) begin
      if (!dfi_cmd[p].cs_n && dfi_cmd[p].act_n && dfi_cmd[p].address[16:14] == 3'b101) begin
        int    n;
        mtag_t tag;
        if (p != int'(cfg.rd_phase)) fail($sformatf("read command on phase %0d", p));
        if (!read_at.exists(t - 1)) begin
          fail("read command with no pick");
          continue;
        end
        n        = read_at[t-1];
        tag.n    = n;
        tag.due  = t + int'(cfg.rd_latency);
        tag.kind = kind_of[n];
        m_tags.push_back(tag);
        due_of[n] = tag.due;
        exp_rden[t+int'(cfg.rden_delay)] = 1;
        if (!drop.exists(n)) begin
          send_burst(n, tag.due + (delay.exists(n) ? delay[n] : 0), phase_of.exists(n
                     ) ? phase_of[n] : default_phase);
        end
        if (extra_at.exists(n)) send_burst(-n, tag.due + extra_at[n], extra_phase[n]);
      end
    end

    // The queue and encoder answer a data request two cycles later
    if (wdata_req) begin
      if (!exp_wreq.exists(t)) begin
        fail("write data request out of time");
      end else begin
        if (wdata_entry != WrIdxW'(exp_wreq[t])) fail("write data request for the wrong entry");
        enc_plan[t+2] = wreq_seq[t];
      end
    end else if (exp_wreq.exists(t)) begin
      fail("write data request missing");
    end
  endtask

  task automatic check(int t);
    beats_t want;

    if (exp_cmd.exists(t) && dfi_cmd !== exp_cmd[t]) begin
      fail($sformatf("command phases %h, expected %h", dfi_cmd, exp_cmd[t]));
    end

    if (rddata_en !== (exp_rden.exists(t) ? 4'hF : 4'h0)) fail("read enable out of time");

    if (exp_wdata.exists(t)) begin
      want = write_beats(exp_wdata[t]);
      if (wrdata_en !== '1) fail("write burst missing");
      else if (wrdata !== dfi_data_t'(want)) fail("write burst data");
    end else if (wrdata_en !== '0) begin
      fail("write enable out of time");
    end

    if (rd_burst.valid === 1'b1) begin
      int n;
      n                 = int'(rd_burst.tag.addr);
      answer_at[n]      = t;
      answer_timeout[n] = rd_burst.timeout;
      answer_data_ok[n] = rd_burst.beats === read_beats(n);
    end

    if (m_exp.exists(t)) begin
      mexp_t e;
      e = m_exp[t];
      if (rd_burst.valid !== 1'b1) begin
        fail($sformatf("read %0d: no burst (timeout %0d expected)", e.n, e.timeout));
      end else begin
        if (rd_burst.tag !== read_tag(e.n, e.kind)) begin
          fail($sformatf("read %0d: burst carries the tag of read %0d", e.n, rd_burst.tag.addr));
        end
        if (rd_burst.timeout !== e.timeout) fail($sformatf("read %0d: timeout flag", e.n));
        want = e.timeout ? '0 : read_beats(e.data_n);
        if (rd_burst.beats !== want) fail($sformatf("read %0d: burst data", e.n));
      end
    end else if (rd_burst.valid !== 1'b0) begin
      fail($sformatf("unexpected burst for read %0d", rd_burst.tag.addr));
    end

    if (ev_timeout !== m_ev_timeout.exists(t)) fail("RD_TIMEOUT event");
    if (ev_spurious !== m_ev_spurious.exists(t)) fail("RD_SPURIOUS event");
    if (rd_stop !== m_resync) fail($sformatf("rd_stop %0b, model %0b", rd_stop, m_resync));
    if (resync !== rd_stop) fail("resync differs from rd_stop");
    if (inflight_full !== (m_tags.size() == InflightDepth)) begin
      fail($sformatf("inflight_full %0b with %0d tags", inflight_full, m_tags.size()));
    end
    if (inflight_full) full_seen++;
    if (rd_stop) stop_cycles++;
    if ((m_tags.size() != 0 || m_resync || m_held) && idle !== 1'b0) begin
      fail("idle with reads in flight");
    end
  endtask

  task automatic drive(int t, wish_t wish);
    row_cmd_t r;
    col_cmd_t k;
    int       n;
    int       w;

    r = '0;
    k = '0;

    if (wish.row && !window_next) begin
      cmd_e kinds[7] = '{CmdAct, CmdPre, CmdPrea, CmdRef, CmdMrs, CmdZqcs, CmdZqcl};
      r.valid = 1'b1;
      r.cmd   = kinds[$urandom_range(6)];
      r.bank  = bank_t'($urandom);
      r.arg   = DfiAddrW'($urandom);
    end

    // Like the picker, reads more than RD_SLACK cycles apart
    if (wish.read && !window_next && !rd_stop && !inflight_full &&
        t - last_read_t > int'(cfg.rd_slack)) begin
      rd_kind_e kind;
      rd_tag_t  tag;
      n          = next_n++;
      kind       = rd_kind_e'($urandom_range(2));
      tag        = read_tag(n, kind);
      k.valid    = 1'b1;
      k.write    = 1'b0;
      k.kind     = tag.kind;
      k.entry    = tag.entry;
      k.slot     = tag.slot;
      k.id       = tag.id;
      k.addr     = tag.addr;
      k.stamp    = tag.stamp;
      k.bank     = bank_t'($urandom);
      k.col      = col_t'($urandom);
      read_at[t] = n;
      kind_of[n] = kind;
      last_read_t = t;
      if (m_resync && m_err_cycle == t) error_cycle_picks++;
    end else if (wish.write && !window_next) begin
      w                                 = next_w++;
      k.valid                           = 1'b1;
      k.write                           = 1'b1;
      k.entry                           = ent_idx_t'(RdEntries + (w % WrEntries));
      k.bank                            = bank_t'($urandom);
      k.col                             = col_t'($urandom);
      k.id                              = id_t'($urandom);
      k.addr                            = addr_t'($urandom);
      exp_wreq[t+int'(cfg.wr_delay)-2]  = w % WrEntries;
      wreq_seq[t+int'(cfg.wr_delay)-2]  = w;
      exp_wdata[t+1+int'(cfg.wr_delay)] = w;
      write_at[t]                       = w;
    end

    if (r.valid && k.valid && bank_t'(r.bank) == k.bank) r.bank = k.bank ^ 4'h1;

    cke     = cke_next;
    reset_n = reset_n_next;

    // Expected port in the next cycle
    for (int p = 0; p < NumPhases; p++) begin
      exp_cmd[t+1][p] = spec_deselect(cke, reset_n);
      if (!window_next) begin
        if (r.valid && p == int'(cfg.row_phase)) begin
          exp_cmd[t+1][p] = spec_row(r, cke, reset_n);
        end else if (k.valid && p == int'(k.write ? cfg.wr_phase : cfg.rd_phase)) begin
          exp_cmd[t+1][p] = spec_col(k, cke, reset_n);
        end
      end
    end

    // A window suppresses the data enable of a burst still on its way
    if (window_next && exp_wdata.exists(t + 1)) begin
      exp_wdata.delete(t + 1);
      suppressed++;
    end

    row_issue    = r;
    col_issue    = k;
    window       = window_next;
    rddata_valid = bus_valid.exists(t) ? bus_valid[t] : '0;
    rddata       = bus_data.exists(t) ? bus_data[t] : '0;
    enc_valid    = enc_plan.exists(t);
    enc_beats    = enc_plan.exists(t) ? write_beats(enc_plan[t]) : '0;
  endtask

  // The cycle engine runs every cycle of a scenario; the scenario code only
  // says what the picker wants in the next cycle. One call site keeps the
  // model's tasks from being copied into every caller by Verilator.
  wish_t wish_cur;
  bit    engine_on = 1'b0;
  event  cycle_done;

  always @(negedge clk) begin
    if (engine_on) begin
      observe(cyc);
      check(cyc);
      model_cycle(cyc);
      drive(cyc, wish_cur);
      wish_cur = '{default: 0};
      ->cycle_done;
    end
  end

  task automatic step(wish_t wish);
    wish_cur = wish;
    @(cycle_done);
  endtask

  task automatic idle_steps(int count);
    wish_t none;
    none = '{default: 0};
    repeat (count) step(none);
  endtask

  // Anything in flight or still to come on a port
  function automatic bit pending(int t);
    int last;
    if (m_tags.size() != 0 || m_resync) return 1'b1;
    if (m_exp.last(last) && last >= t) return 1'b1;
    if (bus_valid.last(last) && last >= t) return 1'b1;
    if (exp_wdata.last(last) && last >= t) return 1'b1;
    if (exp_rden.last(last) && last >= t) return 1'b1;
    return 1'b0;
  endfunction

  // Runs until nothing is in flight or expected, then checks idle
  task automatic settle();
    int waited;
    waited = 0;
    while (pending(
        cyc
    )) begin
      idle_steps(1);
      waited++;
      if (waited > QuietLimit) begin
        fail("read path never settled");
        break;
      end
    end
    idle_steps(4);
    if (idle !== 1'b1) fail("not idle after settling");
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  function automatic cfg_t default_cfg();
    cfg_t c;
    c            = '0;
    c.row_phase  = 2'd1;
    c.rd_phase   = 2'd2;
    c.wr_phase   = 2'd0;
    c.wr_delay   = 5'd4;
    c.rden_delay = 5'd14;
    c.rd_latency = 6'd16;
    c.rd_slack   = 3'd0;
    c.rd_timeout = 8'd64;
    return c;
  endfunction

  task automatic start(string name, cfg_t c);
    engine_on = 1'b0;
    scenario  = name;
    rst_n     = 1'b0;
    cfg       = c;
    m_tags.delete();
    m_exp.delete();
    m_ev_timeout.delete();
    m_ev_spurious.delete();
    exp_cmd.delete();
    exp_rden.delete();
    exp_wreq.delete();
    exp_wdata.delete();
    enc_plan.delete();
    read_at.delete();
    write_at.delete();
    wreq_seq.delete();
    bus_valid.delete();
    bus_data.delete();
    start_n.delete();
    start_phase.delete();
    head_hole.delete();
    tail_hole.delete();
    drop.delete();
    delay.delete();
    phase_of.delete();
    extra_at.delete();
    extra_phase.delete();
    answer_at.delete();
    answer_timeout.delete();
    answer_data_ok.delete();
    due_of.delete();
    default_phase    = 0;
    m_held           = 1'b0;
    m_resync         = 1'b0;
    m_err_cycle      = 0;
    m_lost_count     = 0;
    m_spurious_count = 0;
    m_paired         = 0;
    m_timed_out      = 0;
    full_seen        = 0;
    stop_cycles      = 0;
    window_next      = 1'b0;
    row_issue        = '0;
    col_issue        = '0;
    window           = 1'b0;
    cke              = 1'b1;
    reset_n          = 1'b1;
    cke_next         = 1'b1;
    reset_n_next     = 1'b1;
    last_read_t      = -1000;
    suppressed       = 0;
    rddata_valid     = '0;
    rddata           = '0;
    enc_valid        = 1'b0;
    enc_beats        = '0;
    repeat (3) begin
      @(negedge clk);
      for (int p = 0; p < NumPhases; p++) begin
        if (dfi_cmd[p] !== spec_deselect(1'b0, 1'b0)) fail("command phase in reset");
      end
      if (rddata_en !== '0 || wrdata_en !== '0 || rd_burst.valid !== 1'b0) fail("enable in reset");
    end
    rst_n          = 1'b1;
    exp_cmd[cyc+1] = {NumPhases{spec_deselect(cke, reset_n)}};
    wish_cur       = '{default: 0};
    engine_on      = 1'b1;
  endtask

  task automatic finish_scenario(int lost, int spurious);
    settle();
    if (m_lost_count != lost || m_spurious_count != spurious) begin
      fail($sformatf(
           "stimulus made %0d lost and %0d spurious bursts, wanted %0d and %0d",
           m_lost_count,
           m_spurious_count,
           lost,
           spurious
           ));
    end
    $display("[cycle %0d] %s: %0d paired, %0d timed out, %0d lost, %0d spurious, errors %0d", cyc,
             scenario, m_paired, m_timed_out, m_lost_count, m_spurious_count, errors);
  endtask

  // Reads in every cycle the path allows, or with random gaps
  task automatic reads(int count, int max_gap);
    wish_t rd;
    int    issued;
    rd     = '{read: 1, write: 0, row: 0};
    issued = 0;
    while (issued < count) begin
      int n_before;
      n_before = next_n;
      step(rd);
      if (next_n != n_before) begin
        issued++;
        if (max_gap > 0) idle_steps($urandom_range(max_gap));
      end
    end
  endtask

  task automatic reads_spaced(int count, int gap);
    wish_t rd;
    int    issued;
    rd     = '{read: 1, write: 0, row: 0};
    issued = 0;
    while (issued < count) begin
      int n_before;
      n_before = next_n;
      step(rd);
      if (next_n != n_before) begin
        issued++;
        idle_steps(gap - 1);
      end
    end
  endtask

  task automatic phase_sweep();
    for (int p = 0; p < NumPhases; p++) begin
      start($sformatf("phase%0d", p), default_cfg());
      default_phase = p;
      reads(48, 0);
      reads(40, 3);
      finish_scenario(0, 0);
    end
  endtask

  task automatic slack_windows();
    cfg_t c;
    c            = default_cfg();
    c.rd_slack   = 3'd3;
    c.rd_timeout = 8'd64;
    start("slack_back_to_back", c);
    // Reads as close as RD_SLACK allows, each group later than the last
    for (int g = 0; g <= 3; g++) begin
      for (int i = 0; i < 10; i++) delay[next_n+i] = g;
      reads(10, 0);
    end
    finish_scenario(0, 0);

    start("slack_spaced", c);
    for (int i = 0; i < 60; i++) begin
      delay[next_n+i]    = $urandom_range(3);
      phase_of[next_n+i] = $urandom_range(3);
    end
    reads_spaced(60, 5);
    finish_scenario(0, 0);
  endtask

  task automatic lost_burst(int slack, int timeout_cycles);
    cfg_t c;
    c            = default_cfg();
    c.rd_slack   = 3'(slack);
    c.rd_timeout = 8'(timeout_cycles);
    start($sformatf("lost_slack%0d_timeout%0d", slack, timeout_cycles), c);
    default_phase   = $urandom_range(3);
    drop[next_n+12] = 1;
    if (slack == 0) reads(40, 0);
    else reads_spaced(30, slack + 1);
    idle_steps(4);
    settle();
    reads(20, 1);
    finish_scenario(1, 0);
  endtask

  // Reads as close as RD_SLACK allows, each burst up to RD_SLACK cycles late:
  // every read gets its own data
  task automatic slack_jitter(int slack);
    cfg_t c;
    c            = default_cfg();
    c.rd_slack   = 3'(slack);
    c.rd_timeout = 8'(16 + slack + 4);
    start($sformatf("slack%0d_jitter", slack), c);
    default_phase = $urandom_range(3);
    for (int i = 0; i < 80; i++) delay[next_n+i] = $urandom_range(slack);
    reads(80, 0);
    finish_scenario(0, 0);
  endtask

  // Read A's burst is lost and read B, as close behind it as RD_SLACK allows,
  // returns its burst on time. B's window opens after A's has closed, so A is
  // found lost first and B's burst is discarded: both time out, and neither
  // gets the other's data.
  task automatic lost_next_on_time(int slack);
    cfg_t c;
    int   first;
    int   lost_at;
    int   next_at;
    c            = default_cfg();
    c.rd_slack   = 3'(slack);
    c.rd_timeout = 8'(16 + slack + 4);
    start($sformatf("lost_next_on_time_slack%0d", slack), c);
    first           = next_n;
    default_phase   = $urandom_range(3);
    drop[first+12]  = 1;
    reads(30, 0);
    settle();
    foreach (read_at[t]) begin
      if (read_at[t] == first + 12) lost_at = t;
      if (read_at[t] == first + 13) next_at = t;
    end
    if (next_at - lost_at != slack + 1) fail("stimulus: the next read is not RD_SLACK + 1 behind");
    reads(10, 0);
    finish_scenario(1, 0);
    if (m_timed_out < 2) fail($sformatf("%0d reads timed out, wanted at least 2", m_timed_out));
  endtask

  // Read A's burst comes RD_SLACK + 1 cycles late, at the due cycle of read B
  // right behind it, whose own burst is lost. A's loss is found in the cycle
  // before, so the burst is discarded and never paired with B.
  task automatic late_into_next(int slack);
    cfg_t c;
    int   first;
    int   next_due;
    c            = default_cfg();
    c.rd_slack   = 3'(slack);
    c.rd_timeout = 8'(16 + slack + 4);
    start($sformatf("late_into_next_slack%0d", slack), c);
    first           = next_n;
    default_phase   = $urandom_range(3);
    delay[first+8]  = slack + 1;
    drop[first+9]   = 1;
    reads(20, 0);
    settle();
    foreach (read_at[t]) if (read_at[t] == first + 9) next_due = t + 1 + int'(c.rd_latency);
    if (!start_n.exists(next_due) || start_n[next_due] != first + 8) begin
      fail("stimulus: the late burst misses the next read's due cycle");
    end
    reads(10, 0);
    finish_scenario(1, 0);
  endtask

  // RD_TIMEOUT below the specification's minimum, so the discard ends while
  // tags are still being answered: reads resume only after the last answer.
  // At 0 there is no discard at all.
  task automatic short_timeout(int timeout_cycles);
    cfg_t c;
    c            = default_cfg();
    c.rd_timeout = 8'(timeout_cycles);
    start($sformatf("timeout_%0d_shorter_than_answers", timeout_cycles), c);
    default_phase   = 1;
    drop[next_n+12] = 1;
    reads(30, 0);
    settle();
    reads(10, 0);
    finish_scenario(1, 0);
  endtask

  task automatic late_burst(int late);
    cfg_t c;
    c          = default_cfg();
    c.rd_slack = 3'd1;
    start($sformatf("late_by_%0d", late), c);
    default_phase   = $urandom_range(3);
    delay[next_n+6] = 1 + late;
    reads_spaced(12, 8);
    settle();
    reads(10, 0);
    finish_scenario(1, 0);
  endtask

  // What the port answered for read n, against the cycle and kind wanted
  task automatic expect_answer(int n, int at, bit timeout);
    if (!answer_at.exists(n)) begin
      fail($sformatf("read %0d never answered", n));
      return;
    end
    if (answer_at[n] != at) begin
      fail($sformatf("read %0d answered in cycle %0d, wanted %0d", n, answer_at[n], at));
    end
    if (answer_timeout[n] != timeout) begin
      fail($sformatf("read %0d answered with timeout %0b, wanted %0b", n, answer_timeout[n],
                     timeout));
    end
    if (!timeout && !answer_data_ok[n]) fail($sformatf("read %0d answered without its data", n));
  endtask

  // Two bursts start in one read's window, its own and a spurious one, in
  // either order. The read is answered with a time-out in the cycle after the
  // second start, RD_SPURIOUS is raised and the reads behind it time out too.
  task automatic two_in_window(int slack, int own_at, int own_phase, int extra, int extra_ph);
    cfg_t c;
    int   victim;
    int   second;
    c            = default_cfg();
    c.rd_slack   = 3'(slack);
    c.rd_timeout = 8'(16 + slack + 4);
    start($sformatf("two_in_window_slack%0d_own%0d.%0d_extra%0d.%0d", slack, own_at, own_phase,
                    extra, extra_ph), c);
    default_phase       = 0;
    victim              = next_n + 3;
    delay[victim]       = own_at;
    phase_of[victim]    = own_phase;
    extra_at[victim]    = extra;
    extra_phase[victim] = extra_ph;
    reads_spaced(8, slack + 3);
    settle();
    reads(10, 0);
    finish_scenario(0, 1);
    second = (own_at > extra) ? own_at : extra;
    expect_answer(victim - 1, due_of[victim-1] + slack + 1, 1'b0);
    expect_answer(victim, due_of[victim] + second + 1, 1'b1);
    expect_answer(victim + 1, due_of[victim] + second + 2, 1'b1);
    if (stop_cycles == 0) fail("reads never stopped");
  endtask

  // A spurious burst starts in the tail cycle of a burst paired in the
  // window's last cycle. The window has closed, so the read keeps its data.
  task automatic extra_past_window(int slack);
    cfg_t c;
    int   victim;
    c            = default_cfg();
    c.rd_slack   = 3'(slack);
    c.rd_timeout = 8'(16 + slack + 4);
    start($sformatf("extra_past_window_slack%0d", slack), c);
    default_phase       = 0;
    victim              = next_n + 3;
    delay[victim]       = slack;
    phase_of[victim]    = 1;
    extra_at[victim]    = slack + 1;
    extra_phase[victim] = 2;
    reads_spaced(8, slack + 4);
    settle();
    reads(10, 0);
    finish_scenario(0, 1);
    expect_answer(victim, due_of[victim] + slack + 2, 1'b0);
  endtask

  // One burst at every cycle of the window and on every phase: the answer
  // carries its data and leaves once the window has closed and the tail has
  // arrived
  task automatic window_offsets(int slack);
    cfg_t c;
    int   first;
    int   k;
    int   p;
    c          = default_cfg();
    c.rd_slack = 3'(slack);
    start($sformatf("window_offsets_slack%0d", slack), c);
    first = next_n;
    for (int i = 0; i < 4 * (slack + 1); i++) begin
      delay[first+i]    = i / 4;
      phase_of[first+i] = i % 4;
    end
    reads_spaced(4 * (slack + 1), 2 * slack + 4);
    finish_scenario(0, 0);
    for (int i = 0; i < 4 * (slack + 1); i++) begin
      int close;
      int tail;
      k     = i / 4;
      p     = i % 4;
      close = due_of[first+i] + slack;
      tail  = due_of[first+i] + k + ((p == 0) ? 0 : 1);
      expect_answer(first + i, ((tail > close) ? tail : close) + 1, 1'b0);
    end
  endtask

  // At RD_SLACK 0 an answer leaves in the cycle after the burst's first
  // beat, or two cycles after it when the burst runs into the next cycle
  task automatic slack0_timing();
    int first;
    for (int p = 0; p < NumPhases; p++) begin
      start($sformatf("slack0_timing_phase%0d", p), default_cfg());
      default_phase = p;
      first         = next_n;
      reads(16, 0);
      reads_spaced(8, 3);
      finish_scenario(0, 0);
      for (int n = first; n < first + 24; n++) begin
        expect_answer(n, due_of[n] + ((p == 0) ? 1 : 2), 1'b0);
      end
    end
  endtask

  task automatic early_burst();
    start("early", default_cfg());
    default_phase   = 1;
    delay[next_n+5] = -1;
    reads_spaced(10, 8);
    settle();
    reads(10, 0);
    finish_scenario(0, 1);
  endtask

  task automatic spurious_bursts();
    start("spurious_idle", default_cfg());
    idle_steps(5);
    send_burst(-1, cyc + 3, $urandom_range(3));
    settle();
    reads(12, 0);
    finish_scenario(0, 1);

    start("spurious_mid_stream", default_cfg());
    default_phase = 0;
    reads_spaced(4, 10);
    // Lands after the third burst, ahead of the fourth read's due cycle
    begin
      int last_pick;
      void'(read_at.last(last_pick));
      send_burst(-2, last_pick + 1 + int'(cfg.rd_latency) - 4, 2);
    end
    reads_spaced(4, 10);
    settle();
    reads(10, 0);
    finish_scenario(0, 1);
  endtask

  // Bursts with a missing phase: the read they pair with is answered with a
  // time-out, and the path resynchronizes as for a spurious burst
  task automatic malformed_bursts();
    int last_pick;
    start("malformed", default_cfg());
    default_phase  = 2;
    drop[next_n+3] = 1;
    reads_spaced(4, 10);
    void'(read_at.last(last_pick));
    send_burst(read_at[last_pick], last_pick + 1 + int'(cfg.rd_latency), 2, 3);
    settle();
    drop[next_n+2] = 1;
    reads_spaced(3, 10);
    void'(read_at.last(last_pick));
    send_burst(read_at[last_pick], last_pick + 1 + int'(cfg.rd_latency), 2, 1);
    settle();
    reads(10, 0);
    finish_scenario(0, 2);
  endtask

  task automatic full_queue();
    cfg_t c;
    c            = default_cfg();
    c.rd_latency = 6'd44;
    c.rden_delay = 5'd30;
    c.rd_timeout = 8'd64;
    start("inflight_full", c);
    default_phase = 3;
    reads(100, 0);
    if (full_seen == 0) fail("32 reads never in flight");
    finish_scenario(0, 0);

    // An error with 32 tags in flight answers every one of them
    start("inflight_full_lost", c);
    default_phase   = 1;
    drop[next_n+10] = 1;
    reads(60, 0);
    finish_scenario(1, 0);
    if (m_timed_out < InflightDepth - 10) fail("too few time-out answers");
  endtask

  task automatic commands_and_writes(int wr_delay);
    cfg_t  c;
    wish_t any;
    c           = default_cfg();
    c.wr_delay  = 5'(wr_delay);
    c.row_phase = 2'(wr_delay % 4);
    c.rd_phase  = 2'((wr_delay + 1) % 4);
    c.wr_phase  = 2'((wr_delay + 2) % 4);
    start($sformatf("commands_wr_delay%0d", wr_delay), c);
    default_phase = 0;
    for (int i = 0; i < 400; i++) begin
      any.read  = $urandom_range(3) == 0;
      any.write = $urandom_range(1) == 0;
      any.row   = $urandom_range(1) == 0;
      if (i % 100 == 60) cke_next = ~cke_next;
      if (i % 150 == 90) reset_n_next = ~reset_n_next;
      step(any);
    end
    settle();

    // A window: deselect on every phase while it lasts
    window_next = 1'b1;
    idle_steps(12);
    window_next = 1'b0;
    any = '{read: 1, write: 1, row: 1};
    repeat (40) step(any);
    finish_scenario(0, 0);
  endtask

  // A window that rises while a write burst is on its way suppresses the
  // burst's enables. The maintenance unit never does this; the gate is a
  // safeguard.
  task automatic window_over_write();
    wish_t wr;
    start("window_over_write", default_cfg());
    wr = '{read: 0, write: 1, row: 0};
    step(wr);
    idle_steps(1);
    window_next = 1'b1;
    idle_steps(10);
    window_next = 1'b0;
    finish_scenario(0, 0);
    if (suppressed != 1) fail($sformatf("%0d bursts suppressed, wanted 1", suppressed));
  endtask

  initial begin
    rst_n = 1'b0;
    cfg   = default_cfg();

    phase_sweep();
    slack_windows();
    lost_burst(0, 64);
    lost_burst(2, 16 + 2 + 4);
    for (int slack = 1; slack <= 3; slack++) begin
      slack_jitter(slack);
      lost_next_on_time(slack);
      late_into_next(slack);
    end
    short_timeout(4);
    short_timeout(0);
    late_burst(1);
    late_burst(4);
    early_burst();
    spurious_bursts();

    // A second start in a read's window
    for (int slack = 1; slack <= 3; slack++) begin
      for (int own_at = 1; own_at <= slack; own_at++) begin
        two_in_window(slack, own_at, $urandom_range(3), 0, 0);
      end
      two_in_window(slack, 0, 0, slack, $urandom_range(3));
      two_in_window(slack, slack - 1, 2, slack, 2);
      extra_past_window(slack);
      window_offsets(slack);
    end
    slack0_timing();
    malformed_bursts();
    full_queue();
    commands_and_writes(3);
    commands_and_writes(4);
    commands_and_writes(9);
    window_over_write();

    // A read picked in the cycle of an error is answered with the others
    if (error_cycle_picks == 0) fail("no read was picked in an error cycle");

    if (errors == 0) $display("TEST tb_cpt_mcs_dfi PASSED");
    else $error("TEST tb_cpt_mcs_dfi FAILED: %0d errors", errors);
    $finish;
  end

endmodule
