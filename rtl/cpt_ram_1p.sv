// One-port RAM wrapper with registered read data.
// Synthesis maps each 256-word slice onto fakeram7_256x32; simulation uses the
// behavioral array. A read returns the addressed word in the cycle after en_i.

module cpt_ram_1p #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    localparam int unsigned Aw = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [   Aw-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

`ifdef CPT_ASAP7_MACROS
  localparam int unsigned MacroDepth = 256;
  localparam int unsigned MacroAw = 8;
  localparam int unsigned NumMacros = Depth / MacroDepth;
  localparam int unsigned SelW = (NumMacros > 1) ? $clog2(NumMacros) : 1;

  logic [NumMacros-1:0][Width-1:0] macro_rdata;
  logic [     SelW-1:0]            sel_q;

  for (genvar m = 0; m < NumMacros; m++) begin : g_macro
    logic macro_ce;

    if (NumMacros > 1) begin : g_dec
      assign macro_ce = en_i && (addr_i[Aw-1:MacroAw] == m);
    end else begin : g_one
      assign macro_ce = en_i;
    end

    fakeram7_256x32 u_macro (
        .clk    (clk_i),
        .ce_in  (macro_ce),
        .we_in  (we_i),
        .addr_in(addr_i[MacroAw-1:0]),
        .wd_in  (wdata_i),
        .rd_out (macro_rdata[m])
    );
  end

  if (NumMacros > 1) begin : g_sel
    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        sel_q <= addr_i[Aw-1:MacroAw];
      end
    end
    assign rdata_o = macro_rdata[sel_q];
  end else begin : g_nosel
    assign sel_q   = '0;
    assign rdata_o = macro_rdata[0];
  end
`else
  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_q <= mem_q[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;
`endif

endmodule
