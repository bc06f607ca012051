// Pass control and point executor of the edge unit.
// A sweep runs one point per tap: write the swept class, request one group,
// take the result. A tracking pass runs four probe points and then one vector
// write that moves the tracked delays. Both end with a single setting write
// (the restore, or the move) and a done pulse; an error abandons the pass.
// A sweep can also stop after any point but the last with the same restore
// and done pulse, and later carry on from the next tap. A tracking pass can
// also enter and leave MPR mode itself, so that the window holds no MRS of
// the sequencer. Each pass takes the lane mask at its start and keeps it, so a
// mask written while a pass runs applies from the next one.

`include "cpt_assert.svh"

module cpt_edge_point
  import cpt_pkg::*;
#(
    parameter  int unsigned NumLanes = MaxLanes,
    localparam int unsigned NumBits  = NumLanes * LaneBits
) (
    input logic clk_i,
    input logic rst_ni,

    // Pass requests and configuration
    input logic                       start_i,
    input sweep_mode_e                mode_i,
    input logic                       track_start_i,
    input logic                       pause_i,
    input logic                       resume_i,
    input logic        [MaxLanes-1:0] lanes_i,
    input code_t                      start_tap_i,
    input code_t                      end_tap_i,
    input logic        [         7:0] bursts_i,
    input logic                       read_array_i,
    input logic        [         7:0] probe_bursts_i,
    input logic        [         3:0] bank_i,
    input logic                       mpr_on_i,
    input logic        [MrValueW-1:0] mpr_entry_i,
    input logic        [MrValueW-1:0] mpr_exit_i,

    // Units
    input  logic     result_valid_i,
    output dce_req_t dce_req_o,
    input  logic     dce_ready_i,
    output logic     owner_o,
    output phy_wr_t  phy_wr_o,
    input  logic     phy_wr_ready_i,
    input  phy_set_t live_i,
    input  err_t     err_i,
    output logic     done_o,

    // Status
    output logic        busy_o,
    output logic        tracking_o,
    output logic        aborted_o,
    output logic        paused_o,
    output logic        pause_asked_o,
    output sweep_mode_e mode_o,

    // Lanes taken at the start of the last sweep and tracking pass
    output logic [MaxLanes-1:0] sweep_lanes_o,
    output logic [MaxLanes-1:0] track_lanes_o,

    // Sweep accumulation
    output logic  clear_o,
    output logic  point_o,
    output code_t tap_o,
    output logic  first_o,
    output logic  last_o,
    output logic  finish_o,
    input  logic  finish_done_i,

    // Tracking
    output code_t [ MaxBits-1:0] dq_center_o,
    output code_t [MaxLanes-1:0] gate_center_o,
    output logic                 probe_o,
    output logic  [         1:0] phase_o,
    output logic                 commit_o,
    input  code_t [ MaxBits-1:0] dq_minus_i,
    input  code_t [ MaxBits-1:0] dq_plus_i,
    input  code_t [ MaxBits-1:0] dq_move_i,
    input  code_t [MaxLanes-1:0] gate_minus_i,
    input  code_t [MaxLanes-1:0] gate_plus_i,
    input  code_t [MaxLanes-1:0] gate_move_i
);

  typedef enum logic [3:0] {
    StIdle,
    StLoad,
    StWrite,
    StReqWrite,
    StReqRead,
    StExit,
    StWait,
    StFinish,
    StFinal
  } state_e;

  localparam logic [1:0] LastPhase = 2'd3;
  localparam logic [2:0] MprModeReg = 3'd3;

  state_e                     state_q;
  state_e                     state_d;
  sweep_mode_e                mode_q;
  logic                       tracking_q;
  logic                       aborted_q;
  logic                       paused_q;
  logic                       pause_q;
  logic                       pausing_q;
  logic                       owner_q;
  logic                       done_q;
  logic                       clear_q;
  logic                       finish_q;
  logic                       commit_q;
  logic                       first_q;
  code_t                      tap_q;
  logic        [         1:0] phase_q;

  // Saved codes of the swept class, or the tracking centers
  code_t       [ MaxBits-1:0] saved_bits_q;
  code_t       [MaxLanes-1:0] saved_lanes_q;

  phy_wr_t                    wr_q;
  phy_wr_t                    point_wr;
  phy_wr_t                    probe_wr;
  phy_wr_t                    restore_wr;
  phy_wr_t                    move_wr;
  dce_req_t                   req_q;
  dce_req_t                   read_req;
  dce_req_t                   write_req;
  dce_req_t                   entry_req;
  dce_req_t                   exit_req;
  logic                       mpr_q;
  logic                       early_write;

  // Lane masks of the running pass, and of the request in the start cycle
  logic        [MaxLanes-1:0] sweep_lanes_q;
  logic        [MaxLanes-1:0] track_lanes_q;
  logic        [MaxLanes-1:0] pass_lanes;
  logic        [ MaxBits-1:0] bit_mask;
  logic        [MaxLanes-1:0] lane_mask;
  logic        [ MaxBits-1:0] start_bit_mask;
  logic        [MaxLanes-1:0] start_lane_mask;
  logic                       last_point;
  code_t                      next_tap;
  logic        [         1:0] next_phase;
  logic                       sweeping;
  logic                       pause_req;
  logic                       resume;
  logic                       err;
  logic                       unused_bits;

  assign err = err_i.valid;
  assign unused_bits = ^{live_i.rd_vref, err_i.cls};

  assign pass_lanes = tracking_q ? track_lanes_q : sweep_lanes_q;

  for (genvar b = 0; b < MaxBits; b++) begin : g_bit_mask
    assign bit_mask[b] = (b < NumBits) && pass_lanes[b/LaneBits];
    assign start_bit_mask[b] = (b < NumBits) && lanes_i[b/LaneBits];
  end

  for (genvar l = 0; l < MaxLanes; l++) begin : g_lane_mask
    assign lane_mask[l] = (l < NumLanes) && pass_lanes[l];
    assign start_lane_mask[l] = (l < NumLanes) && lanes_i[l];
  end

  assign last_point = (tap_q >= end_tap_i);
  assign next_tap = tap_q + 1'b1;
  assign next_phase = phase_q + 1'b1;

  // Pause and resume requests
  assign sweeping = (state_q != StIdle) && !tracking_q;
  assign pause_req = sweeping && (pause_q || pause_i);
  assign resume = (state_q == StIdle) && paused_q && resume_i && !start_i && !track_start_i;

  // ---------------------------------------------------------------------------
  // Setting writes
  // ---------------------------------------------------------------------------

  // Sweep point: every code of the swept class takes the tap, the mask selects
  function automatic phy_wr_t sweep_write(
      sweep_mode_e mode, logic [MaxBits-1:0] bits, logic [MaxLanes-1:0] lanes,
      code_t [MaxBits-1:0] bit_codes, code_t [MaxLanes-1:0] lane_codes);
    phy_wr_t wr;
    wr = '0;
    wr.valid = 1'b1;
    case (mode)
      SweepLevel: begin
        wr.mask.wr_dqs  = lanes;
        wr.value.wr_dqs = lane_codes;
      end
      SweepGate: begin
        wr.mask.rd_gate  = lanes;
        wr.value.rd_gate = lane_codes;
      end
      SweepReadEye: begin
        wr.mask.rd_dq  = bits;
        wr.value.rd_dq = bit_codes;
      end
      default: begin
        wr.mask.wr_dq  = bits;
        wr.value.wr_dq = bit_codes;
      end
    endcase
    return wr;
  endfunction

  always_comb begin
    code_t [ MaxBits-1:0] tap_bits;
    code_t [MaxLanes-1:0] tap_lanes;
    tap_bits  = {MaxBits{next_tap}};
    tap_lanes = {MaxLanes{next_tap}};
    if ((state_q == StIdle) && !paused_q) begin
      tap_bits  = {MaxBits{start_tap_i}};
      tap_lanes = {MaxLanes{start_tap_i}};
    end
    point_wr   = sweep_write(mode_q, bit_mask, lane_mask, tap_bits, tap_lanes);
    restore_wr = sweep_write(mode_q, bit_mask, lane_mask, saved_bits_q, saved_lanes_q);
  end

  // Probe for the phase being loaded: DQ minus, DQ plus, gate minus with the DQ
  // back at center, gate plus
  always_comb begin
    logic [1:0] phase;
    phase = (state_q == StLoad) ? phase_q : next_phase;
    probe_wr = '0;
    probe_wr.valid = 1'b1;
    probe_wr.value.rd_dq = saved_bits_q;
    probe_wr.value.rd_gate = saved_lanes_q;
    case (phase)
      2'd0: begin
        probe_wr.mask.rd_dq  = bit_mask;
        probe_wr.value.rd_dq = dq_minus_i;
      end
      2'd1: begin
        probe_wr.mask.rd_dq  = bit_mask;
        probe_wr.value.rd_dq = dq_plus_i;
      end
      2'd2: begin
        probe_wr.mask.rd_dq = bit_mask;
        probe_wr.mask.rd_gate = lane_mask;
        probe_wr.value.rd_gate = gate_minus_i;
      end
      default: begin
        probe_wr.mask.rd_gate  = lane_mask;
        probe_wr.value.rd_gate = gate_plus_i;
      end
    endcase

    move_wr = '0;
    move_wr.valid = 1'b1;
    move_wr.mask.rd_dq = bit_mask;
    move_wr.mask.rd_gate = lane_mask;
    move_wr.value.rd_dq = dq_move_i;
    move_wr.value.rd_gate = gate_move_i;
  end

  // ---------------------------------------------------------------------------
  // Command requests
  // ---------------------------------------------------------------------------

  always_comb begin
    logic [7:0] count;
    count = tracking_q ? probe_bursts_i : bursts_i;
    if (count == '0) begin
      count = 8'd1;
    end

    read_req = '0;
    read_req.valid = 1'b1;
    read_req.bank = bank_i;
    read_req.arg = 18'(count);
    if (tracking_q) begin
      read_req.op = DceGrpMpr;
    end else begin
      case (mode_q)
        SweepLevel: read_req.op = DceGrpLvl;
        SweepGate: read_req.op = DceGrpMpr;
        SweepReadEye: read_req.op = read_array_i ? DceGrpRd : DceGrpMpr;
        default: read_req.op = DceGrpRd;
      endcase
    end

    write_req = read_req;
    write_req.op = DceGrpWr;

    entry_req = '0;
    entry_req.valid = 1'b1;
    entry_req.op = DceMrs;
    entry_req.mr = MprModeReg;
    entry_req.arg = 18'(mpr_entry_i);

    exit_req = entry_req;
    exit_req.arg = 18'(mpr_exit_i);
  end

  // The next probe is offered in the cycle its predecessor's result arrives,
  // because its codes do not depend on that result. If the write is not taken
  // there, it waits in StWrite as usual.
  assign early_write = (state_q == StWait) && result_valid_i && tracking_q &&
                       (phase_q != LastPhase) && !err;

  // ---------------------------------------------------------------------------
  // Pass state
  // ---------------------------------------------------------------------------

  always_comb begin
    state_d = state_q;
    case (state_q)
      StIdle: begin
        if (track_start_i) begin
          state_d = StLoad;
        end else if (start_i || resume) begin
          state_d = StWrite;
        end
      end
      StLoad: begin
        if (!req_q.valid || dce_ready_i) begin
          state_d = StWrite;
        end
      end
      StWrite: begin
        if (phy_wr_ready_i) begin
          state_d = (!tracking_q && (mode_q == SweepWriteEye)) ? StReqWrite : StReqRead;
        end
      end
      StReqWrite: begin
        if (dce_ready_i) begin
          state_d = StReqRead;
        end
      end
      StReqRead: begin
        if (dce_ready_i) begin
          state_d = (tracking_q && mpr_q && (phase_q == LastPhase)) ? StExit : StWait;
        end
      end
      StExit: begin
        if (dce_ready_i) begin
          state_d = StWait;
        end
      end
      StWait: begin
        if (result_valid_i) begin
          if (tracking_q) begin
            if (phase_q == LastPhase) begin
              state_d = StFinal;
            end else begin
              state_d = phy_wr_ready_i ? StReqRead : StWrite;
            end
          end else if (last_point) begin
            state_d = StFinish;
          end else begin
            state_d = pause_req ? StFinal : StWrite;
          end
        end
      end
      StFinish: begin
        if (finish_done_i) begin
          state_d = StFinal;
        end
      end
      StFinal: begin
        if (phy_wr_ready_i) begin
          state_d = StIdle;
        end
      end
      default: state_d = StIdle;
    endcase
    if (err) begin
      state_d = StIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      mode_q <= SweepLevel;
      tracking_q <= 1'b0;
      aborted_q <= 1'b0;
      paused_q <= 1'b0;
      pause_q <= 1'b0;
      pausing_q <= 1'b0;
      owner_q <= 1'b0;
      mpr_q <= 1'b0;
      done_q <= 1'b0;
      clear_q <= 1'b0;
      finish_q <= 1'b0;
      commit_q <= 1'b0;
      first_q <= 1'b0;
      tap_q <= '0;
      phase_q <= '0;
      wr_q <= '0;
      req_q <= '0;
    end else begin
      state_q  <= state_d;
      done_q   <= 1'b0;
      clear_q  <= 1'b0;
      finish_q <= 1'b0;
      commit_q <= 1'b0;
      pause_q  <= pause_req;

      case (state_q)
        StIdle: begin
          if (track_start_i) begin
            tracking_q <= 1'b1;
            aborted_q <= 1'b0;
            paused_q <= 1'b0;
            owner_q <= 1'b1;
            phase_q <= '0;
            mpr_q <= mpr_on_i;
            req_q <= mpr_on_i ? entry_req : '0;
          end else if (start_i) begin
            tracking_q <= 1'b0;
            aborted_q <= 1'b0;
            paused_q <= 1'b0;
            owner_q <= 1'b1;
            mode_q <= mode_i;
            clear_q <= 1'b1;
            first_q <= 1'b1;
            tap_q <= start_tap_i;
            wr_q <= sweep_write(
                mode_i,
                start_bit_mask,
                start_lane_mask,
                {MaxBits{start_tap_i}},
                {MaxLanes{start_tap_i}}
            );
          end else if (resume) begin
            paused_q <= 1'b0;
            owner_q <= 1'b1;
            tap_q <= next_tap;
            wr_q <= point_wr;
          end
        end
        StLoad: begin
          if (!req_q.valid || dce_ready_i) begin
            req_q.valid <= 1'b0;
            wr_q <= probe_wr;
          end
        end
        StWrite: begin
          if (phy_wr_ready_i) begin
            wr_q.valid <= 1'b0;
            req_q <= (!tracking_q && (mode_q == SweepWriteEye)) ? write_req : read_req;
          end
        end
        StReqWrite: begin
          if (dce_ready_i) begin
            req_q <= read_req;
          end
        end
        StReqRead: begin
          if (dce_ready_i) begin
            req_q.valid <= 1'b0;
            if (tracking_q && mpr_q && (phase_q == LastPhase)) begin
              req_q <= exit_req;
            end
          end
        end
        StExit: begin
          if (dce_ready_i) begin
            req_q.valid <= 1'b0;
          end
        end
        StWait: begin
          if (result_valid_i) begin
            first_q <= 1'b0;
            if (tracking_q) begin
              phase_q <= next_phase;
              if (phase_q == LastPhase) begin
                wr_q <= move_wr;
              end else if (phy_wr_ready_i) begin
                req_q <= read_req;
              end else begin
                wr_q <= probe_wr;
              end
            end else if (last_point) begin
              finish_q <= 1'b1;
            end else if (pause_req) begin
              pause_q <= 1'b0;
              pausing_q <= 1'b1;
              wr_q <= restore_wr;
            end else begin
              tap_q <= next_tap;
              wr_q  <= point_wr;
            end
          end
        end
        StFinish: begin
          if (finish_done_i) begin
            wr_q <= restore_wr;
          end
        end
        StFinal: begin
          if (phy_wr_ready_i) begin
            wr_q.valid <= 1'b0;
            owner_q <= 1'b0;
            done_q <= 1'b1;
            commit_q <= tracking_q;
            paused_q <= pausing_q;
            pausing_q <= 1'b0;
            pause_q <= 1'b0;
          end
        end
        default: ;
      endcase

      if (err) begin
        owner_q <= 1'b0;
        aborted_q <= aborted_q || (state_q != StIdle) || paused_q;
        paused_q <= 1'b0;
        pause_q <= 1'b0;
        pausing_q <= 1'b0;
        wr_q.valid <= 1'b0;
        req_q.valid <= 1'b0;
        done_q <= 1'b0;
        commit_q <= 1'b0;
        finish_q <= 1'b0;
      end
    end
  end

  // Lane masks. A resumed sweep keeps the mask of its start.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_lanes_q <= '0;
      track_lanes_q <= '0;
    end else if ((state_q == StIdle) && track_start_i) begin
      track_lanes_q <= start_lane_mask;
    end else if ((state_q == StIdle) && start_i) begin
      sweep_lanes_q <= start_lane_mask;
    end
  end

  // Saved codes: the swept class at sweep start, read DQ and gate for tracking
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saved_bits_q  <= '0;
      saved_lanes_q <= '0;
    end else if ((state_q == StIdle) && (track_start_i || start_i)) begin
      if (track_start_i) begin
        saved_bits_q  <= live_i.rd_dq;
        saved_lanes_q <= live_i.rd_gate;
      end else begin
        saved_bits_q  <= (mode_i == SweepReadEye) ? live_i.rd_dq : live_i.wr_dq;
        saved_lanes_q <= (mode_i == SweepLevel) ? live_i.wr_dqs : live_i.rd_gate;
      end
    end
  end

  assign dce_req_o = req_q;
  assign phy_wr_o = early_write ? probe_wr : wr_q;
  assign owner_o = owner_q;
  assign done_o = done_q;
  assign busy_o = (state_q != StIdle);
  assign tracking_o = tracking_q && (state_q != StIdle);
  assign aborted_o = aborted_q;
  assign paused_o = paused_q;
  assign pause_asked_o = pause_q;
  assign mode_o = mode_q;
  assign sweep_lanes_o = sweep_lanes_q;
  assign track_lanes_o = track_lanes_q;

  assign clear_o = clear_q;
  assign point_o = (state_q == StWait) && result_valid_i && !tracking_q && !err;
  assign tap_o = tap_q;
  assign first_o = first_q;
  assign last_o = last_point;
  assign finish_o = finish_q;

  assign dq_center_o = saved_bits_q;
  assign gate_center_o = saved_lanes_q;
  assign probe_o = (state_q == StWait) && result_valid_i && tracking_q && !err;
  assign phase_o = phase_q;
  assign commit_o = commit_q;

  // Assertions
  `CPT_ASSERT(WriteHeld_A,
              (phy_wr_o.valid && !phy_wr_ready_i && !err) |=> (phy_wr_o.valid && $stable(phy_wr_o)))
  `CPT_ASSERT(ReqHeld_A, (dce_req_o.valid && !dce_ready_i && !err) |=> (dce_req_o.valid && $stable
                         (dce_req_o)))
  `CPT_ASSERT(OwnerDuringRequests_A, dce_req_o.valid |-> owner_o)
  `CPT_ASSERT(OwnerDuringWrites_A, phy_wr_o.valid |-> owner_o)
  `CPT_ASSERT(NotWriteAndRequest_A, !(phy_wr_o.valid && dce_req_o.valid))
  `CPT_ASSERT(NoStartWhileBusy_A, busy_o |-> !(start_i || track_start_i))
  `CPT_ASSERT(DoneOnlyFromFinal_A, done_o |-> !owner_o)
  `CPT_ASSERT(PausedIdle_A, paused_o |-> (!busy_o && !owner_o))
  `CPT_ASSERT(PauseOnlySweeping_A, pause_asked_o |-> (busy_o && !tracking_q))
  `CPT_ASSERT(PausingSweep_A, pausing_q |-> (state_q == StFinal) && !tracking_q)
  `CPT_ASSERT(SweepLanesHeld_A, (sweeping || (paused_q && !start_i)) |=> $stable(sweep_lanes_q))
  `CPT_ASSERT(TrackLanesHeld_A, (busy_o && tracking_q) |=> $stable(track_lanes_q))
  `CPT_ASSERT_KNOWN(OwnerKnown_A, owner_o)
  `CPT_ASSERT_KNOWN(DoneKnown_A, done_o)
  `CPT_ASSERT(MrsOnlyTracking_A,
              (dce_req_o.valid && (dce_req_o.op == DceMrs)) |-> (tracking_q && mpr_q))
  `CPT_ASSERT(EarlyWriteTracking_A, early_write |-> !wr_q.valid)
  `CPT_COVER(EarlyWriteTaken_C, early_write && phy_wr_ready_i)
  `CPT_COVER(EarlyWriteHeld_C, early_write && !phy_wr_ready_i)
  `CPT_COVER(MprExitQueued_C, (state_q == StExit) && dce_ready_i)
  `CPT_COVER(AbortMidSweep_C, err && (state_q == StWait) && !tracking_q)
  `CPT_COVER(AbortMidTrack_C, err && (state_q == StWait) && tracking_q)
  `CPT_COVER(WriteBackpressure_C, phy_wr_o.valid && !phy_wr_ready_i)
  `CPT_COVER(Paused_C, done_o && paused_o)
  `CPT_COVER(Resumed_C, resume)
  `CPT_COVER(PauseAtLastPoint_C, pause_req && (state_q == StWait) && result_valid_i && last_point)
  `CPT_COVER(AbortWhilePaused_C, err && paused_q)
  `CPT_COVER(MaskWrittenMidSweep_C, sweeping && (lanes_i != sweep_lanes_q))

endmodule
