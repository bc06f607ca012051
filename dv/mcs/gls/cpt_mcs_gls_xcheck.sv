// Control outputs of the netlist must be known on every edge from the first reset

module cpt_mcs_gls_xcheck
  import cpt_mcs_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     pready_o,
    input logic                     pslverr_o,
    input logic                     irq_o,
    input logic                     req_ready_o,
    input logic                     rsp_valid_o,
    input logic                     ack_valid_o,
    input dfi_cmd_t [NumPhases-1:0] dfi_cmd_o,
    input logic     [NumPhases-1:0] dfi_wrdata_en_o,
    input logic     [NumPhases-1:0] dfi_rddata_en_o,
    input logic                     dfi_phymstr_ack_o,
    input logic                     dfi_phyupd_ack_o
);

  localparam int unsigned ControlW = 8 + 2 * NumPhases + NumPhases * $bits(dfi_cmd_t);

  logic        [ControlW-1:0] controls;
  bit                         reset_seen = 1'b0;
  int unsigned                known_edges = 0;
  int unsigned                unknown_edges = 0;
  int unsigned                resets = 0;

  assign controls = {
    pready_o,
    pslverr_o,
    irq_o,
    req_ready_o,
    rsp_valid_o,
    ack_valid_o,
    dfi_phymstr_ack_o,
    dfi_phyupd_ack_o,
    dfi_wrdata_en_o,
    dfi_rddata_en_o,
    dfi_cmd_o
  };

  // The flops start at X, so nothing is checked before the first reset
  always @(negedge rst_ni) begin
    reset_seen = 1'b1;
    resets++;
  end

  always @(posedge clk_i) begin
    if (reset_seen) begin
      if ($isunknown(controls)) begin
        unknown_edges++;
        $error("[gls] control output unknown at %0t (reset %b): %b", $time, rst_ni, controls);
      end else begin
        known_edges++;
      end
    end
  end

  final begin
    $display("[gls] control outputs known on %0d edges, unknown on %0d, resets %0d", known_edges,
             unknown_edges, resets);
  end

endmodule

bind cpt_mcs_top cpt_mcs_gls_xcheck u_gls_xcheck (.*);
