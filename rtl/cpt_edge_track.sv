// Tracking probes, votes and hysteresis.
// The probe codes are the pass's saved centers moved by each bit's or each
// lane's own offset, clamped to the code range. After the four probes each tracked delay
// votes toward the side that passed when the other failed, and it moves one tap
// once its run of equal votes reaches the hysteresis count.

`include "cpt_assert.svh"

module cpt_edge_track
  import cpt_pkg::*;
#(
    parameter  int unsigned NumLanes = MaxLanes,
    localparam int unsigned NumBits  = NumLanes * LaneBits
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic  [MaxLanes-1:0] lanes_i,
    input  code_t [ MaxBits-1:0] dq_offset_i,
    input  code_t [MaxLanes-1:0] gate_offset_i,
    input  logic  [         3:0] hysteresis_i,
    input  code_t [ MaxBits-1:0] dq_center_i,
    input  code_t [MaxLanes-1:0] gate_center_i,
    input  logic                 clear_i,
    input  logic                 probe_i,
    input  logic  [         1:0] phase_i,
    input  logic  [ MaxBits-1:0] bit_pass_i,
    input  logic  [MaxLanes-1:0] lane_pass_i,
    input  logic                 commit_i,
    output code_t [ MaxBits-1:0] dq_minus_o,
    output code_t [ MaxBits-1:0] dq_plus_o,
    output code_t [ MaxBits-1:0] dq_move_o,
    output code_t [MaxLanes-1:0] gate_minus_o,
    output code_t [MaxLanes-1:0] gate_plus_o,
    output code_t [MaxLanes-1:0] gate_move_o
);

  localparam int unsigned NumDelays = MaxBits + MaxLanes;
  localparam int unsigned VoteW = 4;
  localparam code_t CodeMax = '1;

  typedef logic [VoteW-1:0] vote_count_t;

  // Probe outcomes: DQ minus, DQ plus, gate minus, gate plus
  logic        [  MaxBits-1:0] dq_minus_pass_q;
  logic        [  MaxBits-1:0] dq_plus_pass_q;
  logic        [ MaxLanes-1:0] gate_minus_pass_q;
  logic        [ MaxLanes-1:0] gate_plus_pass_q;

  // Per-delay hysteresis: DQ bits first, then gates
  logic        [NumDelays-1:0] tracked;
  logic        [NumDelays-1:0] minus_pass;
  logic        [NumDelays-1:0] plus_pass;
  code_t       [NumDelays-1:0] center;
  code_t       [NumDelays-1:0] moved;
  logic        [NumDelays-1:0] dir_up_q;
  logic        [NumDelays-1:0] dir_up_d;
  vote_count_t [NumDelays-1:0] votes_q;
  vote_count_t [NumDelays-1:0] votes_d;
  vote_count_t                 needed;

  function automatic code_t code_sub(code_t code, code_t offset);
    return (code < offset) ? '0 : code - offset;
  endfunction

  function automatic code_t code_add(code_t code, code_t offset);
    logic [DelayW:0] sum;
    sum = {1'b0, code} + {1'b0, offset};
    return sum[DelayW] ? CodeMax : sum[DelayW-1:0];
  endfunction

  // Probe codes
  for (genvar b = 0; b < MaxBits; b++) begin : g_dq_probe
    assign dq_minus_o[b] = code_sub(dq_center_i[b], dq_offset_i[b]);
    assign dq_plus_o[b]  = code_add(dq_center_i[b], dq_offset_i[b]);
  end

  for (genvar l = 0; l < MaxLanes; l++) begin : g_gate_probe
    assign gate_minus_o[l] = code_sub(gate_center_i[l], gate_offset_i[l]);
    assign gate_plus_o[l]  = code_add(gate_center_i[l], gate_offset_i[l]);
  end

  // Probe outcomes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dq_minus_pass_q <= '0;
      dq_plus_pass_q <= '0;
      gate_minus_pass_q <= '0;
      gate_plus_pass_q <= '0;
    end else if (probe_i) begin
      case (phase_i)
        2'd0: dq_minus_pass_q <= bit_pass_i;
        2'd1: dq_plus_pass_q <= bit_pass_i;
        2'd2: gate_minus_pass_q <= lane_pass_i;
        default: gate_plus_pass_q <= lane_pass_i;
      endcase
    end
  end

  // The last probe's outcome is used as it arrives, so the move write can be
  // loaded in the same cycle
  assign minus_pass = {gate_minus_pass_q, dq_minus_pass_q};
  assign plus_pass = {
    (probe_i && (phase_i == 2'd3)) ? lane_pass_i : gate_plus_pass_q, dq_plus_pass_q
  };
  assign center = {gate_center_i, dq_center_i};
  assign needed = (hysteresis_i == '0) ? vote_count_t'(1) : hysteresis_i;

  for (genvar b = 0; b < MaxBits; b++) begin : g_dq_tracked
    assign tracked[b] = (b < NumBits) && lanes_i[b/LaneBits];
  end

  for (genvar l = 0; l < MaxLanes; l++) begin : g_gate_tracked
    assign tracked[MaxBits+l] = (l < NumLanes) && lanes_i[l];
  end

  // Votes and moves
  for (genvar d = 0; d < NumDelays; d++) begin : g_delay
    logic        vote_up;
    logic        vote_down;
    logic        same_dir;
    vote_count_t run;
    logic        move;

    assign vote_up   = plus_pass[d] && !minus_pass[d];
    assign vote_down = minus_pass[d] && !plus_pass[d];
    assign same_dir  = (votes_q[d] != '0) && (dir_up_q[d] == vote_up);

    always_comb begin
      if (!vote_up && !vote_down) begin
        run = '0;
      end else if (same_dir) begin
        run = (votes_q[d] == '1) ? votes_q[d] : votes_q[d] + 1'b1;
      end else begin
        run = vote_count_t'(1);
      end
    end

    assign move = tracked[d] && (vote_up || vote_down) && (run >= needed);
    assign votes_d[d] = move ? '0 : run;
    assign dir_up_d[d] = (vote_up || vote_down) ? vote_up : dir_up_q[d];

    always_comb begin
      moved[d] = center[d];
      if (move && vote_up && (center[d] != CodeMax)) begin
        moved[d] = center[d] + 1'b1;
      end else if (move && vote_down && (center[d] != '0)) begin
        moved[d] = center[d] - 1'b1;
      end
    end
  end

  assign dq_move_o   = moved[MaxBits-1:0];
  assign gate_move_o = moved[NumDelays-1:MaxBits];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dir_up_q <= '0;
      votes_q  <= '0;
    end else if (clear_i) begin
      dir_up_q <= '0;
      votes_q  <= '0;
    end else if (commit_i) begin
      for (int unsigned d = 0; d < NumDelays; d++) begin
        if (tracked[d]) begin
          dir_up_q[d] <= dir_up_d[d];
          votes_q[d]  <= votes_d[d];
        end
      end
    end
  end

  // Assertions
  `CPT_ASSERT(ProbeNotWithCommit_A, !(probe_i && commit_i))
  `CPT_COVER(MoveUp_C, commit_i && (dq_move_o[0] > dq_center_i[0]))
  `CPT_COVER(MoveDown_C, commit_i && (dq_move_o[0] < dq_center_i[0]))

endmodule
