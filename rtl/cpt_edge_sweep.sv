// Sweep result accumulation.
// Every point updates, in parallel, the running and longest passing run of each
// bit (eye modes) or the leveling and gate transition of each lane. When a
// sweep finishes, a three-stage pipeline forms each lane's smallest bit window
// and keeps the Vref index at which that window was widest.

`include "cpt_assert.svh"

module cpt_edge_sweep
  import cpt_pkg::*;
#(
  parameter int unsigned NumLanes = MaxLanes,
  localparam int unsigned NumBits = NumLanes * LaneBits
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  sweep_mode_e                         mode_i,
  input  logic [MaxLanes-1:0]                 lanes_i,
  input  code_t                               start_tap_i,
  input  code_t                               end_tap_i,
  input  logic                                clear_i,
  input  logic                                point_i,
  input  code_t                               tap_i,
  input  logic                                first_i,
  input  logic                                last_i,
  input  logic [MaxBits-1:0]                  bit_pass_i,
  input  logic [MaxLanes-1:0]                 lane_pass_i,
  input  logic                                finish_i,
  input  logic                                vref_on_i,
  input  code_t                               vref_index_i,
  input  logic                                vref_clear_i,
  output logic                                finish_done_o,
  output edge_bit_result_t [MaxBits-1:0]      bit_result_o,
  output edge_lane_result_t [MaxLanes-1:0]    lane_result_o,
  output logic [MaxLanes-1:0][31:0]           vref_lane_o,
  output edge_bit_result_t [MaxBits-1:0]      vref_bit_o
);

  localparam int unsigned LenW = DelayW + 1;

  typedef logic [LenW-1:0] len_t;

  typedef struct packed {
    code_t left;
    code_t right;
    len_t  len;
    logic  at_zero;
    logic  at_last;
  } run_t;

  typedef struct packed {
    code_t tap;
    logic  found;
    logic  at_zero;
    logic  at_last;
  } lane_res_t;

  typedef struct packed {
    code_t index;
    len_t  width;
  } vref_best_t;

  logic eye_mode;
  logic lane_mode;
  logic [MaxBits-1:0] bit_on;

  // Per-bit runs
  len_t [MaxBits-1:0]  run_len_q;
  code_t [MaxBits-1:0] run_left_q;
  run_t [MaxBits-1:0]  best_q;

  // Per-lane transitions
  logic [MaxLanes-1:0]      prev_q;
  logic [MaxLanes-1:0]      start_pass_q;
  logic [MaxLanes-1:0]      trans_q;
  code_t [MaxLanes-1:0]     trans_tap_q;
  lane_res_t [MaxLanes-1:0] lane_res_q;

  // Vref pipeline
  logic                              stage1_q;
  logic                              stage2_q;
  logic                              stage3_q;
  len_t [MaxBits-1:0]                window_q;
  len_t [MaxLanes-1:0][1:0]          pair_min_q;
  vref_best_t [MaxLanes-1:0]         vref_best_q;
  run_t [MaxBits-1:0]                vref_run_q;
  logic [MaxLanes-1:0]               better;

  assign eye_mode = (mode_i == SweepReadEye) || (mode_i == SweepWriteEye);
  assign lane_mode = (mode_i == SweepLevel) || (mode_i == SweepGate);

  for (genvar b = 0; b < MaxBits; b++) begin : g_bit_on
    assign bit_on[b] = (b < NumBits) && lanes_i[b/LaneBits];
  end

  function automatic len_t len_min(len_t a, len_t b);
    return (a < b) ? a : b;
  endfunction

  // ---------------------------------------------------------------------------
  // Eye modes: longest passing run per bit, the first of equal runs kept
  // ---------------------------------------------------------------------------

  for (genvar b = 0; b < MaxBits; b++) begin : g_bit
    logic  pass;
    len_t  run_len_d;
    code_t run_left_d;
    logic  longer;

    assign pass = bit_pass_i[b];
    assign run_len_d = !pass ? '0 : (first_i ? len_t'(1) : run_len_q[b] + 1'b1);
    assign run_left_d = (pass && (first_i || (run_len_q[b] == '0))) ? tap_i : run_left_q[b];
    assign longer = pass && (first_i || (run_len_d > best_q[b].len));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        run_len_q[b] <= '0;
        run_left_q[b] <= '0;
        best_q[b] <= '0;
      end else if (clear_i && eye_mode && bit_on[b]) begin
        run_len_q[b] <= '0;
        run_left_q[b] <= '0;
        best_q[b] <= '0;
      end else if (point_i && eye_mode && bit_on[b]) begin
        run_len_q[b] <= run_len_d;
        run_left_q[b] <= run_left_d;
        if (longer) begin
          best_q[b] <= '{
            left: run_left_d,
            right: tap_i,
            len: run_len_d,
            at_zero: (run_left_d == start_tap_i),
            at_last: (tap_i == end_tap_i)
          };
        end else if (first_i) begin
          best_q[b] <= '0;
        end
      end
    end

    assign bit_result_o[b] = '{
      unused: '0,
      found: (best_q[b].len != '0),
      at_last: best_q[b].at_last,
      at_zero: best_q[b].at_zero,
      pad_b: '0,
      right: best_q[b].right,
      pad_a: '0,
      left: best_q[b].left
    };
  end

  // ---------------------------------------------------------------------------
  // Leveling and gate: the first 0-to-1 transition per lane. Without one, a
  // passing start tap is reported with at_zero, and a lane that never passed
  // reports the end tap with found low and at_last.
  // ---------------------------------------------------------------------------

  for (genvar l = 0; l < MaxLanes; l++) begin : g_lane
    logic      lane_on;
    logic      pass;
    logic      start_pass_d;
    logic      trans_d;
    code_t     trans_tap_d;
    lane_res_t final_d;

    assign lane_on = (l < NumLanes) && lanes_i[l];
    assign pass = lane_pass_i[l];
    assign start_pass_d = first_i ? pass : start_pass_q[l];
    assign trans_d = !first_i && (trans_q[l] || (!prev_q[l] && pass));
    assign trans_tap_d = (!first_i && !trans_q[l] && !prev_q[l] && pass) ? tap_i :
                                                                           trans_tap_q[l];

    always_comb begin
      if (trans_d) begin
        final_d = '{tap: trans_tap_d, found: 1'b1, at_zero: 1'b0,
                    at_last: (trans_tap_d == end_tap_i)};
      end else if (start_pass_d) begin
        final_d = '{tap: start_tap_i, found: 1'b1, at_zero: 1'b1,
                    at_last: (start_tap_i == end_tap_i)};
      end else begin
        final_d = '{tap: tap_i, found: 1'b0, at_zero: 1'b0, at_last: 1'b1};
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        prev_q[l] <= 1'b0;
        start_pass_q[l] <= 1'b0;
        trans_q[l] <= 1'b0;
        trans_tap_q[l] <= '0;
        lane_res_q[l] <= '0;
      end else if (clear_i && lane_mode && lane_on) begin
        prev_q[l] <= 1'b0;
        start_pass_q[l] <= 1'b0;
        trans_q[l] <= 1'b0;
        trans_tap_q[l] <= '0;
        lane_res_q[l] <= '0;
      end else if (point_i && lane_mode && lane_on) begin
        prev_q[l] <= pass;
        start_pass_q[l] <= start_pass_d;
        trans_q[l] <= trans_d;
        trans_tap_q[l] <= trans_tap_d;
        if (last_i) begin
          lane_res_q[l] <= final_d;
        end
      end
    end

    assign lane_result_o[l] = '{
      unused: '0,
      found: lane_res_q[l].found,
      pad: 1'b0,
      at_last: lane_res_q[l].at_last,
      at_zero: lane_res_q[l].at_zero,
      tap: lane_res_q[l].tap
    };
  end

  // ---------------------------------------------------------------------------
  // Two-dimensional Vref: window per bit, pairwise minimum, then the lane
  // minimum against the best so far
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_q <= 1'b0;
      stage2_q <= 1'b0;
      stage3_q <= 1'b0;
    end else begin
      stage1_q <= finish_i;
      stage2_q <= stage1_q;
      stage3_q <= stage2_q;
    end
  end

  // Stage 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= '0;
    end else if (finish_i) begin
      for (int unsigned b = 0; b < MaxBits; b++) begin
        window_q[b] <= (best_q[b].len != '0) ?
                       (len_t'(best_q[b].right) - len_t'(best_q[b].left) + 1'b1) : '0;
      end
    end
  end

  // Stage 2: minimum of four pairs, then of two
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_min_q <= '0;
    end else if (stage1_q) begin
      for (int unsigned l = 0; l < MaxLanes; l++) begin
        for (int unsigned h = 0; h < 2; h++) begin
          pair_min_q[l][h] <= len_min(len_min(window_q[l*LaneBits+4*h], window_q[l*LaneBits+4*h+1]),
                                      len_min(window_q[l*LaneBits+4*h+2], window_q[l*LaneBits+4*h+3]));
        end
      end
    end
  end

  // Stage 3
  always_comb begin
    for (int unsigned l = 0; l < MaxLanes; l++) begin
      better[l] = stage3_q && eye_mode && vref_on_i && (l < NumLanes) && lanes_i[l] &&
                  (len_min(pair_min_q[l][0], pair_min_q[l][1]) > vref_best_q[l].width);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vref_best_q <= '0;
      vref_run_q <= '0;
    end else if (vref_clear_i) begin
      vref_best_q <= '0;
      vref_run_q <= '0;
    end else begin
      for (int unsigned l = 0; l < MaxLanes; l++) begin
        if (better[l]) begin
          vref_best_q[l] <= '{index: vref_index_i,
                              width: len_min(pair_min_q[l][0], pair_min_q[l][1])};
          for (int unsigned j = 0; j < LaneBits; j++) begin
            vref_run_q[l*LaneBits+j] <= best_q[l*LaneBits+j];
          end
        end
      end
    end
  end

  assign finish_done_o = stage3_q;

  // Vref lane layout: [5:0] index, [14:8] smallest bit window, [16] found
  for (genvar l = 0; l < MaxLanes; l++) begin : g_vref_lane
    always_comb begin
      vref_lane_o[l] = '0;
      vref_lane_o[l][DelayW-1:0] = vref_best_q[l].index;
      vref_lane_o[l][8+:LenW] = vref_best_q[l].width;
      vref_lane_o[l][16] = (vref_best_q[l].width != '0);
    end
  end

  for (genvar b = 0; b < MaxBits; b++) begin : g_vref_bit
    assign vref_bit_o[b] = '{
      unused: '0,
      found: (vref_run_q[b].len != '0),
      at_last: vref_run_q[b].at_last,
      at_zero: vref_run_q[b].at_zero,
      pad_b: '0,
      right: vref_run_q[b].right,
      pad_a: '0,
      left: vref_run_q[b].left
    };
  end

  // Assertions
  `CPT_ASSERT(PointNotWithFinish_A, !(point_i && finish_i))
  `CPT_ASSERT(ClearNotWithPoint_A, !(clear_i && point_i))
  `CPT_ASSERT(RunOrdered_A, best_q[0].right >= best_q[0].left)
  `CPT_COVER(EdgeAtZero_C, point_i && last_i && eye_mode && best_q[0].at_zero)
  `CPT_COVER(VrefBetter_C, |better)

endmodule
