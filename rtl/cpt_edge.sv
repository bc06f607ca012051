// Edge search and tracking.
// Holds the sweep configuration and results behind SpaceEdge, runs the
// tracking interval timer, and joins the pass control, the sweep accumulation
// and the tracking votes.

`include "cpt_assert.svh"

module cpt_edge
  import cpt_pkg::*;
#(
    parameter  int unsigned NumLanes = MaxLanes,
    localparam int unsigned NumBits  = NumLanes * LaneBits
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  track_cfg_t  cfg_i,
    input  logic        start_i,
    input  sweep_mode_e mode_i,
    input  logic        track_start_i,
    input  grp_result_t result_i,
    output dce_req_t    dce_req_o,
    input  logic        dce_ready_i,
    output logic        owner_o,
    output phy_wr_t     phy_wr_o,
    input  logic        phy_wr_ready_i,
    input  phy_set_t    live_i,
    input  err_t        err_i,
    output logic        done_o,
    output logic        tick_o,
    input  ureg_req_t   ureg_req_i,
    output ureg_rsp_t   ureg_rsp_o
);

  localparam logic [MaxLanes-1:0] ActiveLanes = MaxLanes'((1 << NumLanes) - 1);
  localparam code_t EndTapReset = '1;
  localparam logic [7:0] BurstsReset = 8'd16;
  localparam code_t OffsetReset = 6'd4;
  localparam int unsigned ReadArrayBit = 8;
  localparam int unsigned VrefOnBit = 8;
  localparam int unsigned VrefClearBit = 9;
  localparam int unsigned PauseBit = 0;
  localparam int unsigned ResumeBit = 1;
  localparam int unsigned LoadBitOffsetsBit = 2;
  localparam int unsigned LoadLaneOffsetsBit = 3;
  localparam int unsigned MprOnBit = 15;
  localparam code_t CodeMax = '1;

  // Configuration
  code_t                                  start_tap_q;
  code_t                                  end_tap_q;
  logic              [         7:0]       bursts_q;
  logic                                   read_array_q;
  code_t                                  vref_index_q;
  logic                                   vref_on_q;
  logic              [MaxLanes-1:0]       lane_mask_q;
  logic              [         3:0]       bank_q;
  logic                                   mpr_on_q;
  logic              [MrValueW-1:0]       mpr_entry_q;
  logic              [MrValueW-1:0]       mpr_exit_q;
  logic              [MaxLanes-1:0]       lanes;
  logic              [MaxLanes-1:0]       sweep_lanes;
  logic              [MaxLanes-1:0]       track_lanes;

  // Tracking probe offsets
  code_t             [ MaxBits-1:0]       bit_offset_q;
  code_t             [MaxLanes-1:0]       lane_offset_q;
  logic                                   load_bit_offsets;
  logic                                   load_lane_offsets;

  // Pass control
  logic                                   busy;
  logic                                   tracking;
  logic                                   aborted;
  logic                                   paused;
  logic                                   pause_asked;
  logic                                   pause;
  logic                                   resume;
  sweep_mode_e                            mode;
  logic                                   clear;
  logic                                   point;
  code_t                                  tap;
  logic                                   first;
  logic                                   last;
  logic                                   finish;
  logic                                   finish_done;
  logic                                   probe;
  logic              [         1:0]       phase;
  logic                                   commit;
  logic                                   vref_clear;

  code_t             [ MaxBits-1:0]       dq_center;
  code_t             [MaxLanes-1:0]       gate_center;
  code_t             [ MaxBits-1:0]       dq_minus;
  code_t             [ MaxBits-1:0]       dq_plus;
  code_t             [ MaxBits-1:0]       dq_move;
  code_t             [MaxLanes-1:0]       gate_minus;
  code_t             [MaxLanes-1:0]       gate_plus;
  code_t             [MaxLanes-1:0]       gate_move;

  // Results
  edge_bit_result_t  [ MaxBits-1:0]       bit_result;
  edge_lane_result_t [MaxLanes-1:0]       lane_result;
  logic              [MaxLanes-1:0][31:0] vref_lane;
  edge_bit_result_t  [ MaxBits-1:0]       vref_bit;

  // Register access
  logic                                   ureg_sel;
  logic                                   ureg_wr;
  logic              [        11:0]       ureg_index;
  logic              [        31:0]       rdata;
  ureg_rsp_t                              ureg_rsp_q;

  // Tracking interval
  logic              [  TimerW-1:0]       tick_count_q;
  logic              [  TimerW-1:0]       tick_count_next;
  logic                                   tick_q;

  logic                                   unused_bits;

  // ---------------------------------------------------------------------------
  // Unit registers
  // ---------------------------------------------------------------------------

  // Field layouts beyond a plain code: EdgeIdxBursts [7:0] count (0 runs as 1),
  // [8] read eye from the array instead of MPR. EdgeIdxVrefIndex [5:0] index,
  // [8] keep Vref results, [9] clear them (write only). Vref results sit at
  // EdgeIdxVrefLane0 + lane and EdgeIdxVrefBit0 + bit.
  assign ureg_sel = ureg_req_i.valid && (ureg_req_i.addr.space == SpaceEdge);
  assign ureg_wr = ureg_sel && ureg_req_i.write;
  assign ureg_index = ureg_req_i.addr.index;
  assign vref_clear = ureg_wr && (ureg_index == EdgeIdxVrefIndex) && ureg_req_i.wdata[VrefClearBit];

  // EdgeIdxControl: [0] pause the running sweep after its current point,
  // [1] resume a paused sweep. Both are one-cycle requests, and a request the
  // unit cannot take (no sweep running, nothing paused) is dropped. [2] and
  // [3] load the probe offsets of the lanes in the mask from the results.
  assign pause = ureg_wr && (ureg_index == EdgeIdxControl) && ureg_req_i.wdata[PauseBit];
  assign resume = ureg_wr && (ureg_index == EdgeIdxControl) && ureg_req_i.wdata[ResumeBit];
  assign load_bit_offsets = ureg_wr && (ureg_index == EdgeIdxControl) &&
                            ureg_req_i.wdata[LoadBitOffsetsBit];
  assign load_lane_offsets = ureg_wr && (ureg_index == EdgeIdxControl) &&
                             ureg_req_i.wdata[LoadLaneOffsetsBit];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_tap_q <= '0;
      end_tap_q <= EndTapReset;
      bursts_q <= BurstsReset;
      read_array_q <= 1'b0;
      vref_index_q <= '0;
      vref_on_q <= 1'b0;
      lane_mask_q <= ActiveLanes;
      bank_q <= '0;
      mpr_on_q <= 1'b0;
      mpr_entry_q <= '0;
      mpr_exit_q <= '0;
    end else if (ureg_wr) begin
      case (ureg_index)
        EdgeIdxStartTap: start_tap_q <= ureg_req_i.wdata[DelayW-1:0];
        EdgeIdxEndTap: end_tap_q <= ureg_req_i.wdata[DelayW-1:0];
        EdgeIdxBursts: begin
          bursts_q <= ureg_req_i.wdata[7:0];
          read_array_q <= ureg_req_i.wdata[ReadArrayBit];
        end
        EdgeIdxVrefIndex: begin
          vref_index_q <= ureg_req_i.wdata[DelayW-1:0];
          vref_on_q <= ureg_req_i.wdata[VrefOnBit];
        end
        EdgeIdxLaneMask: lane_mask_q <= ureg_req_i.wdata[MaxLanes-1:0] & ActiveLanes;
        EdgeIdxBank: bank_q <= ureg_req_i.wdata[3:0];
        EdgeIdxMprEntry: begin
          mpr_entry_q <= ureg_req_i.wdata[MrValueW-1:0];
          mpr_on_q <= ureg_req_i.wdata[MprOnBit];
        end
        EdgeIdxMprExit: mpr_exit_q <= ureg_req_i.wdata[MrValueW-1:0];
        default: ;
      endcase
    end
  end

  assign lanes = lane_mask_q & ActiveLanes;

  // Probe offsets. EdgeIdxProbeOffset and EdgeIdxGateOffset write every bit or
  // every lane. A bit loads half its window at the kept Vref, (right - left) / 2,
  // which puts its minus probe on the window's left edge. A lane's gate offset
  // is cut to 63 less its first passing tap, because the gate job clamps the
  // placed code there.
  for (genvar b = 0; b < MaxBits; b++) begin : g_bit_offset
    logic  on;
    code_t half;

    assign on   = (b < NumBits) && lanes[b/LaneBits];
    assign half = code_t'((vref_bit[b].right - vref_bit[b].left) >> 1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bit_offset_q[b] <= OffsetReset;
      end else if (ureg_wr && (ureg_index == EdgeIdxProbeOffset)) begin
        bit_offset_q[b] <= ureg_req_i.wdata[DelayW-1:0];
      end else if (ureg_wr && (ureg_index == EdgeIdxBitOffset0 + 12'(b))) begin
        bit_offset_q[b] <= ureg_req_i.wdata[DelayW-1:0];
      end else if (load_bit_offsets && on && vref_bit[b].found) begin
        bit_offset_q[b] <= half;
      end
    end
  end

  for (genvar l = 0; l < MaxLanes; l++) begin : g_lane_offset
    logic  on;
    code_t room;

    assign on   = (l < NumLanes) && lanes[l];
    assign room = CodeMax - lane_result[l].tap;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lane_offset_q[l] <= OffsetReset;
      end else if (ureg_wr && (ureg_index == EdgeIdxGateOffset)) begin
        lane_offset_q[l] <= ureg_req_i.wdata[DelayW-1:0];
      end else if (ureg_wr && (ureg_index == EdgeIdxLaneOffset0 + 12'(l))) begin
        lane_offset_q[l] <= ureg_req_i.wdata[DelayW-1:0];
      end else if (load_lane_offsets && on && lane_result[l].found &&
                   (room < lane_offset_q[l])) begin
        lane_offset_q[l] <= room;
      end
    end
  end

  // Status: [0] busy, [1] tracking, [2] last pass aborted, [3] sweep paused,
  // [7:4] last sweep mode
  always_comb begin
    rdata = '0;
    case (ureg_index)
      EdgeIdxStartTap: rdata[DelayW-1:0] = start_tap_q;
      EdgeIdxEndTap: rdata[DelayW-1:0] = end_tap_q;
      EdgeIdxBursts: rdata[ReadArrayBit:0] = {read_array_q, bursts_q};
      EdgeIdxVrefIndex: begin
        rdata[DelayW-1:0] = vref_index_q;
        rdata[VrefOnBit]  = vref_on_q;
      end
      EdgeIdxLaneMask: rdata[MaxLanes-1:0] = lane_mask_q;
      EdgeIdxProbeOffset: rdata[DelayW-1:0] = bit_offset_q[0];
      EdgeIdxBank: rdata[3:0] = bank_q;
      EdgeIdxGateOffset: rdata[DelayW-1:0] = lane_offset_q[0];
      EdgeIdxMprEntry: begin
        rdata[MrValueW-1:0] = mpr_entry_q;
        rdata[MprOnBit] = mpr_on_q;
      end
      EdgeIdxMprExit: rdata[MrValueW-1:0] = mpr_exit_q;
      EdgeIdxControl: rdata[PauseBit] = pause_asked;
      EdgeIdxStatus: rdata[7:0] = {mode, paused, aborted, tracking, busy};
      // Result tables: the index hits at most one entry, so an OR of the
      // entries gives a flat AND-OR rather than a chain of 90 muxes
      default: begin
        for (int unsigned b = 0; b < NumBits; b++) begin
          rdata |= (ureg_index == EdgeIdxBit0 + 12'(b)) ? bit_result[b] : '0;
          rdata |= (ureg_index == EdgeIdxVrefBit0 + 12'(b)) ? vref_bit[b] : '0;
          rdata[DelayW-1:0] |= (ureg_index == EdgeIdxBitOffset0 + 12'(b)) ? bit_offset_q[b] : '0;
        end
        for (int unsigned l = 0; l < NumLanes; l++) begin
          rdata |= (ureg_index == EdgeIdxLane0 + 12'(l)) ? lane_result[l] : '0;
          rdata |= (ureg_index == EdgeIdxVrefLane0 + 12'(l)) ? vref_lane[l] : '0;
          rdata[DelayW-1:0] |= (ureg_index == EdgeIdxLaneOffset0 + 12'(l)) ? lane_offset_q[l] : '0;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ureg_rsp_q <= '0;
    end else begin
      ureg_rsp_q.valid <= ureg_sel && !ureg_req_i.write;
      ureg_rsp_q.rdata <= (ureg_sel && !ureg_req_i.write) ? rdata : '0;
    end
  end

  assign ureg_rsp_o = ureg_rsp_q;

  // ---------------------------------------------------------------------------
  // Tracking interval: a tick every cfg_i.interval cycles while enabled; an
  // interval of zero never ticks
  // ---------------------------------------------------------------------------

  assign tick_count_next = tick_count_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_count_q <= '0;
      tick_q <= 1'b0;
    end else begin
      tick_q <= 1'b0;
      if (!cfg_i.enable || (cfg_i.interval == '0)) begin
        tick_count_q <= '0;
      end else if (tick_count_next >= cfg_i.interval) begin
        tick_count_q <= '0;
        tick_q <= 1'b1;
      end else begin
        tick_count_q <= tick_count_next;
      end
    end
  end

  assign tick_o = tick_q;

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------

  cpt_edge_point #(
      .NumLanes(NumLanes)
  ) u_point (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .mode_i        (mode_i),
      .track_start_i (track_start_i),
      .pause_i       (pause),
      .resume_i      (resume),
      .lanes_i       (lanes),
      .start_tap_i   (start_tap_q),
      .end_tap_i     (end_tap_q),
      .bursts_i      (bursts_q),
      .read_array_i  (read_array_q),
      .probe_bursts_i(cfg_i.probe_bursts),
      .bank_i        (bank_q),
      .mpr_on_i      (mpr_on_q),
      .mpr_entry_i   (mpr_entry_q),
      .mpr_exit_i    (mpr_exit_q),
      .result_valid_i(result_i.valid),
      .dce_req_o     (dce_req_o),
      .dce_ready_i   (dce_ready_i),
      .owner_o       (owner_o),
      .phy_wr_o      (phy_wr_o),
      .phy_wr_ready_i(phy_wr_ready_i),
      .live_i        (live_i),
      .err_i         (err_i),
      .done_o        (done_o),
      .busy_o        (busy),
      .tracking_o    (tracking),
      .aborted_o     (aborted),
      .paused_o      (paused),
      .pause_asked_o (pause_asked),
      .mode_o        (mode),
      .sweep_lanes_o (sweep_lanes),
      .track_lanes_o (track_lanes),
      .clear_o       (clear),
      .point_o       (point),
      .tap_o         (tap),
      .first_o       (first),
      .last_o        (last),
      .finish_o      (finish),
      .finish_done_i (finish_done),
      .dq_center_o   (dq_center),
      .gate_center_o (gate_center),
      .probe_o       (probe),
      .phase_o       (phase),
      .commit_o      (commit),
      .dq_minus_i    (dq_minus),
      .dq_plus_i     (dq_plus),
      .dq_move_i     (dq_move),
      .gate_minus_i  (gate_minus),
      .gate_plus_i   (gate_plus),
      .gate_move_i   (gate_move)
  );

  cpt_edge_sweep #(
      .NumLanes(NumLanes)
  ) u_sweep (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .mode_i       (mode),
      .lanes_i      (sweep_lanes),
      .start_tap_i  (start_tap_q),
      .end_tap_i    (end_tap_q),
      .clear_i      (clear),
      .point_i      (point),
      .tap_i        (tap),
      .first_i      (first),
      .last_i       (last),
      .bit_pass_i   (result_i.bit_pass),
      .lane_pass_i  (result_i.lane_pass),
      .finish_i     (finish),
      .vref_on_i    (vref_on_q),
      .vref_index_i (vref_index_q),
      .vref_clear_i (vref_clear),
      .finish_done_o(finish_done),
      .bit_result_o (bit_result),
      .lane_result_o(lane_result),
      .vref_lane_o  (vref_lane),
      .vref_bit_o   (vref_bit)
  );

  // A sweep start clears the vote counters because it may move the centers
  cpt_edge_track #(
      .NumLanes(NumLanes)
  ) u_track (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .lanes_i      (track_lanes),
      .dq_offset_i  (bit_offset_q),
      .gate_offset_i(lane_offset_q),
      .hysteresis_i (cfg_i.hysteresis),
      .dq_center_i  (dq_center),
      .gate_center_i(gate_center),
      .clear_i      (clear),
      .probe_i      (probe),
      .phase_i      (phase),
      .bit_pass_i   (result_i.bit_pass),
      .lane_pass_i  (result_i.lane_pass),
      .commit_i     (commit),
      .dq_minus_o   (dq_minus),
      .dq_plus_o    (dq_plus),
      .dq_move_o    (dq_move),
      .gate_minus_o (gate_minus),
      .gate_plus_o  (gate_plus),
      .gate_move_o  (gate_move)
  );

  assign unused_bits = ^{ureg_req_i.wdata, cfg_i.grant_bound, result_i.all_pass, result_i.any_pass};

  // Assertions
  `CPT_ASSERT_KNOWN(TickKnown_A, tick_o)
  `CPT_ASSERT(TickOnlyEnabled_A, tick_o |-> cfg_i.enable || $past(cfg_i.enable))
  `CPT_COVER(Tick_C, tick_o)

endmodule
