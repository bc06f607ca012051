// One lane's PRBS for one burst: 64 successive outputs and the state after them.
// The sequence obeys s[n] = s[n-6] ^ s[n-7] for PRBS-7 (x^7 + x^6 + 1) and
// s[n] = s[n-14] ^ s[n-15] for PRBS-15 (x^15 + x^14 + 1). State bit i holds
// s[n-1-i], so bit 0 is the newest bit before output 0. Output k of the burst
// goes to beat k / 8, lane bit k % 8. A zero state is replaced by 1.

module cpt_pat_prbs (
  input  logic        long_i,
  input  logic [14:0] state_i,
  output logic [63:0] bits_o,
  output logic [14:0] state_o
);

  localparam int unsigned StateW = 15;
  localparam int unsigned Steps = 64;
  localparam int unsigned SeqLen = StateW + Steps;

  logic [14:0]       state;
  logic [SeqLen-1:0] seq;

  // Lock-up guard
  always_comb begin
    state = long_i ? state_i : {8'h00, state_i[6:0]};
    if (state == '0) begin
      state = 15'h0001;
    end
  end

  // seq[StateW + k] is output k; seq[StateW - 1 - i] is state bit i
  always_comb begin
    for (int unsigned i = 0; i < StateW; i++) begin
      seq[StateW-1-i] = state[i];
    end
    for (int unsigned k = StateW; k < SeqLen; k++) begin
      seq[k] = long_i ? (seq[k-14] ^ seq[k-15]) : (seq[k-6] ^ seq[k-7]);
    end
  end

  assign bits_o = seq[SeqLen-1:StateW];

  always_comb begin
    for (int unsigned i = 0; i < StateW; i++) begin
      state_o[i] = seq[SeqLen-1-i];
    end
    if (!long_i) begin
      state_o[14:7] = '0;
    end
  end

endmodule
