// SECDED encoder for one beat, with poison and injection, registered

module cpt_mcs_ecc_enc
  import cpt_mcs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                 load_i,
    input  logic [BeatDataW-1:0] data_i,
    input  logic                 poison_i,
    input  logic [    BeatW-1:0] flip_i,
    output logic [    BeatW-1:0] beat_o
);

  `include "cpt_mcs_assert.svh"

  logic [CheckW-1:0] check;
  logic [ BeatW-1:0] beat_d;
  logic [ BeatW-1:0] beat_q;

  // Check byte
  always_comb begin
    check = '0;
    for (int unsigned bit_idx = 0; bit_idx < BeatDataW; bit_idx++) begin
      check ^= data_i[bit_idx] ? EccDataCol[bit_idx] : '0;
    end
  end

  // Poison, then injection
  always_comb begin
    beat_d = {check, data_i};
    beat_d[BeatW-1:BeatDataW] ^= poison_i ? PoisonCheck : '0;
    beat_d ^= flip_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (load_i) begin
      beat_q <= beat_d;
    end
  end

  assign beat_o = beat_q;

  // Assertions
  `CPT_MCS_ASSERT(EncSyndromeWithoutFlips,
                  load_i && flip_i == '0 |=> (ecc_check(beat_o[BeatDataW-1:0]
                  ) ^ beat_o[BeatW-1:BeatDataW]) == ($past(poison_i) ? PoisonCheck : '0))
  `CPT_MCS_ASSERT_KNOWN(EncBeatKnown, beat_o)

endmodule
