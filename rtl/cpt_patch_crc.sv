// CRC-32 (IEEE 802.3, reflected) over one 32-bit word per cycle

`include "cpt_assert.svh"

module cpt_patch_crc (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        init_i,
    input  logic        valid_i,
    input  logic [31:0] data_i,
    output logic [31:0] crc_o
);

  localparam logic [31:0] CrcPoly = 32'hEDB8_8320;
  localparam logic [31:0] CrcInit = 32'hFFFF_FFFF;

  // The word enters least significant byte first, and the reflected register
  // takes each byte from its bit 0, so the word is simply shifted out from
  // bit 0 up. The unrolled loop is a plain XOR network.
  function automatic logic [31:0] crc_step(logic [31:0] crc, logic [31:0] data);
    logic [31:0] next;
    next = crc ^ data;
    for (int unsigned b = 0; b < 32; b++) begin
      next = (next >> 1) ^ (CrcPoly & {32{next[0]}});
    end
    return next;
  endfunction

  logic [31:0] crc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= CrcInit;
    end else if (init_i) begin
      crc_q <= CrcInit;
    end else if (valid_i) begin
      crc_q <= crc_step(crc_q, data_i);
    end
  end

  assign crc_o = ~crc_q;

  `CPT_ASSERT(InitWithoutData, init_i |-> !valid_i)
  `CPT_ASSERT_KNOWN(DataKnown, valid_i ? data_i : '0)

endmodule
