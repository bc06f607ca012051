// Control outputs of the netlist must be known from the first edge out of reset

module cpt_gls_xcheck
  import cpt_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     phy_rst_ni,
    input logic                     pready_o,
    input logic                     pslverr_o,
    input logic                     irq_o,
    input logic                     dfi_phymstr_req_o,
    input logic                     dfi_phyupd_req_o,
    input dfi_cmd_t [NumPhases-1:0] dfi_phy_cmd_o,
    input logic                     phy_trn_wrdata_valid_o,
    input logic                     phy_wl_pulse_o
);

  localparam int unsigned ControlW = 7 + NumPhases * $bits(dfi_cmd_t);

  logic        [ControlW-1:0] controls;
  bit                         phy_reset_seen = 1'b0;
  int unsigned                known_edges = 0;
  int unsigned                unknown_edges = 0;
  int unsigned                block_resets = 0;

  assign controls = {
    pready_o,
    pslverr_o,
    irq_o,
    dfi_phymstr_req_o,
    dfi_phyupd_req_o,
    phy_trn_wrdata_valid_o,
    phy_wl_pulse_o,
    dfi_phy_cmd_o
  };

  // The flops start at X, so nothing is checked before the first PHY reset
  always @(negedge phy_rst_ni) phy_reset_seen = 1'b1;

  always @(negedge rst_ni) begin
    if (phy_reset_seen && phy_rst_ni) block_resets++;
  end

  always @(posedge clk_i) begin
    if (phy_reset_seen && phy_rst_ni && rst_ni) begin
      if ($isunknown(controls)) begin
        unknown_edges++;
        $error("[gls] control output unknown at %0t: %b", $time, controls);
      end else begin
        known_edges++;
      end
    end
  end

  final begin
    $display("[gls] control outputs known on %0d edges, unknown on %0d, block resets alone %0d",
             known_edges, unknown_edges, block_resets);
  end

endmodule

bind cpt_top cpt_gls_xcheck u_gls_xcheck (.*);
