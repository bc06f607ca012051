// Sequencer ALU: one 32-bit operation per cycle with zero and negative flags

module cpt_seq_alu
  import cpt_pkg::*;
(
    input  alu_func_e        func_i,
    input  logic      [31:0] a_i,
    input  logic      [31:0] b_i,
    output logic      [31:0] result_o,
    output logic             zero_o,
    output logic             neg_o
);

  logic [31:0] diff;
  logic        less;

  // Signed compare from the subtraction
  assign diff = a_i - b_i;
  assign less = (a_i[31] != b_i[31]) ? a_i[31] : diff[31];

  always_comb begin
    unique case (func_i)
      AluAdd:         result_o = a_i + b_i;
      AluSub, AluCmp: result_o = diff;
      AluAnd:         result_o = a_i & b_i;
      AluOr:          result_o = a_i | b_i;
      AluXor:         result_o = a_i ^ b_i;
      AluShl:         result_o = a_i << b_i[4:0];
      AluShr:         result_o = a_i >> b_i[4:0];
      AluMov:         result_o = a_i;
      AluMin:         result_o = less ? a_i : b_i;
      AluMax:         result_o = less ? b_i : a_i;
      default:        result_o = '0;
    endcase
  end

  assign zero_o = (result_o == '0);
  assign neg_o  = (func_i inside {AluSub, AluCmp}) ? less : result_o[31];

endmodule
