// One-read one-write register file wrapper with registered read data
//
// A read returns the addressed word in the cycle after re_i, and the data is
// not held beyond that cycle. In the synthesis build (CPT_MCS_ASAP7_MACROS) an
// array over 4,096 bits maps onto ASAP7 fakeregfile macros tiled in width, and
// a smaller one stays in flops.
// Reading a word in the cycle it is written returns unspecified data.

module cpt_mcs_rf_1r1w #(
    parameter  int unsigned Depth = 32,
    parameter  int unsigned Width = 256,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

`ifdef CPT_MCS_ASAP7_MACROS
  localparam int unsigned FlopLimitBits = 4096;

  // Macro geometry for the depth
  localparam int unsigned MacroWidth = (Depth == 32) ? 46 : 64;
  localparam int unsigned NumMacros = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PadWidth = NumMacros * MacroWidth;
  localparam bit UseMacros = (Depth * Width > FlopLimitBits);

  if (UseMacros) begin : g_macros
    logic [PadWidth-1:0] wdata_pad;
    logic [PadWidth-1:0] rdata_pad;

    assign wdata_pad = PadWidth'(wdata_i);
    assign rdata_o   = rdata_pad[Width-1:0];

    // Columns past the width are written as zero and never read
    if (PadWidth > Width) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^rdata_pad[PadWidth-1:Width];
    end

    if (Depth == 32) begin : g_32
      for (genvar m = 0; m < NumMacros; m++) begin : g_tile
        fakeregfile_32x46 u_macro (
            .rdata_out(rdata_pad[m*MacroWidth+:MacroWidth]),
            .raddr_in (raddr_i),
            .ren_in   (re_i),
            .wdata_in (wdata_pad[m*MacroWidth+:MacroWidth]),
            .waddr_in (waddr_i),
            .wen_in   (we_i),
            .wmask_in ({MacroWidth{1'b1}}),
            .rclk     (clk_i),
            .wclk     (clk_i)
        );
      end
    end else if (Depth == 64) begin : g_64
      for (genvar m = 0; m < NumMacros; m++) begin : g_tile
        fakeregfile_64x64 u_macro (
            .rdata_out(rdata_pad[m*MacroWidth+:MacroWidth]),
            .raddr_in (raddr_i),
            .ren_in   (re_i),
            .wdata_in (wdata_pad[m*MacroWidth+:MacroWidth]),
            .waddr_in (waddr_i),
            .wen_in   (we_i),
            .wmask_in ({MacroWidth{1'b1}}),
            .rclk     (clk_i),
            .wclk     (clk_i)
        );
      end
    end else if (Depth == 128) begin : g_128
      for (genvar m = 0; m < NumMacros; m++) begin : g_tile
        fakeregfile_128x64 u_macro (
            .rdata_out(rdata_pad[m*MacroWidth+:MacroWidth]),
            .raddr_in (raddr_i),
            .ren_in   (re_i),
            .wdata_in (wdata_pad[m*MacroWidth+:MacroWidth]),
            .waddr_in (waddr_i),
            .wen_in   (we_i),
            .wmask_in ({MacroWidth{1'b1}}),
            .rclk     (clk_i),
            .wclk     (clk_i)
        );
      end
    end else begin : g_unsupported
      $error("cpt_mcs_rf_1r1w: no register file macro of depth %0d", Depth);
    end
  end else begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end
`else
  // Behavioral model
  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  // Read data goes unknown in a cycle without a read, as the macro's does, so
  // a user that relies on it holding shows up in four-state simulation.
  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      rdata_q <= mem_q[raddr_i];
    end else begin
      rdata_q <= 'x;
    end
  end

  assign rdata_o = rdata_q;
`endif

endmodule
