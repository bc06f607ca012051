// SECDED decoder for one beat: syndrome registered, correction after it

module cpt_mcs_ecc_dec
  import cpt_mcs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Stage 1
    input logic             load_i,
    input logic [BeatW-1:0] beat_i,

    // Stage 2, from the stage 1 registers
    output logic [   CheckW-1:0] syndrome_o,
    output logic [BeatDataW-1:0] data_o,
    output logic                 corr_o,
    output logic                 uncorr_o
);

  `include "cpt_mcs_assert.svh"

  logic [BeatDataW-1:0] data_q;
  logic [   CheckW-1:0] syndrome_d;
  logic [   CheckW-1:0] syndrome_q;
  logic [BeatDataW-1:0] data_match;
  logic [   CheckW-1:0] check_match;

  // Syndrome
  always_comb begin
    syndrome_d = beat_i[BeatW-1:BeatDataW];
    for (int unsigned bit_idx = 0; bit_idx < BeatDataW; bit_idx++) begin
      syndrome_d ^= beat_i[bit_idx] ? EccDataCol[bit_idx] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_q     <= '0;
      syndrome_q <= '0;
    end else if (load_i) begin
      data_q     <= beat_i[BeatDataW-1:0];
      syndrome_q <= syndrome_d;
    end
  end

  // Column match per bit
  always_comb begin
    for (int unsigned bit_idx = 0; bit_idx < BeatDataW; bit_idx++) begin
      data_match[bit_idx] = syndrome_q == EccDataCol[bit_idx];
    end
    for (int unsigned bit_idx = 0; bit_idx < CheckW; bit_idx++) begin
      check_match[bit_idx] = syndrome_q == CheckW'(1 << bit_idx);
    end
  end

  // Correction and class
  assign syndrome_o = syndrome_q;
  assign data_o     = data_q ^ data_match;
  assign corr_o     = |{data_match, check_match};
  assign uncorr_o   = syndrome_q != '0 && !corr_o;

  // Assertions
  `CPT_MCS_ASSERT(DecClassExclusive, !(corr_o && uncorr_o))
  `CPT_MCS_ASSERT(DecCleanOnZero, syndrome_q != '0 || !(corr_o || uncorr_o))
  `CPT_MCS_ASSERT(DecOneColumn, $onehot0({data_match, check_match}))
  `CPT_MCS_ASSERT_KNOWN(DecSyndromeKnown, syndrome_q)

  // Clean beats pass, corrected beats are codewords, and an even syndrome
  // (two flipped bits, since every column has odd weight) is uncorrectable
  `CPT_MCS_ASSERT(DecCleanPasses, syndrome_q == '0 |-> data_o == data_q)
  `CPT_MCS_ASSERT(DecCorrectsToCodeword,
                  corr_o |-> ecc_check(data_o) == (ecc_check(data_q) ^ syndrome_q ^ check_match))
  `CPT_MCS_ASSERT(DecEvenSyndromeUncorr, syndrome_q != '0 && !(^syndrome_q) |-> uncorr_o)

endmodule
