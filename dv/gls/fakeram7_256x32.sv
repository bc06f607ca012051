// Pin model of the fakeram7_256x32 macro for gate-level runs. It reads as the
// RAM wrapper's behavioral array does: a read returns the word in the next
// cycle, a write leaves the read data alone, and an idle cycle holds it.

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  logic [31:0] mem[256];

  // An unknown enable, write or address spoils what it could have touched
  always_ff @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      if ($isunknown(ce_in) || $isunknown(we_in) || $isunknown(addr_in)) begin
        if (we_in !== 1'b0) begin
          foreach (mem[i]) mem[i] <= 'x;
        end
        rd_out <= 'x;
      end else if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
