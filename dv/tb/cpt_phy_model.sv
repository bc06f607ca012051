// PHY analog and DRAM data path around the rank model.
// Every training read, MPR read and leveling pulse the block issues while it owns
// the bus is evaluated against the codes of that cycle and returned as one capture,
// in order, a fixed latency later. Eyes, gate windows and leveling edges come from
// ground-truth tables that the tests set and read back. A test can drop one chosen
// capture or return it at a latency of its own.
// The integration bench sets HostData, and the model then also carries the
// controller's bursts on the DFI data ports outside training. Without it those
// ports are left open and never read.

module cpt_phy_model
  import cpt_pkg::*;
  import cpt_dv_pkg::*;
#(
  parameter int unsigned NumLanes = MaxLanes,
  parameter int unsigned NumBits = NumLanes * LaneBits,
  parameter bit          HostData = 1'b0,
  parameter bit          ZqCalibration = HostData
) (
  input  logic                               clk_i,
  input  dfi_cmd_t [NumPhases-1:0]           cmd_i,
  input  logic                               block_owns_i,

  input  code_t [NumBits-1:0]                rd_dq_i,
  input  code_t [NumBits-1:0]                wr_dq_i,
  input  code_t [NumLanes-1:0]               wr_dqs_i,
  input  code_t [NumLanes-1:0]               rd_gate_i,
  input  code_t [NumLanes-1:0]               rd_vref_i,

  input  logic                               trn_wrdata_valid_i,
  input  logic [BurstBeats-1:0][NumBits-1:0] trn_wrdata_i,
  input  logic                               wl_pulse_i,

  output logic                               cap_valid_o,
  output logic [BurstBeats-1:0][NumBits-1:0] cap_data_o,
  output logic [NumLanes-1:0]                cap_gate_o,

  // Controller data port, two beats per phase
  input  logic [NumPhases-1:0]                 dfi_wrdata_en_i,
  input  logic [NumPhases-1:0][2*NumBits-1:0]  dfi_wrdata_i,
  input  logic [NumPhases-1:0]                 dfi_rddata_en_i,
  output logic [NumPhases-1:0]                 dfi_rddata_valid_o,
  output logic [NumPhases-1:0][2*NumBits-1:0]  dfi_rddata_o
);

  typedef logic [BurstBeats-1:0][NumBits-1:0] burst_t;

  typedef struct packed {
    longint                 issue;
    longint                 due;
    logic [1:0]             kind;
    logic                   drop;
    burst_t                 data;
    logic [NumLanes-1:0]    gate;
  } capture_t;

  localparam logic [1:0] KindRead = 2'd0;
  localparam logic [1:0] KindMpr = 2'd1;
  localparam logic [1:0] KindLevel = 2'd2;

  // Ground truth
  int wl_tap[NumLanes];
  int gate_center[NumLanes];
  int gate_half = 4;
  int rd_center[NumBits];
  int rd_half_max = 10;
  int rd_vref_opt[NumLanes];
  int rd_vref_slope = 2;
  int wr_center[NumBits];
  int wr_half_max = 9;
  int dram_vref_opt = 24;
  int wr_vref_slope = 3;

  // Behaviour
  int unsigned capture_latency = 12;
  int unsigned settle = 4;
  int unsigned drift_period[NumLanes];
  int          drift_sign[NumLanes];
  // Taps per leg of a drift that turns back; 0 drifts one way
  int unsigned drift_turn = 0;
  longint      drift_start = 0;
  bit          noise_enable = 1'b1;
  int unsigned drop_captures = 0;
  // Captures to return with no command outstanding, one per free cycle
  int unsigned stray_captures = 0;
  // Code changes with bursts outstanding that a test expects from error restores
  int unsigned restore_allowance = 0;
  bit          verbose = 1'b0;
  bit          monitor_enable = 1'b0;

  // One chosen capture, counted in the commands that take one from the call of
  // choose_capture. Later captures queue behind it, so the issue order holds.
  int          chosen_countdown = -1;
  int unsigned chosen_latency = 0;
  bit          chosen_mpr_only = 1'b0;
  longint      chosen_issue = -1;
  longint      chosen_valid = -1;
  bit          chosen_dropped = 1'b0;

  // Results
  int unsigned errors = 0;
  int unsigned settle_errors = 0;
  int unsigned interlock_errors = 0;
  int unsigned error_restores = 0;
  int unsigned port_errors = 0;
  int unsigned reads = 0;
  int unsigned mpr_reads = 0;
  int unsigned writes = 0;
  int unsigned pulses = 0;
  int unsigned captures = 0;
  int unsigned code_changes = 0;
  int unsigned min_settle_seen = 1000;
  longint      cycle = 0;
  longint      last_change = -1000000;

  capture_t    pending[$];
  code_t [NumBits-1:0]  rd_dq_q;
  code_t [NumBits-1:0]  wr_dq_q;
  code_t [NumLanes-1:0] wr_dqs_q;
  code_t [NumLanes-1:0] rd_gate_q;
  code_t [NumLanes-1:0] rd_vref_q;
  bit          codes_seen;
  bit          truth_drawn = 1'b0;
  int unsigned rng;

  logic wl_mode;
  logic mpr_mode;
  logic vref_train;

  cpt_ddr4_rank #(
    .NumBits      (NumBits),
    .ZqCalibration(ZqCalibration)
  ) u_rank (
    .clk_i       (clk_i),
    .cmd_i       (cmd_i),
    .block_owns_i(block_owns_i),
    .wl_pulse_i  (wl_pulse_i),
    .wl_mode_o   (wl_mode),
    .mpr_mode_o  (mpr_mode),
    .vref_train_o(vref_train)
  );

  initial begin
    cap_valid_o = 1'b0;
    cap_data_o = '0;
    cap_gate_o = '0;
    dfi_rddata_valid_o = '0;
    dfi_rddata_o = '0;
    codes_seen = 1'b0;
    rng = 32'h0BAD_5EED;
    for (int l = 0; l < NumLanes; l++) begin
      drift_period[l] = 0;
      drift_sign[l] = 1;
    end
    // The testbench may have drawn its truth already in its own time-zero process
    if (!truth_drawn) randomize_truth(1, 0);
  end

  function automatic void fail(string msg);
    errors++;
    $error("[phy] cycle %0d: %s", cycle, msg);
  endfunction

  function automatic int unsigned rand_below(int unsigned n);
    return (n == 0) ? 0 : (xorshift(rng) % n);
  endfunction

  function automatic int abs_int(int value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic int clamp_code(int value);
    return (value < 0) ? 0 : (value > NumTaps - 1) ? NumTaps - 1 : value;
  endfunction

  // New ground truth. corner 1 puts lane 0's edges at tap 0 and the last lane's at
  // the last tap.
  function automatic void randomize_truth(int unsigned seed, int corner);
    int base;
    truth_drawn = 1'b1;
    rng = (seed == 0) ? 32'h0BAD_5EED : seed * 32'h9E37_79B9 + 1;
    void'(xorshift(rng));
    for (int l = 0; l < NumLanes; l++) begin
      wl_tap[l] = 8 + rand_below(48);
      gate_center[l] = 12 + rand_below(40);
      rd_vref_opt[l] = 20 + rand_below(24);
      base = 16 + rand_below(32);
      for (int k = 0; k < LaneBits; k++) rd_center[l*LaneBits+k] = base + rand_below(7) - 3;
      base = 16 + rand_below(32);
      for (int k = 0; k < LaneBits; k++) wr_center[l*LaneBits+k] = base + rand_below(7) - 3;
    end
    if (corner != 0) begin
      wl_tap[0] = 1;
      wl_tap[NumLanes-1] = NumTaps - 1;
      gate_center[0] = gate_half;
      gate_center[NumLanes-1] = NumTaps - 1 - gate_half;
    end

    // Drawn after the lanes so that the leveling and gate truth of a seed stays put
    dram_vref_opt = 14 + rand_below(20);
    if (corner != 0) begin
      gate_center[0] = gate_half - 1;
      for (int k = 0; k < LaneBits; k++) begin
        rd_center[k] = 3 + rand_below(3);
        wr_center[k] = 3 + rand_below(3);
        rd_center[(NumLanes-1)*LaneBits+k] = NumTaps - 6 + rand_below(3);
        wr_center[(NumLanes-1)*LaneBits+k] = NumTaps - 6 + rand_below(3);
      end
    end
  endfunction

  // Keep every read eye and gate window clear of both ends of the delay line by
  // margin taps, so that a drift of up to margin taps either way stays inside it
  function automatic void keep_clear_of_ends(int margin);
    int low = rd_half_max + margin;
    int high = NumTaps - 1 - rd_half_max - margin;
    for (int l = 0; l < NumLanes; l++) begin
      int lowest = NumTaps;
      int highest = -1;
      int shift = 0;
      if (gate_center[l] < gate_half + margin) gate_center[l] = gate_half + margin;
      if (gate_center[l] > NumTaps - 1 - gate_half - margin) gate_center[l] = NumTaps - 1 - gate_half - margin;
      for (int k = 0; k < LaneBits; k++) begin
        lowest = (rd_center[l*LaneBits+k] < lowest) ? rd_center[l*LaneBits+k] : lowest;
        highest = (rd_center[l*LaneBits+k] > highest) ? rd_center[l*LaneBits+k] : highest;
      end
      if (lowest < low) shift = low - lowest;
      else if (highest > high) shift = high - highest;
      for (int k = 0; k < LaneBits; k++) rd_center[l*LaneBits+k] += shift;
    end
  endfunction

  function automatic void set_drift(int lane, int unsigned period, int sign);
    drift_period[lane] = period;
    drift_sign[lane] = sign;
  endfunction

  function automatic void start_drift();
    drift_start = cycle;
  endfunction

  // Ground-truth accessors
  function automatic int drift_now(int lane);
    int steps;
    int phase;
    if (drift_period[lane] == 0 || cycle < drift_start) return 0;
    steps = int'((cycle - drift_start) / drift_period[lane]);
    if (drift_turn == 0) return drift_sign[lane] * steps;
    phase = steps % (2 * int'(drift_turn));
    return drift_sign[lane] * ((phase <= int'(drift_turn)) ? phase : 2 * int'(drift_turn) - phase);
  endfunction

  function automatic int true_wl_tap(int lane);
    return wl_tap[lane];
  endfunction

  function automatic int true_gate_center(int lane);
    return gate_center[lane] + drift_now(lane);
  endfunction

  function automatic int true_rd_center(int bit_index);
    return rd_center[bit_index] + drift_now(bit_index / LaneBits);
  endfunction

  function automatic int true_wr_center(int bit_index);
    return wr_center[bit_index];
  endfunction

  function automatic int true_rd_vref(int lane);
    return rd_vref_opt[lane];
  endfunction

  function automatic int true_dram_vref();
    return dram_vref_opt;
  endfunction

  function automatic int rd_half(int lane, int vref);
    int half = rd_half_max - abs_int(vref - rd_vref_opt[lane]) / rd_vref_slope;
    return (half < 0) ? 0 : half;
  endfunction

  function automatic int wr_half_at(int value);
    int half = wr_half_max - abs_int(value - dram_vref_opt) / wr_vref_slope;
    return (half < 0) ? 0 : half;
  endfunction

  function automatic int wr_half();
    return wr_half_at(int'(u_rank.mr[6][5:0]));
  endfunction

  // Pass inside the eye, fail outside, a coin toss on the edge tap
  function automatic bit inside_eye(int code, int center, int half);
    int distance = abs_int(code - center);
    if (distance < half) return 1'b1;
    if (distance == half) return noise_enable ? bit'(rand_below(2)) : 1'b1;
    return 1'b0;
  endfunction

  function automatic bit level_sample(int lane);
    int distance = int'(wr_dqs_i[lane]) - wl_tap[lane];
    if (distance <= -2) return 1'b0;
    if (distance >= 1) return 1'b1;
    if (!noise_enable) return (distance >= 0);
    if (distance == -1) return (rand_below(4) == 0);
    return (rand_below(4) != 0);
  endfunction

  function automatic logic [7:0] garble();
    logic [7:0] mask = 8'(rand_below(255) + 1);
    return mask;
  endfunction

  // Read data as captured with this cycle's codes
  function automatic capture_t read_capture(burst_t data, logic [1:0] kind);
    capture_t cap;
    cap.issue = cycle;
    cap.due = cycle + capture_latency;
    cap.kind = kind;
    cap.drop = 1'b0;
    cap.data = data;
    for (int l = 0; l < NumLanes; l++) begin
      cap.gate[l] = inside_eye(rd_gate_i[l], true_gate_center(l), gate_half);
      for (int k = 0; k < LaneBits; k++) begin
        int b = l * LaneBits + k;
        logic [7:0] flip;
        flip = '0;
        if (!cap.gate[l]) flip = 8'(rand_below(256));
        else if (!inside_eye(rd_dq_i[b], true_rd_center(b), rd_half(l, rd_vref_i[l]))) flip = garble();
        for (int beat = 0; beat < BurstBeats; beat++) cap.data[beat][b] ^= flip[beat];
      end
    end
    return cap;
  endfunction

  function automatic capture_t level_capture();
    capture_t cap;
    cap.issue = cycle;
    cap.due = cycle + capture_latency;
    cap.kind = KindLevel;
    cap.drop = 1'b0;
    cap.gate = '1;
    for (int beat = 0; beat < BurstBeats; beat++) begin
      for (int b = 0; b < NumBits; b++) cap.data[beat][b] = rand_below(2);
    end
    for (int l = 0; l < NumLanes; l++) begin
      bit sample = level_sample(l);
      for (int k = 0; k < LaneBits; k++) cap.data[0][l*LaneBits+k] = sample;
    end
    return cap;
  endfunction

  // Write data as the DRAM receives it
  function automatic burst_t write_receive(burst_t data);
    burst_t received = data;
    int half = wr_half();
    for (int b = 0; b < NumBits; b++) begin
      if (!inside_eye(wr_dq_i[b], true_wr_center(b), half)) begin
        logic [7:0] flip = garble();
        for (int beat = 0; beat < BurstBeats; beat++) received[beat][b] ^= flip[beat];
      end
    end
    return received;
  endfunction

  // The capture of the command index commands from now (0 is the next), counting
  // MPR reads only when mpr_only is set. It is returned latency cycles after its
  // command, or dropped when latency is 0.
  function automatic void choose_capture(int unsigned index, int unsigned latency, bit mpr_only);
    chosen_countdown = int'(index);
    chosen_latency = latency;
    chosen_mpr_only = mpr_only;
    chosen_issue = -1;
    chosen_valid = -1;
    chosen_dropped = 1'b0;
  endfunction

  // Withdraw a choice whose command has not come yet
  function automatic void cancel_capture();
    if (chosen_issue < 0) chosen_countdown = -1;
  endfunction

  function automatic void queue_capture(capture_t cap);
    if (chosen_countdown >= 0 && (!chosen_mpr_only || cap.kind == KindMpr)) begin
      if (chosen_countdown == 0) begin
        chosen_issue = cap.issue;
        if (chosen_latency == 0) cap.drop = 1'b1;
        else cap.due = cap.issue + chosen_latency;
        if (verbose) $display("[phy] cycle %0d: chosen capture %s", cycle,
                              (chosen_latency == 0) ? "dropped" : $sformatf("due in cycle %0d", cap.due));
      end
      chosen_countdown--;
    end
    pending.push_back(cap);
  endfunction

  function automatic void check_settle(string what);
    longint gap = cycle - last_change;
    if (gap < min_settle_seen) min_settle_seen = int'(gap);
    if (gap < settle) begin
      settle_errors++;
      fail($sformatf("%s %0d cycles after a code change, SETTLE %0d", what, gap, settle));
    end
  endfunction

  // Worst code deviation per class: 0 leveling, 1 gate, 2 read DQ, 3 write DQ
  localparam string ClassNames[4] = '{"WR_DQS", "RD_GATE", "RD_DQ", "WR_DQ"};

  int     worst[4] = '{0, 0, 0, 0};
  int     worst_index[4] = '{0, 0, 0, 0};
  longint worst_cycle[4] = '{0, 0, 0, 0};

  function automatic void note_worst(int kind, int index, int deviation);
    if (deviation > worst[kind]) begin
      worst[kind] = deviation;
      worst_index[kind] = index;
      worst_cycle[kind] = cycle;
    end
  endfunction

  function automatic void monitor_codes();
    for (int l = 0; l < NumLanes; l++) begin
      note_worst(0, l, abs_int(int'(wr_dqs_i[l]) - true_wl_tap(l)));
      note_worst(1, l, abs_int(int'(rd_gate_i[l]) - true_gate_center(l)));
    end
    for (int b = 0; b < NumBits; b++) begin
      note_worst(2, b, abs_int(int'(rd_dq_i[b]) - true_rd_center(b)));
      note_worst(3, b, abs_int(int'(wr_dq_i[b]) - true_wr_center(b)));
    end
  endfunction

  // Largest deviation of the codes of this cycle over every class
  function automatic int deviation_now();
    int largest = 0;
    for (int l = 0; l < NumLanes; l++) begin
      largest = (abs_int(int'(wr_dqs_i[l]) - true_wl_tap(l)) > largest) ? abs_int(int'(wr_dqs_i[l]) - true_wl_tap(l)) : largest;
      largest = (abs_int(int'(rd_gate_i[l]) - true_gate_center(l)) > largest) ? abs_int(int'(rd_gate_i[l]) - true_gate_center(l)) : largest;
    end
    for (int b = 0; b < NumBits; b++) begin
      largest = (abs_int(int'(rd_dq_i[b]) - true_rd_center(b)) > largest) ? abs_int(int'(rd_dq_i[b]) - true_rd_center(b)) : largest;
      largest = (abs_int(int'(wr_dq_i[b]) - true_wr_center(b)) > largest) ? abs_int(int'(wr_dq_i[b]) - true_wr_center(b)) : largest;
    end
    return largest;
  endfunction

  function automatic void clear_worst();
    foreach (worst[k]) begin
      worst[k] = 0;
      worst_index[k] = 0;
      worst_cycle[k] = 0;
    end
  endfunction

  function automatic string worst_text(int kind);
    return $sformatf("%s[%0d] %0d taps in cycle %0d", ClassNames[kind], worst_index[kind], worst[kind],
                     worst_cycle[kind]);
  endfunction

  // ---------------------------------------------------------------------------
  // Controller data path
  // ---------------------------------------------------------------------------

  // DFI timing as the scheduler is programmed
  int unsigned wr_delay = 4;
  int unsigned rden_delay = 14;
  int unsigned rd_latency = 16;
  // Phase of the first beats of a returned burst
  int unsigned rd_phase_offset = 0;

  typedef struct {
    int     bank;
    int     row;
    int     col;
    longint issue;
  } host_write_t;

  host_write_t host_wr_due[longint];
  int unsigned host_rden_due[longint];
  logic [2*NumBits-1:0] host_rd_slot[longint];

  int unsigned host_writes = 0;
  int unsigned host_reads = 0;
  int unsigned host_wr_bits_bad = 0;
  int unsigned host_rd_bits_bad = 0;
  int unsigned host_wr_bursts_bad = 0;
  int unsigned host_rd_bursts_bad = 0;
  int unsigned dfi_errors = 0;
  int unsigned window_errors = 0;

  function automatic void dfi_fail(string msg);
    dfi_errors++;
    fail(msg);
  endfunction

  // Beat-major burst from the phases of one cycle and back
  function automatic burst_t phases_to_burst(logic [NumPhases-1:0][2*NumBits-1:0] phases);
    burst_t burst;
    for (int p = 0; p < NumPhases; p++) begin
      burst[2*p] = phases[p][NumBits-1:0];
      burst[2*p+1] = phases[p][2*NumBits-1:NumBits];
    end
    return burst;
  endfunction

  // Bits of a burst changed on the way, for the statistics
  function automatic int unsigned bits_changed(burst_t a, burst_t b);
    int unsigned count = 0;
    burst_t diff = a ^ b;
    for (int beat = 0; beat < BurstBeats; beat++) count += $countones(diff[beat]);
    return count;
  endfunction

  function automatic void host_write_cmd(ddr_op_t op);
    longint due = cycle + wr_delay;
    if (host_wr_due.exists(due)) dfi_fail($sformatf("two WR bursts due in cycle %0d", due));
    host_wr_due[due] = '{bank: op.bank, row: u_rank.open_row[op.bank], col: op.col, issue: cycle};
    host_writes++;
  endfunction

  // The burst is read out with the codes of the command's cycle, since codes
  // change only inside a window and no window is granted with a read in flight
  function automatic void host_read_cmd(ddr_op_t op);
    capture_t cap;
    burst_t   stored;
    longint   first;
    stored = u_rank.load_burst(op.bank, op.col);
    cap = read_capture(stored, KindRead);
    if (cap.data != stored) begin
      host_rd_bursts_bad++;
      host_rd_bits_bad += bits_changed(cap.data, stored);
    end
    first = 4 * (cycle + rd_latency) + rd_phase_offset;
    for (int slot = 0; slot < NumPhases; slot++) begin
      if (host_rd_slot.exists(first + slot)) dfi_fail($sformatf("read bursts overlap in cycle %0d", cycle + rd_latency));
      host_rd_slot[first+slot] = {cap.data[2*slot+1], cap.data[2*slot]};
    end
    if (host_rden_due.exists(cycle + rden_delay)) host_rden_due[cycle+rden_delay]++;
    else host_rden_due[cycle+rden_delay] = 1;
    host_reads++;
  endfunction

  function automatic void host_write_data();
    bit due = host_wr_due.exists(cycle);
    if ($isunknown(dfi_wrdata_en_i)) begin
      dfi_fail("dfi_wrdata_en unknown");
    end else if (due) begin
      if (dfi_wrdata_en_i !== '1) begin
        dfi_fail($sformatf("dfi_wrdata_en 0b%04b for the WR of cycle %0d, WR_DELAY %0d", dfi_wrdata_en_i,
                           host_wr_due[cycle].issue, wr_delay));
      end else begin
        burst_t sent;
        burst_t received;
        sent = phases_to_burst(dfi_wrdata_i);
        received = write_receive(sent);
        if (received != sent) begin
          host_wr_bursts_bad++;
          host_wr_bits_bad += bits_changed(received, sent);
        end
        u_rank.poke(host_wr_due[cycle].bank, host_wr_due[cycle].row, host_wr_due[cycle].col, received);
      end
      host_wr_due.delete(cycle);
    end else if (dfi_wrdata_en_i != '0) begin
      dfi_fail($sformatf("dfi_wrdata_en 0b%04b with no WR due, WR_DELAY %0d", dfi_wrdata_en_i, wr_delay));
    end
  endfunction

  function automatic void host_read_enable();
    bit due = host_rden_due.exists(cycle);
    if ($isunknown(dfi_rddata_en_i)) begin
      dfi_fail("dfi_rddata_en unknown");
    end else if (due) begin
      if (dfi_rddata_en_i !== '1) begin
        dfi_fail($sformatf("dfi_rddata_en 0b%04b where a RD is due, RDEN_DELAY %0d", dfi_rddata_en_i, rden_delay));
      end
      host_rden_due.delete(cycle);
    end else if (dfi_rddata_en_i != '0) begin
      dfi_fail($sformatf("dfi_rddata_en 0b%04b with no RD due, RDEN_DELAY %0d", dfi_rddata_en_i, rden_delay));
    end
  endfunction

  function automatic bit host_burst_in_flight();
    return host_wr_due.size() != 0 || host_rd_slot.size() != 0;
  endfunction

  always @(posedge clk_i) begin
    bit block_wr;
    bit any_cmd;
    bit changed;
    logic cap_next;

    // Code changes and the capture interlock
    changed = codes_seen && (rd_dq_i != rd_dq_q || wr_dq_i != wr_dq_q || wr_dqs_i != wr_dqs_q ||
                             rd_gate_i != rd_gate_q || rd_vref_i != rd_vref_q);
    if (changed) begin
      code_changes++;
      last_change = cycle;
      if (HostData && host_burst_in_flight()) begin
        window_errors++;
        fail("codes changed while a controller burst is in flight");
      end
      foreach (pending[i]) begin
        if (pending[i].issue < cycle) begin
          if (restore_allowance > 0) begin
            restore_allowance--;
            error_restores++;
            $display("[phy] cycle %0d: codes changed while a burst issued in cycle %0d waits, taken as the restore after an error",
                     cycle, pending[i].issue);
          end else begin
            interlock_errors++;
            fail($sformatf("codes changed while a burst issued in cycle %0d waits for its capture",
                           pending[i].issue));
          end
          break;
        end
      end
    end
    rd_dq_q = rd_dq_i;
    wr_dq_q = wr_dq_i;
    wr_dqs_q = wr_dqs_i;
    rd_gate_q = rd_gate_i;
    rd_vref_q = rd_vref_i;
    codes_seen = 1'b1;

    // Controller data of this cycle. A WR's burst lands ahead of this cycle's
    // commands, as the DRAM has it by the time a later RD could be legal.
    if (HostData) begin
      host_write_data();
      host_read_enable();
    end

    // Commands of this cycle
    block_wr = 1'b0;
    any_cmd = 1'b0;
    for (int p = 0; p < NumPhases; p++) begin
      ddr_op_t op;
      op = decode(cmd_i[p]);
      if (op.cmd != CmdDes) any_cmd = 1'b1;
      if (!block_owns_i) begin
        if (HostData && op.cmd == CmdWr) host_write_cmd(op);
        else if (HostData && op.cmd == CmdRd) host_read_cmd(op);
        continue;
      end
      if (op.cmd == CmdRd) begin
        check_settle(mpr_mode ? "MPR read" : "training read");
        if (mpr_mode) mpr_reads++;
        else reads++;
        queue_capture(read_capture(u_rank.load_burst(op.bank, op.col), mpr_mode ? KindMpr : KindRead));
      end else if (op.cmd == CmdWr) begin
        check_settle("training write");
        writes++;
        block_wr = 1'b1;
        if (trn_wrdata_valid_i !== 1'b1) begin
          port_errors++;
          fail("training WR without write data valid in its cycle");
        end
        u_rank.store_burst(op.bank, op.col, write_receive(trn_wrdata_i));
      end
    end
    if (trn_wrdata_valid_i === 1'b1 && !block_wr) begin
      port_errors++;
      fail("training write data valid without a training WR in the same cycle");
    end
    if (wl_pulse_i === 1'b1) begin
      pulses++;
      if (any_cmd) begin
        port_errors++;
        fail("command driven in the cycle of a leveling pulse");
      end
      if (!block_owns_i) begin
        port_errors++;
        fail("leveling pulse while the block does not own the bus");
      end
      check_settle("leveling pulse");
      queue_capture(level_capture());
    end

    // Capture for the next cycle
    cap_next = 1'b0;
    if (pending.size() > 0 && pending[0].due <= cycle + 1) begin
      capture_t cap;
      cap = pending.pop_front();
      if (cap.drop) begin
        chosen_dropped = 1'b1;
      end else if (drop_captures > 0) begin
        drop_captures--;
      end else begin
        cap_next = 1'b1;
        if (cap.issue == chosen_issue) chosen_valid = cycle + 1;
        cap_data_o <= cap.data;
        cap_gate_o <= cap.gate;
        captures++;
      end
    end
    if (!cap_next && stray_captures > 0 && pending.size() == 0) begin
      stray_captures--;
      cap_next = 1'b1;
      cap_data_o <= '0;
      cap_gate_o <= '0;
    end
    cap_valid_o <= cap_next;

    // Read data for the next cycle
    if (HostData) begin
      logic [NumPhases-1:0]               valid_next;
      logic [NumPhases-1:0][2*NumBits-1:0] data_next;
      for (int p = 0; p < NumPhases; p++) begin
        longint slot;
        slot = 4 * (cycle + 1) + p;
        valid_next[p] = host_rd_slot.exists(slot);
        data_next[p] = valid_next[p] ? host_rd_slot[slot] : '0;
        if (valid_next[p]) host_rd_slot.delete(slot);
      end
      dfi_rddata_valid_o <= valid_next;
      dfi_rddata_o <= data_next;
    end
    // Probe codes inside a window are trials, so only settled codes count
    if (monitor_enable && !block_owns_i) monitor_codes();
    cycle <= cycle + 1;
  end

endmodule
