// Netlist shell for gate-level runs: the RTL ports of cpt_mcs_top around the
// synthesized netlist, renamed cpt_mcs_top_netlist when it is copied.

module cpt_mcs_top
  import cpt_mcs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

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

    // Host port
    input  logic      req_valid_i,
    output logic      req_ready_o,
    input  host_req_t req_i,
    output logic      rsp_valid_o,
    input  logic      rsp_ready_i,
    output rd_rsp_t   rsp_o,
    output logic      ack_valid_o,
    input  logic      ack_ready_i,
    output wr_ack_t   ack_o,

    // DFI command and data
    output dfi_cmd_t  [NumPhases-1:0] dfi_cmd_o,
    output logic      [NumPhases-1:0] dfi_wrdata_en_o,
    output dfi_data_t                 dfi_wrdata_o,
    output logic      [NumPhases-1:0] dfi_rddata_en_o,
    input  logic      [NumPhases-1:0] dfi_rddata_valid_i,
    input  dfi_data_t                 dfi_rddata_i,

    // DFI PHY-master and update handshakes
    input  logic       dfi_phymstr_req_i,
    input  logic [1:0] dfi_phymstr_type_i,
    input  logic       dfi_phymstr_state_sel_i,
    input  logic       dfi_phymstr_cs_state_i,
    output logic       dfi_phymstr_ack_o,
    input  logic       dfi_phyupd_req_i,
    input  logic [1:0] dfi_phyupd_type_i,
    output logic       dfi_phyupd_ack_o
);

  // The netlist has the packed structs as flat vectors of the same width
  cpt_mcs_top_netlist u_netlist (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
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
      .req_valid_i            (req_valid_i),
      .req_ready_o            (req_ready_o),
      .req_i                  (req_i),
      .rsp_valid_o            (rsp_valid_o),
      .rsp_ready_i            (rsp_ready_i),
      .rsp_o                  (rsp_o),
      .ack_valid_o            (ack_valid_o),
      .ack_ready_i            (ack_ready_i),
      .ack_o                  (ack_o),
      .dfi_cmd_o              (dfi_cmd_o),
      .dfi_wrdata_en_o        (dfi_wrdata_en_o),
      .dfi_wrdata_o           (dfi_wrdata_o),
      .dfi_rddata_en_o        (dfi_rddata_en_o),
      .dfi_rddata_valid_i     (dfi_rddata_valid_i),
      .dfi_rddata_i           (dfi_rddata_i),
      .dfi_phymstr_req_i      (dfi_phymstr_req_i),
      .dfi_phymstr_type_i     (dfi_phymstr_type_i),
      .dfi_phymstr_state_sel_i(dfi_phymstr_state_sel_i),
      .dfi_phymstr_cs_state_i (dfi_phymstr_cs_state_i),
      .dfi_phymstr_ack_o      (dfi_phymstr_ack_o),
      .dfi_phyupd_req_i       (dfi_phyupd_req_i),
      .dfi_phyupd_type_i      (dfi_phyupd_type_i),
      .dfi_phyupd_ack_o       (dfi_phyupd_ack_o)
  );

endmodule
