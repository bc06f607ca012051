// Signature stack against a reference stack of (Sreg, Areg) pairs

module cpt_cfc_sig_fv
  import cpt_pkg::*;
(
  input logic              clk_i,
  input logic              rst_ni,
  input logic              clear_i,
  input logic              check_i,
  input logic              dist_valid_i,
  input logic [  SigW-1:0] dist_i,
  input logic              sig_valid_i,
  input logic [  SigW-1:0] sig_i,
  input logic              adj_valid_i,
  input logic [  SigW-1:0] adj_i,
  input logic              call_i,
  input logic              ret_i,
  input logic [DepthW-1:0] depth_i
);

  typedef struct packed {
    logic [SigW-1:0] sig;
    logic [SigW-1:0] adj;
  } pair_t;

  logic              sig_match;
  logic [  SigW-1:0] sreg;
  logic              stack_err;
  logic [DepthW-1:0] depth;

  cpt_cfc_sig u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clear_i     (clear_i),
    .check_i     (check_i),
    .dist_valid_i(dist_valid_i),
    .dist_i      (dist_i),
    .sig_valid_i (sig_valid_i),
    .sig_i       (sig_i),
    .adj_valid_i (adj_valid_i),
    .adj_i       (adj_i),
    .call_i      (call_i),
    .ret_i       (ret_i),
    .depth_i     (depth_i),
    .sig_match_o (sig_match),
    .sreg_o      (sreg),
    .stack_err_o (stack_err),
    .depth_o     (depth)
  );

  // Start in reset
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // The sequencer never calls and returns together, and header words come one at a time
  always_comb begin
    assume (!(call_i && ret_i));
    assume (!(dist_valid_i && sig_valid_i) && !(dist_valid_i && adj_valid_i) &&
            !(sig_valid_i && adj_valid_i));
  end

  // Reference stack, written from the specification
  pair_t [CallDepth-1:0] model_q;
  logic [DepthW-1:0]     model_depth_q;
  logic [DepthW-1:0]     model_depth_d;
  logic [SigW-1:0]       model_sreg_q;
  logic [SigW-1:0]       model_areg_q;
  logic [SigW-1:0]       model_calc_q;
  logic                  model_push;
  logic                  model_pop;
  logic                  model_over;
  logic                  model_under;
  pair_t                 model_top;

  assign model_over = call_i && model_depth_q == DepthW'(CallDepth);
  assign model_under = ret_i && model_depth_q == '0;
  assign model_push = call_i && !clear_i && !model_over;
  assign model_pop = ret_i && !clear_i && !model_under;
  assign model_top = model_q[model_depth_q - 1'b1];

  always_comb begin
    model_depth_d = model_depth_q;
    if (clear_i) begin
      model_depth_d = '0;
    end else if (model_push) begin
      model_depth_d = model_depth_q + 1'b1;
    end else if (model_pop) begin
      model_depth_d = model_depth_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_depth_q <= '0;
      model_sreg_q <= '0;
      model_areg_q <= '0;
      model_calc_q <= '0;
    end else begin
      model_depth_q <= model_depth_d;
      if (dist_valid_i) begin
        model_calc_q <= (clear_i ? '0 : model_sreg_q ^ model_areg_q) ^ dist_i;
      end
      if (clear_i || model_push) begin
        model_sreg_q <= '0;
        model_areg_q <= '0;
      end else if (model_pop) begin
        model_sreg_q <= model_top.sig;
        model_areg_q <= model_top.adj;
      end else begin
        if (sig_valid_i) begin
          model_sreg_q <= sig_i;
        end
        if (adj_valid_i) begin
          model_areg_q <= adj_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (model_push) begin
      model_q[model_depth_q[1:0]] <= '{sig: model_sreg_q, adj: model_areg_q};
    end
  end

  // Properties
  always_comb begin
    if (rst_ni && !init_q) begin
      // The stack depth follows calls and returns, and a return restores its call's pair
      assert (depth == model_depth_q);
      assert (sreg == model_sreg_q);
      assert (sig_match == (model_calc_q == sig_i));

      // Overflow, underflow and a depth that differs from the sequencer's are reported
      assert (stack_err == (check_i && (model_over || model_under || model_depth_d != depth_i)));

      // Invariants for the induction
      assert (u_dut.areg_q == model_areg_q);
      assert (u_dut.calc_q == model_calc_q);
      assert (model_depth_q <= DepthW'(CallDepth));
      for (int unsigned i = 0; i < CallDepth; i++) begin
        if (DepthW'(i) < model_depth_q) begin
          assert (u_dut.stack_q[i] == model_q[i]);
        end
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni && !init_q) begin
      cover (model_pop && model_depth_q == DepthW'(CallDepth) && model_top.sig != '0);
      cover (check_i && model_over);
      cover (check_i && model_under);
    end
  end

endmodule
