// Netlist shell for gate-level runs: the RTL ports and parameters of cpt_top
// around the synthesized netlist, renamed cpt_top_netlist when it is copied.

module cpt_top
  import cpt_pkg::*;
#(
    parameter bit PatchEnable = 1'b1,
    parameter bit EccEnable = 1'b1,
    localparam int unsigned NumLanes = EccEnable ? 5 : 4,
    localparam int unsigned NumBits = NumLanes * LaneBits
) (
    input logic clk_i,
    input logic rst_ni,
    input logic phy_rst_ni,

    // APB4 slave
    input  logic             psel_i,
    input  logic             penable_i,
    input  logic             pwrite_i,
    input  logic [ApbAw-1:0] paddr_i,
    input  logic [ApbDw-1:0] pwdata_i,
    input  logic [      3:0] pstrb_i,
    input  logic [      2:0] pprot_i,
    output logic [ApbDw-1:0] prdata_o,
    output logic             pready_o,
    output logic             pslverr_o,

    output logic irq_o,

    // DFI PHY-master handshake
    output logic       dfi_phymstr_req_o,
    input  logic       dfi_phymstr_ack_i,
    output logic [1:0] dfi_phymstr_type_o,
    output logic       dfi_phymstr_state_sel_o,
    output logic       dfi_phymstr_cs_state_o,

    // DFI update handshake
    output logic       dfi_phyupd_req_o,
    input  logic       dfi_phyupd_ack_i,
    output logic [1:0] dfi_phyupd_type_o,

    // DFI command phases
    input  dfi_cmd_t [NumPhases-1:0] dfi_mc_cmd_i,
    output dfi_cmd_t [NumPhases-1:0] dfi_phy_cmd_o,

    // PHY setting codes
    output code_t [ NumBits-1:0] phy_rd_dq_dly_o,
    output code_t [ NumBits-1:0] phy_wr_dq_dly_o,
    output code_t [NumLanes-1:0] phy_wr_dqs_dly_o,
    output code_t [NumLanes-1:0] phy_rd_gate_dly_o,
    output code_t [NumLanes-1:0] phy_rd_vref_o,

    // PHY training port
    output logic                               phy_trn_wrdata_valid_o,
    output logic [BurstBeats-1:0][NumBits-1:0] phy_trn_wrdata_o,
    output logic                               phy_wl_pulse_o,
    input  logic                               phy_cap_valid_i,
    input  logic [BurstBeats-1:0][NumBits-1:0] phy_cap_data_i,
    input  logic [  NumLanes-1:0]              phy_cap_gate_i
);

  // The netlist is the full-size build only
  if (!PatchEnable || !EccEnable) begin : g_build_check
    $fatal(1, "the netlist is built with PatchEnable=1 and EccEnable=1");
  end

  cpt_top_netlist u_netlist (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .phy_rst_ni             (phy_rst_ni),
      .psel_i                 (psel_i),
      .penable_i              (penable_i),
      .pwrite_i               (pwrite_i),
      .paddr_i                (paddr_i),
      .pwdata_i               (pwdata_i),
      .pstrb_i                (pstrb_i),
      .pprot_i                (pprot_i),
      .prdata_o               (prdata_o),
      .pready_o               (pready_o),
      .pslverr_o              (pslverr_o),
      .irq_o                  (irq_o),
      .dfi_phymstr_req_o      (dfi_phymstr_req_o),
      .dfi_phymstr_ack_i      (dfi_phymstr_ack_i),
      .dfi_phymstr_type_o     (dfi_phymstr_type_o),
      .dfi_phymstr_state_sel_o(dfi_phymstr_state_sel_o),
      .dfi_phymstr_cs_state_o (dfi_phymstr_cs_state_o),
      .dfi_phyupd_req_o       (dfi_phyupd_req_o),
      .dfi_phyupd_ack_i       (dfi_phyupd_ack_i),
      .dfi_phyupd_type_o      (dfi_phyupd_type_o),
      .dfi_mc_cmd_i           (dfi_mc_cmd_i),
      .dfi_phy_cmd_o          (dfi_phy_cmd_o),
      .phy_rd_dq_dly_o        (phy_rd_dq_dly_o),
      .phy_wr_dq_dly_o        (phy_wr_dq_dly_o),
      .phy_wr_dqs_dly_o       (phy_wr_dqs_dly_o),
      .phy_rd_gate_dly_o      (phy_rd_gate_dly_o),
      .phy_rd_vref_o          (phy_rd_vref_o),
      .phy_trn_wrdata_valid_o (phy_trn_wrdata_valid_o),
      .phy_trn_wrdata_o       (phy_trn_wrdata_o),
      .phy_wl_pulse_o         (phy_wl_pulse_o),
      .phy_cap_valid_i        (phy_cap_valid_i),
      .phy_cap_data_i         (phy_cap_data_i),
      .phy_cap_gate_i         (phy_cap_gate_i)
  );

endmodule
