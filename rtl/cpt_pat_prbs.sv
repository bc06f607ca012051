// One lane's PRBS for one burst: 64 successive outputs and the state after them.
// The sequence obeys s[n] = s[n-6] ^ s[n-7] for PRBS-7 (x^7 + x^6 + 1) and
// s[n] = s[n-14] ^ s[n-15] for PRBS-15 (x^15 + x^14 + 1). State bit i holds
// s[n-1-i], so bit 0 is the newest bit before output 0. Output k of the burst
// goes to beat k / 8, lane bit k % 8. A zero state is replaced by 1.
//
// We unroll each polynomial on its own into constant masks, so every output is
// one balanced XOR tree of at most 15 state bits. Both polynomials come out, and
// the caller folds the mode into its own output select.

module cpt_pat_prbs (
    input  logic [14:0] state_i,
    output logic [63:0] short_bits_o,
    output logic [14:0] short_state_o,
    output logic [63:0] long_bits_o,
    output logic [14:0] long_state_o
);

  localparam int unsigned StateW = 15;
  localparam int unsigned ShortW = 7;
  localparam int unsigned Steps = 64;
  localparam int unsigned SeqLen = StateW + Steps;

  typedef logic [StateW-1:0] mask_t;
  typedef mask_t [SeqLen-1:0] masks_t;

  // Entry j is the set of state bits whose XOR is sequence bit j. Entries
  // StateW + k are output k and entry StateW - 1 - i is state bit i.
  function automatic masks_t unroll(int unsigned near, int unsigned far);
    masks_t masks;
    masks = '0;
    for (int unsigned i = 0; i < StateW; i++) begin
      masks[StateW-1-i] = mask_t'(1) << i;
    end
    for (int unsigned k = StateW; k < SeqLen; k++) begin
      masks[k] = masks[k-near] ^ masks[k-far];
    end
    return masks;
  endfunction

  localparam masks_t ShortMasks = unroll(6, 7);
  localparam masks_t LongMasks = unroll(14, 15);

  logic short_zero;
  logic long_zero;

  // PRBS-7 ignores state bits 14:7, because its masks never name them
  assign short_zero = (state_i[ShortW-1:0] == '0);
  assign long_zero  = (state_i == '0);

  // A zero state runs as state 1, whose outputs are mask bit 0
  for (genvar k = 0; k < Steps; k++) begin : g_bit
    assign short_bits_o[k] = short_zero ? ShortMasks[StateW+k][0] :
                                          ^(state_i & ShortMasks[StateW+k]);
    assign long_bits_o[k] = long_zero ? LongMasks[StateW+k][0] : ^(state_i & LongMasks[StateW+k]);
  end

  // The next state is the last 15 outputs, newest in bit 0
  always_comb begin
    short_state_o = '0;
    for (int unsigned i = 0; i < ShortW; i++) begin
      short_state_o[i] = short_bits_o[Steps-1-i];
    end
    for (int unsigned i = 0; i < StateW; i++) begin
      long_state_o[i] = long_bits_o[Steps-1-i];
    end
  end

endmodule
