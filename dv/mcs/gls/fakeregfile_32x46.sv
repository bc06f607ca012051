// Pin model of the fakeregfile_32x46 macro for gate-level runs. It reads as the
// register file wrapper's behavioral array does: a read returns the word in the
// next cycle, the read data goes unknown after a cycle without a read, and a
// word read in the cycle it is written comes back unknown.

module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  logic [45:0] mem[32];

  // Write port. An unknown enable or address spoils every word it could have
  // touched, and an unknown mask bit spoils its column.
  always_ff @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if ($isunknown(wen_in) || $isunknown(waddr_in)) begin
        foreach (mem[i]) mem[i] <= 'x;
      end else begin
        for (int b = 0; b < 46; b++) begin
          if (wmask_in[b] === 1'b1) mem[waddr_in][b] <= wdata_in[b];
          else if (wmask_in[b] !== 1'b0) mem[waddr_in][b] <= 1'bx;
        end
      end
    end
  end

  // Read port
  always_ff @(posedge rclk) begin
    if (ren_in !== 1'b1 || $isunknown(raddr_in)) begin
      rdata_out <= 'x;
    end else if (wen_in !== 1'b0 && (waddr_in === raddr_in || $isunknown(waddr_in))) begin
      rdata_out <= 'x;
    end else begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
