// DFI PHY and DDR4 rank model for the scheduler testbench

module cpt_mcs_dfi_phy
  import cpt_mcs_pkg::*;
#(
    parameter int InitResetWait = 100,  // cycles from RESET_n high to CKE high
    parameter int InitCkeWait   = 144   // cycles from CKE high to the first command (tXPR)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  dfi_cmd_t  [NumPhases-1:0]       dfi_cmd_i,
    input  logic      [NumPhases-1:0]       dfi_wrdata_en_i,
    input  dfi_data_t                       dfi_wrdata_i,
    input  logic      [NumPhases-1:0]       dfi_rddata_en_i,
    output logic      [NumPhases-1:0]       dfi_rddata_valid_o,
    output dfi_data_t                       dfi_rddata_o,
    output logic                            dfi_phymstr_req_o,
    output logic      [1:0]                 dfi_phymstr_type_o,
    output logic                            dfi_phymstr_state_sel_o,
    output logic                            dfi_phymstr_cs_state_o,
    input  logic                            dfi_phymstr_ack_i,
    output logic                            dfi_phyupd_req_o,
    output logic      [1:0]                 dfi_phyupd_type_o,
    input  logic                            dfi_phyupd_ack_i
);

  typedef logic [BurstBeats-1:0][BeatW-1:0] burst_t;
  typedef logic [AddrW-1:0] loc_key_t;

  localparam longint Never = -64'sd1_000_000_000;
  localparam int TrainingType = 3;
  localparam int HuntExactTries = 16;

  // ---------------------------------------------------------------------------
  // Configuration, set by the test before traffic
  // ---------------------------------------------------------------------------

  // DRAM timings in DRAM clocks, DDR4-3200
  int cl = 22;
  int cwl = 16;
  int t_rcd = 22;
  int t_rp = 22;
  int t_ras = 52;
  int t_rc = 74;
  int t_ccd_s = 4;
  int t_ccd_l = 8;
  int t_rrd_s = 4;
  int t_rrd_l = 8;
  int t_faw = 34;
  int t_wtr_s = 4;
  int t_wtr_l = 12;
  int t_wr = 24;
  int t_rtp = 12;
  int t_rfc = 560;
  int t_refi = 12_480;
  int t_mrd = 8;
  int t_mod = 24;
  int t_zqcs = 128;
  int t_zqcl = 512;

  // DFI timing in controller cycles
  int wr_delay = 4;
  int rden_delay = 14;
  int rd_latency = 16;
  int rd_slack = 0;
  int rd_phase_offset = 0;  // phase of each returned burst's first beats
  bit rd_jitter = 0;  // return each burst 0 to rd_slack cycles late, in order

  // Address map for the host-address helpers
  bit map_stream = 0;
  bit map_hash = 0;
  bit rows_128k = 1;

  // Checks
  bit check_encoding = 1;  // unused address bits high, bg and ba zero where unused, odt low
  bit check_init = 1;  // power-up order and waits
  bit check_write_ecc = 0;  // every written burst clean or poisoned (no injection)
  bit check_refresh = 1;  // refresh credit, from the first REF after the initialization ZQCL
  bit ref_expected = 0;  // ... or from now on without waiting for that REF
  bit check_refresh_gap = 0;  // also no more than 9 tREFI between two REFs
  bit idle_data_random = 1;  // random read data on phases without valid
  bit demote_errors = 0;  // violations become notes (the model's own self-test)
  bit log_bursts = 0;  // keep each stored write burst in burst_log for the bench

  // PHY side of the windows
  int grant_bound = 20_000;  // cycles a request stays up without acknowledge
  int phy_cmd_phase = 0;  // phase of the PHY's own commands inside a window
  bit refresh_in_training = 1;  // refresh at the grant and every phy_ref_period cycles
  int phy_ref_period = 3_120;
  int phyupd_kind = 0;
  bit probe_on_ack = 0;  // ACT on phy_cmd_phase of each PHY-master acknowledge cycle

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------

  int n_act = 0;
  int n_rd = 0;
  int n_wr = 0;
  int n_ref = 0;
  int n_pre = 0;
  int n_prea = 0;
  int n_mrs = 0;
  int n_zqcs = 0;
  int n_zqcl = 0;
  int n_nop = 0;
  int n_phy_ref = 0;
  int n_violations = 0;
  int n_refresh_errors = 0;  // nine owed, or a gap past nine tREFI
  int n_phymstr_windows = 0;
  int n_phyupd_windows = 0;
  int n_grant_skips = 0;
  int n_dropped = 0;
  int n_delayed = 0;
  int n_spurious = 0;
  int n_collisions = 0;
  int n_flips = 0;
  int n_wr_clean = 0;
  int n_wr_poisoned = 0;
  int n_wr_other = 0;
  longint data_busy_cycles = 0;
  longint wr_busy_cycles = 0;
  longint rd_busy_cycles = 0;
  longint max_ref_gap = 0;  // DRAM clocks between refreshes while expected
  string last_rule = "";
  string demoted_rules[$];  // rules of demoted violations, oldest first

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  longint cyc = 0;  // the cycle now running
  event sampled;  // a cycle has been checked and the next one's outputs driven

  // Bank table and command history, in DRAM clocks
  bit bank_open[NumBanks];
  row_t bank_row[NumBanks];
  longint act_bank[NumBanks];
  longint pre_bank[NumBanks];
  longint rd_bank[NumBanks];
  longint wr_bank[NumBanks];
  longint act_group[NumBankGroups];
  longint rd_group[NumBankGroups];
  longint wr_group[NumBankGroups];
  longint act_any;
  longint rd_any;
  longint wr_any;
  longint ref_any;
  longint mrs_any;
  longint zqcs_any;
  longint zqcl_any;
  longint faw_window[$];

  // Power-up
  logic level_reset_n = 1'b0;
  logic level_cke = 1'b0;
  longint reset_n_rise = Never;
  longint cke_rise = Never;
  bit cke_risen = 0;
  bit mode_seen[8];
  logic [13:0] mode_reg[8];
  bit zq_init_done = 0;
  bit ref_started = 0;
  longint ref_anchor = Never;  // start of the checked span or the last REF in it
  longint ref_next_tick = Never;
  int ref_tick_period = 0;
  int ref_balance = 0;  // refreshes issued minus tREFI ticks, -8 to 8

  // Storage, one burst per bank, row and burst column
  burst_t mem[loc_key_t];
  bit mem_written[loc_key_t];

  typedef struct {
    loc_key_t key;
    burst_t   beats;
  } burst_rec_t;
  burst_rec_t burst_log[$];

  // Data path
  typedef struct {
    loc_key_t key;
    longint   issue;
  } write_due_t;
  write_due_t wr_due[longint];
  int rden_due[longint];
  logic [PhaseDataW-1:0] rd_slot[longint];  // by DRAM clock (4 x cycle + phase)
  longint last_arrival = Never;

  // Faults
  int drop_reads = 0;
  int delay_reads[$];
  int spurious_pending = 0;

  // Bursts placed by hand inside the next RD's window, as DRAM clocks from
  // phase 0 of its due cycle
  typedef struct {
    longint   issue;
    loc_key_t key;
    longint   due;
    int       own_offset;  // below 0: no own burst
    int       decoy_offset;  // below 0: no decoy burst
    loc_key_t decoy_key;
  } window_fault_t;

  bit window_armed = 0;
  window_fault_t window_plan;
  window_fault_t window_faults[$];

  // Victim hunt
  typedef struct {
    longint   issue;
    loc_key_t key;
    longint   next_issue;
    loc_key_t next_key;
    int       closest;  // closest spacing of two RDs seen so far
    int       delay;  // 0: burst lost
    longint   arrival;  // of a late burst
  } victim_t;

  victim_t victims[$];
  int hunt_left = 0;
  int hunt_delay = 0;
  int hunt_tries = 0;
  int n_hunt_skips = 0;  // late victims given up, their late cycle taken
  int rd_gap_min = 0;  // 0 until two RDs were seen
  longint rd_last = Never;
  bit held = 0;
  bit held_struck = 0;
  loc_key_t held_key;
  longint held_issue;
  burst_t held_beats;
  loc_key_t held_next_key;
  longint held_next_issue;

  // Windows and reset
  int rst_edges = 0;
  bit active_q = 0;
  logic phymstr_req_q = 1'b0;
  logic phymstr_ack_q = 1'b0;
  logic phyupd_req_q = 1'b0;
  logic phyupd_ack_q = 1'b0;
  bit stale_phymstr = 0;
  bit stale_phyupd = 0;
  bit phy_ref_pending = 0;
  longint phy_ref_last = Never;
  bit phymstr_granted = 0;  // outcome of the last wait for a grant
  bit phyupd_granted = 0;

  // PHY probe
  int probe_bank = 0;
  longint probe_act = Never;
  int n_probes = 0;

  // ECC columns of the data bits, check bit k has column 1 << k
  localparam logic [7:0] CheckColumn[BeatDataW] = '{
      8'h07, 8'h0B, 8'h13, 8'h83, 8'h0D, 8'h15, 8'h25, 8'h45,
      8'h89, 8'h51, 8'hA1, 8'hC1, 8'h0E, 8'h16, 8'h26, 8'h2A,
      8'h4A, 8'h32, 8'hA2, 8'hC2, 8'h1C, 8'h34, 8'h64, 8'hC4,
      8'h38, 8'h58, 8'h98, 8'h68, 8'hC8, 8'hB0, 8'hD0, 8'hE0
  };

  initial begin
    dfi_rddata_valid_o      = '0;
    dfi_rddata_o            = '0;
    dfi_phymstr_req_o       = 1'b0;
    dfi_phymstr_type_o      = '0;
    dfi_phymstr_state_sel_o = 1'b0;
    dfi_phymstr_cs_state_o  = 1'b1;
    dfi_phyupd_req_o        = 1'b0;
    dfi_phyupd_type_o       = '0;
    dram_reset();
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic void violation(string rule, string detail);
    n_violations++;
    last_rule = rule;
    if (demote_errors) begin
      demoted_rules.push_back(rule);
      $display("%t %m: expected violation %s: %s", $time, rule, detail);
    end else begin
      $error("%s: %s", rule, detail);
    end
  endfunction

  function automatic string clock_text(longint clock);
    return $sformatf("clock %0d (cycle %0d phase %0d)", clock, clock / 4, clock % 4);
  endfunction

  // The command at now must be at least clocks after the one at since
  function automatic void need(string rule, string what, longint now, longint since,
                               longint clocks, string since_what);
    if (since == Never) return;
    if (now - since < clocks) begin
      violation(rule, $sformatf("%s at %s is %0d clocks after %s at clock %0d, %0d needed", what,
                                clock_text(now), now - since, since_what, since, clocks));
    end
  endfunction

  function automatic string cmd_name(cmd_e cmd);
    case (cmd)
      CmdAct:  return "ACT";
      CmdPre:  return "PRE";
      CmdPrea: return "PREA";
      CmdRef:  return "REF";
      CmdMrs:  return "MRS";
      CmdZqcs: return "ZQCS";
      CmdZqcl: return "ZQCL";
      CmdRd:   return "RD";
      CmdWr:   return "WR";
      default: return "NOP";
    endcase
  endfunction

  function automatic logic [CheckW-1:0] check_byte(logic [BeatDataW-1:0] data);
    logic [CheckW-1:0] check = '0;
    for (int bit_index = 0; bit_index < BeatDataW; bit_index++) begin
      if (data[bit_index]) check ^= CheckColumn[bit_index];
    end
    return check;
  endfunction

  function automatic bit all_closed();
    foreach (bank_open[bank]) if (bank_open[bank]) return 0;
    return 1;
  endfunction

  function automatic string open_banks();
    string text = "";
    foreach (bank_open[bank]) begin
      if (bank_open[bank]) text = {text, $sformatf(" %0d(row 0x%05h)", bank, bank_row[bank])};
    end
    return text;
  endfunction

  function automatic longint latest_precharge();
    longint latest = Never;
    foreach (pre_bank[bank]) if (pre_bank[bank] > latest) latest = pre_bank[bank];
    return latest;
  endfunction

  // ---------------------------------------------------------------------------
  // Address map
  // ---------------------------------------------------------------------------

  function automatic dram_addr_t map_addr(addr_t addr);
    dram_addr_t loc;
    logic [1:0] group;
    logic [1:0] bank;
    loc.row = addr[27:11];
    if (map_stream) begin
      group   = addr[1:0];
      bank    = addr[10:9];
      loc.col = addr[8:2];
    end else begin
      group   = addr[10:9];
      bank    = addr[8:7];
      loc.col = addr[6:0];
    end
    if (map_hash) begin
      group ^= loc.row[1:0];
      bank  ^= loc.row[3:2];
    end
    loc.bank = {group, bank};
    return loc;
  endfunction

  function automatic addr_t unmap_addr(dram_addr_t loc);
    addr_t addr;
    logic [1:0] group = loc.bank[3:2];
    logic [1:0] bank = loc.bank[1:0];
    if (map_hash) begin
      group ^= loc.row[1:0];
      bank  ^= loc.row[3:2];
    end
    addr[27:11] = loc.row;
    if (map_stream) {addr[10:9], addr[8:2], addr[1:0]} = {bank, loc.col, group};
    else {addr[10:9], addr[8:7], addr[6:0]} = {group, bank, loc.col};
    return addr;
  endfunction

  function automatic void set_map(bit stream, bit hash, bit rows);
    map_stream = stream;
    map_hash   = hash;
    rows_128k  = rows;
  endfunction

  function automatic loc_key_t host_key(addr_t addr);
    if (!rows_128k && addr[AddrW-1])
      $error("host address 0x%07h is beyond the 64K-row capacity", addr);
    return loc_key_t'(map_addr(addr));
  endfunction

  // ---------------------------------------------------------------------------
  // Fault and storage tasks
  // ---------------------------------------------------------------------------

  // XOR bits into one stored beat of a host burst address
  function automatic void flip(addr_t addr, int beat, logic [BeatW-1:0] bits);
    loc_key_t key = host_key(addr);
    if (!mem.exists(key)) begin
      mem[key] = '0;
      mem_written[key] = 0;
    end
    mem[key][beat] ^= bits;
    n_flips++;
  endfunction

  // Stored beats of a host burst address; zeros and written = 0 if never written
  function automatic void peek(addr_t addr, output logic [BurstBeats-1:0][BeatW-1:0] beats,
                               output bit written);
    loc_key_t key = host_key(addr);
    beats   = mem.exists(key) ? mem[key] : '0;
    written = mem_written.exists(key) ? mem_written[key] : 0;
  endfunction

  // Store beats at a host burst address, as if written
  function automatic void poke(addr_t addr, logic [BurstBeats-1:0][BeatW-1:0] beats);
    loc_key_t key = host_key(addr);
    mem[key] = beats;
    mem_written[key] = 1;
  endfunction

  // Encode 256 data bits into eight beats with their check bytes
  function automatic burst_t encode(data_t data);
    burst_t beats;
    for (int beat = 0; beat < BurstBeats; beat++) begin
      beats[beat] = {check_byte(data[beat*BeatDataW+:BeatDataW]), data[beat*BeatDataW+:BeatDataW]};
    end
    return beats;
  endfunction

  // The next read command gets no burst
  function automatic void drop_next_read();
    drop_reads++;
  endfunction

  // The next read command's burst comes this many cycles late
  function automatic void delay_next_read(int cycles);
    delay_reads.push_back(cycles);
  endfunction

  // A burst no read asked for, on the next free slot
  function automatic void spurious_burst();
    spurious_pending++;
  endfunction

  // The next RD gets its own burst from phase own_phase of cycle due +
  // own_cycle, and the burst stored at decoy from phase decoy_phase of
  // cycle due + decoy_cycle. A negative cycle leaves that burst out.
  function automatic void window_next_read(int own_cycle, int own_phase, addr_t decoy,
                                           int decoy_cycle, int decoy_phase);
    window_armed = 1;
    window_plan.own_offset = own_cycle < 0 ? -1 : 4 * own_cycle + own_phase;
    window_plan.decoy_offset = decoy_cycle < 0 ? -1 : 4 * decoy_cycle + decoy_phase;
    window_plan.decoy_key = host_key(decoy);
  endfunction

  function automatic void clear_stats();
    {n_act, n_rd, n_wr, n_ref, n_pre, n_prea, n_mrs, n_zqcs, n_zqcl, n_nop, n_phy_ref} = '0;
    {n_phymstr_windows, n_phyupd_windows, n_grant_skips} = '0;
    {n_dropped, n_delayed, n_spurious, n_collisions, n_flips} = '0;
    {n_wr_clean, n_wr_poisoned, n_wr_other} = '0;
    data_busy_cycles = 0;
    wr_busy_cycles = 0;
    rd_busy_cycles = 0;
    max_ref_gap = 0;
  endfunction

  function automatic void report();
    $display("%m: ACT %0d RD %0d WR %0d PRE %0d PREA %0d REF %0d (PHY %0d) MRS %0d ZQ %0d/%0d",
             n_act, n_rd, n_wr, n_pre, n_prea, n_ref, n_phy_ref, n_mrs, n_zqcs, n_zqcl);
    $display("%m: data busy %0d cycles (write %0d, read %0d), windows %0d/%0d, violations %0d",
             data_busy_cycles, wr_busy_cycles, rd_busy_cycles, n_phymstr_windows,
             n_phyupd_windows, n_violations);
  endfunction

  // ---------------------------------------------------------------------------
  // DDR4 rank
  // ---------------------------------------------------------------------------

  function automatic void dram_reset();
    foreach (bank_open[bank]) begin
      bank_open[bank] = 0;
      bank_row[bank]  = '0;
      act_bank[bank]  = Never;
      pre_bank[bank]  = Never;
      rd_bank[bank]   = Never;
      wr_bank[bank]   = Never;
    end
    foreach (act_group[group]) begin
      act_group[group] = Never;
      rd_group[group]  = Never;
      wr_group[group]  = Never;
    end
    {act_any, rd_any, wr_any, ref_any, mrs_any, zqcs_any, zqcl_any} = {7{Never}};
    faw_window.delete();
    foreach (mode_seen[index]) mode_seen[index] = 0;
    zq_init_done = 0;
    ref_started  = 0;
    ref_anchor   = Never;
    cke_risen    = 0;
    cke_rise     = Never;
    reset_n_rise = Never;
  endfunction

  // RESET_n and CKE levels of one phase
  function automatic void track_power(dfi_cmd_t phase_cmd, int phase, longint clock, bit active);
    // A reset held from time zero acts only at the first clock edge, so the
    // levels of that edge are taken without a judgement
    if (cyc == 0) begin
      level_reset_n = phase_cmd.reset_n;
      level_cke     = phase_cmd.cke;
      return;
    end
    if ($isunknown({phase_cmd.cke, phase_cmd.reset_n})) begin
      if (active) violation("power", $sformatf("cke or reset_n unknown at %s", clock_text(clock)));
      return;
    end
    if (active && check_encoding && phase > 0 &&
        {phase_cmd.cke, phase_cmd.reset_n} != {dfi_cmd_i[0].cke, dfi_cmd_i[0].reset_n}) begin
      violation("encoding", $sformatf("cke or reset_n differ between phases at %s",
                                      clock_text(clock)));
    end
    if (phase_cmd.reset_n != level_reset_n) begin
      level_reset_n = phase_cmd.reset_n;
      if (!phase_cmd.reset_n) dram_reset();
      else reset_n_rise = clock;
    end
    if (phase_cmd.cke != level_cke) begin
      level_cke = phase_cmd.cke;
      if (phase_cmd.cke && !phase_cmd.reset_n) begin
        violation("power-up", $sformatf("CKE rose at %s while RESET_n is low", clock_text(clock)));
      end else if (phase_cmd.cke && !cke_risen) begin
        cke_risen = 1;
        cke_rise  = clock;
        if (check_init)
          need("power-up", "CKE rise", clock, reset_n_rise, 4 * InitResetWait, "RESET_n rise");
      end
    end
  endfunction

  // Rules every command shares: power-up, tRFC, tMOD or tMRD, tZQ
  function automatic void check_common(cmd_e cmd, string what, longint clock);
    if (check_init) need("power-up tXPR", what, clock, cke_rise, 4 * InitCkeWait, "CKE rise");
    if (check_init && !zq_init_done && cmd inside {CmdAct, CmdRd, CmdWr, CmdRef, CmdZqcs}) begin
      violation("power-up", $sformatf("%s at %s comes before the initialization ZQCL", what,
                                      clock_text(clock)));
    end
    need("tRFC", what, clock, ref_any, t_rfc, "REF");
    need("tZQCS", what, clock, zqcs_any, t_zqcs, "ZQCS");
    need("tZQCL", what, clock, zqcl_any, t_zqcl, "ZQCL");
    if (cmd == CmdMrs) need("tMRD", what, clock, mrs_any, t_mrd, "MRS");
    else need("tMOD", what, clock, mrs_any, t_mod, "MRS");
  endfunction

  // Precharge of one bank, as PRE or as part of PREA
  function automatic void precharge_bank(int bank, string what, longint clock);
    if (!bank_open[bank]) return;
    need("tRAS", what, clock, act_bank[bank], t_ras, $sformatf("ACT bank %0d", bank));
    need("tRTP", what, clock, rd_bank[bank], t_rtp, $sformatf("RD bank %0d", bank));
    need("tWR", what, clock, wr_bank[bank], cwl + 4 + t_wr, $sformatf("WR bank %0d", bank));
    bank_open[bank] = 0;
    pre_bank[bank]  = clock;
  endfunction

  function automatic void need_all_closed(string what, longint clock);
    if (!all_closed()) begin
      violation("bank state", $sformatf("%s at %s with banks open:%s", what, clock_text(clock),
                                        open_banks()));
    end
    need("tRP", what, clock, latest_precharge(), t_rp, "the last precharge");
  endfunction

  // Check one command against the bank table and the timings, then apply it
  function automatic void rank_command(cmd_e cmd, int bank, row_t row, logic [13:0] value,
                                       longint clock, bit from_phy);
    int group = bank / BanksPerGroup;
    string what;
    if (cmd inside {CmdAct, CmdRd, CmdWr, CmdPre})
      what = $sformatf("%s bank %0d (bg %0d ba %0d)", cmd_name(cmd), bank, group, bank % 4);
    else if (cmd == CmdMrs) what = $sformatf("MRS MR%0d", bank);
    else what = cmd_name(cmd);
    if (from_phy) what = {"PHY ", what};

    check_common(cmd, what, clock);
    case (cmd)
      CmdAct: begin
        if (bank_open[bank]) begin
          violation("bank state", $sformatf("%s at %s: bank already open on row 0x%05h", what,
                                            clock_text(clock), bank_row[bank]));
        end
        need("tRP", what, clock, pre_bank[bank], t_rp, $sformatf("PRE bank %0d", bank));
        need("tRC", what, clock, act_bank[bank], t_rc, $sformatf("ACT bank %0d", bank));
        need("tRRD_L", what, clock, act_group[group], t_rrd_l, "ACT in the same bank group");
        need("tRRD_S", what, clock, act_any, t_rrd_s, "the last ACT");
        if (faw_window.size() == 4)
          need("tFAW", what, clock, faw_window[0], t_faw, "the fourth ACT back");
        faw_window.push_back(clock);
        if (faw_window.size() > 4) void'(faw_window.pop_front());
        bank_open[bank]  = 1;
        bank_row[bank]   = row;
        act_bank[bank]   = clock;
        act_group[group] = clock;
        act_any          = clock;
        n_act++;
      end
      CmdRd: begin
        if (!bank_open[bank])
          violation("bank state", $sformatf("%s at %s: bank closed", what, clock_text(clock)));
        need("tRCD", what, clock, act_bank[bank], t_rcd, $sformatf("ACT bank %0d", bank));
        need("tCCD_L", what, clock, rd_group[group], t_ccd_l, "RD in the same bank group");
        need("tCCD_S", what, clock, rd_any, t_ccd_s, "the last RD");
        need("tWTR_L", what, clock, wr_group[group], cwl + 4 + t_wtr_l,
             "WR in the same bank group");
        need("tWTR_S", what, clock, wr_any, cwl + 4 + t_wtr_s, "the last WR");
        rd_bank[bank]   = clock;
        rd_group[group] = clock;
        rd_any          = clock;
        n_rd++;
      end
      CmdWr: begin
        if (!bank_open[bank])
          violation("bank state", $sformatf("%s at %s: bank closed", what, clock_text(clock)));
        need("tRCD", what, clock, act_bank[bank], t_rcd, $sformatf("ACT bank %0d", bank));
        need("tCCD_L", what, clock, wr_group[group], t_ccd_l, "WR in the same bank group");
        need("tCCD_S", what, clock, wr_any, t_ccd_s, "the last WR");
        need("tRTW", what, clock, rd_any, cl + 4 - cwl + 2, "the last RD");
        wr_bank[bank]   = clock;
        wr_group[group] = clock;
        wr_any          = clock;
        n_wr++;
      end
      CmdPre: begin
        precharge_bank(bank, what, clock);
        n_pre++;
      end
      CmdPrea: begin
        foreach (bank_open[index]) precharge_bank(index, what, clock);
        n_prea++;
      end
      CmdRef: begin
        need_all_closed(what, clock);
        if (ref_anchor != Never && clock - ref_anchor > max_ref_gap)
          max_ref_gap = clock - ref_anchor;
        if (ref_anchor != Never) ref_anchor = clock;
        if (ref_next_tick != Never && ref_balance < 8) ref_balance++;
        if (zq_init_done && !from_phy) ref_started = 1;
        ref_any = clock;
        if (from_phy) n_phy_ref++;
        else n_ref++;
      end
      CmdMrs: begin
        need_all_closed(what, clock);
        mode_seen[bank] = 1;
        mode_reg[bank]  = value;
        mrs_any         = clock;
        n_mrs++;
      end
      CmdZqcs, CmdZqcl: begin
        need_all_closed(what, clock);
        if (cmd == CmdZqcl && check_init && !zq_init_done) begin
          for (int index = 0; index < 7; index++) begin
            if (!mode_seen[index])
              violation("power-up", $sformatf("initialization ZQCL at %s before MRS of MR%0d",
                                              clock_text(clock), index));
          end
        end
        if (cmd == CmdZqcl) begin
          zq_init_done = 1;
          zqcl_any = clock;
          n_zqcl++;
        end else begin
          zqcs_any = clock;
          n_zqcs++;
        end
      end
      default: ;
    endcase
  endfunction

  // Fields of a command phase that the command table fixes
  function automatic void check_fields(cmd_e cmd, dfi_cmd_t phase_cmd, longint clock);
    logic [DfiAddrW-1:0] address = phase_cmd.address;
    bit no_bank = phase_cmd.bg == '0 && phase_cmd.ba == '0;
    bit fields_ok;
    case (cmd)
      CmdAct: fields_ok = address[17];
      CmdRd, CmdWr:
      fields_ok = address[17] && address[13] && address[AddrBcN] && address[11] &&
          !address[AddrAp] && address[2:0] == '0;
      CmdPre: fields_ok = address[17] && &address[13:11] && &address[9:0];
      CmdPrea: fields_ok = address[17] && &address[13:11] && &address[9:0] && no_bank;
      CmdRef: fields_ok = address[17] && &address[13:0] && no_bank;
      CmdMrs:
      fields_ok = !address[17] && !phase_cmd.bg[1] && {phase_cmd.bg[0], phase_cmd.ba} != 3'd7;
      CmdZqcs, CmdZqcl: fields_ok = address[17] && &address[13:11] && &address[9:0] && no_bank;
      default: fields_ok = 1;
    endcase
    if (!fields_ok) begin
      violation("encoding", $sformatf(
                "%s at %s: address 0x%05h bg %0d ba %0d does not follow the command table",
                cmd_name(cmd), clock_text(clock), address, phase_cmd.bg, phase_cmd.ba));
    end
    if (phase_cmd.odt) violation("encoding", $sformatf("odt high at %s", clock_text(clock)));
  endfunction

  // ---------------------------------------------------------------------------
  // DFI data path
  // ---------------------------------------------------------------------------

  function automatic void put_burst(longint arrival, burst_t beats);
    put_beats(4 * arrival + rd_phase_offset, beats);
  endfunction

  function automatic void put_beats(longint first, burst_t beats);
    if (first < 4 * (cyc + 1)) begin
      $error("read burst from %s cannot be driven after cycle %0d (rd_latency %0d)",
             clock_text(first), cyc, rd_latency);
      return;
    end
    for (int slot = 0; slot < NumPhases; slot++) begin
      if (rd_slot.exists(first + slot)) begin
        n_collisions++;
        $warning("read bursts collide at %s, the later burst wins", clock_text(first + slot));
      end
      rd_slot[first+slot] = {beats[2*slot+1], beats[2*slot]};
    end
  endfunction

  function automatic void schedule_read(loc_key_t key);
    burst_t beats = mem.exists(key) ? mem[key] : '0;
    longint arrival = cyc + rd_latency;
    if (hunt_read(key, beats)) return;
    if (window_armed) begin
      place_window(key, beats);
      return;
    end
    if (drop_reads > 0) begin
      drop_reads--;
      n_dropped++;
      return;
    end
    if (delay_reads.size() > 0) begin
      arrival += delay_reads.pop_front();
      n_delayed++;
    end else if (rd_jitter && rd_slack > 0) begin
      arrival += $urandom_range(rd_slack);
      if (arrival <= last_arrival) arrival = last_arrival + 1;
      last_arrival = arrival;
    end
    put_burst(arrival, beats);
  endfunction

  function automatic void place_window(loc_key_t key, burst_t beats);
    window_fault_t fault = window_plan;
    longint        base;
    window_armed = 0;
    fault.issue = cyc;
    fault.key = key;
    fault.due = cyc + rd_latency;
    base = 4 * fault.due;
    if (fault.decoy_offset >= 0) begin
      put_beats(base + fault.decoy_offset, mem.exists(fault.decoy_key) ? mem[fault.decoy_key] : '0);
      n_spurious++;
    end
    if (fault.own_offset >= 0) put_beats(base + fault.own_offset, beats);
    else n_dropped++;
    window_faults.push_back(fault);
  endfunction

  function automatic void schedule_spurious();
    longint arrival = cyc + 1;
    burst_t beats;
    for (int beat = 0; beat < BurstBeats; beat++) begin
      beats[beat][BeatDataW-1:0] = 32'hA5A5_0000 | beat;
      beats[beat][BeatW-1:BeatDataW] = check_byte(beats[beat][BeatDataW-1:0]);
    end
    forever begin
      longint first;
      first = 4 * arrival + rd_phase_offset;
      if (!rd_slot.exists(first) && !rd_slot.exists(first + 1) && !rd_slot.exists(first + 2) &&
          !rd_slot.exists(first + 3))
        break;
      arrival++;
    end
    put_burst(arrival, beats);
    n_spurious++;
  endfunction

  // ---------------------------------------------------------------------------
  // Victim hunt
  // ---------------------------------------------------------------------------

  // Take the next victims from the RDs the block issues: the first RD whose
  // next RD follows within rd_slack cycles, or within the closest spacing
  // seen when the block never issues two that close. delay 0 loses the
  // victim's burst, otherwise it comes that many cycles late or later.
  function automatic void hunt_reads(int count, int delay);
    if (delay > rd_latency - 1)
      $error("a burst can be held back at most rd_latency - 1 = %0d cycles, not %0d", rd_latency - 1,
             delay);
    hunt_left  = count;
    hunt_delay = delay;
    hunt_tries = 0;
  endfunction

  function automatic int hunt_limit();
    return rd_gap_min > rd_slack ? rd_gap_min : rd_slack;
  endfunction

  function automatic string key_text(loc_key_t key);
    dram_addr_t loc = dram_addr_t'(key);
    return $sformatf("bank %0d row 0x%05h column %0d (address 0x%07h)", loc.bank, loc.row, loc.col,
                     unmap_addr(loc));
  endfunction

  function automatic bit slot_free(longint arrival);
    longint first = 4 * arrival + rd_phase_offset;
    return !rd_slot.exists(first) && !rd_slot.exists(first + 1) && !rd_slot.exists(first + 2) &&
        !rd_slot.exists(first + 3);
  endfunction

  // Every RD passes here. While hunting, its burst is held until the next
  // RD shows whether it is a victim; 1 when the burst was taken.
  function automatic bit hunt_read(loc_key_t key, burst_t beats);
    if (rd_last != Never && (rd_gap_min == 0 || cyc - rd_last < rd_gap_min))
      rd_gap_min = int'(cyc - rd_last);
    rd_last = cyc;
    if (held && !held_struck) begin
      if (cyc - held_issue > hunt_limit()) begin
        held = 0;
        put_burst(held_issue + rd_latency, held_beats);
      end else begin
        held_struck     = 1;
        held_next_key   = key;
        held_next_issue = cyc;
        if (hunt_delay == 0) strike(0);
        return 0;
      end
    end
    if (held || hunt_left == 0) return 0;
    held        = 1;
    held_struck = 0;
    held_key    = key;
    held_issue  = cyc;
    held_beats  = beats;
    return 1;
  endfunction

  function automatic void strike(int delay);
    victim_t victim;
    victim.issue      = held_issue;
    victim.key        = held_key;
    victim.next_issue = held_next_issue;
    victim.next_key   = held_next_key;
    victim.closest    = rd_gap_min;
    victim.delay      = delay;
    victim.arrival    = delay > 0 ? held_issue + rd_latency + delay : Never;
    victims.push_back(victim);
    if (delay > 0) put_burst(victim.arrival, held_beats);
    held = 0;
    hunt_left--;
    $display("%m: victim %0d is the RD in cycle %0d to %s, next RD %0d cycles later to %s (closest spacing seen %0d, rd_slack %0d); its burst is %s",
             victims.size() - 1, held_issue, key_text(held_key), held_next_issue - held_issue,
             key_text(held_next_key), rd_gap_min, rd_slack,
             delay > 0 ? $sformatf("%0d cycles late (%0d asked), in cycle %0d", delay, hunt_delay,
                                   victim.arrival) : "lost");
  endfunction

  // After the cycle's commands: let a held burst go once no RD can follow
  // close enough. A late burst is placed once every burst due with it is
  // known, since two bursts cannot share a cycle. Victims whose late cycle is
  // taken are given up for a while, so that a burst late by exactly the delay
  // asked for is found where the block leaves gaps, and after that the burst
  // goes in the first free cycle before it would have to go out on time.
  function automatic void hunt_step(bit active);
    longint late;
    bit     give_up;
    if (!active) begin
      held = 0;
      rd_last = Never;
      return;
    end
    if (!held) return;
    late = cyc - held_issue;
    if (!held_struck) begin
      give_up = late >= hunt_limit() || late >= rd_latency - 1;
    end else if (late < hunt_delay) begin
      give_up = 0;
    end else if (slot_free(held_issue + rd_latency + late)) begin
      strike(int'(late));
      give_up = 0;
    end else begin
      give_up = late >= rd_latency - 1 || hunt_tries < HuntExactTries;
      if (give_up) begin
        hunt_tries++;
        n_hunt_skips++;
      end
    end
    if (give_up) begin
      held = 0;
      put_burst(held_issue + rd_latency, held_beats);
    end
  endfunction

  function automatic void classify_write(burst_t beats, longint issue);
    int clean = 0;
    int poisoned = 0;
    for (int beat = 0; beat < BurstBeats; beat++) begin
      logic [CheckW-1:0] syndrome;
      syndrome = beats[beat][BeatW-1:BeatDataW] ^ check_byte(beats[beat][BeatDataW-1:0]);
      if (syndrome == '0) clean++;
      else if (syndrome == PoisonCheck) poisoned++;
    end
    if (clean == BurstBeats) n_wr_clean++;
    else if (poisoned == BurstBeats) n_wr_poisoned++;
    else begin
      n_wr_other++;
      if (check_write_ecc) begin
        violation("write ECC", $sformatf(
                  "burst of the WR in cycle %0d has %0d clean and %0d poisoned beats of eight",
                  issue, clean, poisoned));
      end
    end
  endfunction

  function automatic void check_write_data();
    bit due = wr_due.exists(cyc);
    if ($isunknown(dfi_wrdata_en_i)) begin
      violation("write data", $sformatf("enable unknown in cycle %0d", cyc));
    end else if (dfi_wrdata_en_i != '0) begin
      wr_busy_cycles++;
      if (!due) begin
        violation("write data", $sformatf(
                  "enable 0b%04b in cycle %0d with no WR in cycle %0d (wr_delay %0d)",
                  dfi_wrdata_en_i, cyc, cyc - wr_delay, wr_delay));
      end else if (dfi_wrdata_en_i != '1) begin
        violation("write data", $sformatf("enable 0b%04b in cycle %0d, all four phases needed",
                                          dfi_wrdata_en_i, cyc));
      end
    end else if (due) begin
      violation("write data", $sformatf("no enable in cycle %0d for the WR in cycle %0d", cyc,
                                        wr_due[cyc].issue));
    end
    if (due && dfi_wrdata_en_i === '1) begin
      burst_t beats;
      for (int phase = 0; phase < NumPhases; phase++) begin
        beats[2*phase]   = dfi_wrdata_i[phase][BeatW-1:0];
        beats[2*phase+1] = dfi_wrdata_i[phase][2*BeatW-1:BeatW];
      end
      if ($isunknown(beats))
        violation("write data", $sformatf("unknown bits in the burst of cycle %0d", cyc));
      mem[wr_due[cyc].key] = beats;
      mem_written[wr_due[cyc].key] = 1;
      if (log_bursts) burst_log.push_back('{key: wr_due[cyc].key, beats: beats});
      classify_write(beats, wr_due[cyc].issue);
    end
    if (due) wr_due.delete(cyc);
  endfunction

  function automatic void check_read_enable();
    int due = rden_due.exists(cyc) ? rden_due[cyc] : 0;
    if ($isunknown(dfi_rddata_en_i)) begin
      violation("read enable", $sformatf("unknown in cycle %0d", cyc));
    end else if (dfi_rddata_en_i != '0) begin
      if (due == 0) begin
        violation("read enable", $sformatf(
                  "0b%04b in cycle %0d with no RD in cycle %0d (rden_delay %0d)", dfi_rddata_en_i,
                  cyc, cyc - rden_delay, rden_delay));
      end else if (dfi_rddata_en_i != '1) begin
        violation("read enable", $sformatf("0b%04b in cycle %0d, all four phases needed",
                                           dfi_rddata_en_i, cyc));
      end
    end else if (due > 0) begin
      violation("read enable", $sformatf("missing in cycle %0d for the RD in cycle %0d", cyc,
                                         cyc - rden_delay));
    end
    rden_due.delete(cyc);
  endfunction

  // ---------------------------------------------------------------------------
  // Command port
  // ---------------------------------------------------------------------------

  function automatic void decode_phase(dfi_cmd_t phase_cmd, longint clock);
    cmd_e cmd;
    int bank;
    loc_key_t key;
    if ($isunknown(phase_cmd.cs_n)) begin
      violation("command", $sformatf("cs_n unknown at %s", clock_text(clock)));
      return;
    end
    if (phase_cmd.cs_n) return;
    if ($isunknown({phase_cmd.act_n, phase_cmd.address, phase_cmd.bg, phase_cmd.ba,
                    phase_cmd.odt})) begin
      violation("command", $sformatf("unknown fields with cs_n low at %s", clock_text(clock)));
      return;
    end
    if (!phase_cmd.reset_n || !phase_cmd.cke) begin
      violation("power", $sformatf("command at %s with %s low", clock_text(clock),
                                   phase_cmd.reset_n ? "cke" : "reset_n"));
      return;
    end
    if (stale_phymstr || stale_phyupd) begin
      violation("reset", $sformatf(
                "command at %s while a window request from before the reset is still high",
                clock_text(clock)));
    end

    bank = {phase_cmd.bg, phase_cmd.ba};
    if (!phase_cmd.act_n) cmd = CmdAct;
    else begin
      case (phase_cmd.address[AddrRasN:AddrWeN])
        3'b101:  cmd = CmdRd;
        3'b100:  cmd = CmdWr;
        3'b010:  cmd = phase_cmd.address[AddrAp] ? CmdPrea : CmdPre;
        3'b001:  cmd = CmdRef;
        3'b000:  cmd = CmdMrs;
        3'b110:  cmd = phase_cmd.address[AddrAp] ? CmdZqcl : CmdZqcs;
        3'b111: begin
          n_nop++;
          return;
        end
        default: begin
          violation("command", $sformatf("reserved command 011 at %s", clock_text(clock)));
          return;
        end
      endcase
    end
    if (check_encoding) check_fields(cmd, phase_cmd, clock);

    if (cmd == CmdMrs) begin
      rank_command(cmd, {phase_cmd.bg[0], phase_cmd.ba}, '0, phase_cmd.address[13:0], clock, 0);
    end else begin
      rank_command(cmd, bank, row_t'(phase_cmd.address[RowW-1:0]), '0, clock, 0);
    end

    // Data path of column commands
    if (cmd inside {CmdRd, CmdWr}) begin
      dram_addr_t loc;
      loc.bank = bank_t'(bank);
      loc.row  = bank_row[bank];
      loc.col  = col_t'(phase_cmd.address[9:3]);
      key      = loc_key_t'(loc);
      if (cmd == CmdWr) begin
        if (wr_due.exists(cyc + wr_delay))
          violation("write data", $sformatf("two WR bursts due in cycle %0d", cyc + wr_delay));
        wr_due[cyc+wr_delay] = '{key: key, issue: cyc};
      end else begin
        rden_due[cyc+rden_delay] = rden_due.exists(cyc + rden_delay) ?
            rden_due[cyc+rden_delay] + 1 : 1;
        schedule_read(key);
      end
    end
  endfunction

  // Outputs of the block while it is in reset
  function automatic void check_reset_outputs();
    for (int phase = 0; phase < NumPhases; phase++) begin
      dfi_cmd_t phase_cmd;
      phase_cmd = dfi_cmd_i[phase];
      if (phase_cmd.cs_n !== 1'b1 || phase_cmd.act_n !== 1'b1 || phase_cmd.address !== '1 ||
          phase_cmd.bg !== '0 || phase_cmd.ba !== '0 || phase_cmd.odt !== 1'b0 ||
          phase_cmd.cke !== 1'b0 || phase_cmd.reset_n !== 1'b0) begin
        violation("reset outputs", $sformatf(
                  "phase %0d in reset cycle %0d is not deselect with cke and reset_n low", phase,
                  cyc));
      end
    end
    if (dfi_wrdata_en_i !== '0 || dfi_rddata_en_i !== '0)
      violation("reset outputs", $sformatf("data enable in reset cycle %0d", cyc));
    if (dfi_phymstr_ack_i !== 1'b0 || dfi_phyupd_ack_i !== 1'b0)
      violation("reset outputs", $sformatf("window acknowledge in reset cycle %0d", cyc));
  endfunction

  // ---------------------------------------------------------------------------
  // Windows
  // ---------------------------------------------------------------------------

  function automatic void check_ack(string name, logic ack, logic ack_q, logic req_q);
    if (ack && !req_q) begin
      violation("window", ack_q ?
                $sformatf("%s acknowledge still high in cycle %0d, a cycle after the request fell",
                          name, cyc) :
                $sformatf("%s acknowledge in cycle %0d without a request in the cycle before", name,
                          cyc));
    end
    if (!ack && ack_q && req_q) begin
      violation("window", $sformatf("%s acknowledge fell in cycle %0d while the request was high",
                                    name, cyc));
    end
  endfunction

  function automatic void check_window_cycle();
    logic mstr_ack = dfi_phymstr_ack_i;
    logic upd_ack = dfi_phyupd_ack_i;
    if ($isunknown({mstr_ack, upd_ack})) begin
      violation("window", $sformatf("acknowledge unknown in cycle %0d", cyc));
      return;
    end
    if (mstr_ack && upd_ack)
      violation("window", $sformatf("both acknowledges high in cycle %0d", cyc));
    if (active_q) begin
      check_ack("PHY-master", mstr_ack, phymstr_ack_q, phymstr_req_q);
      check_ack("update", upd_ack, phyupd_ack_q, phyupd_req_q);
    end else begin
      stale_phymstr = dfi_phymstr_req_o;
      stale_phyupd  = dfi_phyupd_req_o;
      if (mstr_ack || upd_ack)
        violation("reset", $sformatf("acknowledge in cycle %0d, the first out of reset", cyc));
    end
    if ((stale_phymstr && mstr_ack) || (stale_phyupd && upd_ack)) begin
      violation("reset", $sformatf(
                "acknowledge in cycle %0d of a request held high since before the reset", cyc));
    end
    if (mstr_ack || upd_ack) begin
      for (int phase = 0; phase < NumPhases; phase++) begin
        if (dfi_cmd_i[phase].cs_n !== 1'b1)
          violation("window", $sformatf("phase %0d of cycle %0d is not deselect inside a window",
                                        phase, cyc));
      end
      if (dfi_wrdata_en_i !== '0)
        violation("window", $sformatf("write data enable in cycle %0d inside a window", cyc));
      if (dfi_rddata_en_i !== '0)
        violation("window", $sformatf("read enable in cycle %0d inside a window", cyc));
    end
  endfunction

  function automatic void check_no_data(string name);
    if (wr_due.size() > 0 || rden_due.size() > 0 || rd_slot.size() > 0) begin
      violation("window data", $sformatf(
                "%s acknowledge in cycle %0d with %0d write bursts, %0d read enables, %0d read phases due",
                name, cyc, wr_due.size(), rden_due.size(), rd_slot.size()));
    end
  endfunction

  // At a PHY-master acknowledge a PHY command on phase 0 of the acknowledge
  // cycle, the earliest the PHY may use, must be legal
  function automatic void check_quiet(longint first);
    string what = "first PHY command";
    if (!all_closed()) begin
      violation("window banks", $sformatf("PHY-master acknowledge in cycle %0d with banks open:%s",
                                          cyc, open_banks()));
    end
    need("window tRP", what, first, latest_precharge(), t_rp, "the last precharge");
    need("window tRFC", what, first, ref_any, t_rfc, "REF");
    need("window tWR", what, first, wr_any, cwl + 4 + t_wr, "the last WR");
    need("window tRTP", what, first, rd_any, t_rtp, "the last RD");
    need("window tMOD", what, first, mrs_any, t_mod, "MRS");
    need("window tZQCS", what, first, zqcs_any, t_zqcs, "ZQCS");
    need("window tZQCL", what, first, zqcl_any, t_zqcl, "ZQCL");
  endfunction

  function automatic void window_edges();
    if (dfi_phymstr_ack_i === 1'b1 && !phymstr_ack_q) begin
      n_phymstr_windows++;
      check_no_data("PHY-master");
      check_quiet(4 * cyc);
    end
    if (dfi_phyupd_ack_i === 1'b1 && !phyupd_ack_q) begin
      n_phyupd_windows++;
      check_no_data("update");
    end
    if (probe_on_ack) probe_cycle();
  endfunction

  // The PHY's probe: an ACT on phy_cmd_phase of the acknowledge cycle to the
  // bank precharged last, so the rank checks it against tRP of that bank and
  // against tRFC, tMOD, tZQCS and tZQCL. Its PRE follows once tRAS is met.
  function automatic void probe_cycle();
    longint clock = 4 * cyc + phy_cmd_phase;
    if (dfi_phymstr_ack_i === 1'b1 && !phymstr_ack_q) begin
      longint latest = Never;
      probe_bank = 0;
      foreach (pre_bank[bank]) begin
        if (pre_bank[bank] > latest) begin
          latest = pre_bank[bank];
          probe_bank = bank;
        end
      end
      rank_command(CmdAct, probe_bank, '0, '0, clock, 1);
      probe_act = clock;
      n_probes++;
    end else if (probe_act != Never && clock - probe_act >= t_ras) begin
      if (dfi_phymstr_ack_i !== 1'b1) begin
        violation("window", $sformatf("probe PRE of bank %0d due in cycle %0d, outside the window",
                                      probe_bank, cyc));
      end else begin
        rank_command(CmdPre, probe_bank, '0, '0, clock, 1);
      end
      probe_act = Never;
    end
  endfunction

  // DDR4 lets eight refreshes be postponed and eight pulled in. We count a
  // tick every tREFI from the start of the checked span. The span normally
  // starts at the controller's first REF after initialization, no earlier
  // than its own ticks start, so we never count more owed than it does. A
  // new tREFI starts a new span.
  function automatic void refresh_interval(longint now);
    bit expected = check_refresh && (ref_expected || ref_started);
    if (!expected || !level_cke || !level_reset_n || t_refi != ref_tick_period) begin
      ref_tick_period = t_refi;
      ref_anchor    = Never;
      ref_next_tick = Never;
      ref_balance   = 0;
      return;
    end
    if (ref_anchor == Never) ref_anchor = now;
    if (ref_next_tick == Never) ref_next_tick = now + t_refi;
    while (now >= ref_next_tick) begin
      ref_balance--;
      ref_next_tick += t_refi;
      if (ref_balance < -8) begin
        n_refresh_errors++;
        violation("refresh interval", $sformatf(
                  "nine refreshes owed at %s, the last REF at clock %0d", clock_text(now),
                  ref_any));
        ref_balance = 0;
      end
    end
    if (check_refresh_gap && now - ref_anchor > 9 * t_refi) begin
      n_refresh_errors++;
      violation("refresh gap", $sformatf("no REF for %0d clocks up to %s, at most %0d allowed",
                                         now - ref_anchor, clock_text(now), 9 * t_refi));
      ref_anchor = now;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle model: check the cycle that ends at this edge, drive the next one
  // ---------------------------------------------------------------------------

  function automatic void step();
    bit active = rst_ni === 1'b1 && rst_edges >= 2;
    logic [NumPhases-1:0] valid_next;
    dfi_data_t data_next;

    if (active) begin
      check_window_cycle();
      check_write_data();
      check_read_enable();
    end else begin
      if (!active_q && cyc > 0) check_reset_outputs();
      wr_due.delete();
      rden_due.delete();
      rd_slot.delete();
      stale_phymstr = 0;
      stale_phyupd  = 0;
    end

    for (int phase = 0; phase < NumPhases; phase++) begin
      track_power(dfi_cmd_i[phase], phase, 4 * cyc + phase, active);
      if (active) decode_phase(dfi_cmd_i[phase], 4 * cyc + phase);
    end
    hunt_step(active);

    if (phy_ref_pending) begin
      phy_ref_pending = 0;
      if (dfi_phymstr_ack_i !== 1'b1)
        violation("window", $sformatf("PHY refresh in cycle %0d outside a PHY-master window", cyc));
      rank_command(CmdRef, 0, '0, '0, 4 * cyc + phy_cmd_phase, 1);
      phy_ref_last = 4 * cyc + phy_cmd_phase;
    end

    if (active) window_edges();
    refresh_interval(4 * cyc + NumPhases - 1);

    if (dfi_rddata_valid_o != '0) rd_busy_cycles++;
    if ((active && dfi_wrdata_en_i != '0) || dfi_rddata_valid_o != '0) data_busy_cycles++;

    // Stale requests clear once low for a cycle
    if (!dfi_phymstr_req_o) stale_phymstr = 0;
    if (!dfi_phyupd_req_o) stale_phyupd = 0;

    phymstr_req_q = dfi_phymstr_req_o;
    phyupd_req_q  = dfi_phyupd_req_o;
    phymstr_ack_q = active && dfi_phymstr_ack_i === 1'b1;
    phyupd_ack_q  = active && dfi_phyupd_ack_i === 1'b1;
    active_q      = active;
    if (rst_ni !== 1'b1) rst_edges = 0;
    else if (rst_edges < 2) rst_edges++;

    // Next cycle's read data
    while (spurious_pending > 0) begin
      schedule_spurious();
      spurious_pending--;
    end
    for (int phase = 0; phase < NumPhases; phase++) begin
      longint clock;
      clock = 4 * (cyc + 1) + phase;
      if (rd_slot.exists(clock)) begin
        valid_next[phase] = 1'b1;
        data_next[phase]  = rd_slot[clock];
        rd_slot.delete(clock);
      end else begin
        valid_next[phase] = 1'b0;
        data_next[phase]  = idle_data_random ? {$urandom, $urandom, $urandom} : '0;
      end
    end
    dfi_rddata_valid_o <= valid_next;
    dfi_rddata_o       <= data_next;
    cyc++;
  endfunction

  always @(posedge clk_i) begin : cycle_model
    step();
    ->sampled;
  end

  // ---------------------------------------------------------------------------
  // PHY-side window driver
  // ---------------------------------------------------------------------------

  // Wait this many checked cycles
  task automatic wait_cycles(int cycles);
    repeat (cycles) @(sampled);
  endtask

  // Refresh issued by the PHY in the current cycle, inside a PHY-master window
  task automatic phy_refresh();
    phy_ref_pending = 1;
  endtask

  // Raise the PHY-master request and leave it high. No new request rises
  // while the previous acknowledge is still high.
  task automatic phymstr_request(input int kind);
    @(sampled);
    while (phymstr_ack_q) @(sampled);
    dfi_phymstr_type_o      <= kind[1:0];
    dfi_phymstr_state_sel_o <= 1'b0;
    dfi_phymstr_cs_state_o  <= 1'b1;
    dfi_phymstr_req_o       <= 1'b1;
  endtask

  // Raise the PHY-master request from the next cycle on. Called right after
  // sampled, this reacts to the command of the cycle just checked.
  task automatic phymstr_request_next(input int kind);
    dfi_phymstr_type_o      <= kind[1:0];
    dfi_phymstr_state_sel_o <= 1'b0;
    dfi_phymstr_cs_state_o  <= 1'b1;
    dfi_phymstr_req_o       <= 1'b1;
  endtask

  // Wait for the acknowledge of a raised PHY-master request, and withdraw
  // the request if none comes within the bound (below 0: grant_bound)
  task automatic phymstr_wait_grant(output bit granted, input int bound = -1);
    int limit = bound < 0 ? grant_bound : bound;
    granted = 0;
    for (int count = 0; count < limit; count++) begin
      @(sampled);
      if (phymstr_ack_q) begin
        granted = 1;
        break;
      end
    end
    if (!granted) begin
      dfi_phymstr_req_o <= 1'b0;
      n_grant_skips++;
    end
    phymstr_granted = granted;
  endtask

  // Drop the PHY-master request once the last PHY refresh's tRFC has run
  // out, then wait for the acknowledge to fall
  task automatic phymstr_release();
    while (4 * (cyc + 1) - phy_ref_last < t_rfc) @(sampled);
    dfi_phymstr_req_o <= 1'b0;
    @(sampled);
    for (int count = 0; count < 4 && phymstr_ack_q; count++) @(sampled);
  endtask

  // A whole PHY-master window: request, grant, hold (refreshing in training
  // windows), release. The cycle model checks the window throughout.
  task automatic phymstr_window(input int kind, input int hold_cycles);
    bit granted;
    phymstr_request(kind);
    phymstr_wait_grant(granted);
    if (!granted) begin
      violation("grant", $sformatf("PHY-master request of type %0d not acknowledged in %0d cycles",
                                   kind, grant_bound));
      return;
    end
    for (int count = 0; count < hold_cycles; count++) begin
      if (kind == TrainingType && refresh_in_training && count % phy_ref_period == 0)
        phy_refresh();
      @(sampled);
    end
    phymstr_release();
  endtask

  // Raise the update request and leave it high
  task automatic phyupd_request();
    @(sampled);
    while (phyupd_ack_q) @(sampled);
    dfi_phyupd_type_o <= phyupd_kind[1:0];
    dfi_phyupd_req_o  <= 1'b1;
  endtask

  // Wait for the update acknowledge, withdrawing the request at the bound
  task automatic phyupd_wait_grant(output bit granted, input int bound = -1);
    int limit = bound < 0 ? grant_bound : bound;
    granted = 0;
    for (int count = 0; count < limit; count++) begin
      @(sampled);
      if (phyupd_ack_q) begin
        granted = 1;
        break;
      end
    end
    if (!granted) begin
      dfi_phyupd_req_o <= 1'b0;
      n_grant_skips++;
    end
    phyupd_granted = granted;
  endtask

  // Drop the update request and wait for the acknowledge to fall
  task automatic phyupd_release();
    dfi_phyupd_req_o <= 1'b0;
    @(sampled);
    for (int count = 0; count < 4 && phyupd_ack_q; count++) @(sampled);
  endtask

  // A whole update window
  task automatic phyupd_window(input int hold_cycles);
    bit granted;
    phyupd_request();
    phyupd_wait_grant(granted);
    if (!granted) begin
      violation("grant", $sformatf("update request not acknowledged in %0d cycles", grant_bound));
      return;
    end
    wait_cycles(hold_cycles);
    phyupd_release();
  endtask

endmodule
