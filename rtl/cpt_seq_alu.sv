// Sequencer ALU: one 32-bit operation per cycle with zero and negative flags.
// The result is forwarded to decode in the same cycle, so the ALU sets the
// sequencer's cycle time. We write the sum and the difference as Kogge-Stone
// prefix adders, because synthesis maps a plain 32-bit + to a carry chain that
// takes most of the period on its own.

module cpt_seq_alu
  import cpt_pkg::*;
(
    input  alu_func_e        func_i,
    input  logic      [31:0] a_i,
    input  logic      [31:0] b_i,
    input  logic      [ 4:0] shift_i,
    output logic      [31:0] result_o,
    output logic             zero_o,
    output logic             neg_o
);

  localparam int unsigned Width = 32;
  localparam int unsigned Levels = $clog2(Width);

  // x + y + carry_in
  function automatic logic [Width-1:0] prefix_add(logic [Width-1:0] x, logic [Width-1:0] y,
                                                  logic carry_in);
    logic [Width-1:0] half_sum;
    logic [Width-1:0] carry;
    logic [Width-1:0] propagate;
    logic [Width-1:0] carry_next;
    logic [Width-1:0] propagate_next;

    half_sum = x ^ y;
    carry = x & y;
    propagate = half_sum;
    carry[0] = carry[0] | (half_sum[0] & carry_in);

    // After the last level carry[i] is the carry out of bit i
    for (int unsigned level = 0; level < Levels; level++) begin
      carry_next = carry;
      propagate_next = propagate;
      for (int unsigned i = 1 << level; i < Width; i++) begin
        carry_next[i] = carry[i] | (propagate[i] & carry[i-(1<<level)]);
        propagate_next[i] = propagate[i] & propagate[i-(1<<level)];
      end
      carry = carry_next;
      propagate = propagate_next;
    end

    return half_sum ^ {carry[Width-2:0], carry_in};
  endfunction

  logic [31:0] sum;
  logic [31:0] diff;
  logic        less;

  assign sum  = prefix_add(a_i, b_i, 1'b0);
  assign diff = prefix_add(a_i, ~b_i, 1'b1);

  // Signed compare from the subtraction
  assign less = (a_i[31] != b_i[31]) ? a_i[31] : diff[31];

  always_comb begin
    unique case (func_i)
      AluAdd:         result_o = sum;
      AluSub, AluCmp: result_o = diff;
      AluAnd:         result_o = a_i & b_i;
      AluOr:          result_o = a_i | b_i;
      AluXor:         result_o = a_i ^ b_i;
      AluShl:         result_o = a_i << shift_i;
      AluShr:         result_o = a_i >> shift_i;
      AluMov:         result_o = a_i;
      AluMin:         result_o = less ? a_i : b_i;
      AluMax:         result_o = less ? b_i : a_i;
      default:        result_o = '0;
    endcase
  end

  assign zero_o = (result_o == '0);
  assign neg_o  = (func_i inside {AluSub, AluCmp}) ? less : result_o[31];

endmodule
