// DFI unit of the scheduler
//
// The picker's row and column commands of a cycle are registered onto the
// four command phases, write bursts are timed out of the write data array
// through the encoder, and read enables follow each read command. Read bursts
// may start on any phase, so we realign them and pair each with the oldest
// tag in flight when it lands in that tag's due window, which the picker keeps
// clear of every other tag's window. The answer waits until the window has
// closed, and a second burst starting in it times the tag out, because one of
// the two is spurious. A lost, late or spurious burst stops reads, answers
// every tag in flight with a time-out and discards read data.

module cpt_mcs_dfi
  import cpt_mcs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Picker commands of this cycle
    input row_cmd_t row_issue_i,
    input col_cmd_t col_issue_i,

    // Maintenance levels
    input logic window_i,
    input logic cke_i,
    input logic reset_n_i,

    // DFI command and data
    output dfi_cmd_t  [NumPhases-1:0] dfi_cmd_o,
    output logic      [NumPhases-1:0] dfi_wrdata_en_o,
    output dfi_data_t                 dfi_wrdata_o,
    output logic      [NumPhases-1:0] dfi_rddata_en_o,
    input  logic      [NumPhases-1:0] dfi_rddata_valid_i,
    input  dfi_data_t                 dfi_rddata_i,

    // Write data from the queue through the encoder
    output logic                             wdata_req_o,
    output logic [    WrIdxW-1:0]            wdata_entry_o,
    input  logic                             enc_valid_i,
    input  logic [BurstBeats-1:0][BeatW-1:0] enc_beats_i,

    // Read bursts toward the decoders
    output rd_burst_t rd_burst_o,
    output logic      rd_stop_o,
    output logic      inflight_full_o,
    output logic      idle_o,
    output logic      resync_o,
    output logic      ev_rd_timeout_o,
    output logic      ev_rd_spurious_o
);

  `include "cpt_mcs_assert.svh"

  // ---------------------------------------------------------------------------
  // Sizes and encodings
  // ---------------------------------------------------------------------------

  localparam int unsigned DelayW = $bits(cfg_i.wr_delay);
  localparam int unsigned MinWrDelay = 3;
  localparam int unsigned WrLineLen = (1 << DelayW) - MinWrDelay;
  localparam int unsigned WrPosW = $clog2(WrLineLen);
  localparam int unsigned RdenLineLen = 1 << $bits(cfg_i.rden_delay);
  localparam int unsigned InflightIdxW = $clog2(InflightDepth);
  localparam int unsigned PhaseIdxW = $clog2(NumPhases);
  localparam int unsigned PhaseCntW = PhaseIdxW + 1;
  localparam int unsigned TimeoutW = $bits(cfg_i.rd_timeout);
  localparam int unsigned SlackW = $bits(cfg_i.rd_slack);

  // Due cycles are kept modulo 2^DueW. A head tag is compared only while it
  // lies between RD_LATENCY + 1 cycles ahead and RD_SLACK cycles behind, well
  // inside the signed range.
  localparam int unsigned DueW = 8;

  // RAS_n, CAS_n and WE_n on address[16:14]
  localparam logic [2:0] CodeRd = 3'b101;
  localparam logic [2:0] CodeWr = 3'b100;
  localparam logic [2:0] CodePre = 3'b010;
  localparam logic [2:0] CodeRef = 3'b001;
  localparam logic [2:0] CodeMrs = 3'b000;
  localparam logic [2:0] CodeZq = 3'b110;

  localparam int unsigned MrsValueW = 14;
  localparam int unsigned AddrMrsRfu = 17;
  localparam int unsigned ColLowW = 3;

  typedef struct packed {
    logic              valid;
    logic [WrIdxW-1:0] entry;
  } wr_slot_t;

  typedef struct packed {
    rd_tag_t         tag;
    logic [DueW-1:0] due;
  } inflight_t;

  typedef logic [PhaseDataW-1:0] phase_data_t;

  function automatic dfi_cmd_t deselect(logic cke, logic reset_n);
    dfi_cmd_t cmd;
    cmd         = '0;
    cmd.cs_n    = 1'b1;
    cmd.act_n   = 1'b1;
    cmd.address = '1;
    cmd.cke     = cke;
    cmd.reset_n = reset_n;
    return cmd;
  endfunction

  function automatic dfi_cmd_t encode_row(cmd_e kind, bank_t bank, row_t arg, logic cke,
                                          logic reset_n);
    dfi_cmd_t cmd;
    cmd      = deselect(cke, reset_n);
    cmd.cs_n = 1'b0;
    unique case (kind)
      CmdAct: begin
        cmd.act_n             = 1'b0;
        cmd.address[RowW-1:0] = arg;
        {cmd.bg, cmd.ba}      = bank;
      end
      CmdPre: begin
        cmd.address[AddrRasN:AddrWeN] = CodePre;
        cmd.address[AddrAp]           = 1'b0;
        {cmd.bg, cmd.ba}              = bank;
      end
      CmdPrea: begin
        cmd.address[AddrRasN:AddrWeN] = CodePre;
      end
      CmdRef: begin
        cmd.address[AddrRasN:AddrWeN] = CodeRef;
      end
      CmdMrs: begin
        cmd.address[AddrRasN:AddrWeN] = CodeMrs;
        cmd.address[MrsValueW-1:0]    = arg[MrsValueW-1:0];
        cmd.address[AddrMrsRfu]       = 1'b0;
        cmd.bg[0]                     = bank[2];
        cmd.ba                        = bank[1:0];
      end
      CmdZqcs: begin
        cmd.address[AddrRasN:AddrWeN] = CodeZq;
        cmd.address[AddrAp]           = 1'b0;
      end
      CmdZqcl: begin
        cmd.address[AddrRasN:AddrWeN] = CodeZq;
      end
      default: begin
        cmd = deselect(cke, reset_n);
      end
    endcase
    return cmd;
  endfunction

  function automatic dfi_cmd_t encode_col(logic write, bank_t bank, col_t col, logic cke,
                                          logic reset_n);
    dfi_cmd_t cmd;
    cmd                           = deselect(cke, reset_n);
    cmd.cs_n                      = 1'b0;
    cmd.address[AddrRasN:AddrWeN] = write ? CodeWr : CodeRd;
    cmd.address[ColW+ColLowW-1:0] = {col, {ColLowW{1'b0}}};
    cmd.address[AddrAp]           = 1'b0;
    {cmd.bg, cmd.ba}              = bank;
    return cmd;
  endfunction

  // ---------------------------------------------------------------------------
  // Command phases
  // ---------------------------------------------------------------------------

  dfi_cmd_t [NumPhases-1:0] cmd_d;
  dfi_cmd_t [NumPhases-1:0] cmd_q;
  dfi_cmd_t                 row_cmd;
  dfi_cmd_t                 col_cmd;
  dfi_cmd_t                 idle_cmd;
  logic     [PhaseIdxW-1:0] col_phase;

  assign idle_cmd = deselect(cke_i, reset_n_i);
  assign row_cmd = encode_row(
      row_issue_i.cmd, row_issue_i.bank, row_issue_i.arg[RowW-1:0], cke_i, reset_n_i
  );
  assign col_cmd = encode_col(
      col_issue_i.write, col_issue_i.bank, col_issue_i.col, cke_i, reset_n_i
  );
  assign col_phase = col_issue_i.write ? cfg_i.wr_phase : cfg_i.rd_phase;

  always_comb begin
    for (int unsigned p = 0; p < NumPhases; p++) begin
      cmd_d[p] = idle_cmd;
      if (!window_i) begin
        if (row_issue_i.valid && cfg_i.row_phase == PhaseIdxW'(p)) begin
          cmd_d[p] = row_cmd;
        end else if (col_issue_i.valid && col_phase == PhaseIdxW'(p)) begin
          cmd_d[p] = col_cmd;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q <= {NumPhases{deselect(1'b0, 1'b0)}};
    end else begin
      cmd_q <= cmd_d;
    end
  end

  assign dfi_cmd_o = cmd_q;

  // ---------------------------------------------------------------------------
  // Write data timing
  // ---------------------------------------------------------------------------

  // A write picked in cycle p enters the line at WR_DELAY - 3 and leaves it as
  // the data request in p + WR_DELAY - 2. The queue and the encoder add one
  // register each, and the port register puts the burst out in
  // p + 1 + WR_DELAY, WR_DELAY cycles after the command is on the port.
  wr_slot_t  [WrLineLen-1:0] wr_line_d;
  wr_slot_t  [WrLineLen-1:0] wr_line_q;
  logic      [   WrPosW-1:0] wr_pos;
  logic                      wr_push;
  logic      [          1:0] wr_pipe_q;
  logic      [NumPhases-1:0] wrdata_en_q;
  dfi_data_t                 wrdata_q;

  assign wr_push = col_issue_i.valid && col_issue_i.write;
  assign wr_pos  = (cfg_i.wr_delay > DelayW'(MinWrDelay)) ?
                   WrPosW'(cfg_i.wr_delay - DelayW'(MinWrDelay)) : '0;

  always_comb begin
    for (int unsigned i = 0; i < WrLineLen; i++) begin
      wr_line_d[i] = (i + 1 < WrLineLen) ? wr_line_q[i+1] : '0;
      if (wr_push && wr_pos == WrPosW'(i)) begin
        wr_line_d[i].valid = 1'b1;
        wr_line_d[i].entry = col_issue_i.entry[WrIdxW-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_line_q   <= '0;
      wr_pipe_q   <= '0;
      wrdata_en_q <= '0;
      wrdata_q    <= '0;
    end else begin
      wr_line_q   <= wr_line_d;
      wr_pipe_q   <= {wr_pipe_q[0], wr_line_q[0].valid};
      wrdata_en_q <= {NumPhases{enc_valid_i && !window_i}};
      if (enc_valid_i) begin
        // Phase p carries beats 2p and 2p+1, the burst's own order
        wrdata_q <= dfi_data_t'(enc_beats_i);
      end
    end
  end

  assign wdata_req_o     = wr_line_q[0].valid;
  assign wdata_entry_o   = wr_line_q[0].entry;
  assign dfi_wrdata_en_o = wrdata_en_q;
  assign dfi_wrdata_o    = wrdata_q;

  // ---------------------------------------------------------------------------
  // Read enables
  // ---------------------------------------------------------------------------

  // A read picked in cycle p enters at RDEN_DELAY and raises the enables in
  // p + 1 + RDEN_DELAY, RDEN_DELAY cycles after its command.
  logic [RdenLineLen-1:0] rden_line_d;
  logic [RdenLineLen-1:0] rden_line_q;
  logic                   rd_push;

  assign rd_push = col_issue_i.valid && !col_issue_i.write;

  always_comb begin
    rden_line_d = rden_line_q >> 1;
    if (rd_push && !window_i) begin
      rden_line_d[cfg_i.rden_delay] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rden_line_q <= '0;
    end else begin
      rden_line_q <= rden_line_d;
    end
  end

  assign dfi_rddata_en_o = {NumPhases{rden_line_q[0]}};

  // ---------------------------------------------------------------------------
  // In-flight tags
  // ---------------------------------------------------------------------------

  inflight_t                    inflight_q      [InflightDepth];
  inflight_t                    head;
  inflight_t                    push_item;
  logic      [InflightIdxW-1:0] wr_ptr_q;
  logic      [InflightIdxW-1:0] rd_ptr_q;
  logic      [InflightCntW-1:0] count_d;
  logic      [InflightCntW-1:0] count_q;
  logic                         head_valid;
  logic                         pop;
  logic      [        DueW-1:0] cycle_q;
  logic      [        DueW-1:0] due_diff;
  logic                         head_early;
  logic                         head_in_window;
  logic                         head_past;
  logic                         head_last;
  logic                         inflight_full_q;

  assign push_item.tag.kind  = col_issue_i.kind;
  assign push_item.tag.entry = col_issue_i.entry;
  assign push_item.tag.slot  = col_issue_i.slot;
  assign push_item.tag.id    = col_issue_i.id;
  assign push_item.tag.addr  = col_issue_i.addr;
  assign push_item.tag.stamp = col_issue_i.stamp;
  assign push_item.due       = cycle_q + DueW'(cfg_i.rd_latency) + DueW'(1);

  always_ff @(posedge clk_i) begin
    if (rd_push) begin
      inflight_q[wr_ptr_q] <= push_item;
    end
  end

  assign head           = inflight_q[rd_ptr_q];
  assign head_valid     = count_q != '0;

  // Arrival cycle against the head's window [due, due + RD_SLACK]
  assign due_diff       = cycle_q - head.due;
  assign head_early     = due_diff[DueW-1];
  assign head_in_window = !head_early && due_diff <= DueW'(cfg_i.rd_slack);
  assign head_past      = !head_early && due_diff > DueW'(cfg_i.rd_slack);
  assign head_last      = due_diff == DueW'(cfg_i.rd_slack);

  assign count_d        = count_q + InflightCntW'(rd_push) - InflightCntW'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q        <= '0;
      rd_ptr_q        <= '0;
      count_q         <= '0;
      cycle_q         <= '0;
      inflight_full_q <= 1'b0;
    end else begin
      cycle_q         <= cycle_q + DueW'(1);
      count_q         <= count_d;
      inflight_full_q <= count_d == InflightCntW'(InflightDepth);
      if (rd_push) begin
        wr_ptr_q <= wr_ptr_q + InflightIdxW'(1);
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + InflightIdxW'(1);
      end
    end
  end

  assign inflight_full_o = inflight_full_q;

  // ---------------------------------------------------------------------------
  // Realignment and pairing
  // ---------------------------------------------------------------------------

  // A burst is four phase slots. carry_cnt_q slots of the burst in progress
  // were taken in earlier cycles, and its remaining slots are the first phases
  // of this cycle. A new burst may start on any later phase.
  logic        [PhaseCntW-1:0] carry_cnt_d;
  logic        [PhaseCntW-1:0] carry_cnt_q;
  phase_data_t [NumPhases-2:0] carry_d;
  phase_data_t [NumPhases-2:0] carry_q;
  rd_tag_t                     carry_tag_d;
  rd_tag_t                     carry_tag_q;
  phase_data_t [NumPhases-1:0] phase_data;
  phase_data_t [NumPhases-1:0] aligned;
  logic        [PhaseCntW-1:0] tail_len;
  logic        [NumPhases-1:0] tail_mask;
  logic        [NumPhases-1:0] open_valid;
  logic        [NumPhases-1:0] below_start;
  logic        [PhaseIdxW-1:0] start_phase;
  logic                        start_found;
  logic                        tail_busy;
  logic                        tail_whole;
  logic                        start_whole;
  logic                        accept;
  logic                        pair;
  logic                        lost;
  logic                        spurious;
  logic                        malformed;
  logic                        error;
  logic                        drain;
  rd_burst_t                   burst_d;
  rd_burst_t                   burst_q;

  // Answer held until its window closes
  logic                        extra_start;
  logic                        held_d;
  logic                        held_q;
  logic        [   SlackW-1:0] window_left_d;
  logic        [   SlackW-1:0] window_left_q;

  // Resynchronization
  logic                        resync_q;
  logic                        resync_d;
  logic        [ TimeoutW-1:0] discard_d;
  logic        [ TimeoutW-1:0] discard_q;
  logic                        ev_timeout_q;
  logic                        ev_spurious_q;

  // Read data is looked at only outside a resynchronization
  assign phase_data = dfi_rddata_i;
  assign accept     = !resync_q;
  assign tail_busy  = carry_cnt_q != '0;
  assign tail_len   = tail_busy ? PhaseCntW'(NumPhases) - carry_cnt_q : '0;

  always_comb begin
    for (int unsigned p = 0; p < NumPhases; p++) begin
      tail_mask[p] = PhaseCntW'(p) < tail_len;
    end
  end

  assign open_valid = dfi_rddata_valid_i & ~tail_mask;
  assign tail_whole = (dfi_rddata_valid_i & tail_mask) == tail_mask;

  // First beat of a new burst
  always_comb begin
    start_found = 1'b0;
    start_phase = '0;
    for (int p = NumPhases - 1; p >= 0; p--) begin
      if (open_valid[p]) begin
        start_found = 1'b1;
        start_phase = PhaseIdxW'(p);
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumPhases; p++) begin
      below_start[p] = PhaseIdxW'(p) < start_phase;
    end
  end

  // Every phase from the start to the end of the cycle belongs to the burst
  assign start_whole = &(open_valid | below_start);

  // Burst in progress completed with this cycle's first phases, or a burst
  // that starts on phase 0
  always_comb begin
    for (int unsigned j = 0; j < NumPhases; j++) begin
      if (PhaseCntW'(j) < carry_cnt_q) begin
        aligned[j] = carry_q[j];
      end else begin
        aligned[j] = phase_data[PhaseIdxW'(PhaseCntW'(j)-carry_cnt_q)];
      end
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < NumPhases - 1; j++) begin
      carry_d[j] = phase_data[PhaseIdxW'(j)+start_phase];
    end
  end

  // window_left_q counts the cycles of the last paired tag's window still to
  // come, this one included. A start in them is a second burst in that
  // window, so one of the two is spurious and the tag times out.
  assign extra_start = accept && start_found && window_left_q != '0;

  // Pairing with the head tag and the two read path errors. A burst with a
  // hole in its phases cannot be paired either, so we count it as spurious.
  // The head compare finds an extra start spurious as well, since the next
  // tag is not yet due, but we do not rely on it for the error.
  assign spurious  = accept && start_found && (!head_valid || head_early);
  assign lost      = accept && head_valid && (head_past || (head_last && !start_found));
  assign malformed = accept && ((tail_busy && !tail_whole) || (start_found && !start_whole));
  assign error     = spurious || lost || malformed || extra_start;
  assign pair      = accept && start_found && head_valid && head_in_window && !error;
  assign drain     = resync_q && head_valid;
  assign pop       = pair || drain;

  // A paired answer waits in burst_q with valid low until its window has
  // closed. An extra start sends it at once as a time-out, ahead of the drain.
  always_comb begin
    burst_d       = '0;
    carry_cnt_d   = '0;
    carry_tag_d   = carry_tag_q;
    held_d        = 1'b0;
    window_left_d = '0;

    if (tail_busy) begin
      // A burst paired in an earlier cycle ends here, even in an error cycle
      burst_d.tag     = carry_tag_q;
      burst_d.timeout = !tail_whole || extra_start;
      burst_d.valid   = burst_d.timeout || window_left_q <= SlackW'(1);
      if (!burst_d.timeout) begin
        burst_d.beats = aligned;
      end
    end else if (held_q) begin
      burst_d.timeout = extra_start;
      burst_d.valid   = extra_start || window_left_q == SlackW'(1);
    end else if (drain) begin
      burst_d.valid   = 1'b1;
      burst_d.timeout = 1'b1;
      burst_d.tag     = head.tag;
    end

    if ((tail_busy || held_q) && !burst_d.valid) begin
      held_d        = 1'b1;
      window_left_d = window_left_q - SlackW'(1);
    end

    if (pair) begin
      window_left_d = cfg_i.rd_slack - SlackW'(due_diff);
      if (start_phase == '0) begin
        burst_d.valid = head_last;
        burst_d.tag   = head.tag;
        burst_d.beats = aligned;
        held_d        = !head_last;
      end else begin
        carry_cnt_d = PhaseCntW'(NumPhases) - PhaseCntW'(start_phase);
        carry_tag_d = head.tag;
      end
    end
  end

  // Resynchronization: discard for RD_TIMEOUT cycles from the error, answer
  // every tag, then resume
  always_comb begin
    resync_d  = resync_q;
    discard_d = discard_q;
    if (error) begin
      resync_d  = 1'b1;
      discard_d = (cfg_i.rd_timeout != '0) ? cfg_i.rd_timeout - TimeoutW'(1) : '0;
    end else if (resync_q) begin
      if (discard_q != '0) begin
        discard_d = discard_q - TimeoutW'(1);
      end else if (!head_valid) begin
        resync_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_cnt_q     <= '0;
      carry_q         <= '0;
      carry_tag_q     <= '0;
      burst_q         <= '0;
      held_q          <= 1'b0;
      window_left_q   <= '0;
      resync_q        <= 1'b0;
      discard_q       <= '0;
      ev_timeout_q    <= 1'b0;
      ev_spurious_q   <= 1'b0;
    end else begin
      carry_cnt_q     <= carry_cnt_d;
      carry_tag_q     <= carry_tag_d;
      burst_q.valid   <= burst_d.valid;
      burst_q.timeout <= burst_d.timeout;
      held_q          <= held_d;
      window_left_q   <= window_left_d;
      resync_q        <= resync_d;
      discard_q       <= discard_d;
      ev_timeout_q    <= lost;
      ev_spurious_q   <= spurious || extra_start || (malformed && !lost);
      if (pair) begin
        carry_q <= carry_d;
      end

      // A held answer keeps its tag and beats, and a time-out clears the beats
      if (!held_q) begin
        burst_q.tag <= burst_d.tag;
      end
      if (!held_q || extra_start) begin
        burst_q.beats <= burst_d.beats;
      end
    end
  end

  assign rd_burst_o       = burst_q;
  assign rd_stop_o        = resync_q;
  assign resync_o         = resync_q;
  assign ev_rd_timeout_o  = ev_timeout_q;
  assign ev_rd_spurious_o = ev_spurious_q;

  // ---------------------------------------------------------------------------
  // Idle
  // ---------------------------------------------------------------------------

  logic wr_pending;
  logic rd_pending;

  always_comb begin
    wr_pending = |wr_pipe_q || |wrdata_en_q;
    for (int unsigned i = 0; i < WrLineLen; i++) begin
      wr_pending |= wr_line_q[i].valid;
    end
  end

  assign rd_pending = |rden_line_q || head_valid || tail_busy || held_q || resync_q;
  assign idle_o     = !wr_pending && !rd_pending;

  // Configuration fields of other units
  logic unused_cfg;
  assign unused_cfg = ^cfg_i;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A write entering the line meets an older write in its slot
  logic wr_collide;

  always_comb begin
    wr_collide = 1'b0;
    for (int unsigned i = 0; i + 1 < WrLineLen; i++) begin
      if (wr_push && wr_pos == WrPosW'(i) && wr_line_q[i+1].valid) begin
        wr_collide = 1'b1;
      end
    end
  end

  // A row and a column command of one cycle never share a phase
  `CPT_MCS_ASSERT(PhasesDiffer,
                  row_issue_i.valid && col_issue_i.valid |-> cfg_i.row_phase != col_phase)

  `CPT_MCS_ASSERT(NoCommandInWindow, window_i |-> !row_issue_i.valid && !col_issue_i.valid)

  `CPT_MCS_ASSERT(WrDelayLegal, wr_push |-> cfg_i.wr_delay >= DelayW'(MinWrDelay))

  // The write line slot a write enters is free, which holds while WR_DELAY
  // only changes on an idle block
  `CPT_MCS_ASSERT(WrLineSlotFree, !wr_collide)

  // The queue and the encoder answer exactly two cycles after the request
  `CPT_MCS_ASSERT(EncTimed, enc_valid_i == wr_pipe_q[1])

  `CPT_MCS_ASSERT(NoReadWhileStopped, rd_push |-> !rd_stop_o)

  `CPT_MCS_ASSERT(NoReadWhenFull, rd_push |-> !inflight_full_o)

  `CPT_MCS_ASSERT(InflightBounded, count_q <= InflightCntW'(InflightDepth))

  `CPT_MCS_ASSERT(InflightFullFlag, inflight_full_o == (count_q == InflightCntW'(InflightDepth)))

  // A time-out answer carries no data
  `CPT_MCS_ASSERT(TimeoutNoData, rd_burst_o.valid && rd_burst_o.timeout |-> rd_burst_o.beats == '0)

  // Reads resume only with every tag answered
  `CPT_MCS_ASSERT(ResumeEmpty, $fell(resync_q) |-> count_q == '0 && !tail_busy && !held_q)

  // No burst in progress across a resynchronization
  `CPT_MCS_ASSERT(NoCarryInResync, resync_q |-> !tail_busy)

  `CPT_MCS_ASSERT(PopNotEmpty, pop |-> head_valid)

  // Tags in push order, apart from the queue's own pointers. Sixty-four
  // places cover the 32 in flight and the two answers on their way out.
  localparam int unsigned SentW = InflightIdxW + 1;

  rd_tag_t             sent_q        [2**SentW];
  logic    [SentW-1:0] sent_push_q;
  logic    [SentW-1:0] sent_answer_q;

  always_ff @(posedge clk_i) begin
    if (rd_push) begin
      sent_q[sent_push_q] <= push_item.tag;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_push_q   <= '0;
      sent_answer_q <= '0;
    end else begin
      sent_push_q   <= sent_push_q + SentW'(rd_push);
      sent_answer_q <= sent_answer_q + SentW'(rd_burst_o.valid);
    end
  end

  // Every answer is the oldest tag not yet answered
  `CPT_MCS_ASSERT(AnswerPushed, rd_burst_o.valid |-> sent_answer_q != sent_push_q)
  `CPT_MCS_ASSERT(AnswerInOrder, rd_burst_o.valid |-> rd_burst_o.tag == sent_q[sent_answer_q])

  // Due cycles by our own count: the read is on the port a cycle after its
  // push and due RD_LATENCY later. A burst pairs only inside the window.
  logic [SentW-1:0] sent_pop_q;
  logic [ DueW-1:0] sent_cycle_q;
  logic [ DueW-1:0] sent_due_q   [2**SentW];
  logic [ DueW-1:0] pair_age;

  always_ff @(posedge clk_i) begin
    if (rd_push) begin
      sent_due_q[sent_push_q] <= sent_cycle_q + DueW'(1) + DueW'(cfg_i.rd_latency);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_pop_q   <= '0;
      sent_cycle_q <= '0;
    end else begin
      sent_pop_q   <= sent_pop_q + SentW'(pop);
      sent_cycle_q <= sent_cycle_q + DueW'(1);
    end
  end

  assign pair_age = sent_cycle_q - sent_due_q[sent_pop_q];

  `CPT_MCS_ASSERT(PopInOrder, pop |-> head.tag == sent_q[sent_pop_q])
  `CPT_MCS_ASSERT(PairInWindow, pair |-> pair_age <= DueW'(cfg_i.rd_slack))

  // A data answer leaves in the cycle after due + RD_SLACK, or a cycle later
  // when its tail completes after the window
  logic [DueW-1:0] answer_age;

  assign answer_age = sent_cycle_q - sent_due_q[sent_answer_q];

  `CPT_MCS_ASSERT(DataAfterWindow,
                  rd_burst_o.valid && !rd_burst_o.timeout |->
                  answer_age == DueW'(cfg_i.rd_slack) + DueW'(1) ||
                  answer_age == DueW'(cfg_i.rd_slack) + DueW'(2) && $past(tail_busy))

  // An extra start in a paired tag's window answers it with a time-out in the
  // next cycle and resynchronizes as for any spurious burst. With the windows
  // apart, the head compare agrees that the start is spurious.
  `CPT_MCS_ASSERT(ExtraStartTimeout, extra_start |=> rd_burst_o.valid && rd_burst_o.timeout)
  `CPT_MCS_ASSERT(ExtraStartEvent, extra_start |=> ev_rd_spurious_o && resync_q)
  `CPT_MCS_ASSERT(ExtraStartSpurious, extra_start |-> spurious || malformed)

  // A held answer is the only one on its way, inside its own window, and with
  // the windows apart no error but an extra start comes while it is held
  `CPT_MCS_ASSERT(HeldAlone, held_q |-> !tail_busy && window_left_q != '0)
  `CPT_MCS_ASSERT(HeldNoResync, held_q |-> !resync_q)
  `CPT_MCS_ASSERT(PairAfterClose, pair |-> window_left_q == '0)

  // At RD_SLACK 0 nothing is held: an answer leaves in the cycle after its
  // pair, or two cycles after it when the burst has a tail
  `CPT_MCS_ASSERT(NoHoldAtSlack0, cfg_i.rd_slack == '0 |-> !held_q)
  `CPT_MCS_ASSERT(Slack0Answer,
                  pair && cfg_i.rd_slack == '0 && start_phase == '0 |=> rd_burst_o.valid)
  `CPT_MCS_ASSERT(Slack0TailAnswer,
                  pair && cfg_i.rd_slack == '0 && start_phase != '0 |=> ##1 rd_burst_o.valid)

  // The tag behind the head: its window opens only after the head's has
  // closed, so a burst in the head's window is the head's own or a spurious
  // one, and the head's loss is found before a late burst of it could reach
  // the next window.
  logic [DueW-1:0] second_due;
  logic            second_valid;
  logic [DueW-1:0] second_gap;
  logic [DueW-1:0] second_age;
  logic            second_open;

  assign second_due   = inflight_q[rd_ptr_q+InflightIdxW'(1)].due;
  assign second_valid = count_q > InflightCntW'(1);
  assign second_gap   = second_due - head.due;
  assign second_age   = cycle_q - second_due;
  assign second_open  = !second_age[DueW-1];

  `CPT_MCS_ASSERT(WindowsApart, second_valid |-> second_gap > DueW'(cfg_i.rd_slack))
  `CPT_MCS_ASSERT(PairOwnWindow, pair && second_valid |-> !second_open)
  `CPT_MCS_ASSERT(LostNotPaired, lost |-> !pair)
  `CPT_MCS_ASSERT(LostBeforeNextWindow, lost && second_valid |-> !second_open)

  `CPT_MCS_ASSERT_KNOWN(RdBurstValidKnown, rd_burst_o.valid)
  `CPT_MCS_ASSERT_KNOWN(WdataReqKnown, wdata_req_o)
  `CPT_MCS_ASSERT_KNOWN(RdStopKnown, rd_stop_o)

  `CPT_MCS_COVER(PairPhase0, pair && start_phase == 2'd0)
  `CPT_MCS_COVER(PairPhase1, pair && start_phase == 2'd1)
  `CPT_MCS_COVER(PairPhase2, pair && start_phase == 2'd2)
  `CPT_MCS_COVER(PairPhase3, pair && start_phase == 2'd3)
  `CPT_MCS_COVER(BackToBack, pair && tail_busy)
  `CPT_MCS_COVER(LostBurst, lost)
  `CPT_MCS_COVER(SpuriousBurst, spurious)
  `CPT_MCS_COVER(DrainAnswer, drain)

  // Extra starts by their cycle in the window, counted from the due cycle
  logic [SlackW-1:0] extra_offset;

  assign extra_offset = cfg_i.rd_slack + SlackW'(1) - window_left_q;

  `CPT_MCS_COVER(ExtraStartDue1, extra_start && extra_offset == SlackW'(1))
  `CPT_MCS_COVER(ExtraStartDue2, extra_start && extra_offset == SlackW'(2))
  `CPT_MCS_COVER(ExtraStartDue3, extra_start && extra_offset == SlackW'(3))
  `CPT_MCS_COVER(ExtraStartLast, extra_start && window_left_q == SlackW'(1))
  `CPT_MCS_COVER(ExtraStartOnTail, extra_start && tail_busy)
  `CPT_MCS_COVER(HeldData, held_q && burst_d.valid && !burst_d.timeout)
  `CPT_MCS_COVER(TailHeld, tail_busy && held_d)
`endif

endmodule
