// Signature and adjusting registers with the four-deep signature stack

module cpt_cfc_sig
  import cpt_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              clear_i,
    input  logic              check_i,
    input  logic              dist_valid_i,
    input  logic [  SigW-1:0] dist_i,
    input  logic              sig_valid_i,
    input  logic [  SigW-1:0] sig_i,
    input  logic              adj_valid_i,
    input  logic [  SigW-1:0] adj_i,
    input  logic              call_i,
    input  logic              ret_i,
    input  logic [DepthW-1:0] depth_i,
    output logic              sig_match_o,
    output logic [  SigW-1:0] sreg_o,
    output logic              stack_err_o,
    output logic [DepthW-1:0] depth_o
);

  `include "cpt_assert.svh"

  typedef struct packed {
    logic [SigW-1:0] sig;
    logic [SigW-1:0] adj;
  } sig_pair_t;

  localparam logic [DepthW-1:0] DepthFull = DepthW'(CallDepth);
  localparam int unsigned IdxW = $clog2(CallDepth);

  logic [SigW-1:0] sreg_d, sreg_q;
  logic [SigW-1:0] areg_d, areg_q;
  logic [SigW-1:0] calc_d, calc_q;
  logic [DepthW-1:0] depth_d, depth_q;
  sig_pair_t            stack_q   [CallDepth];
  sig_pair_t            top_pair;

  logic      [SigW-1:0] sreg_eff;
  logic      [SigW-1:0] areg_eff;
  logic                 push;
  logic                 pop;
  logic                 overflow;
  logic                 underflow;
  logic                 mismatch;

  // A vector entry in the same cycle as SIGD checks against cleared registers
  assign sreg_eff = clear_i ? '0 : sreg_q;
  assign areg_eff = clear_i ? '0 : areg_q;

  assign overflow = call_i && (depth_q == DepthFull);
  assign underflow = ret_i && (depth_q == '0);
  // The sequencer reports its depth after this cycle's call or return
  assign mismatch = depth_d != depth_i;
  assign push = call_i && !clear_i && !overflow;
  assign pop = ret_i && !clear_i && !underflow;
  assign top_pair = stack_q[depth_q[IdxW-1:0]-IdxW'(1)];

  // Register updates
  always_comb begin
    sreg_d  = sreg_q;
    areg_d  = areg_q;
    calc_d  = calc_q;
    depth_d = depth_q;

    if (dist_valid_i) begin
      calc_d = sreg_eff ^ areg_eff ^ dist_i;
    end
    if (sig_valid_i) begin
      sreg_d = sig_i;
    end
    if (adj_valid_i) begin
      areg_d = adj_i;
    end

    if (clear_i) begin
      sreg_d  = '0;
      areg_d  = '0;
      depth_d = '0;
    end else if (push) begin
      sreg_d  = '0;
      areg_d  = '0;
      depth_d = depth_q + DepthW'(1);
    end else if (pop) begin
      sreg_d  = top_pair.sig;
      areg_d  = top_pair.adj;
      depth_d = depth_q - DepthW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sreg_q  <= '0;
      areg_q  <= '0;
      calc_q  <= '0;
      depth_q <= '0;
    end else begin
      sreg_q  <= sreg_d;
      areg_q  <= areg_d;
      calc_q  <= calc_d;
      depth_q <= depth_d;
    end
  end

  // Stack entries
  for (genvar i = 0; i < CallDepth; i++) begin : g_stack
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stack_q[i] <= '0;
      end else if (push && (depth_q[IdxW-1:0] == IdxW'(i))) begin
        stack_q[i] <= '{sig: sreg_q, adj: areg_q};
      end
    end
  end

  assign sig_match_o = calc_q == sig_i;
  assign sreg_o = sreg_q;
  assign stack_err_o = check_i && (overflow || underflow || mismatch);
  assign depth_o = depth_q;

  `CPT_ASSERT(DepthBounded, depth_q <= DepthFull)
  `CPT_ASSERT(CallRetExclusive, !(call_i && ret_i))
  `CPT_ASSERT(HeaderOneAtATime, $onehot0({dist_valid_i, sig_valid_i, adj_valid_i}))
  `CPT_ASSERT(PushClears, push |=> sreg_q == '0 && areg_q == '0 && depth_q == $past(depth_q) + 1'b1)
  `CPT_ASSERT(PopRestores, pop |=> sreg_q == $past(top_pair.sig) && areg_q == $past(top_pair.adj)
                           && depth_q == $past(depth_q) - 1'b1)
  `CPT_ASSERT_KNOWN(DepthKnown, depth_q)
  `CPT_COVER(StackFull, depth_q == DepthFull)
  `CPT_COVER(StackOverflow, check_i && overflow)
  `CPT_COVER(StackUnderflow, check_i && underflow)

endmodule
