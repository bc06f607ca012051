// Capture compare and group accumulation.
// A capture is compared per bit over the eight beats in the cycle it arrives,
// and the hits are counted per bit and per lane in the next stage. At the
// group's last capture the counts meet the threshold and the result is
// registered, so it is seen two cycles after the capture.

`include "cpt_assert.svh"

module cpt_pat_cmp
  import cpt_pkg::*;
#(
    parameter  int unsigned NumLanes = MaxLanes,
    localparam int unsigned NumBits  = NumLanes * LaneBits
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      valid_i,
    input  desc_kind_e                                kind_i,
    input  logic                                      first_i,
    input  logic                                      last_i,
    input  logic        [BurstBeats-1:0][MaxBits-1:0] data_i,
    input  logic        [BurstBeats-1:0][MaxBits-1:0] expect_i,
    input  logic        [  MaxLanes-1:0]              gate_i,
    input  logic        [           7:0]              threshold_i,
    input  logic                                      drop_i,
    output grp_result_t                               result_o
);

  localparam int unsigned CountW = 8;
  localparam int unsigned Majority = 5;

  typedef logic [CountW-1:0] count_t;

  // Stage 1: per-bit hits and per-lane samples
  logic                       hit_valid_q;
  logic                       hit_first_q;
  logic                       hit_last_q;
  logic        [ MaxBits-1:0] hit_q;
  logic        [MaxLanes-1:0] sample_q;
  logic        [ MaxBits-1:0] hit_d;
  logic        [MaxLanes-1:0] sample_d;

  // Stage 2: counts and result
  logic                       open_q;
  count_t                     bursts_q;
  count_t      [ MaxBits-1:0] bit_count_q;
  count_t      [MaxLanes-1:0] lane_count_q;
  count_t                     bursts_d;
  count_t      [ MaxBits-1:0] bit_count_d;
  count_t      [MaxLanes-1:0] lane_count_d;
  logic                       restart;
  logic        [ MaxBits-1:0] bit_pass_d;
  logic        [MaxLanes-1:0] lane_pass_d;
  grp_result_t                result_q;

  // Stage 1, in the capture cycle: a burst is clean for a bit when all eight beats match. Leveling
  // feedback takes beat 0 of every bit, and its lane sample is the majority of
  // the lane's eight bits.
  always_comb begin
    hit_d = '0;
    sample_d = '0;
    for (int unsigned bit_idx = 0; bit_idx < NumBits; bit_idx++) begin
      logic mismatch;
      mismatch = 1'b0;
      for (int unsigned beat = 0; beat < BurstBeats; beat++) begin
        mismatch |= data_i[beat][bit_idx] ^ expect_i[beat][bit_idx];
      end
      hit_d[bit_idx] = (kind_i == DescLevel) ? data_i[0][bit_idx] : !mismatch;
    end
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      logic [3:0] ones;
      ones = '0;
      for (int unsigned j = 0; j < LaneBits; j++) begin
        ones += 4'(data_i[0][lane*LaneBits+j]);
      end
      sample_d[lane] = (kind_i == DescLevel) ? (ones >= 4'(Majority)) : gate_i[lane];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_valid_q <= 1'b0;
      hit_first_q <= 1'b0;
      hit_last_q <= 1'b0;
      hit_q <= '0;
      sample_q <= '0;
    end else begin
      // The data loads in every cycle, because stage 2 reads it only after a
      // valid capture. That keeps the capture strobe off 90 enables.
      hit_valid_q <= valid_i && !drop_i;
      hit_first_q <= first_i;
      hit_last_q <= last_i;
      hit_q <= hit_d;
      sample_q <= sample_d;
    end
  end

  // Stage 2: counts saturate; a first capture, or one with no group open,
  // starts a new group
  assign restart = hit_first_q || !open_q;

  function automatic count_t count_add(count_t count, logic hit, logic start);
    if (start) begin
      return count_t'(hit);
    end
    if (count == '1) begin
      return count;
    end
    return count + count_t'(hit);
  endfunction

  // Threshold 0 means more than half of the group's bursts
  function automatic logic meets(count_t count, count_t bursts, logic [7:0] threshold);
    if (threshold == '0) begin
      return {count, 1'b0} > {1'b0, bursts};
    end
    return count >= threshold;
  endfunction

  always_comb begin
    bursts_d = count_add(bursts_q, 1'b1, restart);
    for (int unsigned bit_idx = 0; bit_idx < MaxBits; bit_idx++) begin
      bit_count_d[bit_idx] = count_add(bit_count_q[bit_idx], hit_q[bit_idx], restart);
      bit_pass_d[bit_idx] = (bit_idx < NumBits) &&
          meets(bit_count_d[bit_idx], bursts_d, threshold_i);
    end
    for (int unsigned lane = 0; lane < MaxLanes; lane++) begin
      lane_count_d[lane] = count_add(lane_count_q[lane], sample_q[lane], restart);
      lane_pass_d[lane]  = (lane < NumLanes) && meets(lane_count_d[lane], bursts_d, threshold_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      bursts_q <= '0;
      bit_count_q <= '0;
      lane_count_q <= '0;
      result_q <= '0;
    end else begin
      result_q.valid <= 1'b0;
      if (drop_i) begin
        open_q <= 1'b0;
      end else if (hit_valid_q) begin
        open_q <= !hit_last_q;
        bursts_q <= bursts_d;
        bit_count_q <= bit_count_d;
        lane_count_q <= lane_count_d;
        if (hit_last_q) begin
          result_q.valid <= 1'b1;
          result_q.bit_pass <= bit_pass_d;
          result_q.lane_pass <= lane_pass_d;
          result_q.all_pass <= &bit_pass_d[NumBits-1:0];
          result_q.any_pass <= |bit_pass_d;
        end
      end
    end
  end

  assign result_o = result_q;

  // Assertions
  `CPT_ASSERT_KNOWN(ResultValidKnown_A, result_o.valid)
  if (NumLanes < MaxLanes) begin : g_inactive
    `CPT_ASSERT(InactiveBitsZero_A, result_o.bit_pass[MaxBits-1:NumBits] == '0)
    `CPT_ASSERT(InactiveLanesZero_A, result_o.lane_pass[MaxLanes-1:NumLanes] == '0)
  end
  `CPT_ASSERT(ResultAfterCapture_A, !(hit_valid_q && hit_last_q) |=> !result_o.valid)
  `CPT_COVER(GroupPass_C, result_o.valid && result_o.all_pass)
  `CPT_COVER(GroupPartial_C, result_o.valid && result_o.any_pass && !result_o.all_pass)

endmodule
