// Sequencer call stack: four return addresses, saturating depth

module cpt_seq_stack
  import cpt_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              clear_i,
    input  logic              push_i,
    input  logic              pop_i,
    input  logic [   PcW-1:0] push_pc_i,
    output logic [   PcW-1:0] top_o,
    output logic [DepthW-1:0] depth_o,
    output logic [DepthW-1:0] depth_next_o
);

  `include "cpt_assert.svh"

  logic [CallDepth-1:0][PcW-1:0] entries_q;
  logic [   DepthW-1:0]          depth_q;
  logic                          push_ok;
  logic                          pop_ok;

  // A push at full depth or a pop at depth zero leaves the stack as it is; the
  // checker raises the stack error from the call or return and the depth.
  assign push_ok = push_i && (depth_q < DepthW'(CallDepth));
  assign pop_ok  = pop_i && (depth_q != '0);

  always_comb begin
    depth_next_o = depth_q;
    if (clear_i) begin
      depth_next_o = '0;
    end else if (push_ok) begin
      depth_next_o = depth_q + DepthW'(1);
    end else if (pop_ok) begin
      depth_next_o = depth_q - DepthW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q <= '0;
      depth_q   <= '0;
    end else begin
      depth_q <= depth_next_o;
      if (push_ok && !clear_i) begin
        entries_q[depth_q[DepthW-2:0]] <= push_pc_i;
      end
    end
  end

  // Top of stack; entry 0 at depth zero, which only an underflowing return uses
  always_comb begin
    top_o = entries_q[0];
    if (depth_q != '0) begin
      top_o = entries_q[2'(depth_q-DepthW'(1))];
    end
  end

  assign depth_o = depth_q;

  `CPT_ASSERT(DepthBound, depth_q <= DepthW'(CallDepth))
  `CPT_ASSERT(PushPopExclusive, !(push_i && pop_i))

endmodule
